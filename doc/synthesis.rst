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

Figures from ``make synth``. Area is in square microns and includes the
macros. Slack is setup slack, timed on the netlist with ideal clocks and wire
loads estimated from fan-out. Nets that reach 16 or more register or macro
pins are buffered in synthesis, so a bank address that drives 64 macros is
not timed as one bare net. The last row is the synthesis tool's own estimate
of the layout (placement wires, clock tree and port buffers).

=============================== ============== ==============
figure                          full build     layout build
=============================== ============== ==============
cells                           517,784        223,726
registers                       104,769        49,620
area                            693,696        121,311
``fakeram7_256x256``            172            22
``fakeram7_256x32``             72             27
``fakeram7_2048x39``            11             2
``fakeregfile_128x64``          294            38
worst setup slack               -436 ps        -286 ps
total negative slack            -27,851 ps     -3,553 ps
failing endpoints               191            23
slack by the layout estimate    +82 ps         +118 ps
=============================== ============== ==============

``make synth`` fails both builds, because it passes a build only when both
slacks are zero or better and every report is present. The two slacks
disagree because the estimate assumes sizing and buffering that layout has
yet to do. We close against the netlist timing with wire loads, so the
failing paths go back to the RTL. The whole target took 2 min 18 s on 8
threads.

The slack moves from run to run. Over three runs with these settings, made
while other units were being edited, the worst slack of the full build ranged
from -296 to -436 ps and that of the layout build from -140 to -286 ps. The
worst path was always in ``ask_tl``, so the table below ranks the paths
rather than fixing their margins.

The layout build has 223,726 cells, well above the 40,000 cells at which a
block is laid out unit by unit.

Failing paths
-------------

Nearly all failing endpoints lie in the burst timeline (``ask_tl``), in its
delimiter checker (``u_delim``) and its strobe and window logic
(``u_timeline``). The rest are in the policer (``u_pol``). The worst path to
each group of registers in the last run is:

========================================== ======= ======= ====================================
end                                        full    layout  start of the worst path
========================================== ======= ======= ====================================
``u_timeline.tl_framer_burst_terminal``    -436 ps -286 ps ``u_timeline.window_valid_q``
``u_timeline.tl_framer_burst_window``      -359 ps -256 ps ``u_timeline.window_valid_q``
``u_timeline.strobe_terminal_q``           -290 ps -179 ps ``u_timeline.strobe_valid_q``
``u_timeline.prime_valid_q``               -229 ps met     ``u_timeline.prime_terminal_q``
``u_timeline.prime_terminal_q``            -222 ps -21 ps  ``u_timeline.prime_terminal_q``
``u_delim.older_terminal_q``               -215 ps met     ``u_delim.older_terminal_q``
``u_delim.older_valid_q``                  -209 ps met     ``u_delim.older_terminal_q``
``u_pol.refill_s7``                        -176 ps met     ``u_pol.op_tag_s``
``u_delim.newer_terminal_q``               -146 ps met     ``u_tl.handed_valid_q``
``u_delim.s2_earlier_q``, ``s2_later_q``   met     -60 ps  ``u_delim.s1_prev_q``
``u_delim.due_q``                          -41 ps  met     ``u_delim.older_terminal_q``
``u_delim.newer_valid_q``                  -24 ps  met     ``u_delim.newer_terminal_q``
========================================== ======= ======= ====================================

The worst path of the full build is in ``g_port[0]`` and passes 53 cells. That
of the layout build passes 58. ``failing.txt`` in each report folder lists
every failing path cell by cell.

Most timeline paths come from one loop, repeated in five cursors (strobe,
window, prime, and the newer and older delimiter cursors). A cursor register
holds a terminal, and in one cycle the logic finds the lowest valid burst
above it among 128 terminals (``ask_tl_next``), reads that burst's start word
through a 128-way multiplexer, adds an offset and compares the sum with the
current word to decide whether the cursor moves. The delimiter cursors also
average two start words. The search and the 128-way read take most of the
period before the adder starts.

One way to cut the loop without moving any output cycle is to find each
cursor's next terminal and its start word one step ahead and hold them in
registers, so that the compare reads only registers. The ``s2`` registers of
the delimiter checker are not in a loop, but they take the same 128-terminal
search followed by a compare in one stage.

The policer path is the refill stage. The forwarding select
(``op_tag_s[6].fwd``) picks one of five bucket pairs through nets of about 25
loads, and the 58-bit sum of bucket and tokens is then compared with the
bucket size and clamped, all in one cycle. In an earlier run the first
multiply stage (``elapsed_s3`` to ``part_*_s1``) also missed, by up to 133 ps,
because each bit of ``elapsed_s3`` drives the partial products of both
multipliers through nets of 30 to 40 loads.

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
