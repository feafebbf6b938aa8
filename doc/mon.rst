Monitor
=======

``ppn_mon`` checks every TT arrival at its tile against the RX list of the
running mode and gives each expected message exactly one result and each
unexpected arrival one misroute. It reads the RX list through the second
walker port of ``ppn_sched``, keeps the expectations of the cycle in a table
of flops, collects the cycle's results into a good-path vector and up to
twelve failure records, and offers the previous cycle's results to the NI as
the tile report. For the RX buffers marked as replicated it links the two
copies of each message and tells the NI which copy to publish.

========================  ======================================================
sub-module                contents
========================  ======================================================
``ppn_mon_walk``          header read, RX list walk, late-entry check, copy of
                          each entry of a marked buffer
``ppn_mon_table``         expectation slots, arrivals in flight, classification,
                          one result per tick, pair links and publish decision
``ppn_mon_report``        cycle accumulator, path decoder, report swap, cut-off
``ppn_mon_pkg``           table size, slot, pair state and result types
========================  ======================================================

Ports
-----

The unit takes ``Cfg`` and ``TileId``.

=====================  ===  ========================  ==================================================
port                   dir  type                      meaning
=====================  ===  ========================  ==================================================
``clk_i``              in   logic                     NoC clock
``rst_ni``             in   logic                     NoC reset, active low, asynchronous
``time_i``             in   ``ppn_time_t``            the tile's time base
``running_i``          in   logic                     ``active_o`` of ``ppn_sched``
``bank_i``             in   logic                     active bank, new value on the boundary tick
``mode_i``             in   logic [2:0]               running mode, new value on the boundary tick
``tt_stopped_i``       in   logic                     the tile starts no TT message
``inj_cmd_i``          in   ``ppn_inj_cmd_t``         gated TX command of ``ppn_sched``
``events_i``           in   logic [7:0]               event levels of the NI's EVENTS register
``rx_req_o``           out  logic                     bank RAM read request, held until granted
``rx_addr_o``          out  logic [10:0]              ``{bank, entry}`` of the read
``rx_gnt_i``           in   logic                     read granted on this tick
``rx_rsp_valid_i``     in   logic                     corrected entry on ``rx_rsp_data_i``
``rx_rsp_data_i``      in   logic [69:0]              corrected entry
``rx_rsp_fatal_i``     in   logic                     the entry is uncorrectable
``arrival_head_i``     in   ``ppn_arrival_head_t``    TT head taken by the ejector
``arrival_end_i``      in   ``ppn_arrival_end_t``     publish tick of the oldest arrival in flight
``sync_mismatch_i``    in   logic                     ``sync_mismatch_o`` of ``ppn_time``
``rx_class_o``         out  logic [2:0]               class of the arrival ending on this tick
``rx_paired_o``        out  logic                     the ending arrival is a copy of a pair
``rx_veto_o``          out  logic                     the arrival ending on this tick must not be
                                                      published
``single_copy_o``      out  logic                     pulse per pair with exactly one good copy
``timed_ok_o``         out  logic                     a non-sync arrival classified good ends now
``report_o``           out  ``ppn_payload_t``         report payload, eight words
``report_local_o``     out  ``ppn_msg_rx_t``          the tile's own report on its cut-off tick
``fail_o``             out  logic                     pulse per failure result recorded
``overrun_o``          out  logic                     pulse per monitor overrun
=====================  ===  ========================  ==================================================

``rx_class_o``, ``rx_paired_o``, ``rx_veto_o``, ``timed_ok_o``,
``report_local_o`` and word 0 of ``report_o`` on the cut-off tick are
combinational. ``rx_req_o`` and ``rx_addr_o`` are
combinational on the boundary tick and on the tick of a response. On a
response tick ``rx_addr_o`` carries the root or next pointer of
``rx_rsp_data_i``, and ``rx_req_o`` depends on the response only through
whether that pointer is null (see RX walker). Every other output comes from a
register.

Checking
--------

The monitor starts a cycle on every boundary tick of a running time base at
which ``running_i`` is set, or ``time_i.cycle`` is zero. ``running_i`` is
set on the tick the scheduler's first cycle begins, whether cycle 0 or the
first waiting cycle of a late start, and the stop status keeps a waiting
tile from checking. Before cycle 0, and while ``time_i.running`` is clear,
it is idle and holds an empty report.

