Router
======

``ppn_router`` is a five-port router with a bufferless two-stage path for
scheduled (TT) flits and a wormhole path with two virtual channels for
best-effort (BE) flits. Both classes share each link cycle by cycle, and TT
has absolute priority at every output. Each input port has a
``ppn_router_input`` and each output port a ``ppn_router_output``.
``ppn_router_alloc`` contains the TT arbitration, the VC allocator and the
switch allocator, which use the round-robin arbiter ``ppn_router_arb``.

Ports
-----

Port index ``p`` is 0 north, 1 east, 2 south, 3 west and 4 local. The router
takes ``Cfg`` and ``RouterId``, which fixes its column and row.

====================  ===  ==================  ==============================================
port                  dir  type                meaning
====================  ===  ==================  ==============================================
``clk_i``             in   logic               NoC clock
``rst_ni``            in   logic               NoC reset, active low, asynchronous
``in_flit_i[p]``      in   ``ppn_flit_t``      flit from the upstream neighbor or guardian
``in_credit_o[p]``    out  ``ppn_credit_t``    credit pulse and empty level per VC, upstream
``out_flit_o[p]``     out  ``ppn_flit_t``      flit to the downstream neighbor or ejector
``out_credit_i[p]``   in   ``ppn_credit_t``    credit pulse and empty level per VC, downstream
``fence_in_i``        in   logic [4:0]         input port fenced
``fence_out_i``       in   logic [4:0]         output port fenced
``collision_o``       out  logic               pulse in a cycle with a TT collision
``be_drops_o``        out  logic [2:0]         BE flits dropped at full VCs in this cycle, one per input
``route_error_o``     out  logic               pulse in a cycle with a head on an impossible route
``be_discards_o``     out  logic [3:0]         BE flits discarded in this cycle (see Discards)
====================  ===  ==================  ==============================================

Every output is driven from a register. No combinational path runs from
``in_flit_i`` to ``out_flit_o`` or from ``out_credit_i`` to ``in_credit_o``.
The four event outputs are registered, so each pulse comes one cycle after
the cycle in which the router decides the event. A TT collision, a TT route
error and a full-VC drop are decided in stage one. A BE route error is decided
when the head reaches the front of its VC buffer. ``collision_o`` and
``route_error_o`` are one bit, so several events of one kind in the same cycle
give a single pulse. ``be_drops_o`` and ``be_discards_o`` are counts.

Routing
-------

Each router reads the low turn code (bits 1:0) of a head flit and forwards
the head with its route field shifted right by two bits. Body and tail flits
follow the output held by their packet at that input.

==============  ===========================================================
input           output for code 0, 1, 2, 3
==============  ===========================================================
local           north, east, south, west (absolute)
north           south, east, west, local (heading south)
east            west, south, north, local (heading west)
south           north, west, east, local (heading north)
west            east, north, south, local (heading east)
==============  ===========================================================

A head is on an impossible route when its output leaves the mesh at this
router's column and row, or when it is not ejected here and the rest of its
route field is zero, because a legal route still holds its eject code. Such a
packet is dropped to its tail and ``route_error_o`` pulses.

TT path
-------

A TT flit spends exactly two cycles in the router. The input register (stage
one) holds it for one cycle, in which its output is decoded and arbitrated,
and the output register (stage two) drives it on the link in the next cycle.
A flit on ``in_flit_i`` in cycle ``t`` is on ``out_flit_o`` in cycle ``t + 2``.
In stage one the router publishes the set of outputs that TT will use in the
next cycle, and the BE switch allocator leaves those outputs out, so a BE flit
never delays a TT flit.

Each input keeps the output held by its open TT packet, or a drop mark when
the packet has lost its output. Conflicts and broken packets are handled as
follows.

=========================================  ==============================================
case                                       outcome
=========================================  ==============================================
two TT flits want one output in one        The lower input port wins. The other packet is
cycle                                      dropped to its tail, and ``collision_o``
                                           pulses.
a cycle without a TT flit inside an open   The packet is closed as truncated. A poisoned
TT packet                                  TT tail (data zero) is sent on its output in
                                           place of the missing flit, and the output is
                                           released.
a TT head at an input with an open TT      The old packet is closed as truncated first,
packet                                     and the head opens a new path.
a TT body or tail at an input with no      The flit is discarded.
open packet
=========================================  ==============================================

A poisoned closing tail has the lowest priority at its output. It is sent only
when no TT flit of any input wants that output, so it can never destroy a
scheduled packet. It is not counted as a collision. When it cannot be sent,
the next router sees the gap and closes the packet itself.

BE path
-------

Each input holds two VC buffers of ``Cfg.vc_depth`` flits in flops. A BE
flit is written into the buffer of its own VC in the cycle after it arrives,
already decoded and with its route shifted. The VC is kept end to end, so an
output VC is the same VC number as the input VC the worm came from.

A head at the front of a buffer requests its output VC. Each output VC is
held by one worm from its head to its tail, and a round-robin arbiter over the
five inputs grants a free one. Switch allocation runs in the following cycles
and is separable. Each input offers one of its VCs (round robin) whose front
flit has a downstream credit and whose output TT leaves free, then each output
grants one input (round robin). A head therefore leaves at the earliest four
cycles after it arrives, and a body or tail flit three cycles after.

An output VC is released in the cycle after its tail is switched. The next
head is granted the VC in that cycle and the switch in the following one, so
one cycle without a flit of that VC passes between two worms. A single VC can
therefore carry at most ``F`` flits in ``F + 1`` cycles for packets of ``F``
flits, and the other VC can use the free cycle.

Credit flow control uses ``ppn_credit_t``. A credit pulse goes upstream for
every flit that leaves a VC buffer, whether it is forwarded or discarded, and
the ``empty`` level says that the VC buffer holds nothing. Both are
registered. The downstream credit input is registered before it updates the
output counters, which start full after reset.

