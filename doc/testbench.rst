Top-level testbench
===================

The top-level testbench drives ``ppn_top`` with the default configuration
through its ports only. Expected values come from the C reference model,
which is linked in over DPI, and from the latency formula of the interface
specification. Faults and the pre-start check are applied with ``force`` and
``release`` on two internal nets: the router output registers
(``router_out_flit[t][p]``) and the flit that the NI of a tile hands to its
guardian (``gen_tile[t].u_tile.ni_flit``). The RTL carries no test hooks.

Running
-------

``make tb-build`` builds ``build/tb/Vtb_top`` with Verilator (``--timing``,
``--assert``, ``--x-initial unique``). ``make tb-run TEST=<name> SEED=<n>``
runs one test with random register initialization seeded from ``SEED``.
``make test`` runs every test named in ``dv/tb/tests.txt``. A test prints
``PASS <name>`` when it ends without a failure. Every failed check prints a
line starting with ``FAIL`` and the test ends with ``$fatal``, at once after
20 failures or else at its end.

==================  ==========================================================
plusarg             meaning
==================  ==========================================================
``+TEST=<name>``    test to run (default ``cold_start``)
``+SEED=<n>``       seed of tile clock periods, delays, backpressure and data
``+BE_LOAD=1``      best-effort load from every tile in the tests that take it
                    (on by default in ``tt_latency``)
``+IMAGE=<path>``   schedule text of the first image instead of the test's own
``+IMAGE_B=<path>`` schedule text of the second image (commit tests)
==================  ==========================================================

Clocks and resets
-----------------

``clk_noc`` runs at 3.0 ns. Each tile clock has its own period, drawn from the
seed between 2.5 ns and 12 ns, and its own phase. Both resets are asserted at
time zero and released at random points, and the tile resets are released on
their own clocks. A cycle watchdog counts ``clk_noc`` cycles against a limit
set by each test from its schedule's cycle length, and a test that reaches it
fails.

The testbench checks on every tile clock edge that no tile port raises
``AWREADY``, ``WREADY`` or ``ARREADY`` while its tile reset or the NoC reset is
asserted, and no ``BVALID`` or ``RVALID`` while its tile reset is asserted.

Agents
------

The APB agent issues one transfer at a time with the setup phase on the call
and waits for ``PREADY``. Its tasks are ``apb_write``, ``apb_read``,
``poll(addr, mask, value, timeout)`` and ``load_image(path)``. ``load_image``
has the model compile the schedule text and then writes, for every tile, the
model's entries (the three words of each entry at offsets +0, +4 and +8), the
guard windows, the eight GUARD_ROOT entries and the sixteen BE routes, and
last the cycle length register of the bank that SCHED_BANK_SEL selects.
Register addresses are constants in ``ppn_tb_regs_pkg``.

Each tile has an AXI4 master agent on its own clock. ``write_burst`` drives
AW and W in parallel with random valid delays and takes B with random
``BREADY`` backpressure; ``read_burst`` takes R with random ``RREADY``
backpressure. The agent draws a random ID for every transaction and checks
``BID``, ``RID``, ``RLAST`` on the last beat only, and that no response is
EXOKAY. One write and one read can be outstanding per tile. While a tile's
reset is asserted every valid is held low and a transaction in flight ends as
lost.

Scoreboard
----------