The monitor checks arrivals only while the tile is not stopped and the cycle
has not been suspended by an overrun. While it does not check, the walker
reads nothing, the expectation table is cleared, arrivals in flight are
marked to be ignored, and no result is recorded. A result that was decided
before ``tt_stopped_i`` rose but reaches the report on or after that tick is
dropped as well. A cycle in which ``tt_stopped_i`` was set on any tick
therefore leaves a report with no record, an empty good-path vector and the
stopped bit set, which diagnosis uses to leave the tile's omitted messages
uncharged.

RX walker
---------

On the first tick of a checked cycle the walker requests the header of
``mode_i`` at ``{bank_i, mode_i}``. A header whose ``valid`` bit is clear or
whose ``rx_root`` is zero gives an empty list. Otherwise the walker keeps the
header's ``rx_pairs`` for the cycle, follows the list from ``rx_root`` and
arms one slot per RX entry. It keeps one read in flight and requests the next
entry on the tick the previous response arrives, but only when the slot that
entry will fill is free, so a read never waits for room. A response of an
abandoned walk is dropped.

An entry whose port is below 16 and marked in ``rx_pairs`` is armed as a copy
of a pair. It is copy A, unless the entry armed just before it is copy A of
the same port, in which case it is copy B. Every other entry is armed unpaired
with copy 0. The walker takes the copy from the list order alone and does not
compare sources or instants, and ``tx_pairs`` is not read.

The next read is requested from the response's pointer alone, before the
entry is checked, because the RAM's read data leaves no time for the lateness,
kind, uncorrectable and pointer checks ahead of the scheduler's port arbiter
in one tick. On a response tick the address is ``{bank, rx_root}`` for a
header and ``{bank, next}`` for an entry, chosen by the registered kind of the
read in flight, and the request is raised when that pointer is not zero (and,
for a header, its ``valid`` bit is set). The checks still decide on the same
tick whether the entry is armed or overruns. A bad entry drops the read
requested on its tick. The request is withdrawn if it was not granted, and if
it was, its response is ignored like one of an abandoned walk. The walk then
stops as described under Overrun. This extra read can only follow a bad
entry, after which the monitor reads nothing more in the cycle.

The slot that the next entry will fill is the one at the write pointer after a
header's response, and the one after it after an entry's response, because
the entry answered on that tick is written at the write pointer. The walker
takes this choice from the registered kind of the read in flight rather than
from the arm decision. An entry's response leads to a next read only when the
entry is armed on the same tick, since a bad entry drops that read, so the
rule asks for exactly the reads that a rule taken from the arm decision would
ask for.

The path from ``rx_rsp_data_i`` to the request thus runs through the null test
of the pointer and the address multiplexer only. The RAM's SECDED decode is
registered inside ``ppn_sched`` before ``rx_rsp_data_i``, so it is not on the
path either. After global routing (``make pnr UNIT=ppn_mon PNR_TARGET=grt``)
the unit meets setup at WC with a worst slack of +25.7 ps, on the path from
``time_i.cycle`` through the cycle start to ``rx_req_o``. In the same
database ``report_checks`` gives +436.3 ps for the worst path from
``rx_rsp_data_i``, which ends at ``rx_req_o``, and ``rx_rsp_fatal_i`` reaches
neither ``rx_req_o`` nor ``rx_addr_o``. These figures were measured before the
pair logic was added and have not been measured again since. The pair logic
adds the pair state and the veto to the combinational path from
``arrival_end_i`` to the NI's publish.

The response comes two ticks after the grant. Each entry therefore takes two
ticks with a free port and up to four when both grants wait one tick. The
first entry of a cycle is armed as follows.

==========================================  ===========  =====================
step                                        free port    each grant one late
==========================================  ===========  =====================
header requested and granted                0            1
header response, first entry requested      2            3
first entry granted                         2            4
first entry response, slot written          4            6
first entry takes part in matching          5            7
==========================================  ===========  =====================

The earliest head of an on-time message is tick 7 of the cycle (TX instant 1
by source rule 2, one hop, head entering the ejector on ``i + T_tx + 2R - 1``),
so the first entry is in place in both cases.

