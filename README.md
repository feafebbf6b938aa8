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
                      |                                |
                 +----------+   config bus, control   +--------------------------------+
                 | ppn_regs |------------------------>| ppn_tile x16                   |
                 +----------+                         |  ppn_ni: AXI4 slave, async     |
                   ^      |  settings, event table    |    FIFOs, TX/RX buffers, BE    |
                   |      v                           |    queues, injector, ejector   |
   +---------------------------------+   reports      |  ppn_sched: banks, walker,     |
   | manager (attached at tiles 5/10)|<---------------|    branch chain                |
   |  ppn_diag: suspicion, naming    |   decisions    |  ppn_mon: expectations, fault  |
   |  ppn_recover: fences, fault     |--------------->|    classes, tile report        |
   |    field, fault log             |   fences       |  ppn_agree agent: decision in  |
   |  ppn_agree manager: context,    |--------------->|  ppn_time: global time, sync   |
   |    decision word                |                |  ppn_guard: windows, cut-off   |
   +---------------------------------+                |  ppn_pwr: Q-channel, perf level|
                                                      |  ppn_router: 5 ports, TT       |
                                                      |    2-cycle path, BE 2 VCs x 4  |
                                                      |    flits                       |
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
  misroute. A tile that loses time goes fail-silent, and RESYNC brings it
  back, as it brings in a tile that missed its start-up sync. Such a tile
  joins through the next decision it hears.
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
- Dual-path replication of critical messages. A TX buffer marked in a mode's
  bank header sends each message twice, copy A and copy B, over two routes
  that share no link and no router between the source and destination
  routers. The TX buffer is held from copy A's first read until copy B's last,
  and a publish by the tile waits meanwhile, so both copies carry one burst.
  The receiver's monitor links the two copies' expectations, publishes the
  first good copy and drops the other, and classifies, reports and charges a
  failed copy on its own path, so a single fault between the two routers
  loses no cycle of the message and is still localized and fenced. The RX
  status names the published copy, and SINGLE_COPY counts messages delivered
  by one copy. The marking is per mode, so a detour mode can leave a message
  unpaired. Feature status is under Known issues.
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
- `make test TEST=replica_latency SEED=1` loads `replica.txt`, in which every
  tile sends a replicated message, and runs 200 cycles under full BE load. It
  prints one `REPLICA` line per message with the fault-free and the fallback
  tick that the formula gives from copy A's fire tick and the measured one,
  and fails on any jitter, on a publication or status bit that differs from
  the model, or on a fault-free delivery of at most seven routers and ten
  flits after more than 36 ticks. It then drops copy A of the pair of seven
  routers and ten flits on a link of its route and prints the fallback tick
  as `REPLICA FALLBACK`, which must be 40, with SINGLE_COPY counting one per
  cycle.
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
make formal                       # SymbiYosys proofs of the guardian, a router, a 2x2 mesh, the TX hold and the clock-crossing FIFO, the mesh and FIFO cover tasks (CI)
make mutants COVERAGE=1           # deliberate one-line faults against each unit's test, eqy proofs of the waived ones (CI);
                                  # COVERAGE as in the last make test, so that its unit binaries are the baselines
