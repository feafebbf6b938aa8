Network interface
=================

``ppn_ni`` connects a tile's AXI4 port to the tile's router. Its tile side
runs on the tile clock and turns AXI bursts into word commands. Its NoC side
runs on ``clk_noc`` and owns everything else: sixteen TX and sixteen RX message
buffers, the BE send and receive queues, the injector, the ejector, the BE
route table and the tile registers. The two sides meet only in four
asynchronous FIFOs (``ppn_afifo``), three level synchronizers (``ppn_sync``)
and two reset levels (``ppn_rst_level``).

=====================  ================================================================
module                 contents
=====================  ================================================================
``ppn_ni``             crossings, reset views, route table, sub-module wiring
``ppn_ni_axi``         tile side: decode, burst rules, outstanding IDs, B and R ports, idle
``ppn_ni_exec``        NoC side executor: write beats, read runs, tile registers
``ppn_ni_txbuf``       TX buffer RAM (``ppn_ram_sp`` 256x64), published copy per buffer
``ppn_ni_rxbuf``       RX buffer RAM (``ppn_ram_1r1w`` 256x64), status, publication
``ppn_ni_inject``      TT and BE injection, CRC, credits toward the router
``ppn_ni_eject``       TT checks, arrival reports, publication, BE reassembly
``ppn_ni_beq``         packet queue with commit for both BE queues, roll-back on send
``ppn_ni_pkg``         address map and internal command types
=====================  ================================================================

Ports
-----

The module takes ``Cfg``, ``TileId``, ``CollectReports``, ``axi_req_t`` and
``axi_rsp_t``. ``CollectReports`` (default 0) builds the report sink and is
set at the two manager attachments only. The AXI structs must have the field
names of ``ppn_axi_req_t`` and ``ppn_axi_rsp_t``. Only address bits 15:0
decode, and an address with a higher bit set ends with DECERR.

=====================  ===  ======================  =====  =====================================================
port                   dir  type                    clock  meaning
=====================  ===  ======================  =====  =====================================================
``clk_i``, ``rst_ni``  in   logic                   own    NoC clock and reset
``aclk_i``             in   logic                   own    tile clock
``aresetn_i``          in   logic                   async  tile reset
``axi_req_i``          in   ``axi_req_t``           tile   AXI4 request
``axi_rsp_o``          out  ``axi_rsp_t``           tile   AXI4 response, B and R from registers
``irq_o``              out  logic                   tile   tile interrupt, level
``time_i``             in   ``ppn_time_t``          NoC    the tile's time base
``inj_cmd_i``          in   ``ppn_inj_cmd_t``       NoC    TT message command, valid on its instant,
                                                           from a register in ``ppn_sched``
``sync_cmd_i``         in   ``ppn_sync_cmd_t``      NoC    start-up sync command, valid on its instant
``report_i``           in   ``ppn_payload_t``       NoC    tile report, payload of port 18 messages
``decision_word_i``    in   logic [63:0]            NoC    decision word 0, payload of port 19 messages
``out_flit_o``         out  ``ppn_flit_t``          NoC    flit toward the guardian, registered
``out_credit_i``       in   ``ppn_credit_t``        NoC    router local input credits via the guardian
``in_flit_i``          in   ``ppn_flit_t``          NoC    flit from the router's local output
``in_credit_o``        out  ``ppn_credit_t``        NoC    credit pulse and empty level per ejector VC
``sync_rx_o``          out  ``ppn_sync_rx_t``       NoC    accepted sync message on its publish tick
``report_rx_o``        out  ``ppn_msg_rx_t``        NoC    accepted report on its publish tick, zero
                                                           unless ``CollectReports`` is set
``decision_rx_o``      out  ``ppn_msg_rx_t``        NoC    accepted decision on its publish tick
``arrival_head_o``     out  ``ppn_arrival_head_t``  NoC    TT head taken by the ejector
``arrival_end_o``      out  ``ppn_arrival_end_t``   NoC    end of that TT message, on its publish tick
``rx_class_i``         in   logic [2:0]             NoC    monitor class code, sampled with ``arrival_end_o``
``rx_paired_i``        in   logic                   NoC    the message is a copy of a pair, sampled with
                                                           ``arrival_end_o``
