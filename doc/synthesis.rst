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
for example) stay timed, and all of them meet. The latest of them in the full
build of this tree runs into the register block's commit queue pointer, with
661 ps to spare (``build/synth/full/reset_paths.txt``).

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
cells                           753,018        357,098
registers                       154,178        76,384
area                            831,634        221,183
``fakeram7_256x256``            202            50
``fakeram7_256x32``             72             31
``fakeram7_2048x39``            16             2
``fakeregfile_128x64``          302            42
``fakeregfile_32x46``           8              2
worst setup slack               +303 ps        +308 ps
total negative slack            0 ps           0 ps
slack by the layout estimate    +21 ps         +7 ps
=============================== ============== ==============

Both builds meet the clock. These figures come from ``make synth`` on the
tree of the README, with the mapper's pass copy of the suppressed bits, the
tree laid out below. The latest path of both builds is a timeline's delimiter
on-time compare (+303 ps full, +308 ps layout). The latest path moves from
tree to tree although the units on it do not change: on the release tree the
full build's was the same compare (+166 ps), on the tree before that it ran
into the first timeline's drift store (+280 ps), with hierarchical policing
it was the compare again (+268 ps full, +279 ps layout), and with the shared
counter bank it ran from the register block's read address input into a
drift store (+247 ps full) and through the mapper's scaling unit (+291 ps
layout).

The five paths where the worst path had been seen before were given a tenth
of the period to spare (see Margin on the long paths). On this tree all five
keep it in both builds:

=============================================== ============== ==============
path                                            full build     layout build
=============================================== ============== ==============
mapper's scaling unit (``u_map/u_scale``)       +336 ps        +343 ps
queue manager through the scheduler into the    +735 ps        +689 ps
buffer (``u_buf``)
policer, both lanes (``u_pol``)                 +634 ps        +589 ps
register block's commit divider (``u_commit``)  +647 ps        +640 ps
allocation engine's share divider               +743 ps        +719 ps
=============================================== ============== ==============

Each figure is the least slack of any endpoint in that part, read from
``build/synth/*/endpoints.txt``, which lists the 5,000 latest endpoints. A
figure given as "above" is the slack of the last endpoint in the list, which
the part does not reach. The mapper's figures are those of its scaling unit
(``u_scale``, the group scale multiply), which has less slack than the rest
of the mapper (+390 ps full, above +719 ps layout). That multiply ends in a
carry chain of full adders across the product, and no change has yet split
it, and over the last five trees it has moved between +291 ps and +375 ps
with its RTL unchanged. The buffer's is its reader's cell from the queue
manager's descriptor RAM. The policer's is the aggregate lane's committed
multiplier in the full build and the elapsed time stage of its peak
multiplier in the layout build. The share's fill result, also changed with
the divider, has +615 ps and +658 ps.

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
ing    20,502    6,596    4      4,990     1,613    1
cls    1,277     440      2      734       250      2
pol    33,770    6,754    36     31,583    6,670    6
buf    10,667    1,946    192    5,206     1,361    24
qm     50,290    10,648   12     48,073    9,853    16
sch    25,575    6,632    2      26,885    6,629    2
dem    107,576   20,979   188    16,847    3,280    26
map    36,132    6,128    24     34,242    5,737    3
dba    51,295    11,972   18     73,035    18,407   9
tl     354,576   74,972   64     88,923    18,733   8
csr    15,594    3,018    1      7,045     1,428    1
stat   22,662    4,013    57     14,857    2,343    29
top    23,102    80       0      4,678     80       0
====== ========= ======== ====== ========= ======== ======

The cells column counts every cell, macros and flops included. ``build/synth/*/units.txt`` also gives the area of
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
``fakeregfile_128x64``, buffer  192 before, 64 after   24 before, 8 after
``fakeregfile_128x64``, total   554 before, 414 after  70 before, 53 after
registers                       148,981 before,        76,016 before,
                                149,053 after          76,078 after
area                            882,581 before,        219,147 before,
                                844,343 after          214,543 after
=============================== ====================== ======================

The buffer row is from the run above, in which every RAM packs a power of
two entries to a row. The other rows are from the run on the buffer's own
branch, which packed five or seven entries into each row of the returned-cell
FIFOs and three into the chain list's, and so took 52 and 7 macros. Of the 72
and 62 added registers there, 3 are the lane and row selects of the
packed RAMs and 59 the mapper's new stage registers less those it dropped.
The other 10 in the full build sit in the register block, whose RTL did not
change, and come from the synthesis tool's merging of equal registers. The
timelines' burst tables, outcome state and terminal rows stay in flops, for
the reasons given in the timeline note (RAMs and flops).

