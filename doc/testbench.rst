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

====================  ==========================================================
plusarg               meaning
====================  ==========================================================
``+TEST=<name>``      test to run (default ``cold_start``)
``+SEED=<n>``         seed of tile clock periods, delays, backpressure and data
``+BE_LOAD=1``        best-effort load from every tile in the tests that take it
                      (on by default in ``tt_latency``)
``+IMAGE=<path>``     schedule text of the first image instead of the test's own
``+IMAGE_B=<path>``   schedule text of the second image (commit tests)
``+PWR_TRACE=<t>``    prints every change of tile ``t``'s Q-channel and performance
                      pins, at the top and at the tile's ports, and the power
                      model's synchronizer view on the edges around each change
``+PWR_ACK_STAGES``   synchronizer stages the power model puts on ``perf_ack``
                      (1 to 4); any value but 2 fails the run, for diagnosis only
====================  ==========================================================

Clocks and resets
-----------------

``clk_noc`` runs at 3.0 ns. Each tile clock has its own period, drawn from the
seed between 2.5 ns and 12 ns, and its own phase. Both resets are asserted at
time zero and released at random points, and the tile resets are released on
their own clocks. A cycle watchdog counts ``clk_noc`` cycles against a limit
set by each test from its schedule's cycle length, and a test that reaches it
fails.

The testbench keeps its own view of each reset inside the block. It holds a
reset for two edges of that reset's clock after the port input rises, the
release latency given in the interface specification (Clocks and resets). On
every tile clock edge it checks that no tile port raises ``AWREADY``,
``WREADY`` or ``ARREADY`` while its tile reset is held, or while the NoC reset
is held from the third edge of the tile's clock after ``rst_noc_n`` fell, and
no ``BVALID`` or ``RVALID`` while its tile reset is held. On every
``clk_noc`` edge it checks that ``PREADY`` is low while the NoC reset is held.

Agents
------

The APB agent issues one transfer at a time with the setup phase on the call
and waits for ``PREADY``. With ``read_noise`` set it drives a new PWDATA value
in every cycle of a read. Its tasks are ``apb_write``, ``apb_read``,
``poll(addr, mask, value, timeout)`` and ``load_image(path)``. ``load_image``
has the model compile the schedule text and then writes, for every tile, the
model's entries (the three words of each entry at offsets +0, +4 and +8), the
guard windows, the eight GUARD_ROOT entries and the sixteen BE routes, and
last the cycle length register of the bank that SCHED_BANK_SEL selects.
Register addresses are constants in ``ppn_tb_regs_pkg``. The register unit
test ``tb_regs`` has its own copy of the map, written from the interface
specification, and reads ``sw/ppn_regs.h`` through a small C file that lists
every macro of the header, the function-like ones with sample arguments
(``TILE(15)``, ``SCHED_ENTRY_ADDR(15, 1023, 12)``). It compares every offset,
field shift, mask, single-bit flag, class and kind code, limit and reset
value of the header with its map, 247 values in all, prints every
difference, and fails when one differs or when a name that the C file lists
is missing from the header or left uncompared. As deliberate test bugs, a
scratch copy of the header was given a wrong field shift
(``FAULT_LOG_RES_SHIFT`` 20), a wrong mask (``DIAG_THRESHOLD_MASK`` 0x7F) and a
wrong reset value (``PWR_TIMEOUT_RESET`` 255), and ``tb_regs`` built against it
named all three and failed. The copy is not kept.

Each tile has an AXI4 master agent on its own clock. ``write_burst`` drives
AW and W in parallel with random valid delays and takes B with random
``BREADY`` backpressure; ``read_burst`` takes R with random ``RREADY``
backpressure. The agent draws a random ID for every transaction and checks
``BID``, ``RID``, ``RLAST`` on the last beat only, and that no response is
EXOKAY. Bursts are INCR, WRAP or FIXED as the caller asks. By default one
write and one read are open per tile, each holding the port from its call to
its last response. With ``outstanding`` raised, concurrent callers keep up to
eight writes and eight reads open, AW and W are issued in call order, and each
B and R beat goes to the oldest open transaction with its ID. The agent
records the most transactions it had open at once and the WRAP and FIXED
bursts it issued. While a tile's reset is asserted every valid is held low and
a transaction in flight ends as lost. A reset pulse shorter than the tile
clock's low phase is seen on no falling edge, so a test that applies one ends
the open transactions itself (``lose_open``).

Each tile clock reaches its port through a model of the tile's clock
controller (``tb_clkctl``), which runs on the free-running tile clock. It is
reset with ``rst_noc_n`` into Q_RUN and runs the tile clock while in reset, as
the interface specification asks of such a controller. It answers a quiesce
request by accepting or denying after a delay that the test sets, stops the
tile clock while the Q-channel is stopped and restarts it when ``qreqn``
rises, drives ``qactive`` when the test asks, and acknowledges performance
requests after random delays. It checks that ``qreqn`` falls only in Q_RUN and
rises only after an accept or a denial, that ``perf_req`` rises only with
``perf_ack`` low and falls only after it rose, and that ``perf_level`` holds
from the request until the acknowledge falls. Its outputs never change on a
rising edge of ``clk_noc``, so the block's synchronizers and the testbench see
each change on the same edge. Outside the power tests it accepts every request
within a few cycles.

The power tests compare ``qreqn``, ``perf_req`` and ``perf_level`` of every
tile on every NoC edge with a model of the power controller written from its
document. The model takes the image's power entries on their instants, the
four asynchronous inputs through two modelled synchronizer stages, and the
tile's idle state from its AXI pins: a tile is idle when no transaction has
been open at its port for 48 NoC cycles. PWR_DENIES, PWR_TIMEOUTS, PWR_STATE
and the ``pwr_deny`` and ``pwr_timeout`` pulses of each tile's status
(``tile_stat``) are compared with the model's counts at quiet times.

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
Only assert and assume directives are switched (``$assertcontrol``), because
Verilator applies assertion control to the whole model, and the cover points
must keep sampling while a fault is applied.

The testbench maps the block's ``now`` to its own ``clk_noc`` count by one
TIME_LO read after the start, taking the value as ``now`` on the edge on which
the read completed.

A best-effort generator sends packets from every tile to random tiles on
random VCs and drains every receive queue. Each payload word names the
source, destination, VC, length and a serial number. The receiver checks the
descriptor and payload, that packets of one source, destination and VC arrive
in order, and that none is missing or duplicated.

End-of-test checks
------------------

Most tests end with a health check over APB. TILE_STOPPED, TILE_CUTOFF and
TILE_FAILSILENT must read zero, or show exactly the tiles that the test
stopped or cut off, and COLLISIONS of every tile must read zero. Outside the
agreement tests GUARD_VIOLATIONS of every tile must also read zero and
TILE_RUNNING must show every tile. SCHED_ERRORS, ROUTE_ERRORS, BE_DISCARDS and
BE_REJECTS of every tile must read zero, or the counts that the test provoked
and counted itself. Every top-level test compares these four counters at its
end except ``model_rules``, which runs no network, and ``fault_sweep``
compares them after each of its runs (Fault tests).
``fence_clear_healthy``, the fault tests, ``be_transient``,
``firmware_sequence`` and ``fence_clear_refault`` check the four counters
alone.

The general health check also requires MON_OVERRUNS zero at every tile,
except at tiles that a test opens with its reason, whose counts are then
printed. It is called by ``tt_latency``, ``cold_start``, ``prestart_block``,
``noc_reset``, ``tile_reset``, ``commit``, ``commit_switch``, ``detour12``,
``rx_atomic``, the power tests, ``gated_tile_be``, ``be_stall_drop``,
``axi_mixed``, ``scrub``, ``rx_back_to_back``, ``failsilent_rejoin``,
``be_guard_loss``, ``replica_latency``, ``replica_two_pairs``,
``replica_marking`` and ``replica_reset``. The agreement, fault,
count and stop tests end with checks of their own that do not read
MON_OVERRUNS.

Tests that provoke faults expect counts that follow from what the testbench
sent. A TT drop or delay fault, an edited or held decision, report or sync
copy, a fence, a quiesced tile and flits blocked by the guardian change no
route, send no BE flit toward a fenced output and damage no schedule word
that a walker reads, so all four counters must stay at zero in those tests.
Where the test runs the model's fault simulation of its fault (the transient
tests, ``firmware_sequence`` and ``fence_clear_refault``), ROUTE_ERRORS of
each tile must equal the model's count of ticks on which that router refused
a head. A count that the testbench cannot know is opened at the tiles that
the stimulus can reach. It is printed with its reason and not compared, and
every other count must still match.

=====================  ==============================================================
test                   expected counts other than zero
=====================  ==============================================================
``be_transient``       BE_REJECTS one at tile 7
``ecc_walk_fatal``     SCHED_ERRORS one at the faulty tile
``count_*``            as given for each test below
``scrub``              SCHED_ERRORS open at tile 0, whose bank 0 holds the uncorrectable
                       words
=====================  ==============================================================

Each comparison fails when its expectation is wrong. As deliberate test bugs, a
copy of the testbench was built with one expected count changed by one at one
tile in each of ``be_transient``, ``fault_master_tile``, ``firmware_sequence``,
``count_be_fence_cut``, ``diag_router_fault``, ``transient_tile``,
``transient_link``, ``fence_late_reports``, ``fence_clear_refault``,
``pwr_accept`` and ``scrub``, and each of these tests then failed at seed 1 on
the counter that was changed, naming its tile. The copy is not kept.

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
                        tile also sends BE packets as fast as its port takes them and receives BE
                        traffic throughout (``+BE_LOAD=0`` switches this off). Every test with BE
                        traffic fails when the flits of lost packets exceed the sum of the
                        BE_DROPS counters. A passive monitor times every TT message on each eject
                        link (``router_out_flit[t][4]``) and every read at each tile port by the
                        testbench's own edge count. The syncs relate that count to global time:
                        word 0 is the master's ``now`` on the injection tick, so the head leaves
                        the eject link ``T_tx + 2R - 1`` ticks later, and every sync must give the
                        same offset. Every scheduled message of each whole cycle must leave its
                        eject link exactly once, without a gap, with a good CRC, its head on the
                        formula's tick and its tail ``T_rx + 1`` ticks before its delivery tick,
                        and no other TT message may appear. In every whole RX buffer read, the
                        arrival time must be both a monitored tail plus ``T_rx + 1`` and the
                        delivery tick of a scheduled message by the formula, the status and
                        payload must be the ejected ones, and the publish counter must equal the
                        monitored tails into that buffer up to the arrival. For this check the
                        tails are timed by the testbench's own count of global time, which
                        starts at minus the NoC reset's release latency when ``rst_noc_n``
                        rises, so that it is zero when the NoC reset ends. A read whose AR was
                        accepted on or after a monitored message's publication tick must return
                        that message or a later one. Every buffer is read once more after the
                        readers stop.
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
                        Router 6 closes the cut worm with a poisoned tail, so BE_REJECTS must
                        read one at tile 7, and the four error counters zero elsewhere.
``pwr_accept``          Loads ``power.txt``: tile 3 is quiesced on tick 200 and woken on tick 360
                        of every cycle, and tile 6 requests levels 5, 9 and 12 on ticks 60, 260
                        and 264. For four cycles the clock controller accepts after one to eight
                        tile cycles. Every pin of every tile follows the power model, tile 3's
                        clock stands still and PWR_STATE reads 1 in mid-window, and after each
                        wake tile 3 reads its RX buffer (whose message was published while its
                        clock was stopped) and rewrites its TX buffer, all through the
                        scoreboard. PWR_DENIES and PWR_TIMEOUTS stay zero and IRQ_STATUS.POWER
                        stays clear.
``pwr_deny``            The clock controller denies two requests, then a TILE_STATUS read held
                        open by RREADY across the quiesce instant makes the tile busy, and a
                        third cycle is accepted again. Each denial is counted once in
                        PWR_DENIES and the status pulses, the clock never stops while denied,
                        and IRQ_STATUS.POWER and ``irq_noc`` rise and clear with a write of one.
``pwr_late_accept``     PWR_TIMEOUT reads 256 after reset and is set to 24. The accept comes
                        about 64 NoC cycles after ``qreqn`` falls, and tile 6 acknowledges each
                        phase after about 48, so each waiting phase times out once and is
                        counted in PWR_TIMEOUTS with IRQ_STATUS.POWER. The handshakes still
                        complete and the tile is woken as scheduled.
