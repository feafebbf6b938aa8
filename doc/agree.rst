Agreement
=========

Every tile must enter the same mode at every boundary. The manager
(``ppn_agree_mgr``, one in ``ppn_top``) gathers the event levels of the tile
reports and the recovery fault field into an 8-bit context, and latches one
decision per cycle on the first decision slot. The attachments' NIs send it to
every tile twice. The agent in each tile (``ppn_agree_agent``) stages the
copies it receives and tells the scheduler whether the decision may be
applied at the branch instant. The scheduler then evaluates its branch chain
with the decision's context, or stops TT transmission for one cycle and
rejoins through the next decision it hears (Scheduler, section Stop and
rejoin).

Manager
-------

The manager ORs the event bits of every report that diagnosis takes in the
cycle. The OR starts afresh on each boundary tick, so a report taken on the
boundary tick belongs to the new cycle. On the first tick in the cycle on
which attachment A's or B's scheduler fires a TX entry with port 19
(``slot_a_i`` or ``slot_b_i``, counted whether or not that tile's TT is
stopped), the manager latches the decision word (``ppn_decision_t``):

==========  ========  ===========================================================
bits        field     value
==========  ========  ===========================================================
43:0        cycle     ``time_i.cycle`` on the latching tick
46:44       mode      ``net_mode_i`` on the latching tick
55:48       context   OR of the events so far, a report taken on the latching tick
                      included, OR ``fault_field_i`` on that tick
others                zero
==========  ========  ===========================================================

``decision_word_o`` is the latch register. It shows the new word from the
tick after the latch and holds it until the next cycle's latch. An injector
reads word 0 on the tick after its slot fires, so a copy sent on the latching
tick carries the new word, and no path runs from the slots to the injectors.
Later slots in the cycle change nothing, and a cycle without a slot keeps the
previous word. On the latching tick the manager also hands each attachment's
agent its own copy (``local_a_o``, ``local_b_o``), which cannot be lost on the
network.

The time base and ``net_mode_i`` are those of attachment A, or of B once A's
tile or router is fenced or while B runs and A has not started (interface
specification, Late start). The selection is made outside the manager. Because
each attachment always hears its internal copy, its scheduler runs in the
network's mode.

=====================  ===  ==============================  ===========================================
port                   dir  type                            meaning
=====================  ===  ==============================  ===========================================
``clk_i``              in   logic                           NoC clock
``rst_ni``             in   logic                           NoC reset, active low, asynchronous
``time_i``             in   ``ppn_time_t``                  attachment's time base
``net_mode_i``         in   logic [ModeW-1:0]               attachment's scheduler mode
``slot_a_i``           in   logic                           decision slot of attachment A
``slot_b_i``           in   logic                           decision slot of attachment B
``report_valid_i``     in   logic                           a report was taken by diagnosis
``report_events_i``    in   logic [CtxW-1:0]                its event bits
``fault_field_i``      in   logic [CtxW-1:0]                fault field of ``ppn_recover``
``decision_word_o``    out  logic [DataW-1:0]               word 0 of the decision message
``local_a_o``          out  ``ppn_msg_rx_t``                internal copy for attachment A's agent,
                                                            valid on the latching tick
``local_b_o``          out  ``ppn_msg_rx_t``                internal copy for attachment B's agent
``context_o``          out  logic [CtxW-1:0]                latched context, from the tick after the
                                                            latch
=====================  ===  ==============================  ===========================================

Agent
-----

The agent takes a decision copy from the ejector (``decision_rx_i``) or, at an
attachment, from the manager (``decision_local_i``) only while the scheduler
runs and only if the copy's cycle equals the tile's cycle count. Other copies
are dropped on arrival. The first copy taken in a cycle is staged, and its
mode and context are presented to the scheduler from the next tick until the
boundary. If both inputs carry a copy on one tick, the internal copy ranks
first. A later copy that differs from the staged one in any field of word 0
above the cycle count (mode, context or a spare bit) is recorded with its
arrival tick. Each boundary clears the stage.

The scheduler samples ``decision_ok_o`` on the tick it marks with
``branch_now_i`` and gives the instant of the chain it evaluates on
``branch_instant_i``. A copy that arrived on or after that instant does not
count. ``decision_ok_o`` is set when:

1. a copy is staged and arrived before the instant,
2. no copy that differs from it arrived before the instant, and
3. its mode is the tile's own (``mode_i``), unless ``tt_stopped_i`` is set.

