// registers of the power controller and the memory scrub
localparam logic [31:0] RegPwrTimeout = 32'h0C4;
localparam logic [31:0] RegScrubCtrl = 32'h0C8;
localparam logic [31:0] RegScrubCorrected = 32'h0CC;
localparam logic [31:0] RegScrubFatal = 32'h0D0;
localparam logic [31:0] RegScrubLast = 32'h0D4;
localparam logic [31:0] TilePwrDenies = 32'h511C;
localparam logic [31:0] TilePwrTimeouts = 32'h5120;
localparam logic [31:0] TilePwrState = 32'h5128;
localparam int unsigned IrqScrubFatal = 8;
localparam int unsigned IrqPower = 9;
localparam int PwrTimeoutReset = 256;

// the two power tiles of power.txt
localparam int PwrGateTile = 3;
localparam int PwrPerfTile = 6;

// Q-channel and performance states of the reference model
localparam int PwrQRun = 0;
localparam int PwrQRequest = 1;
localparam int PwrQStopped = 2;
localparam int PwrQExit = 3;
localparam int PwrQContinue = 4;
localparam int PwrPerfIdle = 0;
localparam int PwrPerfSetup = 1;
localparam int PwrPerfRequest = 2;
localparam int PwrPerfRelease = 3;

// an AXI transaction that opened or closed this close to a quiesce instant leaves the tile's idle flag unknown
localparam int PwrIdleMargin = 48;
// tile reset test, in NoC cycles: an accept can take 40 cycles with the slowest tile clock, the clock watch
// covers four of its periods, and both checks and a 10-cycle reset fit the 160 ticks from quiesce to wake
localparam int PwrResetStill = 16;
localparam int PwrResetFirst = 48;
localparam int PwrResetLast = 44;

typedef struct {
  int         tile;
  int         mode;
  int         instant;
  int         op;
  logic [3:0] level;
} pwr_entry_t;

typedef struct {
  int         q;
  bit         wake_held;
  int         q_wait;
  bit         q_fired;
  int         perf;
  bit         req;
  logic [3:0] level;
  bit         held;
  logic [3:0] held_level;
  int         perf_wait;
  bit         perf_fired;
  bit         owed;
  bit         sync_acceptn[2];
  bit         sync_deny[2];
  bit         sync_active[2];
  bit         sync_ack[4];
  int         denies;
  int         timeouts;
  int         requests;
  int         refusals;
  int         stops;
  int         holds;
  int         levels;
  longint     last_change;
  longint     count_edge;
} pwr_model_t;

pwr_entry_t pwr_entries[$];
pwr_model_t pwr_model[N];
bit         pwr_model_on;
longint     pwr_model_from;
int         pwr_timeout_setting = PwrTimeoutReset;
int         pwr_mismatches;

// Synchronizer stages the model puts on perf_ack, two as the power controller's document gives. +PWR_ACK_STAGES
// changes it to find how far a design is off; a run with it changed is no pass.
int         pwr_ack_stages = 2;

initial begin
  if ($value$plusargs("PWR_ACK_STAGES=%d", pwr_ack_stages)) begin
    if (pwr_ack_stages < 1 || pwr_ack_stages > 4) pwr_ack_stages = 2;
    else if (pwr_ack_stages != 2) begin
      #2;
      fail($sformatf("power model with %0d synchronizer stages on perf_ack, for diagnosis only", pwr_ack_stages));
    end
  end
end