``pwr_qactive``         ``qactive`` raised in the middle of the quiescent window ends it before
                        the wake entry, which then finds Q_RUN. ``qactive`` high on the next
                        quiesce instant makes it a counted denial.
``pwr_perf``            Six cycles of tile 6's three levels with fast and slow acknowledges. The
                        third entry is held behind the second handshake in every cycle,
                        ``perf_level`` ends every cycle at the last level requested, and the
                        clock controller's stability check runs on every change.
``pwr_tile_reset``      Tile 3's reset is asserted while its clock is stopped, once released
                        while still stopped and once on the tile clock after the wake, followed
                        by a TX write on the first edge. Neither disturbs the power controller,
                        and the port and the scoreboard work after each wake.
``gated_tile_be``       Tile 3 is gated every cycle of ``power.txt`` while every tile sends BE
                        packets to random tiles, BE_STALL_LIMIT at 64. Tile 3's own agent runs
                        only between its wake and the next quiesce, and a cycle whose quiesce
                        finds that port still busy is refused by the model and skipped. At least
                        three of six cycles must be gated. In every gated window the other tiles
                        must receive BE packets, tile 3 none. At the end the flits
                        of lost packets to each tile must equal that tile's BE_DROPS exactly,
                        tile 3 must have dropped some, and packets to it must arrive again
                        after its first window (DR5).
``be_stall_drop``       ``dense.txt`` with BE load between every pair except toward tile 9, which
                        stops reading its receive queue while tiles 1, 6 and 14 send it
                        eight-word packets. Within 600 cycles, under the default limit, nothing
                        is dropped or lost. With BE_STALL_LIMIT 96 the first drop must come at
                        least 96 cycles after the ejector last took a head, which restarts the
                        shared wait count, and at most 160 cycles after the last BE flit entered
                        the ejector. The other VC can still take the flits of an open packet
                        while a head waits, so the flits give no lower bound. The lost flits to
                        every tile must equal its BE_DROPS.
``be_eject_rate``       ``rx_back_to_back.txt``, in which tile 9 receives no TT flit, with every
                        tile clock at 3.0 ns. For each length of one to eight words, tile 9
                        drains its receive queue with six BE_RX reads of exactly one packet
                        open, while one source sends on one VC, two sources on the two VCs, six
                        sources on one VC and six on both. Over a window of 2,000 cycles after
                        400 cycles of warm-up it counts BE flits and heads leaving each
                        source's NI (``ni_flit``) and on tile 9's eject link, and packets
                        delivered into the receive queue, from the reads and BE_RX_COUNT read
                        at both ends of the window. It prints one ``RATE`` line per case. Every
                        case must deliver at least 95% of the packets that arrived on the eject
                        link. The eject link must carry at least 95% of its free ticks (the
                        window less the TT flit ticks that the model gives it) when every
                        source had a whole packet waiting for at least half the window, and
                        otherwise 95% of the injected flits. In the six-source cases the
                        sources must be backlogged that way, or the link check cannot run and
                        the case fails. Every packet must arrive intact and in order, and
                        BE_DROPS must stay zero.
``axi_mixed``           ``dense.txt`` for 40 cycles with every agent keeping up to four reads and
                        writes open: two RX readers and two TX writers per tile, a register
                        reader, and BE traffic in INCR and FIXED bursts. RX buffers are read
                        whole through the scoreboard, in WRAP bursts of payload words (one
                        version of one source, each word in place), as a WRAP of words 9 and
                        8, and as FIXED bursts of word 9. TX buffers are written in INCR or WRAP
                        bursts. TILE_STATUS, TIME, CYCLE, IRQ_ENABLE and BE_RX_COUNT are read in
                        INCR or FIXED single beats and checked. A WRAP TX write from word 2, a
                        two-beat register read, a write to TILE_STATUS and a read of 0x0400 must
                        end with SLVERR, SLVERR, SLVERR and DECERR. Every tile must have had
                        two writes and two reads open at once and issued WRAP and FIXED bursts,
                        and lost BE flits must equal BE_DROPS per tile.
``firmware_sequence``   The customer's sequence with ``modes.txt``: ``apb_write(SCHED_BANK_SEL,
                        1)``, ``load_image``, EVAL_TICK1 from the image (``load_image`` does
                        not write it), ``apb_write(COMMIT_AT_CYCLE, n)`` and a poll of
                        STATUS.ACTIVE_BANK. A permanent fault of a seed-chosen kind is applied
                        to a link that the model names without an earlier group, from tick 0
                        two cycles on. After the evaluation that names it, FAULT_LOG_COUNT
                        must show one entry, ``apb_read(FAULT_LOG)`` must return valid, the
                        model's class, the link's id and the naming cycle, and a second read
                        zero. ROUTE_ERRORS of every tile must then equal the model's count for
                        the fault, and the other three error counters read zero.
``scrub``               Every RAM row of every tile is first set to the zero codeword through the
                        storage of ``ppn_ram_sp``, then ``power.txt`` runs in bank 1. In bank 0 of
                        tile 0 the block's check bits of a written entry and window must match the
                        specification's SECDED. One bit is flipped in entry 40, in window 20 and
                        in each of entries 48 to 79, and two bits in entry 47. The scrub walks
                        with INTERVAL 64 until SCRUB_FATAL counts entry 47 and is stopped there.
                        Each of entries 48 to 79 is then raced once: the scrub is enabled for one
                        read, one entry per cycle with the enable moved a tick at a time from 23
                        ticks before a cycle boundary to 8 after it, and the APB write of that
                        entry follows back to back, so it waits for the scrub's acknowledge. From
                        the boundary on, tile 0's monitor arms its eight RX entries while a wake
                        entry between each pair of syncs keeps its TX walker reading, so the
                        walkers hold the bank RAM and a write-back can still be pending when the
                        APB write arrives. SCRUB_CORRECTED must rise by one for every race entry,
                        which shows that the scrub read it first. Entry 40 and window 20 must be
                        stored corrected and read back right, every race entry must end with the
                        APB data, and the bank RAM's write port must show no write-back after the
                        APB write. SCRUB_CORRECTED and ECC_CORRECTED must count 34, SCRUB_FATAL
                        one, SCRUB_LAST must name entry 47, and IRQ_STATUS.SCRUB_FATAL must rise
                        with ``irq_noc``. At least one write-back must have been dropped for the
                        APB write. The scrub reads entry 47 in bank 0, which no walker needs, so
                        the tile itself reports no uncorrectable word.
``ecc_walk_fatal``      ``dense.txt`` runs in bank 1. Two bits are flipped in every mode header of
                        bank 1 of one random tile. Two cycles later TILE_STOPPED must show that
                        tile only and IRQ_STATUS.TT_STOPPED must be set. For two more cycles the
                        tile's NI must hand no TT head to its guardian, and the tile must still
                        be stopped at the end.
``rx_back_to_back``     ``rx_back_to_back.txt`` delivers an eight-word message into RX buffer 3
                        of tile 6 every 64 ticks while tile 5 rewrites its TX buffer back to
                        back. Tile 6 reads with RREADY low 95% of the time, so reads span two or
                        more arrivals. Every read must return one whole published message, and
                        at least one must span two arrivals (DR9).
``count_sched_errors``  ``dense.txt`` runs in bank 1. On two random tiles that are neither the
                        time master nor a manager attachment, two bits are flipped in the first
                        TX entry of every valid mode at one and in the first window of every
                        used mode at the other. Two cycles later the first tile must be stopped,
                        the second cut off, and SCHED_ERRORS must read one at both and zero
                        elsewhere, and still so three cycles later. A GUARD_CLEAR of the second
                        tile half way through a cycle must let its count reach two, and a clear
                        of the first tile's count must leave it at zero.
``count_route_error``   A one-flit misroute fault on tile 0's NI picks the head of a BE packet to
                        a random tile, so its first code leads north or west. ROUTE_ERRORS must
                        read one and BE_DISCARDS the packet's flits (words plus two) at tile 0,
                        and every other count of these two, BE_REJECTS and BE_DROPS zero. A
                        second packet on the same route must arrive.
``count_be_reject``     A one-flit corrupt fault on tile 5's NI flips a payload bit of a BE
                        packet to tile 7. BE_REJECTS must read one at tile 7 and zero elsewhere,
                        with BE_DROPS, BE_DISCARDS and ROUTE_ERRORS zero everywhere. A second
                        packet must arrive unpoisoned and leave the count at one.
``count_be_discard``    ``modes.txt`` runs with the eject-link, mode and diagnosis checks of the
                        agreement tests. A link that BE routes cross and no TT message uses is
                        fenced by FENCE_SET, and eight BE packets are sent over it while every
                        other route carries BE load. None may arrive, and BE_DISCARDS of the
                        router that drives the link must equal their flits (words plus two
                        each), with the other counts of the four error counters zero. After
                        FENCE_CLEAR one packet on each route over the link must arrive and the
                        counts must stay. Every other packet must arrive intact, and BE_DROPS
                        must read zero everywhere.
``count_be_lost_tail``  ``modes.txt`` with the same checks. A BE packet between two random tiles
                        loses its tail on the destination's eject output, so that the head of
                        the next packet on its VC reaches the ejector in the tail's place. A
                        third packet loses its tail on a random link of the route, where the
                        next router closes the worm with a poisoned tail. After each loss only
                        the packet behind it may arrive, and BE_REJECTS of the destination must
                        read one and then two, with the other counts of the four and BE_DROPS
                        zero. Other BE load keeps off the destination and that link.
``count_be_fence_cut``  ``modes.txt`` with the same checks. A link that BE routes cross and no
                        TT message uses is fenced by FENCE_SET as soon as the head of a
                        ten-flit BE packet over it leaves the router that drives it. The
                        testbench counts the packet's flits on the link and on the
                        destination's eject output. Some but not all must leave, at least one
                        and at most those that left must arrive, followed by one poisoned
                        tail, and after 600 cycles BE_DISCARDS of the driving router must
                        equal ten less the flits that left and BE_REJECTS of the destination
                        one, with the
                        other counts of the four and BE_DROPS zero. After FENCE_CLEAR a packet
                        on the same route must arrive.
``count_be_other_vc``   ``modes.txt`` with the same checks. A BE packet between two random tiles
                        loses its tail on the destination's eject output. A packet on the other
                        VC must then arrive within 5,000 cycles with the four error counters
                        zero everywhere, and only the next packet on the first VC may reject
                        the open packet: BE_REJECTS of the destination must read one after it
                        arrives.
``noc_release``         The NoC reset alone, first on an idle block (``dense.txt`` loaded, nothing
                        started) and then in mid-traffic, with every tile reading RX buffers,
                        rewriting TX buffers and sending BE packets. In mid-traffic a ten-beat RX
                        read of a random probe tile is held open by RREADY, and an APB read of a
                        BE route is in its access phase when ``rst_noc_n`` falls. The master
                        drops that APB read during the reset, and it must get no PREADY. After
                        the release a STATUS read is set up on the first ``clk_noc`` edge after
                        the reset ends. It must complete on the next edge and show no bank
                        running, active or loaded. The probe tile presents a TX write and a
                        TILE_STATUS read whose valids are first sampled on the first tile edge
                        after the reset ends. AW and AR must be accepted within the release
                        bound below, both must end with OKAY, and TILE_STATUS must show the tile
                        not running. The written words must read back and the RX status words
                        must read zero. Every beat of the open read that was not yet shown when
                        the reset asserted must carry SLVERR and zero data. The block is then
                        reloaded, restarted and checked by the scoreboard.
``tile_release``        The reset of one random tile alone, first on an idle block and then in
                        mid-traffic as in ``noc_release``. In mid-traffic a ten-beat RX read at
                        that tile is held open, and an APB read of one of its guard windows is in
                        its access phase when ``aresetn`` falls. The window read must return the
                        model's value and the open AXI read must be lost. The reset is released
                        on a falling tile edge, and a TX write and a read (TILE_STATUS on the
                        idle block, an RX buffer through the scoreboard in mid-traffic) are
                        presented in the cycle before the third rising edge, the first at which
                        the tile logic is out of reset. AW and AR must be accepted within the
                        release bound and end with OKAY. A TILE_STAT read of the tile over APB
                        is set up on the first ``clk_noc`` edge after the reset ends. It must
                        complete on the next edge and show the tile running exactly when the
                        network runs, and a window read after it must return the model's value.
                        The scoreboard, BE and health checks run to the end.
======================  ==========================================================================

