module tb_ni;

  import ppn_pkg::*;

  import "DPI-C" function void ni_crc_clear();
  import "DPI-C" function void ni_crc_push(input longint unsigned word);
  import "DPI-C" function int unsigned ni_crc_value();

  localparam ppn_cfg_t Cfg = PpnDefaultCfg;
  localparam int unsigned Tile = 5;
  localparam int unsigned NocHalf = 1500;
  localparam int unsigned CycleLen = 100;
  localparam longint unsigned WatchdogCycles = 400_000;
  localparam int unsigned IrqW = 4;
  localparam logic [63:0] Epoch = 64'h0000_0123_4567_0000;

  typedef logic [63:0] word_t;

  // clocks, resets and time base
  logic                   clk;
  logic                   aclk;
  logic                   rst_n;
  logic                   aresetn;
  int unsigned            seed;
  int unsigned            acl_half;
  longint unsigned        cyc;
  logic            [63:0] now_q;
  logic            [63:0] time_origin;
  bit                     now_jump;
  logic            [63:0] now_jump_to;
  ppn_time_t              time_base;
  int unsigned            noc_epoch;
  int unsigned            failures;

  task automatic fail(input string msg);
    $display("FAIL tb_ni: %s (cycle %0d)", msg, cyc);
    failures++;
    $fatal(1, "tb_ni failed");
  endtask

  function automatic int unsigned rnd(input int unsigned n);
    return (n == 0) ? 0 : $urandom % n;
  endfunction

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    acl_half = 1100 + $urandom % 3000;
    $display("tb_ni: seed %0d, tile clock half period %0d ps", seed, acl_half);
  end

  initial begin
    clk = 1'b0;
    forever #(NocHalf) clk = ~clk;
  end

  // acl_align stretches one high phase so that the following rising edges fall acl_phase after a
  // clk_noc rising edge, which keeps the reset sweep's edges apart from the NoC clock's
  int unsigned acl_stretch;
  bit          acl_align;
  int unsigned acl_phase;

  initial begin
    aclk = 1'b0;
    acl_stretch = 0;
    acl_align = 1'b0;
    #(7);
    forever begin
      #(acl_half + acl_stretch);
      acl_stretch = 0;
      aclk = ~aclk;
      if (aclk && acl_align) begin
        longint next_rise;
        next_rise = longint'($time) + 2 * longint'(acl_half);
        acl_stretch = int'((longint'(NocHalf + acl_phase) - next_rise % (2 * NocHalf) +
                            4 * NocHalf) % (2 * NocHalf));
        acl_align = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WatchdogCycles) begin
      fail("watchdog expired");
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || !live) begin
      now_q <= '0;
    end else if (now_jump) begin
      now_q <= now_jump_to;
    end else begin
      now_q <= now_q + 1;
    end
  end

  always_comb begin
    time_base          = '0;
    time_base.running  = 1'b1;
    time_base.now      = now_q;
    time_base.tick     = TickW'((now_q - time_origin) % CycleLen);
    time_base.cycle    = CycleW'((now_q - time_origin) / CycleLen);
    time_base.boundary = time_base.tick == '0;
  end

  // device under test
  ppn_axi_req_t                 req;
  ppn_axi_rsp_t                 rsp;
  logic                         irq;
  ppn_inj_cmd_t                 inj_cmd;
  ppn_sync_cmd_t                sync_cmd;
  ppn_flit_t                    out_flit;
  ppn_credit_t                  out_credit;
  ppn_flit_t                    in_flit;
  ppn_credit_t                  in_credit;
  ppn_sync_rx_t                 sync_rx;
  ppn_cfg_req_t                 cfg_req;
  ppn_cfg_rsp_t                 cfg_rsp;
  logic              [    15:0] tile_status;
  logic              [CtxW-1:0] events;
  logic                         be_drop;
  logic                         be_reject;
  logic                         tt_enable;
  logic              [    15:0] be_stall_limit;
  ppn_arrival_head_t            arrival_head;
  ppn_arrival_end_t             arrival_end;
  logic              [     2:0] rx_class;
  logic                         rx_paired;
  logic                         rx_veto;
  ppn_payload_t                 report_in;
  word_t                        decision_word;
  ppn_msg_rx_t                  report_rx;
  ppn_msg_rx_t                  decision_rx;
  logic                         tile_idle;

  ppn_ni #(
      .Cfg           (Cfg),
      .TileId        (Tile),
      .CollectReports(1'b1)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .aclk_i          (aclk),
      .aresetn_i       (aresetn),
      .axi_req_i       (req),
      .axi_rsp_o       (rsp),
      .irq_o           (irq),
      .time_i          (time_base),
      .inj_cmd_i       (inj_cmd),
      .sync_cmd_i      (sync_cmd),
      .out_flit_o      (out_flit),
      .out_credit_i    (out_credit),
      .in_flit_i       (in_flit),
      .in_credit_o     (in_credit),
      .sync_rx_o       (sync_rx),
      .arrival_head_o  (arrival_head),
      .arrival_end_o   (arrival_end),
      .rx_class_i      (rx_class),
      .rx_paired_i     (rx_paired),
      .rx_veto_i       (rx_veto),
      .report_i        (report_in),
      .decision_word_i (decision_word),
      .report_rx_o     (report_rx),
      .decision_rx_o   (decision_rx),
      .cfg_req_i       (cfg_req),
      .cfg_rsp_o       (cfg_rsp),
      .tile_status_i   (tile_status),
      .events_o        (events),
      .be_drop_o       (be_drop),
      .be_reject_o     (be_reject),
      .tt_enable_i     (tt_enable),
      .be_stall_limit_i(be_stall_limit),
      .tile_idle_o     (tile_idle)
  );

  // the same NI without report collection, on the same inputs
  ppn_axi_rsp_t                 plain_rsp;
  logic                         plain_irq;
  ppn_flit_t                    plain_out_flit;
  ppn_credit_t                  plain_in_credit;
  ppn_sync_rx_t                 plain_sync_rx;
  ppn_arrival_head_t            plain_arrival_head;
  ppn_arrival_end_t             plain_arrival_end;
  ppn_msg_rx_t                  plain_report_rx;
  ppn_msg_rx_t                  plain_decision_rx;
  ppn_cfg_rsp_t                 plain_cfg_rsp;
  logic              [CtxW-1:0] plain_events;
  logic                         plain_be_drop;
  logic                         plain_be_reject;
  logic                         plain_tile_idle;

  ppn_ni #(
      .Cfg           (Cfg),
      .TileId        (Tile),
      .CollectReports(1'b0)
  ) dut_plain (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .aclk_i          (aclk),
      .aresetn_i       (aresetn),
      .axi_req_i       (req),
      .axi_rsp_o       (plain_rsp),
      .irq_o           (plain_irq),
      .time_i          (time_base),
      .inj_cmd_i       (inj_cmd),
      .sync_cmd_i      (sync_cmd),
      .out_flit_o      (plain_out_flit),
      .out_credit_i    (out_credit),
      .in_flit_i       (in_flit),
      .in_credit_o     (plain_in_credit),
      .sync_rx_o       (plain_sync_rx),
      .arrival_head_o  (plain_arrival_head),
      .arrival_end_o   (plain_arrival_end),
      .rx_class_i      (rx_class),
      .rx_paired_i     (rx_paired),
      .rx_veto_i       (rx_veto),
      .report_i        (report_in),
      .decision_word_i (decision_word),
      .report_rx_o     (plain_report_rx),
      .decision_rx_o   (plain_decision_rx),
      .cfg_req_i       (cfg_req),
      .cfg_rsp_o       (plain_cfg_rsp),
      .tile_status_i   (tile_status),
      .events_o        (plain_events),
      .be_drop_o       (plain_be_drop),
      .be_reject_o     (plain_be_reject),
      .tt_enable_i     (tt_enable),
      .be_stall_limit_i(be_stall_limit),
      .tile_idle_o     (plain_tile_idle)
  );

  // everything but report_rx_o matches, and report_rx_o stays zero; payload and read data of
  // buffers never written differ, since RAM contents start random, and so do the contents of a
  // hand-over that is not valid
  int unsigned plain_checked;

  function automatic ppn_flit_t flit_shape(input ppn_flit_t flit);
    ppn_flit_t shape;
    shape = flit;
    if (!flit.head) shape.data = '0;
    return shape;
  endfunction

  function automatic ppn_sync_rx_t sync_shape(input ppn_sync_rx_t sync);
    return sync.valid ? sync : '0;
  endfunction

  function automatic ppn_msg_rx_t msg_shape(input ppn_msg_rx_t msg);
    return msg.valid ? msg : '0;
  endfunction

  function automatic ppn_axi_rsp_t rsp_shape(input ppn_axi_rsp_t response);
    ppn_axi_rsp_t shape;
    shape = response;
    shape.r_data = '0;
    return shape;
  endfunction

  always @(posedge clk) begin
    logic [$bits(ppn_flit_t)-1:0] flit_diff;
    logic [$bits(ppn_sync_rx_t)-1:0] sync_diff;
    logic [$bits(ppn_msg_rx_t)-1:0] decision_diff;
    logic [$bits(ppn_arrival_head_t)+$bits(ppn_arrival_end_t)-1:0] arrival_diff;
    logic [$bits(ppn_cfg_rsp_t)+$bits(ppn_credit_t)+CtxW+2:0] other_diff;
    if (live && cyc >= 2) begin
      if (plain_report_rx != '0) fail("report_rx_o of an NI without report collection not zero");
      flit_diff = flit_shape(plain_out_flit) ^ flit_shape(out_flit);
      sync_diff = sync_shape(plain_sync_rx) ^ sync_shape(sync_rx);
      decision_diff = msg_shape(plain_decision_rx) ^ msg_shape(decision_rx);
      arrival_diff = {plain_arrival_head, plain_arrival_end} ^ {arrival_head, arrival_end};
      other_diff = {plain_cfg_rsp, plain_in_credit, plain_events, plain_be_drop, plain_be_reject,
                    plain_tile_idle} ^ {cfg_rsp, in_credit, events, be_drop, be_reject, tile_idle};
      if ({flit_diff, sync_diff, decision_diff, arrival_diff, other_diff} !== '0) begin
        fail($sformatf(
             "NoC-side outputs of the NI without report collection differ: %h %h %h %h %h",
             flit_diff,
             sync_diff,
             decision_diff,
             arrival_diff,
             other_diff
             ));
      end
      plain_checked++;
    end
  end

  always @(posedge aclk) begin
    if (live && {rsp_shape(plain_rsp), plain_irq} !== {rsp_shape(rsp), irq}) begin
      fail("tile-side outputs differ between the NIs with and without report collection");
    end
  end

  // shared helpers
  // code 0 is an absolute direction and may be 3 (west)
  function automatic logic [3:0] hops_of(input logic [RouteW-1:0] route);
    for (int i = 1; i < int'(RouteCodes); i++) begin
      if (route[2*i+:2] == 2'd3) begin
        return 4'(i);
      end
    end
    return 4'(MaxHops);
  endfunction

  function automatic logic [RouteW-1:0] random_route();
    logic [RouteW-1:0] route;
    int unsigned hops;
    route = '0;
    hops  = 1 + rnd(12);
    route[1:0] = 2'(rnd(4));
    for (int i = 1; i < int'(hops); i++) begin
      route[2*i+:2] = 2'(rnd(3));
    end
    route[2*hops+:2] = 2'd3;
    return route;
  endfunction

  function automatic logic [31:0] crc_of(input word_t head, input word_t payload[$]);
    ni_crc_clear();
    ni_crc_push({head[63:RouteW], {RouteW{1'b0}}});
    foreach (payload[i]) begin
      ni_crc_push(payload[i]);
    end
    return ni_crc_value();
  endfunction

  function automatic word_t make_head(
      input logic [RouteW-1:0] route, input int unsigned src, input int unsigned dst,
      input int unsigned port, input int unsigned seq, input int unsigned mode,
      input int unsigned words, input int unsigned kind, input bit startup);
    ppn_head_t head;
    head         = '0;
    head.route   = route;
    head.src     = TileIdW'(src);
    head.dst     = TileIdW'(dst);
    head.port    = PortW'(port);
    head.seq     = SeqW'(seq);
    head.mode    = ModeW'(mode);
    head.words   = WordsW'(words);
    head.kind    = 3'(kind);
    head.hops    = hops_of(route);
    head.startup = startup;
    return head;
  endfunction

  // BE route table as loaded
  logic [RouteW-1:0] routes[16];

  // config bus
  task automatic cfg_access(input bit write, input logic [11:0] addr,
                            input logic [EntryW-1:0] wdata, output logic [EntryW-1:0] rdata,
                            output bit err);
    int unsigned wait_cycles;
    @(negedge clk);
    cfg_req        = '0;
    cfg_req.valid  = 1'b1;
    cfg_req.write  = write;
    cfg_req.tile   = TileIdW'(Tile);
    cfg_req.target = 3'(CfgRoute);
    cfg_req.addr   = addr;
    cfg_req.wdata  = wdata;
    @(negedge clk);
    cfg_req = '0;
    wait_cycles = 0;
    while (!cfg_rsp.ack) begin
      @(negedge clk);
      if (++wait_cycles > 20) fail("config bus gave no ack");
    end
    rdata = cfg_rsp.rdata;
    err   = cfg_rsp.err;
    @(negedge clk);
    if (cfg_rsp.ack) fail("config bus gave a second ack");
  endtask

  task automatic load_routes();
    logic [EntryW-1:0] rdata;
    logic [RouteW-1:0] route;
    bit err;
    bit sched_was;
    sched_was = sched_on;
    sched_on  = 1'b0;
    for (int d = 0; d < 16; d++) begin
      route = random_route();
      cfg_access(1'b1, 12'(d), EntryW'(route), rdata, err);
      if (err) fail("route write refused");
      routes[d] = route;
    end
    sched_on = sched_was;
    for (int d = 0; d < 16; d++) begin
      cfg_access(1'b0, 12'(d), '0, rdata, err);
      if (err || rdata != EntryW'(routes[d])) fail($sformatf("route %0d read back %h", d, rdata));
    end
    cfg_access(1'b0, 12'h010, '0, rdata, err);
    if (!err) fail("route table address 0x10 not refused");
  endtask

  // TX buffer model: candidate copies the injector may send
  typedef struct {
    word_t       data[8];
    logic [7:0]  defined;
    bit          definite;
    int unsigned tag;
  } tx_copy_t;

  tx_copy_t    tx_copies [16] [$];
  bit          tx_unknown[16];
  int unsigned tx_tag;

  // scheduled messages the injector owes
  typedef struct {
    longint unsigned instant;
    word_t           head;
    int unsigned     port;
    int unsigned     words;
    word_t           word0;
    word_t           word1;
    word_t           internal[$];
    bit              unknown;
    bit              startup;
    tx_copy_t        copies[$];
  } tt_expect_t;

  tt_expect_t tt_expect[$];
  int unsigned tt_sent;
  int unsigned internal_sent[3];
  int unsigned tt_payload_checked;
  int unsigned tx_reads_checked;
  int unsigned sync_sent;

  // BE packets the injector owes
  typedef struct {
    int unsigned dst;
    int unsigned vc;
    word_t       payload[$];
    bit          maybe;
  } be_packet_t;

  be_packet_t      be_tx_expect      [$];
  int unsigned     be_tx_seen;
  int unsigned     be_missing_flits;
  int unsigned     be_rx_read;
  int unsigned     be_rate_streams;

  // scheduler model
  bit              sched_on;
  bit              sched_sync_only;
  longint unsigned next_instant;
  int unsigned     busy_until;

  // monitor report and manager decision word: a new value from the tick after a command, held
  // while the injector may read it, random on every other tick
  ppn_payload_t    report_next;
  word_t           decision_next;
  bit              report_load;
  bit              decision_load;
  longint unsigned report_hold_until;

  function automatic ppn_payload_t random_payload();
    ppn_payload_t payload;
    for (int k = 0; k < 8; k++) payload[k] = {$urandom, $urandom};
    return payload;
  endfunction

  always @(posedge clk) begin
    if (report_load) begin
      report_in <= report_next;
      report_load = 1'b0;
    end else if (cyc > report_hold_until) begin
      report_in <= random_payload();
    end
    if (decision_load) begin
      decision_word <= decision_next;
      decision_load = 1'b0;
    end else begin
      decision_word <= {$urandom, $urandom};
    end
  end

  always @(negedge clk) begin
    inj_cmd  <= pair_cmd;
    sync_cmd <= '0;
    if (live && rst_n && sched_on && cyc >= next_instant) begin
      tt_expect_t e;
      int unsigned pick;
      int unsigned port;
      int unsigned words;
      logic [RouteW-1:0] route;
      int unsigned dst;
      bit enable;
      pick = rnd(100);
      dst = rnd(16);
      enable = rnd(10) != 0;
      tt_enable <= enable;
      if (pick < 8 || sched_sync_only) begin
        // start-up sync from the time base
        sync_cmd.valid <= 1'b1;
        sync_cmd.dst   <= 4'(dst);
        sync_cmd.epoch <= Epoch;
        e.instant = cyc;
        e.head = make_head(routes[dst], Tile, dst, 16, int'(time_base.cycle[7:0]), 0, 2, 1, 1'b1);
        e.startup = 1'b1;
        e.port = 16;
        e.words = 2;
        e.word0 = now_q;
        e.word1 = Epoch;
        e.unknown = 1'b0;
        e.copies = {};
        e.internal = {};
        tt_expect.push_back(e);
        words = 2;
      end else begin
        if (pick < 75) port = rnd(16);
        else if (pick < 85) port = 16;
        else port = 17 + rnd(3);
        words = 1 + rnd(8);
        // internal sources mostly with their scheduled lengths
        if (port == 16) words = 2;
        if (port == 17 && rnd(4) != 0) words = 1;
        if (port == 18 && rnd(4) != 0) words = 8;
        if (port == 19 && rnd(4) != 0) words = 2;
        route = random_route();
        inj_cmd.valid    <= 1'b1;
        inj_cmd.dst      <= 4'(dst);
        inj_cmd.port     <= 5'(port);
        inj_cmd.route    <= route;
        inj_cmd.words_m1 <= 3'(words - 1);
        inj_cmd.mode     <= 3'(rnd(8));
        inj_cmd.seq      <= 8'(rnd(256));
        if (enable) begin
          e.instant = cyc;
          e.head    = '0;
          e.startup = 1'b0;
          e.port    = port;
          e.words   = words;
          e.word0   = (port == 16) ? now_q : '0;
          e.word1   = (port == 16) ? {time_base.cycle, time_base.tick} : '0;
          e.unknown = (port < 16) ? tx_unknown[port] : 1'b0;
          e.copies  = {};
          if (port < 16) e.copies = tx_copies[port];
          e.internal = {};
          if (port == 17) begin
            e.internal.push_back(now_q);
            for (int k = 1; k < int'(words); k++) e.internal.push_back('0);
          end
          if (port == 18) begin
            report_next = random_payload();
            report_load = 1'b1;
            report_hold_until = cyc + words - 1;
            for (int k = 0; k < int'(words); k++) e.internal.push_back(report_next[k]);
          end
          if (port == 19) begin
            decision_next = {$urandom, $urandom};
            decision_load = 1'b1;
            e.internal.push_back(decision_next);
            for (int k = 1; k < int'(words); k++) e.internal.push_back('0);
          end
          tt_expect.push_back(e);
        end
      end
      next_instant = cyc + words + 2 + rnd(24);
      busy_until   = int'(cyc) + words + 2;
    end else if (live && rst_n && sched_on && int'(cyc) < busy_until - 1 && rnd(200) == 0) begin
      // a command while a message is in flight is ignored
      inj_cmd.valid    <= 1'b1;
      inj_cmd.port     <= 5'(rnd(16));
      inj_cmd.words_m1 <= 3'd0;
      inj_cmd.route    <= random_route();
    end
  end

  // injection monitor and credit return
  int unsigned     credit_due    [2] [$];
  bit              tt_open;
  tt_expect_t      tt_cur;
  word_t           tt_words      [$];
  word_t           tt_head_seen;
  longint unsigned tt_last_cycle;
  bit              be_open;
  word_t           be_head_seen;
  word_t           be_words      [$];
  int unsigned     be_vc_seen;
  ppn_inj_cmd_t    inj_cmd_q;

  // k-th pop on a VC is the k-th flit sent on it, so the tails are seen as the ejector takes them
  always @(posedge clk) begin
    if (rate_on) begin
      for (int v = 0; v < 2; v++) begin
        if (in_credit.credit[v]) begin
          if (rate_tail_at[v].size() != 0 && rate_tail_at[v][0] == rate_popped[v]) begin
            void'(rate_tail_at[v].pop_front());
            rate_tail_order.push_back(v);
          end
          rate_popped[v]++;
        end
      end
      if (dut.rq_commit) rate_commits.push_back(cyc);
      if (in_flit.valid && rate_first_head == 0) rate_first_head = cyc;
    end
  end

  always @(posedge clk) begin
    inj_cmd_q <= inj_cmd;
    if (be_drop) be_drop_count <= be_drop_count + 1;
    if (be_reject) be_reject_count <= be_reject_count + 1;
  end

  task automatic check_tt_head();
    ppn_head_t h;
    ppn_head_t e;
    if (tt_expect.size() == 0) fail("TT head with no scheduled message");
    tt_cur = tt_expect.pop_front();
    h = ppn_head_t'(out_flit.data);
    if (tt_cur.instant + 1 != cyc) begin
      fail($sformatf("TT head on cycle %0d for instant %0d", cyc, tt_cur.instant));
    end
    if (tt_cur.startup) begin
      e = ppn_head_t'(tt_cur.head);
      if (h.route != e.route || h.dst != e.dst || h.kind != 3'd1 || h.words != 4'd2 ||
          h.hops != e.hops || h.port != 5'd16 || h.src != 4'(Tile) || h.copy) begin
        fail($sformatf("start-up sync head %h, expected %h", out_flit.data, tt_cur.head));
      end
    end else begin
      if (h.src != 4'(Tile) || h.dst != inj_cmd_q.dst || h.port != inj_cmd_q.port ||
          h.route != inj_cmd_q.route || h.seq != inj_cmd_q.seq || h.mode != inj_cmd_q.mode ||
          h.words != 4'(tt_cur.words) || h.hops != hops_of(
              inj_cmd_q.route
          ) || h.startup || h.kind != ((tt_cur.port < 16) ? 3'd0 : 3'(tt_cur.port - 15)) ||
              h.spare != '0 || h.copy != inj_cmd_q.copy) begin
        fail($sformatf("TT head %h does not match its command", out_flit.data));
      end
    end
  endtask

  task automatic check_tt_message(input word_t tail);
    logic [31:0] crc;
    bit          matched;
    crc = crc_of(tt_head_seen, tt_words);
    if (tail != {32'd0, crc}) fail($sformatf("TT tail %h, zlib %h", tail, crc));
    if (tt_words.size() != tt_cur.words) fail("TT message length");
    if (tt_cur.port < 16) begin
      if (!tt_cur.unknown) begin
        matched = 1'b0;
        foreach (tt_cur.copies[c]) begin
          bit same = 1'b1;
          for (int w = 0; w < int'(tt_cur.words); w++) begin
            if (tt_cur.copies[c].defined[w] && tt_cur.copies[c].data[w] != tt_words[w]) same = 1'b0;
          end
          if (same) matched = 1'b1;
        end
        if (tt_cur.copies.size() != 0) begin
          tt_payload_checked++;
          if (!matched)
            fail($sformatf("TX buffer %0d sent a payload that was never published", tt_cur.port));
        end
      end
    end else if (tt_cur.port == 16) begin
      sync_sent++;
      if (tt_words[0] != tt_cur.word0 || tt_words[1] != tt_cur.word1) begin
        fail($sformatf(
             "sync payload %h %h, expected %h %h",
             tt_words[0],
             tt_words[1],
             tt_cur.word0,
             tt_cur.word1
             ));
      end
    end else begin
      if (tt_words != tt_cur.internal) begin
        fail($sformatf("port %0d payload %p, expected %p", tt_cur.port, tt_words, tt_cur.internal));
      end
      internal_sent[tt_cur.port-17]++;
    end
    tt_sent++;
  endtask

  task automatic check_be_packet(input word_t tail);
    ppn_head_t h;
    be_packet_t e;
    logic [31:0] crc;
    h   = ppn_head_t'(be_head_seen);
    crc = crc_of(be_head_seen, be_words);
    if (tail != {32'd0, crc}) fail("BE tail CRC");
    forever begin
      bit same;
      if (be_tx_expect.size() == 0) fail("BE packet sent that was never written");
      e = be_tx_expect.pop_front();
      same = h.dst == 4'(e.dst) && be_vc_seen == e.vc && h.words == 4'(e.payload.size()) &&
             be_words == e.payload;
      if (same) break;
      if (!e.maybe) fail($sformatf("BE packet to %0d does not match the send queue", h.dst));
    end
    if (h.route != routes[h.dst] || h.src != 4'(Tile) || h.kind != 3'd5 || h.port != '0 || h.copy ||
        h.hops != hops_of(
            routes[h.dst]
        )) begin
      fail($sformatf("BE head %h", be_head_seen));
    end
    be_tx_seen++;
  endtask

  always @(negedge clk) begin
    // credits come back from the router model after a random delay
    for (int v = 0; v < 2; v++) begin
      out_credit.credit[v] <= 1'b0;
      if (credit_due[v].size() != 0 && credit_due[v][0] <= cyc) begin
        void'(credit_due[v].pop_front());
        out_credit.credit[v] <= 1'b1;
      end
      out_credit.empty[v] <= credit_due[v].size() == 0;
    end
    if (!rst_n || !live) begin
      tt_open = 1'b0;
      be_open = 1'b0;
    end else if (out_flit.valid && out_flit.cls) begin
      if (out_flit.head) begin
        if (tt_open) fail("TT head inside a TT message");
        check_tt_head();
        tt_open       = 1'b1;
        tt_head_seen  = out_flit.data;
        tt_words      = {};
        tt_last_cycle = cyc;
      end else begin
        if (!tt_open || tt_last_cycle + 1 != cyc) fail("TT flit off its slot");
        tt_last_cycle = cyc;
        if (out_flit.tail) begin
          tt_open = 1'b0;
          check_tt_message(out_flit.data);
        end else begin
          tt_words.push_back(out_flit.data);
        end
      end
    end else begin
      if (tt_open) fail("gap inside a TT message");
      if (tt_expect.size() != 0 && tt_expect[0].instant + 1 < cyc) begin
        fail($sformatf("scheduled message of instant %0d never started", tt_expect[0].instant));
      end
      if (out_flit.valid) begin
        credit_due[out_flit.vc].push_back(int'(cyc) + 1 + rnd(6));
        if (out_flit.head) begin
          if (be_open) fail("BE head inside a BE packet");
          be_open      = 1'b1;
          be_head_seen = out_flit.data;
          be_words     = {};
          be_vc_seen   = out_flit.vc;
        end else begin
          if (!be_open || out_flit.vc != be_vc_seen) fail("BE flit outside its packet");
          if (out_flit.tail) begin
            be_open = 1'b0;
            check_be_packet(out_flit.data);
          end else begin
            be_words.push_back(out_flit.data);
          end
        end
      end
    end
  end

  // tile idle: transactions open on the tile port, counted from the handshakes
  int unsigned open_model;
  bit          idle_seen      [$];
  int unsigned noc_up_cycles;
  int unsigned idle_checked;
  int unsigned idle_rises;
  int unsigned idle_falls;
  logic        tile_idle_last;

  always @(posedge aclk or negedge aresetn) begin
    if (!aresetn) begin
      open_model = 0;
    end else begin
      if (req.aw_valid && rsp.aw_ready) open_model++;
      if (req.ar_valid && rsp.ar_ready) open_model++;
      if (rsp.b_valid && req.b_ready) begin
        if (open_model == 0) fail("B with no transaction open");
        open_model--;
      end
      if (rsp.r_valid && req.r_ready && rsp.r_last) begin
        if (open_model == 0) fail("last R with no transaction open");
        open_model--;
      end
    end
  end

  // once the tile side has held still for four NoC cycles, tile_idle_o shows it
  always @(posedge clk) begin
    bit steady;
    noc_up_cycles = rst_n ? noc_up_cycles + 1 : 0;
    idle_seen.push_back(open_model == 0);
    if (idle_seen.size() > 4) void'(idle_seen.pop_front());
    if (!rst_n && tile_idle !== 1'b0) fail("tile_idle_o high during a NoC reset");
    if (live && noc_up_cycles > 4 && idle_seen.size() == 4) begin
      steady = 1'b1;
      foreach (idle_seen[i]) if (idle_seen[i] != idle_seen[0]) steady = 1'b0;
      if (steady) begin
        if (tile_idle !== idle_seen[0]) begin
          fail($sformatf("tile_idle_o %b with %0d transactions open", tile_idle, open_model));
        end
        idle_checked++;
      end
    end
    if (rst_n && tile_idle_last === 1'b0 && tile_idle === 1'b1) idle_rises++;
    if (rst_n && tile_idle_last === 1'b1 && tile_idle === 1'b0) idle_falls++;
    tile_idle_last = tile_idle;
  end

  // Interrupt latency. The enabled status level is taken from the executor's registers, whose
  // values the register phases check, and this reference path moves it on the next NoC edge and
  // two tile clock edges, which irq_o must match on every tile clock cycle.
  logic        irq_cause;
  logic        irq_noc_ref_q;
  logic [ 1:0] irq_tile_ref_q;
  logic        irq_last;
  int unsigned irq_cycles_checked;
  int unsigned irq_changes;

  assign irq_cause = |(dut.u_exec.irq_status & dut.u_exec.irq_enable_q);

  always_ff @(posedge clk or negedge dut.core_rst_n) begin
    if (!dut.core_rst_n) begin
      irq_noc_ref_q <= 1'b0;
    end else begin
      irq_noc_ref_q <= irq_cause;
    end
  end

  always_ff @(posedge aclk or negedge aresetn) begin
    if (!aresetn) begin
      irq_tile_ref_q <= '0;
    end else begin
      irq_tile_ref_q <= {irq_tile_ref_q[0], irq_noc_ref_q};
    end
  end

  // both paths start from their first reset
  always @(negedge aclk) begin
    if (live && rst_n && aresetn) begin
      if (irq !== irq_tile_ref_q[1]) begin
        fail($sformatf("irq_o %b where the registered level through the synchronizer gives %b",
                       irq, irq_tile_ref_q[1]));
      end
      irq_cycles_checked++;
      if (irq_last !== irq) irq_changes++;
    end
    irq_last = irq;
  end

  // arrivals on the ejection link
  typedef struct {
    ppn_flit_t   flits[$];
    bit          good;
    int unsigned buffer;
    bit          to_sync;
    bit          paired;
    bit          veto;
  } arrival_t;

  typedef struct {
    int unsigned words;
    int unsigned seq;
    int unsigned mode;
    int unsigned src;
    word_t       payload[8];
    word_t       arrival;
    logic [2:0]  cls;
    bit          paired;
    bit          copy;
  } rx_msg_t;

  typedef struct {
    longint unsigned when;
    int unsigned     buffer;
    bit              to_sync;
    rx_msg_t         msg;
    word_t           word0;
    word_t           word1;
    int unsigned     hops;
    bit              startup;
    bit              veto;
  } publish_t;

  arrival_t    tt_arrivals      [ $];
  arrival_t    be_arrivals      [ $];
  publish_t    publish_expect   [ $];
  rx_msg_t     rx_published     [16] [$];
  be_packet_t  be_rx_sent       [ $];
  int unsigned rx_publish_count;
  int unsigned rx_withheld;
  int unsigned rx_vetoed;
  bit          class_any;
  int unsigned sync_rx_count;
  int unsigned be_drop_count;
  int unsigned be_reject_count;
  int unsigned in_credits       [ 2];
  bit          drive_on;

  // BE stream at the link rate: one flit per cycle whenever a VC has a credit, VCs taken in turn
  bit          rate_on;
  ppn_flit_t   rate_flits       [2] [$];
  int unsigned rate_turn;
  int unsigned rate_popped      [2];
  int unsigned rate_tail_at     [2] [$];
  int unsigned rate_tail_order  [$];
  longint unsigned rate_commits [$];
  longint unsigned rate_first_head;

  function automatic int unsigned kind_of_port(input int unsigned port);
    return (port < 16) ? 0 : (port == 16) ? 1 : port - 15;
  endfunction

  function automatic arrival_t make_tt_arrival(input int unsigned port, input int unsigned words,
                                               input int unsigned fault);
    return make_tt_arrival_kind(port, words, fault, kind_of_port(port));
  endfunction

  // faults: 1 another destination, 2 bad CRC, 3 poisoned tail, 4 last payload word missing
  function automatic arrival_t make_tt_arrival_kind(
      input int unsigned port, input int unsigned words, input int unsigned fault,
      input int unsigned kind);
    arrival_t a;
    word_t    payload[$];
    word_t    head;
    int unsigned dst;
    ppn_flit_t f;
    dst  = (fault == 1) ? (Tile + 1) % 16 : Tile;
    head = make_head('0, rnd(16), dst, port, rnd(256), rnd(8), words, kind, rnd(2));
    for (int i = 0; i < int'(words); i++) payload.push_back({$urandom, $urandom});
    f = '0;
    f.valid = 1'b1;
    f.cls = 1'b1;
    f.head = 1'b1;
    f.data = head;
    a.flits.push_back(f);
    foreach (payload[i]) begin
      f = '0;
      f.valid = 1'b1;
      f.cls = 1'b1;
      f.data = payload[i];
      if (!(fault == 4 && i == int'(words) - 1)) a.flits.push_back(f);
    end
    f = '0;
    f.valid  = 1'b1;
    f.cls    = 1'b1;
    f.tail   = 1'b1;
    f.data   = {32'd0, crc_of(head, payload)};
    if (fault == 2) f.data = f.data ^ (word_t'(1) << rnd(32));
    if (fault == 3) f.poison = 1'b1;
    a.flits.push_back(f);
    a.good    = fault == 0 && (port < 17) && kind == kind_of_port(port);
    a.buffer  = port;
    a.to_sync = port == 16;
    return a;
  endfunction

  function automatic arrival_t make_be_arrival(input int unsigned words, input int unsigned vc,
                                               input bit bad);
    arrival_t a;
    word_t    payload[$];
    word_t    head;
    ppn_flit_t f;
    head = make_head('0, rnd(16), Tile, 0, 0, 0, words, 5, 1'b0);
    for (int i = 0; i < int'(words); i++) payload.push_back({$urandom, $urandom});
    f = '0;
    f.valid = 1'b1;
    f.vc    = 1'(vc);
    f.head  = 1'b1;
    f.data  = head;
    a.flits.push_back(f);
    foreach (payload[i]) begin
      f.head = 1'b0;
      f.data = payload[i];
      a.flits.push_back(f);
    end
    f.tail = 1'b1;
    f.data = {32'd0, crc_of(head, payload)};
    if (bad) f.poison = 1'b1;
    a.flits.push_back(f);
    a.good   = !bad;
    a.buffer = vc;
    return a;
  endfunction

  // one link, TT first, BE in the gaps
  arrival_t tt_cur_arrival;
  arrival_t be_cur_arrival;
  int unsigned tt_index;
  int unsigned be_index;
  bit tt_driving;
  bit be_driving;

  always @(negedge clk) begin
    ppn_flit_t f;
    bit tt_busy;
    f = FlitIdle;
    tt_busy = 1'b0;

    if (!rst_n || !live) begin
      tt_driving  = 1'b0;
      be_driving  = 1'b0;
      tt_arrivals = {};
      be_arrivals = {};
      in_credits  = '{Cfg.vc_depth, Cfg.vc_depth};
    end else if (drive_on) begin
      if (!tt_driving && tt_arrivals.size() != 0) begin
        tt_cur_arrival = tt_arrivals.pop_front();
        if ($test$plusargs("TRACE"))
          $display(
              "cycle %0d: TT arrival %h good %0d, %0d flits",
              cyc,
              tt_cur_arrival.flits[0].data,
              tt_cur_arrival.good,
              tt_cur_arrival.flits.size()
          );
        tt_driving = 1'b1;
        tt_index   = 0;
      end
      if (tt_driving) begin
        f = tt_cur_arrival.flits[tt_index];
        tt_busy = f.valid;
        tt_index++;
        if (tt_index == tt_cur_arrival.flits.size()) begin
          tt_driving = 1'b0;
          if (tt_cur_arrival.good) begin
            publish_t  p;
            ppn_head_t h;
            h = ppn_head_t'(tt_cur_arrival.flits[0].data);
            p.when    = cyc + 4;
            p.buffer  = tt_cur_arrival.buffer;
            p.to_sync = tt_cur_arrival.to_sync;
            p.msg.words = h.words;
            p.msg.seq   = h.seq;
            p.msg.mode  = h.mode;
            p.msg.src   = h.src;
            p.msg.copy  = h.copy;
            p.msg.paired = tt_cur_arrival.paired;
            p.veto      = tt_cur_arrival.veto;
            for (int w = 0; w < 8; w++) begin
              p.msg.payload[w] = (w < int'(h.words)) ? tt_cur_arrival.flits[w+1].data : '0;
            end
            p.word0 = tt_cur_arrival.flits[1].data;
            p.word1 = (h.words > 1) ? tt_cur_arrival.flits[2].data : '0;
            p.hops = h.hops;
            p.startup = h.startup;
            publish_expect.push_back(p);
          end
        end
      end
      // an idle entry in a TT arrival is a missing flit, and BE may use that cycle
      if (rate_on) begin
        for (int i = 0; i < 2; i++) begin
          int unsigned v;
          v = (rate_turn + i) % 2;
          if (!f.valid && rate_flits[v].size() != 0 && in_credits[v] != 0) begin
            f = rate_flits[v].pop_front();
            in_credits[v]--;
            rate_turn = 1 - v;
          end
        end
      end else if (!tt_busy) begin
        if (!be_driving && be_arrivals.size() != 0) begin
          be_cur_arrival = be_arrivals.pop_front();
          be_driving = 1'b1;
          be_index = 0;
          if (be_cur_arrival.good) begin
            be_packet_t p;
            ppn_head_t  h;
            h = ppn_head_t'(be_cur_arrival.flits[0].data);
            p.dst = h.src;
            p.vc = be_cur_arrival.buffer;
            p.payload = {};
            for (int w = 0; w < int'(h.words); w++)
            p.payload.push_back(be_cur_arrival.flits[w+1].data);
            p.maybe = 1'b0;
            be_rx_sent.push_back(p);
          end
        end
        if (be_driving && in_credits[be_cur_arrival.buffer] != 0 && rnd(4) != 0) begin
          f = be_cur_arrival.flits[be_index];
          in_credits[be_cur_arrival.buffer]--;
          be_index++;
          if (be_index == be_cur_arrival.flits.size()) be_driving = 1'b0;
        end
      end
    end
    // a returned credit is usable from the next cycle, as behind a router output register
    for (int v = 0; v < 2; v++) begin
      if (in_credit.credit[v] && rst_n) in_credits[v]++;
    end
    in_flit <= f;
  end

  // publication monitor: exact tick, arrival time and sync hand-over
  always @(negedge clk) begin
    bit expect_buffer;
    bit expect_sync;
    expect_buffer = 1'b0;
    expect_sync   = 1'b0;
    if (!rst_n || !live) begin
      publish_expect = {};
    end else begin
      if (publish_expect.size() != 0 && publish_expect[0].when < cyc) fail("publication missed");
      if (publish_expect.size() != 0 && publish_expect[0].when == cyc) begin
        publish_t p;
        p = publish_expect.pop_front();
        if (p.to_sync) begin
          expect_sync = 1'b1;
          if (!sync_rx.valid || sync_rx.word0 != p.word0 || sync_rx.word1 != p.word1 ||
              sync_rx.words != 4'(p.msg.words) || sync_rx.hops != 4'(p.hops) ||
              sync_rx.startup != p.startup || sync_rx.src != TileIdW'(p.msg.src)) begin
            fail($sformatf(
                 "sync hand-over %p, expected %h %h words %0d hops %0d source %0d",
                 sync_rx,
                 p.word0,
                 p.word1,
                 p.msg.words,
                 p.hops,
                 p.msg.src
                 ));
          end
          sync_rx_count++;
        end else if ((rx_class == 3'(ResultGood) || rx_class == 3'(ResultDelay)) && !rx_veto) begin
          expect_buffer = 1'b1;
          if (!dut.rx_publish || dut.rx_publish_buf != 4'(p.buffer)) begin
            fail($sformatf("RX buffer %0d not published on tick L", p.buffer));
          end
          p.msg.arrival = now_q;
          p.msg.cls = rx_class;
          rx_published[p.buffer].push_back(p.msg);
          rx_publish_count++;
        end else if (rx_veto) begin
          // the other copy of the pair was published, or this one is not good enough
          rx_vetoed++;
        end else begin
          // the monitor's class forbids the publication: the buffer and its status stay
          rx_withheld++;
        end
      end
      if (dut.rx_publish && !expect_buffer)
        fail("RX publication off its tick or after a bad check");
      if (sync_rx.valid && !expect_sync) fail("sync hand-over off its tick");
    end
  end

  // class code from the monitor, a new random value on every tick; directed phases that need a
  // publication keep it at good or delay
  always @(posedge clk) rx_class <= class_any ? 3'(rnd(8)) : (rnd(2) != 0 ? 3'(ResultDelay) : '0);

  // pair inputs: the arrival's own on the publish tick of a data message, random on other ticks
  always @(posedge clk) begin
    if (publish_expect.size() != 0 && publish_expect[0].when == cyc + 1 && !publish_expect[0].to_sync)
    begin
      rx_paired <= publish_expect[0].msg.paired;
      rx_veto   <= publish_expect[0].veto;
    end else begin
      rx_paired <= rnd(2) != 0;
      rx_veto   <= rnd(2) != 0;
    end
  end

  // arrival records and internal sinks, from the flits on the ejection link: a TT head opens a
  // message, and the first flit that is not one of its payload words closes it; the end is
  // reported four ticks after that flit
  typedef struct {
    longint unsigned when;
    bit              crc_ok;
    bit              dst_ok;
    ppn_head_t       head;
    word_t           words[$];
  } end_expect_t;

  end_expect_t end_expect     [$];
  bit          obs_open;
  ppn_head_t   obs_head;
  word_t       obs_words      [$];
  int unsigned arrival_heads;
  int unsigned ends_good;
  int unsigned ends_bad_crc;
  int unsigned ends_poisoned;
  int unsigned ends_wrong_dst;
  int unsigned ends_cut;
  int unsigned reports_rx;
  int unsigned decisions_rx;

  always @(posedge clk) begin
    bit        tt;
    bit        head;
    bit        tail_ok;
    ppn_flit_t f;
    f = in_flit;
    if (!rst_n || !live || cyc < 2) begin
      obs_open   = 1'b0;
      end_expect = {};
    end else begin
      tt   = f.valid && f.cls;
      head = tt && f.head && !f.poison;
      if (arrival_head.valid !== head || (head && arrival_head.head !== ppn_head_t'(f.data))) begin
        fail($sformatf("arrival_head_o %p for flit %p", arrival_head, f));
      end
      if (head) arrival_heads++;

      if (obs_open) begin
        if (tt && !f.head && !f.tail && !f.poison && obs_words.size() < int'(obs_head.words)) begin
          obs_words.push_back(f.data);
        end else begin
          end_expect_t e;
          tail_ok = tt && f.tail && !f.head && !f.poison;
          e.when = cyc + 4;
          e.head = obs_head;
          e.words = obs_words;
          e.dst_ok = obs_head.dst == 4'(Tile);
          e.crc_ok = tail_ok && obs_words.size() == int'(obs_head.words) && obs_head.words != 0 &&
                     obs_head.words <= 8 && f.data == {32'd0, crc_of(obs_head, obs_words)};
          if (tt && f.tail && f.poison) ends_poisoned++;
          else if (!tail_ok) ends_cut++;
          else if (!e.crc_ok) ends_bad_crc++;
          else if (!e.dst_ok) ends_wrong_dst++;
          else ends_good++;
          end_expect.push_back(e);
          obs_open = 1'b0;
        end
      end
      if (head) begin
        obs_open  = 1'b1;
        obs_head  = ppn_head_t'(f.data);
        obs_words = {};
      end

      if (end_expect.size() != 0 && end_expect[0].when < cyc) fail("arrival end missed");
      if (end_expect.size() != 0 && end_expect[0].when == cyc) begin
        end_expect_t e;
        bit          good;
        ppn_msg_rx_t expect_report;
        ppn_msg_rx_t expect_decision;
        e = end_expect.pop_front();
        if (arrival_end !== '{valid: 1'b1, crc_ok: e.crc_ok, dst_ok: e.dst_ok}) begin
          fail($sformatf(
               "arrival_end_o %p for head %h, expected crc_ok %0d dst_ok %0d",
               arrival_end,
               e.head,
               e.crc_ok,
               e.dst_ok
               ));
        end
        good = e.crc_ok && e.dst_ok;
        expect_report = '0;
        expect_decision = '0;
        if (good && e.head.port == 5'd18 && e.head.kind == 3'd3) begin
          expect_report.valid = 1'b1;
          expect_report.src   = e.head.src;
          foreach (e.words[k]) expect_report.words[k] = e.words[k];
          reports_rx++;
        end
        if (good && e.head.port == 5'd19 && e.head.kind == 3'd4) begin
          expect_decision.valid = 1'b1;
          expect_decision.src = e.head.src;
          expect_decision.words[0] = e.words[0];
          decisions_rx++;
        end
        if (report_rx.valid || expect_report.valid) begin
          if (report_rx !== expect_report) begin
            fail($sformatf("report_rx_o %p, expected %p", report_rx, expect_report));
          end
        end
        if (decision_rx.valid || expect_decision.valid) begin
          if (decision_rx !== expect_decision) begin
            fail($sformatf("decision_rx_o %p, expected %p", decision_rx, expect_decision));
          end
        end
      end else begin
        if (arrival_end.valid) fail("arrival_end_o with no message ending four ticks before");
        if (report_rx.valid) fail("report_rx_o off a publish tick");
        if (decision_rx.valid) fail("decision_rx_o off a publish tick");
      end
    end
  end

  // tile port master
  logic              aw_hs;
  logic              w_hs;
  logic              ar_hs;
  logic              b_hs;
  logic        [3:0] b_id_c;
  logic        [1:0] b_resp_c;
  logic              r_hs;
  logic        [3:0] r_id_c;
  word_t             r_data_c;
  logic        [1:0] r_resp_c;
  logic              r_last_c;
  int unsigned       ready_bias;
  int unsigned       aclk_edges_in_noc_reset;
  bit                sweep_on;
  bit                sweep_ready_set;
  bit                sweep_bready;
  bit                sweep_rready;

  always @(posedge aclk) begin
    aw_hs    <= req.aw_valid && rsp.aw_ready;
    w_hs     <= req.w_valid && rsp.w_ready;
    ar_hs    <= req.ar_valid && rsp.ar_ready;
    b_hs     <= rsp.b_valid && req.b_ready;
    b_id_c   <= rsp.b_id;
    b_resp_c <= rsp.b_resp;
    r_hs     <= rsp.r_valid && req.r_ready;
    r_id_c   <= rsp.r_id;
    r_data_c <= rsp.r_data;
    r_resp_c <= rsp.r_resp;
    r_last_c <= rsp.r_last;
    // the port sees a NoC reset from the third aclk edge after rst_noc_n falls
    if (rst_n) aclk_edges_in_noc_reset = 0;
    else if (aclk_edges_in_noc_reset < 4) aclk_edges_in_noc_reset++;
    if (live && aresetn && !rst_n && aclk_edges_in_noc_reset >= 4 &&
        (rsp.aw_ready || rsp.w_ready || rsp.ar_ready)) begin
      fail("tile port ready while the NoC side is in reset");
    end
    if (live && !aresetn && (rsp.aw_ready || rsp.w_ready || rsp.ar_ready || rsp.b_valid || rsp.r_valid)) begin
      fail($sformatf(
           "tile port active while in reset %b%b%b%b%b",
           rsp.aw_ready,
           rsp.w_ready,
           rsp.ar_ready,
           rsp.b_valid,
           rsp.r_valid
           ));
    end
  end

  always @(negedge aclk) begin
    if (sweep_ready_set) begin
      req.b_ready <= aresetn && sweep_bready;
      req.r_ready <= aresetn && sweep_rready;
    end else begin
      req.b_ready <= aresetn && rnd(100) >= ready_bias;
      req.r_ready <= aresetn && rnd(100) >= ready_bias;
    end
  end

  typedef struct {
    logic [15:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic [3:0]  id;
  } ax_t;

  typedef enum int {
    WrTx,
    WrBe,
    WrOther
  } wr_kind_e;

  typedef struct {
    logic [3:0]  id;
    logic [1:0]  resp;
    int unsigned epoch;
    wr_kind_e    kind;
    int unsigned buffer;
    int unsigned tag;
    int unsigned events_seq;
    bit          strict;
  } b_expect_t;

  b_expect_t b_expect[$];
  int unsigned reset_errors;
  bit live;

  // EVENTS as the NoC side must show it: writes take effect in AW order, resets clear it
  typedef struct {
    int unsigned     seq;
    logic [CtxW-1:0] value;
  } events_write_t;

  events_write_t            events_writes    [$];
  logic          [CtxW-1:0] events_model;
  int unsigned              events_seq;
  int unsigned              events_changes;
  int unsigned              events_checked;
  bit                       strict_responses;
  int unsigned              strict_checked;

  // the executor enters a tile reset on the second or third clk_noc edge after aresetn falls
  int unsigned noc_edges_in_tile_reset;

  // a reset held from time zero reaches the flops only at their first clock edge
  always @(posedge clk) begin
    if (aresetn) noc_edges_in_tile_reset = 0;
    else if (noc_edges_in_tile_reset < 4) noc_edges_in_tile_reset++;
    if (live && cyc >= 2) begin
      if (rst_n && !aresetn && noc_edges_in_tile_reset < 4) begin
        // entering the tile reset: zero, the value held or an EVENTS write still in flight
        bit known;
        known = events == '0 || events == events_model;
        foreach (events_writes[i]) known |= events == events_writes[i].value;
        if (!known) begin
          fail($sformatf("events_o %h while the tile reset is entered, held %h", events,
                         events_model));
        end
      end else if (!rst_n || !aresetn) begin
        if (events != '0) fail($sformatf("events_o %h while a reset is asserted", events));
        events_model  = '0;
        events_writes = {};
      end else if (events != events_model) begin
        // writes of the value already held leave no trace
        while (events_writes.size() != 0 && events_writes[0].value == events_model) begin
          void'(events_writes.pop_front());
        end
        if (events_writes.size() == 0 || events_writes[0].value != events) begin
          fail($sformatf(
               "events_o changed from %h to %h with no such EVENTS write outstanding",
               events_model,
               events
               ));
        end
        void'(events_writes.pop_front());
        events_model = events;
        events_changes++;
      end
    end
  end
  int unsigned b_checked;
  int unsigned r_checked;
  int unsigned errors_checked;

  // the specification's access rules, written independently of the RTL
  function automatic logic [1:0] expected_resp(input ax_t a, input bit write, input bit strobes_ok);
    int unsigned off;
    int unsigned word;
    int unsigned first;
    int unsigned last;
    bit wrap_ok;
    off = a.addr;
    wrap_ok = a.len == 1 || a.len == 3 || a.len == 7 || a.len == 15;
    if (!(off < 'h400 || (off >= 'h800 && off < 'h1000) || (off >= 'h1000 && off < 'h1080) ||
          (off >= 'h1100 && off < 'h1180) || off == 'h1180 ||
          (off >= 'h1200 && off <= 'h1228 && off % 8 == 0))) begin
      return (off >= 'h1200 && off <= 'h1228) ? AxiRespSlverr : AxiRespDecerr;
    end
    if (a.size != 3 || a.burst == 3 || off % 8 != 0 || (a.burst == AxiBurstWrap && !wrap_ok)) begin
      return AxiRespSlverr;
    end
    if (write && !strobes_ok) return AxiRespSlverr;
    if (off < 'h400) begin
      word = (off % 64) / 8;
      if (write) return (word == 0 && a.len <= 7) ? AxiRespOkay : AxiRespSlverr;
      first = (a.burst == AxiBurstWrap) ? word / (a.len + 1) * (a.len + 1) : word;
      last  = (a.burst == AxiBurstFixed) ? word : first + a.len;
      return (last <= 7) ? AxiRespOkay : AxiRespSlverr;
    end
    if (off < 'h1000) begin
      word = (off % 128) / 8;
      if (write) return AxiRespSlverr;
      first = (a.burst == AxiBurstWrap) ? word / (a.len + 1) * (a.len + 1) : word;
      last  = (a.burst == AxiBurstFixed) ? word : first + a.len;
      return (last <= 9) ? AxiRespOkay : AxiRespSlverr;
    end
    if (off < 'h1080) begin
      if (!write) return (a.len == 0) ? AxiRespOkay : AxiRespSlverr;
      return (off == 'h1000 && a.burst != AxiBurstWrap && a.len <= 8) ? AxiRespOkay : AxiRespSlverr;
    end
    if (off < 'h1180) begin
      if (write || off != 'h1100 || a.burst == AxiBurstWrap || (a.burst == AxiBurstIncr && a.len > 15))
        return AxiRespSlverr;
      return AxiRespOkay;
    end
    if (a.len != 0) return AxiRespSlverr;
    if (write && !(off == 'h1200 || off == 'h1208 || off == 'h1210)) return AxiRespSlverr;
    return AxiRespOkay;
  endfunction

  task automatic wait_aclk_cycles(input int unsigned n);
    repeat (n) @(negedge aclk);
  endtask

  task automatic axi_write(input ax_t a, input word_t data[$], input logic [7:0] strb[$],
                           input logic [1:0] resp, input wr_kind_e kind, input int unsigned buffer,
                           input int unsigned tag);
    b_expect_t e;
    while (b_expect.size() >= 4) @(negedge aclk);
    write_lock.get(1);
    e = '{
        id: a.id,
        resp: resp,
        epoch: noc_epoch,
        kind: kind,
        buffer: buffer,
        tag: tag,
        events_seq: 0,
        strict: strict_responses
    };
    // a legal EVENTS write may take effect even where a reset turns its response into SLVERR
    if (a.addr == 16'h1200 && expected_resp(
            a, 1'b1, strb.size() != 0 && strb[0] == 8'hFF
        ) == AxiRespOkay) begin
      events_writes.push_back('{seq: ++events_seq, value: data[0][CtxW-1:0]});
      e.events_seq = events_seq;
    end
    req.aw_valid <= 1'b1;
    req.aw       <= '{id: a.id, addr: a.addr, len: a.len, size: a.size, burst: a.burst};
    do @(negedge aclk); while (!aw_hs);
    req.aw_valid <= 1'b0;
    b_expect.push_back(e);
    for (int i = 0; i <= int'(a.len); i++) begin
      if (rnd(3) == 0) begin
        req.w_valid <= 1'b0;
        wait_aclk_cycles(1 + rnd(3));
      end
      req.w_valid <= 1'b1;
      req.w_data  <= data[i];
      req.w_strb  <= strb[i];
      req.w_last  <= i == int'(a.len);
      do @(negedge aclk); while (!w_hs);
    end
    req.w_valid <= 1'b0;
    write_lock.put(1);
  endtask

  // write responses, in order
  always @(negedge aclk) begin
    if (!aresetn || !live) begin
      b_expect = {};
    end else if (b_hs && !sweep_on) begin
      b_expect_t e;
      if (b_expect.size() == 0) fail("write response with nothing outstanding");
      e = b_expect.pop_front();
      if (b_id_c != e.id) fail($sformatf("BID %0d, expected %0d", b_id_c, e.id));
      if (b_resp_c != e.resp &&
          (e.strict || !(e.epoch != noc_epoch && b_resp_c == AxiRespSlverr))) begin
        fail($sformatf("BRESP %0d, expected %0d", b_resp_c, e.resp));
      end
      if (b_resp_c != e.resp) reset_errors++;
      if (e.strict) strict_checked++;
      b_checked++;
      // a B for an EVENTS write comes only after the write has reached events_o
      if (e.events_seq != 0 && e.epoch == noc_epoch && b_resp_c == AxiRespOkay) begin
        while (events_writes.size() != 0 && events_writes[0].seq <= e.events_seq) begin
          if (events_writes[0].value != events_model) begin
            fail($sformatf(
                 "EVENTS write of %h answered while events_o is still %h",
                 events_writes[0].value,
                 events_model
                 ));
          end
          void'(events_writes.pop_front());
        end
        events_checked++;
      end
      if (e.kind == WrTx) begin
        // a write that completed makes its copy the only one older injections can see
        int idx;
        idx = -1;
        foreach (tx_copies[e.buffer][i]) if (tx_copies[e.buffer][i].tag == e.tag) idx = i;
        if (b_resp_c == AxiRespOkay && e.epoch == noc_epoch && idx >= 0) begin
          tx_copies[e.buffer][idx].definite = 1'b1;
          for (int i = 0; i < idx; i++) void'(tx_copies[e.buffer].pop_front());
          tx_unknown[e.buffer] = 1'b0;
        end else if (idx >= 0 && b_resp_c != AxiRespOkay) begin
          tx_copies[e.buffer].delete(idx);
        end
      end
      if (e.kind == WrBe && b_resp_c != AxiRespOkay) begin
        foreach (be_tx_expect[i]) if (be_tx_expect[i].maybe) be_tx_expect.delete(i);
      end else if (e.kind == WrBe) begin
        foreach (be_tx_expect[i]) be_tx_expect[i].maybe = 1'b0;
      end
    end
  end

  semaphore read_lock = new(1);
  semaphore write_lock = new(1);

  task automatic axi_read(input ax_t a, output word_t data[$], output logic [1:0] resp[$]);
    int unsigned ar_epoch;
    axi_read_epoch(a, data, resp, ar_epoch);
  endtask

  // also returns the NoC reset count seen when AR was accepted
  task automatic axi_read_epoch(input ax_t a, output word_t data[$], output logic [1:0] resp[$],
                                output int unsigned ar_epoch);
    data = {};
    resp = {};
    read_lock.get(1);
    req.ar_valid <= 1'b1;
    req.ar       <= '{id: a.id, addr: a.addr, len: a.len, size: a.size, burst: a.burst};
    do @(negedge aclk); while (!ar_hs);
    ar_epoch = noc_epoch;
    req.ar_valid <= 1'b0;
    while (1) begin
      @(negedge aclk);
      if (r_hs) begin
        if (r_id_c != a.id) fail($sformatf("RID %0d, expected %0d", r_id_c, a.id));
        data.push_back(r_data_c);
        resp.push_back(r_resp_c);
        if (r_last_c != (data.size() == int'(a.len) + 1)) fail("RLAST not on the last beat");
        if (r_last_c) break;
      end
    end
    read_lock.put(1);
    r_checked++;
  endtask

  // TX traffic
  task automatic tx_write_random(input bit legal_only);
    ax_t a;
    word_t data[$];
    logic [7:0] strb[$];
    logic [1:0] resp;
    int unsigned buffer;
    int unsigned beats;
    bit strobes_ok;
    int unsigned pick;
    tx_copy_t copy;
    buffer = rnd(16);
    a.id = 4'(rnd(16));
    a.size = 3;
    a.burst = 2'(rnd(3));
    beats = (a.burst == AxiBurstWrap) ? (2 << rnd(3)) : 1 + rnd(8);
    a.len = 8'(beats - 1);
    a.addr = 16'(buffer * 64);
    strobes_ok = 1'b1;
    pick = rnd(6);
    if (!legal_only) begin
      case (pick)
        0: a.addr += 16'(8 * (1 + rnd(7)));
        1: a.len = 8'(8 + rnd(8));
        2: a.size = 3'(rnd(3));
        3: strobes_ok = 1'b0;
        4: a.burst = 2'd3;
        default: a.addr = 16'h0400 + 16'(rnd('h400));
      endcase
    end
    copy.defined = '0;
    for (int i = 0; i <= int'(a.len); i++) begin
      data.push_back({$urandom, $urandom});
      strb.push_back(8'hFF);
      if (i < 8) begin
        int unsigned w = (a.burst == AxiBurstFixed) ? 0 : i;
        copy.data[w] = data[i];
        copy.defined[w] = 1'b1;
      end
    end
    if (!strobes_ok) strb[rnd(int'(a.len)+1)] = 8'h0F;
    resp = expected_resp(a, 1'b1, strobes_ok);
    if (resp != AxiRespOkay) errors_checked++;
    copy.definite = 1'b0;
    copy.tag = ++tx_tag;
    if (resp == AxiRespOkay) tx_copies[buffer].push_back(copy);
    axi_write(a, data, strb, resp, (resp == AxiRespOkay) ? WrTx : WrOther, buffer, copy.tag);
  endtask

  function automatic bit has_copy(input tx_copy_t copies[$], input int unsigned tag);
    foreach (copies[i]) if (copies[i].tag == tag) return 1'b1;
    return 1'b0;
  endfunction

  task automatic tx_read_check();
    ax_t a;
    word_t data[$];
    logic [1:0] resp[$];
    int unsigned buffer;
    int unsigned epoch;
    int unsigned ar_epoch;
    int unsigned word;
    int unsigned words[$];
    bit unknown;
    bit matched;
    tx_copy_t seen_copies[$];
    bit reading;
    epoch = noc_epoch;
    buffer = rnd(16);
    a.id = 4'(rnd(16));
    a.size = 3;
    a.burst = 2'(rnd(3));
    a.len = (a.burst == AxiBurstWrap) ?
        8'((2 << rnd(3)) - 1) : (a.burst == AxiBurstFixed) ? 8'(rnd(12)) : 8'(rnd(8));
    word = (a.burst == AxiBurstIncr) ? rnd(8 - a.len) : rnd(8);
    a.addr = 16'(buffer * 64 + word * 8);
    for (int i = 0; i <= int'(a.len); i++) begin
      words.push_back(word);
      if (a.burst == AxiBurstIncr) word++;
      if (a.burst == AxiBurstWrap)
        word = (word / (a.len + 1)) * (a.len + 1) + (word + 1) % (a.len + 1);
    end
    seen_copies = tx_copies[buffer];
    unknown = tx_unknown[buffer];
    // a copy can be published and replaced while a long read is in flight, so collect them all
    reading = 1'b1;
    fork
      begin
        axi_read_epoch(a, data, resp, ar_epoch);
        reading = 1'b0;
      end
      while (reading) begin
        @(negedge aclk);
        if (noc_epoch == epoch) begin
          foreach (tx_copies[buffer][c]) begin
            if (!has_copy(seen_copies, tx_copies[buffer][c].tag)) begin
              seen_copies.push_back(tx_copies[buffer][c]);
            end
          end
        end
      end
    join
    foreach (resp[i]) begin
      if (resp[i] != AxiRespOkay && !(epoch != noc_epoch && resp[i] == AxiRespSlverr)) begin
        fail("TX read response");
      end
    end
    // a read cut by a NoC reset may still have been served before it, from the old copies
    if (unknown || resp[0] != AxiRespOkay || ar_epoch != epoch) return;
    if (epoch == noc_epoch) begin
      if (tx_unknown[buffer]) return;
      foreach (tx_copies[buffer][c]) seen_copies.push_back(tx_copies[buffer][c]);
    end
    // the words must come from one copy published while the read was in flight
    matched = 1'b0;
    foreach (seen_copies[c]) begin
      bit same = 1'b1;
      foreach (data[i]) begin
        if (resp[i] == AxiRespOkay && seen_copies[c].defined[words[i]] &&
            seen_copies[c].data[words[i]] != data[i]) begin
          same = 1'b0;
        end
      end
      if (same) matched = 1'b1;
    end
    if (!matched) fail($sformatf("TX read of buffer %0d returned no published copy", buffer));
    tx_reads_checked++;
  endtask

  // RX reads: one whole published message and its status
  task automatic rx_read_check(input int unsigned buffer, input bit full);
    ax_t a;
    word_t data[$];
    logic [1:0] resp[$];
    int unsigned count;
    int unsigned epoch;
    rx_msg_t m;
    epoch = noc_epoch;
    if (full) begin
      a = '{
          addr: 16'h0800 + 16'(buffer * 128),
          len: 8'd9,
          size: 3'd3,
          burst: AxiBurstIncr,
          id: 4'(rnd(16))
      };
    end else begin
      a = '{
          addr: 16'h0800 + 16'(buffer * 128) + 16'h40,
          len: 8'd1 + 8'(rnd(2)),
          size: 3'd3,
          burst: AxiBurstFixed,
          id: 4'(rnd(16))
      };
    end
    axi_read(a, data, resp);
    foreach (resp[i]) begin
      if (resp[i] != AxiRespOkay) begin
        if (epoch != noc_epoch && resp[i] == AxiRespSlverr && data[i] == '0) begin
          reset_errors++;
          return;
        end
        fail("RX read response");
      end
    end
    if (epoch != noc_epoch) return;
    if (!full) begin
      foreach (data[i]) if (data[i] != data[0]) fail("FIXED read of an RX word changed");
      return;
    end
    count = data[8][63:32];
    if (data[8][0] != (count != 0)) fail("RX valid bit and publish count disagree");
    if (count > rx_published[buffer].size()) fail("RX publish count ahead of the arrivals");
    if (count == 0) return;
    m = rx_published[buffer][count-1];
    if (data[8][7:4] != 4'(m.words) || data[8][15:8] != 8'(m.seq) || data[8][18:16] != 3'(m.mode) ||
        data[8][23:20] != 4'(m.src) || data[8][3:1] != m.cls || data[8][24] != m.copy ||
        data[8][25] != m.paired || data[8][31:26] != '0 || data[8][19] != 1'b0) begin
      fail($sformatf("RX status word %h for message %0d of buffer %0d", data[8], count, buffer));
    end
    if (data[9] != m.arrival) fail($sformatf("RX arrival %0d, expected %0d", data[9], m.arrival));
    for (int w = 0; w < int'(m.words); w++) begin
      if (data[w] != m.payload[w])
        fail($sformatf("torn RX read of buffer %0d word %0d", buffer, w));
    end
  endtask

  // registers
  task automatic reg_write(input logic [15:0] addr, input word_t value, input logic [1:0] resp);
    word_t d[$];
    logic [7:0] s[$];
    d = {value};
    s = {8'hFF};
    axi_write('{addr: addr, len: 0, size: 3, burst: AxiBurstIncr, id: 4'(rnd(16))}, d, s, resp,
              WrOther, 0, 0);
  endtask

  task automatic reg_read(input logic [15:0] addr, output word_t value, output logic [1:0] resp);
    word_t d[$];
    logic [1:0] r[$];
    axi_read('{addr: addr, len: 0, size: 3, burst: AxiBurstIncr, id: 4'(rnd(16))}, d, r);
    value = d[0];
    resp  = r[0];
  endtask

  task automatic drain_writes();
    int unsigned waited;
    waited = 0;
    while (b_expect.size() != 0) begin
      @(negedge aclk);
      if (++waited > 20000) fail("write responses never came");
    end
  endtask

  task automatic wait_noc(input int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  // reset control
  task automatic tile_reset(input int unsigned cycles);
    int unsigned drops_before;
    @(negedge aclk);
    aresetn = 1'b0;
    req = '0;
    drops_before = be_drop_count;
    // The NoC ends of the write-beat and read-command FIFOs take the reset on the third edge,
    // one edge after the executor, as when their level's first flop goes metastable. The
    // executor must leave the heads alone in that edge.
    fork
      begin
        @(posedge clk);
        #1;
        if (!aresetn) begin
          dut.u_wbeat_fifo.u_r_peer_level.stage_q[0] = 1'b1;
          dut.u_rcmd_fifo.u_r_peer_level.stage_q[0] = 1'b1;
          dut_plain.u_wbeat_fifo.u_r_peer_level.stage_q[0] = 1'b1;
          dut_plain.u_rcmd_fifo.u_r_peer_level.stage_q[0] = 1'b1;
        end
      end
    join_none
    be_rx_sent = {};
    // the NoC side takes the tile for reset from its third clk_noc edge after aresetn falls
    repeat (3) @(posedge clk);
    @(negedge clk);
    be_arrivals.push_back(make_be_arrival(2, rnd(2), 1'b0));
    wait_aclk_cycles(cycles);
    wait_noc(30);
    #(211);
    if (be_drop_count != drops_before + 4) fail("BE packet for a tile in reset not dropped");
    be_rx_sent = {};
    aresetn = 1'b1;
  endtask

  task automatic noc_reset(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    noc_reset_models();
    wait_noc(cycles);
    rst_n = 1'b1;
  endtask

  task automatic noc_reset_models();
    time_origin = '0;
    noc_epoch++;
    for (int b = 0; b < 16; b++) begin
      tx_copies[b] = {};
      tx_unknown[b] = 1'b1;
      rx_published[b] = {};
    end
    tt_expect = {};
    be_tx_expect = {};
    credit_due[0] = {};
    credit_due[1] = {};
    for (int d = 0; d < 16; d++) routes[d] = '0;
  endtask

  // first access after a reset: a TX write that must be accepted and take effect
  task automatic first_access_write();
    word_t data[$];
    logic [7:0] strb[$];
    tx_copy_t copy;
    int unsigned buffer;
    buffer = rnd(16);
    copy.defined = '1;
    for (int i = 0; i < 8; i++) begin
      data.push_back({$urandom, $urandom});
      strb.push_back(8'hFF);
      copy.data[i] = data[i];
    end
    copy.definite = 1'b0;
    copy.tag = ++tx_tag;
    tx_copies[buffer].push_back(copy);
    axi_write('{addr: 16'(buffer * 64), len: 7, size: 3, burst: AxiBurstIncr, id: 4'(rnd(16))},
              data, strb, AxiRespOkay, WrTx, buffer, copy.tag);
    drain_writes();
    if (tx_unknown[buffer] || tx_copies[buffer].size() != 1) fail("first access after reset lost");
  endtask

  // test phases
  task automatic phase_tx(input int unsigned count, input bit legal_only);
    fork
      begin
        for (int i = 0; i < int'(count); i++) begin
          tx_write_random(legal_only);
          if (rnd(4) == 0) wait_aclk_cycles(rnd(20));
        end
      end
      begin
        for (int i = 0; i < int'(count) / 4; i++) begin
          tx_read_check();
        end
      end
    join
    drain_writes();
  endtask

  // Replicated pairs. Copy A and copy B of one TX buffer are fired while full bursts to that
  // buffer stream in. Both copies must carry one whole burst, the same one, and every later
  // burst must be answered only after the hold has ended.
  typedef enum int unsigned {
    PairBoth,
    PairDisabled,
    PairOther,
    PairNone,
    PairBusy,
    PairForeign,
    PairAgain,
    PairCases
  } pair_case_e;

  typedef struct {
    word_t       head;
    word_t       payload[$];
  } pair_msg_t;

  typedef struct {
    int unsigned burst;
    time         hold_end;
  } pair_done_t;

  ppn_inj_cmd_t pair_cmd;
  bit           pair_on;
  bit           pair_writer_on;
  int unsigned  pair_buffer;
  word_t        pair_burst      [$][8];
  time          pair_b_time     [$];
  pair_msg_t    pair_seen       [$];
  pair_msg_t    pair_open_msg;
  bit           pair_msg_open;
  pair_done_t   pair_done       [$];
  int unsigned  pair_case_count [PairCases];
  int unsigned  pair_deferred;
  int unsigned  pair_defer_reads;
  int unsigned  pair_again_waiting;
  logic         pair_defer_last;

  // TT messages on the link, and the phase's write responses in AW order
  always @(negedge clk) begin
    if (!pair_on) begin
      pair_msg_open = 1'b0;
    end else if (out_flit.valid && out_flit.cls) begin
      if (out_flit.head) begin
        pair_open_msg.head = out_flit.data;
        pair_open_msg.payload = {};
        pair_msg_open = 1'b1;
      end else if (out_flit.tail) begin
        if (pair_msg_open) pair_seen.push_back(pair_open_msg);
        pair_msg_open = 1'b0;
      end else begin
        pair_open_msg.payload.push_back(out_flit.data);
      end
    end
  end

  always @(posedge aclk) begin
    if (pair_on && rsp.b_valid && req.b_ready) pair_b_time.push_back($time);
  end

  // deferred publishes, and read runs started while one waits (coverage only)
  always @(posedge clk) begin
    pair_defer_last <= dut.u_exec.defer_q;
    if (pair_on && dut.u_exec.defer_q && !pair_defer_last) pair_deferred++;
    if (pair_on && dut.u_exec.defer_q && dut.u_exec.run_start) pair_defer_reads++;
  end

  // A command for the next tick, set just after a clock edge; pair_tick() takes it away again.
  // Returns the tick as the scheduler model counts it.
  task automatic pair_fire(input int unsigned port, input int unsigned words, input bit paired,
                           input bit copy, input bit enable, input bit starts,
                           output longint unsigned instant);
    tt_expect_t e;
    pair_cmd          = '0;
    pair_cmd.valid    = 1'b1;
    pair_cmd.dst      = 4'(rnd(16));
    pair_cmd.port     = 5'(port);
    pair_cmd.route    = random_route();
    pair_cmd.words_m1 = 3'(words - 1);
    pair_cmd.mode     = 3'(rnd(8));
    pair_cmd.seq      = 8'(rnd(256));
    pair_cmd.paired   = paired;
    pair_cmd.copy     = copy;
    tt_enable         = enable;
    instant           = cyc;
    if (starts) begin
      e.instant  = cyc;
      e.head     = '0;
      e.startup  = 1'b0;
      e.port     = port;
      e.words    = words;
      e.word0    = '0;
      e.word1    = '0;
      e.unknown  = tx_unknown[port];
      e.copies   = tx_copies[port];
      e.internal = {};
      tt_expect.push_back(e);
    end
  endtask

  task automatic pair_tick();
    @(posedge clk);
    #1;
    pair_cmd  = '0;
    tt_enable = 1'b1;
  endtask

  // The hold as the executor sees it: set from copy A's tick, gone from the tick after its end.
  // Each pair sets the first tick, and the last once it is known.
  longint unsigned pair_hold_from;
  longint unsigned pair_hold_to;
  string           pair_hold_what;

  always @(negedge clk) begin
    if (pair_on && pair_hold_from != 0 && cyc > pair_hold_from) begin
      if ((pair_hold_to == 0 || cyc < pair_hold_to) &&
          (!dut.tx_hold || dut.tx_hold_buf != 4'(pair_buffer))) begin
        fail($sformatf("TX buffer %0d not held %0d ticks after copy A (%s)", pair_buffer,
                       cyc - pair_hold_from, pair_hold_what));
      end
      if (cyc == pair_hold_to && dut.tx_hold) begin
        fail($sformatf("TX buffer %0d still held after %s", pair_buffer, pair_hold_what));
      end
    end
  end

  function automatic int pair_burst_of(input word_t payload[$]);
    for (int k = pair_burst.size() - 1; k >= 0; k--) begin
      bit same = 1'b1;
      foreach (payload[w]) if (pair_burst[k][w] != payload[w]) same = 1'b0;
      if (same) return k;
    end
    return -1;
  endfunction

  // copy A and copy B as the executor must have seen them, checked at the end of the phase
  task automatic pair_record(input pair_msg_t a, input time hold_end);
    ppn_head_t head;
    int        burst;
    head = ppn_head_t'(a.head);
    if (head.port != 5'(pair_buffer) || head.copy) fail("copy A head");
    burst = pair_burst_of(a.payload);
    if (burst < 0) fail($sformatf("copy A of buffer %0d carries no whole burst", pair_buffer));
    pair_done.push_back('{burst: burst, hold_end: hold_end});
  endtask

  task automatic pair_one(input int unsigned index);
    pair_case_e      pick;
    int unsigned     words;
    int unsigned     gap;
    int unsigned     other;
    int unsigned     need;
    int unsigned     sent;
    longint unsigned at_a;
    longint unsigned at_b;
    time             first_end;
    time             hold_end;
    ppn_head_t       head;
    string           what;
    pick  = (index % 2 == 0) ? PairBoth : pair_case_e'(1 + index / 2 % (PairCases - 1));
    words = 1 + rnd(8);
    gap   = rnd(12);
    other = (pair_buffer + 1 + rnd(15)) % 16;
    need  = 3 * words + gap + 12;
    // the pair stays inside one cycle, so the boundary ends only a pair without copy B
    do @(negedge clk); while (time_base.tick < 2 || time_base.tick + need >= CycleLen);
    pair_seen = {};
    pair_tick();
    pair_fire(pair_buffer, words, 1'b1, 1'b0, 1'b1, 1'b1, at_a);
    pair_tick();
    pair_hold_to   = 0;
    pair_hold_from = at_a;
    sent = 1;
    first_end = 0;
    // copy B can start once copy A's tail has been sent
    unique case (pick)
      PairBoth: begin
        pair_hold_what = "copy B's last read";
        repeat (words + 1 + gap) @(negedge clk);
        pair_tick();
        pair_fire(pair_buffer, words, 1'b1, 1'b1, 1'b1, 1'b1, at_b);
        pair_tick();
        pair_hold_to = at_b + words;
        sent = 2;
      end
      PairDisabled: begin
        pair_hold_what = "a copy B with TT disabled";
        repeat (words + 1 + gap) @(negedge clk);
        pair_tick();
        pair_fire(pair_buffer, words, 1'b1, 1'b1, 1'b0, 1'b0, at_b);
        pair_tick();
        pair_hold_to = at_b + 1;
      end
      PairOther, PairForeign: begin
        pair_hold_what = (pick == PairOther) ? "a message of another buffer" :
            "copy B of another buffer";
        repeat (words + 1 + gap) @(negedge clk);
        pair_tick();
        pair_fire(other, words, pick == PairForeign, pick == PairForeign, 1'b1, 1'b1, at_b);
        pair_tick();
        pair_hold_to = at_b + 1;
        sent = 2;
      end
      PairBusy: begin
        pair_hold_what = "a copy B fired during copy A";
        repeat (rnd(words + 1)) @(negedge clk);
        pair_tick();
        pair_fire(pair_buffer, words, 1'b1, 1'b1, 1'b1, 1'b0, at_b);
        pair_tick();
        pair_hold_to = at_b + 1;
      end
      PairAgain: begin
        // copy B not sent, and a new pair of the buffer starts on the very next tick, while a
        // publish held back by the first pair may still be waiting
        pair_hold_what = "a new copy A right behind a copy B with TT disabled";
        repeat (words + 1 + gap) @(negedge clk);
        pair_tick();
        pair_fire(pair_buffer, words, 1'b1, 1'b1, 1'b0, 1'b0, at_b);
        pair_hold_to = at_b + 1;
        @(posedge clk);
        #1;
        first_end = $time - 1;
        if (dut.u_exec.defer_q) pair_again_waiting++;
        pair_fire(pair_buffer, words, 1'b1, 1'b0, 1'b1, 1'b1, at_a);
        pair_tick();
        pair_hold_to   = 0;
        pair_hold_from = at_a;
        repeat (words + 1 + gap) @(negedge clk);
        pair_tick();
        pair_fire(pair_buffer, words, 1'b1, 1'b1, 1'b1, 1'b1, at_b);
        pair_tick();
        pair_hold_to = at_b + words;
        sent = 3;
      end
      default: begin
        pair_hold_what = "the cycle boundary";
        do @(negedge clk); while (!time_base.boundary);
        pair_hold_to = cyc + 1;
      end
    endcase
    while (cyc < pair_hold_to) @(negedge clk);
    // no later than the edge that ends the hold, wherever the wait above stopped
    hold_end = $time - NocHalf - 1;
    pair_hold_from = 0;
    what = pair_hold_what;
    repeat (words + 6) @(negedge clk);
    if (pair_seen.size() != sent) begin
      fail($sformatf("%0d TT messages for a pair ended by %s, expected %0d", pair_seen.size(),
                     what, sent));
    end
    if (pick == PairAgain) begin
      pair_record(pair_seen[0], first_end);
      void'(pair_seen.pop_front());
    end
    pair_record(pair_seen[0], hold_end);
    if (sent >= 2) begin
      head = ppn_head_t'(pair_seen[1].head);
      if (head.copy != (pick != PairOther)) begin
        fail($sformatf("head copy bit %0d after %s", head.copy, what));
      end
      if ((pick == PairBoth || pick == PairAgain) && pair_seen[1].payload != pair_seen[0].payload)
      begin
        fail($sformatf("copies A and B of buffer %0d differ (copy A has burst %0d)", pair_buffer,
                       pair_done[$].burst));
      end
    end
    pair_case_count[pick]++;
  endtask

  task automatic phase_tx_pairs(input int unsigned count);
    word_t data[$];
    logic [1:0] resp[$];
    pause_schedule();
    drain_writes();
    pair_buffer = rnd(16);
    pair_burst = {};
    pair_b_time = {};
    pair_done = {};
    pair_hold_from = 0;
    pair_on = 1'b1;
    pair_writer_on = 1'b1;
    fork
      begin
        while (pair_writer_on) begin
          word_t burst[$];
          logic [7:0] strb[$];
          word_t row[8];
          tx_copy_t copy;
          copy.defined = '1;
          for (int w = 0; w < 8; w++) begin
            row[w] = {$urandom, $urandom};
            burst.push_back(row[w]);
            strb.push_back(8'hFF);
            copy.data[w] = row[w];
          end
          copy.definite = 1'b0;
          copy.tag = ++tx_tag;
          tx_copies[pair_buffer].push_back(copy);
          pair_burst.push_back(row);
          axi_write('{addr: 16'(pair_buffer * 64), len: 7, size: 3, burst: AxiBurstIncr,
                      id: 4'(rnd(16))}, burst, strb, AxiRespOkay, WrTx, pair_buffer, copy.tag);
          wait_aclk_cycles(rnd(6));
        end
      end
      begin
        while (pair_writer_on) begin
          tx_read_check();
          wait_aclk_cycles(rnd(10));
        end
      end
      begin
        // the first burst is published before the first pair
        while (pair_b_time.size() == 0) @(negedge clk);
        for (int i = 0; i < int'(count); i++) pair_one(i);
        pair_writer_on = 1'b0;
      end
    join
    drain_writes();
    // every burst after the one a pair carried is answered after the hold ended
    foreach (pair_done[i]) begin
      int unsigned next = pair_done[i].burst + 1;
      if (next < pair_b_time.size() && pair_b_time[next] <= pair_done[i].hold_end) begin
        fail($sformatf("burst %0d to held TX buffer %0d answered at %0t, before the hold ended at %0t",
                       next, pair_buffer, pair_b_time[next], pair_done[i].hold_end));
      end
    end
    if (pair_b_time.size() != pair_burst.size()) fail("write responses of the pair phase lost");
    // the last burst is whole in the buffer and is what the next message sends
    axi_read('{addr: 16'(pair_buffer * 64), len: 7, size: 3, burst: AxiBurstIncr, id: 4'(rnd(16))},
             data, resp);
    foreach (data[w]) begin
      if (resp[w] != AxiRespOkay || data[w] != pair_burst[$][w]) begin
        fail($sformatf("TX buffer %0d word %0d after the pair phase", pair_buffer, w));
      end
    end
    pair_seen = {};
    pair_one_last();
    pair_on = 1'b0;
    sched_on = 1'b1;
    $display(
        "tb_ni: TX pairs on buffer %0d: %0d with both copies, %0d ended by TT disabled, %0d by another buffer, %0d by the boundary, %0d by a busy injector, %0d by another buffer's copy B, %0d by a new pair on the next tick (%0d with a publish waiting)",
        pair_buffer, pair_case_count[PairBoth], pair_case_count[PairDisabled],
        pair_case_count[PairOther], pair_case_count[PairNone], pair_case_count[PairBusy],
        pair_case_count[PairForeign], pair_case_count[PairAgain], pair_again_waiting);
    $display("tb_ni: %0d bursts, %0d publishes waited for a hold, %0d reads started meanwhile",
             pair_burst.size(), pair_deferred, pair_defer_reads);
    foreach (pair_case_count[i]) begin
      if (pair_case_count[i] < 3) fail("too few pairs of one of the cases");
    end
    if (pair_deferred < 10) fail("too few bursts ended while their buffer was held");
  endtask

  task automatic pair_one_last();
    longint unsigned at;
    pair_tick();
    pair_fire(pair_buffer, 8, 1'b0, 1'b0, 1'b1, 1'b1, at);
    pair_tick();
    repeat (14) @(negedge clk);
    if (pair_seen.size() != 1 || pair_burst_of(pair_seen[0].payload) != pair_burst.size() - 1) begin
      fail($sformatf("message of TX buffer %0d after the pair phase is not its last burst",
                     pair_buffer));
    end
  endtask

  task automatic phase_errors();
    ax_t a;
    word_t data[$];
    logic [1:0] resp[$];
    logic [1:0] exp;
    int unsigned pick;
    for (int i = 0; i < 60; i++) begin
      pick = rnd(5);
      a.id = 4'(rnd(16));
      a.size = (rnd(8) == 0) ? 3'(rnd(3)) : 3'd3;
      a.burst = 2'(rnd(4));
      a.len = (rnd(3) == 0) ? 8'(rnd(32)) : 8'(rnd(10));
      case (pick)
        0: a.addr = 16'h0800 + 16'(rnd(16) * 128) + 16'(8 * rnd(16));
        1: a.addr = 16'(rnd(16) * 64) + 16'(8 * rnd(8));
        2: a.addr = 16'h1100 + 16'(8 * rnd(20));
        3: a.addr = 16'h1180 + 16'(8 * rnd(24));
        default: a.addr = 16'(rnd(65536)) & 16'hFFF8;
      endcase
      if (rnd(10) == 0) a.addr[2:0] = 3'(1 + rnd(7));
      exp = expected_resp(a, 1'b0, 1'b1);
      axi_read(a, data, resp);
      foreach (resp[k]) begin
        if (resp[k] != exp)
          fail($sformatf(
               "read %h len %0d burst %0d size %0d: resp %0d, expected %0d",
               a.addr,
               a.len,
               a.burst,
               a.size,
               resp[k],
               exp
               ));
        if (exp != AxiRespOkay && data[k] != '0) fail("error read returned data");
      end
      if (exp != AxiRespOkay) errors_checked++;
    end
    // writes to read-only places
    reg_write(16'h0800, 64'h1, AxiRespSlverr);
    reg_write(16'h1218, 64'h1, AxiRespSlverr);
    reg_write(16'h1220, 64'h1, AxiRespSlverr);
    reg_write(16'h1100, 64'h1, AxiRespSlverr);
    reg_write(16'h2000, 64'h1, AxiRespDecerr);
    reg_write(16'h0400, 64'h1, AxiRespDecerr);
    errors_checked += 6;
    drain_writes();

    // misaligned inside the register window
    begin
      word_t value;
      logic [1:0] resp;
      reg_write(16'h1204, 64'h1, AxiRespSlverr);
      drain_writes();
      reg_read(16'h121C, value, resp);
      if (resp != AxiRespSlverr || value != '0)
        fail($sformatf("read of 0x121C: resp %0d data %h, SLVERR and zero expected", resp, value));
      errors_checked += 2;
    end
  endtask

  task automatic phase_registers();
    word_t v;
    logic [1:0] r;
    word_t t0;
    reg_write(16'h1200, 64'hA5, AxiRespOkay);
    drain_writes();
    reg_read(16'h1200, v, r);
    if (r != AxiRespOkay || v != 64'hA5 || events != 8'hA5) fail("EVENTS");
    tile_status = 16'h01A3;
    wait_noc(4);
    reg_read(16'h1218, v, r);
    if (v != 64'h01A3) fail($sformatf("TILE_STATUS %h", v));
    tile_status = 16'h0000;
    t0 = now_q;
    reg_read(16'h1220, v, r);
    if (v < t0 || v > now_q) fail("TIME outside the read's window");
    reg_read(16'h1228, v, r);
    if (v[19:0] >= CycleLen || v[63:20] > now_q / CycleLen) fail("CYCLE");
    reg_write(16'h1210, 64'h2, AxiRespOkay);
    reg_write(16'h1208, 64'hE, AxiRespOkay);
    drain_writes();
    wait_noc(20);
    if (irq) fail("irq with no status");
    tt_arrivals.push_back(make_tt_arrival(rnd(16), 1 + rnd(8), 0));
    wait_noc(40);
    wait_aclk_cycles(4);
    if (!irq) fail("RX_NEW did not raise the interrupt");
    reg_read(16'h1208, v, r);
    if (v[1] != 1'b1) fail("IRQ_STATUS.RX_NEW");
    reg_write(16'h1208, 64'h2, AxiRespOkay);
    drain_writes();
    wait_noc(10);
    wait_aclk_cycles(4);
    if (irq) fail("interrupt stayed after clear");
    tile_status = 16'h0080;
    wait_noc(6);
    reg_read(16'h1208, v, r);
    if (v[2] != 1'b1) fail("IRQ_STATUS.TT_STOPPED");
    tile_status = 16'h0000;
    reg_write(16'h1210, 64'h0, AxiRespOkay);
    reg_write(16'h1208, 64'hE, AxiRespOkay);
    drain_writes();
  endtask

  task automatic phase_rx(input int unsigned count);
    class_any = 1'b1;
    fork
      begin
        for (int i = 0; i < int'(count); i++) begin
          int unsigned fault;
          fault = (rnd(5) == 0) ? 1 + rnd(4) : 0;
          tt_arrivals.push_back(make_tt_arrival(
                                (rnd(8) == 0) ? 16 + rnd(4) : rnd(16), 1 + rnd(8), fault));
          wait_noc(rnd(30));
        end
      end
      begin
        for (int i = 0; i < int'(count) / 2; i++) begin
          rx_read_check(rnd(16), rnd(4) != 0);
        end
      end
    join
    wait_noc(100);
    class_any = 1'b0;
  endtask

  // back-to-back arrivals for one buffer while it is read
  task automatic phase_atomic(input int unsigned count);
    int unsigned buffer;
    buffer = rnd(16);
    class_any = 1'b1;
    fork
      begin
        for (int i = 0; i < int'(count); i++) begin
          tt_arrivals.push_back(make_tt_arrival(buffer, 1 + rnd(8), 0));
          if (tt_arrivals.size() > 4) wait_noc(10);
        end
      end
      begin
        for (int i = 0; i < int'(count) / 2; i++) begin
          rx_read_check(buffer, 1'b1);
        end
      end
    join
    wait_noc(100);
    class_any = 1'b0;
  endtask

  // RX reads of every burst type around the publications of back-to-back arrivals
  int unsigned whole_reads[3];
  int unsigned whole_across[3];
  int unsigned whole_split;

  // word w of the k-th message published into a buffer, as a read of the buffer returns it
  function automatic word_t rx_word_of(input int unsigned buffer, input int unsigned k,
                                       input int unsigned w);
    rx_msg_t m;
    word_t   word;
    m = rx_published[buffer][k];
    if (w < 8) return m.payload[w];
    if (w == 9) return m.arrival;
    word = '0;
    word[0] = 1'b1;
    word[3:1] = m.cls;
    word[7:4] = 4'(m.words);
    word[15:8] = 8'(m.seq);
    word[18:16] = 3'(m.mode);
    word[23:20] = 4'(m.src);
    word[24] = m.copy;
    word[25] = m.paired;
    word[63:32] = 32'(k + 1);
    return word;
  endfunction

  // AXI beat order: FIXED repeats the start word, WRAP turns at its aligned boundary
  function automatic int unsigned beat_word(input ax_t a, input int unsigned beat);
    int unsigned start;
    int unsigned span;
    int unsigned base;
    start = (a.addr % 128) / 8;
    if (a.burst == AxiBurstFixed) return start;
    if (a.burst == AxiBurstIncr) return start + beat;
    span = a.len + 1;
    base = start / span * span;
    return base + (start - base + beat) % span;
  endfunction

  task automatic rx_whole_read(input int unsigned buffer, input ax_t a);
    word_t data[$];
    logic [1:0] resp[$];
    int unsigned first_count;
    int unsigned last_count;
    int found;
    int unsigned kind;
    string beats;
    if (expected_resp(a, 1'b0, 1'b0) != AxiRespOkay) fail("RX burst of the window case is illegal");
    first_count = rx_published[buffer].size();
    axi_read(a, data, resp);
    last_count = rx_published[buffer].size();
    foreach (resp[i]) if (resp[i] != AxiRespOkay) fail("RX read response");
    // the run reads the copy published when it starts, between AR and the last beat
    found = -1;
    for (int k = int'(last_count) - 1; k >= int'(first_count) - 1 && k >= 0 && found < 0; k--) begin
      bit match;
      match = 1'b1;
      foreach (data[i]) if (data[i] != rx_word_of(buffer, k, beat_word(a, i))) match = 1'b0;
      if (match) found = k;
    end
    if (found < 0) begin
      beats = "";
      foreach (data[i]) begin
        int owner;
        owner = -1;
        for (int k = 0; k < int'(last_count); k++) begin
          if (data[i] == rx_word_of(buffer, k, beat_word(a, i))) owner = k;
        end
        beats = {beats, $sformatf(" word %0d from message %0d;", beat_word(a, i), owner)};
      end
      fail($sformatf(
           "RX read of buffer %0d (burst %0d, %0d beats, start word %0d) is not one message, %s%s",
           buffer, a.burst, a.len + 1, beat_word(a, 0),
           $sformatf("messages %0d to %0d were published:", int'(first_count) - 1, last_count - 1),
           beats));
    end
    kind = (a.burst == AxiBurstWrap) ? 0 : (a.burst == AxiBurstIncr) ? 1 : 2;
    whole_reads[kind]++;
    if (found != int'(last_count) - 1) whole_across[kind]++;
    if (a.burst == AxiBurstWrap && beat_word(a, 0) % (a.len + 1) != 0 &&
        found != int'(last_count) - 1) begin
      whole_split++;
    end
  endtask

  // a legal read burst inside one RX buffer: WRAP, INCR or FIXED
  function automatic ax_t random_rx_burst(input int unsigned buffer);
    ax_t a;
    int unsigned start;
    int unsigned span;
    int unsigned pick;
    a.size = 3'd3;
    a.id = 4'(rnd(16));
    pick = rnd(4);
    unique case (pick)
      0, 1: begin
        span = 2 << rnd(3);
        start = (span == 2) ? rnd(10) : rnd(8);
        a.burst = AxiBurstWrap;
        a.len = 8'(span - 1);
      end
      2: begin
        start = rnd(10);
        a.burst = AxiBurstIncr;
        a.len = 8'(rnd(10 - start));
      end
      default: begin
        start = rnd(10);
        a.burst = AxiBurstFixed;
        a.len = 8'(rnd(4));
      end
    endcase
    a.addr = 16'h0800 + 16'(buffer * 128) + 16'(start * 8);
    return a;
  endfunction

  task automatic phase_whole_reads(input int unsigned count);
    int unsigned buffer;
    bit reading;
    buffer = rnd(16);
    tt_arrivals.push_back(make_tt_arrival(buffer, 8, 0));
    wait_publications();
    reading = 1'b1;
    fork
      begin
        while (reading) begin
          if (tt_arrivals.size() < 3) tt_arrivals.push_back(make_tt_arrival(buffer, 8, 0));
          wait_noc(1);
        end
      end
      begin
        for (int i = 0; i < int'(count); i++) begin
          rx_whole_read(buffer, random_rx_burst(buffer));
          if (rnd(2) != 0) wait_noc(rnd(10));
        end
        reading = 1'b0;
      end
    join
    wait_publications();
  endtask

  // replicated messages at the receiver: the monitor's pair inputs decide per copy
  localparam int unsigned IrqRxNew = 1;
  int unsigned pair_rounds;
  int unsigned pair_reads;

  // one copy of a pair for RX buffer `buffer`, with the pair inputs of its publish tick
  function automatic arrival_t make_copy_arrival(input ppn_head_t head, input word_t payload[$],
                                                 input bit copy, input bit veto);
    arrival_t  a;
    ppn_flit_t f;
    head.copy = copy;
    f = '0;
    f.valid = 1'b1;
    f.cls = 1'b1;
    f.head = 1'b1;
    f.data = head;
    a.flits.push_back(f);
    foreach (payload[i]) begin
      f = '0;
      f.valid = 1'b1;
      f.cls = 1'b1;
      f.data = payload[i];
      a.flits.push_back(f);
    end
    f = '0;
    f.valid = 1'b1;
    f.cls = 1'b1;
    f.tail = 1'b1;
    f.data = {32'd0, crc_of(head, payload)};
    a.flits.push_back(f);
    a.good = 1'b1;
    a.buffer = head.port;
    a.to_sync = 1'b0;
    a.paired = 1'b1;
    a.veto = veto;
    return a;
  endfunction

  function automatic ppn_head_t random_data_head(input int unsigned buffer,
                                                 input int unsigned words);
    return ppn_head_t'(make_head(random_route(), rnd(16), Tile, buffer, rnd(256), rnd(8), words, 0,
                                 1'b0));
  endfunction

  task automatic rx_words(input int unsigned buffer, output word_t data[$]);
    ax_t a;
    logic [1:0] resp[$];
    a = '{
        addr: 16'h0800 + 16'(buffer * 128),
        len: 8'd9,
        size: 3'd3,
        burst: AxiBurstIncr,
        id: 4'(rnd(16))
    };
    axi_read(a, data, resp);
    foreach (resp[i]) if (resp[i] != AxiRespOkay) fail("RX read response");
  endtask

  task automatic rx_new_expect(input bit value, input string what);
    word_t v;
    logic [1:0] r;
    reg_read(16'h1208, v, r);
    if (r != AxiRespOkay || v[IrqRxNew] != value) begin
      fail($sformatf("%s: IRQ_STATUS %h, RX_NEW %0d expected", what, v, value));
    end
  endtask

  // the vetoed copy's words are in the buffer's unpublished half (white box)
  task automatic unpublished_expect(input int unsigned buffer, input word_t payload[$]);
    logic half;
    half = ~dut.u_rxbuf.published_q[buffer];
    foreach (payload[w]) begin
      if (dut.u_rxbuf.u_ram.mem_q[{4'(buffer), half, 3'(w)}] != payload[w]) begin
        fail($sformatf("vetoed copy's word %0d not in the unpublished half of buffer %0d", w,
                       buffer));
      end
    end
  endtask

  // after one copy: published whole with its copy bit, or the buffer exactly as it was
  task automatic copy_outcome(input int unsigned buffer, input word_t earlier[$],
                              input word_t payload[$], input bit copy, input bit veto,
                              input string what);
    word_t now_words[$];
    rx_words(buffer, now_words);
    if (veto) begin
      foreach (now_words[w]) begin
        if (now_words[w] != earlier[w]) begin
          fail($sformatf("%s: word %0d of buffer %0d changed by a vetoed copy", what, w, buffer));
        end
      end
      unpublished_expect(buffer, payload);
      rx_new_expect(1'b0, what);
    end else begin
      foreach (payload[w]) begin
        if (now_words[w] != payload[w]) fail($sformatf("%s: word %0d of the published copy", what, w));
      end
      if (now_words[8][25:24] != {1'b1, copy} || now_words[8][63:32] != earlier[8][63:32] + 1) begin
        fail($sformatf("%s: status %h after copy %0d, %h before it", what, now_words[8], copy,
                       earlier[8]));
      end
      rx_new_expect(1'b1, what);
    end
  endtask

  // directed pairs: either copy published and the other vetoed, both vetoed, and either order
  task automatic phase_pairs(input int unsigned rounds);
    int unsigned buffer;
    ppn_head_t head;
    word_t payload[2][$];
    word_t earlier[$];
    word_t mid[$];
    bit veto[2];
    bit first;
    int unsigned words;
    int unsigned count;
    buffer = rnd(16);
    wait_publications();

    // an unpaired message, as while the monitor checks nothing
    tt_arrivals.push_back(make_tt_arrival(buffer, 1 + rnd(8), 0));
    wait_publications();
    rx_words(buffer, earlier);
    if (earlier[8][25:24] != 2'b00) fail($sformatf("unpaired message with status %h", earlier[8]));

    for (int i = 0; i < int'(rounds); i++) begin
      words = 1 + rnd(8);
      head = random_data_head(buffer, words);
      for (int c = 0; c < 2; c++) begin
        payload[c] = {};
        for (int w = 0; w < int'(words); w++) payload[c].push_back({$urandom, $urandom});
      end
      // 0 first published, 1 second published, 2 both vetoed
      unique case (i % 3)
        0: veto = '{1'b0, 1'b1};
        1: veto = '{1'b1, 1'b0};
        default: veto = '{1'b1, 1'b1};
      endcase
      // copy B is the first to arrive in every other round of each kind
      first = 1'(i / 3 % 2);
      count = rx_published[buffer].size();
      clear_irq(4'(1 << IrqRxNew));
      rx_words(buffer, earlier);
      tt_arrivals.push_back(make_copy_arrival(head, payload[first], first, veto[0]));
      wait_publications();
      copy_outcome(buffer, earlier, payload[first], first, veto[0], $sformatf(
                   "pair %0d, copy %0d first", i, first));
      clear_irq(4'(1 << IrqRxNew));
      rx_words(buffer, mid);
      tt_arrivals.push_back(make_copy_arrival(head, payload[!first], !first, veto[1]));
      wait_publications();
      copy_outcome(buffer, mid, payload[!first], !first, veto[1], $sformatf(
                   "pair %0d, copy %0d second", i, !first));
      if (rx_published[buffer].size() != count + int'(!veto[0]) + int'(!veto[1])) begin
        fail("publications of a pair");
      end
      rx_read_check(buffer, 1'b1);
      pair_rounds++;
    end

    // both copies back to back, the second head right after the first tail
    for (int i = 0; i < int'(rounds); i++) begin
      words = 1 + rnd(8);
      head = random_data_head(buffer, words);
      for (int c = 0; c < 2; c++) begin
        payload[c] = {};
        for (int w = 0; w < int'(words); w++) payload[c].push_back({$urandom, $urandom});
      end
      veto[0] = rnd(3) == 0;
      veto[1] = !veto[0] || rnd(2) == 0;
      first = 1'(rnd(2));
      count = rx_published[buffer].size();
      clear_irq(4'(1 << IrqRxNew));
      rx_words(buffer, earlier);
      tt_arrivals.push_back(make_copy_arrival(head, payload[first], first, veto[0]));
      tt_arrivals.push_back(make_copy_arrival(head, payload[!first], !first, veto[1]));
      wait_publications();
      if (veto[0] && veto[1]) begin
        copy_outcome(buffer, earlier, payload[!first], !first, 1'b1, $sformatf(
                     "back-to-back pair %0d, both vetoed", i));
      end else if (veto[1]) begin
        // the second copy lands in the half that the first left unpublished
        copy_outcome(buffer, earlier, payload[first], first, 1'b0, $sformatf(
                     "back-to-back pair %0d, first published", i));
        unpublished_expect(buffer, payload[!first]);
      end else begin
        copy_outcome(buffer, earlier, payload[!first], !first, 1'b0, $sformatf(
                     "back-to-back pair %0d, second published", i));
      end
      if (rx_published[buffer].size() != count + int'(!veto[0] || !veto[1])) begin
        fail("publications of a back-to-back pair");
      end
      pair_rounds++;
    end
    clear_irq('1);
  endtask

  // whole reads of one buffer while pairs arrive back to back with random vetoes
  task automatic phase_pair_reads(input int unsigned count);
    int unsigned buffer;
    bit reading;
    buffer = rnd(16);
    // eight words from the start, since a read compares every word
    tt_arrivals.push_back(make_tt_arrival(buffer, 8, 0));
    wait_publications();
    reading = 1'b1;
    fork
      begin
        while (reading) begin
          if (tt_arrivals.size() < 3) begin
            ppn_head_t head;
            word_t payload[2][$];
            bit first;
            bit veto_first;
            head = random_data_head(buffer, 8);
            for (int c = 0; c < 2; c++) begin
              payload[c] = {};
              for (int w = 0; w < 8; w++) payload[c].push_back({$urandom, $urandom});
            end
            first = 1'(rnd(2));
            veto_first = rnd(3) == 0;
            tt_arrivals.push_back(make_copy_arrival(head, payload[first], first, veto_first));
            tt_arrivals.push_back(make_copy_arrival(head, payload[!first], !first,
                                                    !veto_first || rnd(4) == 0));
          end
          wait_noc(1);
        end
      end
      begin
        for (int i = 0; i < int'(count); i++) begin
          rx_whole_read(buffer, random_rx_burst(buffer));
          pair_reads++;
          if (rnd(2) != 0) wait_noc(rnd(10));
        end
        reading = 1'b0;
      end
    join
    wait_publications();
    rx_read_check(buffer, 1'b1);
  endtask

  // BE send
  task automatic be_send_random();
    word_t data[$];
    logic [7:0] strb[$];
    be_packet_t p;
    int unsigned words;
    logic [1:0] resp;
    bit bad;
    words = 1 + rnd(8);
    p.dst = rnd(16);
    p.vc  = rnd(2);
    bad   = rnd(8) == 0 || p.dst == Tile;
    data.push_back(word_t'({words[3:0], 3'd0, p.vc[0], p.dst[3:0]}));
    strb.push_back(8'hFF);
    for (int i = 0; i < int'(words); i++) begin
      data.push_back({$urandom, $urandom});
      strb.push_back(8'hFF);
      p.payload.push_back(data[$]);
    end
    if (bad && p.dst != Tile) void'(data.pop_back());
    resp = (bad) ? AxiRespSlverr : AxiRespOkay;
    if (bad) errors_checked++;
    p.maybe = 1'b1;
    if (!bad) be_tx_expect.push_back(p);
    axi_write(
        '{
            addr: 16'h1000,
            len: 8'(data.size() - 1),
            size: 3,
            burst: AxiBurstIncr,
            id: 4'(rnd(16))
        },
        data, strb, resp, WrBe, 0, 0);
  endtask

  task automatic be_read_check(output bit got);
    ax_t a;
    word_t data[$];
    logic [1:0] resp[$];
    be_packet_t e;
    a = '{addr: 16'h1100, len: 8'd8, size: 3'd3, burst: AxiBurstIncr, id: 4'(rnd(16))};
    axi_read(a, data, resp);
    foreach (resp[i]) if (resp[i] != AxiRespOkay) fail("BE_RX read response");
    got = data[0][31];
    if (!got) begin
      if (data[0] != '0) fail("empty BE_RX descriptor not zero");
      return;
    end
    // dropped packets leave gaps, but order on each VC and contents hold
    forever begin
      int idx;
      idx = -1;
      foreach (be_rx_sent[i]) if (idx < 0 && be_rx_sent[i].vc == data[0][4]) idx = i;
      if (idx < 0) fail($sformatf("BE packet received that was never sent: %p", data));
      e = be_rx_sent[idx];
      be_rx_sent.delete(idx);
      if (data[0][3:0] == 4'(e.dst) && data[0][11:8] == 4'(e.payload.size()) && data[0][12] == 1'b0) begin
        bit same = 1'b1;
        foreach (e.payload[i]) if (data[i+1] != e.payload[i]) same = 1'b0;
        for (int i = int'(e.payload.size()) + 1; i < 9; i++) if (data[i] != '0) same = 1'b0;
        if (same) break;
      end
      be_missing_flits += e.payload.size() + 2;
    end
  endtask

  task automatic phase_be(input int unsigned count);
    bit got;
    int unsigned bad_sent = 0;
    int unsigned drops_before = be_drop_count;
    int unsigned rejects_before = be_reject_count;
    fork
      begin
        for (int i = 0; i < int'(count); i++) begin
          be_send_random();
          drain_writes();
        end
      end
      begin
        for (int i = 0; i < int'(count); i++) begin
          bit bad = rnd(10) == 0;
          if (bad) bad_sent++;
          be_arrivals.push_back(make_be_arrival(1 + rnd(8), rnd(2), bad));
          wait_noc(rnd(20));
        end
      end
      begin
        for (int i = 0; i < int'(count) / 2; i++) begin
          tt_arrivals.push_back(make_tt_arrival(rnd(16), 1 + rnd(8), 0));
          wait_noc(10 + rnd(40));
        end
      end
      begin
        for (int i = 0; i < int'(count); i++) begin
          be_read_check(got);
          if (got) be_rx_read++;
          wait_aclk_cycles(rnd(30));
        end
      end
    join
    wait_noc(300);
    do begin
      be_read_check(got);
      if (got) be_rx_read++;
    end while (got);
    if (be_tx_expect.size() != 0) fail("BE packets left unsent");

    // every packet with a poisoned tail is rejected once, unless the queue dropped it first
    if (be_drop_count == drops_before && be_reject_count - rejects_before != bad_sent) begin
      fail($sformatf(
           "%0d BE rejects for %0d packets with a poisoned tail",
           be_reject_count - rejects_before,
           bad_sent
           ));
    end
    if (be_reject_count - rejects_before > bad_sent) begin
      fail($sformatf(
           "%0d BE rejects, more than the %0d bad packets",
           be_reject_count - rejects_before,
           bad_sent
           ));
    end
    $display("tb_ni: %0d BE packets with a poisoned tail, %0d rejected, %0d flits dropped",
             bad_sent, be_reject_count - rejects_before, be_drop_count - drops_before);
  endtask

  // receive queue full: packets wait, then drop after the stall limit
  task automatic phase_be_stall();
    bit got;
    int unsigned drops_before;
    int unsigned sent;
    word_t v;
    logic [1:0] r;
    be_stall_limit = 16'(40 + rnd(40));
    drops_before = be_drop_count;
    be_missing_flits = 0;
    be_rx_sent = {};
    sent = 12;
    for (int i = 0; i < int'(sent); i++) be_arrivals.push_back(make_be_arrival(8, rnd(2), 1'b0));
    wait_noc(1500);
    if (be_drop_count == drops_before) fail("no BE drop after the stall limit");
    reg_read(16'h1180, v, r);
    if (v != 64'd3) fail($sformatf("BE_RX_COUNT %0d with a full queue", v));
    do begin
      be_read_check(got);
      if (got) be_rx_read++;
    end while (got);
    if (be_rx_sent.size() != 0) be_missing_flits += 10 * be_rx_sent.size();
    be_rx_sent = {};
    if (be_missing_flits != be_drop_count - drops_before) begin
      fail($sformatf(
           "BE drops %0d, missing flits %0d", be_drop_count - drops_before, be_missing_flits));
    end
    be_stall_limit = 16'(Cfg.be_stall_limit);
  endtask

  // a packet left open on one VC must not hold back the other VC
  task automatic phase_be_other_vc();
    arrival_t open_packet;
    bit got;
    word_t v;
    logic [1:0] r;
    int unsigned vc = rnd(2);
    int unsigned drops_before = be_drop_count;
    int unsigned rejects_before = be_reject_count;
    be_rx_sent = {};
    be_missing_flits = 0;

    // tail lost on one VC, a whole packet on the other
    open_packet = make_be_arrival(1 + rnd(8), vc, 1'b1);
    void'(open_packet.flits.pop_back());
    be_arrivals.push_back(open_packet);
    be_arrivals.push_back(make_be_arrival(1 + rnd(8), 1 - vc, 1'b0));
    wait_be_delivered();
    wait_noc(100);
    reg_read(16'h1180, v, r);
    if (v != 64'd1) fail($sformatf("BE_RX_COUNT %0d behind a packet open on VC %0d", v, vc));
    be_read_check(got);
    if (!got) fail($sformatf("BE packet on VC %0d not queued while VC %0d is open", 1 - vc, vc));
    be_rx_read++;
    if (be_reject_count != rejects_before || be_drop_count != drops_before) begin
      fail($sformatf("BE rejects %0d, drops %0d for a packet on the other VC",
                     be_reject_count - rejects_before, be_drop_count - drops_before));
    end

    // the next head on the open VC rejects the open packet once
    be_arrivals.push_back(make_be_arrival(1 + rnd(8), vc, 1'b0));
    wait_be_delivered();
    wait_noc(100);
    be_read_check(got);
    if (!got) fail($sformatf("BE packet on VC %0d not queued after the open one", vc));
    be_rx_read++;
    if (be_reject_count - rejects_before != 1 || be_drop_count != drops_before) begin
      fail($sformatf("BE rejects %0d, drops %0d after a head in place of a tail",
                     be_reject_count - rejects_before, be_drop_count - drops_before));
    end
    if (be_rx_sent.size() != 0 || be_missing_flits != 0) fail("BE packets missing");
  endtask

  // BE packets at the link rate, on one VC or on both interleaved flit by flit; every packet
  // must reach the receive queue whole, in the order the ejector took the tails, and at the link
  // rate: the lag of each commit behind the tail's cycle in a stream of one flit per cycle must
  // stay within the write time of two packets through the queue's one-entry port plus the
  // four-cycle input pipeline, which a half-rate ejector exceeds by the second or third packet
  task automatic phase_be_rate(input int unsigned words, input bit both);
    arrival_t    sent           [2] [$];
    int unsigned ideal_tail     [2] [$];
    int unsigned ideal_order    [$];
    int unsigned count;
    int unsigned position;
    int unsigned turn;
    int unsigned index          [2];
    int unsigned flits;
    int unsigned next_of        [2];
    longint unsigned first_commit;
    int unsigned lag_limit;
    int unsigned worst_lag;
    real queue_rate;
    real link_rate;
    word_t v;
    logic [1:0] r;

    // as many packets as the queue holds, so that no head waits for room
    count = Cfg.be_recv_flits / (words + 1);
    if (count > 16) count = 16;
    for (int vc = 0; vc < 2; vc++) begin
      rate_flits[vc]   = {};
      rate_tail_at[vc] = {};
    end
    rate_tail_order = {};
    rate_commits = {};
    rate_popped = '{0, 0};
    rate_turn = 0;
    for (int i = 0; i < int'(count); i++) begin
      int unsigned vc;
      arrival_t a;
      vc = both ? i % 2 : 0;
      a = make_be_arrival(words, vc, 1'b0);
      sent[vc].push_back(a);
      foreach (a.flits[j]) rate_flits[vc].push_back(a.flits[j]);
      rate_tail_at[vc].push_back(rate_flits[vc].size() - 1);
    end

    // tail cycles of the same stream at one flit per cycle, relative to the first head
    position = 0;
    turn = 0;
    index = '{0, 0};
    flits = rate_flits[0].size() + rate_flits[1].size();
    while (index[0] + index[1] < flits) begin
      int unsigned vc;
      vc = (index[turn] < rate_flits[turn].size()) ? turn : 1 - turn;
      if (rate_flits[vc][index[vc]].tail) begin
        ideal_tail[vc].push_back(position);
        ideal_order.push_back(vc);
      end
      index[vc]++;
      position++;
      turn = 1 - vc;
    end

    rate_first_head = 0;
    rate_on = 1'b1;
    while (rate_flits[0].size() + rate_flits[1].size() != 0) wait_noc(1);
    wait_noc(100);
    rate_on = 1'b0;

    // every packet whole and in the order its tail was taken
    if (rate_commits.size() != count || rate_tail_order.size() != count) begin
      fail($sformatf("BE stream of %0d words: %0d commits and %0d tails for %0d packets", words,
                     rate_commits.size(), rate_tail_order.size(), count));
    end
    reg_read(16'h1180, v, r);
    if (v != 64'(count)) fail($sformatf("BE_RX_COUNT %0d after %0d packets", v, count));
    next_of = '{0, 0};
    foreach (rate_tail_order[i]) begin
      ax_t a;
      word_t data[$];
      logic [1:0] resp[$];
      arrival_t e;
      ppn_head_t h;
      int unsigned vc;
      vc = rate_tail_order[i];
      e  = sent[vc][next_of[vc]++];
      h  = ppn_head_t'(e.flits[0].data);
      a  = '{addr: 16'h1100, len: 8'd8, size: 3'd3, burst: AxiBurstIncr, id: 4'(rnd(16))};
      axi_read(a, data, resp);
      foreach (resp[j]) if (resp[j] != AxiRespOkay) fail("BE_RX read response");
      if (data[0] != word_t'({1'b1, 18'd0, 1'b0, 4'(words), 3'd0, 1'(vc), h.src})) begin
        fail($sformatf("BE packet %0d of the stream: descriptor %h, expected VC %0d", i, data[0],
                       vc));
      end
      for (int j = 1; j < 9; j++) begin
        word_t expected;
        expected = (j <= int'(words)) ? e.flits[j].data : '0;
        if (data[j] != expected) begin
          fail($sformatf("BE packet %0d of the stream: word %0d %h, expected %h", i, j, data[j],
                         expected));
        end
      end
      be_rx_read++;
    end

    // rate: lag of each commit behind its tail in the one-flit-per-cycle stream
    lag_limit = 2 * (words + 1) + 4;
    worst_lag = 0;
    next_of = '{0, 0};
    foreach (rate_tail_order[i]) begin
      int unsigned vc;
      longint signed lag;
      vc  = rate_tail_order[i];
      lag = longint'(rate_commits[i]) - longint'(rate_first_head) -
            longint'(ideal_tail[vc][next_of[vc]++]);
      if (lag > longint'(worst_lag)) worst_lag = int'(lag);
    end
    first_commit = rate_commits[0];
    queue_rate = real'(count - 1) / real'(rate_commits[count-1] - first_commit);
    link_rate  = real'(count - 1) /
                 real'(ideal_tail[ideal_order[count-1]][$] - ideal_tail[ideal_order[0]][0]);
    $display(
        "tb_ni: BE stream of %0d packets of %0d words on %s: %.4f packets per cycle at the queue, %.4f at one flit per cycle, worst lag %0d cycles (limit %0d)",
        count, words, both ? "both VCs" : "one VC", queue_rate, link_rate, worst_lag, lag_limit);
    if (worst_lag > lag_limit) begin
      fail($sformatf("BE stream of %0d words on %s: commit %0d cycles behind its tail", words,
                     both ? "both VCs" : "one VC", worst_lag));
    end
    be_rate_streams++;
  endtask

  task automatic phase_tile_reset();
    bit got;
    // one packet through the receive queue first, so the drop below is due to the reset alone
    be_arrivals.push_back(make_be_arrival(1, 0, 1'b0));
    wait_noc(60);
    be_read_check(got);
    if (!got) fail("BE packet before the tile reset not received");
    fork
      begin
        fork
          phase_tx(40, 1'b1);
          phase_rx(20);
        join
      end
      begin
        wait_aclk_cycles(100 + rnd(400));
      end
    join_any
    disable fork;
    read_lock  = new(1);
    write_lock = new(1);
    // the valids fall with the reset in tile_reset, because a valid dropped before its handshake
    // breaks the AXI rule; writes cut off by the reset stay possible copies
    tile_reset(5 + rnd(20));
    first_access_write();
    wait_noc(200);
    for (int b = 0; b < 16; b++) rx_read_check(b, 1'b1);
  endtask

  // A tile reset with a write beat or a read command waiting at the head of its crossing FIFO.
  // R is held back so that a FIXED read run stalls in the executor, and the waiting transfer
  // queues behind it. tile_reset() has the FIFO ends take the reset one edge after the
  // executor, so the head stays visible to the executor in its reset for one edge.
  int unsigned pop_heads_seen[2];

  task automatic tx_fill_all();
    word_t data[$];
    logic [7:0] strb[$];
    tx_copy_t copy;
    for (int b = 0; b < 16; b++) begin
      data = {};
      strb = {};
      copy.defined = '1;
      for (int i = 0; i < 8; i++) begin
        data.push_back({$urandom, $urandom});
        strb.push_back(8'hFF);
        copy.data[i] = data[i];
      end
      copy.definite = 1'b0;
      copy.tag = ++tx_tag;
      tx_copies[b].push_back(copy);
      axi_write('{addr: 16'(b * 64), len: 7, size: 3, burst: AxiBurstIncr, id: 4'(rnd(16))},
                data, strb, AxiRespOkay, WrTx, b, copy.tag);
    end
    drain_writes();
    for (int b = 0; b < 16; b++) begin
      if (tx_copies[b].size() != 1 || !tx_copies[b][0].definite) begin
        fail("TX buffer fill not answered");
      end
    end
  endtask

  // every TX buffer reads back as its one published copy
  task automatic tx_check_all(input string what);
    word_t data[$];
    logic [1:0] resp[$];
    for (int b = 0; b < 16; b++) begin
      axi_read('{addr: 16'(b * 64), len: 7, size: 3, burst: AxiBurstIncr, id: 4'(rnd(16))}, data,
               resp);
      foreach (resp[i]) if (resp[i] != AxiRespOkay) fail($sformatf("%s: TX read response", what));
      for (int w = 0; w < 8; w++) begin
        if (data[w] != tx_copies[b][0].data[w]) begin
          fail($sformatf("%s: TX buffer %0d word %0d is %h, expected %h", what, b, w, data[w],
                         tx_copies[b][0].data[w]));
        end
      end
    end
  endtask

  task automatic ar_only(input ax_t a);
    req.ar_valid <= 1'b1;
    req.ar       <= '{id: a.id, addr: a.addr, len: a.len, size: a.size, burst: a.burst};
    do @(negedge aclk); while (!ar_hs);
    req.ar_valid <= 1'b0;
  endtask

  // kind 0 leaves a write beat at the head, kind 1 a read command
  task automatic pop_head_reset(input int unsigned kind);
    int unsigned buffer;
    int unsigned beats;
    bit waiting;
    tx_fill_all();

    // a run that cannot finish while R is held
    sweep_bready = 1'b1;
    sweep_rready = 1'b0;
    sweep_ready_set = 1'b1;
    wait_aclk_cycles(2);
    ar_only('{addr: 16'(rnd(16) * 64), len: 8'd255, size: 3'd3, burst: AxiBurstFixed,
              id: 4'(rnd(16))});
    wait_noc(40);

    // the transfer behind it, a burst cut off before its last beat or a second read
    buffer = rnd(16);
    if (kind == 0) begin
      beats = 2 + rnd(5);
      req.aw_valid <= 1'b1;
      req.aw <= '{id: 4'(rnd(16)), addr: 16'(buffer * 64), len: 8'd7, size: 3'd3,
                  burst: AxiBurstIncr};
      do @(negedge aclk); while (!aw_hs);
      req.aw_valid <= 1'b0;
      for (int i = 0; i < int'(beats); i++) begin
        req.w_valid <= 1'b1;
        req.w_data  <= {$urandom, $urandom};
        req.w_strb  <= 8'hFF;
        req.w_last  <= 1'b0;
        do @(negedge aclk); while (!w_hs);
      end
      req.w_valid <= 1'b0;
    end else begin
      ar_only('{addr: 16'(buffer * 64), len: 8'd7, size: 3'd3, burst: AxiBurstIncr,
                id: 4'(rnd(16))});
    end
    wait_noc(20);

    // the executor takes the reset on the second edge, the FIFO ends on the third
    fork
      tile_reset(5 + rnd(20));
      begin
        wait (!aresetn);
        repeat (2) @(posedge clk);
        @(negedge clk);
        waiting = (kind == 0) ? dut.wbeat_pop_valid && dut_plain.wbeat_pop_valid :
                                dut.rcmd_pop_valid && dut_plain.rcmd_pop_valid;
      end
    join
    sweep_ready_set = 1'b0;
    if (!waiting && kind == 0) fail("no write beat waiting at the FIFO head in the tile reset");
    if (!waiting && kind == 1) fail("no read command waiting at the FIFO head in the tile reset");
    pop_heads_seen[kind]++;

    // no burst published by the reset, and the port open again
    tx_check_all("after a tile reset with a FIFO head waiting");
    first_access_write();
    tx_check_all("first write after a tile reset with a FIFO head waiting");
  endtask

  task automatic phase_pop_heads();
    pop_heads_seen = '{0, 0};
    pop_head_reset(0);
    pop_head_reset(1);
    $display(
        "tb_ni: tile resets with a write beat and with a read command at the FIFO head: %0d, %0d",
        pop_heads_seen[0], pop_heads_seen[1]);
  endtask

  task automatic phase_noc_reset();
    fork
      begin
        fork
          phase_tx(40, 1'b1);
          phase_rx(20);
        join
      end
      begin
        wait_noc(200 + rnd(400));
        noc_reset(5 + rnd(30));
      end
    join
    load_routes();
    first_access_write();
    for (int b = 0; b < 16; b++) rx_read_check(b, 1'b1);
    wait_noc(300);
  endtask

  // a read and a write accepted before a NoC reset and unfinished: both end with SLVERR
  task automatic noc_reset_outstanding();
    word_t data[$];
    logic [1:0] resp[$];
    b_expect_t e;
    int unsigned bias;
    bias = ready_bias;
    ready_bias = 90;
    fork
      begin
        axi_read('{addr: 16'h0800, len: 8'd255, size: 3'd3, burst: AxiBurstFixed, id: 4'd3},
                 data, resp);
        if (resp[255] != AxiRespSlverr) fail("read cut by a NoC reset did not end with SLVERR");
        foreach (resp[i]) begin
          if (resp[i] == AxiRespSlverr && data[i] != '0) fail("SLVERR beat with data");
          if (i > 0 && resp[i-1] == AxiRespSlverr && resp[i] != AxiRespSlverr)
            fail("OKAY after SLVERR");
        end
        reset_errors++;
      end
      begin
        write_lock.get(1);
        e = '{
            id: 4'd9,
            resp: AxiRespSlverr,
            epoch: noc_epoch,
            kind: WrOther,
            buffer: 0,
            tag: 0,
            events_seq: 0,
            strict: 1'b0
        };
        req.aw_valid <= 1'b1;
        req.aw <= '{id: 4'd9, addr: 16'h0080, len: 8'd7, size: 3'd3, burst: AxiBurstIncr};
        do @(negedge aclk); while (!aw_hs);
        req.aw_valid <= 1'b0;
        b_expect.push_back(e);
        for (int i = 0; i < 8; i++) begin
          if (i == 3) begin
            req.w_valid <= 1'b0;
            wait (!rst_n);
            wait (rst_n);
          end
          req.w_valid <= 1'b1;
          req.w_data  <= {$urandom, $urandom};
          req.w_strb  <= 8'hFF;
          req.w_last  <= i == 7;
          do @(negedge aclk); while (!w_hs);
        end
        req.w_valid <= 1'b0;
        write_lock.put(1);
        drain_writes();
      end
      begin
        wait_noc(60);
        noc_reset(10 + rnd(20));
      end
    join
    ready_bias = bias;
    load_routes();
  endtask

  task automatic noc_reset_first_access();
    int unsigned buffer;
    word_t data[$];
    logic [7:0] strb[$];
    tx_copy_t copy;
    // AW presented while the NoC side is still in reset, so it is served on the first cycle after
    buffer = rnd(16);
    copy.defined = '1;
    for (int i = 0; i < 8; i++) begin
      data.push_back({$urandom, $urandom});
      strb.push_back(8'hFF);
      copy.data[i] = data[i];
    end
    copy.definite = 1'b0;
    copy.tag = ++tx_tag;
    fork
      noc_reset(20);
      begin
        // an AW taken before the port sees the reset ends with SLVERR, so it is presented from
        // the third aclk edge after rst_noc_n falls, the latest edge on which the port sees it
        wait (!rst_n);
        repeat (3) @(posedge aclk);
        tx_copies[buffer].push_back(copy);
        axi_write(
            '{addr: 16'(buffer * 64), len: 7, size: 3, burst: AxiBurstIncr, id: 4'(rnd(16))},
            data, strb, AxiRespOkay, WrTx, buffer, copy.tag);
      end
    join
    drain_writes();
    if (tx_unknown[buffer]) fail("first access after the NoC reset lost");
    load_routes();
  endtask

  // register phases
  int unsigned irq_checked;
  int unsigned window_reads;
  int unsigned gap_messages;

  task automatic settle_irq();
    wait_noc(4);
    wait_aclk_cycles(4);
  endtask

  task automatic expect_reg(input logic [15:0] addr, input word_t value, input string what);
    word_t v;
    logic [1:0] r;
    reg_read(addr, v, r);
    if (r != AxiRespOkay || v != value) begin
      fail($sformatf("%s: read of %h gave %h resp %0d, expected %h", what, addr, v, r, value));
    end
  endtask

  task automatic write_events(input word_t value);
    reg_write(16'h1200, value, AxiRespOkay);
    drain_writes();
    if (events != value[CtxW-1:0]) fail($sformatf("events_o %h after writing %h", events, value));
    expect_reg(16'h1200, word_t'(value[CtxW-1:0]), "EVENTS");
  endtask

  task automatic write_enable(input logic [IrqW-1:0] enable);
    reg_write(16'h1210, {$urandom, $urandom & ~32'hF} | word_t'(enable), AxiRespOkay);
    drain_writes();
  endtask

  task automatic clear_irq(input logic [IrqW-1:0] bits);
    reg_write(16'h1208, {$urandom, $urandom & ~32'hF} | word_t'(bits), AxiRespOkay);
    drain_writes();
  endtask

  // IRQ_STATUS holds exactly status, and irq_o follows status and every enable
  task automatic check_irq_sweep(input logic [IrqW-1:0] status, input string what);
    int unsigned order[16];
    int unsigned pick;
    for (int i = 0; i < 16; i++) order[i] = i;
    for (int i = 15; i > 0; i--) begin
      pick = rnd(i + 1);
      {order[i], order[pick]} = {order[pick], order[i]};
    end
    expect_reg(16'h1208, word_t'(status), {what, " IRQ_STATUS"});
    foreach (order[i]) begin
      write_enable(IrqW'(order[i]));
      expect_reg(16'h1210, word_t'(order[i]), {what, " IRQ_ENABLE"});
      settle_irq();
      if (irq !== |(status & IrqW'(order[i]))) begin
        fail($sformatf(
             "%s: irq_o %b with status %b and enable %b", what, irq, status, IrqW'(order[i])));
      end
      irq_checked++;
    end
    expect_reg(16'h1208, word_t'(status), {what, " IRQ_STATUS after the sweep"});
  endtask

  task automatic wait_publications();
    int unsigned waited;
    waited = 0;
    while (tt_arrivals.size() != 0 || tt_driving || publish_expect.size() != 0) begin
      wait_noc(1);
      if (++waited > 2000) fail("arrivals never finished");
    end
    wait_noc(2);
  endtask

  task automatic wait_be_delivered();
    int unsigned waited;
    waited = 0;
    while (be_arrivals.size() != 0 || be_driving) begin
      wait_noc(1);
      if (++waited > 2000) fail("BE arrivals never finished");
    end
    wait_noc(20);
  endtask

  function automatic word_t rx_status_word(input int unsigned buffer);
    if (rx_published[buffer].size() == 0) return '0;
    return rx_word_of(buffer, rx_published[buffer].size() - 1, 8);
  endfunction

  task automatic set_status_bits(input logic [15:0] value);
    @(negedge clk);
    tile_status = value;
    wait_noc(4);
  endtask

  task automatic phase_events(input int unsigned count);
    word_t value;
    logic [CtxW-1:0] last;
    logic [IrqW-1:0] enable;
    expect_reg(16'h1200, word_t'(events_model), "EVENTS");
    for (int i = 0; i < int'(count); i++) begin
      value = {$urandom, $urandom};
      if (rnd(6) == 0) value[CtxW-1:0] = events_model;
      if (rnd(2) == 0) begin
        write_events(value);
      end else begin
        // back-to-back writes, with IRQ_ENABLE and IRQ_STATUS writes between them
        enable = IrqW'(rnd(16));
        reg_write(16'h1200, value, AxiRespOkay);
        reg_write(16'h1210, word_t'(enable), AxiRespOkay);
        reg_write(16'h1200, ~value, AxiRespOkay);
        reg_write(16'h1208, '0, AxiRespOkay);
        drain_writes();
        last = ~value[CtxW-1:0];
        if (events != last) fail($sformatf("events_o %h after back-to-back writes", events));
        expect_reg(16'h1200, word_t'(last), "EVENTS after back-to-back writes");
        expect_reg(16'h1210, word_t'(enable), "IRQ_ENABLE between EVENTS writes");
      end
    end
    write_enable('0);
    write_events('0);
  endtask

  // every interrupt cause, write-one-to-clear and every enable
  task automatic phase_irq();
    logic [IrqW-1:0] status;
    logic [IrqW-1:0] mask;
    logic [15:0] others;
    int unsigned buffer;
    bit got;
    clear_irq('1);
    check_irq_sweep('0, "idle");

    // BE_RX follows the receive queue and ignores a write of one
    be_arrivals.push_back(make_be_arrival(1 + rnd(8), rnd(2), 1'b0));
    wait_be_delivered();
    check_irq_sweep(4'b0001, "BE_RX");
    clear_irq('1);
    expect_reg(16'h1208, 64'h1, "BE_RX after a write of one");
    write_enable(4'b0001);
    be_read_check(got);
    if (!got) fail("BE packet behind BE_RX missing");
    be_rx_read++;
    settle_irq();
    if (irq !== 1'b0) fail("irq_o stayed after the receive queue emptied");
    check_irq_sweep('0, "BE_RX emptied");

    // RX_NEW: bad messages and syncs publish nothing, a good message does
    tt_arrivals.push_back(make_tt_arrival(rnd(16), 1 + rnd(8), 1 + rnd(4)));
    tt_arrivals.push_back(make_tt_arrival(16, 2, 0));
    wait_publications();
    expect_reg(16'h1208, '0, "RX_NEW after a bad message and a sync");
    buffer = rnd(16);
    tt_arrivals.push_back(make_tt_arrival(buffer, 1 + rnd(8), 0));
    wait_publications();
    check_irq_sweep(4'b0010, "RX_NEW");
    clear_irq(4'b1101);
    expect_reg(16'h1208, 64'h2, "RX_NEW after clearing other bits");
    clear_irq(4'b0010);
    check_irq_sweep('0, "RX_NEW cleared");

    // TT_STOPPED on a rise of bit 7 and TIME_LOST on a rise of bit 6, never on a level or fall
    for (int bit_index = 6; bit_index <= 7; bit_index++) begin
      status = (bit_index == 7) ? 4'b0100 : 4'b1000;
      others = 16'(rnd(512)) & 16'h013F;
      set_status_bits(others);
      expect_reg(16'h1208, '0, "other TILE_STATUS bits");
      set_status_bits(others | (16'd1 << bit_index));
      check_irq_sweep(status, $sformatf("rise of TILE_STATUS bit %0d", bit_index));
      clear_irq(~status);
      expect_reg(16'h1208, word_t'(status), "sticky bit after clearing other bits");
      clear_irq(status);
      wait_noc(20);
      expect_reg(16'h1208, '0, "sticky bit cleared with its status bit still high");
      set_status_bits(others ^ 16'h013F | (16'd1 << bit_index));
      expect_reg(16'h1208, '0, "other bits toggled while the status bit is high");
      set_status_bits(16'h0000);
      expect_reg(16'h1208, '0, "fall of the status bit");
      set_status_bits(16'd1 << bit_index);
      expect_reg(16'h1208, word_t'(status), "second rise of the status bit");
      set_status_bits(16'h0000);
      clear_irq(status);
      expect_reg(16'h1208, '0, "sticky bit cleared");
    end

    // all causes at once, then partial clears
    be_arrivals.push_back(make_be_arrival(1 + rnd(8), rnd(2), 1'b0));
    tt_arrivals.push_back(make_tt_arrival(rnd(16), 1 + rnd(8), 0));
    wait_be_delivered();
    wait_publications();
    set_status_bits(16'h00C0);
    check_irq_sweep(4'b1111, "every cause");
    status = 4'b1111;
    for (int i = 0; i < 3; i++) begin
      mask = IrqW'(rnd(16));
      clear_irq(mask);
      status = status & ~(mask & 4'b1110);
      expect_reg(16'h1208, word_t'(status), "partial clear");
    end
    write_enable(status);
    settle_irq();
    if (irq !== 1'b1) fail("irq_o low with status and enable set");
    set_status_bits(16'h0000);
    clear_irq('1);
    expect_reg(16'h1208, 64'h1, "every sticky bit cleared");
    be_read_check(got);
    if (!got) fail("BE packet behind BE_RX missing");
    be_rx_read++;
    write_enable('0);
    settle_irq();
    if (irq !== 1'b0) fail("irq_o with nothing enabled");
    expect_reg(16'h1208, '0, "IRQ_STATUS at the end");
  endtask

  // TILE_STATUS, TIME and CYCLE as driven on some NoC cycle while the read was in flight
  typedef struct {
    longint unsigned when;
    word_t           now;
    word_t           cycle;
    logic [15:0]     status;
  } noc_view_t;

  noc_view_t history      [$];
  bit        history_on;
  bit        status_churn;

  always @(posedge clk) begin
    if (history_on) begin
      history.push_back('{$time, time_base.now, {time_base.cycle, time_base.tick}, tile_status});
    end
  end

  task automatic pause_schedule();
    int unsigned waited;
    sched_on = 1'b0;
    waited   = 0;
    while (tt_expect.size() != 0 || tt_open) begin
      wait_noc(1);
      if (++waited > 200) fail("scheduled messages never drained");
    end
    wait_noc(4);
  endtask

  // moves the time base to a large random now and cycle count, with the schedule paused
  task automatic time_jump();
    logic [63:0] target;
    logic [63:0] offset;
    pause_schedule();
    wait_publications();
    target = {2'b01, 30'($urandom), 32'($urandom)};
    offset = {14'd0, 18'($urandom), 32'($urandom)};
    @(negedge clk);
    now_jump_to = target;
    now_jump = 1'b1;
    @(posedge clk);
    #1;
    now_jump = 1'b0;
    time_origin = target - offset;
    sched_on = 1'b1;
  endtask

  task automatic phase_status_reads(input int unsigned count);
    longint unsigned start;
    word_t v;
    logic [1:0] r;
    logic [15:0] addr;
    bit found;
    time_jump();
    history = {};
    history_on = 1'b1;
    status_churn = 1'b1;
    fork
      begin
        @(negedge clk);
        while (status_churn) begin
          tile_status = 16'(rnd(512));
          wait_noc(1 + rnd(4));
        end
      end
      begin
        for (int i = 0; i < int'(count); i++) begin
          addr  = (i % 3 == 0) ? 16'h1218 : (i % 3 == 1) ? 16'h1220 : 16'h1228;
          start = $time;
          reg_read(addr, v, r);
          if (r != AxiRespOkay) fail($sformatf("read of %h resp %0d", addr, r));
          found = 1'b0;
          foreach (history[h]) begin
            if (history[h].when >= start) begin
              if (addr == 16'h1218 && v == word_t'(history[h].status)) found = 1'b1;
              if (addr == 16'h1220 && v == history[h].now) found = 1'b1;
              if (addr == 16'h1228 && v == history[h].cycle) found = 1'b1;
            end
          end
          if (!found) begin
            fail($sformatf(
                 "read of %h gave %h, not a value driven while the read was in flight", addr, v));
          end
          window_reads++;
          wait_aclk_cycles(rnd(8));
        end
        status_churn = 1'b0;
      end
    join
    history_on = 1'b0;
    history = {};
    @(negedge clk);
    tile_status = '0;
    wait_noc(4);
    clear_irq('1);
    expect_reg(16'h1208, '0, "IRQ_STATUS after the status churn");
  endtask

  // a TT message with a missing flit is never published, and the next one is
  task automatic phase_tt_gap(input int unsigned count);
    arrival_t a;
    int unsigned port;
    int unsigned words;
    int unsigned gap;
    int unsigned variant;
    int unsigned published;
    bit follow;
    bit got;
    word_t v;
    logic [1:0] r;
    clear_irq('1);
    for (int i = 0; i < int'(count); i++) begin
      port = (rnd(4) == 0) ? 16 : rnd(16);
      words = (port == 16) ? 2 : 1 + rnd(8);
      a = make_tt_arrival(port, words, 0);
      gap = 1 + rnd(words + 1);
      variant = rnd(4);
      a.flits.insert(gap, FlitIdle);
      // the rest of the message never comes
      if (variant == 1 || variant == 3) begin
        while (a.flits.size() > gap + 1) void'(a.flits.pop_back());
      end
      // no free cycle at all: the next head cuts the message short
      if (variant == 3) void'(a.flits.pop_back());
      // a BE packet waits, so the free cycle may carry a BE flit
      if (variant == 2) be_arrivals.push_back(make_be_arrival(1 + rnd(8), rnd(2), 1'b0));
      a.good = 1'b0;
      published = (port < 16) ? rx_published[port].size() : 0;
      follow = rnd(2) == 0 || variant == 3;
      tt_arrivals.push_back(a);
      if (follow) tt_arrivals.push_back(make_tt_arrival(port, words, 0));
      wait_publications();
      reg_read(16'h1208, v, r);
      if (v[1] != (follow && port < 16)) begin
        fail($sformatf(
             "RX_NEW %b after a message to port %0d with a gap after flit %0d%s",
             v[1],
             port,
             gap - 1,
             follow ? " and a good one" : ""
             ));
      end
      if (port < 16) begin
        if (rx_published[port].size() != published + int'(follow)) fail("publication count");
        expect_reg(16'h0800 + 16'(port * 128) + 16'h40, rx_status_word(port),
                   "RX status after a message with a gap");
        rx_read_check(port, 1'b1);
      end
      if (v[1]) clear_irq(4'b0010);
      do begin
        be_read_check(got);
        if (got) be_rx_read++;
      end while (got);
      gap_messages++;
    end
  endtask

  task automatic make_irq_causes(output int unsigned buffer);
    buffer = rnd(16);
    be_arrivals.push_back(make_be_arrival(1 + rnd(8), rnd(2), 1'b0));
    tt_arrivals.push_back(make_tt_arrival(buffer, 1 + rnd(8), 0));
    wait_be_delivered();
    wait_publications();
    set_status_bits(16'h00C0);
    write_enable('1);
    settle_irq();
    expect_reg(16'h1208, 64'hF, "every cause before a reset");
    if (irq !== 1'b1) fail("irq_o low before a reset");
  endtask

  // EVENTS, IRQ_ENABLE and the sticky bits are cleared by each reset alone
  task automatic phase_reg_resets();
    word_t value;
    int unsigned buffer;
    bit got;

    // tile reset alone: the receive queue, RX buffers and TILE_STATUS stay
    value = {$urandom, $urandom};
    value[0] = 1'b1;
    write_events(value);
    make_irq_causes(buffer);
    @(negedge aclk);
    aresetn = 1'b0;
    req = '0;
    wait_aclk_cycles(3 + rnd(20));
    wait_noc(6);
    if (events != '0) fail("events_o not cleared by the tile reset");
    if (irq !== 1'b0) fail("irq_o during the tile reset");
    #(rnd(5000));
    aresetn = 1'b1;
    expect_reg(16'h1200, '0, "EVENTS after a tile reset");
    expect_reg(16'h1210, '0, "IRQ_ENABLE after a tile reset");
    expect_reg(16'h1208, 64'h1, "IRQ_STATUS after a tile reset");
    write_enable(4'b1110);
    settle_irq();
    if (irq !== 1'b0) fail("irq_o after a tile reset with no sticky bit");
    rx_read_check(buffer, 1'b1);
    be_read_check(got);
    if (!got) fail("BE receive queue lost in a tile reset");
    be_rx_read++;
    set_status_bits(16'h0000);
    write_enable('0);

    // NoC reset alone: TILE_STATUS of a NoC side in reset is zero
    write_events(value);
    make_irq_causes(buffer);
    fork
      noc_reset(5 + rnd(20));
      begin
        wait (!rst_n);
        tile_status = '0;
        be_rx_sent  = {};
        wait_noc(3);
        if (events != '0) fail("events_o not cleared by the NoC reset");
      end
    join
    expect_reg(16'h1200, '0, "EVENTS after a NoC reset");
    expect_reg(16'h1210, '0, "IRQ_ENABLE after a NoC reset");
    expect_reg(16'h1208, '0, "IRQ_STATUS after a NoC reset");
    settle_irq();
    if (irq !== 1'b0) fail("irq_o after a NoC reset");
    load_routes();
  endtask

  // writes accepted before a NoC reset whose B has not been presented end with SLVERR
  task automatic noc_reset_write_response();
    word_t first;
    word_t second;
    int unsigned bias;
    int unsigned responses_before;
    int unsigned waited;
    drain_writes();
    responses_before = strict_checked;
    bias = ready_bias;
    ready_bias = 100;
    wait_aclk_cycles(2);
    strict_responses = 1'b1;
    first = {$urandom, $urandom};
    first[CtxW-1:0] = events_model ^ 8'(1 + rnd(255));
    second = {$urandom, $urandom};
    second[CtxW-1:0] = first[CtxW-1:0] ^ 8'(1 + rnd(255));

    // the first response is on the B channel before the reset, so AXI keeps it
    reg_write(16'h1200, first, AxiRespOkay);
    waited = 0;
    while (!(events == first[CtxW-1:0] && rsp.b_valid)) begin
      wait_aclk_cycles(1);
      if (++waited > 500) fail("first EVENTS write never answered");
    end

    // the second has taken effect, but its response has not reached the B channel
    reg_write(16'h1200, second, AxiRespSlverr);
    waited = 0;
    while (events != second[CtxW-1:0]) begin
      wait_noc(1);
      if (++waited > 500) fail("second EVENTS write never took effect");
    end
    wait_noc(rnd(10));

    // the third may or may not have been carried out
    reg_write(16'h1210, word_t'(rnd(16)), AxiRespSlverr);
    wait_noc(rnd(16));
    noc_reset(5 + rnd(20));
    ready_bias = bias;
    drain_writes();
    strict_responses = 1'b0;
    if (strict_checked != responses_before + 3) fail("strict responses missing");

    // served normally right after the reset
    write_events(second ^ 64'h5A);
    load_routes();
    write_events('0);
  endtask

  // reports, decisions and probes back to back, some damaged or with a kind that does not fit
  task automatic phase_sinks(input int unsigned count);
    int unsigned reports_before;
    int unsigned decisions_before;
    clear_irq('1);
    reports_before   = reports_rx;
    decisions_before = decisions_rx;
    for (int i = 0; i < int'(count); i++) begin
      case (rnd(
          10
      ))
        0, 1, 2: tt_arrivals.push_back(make_tt_arrival(18, 8, 0));
        3: tt_arrivals.push_back(make_tt_arrival(18, 1 + rnd(8), rnd(5)));
        4, 5: tt_arrivals.push_back(make_tt_arrival(19, 2, 0));
        6: tt_arrivals.push_back(make_tt_arrival(19, 1 + rnd(8), rnd(5)));
        7: tt_arrivals.push_back(make_tt_arrival(17, 1, (rnd(2) == 0) ? 0 : rnd(5)));
        default: tt_arrivals.push_back(make_tt_arrival_kind(17 + rnd(3), 1 + rnd(8), 0, rnd(6)));
      endcase
      if (rnd(3) == 0) wait_noc(rnd(12));
    end
    wait_publications();
    expect_reg(16'h1208, '0, "IRQ_STATUS after internal messages only");
    if (reports_rx - reports_before < count / 8 ||
        decisions_rx - decisions_before < count / 8) begin
      fail("too few reports or decisions handed over");
    end
  endtask

  // tile_idle_o through a write whose B is held back and a read whose R is held back
  task automatic phase_idle();
    int unsigned bias;
    word_t data[$];
    logic [7:0] strb[$];
    tx_copy_t copy;
    int unsigned buffer;
    drain_writes();
    wait_noc(10);
    if (tile_idle !== 1'b1) fail("tile_idle_o low with no transaction open");
    bias = ready_bias;
    ready_bias = 100;
    wait_aclk_cycles(2);

    buffer = rnd(16);
    copy.defined = '1;
    for (int i = 0; i < 8; i++) begin
      data.push_back({$urandom, $urandom});
      strb.push_back(8'hFF);
      copy.data[i] = data[i];
    end
    copy.definite = 1'b0;
    copy.tag = ++tx_tag;
    tx_copies[buffer].push_back(copy);
    axi_write('{addr: 16'(buffer * 64), len: 7, size: 3, burst: AxiBurstIncr, id: 4'(rnd(16))},
              data, strb, AxiRespOkay, WrTx, buffer, copy.tag);
    wait_noc(40);
    if (b_expect.size() != 1) fail("write response not held back");
    if (tile_idle !== 1'b0) fail("tile_idle_o high with a write response outstanding");
    ready_bias = 0;
    drain_writes();
    wait_noc(5);
    if (tile_idle !== 1'b1) fail("tile_idle_o low after the write response");

    ready_bias = 100;
    wait_aclk_cycles(2);
    fork
      rx_read_check(rnd(16), 1'b1);
      begin
        wait_noc(40);
        if (tile_idle !== 1'b0) fail("tile_idle_o high with read data outstanding");
        ready_bias = 0;
      end
    join
    wait_noc(5);
    if (tile_idle !== 1'b1) fail("tile_idle_o low after the last read beat");
    ready_bias = bias;
  endtask

  // reset sweeps: a tile port master of their own, with the time of every handshake
  class sweep_txn;
    bit          write;
    logic [3:0]  id;
    logic [15:0] addr;
    logic [7:0]  len;
    logic [1:0]  burst;
    word_t       wdata   [$];
    word_t       rexpect [$];
    bit          accepted;
    time         addr_at;
    int unsigned wbeats;
    time         wbeat_at;
    time         wlast_at;
    bit          done;
    bit          lost;
    time         resp_at;
    logic [1:0]  bresp;
    word_t       rdata   [$];
    logic [1:0]  rresp   [$];
    time         rbeat_at[$];
    string       name;
  endclass

  typedef struct {
    int unsigned port;
    word_t       first[8];
    word_t       second[8];
    bit          either;
    string       what;
  } sweep_tt_want_t;

  typedef struct {
    word_t head;
    word_t payload[$];
  } sweep_tt_seen_t;

  localparam time SweepNever = 64'hFFFF_FFFF_FFFF_FFFF;

  sweep_txn        sweep_txns      [$];
  sweep_txn        sweep_aw_cur;
  sweep_txn        sweep_ar_cur;
  sweep_txn        sweep_w_owed    [$];
  bit              sweep_mon;
  bit              sweep_resume;
  time             aclk_rise_at;
  int unsigned     sweep_failures;
  string           sweep_case;
  time             sweep_fall_at;
  time             sweep_end_at;
  bit              sweep_noc_window;
  int unsigned     sweep_edges_fall;
  int unsigned     sweep_edges_end;
  bit              sweep_tile_window;
  int unsigned     sweep_edges_rise;
  bit              sweep_deadline_on;
  time             sweep_deadline;
  bit              sweep_pend_aw;
  bit              sweep_pend_w;
  bit              sweep_pend_ar;
  int unsigned     sweep_r_stall;
  int unsigned     sweep_rise_edges;
  int unsigned     sweep_w_first;
  int unsigned     sweep_ar_first;
  int unsigned     sweep_aw_first;
  int unsigned     sweep_first_hist[3][8];
  bit              sweep_slverr_seen;
  int unsigned     sweep_slverr_hist[8];
  bit              sweep_b_wait;
  logic      [3:0] sweep_b_id;
  logic      [1:0] sweep_b_resp;
  bit              sweep_r_wait;
  logic      [3:0] sweep_r_id;
  word_t           sweep_r_data;
  logic      [1:0] sweep_r_resp;
  logic            sweep_r_last;
  word_t           sweep_known     [16] [8];
  string           sweep_beat_of   [word_t];
  bit              sweep_tt_on;
  bit              sweep_tt_open;
  sweep_tt_seen_t  sweep_tt_cur;
  sweep_tt_seen_t  sweep_tt_seen   [$];
  sweep_tt_want_t  sweep_tt_wants  [$];
  int unsigned     sweep_noc_trials;
  int unsigned     sweep_tile_trials;
  int unsigned     sweep_state_beats;
  int unsigned     sweep_state_b;
  int unsigned     sweep_state_r;
  int unsigned     sweep_state_stall;
  int unsigned     sweep_b_okay_across;
  int unsigned     sweep_b_slverr;
  int unsigned     sweep_r_okay_across;
  int unsigned     sweep_r_slverr;
  int unsigned     sweep_responses;
  int unsigned     sweep_tt_checked;
  int unsigned     sweep_tx_cut_published;
  int unsigned     sweep_tx_cut_dropped;
  int unsigned     sweep_be_dropped;
  int unsigned     sweep_be_kept;

  // the first three failures of each kind are shown, and all are counted by kind
  int unsigned sweep_kinds[string];

  task automatic sweep_fail(input string kind, input string msg);
    sweep_failures++;
    if (!sweep_kinds.exists(kind)) sweep_kinds[kind] = 0;
    sweep_kinds[kind]++;
    if (sweep_kinds[kind] <= 3) begin
      $display("FAIL tb_ni: %s: %s (cycle %0d, %0t ps)", sweep_case, msg, cyc, $time);
    end
  endtask

  function automatic sweep_txn sweep_open(input bit write, input int unsigned id);
    sweep_txn found;
    found = null;
    foreach (sweep_txns[i]) begin
      if (found == null && sweep_txns[i].write == write && sweep_txns[i].accepted &&
          !sweep_txns[i].done && !sweep_txns[i].lost && sweep_txns[i].id == 4'(id)) begin
        found = sweep_txns[i];
      end
    end
    return found;
  endfunction

  always @(negedge aresetn) begin
    sweep_b_wait = 1'b0;
    sweep_r_wait = 1'b0;
  end

  always @(posedge aclk) begin
    sweep_txn t;
    aclk_rise_at = $time;
    if (!sweep_mon) begin
      sweep_b_wait  = 1'b0;
      sweep_r_wait  = 1'b0;
      sweep_r_stall = 0;
    end else begin
      // handshakes
      if (req.aw_valid && rsp.aw_ready) begin
        if (sweep_aw_cur == null) begin
          sweep_fail("master", "AW handshake with no write driven");
        end else begin
          sweep_aw_cur.accepted = 1'b1;
          sweep_aw_cur.addr_at = $time;
          sweep_w_owed.push_back(sweep_aw_cur);
          sweep_aw_cur = null;
        end
      end
      if (req.ar_valid && rsp.ar_ready) begin
        if (sweep_ar_cur == null) begin
          sweep_fail("master", "AR handshake with no read driven");
        end else begin
          sweep_ar_cur.accepted = 1'b1;
          sweep_ar_cur.addr_at = $time;
          sweep_ar_cur = null;
        end
      end
      if (req.w_valid && rsp.w_ready) begin
        if (sweep_w_owed.size() == 0) begin
          sweep_fail("W beat with no burst owed", "W handshake with no burst owed");
        end else begin
          t = sweep_w_owed[0];
          t.wbeats++;
          t.wbeat_at = $time;
          if (req.w_last) begin
            t.wlast_at = $time;
            void'(sweep_w_owed.pop_front());
          end
        end
      end

      // responses
      if (rsp.b_valid && req.b_ready) begin
        t = sweep_open(1'b1, rsp.b_id);
        if (t == null) begin
          sweep_fail("B with nothing outstanding",
                     $sformatf("B (resp %0d) for ID %0d with no write outstanding", rsp.b_resp,
                               rsp.b_id));
        end else begin
          if (t.wlast_at == 0) begin
            sweep_fail("B before the last W beat", {"B for ", t.name, " before its last W beat"});
          end
          t.done = 1'b1;
          t.resp_at = $time;
          t.bresp = rsp.b_resp;
          sweep_responses++;
        end
      end
      if (rsp.r_valid && req.r_ready) begin
        t = sweep_open(1'b0, rsp.r_id);
        if (t == null) begin
          sweep_fail("R with nothing outstanding",
                     $sformatf("R beat (resp %0d) for ID %0d with no read outstanding",
                               rsp.r_resp, rsp.r_id));
        end else begin
          t.rdata.push_back(rsp.r_data);
          t.rresp.push_back(rsp.r_resp);
          t.rbeat_at.push_back($time);
          if (rsp.r_last != (t.rdata.size() == int'(t.len) + 1)) begin
            sweep_fail("RLAST", $sformatf("RLAST %b on beat %0d of %s (ARLEN %0d)", rsp.r_last,
                                 t.rdata.size() - 1, t.name, t.len));
          end
          if (rsp.r_last) begin
            t.done = 1'b1;
            t.resp_at = $time;
            sweep_responses++;
          end
        end
      end

      // a response shown and not taken stays as it is
      if (aresetn && sweep_b_wait &&
          (!rsp.b_valid || rsp.b_id != sweep_b_id || rsp.b_resp != sweep_b_resp)) begin
        sweep_fail("B not held", "B changed or withdrawn before its handshake");
      end
      if (aresetn && sweep_r_wait &&
          (!rsp.r_valid || rsp.r_id != sweep_r_id || rsp.r_data != sweep_r_data ||
           rsp.r_resp != sweep_r_resp || rsp.r_last != sweep_r_last)) begin
        sweep_fail("R not held", "R beat changed or withdrawn before its handshake");
      end
      sweep_b_wait = aresetn && rsp.b_valid && !req.b_ready;
      sweep_b_id = rsp.b_id;
      sweep_b_resp = rsp.b_resp;
      sweep_r_wait = aresetn && rsp.r_valid && !req.r_ready;
      sweep_r_id = rsp.r_id;
      sweep_r_data = rsp.r_data;
      sweep_r_resp = rsp.r_resp;
      sweep_r_last = rsp.r_last;
      sweep_r_stall = (rsp.r_valid && !req.r_ready) ? sweep_r_stall + 1 : 0;

      // the aclk edge after the reset's end from which each READY is first seen high
      if (sweep_end_at != SweepNever && $time >= sweep_end_at && sweep_rise_edges < 40) begin
        sweep_rise_edges++;
        if (rsp.w_ready && sweep_w_first == 0) sweep_w_first = sweep_rise_edges;
        if (rsp.ar_ready && sweep_ar_first == 0) sweep_ar_first = sweep_rise_edges;
        if (rsp.aw_ready && sweep_aw_first == 0) sweep_aw_first = sweep_rise_edges;
      end

      // READY low from the third aclk edge after rst_noc_n falls to the third after the reset ends
      if (sweep_noc_window) begin
        sweep_edges_fall++;
        if (sweep_end_at != SweepNever && $time >= sweep_end_at) sweep_edges_end++;
        if (sweep_edges_fall >= 4 && sweep_edges_end <= 3 &&
            (rsp.aw_ready || rsp.w_ready || rsp.ar_ready)) begin
          sweep_fail("READY high around a NoC reset", $sformatf(
                     {"READY high (AW %b W %b AR %b) %0d aclk edges after the NoC reset fell, ",
                      "%0d after it ended"},
                     rsp.aw_ready, rsp.w_ready, rsp.ar_ready, sweep_edges_fall - 1,
                     (sweep_edges_end == 0) ? 0 : sweep_edges_end - 1));
        end
        // the first SLVERR that the reset causes is shown on the fourth or fifth edge
        if (!sweep_slverr_seen && ((rsp.b_valid && rsp.b_resp == AxiRespSlverr) ||
                                   (rsp.r_valid && rsp.r_resp == AxiRespSlverr))) begin
          sweep_slverr_seen = 1'b1;
          sweep_slverr_hist[(sweep_edges_fall > 8) ? 7 : sweep_edges_fall - 1]++;
          if (sweep_edges_fall - 1 < 4) begin
            sweep_fail("SLVERR before the fourth edge",
                       $sformatf("SLVERR shown after aclk edge %0d of the NoC reset",
                                 sweep_edges_fall - 1));
          end
        end
        if (sweep_edges_end > 3) sweep_noc_window = 1'b0;
      end

      // READY low until the tile reset ends inside the block
      if (sweep_tile_window) begin
        sweep_edges_rise++;
        if (rsp.aw_ready || rsp.w_ready || rsp.ar_ready) begin
          sweep_fail("READY high before a tile reset ends",
                     $sformatf("READY high %0d aclk edges after aresetn rose",
                               sweep_edges_rise - 1));
        end
        if (sweep_edges_rise >= 2) sweep_tile_window = 1'b0;
      end

      // what waited at the end of a reset is taken within six aclk and five clk_noc cycles
      if (sweep_deadline_on) begin
        if (req.aw_valid && rsp.aw_ready) sweep_pend_aw = 1'b0;
        if (req.w_valid && rsp.w_ready) sweep_pend_w = 1'b0;
        if (req.ar_valid && rsp.ar_ready) sweep_pend_ar = 1'b0;
        if ($time > sweep_deadline) begin
          if (sweep_pend_aw || sweep_pend_w || sweep_pend_ar) begin
            sweep_fail("not accepted after a reset", $sformatf(
                       {"AW %b W %b AR %b waiting since the reset ended still not accepted ",
                        "%0d ps after it"},
                       sweep_pend_aw, sweep_pend_w, sweep_pend_ar, $time - sweep_end_at));
          end
          sweep_deadline_on = 1'b0;
        end
      end
    end
  end

  // TT messages from the NoC side, head and payload
  always @(negedge clk) begin
    if (!sweep_tt_on) begin
      sweep_tt_open = 1'b0;
    end else if (out_flit.valid && out_flit.cls) begin
      if (out_flit.head) begin
        sweep_tt_cur.head = out_flit.data;
        sweep_tt_cur.payload = {};
        sweep_tt_open = 1'b1;
      end else if (out_flit.tail) begin
        if (sweep_tt_open) sweep_tt_seen.push_back(sweep_tt_cur);
        sweep_tt_open = 1'b0;
      end else begin
        sweep_tt_cur.payload.push_back(out_flit.data);
      end
    end
  end

  function automatic sweep_txn sweep_new(input bit write, input int unsigned id,
                                         input logic [15:0] addr, input int unsigned len,
                                         input logic [1:0] burst, input string name);
    sweep_txn t;
    t = new;
    t.write = write;
    t.id = 4'(id);
    t.addr = addr;
    t.len = 8'(len);
    t.burst = burst;
    t.name = name;
    t.accepted = 1'b0;
    t.addr_at = 0;
    t.wbeats = 0;
    t.wbeat_at = 0;
    t.wlast_at = 0;
    t.done = 1'b0;
    t.lost = 1'b0;
    t.resp_at = 0;
    t.bresp = '0;
    sweep_txns.push_back(t);
    return t;
  endfunction

  // a write of its own beats; from beat pause_at on, the beats wait for sweep_resume
  task automatic sweep_drive_write(input sweep_txn t, input int unsigned pause_at);
    @(negedge aclk);
    sweep_aw_cur = t;
    req.aw_valid <= 1'b1;
    req.aw <= '{id: t.id, addr: t.addr, len: t.len, size: 3'd3, burst: t.burst};
    do @(negedge aclk); while (!aw_hs);
    req.aw_valid <= 1'b0;
    for (int i = 0; i <= int'(t.len); i++) begin
      if (i == int'(pause_at)) begin
        req.w_valid <= 1'b0;
        while (!sweep_resume) @(negedge aclk);
      end
      req.w_valid <= 1'b1;
      req.w_data  <= t.wdata[i];
      req.w_strb  <= 8'hFF;
      req.w_last  <= i == int'(t.len);
      sweep_beat_of[t.wdata[i]] = $sformatf("beat %0d of %s in %s", i, t.name, sweep_case);
      do @(negedge aclk); while (!w_hs);
    end
    req.w_valid <= 1'b0;
  endtask

  task automatic sweep_drive_read(input sweep_txn t);
    @(negedge aclk);
    sweep_ar_cur = t;
    req.ar_valid <= 1'b1;
    req.ar <= '{id: t.id, addr: t.addr, len: t.len, size: 3'd3, burst: t.burst};
    do @(negedge aclk); while (!ar_hs);
    req.ar_valid <= 1'b0;
  endtask

  // every transaction answered or lost, or the cycle watchdog fails the test
  task automatic sweep_settle(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    forever begin
      string open;
      open = "";
      foreach (sweep_txns[i]) begin
        if (!sweep_txns[i].done && !sweep_txns[i].lost) begin
          open = {open, " ", sweep_txns[i].name};
        end
      end
      if (open == "") break;
      @(negedge clk);
      if (++waited > limit) fail({sweep_case, ": never answered:", open});
    end
  endtask

  function automatic sweep_txn sweep_tx_write(input int unsigned buffer, input int unsigned id,
                                              input word_t data[8], input string name);
    sweep_txn t;
    t = sweep_new(1'b1, id, 16'(buffer * 64), 7, AxiBurstIncr, name);
    for (int i = 0; i < 8; i++) t.wdata.push_back(data[i]);
    return t;
  endfunction

  // one TX buffer published from the tile port, outside any reset
  task automatic sweep_publish(input int unsigned buffer, input word_t data[8]);
    sweep_txn t;
    t = sweep_tx_write(buffer, rnd(16), data, "publish");
    sweep_drive_write(t, 99);
    sweep_settle(2000);
    if (t.bresp != AxiRespOkay) begin
      sweep_fail("publish", $sformatf("BRESP %0d publishing TX buffer %0d", t.bresp, buffer));
    end
    for (int i = 0; i < 8; i++) sweep_known[buffer][i] = data[i];
  endtask

  task automatic sweep_tile_clock(input int unsigned period, input int unsigned phase);
    acl_half  = period / 2;
    acl_phase = phase;
    acl_align = period % (2 * NocHalf) == 0 || (2 * NocHalf) % period == 0;
    repeat (4) @(posedge aclk);
  endtask

  // the transactions of one NoC reset against the rules of the specification
  task automatic sweep_noc_judge();
    time fall;
    time done_at;
    fall = sweep_fall_at;
    done_at = sweep_end_at;
    foreach (sweep_txns[i]) begin
      sweep_txn t;
      t = sweep_txns[i];
      if (t.write) begin
        logic [1:0] want;
        bit either;
        either = 1'b0;
        if (t.addr_at > done_at) want = AxiRespOkay;
        else if (t.wlast_at > fall) want = AxiRespSlverr;
        else if (t.resp_at < fall) want = AxiRespOkay;
        else begin
          want   = AxiRespOkay;
          either = 1'b1;
        end
        if (t.bresp != want && !(either && t.bresp == AxiRespSlverr)) begin
          sweep_fail("BRESP", $sformatf(
                     {"%s: BRESP %0d, expected %0d (AW at %0t, last W at %0t, B at %0t, ",
                      "reset %0t to %0t)"},
                     t.name, t.bresp, want, t.addr_at, t.wlast_at, t.resp_at, fall, done_at));
        end
        if (t.addr_at < fall && t.wlast_at > fall) sweep_state_beats++;
        if (t.wlast_at < fall && t.resp_at > fall) begin
          sweep_state_b++;
          if (t.bresp == AxiRespOkay) sweep_b_okay_across++;
        end
        if (t.bresp == AxiRespSlverr) sweep_b_slverr++;
      end else begin
        bit cut;
        cut = 1'b0;
        if (t.addr_at < fall && t.resp_at > fall) sweep_state_r++;
        foreach (t.rdata[b]) begin
          bit normal;
          bit error;
          bit ok;
          normal = t.rresp[b] == AxiRespOkay && t.rdata[b] == t.rexpect[b];
          error  = t.rresp[b] == AxiRespSlverr && t.rdata[b] == '0;
          if (t.addr_at > done_at) ok = normal;
          else if (t.addr_at > fall) ok = error;
          else if (t.rbeat_at[b] < fall) ok = normal;
          else ok = cut ? error : normal || error;
          if (!ok) begin
            sweep_fail("R beat", $sformatf(
                       {"%s beat %0d: resp %0d data %h, expected %s%h (AR at %0t, beat at %0t, ",
                        "reset %0t to %0t)"},
                       t.name, b, t.rresp[b], t.rdata[b],
                       (t.addr_at > fall && t.addr_at < done_at) ? "SLVERR and zero, not " :
                       (t.rbeat_at[b] > fall) ?
                           "SLVERR and zero from here on or OKAY and " : "OKAY and ",
                       t.rexpect[b], t.addr_at, t.rbeat_at[b], fall, done_at));
          end
          if (t.rbeat_at[b] > fall && normal) sweep_r_okay_across++;
          if (error) sweep_r_slverr++;
          cut |= error;
        end
      end
    end
  endtask

  // mode 0: W1's last beat just taken, mode 1: W2 with three beats owed, mode 2: R2's AR just
  // taken, mode 3: R1 and B held by RREADY and BREADY low
  task automatic sweep_noc_trial(input int unsigned period, input int unsigned mode,
                                 input int unsigned offset);
    word_t    k0[8];
    word_t    k1[8];
    word_t    data[8];
    sweep_txn r1;
    sweep_txn r2;
    sweep_txn r3;
    sweep_txn w1;
    sweep_txn w2;
    sweep_txn w4;
    sweep_txn r4;
    time      anchor;
    time      target;
    int unsigned word;
    int unsigned rx;
    string    names[4];
    names = '{"last W beat taken", "W beats owed", "AR taken", "R and B held"};
    sweep_case = $sformatf("NoC reset sweep, aclk %0d ps, %s, %0d ps from an aclk edge", period,
                           names[mode], int'(offset) - 1);
    if ($test$plusargs("TRACE")) $display("cycle %0d: %s", cyc, sweep_case);
    sweep_ready_set = 1'b0;
    ready_bias = 20;

    // TX buffers 0 and 1 hold known copies for the reads
    for (int i = 0; i < 8; i++) begin
      k0[i] = {$urandom, $urandom};
      k1[i] = {$urandom, $urandom};
    end
    sweep_publish(0, k0);
    sweep_publish(1, k1);
    sweep_txns = {};
    sweep_resume = 1'b0;
    sweep_fall_at = SweepNever;
    sweep_end_at = SweepNever;
    sweep_rise_edges = 0;
    sweep_w_first = 0;
    sweep_ar_first = 0;
    sweep_aw_first = 0;

    word = rnd(8);
    r1 = sweep_new(1'b0, 1, 16'(word * 8), 15, AxiBurstFixed, "R1 (FIXED, 16 beats)");
    for (int i = 0; i < 16; i++) r1.rexpect.push_back(k0[word]);
    r2 = sweep_new(1'b0, 2, 16'h0040, 7, AxiBurstIncr, "R2 (INCR, 8 beats)");
    for (int i = 0; i < 8; i++) r2.rexpect.push_back(k1[i]);
    for (int i = 0; i < 8; i++) data[i] = {$urandom, $urandom};
    w1 = sweep_tx_write(2, 3, data, "W1 (TX buffer 2)");
    for (int i = 0; i < 8; i++) data[i] = {$urandom, $urandom};
    w2 = sweep_tx_write(3, 4, data, "W2 (TX buffer 3)");
    rx = rnd(16);
    r3 = sweep_new(1'b0, 5, 16'h0800 + 16'(rx * 128) + 16'h40, 1, AxiBurstIncr,
                   "R3 (RX status, AR during the reset)");
    r3.rexpect.push_back('0);
    r3.rexpect.push_back('0);
    if (mode == 2 || mode == 3) begin
      sweep_ready_set = 1'b1;
      sweep_bready = mode == 2;
      sweep_rready = mode == 2;
    end else begin
      ready_bias = 50;
    end

    fork
      begin
        sweep_drive_read(r1);
        if (mode == 2) while (w1.wlast_at == 0) @(negedge aclk);
        sweep_drive_read(r2);
      end
      begin
        sweep_drive_write(w1, 99);
        sweep_drive_write(w2, (mode == 1) ? 2 : 0);
      end
    join_none

    // the reset falls at the offset from the first aclk rising edge after the state is reached
    forever begin
      @(negedge aclk);
      if (mode == 0 && w1.wlast_at != 0) begin
        anchor = w1.wlast_at;
        break;
      end
      if (mode == 1 && w2.wbeats == 2) begin
        anchor = w2.wbeat_at;
        break;
      end
      if (mode == 2 && r2.accepted) begin
        anchor = r2.addr_at;
        break;
      end
      if (mode == 3 && sweep_r_stall >= 3 && w1.wlast_at != 0) begin
        anchor = aclk_rise_at;
        break;
      end
    end
    target = anchor + period + offset - 1;
    while (target <= $time) target += period;
    #(target - $time);
    rst_n = 1'b0;
    sweep_fall_at = $time;
    noc_reset_models();
    sweep_edges_fall = 0;
    sweep_edges_end = 0;
    sweep_slverr_seen = 1'b0;
    sweep_noc_window = 1'b1;
    if (rsp.r_valid && !req.r_ready) sweep_state_stall++;

    // the owed beats and a new read wait at the port through the reset
    #(4 * period);
    sweep_resume = 1'b1;
    sweep_ready_set = 1'b0;
    ready_bias = 40;
    fork
      sweep_drive_read(r3);
    join_none
    #(2 * period + 6 * NocHalf);
    // rst_n is the NI's own reset input, already released inside the block
    rst_n = 1'b1;
    sweep_end_at = $time;
    sweep_deadline = $time + 5 * 2 * NocHalf + 6 * period;
    @(posedge clk);
    @(posedge clk);
    sweep_pend_aw = req.aw_valid;
    sweep_pend_w = req.w_valid;
    sweep_pend_ar = req.ar_valid;
    sweep_deadline_on = 1'b1;
    sweep_settle(4000);
    wait fork;
    sweep_noc_judge();
    sweep_txns = {};
    if (sweep_w_first != 0) sweep_first_hist[0][(sweep_w_first > 7) ? 7 : sweep_w_first - 1]++;
    if (sweep_ar_first != 0) sweep_first_hist[1][(sweep_ar_first > 7) ? 7 : sweep_ar_first - 1]++;
    if (sweep_aw_first != 0) sweep_first_hist[2][(sweep_aw_first > 7) ? 7 : sweep_aw_first - 1]++;

    // served normally after the reset
    for (int i = 0; i < 8; i++) data[i] = {$urandom, $urandom};
    w4 = sweep_tx_write(4, 6, data, "W4 (after the reset)");
    sweep_drive_write(w4, 99);
    sweep_settle(2000);
    r4 = sweep_new(1'b0, 7, 16'h0100, 7, AxiBurstIncr, "R4 (after the reset)");
    for (int i = 0; i < 8; i++) r4.rexpect.push_back(data[i]);
    sweep_drive_read(r4);
    sweep_settle(2000);
    sweep_noc_judge();
    sweep_noc_window = 1'b0;
    sweep_deadline_on = 1'b0;
    sweep_noc_trials++;
  endtask

  // one TT message of eight words from a TX buffer, fired from the NoC side
  task automatic sweep_fire(input int unsigned port, input word_t first[8], input word_t second[8],
                            input bit either, input string what);
    tt_expect_t e;
    longint unsigned at;
    pair_tick();
    pair_fire(port, 8, 1'b0, 1'b0, 1'b1, 1'b0, at);
    e.instant  = at;
    e.head     = '0;
    e.startup  = 1'b0;
    e.port     = port;
    e.words    = 8;
    e.word0    = '0;
    e.word1    = '0;
    e.unknown  = 1'b1;
    e.copies   = {};
    e.internal = {};
    tt_expect.push_back(e);
    sweep_tt_wants.push_back(
        '{port: port, first: first, second: second, either: either, what: what});
    pair_tick();
    repeat (11) @(negedge clk);
  endtask

  task automatic sweep_tt_check();
    int unsigned waited;
    waited = 0;
    while (sweep_tt_seen.size() < sweep_tt_wants.size()) begin
      @(negedge clk);
      if (++waited > 200) fail({sweep_case, ": TT messages fired from TX buffers never sent"});
    end
    foreach (sweep_tt_wants[i]) begin
      sweep_tt_want_t w;
      ppn_head_t h;
      bit first;
      bit second;
      w = sweep_tt_wants[i];
      h = ppn_head_t'(sweep_tt_seen[i].head);
      first = sweep_tt_seen[i].payload.size() == 8;
      second = first;
      for (int k = 0; k < 8 && first; k++) begin
        if (sweep_tt_seen[i].payload[k] != w.first[k]) first = 1'b0;
      end
      for (int k = 0; k < 8 && second; k++) begin
        if (sweep_tt_seen[i].payload[k] != w.second[k]) second = 1'b0;
      end
      if (h.port != 5'(w.port)) begin
        sweep_fail("TT port", $sformatf("TT message of port %0d where port %0d was fired", h.port,
                                        w.port));
      end else if (!(first || (w.either && second))) begin
        string words;
        words = "";
        foreach (sweep_tt_seen[i].payload[k]) begin
          words = {words, $sformatf(" %h", sweep_tt_seen[i].payload[k])};
          if (k < 8 && sweep_tt_seen[i].payload[k] == w.first[k]) words = {words, " (unchanged)"};
          if (k < 8 && w.either && sweep_tt_seen[i].payload[k] == w.second[k]) begin
            words = {words, " (cut-off burst)"};
          end
          if (sweep_beat_of.exists(sweep_tt_seen[i].payload[k])) begin
            words = {words, " (", sweep_beat_of[sweep_tt_seen[i].payload[k]], ")"};
          end
        end
        sweep_fail("TX buffer changed",
                   $sformatf("TX buffer %0d (%s) sent%s", w.port, w.what, words));
      end
      if (w.either && second && !first) sweep_tx_cut_published++;
      if (w.either && first && !second) sweep_tx_cut_dropped++;
      sweep_tt_checked++;
    end
    sweep_tt_wants = {};
    sweep_tt_seen = {};
  endtask

  // mode 0: W1's last beat just taken, mode 1: a TX burst to another buffer with three beats
  // taken, mode 2: a BE_TX burst part written
  task automatic sweep_tile_trial(input int unsigned period, input int unsigned mode,
                                  input int unsigned offset, input int unsigned x);
    word_t       n1[8];
    word_t       n2[8];
    word_t       data[8];
    word_t       beats[$];
    sweep_txn    w0;
    sweep_txn    w1;
    sweep_txn    w2;
    sweep_txn    wz;
    be_packet_t  p;
    int unsigned y;
    int unsigned words;
    int unsigned pause;
    int unsigned drops_before;
    int unsigned missing;
    int unsigned got_count;
    int unsigned waited;
    bit          got;
    bit          w1_done;
    bit          met;
    int unsigned rejects_before;
    time         anchor;
    time         edge_at;
    time         fall;
    string       names[3];
    names = '{"last TX beat taken", "TX burst cut", "BE_TX burst cut"};
    sweep_case = $sformatf("tile reset sweep, aclk %0d ps, %s, %0d ps from a clk_noc edge",
                           period, names[mode], int'(offset) - 1);
    if ($test$plusargs("TRACE")) $display("cycle %0d: %s", cyc, sweep_case);
    y = (x + 7) % 16;
    sweep_txns = {};
    sweep_resume = 1'b0;
    sweep_mon = 1'b1;
    sweep_on = 1'b1;
    sweep_ready_set = 1'b0;
    ready_bias = 30;
    be_rx_sent = {};
    be_missing_flits = 0;
    drops_before = be_drop_count;
    rejects_before = be_reject_count;
    met = 1'b0;

    // a packet in the receive queue before the reset, and four more that meet it
    be_arrivals.push_back(make_be_arrival(1 + rnd(8), rnd(2), 1'b0));
    wait_noc(40);

    // a whole BE_TX packet, a TX burst to buffer x, then the burst the reset cuts
    words = 1 + rnd(8);
    p.dst = (Tile + 1 + rnd(15)) % 16;
    p.vc = rnd(2);
    p.payload = {};
    p.maybe = 1'b1;
    beats = {word_t'({words[3:0], 3'd0, p.vc[0], p.dst[3:0]})};
    for (int i = 0; i < int'(words); i++) begin
      p.payload.push_back({$urandom, $urandom});
      beats.push_back(p.payload[i]);
    end
    be_tx_expect.push_back(p);
    w0 = sweep_new(1'b1, 1, 16'h1000, words, AxiBurstIncr, "W0 (BE_TX)");
    w0.wdata = beats;
    for (int i = 0; i < 8; i++) n1[i] = {$urandom, $urandom};
    w1 = sweep_tx_write(x, 2, n1, $sformatf("W1 (TX buffer %0d)", x));
    if (mode == 1) begin
      for (int i = 0; i < 8; i++) data[i] = {$urandom, $urandom};
      w2 = sweep_tx_write(y, 3, data, $sformatf("W2 (TX buffer %0d)", y));
      pause = 3;
    end else begin
      words = 1 + rnd(8);
      w2 = sweep_new(1'b1, 3, 16'h1000, words, AxiBurstIncr, "W2 (BE_TX, cut)");
      w2.wdata = {word_t'({words[3:0], 3'd0, 1'(rnd(2)), 4'((Tile + 1 + rnd(15)) % 16)})};
      for (int i = 0; i < int'(words); i++) w2.wdata.push_back({$urandom, $urandom});
      pause = 1 + rnd(words);
    end

    fork
      begin
        sweep_drive_write(w0, 99);
        sweep_drive_write(w1, 99);
        sweep_drive_write(w2, pause);
      end
    join_none
    forever begin
      @(negedge aclk);
      if (w1.wbeats >= 4 && !met) begin
        met = 1'b1;
        for (int i = 0; i < 4; i++) begin
          be_arrivals.push_back(make_be_arrival(1 + rnd(8), rnd(2), 1'b0));
        end
      end
      if (mode == 0 && w1.wlast_at != 0) begin
        anchor = w1.wlast_at;
        break;
      end
      if (mode != 0 && w2.wbeats == pause) begin
        anchor = w2.wbeat_at;
        break;
      end
    end

    // aresetn falls at the offset from the next clk_noc rising edge
    edge_at = (($time + 1) / (2 * NocHalf) + 1) * (2 * NocHalf) + NocHalf;
    if (edge_at <= $time + 1) edge_at += 2 * NocHalf;
    if (edge_at > $time + 2 * NocHalf + 1) edge_at -= 2 * NocHalf;
    #(edge_at + offset - 1 - $time);
    aresetn = 1'b0;
    req = '0;
    fall = $time;
    disable fork;
    foreach (sweep_txns[i]) if (!sweep_txns[i].done) sweep_txns[i].lost = 1'b1;
    sweep_aw_cur = null;
    sweep_ar_cur = null;
    sweep_w_owed = {};
    if (w0.done && w0.bresp != AxiRespOkay) sweep_fail("BRESP", "W0 (BE_TX) answered an error");
    if (w0.done) begin
      foreach (be_tx_expect[i]) begin
        if (be_tx_expect[i].payload[0] == p.payload[0]) be_tx_expect[i].maybe = 1'b0;
      end
    end
    if (w1.done && w1.bresp != AxiRespOkay) sweep_fail("BRESP", "W1 answered with an error");
    w1_done = w1.done;

    // the injector still sends the published copies while the executor is in reset
    sweep_tt_on = 1'b1;
    repeat (4) @(posedge clk);
    if (w1_done) sweep_fire(x, n1, n1, 1'b0, "during the reset, burst answered before it");
    else sweep_fire(x, sweep_known[x], n1, 1'b1, "during the reset, cut-off burst or copy before");
    sweep_fire(y, sweep_known[y], sweep_known[y], 1'b0, "during the reset");
    sweep_fire((x + 3) % 16, sweep_known[(x+3)%16], sweep_known[(x+3)%16], 1'b0,
               "during the reset");
    sweep_tt_check();
    while ($time < fall + 8 * period) @(negedge clk);
    @(negedge aclk);
    #(3);
    aresetn = 1'b1;
    sweep_edges_rise = 0;
    sweep_tile_window = 1'b1;

    // a new burst to buffer x from the first cycle after the release
    for (int i = 0; i < 8; i++) n2[i] = {$urandom, $urandom};
    wz = sweep_tx_write(x, 4, n2, $sformatf("W3 (TX buffer %0d, after the reset)", x));
    fork
      sweep_drive_write(wz, 99);
    join_none
    @(posedge aclk);
    @(posedge aclk);
    sweep_end_at = $time;
    sweep_deadline = $time + 5 * 2 * NocHalf + 6 * period;
    sweep_pend_aw = req.aw_valid;
    sweep_pend_w = 1'b0;
    sweep_pend_ar = 1'b0;
    sweep_deadline_on = 1'b1;
    if (!req.aw_valid) begin
      sweep_fail("master", "the first burst after the reset was not waiting at its end");
    end
    sweep_settle(2000);
    wait fork;
    if (wz.bresp != AxiRespOkay) begin
      sweep_fail("BRESP", $sformatf("W3 after the reset answered %0d", wz.bresp));
    end
    while (sweep_deadline_on) @(negedge clk);
    repeat (2) @(negedge aclk);
    sweep_mon = 1'b0;
    sweep_on = 1'b0;

    // every TX buffer from the NoC side: the burst after the reset in x, all others unchanged
    for (int b = 0; b < 16; b++) begin
      if (b == int'(x)) sweep_fire(b, n2, n2, 1'b0, "after the reset");
      else sweep_fire(b, sweep_known[b], sweep_known[b], 1'b0, "after the reset");
    end
    sweep_tt_check();
    sweep_tt_on = 1'b0;
    for (int i = 0; i < 8; i++) sweep_known[x][i] = n2[i];

    // BE arrivals around the reset: kept in order, or dropped and counted flit by flit
    waited = 0;
    while (be_arrivals.size() != 0 || be_driving) begin
      @(negedge clk);
      if (++waited > 3000) fail({sweep_case, ": BE arrivals stopped (cycle watchdog)"});
    end
    wait_noc(40);
    got_count = 0;
    do begin
      be_read_check(got);
      if (got) got_count++;
    end while (got);
    missing = be_missing_flits;
    foreach (be_rx_sent[i]) missing += be_rx_sent[i].payload.size() + 2;
    // a lost packet counts once in BE_REJECTS or by its flits in BE_DROPS
    if (be_reject_count == rejects_before ? missing != be_drop_count - drops_before :
        missing <= be_drop_count - drops_before) begin
      sweep_fail("BE drops",
                 $sformatf("%0d BE flits of packets lost, %0d flits counted as dropped, %0d rejects",
                           missing, be_drop_count - drops_before,
                           be_reject_count - rejects_before));
    end
    sweep_be_kept += got_count;
    sweep_be_dropped += be_drop_count - drops_before;

    // after the reset every BE packet arrives and is credited
    be_rx_sent = {};
    be_missing_flits = 0;
    for (int i = 0; i < 3; i++) be_arrivals.push_back(make_be_arrival(1 + rnd(8), rnd(2), 1'b0));
    waited = 0;
    while (be_arrivals.size() != 0 || be_driving) begin
      @(negedge clk);
      if (++waited > 3000) fail({sweep_case, ": BE arrivals after the reset stopped (watchdog)"});
    end
    wait_noc(40);
    got_count = 0;
    do begin
      be_read_check(got);
      if (got) got_count++;
    end while (got);
    if (got_count != 3 || be_missing_flits != 0 || be_rx_sent.size() != 0) begin
      sweep_fail("BE after the reset",
                 $sformatf("%0d of 3 BE packets sent after the reset received", got_count));
    end
    if (in_credits[0] != Cfg.vc_depth || in_credits[1] != Cfg.vc_depth) begin
      sweep_fail("BE credits",
                 $sformatf("ejection link credits %0d and %0d after the reset, %0d each expected",
                           in_credits[0], in_credits[1], Cfg.vc_depth));
    end
    be_rx_sent = {};

    // and the send queue still sends
    begin
      word_t d[$];
      logic [7:0] s[$];
      words = 1 + rnd(8);
      p.dst = (Tile + 1 + rnd(15)) % 16;
      p.vc = rnd(2);
      p.payload = {};
      p.maybe = 1'b1;
      d = {word_t'({words[3:0], 3'd0, p.vc[0], p.dst[3:0]})};
      s = {8'hFF};
      for (int i = 0; i < int'(words); i++) begin
        p.payload.push_back({$urandom, $urandom});
        d.push_back(p.payload[i]);
        s.push_back(8'hFF);
      end
      be_tx_expect.push_back(p);
      axi_write('{addr: 16'h1000, len: 8'(words), size: 3, burst: AxiBurstIncr, id: 4'(rnd(16))},
                d, s, AxiRespOkay, WrBe, 0, 0);
      drain_writes();
    end
    waited = 0;
    while (be_tx_expect.size() != 0) begin
      @(negedge clk);
      if (++waited > 2000) fail({sweep_case, ": BE packet after the reset never sent (watchdog)"});
    end
    sweep_tile_trials++;
  endtask

  task automatic phase_reset_sweep();
    int unsigned periods[4];
    int unsigned offsets[5];
    int unsigned half_before;
    int unsigned bias_before;
    time         started;
    started = $time;
    half_before = acl_half;
    bias_before = ready_bias;
    drain_writes();
    sched_on = 1'b0;
    wait_noc(100);
    if (tt_expect.size() != 0) fail("scheduled messages never sent before the reset sweep");
    sweep_failures = 0;
    sweep_noc_trials = 0;
    sweep_tile_trials = 0;
    sweep_state_beats = 0;
    sweep_state_b = 0;
    sweep_state_r = 0;
    sweep_state_stall = 0;
    sweep_b_okay_across = 0;
    sweep_b_slverr = 0;
    sweep_r_okay_across = 0;
    sweep_r_slverr = 0;
    sweep_responses = 0;
    sweep_tt_checked = 0;
    sweep_tx_cut_published = 0;
    sweep_tx_cut_dropped = 0;
    sweep_be_dropped = 0;
    sweep_be_kept = 0;
    sweep_first_hist = '{default: 0};
    sweep_slverr_hist = '{default: 0};
    sweep_aw_cur = null;
    sweep_ar_cur = null;
    sweep_w_owed = {};
    sweep_mon = 1'b1;
    sweep_on = 1'b1;

    // NoC resets: aclk at the NoC clock, half and a third of it, and 1/1.57 of it
    periods = '{2 * NocHalf, 4 * NocHalf, 6 * NocHalf, 4710};
    foreach (periods[r]) begin
      sweep_tile_clock(periods[r], 1100);
      offsets = '{0, 2, periods[r] / 4, periods[r] / 2 + 4, 3 * periods[r] / 4};
      for (int mode = 0; mode < 4; mode++) begin
        foreach (offsets[o]) sweep_noc_trial(periods[r], mode, offsets[o]);
      end
    end
    repeat (2) @(negedge aclk);
    sweep_mon = 1'b0;
    sweep_on = 1'b0;
    sweep_ready_set = 1'b0;
    load_routes();
    $display(
        "tb_ni: NoC reset sweep, %0d resets: at the reset %0d writes owed beats, %0d awaited B, %0d reads owed R beats, %0d R beats were held",
        sweep_noc_trials, sweep_state_beats, sweep_state_b, sweep_state_r, sweep_state_stall);
    $display(
        "tb_ni: NoC reset sweep: %0d responses, %0d B and %0d R beats OKAY across the reset, %0d B and %0d R beats SLVERR",
        sweep_responses, sweep_b_okay_across, sweep_r_okay_across, sweep_b_slverr, sweep_r_slverr);
    begin
      string counts;
      counts = "";
      for (int k = 0; k < 8; k++) counts = {counts, $sformatf(" %0d", sweep_slverr_hist[k])};
      $display("tb_ni: NoC reset sweep: first SLVERR shown after aclk edge 0 to 6 and later of the fall:%s",
               counts);
    end
    for (int c = 0; c < 3; c++) begin
      string counts;
      counts = "";
      for (int k = 0; k < 8; k++) counts = {counts, $sformatf(" %0d", sweep_first_hist[c][k])};
      $display("tb_ni: NoC reset sweep: %s first high after aclk edge 0 to 6 and later of the reset's end:%s",
               (c == 0) ? "WREADY" : (c == 1) ? "ARREADY" : "AWREADY", counts);
    end

    // tile resets, TX buffers and BE queues seen from the NoC side
    sweep_mon = 1'b1;
    sweep_on = 1'b1;
    for (int b = 0; b < 16; b++) begin
      word_t data[8];
      for (int i = 0; i < 8; i++) data[i] = {$urandom, $urandom};
      sweep_txns = {};
      sweep_publish(b, data);
    end
    periods[0] = 2 * NocHalf;
    periods[1] = 4710;
    offsets = '{0, 2, NocHalf / 2, NocHalf + 4, 3 * NocHalf / 2};
    for (int r = 0; r < 2; r++) begin
      sweep_tile_clock(periods[r], 1100);
      for (int mode = 0; mode < 3; mode++) begin
        foreach (offsets[o]) sweep_tile_trial(periods[r], mode, offsets[o], sweep_tile_trials % 16);
      end
    end
    repeat (2) @(negedge aclk);
    sweep_mon = 1'b0;
    sweep_on = 1'b0;
    $display(
        "tb_ni: tile reset sweep, %0d resets: %0d TT messages compared, cut-off bursts published %0d and not %0d times, %0d BE packets received and %0d flits dropped",
        sweep_tile_trials, sweep_tt_checked, sweep_tx_cut_published, sweep_tx_cut_dropped,
        sweep_be_kept, sweep_be_dropped);

    // the TX model takes the copies the sweep left
    for (int b = 0; b < 16; b++) begin
      tx_copy_t copy;
      for (int i = 0; i < 8; i++) copy.data[i] = sweep_known[b][i];
      copy.defined = '1;
      copy.definite = 1'b1;
      copy.tag = ++tx_tag;
      tx_copies[b] = {copy};
      tx_unknown[b] = 1'b0;
    end
    acl_half = half_before;
    repeat (4) @(posedge aclk);
    ready_bias = bias_before;
    sched_on = 1'b1;
    $display("tb_ni: reset sweeps took %0d ns of simulated time", ($time - started) / 1000);
    if (sweep_state_beats < 10 || sweep_state_b < 10 || sweep_state_r < 10 ||
        sweep_state_stall < 10) begin
      sweep_fail("coverage", "too few resets hit a transaction in each state");
    end
    foreach (sweep_kinds[kind]) begin
      $display("tb_ni: reset sweep failures: %0d %s", sweep_kinds[kind], kind);
    end
    if (sweep_failures != 0) fail($sformatf("reset sweep: %0d checks failed", sweep_failures));
  endtask

  initial begin
    // resets fall after time zero so that every asynchronous reset sees its edge
    rst_n   = 1'b1;
    aresetn = 1'b1;
    #1;
    rst_n = 1'b0;
    aresetn = 1'b0;
    live = 1'b1;
    req = '0;
    cfg_req = '0;
    inj_cmd = '0;
    sync_cmd = '0;
    in_flit = FlitIdle;
    out_credit = '0;
    tile_status = '0;
    tt_enable = 1'b1;
    be_stall_limit = 16'(Cfg.be_stall_limit);
    cyc = 0;
    noc_epoch = 0;
    failures = 0;
    sched_on = 1'b0;
    sched_sync_only = 1'b0;
    drive_on = 1'b0;
    rate_on = 1'b0;
    be_rate_streams = 0;
    ready_bias = 30;
    next_instant = 0;
    time_origin = '0;
    now_jump = 1'b0;
    now_jump_to = '0;
    events_model = '0;
    events_seq = 0;
    events_changes = 0;
    events_checked = 0;
    strict_responses = 1'b0;
    strict_checked = 0;
    irq_checked = 0;
    window_reads = 0;
    whole_reads = '{0, 0, 0};
    whole_across = '{0, 0, 0};
    whole_split = 0;
    rx_vetoed = 0;
    pair_rounds = 0;
    pair_reads = 0;
    gap_messages = 0;
    history_on = 1'b0;
    status_churn = 1'b0;
    tx_tag = 0;
    report_load = 1'b0;
    decision_load = 1'b0;
    report_hold_until = 0;
    rx_class = '0;
    pair_cmd = '0;
    pair_on = 1'b0;
    class_any = 1'b0;
    rx_withheld = 0;
    for (int b = 0; b < 16; b++) tx_unknown[b] = 1'b1;
    sweep_on = 1'b0;
    sweep_mon = 1'b0;
    sweep_ready_set = 1'b0;
    sweep_tt_on = 1'b0;
    sweep_noc_window = 1'b0;
    sweep_tile_window = 1'b0;
    sweep_deadline_on = 1'b0;
    #(20 * NocHalf + 700);
    rst_n = 1'b1;
    #(15 * NocHalf + 333);
    aresetn = 1'b1;
    load_routes();
    drive_on = 1'b1;
    sched_on = 1'b1;

    // first access right after the tile reset ends
    first_access_write();
    expect_reg(16'h1200, '0, "EVENTS after reset");
    expect_reg(16'h1208, '0, "IRQ_STATUS after reset");
    expect_reg(16'h1210, '0, "IRQ_ENABLE after reset");

    phase_tx(400, 1'b1);
    $display("tb_ni: TX phase done, %0d messages sent, %0d payloads and %0d reads checked",
             tt_sent, tt_payload_checked, tx_reads_checked);
    phase_tx(150, 1'b0);
    phase_tx_pairs(120);
    phase_errors();
    phase_registers();
    phase_events(20);
    phase_irq();
    phase_status_reads(60);
    phase_idle();
    $display(
        "tb_ni: register phases done, %0d EVENTS changes, %0d EVENTS responses, %0d irq_o checks, %0d window reads",
        events_changes, events_checked, irq_checked, window_reads);
    phase_rx(400);
    phase_atomic(200);
    phase_whole_reads(600);
    $display(
        "tb_ni: whole RX reads (replaced before the last beat), WRAP %0d (%0d, %0d above the boundary), INCR %0d (%0d), FIXED %0d (%0d)",
        whole_reads[0], whole_across[0], whole_split, whole_reads[1], whole_across[1],
        whole_reads[2], whole_across[2]);
    if (whole_split < 10 || whole_across[1] < 10 || whole_across[2] < 10) begin
      fail("too few RX reads of a message replaced during the read");
    end
    phase_pairs(24);
    phase_pair_reads(400);
    $display("tb_ni: %0d pairs checked copy by copy, %0d whole reads during pairs, %0d copies vetoed",
             pair_rounds, pair_reads, rx_vetoed);
    if (pair_rounds != 48 || rx_vetoed < 100) fail("too few copies of pairs were checked");
    phase_sinks(150);
    $display("tb_ni: RX phases done, %0d publications, %0d syncs handed over", rx_publish_count,
             sync_rx_count);
    $display("tb_ni: %0d complete messages withheld for their monitor class", rx_withheld);
    phase_tt_gap(40);
    $display("tb_ni: %0d messages with a missing flit, none published", gap_messages);
    phase_be(120);
    phase_be_stall();
    for (int i = 0; i < 4; i++) phase_be_other_vc();
    for (int w = 1; w <= 8; w++) begin
      phase_be_rate(w, 1'b0);
      phase_be_rate(w, 1'b1);
    end
    $display("tb_ni: BE phases done, %0d sent, %0d received, %0d flits dropped", be_tx_seen,
             be_rx_read, be_drop_count);
    phase_tile_reset();
    phase_pop_heads();
    phase_noc_reset();
    noc_reset_first_access();
    noc_reset_outstanding();
    phase_reg_resets();
    noc_reset_write_response();
    $display("tb_ni: register resets done, %0d responses checked strictly", strict_checked);
    phase_reset_sweep();
    phase_tx(40, 1'b1);
    phase_rx(40);
    wait_noc(200);
    sched_on = 1'b0;
    wait_noc(100);
    if (tt_expect.size() != 0) fail("scheduled messages never sent");
    $display(
        "tb_ni: %0d TT messages, %0d syncs sent, %0d publications, %0d B and %0d R bursts, %0d error cases, %0d SLVERR after NoC reset",
        tt_sent, sync_sent, rx_publish_count, b_checked, r_checked, errors_checked, reset_errors);
    $display("tb_ni: %0d arrival heads, ends %0d good, %0d bad CRC or length, %0d poisoned,",
             arrival_heads, ends_good, ends_bad_crc, ends_poisoned);
    $display("tb_ni: %0d for another destination, %0d cut", ends_wrong_dst, ends_cut);
    $display(
        "tb_ni: %0d reports and %0d decisions taken, %0d probes, %0d reports, %0d decisions sent",
        reports_rx, decisions_rx, internal_sent[0], internal_sent[1], internal_sent[2]);
    $display("tb_ni: tile_idle_o checked on %0d cycles, %0d rises, %0d falls", idle_checked,
             idle_rises, idle_falls);
    $display("tb_ni: %0d cycles compared with the NI without report collection", plain_checked);
    $display("tb_ni: irq_o timed on %0d tile clock cycles, %0d changes", irq_cycles_checked,
             irq_changes);
    if (tt_payload_checked < 50 || rx_publish_count < 100 || be_tx_seen < 10 || be_rx_read < 10 ||
        reset_errors == 0 || events_checked < 20 || irq_checked < 80 || window_reads < 60 ||
        gap_messages < 40 || strict_checked < 3 || rx_withheld < 20 || be_rate_streams != 16) begin
      fail("too little traffic was checked");
    end
    if (ends_good < 200 || ends_bad_crc < 10 || ends_poisoned < 10 || ends_wrong_dst < 10 ||
        ends_cut < 20 || reports_rx < 20 || decisions_rx < 20 || internal_sent[0] < 20 ||
        internal_sent[1] < 20 || internal_sent[2] < 20 || idle_rises < 20 || idle_falls < 20 ||
        idle_checked < 10000 || irq_changes < 20) begin
      fail("too few arrivals, internal messages, idle or interrupt changes were checked");
    end
    $display("PASS tb_ni");
    $finish;
  end

endmodule
