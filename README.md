# Parapet-NoC

Parapet-NoC is a time-triggered network on chip for sixteen tiles. It is a
4x4 mesh of 64-bit source-routed links. Scheduled (TT) messages cross it
bufferless with zero jitter, and best-effort (BE) wormhole traffic uses the
link cycles the schedule leaves free. Each tile port has its own AXI4 clock.
Firmware loads and switches schedules through one APB4 port.

```
                 APB4 (clk_noc)                     tile AXI4 ports (aclk[t]), Q-channel, perf level
                      |                                  |
                 +----------+   config bus, control   +--------------------------------+
                 | ppn_regs |------------------------>| ppn_tile x16                   |
                 +----------+                         |  ppn_ni: AXI4 slave, async     |
                   ^      |  settings, event table     |    FIFOs, TX/RX buffers, BE    |
                   |      v                            |    queues, injector, ejector   |
   +---------------------------------+   reports      |  ppn_sched: banks, walker,     |
   | manager (attached at tiles 5/10)|<---------------|    branch chain                |
   |  ppn_diag: suspicion, naming    |   decisions    |  ppn_mon: expectations, fault  |
   |  ppn_recover: fences, fault     |--------------->|    classes, tile report        |
   |    field, fault log             |   fences       |  ppn_agree agent: decision in  |
   |  ppn_agree manager: context,    |--------------->|  ppn_time: global time, sync   |
   |    decision word                |                |  ppn_guard: windows, cut-off   |
   +---------------------------------+                |  ppn_pwr: Q-channel, perf level|
                                                      |  ppn_router: 5 ports, TT 2-cycle|
                                                      |    path, BE 2 VCs x 4 flits    |
                                                      +--------------------------------+
                      tile 0 -- tile 1 -- tile 2 -- tile 3
                        |         |         |         |
                      tile 4 -- tile 5 -- tile 6 -- tile 7        links: 64-bit flits,
                        |         |         |         |           one per cycle each way
                      tile 8 -- tile 9 -- tile 10 - tile 11
                        |         |         |         |
                      tile 12 - tile 13 - tile 14 - tile 15
```

## Features

- 4x4 mesh, five-port routers, thirteen 2-bit turn codes per route (up to
  twelve hops), so recovery routes can detour.
- TT path bufferless, two cycles per router, absolute priority at every
  output, collisions detected.
- BE wormhole switching with two virtual channels of four flits, credits,
  recovery from a lost flit.
- Per-tile linked schedules in two SECDED-protected banks of 1,024 entries,
  bank commit at a named cycle, injection on the exact global tick.
- Injection guardian with its own SECDED-protected copy of the transmit
  windows, cut-off after violations in consecutive cycles.
- 64-bit global time in every tile, started by a compensated sync broadcast
  and rechecked every cycle.
- Tile side: AXI4 slave with INCR, FIXED and WRAP bursts behind asynchronous
  FIFOs; TX buffers published whole, RX buffers read atomically.
- Receive monitor in every tile: each expected message gets one result (good,
  omission, corruption, delay, misroute), every unexpected arrival one
  misroute, and good arrivals vouch for local time.
- Tile reports twice per cycle over disjoint routes to two manager
  attachments; diagnosis by suspicion counters charged along failed paths and
  cleared by good ones, naming one resource or an ambiguity group of up to
  three; recovery fences the named resource and raises its fault event into
  the context, so a detour mode runs from the next boundary.
- Agreement: events from every tile reach the manager, which sends the
  decision twice; a tile that misses it stops TT and rejoins in the
  decision's mode.
- Per-tile AMBA LPI Q-channel controller and a four-phase performance-level
  handshake, driven by POWER schedule entries.
- APB4 registers with fault log FIFO, per-resource fault counters,
  interrupts for every source and background scrub of the schedule and window
  RAMs.
- C reference model over DPI that compiles schedule text into bank and window
  images, enforces the schedule rules, simulates TT flits hop by hop under a
  fault, and predicts monitor results, reports, localization and the mode
  sequence.

The specification of ports and registers is [doc/interface.rst](doc/interface.rst).
The register header for software is [sw/ppn_regs.h](sw/ppn_regs.h).

## Use

Tools: Verilator 5, slang, Yosys with read_slang, SymbiYosys with Yices and
ABC, Python 3, gcc and zlib. `.ci/run` installs the Debian packages it needs.

```
make test                         # every unit, model and top-level test but the long ones (CI runs this)
make test TEST=tt_latency SEED=1  # one test
make test COVERAGE=1              # the same, instrumented for coverage
make coverage                     # line, branch and cover-point figures of the last make test COVERAGE=1 (not in CI yet)
make lint                         # Verilator -Wall and slang on each shipped build
make elab                         # Yosys: no latch, loop, undriven or multiply driven net
make formal                       # SymbiYosys proofs of the guardian and one router (CI runs this, about 2 min)
make formal-mesh                  # bounded proof of a 2x2 router mesh (not in CI, about 5 min)
make mutants                      # deliberate one-line faults against each unit's test
make model                        # Murphi models of agreement and bank commit (not in CI)
make synth                        # ASAP7 synthesis and OpenSTA at the slow corner (not in CI, about 1.5 h)
make synth-macros                 # the RAM wrappers' macro branches against their behavioural model (not in CI)
```

`make test` leaves out the tests marked `long` in dv/tb/tests.txt; today that
is `fault_sweep`, which `make test TEST=fault_sweep` runs in eight shards side
by side.

## Measured results