After the first entry each entry is written two ticks after the one before it
with a free port and three ticks after it when its grant waits one tick. The
densest list the source rules allow has one-word messages whose heads follow
each other every three ticks from tick 7 on. Since the scheduler holds an RX
read for one tick at most, every entry of such a list is written at least one
tick before its head's on-time tick, as the first one is.

Expectation table
-----------------

The table has eight slots, written in list order at a rotating write pointer.
The walker waits while the slot at the write pointer still holds an
expectation, so the oldest slot is always the first valid one from the write
pointer onward, and age order is instant order.

================  ====  ============================================================
field             bits  contents
================  ====  ============================================================
``instant``       20    publish tick of the expected message (RX entry instant)
``head_lo``       20    first tick of the head window, clamped at zero
``head_hi``       20    last tick of the head window
``src``           4     expected source (RX entry ``tile``)
``port``          5     expected message port
``route``         24    route codes 0 to 11 of the RX entry
``seq``           8     low eight bits of the cycle count when armed
``mode``          3     ``mode_i`` when armed
``tag``           1     bit 0 of the cycle count, the cycle the result belongs to
``paired``        1     the entry is a copy of a pair
``copy``          1     0 for copy A and for an unpaired entry, 1 for copy B
================  ====  ============================================================

Each slot also has ``valid``, ``claimed`` (a head has matched it and its
publish tick is awaited), ``old`` (set for every slot at a boundary) and a
two-bit pair state (Replicated messages).

The head of a complete message of ``w`` words is taken by the ejector
``w + 5`` ticks before its publish tick (the payload, head and tail flits
plus ``T_rx``), so the on-time head tick of an entry is
``instant - w - 5``. Its head window is that tick plus or minus
``OmitWindow``, which is the publish window ``instant`` plus or minus
``OmitWindow`` seen from the head.

Matching arrivals
-----------------

A head whose ``dst`` is the own tile claims the oldest slot that is valid, not
claimed, not old, has the head's ``src``, ``port`` and ``copy`` and whose head
window holds the current tick. A head with ``copy`` set therefore claims
nothing in a mode where its buffer is not marked. A head outside every
window, a second head for a slot already claimed and a head for another tile
claim no slot, so a misrouted message never takes the expectation of the
message meant for this tile. The
arrival goes into an eight-entry queue with the claimed slot, or with no slot,
and with the comparison of its sequence number and mode tag against the
slot's. The NI reports the ends in head order, so each ``arrival_end_i`` pops
the oldest entry. A message ends at the latest on the next head and its end
comes four ticks after its last flit, so at most five arrivals are in flight.

A claimed slot is classified on the arrival's end tick by the first row that
applies.

=============  ==========================================================
class          condition
=============  ==========================================================
corruption     ``crc_ok`` clear (bad CRC, poisoned or truncated)
misroute       mode tag not the slot's mode
delay          end tick not the slot's ``instant``, or stale sequence number
good           otherwise
=============  ==========================================================

The NI derives ``dst_ok`` from the same head, so it is set for every claimed
arrival (an assertion checks it). An arrival that claimed no slot is a
misroute with route zero and its own source, whatever its CRC. A slot that is
still unclaimed after its head window has closed gets an omission with its
route, because no arrival can match it any more.

A sync (kind 1) that is good on its end tick is decided two ticks later,
after ``ppn_time`` has compared it with local time, and a ``sync_mismatch_i``
pulse on that tick makes it a delay. ``rx_class_o`` shows the class on the
end tick without this check, which does not matter because a sync is never
published into an RX buffer. ``timed_ok_o`` pulses on the end tick of every
arrival classified good that is not a sync. The NI publishes a data message
into its RX buffer only when ``rx_class_o`` is 0 or 3 and ``rx_veto_o`` is
low on its end tick. While the monitor does not check, ``rx_class_o`` is 0 and
``timed_ok_o``, ``rx_paired_o`` and ``rx_veto_o`` stay low.

Replicated messages
-------------------

The two copies of a pair are armed as two expectations, each with its own
route and instant, and are matched, classified and reported like any other
expectation. A failed copy is one failure result with its own route, and
counts in ``fail_o``. The pair adds a publish decision on the end tick of each
copy and the ``single_copy_o`` pulse.

On the end tick of an arrival that claimed a paired slot, ``rx_paired_o`` is
high. ``rx_veto_o`` is high as well when the class is not good or the other
copy has already been published, so a delayed copy is never published and at
most one copy of a pair is. A copy that is good and not vetoed counts as
published. An unpaired expectation and an arrival that claimed no slot leave
both outputs low.