``rx_veto_i``          in   logic                   NoC    the monitor forbids the publication, sampled with
                                                           ``arrival_end_o``
``cfg_req_i``          in   ``ppn_cfg_req_t``       NoC    config bus, target CfgRoute
``cfg_rsp_o``          out  ``ppn_cfg_rsp_t``       NoC    one ack the cycle after a request for this tile
``tile_status_i``      in   logic [15:0]            NoC    TILE_STATUS bits
``events_o``           out  logic [7:0]             NoC    EVENTS register
``be_drop_o``          out  logic                   NoC    pulse per BE flit dropped at the ejector
``be_reject_o``        out  logic                   NoC    pulse per queued BE packet discarded whole
``tt_enable_i``        in   logic                   NoC    TT commands on ``inj_cmd_i`` are started only while 1
``be_stall_limit_i``   in   logic [15:0]            NoC    BE_STALL_LIMIT, cycles
``tile_idle_o``        out  logic                   NoC    tile side idle, level (see Tile idle)
=====================  ===  ======================  =====  =====================================================

Tile side
---------

An accepted AW is decoded and checked once, and its W beats are forwarded one
afifo entry per beat with the buffer, word and a response code. A burst that
already fails at AW is sent as one entry on its last beat, so that its B keeps
its place in order. A write beat with a strobe other than ``0xFF``, or with
WLAST on the wrong beat, marks its burst SLVERR. A read is forwarded as one
entry per burst. Up to eight writes and eight reads are outstanding, and B and
R return in AW and AR order with the IDs kept on the tile side.

The rules below refine the specification's burst rules where it leaves the
detail open. A reserved burst type, a WRAP length other than 2, 4, 8 or 16
beats, ``AxSIZE`` other than 3 or an address not aligned to 8 bytes ends with
SLVERR in every region.

==============  =======================================================================
region          rule
==============  =======================================================================
TX write        starts at word 0, at most eight beats, any burst type
TX read         every beat inside the buffer's eight words
RX read         every beat inside the buffer's ten words (words 10 to 15 of a slot are
                outside the buffer)
BE_TX write     starts at 0x1000, INCR or FIXED, at most nine beats
BE_TX read      one beat, returns zero
BE_RX read      starts at 0x1100, INCR of at most 16 beats or FIXED of any length, beat
                ``n`` is element ``n`` of the oldest packet
registers       one beat, writes only to EVENTS, IRQ_STATUS and IRQ_ENABLE
0x0400-0x07FF,  DECERR, as is every address from 0x1080 to 0x10FF, 0x1181 to 0x11FF and
0x1229 and up   above 0x1228, aligned or not
==============  =======================================================================

AW for BE_TX is held until the NoC side reports room for a packet of the
largest size and the previous BE_TX burst has had its B. The room
level crosses through a synchronizer, so AW is also held for three tile
cycles after that B.

Message buffers
---------------

Both buffer RAMs hold two copies of eight words per buffer, at address
``{buffer, copy, word}``. A one-bit register per buffer names its published
copy.

A TX write beat goes to the unpublished copy. The last beat of a good burst
flips the published bit and pushes B in the same cycle, unless a replicated
pair holds the buffer (Replicated pairs). The injector has
priority on the single RAM port, so a write beat waits for any cycle the
injector reads. The injector picks the published copy when it fires and reads
one word per cycle from it. A burst published meanwhile writes the other copy,
and the burst after that reaches any word only after the injector has read
it.

An arriving TT payload word is written into the unpublished RX copy three
cycles after it is on ``in_flit_i``. The delay makes sure the previous message
for the same buffer has been published or discarded before a new message
picks its copy. Status words 8 and 9 of the published copy are held in flops
per buffer. A read run of an RX buffer takes a snapshot of the status and the
published copy when it starts, reads one word per cycle and is never paused,
because it starts only when the response FIFO (16 entries on the NoC side) has
room for every beat that reads the RAM. A message published during the run
goes to the other copy, and the next one reaches any word the run still needs
only after the run has read it. A FIXED burst reads the RAM once and repeats
the word.

