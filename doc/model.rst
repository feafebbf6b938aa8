Reference model
===============

The reference model is a transaction-level C library that reads a schedule
text and computes everything the testbench compares against the design: the
bank and window images of every tile, the BE route tables, each scheduled
message's head word, CRC and delivery tick, and the next mode chosen by each
branch chain. It also refuses any schedule that breaks a source rule of the
interface specification. With one fault applied, it simulates the scheduled
traffic flit by flit and predicts every tile's monitor results and reports,
the data messages published into RX buffers, the diagnosis, the fences and the
mode sequence. It is written from the
interface specification alone and models the default configuration (4x4 mesh,
time master 0, manager attachments 5 and 10).

The library is ``dv/model/ppn_model.c`` with its header ``ppn_model.h``.
``ppn_gen.c`` holds the case generators. ``ppn_sim.c`` holds the flit-level
fault simulation and the diagnosis, and ``ppn_mode.c`` the event and decision
loss lists, the agreement rule and the message-level mode sequence, with the
internal header ``ppn_stim.h`` between them. ``main.c`` builds the
command-line tool and ``test_model.c`` the self-test. The library needs zlib
and nothing else, and it also compiles as C++, which is how Verilator builds
DPI sources.

Compiled image
--------------

A tile's bank holds the mode headers at entries 0 to 7 and list entries from
entry 8. Entry addresses follow the order of the text. A message line gives a
TX entry at its source and an RX entry at its destination, a power line one
entry at its tile, and a branch line one entry at every tile. Default
branches (a mode without ``branch`` lines gets one unconditional branch to
itself at ``cycle - 32``) come after all entries taken from the text.

Lists are linked in instant order, ties in address order. A TX list holds the
mode's TX and power entries and ends with a next pointer of zero. The branch
chain is linked in text order and is reached only through ``branch_root``. An
RX entry's instant is the delivery tick of its message. Its route is the route
as sent and its tile field the source. The two RX entries of a replicated
message are linked one after the other, copy A's first, at the earlier of
their two delivery ticks, and a tie with another entry goes by the address of
copy A's entry. A mode's header carries ``tx_pairs`` and ``rx_pairs`` from the
``mark`` lines of that mode.

Guard windows follow the modes in ascending order, and within a mode the
tile's messages in instant order. A message fired on instant ``i`` needs
ticks ``i + 1`` to ``i + F``. A message whose window starts where the previous
one ends is merged into it while the length stays within 2,047 ticks. The last
window of a mode has ``last`` set, and GUARD_ROOT of the mode is the index of
its first window. A mode in which a tile sends nothing gets one window of
length zero with ``last`` set, so its guardian never opens. GUARD_ROOT of a
mode that is not in the image is zero.

BE route tables hold the XY route from every source to every other tile,
replaced by any ``beroute`` line.

Messages
--------

================  ======  =====  =====  ===========================
line              kind    port   words  source and destination
================  ======  =====  =====  ===========================
``tx``            0       0-15   1-8    as written
``sync``          1       16     2      time master to ``dst``
``probe``         2       17     1      as written
``report``        3       18     8      ``src`` to attachment A or B
``decision``      4       19     2      attachment A or B to ``dst``
================  ======  =====  =====  ===========================

A message of ``F = words + 2`` flits over ``R = hops + 1`` routers fired on
instant ``i`` is delivered on ``i + 3 + 2R + (F - 1) + 3``. Seven routers and
ten flits take 29 ticks, and the twelve-hop detour of ``detour12.txt`` takes
41. The head word sent in cycle ``c`` carries ``seq = c mod 256`` and the
mode of the list that sent it, and copy B of a replicated message has bit 62
(``copy``) set. The CRC is zlib's ``crc32`` over the head with
its route zeroed and then the payload, eight little-endian bytes per word.

The next mode of a chain is the target of its first entry with ``(context &
mask) == match``. The last entry is always taken.

Rule checks
-----------

A schedule is refused with the lowest-numbered rule it breaks. A text that
cannot be read is a parse error (-1). Checks that depend on a route are not
made for a message whose route broke rule 9.

=====  ======================================================================
rule   check
=====  ======================================================================
1      Per tile and mode, sorted by instant, each message fires at least the
       previous message's flit count after it. A power entry keeps at least
       two ticks from the entries before and after it in its TX list.
2      Every TX and power instant is at least 1 and before the mode's branch
       instant, which is at least 16.
3      Every delivery tick plus 4 is below the cycle length.
4      The cycle length minus the branch instant is at least ``max(32, 16 +
       4 n)`` for a chain of ``n`` entries.
5      Every report copy is delivered before the ``eval`` tick, the ``eval``
       tick is inside the cycle and before the mode's first decision
       instant, and every decision copy is delivered before the branch
       instant. A mode with any report line needs a copy from every tile to
       each attachment other than itself, and a mode with any decision line
       a copy from each attachment to every other tile.
6      The two report copies of a tile share no router except the sending
       tile's and no link. The two decision copies to a tile share no router
       except the receiving tile's and no link.
7      Every flit of every message of a mode is placed at each router output
       it uses (router, port, tick). The head leaves router ``k`` of its
       path on ``i + 3 + 2k + 1`` and flit ``f`` one tick per flit later,
       through the port of the next hop or the local port at the last
       router. Two flits on one output and tick break the rule.
8      A tile needs at most 1,024 guard windows and 1,016 list entries.
9      Every route has 1 to 12 hops, stays in the mesh, ends at its
       destination and never reverses (no turn code exists for a reversal).
       BE routes also make every west hop before any other hop.
