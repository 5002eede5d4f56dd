Policer engine (ask_pol)
========================

The policer engine keeps ``NUM_POLICERS`` two-rate three-color contexts and
runs two op slots in every four cycles. A frame op arrives from the
classifier in cycle ``I`` (2 mod 4) and its color leaves in ``I + 8``. A
maintenance op issues in every cycle ``M`` that is 0 mod 4. It carries a
table command when one is waiting and otherwise refreshes the next context of
a walk over all contexts.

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
``csr_pol_cfg_req``, ``pol_csr_cfg_rsp``        both  tables 2 (configuration) and 12 (state)
=============================================== ===== =====================================================

``pol_qm_result`` gives green, yellow or red, and ``drop`` for red when the
policer's ``red_drop`` is set. A red frame without ``drop`` is the re-marked
case, which admission treats as yellow.

Pipeline
--------

Cycles are counted from the op's issue ``T``. Frame ops and maintenance ops
use the same stages, two cycles apart.

======== ===================================================================
stage    work
======== ===================================================================
``T``    state RAM read, configuration RAM read for a frame op, forwarding match
``T+1``  RAM data registered
``T+2``  elapsed time ``d = t - last``, clamped at 2^31
``T+3``  eight partial products per rate (17 or 18 by 8 bits)
``T+4``  two partial sums of four products each
``T+5``  product, saturated at 2^56, and the forwarding select of the buckets
``T+6``  refill sum: buckets plus tokens, unclamped
``T+7``  clamp at ``CBS`` and ``PBS``, then color and debit, or clamp and fill
         for a configuration write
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
  known at ``T + 2``.
- The buckets of the newest match replace those from RAM at ``T + 5``. The
  op issued at ``T - 2`` is in its last logic stage at that moment, and its
  result is taken before the register. The older three sit in a three-entry
  history that shifts on even cycles and also feeds the write-back. Because
  ``T + 5`` is odd, the history holds still until the choice is registered.

Because the product is exact and saturating refills compose, a refresh in
between two ops on a context never changes the second op's result.

RAMs
----

============= ================== ======= ======== ===================================================
RAM           rows               width   wrapper  content
============= ================== ======= ======== ===================================================
configuration ``NUM_POLICERS``   120     1p       CIR, PIR, CBS, PBS, ``red_drop``, ``color_aware``
state         ``NUM_POLICERS``   144     1p       ``Tc``, ``Tp``, ``last``
============= ================== ======= ======== ===================================================

Both map to fakeram7_256x256 macros in synthesis. The ``fill`` bit acts on the
write and is not stored.

Table commands
--------------

A request that appears in ``W + 1`` is applied by the maintenance op at the
first ``M >= W + 2`` with ``M mod 4 = 0``. The op refills the context to
``M`` at the old rates, then installs the new row and clamps ``Tc`` to the new
CBS and ``Tp`` to the new PBS, or sets both full when ``fill`` is set. The
acknowledge follows in ``M + 8``. Only one table op is ever in flight, so the
request stays on the bus until then and the clamp reads the new sizes
straight from it.

A read of the configuration table returns the stored row with ``fill`` as 0.
A read of the state table runs as a refresh of that context, so it returns
the buckets refilled to ``M``, with bits 15:0 of ``M`` as ``last``. A write to
the state table or an index at or above ``NUM_POLICERS`` is answered with
``error`` in ``W + 2`` and does nothing.

Reset
-----

After reset a walk writes zero to every row of both RAMs, one row per cycle,
which gives zero rates, zero sizes, empty buckets and ``last = 0``.
``init_done`` rises after the last row, and maintenance ops start at the next
slot. A command that arrives during the clear waits for it. The classifier
sends no frame op before its own clear has finished, which takes at least as
long, and the checker asserts this.

The refresh walk touches every context once in ``4 * NUM_POLICERS`` cycles
when no table commands are waiting, far inside the 2^31-cycle clamp. A VLAN
row that names a policer at or above ``NUM_POLICERS`` is refused by the
register block, so every frame op names a context of the build.

Assertions
----------

``ask_pol_check`` checks that frame ops arrive only on phase 2 after
``init_done`` and leave exactly eight cycles later, that state reads and
writes keep to their phases, and that every op writes back its own row nine
cycles after issue. It also keeps its own list of pending write-backs and
checks that every state read of a row with a pending write takes the newest
such op as its forwarding source, that stage 5 falls on odd cycles, when the
history holds still, and that an op forwarded from two cycles back is in
stage 7 at that moment. On the configuration bus it checks one
acknowledge per request, within 14 cycles, while the request is held.

Verification
------------

The unit testbench drives the configuration bus directly and checks every
color, drop flag and table read against an exact integer model of the
interface rules. The accuracy test also follows each context with an ideal
bucket in double precision at the exact real rate, debited like the design.

==================== ==================================================================== ========
test                 stimulus                                                             checks
==================== ==================================================================== ========
unit-pol-accuracy    six rates, 64 kb/s to 10 Gb/s, frames in every slot for 2 ms          469,105
unit-pol-hazard      frames in every slot on one context while its rates rise and fall    129,241
unit-pol-random      random rows, frames and table commands on four contexts              205,474
unit-pol-clamp       context idle across time jumps of 2^31 and more, and 200 idle times  2,193
                     of 2^16 to 2^20 cycles at random rates
unit-pol-reset       reset with ops and a command in flight, command in the next cycle    15,349
unit-pol-random-init unit-pol-random from a random initial state                          205,474
==================== ==================================================================== ========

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

The elapsed time is the engine's latest path after the change. Its stage is
a 32-bit difference and the clamp at 2^31, and its logic did not change, but
it fell by 138 ps in the layout build. The latest ``make synth``, on the
merged tree, gives it +604 ps in the full build and +334 ps in the layout
build, and it is still the engine's latest path there (see the synthesis
note, Results). It is the first candidate for a split if it falls further.
The engine gained 140 flops and about 1,200 cells in both builds, and 131
(full) and 135 (layout) square microns of area.

Not built yet
-------------

The engine is complete for the current interface.
