module ppn_formal_afifo #(
    parameter  int unsigned Depth     = 4,
    parameter  int unsigned WordW     = 2,
    parameter  int unsigned StopEdges = 3,
    parameter  int unsigned DrainRead = 7,
    parameter  int unsigned OpenWrite = 5,
    parameter  int unsigned OpenRead  = 4,
    localparam int unsigned CountW    = 3,
    localparam int unsigned NumMarks  = 2
) (
    input logic             gclk_i,
    input logic             wclk_i,
    input logic             wrst_ni,
    input logic             wvalid_i,
    input logic [WordW-1:0] wdata_i,
    input logic             rclk_i,
    input logic             rrst_ni,
    input logic             rready_i
);

  typedef logic [WordW-1:0] word_t;
  typedef logic [CountW-1:0] count_t;

  logic  wready;
  logic  rvalid;
  word_t rdata;

  ppn_afifo #(
      .T    (word_t),
      .Depth(Depth)
  ) u_afifo (
      .wclk_i  (wclk_i),
      .wrst_ni (wrst_ni),
      .wvalid_i(wvalid_i),
      .wready_o(wready),
      .wdata_i (wdata_i),
      .rclk_i  (rclk_i),
      .rrst_ni (rrst_ni),
      .rvalid_o(rvalid),
      .rready_i(rready_i),
      .rdata_o (rdata)
  );