10     The cycle length is 64 to 2^20 ticks.
11     In every mode, each TX entry of a buffer marked ``tx`` at its tile
       (copy A) is followed in the tile's TX list, power entries skipped, by
       a TX entry of the same buffer (copy B) with the same destination and
       words. The destination's RX buffer of that port is marked ``rx`` in
       the mode, and a marked RX buffer receives copies of pairs only.
12     The two routes of a pair share no router other than the source's and
       the destination's, and no link.
13     No permanent drop, corrupt, delay or misroute at a link or router of
       either route of a pair, the end routers left out, loses both copies
       in the flit-level simulation (below).
=====  ======================================================================

Note that one window serves at least one message and every message also
takes a list entry, so the window limit cannot be reached before the entry
limit. ``bad_windows.txt`` breaks both, and the window reason is reported.

Rule 13 is checked last, on the compiled image, by ``ppn_model_sim_run`` of
one cycle of the mode. For every mode with pairs, every resource on an inner
part of a route of a pair (its links and the routers between its end routers)
and each of the four kinds, the fault is applied permanently from tick 0 on
an empty mesh, with every message of the mode sent, no stimulus and the
caller's fault setup put aside. A pair is lost when neither copy is published
by the pair rule below, and the image is refused with the first such fault
in resource and kind order. The run stops on the tick after the last
delivery tick of a copy, because nothing later changes a pair's outcome.
Collisions at router outputs are simulated, so a delayed copy A whose tail
meets copy B's head at the eject output is found (``bad_rule13.txt``), and so
is any message that a misroute sends across the other copy's route. A fault
that starts in the middle of a message, and a fault off both routes, are not
checked, as the rule asks. ``replica.txt`` needs 500 one-cycle runs, which
take about 0.1 s of processor time in ``make model-test`` (it prints the
figure), so a load at the start of a top-level test stays short. An image
without ``mark`` lines runs none.

Parse errors include an unknown keyword, a field out of its range (tile 0 to
15, data port 0 to 15, words 1 to 8, instant below 2^20, mask and match 0 to
255), a missing ``cycle`` line, a missing mode 0, a branch target that is not
in the image, a chain whose last entry is not ``mask 0, match 0``, and a BE
route from a tile to itself.

Replicated messages
-------------------

In a mode, a ``mark <tile> tx <port>`` line marks a TX buffer of the tile and
``mark <tile> rx <port>`` an RX buffer. The ``tx`` lines of a marked TX buffer
pair up in the order of the tile's TX list, so the first is copy A and the
next copy B, with its own route and instant. ``ppn_model_msg`` gives each
copy its partner's index and which of the two is delivered first without a
fault.

The fault simulation sends each copy with its own head and matches each copy's
expectation only by an arrival with the same ``copy`` bit. An unpaired
expectation takes an arrival whatever its ``copy`` bit. Both copies are
classified, recorded with their own routes and charged by diagnosis like any
other message. A data message (port 0 to 15) that ends with a good CRC and
the tile's own destination is published into its RX buffer as follows.

======================================  ======================================================
case                                    publication
======================================  ======================================================
monitor checks nothing                  published, ``paired`` clear
unpaired expectation or none            published when classified good or delay
copy of a pair                          published when classified good and the other copy of
                                        its pair has not been published, ``paired`` set
======================================  ======================================================

So the first good copy is published, a delayed copy never is, and a pair with
both copies failed publishes nothing. Each pair is judged on its own, so two
pairs of one buffer in a cycle are published twice. SINGLE_COPY adds one for
a pair whose later result is decided with exactly one of its two copies
classified good, that is, whose message was published from that copy alone.
Both copies good publish one copy too, but that is not counted. A copy
removed with ``ppn_model_stim_drop`` takes its partner with it, because both
have the same source and port.

Replicated image
----------------

``ppn_model gen-replica`` writes ``replica.txt`` for the top-level tests of
replication. It has a cycle of 352 ticks, the eval tick at 240 and every
branch instant at 320, and two modes:

=====  ========================================================================
mode   contents
=====  ========================================================================
0      a pair from TX buffer 6 of every tile ``s`` to tile ``(s + 5) mod 16``,
       a second such pair from tile 3, and a pair from buffer 7 of tile 0 to
       tile 15 over EEESSS and SSSEEE (seven routers and ten flits each, copy
       B fired eleven ticks after copy A, delivered on ticks 30 and 41), then
       reports, decisions, syncs and two rounds of data. Context bit 4
       selects mode 1.
1      link 0>1 (id 32) is kept clear. Tile 0 sends both buffers once, and
       buffer 6 of tile 5 and buffer 7 of tile 15 are unmarked. Syncs and data
       as in mode 0, no reports or decisions, and the chain stays in mode 1.
=====  ========================================================================

Mode 1 has no reports, because with link 0>1 gone both report copies of tile
0 leave by link 0>4, which rule 6 refuses. Every copy keeps an idle tick
before and after its flits on each router output it uses, and copy B follows
copy A with no other TX entry of the tile between them. The pairs are placed
first and alone, and every other message is fired after the last pair has
been delivered, so a message diverted by a fault cannot meet a copy. The
generator checks each new pair by rule 13 at the resources of its own routes,
end routers included, on the pairs placed so far, and takes the next free
instant when a fault loses a pair. It then loads the whole image and, should
rule 13 still refuse it, places the refused pair again from a later instant.

Fault sweep image
-----------------

``ppn_model gen-sweep`` writes ``sweep.txt``, the image of the top-level
fault sweep. It has one mode and a cycle of 268 ticks, with the eval tick at
162 and the branch instant at 236. Each cycle carries these messages:

==============  =====  =========================================================
message         count  sources and routes
==============  =====  =========================================================
per-cycle sync  15     time master to every other tile, XY
report copy     30     every tile to both attachments, except an attachment's
                       copy to itself, which is taken internally
