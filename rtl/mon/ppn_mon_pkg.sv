package ppn_mon_pkg;

  import ppn_pkg::*;

  // expectation table and arrivals between head and publish
  localparam int unsigned Slots = 8;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned ArrivalDepth = 8;

  // message buffers that a header can mark as replicated
  localparam int unsigned MarkBufs = 16;
  localparam int unsigned MarkBufW = $clog2(MarkBufs);

  // a head taken by the ejector is published this many ticks after it, plus one per payload word
  localparam int unsigned HeadLead = 2 + RxDelay;

  // an RX entry as armed
  typedef struct packed {
    logic [TickW-1:0]        instant;
    logic [TickW-1:0]        head_lo;
    logic [TickW-1:0]        head_hi;
    logic [TileIdW-1:0]      src;
    logic [PortW-1:0]        port;
    logic [RecordRouteW-1:0] route;
    logic [SeqW-1:0]         seq;
    logic [ModeW-1:0]        mode;
    logic                    tag;
    logic                    paired;
    logic                    copy;
  } ppn_mon_slot_t;

  // publish state of one copy of a pair
  typedef enum logic [1:0] {
    PairWait,
    PairLinked,
    PairLater,
    PairLaterPub
  } ppn_mon_pair_e;

  // one result per tick at most, tagged with the low bit of its cycle
  typedef struct packed {
    logic                    valid;
    logic [2:0]              cls;
    logic [TileIdW-1:0]      src;
    logic [RecordRouteW-1:0] route;
    logic                    tag;
    logic                    single;
  } ppn_mon_result_t;

endpackage
