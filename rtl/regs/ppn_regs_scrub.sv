module ppn_regs_scrub
  import ppn_pkg::*;
  import ppn_regs_pkg::*;
#(
    parameter ppn_pkg::ppn_cfg_t Cfg = ppn_pkg::PpnDefaultCfg
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // register access, a write accepted on this tick
    input  logic                        write_i,
    input  logic         [ OffsetW-1:0] offset_i,
    input  logic         [        31:0] wdata_i,
    output logic         [        31:0] rdata_o,
    // config bus
    input  logic                        bus_free_i,
    output logic                        issue_o,
    output ppn_cfg_req_t                req_o,
    output logic                        busy_o,
    input  logic                        ack_i,
    input  logic                        err_i,
    // per-tile corrected pulses of each RAM, aligned with the acknowledge
    input  logic         [MaxTiles-1:0] entry_corrected_i,
    input  logic         [MaxTiles-1:0] window_corrected_i,
    output logic                        fatal_o
);

  localparam int unsigned NumTiles = num_tiles(Cfg);
  localparam int unsigned CountW = 16;
  localparam int unsigned IntervalW = 16;

  if (Cfg.bank_entries != 2 ** PtrW || Cfg.guard_windows != 2 ** PtrW) begin : g_shape_check
    $error("ppn_regs_scrub walks 2**PtrW entries and windows per bank");
  end

  // walk position: entry or window fastest, then bank, then RAM, then tile
  typedef struct packed {
    logic [TileIdW-1:0] tile;
    logic               window;
    logic               bank;
    logic [PtrW-1:0]    index;
  } pos_t;

  localparam pos_t LastPos = '{
      tile: TileIdW'(NumTiles - 1),
      window: 1'b1,
      bank: 1'b1,
      index: '1
  };

  logic                 enable_q;
  logic [IntervalW-1:0] interval_q;
  logic [IntervalW-1:0] timer_q;
  logic                 busy_q;
  pos_t                 pos_q;
  pos_t                 flight_q;
  logic [   CountW-1:0] corrected_q;
  logic [   CountW-1:0] fatal_q;
  logic                 last_valid_q;
  pos_t                 last_q;

  logic                 done;
  logic                 fatal;
  logic                 corrected;
  logic                 clear_corrected;
  logic                 clear_fatal;

  assign issue_o = enable_q && !busy_q && timer_q == '0 && bus_free_i;
  assign done = busy_q && ack_i;
  assign fatal = done && err_i;
  // only the RAM that was read can have corrected the scrub's word; a walker correction in the
  // other RAM of that tile on the same tick is not the scrub's
  assign corrected = done && !err_i && (flight_q.window ? window_corrected_i[flight_q.tile]
                                                        : entry_corrected_i[flight_q.tile]);
  assign clear_corrected = write_i && offset_i == RegScrubCorrected;
  assign clear_fatal = write_i && offset_i == RegScrubFatal;

  // settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q   <= 1'b0;
      interval_q <= '0;
    end else if (write_i && offset_i == RegScrubCtrl) begin
      enable_q   <= wdata_i[0];
      interval_q <= wdata_i[31:16];
    end
  end

  // walk and spacing; the timer runs while the read is out, so reads start INTERVAL ticks apart
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q  <= '0;
      busy_q   <= 1'b0;
      pos_q    <= '0;
      flight_q <= '0;
    end else begin
      if (issue_o) begin
        timer_q  <= interval_q == '0 ? '0 : interval_q - 1'b1;
        busy_q   <= 1'b1;
        flight_q <= pos_q;
        pos_q    <= pos_q == LastPos ? '0 : pos_q + 1'b1;
      end else begin
        if (timer_q != '0) begin
          timer_q <= timer_q - 1'b1;
        end
        if (done) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  // results; an event on the tick of a clear counts as the first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_q  <= '0;
      fatal_q      <= '0;
      last_valid_q <= 1'b0;
      last_q       <= '0;
      fatal_o      <= 1'b0;
    end else begin
      fatal_o <= fatal;
      if (clear_corrected) begin
        corrected_q <= CountW'(corrected);
      end else if (corrected && corrected_q != '1) begin
        corrected_q <= corrected_q + 1'b1;
      end
      if (clear_fatal) begin
        fatal_q <= CountW'(fatal);
      end else if (fatal && fatal_q != '1) begin
        fatal_q <= fatal_q + 1'b1;
      end
      if (fatal) begin
        last_valid_q <= 1'b1;
        last_q       <= flight_q;
      end
    end
  end

  always_comb begin
    req_o        = '0;
    req_o.valid  = 1'b1;
    req_o.tile   = pos_q.tile;
    req_o.target = pos_q.window ? 3'(CfgWindow) : 3'(CfgSched);
    req_o.addr   = {1'b0, pos_q.bank, pos_q.index};
  end

  assign busy_o = busy_q;

  // only the enable bit and the interval are stored
  logic unused_wdata;
  assign unused_wdata = ^wdata_i[15:1];

  always_comb begin
    unique case (offset_i)
      RegScrubCtrl: rdata_o = {interval_q, 15'd0, enable_q};
      RegScrubCorrected: rdata_o = 32'(corrected_q);
      RegScrubFatal: rdata_o = 32'(fatal_q);
      RegScrubLast: begin
        rdata_o = {
          last_valid_q, 11'd0, last_q.tile, 3'd0, last_q.window, 1'b0, last_q.bank, last_q.index
        };
      end
      default: rdata_o = '0;
    endcase
  end

`ifndef SYNTHESIS
  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_o |-> !busy_q);
  a_only_free_bus :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_o |-> bus_free_i);
  a_tile_exists :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(pos_q.tile) < NumTiles);
  a_walk_on_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !issue_o |=> $stable(pos_q));
`endif

endmodule
