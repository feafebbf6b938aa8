module tb_guard;

  import ppn_pkg::*;

  localparam ppn_cfg_t Cfg = PpnDefaultCfg;
  localparam int unsigned NumDut = 2;
  localparam int unsigned Ids[NumDut] = '{0, 5};
  localparam int unsigned WatchdogCycles = 200_000;
  localparam int unsigned UsedModes = 4;
  localparam int unsigned VcDepth = Cfg.vc_depth;

  typedef enum int {
    TtIdle,
    TtPass,
    TtDrop
  } tt_state_e;

  typedef enum int {
    BeIdle,
    BeOpen,
    BeDrop
  } be_state_e;

  typedef struct {
    int unsigned start;
    int unsigned length;
  } window_t;

  typedef struct {
    tt_state_e tt;
    bit tt_sync;
    be_state_e be[NumVc];
    bit cut;
    bit fatal;
    int unsigned run;
    bit cycle_violation;
  } model_t;

  logic clk;
  logic rst_n;
  ppn_flit_t ni_flit[NumDut];
  ppn_credit_t ni_credit[NumDut];
  ppn_flit_t router_flit[NumDut];
  ppn_credit_t router_credit[NumDut];
  ppn_time_t time_now;
  logic running;
  logic [ModeW-1:0] mode;
  logic bank;
  logic fail_silent[NumDut];
  logic fence[NumDut];
  logic clear[NumDut];
  logic [3:0] cut_cycles;
  ppn_cfg_req_t cfg_req;
  ppn_cfg_rsp_t cfg_rsp[NumDut];
  logic cut_off[NumDut];
  logic violation[NumDut];
  logic ecc_corrected[NumDut];
  logic ecc_fatal[NumDut];

  for (genvar g = 0; g < NumDut; g++) begin : g_dut
    ppn_guard #(
        .Cfg   (Cfg),
        .TileId(Ids[g])
    ) u_guard (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .ni_flit_i      (ni_flit[g]),
        .ni_credit_o    (ni_credit[g]),
        .router_flit_o  (router_flit[g]),
        .router_credit_i(router_credit[g]),
        .time_i         (time_now),
        .running_i      (running),
        .mode_i         (mode),
        .bank_i         (bank),
        .fail_silent_i  (fail_silent[g]),
        .fence_i        (fence[g]),
        .clear_i        (clear[g]),
        .cut_cycles_i   (cut_cycles),
        .cfg_req_i      (cfg_req),
        .cfg_rsp_o      (cfg_rsp[g]),
        .cut_off_o      (cut_off[g]),
        .violation_o    (violation[g]),
        .ecc_corrected_o(ecc_corrected[g]),
        .ecc_fatal_o    (ecc_fatal[g])
    );
  end

  int unsigned seed;
  longint unsigned period;
  int unsigned checks;

  // window image per bank and mode, and where each mode starts in the ram
  window_t image[2][NumModes][$];
  int unsigned root[2][NumModes];
  int unsigned cycle_len;

  // time model
  bit tm_running;
  int unsigned tm_tick;
  longint unsigned tm_cycle;
  int unsigned cycle_mode;
  int unsigned cycle_bank;

  // reference model and its expectations for the next period
  model_t model[NumDut];
  ppn_flit_t expect_flit[NumDut];
  bit expect_violation[NumDut];
  bit expect_cut[NumDut];
  bit fatal_allowed;
  int fatal_mode;
  int forced_bank;
  bit req_clear[NumDut];
  bit req_fence[NumDut];
  bit fs_level[NumDut];
  logic [3:0] limit_level;
  ppn_cfg_req_t cfg_next;
  int unsigned acks_seen;
  ppn_cfg_rsp_t rsp_seen;
  bit no_new;
  bit be_hold[NumDut][NumVc];

  // traffic source, router side and statistics
  bit traffic[NumDut];
  bit legal_tt;
  bit be_on;
  int unsigned tt_left[NumDut];
  bit tt_sync_packet[NumDut];
  int unsigned be_left[NumDut][NumVc];
  int unsigned credits[NumDut][NumVc];
  int unsigned occupancy[NumDut][NumVc];
  int unsigned violation_tick[NumDut];
  bit overlong[NumDut];
  int unsigned passed_tt[NumDut];
  int unsigned passed_sync[NumDut];
  int unsigned poisoned[NumDut];
  int unsigned be_poisoned[NumDut];
  int unsigned violations_seen[NumDut];
  int unsigned corrected_seen[NumDut];

  task automatic fail(input string msg);
    $display("FAIL tb_guard: %s (period %0d)", msg, period);
    $fatal(1, "tb_guard failed");
  endtask

  // secded as the specification gives it
  function automatic logic [WinCodeW-1:0] encode(input logic [WinW-1:0] data);
    logic [WinCheckW-1:0] check;
    int unsigned position;
    check = '0;
    position = 2;
    for (int j = 0; j < WinW; j++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
      for (int i = 0; i < WinCheckW - 1; i++) begin
        if (position[i]) check[i] ^= data[j];
      end
    end
    check[WinCheckW-1] = ^{check[WinCheckW-2:0], data};
    return {check, data};
  endfunction

  function automatic logic [WinW-1:0] window_word(input window_t w, input bit last);
    return {last, 11'(w.length), 20'(w.start)};
  endfunction

  function automatic bit window_open(input int unsigned b, input int unsigned m,
                                     input int unsigned tick);
    foreach (image[b][m][i]) begin
      if (tick >= image[b][m][i].start && tick < image[b][m][i].start + image[b][m][i].length) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic ppn_flit_t poison_of(input ppn_flit_t f);
    ppn_flit_t p;
    p = '0;
    p.valid = 1'b1;
    p.cls = f.cls;
    p.tail = 1'b1;
    p.vc = f.cls ? 1'b0 : f.vc;
    p.poison = 1'b1;
    return p;
  endfunction

  // clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    fail("watchdog expired");
  end

  // config bus, one request at a time, exactly one ack from the addressed tile
  task automatic cfg_access(input int unsigned tile, input logic [2:0] target,
                            input logic [11:0] addr, input bit write, input logic [31:0] wdata,
                            output logic [EntryW-1:0] rdata, output bit err, input bit answered);
    cfg_next = '0;
    cfg_next.valid = 1'b1;
    cfg_next.write = write;
    cfg_next.tile = TileIdW'(tile);
    cfg_next.target = target;
    cfg_next.addr = addr;
    cfg_next.wdata = EntryW'(wdata);
    acks_seen = 0;
    rsp_seen = '0;
    step();
    for (int waited = 0; waited < 40; waited++) begin
      step();
      if (acks_seen != 0 && !answered) fail("config request for another unit was answered");
      if (acks_seen > 1) fail("more than one config ack");
      if (acks_seen != 0 && waited > 4) break;
    end
    if (answered && acks_seen != 1) fail($sformatf("config request got %0d acks", acks_seen));
    rdata = rsp_seen.rdata;
    err   = rsp_seen.err;
  endtask

  task automatic cfg_write_checked(input int unsigned tile, input logic [2:0] target,
                                   input logic [11:0] addr, input logic [31:0] wdata);
    logic [EntryW-1:0] rdata;
    bit err;
    cfg_access(tile, target, addr, 1'b1, wdata, rdata, err, 1'b1);
    if (err) fail("config write refused");
  endtask

  task automatic cfg_read_checked(input int unsigned tile, input logic [2:0] target,
                                  input logic [11:0] addr, input logic [31:0] expected);
    logic [EntryW-1:0] rdata;
    bit err;
    cfg_access(tile, target, addr, 1'b0, '0, rdata, err, 1'b1);
    if (err) fail("config read refused");
    if (rdata != EntryW'(expected)) begin
      fail($sformatf("config read %h, expected %h", rdata, expected));
    end
    checks++;
  endtask

  // image: modes placed one after another from a random base, windows from tick 2 on
  task automatic build_image();
    int unsigned index;
    for (int b = 0; b < 2; b++) begin
      index = $urandom % 600;
      for (int m = 0; m < NumModes; m++) begin
        int unsigned t;
        int unsigned limit;
        image[b][m].delete();
        root[b][m] = index;
        t = 2 + $urandom % 8;
        limit = cycle_len - 24;
        if (m < UsedModes) begin
          while (t + 10 < limit && image[b][m].size() < 12) begin
            window_t w;
            w.start  = t;
            w.length = 3 + $urandom % 7;
            image[b][m].push_back(w);
            t += w.length + (($urandom % 3 == 0) ? 0 : $urandom % 12);
          end
        end else begin
          window_t w;
          w.start  = t;
          w.length = 0;
          image[b][m].push_back(w);
        end
        index += image[b][m].size();
      end
    end
  endtask

  task automatic load_image(input int unsigned tile);
    for (int b = 0; b < 2; b++) begin
      for (int m = 0; m < NumModes; m++) begin
        cfg_write_checked(tile, CfgGuardRoot, 12'({b[0], m[2:0]}), root[b][m]);
        foreach (image[b][m][i]) begin
          cfg_write_checked(tile, CfgWindow, 12'({b[0], 10'(root[b][m] + i)}), window_word(
                            image[b][m][i], i == image[b][m].size() - 1));
        end
      end
    end
  endtask

  // traffic for one period
  function automatic ppn_flit_t make_tt(input bit head, input bit tail, input bit sync);
    ppn_flit_t f;
    ppn_head_t h;
    f = '0;
    f.valid = 1'b1;
    f.cls = ClassTt;
    f.head = head;
    f.tail = tail;
    f.data = {$urandom, $urandom};
    if (head) begin
      h = ppn_head_t'(f.data);
      h.kind = sync ? KindSync : KindData;
      h.startup = sync;
      h.spare = '0;
      f.data = DataW'(h);
    end
    return f;
  endfunction

  function automatic int unsigned window_at(input int unsigned b, input int unsigned m,
                                            input int unsigned tick);
    foreach (image[b][m][i]) begin
      if (image[b][m][i].start == tick) return i + 1;
    end
    return 0;
  endfunction

  task automatic next_flit(input int d, output ppn_flit_t f);
    f = FlitIdle;
    if (!traffic[d]) return;

    // scheduled packets
    if (tt_left[d] == 0) begin
      int unsigned w;
      w = tm_running ? window_at(cycle_bank, cycle_mode, tm_tick) : 0;
      if (no_new) begin
        tt_left[d] = 0;
      end else if (!tm_running) begin
        if ($urandom % 24 == 0) begin
          tt_left[d] = 3 + $urandom % 4;
          tt_sync_packet[d] = $urandom % 2;
        end
      end else if (overlong[d] && w != 0 && w == image[cycle_bank][cycle_mode].size()) begin
        tt_left[d] = image[cycle_bank][cycle_mode][w-1].length + 1;
        tt_sync_packet[d] = 1'b0;
        overlong[d] = 1'b0;
      end else if (legal_tt && w != 0) begin
        int unsigned length;
        length = image[cycle_bank][cycle_mode][w-1].length;
        tt_left[d] = 3 + $urandom % (length - 2);
        tt_sync_packet[d] = 1'b0;
      end else if (violation_tick[d] != 0 && tm_tick == violation_tick[d]) begin
        tt_left[d] = 3 + $urandom % 4;
        tt_sync_packet[d] = 1'b0;
        violation_tick[d] = 0;
      end
      if (tt_left[d] != 0) begin
        f = make_tt(1'b1, 1'b0, tt_sync_packet[d]);
        tt_left[d]--;
        return;
      end
    end else begin
      f = make_tt(1'b0, tt_left[d] == 1, 1'b0);
      tt_left[d]--;
      return;
    end

    // best effort in the free periods
    if (be_on && $urandom % 3 != 0) begin
      int unsigned v;
      v = $urandom % NumVc;
      if (credits[d][v] != 0 && !be_hold[d][v] && !(no_new && be_left[d][v] == 0)) begin
        f = '0;
        f.valid = 1'b1;
        f.cls = ClassBe;
        f.vc = v[0];
        f.data = {$urandom, $urandom};
        if (be_left[d][v] == 0) begin
          be_left[d][v] = 3 + $urandom % 4;
          f.head = 1'b1;
        end
        f.tail = be_left[d][v] == 1;
        be_left[d][v]--;
        credits[d][v]--;
      end
    end
  endtask

  // reference model of one flit
  task automatic model_flit(input int d, input ppn_flit_t f, output ppn_flit_t out,
                            output bit violated);
    bit silenced;
    bit run_now;
    bit open_now;
    ppn_head_t h;
    bit startup_head;
    bit pass;
    silenced = model[d].cut || fail_silent[d];
    run_now = tm_running && running;
    open_now = run_now && window_open(cycle_bank, cycle_mode, tm_tick);
    h = ppn_head_t'(f.data);
    startup_head = f.head && h.kind == KindSync && h.startup;
    out = FlitIdle;
    violated = 1'b0;

    if (f.valid && f.cls == ClassTt) begin
      if (silenced) begin
        pass = 1'b0;
      end else if (run_now) begin
        pass = open_now && (f.head || model[d].tt == TtPass);
      end else begin
        pass = Ids[d] == Cfg.time_master &&
               (f.head ? startup_head : (model[d].tt == TtPass && model[d].tt_sync));
      end
      if (pass) begin
        out = f;
        if (f.head) model[d].tt_sync = startup_head;
        model[d].tt = f.tail ? TtIdle : TtPass;
      end else begin
        if (model[d].tt == TtPass) out = poison_of(f);
        model[d].tt = f.tail ? TtIdle : TtDrop;
        violated = !silenced;
      end
    end else begin
      model[d].tt = TtIdle;
    end

    if (f.valid && f.cls == ClassBe) begin
      int v;
      v = f.vc;
      if (model[d].be[v] == BeDrop) begin
        if (f.tail) model[d].be[v] = BeIdle;
      end else if (run_now && !silenced) begin
        out = f;
        if (f.tail) model[d].be[v] = BeIdle;
        else if (f.head) model[d].be[v] = BeOpen;
      end else if (model[d].be[v] == BeOpen) begin
        out = poison_of(f);
        model[d].be[v] = f.tail ? BeIdle : BeDrop;
      end else begin
        model[d].be[v] = (f.head && !f.tail) ? BeDrop : BeIdle;
      end
    end
  endtask

  // the run counts earlier cycles and this one once it holds a violation, and it is checked
  // against the limit on every tick but a clear that counts no violation
  task automatic model_cut(input int d, input bit violated);
    bit counted;
    int unsigned limit;
    bit cut_now;
    counted = violated && tm_running && running;
    limit   = (cut_cycles == 0) ? 1 : cut_cycles;
    if (time_now.boundary) begin
      model[d].run = model[d].cycle_violation ? ((model[d].run < 15) ? model[d].run + 1 : 15) : 0;
      model[d].cycle_violation = 1'b0;
    end
    if (counted) cut_now = model[d].run + 1 >= limit;
    else cut_now = !clear[d] && model[d].run + int'(model[d].cycle_violation) >= limit;
    if (counted) model[d].cycle_violation = 1'b1;
    if (clear[d]) begin
      model[d].run = 0;
      model[d].cycle_violation = 1'b0;
    end
    if (fence[d] || cut_now) model[d].cut = 1'b1;
    else if (clear[d]) model[d].cut = 1'b0;
  endtask

  // one period: check the outputs of the last edge, advance time, drive and predict
  task automatic step();
    ppn_head_t sent_head;
    @(negedge clk);
    period++;
    for (int d = 0; d < NumDut; d++) begin
      if (router_flit[d] != expect_flit[d]) begin
        fail($sformatf("tile %0d sent %h, expected %h", Ids[d], router_flit[d], expect_flit[d]));
      end
      if (violation[d] != expect_violation[d]) begin
        fail($sformatf(
             "tile %0d violation %0d, expected %0d", Ids[d], violation[d], expect_violation[d]));
      end
      if (ecc_fatal[d] && !model[d].fatal) begin
        if (!fatal_allowed) fail($sformatf("tile %0d unexpected uncorrectable window", Ids[d]));
        if (cycle_mode != fatal_mode || cycle_bank != 0)
          fail("uncorrectable flagged in another mode");
        model[d].fatal = 1'b1;
        model[d].cut   = 1'b1;
        expect_cut[d]  = 1'b1;
      end
      if (!ecc_fatal[d]) model[d].fatal = 1'b0;
      if (cut_off[d] != expect_cut[d]) begin
        fail($sformatf("tile %0d cut-off %0d, expected %0d", Ids[d], cut_off[d], expect_cut[d]));
      end
      if (ecc_corrected[d]) corrected_seen[d]++;
      if (cfg_rsp[d].ack) begin
        acks_seen++;
        rsp_seen = cfg_rsp[d];
      end else if (cfg_rsp[d] != '0) begin
        fail("config response without ack is not zero");
      end

      // router side: credit-checked buffers
      if (router_flit[d].valid) begin
        if (router_flit[d].cls == ClassTt && !router_flit[d].poison) begin
          passed_tt[d]++;
          sent_head = ppn_head_t'(router_flit[d].data);
          if (router_flit[d].head && sent_head.startup) passed_sync[d]++;
        end
        if (router_flit[d].poison) poisoned[d]++;
        if (router_flit[d].cls == ClassBe) begin
          if (router_flit[d].poison) be_poisoned[d]++;
          occupancy[d][router_flit[d].vc]++;
          if (occupancy[d][router_flit[d].vc] > VcDepth) fail("router buffer overflow");
        end
      end
      if (violation[d]) violations_seen[d]++;
      for (int v = 0; v < NumVc; v++) begin
        if (ni_credit[d].credit[v]) begin
          credits[d][v]++;
          if (credits[d][v] > VcDepth) fail("interface credit overflow");
        end
      end
      checks++;
    end

    // time base
    time_now.boundary = 1'b0;
    if (tm_running) begin
      if (tm_tick == cycle_len - 1) begin
        tm_tick = 0;
        tm_cycle++;
        time_now.boundary = 1'b1;
      end else begin
        tm_tick++;
      end
    end
    time_now.running = tm_running;
    time_now.tick = TickW'(tm_tick);
    time_now.cycle = CycleW'(tm_cycle);
    time_now.now = 64'(period);
    if (time_now.boundary) begin
      cycle_mode = $urandom % UsedModes;
      if (forced_bank >= 0) cycle_bank = forced_bank;
      else if ($urandom % 4 == 0) cycle_bank = $urandom % 2;
    end
    cfg_req = cfg_next;
    cfg_next = '0;
    cut_cycles = limit_level;
    for (int d = 0; d < NumDut; d++) begin
      clear[d] = req_clear[d];
      fence[d] = req_fence[d];
      fail_silent[d] = fs_level[d];
      req_clear[d] = 1'b0;
      req_fence[d] = 1'b0;
    end
    mode = ModeW'(cycle_mode);
    bank = cycle_bank[0];
    running = tm_running;

    // router drains at random and returns credits
    for (int d = 0; d < NumDut; d++) begin
      router_credit[d] = '0;
      for (int v = 0; v < NumVc; v++) begin
        if (occupancy[d][v] != 0 && $urandom % 2 == 0) begin
          occupancy[d][v]--;
          router_credit[d].credit[v] = 1'b1;
        end
        router_credit[d].empty[v] = occupancy[d][v] == 0;
      end
    end

    // stimulus and prediction
    for (int d = 0; d < NumDut; d++) begin
      ppn_flit_t f;
      ppn_flit_t out;
      bit violated;
      next_flit(d, f);
      ni_flit[d] = f;
      model_flit(d, f, out, violated);
      model_cut(d, violated);
      expect_flit[d] = out;
      expect_violation[d] = violated;
      expect_cut[d] = model[d].cut;
    end
  endtask

  task automatic run(input int unsigned periods);
    repeat (periods) step();
  endtask

  // from the last tick of a cycle, run whole cycles and stop on the last tick again
  task automatic run_cycles(input int unsigned cycles);
    longint unsigned target;
    target = tm_cycle + cycles;
    while (!(tm_cycle == target && tm_tick == cycle_len - 1)) step();
  endtask

  // run until a whole cycle of the given mode and bank has passed
  task automatic run_through_mode(input int unsigned b, input int unsigned m);
    bit hit;
    forced_bank = b;
    to_cycle_end();
    do begin
      step();
      hit = cycle_mode == m && cycle_bank == b;
      to_cycle_end();
    end while (!hit);
    forced_bank = -1;
  endtask

  // wait for the last tick of a cycle so the next step is tick 0
  task automatic to_cycle_end();
    while (tm_tick != cycle_len - 1) step();
  endtask

  // a violation in the free part of the cycle after the last window
  task automatic plan_violation(input int d);
    violation_tick[d] = cycle_len - 16;
  endtask

  // stop traffic and let every credit come home
  task automatic drain();
    no_new = 1'b1;
    be_on  = 1'b1;
    for (int d = 0; d < NumDut; d++) begin
      violation_tick[d] = 0;
      overlong[d] = 1'b0;
    end
    for (int n = 0; n < 4000; n++) begin
      bit busy;
      busy = 1'b0;
      for (int d = 0; d < NumDut; d++) begin
        if (tt_left[d] != 0) busy = 1'b1;
        for (int v = 0; v < NumVc; v++) if (be_left[d][v] != 0) busy = 1'b1;
      end
      if (!busy) break;
      if (n == 3999) fail("open packets did not drain");
      step();
    end
    run(60);
    for (int d = 0; d < NumDut; d++) begin
      for (int v = 0; v < NumVc; v++) begin
        if (credits[d][v] != VcDepth || occupancy[d][v] != 0) begin
          fail($sformatf(
               "tile %0d vc %0d credits %0d occupancy %0d after drain",
               Ids[d],
               v,
               credits[d][v],
               occupancy[d][v]
               ));
        end
      end
    end
    no_new = 1'b0;
    be_on  = 1'b0;
    checks++;
  endtask

  // run n cycles with legal traffic, then check nothing was counted against the tile
  task automatic legal_cycles(input int unsigned cycles);
    int unsigned count_before[NumDut];
    for (int d = 0; d < NumDut; d++) count_before[d] = violations_seen[d];
    legal_tt = 1'b1;
    be_on = 1'b1;
    run_cycles(cycles);
    for (int d = 0; d < NumDut; d++) begin
      if (traffic[d] && violations_seen[d] != count_before[d])
        fail("violation under legal traffic");
    end
  endtask

  task automatic pulse_clear(input int d);
    req_clear[d] = 1'b1;
    step();
  endtask

  // from the last tick of a cycle, a violation in each of the next cycles, stopping near the end
  // of the last one with its blocked flits counted
  task automatic violation_cycles(input int d, input int unsigned cycles);
    repeat (cycles) begin
      to_cycle_end();
      step();
      plan_violation(d);
      while (tm_tick != cycle_len - 4) step();
    end
  endtask

  // a new limit from the next edge on; the cut-off it causes shows one edge later
  task automatic change_limit(input int d, input logic [3:0] limit);
    bit cut_before;
    cut_before = cut_off[d];
    limit_level = limit;
    step();
    if (cut_off[d] != cut_before) fail("cut-off changed before the limit arrived");
    step();
  endtask

  initial begin
    logic [EntryW-1:0] rdata;
    bit err;
    int unsigned address;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_guard: seed %0d", seed);

    period = 0;
    checks = 0;
    cycle_len = 160 + $urandom % 100;
    tm_running = 1'b0;
    tm_tick = 0;
    tm_cycle = 0;
    cycle_mode = 0;
    cycle_bank = 0;
    time_now = '0;
    running = 1'b0;
    mode = '0;
    bank = 1'b0;
    cut_cycles = 4'd2;
    limit_level = 4'd2;
    cfg_req = '0;
    cfg_next = '0;
    fatal_allowed = 1'b0;
    fatal_mode = -1;
    forced_bank = -1;
    no_new = 1'b0;
    acks_seen = 0;
    rsp_seen = '0;
    legal_tt = 1'b0;
    be_on = 1'b0;
    for (int d = 0; d < NumDut; d++) begin
      ni_flit[d] = FlitIdle;
      router_credit[d] = '0;
      fail_silent[d] = 1'b0;
      fence[d] = 1'b0;
      clear[d] = 1'b0;
      req_clear[d] = 1'b0;
      req_fence[d] = 1'b0;
      fs_level[d] = 1'b0;
      model[d] = '{
          tt: TtIdle,
          tt_sync: 1'b0,
          be: '{BeIdle, BeIdle},
          cut: 1'b0,
          fatal: 1'b0,
          run: 0,
          cycle_violation: 1'b0
      };
      expect_flit[d] = FlitIdle;
      expect_violation[d] = 1'b0;
      expect_cut[d] = 1'b0;
      traffic[d] = 1'b0;
      tt_left[d] = 0;
      tt_sync_packet[d] = 1'b0;
      violation_tick[d] = 0;
      overlong[d] = 1'b0;
      passed_tt[d] = 0;
      passed_sync[d] = 0;
      poisoned[d] = 0;
      be_poisoned[d] = 0;
      violations_seen[d] = 0;
      corrected_seen[d] = 0;
      for (int v = 0; v < NumVc; v++) begin
        be_left[d][v]   = 0;
        credits[d][v]   = VcDepth;
        be_hold[d][v]   = 1'b0;
        occupancy[d][v] = 0;
      end
    end

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // images over the config bus, read back, refused and foreign addresses
    build_image();
    for (int d = 0; d < NumDut; d++) load_image(Ids[d]);
    for (int d = 0; d < NumDut; d++) begin
      for (int n = 0; n < 8; n++) begin
        int unsigned b;
        int unsigned m;
        int unsigned i;
        b = $urandom % 2;
        m = $urandom % NumModes;
        i = $urandom % image[b][m].size();
        cfg_read_checked(Ids[d], CfgGuardRoot, 12'({b[0], m[2:0]}), root[b][m]);
        cfg_read_checked(Ids[d], CfgWindow, 12'({b[0], 10'(root[b][m] + i)}), window_word(
                         image[b][m][i], i == image[b][m].size() - 1));
      end
    end
    cfg_access(Ids[1], CfgGuardRoot, 12'h010, 1'b1, 32'h1, rdata, err, 1'b1);
    if (!err) fail("guard root address out of range accepted");
    cfg_access(Ids[1], CfgWindow, 12'h800, 1'b0, '0, rdata, err, 1'b1);
    if (!err) fail("window address out of range accepted");
    cfg_access(7, CfgWindow, 12'h001, 1'b0, '0, rdata, err, 1'b0);
    cfg_access(Ids[1], CfgSched, 12'h001, 1'b0, '0, rdata, err, 1'b0);
    cfg_access(Ids[1], CfgRoute, 12'h001, 1'b0, '0, rdata, err, 1'b0);
    $display("tb_guard: config checks done");

    // before start: only the master's start-up syncs pass
    traffic[0] = 1'b1;
    traffic[1] = 1'b1;
    be_on = 1'b1;
    run(1500);
    drain();
    if (passed_sync[0] == 0) fail("no start-up sync passed at the master");
    if (passed_tt[1] != 0) fail("scheduled flit passed before start at another tile");
    if (violations_seen[0] == 0 || violations_seen[1] == 0) fail("no pre-start block counted");
    $display("tb_guard: pre-start checks done, %0d sync heads passed", passed_sync[0]);

    // start: legal traffic never counts or cuts
    tm_running = 1'b1;
    tm_tick = cycle_len - 1;
    tm_cycle = '1;
    step();
    legal_cycles(6);
    if (passed_tt[1] == 0) fail("no scheduled flit passed in a window");
    $display("tb_guard: legal traffic checks done");

    // violations in cycles that are not consecutive do not cut the tile off
    for (int n = 0; n < 3; n++) begin
      to_cycle_end();
      step();
      plan_violation(1);
      overlong[0] = 1'b1;
      to_cycle_end();
      legal_cycles(1);
      to_cycle_end();
    end
    if (cut_off[0] || cut_off[1]) fail("cut off after violations in separate cycles");
    if (poisoned[0] == 0) fail("an overlong packet was not closed by a poisoned tail");

    // two consecutive violation cycles cut it off, nothing passes, clear restores it
    to_cycle_end();
    step();
    plan_violation(1);
    to_cycle_end();
    step();
    plan_violation(1);
    to_cycle_end();
    if (!cut_off[1]) fail("no cut-off after consecutive violation cycles");
    begin
      int unsigned count_before;
      count_before = passed_tt[1];
      legal_cycles(2);
      if (passed_tt[1] != count_before) fail("scheduled flit passed while cut off");
    end
    to_cycle_end();
    pulse_clear(1);
    legal_cycles(2);
    if (cut_off[1]) fail("clear did not end the cut-off");

    // limit of three
    limit_level = 4'd3;
    for (int n = 0; n < 2; n++) begin
      to_cycle_end();
      step();
      plan_violation(0);
    end
    to_cycle_end();
    if (cut_off[0]) fail("cut off after two cycles with a limit of three");
    step();
    plan_violation(0);
    to_cycle_end();
    if (!cut_off[0]) fail("no cut-off after three cycles with a limit of three");
    pulse_clear(0);
    limit_level = 4'd2;
    drain();
    $display("tb_guard: violation and cut-off checks done");

    // a limit lowered to the count already held cuts the tile off on the next tick
    limit_level = 4'd3;
    violation_cycles(1, 2);
    change_limit(1, 4'd2);
    if (!cut_off[1]) fail("lowered limit met by the count did not cut the tile off");
    to_cycle_end();
    pulse_clear(1);

    // limit zero taken as one, in the first violation cycle
    violation_cycles(1, 1);
    change_limit(1, 4'd0);
    if (!cut_off[1]) fail("limit zero did not cut off a cycle with a violation");
    to_cycle_end();
    pulse_clear(1);

    // the run of earlier cycles meets a limit lowered before this cycle's violation
    limit_level = 4'd3;
    violation_cycles(1, 2);
    to_cycle_end();
    step();
    while (tm_tick != cycle_len / 2) step();
    change_limit(1, 4'd2);
    if (!cut_off[1]) fail("lowered limit met by the run of earlier cycles did not cut the tile off");
    to_cycle_end();
    pulse_clear(1);

    // a cycle without a violation ends the run, so a limit lowered after it cuts nothing
    limit_level = 4'd3;
    violation_cycles(1, 2);
    to_cycle_end();
    step();
    to_cycle_end();
    step();
    while (tm_tick != cycle_len / 2) step();
    change_limit(1, 4'd2);
    if (cut_off[1]) fail("lowered limit cut off after a cycle without a violation");
    violation_cycles(1, 1);
    if (cut_off[1]) fail("run survived a cycle without a violation");
    violation_cycles(1, 1);
    if (!cut_off[1]) fail("no cut-off after two violation cycles following the lower limit");
    to_cycle_end();
    pulse_clear(1);

    // a raised limit keeps the count and needs the further cycles
    limit_level = 4'd2;
    violation_cycles(1, 1);
    change_limit(1, 4'd4);
    violation_cycles(1, 2);
    if (cut_off[1]) fail("cut off after three cycles with the limit raised to four");
    violation_cycles(1, 1);
    if (!cut_off[1]) fail("no cut-off after four cycles with the limit raised to four");
    to_cycle_end();
    pulse_clear(1);

    // a clear on the tick the lower limit arrives drops the count
    limit_level = 4'd3;
    violation_cycles(1, 2);
    req_clear[1] = 1'b1;
    change_limit(1, 4'd2);
    if (cut_off[1]) fail("a clear with the lower limit did not drop the count");
    violation_cycles(1, 1);
    if (cut_off[1]) fail("count kept across a clear");
    limit_level = 4'd2;
    drain();
    $display("tb_guard: limit change checks done");

    // fence with an open best-effort worm: poisoned tail, cut-off until clear
    be_on = 1'b1;
    legal_tt = 1'b1;
    while (be_left[1][0] < 2) step();
    begin
      int unsigned count_before;
      count_before  = be_poisoned[1];
      be_hold[1][0] = 1'b1;
      req_fence[1]  = 1'b1;
      run(3);
      be_hold[1][0] = 1'b0;
      while (be_left[1][0] != 0) step();
      run(4);
      if (!cut_off[1]) fail("fence did not cut the tile off");
      if (be_poisoned[1] == count_before) fail("open worm not closed at the fence");
    end
    to_cycle_end();
    pulse_clear(1);
    drain();

    // fail-silent blocks everything without a latch
    be_on = 1'b1;
    legal_tt = 1'b1;
    while (be_left[0][1] < 2) step();
    begin
      int unsigned count_before;
      count_before  = be_poisoned[0];
      be_hold[0][1] = 1'b1;
      fs_level[0]   = 1'b1;
      run(3);
      be_hold[0][1] = 1'b0;
      while (be_left[0][1] != 0) step();
      if (be_poisoned[0] == count_before) fail("open worm not closed at fail-silent");
    end
    to_cycle_end();
    run_cycles(1);
    fs_level[0] = 1'b0;
    if (cut_off[0]) fail("fail-silent latched a cut-off");
    legal_cycles(2);
    drain();
    $display("tb_guard: fence and fail-silent checks done");

    // one flipped bit is corrected in use and written back
    begin
      int unsigned b;
      int unsigned m;
      int unsigned i;
      logic [WinCodeW-1:0] good;
      logic [WinCodeW-1:0] bad;
      b = 0;
      m = 0;
      i = $urandom % image[b][m].size();
      address = {b[0], 10'(root[b][m] + i)};
      good = encode(window_word(image[b][m][i], i == image[b][m].size() - 1));
      if (g_dut[1].u_guard.u_walk.u_ram.mem_q[address] != good) fail("stored codeword differs");
      bad = good ^ (WinCodeW'(1) << ($urandom % WinCodeW));
      g_dut[1].u_guard.u_walk.u_ram.mem_q[address] = bad;
      legal_tt = 1'b1;
      be_on = 1'b1;
      run_through_mode(b, m);
      run_through_mode(b, m);
      if (corrected_seen[1] != 1) fail($sformatf("%0d corrections seen", corrected_seen[1]));
      if (g_dut[1].u_guard.u_walk.u_ram.mem_q[address] != good) fail("no write-back");
    end

    // a config read corrects and writes back too
    begin
      int unsigned m;
      logic [WinCodeW-1:0] good;
      m = UsedModes + 1;
      address = {1'b1, 10'(root[1][m])};
      good = encode(window_word(image[1][m][0], 1'b1));
      g_dut[0].u_guard.u_walk.u_ram.mem_q[address] = good ^ (WinCodeW'(1) << ($urandom % WinCodeW));
      cfg_read_checked(Ids[0], CfgWindow, 12'(address), window_word(image[1][m][0], 1'b1));
      run(4);
      if (corrected_seen[0] != 1) fail("config read did not count its correction");
      if (g_dut[0].u_guard.u_walk.u_ram.mem_q[address] != good) fail("no write-back after a read");
    end

    // two flipped bits in the window after the last one of a mode, which the prefetch may
    // read, are never used
    begin
      int unsigned b;
      logic [WinCodeW-1:0] good;
      b = 0;
      address = {b[0], 10'(root[b][UsedModes])};
      if (address != root[b][UsedModes-1] + image[b][UsedModes-1].size()) fail("image layout");
      good = g_dut[1].u_guard.u_walk.u_ram.mem_q[address];
      g_dut[1].u_guard.u_walk.u_ram.mem_q[address] = good ^ WinCodeW'(3);
      run_through_mode(b, UsedModes - 1);
      run_through_mode(b, UsedModes - 1);
      g_dut[1].u_guard.u_walk.u_ram.mem_q[address] = good;
    end

    // two flipped bits in a window the walk needs cut the tile off
    begin
      int unsigned b;
      int unsigned m;
      int unsigned i;
      logic [WinCodeW-1:0] good;
      b = 0;
      m = 1;
      i = image[b][m].size() - 1;
      address = {b[0], 10'(root[b][m] + i)};
      good = g_dut[1].u_guard.u_walk.u_ram.mem_q[address];
      g_dut[1].u_guard.u_walk.u_ram.mem_q[address] = good ^ WinCodeW'(6);
      fatal_allowed = 1'b1;
      fatal_mode = m;
      legal_tt = 1'b1;
      be_on = 1'b1;
      run_through_mode(b, m);
      if (!ecc_fatal[1]) fail("uncorrectable window not flagged");
      if (!cut_off[1]) fail("uncorrectable window did not cut the tile off");
      cfg_read_checked(Ids[1], CfgGuardRoot, 12'({b[0], m[2:0]}), root[b][m]);
      cfg_access(Ids[1], CfgWindow, 12'(address), 1'b0, '0, rdata, err, 1'b1);
      if (!err) fail("uncorrectable window read without error");
      cfg_write_checked(Ids[1], CfgWindow, 12'(address), window_word(image[b][m][i], 1'b1));
      to_cycle_end();
      pulse_clear(1);
      step();
      fatal_allowed = 1'b0;
      if (ecc_fatal[1]) fail("clear left the uncorrectable flag");
      legal_cycles(4);
    end
    drain();
    $display("tb_guard: ecc checks done");

    // the network stops while a scheduled packet is in flight at the master
    legal_tt = 1'b1;
    be_on = 1'b1;
    while (!(tt_left[0] >= 2 && !tt_sync_packet[0])) step();
    begin
      int unsigned count_before;
      count_before = poisoned[0];
      tm_running = 1'b0;
      tm_tick = 0;
      tm_cycle = 0;
      run(3);
      if (poisoned[0] == count_before) fail("packet cut by a stop was not closed");
    end
    drain();

    for (int d = 0; d < NumDut; d++) begin
      $display("tb_guard: tile %0d passed %0d scheduled flits, %0d poisoned tails, %0d blocked",
               Ids[d], passed_tt[d], poisoned[d], violations_seen[d]);
    end
    $display("tb_guard: %0d checks", checks);
    $display("PASS tb_guard");
    $finish;
  end

endmodule
