Network interface
=================

``ppn_ni`` connects a tile's AXI4 port to the tile's router. Its tile side
runs on the tile clock and turns AXI bursts into word commands. Its NoC side
runs on ``clk_noc`` and owns everything else: sixteen TX and sixteen RX message
buffers, the BE send and receive queues, the injector, the ejector, the BE
route table and the tile registers. The two sides meet only in four
asynchronous FIFOs (``ppn_afifo``) and three level synchronizers
(``ppn_sync``, ``ppn_rst_sync``).

=====================  ================================================================
module                 contents
=====================  ================================================================
``ppn_ni``             crossings, reset views, route table, sub-module wiring
``ppn_ni_axi``         tile side: decode, burst rules, outstanding IDs, B and R ports
``ppn_ni_exec``        NoC side executor: write beats, read runs, tile registers
``ppn_ni_txbuf``       TX buffer RAM (``ppn_ram_sp`` 256x64), published copy per buffer
``ppn_ni_rxbuf``       RX buffer RAM (``ppn_ram_1r1w`` 256x64), status, publication
``ppn_ni_inject``      TT and BE injection, CRC, credits toward the router
``ppn_ni_eject``       TT checks and publication, BE VC buffers and drain
``ppn_ni_beq``         packet queue with commit and roll-back, used for both BE queues
``ppn_ni_pkg``         address map and internal command types
=====================  ================================================================

Ports
-----

The module takes ``Cfg``, ``TileId``, ``axi_req_t`` and ``axi_rsp_t``. The
AXI structs must have the field names of ``ppn_axi_req_t`` and
``ppn_axi_rsp_t``. Only address bits 15:0 decode, and an address with a
higher bit set ends with DECERR.

======================  ===  ===================  =========  ===============================================
port                    dir  type                 clock      meaning
======================  ===  ===================  =========  ===============================================
``clk_i``, ``rst_ni``   in   logic                own        NoC clock and reset
``aclk_i``              in   logic                own        tile clock
``aresetn_i``           in   logic                async      tile reset
``axi_req_i``           in   ``axi_req_t``        tile       AXI4 request
``axi_rsp_o``           out  ``axi_rsp_t``        tile       AXI4 response, B and R from registers
``irq_o``               out  logic                tile       tile interrupt, level
``time_i``              in   ``ppn_time_t``       NoC        the tile's time base
``inj_cmd_i``           in   ``ppn_inj_cmd_t``    NoC        TT message command, valid on its instant
``sync_cmd_i``          in   ``ppn_sync_cmd_t``   NoC        start-up sync command, valid on its instant
``out_flit_o``          out  ``ppn_flit_t``       NoC        flit toward the guardian, registered
``out_credit_i``        in   ``ppn_credit_t``     NoC        router local input credits via the guardian
``in_flit_i``           in   ``ppn_flit_t``       NoC        flit from the router's local output
``in_credit_o``         out  ``ppn_credit_t``     NoC        credit pulse and empty level per ejector VC
``sync_rx_o``           out  ``ppn_sync_rx_t``    NoC        accepted sync message on its publish tick
``cfg_req_i``           in   ``ppn_cfg_req_t``    NoC        config bus, target CfgRoute
``cfg_rsp_o``           out  ``ppn_cfg_rsp_t``    NoC        one ack the cycle after a request for this tile
``tile_status_i``       in   logic [15:0]         NoC        TILE_STATUS bits
``events_o``            out  logic [7:0]          NoC        EVENTS register
``be_drop_o``           out  logic                NoC        pulse per BE flit dropped at the ejector
``tt_enable_i``         in   logic                NoC        TT commands on ``inj_cmd_i`` are started only while 1
``be_stall_limit_i``    in   logic [15:0]         NoC        BE_STALL_LIMIT, cycles
======================  ===  ===================  =========  ===============================================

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
BE_RX read      starts at 0x1100, INCR of at most 16 beats or FIXED of any length; beat
                ``n`` is element ``n`` of the oldest packet
registers       one beat; writes only to EVENTS, IRQ_STATUS and IRQ_ENABLE
0x0400-0x07FF,  DECERR, as is every address from 0x1080 to 0x10FF, 0x1188 to 0x11FF and
0x1230 and up   from 0x1230
==============  =======================================================================

AW for BE_TX is held until the NoC side reports room for a packet of the
largest size (nine flits) and the previous BE_TX burst has had its B. The room
level crosses through a synchronizer, so AW is also held for three tile
cycles after that B.

Message buffers
---------------

Both buffer RAMs hold two copies of eight words per buffer, at address
``{buffer, copy, word}``. A one-bit register per buffer names its published
copy.

A TX write beat goes to the unpublished copy. The last beat of a good burst
flips the published bit and pushes B in the same cycle. The injector has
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

Injection
---------

A TT command (``inj_cmd_i`` with ``tt_enable_i`` set, or ``sync_cmd_i``) on
tick ``i`` drives the head flit on ``out_flit_o`` on tick ``i + 1`` and one
flit per tick after it, the tail on tick ``i + F``. A command that arrives
while a message is in flight, a port above 19, or ``inj_cmd_i`` with
``tt_enable_i`` low is ignored. When both commands arrive on one tick,
``inj_cmd_i`` wins. ``sync_cmd_i`` does not depend on ``tt_enable_i``.

