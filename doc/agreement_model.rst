Agreement and bank-commit models
================================

The agreement protocol and the bank commit are checked with two Murphi
models in ``dv/murphi``. ``agree.m`` follows the messages: tile reports,
decision copies, the branch deadline, stop and rejoin, COMMIT_AT_CYCLE and a
NoC reset. ``commit_pipe.m`` follows the boundary pipeline of the scheduler
tick by tick, from the staged decision and the commit latch to the mode and
bank written on the boundary. Both are written from the Agreement, Reports
and decisions, and Start and bank commit sections of the interface
specification. Both use three tiles and one manager with two attachments, the
smallest size at which requests collide.

Both models are checked by Rumur, installed from Debian with ``apt-get install
rumur``. ``make model`` runs them outside CI.

Message model
-------------

A cycle is split at the manager's first decision slot into an early and a
late phase. Every tile instant is a rule of its own, so the checker tries
every order of report instants, branch instants, commit writes and commit
arrivals across the three tiles. Tile identities are a scalarset, and the
checker uses symmetry reduction.

==================  ==========================================================
step                model
==================  ==========================================================
report instants     A running tile sends both report copies in the early
                    phase. The event levels at its first and second report
                    instant are free, so an event can change at any point,
                    between the two copies too. Each copy can be lost or
                    corrupted. The manager takes the first valid copy.
decision slot       The manager ORs the levels it took into ``slack``, adds a
                    free ``fault`` bit and sends the decision (cycle, mode,
                    context) twice to every tile.
branch instant      Each copy has arrived, is lost or corrupted, or (copy A
                    only) is delayed into the next cycle, where it can arrive
                    before that cycle's branch instant. The tile applies the
                    rules of the Agreement section and evaluates its branch
                    chain.
boundary            Every tile and the manager take their next mode. The bank
                    switches on every tile, stopped ones included, when the
                    armed commit's cycle is reached.
COMMIT_AT_CYCLE     Written at any point with ``n`` from the current cycle to
                    three cycles ahead and either bank. It is accepted only as
                    the Start and bank commit section states. It arrives at
                    every tile and the manager on the same step, anywhere
                    before the first branch instant of the cycle after the
                    write, and is armed there.
ACTIVE_BANK         Changes, and the commit stops pending, at any point after
                    every tile and the manager have switched.
NoC reset           Clears every tile, the manager, the decision copies in
                    flight, the commit on its way and the armed commit. The
                    network then waits for a start.
start               Every tile and the manager begin in mode 0 of the named
                    bank.
==================  ==========================================================

The two banks have different branch chains over three modes and the two
context bits, so a tile that evaluates the wrong bank, mode or context ends in
another mode than the manager.

Boundary pipeline model
-----------------------

Each tile runs three stages: the branch chain walk from its branch instant,
the roots prefetch of the next mode from the bank that will be active in the
next cycle, and the boundary update of mode and bank. Copies and the commit
are latched at the end of a tick and used from the next tick, so nothing
bypasses the staging register or the commit latch. No stall is modelled. A
stopped tile that hears a copy reads the header of the decision's mode, waits
for that mode's branch instant and then walks the chain like a running tile.
A copy that reaches a stopped tile on or after that instant is dropped.

The tables are the branch chains of both banks (one or two entries per mode,
the last unconditional), the branch instant of every tile in every mode of
both banks, the bank headers and the commit latch. An APB write to a bank
header is a version change of that bank, and the roots register keeps the
version it read. Timing is scaled down. The relations that the specification
states are kept: the commit arrives before the smallest branch instant, a
decision copy that is on time arrives before the branch instant, and the
branch instant leaves room for the walk and the prefetch.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - quantity
     - model (ticks)
     - specification (ticks)
   * - cycle length
     - 8
     - at least 64
   * - first decision slot
     - 1
     - set by the schedule
   * - commit latency
     - 2
     - ``CtlLatency`` (3)
   * - chain entry read
     - 1
     - 3 (budget ``BranchEntryTicks``, 4)
   * - header read, roots read
     - 1 each
     - 4 each
   * - branch instant
     - 3 to 5: cycle length less the margin, less 0 or 1 by tile, bank and
       mode
     - at least 16, and source rule 4
   * - margin before the cycle end
     - 3 or 4: chain entries, one roots read and one header read
     - ``max(32, 16 + 4 n)`` for ``n`` chain entries

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 70 15 15

   * - property
     - agree
     - commit_pipe
   * - running tiles agree with the manager on mode and bank
     - yes
     - yes
   * - no two sending tiles in different modes or banks
     - yes
     - yes
   * - no message sent under mixed modes (every TX instant lies before the
       branch instant, so this is checked there against every running tile)
     - yes
     - by the first line
   * - every tile is in the network's bank, stopped or not
     - no
     - yes
   * - a tile that heard a decision for the current cycle before its branch
       instant runs in the next cycle (rejoin bound of one cycle)
     - yes
     - yes
   * - the branch pipeline is done by the boundary
     - no
     - yes
   * - the roots used on the boundary are those of the new bank and mode as
       the header holds them then
     - no
     - yes
   * - APB never writes a bank that a tile runs or has armed
     - no
     - yes
   * - report copies carry the levels at the cut-off
     - yes
     - no
   * - the commit never arrives after cycle ``n - 1`` and never meets an
       armed commit
     - yes
     - yes
   * - nothing is sent after a NoC reset until a start
     - yes
     - no
   * - no deadlock (no state whose only moves return to itself)
     - yes
     - yes
   * - from every state, a state with every tile running and no commit
       pending is reachable
     - yes
     - yes

