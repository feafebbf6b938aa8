module tb_recover;

  import ppn_pkg::*;
  import ppn_diag_pkg::*;

  localparam ppn_cfg_t Cfg = PpnDefaultCfg;
  localparam int unsigned NumRes = 80;
  localparam int unsigned TileA = Cfg.mgr_tile_a;
  localparam int unsigned TileB = Cfg.mgr_tile_b;
  localparam longint unsigned WatchdogTicks = 200_000;

  typedef bit [NumRes-1:0] resvec_t;

  typedef struct packed {
    bit valid;
    bit [2:0] cls;
    bit [6:0] resource;
    bit [20:0] cycle;
  } log_t;

  logic clk;
  logic rst_n;
  ppn_diag_name_t named_in;
  ppn_diag_group_t group_in;
  ppn_mgr_cfg_t mgr;
  logic [MaxRes-1:0][CtxW-1:0] table_in;
  logic [TickW:0] cycle_in;
  logic [MaxRes-1:0] fence;
  logic [CtxW-1:0] fault_field;
  ppn_log_t log_out;
  logic fenced_irq;
  logic ambiguous_irq;
  logic refused_irq;
  ppn_diag_name_t named_status;
  ppn_diag_group_t group_status;

  ppn_recover #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .named_i      (named_in),
      .group_i      (group_in),
      .cfg_i        (mgr),
      .event_table_i(table_in),
      .cycle_i      (cycle_in),
      .fence_o      (fence),
      .fault_field_o(fault_field),
      .log_o        (log_out),
      .fenced_o     (fenced_irq),
      .ambiguous_o  (ambiguous_irq),
      .refused_o    (refused_irq),
      .named_o      (named_status),
      .group_o      (group_status)
  );

  int unsigned seed;
  longint unsigned period;
  longint unsigned checks;
  string phase;

  // reference model of recovery
  resvec_t m_fence;
  bit [7:0] m_fault;
  bit [7:0] m_table[NumRes];
  log_t m_queue[$];
  log_t exp_log;
  bit exp_fenced;
  bit exp_ambiguous;
  bit exp_refused;
  bit m_named_valid;
  int unsigned m_named_cls;
  int unsigned m_named_id;
  bit m_group_valid;
  int unsigned m_group_count;
  int unsigned m_group_ids[3];

  // counts for scenario checks
  int unsigned logs_seen;
  int unsigned fences_applied;
  int unsigned refusals;
  int unsigned groups_logged;
  int unsigned groups_repeated;
  int unsigned manual_applied;

  function automatic void fail(input string msg);
    $display("FAIL tb_recover: %s (period %0d, phase %s)", msg, period, phase);
    $fatal(1, "tb_recover failed");
  endfunction

  initial begin
    clk = 1'b0;
    forever begin
      #5 clk = ~clk;
    end
  end

  initial begin
    repeat (WatchdogTicks) @(posedge clk);
    fail("watchdog expired");
  end

  // an attachment is lost when its tile or its router is fenced
  function automatic bit both_cut(resvec_t f);
    return (f[TileA] || f[16+TileA]) && (f[TileB] || f[16+TileB]);
  endfunction

  function automatic bit same_group(int unsigned count, int unsigned ids[3]);
    if (!m_group_valid || count != m_group_count) return 1'b0;
    for (int i = 0; i < count; i++) begin
      bit found;
      found = 1'b0;
      for (int j = 0; j < m_group_count; j++) if (ids[i] == m_group_ids[j]) found = 1'b1;
      if (!found) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic log_t entry(int unsigned cls, int unsigned id);
    log_t e;
    e.valid = 1'b1;
    e.cls = 3'(cls);
    e.resource = 7'(id);
    e.cycle = cycle_in;
    return e;
  endfunction

  // the model sees the inputs of one tick and predicts the outputs of the next
  task automatic model_tick();
    resvec_t bit_of;
    exp_log = '0;
    if (m_queue.size() != 0) exp_log = m_queue.pop_front();
    exp_fenced = 1'b0;
    exp_ambiguous = 1'b0;
    exp_refused = 1'b0;

    if (named_in.valid) begin
      bit_of = '0;
      bit_of[named_in.resource] = 1'b1;
      m_named_valid = 1'b1;
      m_named_cls = named_in.cls;
      m_named_id = named_in.resource;
      if (both_cut(m_fence | bit_of)) begin
        m_queue.push_back(entry(LogFenceRefused, named_in.resource));
        exp_refused = 1'b1;
        refusals++;
      end else begin
        m_fence |= bit_of;
        m_queue.push_back(entry(named_in.cls, named_in.resource));
        exp_fenced = 1'b1;
        fences_applied++;
      end
    end

    if (group_in.valid) begin
      int unsigned ids[3];
      for (int i = 0; i < 3; i++) ids[i] = group_in.ids[i];
      if (!same_group(group_in.count, ids)) begin
        for (int i = 0; i < group_in.count; i++) m_queue.push_back(entry(LogAmbiguous, ids[i]));
        m_group_valid = 1'b1;
        m_group_count = group_in.count;
        m_group_ids = ids;
        exp_ambiguous = 1'b1;
        groups_logged++;
      end else begin
        groups_repeated++;
      end
    end

    if (mgr.fence_set && mgr.fence_id < NumRes) begin
      bit_of = '0;
      bit_of[mgr.fence_id] = 1'b1;
      if (both_cut(m_fence | bit_of)) begin
        m_queue.push_back(entry(LogFenceRefused, mgr.fence_id));
        exp_refused = 1'b1;
        refusals++;
      end else begin
        m_fence |= bit_of;
        m_queue.push_back(entry(LogManualFence, mgr.fence_id));
        manual_applied++;
      end
    end
    if (mgr.fence_clear && mgr.fence_id < NumRes) m_fence[mgr.fence_id] = 1'b0;

    m_fault = '0;
    for (int r = 0; r < NumRes; r++) if (m_fence[r]) m_fault |= m_table[r];
  endtask

  task automatic check_outputs();
    if (fence !== m_fence) fail("fence vector");
    if (fault_field !== m_fault) fail($sformatf("fault field %02h, expected %02h", fault_field, m_fault));
    if (fenced_irq !== exp_fenced || ambiguous_irq !== exp_ambiguous || refused_irq !== exp_refused) begin
      fail($sformatf("interrupts %0b%0b%0b, expected %0b%0b%0b", fenced_irq, ambiguous_irq,
                     refused_irq, exp_fenced, exp_ambiguous, exp_refused));
    end
    if (log_out.valid !== exp_log.valid) fail("log entry valid");
    if (exp_log.valid) begin
      if (log_out.cls != exp_log.cls || log_out.resource != exp_log.resource
          || log_out.cycle != exp_log.cycle) begin
        fail($sformatf("log %0d/%0d/%0d, expected %0d/%0d/%0d", log_out.cls, log_out.resource,
                       log_out.cycle, exp_log.cls, exp_log.resource, exp_log.cycle));
      end
      logs_seen++;
    end
    if (named_status.valid !== m_named_valid) fail("named status valid");
    if (m_named_valid && (named_status.cls != m_named_cls || named_status.resource != m_named_id)) begin
      fail("named status");
    end
    if (group_status.valid !== m_group_valid) fail("group status valid");
    if (m_group_valid) begin
      if (group_status.count != m_group_count) fail("group status size");
      for (int i = 0; i < 3; i++) begin
        if (group_status.ids[i] != m_group_ids[i]) fail("group status ids");
      end
    end
    checks++;
  endtask

  // one tick with the given inputs
  task automatic step(input ppn_diag_name_t n, input ppn_diag_group_t g, input bit set_fence,
                      input bit clear_fence, input int unsigned id);
    @(negedge clk);
    period++;
    check_outputs();
    named_in = n;
    group_in = g;
    mgr.fence_set = set_fence;
    mgr.fence_clear = clear_fence;
    mgr.fence_id = 7'(id);
    cycle_in = (TickW + 1)'($urandom);
    if ($urandom % 50 == 0) begin
      int unsigned r;
      r = $urandom % NumRes;
      m_table[r] = 8'($urandom);
      table_in[r] = m_table[r];
    end
    model_tick();
  endtask

  ppn_diag_name_t no_name;
  ppn_diag_group_t no_group;

  task automatic idle(input int unsigned ticks);
    for (int i = 0; i < ticks; i++) step(no_name, no_group, 1'b0, 1'b0, 0);
  endtask

  function automatic ppn_diag_name_t name_of(int unsigned id, int unsigned cls);
    ppn_diag_name_t n;
    n.valid = 1'b1;
    n.cls = 3'(cls);
    n.resource = 7'(id);
    return n;
  endfunction

  function automatic ppn_diag_group_t group_of(int unsigned count, int unsigned a, int unsigned b,
                                               int unsigned c);
    ppn_diag_group_t g;
    g.valid = 1'b1;
    g.count = 2'(count);
    g.ids[0] = 7'(a);
    g.ids[1] = 7'(b);
    g.ids[2] = (count == 3) ? 7'(c) : '0;
    return g;
  endfunction

  task automatic name(input int unsigned id, input int unsigned cls);
    step(name_of(id, cls), no_group, 1'b0, 1'b0, 0);
    idle(4);
  endtask

  task automatic manual(input bit set_fence, input int unsigned id);
    step(no_name, no_group, set_fence, !set_fence, id);
    idle(2);
  endtask

  task automatic directed();
    int unsigned count_before;

    phase = "name a link";
    m_table[40] = 8'h12;
    table_in[40] = 8'h12;
    m_table[TileA] = 8'h40;
    table_in[TileA] = 8'h40;
    name(40, ResultCorruption);
    if (!m_fence[40] || m_fault != 8'h12) fail("link fence or fault field");

    phase = "last attachment";
    name(TileA, ResultOmission);
    if (!m_fence[TileA]) fail("first attachment not fenced");
    count_before = refusals;
    name(16 + TileB, ResultDelay);
    name(TileB, ResultMisroute);
    step(no_name, no_group, 1'b1, 1'b0, 16 + TileB);
    idle(3);
    if (refusals != count_before + 3 || m_fence[TileB] || m_fence[16+TileB]) fail("fence of the last attachment");
    name(16 + TileA, ResultOmission);
    if (!m_fence[16+TileA]) fail("router of a lost attachment not fenced");

    phase = "manual fence";
    manual(1'b0, TileA);
    manual(1'b0, 16 + TileA);
    count_before = manual_applied;
    manual(1'b1, 16 + TileB);
    if (manual_applied != count_before + 1 || !m_fence[16+TileB]) fail("manual fence");
    count_before = refusals;
    manual(1'b1, TileA);
    if (refusals != count_before + 1) fail("manual fence of the last attachment");
    manual(1'b0, 16 + TileB);
    manual(1'b0, 40);
    manual(1'b1, 100);
    manual(1'b0, 120);

    phase = "groups";
    count_before = groups_logged;
    step(no_name, group_of(2, 7, 23, 0), 1'b0, 1'b0, 0);
    idle(3);
    step(no_name, group_of(2, 23, 7, 0), 1'b0, 1'b0, 0);
    idle(3);
    step(no_name, group_of(2, 7, 23, 0), 1'b0, 1'b0, 0);
    idle(3);
    if (groups_logged != count_before + 1) fail("a standing group logged again");
    step(no_name, group_of(3, 7, 23, 50), 1'b0, 1'b0, 0);
    idle(4);
    step(no_name, group_of(2, 7, 50, 0), 1'b0, 1'b0, 0);
    idle(3);
    if (groups_logged != count_before + 3) fail("a changed group not logged");

    phase = "crowded tick";
    step(no_name, group_of(3, 1, 2, 3), 1'b1, 1'b0, 60);
    step(name_of(61, ResultDelay), no_group, 1'b0, 1'b1, 60);
    idle(8);
    if (m_queue.size() != 0) fail("log queue not drained");

    // a name of one attachment and a manual fence of the other on one tick
    count_before = refusals;
    step(name_of(TileA, ResultOmission), no_group, 1'b1, 1'b0, 16 + TileB);
    idle(4);
    if (refusals != count_before + 1 || !m_fence[TileA] || m_fence[16+TileB]) begin
      fail("manual fence on the tick of a name");
    end
    manual(1'b0, TileA);
  endtask

  // random decisions, groups and manual writes, spaced as diagnosis and the APB port allow
  task automatic random_run(input int unsigned ticks);
    int unsigned quiet;
    quiet = 0;
    for (int t = 0; t < ticks; t++) begin
      ppn_diag_name_t n;
      ppn_diag_group_t g;
      bit set_fence;
      bit clear_fence;
      int unsigned id;
      n = no_name;
      g = no_group;
      set_fence = 1'b0;
      clear_fence = 1'b0;
      id = $urandom % 128;
      if (quiet == 0 && $urandom % 6 == 0) begin
        if ($urandom % 2 == 0) begin
          int unsigned pick;
          pick = $urandom % 8;
          n = name_of((pick == 0) ? TileA : (pick == 1) ? TileB : (pick == 2) ? 16 + TileA :
                      (pick == 3) ? 16 + TileB : $urandom % NumRes, 1 + $urandom % 4);
        end else begin
          int unsigned ids[3];
          for (int i = 0; i < 3; i++) ids[i] = 60 + $urandom % 2 + 4 * i;
          if ($urandom % 2 == 0) begin
            int unsigned swap;
            swap = ids[0];
            ids[0] = ids[1];
            ids[1] = swap;
          end
          g = group_of(2 + $urandom % 2, ids[0], ids[1], ids[2]);
        end
        quiet = 8;
      end else if (quiet > 0) begin
        quiet--;
      end
      if (t % 2 == 0 && $urandom % 4 == 0) begin
        set_fence = $urandom % 2;
        clear_fence = !set_fence;
        if ($urandom % 2 == 0) id = $urandom % 32;
      end
      step(n, g, set_fence, clear_fence, id);
    end
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_recover: seed %0d", seed);

    period = 0;
    checks = 0;
    phase = "reset";
    no_name = '0;
    no_group = '0;
    named_in = '0;
    group_in = '0;
    mgr = '0;
    cycle_in = '0;
    m_fence = '0;
    m_fault = '0;
    exp_log = '0;
    exp_fenced = 1'b0;
    exp_ambiguous = 1'b0;
    exp_refused = 1'b0;
    m_named_valid = 1'b0;
    m_named_cls = 0;
    m_named_id = 0;
    m_group_valid = 1'b0;
    m_group_count = 0;
    m_group_ids = '{0, 0, 0};
    logs_seen = 0;
    fences_applied = 0;
    refusals = 0;
    groups_logged = 0;
    groups_repeated = 0;
    manual_applied = 0;
    for (int r = 0; r < NumRes; r++) begin
      m_table[r] = '0;
      table_in[r] = '0;
    end

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle(5);

    directed();
    phase = "random";
    random_run(20000);
    idle(10);
    if (refusals < 10 || groups_repeated < 10 || manual_applied < 10) fail("random run too quiet");

    $display("tb_recover: %0d checks, %0d log entries, %0d fences, %0d refusals, %0d groups logged, %0d repeated",
             checks, logs_seen, fences_applied + manual_applied, refusals, groups_logged,
             groups_repeated);
    $display("PASS tb_recover");
    $finish;
  end

endmodule