A reset ends on the second rising edge of its own clock after its port input
rises (the release latency of the interface specification, Clocks and
resets), so the first edge out of reset is the third. The interface
specification lets a tile port keep its READY signals low for up to six tile
clock cycles plus five NoC cycles after the reset ends. The release bound of
``noc_release`` and ``tile_release`` is therefore the first tile edge later
than that, and each test prints how many tile cycles after the end of the
reset each AW and AR was accepted. A register read that is not sent over the
config bus completes without wait states, so the APB reads set up on the first
edge out of reset must complete on the edge after it.

The tests below each check one rule of the interface specification: the count
of violation cycles kept across a GUARD_LIMIT write, a tile reset of any length
while read data waits in the crossing, and PWDATA ignored in APB reads.

========================  ==========================================================================
test                      checks
========================  ==========================================================================
``guard_limit_lower``     ``guard_limit.txt`` in both banks. Tile 6 sends a four-word message to
                          tile 9 on instant 20, and a WINDOW write before the start cuts its only
                          window in bank 1 to ticks 21 to 23, so three of the six flits are blocked
                          in every cycle. The schedule text has no window line, and the model makes
                          every window at least as long as its message. With GUARD_LIMIT at 3,
                          GUARD_VIOLATIONS must read 3 and 6 after cycles 0 and 1 with the tile not
                          cut off. GUARD_LIMIT = 2 then completes near tick 98 of cycle 1.
                          TILE_CUTOFF, read back to back, must show the cut-off exactly from the
                          fourth tick after the write (``CtlLatency`` ticks for the limit to reach
                          the tile and one more), TILE_STAT, TILE_STATUS and IRQ_STATUS.CUT_OFF must
                          show it within cycle 1, and in cycle 2 no flit may leave router 6 and
                          GUARD_VIOLATIONS must stay at 6. After GUARD_CLEAR the limit is 4 and is
                          lowered to 3 after one violation cycle. The tile must not be cut off until
                          the first blocked flit of the third violation cycle, and only that flit of
                          the cycle counts. Last, after two violation cycles under limit 4, a commit
                          to bank 0 (the full window) gives two cycles without violations, and a
                          limit of 2 written in the second of them must not cut the tile off. Back
                          in bank 1 the tile must pass one violation cycle and be cut off in the
                          next. The health counters other than GUARD_VIOLATIONS of tile 6 end the
                          test.
``tile_reset_slow_read``  ``dense.txt`` with TT readers and BE load on every other tile, and one
                          source sending only to a random tile. That tile's clock runs at 1/2, 1/3
                          and 1/2.6 of ``clk_noc``, and at each rate the tile is reset four times,
                          for 1, 2, 5 and 40 NoC cycles from a random point of a NoC cycle. Before
                          each reset two nine-beat BE_RX reads are accepted with RREADY held low,
                          more data than the read-data crossing holds. No assertion may fire. Both
                          reads must be lost, and each may have taken its packet. Every other packet
                          to the tile must be read whole afterwards or its flits counted in the
                          tile's BE_DROPS. The testbench cannot tell which missing packets the reads
                          took, so it sets aside the largest missing packets, one per cut-off read,
                          and compares the flits of the rest with BE_DROPS. No packet between other
                          tiles may be lost, and the
                          scoreboard and the general health check run to the end.