`ifdef FORMAL
  function automatic count_t count_up(count_t count, logic tick);
    return (tick && count != '1) ? count + 1'b1 : count;
  endfunction

  // the registers below are on gclk_i, which the script turns into one update per solver step,
  // so each holds the value of the step before and the clocks and resets can move at any step
  logic  started_q = 1'b0;
  logic  wclk_q = 1'b0;
  logic  rclk_q = 1'b0;
  logic  wrst_nq = 1'b0;
  logic  rrst_nq = 1'b0;
  logic  wvalid_q = 1'b0;
  logic  wready_q = 1'b0;
  word_t wdata_q = '0;
  logic  rvalid_q = 1'b0;
  logic  rready_q = 1'b0;
  word_t rdata_q = '0;

  always_ff @(posedge gclk_i) begin
    started_q <= 1'b1;
    wclk_q    <= wclk_i;
    rclk_q    <= rclk_i;
    wrst_nq   <= wrst_ni;
    rrst_nq   <= rrst_ni;
    wvalid_q  <= wvalid_i;
    wready_q  <= wready;
    wdata_q   <= wdata_i;
    rvalid_q  <= rvalid;
    rready_q  <= rready_i;
    rdata_q   <= rdata;
  end

  // edges, reset changes and handshakes at this step
  logic wtick;
  logic rtick;
  logic wfall;
  logic rfall;
  logic wrise;
  logic rrise;
  logic write;
  logic read;

  assign wtick = started_q && wclk_i && !wclk_q;
  assign rtick = started_q && rclk_i && !rclk_q;
  assign wfall = wrst_nq && !wrst_ni;
  assign rfall = rrst_nq && !rrst_ni;
  assign wrise = !wrst_nq && wrst_ni;
  assign rrise = !rrst_nq && rrst_ni;

  // a handshake is sampled before its edge, and a reset asserting with the edge wins
  assign write = wtick && wrst_ni && wvalid_q && wready_q;
  assign read  = rtick && rrst_ni && rvalid_q && rready_q;

  // edges of each clock while a reset is low, not counting the edge it asserts with
  count_t wticks_in_wrst_q = '0;
  count_t rticks_in_wrst_q = '0;
  count_t wticks_in_rrst_q = '0;
  count_t rticks_in_rrst_q = '0;
  count_t wticks_in_wrst;
  count_t rticks_in_wrst;
  count_t wticks_in_rrst;
  count_t rticks_in_rrst;

  assign wticks_in_wrst = (wrst_ni || wfall) ? '0 : count_up(wticks_in_wrst_q, wtick);
  assign rticks_in_wrst = (wrst_ni || wfall) ? '0 : count_up(rticks_in_wrst_q, rtick);
  assign wticks_in_rrst = (rrst_ni || rfall) ? '0 : count_up(wticks_in_rrst_q, wtick);
  assign rticks_in_rrst = (rrst_ni || rfall) ? '0 : count_up(rticks_in_rrst_q, rtick);

  always_ff @(posedge gclk_i) begin
    wticks_in_wrst_q <= wticks_in_wrst;
    rticks_in_wrst_q <= rticks_in_wrst;
    wticks_in_rrst_q <= wticks_in_rrst;
    rticks_in_rrst_q <= rticks_in_rrst;
  end

  // two marked words, 1 and then 2, each written at most once among unmarked words
  logic   [NumMarks-1:0] written_q = '0;
  logic   [NumMarks-1:0] presented_q = '0;
  logic   [NumMarks-1:0] dropped_q = '0;
  logic   [NumMarks-1:0] cut_q = '0;
  count_t                cut_rticks_q     [NumMarks] = '{default: '0};
  logic   [NumMarks-1:0] written;
  logic   [NumMarks-1:0] shown;
  logic   [NumMarks-1:0] presented;
  logic   [NumMarks-1:0] dropped;
  logic   [NumMarks-1:0] cut;
  count_t                cut_rticks       [NumMarks];

  always_comb begin
    for (int unsigned mark = 0; mark < NumMarks; mark++) begin
      written[mark]    = written_q[mark] || (write && wdata_q == word_t'(mark + 1));
      shown[mark]      = read && rdata_q == word_t'(mark + 1);
      presented[mark]  = presented_q[mark] || shown[mark];
      dropped[mark]    = dropped_q[mark] || (rfall && written_q[mark]);
      cut[mark]        = cut_q[mark] || (wfall && written_q[mark]);
      cut_rticks[mark] = cut_q[mark] ? count_up(cut_rticks_q[mark], rtick) : '0;
    end
  end

  always_ff @(posedge gclk_i) begin
    written_q    <= written;
    presented_q  <= presented;
    dropped_q    <= dropped;
    cut_q        <= cut;
    cut_rticks_q <= cut_rticks;
  end

  // both resets low in the first step, and each held over three edges of the other clock
  always_comb begin
    if (!started_q) begin
      assume (!wrst_ni && !rrst_ni);
    end
    if (wrise) begin
      assume (rticks_in_wrst_q >= 3);
    end
    if (rrise) begin
      assume (wticks_in_rrst_q >= 3);
    end

    if (wvalid_i && wdata_i == word_t'(1)) begin
      assume (!written[0]);
    end
    if (wvalid_i && wdata_i == word_t'(2)) begin
      assume (written[0] && !written[1]);
    end
  end

`ifdef PROVE_SAFE
  // integrity and reset outputs
  always_comb begin
    for (int unsigned mark = 0; mark < NumMarks; mark++) begin
      if (shown[mark]) begin
        assert (written_q[mark]);
        assert (!presented_q[mark]);
        assert (!dropped_q[mark]);
        // a word from before a write reset can still leave in the edges the read side takes to
        // stop, because rvalid_o only moves on rclk
        assert (!(cut_q[mark] && cut_rticks_q[mark] >= StopEdges));
      end
    end
    if (shown[0]) begin
      assert (!presented_q[1]);
    end

    if (started_q && wready != wready_q) begin
      assert (wtick || wfall);
    end
    if (started_q && rvalid != rvalid_q) begin
      assert (rtick || rfall);
    end
    if (started_q && rvalid_q && rdata != rdata_q) begin
      assert (rtick || rfall);
    end

    if (!wrst_ni) begin
      assert (!wready);
    end
    if (!rrst_ni) begin
      assert (!rvalid);
    end
    if (!rrst_ni && wticks_in_rrst >= StopEdges) begin
      assert (!wready);
    end
    if (!wrst_ni && rticks_in_wrst >= StopEdges) begin
      assert (!rvalid);
    end
  end
