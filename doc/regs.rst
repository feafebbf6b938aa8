Register block
==============

``ppn_regs`` is the APB4 slave of the block. It holds the global registers,
reaches the per-tile RAMs and route tables over the config bus, decides starts
and bank commits, and drives the control broadcast ``ctl`` to every tile. It
also keeps the fault log, the settings and status of diagnosis and recovery,
the per-resource fault counters and event table, and the memory scrub. The
register map itself is given in the interface specification (APB registers).

========================  ======================================================
sub-module                contents
========================  ======================================================
``ppn_regs``              APB access sequence, decode, global registers, config
                          bus and its sharing with the scrub, loaded flags,
                          interrupts
``ppn_regs_pkg``          register offsets, interrupt bits, reset values
``ppn_regs_commit``       time view, start and commit decision, network state,
                          epoch, broadcast pipeline
``ppn_regs_route_check``  three-stage BE route check
``ppn_regs_counters``     tile status stage, per-tile counters, status summaries
``ppn_regs_fault_log``    16-entry fault log and its drop counter
``ppn_regs_mgr``          diagnosis settings, evaluation ticks, manual fence,
                          diagnosis status, FAULT_COUNT and FAULT_EVENT
``ppn_regs_scrub``        scrub walk, spacing, results
========================  ======================================================

Ports
-----

=======================  ===  ==============================================================
port                     dir  meaning
=======================  ===  ==============================================================
``clk_i``                in   NoC clock, also PCLK
``rst_ni``               in   NoC reset, active low, asynchronous
``apb_req_i``            in   APB4 request (type parameter ``apb_req_t``)
``apb_rsp_o``            out  APB4 response (type parameter ``apb_rsp_t``)
``irq_o``                out  ``irq_noc``
``cfg_req_o``            out  config-bus request, a one-tick pulse from a register
``cfg_rsp_i``            in   config-bus response, registered once in ``ppn_top``
``ctl_o``                out  control broadcast to every tile
``tile_stat_i``          in   tile status, ``ppn_tile_stat_t`` per tile, not registered
                              in ``ppn_top``
``tile_time_i``          in   tile time bases, with ``tile_time_valid_i``
``pwr_timeout_o``        out  PWR_TIMEOUT to every ``ppn_pwr``
``mgr_cfg_o``            out  ``ppn_mgr_cfg_t`` with weight, decay, threshold, margin, both
                              evaluation ticks, and the manual fence pulses with their id
``event_table_o``        out  FAULT_EVENT, ``[MaxRes][CtxW]``, to ``ppn_recover``
``records_i``            in   failure records taken by diagnosis this tick (``RecordsW``
                              bits, 4 by default and 5 in ``ppn_top``)
``named_valid_i``        in   diagnosis names a resource, with ``named_res_i`` and
                              ``named_cls_i`` (monitor result code)
``group_valid_i``        in   diagnosis reports an ambiguity group, with
                              ``group_count_i`` (2 or 3) and ``group_ids_i`` (three ids)
``susp_addr_o``          out  suspicion readout address (DIAG_SUSP_SEL)
``susp_i``               in   suspicion of ``susp_addr_o``, one tick later
``charged_valid_i``      in   an evaluation, with ``charged_i``, the resources charged
``log_i``                in   ``ppn_log_t`` fault log entry, at most one per tick
``fence_i``              in   recovery's fence vector
``fenced_i``             in   pulse when recovery applies a fence
``refused_i``            in   pulse when recovery refuses a fence
``ambiguous_i``          in   pulse when recovery logs a new ambiguity group
``context_i``            in   the manager's latched context, with ``mode_i``
=======================  ===  ==============================================================

Access timing
-------------

Every transfer has a setup phase, in which the address is decoded and
registered. PWDATA and PSTRB are stable from the setup phase, so their checks
(the strobes of a write, the resource id of FENCE_SET and FENCE_CLEAR, and the
COMMIT_AT_CYCLE margin) are made and registered there as well. Only these
registered results, qualified by PENABLE, reach PSLVERR and the write enables.
The access phase then takes the number of cycles below, where ``d`` is the
addressed unit's answer time (cycles from the request reaching the tile to its
acknowledge, at least 1). PREADY is low for the other cycles of the access
phase.

