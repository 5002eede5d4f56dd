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
for example) stay timed, and all of them meet. The full build's latest path is
one of them, through the register block's read address ready into the first
timeline's drift store, with 280 ps to spare (see Results).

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
cells                           731,576        335,034
registers                       149,425        72,168
area                            814,743        209,835
``fakeram7_256x256``            197            47
``fakeram7_256x32``             72             31
``fakeram7_2048x39``            16             2
``fakeregfile_128x64``          302            42
``fakeregfile_32x46``           8              2
worst setup slack               +280 ps        +298 ps
total negative slack            0 ps           0 ps
slack by the layout estimate    +22 ps         +36 ps
=============================== ============== ==============

Both builds meet the clock. These figures come from one run of ``make synth``
on the tree laid out below (commit a2052d8). The latest path of the full
build runs from ``rst_n`` through the register block's read address ready
into the first timeline's drift store (``drift_store_q``, +280 ps). That of
the layout build is the timeline's delimiter on-time compare
(``u_delim/s3_on_time_q``, +298 ps), which is also the latest path of the
synthesis tool's layout estimate in both builds.

The five paths where the worst path had been seen before now have at least a
tenth of the period to spare (see Margin on the long paths):

=============================================== ============== ==============
path                                            full build     layout build
=============================================== ============== ==============
demand read into the mapper (``u_map``)         +321 ps        +373 ps
queue manager through the scheduler into the    +791 ps        above +786 ps
buffer's free-list count
policer multiply and refill (``u_pol``)         +604 ps        +334 ps
register block's commit divider (``u_commit``)  +672 ps        above +786 ps
allocation engine's share divider               above +808 ps  above +786 ps
=============================================== ============== ==============

