module tb_diag;

  import ppn_pkg::*;
  import ppn_diag_pkg::*;

  localparam ppn_cfg_t Cfg = PpnDefaultCfg;
  localparam int unsigned MeshX = Cfg.mesh_x;
  localparam int unsigned MeshY = Cfg.mesh_y;
  localparam int unsigned Tiles = MeshX * MeshY;
  localparam int unsigned NumRes = 80;
  localparam int unsigned ResultTicks = 96;
  localparam int unsigned ReportGap = 10;
  localparam longint unsigned WatchdogTicks = 600_000;

  typedef bit [NumRes-1:0] resvec_t;

  localparam resvec_t NoRes = '0;

  typedef struct {
    int unsigned src;
    bit [7:0] events;
    bit [7:0] overflow;
    resvec_t good;
    int unsigned count;
    bit stopped;
    bit [11:0][29:0] rec;
    bit no_room;
  } report_t;

  typedef struct {
    int unsigned tick;
    int unsigned att;
    report_t rep;
  } delivery_t;

  typedef struct {
    longint unsigned due;
    bit named;
    bit group;
    int unsigned cls;
    int unsigned count;
    int unsigned ids[3];
  } result_t;

  typedef struct {
    longint unsigned eval_period;
    resvec_t charged;
  } charge_t;

  logic clk;
  logic rst_n;
  ppn_msg_rx_t report_a;
  ppn_msg_rx_t report_b;
  ppn_time_t time_in;
  logic bank;
  ppn_mgr_cfg_t mgr;

  // settings for the coming ticks, applied with the other inputs in step()
  logic bank_next;
  ppn_mgr_cfg_t mgr_next;
  logic [MaxRes-1:0] fence;
  logic fenced_in;
  ppn_diag_name_t named;
  ppn_diag_group_t group;
  ppn_diag_events_t events;
  logic [MaxRes-1:0] charged;
  logic charged_valid;
  logic [RecordCountW-1:0] records;
  logic [ResIdW-1:0] susp_addr;
  logic [SuspW-1:0] susp;

  ppn_diag #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .report_a_i     (report_a),
      .report_b_i     (report_b),
      .time_i         (time_in),
      .bank_i         (bank),
      .cfg_i          (mgr),
      .fence_i        (fence),
      .fenced_i       (fenced_in),
      .named_o        (named),
      .group_o        (group),
      .report_events_o(events),
      .charged_o      (charged),
      .charged_valid_o(charged_valid),
      .records_o      (records),
      .susp_addr_i    (susp_addr),
      .susp_o         (susp)
  );

  // testbench state; random indices are drawn into a variable first, because verilator 5.052
  // draws $urandom again for each use of an index expression
  int unsigned seed;
  longint unsigned period;
  longint unsigned checks;
  longint unsigned cycle_count;
  string phase;

  // reference model of the diagnosis algorithm
  int unsigned m_susp[NumRes];
  int unsigned m_count[NumRes];
  bit m_good[NumRes];
  int unsigned m_cls[NumRes];
  bit m_taken[Tiles];
  bit m_stopped[Tiles];
  resvec_t m_source[Tiles];
  int unsigned m_count_cand[NumRes];
  bit m_cand[Tiles];
  int unsigned m_mask[NumRes];
  int unsigned m_held;
  resvec_t fence_prev;
  result_t exp_results[$];
  charge_t exp_charges[$];
  bit exp_events_valid;
  bit [7:0] exp_events;
  int unsigned exp_records;
  longint unsigned last_eval;
  bit have_eval;

  // what the model saw, for scenario checks
  int unsigned names_seen;
  int unsigned groups_seen;
  int unsigned group3_seen;
  int unsigned last_named;
  int unsigned last_group_count;
  int unsigned takes_b;
  int unsigned late_copies;
  int unsigned dup_copies;
  int unsigned records_ignored;
  int unsigned vouches;
  int unsigned discounts;
  int unsigned held_evals;
  int unsigned third_applied;
  int unsigned lifts;
  int unsigned held_before_random;
  int unsigned lifts_before_random;
  int unsigned discounts_before_random;

  // stand-in for recovery: fence a name on the tick after it appears
  bit auto_fence;
  resvec_t fence_q;
  resvec_t fence_due;
  bit fence_due_valid;
  int unsigned fence_due_res;

  // a FENCE_CLEAR of the next name on the tick the name reaches the stand-in
  bit clear_on_name;
  bit clear_due;
  int unsigned meets;

  // suspicion readout
  int unsigned scan_addr;
  bit scan_check;
  int unsigned scan_expect;
  int unsigned scan_addr_prev;
  longint unsigned scans;

  delivery_t plan[$];
  int unsigned next_free[2];

  // a fence lifted by hand on a given tick of the next cycle
  int lift_res;
  int unsigned lift_tick;

  // corners of the pipeline the random streams must reach, read from inside the design
  longint unsigned wait_ticks;
  longint unsigned overlap_evals;
  longint unsigned queued_evals;
  int unsigned queue_peak;

  // first copies of their tile offered on the current tick, and those the design did not push
  bit first_a;
  bit first_b;
  int unsigned refused_copies;
  int unsigned refusals_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_queue.avail && !u_dut.u_queue.issue) wait_ticks++;
      if (u_dut.eval && u_dut.u_eval.result_wr_q != u_dut.u_eval.result_rd_q) overlap_evals++;
      if (u_dut.u_eval.request_wr_q - u_dut.u_eval.request_rd_q == 2'd2) queued_evals++;
      if (int'(u_dut.u_queue.used) > queue_peak) queue_peak = int'(u_dut.u_queue.used);
    end
  end

  always @(posedge clk) begin
    if (rst_n && ((first_a && !u_dut.push_a) || (first_b && !u_dut.push_b))) refusals_seen++;
  end

  refused_copy :
  cover property (@(posedge clk) disable iff (!rst_n)
      (first_a && !u_dut.push_a) || (first_b && !u_dut.push_b));

  function automatic void fail(input string msg);
    $display("FAIL tb_diag: %s (period %0d, phase %s)", msg, period, phase);
    $fatal(1, "tb_diag failed");
  endfunction

  // clock and watchdog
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

  // mesh geometry from the resource table of the specification
  function automatic int unsigned router_id(int unsigned x, int unsigned y);
    return 16 + y * MeshX + x;
  endfunction

  function automatic int unsigned link_id(int unsigned x, int unsigned y, int unsigned dir);
    int unsigned vbase;
    vbase = 32 + 2 * (MeshX - 1) * MeshY;
    case (dir)
      0: return vbase + 2 * (MeshX * (y - 1) + x) + 1;
      1: return 32 + 2 * ((MeshX - 1) * y + x);
      2: return vbase + 2 * (MeshX * y + x);
      default: return 32 + 2 * ((MeshX - 1) * y + x - 1) + 1;
    endcase
  endfunction

  function automatic bit on_mesh_step(int unsigned x, int unsigned y, int unsigned dir,
                                      output int unsigned nx, output int unsigned ny);
    nx = x;
    ny = y;
    case (dir)
      0: begin
        if (y == 0) return 1'b0;
        ny = y - 1;
      end
      1: begin
        if (x == MeshX - 1) return 1'b0;
        nx = x + 1;
      end
      2: begin
        if (y == MeshY - 1) return 1'b0;
        ny = y + 1;
      end
      default: begin
        if (x == 0) return 1'b0;
        nx = x - 1;
      end
    endcase
    return 1'b1;
  endfunction

  // random links, out of line like route_search
  function automatic int unsigned random_link_from(int unsigned x, int unsigned y,
                                                   output int unsigned nx, output int unsigned ny);
    /*verilator no_inline_task*/
    int unsigned dir;
    do dir = $urandom % 4; while (!on_mesh_step(x, y, dir, nx, ny));
    return link_id(x, y, dir);
  endfunction

  function automatic int unsigned random_link(output int unsigned x, output int unsigned y,
                                              output int unsigned nx, output int unsigned ny);
    /*verilator no_inline_task*/
    x = $urandom % MeshX;
    y = $urandom % MeshY;
    return random_link_from(x, y, nx, ny);
  endfunction

  // resources of a record's path: code 0 absolute, then turns, eject after code 11 at the latest
  function automatic resvec_t path_of(int unsigned src, bit [23:0] route);
    int unsigned last;
    return path_end(src, route, last);
  endfunction

  function automatic resvec_t path_end(int unsigned src, bit [23:0] route,
                                       output int unsigned last);
    resvec_t path;
    int unsigned x;
    int unsigned y;
    int unsigned heading;
    path = '0;
    x = src % MeshX;
    y = src / MeshX;
    path[src] = 1'b1;
    path[router_id(x, y)] = 1'b1;
    heading = route[1:0];
    for (int c = 1; c <= 12; c++) begin
      int unsigned nx;
      int unsigned ny;
      int unsigned code;
      if (!on_mesh_step(x, y, heading, nx, ny)) break;
      path[link_id(x, y, heading)] = 1'b1;
      x = nx;
      y = ny;
      path[router_id(x, y)] = 1'b1;
      code = (c == 12) ? 3 : int'(route[2*c+:2]);
      if (code == 3) break;
      if (code == 1) heading = (heading + 3) % 4;
      if (code == 2) heading = (heading + 1) % 4;
    end
    last = y * MeshX + x;
    return path;
  endfunction

  // a random legal route of one to twelve hops
  function automatic bit [23:0] random_route(int unsigned src);
    bit [23:0] route;
    int unsigned x;
    int unsigned y;
    int unsigned heading;
    int unsigned hops;
    int unsigned want;
    int unsigned dirs[$];
    int unsigned nx;
    int unsigned ny;
    int unsigned pick;
    route = '0;
    x = src % MeshX;
    y = src / MeshX;
    want = 1 + $urandom % 12;
    for (int d = 0; d < 4; d++) begin
      if (on_mesh_step(x, y, d, nx, ny)) dirs.push_back(d);
    end
    pick = $urandom % dirs.size();
    heading = dirs[pick];
    route[1:0] = 2'(heading);
    void'(on_mesh_step(x, y, heading, x, y));
    hops = 1;
    while (hops < want) begin
      int unsigned turns[$];
      for (int t = 0; t < 3; t++) begin
        int unsigned h;
        h = (t == 0) ? heading : (t == 1) ? (heading + 3) % 4 : (heading + 1) % 4;
        if (on_mesh_step(x, y, h, nx, ny)) turns.push_back(t);
      end
      if (turns.size() == 0) break;
      pick = $urandom % turns.size();
      pick = turns[pick];
      route[2*hops+:2] = 2'(pick);
      if (pick == 1) heading = (heading + 3) % 4;
      if (pick == 2) heading = (heading + 1) % 4;
      void'(on_mesh_step(x, y, heading, x, y));
      hops++;
    end
    if (hops < 12) route[2*hops+:2] = 2'd3;
    return route;
  endfunction

  // exhaustive route search over (router, heading, hops, wanted resources seen); reach[] marks
  // the states from which a legal ending exists, and a route is drawn among them at random
  localparam int unsigned WantMax = 4;
  localparam int unsigned SearchStates = Tiles * 4 * 13 * (1 << WantMax);

  function automatic int unsigned state_of(int unsigned pos, int unsigned heading,
                                           int unsigned hops, int unsigned seen);
    return ((pos * 4 + heading) * 13 + hops) * (1 << WantMax) + seen;
  endfunction

  function automatic int unsigned want_bits(int unsigned wants[$], int unsigned r);
    int unsigned bits;
    bits = 0;
    foreach (wants[k]) if (wants[k] == r) bits |= 1 << k;
    return bits;
  endfunction

  // kept out of line, because a copy at every caller stalls Verilator's front end; no_inline_task
  // needs a function that touches no module variable, so the callers report failures
  function automatic bit route_search(resvec_t want, resvec_t avoid, int src_fixed, int end_tile,
                                      bit draw, output bit [29:0] rec);
    /*verilator no_inline_task*/
    bit reach[SearchStates];
    int unsigned wants[$];
    int unsigned full;
    int unsigned starts[$];
    int unsigned pick;
    int unsigned src;
    int unsigned x;
    int unsigned y;
    int unsigned heading;
    int unsigned seen;
    bit [23:0] route;
    rec = '0;
    for (int r = 0; r < NumRes; r++) if (want[r]) wants.push_back(r);
    full = (1 << wants.size()) - 1;

    // backwards from the last hop
    for (int hops = 12; hops >= 1; hops--) begin
      for (int pos = 0; pos < Tiles; pos++) begin
        for (int h = 0; h < 4; h++) begin
          for (int m = 0; m <= int'(full); m++) begin
            bit ok;
            ok = (end_tile < 0 || pos == end_tile) && m == int'(full);
            for (int t = 0; t < 3 && hops < 12 && !ok; t++) begin
              int unsigned nh;
              int unsigned nx;
              int unsigned ny;
              nh = (t == 0) ? h : (t == 1) ? (h + 3) % 4 : (h + 1) % 4;
              if (!on_mesh_step(pos % MeshX, pos / MeshX, nh, nx, ny)) continue;
              if (avoid[link_id(pos % MeshX, pos / MeshX, nh)] || avoid[router_id(nx, ny)]) continue;
              ok = reach[state_of(ny * MeshX + nx, nh, hops + 1,
                                  m | want_bits(wants, link_id(pos % MeshX, pos / MeshX, nh))
                                  | want_bits(wants, router_id(nx, ny)))];
            end
            reach[state_of(pos, h, hops, m)] = ok;
          end
        end
      end
    end

    // first hops that can be completed, as source * 4 + heading
    for (int t = 0; t < Tiles; t++) begin
      if (src_fixed >= 0 && t != src_fixed) continue;
      if (avoid[t] || avoid[16+t]) continue;
      for (int d = 0; d < 4; d++) begin
        int unsigned nx;
        int unsigned ny;
        int unsigned m;
        if (!on_mesh_step(t % MeshX, t / MeshX, d, nx, ny)) continue;
        if (avoid[link_id(t % MeshX, t / MeshX, d)] || avoid[router_id(nx, ny)]) continue;
        m = want_bits(wants, t) | want_bits(wants, 16 + t)
            | want_bits(wants, link_id(t % MeshX, t / MeshX, d)) | want_bits(wants, router_id(nx, ny));
        if (reach[state_of(ny * MeshX + nx, d, 1, m)]) starts.push_back(t * 4 + d);
      end
    end
    if (starts.size() == 0) return 1'b0;
    if (!draw) return 1'b1;

    pick = $urandom % starts.size();
    pick = starts[pick];
    src = pick / 4;
    heading = pick % 4;
    route = '0;
    route[1:0] = 2'(heading);
    void'(on_mesh_step(src % MeshX, src / MeshX, heading, x, y));
    seen = want_bits(wants, src) | want_bits(wants, 16 + src)
        | want_bits(wants, link_id(src % MeshX, src / MeshX, heading))
        | want_bits(wants, router_id(x, y));
    for (int hops = 1; hops < 12; hops++) begin
      int unsigned codes[$];
      int unsigned code;
      int unsigned nh;
      int unsigned nx;
      int unsigned ny;
      if ((end_tile < 0 || int'(y * MeshX + x) == end_tile) && seen == full) codes.push_back(3);
      for (int t = 0; t < 3; t++) begin
        nh = (t == 0) ? heading : (t == 1) ? (heading + 3) % 4 : (heading + 1) % 4;
        if (!on_mesh_step(x, y, nh, nx, ny)) continue;
        if (avoid[link_id(x, y, nh)] || avoid[router_id(nx, ny)]) continue;
        if (reach[state_of(ny * MeshX + nx, nh, hops + 1,
                           seen | want_bits(wants, link_id(x, y, nh))
                           | want_bits(wants, router_id(nx, ny)))]) begin
          codes.push_back(t);
        end
      end
      pick = $urandom % codes.size();
      code = codes[pick];
      route[2*hops+:2] = 2'(code);
      if (code == 3) break;
      nh = (code == 0) ? heading : (code == 1) ? (heading + 3) % 4 : (heading + 1) % 4;
      seen |= want_bits(wants, link_id(x, y, nh));
      void'(on_mesh_step(x, y, nh, x, y));
      seen |= want_bits(wants, router_id(x, y));
      heading = nh;
    end
    rec = {route, 4'(src), 2'b00};
    return 1'b1;
  endfunction

  function automatic void check_want(resvec_t want);
    if ($countones(want) > WantMax) fail($sformatf("route search for more than %0d resources", WantMax));
  endfunction

  function automatic bit route_possible(resvec_t want, resvec_t avoid, int src_fixed,
                                        int end_tile = -1);
    bit [29:0] rec;
    check_want(want);
    return route_search(want, avoid, src_fixed, end_tile, 1'b0, rec);
  endfunction

  // a record whose path contains every resource of want and none of avoid: random routes first,
  // then the exhaustive search; 0 when no such route exists, 2 when the search drew a misfit,
  // 3 when the search was needed for more resources than it tracks
  // out of line for the same reason as route_search
  function automatic int unsigned route_through(resvec_t want, resvec_t avoid, int src_fixed,
                                                int end_tile, output bit [29:0] rec);
    /*verilator no_inline_task*/
    int unsigned last;
    resvec_t path;
    rec = '0;
    for (int attempt = 0; attempt < 2000; attempt++) begin
      int unsigned src;
      bit [23:0] route;
      src = (src_fixed >= 0) ? src_fixed : $urandom % Tiles;
      route = random_route(src);
      path = path_end(src, route, last);
      if ((end_tile < 0 || int'(last) == end_tile) && (path & want) == want
          && (path & avoid) == NoRes) begin
        rec = {route, 4'(src), 2'b00};
        return 1;
      end
    end

    if ($countones(want) > WantMax) return 3;
    if (!route_search(want, avoid, src_fixed, end_tile, 1'b1, rec)) return 0;
    path = path_end(rec[5:2], rec[29:6], last);
    if ((path & want) != want || (path & avoid) != NoRes || (end_tile >= 0 && int'(last) != end_tile))
      return 2;
    return 1;
  endfunction

  // kept small because it is inlined at every caller
  function automatic bit [29:0] record_through(resvec_t want, resvec_t avoid, int unsigned cls,
                                               int src_fixed, int end_tile = -1);
    bit [29:0] rec;
    case (route_through(want, avoid, src_fixed, end_tile, rec))
      0: fail($sformatf("no route exists for a record: want %h avoid %h", want, avoid));
      2: fail("route search drew a route that does not fit");
      3: fail($sformatf("route search for more than %0d resources", WantMax));
      default: ;
    endcase
    rec[1:0] = 2'(cls);
    return rec;
  endfunction

  function automatic resvec_t good_paths(int unsigned paths, resvec_t avoid);
    resvec_t good;
    good = '0;
    for (int i = 0; i < paths; i++) begin
      bit [29:0] rec;
      rec = record_through(NoRes, avoid, 0, -1);
      good |= path_of(rec[5:2], rec[29:6]);
    end
    return good;
  endfunction

  function automatic ppn_msg_rx_t message_of(report_t rep);
    ppn_msg_rx_t msg;
    bit [511:0] payload;
    payload = '0;
    payload[7:0] = rep.events;
    payload[15:8] = rep.overflow;
    payload[19:16] = 4'(rep.count);
    payload[20] = rep.stopped;
    payload[64+:64] = rep.good[63:0];
    payload[128+:16] = rep.good[79:64];
    for (int i = 0; i < 12; i++) begin
      payload[144+30*i+:30] = rep.rec[i];
    end
    msg = '0;
    msg.valid = 1'b1;
    msg.src = 4'(rep.src);
    msg.words = payload;
    return msg;
  endfunction

  function automatic bit present(int unsigned r);
    return r < Tiles || (r >= 16 && r < 16 + Tiles)
        || (r >= 32 && r < 32 + 2 * ((MeshX - 1) * MeshY + (MeshY - 1) * MeshX));
  endfunction

  // fenced or masked after a lift: records through it are dropped and it is not ranked
  function automatic resvec_t blocked();
    resvec_t vec;
    vec = fence_q;
    for (int r = 0; r < NumRes; r++) begin
      if (m_mask[r] != 0) vec[r] = 1'b1;
    end
    return vec;
  endfunction

  // intake of one copy on its arrival tick
  task automatic model_take(input report_t rep, input int unsigned att, input bit open);
    if (!open) begin
      late_copies++;
      return;
    end
    if (m_taken[rep.src]) begin
      dup_copies++;
      return;
    end
    if (rep.no_room) begin
      refused_copies++;
      return;
    end
    m_taken[rep.src] = 1'b1;
    if (att == 1) takes_b++;
    exp_events_valid = 1'b1;
    exp_events |= rep.events;
    exp_records += rep.count;
    if (rep.stopped) m_stopped[rep.src] = 1'b1;
    for (int r = 0; r < NumRes; r++) begin
      if (rep.good[r]) m_good[r] = 1'b1;
    end
    for (int i = 0; i < 12; i++) begin
      resvec_t path;
      bit [23:0] route;
      route = rep.rec[i][29:6];
      if (route == '0) continue;
      path = path_of(rep.rec[i][5:2], route);
      if ((path & blocked()) != '0) begin
        records_ignored++;
        continue;
      end
      m_source[rep.rec[i][5:2]] |= path;
      for (int r = 0; r < NumRes; r++) begin
        if (path[r]) begin
          if (m_count[r] < 255) m_count[r]++;
          if (m_cand[rep.rec[i][5:2]] && m_count_cand[r] < 255) m_count_cand[r]++;
          m_cls[r] = rep.rec[i][1:0];
        end
      end
    end
  endtask

  function automatic bit ranks_above(int unsigned a, int unsigned b);
    return m_susp[a] > m_susp[b] || (m_susp[a] == m_susp[b] && a < b);
  endfunction

  task automatic model_eval();
    int unsigned top[$];
    result_t res;
    charge_t chg;
    resvec_t skip;
    bit waiting;
    bit discount;
    bit vouch_src[Tiles];
    int unsigned count[NumRes];
    chg.eval_period = period;
    chg.charged = '0;
    skip = blocked();
    last_eval = period;
    have_eval = 1'b1;

    // held while a silent tile has charges and no stopped report; the third in a row is applied
    waiting = 1'b0;
    for (int t = 0; t < Tiles; t++) begin
      if (!m_taken[t] && m_source[t] != '0 && !m_stopped[t]) waiting = 1'b1;
    end
    if (waiting && m_held < 2) begin
      m_held++;
      held_evals++;
      for (int t = 0; t < Tiles; t++) if (!m_taken[t]) m_cand[t] = 1'b1;
      return;
    end
    if (waiting) third_applied++;
    m_held = 0;

    // the records of sources silent on the last evaluation tick are taken back when every such
    // source with a charge reported a stopped cycle; any other stopped source vouches for what
    // its records charged
    discount = 1'b1;
    for (int t = 0; t < Tiles; t++) begin
      if (m_cand[t] && m_source[t] != '0 && !m_stopped[t]) discount = 1'b0;
    end
    for (int t = 0; t < Tiles; t++) vouch_src[t] = m_stopped[t] && !(discount && m_cand[t]);
    for (int r = 0; r < NumRes; r++) begin
      count[r] = discount ? m_count[r] - m_count_cand[r] : m_count[r];
      if (count[r] != m_count[r] && !m_good[r]) discounts++;
    end
    for (int t = 0; t < Tiles; t++) begin
      if (!vouch_src[t]) continue;
      for (int r = 0; r < NumRes; r++) begin
        if (m_source[t][r] && count[r] > 0 && !m_good[r]) vouches++;
        if (m_source[t][r]) m_good[r] = 1'b1;
      end
    end

    for (int r = 0; r < NumRes; r++) begin
      chg.charged[r] = m_count[r] > 0;
      if (skip[r] || !present(r)) continue;
      if (count[r] > 0 && !m_good[r]) begin
        m_susp[r] = m_susp[r] + mgr.weight * count[r];
        if (m_susp[r] > 255) m_susp[r] = 255;
      end else begin
        m_susp[r] = (m_susp[r] > mgr.decay) ? m_susp[r] - mgr.decay : 0;
      end
    end
    exp_charges.push_back(chg);

    // top three by selection
    for (int k = 0; k < 3; k++) begin
      int best;
      best = -1;
      for (int r = 0; r < NumRes; r++) begin
        bit used;
        if (skip[r] || !present(r)) continue;
        used = 1'b0;
        foreach (top[i]) if (top[i] == r) used = 1'b1;
        if (used) continue;
        if (best < 0 || ranks_above(r, best)) best = r;
      end
      if (best >= 0) top.push_back(best);
    end

    res = '{default: 0};
    res.due = period + ResultTicks;
    if (top.size() > 0 && m_susp[top[0]] >= mgr.threshold) begin
      if (top.size() == 1 || m_susp[top[0]] - m_susp[top[1]] >= mgr.margin) begin
        res.named = 1'b1;
        res.ids[0] = top[0];
        res.cls = m_cls[top[0]] + 1;
        names_seen++;
        last_named = top[0];
        for (int r = 0; r < NumRes; r++) begin
          if (r != top[0] && !skip[r]) m_susp[r] = 0;
        end
      end else begin
        res.group = 1'b1;
        res.ids[0] = top[0];
        res.ids[1] = top[1];
        res.count = 2;
        if (top.size() == 3 && m_susp[top[0]] - m_susp[top[2]] < mgr.margin) begin
          res.count = 3;
          res.ids[2] = top[2];
          group3_seen++;
        end
        groups_seen++;
        last_group_count = res.count;
      end
    end
    if (res.named || res.group) exp_results.push_back(res);
    for (int r = 0; r < NumRes; r++) begin
      m_count[r] = 0;
      m_count_cand[r] = 0;
      m_good[r] = 1'b0;
    end
    for (int t = 0; t < Tiles; t++) begin
      m_stopped[t] = 1'b0;
      m_source[t] = '0;
      m_cand[t] = !m_taken[t];
    end
  endtask

  // outputs registered from the previous tick's inputs
  task automatic check_outputs();
    if (events.valid !== exp_events_valid || (exp_events_valid && events.events !== exp_events)) begin
      fail($sformatf("report events %0b/%02h, expected %0b/%02h", events.valid, events.events,
                     exp_events_valid, exp_events));
    end
    if (int'(records) != exp_records) begin
      fail($sformatf("records %0d, expected %0d", records, exp_records));
    end

    if (exp_results.size() != 0 && exp_results[0].due == period) begin
      result_t res;
      res = exp_results.pop_front();
      if (named.valid !== res.named || group.valid !== res.group) begin
        fail($sformatf("result named %0b group %0b, expected %0b %0b", named.valid, group.valid,
                       res.named, res.group));
      end
      if (res.named && (int'(named.resource) != res.ids[0] || int'(named.cls) != res.cls)) begin
        fail($sformatf("named %0d class %0d, expected %0d class %0d", named.resource,
                       named.cls, res.ids[0], res.cls));
      end
      if (res.group) begin
        if (int'(group.count) != res.count) fail("group size");
        for (int i = 0; i < 3; i++) begin
          if (int'(group.ids[i]) != res.ids[i]) begin
            fail($sformatf("group id %0d is %0d, expected %0d", i, group.ids[i], res.ids[i]));
          end
        end
      end
    end else if (named.valid !== 1'b0 || group.valid !== 1'b0) begin
      fail("result off its tick");
    end

    if (charged_valid === 1'b1) begin
      if (exp_charges.size() == 0) fail("charged pulse without an evaluation");
      if (period <= exp_charges[0].eval_period || period > exp_charges[0].eval_period + ResultTicks)
        fail("charged pulse outside its evaluation");
      if (charged !== exp_charges[0].charged) fail("charged vector");
      void'(exp_charges.pop_front());
    end else if (charged_valid !== 1'b0) begin
      fail("charged valid unknown");
    end
    if (exp_charges.size() != 0 && period > exp_charges[0].eval_period + ResultTicks) begin
      fail("no charged pulse for an evaluation");
    end

    if (scan_check) begin
      if (int'(susp) != scan_expect) begin
        fail($sformatf("suspicion of %0d is %0d, expected %0d", scan_addr_prev, susp, scan_expect));
      end
      scans++;
    end
    checks++;
  endtask

  // one tick: check, drive, and let the model see the same inputs
  task automatic step(input bit running, input int unsigned tick, input report_t rep_a,
                      input bit valid_a, input report_t rep_b, input bit valid_b);
    bit open;
    bit eval;
    bit clear_now;
    int met;
    int unsigned eval_tick;
    @(negedge clk);
    period++;
    check_outputs();

    // the name is applied first and a FENCE_CLEAR of it on the same tick second
    clear_now = 1'b0;
    met = -1;
    fenced_in = 1'b0;
    if (auto_fence && named.valid === 1'b1) begin
      fence_due = fence_q;
      fence_due[named.resource] = 1'b1;
      fence_due_valid = 1'b1;
      fence_due_res = named.resource;
      clear_now = clear_on_name;
      clear_due = clear_on_name;
      clear_on_name = 1'b0;
    end else if (fence_due_valid) begin
      fence_q = fence_due;
      fence_due_valid = 1'b0;
      fenced_in = 1'b1;
      if (clear_due) begin
        fence_q[fence_due_res] = 1'b0;
        met = int'(fence_due_res);
        meets++;
        clear_due = 1'b0;
      end
    end

    time_in = '0;
    time_in.running = running;
    time_in.tick = TickW'(tick);
    time_in.boundary = running && tick == 0;
    time_in.cycle = CycleW'(cycle_count);
    time_in.now = TimeW'(period);
    report_a = valid_a ? message_of(rep_a) : '0;
    report_b = valid_b ? message_of(rep_b) : '0;
    fence = fence_q;
    mgr = mgr_next;
    if (clear_now) begin
      mgr.fence_clear = 1'b1;
      mgr.fence_id = ResIdW'(fence_due_res);
    end
    bank = bank_next;

    // readout of the previous tick is compared when no evaluation was under way
    scan_addr_prev = scan_addr;
    susp_addr = ResIdW'(scan_addr);
    scan_expect = (scan_addr < NumRes) ? m_susp[scan_addr] : 0;
    scan_check = !have_eval || period >= last_eval + ResultTicks;
    scan_addr = ($urandom % 16 == 0) ? NumRes + $urandom % 48 : (scan_addr + 1) % NumRes;

    exp_events_valid = 1'b0;
    exp_events = '0;
    exp_records = 0;
    eval_tick = bank ? mgr.eval_tick1 : mgr.eval_tick0;
    if (running && tick == 0) begin
      foreach (m_taken[t]) m_taken[t] = 1'b0;
      foreach (m_mask[r]) if (m_mask[r] != 0) m_mask[r]--;
    end

    // a lifted fence zeroes the suspicion and masks the resource to the second boundary after,
    // and so does a name that its FENCE_CLEAR met
    for (int r = 0; r < NumRes; r++) begin
      if ((fence_prev[r] && !fence_q[r]) || r == met) begin
        m_mask[r] = 2;
        m_susp[r] = 0;
        lifts++;
      end
    end
    fence_prev = fence_q;
    open = running && tick < eval_tick;
    eval = running && tick == eval_tick;
    first_a = valid_a && open && !m_taken[rep_a.src];
    if (valid_a) model_take(rep_a, 0, open);
    first_b = valid_b && open && !m_taken[rep_b.src] && !(first_a && rep_a.src == rep_b.src);
    if (valid_b) model_take(rep_b, 1, open);
    if (eval) model_eval();
  endtask

  report_t none;

  task automatic idle(input int unsigned ticks);
    for (int i = 0; i < ticks; i++) step(1'b0, 0, none, 1'b0, none, 1'b0);
  endtask

  // place a copy on an attachment, at least ReportGap ticks after its previous one
  function automatic int unsigned place(input report_t rep, input int unsigned att,
                                        input int unsigned earliest, input int unsigned gap_extra);
    delivery_t d;
    d.tick = (earliest > next_free[att]) ? earliest : next_free[att];
    d.att = att;
    d.rep = rep;
    next_free[att] = d.tick + ReportGap + gap_extra;
    plan.push_back(d);
    return d.tick;
  endfunction

  task automatic place_at(input report_t rep, input int unsigned att, input int unsigned tick);
    delivery_t d;
    d.tick = tick;
    d.att = att;
    d.rep = rep;
    plan.push_back(d);
  endtask

  // run one cycle of the planned deliveries
  task automatic run_cycle(input int unsigned len);
    for (int t = 0; t < len; t++) begin
      report_t ra;
      report_t rb;
      bit va;
      bit vb;
      va = 1'b0;
      vb = 1'b0;
      ra = none;
      rb = none;
      if (lift_res >= 0 && t == int'(lift_tick)) begin
        fence_q[lift_res] = 1'b0;
        lift_res = -1;
      end
      for (int i = plan.size() - 1; i >= 0; i--) begin
        if (plan[i].tick == t) begin
          if (plan[i].att == 0) begin
            if (va) fail("two copies planned on one tick of attachment A");
            ra = plan[i].rep;
            va = 1'b1;
          end else begin
            if (vb) fail("two copies planned on one tick of attachment B");
            rb = plan[i].rep;
            vb = 1'b1;
          end
          plan.delete(i);
        end
      end
      step(1'b1, t, ra, va, rb, vb);
    end
    // copies planned past the end are dropped; the spacing carries into the next cycle
    plan.delete();
    for (int a = 0; a < 2; a++) next_free[a] = (next_free[a] > len) ? next_free[a] - len : 0;
    cycle_count++;
  endtask

  function automatic report_t blank_report(int unsigned src);
    report_t rep;
    rep = none;
    rep.src = src;
    rep.events = ($urandom % 4 == 0) ? 8'(1 << ($urandom % 8)) : '0;
    return rep;
  endfunction

  function automatic void add_record(ref report_t rep, input bit [29:0] rec);
    if (rep.count < 12) begin
      rep.rec[rep.count] = rec;
      rep.count++;
    end else if (rep.overflow < 255) begin
      rep.overflow++;
    end
  endfunction

  // every tile reports once through each attachment, good paths avoiding the suspects
  task automatic plan_reports(input report_t reps[Tiles], input int unsigned first,
                              input bit only_a);
    int unsigned order[Tiles];
    foreach (order[i]) order[i] = i;
    order.shuffle();
    foreach (order[i]) begin
      void'(place(reps[order[i]], 0, first, $urandom % 4));
      if (!only_a) void'(place(reps[order[(i+5)%Tiles]], 1, first, $urandom % 4));
    end
  endtask

  task automatic fault_cycle(input int unsigned len, input resvec_t suspects, input int unsigned
                             failures, input int unsigned cls, input int src_fixed,
                             input int end_tile = -1, input int unsigned first = 1,
                             input resvec_t record_want = NoRes, input int unsigned good = 4,
                             input resvec_t record_avoid = NoRes);
    report_t reps[Tiles];
    for (int t = 0; t < Tiles; t++) begin
      reps[t] = blank_report(t);
      reps[t].good = good_paths(good, suspects);
    end
    for (int i = 0; i < failures; i++) begin
      bit [29:0] rec;
      int unsigned t;
      rec = record_through((record_want != NoRes) ? record_want : suspects, record_avoid, cls,
                           src_fixed, end_tile);
      t = $urandom % Tiles;
      add_record(reps[t], rec);
    end
    plan_reports(reps, first + $urandom % 5, 1'b0);
    run_cycle(len);
  endtask

  task automatic set_defaults();
    mgr_next = '0;
    mgr_next.weight = 4'd1;
    mgr_next.decay = 4'd1;
    mgr_next.threshold = 8'd4;
    mgr_next.margin = 8'd2;
    mgr_next.eval_tick0 = TickW'(230);
    mgr_next.eval_tick1 = TickW'(260);
  endtask

  task automatic expect_quiet(input int unsigned cycles, input int unsigned len);
    int unsigned names_before;
    int unsigned groups_before;
    names_before = names_seen;
    groups_before = groups_seen;
    for (int c = 0; c < cycles; c++) fault_cycle(len, NoRes, 0, 0, -1);
    if (names_seen != names_before || groups_seen != groups_before) fail("result on clean cycles");
  endtask

  task automatic check_zero_suspicion();
    for (int r = 0; r < NumRes; r++) begin
      if (m_susp[r] != 0 && !fence_q[r]) fail($sformatf("model suspicion of %0d did not decay", r));
    end
  endtask

  // directed: a permanent fault on one link, named, fenced, then its records ignored
  task automatic test_permanent_link();
    int unsigned link;
    int unsigned names_before;
    int unsigned groups_before;
    int unsigned ignored_before;
    resvec_t suspects;
    phase = "permanent link";
    expect_quiet_decay();
    do link = 32 + $urandom % 48; while (fence_q[link]);
    suspects = '0;
    suspects[link] = 1'b1;
    names_before = names_seen;
    for (int c = 0; c < 8 && names_seen == names_before; c++) begin
      fault_cycle(300, suspects, 2, 0, -1, -1, 1, NoRes, 8);
    end
    // the name leaves 96 ticks after the evaluation, the fence one tick later
    fault_cycle(300, suspects, 2, 0, -1, -1, 40, NoRes, 8);
    if (names_seen != names_before + 1 || last_named != link) fail("link not named");
    if (!fence_q[link]) fail("stand-in fence not applied");
    for (int r = 0; r < NumRes; r++) begin
      if (r != link && !fence_q[r] && m_susp[r] != 0) fail("naming did not clear the others");
    end
    ignored_before = records_ignored;
    names_before = names_seen;
    groups_before = groups_seen;
    for (int c = 0; c < 4; c++) fault_cycle(300, suspects, 6, 1, -1);
    if (records_ignored == ignored_before) fail("no record through the fence was ignored");
    if (names_seen != names_before || groups_seen != groups_before) begin
      fail("a neighbour was named after the fence");
    end
  endtask

  // directed: a one-message transient stays below the threshold and decays
  task automatic test_transient();
    int unsigned names_before;
    int unsigned pick;
    resvec_t suspects;
    phase = "transient";
    names_before = names_seen;
    suspects = '0;
    pick = 32 + $urandom % 48;
    suspects[pick] = 1'b1;
    fault_cycle(300, suspects, 1, 2, -1);
    expect_quiet(6, 300);
    if (names_seen != names_before) fail("transient named");
    check_zero_suspicion();
  endtask

  // directed: failures through one link into the next router tie the two; a one-hop message
  // from a tile ties the tile, its router and the link
  task automatic test_ties();
    int unsigned tile;
    int unsigned groups_before;
    resvec_t suspects;
    resvec_t want;
    int unsigned x;
    int unsigned y;
    int unsigned nx;
    int unsigned ny;
    int unsigned link;
    phase = "tie of two";
    // a tile, link and router that are not fenced
    do begin
      tile = $urandom % Tiles;
      x = tile % MeshX;
      y = tile / MeshX;
      link = random_link_from(x, y, nx, ny);
    end while (fence_q[tile] || fence_q[16+tile] || fence_q[link] || fence_q[router_id(nx, ny)]);
    suspects = '0;
    suspects[link] = 1'b1;
    suspects[router_id(nx, ny)] = 1'b1;
    want = '0;
    want[link] = 1'b1;
    groups_before = groups_seen;
    for (int c = 0; c < 3; c++) begin
      fault_cycle(300, suspects, 4, 1, -1, ny * MeshX + nx, 1, want, 8);
    end
    if (groups_seen == groups_before || last_group_count != 2) fail("no group of two");
    expect_quiet_decay();

    phase = "tie of three";
    suspects = '0;
    suspects[tile] = 1'b1;
    suspects[16+tile] = 1'b1;
    suspects[link] = 1'b1;
    groups_before = group3_seen;
    for (int c = 0; c < 3; c++) begin
      fault_cycle(300, suspects, 4, 3, tile, ny * MeshX + nx, 1, NoRes, 8);
    end
    if (group3_seen == groups_before) fail("no group of three");
    expect_quiet_decay();
  endtask

  task automatic expect_quiet_decay();
    for (int c = 0; c < 40; c++) begin
      bit zero;
      zero = 1'b1;
      foreach (m_susp[r]) if (m_susp[r] != 0 && !fence_q[r]) zero = 1'b0;
      if (zero) return;
      fault_cycle(300, NoRes, 0, 0, -1);
    end
    check_zero_suspicion();
  endtask

  // directed: duplicates, copies on and after the evaluation tick, both attachments on one tick
  task automatic test_copies();
    report_t rep;
    report_t other;
    int unsigned dups_before;
    int unsigned late_before;
    int unsigned b_before;
    phase = "copies";
    dups_before = dup_copies;
    late_before = late_copies;
    b_before = takes_b;
    set_defaults();
    mgr_next.eval_tick0 = TickW'(120);

    // one tile on both attachments on one tick: A's copy is taken
    rep = blank_report(3);
    rep.events = 8'h01;
    add_record(rep, record_through(NoRes, NoRes, 1, 3));
    other = rep;
    other.events = 8'h80;
    add_record(other, record_through(NoRes, NoRes, 2, 3));
    place_at(rep, 0, 0);
    place_at(other, 1, 0);

    // different tiles on one tick: both taken
    place_at(blank_report(4), 0, 20);
    place_at(blank_report(9), 1, 20);

    // a second copy later in the cycle, and the other attachment's first copy
    place_at(blank_report(4), 1, 40);
    place_at(blank_report(7), 1, 55);
    place_at(blank_report(7), 0, 60);

    // copies on the evaluation tick and after it
    place_at(blank_report(11), 0, 120);
    place_at(blank_report(12), 1, 121);
    place_at(blank_report(13), 0, 150);
    run_cycle(200);

    // a tile taken late in one cycle is taken again from tick 0 of the next
    place_at(blank_report(2), 1, 119);
    run_cycle(200);
    place_at(blank_report(2), 0, 0);
    place_at(blank_report(2), 1, 10);
    run_cycle(200);

    if (dup_copies < dups_before + 4) fail("duplicates not exercised");
    if (late_copies < late_before + 3) fail("late copies not exercised");
    if (takes_b < b_before + 3) fail("attachment B not exercised");
    set_defaults();
  endtask

  // directed: a full queue of reports taken just before an evaluation on the last tick of a
  // cycle; the next cycle's first reports wait for the counts to be handed over
  task automatic test_handover();
    report_t reps[8];
    phase = "hand-over";
    set_defaults();
    mgr_next.eval_tick0 = TickW'(99);
    mgr_next.eval_tick1 = TickW'(99);
    for (int c = 0; c < 3; c++) begin
      for (int i = 0; i < 8; i++) begin
        reps[i] = blank_report(i);
        reps[i].good = good_paths(2, NoRes);
        for (int k = 0; k < 1 + $urandom % 12; k++) begin
          add_record(reps[i], record_through(NoRes, NoRes, $urandom % 4, -1));
        end
      end
      place_at(reps[0], 0, 97);
      place_at(reps[1], 1, 97);
      place_at(reps[2], 0, 98);
      place_at(reps[3], 1, 98);
      run_cycle(100);
      place_at(reps[4], 0, 8);
      place_at(reps[5], 1, 8);
      place_at(reps[6], 0, 9);
      place_at(reps[0], 0, 98);
      place_at(reps[1], 1, 98);
      run_cycle(100);
    end
    set_defaults();
  endtask

  // directed: the timing that fills the report queue. Copies on the last ticks before an
  // evaluation on the last tick of the cycle are still being read when the internal copies of both
  // attachments and then network copies on both arrive on ticks 1 and 2 of the next cycle. The
  // copy at B on tick 2 finds no room, and its tile's copy at A later in that cycle is taken.
  task automatic test_full_queue();
    report_t early_a;
    report_t early_b;
    report_t inner_a;
    report_t inner_b;
    report_t net_a;
    report_t net_b;
    report_t later;
    int unsigned refused_before;
    phase = "full queue";
    set_defaults();
    mgr_next.eval_tick0 = TickW'(99);
    mgr_next.eval_tick1 = TickW'(99);
    run_cycle(100);
    run_cycle(100);
    refused_before = refused_copies;

    early_a = blank_report(1);
    early_b = blank_report(2);
    for (int k = 0; k < 12; k++) begin
      add_record(early_a, record_through(NoRes, NoRes, $urandom % 4, -1));
      add_record(early_b, record_through(NoRes, NoRes, $urandom % 4, -1));
    end
    place_at(early_a, 0, 97);
    place_at(early_b, 1, 98);
    run_cycle(100);

    inner_a = blank_report(Cfg.mgr_tile_a);
    inner_b = blank_report(Cfg.mgr_tile_b);
    net_a = blank_report(3);
    net_a.events = 8'h01;
    add_record(net_a, record_through(NoRes, NoRes, 0, -1));
    net_b = blank_report(12);
    net_b.events = 8'h80;
    net_b.no_room = 1'b1;
    for (int k = 0; k < 3; k++) add_record(net_b, record_through(NoRes, NoRes, 1, -1));
    later = blank_report(12);
    later.events = 8'h40;
    for (int k = 0; k < 2; k++) add_record(later, record_through(NoRes, NoRes, 2, -1));
    place_at(inner_a, 0, 1);
    place_at(inner_b, 1, 1);
    place_at(net_a, 0, 2);
    place_at(net_b, 1, 2);
    place_at(later, 0, 20);
    run_cycle(100);
    run_cycle(100);

    if (refused_copies != refused_before + 1) fail("no copy refused for a full queue");
    if (refusals_seen != refused_copies) begin
      fail($sformatf("%0d first copies not pushed by the design, %0d refused by the model",
                     refusals_seen, refused_copies));
    end
    set_defaults();
  endtask

  // directed: a bank switch moves the evaluation from the last tick of one cycle to tick 3 of
  // the next, so two evaluations are under way at once
  task automatic test_close_evals();
    report_t reps[6];
    phase = "close evaluations";
    set_defaults();
    mgr_next.threshold = 8'd2;
    mgr_next.margin = 8'd1;
    for (int c = 0; c < 3; c++) begin
      for (int i = 0; i < 6; i++) begin
        reps[i] = blank_report(i + 6 * (c % 2));
        reps[i].good = good_paths(1, NoRes);
        for (int k = 0; k < 2 + $urandom % 10; k++) begin
          add_record(reps[i], record_through(NoRes, NoRes, $urandom % 4, -1));
        end
      end
      bank_next = 1'b0;
      mgr_next.eval_tick0 = TickW'(99);
      mgr_next.eval_tick1 = TickW'(3);
      place_at(reps[0], 0, 90);
      place_at(reps[1], 1, 90);
      place_at(reps[2], 0, 91);
      place_at(reps[3], 1, 91);
      run_cycle(100);
      bank_next = 1'b1;
      place_at(reps[4], 0, 1);
      place_at(reps[5], 1, 2);
      run_cycle(100);
      run_cycle(100);
    end
    bank_next = 1'b0;
    set_defaults();
  endtask

  // directed: a healthy tile stopped for one cycle has all its messages omitted; its own report
  // of that cycle carries the stopped bit and keeps it unnamed, whether it comes after the
  // records or before them; without the bit the same records name or group it. No report has a
  // good path, because random ones would cover most of the mesh and hide the charges.
  task automatic stopped_cycle(input int unsigned quiet, input bit flag, input bit flag_first);
    report_t reps[Tiles];
    int unsigned order[$];
    for (int t = 0; t < Tiles; t++) begin
      reps[t] = blank_report(t);
      if (t != quiet) order.push_back(t);
    end
    reps[quiet].stopped = flag;
    for (int i = 0; i < 10; i++) begin
      int unsigned receiver;
      do receiver = $urandom % Tiles; while (receiver == quiet);
      add_record(reps[receiver], record_through(NoRes, blocked(), 0, quiet));
    end
    order.shuffle();
    if (flag_first) void'(place(reps[quiet], 0, 5, 0));
    foreach (order[i]) void'(place(reps[order[i]], i % 2, 5, $urandom % 3));
    if (!flag_first) void'(place(reps[quiet], 0, 5, 0));
    run_cycle(300);
  endtask

  task automatic test_stopped_tile();
    int unsigned quiet;
    int unsigned names_before;
    int unsigned groups_before;
    int unsigned vouches_before;
    int unsigned discounts_before;
    phase = "stopped tile";
    set_defaults();
    expect_quiet_decay();
    quiet = pick_tile();
    names_before = names_seen;
    groups_before = groups_seen;
    vouches_before = vouches;
    discounts_before = discounts;
    stopped_cycle(quiet, 1'b1, 1'b0);
    stopped_cycle(quiet, 1'b1, 1'b1);
    expect_quiet(2, 300);
    if (names_seen != names_before || groups_seen != groups_before) begin
      fail("a tile that reported its stopped cycle was named");
    end
    if (vouches == vouches_before && discounts == discounts_before) begin
      fail("nothing was vouched for or taken back");
    end
    check_zero_suspicion();
    stopped_cycle(quiet, 1'b0, 1'b0);
    stopped_cycle(quiet, 1'b0, 1'b0);
    for (int c = 0; c < 2; c++) fault_cycle(300, NoRes, 0, 0, -1);
    if (names_seen == names_before && groups_seen == groups_before) begin
      fail("the omissions of an unflagged tile named nothing");
    end
    expect_quiet_decay();
  endtask

  // one cycle around a stopped tile: the others report omissions of its messages of the cycle
  // before, and it sends nothing while stopped and then its report of the stopped cycle. Records
  // of a link fault avoid the stopped tile. No report has a good path.
  task automatic stop_cycle(input int unsigned quiet, input bit silent, input int unsigned omitted,
                            input resvec_t fault = NoRes, input int unsigned failures = 0);
    report_t reps[Tiles];
    int unsigned order[$];
    resvec_t avoid;
    avoid = blocked();
    avoid[quiet] = 1'b1;
    avoid[16+quiet] = 1'b1;
    for (int t = 0; t < Tiles; t++) begin
      reps[t] = blank_report(t);
      if (t != quiet || !silent) order.push_back(t);
    end
    reps[quiet].stopped = 1'b1;
    for (int i = 0; i < omitted; i++) begin
      int unsigned receiver;
      do receiver = $urandom % Tiles; while (receiver == quiet);
      add_record(reps[receiver], record_through(NoRes, blocked(), 0, quiet));
    end
    for (int i = 0; i < failures; i++) begin
      int unsigned receiver;
      do receiver = $urandom % Tiles; while (receiver == quiet);
      add_record(reps[receiver], record_through(fault, avoid, 1, -1));
    end
    order.shuffle();
    foreach (order[i]) void'(place(reps[order[i]], i % 2, 5, $urandom % 3));
    run_cycle(300);
  endtask

  // a tile with a route around every fenced and masked resource
  function automatic int unsigned pick_tile();
    int unsigned tile;
    int unsigned tries;
    tries = 0;
    do begin
      tile = $urandom % Tiles;
      if (++tries > 1000) fail("no tile has a route around the fences");
    end while (!route_possible(NoRes, blocked(), int'(tile)));
    return tile;
  endfunction

  // a link that records can cross around every other fenced and masked resource
  function automatic int unsigned pick_link();
    int unsigned link;
    int unsigned tries;
    resvec_t closed;
    resvec_t want;
    closed = blocked();
    tries = 0;
    do begin
      int unsigned x;
      int unsigned y;
      int unsigned nx;
      int unsigned ny;
      link = random_link(x, y, nx, ny);
      want = '0;
      want[link] = 1'b1;
      if (++tries > 1000) fail("no link has a route around the fences");
    end while (closed[link] || !route_possible(want, closed, -1));
    return link;
  endfunction

  // resources that records of the lift cases must not cross, other than the suspects
  function automatic resvec_t closed_except(resvec_t suspects);
    return blocked() & ~suspects;
  endfunction

  // directed: a tile stopped for two, three and four cycles in a row; the evaluations wait for its
  // report of the stopped cycle, at most two in a row
  task automatic stop_run(input int unsigned quiet, input int unsigned cycles, input bit flagged);
    stop_cycle(quiet, 1'b1, 0);
    for (int c = 1; c < cycles; c++) stop_cycle(quiet, 1'b1, 10);
    if (flagged) stop_cycle(quiet, 1'b0, 10);
  endtask

  task automatic test_stop_runs();
    int unsigned quiet;
    int unsigned names_before;
    int unsigned groups_before;
    int unsigned held_before;
    int unsigned third_before;
    int unsigned discounts_before;
    set_defaults();
    for (int cycles = 2; cycles <= 3; cycles++) begin
      phase = $sformatf("stop of %0d cycles", cycles);
      expect_quiet_decay();
      quiet = pick_tile();
      names_before = names_seen;
      groups_before = groups_seen;
      held_before = held_evals;
      discounts_before = discounts;
      stop_run(quiet, cycles, 1'b1);
      expect_quiet(2, 300);
      if (held_evals != held_before + cycles - 1) begin
        fail($sformatf("%0d held evaluations, expected %0d", held_evals - held_before, cycles - 1));
      end
      if (names_seen != names_before || groups_seen != groups_before) begin
        fail("a tile stopped for a few cycles was named");
      end
      if (discounts == discounts_before) fail("no charge of the stopped tile was taken back");
      check_zero_suspicion();
    end

    phase = "stop of four cycles";
    expect_quiet_decay();
    quiet = pick_tile();
    names_before = names_seen;
    groups_before = groups_seen;
    held_before = held_evals;
    third_before = third_applied;
    stop_run(quiet, 4, 1'b1);
    // the tile and its router tie on every omission, so their group is reported again while it decays
    for (int c = 0; c < 2; c++) fault_cycle(300, NoRes, 0, 0, -1);
    if (held_evals != held_before + 2 || third_applied != third_before + 1) begin
      fail("the third evaluation of a long stop was not applied");
    end
    if (names_seen == names_before && groups_seen == groups_before) begin
      fail("the omissions of a four-cycle stop named nothing");
    end
    expect_quiet_decay();
  endtask

  // directed: a permanent link fault during a two-cycle stop is judged on both cycles and named
  task automatic test_stop_with_fault();
    int unsigned quiet;
    int unsigned link;
    int unsigned names_before;
    int unsigned held_before;
    resvec_t suspects;
    resvec_t avoid;
    phase = "stop with a link fault";
    set_defaults();
    expect_quiet_decay();
    quiet = pick_tile();
    // a link that does not touch the stopped tile's router
    begin
      bit far;
      do begin
        int unsigned x;
        int unsigned y;
        int unsigned nx;
        int unsigned ny;
        link = random_link(x, y, nx, ny);
        suspects = '0;
        suspects[link] = 1'b1;
        avoid = blocked();
        avoid[quiet] = 1'b1;
        avoid[16+quiet] = 1'b1;
        far = y * MeshX + x != quiet && ny * MeshX + nx != quiet && !fence_q[link]
            && !fence_q[y * MeshX + x] && !fence_q[router_id(x, y)] && !fence_q[router_id(nx, ny)]
            && route_possible(suspects, avoid, -1);
      end while (!far);
    end
    names_before = names_seen;
    held_before = held_evals;
    stop_cycle(quiet, 1'b1, 0, suspects, 3);
    stop_cycle(quiet, 1'b1, 10, suspects, 3);
    stop_cycle(quiet, 1'b0, 10, suspects, 3);
    if (held_evals != held_before + 1) fail("no held evaluation during the stop");
    for (int c = 0; c < 6 && names_seen == names_before; c++) begin
      fault_cycle(300, suspects, 3, 1, -1, -1, 1, NoRes, 8);
    end
    fault_cycle(300, NoRes, 0, 0, -1);
    if (names_seen != names_before + 1 || last_named != link) fail("the faulty link was not named");
    if (fence_q[quiet] || fence_q[16+quiet]) fail("the stopped tile was fenced");
    expect_quiet_decay();
  endtask

  // counters the lift cases compare before and after a step
  typedef struct packed {
    int unsigned names;
    int unsigned groups;
    int unsigned lifts;
    int unsigned meets;
    int unsigned ignored;
  } counts_t;

  function automatic counts_t counts_now();
    return '{names: names_seen, groups: groups_seen, lifts: lifts, meets: meets, ignored: records_ignored};
  endfunction

  // prologue of the lift cases: default settings, decayed suspicions and one link to fault
  task automatic lift_setup(input string name, output int unsigned link, output resvec_t suspects,
                            output counts_t prior);
    phase = name;
    set_defaults();
    expect_quiet_decay();
    link = pick_link();
    suspects = '0;
    suspects[link] = 1'b1;
    prior = counts_now();
  endtask

  // directed: a faulty link named and fenced, its fence lifted on tick 20 of cycle c; records
  // taken in cycles c and c + 1 are dropped, and it is named again from those of c + 2
  task automatic test_lift_faulty();
    int unsigned link;
    resvec_t suspects;
    counts_t prior;
    lift_setup("faulty link lifted", link, suspects, prior);
    for (int c = 0; c < 8 && names_seen == prior.names; c++) begin
      fault_cycle(300, suspects, 4, 2, -1, -1, 1, NoRes, 8, closed_except(suspects));
    end
    fault_cycle(300, suspects, 4, 2, -1, -1, 1, NoRes, 8, closed_except(suspects));
    if (!fence_q[link] || last_named != link) fail("faulty link not fenced");
    if (m_susp[link] == 0) fail("the fenced link kept no suspicion");

    prior = counts_now();
    lift_res = int'(link);
    lift_tick = 20;
    fault_cycle(300, suspects, 6, 2, -1, -1, 30, NoRes, 8, closed_except(suspects));
    if (fence_q[link] || m_susp[link] != 0) fail("lift did not zero the suspicion");
    fault_cycle(300, suspects, 6, 2, -1, -1, 1, NoRes, 8, closed_except(suspects));
    if (m_susp[link] != 0) fail("masked link charged");
    if (names_seen != prior.names || groups_seen != prior.groups) begin
      fail("a result from records taken while masked");
    end
    if (records_ignored < prior.ignored + 12) fail("records through the masked link not dropped");

    // the mask ends on the boundary into c + 2, so that cycle's evaluation can name it
    for (int c = 0; c < 5 && names_seen == prior.names; c++) begin
      fault_cycle(300, suspects, 6, 2, -1, -1, 1, NoRes, 8, closed_except(suspects));
    end
    if (names_seen != prior.names + 1 || last_named != link) fail("faulty link not named again");
    fault_cycle(300, NoRes, 0, 0, -1);
    if (!fence_q[link]) fail("faulty link not fenced again");
  endtask

  // directed: a healthy link fenced by hand, whose omissions reach diagnosis until cycle c + 1,
  // is lifted in cycle c and never named; a lift of an unfenced link changes nothing
  task automatic test_lift_healthy();
    int unsigned link;
    int unsigned susp_before;
    resvec_t suspects;
    counts_t prior;
    lift_setup("healthy link lifted", link, suspects, prior);
    fence_q[link] = 1'b1;
    fault_cycle(300, suspects, 6, 0, -1, -1, 1, NoRes, 8, closed_except(suspects));
    lift_res = int'(link);
    lift_tick = 5;
    fault_cycle(300, suspects, 6, 0, -1, -1, 10, NoRes, 8, closed_except(suspects));
    fault_cycle(300, suspects, 6, 0, -1, -1, 1, NoRes, 8, closed_except(suspects));
    expect_quiet(3, 300);
    if (lifts != prior.lifts + 1) fail("fence not lifted");
    if (names_seen != prior.names || groups_seen != prior.groups) begin
      fail("a healthy link was named after its fence was lifted");
    end
    if (m_susp[link] != 0) fail("healthy link kept a suspicion");

    phase = "lift of an unfenced link";
    link = pick_link();
    suspects = '0;
    suspects[link] = 1'b1;
    fault_cycle(300, suspects, 2, 0, -1, -1, 1, NoRes, 8, closed_except(suspects));
    susp_before = m_susp[link];
    prior = counts_now();
    lift_res = int'(link);
    lift_tick = 20;
    fault_cycle(300, suspects, 1, 0, -1, -1, 1, NoRes, 8, closed_except(suspects));
    if (lifts != prior.lifts) fail("an unfenced link was lifted");
    if (records_ignored != prior.ignored) fail("a record through the unfenced link was dropped");
    if (susp_before == 0 || m_susp[link] <= susp_before - mgr.decay) begin
      fail("the suspicion of an unfenced link did not carry over");
    end
    expect_quiet_decay();
  endtask

  // directed: a FENCE_CLEAR of a faulty link on the tick its name reaches recovery; the fence never
  // shows, the link is zeroed and masked as for a lifted fence, and only later failures name it
  task automatic test_clear_meets_name();
    int unsigned link;
    resvec_t suspects;
    counts_t prior;
    lift_setup("clear meets a name", link, suspects, prior);
    clear_on_name = 1'b1;
    for (int c = 0; c < 8 && names_seen == prior.names; c++) begin
      fault_cycle(300, suspects, 4, 2, -1, -1, 1, NoRes, 8, closed_except(suspects));
    end
    if (names_seen != prior.names + 1 || last_named != link) fail("faulty link not named");
    if (m_susp[link] == 0) fail("the named link kept no suspicion");

    // the name leaves on tick 26; failures of this cycle are reported after it
    fault_cycle(300, suspects, 6, 2, -1, -1, 40, NoRes, 8, closed_except(suspects));
    if (meets != prior.meets + 1 || lifts != prior.lifts + 1) fail("the clear did not meet the name");
    if (fence_q[link] || m_susp[link] != 0 || m_mask[link] == 0) begin
      fail("a name met by its clear was not lifted");
    end
    fault_cycle(300, suspects, 6, 2, -1, -1, 1, NoRes, 8, closed_except(suspects));
    if (names_seen != prior.names + 1 || m_susp[link] != 0) fail("a result from old or masked records");

    for (int c = 0; c < 5 && names_seen == prior.names + 1; c++) begin
      fault_cycle(300, suspects, 6, 2, -1, -1, 1, NoRes, 8, closed_except(suspects));
    end
    if (names_seen != prior.names + 2 || last_named != link) fail("faulty link not named again");
    fault_cycle(300, NoRes, 0, 0, -1);
    if (!fence_q[link]) fail("faulty link not fenced again");
  endtask

  // random streams against the model
  task automatic test_random(input int unsigned cycles, input bit short_cycles);
    resvec_t suspects;
    int unsigned episode_left;
    int unsigned failures;
    int unsigned cls;
    int unsigned pick;
    int unsigned pick2;
    int src_fixed;
    int stop_tile;
    int unsigned stop_len;
    int unsigned stop_at;
    stop_tile = -1;
    stop_len = 0;
    stop_at = 0;
    episode_left = 0;
    suspects = '0;
    failures = 0;
    cls = 0;
    src_fixed = -1;
    for (int c = 0; c < cycles; c++) begin
      int unsigned len;
      report_t reps[Tiles];

      // settings change between cycles; the evaluation tick of the other bank too
      if ($urandom % 8 == 0) begin
        mgr_next.weight = 4'($urandom % 4);
        mgr_next.decay = 4'($urandom % 3);
        mgr_next.threshold = 8'(1 + $urandom % 12);
        mgr_next.margin = 8'($urandom % 4);
      end
      if (short_cycles) begin
        len = 64 + $urandom % 16;
        if (bank_next) mgr_next.eval_tick0 = TickW'(40 + $urandom % 24);
        else mgr_next.eval_tick1 = TickW'(40 + $urandom % 24);
      end else begin
        len = 200 + $urandom % 120;
        if (bank_next) mgr_next.eval_tick0 = TickW'(180 + $urandom % 20);
        else mgr_next.eval_tick1 = TickW'(180 + $urandom % 20);
      end
      if ($urandom % 6 == 0) bank_next = !bank_next;

      if (episode_left == 0) begin
        int unsigned kind;
        suspects = '0;
        src_fixed = -1;
        kind = $urandom % 5;
        episode_left = 1 + $urandom % 8;
        failures = 1 + $urandom % 5;
        cls = $urandom % 4;
        pick = 32 + $urandom % 48;
        pick2 = 32 + $urandom % 48;
        case (kind)
          0: suspects = '0;
          1: suspects[pick] = 1'b1;
          2: suspects[16+pick%16] = 1'b1;
          3: begin
            src_fixed = $urandom % Tiles;
            suspects[src_fixed] = 1'b1;
          end
          default: begin
            suspects[pick] = 1'b1;
            suspects[pick2] = 1'b1;
          end
        endcase
        // a single suspect link alone, or two independent ones
        if (kind == 4) failures = failures * 2;
      end
      episode_left--;

      for (int t = 0; t < Tiles; t++) begin
        reps[t] = blank_report(t);
        reps[t].good = good_paths($urandom % 6, suspects);
      end
      if (suspects != '0) begin
        for (int i = 0; i < failures; i++) begin
          resvec_t one;
          one = '0;
          for (int r = 0; r < NumRes; r++) begin
            if (suspects[r] && (one == '0 || $urandom % 2 == 0)) begin
              one = '0;
              one[r] = 1'b1;
            end
          end
          pick = $urandom % Tiles;
          add_record(reps[pick], record_through(one, NoRes, cls, src_fixed));
        end
      end
      // a tile stopped for two or three cycles: silent while stopped, then its report with the
      // stopped bit, and omissions of its messages from the cycle after its first stopped one
      if (stop_tile < 0 && $urandom % 5 == 0) begin
        for (int i = 0; i < 20 && stop_tile < 0; i++) begin
          pick = $urandom % Tiles;
          if (route_possible(NoRes, blocked(), int'(pick))) stop_tile = int'(pick);
        end
        stop_len = 2 + $urandom % 2;
        stop_at = 0;
      end
      if (stop_tile >= 0 && stop_at == stop_len) begin
        reps[stop_tile].stopped = 1'b1;
        reps[stop_tile].good = '0;
      end

      // a tile that was stopped: its own report says so, and some of its messages were omitted
      if ($urandom % 4 == 0) begin
        int unsigned quiet;
        quiet = $urandom % Tiles;
        reps[quiet].stopped = 1'b1;
        reps[quiet].good = '0;
        for (int i = 0; i < int'($urandom % 5); i++) begin
          pick = $urandom % Tiles;
          add_record(reps[pick], record_through(NoRes, NoRes, 0, quiet));
        end
      end

      // noise: unknown arrivals and stray records
      for (int i = 0; i < 3; i++) begin
        pick = $urandom % Tiles;
        pick2 = $urandom % Tiles;
        if ($urandom % 4 == 0) add_record(reps[pick], {24'd0, 4'($urandom), 2'd3});
        if ($urandom % 6 == 0) add_record(reps[pick2], record_through(NoRes, NoRes, $urandom % 4, -1));
      end

      if (short_cycles) begin
        // a few tiles only; a local copy can follow a network copy by one tick
        if (stop_tile >= 0 && stop_at == stop_len) void'(place(reps[stop_tile], $urandom % 2, 0, 0));
        for (int i = 0; i < 4; i++) begin
          int unsigned t;
          int unsigned att;
          int unsigned tk;
          t = $urandom % Tiles;
          att = $urandom % 2;
          tk = place(reps[t], att, $urandom % 8, $urandom % 4);
          if (i == 0 && $urandom % 2 == 0) begin
            place_at(reps[(t+1)%Tiles], att, tk + 1);
            next_free[att] = next_free[att] + 1;
          end
        end
      end else begin
        plan_reports(reps, $urandom % 8, $urandom % 8 == 0);
        if ($urandom % 3 == 0) begin
          pick = $urandom % Tiles;
          void'(place(reps[pick], $urandom % 2, 181 + $urandom % 15, 0));
        end
      end

      if (stop_tile >= 0) begin
        int unsigned eval_tick;
        int unsigned senders[$];
        int unsigned omitted;
        eval_tick = bank_next ? mgr_next.eval_tick1 : mgr_next.eval_tick0;
        // nothing from the stopped tile
        if (stop_at < stop_len) begin
          for (int i = plan.size() - 1; i >= 0; i--) begin
            if (int'(plan[i].rep.src) == stop_tile) plan.delete(i);
          end
        end
        // omissions ride on copies taken before the evaluation, routed around fences and masks
        foreach (plan[i]) begin
          if (plan[i].tick < eval_tick && int'(plan[i].rep.src) != stop_tile) begin
            senders.push_back(plan[i].rep.src);
          end
        end
        omitted = 2 + $urandom % 6;
        if (stop_at > 0 && senders.size() != 0 && route_possible(NoRes, blocked(), stop_tile)) begin
          for (int k = 0; k < int'(omitted); k++) begin
            bit [29:0] rec;
            int unsigned sender;
            pick = $urandom % senders.size();
            sender = senders[pick];
            rec = record_through(NoRes, blocked(), 0, stop_tile);
            foreach (plan[i]) begin
              if (plan[i].rep.src == sender) begin
                report_t rep;
                rep = plan[i].rep;
                add_record(rep, rec);
                plan[i].rep = rep;
              end
            end
          end
        end
        if (stop_at == stop_len) stop_tile = -1;
        else stop_at++;
      end

      // manual fences come and go; a lift mostly takes a fenced resource, on a random tick, and
      // now and then a FENCE_CLEAR meets the name it clears
      pick = $urandom % NumRes;
      if ($urandom % 10 == 0) fence_q[pick] = 1'b1;
      if ($urandom % 4 == 0) begin
        int unsigned fenced[$];
        for (int r = 0; r < NumRes; r++) if (fence_q[r]) fenced.push_back(r);
        pick2 = $urandom % NumRes;
        if (fenced.size() != 0 && $urandom % 4 != 0) begin
          pick = $urandom % fenced.size();
          pick2 = fenced[pick];
        end
        lift_res = int'(pick2);
        lift_tick = $urandom % len;
      end
      if ($urandom % 12 == 0) clear_on_name = 1'b1;
      run_cycle(len);
    end
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_diag: seed %0d", seed);

    none = '{default: 0};
    period = 0;
    checks = 0;
    cycle_count = 0;
    phase = "reset";
    have_eval = 1'b0;
    last_eval = 0;
    names_seen = 0;
    groups_seen = 0;
    group3_seen = 0;
    takes_b = 0;
    late_copies = 0;
    dup_copies = 0;
    records_ignored = 0;
    wait_ticks = 0;
    overlap_evals = 0;
    queued_evals = 0;
    queue_peak = 0;
    first_a = 1'b0;
    first_b = 1'b0;
    refused_copies = 0;
    refusals_seen = 0;
    auto_fence = 1'b1;
    fence_q = '0;
    fence_due = '0;
    fence_due_valid = 1'b0;
    fence_due_res = 0;
    fenced_in = 1'b0;
    clear_on_name = 1'b0;
    clear_due = 1'b0;
    meets = 0;
    scan_addr = 0;
    scan_check = 1'b0;
    scans = 0;
    exp_events_valid = 1'b0;
    exp_events = '0;
    exp_records = 0;
    foreach (m_susp[r]) begin
      m_susp[r] = 0;
      m_count[r] = 0;
      m_good[r] = 1'b0;
      m_cls[r] = 0;
    end
    foreach (m_mask[r]) m_mask[r] = 0;
    foreach (m_count_cand[r]) m_count_cand[r] = 0;
    m_held = 0;
    fence_prev = '0;
    held_evals = 0;
    third_applied = 0;
    lifts = 0;
    lift_res = -1;
    lift_tick = 0;
    foreach (m_taken[t]) begin
      m_taken[t] = 1'b0;
      m_stopped[t] = 1'b0;
      m_source[t] = '0;
      m_cand[t] = 1'b0;
    end
    vouches = 0;
    discounts = 0;
    next_free[0] = 0;
    next_free[1] = 0;
    set_defaults();
    bank_next = 1'b0;
    mgr = mgr_next;
    bank = bank_next;
    report_a = '0;
    report_b = '0;
    time_in = '0;
    fence = '0;
    susp_addr = '0;

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // nothing is taken before the network runs
    phase = "stopped";
    begin
      report_t rep;
      rep = blank_report(6);
      add_record(rep, record_through(NoRes, NoRes, 0, 6));
      step(1'b0, 0, rep, 1'b1, rep, 1'b1);
      idle(20);
    end

    test_copies();
    test_permanent_link();
    test_transient();
    test_ties();
    test_handover();
    test_full_queue();
    test_close_evals();
    test_stopped_tile();
    test_stop_runs();
    test_stop_with_fault();
    test_lift_faulty();
    test_lift_healthy();
    test_clear_meets_name();

    phase = "random";
    held_before_random = held_evals;
    lifts_before_random = lifts;
    discounts_before_random = discounts;
    test_random(120, 1'b0);
    phase = "random short cycles";
    test_random(60, 1'b1);
    idle(ResultTicks + 10);
    if (exp_results.size() != 0 || exp_charges.size() != 0) fail("results still expected");
    if (names_seen < 3 || groups_seen < 3 || group3_seen < 1) fail("random streams too quiet");
    if (vouches < 20) fail("too few charged resources vouched for by a stopped source");
    if (held_evals - held_before_random < 10 || lifts - lifts_before_random < 5) begin
      fail($sformatf("random streams: %0d held evaluations, %0d lifted fences",
                     held_evals - held_before_random, lifts - lifts_before_random));
    end
    if (refusals_seen != refused_copies) begin
      fail($sformatf("%0d first copies not pushed by the design, %0d refused by the model",
                     refusals_seen, refused_copies));
    end
    if (wait_ticks == 0 || overlap_evals == 0 || queued_evals == 0 || queue_peak < 4) begin
      fail($sformatf("pipeline corners not reached: %0d waiting, %0d overlapping, %0d queued, queue peak %0d",
                     wait_ticks, overlap_evals, queued_evals, queue_peak));
    end

    $display("tb_diag: %0d checks, %0d readouts, %0d names, %0d groups (%0d of three)", checks,
             scans, names_seen, groups_seen, group3_seen);
    $display("tb_diag: %0d duplicates, %0d late copies, %0d copies refused for a full queue, %0d records ignored at a fence",
             dup_copies, late_copies, refused_copies, records_ignored);
    $display("tb_diag: %0d charged resources vouched for by a stopped source, %0d with charges of a stopped source taken back (%0d in the random streams)",
             vouches, discounts, discounts - discounts_before_random);
    $display("tb_diag: %0d held evaluations (%0d in the random streams), %0d applied as the third, %0d lifted fences (%0d in the random streams), %0d names met by their clear",
             held_evals, held_evals - held_before_random, third_applied, lifts,
             lifts - lifts_before_random, meets);
    $display("tb_diag: %0d ticks with a report waiting for a hand-over, %0d evaluations over a pending result, %0d ticks with two evaluations queued, queue peak %0d",
             wait_ticks, overlap_evals, queued_evals, queue_peak);
    $display("PASS tb_diag");
    $finish;
  end

endmodule
