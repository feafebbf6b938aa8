Diagnosis and recovery
======================

``ppn_diag`` and ``ppn_recover`` sit once in ``ppn_top``, next to the
agreement manager. ``ppn_diag`` takes the first copy of every tile's report in
a cycle from either manager attachment, counts per resource the failure
records whose path contains it, and at the evaluation tick updates the
suspicion counters and ranks them. It names one resource or reports an
ambiguity group exactly ``DiagEvalTicks`` (96) ticks after the evaluation
tick. ``ppn_recover`` fences a named resource one tick later, unless the fence
would cut off the last working manager attachment, keeps the fault field for
the manager's context and feeds the fault log.

=====================  ==============================================================
module                 contents
=====================  ==============================================================
``ppn_diag``           intake window, evaluation tick of the running bank, masks of
                       lifted fences
``ppn_diag_intake``    first-copy filter, event and good-vector intake
``ppn_diag_queue``     report queue, lane registers, hand-over of the counts
``ppn_diag_charge``    four path decoders, fence check
``ppn_diag_counters``  per-cycle counts, candidate counts, classes and per-source
                       vectors of 40 resources, twice (ids 0 to 39 and 40 to 79)
``ppn_diag_eval``      evaluation requests, candidate vector, suspicion counters, update
                       walk, ranking, result queue, readout
``ppn_recover``        fence vector, refusal rule, fault field, log queue, status
``ppn_diag_pkg``       result types and sizes shared by both units and ``ppn_regs``
=====================  ==============================================================

Ports of ppn_diag
-----------------

=======================  ===  ============================================================
port                     dir  meaning
=======================  ===  ============================================================
``report_a_i``           in   report copy at attachment A (network or internal copy)
``report_b_i``           in   report copy at attachment B
``time_i``               in   time base of attachment A, or B's while A is fenced or only
                              B runs after a late start (uses ``running``, ``boundary``
                              and ``tick``)
``bank_i``               in   running bank, selects ``eval_tick0`` or ``eval_tick1``
``cfg_i``                in   ``ppn_mgr_cfg_t`` with weight, decay, threshold, margin and
                              the two evaluation ticks
``fence_i``              in   fence vector from ``ppn_recover``, a falling bit lifts a
                              fence
``fenced_i``             in   ``fenced_o`` of ``ppn_recover``, set on the tick after a name
                              that recovery applied
``named_o``              out  ``ppn_diag_name_t``, one-tick pulse with the resource and
                              its class (a ``ppn_result_e`` code)
``group_o``              out  ``ppn_diag_group_t``, one-tick pulse, count 2 or 3, ids in
                              rank order (``ids[0]`` first), unused ids zero
``report_events_o``      out  pulse on the tick after a report is taken, with its event
                              bits (two reports taken on one tick give one pulse with
                              both sets ORed)
``charged_o``            out  resources with a nonzero count in the evaluated cycle
``charged_valid_o``      out  pulse when ``charged_o`` is valid, once per applied
                              evaluation, when its counts are handed over (2 to 17 ticks
                              after the evaluation tick, later for the second of two close
                              ones)
``records_o``            out  records taken on the previous tick (sum of the record count
                              fields of the reports taken, 0 to 24)
``susp_addr_i``          in   suspicion readout address
``susp_o``               out  suspicion of ``susp_addr_i`` one tick earlier, zero for an
                              address above 79
=======================  ===  ============================================================

Intake
------

A copy is taken on its arrival tick when the time base is running, the tick is
below the evaluation tick of the running bank, and no copy of the same source
tile has been taken since the last boundary. On the boundary tick itself the
taken flags read as clear. When both attachments deliver on one tick, A's copy
is checked first, so a copy of the same tile at B on that tick is ignored. A
tile whose taken flag is clear on the evaluation tick is silent in that cycle.