decision copy   30     both attachments to every other tile
probe           240    one for every ordered pair of tiles, XY
==============  =====  =========================================================

The two report copies of a tile, and the two decision copies to a tile, take
the shortest pair of routes that shares no link and no router except the end
tile's own (source rule 6). Reports are placed first, shortest route first,
then the decisions after the eval tick, longest route first, and then the
syncs and probes in the slots left. Each message takes the earliest instant
that keeps every rule. The two decision copies to a tile also keep an idle
tick between them on the tile's eject output, so that a fault on one or two
flits of that output cannot take both.

The cycle length is set by the attachments' ejection. Fifteen ten-flit
reports need 150 ticks of tile 5's local output, so the last report cannot be
delivered before tick 160. Fifteen four-flit decisions then need 60 ticks of
each attachment's injection, and the last one arrives at best 13 ticks after
it is fired. The rules would therefore allow an eval tick of 161, a branch
instant of 232 and a cycle of 264 ticks. The generator adds one tick after the
last report delivery and one after the last decision delivery, so that a copy
delayed by one tick is still taken, and the idle tick between decision copies
costs two more. It also keeps every delivery within 90 ticks of the eval
tick, so the last flit of a cycle has left the mesh before a fence is
registered (eval tick plus 97) and a fence never cuts a message in flight. A
run of ten cycles is 2,680 NoC cycles.

Every one of the 80 resources lies on a probe path in every cycle, and no two
resources lie on the same set of probe paths, so the probe set leaves no pair
of resources that cannot be told apart. The sets nest in 120 pairs. Each
tile's set lies inside its router's (16 pairs), each link's inside the sets of
both its end routers (96), and the eight horizontal links that leave an edge
column toward the middle (0>1, 3>2, 4>5, 7>6, 8>9, 11>10, 12>13 and 15>14)
carry only their sending tile's traffic on XY routes, so each lies inside
that tile's set (8). Diagnosis separates a nested pair by its count of failed
paths, which differs by at least three probes per cycle (15 against 12 for a
tile and its edge link), more than the default DIAG_MARGIN of 2.

Mode image
----------

``ppn_model gen-modes`` writes ``modes.txt``, the image of the top-level
agreement, mode-switch and detour tests. It has seven modes in a cycle of
320 ticks, the eval tick at 162 and every branch instant at 276, which is the
limit of source rule 4 for the seven-entry chain that every mode shares.
Every mode has the fifteen syncs (fourteen in mode 5), the 30 report and 30
decision copies over disjoint routes, and data messages. Mode 0 also has a
probe between every ordered pair of tiles, 240 in all. The chain tests the
context bits in this order:

========  ============  ========================================================
bits      event         next mode
========  ============  ========================================================
4         fault         4, which keeps every message off link 1>2 (id 34)
5         fault         5, which keeps every message off router 6, except the
                        report copies from tile 6 and the decision copies to it
6         fault         6, for the spare link 13>14 (id 52), which no message of
                        any mode uses, so that fencing it by hand only raises
                        its fault event
1 and 0   power, slack  3 for both, 1 for slack alone, 2 for power alone, 0 for
                        neither
========  ============  ========================================================

Data rounds differ from mode to mode, so a message sent under the wrong mode
reaches a buffer or tick that the right mode does not have. Data, sync and
probe routes are XY unless a resource that the mode keeps off is on them, and
then they take the shortest path that avoids it. A permanent drop on link 1>2
from tick 0 of cycle 2 is named in cycle 3 and, with fault event code 0x10,
selects mode 4 from cycle 5. A drop on router 6 silences tile 6, so it is
named in cycle 5 and, with code 0x20, selects mode 5 from cycle 7.

Fault kinds
-----------

A fault has a kind, a site (a resource id), a start (cycle and tick) and a
duration, which is either permanent from the start or one flit. A one-flit
fault acts on the start tick alone, except a delay, which holds the flit of
its start tick for one tick and so acts on the start tick and the next.
The testbench applies the same fault by force and release on the nets below,
and the model applies it to the same nets on the same ticks.

============  ==========  ==========================================================
site          kinds       nets
============  ==========  ==========================================================
tile ``t``    all         the NI's output flit before the guardian
                          (``gen_tile[t].u_tile.ni_flit``)
link          all         ``router_out_flit[t][p]`` of the sending router ``t`` on
                          port ``p``
router ``r``  drop,       ``router_out_flit[r][p]`` on all five ports, the local
              corrupt,    eject output included
              delay
router ``r``  misroute    every link into ``r`` (``router_out_flit[n][p]`` of each
                          neighbour ``n`` on its port facing ``r``) and ``ni_flit``
                          of tile ``r``
============  ==========  ==========================================================

============  ==================================================================
kind          effect on a net on an active tick
============  ==================================================================
drop          ``valid`` is low
corrupt       data bit 0 is inverted in every valid flit that is not a head
delay         the net carries the value its driver gave it on the previous tick
misroute      data bit 0 is inverted in every valid head flit, which is bit 0 of
              the route code read next: straight and left swap, right and eject
              swap, and at an NI output north and east, south and west
============  ==================================================================

A permanent delay shifts every flit by one tick and repeats the flit of the
tick before its start, so the sweep starts its faults on tick 0, when the
mesh is empty. A one-flit delay repeats the flit of the tick before its
start, moves the start tick's flit one tick later and loses the flit after
it. The value to force for a delay must be taken on the driver's side of the
net, because the forced net no longer shows it.

A router misroute acts on the router's inputs, unlike the other kinds, which
act on its outputs. The route field on the eject output is already zero and
is read by nothing, so a misroute on the outputs spares every message that
ends at the router, and its tile's report shows the router on good paths. At
the attachments, whose own report is always taken internally, the router
could then never be charged. On the inputs, every message through the router
is misrouted.

