# Parapet-NoC

Parapet-NoC is a time-triggered network on chip for sixteen tiles. It is a
4x4 mesh of 64-bit source-routed links. Scheduled (TT) messages cross it
bufferless on exact ticks of a global schedule, with zero jitter, and
best-effort (BE) wormhole traffic uses the link cycles that the schedule
leaves free. The block switches among precomputed schedules by agreement of
all tiles, and it finds, localizes and fences a faulty tile, router or link
while the network keeps running. Each tile port has its own AXI4 clock, and
firmware loads and switches schedules through one APB4 port. This is
version 1.0.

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

- A 4x4 mesh of five-port routers. A route is thirteen 2-bit turn codes, enough
  for twelve hops, so recovery routes can detour.
- TT flits cross each router bufferless in exactly two cycles, with absolute
  priority at every output. Two TT flits that meet at one output are a
  collision, which a fixed port order resolves and COLLISIONS counts.
- BE wormhole switching with two virtual channels of four flits per input and
  credit flow control. A lost BE flit costs one packet and no credit, because
  routers close broken worms with a poisoned tail and restore idle credit
  counts. The ejector reassembles packets per VC, so a packet cut on one VC
  never holds the other, and it writes packets into the receive queue as fast
  as they arrive on its link.
- BE packets for a tile in reset, or for a receive queue that has stalled past
  BE_STALL_LIMIT, are dropped, counted in BE_DROPS and credited, so BE traffic
  between other tiles keeps flowing.
- Per-tile linked schedules of TX, RX, branch and power entries in two
  SECDED-protected banks of 1,024 entries, with up to eight modes per bank
  (`eight_modes` runs an image with all eight), cycles of 64 to 2^20 ticks and
  messages of one to eight payload words with a CRC-32 tail. Every injection
  starts on its exact global tick.
- Bank commit at a named cycle (COMMIT_AT_CYCLE), refused with PSLVERR when it
  is less than two cycles ahead. A commit that meets a pending mode switch
  honors the switch.
- An injection guardian in every tile with its own SECDED-protected copy of
  the transmit windows. It blocks and counts every TT flit outside a window
  and cuts the tile off after violations in consecutive cycles or on a fence.
- A 64-bit global time in every tile, started by a sync broadcast with the hop
  delay compensated and rechecked every cycle. A tile takes a sync only from
  the time master, and its monitor reports any other sync-kind message as a
  misroute. A tile that loses time goes fail-silent. A tile that missed its start-up sync is brought in by RESYNC
  and joins through the next decision it hears.
- Every reset is asserted asynchronously and released through a two-flop
  synchronizer on its own clock.
- Tile side: an AXI4 slave with INCR, FIXED and WRAP bursts behind
  asynchronous FIFOs. TX buffers are published whole and RX buffers are read
  atomically, so a read never returns parts of two messages.
- A receive monitor in every tile gives each expected message one result
  (good, omission, corruption, delay or misroute) and each unexpected arrival
  one misroute. Good arrivals vouch for local time.
- Every tile reports twice per cycle, over disjoint routes, to the two manager
  attachments. Diagnosis charges suspicion counters along failed paths and
  clears them along good ones, and it names one resource or an ambiguity group
  of up to three. A one-flit transient stays below the threshold at the reset
  settings.
- Recovery fences a named resource at its router ports or its guardian and
  raises its fault event into the context, so the next decision selects the
  detour mode. In `detour_link` a link named in cycle 3 is detoured from
  cycle 5. A fence that would cut off the last working attachment is refused
  and logged.
- The fault-sweep image that the model generates sends a probe between every
  ordered pair of tiles (240 per cycle), so every resource lies on a probe path
  in every cycle and no two resources share one set of probe paths.
- Agreement: the event levels of every tile reach the manager, which sends the
  decision twice. A tile that has heard neither copy by its branch instant
  stops TT transmission and rejoins in the decision's mode.
- A per-tile AMBA LPI Q-channel controller and a four-phase performance-level
  handshake, both driven by POWER schedule entries.
- APB4 registers with a fault log FIFO, per-resource fault counters,
  interrupts for every source and background scrub of the schedule and window
  RAMs.
- Per-tile error counters for overruns and uncorrectable schedule words
  (SCHED_ERRORS), route errors (ROUTE_ERRORS), and BE flits and packets that
  routers and ejectors discard (BE_DISCARDS, BE_REJECTS).
- A C reference model over DPI. It compiles schedule text into bank and window
  images, refuses images that break the schedule rules and BE routes that
  break the west-first turn model, simulates TT flits hop by hop under a fault,
  and predicts monitor results, reports, localization and the mode sequence.
  The end-to-end CRC is zlib's `crc32`.

The ports and registers are specified in [Parapet-NoC interface
specification](doc/interface.rst). The register header for software is
[sw/ppn_regs.h](sw/ppn_regs.h), written by hand.

The units are described in [Router](doc/router.rst), [Network
interface](doc/ni.rst), [Scheduler](doc/sched.rst), [Injection
guardian](doc/guard.rst), [Time base](doc/time.rst), [Monitor](doc/mon.rst),
[Agreement](doc/agree.rst), [Diagnosis and recovery](doc/diag.rst), [Power
controller](doc/pwr.rst) and [Register block](doc/regs.rst). Verification is
described in [Reference model](doc/model.rst), [Top-level
testbench](doc/testbench.rst) and [Agreement and bank-commit
models](doc/agreement_model.rst), the flow in [Synthesis, layout and netlist
checks](doc/synthesis.rst), and the review of the plan in [Design
review](doc/design_review.rst).

## Use

Tools: Verilator 5, Verible, slang, Yosys with read_slang, SymbiYosys and eqy with
Yices, Bitwuzla and ABC, Python 3, gcc, ccache and zlib. `make model` needs
the Debian package rumur, and `make netlist-check` needs Icarus Verilog.
`.ci/run` installs the Debian packages it needs and fails on a missing tool.
Synthesis and layout use the OpenROAD flow, found through `FLOW_HOME`, and
OpenSTA on the path.

The commands that the specification names do the following:

- `make test TEST=tt_latency SEED=1` loads `dense.txt` on all 16 tiles with
  the firmware sequence and runs 200 schedule cycles while every tile sends
  BE packets as fast as its port takes them and reads its RX buffers. It
  prints one `LATENCY` line per scheduled message with the formula's latency
  and the measured one, and fails on any jitter or mismatch, or on a message
  of at most seven routers and ten flits that takes more than 36 ticks.
