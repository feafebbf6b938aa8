Synthesis, layout and netlist checks
====================================

``make synth`` synthesizes the full-size ``ppn_top`` in its default
configuration for the ASAP7 platform of the OpenROAD flow and times the
netlist with OpenSTA at the slow corner. It is the pre-placement check of the
clock target. ``make pnr`` takes one unit of the block through the whole
flow, from synthesis to a routed and extracted layout timed at the slow and
fast corners, with the same SDC. ``make netlist-check`` simulates the unit
netlists in Icarus from an undefined state through reset.

Running
-------

The flow is found through ``FLOW_HOME``. Yosys (with ``read_slang``),
OpenSTA (``sta``) and Python 3 must be on the path.

::

   make synth                  # reports in build/syn
   make synth BUILD=/tmp/run   # reports in /tmp/run/syn

Synthesis starts from scratch on every run. The target fails when Yosys or
OpenSTA does not finish, when a report is missing or cannot be read, or when
the netlist does not hold the macros listed under RAM macros. Negative slack
is reported and does not fail the target.

``make synth-macros`` simulates the macro branches of the RAM wrappers against
their behavioural branches (see Checks of the macro branches). It takes about
a minute and also needs ``FLOW_HOME``.

=================================================  =================================================
file under ``$(BUILD)/syn``                        contents
=================================================  =================================================
``summary.txt``                                    the summary that the target prints
``synth.log``, ``logs/asap7/ppn_top/base/``        flow and Yosys logs
``results/asap7/ppn_top/base/1_2_yosys.v``         netlist
``reports/asap7/ppn_top/base/synth_stat.txt``      Yosys cell statistics per module
``timing/clock_slack.rpt``                         worst setup slack and failing endpoints per clock
``timing/distinct_<kind>.txt``                     worst paths, one line per distinct path
``timing/paths_<kind>.rpt``                        the worst distinct paths in full
``timing/endpoints.rpt``, ``timing/tns.rpt``       worst endpoints per clock, total negative slack
``timing/cells.rpt``                               cell count, area and instances per cell
``timing/clocks.rpt``, ``timing/check_setup.rpt``  clocks, and unclocked or unconstrained points
=================================================  =================================================

``<kind>`` is ``reg_reg``, ``in_reg``, ``reg_out`` or ``in_out``. A distinct
path is one path of the RTL: its copies in the sixteen tiles, in every bit of
a bus and under every tile clock count as one.

Flow
----

``syn/config.mk`` is the flow's design configuration. The flow's Yosys script
reads the files of ``rtl/ppn_common.f`` and ``rtl/ppn_top.f`` with
``read_slang``, with ``SYNTHESIS`` and ``PPN_ASAP7_MACROS`` defined. The cell
libraries are the RVT libraries of the slow corner (``CORNER = WC``, 0.63 V
and 100 C). Adders are left to ABC (no adder map), and ``-noabc`` keeps the
generic synthesis from mapping before the flow's own ABC run.

``read_slang`` gives every instance its own module, so the RTL reaches Yosys
as 1,951 modules, most of them copies. ``syn/dedupe.tcl`` runs in the
flow's canonicalization step and calls ``syn/dedupe.py``, which merges
modules whose text is identical once their submodules are merged and Yosys's
generated names are renumbered. 501 modules remain. Synthesis is
hierarchical (``SYNTH_HIERARCHICAL``): modules above 1,000 NAND2 equivalents
are kept and mapped once however many instances they have, and smaller ones
are flattened into their parents. Units that take ``TileId`` differ in their
constants and stay sixteen separate modules.

RAM macros
~~~~~~~~~~

With ``PPN_ASAP7_MACROS`` defined, the RAM wrappers instantiate the
platform's fake macros by shape. Every other shape, and every build without
the define, keeps the wrappers' behavioural model. The macros are black boxes
in synthesis, with the port views of ``syn/asap7_macros.sv``, and their
timing comes from the Liberty files listed in ``ADDITIONAL_LIBS``.

================  ================  ============================  ======================  ========
array             wrapper           shape                         macro                   per tile
================  ================  ============================  ======================  ========
schedule banks    ``ppn_ram_sp``    2048 x 39, two side by side   ``fakeram7_2048x39``    2
guard windows     ``ppn_ram_sp``    2048 x 39                     ``fakeram7_2048x39``    1
TX buffers        ``ppn_ram_sp``    256 x 64                      ``fakeram_256x64``      1
RX buffers        ``ppn_ram_1r1w``  256 x 64, 1R1W                ``fakeregfile_128x64``  2
================  ================  ============================  ======================  ========

The RX buffer pair is split on the top address bit. Each half is written and
read only when the address selects it, and a register of the last read's top
bit selects the output. The write mask is tied to all ones, and a set mask
bit is taken to write its data bit.

The fake macros have no behaviour of their own, and the platform's Verilog
models do not match the wrappers' behavioural model. The single-port model
drives the old word on ``rd_out`` in a write cycle and an undefined value in
every cycle with ``ce_in`` low, while the wrappers hold the word of the last
read until the next read. Each macro branch therefore contains a hold
register that is loaded from the macro one cycle after every read, and the
output selects the macro in that cycle and the hold register in every other
cycle. This costs one register bit and one multiplexer per data bit, and
makes the branch correct for a memory whose output does not hold as well as
for one that does. The flag that marks the cycle after a read is loaded on
every clock and has no reset, because the output is undefined before the
first read in the behavioural model too.

A 1R1W read of the word written in the same cycle must return the old word,
as the behavioural model does. The platform's Verilog stub of
``fakeregfile_128x64`` shows a single port, so this assumption is not checked
against a platform model, and its port view in ``syn/asap7_macros.sv``
follows the LEF and Liberty files, which show separate read and write ports.
A memory that replaces a fake macro must be checked against these
assumptions.

Checks of the macro branches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The macro branches are never compiled in the unit and top-level tests, which
run without ``PPN_ASAP7_MACROS``. ``make synth-macros`` builds one testbench
(``syn/macro_check``) twice in Verilator, once with the define and once
without, and drives the same random stimulus through one wrapper of each
macro shape in both builds. A reference memory in the testbench, written
from the wrappers' contract, checks every read word, and the two builds'
lists of checked words must be equal.

=========================  ==========================================  ========================================
wrapper and shape          memory in the macro build                   stimulus
=========================  ==========================================  ========================================
``ppn_ram_sp`` 2048 x 39   platform model ``fakeram7_2048x39``         8,192 cycles, 20% writes, 50% reads
``ppn_ram_sp`` 256 x 64    platform model ``fakeram_256x64``           1,024 cycles, 20% writes, 50% reads
``ppn_ram_1r1w`` 256 x 64  testbench stand-in ``fakeregfile_128x64``   20,000 cycles, 40% writes, 50% reads,
                                                                       30% of the cycles with both on one
                                                                       address
=========================  ==========================================  ========================================

The testbench reads the platform models where the flow keeps them and copies
nothing. Undefined values from an idle macro become random under
``--x-assign unique``. The platform's single-port model ORs a written word
into the old one, which a memory does not do, so the single-port stimulus
writes each address at most once. The register file stand-in follows the
Liberty pins, returns the old word on a read of the word being written, and
drives random data in every cycle without a read. The test fails when a
check was never made on a word held through a cycle without a read, or, for
the 1R1W pair, on the upper half or on a same-address read and write. The
macro branches without the hold register fail on exactly the held words.

Constraints
-----------

``syn/constraints.sdc`` holds the clocks, port delays and exceptions for both
synthesis and layout. Times are in picoseconds, the unit of the ASAP7 cell
libraries.

===========  ============  =======  ==================================================================
clock        port          period   ports timed against it
===========  ============  =======  ==================================================================
``clk_noc``  ``clk_noc``   3000 ps  ``rst_noc_n``, ``apb_req``, ``apb_rsp``, ``irq_noc``, and the
                                    Q-channel and performance handshakes of every tile
``aclk_t``   ``aclk[t]``   3000 ps  ``aresetn[t]``, ``axi_req[t]``, ``axi_rsp[t]``, ``irq_tile[t]``
===========  ============  =======  ==================================================================