Copy B is armed in the slot after copy A, since it is the next entry armed.
Each slot of a pair holds the pair state below, so a copy never reads the
other copy's slot. When a copy is decided while the other still waits (on its
end tick or on the tick of its omission), it writes its outcome into the other
slot and the link ends. A freed slot thus carries nothing of its pair, and an
entry armed in it later is never taken for a partner. This matters because
copy A often arrives first, and the walker can arm a new copy A of another pair
in its slot, right before copy B, while copy B still waits. The opposite case,
a new entry in copy B's slot while copy A waits, cannot occur, because the
write pointer would have to pass copy A's slot first.

==================  =========================================================
pair state          meaning
==================  =========================================================
``PairWait``        copy A whose copy B has not been armed, or an unpaired
                    slot
``PairLinked``      the other copy waits in the adjacent slot
``PairLater``       the other copy is decided and was not published
``PairLaterPub``    the other copy is decided and was published
==================  =========================================================

When every slot is taken, copy A can be decided before copy B has a slot. Its
outcome is then kept in one register and given to copy B, which is always the
next entry armed. The register is cleared by every arm, at the boundary and
while the monitor does not check. A copy A whose copy B is never armed in its
cycle (the walk ended at the boundary) stays in ``PairWait`` and is published
like a single message if good.

The copy settled second, by its end tick or the tick of its omission, gives
the pair's single-copy decision. When an arrival of one copy ends on the tick
the other copy is omitted, the arrival is taken as the second. The pair counts
when exactly one of its copies was good, which is the case exactly when one
copy was published and the other failed (omission, corruption, delay or
misroute). Two good copies and two failed copies do not count. The decision
travels with the result of the copy settled second, and ``single_copy_o``
pulses with it on the tick ``fail_o`` would pulse for a failure, which is four
ticks after the end tick of an arrival and two ticks after an omission. Like a
record, it is dropped when the tile is stopped on that tick. Because an
arrival's result is decided two ticks after its end tick, a copy omitted one
tick after the other copy's end tick gives the pulse one tick before the
other copy's result is decided.

All pair decisions use the slot of the ending arrival and the slot of the
omission, which the table has already chosen, and their neighbours. Nothing is
searched, the table still decides at most one result per tick, and the walker
keeps its pace. The added state is two bits per slot in the slot fields, two
bits of pair state per slot, the 16-bit marking and five bits in the walker,
and three bits for copy A's held outcome.

Results
-------

At most one result is decided per tick. Arrival results are decided two ticks
after their end tick for every kind, and the NI reports at most one end per
tick. An omission is decided on the first tick after its slot's head window
that carries no arrival result, the oldest waiting slot first. In a legal
schedule no two omissions ever wait at once. A result is registered before it
is recorded, so ``fail_o`` pulses two ticks after the decision tick, four
ticks after the end tick of a failed arrival. Failure records are kept in the
order of their decision ticks.

A result belongs to the cycle of its slot (``tag``), or for an unexpected
arrival, to the cycle in which it ended. Source rule 3 keeps every publish
tick and its window inside the cycle, so only the results of arrivals that
end on the last three ticks of a cycle reach the report after the boundary,
at the latest at the end of tick 2 of the next cycle. They are written into
the report of their own cycle.

A good result feeds ``ppn_path_dec`` with its source and ``{3, route}`` and
the path is ORed into the good vector of its cycle two ticks later.

Report
------

The accumulated cycle is swapped into the report at every boundary, so a
report sent in cycle ``c`` carries the results of cycle ``c - 1``.

=======================  ======================================================
payload bits             contents
=======================  ======================================================
7:0                      event levels sampled on the cut-off tick
15:8                     failure results beyond twelve, saturating at 255
19:16                    number of records, 0 to 12
20                       stopped: ``tt_stopped_i`` was set on a tick of the
                         reported cycle
143:64                   good-path vector, resource id order
30 bits from 144 + 30 i  record ``i`` of 12 (``ppn_record_t``), zero when
                         unused
=======================  ======================================================

A record holds the route codes 0 to 11 of the expected route (bits 29:6),
the source (bits 5:2) and the class code minus one (bits 1:0).

