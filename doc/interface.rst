Parapet-NoC interface specification
===================================

Parapet-NoC connects sixteen tiles in a 4x4 mesh of 64-bit links. Every tile
position holds a five-port router and a network interface (NI) with its
scheduler, injection guardian, time base, monitor, agreement agent and power
controller. One register block sits on the APB port, and one manager
(agreement, diagnosis, recovery) is attached to the NIs of two tile positions.

Scheduled (TT) messages leave their source on an exact tick of a global
schedule and arrive on an exact tick, whatever best-effort (BE) traffic does.
This document defines what is seen at the ports and registers. It is the
reference for the C model and the testbench.

Configuration
-------------

Every size is a field of ``ppn_pkg::ppn_cfg_t``. The default build uses
``PpnDefaultCfg``. The formal build uses ``PpnFormalCfg`` (2x2 mesh).

======================  =========  ==========================================
field                   default    meaning
======================  =========  ==========================================
``mesh_x``, ``mesh_y``  4, 4       mesh columns and rows
``mgr_tile_a``          5          first manager attachment
``mgr_tile_b``          10         second manager attachment
``time_master``         0          tile that starts and keeps global time
``vc_depth``            4          flits per BE virtual channel buffer
``bank_entries``        1024       schedule entries per bank
``guard_windows``       1024       guard windows per bank
``be_send_flits``       32         BE send queue depth, flits
``be_recv_flits``       32         BE receive queue depth, flits
``afifo_depth``         16         entries of each clock-crossing FIFO
``guard_cut_cycles``    2          reset value of GUARD_LIMIT
``be_stall_limit``      1024       reset value of BE_STALL_LIMIT, ticks
``sync_spacing``        40         ticks between start-up sync messages
``start_lead``          1024       ticks from start to the epoch
======================  =========  ==========================================

Tile ``t`` sits at column ``x = t mod mesh_x`` and row ``y = t div mesh_x``.
Tile 0 is the north-west corner. North is row ``y - 1`` and east is column
``x + 1``.

Clocks and resets
-----------------

``clk_noc`` (333 MHz in the reference flow) clocks every unit except the tile
side of each NI. Tile ``t``'s AXI port runs on ``aclk[t]`` with ``aresetn[t]``.
Every reset is active low and asserted asynchronously, so the logic behind it
takes its reset values without a clock edge. A reset can be released at any
time. The block releases it synchronously inside, through a two-flop reset
synchronizer on its own clock at the port, so the logic behind it leaves reset
a fixed number of its own clock cycles after the port input rises. In the
rest of this document a reset ends when it is released inside the block.

==============  ==============  ==========================================
reset           synchronized    release inside the block
==============  ==============  ==========================================
``rst_noc_n``   ``clk_noc``     second rising edge of ``clk_noc`` after
                                ``rst_noc_n`` rises (2 cycles)
``aresetn[t]``  ``aclk[t]``     second rising edge of ``aclk[t]`` after
                                ``aresetn[t]`` rises (2 cycles)
==============  ==============  ==========================================

Inside the block, each reset also reaches the other clock domain of an NI as
a level on that domain's clock. The level falls on the second or third rising
edge of that clock after the reset asserts and rises on the third or fourth
rising edge after the reset ends, so nothing on that side changes between its
clock edges. From the assertion of a reset until the second rising edge of its
own clock after the reset ends, the NI's other clock must have at least three
rising edges. Otherwise the two ends of the tile's crossing FIFOs are not
reset together and their contents are undefined. A write beat, command or
response that crossed before the edge on which the other side takes the reset
can still take effect there.

A tile clock controller that is reset with ``rst_noc_n`` must run the tile
clock while it is in reset, even when it resets to Q_STOPPED. One that is not
reset with the NoC can have the tile clock stopped in Q_STOPPED when a NoC
reset comes. The reset raises ``qreqn``, which asks that controller for the
clock back (power controller document, section Reset), and ``rst_noc_n`` must
then stay asserted until the tile clock has given the three rising edges.

The APB port is synchronous to ``clk_noc`` and has no reset of its own. It is
reset with the NoC side by ``rst_noc_n``.

The block crosses between ``clk_noc`` and a tile clock only through
asynchronous FIFOs (commands and write data toward the NoC, responses and read
data toward the tile), two-flop synchronizers for levels and the reset levels
described above.

============================  ================================================
reset                         effect
============================  ================================================
``aresetn[t]`` alone          The tile side of NI ``t`` and the tile ends of
                              its crossing FIFOs are cleared at once, and the
                              NoC ends on the second or third rising edge of
                              ``clk_noc`` after ``aresetn[t]`` falls.
                              Transactions in flight on that port are lost.
                              The NoC side keeps running the schedule from
                              the last published TX buffer contents. RX buffers, their status and
                              the BE queues on the NoC side are kept.
                              The NI's command executor on ``clk_noc``
                              enters reset on the second or third rising edge
                              of ``clk_noc`` after ``aresetn[t]`` falls and
                              leaves it on the third or fourth rising edge
                              of ``clk_noc`` after the reset ends. BE packets
                              that arrive for the tile while the executor is
                              in reset are dropped, counted and credited.
                              The executor's reset clears EVENTS,
                              IRQ_ENABLE and the sticky interrupt bits, so
                              the tile's reports carry event levels of zero
                              until firmware writes EVENTS again.
                              A TX buffer write cut off by the reset is not
                              published, and a BE packet not yet written
                              whole is discarded from the send queue.
                              Complete packets in the send queue are still
                              sent. The APB port, the APB registers (TILE_STAT
                              and the tile's counters included) and the other
                              tiles are not affected.
``rst_noc_n`` alone           Every unit on ``clk_noc`` and the NoC ends of
                              every tile's crossing FIFOs are cleared at
                              once. No bank is active and nothing is sent
                              until firmware starts the network again. Tile
                              port ``t`` and each tile end of its crossing
                              FIFOs take the reset on the second or third
                              rising edge of ``aclk[t]`` after ``rst_noc_n``
                              falls, each on its own, so ``AWREADY``,
                              ``WREADY`` and ``ARREADY`` are low from the
                              third edge at the latest until the port opens
                              again (below). Each transaction accepted
                              before the reset gets exactly one response.
                              Responses that the port takes from the
                              crossing up to the second or third edge are
                              returned as they came. Every other one is
                              SLVERR, the first on the fourth or fifth edge,
                              and reads return zero data for the beats still
                              owed. A read, and
                              a write whose data beats have all been taken,
                              can complete during the reset. A write that still
                              waits for data beats completes after the reset,
                              once the port has taken the rest of its beats.
                              EVENTS, IRQ_ENABLE and the sticky interrupt bits
                              of every tile are cleared, the status words of
                              every RX buffer read zero and both BE queues are
                              emptied.
                              Both banks of every tile become
                              unloaded (see Start and bank commit). Every
                              APB register, BE route, GUARD_ROOT entry and
                              counter returns to its reset value, the fault
                              log is emptied and every fence is lifted.
both                          Both of the above.
============================  ================================================

No port accepts a transfer while the logic behind it is in reset, which
includes the cycles between the port's release and the release inside the
block. An AXI or APB access that starts in the first cycle after the port's
release, or in the first cycle after a reset ends, is served normally. On a
tile port its READY signals can stay low for up to six tile clock cycles plus
five NoC cycles after the reset ends while both ends of the crossing leave
reset. PREADY stays low while the NoC side is in reset. An APB
access that the reset cuts off has no response, and if the master holds it
through the reset, it is served again from its start after the release.
``irq_noc`` is low during a NoC reset. ``irq_tile[t]`` is low during a reset
of tile ``t``, and from the second or third ``aclk[t]`` edge after a NoC
reset asserts. Both stay low after the reset until firmware sets IRQ_ENABLE.

SRAM contents are not cleared by a reset, but they are not trusted after a NoC
reset either. A NoC reset that asserts while a RAM write is in flight can
leave a correctly encoded word in a wrong row, which SECDED cannot see.
Firmware therefore reloads every bank it will start after a NoC reset, and the
block refuses to start a bank that has not been written since the reset.

Top-level ports
---------------

``ppn_top`` takes the configuration ``Cfg`` and four type parameters:
``axi_req_t`` and ``axi_rsp_t`` (default ``ppn_axi_req_t`` and
``ppn_axi_rsp_t``) and ``apb_req_t`` and ``apb_rsp_t`` (default
``ppn_apb_req_t`` and ``ppn_apb_rsp_t``). ``N`` is the number of tiles.

=================  ===  ======================  ========  =============  ===========  ============================
port               dir  type                    bits      clock          reset value  meaning
=================  ===  ======================  ========  =============  ===========  ============================
``clk_noc``        in   logic                   1         own                         NoC clock
``rst_noc_n``      in   logic                   1         async                       NoC reset
``apb_req``        in   ``apb_req_t``           74        ``clk_noc``                 APB4 request
``apb_rsp``        out  ``apb_rsp_t``           34        ``clk_noc``    all zero     APB4 response
``irq_noc``        out  logic                   1         ``clk_noc``    0            block interrupt, level
``aclk``           in   logic [N-1:0]           N         own                         tile clocks
``aresetn``        in   logic [N-1:0]           N         async                       tile resets
``axi_req``        in   ``axi_req_t`` [N-1:0]   N x 144   ``aclk[t]``                 AXI4 requests, 64-bit data
``axi_rsp``        out  ``axi_rsp_t`` [N-1:0]   N x 82    ``aclk[t]``    all zero     AXI4 responses
``irq_tile``       out  logic [N-1:0]           N         ``aclk[t]``    0            tile interrupts, level
``qreqn``          out  logic [N-1:0]           N         ``clk_noc``    1            Q-channel request, high in
                                                                                      Q_RUN
``qacceptn``       in   logic [N-1:0]           N         async                       Q-channel accept
``qdeny``          in   logic [N-1:0]           N         async                       Q-channel deny
``qactive``        in   logic [N-1:0]           N         async                       clock requested by the
                                                                                      controller
``perf_req``       out  logic [N-1:0]           N         ``clk_noc``    0            performance request
``perf_level``     out  logic [N-1:0][3:0]      N x 4     ``clk_noc``    0            requested level
``perf_ack``       in   logic [N-1:0]           N         async                       performance acknowledge
=================  ===  ======================  ========  =============  ===========  ============================

The widths of the struct ports are those of the default structs below. Bit
``t`` of a vector port, or element ``t`` of an array port, belongs to tile
``t``.

An output's reset value is the value it takes at once when the reset of its
clock domain asserts, and holds until that reset ends. The outputs on
``clk_noc`` are reset by ``rst_noc_n`` and those on ``aclk[t]`` by
``aresetn[t]``. A NoC reset alone also drives the READY members of every
``axi_rsp`` low from the second or third ``aclk[t]`` edge after it asserts and
``irq_tile`` low from the second or third ``aclk[t]`` edge (see Clocks and resets). The Q-channel and performance outputs come from flops on
``clk_noc`` and are asynchronous to the tile's clock controller.

The default structs have these members. A replacement type must have the
same member names, and its ID and address may be wider.

=================  ====  ======================================================
struct             bits  members
=================  ====  ======================================================
``ppn_axi_req_t``  144   ``aw_valid``, ``aw``, ``w_valid``, ``w_data`` (64),
                         ``w_strb`` (8), ``w_last``, ``b_ready``,
                         ``ar_valid``, ``ar``, ``r_ready``
``ppn_axi_ax_t``   33    ``id`` (4), ``addr`` (16), ``len`` (8), ``size`` (3),
                         ``burst`` (2), the type of ``aw`` and ``ar``
``ppn_axi_rsp_t``  82    ``aw_ready``, ``w_ready``, ``b_valid``, ``b_id`` (4),
                         ``b_resp`` (2), ``ar_ready``, ``r_valid``, ``r_id``
                         (4), ``r_data`` (64), ``r_resp`` (2), ``r_last``
``ppn_apb_req_t``  74    ``psel``, ``penable``, ``pwrite``, ``paddr`` (32),
                         ``pprot`` (3), ``pwdata`` (32), ``pstrb`` (4)
``ppn_apb_rsp_t``  34    ``pready``, ``prdata`` (32), ``pslverr``
=================  ====  ======================================================

Members without a width are one bit wide.

The AXI4 port has no lock, cache, protection, QoS, region or user signals,
and PPROT is ignored. ``irq_tile[t]`` is made on ``clk_noc`` and passes a
two-flop synchronizer on ``aclk[t]``.

The Q-channel and performance-level pins of tile ``t`` belong to its power
controller, which is specified in the power controller document (sections
Q-channel, Performance level, Timeouts and Reset). Each of their inputs
passes a two-flop synchronizer on ``clk_noc``. A NoC reset applies the reset
values of their outputs at once, so a tile's clock controller should be reset
with ``rst_noc_n`` and must run the tile clock while in reset. ``rst_noc_n``
must never be asserted alone while a tile's Q-channel is in Q_REQUEST.

Links and flits
---------------

A unidirectional link carries one flit per cycle (``ppn_flit_t``) and returns
a credit pulse and an empty level per virtual channel (``ppn_credit_t``).

=============  =====  ==========================================================
field          bits   meaning
=============  =====  ==========================================================
``valid``      1      a flit is present
``cls``        1      1 for TT, 0 for BE
``head``       1      first flit of a packet
``tail``       1      last flit of a packet
``vc``         1      BE virtual channel (zero for TT)
``poison``     1      packet closed early, receiver discards it
``data``       64     head word, payload word or CRC word
=============  =====  ==========================================================

A message is a head flit, one to eight payload words and a tail flit that
carries the CRC, so ``F = words + 2`` flits (three to ten). The head word
(``ppn_head_t``) is laid out as follows.

=========  =============  =====================================================
bits       field          meaning
=========  =============  =====================================================
25:0       ``route``      thirteen 2-bit turn codes, code 0 in bits 1:0
29:26      ``src``        source tile
33:30      ``dst``        destination tile
38:34      ``port``       message port (below)
46:39      ``seq``        low eight bits of the sender's cycle count
49:47      ``mode``       sender's mode in that cycle
53:50      ``words``      payload words, 1 to 8
56:54      ``kind``       0 data, 1 sync, 2 probe, 3 report, 4 decision, 5 BE
60:57      ``hops``       router-to-router hops of the route, 1 to 12
61         ``startup``    start-up sync (kind 1 only)
62         ``copy``       1 for copy B of a replicated message, else 0
63         ``spare``      zero
=========  =============  =====================================================

Message ports 0 to 15 name the tile's message buffers: a TT data message sent
from TX buffer ``p`` is written into RX buffer ``p`` of its destination. Ports
16 (sync), 17 (probe), 18 (tile report) and 19 (decision) are internal sources
and sinks, and a head's kind follows from its port. The receiving NI writes
none of them into an RX buffer and sets no RX_NEW. On its publish tick it
hands an accepted report (CRC good, destination its own) to the manager at
the two attachments, and an accepted decision to the tile's agreement agent.
The monitor classifies every one of them. BE packets carry port 0 and kind 5.

Routes
~~~~~~

A route of ``h`` hops (1 to 12) passes ``h + 1`` routers and uses ``h + 1``
codes. Code 0 is the absolute direction of the first hop (0 north, 1 east,
2 south, 3 west). Codes 1 to ``h - 1`` turn relative to the current heading
(0 straight, 1 left, 2 right). Code ``h`` is 3 (eject). Codes above ``h`` are
zero. Each router consumes code 0 and shifts the route right by two bits, so
the route field at the destination is zero. A flit that enters from the local
port reads code 0 as absolute, and a flit from a neighbor reads it as relative
to its heading. Left from north is west and right from north is east. A router
that finds a head whose code leads out of the mesh, or that must forward a head
with no code after the current one, drops the packet and counts a route error
in its tile's ROUTE_ERRORS.

Examples from tile 5 (column 1, row 1): to tile 0 by XY is west then north,
route codes ``3, 2, 3`` (west, right, eject), ``hops = 2``. To tile 7 is east,
straight, eject: ``1, 0, 3``.

CRC
~~~

The tail word holds the CRC-32 in bits 31:0, bits 63:32 zero. It is zlib's
``crc32`` (Ethernet polynomial, reflected, initial and final value
``0xFFFFFFFF``) over the head word with its route field taken as zero and
then every payload word, each word as eight bytes in little-endian order.
The route field is left out because every router rewrites it.

A receiver finds a TT message's CRC good only when its tail word equals this
value in all 64 bits, none of its flits is poisoned, and exactly ``words``
payload flits (1 to 8) came between head and tail. A TT message that ends in
any other way (a missing flit, a new head, a payload flit past ``words`` or a
poisoned flit) has a bad CRC.

Routers
~~~~~~~

Router ports are 0 north, 1 east, 2 south, 3 west and 4 local. Every flit is
registered at the router's input (first stage) and at its output (second
stage). A TT flit spends exactly two cycles in a router, is not buffered,
needs no credit and has absolute priority at every output, so the flits of a
TT packet leave each router on consecutive ticks.