Every input and output has a maximum delay of 900 ps (30% of the period) and
a minimum delay of 0 ps against its clock. The APB and AXI peers are
registered next to the block, so 30% covers their clock-to-output time, the
wire and their setup time, and leaves 70% to the first or last stage inside
the block. Output delays are measured from the ideal clock edge. Input delays
are measured from the clock pin of one register of the same clock inside the
design (``-reference_pin``), which is the ideal edge while clocks are ideal
and the clock tree's insertion delay once layout propagates them. The reason
is given under Layout. The minimum output delay of 0 ps assumes nothing
outside the block on a hold path. Inputs are driven by ``BUFx2_ASAP7_75t_R``
and outputs load 3.898 fF, the drive and load that the flow gives ABC.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - exception
     - reason
   * - ``set_clock_groups -asynchronous``, with ``clk_noc`` and each
       ``aclk_t`` in a group of its own
     - Every crossing between ``clk_noc`` and a tile clock goes through
       ``ppn_afifo``, ``ppn_sync`` or ``ppn_rst_level``, which is the design
       rule, and the tile clocks never meet.
   * - no hold check from ``qacceptn``, ``qdeny``, ``qactive`` and
       ``perf_ack``, nor to ``qreqn``, ``perf_req`` and ``perf_level``
     - These handshakes are asynchronous, and the two-flop synchronizers in
       ``ppn_pwr`` and in the clock controller resolve their values. Their
       setup paths keep the ``clk_noc`` port delays, which bounds the wire
       into the first synchronizer stage and out of the last NoC register so
       that neither takes the settle time. ``perf_level`` is held stable
       before ``perf_req`` changes.
   * - false path from ``rst_noc_n`` and ``aresetn``, and recovery and
       removal checks off (``syn/sta.tcl`` only)
     - Resets have no buffer tree before placement. Reset timing is left to
       layout.

Clocks are ideal before placement, and no wire load or parasitics are
applied, since the ASAP7 libraries carry no wire-load model and the flow uses
none before placement. Only setup is checked.

A unit laid out on its own by ``make pnr`` has no ``clk_noc`` port. The SDC
then creates ``clk_noc`` on ``clk_i`` and the tile clock ``aclk`` on
``aclk_i``, each only where the port exists:

==============  ===============  ================================================================
unit            clocks           ports timed against each
==============  ===============  ================================================================
``ppn_ni``      ``clk_noc``,     ``aresetn_i``, ``axi_req_i``, ``axi_rsp_o`` and ``irq_o``
                ``aclk``         against ``aclk``, every other port against ``clk_noc``
``ppn_ni_axi``  ``aclk``         every port, the ports that face the clock-crossing FIFOs
                                 (``noc_up_i``, ``be_room_i``, ``idle_o`` and the ``wbeat``,
                                 ``rcmd``, ``b`` and ``r`` handshakes) included
other units     ``clk_noc``      every port, ``rst_ni`` included
==============  ===============  ================================================================

A unit with neither ``clk_i`` nor ``aclk_i`` stops ``read_sdc`` with an
error, because a clock created on a missing port is virtual and times
nothing inside the unit.

The budgets are the block's: a maximum delay of 900 ps and a minimum delay of
0 ps on every input and output, with the input delays measured from a
register of the unit.
Inside a tile these ports face other units, so the budget is an assumption
about the neighbour rather than the tile's real timing. A port that
is registered on both sides needs less than 900 ps of wire, and a path that
passes through two units without a register is only checked whole by
``make synth``. The exceptions are the same as for the block:
``clk_noc`` and ``aclk`` are asynchronous in a unit that has both, and the
hold checks are removed on the handshake ports of ``ppn_pwr`` (``qacceptn_i``,
``qdeny_i``, ``qactive_i``, ``perf_ack_i``, ``qreqn_o``, ``perf_req_o`` and
``perf_level_o``) for the reason given in the table above. Reset is timed in
layout, with recovery and removal checks on.

