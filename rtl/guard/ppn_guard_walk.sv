module ppn_guard_walk
  import ppn_pkg::*;
#(
    parameter ppn_pkg::ppn_cfg_t Cfg    = ppn_pkg::PpnDefaultCfg,
    parameter int unsigned       TileId = 0
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // the walk needs tick, boundary and running, not the cycle count or now
    input  ppn_time_t                time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [ModeW-1:0] mode_i,
    input  logic                     bank_i,
    input  ppn_cfg_req_t             cfg_req_i,
    output ppn_cfg_rsp_t             cfg_rsp_o,
    output logic                     window_open_o,
    output logic                     ecc_corrected_o,
    output logic                     ecc_fatal_o
);

  localparam int unsigned WinIdxW = PtrW;
  localparam int unsigned RamDepth = 2 ** BankAddrW;
  localparam int unsigned EndW = TickW + 1;

  if (Cfg.guard_windows != 2 ** WinIdxW) begin : g_windows_check
    $error("ppn_guard_walk expects guard_windows == 1024");
  end

  typedef struct packed {
    logic [EndW-1:0]  finish;
    logic [TickW-1:0] start;
  } slot_t;

  typedef struct packed {
    logic            valid;
    logic            write;
    logic [2:0]      target;
    logic [11:0]     addr;
    logic [WinW-1:0] wdata;
  } cfg_pend_t;

  // roots per bank and mode
  logic [1:0][NumModes-1:0][WinIdxW-1:0] root_q;

  // window ram port
  logic ram_req;
  logic ram_we;
  logic [BankAddrW-1:0] ram_addr;
  logic [WinW-1:0] ram_wdata;
  logic [WinCodeW-1:0] ram_wcode;
  logic [WinCodeW-1:0] ram_rcode;

  ppn_ram_sp #(
      .Depth(RamDepth),
      .Width(WinCodeW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wcode),
      .rdata_o(ram_rcode)
  );

  ppn_secded_enc #(
      .DataW(WinW)
  ) u_enc (
      .data_i(ram_wdata),
      .code_o(ram_wcode)
  );

  logic [WinW-1:0] read_data;
  logic read_single;
  logic read_double;
  /* verilator lint_off UNUSEDSIGNAL */
  // the syndrome is only of use to a debugger
  logic [WinCheckW-1:0] read_syndrome;
  /* verilator lint_on UNUSEDSIGNAL */

  ppn_secded_dec #(
      .DataW(WinW)
  ) u_dec (
      .code_i        (ram_rcode),
      .data_o        (read_data),
      .single_error_o(read_single),
      .double_error_o(read_double),
      .syndrome_o    (read_syndrome)
  );

  // walk state
  logic walk_start;
  logic walk_more_q;
  logic walk_bank_q;
  logic [WinIdxW-1:0] walk_index_q;
  logic walk_read_q;
  logic cfg_read_q;
  logic [BankAddrW-1:0] read_addr_q;
  logic cur_valid_q;
  logic next_valid_q;
  slot_t cur_q;
  slot_t next_q;

  logic wb_valid_q;
  logic [BankAddrW-1:0] wb_addr_q;
  logic [WinW-1:0] wb_data_q;

  cfg_pend_t cfg_q;
  ppn_cfg_rsp_t rsp_q;

  logic [EndW-1:0] tick_ext;
  logic [EndW-1:0] tick_after;
  logic cur_done;
  logic land;
  logic land_fatal;
  logic walk_issue;
  logic wb_go;
  logic cfg_go;
  logic [WinIdxW-1:0] root_now;
  ppn_window_t landed;
  slot_t landed_slot;

  assign walk_start = time_i.running && time_i.boundary;
  assign root_now = root_q[bank_i][mode_i];
  assign tick_ext = {1'b0, time_i.tick};
  assign tick_after = tick_ext + 1'b1;

  // open window check on the tick the flit is presented
  assign window_open_o = cur_valid_q && !walk_start && time_i.tick >= cur_q.start &&
                         tick_ext < cur_q.finish;
  assign cur_done = cur_valid_q && tick_after >= cur_q.finish;

  // a read issued last tick lands now unless the walk restarted or already met its last window
  assign landed = ppn_window_t'(read_data);
  assign landed_slot = '{
          finish: {1'b0, landed.start} + EndW'(landed.length),
          start: landed.start
      };
  assign land = walk_read_q && walk_more_q && !walk_start && time_i.running && !read_double;
  assign land_fatal = walk_read_q && walk_more_q && !walk_start && time_i.running && read_double;

  // prefetch keeps at most two windows held or in flight
  logic [1:0] held_after;
  assign held_after = 2'(cur_valid_q && !cur_done) + 2'(next_valid_q) + 2'(walk_read_q);
  // the issue does not wait for the landing word's decode, to keep the decoder off the ram
  // address path; a read past the last window is dropped when it lands
  assign walk_issue = walk_start || (time_i.running && walk_more_q && held_after < 2'd2);

  assign wb_go = wb_valid_q && !walk_issue;
  assign cfg_go = cfg_q.valid && cfg_q.target == CfgWindow && !cfg_q.addr[11] && !walk_issue &&
                  !wb_go;

  // ram port: walker, then write-back, then config
  always_comb begin
    ram_req   = walk_issue || wb_go || cfg_go;
    ram_we    = !walk_issue && (wb_go || cfg_q.write);
    ram_wdata = wb_go ? wb_data_q : cfg_q.wdata;
    if (walk_start) begin
      ram_addr = {bank_i, root_now};
    end else if (walk_issue) begin
      ram_addr = {walk_bank_q, walk_index_q};
    end else if (wb_go) begin
      ram_addr = wb_addr_q;
    end else begin
      ram_addr = cfg_q.addr[BankAddrW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_more_q  <= 1'b0;
      walk_bank_q  <= 1'b0;
      walk_index_q <= '0;
      walk_read_q  <= 1'b0;
      cfg_read_q   <= 1'b0;
      read_addr_q  <= '0;
    end else begin
      walk_read_q <= walk_issue;
      cfg_read_q  <= cfg_go && !cfg_q.write;
      if (ram_req && !ram_we) begin
        read_addr_q <= ram_addr;
      end
      if (!time_i.running) begin
        walk_more_q <= 1'b0;
      end else if (walk_start) begin
        walk_more_q  <= 1'b1;
        walk_bank_q  <= bank_i;
        walk_index_q <= root_now + 1'b1;
      end else begin
        if ((land && landed.last) || land_fatal) begin
          walk_more_q <= 1'b0;
        end
        if (walk_issue) begin
          walk_index_q <= walk_index_q + 1'b1;
        end
      end
    end
  end

  // current and next window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q  <= 1'b0;
      next_valid_q <= 1'b0;
      cur_q        <= '0;
      next_q       <= '0;
    end else if (!time_i.running || walk_start) begin
      cur_valid_q  <= 1'b0;
      next_valid_q <= 1'b0;
    end else begin
      if (!cur_valid_q || cur_done) begin
        cur_valid_q  <= next_valid_q || land;
        cur_q        <= next_valid_q ? next_q : landed_slot;
        next_valid_q <= next_valid_q && land;
        if (land) begin
          next_q <= landed_slot;
        end
      end else if (land) begin
        next_valid_q <= 1'b1;
        next_q       <= landed_slot;
      end
    end
  end

  // corrected window written back unless config wrote it meanwhile
  logic cfg_write_hit;
  logic corrected;

  assign corrected = (land || cfg_read_q) && read_single;
  assign cfg_write_hit = cfg_go && cfg_q.write && cfg_q.addr[BankAddrW-1:0] == read_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
      wb_addr_q  <= '0;
      wb_data_q  <= '0;
    end else if (corrected && !cfg_write_hit) begin
      wb_valid_q <= 1'b1;
      wb_addr_q  <= read_addr_q;
      wb_data_q  <= read_data;
    end else if (wb_go) begin
      wb_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_corrected_o <= 1'b0;
      ecc_fatal_o     <= 1'b0;
    end else begin
      ecc_corrected_o <= corrected;
      ecc_fatal_o     <= land_fatal;
    end
  end

  // config requests
  logic cfg_hit;
  logic root_go;
  logic root_bad;
  logic window_bad;

  assign cfg_hit = cfg_req_i.valid && cfg_req_i.tile == TileIdW'(TileId) &&
                   (cfg_req_i.target == CfgWindow || cfg_req_i.target == CfgGuardRoot);
  assign root_go = cfg_q.valid && cfg_q.target == CfgGuardRoot;
  assign root_bad = cfg_q.addr[11:4] != '0;
  assign window_bad = cfg_q.addr[11];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else if (cfg_hit) begin
      cfg_q <= '{
          valid: 1'b1,
          write: cfg_req_i.write,
          target: cfg_req_i.target,
          addr: cfg_req_i.addr,
          wdata: cfg_req_i.wdata[WinW-1:0]
      };
    end else if (root_go || cfg_go || (cfg_q.valid && window_bad)) begin
      cfg_q.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_q <= '0;
    end else if (root_go && cfg_q.write && !root_bad) begin
      root_q[cfg_q.addr[3]][cfg_q.addr[2:0]] <= cfg_q.wdata[WinIdxW-1:0];
    end
  end

  // a window read answers when its data is out of the ram, with err for an uncorrectable word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= '0;
      if (root_go) begin
        rsp_q.ack <= 1'b1;
        rsp_q.err <= root_bad;
        if (!cfg_q.write && !root_bad) begin
          rsp_q.rdata <= EntryW'(root_q[cfg_q.addr[3]][cfg_q.addr[2:0]]);
        end
      end else if (cfg_q.valid && cfg_q.target == CfgWindow && window_bad) begin
        rsp_q.ack <= 1'b1;
        rsp_q.err <= 1'b1;
      end else if (cfg_go && cfg_q.write) begin
        rsp_q.ack <= 1'b1;
      end else if (cfg_read_q) begin
        rsp_q.ack   <= 1'b1;
        rsp_q.err   <= read_double;
        rsp_q.rdata <= EntryW'(read_data);
      end
    end
  end

  assign cfg_rsp_o = rsp_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(walk_read_q && cfg_read_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cfg_hit && cfg_q.valid));
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_read_q |-> !cfg_q.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_q.ack |=> !rsp_q.ack);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rsp_q.ack |-> rsp_q == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(next_valid_q && !cur_valid_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   window_open_o |-> cur_q.start <= time_i.tick &&
                                     {1'b0, time_i.tick} - {1'b0, cur_q.start} <
                                     cur_q.finish - {1'b0, cur_q.start});
`endif

endmodule
