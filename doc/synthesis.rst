Synthesis and timing
====================

``make synth`` synthesizes the full-size ``ppn_top`` in its default
configuration for the ASAP7 platform of the OpenROAD flow and times the
netlist with OpenSTA at the slow corner. It is the pre-placement check of the
clock target. Layout (``make pnr``) starts from the same configuration and
SDC.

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
the block. The minimum of 0 ps assumes nothing outside the block on a hold
path. Inputs are driven by ``BUFx2_ASAP7_75t_R`` and outputs load 3.898 fF,
the drive and load that the flow gives ABC.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - exception
     - reason
   * - ``set_clock_groups -asynchronous``, with ``clk_noc`` and each
       ``aclk_t`` in a group of its own
     - Every crossing between ``clk_noc`` and a tile clock goes through
       ``ppn_afifo`` or ``ppn_sync``, which is the design rule, and the tile
       clocks never meet.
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

Results
-------

The figures below were measured by ``make synth`` on the RTL of commit
17cc438. That run predates the hold registers of the macro branches and the
timing of the handshake ports described above, in which it still had false
paths. The hold registers add 3,920 register bits to the netlist and a
multiplexer after every macro output, so the cell count and the area of the
tree committed with this document are slightly larger, and its macro output
paths slightly longer, than shown.

=================================================  ===========================================
figure                                             value
=================================================  ===========================================
cells, macros included                             2,556,004
area, macros included                              514,219 um2
macros                                             96: 48 ``fakeram7_2048x39``,
                                                   16 ``fakeram_256x64``,
                                                   32 ``fakeregfile_128x64``
worst setup slack, ``clk_noc``                     +224 ps (``apb_req`` to ``apb_rsp``)
worst setup slack, every ``aclk_t``                +767 ps (``axi_req[t]`` to ``axi_rsp[t]``)
worst register-to-register slack                   +1125 ps (``clk_noc``)
endpoints with negative slack                      none
run time (wall clock, shared machine)              73 min Yosys, 14 min OpenSTA, 87 min in all
=================================================  ===========================================

The macro count is the one the architecture gives for sixteen tiles.
Register-to-register paths include those that start or end at a macro, since
OpenSTA counts the macros as registers. ``check_setup`` found no unclocked
register and no combinational loop. Its 64 unconstrained endpoints were the
first stages of the four handshake synchronizers in each tile's ``ppn_pwr``,
whose inputs were false paths then and are timed now.

Yosys used 58 minutes of processor time, 59% of it in ABC, much of that on
the sixteen copies of the units that take ``TileId``.

Worst paths
-----------

Every path meets 3.0 ns before placement, with ideal wires and unbuffered
nets. The least margins are on paths that cross the port budgets or several
units in one cycle. These are where registers are wanted before layout adds
wire delay. The table is from the run above, which predates the registers on
the first, second, fourth and fifth paths described below, so those rows give
the paths as they were then until ``make synth`` is run again.

==========  ==========  ======================================  ===============================================
slack       kind        from                                    to
==========  ==========  ======================================  ===============================================
+224 ps     in to out   ``apb_req.pwdata``                      ``apb_rsp.pslverr``, 23 cells
+708 ps     in to reg   ``apb_req.pwdata``                      ``u_regs/u_mgr/fault_count_q``, 33 cells
+767 ps     in to out   ``axi_req[t].aw.addr``                  ``axi_rsp[t].aw_ready``
+798 ps     reg to out  ``u_regs/u_commit/view_cycle_q``        ``apb_rsp.pslverr``, 24 cells
+1125 ps    reg to reg  ``u_time/running_q`` and ``cycle_q``    ``u_ni/u_send_queue/mem_q``, 41 cells
+1257 ps    reg to reg  ``walk_mid_q`` of ``ppn_path_dec``      ``path_o``, in ``u_mon`` and ``u_diag``
==========  ==========  ======================================  ===============================================

A write of ``COMMIT_AT_CYCLE`` is refused unless the written cycle is at least
two cycles ahead. ``ppn_regs_commit`` computed that margin by a 32-bit
subtraction of ``PWDATA`` in the access cycle, and the result reached
``PSLVERR`` through ``commit_accept`` and ``access_error``. It also qualified
every register write, which made the worst input-to-register path end in the
fault counters of ``ppn_regs_mgr``.

``PWDATA`` and ``PSTRB`` are stable from the setup phase, so their checks are
now made there and registered, as the address decode already was. The margin
is taken against the cycle that the time view will show on the next tick,
which is the access tick, and kept in ``margin_ok_q`` of ``ppn_regs_commit``,
with ``behind_q`` for the carry into the upper bits of the target. The strobe
check and the resource id check of FENCE_SET and FENCE_CLEAR are kept in
``strobe_bad_q`` and ``fence_id_bad_q`` of ``ppn_regs``. Only these flags,
qualified by ``PENABLE``, reach ``PSLVERR`` and the write enables. The paths
from ``PWDATA`` end in them, and ``view_cycle_q`` no longer reaches
``PSLVERR``.

``AWREADY`` depends on the write address in the same cycle: ``ppn_ni_axi``
decodes ``AWADDR``, ``AWLEN``, ``AWSIZE`` and ``AWBURST`` to hold back BE
writes (``aw_is_be``). AXI allows it, and the path keeps 767 ps.

The worst register-to-register path ran through five units in one cycle,
1.86 ns long: ``time_o.running`` into the schedule controller, its
``cycle_start`` into the TX walker, the walker's ``inj_cmd`` into the
injector, the injector's TX buffer request ``inj_ram_req``, which takes
priority over the command executor (``tx_gnt``), the executor's
``wbeat_pop_ready``, and the BE send queue's abort and write enable.

The injection command is now registered in ``ppn_sched`` (``inj_cmd_q``, with
``decision_slot_q``, ``power_valid_q``, ``power_op_q`` and ``power_level_q``),
and ``ppn_sched_tx`` hands every fire over one tick before its instant, so
each message starts on the same tick as before. An entry at instant 0 of a new
cycle is decided on the tick before the boundary, from the time base's next
tick (``time_next_o`` of ``ppn_time``) and the controller's status one tick
ahead, and held in ``zero_fire_q``. The stop status, which enables the
injector, is loaded a tick ahead into ``tt_stopped_q`` of ``ppn_sched_ctl`` for
the same reason. The path from the time base now ends in these registers, and
the injector, the TX buffer, the executor and the BE send queue start from
them.

Known limits
------------

- ``make synth`` takes about an hour and a half on a shared machine.
- The 1R1W macro branch is simulated against a testbench stand-in of
  ``fakeregfile_128x64``, since the platform has no two-port model of it, and
  the single-port branches are simulated without overwrites, since the
  platform's model ORs a write into the old word.
- The asynchronous clock groups also cut the Gray-pointer and synchronizer
  paths, so the skew between pointer bits is not bounded before layout.
- The fake macros' Liberty files have one corner (0.7 V, 25 C), which is used
  at every corner.
- High-fanout nets are unbuffered before placement and wires are ideal, so
  the slack above is an estimate ahead of layout.
- No hold, recovery or removal check is made before placement.
- ``read_slang`` elaborates a register as undefined when its only assignment
  outside reset sits under a condition that is constant false, and Yosys
  then removes the logic it feeds. ``rr_q`` of ``ppn_sched_ram`` is such a
  register in a build with one walker, where the schedule-bank macros
  disappear. The default build has two walkers. The macro count catches the
  case.
