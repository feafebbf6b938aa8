module tb_mon #(
    // the densest list with the RX port contended throughout (dv/unit/mon_dense)
    parameter bit    DenseContended = 1'b0,
    parameter string Name           = "tb_mon"
);

  import ppn_pkg::*;

  localparam ppn_cfg_t Cfg = PpnDefaultCfg;
  localparam int unsigned TileId = 6;
  localparam int unsigned Master = 0;
  localparam int unsigned MeshX = 4;
  localparam int unsigned MeshY = 4;
  localparam int unsigned Tiles = MeshX * MeshY;
  localparam int unsigned Window = 4;
  // a head leaves the destination router this many ticks plus one per word before its publish tick
  localparam int unsigned HeadToPublish = 2 + 3;
  localparam int unsigned Records = 12;
  localparam int unsigned RspDelay = 2;
  localparam int unsigned StartTick = 40;
  localparam int unsigned WatchdogCycles = 200_000;
  // neighbours of the tile, each one hop away
  localparam int unsigned DenseSources[3] = '{2, 5, 7};

  // result codes
  localparam int unsigned Good = 0;
  localparam int unsigned Omission = 1;
  localparam int unsigned Corruption = 2;
  localparam int unsigned Delay = 3;
  localparam int unsigned Misroute = 4;

  typedef enum int unsigned {
    VarGood,
    VarEarly,
    VarLate,
    VarFarEarly,
    VarFarLate,
    VarStale,
    VarWrongMode,
    VarWrongDst,
    VarCorrupt,
    VarTruncated,
    VarDropped,
    VarDuplicate,
    VarMismatch,
    VarCorruptDst,
    VarWrongDstFirst,
    VarWrongCopy,
    NumVariants
  } variant_e;

  typedef enum int unsigned {
    CycleNormal,
    CycleStopped,
    CycleOverflow,
    CycleSaturate,
    CycleUnexpected,
    CycleStarved,
    CycleFatal,
    CycleBadList,
    CycleSpill,
    CycleOrder,
    CycleUnfinished,
    CycleDense,
    CycleStopMid,
    CyclePair,
    NumKinds
  } cycle_kind_e;

  typedef enum int unsigned {
    GrantFree,
    GrantContended,
    GrantStarved,
    GrantLateStart
  } grant_e;

  typedef struct {
    int unsigned instant;
    int unsigned src;
    int unsigned port;
    int unsigned words;
    logic [25:0] route;
    int unsigned addr;
    bit paired;
    bit copy;
  } rx_ent_t;

  typedef struct {
    int h;
    int e;
    int unsigned last;
    int unsigned src;
    int unsigned dst;
    int unsigned port;
    int unsigned kind;
    int unsigned words;
    int unsigned seq;
    int unsigned mode;
    bit copy;
    bit crc_ok;
    bit dst_ok;
    bit mismatch;
    int match;
    int unsigned cls;
  } arrival_t;

  typedef struct {
    int unsigned cls;
    int unsigned src;
    logic [23:0] route;
  } result_t;

  typedef struct {
    cycle_kind_e kind;
    int unsigned bank;
    int unsigned mode;
    grant_e grant;
    bit stopped;
    int unsigned scenario;
  } cycle_cfg_t;

  typedef struct {
    logic [79:0] good;
    logic [29:0] records[Records];
    int unsigned count;
    int unsigned overflow;
    bit stopped;
  } report_t;

  logic clk;
  logic rst_n;
  ppn_time_t tm;
  logic running;
  logic bank;
  logic [ModeW-1:0] mode;
  logic tt_stopped;
  ppn_inj_cmd_t inj_cmd;
  logic [CtxW-1:0] events;
  logic rx_req;
  logic [BankAddrW-1:0] rx_addr;
  logic rx_gnt;
  logic rx_rsp_valid;
  logic [EntryW-1:0] rx_rsp_data;
  logic rx_rsp_fatal;
  ppn_arrival_head_t arrival_head;
  ppn_arrival_end_t arrival_end;
  logic sync_mismatch;
  logic [2:0] rx_class;
  logic rx_paired;
  logic rx_veto;
  logic single_copy;
  logic timed_ok;
  ppn_payload_t report;
  ppn_msg_rx_t report_local;
  logic fail_pulse;
  logic overrun;

  ppn_mon #(
      .Cfg   (Cfg),
      .TileId(TileId)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .time_i         (tm),
      .running_i      (running),
      .bank_i         (bank),
      .mode_i         (mode),
      .tt_stopped_i   (tt_stopped),
      .inj_cmd_i      (inj_cmd),
      .events_i       (events),
      .rx_req_o       (rx_req),
      .rx_addr_o      (rx_addr),
      .rx_gnt_i       (rx_gnt),
      .rx_rsp_valid_i (rx_rsp_valid),
      .rx_rsp_data_i  (rx_rsp_data),
      .rx_rsp_fatal_i (rx_rsp_fatal),
      .arrival_head_i (arrival_head),
      .arrival_end_i  (arrival_end),
      .sync_mismatch_i(sync_mismatch),
      .rx_class_o     (rx_class),
      .rx_paired_o    (rx_paired),
      .rx_veto_o      (rx_veto),
      .single_copy_o  (single_copy),
      .timed_ok_o     (timed_ok),
      .report_o       (report),
      .report_local_o (report_local),
      .fail_o         (fail_pulse),
      .overrun_o      (overrun)
  );

  // image
  int unsigned cycle_len[2];
  bit header_valid[2][8];
  logic [15:0] rx_marks[2][8];
  rx_ent_t lists[2][8][$];
  logic [69:0] image[2][1024];
  bit image_used[2][1024];
  bit image_fatal[2][1024];
  int unsigned fatal_addr;
  int unsigned bad_list_mode;

  // events per absolute tick
  ppn_arrival_head_t head_at[longint];
  ppn_arrival_end_t end_at[longint];
  int unsigned class_at[longint];
  bit timed_at[longint];
  bit mismatch_at[longint];
  bit fail_at[longint];
  bit paired_at[longint];
  bit veto_at[longint];
  bit single_at[longint];
  ppn_inj_cmd_t cmd_at[longint];
  report_t expected[longint];

  // time base and run state
  longint abs_tick;
  bit run;
  longint unsigned cycle;
  int unsigned tick;
  longint cycle_base;
  cycle_cfg_t plan[$];
  cycle_cfg_t now_cfg;
  int plan_index;
  bit sched_running;
  int unsigned stop_tick;

  // RAM port model
  bit pending;
  longint rsp_tick;
  int unsigned rsp_addr;
  bit last_denied;
  int unsigned cycle_reads;
  longint starve_from;
  longint starve_until;

  // overrun expectations
  longint overrun_lo;
  longint overrun_hi;
  int unsigned overruns_expected;
  int unsigned overruns_seen;

  // report checks
  longint cut_tick;
  logic [CtxW-1:0] cut_events;
  bit cut_done;

  // counters
  int unsigned cycles;
  int unsigned seed;
  int unsigned checks;
  int unsigned seen_variant[NumVariants];
  int unsigned seen_class[5];
  int unsigned seen_kind[NumKinds];
  int unsigned unexpected_count;
  int unsigned foreign_syncs;
  int unsigned first_tick_heads;
  int unsigned timed_count;
  int unsigned spill_records;
  int unsigned overflow_max;
  int unsigned reads;
  int unsigned stopped_reports;

  // pairs
  int unsigned single_count;
  int unsigned seen_single[5];
  int unsigned both_good;
  int unsigned both_failed;
  int unsigned b_first_published;
  int unsigned b_first_failed;
  int unsigned same_buffer_pairs;
  int unsigned unmarked_cycles;
  int unsigned reuse_arms;
  int unsigned lone_arms;
  int unsigned lone_same_tick;
  int unsigned meets;
  int unsigned pairs_checked;

  // arms of the running cycle, in list order
  int unsigned arm_index;
  bit arm_count_due;
  int unsigned arms_checked;
  int unsigned arms_on_last_tick;
  int unsigned dense_cycles;
  int unsigned dropped_reads;

  task automatic fail(input string msg);
    $display("FAIL %s: %s (cycle %0d tick %0d abs %0d)", Name, msg, cycle, tick, abs_tick);
    $fatal(1, "%s failed", Name);
  endtask

  // clock and watchdog
  initial begin
    clk    = 1'b0;
    cycles = 0;
    forever begin
      #5 clk = ~clk;
      if (clk) begin
        cycles++;
        if (cycles > WatchdogCycles) begin
          fail("watchdog expired");
        end
      end
    end
  end

  `include "tb_mesh_walk.svh"

  function automatic logic [25:0] random_route(int unsigned src);
    int x;
    int y;
    int unsigned heading;
    int unsigned hops;
    int unsigned options[$];
    logic [25:0] route;
    hops  = $urandom_range(12, 1);
    route = '0;
    x     = src % MeshX;
    y     = src / MeshX;
    for (int unsigned hop = 0; hop < hops; hop++) begin
      options.delete();
      for (int unsigned t = 0; t < ((hop == 0) ? 4 : 3); t++) begin
        if (!leaves_mesh(x, y, (hop == 0) ? t : turned(heading, t))) begin
          options.push_back(t);
        end
      end
      route[2*hop+:2] = 2'(options[$urandom_range(options.size()-1)]);
      heading = (hop == 0) ? route[1:0] : turned(heading, route[2*hop+:2]);
      move(heading, x, y);
    end
    route[2*hops+:2] = 2'd3;
    return route;
  endfunction

  // entry layouts as the specification gives them
  function automatic logic [69:0] pack_header(int unsigned rx_root, bit valid, logic [15:0] marks);
    logic [69:0] e;
    e = '0;
    e[9:0] = 10'd8;
    e[19:10] = rx_root[9:0];
    e[29:20] = 10'd9;
    e[30] = valid;
    e[63:48] = marks;
    // the TX marking belongs to the scheduler and must not change what the monitor arms
    e[47:32] = 16'($urandom());
    return e;
  endfunction

  function automatic logic [69:0] pack_rx(rx_ent_t x, int unsigned next, int unsigned kind);
    logic [69:0] e;
    e = '0;
    e[1:0] = kind[1:0];
    e[21:2] = x.instant[19:0];
    e[31:22] = next[9:0];
    e[57:32] = x.route;
    e[61:58] = x.src[3:0];
    e[66:62] = x.port[4:0];
    e[69:67] = 3'(x.words - 1);
    return e;
  endfunction

  function automatic int unsigned kind_of(int unsigned port);
    case (port)
      16: return 1;
      17: return 2;
      18: return 3;
      19: return 4;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned words_of(int unsigned port);
    case (port)
      16: return 2;
      17: return 1;
      18: return 8;
      19: return 2;
      default: return $urandom_range(8, 1);
    endcase
  endfunction

  function automatic rx_ent_t make_entry(int unsigned instant, int unsigned port, int unsigned src);
    rx_ent_t x;
    x.instant = instant;
    x.port    = port;
    x.src     = src;
    x.words   = words_of(port);
    x.route   = random_route(src);
    x.addr    = 0;
    x.paired  = 1'b0;
    x.copy    = 1'b0;
    return x;
  endfunction

  function automatic int unsigned random_src();
    int unsigned src;
    do begin
      src = $urandom_range(Tiles - 1);
    end while (src == TileId || src == Master);
    return src;
  endfunction

  function automatic rx_ent_t random_entry(int unsigned instant);
    int unsigned port;
    port = $urandom_range(19);
    if (port == 16) begin
      return make_entry(instant, port, Master);
    end
    return make_entry(instant, port, random_src());
  endfunction

  // a list spread over the cycle, one sync among it
  task automatic random_list(int unsigned b, int unsigned m, int unsigned first,
                             int unsigned gap_lo, int unsigned gap_hi);
    int unsigned instant;
    bit sync_done;
    instant   = first;
    sync_done = 1'b0;
    while (instant + Window + 20 < cycle_len[b]) begin
      if (!sync_done && $urandom_range(2) == 0) begin
        lists[b][m].push_back(make_entry(instant, 16, Master));
        sync_done = 1'b1;
      end else begin
        lists[b][m].push_back(random_entry(instant));
      end
      instant += $urandom_range(gap_hi, gap_lo);
    end
  endtask

  // copies of the pair lists in list order: P0 A and B, P1, P2 (copy B first), P3, then P4 after the
  // six unmarked entries, and P5, whose copy B is omitted on the publish tick of its copy A
  localparam int unsigned PairCopies = 12;
  localparam int unsigned PairScenarios = 5;
  localparam int unsigned PairRandom = PairScenarios;
  localparam int unsigned PairUnmarked = 100;
  localparam variant_e PairPlan[PairScenarios][PairCopies] = '{
      '{
          VarGood,
          VarGood,
          VarGood,
          VarGood,
          VarGood,
          VarGood,
          VarGood,
          VarGood,
          VarGood,
          VarGood,
          VarGood,
          VarDropped
      },
      '{
          VarDropped,
          VarGood,
          VarCorrupt,
          VarGood,
          VarGood,
          VarLate,
          VarGood,
          VarDropped,
          VarGood,
          VarGood,
          VarCorrupt,
          VarDropped
      },
      '{
          VarLate,
          VarGood,
          VarDropped,
          VarCorrupt,
          VarGood,
          VarCorrupt,
          VarWrongMode,
          VarGood,
          VarWrongCopy,
          VarGood,
          VarGood,
          VarDropped
      },
      '{
          VarStale,
          VarGood,
          VarCorrupt,
          VarLate,
          VarDropped,
          VarGood,
          VarDropped,
          VarDropped,
          VarDropped,
          VarWrongMode,
          VarDropped,
          VarDropped
      },
      '{
          VarGood,
          VarWrongCopy,
          VarTruncated,
          VarGood,
          VarEarly,
          VarGood,
          VarGood,
          VarStale,
          VarGood,
          VarDropped,
          VarLate,
          VarDropped
      }
  };
  localparam variant_e PairPool[11] = '{
      VarGood,
      VarGood,
      VarGood,
      VarDropped,
      VarCorrupt,
      VarLate,
      VarEarly,
      VarStale,
      VarWrongMode,
      VarTruncated,
      VarWrongCopy
  };

  function automatic variant_e pair_variant(cycle_cfg_t cfg, int i);
    int copy;
    if (cfg.scenario == PairUnmarked) begin
      return (i == 1) ? VarWrongCopy : VarGood;
    end
    copy = (i < 8) ? i : (i >= 14) ? i - 6 : -1;
    if (copy >= int'(PairCopies)) begin
      $fatal(1, "%s: pair list entry %0d has no variant", Name, i);
    end
    if (copy < 0) begin
      return VarGood;
    end
    if (cfg.scenario >= PairRandom) begin
      return PairPool[$urandom_range(10)];
    end
    return PairPlan[cfg.scenario][copy];
  endfunction

  // the list holds a pair at the earlier of its two instants, copy A first
  task automatic add_pair(int unsigned b, int unsigned m, int unsigned src, int unsigned port,
                          int unsigned words, int unsigned instant_a, int unsigned instant_b);
    rx_ent_t x;
    x        = make_entry(instant_a, port, src);
    x.words  = words;
    x.paired = 1'b1;
    lists[b][m].push_back(x);
    x.instant = instant_b;
    x.route   = random_route(src);
    x.copy    = 1'b1;
    lists[b][m].push_back(x);
    rx_marks[b][m][port] = 1'b1;
  endtask

  // entries at random addresses, linked in instant order
  task automatic write_list(int unsigned b, int unsigned m);
    int unsigned addr;
    int unsigned root;
    root = 0;
    for (int i = lists[b][m].size() - 1; i >= 0; i--) begin
      do begin
        addr = $urandom_range(1023, 8);
      end while (image_used[b][addr]);
      image_used[b][addr] = 1'b1;
      lists[b][m][i].addr = addr;
      image[b][addr] =
          pack_rx(lists[b][m][i], root, (m == bad_list_mode && b == 0 && i == 2) ? 0 : 1);
      root = addr;
    end
    image[b][m] = pack_header(root, header_valid[b][m], rx_marks[b][m]);
  endtask

  task automatic build_image();
    int unsigned instant;
    rx_ent_t x;
    for (int b = 0; b < 2; b++) begin
      for (int a = 0; a < 1024; a++) begin
        image[b][a] = {$urandom(), $urandom(), $urandom()};
        image_used[b][a] = a < 8;
        image_fatal[b][a] = 1'b0;
      end
      for (int m = 0; m < 8; m++) begin
        lists[b][m].delete();
        header_valid[b][m] = 1'b0;
        rx_marks[b][m] = '0;
      end
    end
    cycle_len[0]  = 400;
    cycle_len[1]  = 1024;
    bad_list_mode = 5;

    // bank 0 mode 0: random spread list
    random_list(0, 0, $urandom_range(60, 40), 32, 44);

    // mode 1: the earliest possible head on tick 7, a back-to-back run, a sync at the rule 3 limit
    x = make_entry(13, 3, random_src());
    x.words = 1;
    lists[0][1].push_back(x);
    // publish ticks of a back-to-back run are one message length apart
    instant = 60;
    for (int n = 0; n < 6; n++) begin
      x = make_entry(0, $urandom_range(15), random_src());
      instant += (n == 0) ? 0 : x.words + 2;
      x.instant = instant;
      lists[0][1].push_back(x);
    end
    instant += 40;
    while (instant + 60 < cycle_len[0]) begin
      x = random_entry(instant);
      if (x.port == 16) begin
        x = make_entry(instant, 9, random_src());
      end
      lists[0][1].push_back(x);
      instant += $urandom_range(44, 32);
    end
    lists[0][1].push_back(make_entry(cycle_len[0] - Window - 1, 16, Master));

    // mode 2: sixteen entries for the overflow
    for (int n = 0; n < 16; n++) begin
      lists[0][2].push_back(random_entry(40 + 20 * n));
    end

    // mode 3 empty, mode 4 not valid, mode 5 with a TX entry third in its list
    random_list(0, 5, 50, 32, 44);

    // mode 6: one source and port twice with overlapping head windows, then two expectations
    // closer than a legal schedule allows, so that two omissions wait on one tick
    x = make_entry(100, 7, random_src());
    x.words = 1;
    lists[0][6].push_back(x);
    x.instant = 103;
    x.route   = random_route(x.src);
    lists[0][6].push_back(x);
    x = make_entry(200, 8, random_src());
    x.words = 1;
    lists[0][6].push_back(x);
    x = make_entry(201, 9, random_src());
    x.words = 1;
    lists[0][6].push_back(x);

    random_list(1, 0, $urandom_range(60, 40), 40, 90);

    // bank 1 mode 2: the densest list the schedule rules allow, one-word messages from TX instant 1
    // on, whose heads follow each other on the eject link every three ticks from tick 7 to the
    // rule 3 limit
    for (int unsigned n = 0; 13 + 3 * n + Window < cycle_len[1]; n++) begin
      x = make_entry(13 + 3 * n, 0, DenseSources[n%3]);
      x.words = 1;
      lists[1][2].push_back(x);
    end

    // bank 1 modes 3, 5 and 6: two pairs of buffer 5 from one source, a pair whose copy B comes
    // first, and a pair whose copy B still waits when the slot of its copy A is armed again, by copy
    // A of the next pair. In mode 3 that copy A is still waiting when the copy B ahead of it is
    // decided. In mode 5 it is decided before its own copy B finds a slot, and in mode 6 on the tick
    // its copy B is armed when the port is free.
    begin
      int unsigned src_same;
      int unsigned src_first;
      int unsigned src_reuse;
      int unsigned src_last;
      int unsigned src_meet;
      src_meet  = random_src();
      src_same  = random_src();
      src_first = random_src();
      src_reuse = random_src();
      src_last  = random_src();
      for (int m = 3; m <= 6; m++) begin
        if (m == 4) begin
          continue;
        end
        add_pair(1, m, src_same, 5, 2, 100, 120);
        add_pair(1, m, src_same, 5, 2, 170, 190);
        add_pair(1, m, src_first, 9, 2, 262, 240);
        add_pair(1, m, src_reuse, 11, 1, 400, 470);
        for (int n = 0; n < 6; n++) begin
          x = make_entry(410 + 8 * n, 1 + n % 3, DenseSources[n%3]);
          x.words = 1;
          lists[1][m].push_back(x);
        end
        case (m)
          3: add_pair(1, m, src_last, 12, 1, 480, 510);
          5: add_pair(1, m, src_last, 12, 1, 455, 500);
          default: add_pair(1, m, src_last, 12, 1, 473, 500);
        endcase
        add_pair(1, m, src_meet, 14, 1, 600, 601);
      end

      // mode 4: the same buffers unmarked, one entry each
      foreach (lists[1][3][i]) begin
        if (!lists[1][3][i].copy) begin
          x = lists[1][3][i];
          x.paired = 1'b0;
          lists[1][4].push_back(x);
        end
      end
    end

    for (int m = 0; m < 7; m++) begin
      header_valid[0][m] = m != 4;
      write_list(0, m);
    end
    header_valid[1][0] = 1'b1;
    header_valid[1][1] = 1'b1;
    header_valid[1][2] = 1'b1;
    header_valid[1][3] = 1'b1;
    header_valid[1][4] = 1'b1;
    header_valid[1][5] = 1'b1;
    header_valid[1][6] = 1'b1;
    write_list(1, 0);
    write_list(1, 1);
    write_list(1, 2);
    write_list(1, 3);
    write_list(1, 4);
    write_list(1, 5);
    write_list(1, 6);
  endtask

  // the eject link carries one flit per tick, so an arrival is placed only where it is free
  bit link_busy[longint];

  function automatic bit link_free(longint base, int h, int unsigned last);
    for (int t = h; t <= int'(last); t++) begin
      if (link_busy.exists(base + t)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic arrival_t arrival_for(rx_ent_t x, int h, int unsigned c_seq,
                                           int unsigned c_mode);
    arrival_t a;
    a.h        = h;
    a.last     = h + x.words + 1;
    a.e        = a.last + 4;
    a.src      = x.src;
    a.dst      = TileId;
    a.port     = x.port;
    a.kind     = kind_of(x.port);
    a.words    = x.words;
    a.seq      = c_seq;
    a.mode     = c_mode;
    a.copy     = x.copy;
    a.crc_ok   = 1'b1;
    a.dst_ok   = 1'b1;
    a.mismatch = 1'b0;
    a.match    = -1;
    a.cls      = Good;
    return a;
  endfunction

  // the model: match, classify, decide one result per tick, fill the event tables
  task automatic model_cycle(cycle_cfg_t cfg, longint base, longint unsigned c, rx_ent_t ex[$],
                             arrival_t arr[$], bit checking, int unsigned stop_at);
    bit claimed[$];
    bit decided[$];
    int settle[$];
    bit settle_end[$];
    bit published[$];
    int unsigned ex_class[$];
    result_t at_tick[int];
    report_t rep;
    int unsigned seq;
    int unsigned len;
    len = cycle_len[cfg.bank];
    seq = c % 256;
    foreach (ex[i]) begin
      claimed.push_back(1'b0);
      decided.push_back(1'b0);
      settle.push_back(-1);
      settle_end.push_back(1'b0);
      published.push_back(1'b0);
      ex_class.push_back(Omission);
    end
    arr.sort() with (item.h);

    // match each head for this tile against the expectations whose head window holds it, lowest
    // instant first
    foreach (arr[n]) begin
      arr[n].match = -1;
      foreach (ex[i]) begin
        int eh;
        eh = int'(ex[i].instant) - int'(ex[i].words) - int'(HeadToPublish);
        if (!claimed[i] && arr[n].dst == TileId && ex[i].src == arr[n].src
            && ex[i].port == arr[n].port && ex[i].copy == arr[n].copy
            && arr[n].h >= eh - int'(Window) && arr[n].h <= eh + int'(Window)) begin
          claimed[i]   = 1'b1;
          arr[n].match = i;
          break;
        end
      end
      if (arr[n].match < 0) begin
        arr[n].cls = Misroute;
      end else if (!arr[n].crc_ok) begin
        arr[n].cls = Corruption;
      end else if (arr[n].mode != cfg.mode) begin
        arr[n].cls = Misroute;
      end else if (arr[n].e != int'(ex[arr[n].match].instant) || arr[n].seq != seq) begin
        arr[n].cls = Delay;
      end else begin
        arr[n].cls = Good;
      end
    end

    // event tables
    foreach (arr[n]) begin
      ppn_arrival_head_t hd;
      ppn_arrival_end_t en;
      bit live;
      if (n > 0 && (arr[n].h <= int'(arr[n-1].last) || arr[n].e <= arr[n-1].e)) begin
        fail($sformatf("testbench placed overlapping arrivals at %0d and %0d", arr[n-1].h, arr[n].h
             ));
      end
      hd = '0;
      hd.valid = 1'b1;
      hd.head.src = 4'(arr[n].src);
      hd.head.dst = 4'(arr[n].dst);
      hd.head.port = 5'(arr[n].port);
      hd.head.seq = 8'(arr[n].seq);
      hd.head.mode = 3'(arr[n].mode);
      hd.head.words = 4'(arr[n].words);
      hd.head.kind = 3'(arr[n].kind);
      hd.head.hops = 4'($urandom_range(12, 1));
      hd.head.copy = arr[n].copy;
      head_at[base+arr[n].h] = hd;
      en.valid = 1'b1;
      en.crc_ok = arr[n].crc_ok;
      en.dst_ok = arr[n].dst_ok;
      end_at[base+arr[n].e] = en;
      live = checking && arr[n].e < int'(stop_at);
      class_at[base+arr[n].e] = live ? arr[n].cls : Good;
      timed_at[base+arr[n].e] = live && arr[n].cls == Good && arr[n].kind != 1;
      if (arr[n].mismatch) begin
        mismatch_at[base+arr[n].e+2] = 1'b1;
      end
      if (live && arr[n].cls == Good && arr[n].kind != 1) begin
        timed_count++;
      end
    end

    // arrival results two ticks after the publish tick, where a checked sync may turn into a delay
    foreach (arr[n]) begin
      result_t r;
      r.cls = arr[n].cls;
      if (arr[n].kind == 1 && r.cls == Good && arr[n].mismatch) begin
        r.cls = Delay;
      end
      r.src = arr[n].match < 0 ? arr[n].src : ex[arr[n].match].src;
      r.route = arr[n].match < 0 ? '0 : ex[arr[n].match].route[23:0];
      at_tick[arr[n].e+2] = r;
    end

    // omissions take the ticks left free, oldest expectation first
    for (int t = 0; t < int'(len) + 4; t++) begin
      if (!at_tick.exists(t)) begin
        foreach (ex[i]) begin
          if (!claimed[i] && !decided[i] && t >= int'(ex[i].instant) - int'(ex[i].words)) begin
            result_t r;
            decided[i] = 1'b1;
            settle[i] = t;
            r.cls = Omission;
            r.src = ex[i].src;
            r.route = ex[i].route[23:0];
            at_tick[t] = r;
            break;
          end
        end
      end
    end
    foreach (ex[i]) begin
      if (!claimed[i] && !decided[i]) begin
        fail("model left an expectation without a result");
      end
    end

    // a copy is published when good and its partner was not, in end order
    foreach (arr[n]) begin
      int i;
      int partner;
      i = arr[n].match;
      if (i < 0 || !ex[i].paired || !checking || arr[n].e >= int'(stop_at)) begin
        continue;
      end
      partner = ex[i].copy ? i - 1 : i + 1;
      settle[i] = arr[n].e;
      settle_end[i] = 1'b1;
      ex_class[i] = arr[n].cls;
      published[i] = arr[n].cls == Good && !published[partner];
      paired_at[base+arr[n].e] = 1'b1;
      veto_at[base+arr[n].e] = !published[i];
    end

    // the copy settled later carries the single-copy pulse with its result, an arrival ahead of an
    // omission on one tick
    for (int i = 0; i + 1 < ex.size(); i++) begin
      int later;
      int decide;
      int pubs;
      int goods;
      int failed;
      if (!ex[i].paired || ex[i].copy || !checking) begin
        continue;
      end
      later  = (settle[i] > settle[i+1] || (settle[i] == settle[i+1] && settle_end[i])) ? i : i + 1;
      decide = settle_end[later] ? settle[later] + 2 : settle[later];
      pubs   = int'(published[i]) + int'(published[i+1]);
      goods  = int'(ex_class[i] == Good) + int'(ex_class[i+1] == Good);
      if (pubs != int'(goods != 0)) begin
        fail("model published a pair other than once per good copy");
      end
      pairs_checked++;
      // one copy good and published, the other failed
      if (goods == 1 && decide + 1 < int'(stop_at)) begin
        single_at[base+decide+2] = 1'b1;
        single_count++;
        failed = published[i] ? i + 1 : i;
        seen_single[ex_class[failed]]++;
        if (published[i+1] && settle[i+1] < settle[i]) begin
          b_first_published++;
        end
        if (published[i] && settle[i+1] < settle[i]) begin
          b_first_failed++;
        end
      end
      if (pubs == 0) begin
        both_failed++;
      end
      if (ex_class[i] == Good && ex_class[i+1] == Good) begin
        both_good++;
        if (settle[i+1] < settle[i]) begin
          b_first_published++;
        end
      end
      // two pairs of one buffer in one cycle, each published once
      for (int k = i + 2; k + 1 < ex.size(); k++) begin
        if (ex[k].paired && !ex[k].copy && ex[k].port == ex[i].port && ex[k].src == ex[i].src
            && pubs == 1 && int'(published[k]) + int'(published[k+1]) == 1) begin
          same_buffer_pairs++;
        end
      end
    end

    // records in the order decided
    rep.good = '0;
    rep.count = 0;
    rep.overflow = 0;
    rep.stopped = cfg.stopped || cfg.kind == CycleStopMid;
    foreach (rep.records[i]) begin
      rep.records[i] = '0;
    end
    // a result reaches the report one tick after its decision and is dropped once the tile stops
    foreach (at_tick[t]) begin
      if (!checking || t + 1 >= int'(stop_at)) begin
        continue;
      end
      seen_class[at_tick[t].cls]++;
      if (at_tick[t].cls == Good) begin
        rep.good |= path_of(at_tick[t].src, {2'b11, at_tick[t].route});
      end else begin
        fail_at[base+t+2] = 1'b1;
        if (t >= int'(len)) begin
          spill_records++;
        end
        if (rep.count < Records) begin
          rep.records[rep.count] = {at_tick[t].route, 4'(at_tick[t].src), 2'(at_tick[t].cls - 1)};
          rep.count++;
        end else if (rep.overflow < 255) begin
          rep.overflow++;
        end
      end
    end
    if (rep.overflow > overflow_max) begin
      overflow_max = rep.overflow;
    end
    expected[c] = rep;
  endtask

  // arrivals of one cycle by kind
  task automatic plan_cycle(cycle_cfg_t cfg, longint base, longint unsigned c);
    rx_ent_t ex[$];
    arrival_t arr[$];
    arrival_t a;
    int unsigned len;
    int unsigned seq;
    int unsigned stop_at;
    int unsigned first_head;
    bit checking;
    len = cycle_len[cfg.bank];
    seq = c % 256;
    ex = header_valid[cfg.bank][cfg.mode] ? lists[cfg.bank][cfg.mode] : ex;
    checking = !cfg.stopped;
    stop_at = len + 8;
    first_head = 0;
    link_busy.delete();
    seen_kind[cfg.kind]++;
    if (cfg.kind == CyclePair && rx_marks[cfg.bank][cfg.mode] == '0) begin
      unmarked_cycles++;
    end

    case (cfg.kind)
      CycleStarved, CycleFatal, CycleBadList: begin
        // nothing is checked once the walker has overrun, and the list's arrivals come after that
        checking   = 1'b0;
        first_head = (cfg.kind == CycleStarved) ? starve_until - base + 12 : 30;
      end
      CycleStopMid: begin
        stop_at = len / 2;
      end
      CycleUnfinished: begin
        // the walker is starved once eight entries are armed, so the rest are never expected
        while (ex.size() > 8) begin
          void'(ex.pop_back());
        end
        overrun_lo = base + len;
        overrun_hi = base + len + 2;
        overruns_expected++;
      end
      default: begin
      end
    endcase

    // a burst of heads on consecutive ticks, each ending the message before it, five in flight
    if (cfg.kind == CycleUnexpected) begin
      int h0;
      h0 = 100;
      for (int n = 0; n < 5; n++) begin
        a = '{
            h: h0 + n,
            e: h0 + n + 5,
            last: h0 + n,
            src: random_src(),
            dst: TileId,
            port: 20 + n,
            kind: 0,
            words: 1,
            seq: seq,
            mode: cfg.mode,
            copy: 1'b0,
            crc_ok: 1'b0,
            dst_ok: 1'b1,
            mismatch: 1'b0,
            match: -1,
            cls: Misroute
        };
        if (n == 4) begin
          a.last   = a.h + 2;
          a.e      = a.last + 4;
          a.crc_ok = 1'b1;
        end
        for (int t = a.h; t <= int'(a.last); t++) begin
          link_busy[base+t] = 1'b1;
        end
        arr.push_back(a);
        unexpected_count++;
      end
    end

    // arrivals nobody expects, in the gaps
    begin
      int unsigned extra;
      case (cfg.kind)
        CycleSaturate: extra = 300;
        CycleOverflow: extra = 5;
        CycleUnexpected: extra = 12;
        CycleNormal, CycleStopped: extra = $urandom_range(3);
        CycleOrder, CycleStopMid: extra = 1;
        default: extra = 0;
      endcase
      for (int n = 0; n < int'(extra); n++) begin
        int h;
        int unsigned tries;
        tries = 0;
        do begin
          h = (cfg.kind == CycleSaturate) ? 10 + 3 * n : $urandom_range(len - 30, 12);
          a.words = (cfg.kind == CycleSaturate) ? 1 : $urandom_range(3, 1);
          // the order cycle needs a result on the tick the first of the close pair expires, the
          // stop cycle one decided on the tick before the stop, which reaches the report stopped
          if (cfg.kind == CycleOrder) begin
            a.words = 1;
            h = 199 - 2 - 6;
          end else if (cfg.kind == CycleStopMid) begin
            a.words = 1;
            h = int'(stop_at) - 1 - 2 - 6;
          end
          a.h = h;
          a.last = h + a.words + 1;
          tries++;
        end while (!link_free(
            base, a.h, a.last
        ) && tries < 50);
        if (tries >= 50) begin
          if (cfg.kind inside {CycleOrder, CycleStopMid}) begin
            fail("testbench could not place a directed arrival");
          end
          continue;
        end
        a.e = a.last + 4;
        a.src = random_src();
        // port 20 and up never appears in a list
        a.port = 20 + $urandom_range(11);
        a.dst = TileId;
        a.kind = 0;
        a.seq = seq;
        a.mode = cfg.mode;
        a.copy = 1'b0;
        a.crc_ok = $urandom_range(1);
        a.dst_ok = 1'b1;
        a.mismatch = 1'b0;
        a.match = -1;
        for (int t = a.h; t <= int'(a.last); t++) begin
          link_busy[base+t] = 1'b1;
        end
        arr.push_back(a);
        unexpected_count++;
      end
    end

    // arrivals for the list, each with its variant
    foreach (ex[i]) begin
      variant_e v;
      int eh;
      int late;
      eh   = int'(ex[i].instant) - int'(ex[i].words) - int'(HeadToPublish);
      v    = VarGood;
      late = (cfg.kind == CycleSpill && i == ex.size() - 1) ? Window : $urandom_range(Window, 1);
      case (cfg.kind)
        CycleNormal, CycleStopped, CycleStopMid, CycleSpill: begin
          if (ex[i].instant > 20 && (cfg.bank != 0 || cfg.mode != 1 || ex[i].instant > 200)) begin
            v = variant_e'($urandom_range(VarDuplicate));
            if (ex[i].port == 16 && $urandom_range(2) == 0) begin
              v = VarMismatch;
            end else if ($urandom_range(12) == 0) begin
              v = VarCorruptDst;
            end else if ($urandom_range(8) == 0 && ex[i].words <= 2) begin
              v = VarWrongDstFirst;
            end
          end
          if (cfg.kind == CycleSpill && i == ex.size() - 1) begin
            v = VarLate;
          end
        end
        CycleOverflow: v = VarDropped;
        CycleOrder: v = (i < 2) ? VarGood : VarDropped;
        CyclePair: v = pair_variant(cfg, i);
        default: v = VarGood;
      endcase
      if (first_head != 0 && eh < int'(first_head) + 8) begin
        continue;
      end
      a = arrival_for(ex[i], eh, seq, cfg.mode);
      case (v)
        VarEarly: a = arrival_for(ex[i], eh - $urandom_range(Window, 1), seq, cfg.mode);
        VarLate: a = arrival_for(ex[i], eh + late, seq, cfg.mode);
        VarFarEarly:
        a = arrival_for(ex[i], eh - $urandom_range(Window + 4, Window + 1), seq, cfg.mode);
        VarFarLate:
        a = arrival_for(ex[i], eh + $urandom_range(Window + 4, Window + 1), seq, cfg.mode);
        VarStale: a.seq = (seq + 255) % 256;
        VarWrongMode: a.mode = (cfg.mode + 1 + $urandom_range(6)) % 8;
        VarWrongDst: begin
          a.dst_ok = 1'b0;
          a.dst = (TileId + 1 + $urandom_range(14)) % 16;
        end
        VarCorrupt: a.crc_ok = 1'b0;
        VarTruncated: begin
          a.crc_ok = 1'b0;
          a.last = a.h + 1;
          a.e = a.last + 4;
        end
        VarMismatch: a.mismatch = ex[i].port == 16;
        VarCorruptDst: begin
          a.crc_ok = 1'b0;
          a.dst_ok = 1'b0;
          a.dst = (TileId + 1 + $urandom_range(14)) % 16;
        end
        VarWrongCopy: a.copy = !a.copy;
        default: begin
        end
      endcase
      if (v == VarDropped) begin
        seen_variant[v]++;
        continue;
      end

      // a message for another tile with this source and port comes first, inside the window, and
      // must leave the expectation to the on-time message behind it
      if (v == VarWrongDstFirst) begin
        arrival_t d;
        d = a;
        d.h = a.h - int'(a.words) - 2;
        d.last = d.h + d.words + 1;
        d.e = d.last + 4;
        d.dst_ok = 1'b0;
        d.dst = (TileId + 1 + $urandom_range(14)) % 16;
        if (d.h > 8 && link_free(base, d.h, d.last) && link_free(base, a.h, a.last)
            && a.e < int'(len)) begin
          for (int t = d.h; t <= int'(d.last); t++) begin
            link_busy[base+t] = 1'b1;
          end
          arr.push_back(d);
        end else begin
          v = VarGood;
        end
      end
      // a sync from a tile other than the master comes first, inside the window of the master's
      // sync, and must be unexpected and leave the expectation to the master's sync behind it
      if (ex[i].port == 16 && v != VarWrongDstFirst &&
          (cfg.kind == CycleUnexpected || (cfg.kind == CycleNormal && $urandom_range(1) == 0))) begin
        arrival_t d;
        d = a;
        d.src = random_src();
        d.h = a.h - int'(a.words) - 2;
        d.last = d.h + d.words + 1;
        d.e = d.last + 4;
        if (d.h > 8 && link_free(base, d.h, d.last) && link_free(base, a.h, a.last)
            && a.e < int'(len)) begin
          for (int t = d.h; t <= int'(d.last); t++) begin
            link_busy[base+t] = 1'b1;
          end
          arr.push_back(d);
          unexpected_count++;
          if (checking) begin
            foreign_syncs++;
          end
        end
      end
      if (!link_free(base, a.h, a.last) || a.e >= int'(len)) begin
        a = arrival_for(ex[i], eh, seq, cfg.mode);
        v = VarGood;
        if (!link_free(base, a.h, a.last)) begin
          continue;
        end
      end
      seen_variant[v]++;
      for (int t = a.h; t <= int'(a.last); t++) begin
        link_busy[base+t] = 1'b1;
      end
      arr.push_back(a);
      if (a.h < 8 && checking) begin
        first_tick_heads++;
      end
      if (v == VarDuplicate) begin
        arrival_t d;
        d = a;
        d.h = a.last + 1;
        d.last = d.h + d.words + 1;
        d.e = d.last + 4;
        if (link_free(base, d.h, d.last) && d.e + 4 < int'(len)) begin
          for (int t = d.h; t <= int'(d.last); t++) begin
            link_busy[base+t] = 1'b1;
          end
          arr.push_back(d);
        end
      end
    end

    // results that reach the report after the boundary are dropped when the next cycle is stopped
    if (plan_index < plan.size() && plan[plan_index].stopped) begin
      stop_at = len;
    end
    model_cycle(cfg, base, c, ex, arr, checking, stop_at);
    if (!checking) begin
      report_t empty;
      empty.good = '0;
      empty.count = 0;
      empty.overflow = 0;
      empty.stopped = cfg.stopped;
      foreach (empty.records[i]) begin
        empty.records[i] = '0;
      end
      expected[c] = empty;
    end
  endtask

  // report payload as the interface gives it
  function automatic ppn_payload_t payload_of(report_t r, logic [7:0] ev);
    logic [511:0] flat;
    flat = '0;
    flat[7:0] = ev;
    flat[15:8] = 8'(r.overflow);
    flat[19:16] = 4'(r.count);
    flat[20] = r.stopped;
    flat[64+:80] = r.good;
    for (int i = 0; i < Records; i++) begin
      flat[144+30*i+:30] = r.records[i];
    end
    return ppn_payload_t'(flat);
  endfunction

  // commands of a cycle: a probe first, then the two report copies
  task automatic plan_commands(longint base, bit stopped);
    int unsigned  first;
    ppn_inj_cmd_t cmd;
    if (stopped) begin
      return;
    end
    first = $urandom_range(12, 4);
    cmd = '0;
    cmd.valid = 1'b1;
    cmd.port = PortNumProbe;
    cmd_at[base+first-1] = cmd;
    cmd.port = PortNumReport;
    cmd_at[base+first] = cmd;
    cmd_at[base+first+11] = cmd;
    cmd.port = 5'd3;
    cmd_at[base+first+25] = cmd;
  endtask

  // one tick, driven at the falling edge and checked once the combinational outputs settle
  task automatic step();
    @(negedge clk);
    abs_tick++;
    if (run) begin
      tm.boundary = 1'b0;
      if (tick + 1 >= cycle_len[now_cfg.bank] || abs_tick == cycle_base) begin
        if (abs_tick != cycle_base) begin
          cycle++;
        end
        tick = 0;
        tm.boundary = 1'b1;
      end else begin
        tick++;
      end
      tm.running = 1'b1;
      tm.tick = TickW'(tick);
      tm.cycle = CycleW'(cycle);
    end else begin
      tm.running  = 1'b0;
      tm.boundary = 1'b0;
    end
    tm.now = 64'(abs_tick);

    // new cycle
    if (run && tm.boundary) begin
      if (abs_tick != cycle_base) begin
        cycle_base = abs_tick;
      end
      now_cfg = plan[plan_index];
      plan_index++;
      bank = now_cfg.bank;
      mode = ModeW'(now_cfg.mode);
      tt_stopped = now_cfg.stopped;
      stop_tick = cycle_len[now_cfg.bank] + 8;
      image_fatal[0][fatal_addr] = now_cfg.kind == CycleFatal;
      cycle_reads = 0;
      arm_index = 0;
      arm_count_due = !(now_cfg.kind inside {CycleStarved, CycleFatal, CycleBadList, CycleUnfinished,
                                             CycleStopMid});
      if (now_cfg.kind == CycleDense) begin
        dense_cycles++;
      end
      cut_done = 1'b0;
      cut_tick = -1;
      starve_from = abs_tick;
      if (now_cfg.kind == CycleStarved) begin
        starve_until = abs_tick + lists[now_cfg.bank][now_cfg.mode][0].instant
                     - lists[now_cfg.bank][now_cfg.mode][0].words - HeadToPublish;
      end else if (now_cfg.kind == CycleUnfinished) begin
        starve_from  = abs_tick + 30;
        starve_until = abs_tick + cycle_len[now_cfg.bank];
      end else begin
        starve_until = 0;
      end
      if (now_cfg.kind inside {CycleStarved, CycleFatal, CycleBadList}) begin
        overrun_lo = abs_tick;
        overrun_hi = abs_tick + ((now_cfg.kind == CycleStarved) ? starve_until - abs_tick + 10 : 24);
        overruns_expected++;
      end
      if (now_cfg.kind == CycleStopMid) begin
        stop_tick = cycle_len[now_cfg.bank] / 2;
      end
      plan_cycle(now_cfg, abs_tick, cycle);
      plan_commands(abs_tick, now_cfg.stopped);
    end
    if (run && tick == stop_tick && now_cfg.kind == CycleStopMid) begin
      tt_stopped = 1'b1;
    end
    running = run && !(tm.boundary && cycle == 0 && sched_running == 1'b0);
    if (run && tm.boundary && cycle == 0) begin
      sched_running = 1'b1;
    end

    // inputs from the event tables
    arrival_head  = head_at.exists(abs_tick) ? head_at[abs_tick] : '0;
    arrival_end   = end_at.exists(abs_tick) ? end_at[abs_tick] : '0;
    sync_mismatch = mismatch_at.exists(abs_tick);
    inj_cmd       = cmd_at.exists(abs_tick) ? cmd_at[abs_tick] : '0;
    events        = 8'($urandom());
    rx_gnt        = 1'b0;
    rx_rsp_valid  = 1'b0;
    rx_rsp_fatal  = 1'b0;
    rx_rsp_data   = {$urandom(), $urandom(), $urandom()};
    if (pending && abs_tick == rsp_tick) begin
      rx_rsp_valid = 1'b1;
      rx_rsp_data  = image[rsp_addr/1024][rsp_addr%1024];
      rx_rsp_fatal = image_fatal[rsp_addr/1024][rsp_addr%1024];
    end

    #1;
    check_outputs();
    check_arm();
    if (u_dut.u_table.meet) begin
      meets++;
    end

    // RAM port with one read in flight and a grant within one tick unless starved
    if (rx_req) begin
      bit grant;
      if (pending && abs_tick != rsp_tick) begin
        fail("second RX read while one is in flight");
      end
      if (abs_tick >= starve_from && abs_tick < starve_until) begin
        grant = 1'b0;
      end else if (now_cfg.grant == GrantContended) begin
        grant = last_denied || $urandom_range(1);
      end else if (now_cfg.grant == GrantLateStart) begin
        // the header and the first entry each wait the one tick that the scheduler allows
        grant = last_denied || cycle_reads >= 2;
      end else begin
        grant = 1'b1;
      end
      last_denied = !grant;
      rx_gnt = grant;
      // a read granted on the tick of a bad entry is dropped by the walker
      if (grant && u_dut.u_walk.overrun_o) begin
        dropped_reads++;
      end
      if (grant) begin
        pending  = 1'b1;
        rsp_tick = abs_tick + RspDelay;
        rsp_addr = int'(rx_addr);
        reads++;
        cycle_reads++;
      end else if (pending && abs_tick == rsp_tick) begin
        pending = 1'b0;
      end
    end else if (pending && abs_tick == rsp_tick) begin
      pending = 1'b0;
    end
  endtask

  // every entry is armed in list order, by the on-time tick of its head
  task automatic check_arm();
    rx_ent_t x;
    int head;
    int unsigned size;
    size = header_valid[now_cfg.bank][now_cfg.mode] ? lists[now_cfg.bank][now_cfg.mode].size() : 0;
    if (u_dut.u_table.arm_i) begin
      if (arm_index >= size) begin
        fail($sformatf("entry %0d armed from a list of %0d", arm_index, size));
      end
      x = lists[now_cfg.bank][now_cfg.mode][arm_index];
      if (u_dut.u_table.arm_entry_i.instant != TickW'(x.instant)
          || u_dut.u_table.arm_entry_i.tile != 4'(x.src)
          || u_dut.u_table.arm_entry_i.port != 5'(x.port)) begin
        fail($sformatf("entry %0d armed out of list order", arm_index));
      end
      if (u_dut.u_table.arm_paired_i !== x.paired || u_dut.u_table.arm_copy_i !== x.copy) begin
        fail($sformatf(
             "entry %0d armed with paired %b copy %b, the list has %b %b",
             arm_index,
             u_dut.u_table.arm_paired_i,
             u_dut.u_table.arm_copy_i,
             x.paired,
             x.copy
             ));
      end

      // copy A armed in the slot before a copy B of another pair that still waits, and a copy B
      // armed after its copy A was decided
      begin
        logic [2:0] next;
        next = u_dut.u_table.wr_q + 3'd1;
        if (x.paired && !x.copy && u_dut.u_table.valid_q[next] && u_dut.u_table.slot_q[next].paired
            && u_dut.u_table.slot_q[next].copy) begin
          reuse_arms++;
        end
        if (x.paired && x.copy && u_dut.u_table.lone_now) begin
          lone_arms++;
        end
        if (x.paired && x.copy && u_dut.u_table.lone_now && !u_dut.u_table.lone_q) begin
          lone_same_tick++;
        end
      end
      head = int'(x.instant) - int'(x.words) - int'(HeadToPublish);
      if (int'(tick) >= head) begin
        fail($sformatf(
             "entry %0d armed late, on tick %0d, its head's on-time tick is %0d",
             arm_index,
             tick,
             head
             ));
      end
      if (int'(tick) == head - 1) begin
        arms_on_last_tick++;
      end
      arm_index++;
      arms_checked++;
    end
    if (run && arm_count_due && tick == cycle_len[now_cfg.bank] - 1) begin
      arm_count_due = 1'b0;
      if (arm_index != (now_cfg.stopped ? 0 : size)) begin
        fail($sformatf("%0d entries armed from a list of %0d", arm_index, size));
      end
    end
  endtask

  task automatic check_outputs();
    int unsigned want_class;
    bit want_timed;
    bit want_fail;
    bit want_paired;
    bit want_veto;
    want_class = class_at.exists(abs_tick) ? class_at[abs_tick] : Good;
    want_timed = timed_at.exists(abs_tick) ? timed_at[abs_tick] : 1'b0;
    want_fail  = fail_at.exists(abs_tick);
    if (int'(rx_class) != want_class) begin
      fail($sformatf("rx_class_o %0d, expected %0d", rx_class, want_class));
    end
    if (timed_ok !== want_timed) begin
      fail($sformatf("timed_ok_o %b, expected %b", timed_ok, want_timed));
    end
    if (fail_pulse !== want_fail) begin
      fail($sformatf("fail_o %b, expected %b", fail_pulse, want_fail));
    end
    want_paired = paired_at.exists(abs_tick);
    want_veto   = veto_at.exists(abs_tick) && veto_at[abs_tick];
    if (rx_paired !== want_paired || rx_veto !== want_veto) begin
      fail($sformatf(
           "rx_paired_o %b rx_veto_o %b, expected %b %b", rx_paired, rx_veto, want_paired, want_veto
           ));
    end
    if (single_copy !== single_at.exists(abs_tick)) begin
      fail($sformatf("single_copy_o %b, expected %b", single_copy, single_at.exists(abs_tick)));
    end
    if (overrun && now_cfg.kind == CycleDense) begin
      fail("overrun in the densest list, an entry came on or after its head's on-time tick");
    end
    if (overrun) begin
      overruns_seen++;
      if (abs_tick < overrun_lo || abs_tick > overrun_hi) begin
        fail($sformatf("overrun_o outside its window %0d to %0d", overrun_lo, overrun_hi));
      end
    end
    if ((!run || tt_stopped || (run && !sched_running)) && rx_req) begin
      fail($sformatf(
           "RX read while stopped or before cycle 0 (run %b stopped %b sched %b)",
           run,
           tt_stopped,
           sched_running
           ));
    end

    // the cut-off samples the events, and the report holds until the next boundary
    if (run && sched_running && inj_cmd.valid && inj_cmd.port == PortNumReport && !cut_done) begin
      cut_done   = 1'b1;
      cut_tick   = abs_tick;
      cut_events = events;
    end
    if (report_local.valid !== (cut_tick == abs_tick)) begin
      fail($sformatf(
           "report_local_o valid %b on a tick that %s the cut-off",
           report_local.valid,
           (cut_tick == abs_tick) ? "is" : "is not"
           ));
    end
    if (cut_done) begin
      ppn_payload_t want;
      want = payload_of(expected[longint'(cycle)-1], cut_events);
      if (report_local.valid && expected[longint'(cycle)-1].stopped) begin
        stopped_reports++;
      end
      if (report !== want) begin
        for (int w = 0; w < 8; w++) begin
          if (report[w] !== want[w]) begin
            $display("%s: report word %0d is %h, expected %h", Name, w, report[w], want[w]);
          end
        end
        fail($sformatf("report of cycle %0d differs", longint'(cycle) - 1));
      end
      if (report_local.valid && (report_local.words !== want || report_local.src != 4'(TileId))) begin
        fail("report_local_o differs from the report");
      end
      checks++;
    end
  endtask

  initial begin
    cycle_cfg_t c;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("%s: seed %0d", Name, seed);

    build_image();
    fatal_addr = lists[0][0][1].addr;

    // cycle sequence
    c = '{
        kind: CycleNormal,
        bank: 0,
        mode: 0,
        grant: GrantContended,
        stopped: 1'b0,
        scenario: 0
    };
    for (int n = 0; n < 44; n++) begin
      c.kind = CycleNormal;
      c.bank = 0;
      c.mode = $urandom_range(1);
      c.grant = grant_e'($urandom_range(1));
      c.stopped = 1'b0;
      case (n)
        // the densest list after the latest start the port allows, which leaves the first entry
        // armed on the tick before its head, and again with the port free or contended
        1, 2: begin
          c.kind  = CycleDense;
          c.bank  = 1;
          c.mode  = 2;
          c.grant = (n == 1) ? GrantLateStart : (DenseContended ? GrantContended : GrantFree);
        end
        5, 27: begin
          c.kind    = CycleStopped;
          c.stopped = 1'b1;
        end
        8: begin
          c.kind = CycleOverflow;
          c.mode = 2;
        end
        10: begin
          c.kind = CycleUnexpected;
          c.mode = 3;
        end
        11: begin
          c.kind = CycleUnexpected;
          c.mode = 4;
        end
        13: begin
          c.kind  = CycleStarved;
          c.mode  = 0;
          c.grant = GrantStarved;
        end
        15: begin
          c.kind  = CycleFatal;
          c.mode  = 0;
          c.grant = GrantFree;
        end
        17: begin
          c.kind  = CycleBadList;
          c.mode  = 5;
          c.grant = GrantFree;
        end
        19, 33: begin
          c.kind = CycleSpill;
          c.mode = 1;
        end
        21, 23: begin
          c.bank = 1;
          c.mode = 0;
        end
        22: begin
          c.kind = CycleSaturate;
          c.bank = 1;
          c.mode = 1;
        end
        25, 37: begin
          c.kind = CycleOrder;
          c.mode = 6;
        end
        29: begin
          c.kind  = CycleUnfinished;
          c.mode  = 2;
          c.grant = GrantFree;
        end
        default: begin
        end
      endcase
      plan.push_back(c);
    end

    // replicated messages: the directed cases, the same buffers unmarked in the next mode, then
    // copies failing at random
    for (int n = 0; n < 23; n++) begin
      c.kind = CyclePair;
      c.bank = 1;
      c.mode = 3;
      c.grant = grant_e'($urandom_range(1));
      c.stopped = 1'b0;
      case (n)
        0: c.scenario = 0;
        1, 6, 13: begin
          c.mode = 4;
          c.scenario = PairUnmarked;
        end
        2, 3, 4, 5: c.scenario = n - 1;
        7, 8, 9: begin
          c.mode = 5;
          c.scenario = (n == 7) ? 0 : n - 6;
        end
        20, 21, 22: begin
          c.mode = 6;
          c.grant = GrantFree;
          c.scenario = (n == 20) ? 0 : (n == 21) ? 1 : 3;
        end
        default: begin
          c.mode = 3 + 2 * (n % 2);
          c.scenario = PairRandom;
        end
      endcase
      plan.push_back(c);
    end
    c = '{
        kind: CycleStopMid,
        bank: 0,
        mode: 0,
        grant: GrantContended,
        stopped: 1'b0,
        scenario: 0
    };
    plan.push_back(c);

    // reset and start
    rst_n = 1'b0;
    tm = '0;
    running = 1'b0;
    bank = 1'b0;
    mode = '0;
    tt_stopped = 1'b0;
    inj_cmd = '0;
    events = '0;
    rx_gnt = 1'b0;
    rx_rsp_valid = 1'b0;
    rx_rsp_data = '0;
    rx_rsp_fatal = 1'b0;
    arrival_head = '0;
    arrival_end = '0;
    sync_mismatch = 1'b0;
    abs_tick = 0;
    run = 1'b0;
    cycle = 0;
    tick = 0;
    sched_running = 1'b0;
    pending = 1'b0;
    last_denied = 1'b0;
    cycle_reads = 0;
    arm_index = 0;
    arm_count_due = 1'b0;
    arms_checked = 0;
    arms_on_last_tick = 0;
    dense_cycles = 0;
    dropped_reads = 0;
    starve_from = 0;
    starve_until = 0;
    overrun_lo = -1;
    overrun_hi = -1;
    overruns_expected = 0;
    overruns_seen = 0;
    cut_done = 1'b0;
    cut_tick = -1;
    plan_index = 0;
    checks = 0;
    stopped_reports = 0;
    expected[-1] = '{good: '0, records: '{default: '0}, count: 0, overflow: 0, stopped: 1'b0};
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // arrivals before cycle 0 are ignored, like the start-up syncs
    begin
      ppn_arrival_head_t hd;
      ppn_arrival_end_t  en;
      hd = '0;
      hd.valid = 1'b1;
      hd.head.src = 4'(Master);
      hd.head.dst = 4'(TileId);
      hd.head.port = PortNumSync;
      hd.head.kind = 3'(KindSync);
      hd.head.words = 4'd2;
      hd.head.startup = 1'b1;
      head_at[10] = hd;
      en = '{valid: 1'b1, crc_ok: 1'b1, dst_ok: 1'b1};
      end_at[17] = en;
    end
    cycle_base = StartTick;
    now_cfg = plan[0];
    while (abs_tick + 1 < StartTick) begin
      step();
    end
    run = 1'b1;
    forever begin
      step();
      if (plan_index == plan.size() && tick == cycle_len[now_cfg.bank] - 1) begin
        break;
      end
    end

    // restart, where time stops and cycle 0 begins again with an empty first report
    run = 1'b0;
    sched_running = 1'b0;
    tt_stopped = 1'b0;
    cut_done = 1'b0;
    begin
      ppn_arrival_head_t hd;
      ppn_arrival_end_t  en;
      hd = '0;
      hd.valid = 1'b1;
      hd.head.src = 4'(random_src());
      hd.head.dst = 4'(TileId);
      hd.head.port = 5'd2;
      hd.head.words = 4'd1;
      head_at[abs_tick+5] = hd;
      en = '{valid: 1'b1, crc_ok: 1'b1, dst_ok: 1'b1};
      end_at[abs_tick+11] = en;
    end
    repeat (30) begin
      step();
    end
    plan.delete();
    plan_index = 0;
    for (int n = 0; n < 4; n++) begin
      c = '{
          kind: CycleNormal,
          bank: 0,
          mode: n % 2,
          grant: GrantContended,
          stopped: 1'b0,
          scenario: 0
      };
      plan.push_back(c);
    end
    cycle = 0;
    tick = 0;
    cycle_base = abs_tick + 1;
    run = 1'b1;
    forever begin
      step();
      if (plan_index == plan.size() && tick == cycle_len[now_cfg.bank] - 1) begin
        break;
      end
    end
    repeat (3) begin
      step();
    end

    // a resync raises running in mid-cycle: nothing is checked before the next boundary; the
    // steps above began a cycle past the plan, whose arrivals are dropped with their results once
    // the last result of the cycle before has come out
    run = 1'b0;
    sched_running = 1'b0;
    tt_stopped = 1'b0;
    repeat (2) begin
      step();
    end
    cmd_at.delete();
    head_at.delete();
    end_at.delete();
    mismatch_at.delete();
    class_at.delete();
    timed_at.delete();
    fail_at.delete();
    paired_at.delete();
    veto_at.delete();
    single_at.delete();
    repeat (3) begin
      step();
    end
    begin
      ppn_arrival_head_t hd;
      ppn_arrival_end_t  en;
      hd = '0;
      hd.valid = 1'b1;
      hd.head.src = 4'(random_src());
      hd.head.dst = 4'(TileId);
      hd.head.port = 5'd3;
      hd.head.words = 4'd1;
      head_at[abs_tick+4] = hd;
      en = '{valid: 1'b1, crc_ok: 1'b1, dst_ok: 1'b1};
      end_at[abs_tick+10] = en;
    end
    tick = 7;
    cycle = 5;
    cycle_base = abs_tick + 64;
    run = 1'b1;
    sched_running = 1'b1;
    repeat (30) begin
      step();
      if (fail_pulse || timed_ok || overrun) begin
        fail("the monitor acted on an arrival after a mid-cycle resync, before its first boundary");
      end
    end
    run = 1'b0;
    sched_running = 1'b0;
    repeat (3) begin
      step();
    end

    // every case must have happened
    if (overruns_seen != overruns_expected) begin
      fail($sformatf("%0d monitor overruns, expected %0d", overruns_seen, overruns_expected));
    end
    for (int v = 0; v < NumVariants; v++) begin
      if (seen_variant[v] == 0) begin
        fail($sformatf("variant %s never ran", variant_e'(v)));
      end
    end
    for (int k = 0; k < 5; k++) begin
      if (seen_class[k] == 0) begin
        fail($sformatf("result class %0d never expected", k));
      end
    end
    if (overflow_max != 255 || spill_records == 0 || timed_count == 0 || unexpected_count < 300 ||
        foreign_syncs == 0) begin
      fail($sformatf(
           "coverage: overflow %0d, late records %0d, timed %0d, unexpected %0d, foreign syncs %0d",
           overflow_max,
           spill_records,
           timed_count,
           unexpected_count,
           foreign_syncs
           ));
    end
    for (int k = 0; k < NumKinds; k++) begin
      if (seen_kind[k] == 0) begin
        fail($sformatf("cycle kind %s never ran", cycle_kind_e'(k)));
      end
    end
    if (first_tick_heads == 0) begin
      fail("coverage: no head on tick 7 of a cycle");
    end
    if (stopped_reports == 0) begin
      fail("coverage: no report of a stopped cycle was checked");
    end
    if (dropped_reads == 0) begin
      fail("coverage: no read was granted on the tick of a bad entry");
    end
    if (dense_cycles != 2 || arms_on_last_tick == 0) begin
      fail($sformatf(
           "coverage: %0d dense cycles, %0d entries armed on the tick before their head",
           dense_cycles,
           arms_on_last_tick
           ));
    end
    if (pairs_checked == 0 || both_good == 0 || both_failed == 0 || b_first_published == 0 ||
        b_first_failed == 0 || same_buffer_pairs == 0 || unmarked_cycles < 3 || reuse_arms == 0 ||
        lone_arms == 0 || lone_same_tick == 0 || meets == 0 || seen_single[Omission] == 0 || seen_single[Corruption] == 0 ||
        seen_single[Delay] == 0 || seen_single[Misroute] == 0) begin
      fail($sformatf(
           {
             "coverage: pairs %0d, both good %0d, both failed %0d, copy B first %0d and failed %0d, ",
             "two pairs of one buffer %0d, unmarked cycles %0d, reused slots %0d, copy B after its ",
             "copy A %0d (same tick %0d), pairs settled on one tick %0d, single copies by class ",
             "%0d %0d %0d %0d"
           },
           pairs_checked,
           both_good,
           both_failed,
           b_first_published,
           b_first_failed,
           same_buffer_pairs,
           unmarked_cycles,
           reuse_arms,
           lone_arms,
           lone_same_tick,
           meets,
           seen_single[Omission],
           seen_single[Corruption],
           seen_single[Delay],
           seen_single[Misroute]
           ));
    end
    $display("%s: %0d report checks, %0d reads, %0d timed_ok, %0d syncs from other tiles", Name,
             checks, reads, timed_count, foreign_syncs);
    $display("%s: %0d arms checked against their head ticks, %0d on the tick before the head",
             Name, arms_checked, arms_on_last_tick);
    $display("%s: %0d reads granted on the tick of a bad entry and dropped", Name, dropped_reads);
    $display("%s: results good %0d, omission %0d, corruption %0d, delay %0d, misroute %0d", Name,
             seen_class[Good], seen_class[Omission], seen_class[Corruption], seen_class[Delay],
             seen_class[Misroute]);
    $display(
        "%s: %0d pairs, %0d single copies (omission %0d, corruption %0d, delay %0d, misroute %0d)",
        Name, pairs_checked, single_count, seen_single[Omission], seen_single[Corruption],
        seen_single[Delay], seen_single[Misroute]);
    $display(
        "%s: %0d pairs both good, %0d both failed, %0d copy A slots armed before a waiting copy B",
        Name, both_good, both_failed, reuse_arms);
    $display("%s: %0d copies B armed after their copy A was decided, %0d on that tick", Name,
             lone_arms, lone_same_tick);
    $display("%s: %0d pairs settled on one tick by an arrival and an omission", Name, meets);
    $display("PASS %s", Name);
    $finish;
  end

endmodule
