module ppn_formal_mesh
  import ppn_pkg::*;
#(
    parameter  ppn_cfg_t    Cfg      = PpnFormalCfg,
    localparam int unsigned NumTiles = Cfg.mesh_x * Cfg.mesh_y
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input ppn_flit_t    [NumTiles-1:0]            ni_flit_i,
    input logic         [NumTiles-1:0][NumVc-1:0] sink_release_i,
    input ppn_time_t    [NumTiles-1:0]            time_i,
    input logic         [NumTiles-1:0]            running_i,
    input logic         [NumTiles-1:0][ModeW-1:0] mode_i,
    input logic         [NumTiles-1:0]            bank_i,
    input logic         [NumTiles-1:0]            fail_silent_i,
    input logic         [NumTiles-1:0]            fence_i,
    input logic         [NumTiles-1:0]            clear_i,
    input logic         [NumTiles-1:0][3:0]       cut_cycles_i,
    input ppn_cfg_req_t [NumTiles-1:0]            cfg_req_i
);

  localparam int unsigned Depth = Cfg.vc_depth;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned IndexW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned PortSelW = $clog2(NumPorts);
  localparam int unsigned TileW = $clog2(NumTiles);
  localparam int unsigned SumW = CountW + 3;
  localparam logic [CountW-1:0] FullCount = CountW'(Depth);

  // tt routes of up to TtHops hops, followed flit by flit for Ages cycles from the local link
  localparam int unsigned TtHops = 3;
  localparam int unsigned TtRouteW = 2 * (TtHops + 1);
  localparam int unsigned Ages = 2 * TtHops + 3;

  // bit set in every flit that the NI presents while its guardian has the tile cut off
  localparam int unsigned MarkBit = DataW - 1;

  localparam logic [1:0] TtPass = 2'd1;
  localparam logic [1:0] TtUnused = 2'd3;

  typedef struct packed {
    logic                          legal;
    logic [TtHops:0]               used;
    logic [TtHops:0][TileW-1:0]    router;
    logic [TtHops:0][PortSelW-1:0] in_port;
    logic [TtHops:0][PortSelW-1:0] out_port;
  } tt_path_t;

  typedef struct packed {
    logic                valid;
    logic                head;
    logic                tail;
    logic                poison;
    logic [TtRouteW-1:0] route;
  } tt_entry_t;

  // mesh geometry and turns, written from the interface specification
  function automatic logic [TileW:0] neighbour(logic [TileW-1:0] tile, logic [1:0] dir);
    logic [TileW:0] next;
    next = (TileW + 1)'(NumTiles);
    for (int t = 0; t < NumTiles; t++) begin
      if (tile == TileW'(t)) begin
        unique case (dir)
          2'd0: if (t >= Cfg.mesh_x) next = (TileW + 1)'(t - Cfg.mesh_x);
          2'd1: if (t % Cfg.mesh_x != Cfg.mesh_x - 1) next = (TileW + 1)'(t + 1);
          2'd2: if (t + Cfg.mesh_x < NumTiles) next = (TileW + 1)'(t + Cfg.mesh_x);
          default: if (t % Cfg.mesh_x != 0) next = (TileW + 1)'(t - 1);
        endcase
      end
    end
    return next;
  endfunction

  function automatic logic [PortSelW-1:0] decode(logic [PortSelW-1:0] in_port, logic [1:0] code);
    logic [1:0] heading;
    heading = in_port[1:0] + 2'd2;
    if (in_port == PortSelW'(PortLocal)) begin
      return {1'b0, code};
    end
    unique case (code)
      2'd0: return {1'b0, heading};
      2'd1: return {1'b0, heading - 2'd1};
      2'd2: return {1'b0, heading + 2'd1};
      default: return PortSelW'(PortLocal);
    endcase
  endfunction

  function automatic tt_path_t tt_path(logic [TileW-1:0] source, logic [TtRouteW-1:0] route);
    tt_path_t            path;
    logic [TileW-1:0]    router;
    logic [PortSelW-1:0] in_port;
    logic [PortSelW-1:0] dir;
    logic [TileW:0]      next;
    logic                done;
    path       = '0;
    path.legal = 1'b1;
    router     = source;
    in_port    = PortSelW'(PortLocal);
    done       = 1'b0;
    for (int k = 0; k <= TtHops; k++) begin
      if (done) begin
        if (route[2*k+:2] != '0) begin
          path.legal = 1'b0;
        end
      end else begin
        dir                = decode(in_port, route[2*k+:2]);
        path.used[k]       = 1'b1;
        path.router[k]     = router;
        path.in_port[k]    = in_port;
        path.out_port[k]   = dir;
        if (dir == PortSelW'(PortLocal)) begin
          done = 1'b1;
        end else begin
          next = neighbour(router, dir[1:0]);
          if (next[TileW]) begin
            path.legal = 1'b0;
          end
          router  = next[TileW-1:0];
          in_port = {1'b0, dir[1:0] + 2'd2};
        end
      end
    end
    if (!done) begin
      path.legal = 1'b0;
    end
    return path;
  endfunction

  function automatic logic be_on(ppn_flit_t flit, int unsigned v);
    return flit.valid && flit.cls == ClassBe && flit.vc == 1'(v);
  endfunction

  function automatic logic tt_on(ppn_flit_t flit);
    return flit.valid && flit.cls == ClassTt;
  endfunction

  // the flit a tt entry shows after `shift` route shifts
  function automatic ppn_flit_t tt_flit(tt_entry_t entry, int unsigned shift);
    ppn_flit_t flit;
    flit        = FlitIdle;
    flit.valid  = 1'b1;
    flit.cls    = ClassTt;
    flit.head   = entry.head;
    flit.tail   = entry.tail;
    flit.poison = entry.poison;
    if (entry.head) begin
      flit.data[TtRouteW-1:0] = entry.route >> (2 * shift);
    end
    return flit;
  endfunction

  // payload bits that no router, guardian or check reads are tied to zero on every link, because
  // each of them would otherwise cost a register bit in every stage, output and vc entry
  function automatic ppn_flit_t payload_cut(ppn_flit_t flit);
    ppn_head_t head;
    ppn_head_t kept;
    head         = ppn_head_t'(flit.data);
    kept         = '0;
    kept.startup = head.startup;
    kept.kind    = head.kind;
    kept.route   = head.route;
    payload_cut  = flit;
    payload_cut.data = DataW'(kept);
    payload_cut.data[MarkBit] = flit.data[MarkBit];
  endfunction

  // the kind and start-up bits of a tt head are free and read by the guardian only, so the tt
  // checks against the kept history compare the rest of the word
  function automatic ppn_flit_t sync_cut(ppn_flit_t flit);
    ppn_head_t head;
    head         = ppn_head_t'(flit.data);
    head.kind    = '0;
    head.startup = 1'b0;
    sync_cut     = flit;
    if (flit.head) begin
      sync_cut.data = DataW'(head);
    end
  endfunction

  // mesh and guardians, wired as in ppn_top and ppn_tile
  ppn_flit_t    in_flit      [NumTiles][NumPorts];
  ppn_credit_t  in_credit    [NumTiles][NumPorts];
  ppn_flit_t    out_flit     [NumTiles][NumPorts];
  ppn_credit_t  out_credit   [NumTiles][NumPorts];
  ppn_credit_t  ni_credit    [NumTiles];
  ppn_flit_t    guard_flit   [NumTiles];
  ppn_credit_t  sink_credit_q[NumTiles];
  logic         [NumTiles-1:0] collision;
  logic         [NumTiles-1:0][DropCountW-1:0] be_drops;
  logic         [NumTiles-1:0] route_error;
  logic         [NumTiles-1:0] cut_off;

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_links
    for (genvar port = 0; port < NumPorts; port++) begin : g_port
      localparam int unsigned Peer = mesh_neighbour(Cfg, tile, port);
      if (port == PortLocal) begin : g_local
        assign in_flit[tile][port]    = guard_flit[tile];
        assign out_credit[tile][port] = sink_credit_q[tile];
      end else if (Peer == NumTiles) begin : g_edge
        assign in_flit[tile][port]    = FlitIdle;
        assign out_credit[tile][port] = '0;
      end else begin : g_mesh
        assign in_flit[tile][port]    = payload_cut(out_flit[Peer][port_opposite(port)]);
        assign out_credit[tile][port] = in_credit[Peer][port_opposite(port)];
      end
    end
  end

  ppn_flit_t [NumTiles-1:0] ni_flit;

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_payload
    assign ni_flit[tile] = payload_cut(ni_flit_i[tile]);
  end

  ppn_cfg_rsp_t cfg_rsp[NumTiles];

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_tile
    logic         violation;
    logic         ecc_corrected;
    logic         ecc_fatal;

    ppn_guard #(
        .Cfg   (Cfg),
        .TileId(tile)
    ) u_guard (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .ni_flit_i      (ni_flit[tile]),
        .ni_credit_o    (ni_credit[tile]),
        .router_flit_o  (guard_flit[tile]),
        .router_credit_i(in_credit[tile][PortLocal]),
        .time_i         (time_i[tile]),
        .running_i      (running_i[tile]),
        .mode_i         (mode_i[tile]),
        .bank_i         (bank_i[tile]),
        .fail_silent_i  (fail_silent_i[tile]),
        .fence_i        (fence_i[tile]),
        .clear_i        (clear_i[tile]),
        .cut_cycles_i   (cut_cycles_i[tile]),
        .cfg_req_i      (cfg_req_i[tile]),
        .cfg_rsp_o      (cfg_rsp[tile]),
        .cut_off_o      (cut_off[tile]),
        .violation_o    (violation),
        .ecc_corrected_o(ecc_corrected),
        .ecc_fatal_o    (ecc_fatal)
    );

    logic unused_guard;
    assign unused_guard = ^{cfg_rsp[tile], violation, ecc_corrected, ecc_fatal};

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
        .be_drops_o   (be_drops[tile]),
        .route_error_o(route_error[tile])
    );
  end

  logic unused_route_error;
  assign unused_route_error = ^route_error;

  // NI senders: credits, worm framing, tt packet framing and the route of the open tt packet
  logic [NumTiles-1:0][NumVc-1:0][CountW-1:0] send_credit_q;
  logic [NumTiles-1:0][NumVc-1:0]             worm_open_q;
  logic [NumTiles-1:0]                        ni_tt_open_q;
  logic [NumTiles-1:0][TtRouteW-1:0]          ni_route_q;
  logic [NumTiles-1:0][TtRouteW-1:0]          ni_route;
  logic [NumTiles-1:0]                        ni_be;
  logic [NumTiles-1:0]                        ni_tt;
  logic [NumTiles-1:0]                        cut_last_q;

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_sender
    ppn_flit_t flit;
    assign flit = ni_flit[tile];
    assign ni_be[tile] = flit.valid && flit.cls == ClassBe;
    assign ni_tt[tile] = tt_on(flit);
    assign ni_route[tile] = (ni_tt[tile] && flit.head) ? flit.data[TtRouteW-1:0] : ni_route_q[tile];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int v = 0; v < NumVc; v++) begin
          send_credit_q[tile][v] <= FullCount;
        end
        worm_open_q[tile]  <= '0;
        ni_tt_open_q[tile] <= 1'b0;
        ni_route_q[tile]   <= '0;
        cut_last_q[tile]   <= 1'b0;
      end else begin
        for (int v = 0; v < NumVc; v++) begin
          send_credit_q[tile][v] <= send_credit_q[tile][v] - CountW'(be_on(flit, v)) +
              CountW'(ni_credit[tile].credit[v]);
          if (be_on(flit, v)) begin
            worm_open_q[tile][v] <= !flit.tail;
          end
        end
        ni_tt_open_q[tile] <= ni_tt[tile] && !flit.tail;
        ni_route_q[tile]   <= ni_route[tile];
        cut_last_q[tile]   <= cut_off[tile];
      end
    end
  end

  // local sinks with the input stage and registered credit return of a router input
  logic [NumTiles-1:0][NumVc-1:0]             sink_stage_q;
  logic [NumTiles-1:0][NumVc-1:0][CountW-1:0] sink_held_q;
  logic [NumTiles-1:0][NumVc-1:0]             sink_full;

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_sink
    logic [NumVc-1:0]             pop;
    logic [NumVc-1:0][CountW-1:0] held_next;

    always_comb begin
      for (int v = 0; v < NumVc; v++) begin
        pop[v] = sink_release_i[tile][v] && sink_held_q[tile][v] != '0;
        sink_full[tile][v] = sink_stage_q[tile][v] && sink_held_q[tile][v] == FullCount;
        held_next[v] = sink_held_q[tile][v] - CountW'(pop[v]) +
            CountW'(sink_stage_q[tile][v] && !sink_full[tile][v]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sink_stage_q[tile]  <= '0;
        sink_held_q[tile]   <= '0;
        sink_credit_q[tile] <= '{credit: '0, empty: '1};
      end else begin
        sink_held_q[tile] <= held_next;
        for (int v = 0; v < NumVc; v++) begin
          sink_stage_q[tile][v] <= be_on(out_flit[tile][PortLocal], v);
          sink_credit_q[tile].credit[v] <= pop[v];
          sink_credit_q[tile].empty[v]  <= held_next[v] == '0;
        end
      end
    end
  end

  // router and guardian state read by the checks
  ppn_flit_t stage_flit[NumTiles][NumPorts];
  logic [NumTiles-1:0][NumPorts-1:0]                          tt_open;
  logic [NumTiles-1:0][NumPorts-1:0]                          tt_drop;
  logic [NumTiles-1:0][NumPorts-1:0][PortSelW-1:0]            tt_port;
  logic [NumTiles-1:0][NumPorts-1:0][NumVc-1:0][CountW-1:0]   in_count;
  logic [NumTiles-1:0][NumPorts-1:0][NumVc-1:0][IndexW-1:0]   read_ptr;
  logic [NumTiles-1:0][NumPorts-1:0][NumVc-1:0][IndexW-1:0]   write_ptr;
  logic [NumTiles-1:0][NumPorts-1:0][NumVc-1:0]               route_valid;
  logic [NumTiles-1:0][NumPorts-1:0][NumVc-1:0][PortSelW-1:0] route_port;
  logic [NumTiles-1:0][NumPorts-1:0][NumVc-1:0]               close_tail;
  logic [NumTiles-1:0][NumPorts-1:0][NumVc-1:0]               worm_open;
  logic [NumTiles-1:0][NumPorts-1:0][NumVc-1:0]               arrive_full;
  ppn_flit_t entry_flit[NumTiles][NumPorts][NumVc][Depth];
  logic [NumTiles-1:0][NumPorts-1:0][NumVc-1:0][Depth-1:0][PortSelW-1:0] entry_port;
  logic [NumTiles-1:0][NumPorts-1:0][NumVc-1:0][Depth-1:0]   entry_route_ok;
  logic [NumTiles-1:0][NumPorts-1:0][NumVc-1:0][CountW-1:0]   out_count;
  logic [NumTiles-1:0][NumPorts-1:0][NumVc-1:0]               out_overflow;
  logic [NumTiles-1:0][NumPorts-1:0][NumVc-1:0]               out_credit_q;
  logic [NumTiles-1:0][NumPorts-1:0][NumVc-1:0]               out_empty_q;
  logic [NumTiles-1:0][NumPorts-1:0][NumVc-1:0][3:0]          out_idle;
  logic [NumTiles-1:0][NumPorts-1:0][NumVc-1:0]               out_busy;
  logic [NumTiles-1:0]                                        tt_collided;
  logic [NumTiles-1:0][1:0]                                   guard_tt_state;
  logic [NumTiles-1:0][NumVc-1:0][CountW-1:0]                 guard_owed;
  ppn_credit_t guard_credit[NumTiles];

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_probe
    assign tt_collided[tile]    = g_tile[tile].u_router.collision;
    assign guard_tt_state[tile] = 2'(g_tile[tile].u_guard.tt_state_q);
    assign guard_credit[tile]   = g_tile[tile].u_guard.credit_q;
    for (genvar v = 0; v < NumVc; v++) begin : g_owed
      assign guard_owed[tile][v] = CountW'(g_tile[tile].u_guard.owed_q[v]);
    end

    for (genvar p = 0; p < NumPorts; p++) begin : g_port
      assign stage_flit[tile][p] = g_tile[tile].u_router.g_input[p].u_input.stage_q;
      assign tt_open[tile][p]    = g_tile[tile].u_router.g_input[p].u_input.tt_open_q;
      assign tt_drop[tile][p]    = g_tile[tile].u_router.g_input[p].u_input.tt_drop_q;
      assign tt_port[tile][p]    = g_tile[tile].u_router.g_input[p].u_input.tt_port_q;

      for (genvar v = 0; v < NumVc; v++) begin : g_vc
        assign in_count[tile][p][v]    = g_tile[tile].u_router.g_input[p].u_input.count_q[v];
        assign read_ptr[tile][p][v]    = g_tile[tile].u_router.g_input[p].u_input.read_ptr_q[v];
        assign write_ptr[tile][p][v]   = g_tile[tile].u_router.g_input[p].u_input.write_ptr_q[v];
        assign route_valid[tile][p][v] = g_tile[tile].u_router.g_input[p].u_input.route_valid_q[v];
        assign route_port[tile][p][v]  = g_tile[tile].u_router.g_input[p].u_input.route_port_q[v];
        assign close_tail[tile][p][v]  = g_tile[tile].u_router.g_input[p].u_input.close_tail_q[v];
        assign worm_open[tile][p][v]   = g_tile[tile].u_router.g_input[p].u_input.open_q[v];
        assign arrive_full[tile][p][v] = g_tile[tile].u_router.g_input[p].u_input.drop[v];
        assign out_count[tile][p][v]   = g_tile[tile].u_router.g_output[p].u_output.count_q[v];
        assign out_overflow[tile][p][v] = g_tile[tile].u_router.g_output[p].u_output.overflow[v];
        assign out_credit_q[tile][p][v] =
            g_tile[tile].u_router.g_output[p].u_output.credit_q.credit[v];
        assign out_empty_q[tile][p][v] = g_tile[tile].u_router.g_output[p].u_output.credit_q.empty[v];
        assign out_idle[tile][p][v]    = 4'(g_tile[tile].u_router.g_output[p].u_output.idle_q[v]);
        assign out_busy[tile][p][v]    = g_tile[tile].u_router.u_alloc.busy_q[p][v];

        for (genvar e = 0; e < Depth; e++) begin : g_entry
          assign entry_flit[tile][p][v][e] =
              g_tile[tile].u_router.g_input[p].u_input.buffer_q[v][e].flit;
          assign entry_port[tile][p][v][e] =
              g_tile[tile].u_router.g_input[p].u_input.buffer_q[v][e].port;
          assign entry_route_ok[tile][p][v][e] =
              g_tile[tile].u_router.g_input[p].u_input.buffer_q[v][e].route_ok;
        end
      end
    end
  end

  // tt flits on the local link and the cycles after, per source tile and age
  tt_entry_t hist    [NumTiles][Ages];
  tt_path_t  path    [NumTiles][Ages];
  tt_path_t  ni_path [NumTiles];

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_hist
    assign hist[tile][0] = '{
        valid: tt_on(guard_flit[tile]),
        head: guard_flit[tile].head,
        tail: guard_flit[tile].tail,
        poison: guard_flit[tile].poison,
        route: ni_route_q[tile]
    };
    assign ni_path[tile] = tt_path(TileW'(tile), ni_route[tile]);

    for (genvar age = 0; age < Ages; age++) begin : g_age
      assign path[tile][age] = tt_path(TileW'(tile), hist[tile][age].route);
      if (age != 0) begin : g_reg
        tt_entry_t entry_q;
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            entry_q <= '0;
          end else begin
            entry_q <= hist[tile][age-1];
          end
        end
        assign hist[tile][age] = entry_q;
      end
    end
  end

  // the router outputs and inputs each history flit uses, one bit per router and port for each
  // cycle from the last one; a port claimed twice in one cycle clears claims_apart
  localparam int unsigned Dists = 2 * TtHops + 5;
  localparam int unsigned Slots = NumTiles * NumPorts;

  function automatic logic [Slots-1:0] slot_bit(logic [TileW-1:0] router, logic [PortSelW-1:0] port);
    logic [Slots-1:0] slot;
    slot = '0;
    for (int r = 0; r < NumTiles; r++) begin
      for (int o = 0; o < NumPorts; o++) begin
        slot[r*NumPorts+o] = router == TileW'(r) && port == PortSelW'(o);
      end
    end
    return slot;
  endfunction

  logic [Dists-1:0][Slots-1:0] claimed;
  logic [Dists-1:0][Slots-1:0] entered;
  logic                        claims_apart;
  logic [NumTiles-1:0]         ni_free;

  always_comb begin
    logic [Dists-1:0][Slots-1:0] step;
    logic [Dists-1:0][Slots-1:0] step_in;
    logic [Dists-1:0][Slots-1:0] taken;
    claimed      = '0;
    entered      = '0;
    claims_apart = 1'b1;
    for (int tile = 0; tile < NumTiles; tile++) begin
      for (int age = 0; age < Ages; age++) begin
        step    = '0;
        step_in = '0;
        for (int k = 0; k <= TtHops; k++) begin
          if (2 * k + 3 >= age && hist[tile][age].valid && path[tile][age].used[k]) begin
            step[2*k+3-age] = slot_bit(path[tile][age].router[k], path[tile][age].out_port[k]);
          end
          // inputs are claimed too, because a flit in an output register no longer shows which
          // input it came through, and the induction needs that input to be its own
          if (2 * k + 2 >= age && hist[tile][age].valid && path[tile][age].used[k]) begin
            step_in[2*k+2-age] = slot_bit(path[tile][age].router[k], path[tile][age].in_port[k]);
          end
        end
        claims_apart &= (claimed & step) == '0 && (entered & step_in) == '0;
        claimed |= step;
        entered |= step_in;
      end
    end

    // schedule rule: an ni flit claims outputs one cycle ahead of the local link
    taken = claimed;
    for (int tile = 0; tile < NumTiles; tile++) begin
      step = '0;
      for (int k = 0; k <= TtHops; k++) begin
        if (ni_tt[tile] && ni_path[tile].used[k]) begin
          step[2*k+4] = slot_bit(ni_path[tile].router[k], ni_path[tile].out_port[k]);
        end
      end
      ni_free[tile] = (taken & step) == '0;
      taken |= step;
    end
  end

  // tt flits each stage, output register and packet state must hold, from the history
  ppn_flit_t want_stage[NumTiles][NumPorts];
  ppn_flit_t want_out  [NumTiles][NumPorts];
  logic [NumTiles-1:0][NumPorts-1:0]                want_open;
  logic [NumTiles-1:0][NumPorts-1:0][PortSelW-1:0]  want_port;

  always_comb begin
    for (int r = 0; r < NumTiles; r++) begin
      for (int p = 0; p < NumPorts; p++) begin
        want_stage[r][p] = FlitIdle;
        want_out[r][p]   = FlitIdle;
        want_open[r][p]  = 1'b0;
        want_port[r][p]  = '0;
      end
    end
    for (int tile = 0; tile < NumTiles; tile++) begin
      for (int age = 1; age < Ages; age++) begin
        int unsigned k;
        k = (age - 1) / 2;
        if (hist[tile][age].valid && path[tile][age].used[k]) begin
          for (int r = 0; r < NumTiles; r++) begin
            for (int p = 0; p < NumPorts; p++) begin
              if (age % 2 == 1 && path[tile][age].router[k] == TileW'(r) &&
                  path[tile][age].in_port[k] == PortSelW'(p)) begin
                want_stage[r][p] = want_stage[r][p] | tt_flit(hist[tile][age], k);
              end
              if (age % 2 == 0 && path[tile][age].router[k] == TileW'(r) &&
                  path[tile][age].out_port[k] == PortSelW'(p)) begin
                want_out[r][p] = want_out[r][p] | tt_flit(hist[tile][age], k + 1);
              end
              if (age % 2 == 0 && path[tile][age].router[k] == TileW'(r) &&
                  path[tile][age].in_port[k] == PortSelW'(p)) begin
                want_open[r][p] = want_open[r][p] | !hist[tile][age].tail;
                want_port[r][p] = want_port[r][p] | path[tile][age].out_port[k];
              end
            end
          end
        end
      end
    end
  end

  // independent monitor: each tt flit entering a router, one and two cycles later
  ppn_flit_t seen_q [NumTiles][NumPorts];
  ppn_flit_t seen2_q[NumTiles][NumPorts];
  logic [NumTiles-1:0][NumPorts-1:0][PortSelW-1:0] seen_port;
  logic [NumTiles-1:0][NumPorts-1:0][PortSelW-1:0] seen2_port_q;
  logic [NumTiles-1:0][NumPorts-1:0][PortSelW-1:0] held_port_q;

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_monitor
    for (genvar p = 0; p < NumPorts; p++) begin : g_port
      assign seen_port[tile][p] = seen_q[tile][p].head ?
          decode(PortSelW'(p), seen_q[tile][p].data[1:0]) : held_port_q[tile][p];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          seen_q[tile][p]       <= FlitIdle;
          seen2_q[tile][p]      <= FlitIdle;
          seen2_port_q[tile][p] <= '0;
          held_port_q[tile][p]  <= '0;
        end else begin
          seen_q[tile][p]       <= tt_on(in_flit[tile][p]) ? in_flit[tile][p] : FlitIdle;
          seen2_q[tile][p]      <= seen_q[tile][p];
          seen2_port_q[tile][p] <= seen_port[tile][p];
          if (seen_q[tile][p].valid && seen_q[tile][p].head) begin
            held_port_q[tile][p] <= seen_port[tile][p];
          end
        end
      end
    end
  end

  // checks shared by the proofs and the simulation
  logic [NumTiles-1:0]                          ok_collision;
  logic [NumTiles-1:0]                          ok_meet;
  logic [NumTiles-1:0][NumPorts-1:0]            ok_two_cycles;
  logic [NumTiles-1:0][NumPorts-1:0]            ok_tt_state;
  logic [NumTiles-1:0]                          ok_tt_local;
  logic                                         ok_tt_history;
  logic [NumTiles-1:0][NumPorts-1:0]            ok_cut_out;
  logic [NumTiles-1:0]                          ok_cut_local;
  logic [NumTiles-1:0][NumPorts-1:0]            ok_cut_state;
  logic [NumTiles-1:0]                          ok_drops;
  logic [NumTiles-1:0][NumPorts-1:0][NumVc-1:0] ok_range;
  logic [NumTiles-1:0][NumPorts-1:0][NumVc-1:0] ok_sum;
  logic [NumTiles-1:0][NumVc-1:0]               ok_local_sum;
  logic [NumTiles-1:0][NumPorts-1:0][NumVc-1:0] ok_pointers;
  logic [NumTiles-1:0][NumPorts-1:0][NumVc-1:0] ok_owner;
  logic [NumTiles-1:0][NumPorts-1:0][NumVc-1:0] ok_flight;
  logic [NumTiles-1:0][NumPorts-1:0]            ok_edge;

  // tt: no collision, no two tt flits at one output, two cycles through every router
  always_comb begin
    for (int r = 0; r < NumTiles; r++) begin
      ok_collision[r] = !collision[r] && !tt_collided[r];
      ok_meet[r] = 1'b1;
      for (int p = 0; p < NumPorts; p++) begin
        for (int q = 0; q < p; q++) begin
          if (seen_q[r][p].valid && seen_q[r][q].valid && seen_port[r][p] == seen_port[r][q]) begin
            ok_meet[r] = 1'b0;
          end
        end
        ok_two_cycles[r][p] = 1'b1;
        for (int o = 0; o < NumPorts; o++) begin
          if (seen2_q[r][p].valid && seen2_port_q[r][p] == PortSelW'(o)) begin
            ppn_flit_t leaving;
            leaving = seen2_q[r][p];
            if (leaving.head) begin
              leaving.data[RouteW-1:0] = route_shift(leaving.data[RouteW-1:0]);
            end
            ok_two_cycles[r][p] = out_flit[r][o] == leaving;
          end
        end
        if (seen2_q[r][p].valid && seen2_port_q[r][p] > PortSelW'(PortLocal)) begin
          ok_two_cycles[r][p] = 1'b0;
        end
      end
    end
  end

  // tt helper invariants: every stage, output register and packet state agrees with the history
  always_comb begin
    for (int r = 0; r < NumTiles; r++) begin
      for (int p = 0; p < NumPorts; p++) begin
        ppn_flit_t stage;
        ppn_flit_t out;
        stage = tt_on(stage_flit[r][p]) ? stage_flit[r][p] : FlitIdle;
        out   = tt_on(out_flit[r][p]) ? out_flit[r][p] : FlitIdle;
        ok_tt_state[r][p] = sync_cut(stage) == want_stage[r][p] &&
            sync_cut(out) == want_out[r][p] && tt_open[r][p] == want_open[r][p] &&
            !tt_drop[r][p] && seen_q[r][p] == stage &&
            (!tt_open[r][p] || (tt_port[r][p] == want_port[r][p] &&
                                held_port_q[r][p] == want_port[r][p]));
      end
    end
    for (int tile = 0; tile < NumTiles; tile++) begin
      ppn_flit_t out;
      out = sync_cut(guard_flit[tile]);
      // the guardian's packet state never takes its unused encoding, which returns to idle
      ok_tt_local[tile] = (guard_tt_state[tile] == TtPass) == (tt_on(out) && !out.tail) &&
          (guard_tt_state[tile] != TtPass || ni_tt_open_q[tile]) &&
          guard_tt_state[tile] != TtUnused;
      if (tt_on(out)) begin
        ok_tt_local[tile] &= out.vc == 1'b0 && out.data[DataW-1:TtRouteW] == '0 &&
            path[tile][0].legal && (!out.poison || (out.tail && !out.head));
        if (out.head) begin
          ok_tt_local[tile] &= out.data[TtRouteW-1:0] == ni_route_q[tile];
        end else begin
          ok_tt_local[tile] &= out.data[TtRouteW-1:0] == '0;
        end
      end
    end
    ok_tt_history = claims_apart;
    for (int tile = 0; tile < NumTiles; tile++) begin
      for (int age = 1; age < Ages; age++) begin
        if (hist[tile][age].valid) begin
          ok_tt_history &= path[tile][age].legal;
          ok_tt_history &= !hist[tile][age].poison ||
              (hist[tile][age].tail && !hist[tile][age].head);
        end
        if (hist[tile][age].valid && !hist[tile][age].tail) begin
          ok_tt_history &= hist[tile][age-1].valid && !hist[tile][age-1].head &&
              hist[tile][age-1].route == hist[tile][age].route;
        end
        if (hist[tile][age-1].valid && !hist[tile][age-1].head) begin
          ok_tt_history &= hist[tile][age].valid && !hist[tile][age].tail;
        end
      end
    end
  end

  // cut-off: a flit presented while the tile is cut off reaches no router output
  always_comb begin
    for (int r = 0; r < NumTiles; r++) begin
      for (int p = 0; p < NumPorts; p++) begin
        ok_cut_out[r][p] = !(out_flit[r][p].valid && out_flit[r][p].data[MarkBit]);
        ok_cut_state[r][p] = !(stage_flit[r][p].valid && stage_flit[r][p].data[MarkBit]);
        for (int v = 0; v < NumVc; v++) begin
          for (int e = 0; e < Depth; e++) begin
            if (CountW'(IndexW'(e - read_ptr[r][p][v])) < in_count[r][p][v] &&
                entry_flit[r][p][v][e].data[MarkBit]) begin
              ok_cut_state[r][p] = 1'b0;
            end
          end
        end
      end
      ok_cut_local[r] = !(guard_flit[r].valid && guard_flit[r].data[MarkBit]) &&
          (!cut_last_q[r] || !guard_flit[r].valid ||
           (guard_flit[r].poison && guard_flit[r].tail && guard_flit[r].data == '0));
    end
  end

  // link: credits, flits and buffers per vc, with the router proof's helper invariants
  always_comb begin
    for (int r = 0; r < NumTiles; r++) begin
      ok_drops[r] = be_drops[r] == '0;
      for (int o = 0; o < NumPorts; o++) begin
        logic                edge_port;
        int unsigned         peer;
        int unsigned         peer_port;
        peer      = mesh_neighbour(Cfg, r, o);
        peer_port = port_opposite(o);
        edge_port = o != int'(PortLocal) && peer == NumTiles;
        ok_edge[r][o] = 1'b1;
        if (edge_port) begin
          ok_edge[r][o] = !stage_flit[r][o].valid;
        end
        for (int v = 0; v < NumVc; v++) begin
          logic [SumW-1:0]   sum;
          logic              down_stage;
          logic [CountW-1:0] down_count;
          logic              down_credit;
          logic              down_empty;
          logic [NumPorts-1:0] owner;

          ok_range[r][o][v] = out_count[r][o][v] <= FullCount && !out_overflow[r][o][v] &&
              in_count[r][o][v] <= FullCount && !arrive_full[r][o][v];
          if (o == int'(PortLocal)) begin
            ok_range[r][o][v] &= send_credit_q[r][v] <= FullCount &&
                sink_held_q[r][v] <= FullCount && !sink_full[r][v] &&
                guard_owed[r][v] <= FullCount;
          end

          // downstream of this output: a router input, the local sink or nothing
          if (o == int'(PortLocal)) begin
            down_stage  = sink_stage_q[r][v];
            down_count  = sink_held_q[r][v];
            down_credit = sink_credit_q[r].credit[v];
            down_empty  = sink_credit_q[r].empty[v];
          end else if (edge_port) begin
            down_stage  = 1'b0;
            down_count  = '0;
            down_credit = 1'b0;
            down_empty  = 1'b0;
          end else begin
            down_stage  = be_on(stage_flit[peer][peer_port], v);
            down_count  = in_count[peer][peer_port][v];
            down_credit = in_credit[peer][peer_port].credit[v];
            down_empty  = in_credit[peer][peer_port].empty[v];
          end
          sum = SumW'(out_count[r][o][v]) + SumW'(be_on(out_flit[r][o], v)) +
              SumW'(down_stage) + SumW'(down_count) + SumW'(down_credit) +
              SumW'(out_credit_q[r][o][v]);
          ok_sum[r][o][v] = sum == SumW'(Depth);
          if (edge_port) begin
            ok_edge[r][o] &= !be_on(out_flit[r][o], v) && out_count[r][o][v] == FullCount &&
                !out_busy[r][o][v] &&
                !out_credit_q[r][o][v] && in_count[r][o][v] == '0 &&
                !route_valid[r][o][v] && !worm_open[r][o][v] && !close_tail[r][o][v] &&
                !in_credit[r][o].credit[v];
          end

          ok_flight[r][o][v] = (edge_port || down_empty == (down_count == '0)) &&
              (!be_on(out_flit[r][o], v) || out_idle[r][o][v] == '0) &&
              (!down_stage || out_idle[r][o][v] <= 4'd1) &&
              (!(out_empty_q[r][o][v] && out_idle[r][o][v] >= 4'd3) ||
               (down_count == '0 && !down_credit));

          // inputs holding this output vc, and the route each input vc holds
          for (int q = 0; q < NumPorts; q++) begin
            owner[q] = route_valid[r][q][v] && route_port[r][q][v] == PortSelW'(o);
          end
          ok_owner[r][o][v] = (owner & (owner - 1'b1)) == '0 && out_busy[r][o][v] == (owner != '0);
          if (route_valid[r][o][v]) begin
            ok_owner[r][o][v] &= route_port[r][o][v] <= PortSelW'(PortLocal) &&
                (route_port[r][o][v] == PortSelW'(PortLocal) ||
                 !neighbour(TileW'(r), route_port[r][o][v][1:0])[TileW]);
          end
          if (close_tail[r][o][v]) begin
            ok_owner[r][o][v] &= route_valid[r][o][v];
          end

          // the entries between the pointers hold be flits with on-mesh routes
          ok_pointers[r][o][v] = IndexW'(read_ptr[r][o][v] + in_count[r][o][v]) == write_ptr[r][o][v];
          for (int e = 0; e < Depth; e++) begin
            if (CountW'(IndexW'(e - read_ptr[r][o][v])) < in_count[r][o][v]) begin
              if (!entry_flit[r][o][v][e].valid || entry_flit[r][o][v][e].cls != ClassBe) begin
                ok_pointers[r][o][v] = 1'b0;
              end
              if (entry_route_ok[r][o][v][e] && (entry_port[r][o][v][e] > PortSelW'(PortLocal) ||
                  (entry_port[r][o][v][e] != PortSelW'(PortLocal) &&
                   neighbour(TileW'(r), entry_port[r][o][v][e][1:0])[TileW]))) begin
                ok_pointers[r][o][v] = 1'b0;
              end
            end
          end
        end
      end

      // local input link: NI credits, the guardian's register and owed credits, the router input
      for (int v = 0; v < NumVc; v++) begin
        logic [SumW-1:0] sum;
        sum = SumW'(send_credit_q[r][v]) + SumW'(be_on(guard_flit[r], v)) +
            SumW'(guard_owed[r][v]) + SumW'(guard_credit[r].credit[v]) +
            SumW'(be_on(stage_flit[r][PortLocal], v)) + SumW'(in_count[r][PortLocal][v]) +
            SumW'(in_credit[r][PortLocal].credit[v]);
        ok_local_sum[r][v] = sum == SumW'(Depth);
      end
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

  // NI injection rules
  always_comb begin
    if (rst_ni) begin
      for (int tile = 0; tile < NumTiles; tile++) begin
        assume (!ni_flit_i[tile].poison);
        assume (ni_flit_i[tile].data[MarkBit] == cut_off[tile]);
        if (ni_be[tile]) begin
          assume (send_credit_q[tile][ni_flit_i[tile].vc] != '0);
          assume (ni_flit_i[tile].head != worm_open_q[tile][ni_flit_i[tile].vc]);
        end
        if (ni_tt_open_q[tile]) begin
          assume (ni_tt[tile] && !ni_flit_i[tile].head);
        end else if (ni_tt[tile]) begin
          assume (ni_flit_i[tile].head);
        end
        if (ni_tt[tile]) begin
          assume (ni_flit_i[tile].vc == 1'b0);
          assume (ni_path[tile].legal);
`ifndef PROVE_LINK
`ifndef PROVE_CUT
          // the credit and cut-off proofs hold for any tt timing, and leave the history out
          assume (ni_free[tile]);
`endif
`endif
          // routes of at most TtHops hops, with zero codes above the eject code (interface
          // specification, Routes)
          if (ni_flit_i[tile].head) begin
            assume (ni_flit_i[tile].data[RouteW-1:TtRouteW] == '0);
          end else begin
            assume (ni_flit_i[tile].data[MarkBit-1:0] == '0);
          end
        end
        for (int v = 0; v < NumVc; v++) begin
          if (sink_release_i[tile][v]) begin
            assume (sink_held_q[tile][v] != '0);
          end
        end
      end
    end
  end

  // tt proves the tt properties, link the credit properties and cut the cut-off property, and
  // without a define every check is asserted
  always_comb begin
    if (rst_ni && started_q) begin
      for (int r = 0; r < NumTiles; r++) begin
`ifndef PROVE_LINK
`ifndef PROVE_CUT
        assert (ok_collision[r]);
        assert (ok_meet[r]);
        assert (ok_tt_local[r]);
        for (int p = 0; p < NumPorts; p++) begin
          assert (ok_two_cycles[r][p]);
          assert (ok_tt_state[r][p]);
        end
`endif
`endif
`ifndef PROVE_TT
`ifndef PROVE_LINK
        assert (ok_cut_local[r]);
        for (int p = 0; p < NumPorts; p++) begin
          assert (ok_cut_out[r][p]);
          assert (ok_cut_state[r][p]);
        end
`endif
`ifndef PROVE_CUT
        assert (ok_drops[r]);
        for (int v = 0; v < NumVc; v++) begin
          assert (ok_local_sum[r][v]);
        end
        for (int p = 0; p < NumPorts; p++) begin
          assert (ok_edge[r][p]);
          for (int v = 0; v < NumVc; v++) begin
            assert (ok_range[r][p][v]);
            assert (ok_sum[r][p][v]);
            assert (ok_owner[r][p][v]);
            assert (ok_flight[r][p][v]);
          end
        end
`endif
`endif
        for (int p = 0; p < NumPorts; p++) begin
          for (int v = 0; v < NumVc; v++) begin
            assert (ok_pointers[r][p][v]);
          end
        end
      end
`ifndef PROVE_LINK
`ifndef PROVE_CUT
      assert (ok_tt_history);
`endif
`endif
    end
  end
`endif

`ifdef COVER
  // traffic seen so far
  logic [NumTiles-1:0]               tt_sent_q;
  logic [NumTiles-1:0][NumPorts-1:0] be_crossed_q;
  logic [NumTiles-1:0][NumPorts-1:0] be_last_q;
  logic [NumTiles-1:0][NumPorts-1:0] tt_last_q;
  logic [NumTiles-1:0]               cut_close_q;
  logic                              open_close_q;
  logic [NumTiles-1:0]               ran_q;
  logic                              sync_sent_q;
  logic                              other_head_q;

  function automatic logic startup_sync(ppn_flit_t flit);
    ppn_head_t head;
    head = ppn_head_t'(flit.data);
    return tt_on(flit) && flit.head && head.kind == KindSync && head.startup;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tt_sent_q    <= '0;
      be_crossed_q <= '0;
      be_last_q    <= '0;
      tt_last_q    <= '0;
      cut_close_q  <= '0;
      open_close_q <= 1'b0;
      ran_q        <= '0;
      sync_sent_q  <= 1'b0;
      other_head_q <= 1'b0;
    end else begin
      for (int tile = 0; tile < NumTiles; tile++) begin
        ran_q[tile] <= time_i[tile].running && running_i[tile];
        if (tt_on(guard_flit[tile]) && guard_flit[tile].head) begin
          tt_sent_q[tile] <= 1'b1;
          if (tile == int'(Cfg.time_master) && !ran_q[tile] && startup_sync(guard_flit[tile])) begin
            sync_sent_q <= 1'b1;
          end else begin
            other_head_q <= 1'b1;
          end
        end
        if (tt_on(guard_flit[tile]) && guard_flit[tile].poison) begin
          if (cut_last_q[tile]) begin
            cut_close_q[tile] <= 1'b1;
          end else begin
            open_close_q <= 1'b1;
          end
        end
        for (int p = 0; p < NumPorts; p++) begin
          if (out_flit[tile][p].valid && out_flit[tile][p].cls == ClassBe &&
              out_flit[tile][p].tail) begin
            be_crossed_q[tile][p] <= 1'b1;
          end
          be_last_q[tile][p] <= out_flit[tile][p].valid && out_flit[tile][p].cls == ClassBe;
          tt_last_q[tile][p] <= tt_on(out_flit[tile][p]);
        end
      end
    end
  end

  logic tt_far;
  logic tt_tail;
  logic be_credit;
  logic cut_eject;
  logic be_then_tt;
  logic tt_then_be;
  logic sync_eject;

  always_comb begin
    // tile 3 is two hops from tile 0
    tt_far = tt_sent_q == NumTiles'(1) && tt_on(out_flit[NumTiles-1][PortLocal]) &&
        out_flit[NumTiles-1][PortLocal].head && !out_flit[NumTiles-1][PortLocal].poison;
    tt_tail    = 1'b0;
    be_credit  = 1'b0;
    cut_eject  = 1'b0;
    be_then_tt = 1'b0;
    tt_then_be = 1'b0;
    sync_eject = 1'b0;
    for (int tile = 0; tile < NumTiles; tile++) begin
      ppn_flit_t eject;
      eject = out_flit[tile][PortLocal];
      tt_tail |= tt_on(eject) && eject.tail && !eject.head && !eject.poison;

      // the master's guardian passed the only tt heads so far, each a start-up sync before its
      // tile ran
      if (tile != int'(Cfg.time_master)) begin
        sync_eject |= startup_sync(eject) && !eject.poison && sync_sent_q && !other_head_q;
      end

      // every poisoned tt tail sent so far closed a cut-off, so the one that ejects did too
      cut_eject |= tt_on(eject) && eject.poison && cut_close_q != '0 && !open_close_q;

      for (int p = 0; p < NumPorts; p++) begin
        if (p != int'(PortLocal) && mesh_neighbour(Cfg, tile, p) != NumTiles) begin
          be_credit |= be_crossed_q[tile][p] && out_count[tile][p] == {NumVc{FullCount}};
        end
        be_then_tt |= tt_on(out_flit[tile][p]) && be_last_q[tile][p];
        tt_then_be |= out_flit[tile][p].valid && out_flit[tile][p].cls == ClassBe &&
            tt_last_q[tile][p];
      end
    end
  end

  c_tt_far :
  cover property (@(posedge clk_i) tt_far);

  c_tt_tail :
  cover property (@(posedge clk_i) tt_tail);

  c_be_credit :
  cover property (@(posedge clk_i) be_credit);

  c_cut_eject :
  cover property (@(posedge clk_i) cut_eject);

  c_be_then_tt :
  cover property (@(posedge clk_i) be_then_tt);

  c_tt_then_be :
  cover property (@(posedge clk_i) tt_then_be);

  c_sync_eject :
  cover property (@(posedge clk_i) sync_eject);
`endif

`ifndef SYNTHESIS
  // the same assumptions and checks for simulation
  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_sva
    m_no_poison :
    assume property (@(posedge clk_i) disable iff (!rst_ni) !ni_flit_i[tile].poison)
    else $fatal(1, "FAIL stimulus breaks m_no_poison");

    m_mark :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        ni_flit_i[tile].data[MarkBit] == cut_off[tile])
    else $fatal(1, "FAIL stimulus breaks m_mark");

    m_be_credit :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        ni_be[tile] |-> send_credit_q[tile][ni_flit_i[tile].vc] != '0)
    else $fatal(1, "FAIL stimulus breaks m_be_credit");

    m_be_framing :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        ni_be[tile] |-> ni_flit_i[tile].head != worm_open_q[tile][ni_flit_i[tile].vc])
    else $fatal(1, "FAIL stimulus breaks m_be_framing");

    m_tt_contiguous :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        ni_tt_open_q[tile] |-> ni_tt[tile] && !ni_flit_i[tile].head)
    else $fatal(1, "FAIL stimulus breaks m_tt_contiguous");

    m_tt_head_first :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        !ni_tt_open_q[tile] && ni_tt[tile] |-> ni_flit_i[tile].head)
    else $fatal(1, "FAIL stimulus breaks m_tt_head_first");

    m_tt_route :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        ni_tt[tile] |-> ni_flit_i[tile].vc == 1'b0 && ni_path[tile].legal)
    else $fatal(1, "FAIL stimulus breaks m_tt_route");

    m_tt_schedule :
    assume property (@(posedge clk_i) disable iff (!rst_ni) ni_tt[tile] |-> ni_free[tile])
    else $fatal(1, "FAIL stimulus breaks m_tt_schedule");

    m_tt_head_data :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        ni_tt[tile] && ni_flit_i[tile].head |-> ni_flit_i[tile].data[RouteW-1:TtRouteW] == '0)
    else $fatal(1, "FAIL stimulus breaks m_tt_head_data");

    m_tt_body_data :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        ni_tt[tile] && !ni_flit_i[tile].head |-> ni_flit_i[tile].data[MarkBit-1:0] == '0)
    else $fatal(1, "FAIL stimulus breaks m_tt_body_data");

    a_collision :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ok_collision[tile])
    else $fatal(1, "FAIL a_collision: router %0d", tile);

    a_meet :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ok_meet[tile])
    else $fatal(1, "FAIL a_meet: two tt flits for one output of router %0d", tile);

    a_tt_local :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ok_tt_local[tile])
    else $fatal(1, "FAIL a_tt_local: guardian tt state, tile %0d", tile);

    a_cut_local :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ok_cut_local[tile])
    else $fatal(1, "FAIL a_cut_local: guardian output while cut off, tile %0d", tile);

    a_drops :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ok_drops[tile])
    else $fatal(1, "FAIL a_drops: be flit dropped at router %0d", tile);

    for (genvar v = 0; v < NumVc; v++) begin : g_vc
      m_sink_release :
      assume property (@(posedge clk_i) disable iff (!rst_ni)
          sink_release_i[tile][v] |-> sink_held_q[tile][v] != '0)
      else $fatal(1, "FAIL stimulus breaks m_sink_release");

      a_local_sum :
      assert property (@(posedge clk_i) disable iff (!rst_ni) ok_local_sum[tile][v])
      else $fatal(1, "FAIL a_local_sum: local link credit sum, tile %0d vc %0d", tile, v);
    end

    for (genvar p = 0; p < NumPorts; p++) begin : g_port
      a_two_cycles :
      assert property (@(posedge clk_i) disable iff (!rst_ni) ok_two_cycles[tile][p])
      else $fatal(1, "FAIL a_two_cycles: router %0d port %0d", tile, p);

      a_tt_state :
      assert property (@(posedge clk_i) disable iff (!rst_ni) ok_tt_state[tile][p])
      else $fatal(1, "FAIL a_tt_state: router %0d port %0d", tile, p);

      a_cut_out :
      assert property (@(posedge clk_i) disable iff (!rst_ni) ok_cut_out[tile][p])
      else $fatal(1, "FAIL a_cut_out: flit of a cut-off tile at router %0d port %0d", tile, p);

      a_cut_state :
      assert property (@(posedge clk_i) disable iff (!rst_ni) ok_cut_state[tile][p])
      else $fatal(1, "FAIL a_cut_state: router %0d port %0d", tile, p);

      a_edge :
      assert property (@(posedge clk_i) disable iff (!rst_ni) ok_edge[tile][p])
      else $fatal(1, "FAIL a_edge: router %0d port %0d", tile, p);

      for (genvar v = 0; v < NumVc; v++) begin : g_vc
        a_range :
        assert property (@(posedge clk_i) disable iff (!rst_ni) ok_range[tile][p][v])
        else $fatal(1, "FAIL a_range: router %0d port %0d vc %0d", tile, p, v);

        a_sum :
        assert property (@(posedge clk_i) disable iff (!rst_ni) ok_sum[tile][p][v])
        else $fatal(1, "FAIL a_sum: link credit sum, router %0d port %0d vc %0d", tile, p, v);

        a_owner :
        assert property (@(posedge clk_i) disable iff (!rst_ni) ok_owner[tile][p][v])
        else $fatal(1, "FAIL a_owner: router %0d port %0d vc %0d", tile, p, v);

        a_flight :
        assert property (@(posedge clk_i) disable iff (!rst_ni) ok_flight[tile][p][v])
        else $fatal(1, "FAIL a_flight: router %0d port %0d vc %0d", tile, p, v);

        a_pointers :
        assert property (@(posedge clk_i) disable iff (!rst_ni) ok_pointers[tile][p][v])
        else $fatal(1, "FAIL a_pointers: router %0d port %0d vc %0d", tile, p, v);
      end
    end
  end

  a_tt_history :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_tt_history)
  else $fatal(1, "FAIL a_tt_history");
`endif

endmodule