Fault simulation
----------------

``ppn_model_sim_run`` simulates the loaded image tick by tick from tick 0 of
cycle 0, with the fault, the events, the lost copies and the firmware writes
set beforehand. Cycle lengths do not change during a run (one bank). The
firmware writes that are modelled are FENCE_SET, FENCE_CLEAR, GUARD_CLEAR and
RESYNC, each given by the tick on which its APB write completes. A fence
request reaches recovery one tick later and the fence vector changes on the
tick after that, and a GUARD_CLEAR clears the cut-off three ticks after the
write. A RESYNC reaches its tile three ticks after the write, and the tile
then takes the next per-cycle sync from the time master that it publishes.
The model keeps the offset of each tile's time from the master's and the
syncs that its resyncs took. It does not move a tile's schedule by that
offset, so a run in which a tile takes a wrong time is not modelled past
that point.

A TX message can be turned into a sync-kind message with
``ppn_model_sim_foreign``. In the cycle and on the instant given, the tile's
message leaves with port 16, kind 1, the start-up bit as given and the two
payload words given, and its CRC is computed over that content. A sync-kind
arrival whose source is not the time master claims no expectation, so it is an
unexpected misroute with its own source, and the time base never takes or
checks it. The expectation of the message it replaced ends as an omission.
Every tile of the fault simulation runs from cycle 0, so no tile is armed for
a start-up sync and a start-up sync is never taken.

=================  ===========================================================
block              behaviour
=================  ===========================================================
NI injector        Fires each TX entry of the tile's mode on its instant unless
                   its TT is stopped. The flits leave on ticks ``i + 1`` to
                   ``i + F``. A data message carries the words set by
                   ``ppn_model_sim_tx_word`` (zero by default), a sync and a
                   probe the epoch plus the global tick, and a sync's word 1 the
                   cycle and tick.
guardian           One tick of delay and the windows of the tile's mode as in
                   Injection guardian. A tile is cut off on its first
                   violation in the second of two consecutive violation cycles
                   (GUARD_LIMIT 2) and by a fence of the tile or its router.
router             As in Router, with two ticks, the turn table, the lower
                   input port winning, the loser dropped to its tail, a missing
                   flit closing a packet with a poisoned tail of lowest
                   priority, route errors dropped, and fenced ports that sink
                   or ignore flits.
ejector            The checks of Network interface. A message ends four ticks
                   after its tail. An open message is also ended, as truncated,
                   by a poisoned tail, by a tick without a flit or by a new
                   head, four ticks after that tick.
time base          A tile other than the master with a late sync from the
                   master (sync mismatch) and no good arrival other than a sync
                   in a cycle is fail-silent from the next cycle to the end of
                   the run. A sync from any other source is ignored.
=================  ===========================================================

The monitor follows the table of the interface specification, section Monitor
and fault classes. Where the specification leaves a choice open, the model
takes the rules of the monitor's unit testbench (``tb_mon``), so that the
design can be compared with it:

1. An expectation's head tick is its instant less ``words + 5``, the tick on
   which its head leaves the destination router. A head arriving at the
   ejector takes the first expectation in RX list order that is not yet taken
   and has its source and port, if the head names this tile as destination
   and is within 4 ticks of that expectation's head tick. An expectation of
   a copy of a pair also needs the head's ``copy`` bit to be its own. The
   mode tag plays no part in this.
2. When the message ends, an arrival that took no expectation is a misroute
   with route zero and the source of its head. One that took an expectation is
   a corruption if ``crc_ok`` is low, else a misroute if the mode tag is
   wrong, else a delay if it ends on a tick other than the instant or carries
   another sequence number, else good. These results carry the expectation's
   route.
3. A tile decides one result per tick. An arrival's result is decided two
   ticks after its end. Every other tick decides an omission for the first
   expectation in list order that no head took, that is not yet decided and
   whose instant less ``words`` has been reached.
4. Results are recorded in the order decided, and a report keeps the first
   twelve. Results of a cycle decided after the boundary still belong to it,
   but a report built before they are decided does not carry them.
5. A stopped tile checks nothing. A cut-off or fail-silent tile keeps
   checking, and an attachment's own report is still taken internally.

Reports, the manager and the diagnosis follow the interface of these units:

* A report is built on the tile's cut-off tick, the instant of its first
  report entry in the cycle, from the previous cycle's results and the event
  levels on that tick. A stopped tile sends none. The first report of a tile
  that rejoins has the stopped bit set, no record and an empty good-path
  vector, because its monitor checked nothing in the stopped cycle.
* Intake takes the first copy of each tile before the eval tick, an
  attachment's own copy on its cut-off tick and network copies on their
  publish tick. Copies reach the manager on A's port (A's network copies and
  tile 5's own report) and on B's port, and on one tick A's port is taken
  first. On one port, an internal copy comes before a network copy of the same
  tick.
* On the first decision slot of the network's mode the manager latches the
  context (event bits of the reports taken, OR the fault field) and hands both
  attachments their internal copy. The fault field is the OR of the codes set
  by ``ppn_model_sim_fault_code`` (zero by default) of the fences applied.
* The charged vector of an evaluation holds every resource whose count is
  above zero, as in the diagnosis unit testbench. A resource vouched for by a
  stopped report is still charged, and a held evaluation charges nothing.
