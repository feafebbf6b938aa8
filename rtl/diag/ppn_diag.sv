module ppn_diag
  import ppn_pkg::*;
  import ppn_diag_pkg::*;
#(
    parameter ppn_cfg_t Cfg = PpnDefaultCfg
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  ppn_msg_rx_t                         report_a_i,
    input  ppn_msg_rx_t                         report_b_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // only running, boundary and tick are needed
    input  ppn_time_t                           time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                bank_i,
    input  ppn_mgr_cfg_t                        cfg_i,
    input  logic             [      MaxRes-1:0] fence_i,
    input  logic                                fenced_i,
    output ppn_diag_name_t                      named_o,
    output ppn_diag_group_t                     group_o,
    output ppn_diag_events_t                    report_events_o,
    output logic             [      MaxRes-1:0] charged_o,
    output logic                                charged_valid_o,
    output logic             [RecordCountW-1:0] records_o,
    input  logic             [      ResIdW-1:0] susp_addr_i,
    output logic             [       SuspW-1:0] susp_o
);

  // intake window and evaluation tick of the running bank
  logic [TickW-1:0] eval_tick;
  logic open;
  logic boundary;
  logic eval;

  assign eval_tick = bank_i ? cfg_i.eval_tick1 : cfg_i.eval_tick0;
  assign open = time_i.running && time_i.tick < eval_tick;
  assign boundary = time_i.running && time_i.boundary;
  assign eval = time_i.running && time_i.tick == eval_tick;

  // a lifted fence masks its resource until the second boundary after the fall
  localparam int unsigned MaskW = 2;
  localparam logic [MaskW-1:0] MaskCycles = MaskW'(2);

  logic [MaxRes-1:0] fence_prev_q;
  logic [MaxRes-1:0][MaskW-1:0] mask_q;
  logic [MaxRes-1:0] lifted;
  logic [MaxRes-1:0] masked;
  logic [MaxRes-1:0] blocked;

  // recovery applies a name and then a FENCE_CLEAR of it on one tick, so that fence never
  // shows on fence_i; the fenced pulse on the next tick says the name was not refused
  logic meet_q;
  logic [ResIdW-1:0] meet_res_q;
  logic meet;

  assign meet = meet_q && fenced_i;

  always_comb begin
    for (int r = 0; r < MaxRes; r++) begin
      lifted[r] = fence_prev_q[r] && !fence_i[r];
      if (meet && int'(meet_res_q) == r) lifted[r] = 1'b1;
      masked[r] = lifted[r] || mask_q[r] == MaskCycles || (mask_q[r] != '0 && !boundary);
    end
  end

  assign blocked = fence_i | masked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_prev_q <= '0;
      mask_q       <= '0;
      meet_q       <= 1'b0;
      meet_res_q   <= '0;
    end else begin
      fence_prev_q <= fence_i;
      meet_q       <= named_o.valid && cfg_i.fence_clear && cfg_i.fence_id == named_o.resource;
      meet_res_q   <= named_o.resource;
      for (int r = 0; r < MaxRes; r++) begin
        if (lifted[r]) begin
          mask_q[r] <= MaskCycles;
        end else if (boundary && mask_q[r] != '0) begin
          mask_q[r] <= mask_q[r] - 1'b1;
        end
      end
    end
  end

  logic push_a;
  logic push_b;
  ppn_diag_entry_t entry_a;
  ppn_diag_entry_t entry_b;
  logic [QueueFreeW-1:0] free;
  logic [MaxRes-1:0] good;
  logic [MaxTiles-1:0] stopped;
  logic [MaxTiles-1:0] silent;
  logic [MaxTiles-1:0][MaxRes-1:0] source;
  logic [MaxTiles-1:0] source_any;
  logic snap;
  logic hold;
  logic ready;
  logic [MaxTiles-1:0] cand;
  logic [MaxRes-1:0][SuspW-1:0] count;
  logic [MaxRes-1:0][SuspW-1:0] count_cand;
  logic [MaxRes-1:0][1:0] cls;
  logic [Lanes-1:0] lane_valid;
  ppn_record_t [Lanes-1:0] lane;
  logic [MaxRes-1:0] lane_fence;
  logic [Lanes-1:0][MaxRes-1:0] charge;
  logic [Lanes-1:0][1:0] charge_cls;
  logic [Lanes-1:0][TileIdW-1:0] charge_src;
  logic [CountSlices-1:0][MaxTiles-1:0] slice_any;

  if (MaxRes % CountSlices != 0) begin : g_slice_check
    $error("ppn_diag needs the resources in equal counter slices");
  end

  ppn_diag_intake u_intake (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .report_a_i(report_a_i),
      .report_b_i(report_b_i),
      .open_i    (open),
      .boundary_i(boundary),
      .eval_i    (eval),
      .fence_i   (blocked),
      .free_i    (free),
      .push_a_o  (push_a),
      .push_b_o  (push_b),
      .entry_a_o (entry_a),
      .entry_b_o (entry_b),
      .good_o    (good),
      .stopped_o (stopped),
      .silent_o  (silent),
      .events_o  (report_events_o),
      .records_o (records_o)
  );

  ppn_diag_queue u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_a_i    (push_a),
      .push_b_i    (push_b),
      .entry_a_i   (entry_a),
      .entry_b_i   (entry_b),
      .free_o      (free),
      .eval_i      (eval),
      .ready_i     (ready),
      .snap_o      (snap),
      .lane_valid_o(lane_valid),
      .lane_o      (lane),
      .fence_o     (lane_fence)
  );

  ppn_diag_charge #(
      .Cfg(Cfg)
  ) u_charge (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lane_valid_i(lane_valid),
      .lane_i      (lane),
      .fence_i     (lane_fence),
      .charge_o    (charge),
      .cls_o       (charge_cls),
      .src_o       (charge_src)
  );

  // counters in slices of the resource ids
  for (genvar s = 0; s < CountSlices; s++) begin : g_slice
    logic [Lanes-1:0][SliceRes-1:0] slice_charge;
    logic [MaxTiles-1:0][SliceRes-1:0] slice_source;

    for (genvar l = 0; l < Lanes; l++) begin : g_lane
      assign slice_charge[l] = charge[l][SliceRes*s+:SliceRes];
    end

    ppn_diag_counters u_counters (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .charge_i    (slice_charge),
        .charge_cls_i(charge_cls),
        .charge_src_i(charge_src),
        .cand_i      (cand),
        .snap_i      (snap),
        .hold_i      (hold),
        .count_o     (count[SliceRes*s+:SliceRes]),
        .count_cand_o(count_cand[SliceRes*s+:SliceRes]),
        .cls_o       (cls[SliceRes*s+:SliceRes]),
        .source_o    (slice_source),
        .source_any_o(slice_any[s])
    );

    for (genvar t = 0; t < MaxTiles; t++) begin : g_source
      assign source[t][SliceRes*s+:SliceRes] = slice_source[t];
    end
  end

  always_comb begin
    source_any = '0;
    for (int s = 0; s < CountSlices; s++) begin
      source_any = source_any | slice_any[s];
    end
  end

  ppn_diag_eval #(
      .Cfg(Cfg)
  ) u_eval (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .eval_i         (eval),
      .good_i         (good),
      .stopped_i      (stopped),
      .silent_i       (silent),
      .fence_i        (blocked),
      .lifted_i       (lifted),
      .snap_i         (snap),
      .hold_o         (hold),
      .ready_o        (ready),
      .cand_o         (cand),
      .count_i        (count),
      .count_cand_i   (count_cand),
      .cls_i          (cls),
      .source_i       (source),
      .source_any_i   (source_any),
      .susp_addr_i    (susp_addr_i),
      .susp_o         (susp_o),
      .named_o        (named_o),
      .group_o        (group_o),
      .charged_o      (charged_o),
      .charged_valid_o(charged_valid_o)
  );

`ifndef SYNTHESIS
  // assertions sample the reset on the clock, which verilator takes for a synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  a_inputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {report_a_i.valid, report_b_i.valid, time_i.running}
  ));
  a_charged_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) charged_valid_o |=> !charged_valid_o);

  // a mask lasts from the fall to the second boundary after it
  logic [MaxRes-1:0] mask_over;

  always_comb begin
    for (int r = 0; r < MaxRes; r++) begin
      mask_over[r] = mask_q[r] > MaskCycles;
    end
  end

  a_mask_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mask_over == '0);
  a_mask_from_fall :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lifted & ~masked) == '0);
  a_mask_to_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) boundary || ($past(
      masked
  ) & ~masked) == '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
