Policer engine (ask_pol)
========================

The policer engine is built from two lanes of one pipeline. The VLAN lane
keeps ``NUM_POLICERS`` two-rate three-color contexts and the aggregate lane
keeps ``NUM_AGGREGATES`` of them, one for each terminal of each port
(``128 * NUM_PORTS``, which ``ask_top`` passes). Both lanes are instances of
``ask_pol_lane``, and ``ask_pol`` adds the color decision that joins them and
the result register.

Each lane runs two op slots in every four cycles. A frame op arrives from the
classifier in cycle ``I`` (2 mod 4) and its color leaves in ``I + 8``. The
aggregate lane takes the frame in the same cycle when the VLAN row's
``aggregate`` bit is set, at context ``cls_pol_op.agg``. A maintenance op
issues in each lane in every cycle ``M`` that is 0 mod 4. It carries a table
command of that lane when one is waiting and otherwise refreshes the next
context of a walk over the lane's contexts.

Every op, of either kind, refills its context to its own cycle, then does its
own work and writes the state back. Frame ops color and debit. A
configuration write installs the new row and clamps or fills. Refreshes and
table reads change nothing beyond the refill. Rates are 3.32 fixed point in
bytes per cycle, buckets are 24.32, and all arithmetic is exact integer
arithmetic with no rounding.

Ports
-----

=============================================== ===== =====================================================
port                                            dir   use
=============================================== ===== =====================================================
``timer_pol_now``                               in    cycle count, the op's time stamp and phase
``cls_pol_op_valid``, ``cls_pol_op``            in    frame op, only on phase 2 and after ``init_done``
``pol_qm_result_valid``, ``pol_qm_result``      out   exactly 8 cycles after the op
``csr_pol_cfg_req``, ``pol_csr_cfg_rsp``        both  tables 2 and 13 (configuration), 12 and 14 (state)
=============================================== ===== =====================================================

``pol_qm_result`` gives the final color, ``drop``, ``agg_red`` and the
frame's aggregate index ``agg``, which is passed on whether or not the frame
took its aggregate. A red frame without ``drop`` is the re-marked case, which
admission treats as yellow.

Lanes
-----

``ask_pol_lane`` holds everything that belongs to one set of contexts: the
clear after reset, its own table requests, the maintenance plan and refresh
walk, issue and forwarding, the configuration and state RAMs, stages 1 to 6,
the refill, clamp and debit of stage 7, the history and write-back, and its
table response. The multiply, saturation and forwarding therefore exist once
in the source. The lane is parameterized by its context count and its two
table numbers.

In stage 7 a lane does not choose a color. It reports whether each bucket is
short of the frame, its stored flag bit (``color_aware`` in the VLAN lane,
``enable`` in the aggregate lane) and ``red_drop``, and takes back the color
to debit by. The VLAN lane also carries ``dei`` and the aggregate index
through its op tags to stage 7.

Decision
--------

``ask_pol`` applies the rules of hierarchical policing to the two lanes'
stage 7, which hold the same frame:

- ``c1`` from the VLAN lane's short flags, ``color_aware`` and ``dei``;
- the entry color ``e``, yellow where ``c1`` is red and ``red_drop`` clear;
- ``c2`` from the aggregate's short flags and ``e`` when the aggregate is
  taken (the aggregate lane holds the frame and its ``enable`` is set), else
  ``e``;
- ``f``, the worse of ``c1`` and ``c2``, which is the result color and the
  VLAN lane's debit;
- the aggregate lane's debit, ``c2`` when taken and red (no debit) otherwise;
- ``drop`` and ``agg_red``.

A frame op on a disabled aggregate therefore refills and writes back the
aggregate without a debit, which no later op can tell from no op at all.

Pipeline
--------

Cycles are counted from the op's issue ``T``. Frame ops and maintenance ops
use the same stages, two cycles apart.

======== ===================================================================
stage    work
======== ===================================================================
``T``    state RAM read, configuration RAM read for a frame op, forwarding match
``T+1``  RAM data registered, elapsed time since a forwarded op
``T+2``  elapsed time ``d = t - last``, clamped at 2^31
``T+3``  eight partial products per rate (17 or 18 by 8 bits)
``T+4``  two partial sums of four products each
``T+5``  product, saturated at 2^56, and the forwarding select of the buckets
``T+6``  refill sum: buckets plus tokens, unclamped
``T+7``  clamp at ``CBS`` and ``PBS``, both debits and the short flags in each
         lane, the decision in ``ask_pol``, then the debit select, or clamp
         and fill for a configuration write
``T+8``  result and table response registered out
``T+9``  state RAM write-back
======== ===================================================================