This holds because a run reads the RAM in ascending word order, one word per
cycle, as the next message writes it. The run's read of a word and that
message's write of it can fall in the same cycle, and the RAM then returns the
old word. A WRAP burst that starts above its wrap boundary would read its low
words last, so its run first reads the words from the boundary up to the start
into a holding register of seven words without returning beats. It then reads
and returns the words from the start to the top of the wrap, and returns the
held words last. Such a run takes up to seven cycles longer than the burst has
beats, and the response FIFO room it needs is unchanged.

Injection
---------

A TT command (``inj_cmd_i`` with ``tt_enable_i`` set, or ``sync_cmd_i``) on
tick ``i`` drives the head flit on ``out_flit_o`` on tick ``i + 1`` and one
flit per tick after it, the tail on tick ``i + F``. A command that arrives
while a message is in flight, a port above 19, or ``inj_cmd_i`` with
``tt_enable_i`` low is ignored. When both commands arrive on one tick,
``inj_cmd_i`` wins. ``sync_cmd_i`` does not depend on ``tt_enable_i``.

=========  ======  ===================================================================
port       kind    payload
=========  ======  ===================================================================
0 to 15    0       TX buffer ``port``, published copy
16         1       word 0 ``now`` on tick ``i``, word 1 ``{cycle, tick}`` on tick ``i``
17         2       word 0 ``now`` on tick ``i`` (probe)
18         3       word ``k`` is ``report_i[k]`` as it stands on tick ``i + 1 + k``
19         4       word 0 is ``decision_word_i`` as it stands on tick ``i + 1``
=========  ======  ===================================================================

Every scheduled message has ``words_m1 + 1`` payload words, and words the
table does not name are zero. The schedule gives probes one word, reports
eight and decisions two. The head's kind follows from the port alone.

Report and decision words are read on the tick their flit is formed, not
latched with the command, so the monitor can sample the event levels on the
cut-off tick ``i`` itself and the manager can latch the decision on its first
decision slot. ``report_i`` must hold from tick ``i + 1`` until the message's
last payload word, and ``decision_word_i`` on tick ``i + 1``. In the tile both
hold far longer, until the next boundary and the end of the cycle.

A start-up sync takes its route from the BE route table entry for its
destination and carries ``startup`` set, mode 0, the low cycle bits as
``seq``, two words (``now`` on tick ``i`` and the epoch). Head ``hops`` is the
number of route codes before the first eject code (12 if there is none). The
CRC of both classes is computed with one ``ppn_crc32`` step per flit.

The head's ``copy`` bit is ``inj_cmd_i.copy`` and is covered by the CRC like
every other head bit. Start-up syncs and BE heads carry it clear.

BE packets leave only when complete in the send queue and only in cycles
without a TT flit, so a TT message pauses a BE packet. A BE flit needs a
credit of its VC. The credit count per VC starts at ``vc_depth``. After
``CreditResyncIdle`` idle cycles on a VC that holds no open packet, the count
is restored whenever the ``empty`` level of that VC is set.

Replicated pairs
----------------

Copy A and copy B of a replicated message must carry the same words, so the
injector holds the TX buffer from copy A's start until copy B has read its
last payload word. A start of a data message with ``inj_cmd_i.paired`` set and
``copy`` clear sets the hold and names the buffer. The executor sees the hold
on copy A's start tick already, through a combinational term, because a
publish on that tick would leave copy B reading another copy than copy A. One
hold is kept, because copy B is the tile's next TX entry.

=======================================================  ===============================
event                                                    hold
=======================================================  ===============================
copy A starts                                            set, naming its buffer
copy B of the held buffer reads its last payload word    cleared (a one-word copy B on
                                                         its start)
another TT message starts, a start-up sync included      cleared, or set anew by a copy A
``inj_cmd_i`` that does not start (busy, TT disabled)    cleared
``tt_enable_i`` low                                      cleared
``time_i.boundary``                                      cleared
NoC reset                                                cleared
=======================================================  ===============================

A cleared hold is low from the next tick on. Once copy B has started, only
its last read clears the hold, so a publish cannot hand the copy it is
reading to the next burst. A copy B never outlasts its message, which ends
within ten ticks.

