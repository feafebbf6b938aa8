Injection guardian
==================

``ppn_guard`` sits on the local link between the NI and the router's local
input. It holds its own copy of the tile's transmit windows and passes a
scheduled (TT) flit only inside a window of the current mode.
``ppn_guard_walk`` contains the window RAM, the GUARD_ROOT table, the config
access, the window walk and SECDED. ``ppn_guard`` instantiates it and adds the
flit path, the packet state, the credits and the cut-off.

Ports
-----

The unit takes ``Cfg`` and ``TileId``. Every output is driven from a register.

=====================  ===  ===================  ==================================================
port                   dir  type                 meaning
=====================  ===  ===================  ==================================================
``clk_i``              in   logic                NoC clock
``rst_ni``             in   logic                NoC reset, active low, asynchronous
``ni_flit_i``          in   ``ppn_flit_t``       flit from the NI injector
``ni_credit_o``        out  ``ppn_credit_t``     router local input credits toward the NI
``router_flit_o``      out  ``ppn_flit_t``       flit to the router's local input
``router_credit_i``    in   ``ppn_credit_t``     credits from the router's local input
``time_i``             in   ``ppn_time_t``       the tile's time base
``running_i``          in   logic                the tile runs a bank
``mode_i``             in   logic [2:0]          mode of the running cycle
``bank_i``             in   logic                active bank
``fail_silent_i``      in   logic                the tile has lost time
``fence_i``            in   logic                the tile is fenced by recovery
``clear_i``            in   logic                GUARD_CLEAR pulse for this tile
``cut_cycles_i``       in   logic [3:0]          GUARD_LIMIT
``cfg_req_i``          in   ``ppn_cfg_req_t``    config-bus request
``cfg_rsp_o``          out  ``ppn_cfg_rsp_t``    config-bus response, zero unless ``ack``
``cut_off_o``          out  logic                the tile is cut off
``violation_o``        out  logic                pulse per blocked TT flit
``ecc_corrected_o``    out  logic                pulse per corrected window read
``ecc_fatal_o``        out  logic                uncorrectable window met by the walk
=====================  ===  ===================  ==================================================

Flit path
---------

Every flit passes exactly one register, so a flit presented on tick ``k``
appears at the router on tick ``k + 1``. A blocked flit is replaced by an idle
cycle, or by a poisoned tail where a packet must be closed. The tile is
*running* when both ``time_i.running`` and ``running_i`` are set, and
*silenced* while it is cut off or ``fail_silent_i`` is set.

=====================================  ================================================
flit                                   passes when
=====================================  ================================================
TT head, running                       a window of the current mode is open on ``k``
TT body or tail, running               its head passed and a window is open on ``k``
TT start-up sync, not running          the tile is the time master and its head is
                                       kind 1 with ``startup`` set
other TT, not running                  never
BE                                     running and its VC is not dropping a worm
any flit, silenced                     never
=====================================  ================================================

A blocked TT flit closes its packet. Its remaining flits are blocked until the
tail, and if the head had passed, a poisoned tail (data zero) is sent in place
of the first blocked flit. A tick without a TT flit ends an open TT packet, as
at the router. ``violation_o`` pulses one tick later for every TT flit blocked
while the tile is not silenced, including the rest of a closed packet and
flits blocked before start. Flits blocked because the tile is cut off or
fail-silent are not counted.

The guardian keeps the state of the worm on each BE VC. When BE flits become
blocked while a worm is open on a VC, the next flit the NI sends on that VC is
replaced by a poisoned tail, and the rest of that worm is blocked. A blocked BE
flit has used one of the NI's credits, so the guardian returns that credit
itself on the next tick in which the router returns none on that VC. The
``empty`` level toward the NI is held low while such credits are owed.

Windows
-------

Each bank has 1,024 windows of 32 data bits and 7 check bits, both banks in
one 2048 x 39 ``ppn_ram_sp`` at address ``{bank, window}``. GUARD_ROOT holds
the first window of each mode per bank, 16 entries of 10 bits in flops.

On every boundary the walk takes ``mode_i`` and ``bank_i`` on tick 0, reads
the window at GUARD_ROOT and then the following ones in address order until
it has read a window with ``last`` set. It keeps a current and a next window
in registers and issues a read whenever fewer than two windows are held or in
flight. A read issued on tick ``t`` is corrected and held from tick ``t + 2``,
so the first window of a mode is in place from tick 2 and no window is open
on ticks 0 and 1. A window is open on tick ``k`` when
``start <= k < start + length``. The current window is replaced by the next
one after its last open tick.

