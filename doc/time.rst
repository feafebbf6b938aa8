Time base
=========

``ppn_time`` keeps a tile's view of global time, which is the 64-bit ``now``,
the tick in the schedule cycle, the 44-bit cycle count and whether cycle 0 has
begun.
``now`` counts up by one every ``clk_noc`` cycle from zero at the end of NoC
reset. The time master (``Cfg.time_master``) starts the network and issues the
start-up sync requests. Every other tile takes its time from the sync messages
of the time master that its NI ejector hands over, checks it once per cycle and
goes fail-silent when it has lost time.

Ports
-----

The unit takes ``Cfg`` and ``TileId``. Every output except ``time_next_o`` is
driven from a register.

=====================  ===  ===================  ==================================================
port                   dir  type                 meaning
=====================  ===  ===================  ==================================================
``clk_i``              in   logic                NoC clock
``rst_ni``             in   logic                NoC reset, active low, asynchronous
``ctl_i``              in   ``ppn_ctl_t``        ``start`` pulse and ``resync[TileId]``
``cycle_last_i``       in   logic [19:0]         last tick of the running cycle, from ``ppn_sched``
``sync_rx_i``          in   ``ppn_sync_rx_t``    sync message with its source tile, on its publish
                                                 tick, from the ejector
``timed_ok_i``         in   logic                another timed arrival of this cycle matched
``sync_cmd_o``         out  ``ppn_sync_cmd_t``   start-up sync request to the injector (master only)
``time_o``             out  ``ppn_time_t``       ``running``, ``boundary``, ``tick``, ``cycle``, ``now``
``time_next_o``        out  ``ppn_time_t``       the values ``time_o`` takes on the next tick, for
                                                 the scheduler's registered fire
``time_valid_o``       out  logic                ``now`` is global time
``fail_silent_o``      out  logic                the tile has lost time
``sync_mismatch_o``    out  logic                pulse per per-cycle sync that disagreed
=====================  ===  ===================  ==================================================

Tick and cycle
--------------

While ``running`` is clear, ``tick`` and ``cycle`` are zero. Cycle 0 begins
on the tick where ``now`` equals the epoch ``E``. From then on ``tick``
counts up and wraps to zero on the tick after the one where it equals
``cycle_last_i``, which increments ``cycle``. ``boundary`` is set exactly on
the ticks where ``running`` is set and ``tick`` is zero, including tick 0 of
cycle 0, so it is a one-tick pulse per cycle.

Start
-----

A ``start`` pulse clears ``running`` at every tile. At the time master it
latches ``E = now + start_lead``, where ``now`` is the value on the tick of
the pulse, and issues one ``sync_cmd_o`` pulse per other tile in ascending
tile order, the first on the next tick and each following one
``sync_spacing`` ticks later. Every request carries ``E`` in ``epoch``. The
master starts cycle 0 when ``now`` reaches ``E``.

At any other tile a ``start`` arms the tile for the next start-up sync and
clears a lost-time state and a pending resync. ``time_valid_o`` keeps its
value until the start-up sync arrives. A start-up sync that arrives while the
tile is not armed is ignored. A start while the network runs is a restart of
the same kind.

Sync messages
-------------

The delay of a sync message from its injection tick to its publish tick is
``D = T_tx + 2 (hops + 1) + (words + 1) + T_rx``, the latency formula for
``hops + 1`` routers and ``words + 2`` flits. On the publish tick the
master's ``now`` is therefore ``word0 + D``. The message is taken in two
register stages, so a receiver writes ``now``, and for a resync also
``tick`` and ``cycle``, at the end of the tick after the publish tick. Its
``now`` equals the master's from the second tick after the publish tick on.

A sync from another tile is dropped at the first stage. The source compare
drives only that stage's valid bit and not the enables of its wide registers,
so it stays off the long paths.

====================================  ==========================================================
sync at a receiver                    effect
====================================  ==========================================================
source not the time master            ignored, whatever its kind and the tile's state
start-up, tile armed                  ``now`` set, ``time_valid_o`` set, epoch taken from word 1
start-up, tile not armed              ignored
per-cycle, resync requested           ``now``, ``tick`` and ``cycle`` set from the payload,
                                      ``time_valid_o`` and ``running`` set