* Diagnosis keeps, for each source tile, the set of resources its records
  charged since the last applied evaluation, and a flag for each tile whose
  report with the stopped bit was taken. A tile whose report was not taken at
  the last applied evaluation, or at a held evaluation since, is a candidate,
  and a second count takes the records of candidates only. At an applied
  evaluation, when every candidate with a nonempty set is flagged, the second
  count is subtracted from the first and the flagged candidates vouch for
  nothing. Every other flagged tile, or every flagged tile when nothing is
  subtracted, makes the resources in its set good. An evaluation is held when
  a tile whose report was not taken in the cycle has a nonempty set and no
  flag. At most two in a row are held. A held evaluation adds the tiles not
  taken to the candidates and clears the taken flags of the cycle.
* A FENCE_CLEAR of a fenced resource zeroes its suspicion and masks it for
  two cycle boundaries. Records over a masked resource are dropped, and it is
  neither updated nor ranked. A FENCE_CLEAR of a resource that is not fenced
  does nothing.
* The fault log is kept without limit: the named class for an applied name,
  6 for a refused name or manual fence, 7 for an applied manual fence, and
  5 for each member of a group whose member set differs from the last group
  logged. The cycle of an entry is the cycle of the tick on which recovery
  acts (eval tick plus 97 for a result).
* A resource named at the evaluation is fenced 97 ticks after the eval tick,
  unless the fence would leave no working attachment (the tile or router of
  the other attachment already fenced). A named resource's class is that of
  the latest record that added to its count.
* A decision copy is kept when it is published (good CRC, own destination,
  port 19, kind 4) before the branch instant of the tile's mode, or, at a
  stopped tile, of the copy's mode. At the end of the cycle copies for another
  cycle are dropped. A tile with no copy left, with copies that differ, or
  (running) with a copy of another mode stops for the next cycle. Otherwise it
  runs the next cycle in the mode that the copy's mode chain gives with the
  copy's context, which is how a stopped tile rejoins. The mode of a stopped
  tile is not predicted.
* A mode without decision lines has no agreement, and every running tile
  takes its chain with context zero.

The first detection is the first cycle with a failure result at any tile, and
the localization the first evaluation that names a resource or gives a group.

Mode sequence
-------------

``ppn_model_mode_run`` gives the mode of every cycle at the message level.
Every report arrives, and a decision copy is lost only if listed with
``ppn_model_stim_loss``. An event write (tile, value, cycle, tick) sets the
tile's EVENTS from that tick on, and the level on a tick is the latest write
at or before it, so a write on the cut-off tick itself counts in that cycle
and one on a branch instant counts in the next cycle's decision. The context
of a cycle is the OR of the levels of the running tiles on their cut-off
ticks, and the next mode is the chain of the network's mode with that
context. A tile that loses both copies stops for one cycle and rejoins in the
network's mode. A decision copy removed with ``ppn_model_stim_drop`` counts
as lost here too. The same stimulus drives ``ppn_model_sim_run``, which
computes the same modes with the messages simulated.

Predicted fault sweep
---------------------

``make model-sweep`` runs every kind at every resource of ``sweep.txt``,
permanent from tick 0 of cycle 2, for twelve cycles, and prints one line per
fault and this summary. The counts are the model's prediction and say nothing
of the design, which ``fault_sweep`` measures.

==========  ======  ==================  =============  =============  =========
kind        faults  detected in cycle   named exactly  named exactly  groups or
                    of the fault        in cycle 3     in cycle 5     misses
==========  ======  ==================  =============  =============  =========
drop        80      80                  48             32             0
corrupt     80      80                  48             32             0
delay       80      80                  48             32             0
misroute    80      80                  45             35             0
==========  ======  ==================  =============  =============  =========

Every fault is detected in the cycle it starts. Most are named at the
evaluation of the next cycle, whose reports carry the failures. A fault that
takes both report copies of a tile that is not an attachment (on the tile or
its router, and a misroute at routers 5 and 10 as well) leaves that tile
silent while the omissions of its messages are counted, so evaluations 3 and
4 are held and the fault is named in cycle 5 from the counts of three
cycles. The named class is omission for drops and misroutes and corruption
for corruptions. A delay is named as delay at 62 sites and as corruption at
18, which are eleven tiles, where the guardian cuts the last message of a
window, and seven links, where a shifted flit truncates the next packet.

``make model-transients`` starts a one-flit fault of every kind at every
resource on every seventh tick of cycle 2 (ticks 1 to 267, 12,480 runs of
eight cycles, about four minutes on one core). None names, fences, stops or
cuts off anything. 2,981 are detected, and the others hit no flit. The idle
tick between the two decision copies to a tile matters here. With the copies
adjacent on the eject output, a one-flit delay on the tile's router can take
both, and the tile then stops and is fenced as described below.

Known behaviour
---------------

A tile that loses both decision copies sends nothing in the next cycle, and
every path from it fails. The report it sends when it rejoins has the stopped
bit set and vouches for those paths, and while it stays stopped the
evaluations that count its omissions are held, so a healthy tile stopped for
up to three cycles in a row is never charged. A stop of four cycles or more
lets the third held evaluation apply, and the tile is then charged like a
dead one.

A misrouted message keeps its head's destination, so at the tile it reaches
it takes no expectation, even one with its source and port whose head window
holds it. It is recorded as a misroute with route zero, which charges no
path, and the expectation for it at its destination ends as an omission.

The model gives the publications into RX buffers but not their words or the
TX buffer hold of a pair, because every data message carries the words set
by ``ppn_model_sim_tx_word``. Syncs, reports and decisions reach their sinks
on a good CRC and the tile's own destination, whatever their class.

DPI interface
-------------

The testbench imports these functions. A function asked about an image that
was refused returns zero (``ppn_model_msg`` and ``ppn_model_next_mode``
return -1). The SystemVerilog import must not name an argument ``context``,
which is a keyword there.