Two TT flits that want one output in one cycle collide. The lower port number
wins, the other packet is dropped up to its tail, and the collision is counted
in COLLISIONS of the router's tile, at most once per tick. Priority is decided
flit by flit, so a head from a lower port also takes an output from a packet
that already holds it, and the rest of that packet is dropped. A TT packet is
closed at its input as truncated when its next flit is missing in the
following cycle or a new TT head arrives there before its tail. Nothing more
of it is forwarded, and a poisoned tail with zero data takes the place of the
missing flit on the output it held, which is then released. The poisoned tail
is sent only if no TT flit wants that output on that tick. Otherwise it is
not sent, and the next router closes the packet in the same way. A TT head
with a route error is dropped with the rest of its packet, and a TT flit that
arrives outside a packet is dropped. Neither counts as a collision.

BE packets use wormhole switching with two VCs of ``vc_depth`` flits per input.
The VC is chosen by the sender and kept end to end. A worm holds its output VC
from the grant of its head until its tail is switched, and heads that wait
for one output VC are granted round robin among the inputs. In each cycle an
input offers one BE flit, from its two VCs in turn, and an output takes one of
the inputs that offer it a flit, round robin. A BE flit leaves only with a
credit for its VC and on a tick on which no TT flit or poisoned TT tail uses
the output, and the order is otherwise free. An input returns one credit
pulse, registered, for every flit that leaves a VC buffer, whether it is
forwarded or discarded. A BE flit that arrives at a full VC is dropped and
counted in BE_DROPS. A BE head that arrives on a VC whose previous worm has
no tail yet closes that worm with a poisoned tail first, and so does a worm
whose input buffer has stayed empty, with no flit arriving, for
``BeWormTimeout`` (256) cycles. A worm blocked downstream keeps flits in its
buffer and is never closed by the timeout. An output VC that has sent nothing
for ``CreditResyncIdle`` (8) cycles and sees its downstream ``empty`` level
restores its full credit count, whether or not a worm holds it, so a lost
flit costs one packet and no credit.

A fenced input takes no flit from its link, and a fenced output drives none.
Flits that reach a fenced input are lost without a count, and so are TT flits
switched toward a fenced output. BE flits switched toward a fenced output need
no credit and are discarded and counted (Best-effort traffic). A fence on an
input also closes the worm that is open on each of its VCs with a poisoned
tail.

Resources
---------

A resource is a tile (its injection side), a router or a unidirectional
router-to-router link. Ids are 7 bits.

=============  ==========================================================
ids            resource
=============  ==========================================================
0 to 15        tile ``t`` is id ``t``
16 to 31       router ``r`` is id ``16 + r``
32 to 55       horizontal link from (x, y) to (x + 1, y) is
               ``32 + 2 ((mesh_x - 1) y + x)``, and back from (x + 1, y)
               to (x, y) is one more
56 to 79       vertical link from (x, y) to (x, y + 1) is
               ``V + 2 (mesh_x y + x)`` with ``V = 32 + 2 (mesh_x - 1)
               mesh_y`` (56 in the default mesh), and back is one more
=============  ==========================================================

A message's path is its source tile, every router it passes and every link
between them.

Time base
---------

A tick is one ``clk_noc`` cycle. Every tile keeps a 64-bit global time
``now``, the tick in the schedule cycle (0 to ``cycle_len - 1``) and a 44-bit
cycle count. ``now`` is zero until the NoC reset ends (see Clocks and
resets) and counts up by one on every ``clk_noc`` edge after that in every
tile, and it is *valid* only at the time master and at tiles that have been
synced.

A tile accepts a sync message (kind 1, port 16) when its CRC is good, its
destination is the tile itself and its source is the time master
(``time_master``). A sync from any other tile, start-up or per-cycle, is not
accepted. It does not start the tile, set its time on a resync or count as a
mismatch in the per-cycle check.

Start-up sync
~~~~~~~~~~~~~

A start (see Start and bank commit) makes the time master send fifteen sync
messages, one to each other tile in ascending tile order, the first on the
tick after the start reaches it and each following ``sync_spacing`` ticks
later. Each goes over the master's BE route table entry for its destination,
as a TT message with kind 1, port 16, ``startup`` set and two payload words:
word 0 is the master's ``now`` on the message's injection tick (the tick the
command fired, ``T_tx`` before the head enters the first router) and word 1 is
the epoch ``E``, the master's ``now`` at the start plus ``start_lead``. The
spacing of 40 ticks exceeds any path's duration (at most ``2 x 13 + 10``
ticks), so no two of them meet at a router output.

A receiver that accepts a start-up sync sets its time so that its ``now``
equals the master's ``now`` from then on, and marks it valid. Because the
delay of a message is fixed by the latency formula and the hop count in its
head, that is always possible. Every tile then starts cycle 0, tick 0, mode 0,
at ``now == E``. The guardian of every tile passes nothing before cycle 0
except, at the time master, these sync messages. A receiver's ``now`` equals
the master's from the second tick after the sync is published. A tile whose
start-up sync is lost, or whose sync carries an epoch that has already passed
on arrival, does not start at the epoch and its time is not valid. Firmware
starts it later by a resync (Late start).

Per-cycle sync and lost time
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The time master's schedule holds a TX entry with port 16 to every other tile
each cycle (``sync`` lines of the schedule text). Its payload word 0 is the
master's ``now`` on the injection tick and word 1 holds the master's cycle
count (bits 63:20) and tick (bits 19:0) on that tick. A receiver takes
``hops`` and ``words`` from the head.

A tile other than the time master whose time is valid checks every per-cycle
sync that it accepts. Its ``now`` on the publish tick must equal word 0 plus
``L - i = 9 + 2 hops + words`` (Scheduled transmission and latency), and a
mismatch is a delay fault on that message (Monitor and fault classes). On the
last tick of every running cycle the tile declares its time lost if a sync of
that cycle mismatched and no other arrival of that cycle was classified good.
Every good data, probe, report or decision arrival therefore vouches for local
time, and a cycle without a sync never loses it. A tile whose TT transmission
is stopped classifies no arrival (Monitor and fault classes), so in a stopped
cycle a mismatching sync alone loses its time. From tick 0 of the next cycle
the time of a tile that lost it is not valid (TILE_STATUS bit 5 clear), and
the tile is fail-silent (bit 6 set). A fail-silent tile starts no TT message,
and its guardian passes no TT or BE flit. A tile whose time is not valid
ignores per-cycle syncs until it is resynced.

Firmware resyncs a tile by writing its bit in RESYNC. The request reaches the
tile ``CtlLatency`` (3) ticks after the write completes, and the tile takes
the first per-cycle sync that it accepts and that is published on that tick or
later, without checking it. From the second tick after that sync's publish
tick the tile's ``now``, tick and cycle count equal the master's and its time
is valid. A fail-silent tile rejoins the schedule at the next cycle boundary
after that, or on that tick if it is tick 0. A resync of a tile whose time is
valid sets its time in the same way. The time master's bit in RESYNC has no
effect.

Late start
~~~~~~~~~~

Every other tile runs from cycle 0 while a tile that missed its start-up
sync has not started. That tile's bit stays clear in TILE_RUNNING, and in its
TILE_STATUS the running bit (0) and the time valid bit (5) stay clear. The
network stays in the start (STATUS.STARTING set, STATUS.RUNNING clear), so a
COMMIT_AT_CYCLE write is refused with PSLVERR and sets
STATUS.COMMIT_REFUSED. The tile therefore always starts in the bank that was
started. Firmware starts it in three steps:

1. Firmware writes the tile's bit in RESYNC. The request reaches the tile
   ``CtlLatency`` (3) ticks after the write completes, and the tile takes the
   first per-cycle sync that it accepts and that is published on that tick or
   later.
2. That sync sets the tile's ``now``, tick and cycle count exactly as for a
   tile that lost time, and TILE_STATUS bit 5 sets. The tile's time equals
   the master's from the second tick after the publish tick on.
