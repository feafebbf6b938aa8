module ppn_diag_counters
  import ppn_pkg::*;
  import ppn_diag_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic [   Lanes-1:0][SliceRes-1:0] charge_i,
    input  logic [   Lanes-1:0][         1:0] charge_cls_i,
    input  logic [   Lanes-1:0][ TileIdW-1:0] charge_src_i,
    input  logic [MaxTiles-1:0]               cand_i,
    input  logic                              snap_i,
    input  logic                              hold_i,
    output logic [SliceRes-1:0][   SuspW-1:0] count_o,
    output logic [SliceRes-1:0][   SuspW-1:0] count_cand_o,
    output logic [SliceRes-1:0][         1:0] cls_o,
    output logic [MaxTiles-1:0][SliceRes-1:0] source_o,
    output logic [MaxTiles-1:0]               source_any_o
);

  localparam int unsigned IncW = $clog2(Lanes + 1);
  localparam logic [SuspW-1:0] CountMax = '1;

  // Clear on the tick after an applied hand-over, so that the hand-over decision does not reach
  // these registers in the same tick. Nothing is charged on that tick, and the next hand-over
  // waits for the update walk, so the late clear loses no record.
  logic clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= snap_i && !hold_i;
    end
  end

  // per-resource counts and the class of the latest record that charged each. The second count
  // adds only the records of candidate sources, so that a stopped candidate's charges can be taken
  // back at the hand-over.
  logic [SliceRes-1:0][SuspW-1:0] count_q;
  logic [SliceRes-1:0][SuspW-1:0] count_cand_q;
  logic [SliceRes-1:0][1:0] cls_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '0;
      count_cand_q <= '0;
      cls_q        <= '0;
    end else begin
      for (int r = 0; r < SliceRes; r++) begin
        logic [IncW-1:0] inc;
        logic [IncW-1:0] inc_cand;
        logic [ SuspW:0] sum;
        logic [ SuspW:0] sum_cand;
        inc = '0;
        inc_cand = '0;
        for (int l = 0; l < Lanes; l++) begin
          inc = inc + IncW'(charge_i[l][r]);
          inc_cand = inc_cand + IncW'(charge_i[l][r] && cand_i[charge_src_i[l]]);
          if (charge_i[l][r]) begin
            cls_q[r] <= charge_cls_i[l];
          end
        end
        sum = {1'b0, count_q[r]} + (SuspW + 1)'(inc);
        sum_cand = {1'b0, count_cand_q[r]} + (SuspW + 1)'(inc_cand);
        if (clear_q) begin
          count_q[r]      <= '0;
          count_cand_q[r] <= '0;
        end else begin
          count_q[r]      <= sum[SuspW] ? CountMax : sum[SuspW-1:0];
          count_cand_q[r] <= sum_cand[SuspW] ? CountMax : sum_cand[SuspW-1:0];
        end
      end
    end
  end

  // resources charged by each source tile, for the sources that report a stopped cycle
  logic [MaxTiles-1:0][SliceRes-1:0] source_q;
  logic [MaxTiles-1:0][SliceRes-1:0] source_next;

  always_comb begin
    source_next = source_q;
    for (int l = 0; l < Lanes; l++) begin
      source_next[charge_src_i[l]] = source_next[charge_src_i[l]] | charge_i[l];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_q <= '0;
    end else if (clear_q) begin
      source_q <= '0;
    end else begin
      source_q <= source_next;
    end
  end

  // sources with a charge, registered for the hold decision at the hand-over
  logic [MaxTiles-1:0] source_any_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_any_q <= '0;
    end else if (clear_q) begin
      source_any_q <= '0;
    end else begin
      for (int t = 0; t < MaxTiles; t++) begin
        source_any_q[t] <= source_next[t] != '0;
      end
    end
  end

  assign count_o      = count_q;
  assign count_cand_o = count_cand_q;
  assign cls_o        = cls_q;
  assign source_o     = source_q;
  assign source_any_o = source_any_q;

`ifndef SYNTHESIS
  a_hold_at_snap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> snap_i);
  a_snap_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snap_i |-> charge_i == '0);
  a_clear_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_q |-> charge_i == '0 && !snap_i);

  // the per-source vectors together hold exactly the resources with a count
  logic [SliceRes-1:0] source_any;
  logic [SliceRes-1:0] counted;

  always_comb begin
    source_any = '0;
    for (int t = 0; t < MaxTiles; t++) begin
      source_any = source_any | source_q[t];
    end
    for (int r = 0; r < SliceRes; r++) begin
      counted[r] = count_q[r] != '0;
    end
  end

  a_source_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) source_any == counted);

  logic [MaxTiles-1:0] source_seen;

  always_comb begin
    for (int t = 0; t < MaxTiles; t++) begin
      source_seen[t] = source_q[t] != '0;
    end
  end

  a_source_any :
  assert property (@(posedge clk_i) disable iff (!rst_ni) source_any_q == source_seen);

  logic [SliceRes-1:0] cand_over;

  always_comb begin
    for (int r = 0; r < SliceRes; r++) begin
      cand_over[r] = count_cand_q[r] > count_q[r];
    end
  end

  a_cand_within_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cand_over == '0);
`endif

endmodule