Each figure is the least slack of any endpoint in that part, read from
``build/synth/*/endpoints.txt``, which lists the 5,000 latest endpoints. A
figure given as "above" is the slack of the last endpoint in the list, which
the part does not reach. The mapper's figures are those of its scaling unit
(``scaled_carry_s2`` in the full build, ``u_scale`` in the layout build),
which has less slack than its demand read. The policer's is the elapsed time
stage of its multiplier, whose logic did not change.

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
ing    20,041    6,484    4      5,420     1,585    1
cls    1,142     392      2      647       227      2
pol    17,895    3,369    32     15,750    3,327    4
buf    10,585    1,946    192    5,060     1,361    24
qm     50,385    10,648   12     46,441    9,853    16
sch    26,533    6,632    2      26,785    6,629    2
dem    106,854   20,979   188    16,680    3,280    26
map    34,466    5,616    24     33,774    5,609    3
dba    51,256    11,972   18     72,883    18,407   9
tl     356,115   74,972   64     89,412    18,733   8
csr    15,540    3,026    1      6,761     1,426    1
stat   18,943    3,309    56     11,062    1,651    28
top    21,821    80       0      4,359     80       0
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
the previous tree. The figures after them are in Results above. The worst path
of each build is now elsewhere, in the timeline, with +280 ps and +298 ps.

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

We lay out the layout build unit by unit. At about 330,000 cells it is far
past the 40,000 cells that one run of the layout flow handles on our machines,
so each unit is synthesized on its own, with the parameters that its parent
passes at the layout size, and the stock OpenROAD flow for ASAP7 then
floorplans, places, builds the clock tree, routes, fills and extracts it.
``make pnr`` runs every unit in turn on three cores and ends with the results
table. It is not part of CI. ``make pnr-<unit>`` runs one unit, and
``make pnr-table`` prints the table from the reports that are there. Which
tool runs each step is in ``tools/README.rst``. The figures below were
measured on the tree of commit fbabe4f, on which every unit was synthesized
and laid out again, so they cover the storage and mapper changes. Eighteen
units ran at commit 609b5f8 or the one before it, which differ from fbabe4f
only in comments and in the utilization of ``stat`` and ``qm_adm``, and those
two ran at fbabe4f. ``buf``, ``tl_terminal`` and ``tl_delim`` were laid out
again on commit 684426d, after their RTL changed (see Results).

Each unit's folder under ``build/pnr`` keeps these files at fixed paths:

=========================== =================================================
path                        contents
=========================== =================================================
``<unit>/synth.v``          synthesized netlist, the flow's input
``<unit>/stages/``          synthesis stages, which guide the equivalence check
``<unit>/final.v``          routed netlist, without fillers and taps
``<unit>/flow/``            the flow's logs, reports and results
=========================== =================================================

Flow settings
~~~~~~~~~~~~~

The settings are in ``pnr/config.mk``, which takes the unit from the make
variable ``UNIT``, and the units and their parameters are in
``pnr/units.mk``.

- Two corners are timed, WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), on
  RVT cells. Repair and the final report work on both.
- The RAM macros, one for each model in ``rtl/ram/macros``, are listed in
  ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` and in the library lists of
  both corners. Their Liberty
  files describe one typical corner, so both corners time the macros at
  typical. The flow places the macros with the platform's halo of 10 um.
- After macro placement, ``pnr/macro_tracks.tcl`` moves each macro sideways
  by at most half an M5 pitch (24 nm), so that its column of M4 pins lies
  midway between two M5 tracks. In every RAM macro that the design uses but
  ``fakeregfile_32x46``, the pins end 24 nm short of the macro's own M4
  supply rails.
  Where a pin lay on or near an M5 track, the router reached it through a via
  whose M4 patch came within spacing of a rail. This move alone took
  ``dba_share`` from 204 violations at its register files to none in
  ``make pnr-dba_share``. A run of the flow up to routing with the pins
  centred on a track instead ended with 545.
- The core is square at 45% utilization. Some units get a larger core: those
  whose macros are tall next to their logic, so that the macros fit with
  their halos (``cls`` 17%, ``ing`` and ``csr`` 30%, ``pol`` 28%), the two
  timeline units with over 4,000 port bits, so that the pins fit on the edge
  (``tl_timeline`` 8%, ``tl_delim`` 25%). ``stat`` and ``qm_adm``, which had
  30% and 25% while their register files did not route, are back at 45%.
- Hold repair keeps a margin of 10 ps.

Constraints
~~~~~~~~~~~

``pnr/ask_unit.sdc`` gives each unit the clock and port budgets of the top
(see Constraints above). A fifth of the period is left outside the unit at
every input and output, and every port but ``clk`` has a minimum and a
maximum delay. Note that a path that crosses a unit boundary without a
register is budgeted as if both ends were registered. Such a path can miss
at the unit where it meets at the top, and it can meet at both units where
the whole path misses, so the unit results do not replace timing the top.

The only exception is the reset. The SDC cuts the paths from ``rst_n`` to
reset pins, as in synthesis, and the hook ``pnr/reset_recovery.tcl`` removes
that cut just before clock tree synthesis. From then on repair, routing and
the final report time recovery at the setup side and removal at the hold
side, with the buffered reset net and the propagated clock. The final report
writes the worst such paths to ``6_unit_reset.rpt``.

Criteria
~~~~~~~~

The hook ``pnr/unit_report.tcl`` runs at the end of the final report, on
parasitics extracted from the routed layout, and ``pnr/unit_table.py``
collects its figures. A unit passes when all of these hold:

- no negative setup or hold slack at WC or BC, worst or total;
- no design rule violation in the router's last report, nor in the router's
  check of the filled layout;
- no unrouted net (a signal net with two or more pins and no wire), and no
  open or dead end in the wiring check.

A missing report, a line that the script cannot read, or a unit that has not
run fails ``make pnr``.

Units
~~~~~

The units are those of ``ask_top``. The timeline (``ask_tl``), the
allocation engine (``ask_dba``) and the queue manager (``ask_qm``) are each
past 40,000 cells, and no parameter brings them below it. Fewer allocation
IDs shrink the arrays below the macro threshold, so they become flops and the
unit grows. The engine with 16 terminals in place of 128 is still 44,670
cells.

==================================== =========================== ========
``make pnr-synth-<unit>``            ``PNR_PARAMS_<unit>``       cells
==================================== =========================== ========
``tl``, layout size                  256 allocation IDs          90,059
``tl``                               128 allocation IDs          89,752
``tl``                               64 allocation IDs           127,675
``dba``, layout size                 256 IDs, 128 terminals      73,162
``dba``                              256 IDs, 16 terminals       44,670
``dba``                              128 IDs, 128 terminals      91,059
``qm``, layout size                  1,024 cells                 46,050
``qm``                               512 cells                   46,143
``qm``                               256 cells                   57,487
==================================== =========================== ========

We therefore lay out their submodules as units of their own, at the layout
size. This leaves two parts of the design without a layout: the timeline's
own logic (about 38,600 cells, the whole timeline less its three
submodules), which holds the burst walkers and the grant stream, and the
allocation engine's own logic (about 2,700 cells). The top's merging of
configuration responses and status bits is not laid out either.

The units, their parameters and their size after synthesis on the tree of
the results below (``make pnr-synth-<unit>``, part of ``make pnr-<unit>``)
are:

=============== ============================================= ======= ================================
unit            parameters                                    cells   macros
=============== ============================================= ======= ================================
``tl_timer``                                                  322
``cls``         ``NUM_PORTS=1 NUM_POLICERS=512``              953     2 ``fakeram7_2048x39``
``dba_grant``   ``ALLOCS_PER_PORT=256 NUM_TERMS=128``         2,170
``dba_tally``   ``NUM_PORTS=1 NUM_TERMS=128``                 2,779
``ing``         ``PORT=0``                                    6,005   1 ``fakeram7_256x256``
``csr``         ``NUM_PORTS=1 ALLOCS_PER_PORT=256``           7,176   1 ``fakeram7_256x256``
                ``NUM_POLICERS=512 NUM_CELLS=1024``
``buf``         ``NUM_PORTS=1 NUM_CELLS=1024``                7,899   16 ``fakeram7_256x256``,
                                                                      8 ``fakeregfile_128x64``
``tl_timeline``                                               8,409
``stat``        ``NUM_PORTS=1 ALLOCS_PER_PORT=256``           10,776  24 ``fakeram7_256x256``,
                                                                      4 ``fakeregfile_128x64``
``tl_terminal`` ``PORT=0``                                    15,145
``pol``         ``NUM_POLICERS=512``                          15,252  4 ``fakeram7_256x256``
``qm_adm``      ``NUM_CELLS=1024``                            18,884  2 ``fakeram7_256x32``,
                                                                      2 ``fakeregfile_128x64``
``dba_share``   ``NUM_PORTS=1 ALLOCS_PER_PORT=256``           20,069  2 ``fakeregfile_128x64``
                ``NUM_TERMS=128``
``dba_cut``     ``NUM_TERMS=128 MAX_FRAMES_LEFT=64``          20,378
``dba_place``   ``NUM_PORTS=1 ALLOCS_PER_PORT=256``           25,089  1 ``fakeram7_256x32``
                ``NUM_TERMS=128``
``sch``                                                       26,719  2 ``fakeram7_256x32``
``tl_delim``                                                  27,888
``qm_list``     ``NUM_CELLS=1024``                            28,319  12 ``fakeram7_256x32``
``dem``         ``NUM_PORTS=1 ALLOCS_PER_PORT=256``           16,557  24 ``fakeregfile_128x64``,
                                                                      2 ``fakeregfile_32x46``
``map``         ``NUM_PORTS=1 ALLOCS_PER_PORT=256``           33,919  1 ``fakeram7_256x256``,
                                                                      2 ``fakeregfile_128x64``
=============== ============================================= ======= ================================

Four units miss the clock in synthesis alone, where the netlist is timed
with ideal clocks and wires estimated from fan-out (``make pnr-synth-<unit>``):
``dem`` by 636 ps, ``dba_share`` by 189 ps, ``buf`` by 159 ps (536 ps on the
tree of this note) and ``map`` by 42 ps. ``dem``, ``dba_share`` and ``map``
meet after layout, with 291 ps to 759 ps of setup slack at WC (see Results
below), and ``buf`` met on the earlier tree but misses by 41.8 ps on this
one. We timed the synthesized netlists of ``buf`` and ``dem`` by hand
with OpenSTA to see why. Their worst paths end on nets where one small cell
drives many macro or flop pins, which layout buffers:

- ``dem``: from the input ``timer_dem_frame_start`` to ``wmask_in`` of the
  used-word register files (``u_estimate.g_used[0].u_used_ram``), with two
  X1 cells each driving 22 or 23 macro pins;
- ``buf``: from ``u_reclaim.tail_cell[0]`` back to itself, through a net of
  73 pins driven by an X1 flop and an X1 inverter.

Results
~~~~~~~

The table is the output of ``make pnr-table`` after ``make pnr-<unit>`` had
run for every unit, one after another on three cores. The five units that
had failed before (``stat``, ``dba_share``, ``buf``, ``map`` and ``dem``) ran
first. Cells are counted after layout, with the
clock tree, the repair and hold buffers and the tie cells, and without
fillers, decaps and taps. Area is theirs and the macros', in square microns,
and utilization is that area over the core. Slack figures are in
picoseconds, with WNS the worst negative slack (0 where every path meets) and
TNS the total. DRC counts the router's last report and its check of the
filled layout, and unrouted counts nets without wires and faults of the
wiring check.

=========== ===== ======== ====== ============ ============ =========== =========== ============ ============ =========== =========== === ======== ======
unit        cells area um2 util % WC setup WNS WC setup TNS WC hold WNS WC hold TNS BC setup WNS BC setup TNS BC hold WNS BC hold TNS DRC unrouted result
=========== ===== ======== ====== ============ ============ =========== =========== ============ ============ =========== =========== === ======== ======
tl_timer    431   58       53.7   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
cls         1808  6973     17.2   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
dba_grant   2770  388      51.9   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
dba_tally   3167  491      48.8   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
ing         8671  3983     31.8   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
csr         11486 4212     32.7   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
buf         18576 49014    46.0   -41.8        -41.8        -8.3        -10.6       0.0          0.0          0.0         0.0         0   0        missed
tl_timeline 14191 1518     11.2   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
stat        19899 70543    45.6   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
tl_terminal 17603 2707     48.5   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
pol         19446 13752    28.8   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
qm_adm      25119 4713     50.7   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
dba_share   25686 4024     51.5   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
dba_cut     22499 3464     47.8   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
dba_place   27104 4275     47.2   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
sch         32580 5640     49.8   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
tl_delim    35936 4485     29.3   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
qm_list     32800 9446     47.1   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
dem         25612 10150    48.8   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
map         52524 10370    53.7   0.0          0.0          0.0         0.0         0.0          0.0          0.0         0.0         0   0        met
=========== ===== ======== ====== ============ ============ =========== =========== ============ ============ =========== =========== === ======== ======

Every unit met every criterion in its first run on that tree. The timeline's
terminal rows were then read a cycle ahead and the buffer's free-list count
formed from its register, so ``tl_terminal``, ``tl_delim`` and ``buf`` were
laid out again on the tree of commit 684426d (the RTL of the other 17 units did not
change), and their rows above are from those runs. ``tl_terminal`` and
``tl_delim`` meet every criterion. ``buf`` misses setup at WC by 41.8 ps, on
the path from the scheduler's read command (input ``sch_buf_read[4]``, with
its port budget) into the free list's count (``g_free[1].u_free.free_ram_count``),
and hold at WC by 8.3 ps (TNS -10.6 ps), from a row input to a data RAM
macro. A second run gave the same figures, so ``make pnr-table`` fails on
``buf``. Its read command returns a cell to the free list in the cycle it is
taken, and that return is what a register would take off this path (see
the known issues in the README). The summary of the earlier runs gave its
slacks in the timer's seconds, which printed a negative slack of a few
picoseconds as zero. It now gives picoseconds, and the table counts a value
that rounds to minus zero as a miss. The 17 summaries of the earlier runs
print every slack as 0.0, never -0.0, so none of those units has a negative
slack. ``stat`` first met at 30% and ``qm_adm`` at 25%,
and the table shows their second runs, at 45%. The worst slack of each unit,
from the paths that the final report writes (``6_unit_setup.rpt`` at WC and
``6_unit_hold.rpt`` at BC), shows the margin that the WNS columns hide:

=========== ============= ============
unit        setup at WC   hold at BC
=========== ============= ============
tl_timer    +1976         +35
cls         +2129         +26
dba_grant   +1432         +28
dba_tally   +1280         +29
ing         +1345         +23
csr         +1234         +10
buf         -41.8         +11.3
tl_timeline +1255         +35
stat        +1090         +27
tl_terminal +1321         +36
pol         +698          +24
qm_adm      +1128         +21
dba_share   +759          +24
dba_cut     +1136         +39
dba_place   +1433         +15
sch         +584          +31
tl_delim    +701          +27
qm_list     +1163         +22
dem         +291          +30
map         +551          +27
=========== ============= ============

The tightest setup path is that of ``dem``, from its input
``timer_dem_frame_number[0]`` into ``g_bank[0].u_bank.charge_frame_s1``, with
291 ps to spare against the port budget. Hold repair leaves every unit above
its margin of 10 ps except ``csr``, whose worst hold path has 9.6 ps.

The register files now route clean. Before the macros were moved between the
M5 tracks, ``dba_share`` ended routing on this tree with 204 violations, all
at the pins of its two register files (``make pnr-dba_share``), and on the
previous layout tree ``stat`` ended with 219 and ``buf`` (1,734) and ``dem``
(2,395) stopped in routing, all around their register files.

The routed netlist (``final.v``) of every unit was proved equal to its RTL on
the same tree, first those of the five units that route for the first time
(``make eqcheck-<unit>``), then all 20 (``make eqcheck``, 0 of 20 without
a pass), and ``stat`` and ``qm_adm`` once more after their runs at 45%.
The routed netlists of ``buf``, ``tl_terminal`` and ``tl_delim`` from their
runs on the tree of commit 684426d were proved equal to its RTL as well
(``make eqcheck-<unit>``).

What was not run
~~~~~~~~~~~~~~~~

- The timeline's own logic, the allocation engine's own logic and the top's
  merging of responses and status bits, which belong to no laid-out unit.
- Timing across units. Each unit is timed against its port budgets only, and
  no top-level assembly or hierarchical timing was run.
- Design rule checks beyond the router's own (no KLayout DRC on the GDS), LVS,
  antenna checks beyond the flow's repair, and a review of the flow's IR
  drop figures.
- The macros at a slow or fast corner, since their Liberty files have one.