A stopped tile thus takes a copy by kind and port alone and rejoins in the
decision's mode. Because a stopped tile learns its branch instant only after
reading the header of the decision's mode, it can sample after that instant,
and the arrival ticks keep the rule exact.

``decision_lost_o`` pulses on the tick after each boundary that ends a cycle
in which the scheduler ran a mode with ``agreed`` set (``mode_agreed_i``) and
applied no decision, whether it sampled one that was refused or heard none.
It feeds the ``decision_lost`` field of the tile status.

=======================  ===  ==============================  =========================================
port                     dir  type                            meaning
=======================  ===  ==============================  =========================================
``clk_i``                in   logic                           NoC clock
``rst_ni``               in   logic                           NoC reset, active low, asynchronous
``time_i``               in   ``ppn_time_t``                  tile's time base
``running_i``            in   logic                           ``active_o`` of the scheduler
``mode_i``               in   logic [ModeW-1:0]               ``mode_o`` of the scheduler
``tt_stopped_i``         in   logic                           ``tt_stopped_o`` of the scheduler
``decision_rx_i``        in   ``ppn_msg_rx_t``                decision copy on its publish tick
``decision_local_i``     in   ``ppn_msg_rx_t``                manager's internal copy, zero except at
                                                              the attachments
``branch_now_i``         in   logic                           ``branch_now_o`` of the scheduler
``branch_instant_i``     in   logic [TickW-1:0]               ``branch_instant_o`` of the scheduler
``mode_agreed_i``        in   logic                           ``mode_agreed_o`` of the scheduler, set
                                                              while the tile runs a mode with
                                                              ``agreed`` set
``context_o``            out  logic [CtxW-1:0]                staged context
``decision_heard_o``     out  logic                           a copy is staged in this cycle
``decision_ok_o``        out  logic                           the staged decision may be applied
``decision_mode_o``      out  logic [ModeW-1:0]               staged mode
``decision_lost_o``      out  logic                           pulse per cycle without a decision
=======================  ===  ==============================  =========================================

``context_o``, ``decision_heard_o``, ``decision_ok_o`` and ``decision_mode_o``
go to the scheduler's ``context_i``, ``decision_heard_i``, ``decision_ok_i``
and ``decision_mode_i``. The parameters are ``Cfg`` and ``TileId``. Only the
attachments may receive an internal copy.

Timing
------

==========================  ====================================================
tick                        event
==========================  ====================================================
``s``                       first decision slot, ``local_a_o`` and
                            ``local_b_o`` carry the new word
``s + 1``                   ``decision_word_o`` and ``context_o`` of the
                            manager change, and an attachment's agent shows its
                            internal copy
``a``                       a network copy is published at a tile
``a + 1``                   the agent shows it, if it is the first of the cycle
``b``                       ``branch_now_i``, and copies with ``a < b`` count,
                            where ``b`` is the chain's instant
first tick of the next      the stage is empty
cycle
its next tick               ``decision_lost_o`` if no decision was applied
==========================  ====================================================

Source rule 5 puts every decision copy before the tile's branch instant.

Verification
------------

``tb_agree`` (``make test``, unit test ``agree``) runs the manager, the agent
of attachment A fed by the manager's internal copy, and the agent of an
ordinary tile, for 700 cycles of 128 ticks, and checks every tick against a
model in the testbench. The manager sees random report events, fault field
changes, first slots from A, from B or from both, later slots and cycles
without a slot, and the testbench checks the word on every tick, the internal
copies, the context readout, the clearing of the events on each boundary and
the exclusion of reports taken after the latch.
The ordinary tile hears, cycle by cycle, two equal copies, one, none, three,
a copy of an earlier cycle, a copy on or after the branch instant, a late
copy that differs, two copies that differ in mode, context or a spare bit,
copies whose mode is not its own, and as a stopped tile a decision for
another mode on time, late, or none at all. The attachment hears its internal
copy with the other attachment's copy equal, differing, on the same tick or
lost, an internal copy of an earlier cycle, and no decision. A stretch with
the scheduler not running checks that copies are dropped and no loss is
counted. The testbench checks ``decision_heard_o``, ``decision_ok_o``, the
staged mode and context on every tick and ``decision_lost_o`` after every
boundary. A cycle watchdog ends a hung run.