A clock-crossing FIFO laid out on its own (see Clock-crossing FIFOs under
Layout) has a clock on each side. The SDC creates ``wclk`` on ``wclk_i`` and
``rclk`` on ``rclk_i``, both with a period of 3000 ps, and times ``wrst_ni``,
``wvalid_i``, ``wdata_i`` and ``wready_o`` against ``wclk`` and ``rrst_ni``,
``rready_i``, ``rvalid_o`` and ``rdata_o`` against ``rclk``, with the budgets
above. The two clocks are not put in asynchronous groups. Every path between
them is bounded instead:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - exception
     - reason
   * - ``set_max_delay -ignore_clock_latency`` of one period of the
       receiving clock and ``set_false_path -hold``, from ``wclk`` to
       ``rclk`` and from ``rclk`` to ``wclk``
     - A Gray pointer moves by one bit per clock of its side. Each bit must
       reach the first stage of its synchronizer within one period of the
       receiving clock, so that the bits of two successive pointer values
       never arrive in the wrong order and the synchronizer samples at most
       one changing bit. The other paths between the clocks enter a
       synchronizer as well (the read side's up flag, and each reset into
       the other side's ``ppn_rst_level``), or carry the stored word to
       ``rdata_o``, which is written one write clock before the pointer that
       publishes it. The clock latency is left out and hold is not checked,
       which is ``-datapath_only`` in other tools. OpenSTA has no
       ``-datapath_only`` option, so the SDC uses its equivalent.

The exception applies only to these layout units. In ``ppn_top`` and
``ppn_ni`` the asynchronous clock groups still cut the crossings, so
``make synth`` does not bound them.


Results
-------

The figures below were measured by ``make synth`` on the tree of commit
91fc15b, whose RTL is that of this tree.

=================================================  ===========================================
figure                                             value
=================================================  ===========================================
cells, macros included                             2,759,855
area, macros included                              544,359.6 um2
macros                                             96: 48 ``fakeram7_2048x39``,
                                                   16 ``fakeram_256x64``,
                                                   32 ``fakeregfile_128x64``
worst setup slack, ``clk_noc``                     +440.5 ps (``apb_req.psel`` to ``apb_rsp.pslverr``)
worst setup slack, every ``aclk_t``                +731.2 ps (``axi_req[t].aw.addr`` to
                                                   ``axi_rsp[t].aw_ready``)
worst register-to-register slack                   +898.5 ps (``clk_noc``)
endpoints with negative slack                      none
run time (wall clock)                              36 min Yosys, 8 min OpenSTA, 44 min in all
peak memory                                        10.5 GiB, in OpenSTA (Yosys 2.8 GiB)
=================================================  ===========================================

The macro count is the one the architecture gives for sixteen tiles.
Register-to-register paths include those that start or end at a macro, since
OpenSTA counts the macros as registers.

The flow keeps a module whole in the netlist when it is larger than its size
threshold and flattens the smaller ones into their parent. ``make synth``
prints the cells and area of every layout unit that it keeps, summed over its
submodules. The figures of one instance vary between tiles because units take
``TileId`` and the manager tiles carry more logic. The scheduler, guardian,
monitor, agreement agent and agreement manager are flattened into the tile or
the top, apart from their larger submodules, so their figures are those of
Cells and area per unit below.

====================  =========  ===================  ===================  ==========================
unit                  instances  cells, one instance  area, one (um2)      cells, all instances
====================  =========  ===================  ===================  ==========================
``ppn_router``        16         29,090 to 29,640     3,833 to 3,879       467,736
``ppn_ni``            16         100,959 to 102,294   14,509 to 14,756     1,619,329
``ppn_time``          16         1,398 to 3,373       195 to 438           51,993
``ppn_pwr``           16         443                  60                   7,088
``ppn_diag``          1          91,680               11,554               91,680
``ppn_recover``       1          3,634                471                  3,634
``ppn_regs``          1          53,980               7,311                53,980
====================  =========  ===================  ===================  ==========================

The sixteen NIs hold 59% of the cells.

Worst paths
-----------

Every path meets 3.0 ns before placement, with ideal wires and unbuffered
nets. The least margins are on paths that cross the port budgets or several
units in one cycle. These are where registers are wanted before layout adds
wire delay. A path is given once for all its copies in the tiles and bits.

==========  ==========  ======================================  ===============================================
slack       kind        from                                    to
==========  ==========  ======================================  ===============================================
+440.5 ps   in to out   ``apb_req.psel``                        ``apb_rsp.pslverr``, 18 cells
+730.7 ps   reg to out  ``u_regs/u_commit/view_tick_q``         ``apb_rsp.prdata``, 29 cells
+731.2 ps   in to out   ``axi_req[t].aw.addr``                  ``axi_rsp[t].aw_ready``, 8 cells
+868.8 ps   in to reg   ``apb_req.psel``                        ``u_regs/u_mgr/fault_count_q``, 30 cells
+898.5 ps   reg to reg  ``u_time/running_q``                    ``decision_slot_q`` of ``u_sched``, 46 cells
+1141.2 ps  reg to reg  ``stage_q`` of a router input           ``out_flit_o`` of a router output, 44 cells
==========  ==========  ======================================  ===============================================

A write of ``COMMIT_AT_CYCLE`` is refused unless the written cycle is at least
two cycles ahead. ``PWDATA`` and ``PSTRB`` are stable from the setup phase,
so ``ppn_regs_commit`` checks that margin in the setup phase and registers
it. The margin is taken against the cycle that the time view will show on
the next tick, which is the access tick, and kept in ``margin_ok_q``, with
``behind_q`` for the carry into the upper bits of the target. The strobe
check and the resource id check of FENCE_SET and FENCE_CLEAR are kept in
``strobe_bad_q`` and ``fence_id_bad_q`` of ``ppn_regs``, as the address
decode is. Only these flags, qualified by ``PENABLE``, reach ``PSLVERR`` and
the write enables, so no check of ``PWDATA`` lies on a path to ``PSLVERR``
or to a write enable in the access cycle. The worst paths from ``PSEL`` run
through the access qualification of ``ppn_regs`` and ``ppn_regs_commit``.

``AWREADY`` depends on the write address in the same cycle: ``ppn_ni_axi``
decodes ``AWADDR``, ``AWLEN``, ``AWSIZE`` and ``AWBURST`` to hold back BE
writes (``aw_is_be``). AXI allows it, and the path keeps 731 ps.

Each fire of the TX walker is registered in ``ppn_sched`` as the injection
command (``inj_cmd_q``, with ``decision_slot_q``, ``power_valid_q``,
``power_op_q`` and ``power_level_q``). Without these registers one cycle would
run from ``time_o.running`` through the schedule controller, the TX walker,
the injector and its TX buffer request, which takes priority over the command
executor, into the BE send queue. ``ppn_sched_tx`` hands every fire over one
tick before its instant, so each message starts on its instant. An entry at
instant 0 of a new cycle is decided on the tick before the boundary, from the
time base's next tick (``time_next_o`` of ``ppn_time``) and the controller's
status one tick ahead, and held in ``zero_fire_q``. The stop status, which
enables the injector, is loaded a tick ahead into ``tt_stopped_q`` of
``ppn_sched_ctl`` for the same reason. The paths from the time base end in
these registers, and the injector, the TX buffer, the executor and the BE
send queue start from them.

Layout
------

``make pnr UNIT=<module>`` runs the OpenROAD flow on one unit, from Yosys to
the final report, with ``syn/pnr_config.mk`` as the design configuration and
``syn/constraints.sdc`` as the SDC. The unit is named by the make variable,
and its sources are ``rtl/ppn_common.f`` and the file list that holds the
unit's source file, so a submodule can be laid out as well. The run prints
one line of results and fails when the unit does not pass.

::

   make pnr UNIT=ppn_router BUILD=/tmp/run   # flow in /tmp/run/pnr
   make pnr UNIT=ppn_mon PNR_TARGET=synth    # Yosys only, for the cell count
   make pnr-summary                          # one line per unit already run
   make pnr-summary PNR_UNITS="ppn_time ppn_pwr"

Each unit takes from a few minutes to over an hour and several gigabytes of
memory, so ``make pnr`` is not part of the per-landing CI. The flow runs on
two threads unless ``NUM_CORES`` is set. The script sets ``TMPDIR`` to
``/tmp`` because ABC hangs under a long ``TMPDIR`` when ``TERM`` is unset.

The configuration differs from the one of ``make synth`` in a few settings.
Synthesis is flat and maps to the RVT cells of the slow corner, and every
later step reads the RVT libraries of both corners (``CORNERS = WC BC``): the
slow corner at 0.63 V and 100 C and the fast corner at 0.77 V and 25 C. The
fake macros' Liberty files, which have one corner, are added to both. The RAM
wrappers take the macro branches (``PPN_ASAP7_MACROS``), the macros are placed
by the flow with a halo of 2 um, and their GDS is allowed to be empty. The
placement density is 0.60, and the die is sized by one of four rules:

- A unit whose port bits need more edge than its cell area gives has a
  square die with about 0.4 um of edge per port bit. Its pins are on M4 at
  the left and right edges and on M5 at the top and bottom, the platform's
  defaults. A denser edge leaves the detailed router too little room near the
  pins.
- The four units with the most port bits (``ppn_ni_eject``,
  ``ppn_regs_commit``, ``ppn_diag_intake`` and ``ppn_diag_eval``) place their
  pins on two layers per edge, M4 and M6 at the left and right and M5 and M7
  at the top and bottom, with about 0.2 um of edge per port bit (0.14 um for
  ``ppn_regs_commit``). Each layer then holds its pins as densely as under
  the rule above, on a die of half the side. The rule above would give them
  dies of 156 to 332 um, and the detailed router's memory grows with the die,
  past 12 GB for ``ppn_regs_commit`` at 314 um. The power grid
  has its supply pins on M6 at the left and right edges, and the pin placer
  leaves them clear. ``ppn_ni_eject`` has an 80 um die, which its cell area
  needs for 40% utilization.
- The schedule and guard RAMs (``fakeram7_2048x39``) are 166.6 um tall, so
  ``ppn_guard`` has a die of 90 x 200 um and ``ppn_sched`` one of
  110 x 200 um. The TX buffer RAM (``fakeram_256x64``) is 42 um tall, and
  with its halo it does not fit the 43 um core that 40% utilization gives
  ``ppn_ni_txbuf``, so that unit has a die of 44 x 54 um.
- Every other unit has a core sized for 40% utilization.

=====================  =========  ===============  =====================
unit                   port bits  die (um)         pin layers
=====================  =========  ===============  =====================
``ppn_time``           502        56 x 56          M4, M5
``ppn_agree_agent``    1,207      124 x 124        M4, M5
``ppn_agree_mgr``      1,260      130 x 130        M4, M5
``ppn_recover``        929        96 x 96          M4, M5
``ppn_mon``            1,385      142 x 142        M4, M5
``ppn_guard``          459        90 x 200         M4, M5
``ppn_sched``          772        110 x 200        M4, M5
``ppn_ni_axi``         410        42 x 42          M4, M5
``ppn_ni_exec``        923        96 x 96          M4, M5
``ppn_ni_inject``      1,489      154 x 154        M4, M5
``ppn_ni_eject``       1,503      80 x 80          M4 and M6, M5 and M7
``ppn_regs_mgr``       1,006      104 x 104        M4, M5
``ppn_regs_commit``    3,062      110 x 110        M4 and M6, M5 and M7
``ppn_regs_scrub``     208        24 x 24          M4, M5
``ppn_diag_intake``    2,134      110 x 110        M4 and M6, M5 and M7
``ppn_diag_eval``      3,234      166 x 166        M4 and M6, M5 and M7
=====================  =========  ===============  =====================

The port bits of the layout units are counted on their RTL as elaborated by
``read_slang``. Every other layout unit has a core for 40% utilization.

Hold repair after clock-tree synthesis and after global routing works on
estimated wires, and the routed parasitics can take a few picoseconds more
from a short path, so the configuration sets ``HOLD_SLACK_MARGIN`` to 20 ps
and both repairs aim above zero. The final check is made at zero slack.
``ppn_ni_txbuf`` repairs to zero. The data and address pins of its RAM have
a hold time of 50 ps, and with the margin the repair after clock-tree
synthesis pads every one of them and reaches the resizer's buffer limit,
which stops the flow.

The stock flow repairs hold for the last time after global routing, and a
RAM's clock branch can still come out late after detailed routing (see the
guard RAM below). ``syn/pnr_route_hold.tcl`` therefore runs after detailed
routing as the flow's ``POST_DETAIL_ROUTE_TCL``. It extracts the routed
design with OpenRCX and the platform's rules, as the final report does, and
reads the parasitics into OpenSTA. ``repair_timing -hold`` then repairs every
endpoint whose hold slack is below 5 ps at either corner. The nets it changes
are timed on global-route estimates until they are routed, which is the
reason for the margin. When the repair adds or resizes a cell, the new cells
are legalized, every net of a new, moved or resized cell loses its wires, and
the detailed router runs again to route those nets. A unit whose routed hold
slack is at least 5 ps at both corners gets no new cell, and its layout is
left as routed. Layouts on trees before db81536 were made with a target of
2 ps.

