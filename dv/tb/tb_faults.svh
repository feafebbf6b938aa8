// the sweep: a permanent fault from tick 0 of SweepFaultCycle, watched for up to SweepCycles cycles
localparam int SweepFaultCycle = 2;
localparam int SweepCycles = 8;
localparam int SweepRuns = FaultKinds * NumResources;
localparam int DetectTarget = 2;
localparam int LocalTarget = 8;
localparam int GroupLimit = 3;

// ticks after a result is due before the registers are read
localparam int PollMargin = 16;

// ticks from the end of a sweep fault to the read of the error counters, past the last head in flight
localparam int CounterSettle = 64;

// what the manager shows after an evaluation
typedef struct {
  logic [31:0] records;
  logic [31:0] named;
  logic [31:0] group;
  logic [79:0] fenced;
} diag_view_t;

// one sweep run; cycles are counted from the fault's cycle, -1 for no result
typedef struct {
  int run;
  int kind;
  int res;
  int model_detect;
  int model_records;
  int model_local_cycle;
  int model_local_kind;
  int model_named;
  int model_class;
  int model_group_count;
  int model_group[GroupLimit];
  int detect;
  int records;
  int local_cycle;
  int local_kind;
  int named;
  int named_class;
  int group_count;
  int group[GroupLimit];
  int fenced;
  int changed;
  int model_linked;
} sweep_row_t;

// TT traffic per tile: heads handed to the guardian and whole messages off the eject link
longint sent_heads[N];
longint ejected_tails[N];