The cut-off tick is the first tick of the cycle on which ``inj_cmd_i`` is
valid with port 18. The events are taken from ``events_i`` on that tick and
held until the next boundary, where they clear. ``report_local_o`` is valid
on the cut-off tick only, with ``src`` the own tile and the report words as
sent. A stopped tile has no valid report command, so it has no cut-off and
sends no report.

Overrun
-------

The walker reports a monitor overrun and suspends checking for the rest of
the cycle in these cases.

==================================================  ==========================
case                                                effect
==================================================  ==========================
entry arrives on or after its on-time head tick     not armed, cycle suspended
uncorrectable header or entry                       walk ends, cycle suspended
entry of a kind other than RX in the list           walk ends, cycle suspended
``rx_root`` or a next pointer into entries 1 to 7   walk ends, cycle suspended
list still being read at the next boundary          ``overrun_o`` only
==================================================  ==========================

An entry armed after its on-time head tick could already have missed its
message, so the check is made against that tick rather than against
``instant + OmitWindow``. Results recorded before the overrun stay in the
report. The unfinished-list case is reported on the boundary tick, when the
new cycle starts normally.

Decisions
---------

The Parapet-NoC interface specification (Monitor and fault classes) leaves
open how an arrival outside its window or a second arrival for one
expectation is classified, which class wins when several apply, which source
an unexpected arrival is recorded with, when a failed sync is decided and in
which order records are kept. The rules of Matching arrivals and Results
settle these points, and the testbench's model follows the same rules.

For replicated messages the specification (Replicated messages) counts in
SINGLE_COPY the pairs of which exactly one copy was published, on the tick the
later result is decided. When both copies are good one of them is published
as well, so the monitor reads the rule as one copy published and the other
failed, and does not count a pair of two good copies. The tick is the one
given under Replicated messages above.

Limits
------

* The walker takes the copy of an entry from the list order and the marking
  alone. It does not check that copy B has copy A's source and words, or that
  every entry of a marked buffer has a partner, which source rule 11 requires
  of the image. An entry of a marked buffer without a partner is armed as copy
  A and published when good, with ``rx_paired_o`` set.

* The earliest head that can match is the one that arrives after its slot is
  armed. The walker arms entries in list order as fast as the port allows, so
  an arrival that comes earlier than that (before tick 5 to 7 for the first
  entry) is unexpected even when it is inside its head window. On-time
  messages are always in time.
* A report whose command fires before tick 3 of a cycle can miss a late
  result of the previous cycle, because such results are written into the
  report up to tick 2 (Results).
* If the RX port is never granted, the first entries are never armed, the
  arrivals of the cycle are classified as unexpected and the overrun is only
  reported at the next boundary. ``ppn_sched`` grants a walker port on the
  tick of the request or the next, so this needs a fault in the scheduler.

Assertions
----------

* A grant follows a request, a request waits for the previous response, and
  every response was requested. A request not granted is held with its
  address, unless the entry answered on its tick is bad.
* A bad entry stops the walk on the next tick, a read granted on its tick is
  marked to be dropped, and a dropped response neither arms a slot nor
  overruns.
* A slot is armed only when free. A claim takes a valid unclaimed slot, a
  claimed slot is valid, and one slot never gets two results on one tick.
* An arrival end always has an arrival in flight, the arrival queue never
  overflows, and a claimed arrival ends with ``dst_ok`` set.
* The record count never exceeds twelve, the record after the last is zero,
  and the overflow count is nonzero only with twelve records.
* No read and no ``timed_ok_o`` before cycle 0, nothing checked while
  stopped, ``report_local_o`` only with a report command, and no unknown
  value on any output.
* Copy B is armed only right after copy A of the same port, which is still
  waiting in the slot before or has left its outcome in the held register. An
  unpaired entry is armed with copy 0.
* A linked slot's neighbour is valid, paired, linked and of the other copy,
  and no slot is armed where a linked slot expects its partner.
* A copy whose partner was published is vetoed, a published copy whose link
  is still open finds its partner still linked, ``rx_veto_o`` is high only with
  ``rx_paired_o`` and ``rx_paired_o`` only while the monitor checks.
* A single-copy decision comes only from the copy settled second, and
  ``single_copy_o`` only follows a result.

Verification
------------