The last beat of a good TX write burst to the held buffer is written into the
unpublished copy like any other beat, but the flip and the B response wait.
They are made on the first tick on which the hold no longer names the buffer
and the B FIFO has room, so B still follows the publish. While they wait the
executor takes no write beat of any region, and the write stream backs up
into the write-beat FIFO and WREADY. Read runs start and proceed meanwhile,
because they do not depend on the write stream, and a read of the held buffer
returns the copy published before the pair. No error is returned and no beat
is lost.

Assertions at the end of ``ppn_ni_inject`` check that the published bit of a
held buffer does not change, that copy B reads word 0 of the copy that copy A
read, and that a hold outlives no boundary but one crossed by a running copy
B. ``ppn_ni_exec`` asserts that a held buffer is never published and that no
write beat is taken while a publish waits.

Ejection
--------

A TT message is checked as it arrives. It is complete when the tail's bits
31:0 equal the CRC, bits 63:32 are zero, no flit was poisoned, the flits were
contiguous and the payload count equals ``words`` (1 to 8). A complete
message whose ``dst`` is the own tile and whose port fits its kind is
accepted. Its publication is made exactly four ticks after the tail was on
``in_flit_i``, which is tick ``L`` of the specification. An accepted data
message is published into its RX buffer only if ``rx_class_i`` is 0 (good)
or 3 (delay) and ``rx_veto_i`` is low on that tick. Otherwise the buffer's
published bit, status and publish counter stay as they were, RX_NEW is not
set, and the payload already written into the unpublished copy is overwritten
by the next message for that buffer. Syncs, reports and decisions are handed
over whatever the class and the veto.

The two copies of a replicated message arrive as two messages, and each is
written into the unpublished copy of its buffer like any other. The NI keeps
no pair state. The monitor raises ``rx_veto_i`` on the publish tick of a copy
that must not be published (interface specification, section Replicated
messages), so a dropped copy is handled exactly as a withheld message. A
publication takes ``copy`` from the head and ``paired`` from ``rx_paired_i``
into status word 8. Because a dropped copy is written like a published one,
the read rule of Message buffers holds during a pair, and a read returns one
whole message.

=========  ======  ================================================================
port       kind    publication
=========  ======  ================================================================
0 to 15    0       RX buffer ``port``, with RX_NEW, for class 0 or 3 without a veto
16         1       ``sync_rx_o`` with ``src``, whatever the source (the time base
                   takes a sync only from the time master)
17         2       none, the monitor classifies the probe from its arrival report
18         3       ``report_rx_o`` with ``src`` and every payload word, where
                   ``CollectReports`` is set
19         4       ``decision_rx_o`` with ``src`` and word 0
=========  ======  ================================================================

Every word of ``decision_rx_o`` but word 0 is zero. Internal sinks are written
to no RX buffer and set no RX_NEW. In an RX publication word 9 is
``time_i.now`` and the class code in word 8 is ``rx_class_i``, both of the
publish tick.

Report words 0 and 1 travel with the publication like the sync words. Words 2
to 7 are collected in one register of 384 bits, written only by report
messages. The register needs no second copy, because the next message's word 2
reaches it on the publish tick at the earliest, after it has been read.
Without ``CollectReports`` the register is not built and ``report_rx_o`` is
zero.

Arrival reports
~~~~~~~~~~~~~~~

The monitor sees every TT message, whatever its port, kind or fate.
``arrival_head_o`` is valid on the tick a TT head flit without poison is on
``in_flit_i`` and carries the head word as received. The message ends on the
first following flit that is not one of its payload words: the tail, a
missing flit, a BE flit, a poisoned flit, a payload word beyond ``words``, or
the next head. ``arrival_end_o`` is valid four ticks after that flit, so on
tick ``L`` for a message that ends with its tail, exactly once per
``arrival_head_o``.

==========  =============================================================
field       meaning
==========  =============================================================
``crc_ok``  the message is complete (above)
``dst_ok``  the head's ``dst`` is the own tile
==========  =============================================================

