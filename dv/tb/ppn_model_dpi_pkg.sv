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

endpackage
