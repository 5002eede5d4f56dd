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
cells                           727,509        347,017
registers                       149,053        76,078
area                            844,343        214,543
``fakeram7_256x256``            197            47
``fakeram7_256x32``             72             31
``fakeram7_2048x39``            16             2
``fakeregfile_128x64``          414            53
worst setup slack               +108 ps        +93 ps
total negative slack            0 ps           0 ps
slack by the layout estimate    +45 ps         +31 ps
=============================== ============== ==============

Both builds meet the clock. The latest path of the full build is in the
policer's multiplier (``u_pol/u_mul_c``), and that of the layout build runs
from the queue manager's descriptor RAM through the scheduler's read command
into the buffer's free-list count. The mapper's latest path, its best-effort
choice in ``c + 2``, has 278 ps to spare in the full build and 258 ps in the
layout build.

Synthesis keeps every module in the hierarchy but optimises logic across the
module borders before it groups the cells into modules, so the unit figures
below come from the same netlist as the figures above. A run with hard borders
on the units gave the layout build -65 ps, against -13 ps in the last run
without kept modules, on the path from the queue manager through the scheduler
into the buffer, which is why the borders are soft. Each cell is counted
against the first level of its path, so the rows add up to the whole build,
and ``make synth`` fails when they do not. Cells that synthesis placed at the
top level, such as buffers on nets that reach several units, count as
top-level glue, together with the frame timer.

====== ========= ======== ====== ========= ======== ======
unit   full build                layout build
------ ------------------------- -------------------------
\      cells     flops    macros cells     flops    macros
====== ========= ======== ====== ========= ======== ======
ing    20,041    6,484    4      5,403     1,585    1
cls    1,148     392      2      632       227      2
pol    16,728    3,229    32     14,677    3,187    4
buf    10,967    1,765    180    5,335     1,339    23
qm     50,941    10,648   12     46,110    9,853    16
sch    26,591    6,632    2      27,037    6,629    2
dem    104,427   21,093   304    31,583    7,433    36
map    33,666    5,583    24     32,838    5,576    3
dba    51,228    11,972   18     72,688    18,407   9
tl     355,601   74,820   64     88,383    18,695   8
csr    15,225    3,046    1      6,787     1,416    1
stat   19,384    3,309    56     10,961    1,651    28
top    21,562    80       0      4,583     80       0
====== ========= ======== ====== ========= ======== ======

The demand tracker (``dem``) is measured on this tree's RTL. Its row will
change with the tracker's own rework. The cells column counts every cell,
macros and flops included. ``build/synth/*/units.txt`` also gives the area of
each unit and its macros by type.

Buffer storage
~~~~~~~~~~~~~~

The buffer's link RAM, returned-cell FIFOs and reclaim chain list now pack
several entries into each row of ``fakeregfile_128x64``, writing one entry
through the macro's write mask (see the buffer note, RAMs). Against a run of
``make synth`` on the tree before that change and the mapper changes below,
with the same script:

=============================== ====================== ======================
figure                          full build             layout build
=============================== ====================== ======================
``fakeregfile_128x64``, buffer  192 before, 52 after   24 before, 7 after
``fakeregfile_128x64``, total   554 before, 414 after  70 before, 53 after
registers                       148,981 before,        76,016 before,
                                149,053 after          76,078 after
area                            882,581 before,        219,147 before,
                                844,343 after          214,543 after
=============================== ====================== ======================

Of the 72 and 62 added registers, 3 are the lane and row selects of the
packed RAMs and 59 the mapper's new stage registers less those it dropped.
The other 10 in the full build sit in the register block, whose RTL did not
change, and come from the synthesis tool's merging of equal registers. The
timelines' burst tables, outcome state and terminal rows stay in flops, for
the reasons given in the timeline note (RAMs and flops).

Timing paths
~~~~~~~~~~~~

The worst path moves from run to run among a few long paths, because the
synthesis tool spends spare time on area, builds ripple adders where they
still fit by its own estimate, and times against that estimate rather than the
netlist slack reported here. A small change anywhere moves these paths by
100 ps or more. In the runs made for this note (eight of the layout build and
seven of the full build), the worst paths were:

- the demand read (``dem_map_demand``), from a bank's slot select, report
  state or traffic-monitoring estimate row through the demand sum: between
  -44 ps and +145 ps in the full build and between -42 ps and +323 ps in the
  layout build.
- a path from the queue manager's descriptor RAM through the scheduler's read
  command into the buffer's reader, free lists and chain list count
  (``free_ram_count``, ``list_count``, ``never_used``): between -82 ps and
  +406 ps in the layout build, +93 ps in the run above. The read command of an
  idle reader is taken, its first row read and, for a one-row frame, its cell
  returned in the handshake cycle, so the whole chain is combinational across
  three units. Keeping each count's neighbours in registers of their own, so
  that the late return only selects, made it worse (-157 ps), because the
  return then drove the next value of three registers, and that change was
  dropped.
- the allocation engine's share divider (``u_dba/u_share/u_divide``), which
  missed by 65 ps in the layout build of the run before the changes and had
  between 149 ps and 545 ps to spare in the later runs.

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

The mapper's best-effort choice then missed by 13 ps in the layout build,
in a run that still flattened the units. Synthesis had shared one multiplier
between ``S(room)`` and ``S(cap)`` and put the room compare in front of it.
The words are now chosen in ``c + 2`` and scaled once in ``c + 3``, and both
tests on the room compare ``S(non_assured)`` with values formed a cycle
earlier, so the compare is one sum behind the product and the demand. The room
and the room offset are summed for both budget cases in ``c + 1`` and selected
in ``c + 2``, because a choice made in ``c + 1`` was moved by synthesis in
front of one shared adder behind the interval position test (17 ps in one full
run). The mapper's latest path has 278 ps to spare in the full build and 258
ps in the layout build, against 175 ps and 142 ps in the run before the
changes with the same script.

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
- Layout, equivalence checking and simulation of the netlists. The packed
  register files are simulated at RTL only, with the macro models behind the
  wrapper (``unit-ram-lanes-*`` and ``unit-buf-macro-*``).