3. The tile waits for a decision. Its first waiting cycle is the first cycle
   that begins on or after the tick on which its time first equals the
   master's (the cycle that begins on that tick, if it is tick 0). In every
   waiting cycle it takes decision copies as a stopped tile does
   (Agreement). If it hears a usable one, it evaluates the chain of the
   decision's mode with the decision's context in the active bank, at that
   mode's branch instant, and runs from the next boundary in the mode that
   the chain names. A waiting cycle in which it hears no usable decision
   leaves it waiting for the next cycle.

The first cycle in which the tile runs is thus the cycle after the first
waiting cycle in which it heard a usable decision. If its time is set during
cycle ``c`` on a tick other than 0, that is cycle ``c + 2`` at the earliest.
From tick 0 of that cycle the tile is in the network's mode, its TX entries
fire on their instants, its messages arrive on their formula ticks, its
guardian applies the windows of that mode and its monitor checks every
arrival. Its running status (TILE_STATUS bit 0 and its TILE_RUNNING bit)
sets at the tile on tick 1 of that cycle. When every tile runs,
STATUS.RUNNING and ACTIVE_VALID set, STARTING clears and
IRQ_STATUS.COMMIT_DONE rises, as at the end of any start.

Until its first running cycle the tile sends nothing. Its scheduler fires no
TT message, report, decision copy or power entry, its guardian passes no TT
or BE flit, and its monitor checks nothing, so data messages for it are
published as before cycle 0. Its TILE_STATUS bit 7 (TT stopped) stays clear,
and it counts no lost decision in DECISIONS_LOST and raises no
DECISION_LOST. A start-up sync that arrives after the resync has set its
time is ignored.

A mode whose header has ``agreed`` clear sends no decision, so a tile waits
for as long as the network runs such modes, and it joins after the first
usable decision of a mode with ``agreed`` set. An image in which no mode that
runs has ``agreed`` set cannot take a late tile in. Such a tile stays out
until a NoC reset and a new start.

While the tile has not started, every receiver of its messages reports each
of them as omitted from cycle 0 on, as for any silent tile. The tile itself
sends no report, so nothing vouches for it, and diagnosis charges the paths
of those messages and can name the tile, or a resource on one of its paths,
and fence it. In its first running cycle the tile sends the report of its
last waiting cycle: no record, an empty good-path vector and the stopped bit
set, which vouches for it at that evaluation as for a tile that rejoins
after a stop. A tile that diagnosis has fenced meanwhile stays fenced when it
runs.

While attachment A has not started and B runs, the manager follows B
(Agreement). Either attachment's decision slots count only once that tile
runs.

Schedule image
--------------

Each tile has two banks of 1,024 entries. An entry is 70 data bits protected
by 8 SECDED check bits. Entries 0 to 7 of a bank are the mode headers. Entries
8 to 1023 hold lists linked by 10-bit next pointers, and a next pointer of
zero ends a list.

Header entry ``m`` (mode ``m``):

=======  ===============  ===============================================
bits     field            meaning
=======  ===============  ===============================================
9:0      ``tx_root``      first entry of the TX list (zero: empty list)
19:10    ``rx_root``      first entry of the RX list (zero: empty list)
29:20    ``branch_root``  first branch entry of the chain
30       ``valid``        the mode exists in this bank
31       ``agreed``       the mode's branch is taken by agreement (it has
                          decision slots)
47:32    ``tx_pairs``     bit ``p`` set: TX buffer ``p`` is replicated in
                          this mode (Replicated messages)
63:48    ``rx_pairs``     bit ``p`` set: RX buffer ``p`` is replicated in
                          this mode
69:64    spare            zero
=======  ===============  ===============================================

Every list entry starts with ``kind`` (bits 1:0), ``instant`` (bits 21:2,
tick in cycle) and ``next`` (bits 31:22).

TX and RX entries (kind 0 and 1):

=======  ==============  ===================================================
bits     field           meaning
=======  ==============  ===================================================
57:32    ``route``       route from the sender (RX: the expected route)
61:58    ``tile``        TX: destination, RX: source
66:62    ``port``        message port
69:67    ``words_m1``    payload words minus one
=======  ==============  ===================================================

A TX entry's instant is the tick its message is injected. An RX entry's
instant is the tick its message is delivered, by the latency formula below.
A TX entry whose port is above 19 sends nothing.

Branch entries (kind 2): ``mask`` (bits 39:32), ``match`` (bits 47:40) and
``target`` (bits 50:48). A branch entry is taken when ``(context & mask) ==
match``, and then the next cycle runs mode ``target``. Otherwise the chain
continues at ``next``. The last entry of a chain has mask zero and is always
taken. Only the first entry of a chain uses its instant, the branch instant.

Power entries (kind 3): ``op`` (bits 33:32: 0 quiesce, 1 wake, 2 performance
level) and ``level`` (bits 37:34). They sit in the TX list and are handed to
the power controller on their instant.

A mode's TX list holds TX and power entries in instant order, and ends with
a next pointer of zero. Its RX list holds RX entries in instant order, except
that the two entries of a replicated message are consecutive (Replicated
messages). The
branch chain is reached only through ``branch_root``. A chain in which no
entry is taken keeps the current mode and is reported as an overrun. So is a
TX list that holds an RX or branch entry, a pointer into entries 1 to 7, a
chosen mode whose header is not valid, or a first chain entry reached after
its instant. The TX walker reads up to two entries beyond the one that fires
next, so an overrun in a TX list can stop the tile before the TX entries
ahead of the bad one fire. After an overrun or an uncorrectable entry the
walkers keep walking, so the mode stays right for the guardian, but the tile
sends no TT message until the next NoC reset and start. The first overrun and
the first uncorrectable entry after a start each add one to the tile's
SCHED_ERRORS, and later ones before the next start add nothing. Only walker
reads count here. An uncorrectable word found by an APB or scrub read ends
that read with an error and neither stops the tile nor counts in
SCHED_ERRORS.

SECDED
~~~~~~

Check bits are made by the block on every write and are never written by
software. Data bit ``j`` sits at Hamming position ``p_j``, the ``j``-th
integer of at least 3 that is not a power of two (3, 5, 6, 7, 9, ...). Check
bit ``i`` below the last is the XOR of the data bits whose position has bit
``i`` set. The last check bit is the XOR of all other bits. The codeword is
``{check, data}``. Schedule entries use 8 check bits over 70 data bits and
guard windows 7 over 32. A single-bit error is corrected in use and written
back. A double-bit error in an entry that a walker needs stops TT
transmission at that tile and counts in SCHED_ERRORS as an uncorrectable entry
(see Schedule entries). A double-bit error in a window that the guardian reads
cuts the tile off and adds one to SCHED_ERRORS, unless the guardian has already
met an uncorrectable window since the last NoC reset or GUARD_CLEAR of the
tile.

Guard windows
~~~~~~~~~~~~~

Each bank has 1,024 windows. A window (32 data bits) holds ``start`` (bits
19:0, tick), ``length`` (bits 30:20, ticks) and ``last`` (bit 31, the last
window of its mode). Each mode owns a contiguous run of windows in start
order, beginning at the index in GUARD_ROOT for that mode. A TT flit may leave
the tile on tick ``k`` only if ``start <= k < start + length`` for a window
of the current mode, where ``k`` is the tick on which the flit is presented at
the guardian's input. The NI presents the flits of a message fired on instant
``i`` on ticks ``i + 1`` to ``i + F``, so its window is at least ``start = i +
1``, ``length = F``. The model merges back-to-back messages into one
window.

On tick 0 of every cycle the guardian takes the cycle's mode and bank and
reads the window at GUARD_ROOT. It then reads on in index order, at most one
window per tick and two ahead, and stops after the window with ``last`` set.
No window is open on ticks 0 and 1. A flit is checked only against the
current window, and the next window becomes current on the tick that the
current one ends (``start + length``). The windows of a mode must therefore
follow in start order without overlap, and the walk keeps pace with windows
of three ticks or more. A window of length zero never opens, and every window
closes at the end of the cycle.

Source rules
~~~~~~~~~~~~

The C model refuses an image that breaks any of these rules and names the
lowest-numbered rule that is broken.

1. Consecutive TX instants of a tile are at least the earlier message's
   length in flits apart, and a power entry is at least two ticks from the
   entries before and after it in its TX list. The TX walker reads one entry
   every two ticks and holds three.
2. Every TX and power instant is at least 1 and before the branch instant of
   its mode, and the branch instant is at least ``MinBranchInstant`` (16). The
   guardian takes the new cycle's mode on tick 0, so a mode's first window can
   open on tick 2 at the earliest.
3. Every delivery tick plus ``OmitWindow`` (4) is before the cycle ends.
4. The branch instant is at least ``max(32, 16 + 4 n)`` ticks before the cycle
   end, where ``n`` is the number of entries in the mode's branch chain.
5. Every report copy reaches its attachment before the diagnosis evaluation
   tick. The evaluation tick is before the cycle end and before the first
   decision slot of every mode, and an image with report copies has one. Both
   decision copies reach every tile before its branch instant. A mode with a
   report copy has one from every tile to each attachment other than the
   tile itself, and a mode with a decision copy has one from each attachment
   to every tile other than the attachment itself.
6. The two decision copies to a tile share no link and no router except that
   tile's own router, and the two report copies from a tile share none except
   the sending tile's own router.
7. No two TT flits of one mode leave one router output on one tick, with
   the flit ticks of Scheduled transmission and latency. Every message ends
   within its cycle (rule 3) and every running tile runs the network's mode,
   so flits of different modes never meet.
8. At most 1,024 guard windows per bank and 1,016 list entries per bank.
9. Every route stays in the mesh, has 1 to 12 hops, never turns back and ends
   at its destination, which is not its source. BE routes obey the
   west-first turn model: every west hop comes before every other hop.
10. A cycle is at least ``MinCycleTicks`` (64) and at most 2^20 ticks.
11. In every mode, the TX entries of a TX buffer marked in ``tx_pairs`` come
    in pairs, and copy B is the next TX entry after copy A in the tile's TX
    list, with the same buffer, destination and words. The destination's RX
    buffer of that port is marked in ``rx_pairs`` of the same mode, and a
    marked RX buffer receives only copies of pairs.
12. The two routes of a pair share no link and no router other than the
    source's and the destination's.
13. No single fault of the fault model (Replicated messages) at a resource
    of either route, other than the source and destination tiles and their
    routers, makes both copies of a pair fail in a cycle.

Scheduled transmission and latency
----------------------------------

A TX entry fires on its instant. A message of ``F`` flits over ``R`` routers
(``R = hops + 1``) fired on tick ``i`` is published in the destination's RX
buffer on tick

``L = i + T_tx + 2 R + (F - 1) + T_rx``, with ``T_tx = 3`` and ``T_rx = 3``,