| figure | specification | measured | make target |
|---|---|---|---|
| latency, 7 routers and 10 flits | at most 36 ticks | 29 ticks, equal to the formula | `make test TEST=tt_latency SEED=1` |
| jitter of scheduled messages under full BE load from every tile, 200 cycles | zero | zero: every RX read's arrival stamp equals the formula's tick and the tail seen on the eject link plus 4 ticks (7,131 reads, 21,049 messages followed to publication) | `make test TEST=tt_latency SEED=1` |
| BE packets lost in that run (5,353 sent) | none unless counted in BE_DROPS | none | `make test TEST=tt_latency SEED=1` |
| latency, twelve-hop detour, 13 routers and 10 flits | formula | 41 ticks, equal to the formula | `make test TEST=detour12 SEED=1` |
| mode switches, 46 cycles with 44 events at random ticks | every tile within one cycle of the agreed event, no message lost, duplicated or under mixed modes | 17 switches, each on one boundary at every tile; 6,618 messages on their ticks, none lost or duplicated | `make test TEST=mode_switch SEED=4` |
| fault sweep, 320 single permanent faults (drop, corrupt, delay, misroute at 16 tiles, 16 routers, 48 links) | at least 99% detected within two cycles, at least 90% localized exactly within eight, the rest in groups of at most three | 320 of 320 detected in the fault's first cycle, 320 of 320 named exactly after two cycles, every run agreeing with the model; 1,214 s in eight shards side by side | `make test TEST=fault_sweep` (seed 1, eight shards, the shards and the table run by hand on a build of this tree) |
| cells, area (macros included) | none given | 2,556,004 cells, 514,219 um2, 96 RAM macros | `make synth` (RTL of commit 17cc438) |
| worst setup slack at 333 MHz, slow corner, before placement | no negative slack | clk_noc +224 ps, every aclk +767 ps, no failing endpoint | `make synth` (RTL of commit 17cc438) |
| CI time on 8 cores | about 30 minutes | 2,552 s (43 minutes) while the machine also built two testbenches and ran the fault sweep: lint, elab, `make test` instrumented for coverage (58 passed, 1 known failure, fault_sweep not run), six formal proofs and 30 mutants, then a failing `make coverage`, which has since left `.ci/run` (known issues) | `.ci/run` on a clone of commit 36f10e4 |

The latency formula and its fixed delays are in doc/interface.rst, section
"Scheduled transmission and latency". The synthesis figures come from a run
on the RTL before the RAM macro branches gained their hold registers (3,920
register bits more) and before the handshake ports were timed; doc/synthesis.rst
gives the worst paths. No layout has been run, so no power figure is claimed.

## Known issues

- fault_sweep is marked long and left out of CI's `make test`, because its
  320 runs take about 20 minutes on eight cores.
- The C model does not yet know the report's stopped bit, by which diagnosis
  treats the resources charged by a tile that missed both decision copies as
  good. For such a tile the model still predicts that it is named and fenced,
  and the directed agreement tests keep DIAG_THRESHOLD at 255.
- A tile that stays stopped for two cycles in a row sends no report in the
  second, so the omissions of its first stopped cycle are charged. A stop on
  the path of a real fault hides that fault's charge for one evaluation.
- After FENCE_CLEAR, diagnosis at its default settings names the cleared
  resource again from the reports of its fenced cycles, and recovery fences it
  again. The specification says so, but firmware that clears a fence must
  expect it.
- A NoC reset alone while a tile's Q-channel is in Q_REQUEST raises qreqn
  before the answer, against the LPI rules; the clock controller should be
  reset with rst_noc_n (power controller document, section Reset).
- `make formal` proves the router's credit, drop and VC ownership properties
  without bound at 4-flit VCs, its worm properties (whole, in order, on route)
  without bound only at 2-flit VCs, and switch progress only by bmc to 16
  cycles. Fences, the worm timeout and closing tails are outside the router
  proofs. The 2x2 mesh has only a bmc of 8 steps (`make formal-mesh`, not in
  CI). The testbench document, section Formal, lists what each proof states.
- `make coverage` runs in CI after the instrumented `make test`, and it holds
  every unit directory of rtl/ to the specification's 90% as well as the whole.
  Its figures have not been measured on this tree: the last instrumented run
  that completed (`make test` instrumented, then `make coverage`) predates the
  fixes and gave 95.0% of lines and 97.2% of branches over rtl/, with rtl/common
  at 78.0% and rtl/ni at 89.8% of lines, and 41 of 48 cover points. Five of the
  six points that stayed at zero were switched off by the testbench's own
  assertion control while a fault was forced; ecc_double_bit had no test until
  ecc_walk_fatal, which has not run yet. The constant functions of the CRC and
  SECDED blocks are excluded from the line figures (dv/coverage/exclusions.tsv).
  No test of rtl/ni has been added, so `make coverage`, and with it CI, is
  expected to fail on rtl/ni's lines until its unit test reaches more of them.
  The top-level testbench counts lines and branches of rtl/top only; every
  other unit is counted by its own unit test.
- Layout (`make pnr`) does not exist yet.
- `make synth` has not been rerun since the RAM macro branches gained hold
  registers, the handshake ports were timed and the NI's publish enable took
  the monitor's class; the figures above are from the earlier RTL.
- Mutants: 30 rows, 20 of them on control lines, more than the half the
  specification asks. In the last `.ci/run` every row was killed except M06 and
  M19, which are waived as equivalent (dv/mutants/waivers.tsv).