The walk sustains adjacent windows of three ticks or more. The shortest legal
message is three flits, and the C model merges adjacent windows.

Copy B of a replicated message is a TX entry with its own window, so the
windows cover both copies, and the guardian reads only ``kind`` and
``startup`` of a head, never its ``copy`` bit.

Config access
-------------

==================  ======================  =====================================================
target              address                 access
==================  ======================  =====================================================
``CfgWindow``       ``{bank(10), w(9:0)}``  window in ``wdata[31:0]``, a read returns the corrected
                                            window, with ``err`` for an uncorrectable one
``CfgGuardRoot``    ``{bank(3), m(2:0)}``   first window of mode ``m`` in ``wdata[9:0]``
==================  ======================  =====================================================

Other address bits set give ``err``. A GUARD_ROOT access is answered two
ticks after the request. A window access waits while the walk or a write-back
uses the RAM, and a read answers on the tick after its data leaves the RAM.

SECDED
------

A window read by the walk or by the config bus that has a single-bit error
is used corrected, pulses ``ecc_corrected_o`` and is written back when the RAM
port is next free (walk first, then write-back, then config). A config write
to the same window in the tick the correction is found cancels the write-back.
An uncorrectable window read by the walk is not used. It sets ``ecc_fatal_o``,
stops the walk for that cycle and cuts the tile off.

Cut-off
-------

The tile is cut off by ``fence_i``, by an uncorrectable window in the walk, or
by violations in ``cut_cycles_i`` consecutive schedule cycles, each holding at
least one violation while running. A ``cut_cycles_i`` of zero acts as one.
The cut-off is set on the tick after its cause and holds until ``clear_i``.
A clear also resets the consecutive-cycle count and ``ecc_fatal_o``. A cause
on the tick of the clear wins. ``fail_silent_i`` blocks the same flits without
setting the latch.

The run is the number of consecutive violation cycles up to the current one,
which counts once it holds a violation. It is compared with ``cut_cycles_i``
on every tick, a limit of zero taken as one, so a changed limit applies from
the tick it arrives and the count is kept. A cycle without a violation ends
the run at its boundary. Tick 0 belongs to the new cycle, and a clear drops
the run, so on the tick of a clear only a violation on that tick can cause a
cut-off.

=============================================  ==========================================================
limit change                                   result
=============================================  ==========================================================
lowered to the run or below                    cut off on the tick after the limit arrives, also before
                                               the current cycle's first violation
lowered to zero                                as a limit of one
lowered after a cycle without a violation      no cut-off until the new run reaches the limit
raised above the run                           no cut-off until the run reaches the new limit
changed on the tick of a clear                 no cut-off unless that tick holds a violation
=============================================  ==========================================================

Assertions
----------

* A passed flit equals the NI's flit of the previous tick, and nothing leaves
  in the tick after an idle input.
* While cut off or fail-silent, only poisoned tails leave.
* No TT flit leaves unless a window was open on the tick it was presented,
  or, before start at the master, it belonged to a start-up sync.
* A TT flit blocked after its head passed is followed by a poisoned tail.
* Owed credits never exceed ``vc_depth``, and a fence cuts the tile off.
* The TT packet state and the BE state of each VC never hold their unused
  encoding. Their next-state logic returns that encoding to idle.

Verification
------------

``tb_guard`` (``make test TEST=guard``) instantiates the master's guardian
(tile 0) and that of tile 5. It loads random window images into both banks
over the config bus, reads them back and checks refused and foreign
addresses. A reference model in the testbench predicts every output flit,
every ``violation_o`` pulse and the cut-off state tick by tick, from the
window lists and the rules above. An NI model spends credits and a router
model with ``vc_depth`` flit buffers returns them, and both check that credits
neither overflow nor go missing.

The test runs the pre-start rule at both tiles, legal traffic over random
modes and banks, violations in separate cycles (no cut-off) and in consecutive
cycles (cut-off, nothing passes, clear), a limit of three, the limit changes
of the table above, overlong packets closed with a poisoned tail, a fence with
an open BE worm, a fail-silent period with an open BE worm, single-bit errors
found by the walk and by a config read, a double-bit error outside the walk
(ignored) and one in a window the walk needs (cut-off, read error, repair and
clear). Its images start their windows on tick 2 or later.
