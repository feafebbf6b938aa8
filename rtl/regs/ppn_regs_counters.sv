module ppn_regs_counters
  import ppn_pkg::*;
  import ppn_regs_pkg::*;
#(
    parameter ppn_pkg::ppn_cfg_t Cfg = ppn_pkg::PpnDefaultCfg,
    parameter int unsigned CountW = 16,
    localparam int unsigned IndexW = $clog2(NumTileCounters)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  ppn_tile_stat_t                tile_stat_i       [MaxTiles],
    // clear one counter of one tile
    input  logic                          clear_i,
    input  logic           [ TileIdW-1:0] clear_tile_i,
    input  logic           [  IndexW-1:0] clear_index_i,
    // read port
    input  logic           [ TileIdW-1:0] read_tile_i,
    input  logic           [  IndexW-1:0] read_index_i,
    output logic           [  CountW-1:0] read_count_o,
    output logic           [        15:0] read_status_o,
    output logic                          read_quiescent_o,
    // summaries
    output logic           [MaxTiles-1:0] running_o,
    output logic           [MaxTiles-1:0] stopped_o,
    output logic           [MaxTiles-1:0] cut_off_o,
    output logic           [MaxTiles-1:0] fail_silent_o,
    output logic                          stopped_rise_o,
    output logic                          cut_off_rise_o,
    output logic                          power_event_o,
    output logic                          mon_overrun_o,
    output logic                          decision_lost_o,
    // ecc corrections by RAM, one tick after the tile reported them
    output logic           [MaxTiles-1:0] entry_corrected_o,
    output logic           [MaxTiles-1:0] window_corrected_o
);

  localparam int unsigned NumTiles = num_tiles(Cfg);
  localparam int unsigned AmountW = DiscardCountW;
  localparam logic [MaxTiles-1:0] TileMask = MaxTiles'((33'd1 << NumTiles) - 1);

  ppn_tile_stat_t stat_q[MaxTiles];
  logic [NumTileCounters-1:0][AmountW-1:0] event_q[MaxTiles];
  logic [CountW-1:0] count_q[MaxTiles][NumTileCounters];

  // input stage; BE drops, BE discards and schedule errors come as counts, every other event as a pulse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < MaxTiles; t++) begin
        stat_q[t]  <= '0;
        event_q[t] <= '0;
      end
    end else begin
      for (int t = 0; t < NumTiles; t++) begin
        stat_q[t] <= tile_stat_i[t];
        event_q[t][CountViolations] <= AmountW'(tile_stat_i[t].guard_event);
        event_q[t][CountBeDrops] <= AmountW'(tile_stat_i[t].be_drops);
        event_q[t][CountCollisions] <= AmountW'(tile_stat_i[t].collision);
        event_q[t][CountEccCorrected]  <= AmountW'(tile_stat_i[t].ecc_corrected_entry)
                                        + AmountW'(tile_stat_i[t].ecc_corrected_window);
        event_q[t][CountMonFails] <= AmountW'(tile_stat_i[t].mon_fail);
        event_q[t][CountMonOverruns] <= AmountW'(tile_stat_i[t].mon_overrun);
        event_q[t][CountPwrDenies] <= AmountW'(tile_stat_i[t].pwr_deny);
        event_q[t][CountPwrTimeouts] <= AmountW'(tile_stat_i[t].pwr_timeout);
        event_q[t][CountDecisionsLost] <= AmountW'(tile_stat_i[t].decision_lost);
        event_q[t][CountSchedErrors] <= AmountW'(tile_stat_i[t].sched_errors);
        event_q[t][CountRouteErrors] <= AmountW'(tile_stat_i[t].route_error);
        event_q[t][CountBeDiscards] <= tile_stat_i[t].be_discards;
        event_q[t][CountBeRejects] <= AmountW'(tile_stat_i[t].be_reject);
        event_q[t][CountSingleCopy] <= AmountW'(tile_stat_i[t].single_copy);
      end
    end
  end

  // saturating counters; events on the clearing tick count as the first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < MaxTiles; t++) begin
        for (int c = 0; c < NumTileCounters; c++) begin
          count_q[t][c] <= '0;
        end
      end
    end else begin
      for (int t = 0; t < NumTiles; t++) begin
        for (int c = 0; c < NumTileCounters; c++) begin
          logic [CountW:0] sum;
          sum = {1'b0, count_q[t][c]} + (CountW + 1)'(event_q[t][c]);
          if (clear_i && clear_tile_i == TileIdW'(t) && clear_index_i == IndexW'(c)) begin
            count_q[t][c] <= CountW'(event_q[t][c]);
          end else if (sum[CountW]) begin
            count_q[t][c] <= '1;
          end else begin
            count_q[t][c] <= sum[CountW-1:0];
          end
        end
      end
    end
  end

  // read port and summaries
  // only the TILE_STATUS and PWR_STATE fields of the stored status are read here
  /* verilator lint_off UNUSEDSIGNAL */
  ppn_tile_stat_t read_stat;
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_count_o = 32'(read_index_i) < NumTileCounters ? count_q[read_tile_i][read_index_i] : '0;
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
  assign read_quiescent_o = read_stat.quiescent;

  logic [MaxTiles-1:0] stopped_q;
  logic [MaxTiles-1:0] cut_off_q;

  always_comb begin
    for (int t = 0; t < MaxTiles; t++) begin
      running_o[t]          = stat_q[t].running;
      stopped_o[t]          = stat_q[t].tt_stopped;
      cut_off_o[t]          = stat_q[t].cut_off;
      fail_silent_o[t]      = stat_q[t].fail_silent;
      entry_corrected_o[t]  = stat_q[t].ecc_corrected_entry;
      window_corrected_o[t] = stat_q[t].ecc_corrected_window;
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

  always_comb begin
    power_event_o   = 1'b0;
    mon_overrun_o   = 1'b0;
    decision_lost_o = 1'b0;
    for (int t = 0; t < MaxTiles; t++) begin
      power_event_o = power_event_o || event_q[t][CountPwrDenies] != '0
                   || event_q[t][CountPwrTimeouts] != '0;
      mon_overrun_o = mon_overrun_o || event_q[t][CountMonOverruns] != '0;
      decision_lost_o = decision_lost_o || event_q[t][CountDecisionsLost] != '0;
    end
  end

`ifndef SYNTHESIS
  a_clear_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> !$isunknown(
      {clear_tile_i, clear_index_i}
  ));
  a_clear_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   clear_i |-> 32'(clear_index_i) < NumTileCounters);
  a_absent_tiles_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (running_o & ~TileMask) == '0);
`endif

endmodule