Timing paths
~~~~~~~~~~~~

The worst path moved from run to run among a few long paths, because the
synthesis tool spends spare time on area, builds ripple adders where they
still fit by its own estimate, and times against that estimate rather than the
netlist slack reported here. A small change anywhere moved these paths by
100 ps or more, until they were given the margin described below. The runs themselves repeat: a second run of either build on
one tree gave the same slack on every path. In the runs made for this
note (eleven of the layout build and nine of the full build), the worst paths
were:

- the demand read (``dem_map_demand``), from a bank's slot select, report
  state or traffic-monitoring estimate row through the demand sum: between
  -44 ps and +388 ps in the full build and between -42 ps and +419 ps in the
  layout build.
- a path from the queue manager's descriptor RAM through the scheduler's read
  command into the buffer's reader, free lists and chain list count
  (``free_ram_count``, ``list_count``, ``never_used``): between -82 ps and
  +406 ps in the layout build, among them -59 ps in the run with only the
  timeline's change (see Paths closed). The read command of an idle reader was taken,
  its first row read and, for a one-row frame, its cell returned in the
  handshake cycle, so the whole chain was combinational across three units.
  Keeping each count's neighbours in registers of their own, so that the late
  return only selects, made it worse (-157 ps), because the return then drove
  the next value of three registers, and that change was dropped. Since the
  reader's return was registered (see Margin on the long paths), the path has
  +791 ps in the full build and above +786 ps in the layout build in the run
  above.
- the allocation engine's share divider (``u_dba/u_share/u_divide``), which
  missed by 65 ps in the layout build of the run before the changes and had
  between 149 ps and 670 ps to spare in the later runs.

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

The layout build then met the clock with only 28 ps to spare, on the
timeline's outcome path. The older outcome's terminal selected one of the 128
terminal rows, both outcomes were applied in turn, and the row was written
back, all in one cycle. Both rows are now read a cycle earlier, from the
terminals of the outcome delay line's last stage, and a row written at the end
of that cycle is forwarded into them (see the timeline note, Terminal rows). No
outcome, row, event or interrupt changes its cycle. The timeline's latest path
now has +502 ps in the layout build, and +249 ps in the full build, where it
runs from the register block's table command into the rows read ahead.

That change alone moved the layout build's latest path to the buffer's
free-list RAM count, which missed by 59 ps (+75 ps before), and left the
policer's refill sum with 23 ps (+358 ps before), though neither unit had
changed. The returned cell chose between the count plus one and minus one
after the prefetch room, whose sum took the bypass as an operand, so the
queue manager's descriptor read ran on into the count's carry chain. The
count plus and minus one are now formed from the register, and the room is
compared for a fill with and without a bypassing cell, so the late return
only selects, as in the reclaim list count. The count then had +358 ps, and
the refill sum +272 ps with no change to the policer. We left the policer's
refill sum (+23 ps to +358 ps in the three layout runs above) and the register
block's commit divider (+173 ps to +551 ps) as they are.

Margin on the long paths
------------------------

The worst path moved by 100 ps or more whenever an unrelated unit changed,
among five paths that the synthesis tool built only just fast enough. Each of
them was given a register stage or restructured, so that it keeps a tenth of
the period (320 ps) in both builds, with no change of latency at any unit
port or in any documented timing:

- the buffer's reader returns a cell to its free list from a register, in the
  cycle after the cell's last row is read, so the scheduler's read command
  ends in the reader. Only the free-cell count that software reads sees the
  cell a cycle later;
- the register block decodes its data-register, ``COMMIT`` and table command
  strobes from their own refusals, loads the commit divider and the push
  register in every idle cycle, and merges each range-checked field on its
  own. Checker assertions hold each strobe equal to the full write decode;
- the policer's partial products are split by elapsed-time byte, and the
  final product sum and the refill sum are carry selects over block sums that
  synthesis keeps;
- the demand tracker's read sums and report base are split so that no carry
  chain spans a whole sum, and the mapper takes ``S(non_assured)`` in its
  first stage as two rows with products from 3:2 trees;
- the share divider loads its operands while idle, so that a start sets only
  its running flag, and the share's class compare and fill result stay off
  wide register enables and adders.

