Power controller
================

``ppn_pwr`` takes the power entries of a tile's schedule and drives the tile's
clock controller. It holds an AMBA LPI Q-channel controller, which asks for
the tile clock to be stopped in an idle window, and a four-phase handshake
that requests a performance level. There is one instance per tile, on
``clk_noc``. Power entries reach it from ``ppn_sched`` on their instant, so
every request starts on an exact tick of the schedule.

Ports
-----

=====================  ===  ====================================================
port                   dir  meaning
=====================  ===  ====================================================
``clk_i``              in   NoC clock
``rst_ni``             in   NoC reset, active low, asynchronous
``power_valid_i``      in   a power entry on its instant, with ``power_op_i``
                            (0 quiesce, 1 wake, 2 performance level) and
                            ``power_level_i``
``tile_idle_i``        in   the tile side of the NI has no AXI transaction open
                            and its crossing is empty (``ppn_ni``, on
                            ``clk_noc``)
``timeout_i``          in   handshake timeout in cycles (PWR_TIMEOUT), zero
                            disables it
``qreqn_o``            out  Q-channel request, high in Q_RUN
``qacceptn_i``         in   Q-channel accept, asynchronous
``qdeny_i``            in   Q-channel deny, asynchronous
``qactive_i``          in   the clock controller asks for the clock,
                            asynchronous
``perf_req_o``         out  performance request
``perf_level_o``       out  requested level, stable from the request until
                            the acknowledge falls
``perf_ack_i``         in   performance acknowledge, asynchronous
``quiescent_o``        out  the Q-channel is in Q_STOPPED
``deny_o``             out  pulse per denied quiesce request
``timeout_o``          out  pulse per handshake phase that timed out
``state_o``            out  bits 2:0 the Q-channel state (table below), bit 3
                            a performance handshake is in progress
=====================  ===  ====================================================

The four asynchronous inputs each pass a ``ppn_sync`` two-flop synchronizer.
A change that is first sampled on rising edge ``n`` is acted upon on edge
``n + 2``. ``tile_idle_i`` is already synchronous. Out of reset ``qreqn_o``
is high, ``perf_req_o`` is low and ``perf_level_o`` is zero. A NoC reset
returns them to these values at once, whatever the state of a handshake.

Q-channel
---------

The controller drives ``qreqn`` and the clock controller answers on
``qacceptn`` and ``qdeny``, following the AMBA LPI rules. Where a state has
several rows below, the first row whose condition holds applies.

==========  ====  =========  ==============================================  ==========
state       code  ``qreqn``  condition                                       next state
==========  ====  =========  ==============================================  ==========
Q_RUN       0     1          a quiesce entry finds the tile idle (below)     Q_REQUEST
Q_RUN                        ``qacceptn`` low                                Q_EXIT
Q_RUN                        ``qdeny`` high                                  Q_CONTINUE
Q_REQUEST   1     0          ``qacceptn`` low                                Q_STOPPED
Q_REQUEST                    ``qdeny`` high                                  Q_CONTINUE
Q_STOPPED   2     0          a wake entry, or ``qactive`` high               Q_EXIT
Q_EXIT      3     1          ``qacceptn`` high                               Q_RUN
Q_CONTINUE  4     1          ``qdeny`` low                                   Q_RUN
==========  ====  =========  ==============================================  ==========

Input names in the table are the synchronized values. The state and
``qreqn`` change on the edge that ends the cycle in which the condition was
seen.

A quiesce entry starts a request only if, on its instant, ``tile_idle_i`` is
high, ``qactive`` is low, and the channel is in Q_RUN with ``qacceptn`` high
and ``qdeny`` low. Otherwise nothing changes on the Q-channel and the entry is
counted as a denial. A quiesce entry that finds Q_EXIT or Q_CONTINUE is
denied the same way. One that finds Q_REQUEST or Q_STOPPED is ignored,
because the request it asks for is already made. A denial by the clock
controller (``qdeny`` high in Q_REQUEST) is counted too. The controller then
raises ``qreqn`` and waits for ``qdeny`` to fall.

A wake entry in Q_STOPPED starts the exit. A wake entry in Q_REQUEST is kept
and starts the exit as soon as the request is accepted, and it is dropped if
the request is denied. Wake entries in other states are ignored. ``qactive``
is a level, and while it is high in Q_STOPPED the controller leaves. Entries
with op 3 are ignored.

Reset
-----