A message whose head never arrives gives no report. A NoC reset drops the
reports of messages still open.

BE reassembly
~~~~~~~~~~~~~

BE flits enter two ``vc_depth`` FIFOs, and each pop returns a credit. Each VC
has its own reassembly state and a staging buffer of ``MaxWords + 1`` words,
so a packet left open on one VC never holds back the other. One VC pops per
cycle, and the two alternate when both can. A head needs room in the receive
queue for ``words + 1`` entries on top of every entry already reserved, which
is the room of the packets open, complete or being copied on either VC. A
packet's reservation is returned entry by entry as its words are written into
the queue, or at once when it is discarded. A head that waits more than
``be_stall_limit_i`` cycles is dropped and sets drop mode. The stall count and
drop mode are shared by the two VCs. In drop mode every head that finds no
room is dropped at once, and the first head that finds room clears it. While
the tile side is in reset every head is dropped. A dropped packet pulses
``be_drop_o`` once per flit.

A packet whose tail is good is complete and waits for the queue's single
write port. Complete packets are copied in the order in which their tails
were popped, so the receive queue holds them in order of completion. A copy
writes the descriptor on its first cycle and one payload word per cycle after
it, with no gap between two copies, and commits with the last word. A VC whose
complete packet has not started its copy pops nothing. It takes its next head
at the earliest on the cycle its copy writes the descriptor. The copy reads
word ``k`` of the staging buffer ``k`` cycles after it starts and never
pauses, while the next packet writes word ``k`` no earlier than ``k`` cycles
after its head, so every word is read before it is overwritten. A stream of
packets on one VC therefore reaches the receive queue at the link rate of one
flit per cycle. A packet is committed ``words + 2`` cycles after its tail is
popped, or later when the other VC's copy holds the port.

A packet whose tail shows a bad CRC, a poisoned tail, too few words or another
destination, or whose tail is replaced by a new head on the same VC, is
discarded from its staging buffer with one ``be_reject_o`` pulse. A poisoned
payload flit, a flit past the packet's length or a ninth payload word discards
the packet and pulses ``be_drop_o`` for that flit and every later flit of the
packet. Nothing of a discarded packet reaches the receive queue, whose abort
input is therefore tied off.

Tile idle
---------

A transaction is open from its AW or AR handshake until its B handshake or
the handshake of its last R beat. ``ppn_ni_axi`` counts open transactions
and drives a flop that is high when the count after the current edge is zero,
so it falls on the clock edge of an AW or AR handshake. The flop reaches
``clk_noc`` through a two-stage ``ppn_sync``. ``tile_idle_o`` is that
synchronized level while the write-beat and read-command FIFOs show empty on
the NoC side.

``tile_idle_o`` therefore falls at most three NoC cycles after an accepted AW
or AR and rises at most three NoC cycles after the last response handshake.
A transaction whose AW or AR is still waiting for READY is not open. A tile
in reset has nothing open. The NoC reset holds ``tile_idle_o`` low, and it
stays low for the two cycles the synchronizer needs after the reset.

Registers
---------

The registers are executed on the NoC side. IRQ_STATUS bit 0 is the receive
queue's not-empty level. Bit 1 is set by every RX publication, bit 2 by a rise
of TILE_STATUS bit 7 and bit 3 by a rise of TILE_STATUS bit 6. ``irq_o`` is
high while any bit is set in both IRQ_STATUS and IRQ_ENABLE. The executor
registers that level on the NoC clock, and a two-flop synchronizer carries it
to the tile clock. EVENTS, IRQ_ENABLE and the sticky IRQ_STATUS bits are cleared by
either reset. ``tile_status_i`` is registered once on the NoC clock.

Resets
------

A reset reaches the other clock domain only as a level from ``ppn_rst_level``.
Its first flop is cleared by the other reset and loads one, so it holds even a
short pulse until an edge has seen it. Two flops on the own reset follow. The
level falls on the second or third edge after the other reset asserts, rises
on the third or fourth edge after it is released and rises on the second edge
after the own reset is released. Nothing that a reset of the other side clears therefore
changes between edges of the own clock.

