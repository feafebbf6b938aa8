Reference model
===============

The reference model is a transaction-level C library that reads a schedule
text and computes everything the testbench compares against the design: the
bank and window images of every tile, the BE route tables, each scheduled
message's head word, CRC and delivery tick, and the next mode chosen by each
branch chain. It also refuses any schedule that breaks a source rule of the
interface specification. It is written from the interface specification
alone and models the default configuration (4x4 mesh, time master 0, manager
attachments 5 and 10).

The library is ``dv/model/ppn_model.c`` with its header ``ppn_model.h``.
``ppn_gen.c`` holds the case generators. ``main.c`` builds the command-line
tool and ``test_model.c`` the self-test. The library needs zlib and nothing
else, and it also compiles as C++, which is how Verilator builds DPI sources.

Compiled image
--------------

A tile's bank holds the mode headers at entries 0 to 7 and list entries from
entry 8. Entry addresses follow the order of the text. A message line gives a
TX entry at its source and an RX entry at its destination, a power line one
entry at its tile, and a branch line one entry at every tile. Default
branches (a mode without ``branch`` lines gets one unconditional branch to
itself at ``cycle - 32``) come after all entries taken from the text.

Lists are linked in instant order, ties in address order. A TX list holds the
mode's TX and power entries and ends with a next pointer of zero. The branch
chain is linked in text order and is reached only through ``branch_root``. An
RX entry's instant is the delivery tick of its message. Its route is the route
as sent and its tile field the source.

Guard windows follow the modes in ascending order, and within a mode the
tile's messages in instant order. A message fired on instant ``i`` needs
ticks ``i + 1`` to ``i + F``. A message whose window starts where the previous
one ends is merged into it while the length stays within 2,047 ticks. The last
window of a mode has ``last`` set, and GUARD_ROOT of the mode is the index of
its first window. A mode in which a tile sends nothing gets one window of
length zero with ``last`` set, so its guardian never opens. GUARD_ROOT of a
mode that is not in the image is zero.

BE route tables hold the XY route from every source to every other tile,
replaced by any ``beroute`` line.

Messages
--------

================  ======  =====  =====  ===========================
line              kind    port   words  source and destination
================  ======  =====  =====  ===========================
``tx``            0       0-15   1-8    as written
``sync``          1       16     2      time master to ``dst``
``probe``         2       17     1      as written
``report``        3       18     8      ``src`` to attachment A or B
``decision``      4       19     2      attachment A or B to ``dst``
================  ======  =====  =====  ===========================

A message of ``F = words + 2`` flits over ``R = hops + 1`` routers fired on
instant ``i`` is delivered on ``i + 3 + 2R + (F - 1) + 3``. Seven routers and
ten flits take 29 ticks, and the twelve-hop detour of ``detour12.txt`` takes
41. The head word sent in cycle ``c`` carries ``seq = c mod 256`` and the
mode of the list that sent it. The CRC is zlib's ``crc32`` over the head with
its route zeroed and then the payload, eight little-endian bytes per word.

The next mode of a chain is the target of its first entry with ``(context &
mask) == match``. The last entry is always taken.

Rule checks
-----------

A schedule is refused with the lowest-numbered rule it breaks. A text that
cannot be read is a parse error (-1). Checks that depend on a route are not
made for a message whose route broke rule 9.

=====  ======================================================================
rule   check
=====  ======================================================================
1      Per tile and mode, sorted by instant, each message fires at least the
       previous message's flit count after it. A power entry keeps at least
       two ticks from the entries before and after it in its TX list.
2      Every TX and power instant is at least 1 and before the mode's branch
       instant, which is at least 16.
3      Every delivery tick plus 4 is below the cycle length.
4      The cycle length minus the branch instant is at least ``max(32, 16 +
       4 n)`` for a chain of ``n`` entries.
5      Every report copy is delivered before the ``eval`` tick, the ``eval``
       tick is inside the cycle and before the mode's first decision
       instant, and every decision copy is delivered before the branch
       instant. A mode with any report line needs a copy from every tile to
       each attachment other than itself, and a mode with any decision line
       a copy from each attachment to every other tile.
6      The two report copies of a tile share no router except the sending
       tile's and no link. The two decision copies to a tile share no router
       except the receiving tile's and no link.
7      Every flit of every message of a mode is placed at each router output
       it uses (router, port, tick). The head leaves router ``k`` of its
       path on ``i + 3 + 2k + 1`` and flit ``f`` one tick per flit later,
       through the port of the next hop or the local port at the last
       router. Two flits on one output and tick break the rule.
8      A tile needs at most 1,024 guard windows and 1,016 list entries.
9      Every route has 1 to 12 hops, stays in the mesh, ends at its
       destination and never reverses (no turn code exists for a reversal).
       BE routes also make every west hop before any other hop.
10     The cycle length is 64 to 2^20 ticks.
=====  ======================================================================

