package ppn_pkg;

  // configuration
  typedef struct packed {
    int unsigned mesh_x;
    int unsigned mesh_y;
    int unsigned mgr_tile_a;
    int unsigned mgr_tile_b;
    int unsigned time_master;
    int unsigned vc_depth;
    int unsigned bank_entries;
    int unsigned guard_windows;
    int unsigned be_send_flits;
    int unsigned be_recv_flits;
    int unsigned afifo_depth;
    int unsigned guard_cut_cycles;
    int unsigned be_stall_limit;
    int unsigned sync_spacing;
    int unsigned start_lead;
  } ppn_cfg_t;

  localparam ppn_cfg_t PpnDefaultCfg = '{
      mesh_x: 4,
      mesh_y: 4,
      mgr_tile_a: 5,
      mgr_tile_b: 10,
      time_master: 0,
      vc_depth: 4,
      bank_entries: 1024,
      guard_windows: 1024,
      be_send_flits: 32,
      be_recv_flits: 32,
      afifo_depth: 16,
      guard_cut_cycles: 2,
      be_stall_limit: 1024,
      sync_spacing: 40,
      start_lead: 1024
  };

  localparam ppn_cfg_t PpnFormalCfg = '{
      mesh_x: 2,
      mesh_y: 2,
      mgr_tile_a: 0,
      mgr_tile_b: 3,
      time_master: 0,
      vc_depth: 4,
      bank_entries: 1024,
      guard_windows: 1024,
      be_send_flits: 32,
      be_recv_flits: 32,
      afifo_depth: 16,
      guard_cut_cycles: 2,
      be_stall_limit: 1024,
      sync_spacing: 40,
      start_lead: 256
  };

  function automatic int unsigned num_tiles(ppn_cfg_t cfg);
    return cfg.mesh_x * cfg.mesh_y;
  endfunction

  function automatic int unsigned num_links(ppn_cfg_t cfg);
    return 2 * ((cfg.mesh_x - 1) * cfg.mesh_y + (cfg.mesh_y - 1) * cfg.mesh_x);
  endfunction

  // format widths
  localparam int unsigned DataW = 64;
  localparam int unsigned NumVc = 2;
  localparam int unsigned NumPorts = 5;
  localparam int unsigned TileIdW = 4;
  localparam int unsigned MaxTiles = 16;
  localparam int unsigned RouteCodes = 13;
  localparam int unsigned RouteW = 2 * RouteCodes;
  localparam int unsigned MaxHops = RouteCodes - 1;
  localparam int unsigned PortW = 5;
  localparam int unsigned SeqW = 8;
  localparam int unsigned ModeW = 3;
  localparam int unsigned NumModes = 8;
  localparam int unsigned WordsW = 4;
  localparam int unsigned MaxWords = 8;
  localparam int unsigned TickW = 20;
  localparam int unsigned CycleW = 44;
  localparam int unsigned TimeW = 64;
  localparam int unsigned PtrW = 10;
  localparam int unsigned EntryW = 70;
  localparam int unsigned EntryCheckW = 8;
  localparam int unsigned EntryCodeW = EntryW + EntryCheckW;
  localparam int unsigned WinW = 32;
  localparam int unsigned WinCheckW = 7;
  localparam int unsigned WinCodeW = WinW + WinCheckW;
  localparam int unsigned BankAddrW = PtrW + 1;
  localparam int unsigned CtxW = 8;
  localparam int unsigned ResIdW = 7;
  localparam int unsigned MaxRes = 80;

  // fixed pipeline delays of the latency formula
  localparam int unsigned TxDelay = 3;
  localparam int unsigned RxDelay = 3;
  localparam int unsigned TicksPerRouter = 2;

  // commit distribution latency from ppn_regs to every tile, in NoC cycles
  localparam int unsigned CtlLatency = 3;

  // minimum distance from a branch instant to the cycle end
  localparam int unsigned BranchMargin = 32;

  // shortest cycle
  localparam int unsigned MinCycleTicks = 64;

  // monitor window around the delivery tick
  localparam int unsigned OmitWindow = 4;

  // best-effort worm idle limit before a router closes it, in cycles
  localparam int unsigned BeWormTimeout = 256;
  localparam int unsigned CreditResyncIdle = 8;

  // router ports
  typedef enum logic [2:0] {
    PortNorth = 3'd0,
    PortEast  = 3'd1,
    PortSouth = 3'd2,
    PortWest  = 3'd3,
    PortLocal = 3'd4
  } ppn_port_e;

  // relative turn codes after the first
  typedef enum logic [1:0] {
    TurnStraight = 2'd0,
    TurnLeft     = 2'd1,
    TurnRight    = 2'd2,
    TurnEject    = 2'd3
  } ppn_turn_e;

  // traffic class
  typedef enum logic {
    ClassBe = 1'b0,
    ClassTt = 1'b1
  } ppn_class_e;

  // message kinds carried in the head
  typedef enum logic [2:0] {
    KindData     = 3'd0,
    KindSync     = 3'd1,
    KindProbe    = 3'd2,
    KindReport   = 3'd3,
    KindDecision = 3'd4,
    KindBe       = 3'd5
  } ppn_kind_e;

  // message ports: 0..15 are the tile's message buffers
  localparam logic [PortW-1:0] PortNumSync = 5'd16;
  localparam logic [PortW-1:0] PortNumProbe = 5'd17;
  localparam logic [PortW-1:0] PortNumReport = 5'd18;
  localparam logic [PortW-1:0] PortNumDecision = 5'd19;

  // link flit
  typedef struct packed {
    logic             valid;
    logic             cls;
    logic             head;
    logic             tail;
    logic             vc;
    logic             poison;
    logic [DataW-1:0] data;
  } ppn_flit_t;

  localparam ppn_flit_t FlitIdle = '0;

  // reverse link: a credit pulse and an empty level per VC
  typedef struct packed {
    logic [NumVc-1:0] credit;
    logic [NumVc-1:0] empty;
  } ppn_credit_t;

  // head flit data word
  typedef struct packed {
    logic               spare;
    logic               copy;
    logic               startup;
    logic [3:0]         hops;
    logic [2:0]         kind;
    logic [WordsW-1:0]  words;
    logic [ModeW-1:0]   mode;
    logic [SeqW-1:0]    seq;
    logic [PortW-1:0]   port;
    logic [TileIdW-1:0] dst;
    logic [TileIdW-1:0] src;
    logic [RouteW-1:0]  route;
  } ppn_head_t;

  // schedule entries
  typedef enum logic [1:0] {
    EntryTx     = 2'd0,
    EntryRx     = 2'd1,
    EntryBranch = 2'd2,
    EntryPower  = 2'd3
  } ppn_entry_kind_e;

  typedef struct packed {
    logic [2:0]         words_m1;
    logic [PortW-1:0]   port;
    logic [TileIdW-1:0] tile;
    logic [RouteW-1:0]  route;
    logic [PtrW-1:0]    next;
    logic [TickW-1:0]   instant;
    logic [1:0]         kind;
  } ppn_msg_entry_t;

  typedef struct packed {
    logic [18:0]      spare;
    logic [ModeW-1:0] target;
    logic [CtxW-1:0]  match;
    logic [CtxW-1:0]  mask;
    logic [PtrW-1:0]  next;
    logic [TickW-1:0] instant;
    logic [1:0]       kind;
  } ppn_branch_entry_t;

  typedef enum logic [1:0] {
    PowerQuiesce = 2'd0,
    PowerWake    = 2'd1,
    PowerPerf    = 2'd2
  } ppn_power_op_e;

  typedef struct packed {
    logic [31:0]      spare;
    logic [3:0]       level;
    logic [1:0]       op;
    logic [PtrW-1:0]  next;
    logic [TickW-1:0] instant;
    logic [1:0]       kind;
  } ppn_power_entry_t;

  // bank header, one per mode at entry address = mode
  typedef struct packed {
    logic [5:0]      spare;
    logic [15:0]     rx_pairs;
    logic [15:0]     tx_pairs;
    logic            agreed;
    logic            valid;
    logic [PtrW-1:0] branch_root;
    logic [PtrW-1:0] rx_root;
    logic [PtrW-1:0] tx_root;
  } ppn_header_entry_t;

  localparam logic [PtrW-1:0] PtrNull = '0;
  localparam int unsigned FirstListEntry = NumModes;

  // guard window
  typedef struct packed {
    logic             last;
    logic [10:0]      length;
    logic [TickW-1:0] start;
  } ppn_window_t;

  // injection command from ppn_sched to ppn_ni, valid on the entry's instant
  typedef struct packed {
    logic               valid;
    logic [TileIdW-1:0] dst;
    logic [PortW-1:0]   port;
    logic [RouteW-1:0]  route;
    logic [2:0]         words_m1;
    logic [ModeW-1:0]   mode;
    logic [SeqW-1:0]    seq;
    logic               paired;
    logic               copy;
  } ppn_inj_cmd_t;

  // time base view shared inside a tile
  typedef struct packed {
    logic              running;
    logic              boundary;
    logic [TickW-1:0]  tick;
    logic [CycleW-1:0] cycle;
    logic [TimeW-1:0]  now;
  } ppn_time_t;

  // config bus
  typedef enum logic [2:0] {
    CfgSched     = 3'd0,
    CfgWindow    = 3'd1,
    CfgRoute     = 3'd2,
    CfgGuardRoot = 3'd3
  } ppn_cfg_target_e;

  typedef struct packed {
    logic               valid;
    logic               write;
    logic [TileIdW-1:0] tile;
    logic [2:0]         target;
    logic [11:0]        addr;
    logic [EntryW-1:0]  wdata;
  } ppn_cfg_req_t;

  typedef struct packed {
    logic              ack;
    logic              err;
    logic [EntryW-1:0] rdata;
  } ppn_cfg_rsp_t;

  // control broadcast, registered to every tile with equal latency
  typedef struct packed {
    logic                start;
    logic                bank;
    logic                commit;
    logic [CycleW-1:0]   commit_cycle;
    logic [TickW-1:0]    cycle_last0;
    logic [TickW-1:0]    cycle_last1;
    logic [MaxTiles-1:0] resync;
    logic [MaxTiles-1:0] guard_clear;
    logic [3:0]          guard_cut_cycles;
    logic [15:0]         be_stall_limit;
  } ppn_ctl_t;

  // BE flits dropped at one tile in one tick: five router inputs and the ejector
  localparam int unsigned DropCountW = 3;

  // BE flits a router discards in one tick: two per input, from its VCs or its switch grant
  localparam int unsigned DiscardCountW = 4;

  // per-tile status toward ppn_regs
  typedef struct packed {
    logic                     running;
    logic                     bank_valid;
    logic                     bank;
    logic [ModeW-1:0]         mode;
    logic                     time_valid;
    logic                     fail_silent;
    logic                     tt_stopped;
    logic                     cut_off;
    logic                     overrun;
    logic                     ecc_fatal;
    logic                     ecc_corrected_entry;
    logic                     ecc_corrected_window;
    logic                     guard_event;
    logic                     collision;
    logic                     be_drop;
    logic [DropCountW-1:0]    be_drops;
    logic                     route_error;
    logic [1:0]               sched_errors;
    logic [DiscardCountW-1:0] be_discards;
    logic                     be_reject;
    logic                     mon_fail;
    logic                     mon_overrun;
    logic                     single_copy;
    logic                     decision_lost;
    logic                     pwr_deny;
    logic                     pwr_timeout;
    logic                     quiescent;
  } ppn_tile_stat_t;

  // start-up sync request from ppn_time to the injector
  typedef struct packed {
    logic               valid;
    logic [TileIdW-1:0] dst;
    logic [TimeW-1:0]   epoch;
  } ppn_sync_cmd_t;

  // sync message handed from the ejector to ppn_time on its publish tick
  typedef struct packed {
    logic               valid;
    logic               startup;
    logic [TileIdW-1:0] src;
    logic [3:0]         hops;
    logic [WordsW-1:0]  words;
    logic [DataW-1:0]   word0;
    logic [DataW-1:0]   word1;
  } ppn_sync_rx_t;

  // monitor results, also the RX status class code
  typedef enum logic [2:0] {
    ResultGood       = 3'd0,
    ResultOmission   = 3'd1,
    ResultCorruption = 3'd2,
    ResultDelay      = 3'd3,
    ResultMisroute   = 3'd4
  } ppn_result_e;

  // TT arrival at the ejector: the head on the tick it arrives, the end on the publish tick
  typedef struct packed {
    logic      valid;
    ppn_head_t head;
  } ppn_arrival_head_t;

  typedef struct packed {
    logic valid;
    logic crc_ok;
    logic dst_ok;
  } ppn_arrival_end_t;

  // tile report: eight payload words, twelve failure records of 30 bits
  localparam int unsigned ReportRecords = 12;
  localparam int unsigned RecordW = 30;
  localparam int unsigned RecordRouteW = 24;
  localparam int unsigned RecordFieldLsb = 128 + 16;

  typedef struct packed {
    logic [RecordRouteW-1:0] route;
    logic [TileIdW-1:0]      src;
    logic [1:0]              cls;
  } ppn_record_t;

  typedef logic [MaxWords-1:0][DataW-1:0] ppn_payload_t;

  // a report or decision taken off the network, on its publish tick
  typedef struct packed {
    logic               valid;
    logic [TileIdW-1:0] src;
    ppn_payload_t       words;
  } ppn_msg_rx_t;

  // decision word 0
  typedef struct packed {
    logic [7:0]        spare;
    logic [CtxW-1:0]   ctx;
    logic              spare_mode;
    logic [ModeW-1:0]  mode;
    logic [CycleW-1:0] cycle;
  } ppn_decision_t;

  // path decoder latency, ticks from route to resource vector
  localparam int unsigned PathDecLatency = 2;

  // diagnosis: ticks from the evaluation tick to a name or group, and to the fault field
  localparam int unsigned DiagEvalTicks = 96;

  // manager settings from ppn_regs
  typedef struct packed {
    logic [3:0]        weight;
    logic [3:0]        decay;
    logic [7:0]        threshold;
    logic [7:0]        margin;
    logic [TickW-1:0]  eval_tick0;
    logic [TickW-1:0]  eval_tick1;
    logic              fence_set;
    logic              fence_clear;
    logic [ResIdW-1:0] fence_id;
  } ppn_mgr_cfg_t;

  // fault log entry classes beyond the monitor results
  localparam logic [2:0] LogAmbiguous = 3'd5;
  localparam logic [2:0] LogFenceRefused = 3'd6;
  localparam logic [2:0] LogManualFence = 3'd7;

  typedef struct packed {
    logic              valid;
    logic [2:0]        cls;
    logic [ResIdW-1:0] resource;
    logic [TickW:0]    cycle;
  } ppn_log_t;

  // default tile AXI4 and APB4 structs, used as type parameters
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxiAddrW = 16;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiAddrW-1:0] addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
  } ppn_axi_ax_t;

  typedef struct packed {
    logic               aw_valid;
    ppn_axi_ax_t        aw;
    logic               w_valid;
    logic [DataW-1:0]   w_data;
    logic [DataW/8-1:0] w_strb;
    logic               w_last;
    logic               b_ready;
    logic               ar_valid;
    ppn_axi_ax_t        ar;
    logic               r_ready;
  } ppn_axi_req_t;

  typedef struct packed {
    logic              aw_ready;
    logic              w_ready;
    logic              b_valid;
    logic [AxiIdW-1:0] b_id;
    logic [1:0]        b_resp;
    logic              ar_ready;
    logic              r_valid;
    logic [AxiIdW-1:0] r_id;
    logic [DataW-1:0]  r_data;
    logic [1:0]        r_resp;
    logic              r_last;
  } ppn_axi_rsp_t;

  localparam logic [1:0] AxiBurstFixed = 2'b00;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [1:0] AxiBurstWrap = 2'b10;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;

  typedef struct packed {
    logic        psel;
    logic        penable;
    logic        pwrite;
    logic [31:0] paddr;
    logic [2:0]  pprot;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
  } ppn_apb_req_t;

  typedef struct packed {
    logic        pready;
    logic [31:0] prdata;
    logic        pslverr;
  } ppn_apb_rsp_t;

  // route helpers
  function automatic logic [RouteW-1:0] route_shift(logic [RouteW-1:0] route);
    return {2'b00, route[RouteW-1:2]};
  endfunction

  function automatic logic [1:0] turn_dir(logic [1:0] heading, logic [1:0] turn);
    unique case (ppn_turn_e'(turn))
      TurnStraight: return heading;
      TurnLeft: return heading - 2'd1;
      TurnRight: return heading + 2'd1;
      default: return heading;
    endcase
  endfunction

  // mesh geometry: the tile beyond a port (num_tiles when off the mesh), and the port facing back
  function automatic int unsigned mesh_neighbour(ppn_cfg_t cfg, int unsigned tile,
                                                 int unsigned port);
    int unsigned x;
    int unsigned y;
    x = tile % cfg.mesh_x;
    y = tile / cfg.mesh_x;
    unique case (port)
      int'(PortNorth): return (y == 0) ? num_tiles(cfg) : tile - cfg.mesh_x;
      int'(PortEast): return (x == cfg.mesh_x - 1) ? num_tiles(cfg) : tile + 1;
      int'(PortSouth): return (y == cfg.mesh_y - 1) ? num_tiles(cfg) : tile + cfg.mesh_x;
      int'(PortWest): return (x == 0) ? num_tiles(cfg) : tile - 1;
      default: return tile;
    endcase
  endfunction

  function automatic int unsigned port_opposite(int unsigned port);
    return (port + 2) % 4;
  endfunction

  // resource ids
  localparam int unsigned RouterResBase = 16;
  localparam int unsigned LinkResBase = 32;

  // the link that leaves a tile's router through a mesh port
  function automatic int unsigned link_res_id(ppn_cfg_t cfg, int unsigned tile, int unsigned port);
    int unsigned x;
    int unsigned y;
    int unsigned vbase;
    x = tile % cfg.mesh_x;
    y = tile / cfg.mesh_x;
    vbase = LinkResBase + 2 * (cfg.mesh_x - 1) * cfg.mesh_y;
    unique case (port)
      int'(PortEast): return LinkResBase + 2 * ((cfg.mesh_x - 1) * y + x);
      int'(PortWest): return LinkResBase + 2 * ((cfg.mesh_x - 1) * y + x - 1) + 1;
      int'(PortSouth): return vbase + 2 * (cfg.mesh_x * y + x);
      int'(PortNorth): return vbase + 2 * (cfg.mesh_x * (y - 1) + x) + 1;
      default: return 0;
    endcase
  endfunction

endpackage