=================================================  =========================================
function                                           result
=================================================  =========================================
``int ppn_model_load(string path)``                0 accepted, 1 to 13 the rule broken, -1 parse error
``string ppn_model_error()``                       reason of the last refusal
``int ppn_model_cycle_len()``                      cycle length in ticks
``int ppn_model_entry_count(int tile)``            entries 0 to count - 1 are written by load_image
``int ppn_model_entry_word(tile, addr, word)``     entry bits 31:0, 63:32 or 69:64
``int ppn_model_window_count(int tile)``           windows in the bank
``int ppn_model_window(int tile, int idx)``        32-bit window word
``int ppn_model_guard_root(int tile, int mode)``   first window of the mode
``int ppn_model_be_route(int src, int dst)``       26-bit route, zero for ``src == dst``
``int ppn_model_route_ok(src, dst, route)``        1 if a BE_ROUTE write is legal
``int ppn_model_msg_count(int mode)``              messages of the mode, text order
``int ppn_model_msg(mode, idx, field)``            0 src, 1 dst, 2 port, 3 words, 4 instant,
                                                   5 delivery tick, 6 hops, 7 kind, 8 routers,
                                                   9 paired, 10 copy (0 A, 1 B), 11 partner's
                                                   index (-1 unpaired), 12 first (1 when this
                                                   copy is delivered first without a fault, or
                                                   unpaired)
``longint ppn_model_head(mode, idx, cycle)``       head word as sent in that cycle
``int ppn_model_pairs(int mode, int tile, side)``  ``tx_pairs`` (side 0) or ``rx_pairs`` (1) of
                                                   the mode, -1 out of range
``ppn_model_crc_reset``, ``_crc_word``,            zlib ``crc32`` of the words fed since reset
``_crc_final``
``int ppn_model_next_mode(int mode, int ctx)``     target of the branch chain
``int ppn_model_latency(int routers, int flits)``  ``3 + 2 R + (F - 1) + 3``
=================================================  =========================================

The fault simulation and the mode sequence add these. Cycles are counted from
cycle 0 of the run, and a run keeps at most 256 cycles.
Resource ids, result codes and record words are those of the interface.

=========================================================  ==============================================
function                                                   result
=========================================================  ==============================================
``int ppn_model_eval_tick()``                              eval tick of the image, -1 without one
``int ppn_model_branch_instant(int mode)``                 branch instant of the mode
``void ppn_model_stim_clear()``                            clears events and lost copies
``int ppn_model_stim_event(tile, value, cycle, tick)``     EVENTS of the tile is ``value`` from that tick
``int ppn_model_stim_loss(tile, cycle, side)``             the copy from A (side 0) or B (1) to the tile
                                                           is removed at its eject output in that cycle
``int ppn_model_stim_drop(tile, cycle, src, port)``        the message of that source and port to the
                                                           tile is removed at its eject output
``int ppn_model_mode_run(int cycles)``                     0 done, -1 no image or bad count
``int ppn_model_mode_of(int cycle)``                       network's mode
``int ppn_model_mode_context(int cycle)``                  context latched in the cycle
``int ppn_model_mode_tile(int cycle, int tile)``           tile's mode, -1 while stopped
``void ppn_model_sim_clear()``                             no fault, epoch 0, data words 0, defaults 1, 1,
                                                           4, 2 for the diagnosis, fault codes 0
``int ppn_model_sim_fault(kind, site, cycle, tick, p)``    kind 0 none, 1 drop, 2 corrupt, 3 delay,
                                                           4 misroute, ``p`` 0 for the start tick alone
``int ppn_model_sim_fault_end(int cycle, int tick)``       a permanent fault acts on no tick from this
                                                           one on, and ``ppn_model_sim_fault`` clears it
``void ppn_model_sim_epoch(longint epoch)``                epoch of cycle 0 (probe and sync payloads)
``int ppn_model_sim_action(action, target, cycle, tick)``  firmware write completing on that tick: 0
                                                           FENCE_CLEAR, 1 FENCE_SET of a resource, 2
                                                           GUARD_CLEAR, 3 RESYNC of a tile
``int ppn_model_sim_foreign(t, c, i, w0, w1, s)``          the message of tile ``t`` on instant ``i`` of
                                                           cycle ``c`` leaves as a sync with words ``w0``
                                                           and ``w1`` and start-up bit ``s``, and it
                                                           must have two words or more
``int ppn_model_sim_time(int tile, int field)``            after the run: 0 offset of the tile's time
                                                           from the master's, 1 syncs taken on resyncs,
                                                           2 source of the last one (-1 none)
``int ppn_model_sim_tx_word(tile, port, word, longint)``   word of a TX buffer
``int ppn_model_sim_diag_config(w, decay, thr, margin)``   DIAG_WEIGHT, DIAG_DECAY, DIAG_THRESHOLD,
                                                           DIAG_MARGIN
``int ppn_model_sim_fault_code(int res, int code)``        fault event code of a resource
``int ppn_model_sim_run(int cycles)``                      0 done, -1 no image or bad count
``int ppn_model_sim_detect_cycle()``                       first cycle with a failure result, -1 none
``int ppn_model_sim_eval(int cycle, int field)``           evaluation of the cycle: 0 kind (0 none,
                                                           1 named, 2 group), 1 member count, 2 to 4 ids
                                                           (-1 unused), 5 named class, 6 fence (1
                                                           applied, 2 refused), 7 held
``int ppn_model_sim_results(cycle, tile, result)``         results of each code decided in the cycle
``int ppn_model_sim_record_count(cycle, tile)``            records, 0 to 12
``int ppn_model_sim_report_taken(cycle, tile)``            0 none, 1 A's copy, 2 B's copy, 3 internal
``int ppn_model_sim_tile(cycle, tile, field)``             0 mode (-1 stopped), 1 TT stopped, 2 cut off
                                                           at the cycle's end, 3 fail-silent