=======================================  ============================================
access                                   access-phase cycles
=======================================  ============================================
global register, TILE_STAT, counters     1
SCHED_ENTRY +0 or +4 write (staging)     1
refused write, unmapped address, PSTRB   1
SCHED_ENTRY, WINDOW, GUARD_ROOT access   5 + ``d``
BE_ROUTE read                            5 + ``d``
BE_ROUTE write, refused by the check     5
BE_ROUTE write, accepted by the check    8 + ``d``
=======================================  ============================================

A config-bus access that finds a scrub read outstanding waits for that read's
acknowledge and issues its own request on the next cycle, which adds at most
the time of one scrub read (``d + 4`` cycles).

A config-bus access issues a one-cycle request from a register on the cycle
after the first access cycle. ``ppn_top`` adds one register stage toward the
tiles and one back, and the answer is registered once more before PREADY
rises. Only one request is outstanding because APB itself has one transfer at
a time.

The two SCHED_ENTRY staging words are shared by every tile and entry. A write
at +8 writes whatever was staged last, so software must write +0, +4 and +8 of
one entry in that order without another entry write in between. A write at +C
ends with PSLVERR because check bits are never written by software. Reads at
+0, +4 and +8 each make a config read of the whole entry, and +C makes a raw
read that returns the stored check bits in bits 7:0.

Writes to a read-only register end with PSLVERR and change nothing.

PREADY is low while the NoC reset is asserted. A master that holds an access
phase across the reset has it taken as its own setup phase after the reset,
so the transfer completes one cycle later than a normal one, with the
registers in their reset state. An outstanding config request is lost with
the reset and is issued again.

Time view and commit decision
-----------------------------

The cycle, tick and time registers, and the commit decision, use the time base
of the lowest-numbered tile whose time is valid. That tile's ``ppn_time_t`` is
taken through one register stage to shorten the path from the tiles. The
registered value is one tick old, so it is stepped forward the way
``ppn_time`` steps. ``now`` is incremented, and the tick wraps to zero with the
cycle count incremented when the registered tick has reached the last tick of
the bank that tile reported. Every read and every commit decision therefore
sees the values of the tick on which the access completes.

A COMMIT_AT_CYCLE write completes in its first access cycle, so firmware can
place it on a chosen tick. The written value is the low 32 bits of the target
cycle. The target is the first cycle at or after the current one whose low 32
bits match, and the commit is accepted when ``n - 2 - cycle``, taken as a
signed 32-bit number, is not negative. A target more than 2^31 cycles ahead is
therefore refused. The margin is computed in the setup phase against the cycle
that the view will show on the next tick, which is the access tick, so the
decision is the same as one made on the access tick itself. Accepted targets
are extended to 44 bits on the broadcast.

The decision also requires a running network, no pending commit, SCHED_BANK_SEL
different from the active bank, and that bank loaded on every tile with a
CYCLE_LEN from 64 to 2^20. A write while the network is stopped is the start,
which needs only the last two conditions. A write while the network is
starting is refused.

Network state
-------------

The block is stopped after reset. An accepted start makes it starting, and it
becomes running once every tile reports ``running`` and ``bank_valid`` with
the started bank. RUNNING and ACTIVE_VALID are set together, and ACTIVE_BANK
reads zero until then. Only a NoC reset returns the block to stopped.

A bank is protected (writes into its entries, windows, GUARD_ROOT entries,
CYCLE_LEN and EVAL_TICK end with PSLVERR) while it is the active bank of a
starting or running network, and while it is the target of a pending commit.
BE routes are never protected. Reads are never refused for protection.

A pending commit completes when every tile reports ``bank_valid`` with the new
bank. ACTIVE_BANK then changes, COMMIT_PENDING clears and
IRQ_STATUS.COMMIT_DONE is set. A completed start sets COMMIT_DONE as well.
COMMIT_AT_CYCLE reads the target of the last accepted commit, and zero before
the first one.

The epoch is the time master's ``now`` on the tick its ``running`` output rises
after a start, which is the tick on which cycle 0 begins.

Loaded banks
------------

Thirty-two flags record, per tile and bank, that a SCHED_ENTRY or WINDOW write
has been acknowledged without error since the last NoC reset. STATUS.LOADED0
and LOADED1 are the AND of the flags of every tile. GUARD_ROOT and BE_ROUTE
writes do not load a bank.

Control broadcast
-----------------