A tile reset clears the tile side and the tile ends of the four FIFOs at once.
On ``clk_noc`` its level holds the executor in reset, discards a half-written
BE_TX packet and makes the ejector drop arriving BE packets. TX and RX
buffers, their published bits and status, both BE queues and the route table
are kept, and the injector keeps sending the last published TX copies.

A NoC reset clears the NoC side and the NoC ends of the FIFOs at once. On the
tile clock its level holds AWREADY low until it rises again, and the levels of
the FIFO tile ends hold WREADY and ARREADY low. Each of these levels falls on
its own edge. A response that ``ppn_ni_axi`` takes from a FIFO before its level
falls is returned as it came, and the port counts every other outstanding write
and read on the edge after it and completes them with SLVERR: reads return zero
data for the beats still owed, and a write whose W beats are still coming takes
them after the reset and then gets SLVERR. No transfer is accepted while the
tile side itself is in reset.

Each end of a FIFO is reset by its own side's reset through ``ppn_rst_sync``
and by the other side's reset through its own ``ppn_rst_level``, so the FIFO
end and the logic it feeds can enter a reset one edge apart. The executor
therefore sees the heads of the write-beat and read-command FIFOs only while
the tile level on ``clk_noc`` is high, and it takes nothing from them in its
reset. Each end's copy of the other end's pointer has three stages. A reset
clears its side's pointer at once, and the third stage keeps that step inside
the synchronizer until the other end's level has fallen. The storage address
is a copy of the write pointer that no reset clears. A write-side reset near a
write edge can therefore spoil only the free slot that the write was aimed at.
The write end takes words again only after it has seen the read end out of
reset.

Verification
------------

``tb_ni`` runs the NI alone with a time base counter, a scheduler model, a
router model on both local links with random credit return, and an AXI master
on an unrelated tile clock with random valid gaps and ready backpressure.
Expected values come from the testbench's own models and from zlib's ``crc32``
over DPI. The test checks every TT message's head, slot and CRC and its
payload against the copies that could be published on its instant, every RX
publication on tick ``L`` with its arrival time, RX reads during back-to-back
arrivals to one buffer, TX reads of every burst type, the error responses, the
registers and interrupt, BE send and receive with drops after the stall limit,
and a tile reset and a NoC reset in mid-traffic with an access right after
each.

A pair case stops the scheduler model, takes one TX buffer and streams full
eight-beat bursts into it from the tile port, with random gaps, while TX
reads of random buffers run. It fires 120 pairs at random lengths and gaps,
each inside one cycle. Half of them send both copies. The others end the pair
without copy B, ten each: copy B with TT disabled, a message of another
buffer, no command until the boundary, copy B fired while copy A is still
sent, copy B of another buffer, and copy B with TT disabled followed on the
next tick by a new pair of the same buffer. Every copy must carry the words
of exactly one burst, copy B those of copy A, and the heads their ``copy``
bits. The hold is compared on every tick with the span the case expects, and
the B response of the burst after the one a pair carried must come after the
hold ended. Every burst must be answered, and after the case a read of the
buffer and a final message must return the last burst. At least ten bursts
must end while their buffer is held.

A directed case cuts a 256-beat read and a half-written burst with a NoC reset
and requires SLVERR for both. One case leaves a BE packet open on one VC
without its tail and sends a whole packet on the other VC, which must be
queued with BE_RX_COUNT at one and no reject or drop counted. The next head on
the first VC must then reject the open packet once and be queued itself.

A rate case drives BE packets at one flit per cycle, whenever the VC has a
credit, for each length from 1 to 8 words, first on one VC and then on both
VCs interleaved flit by flit, so that two complete packets compete for the
queue's write port. Each stream holds as many packets as the 32-entry receive
queue takes, because the case does not drain the queue during a stream. That
is 16 packets of one word and only three of eight words. Every packet must be
read back whole, in the order in which the ejector popped the tails, and every
commit must follow its tail's cycle in the one-flit-per-cycle stream by at
most ``2 (words + 1) + 4`` cycles, the write time of two packets plus the
input pipeline. An ejector that delivers at half the link rate exceeds that
lag by the second or third packet.

