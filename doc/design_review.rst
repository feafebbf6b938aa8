Design review
=============

Each row below is a failing case that held for the plan, or later for the
design, as it then stood, with its fix and the test or run that covers it. Rows DR1 to DR10 come from
the review of the plan against the requirements and rows R1 to R6 from a
second review of the plan. Rows DR11 to DR15 come from the review of the
plan for dual-path replication. The fixes of these rows went into the plan or the
specification.

Rows M1 to M20 are faults found later in the RTL, the C model, the layout
flow, the formal harness and the specification. M1 to M3, M5 and M6 lie in the
diagnosis unit and the C model, M4 in the NI and M7 in the time base and
scheduler. M6 was found by reading the RTL against the C model, M8 to M10 and
M14 by reading the RTL against the interface specification, and M16 and M17 by
reading the RTL alone. M11, M12 and M19 were found in layout, M13 in the
formal harness, M15 by a top-level test written from the specification, M18 by
reading the layout flow and M20 by a case that followed the documents' advice.
A test that fails today is listed in ``dv/known_failures.txt`` and in the
README's known issues. Tests marked long in ``dv/tb/tests.txt`` run only when
named, as in ``make test TEST=fault_sweep``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR1
     - A fault at tile 5 or router 5 kills every report and both decision
       copies when the manager hangs off one tile. All other tiles stop TT
       and never rejoin.
     - critical
     - The manager is attached at tiles 5 and 10, which share no router. One
       report copy and one decision copy go through each, and the last
       working attachment is never fenced.
     - top-level ``diag_router_fault`` (router 5, then router 10) and
       ``fence_refused_attachment`` (a fence of the second attachment
       refused and logged), the ``fault_sweep`` rows for tiles and routers 5
       and 10 (long)
   * - DR2
     - A one-cycle delay transient pushes a CRC tail past its window, the
       guardian cuts the tile off for good and diagnosis fences it.
     - high
     - The guardian blocks and counts each out-of-window flit and closes its
       packet. It cuts off only after violations in GUARD_LIMIT consecutive
       cycles (two by default) or on a fence.
     - tb_guard (one violation cycle without cut-off, two with cut-off), ``make
       formal`` guard proofs, top-level ``transient_link`` and
       ``transient_tile``
   * - DR3
     - COMMIT_AT_CYCLE = current + 1 written near a boundary is accepted
       after the walkers fetched the old roots, so tiles overrun or run
       mixed banks.
     - high
     - A commit is accepted only while the cycle count is at most n - 2.
       ACTIVE_BANK changes when every tile has switched.
     - tb_regs, tb_sched, top-level ``commit``, ``commit_switch``,
       ``commit_bank_locked``, ``stopped_bank_switch`` and ``commit_late``
   * - DR4
     - At cold start, or after a NoC reset, a random or half-loaded bank
       runs and can collide.
     - high
     - After reset no bank is active and nothing is sent. Both banks are
       writable while stopped, and a start names the bank and begins at
       mode 0's roots.
     - top-level ``cold_start`` and ``noc_reset``
   * - DR5
     - A tile in reset or clock-gated stops draining BE, and worms for it
       hold VCs across the mesh.
     - high
     - The ejector drops, counts and credits BE packets for a tile in reset,
       or once a packet has found the receive queue full past
       BE_STALL_LIMIT.
     - tb_ni (drop after the stall limit and while the tile side is in
       reset), top-level ``be_stall_drop`` and ``gated_tile_be``.
       ``tile_reset`` carries BE load only with ``+BE_LOAD=1``, which
       ``make test`` does not pass
   * - DR6
     - The start-up sync leaves the time master before any window exists,
       so its guardian blocks it and start-up hangs.
     - critical
     - Before cycle 0 guardians pass nothing except, at the time master, the
       start-up sync messages, and monitors are idle.
     - tb_guard, tb_time, every top-level test starts this way,
       top-level ``prestart_block``
   * - DR7
     - A legal-looking schedule puts a branch instant before the decision
       copies can arrive, so a tile stops TT every other cycle.
     - high
     - Source rule 5: report copies arrive before the evaluation tick, which
       precedes the first decision slot, and both decision copies reach every
       tile before its branch instant. The model enforces it.
     - model tests ``bad_rule5``, ``bad_rule5_eval``, ``bad_rule5_missing``,
       top-level ``model_rules``, ``mode_switch`` on a legal image, in which
       no tile stops
   * - DR8
     - A twelve-hop route needs thirteen codes, but the head and route table
       held twelve.
     - medium
     - Routes are thirteen 2-bit codes. A TX or RX entry fills its 70 bits
       exactly.
     - top-level ``detour12``, tb_regs route checks
   * - DR9
     - An AXI read of an RX buffer pauses for an arrival, and a second
       arrival overwrites the copy being read, so the tile reads half of two
       messages.
     - high
     - RX buffers are in a 1R1W RAM, and a read run starts only with room for
       the whole burst and never pauses.
     - tb_ni, top-level ``rx_atomic``, ``rx_back_to_back``
   * - DR10
     - 256 windows per bank cannot hold a dense schedule.
     - medium
     - 1,024 windows per bank with SECDED. The model merges back-to-back
       messages and refuses images over the limit.
     - top-level ``tt_latency`` (dense image within the limit), model test
       ``bad_windows``
   * - R1
     - With XY routes both decision copies to tile 0 enter through link
       4->0. That link dies, tile 0 hears no decision, stops TT and sends no
       report, every other tile reports its messages missing, and diagnosis
       fences the healthy time master instead of the link.
     - high
     - Source rule 6: the two decision copies to a tile, and the two report
       copies from a tile, share no link and no router except the end tile's
       own router. The model enforces it.
     - model tests ``bad_rule6``, ``bad_rule6_decision``, top-level
       ``model_rules``
   * - R2
     - A transient drops a BE tail. Downstream routers hold the worm's
       output VC for good, a later head is taken as body, and the lost
       credit never returns.
     - high
     - A BE head on a VC with an open worm closes it with a poisoned tail,
       so does a worm idle for 256 cycles, and an idle output VC whose
       downstream VC reports empty restores its full credit count.
     - tb_router (lost tail, worm timeout, credit resync), top-level
       ``be_transient``
   * - R3
     - After a router is fenced, reports that still describe the cycle
       before the fence keep charging its neighbours, so a healthy tile is
       named next.
     - high
     - Diagnosis ignores failure records whose path contains a fenced
       resource, clears every other suspicion counter when it names one, and
       leaves fenced resources out of the comparison.
     - tb_diag, top-level ``fence_late_reports``
   * - R4
     - A NoC reset that asserts during a RAM write can leave a valid word in
       a wrong row, even in the other bank, and a restart without reload
       trusts it.
     - high
     - The no-reload promise is dropped. A NoC reset marks both banks
       unloaded on every tile, and a start of an unloaded bank is refused.
     - tb_regs, top-level ``noc_reset``
   * - R5
     - A long branch chain that meets the 32-tick margin still cannot be
       walked before the cycle ends, so the first TX entry of the next mode
       is missed and tiles stop TT.
     - medium
     - Source rule 4: the branch instant is at least ``max(32, 16 + 4n)``
       ticks before the cycle end for a chain of ``n`` entries, which is the
       walker's stated budget.
     - model test ``bad_rule4``, tb_sched (a long chain at the limit in its
       random images), top-level ``rejoin_late_copy`` (a seven-entry chain
       at the limit)
   * - R6
     - A commit accepted on the last tick of cycle n - 2 reaches the tiles
       after the boundary into n - 1, where they latch it, so no tile
       switches and ACTIVE_BANK never changes.
     - high
     - Tiles arm a commit when it arrives, if their cycle is at most n - 1.
       It arrives within three ticks, well before cycle n - 1's branch
       instant.
     - tb_regs, tb_sched, top-level ``commit``, ``commit_switch``,
       ``commit_bank_locked``, ``stopped_bank_switch`` and ``commit_late``
   * - DR11
     - A replicated buffer sent twice in one cycle carries one sequence
       number in both pairs. Duplicate removal by source and sequence number
       would drop both copies of the second pair, so half the updates would
       be lost with no fault report.
     - high
     - Duplicates are removed per pair. The two RX entries of a pair are
       linked, and a copy is dropped only when its partner was published.
     - ``tb_mon``, top-level ``replica_two_pairs``
   * - DR12
     - A tile burst ends during copy A and its publish is deferred. The next
       burst starts during copy B and writes the unpublished half, so the
       deferred flip would publish a mix of two bursts with a valid CRC.
     - critical
     - While a publish is deferred, the NI writes no further beat, so the
       buffer receives no new write until the flip.
     - ``tb_ni``, top-level ``replica_axi_burst``
   * - DR13
     - Back-to-back copies on routes of equal length. A one-tick delay fault
       on copy A's path makes its tail meet copy B's head at the destination's
       eject output, the collision drops B and A is off its tick, so the
       message is lost every cycle until the fence.
     - high
     - The C model simulates every single fault at every resource of both
       routes and refuses an image in which one fault loses both copies
       (source rule 13), which in practice needs an idle tick between the
       copies wherever both pass.
     - model self-test, top-level ``replica_sweep_ci`` and ``replica_sweep``
   * - DR14
     - Marking per bank would force every mode of the bank to pair a marked
       buffer. After a fenced link at a corner router the detour mode has one
       outgoing link, so no disjoint pair exists and the model would refuse
       the whole image.
     - high
     - Marking is per mode in the bank header, so a detour mode can leave a
       message unpaired.
     - model self-test, top-level ``replica_detour``
   * - DR15
     - If copy A fails, the message reaches its buffer through copy B, ten
       flits and a gap later, past 36 ticks for seven routers and ten flits
       when measured from copy A's instant.
     - medium
     - Both copies are measured from copy A's instant. The latency limit
       applies to the fault-free delivery, which replication leaves
       unchanged, and the fallback tick is given by formula and measured.
     - top-level ``replica_latency``
   * - M1
     - A FENCE_CLEAR left the resource's suspicion frozen, and the reports
       taken in the cycle of the clear and the next still carried the
       omissions of messages that the fence had stopped. Diagnosis named and
       fenced the cleared resource again although it was healthy.
     - high
     - A FENCE_CLEAR that lifts a fence in cycle ``c`` zeroes the suspicion
       and masks the resource until the boundary into ``c + 2``, so only
       failures from ``c + 1`` on can name it again.
     - tb_diag (faulty link lifted, healthy link lifted, lifts in the random
       streams), top-level ``fence_clear_healthy``, ``fence_clear_refault``,
       model test (FENCE_CLEAR cases)
   * - M2
     - A healthy tile that missed the decision in two cycles in a row sent
       no report in its second stopped cycle, so the omissions of its first
       stopped cycle were evaluated without its stopped bit, and diagnosis
       named and fenced the tile.
     - high
     - An evaluation is held while a tile whose records were counted is
       silent and no stopped report of it was taken, at most twice in a row,
       and the records of a stopped candidate are subtracted from the counts
       instead of vouching for their paths.
     - tb_diag (stops of two, three and four cycles, stops in the random
       streams), top-level ``stop_two_cycles``, ``stop_three_cycles``,
       ``stop_at_commit``, ``stop_two_at_commit``, ``stop_over_commit``
   * - M3
     - The C model ignored the stopped bit of a report, so it named every
       tile that lost both decision copies. The agreement tests ran with
       DIAG_THRESHOLD at 255 to match it and never compared diagnosis.
     - medium
     - The model takes the stopped bit, holds evaluations and subtracts a
       stopped candidate's records as the RTL does, and the directed
       agreement tests run at the default DIAG_THRESHOLD of 4.
     - model test (stopped bit and held evaluation cases), top-level
       ``decision_lost_both``, ``decision_differ``
   * - M4
     - A WRAP read of an RX buffer that starts above its wrap boundary reads
       the low words last. When the buffer's copy stops being the published
       one during the read, the next arrival for that buffer overwrites those
       words first, so the tile reads parts of two messages.
     - high
     - A WRAP run on the RX region reads the RAM upward from its wrap
       boundary and holds the words below the start in a register until
       their beats are due, so every RAM read stays ahead of the next
       arrival's writes.
     - tb_ni (back-to-back arrivals read with WRAP, INCR and FIXED bursts,
       each read compared with the messages published), top-level
       ``axi_mixed`` (WRAP and FIXED reads of RX buffers beside TT and BE
       traffic)
   * - M5
     - A stop on the path of a real fault hid that fault's charge for one
       evaluation, because the stopped tile's report vouched for every path
       its omitted messages shared with the faulty resource.
     - high
     - A stopped candidate's own records are subtracted instead of vouching,
       so the records of other sources on the same paths keep their charge.
       The fault is still detected within two schedule cycles and named
       exactly within eight.
     - tb_diag (stop with a link fault), top-level ``stop_with_fault`` and
       ``stop_on_fault_path`` (a dead link that adds failures beyond the
       stop's own, named as the model names it)
   * - M6
     - A name and a FENCE_CLEAR of the same resource on one tick left the
       fence clear without a falling bit, so diagnosis kept the suspicion
       that named it and could name and fence the resource again from that
       evidence.
     - medium
     - Diagnosis registers its name together with the clear request and,
       when recovery's fenced pulse follows, lifts the resource as for a
       falling fence bit.
     - tb_diag (clear meets a name, clears that meet names in the random
       streams)
   * - M7
     - A tile whose start-up sync was lost, or arrived with an epoch already
       past, never started. RESYNC set its time, but its walkers started
       only at cycle 0, so STATUS.RUNNING never rose and every commit was
       refused until a NoC reset.
     - high
     - The first boundary after a resync starts such a tile as a waiting
       tile, stopped and sending nothing, and it joins through the next
       usable decision it hears, as a stopped tile rejoins. The network
       stays starting until it runs (interface specification, Late start).
     - tb_time and tb_sched (late start cases), top-level
       ``late_sync_start`` (start-up sync removed) and ``late_sync_delay``
       (start-up sync held past the epoch)
   * - M8
     - A TX overrun, or an uncorrectable schedule entry or guard window that
       a walker needs, stopped the tile's TT transmission, but no register
       recorded it beyond TILE_STATUS bit 7, although the specification said
       it was logged.
     - medium
     - The tile counts each such stop cause once in SCHED_ERRORS.
     - tb_regs (counter behaviour), top-level ``count_sched_errors`` (an
       uncorrectable TX entry)
   * - M9
     - A route code leading out of the mesh raised the router's route error,
       which reached no register, so firmware could not see it.
     - low
     - The tile counts the ticks with such an error in ROUTE_ERRORS.
     - tb_regs, top-level ``count_route_error`` (a BE head bent off the mesh
       by a misroute fault)
   * - M10
     - BE flits a router discards (unrouted, or switched toward a fenced
       output) and BE packets the ejector discards whole at a bad tail were
       counted nowhere, so a BE loss could go unseen.
     - low
     - BE_DISCARDS counts the router's discarded flits and BE_REJECTS the
       ejector's discarded packets.
     - tb_router (unrouted packet, fenced output), tb_ni (poisoned tails),
       top-level ``count_be_reject`` (a BE packet with a bad CRC)
   * - M11
     - The RX walk of ``ppn_mon`` takes the RAM's response through the
       lateness check to the next read address in one cycle, and misses
       setup by 173.7 ps at WC after global routing.
     - medium
     - The next read is requested from the response's root or next pointer
       alone, and the lateness, kind, uncorrectable and pointer checks only
       decide the arm and the overrun. A bad entry drops the read requested
       on its tick. An entry still takes two ticks, or three when its grant
       waits. After global routing the unit meets setup at WC with +25.7 ps,
       and the path from ``rx_rsp_data_i`` has +436.3 ps.
     - ``make pnr UNIT=ppn_mon PNR_TARGET=grt``, ``tb_mon`` and
       ``tb_mon_dense`` (the densest list, every arm against its head's
       tick, the read dropped after a bad entry), top-level ``tt_latency``,
       ``mode_switch``, ``transient_link``, ``scrub`` and shard 0 of
       ``fault_sweep``
   * - M12
     - Hold repair before routing worked on estimated wires, so the data
       inputs of the guard RAM and the chip enable of the TX buffer RAM
       failed hold after routing (-14.4 ps and -14.8 ps at BC).
     - medium
     - The flow repairs hold again on the routed design with extracted
       parasitics and routes the changed nets again.
     - ``make pnr UNIT=ppn_guard`` and ``make pnr UNIT=ppn_ni_txbuf``
   * - M13
     - The 2x2 mesh harness kept the head bits above the route at zero, so
       no start-up sync crossed the mesh in the no-collision, credit and
       cut-off proofs, and the cover task that shows TT flits pass a
       guardian ran outside CI.
     - low
     - The kind and start-up bits of a TT head are free in the harness, a
       cover shows a sync ejecting at another tile, and ``make formal`` runs
       the cover task.
     - ``make formal`` (mesh tt, link, cut and cover)
   * - M14
     - The specification said every reset is released synchronously inside
       the block, but ``rst_noc_n`` and ``aresetn`` reach the units' flops
       without a synchronizer.
     - medium
     - ``ppn_top`` releases ``rst_noc_n`` on ``clk_noc`` and each
       ``aresetn[t]`` on ``aclk[t]`` through a two-flop ``ppn_rst_sync``,
       and every unit takes the synchronized reset. Assertion stays
       asynchronous. The interface specification gives the release latency
       of each reset and starts the time base at the release inside the
       block. The testbench counts global time from there and holds its
       READY and PREADY checks for that latency.
     - ``tb_rst_sync``, ``noc_reset``, ``tile_reset``, ``pwr_tile_reset``,
       ``cold_start``, and ``tt_latency`` for the arrival stamps against the
       time base
   * - M15
     - The ejector kept one BE packet state for both VCs and the receive
       queue took one packet at a time, so a packet whose tail was lost held
       the other VC until a head arrived on its own VC, and BE delivery to
       the tile could wait without bound.
     - high
     - ``ppn_ni_eject`` keeps state, CRC and a staging buffer per VC and
       copies whole packets into the receive queue in the order their tails
       arrived. A VC waits for its copy before its next head.
     - ``tb_ni`` (a packet on each VC with one tail missing),
       top-level ``count_be_other_vc``
   * - M16
     - The ejector took a VC's next head only after the staged packet had
       been copied into the receive queue, so a stream of BE packets on one
       VC reached the queue at about half the link rate and throttled the
       eject link through its credits.
     - medium
     - A VC's staging buffer is released on the cycle its copy starts. The
       copy reads each word before the next packet can write it, and copies
       follow each other without a gap.
     - ``tb_ni`` (rate case, one VC at every length and two VCs
       interleaved), top-level ``be_eject_rate``, which fails as a known
       failure on the eject link's utilization under overload
   * - M17
     - The time base took a start-up sync, a resync or the per-cycle check
       from any source tile, so a sync-kind message from a faulty tile could
       move local time or make a healthy tile fail-silent.
     - high
     - A tile takes a sync only from the configured time master. Any other
       sync-kind message matches no expectation, so the monitor reports it as
       a misroute, and it never reaches local time.
     - ``tb_time``, ``tb_mon``, top-level ``sync_foreign``
   * - M18
     - The clock-crossing FIFOs of the NI were in no layout, and the
       asynchronous clock groups cut their Gray-pointer paths, so nothing
       bounded the delay or the bit skew of a pointer.
     - medium
     - Each FIFO is laid out as its own unit with the pointer paths bounded
       to one period of the receiving clock, and the routed skew between the
       bits of each pointer is reported.
     - ``make pnr UNIT=ppn_afifo_rcmd``, ``make pnr UNIT=ppn_afifo_b``
   * - M19
     - In the layout of ``ppn_regs_commit`` the 64-bit increment of the time
       view sat between its register and the ``now_o`` output, and the
       cycle increment followed the wrap compare, failing setup by 268 ps
       and then 87 ps after global routing.
     - medium
     - The time and the next cycle are stepped ahead of their registers, so
       no carry follows the compare or reaches an output.
     - ``tb_regs``, ``commit``, ``firmware_sequence``,
       ``make pnr UNIT=ppn_regs_commit``
   * - M20
     - The documents advised resetting a tile's clock controller with
       ``rst_noc_n``. A controller that resets to Q_STOPPED then holds the
       tile clock stopped through the NoC reset, so the tile ends of the
       crossing FIFOs take the reset only after the NoC ends have left it,
       and old write beats are replayed (EVENTS reads 0x11 after the reset).
     - high
     - The interface specification requires a clock controller reset with
       ``rst_noc_n`` to run the tile clock while in reset, also when it
       resets to Q_STOPPED, and the power controller document and the README
       give the same advice.
     - No test: a tile clock stopped through a NoC reset is outside the
       specification. The testbench's clock controller follows the rule in
       ``noc_reset`` and every other test.