``ctl`` leaves a three-register pipeline, so a tile samples a start, commit,
RESYNC or GUARD_CLEAR pulse on the third rising edge after the edge on which
the APB access completed. ``ppn_top`` adds no stage. The settings
(``cycle_last0``, ``cycle_last1``, ``guard_cut_cycles``, ``be_stall_limit``)
enter one stage later because they come from registers, which gives them the
same latency. Out of reset ``cycle_last`` is all ones, which matches a
CYCLE_LEN of zero. The upper twelve bits of the commit target are completed in
the second stage.

Route check
-----------

A BE_ROUTE write is walked in three pipeline stages of four codes each, with
the absolute first hop in the first stage. A route is refused when a hop leaves
the mesh, a west hop follows any other hop, no eject code is among codes 1 to
12, a code after the eject is not zero, bits 31:26 are not zero, or the walk
ends elsewhere than tile ``d``. For ``d`` equal to the tile's own id, and for a
``d`` beyond the mesh, only zero is accepted.

Counters and interrupts
-----------------------

Every tile status input is registered once. The fourteen per-tile counters
take an amount per tick: ``be_drops`` (0 to 7) for BE_DROPS, ``be_discards``
(0 to 10) for BE_DISCARDS, ``sched_errors`` (0 to 3) for SCHED_ERRORS, one for
each of ``ecc_corrected_entry`` and ``ecc_corrected_window`` for ECC_CORRECTED
(so two when both RAMs correct a word on one tick), and one for a pulse of
``guard_event``, ``collision``, ``mon_fail``, ``mon_overrun``, ``pwr_deny``,
``pwr_timeout``, ``decision_lost``, ``route_error``, ``be_reject`` and
``single_copy``. Each
counter adds its amount and stops at 0xFFFF. The amount of the tick a counter
is cleared becomes its new value. ``be_drop``, ``overrun`` and ``ecc_fatal``
are not counted here. PWR_STATE reads the registered ``quiescent`` level.

The tile makes ``sched_errors`` from three latches: the scheduler's overrun
and uncorrectable-entry flags and the guardian's uncorrectable-window flag.
Each latch adds one on the tick it rises, so a cause counts once until a start
(for the scheduler) or GUARD_CLEAR (for the guardian) clears it. The router
registers ``route_error`` and ``be_discards`` like its other event outputs,
and ``be_reject`` comes straight from the ejector, like the ejector's share of
``be_drops``. ``single_copy`` is the monitor's pulse for a replicated message
of which exactly one copy was published, and SINGLE_COPY at 0x513C is the
last word of the tile status block, so the block has no unmapped word left.

IRQ_STATUS.TT_STOPPED and CUT_OFF are set on a rising edge of any tile's
``tt_stopped`` or ``cut_off``. A level that stays high does not set the bit
again after it was cleared. POWER, MON_OVERRUN and DECISION_LOST are set by
the registered pulses of any tile. AMBIGUOUS, FENCED and FENCE_REFUSED are set
by the pulses of ``ppn_recover``. An event and a write of one to the same bit
on one tick leave the bit set. IRQ_STATUS.FAULT_LOG has no register bit and
reads the fault log's not-empty level.

Fault log
---------

The log is a 16-entry circular buffer of flops with its own pointers, because
``ppn_fifo`` refuses a write while full even when the entry at its head is
read on the same tick. A FAULT_LOG read removes the head on the tick it
completes, and an entry arriving on that tick is written into the freed place.
The valid bit is not stored. A drop sets the drop counter and pulses
FAULT_LOG_LOST one tick later.

Diagnosis and recovery settings
-------------------------------

``ppn_regs_mgr`` holds the weights, the evaluation ticks and DIAG_SUSP_SEL in
flops that drive ``mgr_cfg_o`` and ``susp_addr_o`` directly, so a write takes
effect on the tick after it completes. FENCE_SET and FENCE_CLEAR load
``fence_id`` and pulse ``fence_set`` or ``fence_clear`` for that one tick.
DIAG_RECORDS is a 32-bit saturating sum of ``records_i``. DIAG_NAMED and
DIAG_GROUP are loaded from the valid pulses. FAULT_COUNT is 80 saturating
16-bit counters, each incremented by ``charged_valid_i`` with its bit of
``charged_i``. FAULT_EVENT is 80 byte registers, all driven out on
``event_table_o``. FENCED and CONTEXT read their inputs without a register.

Scrub
-----

The scrub holds a 16-bit walk position (tile, RAM, bank, index, index
fastest), a tick timer and a busy flag. It issues a read when it is enabled,
its timer has run out, its previous read has been answered, and the APB
sequence neither wants a config request on that tick nor has one outstanding.
APB therefore wins a tie, and an APB access that finds a scrub read
outstanding waits for it as given under Access timing. The timer is loaded
with INTERVAL minus one on each issue.