Note that one window serves at least one message and every message also
takes a list entry, so the window limit cannot be reached before the entry
limit. ``bad_windows.txt`` breaks both, and the window reason is reported.

Parse errors include an unknown keyword, a field out of its range (tile 0 to
15, data port 0 to 15, words 1 to 8, instant below 2^20, mask and match 0 to
255), a missing ``cycle`` line, a missing mode 0, a branch target that is not
in the image, a chain whose last entry is not ``mask 0, match 0``, and a BE
route from a tile to itself.

DPI interface
-------------

The testbench imports these functions. A function asked about an image that
was refused returns zero (``ppn_model_msg`` and ``ppn_model_next_mode``
return -1). The SystemVerilog import must not name an argument ``context``,
which is a keyword there.

=================================================  =========================================
function                                           result
=================================================  =========================================
``int ppn_model_load(string path)``                0 accepted, 1 to 10 the rule broken, -1 parse error
``string ppn_model_error()``                       reason of the last refusal
``int ppn_model_cycle_len()``                      cycle length in ticks
``int ppn_model_entry_count(int tile)``            entries 0 to count - 1 are written by load_image
``int ppn_model_entry_word(tile, addr, word)``     entry bits 31:0, 63:32 or 69:64
``int ppn_model_window_count(int tile)``           windows in the bank
``int ppn_model_window(int tile, int idx)``        32-bit window word
``int ppn_model_guard_root(int tile, int mode)``   first window of the mode
``int ppn_model_be_route(int src, int dst)``       26-bit route, zero for ``src == dst``
``int ppn_model_route_ok(src, dst, route)``        1 if a BE_ROUTE write is legal
``int ppn_model_msg_count(int mode)``              messages of the mode, text order
``int ppn_model_msg(mode, idx, field)``            0 src, 1 dst, 2 port, 3 words, 4 instant,
                                                   5 delivery tick, 6 hops, 7 kind, 8 routers
``longint ppn_model_head(mode, idx, cycle)``       head word as sent in that cycle
``ppn_model_crc_reset``, ``_crc_word``,            zlib ``crc32`` of the words fed since reset
``_crc_final``
``int ppn_model_next_mode(int mode, int ctx)``     target of the branch chain
``int ppn_model_latency(int routers, int flits)``  ``3 + 2 R + (F - 1) + 3``
=================================================  =========================================

Command-line tool
-----------------

==================================================  ======================================
command                                             result
==================================================  ======================================
``ppn_model check FILE``                            exit 0 accepted, 1 refused with the rule
``ppn_model list FILE``                             every message with latency and delivery tick
``ppn_model gen-dense``                             ``dense.txt``
``ppn_model gen-detour``                            ``detour12.txt``
``ppn_model gen-agree [VARIANT]``                   ``agree.txt``, or a refused variant of it
                                                    (table below)
``ppn_model gen-windows``                           ``bad_windows.txt``
``ppn_model gen-entries COUNT``                     ``bad_rule8.txt`` (1016), ``entries_limit.txt`` (1015)
==================================================  ======================================

Each variant of ``gen-agree`` breaks one part of rule 5 or 6 in an otherwise
legal schedule.

=======================  ==========================  ==================================================
variant                  case                        change
=======================  ==========================  ==================================================
``late-eval``            ``bad_rule5.txt``           the eval tick equals the last report's delivery
``eval-after-decision``  ``bad_rule5_eval.txt``      the eval tick equals a mode's first decision
``missing-decision``     ``bad_rule5_missing.txt``   tile 3 gets no decision copy from attachment B
``shared-route``         ``bad_rule6.txt``           both report copies of tile 0 take the XY route
``shared-decision``      ``bad_rule6_decision.txt``  both decision copies to tile 1 take the XY route
=======================  ==========================  ==================================================

The generators place messages greedily at the earliest instant that keeps
every rule, using their own router-output occupancy table. ``dense.txt`` has
a 256-tick cycle in which every tile sends and receives six data messages of
one to eight words, the time master sends a sync to every tile and an
eight-word message to tile 15 over seven routers. ``detour12.txt`` carries a
twelve-hop message from tile 0 to tile 15, the fifteen syncs and a twelve-hop
west-first BE route from tile 15 to tile 7. ``agree.txt`` has two modes, each
with a report copy from every tile to both attachments and a decision copy to
every tile over disjoint routes, the syncs and data, and a chain that selects
mode 1 while context bit 0 is set.

Self-test
---------

``make model-test`` builds ``build/model/test_model`` and runs it on
``dv/tests/cases``. It loads every case and compares the exact rule and
reason, checks that each generated case matches its generator, checks the
CRC against a bitwise CRC-32 written independently of zlib (with the check
value of ``123456789``), the latency examples, BE route verdicts and the
entry words of ``good_basic.txt`` worked out by hand. For every accepted case
it decodes the image back into lists and checks them against the message
list, and it checks that the windows cover exactly the ticks of the tile's
flits. ``make model-cases`` rewrites the generated cases.
