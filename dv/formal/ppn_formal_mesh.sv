module ppn_formal_mesh
  import ppn_pkg::*;
#(
    parameter  ppn_cfg_t    Cfg      = PpnFormalCfg,
    localparam int unsigned NumTiles = Cfg.mesh_x * Cfg.mesh_y
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input ppn_flit_t [NumTiles-1:0]            local_flit_i,
    input logic      [NumTiles-1:0][NumVc-1:0] sink_release_i
);

  localparam int unsigned Depth = Cfg.vc_depth;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned ShadowW = CountW + 2;
  localparam int unsigned SlotW = NumTiles * NumPorts;
  localparam int unsigned DrainCycles = 2 * RouteCodes + 2;
  localparam int unsigned DrainW = $clog2(DrainCycles + 1);
  localparam logic [CountW-1:0] FullCount = CountW'(Depth);

  // router outputs a tt route takes, one bit per router and port; a hop that the
  // router refuses (off the mesh or no eject code left) ends the route there
  function automatic logic [SlotW-1:0] route_slots(int unsigned source, logic [RouteW-1:0] route);
    logic [SlotW-1:0] slots;
    logic [RouteW-1:0] rest;
    logic [2:0] dir;
    logic [1:0] heading;
    logic [1:0] code;
    logic done;
    int unsigned router;
    int unsigned next;
    slots   = '0;
    rest    = route;
    heading = '0;
    done    = 1'b0;
    router  = source;
    for (int hop = 0; hop < RouteCodes; hop++) begin
      if (!done) begin
        code = rest[1:0];
        if (hop == 0) begin
          dir = {1'b0, code};
        end else if (code == TurnEject) begin
          dir = PortLocal;
        end else begin
          dir = {1'b0, turn_dir(heading, code)};
        end
        rest = route_shift(rest);
        next = mesh_neighbour(Cfg, router, int'(dir));
        if (dir == PortLocal) begin
          slots[router*NumPorts+int'(dir)] = 1'b1;
          done = 1'b1;
        end else if (next == NumTiles || rest == '0) begin
          done = 1'b1;
        end else begin
          slots[router*NumPorts+int'(dir)] = 1'b1;
          router = next;
          heading = dir[1:0];
        end
      end
    end
    return slots;
  endfunction

  // same route without repeating an output, so one packet never meets itself
  function automatic logic route_simple(int unsigned source, logic [RouteW-1:0] route);
    logic [RouteW-1:0] rest;
    logic [2:0] dir;
    logic [1:0] heading;
    logic [1:0] code;
    logic done;
    logic simple;
    logic [SlotW-1:0] used;
    int unsigned router;
    int unsigned next;
    used    = '0;
    rest    = route;
    heading = '0;
    done    = 1'b0;
    simple  = 1'b1;
    router  = source;
    for (int hop = 0; hop < RouteCodes; hop++) begin
      if (!done) begin
        code = rest[1:0];
        if (hop == 0) begin
          dir = {1'b0, code};
        end else if (code == TurnEject) begin
          dir = PortLocal;
        end else begin
          dir = {1'b0, turn_dir(heading, code)};
        end
        rest = route_shift(rest);
        next = mesh_neighbour(Cfg, router, int'(dir));
        if (dir != PortLocal && (next == NumTiles || rest == '0)) begin
          done = 1'b1;
        end else begin
          if (used[router*NumPorts+int'(dir)]) begin
            simple = 1'b0;
          end
          used[router*NumPorts+int'(dir)] = 1'b1;
          if (dir == PortLocal) begin
            done = 1'b1;
          end else begin
            router  = next;
            heading = dir[1:0];
          end
        end
      end
    end
    return simple;
  endfunction

  // mesh
  ppn_flit_t   in_flit   [NumTiles][NumPorts];
  ppn_credit_t in_credit [NumTiles][NumPorts];
  ppn_flit_t   out_flit  [NumTiles][NumPorts];
  ppn_credit_t out_credit[NumTiles][NumPorts];
  ppn_credit_t sink_credit_q[NumTiles];
  logic [NumTiles-1:0] collision;
  logic [NumTiles-1:0][DropCountW-1:0] be_drop;
  logic [NumTiles-1:0] route_error;

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_links
    for (genvar port = 0; port < NumPorts; port++) begin : g_port
      localparam int unsigned Peer = mesh_neighbour(Cfg, tile, port);
      if (port == PortLocal) begin : g_local
        assign in_flit[tile][port]    = local_flit_i[tile];
        assign out_credit[tile][port] = sink_credit_q[tile];
      end else if (Peer == NumTiles) begin : g_edge
        assign in_flit[tile][port]    = FlitIdle;
        assign out_credit[tile][port] = '0;
      end else begin : g_mesh
        assign in_flit[tile][port]    = out_flit[Peer][port_opposite(port)];
        assign out_credit[tile][port] = in_credit[Peer][port_opposite(port)];
      end
    end
  end

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_tile
    ppn_router #(
        .Cfg     (Cfg),
        .RouterId(tile)
    ) u_router (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .in_flit_i    (in_flit[tile]),
        .in_credit_o  (in_credit[tile]),
        .out_flit_o   (out_flit[tile]),
        .out_credit_i (out_credit[tile]),
        .fence_in_i   ('0),
        .fence_out_i  ('0),
        .collision_o  (collision[tile]),
        .be_drops_o   (be_drop[tile]),
        .route_error_o(route_error[tile])
    );
  end

  logic unused_route_error;
  assign unused_route_error = ^route_error;

  // local senders: credits, worm framing and tt slot reservations
  logic [NumTiles-1:0][NumVc-1:0][CountW-1:0] send_credit_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the formal assumptions only
  logic [NumTiles-1:0][NumVc-1:0] worm_open_q;
  logic [NumTiles-1:0] tt_last_q;
  logic [NumTiles-1:0][SlotW-1:0] reserved_q;
  logic [NumTiles-1:0][DrainW-1:0] drain_q;
  logic [NumTiles-1:0] be_send;
  logic [NumTiles-1:0] tt_send;
  logic [NumTiles-1:0][SlotW-1:0] head_slots;
  logic [NumTiles-1:0] head_simple;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_sender
    /* verilator lint_off UNUSEDSIGNAL */
    // the poison bit of a local flit is not tracked
    ppn_flit_t flit;
    /* verilator lint_on UNUSEDSIGNAL */
    assign flit = local_flit_i[tile];
    assign be_send[tile] = flit.valid && flit.cls == ClassBe;
    assign tt_send[tile] = flit.valid && flit.cls == ClassTt;
    assign head_slots[tile] = route_slots(tile, flit.data[RouteW-1:0]);
    assign head_simple[tile] = route_simple(tile, flit.data[RouteW-1:0]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int v = 0; v < NumVc; v++) begin
          send_credit_q[tile][v] <= FullCount;
        end
        worm_open_q[tile] <= '0;
        tt_last_q[tile]   <= 1'b0;
        reserved_q[tile]  <= '0;
        drain_q[tile]     <= '0;
      end else begin
        for (int v = 0; v < NumVc; v++) begin
          send_credit_q[tile][v] <= send_credit_q[tile][v]
              - CountW'(be_send[tile] && flit.vc == 1'(v))
              + CountW'(in_credit[tile][PortLocal].credit[v]);
          if (be_send[tile] && flit.vc == 1'(v)) begin
            worm_open_q[tile][v] <= !flit.tail;
          end
        end
        tt_last_q[tile] <= tt_send[tile];
        if (tt_send[tile]) begin
          drain_q[tile] <= DrainW'(DrainCycles);
          if (flit.head) begin
            reserved_q[tile] <= reserved_q[tile] | head_slots[tile];
          end
        end else if (drain_q[tile] != '0) begin
          drain_q[tile] <= drain_q[tile] - 1'b1;
        end else begin
          reserved_q[tile] <= '0;
        end
      end
    end
  end

  // local sinks release held flits at random
  logic [NumTiles-1:0][NumVc-1:0][CountW-1:0] sink_held_q;
  logic [NumTiles-1:0][NumVc-1:0] sink_arrive;

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_sink
    logic [NumVc-1:0][CountW-1:0] held_next;

    always_comb begin
      for (int v = 0; v < NumVc; v++) begin
        sink_arrive[tile][v] = out_flit[tile][PortLocal].valid &&
            out_flit[tile][PortLocal].cls == ClassBe && out_flit[tile][PortLocal].vc == 1'(v);
        held_next[v] = sink_held_q[tile][v] + CountW'(sink_arrive[tile][v])
            - CountW'(sink_release_i[tile][v]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sink_held_q[tile]   <= '0;
        sink_credit_q[tile] <= '{credit: '0, empty: '1};
      end else begin
        sink_held_q[tile] <= held_next;
        for (int v = 0; v < NumVc; v++) begin
          sink_credit_q[tile].credit[v] <= sink_release_i[tile][v];
          sink_credit_q[tile].empty[v]  <= held_next[v] == '0;
        end
      end
    end
  end

  // link shadows: flits sent minus credits returned, per output and vc
  logic signed [ShadowW-1:0] shadow_q[NumTiles][NumPorts][NumVc];

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_shadow
    for (genvar port = 0; port < NumPorts; port++) begin : g_port
      for (genvar v = 0; v < NumVc; v++) begin : g_vc
        logic sent;
        logic returned;
        assign sent = out_flit[tile][port].valid && out_flit[tile][port].cls == ClassBe &&
            out_flit[tile][port].vc == 1'(v);
        assign returned = out_credit[tile][port].credit[v];

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            shadow_q[tile][port][v] <= '0;
          end else begin
            shadow_q[tile][port][v] <= shadow_q[tile][port][v] + ShadowW'(sent)
                - ShadowW'(returned);
          end
        end
      end
    end
  end

  // outputs claimed by tt packets in flight and by the heads of lower tiles in this cycle
  logic [SlotW-1:0] reserved_all;
  logic [NumTiles-1:0][SlotW-1:0] claimed;
  logic [NumTiles-1:0] tt_head_ok;

  always_comb begin
    reserved_all = '0;
    for (int tile = 0; tile < NumTiles; tile++) begin
      reserved_all = reserved_all | reserved_q[tile];
    end
    claimed[0] = reserved_all;
    for (int tile = 1; tile < NumTiles; tile++) begin
      claimed[tile] = claimed[tile-1];
      if (tt_send[tile-1] && local_flit_i[tile-1].head) begin
        claimed[tile] = claimed[tile] | head_slots[tile-1];
      end
    end
    for (int tile = 0; tile < NumTiles; tile++) begin
      tt_head_ok[tile] = head_simple[tile] && (head_slots[tile] & claimed[tile]) == '0;
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // reset in the first cycle only
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // local injection rules
  always_comb begin
    if (rst_ni) begin
      for (int tile = 0; tile < NumTiles; tile++) begin
        // payload bits are never read by the router, so only the head route stays free
        if (local_flit_i[tile].head) begin
          assume (local_flit_i[tile].data[DataW-1:RouteW] == '0);
        end else begin
          assume (local_flit_i[tile].data == '0);
        end

        if (be_send[tile]) begin
          assume (send_credit_q[tile][local_flit_i[tile].vc] != '0);
          assume (local_flit_i[tile].head != worm_open_q[tile][local_flit_i[tile].vc]);
        end

        // tt packets are contiguous, and a head claims outputs that no packet in flight uses
        if (tt_send[tile] && local_flit_i[tile].head) begin
          assume (tt_head_ok[tile]);
        end
        if (tt_send[tile] && !local_flit_i[tile].head) begin
          assume (tt_last_q[tile]);
        end

        for (int v = 0; v < NumVc; v++) begin
          if (sink_release_i[tile][v]) begin
            assume (sink_held_q[tile][v] != '0);
          end
        end
      end
    end
  end

  // properties
  always_comb begin
    if (rst_ni && started_q) begin
      assert (collision == '0);
      assert (be_drop == '0);
      for (int tile = 0; tile < NumTiles; tile++) begin
        for (int v = 0; v < NumVc; v++) begin
          assert (send_credit_q[tile][v] <= FullCount);
          assert (!(sink_arrive[tile][v] && sink_held_q[tile][v] == FullCount));
          assert (sink_held_q[tile][v] <= FullCount);
          for (int port = 0; port < NumPorts; port++) begin
            assert (shadow_q[tile][port][v] >= 0);
            assert (shadow_q[tile][port][v] <= ShadowW'(Depth));
          end
        end
      end
    end
  end

  // the router's own counters stay in range and never take a credit beyond full
  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_counter_check
    for (genvar port = 0; port < NumPorts; port++) begin : g_port
      for (genvar v = 0; v < NumVc; v++) begin : g_vc
        always_comb begin
          if (rst_ni && started_q) begin
            assert (g_tile[tile].u_router.g_output[port].u_output.count_q[v] <= FullCount);
            assert (!g_tile[tile].u_router.g_output[port].u_output.overflow[v]);
            assert (!(g_tile[tile].u_router.g_output[port].u_output.send[v] &&
                      g_tile[tile].u_router.g_output[port].u_output.count_q[v] == '0));
          end
        end
      end
    end
  end
`endif

`ifndef SYNTHESIS
  // the same assumptions and properties for simulation
  /* verilator lint_off SYNCASYNCNET */
  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_sva
    m_head_data :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        local_flit_i[tile].head |-> local_flit_i[tile].data[DataW-1:RouteW] == '0)
    else $fatal(1, "FAIL stimulus breaks m_head_data");

    m_payload_data :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        !local_flit_i[tile].head |-> local_flit_i[tile].data == '0)
    else $fatal(1, "FAIL stimulus breaks m_payload_data");

    m_be_credit :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        be_send[tile] |-> send_credit_q[tile][local_flit_i[tile].vc] != '0)
    else $fatal(1, "FAIL stimulus breaks m_be_credit");

    m_be_framing :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        be_send[tile] |-> local_flit_i[tile].head != worm_open_q[tile][local_flit_i[tile].vc])
    else $fatal(1, "FAIL stimulus breaks m_be_framing");

    m_tt_head_free :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        tt_send[tile] && local_flit_i[tile].head |-> tt_head_ok[tile])
    else $fatal(1, "FAIL stimulus breaks m_tt_head_free");

    m_tt_contiguous :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        tt_send[tile] && !local_flit_i[tile].head |-> tt_last_q[tile])
    else $fatal(1, "FAIL stimulus breaks m_tt_contiguous");

    a_no_collision :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !collision[tile])
    else $fatal(1, "FAIL a_no_collision");

    a_no_be_drop :
    assert property (@(posedge clk_i) disable iff (!rst_ni) be_drop[tile] == '0)
    else $fatal(1, "FAIL a_no_be_drop");

    for (genvar v = 0; v < NumVc; v++) begin : g_vc
      m_sink_release :
      assume property (@(posedge clk_i) disable iff (!rst_ni)
          sink_release_i[tile][v] |-> sink_held_q[tile][v] != '0)
      else $fatal(1, "FAIL stimulus breaks m_sink_release");

      a_sender_credit_range :
      assert property (@(posedge clk_i) disable iff (!rst_ni) send_credit_q[tile][v] <= FullCount)
      else $fatal(1, "FAIL a_sender_credit_range");

      a_sink_not_full :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          sink_arrive[tile][v] |-> sink_held_q[tile][v] != FullCount)
      else $fatal(1, "FAIL a_sink_not_full");

      a_sink_range :
      assert property (@(posedge clk_i) disable iff (!rst_ni) sink_held_q[tile][v] <= FullCount)
      else $fatal(1, "FAIL a_sink_range");

      for (genvar port = 0; port < NumPorts; port++) begin : g_port
        a_shadow_range :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            shadow_q[tile][port][v] >= 0 && shadow_q[tile][port][v] <= ShadowW'(Depth))
        else $fatal(1, "FAIL a_shadow_range");

        a_output_count :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            g_tile[tile].u_router.g_output[port].u_output.count_q[v] <= FullCount &&
            !g_tile[tile].u_router.g_output[port].u_output.overflow[v] &&
            !(g_tile[tile].u_router.g_output[port].u_output.send[v] &&
            g_tile[tile].u_router.g_output[port].u_output.count_q[v] == '0))
        else $fatal(1, "FAIL a_output_count");
      end
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
