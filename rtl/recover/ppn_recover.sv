module ppn_recover
  import ppn_pkg::*;
  import ppn_diag_pkg::*;
#(
    parameter ppn_cfg_t Cfg = PpnDefaultCfg
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  ppn_diag_name_t                         named_i,
    input  ppn_diag_group_t                        group_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the manual fence fields are used here
    input  ppn_mgr_cfg_t                           cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [MaxRes-1:0][CtxW-1:0] event_table_i,
    input  logic            [   TickW:0]           cycle_i,
    output logic            [MaxRes-1:0]           fence_o,
    output logic            [  CtxW-1:0]           fault_field_o,
    output ppn_log_t                               log_o,
    output logic                                   fenced_o,
    output logic                                   ambiguous_o,
    output logic                                   refused_o,
    output ppn_diag_name_t                         named_o,
    output ppn_diag_group_t                        group_o
);

  localparam logic [MaxRes-1:0] Present = res_present(Cfg);
  localparam int unsigned TileA = Cfg.mgr_tile_a;
  localparam int unsigned TileB = Cfg.mgr_tile_b;
  localparam int unsigned RouterA = RouterResBase + TileA;
  localparam int unsigned RouterB = RouterResBase + TileB;
  localparam int unsigned LogDepth = 8;
  localparam int unsigned LogIndexW = $clog2(LogDepth);
  localparam int unsigned LogPtrW = LogIndexW + 1;
  localparam int unsigned LogNew = GroupMax + 2;
  localparam int unsigned SlotW = $clog2(LogNew + 1);

  // fence bits of the attachments: {router B, tile B, router A, tile A}
  function automatic logic both_cut(logic [3:0] attach);
    return (attach[0] || attach[1]) && (attach[2] || attach[3]);
  endfunction

  logic [MaxRes-1:0] fence_q;
  logic [CtxW-1:0] fault_q;
  ppn_diag_name_t named_q;
  ppn_diag_group_t logged_q;
  logic fenced_q;
  logic ambiguous_q;
  logic refused_q;

  // name from diagnosis first, then the manual set and clear
  logic [MaxRes-1:0] name_bit;
  logic [MaxRes-1:0] manual_bit;
  logic [MaxRes-1:0] with_name;
  logic [MaxRes-1:0] with_manual;
  logic [MaxRes-1:0] fence_named;
  logic [MaxRes-1:0] fence_next;
  logic manual_ok;
  logic name_refused;
  logic manual_refused;
  logic group_new;

  always_comb begin
    name_bit = '0;
    name_bit[named_i.resource] = 1'b1;
    manual_bit = '0;
    manual_bit[cfg_i.fence_id] = 1'b1;
  end

  assign manual_ok = int'(cfg_i.fence_id) < MaxRes && (manual_bit & Present) != '0;
  assign with_name = fence_q | name_bit;
  assign name_refused = named_i.valid && both_cut(
      {with_name[RouterB], with_name[TileB], with_name[RouterA], with_name[TileA]}
  );
  assign fence_named = (named_i.valid && !name_refused) ? with_name : fence_q;
  assign with_manual = fence_named | manual_bit;
  assign manual_refused = cfg_i.fence_set && manual_ok && both_cut(
      {with_manual[RouterB], with_manual[TileB], with_manual[RouterA], with_manual[TileA]}
  );

  always_comb begin
    fence_next = fence_named;
    if (cfg_i.fence_set && manual_ok && !manual_refused) begin
      fence_next = fence_next | manual_bit;
    end
    if (cfg_i.fence_clear && manual_ok) begin
      fence_next = fence_next & ~manual_bit;
    end
  end

  // a group is logged when its members differ from the last logged group
  always_comb begin
    group_new = !logged_q.valid || group_i.count != logged_q.count;
    for (int i = 0; i < GroupMax; i++) begin
      logic found;
      found = 1'b0;
      for (int j = 0; j < GroupMax; j++) begin
        if (j < int'(logged_q.count) && group_i.ids[i] == logged_q.ids[j]) begin
          found = 1'b1;
        end
      end
      if (i < int'(group_i.count) && !found) begin
        group_new = 1'b1;
      end
    end
    group_new = group_new && group_i.valid;
  end

  // fault field of the fence being registered
  logic [CtxW-1:0] fault_next;

  always_comb begin
    fault_next = '0;
    for (int r = 0; r < MaxRes; r++) begin
      if (fence_next[r]) begin
        fault_next = fault_next | event_table_i[r];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q     <= '0;
      fault_q     <= '0;
      named_q     <= '0;
      logged_q    <= '0;
      fenced_q    <= 1'b0;
      ambiguous_q <= 1'b0;
      refused_q   <= 1'b0;
    end else begin
      fence_q     <= fence_next;
      fault_q     <= fault_next;
      fenced_q    <= named_i.valid && !name_refused;
      ambiguous_q <= group_new;
      refused_q   <= name_refused || manual_refused;
      if (named_i.valid) begin
        named_q <= named_i;
      end
      if (group_new) begin
        logged_q <= group_i;
      end
    end
  end

  // log entries of this tick in order: name, group members, manual fence
  ppn_log_t [LogNew-1:0] entry;

  always_comb begin
    entry = '0;
    entry[0].valid = named_i.valid;
    entry[0].cls = name_refused ? LogFenceRefused : named_i.cls;
    entry[0].resource = named_i.resource;
    for (int i = 0; i < GroupMax; i++) begin
      entry[1+i].valid = group_new && i < int'(group_i.count);
      entry[1+i].cls = LogAmbiguous;
      entry[1+i].resource = group_i.ids[i];
    end
    entry[LogNew-1].valid = cfg_i.fence_set && manual_ok;
    entry[LogNew-1].cls = manual_refused ? LogFenceRefused : LogManualFence;
    entry[LogNew-1].resource = cfg_i.fence_id;
    for (int i = 0; i < LogNew; i++) begin
      entry[i].cycle = cycle_i;
    end
  end

  // log queue, several pushes per tick and one entry out per tick
  ppn_log_t log_mem_q[LogDepth];
  logic [LogPtrW-1:0] log_wr_q;
  logic [LogPtrW-1:0] log_rd_q;
  ppn_log_t log_q;
  logic [LogPtrW-1:0] log_used;
  logic [LogNew-1:0][SlotW-1:0] slot;
  logic [SlotW-1:0] pushes;

  assign log_used = log_wr_q - log_rd_q;

  always_comb begin
    pushes = '0;
    for (int i = 0; i < LogNew; i++) begin
      slot[i] = pushes;
      pushes  = pushes + SlotW'(entry[i].valid);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < LogNew; i++) begin
      if (entry[i].valid) begin
        log_mem_q[LogIndexW'(log_wr_q)+LogIndexW'(slot[i])] <= entry[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_wr_q <= '0;
      log_rd_q <= '0;
      log_q    <= '0;
    end else begin
      log_wr_q <= log_wr_q + LogPtrW'(pushes);
      log_q    <= '0;
      if (log_used != '0) begin
        log_q    <= log_mem_q[LogIndexW'(log_rd_q)];
        log_rd_q <= log_rd_q + 1'b1;
      end
    end
  end

  assign fence_o       = fence_q;
  assign fault_field_o = fault_q;
  assign log_o         = log_q;
  assign fenced_o      = fenced_q;
  assign ambiguous_o   = ambiguous_q;
  assign refused_o     = refused_q;
  assign named_o       = named_q;
  assign group_o       = logged_q;

`ifndef SYNTHESIS
  // assertions sample the reset on the clock, which verilator takes for a synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  a_attachment_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !both_cut(
      {fence_o[RouterB], fence_o[TileB], fence_o[RouterA], fence_o[TileA]}
  ));
  a_log_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      LogPtrW'(pushes) + log_used <= LogPtrW'(LogDepth));
  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(named_i.valid && group_i.valid));
  a_set_or_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cfg_i.fence_set && cfg_i.fence_clear));
  a_group_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_i.valid |-> group_i.count == 2'd2 || group_i.count == 2'd3);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