The credit loop to a neighbor router is six cycles, from the switch grant that
spends a credit to the first grant that can use it again: the output register,
the neighbor's input register and VC buffer, its registered credit, this
router's credit input register and the counter update. One VC of four flits
therefore streams at most four flits in six cycles on a router-to-router link,
and the two VCs together can fill it. The ejector pops a flit the cycle after
it arrives and returns its credit without a register, so the loop on the local
output is four cycles and one VC can fill the eject link.

A BE flit that arrives at a full VC is dropped, no credit is returned for it,
and ``be_drops_o`` counts it. A flit at the front of a buffer that belongs to no
worm (a body or tail after its worm was closed, or after its head was
dropped) is discarded and credited. A head with an impossible route is
discarded in the same way when it reaches the front.

Discards
~~~~~~~~

``be_discards_o`` counts the BE flits that the router discards in a cycle.
These are the flits discarded at the front of a VC buffer (above) and the BE
flits that the switch sends toward a fenced output, poisoned closing tails
included. Each
input discards or sends at most one flit per VC in a cycle, so the count is at
most ten. Flits that arrive at a fenced input are not counted.

Closing worms
~~~~~~~~~~~~~

An input worm is open from its head until its tail has been written. It is
closed with a poisoned tail in these cases:

* a BE head arrives on the same VC,
* the VC buffer has been empty, with no flit arriving, for ``BeWormTimeout``
  cycles (a worm blocked downstream still holds flits and is never closed
  this way),
* the input is fenced.

When flits of the worm are still in the buffer, the last of them is marked as
a poisoned tail. Otherwise a poisoned BE tail (data zero) is sent on the
worm's output VC as the next flit of that VC. It needs a downstream credit
like any other flit, and it returns no credit upstream because it never
arrived. The output VC is released when the poisoned tail leaves.

Credit resync
~~~~~~~~~~~~~

A flit lost on a link never returns its credit, so the output counter of that
VC would stay one short. The counter of an output VC is restored to
``vc_depth`` in any cycle in which both of the following hold:

* it has sent nothing for ``CreditResyncIdle`` cycles and sends nothing in
  this cycle,
* the registered downstream ``empty`` level of that VC is set.

A worm may hold the VC meanwhile. A worm that lost every credit of its VC in
mid-packet would otherwise stay blocked until a fence.

This is safe against credits in flight. The downstream router writes a flit
into its buffer two cycles after it leaves this router's output register, and
its ``empty`` level and credit pulses are registered together and reach this
router through the same input register. After ``CreditResyncIdle`` idle cycles
every flit this router sent has been written downstream, so an ``empty`` level
seen then means that each of those flits has also left the downstream buffer,
and the credit pulse for each left in the same cycle as the ``empty`` level or
earlier. A credit that arrives in the restoring cycle is absorbed by the
restore. No credit can follow, so the counter never exceeds ``vc_depth``. A
lost flit therefore costs one packet and no credit.

Fences
------

A fenced output drives idle flits. TT flits routed to it are dropped, and BE
flits routed to it still take part in VC and switch allocation but need no
credit and are discarded. Their buffer slots are credited upstream as usual,
so upstream never blocks on a fenced output. The output counters still count
credits that arrive from downstream.

A fenced input ignores its link, so nothing arriving on it is written or
credited. Its open TT packet is closed by the gap rule, and every open BE worm
(both VCs) is closed with a poisoned tail in the first fenced cycle. Flits
already in its VC buffers drain and are credited. Because ignored flits
return no credit, an upstream output that is not fenced too can run out of
credits. Recovery fences a link at both of its end ports, so this does not
arise there.

Parameters
----------

=====================  =======  =============================================
name                   value    meaning
=====================  =======  =============================================
``Cfg.vc_depth``       4        flits per VC buffer and initial credit count
``BeWormTimeout``      256      idle cycles before an open worm is closed
``CreditResyncIdle``   8        idle cycles before an output VC may resync
=====================  =======  =============================================

Assertions
----------

Every sub-module ends with concurrent assertions that run in Verilator with
``--assert``. They check that a credit counter never exceeds ``vc_depth``,
never underflows and never receives a credit when full, that no BE flit is
sent without a credit or on an output that TT takes, that every grant vector
is one-hot, that an output carries at most one flit per cycle, and that a TT
flit that wins its output in stage one is on that output in the next cycle.

Verification
------------

``tb_router`` (``dv/unit/router``) drives a router with ``RouterId`` 5, whose
five ports are all live, through credit-accurate models of its four
neighbors and its local port. A corner router (``RouterId`` 0) receives heads
that leave the mesh. Expected outputs come from the testbench's own turn
tables. It checks:

* TT flits of a random conflict-free pattern under full BE load leave exactly
  two cycles after they arrive, on the decoded output with the route shifted,
  with no collision,
* BE packets with random VCs, lengths and downstream backpressure arrive
  whole, in order per input, VC and output, and every credit returns,
* head against head and head against a packet in progress, with the winner,
  the drop and the collision pulse,
* truncated TT packets and a TT head on an open packet,
* route errors at both routers,
* a drop at a full VC,
* a lost BE tail before the router (the next head closes the worm) and after
  it (the output counter recovers by resync and a stalled downstream then
  takes exactly ``vc_depth`` flits),
* every credit of a VC lost in mid-worm (four body flits lost behind the
  router), where the held output restores its credits once idle and the worm
  completes,
* the worm timeout and a late tail after it,
* a fenced output and a fenced input,
* a reset in mid-traffic, with traffic from the first cycle after it.

The test ends with ``PASS tb_router`` and has a cycle watchdog.