- `make test TEST=mode_switch SEED=4` writes slack and power events at the
  tiles' cut-off ticks, at the branch instant and at random ticks, and sets
  and clears a manual fence whose fault event selects a detour mode. It checks
  that every tile changes mode on one clock edge at the same cycle boundary,
  and that every message of each cycle's mode leaves its eject link exactly
  once, on its tick and with its mode tag.
- `make test TEST=fault_sweep` applies one permanent fault at a time, drop,
  corrupt, delay or misroute, at each of the 16 tiles, 16 routers and 48
  links (320 runs in eight shards side by side). It prints a table of faults
  detected, localized exactly, left ambiguous and missed per kind and site
  type, with the mean and maximum cycles to each result, and lists every run
  that was missed or not named exactly. Every run must match the model, and
  the test fails unless the targets are met.
- The firmware's view is given by the testbench's APB tasks, which
  `firmware_sequence` calls with `modes.txt`:

  ```
  apb_write(SCHED_BANK_SEL, 1);
  load_image("modes.txt");
  apb_write(COMMIT_AT_CYCLE, n);
  poll(STATUS.ACTIVE_BANK == 1);
  apb_read(FAULT_LOG);   // valid (31), class (30:28), resource id (27:21), cycle (20:0)
  ```

  Between `load_image` and the commit the test also writes EVAL_TICK1 from
  the image, which `load_image` does not write.

The make targets:

```
make                              # make lint, make elab and make test
make lint                         # Verilator -Wall and slang on each shipped build, Verible format of rtl/ (CI)
make elab                         # Yosys: no latch, loop, undriven or multiply driven net (CI)
make test COVERAGE=1              # every unit, model and top-level test but the long ones, instrumented (CI)
make coverage                     # line, branch and cover-point figures of the last make test COVERAGE=1 (CI)
make formal                       # SymbiYosys proofs of the guardian, a router and a 2x2 mesh, the mesh cover task (CI)
make mutants COVERAGE=1           # deliberate one-line faults against each unit's test, eqy proofs of the waived ones (CI);
                                  # COVERAGE as in the last make test, so that its unit binaries are the baselines
make test                         # the tests of make test COVERAGE=1 without instrumentation
make test TEST=tt_latency SEED=1  # one test
make tb-build                     # the top-level testbench alone
make tb-run TEST=cold_start SEED=1  # one top-level test on that build, without the runner
make unit-build-sched             # one unit test binary, build/unit/sched/Vtb_sched
make formal-mesh                  # the 2x2 mesh proofs and cover task of make formal alone
make model                        # Murphi models of agreement and bank commit (not in CI)
make model-test                   # the C model's self-test alone (part of make test)
make model-cases                  # rewrites the generated cases of dv/tests/cases from the model
make model-sweep                  # the model's own prediction of the fault sweep (not in CI)
make model-transients             # one-flit faults of every kind and site in the model, about 4 minutes (not in CI)
make synth                        # ASAP7 synthesis of ppn_top and OpenSTA at the slow corner (not in CI, about 45 min and 11 GB)
make synth-macros                 # the RAM wrappers' macro branches against their behavioural model (not in CI)
make pnr UNIT=ppn_pwr             # one unit through the OpenROAD flow at both corners (not in CI)
make pnr-summary                  # one line per unit from the layouts made so far
make netlist-check                # the unit netlists from X in Icarus: every control output known after reset
make netlist-test                 # cold_start with units of tile 0 and the manager from their netlists
make netlist-test NETLIST_UNITS="ppn_tile ppn_diag ppn_regs"   # the same with the whole tile 0 and manager units
make clean                        # removes the build folder
bash .ci/run                      # CI: lint, elab, test COVERAGE=1, coverage, formal and mutants, with the time of each
```

`make test` leaves out the tests marked `long` in dv/tb/tests.txt. Today
that is `fault_sweep`, which `make test TEST=fault_sweep` runs in eight
shards side by side.

The layout is made unit by unit, because the whole block has about 2.6
million cells. Units past 40,000 cells are laid out at their submodules,
whose cells are given in Synthesis, layout and netlist checks, section
Cells and area per unit:

| unit | cells, one instance | layout units |
|---|---|---|
| ppn_ni | 100,820 to 101,969 | ppn_ni_axi, ppn_ni_txbuf, ppn_ni_rxbuf, ppn_ni_beq (twice), ppn_ni_exec, ppn_ni_inject, ppn_ni_eject |
| ppn_regs | 52,374 | ppn_regs_mgr, ppn_regs_counters, ppn_regs_fault_log, ppn_regs_commit, ppn_regs_scrub, ppn_regs_route_check |
| ppn_diag | 91,238 | ppn_diag_intake (1,625), ppn_diag_queue (12,246), ppn_diag_charge (16,307), ppn_diag_counters (17,951, twice), ppn_diag_eval (23,376) |

The unit counts are those of `make synth`, and the layout units' counts are
those of their own synthesis (`make pnr UNIT=<unit> PNR_TARGET=synth`).

## Measured results

Unless a row names another tree, the figures come from the RTL and tests of
this README's commit, run on a shared 8-core machine beside other work, with
the make target given. The second column gives the specification's target
as the customer's requirements state it.
Each row not met or not measured has a line under Known issues.