=========  ======  =============================================================
port       kind    payload
=========  ======  =============================================================
0 to 15    0       TX buffer ``port``, published copy, ``words_m1 + 1`` words
16         1       word 0 ``now`` on tick ``i``, word 1 ``{cycle, tick}`` on tick ``i``
17 to 19   2 to 4  zero words (probe, report and decision sources are not built)
=========  ======  =============================================================

A start-up sync takes its route from the BE route table entry for its
destination and carries ``startup`` set, mode 0, the low cycle bits as
``seq``, two words (``now`` on tick ``i`` and the epoch). Head ``hops`` is the
number of route codes before the first eject code (12 if there is none). The
CRC of both classes is computed with one ``ppn_crc32`` step per flit.

BE packets leave only when complete in the send queue and only in cycles
without a TT flit, so a TT message pauses a BE packet. A BE flit needs a
credit of its VC. The credit count per VC starts at ``vc_depth``; after
``CreditResyncIdle`` (8) idle cycles on a VC that holds no open packet, the
count is restored whenever the ``empty`` level of that VC is set.

Ejection
--------

A TT message is checked as it arrives. It is published when the tail's bits
31:0 equal the CRC, bits 63:32 are zero, no flit was poisoned, the flits were
contiguous, the payload count equals ``words``, ``dst`` is the own tile and
the port fits the kind (data for 0 to 15, sync for 16). The publication is
made exactly four ticks after the tail was on ``in_flit_i``, which is tick
``L`` of the specification, and word 9 is ``time_i.now`` of that tick. A
sync message is handed to ``sync_rx_o`` on that tick instead. Messages for
ports 17 to 19 are dropped, since their sinks are not built. The class code
in word 8 is zero.

BE flits enter two ``vc_depth`` FIFOs, and each pop returns a credit. The
drain moves one packet at a time into the receive queue, alternating VCs at
packet boundaries. A head needs room for ``words + 1`` entries. A head that
waits more than ``be_stall_limit_i`` cycles is dropped and sets drop mode.
In drop mode every head that finds no room is dropped at once, and the first
head that finds room clears it. While the tile side is in reset every head is
dropped. A dropped packet pulses ``be_drop_o`` once per flit. A packet with a
bad CRC, a poisoned flit, a wrong length or another destination is rolled
back without a drop pulse.

Registers
---------

The registers are executed on the NoC side. IRQ_STATUS bit 0 is the receive
queue's not-empty level. Bit 1 is set by every RX publication, bit 2 by a rise
of TILE_STATUS bit 7 and bit 3 by a rise of TILE_STATUS bit 6. ``irq_o`` is
the OR of IRQ_STATUS and IRQ_ENABLE bit by bit, synchronized to the tile
clock. EVENTS, IRQ_ENABLE and the sticky IRQ_STATUS bits are cleared by
either reset. ``tile_status_i`` is registered once on the NoC clock.

Resets
------

A tile reset clears the tile side and, through the FIFOs' own reset crossing,
both ends of all four FIFOs. The NoC side sees it through ``ppn_rst_sync``
and holds the executor in reset, discards a half-written BE_TX packet and
drops arriving BE packets. TX and RX buffers, their published bits and status,
both BE queues and the route table are kept, and the injector keeps sending
the last published TX copies.

A NoC reset clears the NoC side. The tile side sees it through
``ppn_rst_sync`` and holds AWREADY, WREADY and ARREADY low until it ends.
Every write and read accepted before the reset completes with SLVERR: reads
return zero data for the beats still owed, and a write whose W beats are
still coming takes them after the reset and then gets SLVERR. No transfer is
accepted while the tile side itself is in reset.

Verification
------------

``tb_ni`` runs the NI alone with a time base counter, a scheduler model, a
router model on both local links with random credit return, and an AXI master
on an unrelated tile clock with random valid gaps and ready backpressure.
Expected values come from the testbench's own models and from zlib's
``crc32`` over DPI. The test checks every TT message's head, slot and CRC and
its payload against the copies that could be published on its instant,
every RX publication on tick ``L`` with its arrival time, RX reads during
back-to-back arrivals to one buffer, TX reads of every burst type, the error
responses, the registers and interrupt, BE send and receive with drops after
the stall limit, and a tile reset and a NoC reset in mid-traffic with an
access right after each. A directed case cuts a 256-beat read and a half-written
burst with a NoC reset and requires SLVERR for both.

==================================  ==========================================================
command                             result
==================================  ==========================================================
``make test TEST=ni SEED=1`` to 5   PASS, 1,600 to 2,900 TT messages, about 600 RX
                                    publications and 1,500 AXI bursts checked per seed
``make lint``, ``make elab``        ``ppn_ni`` clean (with the project waivers)
==================================  ==========================================================

Known limits
------------

The probe, tile report and decision sources and sinks are not built. The RX
status class code is always zero until the monitor lands. AW for BE_TX waits
for room for nine flits whatever the packet's size.