A unit passes when all of the following hold in the flow's reports:

- every signal net with two or more pins has routing (``unrouted 0``),
- the detailed router reports no DRC violation,
- the worst setup slack and the worst hold slack are at least 0 ps at WC and
  at BC, measured in the final report after extraction with propagated
  clocks,
- every input and output port has a constrained setup path (``untimed 0``).

The flow reports its worst slack over both corners, so ``syn/pnr_final.tcl``
runs after the final report and writes the worst setup and hold path of each
corner, the ports without a constrained path and the number of unrouted
nets to ``6_ppn_layout.rpt``. A port counts as untimed when its setup slack
in OpenSTA is infinite, which is the case for a port timed against a clock
that reaches nothing at the other end of its paths. A port whose hold slack
is infinite is listed as hold-free, and the handshake ports of ``ppn_pwr``
are the only ports with a hold false path. A port that connects to no cell,
or only to a tie cell, carries no path and is listed as unused (in
``ppn_ni_axi``, bit 64 of ``r_beat_i``). ``make pnr-summary`` prints the
three counts as ``untimed``, ``hold_free`` and ``unused``. The worst
path is taken over all path groups, the asynchronous group of the recovery
and removal checks included. ``syn/pnr_summary.py`` reads that report, the
router's DRC count and the final cell count and area. A report or a figure
that is missing fails the unit. A failing path is printed with its start and
end points. The clock and port budgets are the specification's and are never
changed to make a unit pass. A path that fails is fixed in the RTL or by
the flow's own repair steps.

After clock-tree synthesis the clocks are propagated, so a capture flop sees
the insertion delay of the tree. An input's peer is a register of a
neighbouring unit on the same balanced tree, and its data cannot change
before that insertion delay plus its own clock-to-output time. Measured from
the ideal edge, a minimum input delay of 0 ps would let the data change a
whole insertion delay earlier than any register can launch it, and hold
repair would pad every input path by that much. In ``ppn_guard``, for
example, ``router_flit_o`` registers ``ni_flit_i`` and ``u_walk.cfg_q``
registers ``cfg_req_i`` through a single gate, and padding those paths by the
insertion delay takes the hold repair past its buffer limit.

The SDC therefore measures every input delay, minimum and maximum, from the
clock pin of one of the unit's own registers on the same clock, the first by
name with macros left out. A hold check on an input path then covers the skew
between that leaf and the capture leaf, and the peer's clock-to-output time,
taken as zero, is its margin. OpenSTA keeps one reference pin per port and
clock, so the maximum input delay moves with the minimum, which makes setup
on an input path tighter by the insertion delay. Output delays stay on the
ideal edge, because a reference pin there would loosen setup by the same
amount. The clock period and the port budgets are unchanged, and before
clock-tree synthesis the reference pin sees the ideal edge, so the reference
pin changes nothing in ``make synth``.

The guard RAM is a clock sink of its own, and clock-tree synthesis balances
it to the register tree with delay buffers on its own branch, against
register latencies estimated from placement. It adds no latency at the
register leaves, but routing can make the register tree faster than that
estimate while the delay buffers keep their delay. After routing the RAM is
then clocked late, and the hold repair after detailed routing pads its data
inputs (see Layout results).

A unit over about 40,000 cells is laid out at its submodules, with
``UNIT`` naming each.

=============================================================  =============================================
file under ``$(BUILD)/pnr``                                    contents
=============================================================  =============================================
``<unit>.log``                                                 output of the flow
``logs/asap7/<unit>/base/``                                    logs and metrics (JSON) of every step
``reports/asap7/<unit>/base/synth_stat.txt``                   Yosys cell statistics
``reports/asap7/<unit>/base/6_ppn_layout.rpt``                 slack per corner, unrouted nets, pointer skew
``reports/asap7/<unit>/base/5_route_drc.rpt``                  router DRC violations
``reports/asap7/<unit>/base/6_finish.rpt``                     the flow's final timing report
``results/asap7/<unit>/base/6_final.v``, ``6_final.gds``       layout netlist and GDS
=============================================================  =============================================

Clock-crossing FIFOs
~~~~~~~~~~~~~~~~~~~~

``ppn_ni`` crosses between ``clk_noc`` and its tile clock through four
instances of ``ppn_afifo``, which takes its payload as a type parameter. Each
instance is laid out through a wrapper in ``syn/afifo`` that fixes the
payload type and takes ``afifo_depth`` of the default configuration, 16
words with 5-bit pointers. The wrappers are flow files, not RTL.
``syn/pnr_config.mk`` reads a wrapper with the file list of ``ppn_ni`` when
``UNIT`` names it, and the SDC times it as described under Constraints.

===================  ================  ==================  ====  ===========  ===========
layout unit          instance          payload             bits  write side   read side
===================  ================  ==================  ====  ===========  ===========
``ppn_afifo_wbeat``  ``u_wbeat_fifo``  ``ppn_ni_wbeat_t``  79    ``aclk``     ``clk_noc``
``ppn_afifo_rcmd``   ``u_rcmd_fifo``   ``ppn_ni_rcmd_t``   23    ``aclk``     ``clk_noc``
``ppn_afifo_b``      ``u_b_fifo``      ``logic [1:0]``     2     ``clk_noc``  ``aclk``
``ppn_afifo_r``      ``u_r_fifo``      ``ppn_ni_rbeat_t``  67    ``clk_noc``  ``aclk``
===================  ================  ==================  ====  ===========  ===========

Each unit holds the FIFO's storage, its two Gray-pointer synchronizers of
three stages, the synchronizer of the read side's up flag, a reset
synchronizer for each side's own reset and a ``ppn_rst_level`` for each
side's view of the other side's reset. The other crossings of ``ppn_ni`` are
three single-bit ``ppn_sync`` instances (``u_be_room_sync``, ``u_irq_sync``,
``u_idle_sync``) and two ``ppn_rst_level`` instances (``u_noc_up``,
``u_tile_up``), which are not laid out.

After the slack, ``syn/pnr_final.tcl`` writes the skew between the bits of
each Gray pointer at each corner, on the same extracted design. It takes
every synchronizer whose instance name ends in ``_wptr_sync`` or
``_rptr_sync``, and in it the flip-flops whose data is launched by the other
clock, which form the first stage. The skew is the latest late arrival at
their data pins minus the earliest early arrival, over the bits of the
pointer. Arrivals are measured from the ideal edge of the launching clock and
include its clock tree. The crossing exceptions leave the clock latency out,
so the script removes them before it measures, once the slack has been
written. ``syn/pnr_summary.py`` prints the worst skew of a unit as ``skew``
and fails a FIFO unit whose report lacks either synchronizer at either
corner. The skew of the receiving clock between the first-stage flip-flops
is not part of the figure.