Before these changes the five had between +173 ps and +336 ps in the runs on
the previous tree. The figures after them are in Results above. All five kept
320 ps in both builds on the tree of commit a2052d8, the mapper's scaling unit
with +321 ps in the full build. On the tree with the shared counter bank it
had +291 ps in the layout build, although the mapper did not change, and on
the tree of the README it has +336 ps and +343 ps (Results above). The worst
path of each build is now elsewhere, in the timeline.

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
- The packed register files are simulated at RTL only, with the macro models
  behind the wrapper (``unit-ram-lanes-*`` and ``unit-buf-macro-*``).

Layout
------

We lay out the layout build in two steps. Each of the 13 blocks that
``ask_top`` instantiates is synthesized on its own, with the parameters that
``ask_top`` passes it at the layout size, and laid out whole by the stock
OpenROAD flow for ASAP7 (floorplan, placement, clock tree, routing, fill and
extraction). The whole layout build is then synthesized and laid out as one
design from the same settings, so that the top's own glue is placed and
every path between blocks is timed after routing. ``make pnr`` runs the
blocks side by side, then the top alone, prints the results table and ends
with the netlist checks (see the verification note). It is not part of CI.
``make pnr-units`` runs the blocks alone, ``make pnr-<block>`` one of them,
``make pnr-top`` the top, and ``make pnr-table`` prints the table from the
reports that are there. The submodules of the three largest blocks can
still be laid out alone (``make pnr-<part>``, listed in ``pnr/units.mk``),
which is quicker while one of them changes, but ``make pnr`` leaves them out.
Which tool runs each step is in ``tools/README.rst``.

``make pnr-units`` starts one layout for every two cores, and no more than
the free memory holds at 3 GiB each (``PNR_JOBS``). Each gets ``nproc``
divided by the number of jobs as threads unless ``PNR_CORES`` is given. The
peak memory of a block was 1.8 GiB (``tl`` and ``stat``). The top needs about
6.7 GiB and takes its cores alone.

Each layout's folder under ``build/pnr`` keeps these files at fixed paths:

=============================== =================================================
path                            contents
=============================== =================================================
``<block>/synth.v``             synthesized netlist, the flow's input
``<block>/stages/``             synthesis stages, which guide the equivalence check
``<block>/final.v``             routed netlist, without fillers and taps
``<block>/flow/``               the flow's logs, reports and results
``<block>/synth_time.txt``      wall time and peak memory of synthesis
``<block>/flow_time.txt``       wall time and peak memory of the flow
=============================== =================================================

Flow settings
~~~~~~~~~~~~~

The settings are in ``pnr/config.mk``, which takes the block from the make
variable ``UNIT``, and the blocks, parts and their parameters are in
``pnr/units.mk``.

- Two corners are timed, WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), on
  RVT cells. Repair and the final report work on both.