| figure | specification's target | measured | make target | status |
|---|---|---|---|---|
| clocks, full-size block, slow corner, before placement | NoC clock and every tile AXI clock at 333 MHz, no negative slack | clk_noc +442 ps, every aclk +872 ps, register to register +947 ps, no failing endpoint | `make synth` (RTL of commit 714c3b9) | met |
| latency, 7 routers and 10 flits | at most 36 cycles | 29 ticks, equal to the formula and the model | `make test TEST=tt_latency SEED=1` | met |
| jitter of scheduled messages under full BE load from every tile, 203 cycles | zero | zero: every RX read's arrival stamp equals the formula's tick and the tail seen on the eject link plus 4 ticks (7,143 reads checked, 0 mismatches) | `make test TEST=tt_latency SEED=1` | met |
| BE packets lost in that run (5,251 sent) | none given (the interface specification, sections Best-effort traffic and BE queues, says where a BE packet can be lost and which counter counts it) | none | `make test TEST=tt_latency SEED=1` | met |
| BE delivery at the ejector, packets of 1 to 8 words from one, two and six sources on one or both VCs to one tile that drains its receive queue | the ejector delivers at the link rate: at least 95% of the packets that arrive on the eject link reach the receive queue, and (the test's own rule) the eject link carries at least 95% of its free ticks when the offered load exceeds them | packets delivered against packets on the eject link 0.994 to 1.007 in every case. Under six sources the eject link carried 0.63 to 0.80 of its free ticks on one VC and 0.73 to 0.88 on two | `make test TEST=be_eject_rate SEED=1` | delivery met; eject link utilization under overload not met |
| latency, twelve-hop detour, 13 routers and 10 flits | the formula's tick | 41 ticks, equal to the formula | `make test TEST=detour12 SEED=1` | met |
| mode switches, 46 cycles with 44 events at random ticks | every tile within one schedule cycle of the agreed event, no message lost, duplicated or sent under mixed modes | 17 switches, each on one boundary at every tile. 6,618 messages on their ticks, none lost or duplicated | `make test TEST=mode_switch SEED=4` | met |
| firmware sequence and fault log | the customer's APB sequence, and `apb_read(FAULT_LOG)` returns the resource id, the fault class and the cycle | `firmware_sequence` passes: one entry, valid, with the model's class, the link's id and the naming cycle, and a second read returns zero. The cycle field holds bits 20:0 of the cycle count | `make test COVERAGE=1` (seed 1), in the CI run below | met |
| fault detection, 320 single permanent faults (drop, corrupt, delay, misroute at 16 tiles, 16 routers, 48 links) | at least 99% within two schedule cycles | 320 of 320 detected in the fault's first cycle, none missed | `make test TEST=fault_sweep SEED=1 JOBS=4` | met |
| fault localization, the same 320 faults | at least 90% exactly within eight cycles, the rest in groups of at most three, misses printed | 320 of 320 named exactly within four cycles (links after two, but three misrouted links after four, as the model also names them), none ambiguous or missed, every run agreeing with the model. 1,151 s with four shards at a time after a 520 s build, beside other work | `make test TEST=fault_sweep SEED=1 JOBS=4` | met |
| corner cases | an event on a branch point's own tick, a fault on the time master's tile, a fault on the diagnosis tile's router, a one-flit transient that fences nothing, a bank commit that meets a pending mode switch | `branch_tick_event`, `fault_master_tile`, `diag_router_fault`, `transient_tile` and `transient_link`, and `commit_switch` pass | `make test COVERAGE=1` (seed 1), in the CI run below | met |
| correctness invariants | every scheduled message arrives on its tick or is named in a fault report. Two scheduled flits never meet at one router output in a conflict-free schedule. Recovery BE routes obey the west-first turn model, and the model rejects any that do not | the agreement and latency tests check that every message of the cycle's mode leaves its eject link exactly once on its tick, and the fault tests compare diagnosis and recovery with the model's fault simulation. `mesh tt` proves no collision unbounded, and most tests end by requiring COLLISIONS zero at every tile. `model_rules` refuses `bad_be_westfirst.txt`, and `detour12` sees a route that goes north before west refused with PSLVERR. All pass | `make test COVERAGE=1` and `make formal FORMAL_JOBS=6`, in the CI run below | met |
| top-level, unit and model tests | self-checking, directed and random on fixed seeds, with backpressure, errors and reset under traffic, from random initial state, assertions on | 84 tests pass (top-level, unit and the model test) and `be_eject_rate` fails as a known failure. The fault sweep is run on its own (rows above) | `make test COVERAGE=1` (seed 1), in the eight-core CI run below | met |
| resets | each reset alone, in mid-traffic, and an access in the first cycle after each reset ends | the NoC reset and each tile's reset alone in mid-traffic, with an access on the first edge after the port's reset input rises, are among the 66 cover points hit. `noc_release` and `tile_release` pass at seeds 1 to 3: an APB read set up on the first edge after the release inside the block completes on the next edge, and an AXI write and read presented in the first cycle after it are accepted within the specification's bound of five tile and three NoC cycles, AW 2.0 to 2.7 and AR 4.3 to 5.7 tile cycles after the reset ends, never on the first edge. Their eight cover points are among the 75 hit | `make tb-run TEST=noc_release SEED=1` to 3 and `TEST=tile_release`; `make test COVERAGE=1` then `make coverage` for the older points | met, AXI within the specification's bound rather than on the first edge |
| lint | Verilator -Wall and slang on each shipped build, every waiver with a reason, RTL formatted with Verible | passes, 35 s. The Verible check was added after that run and passes with `make lint` on this tree | `make lint`, in the CI run below | met |
| elaboration | no unintended latch, combinational loop, undriven or multiply driven net | passes, 51 s | `make elab`, in the CI run below | met |
| coverage | 90% of the RTL's lines and branches, every exclusion with a reason, the test plan's cover points | rtl/ni lowest at 92.3% of lines and rtl/diag at 95.1% of branches, every directory at 90% or more. 75 of 75 cover points hit | `make test COVERAGE=1` then `make coverage`, in the eight-core CI run below | met |
| formal | no collision, guardian cut-off and credit safety on a 2x2 mesh, a bounded proof stating its depth | nine proofs pass: guard bmc 20 and unbounded, router credit and worm unbounded at 4-flit VCs, switch progress bmc 16, router bmc 8, and the mesh's TT, credit and cut-off proofs unbounded, with start-up syncs among their TT flits. The mesh cover task reaches its seven covers within 13 cycles. 195 s on six jobs in the CI run below. 361 s with 491 s of processor time on two cores at a load average of about 9, on an earlier tree with the same proofs | `make formal FORMAL_JOBS=6`, in the CI run below. `taskset -c 6,7 make formal FORMAL_JOBS=2` (an earlier tree) | met |
| mutants | 30 one-line RTL faults, each caught or proved equivalent, at most two waived | 28 of 30 rows killed by their tests. M06 and M19 survive and are proved equivalent by eqy (dv/mutants/waivers.tsv). 448 s on six cores | `make mutants COVERAGE=1`, in the CI run below | met |
| protocol models | agreement and bank commit model-checked in Murphi, a model past five minutes cut down | `agree` 859,082 states in 111 s and `commit_pipe` 1,382,016 states in 28 s, no error. Each of the seven runs with a rule undone found its counterexample within 15 s. The whole target took 3 min 21 s on two cores (Agreement and bank-commit models, section Results, which names no tree) | `make model` | met |
| CI, `.ci/run` on a clean clone, eight cores | aims at half an hour | lint 31 s, elab 43 s, test 703 s, coverage 0 s, formal 135 s, then mutants, about 25 minutes in all. Mutant M12 stopped the run as an error because its line had moved by five lines. The table now names the new lines of M11 and M12, and `bash dv/mutants/run.sh regs` then killed M11, M12 and M13, so 28 rows are killed and 2 proved equivalent. The whole run was not repeated after that commit | `JOBS=8 bash .ci/run` (commit c4b6d9b), then `bash dv/mutants/run.sh regs` | met for the steps run, not rerun whole after the mutant table fix |
| CI, `.ci/run` on a clean clone, two cores | aims at half an hour | passed in 71.4 minutes on commit f7b9579. A two-core run of this tree was killed with the rest of the machine's work when memory ran out, so it gave no figure | `JOBS=2 taskset -c 0,1 bash .ci/run` (commit f7b9579) | not met on that tree, not measured on this one |
| cells, area (macros included) | the full-size design synthesized and timed | 2,750,420 cells, 542,771 um2, 96 RAM macros. 46 minutes beside layouts and test runs, 11.0 GB | `make synth` (RTL of commit 714c3b9) | met |
| layout of ppn_pwr, 333 MHz, WC and BC corners | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | PASS: 674 cells, 72.7 um2, setup +1,410 ps (WC) and +1,785 ps (BC), hold +16.6 ps (WC) and +7.1 ps (BC), 605 of 605 nets routed, 0 DRC violations | `make pnr UNIT=ppn_pwr` (tree of commit 6b354df) | met |
| layout of ppn_agree_agent, as above | as above | PASS: 2,709 cells, 165.6 um2, setup +512 ps (WC) and +857 ps (BC), hold +23.2 ps (WC) and +6.0 ps (BC), 1,153 of 1,153 nets routed, 0 DRC violations | `make pnr UNIT=ppn_agree_agent` (tree of commit 6b354df) | met |
| layout of ppn_recover, as above | as above | PASS: 5,560 cells, 563.6 um2, setup +1,030 ps (WC) and +1,602 ps (BC), hold +15.6 ps (WC) and +6.0 ps (BC), 5,048 of 5,048 nets routed, 0 DRC violations | `make pnr UNIT=ppn_recover` (tree of commit 6b354df) | met |
| layout of ppn_agree_mgr, as above | as above | PASS: 3,646 cells, 170.4 um2, setup +778 ps (WC) and +979 ps (BC), hold +25.6 ps (WC) and +8.0 ps (BC), 1,609 of 1,609 nets routed, 0 DRC violations | `make pnr UNIT=ppn_agree_mgr` (tree of commit 6b354df) | met |
| layout of ppn_guard, as above | as above | PASS: 6,739 cells, 4,022.0 um2, setup +685 ps (WC) and +1,433 ps (BC), hold +40.2 ps (WC) and +2.4 ps (BC), 4,688 of 4,688 nets routed, 0 DRC violations, with the hold repair after detailed routing, which added 40 hold buffers to a routed layout at -14.4 ps on the window RAM's data inputs | `make pnr UNIT=ppn_guard` (tree of commit a49d995) | met |
| layout of ppn_sched, as above | as above | PASS: 9,825 cells, 7,847.0 um2, setup +97 ps (WC) and +674 ps (BC), hold +26.1 ps (WC) and +3.3 ps (BC), 7,894 of 7,894 nets routed, 0 DRC violations | `make pnr UNIT=ppn_sched` (tree of commit 9f038de) | met |
| layout of ppn_time, as above | as above | PASS: 2,552 cells, 256.0 um2, setup +314 ps (WC) and +775 ps (BC), hold +59.1 ps (WC) and +25.4 ps (BC), 1,985 of 1,985 nets routed, 0 DRC violations | `make pnr UNIT=ppn_time` (tree of commit bc599c6) | met |
| layout of ppn_router, as above | as above | PASS: 28,583 cells, 3,710.6 um2, setup +707.7 ps (WC) and +1,422.3 ps (BC), hold +49.8 ps (WC) and +19.7 ps (BC), 27,549 of 27,549 nets routed, 0 DRC violations | `make pnr UNIT=ppn_router` (tree of commit e3ba9e5, with the BE discard counts) | met |
| layout of ppn_mon, as above | as above | PASS: 19,115 cells, 2,276.1 um2, setup +141.3 ps (WC) and +683.1 ps (BC), hold +44.8 ps (WC) and +18.9 ps (BC), 16,901 of 16,901 nets routed, 0 DRC violations, with the RX walk asking for its next read from the response's pointer alone | `make pnr UNIT=ppn_mon` (tree of commit 64d2100) | met |
| layout of ppn_ni_axi, as above | as above | PASS: 2,407 cells, 271.3 um2, setup +559 ps (WC) and +902 ps (BC), hold +32.9 ps (WC) and +19.0 ps (BC), 2,261 of 2,261 nets routed, 0 DRC violations | `make pnr UNIT=ppn_ni_axi` (tree of commit 3698781) | met |
| layout of ppn_ni_txbuf, as above | as above | PASS: 1,096 cells, 800.5 um2, setup +925 ps (WC) and +1,069 ps (BC), hold +7.2 ps (WC) and +2.2 ps (BC), 867 of 867 nets routed, 0 DRC violations, with the hold repair after detailed routing, which added 84 hold buffers to a routed layout at -14.8 ps at BC on the RAM's chip enable | `make pnr UNIT=ppn_ni_txbuf` (tree of commit a49d995) | met |
| layout of ppn_ni_rxbuf, as above | as above | PASS: 15,610 cells, 2,457.9 um2, setup +294 ps (WC) and +725 ps (BC), hold +49.3 ps (WC) and +9.6 ps (BC), 14,908 of 14,908 nets routed, 0 DRC violations | `make pnr UNIT=ppn_ni_rxbuf` (tree of commit bc599c6) | met |
| layout of ppn_ni_beq, as above | as above | PASS: 18,775 cells, 2,278.4 um2, setup +62 ps (WC) and +642 ps (BC), hold +46.1 ps (WC) and +21.2 ps (BC), 17,779 of 17,779 nets routed, 0 DRC violations | `make pnr UNIT=ppn_ni_beq` (tree of commit bc599c6, detailed routing and the later steps rerun in the same build folder after two runs were stopped for memory) | met |
| layout of ppn_ni_exec, as above | as above | PASS: 13,015 cells, 1,608.2 um2, setup +243 ps (WC) and +752 ps (BC), hold +50.6 ps (WC) and +21.3 ps (BC), 12,334 of 12,334 nets routed, 0 DRC violations | `make pnr UNIT=ppn_ni_exec` (tree of commit 9ce9c4b) | met |
| layout of ppn_ni_inject, as above | as above | PASS: 9,939 cells, 844.6 um2, setup +441 ps (WC) and +806 ps (BC), hold +26.8 ps (WC) and +15.9 ps (BC), 8,539 of 8,539 nets routed, 0 DRC violations, the same figures as its first layout on the tree of 84b8453 | `make pnr UNIT=ppn_ni_inject` (tree of commit 7814a5b) | met |
| layout of the clock-crossing FIFOs of ppn_ni, as above, each Gray pointer within one receiving period | as above, and the skew between the bits of each pointer after routing | ppn_afifo_rcmd PASS: 2,371 cells, 320.2 um2, setup +1,314 ps (WC) and +1,738 ps (BC), hold +46.0 ps (WC) and +19.3 ps (BC), 0 DRC violations, worst pointer skew 58.7 ps. ppn_afifo_b PASS: 481 cells, 59.6 um2, setup +1,614 ps (WC) and +1,880 ps (BC), hold +49.9 ps (WC) and +22.4 ps (BC), 0 DRC violations, worst pointer skew 52.5 ps. Every net routed in both. ppn_afifo_wbeat and ppn_afifo_r: no result (detailed routing ended for lack of memory on the shared machine) | `make pnr UNIT=ppn_afifo_rcmd` and the like (tree of commit 293ce58) | met for two of four, not measured for ppn_afifo_wbeat and ppn_afifo_r |
| layout of ppn_ni_eject, as above | as above | PASS: 19,478 cells, 2,515.5 um2, setup +252.3 ps (WC) and +744.0 ps (BC), hold +53.6 ps (WC) and +22.8 ps (BC), 18,460 of 18,460 nets routed, 0 DRC violations, with `CollectReports` at 1 on an 80 um die with pins on M4 and M6, M5 and M7 | `make pnr UNIT=ppn_ni_eject PNR_TARGET=grt`, then `make pnr UNIT=ppn_ni_eject` (tree of commit adcd622) | met |
| layout of ppn_regs_mgr, as above | as above | PASS: 17,318 cells, 2,039.7 um2, setup +80 ps (WC) and +598 ps (BC), hold +20.6 ps (WC) and +20.5 ps (BC), 16,183 of 16,183 nets routed, 0 DRC violations | `make pnr UNIT=ppn_regs_mgr` (tree of commit a697ad3, whose RTL of the unit is that of this README, detailed routing and the later steps rerun in the same build folder after runs stopped for memory) | met |
| layout of ppn_regs_counters, as above | as above | PASS: 30,554 cells, 3,787.9 um2, setup +45.7 ps (WC) and +599.1 ps (BC), hold +54.2 ps (WC) and +18.7 ps (BC), 29,654 of 29,654 nets routed, 0 DRC violations | `make pnr UNIT=ppn_regs_counters` (tree of commit 6bb6dc9, whose RTL is that of this README) | met |
| layout of ppn_regs_fault_log, as above | as above | PASS: 2,799 cells, 415.5 um2, setup +1,259 ps (WC) and +1,705 ps (BC), hold +39.9 ps (WC) and +19.4 ps (BC), 2,517 of 2,517 nets routed, 0 DRC violations | `make pnr UNIT=ppn_regs_fault_log PNR_TARGET=grt`, then `make pnr UNIT=ppn_regs_fault_log` (tree of commit ef4067e) | met |
| layout of ppn_regs_commit, as above | as above | MISS after two attempts: no detailed route (stopped for memory at 14.6 GB and 12.2 GB). 6,462 cells in synthesis, setup after global routing -87.4 ps at WC on the RTL of this README (-267.8 ps before the time view's increments moved ahead of their registers). On the 158 um die with pins on M4 and M6, M5 and M7, global routing had no overflow, worst setup +171.3 ps and hold +21.5 ps over both corners, and the unit was not routed in detail | `make pnr UNIT=ppn_regs_commit` (RTL of this README, stopped in detailed routing), then `make pnr UNIT=ppn_regs_commit PNR_TARGET=grt` (tree of commit adcd622) | not met |
| layout of ppn_regs_scrub, as above | as above | PASS: 1,134 cells, 122.4 um2, setup +638 ps (WC) and +943 ps (BC), hold +47.2 ps (WC) and +19.9 ps (BC), 1,041 of 1,041 nets routed, 0 DRC violations | `make pnr UNIT=ppn_regs_scrub` (tree of commit 890a9c1) | met |
| layout of ppn_regs_route_check, as above | as above | PASS: 1,489 cells, 161.1 um2, setup +1,303 ps (WC) and +1,739 ps (BC), hold +44.6 ps (WC) and +19.2 ps (BC), 1,383 of 1,383 nets routed, 0 DRC violations | `make pnr UNIT=ppn_regs_route_check` (tree of commit 890a9c1) | met |
| layout of ppn_diag_intake, as above | as above | PASS: 2,781 cells, 186.9 um2, setup +530.1 ps (WC) and +884.3 ps (BC), hold +48.8 ps (WC) and +22.1 ps (BC), 2,201 of 2,201 nets routed, 0 DRC violations, on a 110 um die with pins on M4 and M6, M5 and M7 | `make pnr UNIT=ppn_diag_intake PNR_TARGET=grt`, then `make pnr UNIT=ppn_diag_intake` (tree of commit adcd622) | met |
| layout of ppn_diag_queue, as above | as above | PASS: 13,811 cells, 1,772.7 um2, setup +749.5 ps (WC) and +973.4 ps (BC), hold +36.1 ps (WC) and +16.1 ps (BC), 13,885 of 13,885 nets routed, 0 DRC violations | `make pnr UNIT=ppn_diag_queue` (tree of commit 6bb6dc9, whose RTL is that of this README) | met |
| layout of ppn_diag_charge, as above | as above | PASS: 18,552 cells, 2,146.5 um2, setup +137.9 ps (WC) and +1,229.0 ps (BC), hold +48.2 ps (WC) and +18.0 ps (BC), 17,902 of 17,902 nets routed, 0 DRC violations | `make pnr UNIT=ppn_diag_charge` (tree of commit 6bb6dc9, whose RTL is that of this README) | met |
| layout of ppn_diag_counters, as above | as above | PASS: 21,050 cells, 2,353.3 um2, setup +352.7 ps (WC) and +1,243.6 ps (BC), hold +51.0 ps (WC) and +21.2 ps (BC), 20,360 of 20,360 nets routed, 0 DRC violations | `make pnr UNIT=ppn_diag_counters` (tree of commit 6bb6dc9, whose RTL is that of this README) | met |
| layout of ppn_diag_eval, as above | as above | no result: on the 166 um die with pins on M4 and M6, M5 and M7, global routing had no overflow, worst setup +376.9 ps and hold +20.2 ps over both corners, and detailed routing was stopped three times in its first iteration, at 9.5, 13.6 and 9.1 GB, while the machine had less than 4 GiB free | `make pnr UNIT=ppn_diag_eval PNR_TARGET=grt`, then `make pnr UNIT=ppn_diag_eval` (tree of commit adcd622) | not measured |
| top-level test on netlists | the synthesized netlist passes one top-level test | `tt_latency` and `cold_start` pass with u_pwr, u_agent, u_time, u_guard, u_sched, u_router and the eight layout-unit instances of u_ni of tile 0, and the manager's u_recover, u_mgr and the layout units of u_regs and u_diag, from their synthesis netlists, every other instance from RTL. `tt_latency` checked 7,131 RX reads against the formula, 0 mismatches, 5,353 BE packets, none lost (build 1,567 s, run 95 s) | `make netlist-test NETLIST_TEST=tt_latency SEED=1`, then its binary with `+TEST=cold_start`. `cold_start` also by `make netlist-test SEED=1` with the same 26 units named in NETLIST_UNITS (RTL of commit bc599c6, netlist test of commit f73da47) | met for the units named, not measured for ppn_mon and the whole ppn_top |
| reset from X in Icarus | started from X, the netlist leaves reset with every control output known | 0 of 167 control fields left X in the synthesis netlists of the 27 layout units: ppn_router, ppn_sched, ppn_guard, ppn_time, ppn_mon, ppn_agree_agent, ppn_pwr, ppn_recover, ppn_agree_mgr and the eighteen layout units of ppn_ni, ppn_diag and ppn_regs | `make netlist-check` on the netlists of `make pnr PNR_TARGET=synth` (RTL of commit ad59901, of 64d2100 for ppn_mon and of 714c3b9 for ppn_ni_eject) | met for the 27 layout units, not measured for ppn_top |

The latency formula and its fixed delays are in the interface
specification, section Scheduled transmission and latency. Synthesis, layout
and netlist checks gives the worst paths of the synthesis run (section Worst
paths), the cells and area of each unit from its own synthesis (section Cells
and area per unit) and the layout flow with its port budgets (section
Layout). The per-directory coverage table in Top-level testbench, section
Coverage, is from an earlier tree than the figures above. No power figure is
claimed, and the specification states no power target.

## Known issues

Targets not met or not measured:

- The two-core CI figure (71.4 minutes) was taken on commit f7b9579, with
  other work on the machine's other six cores. It is over the half hour that
  CI aims at, and `.ci/run` has not been timed on two cores since. The last
  six-core run, on this tree, took 22.5 minutes beside two layouts, and
  tests have been added since the two-core run. A two-core
  run of an earlier tree of this release was stopped when the kernel ended a
  compiler job for lack of memory beside two layouts, so it gave no figure.
  No clean eight-core run was made on this tree.
- Layout (`make pnr`): ppn_pwr, ppn_agree_agent, ppn_agree_mgr, ppn_recover,
  ppn_guard, ppn_sched, ppn_time, ppn_router, ppn_mon, ppn_ni_axi,
  ppn_ni_txbuf, ppn_ni_rxbuf, ppn_ni_beq, ppn_ni_exec, ppn_ni_inject,
  ppn_regs_mgr, ppn_regs_counters, ppn_regs_scrub, ppn_regs_route_check,
  ppn_regs_fault_log, ppn_diag_queue, ppn_diag_charge, ppn_diag_counters,
  ppn_diag_intake, ppn_ni_eject, ppn_afifo_rcmd and ppn_afifo_b pass at both
  corners, each on the tree its row names. ppn_afifo_wbeat and ppn_afifo_r
  have no result, because their detailed routing was ended for lack of
  memory beside testbench builds.
- ppn_regs_commit and ppn_diag_eval have no layout result yet. The rule of
  0.4 um of die edge per port bit gave them dies of 314 and 332 um, and the
  detailed routing of ppn_regs_commit was stopped at 14.6 and 12.2 GB in the
  first iteration of its two attempts. The four widest units now have their
  pins on two layers per edge and dies of about half the side, 80 um for
  ppn_ni_eject, 110 um for ppn_diag_intake, 158 um for ppn_regs_commit and
  166 um for ppn_diag_eval, and ppn_ni_eject and ppn_diag_intake pass on
  them. The detailed routing of ppn_diag_eval on its die was stopped three
  times in its first iteration, at 9.5, 13.6 and 9.1 GB, while the machine
  had less than 4 GiB free. After global routing on its new die,
  ppn_regs_commit has +171.3 ps of setup slack, and it has not been routed
  in detail. ppn_regs_commit missed after two attempts on the old die. The
  first failed setup after global routing by 268 ps at WC on the time view's
  64-bit increment into `now_o`, and the second, after the RTL stepped the
  time and the next cycle ahead of their registers, by 87 ps at WC (view
  tick compare to the broadcast register, with 169 ps of clock skew across
  the die).
- `noc_reset` and `tile_reset` start their first access in the first cycle
  after the port's reset input rises, and it waits through the two cycles of
  the reset synchronizer. `noc_release` and `tile_release` start an AXI and
  an APB access in the first cycle after the release inside the block, for
  the NoC reset and one tile's reset, each alone on an idle block and in
  mid-traffic, and check acceptance against the release latency and the
  READY bound of the interface specification (Clocks and resets). Both pass
  at seeds 1 to 3. The AXI accesses are accepted two to six tile edges after
  the reset ends, which that bound allows, and never on the first edge. Their
  eight cover points are hit in the CI run of this tree.
- The reset check of the ppn_top netlist of an earlier `make synth` in
  Icarus (`make netlist-check UNIT=ppn_top`) was stopped by the kernel at
  11.2 GB while compiling, and the whole netlist has not been simulated in
  Verilator.
- `make netlist-test` takes 26 unit and layout-unit netlists, but not
  ppn_mon, and not the whole ppn_ni, ppn_diag and ppn_regs. So the NI's
  clock-crossing FIFOs and synchronizers, the register block's APB decode
  and read multiplexer and the diagnosis glue run from RTL, as do tiles 1
  to 15 with the report-collecting ejectors of tiles 5 and 10. Its build
  needs about 5.5 GB for the Verilator front end and two compiler jobs
  beside it. `make netlist-test NETLIST_UNITS="ppn_tile ppn_diag ppn_regs"`
  takes the whole tile 0 (ppn_mon and the NI's crossings and glue included)
  and the whole ppn_diag and ppn_regs instead. It has not been run, and
  the three netlists it needs (`make pnr UNIT=ppn_tile PNR_TARGET=synth`,
  and the same for ppn_diag and ppn_regs) have not been synthesized, because
  the shared machine never had the 12 GiB free that each synthesis was to
  wait for. By its cell count its build is expected to need about 14 GB
  with JOBS=2 (Synthesis, layout and netlist checks, section Top-level test
  on netlists).
- `be_eject_rate` fails and is listed in dv/known_failures.txt. Delivery into
  the receive queue keeps up with the eject link in every case (0.994 of the
  packets on the link or more), but when six sources offer more than the link
  carries, the eject link carries only 0.63 to 0.80 of its free ticks with one
  VC and 0.73 to 0.88 with two, against the 0.95 that the test requires. Two
  limits were found with display probes on the destination router, its four
  upstream neighbors and the ejector over 300 cycles of every overload case
  (seed 1), and neither is in the ejector's copy. On one VC, the output VC
  passes to the next worm only in the cycle after the tail leaves, because VC
  allocation waits for the registered busy flag to clear, so one cycle per
  packet is lost and the link can carry at most words + 2 flits in words + 3
  cycles (0.75 at one word, 0.91 at eight). The one-VC cases of one and two
  words run at that bound (0.750 and 0.795). Packets longer than four flits
  lose more, because the credit loop of a router-to-router link is six cycles
  (grant, output register, neighbor's input register, VC buffer, registered
  credit, credit input register), so a four-flit VC streams at four flits in
  six cycles and the worm that holds the eject VC runs dry in mid-packet while
  the other inputs wait with full buffers. On two VCs, every cycle in which
  the ejector takes no flit is a head waiting for room for its packet in the
  receive queue. The testbench's readers take one packet per BE_RX burst of
  `words + 1` beats, and the rates seen fit about two more cycles per packet,
  so the queue drains more slowly than the link fills it. These ejector
  figures come from the build with the credit change below, whose two-VC rates
  equal those of this tree to within 0.001 at one to seven words. The
  interface specification, section Best-effort traffic, lets such a head wait
  with its packet behind it in the network, so the test counts as free link
  ticks that the receiver does not take. One source cannot fill the link,
  because BE_TX takes one packet per write response (0.27 flits per cycle at
  one word, 0.56 at eight). A BE packet still reaches the receive queue its
  length plus two cycles after its tail, because the ejector copies it from a
  staging buffer.
- Spending a returned credit in the cycle it sits in the router's credit input
  register shortens that loop to five cycles. It keeps the router's credit
  proofs (`router:link`, `router:worm`, `router:wait`, `router:bmc` pass) and
  raises the one-VC overload cases to 0.71 to 0.80, but it makes
  `be_stall_drop` fail at seeds 1 to 3 (first drop 71 to 73 cycles after the
  last eject flit, against at least 88), so it is not in this tree. A full
  rate on one VC would need a loop of four cycles or VCs of six flits, and the
  customer's requirements fix the VC at four flits. Even then the one-cycle
  handover keeps a single VC below 0.95 at every packet length.

Waivers and bounded proofs:

- Mutants M06 and M19 survive their unit tests and are waived as proved
  equivalent by eqy (dv/mutants/waivers.tsv). Each extends a generate loop by
  one iteration past the top of an array, and the language drops that write.
  The M19 proofs cover `ppn_secded_dec` at both data widths that the RTL
  instantiates (32 and 70 bits).
- Mutant M06 is proved equivalent by eqy for the NI of tile 5, the tile of
  the NI unit test that runs the mutant; the other tiles are not proved in CI.
- Router progress (`router wait`) is proved to depth 16 only, at 2-flit VCs,
  because an unbounded pdr run did not converge within seven minutes, and a
  head that waits for a VC owned by another worm has no bound. `router bmc`
  checks the router's properties together to depth 8 and `guard bmc` to
  depth 20 (`guard prove` is unbounded). The mesh cover task runs to depth
  13, the least that reaches all seven covers.
- The proofs leave out parts of the design (Top-level testbench, section
  Formal). The router proofs leave out fences, the worm timeout, a head that
  closes an open worm and the poisoned tails these make, TT collisions and TT
  timing, and data bits other than the marks, and they need a power-of-two VC
  depth. The mesh proofs leave out fences between routers, BE worm order and
  integrity across the mesh, TT routes of more than three hops, data bits
  other than the mark bit and the route, kind and start-up bits of a head,
  and the real window walk, whose decisions are free.
- The Murphi models leave out what Agreement and bank-commit models, section
  Limits of the models, lists, among them TT data messages, stops for causes
  other than lost decisions, fences, diagnosis, the start-up sync and RAM
  port contention.

Tests and checks with gaps:

- Lost time, fail-silent and the rejoin of a fail-silent tile after RESYNC
  (interface specification, Per-cycle sync and lost time) run only in the
  time base unit test (`tb_time`), with `timed_ok_i` driven by the test. The
  top-level tests that read TILE_FAILSILENT require it to be zero, and RESYNC
  is written at top level only for a tile that missed its start-up sync.
- A BE packet that the NI sends while its guardian passes no BE flit
  (before the tile runs, or while it is cut off or fail-silent) is lost and
  counted in no register (interface specification, Best-effort traffic). The
  top-level tests start BE traffic on a running network, and none checks
  this case.
- By reading the time base, a tile that is stopped, or whose only arrival
  in a cycle is its sync, has no good arrival to keep its time, so a single
  delayed or mismatching sync makes it fail-silent.
- The guardian's walk keeps up with transmit windows of three ticks or
  more. Shorter windows back to back are not covered by the injection
  guardian document and have not been tested.
- fault_sweep is marked long and left out of CI's `make test`, because its
  320 runs take about 12 minutes on eight cores.
- The unit test of the diagnosis unit (`tb_diag`) has run at seeds 1 to 5
  only. Its route search and record picker must stay out-of-line functions
  that touch no module variable, because Verilator copies an inlined function
  into every caller and the front end then runs for over 25 minutes.
- SCHED_ERRORS, ROUTE_ERRORS, BE_DISCARDS and BE_REJECTS are compared at the
  end of every top-level test but `model_rules`, which runs no network.
  `fault_sweep` compares them at every tile after each run, ROUTE_ERRORS
  with the model's run of the same fault ended on the same tick and the
  other three with zero. With this check only shards 0 and 1 of 8 have run
  (`make tb-run TEST=fault_sweep SEED=1 TB_ARGS="+SHARD=i +SHARDS=8"`), 80
  drop and corrupt runs, which pass with all four counters zero at every
  tile, and two misroute runs alone (`+SWEEP_ONLY=3` and `+SWEEP_ONLY=67`,
  tile 0 and router 0), which pass with 128 and 123 route-error ticks at
  tile 0, as the model gives. The delay runs, the other misroute runs and
  `fault_sweep_table` have not run with the check. In `scrub`, SCHED_ERRORS
  of tile 0 is printed and not compared. MON_OVERRUNS must read zero at
  every tile at the end of the tests that call the general health check
  (`tt_latency`, `cold_start`, `prestart_block`, `noc_reset`, `tile_reset`,
  `commit`, `commit_switch`, `detour12`, `rx_atomic`, the power tests,
  `gated_tile_be`, `be_stall_drop`, `axi_mixed`, `scrub` and
  `rx_back_to_back`). The agreement, fault, count and stop tests do not
  read it. That no expectation is armed late or overrun at the shipped
  schedules was
  checked for tt_latency, mode_switch, transient_link, scrub and one
  fault_sweep shard with a probe outside the repository, and the densest
  legal RX list is checked in the monitor's unit test.
- A report copy that reaches the manager while the diagnosis intake queue
  (four entries) is full is not taken, and a later copy of that tile can
  still be. The diagnosis document, section Intake, names the only timing
  that fills the queue. `tb_diag` drives that timing and passes at seeds 1
  to 5: the copy that finds no room is not taken, a later copy of its tile
  is, and the cover point `refused_copy` of `tb_diag` is hit. No top-level
  test fills the queue, and `make coverage` checks the cover points of
  `tb_cover.sv` only, so that point is checked by the unit test's own count.
- A tile whose start-up sync is lost or arrives after the epoch starts after
  firmware writes its bit in RESYNC, and joins through the next decision it
  hears (interface specification, Late start). This has run in the time base
  and scheduler unit tests and in the top-level tests `late_sync_start` and
  `late_sync_delay` at seed 1, whose diagnosis checks come from the
  specification because the C model's fault simulation does not model a
  resync. Until such a tile runs, the network stays starting and refuses
  commits, and in an image whose running modes all have `agreed` clear it
  never joins.
- The register unit test compares every value of sw/ppn_regs.h, field
  shifts, masks and reset values included, with its own register map, which
  is written from the interface specification. The C file through which it
  reads the header lists the header's macros by hand, so a macro added to
  the header is compared only once it is added there too.
- No top-level test runs an image with eight modes (the mode image has
  seven), and the scheduler's unit test runs four.
- Two items of the test plan have no cover point. A scrub write-back dropped
  for an APB write is not visible at the ports or top-level nets, and
  ambiguity groups are reached only by `fault_sweep`, which `make test` runs
  only when it is named.
- The flow repairs hold once more after detailed routing, on extracted
  parasitics, and routes the changed nets again (Synthesis, layout and
  netlist checks, section Layout). The layouts other than those of
  ppn_guard, ppn_ni_txbuf, ppn_router, ppn_mon, ppn_ni_inject,
  ppn_regs_mgr, ppn_diag_queue, ppn_regs_counters, ppn_diag_charge and
  ppn_diag_counters were made before this step and have not been run again.
  Their final hold slack is at least 2 ps at both corners, the repair's
  target, so the step would add no cell and leave them as routed. That follows from the script and was not
  checked by a run. ppn_guard and ppn_ni_txbuf pass with the step and failed
  without it on the data inputs and the chip enable of their RAMs, because
  clock-tree synthesis balances a RAM's clock branch with delay buffers
  against a placement estimate that routing undercuts. In the layouts of
  ppn_router, ppn_mon, ppn_ni_inject and ppn_regs_mgr it found no hold
  violation.

Limits of the design and the flow:

- FAULT_LOG returns bits 20:0 of the cycle count with each entry, so
  firmware must read the log within 2^21 schedule cycles of an entry to
  know its cycle without doubt (interface specification, Fault log).
- A NoC reset alone while a tile's Q-channel is in Q_REQUEST raises qreqn
  before the answer, against the LPI rules. The clock controller should be
  reset with rst_noc_n (Power controller, section Reset).
- A healthy tile that is stopped for four cycles or more in a row is charged
  like a dead one, because the third held evaluation then applies. A
  misrouted message charges no path, and its expectation ends as an omission
  at its destination. The model does not follow RX buffers, so it does not
  model that only a data message classified good or delay is published
  (Reference model, section Known behaviour).
- The monitor takes as unexpected an arrival that comes before its slot is
  armed (before tick 5 to 7 for the first entry), and a report fired before
  tick 3 can miss a late result of the previous cycle. On-time messages are
  always in time. If the RX port is never granted, which needs a fault in the
  scheduler, the cycle's arrivals are classified as unexpected and the
  overrun is reported only at the next boundary (Monitor, section Limits).
- An AW for BE_TX waits for room for nine flits whatever the packet's size.
  A report shorter than eight words is handed over with the missing words
  zero, and a head whose `words` exceeds eight is never complete. The FIFO
  term of the NI's idle output cannot change the level in the NI unit test,
  so that test would pass without it (Network interface, section Known
  limits).
- The hold repair after detailed routing pads the RAM inputs and leaves the
  delay buffers on the RAM's clock branch, and it times the nets it changes
  on global-route estimates, with its 2 ps target as the only allowance.
- The slack of `make synth` is an estimate before placement, with ideal wires,
  unbuffered high-fanout nets and no hold, recovery or removal check. The fake
  macros' Liberty files have one corner (0.7 V, 25 C), which is used at every
  corner. The 1R1W macro branch is simulated against a testbench stand-in,
  because the platform has no two-port model, and the single-port branches
  without overwrites, because the platform's model ORs a write into the old
  word.
- A laid-out unit's port budgets are assumptions about its neighbours in the
  tile, so a unit that passes alone can still fail in the tile on a path that
  crosses units without a register. ppn_ni_eject is synthesized alone with
  `CollectReports` at 1, as in the larger ejector of a manager attachment,
  and its layout is not yet measured that way.
- The four clock-crossing FIFOs of ppn_ni are laid out alone through
  wrappers (`make pnr UNIT=ppn_afifo_wbeat` and the like), with each Gray
  pointer bounded to one period of the receiving clock and its bit skew
  measured after routing at both corners. In `make synth` and in ppn_ni as a
  whole the asynchronous clock groups still cut these paths, and the skew is
  measured without the wires to the FIFO's neighbours and without the skew
  of the receiving clock between the first-stage flops. The rest of the logic
  in the modules of ppn_ni, ppn_diag and ppn_regs themselves (the NI's level
  and reset synchronizers and glue, the APB decode and read multiplexer, the
  diagnosis glue) is in none of the layouts. The other limits of the flow are
  listed in Synthesis, layout and netlist checks, section Known limits.

Not in this release: dual-path replication of critical messages, a second
time master with failover, a rate-constrained class with per-flow policing,
link self-test in idle slots and a chip-to-chip port. These five features
are later work.