for (genvar t = 0; t < N; t++) begin : gen_traffic
  initial begin
    sent_heads[t] = 0;
    ejected_tails[t] = 0;
  end

  always @(posedge clk_noc) begin
    ppn_flit_t sent;
    ppn_flit_t ejected;
    sent = dut.gen_tile[t].u_tile.ni_flit;
    ejected = dut.router_out_flit[t][PortLocal];
    if (sent.valid === 1'b1 && sent.cls == ClassTt && sent.head) sent_heads[t]++;
    if (ejected.valid === 1'b1 && ejected.cls == ClassTt && ejected.tail && !ejected.poison) ejected_tails[t]++;
  end
end

class tb_fault_tests extends tb_fault_site;
  // FAULT_LOG entries popped since the bring-up
  logic [31:0] log_entries[$];
  int sweep_eval_tick;

  // The firmware's load with only the time master's BE routes, which carry the start-up syncs; no fault test sends BE
  // traffic. A staged word already holding the value is not written again, since the two staged words are shared by
  // every tile and entry.
  task automatic fault_load(input string path, input int bank, output tb_image image);
    int status;
    int eval_tick;
    logic [31:0] staged[2];
    bit staged_known = 0;

    image  = null;
    status = ppn_model_load(path);
    if (status != 0) begin
      fail($sformatf("%s: model refused it (%0d: %s)", path, status, ppn_model_error()));
      return;
    end
    eval_tick = ppn_model_eval_tick();
    if (eval_tick < 0) begin
      fail($sformatf("%s holds no eval line", path));
      return;
    end
    image = new(path);
    apb.write_ok(RegSchedBankSel, bank);
    for (int tile = 0; tile < N; tile++) begin
      for (int entry = 0; entry < ppn_model_entry_count(tile); entry++) begin
        for (int word = 0; word < 2; word++) begin
          logic [31:0] value = ppn_model_entry_word(tile, entry, word);
          if (!staged_known || staged[word] != value) apb.write_ok(entry_reg(tile, entry, word), value);
          staged[word] = value;
        end
        staged_known = 1;
        apb.write_ok(entry_reg(tile, entry, 2), ppn_model_entry_word(tile, entry, 2));
      end
      for (int index = 0; index < ppn_model_window_count(tile); index++)
        apb.write_ok(window_reg(tile, index), ppn_model_window(tile, index));
      for (int mode = 0; mode < NumModes; mode++) apb.write_ok(guard_root_reg(tile, mode), ppn_model_guard_root(tile, mode));
    end
    for (int dst = 0; dst < N; dst++)
      apb.write_ok(be_route_reg(Cfg.time_master, dst), ppn_model_be_route(Cfg.time_master, dst));
    apb.write_ok(bank ? RegCycleLen1 : RegCycleLen0, image.cycle_len);
    apb.write_ok(bank ? RegEvalTick1 : RegEvalTick0, eval_tick);
    sweep_eval_tick = eval_tick;
  endtask

  task automatic noc_reset_pulse();
    @(negedge clk_noc);
    rst_noc_n = 1'b0;
    scoreboard.clear();
    noc_cycles(8);
    rst_noc_n = 1'b1;
    noc_cycles(16);
  endtask

  // load, start and attach the timeline; every fault test runs from here
  task automatic fault_bring_up(input string path, input bit first, output tb_image image);
    tb_image images[$];
    bit ok;

    if (first) power_on_reset();
    else noc_reset_pulse();
    fault_load(path, 1, image);
    if (image == null) return;
    images.push_back(image);
    write_all_tx(images);
    firmware_commit(1, ok);
    if (!ok) begin
      image = null;
      return;
    end
    scoreboard.start(last_epoch, image);
    log_entries.delete();
  endtask

  function automatic longint cycle_of_edge(longint edge_count);
    return scoreboard.timeline.cycle_at(scoreboard.now_of(edge_count) + NetTickLead);
  endfunction

  function automatic int tick_of_edge(longint edge_count);
    longint now = scoreboard.now_of(edge_count) + NetTickLead;
    return int'(now - scoreboard.timeline.cycle_start(scoreboard.timeline.cycle_at(now)));
  endfunction

  // the tick on which the registers show the evaluation of a cycle
  function automatic longint poll_time(longint cycle);
    return scoreboard.timeline.cycle_start(cycle) + sweep_eval_tick + DiagEvalTicks + PollMargin;
  endfunction

  task automatic diag_read(output diag_view_t view);
    logic [31:0] count;
    logic [31:0] word;
    apb.read_ok(RegDiagRecords, view.records);
    apb.read_ok(RegDiagNamed, view.named);
    apb.read_ok(RegDiagGroup, view.group);
    apb.read_ok(RegFenced0, word);
    view.fenced[31:0] = word;
    apb.read_ok(RegFenced0 + 4, word);
    view.fenced[63:32] = word;
    apb.read_ok(RegFenced0 + 8, word);
    view.fenced[79:64] = word[15:0];
    apb.read_ok(RegFaultLogCount, count);
    for (int i = 0; i < int'(count[4:0]); i++) begin
      apb.read_ok(RegFaultLog, word);
      if (!word[31]) fail($sformatf("FAULT_LOG read 0x%08h with %0d entries waiting", word, count[4:0]));
      else log_entries.push_back(word);
    end
  endtask

  function automatic int group_count_of(logic [31:0] group);
    return group[31] ? int'(group[25:24]) : 0;
  endfunction

  function automatic int group_member(logic [31:0] group, int index);
    case (index)
      0: return int'(group[6:0]);
      1: return int'(group[14:8]);
      default: return int'(group[22:16]);
    endcase
  endfunction

  function automatic string group_text(logic [31:0] group);
    string text = "";
    for (int i = 0; i < group_count_of(group); i++) text = {text, (i == 0) ? "" : ", ", res_name(group_member(group, i))};
    return text;
  endfunction

  function automatic bit log_has(int cls, int res);
    foreach (log_entries[i]) if (int'(log_entries[i][30:28]) == cls && int'(log_entries[i][27:21]) == res) return 1;
    return 0;
  endfunction

  function automatic string log_text();
    string text = "";
    foreach (log_entries[i])
      text = {
        text,
        $sformatf(
            "%s%s %s cycle %0d",
            (i == 0) ? "" : "; ",
            result_name(
                int'(log_entries[i][30:28])
            ),
            res_name(
                int'(log_entries[i][27:21])
            ),
            log_entries[i][20:0]
        )
      };
    return (text == "") ? "empty" : text;
  endfunction

  task automatic read_suspicion(int res, output int value);
    logic [31:0] word;
    apb.write_ok(RegDiagSuspSel, res);
    apb.read_ok(RegDiagSusp, word);
    value = int'(word[7:0]);
  endtask

  // waits for the evaluations of up to a number of cycles until a name appears
  task automatic wait_for_name(longint first_cycle, int cycles, output longint named_cycle, output diag_view_t view);
    named_cycle = -1;
    for (longint cycle = first_cycle; cycle < first_cycle + cycles; cycle++) begin
      wait_until_now(poll_time(cycle));
      diag_read(view);
      if (view.named[31]) begin
        named_cycle = cycle;
        return;
      end
    end
  endtask

  // the expected outcome of an exact name: the register, the fence and its log entry
  task automatic check_named(int res, int cls, longint named_cycle, diag_view_t view);
    if (!view.named[31]) begin
      fail($sformatf("%s never named (DIAG_NAMED 0x%08h, DIAG_GROUP 0x%08h: %s)", res_name(res), view.named,
                     view.group, group_text(view.group)));
      return;
    end
    if (int'(view.named[6:0]) != res || int'(view.named[10:8]) != cls)
      fail($sformatf("DIAG_NAMED shows %s class %s, %s class %s expected", res_name(int'(view.named[6:0])),
                     result_name(int'(view.named[10:8])), res_name(res), result_name(cls)));
    if (!view.fenced[res]) fail($sformatf("%s named in cycle %0d but not fenced (FENCED 0x%020h)", res_name(res),
                                          named_cycle, view.fenced));
    if ((view.fenced & ~(80'b1 << res)) != 0)
      fail($sformatf("FENCED 0x%020h, only %s expected", view.fenced, res_name(res)));
    if (!log_has(cls, res)) fail($sformatf("no FAULT_LOG entry for %s (log: %s)", res_name(res), log_text()));
    note($sformatf("%s named and fenced in cycle %0d, log: %s", res_name(res), named_cycle, log_text()));
  endtask

  // every tile still runs in step: no tile stopped or fail-silent, and the time registers agree
  task automatic check_running(string phase, logic [15:0] cut_expected);
    logic [31:0] value;
    apb.read_ok(RegTileStopped, value);
    if (value[15:0] != 0) fail($sformatf("%s: TILE_STOPPED 0x%04h", phase, value[15:0]));
    apb.read_ok(RegTileFailsilent, value);
    if (value[15:0] != 0) fail($sformatf("%s: TILE_FAILSILENT 0x%04h", phase, value[15:0]));
    apb.read_ok(RegTileRunning, value);
    if (value[15:0] != 16'hFFFF) fail($sformatf("%s: TILE_RUNNING 0x%04h", phase, value[15:0]));
    apb.read_ok(RegTileCutoff, value);
    if (value[15:0] != cut_expected)
      fail($sformatf("%s: TILE_CUTOFF 0x%04h, 0x%04h expected", phase, value[15:0], cut_expected));
    for (int t = 0; t < N; t++) begin
      apb.read_ok(tile_reg(t, TileStat), value);
      if (!value[TileStatusRunning] || !value[TileStatusTimeValid] || value[TileStatusFailSilent])
        fail($sformatf("%s: tile %0d TILE_STAT 0x%08h, running with valid time expected", phase, t, value));
    end
    check_time_registers();
  endtask

  // every tile but the listed ones sends and receives TT messages over a number of cycles
  task automatic check_traffic(string phase, int cycles, logic [15:0] silent);
    longint sent[N];
    longint ejected[N];
    for (int t = 0; t < N; t++) begin
      sent[t] = sent_heads[t];
      ejected[t] = ejected_tails[t];
    end
    wait_cycles_of_schedule(cycles);
    for (int t = 0; t < N; t++) begin
      if (silent[t]) continue;
      if (sent_heads[t] == sent[t]) fail($sformatf("%s: tile %0d sent no TT message in %0d cycles", phase, t, cycles));
      if (ejected_tails[t] == ejected[t])
        fail($sformatf("%s: tile %0d received no TT message in %0d cycles", phase, t, cycles));
    end
  endtask

  // suspicion and charge counters of a list of resources
  task automatic read_charges(int resources[$], output int counts[$]);
    counts.delete();
    foreach (resources[i]) begin
      logic [31:0] value;
      apb.read_ok(RegFaultCount + 4 * resources[i], value);
      counts.push_back(int'(value[15:0]));
    end
  endtask

  // resources next to a router: its tile, the neighbour routers and tiles, and every link of those routers
  function automatic void neighbourhood(int router, ref int resources[$]);
    int routers[$];
    resources.delete();
    routers.push_back(router);
    for (int p = 0; p < 4; p++) if (mesh_neighbour(Cfg, router, p) != N) routers.push_back(mesh_neighbour(Cfg, router, p));
    foreach (routers[i]) begin
      resources.push_back(routers[i]);
      resources.push_back(RouterResBase + routers[i]);
    end
    foreach (routers[i])
      for (int p = 0; p < 4; p++) begin
        int other = mesh_neighbour(Cfg, routers[i], p);
        if (other == N) continue;
        resources.push_back(link_res_id(Cfg, routers[i], p));
        resources.push_back(link_res_id(Cfg, other, port_opposite(p)));
      end
    resources = resources.unique();
  endfunction

  function automatic string sweep_row_text(sweep_row_t row);
    return $sformatf(
        "row %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
        row.run, row.kind, row.res, row.model_detect, row.model_records, row.model_local_cycle, row.model_local_kind,
        row.model_named, row.model_class, row.model_group_count, row.model_group[0], row.model_group[1],
        row.model_group[2], row.detect, row.records, row.local_cycle, row.local_kind, row.named, row.named_class,
        row.group_count, row.group[0], row.group[1], row.group[2], row.fenced, row.changed, row.model_linked);
  endfunction

  function automatic bit sweep_row_parse(string line, output sweep_row_t row);
    string word;
    int fields;
    fields = $sscanf(
        line,
        "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        word,
        row.run,
        row.kind,
        row.res,
        row.model_detect,
        row.model_records,
        row.model_local_cycle,
        row.model_local_kind,
        row.model_named,
        row.model_class,
        row.model_group_count,
        row.model_group[0],
        row.model_group[1],
        row.model_group[2],
        row.detect,
        row.records,
        row.local_cycle,
        row.local_kind,
        row.named,
        row.named_class,
        row.group_count,
        row.group[0],
        row.group[1],
        row.group[2],
        row.fenced,
        row.changed,
        row.model_linked
    );
    return fields == 27 && word == "row";
  endfunction

  // the first result of either kind, -1 when neither came
  function automatic int first_detect(sweep_row_t row);
    if (row.detect < 0) return row.records;
    if (row.records < 0) return row.detect;
    return (row.detect < row.records) ? row.detect : row.records;
  endfunction

  function automatic bit in_group(sweep_row_t row);
    for (int i = 0; i < row.group_count && i < GroupLimit; i++) if (row.group[i] == row.res) return 1;
    return 0;
  endfunction

  // exact, ambiguous with the faulty resource in the group, or anything else
  localparam int OutcomeExact = 0;
  localparam int OutcomeGroup = 1;
  localparam int OutcomeOther = 2;

  function automatic int sweep_outcome(sweep_row_t row);
    if (row.local_kind == EvalNamed && row.named == row.res && row.local_cycle + 1 <= LocalTarget) return OutcomeExact;
    if (row.local_kind == EvalGroup && in_group(row) && row.group_count <= GroupLimit) return OutcomeGroup;
    return OutcomeOther;
  endfunction

  function automatic bit sweep_model_agrees(sweep_row_t row);
    if (!row.model_linked) return 0;
    if (row.model_detect != row.detect || row.model_records != row.records) return 0;
    if (row.model_local_kind != row.local_kind || row.model_local_cycle != row.local_cycle) return 0;
    if (row.local_kind == EvalNamed) return row.model_named == row.named && row.model_class == row.named_class;
    if (row.local_kind == EvalGroup) begin
      if (row.model_group_count != row.group_count) return 0;
      for (int i = 0; i < row.group_count && i < GroupLimit; i++) if (row.model_group[i] != row.group[i]) return 0;
    end
    return 1;
  endfunction

  function automatic string local_text(int kind, int cycle, int named, int cls, int count, int group[GroupLimit]);
    string text;
    if (kind == EvalNamed) return $sformatf("named %s (%s) after %0d cycles", res_name(named), result_name(cls), cycle + 1);
    if (kind != EvalGroup) return "not localized";
    text = "group";
    for (int i = 0; i < count && i < GroupLimit; i++) text = {text, (i == 0) ? " " : ", ", res_name(group[i])};
    return $sformatf("%s after %0d cycles", text, cycle + 1);
  endfunction

  function automatic string sweep_row_summary(sweep_row_t row);
    return $sformatf(
        "run %0d %s at %s: detected %s, records %s, %s; model: detected %s, %s",
        row.run,
        fault_kind_name(
            row.kind
        ),
        res_name(
            row.res
        ),
        (row.detect < 0) ? "never" : $sformatf("after %0d cycles", row.detect + 1),
        (row.records < 0) ? "none" : $sformatf("after %0d cycles", row.records + 1),
        local_text(
            row.local_kind, row.local_cycle, row.named, row.named_class, row.group_count, row.group
        ),
        row.model_linked ? ((row.model_detect < 0) ? "never" : $sformatf("after %0d cycles", row.model_detect + 1)) :
            "not linked",
        row.model_linked ? local_text(
            row.model_local_kind,
            row.model_local_cycle,
            row.model_named,
            row.model_class,
            row.model_group_count,
            row.model_group
        ) : "-"
    );
  endfunction

  // one fault of the sweep, from a NoC reset to the release
  task automatic sweep_run(input string path, input int run, input bit first, output sweep_row_t row);
    tb_image image;
    diag_view_t view;
    longint fault_time;
    longint stop_time;
    logic [31:0] last_group = '0;
    bit done = 0;

    row.run = run;
    row.kind = sweep_kind(run % FaultKinds);
    row.res = run / FaultKinds;
    row.detect = -1;
    row.records = -1;
    row.local_cycle = -1;
    row.local_kind = EvalNone;
    row.named = -1;
    row.named_class = -1;
    row.group_count = 0;
    for (int i = 0; i < GroupLimit; i++) row.group[i] = -1;
    row.fenced = 0;
    row.changed = 0;
    row.model_linked = 0;
    row.model_detect = -1;
    row.model_records = -1;
    row.model_local_cycle = -1;
    row.model_local_kind = EvalNone;
    row.model_named = -1;
    row.model_class = -1;
    row.model_group_count = 0;
    for (int i = 0; i < GroupLimit; i++) row.model_group[i] = -1;

    arm_watchdog(400000);
    fault_bring_up(path, first, image);
    if (image == null) return;
    arm_watchdog(longint'(SweepFaultCycle + SweepCycles + 2) * image.cycle_len + 20000);

    // the model's prediction
    begin
      model_fault_t model;
      if (model_fault(row.kind, row.res, SweepFaultCycle, SweepCycles, image, model) != 0)
        fail($sformatf("run %0d: the model's fault simulation refused the run", run));
      else begin
        row.model_linked = 1;
        row.model_detect = (model.detect >= 0) ? model.detect - SweepFaultCycle : -1;
        row.model_records = (model.records >= 0) ? model.records - SweepFaultCycle : -1;
        row.model_local_cycle = (model.local_cycle >= 0) ? model.local_cycle - SweepFaultCycle : -1;
        row.model_local_kind = model.local_kind;
        row.model_named = model.named;
        row.model_class = model.named_class;
        row.model_group_count = model.group_count;
        for (int i = 0; i < GroupLimit; i++) row.model_group[i] = model.group[i];
      end
    end

    // the fault, from tick 0 of its cycle
    fail_watch_start();
    fault_time = scoreboard.timeline.cycle_start(SweepFaultCycle);
    wait_until_now(fault_time - 4);
    fault_inject(row.kind, row.res, edge_of_now(fault_time));

    for (longint cycle = SweepFaultCycle; cycle < SweepFaultCycle + SweepCycles && !done; cycle++) begin
      wait_until_now(poll_time(cycle));
      diag_read(view);
      if (view.records != 0 && row.records < 0) row.records = int'(cycle - SweepFaultCycle);
      if (view.named[31]) begin
        row.local_kind = EvalNamed;
        row.local_cycle = int'(cycle - SweepFaultCycle);
        row.named = int'(view.named[6:0]);
        row.named_class = int'(view.named[10:8]);
        done = 1;
      end else if (view.group[31]) begin
        if (row.local_kind != EvalGroup || view.group != last_group) begin
          row.local_kind = EvalGroup;
          row.local_cycle = int'(cycle - SweepFaultCycle);
          row.group_count = group_count_of(view.group);
          for (int i = 0; i < GroupLimit; i++) row.group[i] = (i < row.group_count) ? group_member(view.group, i) : -1;
        end
        last_group = view.group;
      end
    end

    // end on a known tick, which the model's second run takes for the error counters
    stop_time = scoreboard.now_of(noc_cycle) + NetTickLead + 4;
    fault_end_at(edge_of_now(stop_time));
    wait_until_now(stop_time + 2);
    fail_watch = 0;
    row.changed = fault_flits_changed(row.res, row.kind);
    ni_driver_summary(row.res, row.kind);
    fault_release();

    // a failure before the fault is a false alarm
    if (fail_first_edge >= 0) begin
      longint cycle = cycle_of_edge(fail_first_edge);
      if (fail_first_edge < edge_of_now(fault_time))
        fail($sformatf("run %0d: monitor failure in cycle %0d, before the fault", run, cycle));
      row.detect = int'(cycle - SweepFaultCycle);
    end

    // a name is fenced, or its refusal is logged
    if (row.local_kind == EvalNamed) begin
      if (view.fenced[row.named]) row.fenced = 1;
      else if (log_has(LogClassRefused, row.named)) row.fenced = 2;
      else fail($sformatf("run %0d: %s named but neither fenced nor refused (log: %s)", run, res_name(row.named),
                          log_text()));
      if (!log_has(row.named_class, row.named) && row.fenced == 1)
        fail($sformatf("run %0d: %s fenced without its FAULT_LOG entry (log: %s)", run, res_name(row.named),
                       log_text()));
    end
    if (row.changed == 0) note($sformatf("run %0d: the fault changed no flit at %s", run, res_name(row.res)));
    if (row.model_linked && !sweep_model_agrees(row))
      fail($sformatf("run %0d: design and model differ: %s", run, sweep_row_summary(row)));
    sweep_error_counters(row, image, stop_time);
  endtask

  // ROUTE_ERRORS of every tile against the model's run of the same fault with the same end. The sweep sends no BE
  // packet, and its faults neither change a flit's class nor touch a schedule word or window, so SCHED_ERRORS,
  // BE_DISCARDS and BE_REJECTS must read zero.
  task automatic sweep_error_counters(sweep_row_t row, tb_image image, longint stop_time);
    model_fault_t model;
    longint end_cycle = scoreboard.timeline.cycle_at(stop_time);
    int end_tick = int'(stop_time - scoreboard.timeline.cycle_start(end_cycle));
    int expected;
    logic [31:0] value;
    string seen = "";

    wait_until_now(stop_time + CounterSettle);
    if (model_fault(row.kind, row.res, SweepFaultCycle, int'(end_cycle) + 2 - SweepFaultCycle, image, model, 0, 1,
                    end_cycle, end_tick) != 0) begin
      fail($sformatf("run %0d: the model's fault simulation refused the run ended in cycle %0d tick %0d", row.run,
                     end_cycle, end_tick));
      return;
    end
    for (int kind = 0; kind < ErrorCounters; kind++)
      for (int t = 0; t < N; t++) begin
        expected = (kind == CountRoute) ? ppn_model_sim_route_errors(t) : 0;
        apb.read_ok(tile_reg(t, error_counter_reg(kind)), value);
        if (value != 32'(expected))
          fail($sformatf("run %0d: tile %0d %s %0d, %0d expected from the model", row.run, t, error_counter_name(kind),
                         value, expected));
        if (value != 0) seen = {seen, $sformatf(" tile %0d %s %0d", t, error_counter_name(kind), value)};
      end
    if (seen != "") note($sformatf("run %0d: fault ended in cycle %0d tick %0d, error counters:%s", row.run, end_cycle,
                                   end_tick, seen));
  endtask

  function automatic string cycles_text(int count, int total, int maximum);
    if (count == 0) return "     -";
    return $sformatf("%4.1f/%0d", real'(total) / count, maximum);
  endfunction

  // the customer's table, and the targets over all 320 runs
  function automatic void sweep_table(sweep_row_t rows[$], bit check_targets);
    int runs[FaultKinds][3];
    int detected[FaultKinds][3];
    int detected_in[FaultKinds][3];
    int exact[FaultKinds][3];
    int ambiguous[FaultKinds][3];
    int other[FaultKinds][3];
    int missed[FaultKinds][3];
    int detect_sum[FaultKinds][3];
    int detect_max[FaultKinds][3];
    int local_sum[FaultKinds][3];
    int local_max[FaultKinds][3];
    int local_count[FaultKinds][3];
    int total_detected_in = 0;
    int total_exact = 0;
    int total_rest_bad = 0;
    int total_model_bad = 0;
    int total = rows.size();

    foreach (runs[k, s]) begin
      runs[k][s] = 0;
      detected[k][s] = 0;
      detected_in[k][s] = 0;
      exact[k][s] = 0;
      ambiguous[k][s] = 0;
      other[k][s] = 0;
      missed[k][s] = 0;
      detect_sum[k][s] = 0;
      detect_max[k][s] = 0;
      local_sum[k][s] = 0;
      local_max[k][s] = 0;
      local_count[k][s] = 0;
    end
    foreach (rows[i]) begin
      sweep_row_t row = rows[i];
      int k = row.kind - FaultDrop;
      int s = res_type(row.res);
      int first = first_detect(row);
      int outcome = sweep_outcome(row);
      runs[k][s]++;
      if (first >= 0) begin
        detected[k][s]++;
        detect_sum[k][s] += first + 1;
        if (first + 1 > detect_max[k][s]) detect_max[k][s] = first + 1;
        if (first + 1 <= DetectTarget) begin
          detected_in[k][s]++;
          total_detected_in++;
        end
      end else missed[k][s]++;
      if (outcome == OutcomeExact) begin
        exact[k][s]++;
        total_exact++;
      end else if (outcome == OutcomeGroup) ambiguous[k][s]++;
      else begin
        other[k][s]++;
        total_rest_bad++;
      end
      if (row.local_kind != EvalNone) begin
        local_count[k][s]++;
        local_sum[k][s] += row.local_cycle + 1;
        if (row.local_cycle + 1 > local_max[k][s]) local_max[k][s] = row.local_cycle + 1;
      end
      if (!sweep_model_agrees(row)) total_model_bad++;
    end

    $display("FAULT SWEEP: %0d runs, permanent faults from tick 0 of cycle %0d, watched for up to %0d cycles", total,
             SweepFaultCycle, SweepCycles);
    $display("FAULT SWEEP: cycles count the fault's own cycle as 1; mean/max over the runs with that result");
    $display("FAULT SWEEP: %-9s %-7s %5s %9s %7s %6s %10s %6s %7s %13s %13s", "kind", "site", "runs", "detected",
             "in 2", "exact", "ambiguous", "other", "missed", "detect cyc", "local cyc");
    for (int k = 0; k < FaultKinds; k++)
      for (int s = 0; s < 3; s++)
        $display("FAULT SWEEP: %-9s %-7s %5d %9d %7d %6d %10d %6d %7d %13s %13s", fault_kind_name(sweep_kind(k)), res_type_name(s),
                 runs[k][s], detected[k][s], detected_in[k][s], exact[k][s], ambiguous[k][s], other[k][s],
                 missed[k][s], cycles_text(detected[k][s], detect_sum[k][s], detect_max[k][s]),
                 cycles_text(local_count[k][s], local_sum[k][s], local_max[k][s]));
    foreach (rows[i]) begin
      if (first_detect(rows[i]) < 0) $display("FAULT SWEEP MISSED: %s", sweep_row_summary(rows[i]));
      else if (sweep_outcome(rows[i]) == OutcomeGroup) $display("FAULT SWEEP AMBIGUOUS: %s", sweep_row_summary(rows[i]));
      else if (sweep_outcome(rows[i]) == OutcomeOther) $display("FAULT SWEEP NOT LOCALIZED: %s", sweep_row_summary(rows[i]));
      if (!sweep_model_agrees(rows[i])) $display("FAULT SWEEP MODEL DIFFERS: %s", sweep_row_summary(rows[i]));
    end
    if (!check_targets) return;

    $display("FAULT SWEEP TARGET: detected within %0d cycles: %0d of %0d (%0.1f%%), at least 99%% required", DetectTarget,
             total_detected_in, total, total ? 100.0 * total_detected_in / total : 0.0);
    $display("FAULT SWEEP TARGET: localized exactly within %0d cycles: %0d of %0d (%0.1f%%), at least 90%% required",
             LocalTarget, total_exact, total, total ? 100.0 * total_exact / total : 0.0);
    $display("FAULT SWEEP TARGET: not exact and not in a group of at most %0d with the faulty resource: %0d", GroupLimit,
             total_rest_bad);
    if (total != SweepRuns) fail($sformatf("%0d sweep rows, %0d expected", total, SweepRuns));
    if (100 * total_detected_in < 99 * total) fail("fewer than 99% of the faults detected within two cycles");
    if (100 * total_exact < 90 * total) fail("fewer than 90% of the faults localized exactly within eight cycles");
    if (total_rest_bad != 0) fail($sformatf("%0d faults neither localized exactly nor left in a group", total_rest_bad));
    if (total_model_bad != 0) fail($sformatf("%0d runs differ from the model or were not compared", total_model_bad));
  endfunction

  // fault_sweep: every kind at every resource, or the shard +SHARD=i of +SHARDS=n
  task automatic fault_sweep();
    string path = case_path("IMAGE", "sweep.txt");
    string out_path = "";
    sweep_row_t rows[$];
    int shard = 0;
    int shards = 1;
    int only = -1;
    int fd = 0;
    bit first = 1;

    void'($value$plusargs("SHARD=%d", shard));
    void'($value$plusargs("SHARDS=%d", shards));
    void'($value$plusargs("SWEEP_ONLY=%d", only));
    void'($value$plusargs("SWEEP_OUT=%s", out_path));
    if (shards < 1 || shard < 0 || shard >= shards) begin
      fail($sformatf("shard %0d of %0d", shard, shards));
      return;
    end
    // a failing run must not end the sweep early, or the table would miss rows
    if (!$test$plusargs("ERROR_LIMIT=")) error_limit = 1 << 30;
    if (out_path != "") begin
      fd = $fopen(out_path, "w");
      if (fd == 0) begin
        fail($sformatf("cannot write %s", out_path));
        return;
      end
      $fdisplay(fd, "# fault_sweep shard %0d of %0d, seed %0d, image %s", shard, shards, seed, path);
      $fflush(fd);
    end

    for (int run = shard; run < SweepRuns; run += shards) begin
      sweep_row_t row;
      if (only >= 0 && run != only) continue;
      sweep_run(path, run, first, row);
      first = 0;
      rows.push_back(row);
      $display("SWEEP %s", sweep_row_summary(row));
      if (fd != 0) begin
        $fdisplay(fd, "%s", sweep_row_text(row));
        $fflush(fd);
      end
    end
    if (fd != 0) $fclose(fd);
    sweep_table(rows, shards == 1 && only < 0);
    if (shards > 1 || only >= 0) note("partial sweep: the targets are checked by fault_sweep_table over all shards");
  endtask

  // fault_sweep_table: the shard files <name>.shard<i>.txt in +SWEEP_DIR, one table and the targets
  task automatic fault_sweep_table();
    string dir = "";
    int shards = 0;
    int seen[SweepRuns];
    sweep_row_t by_run[SweepRuns];
    sweep_row_t rows[$];

    if (!$value$plusargs("SWEEP_DIR=%s", dir) || !$value$plusargs("SHARDS=%d", shards)) begin
      fail("fault_sweep_table needs +SWEEP_DIR=<dir> and +SHARDS=<n>");
      return;
    end
    foreach (seen[i]) seen[i] = 0;
    for (int i = 0; i < shards; i++) begin
      string file = $sformatf("%s/fault_sweep.shard%0d.txt", dir, i);
      int fd = $fopen(file, "r");
      string line;
      if (fd == 0) begin
        fail($sformatf("cannot read %s", file));
        continue;
      end
      while ($fgets(line, fd) != 0) begin
        sweep_row_t row;
        if (line.len() == 0 || line[0] == "#" || line == "\n") continue;
        if (!sweep_row_parse(line, row)) begin
          fail($sformatf("%s: unreadable line %s", file, line));
          continue;
        end
        if (row.run < 0 || row.run >= SweepRuns) fail($sformatf("%s: run %0d out of range", file, row.run));
        else if (seen[row.run] != 0) fail($sformatf("%s: run %0d appears twice", file, row.run));
        else begin
          seen[row.run] = 1;
          by_run[row.run] = row;
        end
      end
      $fclose(fd);
    end
    foreach (seen[i]) begin
      if (seen[i] == 0)
        fail($sformatf("sweep run %0d (%s at %s) has no row", i, fault_kind_name(sweep_kind(i % FaultKinds)), res_name(i / FaultKinds)));
      else rows.push_back(by_run[i]);
    end
    sweep_table(rows, 1);
  endtask

  // fault_master_tile: the time master's injection drops everything, the others keep time
  task automatic fault_master_tile();
    tb_image image;
    diag_view_t view;
    longint fault_time;
    longint named_cycle;
    int master = Cfg.time_master;

    arm_watchdog(400000);
    fault_bring_up(case_path("IMAGE", "sweep.txt"), 1, image);
    if (image == null) return;
    arm_watchdog(longint'(SweepFaultCycle + SweepCycles + 12) * image.cycle_len + 100000);
    check_running("before the fault", 16'h0000);

    fault_time = scoreboard.timeline.cycle_start(SweepFaultCycle);
    wait_until_now(fault_time - 4);
    fault_inject(FaultDrop, master, edge_of_now(fault_time));
    wait_for_name(SweepFaultCycle, SweepCycles, named_cycle, view);
    check_named(master, 1, named_cycle, view);

    // no sync leaves the master any more, yet every tile keeps its time
    check_running("master fenced", 16'(1 << master));
    wait_cycles_of_schedule(4);
    check_running("four cycles after the fence", 16'(1 << master));
    check_traffic("master fenced", 2, 16'(1 << master));
    if (fault_flits_changed(master, FaultDrop) == 0) fail("the master's injection carried no flit while the fault was on");
    ni_driver_summary(master, FaultDrop);
    fault_release();
    check_error_counters();
  endtask

  // one attachment's router dies; the other attachment names it, fences it, and refuses its own fence
  task automatic router_fault_phase(int router, int other, bit first);
    tb_image image;
    diag_view_t view;
    longint fault_time;
    longint named_cycle;
    logic [31:0] value;
    int res = RouterResBase + router;
    int other_res = RouterResBase + other;
    int targets[$] = '{other_res, other};
    bit err;

    arm_watchdog(400000);
    fault_bring_up(case_path("IMAGE", "sweep.txt"), first, image);
    if (image == null) return;
    arm_watchdog(longint'(SweepFaultCycle + SweepCycles + 12) * image.cycle_len + 100000);

    fault_time = scoreboard.timeline.cycle_start(SweepFaultCycle);
    wait_until_now(fault_time - 4);
    fault_inject(FaultDrop, res, edge_of_now(fault_time));
    wait_for_name(SweepFaultCycle, SweepCycles, named_cycle, view);
    check_named(res, 1, named_cycle, view);

    // every other tile keeps sending
    check_running($sformatf("router %0d fenced", router), 16'(1 << router));
    check_traffic($sformatf("router %0d fenced", router), 3, 16'(1 << router));

    // the last working attachment, by router or by tile, is never fenced
    log_entries.delete();
    apb.write_ok(RegIrqStatus, 32'hFFFF_FFFF);
    foreach (targets[i]) begin
      int target = targets[i];
      apb.apb_write(RegFenceSet, target, err);
      noc_cycles(16);
      diag_read(view);
      if (view.fenced[target]) fail($sformatf("manual fence of %s, the last attachment, was applied", res_name(target)));
      if (!log_has(LogClassRefused, target))
        fail($sformatf("manual fence of %s: no refusal in FAULT_LOG (log: %s)", res_name(target), log_text()));
    end
    apb.read_ok(RegIrqStatus, value);
    if (!value[IrqFenceRefused]) fail($sformatf("IRQ_STATUS 0x%08h after refused fences, FENCE_REFUSED expected", value));
    check_running($sformatf("router %0d fenced, fences at %0d refused", router, other), 16'(1 << router));
    if (fault_flits_changed(res, FaultDrop) == 0) fail($sformatf("router %0d carried no flit while the fault was on", router));
    fault_release();
    check_error_counters();
  endtask

  // diag_router_fault: router 5, then after a NoC reset router 10
  task automatic diag_router_fault();
    router_fault_phase(Cfg.mgr_tile_a, Cfg.mgr_tile_b, 1);
    router_fault_phase(Cfg.mgr_tile_b, Cfg.mgr_tile_a, 0);
  endtask

  // A one-flit transient must leave nothing behind: it charges each resource at most once, names and fences nothing,
  // and every suspicion returns to zero. The failures and records it causes are the model's for the same flit, which
  // can be more than one message when the damaged packet runs into the next one.
  task automatic transient_phase(tb_image image, int kind, int res, int pick, longint from_time);
    model_fault_t model;
    diag_view_t view;
    logic [31:0] value;
    int counts[$];
    int all[$];
    int charged = 0;
    int failures = 0;
    int hit_cycle = -1;
    int hit_tick = -1;
    int nets[$];
    longint guard_before;

    apb.read_ok(tile_reg((res < N) ? res : 0, TileGuardViolations), value);
    guard_before = value;
    fail_watch_start();
    wait_until_now(from_time - 4);
    fault_inject(kind, res, edge_of_now(from_time), 1, pick);

    // a whole cycle from the start, not only up to the boundary a few ticks on
    wait_until_now(from_time);
    wait_cycles_of_schedule(1);
    if (!fault_transient_done(res, kind)) begin
      fail($sformatf("the %s transient at %s never found its flit", fault_kind_name(kind), res_name(res)));
      fault_release();
      return;
    end
    ni_driver_summary(res, kind);
    fault_release();
    res_nets(res, kind, nets);
    foreach (nets[i])
      if (fault_hit_edge[nets[i]] >= 0) begin
        hit_cycle = int'(cycle_of_edge(fault_hit_edge[nets[i]]));
        hit_tick  = tick_of_edge(fault_hit_edge[nets[i]]);
      end
    note($sformatf("%s transient at %s in cycle %0d tick %0d, %0d flits changed", fault_kind_name(kind), res_name(res),
                   hit_cycle, hit_tick, fault_flits_changed(res, kind)));
    if (model_fault(kind, res, hit_cycle, 4, image, model, hit_tick, 0) != 0) begin
      fail("the model's fault simulation refused the transient");
      return;
    end
    if (model.failures < 1) fail($sformatf("the model predicts no failure for the transient at tick %0d", hit_tick));
    error_route_from_model();

    // long enough for the charge and its decay
    wait_until_now(poll_time(hit_cycle + 3));
    diag_read(view);
    fail_watch = 0;
    for (int t = 0; t < N; t++) failures += int'(fail_pulses[t]);
    if (failures != model.failures)
      fail($sformatf("%0d monitor failure results, the model predicts %0d", failures, model.failures));
    if (view.records != model.records_taken)
      fail($sformatf("DIAG_RECORDS %0d, the model predicts %0d", view.records, model.records_taken));
    if (model.local_kind != EvalNone) fail("the model names or groups after the transient");
    if (view.named[31]) fail($sformatf("DIAG_NAMED 0x%08h after a transient", view.named));
    if (view.group[31]) fail($sformatf("DIAG_GROUP 0x%08h after a transient (%s)", view.group, group_text(view.group)));
    if (view.fenced != 0) fail($sformatf("FENCED 0x%020h after a transient", view.fenced));
    if (log_entries.size() != 0) fail($sformatf("FAULT_LOG after a transient: %s", log_text()));
    check_running("after the transient", 16'h0000);
    if (res < N) begin
      apb.read_ok(tile_reg(res, TileGuardViolations), value);
      if (value == guard_before) fail($sformatf("tile %0d: the late tail was not counted as a guard violation", res));
    end

    // each resource charged at most once, and no suspicion left
    for (int r = 0; r < NumResources; r++) all.push_back(r);
    read_charges(all, counts);
    foreach (counts[r]) begin
      int suspicion;
      if (counts[r] > 1) fail($sformatf("%s charged at %0d evaluations by one transient", res_name(r), counts[r]));
      if (counts[r] != 0) charged++;
      read_suspicion(r, suspicion);
      if (suspicion != 0) fail($sformatf("%s suspicion %0d three cycles after the transient", res_name(r), suspicion));
    end
    note($sformatf("%0d resources charged once by the transient, every suspicion back to zero", charged));
    check_error_counters();
  endtask

  // transient_tile: a message's CRC tail leaves its tile one tick late, past its guard window
  task automatic transient_tile();
    tb_image image;
    int tile = 3;
    int chosen = -1;
    longint start;

    void'($value$plusargs("FAULT_TILE=%d", tile));
    arm_watchdog(400000);
    fault_bring_up(case_path("IMAGE", "sweep.txt"), 1, image);
    if (image == null) return;
    arm_watchdog(longint'(12) * image.cycle_len + 400000);

    // a probe from the tile with an idle tick after its tail, so the late tail overwrites nothing
    foreach (image.msgs[0][i]) begin
      tb_msg_t msg = image.msgs[0][i];
      bit idle_after = 1;
      if (msg.src != tile || msg.kind != KindProbe) continue;
      foreach (image.msgs[0][k])
        if (image.msgs[0][k].src == tile && image.msgs[0][k].instant == msg.instant + msg.words + 2) idle_after = 0;
      if (idle_after && chosen < 0) chosen = i;
    end
    if (chosen < 0) begin
      fail($sformatf("%s has no probe from tile %0d followed by an idle tick", image.path, tile));
      return;
    end

    // the NI presents the flits of an instant-i message on ticks i + 1 to i + F, so the first tail from i + 1 is its own
    start = scoreboard.timeline.cycle_start(2) + image.msgs[0][chosen].instant + 1;
    transient_phase(image, FaultDelay, tile, PickTail, start);
  endtask

  // transient_link: one payload flit vanishes on a link
  task automatic transient_link();
    tb_image image;
    int from = 6;
    int port = PortEast;
    int res;

    void'($value$plusargs("FAULT_TILE=%d", from));
    void'($value$plusargs("FAULT_PORT=%d", port));
    if (mesh_neighbour(Cfg, from, port) == N) begin
      fail($sformatf("tile %0d has no link through port %0d", from, port));
      return;
    end
    res = link_res_id(Cfg, from, port);
    arm_watchdog(400000);
    fault_bring_up(case_path("IMAGE", "sweep.txt"), 1, image);
    if (image == null) return;
    arm_watchdog(longint'(12) * image.cycle_len + 400000);
    transient_phase(image, FaultDrop, res, PickBody, scoreboard.timeline.cycle_start(2));
  endtask

  // fence_late_reports: corner router 3 dies; after its fence the reports of the cycle before charge nothing
  task automatic fence_late_reports();
    tb_image image;
    diag_view_t view;
    longint fault_time;
    longint named_cycle;
    int router = 3;
    int res = RouterResBase + router;
    int around[$];
    int earlier[$];
    int later[$];
    logic [31:0] named;

    arm_watchdog(400000);
    fault_bring_up(case_path("IMAGE", "sweep.txt"), 1, image);
    if (image == null) return;
    arm_watchdog(longint'(SweepFaultCycle + SweepCycles + 12) * image.cycle_len + 200000);
    neighbourhood(router, around);
    around = around.find(r) with (r != res);

    fault_time = scoreboard.timeline.cycle_start(SweepFaultCycle);
    wait_until_now(fault_time - 4);
    fault_inject(FaultDrop, res, edge_of_now(fault_time));
    wait_for_name(SweepFaultCycle, SweepCycles, named_cycle, view);
    check_named(res, 1, named_cycle, view);
    if (!view.named[31]) begin
      fault_release();
      return;
    end
    named = view.named;

    // charges before and after the evaluation that takes the reports of the naming cycle
    read_charges(around, earlier);
    if (scoreboard.now_of(noc_cycle) >= scoreboard.timeline.cycle_start(named_cycle + 1) + sweep_eval_tick)
      fail("the charge counters were read after the next evaluation; the cycle is too short for this test");
    wait_until_now(poll_time(named_cycle + 1));
    read_charges(around, later);
    foreach (around[i]) begin
      int suspicion;
      if (later[i] != earlier[i])
        fail($sformatf("%s charged at the evaluation after the fence (%0d to %0d)", res_name(around[i]), earlier[i],
                       later[i]));
      read_suspicion(around[i], suspicion);
      if (suspicion != 0) fail($sformatf("%s suspicion %0d after the fence", res_name(around[i]), suspicion));
    end

    // nothing else is named, grouped or fenced while the router stays dead
    log_entries.delete();
    for (longint cycle = named_cycle + 2; cycle < named_cycle + 6; cycle++) begin
      wait_until_now(poll_time(cycle));
      diag_read(view);
      if (view.named != named) fail($sformatf("cycle %0d: DIAG_NAMED 0x%08h after the fence of %s", cycle, view.named,
                                              res_name(res)));
      if (view.group[31]) fail($sformatf("cycle %0d: ambiguity group %s after the fence", cycle, group_text(view.group)));
      if (view.fenced != (80'b1 << res)) fail($sformatf("cycle %0d: FENCED 0x%020h", cycle, view.fenced));
    end
    if (log_entries.size() != 0) fail($sformatf("FAULT_LOG entries after the fence: %s", log_text()));
    note($sformatf("%0d resources around router %0d stayed uncharged for four cycles after the fence", around.size(),
                   router));
    fault_release();
    check_error_counters();
  endtask
endclass

tb_fault_tests faults = new();

task automatic test_fault_sweep_table();
  faults.fault_sweep_table();
endtask

task automatic test_fault_sweep();
  faults.fault_sweep();
endtask

task automatic test_fault_master_tile();
  faults.fault_master_tile();
endtask

task automatic test_diag_router_fault();
  faults.diag_router_fault();
endtask

task automatic test_transient_tile();
  faults.transient_tile();
endtask

task automatic test_transient_link();
  faults.transient_link();
endtask

task automatic test_fence_late_reports();
  faults.fence_late_reports();
endtask
