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

Tools: Verilator 5, slang, Yosys with read_slang, gcc and zlib. `.ci/run`
installs the Debian packages it needs.

```
make test                         # every unit, model and top-level test (CI runs this)
make test TEST=tt_latency SEED=1  # one test
make lint                         # Verilator -Wall and slang on each shipped build
make elab                         # Yosys: no latch, loop, undriven or multiply driven net
make mutants                      # deliberate one-line faults against each unit's test
make model                        # Murphi models of agreement and bank commit (not in CI)
make formal                       # SymbiYosys proofs on the guardian and a 2x2 router mesh (not in CI)
```

## Measured results

| figure | specification | measured | make target |
|---|---|---|---|
| latency, 7 routers and 10 flits | at most 36 ticks | 29 ticks, equal to the formula | `make test TEST=tt_latency SEED=1` |
| jitter of scheduled messages, 112 messages over 200 cycles under full BE load from every tile | zero | zero | `make test TEST=tt_latency SEED=1` |
| BE packets lost in that run (5,314 sent) | none unless counted in BE_DROPS | none | `make test TEST=tt_latency SEED=1` |
| latency, twelve-hop detour, 13 routers and 10 flits | formula | 41 ticks, equal to the formula | `make test TEST=detour12 SEED=1` |

The latency formula and its fixed delays are in doc/interface.rst, section
"Scheduled transmission and latency". No synthesis, timing or layout has been
run yet, so no clock, area or power figure is claimed.

## Known issues

- The top-level tests of the new units are not in the suite yet: fault_sweep
  (the customer's fault sweep), mode_switch, the directed agreement tests of
  the Murphi findings F1 to F7, the detour, lost-decision and transient
  tests, the power tests with a clock-controller model, the scrub test and
  the firmware sequence with FAULT_LOG. They are being written against the
  specification and were not run against the integrated design, so no fault
  sweep or mode-switch figure is claimed. The monitor, agreement, diagnosis,
  recovery, power and register units pass their own unit tests, and the
  existing top-level tests pass with them wired in.
- commit_switch (a commit meeting a mode switch) failed on the integrated
  design: the image load wrote no evaluation tick, so diagnosis took no
  report and the event never reached the context. The load now writes
  EVAL_TICK; the test has not been rerun since.
- Model finding: a tile that loses both decision copies stops TT for a cycle,
  all its messages are then omitted, and under the default diagnosis settings
  the healthy tile is named and fenced.
- A misrouted arrival that falls inside another expectation's head window
  takes that expectation, and its record charges a path the message never
  used (seen in the model, no wrong name in its sweep).
- The NI publishes an RX message on its own CRC and destination checks, so a
  message with a wrong mode tag (classified misroute) is published; the
  specification publishes only good or delayed messages.
- The scrub counts a correction from the scrubbed tile's ECC pulse on the
  tick of its config acknowledge, so a walker correction in that tile on the
  same tick is counted too.
- After a NoC reset the power controller drives qreqn high at once, whatever
  state the Q-channel handshake was in; the tile's clock controller must be
  reset with the NoC.
- `make formal` is not in CI yet. Its guardian cut-off proofs pass (bmc of 20
  steps with the real window RAM, and an unbounded pdr proof with the RAM's
  read data left free). The 2x2 router mesh proofs of credit safety and no
  collision are unfinished: bmc found no counterexample in 8 steps, and pdr
  did not converge within 25 minutes. The wrappers' concurrent SVA copies have
  not been run in Verilator.
- Coverage has not been run, and layout (`make pnr`) does not exist yet.
- Synthesis (`make synth`, syn/) is being brought up and is not in this
  tree yet; no cell count, area or slack is claimed.
- Mutants: 29 rows. M29 of the recovery unit left the table because its line
  is gone, so one recovery mutant remains to be drawn. Before this landing
  the rows of the monitor, agreement, recovery and power units were run and
  killed (M22 by the mid-cycle resync case added to tb_mon); the diagnosis
  rows and the moved scheduler rows had not finished when it was made.
- The CI time was not measured on this tree; it runs six more unit tests and
  ten more mutants than the last measured run (about 14 minutes on 8 cores).
- The ejector's stall-limit drop mode is exercised only in the NI's unit test;
  the top-level BE load never fills a receive queue for that long.
- The top-level AXI agent keeps one write and one read outstanding per tile,
  and WRAP and FIXED bursts are exercised only in the NI's unit test.
