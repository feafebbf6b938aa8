module ppn_formal_router
  import ppn_pkg::*;
#(
    parameter  int unsigned VcDepth   = PpnFormalCfg.vc_depth,
    localparam int unsigned CountW    = $clog2(VcDepth + 1),
    localparam int unsigned IndexW    = (VcDepth > 1) ? $clog2(VcDepth) : 1,
    localparam int unsigned SeqW      = 3,
    localparam int unsigned PortSelW  = $clog2(NumPorts),
    localparam int unsigned GapLimit  = 4,
    localparam int unsigned GapW      = $clog2(GapLimit + 1),
    localparam int unsigned WaitLimit = NumPorts * NumVc,
    localparam int unsigned WaitW     = $clog2(WaitLimit + 1)
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic [NumPorts-1:0]                  send_i,
    input logic [NumPorts-1:0]                  tt_i,
    input logic [NumPorts-1:0]                  head_i,
    input logic [NumPorts-1:0]                  tail_i,
    input logic [NumPorts-1:0]                  vc_i,
    input logic [NumPorts-1:0][3:0]             route_i,
    input logic [NumPorts-1:0][NumVc-1:0]       release_i
);

  // the centre of a 3x3 mesh, so every port leads to a neighbour
  localparam ppn_cfg_t Cfg = '{
      mesh_x: 3,
      mesh_y: 3,
      mgr_tile_a: PpnFormalCfg.mgr_tile_a,
      mgr_tile_b: PpnFormalCfg.mgr_tile_b,
      time_master: PpnFormalCfg.time_master,
      vc_depth: VcDepth,
      bank_entries: PpnFormalCfg.bank_entries,
      guard_windows: PpnFormalCfg.guard_windows,
      be_send_flits: PpnFormalCfg.be_send_flits,
      be_recv_flits: PpnFormalCfg.be_recv_flits,
      afifo_depth: PpnFormalCfg.afifo_depth,
      guard_cut_cycles: PpnFormalCfg.guard_cut_cycles,
      be_stall_limit: PpnFormalCfg.be_stall_limit,
      sync_spacing: PpnFormalCfg.sync_spacing,
      start_lead: PpnFormalCfg.start_lead
  };
  localparam int unsigned RouterId = 4;
  localparam logic [CountW-1:0] FullCount = CountW'(VcDepth);

  // marks carried in the data word: sequence number, source port and expected output
  localparam int unsigned SeqLsb = DataW - SeqW;
  localparam int unsigned SourceLsb = RouteW + 4;
  localparam int unsigned ExpectLsb = RouteW;

  // turns relative to the heading after entering through a port
  localparam logic [PortSelW-1:0] HeadingOf[4] = '{3'd2, 3'd3, 3'd0, 3'd1};
  localparam logic [PortSelW-1:0] LeftOf[4] = '{3'd3, 3'd0, 3'd1, 3'd2};
  localparam logic [PortSelW-1:0] RightOf[4] = '{3'd1, 3'd2, 3'd3, 3'd0};

  function automatic logic [PortSelW-1:0] expected_port(int unsigned port, logic [1:0] code);
    logic [PortSelW-1:0] heading;
    if (port == int'(PortLocal)) begin
      return PortSelW'(code);
    end
    heading = HeadingOf[port];
    unique case (code)
      2'd0: return heading;
      2'd1: return LeftOf[heading[1:0]];
      2'd2: return RightOf[heading[1:0]];
      default: return PortSelW'(PortLocal);
    endcase
  endfunction

  ppn_flit_t   in_flit   [NumPorts];
  ppn_credit_t in_credit [NumPorts];
  ppn_flit_t   out_flit  [NumPorts];
  ppn_credit_t out_credit[NumPorts];
  logic        collision;
  logic [DropCountW-1:0] be_drops;
  logic        route_error;

  ppn_router #(
      .Cfg     (Cfg),
      .RouterId(RouterId)
  ) u_router (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_flit_i    (in_flit),
      .in_credit_o  (in_credit),
      .out_flit_o   (out_flit),
      .out_credit_i (out_credit),
      .fence_in_i   ('0),
      .fence_out_i  ('0),
      .collision_o  (collision),
      .be_drops_o   (be_drops),
      .route_error_o(route_error)
  );

  logic unused_collision;
  assign unused_collision = collision;

  // upstream senders
  logic [NumPorts-1:0][NumVc-1:0][CountW-1:0] credit_q;
  logic [NumPorts-1:0][NumVc-1:0]             open_q;
  logic [NumPorts-1:0][NumVc-1:0][SeqW-1:0]   seq_q;
  logic [NumPorts-1:0][NumVc-1:0][GapW-1:0]   gap_q;
  logic [NumPorts-1:0]                        tt_open_q;
  logic [NumPorts-1:0][NumVc-1:0]             be_send;
  logic [NumPorts-1:0]                        tt_send;
  logic [NumPorts-1:0][PortSelW-1:0]          expect_port;
  logic [NumPorts-1:0]                        route_legal;

  for (genvar p = 0; p < NumPorts; p++) begin : g_sender
    logic [SeqW-1:0] seq;

    assign tt_send[p] = send_i[p] && tt_i[p];
    assign expect_port[p] = expected_port(p, route_i[p][1:0]);
    assign route_legal[p] = (expect_port[p] == PortSelW'(PortLocal)) ? route_i[p][3:2] == '0 :
        route_i[p][3:2] != '0;
    assign seq = head_i[p] ? '0 : seq_q[p][vc_i[p]];

    for (genvar v = 0; v < NumVc; v++) begin : g_vc
      assign be_send[p][v] = send_i[p] && !tt_i[p] && vc_i[p] == 1'(v);
    end

    always_comb begin
      in_flit[p] = FlitIdle;
      if (send_i[p]) begin
        in_flit[p].valid = 1'b1;
        in_flit[p].cls   = tt_i[p] ? ClassTt : ClassBe;
        in_flit[p].head  = head_i[p];
        in_flit[p].tail  = tail_i[p];
        in_flit[p].vc    = tt_i[p] ? 1'b0 : vc_i[p];
        if (head_i[p]) begin
          in_flit[p].data[3:0] = route_i[p];
          in_flit[p].data[ExpectLsb+:PortSelW] = expect_port[p];
        end
        if (!tt_i[p]) begin
          in_flit[p].data[SourceLsb+:PortSelW] = PortSelW'(p);
          in_flit[p].data[SeqLsb+:SeqW] = seq;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int v = 0; v < NumVc; v++) begin
          credit_q[p][v] <= FullCount;
          seq_q[p][v]    <= '0;
          gap_q[p][v]    <= '0;
        end
        open_q[p]    <= '0;
        tt_open_q[p] <= 1'b0;
      end else begin
        for (int v = 0; v < NumVc; v++) begin
          credit_q[p][v] <= credit_q[p][v] - CountW'(be_send[p][v]) +
              CountW'(in_credit[p].credit[v]);
          if (be_send[p][v]) begin
            open_q[p][v] <= !tail_i[p];
            seq_q[p][v]  <= seq + 1'b1;
          end
          // an open worm whose input buffer is drained must be fed within GapLimit cycles
          if (be_send[p][v] || !open_q[p][v] || credit_q[p][v] != FullCount) begin
            gap_q[p][v] <= '0;
          end else if (gap_q[p][v] != GapW'(GapLimit)) begin
            gap_q[p][v] <= gap_q[p][v] + 1'b1;
          end
        end
        tt_open_q[p] <= tt_send[p] && !tail_i[p];
      end
    end
  end

  // downstream buffers, each with the input stage and credit return of a router input
  logic [NumPorts-1:0][NumVc-1:0]             sink_stage_q;
  logic [NumPorts-1:0][NumVc-1:0][CountW-1:0] sink_held_q;
  logic [NumPorts-1:0][NumVc-1:0]             sink_pop;
  logic [NumPorts-1:0][NumVc-1:0]             sink_overflow;
  ppn_credit_t                                sink_credit_q[NumPorts];

  for (genvar o = 0; o < NumPorts; o++) begin : g_sink
    logic [NumVc-1:0][CountW-1:0] held_next;

    assign out_credit[o] = sink_credit_q[o];

    always_comb begin
      for (int v = 0; v < NumVc; v++) begin
        sink_pop[o][v] = release_i[o][v] && sink_held_q[o][v] != '0;
        sink_overflow[o][v] = sink_stage_q[o][v] && sink_held_q[o][v] == FullCount;
        held_next[v] = sink_held_q[o][v] - CountW'(sink_pop[o][v]) +
            CountW'(sink_stage_q[o][v] && !sink_overflow[o][v]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sink_stage_q[o]  <= '0;
        sink_held_q[o]   <= '0;
        sink_credit_q[o] <= '{credit: '0, empty: '1};
      end else begin
        sink_held_q[o] <= held_next;
        for (int v = 0; v < NumVc; v++) begin
          sink_stage_q[o][v] <= out_flit[o].valid && out_flit[o].cls == ClassBe &&
              out_flit[o].vc == 1'(v);
          sink_credit_q[o].credit[v] <= sink_pop[o][v];
          sink_credit_q[o].empty[v]  <= held_next[v] == '0;
        end
      end
    end
  end

  // worms seen on each output vc
  logic [NumPorts-1:0][NumVc-1:0]               mon_open_q;
  logic [NumPorts-1:0][NumVc-1:0][SeqW-1:0]     mon_seq_q;
  logic [NumPorts-1:0][NumVc-1:0][PortSelW-1:0] mon_source_q;
  logic [NumPorts-1:0][NumVc-1:0]               mon_flit;
  logic [NumPorts-1:0][SeqW-1:0]                out_seq;
  logic [NumPorts-1:0][PortSelW-1:0]            out_source;
  logic [NumPorts-1:0][PortSelW-1:0]            out_expect;

  for (genvar o = 0; o < NumPorts; o++) begin : g_monitor
    assign out_seq[o]    = out_flit[o].data[SeqLsb+:SeqW];
    assign out_source[o] = out_flit[o].data[SourceLsb+:PortSelW];
    assign out_expect[o] = out_flit[o].data[ExpectLsb+:PortSelW];

    for (genvar v = 0; v < NumVc; v++) begin : g_vc
      assign mon_flit[o][v] = out_flit[o].valid && out_flit[o].cls == ClassBe &&
          out_flit[o].vc == 1'(v);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          mon_open_q[o][v]   <= 1'b0;
          mon_seq_q[o][v]    <= '0;
          mon_source_q[o][v] <= '0;
        end else if (mon_flit[o][v]) begin
          mon_open_q[o][v] <= !out_flit[o].tail;
          mon_seq_q[o][v]  <= out_seq[o] + 1'b1;
          if (out_flit[o].head) begin
            mon_source_q[o][v] <= out_source[o];
          end
        end
      end
    end
  end

  // router state read by the properties
  logic [NumPorts-1:0][NumVc-1:0][CountW-1:0]   in_count;
  logic [NumPorts-1:0][NumVc-1:0]               in_stage;
  logic [NumPorts-1:0][NumVc-1:0]               route_valid;
  logic [NumPorts-1:0][NumVc-1:0][PortSelW-1:0] route_port;
  logic [NumPorts-1:0][NumVc-1:0][CountW-1:0]   out_count;
  logic [NumPorts-1:0][NumVc-1:0]               out_overflow;
  logic [NumPorts-1:0][NumVc-1:0]               out_credit_q;
  logic [NumPorts-1:0][NumVc-1:0]               out_empty_q;
  logic [NumPorts-1:0][NumVc-1:0][3:0]          out_idle;
  logic [NumPorts-1:0][NumVc-1:0]               out_busy;
  logic [NumPorts-1:0][NumVc-1:0]               switch_ready;
  logic [NumPorts-1:0][NumVc-1:0][IndexW-1:0]   read_ptr;
  logic [NumPorts-1:0][NumVc-1:0][IndexW-1:0]   write_ptr;
  logic [NumPorts-1:0][NumVc-1:0][VcDepth-1:0]  entry_be;
  ppn_flit_t                                    entry_flit[NumPorts][NumVc][VcDepth];
  logic [NumPorts-1:0][NumVc-1:0][VcDepth-1:0][PortSelW-1:0] entry_port;
  logic [NumPorts-1:0][NumVc-1:0][VcDepth-1:0]  entry_route_ok;
  ppn_flit_t                                    stage_flit[NumPorts];
  logic [NumPorts-1:0][PortSelW-1:0]            stage_dir;
  logic [NumPorts-1:0]                          stage_route_ok;
  logic [NumPorts-1:0][NumVc-1:0]               in_open;
  logic [NumPorts-1:0][NumVc-1:0]               in_close_tail;
  logic [NumPorts-1:0][NumVc-1:0][7:0]          in_idle;
  logic [NumPorts-1:0][NumVc-1:0]               switch_grant;

  for (genvar p = 0; p < NumPorts; p++) begin : g_probe
    ppn_flit_t stage;
    assign stage = u_router.g_input[p].u_input.stage_q;
    assign stage_flit[p] = stage;
    assign stage_dir[p] = u_router.g_input[p].u_input.dir;
    assign stage_route_ok[p] = u_router.g_input[p].u_input.route_ok;

    for (genvar v = 0; v < NumVc; v++) begin : g_vc
      assign in_count[p][v]     = u_router.g_input[p].u_input.count_q[v];
      assign in_stage[p][v]     = stage.valid && stage.cls == ClassBe && stage.vc == 1'(v);
      assign route_valid[p][v]  = u_router.g_input[p].u_input.route_valid_q[v];
      assign route_port[p][v]   = u_router.g_input[p].u_input.route_port_q[v];
      assign out_count[p][v]    = u_router.g_output[p].u_output.count_q[v];
      assign out_overflow[p][v] = u_router.g_output[p].u_output.overflow[v];
      assign out_credit_q[p][v] = u_router.g_output[p].u_output.credit_q.credit[v];
      assign out_empty_q[p][v]  = u_router.g_output[p].u_output.credit_q.empty[v];
      assign out_idle[p][v]     = 4'(u_router.g_output[p].u_output.idle_q[v]);
      assign out_busy[p][v]     = u_router.u_alloc.busy_q[p][v];
      assign switch_ready[p][v] = u_router.u_alloc.sa_eligible[p][v];
      assign switch_grant[p][v] = u_router.sa_grant[p][v];
      assign read_ptr[p][v]     = u_router.g_input[p].u_input.read_ptr_q[v];
      assign write_ptr[p][v]    = u_router.g_input[p].u_input.write_ptr_q[v];

      assign in_open[p][v]       = u_router.g_input[p].u_input.open_q[v];
      assign in_close_tail[p][v] = u_router.g_input[p].u_input.close_tail_q[v];
      assign in_idle[p][v]       = 8'(u_router.g_input[p].u_input.idle_q[v]);

      for (genvar e = 0; e < VcDepth; e++) begin : g_entry
        assign entry_flit[p][v][e]     = u_router.g_input[p].u_input.buffer_q[v][e].flit;
        assign entry_port[p][v][e]     = u_router.g_input[p].u_input.buffer_q[v][e].port;
        assign entry_route_ok[p][v][e] = u_router.g_input[p].u_input.buffer_q[v][e].route_ok;
        assign entry_be[p][v][e]       = entry_flit[p][v][e].valid &&
            entry_flit[p][v][e].cls == ClassBe;
      end
    end
  end

  // flits held between each input and its upstream sender, and between each output and its sink
  logic [NumPorts-1:0][NumVc-1:0][CountW:0] upstream_sum;
  logic [NumPorts-1:0][NumVc-1:0][CountW:0] downstream_sum;
  logic [NumPorts-1:0][NumVc-1:0][NumPorts-1:0] owner;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVc; v++) begin
        upstream_sum[p][v] = (CountW + 1)'(credit_q[p][v]) + (CountW + 1)'(in_stage[p][v]) +
            (CountW + 1)'(in_count[p][v]) + (CountW + 1)'(in_credit[p].credit[v]);
        downstream_sum[p][v] = (CountW + 1)'(out_count[p][v]) + (CountW + 1)'(mon_flit[p][v]) +
            (CountW + 1)'(sink_stage_q[p][v]) + (CountW + 1)'(sink_held_q[p][v]) +
            (CountW + 1)'(sink_credit_q[p].credit[v]) + (CountW + 1)'(out_credit_q[p][v]);
        // inputs holding each output vc
        for (int q = 0; q < NumPorts; q++) begin
          owner[p][v][q] = route_valid[q][v] && route_port[q][v] == PortSelW'(p);
        end
      end
    end
  end

  // cycles a vc with its route and credit waits for the switch while no tt flit is switched
  logic [NumPorts-1:0][NumVc-1:0][WaitW-1:0] wait_q;
  logic                                       tt_busy;

  assign tt_busy = u_router.tt_use != '0;

  for (genvar p = 0; p < NumPorts; p++) begin : g_wait
    for (genvar v = 0; v < NumVc; v++) begin : g_vc
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wait_q[p][v] <= '0;
        end else if (!switch_ready[p][v] || switch_grant[p][v] || tt_busy) begin
          wait_q[p][v] <= '0;
        end else if (wait_q[p][v] != WaitW'(WaitLimit)) begin
          wait_q[p][v] <= wait_q[p][v] + 1'b1;
        end
      end
    end
  end

  // checks shared by the proofs and the simulation, one bit per port and vc
  logic [NumPorts-1:0][NumVc-1:0] ok_sink;
  logic [NumPorts-1:0][NumVc-1:0] ok_range;
  logic [NumPorts-1:0][NumVc-1:0] ok_pointers;
  logic [NumPorts-1:0][NumVc-1:0] ok_upstream;
  logic [NumPorts-1:0][NumVc-1:0] ok_downstream;
  logic [NumPorts-1:0][NumVc-1:0] ok_owner;
  logic [NumPorts-1:0][NumVc-1:0] ok_flight;
  logic [NumPorts-1:0][NumVc-1:0] ok_worm;
  logic [NumPorts-1:0][NumVc-1:0] ok_chain;
  logic [NumPorts-1:0][NumVc-1:0] ok_progress;
  logic                           ok_drops;
  logic                           ok_routes;

  assign ok_drops  = be_drops == '0;
  assign ok_routes = !route_error;

  // link: credits and buffers, no flit lost at either end, one owner per output vc
  always_comb begin
    for (int o = 0; o < NumPorts; o++) begin
      for (int v = 0; v < NumVc; v++) begin
        ok_sink[o][v] = !sink_overflow[o][v];
        ok_range[o][v] = credit_q[o][v] <= FullCount && out_count[o][v] <= FullCount &&
            in_count[o][v] <= FullCount && !out_overflow[o][v];
        ok_upstream[o][v] = upstream_sum[o][v] == (CountW + 1)'(VcDepth);
        ok_downstream[o][v] = downstream_sum[o][v] == (CountW + 1)'(VcDepth);
        ok_owner[o][v] = (owner[o][v] & (owner[o][v] - 1'b1)) == '0 &&
            out_busy[o][v] == (owner[o][v] != '0);

        // the entries between the pointers hold be flits
        ok_pointers[o][v] = IndexW'(read_ptr[o][v] + in_count[o][v]) == write_ptr[o][v];
        for (int e = 0; e < VcDepth; e++) begin
          if (CountW'(IndexW'(e - read_ptr[o][v])) < in_count[o][v] && !entry_be[o][v][e]) begin
            ok_pointers[o][v] = 1'b0;
          end
        end

        // the sink's empty level and the output's idle count agree with the flits in flight
        ok_flight[o][v] = sink_credit_q[o].empty[v] == (sink_held_q[o][v] == '0) &&
            (!mon_flit[o][v] || out_idle[o][v] == '0) &&
            (!sink_stage_q[o][v] || out_idle[o][v] <= 4'd1) &&
            (!(out_empty_q[o][v] && out_idle[o][v] >= 4'd3) ||
             (sink_held_q[o][v] == '0 && !sink_credit_q[o].credit[v]));
      end
    end
  end

  // worm: whole, in order and on its route at every output vc
  always_comb begin
    for (int o = 0; o < NumPorts; o++) begin
      for (int v = 0; v < NumVc; v++) begin
        ok_worm[o][v] = 1'b1;
        if (mon_flit[o][v]) begin
          if (out_flit[o].poison || out_flit[o].head == mon_open_q[o][v]) begin
            ok_worm[o][v] = 1'b0;
          end
          if (out_flit[o].head && (out_seq[o] != '0 || out_expect[o] != PortSelW'(o))) begin
            ok_worm[o][v] = 1'b0;
          end
          if (!out_flit[o].head &&
              (out_seq[o] != mon_seq_q[o][v] || out_source[o] != mon_source_q[o][v])) begin
            ok_worm[o][v] = 1'b0;
          end
        end
        ok_progress[o][v] = wait_q[o][v] != WaitW'(WaitLimit);
      end
    end
  end

  // every worm in flight forms one chain from its sender through the stage, the buffer and the
  // output register to the output monitor; this makes the worm proof inductive
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVc; v++) begin
        logic                stage_here;
        logic                route_held;
        logic                head_waits;
        logic [PortSelW-1:0] held_port;
        logic                out_here;
        logic [SeqW-1:0]     out_next;
        logic [SeqW-1:0]     chain_next;
        logic [IndexW-1:0]   index;
        ppn_flit_t           first;
        ppn_flit_t           last;
        ppn_flit_t           entry;
        ppn_flit_t           previous;
        logic                ok;

        stage_here = in_stage[p][v];
        route_held = route_valid[p][v];
        held_port  = route_port[p][v];
        first      = entry_flit[p][v][read_ptr[p][v]];
        last       = entry_flit[p][v][IndexW'(write_ptr[p][v] - 1'b1)];
        head_waits = route_held && in_count[p][v] != '0 && first.head;
        out_here   = held_port <= PortSelW'(PortLocal) && mon_flit[held_port][v];
        out_next   = out_here ? out_seq[held_port] + 1'b1 : mon_seq_q[held_port][v];
        ok         = 1'b1;

        // stage
        if (stage_flit[p].valid && stage_flit[p].head && !stage_route_ok[p]) begin
          ok = 1'b0;
        end
        if (stage_here) begin
          ok &= !stage_flit[p].poison;
          ok &= stage_flit[p].data[SourceLsb+:PortSelW] == PortSelW'(p);
          ok &= stage_flit[p].head == !in_open[p][v];
          if (stage_flit[p].head) begin
            ok &= stage_flit[p].data[SeqLsb+:SeqW] == '0;
            ok &= stage_dir[p] == stage_flit[p].data[ExpectLsb+:PortSelW];
          end else if (in_count[p][v] != '0) begin
            ok &= stage_flit[p].data[SeqLsb+:SeqW] == last.data[SeqLsb+:SeqW] + 1'b1;
          end else begin
            ok &= stage_flit[p].data[SeqLsb+:SeqW] == out_next;
          end
        end

        // buffer entries in order
        for (int k = 0; k < VcDepth; k++) begin
          if (CountW'(k) < in_count[p][v]) begin
            index    = IndexW'(read_ptr[p][v] + k);
            entry    = entry_flit[p][v][index];
            previous = entry_flit[p][v][IndexW'(index - 1'b1)];
            ok &= !entry.poison;
            ok &= entry.data[SourceLsb+:PortSelW] == PortSelW'(p);
            if (entry.head) begin
              ok &= entry.data[SeqLsb+:SeqW] == '0;
              ok &= entry_route_ok[p][v][index];
              ok &= entry_port[p][v][index] <= PortSelW'(PortLocal);
              ok &= entry_port[p][v][index] == entry.data[ExpectLsb+:PortSelW];
            end
            if (k != 0) begin
              ok &= entry.head == previous.tail;
              if (!entry.head) begin
                ok &= entry.data[SeqLsb+:SeqW] == previous.data[SeqLsb+:SeqW] + 1'b1;
              end
            end
          end
        end

        // worm state at the input and at the sender
        ok &= !in_close_tail[p][v];
        if (in_count[p][v] != '0) begin
          ok &= in_open[p][v] == !last.tail;
          ok &= route_held || first.head;
        end else begin
          ok &= in_open[p][v] == route_held;
        end
        if (stage_here) begin
          ok &= open_q[p][v] == !stage_flit[p].tail;
        end else begin
          ok &= open_q[p][v] == in_open[p][v];
          ok &= in_idle[p][v] <= 8'(gap_q[p][v]) + 8'd2;
        end
        chain_next = stage_here ? stage_flit[p].data[SeqLsb+:SeqW] + 1'b1 :
            in_count[p][v] != '0 ? last.data[SeqLsb+:SeqW] + 1'b1 : out_next;
        if (open_q[p][v]) begin
          ok &= seq_q[p][v] == chain_next;
        end
        if (in_credit[p].credit[v]) begin
          ok &= in_idle[p][v] == '0;
        end

        // the output vc held by this input
        if (route_held) begin
          ok &= held_port <= PortSelW'(PortLocal);
          if (out_here) begin
            ok &= out_source[held_port] == PortSelW'(p);
          end
          if (head_waits) begin
            ok &= held_port == entry_port[p][v][read_ptr[p][v]];
            ok &= !out_here && !mon_open_q[held_port][v];
          end else begin
            ok &= out_here ? !out_flit[held_port].tail : mon_open_q[held_port][v];
            if (!out_here) begin
              ok &= mon_source_q[held_port][v] == PortSelW'(p);
            end
            if (in_count[p][v] != '0) begin
              ok &= first.data[SeqLsb+:SeqW] == out_next;
            end
          end
        end

        // an output vc without an owner has its last worm closed
        if (!out_busy[p][v]) begin
          ok &= mon_flit[p][v] ? out_flit[p].tail : !mon_open_q[p][v];
        end
        ok_chain[p][v] = ok;
      end
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // legal senders
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      if (send_i[p] && head_i[p]) begin
        assume (route_legal[p]);
      end
      if (tt_open_q[p]) begin
        assume (tt_send[p] && !head_i[p]);
      end else if (tt_send[p]) begin
        assume (head_i[p]);
      end
      for (int v = 0; v < NumVc; v++) begin
        if (be_send[p][v]) begin
          assume (credit_q[p][v] != '0);
          assume (head_i[p] == !open_q[p][v]);
        end
        assume (gap_q[p][v] < GapW'(GapLimit));
      end
    end
  end

  // the link proof takes the link checks, the worm proof adds the worm checks and the chain,
  // the progress proof takes the progress check alone, and bmc takes all but the chain
  always_comb begin
    if (rst_ni && started_q) begin
`ifndef PROVE_PROGRESS
      assert (ok_drops);
`ifndef PROVE_LINK
      assert (ok_routes);
`endif
      for (int p = 0; p < NumPorts; p++) begin
        for (int v = 0; v < NumVc; v++) begin
          assert (ok_sink[p][v]);
          assert (ok_range[p][v]);
          assert (ok_pointers[p][v]);
          assert (ok_upstream[p][v]);
          assert (ok_downstream[p][v]);
          assert (ok_owner[p][v]);
          assert (ok_flight[p][v]);
`ifndef PROVE_LINK
          assert (ok_worm[p][v]);
`endif
`ifdef PROVE_WORM
          assert (ok_chain[p][v]);
`endif
        end
      end
`endif
`ifndef PROVE_LINK
`ifndef PROVE_WORM
      for (int p = 0; p < NumPorts; p++) begin
        for (int v = 0; v < NumVc; v++) begin
          assert (ok_progress[p][v]);
        end
      end
`endif
`endif
    end
  end
`endif

`ifndef SYNTHESIS
  // the same assumptions and checks for simulation
  a_drops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_drops)
  else $fatal(1, "FAIL a_drops: be flit dropped at an input");

  a_routes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_routes)
  else $fatal(1, "FAIL a_routes: route error");

  for (genvar p = 0; p < NumPorts; p++) begin : g_sva
    m_route_legal :
    assume property (@(posedge clk_i) disable iff (!rst_ni) send_i[p] && head_i[p] |-> route_legal[p])
    else $fatal(1, "FAIL stimulus breaks m_route_legal");

    m_tt_contiguous :
    assume property (@(posedge clk_i) disable iff (!rst_ni) tt_open_q[p] |-> tt_send[p] && !head_i[p])
    else $fatal(1, "FAIL stimulus breaks m_tt_contiguous");

    m_tt_head_first :
    assume property (@(posedge clk_i) disable iff (!rst_ni) !tt_open_q[p] && tt_send[p] |-> head_i[p])
    else $fatal(1, "FAIL stimulus breaks m_tt_head_first");

    for (genvar v = 0; v < NumVc; v++) begin : g_vc
      m_credit :
      assume property (@(posedge clk_i) disable iff (!rst_ni) be_send[p][v] |-> credit_q[p][v] != '0)
      else $fatal(1, "FAIL stimulus breaks m_credit");

      m_framing :
      assume property (@(posedge clk_i) disable iff (!rst_ni) be_send[p][v] |-> head_i[p] == !open_q[p][v])
      else $fatal(1, "FAIL stimulus breaks m_framing");

      m_fed :
      assume property (@(posedge clk_i) disable iff (!rst_ni) gap_q[p][v] < GapW'(GapLimit))
      else $fatal(1, "FAIL stimulus breaks m_fed");

      a_sink :
      assert property (@(posedge clk_i) disable iff (!rst_ni) ok_sink[p][v])
      else $fatal(1, "FAIL a_sink: flit at a full downstream vc, port %0d vc %0d", p, v);

      a_range :
      assert property (@(posedge clk_i) disable iff (!rst_ni) ok_range[p][v])
      else $fatal(1, "FAIL a_range: counter out of range, port %0d vc %0d", p, v);

      a_pointers :
      assert property (@(posedge clk_i) disable iff (!rst_ni) ok_pointers[p][v])
      else $fatal(1, "FAIL a_pointers: input buffer pointers, port %0d vc %0d", p, v);

      a_upstream :
      assert property (@(posedge clk_i) disable iff (!rst_ni) ok_upstream[p][v])
      else $fatal(1, "FAIL a_upstream: input credit sum, port %0d vc %0d", p, v);

      a_downstream :
      assert property (@(posedge clk_i) disable iff (!rst_ni) ok_downstream[p][v])
      else $fatal(1, "FAIL a_downstream: output credit sum, port %0d vc %0d", p, v);

      a_owner :
      assert property (@(posedge clk_i) disable iff (!rst_ni) ok_owner[p][v])
      else $fatal(1, "FAIL a_owner: output vc ownership, port %0d vc %0d", p, v);

      a_flight :
      assert property (@(posedge clk_i) disable iff (!rst_ni) ok_flight[p][v])
      else $fatal(1, "FAIL a_flight: empty level or idle count, port %0d vc %0d", p, v);

      a_worm :
      assert property (@(posedge clk_i) disable iff (!rst_ni) mon_flit[p][v] |-> ok_worm[p][v])
      else $fatal(1, "FAIL a_worm: worm framing or order, port %0d vc %0d", p, v);

      a_chain :
      assert property (@(posedge clk_i) disable iff (!rst_ni) ok_chain[p][v])
      else $fatal(1, "FAIL a_chain: worm chain, port %0d vc %0d", p, v);

      a_progress :
      assert property (@(posedge clk_i) disable iff (!rst_ni) ok_progress[p][v])
      else $fatal(1, "FAIL a_progress: switch wait, port %0d vc %0d", p, v);
    end
  end
`endif

endmodule
