Synthesis and timing
====================

We synthesize ``ask_top`` at the ASAP7 slow corner (SS, RVT cells) for one
clock of 3,215 ps, with the RAM macros read from their Liberty files. ``make
synth`` builds two sizes, the full build (``rtl/ask_full.f``, four ports, 2,048
allocation IDs, 4,096 policers, 8,192 cells) and the layout build
(``rtl/ask_layout.f``, one port, 256 allocation IDs, 512 policers, 1,024
cells). Netlists and reports land in ``build/synth/full`` and
``build/synth/layout``. Which tool runs the step, and how, is in
``tools/README.rst``.

Constraints
-----------

The constraints are in ``syn/ask_top.sdc`` and are the same for synthesis and
layout.

=================== ============================ ==========================================
item                value                        reason
=================== ============================ ==========================================
clock ``clk``       3,215 ps (311.04 MHz)        the framer word rate
input delay         max 643 ps, min 50 ps        neighbours launch from flops, a fifth of
                                                 the period is theirs
output delay        max 643 ps, min -20 ps       neighbours capture in flops with a hold
                                                 time of 20 ps
input drive         ``BUFx2_ASAP7_75t_R``        a small on-chip driver
output load         4 fF                         a few gate inputs
``rst_n``           no paths to reset pins       see below
                    before layout
=================== ============================ ==========================================

Every port but ``clk`` has both a minimum and a maximum delay. There is one
timing exception. Until layout builds the reset tree, ``rst_n`` reaches the
reset pin of about 100,000 flops through one unbuffered net, so its paths to
reset pins are cut in synthesis. The release of ``rst_n`` is synchronized by
the integrator, so recovery is the only check those paths need, and layout
times it after clock tree synthesis by setting ``ASK_TIME_RESET=1``. The paths
from ``rst_n`` to data pins (into the control block's table data register,
for example) stay timed, and all of them meet with at least 895 ps to spare.

Results
-------

Figures from ``make synth`` on the current RTL. Area is in square microns and
includes the macros. Slack is setup slack, timed on the netlist with ideal
clocks and wire loads estimated from fan-out. Nets that reach 16 or more
register or macro pins are buffered in synthesis, so a bank address that
drives 64 macros is not timed as one bare net. The last row is the synthesis
tool's own estimate of the layout (placement wires, clock tree and port
buffers). We report and fix the netlist slack, not the estimate.

=============================== ============== ==============
figure                          full build     layout build
=============================== ============== ==============
cells                           706,715        343,523
registers                       143,341        75,325
area                            874,775        218,103
``fakeram7_256x256``            197            47
``fakeram7_256x32``             72             31
``fakeram7_2048x39``            16             2
``fakeregfile_128x64``          538            68
worst setup slack               -142 ps        -13 ps
total negative slack            -337 ps        -13 ps
slack by the layout estimate    +4 ps          +15 ps
=============================== ============== ==============

These figures are from the run after the fixes of review cases C1, C8 and
C15 in the allocation engine. Both builds miss the clock, the full build by
142 ps on three endpoints and the layout build by 13 ps on one, in paths
whose RTL those fixes did not touch. The allocation engine's latest endpoint
has 204 ps to spare in the full build and 300 ps in the layout build. The
remaining paths are:

- full build, the demand read (-142 ps on ``dem_map_demand[31]``, -134 ps
  and -61 ps on bits 30 and 29; -46 ps in the run before). The path starts
  at a bank's ``read_slot_s1``, selects the report slot and its forwarded copy
  and runs through the demand sum into ``dem_map_demand``. The demand unit's
  RTL did not change since the run in which this path had at least 290 ps to
  spare, so the loss is the synthesis tool's own variation. A fix would
  register the slot select earlier or split the demand sum.
- layout build, the mapper's best-effort choice in ``c + 3`` (-13 ps, +13 ps
  in the run before, from ``best_effort_cap_s3`` through the room compare
  into ``map_dba_request``).

The margins stay small because the synthesis tool spends spare time on area
and builds ripple adders where they still fit, and they move between runs.
The layout build has 330,504 cells, well above the 40,000 cells at which a
block is laid out unit by unit.

Paths closed
------------

The first runs missed the clock in two places, which were fixed in the RTL:

- the burst timeline's cursors (worst -436 ps in the full build). Each cursor
  searched 128 terminals for the next burst, read its start word through a
  128-way multiplexer and compared the sum in one cycle, and the search was
  built as a 58-cell carry chain. The search is now a tree, and each walker
  holds its current burst, the next burst with its start word and the terminal
  after that in registers, so a step does one search or one read;
- the policer's refill stage (-176 ps) and first multiply stage (-133 ps).
  The forwarding select moved a stage earlier, the refill sum is split at the
  binary point, the clamp has its own stage, and each multiplier half has its
  own copy of the elapsed time.

The allocation classes then broke four paths, closed without a change of
latency at any unit port:

- the mapper's request pipeline (-166 ps full, -358 ps layout). A subtraction
  fed each multiplier in ``c + 2`` and ``c + 3``. The non-assured words are
  now chosen in ``c + 2`` and scaled in ``c + 3``, and the room is formed in
  ``c + 2`` without the demand, with a carry select on its high bits;
- the demand unit's report base (-90 ps full). The pair sums of the history
  are added in the RAM read stage, and the count of newer entries picks the
  base through an AND-OR, because a multiplexer let synthesis share one
  subtractor behind the frame compare (-253 ps in the run that showed it);
- the reclaim list count (-20 ps layout). The count plus one and minus one
  are formed from the register, and the late append and chain load only
  select.

The fixes of review cases C1, C8 and C15 broke one more, closed the same way:

- the allocation engine's guaranteed sweep (-80 ps layout). The terminal
  selected its open flag, which chose between two room subtractions and then
  an addition of the first part. The cut part and the open flag are now
  taken a cycle ahead, with a bypass for the item just before, and the grant
  with its first part added is formed beside the subtractions.

What was not run
----------------

- Hold timing. The synthesis tool does not time minimum paths, so the minimum
  port delays take effect only in layout.
- The fast corner. Only the slow-corner libraries were read.
- Macro timing at the slow corner. The macros' Liberty files describe one
  typical corner (0.7 V, 25 C), which is what both builds use for them.
- Reset recovery, which is left to layout as described above.
- Higher synthesis effort. Both builds use the default effort, since the
  failing paths need an RTL change rather than a longer search.
- Layout, equivalence checking and simulation of the netlists.