``apb_read_pwdata``       GUARD_ROOT entries of both banks of tiles 0, 5, 10, 15 and one random
                          tile, and GUARD_LIMIT, BE_STALL_LIMIT and DIAG_THRESHOLD, are written and
                          then read back in random order with a new PWDATA value in every cycle of
                          each read (the APB agent's ``read_noise``), while PSEL, PENABLE, PADDR,
                          PWRITE, PSTRB (zero) and PPROT are held. No assertion may fire and every
                          read must return the value written. A monitor must see PWDATA change in
                          every cycle of every read, and the GUARD_ROOT reads must have wait states.
========================  ==========================================================================

Agreement, mode-switch and detour tests
---------------------------------------

These tests run ``modes.txt`` (see the reference model document, Mode image)
and, for the commit cases, ``agree.txt`` in the other bank. Both images are
loaded with their eval tick. A test checks every cycle from the one before its
stimulus to its end, late in the following cycle:

* Every TT message leaving an eject output is followed from head to tail.
  Every message of the cycle's mode must leave the eject output of its
  destination exactly once, with its tail on its delivery tick less
  ``T_rx + 1``, a good CRC, its mode tag and the cycle's sequence number, and
  no other TT message may appear. A message from a tile that is stopped or cut
  off must not appear. A message over a fenced or faulty resource, or one that
  the test removes, may be missing.
* A decision copy carries the cycle, the network's mode and the predicted
  context. A report copy carries the sending tile's event levels on its
  cut-off tick, and both copies of one cycle carry the same levels.
* ``TILE_STAT`` of every tile, sampled on every clock from the top's status
  nets, shows the predicted mode (or the TT stop) from four ticks after the
  boundary to mid-cycle, keeps a running tile's mode through the cycle, and
  changes on one clock edge on every tile that changes mode at a boundary.
* CONTEXT, read late in every cycle, holds the predicted context and mode.

The prediction comes from the C model: the message-level mode sequence for
events and lost copies, and the flit-level simulation for the detours. The
commit cases span two images, which the model does not run in one sequence,
so there the testbench applies the rules of the Agreement section itself. On
one image the testbench's own context is compared with the model's every
cycle. Events are written to EVENTS over AXI. The NoC side takes such a write
on some tick between the start of the write and its response, so each write
is aimed at its target tick and kept with that window. Where the window holds
the tile's cut-off tick, the report that the tile sends from that tick shows
on which side the write landed. Elsewhere every tick of the window gives the
same prediction. The recovery fault field of a manual fence enters the model
as event levels of the time master, whose EVENTS these tests never write.
Lost, held, altered and replayed decision and report copies are made by
overwriting the destination's eject output (``router_out_flit[t][4]``).
Diagnosis runs at its reset settings (weight 1, decay 1, threshold 4,
margin 2). Each directed test ends by running the model's fault simulation
on the same events, lost and dropped copies, manual fences, GUARD_CLEAR
writes and fault, and by comparing DIAG_NAMED, DIAG_GROUP, FENCED and every
FAULT_LOG entry popped since the start with it after the recovery of the last
cycle. The stop tests also compare DIAG_SUSP of the stopped tile, its router
and the faulty link there. The simulation runs one bank, so a commit test
compares the model's state before the commit with the registers at its end,
and a change of diagnosis after a commit to another image would show as a
difference.

A tile that missed its start-up sync enters the mode sequence as a tile that
is stopped from cycle 0 and drops every decision copy before its first waiting
cycle, which the test derives from the cycle of its resync. The flit-level
simulation has no such stimulus.

============================  ======================================================================
test                          checks
============================  ======================================================================
``mode_switch``               44 cycles with one EVENTS write a cycle (slack or power set or
                              cleared, at most one tile holding each), aimed in turn at the tile's
                              cut-off tick, at the branch instant and at random ticks, and a
                              manual fence of the spare link, whose fault event selects mode 6,
                              set or cleared every ninth cycle. The RX buffers of every tile are
                              read throughout through the scoreboard. At least 40 cycles must be
                              checked, with eight switches among four modes, two writes with a
                              cut-off tick and two with a branch instant in their window. TT
                              stops, cut-offs, fail-silence and collisions must stay clear.
``branch_tick_event``         Slack raised, and later cleared, by writes whose window holds the
                              branch instant (a miss is undone and tried again). Each counts in the
                              decision of the next cycle and switches the mode one boundary later.
``detour_link``               A permanent drop on link 1>2 from tick 0 of cycle 2 with fault event
                              code 0x10. As the model's fault simulation gives, the link is named
                              as an omission, fenced and logged in cycle 3, and every tile runs
                              mode 4 from cycle 5. RX buffers of mode 4 are read from cycle 6.
``detour_router``             The same with router 6 and code 0x20. Tile 6 is silent while its
                              omissions are counted, so evaluations 3 and 4 are held, the router is
                              named in cycle 5 and mode 5 runs from cycle 7, with tile 6 stopped
                              and cut off.
``decision_lost_both``        Both decision copies to one tile are lost in cycle ``c``, and slack
                              is raised for the decision of ``c + 1``. The tile is stopped in
                              ``c + 1`` (TILE_STOPPED) and runs mode 1 with the network in
                              ``c + 2``.
``decision_differ``           Copy B to one tile has context bit 0 inverted and a CRC that fits.
                              The tile stops for one cycle and rejoins.
``fence_refused_attachment``  With router 5 fenced by hand, a fence of tile 5 is applied, and fences of tile 10
                              and router 10 are refused, logged as refused fences and raise
                              FENCE_REFUSED. With tile 10 fenced, fences of tile 5 and router 5 are
                              refused likewise, and a fence of router 10 is applied. A refused
                              fence leaves FENCED unchanged, and no tile stops. After FENCE_CLEAR
                              and GUARD_CLEAR every tile runs again.
``agree_stale_copy``          F1 of the agreement model, as its directed test states. Copy A of
                              the switching cycle is held and replayed in the next cycle 12 ticks
                              before the branch instant; slack is in the context of ``c`` only.
``report_cutoff``             F2: the tile with the widest gap between its report copies raises
                              slack between them, and its first copy is lost. The context of ``c``
                              holds no slack and the switch comes at ``c + 2``.
``stopped_bank_switch``       F3: both copies to a tile lost in ``n - 1``. ACTIVE_BANK changes
                              in cycle ``n`` while the tile is stopped, every tile shows the new
                              bank from ``n``, and the tile runs the new image from ``n + 1``.
``rejoin_after_switch``       F4: both copies lost in the cycle whose decision switches to mode 1.
                              The tile runs mode 1 two cycles later.
``commit_late``               F5: COMMIT_AT_CYCLE ``n`` completing on the first tick of ``n - 1``
                              and after its branch instant is refused (COMMIT_REFUSED, interrupt).
                              One completing on the last tick of ``n - 2`` of a later ``n`` is
                              accepted. Slack raised in ``n - 2`` after the tile's cut-off tick,
                              and before the commit write starts, enters the context of ``n - 1``
                              only, and every tile runs mode 0 in ``n - 1`` and starts ``n`` in
                              mode 1 of the new bank.
``commit_bank_locked``        F6: with ``modes.txt`` in bank 0 and a commit to bank 1, the entry
                              write at +8, a window, GUARD_ROOT and CYCLE_LEN1 are refused in
                              cycle ``n - 2``, after the branch instant of ``n - 1`` and in ``n``
                              before ACTIVE_BANK changes (one write timed for its first tick), and
                              read back unchanged. Bank 0 takes a write after the change.
``rejoin_late_copy``          F7: a tile stopped in ``c + 1`` hears only copy A of ``c + 1``, held
                              on its own tick and replayed so that it is published on the tick
                              before the branch instant of a seven-entry chain at the limit of
                              source rule 4, whose last entry is taken. APB reads of the tile's
                              bank run from 30 ticks before the branch instant into the next
                              cycle, and BE traffic runs between the other tiles. The tile runs
                              from ``c + 2`` with no overrun.
``stop_two_cycles``           Both decision copies to a random tile lost in ``c`` and ``c + 1``.
                              The tile is stopped in ``c + 1`` and ``c + 2``, and its report in
                              ``c + 3`` has the stopped bit. Nothing is named, grouped, fenced or
                              logged, as the model gives with evaluation ``c + 2`` held.
``stop_three_cycles``         The same for three cycles, with evaluations ``c + 2`` and ``c + 3``
                              held.
``stop_with_fault``           The two-cycle stop, and a permanent drop from cycle ``c + 1`` on a
                              random link that no message of the stopped tile uses. Every tile
                              hears a probe from the stopped tile, so the stop alone makes every
                              other monitor fail. The model gives each tile's failures in cycles
                              ``c`` to ``c + 2`` for the stop alone and with the drop, and the
                              test fails unless some tile has more with the drop. At one of those
                              tiles the design's monitor must fail more often in ``c + 1`` and
                              ``c + 2`` than the model gives for the stop alone. The link must be
                              named exactly within eight cycles of ``c + 1`` in the model, and the
                              design must match it, with the tile and its router not charged and
                              nothing else fenced.
``stop_on_fault_path``        The same with a link that a message of the stopped tile and one of
                              another tile use, so that the stopped report vouches for the link at
                              the evaluation that judges the stopped cycles. A link that only the
                              stopped tile uses carries nothing during the stop and is not chosen.
``stop_at_commit``            ``modes.txt`` in both banks and a commit to bank 0 at ``n``. Both
                              copies to a tile are lost in ``n - 2``, so it is stopped in ``n - 1``
                              and runs again in ``n`` from the new bank, where its report has the
                              stopped bit. Nothing is named, grouped, fenced or logged.
``stop_two_at_commit``        The same with a stop in ``n - 2`` and ``n - 1``, so the evaluation
                              of ``n - 1`` is held and the one of ``n`` judges both cycles.
``stop_over_commit``          The same with a stop in ``n - 1`` and ``n``, so the evaluation of the
                              switching cycle is held.
``late_sync_start``           The start-up sync to one tile (neither the time master nor an
                              attachment) is removed on its router's local output
                              (``router_out_flit[t][PortLocal]``), and the test fails unless
                              exactly one sync was removed. Until the tile runs,
                              STATUS shows STARTING without RUNNING or ACTIVE_VALID, TILE_RUNNING
                              lacks its bit, its TILE_STAT shows neither running nor TT stopped,
                              and time valid only after the resync, and a COMMIT_AT_CYCLE naming
                              the loaded bank 0 is refused. Every other tile runs its schedule from
                              cycle 0. RESYNC is written 30 ticks before the end of cycle 3 and
                              slack is raised for the decision of cycle 5, so the tile takes the
                              sync of cycle 4, waits in cycle 5 and runs mode 1 with the network
                              from cycle 6. STATUS.RUNNING must rise within 16 ticks after tick 1
                              of cycle 6, with COMMIT_DONE, and EPOCH must equal the epoch of the
                              start-up syncs. With DIAG_THRESHOLD at 255 the tile's suspicion is
                              charged while it is silent, falls at the evaluation that its first
                              report (stopped bit set) vouches for and falls further after, and
                              nothing is named, fenced or logged. No decision is counted lost and
                              no tile stops.
``late_sync_delay``           The same with the start-up sync held and replayed on the tile's eject
                              output in its waiting cycle, after the resync has set its time. The
                              tile must ignore it and join as in ``late_sync_start``.
``sync_foreign``              A tile other than the time master sends a sync-kind message (port 16,
                              kind 1) in place of one of its scheduled messages of two words or more.
                              The head and the first two payload words are rewritten on the sender's
                              ``ni_flit`` and the tail carries the CRC of the rewritten message, so
                              the guardian passes it and its CRC is good. The stamp is 1,000 ticks
                              ahead of the master's time. First, with the start-up sync of a random
                              tile cut as in ``late_sync_start``, a message to that tile is sent as
                              a start-up sync in cycle 1, with an epoch one cycle after its stamp.
                              The tile must keep its time invalid and its MON_FAILS unchanged (its
                              monitor checks nothing before it runs), and after its resync it runs
                              from cycle 6 with TIME and CYCLE equal to global time. Then, after a
                              NoC reset and a new start, a random tile's RESYNC is written so that it
                              reaches the tile between the master's sync to it and a foreign
                              per-cycle sync in cycle 3. Every tile's TIME and CYCLE, read over AXI,
                              must equal global time within 64 ticks, and TILE_FAILSILENT must stay
                              zero. The RX readers run through the scoreboard, except for the buffer
                              of the replaced message. The model's fault simulation of the same
                              resync and foreign sync gives MON_FAILS and the failure pulses of
                              every tile (a misroute and the omission of the replaced message at the
                              receiver), DIAG_SUSP along the replaced message's path, and
                              DIAG_NAMED, DIAG_GROUP, FENCED and FAULT_LOG, and it must show the
                              receiver's time taken from the master's sync.
``eight_modes``               Runs ``eight.txt``. A random tile raises slack in one cycle and clears
                              it ten cycles later, so the network walks from mode 0 through every
                              mode to mode 7, stays there for three cycles and returns to mode 0.
                              Every cycle is checked as above: every tile changes mode on the same
                              clock edge at each boundary, and every message of each mode, mode 7
                              included, leaves its eject link exactly once on its tick. The RX
                              readers run through the scoreboard throughout.
``failsilent_rejoin``         ``dense.txt`` runs in bank 1 with BE load among the other tiles. For
                              one cycle every TT flit on the eject output of a random tile (one that
                              is neither the time master nor an attachment and has no arrival across
                              a boundary) is delayed by one tick, so its per-cycle sync mismatches
                              and no arrival of the cycle is good. From tick 0 of the next cycle the
                              tile must be fail-silent with its time invalid, TILE_FAILSILENT must
                              show it alone, its TIME_LOST must be set and ``irq_tile`` high, and
                              every other tile keeps its time. Two BE packets written at the tile
                              while it is silent leave its NI and must never arrive. RESYNC is
                              written on tick 2 of the following cycle. Time valid must rise two
                              ticks after the first sync to the tile published three ticks or more
                              after the write, and fail-silent must fall at the next boundary,
                              each within four ticks of the time the specification gives. While
                              silent the tile's guardian passes no flit and its NI starts no TT
                              message. Every scheduled message from two cycles before the fault to
                              three after the rejoin must leave its eject link once on the model's
                              delivery tick (one tick late into the delayed tile), except the silent
                              tile's messages of its silent cycles, which must not appear. The BE
                              load, the tile's own included after the rejoin, drains completely,
                              and the general health check ends the test.
``be_guard_loss``             ``dense.txt`` in bank 1. Three BE packets written at a random tile
                              before the start must leave its NI with no BE flit through its
                              guardian. After the start every tile sends BE load, and the tile is
                              cut off by a FENCE_SET of its own id late in a cycle. Three more
                              packets written while it is cut off must leave the NI and pass no
                              flit. FENCE_CLEAR must leave the tile cut off until GUARD_CLEAR. None
                              of the six packets may arrive, every packet of the load must arrive in
                              order, BE_DROPS must read zero everywhere, FAULT_LOG_COUNT must show
                              the manual fence alone, and the general health check ends the test.
============================  ======================================================================

Design review coverage
----------------------

==================  ============================================================================
row                 test
==================  ============================================================================
DR3, R6             ``commit``, ``commit_switch`` (a commit meeting a mode switch),
                    ``commit_late``, ``commit_bank_locked``, ``stopped_bank_switch``
DR4                 ``cold_start``, ``noc_reset``
DR5                 ``tile_reset`` with ``+BE_LOAD=1``, ``gated_tile_be``, ``be_stall_drop``
DR6                 ``prestart_block``; every test starts through the start-up sync
DR7, R1, R5         ``model_rules`` (``bad_rule5*``, ``bad_rule6*``, ``bad_rule4``); ``mode_switch``
                    runs ``modes.txt``, which the model accepts, and checks that no tile
                    stops while the decision copies arrive
DR8                 ``detour12``
DR9                 ``rx_atomic`` (reads across one arrival), ``rx_back_to_back`` (reads across
                    two or more back-to-back arrivals)
DR10                ``tt_latency`` (dense image within the limit), ``model_rules``
                    (``bad_windows``)
R2                  ``be_transient``
R4                  ``noc_reset``
DR1                 ``diag_router_fault``, ``fault_sweep``
DR2                 ``transient_link``, ``transient_tile``
R3                  ``fence_late_reports``
M1                  ``fence_clear_healthy``, ``fence_clear_refault``,
                    ``fence_refused_attachment``
M2                  ``stop_two_cycles``, ``stop_three_cycles``, ``stop_with_fault``,
                    ``stop_on_fault_path``, ``stop_at_commit``, ``stop_two_at_commit``,
                    ``stop_over_commit``
M3                  the directed agreement tests, which compare diagnosis with the model
M5                  ``stop_with_fault``, ``stop_on_fault_path``
M6                  ``tb_diag`` (clear meets a name); model test (FENCE_CLEAR meets its name)
DR11                ``replica_two_pairs``
DR12                ``replica_axi_burst``, ``replica_reset``
DR15                ``replica_latency``
DR13                ``replica_sweep``, ``replica_sweep_ci``
DR14                ``replica_detour``
==================  ============================================================================

Fault tests
-----------

These tests apply faults by force and release on the nets named below and
compare diagnosis and recovery with the C model's fault simulation.
``fault_sweep`` and ``replica_sweep`` are marked ``long`` in
``dv/tb/tests.txt``, so ``make test`` runs them only when they are named
(``make test TEST=fault_sweep``).

A fault acts on a net tick by tick. The router outputs are continuous
assignments, so they are released on the falling edge, read as driven and
forced again at once. ``ni_flit`` is the NI's output register, and a released
variable keeps its forced value until its driver assigns it again. The NI
flit is therefore released on the falling edge and read and forced again
1 ps after the rising edge, once the register holds its next value, and the
guardian samples the forced value on the following edge. While a tile sends,
the value read back from its NI must carry a TT head on exactly the ticks
``i + 1`` of its TX instants ``i``, which fails the test if a forced value is
ever taken for the driven one.

The forces and the rising-edge monitors see the value of tick ``k`` under the
edge count that the TIME_LO calibration gives tick ``k - 1``
(``NetTickLead``), so a fault started on a tick acts on the same ticks of the
nets as in the model. The test checks this lead against the eject monitor's
timing of the syncs.

=========================  =====================================================================
test                       what it checks
=========================  =====================================================================
``fault_sweep``            One run per fault kind and resource, 320 in all. Each run resets the
                           NoC, starts ``sweep.txt`` and applies one permanent fault from tick 0 of
                           cycle 2 until a resource is named or for eight cycles. A tile fault acts
                           on the flit its NI hands to the guardian, a router fault on all five
                           router outputs and a link fault on the sending router's output. Drop
                           forces ``valid`` low, corrupt inverts data bit 0 of every non-head
                           flit, delay shows the previous tick's flit, and misroute inverts bit 0
                           of a head flit's lowest route code. A router misroutes on its inputs
                           (the four links toward it and its tile's injection), as in the C
                           model, because on its outputs that code belongs to the next router.
                           The fault kinds are numbered as in ``ppn_model_dpi_pkg``. Detection is
                           the first monitor failure on any tile or the first cycle with
                           DIAG_RECORDS nonzero. Localization is read from DIAG_NAMED,
                           DIAG_GROUP, FENCED and FAULT_LOG after every evaluation. Every run
                           must match the C model's fault simulation, and a named resource must
                           be fenced or its refusal logged.
                           The test prints one table of detected, exactly localized, ambiguous and
                           missed faults per kind and site type, with the mean and maximum cycles
                           to each result, and every run that was missed or not named exactly. It
                           fails unless at least 99% are detected within two cycles and at least
                           90% named exactly within eight, with every other fault left in a group
                           of at most three that holds the faulty resource (DR1 rows included).
                           After every run the four error counters of every tile are compared
                           (see below).
                           ``+SHARD=i +SHARDS=n`` runs every ``n``-th fault from ``i`` and
                           ``+SWEEP_OUT=<file>`` writes one row per run, so that shards can run
                           side by side. ``+SWEEP_ONLY=<run>`` runs one fault.
``fault_sweep_table``      Reads the shard files ``fault_sweep.shard<i>.txt`` (``i`` below
                           ``+SHARDS``) in ``+SWEEP_DIR``, which must hold each of the 320 runs
                           once, then prints the table and checks the targets as ``fault_sweep``
                           does.
``fault_master_tile``      The time master's injection drops every flit from cycle 2. The master
                           must be named as an omission, fenced and logged within eight cycles.
                           After the fence, and four cycles later, every tile runs with valid
                           time and is neither stopped nor fail-silent, only the master is cut
                           off, TICK and CYCLE_LO agree with TIME_LO, and every other tile still
                           sends and receives TT messages.
``diag_router_fault``      Router 5 (attachment A) drops every flit from cycle 2. It must be named
                           as an omission, fenced and logged, no tile may stop, and every other
                           tile sends and receives for three cycles. Manual fences of router 10
                           and tile 10, the last working attachment, are refused, logged and
                           raise FENCE_REFUSED. After a NoC reset the same runs with router 10
                           and attachment A (DR1). ``sweep.txt`` has no detour mode, so the
                           detour itself is not checked here.
``transient_tile``         In cycle 2 the tail of a probe from tile 3 leaves one tick late, past
                           its guard window, with the flit before it repeated in its place. Tile
                           3 counts a guard violation and is not cut off. The monitor failures
                           and the diagnosis records must be those of the model's one-flit fault
                           on the same tick. Nothing is named, grouped, fenced or logged, no
                           resource is charged twice, and every suspicion is zero three cycles
                           later (DR2). The guardian closes the packet with a poisoned tail on
                           the late tick, so it runs into tile 2's next message to tile 4, and
                           the model predicts that message's omission besides the corruption.
``transient_link``         One payload flit on link 6->7 is dropped in cycle 2, with the checks of
                           ``transient_tile`` except the guard count (DR2).
``fence_late_reports``     Corner router 3 drops every flit from cycle 2. Once it is named and
                           fenced, the evaluation that takes the reports of the naming cycle
                           charges nothing around it (its tile, the neighbour routers and tiles
                           and their links keep their FAULT_COUNT and zero suspicion), and for
                           four more cycles nothing else is named, grouped, fenced or logged
                           (R3).
``fence_clear_healthy``    The link of ``sweep.txt`` whose traffic ends earliest in the cycle is
                           fenced by hand in cycle 2 and cleared in cycle 4, each write on a tick
                           after its last message, so that the model can take the tick the write
                           completes. From cycle 2 to cycle 12, DIAG_NAMED, DIAG_GROUP, FENCED,
                           FAULT_LOG and the link's DIAG_SUSP after every evaluation must match the
                           model, the manual fence must be the only log entry, and after the clear
                           nothing may be named, grouped or fenced and the link's suspicion must
                           stay zero (M1).
``fence_clear_refault``    The same link drops every flit from cycle 2. DIAG_RECORDS is nonzero
                           in cycle 3, and the link is named and fenced as the model gives. Its
                           fence is cleared two cycles later, in cycle ``c``. The link's
                           suspicion must be charged again or the link fenced by cycle ``c + 2``
                           and named exactly and fenced again by cycle ``c + 8``, with the same
                           registers as in ``fence_clear_healthy`` matching the model after every
                           evaluation and two log entries, both naming the link (M1).
=========================  =====================================================================

A sweep run ends its fault four ticks after it has read the registers of
the last evaluation it watches, and the fault acts on no net tick from there
on. The
test then runs the model's fault simulation of the same fault again with the
same end (``ppn_model_sim_fault_end``) and, 64 ticks after the end, reads
SCHED_ERRORS, ROUTE_ERRORS, BE_DISCARDS and BE_REJECTS of every tile.
ROUTE_ERRORS must equal the model's count of ticks on which that router
refused a head. The sweep sends no BE packet, and its faults change neither
a flit's class nor a schedule word or window, so the model's simulation,
which carries TT flits only, has no BE or schedule error to count, and the
other three counters must read zero at every tile. No counter is opened for
any fault kind.

Replicated-message tests
------------------------

The replicated-message tests read RX buffers through a reader of their own,
because a pair publishes once where the scoreboard expects one publication
per message. Each tile reads every RX buffer of its images two ticks after
each publication that the model gives for it, so a read normally shows that
publication. The expected publications come from the model's message table
(every unpaired message, and the copy of each pair that its ``first`` field
names) or, where a test applies a fault, from the model's flit-level
simulation of that fault (``ppn_model_sim_publish``). A fault-free run
compares the two. Each read must show a publication that the model gives,
with its arrival time, ``valid``, class good, ``words``, ``seq`` and ``mode``
of its cycle, its source, the ``copy`` and ``paired`` bits the model gives and
no unknown bit. The payload must be one whole version of the sender's TX
buffer, written before copy A's fire tick and not older than a version
published before it, and the versions seen in one buffer never go back. The
publish counter must move by exactly the number of publications between two
reads, so a pair counts once, and the first read after a start must show the
number since the start. The arrival less copy A's fire tick is recorded for
the published copy and must not vary. A test that needs both copies compares
them on the destination's eject link, where each must have a good CRC, leave
on its delivery tick less four and carry the same payload, one whole version.

``replica.txt`` comes from the model's generator. The other images are
written by hand and accepted by ``model_rules``:

=========================  ==============================================================
image                      contents
=========================  ==============================================================
``replica_pairs.txt``      tile 12 sends TX buffer 3 to tile 3 as two pairs in each cycle,
                           each over a north-first and an east-first route of six hops,
                           with 100 ticks between the copies, and tile 5 sends buffer 7 to
                           tile 6 as copy A over five hops and copy B over one, so copy B
                           is published first
``replica_burst.txt``      tile 6 sends buffer 2 to tile 9 as a pair of eight words, copy
                           B 40 ticks after copy A, in a cycle of 128 ticks
``replica_marking.txt``    modes 0 and 1 alternate every cycle. Mode 0 replicates buffer 3
                           of tile 12 and sends buffer 7 of tile 5 twice unpaired, and mode
                           1 the reverse
``replica_marking_b.txt``  the same two modes with each marking swapped and each unmarked
                           buffer sent once
=========================  ==============================================================

=========================  =====================================================================
test                       what it checks
=========================  =====================================================================
``replica_latency``        ``replica.txt`` for 200 cycles with BE load from every tile and TX
                           buffers rewritten at random, every publication checked as above. It
                           prints one ``REPLICA`` line per message with copy A's and copy B's
                           instants and routers, the fault-free tick and the fallback tick as
                           the formula gives them from copy A's fire tick, and the measured
                           fault-free tick, which must equal the formula and stay within 36
                           ticks for seven routers and ten flits. SINGLE_COPY and MON_FAILS
                           must read zero and the general health check must pass. After a NoC
                           reset and a new start, copy A of the pair of seven routers and ten
                           flits with one idle tick is dropped on the middle link of its route
                           from tick 0 of cycle 2 for six cycles. Every publication follows the
                           model's simulation of that fault, copy B's arrival less copy A's fire
                           tick is printed as ``REPLICA FALLBACK`` and must equal the formula
                           (40 ticks). SINGLE_COPY of the destination is read at each boundary.
                           It must count, for every cycle in which the link drops (while the
                           fault lasts, and later while the model has it fenced), the tile's
                           pairs of which exactly one copy crosses the link. At later
                           boundaries, one tile at a time, MON_FAILS of every tile must equal
                           the model's failure results and SINGLE_COPY the same count. The
                           model's own SINGLE_COPY is printed and not compared, because it also
                           counts a pair of two good copies
``replica_two_pairs``      ``replica_pairs.txt`` for 24 cycles with TX buffers rewritten at
                           random. Every publication of both pairs must be read on its own, and
                           the counter must move by two per cycle. In every cycle RX_NEW is read
                           after each pair's publication and cleared, and read again after the
                           other copy's tick and before the next publication, where it must be
                           clear. A window in which the clear or the read came too late for
                           the tile clock is skipped, and at least one must be checked. The
                           pair whose copy B arrives first must publish copy B
``replica_axi_burst``      ``replica_burst.txt`` with eight-beat bursts to the replicated TX
                           buffer for 60 cycles: back to back, each after a random pause of up
                           to six tile clocks in one case of four, for 30 cycles, then one
                           burst a cycle whose start moves by seven ticks a cycle across the
                           pair. Back to back, a burst that ends during the hold stalls the next
                           until its publish, so the last beats seldom fall on copy B's ticks.
                           Both copies of every cycle are compared at the eject link and every
                           read as above, and every burst must end with one OKAY and all its
                           beats taken. The last beats, timed at the tile pins, must fall
                           before copy A, between the copies and during copy B at least once
                           each. Copy A is then dropped on its route for 16 cycles of back-to-
                           back bursts, so the reads show copy B's payloads, which must follow
                           the model's simulation
``replica_transient``      ``replica.txt``. One payload flit of copy A of the long pair is
                           corrupted once on the middle link of its route in cycle 2, and the
                           transient must hit that flit. The reads follow the model's
                           simulation of the transient, so copy B is published on its own tick.
                           The failure results over all tiles, DIAG_RECORDS where the image has
                           an evaluation tick and MON_FAILS of the destination must equal the
                           model's, SINGLE_COPY of the destination must read one, and nothing
                           may be named, grouped, fenced or logged. In cycle 8 one payload flit of each copy is corrupted, and
                           as the interface specification gives for both copies failing, the
                           buffer must keep its previous message, MON_FAILS must rise by two,
                           SINGLE_COPY must not move and nothing may be named or fenced
``replica_marking``        ``replica_marking.txt`` in bank 1 and ``replica_marking_b.txt`` in
                           bank 0. Six alternating cycles, a commit to bank 0 three cycles
                           ahead and six more. Every read follows the marking of its cycle's
                           mode and bank, and every one of the eight buffer, mode and bank
                           combinations must be read at least once
``replica_reset``          ``replica_burst.txt`` with back-to-back bursts. The sender's tile
                           reset between the two copies' fire ticks, then the receiver's
                           between their publications, each under the checks above, both copies
                           compared at the eject link, and a version written after the sender's
                           reset must be published. Then a NoC reset after copy A's fire tick,
                           with the bursts running, after which the buffer's status must read
                           zero. After a new start the pairs must reach the eject link whole and
                           equal and publish from cycle 0 with the counter from zero. No router
                           output may show an unknown ``valid`` and no read an unknown bit
=========================  =====================================================================

Replicated messages under faults
--------------------------------

These tests run ``replica.txt`` (Reference model, Replicated image). Each
reads every RX buffer that a mode of the image marks, whole, in every cycle
from cycle 1: once after the later delivery tick of each pair and once after
each unpaired message into such a buffer. A message gets no read of its own
when another message into the same buffer can be published between its first
delivery tick and 100 ticks after its read starts, because a read of ten words
at the slowest tile clock takes up to about 70 ticks. The next read's publish
counter still counts it. After the run the reads are
compared with the model's publications (``ppn_model_sim_publish``) of the
same stimulus. A read must show the model's last publication before its AR
was accepted, with its arrival time, ``copy``, ``paired``, class, sequence
number, mode, source, length, publish counter and payload, or an empty
buffer where the model has published nothing. A model publication between
the AR and the last beat makes the read undecidable, which fails it.
TILE_STAT of every tile is sampled in the middle of every cycle and must show
the model's mode and TT stop.

=========================  =====================================================================
test                       what it checks
=========================  =====================================================================
``replica_sweep``          One run per fault kind at every link and router on the two routes of
                           the pairs of mode 0, leaving out each pair's end tiles and routers:
                           64 resources and 256 runs. Each run resets the NoC, starts the image
                           and applies one permanent fault from tick 0 of cycle 2 on the nets of
                           ``fault_sweep``. It watches the fault to cycle 6, or to one cycle past
                           a name, and at most eight cycles. After every evaluation DIAG_NAMED,
                           DIAG_GROUP, FENCED and the FAULT_LOG entries must equal the model's.
                           Detection, localization, the fence of a name and the four error
                           counters are checked as in ``fault_sweep``, and the reads and
                           TILE_STAT samples as above cover the cycles before the fault's end.
                           While nothing but the faulty resource is fenced, the model's own run
                           must publish one copy of every pair whose end tiles and routers do
                           not hold the fault (source rule 13). The test prints one line per run
                           with the fault, the resource, the cycles to detection and to a name,
                           the localization and the pairs published from copy A, from copy B and
                           lost per cycle, and a table per kind and site type. Every run must
                           match the model, and the targets of ``fault_sweep`` apply to its
                           runs. It is marked ``long``. ``+SHARD``, ``+SHARDS``, ``+SWEEP_OUT``
                           and ``+SWEEP_ONLY`` work as in ``fault_sweep``, and
                           ``replica_sweep_table`` reads the shard files.
``replica_sweep_ci``       The same with one kind per resource, 64 runs. The kind's index is the
                           resource's position in the ascending list of resources modulo four,
                           so all four kinds and every resource of both routes are covered.
                           ``make test`` runs it in eight shards and ``replica_sweep_ci_table``.
``replica_detour``         DR14. Link 0->1 (id 32) is given fault event code 0x10 and fenced by
                           FENCE_SET on tick 200 of cycle 2, after tile 0's pairs and report
                           have crossed it and before the first decision slot. FENCED must show
                           the link alone and FAULT_LOG a manual fence. The model's run of the
                           same fence must run mode 1 from cycle 3 to cycle 12, and mode 1 must
                           send tile 0's two replicated messages (to tiles 5 and 15) unpaired,
                           with their buffers unmarked. The reads and samples run from cycle 1
                           to cycle 12. In every cycle of mode 1 the model must publish each of
                           the two messages once, unpaired, on its delivery tick, and its head
                           must leave the destination's eject link once, on its tick, with
                           ``copy`` clear. The end checks of the agreement tests follow.
=========================  =====================================================================

A run of either sweep takes about 12 s of processor time. The 64 runs of
``replica_sweep_ci`` took 797 s of processor time in all (``make tb-run`` of
four shards, two side by side, on the tree merged for integration), so the
full sweep takes about 53 minutes and is marked ``long``. On that tree all 64
runs of ``replica_sweep_ci`` were detected in the fault's first cycle and
named exactly within four, with no publication or mode failure, and one run
differs from the model in the class of its name (README, Known issues).

Formal
------

``make formal`` runs the SymbiYosys proofs in ``dv/formal``, two at a time,
and prints one line per proof with its name, task and depth, or
``unbounded`` for a full proof. A proof that fails, stays undecided or passes
its time limit (given in each sby file) prints ``FAIL``, as does a missing
``sby``, and the target then fails. The cover task of the mesh harness runs
with the proofs. Its line gives ``cover to depth`` with the depth, and it
fails when any cover statement is not reached within that depth.

Each harness drives its blocks through free inputs, constrains them by
assumptions and checks them with immediate assertions, the form that Yosys
reads. The same assumptions and checks are also written as concurrent SVA.
The unit test ``tb_formal_sim`` runs the three harnesses side by side in
Verilator for 40,000 cycles with random legal stimulus. There an assumption is
checked like an assertion, so stimulus that leaves the proof's environment
fails the test. The test also fails if the router harness completes fewer
than 1,000 worms or forwards fewer than 100 TT flits, if the guardian harness
sees fewer than five cut-offs or closing tails, or if the mesh harness ejects
fewer than 1,000 BE flits or 100 TT flits, sends fewer than 100 TT heads, sees
fewer than five cut-offs, presents fewer than 100 flits while a tile is cut
off or ejects fewer than 20 start-up syncs before the start. No mesh tile runs
for the first 6,000 cycles after configuration, and half the TT heads are then
start-up syncs, which only the guardian of the time master (tile 0) may pass.
A TT head other than a start-up sync that ejects in those cycles fails the
test. After the start a quarter of the TT heads are start-up syncs. The other
heads carry a random kind and start-up bit.

=================  ================  =========  =======  ===================================
proof              engine            depth      time     size
=================  ================  =========  =======  ===================================
``guard bmc``      smtbmc, yices     20         1        guardian of tile 0, ``PpnFormalCfg``,
                                                         real window RAM
``guard prove``    abc pdr           unbounded  0        as above, RAM read data free every
                                                         cycle
``router link``    smtbmc, yices     unbounded  11       one router, 4-flit VCs, 1-induction
``router worm``    smtbmc, bitwuzla  unbounded  19       one router, 4-flit VCs, 1-induction
``router wait``    abc bmc3          16         14       one router, 2-flit VCs
``router bmc``     abc bmc3          8          22       one router, 4-flit VCs
``mesh tt``        smtbmc, bitwuzla  unbounded  136      2x2 mesh with guardians, free window
                                                         walk, 4-flit VCs, 1-induction
``mesh link``      smtbmc, bitwuzla  unbounded  62       as above
``mesh cut``       smtbmc, bitwuzla  unbounded  56       as above
``mesh cover``     smtbmc, yices     13         162      as ``mesh tt``, cover mode
``hold prove``     abc pdr           unbounded  0        ``ppn_ni_exec`` and ``ppn_ni_txbuf``,
                                                         hold input free
``hold pair``      abc pdr           unbounded  1        as above with ``ppn_ni_inject``
``afifo safe``     abc pdr           unbounded  285      ``ppn_afifo``, depth 4, 2-bit words,
                                                         two free clocks and resets
``afifo open``     abc pdr           unbounded  21       as above
``afifo cover``    smtbmc, yices     48         8        as above, cover mode
=================  ================  =========  =======  ===================================

The times are the processor time of each proof in seconds as sby reports it,
measured by ``taskset -c 6,7 make formal FORMAL_JOBS=2`` on two cores of the
8-core development machine at a load average of about 9 from other work.
The whole run took 361 s and 491 s of processor time, of which the mesh
tasks took 416 s. The same run without ``mesh cover``
(``FORMAL_MESH_RUNS="mesh:tt mesh:link mesh:cut"``) took 256 s and 331 s of
processor time. ``make formal FORMAL_JOBS=8`` took 406 s and 565 s of
processor time at a load average of about 11. The two hold proofs were timed
alone, by ``dv/formal/run.sh`` on the RTL of commit df3e727, which adds the
hold, and not within a whole ``make formal`` run. The three FIFO tasks were
also timed alone, by ``dv/formal/run.sh`` with two jobs.

Guardian
~~~~~~~~

A fence cuts the tile off on the next tick, even against a clear, and a
cut-off holds until it is cleared. While the tile is cut off or fail-silent,
the only flit that leaves is a poisoned closing tail, and at most one leaves
per class and VC. The inputs are free apart from reset.

Router
~~~~~~

The router is router 4 at the centre of a 3x3 mesh, so every port leads to a
neighbour. Each input has a sender model and each output a downstream buffer
with the input stage and registered credit return of a router input, which
releases its flits at random. Fences are tied off. The senders follow these
rules, which are the proof's assumptions:

- A BE flit is sent only with a credit, and a worm starts with a head exactly
  when its VC has no open worm.
- TT packets are contiguous, and every head carries a legal route (it leaves
  through a mesh port or ejects, and names a nonzero next code unless it
  ejects).
- An open worm whose input buffer has drained, with all its credits back,
  gets its next flit within four cycles, so the worm timeout never fires.

Every BE flit carries marks in its data word, which the router forwards
unchanged above the route field: its sequence number within the worm (bits
63:61), its input port (bits 32:30) and, in a head, the output that the
harness's own turn table predicts from the route (bits 28:26).

``router link`` states that no BE flit is dropped at an input and none
reaches a full downstream VC, that every credit counter stays within 0 and
``vc_depth`` and no credit arrives at a full count, and that on every input
and output link and VC the sender's credits, the flits in transit and in the
buffer, and the credits on their way back add up to ``vc_depth`` exactly,
across credit resynchronization. It also states exclusive ownership: at most
one input holds a route to each output VC, and the VC is busy exactly when one
does. Two helper invariants make the proof inductive and are proved with it:
the buffer pointers agree with the count and the held entries are BE flits,
and the downstream empty level and the output's idle count agree with the
flits and credits in flight.

``router worm`` states that every BE flit at an output belongs to one worm on
its VC. A head appears only when no worm is open there and leaves through the
port its route names, and a body or tail flit appears only inside a worm, in
sequence order and from the input of its head. No flit is poisoned and no
route error is raised, so no flit of a worm is lost, duplicated or reordered.
The proof carries the link checks and a chain invariant: each worm in flight
forms one chain from its sender through the input stage, the buffer and the
output register to the output monitor. Yices did not finish this induction at
4-flit VCs within five minutes, and bitwuzla proves it.

``router wait`` states progress: a VC that holds its route, has a flit and has
downstream credit is switched before it has waited 10 consecutive cycles
(``NumPorts * NumVc``) in which no TT flit uses the crossbar. ``router bmc``
checks the link, worm and progress properties together at the shipped VC
depth.

The router proofs leave out fences, the worm timeout, a head that closes an
open worm and the poisoned tails these make, TT collisions and TT timing
(covered by the mesh proofs), and data bits other than the marks. Progress is
bounded only, because an unbounded pdr run did not converge within seven
minutes, and a head that waits for a VC owned by another worm has no bound,
since that worm waits on its own sender and sink. The proofs need a
power-of-two VC depth. They make no assumption about the power-up contents of
the buffers, which have no reset.

Mesh
~~~~

The mesh harness is a 2x2 mesh of ``ppn_router`` with ``PpnFormalCfg``
(4-flit VCs), wired and credited as in ``ppn_top``, with the guardian of each
tile in front of its local input as in ``ppn_tile``. Fences between routers
are tied off. In the proofs the guardian's window walk is replaced by free
outputs (``dv/formal/free``), so every window decision, uncorrectable window
and config response is covered, and the guardian's fence, clear, fail-silent,
time and mode inputs are free. Each local output feeds a sink like the one of
the router harness. The NI in front of each guardian follows these rules:

- A BE flit is sent only with a credit, and a worm starts with a head exactly
  when its VC has no open worm. BE routes are free.
- No flit is poisoned. Bit 63 of every flit is set exactly while the
  guardian has the tile cut off.
- TT packets are contiguous and use VC 0. A head carries a route of one to
  three hops that stays in the mesh and ends with the eject code, with zero
  codes above it (interface specification, Routes). The kind and start-up
  bits of a head are free, so start-up syncs, and heads of every kind, are
  among the TT flits of all three proofs. The other data bits of a TT flit
  below bit 63 are zero.
- The schedule rule of the C model (source rule 7): a TT flit that the NI
  presents on cycle ``c`` leaves router ``k`` of its path on cycle ``c + 2k +
  3``, through the port of the next hop or the local port at the last router,
  and no two TT flits may be placed on one router output in one cycle. The
  harness keeps every TT flit of the last nine cycles with its route and
  accepts a new one only if its outputs and cycles are free. Start-up syncs
  are held to the same rule, which the spacing of the master's syncs and the
  guardians' blocking of every other TT flit before cycle 0 give them
  (interface specification, Start-up sync). Only ``mesh tt`` assumes this
  rule. ``mesh link`` and ``mesh cut`` hold for any TT timing, so
  the kept flits drop out of their models.

On the local links and on every link between routers the harness ties to zero
the data bits that no router, guardian or check reads. It keeps the route
field, the kind and start-up bits of a head, which the guardian decodes, and
bit 63. Each tied bit would otherwise be a free register bit in every input
stage, output register and VC entry of the mesh, and with the full 64-bit data
word the induction step of ``mesh tt`` did not finish within 25 minutes. The
simulation applies the same tie-off.

``mesh tt`` states that no router raises its collision flag, that no two TT
flits enter one router in one cycle for the same output (by the harness's own
turn table), and that every TT flit that enters a router through any port
leaves it exactly two cycles later on the output its route names, unchanged
apart from the route shift of a head, whatever the BE traffic and guardian
decisions. The helper invariants follow every TT flit from the local link
through each stage and output register: each of them, and the TT packet state
of every input and of every guardian, agrees with the flits the harness has
kept, and no two kept flits claim one router output, or one router input, in
one cycle. Input claims are needed because a flit in an output register no
longer shows which input it came through. The kept flits leave out the kind
and start-up bits, so the helper invariants compare each TT flit without
them, while the two-cycle check compares the whole flit. Every mesh proof
also carries the router proof's buffer invariant (the entries between the
pointers are BE flits), because a TT flit left in a VC buffer would otherwise
reach an output in the induction step.

``mesh link`` states, for every link and VC of the mesh, the local links
through the guardians and the local sinks, that no BE flit is dropped or
reaches a full VC, that every credit counter stays within 0 and ``vc_depth``,
and that the credits, the flits in transit and in the buffers, and the
credits on their way back add up to ``vc_depth``. On the local link this sum
takes in the guardian's output register and the credits it owes for blocked
flits. The router proof's helper invariants are carried to every router and
link, together with one that keeps every output at the mesh edge idle and full
of credit. The NI has no gap rule here, so the worm timeout of a router input
can fire and is covered.

``mesh cut`` states that no flit that the NI presented while its tile was cut
off ever reaches a router output or is held in a router, and that in the cycle
after a cut-off the guardian sends nothing but a poisoned closing tail with a
zero data word.

``mesh cover`` shows that the model of the proofs is not vacuous. It builds
the harness with the define ``COVER`` and the script of the proofs, and runs
it in sby's cover mode to depth 13. Its assumptions are those of ``mesh
tt``, which include those of the other two proofs, so a trace that reaches a
cover statement is legal stimulus for all three. The assertions are built in as
well, and smtbmc checks them along every cover trace. The cover statements are
clocked ``cover property`` statements of one expression each, over a few
registers that record the traffic seen so far:

================  ============================================================  ====
cover             reached when                                                  step
================  ============================================================  ====
``c_tt_far``      a TT head ejects at tile 3, two hops from tile 0, and no      9
                  guardian but that of tile 0 has passed a TT head
``c_tt_tail``     a TT tail that is neither a head nor poisoned ejects          8
``c_be_credit``   a BE tail has left a router on a link between routers, and    12
                  every credit of that output is back
``c_cut_eject``   a poisoned TT tail ejects, and every poisoned TT tail the     8
                  guardians have sent closed a packet after a cut-off
``c_be_then_tt``  a TT flit leaves a router output in the cycle after a BE      8
                  flit
``c_tt_then_be``  a BE flit leaves a router output in the cycle after a TT      7
                  flit
``c_sync_eject``  a start-up sync head ejects at a tile other than tile 0, and  7
                  every TT head the guardians have passed was a start-up sync
                  that the guardian of tile 0 passed while its tile did not
                  run
================  ============================================================  ====

The step is the first one in which smtbmc reaches the cover, counted from the
reset cycle (step 0). Depth 13 is the least that reaches all seven. A larger
depth only slows down a failing run, because each step in which no cover is
reached must be shown unreachable.

The mesh proofs leave out fences between routers, BE worm order and integrity
across the mesh (proved for one router by ``router worm``), TT routes of more
than three hops, data bits other than the mark bit and the route, kind and
start-up bits of a head, and the real window walk, whose decisions are free in
these proofs.

Status
~~~~~~

The three mesh proofs and ``mesh cover`` run in ``make formal`` and CI, and
``make formal-mesh`` runs them alone. Each proof is proved unbounded by
1-induction with bitwuzla within the 600 s limit that ``dv/formal/mesh.sby``
gives them, and the bounded fallback of depth 34 is not needed. Most of each
proof's time is spent by Yosys reading and optimizing the model, and the
induction step of ``mesh tt``, the longest, takes about a minute.

``mesh cover`` adds about 105 s to the two-job run. Yosys spends 96 s of
processor time building its model, and smtbmc then reaches the seven covers
in about 75 s. Depth 13 is the least that reaches ``c_be_credit``. The task
runs smtbmc with yices, because smtbmc names each cover it reaches and checks
the assertions along its traces. Its limit of 1,200 s of wall-clock time is
twice that of the proofs, because on a loaded machine Yosys alone can take
over 540 s to build the model.

Without the payload tie-off ``mesh link`` took 37 minutes, the induction step
of ``mesh cut`` took 757 s, and the induction step of ``mesh tt`` did not
finish within 25 minutes.

The tie-off needs two steps in the sby script before the data bits leave the
model. The walk's free outputs must be made free inputs (``setundef -undriven
-anyseq``) before ``opt``, which would otherwise make them undefined constants
and so block every TT flit at the guardians. ``opt -full`` must run with
``-keepdc``, because without it Yosys chooses values for undefined bits, and
in that model the edge outputs of the routers sent flits and the induction
steps of ``mesh tt`` and ``mesh cut`` failed. Deliberate test bugs, each
applied to a copy of the RTL and run by hand as bmc with this script, are
caught: a router that forwards a TT head without its route shift fails ``mesh
tt`` in cycle 4, so TT flits do pass in the model, a guardian whose cut-off
does not silence the tile fails ``mesh cut`` in cycle 3, and an output that
restores its credit count while the downstream VC still holds flits fails
``mesh link`` in cycle 15. A router that forwards a head of kind 1 (sync)
without its route shift fails ``mesh tt`` in cycle 4. With a copy of the
harness that ties the kind and start-up bits of every TT head to zero, the
same router passes ``mesh tt`` as bmc to depth 10.