A maintenance op is planned one cycle early, in ``M - 1``. Its configuration
read uses that cycle, and a configuration write stores the new row in ``M``
itself. The state RAM reads sit on phases 0 and 2, and the write-backs of
frame ops and maintenance ops fall on phases 3 and 1, so the one-port RAM
never sees two accesses in one cycle.

======= ========================= =========================================
phase   configuration RAM         state RAM
======= ========================= =========================================
0       write of a new row        maintenance read
1       idle                      maintenance write-back
2       frame read                frame read
3       maintenance read          frame write-back
======= ========================= =========================================

Forwarding
----------

An op reads its row in ``T`` and writes it in ``T + 9``, so up to four older
ops (issued at ``T - 2``, ``T - 4``, ``T - 6`` and ``T - 8``) may still owe a
write to the same row. At issue the op compares its context with those four
and picks the newest match.

- Rates need no forwarding. A configuration write stores its row at issue, so
  every later read of the configuration RAM already sees it.
- The time stamp of the newest match replaces ``last`` from RAM. Since every
  op's time is its own issue cycle, the elapsed time to the matching op is
  known at ``T + 1``, and ``T + 2`` only selects it.
- The buckets of the newest match replace those from RAM at ``T + 5``. The
  op issued at ``T - 2`` is in its last logic stage at that moment, and its
  result is taken before the register. The older three sit in a three-entry
  history that shifts on even cycles and also feeds the write-back. Because
  ``T + 5`` is odd, the history holds still until the choice is registered.

Because the product is exact and saturating refills compose, a refresh in
between two ops on a context never changes the second op's result.

RAMs
----

======================= ==================== ======= ======== ===================================================
RAM                     rows                 width   wrapper  content
======================= ==================== ======= ======== ===================================================
policer configuration   ``NUM_POLICERS``     120     1p       CIR, PIR, CBS, PBS, ``red_drop``, ``color_aware``
policer state           ``NUM_POLICERS``     144     1p       ``Tc``, ``Tp``, ``last``
aggregate configuration ``NUM_AGGREGATES``   120     1p       CIR, PIR, CBS, PBS, ``red_drop``, ``enable``
aggregate state         ``NUM_AGGREGATES``   144     1p       ``Tc``, ``Tp``, ``last``
======================= ==================== ======= ======== ===================================================

All four map to fakeram7_256x256 macros in synthesis. The ``fill`` bit acts on
the write and is not stored.

Table commands
--------------

The configuration bus carries one request at a time, and its table number
names the lane that serves it (2 and 12 the VLAN lane, 13 and 14 the
aggregate lane). ``ask_pol`` merges the two responses, and ``init_done`` is
set when both lanes have finished their clear. A request that appears in
``W + 1`` is applied by its lane's maintenance op at the first ``M >= W + 2``
with ``M mod 4 = 0``. The op refills the context to
``M`` at the old rates, then installs the new row and clamps ``Tc`` to the new
CBS and ``Tp`` to the new PBS, or sets both full when ``fill`` is set. The
acknowledge follows in ``M + 8``. Only one table op is ever in flight, so the
request stays on the bus until then and the clamp reads the new sizes
straight from it.

A read of the configuration table returns the stored row with ``fill`` as 0.
A read of the state table runs as a refresh of that context, so it returns
the buckets refilled to ``M``, with bits 15:0 of ``M`` as ``last``. A write to
a state table or an index at or above the lane's context count is answered
with ``error`` in ``W + 2`` and does nothing.

Reset
-----

After reset each lane writes zero to every row of its RAMs, one row per cycle,
which gives zero rates, zero sizes, empty buckets and ``last = 0``, and
leaves every aggregate disabled. ``init_done`` rises after the last row of the
VLAN lane, which has more rows, and each lane's maintenance ops start at the
slot after its own clear. A command that arrives during the clear waits for it. The classifier
sends no frame op before its own clear has finished, which takes at least as
long, and the checker asserts this.

The refresh walk of each lane touches every context once in four times its
context count of cycles when no table commands of that lane are waiting, far
inside the 2^31-cycle clamp. A VLAN
row that names a policer at or above ``NUM_POLICERS`` is refused by the
register block, so every frame op names a context of the build.

Assertions
----------

``ask_pol_check`` is bound to ``ask_pol`` and reads the lanes' internals
through their instances. For each lane it checks that state reads and writes
keep to their phases, that every op writes back its own row nine cycles
after issue, that every state read of a row with a pending write takes the
newest such op as its forwarding source, that stage 5 falls on odd cycles,
and that an op forwarded from two cycles back is in stage 7 at that moment.
It also checks that no debit color lets a bucket go below zero.