Before a test starts the network, it writes every TX buffer that a message of
its images sends from. Word ``k`` of TX buffer ``p`` of tile ``t`` in version
``v`` is ``{4'hA, t, 3'b0, p, k, 8'h5C, v}``. Tests rewrite TX buffers with
new versions while the network runs. The scoreboard records for every version
when its burst started and when its B arrived.

Each tile reads whole RX buffers (ten words) of every port that a message of
the running images reaches. For each read the scoreboard does the following:

1. It takes the arrival time from word 9, finds the cycle that holds it from
   the epoch (EPOCH_LO, EPOCH_HI) and the cycle lengths, and finds the
   scheduled message of that cycle's image and mode with this destination,
   port and source (word 8) whose delivery tick, by the model, is the arrival
   time less the cycle start. No such message is a failure.
2. It checks word 8: ``valid``, class good, ``words``, ``seq`` equal to the
   low eight bits of the cycle, ``mode`` equal to the mode the model's branch
   chain gives for that cycle, and zero reserved bits.
3. It checks that the payload is one version of the sender's TX buffer, that
   the version was written before the injection tick and that no later
   version had been published well before it, and that versions seen in one
   RX buffer never go back.
4. It checks that the read is not stale: no scheduled publication into that
   buffer falls between the arrival shown and the start of the read, less a
   margin of 64 ticks for the clock crossing.
5. It checks that the publish counter in word 8 advanced by exactly the number
   of publications that the schedule places between this read's arrival time
   and the previous one's.
6. It computes the latency as the arrival time less the cycle start and the
   instant, compares it with ``T_tx + 2R + (F - 1) + T_rx`` computed from the
   specification's constants, and records it per message. A message whose
   samples show two latencies has jitter and fails.

The block's own assertions watch the forced nets, so the testbench switches
them off while a force or overwrite is applied and for two cycles after it.

The testbench maps the block's ``now`` to its own ``clk_noc`` count by one
TIME_LO read after the start, taking the value as ``now`` on the edge on which
the read completed.

A best-effort generator sends packets from every tile to random tiles on
random VCs and drains every receive queue. Each payload word names the
source, destination, VC, length and a serial number. The receiver checks the
descriptor and payload, that packets of one source, destination and VC arrive
in order, and that none is missing or duplicated.

Tests
-----

======================  ==========================================================================
test                    checks
======================  ==========================================================================
``tt_latency``          Loads ``dense.txt`` with the firmware sequence and runs 200 schedule
                        cycles while every tile reads its RX buffers. It prints one ``LATENCY``
                        line per scheduled message with the formula's latency and the measured
                        one, and fails on any jitter, mismatch, or message never sampled when it
                        is the only one for its buffer. Every measured message of at most seven
                        routers and ten flits must arrive within 36 ticks. TT collision and guard
                        violation counters, TILE_STOPPED and TILE_CUTOFF must stay zero. Every
                        tile also sends BE packets as fast as its port takes them and receives
                        BE traffic throughout (``+BE_LOAD=0`` switches this off). Every test
                        with BE traffic fails when the flits of lost packets exceed the sum of
                        the BE_DROPS counters.
``cold_start``          After reset: ID, HWCFG, and STATUS with nothing running or loaded. A start
                        of unloaded bank 1 is refused with PSLVERR and sends nothing. After
                        ``load_image`` STATUS shows LOADED1 only. The firmware sequence then
                        starts bank 1, the epoch is the start plus ``start_lead``, every tile
                        runs with valid time, TICK and CYCLE_LO agree with TIME_LO, the first
                        ten cycles pass the scoreboard, and a second commit naming the active
                        bank is refused.
``prestart_block``      A TT data message (head, payload, tail with a correct CRC) forced onto
                        the local link of tile 5 and of the time master, once before any load and
                        once after loading but before the start. No router output in the mesh
                        may carry a flit, the destination RX buffer stays unpublished and its
                        RX_NEW interrupt bit clear. GUARD_VIOLATIONS of each forced tile must
                        count the eight blocked flits. The network then starts and runs.
``noc_reset``           A NoC reset in mid-traffic. The READY monitors run throughout. Reads
                        that span the reset end with OKAY or with SLVERR and zero data, and at
                        least one must end with SLVERR. An APB read in the first cycle after the
                        reset, and a tile read on the first tile clock edge, are served. Nothing
                        runs or is loaded afterwards, the mesh stays quiet, RX buffers read as
                        unpublished, a restart without reload is refused, and a reload and
                        restart runs through the scoreboard.
``tile_reset``          Every tile in turn, in random order, is reset alone while the whole
                        network carries traffic. An access on the first tile clock edge after its
                        reset (a TX write on even turns, a TILE_STATUS read on odd ones) is
                        served. The scoreboard keeps checking every tile, so the tile's messages
                        keep carrying its last published copy and other tiles see no change.
                        With ``+BE_LOAD=1`` BE packets to or from the tile in reset may be lost
                        and all others must arrive.
``commit``              Images ``dense.txt`` in bank 1 (running) and ``detour12.txt`` in bank 0.
                        COMMIT_AT_CYCLE of the current cycle plus one, written mid-cycle, is
                        refused with PSLVERR, STATUS.COMMIT_REFUSED and the interrupt bit. The
                        current cycle plus two, timed from TIME_LO to complete on the last tick
                        of cycle ``n - 2``, is accepted. ACTIVE_BANK must change in cycle ``n``
                        and the scoreboard expects the second image on every tile from cycle
                        ``n`` on.
``commit_switch``       Both banks hold ``agree.txt``. A commit for cycle ``n`` is written, then
                        an event in cycle ``n - 2`` after the tile's cut-off tick, so the mode
                        switch is decided in cycle ``n - 1`` and falls on the commit boundary.
                        Every tile must run the switched mode of the new bank from cycle ``n``.
``detour12``            Loads ``detour12.txt``. Every twelve-hop message is read on its delivery
                        tick. A thirteen-hop BE route and a route that goes north before west are
                        refused with PSLVERR and leave the entry unchanged, and a twelve-hop
                        west-first route is accepted. With ``+BE_LOAD=1`` packets also travel the
                        twelve-hop route.
``rx_atomic``           Picks the RX buffer with the shortest gap between arrivals, has its
                        sender rewrite the TX buffer back to back, and places reads across the
                        arrivals. Every read must return one whole published message. At least
                        one read must span an arrival.
``model_rules``         Every ``bad_*.txt`` case must be refused with the rule that its comment
                        or name gives (``-1`` for a parse error), and every other case accepted.
``be_transient``        BE packets from tile 5 to tile 7 cross router 5's east output. The tail
                        flit of the first packet is made invalid for one cycle on that link by
                        overwriting the output register (a force would also hide the router's
                        next write). Twelve later packets on the same VC must all arrive.
======================  ==========================================================================

Design review coverage
----------------------

==================  ============================================================================
row                 test
==================  ============================================================================
DR3, R6             ``commit``
DR4                 ``cold_start``, ``noc_reset``
DR5                 ``tile_reset`` with ``+BE_LOAD=1`` (tile reset only; clock gating is not
                    tested)
DR6                 ``prestart_block``; every test starts through the start-up sync
DR7, R1, R5         ``model_rules`` (``bad_rule5*``, ``bad_rule6*``, ``bad_rule4``)
DR8                 ``detour12``
DR9                 ``rx_atomic``
DR10                ``tt_latency`` (dense image within the limit), ``model_rules``
                    (``bad_windows``)
R2                  ``be_transient``
R4                  ``noc_reset``
DR1, DR2, R3        not covered by these tests (fault injection, diagnosis and recovery)
==================  ============================================================================

Planned tests
-------------

These tests wait for units that are not built yet. Each is written from a
rule that the interface specification already states.

=========================  =====================================================================
test                       what it will check
=========================  =====================================================================
``mode_switch``            Slack, power and fault events raised at random ticks, one on a branch
                           instant; every tile changes mode on the same boundary, as the model's
                           mode sequence gives.
``fault_sweep``            Drop, corrupt, delay and misroute at each of the 80 resources, one at
                           a time; a table of detected, localized, ambiguous and missed faults
                           with the cycles to each result. Includes the rows for tiles and
                           routers 5 and 10 (DR1).
``diag_router_fault``      A fault on router 5 (an attachment's router): the other tiles keep
                           sending and take the detour (DR1).
``transient_tile``,        A one-flit transient on a tile's injection and on a link: nothing is
``transient_link``         cut off or fenced, and suspicion decays (DR2).
``fence_late_reports``     Corner router 3 dies; once it is fenced, reports of the cycle before
                           the fence charge nothing, and no neighbour is named (R3).
``agree_stale_copy``       A decision copy held past the boundary is dropped; the tile stays
                           stopped and rejoins two cycles later in the network's mode (Murphi F1).
``report_cutoff``          Slack raised between the two report copies with the first copy lost:
                           the switch comes at the cycle the model predicts (F2).
``stopped_bank_switch``    A tile that missed both decision copies in cycle ``n - 1`` still
                           switches bank at ``n`` and rejoins from the new bank (F3).
``rejoin_after_switch``    A tile that missed the decision of a mode switch runs in the
                           network's mode two cycles later (F4).
``commit_late``            COMMIT_AT_CYCLE written in cycle ``n - 1`` is refused; one written on
                           the last tick of ``n - 2`` is accepted (F5).
``commit_bank_locked``     Every bank write between a commit's acceptance and the ACTIVE_BANK
                           change ends with PSLVERR (F6).
``rejoin_late_copy``       A single decision copy on the tick before the branch instant, the
                           longest chain and a busy RAM port give no overrun (F7).
``gated_tile_be``          A clock-gated tile under BE load: other tiles' BE traffic keeps
                           flowing (DR5).
=========================  =====================================================================