Deliberate test changes, each applied to a copy of the harness and run
through ``dv/formal/run.sh`` at depth 13, show that ``mesh cover`` fails on a
model that blocks every TT flit or every sync at the guardians, and on a cover
that cannot be reached. In each case ``run.sh`` printed ``FAIL`` and exited
with status 1.

==========================================  ====================================
change to the copy                          result
==========================================  ====================================
assume that no guardian passes a TT flit    ``c_be_credit`` reached in step 12,
                                            the six TT covers unreached
tie the kind and start-up bits of every TT  six covers reached,
head to zero                                ``c_sync_eject`` unreached
add a cover of a flit on the north output   the seven covers reached, the new
of tile 0, at the mesh edge                 one unreached
==========================================  ====================================

TX hold
~~~~~~~

Two harnesses in ``dv/formal/hold.sby`` check the TX hold of a replicated
pair (interface specification, Replicated messages). Both run
``ppn_ni_exec`` and ``ppn_ni_txbuf`` with the buffer RAM's read data free, and
every other input free apart from reset. ``make formal-hold`` runs them alone.

``hold prove`` leaves the hold input of the executor free, so it holds for
any hold the injector may give. It states that a held buffer keeps its
published half on the next tick, that no write lands on a published half,
that a publication leaves with its OKAY response, and that a burst waits for
its response only while the hold covers its own buffer. While a publication
waits, no write beat is taken and no other response leaves, and the
publication leaves on the first tick its buffer is no longer held and B can
be pushed.