In ``agree`` the last property counts only after the one NoC reset that the
model allows, so that no path reaches it through a reset. Cover points show
that the cases of interest were reached. In ``agree`` they are a copy of an
earlier cycle dropped, a running tile stopping, all three tiles stopped, a
commit meeting a mode switch, a stopped tile rejoining across a bank switch
and a restart after a reset. In ``commit_pipe`` they are a running tile
stopping, a late copy dropped by a stopped tile, a stopped tile rejoining
(also across a bank switch), a commit meeting a mode switch and a commit
armed two cycles ahead. Rumur fails a run in which a cover point is never
reached.

Running
-------

``make model`` (fragment ``dv/murphi/model.mk``) calls ``dv/murphi/run.sh``
for each run. It fails at once if ``rumur`` is missing. It generates the
verifier with ``rumur --threads 2``, compiles it with
``cc -std=c11 -O2 -mcx16 ... -lpthread`` into ``build/murphi`` and runs it
with a limit of 300 s. A model passes when the verifier ends with "No
error found". Each model also holds the rules found below as constants. For
each one ``make model`` checks a copy with that rule undone and passes only
if the checker then reports the named failure, so the property that guards
the rule is shown to fail without it.

Results
-------

The figures below were measured by ``make model`` on two cores
(``taskset -c 0,1``), with two verifier threads. The whole target took
3 min 21 s, generation and compilation included.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - run
     - result
     - states
     - rules fired
     - time
   * - ``agree``
     - no error
     - 859,082
     - 8,731,888
     - 111 s
   * - ``commit_pipe``
     - no error
     - 1,382,016
     - 2,741,832
     - 28 s

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - rule undone
     - failure reported
   * - ``agree``, CheckCycle false
     - running tiles agree with the manager on mode and bank
   * - ``agree``, SnapshotOnce false
     - report copy not the level at the cut-off
   * - ``agree``, StoppedSwitchBank false
     - running tiles agree with the manager on mode and bank
   * - ``agree``, RejoinFromDecision false
     - tile heard the decision but does not run in the next cycle
   * - ``commit_pipe``, MinCommitDistance 1
     - roots fetched for another bank or mode
   * - ``commit_pipe``, ProtectPendingBank false
     - APB writes the bank armed for the next boundary
   * - ``commit_pipe``, RejoinMargin false
     - branch pipeline overran the boundary

Each run with a rule undone found its counterexample within 15 s. Their
state counts are not given, because they change from run to run with the
order in which the two threads search.

Findings
--------

F1. A copy for another cycle must be dropped. With copy A delayed by one
cycle, a tile that stopped can hear only the old copy in the next cycle. A
stopped tile does not check the mode, so it rejoins with the old context and
ends in another mode than the network. The decision carries its cycle, and
the tile must compare it with its own cycle count.

F2. Both report copies must carry the levels sampled once, on the cut-off
tick. If each copy sampled the levels when it was sent, an event between the
two copies would reach the context or not depending on which copy arrives
first, and the C model could not predict the mode sequence. The Reports and
decisions section already states the single sample. The model confirms it is
needed.

F3. A stopped tile must switch bank at ``n``. If it kept the old bank, it
would rejoin in the old bank and send under the old schedule while the others
run the new one. The Start and bank commit section states the rule. The model
confirms it is needed.

