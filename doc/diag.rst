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
``ppn_diag``           intake window, evaluation tick of the running bank
``ppn_diag_intake``    first-copy filter, event and good-vector intake
``ppn_diag_count``     report queue, four path decoders, fence check, per-cycle counts
``ppn_diag_eval``      evaluation requests, suspicion counters, update walk, ranking,
                       result queue, readout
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
``time_i``               in   time base of attachment A, or B's once A is fenced; uses
                              ``running``, ``boundary`` and ``tick``
``bank_i``               in   running bank, selects ``eval_tick0`` or ``eval_tick1``
``cfg_i``                in   ``ppn_mgr_cfg_t``: weight, decay, threshold, margin and the
                              two evaluation ticks
``fence_i``              in   fence vector from ``ppn_recover``
``named_o``              out  ``ppn_diag_name_t``: one-tick pulse with the resource and its
                              class (a ``ppn_result_e`` code)
``group_o``              out  ``ppn_diag_group_t``: one-tick pulse, count 2 or 3, ids in
                              rank order (``ids[0]`` first), unused ids zero
``report_events_o``      out  pulse on the tick after a report is taken, with its event
                              bits; two reports taken on one tick give one pulse with
                              both sets ORed
``charged_o``            out  resources with a nonzero count in the evaluated cycle
``charged_valid_o``      out  pulse when ``charged_o`` is valid, once per evaluation, when
                              its counts are handed over (2 to 17 ticks after the
                              evaluation tick, later for the second of two close ones)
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
is checked first, so a copy of the same tile at B on that tick is ignored.

A taken report's event bits and record count are output on the next tick, and
its good vector (words 1 and 2) is ORed into the cycle's good vector at once.
When its stopped bit (word 0 bit 20) is set, the source tile's bit is set in a
16-bit stopped vector, which is sampled and cleared with the good vector.
The report's twelve records are written into a four-entry queue together with
the fence vector of the take tick and a tag naming the evaluation it belongs
to. At the specified spacing of ten ticks per attachment a report leaves the
queue before the next one arrives on its attachment. The spare entries take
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
cycles. Next to the counts, a vector per source tile collects every resource
that a record of that source charged. These 16 vectors of 80 bits are cleared
with the counts.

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
fence vector and good vector are sampled into an evaluation request, together
with the tick on which its result is due, and the good vector is cleared.
Reports taken from then on belong to the next evaluation. Their queue entries
wait until every record taken before the evaluation tick has been counted and
the update walk is free. Then the counts and classes are handed over with the
request, the counts are cleared, ``charged_valid_o`` pulses and the waiting
entries are counted. At the hand-over the resources charged by each source in
the request's stopped vector are ORed into its good vector, so a tile that
reports a stopped cycle vouches for the paths of its omitted messages however
its report and the records are ordered. ``charged_o`` still shows every
resource with a nonzero count.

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

Ports of ppn_recover
--------------------

=======================  ===  ============================================================
port                     dir  meaning
=======================  ===  ============================================================
``named_i``              in   name from ``ppn_diag``
``group_i``              in   group from ``ppn_diag``
``cfg_i``                in   ``ppn_mgr_cfg_t``: ``fence_set`` and ``fence_clear`` pulses
                              with ``fence_id``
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
every resource through the readout port whenever no evaluation is in
progress. A stand-in for recovery fences each name on the following tick. The
directed part covers copies at both attachments on one tick, duplicates,
copies on and after the evaluation tick, a tile taken late in one cycle and
again on tick 0 of the next, a permanent link fault named and fenced with its
later records ignored and the other suspicion cleared, a one-message
transient that decays to zero, a tie of two (a link and the router behind
it), a tie of three (a tile, its router and its link), a full report queue
just before an evaluation on the last tick of a cycle, two evaluations
four ticks apart across a bank switch, and a tile stopped for a cycle whose
ten omitted messages are charged (no report has a good path). With the
stopped bit in its report, placed after the records and in the next cycle
before them, nothing is named and every suspicion stays zero. Without the bit
the same records name or group a resource. The random part runs 120 cycles of 200
to 320 ticks and 60 short cycles of 64 to 79 ticks with random settings,
evaluation ticks in both banks, faults on tiles, routers and one or two
links, noise records, records without a route, late copies, back-to-back
copies, manual fences set and lifted, and in one cycle of four a report with
the stopped bit and omissions of its source. It requires at least 20 charged
resources made good by a stopped source. It requires names,
groups of two and three, a report held for the next evaluation, an evaluation
while the previous result is pending, two pending evaluations and a full
report queue.

``tb_recover`` (unit test ``recover``) checks the fence vector, fault field,
interrupts, status and every log entry on its tick against a model: a link
name, the refusal for the last attachment by name and by manual fence, the
router of an already lost attachment, manual set and clear, ids outside the
mesh, repeated and reordered groups, a changed group, a tick with a group of
three and a manual fence, a name of one attachment and a manual fence of the
other on one tick, followed by 20,000 random ticks.
