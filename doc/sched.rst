Scheduler
=========

``ppn_sched`` holds a tile's two schedule banks and starts every TT message
and power request of the tile on its exact tick. It walks the TX list of the
current mode, evaluates the mode's branch chain at the branch instant with the
decision that the agreement agent (``ppn_agree_agent``) presents, and fetches
the next mode's roots, so that the next cycle's first entry is ready on tick
0. A tile that has stopped TT transmission for a missing decision rejoins
through the chain of the next decision it hears. The scheduler also gives the
monitor's RX walker a read port on the bank RAM, answers config-bus accesses
to the banks (target ``CfgSched``) and corrects single-bit errors in place.

========================  ======================================================
sub-module                contents
========================  ======================================================
``ppn_sched_ram``         bank RAM, SECDED, port arbiter, config access, write-back
``ppn_sched_tx``          TX walker, prefetch slots, fire compare
``ppn_sched_branch``      header fetch, branch chain walk, decision, rejoin
``ppn_sched_ctl``         start, commit, active bank, mode, stop status
========================  ======================================================

Ports
-----

=====================  ===  ===========================================================
port                   dir  meaning
=====================  ===  ===========================================================
``ctl_i``              in   start (with ``bank``), commit (with ``bank`` and
                            ``commit_cycle``), ``cycle_last0`` and ``cycle_last1``
``time_i``             in   the tile's time base
``time_next_i``        in   the values ``time_i`` takes on the next tick (``time_next_o`` of
                            ``ppn_time``)
``context_i``          in   context of the decision, sampled with ``decision_ok_i``
``decision_ok_i``      in   the decision may be applied, sampled while ``branch_now_o``
                            is set
``decision_heard_i``   in   a decision copy for this cycle has been taken
``decision_mode_i``    in   mode field of that copy
``branch_now_o``       out  tick on which ``context_i`` and ``decision_ok_i`` are sampled
``branch_instant_o``   out  instant of the first entry of the chain being evaluated
``mode_agreed_o``      out  the tile runs (``running_o``) a mode whose header has ``agreed``
                            set, for the agent's count of lost decisions
``cfg_req_i``          in   config-bus request
``cfg_rsp_o``          out  config-bus response, zero unless ``ack``
``rx_req_i``           in   RX walker read request, held until granted
``rx_addr_i``          in   RX walker address ``{bank, entry}``
``rx_gnt_o``           out  RX walker request granted on this tick
``rx_rsp_valid_o``     out  RX walker read data valid
``rx_rsp_data_o``      out  corrected entry, shared with the scheduler's own walks
``rx_rsp_fatal_o``     out  the entry read is uncorrectable
``inj_cmd_o``          out  TT message start, valid on the entry's instant, from a register
``decision_slot_o``    out  a TX entry with port 19 fires, whether or not TT is stopped
``cycle_last_o``       out  last tick of the running cycle, for ``ppn_time``
``running_o``          out  a bank is active and the tile runs, from the tick after its
                            first cycle began
``active_o``           out  the scheduler walks cycles: ``running_o``, the tick on which the
                            first cycle begins, or a tile waiting for a decision after a
                            late start
``waiting_o``          out  a tile waiting for a decision after a late start, from the
                            boundary its first waiting cycle begins on to the boundary
                            it joins at
``bank_o``             out  active bank
``bank_valid_o``       out  a bank has been started
``mode_o``             out  mode of the running cycle
``tt_stopped_o``       out  no TT message is started (overrun, uncorrectable entry,
                            no decision applied in the previous cycle, or waiting
                            after a late start)
``overrun_o``          out  schedule overrun, level until the next start
``ecc_corrected_o``    out  pulse per corrected read
``ecc_fatal_o``        out  uncorrectable entry needed by a walker, level until the
                            next start
``power_valid_o``      out  power entry on its instant, with ``power_op_o`` and
                            ``power_level_o``
=====================  ===  ===========================================================

``bank_o``, ``mode_o`` and ``cycle_last_o`` take their new values on the
boundary tick itself (the tick where ``time_i.boundary`` is set), so the
guardian and the time base see the new cycle's bank and mode on tick 0.

Bank RAM
--------

Both banks sit in one 2048 x 78 single-port RAM made of two ``ppn_ram_sp``
2048 x 39 instances side by side. The address is ``{bank, entry}``. The low
instance holds codeword bits 38:0 and the high one bits 77:39, so the eight
check bits are in the high instance.