- The RAM macros, one for each model in ``rtl/ram/macros``, are listed in
  ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` and in the library lists of
  both corners. Their Liberty files describe one typical corner, so both
  corners time the macros at typical. The flow places the macros with the
  platform's halo of 10 um.
- After macro placement, ``pnr/macro_tracks.tcl`` moves each macro sideways
  by at most half an M5 pitch (24 nm), so that its column of M4 pins lies
  midway between two M5 tracks. In every RAM macro that the design uses but
  ``fakeregfile_32x46``, the pins end 24 nm short of the macro's own M4
  supply rails. Where a pin lay on or near an M5 track, the router reached it
  through a via whose M4 patch came within spacing of a rail (204 violations
  in the allocation engine's share unit in an earlier run, none after the
  move). The same hook
  then blocks M5 over the pin column and the track on either side of it, so
  that no via lands on a pin and every pin is reached on M4 from outside the
  macro (see the top's routing below).
- The core is square at 45% utilization. Some blocks get a larger core:
  those whose macros are tall next to their logic, so that the macros fit
  with their halos (``cls`` 17%, ``ing`` and ``csr`` 30%, ``pol`` 28%). The
  top runs at 35%, because its 127 macros with their halos need about
  390,000 um2 of the core, and its macros keep a halo of 12 um.
- Hold repair keeps a margin of 10 ps.
- ``buf`` gets two hooks around global routing. Every input bit of
  ``buf`` reaches a flop or macro whose clock arrives 250 to 700 ps after the
  port's 50 ps minimum delay at WC, and its row data and addresses fan out to
  all eight macros of a bank over wires whose routed delay the repair can
  only estimate. ``pnr/macro_hold_margin.tcl`` asks hold repair for 50 ps
  more at the macro clock pins before global routing, and
  ``pnr/hold_repair.tcl`` repeats the repair after it without the flow's cap
  on added buffers, routes the changed nets again and then takes the extra
  margin off, so that routing and the final report time the macros against
  the SDC alone. ``map`` gets the same two hooks, because its pass copy of
  the 128 suppressed bits adds as many paths from block inputs to flops, and
  without them the capped repair stopped with the profile RAM's data pins
  short of hold.
- In the top, ``pnr/route_retry.tcl`` runs after detailed routing. Where the
  router has left violations it routes again from the wires in place, with
  seed 7 and then seed 11.

Constraints
~~~~~~~~~~~

The top is laid out with ``syn/ask_top.sdc``, the constraints of synthesis.
Each block is laid out with ``pnr/ask_unit.sdc``, which gives it the clock
and port budgets of the top (see Constraints above). A fifth of the period
is left outside the block at every input and output, and every port but
``clk`` has a minimum and a maximum delay. A path that crosses a block
boundary without a register is budgeted as if both ends were registered.
Such a path can miss at the block where it meets at the top, and it can meet
at both blocks where the whole path misses, so only the top layout times the
paths between blocks as they are.

The only exception is the reset. Both SDC files cut the paths from ``rst_n``
to reset pins, as in synthesis, and the hook ``pnr/reset_recovery.tcl``
removes that cut just before clock tree synthesis. From then on repair,
routing and the final report time recovery at the setup side and removal at
the hold side, with the buffered reset net and the propagated clock. The
final report writes the worst such paths to ``6_unit_reset.rpt``.

Criteria
~~~~~~~~

The hook ``pnr/unit_report.tcl`` runs at the end of the final report, on
parasitics extracted from the routed layout, and ``pnr/unit_table.py``
collects its figures. A layout passes when all of these hold:

- no negative setup or hold slack at WC or BC, worst or total;
- no design rule violation in the router's last report, nor in the router's
  check of the filled layout;
- no unrouted net (a signal net with two or more pins and no wire), and no
  open or dead end in the wiring check.

A missing report, a line that the script cannot read, or a layout that has
not run fails ``make pnr-table`` and so ``make pnr``.

Blocks
~~~~~~

The blocks are those that ``ask_top`` instantiates, with the parameters that
it passes each at the layout size. Their size after synthesis alone
(``make pnr-synth-<block>``, part of ``make pnr-<block>``) is:

============ ============================================= ======= ===================================
block        parameters                                    cells   macros
============ ============================================= ======= ===================================
``tl``       ``PORT=0 ALLOCS_PER_PORT=256``                90,034  8 ``fakeram7_256x32``
``dba``      ``NUM_PORTS=1 ALLOCS_PER_PORT=256``           73,182  7 ``fakeram7_256x32``,
                                                                   2 ``fakeregfile_128x64``
``qm``       ``NUM_CELLS=1024``                            46,067  14 ``fakeram7_256x32``,
                                                                   2 ``fakeregfile_128x64``
``map``      ``NUM_PORTS=1 ALLOCS_PER_PORT=256``           35,264  1 ``fakeram7_256x256``,
                                                                   2 ``fakeregfile_128x64``
``sch``                                                    26,719  2 ``fakeram7_256x32``
``pol``      ``NUM_POLICERS=512 NUM_AGGREGATES=128``       33,004  6 ``fakeram7_256x256``
``dem``      ``NUM_PORTS=1 ALLOCS_PER_PORT=256``           16,277  24 ``fakeregfile_128x64``,
                                                                   2 ``fakeregfile_32x46``
``stat``     ``NUM_PORTS=1 ALLOCS_PER_PORT=256``           14,212  25 ``fakeram7_256x256``,
                                                                   4 ``fakeregfile_128x64``
``buf``      ``NUM_PORTS=1 NUM_CELLS=1024``                7,802   16 ``fakeram7_256x256``,
                                                                   8 ``fakeregfile_128x64``
``csr``      ``NUM_PORTS=1 ALLOCS_PER_PORT=256``           7,178   1 ``fakeram7_256x256``
             ``NUM_POLICERS=512 NUM_CELLS=1024``
``ing``      ``PORT=0``                                    6,005   1 ``fakeram7_256x256``
``cls``      ``NUM_PORTS=1 NUM_POLICERS=512``              1,026   2 ``fakeram7_2048x39``
``tl_timer``                                               322
============ ============================================= ======= ===================================

The three largest blocks are past 40,000 cells and are laid out whole all the
same, so that their own logic (the timeline's burst tables, walkers, handover
and grant stream, the allocation engine's sequencer, request store and
tallies, and the queue manager's glue) is placed and routed with the rest. The
13 blocks hold the 127 macros of the layout build. Synthesized alone, they add
up to 357,092 cells, against 357,098 in the layout build of ``make synth``,
which optimizes across block borders.

Results
~~~~~~~

The figures below are from the layouts of the tree of the README, on the
8-core machine, with other runs using up to four cores beside them. The 12
blocks other than ``map`` were laid out by ``make pnr-units`` on the tree
before the mapper's pass copy of the suppressed bits, whose RTL of those
blocks is the same as this tree's, three at a time on two cores each, in
16 minutes. ``make pnr-map`` (two cores) and ``make pnr-top`` (five cores,
9 min 52 s after its synthesis, with a peak of 6.9 GiB) then ran on this
tree, followed by ``make pnr-table``, ``make synth-layout`` and
``make netlist-checks``. The first layout of ``map`` missed hold at BC by
31.4 ps on the profile RAM's data pins, after the capped hold repair
stopped at its limit, and ``map`` now takes the macro margin and the
uncapped repair on global routes, as ``buf`` does (see Flow settings above). Its second
layout met every criterion. The top routed clean in its first run. The table is the output of ``make
pnr-table``. Cells are counted after layout, with the clock tree, the repair
and hold buffers and the tie cells, and without fillers, decaps and taps.
Area is theirs and the macros', in square microns, and utilization is that
area over the core. Slack figures are in picoseconds, with WNS the worst
negative slack (0 where every path meets) and TNS the total. DRC counts the
router's last report and its check of the filled layout, and unrouted counts
nets without wires and faults of the wiring check.

======== ======= ======== ====== ============ ============ =========== =========== ============ ============ =========== =========== === ======== ======
layout   cells   area um2 util % WC setup WNS WC setup TNS WC hold WNS WC hold TNS BC setup WNS BC setup TNS BC hold WNS BC hold TNS DRC unrouted result
======== ======= ======== ====== ============ ============ =========== =========== ============ ============ =========== =========== === ======== ======
tl       116,956 18,274   51.6   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
dba      81,363  14,972   47.5   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
qm       62,364  14,748   50.0   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
map      59,420  11,124   56.5   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
sch      32,586  5,641    49.8   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
dem      23,269  9,941    47.9   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
pol      41,640  22,227   29.0   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
stat     24,376  73,903   45.6   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
buf      23,719  49,459   46.4   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
csr      10,856  4,162    32.3   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
ing      8,666   3,983    31.8   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
cls      2,263   7,014    17.3   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
tl_timer 431     58       53.7   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
top      429,909 229,843  36.0   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
======== ======= ======== ====== ============ ============ =========== =========== ============ ============ =========== =========== === ======== ======

Every layout met every criterion in this run. The worst slack of each, from
the paths that the final report writes (``6_unit_setup.rpt`` at WC and
``6_unit_hold.rpt`` at BC, five a path group), shows the margin that the WNS
columns hide:

======== =========== ========== ====================================================================
layout   setup at WC hold at BC worst setup path
======== =========== ========== ====================================================================
tl       +697.8      +20.7      input ``ing_tl_delim_valid`` to ``u_delim.s1_key_q``
dba      +1,070.7    +11.7      ``u_share.u_fill.last_maximum_q`` to ``fill_share_extend_size``
qm       +952.7      +23.5      input ``sch_qm_release`` to ``u_adm.group_yellow_q``
map      +585.6      +34.4      input ``dem_map_demand[0]`` to ``best_effort_words_s3``
sch      +583.5      +31.2      input ``csr_sch_uplink_25g`` to ``u_tx.credit_q``
dem      +214.4      +32.3      input ``timer_dem_frame_number[0]`` to ``charge_frame_s1``
pol      +1,021.0    +31.4      input ``csr_pol_cfg_req[97]`` to ``u_vlan.rsp_rdata``
stat     +1,253.6    +34.4      input ``csr_stat_cmd_valid`` to ``g_bank[0].u_grant.op_s1``
buf      +435.0      +35.1      input ``sch_buf_read[3]`` to ``u_reader.rows_left``
csr      +1,471.2    +12.8      input ``unit_csr_status[8]`` to ``red_drops``
ing      +1,344.8    +23.2      input ``framer_ing_word[53]`` to ``close_s1``
cls      +2,036.5    +30.5      input ``csr_cls_cfg_req[146]`` to the VLAN table macro
tl_timer +1,976.3    +35.4      ``timer_all_frame_cycle[0]`` to ``timer_all_frame_number[31]``
top      +514.7      +14.4      input ``s_axil_awaddr[15]`` to ``u_csr.irq_status``
======== =========== ========== ====================================================================

The top's tightest setup paths run from the register block's write address
input, with its port budget, into the interrupt status and port registers,
and from the framer's start-of-frame input into the ingress. None of the
setup paths that its report lists crosses from one block to another, and
neither do its five tightest hold paths, from the buffer's reclaim tail and
free-list pointers and the demand tracker's estimate read into their own
register files, at +14.4 ps to +19.1 ps. The tightest block is ``dem``, whose input
``timer_dem_frame_number[0]`` carries the port budget of a fifth of the period
where in the top it comes from a flop of the timer. The thinnest hold margins
are those of ``dba`` (+11.7 ps, a class RAM's write data) and the top
(+14.4 ps), both above the repair's margin of 10 ps. On the tree before the
mapper's pass copy the top had +2.6 ps, on paths from the allocation engine's
placement write registers to a timeline bank RAM.

The final report of ``buf`` alone counts 220 pins above the library's slew
limit of 320 ps, the worst at 883 ps, all at pins of hold buffers (138
inputs and 82 outputs). Slew is not one of the criteria, and the top, whose
layout does not run those hooks, has none. No other
layout has a slew or capacitance violation.

Routing the top
~~~~~~~~~~~~~~~

On the release tree, before the policer's aggregate lane, the top took four
runs, each of the flow from synthesis on, before it routed clean. Timing met
in every run that reached the final report. On this tree, with three more
macros, the top routed clean in the first run of each of its two layouts
with the settings of the last row.

======================================== ========================================================
settings                                 router's result
======================================== ========================================================
35%, halo 10 um, pin columns moved       61 violations after routing and 50 after each of two
                                         retry passes, 10 of them shorts to the supply nets on
                                         M4, so the extraction refused the layout and no
                                         timing was run
30%, halo 10 um, pin columns moved       stopped during routing at 13 violations, to give its
                                         cores to the last run
35%, halo 12 um, pin columns moved       6 violations after routing and 3 after each of two
                                         retry passes, all M5 end-of-line faults between two
                                         pins of one register file; setup +406.0 ps at WC and
                                         hold +15.2 ps at BC
35%, halo 12 um, M5 blocked over the     none after the first routing, so no retry pass ran;
pin columns                              the results above
======================================== ========================================================

In the first run 45 of the 50 violations sat at the pin columns of six
``fakeregfile_128x64`` macros (the buffer's free lists and link RAM, the
demand tracker's history and slot RAMs and a grant counter RAM of the
statistics block), although each column had been moved midway between two M5
tracks. The register file's pins are 24 nm squares on M4 at its edge, and its
own M4 supply rails begin 24 nm inside them. Where the router dropped a via on
a pin, it grew the M4 patch inwards to the layer's minimum area, onto the rail
or within spacing of it. The blockage of M5 over each pin column takes the
vias off the pins, so every pin is reached on M4 from outside the macro. In a trial with its pins centred on M5 tracks, ``dba_share`` ended
routing with 582 violations without the blockage and none with it (``make
pnr-dba_share`` with a changed hook, which is not kept).

Equivalence
~~~~~~~~~~~

``make equiv``, the last step of ``make netlist-checks``, proved the routed
netlist (``final.v``) of every block and of the top equal to the RTL of the
same tree (see the verification note, Netlist checks, for the method and the
figures).

What was not run
~~~~~~~~~~~~~~~~

- Design rule checks beyond the router's own (no KLayout DRC on the merged
  GDS, which holds the RAM macros as empty cells), LVS, antenna checks beyond
  the flow's repair, and a review of the flow's IR drop figures.
- The macros at a slow or fast corner, since their Liberty files have one.
- Signal integrity and on-chip variation. The two corners are timed with
  the flow's extraction and no derating.
- The submodules of ``tl``, ``dba`` and ``qm`` laid out alone (``make
  pnr-<part>``). ``make pnr`` leaves them out, and no figure above comes from
  them.