Across the lanes it checks that frame ops arrive only on phase 2 after
``init_done`` and leave exactly eight cycles later with their aggregate index,
that the aggregate lane issues only with the VLAN lane and only for a frame
with the ``aggregate`` bit and an index below ``NUM_AGGREGATES``, that both
lanes hold the same frame in stage 7, that an aggregate not taken is not
debited, and that ``agg_red`` is set only for a frame with the ``aggregate``
bit. On the configuration bus at most one lane claims and answers each
request, once, within 14 cycles, while the request is held.

Verification
------------

The unit testbench drives the configuration bus directly and checks every
color, drop flag, ``agg_red``, aggregate index and table read against an
exact integer model of the interface rules, including the decision of
hierarchical policing. The accuracy test also follows each context with an
ideal bucket in double precision at the exact real rate, debited like the
design. The counts below are from ``make`` of each test name, on this tree.

======================== ==================================================================== ========
test                     stimulus                                                             checks
======================== ==================================================================== ========
unit-pol-accuracy        six rates, 64 kb/s to 10 Gb/s, frames in every slot for 2 ms          780,145
unit-pol-hazard          frames in every slot on one context while its rates rise and fall    191,693
unit-pol-random          random rows, frames and table commands on four contexts              310,562
unit-pol-clamp           context idle across time jumps of 2^31 and more, and 200 idle times  2,283
                         of 2^16 to 2^20 cycles at random rates
unit-pol-reset           reset with ops and a command in flight, command in the next cycle    22,893
unit-pol-random-init     unit-pol-random from a random initial state                          310,562
unit-pol-agg-random      random rows and frames on four VLANs and three aggregates, with and  355,835
                         without the ``aggregate`` bit, color-aware and blind, drop and
                         re-mark, commands of all four tables and refused ones
unit-pol-agg-hazard      frames in every slot on two VLANs and two aggregates while one       119,128
                         aggregate's rates rise and fall and its ``enable`` toggles
unit-pol-agg-clamp       aggregate idle across time jumps of 2^31 and more, and 200 idle      2,286
                         times of 2^16 to 2^20 cycles, read back through table 14
unit-pol-agg-random-init unit-pol-agg-random from a random initial state                      355,835
======================== ==================================================================== ========

All ten passed. The aggregate tests require stimulus of their own kind, and
fail without it:

- in unit-pol-agg-random, frames that the aggregate turned red (15,876),
  dropped where the VLAN alone would not have (7,844) and turned yellow
  (711);
- in unit-pol-agg-hazard, aggregate ops at all four forwarding distances, and
  aggregate rows applied two cycles after a frame on the aggregate (860 with
  a falling PIR, 817 rising) and two cycles before one (783 and 842).

We also checked that the aggregate random test fails when the VLAN lane is
debited by ``c1`` instead of ``f`` (2,049 failures) and when a disabled
aggregate is taken (10,117 failures). These variants were not committed.

Worst difference between the design's buckets and the ideal bucket over
about 105 reads of each context in 2 ms:

========== ================ ================
rate       ``Tc`` (bytes)   ``Tp`` (bytes)
========== ================ ================
64 kb/s    9.5e-05          4.4e-05
1 Mb/s     8.2e-05          1.4e-06
10 Mb/s    1.4e-05          4.5e-05
100 Mb/s   6.0e-05          1.3e-04
1 Gb/s     5.3e-05          1.1e-04
10 Gb/s    1.4e-06          3.7e-06
========== ================ ================

The hazard test counts the distance between consecutive known ops on one
context and requires all four forwarding distances (2, 4, 6 and 8 cycles).
The clamp test jumps the cycle count given to the unit, because a real idle
time of 2^31 cycles is too long to simulate. Its shorter jumps are the only
stimulus that gives the high half of the elapsed time a value, because the
refresh walk returns to each context after about 4 x ``NUM_POLICERS`` cycles
(16,384 at the full size). They are therefore the only stimulus that carries
across the blocks of the final product sum.

Timing
------

The refill is spread over stages 6 and 7 so that no compare waits for a sum.
Stage 6 only adds, as a carry select over three blocks: the low and high
halves of the fraction and the whole bytes. The two upper blocks are summed
with and without a carry in, and the carry of the block below only selects.
Stage 7 computes the compare with the bucket size, both debits (from the sum
and from the size) and both compares with a new size side by side, and the
clamp then only selects among them.

Each multiplier holds the rate and two copies of the elapsed time in its own
input registers, one copy for each rate half, so every elapsed bit drives one
partial-product array. The copies carry the ``keep`` attribute, without which
synthesis joins them again. Each rate half is multiplied by each elapsed byte,
so no product is wider than 26 bits. The final sum in ``T+5`` is a carry
select as well: its low 16 bits are those of the low partial sum, the next 24
bits are one block, and the rest is summed with and without the carry. The
saturation test reads the selected high sum.