The skew of each FIFO unit, the worst of its two pointers at the two
corners, is given with its layout in the README (Parapet-NoC, section
Measured results), against the 3,000 ps between two steps of a pointer. The
four layouts took 6 to 43 minutes on two threads, with 2 to 3 GB.

Netlist checks
--------------

``make netlist-check`` simulates the netlist of each unit in Icarus with the
platform's Verilog models of the RVT cells (``empty.v`` for the physical
cells). It takes the layout netlist ``6_final.v`` of a unit that has one, and
otherwise the synthesis netlist, and prints which. ``UNIT`` selects one unit.
Every flip-flop and memory word starts at X, as the cell models leave them.

The testbench is generated from the netlist's ports. Every input other than
the clocks is held at 0, and the resets are held low for 10 cycles of
``clk_i``. ``aclk_i`` of ``ppn_ni`` runs at a different period. After the
release, the control outputs listed in ``syn/netlist_check/controls.txt`` are
checked at every falling edge of ``clk_i`` for 64 cycles, and a bit that is X
or Z in any of them fails the unit. A struct port is checked at its control
fields (a valid, ready, acknowledge or error bit), and the positions of the
fields are printed by a Verilator build of ``ppn_pkg`` and ``ppn_diag_pkg``,
not written by hand. A port of a unit with several copies of a struct is
checked in every copy.

=====================  ==================================================================
unit                   control outputs checked
=====================  ==================================================================
``ppn_router``         ``in_credit_o``, ``out_flit_o.valid``, ``collision_o``,
                       ``be_drops_o``, ``route_error_o``, ``be_discards_o``
``ppn_ni``             AXI ``aw_ready``, ``w_ready``, ``b_valid``, ``ar_ready``,
                       ``r_valid``, ``irq_o``, flit and message valids, ``in_credit_o``,
                       ``cfg_rsp_o.ack`` and ``err``, ``events_o``, ``be_drop_o``,
                       ``be_reject_o``, ``tile_idle_o``
``ppn_sched``          the branch, grant, response, injection and power valids, the
                       bank and mode state, ``active_o``, ``waiting_o``, the error
                       flags, ``cfg_rsp_o.ack`` and ``err``
``ppn_guard``          ``ni_credit_o``, ``router_flit_o.valid``, ``cfg_rsp_o.ack`` and
                       ``err``, ``cut_off_o``, ``violation_o``, the ECC flags
``ppn_time``           ``sync_cmd_o.valid``, ``time_o.running`` and ``boundary``,
                       ``time_valid_o``, ``fail_silent_o``, ``sync_mismatch_o``
``ppn_mon``            ``rx_req_o``, ``rx_class_o``, ``timed_ok_o``,
                       ``report_local_o.valid``, ``fail_o``, ``overrun_o``
``ppn_agree_agent``    every output
``ppn_pwr``            ``qreqn_o``, ``perf_req_o``, ``quiescent_o``, ``deny_o``,
                       ``timeout_o``, ``state_o``
``ppn_diag``           the valids of ``named_o``, ``group_o`` and ``report_events_o``,
                       ``charged_o``, ``charged_valid_o``, ``records_o``
``ppn_recover``        ``fence_o``, ``log_o.valid``, ``fenced_o``, ``ambiguous_o``,
                       ``refused_o``, the valids of ``named_o`` and ``group_o``
``ppn_agree_mgr``      ``local_a_o.valid``, ``local_b_o.valid``, ``context_o``
``ppn_regs``           ``apb_rsp_o.pready`` and ``pslverr``, ``irq_o``,
                       ``cfg_req_o.valid`` and ``write``, the strobes of ``ctl_o``,
                       ``pwr_timeout_o``, ``mgr_cfg_o.fence_set`` and ``fence_clear``
``ppn_top``            ``apb_rsp.pready`` and ``pslverr``, ``irq_noc``, the AXI
                       ``aw_ready``, ``w_ready``, ``b_valid``, ``ar_ready`` and
                       ``r_valid`` of every tile, ``irq_tile``, ``qreqn``, ``perf_req``
=====================  ==================================================================

The layout units of ``ppn_ni``, ``ppn_diag`` and ``ppn_regs`` (see Cells and
area per unit) are checked in the same way and are part of the default list.

========================  ===============================================================
layout unit               control outputs checked
========================  ===============================================================
``ppn_ni_axi``            AXI ``aw_ready``, ``w_ready``, ``b_valid``, ``ar_ready``,
                          ``r_valid``, ``wbeat_valid_o``, ``rcmd_valid_o``,
                          ``b_ready_o``, ``r_ready_o``, ``idle_o``
``ppn_ni_txbuf``          ``exec_gnt_o``, ``published_o``
``ppn_ni_rxbuf``          ``status_copy_o``
``ppn_ni_beq``            ``free_o``, ``packets_o``
``ppn_ni_exec``           the AXI beat valids and readies, the TX, RX and queue
                          strobes, ``events_o``, ``irq_o``, ``be_room_o``
``ppn_ni_inject``         ``ram_req_o``, ``be_pop_o``, ``out_flit_o.valid``
``ppn_ni_eject``          ``in_credit_o``, the RX write and publish strobes, the valids
                          of the five message outputs, the queue strobes, ``be_drop_o``,
                          ``be_reject_o``
``ppn_diag_intake``       ``push_a_o``, ``push_b_o``, ``good_o``, ``stopped_o``,
                          ``events_o.valid``, ``records_o``
``ppn_diag_queue``        ``free_o``, ``snap_o``, ``lane_valid_o``
``ppn_diag_charge``       ``charge_o``
``ppn_diag_counters``     ``source_any_o``
``ppn_diag_eval``         ``ready_o``, the valids of ``named_o`` and ``group_o``,
                          ``charged_o``, ``charged_valid_o``
``ppn_regs_mgr``          ``mgr_cfg_o.fence_set`` and ``fence_clear``
``ppn_regs_counters``     every per-tile flag and every event pulse
``ppn_regs_fault_log``    ``count_o``, ``dropped_o``, ``lost_o``
``ppn_regs_commit``       ``commit_accept_o``, ``commit_done_o``, the strobes of
                          ``ctl_o``, the start, run, bank and pending flags
``ppn_regs_scrub``        ``issue_o``, ``req_o.valid`` and ``write``, ``busy_o``,
                          ``fatal_o``
``ppn_regs_route_check``  ``valid_o``, ``ok_o``
``ppn_afifo_wbeat``,      ``wready_o``, ``rvalid_o``
``ppn_afifo_rcmd``,
``ppn_afifo_b``,
``ppn_afifo_r``
========================  ===============================================================

``ppn_ni_axi`` has only the tile clock and reset, so ``aclk_i`` takes the
place of ``clk_i`` and ``aresetn_i`` that of ``rst_ni``. A clock-crossing
FIFO has ``wclk_i`` at the period of ``clk_i`` and ``rclk_i`` at the period
of ``aclk_i``, and ``wrst_ni`` and ``rrst_ni`` are released together.

``ppn_top`` is checked with ``UNIT=ppn_top``. It takes the netlist of
``make synth`` (``NETLIST_TOP``, by default in the build folder), drives
``clk_noc`` and every bit of ``aclk``, and holds ``rst_noc_n`` and every bit
of ``aresetn`` low for the same 10 cycles.

Icarus cannot parse the edge-sensitive paths in the specify blocks of the
platform's models of ``fakeram7_2048x39`` and ``fakeram_256x64``, so the check
reads copies of them with the specify blocks removed, written to the build
folder on every run. ``fakeregfile_128x64`` is the testbench stand-in of
``syn/macro_check``. The check of the check: a copy of the ``ppn_pwr``
synthesis netlist with the reset and set pins of every flip-flop tied
inactive fails, with ``qreqn_o``, ``perf_req_o``, ``quiescent_o`` and
``state_o`` left X. The same copy of ``ppn_ni_axi`` fails with
``b_valid``, ``r_valid``, ``b_ready_o``, ``r_ready_o`` and ``idle_o`` left X.

