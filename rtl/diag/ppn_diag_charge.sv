module ppn_diag_charge
  import ppn_pkg::*;
  import ppn_diag_pkg::*;
#(
    parameter ppn_cfg_t Cfg = PpnDefaultCfg
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic        [ Lanes-1:0]              lane_valid_i,
    input  ppn_record_t [ Lanes-1:0]              lane_i,
    input  logic        [MaxRes-1:0]              fence_i,
    output logic        [ Lanes-1:0][ MaxRes-1:0] charge_o,
    output logic        [ Lanes-1:0][        1:0] cls_o,
    output logic        [ Lanes-1:0][TileIdW-1:0] src_o
);

  typedef struct packed {
    logic [MaxRes-1:0]             fence;
    logic [Lanes-1:0][1:0]         cls;
    logic [Lanes-1:0][TileIdW-1:0] src;
  } side_t;

  // path decode, four records per tick
  logic [Lanes-1:0] path_valid;
  logic [Lanes-1:0][MaxRes-1:0] path;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    ppn_path_dec #(
        .Cfg(Cfg)
    ) u_path_dec (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(lane_valid_i[l]),
        .src_i  (lane_i[l].src),
        .route_i({TurnEject, lane_i[l].route}),
        .valid_o(path_valid[l]),
        .path_o (path[l])
    );
  end

  // side data travelling with the records
  side_t [PathDecLatency-1:0] side_q;
  side_t side_in;
  side_t side_out;

  always_comb begin
    side_in.fence = fence_i;
    for (int l = 0; l < Lanes; l++) begin
      side_in.cls[l] = lane_i[l].cls;
      side_in.src[l] = lane_i[l].src;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_q <= '0;
    end else begin
      side_q[0] <= side_in;
      for (int s = 1; s < PathDecLatency; s++) begin
        side_q[s] <= side_q[s-1];
      end
    end
  end

  assign side_out = side_q[PathDecLatency-1];

  // drop paths through a resource fenced when the report was taken
  logic [Lanes-1:0][MaxRes-1:0] charge_q;
  logic [Lanes-1:0][1:0] cls_q;
  logic [Lanes-1:0][TileIdW-1:0] src_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_q <= '0;
      cls_q    <= '0;
      src_q    <= '0;
    end else begin
      cls_q <= side_out.cls;
      src_q <= side_out.src;
      for (int l = 0; l < Lanes; l++) begin
        charge_q[l] <= (path_valid[l] && (path[l] & side_out.fence) == '0) ? path[l] : '0;
      end
    end
  end

  assign charge_o = charge_q;
  assign cls_o    = cls_q;
  assign src_o    = src_q;

`ifndef SYNTHESIS
  a_lanes_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(lane_valid_i));

  // the side data is taken as aligned with the decoder outputs
  a_side_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) path_valid == $past(
      lane_valid_i, PathDecLatency
  ));

  logic [MaxRes-1:0] fence_seen_q;
  logic [ Lanes-1:0] charge_fenced;

  always_ff @(posedge clk_i) begin
    fence_seen_q <= side_out.fence;
  end

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      charge_fenced[l] = (charge_q[l] & fence_seen_q) != '0;
    end
  end

  a_charge_unfenced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) charge_fenced == '0);
`endif

endmodule