The LPI rules let the controller leave reset with ``qreqn`` high, so the clock
controller is released from its own reset into Q_RUN, or into Q_EXIT if it
resets to Q_STOPPED. The clock controller should be reset with ``rst_noc_n``.
It must then run the tile clock while in reset (interface specification,
Clocks and resets). A controller that resets to Q_STOPPED keeps the tile clock
running until it leaves its reset into Q_EXIT, because the tile ends of the
crossing FIFOs take the NoC reset only on edges of that clock. If the clock
controller is not reset with ``rst_noc_n``, a NoC reset raises ``qreqn`` in
whatever state the channel is in. From the LPI state Q_STOPPED this is a legal
exit and the tile clock is requested back. From Q_DENIED it is a legal release
of the denial. From Q_REQUEST it breaks the LPI rule that ``qreqn`` stays low
until the request is answered, so the system must not assert ``rst_noc_n``
alone while a tile's channel is in Q_REQUEST. The controller cannot prevent
that case, because its reset is asynchronous and nothing of the handshake
survives it.

After such a reset the controller starts in Q_RUN and follows the channel.
Two cycles after the release it sees the synchronized ``qacceptn`` low or
``qdeny`` high, which Q_RUN never shows otherwise, and moves to Q_EXIT or
Q_CONTINUE. The phase is timed like any other, and quiesce entries are denied
until the channel is back in Q_RUN. A performance handshake cut by a NoC reset
is not resumed. The clock controller sees ``perf_req`` fall and ends the
handshake by lowering ``perf_ack``. Note that ``perf_level`` returns to zero
at the reset while ``perf_ack`` may still be high, which the four-phase rule
forbids, so this is a second reason to reset the clock controller with the
NoC. A performance entry that finds the synchronized ``perf_ack`` still high
is held like an entry during a handshake and starts on the edge after
``perf_ack`` is seen low. This wait is not timed.

The synchronizers reset to ``qacceptn`` high and the other inputs low, so the
controller sees the true inputs from the third cycle after the release. No
schedule runs that early after a NoC reset, because firmware must load and
start a bank first.

Performance level
-----------------

A performance entry sets ``perf_level`` on the edge after its instant and
raises ``perf_req`` one edge later, so the level is stable for a cycle before
the request. The controller then waits for ``perf_ack`` high, lowers
``perf_req``, and waits for ``perf_ack`` low. The level does not change from
the request until the acknowledge has fallen, and it stays at the last
requested value afterwards.

A performance entry that arrives during a handshake is held, and a later one
replaces its level. The held level starts a new handshake on the edge after
the previous one ended, following the same steps.

Timeouts
--------

Five phases wait for an answer: Q_REQUEST, Q_EXIT, Q_CONTINUE, and the
request and release phases of the performance handshake (waiting for
``perf_ack`` high, then low). Cycle 1 of a phase is the cycle after the edge
that entered it. When the answer is still missing in cycle ``T`` of a phase,
with ``T`` the value of ``timeout_i`` and not zero, ``timeout_o`` pulses in
cycle ``T + 1``. A phase is reported once however long it lasts, and the
controller keeps waiting, because the protocol allows no other way out. If a
Q-channel phase and a performance phase time out in the same cycle, the
second pulse follows one cycle later, so each one is counted.

A denial pulses ``deny_o`` in the cycle after the edge on which it was
decided. For a refused entry that is the cycle after the entry's instant, and
for a denial by the clock controller it is the first cycle of Q_CONTINUE.

Both pulses reach the register block through the tile status (``pwr_deny``,
``pwr_timeout``) together with ``quiescent``. They count in the tile's
PWR_DENIES and PWR_TIMEOUTS registers and set IRQ_STATUS.POWER, and
``quiescent`` is bit 0 of PWR_STATE.

Assertions
----------

The module checks that ``qreqn`` falls only with ``qacceptn`` high and
``qdeny`` low, that it rises only after an accept (``qacceptn`` low) or a
denial, that no request is made for a busy tile, that ``perf_req`` rises only
with ``perf_ack`` low and falls only after it, that ``perf_level`` is stable
through a handshake, and that no timeout pulse is lost.

Verification
------------

The unit test ``tb_pwr`` (``make unit-build-pwr``) runs the controller against
a clock-controller model in the testbench. The model accepts or denies
requests after random delays, accepts late past the timeout, raises
``qactive`` during quiescence and answers performance requests after random
delays. A protocol model written from this document predicts every output on
every cycle, and separate checkers watch the LPI and four-phase rules.
Directed cases cover an accept and wake, a denial, a not-idle tile and
``qactive`` on the quiesce instant, a late accept, ``qactive`` in Q_STOPPED, a
wake during Q_REQUEST, a performance entry during a handshake, a disabled
timeout, a NoC reset in the middle of both handshakes, and NoC resets that
leave the clock-controller model in Q_STOPPED and in the release of a denial.
A random phase then mixes all of them.