``hold pair`` adds ``ppn_ni_inject`` and lets it drive the hold. The harness
keeps its own account of a pair from the specification: it opens on the fire
of a TX command that is marked and copy A, waits for copy B of the same
buffer, and ends without copy B on any other command, a start-up sync, TT
transmission disabled or a cycle boundary. The only injector state it reads is
whether a message is in flight, which decides whether a command fires. It
states that copy B's first read and every later one use the half that was
published at copy A's fire, that this half stays published and is never
written until copy B's last read, and that the hold is high exactly from copy
A's fire to copy B's last read, on the pair's buffer.

Deliberate test bugs, each applied to a copy of the RTL, fail the proofs: an
executor that never defers a publication, one that takes write beats while a
publication waits and one that ignores the hold when it releases a waiting
publication fail ``hold prove``, and an injector that never sets the hold, one
whose hold ends during copy B, one whose hold ends one read early, one whose
hold outlives the cycle boundary and one whose hold ignores a command that is
not fired fail ``hold pair``. The hold that ends one read early would
still keep both copies whole, because a publication on copy B's last read
changes the half only from the next tick, and only the exact span of the
specification fails it.

The harnesses leave out the tile reset, which in ``ppn_ni`` resets the
executor but not the buffers, BE traffic, reads of RX buffers and the data
words themselves. They have no concurrent-SVA copy and are not run in
``tb_formal_sim``.