A scrub read is a normal config read (``addr`` bit 11 clear), so the tile
corrects and writes back a single-bit error on its own. The config response
carries no flag for a corrected word, so the scrub counts a correction when
the scrubbed tile reports one from the RAM that was read on the tick of the
acknowledge (``ecc_corrected_entry`` for a schedule entry and
``ecc_corrected_window`` for a guard window, as registered by
``ppn_regs_counters``). ``ppn_sched_ram`` and ``ppn_guard_walk`` raise their
pulse on the tick their config response leaves the tile. ``ppn_top``
registers the response once and passes ``tile_stat`` without a register, so
the two meet on that tick. Each RAM reads one word per cycle, so the pulse of
the RAM that was read belongs to the scrub's read alone, and a walker
correction in the tile's other RAM on that tick is not counted by the scrub.
An uncorrectable word is answered with ``cfg_rsp.err``, and the scrub then
counts it, loads SCRUB_LAST and pulses the SCRUB_FATAL interrupt.

Assertions
----------

The block checks APB sequencing (PENABLE only with PSEL, an access phase after
every setup phase, address, direction, data and strobes stable while PREADY is
low), one config request at a time and acknowledges only while one is
outstanding, that APB and the scrub never issue on one tick and that APB is in
its config state only with no scrub read outstanding, a commit or start
broadcast exactly ``CtlLatency`` cycles after an accepted write and only then,
and a change of ACTIVE_BANK only when every tile reports the new bank. The
fault log checks its count against its pointers and that it is never written
while full without a read, and the settings check that fence pulses never
coincide and name a resource below 80.

Verification
------------

The unit test ``tb_regs`` (``make unit-build-regs``, then ``Vtb_regs``) runs
the block against a model of sixteen tiles. The tiles answer config requests
after random delays, keep a common time base that starts, counts and wraps
like ``ppn_time``, and arm and switch commits like ``ppn_sched``. Knobs hold
back a tile's running or bank report, invalidate or skew a tile's time, move
the cycle count to just below 2^32, and drive events and levels. The test ends
with a NoC reset in the middle of a config read and with accesses in the first
cycle after a reset. A monitor checks every ``ctl`` field on every edge
against the APB accesses that completed ``CtlLatency`` edges before, and
likewise every ``mgr_cfg_o`` field, ``pwr_timeout_o``, ``event_table_o`` and
each fence pulse one edge after its write. BE route verdicts come from the C
model's route rule (``ppn_model_route_ok``).

A queue model of the fault log, kept by the monitor, checks every FAULT_LOG
and FAULT_LOG_COUNT read of the test. Directed cases cover pops in order, an
empty read, drops while full and their saturation, a clear of the drop count,
and a read and a new entry on one tick with the log full, partly full and
empty, followed by random traffic. The fourteen counters, the clear under
events and saturation (BE_DROPS with counts of seven, the five counters after
PWR_STATE together with their largest counts), PWR_STATE, each new interrupt
source with its enable and clear, DIAG_RECORDS, DIAG_NAMED, DIAG_GROUP, the
suspicion readout through a model of ``ppn_diag``'s port, FENCED, CONTEXT,
FAULT_COUNT (with a clear under charges and saturation) and FAULT_EVENT are
checked against values the testbench drives. SINGLE_COPY is also read at
its own offset after reset, after a run of pulses beside an unchanged
BE_REJECTS, and after the final NoC reset, which must clear a count. The
EVAL_TICK write rules are checked while running, while a commit is pending and
after it.

The scrub test injects single and double errors into the tile model, which
answers a double error with ``err`` and a single one with a pulse of the RAM
that was read on the tick of its response, as the tile RAMs do. It runs one
full walk and a few reads more, first with an interval of 37 ticks, then
disabled and resumed, then at speed while APB reads BE routes and guard roots,
other tiles' walkers report corrections, and the scrubbed tile's walker
reports corrections in the RAM the scrub is not reading. The test fails if no
such correction met a scrub acknowledge. Every scrub read is checked against
the walk order and the interval, and the counters, SCRUB_LAST and the
interrupt against the errors met. The write-back race lives in the tile RAMs
and is not modelled here. DIAG_RECORDS is not driven to saturation, which
would take 2^28 ticks.