A taken report's event bits and record count are output on the next tick, and
its good vector (words 1 and 2) is ORed into the cycle's good vector at once.
When its stopped bit (word 0 bit 20) is set, the source tile's bit is set in a
16-bit stopped vector, which is sampled and cleared with the good vector.
The report's twelve records are written into a four-entry queue together with
the fence vector of the take tick, with masked resources added (see Lifted
fences), and a tag naming the evaluation it belongs to. At the specified
spacing of ten ticks per attachment a report leaves the queue before the next
one arrives on its attachment. The spare entries take
an internal copy that arrives next to a network copy, and the next cycle's
first reports while the last ones before an evaluation are still being
counted. The queue fills only when internal copies land next to network
copies on both attachments just after an evaluation tick that follows reports
on its last ticks. A copy that finds no room is not taken, so a later copy of
that tile can still be.

Record counting
---------------

The queue head is read four records per tick, so a report takes three ticks,
and its entry is freed when the last four are read. The records are registered
and each record with a nonzero route goes through its own ``ppn_path_dec``
with its source and route ``{2'b11, route}``. The entry's fence vector travels
alongside. A path that contains a resource fenced on the report's take tick
is dropped when it leaves the decoder. On the next tick every resource adds
the number of remaining paths that contain it, saturating at 255, and records
the class of the highest-numbered of those records. Records therefore charge
in take order (A before B on one tick) and in index order within a report,
and a resource keeps the class of the last record that charged it across
cycles. A second count per resource adds only the paths of records whose
source is a candidate (see Held evaluations), against the candidate vector
set at the previous hand-over. Next to the counts, a vector
per source tile collects every resource that a record of that source charged,
and a flag per source tile is set when its vector is not empty. Both counts,
the 16 vectors of 80 bits and the flags are cleared together, on the tick
after an applied hand-over. Nothing is charged on that tick, and the next
hand-over waits for the update walk, so the late clear loses no record and
is not seen at the ports.

==================================================  ==========
step                                                tick
==================================================  ==========
report taken (arrival)                              ``T``
events, record count and good vector visible        ``T + 1``
first four records read from the queue              ``T + 1``
last four records read, queue entry free            ``T + 3``
paths of the last records out of the decoders       ``T + 6``
count of the last records visible                   ``T + 8``
==================================================  ==========

The figures hold for an empty queue.

Evaluation
----------

The evaluation tick is ``eval_tick1`` when ``bank_i`` is set and
``eval_tick0`` otherwise. On that tick the weight, decay, threshold, margin,
fence vector with the masked resources, good vector, stopped vector and silent
tiles are sampled into an evaluation request, together with the tick on which
its result is due, and the good and stopped vectors are cleared. Reports taken
from then on belong to the next evaluation. Their queue entries wait until
every record taken before the evaluation tick has been counted and the update
walk is free. Then the evaluation is either held or applied (see Held
evaluations). An applied evaluation hands over the counts and classes with the
request, the counts are cleared, ``charged_valid_o`` pulses and the waiting
entries are counted. At the hand-over the candidate counts are subtracted from
the counts when every candidate with a nonempty per-source vector is in the
stopped vector. Otherwise the counts are handed over unchanged. The resources
charged by every stopped source whose records were not subtracted are ORed
into the good vector, so a tile that reports a stopped cycle vouches for the
paths of its omitted messages however its report and the records are ordered.
``charged_o`` shows every resource with a nonzero count before the
subtraction.

Evaluations normally come a cycle (at least 64 ticks) apart. A bank switch
can move the evaluation tick from late in one cycle to early in the next, so
two requests can be pending at once. The second one is handed over when the
first one's walk has ended, and two results can wait for their output ticks.
A third evaluation comes at least a cycle after the second, because a bank
switch needs two cycles of notice.

The update walks the 80 resources four per tick (resources ``4k`` to
``4k + 3`` in row ``k``) in a pipeline of read, multiply and write-back. A
resource that is not fenced and not outside the configured mesh rises to
``min(255, s + weight * n)`` if its count ``n`` is nonzero and it is not on the
good vector, and otherwise decays to ``max(0, s - decay)``. A fenced resource
keeps its suspicion. Each lane keeps a running top three of its resources, and
the three lanes' lists are then inserted one entry per tick into lane 0's.
Entries are ordered by suspicion and then by the lower id, and fenced
resources are not entered.

With ``s1 >= s2 >= s3`` the ranked values, the top resource is named when
``s1 >= threshold`` and ``s1 - s2 >= margin`` (or it is the only unfenced
resource). Otherwise, when ``s1 >= threshold``, resources 1 and 2 form an
ambiguity group, joined by resource 3 when ``s1 - s3 < margin``. A named
resource's class is the class of the last record that charged it, plus one.
Naming clears the suspicion of every other resource that is not fenced.
A standing group is reported again at every evaluation.

==================================================  ================
step                                                ticks after ``S``
==================================================  ================
counts handed over (``S``)                          0
``charged_valid_o``                                 1
update walk, rows 0 to 19                           1 to 20
last write-back                                     22
lane ranks complete                                 23
merge of lanes 1 to 3                               24 to 32
decision                                            33
suspicion cleared around a name                     34
==================================================  ================

``S`` is one tick after the evaluation tick when no report is waiting, and at
most sixteen ticks after it with a full queue, so the decision is ready by the
49th tick. The second of two close evaluations is handed over at the latest
on the 51st tick after the first one's evaluation tick and decided by the
84th. A result is queued and driven on ``named_o`` or ``group_o`` on tick
``E + 96`` for an evaluation on tick ``E``, whatever the number of records.
The suspicion readout shows the new values from the write-back on, before the
result is output.

Held evaluations
----------------

A tile stopped for a missing decision sends its report of the stopped cycle,
with the stopped bit, only in its first running cycle. Until then the
omissions of its messages must not be judged. On the hand-over tick ``S`` an
evaluation is held when some tile of the configured mesh was silent on its
evaluation tick, has a nonempty per-source vector, and is not in the stopped
vector. The stopped vector and good vector used here are those of the
request ORed with the ones carried from held evaluations. The third
evaluation in a row is applied whatever the vectors show.

The candidate vector is loaded on ``S`` with the request's silent tiles of
the configured mesh when the evaluation is applied, and has them ORed in when
it is held. It therefore holds every tile that sent no report in a cycle
since the last applied evaluation, which includes a tile stopped for that
whole cycle. Its records in the following cycles are counted twice, in the
counts and in the candidate counts, so the subtraction at the hand-over takes
out the omissions of its stopped cycles and leaves the records of every other
source on the same paths.

A held evaluation does the following on tick ``S``:

* The request is taken off the queue. Its good and stopped vectors are kept
  for the next evaluation, and its settings, fence vector and due tick are
  dropped.
* The counts, candidate counts, classes, per-source vectors and flags are
  kept, so the records of the next evaluation add to them (saturating at
  255).
* No walk is started, so every suspicion stays unchanged and no result is
  queued. ``named_o`` and ``group_o`` stay low on tick ``E + 96``.
* ``charged_valid_o`` does not pulse and ``charged_o`` keeps its last value.

The next applied evaluation judges every cycle since the last applied one with
its own settings and fence vector, and outputs its result on its own tick
``E + 96``. Its ``charged_o`` shows every resource charged in those cycles,
so a per-resource counter fed from ``charged_valid_o`` counts the held cycles
once. The released update walk also lets the second of two close evaluations
be handed over as soon as its records are counted.

Lifted fences
-------------

A fence bit that is set on one tick and clear on the next tick ``F`` lifts the
fence. ``F`` is the second tick after a FENCE_CLEAR request reaches recovery,
and ``c`` is the cycle that contains ``F``. The resource is masked from ``F`` up
to and excluding the boundary tick into cycle ``c + 2``, counted on boundaries
while the time base runs. A fence bit that is lifted again restarts the mask.
While a resource is masked:

* a report taken has every record whose path contains it dropped, as for a
  fenced resource,
* an evaluation whose tick falls in the mask skips it in the walk and in the
  ranking, and does not clear it around a name.

The suspicion reads as zero from tick ``F + 1``, so ``susp_o`` shows zero from
tick ``F + 2``. The counter itself keeps its old value until the walk of a
later evaluation or a tick on which no evaluation is pending or walked,
because an evaluation whose tick came before ``F`` still walks and ranks the
old value. Such an evaluation acts as if the fence had been lifted after it,
and it can name the resource on its tick ``E + 96``. A FENCE_CLEAR of a
resource that is not fenced leaves ``fence_i`` unchanged, so diagnosis sees
nothing.

A FENCE_CLEAR that reaches recovery on the tick ``E + 96`` of a name of the
same resource takes off the new fence at once, so ``fence_i`` never shows it.
This meeting still lifts the fence. Diagnosis registers its own name together
with the clear request on ``cfg_i``, and when ``fenced_i`` is set on the next
tick (the name was not refused) that tick is ``F = E + 97``. The resource is
then zeroed and masked exactly as for a falling fence bit, so the evidence that
named it cannot name it again. A name that recovery refused leaves
``fenced_i`` low, and the clear then has no effect.

Ports of ppn_recover
--------------------

=======================  ===  ============================================================
port                     dir  meaning
=======================  ===  ============================================================
``named_i``              in   name from ``ppn_diag``
``group_i``              in   group from ``ppn_diag``
``cfg_i``                in   ``ppn_mgr_cfg_t`` with the ``fence_set`` and ``fence_clear``
                              pulses and ``fence_id``
``event_table_i``        in   fault event code per resource (FAULT_EVENT)
``cycle_i``              in   low cycle count bits for log entries
``fence_o``              out  registered fence vector
``fault_field_o``        out  OR of the event codes of every fenced resource, registered
                              with the fence vector
``log_o``                out  ``ppn_log_t``, at most one entry per tick
``fenced_o``             out  pulse when a named resource is fenced
``ambiguous_o``          out  pulse when a group is logged
``refused_o``            out  pulse when a name or a manual fence is refused
``named_o``              out  last name received, valid once a name has arrived
``group_o``              out  last group logged, valid once a group has been logged
=======================  ===  ============================================================

Recovery
--------

An attachment (tile ``mgr_tile_a`` or ``mgr_tile_b``) is cut off when its
tile id or its router id (``16 +`` tile) is fenced. A fence that would leave
both attachments cut off is refused. A name arriving on tick ``E + 96`` is
applied to ``fence_o`` and ``fault_field_o`` on tick ``E + 97``. On one tick
the name is applied first, then a manual set and then a manual clear of
``fence_id``, each against the vector left by the previous step. A manual
fence follows the same refusal rule. A manual id that is not a resource of the
configured mesh is ignored. A manual clear lifts any fence, including one set
by a name. The fault field follows event table writes one tick later.

======================  ========================================================  ===============
event                   log class                                                 interrupt
======================  ========================================================  ===============
name applied            the name's result code                                    ``fenced_o``
name refused            ``LogFenceRefused`` (6)                                   ``refused_o``
new group               ``LogAmbiguous`` (5), one entry per member in rank order  ``ambiguous_o``
manual fence applied    ``LogManualFence`` (7)                                    none
manual fence refused    ``LogFenceRefused`` (6)                                   ``refused_o``
manual clear            none                                                      none
======================  ========================================================  ===============

A group is new when its member set differs from the last logged group (the
rank order does not matter). The last logged group is kept until a different
group is logged. Entries of one tick are queued in the order of the table and
carry that tick's ``cycle_i``. The queue holds eight entries and sends one per
tick, the first on the second tick after its event. A tick adds at most four
entries (a group of three and a manual fence), at most two results come
within 64 ticks, and manual fences come at most every other tick, so the
queue does not fill.

Verification
------------

``tb_diag`` (unit test ``diag``) drives both report inputs and the time base,
and checks every tick against a model of the algorithm in the testbench,
including its own path walk from the resource table: report events and record
counts, the result on its exact tick, the charged vector, and the suspicion of
every resource through the readout port whenever no evaluation is in progress.
A stand-in for recovery fences each name on the following tick.

The directed part covers copies at both attachments on one tick, duplicates,
copies on and after the evaluation tick, a tile taken late in one cycle and
again on tick 0 of the next, a permanent link fault named and fenced with its
later records ignored and the other suspicion cleared, a one-message transient
that decays to zero, a tie of two (a link and the router behind it), a tie of
three (a tile, its router and its link), a full report queue just before an
evaluation on the last tick of a cycle, the timing of Intake that fills the
queue and refuses a copy, two evaluations four ticks apart across a bank
switch, and a tile stopped for a cycle whose ten omitted messages are charged
(no report has a good path). With the stopped bit in its report, placed after
the records and in the next cycle before them, nothing is named and every
suspicion stays zero. Without the bit the same records name or group a
resource. A tile stopped for two and for three cycles (silent, then its report
of the stopped cycle) gives one and two held evaluations, no result and no
suspicion, and the stopped tile's records are subtracted. A four-cycle stop is
applied on the third evaluation and gives a result. A permanent link fault
during a two-cycle stop, with records from other sources on paths that the
stopped tile's omitted messages share, is named, and no other resource is
named.

A faulty link is named and fenced, its fence is lifted on tick 20 of a cycle,
the records of that cycle and the next are dropped and give no result, and it
is named and fenced again from the records of a later cycle, at the earliest
the cycle after. A healthy link fenced by hand and lifted, with the omissions
of its fenced messages reported in both masked cycles, is never named and
keeps no suspicion. A lift of an unfenced link leaves its suspicion to carry
over. A faulty link whose name meets a FENCE_CLEAR is never fenced, reads
zero, drops the records of that cycle and the next, and is named and fenced
again from later failures. The records of these cases avoid every other fenced
or masked resource, so only the link under test drops them. The testbench
chooses its links and stopped tiles only where such a route exists, found by
an exhaustive search over routes of up to twelve hops, and the same search
draws a record when random routes miss.

The random part runs 120 cycles of 200 to 320 ticks and 60 short cycles of 64
to 79 ticks with random settings, evaluation ticks in both banks, faults on
tiles, routers and one or two links, noise records, records without a route,
late copies, back-to-back copies, manual fences set, and in one cycle of four
a report with the stopped bit and omissions of its source. A lift comes in one
cycle of four on a random tick, and three times in four it takes a resource
that is fenced. In one cycle of twelve a FENCE_CLEAR meets the next name.
Stops of two or three cycles start in one idle cycle of five. The stopped tile
sends nothing until its report with the stopped bit, and from its second
stopped cycle on the copies of other tiles taken before the evaluation carry
omissions of its messages, routed around the fenced and masked resources, so
held evaluations occur. Tiles whose copies come too late or are not sent are
silent as well. It requires at least 20 charged resources made good by a
stopped source, at least 10 held evaluations and 5 lifted fences. It requires
names, groups of two and three, a report waiting for the next evaluation's
hand-over, an evaluation while the previous result is pending, two pending
evaluations and a full report queue.

In the case that fills the queue, the evaluation falls on the last tick of a
100-tick cycle. Copies with twelve records arrive at A on tick 97 and at B on
tick 98, the internal copies of tiles 5 and 10 on tick 1 of the next cycle
and network copies at both attachments on tick 2. By the timing table of
Record counting, the first early copy has left the queue by tick 2 and the
second has not, so A's copy on tick 2 takes the last entry and B's copy (tile
12) finds no room. The test expects that copy's events and records never to
appear and tile 12's copy at A on tick 20 to be taken. A copy that the
testbench offers as the first of its tile in the intake window while the
design's intake does not push it is a refusal. The cover point
``refused_copy`` counts such ticks, and the test fails unless the design's
refusals equal the model's over the whole run, one in this case and none in
the random part.

``tb_recover`` (unit test ``recover``) checks the fence vector, fault field,
interrupts, status and every log entry on its tick against a model: a link
name, the refusal for the last attachment by name and by manual fence, the
router of an already lost attachment, manual set and clear, ids outside the
mesh, repeated and reordered groups, a changed group, a tick with a group of
three and a manual fence, a name of one attachment and a manual fence of the
other on one tick, followed by 20,000 random ticks.