`endif

`ifdef PROVE_DRAIN
  // mark 1 written with both sides up is presented once the clocks have run, unless a reset
  // asserts, and rready_i stays high meanwhile
  logic   tracked_q = 1'b0;
  count_t tracked_rticks_q = '0;
  logic   tracked;
  count_t tracked_rticks;

  assign tracked = (tracked_q || (write && wdata_q == word_t'(1) && rrst_ni)) && !shown[0] &&
      !wfall && !rfall;
  assign tracked_rticks = tracked_q ? count_up(tracked_rticks_q, rtick) : '0;

  always_ff @(posedge gclk_i) begin
    tracked_q        <= tracked;
    tracked_rticks_q <= tracked_rticks;
  end

  always_comb begin
    if (tracked) begin
      assume (rready_i);
    end

    if (tracked_q && wrst_ni && rrst_ni && tracked_rticks >= DrainRead) begin
      assert (shown[0]);
    end
  end
`endif

`ifdef PROVE_OPEN
  // after both resets are released, until wready_o rises
  logic   opening_q = 1'b0;
  count_t opening_rticks_q = '0;
  count_t opening_wticks_q = '0;
  logic   opening;
  logic   opening_late;
  count_t opening_rticks;
  count_t opening_wticks;

  assign opening = (opening_q || ((wrise || rrise) && wrst_ni && rrst_ni)) && !wready &&
      !wfall && !rfall;
  assign opening_rticks = opening_q ? count_up(opening_rticks_q, rtick) : '0;
  assign opening_late = opening_q && opening_rticks_q >= OpenRead;
  assign opening_wticks = opening_late ? count_up(opening_wticks_q, wtick) : '0;

  always_ff @(posedge gclk_i) begin
    opening_q        <= opening;
    opening_rticks_q <= opening_rticks;
    opening_wticks_q <= opening_wticks;
  end

  always_comb begin
    if (opening_q && wrst_ni && rrst_ni && opening_wticks >= OpenWrite) begin
      assert (wready);
    end
  end
`endif

`ifdef COVER
  // a reset of one side alone with mark 1 in flight, then mark 2 presented after the release
  logic wrst_alone_q = 1'b0;
  logic rrst_alone_q = 1'b0;
  logic wrst_done_q = 1'b0;
  logic rrst_done_q = 1'b0;
  logic in_flight;
  logic wrst_alone;
  logic rrst_alone;

  assign in_flight  = written_q[0] && !presented_q[0];
  assign wrst_alone = (wrst_alone_q || (wfall && rrst_ni && in_flight)) && !rfall;
  assign rrst_alone = (rrst_alone_q || (rfall && wrst_ni && in_flight)) && !wfall;

  always_ff @(posedge gclk_i) begin
    wrst_alone_q <= wrst_alone;
    rrst_alone_q <= rrst_alone;
    wrst_done_q  <= (wrst_done_q || (wrise && wrst_alone_q)) && wrst_alone;
    rrst_done_q  <= (rrst_done_q || (rrise && rrst_alone_q)) && rrst_alone;
  end

  always_comb begin
    // a word written before the write reset asserts, presented in the edges the read side
    // takes to stop
    c_old_word : cover (shown[0] && cut_q[0]);

    c_wrst_alone : cover (wrst_done_q && shown[1]);
    c_rrst_alone : cover (rrst_done_q && shown[1]);

    // a reset released before any edge of its own clock
    c_wrst_short : cover (wrise && wrst_alone_q && wticks_in_wrst_q == 0);
    c_rrst_short : cover (rrise && rrst_alone_q && rticks_in_rrst_q == 0);
  end
`endif
`endif

endmodule
