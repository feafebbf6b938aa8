package ppn_ni_pkg;

  import ppn_pkg::*;

  // tile port address map
  localparam logic [15:0] RxBase = 16'h0800;
  localparam logic [15:0] BeTxAddr = 16'h1000;
  localparam logic [15:0] BeRxAddr = 16'h1100;
  localparam logic [15:0] BeRxCountAddr = 16'h1180;
  localparam logic [15:0] EventsAddr = 16'h1200;
  localparam logic [15:0] IrqStatusAddr = 16'h1208;
  localparam logic [15:0] IrqEnableAddr = 16'h1210;
  localparam logic [15:0] TileStatusAddr = 16'h1218;
  localparam logic [15:0] TimeAddr = 16'h1220;
  localparam logic [15:0] CycleAddr = 16'h1228;

  localparam int unsigned TxWords = 8;
  localparam int unsigned RxWords = 10;
  localparam int unsigned NumBufs = 16;
  localparam int unsigned BufIdxW = 4;
  localparam int unsigned WordIdxW = 4;
  localparam int unsigned BufRamDepth = 256;
  localparam int unsigned BufRamAddrW = 8;
  localparam int unsigned BeMaxFlits = MaxWords + 1;
  localparam int unsigned IrqW = 4;

  // interrupt status bits
  localparam int unsigned IrqBeRx = 0;
  localparam int unsigned IrqRxNew = 1;
  localparam int unsigned IrqTtStopped = 2;
  localparam int unsigned IrqTimeLost = 3;

  // tile status bits used for interrupts
  localparam int unsigned StatusFailSilent = 6;
  localparam int unsigned StatusTtStopped = 7;

  typedef enum logic [2:0] {
    RegionTx    = 3'd0,
    RegionRx    = 3'd1,
    RegionBeTx  = 3'd2,
    RegionBeRx  = 3'd3,
    RegionReg   = 3'd4,
    RegionError = 3'd5
  } ppn_ni_region_e;

  typedef enum logic [3:0] {
    RegBeRxCount  = 4'd0,
    RegEvents     = 4'd1,
    RegIrqStatus  = 4'd2,
    RegIrqEnable  = 4'd3,
    RegTileStatus = 4'd4,
    RegTime       = 4'd5,
    RegCycle      = 4'd6,
    RegZero       = 4'd7
  } ppn_ni_reg_e;

  // one write beat toward the NoC side; an errored burst sends its last beat only
  typedef struct packed {
    ppn_ni_region_e      region;
    logic [BufIdxW-1:0]  index;
    logic [WordIdxW-1:0] word;
    logic                first;
    logic                last;
    logic [1:0]          resp;
    logic [DataW-1:0]    data;
  } ppn_ni_wbeat_t;

  // one read burst toward the NoC side
  typedef struct packed {
    ppn_ni_region_e      region;
    logic [BufIdxW-1:0]  index;
    logic [WordIdxW-1:0] word;
    logic [7:0]          len;
    logic [1:0]          burst;
    logic [1:0]          resp;
  } ppn_ni_rcmd_t;

  // RX buffer status as published
  typedef struct packed {
    logic               paired;
    logic               copy;
    logic [WordsW-1:0]  words;
    logic [SeqW-1:0]    seq;
    logic [ModeW-1:0]   mode;
    logic [TileIdW-1:0] src;
  } ppn_ni_rx_info_t;

  typedef struct packed {
    logic [1:0]       resp;
    logic             last;
    logic [DataW-1:0] data;
  } ppn_ni_rbeat_t;

  // BE send queue descriptor, as written by the tile
  typedef struct packed {
    logic [51:0] spare;
    logic [3:0]  words;
    logic [2:0]  spare_vc;
    logic        vc;
    logic [3:0]  dst;
  } ppn_ni_be_tx_desc_t;

  // route length: codes before the eject code. Code 0 is an absolute direction, where 3 is west and
  // not eject, so the search starts at code 1.
  function automatic logic [3:0] route_hops(logic [RouteW-1:0] route);
    logic [3:0] hops;
    hops = 4'(MaxHops);
    for (int i = int'(RouteCodes) - 1; i >= 1; i--) begin
      if (route[2*i+:2] == 2'(TurnEject)) begin
        hops = 4'(i);
      end
    end
    return hops;
  endfunction

  // head word as the CRC sees it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [DataW-1:0] crc_head(logic [DataW-1:0] head);
    return {head[DataW-1:RouteW], {RouteW{1'b0}}};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