Another case sends back-to-back eight-word messages to one RX buffer and reads
the buffer meanwhile with WRAP bursts of 2, 4 and 8 beats and with INCR and
FIXED bursts, from random start words. Every read must return the words of
exactly one message, one that was the published message at some time between
its AR and its last beat, with that message's status.

Pair cases send both copies of a message to one buffer, with different
payloads so that the copy read back is known, copy A or copy B first, apart
or back to back. They cover one copy published and the other vetoed, the
first vetoed and the second published, and both vetoed. After each copy a
full read must show the published copy with its ``copy`` and ``paired``
bits and one more publication, or a buffer exactly as before, with RX_NEW
clear and the vetoed copy's words in the unpublished half of the RAM (read
through the hierarchy). A further case reads one buffer with random bursts
while pairs arrive back to back with random vetoes, and every read must
return one published message.

The monitor and manager side is checked as follows.

* A model of the ejection link opens a message on every TT head and closes it
  on the first flit that is not one of its payload words. It predicts every
  ``arrival_head_o`` and every ``arrival_end_o`` with ``crc_ok`` and
  ``dst_ok`` for good, bad-CRC, short, poisoned, cut and wrong-destination
  messages, and ``report_rx_o`` and ``decision_rx_o`` on the publish tick of
  each accepted report and decision, including back-to-back reports and
  internal ports whose kind does not fit.
* ``rx_class_i`` takes a new random value from 0 to 7 on every tick while
  RX traffic and back-to-back arrivals run, and is 0 or 3 in the directed
  cases. A complete message is expected in its RX buffer only when the value
  driven on its publish tick is 0 or 3, and is otherwise counted as withheld
  (at least 20 are required). ``rx_veto_i`` and ``rx_paired_i`` are random
  on every tick but the publish tick of a data message, where they take the
  values of that arrival. Every RX read compares payload, status (with
  ``copy`` and ``paired``) and publish counter with the model and the class
  code with the value driven on the message's publish tick.
* ``report_i`` and ``decision_word_i`` change on every tick except while the
  injector may read them, and probe, report and decision payloads must equal
  ``now`` on the command's tick and the values held from the next tick on.
* A count of open transactions, taken from the handshakes on the tile port,
  must match ``tile_idle_o`` whenever it has been steady for four NoC cycles,
  and a directed case holds B and then R back while it checks the level.
* A second NI with ``CollectReports`` clear runs on the same inputs. Its
  ``report_rx_o`` must stay zero and its other outputs must match, except
  payload and read data of buffers never written and hand-over contents that
  are not valid.

The unit test binary is built with ``make unit-build-ni`` and run with the
arguments ``make test TEST=ni`` gives it (``+SEED=n +verilator+seed+n
+verilator+rand+reset+2``).

===============================================  =======================================================
command                                          result
===============================================  =======================================================
``Vtb_ni``, ``n`` = 1 to 10                      PASS, 1,567 to 2,513 RX publications, 337 to 379
                                                 complete messages withheld for their class, 448
                                                 to 692 copies vetoed, 48 pairs checked copy by
                                                 copy and 400 whole reads during pairs per seed.
                                                 In the TX pair case 115 to 222 bursts, 40 to 72
                                                 of them published after a hold, and 16 to 65
                                                 read runs started while a publish waited
``bash dv/scripts/lint.sh ppn_ni:rtl/ppn_ni.f``  ``ppn_ni`` clean in Verilator and slang (with the
                                                 project waivers)
``bash dv/scripts/elab.sh ppn_ni:rtl/ppn_ni.f``  PASS
===============================================  =======================================================

Known limits
------------

AW for BE_TX waits for room for nine flits whatever the packet's size, so a
short packet can wait for room that it does not need. A report shorter than
eight words is handed over with the missing words zero, and a head whose
``words`` exceeds eight is never complete. The FIFO term of ``tile_idle_o``
cannot change the level in the unit test, because every FIFO entry belongs
to an open transaction. Removing the term therefore leaves the test passing.

The copy from the staging buffer delays every BE packet. Writing the first
open packet straight into the queue would save that time, but the packet must
still be staged, because it has to be rolled back and copied later whenever
the other VC completes a packet first.