The results of the check, per unit and with the tree of each netlist, are
in the README (Parapet-NoC, section Measured results). As further deliberate
test bugs, a copy of the ``ppn_afifo_b`` layout netlist with every reset pin
tied inactive fails with both ``wready_o`` and ``rvalid_o`` left X, and
copies of the ``ppn_pwr`` and ``ppn_router`` synthesis netlists with the
reset and set pins tied inactive, checked by ``syn/netlist_check/check.py``
with ``--netlist``, fail with four of six and eight of ten fields left X.
None of the copies is part of the project. ``ppn_top`` has no result,
because the Icarus compiler passes 23 GB on its netlist (README, Known
issues).

Top-level test on netlists
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make netlist-test`` builds the top-level testbench of ``make tb-build`` in
Verilator with chosen units taken from synthesis netlists and the rest from
RTL, and runs one test (``NETLIST_TEST``, ``cold_start`` by default, or
``tt_latency``) with the seed of ``SEED``. It passes when the test prints its
PASS line, exactly as on RTL. The combinational cells are the platform's
Verilog models of the RVT cells, whose UDP tables Verilator reads. The
flip-flops are modelled in ``syn/netlist_sim/asap7_seq.v`` (see below).
Every register starts at a random value (``--x-initial unique``,
``+verilator+rand+reset+2``), and an X produced by a cell is also given a
random value (``--x-assign unique``).

::

   make pnr UNIT=ppn_pwr PNR_TARGET=synth
   make netlist-test NETLIST_UNITS="ppn_pwr ppn_agree_agent" JOBS=2

``NETLIST_UNITS`` names units whose netlist from ``make pnr`` is used. By
default it names every unit that is laid out whole except ``ppn_mon``, and
the eighteen layout units of ``ppn_ni``, ``ppn_diag`` and ``ppn_regs`` in
place of those three, so the netlists of all 26 must be in the build folder.
A unit netlist is synthesized with the RTL defaults of ``TileId``,
``RouterId`` and ``CollectReports``, so it replaces the unit in tile 0 only,
which is the time master and not a manager attachment. A layout unit that
has none of these parameters (``ppn_ni_axi``, ``ppn_ni_txbuf``,
``ppn_ni_rxbuf``, ``ppn_ni_beq``) is given those of the module that
instantiates it, which passes them down, so it too is replaced in tile 0
only. The manager's units have one instance each and are replaced outright.
``NETLIST_CHOICES`` adds choices of the form
``unit=netlist[:module][@TileId=5,...]``, which take a named module of any
netlist, such as a module kept in the hierarchical netlist of ``make synth``,
for the instances with those parameters. The build prints every choice and
writes them to ``netlists.txt`` in its folder.

Each chosen unit is compiled as a generated module of its own name
(``syn/netlist_sim/mix.py``). The module holds the RTL body of the unit, with
its outputs renamed, and an instance of the netlist. Where the instance's
parameters match the netlist, the unit's outputs are driven by the netlist and
the RTL body runs alongside with its outputs unconnected. Elsewhere they are
driven by the RTL. The RTL body is kept because the testbench reads and
writes paths inside the units (the schedule and window RAMs of the power
tests), which must resolve. Note that in a replaced instance these paths
reach the RTL body, not the netlist, and so do the unit's own assertions. A
test that writes memory through such a path is not meaningful on a netlist
unit. ``cold_start`` and ``tt_latency`` use none of them. An unpacked array
port is flattened by ``read_slang`` with element 0 in the top bits, and the
module repacks it. The width of every netlist port is checked against the RTL
port at the start of the simulation.

The platform's Verilog model of a single-port fake RAM ORs a write into the
old word, so the test reads behavioural models of ``fakeram7_2048x39`` and
``fakeram_256x64`` from ``syn/netlist_sim``. A write stores the word and
returns the old one, and ``rd_out`` is random after a clock without
``ce_in``. ``fakeregfile_128x64`` is the stand-in of ``syn/macro_check``.

The platform's flip-flop models clock their UDPs through the delayed signals
of ``$setuphold``, which lets Verilator update one register before the next
has sampled it, and the next register then takes the new value a cycle
early. ``asap7_seq.v``
therefore models the two flip-flops that synthesis uses
(``DFFASRHQNx1_ASAP7_75t_R`` and ``DFFHQx4_ASAP7_75t_R``) with plain edge
processes, and a cell without a model there fails the build. As in the
platform's table, an asserted ``SETN`` wins over ``RESETN``. Both models were
compared by hand in Icarus against the platform's models over 4,000 clock
cycles of random data with both asynchronous pins toggled at random, and
every sampled output was equal.

The results below were measured on the RTL of commit bc599c6 with the
netlist test of commit f73da47, seed 1, with the netlists of ``make pnr
UNIT=<unit> PNR_TARGET=synth`` from the same RTL, JOBS=2, on a shared
machine. Every instance not listed is RTL.

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - instances from netlists
     - result
     - notes
   * - tile 0: ``u_pwr``, ``u_agent``, ``u_time``, ``u_guard``,
       ``u_sched``, ``u_router``, and in ``u_ni`` the layout units
       ``u_axi``, ``u_txbuf``, ``u_rxbuf``, ``u_send_queue``,
       ``u_recv_queue``, ``u_exec``, ``u_inject`` and ``u_eject``;
       manager: ``u_recover``, ``u_mgr``, the six layout units of
       ``u_regs`` and the six instances of the five layout units of
       ``u_diag``
     - PASS
     - ``make netlist-test NETLIST_TEST=tt_latency SEED=1``: build
       1,567 s, run 95 s, 7,131 RX reads checked against the formula,
       0 mismatches, 5,353 BE packets sent and received. ``cold_start``
       passes on the same build (26 s).
   * - the same without the manager's ``u_regs`` and ``u_diag`` units
     - PASS
     - ``cold_start``: build 808 s, run 17 s. ``tt_latency`` on the same
       build: 7,131 RX reads, 0 mismatches, run 78 s.

The first row is the default list of ``NETLIST_UNITS``. A test on the same
build was run by starting the built binary with ``+TEST=<test>``, as
``syn/netlist_sim/run.sh`` does, rather than by a second build. The
Verilator front end needs memory for every instance of a netlist, not for
every module. It peaked at 5.5 GB in the build of the first row and at
2.8 GB in that of the second, and stays resident while the two compiler
jobs, of up to 3.8 GB each, run beside it. The four NI layout units without
``TileId`` take their parameters from their parent so that they replace
tile 0 only, because their netlists in all sixteen tiles take the front end
past 8.6 GB.

As a deliberate test bug, a copy of the ``ppn_router`` netlist was made in
which the inverter that drives data bit 5 of the local output is a buffer,
and it was taken in alone (``NETLIST_UNITS=""``,
``NETLIST_CHOICES="ppn_router=<copy>"``). ``cold_start`` then fails, with the
messages due in tile 0's RX buffers missing at their reads (20 failures
before the error limit). The copy is not part of the project.

``ppn_mon`` has not been through the test, and neither have the whole
``ppn_ni``, ``ppn_diag`` and ``ppn_regs`` netlists, whose logic outside the
layout units (the clock-crossing FIFOs and synchronizers of ``ppn_ni``, the
APB decode and read multiplexer of ``ppn_regs``, the glue of ``ppn_diag``)
stays RTL. Tiles 1 to 15 are RTL, so the ejector that collects reports
(``CollectReports`` at 1, tiles 5 and 10) has not run from a netlist.

The test can also take tile 0 and the manager's two large units whole, which
brings ``ppn_mon``, the crossings and glue of ``ppn_ni``, and the glue of
``ppn_diag`` and ``ppn_regs`` into it:

::

   make pnr UNIT=ppn_diag PNR_TARGET=synth
   make pnr UNIT=ppn_regs PNR_TARGET=synth
   make pnr UNIT=ppn_tile PNR_TARGET=synth
   make netlist-test NETLIST_UNITS="ppn_tile ppn_diag ppn_regs" NETLIST_TEST=tt_latency SEED=1 JOBS=2