``int ppn_model_sim_mode(int cycle)``                      network's mode
``int ppn_model_sim_context(int cycle)``                   context latched in the cycle
``int ppn_model_sim_suspicion(int cycle, int res)``        suspicion at the end of the cycle
``int ppn_model_sim_fenced(int cycle, int res)``           fenced at the end of the cycle
``int ppn_model_sim_log_count()``                          fault log entries of the run
``int ppn_model_sim_log(int idx, int field)``              entry ``idx``: 0 class, 1 resource, 2 cycle
``int ppn_model_sim_publish(cycle, tile, port, field)``    data messages published into RX buffer ``port``
                                                           in the cycle: 0 count, 1 to 3 tick, copy and
                                                           paired of the first, 4 to 6 of the second
                                                           (-1 where absent)
``int ppn_model_sim_single_copy(int tile)``                SINGLE_COPY of the tile over the run
=========================================================  ==============================================

The self-test and the command-line tool also call these, which the testbench
does not import.

=========================================================  ==============================================
function                                                   result
=========================================================  ==============================================
``int ppn_model_sim_local_cycle()``                        first cycle with a name or group, -1 none
``int ppn_model_sim_record(cycle, tile, idx)``             30-bit record ``idx`` of the cycle's results
``int ppn_model_sim_overflow(cycle, tile)``                failures beyond twelve, at most 255
``longint ppn_model_sim_report(cycle, tile, word)``        word of the report sent in the cycle
``int ppn_model_sim_report_copy(cycle, tile, side)``       copy to A or B: -1 not sent, 0 lost, 1 published
                                                           before the eval tick, 2 on or after it
``int ppn_model_sim_decision_copy(cycle, tile, side)``     -1 not sent, 0 lost or late, 1 kept
``int ppn_model_sim_counter(int which)``                   whole run: 0 TT collisions, 1 route errors
``void ppn_model_diag_reset(w, decay, thr, margin)``       clears a stand-alone diagnosis
``void ppn_model_diag_word(int idx, longint value)``       stages report word ``idx``
``int ppn_model_diag_take(int src)``                       takes the staged report from ``src``, 0 when
                                                           that tile was already taken in this cycle
``int ppn_model_diag_fence(int res, int fenced)``          sets or clears a fence, leaving the suspicion
``int ppn_model_diag_clear(int res)``                      FENCE_CLEAR: 1 when a fence was lifted
``void ppn_model_diag_boundary()``                         a cycle boundary, which ages the masks
``int ppn_model_diag_evaluate()``                          evaluates and returns the kind
``int ppn_model_diag_held()``                              1 when the last evaluation was held
``int ppn_model_diag_out(int field)``                      fields 0 to 5 of the last evaluation
``int ppn_model_diag_suspicion(int res)``,                 suspicion and charge of a resource
``ppn_model_diag_charged``
=========================================================  ==============================================

Command-line tool
-----------------

==================================================  ======================================
command                                             result
==================================================  ======================================
``ppn_model check FILE``                            exit 0 accepted, 1 refused with the rule
``ppn_model list FILE``                             every message with latency, delivery tick and copy
``ppn_model sweep FILE [CYCLES]``                   every permanent fault from cycle 2, one line
                                                    each and a summary (12 cycles by default)
``ppn_model fault FILE KIND SITE [C [T [once]]]``   a cycle-by-cycle trace of one fault from cycle
                                                    ``C`` (2) tick ``T`` (0), ``none`` for no fault
``ppn_model transients FILE STEP``                  one-flit faults on every ``STEP``-th tick of cycle
                                                    2, exit 1 if one has an effect beyond detection
``ppn_model gen-dense``                             ``dense.txt``
``ppn_model gen-detour``                            ``detour12.txt``
``ppn_model gen-sweep``                             ``sweep.txt``
``ppn_model gen-modes``                             ``modes.txt``
``ppn_model gen-eight``                             ``eight.txt``
``ppn_model gen-replica``                           ``replica.txt``
``ppn_model gen-agree [VARIANT]``                   ``agree.txt``, or a refused variant of it
                                                    (table below)
``ppn_model gen-windows``                           ``bad_windows.txt``
``ppn_model gen-entries COUNT``                     ``bad_rule8.txt`` (1016), ``entries_limit.txt`` (1015)
==================================================  ======================================

Each variant of ``gen-agree`` breaks one part of rule 5 or 6 in an otherwise
legal schedule.

=======================  ==========================  ==================================================
variant                  case                        change
=======================  ==========================  ==================================================
``late-eval``            ``bad_rule5.txt``           the eval tick equals the last report's delivery
``eval-after-decision``  ``bad_rule5_eval.txt``      the eval tick equals a mode's first decision
``missing-decision``     ``bad_rule5_missing.txt``   tile 3 gets no decision copy from attachment B
``shared-route``         ``bad_rule6.txt``           both report copies of tile 0 take the XY route
``shared-decision``      ``bad_rule6_decision.txt``  both decision copies to tile 1 take the XY route
=======================  ==========================  ==================================================

The generators place messages greedily at the earliest instant that keeps
every rule, using their own router-output occupancy table. ``dense.txt`` has
a 256-tick cycle in which every tile sends and receives six data messages of
one to eight words, the time master sends a sync to every tile and an
eight-word message to tile 15 over seven routers. ``detour12.txt`` carries a
twelve-hop message from tile 0 to tile 15, the fifteen syncs and a twelve-hop
west-first BE route from tile 15 to tile 7. ``agree.txt`` has two modes, each
with a report copy from every tile to both attachments and a decision copy to
every tile over disjoint routes, the syncs and data, and a chain that selects
mode 1 while context bit 0 is set. ``eight.txt`` is laid out like
``modes.txt`` without its detours and probes and has eight modes, each with
its own data rounds. Its chain moves the network up one mode per decision
while context bit 0 is set, up to mode 7, and back to mode 0 on a decision
without it.

