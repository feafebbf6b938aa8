# Parapet-NoC

Parapet-NoC is a time-triggered network on chip for sixteen tiles. It is a
4x4 mesh of 64-bit source-routed links. Scheduled (TT) messages cross it
bufferless with zero jitter, and best-effort (BE) wormhole traffic uses the
link cycles the schedule leaves free. Each tile port has its own AXI4 clock.
Firmware loads and switches schedules through one APB4 port.

```
                 APB4 (clk_noc)                     tile AXI4 ports (aclk[t])
                      |                                  |
                 +----------+   config bus, control   +--------------------------------+
                 | ppn_regs |------------------------>| ppn_tile x16                   |
                 +----------+                         |  ppn_ni: AXI4 slave, async     |
                                                      |    FIFOs, TX/RX buffers, BE    |
                                                      |    queues, injector, ejector   |
                                                      |  ppn_sched: banks, walker      |
                                                      |  ppn_time: global time, sync   |
                                                      |  ppn_guard: windows, cut-off   |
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
- C reference model over DPI that compiles schedule text into bank and window
  images and enforces the schedule rules.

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

- Not built yet: agreement (ppn_agree), monitor (ppn_mon), diagnosis
  (ppn_diag), recovery (ppn_recover) and power (ppn_pwr). Events do not
  switch modes, faults are neither classified nor localized nor fenced, and
  the tests mode_switch and fault_sweep do not exist yet. The Q-channel and
  performance-level outputs sit at their idle values and their inputs are
  ignored.
- commit_switch fails: a commit that meets a mode switch needs agreement.
- Until the monitor exists, no other arrival vouches for local time, so one
  mismatching sync makes a tile fail-silent.
- The NI sends zero payloads for probe, report and decision messages, and it
  drops arrivals on those ports. The class code in RX status is always zero.
- After a cycle without a branch decision (bad branch root, late branch
  instant) the next cycle's power entries are not handed on. tb_sched reports
  this as a known line.
- A tile that missed a decision rejoins by its own branch chain; the Murphi
  model shows it must use the decision's mode (doc/agreement_model.rst, F4).
  This waits for the agreement unit.
- `make formal` is not in CI yet. Its guardian cut-off proofs pass (bmc of 20
  steps with the real window RAM, and an unbounded pdr proof with the RAM's
  read data left free). The 2x2 router mesh proofs of credit safety and no
  collision are unfinished: bmc found no counterexample in 8 steps, and pdr
  did not converge within 25 minutes. The wrappers' concurrent SVA copies have
  not been run in Verilator.
- Coverage, synthesis and layout have not been run. The RAM wrappers and the
  clock gate are behavioural models with no macro or cell mapping yet.
- Mutants: 19 of the 30 are drawn, for the units built so far. All are killed
  except two waived as equivalent (dv/mutants/waivers.tsv).
- A BE worm whose output VC has lost all four credits stays blocked until
  that output is fenced.
- BE_DROPS can undercount: a router drop and an ejector drop in one cycle, or
  drops at several router inputs in one cycle, count once, because the tile
  status carries one drop bit.
- The ejector's stall-limit drop mode is exercised only in the NI's unit test;
  the top-level BE load never fills a receive queue for that long.
- The top-level AXI agent keeps one write and one read outstanding per tile,
  and WRAP and FIXED bursts are exercised only in the NI's unit test.