``syn/pnr_config.mk`` takes ``ppn_tile`` from the block's file list. Its
netlist has the RTL default of ``TileId``, 0, and replaces tile 0 only, and
every other instance stays RTL. In tile 0 the testbench's paths into the tile
reach the RTL body beside the netlist, among them ``ni_flit``, which the
fault and mode tests watch and force. ``syn/netlist_sim/run.sh`` prints the
peak memory of the largest process of the build.

This build has no result (README, Known issues). Its front end writes
about 370 MB of C++, and at four compiler jobs the build needs several hours.

Cells and area per unit
-----------------------

``make synth`` keeps only some units whole (see Results), so the tables
list the flat synthesis of each unit alone, by ``make pnr UNIT=<unit>
PNR_TARGET=synth``, with the platform's RVT cells of the slow corner. Area
includes the fake macros. The figures were measured on the tree of commit
91fc15b, whose RTL is that of this tree.
Results above gives the units as ``make synth`` keeps them.

===================  =================  ======  ==========  ========================  ==================================================
unit                 function           cells   area (um2)  macros                    make target
===================  =================  ======  ==========  ========================  ==================================================
``ppn_router``       router             25,454  3,449.9                               ``make pnr UNIT=ppn_router PNR_TARGET=synth``
``ppn_ni``           network interface  84,870  12,978.7    1 ``fakeram_256x64``,     ``make pnr UNIT=ppn_ni PNR_TARGET=synth``
                                                            2 ``fakeregfile_128x64``
``ppn_sched``        scheduler          6,604   7,637.1     2 ``fakeram7_2048x39``    ``make pnr UNIT=ppn_sched PNR_TARGET=synth``
``ppn_guard``        guardian           3,629   3,856.3     1 ``fakeram7_2048x39``    ``make pnr UNIT=ppn_guard PNR_TARGET=synth``
``ppn_time``         time base          1,410   194.8                                 ``make pnr UNIT=ppn_time PNR_TARGET=synth``
``ppn_mon``          monitor            15,956  2,150.3                               ``make pnr UNIT=ppn_mon PNR_TARGET=synth``
``ppn_agree_agent``  agreement agent    629     88.8                                  ``make pnr UNIT=ppn_agree_agent PNR_TARGET=synth``
``ppn_pwr``          power controller   498     65.7                                  ``make pnr UNIT=ppn_pwr PNR_TARGET=synth``
``ppn_diag``         diagnosis          87,440  11,130.8                              ``make pnr UNIT=ppn_diag PNR_TARGET=synth``
``ppn_recover``      recovery           3,465   453.0                                 ``make pnr UNIT=ppn_recover PNR_TARGET=synth``
``ppn_agree_mgr``    agreement manager  1,322   117.0                                 ``make pnr UNIT=ppn_agree_mgr PNR_TARGET=synth``
``ppn_regs``         registers          53,065  7,157.5                               ``make pnr UNIT=ppn_regs PNR_TARGET=synth``
===================  =================  ======  ==========  ========================  ==================================================

Each tile holds one of each of the first eight units, and the last four are
the manager's, which the block holds once. ``ppn_ni`` is synthesized with
``CollectReports`` at 0, as in a tile that is not a manager attachment. The
units that take ``TileId`` are synthesized for tile 0. ``ppn_top`` sets
``RecordsW`` of ``ppn_regs`` to 5, and ``make pnr`` synthesizes ``ppn_regs``
and ``ppn_regs_mgr`` with 5 (``VERILOG_TOP_PARAMS`` in
``syn/pnr_config.mk``), so that the netlist has the block's ``records_i``
port. The figures of ``ppn_regs`` are for 5.

Layout units
~~~~~~~~~~~~

A unit past about 40,000 cells is laid out at its submodules, which are
synthesized alone by the same target with ``UNIT`` naming the submodule. The
flow configuration accepts the name because the submodule's source is in the
unit's file list. Every submodule below takes its default parameters in
tile 0, so the standalone netlist is the one the unit instantiates.
``ppn_regs_mgr`` takes the ``RecordsW`` of 5 noted above, and its figures
are for 5. ``ppn_ni_eject`` takes ``CollectReports`` at 1, as in the larger
ejector of a manager attachment (``VERILOG_TOP_PARAMS`` in
``syn/pnr_config.mk``). ``ppn_ni_beq`` is instantiated twice, as the BE send queue and the BE receive
queue, and ``ppn_diag_counters`` twice, for resource ids 0 to 39 and 40 to 79.

========================  ============  =========  ======  ==========  ========================  =======================================================
layout unit               unit          instances  cells   area (um2)  macros                    make target
========================  ============  =========  ======  ==========  ========================  =======================================================
``ppn_ni_axi``            ``ppn_ni``    1          1,803   242.2                                 ``make pnr UNIT=ppn_ni_axi PNR_TARGET=synth``
``ppn_ni_txbuf``          ``ppn_ni``    1          307     738.1       1 ``fakeram_256x64``      ``make pnr UNIT=ppn_ni_txbuf PNR_TARGET=synth``
``ppn_ni_rxbuf``          ``ppn_ni``    1          12,515  2,273.5     2 ``fakeregfile_128x64``  ``make pnr UNIT=ppn_ni_rxbuf PNR_TARGET=synth``
``ppn_ni_beq``            ``ppn_ni``    2          18,821  2,255.6                               ``make pnr UNIT=ppn_ni_beq PNR_TARGET=synth``
``ppn_ni_exec``           ``ppn_ni``    1          10,800  1,471.7                               ``make pnr UNIT=ppn_ni_exec PNR_TARGET=synth``
``ppn_ni_inject``         ``ppn_ni``    1          5,813   666.6                                 ``make pnr UNIT=ppn_ni_inject PNR_TARGET=synth``
``ppn_ni_eject``          ``ppn_ni``    1          16,507  2,341.7                               ``make pnr UNIT=ppn_ni_eject PNR_TARGET=synth``
``ppn_diag_intake``       ``ppn_diag``  1          1,625   168.0                                 ``make pnr UNIT=ppn_diag_intake PNR_TARGET=synth``
``ppn_diag_queue``        ``ppn_diag``  1          12,246  1,638.4                               ``make pnr UNIT=ppn_diag_queue PNR_TARGET=synth``
``ppn_diag_charge``       ``ppn_diag``  1          16,307  2,017.8                               ``make pnr UNIT=ppn_diag_charge PNR_TARGET=synth``
``ppn_diag_counters``     ``ppn_diag``  2          17,951  2,148.3                               ``make pnr UNIT=ppn_diag_counters PNR_TARGET=synth``
``ppn_diag_eval``         ``ppn_diag``  1          23,376  3,123.2                               ``make pnr UNIT=ppn_diag_eval PNR_TARGET=synth``
``ppn_regs_mgr``          ``ppn_regs``  1          13,319  1,809.6                               ``make pnr UNIT=ppn_regs_mgr PNR_TARGET=synth``
``ppn_regs_counters``     ``ppn_regs``  1          26,065  3,656.6                               ``make pnr UNIT=ppn_regs_counters PNR_TARGET=synth``
``ppn_regs_fault_log``    ``ppn_regs``  1          2,570   406.7                                 ``make pnr UNIT=ppn_regs_fault_log PNR_TARGET=synth``
``ppn_regs_commit``       ``ppn_regs``  1          6,364   790.4                                 ``make pnr UNIT=ppn_regs_commit PNR_TARGET=synth``
``ppn_regs_scrub``        ``ppn_regs``  1          736     102.9                                 ``make pnr UNIT=ppn_regs_scrub PNR_TARGET=synth``
``ppn_regs_route_check``  ``ppn_regs``  1          1,215   149.6                                 ``make pnr UNIT=ppn_regs_route_check PNR_TARGET=synth``
========================  ============  =========  ======  ==========  ========================  =======================================================

Every layout unit in the table is under 40,000 cells. The counting of
``ppn_diag`` is divided into three modules for that reason:

=====================  ================================================================
module                 contents
=====================  ================================================================
``ppn_diag_queue``     report queue, selection of four records per tick, lane
                       registers, hand-over of the counts
``ppn_diag_charge``    four instances of ``ppn_path_dec``, the side data that travels
                       with them, fence check, charge registers
