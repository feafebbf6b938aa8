module ppn_regs_counters
  import ppn_pkg::*;
#(
    parameter ppn_pkg::ppn_cfg_t Cfg = ppn_pkg::PpnDefaultCfg,
    parameter int unsigned CountW = 16,
    localparam int unsigned NumCounters = 4
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  ppn_tile_stat_t                tile_stat_i   [MaxTiles],
    // clear one counter of one tile
    input  logic                          clear_i,
    input  logic           [ TileIdW-1:0] clear_tile_i,
    input  logic           [         1:0] clear_index_i,
    // read port
    input  logic           [ TileIdW-1:0] read_tile_i,
    input  logic           [         1:0] read_index_i,
    output logic           [  CountW-1:0] read_count_o,
    output logic           [        15:0] read_status_o,
    // summaries
    output logic           [MaxTiles-1:0] running_o,
    output logic           [MaxTiles-1:0] stopped_o,
    output logic           [MaxTiles-1:0] cut_off_o,
    output logic           [MaxTiles-1:0] fail_silent_o,
    output logic                          stopped_rise_o,
    output logic                          cut_off_rise_o
);

  localparam int unsigned NumTiles = num_tiles(Cfg);
  localparam logic [MaxTiles-1:0] TileMask = MaxTiles'((33'd1 << NumTiles) - 1);

  // counter order matches the register order from GUARD_VIOLATIONS on
  localparam int unsigned CountViolations = 0;
  localparam int unsigned CountBeDrops = 1;
  localparam int unsigned CountCollisions = 2;
  localparam int unsigned CountEccCorrected = 3;

  ppn_tile_stat_t stat_q[MaxTiles];
  logic [NumCounters-1:0] event_q[MaxTiles];
  logic [CountW-1:0] count_q[MaxTiles][NumCounters];

  // input stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < MaxTiles; t++) begin
        stat_q[t]  <= '0;
        event_q[t] <= '0;
      end
    end else begin
      for (int t = 0; t < NumTiles; t++) begin
        stat_q[t]                     <= tile_stat_i[t];
        event_q[t][CountViolations]   <= tile_stat_i[t].guard_event;
        event_q[t][CountBeDrops]      <= tile_stat_i[t].be_drop;
        event_q[t][CountCollisions]   <= tile_stat_i[t].collision;
        event_q[t][CountEccCorrected] <= tile_stat_i[t].ecc_corrected;
      end
    end
  end

  // saturating counters; an event on the clearing tick counts as the first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < MaxTiles; t++) begin
        for (int c = 0; c < NumCounters; c++) begin
          count_q[t][c] <= '0;
        end
      end
    end else begin
      for (int t = 0; t < NumTiles; t++) begin
        for (int c = 0; c < NumCounters; c++) begin
          if (clear_i && clear_tile_i == TileIdW'(t) && clear_index_i == 2'(c)) begin
            count_q[t][c] <= CountW'(event_q[t][c]);
          end else if (event_q[t][c] && count_q[t][c] != '1) begin
            count_q[t][c] <= count_q[t][c] + 1'b1;
          end
        end
      end
    end
  end

  // read port and summaries
  // only the TILE_STATUS fields of the stored status are read here
  /* verilator lint_off UNUSEDSIGNAL */
  ppn_tile_stat_t read_stat;
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_count_o = count_q[read_tile_i][read_index_i];
  assign read_stat = stat_q[read_tile_i];
  assign read_status_o = {
    7'd0,
    read_stat.cut_off,
    read_stat.tt_stopped,
    read_stat.fail_silent,
    read_stat.time_valid,
    read_stat.mode,
    read_stat.bank,
    read_stat.running
  };

  logic [MaxTiles-1:0] stopped_q;
  logic [MaxTiles-1:0] cut_off_q;

  always_comb begin
    for (int t = 0; t < MaxTiles; t++) begin
      running_o[t]     = stat_q[t].running;
      stopped_o[t]     = stat_q[t].tt_stopped;
      cut_off_o[t]     = stat_q[t].cut_off;
      fail_silent_o[t] = stat_q[t].fail_silent;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q <= '0;
      cut_off_q <= '0;
    end else begin
      stopped_q <= stopped_o;
      cut_off_q <= cut_off_o;
    end
  end

  assign stopped_rise_o = |(stopped_o & ~stopped_q);
  assign cut_off_rise_o = |(cut_off_o & ~cut_off_q);

`ifndef SYNTHESIS
  // the reset also disables the assertions
  /* verilator lint_off SYNCASYNCNET */
  a_clear_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> !$isunknown(
      {clear_tile_i, clear_index_i}
  ));
  a_absent_tiles_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (running_o & ~TileMask) == '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