make test                         # the tests of make test COVERAGE=1 without instrumentation
make test TEST=tt_latency SEED=1  # one test
make tb-build                     # the top-level testbench alone
make tb-run TEST=cold_start SEED=1  # one top-level test on that build, without the runner
make unit-build-sched             # one unit test binary, build/unit/sched/Vtb_sched
make formal-mesh                  # the 2x2 mesh proofs and cover task of make formal alone
make formal-hold                  # the TX hold proofs of make formal alone
make formal-afifo-drain           # the clock-crossing FIFO's drain proof (not in CI, it runs far longer than make formal's tasks)
make model                        # Murphi models of agreement and bank commit (not in CI)
make model-test                   # the C model's self-test alone (part of make test)
make model-cases                  # rewrites the generated cases of dv/tests/cases from the model
make model-sweep                  # the model's own prediction of the fault sweep (not in CI)
make model-transients             # one-flit faults of every kind and site in the model, about 4 minutes (not in CI)
make synth                        # ASAP7 synthesis of ppn_top and OpenSTA at the slow corner (not in CI, about 45 min and 10.5 GiB)
make synth-macros                 # the RAM wrappers' macro branches against their behavioural model (not in CI)
make pnr UNIT=ppn_pwr             # one unit through the OpenROAD flow at both corners (not in CI)
make pnr-summary                  # one line per unit from the layouts made so far
make unit-same TREE=<commit> UNIT=ppn_sched   # whether a unit elaborates to the same logic at that commit
make netlist-check                # the unit netlists from X in Icarus: every control output known after reset
make netlist-test                 # cold_start with units of tile 0 and the manager from their netlists
make netlist-test NETLIST_UNITS="ppn_tile ppn_diag ppn_regs"   # the same with the whole tile 0 and manager units
make clean                        # removes the build folder
bash .ci/run                      # CI: lint, elab, test COVERAGE=1, coverage, formal and mutants, with the time of each
```

`make test` leaves out the tests marked `long` in dv/tb/tests.txt,
`fault_sweep` and `replica_sweep`. `make test TEST=<name>` runs either in
eight shards side by side.

The layout is made unit by unit, because the whole block has about 2.7
million cells. Units past 40,000 cells are laid out at their submodules,
whose cells are given in Synthesis, layout and netlist checks, section
Cells and area per unit:

| unit | cells, one instance | layout units |
|---|---|---|
| ppn_ni | 100,959 to 102,294 | ppn_ni_axi, ppn_ni_txbuf, ppn_ni_rxbuf, ppn_ni_beq (twice), ppn_ni_exec, ppn_ni_inject, ppn_ni_eject, and the clock-crossing FIFOs ppn_afifo_wbeat, ppn_afifo_rcmd, ppn_afifo_b and ppn_afifo_r |
| ppn_regs | 53,980 | ppn_regs_mgr, ppn_regs_counters, ppn_regs_fault_log, ppn_regs_commit, ppn_regs_scrub, ppn_regs_route_check |
| ppn_diag | 91,680 | ppn_diag_intake, ppn_diag_queue, ppn_diag_charge, ppn_diag_counters (twice), ppn_diag_eval |

The unit counts are those of `make synth` on this RTL, and the
layout units' counts are those of their own synthesis (`make pnr
UNIT=<unit> PNR_TARGET=synth`).

## Measured results

Each figure was measured with the make target in its row, on a shared
eight-core machine beside other work. A row that says "on this RTL" was
measured on commit b5c9e9a or later, whose RTL is that of this tree.
Commit db81536 differs from this RTL only in the NI's reset crossings
(ppn_afifo, ppn_rst_level and the logic of ppn_ni outside its layout units),
so at db81536 and at every earlier tree that has them the four FIFO layout
units (ppn_afifo_wbeat, ppn_afifo_rcmd, ppn_afifo_b and ppn_afifo_r)
elaborate to logic different from this RTL. Every other row
was measured on the earlier tree that it names, or on commit d870d31 if it
names none. At each of those trees, and at each tree of the layout
table below, the four FIFO layout units where the tree has them and the
layout units in the next table elaborate to logic different from this RTL (`make unit-same TREE=<tree>`), and the other
layout units of the tree to the same logic. Logic outside the layout units
is not compared.

| tree | layout units that differ from this RTL |
|---|---|
| db81536 | ppn_afifo_wbeat, ppn_afifo_rcmd, ppn_afifo_b, ppn_afifo_r |
| 2be58b1 | ppn_guard, whose comparison of the violation run with GUARD_LIMIT changed after it |
| b198ee2, 320b377, 0fd51cc, eb88e4c | ppn_guard, ppn_ni_exec, ppn_ni_eject, ppn_regs_commit |
| d870d31, e4ff536, adcd622 | ppn_sched, ppn_guard, ppn_mon, ppn_ni_rxbuf, ppn_ni_exec, ppn_ni_inject, ppn_ni_eject, ppn_regs_counters, ppn_regs_commit |
| 293ce58 | those of d870d31 and ppn_time |
| bc599c6, ad59901, 64d2100, 6bb6dc9, a697ad3, e3ba9e5, a49d995 | those of d870d31 and ppn_time. The four FIFO layout units are not in these trees |
| f7b9579 | those of bc599c6, ppn_router and ppn_regs_mgr. The four FIFO layout units, ppn_diag_queue, ppn_diag_charge and ppn_diag_counters are not in this tree |

The second column is the specification's target as the customer's
requirements state it. Every row not met has a line under Known issues.

| figure | specification's target | measured | make target | status |
|---|---|---|---|---|
| latency, 7 routers and 10 flits | at most 36 cycles | 29 ticks for the one such message, equal to the formula and the model, and every one of the 112 scheduled messages at its formula tick | `make test TEST=tt_latency SEED=1` | met on d870d31 |
| jitter under full BE load from every tile, 200 cycles | zero | zero: 7,138 RX reads checked against the formula and the eject links, 0 mismatches, over 204 cycles. 5,461 BE packets sent and received, none lost | `make test TEST=tt_latency SEED=1` | met on d870d31 |
| mode switches | every tile within one schedule cycle of the agreed event, no message lost, duplicated or sent under mixed modes | 17 mode switches in 46 cycles, each on one clock edge at the same cycle boundary at every tile, after 44 event writes at random ticks (10 in a branch instant's window). 6,618 messages on their ticks, none lost or duplicated | `make test TEST=mode_switch SEED=4` | met on d870d31 |
| fault detection, 320 single permanent faults (drop, corrupt, delay, misroute at 16 tiles, 16 routers, 48 links) | at least 99% within two schedule cycles | 320 of 320 (100.0%) in the fault's first cycle, every shard passing. The eight shards and the table ran two at a time on an existing testbench build, with the commands of `dv/scripts/run_tests.sh`, in 73 minutes beside other work | `make test TEST=fault_sweep` | met on this RTL |
| fault localization, the same runs | at least 90% exactly within eight cycles, the rest in groups of at most three, misses printed | 320 of 320 (100.0%) named exactly within four cycles (mean 2.0 to 4.0 per kind and site type), none ambiguous or missed, every run naming the resource and class the model names in the same cycle | as above | met on this RTL |
| firmware sequence and fault log | the customer's APB sequence, and FAULT_LOG gives resource id, class and cycle | `firmware_sequence` passes. A misrouting link 0->4 from cycle 2 gives one entry, 0x97000003 (valid, the class the model names, the link's id, cycle 3), and a second read returns zero | `make test TEST=firmware_sequence SEED=1`, and in CI | met on d870d31 |
| corner cases | event on a branch point's tick, fault on the time master's tile and on the diagnosis tile's router, one-flit transient that fences nothing, commit that meets a pending switch | `branch_tick_event`, `fault_master_tile`, `diag_router_fault`, `transient_tile`, `transient_link` and `commit_switch` pass | `make test COVERAGE=1`, in CI | met on d870d31 |
| correctness invariants | on its tick or named in a fault report, no two TT flits at one output, recovery BE routes west-first | checked by the latency, agreement and fault tests against the model. `mesh tt` proves no collision unbounded. `model_rules` and `detour12` see west-first breaches refused | `make test COVERAGE=1`, `make formal`, in CI | met on d870d31 |
| resets | each reset alone, in mid-traffic, and an access in the first cycle after each reset ends | `noc_reset`, `tile_reset`, `noc_release` and `tile_release` pass. APB is accepted on the first edge after the release inside the block, AXI within the specification's READY bound | `make test COVERAGE=1`, in CI | met on d870d31 |
| replicated messages, latency and jitter | fault-free delivery of seven routers and ten flits within 36 cycles, no jitter, no duplicate publish; fallback tick by formula | 29 ticks fault-free for the seven-router ten-flit pair, every replicated message at the model's tick for 200 cycles under full BE load (3,582 publications of pairs, 7,421 BE packets, none lost). With copy A dropped on link 3->7, copy B published 40 ticks after copy A's fire tick, equal to the formula, and SINGLE_COPY counting one per cycle | `make test TEST=replica_latency SEED=1` (RTL of b198ee2) | met on b198ee2 |
| replicated messages, directed cases | two pairs of one buffer per cycle, AXI bursts across a pair, marking changed by a mode switch and a commit, a one-flit transient on one copy, tile and NoC reset in mid-pair, a detour mode that leaves a message unpaired | `replica_two_pairs`, `replica_axi_burst` (127 bursts, every published value one whole burst), `replica_marking`, `replica_transient`, `replica_reset` pass; `replica_detour` (link 0->1 fenced, tile 0's two messages published unpaired in every cycle of the detour mode) | `make test COVERAGE=1` (RTL of b198ee2), in CI | met on b198ee2 |
| replicated messages under single faults | every replicated message published in every cycle at the model's tick under each single fault of both routes | `replica_sweep_ci` (a subset of fixed rule in four shards): 63 of 64 runs agree with the model in every check, and every run publishes every replicated message at the model's tick with the model's copy. Run 122, a delay on link 9->10, is named in its first full cycle as a corruption where the model names a delay (Known issues). The full `replica_sweep` is long and was not run on db81536 | `make test TEST=replica_sweep_ci` (RTL of b198ee2) | not met for one run on b198ee2, test a known failure |
| BE delivery at the ejector | at least 95% of the packets on the eject link reach the receive queue | 0.994 to 1.007 in every case. The test's own second rule (eject link at 95% of its free ticks under overload) fails | `make test TEST=be_eject_rate SEED=1` | met on d870d31, test a known failure |
| tests | self-checking unit, model and top-level tests on fixed seeds | 96 pass (unit, model and top-level, the seven replicated-message tests and `be_stall_drop` among them). `be_eject_rate` and `replica_sweep_ci` fail as known failures. `fault_sweep` and `replica_sweep` are long and run on their own (rows above) | `make test COVERAGE=1` in the eight-core CI run on 91fc15b, in CI | met on this RTL, two known failures |
| lint | Verilator -Wall and slang on each shipped build, every waiver with a reason | passes | `make lint`, in CI | met on this RTL |
| elaboration | no unintended latch, loop, undriven or multiply driven net | passes | `make elab`, in CI | met on this RTL |
| coverage | 90% of lines and branches, every exclusion with a reason, the test plan's cover points | every directory at 90% or more: rtl/ni lowest in lines (92.7%), rtl/diag lowest in branches (95.1%), 97.1% of lines and 97.5% of branches in all. 87 of 87 cover points hit. The failing tests write no coverage data | `make coverage` in the eight-core CI run on 91fc15b, in CI | met on this RTL |
| formal | no collision, guardian cut-off and credit safety on a 2x2 mesh, bounded proofs stating their depth | every task passes: mesh tt, link and cut unbounded, mesh cover at depth 13, guard bmc to depth 20 and guard prove unbounded, router link and worm unbounded at 4-flit VCs, router wait to depth 16, router bmc to depth 8, the TX hold proofs hold prove and hold pair unbounded, and the clock-crossing FIFO's afifo safe and afifo open unbounded and afifo cover at depth 48. Longest task afifo safe (166 s), 183 s in all on eight jobs | `make formal FORMAL_JOBS=8` in the eight-core CI run on 91fc15b, in CI | met on this RTL |
| mutants | 30 one-line faults, each caught or proved equivalent, at most two waived | 41 rows: 39 killed by their tests, M06 and M19 proved equivalent by eqy and waived, 443 s on eight jobs | `make mutants COVERAGE=1` in the eight-core CI run on 91fc15b, in CI | met on this RTL |
| protocol models | agreement and bank commit model-checked in Murphi | `agree` 859,082 states in 61 s and `commit_pipe` 1,382,016 states in 15 s, no error. Each of the seven runs with a rule undone finds its counterexample. 1 min 42 s in all | `make model` | met |
| CI, eight cores | aims at half an hour | 30.3 minutes on 9ced4ff and 31.5 on 91fc15b, each with no other work on the machine and every step passing. On 9ced4ff: lint 35 s, elab 48 s, test 1,133 s (96 passed, the two known failures), coverage 1 s, formal 169 s, mutants 431 s (39 killed, 2 proved equivalent) | `JOBS=8 bash .ci/run` with an empty HOME on a clean clone | not met by 0.3 and 1.5 minutes on this RTL |
| CI, two cores | aims at half an hour, within the 120-minute limit | over the limit. With `JOBS=2` on two cores, beside layouts and the fault sweep on the other cores: lint 69 s, elab 81 s, and the run stopped after 7,375 s (122.9 minutes) when `make test COVERAGE=1` ended with `be_stall_drop` failing, before coverage, formal and mutants. That step took 14,302 s of processor time, so on two cores it alone needs about two hours | `JOBS=2 taskset -c 0,1 bash .ci/run` on 44d6b07 | not met |
| clocks, full block, slow corner, before placement | `clk_noc` and every `aclk` at 333 MHz, no negative slack | `clk_noc` +440.5 ps, every `aclk` +731.2 ps, register to register +898.5 ps, no failing endpoint | `make synth` | met on this RTL |
| cells and area | the full-size design synthesized and timed | 2,759,855 cells, 544,359.6 um2, 96 RAM macros. 44 minutes (36 of Yosys, 8 of OpenSTA), peak 10.5 GiB in OpenSTA, on 91fc15b | `make synth` | met on this RTL |
| layout of every layout unit, 333 MHz | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, separate minimum and maximum port delays | 30 of 31 layout units pass on this RTL or on a tree at which the unit elaborates to the same logic (table below). ppn_diag_eval has no routed layout (Known issues) | `make pnr UNIT=<unit>` | not met for ppn_diag_eval |
| netlist in a top-level test | the synthesized netlist passes one top-level test | not measured on db81536. The build with the whole tile 0 and the whole ppn_diag and ppn_regs from their netlists was stopped after 25 minutes of compiling (Known issues). On the tree of bc599c6, `tt_latency` and `cold_start` passed with 26 layout units of tile 0 and the manager from their netlists | `make netlist-test` | not measured on db81536 |
| reset from X | started from X in Icarus, every control output known after reset | 0 control fields left X in any of the 31 layout units. On their layout netlists, ppn_afifo_wbeat, ppn_afifo_rcmd, ppn_afifo_b and ppn_afifo_r of b5c9e9a (0 of 2 each), ppn_guard (0 of 8), ppn_ni_exec (0 of 15), ppn_ni_eject (0 of 12), ppn_regs_counters (0 of 11), ppn_regs_commit (0 of 12) and ppn_mon (0 of 6) of db81536, and ppn_ni_axi of eb88e4c (0 of 10). ppn_sched, ppn_ni_rxbuf and ppn_ni_inject differ in logic from this RTL at the tree of their check and were not checked again | `make netlist-check`: the synthesis netlists of the tree of ad59901, and of d870d31 for ppn_time, and the layout netlists named | met for the units checked, not run on the logic of this RTL for three units nor for ppn_top |

Layouts, each from `make pnr UNIT=<unit>` on the tree named. Slack is in ps,
worst setup and hold at the slow (WC) and fast (BC) corners. Every unit has
0 router DRC violations and every net routed. The clock-crossing FIFOs bound
each Gray pointer to one receiving period, and their worst pointer-bit skew
after routing is 56.2 ps (wbeat), 55.6 ps (rcmd), 49.2 ps (b) and 55.7 ps (r).

| unit | cells | area (um2) | setup WC | setup BC | hold WC | hold BC | tree |
|---|---|---|---|---|---|---|---|
| ppn_router | 28,583 | 3,710.6 | +707.7 | +1,422.3 | +49.8 | +19.7 | e3ba9e5 |
| ppn_sched | 10,516 | 7,899.2 | +160.3 | +694.4 | +45.3 | +0.5 | b198ee2 |
| ppn_guard | 6,927 | 4,039.0 | +811.5 | +1,486.9 | +38.5 | +1.7 | db81536 |
| ppn_time | 2,533 | 251.7 | +332.5 | +785.0 | +55.8 | +30.7 | e4ff536 |
| ppn_mon | 19,764 | 2,358.4 | +86.1 | +655.7 | +38.5 | +21.3 | db81536 |
| ppn_agree_agent | 2,720 | 166.4 | +512.5 | +857.5 | +42.7 | +20.9 | e4ff536 |
| ppn_pwr | 680 | 73.2 | +1,410.4 | +1,788.4 | +48.3 | +22.4 | e4ff536 |
| ppn_ni_axi | 2,530 | 280.8 | +554.1 | +900.4 | +42.1 | +17.1 | eb88e4c |
| ppn_ni_txbuf | 1,096 | 800.5 | +925 | +1,069 | +7.2 | +2.2 | a49d995 |
| ppn_ni_rxbuf | 15,736 | 2,477.0 | +311.1 | +747.2 | +38.1 | +8.9 | b198ee2 |
| ppn_ni_beq | 18,775 | 2,278.4 | +62 | +642 | +46.1 | +21.2 | bc599c6 |
| ppn_ni_exec | 13,043 | 1,611.1 | +435.0 | +823.0 | +46.9 | +17.7 | db81536 |
| ppn_ni_inject | 10,088 | 860.6 | +382.3 | +780.6 | +30.3 | +12.9 | b198ee2 |
| ppn_ni_eject | 19,475 | 2,516.9 | +206.1 | +721.1 | +61.4 | +26.7 | db81536 |
| ppn_afifo_wbeat | 7,142 | 1,010.3 | +1,050.0 | +1,602.7 | +55.4 | +24.0 | b5c9e9a |
| ppn_afifo_rcmd | 2,429 | 329.1 | +1,323.5 | +1,758.1 | +51.3 | +21.7 | b5c9e9a |
| ppn_afifo_b | 553 | 70.7 | +1,595.6 | +1,871.1 | +59.5 | +26.5 | b5c9e9a |
| ppn_afifo_r | 6,149 | 877.0 | +1,121.1 | +1,659.4 | +51.9 | +22.8 | b5c9e9a |
| ppn_diag_intake | 2,781 | 186.9 | +530.1 | +884.3 | +48.8 | +22.1 | adcd622 |
| ppn_diag_queue | 13,811 | 1,772.7 | +749.5 | +973.4 | +36.1 | +16.1 | 6bb6dc9 |
| ppn_diag_charge | 18,552 | 2,146.5 | +137.9 | +1,229.0 | +48.2 | +18.0 | 6bb6dc9 |
| ppn_diag_counters | 21,050 | 2,353.3 | +352.7 | +1,243.6 | +51.0 | +21.2 | 6bb6dc9 |
| ppn_diag_eval | no routed layout (Known issues) |  |  |  |  |  |  |
| ppn_recover | 5,573 | 564.5 | +1,034.5 | +1,596.5 | +34.2 | +14.5 | e4ff536 |
| ppn_agree_mgr | 3,656 | 171.2 | +767.1 | +966.6 | +45.8 | +21.4 | e4ff536 |
| ppn_regs_mgr | 17,318 | 2,039.7 | +80 | +598 | +20.6 | +20.5 | a697ad3 |
| ppn_regs_counters | 32,882 | 4,099.6 | +44.6 | +576.9 | +51.7 | +19.9 | db81536 |
| ppn_regs_fault_log | 2,799 | 415.5 | +1,259.4 | +1,705.2 | +39.9 | +19.4 | e4ff536 |
| ppn_regs_commit | 11,258 | 1,081.2 | +353.6 | +888.6 | +42.3 | +16.5 | db81536 |
| ppn_regs_scrub | 1,134 | 122.4 | +637.6 | +943.1 | +47.2 | +19.9 | e4ff536 |
| ppn_regs_route_check | 1,489 | 161.1 | +1,302.8 | +1,738.8 | +44.6 | +19.2 | e4ff536 |

## Known issues

Targets missed and checks not complete:

- The NI's reset crossings rest on two timing assumptions that no STA run
  checks. A reset level from ppn_rst_level clears logic through its
  asynchronous clear pins, and that logic must settle within one period of
  the receiving clock. OpenSTA times no clear-to-output arc in `make synth`
  or `make pnr` (its preset and clear arcs are off), and `make synth` also
  leaves out recovery and removal. The three-stage pointer copies in
  ppn_afifo keep a pointer that a reset clears from reaching the other side
  before that side's level falls only if the reset reaches the level's first
  flop no later than about one receiving period after it clears the pointer,
  which no constraint states. The unit tests force the level's late fall on
  entry, but no test models a late release of its first flop, which delays
  the rise by one edge.
- `make formal-afifo-drain` has no result on this RTL: its solver was still
  running at the 3000 s limit of afifo.sby on a loaded machine. It is not
  in CI.
- `tile_reset_slow_read` cannot tell which missing BE packets its cut-off
  BE_RX reads removed, so it sets the largest missing packets aside, one per
  read, and checks only that BE_DROPS covers the flits of the rest.
- Dual-path replication is in the RTL of every tile, in the C model and in
  the tests, but not yet closed. `make synth` on its RTL (b198ee2) meets the
  clocks, and ppn_sched, ppn_ni_inject and ppn_ni_rxbuf pass their layouts
  on it. The TX hold path from the scheduler's command through the
  injector's hold to the executor's publish crosses layout units without a
  register and is timed only in `make synth`.
- `replica_sweep_ci` and `replica_sweep` fail (dv/known_failures.txt) on one
  run: a permanent delay on link 9->10 of `replica.txt` from cycle 2 is named
  in cycle 3 as a corruption, where the model names it as a delay. The
  model's failure results of the cycle are five delays, four corruptions and
  one omission, so one result classed otherwise by the monitor flips the
  class. Which side is wrong is not known yet. Every publication, mode and
  counter check of that run agrees with the model, as do the other runs. The
  full `replica_sweep` (256 runs, long) got through 218 runs on the
  integration tree before its last two shards were stopped to free the
  machine for CI. Each of the 218 was detected in the fault's first cycle and
  named exactly within four cycles, and run 122 is the only one whose name
  differs from the model.
- `replica_sweep` also fails the check of source rule 13 on the model's own
  run in three runs, and the design publishes exactly what the model does.
  Under misroutes at router 5 and router 10 the model stops the source tiles
  of pairs 9->14, 0->5, 0->15 and 6->11 from cycle 3 (lost decision copies),
  which the check does not yet leave out. Under a misroute on link 4->8 no
  tile stops, yet the model loses both copies of pair 8->13 in cycles 2 and
  3, which rule 13 should have refused in `replica.txt`, so the model's rule
  13 check misses at least this fault.
- `tb_sched` fails at seed 4 (CI runs seed 1), also on the scheduler RTL
  before replication: in the densest list image a late-starting tile's branch
  reads take the RAM port ahead of the TX walker, which then reaches a power
  entry after its instant and reports an overrun (Scheduler, section Known
  limits).
- The C model's source rule 13 applies each fault from tick 0 of a cycle, so
  a fault that starts in the middle of a message is not checked, and it
  checks faults on the two routes only. The model does not model the TX
  buffer hold, and its stimulus drop of a source and port removes both copies
  of a pair.
- A detour mode around a fenced link of a corner tile can carry no report or
  decision copies of that tile, because source rule 6 needs two disjoint
  routes, so `replica.txt` stays in its detour mode once reached.

- `be_eject_rate` fails (dv/known_failures.txt). Under an offered load above
  the link rate the eject link carries 0.63 to 0.80 of its free ticks on one
  VC and 0.73 to 0.88 on two, against the test's 0.95, because a router hands
  an output VC to the next worm one cycle after the tail and its
  router-to-router credit loop is six cycles for four-flit VCs, and on two VCs
  the testbench's readers drain the receive queue more slowly than the link
  fills it (Router, section BE path). Spending a credit in the cycle it is
  registered made `be_stall_drop` fail and was not taken.
- ppn_diag_eval has no routed layout, a miss after two attempts. On a 166 um
  die with pins on two layers per edge, global routing had no overflow and
  +376.9 ps of setup, but detailed routing passed 13.6 GB in its first
  iteration and was stopped three times for memory beside other work. On a
  110 um die its global routing has no overflow (16% of the resources used)
  and +544.6 ps of setup, and its detailed routing, at 9.5 GB, had 7,517
  violations after the first iteration and was still running when this
  release was made.
- The layout of ppn_ni_beq was made before the flow repaired hold again on
  the routed design. Its final hold slack is above the repair's target, so
  by the script the step would change nothing, but it was not rerun with it.
  Of the nine units in that case that were rerun on the RTL of e4ff536,
  ppn_ni_axi, ppn_regs_fault_log, ppn_regs_scrub and ppn_regs_route_check
  gave the same figures, and ppn_pwr, ppn_agree_agent, ppn_agree_mgr,
  ppn_recover and ppn_sched more hold slack at WC, with 6 to 92 more cells.
- `make netlist-test NETLIST_UNITS="ppn_tile ppn_diag ppn_regs"` has no
  result. On the netlists of d870d31 (ppn_tile 132,998 cells, ppn_diag 87,440,
  ppn_regs 50,724, from `make pnr PNR_TARGET=synth`) Verilator's front end
  took about 20 minutes and 5.6 GB and wrote 369 MB of C++ in 361 files, of
  which 21 had compiled after 25 minutes at four jobs of up to 3 GB each, so
  the build was stopped. The 26-unit netlist test passed `tt_latency` and
  `cold_start` on the tree of bc599c6, whose RTL differs from this one in ten
  layout units and has none of the four FIFO layout units (Measured
  results), and has not been run on this RTL.
- The ppn_top netlist's reset check in Icarus (`make netlist-check
  UNIT=ppn_top`) does not fit a 24 GB machine. On the netlist of this RTL,
  with no other work running, the Icarus compiler passed 23 GB of the
  machine's 24 GB and was stopped, so the whole ppn_top netlist has not been
  simulated.
- `.ci/run` does not fit the 120-minute limit on two cores. On 44d6b07, with
  `JOBS=2` on two cores, it stopped at 122.9 minutes when its test step
  ended, before coverage, formal and mutants, and that step alone took
  14,302 s of processor time. On eight cores the whole run takes 30.3 to
  31.5 minutes, over the half hour that CI aims at.
- `tb_diag` runs seeds 1 to 5 only, and a full diagnosis intake queue is
  driven only there. The late-start tests run at seed 1 only, with their
  diagnosis checks from the specification, because the model does not model a
  resync.
- `failsilent_rejoin` accepts the fail-silent and time-valid changes up to
  four ticks after the specified tick and prints the silent tile's MON_FAILS
  without comparing it, and `be_guard_loss` counts the fault log entry of the
  manual fence without reading its class.
- MON_OVERRUNS is checked at the end of the tests that call the general health
  check, not in the agreement, fault, count and stop tests.
- The replicated-message tests check RX_NEW across a dropped copy only in
  `replica_two_pairs`, because the copies of `replica.txt` are too close for a
  tile-side clear between them. Under BE load `replica_latency` reads about
  five in six publications of pairs on their own and takes the rest from the
  publish counter. The outcome of two failed copies in `replica_transient`
  comes from the interface specification, since the model's simulation takes
  one fault at a time. The cover points of pairs take a tile's failures and
  SINGLE_COPY pulses near a pair as the pair's own.
- A name of class misroute after a single-copy delivery has no cover point,
  because diagnosis names every misroute fault of `replica_sweep_ci` as an
  omission, as the model does, and only the long `replica_sweep` could reach
  it. `replica_sweep_ci` runs in eight shards, so that the shard holding its
  failing run 122 does not take the data of every delay run with it (a
  failing run writes no coverage data).
- Two test-plan items have no cover point: a scrub write-back dropped for an
  APB write (not visible at the ports) and an ambiguity group (reached only by
  `fault_sweep`).
- The register unit test compares the header's macros through a list made by
  hand, so a macro added to sw/ppn_regs.h is compared only once it is listed.

Waivers and bounded proofs:

- Mutants M06 and M19 survive and are waived as proved equivalent by eqy
  (dv/mutants/waivers.tsv), because each extends a generate loop one step past
  the top of an array, whose write the language drops. M06 is proved for the
  NI of tile 5 only, and M19 at both data widths of `ppn_secded_dec`.
- Router progress (`router wait`) is proved to depth 16 at 2-flit VCs, because
  an unbounded run did not converge in seven minutes. `router bmc` reaches
  depth 8 and `guard bmc` depth 20. The mesh cover task runs to depth 13.
- The proofs leave out fences, the worm timeout, TT collisions and timing,
  data bits other than the marks, TT routes past three hops and the real
  window walk (Top-level testbench, section Formal).
- The Murphi models leave out TT data, stops other than lost decisions,
  fences, diagnosis, the start-up sync and RAM port contention (Agreement and
  bank-commit models, section Limits of the models).

Limits of the design:

- FAULT_LOG carries bits 20:0 of the cycle count, so an entry must be read
  within 2^21 cycles to know its cycle (interface specification, Fault log).
- A NoC reset alone while a tile's Q-channel is in Q_REQUEST raises QREQn
  before the answer, so the clock controller should take `rst_noc_n` too and
  must run the tile clock while in reset (Power controller, section Reset).
- A healthy tile stopped four cycles in a row is charged like a dead one, and
  a misrouted message charges no path (Reference model, section Known
  behaviour).
- A tile that is stopped, or whose only arrival in a cycle is its sync, has no
  good arrival to vouch for its time, so one delayed sync makes it fail-silent
  (Time base).
- The monitor takes an arrival before its slot is armed (before tick 5 to 7
  for the first entry) as unexpected (Monitor, section Limits).
- A BE packet sent while the guardian passes no BE flit is lost and counted
  nowhere, as the interface specification, section Best-effort traffic, says
  (`be_guard_loss` checks it). An AW for BE_TX waits for room for nine flits
  whatever its length (Network interface, section Known limits).
- The guardian's walk keeps up with transmit windows of three ticks or more.
  Shorter windows back to back are untested.
- `make synth` slack is an estimate before placement, and the fake macros'
  Liberty files have one corner, used at both. A unit's port budgets are
  assumptions about its neighbours, so a path that crosses units without a
  register is timed only in `make synth`. The logic of ppn_ni, ppn_diag and
  ppn_regs outside their layout units (level synchronizers and reset levels,
  APB decode and read multiplexer, diagnosis glue) is in no layout (Synthesis,
  layout and netlist checks, section Known limits).

Dual-path replication is the first later feature and is built (Features).
Still later work: a second time master with failover, a rate-constrained
class with per-flow policing, link self-test in idle slots and a chip-to-chip
port.