// the power entries of the image the model holds, by walking each mode's TX list
function automatic void pwr_take_entries();
  pwr_entries.delete();
  for (int tile = 0; tile < N; tile++) begin
    int count = ppn_model_entry_count(tile);
    for (int mode = 0; mode < NumModes && mode < count; mode++) begin
      logic [31:0] header = ppn_model_entry_word(tile, mode, 0);
      int ptr = int'(header[9:0]);
      int steps = 0;
      if (!header[30]) continue;
      while (ptr != 0 && ptr < count && steps < 1024) begin
        logic [31:0] low = ppn_model_entry_word(tile, ptr, 0);
        logic [31:0] high = ppn_model_entry_word(tile, ptr, 1);
        if (low[1:0] == 2'd3) begin
          pwr_entry_t entry;
          entry.tile = tile;
          entry.mode = mode;
          entry.instant = int'(low[21:2]);
          entry.op = int'(high[1:0]);
          entry.level = high[5:2];
          pwr_entries.push_back(entry);
        end
        ptr = int'(low[31:22]);
        steps++;
      end
    end
  end
endfunction

// the middle of a tile's quiescent window in mode 0
function automatic int pwr_mid_tick(int tile);
  return (pwr_entry_tick(tile, 0, PowerQuiesce) + pwr_entry_tick(tile, 0, PowerWake)) / 2;
endfunction

function automatic int pwr_entry_tick(int tile, int mode, int op, int index = 0);
  int found = 0;
  foreach (pwr_entries[i])
    if (pwr_entries[i].tile == tile && pwr_entries[i].mode == mode && pwr_entries[i].op == op) begin
      if (found == index) return pwr_entries[i].instant;
      found++;
    end
  return -1;
endfunction

// AXI transactions open at each tile's pins: a write from its AW or first W beat to its B, a read from AR to RLAST
int     pwr_open[N];
longint pwr_open_edge[N];
int     pwr_reads_open[N];
int     pwr_aw_count[N];
int     pwr_w_starts[N];
int     pwr_b_count[N];
bit     pwr_w_inside[N];
longint pwr_aclk_edges[N];

function automatic int pwr_writes_open(int t);
  return ((pwr_aw_count[t] > pwr_w_starts[t]) ? pwr_aw_count[t] : pwr_w_starts[t]) - pwr_b_count[t];
endfunction

for (genvar t = 0; t < N; t++) begin : gen_pwr_pins
  initial begin
    pwr_open[t] = 0;
    pwr_open_edge[t] = 0;
    pwr_reads_open[t] = 0;
    pwr_aw_count[t] = 0;
    pwr_w_starts[t] = 0;
    pwr_b_count[t] = 0;
    pwr_w_inside[t] = 0;
    pwr_aclk_edges[t] = 0;
  end

  always @(posedge aclk[t]) pwr_aclk_edges[t]++;

  always @(posedge aclk[t] or negedge aresetn[t]) begin
    if (aresetn[t] !== 1'b1) begin
      if (pwr_open[t] != 0) pwr_open_edge[t] = noc_cycle;
      pwr_open[t] = 0;
      pwr_reads_open[t] = 0;
      pwr_aw_count[t] = 0;
      pwr_w_starts[t] = 0;
      pwr_b_count[t] = 0;
      pwr_w_inside[t] = 0;
    end else begin
      int open;
      if (axi_req[t].aw_valid && axi_rsp[t].aw_ready) pwr_aw_count[t]++;
      if (axi_req[t].w_valid && axi_rsp[t].w_ready) begin
        if (!pwr_w_inside[t]) pwr_w_starts[t]++;
        pwr_w_inside[t] = !axi_req[t].w_last;
      end
      if (axi_rsp[t].b_valid && axi_req[t].b_ready) pwr_b_count[t]++;
      if (axi_req[t].ar_valid && axi_rsp[t].ar_ready) pwr_reads_open[t]++;
      if (axi_rsp[t].r_valid && axi_req[t].r_ready && axi_rsp[t].r_last) pwr_reads_open[t]--;
      open = pwr_reads_open[t] + pwr_writes_open(t);
      if (open != pwr_open[t]) begin
        pwr_open[t] = open;
        pwr_open_edge[t] = noc_cycle;
      end
    end
  end
end

// 1 idle, 0 busy, -1 too close to call
function automatic int pwr_idle_state(int t, longint edge_count);
  if (edge_count - pwr_open_edge[t] < PwrIdleMargin) return -1;
  return (pwr_open[t] == 0) ? 1 : 0;
endfunction

// deny and timeout pulses on the status each tile hands to the register block
int pwr_stat_denies[N];
int pwr_stat_timeouts[N];

for (genvar t = 0; t < N; t++) begin : gen_pwr_stat
  initial begin
    pwr_stat_denies[t] = 0;
    pwr_stat_timeouts[t] = 0;
  end

  always @(posedge clk_noc) begin
    if (dut.tile_stat[t].pwr_deny === 1'b1) pwr_stat_denies[t]++;
    if (dut.tile_stat[t].pwr_timeout === 1'b1) pwr_stat_timeouts[t]++;
  end
end

// reference model of one tile's power controller, stepped on every edge from the pins and the schedule
function automatic void pwr_model_reset(int t, logic [3:0] level);
  pwr_model_t m;
  m.q = PwrQRun;
  m.wake_held = 0;
  m.q_wait = 0;
  m.q_fired = 0;
  m.perf = PwrPerfIdle;
  m.req = 0;
  m.level = level;
  m.held = 0;
  m.held_level = '0;
  m.perf_wait = 0;
  m.perf_fired = 0;
  m.owed = 0;
  m.sync_acceptn = '{qacceptn[t], qacceptn[t]};
  m.sync_deny = '{qdeny[t], qdeny[t]};
  m.sync_active = '{qactive[t], qactive[t]};
  m.sync_ack = '{perf_ack[t], perf_ack[t], perf_ack[t], perf_ack[t]};
  m.denies = 0;
  m.timeouts = 0;
  m.requests = 0;
  m.refusals = 0;
  m.stops = 0;
  m.holds = 0;
  m.levels = 0;
  m.last_change = noc_cycle;
  m.count_edge = noc_cycle;
  pwr_model[t] = m;
endfunction

function automatic bit pwr_qreqn_of(int q);
  return q == PwrQRun || q == PwrQExit || q == PwrQContinue;
endfunction

// one edge: op is -1 without an entry on the tick that ends here
function automatic void pwr_model_step(int t, int op, logic [3:0] level, int idle, longint edge_count);
  pwr_model_t m = pwr_model[t];
  bit acceptn = m.sync_acceptn[1];
  bit denied = m.sync_deny[1];
  bit active = m.sync_active[1];
  bit ack = m.sync_ack[pwr_ack_stages-1];
  bit quiesce = op == PowerQuiesce;
  bit wake = op == PowerWake;
  bit perf = op == PowerPerf;
  bit q_answer;
  bit q_waiting;
  bit q_late;
  bit perf_answer;
  bit perf_waiting;
  bit perf_late;
  bit deny_now;
  int q_next;
  int perf_next;
  int timeout = pwr_timeout_setting;

  // Q-channel
  q_waiting = m.q == PwrQRequest || m.q == PwrQExit || m.q == PwrQContinue;
  q_answer = (m.q == PwrQRequest && (!acceptn || denied)) || (m.q == PwrQExit && acceptn) ||
      (m.q == PwrQContinue && !denied);
  q_late = q_waiting && !q_answer && !m.q_fired && timeout != 0 && m.q_wait + 1 >= timeout;
  deny_now = 0;
  q_next = m.q;
  case (m.q)
    PwrQRun:
    if (quiesce) begin
      if (idle == 1 && !active && acceptn && !denied) begin
        q_next = PwrQRequest;
        m.requests++;
      end else begin
        deny_now = 1;
        m.refusals++;
      end
    end
    PwrQRequest:
    if (!acceptn) begin
      q_next = PwrQStopped;
      m.stops++;
    end else if (denied) begin
      q_next = PwrQContinue;
      deny_now = 1;
    end
    PwrQStopped: if (wake || m.wake_held || active) q_next = PwrQExit;
    PwrQExit: begin
      if (quiesce) begin
        deny_now = 1;
        m.refusals++;
      end
      if (acceptn) q_next = PwrQRun;
    end
    default: begin
      if (quiesce) begin
        deny_now = 1;
        m.refusals++;
      end
      if (!denied) q_next = PwrQRun;
    end
  endcase
  if (q_next != m.q) m.last_change = edge_count;
  m.wake_held = m.q == PwrQRequest && (m.wake_held || wake);
  if (q_waiting && !q_answer) begin
    m.q_wait++;
    if (q_late) m.q_fired = 1;
  end else begin
    m.q_wait  = 0;
    m.q_fired = 0;
  end
  m.q = q_next;

  // performance handshake
  perf_waiting = m.perf == PwrPerfRequest || m.perf == PwrPerfRelease;
  perf_answer = (m.perf == PwrPerfRequest && ack) || (m.perf == PwrPerfRelease && !ack);
  perf_late = perf_waiting && !perf_answer && !m.perf_fired && timeout != 0 && m.perf_wait + 1 >= timeout;
  perf_next = m.perf;
  case (m.perf)
    PwrPerfIdle:
    if (perf || m.held) begin
      m.level = perf ? level : m.held_level;
      m.held = 0;
      m.levels++;
      perf_next = PwrPerfSetup;
    end
    PwrPerfSetup: begin
      m.req = 1;
      perf_next = PwrPerfRequest;
    end
    PwrPerfRequest:
    if (ack) begin
      m.req = 0;
      perf_next = PwrPerfRelease;
    end
    default: if (!ack) perf_next = PwrPerfIdle;
  endcase
  if (perf && m.perf != PwrPerfIdle) begin
    m.held = 1;
    m.held_level = level;
    m.holds++;
  end
  if (perf_waiting && !perf_answer) begin
    m.perf_wait++;
    if (perf_late) m.perf_fired = 1;
  end else begin
    m.perf_wait  = 0;
    m.perf_fired = 0;
  end
  m.perf = perf_next;

  // pulses: a second timeout in one cycle follows one cycle later
  m.denies += deny_now;
  m.timeouts += (q_late || perf_late || m.owed);
  m.owed = q_late && perf_late;
  if (deny_now || q_late || perf_late || m.owed || op >= 0 || q_answer || perf_answer) m.last_change = edge_count;
  if (deny_now || q_late || perf_late || m.owed) m.count_edge = edge_count;

  // Synchronizers: the sample of this edge is used two edges later. Each stage is copied on its own, last stage
  // first, because Verilator 5.052 assigns an assignment pattern that reads its own target element by element
  // in place, which turns the chain into a single stage.
  m.sync_acceptn[1] = m.sync_acceptn[0];
  m.sync_acceptn[0] = qacceptn[t];
  m.sync_deny[1] = m.sync_deny[0];
  m.sync_deny[0] = qdeny[t];
  m.sync_active[1] = m.sync_active[0];
  m.sync_active[0] = qactive[t];
  for (int k = 3; k > 0; k--) m.sync_ack[k] = m.sync_ack[k-1];
  m.sync_ack[0] = perf_ack[t];
  pwr_model[t] = m;
endfunction

// the level left by the last performance entry of a mode, zero without one
function automatic logic [3:0] pwr_last_level(int tile, int mode);
  int best = -1;
  logic [3:0] level = '0;
  foreach (pwr_entries[i])
    if (pwr_entries[i].tile == tile && pwr_entries[i].mode == mode && pwr_entries[i].op == PowerPerf &&
        pwr_entries[i].instant > best) begin
      best  = pwr_entries[i].instant;
      level = pwr_entries[i].level;
    end
  return level;
endfunction

function automatic void pwr_compare(int t, longint now);
  pwr_model_t m = pwr_model[t];
  string what = "";
  if (qreqn[t] !== pwr_qreqn_of(m.q)) what = $sformatf("qreqn %b, %0b expected", qreqn[t], pwr_qreqn_of(m.q));
  else if (perf_req[t] !== m.req) what = $sformatf("perf_req %b, %0b expected", perf_req[t], m.req);
  else if (perf_level[t] !== m.level) what = $sformatf("perf_level %0d, %0d expected", perf_level[t], m.level);
  if (what == "") return;
  pwr_mismatches++;
  if (pwr_mismatches <= 8) begin
    longint cycle = scoreboard.timeline.cycle_at(now);
    fail($sformatf("tile %0d on tick %0d of cycle %0d: %s (model Q state %0d, perf state %0d)", t,
                   now - scoreboard.timeline.cycle_start(cycle), cycle, what, m.q, m.perf));
  end
  // follow the pins from here, so that one slip is reported once
  m.req = perf_req[t];
  m.level = perf_level[t];
  pwr_model[t] = m;
endfunction

// +PWR_TRACE=<tile> prints every change of that tile's power pins, at the top and at the tile's ports, with the
// NoC edge it follows, and the model's synchronizer view on every edge where something is in flight
int pwr_trace_tile = -1;
longint pwr_trace_edge_time;
int     pwr_trace_left;

initial void'($value$plusargs("PWR_TRACE=%d", pwr_trace_tile));

always @(posedge clk_noc) pwr_trace_edge_time = $time;

function automatic void pwr_trace(string what);
  $display("TRACE %0t edge %0d +%0d ps: %s", $time, noc_cycle, $time - pwr_trace_edge_time, what);
endfunction

for (genvar t = 0; t < N; t++) begin : gen_pwr_trace
  always @(qacceptn[t]) if (pwr_trace_tile == t) pwr_trace($sformatf("pin qacceptn %b", qacceptn[t]));
  always @(qdeny[t]) if (pwr_trace_tile == t) pwr_trace($sformatf("pin qdeny %b", qdeny[t]));
  always @(qactive[t]) if (pwr_trace_tile == t) pwr_trace($sformatf("pin qactive %b", qactive[t]));
  always @(perf_ack[t]) if (pwr_trace_tile == t) pwr_trace($sformatf("pin perf_ack %b", perf_ack[t]));
  always @(qreqn[t]) if (pwr_trace_tile == t) pwr_trace($sformatf("pin qreqn %b", qreqn[t]));
  always @(perf_req[t]) if (pwr_trace_tile == t) pwr_trace($sformatf("pin perf_req %b", perf_req[t]));
  always @(dut.gen_tile[t].u_tile.qdeny_i)
    if (pwr_trace_tile == t) pwr_trace($sformatf("tile qdeny_i %b", dut.gen_tile[t].u_tile.qdeny_i));
  always @(dut.gen_tile[t].u_tile.perf_ack_i)
    if (pwr_trace_tile == t) pwr_trace($sformatf("tile perf_ack_i %b", dut.gen_tile[t].u_tile.perf_ack_i));
  always @(dut.gen_tile[t].u_tile.qreqn_o)
    if (pwr_trace_tile == t) pwr_trace($sformatf("tile qreqn_o %b", dut.gen_tile[t].u_tile.qreqn_o));
  always @(dut.gen_tile[t].u_tile.perf_req_o)
    if (pwr_trace_tile == t) pwr_trace($sformatf("tile perf_req_o %b", dut.gen_tile[t].u_tile.perf_req_o));
end

always @(posedge clk_noc) begin
  if (rst_noc_n !== 1'b1) pwr_model_on <= 1'b0;
  else if (pwr_model_on && scoreboard.timeline != null) begin
    // the tick that ends on this edge
    automatic longint edge_count = noc_cycle + 1;
    automatic longint now = scoreboard.now_of(edge_count);
    if (now == pwr_model_from - 1) begin
      automatic longint cycle = scoreboard.timeline.cycle_at(now);
      automatic int mode = scoreboard.timeline.mode_of(cycle);
      for (int t = 0; t < N; t++) pwr_model_reset(t, pwr_last_level(t, mode));
    end else if (now >= pwr_model_from) begin
      automatic longint cycle = scoreboard.timeline.cycle_at(now);
      automatic int tick = int'(now - scoreboard.timeline.cycle_start(cycle));
      automatic int mode = scoreboard.timeline.mode_of(cycle);
      int op[N];
      logic [3:0] level[N];
      for (int t = 0; t < N; t++) op[t] = -1;
      foreach (pwr_entries[i])
        if (pwr_entries[i].mode == mode && pwr_entries[i].instant == tick) begin
          op[pwr_entries[i].tile] = pwr_entries[i].op;
          level[pwr_entries[i].tile] = pwr_entries[i].level;
        end
      for (int t = 0; t < N; t++) begin
        automatic int idle = 1;
        pwr_compare(t, now - 1);
        if (op[t] == PowerQuiesce) begin
          idle = pwr_idle_state(t, edge_count);
          if (idle < 0) begin
            fail($sformatf("tile %0d: an AXI transaction opened or closed within %0d cycles of the quiesce on tick %0d",
                           t, PwrIdleMargin, tick));
            idle = (pwr_open[t] == 0);
          end
        end
        pwr_model_step(t, op[t], level[t], idle, edge_count);
        if (t == pwr_trace_tile && (qdeny[t] != pwr_model[t].sync_deny[1] || perf_ack[t] != pwr_model[t].sync_ack[1]))
          pwr_trace_left = 3;
        if (t == pwr_trace_tile && pwr_trace_left > 0) begin
          pwr_trace_left--;
          pwr_trace($sformatf("model after edge %0d: sampled deny %b ack %b, sync deny %b%b ack %b%b, Q %0d perf %0d req %b",
                              edge_count, qdeny[t], perf_ack[t], pwr_model[t].sync_deny[0], pwr_model[t].sync_deny[1],
                              pwr_model[t].sync_ack[0], pwr_model[t].sync_ack[1], pwr_model[t].q, pwr_model[t].perf,
                              pwr_model[t].req));
        end
      end
    end
  end
end

// the model covers every tick from the start of the cycle after next
task automatic pwr_model_start();
  longint cycle = current_cycle() + 2;
  pwr_mismatches = 0;
  pwr_model_from = scoreboard.timeline.cycle_start(cycle);
  pwr_model_on = 1;
  wait_until_now(pwr_model_from + 1);
  note($sformatf("power model follows every tile from cycle %0d", cycle));
endtask

task automatic pwr_model_stop();
  pwr_model_on = 0;
endtask

// status counters taken when the model starts, so that every pulse since is compared
int pwr_stat_denies_base[N];
int pwr_stat_timeouts_base[N];

task automatic pwr_counters_base();
  logic [31:0] value;
  for (int t = 0; t < N; t++) begin
    pwr_stat_denies_base[t] = pwr_stat_denies[t];
    pwr_stat_timeouts_base[t] = pwr_stat_timeouts[t];
    apb.read_ok(tile_reg(t, TilePwrDenies), value);
    if (value != 0) fail($sformatf("tile %0d: PWR_DENIES %0d before any denial", t, value));
    apb.read_ok(tile_reg(t, TilePwrTimeouts), value);
    if (value != 0) fail($sformatf("tile %0d: PWR_TIMEOUTS %0d before any timeout", t, value));
  end
endtask

// Counters, state and status pulses of every tile against the model. Each reaches the registers a few cycles
// after the model's edge, so a tile whose model changed within the last 16 cycles is read again later.
localparam int PwrSettle = 16;

task automatic pwr_check_counters(string phase);
  logic [31:0] denies;
  logic [31:0] timeouts;
  logic [31:0] state;
  for (int t = 0; t < N; t++) begin
    pwr_model_t m;
    int tries = 0;
    do begin
      while (noc_cycle - pwr_model[t].count_edge < PwrSettle || noc_cycle - pwr_model[t].last_change < PwrSettle)
        noc_cycles(4);
      m = pwr_model[t];
      apb.read_ok(tile_reg(t, TilePwrDenies), denies);
      apb.read_ok(tile_reg(t, TilePwrTimeouts), timeouts);
      apb.read_ok(tile_reg(t, TilePwrState), state);
      tries++;
    end while (tries < 8 && (pwr_model[t].count_edge != m.count_edge || pwr_model[t].last_change != m.last_change));
    if (denies != m.denies) fail($sformatf("%s: tile %0d PWR_DENIES %0d, %0d expected", phase, t, denies, m.denies));
    if (timeouts != m.timeouts)
      fail($sformatf("%s: tile %0d PWR_TIMEOUTS %0d, %0d expected", phase, t, timeouts, m.timeouts));
    if (state[0] != (m.q == PwrQStopped) || state[31:1] != 0)
      fail($sformatf("%s: tile %0d PWR_STATE 0x%08h, quiescent %0b expected", phase, t, state, m.q == PwrQStopped));
    if (pwr_stat_denies[t] - pwr_stat_denies_base[t] != m.denies)
      fail($sformatf("%s: tile %0d status shows %0d deny pulses, %0d expected", phase, t,
                     pwr_stat_denies[t] - pwr_stat_denies_base[t], m.denies));
    if (pwr_stat_timeouts[t] - pwr_stat_timeouts_base[t] != m.timeouts)
      fail($sformatf("%s: tile %0d status shows %0d timeout pulses, %0d expected", phase, t,
                     pwr_stat_timeouts[t] - pwr_stat_timeouts_base[t], m.timeouts));
  end
endtask

// IRQ_STATUS.POWER and irq_noc, then a clear; the model says whether any tile denied or timed out since the last clear
int pwr_events_at_clear;

function automatic int pwr_events();
  int total = 0;
  for (int t = 0; t < N; t++) total += pwr_model[t].denies + pwr_model[t].timeouts;
  return total;
endfunction

task automatic pwr_check_irq(string phase);
  logic [31:0] value;
  bit expected = pwr_events() != pwr_events_at_clear;
  apb.write_ok(RegIrqEnable, 32'(1) << IrqPower);
  apb.read_ok(RegIrqStatus, value);
  if (value[IrqPower] != expected)
    fail($sformatf("%s: IRQ_STATUS 0x%08h, POWER %0b expected", phase, value, expected));
  noc_cycles(2);
  if (irq_noc !== expected) fail($sformatf("%s: irq_noc %b with only POWER enabled, %0b expected", phase, irq_noc,
                                           expected));
  apb.write_ok(RegIrqStatus, 32'(1) << IrqPower);
  pwr_events_at_clear = pwr_events();
  apb.read_ok(RegIrqStatus, value);
  if (value[IrqPower]) fail($sformatf("%s: IRQ_STATUS.POWER still set after its clear", phase));
  noc_cycles(2);
  if (irq_noc !== 1'b0) fail($sformatf("%s: irq_noc %b after the clear", phase, irq_noc));
  apb.write_ok(RegIrqEnable, 0);
endtask

// whether the tile clock stands still over some NoC cycles
task automatic pwr_clock_still(int t, int cycles, output bit still);
  longint edges = pwr_aclk_edges[t];
  noc_cycles(cycles);
  still = pwr_aclk_edges[t] == edges;
endtask

task automatic pwr_policy(int t, bit deny, int answer_min, int answer_max, int release_max);
  cc_deny[t] = deny;
  cc_answer_min[t] = answer_min;
  cc_answer_max[t] = answer_max;
  cc_release_max[t] = release_max;
endtask

// clock controller delays given in NoC cycles, converted to the tile's own clock
function automatic int pwr_tile_cycles(int t, int noc_count);
  return (noc_count * 2 * NocHalfPeriod + 2 * tile_half_period[t] - 1) / (2 * tile_half_period[t]);
endfunction

// load power.txt, start it and attach the scoreboard, with every clock controller answering fast
task automatic pwr_bring_up(output tb_image image);
  power_on_reset();
  bring_up(case_path("IMAGE", "power.txt"), 1, image);
  if (image == null) return;
  pwr_take_entries();
  if (pwr_entry_tick(PwrGateTile, 0, PowerQuiesce) < 0 || pwr_entry_tick(PwrGateTile, 0, PowerWake) < 0 ||
      pwr_entry_tick(PwrPerfTile, 0, PowerPerf) < 0) begin
    fail($sformatf("%s lacks the quiesce and wake entries of tile %0d or the performance entries of tile %0d",
                   image.path, PwrGateTile, PwrPerfTile));
    image = null;
    return;
  end
  pwr_events_at_clear = 0;
endtask

// The gated tile's port is used only between its wake and its next quiesce: every RX buffer it receives is read
// and every TX buffer it sends is rewritten. Everything must end before the next quiesce instant.
task automatic pwr_awake_work(int t, tb_image image, longint cycle);
  int wake = pwr_entry_tick(t, 0, PowerWake);
  int quiesce = pwr_entry_tick(t, 0, PowerQuiesce);
  longint last = scoreboard.timeline.cycle_start(cycle + 1) + quiesce - 2 * PwrIdleMargin;
  int ports[$];
  tb_image images[$];
  images.push_back(image);
  image.rx_ports(0, t, ports);
  wait_until_now(scoreboard.timeline.cycle_start(cycle) + wake + 2 * PwrIdleMargin);
  if (pwr_model[t].q != PwrQRun) fail($sformatf("tile %0d not running after its wake in cycle %0d", t, cycle));
  foreach (ports[i]) begin
    tb_axi_txn txn;
    read_rx(t, ports[i], txn);
    if (txn.lost) fail($sformatf("tile %0d: RX read after the wake lost", t));
  end
  for (int port = 0; port < MsgBufs; port++) begin
    int words = tx_words(images, t, port);
    tb_axi_txn txn;
    if (words == 0) continue;
    write_tx(t, port, words, txn);
    if (txn.lost) fail($sformatf("tile %0d: TX write after the wake lost", t));
  end
  if (scoreboard.now_of(noc_cycle) > last)
    fail($sformatf("tile %0d: accesses after the wake of cycle %0d ran into the next quiesce", t, cycle));
endtask

// in the middle of the quiescent window: the model, PWR_STATE and the tile clock agree
// the clock is watched first, so the window ends still_cycles after the tick, before the register read
task automatic pwr_check_window(int t, longint cycle, int tick, bit stopped_expected, string phase,
                                int still_cycles = 40);
  logic [31:0] value;
  bit still;
  longint at = scoreboard.timeline.cycle_start(cycle) + tick;
  if (scoreboard.now_of(noc_cycle) > at)
    fail($sformatf("%s: the check of tick %0d of cycle %0d came %0d ticks late", phase, tick, cycle,
                   scoreboard.now_of(noc_cycle) - at));
  wait_until_now(at);
  if ((pwr_model[t].q == PwrQStopped) != stopped_expected)
    fail($sformatf("%s: tile %0d Q state %0d on tick %0d of cycle %0d, %s expected", phase, t, pwr_model[t].q, tick,
                   cycle, stopped_expected ? "Q_STOPPED" : "not stopped"));
  pwr_clock_still(t, still_cycles, still);
  if (still != stopped_expected)
    fail($sformatf("%s: tile %0d clock %s in cycle %0d", phase, t, still ? "stopped" : "running", cycle));
  apb.read_ok(tile_reg(t, TilePwrState), value);
  if (value[0] != stopped_expected)
    fail($sformatf("%s: tile %0d PWR_STATE 0x%08h in cycle %0d, quiescent %0b expected", phase, t, value, cycle,
                   stopped_expected));
endtask

task automatic pwr_final_checks(string phase);
  logic [31:0] value;
  if (pwr_mismatches != 0) fail($sformatf("%s: %0d pin mismatches against the power model", phase, pwr_mismatches));
  pwr_check_counters(phase);
  for (int t = 0; t < N; t++)
    if (cc_requests[t] < pwr_model[t].requests)
      fail($sformatf("%s: tile %0d clock controller saw %0d requests, the model made %0d", phase, t, cc_requests[t],
                     pwr_model[t].requests));
endtask

// pwr_accept: tile 3 is quiesced and woken by its schedule every cycle
task automatic test_pwr_accept();
  tb_image image;
  tb_image images[$];
  longint first;
  int cycles = 4;
  int t = PwrGateTile;

  arm_watchdog(400000);
  pwr_bring_up(image);
  if (image == null) return;
  images.push_back(image);
  arm_watchdog(longint'(cycles + 8) * image.cycle_len + 400000);
  reader_pause[t] = 1;
  start_traffic(images);
  pwr_policy(t, 0, 1, 8, 8);
  cc_ack_max[PwrPerfTile] = 8;
  pwr_model_start();
  pwr_counters_base();
  first = current_cycle();
  for (longint cycle = first; cycle < first + cycles; cycle++) begin
    pwr_check_window(t, cycle, pwr_mid_tick(t), 1, "accept");
    pwr_awake_work(t, image, cycle);
    pwr_check_counters($sformatf("accept, cycle %0d", cycle));
  end
  stop_traffic();
  pwr_check_irq("accept");
  pwr_final_checks("accept");
  if (pwr_model[t].stops < cycles) fail($sformatf("tile %0d stopped %0d times in %0d cycles", t, pwr_model[t].stops,
                                                  cycles));
  note($sformatf("tile %0d: %0d quiesce requests, %0d stops, clock controller accepted %0d", t,
                 pwr_model[t].requests, pwr_model[t].stops, cc_accepts[t]));
  pwr_model_stop();
  check_health();
endtask

// pwr_deny: the clock controller denies, then the tile is busy on the instant, then an accept works again
task automatic test_pwr_deny();
  tb_image image;
  tb_image images[$];
  longint cycle;
  int t = PwrGateTile;
  int quiesce;
  int denies;

  arm_watchdog(400000);
  pwr_bring_up(image);
  if (image == null) return;
  images.push_back(image);
  arm_watchdog(longint'(12) * image.cycle_len + 400000);
  quiesce = pwr_entry_tick(t, 0, PowerQuiesce);
  reader_pause[t] = 1;
  start_traffic(images);
  pwr_model_start();
  pwr_counters_base();

  // denied by the clock controller
  pwr_policy(t, 1, 1, 8, 8);
  cycle = current_cycle();
  for (int k = 0; k < 2; k++) begin
    pwr_check_window(t, cycle + k, pwr_mid_tick(t), 0, "denied");
    pwr_awake_work(t, image, cycle + k);
  end
  if (pwr_model[t].denies != 2) fail($sformatf("tile %0d: %0d denials after two denied requests", t,
                                               pwr_model[t].denies));
  pwr_check_counters("denied by the clock controller");
  pwr_check_irq("denied by the clock controller");

  // refused on the instant: a read held open across it by RREADY
  pwr_policy(t, 0, 1, 8, 8);
  cycle  = current_cycle() + 1;
  denies = pwr_model[t].denies;
  wait_until_now(scoreboard.timeline.cycle_start(cycle) + quiesce - 3 * PwrIdleMargin);
  axi[t].ready_low_pct = 100;
  fork
    begin
      logic [63:0] value;
      logic [1:0] resp;
      axi[t].read_word(AxiTileStatus, value, resp);
      if (resp != AxiRespOkay) fail($sformatf("tile %0d: TILE_STATUS read held across the quiesce ended with %0d", t,
                                              resp));
    end
  join_none
  wait_until_now(scoreboard.timeline.cycle_start(cycle) + quiesce + PwrIdleMargin);
  axi[t].ready_low_pct = 30;
  pwr_check_window(t, cycle, pwr_mid_tick(t), 0, "busy");
  if (pwr_model[t].denies != denies + 1)
    fail($sformatf("tile %0d: the quiesce on a busy tile was not refused in the model", t));
  pwr_awake_work(t, image, cycle);
  pwr_check_counters("refused on a busy tile");
  pwr_check_irq("refused on a busy tile");

  // accepted again
  cycle = current_cycle() + 1;
  pwr_check_window(t, cycle, pwr_mid_tick(t), 1, "accepted after denials");
  pwr_awake_work(t, image, cycle);
  stop_traffic();
  pwr_final_checks("deny");
  pwr_model_stop();
  check_health();
endtask

// pwr_late_accept: accepts and acknowledges that come after PWR_TIMEOUT
task automatic test_pwr_late_accept();
  tb_image image;
  tb_image images[$];
  logic [31:0] value;
  longint first;
  int t = PwrGateTile;
  int timeout = 24;
  int cycles = 3;

  arm_watchdog(400000);
  pwr_bring_up(image);
  if (image == null) return;
  images.push_back(image);
  arm_watchdog(longint'(cycles + 8) * image.cycle_len + 400000);
  apb.read_ok(RegPwrTimeout, value);
  if (value != PwrTimeoutReset) fail($sformatf("PWR_TIMEOUT reads %0d after reset, %0d expected", value,
                                               PwrTimeoutReset));
  reader_pause[t] = 1;
  start_traffic(images);

  // the settings change in the quiet part of a cycle, before the model starts
  wait_until_now(scoreboard.timeline.cycle_start(current_cycle() + 1) - 40);
  apb.write_ok(RegPwrTimeout, timeout);
  pwr_timeout_setting = timeout;
  apb.read_ok(RegPwrTimeout, value);
  if (value != timeout) fail($sformatf("PWR_TIMEOUT reads %0d after writing %0d", value, timeout));
  pwr_model_start();
  pwr_counters_base();
  pwr_policy(t, 0, pwr_tile_cycles(t, 64), pwr_tile_cycles(t, 64), 4);
  cc_ack_min[PwrPerfTile] = pwr_tile_cycles(PwrPerfTile, 2 * timeout);
  cc_ack_max[PwrPerfTile] = pwr_tile_cycles(PwrPerfTile, 2 * timeout);
  first = current_cycle() + 1;
  for (longint cycle = first; cycle < first + cycles; cycle++) begin
    pwr_check_window(t, cycle, pwr_mid_tick(t) + 20, 1, "late accept");
    pwr_awake_work(t, image, cycle);
    pwr_check_counters($sformatf("late accept, cycle %0d", cycle));
  end
  stop_traffic();
  if (pwr_model[t].timeouts < cycles)
    fail($sformatf("tile %0d: %0d timeouts in the model for %0d late accepts", t, pwr_model[t].timeouts, cycles));
  if (pwr_model[PwrPerfTile].timeouts < 2 * cycles)
    fail($sformatf("tile %0d: %0d timeouts in the model for slow acknowledges", PwrPerfTile,
                   pwr_model[PwrPerfTile].timeouts));
  pwr_check_irq("late accept");
  pwr_final_checks("late accept");
  pwr_model_stop();
  check_health();
endtask

// pwr_qactive: qactive wakes a quiescent tile early, and a quiesce finding qactive high is refused
task automatic test_pwr_qactive();
  tb_image image;
  tb_image images[$];
  longint cycle;
  int t = PwrGateTile;
  int quiesce;
  int wake;
  int denies;

  arm_watchdog(400000);
  pwr_bring_up(image);
  if (image == null) return;
  images.push_back(image);
  arm_watchdog(longint'(12) * image.cycle_len + 400000);
  quiesce = pwr_entry_tick(t, 0, PowerQuiesce);
  wake = pwr_entry_tick(t, 0, PowerWake);
  reader_pause[t] = 1;
  start_traffic(images);
  pwr_policy(t, 0, 1, 8, 8);
  pwr_model_start();
  pwr_counters_base();

  // qactive in Q_STOPPED: the exit comes before the wake entry, which then finds Q_RUN
  cycle = current_cycle() + 1;
  pwr_check_window(t, cycle, pwr_mid_tick(t) - 20, 1, "stopped before qactive");
  cc_qactive[t] = 1'b1;
  wait_until_now(scoreboard.timeline.cycle_start(cycle) + pwr_mid_tick(t) + 40);
  cc_qactive[t] = 1'b0;
  if (pwr_model[t].q == PwrQStopped) fail($sformatf("tile %0d: qactive did not end Q_STOPPED in the model", t));
  pwr_check_window(t, cycle, wake - 10, 0, "woken by qactive");
  pwr_awake_work(t, image, cycle);
  pwr_check_counters("woken by qactive");

  // qactive high on the quiesce instant
  cycle  = current_cycle() + 1;
  denies = pwr_model[t].denies;
  wait_until_now(scoreboard.timeline.cycle_start(cycle) + quiesce - 60);
  cc_qactive[t] = 1'b1;
  wait_until_now(scoreboard.timeline.cycle_start(cycle) + quiesce + 20);
  cc_qactive[t] = 1'b0;
  pwr_check_window(t, cycle, quiesce + 60, 0, "qactive on the instant");
  if (pwr_model[t].denies != denies + 1) fail($sformatf("tile %0d: the quiesce with qactive high was not refused", t));
  pwr_awake_work(t, image, cycle);
  pwr_check_counters("qactive on the instant");
  pwr_check_irq("qactive on the instant");

  // and a normal cycle after it
  cycle = current_cycle() + 1;
  pwr_check_window(t, cycle, pwr_mid_tick(t), 1, "after qactive");
  pwr_awake_work(t, image, cycle);
  stop_traffic();
  pwr_final_checks("qactive");
  pwr_model_stop();
  check_health();
endtask

// pwr_perf: three performance entries a cycle, the third held behind the second, under random acknowledge delays
task automatic test_pwr_perf();
  tb_image image;
  tb_image images[$];
  longint first;
  int t = PwrPerfTile;
  int cycles = 6;
  int handshakes;

  arm_watchdog(400000);
  pwr_bring_up(image);
  if (image == null) return;
  images.push_back(image);
  arm_watchdog(longint'(cycles + 8) * image.cycle_len + 400000);
  // tile 3 is still quiesced every cycle, so its port must stay quiet around the instant
  reader_pause[PwrGateTile] = 1;
  start_traffic(images);
  pwr_model_start();
  pwr_counters_base();
  handshakes = cc_handshakes[t];
  first = current_cycle();
  for (longint cycle = first; cycle < first + cycles; cycle++) begin
    // slow acknowledges in odd cycles, fast ones in even cycles
    cc_ack_min[t] = (cycle % 2) ? 4 : 0;
    cc_ack_max[t] = (cycle % 2) ? 12 : 3;
    wait_until_now(scoreboard.timeline.cycle_start(cycle + 1) - 20);
    if (perf_level[t] !== pwr_last_level(t, 0) || cc_level[t] != pwr_last_level(t, 0))
      fail($sformatf("tile %0d at the end of cycle %0d: perf_level %0d, last request %0d, %0d expected", t, cycle,
                     perf_level[t], cc_level[t], pwr_last_level(t, 0)));
  end
  stop_traffic();
  if (pwr_model[t].holds < cycles) fail($sformatf("tile %0d: %0d entries held behind a handshake in %0d cycles", t,
                                                  pwr_model[t].holds, cycles));
  if (cc_handshakes[t] - handshakes < pwr_model[t].levels - 1)
    fail($sformatf("tile %0d: %0d handshakes completed, %0d levels requested", t, cc_handshakes[t] - handshakes,
                   pwr_model[t].levels));
  note($sformatf("tile %0d: %0d levels requested, %0d held behind a running handshake", t, pwr_model[t].levels,
                 pwr_model[t].holds));
  pwr_check_irq("perf");
  pwr_final_checks("perf");
  pwr_model_stop();
  check_health();
endtask

// pwr_tile_reset: the tile's reset asserted while its clock is stopped, released while stopped and after the wake
task automatic test_pwr_tile_reset();
  tb_image image;
  tb_image images[$];
  longint cycle;
  int t = PwrGateTile;
  int quiesce;
  int wake;
  int port = 0;
  tb_axi_txn txn;

  arm_watchdog(400000);
  pwr_bring_up(image);
  if (image == null) return;
  images.push_back(image);
  arm_watchdog(longint'(12) * image.cycle_len + 400000);
  quiesce = pwr_entry_tick(t, 0, PowerQuiesce);
  wake = pwr_entry_tick(t, 0, PowerWake);
  reader_pause[t] = 1;
  start_traffic(images);
  pwr_policy(t, 0, 1, 8, 8);
  pwr_model_start();
  pwr_counters_base();

  // asserted and released while the clock is stopped; the window from quiesce to wake holds both checks
  cycle = current_cycle() + 1;
  pwr_check_window(t, cycle, quiesce + PwrResetFirst, 1, "stopped before the reset", PwrResetStill);
  aresetn[t] = 1'b0;
  noc_cycles(10);
  aresetn[t] = 1'b1;
  pwr_check_window(t, cycle, wake - PwrResetLast, 1, "reset while stopped", PwrResetStill);
  pwr_awake_work(t, image, cycle);
  pwr_check_counters("reset while stopped");

  // asserted while stopped, released after the wake on the tile clock, and used on the first edge after it
  cycle = current_cycle() + 1;
  pwr_check_window(t, cycle, quiesce + PwrResetFirst, 1, "stopped before the second reset", PwrResetStill);
  aresetn[t] = 1'b0;
  pwr_check_window(t, cycle, wake - PwrResetLast, 1, "held in reset while stopped", PwrResetStill);
  wait_until_now(scoreboard.timeline.cycle_start(cycle) + wake + PwrIdleMargin);
  if (!cc_stopped[t]) begin
    axi[t].tick(2);
    aresetn[t] = 1'b1;
    #1;
    while (port < MsgBufs - 1 && tx_words(images, t, port) == 0) port++;
    write_tx(t, port, tx_words(images, t, port), txn, 1);
    if (txn.lost || txn.resp[0] != AxiRespOkay)
      fail($sformatf("tile %0d: TX write on the first edge after its reset not served", t));
  end else begin
    aresetn[t] = 1'b1;
    fail($sformatf("tile %0d clock still stopped after the wake", t));
  end
  pwr_awake_work(t, image, cycle);
  pwr_check_counters("reset released after the wake");

  cycle = current_cycle() + 1;
  pwr_check_window(t, cycle, pwr_mid_tick(t), 1, "after the resets");
  pwr_awake_work(t, image, cycle);
  stop_traffic();
  pwr_check_irq("tile reset");
  pwr_final_checks("tile reset");
  pwr_model_stop();
  check_health();
endtask

// BE flits off each router's eject link and the first BE drop at each tile, on NoC edges
longint pwr_eject_edge[N];
longint pwr_drop_edge[N];
longint pwr_drop_gap[N];
longint pwr_take_edge[N];
longint pwr_take_gap[N];
bit     pwr_drop_watch;

for (genvar t = 0; t < N; t++) begin : gen_pwr_drops
  initial begin
    pwr_eject_edge[t] = -1;
    pwr_drop_edge[t] = -1;
    pwr_drop_gap[t] = -1;
    pwr_take_edge[t] = -1;
    pwr_take_gap[t] = -1;
  end

  // a head taken by the ejector restarts the wait count
  always @(posedge clk_noc)
    if (pwr_drop_watch &&
        (dut.gen_tile[t].u_tile.u_ni.u_eject.grant & dut.gen_tile[t].u_tile.u_ni.u_eject.take) != '0)
      pwr_take_edge[t] = noc_cycle + 1;

  always @(posedge clk_noc)
    if (pwr_drop_watch) begin
      if (dut.tile_stat[t].be_drops !== '0 && pwr_drop_edge[t] < 0) begin
        pwr_drop_edge[t] = noc_cycle + 1;
        pwr_drop_gap[t]  = pwr_eject_edge[t] < 0 ? -1 : noc_cycle + 1 - pwr_eject_edge[t];
        pwr_take_gap[t]  = pwr_take_edge[t] < 0 ? -1 : noc_cycle + 1 - pwr_take_edge[t];
      end
      if (router_out_seen[t][PortLocal].valid === 1'b1 && router_out_seen[t][PortLocal].cls == ClassBe)
        pwr_eject_edge[t] = noc_cycle + 1;
    end
end

task automatic pwr_drop_watch_start();
  for (int t = 0; t < N; t++) begin
    pwr_eject_edge[t] = -1;
    pwr_drop_edge[t] = -1;
    pwr_drop_gap[t] = -1;
    pwr_take_edge[t] = -1;
    pwr_take_gap[t] = -1;
  end
  pwr_drop_watch = 1;
endtask

// every lost BE flit must be counted in its destination's BE_DROPS, and nothing else
task automatic pwr_check_drops_exact(string phase, output longint total);
  logic [31:0] count;
  total = 0;
  for (int t = 0; t < N; t++) begin
    apb.read_ok(tile_reg(t, TileBeDrops), count);
    total += count;
    if (count != be.lost_flits_to[t])
      fail($sformatf("%s: tile %0d BE_DROPS %0d, but %0d flits of packets to it were lost", phase, t, count,
                     be.lost_flits_to[t]));
  end
endtask

// Stops the senders and waits until the packets still to come have stopped arriving, then closes the books. A
// packet dropped by an ejector never arrives, so this ends a run with drops sooner than drain's deadline.
task automatic pwr_be_settle(int quiet_cycles, int max_cycles);
  int last = -1;
  longint quiet_since = noc_cycle;
  longint deadline = noc_cycle + max_cycles;
  be.sending = 0;
  while (noc_cycle < deadline) begin
    int waiting = be.waiting();
    if (waiting == 0) break;
    if (waiting != last) begin
      last = waiting;
      quiet_since = noc_cycle;
    end else if (noc_cycle - quiet_since >= quiet_cycles) break;
    noc_cycles(16);
  end
  be.drain(1);
endtask

// keeps the gated tile's BE agent quiet around each quiesce instant, until stopped
bit pwr_keeper_on;

task automatic pwr_be_keeper(int g);
  int quiesce = pwr_entry_tick(g, 0, PowerQuiesce);
  int wake = pwr_entry_tick(g, 0, PowerWake);
  while (pwr_keeper_on) begin
    longint cycle = current_cycle();
    longint open_at = scoreboard.timeline.cycle_start(cycle) + wake + 2 * PwrIdleMargin;
    longint close_at = scoreboard.timeline.cycle_start(cycle + 1) + quiesce - 4 * PwrIdleMargin;
    wait_until_now(open_at);
    be.hold[g] = 0;
    while (pwr_keeper_on && scoreboard.now_of(noc_cycle) < close_at) @(negedge clk_noc);
    be.hold[g] = 1;
    wait_until_now(scoreboard.timeline.cycle_start(cycle + 1) + 1);
  end
  be.hold[g] = 0;
endtask

// gated_tile_be: tile 3 is clock-gated every cycle while every tile sends it BE packets (DR5)
task automatic test_gated_tile_be();
  tb_image image;
  tb_image images[$];
  longint first;
  longint total;
  int g = PwrGateTile;
  int quiesce;
  int wake;
  int cycles = 6;
  int limit = 64;
  int flowing_windows = 0;
  int gated_windows = 0;
  int received_gated_before;

  arm_watchdog(400000);
  pwr_bring_up(image);
  if (image == null) return;
  images.push_back(image);
  arm_watchdog(longint'(cycles + 40) * image.cycle_len + 400000);
  quiesce = pwr_entry_tick(g, 0, PowerQuiesce);
  wake = pwr_entry_tick(g, 0, PowerWake);
  reader_pause[g] = 1;
  start_traffic(images);
  apb.write_ok(RegBeStallLimit, limit);
  for (int t = 0; t < N; t++) apb.write_ok(tile_reg(t, TileBeDrops), 0);
  pwr_policy(g, 0, 1, 8, 8);
  pwr_model_start();
  pwr_counters_base();

  // the gated tile's own agent sends and drains only while it is awake
  be = new(axi);
  foreach (be.lossy_dst[d]) be.lossy_dst[d] = 1;
  be.hold[g] = 1;
  be.start();
  pwr_keeper_on = 1;
  fork
    pwr_be_keeper(g);
  join_none

  first = current_cycle() + 1;
  for (longint cycle = first; cycle < first + cycles; cycle++) begin
    int received[N];
    int others = 0;
    wait_until_now(scoreboard.timeline.cycle_start(cycle) + quiesce + 2 * PwrIdleMargin);
    if (cycle == first) received_gated_before = be.received_at[g];
    foreach (received[d]) received[d] = be.received_at[d];
    // The state is taken before the wake instant, because the model leaves Q_STOPPED on the edge that ends it.
    // A BE write still open on the quiesce instant makes the quiesce a denial, which the model follows.
    wait_until_now(scoreboard.timeline.cycle_start(cycle) + wake - 2);
    if (pwr_model[g].q != PwrQStopped) begin
      note($sformatf("cycle %0d: tile %0d was not quiescent (its quiesce was refused)", cycle, g));
      continue;
    end
    gated_windows++;
    foreach (received[d]) if (d != g) others += be.received_at[d] - received[d];
    if (be.received_at[g] != received[g])
      fail($sformatf("tile %0d took BE packets while its clock was stopped", g));
    if (others > 0) flowing_windows++;
    note($sformatf("cycle %0d: %0d BE packets received by the other tiles while tile %0d was gated", cycle, others, g));
  end
  if (gated_windows < cycles / 2)
    fail($sformatf("tile %0d was gated in only %0d of %0d cycles", g, gated_windows, cycles));
  if (flowing_windows != gated_windows)
    fail($sformatf("other tiles' BE traffic stood still in %0d of %0d gated windows", gated_windows - flowing_windows,
                   gated_windows));

  // drain while the keeper still opens the gated tile's port after each wake
  pwr_be_settle(3 * image.cycle_len, 40 * image.cycle_len);
  pwr_keeper_on = 0;
  stop_traffic();
  note(be.summary());
  pwr_check_drops_exact("gated tile", total);
  if (be.lost_flits_to[g] == 0)
    fail($sformatf("no BE packet to tile %0d was dropped, the stall limit of %0d cycles was never reached", g, limit));
  if (be.received_at[g] <= received_gated_before)
    fail($sformatf("tile %0d received no BE packet after its first gated window", g));
  note($sformatf("BE flits to tile %0d dropped and counted: %0d; packets it received: %0d", g, be.lost_flits_to[g],
                 be.received_at[g]));
  pwr_final_checks("gated tile");
  pwr_model_stop();
  check_health();
endtask

// be_stall_drop: a tile stops reading its BE receive queue; no drop before BE_STALL_LIMIT, drops after it
task automatic test_be_stall_drop();
  tb_image image;
  tb_image images[$];
  logic [31:0] count;
  longint total;
  int d = 9;
  int sources[$] = '{1, 6, 14};
  int limit = 96;
  int phase_packets = 4;

  arm_watchdog(400000);
  power_on_reset();
  bring_up(case_path("IMAGE", "dense.txt"), 1, image);
  if (image == null) return;
  images.push_back(image);
  arm_watchdog(longint'(60) * image.cycle_len + 600000);
  start_traffic(images);
  // background load low enough for every other receiver to keep up; a drop elsewhere must still be counted
  be = new(axi);
  be.gap_max = 48;
  foreach (be.avoid[t]) be.avoid[t] = (t == d);
  foreach (be.lossy_dst[t]) be.lossy_dst[t] = (t != d);
  be.start();

  // below the default limit: the queue stays full for a while and nothing is lost
  be.mute[d] = 1;
  foreach (sources[i]) begin
    automatic int src = sources[i];
    fork
      for (int k = 0; k < phase_packets; k++) be.send_one(src, d, k % 2, MaxWords);
    join_none
  end
  noc_cycles(600);
  apb.read_ok(tile_reg(d, TileBeDrops), count);
  if (count != 0) fail($sformatf("tile %0d dropped %0d BE flits within 600 cycles of a full queue, limit %0d", d, count,
                                 Cfg.be_stall_limit));
  be.mute[d] = 0;
  noc_cycles(2000);
  if (be.lost_flits_to[d] != 0)
    fail($sformatf("%0d flits of packets to tile %0d lost below the stall limit", be.lost_flits_to[d], d));

  // past a limit of 96 cycles
  apb.write_ok(RegBeStallLimit, limit);
  be.lossy_dst[d] = 1;
  noc_cycles(16);
  pwr_drop_watch_start();
  be.mute[d] = 1;
  foreach (sources[i]) begin
    automatic int src = sources[i];
    fork
      for (int k = 0; k < 3 * phase_packets; k++) be.send_one(src, d, k % 2, MaxWords);
    join_none
  end
  noc_cycles(3000);
  pwr_drop_watch = 0;
  be.mute[d] = 0;
  pwr_be_settle(3000, 100000);
  stop_traffic();
  note(be.summary());
  if (pwr_drop_edge[d] < 0) fail($sformatf("tile %0d never dropped with its queue full past %0d cycles", d, limit));
  else begin
    note($sformatf("tile %0d: first BE drop %0d cycles after the last BE flit entered its ejector, %0d after it last took a head",
                   d, pwr_drop_gap[d], pwr_take_gap[d]));
    // the wait count restarts when a head is taken and must pass the limit, and the other VC can still take
    // the flits of an open packet meanwhile, so the flits on the eject link bound the drop only from above
    if (pwr_take_gap[d] < 0) fail($sformatf("tile %0d: no head taken by its ejector before the first drop", d));
    else if (pwr_take_gap[d] < limit)
      fail($sformatf("tile %0d: first drop %0d cycles after the ejector last took a head, BE_STALL_LIMIT is %0d", d,
                     pwr_take_gap[d], limit));
    if (pwr_drop_gap[d] > limit + 64)
      fail($sformatf("tile %0d: first drop %0d cycles after the last BE flit entered its ejector, BE_STALL_LIMIT is %0d",
                     d, pwr_drop_gap[d], limit));
  end
  for (int t = 0; t < N; t++)
    if (t != d && pwr_drop_edge[t] >= 0) note($sformatf("tile %0d also dropped BE flits", t));
  pwr_check_drops_exact("stall limit", total);
  if (be.lost_flits_to[d] == 0) fail($sformatf("no packet to tile %0d was lost past the stall limit", d));
  check_health();
endtask

// axi_mixed: several reads and writes open per tile, WRAP and FIXED bursts, beside TT and BE traffic
bit mixed_on;
int mixed_workers;
int mixed_probes[N];

// ticks between the testbench's clk_noc count and the block's time, as the scoreboard allows
localparam int PwrSlack = 64;

function automatic bit pwr_listed(int value, int list[$]);
  foreach (list[i]) if (list[i] == value) return 1;
  return 0;
endfunction

// the sources of an RX buffer's messages and the fewest words any of them carries
function automatic void mixed_sources(tb_image image, int tile, int port, ref int sources[$], output int min_words);
  sources.delete();
  min_words = MaxWords;
  for (int mode = 0; mode < NumModes; mode++)
    foreach (image.msgs[mode][i]) begin
      tb_msg_t msg = image.msgs[mode][i];
      int found[$];
      if (!tb_image::is_buffered(msg) || msg.dst != tile || msg.port != port) continue;
      found = sources.find_first_index(s) with (s == msg.src);
      if (found.size() == 0) sources.push_back(msg.src);
      if (msg.words < min_words) min_words = msg.words;
    end
endfunction

// a TX write of one new version with a chosen burst type, as write_tx does with INCR
task automatic mixed_write_tx(int tile, int port, int words, logic [1:0] burst);
  logic [63:0] data[$];
  tb_axi_txn txn;
  int version = scoreboard.next_version(tile, port);
  for (int k = 0; k < words; k++) data.push_back(tt_word(tile, port, version, k));
  scoreboard.version_started(tile, port, version, noc_cycle);
  axi[tile].write_burst(tx_buf_addr(port), data, burst, txn);
  if (txn.lost) begin
    scoreboard.version_ended(tile, port, version, noc_cycle, 0, 1);
    fail($sformatf("tx %0d.%0d: write lost", tile, port));
  end else begin
    scoreboard.version_ended(tile, port, version, noc_cycle, txn.resp[0] == AxiRespOkay, txn.resp[0] != AxiRespOkay);
    if (txn.resp[0] != AxiRespOkay)
      fail($sformatf("tx %0d.%0d: %s write of %0d words, response %0d", tile, port,
                     burst == AxiBurstWrap ? "WRAP" : "INCR", words, txn.resp[0]));
  end
endtask

// payload words read back in a WRAP burst: one version of one source, each word in its place
task automatic mixed_wrap_read(int tile, int port, tb_image image);
  int sources[$];
  int min_words;
  int len;
  int start;
  int src;
  int version;
  tb_axi_txn txn;
  mixed_sources(image, tile, port, sources, min_words);
  if (sources.size() == 0 || !scoreboard.seen[tile][port]) return;
  len = (min_words >= 8) ? 8 : (min_words >= 4) ? 4 : (min_words >= 2) ? 2 : 0;
  if (len == 0) return;
  if (len > 2 && rnd(2)) len = len / 2;
  start = 1 + rnd(len - 1);
  axi[tile].read_burst(rx_buf_addr(port) + 16'(8 * start), len, txn, AxiBurstWrap);
  if (txn.lost) return;
  if (txn.worst_resp() != AxiRespOkay || txn.data.size() != len) begin
    fail($sformatf("rx %0d.%0d: WRAP read of %0d beats from word %0d, response %0d, %0d beats", tile, port, len, start,
                   txn.worst_resp(), txn.data.size()));
    return;
  end
  src = int'(txn.data[0][59:56]);
  version = int'(txn.data[0][31:0]);
  if (!pwr_listed(src, sources))
    fail($sformatf("rx %0d.%0d: WRAP read shows source %0d, which sends nothing there", tile, port, src));
  else if (version >= scoreboard.versions[src][port].size())
    fail($sformatf("rx %0d.%0d: WRAP read shows version %0d of tx %0d.%0d, never written", tile, port, version, src,
                   port));
  foreach (txn.data[i]) begin
    int word = (start + i) % len;
    if (txn.data[i] != tt_word(src, port, version, word))
      fail($sformatf("rx %0d.%0d: WRAP beat %0d is 0x%016h, word %0d of version %0d from tile %0d expected", tile,
                     port, i, txn.data[i], word, version, src));
  end
endtask

// the status pair in a WRAP from word 9, and the arrival time in a FIXED burst
task automatic mixed_status_read(int tile, int port, tb_image image);
  int sources[$];
  int min_words;
  tb_axi_txn txn;
  longint slack = PwrSlack;
  mixed_sources(image, tile, port, sources, min_words);
  if (sources.size() == 0 || !scoreboard.seen[tile][port]) return;
  if (rnd(2)) begin
    logic [63:0] status;
    axi[tile].read_burst(rx_buf_addr(port) + 16'(8 * 9), 2, txn, AxiBurstWrap);
    if (txn.lost) return;
    if (txn.worst_resp() != AxiRespOkay || txn.data.size() != 2) begin
      fail($sformatf("rx %0d.%0d: WRAP read of the status pair, response %0d", tile, port, txn.worst_resp()));
      return;
    end
    status = txn.data[1];
    if (!status[0] || status[3:1] != 0 || !pwr_listed(int'(status[23:20]), sources) || status[31:24] != 0)
      fail($sformatf("rx %0d.%0d: status 0x%016h in a WRAP read", tile, port, status));
    if (longint'(txn.data[0]) > scoreboard.now_of(txn.end_cycle) + slack)
      fail($sformatf("rx %0d.%0d: arrival %0d after the WRAP read ended", tile, port, txn.data[0]));
  end else begin
    int beats = 2 + rnd(4);
    axi[tile].read_burst(rx_buf_addr(port) + 16'(8 * 9), beats, txn, AxiBurstFixed);
    if (txn.lost) return;
    if (txn.worst_resp() != AxiRespOkay || txn.data.size() != beats) begin
      fail($sformatf("rx %0d.%0d: FIXED read of word 9, response %0d", tile, port, txn.worst_resp()));
      return;
    end
    foreach (txn.data[i])
      if (txn.data[i] != txn.data[0])
        fail($sformatf("rx %0d.%0d: FIXED read of the arrival time changed from %0d to %0d within one burst", tile,
                       port, txn.data[0], txn.data[i]));
    if (longint'(txn.data[0]) > scoreboard.now_of(txn.end_cycle) + slack)
      fail($sformatf("rx %0d.%0d: arrival %0d after the FIXED read ended", tile, port, txn.data[0]));
  end
endtask

// tile registers in single-beat INCR or FIXED bursts, and accesses that must be refused
task automatic mixed_register(int tile, tb_image image);
  tb_axi_txn txn;
  logic [1:0] burst = rnd(2) ? AxiBurstFixed : AxiBurstIncr;
  longint slack = PwrSlack;
  logic [63:0] value;
  case (rnd(7))
    0: begin
      axi[tile].read_burst(AxiTileStatus, 1, txn, burst);
      value = txn.data.size() != 0 ? txn.data[0] : '0;
      if (!txn.lost && (txn.resp[0] != AxiRespOkay || !value[TileStatusRunning] || !value[TileStatusBank] ||
                        !value[TileStatusTimeValid] || value[TileStatusTtStopped] || value[TileStatusCutOff]))
        fail($sformatf("tile %0d: TILE_STATUS 0x%016h response %0d", tile, value, txn.resp[0]));
    end
    1: begin
      axi[tile].read_burst(AxiTime, 1, txn, burst);
      value = txn.data.size() != 0 ? txn.data[0] : '0;
      if (!txn.lost && (txn.resp[0] != AxiRespOkay || longint'(value) < scoreboard.now_of(txn.start_cycle) - slack ||
                        longint'(value) > scoreboard.now_of(txn.end_cycle) + slack))
        fail($sformatf("tile %0d: TIME %0d read between %0d and %0d, response %0d", tile, value,
                       scoreboard.now_of(txn.start_cycle), scoreboard.now_of(txn.end_cycle), txn.resp[0]));
    end
    2: begin
      longint low;
      longint high;
      axi[tile].read_burst(AxiCycle, 1, txn, burst);
      value = txn.data.size() != 0 ? txn.data[0] : '0;
      low  = scoreboard.timeline.cycle_at(scoreboard.now_of(txn.start_cycle) - slack);
      high = scoreboard.timeline.cycle_at(scoreboard.now_of(txn.end_cycle) + slack);
      if (!txn.lost && (txn.resp[0] != AxiRespOkay || longint'(value[63:20]) < low || longint'(value[63:20]) > high ||
                        int'(value[19:0]) >= image.cycle_len))
        fail($sformatf("tile %0d: CYCLE 0x%016h, cycle %0d to %0d expected, response %0d", tile, value, low, high,
                       txn.resp[0]));
    end
    3: begin
      axi[tile].read_burst(AxiIrqEnable, 1, txn, burst);
      if (!txn.lost && (txn.resp[0] != AxiRespOkay || txn.data[0] != 0))
        fail($sformatf("tile %0d: IRQ_ENABLE 0x%016h response %0d", tile, txn.data[0], txn.resp[0]));
    end
    4: begin
      axi[tile].read_burst(AxiBeRxCount, 1, txn, burst);
      if (!txn.lost && (txn.resp[0] != AxiRespOkay || txn.data[0] > Cfg.be_recv_flits / 3))
        fail($sformatf("tile %0d: BE_RX_COUNT %0d response %0d", tile, txn.data[0], txn.resp[0]));
    end
    5: begin
      // a register takes single beats only, and a read-only one refuses writes
      logic [63:0] words[$];
      axi[tile].read_burst(AxiTileStatus, 2, txn, AxiBurstWrap);
      if (!txn.lost && txn.resp[txn.resp.size()-1] != AxiRespSlverr)
        fail($sformatf("tile %0d: two-beat WRAP read of TILE_STATUS ended with %0d", tile, txn.worst_resp()));
      words.push_back('1);
      axi[tile].write_burst(AxiTileStatus, words, burst, txn);
      if (!txn.lost && txn.resp[0] != AxiRespSlverr)
        fail($sformatf("tile %0d: write to TILE_STATUS ended with %0d", tile, txn.resp[0]));
      mixed_probes[tile]++;
    end
    default: begin
      axi[tile].read_burst(16'h0400, 1, txn, burst);
      if (!txn.lost && txn.resp[0] != AxiRespDecerr)
        fail($sformatf("tile %0d: read of unmapped 0x0400 ended with %0d", tile, txn.resp[0]));
      mixed_probes[tile]++;
    end
  endcase
endtask

// a WRAP write that does not start at word 0 of a TX buffer is refused and publishes nothing
task automatic mixed_refused_write(int tile, int port);
  logic [63:0] data[$];
  tb_axi_txn txn;
  int version = 32'h7FFF_0000 + rnd(1000);
  for (int k = 0; k < 4; k++) data.push_back(tt_word(tile, port, version, (2 + k) % 4));
  axi[tile].write_burst(tx_buf_addr(port) + 16'(16), data, AxiBurstWrap, txn);
  if (!txn.lost && txn.resp[0] != AxiRespSlverr)
    fail($sformatf("tx %0d.%0d: WRAP write from word 2 ended with %0d, SLVERR expected", tile, port, txn.resp[0]));
  mixed_probes[tile]++;
endtask

task automatic mixed_rx_worker(int tile, int part, tb_image image);
  int ports[$];
  mixed_workers++;
  foreach (reader_ports[tile][i]) if (i % 2 == part) ports.push_back(reader_ports[tile][i]);
  while (mixed_on && ports.size() != 0) begin
    foreach (ports[i]) begin
      int pick = rnd(10);
      tb_axi_txn txn;
      if (!mixed_on) break;
      if (pick < 6) read_rx(tile, ports[i], txn);
      else if (pick < 8) mixed_wrap_read(tile, ports[i], image);
      else mixed_status_read(tile, ports[i], image);
    end
    axi[tile].tick(rnd(4));
  end
  mixed_workers--;
endtask

task automatic mixed_tx_worker(int tile, int part, tb_image images[$]);
  int ports[$];
  int sending[$];
  mixed_workers++;
  for (int port = 0; port < MsgBufs; port++) if (tx_words(images, tile, port) > 0) sending.push_back(port);
  foreach (sending[i]) if (i % 2 == part) ports.push_back(sending[i]);
  while (mixed_on && ports.size() != 0) begin
    int port = ports[rnd(ports.size())];
    int words = tx_words(images, tile, port);
    axi[tile].tick(20 + rnd(150));
    if (!mixed_on) break;
    if (rnd(10) == 0) mixed_refused_write(tile, port);
    else mixed_write_tx(tile, port, words, (words inside {2, 4, 8} && rnd(2)) ? AxiBurstWrap : AxiBurstIncr);
  end
  mixed_workers--;
endtask

task automatic mixed_register_worker(int tile, tb_image image);
  mixed_workers++;
  while (mixed_on) begin
    axi[tile].tick(10 + rnd(60));
    if (!mixed_on) break;
    mixed_register(tile, image);
  end
  mixed_workers--;
endtask

task automatic test_axi_mixed();
  tb_image image;
  tb_image images[$];
  longint total;
  int missing;
  int cycles = 40;

  arm_watchdog(400000);
  power_on_reset();
  bring_up(case_path("IMAGE", "dense.txt"), 1, image);
  if (image == null) return;
  images.push_back(image);
  check_time_registers();
  arm_watchdog(longint'(cycles + 8) * image.cycle_len + 400000);
  set_reader_ports(images);
  for (int t = 0; t < N; t++) axi[t].outstanding = 4;
  be = new(axi);
  be.burst_mix = 1;
  foreach (be.lossy_dst[d]) be.lossy_dst[d] = 1;
  be.start();
  mixed_on = 1;
  for (int t = 0; t < N; t++) begin
    automatic int tile = t;
    fork
      mixed_rx_worker(tile, 0, image);
      mixed_rx_worker(tile, 1, image);
      mixed_tx_worker(tile, 0, images);
      mixed_tx_worker(tile, 1, images);
      mixed_register_worker(tile, image);
    join_none
  end
  wait_cycles_of_schedule(cycles);
  mixed_on = 0;
  while (mixed_workers != 0) @(negedge clk_noc);
  pwr_be_settle(3000, 100000);
  note(be.summary());
  pwr_check_drops_exact("axi_mixed", total);

  scoreboard.report(image, missing);
  if (missing != 0) fail($sformatf("%0d scheduled messages never sampled in their RX buffer", missing));
  for (int t = 0; t < N; t++) begin
    note($sformatf("tile %0d: up to %0d writes and %0d reads open, %0d WRAP and %0d FIXED bursts, %0d refused accesses",
                   t, axi[t].writes_peak, axi[t].reads_peak, axi[t].wrap_bursts, axi[t].fixed_bursts,
                   mixed_probes[t]));
    if (axi[t].writes_peak < 2 || axi[t].reads_peak < 2)
      fail($sformatf("tile %0d never had two writes and two reads open at once", t));
    if (axi[t].wrap_bursts == 0 || axi[t].fixed_bursts == 0) fail($sformatf("tile %0d ran no WRAP or no FIXED burst", t));
    axi[t].outstanding = 1;
  end
  check_health();
endtask

// firmware_sequence: the firmware's start of modes.txt, then a permanent link fault read back from FAULT_LOG
task automatic test_firmware_sequence();
  tb_image image;
  tb_image images[$];
  model_fault_t model;
  logic [31:0] value;
  logic [31:0] expected;
  longint fault_cycle;
  longint fault_time;
  int eval_tick;
  int kind = FaultDrop + rnd(FaultKinds);
  int first_link = LinkResBase + rnd(MaxRes - LinkResBase);
  int res = -1;
  bit err;
  bit ok;

  arm_watchdog(400000);
  power_on_reset();

  // apb_write(SCHED_BANK_SEL, 1); load_image("modes.txt"); apb_write(COMMIT_AT_CYCLE, n); poll(STATUS.ACTIVE_BANK == 1)
  apb.apb_write(RegSchedBankSel, 1, err);
  if (err) fail("SCHED_BANK_SEL write refused");
  apb.load_image(case_path("IMAGE", "modes.txt"), image);
  if (image == null) return;
  // load_image writes no EVAL_TICK, and diagnosis evaluates on the image's eval tick
  eval_tick = ppn_model_eval_tick();
  if (eval_tick < 0) begin
    fail($sformatf("%s holds no eval line", image.path));
    return;
  end
  apb.write_ok(RegEvalTick1, eval_tick);
  images.push_back(image);
  write_all_tx(images);
  apb.apb_write(RegCommitAtCycle, rnd(1000), err);
  if (err) begin
    fail("COMMIT_AT_CYCLE refused for the start of bank 1");
    return;
  end
  apb.poll(RegStatus, 1 << StatusActiveBank, 1 << StatusActiveBank, 20000, ok);
  if (!ok) begin
    fail("STATUS.ACTIVE_BANK never became 1");
    return;
  end
  apb.read_ok(RegStatus, value);
  if (!value[StatusRunning]) fail($sformatf("STATUS 0x%08h with ACTIVE_BANK 1 but not running", value));
  calibrate_time();
  scoreboard.start(last_epoch, image);
  fault_cycle = current_cycle() + 2;
  arm_watchdog(longint'(fault_cycle + SweepCycles + 6) * image.cycle_len + 200000);

  // a link the model names within eight cycles for this fault kind
  for (int i = 0; i < MaxRes - LinkResBase && res < 0; i++) begin
    int link = LinkResBase + (first_link - LinkResBase + i) % (MaxRes - LinkResBase);
    if (model_fault(kind, link, int'(fault_cycle), SweepCycles, image, model) != 0) begin
      fail($sformatf("model could not simulate %s at %s", fault_kind_name(kind), res_name(link)));
      return;
    end
    if (model.local_kind == EvalNamed && model.named == link) begin
      // a group shown before the name would be logged too
      bit quiet = 1;
      for (longint cycle = fault_cycle; cycle < model.local_cycle; cycle++)
        if (ppn_model_sim_eval(int'(cycle), EvalKind) != EvalNone) quiet = 0;
      if (quiet) res = link;
    end
  end
  if (res < 0) begin
    fail($sformatf("the model names no link for a %s fault in %s", fault_kind_name(kind), image.path));
    return;
  end
  expected = {1'b1, 3'(model.named_class), 7'(res), 21'(model.local_cycle)};
  error_route_from_model();
  note($sformatf("%s at %s from cycle %0d: the model names it as %s in cycle %0d, FAULT_LOG 0x%08h expected",
                 fault_kind_name(kind), res_name(res), fault_cycle, result_name(model.named_class),
                 model.local_cycle, expected));

  fault_time = scoreboard.timeline.cycle_start(fault_cycle);
  wait_until_now(fault_time - 4);
  fault_inject(kind, res, edge_of_now(fault_time));
  wait_until_now(scoreboard.timeline.cycle_start(model.local_cycle) + eval_tick + DiagEvalTicks + PollMargin);

  // apb_read(FAULT_LOG)
  apb.read_ok(RegFaultLogCount, value);
  if (value[4:0] != 1) fail($sformatf("FAULT_LOG_COUNT 0x%08h, one entry expected", value));
  apb.apb_read(RegFaultLog, value, err);
  if (err) fail("FAULT_LOG read ended with PSLVERR");
  else if (value != expected)
    fail($sformatf("FAULT_LOG 0x%08h (class %0d, resource %0d, cycle %0d), 0x%08h expected (class %0d, %s, cycle %0d)",
                   value, value[30:28], value[27:21], value[20:0], expected, model.named_class, res_name(res),
                   model.local_cycle));
  apb.read_ok(RegFaultLog, value);
  if (value != 0) fail($sformatf("FAULT_LOG 0x%08h after its only entry was read, zero expected", value));
  fault_release();
  check_error_counters();
endtask

// SECDED of the specification: data bit j at the j-th position from 3 that is no power of two, check bit i the
// parity of the data bits whose position has bit i set, the last check bit the parity of all other bits
function automatic logic [7:0] pwr_check_bits(logic [69:0] data, int data_bits, int check_bits);
  logic [7:0] check = '0;
  int position = 3;
  for (int j = 0; j < data_bits; j++) begin
    while ((position & (position - 1)) == 0) position++;
    for (int i = 0; i < check_bits - 1; i++) if (position[i]) check[i] ^= data[j];
    position++;
  end
  for (int j = 0; j < data_bits; j++) check[check_bits-1] ^= data[j];
  for (int i = 0; i < check_bits - 1; i++) check[check_bits-1] ^= check[i];
  return check;
endfunction

function automatic logic [77:0] pwr_entry_code(logic [69:0] data);
  return {pwr_check_bits(data, EntryW, EntryCheckW), data};
endfunction

function automatic logic [77:0] pwr_window_code(logic [31:0] data);
  return 78'({pwr_check_bits(70'(data), WinW, WinCheckW)[WinCheckW-1:0], data});
endfunction

// Backdoor on every tile's bank RAM (both halves) and window RAM, in the storage of ppn_ram_sp. The storage is
// written rather than forced, so that the block's own write-back can still be seen in it.
localparam int PwrRamEntries = 0;
localparam int PwrRamWindows = 1;
localparam int PwrRamRows = 2048;

int          bd_tile;
int          bd_ram;
int          bd_addr;
bit          bd_write;
bit          bd_clear;
bit          bd_done;
logic [77:0] bd_data;
event        bd_go;

for (genvar t = 0; t < N; t++) begin : gen_pwr_backdoor
  always @(bd_go)
    if (bd_tile == t) begin
      if (bd_clear) begin
        for (int a = 0; a < PwrRamRows; a++) begin
          dut.gen_tile[t].u_tile.u_sched.u_ram.u_macro_lo.mem_q[a] = '0;
          dut.gen_tile[t].u_tile.u_sched.u_ram.u_macro_hi.mem_q[a] = '0;
          dut.gen_tile[t].u_tile.u_guard.u_walk.u_ram.mem_q[a] = '0;
        end
      end else if (bd_ram == PwrRamEntries) begin
        if (bd_write) begin
          dut.gen_tile[t].u_tile.u_sched.u_ram.u_macro_lo.mem_q[bd_addr] = bd_data[38:0];
          dut.gen_tile[t].u_tile.u_sched.u_ram.u_macro_hi.mem_q[bd_addr] = bd_data[77:39];
        end
        bd_data = {dut.gen_tile[t].u_tile.u_sched.u_ram.u_macro_hi.mem_q[bd_addr],
                   dut.gen_tile[t].u_tile.u_sched.u_ram.u_macro_lo.mem_q[bd_addr]};
      end else begin
        if (bd_write) dut.gen_tile[t].u_tile.u_guard.u_walk.u_ram.mem_q[bd_addr] = bd_data[38:0];
        bd_data = 78'(dut.gen_tile[t].u_tile.u_guard.u_walk.u_ram.mem_q[bd_addr]);
      end
      bd_done = 1;
    end
end

task automatic pwr_backdoor(int tile, int ram, int addr, bit write, inout logic [77:0] data);
  bd_tile = tile;
  bd_ram = ram;
  bd_addr = addr;
  bd_write = write;
  bd_clear = 0;
  bd_data = data;
  bd_done = 0;
  ->bd_go;
  wait (bd_done);
  data = bd_data;
endtask

// every row of every RAM holds a valid codeword (all zero), as it would after firmware cleared it
task automatic pwr_backdoor_clear();
  for (int t = 0; t < N; t++) begin
    bd_tile = t;
    bd_clear = 1;
    bd_done = 0;
    ->bd_go;
    wait (bd_done);
  end
  bd_clear = 0;
endtask

// bank RAM writes of the scrub's tile, seen at the RAM's port
localparam int ScrubTile = 0;
localparam int ScrubSlowInterval = 64;

typedef struct {
  longint      edge_count;
  logic [77:0] data;
} pwr_ram_write_t;

pwr_ram_write_t scrub_writes[int][$];
bit             scrub_watch;

always @(posedge clk_noc)
  if (scrub_watch) begin
    if (dut.gen_tile[ScrubTile].u_tile.u_sched.u_ram.u_macro_lo.req_i === 1'b1 &&
        dut.gen_tile[ScrubTile].u_tile.u_sched.u_ram.u_macro_lo.we_i === 1'b1) begin
      pwr_ram_write_t write;
      automatic int addr = int'(dut.gen_tile[ScrubTile].u_tile.u_sched.u_ram.u_macro_lo.addr_i);
      write.edge_count = noc_cycle + 1;
      write.data = {dut.gen_tile[ScrubTile].u_tile.u_sched.u_ram.u_macro_hi.wdata_i,
                    dut.gen_tile[ScrubTile].u_tile.u_sched.u_ram.u_macro_lo.wdata_i};
      scrub_writes[addr].push_back(write);
    end
  end

// The scrub is enabled for one read of the next entry in its walk, and the APB write of that entry follows
// back to back. The APB sequence cannot issue before the scrub's acknowledge, so the write reaches the tile
// with the write-back still pending only while the walkers hold the RAM port, which the scrub tile's walkers
// in power.txt do from the cycle boundary on. The enable is placed lead ticks before a boundary.
task automatic scrub_race_one(int entry, int lead, output longint enable_edge);
  bit err;
  longint next = current_cycle() + 1;
  if (scoreboard.timeline.cycle_start(next) - lead < scoreboard.now_of(noc_cycle) + 8) next++;
  wait_until_now(scoreboard.timeline.cycle_start(next) - lead);
  apb.write_ok(RegScrubCtrl, (32'(ScrubSlowInterval) << 16) | 32'd1);
  enable_edge = noc_cycle;
  apb.immediate = 1;
  apb.apb_write(entry_reg(ScrubTile, entry, 2), 32'(entry & 'h3F), err);
  if (err) fail($sformatf("entry %0d of bank 0: write behind the scrub read refused", entry));
  apb.immediate = 1;
  apb.write_ok(RegScrubCtrl, 32'(ScrubSlowInterval) << 16);
endtask

// the scrub's count of corrections, polled until it reaches a value
task automatic scrub_wait_corrected(int count, longint cycles, output bit reached);
  logic [31:0] value;
  longint deadline = noc_cycle + cycles;
  reached = 0;
  while (noc_cycle < deadline) begin
    apb.read_ok(RegScrubCorrected, value);
    if (value >= count) begin
      reached = value == count;
      if (value != count) fail($sformatf("SCRUB_CORRECTED jumped to %0d, %0d expected", value, count));
      return;
    end
    noc_cycles(4);
  end
endtask

// scrub: single-bit errors corrected and written back, a double-bit error counted as fatal, and APB writes that
// meet a pending scrub write-back of the same entry
task automatic test_scrub();
  tb_image image;
  logic [31:0] value;
  logic [77:0] word;
  logic [77:0] flipped;
  logic [69:0] entry_data;
  logic [31:0] window_data;
  logic [69:0] race_data;
  logic [31:0] staged_low = 32'h5A5A_1234;
  logic [31:0] staged_high = 32'hC0DE_0F0F;
  int entry_single = 40;
  int entry_double = 47;
  int window_single = 20;
  int race_first = 48;
  int race_count = 32;
  int race_leads = 24;
  longint race_edge[int];
  int race_lead[int];
  int dropped_at_lead[int];
  int bit_a;
  int bit_b;
  int dropped = 0;
  int preceded = 0;
  int corrected = 0;
  bit reached;
  longint deadline;
  string leads = "";

  error_counts_open(CountSched, 16'(1 << ScrubTile), "uncorrectable words written by backdoor");
  arm_watchdog(600000);
  power_on_reset();
  pwr_backdoor_clear();
  bring_up(case_path("IMAGE", "power.txt"), 1, image);
  if (image == null) return;

  // known words in bank 0 of the scrub tile, their check bits made by the block
  entry_data = {6'(rnd(64)), 32'(rnd(32'hFFFF_FFFF)), 32'(rnd(32'hFFFF_FFFF))};
  window_data = 32'(rnd(32'hFFFF_FFFF));
  apb.write_ok(RegSchedBankSel, 0);
  for (int k = 0; k < 2; k++) begin
    int entry = (k == 0) ? entry_single : entry_double;
    apb.write_ok(entry_reg(ScrubTile, entry, 0), entry_data[31:0]);
    apb.write_ok(entry_reg(ScrubTile, entry, 1), entry_data[63:32]);
    apb.write_ok(entry_reg(ScrubTile, entry, 2), 32'(entry_data[69:64]));
  end
  apb.write_ok(window_reg(ScrubTile, window_single), window_data);
  pwr_backdoor(ScrubTile, PwrRamEntries, entry_single, 0, word);
  if (word != pwr_entry_code(entry_data))
    fail($sformatf("entry stored as 0x%020h, SECDED of the specification gives 0x%020h", word,
                   pwr_entry_code(entry_data)));
  apb.read_ok(entry_reg(ScrubTile, entry_single, 3), value);
  if (value[7:0] != word[77:70]) fail($sformatf("check bits read as 0x%02h, stored 0x%02h", value[7:0], word[77:70]));
  pwr_backdoor(ScrubTile, PwrRamWindows, window_single, 0, word);
  if (word[38:0] != pwr_window_code(window_data)[38:0])
    fail($sformatf("window stored as 0x%010h, SECDED of the specification gives 0x%010h", word[38:0],
                   pwr_window_code(window_data)[38:0]));

  // the errors
  bit_a = rnd(EntryCodeW);
  flipped = pwr_entry_code(entry_data);
  flipped[bit_a] ^= 1'b1;
  pwr_backdoor(ScrubTile, PwrRamEntries, entry_single, 1, flipped);
  bit_a = rnd(EntryCodeW);
  bit_b = (bit_a + 1 + rnd(EntryCodeW - 1)) % EntryCodeW;
  flipped = pwr_entry_code(entry_data);
  flipped[bit_a] ^= 1'b1;
  flipped[bit_b] ^= 1'b1;
  pwr_backdoor(ScrubTile, PwrRamEntries, entry_double, 1, flipped);
  bit_a = rnd(WinCodeW);
  flipped = pwr_window_code(window_data);
  flipped[bit_a] ^= 1'b1;
  pwr_backdoor(ScrubTile, PwrRamWindows, window_single, 1, flipped);
  for (int k = 0; k < race_count; k++) begin
    flipped = '0;
    flipped[rnd(EntryCodeW)] = 1'b1;
    pwr_backdoor(ScrubTile, PwrRamEntries, race_first + k, 1, flipped);
  end

  // counters from zero and the staged words for the race
  apb.write_ok(RegScrubCorrected, 0);
  apb.write_ok(RegScrubFatal, 0);
  apb.write_ok(tile_reg(ScrubTile, TileEccCorrected), 0);
  apb.write_ok(RegIrqStatus, 32'(1) << IrqScrubFatal);
  apb.write_ok(entry_reg(ScrubTile, race_first, 0), staged_low);
  apb.write_ok(entry_reg(ScrubTile, race_first, 1), staged_high);
  scrub_writes.delete();
  scrub_watch = 1;

  // walk slowly up to the double error in the entry before the race entries, and stop there
  apb.write_ok(RegScrubCtrl, (32'(ScrubSlowInterval) << 16) | 32'd1);
  deadline = noc_cycle + 200000;
  do begin
    apb.read_ok(RegScrubFatal, value);
    if (value == 0) noc_cycles(2);
  end while (value == 0 && noc_cycle < deadline);
  apb.write_ok(RegScrubCtrl, 32'(ScrubSlowInterval) << 16);
  if (value != 1) begin
    fail($sformatf("SCRUB_FATAL %0d after walking to entry %0d of tile %0d, one expected", value, entry_double,
                   ScrubTile));
    return;
  end
  apb.read_ok(RegScrubCorrected, value);
  corrected = 1;
  if (value != corrected)
    fail($sformatf("SCRUB_CORRECTED %0d after entry %0d, only entry %0d corrected expected", value, entry_double,
                   entry_single));

  // one race entry per cycle, the enable moved by a tick from one to the next
  for (int k = 0; k < race_count; k++) begin
    int entry = race_first + k;
    longint enable_edge;
    race_lead[entry] = race_leads - 1 - k;
    scrub_race_one(entry, race_lead[entry], enable_edge);
    race_edge[entry] = enable_edge;
    apb.read_ok(RegScrubCorrected, value);
    corrected++;
    if (value != corrected) begin
      fail($sformatf("entry %0d: SCRUB_CORRECTED %0d after the race, %0d expected, so the scrub did not read it ahead of the APB write",
                     entry, value, corrected));
      corrected = value;
    end
  end

  // on at speed to window 20 of bank 0, read after the tile's 2,048 entries
  apb.write_ok(RegScrubCtrl, 32'd1);
  scrub_wait_corrected(corrected + 1, 400000, reached);
  apb.write_ok(RegScrubCtrl, 0);
  noc_cycles(100);
  scrub_watch = 0;
  if (!reached) begin
    fail($sformatf("the scrub never corrected window %0d of bank 0 of tile %0d", window_single, ScrubTile));
    return;
  end
  corrected++;

  // corrected and written back
  pwr_backdoor(ScrubTile, PwrRamEntries, entry_single, 0, word);
  if (word != pwr_entry_code(entry_data))
    fail($sformatf("entry %0d stored as 0x%020h after the scrub, 0x%020h expected", entry_single, word,
                   pwr_entry_code(entry_data)));
  pwr_backdoor(ScrubTile, PwrRamWindows, window_single, 0, word);
  if (word[38:0] != pwr_window_code(window_data)[38:0])
    fail($sformatf("window %0d stored as 0x%010h after the scrub, 0x%010h expected", window_single, word[38:0],
                   pwr_window_code(window_data)[38:0]));
  for (int k = 0; k < 3; k++) begin
    apb.read_ok(entry_reg(ScrubTile, entry_single, k), value);
    if (value != ((k == 2) ? 32'(entry_data[69:64]) : entry_data[32*k+:32]))
      fail($sformatf("entry %0d word %0d reads 0x%08h after the scrub", entry_single, k, value));
  end
  apb.read_ok(window_reg(ScrubTile, window_single), value);
  if (value != window_data) fail($sformatf("window %0d reads 0x%08h, 0x%08h written", window_single, value,
                                           window_data));

  // The race entries: the APB data must stay. The corrected word is the zero codeword, so a RAM write of zero
  // after the enable is the write-back, and an entry with none had its write-back dropped.
  race_data = {6'h0, staged_high, staged_low};
  for (int k = 0; k < race_count; k++) begin
    int entry = race_first + k;
    bit write_seen = 0;
    bit write_back_after = 0;
    bit write_back_before = 0;
    race_data[69:64] = 6'(entry & 'h3F);
    foreach (scrub_writes[entry][w]) begin
      if (scrub_writes[entry][w].edge_count < race_edge[entry]) continue;
      if (scrub_writes[entry][w].data == pwr_entry_code(race_data)) write_seen = 1;
      else if (scrub_writes[entry][w].data == '0) begin
        if (write_seen) write_back_after = 1;
        else write_back_before = 1;
      end else fail($sformatf("entry %0d written with 0x%020h", entry, scrub_writes[entry][w].data));
    end
    pwr_backdoor(ScrubTile, PwrRamEntries, entry, 0, word);
    if (!write_seen) fail($sformatf("entry %0d: the APB write behind the scrub read never reached the RAM", entry));
    if (write_back_after) fail($sformatf("entry %0d: the scrub write-back came after the APB write", entry));
    if (word != pwr_entry_code(race_data))
      fail($sformatf("entry %0d stored as 0x%020h, the APB write 0x%020h expected", entry, word,
                     pwr_entry_code(race_data)));
    for (int w = 0; w < 3; w++) begin
      apb.read_ok(entry_reg(ScrubTile, entry, w), value);
      if (value != ((w == 2) ? 32'(race_data[69:64]) : race_data[32*w+:32]))
        fail($sformatf("entry %0d word %0d reads 0x%08h, the APB write expected", entry, w, value));
    end
    if (write_back_before) preceded++;
    else if (write_seen && !write_back_after) begin
      dropped++;
      if (!dropped_at_lead.exists(race_lead[entry])) dropped_at_lead[race_lead[entry]] = 0;
      dropped_at_lead[race_lead[entry]]++;
    end
  end
  foreach (dropped_at_lead[lead]) leads = {leads, $sformatf(" %0d", lead)};
  note($sformatf("race: %0d APB writes behind a scrub read; the write-back was dropped %0d times (enable leads%s) and came first %0d times",
                 race_count, dropped, leads, preceded));
  if (dropped == 0)
    fail("no write-back was still pending when the APB write reached the tile, so the dropped write-back was never exercised");

  // counts, the fatal word and its interrupt
  apb.read_ok(RegScrubCorrected, value);
  if (value != race_count + 2) fail($sformatf("SCRUB_CORRECTED %0d, %0d expected", value, race_count + 2));
  apb.read_ok(tile_reg(ScrubTile, TileEccCorrected), value);
  if (value != race_count + 2) fail($sformatf("tile %0d ECC_CORRECTED %0d, %0d expected", ScrubTile, value,
                                              race_count + 2));
  apb.read_ok(RegScrubFatal, value);
  if (value != 1) fail($sformatf("SCRUB_FATAL %0d, one expected", value));
  apb.read_ok(RegScrubLast, value);
  if (value != ((32'd1 << 31) | (32'(ScrubTile) << 16) | 32'(entry_double)))
    fail($sformatf("SCRUB_LAST 0x%08h, tile %0d entry %0d of bank 0 expected", value, ScrubTile, entry_double));
  apb.write_ok(RegIrqEnable, 32'(1) << IrqScrubFatal);
  apb.read_ok(RegIrqStatus, value);
  if (!value[IrqScrubFatal]) fail($sformatf("IRQ_STATUS 0x%08h, SCRUB_FATAL expected", value));
  noc_cycles(2);
  if (irq_noc !== 1'b1) fail("irq_noc low with SCRUB_FATAL set and enabled");
  apb.write_ok(RegIrqStatus, 32'(1) << IrqScrubFatal);
  apb.write_ok(RegIrqEnable, 0);
  pwr_backdoor(ScrubTile, PwrRamEntries, entry_double, 0, word);
  if (word == pwr_entry_code(entry_data)) fail("the uncorrectable entry was rewritten");
  check_health();
endtask

// ecc_walk_fatal: an uncorrectable header of the running mode stops TT transmission at its tile only
task automatic test_ecc_walk_fatal();
  tb_image image;
  logic [77:0] word;
  logic [31:0] value;
  longint tt_heads;
  int tile = rnd(N);
  int bit_a;
  int bit_b;

  arm_watchdog(400000);
  power_on_reset();
  bring_up(case_path("IMAGE", "dense.txt"), 1, image);
  if (image == null) return;
  arm_watchdog(longint'(12) * image.cycle_len + 400000);
  wait_cycles_of_schedule(1);
  apb.write_ok(RegIrqStatus, 32'hFFFF_FFFF);
  apb.read_ok(RegTileStopped, value);
  if (value != 0) fail($sformatf("TILE_STOPPED 0x%04h before the error", value[15:0]));

  // two bits of every mode header in bank 1, so the header the walkers read next is uncorrectable
  bit_a = rnd(EntryCodeW);
  bit_b = (bit_a + 1 + rnd(EntryCodeW - 1)) % EntryCodeW;
  for (int mode = 0; mode < 8; mode++) begin
    pwr_backdoor(tile, PwrRamEntries, 1024 + mode, 0, word);
    word[bit_a] ^= 1'b1;
    word[bit_b] ^= 1'b1;
    pwr_backdoor(tile, PwrRamEntries, 1024 + mode, 1, word);
  end
  wait_cycles_of_schedule(2);

  apb.read_ok(RegTileStopped, value);
  if (value[15:0] != 16'(1) << tile)
    fail($sformatf("TILE_STOPPED 0x%04h after a double-bit header error at tile %0d", value[15:0], tile));
  apb.read_ok(RegIrqStatus, value);
  if (!value[IrqTtStopped]) fail($sformatf("IRQ_STATUS 0x%08h, TT_STOPPED expected", value));

  // no TT head leaves the tile's NI until the next start
  tt_heads = sent_heads[tile];
  wait_cycles_of_schedule(2);
  if (sent_heads[tile] != tt_heads)
    fail($sformatf("tile %0d sent %0d TT heads after the uncorrectable header", tile, sent_heads[tile] - tt_heads));
  apb.read_ok(RegTileStopped, value);
  if (!value[tile]) fail($sformatf("TILE_STOPPED 0x%04h at the end, tile %0d still stopped expected", value[15:0],
                                   tile));
  note($sformatf("tile %0d: bits %0d and %0d of every bank 1 header flipped", tile, bit_a, bit_b));

  // one uncorrectable entry after the start, however often the walkers read the headers again
  error_expected[CountSched][tile] = 1;
  check_error_counters();
endtask

// rx_back_to_back: slow reads of one RX buffer while a new message arrives in it every 64 ticks (DR9)
task automatic test_rx_back_to_back();
  tb_image image;
  tb_msg_t target;
  int reads = 0;
  int spanning = 0;
  int most = 0;
  bit rewriting;
  longint deadline;

  arm_watchdog(400000);
  power_on_reset();
  bring_up(case_path("IMAGE", "rx_back_to_back.txt"), 1, image);
  if (image == null) return;
  if (image.msgs[0].size() != 1 || !tb_image::is_buffered(image.msgs[0][0])) begin
    fail($sformatf("%s must hold exactly one data message", image.path));
    return;
  end
  target = image.msgs[0][0];
  arm_watchdog(longint'(400) * image.cycle_len + 400000);

  // the sender publishes a new copy back to back, and the reader takes R beats slowly
  rewriting = 1;
  fork
    while (rewriting) begin
      tb_axi_txn txn;
      write_tx(target.src, target.port, target.words, txn, 1);
    end
  join_none
  axi[target.dst].ready_low_pct = 95;
  deadline = scoreboard.timeline.cycle_start(current_cycle() + 300);
  while (scoreboard.now_of(noc_cycle) < deadline && spanning < 40) begin
    tb_axi_txn txn;
    int arrivals;
    read_rx(target.dst, target.port, txn);
    if (txn.lost) continue;
    reads++;
    arrivals = scoreboard.deliveries_between(target.dst, target.port, scoreboard.now_of(txn.accept_cycle),
                                             scoreboard.now_of(txn.end_cycle));
    if (arrivals >= 2) spanning++;
    if (arrivals > most) most = arrivals;
  end
  axi[target.dst].ready_low_pct = 30;
  rewriting = 0;
  axi[target.src].write_lock.get(tb_axi_master::MaxOutstanding);
  axi[target.src].write_lock.put(tb_axi_master::MaxOutstanding);
  note($sformatf("%0d reads of RX buffer %0d of tile %0d, %0d spanned two or more arrivals, at most %0d", reads,
                 target.port, target.dst, spanning, most));
  if (spanning == 0) fail("no read spanned two arrivals, back-to-back arrivals not exercised");
  check_health();
endtask