A read takes three ticks. The request is granted and presented to the RAM on
the first, the RAM output register holds the codeword on the second, and the
SECDED decode is registered at the end of the second, so the corrected entry
is seen on the third. The port takes at most one access per tick, in this
order:

1. walker reads: a TX read asked for on the tick its predecessor's response
   arrives, then the two walker ports (the scheduler's own walks and the
   monitor's RX walker) in round robin,
2. the pending config-bus access,
3. a scrub write-back.

A request on a walker port is granted on the tick it is raised or the next
one. The scheduler's own walks share one port and each keeps at most one read
in flight. The branch walk goes ahead of the TX walk, except the read of the
next mode's first chain entry, which waits for the TX walker because the TX
list is needed first.

The monitor reads its RX list through the second walker port.

=========  ======================================================================
tick       RX walker port
=========  ======================================================================
``g``      ``rx_req_i`` and ``rx_addr_i`` are held, and ``rx_gnt_o`` is set in the
           same tick when the request is granted
``g + 2``  ``rx_rsp_valid_o`` for one tick, with ``rx_rsp_data_o`` and
           ``rx_rsp_fatal_o``
=========  ======================================================================

The RX walker keeps at most one read in flight. It may raise its next request
on the tick of the response. An uncorrectable entry read through this port
sets ``ecc_fatal_o`` like one of the scheduler's own reads, and a single-bit
error is corrected and written back.

Every read that finds a single-bit error, whether from a walker or a config
read, pulses ``ecc_corrected_o`` and places the corrected entry in a one-entry
write-back buffer. A correction found while the buffer is full is not written
back, and the entry is corrected again on its next read. A config write to the
same entry after the read was granted cancels the write-back. Raw reads never
write back.

Config access
-------------

The address is ``{raw, bank, entry}`` (bits 11, 10 and 9:0). A write encodes
``wdata[69:0]`` and stores it. A read returns the corrected entry, with
``err`` set if the entry is uncorrectable. A raw read returns the stored check
bits in ``rdata[7:0]``. A raw write is refused with ``err`` and changes
nothing. Every request gets exactly one ``ack``, one tick after its write is
granted or one tick after its read data is decoded.

TX walker
---------

The walker holds the head entry, which is the next to fire, and up to two
prefetched entries. It reads the next entry whenever a slot is free, following
the next pointers. While it holds at most one entry, the next read is asked
for on the response tick itself, from the decoded next pointer, and goes ahead
of the RX walker, so one entry is read every two ticks whatever the monitor
reads.

A head entry fires when the tick before its instant compares equal. The
walker hands the entry over on that tick, and ``ppn_sched`` registers it, so
``inj_cmd_o``, ``decision_slot_o`` and ``power_valid_o`` with its fields are
driven from registers on the instant and the injector starts from a register.
The fire is gated with the stop status and the start of cycle of the instant,
both found a tick ahead. ``tt_stopped_o`` is itself driven from a register
loaded a tick ahead, because it also enables the injector.

An entry at instant 0 of the next cycle fires on the tick before the boundary,
which belongs to the old cycle (or to no cycle before cycle 0). The walker
takes the entry that will be at the head on the boundary tick, and
``ppn_sched_ctl`` finds whether that tick starts a cycle from ``time_next_i``
and from its own registers one tick ahead, which also give the mode and the
stop status of that tick. A resync that lands on tick 0 and the first boundary
after a start are therefore seen in time as well. An entry at instant 1 behind
it is compared on the boundary tick from the second slot.

``inj_cmd_o`` carries the entry's ``dst``, ``port``, ``route`` and
``words_m1``, the mode of the running cycle and the low eight bits of
``time_i.cycle``, all of the instant, and the entry's ``paired`` and ``copy``
marks (Replication marking).

Entries one tick apart fire correctly as long as the slots hold them. Because
the walker reads one entry per two ticks, a run of four or more entries on
consecutive ticks overruns. Two entries one tick apart are safe when the gap
before the first of them is at least three ticks, which the testbench's
images follow. TX entries are at least three ticks apart by source rule 1, so
only runs of power entries are concerned.

On a stopped tile the list of the running cycle is still handed on to its
end. A list start for the next cycle that arrives while that list has entries
left, which happens when the tile rejoins through a chain that is decided
early, waits until the list has run out. If the boundary comes first, the
rest is dropped and ``overrun_o`` is set.

Replication marking
-------------------

The header's ``tx_pairs`` is registered in ``ppn_sched_branch`` together with
``tx_root`` and loaded into the TX walker when the list starts, so the marking
changes only with a new list, at a mode switch or a bank commit. A list start
that waits for a stopped tile's running list takes the new marking at once,
because a stopped tile sends none of the running list's messages.

The walker marks every TX fire from the list order alone, with one flag that
is set by a copy A and cleared by the next TX fire. Power entries leave the
flag as it is.

=====================================  ==============  ==========  ========
previous TX fire in the list           port marked     ``paired``  ``copy``
=====================================  ==============  ==========  ========
none, unpaired or copy B               no, or 16-19    0           0
none, unpaired or copy B               yes             1           0
copy A                                 yes             1           1
copy A                                 no, or 16-19    0           0
=====================================  ==============  ==========  ========

A port counts as marked when it is below 16 and its bit in ``tx_pairs`` is
set. The flag is cleared by a start, by every list start and on the tick before
every boundary, unless a copy A at instant 0 of the next cycle fires on that
tick. A copy A whose copy B never fires therefore leaves no mark on the next
cycle. The mark of each entry that can be handed on is looked up from its port
before the choice between them, beside the instant compare, so the marking
adds no step to the walk and no path into the port arbiter.

Branch chain and mode switch
----------------------------

As soon as the mode of the next cycle is known, the header of that mode is
read from the bank that will be active in that cycle. Its ``tx_root`` starts
the TX walker on the new list, which is held until the boundary, and its
``branch_root`` is fetched and held until the branch instant.

On the branch instant the first chain entry is evaluated against
``context_i``. An entry is taken when ``(context & mask) == match`` or when
its mask is zero. An entry that is not taken leads to the next one, which is
read and evaluated on the tick its decoded data arrive. The decision is then
registered and the next mode's header is read.

==========================================  =====  ==============================
step                                        ticks  budget
==========================================  =====  ==============================
each further chain entry                    3      ``BranchEntryTicks`` (4)
decision to TX root known (header read)     4
TX root known to entry in the head slot     4
header and root together                    8      ``BranchRootTicks`` (16)
==========================================  =====  ==============================

The figures follow from the pipeline above with a free port. The first entry
of the next mode must be in the head slot by the boundary tick to fire on
tick 0. The table in Stop and rejoin adds up the steps for a chain of ``n``
entries and sets them against the margin of source rule 4.

``branch_now_o`` marks the tick on which ``context_i`` and ``decision_ok_i``
are sampled, and ``branch_instant_o`` holds the instant of the chain's first
entry, against which the agent checks the arrival ticks of its copies. If
``decision_ok_i`` is low, the chain is not evaluated. The mode is kept, its
header is read for the next cycle as after any decision, and no TT message is
started in the next cycle (``tt_stopped_o`` is set for that cycle only).
Power entries of the kept mode are handed on at their instants.

A tile that has taken no decision by tick ``cycle_len - BranchMargin``
(``BranchMargin`` is 32) decides there. A chain armed with a later first
instant, which breaks source rule 4, is evaluated on that tick and
``overrun_o`` is set. A tile without a usable chain, or a stopped tile that
has heard no decision, keeps its mode and reads its header, so the next
cycle's power entries are ready on time.

Stop and rejoin
---------------

A tile whose ``tt_stopped_o`` is set ignores its own chain. When
``decision_heard_i`` rises, at the latest on the margin tick, it reads the
header of ``decision_mode_i`` in the bank active in this cycle and then that
mode's first chain entry. It samples the decision at that entry's instant, or
at once if the instant has passed, and evaluates the chain with ``context_i``
like a running tile. If ``decision_ok_i`` is high, the next mode's header is
read from the bank of the next cycle and the tile runs from the next
boundary, in cycle ``n - 1`` of a commit too, where the old bank's chain picks
the mode and the new bank supplies its roots. Otherwise it keeps its mode and
stays stopped. The bank switches at ``n`` on a stopped tile as on every
other.

The rejoin is latest when the copy arrives on the tick before the branch
instant ``b`` of the decision's mode. The agent stages it, so the header read
is granted on ``b``, the header arrives on ``b + 2``, the first chain entry is
read on ``b + 3`` and sampled on ``b + 5``. From there the walk is that of a
running tile. The table counts the ticks from ``b`` until the next mode's
first TX entry is in the head slot, for a chain of ``n`` entries whose last
is taken. With the port shared, each of these reads can wait one tick for the
RX walker, which the last column adds.

============================  =====  =======================  ============
path                          reads  free port                port shared
============================  =====  =======================  ============
running tile                  n + 1  ``3 n + 5``              ``4 n + 6``
rejoin, copy on ``b - 1``     n + 3  ``3 n + 10``             ``4 n + 13``
source rule 4 margin                 ``max(32, 16 + 4 n)``
============================  =====  =======================  ============

The entry must be in the head slot by the boundary tick. The rejoin path
therefore keeps at least 3 ticks in hand for every ``n`` (``16 + 4 n - (4 n +
13)`` from four entries on, and ``32 - (4 n + 13)`` below), and a running
tile at least 10. ``tb_sched`` (``make test``, unit test ``sched``) runs the
latest rejoin through an eight-entry chain with its instant at the limit of
rule 4, into a mode whose first TX entry is at tick 0, with the RX walker
asking for the port whenever the scheduler does, and finds the entry in the
head slot 5 ticks before the boundary at the least.

Start
-----

After reset no bank is active. A start pulse on ``ctl_i`` arms ``ctl_i.bank``,
clears ``overrun_o`` and ``ecc_fatal_o``, sets mode 0 and reads mode 0's
header, first TX entries and first chain entry. The tile starts cycle 0 on the
first tick where ``time_i.running`` and ``time_i.boundary`` are set with
``time_i.cycle`` zero. Nothing fires before then. A start while running
abandons the running schedule at once.

Late start
----------

A tile that missed its start-up sync has no valid time at the epoch and does
not begin cycle 0. When a resync sets its time, the first boundary it sees
has a cycle count other than zero. On that boundary the scheduler begins its
first waiting cycle. ``active_o`` rises, the mode stays 0, the bank stays the
started one, and the tile is stopped as after a missing decision, with
``running_o`` still clear. A waiting tile ignores its own chain whatever the
``agreed`` bit of its mode. It hears decisions and rejoins through the path
of a stopped tile (Stop and rejoin), and it always treats the decision as
needed, so only a decision with ``decision_ok_i`` set at its sample lets it
join. A waiting cycle that ends without one, by the margin tick or by a
refusal, keeps the tile waiting, and mode 0's header is read again for the
next cycle.

On the boundary after a join the tile runs the mode that the chain named
and starts its TX list, and ``running_o`` rises on the next tick, as after
cycle 0 begins. While the tile waits no ``inj_cmd_o``,
``decision_slot_o`` or ``power_valid_o`` is driven, the TX list of mode 0 is
handed on to its end without firing, and ``mode_agreed_o`` is clear, so the
agent counts no lost decision. No commit can reach a waiting tile, because
the register block refuses commits until every tile runs.

Commit
------

A commit pulse names a bank and a cycle ``n``. It is checked one tick after
it arrives and armed if ``time_i.cycle`` is below ``n``. Otherwise it is
ignored. From the tick where the cycle count reaches ``n - 1``, the header of
the next mode is read from the new bank, so the chain of the old bank, run at
cycle ``n - 1``'s branch instant, picks the mode and the new bank supplies
its roots. ``bank_o`` and ``cycle_last_o`` switch on the boundary into cycle
``n``. The commit must arrive before cycle ``n - 1``'s branch instant, which
the latest arrival (tick 2 of cycle ``n - 1``) always meets.

Errors
------

==============================================  ==========================================
event                                           action
==============================================  ==========================================
TX list entry reached after its instant         entry dropped, ``overrun_o``
entry of kind RX or branch in a TX list         list ends, ``overrun_o``
next pointer or root into the header area       list ends, ``overrun_o``
header of the chosen mode not valid             empty lists, ``overrun_o``
chain ends with no entry taken                  mode kept, ``overrun_o``
entry of another kind in a branch chain         mode kept, ``overrun_o``
first chain entry reached after its instant     chain evaluated at once, ``overrun_o``
first chain instant later than the margin tick  chain evaluated on the margin tick,
                                                ``overrun_o``
TX list left with entries at the decision       entries dropped, ``overrun_o`` (a stopped
                                                tile hands them on first)
next mode's header not read by the boundary     ``overrun_o``
uncorrectable entry read by a walker            that list or chain ends, ``ecc_fatal_o``
uncorrectable entry read by the RX walker       ``ecc_fatal_o``
header of the decision's mode not valid on a    mode kept, ``overrun_o``
rejoin
``decision_ok_i`` low when sampled              mode kept, no TT message in the next cycle
no decision heard by a stopped tile             mode kept, no TT message in the next cycle
==============================================  ==========================================

``overrun_o`` and ``ecc_fatal_o`` set ``tt_stopped_o`` until the next start.
The walker keeps walking, and the mode follows the decisions the tile hears
through the rejoin path, so ``mode_o`` stays correct for the guardian and the
monitor. Power entries keep being handed on. No ``inj_cmd_o`` is driven while
``tt_stopped_o`` is set, so no message ever leaves off its tick.

Verification
------------

``tb_sched`` (``make test``, unit test ``sched``) writes two random banks over
the config bus from its own entry encoder and SECDED encoder, starts bank 0
and checks every tick against a reference walk of the image: each
``inj_cmd_o``, ``decision_slot_o`` and power entry with its fields on its
instant, ``mode_o``, ``bank_o``, ``cycle_last_o``, the stop status and the
ticks of ``branch_now_o`` with ``branch_instant_o``. The testbench keeps the
network's mode apart from the tile's and drives the agent's outputs from its
own model. A monitor model reads random entries through the RX walker port
throughout and checks each response's tick, data and error flag.

It covers mode changes by context, including context changes on the branch
instant itself, a commit arriving on tick 2 of cycle ``n - 1`` together with
a forced mode switch, a commit arriving on the last tick of cycle ``n - 2``
while the other bank is reloaded, a commit whose cycle has passed, missing
decisions, and stopped cycles in which the copy arrives early, on the tick
before the branch instant, after it, never, or is refused. It covers an
eight-entry chain with its branch instant at the limit of rule 4 and its last
entry taken, into a mode whose first TX entry is at tick 0, a rejoin into a
mode the network switched to, a commit reaching a stopped tile, a rejoin in
cycle ``n - 1`` of a commit, the latest rejoin of Stop and rejoin, a power
entry of the stale mode handed on after an early rejoin decision, and the
densest lists that source rule 1 allows with the RX walker asking for the
port whenever the scheduler does.
Every image marks about a quarter of each mode's buffers in ``tx_pairs`` and
follows most entries of a marked buffer with a partner entry of the same
buffer, and ``rx_pairs`` holds the complement, which must not reach the TX
side. The ``paired`` and ``copy`` marks of every fire are checked against the
reference's marking of the list. The run must show at least 50 copy B fires,
a copy B behind a power entry, two pairs of one buffer in one cycle, marking
changes at mode switches and at a commit, and three starts issued between a
copy A and its copy B into a bank whose first TX entry is marked.
It also covers single-bit errors corrected in use and written back, a config
read of a corrupted entry with a raw read of its check bits, a refused raw
write, an uncorrectable TX entry, an uncorrectable entry read by the RX
walker, an overrun and a restart that clears them, and eleven schedule
faults. Four late starts close the run: the epoch passes unseen, the time is
set on tick 0, the last tick or a random tick of a later cycle, and the first
waiting cycle hears nothing, a refused copy, a copy after the branch instant
or a good copy. Every tick of the waits is checked against the reference for
no fire, no power entry or decision slot, mode 0, the stop status and
``running_o``, ``active_o`` and ``waiting_o``, and the tile must join in the
network's mode at the boundary after its first usable decision. A cycle
watchdog ends a hung run.

Known limits
------------

A branch read goes ahead of the TX walker on the port. When a stopped or
waiting tile reads its rejoin header and first chain entry during a run of
power entries two ticks apart, the walker falls behind, a power entry is
reached after its instant and ``overrun_o`` is set. ``tb_sched`` with
``+SEED=4`` meets this in its first late start: the rejoin's reads on ticks
48 and 51 of cycle 11 delay the densest list, and the run fails with an
overrun on tick 58. The same run fails in the same way with the scheduler RTL
from before the replication marking, whose testbench images drew other
timings and did not meet the case. Seeds 1 to 3 and 5 to 10 pass.