per-cycle, time valid                 ``word0 + D`` compared with ``now`` on the publish tick
per-cycle, time not valid             ignored
any sync at the time master           ignored
====================================  ==========================================================

The epoch must leave the receiver at least two ticks after the publish tick
(``E >= word0 + D + 2``). A start-up sync with an earlier epoch clears
``time_valid_o`` and the armed state, and the tile does not start. A tile
whose start-up sync is lost stays armed with ``time_valid_o`` clear. Either
tile stays so until the next start, or until a resync sets its time and
``running``, after which the scheduler lets it join the running schedule
(Scheduler document, Late start). A resync also clears the armed state, so a
start-up sync that arrives after it is ignored. With the default
configuration the last start-up sync is published at most 596 ticks after
the start against a ``start_lead`` of 1024, so this happens only with a
corrupted message or a configuration whose ``start_lead`` is too short.

On a resync the payload tick is advanced by ``D + 2`` and wrapped once
against ``cycle_last_i`` by a compare (the delay is below the shortest cycle,
so one wrap is enough), and the cycle count is incremented on a wrap.

Lost time and resync
--------------------

A per-cycle sync whose expected value differs from ``now`` pulses
``sync_mismatch_o`` two ticks after its publish tick. On the last tick of a
cycle the tile declares its time lost if the cycle had a mismatch and no
``timed_ok_i`` pulse. It then sets ``fail_silent_o`` and clears
``time_valid_o`` from tick 0 of the next cycle. Schedule time keeps running,
so the tile can rejoin. In the tile ``timed_ok_i`` comes from the monitor,
which pulses it for every arrival other than a sync that it classifies good.
A mismatching sync therefore makes a tile fail-silent only in a cycle without
such an arrival.

A ``resync[TileId]`` pulse makes the next per-cycle sync set the time. The
tile rejoins at the next cycle boundary after that, where ``fail_silent_o``
clears. If the set itself lands on tick 0, that tick is the boundary.

The time master never mismatches and never goes fail-silent.

Assertions
----------

* ``tick`` never exceeds ``cycle_last_i`` while running.
* ``boundary`` is set exactly when running with ``tick`` zero, and follows
  every wrap.
* ``now`` increments by one on every tick that is not set by a sync.
* Start-up sync requests never name the master, are spaced by
  ``sync_spacing`` and come only from the master.
* A sync from a tile other than the master neither sets nor checks local
  time.

Verification
------------

``tb_time`` (``make test TEST=time``) instantiates the master and four
receivers (tiles 1, 6, 9 and 15) and models the network as a fixed delay per
message with a random hop count from 1 to 12. The master's ``now`` is checked
against the testbench's own tick count, and every tile's ``tick``, ``cycle``
and ``boundary`` against a reference that runs two cycle lengths (random, 100
to 199 ticks) switched after cycle 3. Each receiver must be valid and equal to
the master exactly two ticks after its start-up sync is published. The test
then covers late per-cycle syncs with and without a ``timed_ok_i`` pulse, a
corrupted sync taken on a resync, the resulting mismatch and fail-silent,
resync with a payload that is published in the next cycle and one whose tick
wraps exactly on the set, and a restart in which one tile receives an epoch
that is already past. That tile and one whose start-up sync is dropped are
then resynced, must be valid and equal to the master two ticks after the
publish tick of the per-cycle sync they take, and must ignore a start-up sync
sent after the resync.

A final restart presents syncs from random tiles other than the master, each
with a payload that would move the time if it were taken: start-up syncs to
three armed tiles ahead of the master's, with an earlier epoch (one of the
tiles also loses the master's start-up sync and stays unstarted), two running
cycles with a wrong per-cycle sync to every receiver and no ``timed_ok_i``
pulse, and a wrong sync to every receiver after a resync request, published
ahead of the master's. Time, tick, cycle, ``running``, ``sync_mismatch_o``
and ``fail_silent_o`` must stay as before, the unstarted tile must start on
the master's sync alone, and the test fails unless all fifteen of these syncs
were published.