Synthesis spends spare time on area, mostly by building adders as ripple
chains, and it times against its own estimate of the layout. An adder whose
ripple form only just fits therefore moves with any change elsewhere in the
design. We saw this on three shapes:

- the plain 57-bit refill sum, which missed by 97 ps in the full build;
- the refill sum split only at the binary point, where the carry of the
  fraction ran on through a chain of gates across the whole bytes (+23 ps to
  +358 ps in the layout build, with no change to the policer);
- the products of 17 or 18 by 16 bits in ``T+3`` (+181 ps in the layout
  build).

The block sums of both carry selects carry the ``keep`` attribute, so that
synthesis builds each pair apart and the carries only select. The table gives
the least setup slack of each stage in the netlists of ``make synth``, before
and after these changes, which touched only the policer and the register
block. Both runs were made before the margin changes of the other units were
merged.

=============================== ============== ============== ============== ==============
stage                           full before    full after     layout before  layout after
=============================== ============== ============== ============== ==============
elapsed time (``T+2``)          +639 ps        +678 ps        +462 ps        +324 ps
partial products (``T+3``)      +292 ps        +686 ps        +181 ps        +691 ps
partial sums (``T+4``)          over +699 ps   +617 ps        +1,239 ps      +651 ps
final product sum (``T+5``)     +409 ps        +853 ps        +306 ps        +976 ps
refill sum (``T+6``)            +299 ps        +1,386 ps      +272 ps        +1,386 ps
=============================== ============== ============== ============== ==============

The engine gained 140 flops and about 1,200 cells in both builds with these
changes, and 131 (full) and 135 (layout) square microns of area.

Two lanes
~~~~~~~~~

The second lane adds one timing hazard. The VLAN lane's debit now depends on
the aggregate's short flags through ``c1``, ``e``, ``c2`` and ``f``, and the
debited buckets feed the forwarding select of stage 5 on their way to the
register of stage 6. Each lane therefore computes its three candidate results
(full debit, peak-only debit and refill) in parallel with the short flags,
and the debit color only selects among them.

The first build of the lanes moved the latest path elsewhere. In the
aggregate lane, synthesis placed the forwarding select of ``last`` ahead of
the 32-bit elapsed-time difference, behind a fan-out of 32, and built the
difference as a ripple chain, which left +232 ps. The time since a
forwarded op is now taken in stage 1, from the op's own time stamp and the
forwarded ``last``, so stage 2 only selects between two finished
differences.

We ran ``make pnr-synth-pol`` (``ask_pol`` alone at the layout size, 512
policers and 128 aggregates) on the tree before the change and after it, and
``make synth`` after it:

================================================ ============= =============
path                                             before        after
================================================ ============= =============
``make pnr-synth-pol``, worst                    +586 ps       +561 ps
``make pnr-synth-pol``, one lane to the other    none          +1,051 ps
``make synth``, worst ``u_pol`` path, full       not run       +578 ps
``make synth``, worst ``u_pol`` path, layout     not run       +617 ps
``make synth``, aggregate to VLAN stage 6, full  none          +605 ps
================================================ ============= =============

The worst paths after the change are the partial sums of the multipliers
and, in the full build, their partial products. The stage 6 register's worst
path in ``make pnr-synth-pol`` (+568 ps) starts at the configuration bus,
whose input budget is a fifth of the period, and ends through the clamp of a
configuration write. The elapsed time is no longer near the top (+657 ps to
+701 ps in ``make synth``). Every ``u_pol`` path keeps the 320 ps margin that
we aim for. The engine has 33,790 cells and 6,681 flops in the full build and
31,306 cells and 6,613 flops in the layout build, about twice the
single-lane engine. The aggregate RAMs add four ``fakeram7_256x256`` macros in
the full build and two in the layout build.

In ``make synth`` on the tree of the README, the worst ``u_pol`` path has
+634 ps in the full build and +589 ps in the layout build. The unit's layout
at the layout size (``make pnr-pol``, part of ``make pnr``) met every
criterion with its settings unchanged (utilization 28%): 41,640 cells after
layout, 22,227 um2 with the six macros, no DRC violation or unrouted net,
worst setup slack +1,021.0 ps at WC (a configuration bus input to the VLAN
lane's table response) and worst hold slack +31.4 ps at BC. The equivalence
check (``make equiv-pol``) proved the routed netlist equal to the RTL in
8 s.

Not built yet
-------------

The engine is complete for the current interface.
