package ppn_model_dpi_pkg;

  import "DPI-C" function int ppn_model_load(input string path);
  import "DPI-C" function string ppn_model_error();
  import "DPI-C" function int ppn_model_cycle_len();
  import "DPI-C" function int ppn_model_entry_count(input int tile);
  import "DPI-C" function int ppn_model_entry_word(
    input int tile,
    input int addr,
    input int word
  );
  import "DPI-C" function int ppn_model_window_count(input int tile);
  import "DPI-C" function int ppn_model_window(
    input int tile,
    input int idx
  );
  import "DPI-C" function int ppn_model_guard_root(
    input int tile,
    input int mode
  );
  import "DPI-C" function int ppn_model_be_route(
    input int src,
    input int dst
  );
  import "DPI-C" function int ppn_model_route_ok(
    input int src,
    input int dst,
    input int route
  );
  import "DPI-C" function int ppn_model_msg_count(input int mode);
  import "DPI-C" function int ppn_model_msg(
    input int mode,
    input int idx,
    input int field
  );
  import "DPI-C" function longint ppn_model_head(
    input int mode,
    input int idx,
    input longint cycle
  );
  import "DPI-C" function int ppn_model_pairs(
    input int mode,
    input int tile,
    input int side
  );
  import "DPI-C" function void ppn_model_crc_reset();
  import "DPI-C" function void ppn_model_crc_word(input longint word);
  import "DPI-C" function int ppn_model_crc_final();
  import "DPI-C" function int ppn_model_next_mode(
    input int mode,
    input int ctx
  );
  import "DPI-C" function int ppn_model_latency(
    input int routers,
    input int flits
  );

  import "DPI-C" function int ppn_model_eval_tick();
  import "DPI-C" function int ppn_model_branch_instant(input int mode);

  // stimulus shared by the mode sequence and the fault simulation
  import "DPI-C" function void ppn_model_stim_clear();
  import "DPI-C" function int ppn_model_stim_event(
    input int tile,
    input int value,
    input int cycle,
    input int tick
  );
  import "DPI-C" function int ppn_model_stim_loss(
    input int tile,
    input int cycle,
    input int side
  );
  import "DPI-C" function int ppn_model_stim_drop(
    input int tile,
    input int cycle,
    input int src,
    input int port
  );

  import "DPI-C" function int ppn_model_stim_unstarted(
    input int tile,
    input int cycle
  );

  // mode sequence
  import "DPI-C" function int ppn_model_mode_run(input int cycles);
  import "DPI-C" function int ppn_model_mode_of(input int cycle);
  import "DPI-C" function int ppn_model_mode_context(input int cycle);
  import "DPI-C" function int ppn_model_mode_tile(
    input int cycle,
    input int tile
  );

  // flit-level fault simulation
  import "DPI-C" function void ppn_model_sim_clear();
  import "DPI-C" function int ppn_model_sim_fault(
    input int kind,
    input int site,
    input int cycle,
    input int tick,
    input int permanent
  );
  import "DPI-C" function int ppn_model_sim_fault_end(
    input int cycle,
    input int tick
  );
  import "DPI-C" function void ppn_model_sim_epoch(input longint epoch);
  import "DPI-C" function int ppn_model_sim_action(
    input int action,
    input int target,
    input int cycle,
    input int tick
  );
  import "DPI-C" function int ppn_model_sim_foreign(
    input int tile,
    input int cycle,
    input int instant,
    input longint word0,
    input longint word1,
    input int startup
  );
  import "DPI-C" function int ppn_model_sim_time(
    input int tile,
    input int field
  );
  import "DPI-C" function int ppn_model_sim_tx_word(
    input int tile,
    input int port,
    input int word,
    input longint value
  );
  import "DPI-C" function int ppn_model_sim_diag_config(
    input int weight,
    input int decay,
    input int threshold,
    input int margin
  );
  import "DPI-C" function int ppn_model_sim_fault_code(
    input int res,
    input int code
  );
  import "DPI-C" function int ppn_model_sim_run(input int cycles);
  import "DPI-C" function int ppn_model_sim_detect_cycle();
  import "DPI-C" function int ppn_model_sim_eval(
    input int cycle,
    input int field
  );
  import "DPI-C" function int ppn_model_sim_results(
    input int cycle,
    input int tile,
    input int result
  );
  import "DPI-C" function int ppn_model_sim_record_count(
    input int cycle,
    input int tile
  );
  import "DPI-C" function int ppn_model_sim_report_taken(
    input int cycle,
    input int tile
  );
  import "DPI-C" function int ppn_model_sim_tile(
    input int cycle,
    input int tile,
    input int field
  );
  import "DPI-C" function int ppn_model_sim_mode(input int cycle);
  import "DPI-C" function int ppn_model_sim_context(input int cycle);
  import "DPI-C" function int ppn_model_sim_suspicion(
    input int cycle,
    input int res
  );
  import "DPI-C" function int ppn_model_sim_fenced(
    input int cycle,
    input int res
  );
  import "DPI-C" function int ppn_model_sim_route_errors(input int tile);
  import "DPI-C" function int ppn_model_sim_publish(
    input int cycle,
    input int tile,
    input int port,
    input int field
  );
  import "DPI-C" function int ppn_model_sim_single_copy(input int tile);
  import "DPI-C" function int ppn_model_sim_log_count();
  import "DPI-C" function int ppn_model_sim_log(
    input int idx,
    input int field
  );

  // testbench helpers in tb_files.c
  import "DPI-C" function string tb_glob(
    input string pattern,
    input int index
  );
  import "DPI-C" function int tb_expected_rule(input string path);

  // ppn_model_msg fields
  localparam int MsgSrc = 0;
  localparam int MsgDst = 1;
  localparam int MsgPort = 2;
  localparam int MsgWords = 3;
  localparam int MsgInstant = 4;
  localparam int MsgDelivery = 5;
  localparam int MsgHops = 6;
  localparam int MsgKind = 7;
  localparam int MsgRouters = 8;
  localparam int MsgPaired = 9;
  localparam int MsgCopy = 10;
  localparam int MsgPartner = 11;
  localparam int MsgFirst = 12;

  // ppn_model_pairs sides
  localparam int PairsTx = 0;
  localparam int PairsRx = 1;

  // ppn_model_sim_publish fields
  localparam int PublishCount = 0;
  localparam int PublishTick = 1;
  localparam int PublishCopy = 2;
  localparam int PublishPaired = 3;
  localparam int PublishTick2 = 4;
  localparam int PublishCopy2 = 5;
  localparam int PublishPaired2 = 6;

  // fault kinds of ppn_model_sim_fault
  localparam int FaultNone = 0;
  localparam int FaultDrop = 1;
  localparam int FaultCorrupt = 2;
  localparam int FaultDelay = 3;
  localparam int FaultMisroute = 4;

  // ppn_model_sim_eval fields, and the kinds of field 0
  localparam int EvalKind = 0;
  localparam int EvalCount = 1;
  localparam int EvalId0 = 2;
  localparam int EvalClass = 5;
  localparam int EvalHeld = 7;
  localparam int EvalNone = 0;
  localparam int EvalNamed = 1;
  localparam int EvalGroup = 2;

  // ppn_model_sim_tile fields
  localparam int TileMode = 0;
  localparam int TileStopped = 1;
  localparam int TileCutOff = 2;
  localparam int TileFailSilent = 3;

  // firmware writes of ppn_model_sim_action
  localparam int ActionFenceClear = 0;
  localparam int ActionFenceSet = 1;
  localparam int ActionGuardClear = 2;

  // ppn_model_sim_log fields
  localparam int LogClass = 0;
  localparam int LogRes = 1;
  localparam int LogCycle = 2;

endpackage
