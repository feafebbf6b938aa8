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

// end-to-end crc
void ppn_model_crc_reset(void);
void ppn_model_crc_word(long long word);
int ppn_model_crc_final(void);

// mode sequence and latency
int ppn_model_next_mode(int mode, int context);
int ppn_model_latency(int routers, int flits);

#ifdef __cplusplus
}
#endif

#endif
