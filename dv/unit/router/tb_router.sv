module tb_router;
  import ppn_pkg::*;

  localparam ppn_cfg_t Cfg = PpnDefaultCfg;
  localparam int unsigned Rid = 5;
  localparam int unsigned CornerId = 0;
  localparam int Depth = Cfg.vc_depth;
  localparam int Local = 4;
  localparam longint WatchdogCycles = 400000;

  // independent turn tables: the heading after entering on port p is the opposite side
  localparam int LeftOf[4] = '{3, 0, 1, 2};
  localparam int RightOf[4] = '{1, 2, 3, 0};

  class BePacket;
    ppn_flit_t flits       [$];
    int        src;
    int        vc;
    int        out;
    bit        must_poison;
    int        lose_index;
  endclass

  typedef struct {
    longint    cyc;
    ppn_flit_t flit;
  } tt_expect_t;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;

  ppn_flit_t                  in_flit            [NumPorts];
  ppn_credit_t                in_credit          [NumPorts];
  ppn_flit_t                  out_flit           [NumPorts];
  ppn_credit_t                out_credit         [NumPorts];
  logic        [NumPorts-1:0] fence_in;
  logic        [NumPorts-1:0] fence_out;
  logic                       collision;
  logic [DropCountW-1:0]      be_drop;
  logic                       route_error;
  logic [DiscardCountW-1:0]   be_discards;

  ppn_flit_t                  corner_in_flit     [NumPorts];
  ppn_credit_t                corner_in_credit   [NumPorts];
  ppn_flit_t                  corner_out_flit    [NumPorts];
  ppn_credit_t                corner_out_credit  [NumPorts];
  logic                       corner_collision;
  logic [DropCountW-1:0]      corner_be_drop;
  logic                       corner_route_error;
  logic [DiscardCountW-1:0]   corner_be_discards;

  always #5 clk = ~clk;

  ppn_router #(
      .Cfg     (Cfg),
      .RouterId(Rid)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .in_flit_i    (in_flit),
      .in_credit_o  (in_credit),
      .out_flit_o   (out_flit),
      .out_credit_i (out_credit),
      .fence_in_i   (fence_in),
      .fence_out_i  (fence_out),
      .collision_o  (collision),
      .be_drops_o   (be_drop),
      .route_error_o(route_error),
      .be_discards_o(be_discards)
  );

  // a corner router for routes that leave the mesh
  ppn_router #(
      .Cfg     (Cfg),
      .RouterId(CornerId)
  ) corner (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .in_flit_i    (corner_in_flit),
      .in_credit_o  (corner_in_credit),
      .out_flit_o   (corner_out_flit),
      .out_credit_i (corner_out_credit),
      .fence_in_i   ('0),
      .fence_out_i  ('0),
      .collision_o  (corner_collision),
      .be_drops_o   (corner_be_drop),
      .route_error_o(corner_route_error),
      .be_discards_o(corner_be_discards)
  );

  longint      cyc;
  int          errors;
  int          seed;

  // test controls
  bit          be_random;
  int          tt_rate;
  int          pop_pct             [NumPorts];
  bit          drv_resync_ok;

  // upstream drivers
  ppn_flit_t   tt_queue            [NumPorts] [    $];
  BePacket     drv_pkt             [NumPorts] [NumVc];
  int          drv_index           [NumPorts] [NumVc];
  bit          drv_hold            [NumPorts] [NumVc];
  int          drv_credit          [NumPorts] [NumVc];
  int          drv_idle            [NumPorts] [NumVc];
  ppn_flit_t   force_flit          [NumPorts];
  bit          force_valid         [NumPorts];
  bit          force_credit        [NumPorts];
  bit          reserved            [NumPorts] [   64];
  int          be_seq;

  // downstream models and checkers
  int          ds_count            [NumPorts] [NumVc];
  bit          ds_lose_tail        [NumPorts] [NumVc];
  int          ds_lose_body        [NumPorts] [NumVc];
  int          ds_received         [NumPorts] [NumVc];
  ppn_credit_t ds_credit           [NumPorts];
  tt_expect_t  tt_expect           [NumPorts] [    $];
  BePacket     be_expect           [NumPorts] [NumVc] [NumPorts][$];
  BePacket     be_current          [NumPorts] [NumVc];
  int          be_index            [NumPorts] [NumVc];
  longint      poison_cyc          [NumPorts] [NumVc];

  // event counters
  int          collisions;
  int          drops;
  int          route_errors;
  int          corner_route_errors;
  int          discards;
  int          corner_discards;
  longint      last_collision;
  longint      last_drop;
  longint      last_route_error;
  int          tt_checked;
  int          be_checked;
  int          be_poisoned;

  function automatic void fail(string msg);
    $display("FAIL cycle %0d: %s", cyc, msg);
    errors++;
    if (errors > 10) begin
      $fatal(1, "FAIL tb_router: too many errors");
    end
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // route helpers
  function automatic int heading_of(int port);
    return port ^ 2;
  endfunction

  function automatic logic [1:0] code_for(int in_port, int out_port);
    int heading;
    if (in_port == Local) begin
      return 2'(out_port);
    end
    heading = heading_of(in_port);
    if (out_port == Local) return 2'd3;
    if (out_port == heading) return 2'd0;
    if (out_port == LeftOf[heading]) return 2'd1;
    if (out_port == RightOf[heading]) return 2'd2;
    $fatal(1, "FAIL tb_router: no turn from %0d to %0d", in_port, out_port);
    return 2'd0;
  endfunction

  function automatic int random_out(int in_port);
    int choice;
    if (in_port == Local) begin
      return rand_range(0, 3);
    end
    choice = rand_range(0, 3);
    case (choice)
      0: return heading_of(in_port);
      1: return LeftOf[heading_of(in_port)];
      2: return RightOf[heading_of(in_port)];
      default: return Local;
    endcase
  endfunction

  function automatic logic [RouteW-1:0] make_route(int in_port, int out_port);
    logic [1:0] code;
    logic [RouteW-3:0] rest;
    code = code_for(in_port, out_port);
    if (out_port == Local) begin
      rest = '0;
    end else begin
      rest = {22'($urandom()), 2'(rand_range(1, 3))};
    end
    return {rest, code};
  endfunction

  function automatic ppn_flit_t make_flit(bit tt, bit head, bit tail, int vc, logic [63:0] data);
    ppn_flit_t flit;
    flit = FlitIdle;
    flit.valid = 1'b1;
    flit.cls = tt ? ClassTt : ClassBe;
    flit.head = head;
    flit.tail = tail;
    flit.vc = tt ? 1'b0 : 1'(vc);
    flit.data = data;
    return flit;
  endfunction

  function automatic ppn_flit_t shifted(ppn_flit_t flit);
    ppn_flit_t result;
    result = flit;
    if (flit.head) begin
      result.data[RouteW-1:0] = {2'b00, flit.data[RouteW-1:2]};
    end
    return result;
  endfunction

  function automatic logic [63:0] head_word(int src, int vc, logic [RouteW-1:0] route);
    logic [63:0] word;
    word = {$urandom(), $urandom()};
    word[RouteW-1:0] = route;
    word[28:26] = 3'(src);
    word[29] = 1'(vc);
    word[45:30] = 16'(be_seq);
    be_seq++;
    return word;
  endfunction

  // tt packets: flits are queued at the input and expected two cycles later
  function automatic void queue_tt(int in_port, int out_port, int length, logic [RouteW-1:0] route,
                                   bit expect_out);
    longint start;
    ppn_flit_t flit;
    start = cyc + 1 + tt_queue[in_port].size();
    for (int i = 0; i < length; i++) begin
      flit = make_flit(
          1'b1,
          i == 0,
          i == length - 1,
          0,
          (i == 0) ? head_word(
              in_port, 0, route) : {$urandom(), $urandom()}
      );
      tt_queue[in_port].push_back(flit);
      if (expect_out) begin
        tt_expect[out_port].push_back('{start + 2 + i, shifted(flit)});
      end
    end
  endfunction

  function automatic void expect_tt(int out_port, longint at, ppn_flit_t flit);
    tt_expect[out_port].push_back('{at, flit});
  endfunction

  function automatic ppn_flit_t closing_tail(bit tt, int vc);
    ppn_flit_t flit;
    flit = make_flit(tt, 1'b0, 1'b1, vc, '0);
    flit.poison = 1'b1;
    return flit;
  endfunction

  function automatic bit try_random_tt(int in_port);
    int out_port;
    int length;
    longint first;
    out_port = random_out(in_port);
    length = rand_range(3, 10);
    first = cyc + 1 + 2;
    for (int i = 0; i < length; i++) begin
      if (reserved[out_port][(first+i)%64]) return 1'b0;
    end
    for (int i = 0; i < length; i++) begin
      reserved[out_port][(first+i)%64] = 1'b1;
    end
    queue_tt(in_port, out_port, length, make_route(in_port, out_port), 1'b1);
    return 1'b1;
  endfunction

  // be packets
  function automatic BePacket new_be(int in_port, int vc, int out_port, int length, bit expect_out);
    BePacket pkt;
    pkt = new();
    pkt.src = in_port;
    pkt.vc = vc;
    pkt.out = out_port;
    pkt.lose_index = -1;
    for (int i = 0; i < length; i++) begin
      pkt.flits.push_back(make_flit(
                          1'b0,
                          i == 0,
                          i == length - 1,
                          vc,
                          (i == 0) ? head_word(
                              in_port, vc, make_route(in_port, out_port)) : {$urandom(), $urandom()}
                          ));
    end
    if (expect_out) begin
      be_expect[in_port][vc][out_port].push_back(pkt);
    end
    return pkt;
  endfunction

  function automatic void start_be(int in_port, int vc, BePacket pkt);
    if (drv_pkt[in_port][vc] != null) begin
      $fatal(1, "FAIL tb_router: driver %0d vc %0d busy", in_port, vc);
    end
    drv_pkt[in_port][vc]   = pkt;
    drv_index[in_port][vc] = 0;
  endfunction

  // sample outputs of the previous edge
  task automatic sample ();
    ppn_flit_t flit;
    BePacket pkt;
    ppn_flit_t want;
    int vc;
    int src;

    if (collision) begin
      collisions++;
      last_collision = cyc;
    end
    if (be_drop != 0) begin
      drops += int'(be_drop);
      last_drop = cyc;
    end
    if (route_error) begin
      route_errors++;
      last_route_error = cyc;
    end
    if (corner_route_error) corner_route_errors++;
    discards += int'(be_discards);
    corner_discards += int'(corner_be_discards);
    if (corner_collision || corner_be_drop != 0) fail("corner router raised an unexpected event");
    for (int o = 0; o < NumPorts; o++) begin
      if (corner_out_flit[o].valid) fail($sformatf("corner router output %0d not idle", o));
    end

    // upstream credits
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVc; v++) begin
        if (in_credit[p].credit[v]) begin
          if (drv_credit[p][v] >= Depth) begin
            fail($sformatf("input %0d vc %0d returned a credit beyond %0d", p, v, Depth));
          end else begin
            drv_credit[p][v]++;
          end
        end
        if (drv_resync_ok && drv_idle[p][v] >= CreditResyncIdle && in_credit[p].empty[v] &&
            drv_pkt[p][v] == null) begin
          drv_credit[p][v] = Depth;
        end
      end
    end

    for (int o = 0; o < NumPorts; o++) begin
      flit = out_flit[o];

      // tt flits on their exact cycle
      if (tt_expect[o].size() != 0 && tt_expect[o][0].cyc < cyc) begin
        fail($sformatf("tt expectation on output %0d for cycle %0d passed", o, tt_expect[o][0].cyc
             ));
        void'(tt_expect[o].pop_front());
      end
      if (tt_expect[o].size() != 0 && tt_expect[o][0].cyc == cyc) begin
        want = tt_expect[o].pop_front().flit;
        if (!(flit.valid && flit.cls == ClassTt)) begin
          fail($sformatf("tt flit missing on output %0d", o));
        end else if (want.poison ? (flit.poison !== 1'b1 || flit.tail !== 1'b1 || flit.head)
                                 : (flit !== want)) begin
          fail($sformatf("tt flit on output %0d is %h, expected %h", o, flit, want));
        end
        tt_checked++;
      end else if (flit.valid && flit.cls == ClassTt) begin
        fail($sformatf("unexpected tt flit on output %0d: %h", o, flit));
      end

      // be flits: whole packets in order per input, vc and output
      if (flit.valid && flit.cls == ClassBe) begin
        vc = flit.vc;
        if (ds_lose_body[o][vc] > 0 && !flit.head && !flit.tail && be_current[o][vc] != null) begin
          // lost on the link: no buffer slot taken, so no credit comes back for it
          ds_lose_body[o][vc]--;
          be_index[o][vc]++;
        end else if (ds_lose_tail[o][vc] && flit.tail) begin
          ds_lose_tail[o][vc] = 1'b0;
          pkt = be_current[o][vc];
          if (pkt == null || be_index[o][vc] != pkt.flits.size() - 1) begin
            fail("lost tail is not the last flit of its packet");
          end
          be_current[o][vc] = null;
        end else begin
          if (ds_count[o][vc] >= Depth) begin
            fail($sformatf("output %0d vc %0d sent without a credit", o, vc));
          end
          ds_count[o][vc]++;
          ds_received[o][vc]++;
          if (be_current[o][vc] == null) begin
            if (!flit.head) begin
              fail($sformatf("be flit without a head on output %0d vc %0d: %h", o, vc, flit));
            end else begin
              src = flit.data[28:26];
              if (src >= NumPorts || be_expect[src][vc][o].size() == 0) begin
                fail($sformatf("unexpected be packet on output %0d vc %0d from %0d", o, vc, src));
              end else begin
                be_current[o][vc] = be_expect[src][vc][o].pop_front();
                be_index[o][vc]   = 0;
              end
            end
          end
          pkt = be_current[o][vc];
          if (pkt != null) begin
            if (flit.poison) begin
              if (!pkt.must_poison || !flit.tail || be_index[o][vc] > pkt.flits.size()) begin
                fail($sformatf("unexpected poisoned be flit on output %0d vc %0d", o, vc));
              end
              be_poisoned++;
              poison_cyc[o][vc] = cyc;
              be_current[o][vc] = null;
            end else begin
              want = shifted(pkt.flits[be_index[o][vc]]);
              if (flit !== want) begin
                fail($sformatf("be flit on output %0d vc %0d is %h, expected %h", o, vc, flit, want
                     ));
              end
              be_index[o][vc]++;
              be_checked++;
              if (flit.tail) begin
                if (pkt.must_poison) fail("be packet arrived whole where a poisoned tail was due");
                be_current[o][vc] = null;
              end
            end
          end
        end
      end
    end
  endtask

  // drive inputs for the next edge
  task automatic drive();
    int candidates[$];
    int vc;
    BePacket pkt;
    ppn_flit_t flit;

    for (int p = 0; p < NumPorts; p++) begin
      reserved[p][(cyc+2)%64] = 1'b0;
    end

    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVc; v++) begin
        if (drv_idle[p][v] < 1000) drv_idle[p][v]++;
        if (be_random && drv_pkt[p][v] == null) begin
          int out_port;
          out_port = random_out(p);
          start_be(p, v, new_be(p, v, out_port, rand_range(1, 10), 1'b1));
        end
      end
      flit = FlitIdle;
      if (force_valid[p]) begin
        flit = force_flit[p];
        force_valid[p] = 1'b0;
        if (force_credit[p]) begin
          drv_credit[p][flit.vc]--;
          drv_idle[p][flit.vc] = 0;
          force_credit[p] = 1'b0;
        end
      end else if (tt_queue[p].size() != 0) begin
        flit = tt_queue[p].pop_front();
      end else begin
        candidates.delete();
        for (int v = 0; v < NumVc; v++) begin
          if (drv_pkt[p][v] != null && !drv_hold[p][v] && drv_credit[p][v] > 0) begin
            candidates.push_back(v);
          end
        end
        if (candidates.size() != 0) begin
          vc  = candidates[rand_range(0, candidates.size()-1)];
          pkt = drv_pkt[p][vc];
          if (drv_index[p][vc] != pkt.lose_index) begin
            flit = pkt.flits[drv_index[p][vc]];
          end
          drv_credit[p][vc]--;
          drv_idle[p][vc] = 0;
          drv_index[p][vc]++;
          if (drv_index[p][vc] == pkt.flits.size()) begin
            drv_pkt[p][vc] = null;
          end
        end
      end
      in_flit[p] = flit;
      if (tt_rate > 0 && tt_queue[p].size() == 0 && rand_range(0, 99) < tt_rate) begin
        void'(try_random_tt(p));
      end
    end

    // downstream pops and credits
    for (int o = 0; o < NumPorts; o++) begin
      for (int v = 0; v < NumVc; v++) begin
        ds_credit[o].credit[v] = 1'b0;
        if (ds_count[o][v] > 0 && rand_range(0, 99) < pop_pct[o]) begin
          ds_count[o][v]--;
          ds_credit[o].credit[v] = 1'b1;
        end
        ds_credit[o].empty[v] = ds_count[o][v] == 0;
      end
      out_credit[o] = ds_credit[o];
    end
  endtask

  task automatic tick();
    @(negedge clk);
    cyc++;
    if (cyc > WatchdogCycles) begin
      $fatal(1, "FAIL tb_router: watchdog at cycle %0d", cyc);
    end
    sample ();
    drive();
  endtask

  task automatic run(int cycles);
    repeat (cycles) tick();
  endtask

  function automatic bit quiet();
    for (int p = 0; p < NumPorts; p++) begin
      if (tt_queue[p].size() != 0 || force_valid[p]) return 1'b0;
      for (int v = 0; v < NumVc; v++) begin
        if (drv_pkt[p][v] != null) return 1'b0;
        for (int o = 0; o < NumPorts; o++) begin
          if (be_expect[p][v][o].size() != 0) return 1'b0;
        end
      end
    end
    for (int o = 0; o < NumPorts; o++) begin
      if (tt_expect[o].size() != 0) return 1'b0;
      for (int v = 0; v < NumVc; v++) begin
        if (be_current[o][v] != null || ds_count[o][v] != 0) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic drain(string phase);
    int waited;
    be_random = 1'b0;
    tt_rate = 0;
    waited = 0;
    while (!quiet()) begin
      tick();
      waited++;
      if (waited > 5000) begin
        fail($sformatf("%s did not drain", phase));
        for (int p = 0; p < NumPorts; p++) begin
          for (int v = 0; v < NumVc; v++) begin
            for (int o = 0; o < NumPorts; o++) begin
              if (be_expect[p][v][o].size() != 0)
                $display(
                    "  waiting: %0d be packets from %0d vc %0d to %0d",
                    be_expect[p][v][o].size(),
                    p,
                    v,
                    o
                );
            end
          end
        end
        $fatal(1, "FAIL tb_router: drain watchdog in %s", phase);
      end
    end
    // let credits and the idle resync settle
    run(3 * CreditResyncIdle);
  endtask

  // every credit is back on both sides of the router
  task automatic check_credits(string phase);
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVc; v++) begin
        if (drv_credit[p][v] != Depth) begin
          fail($sformatf("%s: input %0d vc %0d holds %0d credits", phase, p, v, drv_credit[p][v]));
        end
        if (!in_credit[p].empty[v]) begin
          fail($sformatf("%s: input %0d vc %0d not empty", phase, p, v));
        end
      end
    end
    for (int v = 0; v < NumVc; v++) begin
      if (dut.g_output[0].u_output.count_q[v] != Depth ||
          dut.g_output[1].u_output.count_q[v] != Depth ||
          dut.g_output[2].u_output.count_q[v] != Depth ||
          dut.g_output[3].u_output.count_q[v] != Depth ||
          dut.g_output[4].u_output.count_q[v] != Depth) begin
        fail($sformatf("%s: an output counter on vc %0d is not full", phase, v));
      end
    end
  endtask

  task automatic check_events(string phase, int want_collisions, int want_drops, int want_errors,
                              int base_collisions, int base_drops, int base_errors);
    if (collisions - base_collisions != want_collisions) begin
      fail($sformatf(
           "%s: %0d collision pulses, expected %0d",
           phase,
           collisions - base_collisions,
           want_collisions
           ));
    end
    if (drops - base_drops != want_drops) begin
      fail($sformatf("%s: %0d be_drop pulses, expected %0d", phase, drops - base_drops, want_drops
           ));
    end
    if (route_errors - base_errors != want_errors) begin
      fail(
          $sformatf(
          "%s: %0d route_error pulses, expected %0d", phase, route_errors - base_errors, want_errors
          ));
    end
  endtask

  // phases
  task automatic phase_random(int cycles);
    int c0, d0, e0;
    c0 = collisions;
    d0 = drops;
    e0 = route_errors;
    be_random = 1'b1;
    tt_rate = rand_range(3, 8);
    for (int o = 0; o < NumPorts; o++) pop_pct[o] = rand_range(20, 100);
    run(cycles);
    drain("random");
    check_events("random", 0, 0, 0, c0, d0, e0);
    check_credits("random");
    $display("random phase: tt flits %0d, be flits %0d checked", tt_checked, be_checked);
  endtask

  task automatic phase_collision();
    int c0;
    longint start;
    c0 = collisions;

    // two heads in one cycle: north beats east at the south output
    start = cyc + 1;
    queue_tt(PortNorth, PortSouth, 4, make_route(PortNorth, PortSouth), 1'b1);
    queue_tt(PortEast, PortSouth, 5, make_route(PortEast, PortSouth), 1'b0);
    run(12);
    if (collisions - c0 != 1 || last_collision != start + 2) begin
      fail($sformatf(
           "head collision: %0d pulses, last at %0d, expected one at %0d",
           collisions - c0,
           last_collision,
           start + 2
           ));
    end

    // a lower port head takes the output from a packet in progress
    c0 = collisions;
    start = cyc + 1;
    queue_tt(PortWest, PortEast, 6, make_route(PortWest, PortEast), 1'b0);
    for (int i = 0; i < 2; i++) begin
      expect_tt(PortEast, start + 2 + i, shifted(tt_queue[PortWest][i]));
    end
    tt_queue[PortNorth].push_back(FlitIdle);
    tt_queue[PortNorth].push_back(FlitIdle);
    queue_tt(PortNorth, PortEast, 4, make_route(PortNorth, PortEast), 1'b0);
    for (int i = 0; i < 4; i++) begin
      expect_tt(PortEast, start + 4 + i, shifted(tt_queue[PortNorth][2+i]));
    end
    run(14);
    if (collisions - c0 != 1 || last_collision != start + 4) begin
      fail($sformatf(
           "body collision: %0d pulses, last at %0d, expected one at %0d",
           collisions - c0,
           last_collision,
           start + 4
           ));
    end

    // a higher port head loses against a packet in progress
    c0 = collisions;
    start = cyc + 1;
    queue_tt(PortNorth, PortWest, 6, make_route(PortNorth, PortWest), 1'b1);
    tt_queue[PortSouth].push_back(FlitIdle);
    queue_tt(PortSouth, PortWest, 3, make_route(PortSouth, PortWest), 1'b0);
    run(14);
    if (collisions - c0 != 1 || last_collision != start + 3) begin
      fail($sformatf(
           "late head collision: %0d pulses, expected one at %0d", collisions - c0, start + 3));
    end

    // the loser's packet is gone, and the input works again
    queue_tt(PortEast, PortSouth, 3, make_route(PortEast, PortSouth), 1'b1);
    drain("collision");
    $display("collision phase done");
  endtask

  task automatic phase_truncation();
    longint start;
    int c0;
    c0 = collisions;

    // three flits, a gap, then two stray bodies
    start = cyc + 1;
    queue_tt(PortWest, PortEast, 6, make_route(PortWest, PortEast), 1'b0);
    for (int i = 0; i < 3; i++) expect_tt(PortEast, start + 2 + i, shifted(tt_queue[PortWest][i]));
    expect_tt(PortEast, start + 5, closing_tail(1'b1, 0));
    tt_queue[PortWest][3] = FlitIdle;
    run(12);

    // a new head closes the open packet on its old output
    start = cyc + 1;
    queue_tt(PortSouth, PortNorth, 5, make_route(PortSouth, PortNorth), 1'b0);
    for (int i = 0; i < 2; i++)
      expect_tt(PortNorth, start + 2 + i, shifted(tt_queue[PortSouth][i]));
    expect_tt(PortNorth, start + 4, closing_tail(1'b1, 0));
    void'(tt_queue[PortSouth].pop_back());
    void'(tt_queue[PortSouth].pop_back());
    void'(tt_queue[PortSouth].pop_back());
    queue_tt(PortSouth, PortWest, 3, make_route(PortSouth, PortWest), 1'b1);
    run(12);
    drain("truncation");
    check_events("truncation", 0, 0, 0, c0, drops, route_errors);
    $display("truncation phase done");
  endtask

  task automatic phase_route_error();
    int e0;
    int ce0;
    int x0;
    int cx0;
    BePacket pkt;
    e0  = route_errors;
    ce0 = corner_route_errors;
    x0  = discards;
    cx0 = corner_discards;

    // no eject code left after this router
    queue_tt(PortNorth, PortSouth, 3, {24'd0, 2'd0}, 1'b0);
    run(8);
    if (route_errors - e0 != 1 || last_route_error != cyc - 5) begin
      fail("tt head with an exhausted route did not raise one route error");
    end

    pkt = new_be(Local, 1, PortEast, 3, 1'b0);
    pkt.flits[0].data[RouteW-1:0] = {24'd0, 2'd1};
    start_be(Local, 1, pkt);
    run(12);
    if (route_errors - e0 != 2) fail("be head with an exhausted route did not raise a route error");
    if (discards - x0 != 3) begin
      fail($sformatf("%0d be flits counted as discarded, expected the packet's 3", discards - x0));
    end

    // the corner router: north and west leave the mesh
    corner_in_flit[Local] = make_flit(1'b1, 1'b1, 1'b0, 0, {38'd0, 24'd3, 2'd0});
    tick();
    corner_in_flit[Local] = make_flit(1'b1, 1'b0, 1'b1, 0, 64'd7);
    tick();
    corner_in_flit[Local] = make_flit(1'b0, 1'b1, 1'b1, 1, {38'd0, 24'd3, 2'd3});
    tick();
    corner_in_flit[Local] = FlitIdle;
    run(12);
    if (corner_route_errors - ce0 != 2) begin
      fail($sformatf("corner router raised %0d route errors, expected 2", corner_route_errors - ce0
           ));
    end
    if (!corner_in_credit[Local].empty[1]) fail("corner router kept the discarded be head");
    if (corner_discards - cx0 != 1) begin
      fail($sformatf(
           "corner router counted %0d discarded be flits, expected 1", corner_discards - cx0));
    end
    drain("route error");
    check_credits("route error");
    $display("route error phase done");
  endtask

  task automatic phase_full_drop();
    int d0;
    BePacket pkt;
    d0 = drops;

    // stall the east output: four flits leave, four fill the west input vc
    pop_pct[PortEast] = 0;
    start_be(PortWest, 0, new_be(PortWest, 0, PortEast, 2 * Depth, 1'b1));
    run(30);
    if (drv_credit[PortWest][0] != 0) fail("west vc 0 is not full");

    // one flit beyond the credits is dropped
    pkt = new_be(PortWest, 0, PortEast, 1, 1'b0);
    force_flit[PortWest] = pkt.flits[0];
    force_valid[PortWest] = 1'b1;
    run(4);
    if (drops - d0 != 1 || last_drop != cyc - 1) begin
      fail($sformatf("full vc: %0d be_drop pulses, expected one", drops - d0));
    end
    pop_pct[PortEast] = 100;
    drain("full drop");
    check_credits("full drop");
    $display("full vc drop phase done");
  endtask

  task automatic phase_lost_tail();
    BePacket pkt;
    int seen;
    drv_resync_ok = 1'b1;

    // the tail is lost on the link into the router: the next head closes the worm
    pkt = new_be(PortNorth, 1, PortSouth, 5, 1'b1);
    pkt.must_poison = 1'b1;
    pkt.lose_index = 4;
    start_be(PortNorth, 1, pkt);
    run(20);
    start_be(PortNorth, 1, new_be(PortNorth, 1, PortSouth, 3, 1'b1));
    drain("lost tail");

    // a flit lost behind the router: the output counter is short until the idle resync
    ds_lose_tail[PortEast][0] = 1'b1;
    start_be(PortWest, 0, new_be(PortWest, 0, PortEast, 4, 1'b1));
    seen = 0;
    while (ds_lose_tail[PortEast][0]) begin
      tick();
      if (++seen > 100) $fatal(1, "FAIL tb_router: lost tail never reached the output");
    end
    run(4);
    if (dut.g_output[PortEast].u_output.count_q[0] != Depth - 1) begin
      fail("lost flit did not show as a missing credit");
    end
    run(2 * CreditResyncIdle);
    if (dut.g_output[PortEast].u_output.count_q[0] != Depth)
      fail("idle resync did not restore the credit");

    // observable: a stalled downstream takes exactly vc_depth flits
    pop_pct[PortEast] = 0;
    start_be(PortWest, 0, new_be(PortWest, 0, PortEast, 2 * Depth, 1'b1));
    seen = ds_received[PortEast][0];
    run(40);
    if (ds_received[PortEast][0] - seen != Depth) begin
      fail($sformatf(
           "after resync %0d flits went out on a stalled vc, expected %0d",
           ds_received[PortEast][0] - seen,
           Depth
           ));
    end
    pop_pct[PortEast] = 100;
    drain("lost flit");
    check_credits("lost flit");
    drv_resync_ok = 1'b0;
    $display("lost flit phase done");
  endtask

  // every credit of a VC lost in mid-worm: the owned output must restore them once idle
  task automatic phase_lost_credits_mid_worm();
    int seen;
    int waited;
    drv_resync_ok = 1'b1;
    ds_lose_body[PortSouth][1] = Depth;
    seen = ds_received[PortSouth][1];
    start_be(PortNorth, 1, new_be(PortNorth, 1, PortSouth, 3 * Depth, 1'b1));
    waited = 0;
    while (ds_lose_body[PortSouth][1] != 0) begin
      tick();
      if (++waited > 200) $fatal(1, "FAIL tb_router: mid-worm flits never reached the output");
    end
    drain("lost credits mid-worm");
    if (ds_received[PortSouth][1] - seen != 3 * Depth - Depth) begin
      fail($sformatf(
           "worm with %0d flits lost in mid-worm delivered %0d flits, expected %0d",
           Depth,
           ds_received[PortSouth][1] - seen,
           3 * Depth - Depth
           ));
    end
    check_credits("lost credits mid-worm");
    drv_resync_ok = 1'b0;
    $display("lost credits mid-worm phase done");
  endtask

  task automatic phase_timeout();
    BePacket pkt;
    ppn_flit_t late_tail;
    longint last_sent;
    drv_resync_ok = 1'b1;

    pkt = new_be(PortSouth, 0, PortNorth, 6, 1'b1);
    pkt.must_poison = 1'b1;
    late_tail = pkt.flits[5];
    pkt.flits = pkt.flits[0:2];
    start_be(PortSouth, 0, pkt);
    run(3);
    if (drv_pkt[PortSouth][0] != null) fail("open worm was not sent");
    last_sent = cyc;
    poison_cyc[PortNorth][0] = 0;
    run(BeWormTimeout + 20);
    if (poison_cyc[PortNorth][0] < last_sent + 2 + BeWormTimeout ||
        poison_cyc[PortNorth][0] > last_sent + 2 + BeWormTimeout + 4) begin
      fail($sformatf(
           "worm timeout tail at cycle %0d, last flit sent at %0d",
           poison_cyc[PortNorth][0],
           last_sent
           ));
    end

    // the late tail is discarded and credited
    force_flit[PortSouth]   = late_tail;
    force_valid[PortSouth]  = 1'b1;
    force_credit[PortSouth] = 1'b1;
    run(10);
    start_be(PortSouth, 0, new_be(PortSouth, 0, PortNorth, 4, 1'b1));
    drain("timeout");
    check_credits("timeout");
    drv_resync_ok = 1'b0;
    $display("worm timeout phase done");
  endtask

  task automatic phase_fence_out();
    int received;
    int c0, d0, e0, x0;
    c0 = collisions;
    d0 = drops;
    e0 = route_errors;
    x0 = discards;
    fence_out[PortSouth] = 1'b1;
    pop_pct[PortSouth] = 0;
    received = ds_received[PortSouth][0] + ds_received[PortSouth][1];

    // traffic to the fenced output is discarded, and every credit comes back
    for (int k = 0; k < 3; k++) begin
      start_be(PortNorth, 0, new_be(PortNorth, 0, PortSouth, 8, 1'b0));
      start_be(PortNorth, 1, new_be(PortNorth, 1, PortSouth, 5, 1'b0));
      start_be(PortEast, 1, new_be(PortEast, 1, PortSouth, 10, 1'b0));
      start_be(PortWest, 0, new_be(PortWest, 0, PortEast, 7, 1'b1));
      queue_tt(PortLocal, PortSouth, 6, make_route(PortLocal, PortSouth), 1'b0);
      while (!quiet()) tick();
    end
    run(20);
    if (ds_received[PortSouth][0] + ds_received[PortSouth][1] != received) begin
      fail("fenced output sent flits");
    end
    check_credits("fenced output");
    check_events("fenced output", 0, 0, 0, c0, d0, e0);
    // three rounds of packets of 8, 5 and 10 flits toward the fenced output
    if (discards - x0 != 3 * (8 + 5 + 10)) begin
      fail($sformatf(
           "%0d be flits counted as discarded at the fenced output, expected %0d",
           discards - x0,
           3 * (8 + 5 + 10)
           ));
    end
    fence_out[PortSouth] = 1'b0;
    pop_pct[PortSouth]   = 100;
    start_be(PortNorth, 0, new_be(PortNorth, 0, PortSouth, 4, 1'b1));
    drain("fenced output");
    check_credits("after fenced output");
    $display("fenced output phase done");
  endtask

  task automatic phase_fence_in();
    BePacket pkt;
    longint start;
    int sent_tt;
    // an open be worm and an open tt packet at the east input
    pkt = new_be(PortEast, 1, PortWest, 8, 1'b1);
    pkt.must_poison = 1'b1;
    start_be(PortEast, 1, pkt);
    run(3);
    drv_hold[PortEast][1] = 1'b1;
    run(10);

    start   = cyc + 1;
    sent_tt = 3;
    queue_tt(PortEast, PortNorth, 8, make_route(PortEast, PortNorth), 1'b0);
    for (int i = 0; i < sent_tt; i++)
      expect_tt(PortNorth, start + 2 + i, shifted(tt_queue[PortEast][i]));
    expect_tt(PortNorth, start + 2 + sent_tt, closing_tail(1'b1, 0));
    run(sent_tt + 1);
    fence_in[PortEast] = 1'b1;
    run(6);

    // flits on a fenced link are ignored, and so are their credits
    drv_pkt[PortEast][1]  = null;
    drv_hold[PortEast][1] = 1'b0;
    start_be(PortEast, 0, new_be(PortEast, 0, PortSouth, 3, 1'b0));
    run(20);
    if (drv_credit[PortEast][0] != Depth - 3) fail("fenced input returned credits");
    fence_in[PortEast] = 1'b0;
    drv_resync_ok = 1'b1;
    run(3 * CreditResyncIdle);
    start_be(PortEast, 0, new_be(PortEast, 0, PortSouth, 5, 1'b1));
    start_be(PortEast, 1, new_be(PortEast, 1, PortWest, 5, 1'b1));
    drain("fenced input");
    check_credits("fenced input");
    drv_resync_ok = 1'b0;
    $display("fenced input phase done");
  endtask

  // a reset in mid-traffic clears the router and every neighbor model alike
  function automatic void clear_models();
    for (int p = 0; p < NumPorts; p++) begin
      tt_queue[p].delete();
      tt_expect[p].delete();
      in_flit[p] = FlitIdle;
      out_credit[p] = '{credit: '0, empty: '1};
      force_valid[p] = 1'b0;
      force_credit[p] = 1'b0;
      for (int i = 0; i < 64; i++) reserved[p][i] = 1'b0;
      for (int v = 0; v < NumVc; v++) begin
        drv_pkt[p][v] = null;
        drv_credit[p][v] = Depth;
        drv_idle[p][v] = 0;
        drv_hold[p][v] = 1'b0;
        ds_count[p][v] = 0;
        ds_lose_tail[p][v] = 1'b0;
        be_current[p][v] = null;
        for (int o = 0; o < NumPorts; o++) be_expect[p][v][o].delete();
      end
    end
  endfunction

  task automatic phase_reset();
    int c0, d0, e0;
    be_random = 1'b1;
    tt_rate   = rand_range(3, 8);
    for (int o = 0; o < NumPorts; o++) pop_pct[o] = rand_range(20, 100);
    run(rand_range(500, 1500));

    be_random = 1'b0;
    tt_rate = 0;
    rst_n = 1'b0;
    clear_models();
    for (int i = 0; i < 3; i++) begin
      // traffic starts in the first cycle after reset
      if (i == 2) begin
        be_random = 1'b1;
        tt_rate   = rand_range(3, 8);
      end
      tick();
      for (int p = 0; p < NumPorts; p++) begin
        if (out_flit[p].valid || in_credit[p] != '{credit: '0, empty: '1}) begin
          fail($sformatf("port %0d not idle in reset", p));
        end
      end
    end
    rst_n = 1'b1;
    c0 = collisions;
    d0 = drops;
    e0 = route_errors;
    run(2000);
    drain("reset");
    check_events("reset", 0, 0, 0, c0, d0, e0);
    check_credits("reset");
    $display("reset phase done");
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_router SEED=%0d", seed);

    cyc = 0;
    errors = 0;
    be_seq = 0;
    fence_in = '0;
    fence_out = '0;
    be_random = 1'b0;
    tt_rate = 0;
    drv_resync_ok = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      in_flit[p] = FlitIdle;
      out_credit[p] = '{credit: '0, empty: '1};
      corner_in_flit[p] = FlitIdle;
      corner_out_credit[p] = '{credit: '0, empty: '1};
      force_valid[p] = 1'b0;
      force_credit[p] = 1'b0;
      pop_pct[p] = 100;
      for (int v = 0; v < NumVc; v++) begin
        drv_pkt[p][v] = null;
        drv_credit[p][v] = Depth;
        drv_idle[p][v] = 0;
        drv_hold[p][v] = 1'b0;
        ds_count[p][v] = 0;
        ds_lose_tail[p][v] = 1'b0;
        ds_lose_body[p][v] = 0;
        ds_received[p][v] = 0;
        be_current[p][v] = null;
      end
      for (int i = 0; i < 64; i++) reserved[p][i] = 1'b0;
    end

    repeat (rand_range(2, 6)) @(negedge clk);
    rst_n = 1'b1;

    phase_random(20000);
    phase_collision();
    phase_truncation();
    phase_route_error();
    phase_full_drop();
    phase_lost_tail();
    phase_lost_credits_mid_worm();
    phase_timeout();
    phase_fence_out();
    phase_fence_in();
    phase_reset();
    phase_random(20000);

    if (errors != 0) begin
      $fatal(1, "FAIL tb_router: %0d errors", errors);
    end
    $display("tt flits %0d, be flits %0d, poisoned be packets %0d", tt_checked, be_checked,
             be_poisoned);
    $display("PASS tb_router");
    $finish;
  end

endmodule
