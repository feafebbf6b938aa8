Register block
==============

``ppn_regs`` is the APB4 slave of the block. It holds the global registers,
reaches the per-tile RAMs and route tables over the config bus, decides starts
and bank commits, and drives the control broadcast ``ctl`` to every tile. The
register map itself is given in the interface specification (APB registers).

========================  ======================================================
sub-module                contents
========================  ======================================================
``ppn_regs``              APB access sequence, decode, global registers, config
                          bus, loaded flags, interrupts
``ppn_regs_commit``       time view, start and commit decision, network state,
                          epoch, broadcast pipeline
``ppn_regs_route_check``  three-stage BE route check
``ppn_regs_counters``     tile status stage, per-tile counters, status summaries
========================  ======================================================

Access timing
-------------

Every transfer has a setup phase, in which the address is decoded and
registered. The access phase then takes the number of cycles below, where
``d`` is the addressed unit's answer time (cycles from the request reaching
the tile to its acknowledge, at least 1). PREADY is low for the other cycles
of the access phase.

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
therefore refused. Accepted targets are extended to 44 bits on the broadcast.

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

A bank is protected (writes into its entries, windows, GUARD_ROOT entries and
CYCLE_LEN end with PSLVERR) while it is the active bank of a starting or
running network, and while it is the target of a pending commit. BE routes are
never protected. Reads are never refused for protection.

A pending commit completes when every tile reports ``bank_valid`` with the new
bank. ACTIVE_BANK then changes, COMMIT_PENDING clears and IRQ_STATUS.COMMIT_DONE
is set. A completed start sets COMMIT_DONE as well. COMMIT_AT_CYCLE reads the
target of the last accepted commit, and zero before the first one.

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

Every tile status input is registered once. GUARD_VIOLATIONS, BE_DROPS,
COLLISIONS and ECC_CORRECTED count the ``guard_event``, ``be_drop``,
``collision`` and ``ecc_corrected`` pulses and stop at 0xFFFF. An event on the
tick a counter is cleared counts as the first after the clear. The
``route_error`` pulse is not counted.

IRQ_STATUS.TT_STOPPED and CUT_OFF are set on a rising edge of any tile's
``tt_stopped`` or ``cut_off``. A level that stays high does not set the bit
again after it was cleared. An event and a write of one to the same bit on one
tick leave the bit set. FAULT_LOG and AMBIGUOUS are never set, and FAULT_LOG
and FAULT_LOG_COUNT read zero, until diagnosis is built.

Assertions
----------

The block checks APB sequencing (PENABLE only with PSEL, an access phase after
every setup phase, address, direction, data and strobes stable while PREADY is
low), one config request at a time and acknowledges only while one is
outstanding, a commit or start broadcast exactly ``CtlLatency`` cycles after
an accepted write and only then, and a change of ACTIVE_BANK only when every
tile reports the new bank.

Verification
------------

The unit test ``tb_regs`` (``make test TEST=regs``) runs the block against a
model of sixteen tiles. The tiles answer config requests after random delays,
keep a common time base that starts, counts and wraps like ``ppn_time``, and
arm and switch commits like ``ppn_sched``. Knobs hold back a tile's running or
bank report, invalidate or skew a tile's time, move the cycle count to just
below 2^32, and drive events and levels. The test ends with a NoC reset in the
middle of a config read and with accesses in the first cycle after a reset. A
monitor checks every ``ctl`` field on every edge against the APB accesses that
completed ``CtlLatency`` edges before. BE route verdicts come from the C
model's route rule (``ppn_model_route_ok``).