``tb_mon`` (``make test TEST=mon``, unit test ``mon``) drives the monitor with
a testbench time base, a bank model that grants within one tick at random
and answers two ticks after the grant, and arrivals written directly on
``arrival_head_i`` and ``arrival_end_i``. Its expected values come from its
own model of the rules above: matching by head window, the class table,
syncs checked two ticks late, one result per tick, records in decision order,
the report layout and, for pairs, publication in end order, the veto and the
single-copy decision of the copy settled second. Every tick it compares
``rx_class_o``, ``rx_paired_o``, ``rx_veto_o``, ``single_copy_o``,
``timed_ok_o``, ``fail_o``, ``overrun_o`` and, from the cut-off tick on,
``report_o`` and ``report_local_o`` with the events driven on the cut-off
tick.

The run covers 72 cycles in two banks: on-time messages,
early and late within the window, beyond it on both sides, stale sequence
numbers, wrong mode tags, wrong destinations inside the head window, a message
for another tile with the expected source and port ahead of the on-time
message in its window, bad CRC with and without a wrong destination, truncated
messages, drops, duplicates, unexpected arrivals, syncs with and without a
failed time check, a sync from a tile other than the master ahead of the
master's sync inside its window, five heads on consecutive ticks each cutting
off the one before, an entry with its head on tick 7, the densest list of the
source rules (one-word messages with their heads three ticks apart from tick 7
to the rule 3 limit) after a start in which the header and the first entry
each wait a tick, and again with a free port, a back-to-back run, two
expectations of one source and port with overlapping windows, two omissions
waiting on one tick, a late sync published on the last tick of a cycle, more
than twelve failures and a saturated overflow count (300 unexpected arrivals),
an empty list and an invalid header, two stopped cycles whose reports must
carry the stopped bit, a tile stopped in mid-cycle with a result in flight, a
port starved past the first entry's head tick, an uncorrectable entry, a TX
entry in the RX list, a list still unread at the boundary, arrivals before
cycle 0 and a restart. The test fails if any of these never ran. The
uncorrectable entry and the TX entry run with a free port, so the read
requested on the tick of the bad entry is granted and must be dropped, and the
test fails if no such read was granted.

Replicated messages run in 23 cycles of three marked modes and one unmarked
mode of bank 1, after the cycles above. Each marked mode holds two pairs of
buffer 5 from one source, which carry one sequence number, a pair whose copy B
comes first on a shorter route, a pair whose copy B still waits when the
walker arms copy A of a further pair in the slot of its copy A, six unmarked
entries, and a pair whose copy B is omitted on the end tick of its copy A. In
the first mode the further copy A still waits when the copy B ahead of it is
decided. In the second it is decided before its own copy B finds a slot, and
in the third, with a free port, on the tick its copy B is armed. The unmarked
mode has the entries of the first marked mode without the copies B, and a
head with ``copy`` set for one of them. Five directed scenarios, all of them
in the first marked mode and three in each of the others, give both copies
good, copy A omitted, corrupted, truncated, late, early, with a stale sequence
number or a wrong mode tag, copy B omitted, corrupted, late, stale or
misrouted, both copies failed, and heads with the wrong copy bit. Nine more
cycles in the first two marked modes give each copy a variant at random. The test fails unless both copies good, both failed, a
single copy for each of omission, corruption, delay and misroute, copy B
published first, copy B failed first, two pairs of one buffer each published
once, at least three unmarked cycles, the reuse of copy A's slot, copy A
decided before copy B is armed and on that tick, and an arrival and an
omission of one pair on one tick have all occurred.

On every tick the testbench also checks each entry written into the table
against its own list, with its ``paired`` and ``copy`` bits. Entries must come
in list order, each before its head's
on-time tick, and every entry of a list that runs to its end must be armed.
After the late start the first entry of the densest list must be armed on the
tick before its head, the latest tick the overrun rule allows.

``tb_mon_dense`` (unit test ``mon_dense``) is the same testbench with the port
held for one tick at random on the second run of the densest list, as
``ppn_sched`` may do.

``tb_path_dec`` (unit test ``path_dec``) checks ``ppn_path_dec`` against its
own walk of the mesh with the resource ids of the interface specification:
the specification's example route, 40 random legal routes from every tile
with every length from 1 to 12, fed back to back and again with gaps and
with the thirteenth code forced to eject as records are fed.