Self-test
---------

``make model-test`` builds ``build/model/test_model`` and runs it on
``dv/tests/cases``. It loads every case and compares the exact rule and
reason, checks that each generated case matches its generator, checks the
CRC against a bitwise CRC-32 written independently of zlib (with the check
value of ``123456789``), the latency examples, BE route verdicts and the
entry words of ``good_basic.txt`` worked out by hand. For every accepted case
it decodes the image back into lists and checks them against the message
list, with each RX pair linked copy A then copy B at its earlier tick, and it
checks that the windows cover exactly the ticks of the tile's
flits. ``make model-cases`` rewrites the generated cases.

The fault, mode and diagnosis tests compute their expected values in the
test, from the image and the rules, with a path walker and a record packer of
their own:

* ``sweep.txt``: the cycle, eval tick and branch instant, the message counts,
  one XY probe per ordered pair, the one-tick slack of every copy, the idle
  tick between the decision copies to a tile, the quiet end of the cycle, and
  the coverage and separation of the probe paths. A run without fault has
  every message good, every report taken and every copy kept, and each report
  carries the previous cycle's good paths.
* ``fault_small.txt`` (hand-written): two one-word messages, A from tile 4 to
  6 east-east on instant 2 and B from 1 to 6 south-east on instant 5, whose
  flits leave router 5 east on ticks 8 to 10 and 11 to 13. Sixteen faults have
  their records worked out by hand, among them a link delay that makes A's
  tail lose to B's head at router 5, a tile delay that the guardian cuts and
  then cuts off, misroutes that eject at tiles 1 and 9 or leave the mesh, and
  a one-flit drop that truncates A. Collision and route error counts are
  checked too.
* On ``sweep.txt``: a drop on router 5 gives tile 5 one omission a tick in the
  order of rule 3 above, with the overflow count, its next report carries
  them, and router 5 is named and fenced in cycle 3. Both decision copies lost
  to tile 7 stop it for one cycle. One-flit faults of every kind and site at
  three ticks name, stop and cut off nothing. Every permanent fault is run
  against the targets of the requirements (at least 99 % detected within two
  cycles, at least 90 % named exactly within eight and the rest in groups of
  at most three). A tile that loses both decision copies for one, two and
  three cycles in a row is stopped for as many cycles, the evaluations that
  count its omissions while it is silent are held, its first report after the
  stop has the stopped bit, and nothing is charged, named or fenced. A drop on
  tile 3 holds evaluations 3 and 4 and is named in cycle 5. A manual fence of
  link 4>5 set and cleared on quiet ticks leaves one manual log entry and no
  charge, and with the link dead the cleared fence is named again at the first
  evaluation after the mask.
* ``agree.txt``: eight event and loss patterns with their modes worked out by
  hand (an event on the cut-off tick and one tick after it, an event on a
  branch instant, one and both copies lost, a stopped tile's events, a rejoin
  after a switch), each also run through the flit-level simulation, which must
  give the same modes, contexts and stops.
* ``modes.txt``: the chain target of every context in every mode, the branch
  instant, the message counts, that no route of any mode crosses the spare
  link and that the detour modes keep off their resource, four event patterns
  of the mode sequence (an event on the cut-off tick, one tick after it and on
  the branch instant among them), and the two detours of the flit-level
  simulation: named as an omission, fenced and logged (link 1>2 in cycle 3,
  router 6 in cycle 5 after two held evaluations while tile 6 is silent),
  every running tile in the detour mode from the second cycle after the name,
  and from then on no failure result except the two lost report copies of
  the fenced router's tile.
* Replicated messages: every refusal of rules 11 to 13 with its reason, among
  them ``bad_rule13.txt``, whose back-to-back copies a delay at router 1
  loses, and ``replica_gap.txt``, the same copies one idle tick apart, which
  is accepted. ``replica_corner.txt`` runs tile 0's pair in mode 0 and the
  message unpaired in the mode that keeps off link 0>1, and
  ``bad_rule12_corner.txt`` is refused for pairing it there. On
  ``replica_latency.txt`` the test checks the copy fields, the head's copy
  bit and the header marking, and predicts the publications by the latency
  formula: fault-free the first copy on its own tick and both copies good, a
  drop on link 0>1 gives copy B 40 ticks after copy A's instant against 29
  with copy A's omission on its own route and one SINGLE_COPY per cycle, a
  drop on link 0>4 leaves copy A, two pairs of one buffer in a cycle are both
  published, and a copy B that has the shorter route is published first. On
  ``replica_gap.txt`` a delay at router 1 publishes copy B while copy A is
  classified delay, and a drop at the source tile publishes nothing. On
  ``replica.txt`` every tile is marked, the long pair is eleven ticks apart
  and delivered 40 ticks after copy A's instant, and a fault-free run
  publishes each of the seventeen pairs of buffer 6 once.
* The diagnosis on reports packed in the test: rise and decay, the group of
  three lowest ids, exoneration by good paths, naming with its class and the
  clearing of the others, a second copy ignored, fences, route zero, and
  saturation at 255. The stopped bit vouches for its source's charged path
  before and after the records, and not for another source. A silent source
  holds two evaluations and the third applies three cycles of counts, a
  stopped report after a held evaluation vouches for the carried charges, a
  silent tile without records holds nothing, and good flags of a held cycle
  carry over. A FENCE_CLEAR zeroes the suspicion, drops records over the
  resource until two boundaries have passed and then lets it be charged
  again, and a FENCE_CLEAR of an unfenced resource does nothing.