F4. A tile that missed the decision cannot follow its own branch chain. The
scheduler, as its document then described it, evaluated the chain with
whatever context the tile held when ``decision_ok_i`` was low and then kept
the resulting mode. The counterexample is a slack event that moves the network
from mode 0 to mode 1 in a cycle where a tile hears neither copy. The tile
stays in mode 0, and in the next cycle it hears both copies for mode 1, which
is not its own, so it stays stopped. Without the mode check it would send in
mode 0 among tiles in mode 1 (this second run was done by hand on a copy). The
scheduler needs the decision's mode, besides its context, and must evaluate
that mode's chain when it rejoins, as the Agreement section states.

F5. COMMIT_AT_CYCLE must not be accepted in cycle ``n - 1``. Accepted at
distance one, the commit reached the tiles after one tile had prefetched the
next roots from the old bank, and the bank then switched under it. This is row
DR3 of the Design review, now shown on the pipeline.

F6. While a commit is pending, APB must not write either bank. The Start and
bank commit section lets APB write every bank that is not the active one,
and ACTIVE_BANK changes only when every tile has switched. The target bank is
therefore writable in cycle ``n - 1`` after tiles have prefetched its roots,
and in cycle ``n`` while the tiles run it. With the two direct assertions
removed (a run done by hand on a copy), the model shows the consequence. A
header write after one tile's prefetch leaves that tile starting cycle ``n``
from roots that the bank no longer holds.

F7. The branch margin must cover the rejoin path. A stopped tile learns the
decision's mode only when a copy arrives, and must then read that mode's
header before it can walk the chain. With a copy on the tick before the branch
instant and a margin sized for a running tile, the stopped tile overran the
boundary. Scheduler, section Stop and rejoin, counts this path on the pipeline
as built, from the agent's staging register to the next mode's first TX entry
in the head slot, with a free port and with the port shared, and sets it
against source rule 4. That count is arithmetic and was not checked by the
model. The unit test ``tb_sched`` runs the latest rejoin through an
eight-entry chain with the RX port loaded, and the top-level test
``rejoin_late_copy`` repeats it with best-effort and APB load.

Specification decisions
-----------------------

The models had to fix these points. The interface specification states each
of them, except that the design takes the network's mode differently from
the model (item 7).

1. A tile drops a decision copy whose cycle number differs from its own
   cycle count, and a copy that arrives on or after its branch instant. Two
   copies differ when any field differs (F1).
2. Both report copies carry the event levels sampled on the tick before the
   first report copy is injected (F2).
3. A running tile applies the decision only if it heard one copy, or two
   equal copies, for its cycle and the copy's mode is its own. In every other
   case it sends no TT message in the next cycle, its report included.
4. A stopped tile that hears a valid decision evaluates the branch chain of
   the decision's mode with the decision's context, in the bank active in
   that cycle, and runs from the next boundary. This holds in cycle ``n -
   1`` too, where it starts cycle ``n`` in the new bank at the mode that the
   old bank's chain chose (F3, F4).
5. A stopped tile evaluates at the branch instant of the decision's mode,
   after one header read. Source rule 4 must cover this path with the port
   shared (F7).
6. A stopped tile sends nothing scheduled and checks no arrival. It takes
   decision copies by kind and port alone. It switches bank at ``n`` like
   every other tile and acknowledges the switch.
7. The manager of the models holds the network's mode and bank itself. It
   moves them on every boundary by the branch chain of the decision it sent
   and by the same commit as the tiles. The design's manager takes them from
   an attachment's tile instead, which always hears the manager's internal
   copy and so runs in the network's mode (interface specification, section
   Agreement). The decision word calls this field the network's mode.
8. From the accepted COMMIT_AT_CYCLE until ACTIVE_BANK changes, APB writes to
   both banks, their GUARD_ROOT entries and their CYCLE_LEN end with PSLVERR
   (F6).
9. COMMIT_AT_CYCLE is accepted only while the cycle count is at most ``n -
   2``, names a bank other than the active one, and finds no commit pending
   (F5).
10. A NoC reset clears the pending commit, the armed commit at every tile and
    every decision copy in flight. The next start begins cycle 0 in mode 0.

Directed tests
--------------