Clock-crossing FIFO
~~~~~~~~~~~~~~~~~~~

``dv/formal/afifo.sby`` checks ``ppn_afifo`` with four entries of two bits.
Both clocks and both resets are free inputs that can change at any solver
step. Both resets are low in the first step, and each reset is held for at
least three edges of the other clock. Two marked words are written once each,
in order, among unmarked words.

``afifo safe`` states that a marked word is presented only if it was written,
at most once, in order, never after a read-side reset that followed its
write, and not from the third read edge after a write-side reset. ``wready_o``
and ``rvalid_o`` change only on an edge of their own clock or a reset of
their own side, and ``rdata_o`` holds between read edges while ``rvalid_o`` is
high. While ``rvalid_o`` is low the data is not defined and is left free.
Each output is low during its own side's reset and from the third edge of its
clock after the other side's reset asserts. ``afifo open`` states that
``wready_o`` is high by the fifth write edge that follows the fourth read edge
after both resets are released. ``afifo cover`` reaches a word presented in
the edges after a write-side reset, a reset of either side alone with a word
in flight followed by the second mark presented, and a reset of either side
released before an edge of its own clock.

``afifo drain`` states that the first mark, written while both sides are up,
is presented by the seventh read edge while ``rready_i`` is high and no reset
asserts. It runs far longer than the other tasks, so it is left out of
``make formal`` and CI and is run alone by ``make formal-afifo-drain``.

Coverage
--------

``make test COVERAGE=1`` builds every unit testbench and the top-level testbench with
Verilator's line, branch and user coverage (``--coverage-line``,
``--coverage-user``). ``dv/coverage/coverage.vlt`` switches line and branch
coverage off in ``dv/``, so the figures count the RTL only while the cover
points of ``dv/tb/tb_cover.sv`` stay in. The top-level testbench counts lines
and branches of ``rtl/top/`` only (``dv/coverage/coverage_top.vlt``). Every
other unit is counted by its own unit test, because instrumenting sixteen
copies of every unit made the generated C++ too large to compile in CI (one
file compiled for over an hour). A plain ``make test`` builds without
instrumentation, and so do ``make tb-build`` and ``make unit-build-<name>``
unless they are given ``COVERAGE=1``. ``make mutants`` builds its copies with
the ``COVERAGE`` it is given, and CI gives it the same as ``make test``.

Every run writes its own data file into ``$(BUILD)/coverage/``:
``unit_<name>.dat`` for a unit test, ``top_<name>.dat`` for a top-level test
and ``top_<name>.shard<i>.dat`` for a shard. Verilator writes the file when
the simulation ends with ``$finish``. A test that fails ends with ``$fatal``
and writes nothing, so the known failures add no coverage. A full ``make
test`` removes the old data files first, and a named test removes only its
own.

``make coverage`` runs ``dv/coverage/check.py``. It merges the data files with
``verilator_coverage --write`` and counts the line and branch points of every
file under ``rtl/``. Line points are Verilator's: one per procedural block,
``if`` arm and ``case`` item. Branch points are the two arms of every ``if``
and conditional operator. Points are merged over instances, so a point is
covered when any instance in any run reached it. Points on a line listed in
``dv/coverage/exclusions.tsv`` are left out. The specification's 90% of lines
and of branches applies to the whole of ``rtl/`` and to every unit directory
(``rtl/common``, ``rtl/ni`` and so on) on its own. The check fails when no
data file exists, when any of these figures is below 90%, when an exclusion
matches no source line, excludes no point or excludes a point that was
reached, and when a cover point of ``tb_cover.sv`` is missing from the data or
was never hit. It prints a table with one row per unit directory and one for
the whole RTL, and writes ``uncovered.txt`` and ``cover_points.txt`` into
``$(BUILD)/coverage/report/``. CI runs ``make coverage`` after ``make test
COVERAGE=1``.

Measured by ``make test COVERAGE=1`` and ``make coverage`` on an 8-core
machine under other load (the suite took 1,310 s there), every unit directory
and ``rtl/`` as a whole pass the check:

================  =======  ========
directory         lines    branches
================  =======  ========
``rtl/agree``     100.0%   100.0%
``rtl/common``    100.0%   98.3%
``rtl/diag``      100.0%   97.2%
``rtl/guard``     100.0%   96.9%
``rtl/mon``       95.5%    98.8%
``rtl/ni``        91.1%    97.2%
``rtl/pwr``       95.7%    95.5%
``rtl/recover``   100.0%   100.0%
``rtl/regs``      99.5%    98.3%
``rtl/router``    94.7%    97.2%
``rtl/sched``     94.3%    97.9%
``rtl/time``      100.0%   97.6%
``rtl/top``       100.0%   100.0%
``rtl/``          96.6%    97.8%
================  =======  ========

All 66 cover points that ``tb_cover.sv`` held at the time are hit.
``be_eject_two_vcs`` was added later and has not been through a coverage run.

An exclusion names a file, the exact text of a line (or ``*`` for the whole
file) and the reason. Only lines that no simulation can reach are excluded,
such as a function that is evaluated during elaboration only to build a
constant, or an arm whose condition is constant false for the package's types
(the NI decode arm for AXI address bits above bit 15).

Cover points
~~~~~~~~~~~~

``tb_cover`` is bound into ``ppn_top`` and samples its ports and top-level
nets only. Points on the tile ports are written once in a generate loop, and
Verilator merges the instances of such a point in its data, so they count as
hit when any tile reaches them. The tile reset point is the exception. It is
written out for every tile (``tile_reset_alone_axi_first_0`` to ``_15``),
because every tile port has its own clock, reset and synchronizers into the
NoC domain, so a reset served on one tile shows nothing about another. The
last column names the tests of the test plan that are meant to reach each
point.

A reset is alone when no other reset is asserted from its assertion to its
release, and in mid-traffic when, on the edge before it, the tile (or for the
NoC reset the time master) was running and a router output carried a flit or
a transaction was open at a tile port. A reset on an idle block is alone and
not in mid-traffic.

While a fault is forced, the testbench switches off the block's own assert and
assume directives with ``$assertcontrol`` (directive type 5). Cover directives
are left on, because Verilator applies assertion control to the whole model and
a plain ``$assertoff`` would also stop every point of ``tb_cover``. Five points
(``bank_switch_while_stopped``, ``decision_copy_lost``,
``guard_blocked_before_start``, ``resource_named`` and
``fault_log_empty_read``) are meant to be reached by tests that force a fault
on the way, and they stayed at zero while the testbench used ``$assertoff``.
With Verilator 5.052 a cover directive keeps counting while the assert and
assume directives are switched off this way.

==================================  ============================================  ========================================
cover point                         shows                                         meant to be hit by
==================================  ============================================  ========================================
``start_accepted``                  the time master's tile starts running         ``cold_start``
``start_refused``                   a start (COMMIT_AT_CYCLE while stopped) ends  ``cold_start``
                                    with PSLVERR
``commit_refused``                  a COMMIT_AT_CYCLE write ends with PSLVERR     ``commit``, ``commit_late``
                                    while running
