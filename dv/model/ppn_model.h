#ifndef PPN_MODEL_H
#define PPN_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

// schedule image
int ppn_model_load(const char *path);
const char *ppn_model_error(void);
int ppn_model_cycle_len(void);
int ppn_model_entry_count(int tile);
int ppn_model_entry_word(int tile, int addr, int word);
int ppn_model_window_count(int tile);
int ppn_model_window(int tile, int idx);
int ppn_model_guard_root(int tile, int mode);

// best-effort routes
int ppn_model_be_route(int src, int dst);
int ppn_model_route_ok(int src, int dst, int route);

// scheduled messages
int ppn_model_msg_count(int mode);
int ppn_model_msg(int mode, int idx, int field);
long long ppn_model_head(int mode, int idx, long long cycle);
int ppn_model_pairs(int mode, int tile, int side);

// end-to-end crc
void ppn_model_crc_reset(void);
void ppn_model_crc_word(long long word);
int ppn_model_crc_final(void);

// mode sequence and latency
int ppn_model_next_mode(int mode, int context);
int ppn_model_latency(int routers, int flits);
int ppn_model_eval_tick(void);
int ppn_model_branch_instant(int mode);

// stimulus for the mode sequence and the fault simulation
void ppn_model_stim_clear(void);
int ppn_model_stim_event(int tile, int value, int cycle, int tick);
int ppn_model_stim_loss(int tile, int cycle, int side);
int ppn_model_stim_drop(int tile, int cycle, int src, int port);
int ppn_model_stim_unstarted(int tile, int cycle);

// mode sequence, message level
int ppn_model_mode_run(int cycles);
int ppn_model_mode_of(int cycle);
int ppn_model_mode_context(int cycle);
int ppn_model_mode_tile(int cycle, int tile);

// diagnosis algorithm on reports given by the caller
void ppn_model_diag_reset(int weight, int decay, int threshold, int margin);
void ppn_model_diag_word(int idx, long long value);
int ppn_model_diag_take(int src);
int ppn_model_diag_fence(int res, int fenced);
int ppn_model_diag_clear(int res);
void ppn_model_diag_boundary(void);
int ppn_model_diag_evaluate(void);
int ppn_model_diag_held(void);
int ppn_model_diag_out(int field);
int ppn_model_diag_suspicion(int res);
int ppn_model_diag_charged(int res);

// flit-level fault simulation
void ppn_model_sim_clear(void);
int ppn_model_sim_fault(int kind, int site, int cycle, int tick, int permanent);
int ppn_model_sim_fault_end(int cycle, int tick);
void ppn_model_sim_epoch(long long epoch);
int ppn_model_sim_action(int action, int target, int cycle, int tick);
int ppn_model_sim_foreign(int tile, int cycle, int instant, long long word0, long long word1, int startup);
int ppn_model_sim_tx_word(int tile, int port, int word, long long value);
int ppn_model_sim_diag_config(int weight, int decay, int threshold, int margin);
int ppn_model_sim_fault_code(int res, int code);
int ppn_model_sim_run(int cycles);
int ppn_model_sim_detect_cycle(void);
int ppn_model_sim_local_cycle(void);
int ppn_model_sim_eval(int cycle, int field);
int ppn_model_sim_results(int cycle, int tile, int result);
int ppn_model_sim_record(int cycle, int tile, int idx);
int ppn_model_sim_record_count(int cycle, int tile);
int ppn_model_sim_overflow(int cycle, int tile);
long long ppn_model_sim_report(int cycle, int tile, int word);
int ppn_model_sim_report_copy(int cycle, int tile, int side);
int ppn_model_sim_report_taken(int cycle, int tile);
int ppn_model_sim_decision_copy(int cycle, int tile, int side);
int ppn_model_sim_tile(int cycle, int tile, int field);
int ppn_model_sim_mode(int cycle);
int ppn_model_sim_context(int cycle);
int ppn_model_sim_suspicion(int cycle, int res);
int ppn_model_sim_fenced(int cycle, int res);
int ppn_model_sim_log_count(void);
int ppn_model_sim_log(int idx, int field);
int ppn_model_sim_counter(int which);
int ppn_model_sim_route_errors(int tile);
int ppn_model_sim_time(int tile, int field);
int ppn_model_sim_publish(int cycle, int tile, int port, int field);
int ppn_model_sim_single_copy(int tile);

#ifdef __cplusplus
}
#endif

#endif