Each counterexample becomes a directed test. The stimulus is given at the
top level. A unit test of the agent can apply it at the decision and report
inputs instead.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - test
     - stimulus
     - expected
   * - agree_stale_copy (F1)
     - In cycle ``c`` an event switches the mode. At tile ``k`` copy A of
       ``c`` is held past the boundary and copy B is dropped. In ``c + 1``
       both copies of ``c + 1`` to ``k`` are dropped, the held copy reaches
       ``k`` before its branch instant, and no event is raised.
     - ``k`` sends no TT message in ``c + 1`` and ``c + 2``. It drops the copy
       of ``c`` and rejoins in ``c + 3`` in the network's mode. No tile sees a
       mode-tag misroute.
   * - report_cutoff (F2)
     - No event is raised anywhere before cycle ``c``. In ``c`` tile ``k``
       raises its slack level after the cut-off tick and before its second
       report copy, and keeps it raised. Its first report copy is dropped.
     - The context of ``c`` holds no slack. The mode switch occurs on the
       boundary into ``c + 2`` on every tile, as the C model predicts.
   * - stopped_bank_switch (F3)
     - COMMIT_AT_CYCLE ``n`` is accepted for the other bank. Both decision
       copies to tile ``k`` are dropped in cycle ``n - 1``. All copies are
       delivered from cycle ``n`` on.
     - ``k`` sends nothing in ``n`` and switches bank on the boundary into
       ``n``. ACTIVE_BANK changes with ``k`` stopped. ``k`` rejoins in ``n +
       1`` from the new bank's roots, with its guard windows from the new
       bank.
   * - rejoin_after_switch (F4)
     - In cycle ``c`` a slack event moves the network from mode 0 to mode 1.
       Both decision copies to tile ``k`` are dropped in ``c``. Both copies
       reach ``k`` in ``c + 1``.
     - ``k`` sends nothing in ``c + 1``, evaluates mode 1's chain with the
       context of ``c + 1`` and runs in ``c + 2`` in the network's mode.
   * - commit_late (F5)
     - COMMIT_AT_CYCLE ``n`` is written in cycle ``n - 1``, once on its first
       tick and once after the smallest branch instant. Then it is written
       again on the last tick of cycle ``n - 2`` of a later ``n``.
     - Both writes in ``n - 1`` end with PSLVERR and set COMMIT_REFUSED, and
       no tile switches. The last write is accepted and every tile starts
       ``n`` in the new bank at the mode chosen by the old bank.
   * - commit_bank_locked (F6)
     - COMMIT_AT_CYCLE ``n`` is accepted for bank 1. APB then writes bank 1
       entries, windows, GUARD_ROOT and CYCLE_LEN in cycle ``n - 2``, in
       cycle ``n - 1`` after the branch instant, and in cycle ``n`` before
       ACTIVE_BANK changes. After it changes, bank 0 is written.
     - Every write before the change ends with PSLVERR and changes nothing.
       Every tile runs ``n`` from the image loaded before the commit. The
       write to bank 0 after the change succeeds.
   * - rejoin_late_copy (F7)
     - Tile ``k`` is stopped by dropping both copies in cycle ``c``. In ``c +
       1`` the mode has a seven-entry chain with its branch instant at the
       limit of source rule 4 and its last entry taken. Only one copy
       reaches ``k``, on the tick before its branch instant. Best-effort and
       RX traffic load the bank RAM port.
     - ``k`` rejoins in ``c + 2`` with no overrun and fires its first TX
       entry on tick 0.

Limits of the models
--------------------

``agree`` leaves out the following:

- TT data messages. All TX instants lie before the branch instant and modes
  change only on a boundary, so the send and receipt checks are made at the
  branch instant against every running tile.
- The order of report copy arrivals beyond which copy the manager takes
  first. A delayed report copy counts as lost.
- Delays of copy B and delays longer than one cycle. A delayed copy A is
  enough for an old copy to meet a new one.
- Six of the eight context bits and five of the eight modes.
- Stops for other causes (overrun, uncorrectable entry, lost time, cut-off),
  fences, diagnosis and the attachments' own faults.
- The start-up sync. A start begins cycle 0 at once, and ACTIVE_BANK takes the
  started bank at once.
- More than one NoC reset per run.

``commit_pipe`` leaves out the following:

- RAM port contention from the RX walker, the TX walker, APB and scrub.
  Scheduler, section Stop and rejoin, gives its cost on the rejoin path, but
  the agreement and commit rules state no such stall.
- Real read times. Each read is one tick, so the model shows where the
  margin must grow and not by how much.
- Separate header entries. An APB write changes a whole bank in every tile at
  once.
- Stale or differing decision copies, NoC reset and start, which ``agree``
  covers.
