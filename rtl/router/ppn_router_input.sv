module ppn_router_input
  import ppn_pkg::*;
#(
    parameter  ppn_cfg_t    Cfg      = PpnDefaultCfg,
    parameter  int unsigned RouterId = 0,
    parameter  int unsigned Port     = 0,
    localparam int unsigned PortSelW = $clog2(NumPorts)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  ppn_flit_t                  in_flit_i,
    input  logic                       fence_i,
    output ppn_credit_t                credit_o,
    output logic                       tt_req_o,
    output logic        [PortSelW-1:0] tt_port_o,
    output ppn_flit_t                  tt_flit_o,
    output logic                       tt_close_req_o,
    output logic        [PortSelW-1:0] tt_close_port_o,
    input  logic                       tt_win_i,
    output logic        [   NumVc-1:0] va_req_o,
    output logic        [PortSelW-1:0] va_port_o      [NumVc],
    input  logic        [   NumVc-1:0] va_grant_i,
    output logic        [   NumVc-1:0] sa_req_o,
    output logic        [PortSelW-1:0] sa_port_o      [NumVc],
    output ppn_flit_t                  sa_flit_o      [NumVc],
    input  logic        [   NumVc-1:0] sa_grant_i,
    output logic                       be_drop_o,
    output logic                       route_error_o,
    output logic        [   NumVc-1:0] be_discard_o
);

  localparam int unsigned Depth = Cfg.vc_depth;
  localparam int unsigned IndexW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned IdleW = $clog2(BeWormTimeout);
  localparam logic [IndexW-1:0] LastPtr = IndexW'(Depth - 1);
  localparam logic [CountW-1:0] FullCount = CountW'(Depth);
  localparam logic [IdleW-1:0] IdleLimit = IdleW'(BeWormTimeout - 1);

  localparam int unsigned ColX = RouterId % Cfg.mesh_x;
  localparam int unsigned RowY = RouterId / Cfg.mesh_x;
  localparam bit IsLocal = (Port == int'(PortLocal));
  localparam logic [1:0] Heading = 2'((Port + 2) % 4);

  typedef struct packed {
    ppn_flit_t           flit;
    logic [PortSelW-1:0] port;
    logic                route_ok;
  } entry_t;

  function automatic logic on_mesh(logic [PortSelW-1:0] dir);
    unique case (dir)
      PortNorth: return RowY != 0;
      PortEast:  return ColX != Cfg.mesh_x - 1;
      PortSouth: return RowY != Cfg.mesh_y - 1;
      PortWest:  return ColX != 0;
      default:   return 1'b1;
    endcase
  endfunction

  // stage one
  ppn_flit_t stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= FlitIdle;
    end else begin
      stage_q <= fence_i ? FlitIdle : in_flit_i;
    end
  end

  // turn decode and route shift
  logic      [         1:0] code;
  logic                     rest_zero;
  logic      [PortSelW-1:0] dir;
  logic                     route_ok;
  ppn_flit_t                fwd_flit;

  assign code      = stage_q.data[1:0];
  assign rest_zero = stage_q.data[RouteW-1:2] == '0;

  always_comb begin
    if (IsLocal) begin
      dir = PortSelW'(code);
    end else if (code == TurnEject) begin
      dir = PortSelW'(PortLocal);
    end else begin
      dir = PortSelW'(turn_dir(Heading, code));
    end
  end

  // a head that is not ejected here must still carry the eject code of a later router
  assign route_ok = on_mesh(dir) && ((dir == PortSelW'(PortLocal)) || !rest_zero);

  always_comb begin
    fwd_flit = stage_q;
    if (stage_q.head) begin
      fwd_flit.data[RouteW-1:0] = route_shift(stage_q.data[RouteW-1:0]);
    end
  end

  // tt packet state
  logic                tt_flit;
  logic                tt_open_q;
  logic                tt_drop_q;
  logic [PortSelW-1:0] tt_port_q;
  logic                tt_route_error;

  assign tt_flit = stage_q.valid && (stage_q.cls == ClassTt);
  assign tt_route_error = tt_flit && stage_q.head && !route_ok;

  always_comb begin
    tt_req_o  = 1'b0;
    tt_port_o = tt_port_q;
    if (tt_flit && stage_q.head) begin
      tt_req_o  = route_ok;
      tt_port_o = dir;
    end else if (tt_flit && tt_open_q) begin
      tt_req_o = 1'b1;
    end
  end

  assign tt_flit_o       = fwd_flit;
  assign tt_close_req_o  = tt_open_q && (!tt_flit || stage_q.head);
  assign tt_close_port_o = tt_port_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tt_open_q <= 1'b0;
      tt_drop_q <= 1'b0;
      tt_port_q <= '0;
    end else begin
      if (tt_flit && stage_q.head) begin
        tt_open_q <= tt_req_o && tt_win_i && !stage_q.tail;
        tt_drop_q <= !(tt_req_o && tt_win_i) && !stage_q.tail;
        tt_port_q <= dir;
      end else if (tt_flit && tt_open_q) begin
        tt_open_q <= tt_win_i && !stage_q.tail;
        tt_drop_q <= !tt_win_i && !stage_q.tail;
      end else if (tt_flit && tt_drop_q) begin
        tt_drop_q <= !stage_q.tail;
      end else if (!tt_flit) begin
        tt_open_q <= 1'b0;
        tt_drop_q <= 1'b0;
      end
    end
  end

  // be virtual channels
  entry_t                buffer_q          [NumVc] [Depth];
  logic   [  IndexW-1:0] write_ptr_q       [NumVc];
  logic   [  IndexW-1:0] last_ptr_q        [NumVc];
  logic   [  IndexW-1:0] read_ptr_q        [NumVc];
  logic   [  CountW-1:0] count_q           [NumVc];
  logic   [  CountW-1:0] remaining         [NumVc];
  logic   [   IdleW-1:0] idle_q            [NumVc];
  logic   [   NumVc-1:0] open_q;
  logic   [   NumVc-1:0] route_valid_q;
  logic   [PortSelW-1:0] route_port_q      [NumVc];
  logic   [   NumVc-1:0] close_tail_q;

  logic   [   NumVc-1:0] arrive;
  logic   [   NumVc-1:0] accept;
  logic   [   NumVc-1:0] drop;
  logic   [   NumVc-1:0] close_before;
  logic   [   NumVc-1:0] close_after;
  logic   [   NumVc-1:0] open_mid;
  logic   [   NumVc-1:0] timeout;
  logic   [   NumVc-1:0] mark_last;
  logic   [   NumVc-1:0] set_close_tail;
  logic   [   NumVc-1:0] discard;
  logic   [   NumVc-1:0] pop;
  logic   [   NumVc-1:0] release_route;
  logic   [   NumVc-1:0] front_route_error;
  entry_t                front             [NumVc];
  entry_t                write_entry;

  always_comb begin
    write_entry.flit     = fwd_flit;
    write_entry.port     = dir;
    write_entry.route_ok = route_ok;
    for (int v = 0; v < NumVc; v++) begin
      arrive[v]  = stage_q.valid && (stage_q.cls == ClassBe) && (stage_q.vc == 1'(v));
      accept[v]  = arrive[v] && (count_q[v] != FullCount);
      drop[v]    = arrive[v] && (count_q[v] == FullCount);
      timeout[v] = open_q[v] && !arrive[v] && (idle_q[v] == IdleLimit);
      front[v]   = buffer_q[v][read_ptr_q[v]];
    end
  end

  // front of each vc
  always_comb begin
    for (int v = 0; v < NumVc; v++) begin
      va_req_o[v]          = 1'b0;
      va_port_o[v]         = front[v].port;
      sa_req_o[v]          = 1'b0;
      sa_port_o[v]         = route_port_q[v];
      sa_flit_o[v]         = front[v].flit;
      sa_flit_o[v].vc      = 1'(v);
      discard[v]           = 1'b0;
      front_route_error[v] = 1'b0;
      if (close_tail_q[v]) begin
        sa_req_o[v]         = route_valid_q[v];
        sa_flit_o[v]        = FlitIdle;
        sa_flit_o[v].valid  = 1'b1;
        sa_flit_o[v].cls    = ClassBe;
        sa_flit_o[v].tail   = 1'b1;
        sa_flit_o[v].poison = 1'b1;
        sa_flit_o[v].vc     = 1'(v);
      end else if (count_q[v] != '0) begin
        if (front[v].flit.head && !route_valid_q[v]) begin
          va_req_o[v]          = front[v].route_ok;
          discard[v]           = !front[v].route_ok;
          front_route_error[v] = !front[v].route_ok;
        end else if (route_valid_q[v]) begin
          sa_req_o[v] = 1'b1;
        end else begin
          discard[v] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int v = 0; v < NumVc; v++) begin
      pop[v]           = discard[v] || (sa_grant_i[v] && !close_tail_q[v]);
      release_route[v] = sa_grant_i[v] && sa_flit_o[v].tail;
      remaining[v]     = count_q[v] - CountW'(pop[v]);
    end
  end

  // worm closing
  // a new head ends the previous worm before the head is written, while a fence or the
  // idle timeout ends the worm after this cycle's flit
  always_comb begin
    for (int v = 0; v < NumVc; v++) begin
      close_before[v] = arrive[v] && stage_q.head && open_q[v];
      if (arrive[v] && stage_q.head) begin
        open_mid[v] = accept[v] && !stage_q.tail;
      end else begin
        open_mid[v] = open_q[v] && !(accept[v] && stage_q.tail);
      end
      close_after[v] = open_mid[v] && (fence_i || timeout[v]);
      mark_last[v] = (remaining[v] != '0) && (close_before[v] || (close_after[v] && !accept[v]));
      set_close_tail[v] = (remaining[v] == '0) && route_valid_q[v] && !release_route[v] &&
          (close_before[v] || (close_after[v] && !accept[v]));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int v = 0; v < NumVc; v++) begin
      if (mark_last[v]) begin
        buffer_q[v][last_ptr_q[v]].flit.tail   <= 1'b1;
        buffer_q[v][last_ptr_q[v]].flit.poison <= 1'b1;
      end
      if (accept[v]) begin
        buffer_q[v][write_ptr_q[v]] <= write_entry;
        if (close_after[v]) begin
          buffer_q[v][write_ptr_q[v]].flit.tail   <= 1'b1;
          buffer_q[v][write_ptr_q[v]].flit.poison <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int v = 0; v < NumVc; v++) begin
        write_ptr_q[v]  <= '0;
        last_ptr_q[v]   <= LastPtr;
        read_ptr_q[v]   <= '0;
        count_q[v]      <= '0;
        idle_q[v]       <= '0;
        route_port_q[v] <= '0;
      end
      open_q        <= '0;
      route_valid_q <= '0;
      close_tail_q  <= '0;
    end else begin
      for (int v = 0; v < NumVc; v++) begin
        if (accept[v]) begin
          last_ptr_q[v]  <= write_ptr_q[v];
          write_ptr_q[v] <= (write_ptr_q[v] == LastPtr) ? '0 : write_ptr_q[v] + 1'b1;
        end
        if (pop[v]) begin
          read_ptr_q[v] <= (read_ptr_q[v] == LastPtr) ? '0 : read_ptr_q[v] + 1'b1;
        end
        count_q[v] <= remaining[v] + CountW'(accept[v]);
        open_q[v]  <= open_mid[v] && !close_after[v];
        // a worm blocked downstream still holds flits here; only a drained worm that
        // waits for upstream flits counts toward the timeout
        if (open_mid[v] && !close_after[v] && !arrive[v] && count_q[v] == '0) begin
          idle_q[v] <= idle_q[v] + 1'b1;
        end else begin
          idle_q[v] <= '0;
        end
        if (va_grant_i[v]) begin
          route_valid_q[v] <= 1'b1;
          route_port_q[v]  <= front[v].port;
        end else if (release_route[v]) begin
          route_valid_q[v] <= 1'b0;
        end
        if (set_close_tail[v]) begin
          close_tail_q[v] <= 1'b1;
        end else if (sa_grant_i[v] || !route_valid_q[v]) begin
          close_tail_q[v] <= 1'b0;
        end
      end
    end
  end

  // credits and empty levels to the upstream router, registered
  ppn_credit_t credit_d;

  always_comb begin
    for (int v = 0; v < NumVc; v++) begin
      credit_d.credit[v] = pop[v];
      credit_d.empty[v]  = (remaining[v] + CountW'(accept[v])) == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_o <= '{credit: '0, empty: '1};
    end else begin
      credit_o <= credit_d;
    end
  end

  assign be_drop_o     = |drop;
  assign route_error_o = tt_route_error || (|front_route_error);
  assign be_discard_o  = discard;

`ifndef SYNTHESIS
  for (genvar v = 0; v < NumVc; v++) begin : g_vc_assert
    a_no_write_when_full :
    assert property (@(posedge clk_i) disable iff (!rst_ni) accept[v] |-> count_q[v] < FullCount);

    a_no_pop_when_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop[v] |-> count_q[v] != '0);

    a_grant_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sa_grant_i[v] |-> sa_req_o[v]);

    a_route_grant_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni) va_grant_i[v] |-> va_req_o[v]);

    a_close_tail_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) set_close_tail[v] |-> !close_tail_q[v]);

    a_close_tail_has_route :
    assert property (@(posedge clk_i) disable iff (!rst_ni) close_tail_q[v] |-> route_valid_q[v]);

    a_count_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q[v] <= FullCount);
  end

  a_one_switch_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sa_grant_i));

  a_tt_win_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tt_win_i |-> tt_req_o);
`endif

endmodule