so ``L - i = 9 + 2 hops + words``. The head enters the source router's first
stage on tick ``i + T_tx`` (Guard windows give the ticks at the guardian), and
the other flits follow on consecutive ticks. Flit ``f`` (0 for the head)
leaves router ``r`` of the path (0 for the source's router) on tick
``i + T_tx + 2 r + 1 + f``, so the head leaves the destination router toward the ejector
on tick ``i + T_tx + 2R - 1`` and the tail on ``L - 4``. The message is
published four ticks after its tail reaches the ejector. Seven routers and ten
flits give 29 ticks against the specification's limit of 36, as ``make test
TEST=tt_latency SEED=1`` measures. Best-effort load does not change ``L``,
because TT flits go first at the injector and at every router output and need
no credit. The arrival time in the RX status is ``now`` on tick ``L`` of the
cycle, so for a message in cycle ``c`` it is ``E + c * cycle_len + L`` while
the cycle length is unchanged.

Every TX entry sends ``words_m1 + 1`` payload words. A data message (port
``p`` below 16) carries the first words of the copy of TX buffer ``p`` that
was last published before its fire tick. Ports 16 to 19 give the kind of the
message (Links and flits), and its payload is the one given for that kind
under Per-cycle sync and lost time and under Reports and decisions, with zero
in every further word. A TX entry sends nothing while its tile's TT
transmission is stopped, while the tile is fail-silent, or while the tile's
previous TT message is still being sent.

A TX walker that reaches an entry on or after its instant, for example the
second of two entries with one instant, stops TT transmission at its tile
(status ``overrun``) and nothing is sent off its tick.

Replicated messages
-------------------

A TX buffer marked in ``tx_pairs`` of the current mode sends each of its
messages twice, as copy A and copy B, over two routes that share no link and
no router other than the source's and the destination's. Copy B is the next
TX entry after copy A in the TX list (power entries between them are allowed),
with the same buffer, destination and words, its own route and its own
instant. Both copies carry the same ``seq`` and ``mode``, and the head's
``copy`` bit is 0 for copy A and 1 for copy B. The scheduler takes the copy
of an entry from the list order alone. A TX entry of a marked buffer is copy
A, and the tile's next TX entry in the same cycle is its copy B. Messages of
unmarked buffers and of ports 16 to 19 have ``copy`` 0.

Both copies carry the words of the copy of the TX buffer that was last
published before copy A's fire tick. From copy A's fire tick until copy B's
last payload word has been read, the buffer is held. A TX write burst whose
last beat is written while its buffer is held is published on the first tick
after the hold ends, and its B response follows that publish as usual. While
that publish waits, the NI writes no further beat to any region, so the held
buffer never receives a second burst before the first is published. Later
beats fill the write-beat crossing FIFO (``afifo_depth`` entries) and then
wait at WREADY. No error is returned and no beat is lost. The hold also
ends when the next TT message fired at the tile is not copy B of that buffer,
when copy B sends nothing (Scheduled transmission and latency), when the tile's
TT transmission stops or the tile becomes fail-silent, at the end of the
cycle, and at a NoC reset.

At the destination an RX buffer marked in ``rx_pairs`` of the current mode
has two RX entries per message, which are consecutive in the RX list, copy A's
first. The list is in instant order with each pair placed at the earlier of
its two instants. Each copy is an expectation of its own, with its own route
and delivery tick, and is matched only by an arrival with its own ``copy``
bit. The monitor arms, matches, classifies and reports each copy as it does
any expected message, so a failed copy gives one failure result on its own
path, counts in MON_FAILS and is charged by diagnosis like any other.

A copy of a replicated message is published only if its CRC is good, its
destination is the tile's own, the monitor classifies it good, and the other
copy of its pair has not been published. A delayed copy is never published.
The copy that is not published is written into the unpublished half of the
buffer and dropped, with no RX_NEW, no status change and no count. The RX
status of a replicated message has ``paired`` set and ``copy`` naming the
published copy (RX buffers). When both copies fail, nothing is published and
the buffer keeps its previous message. Duplicates are removed per pair, so a
buffer that is sent twice in one cycle, with one sequence number for both
pairs, is published twice. While the monitor checks nothing (Monitor and fault
classes) the pair rule does not apply, and every data message with a good CRC
and the tile's own destination is published with ``paired`` clear.

=====================================  ===========================================================
case                                   outcome
=====================================  ===========================================================
both copies good                       the first to arrive is published, the other is dropped
one copy fails                         the other is published on its own publish tick, the failed
                                       copy is classified, reported and charged on its own path
both copies fail                       nothing is published, two failure results
two pairs of one buffer in one cycle   each pair publishes once
=====================================  ===========================================================

SINGLE_COPY in the tile window counts the pairs of which one copy was
published and the other failed (omission, corruption, delay or misroute). A
pair of two good copies, of which one is dropped, does not count, and neither
does a pair of two failed copies. It adds one at the latest on the tick the
monitor decides the later of the two copies' results.

The delivery tick of a replicated message is ``L`` of the copy that arrives
first in the fault-free schedule, and when that copy fails it is ``L`` of the
other. Both are fixed by the schedule, so replication adds no jitter. Measured
from copy A's fire tick ``i_A``, copy B fired on ``i_B`` is delivered after
``(i_B - i_A) + 9 + 2 hops_B + words`` ticks. For seven routers and ten flits
on both copies with one idle tick between them (``i_B = i_A + 11``) that is
40 ticks, against 29 for copy A, as ``make test TEST=replica_latency SEED=1``
measures. The latency limit of 36 ticks applies to the fault-free delivery.

The fault model of source rule 13 is a permanent fault at one link or router
that drops every TT flit it carries, corrupts one data bit of every flit,
delays every flit by one tick, or sends every head to the wrong output. A late
copy A can meet copy B at the destination router's eject output, and a
misrouted copy can cross the other copy's route, so the C model simulates each
such fault at every resource of both routes and refuses an image in which one
of them makes both copies fail. In practice this needs an idle tick between
the two copies wherever both pass. A detour mode can leave a buffer unmarked
where the fenced mesh has no disjoint pair, since the marking is per mode. A
corner tile with one link fenced has no disjoint pair of routes at all, so a
detour mode around that link can carry no report or decision copies of that
tile either (source rules 5 and 6).

Start and bank commit
---------------------

After a NoC reset no bank is active, both banks of every tile are writable
and both are *unloaded*. A bank becomes loaded on a tile when its schedule
entries or windows are first written after the reset. Firmware starts the
network with the sequence

1. ``apb_write(SCHED_BANK_SEL, b)``
2. write bank ``b`` of every tile: entries, windows, GUARD_ROOT, BE routes and
   CYCLE_LEN\ ``b``
3. ``apb_write(COMMIT_AT_CYCLE, n)`` (``n`` is ignored while stopped)
4. ``poll(STATUS.ACTIVE_BANK == b)`` with ``STATUS.RUNNING`` set

The network is stopped from a NoC reset until a start is accepted, and a commit
while stopped is the start. The network is started once after each NoC reset,
because a COMMIT_AT_CYCLE write while it is starting or running is never a
start. A start is refused with PSLVERR, and sets STATUS.COMMIT_REFUSED, if bank
``b`` is unloaded on any tile or CYCLE_LEN\ ``b`` is out of range. An accepted
start sends the start-up sync and every tile runs cycle 0 of bank ``b`` from
mode 0's roots at the epoch. STATUS.ACTIVE_BANK and RUNNING change when every
tile has started.

While the network is starting or running, only the inactive bank, its
GUARD_ROOT entries, its CYCLE_LEN and its EVAL_TICK are writable, and so are
the BE routes, which are not banked. A write into the active bank, including
its GUARD_ROOT, CYCLE_LEN and EVAL_TICK, ends with PSLVERR and changes nothing.
Reads of either bank stay open.

A write of COMMIT_AT_CYCLE ``n`` names bank SCHED_BANK_SEL. It is accepted only
if that bank is not the active one, is loaded on every tile and has a legal
CYCLE_LEN, no commit is pending, and the cycle count is at most ``n - 2`` on
the tick the write completes. Otherwise it ends with PSLVERR and sets
STATUS.COMMIT_REFUSED, which stays set until the next accepted commit. The
written value is the low word of the target cycle, and the commit is accepted
when the signed 32-bit difference ``n - 2 - cycle`` is not negative. A write
while the network is starting is refused.

An accepted commit sets STATUS.COMMIT_PENDING. It reaches every tile
``CtlLatency`` (3) ticks later, so at the latest in tick 2 of cycle ``n - 1``,
which is before that cycle's branch instant. At the boundary into cycle ``n``
the old bank's branch chain has chosen the mode, and every tile starts the new
bank at that mode's roots. A commit that coincides with a pending mode switch
thus honors the switch. STATUS.ACTIVE_BANK changes and COMMIT_PENDING clears
when every tile has switched. A tile whose TT transmission is stopped, or that
is cut off or fail-silent, still switches banks on the cycle count, so it
acknowledges too. From the acceptance of a commit until ACTIVE_BANK changes,
writes into either bank end with PSLVERR, because a tile may already have
fetched the new bank's roots. A NoC reset clears a pending commit.

Guardian
--------

The guardian sits between the NI and the router's local input and delays
every flit by one cycle. Before cycle 0, and on a tile that has not started,
it passes nothing except the time master's start-up syncs. While the tile
runs it passes a TT flit only inside a window of the current mode, and it
blocks every other TT flit and counts it in GUARD_VIOLATIONS. A blocked flit
closes its packet: flits of the same packet are blocked too, and if the head
had passed, a poisoned tail is sent in place of the first blocked flit. BE
flits pass while the tile runs and is neither cut off nor fail-silent, and a
tile whose TT transmission is stopped still runs. Violations in GUARD_LIMIT
consecutive cycles, a fence, or an uncorrectable window cut the tile off: no
TT or BE flit passes, an open BE worm is closed with a poisoned tail, and the
cut-off lasts until firmware writes the tile's bit in GUARD_CLEAR. A
fail-silent tile passes no flit either, without a cut-off.

Every TT flit blocked while the tile is neither cut off nor fail-silent is
counted, before start and the rest of a closed packet included. Only cycles
with a violation while running count toward GUARD_LIMIT, and a limit of zero
acts as one. The cut-off is set on the tick after its cause, and a cause on
the tick of a clear wins. A GUARD_CLEAR also restarts the count of
consecutive violation cycles. A fence of the tile or of its router is a cause
on every tick it holds, so GUARD_CLEAR has no effect until the fence is
lifted, and a lifted fence leaves the tile cut off until the next
GUARD_CLEAR. A poisoned tail carries zero data. The guardian closes a BE worm
by marking the NI's next flit on that VC as a poisoned tail, and it returns
the credits of the BE flits it blocks. A read of an uncorrectable window ends
with an error, and a read that finds a single-bit error counts it and writes
the word back, as the scheduler does.

Monitor and fault classes
-------------------------

The monitor arms an expectation for each RX entry of the current mode and
matches every TT arrival against it. An expectation is matched by an arrival
whose head names this tile as destination and carries the expectation's
source and port. Each expected message gets exactly one result and each
unexpected arrival one misroute.

==============  ======  ===========================================================
class           code    decided when
==============  ======  ===========================================================
good            0       CRC good, destination own, mode and sequence as expected,
                        published on the RX entry's instant
omission        1       nothing matched while its head window is open, up to the
                        on-time head tick plus OmitWindow (4)
corruption      2       CRC bad or poisoned
delay           3       matched and CRC good but published on a tick other than the
                        instant (within the window), or a stale sequence number
misroute        4       destination not this tile, wrong mode tag, or no armed
                        expectation
==============  ======  ===========================================================

An arrival is matched on the tick its head reaches the ejector, to an armed
expectation with its source and port whose on-time head tick (the instant
minus ``words + 5``) is at most ``OmitWindow`` ticks away. An arrival outside
every window is an unexpected misroute, and the expectation it missed ends as
an omission. An arrival whose head names another destination tile matches no
expectation, even one of its source and port whose window holds it. It is an
unexpected misroute, and the expectation stays armed for the message that was
meant for it. The destination is read from the head before the CRC is known,
so a head whose destination field was corrupted on the way also gives a
misroute, and its expectation ends as an omission. For a matched arrival the
checks run in this order: corruption, then misroute (mode tag), then delay
(tick or sequence), then good.

A tile decides at most one result per tick: an arrival's result two ticks
after its publish tick, and omissions on the first free tick after their
window closes. A sync is classified delay when the time base finds its time
wrong (Per-cycle sync and lost time). The RX entry of every sync names the
time master as its source, so a sync from another tile matches no expectation
and is an unexpected misroute, recorded and reported like any other. The time
base does not accept it (Time base). Every good arrival other than a sync
vouches for local time. An RX walker that reads an entry on or after its
on-time head tick logs a monitor overrun and checks nothing more in that
cycle.

The NI publishes a data message (ports 0 to 15) into its RX buffer only when
its CRC is good, its destination is the tile's own and the monitor classifies
it good or delay on its publish tick. A message of any other class is counted
in MON_FAILS and recorded in the tile report like every failure, but it is
not published: the RX buffer keeps the previous message, its status and
publish counter do not change, and RX_NEW is not set. The RX status
therefore always holds class 0 or 3. While the monitor checks nothing
(before cycle 0, while the tile's TT transmission is stopped, and for the rest
of a cycle after a monitor overrun) the class is good, so every data message
with a good CRC and the tile's own destination is published then.

Reports and decisions
~~~~~~~~~~~~~~~~~~~~~

Every tile sends its report twice per cycle, one copy to each manager
attachment, in the reserved slots of the schedule (TX entries with port 18). A
copy for an attachment's own tile is handed over inside the tile. It reaches
the manager on the tick after that tile's cut-off tick (below), or on the
first later tick on which no report copy arrives at that tile from the
network. A report sent in cycle ``c`` carries the results of cycle ``c - 1``.

=================  ==========================================================
payload bits       contents
=================  ==========================================================
7:0                event levels, sampled once per cycle on the cut-off tick
15:8               overflow count: failures beyond twelve, saturating at 255
19:16              number of failure records, 0 to 12
20                 stopped: the tile's TT transmission was stopped on at
                   least one tick of the reported cycle
143:64             good-path vector: the OR of the paths of the messages
                   classified good, in resource id order (word 1 and word 2
                   bits 15:0)
503:144            twelve 30-bit failure records, record ``i`` at bits
                   ``144 + 30 i + 29`` to ``144 + 30 i``, unused ones zero
=================  ==========================================================

A record holds the class minus one (bits 1:0: 0 omission, 1 corruption, 2
delay, 3 misroute), the source tile (bits 5:2) and route codes 0 to 11 of the
expected route (bits 29:6, the thirteenth code is an implied eject). A record
with route zero belongs to an arrival that matched no expectation, and its
path is unknown. Records are kept in the order the results are decided. The
cut-off tick is the tick on which the cycle's first report TX entry fires
while the tile's TT transmission is not stopped. Both copies carry the one
sample taken there, whichever attachment the first copy goes to. A stopped
tile sends no report. A tile that rejoins sends, in its first running cycle,
the report of its stopped cycle: no record, an empty good-path vector and the
stopped bit set.

A decision has two payload words. Word 0 holds the cycle number the decision
is for (bits 43:0), the network's mode in that cycle (bits 46:44) and the
context (bits 55:48). Word 1 is zero. A probe has one word, the sender's
``now`` on its injection tick.

Agreement
~~~~~~~~~

The manager takes the network's mode, bank and time base from attachment A's
tile. It takes them from attachment B's tile instead while A's tile or router
is fenced, or while A has not started and B runs (Late start). Each attachment
always hears the manager's own copy of the decision, so its mode is the
network's.

The manager ORs the event levels of every report taken in the cycle and the
recovery fault field into an 8-bit context. On the cycle's first decision slot
it latches the context, the network's mode and the cycle count as the
decision word. A decision slot is a tick on which attachment A's or B's
scheduler fires a TX entry with port 19, whether or not that tile's TT is
stopped. On the latching tick each attachment's agent receives a copy inside
the tile, and every decision copy sent in the cycle carries the latched word.

A mode whose header has ``agreed`` clear has no decision slots. Its tiles
evaluate the chain with context zero and never stop for a missing decision.
In a mode with ``agreed`` set, every tile applies the decision it has heard at
its branch instant. A copy whose cycle field differs from the tile's own
cycle count, or that arrives on or after the tile's branch instant, is
dropped. A tile that has heard no copy, two copies whose word 0 differs, or a
decision whose mode is not its own applies none. It keeps its mode and stops
TT transmission for the next cycle. Every cycle of a mode with ``agreed`` set
in which a running tile applies no decision, stopped cycles included, counts
one in its DECISIONS_LOST and raises IRQ_STATUS.DECISION_LOST at the
boundary.

A stopped tile sends nothing, its reports included, and checks no arrivals,
but it still takes decision copies by kind and port. When it hears a
decision, it reads the header of the decision's mode and that mode's first
chain entry in the bank active in that cycle. The decision is usable when
its first copy arrived before that entry's instant (the branch instant of the
decision's mode) and no differing copy arrived before that instant. The tile
does not compare the decision's mode with its own. At the branch instant, or
as soon as the reads complete if that is later, the tile evaluates the chain
with the decision's context and runs from the next boundary in the mode that
the chain names. Without a usable decision it stays stopped for another
cycle. These reads are checked like the walkers' own, so an invalid header or
a first chain entry that is not a branch entry is an overrun (Schedule
image). Source rule 4 leaves room for the extra header read.

Diagnosis and recovery
~~~~~~~~~~~~~~~~~~~~~~

Diagnosis keeps, for every resource ``r``, an 8-bit suspicion ``s[r]``, an
8-bit count ``n[r]`` for the current cycle and a good flag ``g[r]``. Between
tick 0 and the evaluation tick (EVAL_TICK of the running bank) it takes the
first copy of each tile's report that arrives with a good CRC, from either
attachment or from the attachment's own tile. Later copies of that tile in the
cycle, and copies on or after the evaluation tick, are ignored. When copies
arrive on one tick, attachment A's is taken first. A copy that arrives while
four taken reports still wait to be counted is not taken, and a later copy of
that tile in the cycle can still be. A taken report's event
levels go to the manager, its good-path vector is ORed into ``g``, and each of
its records whose route is not zero and whose path contains no fenced resource
adds one to ``n[r]`` of every resource ``r`` on its path. DIAG_RECORDS adds
the record count of every taken report, whether or not its records charge a
resource. No report is taken while EVAL_TICK is zero, and no evaluation takes
place while EVAL_TICK is not below the cycle length.

A tile whose TT transmission is stopped sends nothing in that cycle, so its
receivers report every one of its messages as omitted. These records must
neither charge a healthy tile that missed both decision copies nor hide the
records of other sources on the same paths. Diagnosis therefore keeps a
second count ``m[r]``, which takes only the records whose source tile is a
candidate. A candidate is a tile of the configured mesh that was silent (see
below) on the tick of the last applied evaluation or of a held evaluation
since. A tile stopped for a whole cycle sent no report in it, so it is a
candidate for the reports that carry that cycle's results. At an applied
evaluation, when every candidate with a record among the counts has had a
report with the stopped bit taken for the evaluation, ``n[r] - m[r]`` takes
the place of ``n[r]`` below, so only the records of other sources charge a
resource. The stopped bit of any other taken report vouches for its source
tile ``t``, and so does every stopped bit when the counts are not reduced:
every resource to which a record with source ``t`` added a count for the
evaluation is treated as good at that evaluation, as if its bit were set in
``g``. Both rules hold whatever order the reports arrive in, and both counts
saturate at 255.

A stopped tile sends its report of the stopped cycle only once it runs again,
so diagnosis waits for it. A tile is silent in a cycle when none of its report
copies was taken in that cycle. An evaluation is held when some tile of the
configured mesh is silent in the evaluation's cycle, records with that tile
as source have added counts for the evaluation, and no report of that tile
with the stopped bit has been taken for it. A held evaluation leaves every
``s[r]`` unchanged and gives no name or group. Its counts ``n`` and ``m``,
good flags ``g``, stopped tiles and per-source charges are kept, and the next
cycle's reports add to them, so the next evaluation judges both cycles
together. At most two evaluations in a row are held, and the third is applied
whatever the reports say. A tile stopped for up to three cycles in a row is
therefore never charged for its omitted messages, and a fault whose records
come from other sources keeps its full charge. A fault that silences a tile
(on its injection side or its router) is judged one or two evaluations later
than other faults, on the counts of every cycle since the last applied
evaluation.

At an applied evaluation, for every resource that is not fenced, ``s[r]`` rises
by DIAG_WEIGHT times ``n[r]`` (saturating at 255) if ``n[r]`` is not zero and
``g[r]`` is clear, and otherwise falls by DIAG_DECAY (not below zero). Then
``n`` and ``g`` are cleared, and FAULT_COUNT adds one for every resource
whose ``n[r]`` was not zero before the reduction by ``m[r]``. Among the
resources that are neither fenced nor masked (see FENCE_CLEAR below), let
``s1 >= s2 >= s3`` be the three largest suspicions (ties go to the lower id).
The first is named when ``s1`` is at least DIAG_THRESHOLD and ``s1 - s2`` is
at least DIAG_MARGIN. Otherwise, if ``s1`` is at least DIAG_THRESHOLD, the
first two form an ambiguity group, with the third added when ``s1 - s3`` is
below DIAG_MARGIN. A name or group is ready ``DiagEvalTicks`` (96) ticks after
the evaluation tick. A named resource's class is the class of the last record
that charged it, and 1 for a resource that no record has charged since the
NoC reset. Naming clears the suspicion of every other resource, and a
fenced resource's suspicion is frozen. A one-flit transient charges at most a
few records once and stays below the reset value of DIAG_THRESHOLD (4).

Recovery fences a named resource one tick after the name, through a
registered fence vector: a tile at its guardian, a link at the ports at both
of its ends, and a router at every neighbour's port that faces it and at its
own tile's guardian. A fence that would cut off the last working manager
attachment (its tile or its router fenced while the other attachment's tile
or router already is) is logged and not applied. The fault field is the OR of
FAULT_EVENT of every fenced resource, and it enters the context on the next
decision slot, so a detour mode chosen by the branch chain runs from the
following boundary. An ambiguity group is logged, one entry per member in
rank order (the most suspected first), when its members differ from those of
the last group logged, and it raises IRQ_STATUS.AMBIGUOUS. DIAG_GROUP lists
the members in the same order.

Firmware can fence and unfence by register. A manual fence follows the same
attachment rule as a name: it is refused and logged as class 6 when it would
leave neither attachment working, and a second fence on the attachment that
is already lost is applied. Every FENCE_SET that is not refused is logged as
class 7, also when the resource was already fenced. A FENCE_SET or
FENCE_CLEAR of an id that is not in the configured mesh changes nothing and
is not logged. Entries made on one tick are logged in this order: the name,
the group members and then the manual fence.

A FENCE_CLEAR that lifts a fence in cycle ``c`` sets the resource's suspicion
to zero and masks it in diagnosis until the boundary into cycle ``c + 2``.
While it is masked, records whose path contains it are dropped as for a fenced
resource, its suspicion stays zero and it is not ranked. The reports taken in
cycles ``c`` and ``c + 1`` carry the results of cycles in which the fence
still acted, so none of them can name the resource again. Only failures from
cycle ``c + 1`` on, reported from cycle ``c + 2`` on, charge it, so a healthy
resource stays in service and a resource that is still faulty is named and
fenced again. A FENCE_CLEAR of a resource that is not fenced has no effect.
When the fence of a router is lifted, its neighbours' ports open at once.
The guardian of a tile whose own or router fence is lifted stays cut off
until firmware writes GUARD_CLEAR (Guardian).
A FENCE_CLEAR that meets a name of its resource (Ordering where requests
meet) lifts the fence that the name sets on that tick, so the resource is
zeroed and masked from that tick as above.

Best-effort traffic
-------------------

A BE packet has the message format with kind 5 and port 0 (Links and flits),
and its ``seq`` and ``mode`` are zero. Its route is the sender's BE route
table entry for its destination as it stands on the tick the head is injected,
and ``hops`` is counted from that route. The NI sends the packets of its send
queue in queue order, one at a time, on the VC that each descriptor names. It
starts a packet only when the packet is complete in the send queue, and every
flit waits for a credit of its VC, so a packet can pause in the middle. A TT
message goes first (Ordering where requests meet). The guardian passes BE
flits only while the tile runs and is neither cut off nor fail-silent
(Guardian). The flits it blocks are credited and counted nowhere, so a packet
that the NI sends before the tile runs, or while it is cut off or fail-silent,
is lost without a count.

The receiver puts a packet in the receive queue and raises IRQ_STATUS.BE_RX. A
head that finds no room in the receive queue for its whole packet waits at the
ejector, and the packet waits in the network behind it. A head that has waited
more than BE_STALL_LIMIT ticks is dropped with its packet, and so is every
later BE head that finds no room, until one finds room. The two VCs share one
wait count, which adds one on every tick on which a head of either VC waits
and restarts when a head is taken or dropped. BE packets for a tile whose tile
side is in reset are dropped the same way. Dropped packets are credited.

Tile AXI port
-------------

Every tile port is an AXI4 slave with 64-bit data. Every beat must be 64 bits
(``AxSIZE`` 3) at an aligned address with all byte strobes set, WLAST must be
set on the last beat and on no other, and bursts are INCR, WRAP (2, 4, 8 or 16
beats) or FIXED. Registers take single-beat accesses only. Unused register
bits are ignored on write and read as zero. An access that breaks a rule of
this section ends with an error response (AXI error responses).

Up to eight writes and eight reads can be outstanding. Write data is accepted
only for a burst whose AW has been accepted, and the next AW only after the
last W beat of the previous burst. Writes are carried out in the order their
AW was accepted and reads in AR order. The order between a read and a write
is free, and responses keep AXI ID ordering. A read returns the NoC side's
state of one tick between its AR handshake and its first R beat.

A tile's NI is idle when every AW and AR accepted on its port has had its B
or last R handshake and the NoC side has taken every write beat and read
command from the crossing. The power controller sees this level on
``clk_noc`` at most three NoC cycles after the last handshake, and requests
quiescence only while it is high.

The tile's own address map is listed below. A reset value of "live" means
that the register follows the hardware from the end of the reset.

===============  ===========  ====  =========  ====================================================
offset           region       type  reset      contents
===============  ===========  ====  =========  ====================================================
0x0000 - 0x03FF  TX_BUF[16]   RW    undefined  buffer ``p`` at ``0x40 p``, eight words
0x0800 - 0x0FFF  RX_BUF[16]   RO    below      buffer ``p`` at ``0x800 + 0x80 p``, ten words
0x1000           BE_TX        WO    empty      BE send queue
0x1100           BE_RX        RO    empty      BE receive queue, a read pops a packet
0x1180           BE_RX_COUNT  RO    0          packets waiting in the receive queue
0x1200           EVENTS       RW    0          event levels (7:0)
0x1208           IRQ_STATUS   W1C   0          interrupt bits (3:0), Interrupts
0x1210           IRQ_ENABLE   RW    0          enable of each IRQ_STATUS bit (3:0)
0x1218           TILE_STATUS  RO    live       tile status (8:0), Interrupts
0x1220           TIME         RO    live       ``now``
0x1228           CYCLE        RO    live       cycle count (63:20) and tick (19:0)
===============  ===========  ====  =========  ====================================================

AXI error responses
~~~~~~~~~~~~~~~~~~~

A burst whose start address is in no region ends with DECERR. Any other
broken rule ends with SLVERR. An access that ends with an error has no effect.
A read that ends with an error returns it on every beat with zero data, and a
write that ends with an error still takes all its beats and returns one B
response. The cases are these.

======  ==================================================================================
resp    case
======  ==================================================================================
DECERR  a start address in 0x0400 to 0x07FF, 0x1080 to 0x10FF, 0x1181 to 0x11FF or above
        0x1228, or with an address bit above bit 15 set in a wider address type
SLVERR  ``AxSIZE`` other than 3, the reserved burst type, a start address that is not a
        multiple of 8, or a WRAP burst of other than 2, 4, 8 or 16 beats
SLVERR  a write beat whose WSTRB is not all ones, or whose WLAST does not match its
        position in the burst
SLVERR  a TX buffer write that does not begin at word 0 of a buffer or has more than eight
        beats, and a TX buffer read that touches a word past word 7 of its buffer
SLVERR  any RX buffer write, and an RX buffer read that touches words 10 to 15 of its slot
SLVERR  a read from 0x1000 to 0x107F of more than one beat, a write there at any address
        but 0x1000, and a BE_TX write that is WRAP, whose descriptor has zero or more
        than eight words or names the own tile or a tile outside the mesh, or whose beat
        count is not the descriptor's words plus one
SLVERR  any write to BE_RX, any access from 0x1108 to 0x117F, and a BE_RX read that is
        WRAP or INCR of more than 16 beats
SLVERR  a register access of more than one beat, and a write to BE_RX_COUNT, TILE_STATUS,
        TIME or CYCLE
SLVERR  every access accepted before a NoC reset whose response the port had not
        taken from the crossing by the second or third ``aclk[t]`` edge after the
        reset asserted, also a write that was carried out before its response was lost
======  ==================================================================================

A WRAP burst touches every word of its aligned block. A write response
already shown on the B channel when a NoC reset hits keeps its value, as AXI
requires.

TX buffers
~~~~~~~~~~

A write burst to a TX buffer must begin at its word 0 and stay inside the
buffer (one to eight beats). The words written become the buffer's next copy,
published when the burst's last beat has been written, and B is returned after
publication. Words a burst did not write are undefined in the new copy. The
injector always sends the last published copy, and a message that has started
is sent whole from one copy. Reads of a TX buffer return the last published
copy. A read burst must stay inside the buffer's eight words, so a WRAP burst
of 16 beats ends with SLVERR. A FIXED write burst writes every beat into word
0, and a FIXED read of a TX or RX buffer, of any length, returns its start
word on every beat. Until its first publication after a NoC reset a TX buffer
holds undefined data, and the injector sends that data if the schedule fires
the buffer.

RX buffers
~~~~~~~~~~

Words 0 to 7 of an RX buffer are the payload of the last published message and
words 8 and 9 its status. Only messages that the monitor classifies good or
delay are published (Monitor and fault classes). Word 8 holds ``valid`` (bit
0), class code (bits 3:1, the monitor's result, 0 good or 3 delay), ``words``
(bits 7:4), ``seq`` (bits 15:8), ``mode`` (bits 18:16), source tile (bits
23:20), ``copy`` (bit 24, the copy bit of the published message's head),
``paired`` (bit 25, set for a replicated message) and a publish
counter (bits 63:32) that counts every publication into
that buffer since reset. Word 9 is the arrival time. A read burst inside one
buffer, of any burst type, returns words of one published message and its
status, whatever arrives meanwhile. A NoC reset clears words 8 and 9, the publish
counter included, and words 0 to 7 are undefined until the buffer's first
publication after it.

BE queues
~~~~~~~~~

A write burst to BE_TX carries one packet: beat 0 is a descriptor (destination
in bits 3:0, VC in bit 4, payload words in bits 11:8, other bits ignored) and
beats 1 to ``words`` the payload, so the burst (INCR or FIXED) has exactly
``words + 1`` beats. AW is held until the send queue has room for a packet of
the largest size and the previous BE_TX burst has had its response. A
single-beat read anywhere from 0x1000 to 0x107F returns zero.

A read burst at BE_RX returns the oldest packet, descriptor first (``valid``
in bit 31, source in bits 3:0, VC in bit 4, words in bits 11:8, poisoned in
bit 12) and then its payload, beats past the packet return zero, and the
packet is removed at the burst's end. The burst is INCR of up to 16 beats or
FIXED of any length, and a FIXED burst returns the same beats as an INCR burst
of its length. The packet a BE_RX
burst returns is fixed when the burst starts: a burst that starts on an empty
queue returns zeros and removes nothing, even if a packet arrives meanwhile. A
BE_RX read cut off by a tile reset may already have removed its packet.

Packets between two tiles keep their order within a VC while their route
stays the same, and the two VCs may overtake each other. The receive queue
holds packets in the order in which their tails reached the ejector. A packet
with a bad CRC, a poisoned flit, a wrong length or another destination is
discarded at the ejector, so the poisoned bit of a descriptor is always zero.

BE_DROPS counts the BE flits that find a full VC at the tile's router, and at
its ejector the flits of packets dropped by a stall or a tile reset, flits
past a packet's length, the rest of a packet after a poisoned payload flit
and any flit that reaches it outside a packet. BE_DISCARDS counts the BE flits
that the tile's router discards: every flit of a packet whose head it refused
for a route error, any other flit that reaches the front of a VC buffer outside
a packet (for example after its head was dropped at a full VC), and every BE
flit switched toward a fenced output, including the poisoned tail that closes
a cut worm. Flits lost at a fenced input are not counted. BE_REJECTS counts
the packets that the ejector has begun to queue and then discards whole: at
their tail (bad CRC, too few words, poisoned tail or another destination) or
when a new head arrives in place of their tail. That head must be on the
same VC of the same ejector. A head on the other VC is queued as usual and
leaves the open packet waiting for its tail. A flit counts in at most one
of BE_DROPS and BE_DISCARDS. The ejector counts a packet it discards either
once in BE_REJECTS or by its flits in BE_DROPS, never both.

A fence that lands while a packet is crossing the fenced link splits the
packet at the router that drives the link. The flits that left on the link
before the fence count in no BE_DISCARDS. One of them can still be on the link
when the fence lands, and the fenced input of the next router then drops it
uncounted. Every later flit of the packet is switched toward the fenced output
and counts once in that router's BE_DISCARDS, up to and including its tail, or
the poisoned tail with which the router closes the worm if the tail never
arrives. The router therefore counts the packet's flits less those that left
on the link. The router after the link forwards the flits it received and
closes the worm on the tick the fence lands, by marking the last flit it took
from the link as a poisoned tail, or by adding a poisoned tail when it holds
none of the worm's flits, and it counts nothing. The destination's ejector
counts the packet once in BE_REJECTS. A packet whose head had not left before
the fence counts all its flits at the router that drives the link and nothing
further on. A router fence splits the worms that cross the router at the
fenced ports of its neighbours, and the counter that takes a cut packet is
free within the rules above.

Interrupts
~~~~~~~~~~

===  ===============  ==========================================  ===========================
bit  name             set by                                      cleared by
===  ===============  ==========================================  ===========================
0    BE_RX            the receive queue is not empty (a level)    the queue becoming empty
1    RX_NEW           a message was published into an RX buffer   a write of one
2    TT_STOPPED       TILE_STATUS bit 7 rose                      a write of one
3    TIME_LOST        TILE_STATUS bit 6 rose                      a write of one
===  ===============  ==========================================  ===========================

An event on the tick on which a write of one reaches the NoC side leaves its
bit set. BE_RX ignores writes. RX_NEW is set only by publications into RX
buffers, not by syncs or internal messages, and a status bit already high
when a reset ends does not count as a rise. ``irq_tile`` is set while any bit
is set in both IRQ_STATUS and IRQ_ENABLE. That level is registered on
``clk_noc`` and passes a two-flop synchronizer on ``aclk[t]``. A change of
IRQ_STATUS or IRQ_ENABLE on a ``clk_noc`` edge is registered on the next
``clk_noc`` edge, and ``irq_tile`` follows on the second or third ``aclk[t]``
edge after that one. EVENTS, IRQ_ENABLE and the sticky bits are cleared by
either reset.

=====  ==============================================
bits   TILE_STATUS field
=====  ==============================================
0      running
1      active bank
4:2    mode
5      time valid
6      fail-silent
7      TT stopped
8      cut off
63:9   zero
=====  ==============================================

APB registers
-------------

The APB port is APB4 with 32-bit data and word accesses. PSTRB is checked
only on writes and PPROT is ignored. Reads of write-only registers return
zero, and unused register bits are ignored on write and read as zero.
Accesses complete without wait states, except those that go to a tile over
the config bus (every SCHED_ENTRY read, SCHED_ENTRY writes at +8, and every
WINDOW, BE_ROUTE and GUARD_ROOT access), which hold PREADY low until the tile
answers. APB has one transfer at a time, so two register requests never meet.

The global registers are listed below. A reset value of "live" means that the
register follows the hardware from the end of the reset. HWCFG is given for
the default configuration.

=======  ==================  ====  ==============  ================================================
offset   name                type  reset           contents
=======  ==================  ====  ==============  ================================================
0x000    ID                  RO    ``0x50504E01``  block identifier
0x004    HWCFG               RO    ``0x000A5044``  mesh_x (3:0), mesh_y (7:4), time master
                                                   (11:8), attachment A (15:12), attachment B
                                                   (19:16)
0x00C    STATUS              RO    0               RUNNING (0), ACTIVE_VALID (1), ACTIVE_BANK
                                                   (2), COMMIT_PENDING (3), COMMIT_REFUSED (4),
                                                   STARTING (5), LOADED0 (8), LOADED1 (9)
0x010    SCHED_BANK_SEL      RW    0               bank (0) that the tile windows, GUARD_ROOT
                                                   and commits address
0x014    CYCLE_LEN0          RW    0               bank 0 cycle length in ticks (20:0), 64 to
                                                   2^20
0x018    CYCLE_LEN1          RW    0               bank 1 cycle length (20:0)
0x01C    COMMIT_AT_CYCLE     RW    0               a write is a commit or a start, a read returns
                                                   the value written by the last commit accepted
                                                   while running
0x020    CYCLE_LO            RO    live            cycle count bits 31:0
0x024    CYCLE_HI            RO    live            cycle count bits 43:32 (11:0)
0x028    TICK                RO    live            tick in cycle (19:0)
0x02C    TIME_LO             RO    live            ``now`` bits 31:0, a read latches TIME_HI
0x030    TIME_HI             RO    0               ``now`` bits 63:32 as latched
0x034    RESYNC              WO    0               bit ``t`` requests a resync of tile ``t``
0x038    GUARD_CLEAR         WO    0               bit ``t`` clears tile ``t``'s cut-off
0x03C    GUARD_LIMIT         RW    2               consecutive violation cycles before cut-off
                                                   (3:0), reset ``guard_cut_cycles``
0x040    FAULT_LOG           RO    0               a read pops the oldest entry: valid (31),
                                                   class (30:28), resource (27:21), cycle bits
                                                   20:0
0x044    FAULT_LOG_COUNT     CW    0               entries waiting (4:0), dropped entries
                                                   (23:16), a write clears the dropped count only
0x048    IRQ_STATUS          W1C   0               interrupt bits (12:0), Block interrupts
0x04C    IRQ_ENABLE          RW    0               enable of each IRQ_STATUS bit (12:0)
0x050    TILE_RUNNING        RO    0               bit per tile, running
0x054    TILE_STOPPED        RO    0               bit per tile, TT transmission stopped
0x058    TILE_CUTOFF         RO    0               bit per tile, cut off
0x05C    TILE_FAILSILENT     RO    0               bit per tile, fail-silent
0x060    BE_STALL_LIMIT      RW    1024            ticks a BE head may wait at a full receive
                                                   queue (15:0), reset ``be_stall_limit``
0x064    EPOCH_LO            RO    0               epoch of the running network, bits 31:0
0x068    EPOCH_HI            RO    0               epoch bits 63:32
0x070    EVAL_TICK0          RW    0               bank 0 diagnosis evaluation tick (19:0)
0x074    EVAL_TICK1          RW    0               bank 1 diagnosis evaluation tick (19:0)
0x080    DIAG_WEIGHT         RW    1               suspicion weight (3:0)
0x084    DIAG_DECAY          RW    1               suspicion decay (3:0)
0x088    DIAG_THRESHOLD      RW    4               naming threshold (7:0)
0x08C    DIAG_MARGIN         RW    2               naming margin (7:0)
0x090    DIAG_RECORDS        CW    0               failure records taken by diagnosis (31:0)
0x094    DIAG_NAMED          RO    0               last named resource: valid (31), class
                                                   (10:8), resource (6:0)
0x098    DIAG_GROUP          RO    0               last ambiguity group: valid (31), count
                                                   (25:24), ids (6:0, 14:8, 22:16)
0x09C    DIAG_SUSP_SEL       RW    0               resource shown in DIAG_SUSP (6:0)
0x0A0    DIAG_SUSP           RO    live            suspicion of the selected resource (7:0)
0x0A4    FENCE_SET           WO    0               resource to fence (6:0)
0x0A8    FENCE_CLEAR         WO    0               resource whose fence is cleared (6:0)
0x0B0    FENCED0             RO    0               fence vector bits 31:0, bit ``r`` for
                                                   resource ``r``
0x0B4    FENCED1             RO    0               fence vector bits 63:32
0x0B8    FENCED2             RO    0               fence vector bits 79:64 (15:0)
0x0C0    CONTEXT             RO    0               the manager's latched context (7:0), the
                                                   network's mode (10:8)
0x0C4    PWR_TIMEOUT         RW    256             power handshake timeout in ticks (15:0), zero
                                                   disables it
0x0C8    SCRUB_CTRL          RW    0               ENABLE (0), INTERVAL in ticks (31:16)
0x0CC    SCRUB_CORRECTED     CW    0               words corrected by scrub reads (15:0)
0x0D0    SCRUB_FATAL         CW    0               uncorrectable words found by scrub reads
                                                   (15:0)
0x0D4    SCRUB_LAST          RO    0               last uncorrectable word: valid (31), tile
                                                   (19:16), RAM (12, 1 for a window), bank (10),
                                                   index (9:0)
0x400    FAULT_COUNT[80]     CW    0               resource ``r`` at ``0x400 + 4 r``: evaluations
                                                   at which diagnosis charged it (15:0)
0x600    FAULT_EVENT[80]     RW    0               resource ``r`` at ``0x600 + 4 r``: its fault
                                                   event code (7:0)
=======  ==================  ====  ==============  ================================================

A CW register is a saturating counter that resets to zero. A write of any
value clears it. The clear discards exactly the count that a read completing
on the same tick returns, and every event not yet in that count, those of the
tick of the clear included, counts after it.

ACTIVE_VALID always equals RUNNING, and ACTIVE_BANK reads zero while RUNNING
is clear. LOADED\ ``b`` is set while bank ``b`` is loaded on every tile. The
cycle, tick and time registers show the lowest-numbered tile whose time is
valid, or tile 0 while no tile's time is valid, as of the tick on which the
read completes. EPOCH is the time master's ``now`` on the tick its cycle 0
began. CYCLE_LEN is checked only at a start or commit. The two staged words
of SCHED_ENTRY are shared by every tile and entry. A bank becomes loaded on
an error-free entry write at +8 or window write. GUARD_ROOT and BE_ROUTE writes do not load it. Every setting
carried to the tiles (cycle lengths, GUARD_LIMIT, BE_STALL_LIMIT) reaches them
``CtlLatency`` ticks after its write. PWR_TIMEOUT reaches the power
controllers, and the diagnosis settings and EVAL_TICK reach diagnosis, on the
tick after the write completes.

EVAL_TICK0 and EVAL_TICK1 follow the write rules of CYCLE_LEN0 and
CYCLE_LEN1 (Start and bank commit). Diagnosis evaluates at the evaluation tick
of the bank the network runs.

A FENCE_SET or FENCE_CLEAR write names a resource in bits 6:0, and bits above
are ignored. An accepted write
reaches recovery as a one-tick request on the tick after it completes, and
recovery decides whether the fence is applied (Diagnosis and recovery).
FENCED shows recovery's fence vector. DIAG_NAMED and DIAG_GROUP hold the last
name and the last ambiguity group that diagnosis reported since the NoC reset,
and valid is zero before the first. The class of a name is its monitor result
code (1 to 4). In a group of two the third id reads zero. DIAG_SUSP shows the
suspicion counter of the resource in DIAG_SUSP_SEL as of the tick before the
read, and zero for a selection above 79. FAULT_EVENT ``r`` is the code that
recovery raises into the context while resource ``r`` is fenced.

APB error responses
~~~~~~~~~~~~~~~~~~~

An access ends with PSLVERR in the cases below and then has no effect, except
where the table gives one. PRDATA is zero whenever PSLVERR is set, except for
a read that finds an uncorrectable word, whose PRDATA is not defined. An
access that is refused before it reaches the config bus ends without wait
states. A refused BE_ROUTE write and a read of an uncorrectable word hold
PREADY low first, like any config bus access.

===============================================  ==================================================
case                                             note
===============================================  ==================================================
a write with PSTRB other than ``0xF``            any address. A COMMIT_AT_CYCLE write of this kind
                                                 is no commit and sets no COMMIT_REFUSED.
an address that is not word aligned              any access
an address in no register                        the global offsets missing from the table,
                                                 0x100 to 0x3FF, FAULT_COUNT and FAULT_EVENT
                                                 entries 80 to 127 (0x540 to 0x5FF, 0x740 to
                                                 0x7FF), 0x800 to 0xF_FFFF, a tile window of a tile
                                                 outside the mesh, 0x5060 to 0x50FF and 0x5140 to
                                                 0xFFFF of a tile window, and 0x20_0000 upward
a write to a read-only register                  the RO registers of both tables, TILE_STAT and
                                                 PWR_STATE included
a CYCLE_LEN\ ``b`` or EVAL_TICK\ ``b`` write      the value is kept
while bank ``b`` is protected
a refused COMMIT_AT_CYCLE write                  sets STATUS.COMMIT_REFUSED and
                                                 IRQ_STATUS.COMMIT_REFUSED (Start and bank
                                                 commit)
a FENCE_SET or FENCE_CLEAR write whose bits 6:0  no request reaches recovery
are above 79
a SCHED_ENTRY write at +C                        the check bits are never written by software
a SCHED_ENTRY write at +0, +4 or +8, a WINDOW    the staged word and the RAM are left unchanged
write or a GUARD_ROOT write while the bank in
SCHED_BANK_SEL is protected
a BE_ROUTE write that breaks a route rule        the entry is kept (Tile windows)
a SCHED_ENTRY read at +0, +4 or +8, or a WINDOW  PRDATA is not defined
read, that finds an uncorrectable word
===============================================  ==================================================

A bank is protected while it is active, while the network starts in it, and
while it is the target of a pending commit (Start and bank commit).

Fault log
~~~~~~~~~

The fault log holds up to 16 entries from recovery, at most one new entry per
tick. A read of FAULT_LOG returns the oldest entry and removes it. A read of an
empty log returns zero and removes nothing. An entry that arrives while the log
is full is dropped and counted in FAULT_LOG_COUNT bits 23:16, which stop at 255
and clear on a write of FAULT_LOG_COUNT by the rule of a CW register. The
write leaves the entries in the log. The entry's class is the monitor
result of a named resource (1 omission, 2 corruption, 3 delay, 4 misroute), 5
for each member of a new ambiguity group, 6 for a fence refused to keep a
manager attachment and 7 for a manual fence. Its cycle field holds bits 20:0 of
the cycle count when the entry was made.

Block interrupts
~~~~~~~~~~~~~~~~

===  ===============  ============================================  ======================
bit  name             set by                                        cleared by
===  ===============  ============================================  ======================
0    COMMIT_DONE      a start or commit completed on every tile     a write of one
1    COMMIT_REFUSED   a refused COMMIT_AT_CYCLE write               a write of one
2    FAULT_LOG        the fault log is not empty (a level)          the log becoming empty
3    AMBIGUOUS        recovery logged a new ambiguity group         a write of one
4    TT_STOPPED       a tile's TILE_STATUS bit 7 rose               a write of one
5    CUT_OFF          a tile's TILE_STATUS bit 8 rose               a write of one
6    FENCED           recovery fenced a resource that diagnosis     a write of one
                      named (a manual fence does not set it,
                      because firmware made it)
7    FENCE_REFUSED    recovery refused a named or a manual fence    a write of one
8    SCRUB_FATAL      a scrub read found an uncorrectable word      a write of one
9    POWER            a tile's power controller counted a denial    a write of one
                      or a timeout
10   MON_OVERRUN      a tile's monitor overran                      a write of one
11   DECISION_LOST    a tile had no usable decision for a cycle     a write of one
12   FAULT_LOG_LOST   a fault log entry was dropped                 a write of one
===  ===============  ============================================  ======================

An event on the tick of a write of one leaves its bit set. FAULT_LOG ignores
writes. A NoC reset clears every bit. ``irq_noc`` is high while any bit is set in both IRQ_STATUS
and IRQ_ENABLE.

Memory scrub
~~~~~~~~~~~~

While SCRUB_CTRL.ENABLE is set, the scrub reads every schedule entry and every
guard window of both banks of every tile over the config bus, one word per
read, in this order: entries 0 to 1023 of bank 0, entries of bank 1, windows
0 to 1023 of bank 0, windows of bank 1, tile by tile from tile 0, and then
from the start again. A read starts at least INTERVAL ticks after the previous
one (at least one tick) and only once the previous one has been answered.
APB goes first: a scrub read does not start while an APB config access is
waiting, and an APB config access that finds a scrub read outstanding waits
for its answer. Clearing ENABLE stops the walk after the outstanding read, and
setting it again continues with the next word. A NoC reset starts the walk
again at entry 0 of tile 0.

Every read corrects a single-bit error in the RAM, as described under SECDED.
A scrub read that finds one counts it in SCRUB_CORRECTED, and the tile's
ECC_CORRECTED counts it too. A scrub read of an uncorrectable word counts in
SCRUB_FATAL, records the word in SCRUB_LAST and sets IRQ_STATUS.SCRUB_FATAL.
A write-back is dropped if APB wrote the same entry or window after the read,
so the APB write is never overwritten.

Tile windows
~~~~~~~~~~~~

Tile ``t``'s window starts at ``0x0010_0000 + 0x1_0000 t`` and addresses bank
SCHED_BANK_SEL. The RAM words are not reset (Clocks and resets).

================  =================  ====  =====  ==============================================
offset            name               type  reset  contents
================  =================  ====  =====  ==============================================
0x0000 - 0x3FFF   SCHED_ENTRY[1024]  RW    RAM    entry ``e`` at ``0x10 e``: +0 bits 31:0, +4
                                                  bits 63:32, +8 bits 69:64 (5:0). A write at
                                                  +8 writes the entry with the two staged low
                                                  words. +C reads the stored check bits (7:0).
0x4000 - 0x4FFF   WINDOW[1024]       RW    RAM    window ``w`` at ``0x4000 + 4 w``
0x5000 - 0x503F   BE_ROUTE[16]       RW    0      route to tile ``d`` at ``0x5000 + 4 d``
                                                  (25:0)
0x5040 - 0x505F   GUARD_ROOT[8]      RW    0      first window of mode ``m`` at ``0x5040 + 4
                                                  m`` (9:0)
0x5100            TILE_STAT          RO    live   TILE_STATUS bits as on the AXI side (8:0)
0x5104            GUARD_VIOLATIONS   CW    0      count of blocked TT flits
0x5108            BE_DROPS           CW    0      count of BE flits dropped at this tile's
                                                  router and ejector (BE queues)
0x510C            COLLISIONS         CW    0      count of TT collisions at this tile's router
0x5110            ECC_CORRECTED      CW    0      count of corrected entries and windows
0x5114            MON_FAILS          CW    0      count of failure results of the tile's
                                                  monitor
0x5118            MON_OVERRUNS       CW    0      count of monitor overruns
0x511C            PWR_DENIES         CW    0      count of denied quiesce requests
0x5120            PWR_TIMEOUTS       CW    0      count of power handshake phases that timed
                                                  out
0x5124            DECISIONS_LOST     CW    0      count of cycles without a usable decision
0x5128            PWR_STATE          RO    live   the tile's Q-channel is stopped (0)
0x512C            SCHED_ERRORS       CW    0      count of overruns, uncorrectable entries and
                                                  windows
0x5130            ROUTE_ERRORS       CW    0      count of ticks with a route error at the
                                                  router
0x5134            BE_DISCARDS        CW    0      count of BE flits discarded at this tile's
                                                  router
0x5138            BE_REJECTS         CW    0      count of BE packets discarded whole at the
                                                  ejector
0x513C            SINGLE_COPY        CW    0      count of replicated messages published from
                                                  one copy only
================  =================  ====  =====  ==============================================

A read of an entry or window returns the corrected data, and a read of an
uncorrectable entry or window ends with PSLVERR. A read at +C returns the
stored check bits and never ends with an error. Both entry and window accesses
wait (PREADY low) while the walkers use the RAM. BE routes are not banked. A
BE_ROUTE write is refused with PSLVERR, and changes nothing, if the route
leaves the mesh, has no eject among codes 1 to 12, has a code other than zero
after its eject, breaks west-first, does not end at tile ``d`` or has a bit
above 25 set. The entries for the tile's own id and for ids beyond the mesh
accept only zero. A NoC reset sets every BE route and GUARD_ROOT entry to
zero. A BE packet sent over a route of zero is refused by the tile's own
router as a route error, so firmware loads the BE routes before the tiles send
BE traffic.

The CW counters of a tile are 16 bits wide (15:0) and follow the rule of a
CW register (APB registers). BE_DROPS, BE_DISCARDS, ECC_CORRECTED and
SCHED_ERRORS can add more than one on a tick, and the other counters at most
one. ROUTE_ERRORS counts ticks, so heads refused by several inputs of the
router on one tick count once. TILE_STAT, PWR_STATE, TILE_RUNNING and the
other per-tile bits of the global registers show the tile's state of the tick
before the read.

Ordering where requests meet
----------------------------

=================================================  ====================================================
case                                               outcome
=================================================  ====================================================
injector and AXI access on the TX RAM              The injector goes first. The AXI access waits and
                                                   nothing is lost.
TX publish and a message of that buffer            A message is sent whole from the copy last
                                                   published before its fire tick.
TX write burst to a replicated buffer during a     The publish waits until the pair has been read,
pair                                               and the NI writes no further beat until it is
                                                   published, so both copies carry one burst.
two write bursts to one TX buffer, from one        In AW order, whatever their IDs. The later
master or from two masters behind an interconnect  burst's copy is published last, and a message
                                                   fired between the two publications sends the
                                                   earlier burst's copy.
AXI read and write to one TX buffer                Order free. The read returns the copy published
                                                   when it is served.
AXI read and write of one tile register            Order free. The read returns the value before or
                                                   after the write.
RX arrival while a read burst runs on the buffer   The burst returns the copy it started on.
two messages for one RX buffer                     Each is published on its own publish tick, and the
                                                   later publication wins.
both copies of a pair good at the destination      The first to be published wins and the other is
                                                   dropped without a publish.
BE_RX read and an arriving BE packet               The burst returns the packet at the head of the
                                                   queue when it starts, or zeros from an empty
                                                   queue, and removes only that packet.
two BE_RX reads                                    In AR order, each with the next packet.
two TT flits for one router output                 The lower input port wins, also against a packet
                                                   that already holds the output. The loser is dropped
                                                   to its tail and counted.
poisoned TT tail and a TT flit for one output      The TT flit goes, and the tail is not sent.
TT and BE flit for one output                      TT goes first and BE waits.
BE flits for one output                            Round robin, otherwise order free.
TT message and BE packet at the injector           TT goes first. A BE packet already started pauses
                                                   while the TT message is sent and continues after
                                                   its tail.
TX entry fired while the previous TT message is    The later entry sends nothing (the image breaks
still being sent                                   source rule 1).
two TX or power entries of a tile on one instant   The first in list order fires, and the second is an
                                                   overrun (the image breaks source rule 1).
start-up sync and a TX entry at the time master    They never meet, because the scheduler fires nothing
                                                   before cycle 0. The default configuration sends the
                                                   last start-up sync 561 ticks after the start, and
                                                   cycle 0 begins ``start_lead`` (1024) ticks after it.
BE packets on both VCs at the ejector              Both are reassembled at once. The ejector takes
                                                   one flit per tick, from the VC other than the one
                                                   served last when both have one, and the packets
                                                   enter the receive queue in the order of their
                                                   tails.
walker and an APB or scrub access on a bank or     The scheduler's or guardian's walker goes first. The
window RAM                                         access waits, with PREADY low for an APB access.
scrub read and APB access on the config bus        APB goes first. The scrub waits for a waiting APB
                                                   access, and an APB access waits for the answer to
                                                   a scrub read already sent.
write-back and APB write on one entry or window    The APB write wins and the write-back is dropped.
SCRUB_CTRL write that clears ENABLE and a scrub    The read is sent and answered, and the walk stops
read starting on that tick                         after it.
diagnosis setting write and an evaluation on the   The evaluation takes the settings before the
tick the write completes                           write, and the next one takes the new values.
FAULT_EVENT write while its resource is fenced     The fault field takes the new code on the second
                                                   tick after the write completes, and the context
                                                   on the next decision slot.
COMMIT_AT_CYCLE while a commit is pending          Refused.
commit to cycle ``n`` and a mode switch at the     The old bank's branch chain chooses the mode of
boundary into cycle ``n``                          cycle ``n``, and every tile starts that mode's
                                                   roots in the new bank, so the switch is honored.
SCHED_BANK_SEL write while a commit is pending     The commit keeps the bank it named. The write
                                                   selects only the bank that later tile window
                                                   accesses and commits address.
COMMIT_AT_CYCLE and writes into the bank it names  APB serializes them. A write that completed before
                                                   the commit write is in the bank. From the commit
                                                   write until ACTIVE_BANK changes, a write into the
                                                   bank ends with PSLVERR.
FAULT_LOG read and a new log entry on one tick     Both take effect. The read returns the entry that
                                                   was oldest before that tick, so a full log keeps
                                                   the new entry, and a read of an empty log returns
                                                   zero while the new entry stays.
read of a CW register and a counted event on       The read returns the count before the event.
one tick
clear of a CW register and a counted event on      The event is the first count after the clear.
one tick                                           This holds for the tile counters, FAULT_COUNT,
                                                   DIAG_RECORDS, SCRUB_CORRECTED and SCRUB_FATAL.
BE_RX_COUNT read and a packet that enters or       Order free. The read returns the count before or
leaves the receive queue                           after the change.
FAULT_LOG_COUNT write and a dropped log entry on   The drop is the first count after the clear.
one tick
IRQ_STATUS write of one and an event of that bit   The bit stays set, on the APB and the tile port.
GUARD_CLEAR and a cut-off cause on one tick        The cause wins and the tile stays cut off.
GUARD_LIMIT write while violation cycles are       The count is kept and is compared with the new limit
being counted                                      from the tick the limit reaches the tile.
BE_STALL_LIMIT write while a BE head waits at the  The head's wait is kept and is compared with the new
ejector                                            limit from the tick the limit reaches the tile, so a
                                                   lower limit can drop it at once.
PWR_TIMEOUT write while a power handshake phase    The phase is timed against the new value from the
waits                                              tick after the write completes, so a lower value can
                                                   report its timeout at once, and zero disables it.
BE_ROUTE write and a BE packet or start-up sync    Order free. The head takes the route that the table
to that destination                                holds on the tick the head is injected.
EVENTS write that reaches the NoC side on the      The report's sample takes the value before the
cut-off tick                                       write.
accesses on two tile ports, or on a tile port and  Order free. No buffer, queue or register is written
the APB port                                       through two ports, and the values read through both
                                                   (TILE_STATUS and TILE_STAT) are read-only.
both report copies of a tile on one tick           Attachment A's copy is taken.
a fence and the cycle's first decision slot        The decision carries the fault field of the fences
                                                   in force on the slot tick. A name takes effect on
                                                   the tick after it and a FENCE_SET or FENCE_CLEAR
                                                   two ticks after its write completes. A name on
                                                   the slot tick or later, or a write that completes
                                                   on the tick before it or later, therefore enters
                                                   the next cycle's decision.
resync that sets a tile's time on the last tick    The resync wins. The tile's time is valid, and it
of a cycle in which the tile would lose its time   does not become fail-silent.
two decision copies at one tile on one tick        Both are taken, so the decision is usable only if
                                                   their word 0 is equal.
FENCE_SET and FENCE_CLEAR                          They never meet, because APB accesses complete at
                                                   least two ticks apart.
a name and FENCE_SET or FENCE_CLEAR on one tick    The name is applied first and the register request
                                                   second. A FENCE_CLEAR of the named resource lifts
                                                   the new fence at once, and the name is still logged
                                                   and still sets IRQ_STATUS.FENCED. Diagnosis counts
                                                   this as a lifted fence, so the suspicion is zeroed
                                                   and the resource masked until the boundary into
                                                   cycle ``c + 2``. A refused name is not fenced, so
                                                   its clear has no effect.
=================================================  ====================================================

Schedule text
-------------

``load_image`` and the C model read the same text. Lines are
whitespace-separated words, at most 16 to a line, and ``#`` starts a comment.

========================================================  ==============================================
line                                                      meaning
========================================================  ==============================================
``cycle <ticks>``                                         cycle length of this image, exactly once
``mode <m>``                                              following lines belong to mode ``m`` (0 to 7)
``tx <src> <instant> <dst> <port> <words> [<dirs>]``      TT data message from TX buffer ``port`` (0 to
                                                          15) to RX buffer ``port``, 1 to 8 words.
                                                          ``dirs`` is the hop list (e.g. ``WWN``), XY
                                                          when omitted
``sync <instant> <dst> [<dirs>]``                         per-cycle sync from the time master, two words
``probe <src> <instant> <dst> [<dirs>]``                  probe message, one word
``report <src> <instant> <a|b> [<dirs>]``                 tile report copy to attachment A or B, eight
                                                          words
``decision <a|b> <instant> <dst> [<dirs>]``               decision copy, two words
``power <tile> <instant> quiesce|wake|perf <level>``      power entry, ``level`` (0 to 15) with ``perf``
                                                          only
``branch <instant> <mask> <match> <target>``              next entry of this mode's branch chain,
                                                          ``mask`` and ``match`` 0 to 255
``beroute <src> <dst> <dirs>``                            BE route table entry (default XY), at most
                                                          once for a pair of two different tiles
``eval <tick>``                                           diagnosis evaluation tick, at most once
``mark <tile> tx|rx <port>``                              TX or RX buffer ``port`` (0 to 15) of
                                                          ``tile`` is replicated in this mode
========================================================  ==============================================

Numbers are decimal or ``0x`` hexadecimal, without a sign, and hop letters
are ``N``, ``E``, ``S`` and ``W`` in either case. Lines before the first
``mode`` line belong to mode 0, a ``mode`` line may appear again to add lines
to its mode, and ``cycle``, ``eval`` and ``beroute`` apply to the whole image.
A mode is in the image when a line names it or belongs to it, and mode 0 must
be in the image. A mode without ``branch`` lines gets one unconditional
branch to itself at ``cycle - 32``. The last branch line of a mode must have
mask and match zero, and every target must be a mode of the image. A line
that breaks these rules, an unknown keyword, a missing or extra word, or a
value out of range is a parse error, which the model reports with its line
number. The source rules are checked after a text has parsed.

The model assigns entry addresses from 8 upward in the order of the text. A
message line makes a TX entry at its source and an RX entry at its
destination, a power line makes one entry at its tile, a branch line makes
one entry on every tile, and default branches come last. TX and RX lists are
sorted by instant with ties in text order, and a branch chain keeps text
order. In a buffer marked ``tx`` the ``tx`` lines of that buffer pair up in
list order, so the first is copy A and the second copy B, and the RX entries
of each pair are linked as Replicated messages gives. The header of every mode of the image has
``valid`` set, and ``agreed`` set when the mode has a ``decision`` line.
Headers of other modes are zero. Windows follow mode order and merge when one
starts where the previous one ends, up to 2,047 ticks. A mode in which a tile
sends nothing gets one window of length zero with ``last`` set. A tile's
GUARD_ROOT for a mode that is not in the image is zero.