``commit_on_cycle``                 the master's bank changes in the cycle that   ``commit``, ``commit_switch``
                                    the last accepted commit named
``commit_with_mode_switch``         the master's bank and mode change at one      ``commit_switch``
                                    boundary
``bank_switch_while_stopped``       a tile whose TT transmission is stopped       ``stopped_bank_switch``
                                    switches banks
``mode_switch``                     the master's mode changes while it runs       ``mode_switch``, ``branch_tick_event``
``detour_running``                  a mode other than 0 runs while a fence        ``detour_link``, ``detour_router``,
                                    raises the fault field                        ``mode_switch``
``twelve_hop_message``              a TT head with twelve hops leaves an eject    ``detour12``
                                    link
``decision_copy_lost``              a tile reports a cycle without a usable       ``decision_lost_both``,
                                    decision                                      ``decision_differ``
``tile_rejoined``                   a stopped tile resumes TT transmission        ``decision_differ``,
                                                                                  ``rejoin_after_switch``
``failsilent_rejoined``             a fail-silent tile's flag falls with its      ``failsilent_rejoin``
                                    time valid
``guard_blocked_before_start``      a guardian blocks a TT flit of a tile that    ``prestart_block``
                                    is not running
``be_written_while_blocked``        a BE_TX write is accepted at a tile that is   ``be_guard_loss``, ``failsilent_rejoin``
                                    not running, cut off or fail-silent
``monitor_failure``                 a tile's monitor reports a failure            ``transient_link``, ``detour_link``
``resource_named``                  diagnosis names a resource                    ``detour_link``, ``diag_router_fault``
``fence_applied``                   a bit of the fence vector rises               ``detour_link``, ``mode_switch``
``fence_refused``                   recovery refuses a fence                      ``diag_router_fault``,
                                                                                  ``fence_refused_attachment``
``fence_cleared``                   a bit of the fence vector falls               ``mode_switch``,
                                                                                  ``fence_refused_attachment``
``manual_fence_logged``             a manual fence enters the fault log           ``mode_switch``, ``diag_router_fault``
``tile_cut_off``                    a tile is cut off                             ``detour_router``
``fault_log_read``                  a FAULT_LOG read returns a valid entry        ``firmware_sequence``
``fault_log_empty_read``            a FAULT_LOG read returns zero                 ``firmware_sequence``
``quiesce_accepted``                ``qacceptn`` falls while ``qreqn`` is low     ``pwr_accept``
``quiesce_denied``                  ``qdeny`` rises while ``qreqn`` is low        ``pwr_deny``
``qactive_while_stopped``           ``qactive`` rises while the Q-channel is      ``pwr_qactive``
                                    stopped
``power_handshake_timeout``         a power handshake phase times out             ``pwr_late_accept``
``perf_level_change``               a performance handshake completes at a new    ``pwr_perf``, ``pwr_accept``
                                    level
``tile_reset_while_gated``          a tile reset is asserted while its Q-channel  ``pwr_tile_reset``
                                    is stopped
``irq_noc_raised``                  ``irq_noc`` rises                             ``pwr_deny``, ``scrub``
``be_drop_stall``                   a tile drops BE flits while its port is out   ``be_stall_drop``, ``gated_tile_be``
                                    of reset
``be_eject_two_vcs``                a BE flit leaves an eject link while a        ``be_eject_rate``, ``tt_latency``
                                    packet of the other VC is open on it
``be_route_refused``                a BE_ROUTE write ends with PSLVERR            ``detour12``
``bank_write_refused``              an entry (+8) or window write ends with       ``commit_bank_locked``
                                    PSLVERR while running
``ecc_entry_corrected``             a single-bit error in a schedule entry is     ``scrub``
                                    corrected
``ecc_window_corrected``            a single-bit error in a guard window is       ``scrub``
                                    corrected
``ecc_double_bit``                  a tile reports an uncorrectable word          ``ecc_walk_fatal``
``scrub_correction_read``           a SCRUB_CORRECTED read returns a nonzero      ``scrub``
                                    count
``scrub_fatal_read``                a SCRUB_LAST read returns a valid entry       ``scrub``
``noc_reset_running``               the NoC reset is asserted while the network   ``noc_reset``
                                    runs
``tile_reset_running``              a tile reset is asserted while its tile runs  ``tile_reset``
``apb_after_noc_reset``             an APB transfer starts within two cycles of   ``noc_reset``
                                    the NoC reset release
``noc_reset_alone_apb_first``       an APB setup phase on the first edge after    ``noc_reset``
                                    a NoC reset alone in mid-traffic
``axi_wrap_write``                  an AW with a WRAP burst is accepted           ``axi_mixed``
``axi_wrap_read``                   an AR with a WRAP burst is accepted           ``axi_mixed``
``axi_fixed_write``                 an AW with a FIXED burst is accepted          ``axi_mixed``
``axi_fixed_read``                  an AR with a FIXED burst is accepted          ``axi_mixed``
``axi_slverr``                      a B or R beat carries SLVERR                  ``axi_mixed``, ``noc_reset``
``axi_decerr``                      an R beat carries DECERR                      ``axi_mixed``
``axi_two_writes_open``             two writes are open at one port               ``axi_mixed``
``axi_two_reads_open``              two reads are open at one port                ``axi_mixed``
``axi_after_tile_reset``            AWVALID or ARVALID within two tile clocks of  ``tile_reset``
                                    the tile reset release
``axi_first_edge_after_noc_reset``  AWVALID or ARVALID on the first tile clock    ``noc_reset``
                                    edge after the NoC reset release
``tile_reset_alone_axi_first_<t>``  AWVALID or ARVALID on the first edge after    ``tile_reset``
                                    the reset of tile ``t`` alone in mid-traffic
``noc_release_apb_idle``            an APB transfer set up on the first edge      ``noc_release``
                                    after a NoC reset alone on an idle block
                                    ends completes on the next edge
``noc_release_apb_traffic``         the same after a NoC reset alone in           ``noc_release``
                                    mid-traffic
``noc_release_axi_idle``            an AW or AR first valid on the first tile     ``noc_release``
                                    edge after a NoC reset alone on an idle
                                    block ends is accepted
``noc_release_axi_traffic``         the same after a NoC reset alone in           ``noc_release``
                                    mid-traffic
``tile_release_axi_idle``           an AW or AR first valid on the first edge     ``tile_release``
                                    after a tile reset alone on an idle block
                                    ends is accepted
``tile_release_axi_traffic``        the same after a tile reset alone in          ``tile_release``
                                    mid-traffic
``tile_release_apb_idle``           an APB transfer to the tile's window set up   ``tile_release``
                                    on the first NoC edge after the tile's reset
                                    alone on an idle block ends completes
``tile_release_apb_traffic``        the same after a tile reset alone in          ``tile_release``
                                    mid-traffic
``replica_both_good``               both copies of a pair leave an eject link     ``replica_latency``,
                                    whole, and the tile reports no failure and    ``replica_two_pairs``
                                    no SINGLE_COPY until ten ticks after copy B
``replica_one_copy``                a running tile's SINGLE_COPY adds one         ``replica_latency``,
                                                                                  ``replica_transient``
``replica_both_failed``             both copies of a pair leave an eject link,    ``replica_transient``
                                    and the tile reports two failures and no
                                    SINGLE_COPY until ten ticks after copy B
``replica_two_pairs_cycle``         two copies B with one source, port and        ``replica_two_pairs``
                                    ``seq`` leave one eject link
``replica_write_during_copy_b``     an AW to a TX buffer is accepted while copy   ``replica_axi_burst``,
                                    B of a pair from that buffer leaves the       ``replica_latency``
                                    tile's router
``replica_copy_omission``           diagnosis names a resource with class         ``replica_sweep_ci``, ``replica_sweep``
                                    omission after a replicated message was
                                    published from one copy (SINGLE_COPY pulse)
                                    since the NoC reset
``replica_copy_corruption``         the same with class corruption                ``replica_sweep_ci``, ``replica_sweep``
``replica_copy_delay``              the same with class delay                     ``replica_sweep_ci``, ``replica_sweep``
``replica_fault_fenced``            a bit of the fence vector rises after a       ``replica_sweep_ci``, ``replica_sweep``
                                    replicated message was published from one
                                    copy since the NoC reset
``replica_detour_unpaired``         word 8 of an RX buffer read shows a valid     ``replica_detour``
                                    message with ``paired`` clear in a buffer
                                    that showed ``paired`` before, while a mode
                                    other than 0 runs with a fence and a fault
                                    field
==================================  ============================================  ========================================

``cover_points.txt`` lists the runs that hit each point in the measured data.
A point whose tests all fail stays unhit, because a failing run writes no data
file.

Two items of the test plan have no cover point. A scrub write-back dropped for
an APB write is not visible at the ports or top-level nets. Ambiguity groups
are reached only by ``fault_sweep``, which ``make test`` runs only when it is
named.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 41 deliberate test bugs. Each is a one-line
RTL fault, given as the old and the new text of its line and the unit test
that must catch it. The first 30 lines were drawn once with ``shuf`` across
the units by ``dv/mutants/draw.py``, and half of the rows or more are on
control lines. M32 to M39 were drawn by the same script with ``--since
14b6606`` from the lines that replicated messages added or changed in the
scheduler, the NI and the monitor (seed 41), where the register block's
changed lines gave no candidate. M40 to M42 were drawn the same way with
``--since`` from the lines of the NI's reset crossings in ``ppn_rst_level``,
``ppn_afifo`` and ``ppn_ni`` (seed 8537). Later draws only add rows. A row
leaves the table only if it does not build or its line is gone, and no row's
text is changed after it was drawn. When an edit moves a line, its row's line
number follows it.

``make mutants`` runs ``dv/mutants/run.sh``. It first runs every test that
the table names on the unmutated tree, from the unit binary in the build
folder. The binary comes from the same ``make unit-build-<name>`` rule and
flags as the copies, so a binary that ``make test`` built with the same
``COVERAGE`` is reused, and Verilator rebuilds it only when a source or a flag
has changed. Each fault is then applied to a copy of its own, and the copy's
unit test is built and run with seed 1, never in the product. The copies share
the compiler cache of the build folder, so an object that the fault leaves
unchanged is not compiled again. The results are the following:

==============  ==========================================================
result          meaning
==============  ==========================================================
``KILLED``      the test failed a check or an assertion, or its cycle
                watchdog ended it
``EQUIVALENT``  the test passed, and every eqy proof that
                ``dv/mutants/waivers.tsv`` names for the row proved the
                mutated module equivalent to the original
``WAIVED``      the test passed, and the row is waived by reasoning alone
``SURVIVED``    the test passed without such a waiver, or a proof failed
                or stayed undecided
``ERROR``       the copy did not build, its line is gone, the run crashed
                or passed the 600 s wall-clock limit, or the unmutated
                test does not pass
==============  ==========================================================

The target fails on any survivor or error and on more than two waived rows. A
time-out is never counted as a kill, because only the cycle watchdog shows
that the testbench noticed the fault.

The eqy proofs read the original RTL from ``gold/`` and the mutated RTL from
the copy, both with slang and ``-DSYNTHESIS``. M06 and M19 extend a generate
loop by one iteration, so that it writes past the top of an array. slang
rejects a constant index out of bounds, so the mutated side is read with that
error lowered to a warning, and the write is dropped as the language requires.
The M06 proof covers ``ppn_ni_inject`` at tile 5, the tile of the ``ni`` unit
testbench, and the M19 proofs cover ``ppn_secded_dec`` at the two data widths
that the RTL instantiates (32 and 70 bits).

Every copy compiles through ``ccache`` when it is installed, with its cache in
``$(BUILD)/ccache``. A copy then recompiles only the C++ files that its fault
changes. A small unit is written out as a single C++ file, which every copy
compiles again. A large unit is split into files, and a copy reuses most of
them.

The unit testbenches, and with them the mutant copies, are compiled with
``-O0`` (``UNIT_OPT`` in the Makefile), and the top-level testbench with
``-O1``. Verilator inlines every testbench task and function at each call
site, so a unit testbench turns into many megabytes of C++, while most unit
runs take seconds. At ``-O0`` gcc compiles a unit in about half the processor
time or less. The runs get slower, most of them by seconds and ``tb_regs`` and
``tb_formal_sim`` by up to a minute and a half, which the shorter builds in
``make test`` and in every mutant copy more than repay. The top-level tests
run for minutes each on one shared binary, so that binary keeps ``-O1``.