``ppn_diag_counters``  counts, candidate counts, classes, per-source vectors and
                       flags of 40 resources, instantiated for ids 0 to 39 and 40 to 79
=====================  ================================================================

The lane outputs of ``ppn_diag_queue`` and every output of ``ppn_diag_charge``
and ``ppn_diag_counters`` come from registers. The queue's ``free_o`` and
``snap_o`` are combinational. ``snap_o`` and the hold decision of
``ppn_diag_eval`` reach the counters only through their clear register,
because a clear in the same tick would carry a path through three layout units
into 2,592 registers. The counters therefore clear one tick after an applied
hand-over, which does not change the ports of ``ppn_diag`` (Diagnosis and
recovery, section Record counting). The glue in ``ppn_diag`` ORs the
per-source flags of the two counter slices.

The layout units do not add up to their unit. Synthesized alone, a
submodule keeps every output and cannot share logic with its neighbours.
The four clock-crossing FIFOs of ``ppn_ni`` are laid out through wrappers
(see Clock-crossing FIFOs under Layout). The rest of the logic in the unit's
own module (the level synchronizers, reset levels and glue of ``ppn_ni``, the
APB decode and read multiplexer of ``ppn_regs``, the glue of ``ppn_diag``) is
in none of the layout units.

Layout results
--------------

The figures of every layout, measured by ``make pnr UNIT=<unit>`` and printed
by ``make pnr-summary``, are given in the README (Parapet-NoC, section
Measured results) with the tree that each was made on. That section also
lists the trees at which a unit elaborates to logic different from this RTL.
Every layout there has every signal net routed and no router violation. The
notes below hold for those layouts.

Every layout but that of ``ppn_ni_beq`` was made with the hold repair after
detailed routing. The layouts of ``ppn_guard``, ``ppn_mon``, ``ppn_ni_exec``,
``ppn_ni_eject``, ``ppn_regs_counters`` and ``ppn_regs_commit`` (tree
db81536) and of the four FIFO units (tree b5c9e9a) were made with its target
of 5 ps, and the others with 2 ps.

In ``ppn_guard`` the paths exposed to the RAM's late clock (see Layout) run
from ``u_walk.cfg_q`` and ``u_walk.wb_data_q`` through one gate into
``wd_in`` of the ``fakeram7_2048x39`` macro, whose hold time is 50 ps. The
port paths of ``router_flit_o``, ``u_walk.cfg_q`` and
``ni_credit_o`` meet hold with the input delays of the Constraints section.

``ppn_ni_txbuf`` has the same cause at its ``fakeram_256x64``, whose hold
time is also 50 ps. The repairs after clock-tree synthesis and global routing
aim at zero, and the global-routing step ends at a worst hold slack of
+0.02 ps on its estimated wires. The extraction of the routed layout gives
-14.8 ps on the chip enable of the RAM, with 74 endpoints below the target
of the repair. The repair adds 84 hold buffers, legalization moves cells by
up to 11.3 um on the 44 x 54 um die, and 340 nets are routed again, with no
router violation left. The worst hold path is the removal check at BC from
``rst_ni`` to ``published_o[0]`` (+2.2 ps).

``ppn_ni_axi`` is timed with every port against ``aclk``, and every connected
port bit has a constrained path. Its worst hold path at BC runs from
``noc_up_i`` to ``cur_doomed_q`` (+17.1 ps). Bit 64 of ``r_beat_i`` connects
to no cell.

The worst setup path of ``ppn_ni_beq`` at WC runs from ``offset_i`` to
``data_o`` (+62.4 ps).

``ppn_diag_intake`` has its 2,134 pins on two layers per edge. The pin
placer puts them in clusters at the middle of each edge, mostly at its
minimum spacing of two tracks, on all four layers. Global routing has no
overflow on any layer (6.1% of the resources used), and the detailed router
ends with no violation after four iterations.

The peak memory of the flow on two threads, which is that of detailed
routing, is given below for the layouts where it was recorded.

=====================  ===========  ======================================
unit                   peak memory  run time
=====================  ===========  ======================================
``ppn_mon``            10.4 GB      69 min
``ppn_router``         8.7 GB       51 min of detailed routing
``ppn_diag_counters``  7.3 GB
``ppn_regs_mgr``       7.2 GB
``ppn_diag_intake``    7.0 GB       15 min
``ppn_ni_beq``         5.9 GB       32 min of detailed routing
``ppn_diag_charge``    5.6 GB
``ppn_diag_queue``     4.5 GB       21 min of detailed routing
``ppn_ni_axi``         2.2 GB
``ppn_time``           2.1 GB       5.9 min
=====================  ===========  ======================================

On the dies with pins on two layers per edge the router's memory follows the
die more than the cells. ``ppn_diag_eval`` has no routed layout. Its
detailed routing passed 13 GB in the first iteration on its 166 um die, and
the README lists it under Known issues.

Known limits
------------

- ``make synth`` takes about 45 minutes and 10.5 GiB.
- The 1R1W macro branch is simulated against a testbench stand-in of
  ``fakeregfile_128x64``, since the platform has no two-port model of it, and
  the single-port branches are simulated without overwrites, since the
  platform's model ORs a write into the old word.
- In ``make synth``, and in ``ppn_ni`` as a whole, the asynchronous clock
  groups cut the Gray-pointer and synchronizer paths. Only the FIFO layout
  units bound them, and their pointer skew is measured on the FIFO alone,
  without the wires to its neighbours in ``ppn_ni`` and without the skew of
  the receiving clock between the first-stage flip-flops.
- The fake macros' Liberty files have one corner (0.7 V, 25 C), which is used
  at every corner.
- High-fanout nets are unbuffered before placement and wires are ideal, so
  the slack above is an estimate ahead of layout.
- No hold, recovery or removal check is made before placement.
- ``ppn_ni``, ``ppn_diag`` and ``ppn_regs`` exceed 40,000 cells and are laid
  out at their submodules, and the clock-crossing FIFOs of ``ppn_ni`` through
  their wrappers. The level synchronizers, reset levels and glue of
  ``ppn_ni``, the APB decode and read multiplexer of ``ppn_regs`` and the glue
  of ``ppn_diag`` are in none of these layouts.
- A submodule is laid out with its default parameters, except ``ppn_ni_eject``,
  which takes ``CollectReports`` at 1 (``VERILOG_TOP_PARAMS`` in
  ``syn/pnr_config.mk``), as in the larger ejector of a manager attachment.
- The port budgets of a unit are assumptions about its neighbours in the
  tile, so a unit that passes alone can still fail in the tile on a path that
  crosses units without a register.
- The worst setup and hold slack of ``make pnr`` include the recovery and
  removal checks of the asynchronous resets.
- The hold repair after detailed routing pads the data inputs of the guard
  RAM, but it leaves the cause, the delay buffers that clock-tree synthesis
  puts on the RAM's clock branch (see Layout results). The CTS option
  ``-delay_buffer_derate 0`` leaves the seven delay buffers in place in the
  installed OpenROAD, and ``-no_insertion_delay`` puts the RAM into the
  register tree at the cost of a larger skew. Neither has been taken through
  ``make pnr``.
- The hold repair after detailed routing times the nets it changes on
  global-route estimates, and its target of 5 ps (2 ps on trees before
  db81536) is the only allowance for the difference to the routed wires.
- The minimum output delay is measured from the ideal edge, while the peer
  captures at the insertion delay of the tree, so the hold check on an output
  path of a laid-out unit is looser than the real one by that delay.
- The input delays of a unit refer to one register leaf of its own tree, and
  the skew between that unit's tree and its neighbour's in the tile is not
  modelled beyond the neighbour's clock-to-output time.
- The synthesized ``ppn_top`` netlist has not been simulated whole.
- ``read_slang`` elaborates a register as undefined when its only assignment
  outside reset sits under a condition that is constant false, and Yosys
  then removes the logic it feeds. ``rr_q`` of ``ppn_sched_ram`` is such a
  register in a build with one walker, where the schedule-bank macros
  disappear. The default build has two walkers. The macro count catches the
  case.
