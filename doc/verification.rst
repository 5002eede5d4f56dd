Top-level verification of the frame path and registers
=======================================================

The top-level testbench drives a Verilated ``ask_top`` from C++ and checks it
against a transaction-level model written from the interface specification
alone. The model never reads design state. It takes the events seen at the
ports (framer words with their cycle, the write cycle ``W`` of every AXI4-Lite
write, and the cycle ``U`` of every first uplink beat) and applies the timing
rules of the specification to decide each frame's verdict, color, admission
and uplink order. Every byte that leaves on the uplink is compared with the
model's copy of the frame after re-marking.

Testbench
---------

The model sits in ``dv/model`` as one class per step, so that a grant-path
model can later be added beside it:

* ``FrameModel`` assembles framer words per port, applies the ingress checks
  in the specified order, computes the frame slot ``S``, and runs the VLAN
  lookup at ``S``, the policer op at ``S + 2``, admission at ``S + 12`` and the
  join to the scheduler at ``S + 16``.
* ``PolicerModel`` keeps each context in exact integer arithmetic (128-bit
  products) and applies configuration rows at their maintenance op ``M``.
  The frame model holds two of them, the VLAN policers and the aggregates
  (see Top-level verification of hierarchical policing).
* ``AdmissionModel`` keeps green and yellow depths per queue and group and the
  admitted cell count, with releases applied four cycles after ``U``.
* ``SchedulerModel`` keeps one list per level with deficits, and the frame
  model makes one selection ahead, gated by ``U + 1``.
* ``egress_bytes`` strips the FCS and rewrites the outer tag control word.
* ``RegisterModel`` holds every register and table row, predicts OKAY or
  SLVERR and read data, and forwards settings to the frame model.

The harness in ``dv/top`` evaluates both clock edges every cycle. Inputs are
driven while ``clk`` is high, outputs are sampled after the falling edge, and
the model is stepped before the rising edge that ends the cycle. Its agents
are:

* one framer per port, at most one word per cycle, or one in four cycles at
  the low rate, with hooks for queue and delimiter reports between frame words;
* an uplink MAC with four ``tready`` modes (always, line rate at 10 or 25 Gb/s,
  random, stalled), which also checks ``tkeep``, ``tlast``, beat stability under
  backpressure, and that no first beat is presented while the pacer credit,
  computed from the observed handshakes, is negative;
* an AXI4-Lite master that runs the write and read channels independently,
  can start a read and a write in one cycle, queues accesses back to back,
  optionally drives random ``bready`` and ``rready``, and checks that ``bvalid``
  rises at ``W + 1`` and ``rvalid`` at ``AR + 1`` and that no address handshake
  is taken while a response is pending.

Every cycle the harness also checks ``frame_start`` against the cycle count.
An assertion in a bound checker module is counted as a failure of the test.
Each failure prints one line with its cycle, the expected value and the seen
value. A test ends with a closing line of checks, failures and cycles, and
exits non-zero on any failure, when nothing was checked, or when its cycle
watchdog ends it.

Running
-------

Each test is a make target listed in ``TOP_TESTS`` by ``dv/top/top.mk``:

.. code-block:: sh

   make test-run UNIT_TESTS= TOP_TESTS="top-regs top-random-1"

The binary takes ``+test=NAME`` and ``+seed=N``. Appending
``$(call SIM_RANDOM_INIT,N)`` to a run line starts the design from a random
initial state, and the targets ending in ``-rinit`` and ``top-reset`` do so.
The layout-size targets use a second binary built with ``-f $(LAYOUT_F)``
and the sizes of that build (one port, 256 allocation IDs, 512 policers and
1,024 cells). The grant tests of ``dv/top/grant.mk`` run on the same
full-size binary as the others.

``make test`` runs every test in ``UNIT_TESTS`` and ``TOP_TESTS`` with ``make
-k -j$(JOBS)``, and ``JOBS`` defaults to the number of cores. Under a make that
shares its job slots, such as ``make ci-steps`` in CI, the sub-makes take their
jobs from those slots instead. Make starts the tests in the order of
``dv/test_seconds.txt``, longest first, so that a long test never starts last
and holds up the end of the run. A test that is not in that file yet is placed
as if it took 300 s. Every test binary is built before the first test starts,
the two top-level binaries first, because make would otherwise start the tests
further down the list while a long test waits for its binary, and come back to
it only at the end. ``dv/run_test.sh`` writes the wall seconds and the processor
seconds (user and system time) of every test beside its result and log, and
the summary prints both sums before its closing line. ``make test-seconds``
rewrites the order file from the processor seconds of the last run, and a test
that did not run keeps its earlier figure. We order by processor time because
it moves far less than wall time when the machine is shared.

The fixed and assured service check runs as three tests, split by the longest
interval they draw. The earlier single test ran 2.8 million cycles of the full
build, because its 64-frame intervals need 64 frames of the block whatever the
other intervals do, and nearly all of its time went into simulating the design
(see Run time below). A shorter window or a smaller build is therefore the only
way to shorten a run.

- ``top-grant-intervals-assured-short`` draws intervals of 1 to 16 frames on
  the four ports of the full build, at both rates and with quiet windows, and
  checks an 18-frame window.
- ``top-layout-intervals-assured`` draws intervals of 1 to 64 frames on the one
  port of the layout build at 9.95328 Gb/s and checks a 66-frame window. That
  build simulates about three times as many cycles per processor-second as the
  full build.
- ``top-layout-intervals-low-rate`` does the same at 2.48832 Gb/s with
  a quiet window of 300 words in every frame.

In each, the first six IDs of a port take the longest interval and open
together in the first frames of the window, so that they clip. Note that
intervals of 32 and 64 frames are checked on one port of the layout build
only, not on the four ports of the full build.

Run time
--------

CI runs the proofs, the tests, coverage and mutants side by side under ``make
ci-steps``, which ``.ci/run`` starts with as many job slots as cores. The
sub-makes of the four steps take their jobs from those slots, so the cores stay
busy until the last step ends and no more jobs run than there are cores. The
proofs start first with a sub-make of their own (two jobs, or one on two
cores), so that their 480 s limits run out early. The top-level binaries are
built first in ``make test`` and ``make coverage``, and coverage no longer waits
for the tests. Lint and the synthesis front end run while the steps start.

Nearly all of a top-level test's time went to the bound checkers. With every
checker bound, ``top-grant-strobes`` (311,148 cycles) took 77 processor-seconds
in the simulator, and 2.4 to 4.4 s with none bound. The cost was in what the
assertions sample, not in their number: an assertion that takes ``$past`` or
``$stable`` of a design signal, indexes a whole table or waits through a
``##N`` sequence makes the simulator keep that value on every clock (see
*Tools*, Steps, in ``tools/README.rst``). The checkers now take past values
from registers of their own, look up single bits of their tables outside the
assertion and check sequences against short histories cleared by reset. Every property keeps
its condition, cycle, label and message. The rewritten sequences were compared
with the originals in Verilator on 200,000 random cycles with random resets
and failed on the same cycles. ``top-grant-strobes`` now takes about 7 s.

Coverage runs only the tests that ``make coverage-select`` keeps (see *Code
coverage*, Choice of runs), because the Verilator coverage build gained little
from the checker change (62 s against 66 s for ``top-grant-strobes``).

=========================================== ============================================ ============================
run                                         measured by                                  result
=========================================== ============================================ ============================
``.ci/run`` on 8 cores                      ``.ci/run`` in a clean clone, ``env -i``     8 min 53 s, 47 core-minutes
``.ci/run``, 2 cores                        the same, pinned to two cores (``taskset``)  27 min 41 s, 48 core-minutes
the 180 runs of ``make test``               ``make test`` in the 8-core run              529 processor-seconds
the 26 runs of ``make coverage``            ``make coverage`` in the 8-core run          115 processor-seconds
the proofs and twins                        ``make formal`` in the 2-core run            about 18 minutes, 8 of them
                                                                                         in the whole-engine check's
                                                                                         480 s limit
=========================================== ============================================ ============================

The share proof took 123 s in the 2-core CI run of this tree and 321 s in
one on an earlier tree. The formal note lists five runs of 252 s to 479 s
(*Formal proofs at small sizes*, Results). On two cores the proofs run one after another and end last.

Reading of the specification
----------------------------

Where the interface specification is silent or ambiguous we read it as
follows:

* Cycle 0 is the first cycle in which ``rst_n`` is high. The testbench
  releases ``rst_n`` just after a rising edge, so the edge that ends cycle 0 is
  the first to sample it high.
* A write outside a field's legal range is judged on the field's bits only.
  Bits outside the listed fields are ignored, as for any other write.
* ``IRQ_ENABLE`` holds bits 27:0, the same bits as ``IRQ_STATUS``, in every
  build. Only ``IRQ_STATUS`` keeps the bits of missing ports at zero.
* Frame lengths in the scheduler's deficit count include the FCS, like every
  other length in the specification.
* Frames sent before ``init_done`` are untagged and take default VID 0, which
  the cleared membership range 0 to 0 admits, so they are dropped as invalid
  VLAN rather than as not a member.
* A group scaling row with ``Up > 0`` and ``Up <= Lo`` is refused by its
  owner, so ``TBL_CMD`` is answered OKAY and ``STATUS.table_error`` is set when
  the command completes. The row keeps its old value. A command answered
  SLVERR leaves ``table_error`` as it was, and an accepted one clears it. We
  check ``table_error`` only once ``table_busy`` has been seen low.
* A counter command written before ``init_done`` still has ``stat_busy`` set
  two cycles later, because it waits for the counters to be cleared.
* Membership, admission and scheduling rows are written only while no frame
  is near its decision, because their timing is only bounded to eight cycles.
* The pacer credit of the next cycle is ``min(credit + rate - debit, rate)``,
  so the cap is applied after the debit of a first-beat handshake. The credit
  checked for a first beat is the value held during its cycle.
* The truncation test cannot name a frame at its first beat, so it skips the
  pacer check and checks order per queue by admission cycle instead of the
  exact selection order.
* Queue reports for disabled allocation IDs are counted in
  ``REPORTS_IGNORED`` whatever their frame tag.
* Cells held for a runt or by a frame that has left are back on the free
  lists within 64 cycles of the last framer word or uplink beat.
* ``FREE_CELLS`` is expected to stay at or above ``RESERVE_CELLS`` in
  ``top-yellow-flood`` only. There the yellow limit stops admission near
  6,600 cells, well below the 7,424 that admission allows, and the frames
  still being received hold far fewer cells than the difference.

Tests
-----

============================= ================================================================ ===========================
test                          what it checks                                                   covers
============================= ================================================================ ===========================
``top-regs``                  reset values, every read-write register with four patterns,      register map, AXI4-Lite
                              legal ranges, unmapped and read-only addresses, byte strobes,    timing, W1C and ``irq``
                              back-to-back accesses, a read and a write in one cycle, every
                              table row format, read-only tables, bad table numbers and
                              indices, busy commands, an access in cycle 0, a table command
                              before ``init_done``, W1C bits and ``irq``, ``FRAME_NUMBER``,
                              VLAN rows naming a policer beyond the build and group scaling
                              rows with ``Up <= Lo`` (response, ``table_error``, row kept),
                              empty drift and ranging queues, counter snapshots of unused
                              rows, counter rows out of range, a counter command and an
                              index write while ``stat_busy`` is set, shadow read-back across
                              an apply, staged tables written in three applies, the aggregate
                              config and state tables (staged rows, read-only state, indices
                              from ``128 * NUM_PORTS`` refused, table 15 unknown), the VLAN
                              row's ``aggregate`` bit, per-aggregate counter rows and
                              ``STAT_CMD`` table 3 refused
``top-regs-rinit``            the same from a random initial state                             control state is reset
``top-line-rate``             four ports of back-to-back 64-byte frames over 64 contexts,      line-rate target
                              every frame decided, measured decisions per second
``top-line-rate-one-context`` the same with every frame on one context and red drops           line-rate target, R4
``top-policer-rewrite``       frames on all four ports in consecutive slots of one context     R4, policer forwarding
                              while its row is rewritten up and down through staged rows and
                              commits, every rewrite's ``M`` two cycles before a frame op,
                              colors seen in DEI, policer state rows against the model
``top-tags``                  802.1Q, 802.1ad S+C and S only, untagged, unknown TPID,          parsing, membership,
                              membership misses, empty ranges, invalid VLAN rows, PCP          classification
                              re-mark, oversize, jumbo frames with ``MAX_LENGTH`` 9,600
``top-errors``                runt floods beside good frames on every port, FCS errors after   R6, error counters, reclaim
                              cells were written, oversize, start inside an open frame,
                              stray words, a disabled port, ``FREE_CELLS`` back to full
``top-truncation``            ``RESERVE_CELLS`` 0 and a stalled uplink until the free lists    truncation, cell
                              run dry, then order, bytes and counts of what leaves, and        conservation
                              ``FREE_CELLS`` back to full
``top-uplink``                random ``tready``, eight queues over four levels with DRR        scheduler, re-marking,
                              pairs, PCP and DEI re-mark, color-aware policers, both uplink    pacer, admission rows
                              rates with the MAC at line rate, then levels, quanta and
                              thresholds rewritten while every queue is backlogged
``top-uplink-rate``           one backlogged queue of 64-byte frames with ``tready`` always    pacer rate
                              high, mean spacing of frame starts at most 0.05 cycles above
                              the pacer's 8.361 cycles at 25 Gb/s and 20.902 at 10 Gb/s
``top-reset``                 reset in mid-traffic with accesses in flight and a commit        reset behaviour
                              armed, then a frame and an access in cycle 0, registers and
                              ``COMMIT_STATUS`` at reset values, then checked traffic
``top-random-1``, ``-2``      uneven port arrivals (back to back, sparse, low rate), random    R1
                              ``tready``, finite policers and tight admission, queue and
                              delimiter reports between frame words, exact check
``top-random-config-3``       the same with VLAN rows rewritten and policer rows committed     R1, R4
                              in mid-traffic
``top-random-rinit-4``        the same from a random initial state                             R1
``top-layout-regs``           the register test on the layout build, with 128 aggregates       layout build
``top-layout-random``         a short random test on the layout build                          layout build
``top-yellow-flood``          64-byte yellow frames from four ports into eight queues (empty   S2, admission counts cells
                              committed buckets, or DEI on color-aware policers), yellow
                              alpha 3, thresholds of 128 KiB, ``RESERVE_CELLS`` at reset, the
                              uplink slower than the arrivals, then green frames for an empty
                              queue at level 7, ``FREE_CELLS`` polled against the reserve
``top-head-meets-admit``      one queue near empty, its head held by ``tready`` and released   release meeting admission
                              so that a second frame's ``A`` falls at ``U + 4`` down to
                              ``U - 1``, bound first by the queue threshold and then by the
                              cells above the reserve, every offset seen with a pair that
                              does not fit beside the head
``top-runt-flood``            back-to-back runts of 16 to 60 bytes and one-word runts on       R6, runt staging, reclaim
                              every port for over 20,000 cycles between good frames of 64 to
                              1,518 bytes, ``RUNT_DROPS`` against the runts sent,
                              ``FREE_CELLS`` full 64 cycles after the last event
``top-vlan-write-race``       VLAN row writes timed so that lookups fall at ``S = W + 1`` to   VLAN write meeting a lookup
                              ``W + 4``, each at least twice for a row turning invalid and
                              for one turning valid again, valid rows differing in queue
                              and re-marking
``top-layout-policer-index``  VLAN rows naming policer 512, 513, 612 and 4,095 on the layout   VLAN policer range
                              build, valid and invalid, over a written row and an empty one,
                              then 511, 256 and 0, with the response, ``STATUS.table_error``
                              and the row read back after every command
============================= ================================================================ ===========================

Every frame test ends by comparing all drop counters, the frame-path bits of
``IRQ_STATUS`` and ``FREE_CELLS`` with the model, and by reading the depth
rows of the queues and groups it used.

Status
------

Results on the design as of this note:

============================= ======= ========================================================
test                          result  note
============================= ======= ========================================================
``top-regs``                  PASS
``top-regs-rinit``            PASS
``top-line-rate``             PASS    77.76 Mframes/s decided, no loss
``top-line-rate-one-context`` PASS    77.76 Mframes/s decided, no loss
``top-policer-rewrite``       PASS
``top-tags``                  PASS
``top-errors``                PASS
``top-truncation``            PASS
``top-uplink``                PASS
``top-uplink-rate``           PASS    64-byte frames 8.36 cycles apart at 25 Gb/s and 20.90
                                      at 10 Gb/s
``top-reset``                 PASS
``top-random-1``, ``-2``      PASS
``top-random-config-3``       PASS
``top-random-rinit-4``        PASS
``top-layout-regs``           PASS
``top-layout-random``         PASS
``top-yellow-flood``          PASS    at most 6,620 cells admitted of 7,424, lowest
                                      ``FREE_CELLS`` 1,562, all 800 green frames out
``top-head-meets-admit``      PASS    each offset 12 times, at least 4 of them with a pair
                                      that fits only once the head is released
``top-runt-flood``            PASS    4,608 runts, 343 good frames out
``top-vlan-write-race``       PASS
``top-layout-policer-index``  PASS    every refused row gets SLVERR and stays unchanged, 511
                                      is accepted, ``STATUS.table_error`` as it was
============================= ======= ========================================================

Earlier runs found three faults that are now fixed: ``IRQ_ENABLE`` kept bits
31:20, ``RESERVE_CELLS`` refused legal field values when upper bits were set,
and a frame decided before ``init_done`` fired an assertion in the queue
manager's checker after a reset in mid-traffic.

Aggregate lane targets
----------------------

These tests measure the two per-lane targets of hierarchical policing at the
top level and check an aggregate's enable and its reset. Every VLAN row in
them sets ``remark_dei``, so a frame leaves with DEI clear exactly when its
final colour is green. Each test ends by reading the policer and aggregate
state rows it used, the per-VLAN and per-aggregate counter rows and the drop
counters, and compares all of them with the model. The targets are in
``dv/top/aggregate_targets.mk`` and the tests in
``dv/top/test_aggregate_targets.cpp``.

============================== ================================================================ ==========================
test                           what it checks                                                   covers
============================== ================================================================ ==========================
``top-agg-line-rate``          four ports of back-to-back 64-byte frames, 2,000 a port, all     line-rate target, both
                               on one VLAN context that re-marks red, each port's frames on     lanes
                               one terminal's aggregate near the port's rate, red drop on two
                               aggregates and re-mark on the others, every frame decided, and
                               a per-VLAN and a per-aggregate row read every 2,000 cycles under
                               traffic against the frames with ``A <= W + 4``, so that a
                               decision one cycle late fails
``top-agg-line-rate-many``     the same over 64 VLANs and 16 terminals a port, one VLAN in      line-rate target, both
                               eight without its ``aggregate`` bit                              lanes
``top-layout-agg-line-rate``   ``top-agg-line-rate`` on the layout build (one port, 128         layout build
                               aggregates)
``top-agg-accuracy``           22 VLAN contexts and 22 aggregates at 11 rates from 64 kb/s to   accuracy target, both
                               10 Gb/s (1, 3 and 10 a decade, with 256 kb/s), each rate once    lanes
                               as CIR and once as PIR in each lane, debited by frames of 64 to
                               1,518 bytes for 2 ms, then every state row against an ideal
                               bucket and the model
``top-agg-commit-enable``      eight commits that disable and enable each port's aggregate,     enable by commit, rate
                               raise and lower its rates and fill it, with frames on both       change of an aggregate
                               sides of each row's ``M`` and frames of a terminal whose
                               aggregate stays disabled
``top-agg-reset``              reset in mid-traffic with aggregates active, twice, the second   reset of the aggregates
                               time with an aggregate row staged and a commit armed, an
                               access in cycle 0 and an aggregate state read before
                               ``init_done``, then every aggregate config and state row and
                               every VLAN row read back, then checked traffic
============================== ================================================================ ==========================

The ideal bucket of ``top-agg-accuracy`` is a real-valued twin of each
context, refilled in double precision from the exact rate in bits per second
rather than from its 32-bit fraction. It takes its own colour decisions by the
rules of Hierarchical policing, and every one must agree with the model's. We
form the ideal bucket as the policer unit bench does (``unit-pol-accuracy``).

- The second rate of each context is 1.5 times the first, because a PIR of
  20 Gb/s does not fit the 35-bit rate field.
- Contexts up to 100 Mb/s start full and are debited faster than they
  refill, and the first frame of each is 1,518 bytes. Faster contexts start
  empty. Every bucket size is 16,000,000 bytes, which no
  context reaches in 2 ms, so a clamp never hides an error.
- Each state row is read at least 622,080 cycles after the maintenance op
  that installed its row, and the ideal bucket is refilled to the op cycle of
  the read.

Results on the design as of this note:

============================== ======= ========================================================
test                           result  note
============================== ======= ========================================================
``top-agg-line-rate``          PASS    77.76 Mframes/s decided, 0 lost of 8,000, 316 red
                                       drops, 632 frames turned red by an aggregate, 16 pairs
                                       of rows read under traffic
``top-agg-line-rate-many``     PASS    77.76 Mframes/s decided, 0 lost of 8,000, 602 red
                                       drops, 834 frames turned red by an aggregate, 16 pairs
                                       of rows read under traffic
``top-layout-agg-line-rate``   PASS    19.44 Mframes/s decided, 0 lost of 2,000, 158 frames
                                       turned red by an aggregate
``top-agg-accuracy``           PASS    worst error 1.40e-4 bytes in each lane, 6,281 frames,
                                       no colour apart from the ideal's
``top-agg-commit-enable``      PASS    3,070 frames, 1,303 of them through an aggregate
``top-agg-reset``              PASS
============================== ======= ========================================================

The worst error of ``top-agg-accuracy`` per rate, in bytes, is the larger of
the ``Tc`` and ``Tp`` errors over the two contexts at that rate:

========== ========== ==============
rate       VLAN lane  aggregate lane
========== ========== ==============
64 kb/s    1.30e-4    1.30e-4
256 kb/s   8.61e-5    8.61e-5
1 Mb/s     9.91e-5    9.91e-5
3 Mb/s     9.10e-5    9.10e-5
10 Mb/s    1.24e-4    1.24e-4
30 Mb/s    1.25e-4    1.25e-4
100 Mb/s   1.27e-4    1.27e-4
300 Mb/s   1.40e-4    1.40e-4
1 Gb/s     1.26e-4    1.26e-4
3 Gb/s     9.13e-5    9.13e-5
10 Gb/s    1.03e-4    1.03e-4
========== ========== ==============

The two lanes hold the same pairs of rates, so their errors match. We did not
run the accuracy test on the layout build.

Top-level verification of the grant path
========================================

The grant path is checked at the ports of ``ask_top`` against a second model,
``GrantModel`` in ``dv/model/grant_model.*``, written from the grant-path part
of the interface specification. It shares the harness, the framer agents and
the register model with the frame-path tests. At every frame start the model
reads the port registers and the profile rows that the register model holds,
runs the pass for frame ``N + 2`` of every port, and selects each map at the
port's deadline. The pass follows the interface note step by step: budgets,
polls with the pending poll of each ID, demand with the monitoring probe,
congestion scales, the guaranteed step with overhead loaded on each
terminal's first part and its cut served in the frame's serving order, the
non-assured and best-effort steps with their two weighted rounds and sweep,
the two fill sweeps in class order with the last open grant, and placement of
both the full and the fallback map. It also keeps the
reports and monitoring estimates per allocation ID, the used words of every
ID per frame from the framer words it sees, the delimiter reports per frame,
one outcome per burst at its recording cycle, the terminal rows and the
grant-path bits of ``IRQ_STATUS``.

Testbench
---------

``GrantBench`` in ``dv/top/grant_bench.*`` hooks into the harness as a per-cycle
monitor. It

* collects the grant records of every port, with ``tl_framer_grant_ready``
  high or random, and compares each map with the model record by record
  (alloc, start, size, report_req, quiet, last, fallback). After a map
  differs, the model takes the records that went out for the demand charges,
  estimates, strobes and delimiters that follow, so one fault is reported
  once;
* checks the map invariants on the records alone: no two grants overlap, no
  grant enters the quiet window, every burst has ``guard + preamble +
  delimiter`` free words before its first grant, and the quiet window, the
  grants and the overheads fit the frame;
* checks ``tl_framer_burst_reset``, ``tl_framer_burst_window``,
  ``tl_framer_burst_terminal`` and ``tl_framer_rate_low`` in every cycle of
  every frame against the map of that frame;
* passes every queue report and delimiter report seen at the framer inputs to
  the model with its cycle;
* reads ``IRQ_STATUS``, the terminal rows and the demand rows and compares the
  fields the model has settled;
* hands the model the yellow depth of every congestion group for the next
  pass, taken from the frame-path model one cycle before the frame starts;
* checks, when a test asks, that every enabled ID gets its fixed words and its
  assured words up to demand over each whole service interval, from the
  records alone (``GrantBench::check_service`` states which demand it uses);
* measures the unallocated words ``W - Qw - sum(grants) - OH * bursts`` of
  every full map whose demand exceeds capacity, from the records.

``GrantFramer`` in ``dv/top/grant_framer.*`` adds the report side to each
port's framer. By default every terminal's delimiter is found on its expected
word and presented two words later. A test can shift it, drop it for a range
of frames, or place any queue or delimiter report on a given cycle.

Configuration written by the grant tests is staged and committed. The bench
commits when the queue is full or when the next row would make the replay
longer than 4,000 cycles (the default ``DEADLINE`` less the 30,000-cycle pass
target), so an apply never puts a full map at risk. The model runs the pass
of a frame from its cycle ``P``, which the register model reports for every
apply, with the registers and rows as the apply left them. A test that
writes 2,048 profiles (``top-grant-all-ids``, ``top-grant-pass-time``) does so
in chunks of at most 250 rows, one apply each.

Reading of the specification
----------------------------

* The first record of a map is expected in cycle ``HANDOVER_CYCLE`` exactly.
  Only ``top-grant-maps`` checks this. The other tests require only that no
  record comes earlier and that the map is complete before its frame.
* A record, once valid, stays valid and unchanged until the framer accepts
  it. ``top-grant-maps`` and ``top-grant-intervals`` drive a random
  ``tl_framer_grant_ready``, and the other tests hold it high.
* The four records that a port reads ahead count every record not yet
  taken, of any map. A map whose handover starts while four records of an
  earlier map wait has none read, and the next start cuts it before any
  read. The records read at a cut are known only when ``ready`` was low in
  the eight cycles before it, which every stall of
  ``top-grant-handover-stall`` ensures.
* An ID whose grant is cut to zero gets no record, and a terminal gets a burst
  only when it has granted words.
* The quiet record has ``report_req`` low. An empty map after a missed
  deadline may carry the quiet window's size or zero.
* ``OVERHEAD``, ``WINDOW``, ``QUIET`` and ``REPORT_LAG`` apply as the pass for
  the map read them. The tests never change ``WINDOW`` or ``REPORT_LAG`` while
  maps built with the old value are due.
* With ``DEADLINE`` at or above the 30,000-cycle pass target the full map
  must be selected. Below it the model accepts the full map unmarked, or the
  fallback or an empty map marked, and resolves the choice from the first
  record before anything depends on it. The tests that read ``PASS_CYCLES``
  against the target (``top-grant-all-ids``, ``top-grant-pass-time``,
  ``top-grant-deadline``, ``top-commit-pass-start``) set every port's
  ``DEADLINE`` to 30,000, so each full map compared with the model also shows
  that the pass ended in time. ``top-stats-grant`` reads ``PASS_CYCLES`` only
  to print it and keeps its own deadlines of 33,000 and above.
* The words charged to the demand tracker are data words, the grant less one
  report word for each record with ``report_req``. A demand row is read in
  frame ``K`` before the deadline, with no report for the ID since ``K``
  began, and must hold the last report ``R``, ``S`` as the data words of the
  ID in the selected maps of frames ``t + 1`` to ``K + 1``, and the tag
  ``t mod 4``. Rows of IDs that never had a report are not compared.
* A delimiter outcome is recorded in the first cycle of word ``last + 1 +
  REPORT_LAG`` of the map's frame, where ``last`` is the end of the burst's
  span. The tests keep every report at least 20 words away from that cycle,
  except ``top-grant-drift-corners``, which places reports in ``T - 1`` and
  ``T`` on purpose.
* Two drift events arrive in one cycle only when two maps' outcomes fall in
  one cycle. With one rate this needs a ``REPORT_LAG`` change between the
  maps: the last burst of map ``N`` at lag ``L1`` and the first burst of map
  ``N + 1``, whose span ends at word ``h``, at lag ``L2`` are due together
  when ``h + L2 = L1 - 1``. ``top-grant-drift-corners`` sets it up so, and
  expects the event of map ``N`` first in the queue.
* A suppressed terminal leaves the passes that start after its outcome. Maps
  built before then still carry its burst, so its fault count can pass
  ``FAULT_LIMIT``.
* A window that would start before word 0 or end after the frame is cut to
  the frame. The tests do not rely on this.
* A clipped map reserves overhead only for terminals that are served, so
  fixed-only profiles can receive fill words beside their fixed words, and
  ``top-grant-intervals`` asks for at least the fixed words per interval.
* The serving order of the guaranteed cut, the last sweep of each class step,
  both fill sweeps and the last open grant reverses ``log2(ALLOCS_PER_PORT)``
  bits, nine at full size and eight in the layout build.
* When the room ``C = W - Qw`` is below zero, the cut is the first part of
  the order, poll and fixed words at one frame left, whether or not any ID
  has words there. Every guaranteed grant is then zero and the map is
  clipped.
* A terminal counts as open at the cut when its first part comes before the
  cut part. Its IDs at the cut level take their share without a new
  overhead, and every other terminal opens only with more than ``OH`` words
  left.
* The fill's first sweep serves the guaranteed words cut at the clip and the
  missing non-assured words of every ID together, in serving order. The last
  open grant is taken after both sweeps, from the words ``w`` of every ID.
* A pending poll follows the guaranteed grant that the pass computed, which
  the full and the fallback map share, whether or not the map is selected at
  the deadline, in the same way as the budgets.
* The used words of a frame are counted at its end word, under the
  allocation index and tag of its first word. The tests send the frames
  tagged ``f`` wholly inside frame ``f``, well before the limit of cycle
  ``38,880 (f + 2) - 4``, and keep ``ENCAP_WORDS`` and ``IDLE_WORDS`` fixed
  while they run.
* Used words are counted word by word, each under the index and tag it
  carries, with ``ENCAP_WORDS`` added on every start word at the value
  active in its cycle. The model takes the active register, the one that
  the last apply set. Most tests send the frames tagged ``f`` wholly inside
  frame ``f`` and keep ``ENCAP_WORDS`` and ``IDLE_WORDS`` fixed while they
  run. ``top-grant-monitor-jumbo`` sends frames that span grants.
* The rows of an apply are counted out of ``COMMIT_STATUS`` one per ``W_k``,
  policer rows included, and its pending bit stays set up to ``W_n``, the
  last cycle of the last slot, even when the pass has started. The write
  hold after a staged group scaling row counts from the handshake cycle of
  its ``TBL_CMD`` write, and a row with ``Up = 0`` holds nothing.
* A report ages out by the epoch of its arrival frame alone. The model
  gives an aged report a demand of zero. No top-level test runs the 1,024
  frames that this needs, and the ``fresh`` bit 98 of the demand row is not
  compared, because the design before the age limit reads it as zero.
* The yellow depth ``Y`` sampled at frame start ``F`` counts the yellow and
  re-marked red frames admitted at ``A <= F - 1`` less those whose first beat
  was accepted at ``U <= F - 2``. The frame-path model releases in cycle
  ``U + 4``, so the bench takes the last three first beats off its depth.

Tests
-----

All grant tests run with fixed seeds on the full build, except
``top-layout-pass-time`` and ``top-layout-report-sweep`` on the layout build,
and are listed in
``dv/top/grant.mk`` (``make grant-test`` runs them alone).

====================================== ============================================================== =================================
test                                   what it checks                                                 covers
====================================== ============================================================== =================================
``top-grant-maps``                     random profiles on all four ports (one at the low rate, one    map contents, placement, handover
                                       with a quiet window every other frame, other overheads), a
                                       large interval that overbooks its frames, profile changes
                                       with intervals open, ``clipped`` bits after every pass, and
                                       the handover start cycle
``top-grant-intervals``                ID A with 100,000 words per four frames beside ID B with       service intervals, cut by
                                       1,000 per frame (B gets 1,000 in every frame), six aligned     ``frames_left``, rotating index
                                       two-frame intervals served from the rotating index, four
                                       intervals near a whole low-rate frame each, staggered
                                       phases, and the fixed words of every whole interval
``top-grant-all-ids``                  512 IDs per port on 128 terminals, one-frame intervals,        pass time target, R1 maps
                                       random queue reports, ``PASS_CYCLES`` against 30,000 at both
                                       rates with ``DEADLINE`` at 30,000, clipped maps at the low
                                       rate
``top-grant-report-collision``         a report for one ID in every cycle of the pass, reports        report met by the pass, demand
                                       naming the frame before, a report for a disabled ID, demand
                                       rows over three frames, ``REPORTS_IGNORED`` and its bit
``top-grant-strobes``                  strobe offsets 0, 1, 2 and 5, tolerances 4 to 12 with          strobes and windows
                                       overlapping windows of one-word bursts, quiet windows of
                                       several periods, both rates
``top-grant-rate-switch``              two ports moved to the low rate, one of them back again,       rate change with old maps due
                                       while maps built at the old rate are due, delimiters at
                                       each map's rate
``top-grant-deadline``                 ``DEADLINE`` two cycles below ``PASS_CYCLES`` on one port      fallback map, ``pass_late``
                                       and 64 on another, 30,000 elsewhere, marked maps,
                                       ``pass_late`` bits, demand charged for an empty map, full
                                       maps again afterwards
``top-grant-reset``                    reset during a handover and again during a pass, an            reset of the grant path
                                       ``IRQ_STATUS`` read right after reset, empty maps for frames
                                       1 and 2, new profiles afterwards, from a random initial state
``top-grant-delimiter-on-time``        delimiters at ``D + TOLERANCE`` and ``D - TOLERANCE``, a       on-time outcome, count cleared
                                       missing last burst cleared by the next on-time one
``top-grant-delimiter-outside``        delimiters one word before and after the window, and two       out-of-window outcome
                                       words outside on another terminal
``top-grant-delimiter-late-short``     the delimiter of a one-word burst after its grant, inside      attribution by span
                                       its span and inside the next terminal's window, with the
                                       next terminal on time and then missing
``top-grant-delimiter-missing``        one terminal missing for two frames, a delimiter presented     missing outcome, report lag
                                       after its outcome was recorded
``top-grant-delimiter-ranging``        reports inside the quiet window, one on its last word, the     ranging bit
                                       bit cleared and set again, and the burst outcomes beside
                                       them
``top-grant-delimiter-suppress``       ``FAULT_LIMIT`` 2, suppression from the next pass, the         suppression and clearing
                                       ``delim_fault`` bit, clearing through the terminal row and
                                       the terminal back in the maps
``top-grant-classes``                  non-assured shares that meet a request exactly at the end of   allocation classes, S5, R7, R10
                                       the first round and miss another by one word, words left
                                       after both rounds going to non-assured requests before best
                                       effort (S5), best effort shared by weight, rounds with zero
                                       weight sum, 28 terminals with 38,500 guaranteed words beside
                                       100 best-effort terminals with no clip (R7), and 12 words
                                       left at a 12-word overhead going to the last open grant (R10)
``top-grant-congestion``               yellow frames held in the buffer and drained at line rate      congestion scaling
                                       while the pass runs, groups below, between and above their
                                       thresholds and one unscaled, scales from the depths at frame
                                       start, fixed and assured words never scaled
``top-grant-monitor``                  traffic monitoring on both rates with ``IDLE_WORDS`` and       monitoring estimates, S4
                                       ``ENCAP_WORDS``, grants filled, filled to the idle count and
                                       one word short, an ID going idle, probed once per interval
                                       and resuming (S4), half-filled grants
``top-grant-monitor-jumbo``            one monitoring ID per port (high and low rate) whose grants    used words per grant, C5
                                       are filled exactly from a stream of 9,600-byte frames, so
                                       frames span grants and some grants hold no frame start;
                                       maps against the model, grants never falling, the last
                                       grant near the maximum
``top-grant-report-collision-classes`` ``top-grant-report-collision`` with fixed, assured,            report met by the pass, every
                                       non-assured and best-effort words all taken from demand        class on demand
``top-grant-unallocated``              random over-subscribed loads on every port at both rates,      unallocated words per map,
                                       with and without quiet windows, then released reservations     fill in both sweeps,
                                       on ports 0 and 1 (one fixed ID, four polled terminals with     extension of one overhead
                                       no demand, 40 best-effort terminals with maxima below their
                                       shares) and one overhead left after the fill on ports 2 and
                                       3 (below), fewer unallocated words than one overhead in
                                       every map, and in the model's maps fill words, fill words
                                       of the first sweep, an extension and an extension of exactly
                                       one overhead each at least once, worst map printed
``top-grant-intervals-assured-short``  random loads with intervals of 1 to 16 frames, random phases,  fixed and assured service
                                       long intervals that clip where they open, the fixed and
                                       assured words of every whole interval, four ports
``top-layout-intervals-assured``       the same with intervals of 1 to 64 frames on the layout        fixed and assured service
                                       build's port at 9.95328 Gb/s
``top-layout-intervals-low-rate``      the same at 2.48832 Gb/s with a quiet window                   fixed and assured service
``top-grant-pass-time``                all 2,048 IDs with random demand in every class, clipped       pass time in the worst case
                                       maps, quiet windows, ``PASS_CYCLES`` against 30,000 after
                                       every pass at both rates, ``DEADLINE`` at 30,000
``top-layout-pass-time``               the same load on the layout build, its one port with 256 IDs   clipped maps at the layout size
``top-layout-report-sweep``            on the layout build, 256 IDs with random demand in every       a report in the cycle its ID is
                                       class, and a queue report of ID 128 in each of the first       swept, at the layout size
                                       1,500 cycles of three frames, which span its request sweep
                                       even after a late pass start, with every map compared
``top-grant-overhead-order``           C1: an ID with 38,000 fixed words and a poll in every frame    overhead in serving order
                                       beside 127 terminals polled every other frame, which must
                                       leave it every word; random clipped loads of many small
                                       terminals beside large fixed IDs on the other ports
``top-grant-fill-order``               C8: a fixed ID leaving a few hundred words beside more         fill in class order
                                       non-assured terminals than their overheads allow, so the
                                       non-assured step has no room; best-effort IDs placed ahead
                                       in index order get nothing while non-assured requests wait
                                       (ports 0, 2 and 3), a best-effort ID on an open terminal
                                       takes the last words ahead of the extension (port 1), the
                                       extension takes what no terminal can use (port 0), and the
                                       words of every class in every map checked against constants
                                       in the test derived from the class rules of the interface
                                       note
``top-grant-clip-rotation``            C15: two, three or four IDs of index 0 up, equal fixed words   rotation of the clip
                                       on their own terminals, one overhead short of fitting at both
                                       rates, exactly one cut short per map, each cut short once in
                                       every aligned run of ``2^j`` maps when ``a = 2^j`` and once
                                       or twice otherwise
``top-grant-poll-carry``               C2: unreported status-reporting IDs behind a fixed ID whose    pending polls
                                       budget overbooks the first frame of their common interval,
                                       a poll with ``report_req`` in every whole interval of every
                                       such ID, at least one carried past the interval's first frame
``top-grant-congestion-probe``         C6: ``top-grant-congestion`` with a monitoring ID per group    probe scaled beyond the
                                       and port, whose probe gets its fixed and assured budget and    budgets
                                       beyond it exactly its words scaled by the group's scale,
                                       zero above the upper threshold and all below the lower one
``top-grant-drift``                    delimiters at ``DRIFT_LIMIT - 1``, ``DRIFT_LIMIT`` and         drift events, terminal rows
                                       ``DRIFT_LIMIT + 1`` words of both signs on every port (limits
                                       1 to 4), one terminal outside the window and one missing,
                                       signs swapped between frames, ``DRIFT_LIMIT`` 0, rows cleared,
                                       then a higher limit. ``DRIFT_EVENT`` in order,
                                       ``DRIFT_STATUS``, the drift bits and whole terminal rows
``top-grant-event-overflow``           ten drift events per frame unread for three frames, 20         queue overflow, event read
                                       ranging reports in one quiet window, reads placed in the       meeting a push
                                       cycle of a push into a full and into an empty queue, both
                                       queues drained, maps, strobes and windows compared throughout
``top-grant-ranging-queue``            reports on the first, last and inner words of quiet windows    ranging queue
                                       of three periods, on the first word after one, in frames
                                       without one, and for the previous frame, ``RANGING_EVENT``
                                       and ``RANGING_STATUS`` after every frame, the ranging bits,
                                       and the outcomes of a terminal missing beside them
``top-grant-handover-cut``             ``ready`` held low across the next handover start after 0, 2   handover cut
                                       and 5 records of an 11-record map and after 0 records of 4-
                                       and 5-record maps, one hold released before the next start,
                                       each port's records as one stream, ``handover_cut`` bits
``top-grant-handover-stall``           ``ready`` low from frame cycle 35,000 until 38,000 two, three  cut across 2 to 4 starts, map cut
                                       and four frames later on port 0, beside it on port 2 with a    before any read
                                       4-record map, on port 3 after 3 records and on port 1 after 2;
                                       every record taken against the model's handover stream,
                                       ``handover_cut`` bits
``top-grant-drift-corners``            on port 0 the last burst of one map and the first burst of     two drift events in one cycle,
                                       the next due in one cycle after a ``REPORT_LAG`` change,       report in ``T - 1``, clear
                                       both drift events queued; on port 1 reports in ``T - 1``       meeting an outcome, every
                                       that count and reports in ``T`` that do not, for a middle      outcome on every port
                                       and a last burst, with the offset of the latest on-time
                                       report; on ports 2 and 3 replayed terminal clears in the
                                       cycle a missing and a drift outcome reach the row, then
                                       one cycle before and after; a terminal on every port on the
                                       window edge, out of window and missing; queues, rows and
                                       interrupt bits after every frame
``top-grant-event-wrap``               one ranging report per cycle on every port into a              dropped counts wrapping,
                                       30,000-word quiet window until both dropped counts have        reads meeting a push into a
                                       passed 2^16, reads of the head during the flood, drift         full queue, rate switch on
                                       queues full with a read in the cycle of a push on every        ports 2 and 3
                                       port, then ports 2 and 3 moved to the low rate while the
                                       last burst of their old map is due 1,000 words later
``top-layout-event-wrap``              the same on the layout build, with its one port moved to the   layout-size timeline
                                       low rate
``top-grant-suppress-pass-start``      ``FAULT_LIMIT`` 1 and six polled IDs on terminals 0, 3, 4 and  suppression and clearing taken
                                       5 of port 0, terminal 0 silent from the first map, whose       at the pass start
                                       outcome reaches its row 63 cycles into a pass that must still
                                       serve it, its row cleared 4 cycles before a pass, then passes
                                       held back by replayed rows to start one cycle before, in and
                                       one cycle after the cycle in which an outcome reaches its
                                       row, each map also against the grants that placement gives
``top-layout-suppress-pass-start``     the same on the layout build with IDs 250 to 255               suppression at the layout size
====================================== ============================================================== =================================

The one-overhead loads of ``top-grant-unallocated`` put a fixed ID at its
maximum beside two polled terminals with no demand, whose maximum is the poll
word plus one overhead, and 60 terminals with equal requests. These are
best-effort requests of 7 words on port 2 (2.48832 Gb/s, 5-word overhead, no
quiet window) and non-assured requests of 10 words on port 3 (9.95328 Gb/s,
8-word overhead, a 300-word quiet window in every frame). The fixed words are
set so that the guaranteed step leaves ``20 * (OH + u) + OH`` words, fewer
than the reservations of the 60 terminals, so their class step has no room.
The fill then opens exactly 20 of them, by the second sweep on port 2 and by
the first on port 3, and stops with one overhead left, which only the
extension of a polled ID can take. Without the fill or without the extension
these maps leave at least one overhead unallocated, whatever the serving
order.

On the design as of this note, the test sees fill words in 12 maps, of which 3
are from the first sweep, and an extension in 9, of which 6 take exactly one
overhead (``make top-grant-unallocated``). It was run against two copies of
that design, each made in the build folder as a deliberate test bug with one
assignment of ``ask_dba_fill`` changed: one whose fill takes no item, so only
the extension gives out the released words, and one whose extension is always
zero words. Both fail. The copy without the fill has 56 failed checks. Its
maps differ from the model on every port in 14 maps, and ports 2 and 3 leave
240 and 360 words unallocated in every map printed before the harness reached
its limit of 40 printed failures. The copy without the extension has 42 failed
checks. Its maps differ from the model on ports 0, 2 and 3 in 12 maps, and
ports 2 and 3 leave exactly one overhead (5 and 8 words) unallocated in all
six maps measured there. Before the one-overhead loads were added, the test
failed on the same two copies only through the comparison with the model: 26
failures in the maps of ports 0 and 1 without the fill and 6 in two maps of
port 0 without the extension, while the worst map left 0 and 12 words, both
below the overhead. The target alone would not have caught either copy then.

``top-grant-classes`` fails on the same two copies (``make top-grant-classes``
in each). Without the fill, its maps of ports 2 and 3 differ from the model in
every frame from 4 to 13 (20 failed checks). Without the extension, the maps
of port 3 differ from the model in the same frames, and the port leaves the 12
words of the R10 case unallocated in all nine maps checked against the
test's fixed grants (20,000 and 18,844 words, with the 12 words left to
whichever of the two IDs the model's serving order places later). That copy
gave 22 failed checks.

The last ten tests are listed in ``dv/top/delim.mk`` with
``top-layout-policer-index`` (``make delim-test`` runs the eleven). The wrap of
the dropped drift count is not run at the top level: a port queues at most one
drift event per burst and has at most 128 bursts a frame, so 2^16 events take
512 frames, about 20 million cycles, far more than a top-level test can
simulate. The model wraps both counts alike, and ``top-grant-event-wrap``
checks the ranging count across its wrap. The drift count's wrap is checked
on ``ask_tl`` alone by ``unit-tl-drift-wrap`` (Burst timeline note,
Verification), which runs 516 frames in 90 s. Drift
events, both event queues and the offset and drift flag of the terminal rows
come from ``DelimEvents`` in ``dv/model/delim_events.*``, which follows the
grant model's maps and the delimiter reports seen at the ports. A read is
applied to a queue before the pushes of its own AR handshake cycle. The cut
test keeps its own grant model and collects the records of each port as one
stream, because a cut map has no last record and drains into the next map's
frame. The stall test compares every record taken with ``HandoverStream`` in
the grant model, which applies each handover start to the records read ahead
of the framer and to the rest of the running map.

Status
~~~~~~

===================================== ======= ==========================================================
test                                  result  note
===================================== ======= ==========================================================
``top-grant-maps``                    PASS    the first record of every map comes in frame cycle
                                              ``HANDOVER_CYCLE + 3``, as the interface note now states
``top-grant-intervals``               PASS
``top-grant-all-ids``                 PASS    ``PASS_CYCLES`` 12,473 at both rates
``top-grant-report-collision``        PASS
``top-grant-strobes``                 PASS
``top-grant-rate-switch``             PASS
``top-grant-deadline``                PASS    one port got the fallback map, the other an empty map
``top-grant-reset``                   PASS
``top-grant-delimiter-on-time``       PASS
``top-grant-delimiter-outside``       PASS
``top-grant-delimiter-late-short``    PASS
``top-grant-delimiter-missing``       PASS
``top-grant-delimiter-ranging``       PASS
``top-grant-delimiter-suppress``      PASS
``top-grant-drift``                   PASS
``top-grant-event-overflow``          PASS
``top-grant-ranging-queue``           PASS
``top-grant-handover-cut``            PASS    four maps cut, the 4-record map handed over whole
``top-grant-handover-stall``          PASS    10 maps cut, 6 of them before any read, 314 records
                                              compared; failed on the timeline checker's quiet record
                                              property before it numbered only offered maps
``top-grant-classes``                 PASS
``top-grant-congestion``              PASS    72 group maps below, 28 between and 8 above the
                                              thresholds
``top-grant-monitor``                 PASS
top-grant-report-collision-classes    PASS
``top-grant-unallocated``             PASS    no word unallocated in the 70 maps over capacity, fill
                                              words in 12 maps (3 from the first sweep) and an
                                              extension in 9 (6 of exactly one overhead)
``top-grant-intervals-assured-short``  PASS    511 whole service intervals of 1 to 16 frames, none
                                               short, 30 of 96 maps clipped, 933,228 cycles
``top-layout-intervals-assured``       PASS    325 whole service intervals of 1 to 64 frames, none
                                               short, 38 of 72 maps clipped, 2,799,468 cycles
``top-layout-intervals-low-rate``      PASS    449 whole service intervals of 1 to 64 frames, none
                                               short, 29 of 72 maps clipped, 2,799,468 cycles
``top-grant-pass-time``               PASS    ``PASS_CYCLES`` 13,383 at 9.95328 Gb/s and 12,473 at
                                              2.48832 Gb/s, 31 of the 32 maps of the measured passes
                                              clipped, 738,828 cycles
``top-layout-pass-time``              PASS    ``PASS_CYCLES`` 2,565 at 9.95328 Gb/s and 1,839 at
                                              2.48832 Gb/s, 12 maps compared and 5 of them clipped,
                                              466,668 cycles (76 s of processor time)
``top-layout-report-sweep``           PASS    4,500 reports of ID 128, 6 maps with 1,024 grants
                                              compared, 233,388 cycles (30 s of processor time)
``top-grant-overhead-order``          PASS    before the fix of C1 the one-frame ID got 37,864 of its
                                              38,001 words in the four maps that poll the other
                                              terminals
``top-grant-fill-order``              PASS    before the fix of C8, per map, 856 best-effort and no
                                              non-assured words on port 0, 500 and 308 on port 1, 688
                                              and none on port 2, 80 best-effort words on port 3
``top-grant-clip-rotation``           PASS    before the fix of C15 the highest of the low indices
                                              was cut short in every map
``top-grant-poll-carry``              PASS    before the fix of C2 no unreported ID was polled in an
                                              interval whose first frame clipped it
``top-grant-congestion-probe``        PASS    failed before the fix of C6
``top-grant-drift-corners``           PASS    the two drift events of port 0 due in cycle 233,684,
                                              48 drift events read, 409,052 cycles (2 min 43 s of
                                              processor time)
``top-grant-event-wrap``              PASS    65,572 ranging reports per port, ``RANGING_STATUS``
                                              0x0010000f and 0x0011000e after the wrap, 250 drift
                                              events read, 370,042 cycles (2 min 57 s of processor
                                              time)
``top-layout-event-wrap``             PASS    65,572 ranging reports, 63 drift events read, the port
                                              moved to the low rate, 369,958 cycles
``top-grant-suppress-pass-start``     PASS    before the mapper took its suppressed bits at the pass
                                              start, map 5 lacked IDs 509 to 511 (outcome 63 cycles
                                              into its pass), map 11 ID 506 (outcome in the pass's
                                              first cycle) and map 12 ID 508 (one cycle after it),
                                              505,614 cycles
``top-layout-suppress-pass-start``    PASS    before that fix map 5 lacked IDs 253 to 255, map 11 ID
                                              250 and map 12 ID 252
``top-grant-monitor-jumbo``           PASS    before the fix of C5 the design's grants stayed at 1,050
                                              and 310 words from frame 7 while the model's estimate
                                              grew by ``monitor_step`` after every filled grant
===================================== ======= ==========================================================

Every test in the table passes on the design with the fixes of review cases
C1, C2, C5, C6, C8 and C15 (``make test``). The notes give what the new tests
saw on the design before those fixes, with the grant model already following
them. Before the fixes landed, the new tests were also run against a copy of
the design with the fixes applied. All five passed there: ``top-grant-overhead-order`` with every fixed
word in all eight maps and 24 random maps clipped, ``top-grant-fill-order``
with all 24 maps at the fixed sizes of the test, ``top-grant-clip-rotation`` over ten runs of
frames, ``top-grant-poll-carry`` with 25 intervals polled and 13 polls
carried over, and ``top-grant-congestion-probe`` with 4 probes at zero scale
and 76 above it. ``top-grant-classes`` and ``top-grant-intervals`` pass there
too.

Top-level verification of statistics and the uplink
===================================================

The per-VLAN and per-ID counters, the gap-free uplink and the reclaim path are
checked at the ports of ``ask_top`` with the frame-path harness. A third
model, ``StatsModel`` in ``dv/model/stats_model.*``, keeps every counter
update as an event with its cycle, so that a row can be evaluated as the
snapshot of any command, clears included.

Testbench
---------

* Per-VLAN updates come from the frame model. Once the traffic has drained,
  every frame the test sent is looked up by its identifier, and each frame
  that reached its policer op is counted at its ``A`` in the color with which
  it left the policer, a re-marked red frame as yellow and a dropped red frame
  as red. Refused frames count. Frames dropped at the port or for an invalid
  VLAN row do not.
* Per-ID charges come from the grant model through its public interface. An
  adapter in the test notes each port's selection cycle ``S`` from the
  ``DEADLINE`` value that the register model holds. Once the grant bench has
  settled which map a port handed over, record ``k`` of that map is charged in
  ``S + 3 + k``.
* The window is driven around the register model, which does not follow the
  counters. A command writes ``STAT_INDEX`` and ``STAT_CMD``, polls
  ``STATUS.stat_busy`` and reads the data registers. ``stat_busy`` must read
  zero from ``W + 7`` for a per-VLAN row and from ``W + 516`` for a per-ID
  row, and the unused data registers of a per-ID snapshot must read zero.
* Every command keeps its ``W`` and the row it returned. The rows are compared
  after the traffic by replaying the commands in order. A per-VLAN snapshot
  holds the frames with ``A <= W + 4``, a per-ID snapshot the charges with
  ``c <= W``, and a clear removes exactly these.
* The uplink MAC fails every frame in which ``tvalid`` is low in a cycle after
  its first beat and before the handshake of its ``tlast`` beat. The check
  runs in every top-level test.

Reading of the specification
----------------------------

* The gap-free test counts the gap between two first beats only when the
  second frame was selected in the cycle after the first beat. Its queue was
  then backlogged and only the pacer set the gap. At 25 Gb/s a frame of ``L``
  bytes then takes ``(L + 20) / 10.046939`` cycles, and a run of such gaps may
  lose one cycle in all to the credit it starts with.
* The pacer holds the frame after a jumbo frame for up to 960 cycles, longer
  than the quiet time after which the frame tests take the uplink as drained.
  The uplink and reclaim tests wait until no frame has left for 2,000 cycles.
* The interface note sets no limit on bad frames, so the reclaim test sends
  them back to back on every port.

Tests
-----

The tests run on the full build with seed 1 and are listed in
``dv/top/stats.mk`` (``make stats-test`` runs them alone).

====================== ============================================================== ============================
test                   what it checks                                                 covers
====================== ============================================================== ============================
``top-stats-vlan``     64-byte frames back to back on four ports over VIDs that give  per-VLAN counting rules,
                       green, yellow, re-marked red and dropped red, refusals by a    clear, row range
                       queue with a zero admission row, untagged frames on the
                       terminal default, an invalid row, and runt, FCS, oversize,
                       non-member and malformed drops on a valid VID, then every
                       frame on one VID; 14 rows read with a clear and read again,
                       and out-of-range rows of both tables
``top-stats-race``     one VID updated by one port, then by four, at line rate;       per-VLAN command meeting
                       reads and clears at every ``W mod 16`` at least three times,    an update
                       so that updates fall from eight cycles before to eight after
                       ``W + 4``; bytes against frames in every snapshot
``top-stats-grant``    eight IDs per port with fixed words, a maximum and a demand    per-ID counting, fallback
                       far above it, deadlines below the pass on three ports so that   maps, per-ID command
                       maps go out as fallback, commands aimed from four cycles        meeting a charge
                       before a charge to three after it, every row read or cleared
                       every third frame
``top-uplink-gapless`` every length from 64 to 130 bytes, 24 frames of each per       gap-free uplink, pacer rate
                       port, all four ports back to back into one queue at 25 Gb/s,
                       then 480 frames with one in ten of 9,000 to 9,600 bytes; mean
                       start gap per length against the pacer's, no ``tvalid`` gap
``top-reclaim-stress`` 9,600-byte frames with FCS errors on one port while the other  reclaim queue bound, cell
                       three send minimum frames that admission refuses, each port in conservation
                       turn, then bad frames of 256 to 9,600 bytes on every port;
                       then with no reserve and a stalled uplink good and bad frames
                       until three times the buffer was sent; ``FREE_CELLS`` back to
                       full, every good frame out, truncated or refused exactly once
====================== ============================================================== ============================

Status
------

====================== ======= =========================================================
test                   result  note
====================== ======= =========================================================
``top-stats-vlan``     PASS    4,085 frames counted (1,546 green, 898 yellow, 1,641
                               red), 14 rows read, cleared and read again
``top-stats-race``     PASS    192 commands, each ``W mod 16`` hit at least three times
                               by reads and by clears
``top-stats-grant``    PASS    156 commands, charges met from four cycles before to
                               three after, 51 full and 5 fallback maps charged
``top-uplink-gapless`` PASS    every length within 0.01 cycles of the pacer's gap,
                               lowest 24.98 Gb/s (69, 83 and 85 bytes), jumbo mix at
                               line rate, no ``tvalid`` gap
``top-reclaim-stress`` PASS    8,148 frames, 365 with FCS errors, 7,200 refused and 98
                               truncated, ``FREE_CELLS`` back to 8,192
====================== ======= =========================================================

Earlier runs found two faults that are now fixed. ``top-stats-vlan`` saw the
294 frames of VID 202, whose policer marks every frame red without dropping
it, counted as red instead of yellow. On the design before the uplink change,
``top-uplink-gapless`` saw 64- to 71-byte frames leave below line rate (24.05
Gb/s at 67 bytes) and one frame of the jumbo mix with ``tvalid`` low for 94
cycles. A copy of the model that takes per-VLAN snapshots one cycle late
fails ``top-stats-race`` at ``W mod 16 = 7`` only, which is where a port 0
update meets ``W + 5``.


Cases from the review
=====================

The cases that waited for the allocation classes and traffic-monitoring
estimates now have tests.

============================= ========================================================= ======
case                          test                                                      source
============================= ========================================================= ======
traffic-monitoring collapse   ``top-grant-monitor`` (grants filled with frames plus     R5
                              ``ENCAP_WORDS`` keep growing the estimate)
idle monitoring ID            ``top-grant-monitor`` (idle, probed, resuming)            S4
overhead reservation order    ``top-grant-classes`` port 2, ``unit-dba-share``          R7
fill remainder                ``top-grant-classes`` port 3, ``unit-dba-share``          R10
unmet non-assured first       ``top-grant-classes`` port 0, ``unit-dba-share``          S5
============================= ========================================================= ======

Top-level verification of hierarchical policing
================================================

Every frame is coloured by its VLAN policer and, when the VLAN row's
``aggregate`` bit is set and the aggregate is enabled, by the aggregate of its
terminal (``128 * port + terminal``) in the same op at ``I``. The tests here
check the decision rules, the debits of both lanes and the per-aggregate
counters at the ports of ``ask_top``, with the model of the frame path
extended as below.

Model
-----

* ``FrameModel`` holds a second ``PolicerModel`` with ``128 * NUM_PORTS``
  contexts for the aggregates. Aggregate config rows reach it from the
  register model in their ``W_k`` and are applied at their own ``M``, where
  bit 119 is read as ``enable``.
* ``police_lanes`` in ``dv/model/policer.cpp`` refills both contexts to
  ``I``, forms ``c1``, the entry colour ``e``, ``c2`` and the final colour
  ``f``, debits the aggregate by ``c2`` and the policer by ``f``, and decides
  the drop and whether the aggregate turned the frame red.
* The frame keeps ``f`` as its colour and also records ``c1``, ``c2`` and
  whether it took its aggregate. Admission, egress DEI and the per-VLAN
  counters use ``f`` without further change.
* ``StatsModel`` keeps the red bytes and frames of each aggregate at the
  frame's ``A``, with the snapshot and clear rule of a per-VLAN row
  (``A <= W + 4``).

With every ``aggregate`` bit clear the model gives ``f = c1`` and the
decisions of the earlier model. ``top-line-rate``, ``top-random-1``,
``top-random-config-3``, ``top-stats-vlan``, ``top-stats-race``,
``top-policer-rewrite``, ``top-commit-policer``, ``top-yellow-flood`` and
``top-layout-random`` pass with it.

Bucket checks read the policer state table (12) and the aggregate state
table (14). The state op runs a few cycles after the command and refresh ops
move ``last``, so the model is refilled to the latest cycle whose low 16 bits
match the ``last`` that was read. The reads follow the traffic within a few
dozen cycles, while the buckets are still below full.

The rate check of ``top-agg-h1`` uses only the frames that left the uplink
and their op cycle ``I``. For every run of such frames, from the ``j``-th to
the ``k``-th in order of ``I``, the bytes must not exceed
``PBS + PIR * (I_k - I_j)``, compared exactly in units of 2^-32 bytes.

We read the interface note as follows where it leaves a choice:

* A frame that does not take its aggregate leaves the aggregate's buckets
  and ``last`` alone. The refill is the same whether it runs in one step or
  several while the idle time stays below 2^31 cycles, so this cannot change
  a later colour or a state read.
* A frame dropped by its aggregate is counted per aggregate in its own
  ``A = S + 12``, like a frame that is re-marked.
* A refused ``STAT_CMD`` leaves the last accepted command in the register.

Tests
-----

Every VLAN row in these tests sets ``remark_dei``, so a frame leaves with DEI
clear exactly when its final colour is green. Each test ends with the checks
of ``check_counters``, checks that every frame sent left the uplink exactly
when the model admitted it, and compares the per-VLAN row of every VID and
the per-aggregate row of every aggregate it used with the model. The targets
are in ``dv/top/aggregate.mk`` and the tests in ``dv/top/test_aggregate.cpp``.

========================== ================================================================ ===========================
test                       what it checks                                                   covers
========================== ================================================================ ===========================
``top-agg-h1``             terminal 5 of port 0 with VID A (CIR = PIR = 100 Mb/s, red        H1
                           re-mark) and VID B (CIR = PIR = 1 Gb/s) in an aggregate of
                           CIR = PIR = 200 Mb/s with red drop, 500 Mb/s offered on each
                           for 1,000,000 cycles, then VID A alone for 500,000 cycles; every
                           run of departures within ``PBS + PIR * time``, at least 90% of
                           the PIR used, VID A's red frames seen in the aggregate, both
                           state rows
``top-agg-h2``             VID 30 (CIR = PIR = 1 Gb/s, red drop) shared by terminal 9 of     H2
                           port 0 (aggregate of 100 Mb/s, red drop, 2 Gb/s offered) and
                           terminal 17 of port 1 (aggregate of 1 Gb/s, 500 Mb/s offered),
                           four phases of 250,000 cycles; every frame of the second
                           terminal out, the policer and both aggregate state rows after
                           each phase
``top-agg-h3``             frames of 64 to 9,600 bytes at line rate on four ports into a     H3
                           stalled uplink until admission has refused 200 frames, with
                           ``RESERVE_CELLS`` at reset and aggregates on 12 of 16
                           terminals that give every colour and red drops;
                           ``TRUNCATED_DROPS`` zero, admitted cells at the limit of
                           ``NUM_CELLS - RESERVE_CELLS``, then every admitted frame out
``top-agg-yellow-flood``   ``top-yellow-flood`` with every VID's ``aggregate`` bit set and   H3
                           an open aggregate for every sending terminal
``top-agg-h4``             16 commits of one aggregate row, raising and lowering its         H4
                           rates in turn, with red drop and fill in some, placed after 0
                           to 3 other aggregate rows; a frame of that terminal ends so that
                           its op falls at ``M + 2``, or at ``M - 2`` when a terminal row
                           staged first moves ``M`` by four cycles, and frames of other
                           terminals on the other three ports share the VID in the
                           neighbouring slots of 12 bursts; each ``W_k``, the op cycle and
                           both state rows after every commit
``top-agg-colors``         eight cases on port 0: a VLAN-green frame turned yellow, turned  rules 2 to 7, per-aggregate
                           red and re-marked, and turned red and dropped; a disabled        counters
                           aggregate; a clear ``aggregate`` bit; VLAN red re-marked inside
                           an aggregate with peak tokens; VLAN red dropped (not counted
                           per aggregate); VLAN red re-marked and dropped by the aggregate
                           (counted); each frame's colour, drop and flag against the rule;
                           every per-VLAN and per-aggregate row read with a clear, read
                           again, and read after more traffic; rows at and beyond
                           ``128 * NUM_PORTS`` and table 3
``top-agg-random``         six rounds of 60,000 cycles on four ports, six terminals a       rules 1 to 7, commits
                           port on 16 VIDs shared across terminals and ports, random        under traffic
                           aggregates (one in five disabled), colour-aware and colour-blind
                           policers, drop and re-mark, one queue with tight thresholds, a
                           40% ready uplink in two rounds, and policer and aggregate rows
                           committed in every round; every state row at the end
========================== ================================================================ ===========================

Status
------

The tests were run on the design with the aggregate lane, the aggregate
tables and the per-aggregate counters, with the register model's aggregate
tables. The layout build and other seeds were not run, apart from seeds 2 and
3 of ``top-agg-random`` and ``top-agg-h4``, which also pass.

========================== ======= ================================================================
test                       result  note
========================== ======= ================================================================
``top-agg-h1``             PASS    588 of 1,534 frames out at 204.8 Mb/s over the window, no run
                                   above ``PBS + PIR * time``, 169 VLAN red frames in the
                                   aggregate, 946 red drops
``top-agg-h2``             PASS    405 of 405 frames of the second terminal out at 505.4 Mb/s,
                                   1,277 red drops by the first terminal's aggregate
``top-agg-h3``             PASS    7,424 admitted cells at the peak, 209 refused, none truncated
``top-agg-yellow-flood``   PASS    2,213 refused, 800 of 800 green frames out
``top-agg-h4``             PASS    four ops each at ``M - 2`` and ``M + 2`` for a raise and for a
                                   lowering
``top-agg-colors``         PASS    80 frames turned red by their aggregate
``top-agg-random``         PASS    4,934 out (1,592 green, 3,027 yellow, 315 re-marked red), 626
                                   red drops, 30 turned red by their aggregate
========================== ======= ================================================================

We checked that ``top-agg-h4`` sees a row applied four cycles early or four
cycles late. A copy of the model with either fault fails it with wrong DEI
bits, wrong uplink order and wrong aggregate state.


Unit testbench of the buffer with the queue manager
===================================================

The testbench in ``dv/unit/bufqm`` joins ``ask_buf``, ``ask_qm`` and
``ask_sch`` in a small wrapper (``tb_bufqm.sv``) that connects them as
``ask_top`` does. The C++ harness stands in for everything around them, and
its model follows every cell of the buffer from the events at the unit ports.
The model is written from the interface note and the unit notes, and it never
reads design state.

Stand-ins
---------

* Each ingress port sends frames of 64 to 9,600 bytes at no more than one
  word a cycle. It asks for one cell at a time (``first`` for the first cell,
  ``prev_cell`` for the others), writes the rows of each cell as soon as the
  cell is known and holds each write until it is taken. One frame in ten is
  bad and is reclaimed by its port with one pulse. A request answered with
  ``none`` truncates the frame, which is reclaimed the same way.
* A good frame takes its slot ``S`` from its end cycle. The classifier
  descriptor comes in ``S + 2``, one in twenty marked ``drop`` as an invalid
  VLAN, and the policer result in ``S + 10``. Red frames are either dropped or
  re-marked.
* The uplink MAC takes beats with a random ``tready``.
* The configuration bus writes the scheduling rows and then the admission rows
  of twelve queues in four groups. A third of the queues and one group have
  tight thresholds, the rest are limited only by cells.

Cell ownership
--------------

Every cell has exactly one owner in the model:

======================= ========================================== ==========================================
owner                   taken on                                   given up on
======================= ========================================== ==========================================
free list               reset                                      an allocation answer
frame being assembled   the allocation answer                      the descriptor, or the port's reclaim pulse
decision path           the descriptor                             the admission pulse in ``A``, or the queue
                                                                   manager's reclaim pulse in ``A + 1``
reclaim queue           a reclaim pulse                            a later allocation answer
queued frame            the admission pulse                        the read command handshake
egress reader           the read command handshake                 a later allocation answer
======================= ========================================== ==========================================

Each move checks the owner it leaves, so a cell held twice fails at the
event that finds it. An allocation answer may name a cell of the free list,
the reclaim queue or the reader, because the moment the walker or the reader
returns a cell is not visible at the ports. A cell that the reader returned
too early and that was written again is caught by the row check instead.
Every 64 cycles ``buf_csr_free_cells`` must lie between the cells never taken
and the cells not held by a frame, the decision path or a queue. After the
drain it must equal ``NUM_CELLS``, and allocating from one port until ``none``
must hand out every cell exactly once.

Other checks
------------

* Admission in ``A``, with queue and length, and the reclaim, admission-drop
  and red-drop pulses in ``A + 1``, from the depths, the cell total, the
  reserve and the table rows. Releases count from ``U + 4``. A decision within
  eight cycles of a write to its rows may take the old or the new row.
* Pops in the admission order of each queue, read commands in pop order,
  every row read from the buffer against the bytes written and its ``last``
  flag, and every uplink beat against the frame with its tag re-marked, with
  ``tkeep`` and ``tlast``.

The order across queues, the pacer and the group yellow depths are left to
``unit-qmsch-*``.

Each traffic run has these phases, and runs the first three again after the
reset:

#. traffic with ``tready`` high in 70% of cycles;
#. the uplink stalled, no bad frames and no classifier or policer drops, and
   frames only for the queues limited by cells, half of them 64 to 512 bytes
   and half 1,000 bytes or more. The reserve is first raised to leave
   ``NUM_CELLS / 32`` cells above the admitted total, until admission has
   refused 20 frames for lack of cells, and then set to zero, until the buffer
   has answered ``none`` 20 times. The reserve only changes while no decision
   is pending;
#. recovery with ``tready`` at 95% and then 50%;
#. a reset once cells are held in every stage, with cell requests and table
   writes from the first cycle after it.

The run ends with the drain and the final checks, and it fails unless it saw
admissions, refusals, red drops, invalid VLAN drops, bad and truncated frames.

Tests
-----

================================ ======================= ============================================== =======
test                             build                   stimulus                                       result
================================ ======================= ============================================== =======
``unit-bufqm-traffic``           4 ports, 8,192 cells    the phases above                               PASS
``unit-bufqm-random-init``       4 ports, 8,192 cells    the same from a random initial state           PASS
``unit-bufqm-small-traffic``     1 port, 1,024 cells     the phases above                               PASS
``unit-bufqm-small-random-init`` 1 port, 1,024 cells     the same from a random initial state           PASS
``unit-bufqm-reclaim-burst``     4 ports, 8,192 cells    a 75-cell bad frame on port 0 beside 64-byte   PASS
                                                         frames on ports 1 to 3 that admission refuses
================================ ======================= ============================================== =======

Each test runs in under 20 seconds. The binary takes ``+test``, ``+seed``,
``+cycles`` and ``+trace``, which prints every reclaim pulse.

Reclaim queue overflow
----------------------

``unit-bufqm-random-init`` and ``unit-bufqm-reclaim-burst`` used to fail on
the overflow assertion of ``ask_buf_check``. The buffer then queued the
queue manager's reclaims in four entries that only the walker emptied. The
walker spent about 150 cycles on the 75-cell chain of port 0's bad frame,
while the queue manager reclaimed a refused minimum frame every four to eight
cycles, so the fifth pulse after the long chain found the queue full. The
random run stopped the same way after its reset.

The source queues are now emptied at one chain a cycle into a list of waiting
chains linked through their first cells, which cannot overflow (see the
buffer note, Reclaim backlog). Both tests pass on the current tree
(``make unit-bufqm-random-init`` and ``make unit-bufqm-reclaim-burst``).

Cover points
============

Cases of the plan that a line or branch count cannot show, mostly two events
meeting in one cycle, have a ``cover property`` in the bound checker of their
unit. ``make coverage`` collects them from the same runs as the line and
branch figures, and the coverage note (*Code coverage*, Cover points) gives
their hit counts. The tests named below hit each point in the coverage run,
the one with most hits first.

.. list-table::
   :header-rows: 1
   :widths: 25 45 12 18

   * - point
     - case
     - checker
     - tests
   * - ``cover_admit_meets_pop``
     - A frame is admitted to a queue in the cycle that queue's head is popped.
     - ``ask_qm``
     - ``unit-qmsch-hazard``, ``unit-qmsch-throughput``, ``top-policer-rewrite``
   * - ``cover_admit_meets_last_pop``
     - The same, with the popped frame the last of its queue, so the admitted frame starts a new list.
     - ``ask_qm``
     - ``unit-qmsch-hazard``, ``top-policer-rewrite``, ``top-errors``
   * - ``cover_four_slot_chain``
     - Frame ops on one context in four successive frame slots, each of the last three forwarded from the one before.
     - ``ask_pol``
     - ``top-line-rate-one-context``, ``unit-pol-hazard``, ``top-uplink-rate``
   * - ``cover_frame_behind_config``
     - A frame op two cycles behind a configuration write to the same context, taking the forwarded state.
     - ``ask_pol``
     - ``unit-pol-hazard``, ``unit-pol-random``, ``top-policer-rewrite``
   * - ``cover_elapsed_clamped``
     - An op on a context whose elapsed time was clamped.
     - ``ask_pol``
     - ``unit-pol-clamp``
   * - ``cover_truncated``
     - A frame truncated because no cell was left.
     - ``ask_ing``
     - ``top-truncation``, ``unit-ing-exhaust``
   * - ``cover_runt``
     - A runt.
     - ``ask_ing``
     - ``top-errors``, ``top-runt-flood``, ``unit-ing-random``
   * - ``cover_reclaim``
     - A frame found bad after its first cells were written, reclaimed with those cells.
     - ``ask_ing``
     - ``unit-ing-random``, ``top-errors``, ``top-random-1``
   * - ``cover_reclaim_chain``
     - The same with a chain of more than one cell.
     - ``ask_ing``
     - ``unit-ing-random``, ``top-tags``, ``top-errors``
   * - ``cover_reclaim_from_ingress``
     - A reclaim from an ingress port.
     - ``ask_buf``
     - ``unit-buf-traffic``, ``top-errors``, ``top-random-1``
   * - ``cover_reclaim_from_queues``
     - A reclaim from the queue manager.
     - ``ask_buf``
     - ``top-line-rate-one-context``, ``top-yellow-flood``, ``unit-buf-traffic``
   * - ``cover_both_lists_empty``
     - Both free lists empty.
     - ``ask_buf``
     - ``top-truncation``, ``unit-buf-small-traffic``, ``unit-buf-exhaust``
   * - ``cover_fallback_handed``
     - A fallback map handed over at the rotation.
     - ``ask_tl``
     - ``unit-tl-*``, ``top-regs``, ``top-grant-deadline``
   * - ``cover_delim_on_time``
     - A burst judged on time.
     - ``ask_tl``
     - ``unit-tl-*``, ``top-grant-deadline``, ``top-grant-delimiter-on-time``
   * - ``cover_delim_out_of_window``
     - A burst judged out of window.
     - ``ask_tl``
     - ``unit-tl-*``, ``top-grant-delimiter-outside``
   * - ``cover_delim_missing``
     - A burst judged missing.
     - ``ask_tl``
     - ``unit-tl-*``, ``top-grant-delimiter-suppress``, ``top-grant-delimiter-missing``
   * - ``cover_delim_on_edge``
     - A delimiter report exactly the window tolerance before or after its burst's delimiter.
     - ``ask_tl``
     - ``unit-tl-*``, ``top-grant-delimiter-on-time``
   * - ``cover_rate_switch_due``
     - Bursts of the previous map still being closed after the port switched rate.
     - ``ask_tl``
     - ``unit-tl-*``, ``top-grant-rate-switch``
   * - ``cover_clipped_map``
     - A map with its clipped bit raised.
     - ``ask_dba``
     - ``unit-dba-random``, ``unit-dba-clip``, ``top-grant-rate-switch``, ``top-layout-pass-time``
   * - ``cover_report_meets_read``
     - A queue report for an ID in the cycle the mapper reads that ID.
     - ``ask_dem``
     - ``unit-mapdem-dem``, ``unit-mapdem-dem-random``, ``top-layout-report-sweep``
   * - ``cover_command_before_init``
     - A table command written before ``init_done``, held until the tables are ready.
     - ``ask_csr``
     - ``unit-csr``, ``top-regs``, ``top-layout-regs``
   * - ``cover_read_with_write``
     - A read address taken in the cycle a write completes.
     - ``ask_csr``
     - ``top-regs``, ``top-layout-regs``, ``top-reset``

In the last coverage run every point but ``cover_drift_two_events`` was hit
at full size, and a few checker instances missed some of their points: the
layout-size checkers of the policer, timeline, allocation engine and demand
tracker, the timeline checkers of ports 1 to 3 for the out-of-window, missing
and window-edge points, and those of ports 2 and 3 for the rate switch.
``top-grant-drift-corners``, ``top-grant-event-wrap`` and
``top-layout-event-wrap`` now drive these timeline cases on every port and on
the layout build, and the first makes two drift events arrive in one cycle.
Run alone with coverage, the first two hit these points on every port and
``cover_drift_two_events`` on port 0. The coverage note (*Code coverage*,
Cover points) gives the counts per instance that were taken and the
layout-size points that no top-level test can reach. Run alone with coverage,
``top-layout-pass-time`` hits the layout-size ``cover_clipped_map`` and
``top-layout-report-sweep`` the layout-size ``cover_report_meets_read``.

Top-level verification of the commit
====================================

Shadow registers, the staged-write queue and the apply are checked at the
ports of ``ask_top`` through the register model. It keeps a shadow and an
active copy of every shadowed register, the staged rows with their order, and
the armed apply with its ``F``, its row cycles ``W_k`` and its pass start
``P``, all computed from the write cycles of ``COMMIT`` and the staging
writes. The harness advances it every cycle. In cycle ``F - 1`` it copies the
shadows, and in each ``W_k`` it hands the replayed row to the frame model, the
grant model and the drift model as a table write of that cycle. The replay
follows the interface note: the profile, group scaling and terminal rows
first in 4-cycle slots, so ``P = F + 4a`` for ``a`` such rows, then the
policer and aggregate rows in 16-cycle slots beside the pass, with the commit pending until
the end of the last slot. ``replay_plan`` in ``dv/model/reg_map.*`` gives
these cycles to the model and to the tests. A response that the interface
note fixes is compared exactly, and ``COMMIT_STATUS`` is compared in every
cycle it is read. ``STATUS.table_error`` is not compared between ``F - 1``
and the end of the replay, where the note does not say in which cycle of a
slot an owner answers. The harness also fails a write accepted within 33
cycles of a staging write of a group scaling row with ``Up > Lo``, while the
block computes the row's reciprocal.

Every frame-path and grant-path test configures, commits and waits for the
apply before the traffic that depends on it, so each commit adds up to a frame
to its run.

Tests
-----

The protocol tests are listed in ``dv/top/commit.mk`` (``make commit-test``)
and the random mode tests in ``dv/top/modes.mk`` (``make modes-test``).

============================== ================================================================ ============================
test                           what it checks                                                   covers
============================== ================================================================ ============================
``top-commit-stage``           a staging write immediately followed by ``COMMIT``, the row      staging meeting ``COMMIT``
                               replayed by that apply
``top-commit-frame-edge``      ``COMMIT`` written in ``F - 3`` (applies at ``F``) and in        commit at the frame edge
                               ``F - 2`` (applies a frame later), shadows and rows on both
                               sides
``top-commit-pending``         every kind of write while pending refused, ``IRQ_STATUS``,       writes while pending
                               ``IRQ_ENABLE``, ``STAT_INDEX`` and ``STAT_CMD`` accepted with
                               their effect, a write accepted in ``P``
``top-commit-queue-full``      256 policer and aggregate rows accepted, a profile and an        full queue
                               aggregate row refused as the 257th, all 256 replayed
``top-commit-busy``            ``COMMIT`` while a table command is busy                         commit meeting a command
``top-commit-table-read``      read commands of staged tables, aggregate config included,       immediate reads
                               return the active row before the apply and the new row after it
``top-commit-status-depth``    ``COMMIT_STATUS`` read in chosen cycles around every ``W_k``,    queue depth
                               with aggregate rows among the staged rows
``top-commit-scaling-error``   group scaling rows with ``Up <= Lo`` replayed between good       replayed owner error
                               rows, ``table_error`` at the end of each slot, replay goes on
``top-commit-shadow-effect``   ``HANDOVER_CYCLE`` seen in each frame's first grant record,      shadow copy at ``F``
                               port enable and ``MAX_LENGTH`` seen through the drop counters
``top-commit-reset``           reset in the middle of a replay, then an access in the first     reset during an apply
                               cycle after reset, the queue empty and every register at its
                               reset value
``top-layout-commit``          the full queue on the layout build                               layout build
``top-commit-aggregate``       seven commits of profile, group scaling, terminal, policer and   aggregate rows through the
                               aggregate rows in interleaved order, one aggregate written       commit
                               twice in an apply, one apply with no pass row and ``COMMIT``
                               written in ``F - 3`` and in ``F - 2``; the replay
                               order and every ``W_k`` worked out from the slot rules,
                               ``COMMIT_STATUS`` around every ``W_k``, the pending window
                               from ``W + 1`` to ``W_n``, ``P`` seen as the rise of
                               ``PASS_CYCLES``, a table 13 read refused while pending, and
                               minimum frames of each port's aggregate on both sides of every
                               row's ``M``, with a frame op at ``M + 2`` and at ``M - 2`` on
                               every port for a row that changes the colour; colours,
                               aggregate state and per-aggregate counters against the model
``top-commit-policer``         minimum frames for one policer context on all four ports in      R4 through the commit,
                               consecutive cycles across eight commits that raise and lower     marking and red action
                               its rates, switch colour-blind and colour-aware and drop and
                               re-mark, with other policer and group scaling rows before it
                               so that ``M`` moves, and frame ops on both sides of every ``M``
``top-commit-uplink-rate``     ``UPLINK`` switched by five commits with frames waiting across   uplink rate switch
                               ``F``, the pacer never early and a waiting frame started as soon
                               as its credit allows
``top-commit-rate``            port 0 dropped to 2.48832 Gb/s by a commit in ``F - 3`` and      port rate with old maps due,
                               raised by one in ``F - 2`` while both low-rate maps are due,     quiet window, overhead,
                               quiet-window and overhead changes on other ports, demand mode    demand mode
                               switched on port 3, every record, strobe, window, delimiter
                               outcome and ``tl_framer_rate_low`` against the model
``top-commit-pass-start``      250 profile rows and 6 group scaling rows, so ``P = F + 1,024``,  pass after an apply
                               ``PASS_CYCLES`` raised by exactly that, ``COMMIT_STATUS`` in
                               the replay, and maps that miss a deadline set 256 cycles
                               after the usual pass end falling back
``top-commit-apply-worst``     every port on the longest mix of steps (non-assured requests     apply time target
                               that fit, best effort over the frame in two rounds and a
                               sweep, the fill), ports 2 and 3 at the low rate, ``DEADLINE``
                               30,000 on every port, then a full queue of 256 group scaling
                               rows applied before that pass; every map against the model,
                               the maps after the apply full, ``PASS_CYCLES`` at most 30,000
``top-modes-random-1``, ``-2`` 14 frames of Ethernet frames, reports, delimiters and handover   every run-time mode with
                               on four ports while random commits change port rate, demand      traffic
                               mode, marking, red action, uplink rate, quiet window,
                               overhead, thresholds and profile words, committed right after
                               staging, in ``F - 3``, in ``F - 2`` or a frame later; every
                               color, admission, uplink frame, record, strobe, window and
                               outcome against the models
``top-layout-modes-random-1``  the same with seed 1 on the layout build                         every mode at the layout
                                                                                                size
============================== ================================================================ ============================

The random mode tests end every Ethernet frame by frame cycle 30,300, so no
frame is in progress at an apply, which is the one case the interface note
leaves free. They do not change ``MAX_LENGTH`` or ``HANDOVER_CYCLE``, clear
terminals or fill the queue, which the protocol tests above do. Their
congestion scales fall strictly between 0 and 65,536 in only a few maps per
seed (0 to 10 group maps), so scaling between the thresholds after a commit
is checked mostly by ``top-grant-congestion``.

Status
------

The whole of ``make test`` was run on the tree with the allocation fixes,
the report age limit, the shorter apply and the tests above. 156 of its 163
tests passed. The seven others (``top-regs``, ``top-regs-rinit``,
``top-layout-regs``, ``top-reset``, ``top-commit-busy``,
``top-commit-reset`` and ``top-commit-table-read``) failed on two faults of
the testbench, not of the design. The register model held writes from cycle
0, before any group scaling row was staged, and the two read-back tests of
the staged tables read them at ``P + 1``, while the policer rows now replay
after ``P``. With both fixed, the seven passed when run again. In that run
the random mode tests made 10 and 12 commits with 52 and 54 rows replayed.

``top-layout-modes-random-1`` first failed on a fault of the testbench. The
policer state table gives only bits 15:0 of ``last``, so the check finds the
cycle of the op that served the read from those bits. It searched up to the
cycle of the table command, while that op runs a few cycles later, so for a
context idle over 2^16 cycles it took the cycle one wrap too early. Policer
7, idle from cycle 594,082, was read by the op of cycle 661,812 and held a
full ``Tp`` (``0x16dd00000000``), which the design gives and the model agrees
with at that cycle, but the check compared it with the model refilled only
to cycle 596,276. The search now ends at the cycle after the read, and the
test passes (``make top-layout-modes-random-1``, 4,477 checks).

With the aggregate tables, lane and counters merged, ``top-regs``,
``top-regs-rinit``, ``top-layout-regs``, every test of ``make commit-test``
(``top-commit-aggregate`` among them), ``top-commit-policer`` and
``top-commit-uplink-rate`` were run and passed. The other tests of the
commit table (``top-commit-rate``, ``top-commit-pass-start``,
``top-commit-apply-worst`` and the random mode tests) were not run. Moving the model's aggregate rows 4 cycles earlier or later (one maintenance
slot) made ``top-commit-aggregate`` fail on the colours of the frames next to
``M``.

While the grant tests were moved to the commit, the grant model
was found to take delimiter reports presented in the outcome's own cycle
``T``, one cycle later than the interface note allows. It now stops at
``T - 1``, and every grant test passes with it.

Netlist checks
==============

Three checks run on netlists rather than RTL. They are not part of CI, and
``make netlist-checks`` runs all three once the layout has run. All three use the
layout build (one port, 256 allocation IDs, 512 policers and 1,024 cells),
because that is the build that is laid out.

Top-level test on the netlist
-----------------------------

``make netlist-test`` builds the top-level harness of ``dv/top`` and the
models of ``dv/model`` around the netlist that ``make synth-layout`` writes
(``build/synth/layout/ask_top.v``, or ``NETLIST_LAYOUT``). It uses the
simulator's Verilator-compatible front end with the ASAP7 platform's cell
models (``*RVT*.v`` and ``empty.v`` of ``verilog/stdcell``) and the macro
models of ``rtl/ram/macros``. When the RTL is newer than the netlist,
synthesis runs again first.

The harness drives and samples ``ask_top`` through its ports alone. No file
of ``dv/top`` reaches a signal below the top (``signals.h`` only packs and
unpacks port bits), so the harness builds unchanged around the flat netlist.
The bound checker modules of ``rtl/ask_check.f`` have nothing to bind to and
are left out. Three cases run on the netlist:

========================= ================================== ====================================================
target                    case                               what it checks
========================= ================================== ====================================================
``netlist-test-frames``   ``random_short``, seed 5, from a   300 frames of every tag format with random VIDs,
                          random initial state, as           PCPs, DEI and lengths, VLAN rows written and
                          ``top-layout-random``              policer rows staged during the traffic, queue
                                                             reports and delimiters between the frames and a
                                                             random ``tready``; each frame's verdict, colour,
                                                             admission and uplink bytes against the frame
                                                             model, the drop and colour counters,
                                                             ``REPORTS_IGNORED``, every register response and
                                                             ``frame_start`` in every cycle
``netlist-test-grants``   ``grant_report_sweep``, seed 3, as 256 random profiles and a queue report of one ID
                          ``top-layout-report-sweep``        in each of the first 1,500 cycles of three frames;
                                                             every map's records and the strobes and windows
                                                             in every cycle against the grant model
``netlist-test-modes``    ``modes_random``, seed 2, as       frames, reports, delimiters and handover together
                          ``top-modes-random-2`` but at the  for 14 frames while random commits change the
                          layout size                        modes (see the random mode tests above); every
                                                             colour, admission, uplink frame, record, strobe,
                                                             window and outcome against the models
========================= ================================== ====================================================

The mode case runs seed 2, and seed 1 runs on the RTL at the layout size
(``top-layout-modes-random-1``, under the commit tests above). The test
leaves out the bound checkers' assertions, the full build, every other
top-level case and timing, because the cells run without delays. It
runs in two states, so unknown values are the business of the reset check
below. The routed netlists, the top's among them, are not simulated. The
equivalence check below proves each of them equal to its RTL.

Reset from unknown state
------------------------

``make netlist-reset-x`` runs ``dv/netlist/ask_reset_x_tb.sv`` on the same
netlist in the simulator's four-state mode, with the cell models' specify
blocks off. Every flop and macro word starts unknown, and ``rst_n`` is
unknown for the first quarter cycle, then low for eight cycles with the clock
running. It is released just after a rising edge. The inputs stay known and
idle: no framer words, ``tl_framer_grant_ready`` and ``m_axis_tready`` high.
The bench is an AXI4-Lite master that raises ``rready`` and ``bready`` only
while it waits for a response, so a handshake never clears an unknown
``rvalid`` or ``bvalid``. It writes all ones to ``IRQ_ENABLE``, so that
``irq`` depends on every status bit, reads ``ID`` and then ``STATUS`` every
40 cycles.

While ``rst_n`` is low the seven signals that the interface note holds low in
reset must be 0 from the first rising edge on. After reset, in every cycle
for ``NETLIST_RESET_CYCLES`` cycles (40,000 by default, past the table clear
and the handover of the map for frame 1), the outputs below must be known:

=============================== ============================================================================
when                            outputs
=============================== ============================================================================
every cycle (control)           ``tl_framer_grant_valid``, ``tl_framer_burst_reset``,
                                ``tl_framer_burst_window``, ``tl_framer_rate_low``, ``frame_start``,
                                ``m_axis_tvalid``, ``s_axil_awready``, ``s_axil_wready``,
                                ``s_axil_bvalid``, ``s_axil_arready``, ``s_axil_rvalid``, ``irq``
``tl_framer_grant_valid`` high  ``alloc``, ``start``, ``size``, ``report_req``, ``quiet``, ``last``,
                                ``fallback`` of the record
``tl_framer_burst_window`` high ``tl_framer_burst_terminal``
``m_axis_tvalid`` high          ``m_axis_tdata``, ``m_axis_tkeep``, ``m_axis_tlast``
``s_axil_bvalid`` high          ``s_axil_bresp``
``s_axil_rvalid`` high          ``s_axil_rdata``, ``s_axil_rresp``
=============================== ============================================================================

The bench also requires ``frame_start`` high in exactly the first cycle of
each frame, ``ID`` to read ``0x41534B31``, ``STATUS.init_done`` within the
run, and the first grant record to be the quiet record of size 0 with
``last`` set, which is the map for frame 1. It ends with a ``$fatal`` on any
failure, and the target also fails when the run ends without its verdict
line. Outputs that a valid qualifies may be unknown while that valid is low,
and the check does not look at them then. The bench sends no frames, so the
uplink and the grant fields are seen only as far as idle operation drives
them.

``make netlist-reset-x-mutant`` shows that the bench can fail.
``dv/netlist/remove_reset.sh`` writes a copy of the netlist in the build
folder with the reset pin of the ``s_axil_rvalid`` flop of ``u_csr`` tied
high, and the target passes only when the bench fails on that copy with
unknown outputs.

Equivalence
-----------

``make equiv-<layout>`` proves the netlist of one layout equal to its RTL,
and ``make equiv`` runs every block of the layout's list and the top in turn
and fails unless each one passes. The netlist is ``EQ_NETLIST`` in the unit's
folder under ``EQ_ROOT``, by default ``build/pnr/<unit>/final.v``, the routed
netlist, with the synthesis stages of ``build/pnr/<unit>/stages`` as hints for
the search. ``EQ_NETLIST=synth.v`` checks the synthesized netlist instead.
The reference is the unit's RTL from ``rtl/ask_layout.f`` with the parameters
that ``ask_top`` gives the unit at the layout size, and the RAM macros are
compared at their pins. The claim is one way: every power-up of the netlist
behaves as some power-up of the RTL, with registers free to be merged or
moved. Units whose reference has an unknown value (a read past the end of an
array) are checked with that value as a don't-care, and their verdict line
says so. Only a proof passes. A difference, no answer within ``EQ_WALL``
seconds (3,600 by default) and a refused input fail.

The check was shown to fail. With one ``AND2`` cell of the timer's netlist
changed to an ``OR2`` it reported the difference at ``timer_all_frame_cycle``
in 35 s, and netlists built with other parameters than the reference were
refused for their port widths or left without an answer for a macro without a
partner.

The routed top is proved as a whole against ``ask_top``, so the wiring
between the blocks is checked with the rest. The design has one clock, so no
crossing is checked.

Results
-------

The figures below come from the layouts of the tree of the README (see the
synthesis note, Results). ``make pnr-units`` laid out the 12 blocks other
than ``map`` on the tree before the mapper's pass copy of the suppressed
bits, whose RTL of those blocks is the same, and ``make pnr-map``,
``make pnr-top``, ``make pnr-table``, ``make synth-layout`` and
``make netlist-checks`` then ran on this tree, so every routed netlist is
proved against the final RTL. They ran on the 8-core machine beside other
test runs.

======================================== =============================== ==================================================
check                                    measured by                     result
======================================== =============================== ==================================================
layout netlist                           ``make synth-layout``           357,098 cells, 76,384 of them registers, 127
                                                                         macros, +308 ps setup slack
frame case on the netlist                ``make netlist-test-frames``    passed, 65,543 cycles, 3,451 checks, 272 frames
                                                                         out, 13 VLAN rows and 5 policer rows (none
                                                                         committed in this seed), 53 processor-seconds
grant case on the netlist                ``make netlist-test-grants``    passed, 233,388 cycles, 5,934 checks, 6 maps
                                                                         with 1,024 grants compared, 193
                                                                         processor-seconds
mode case on the netlist                 ``make netlist-test-modes``     passed, 662,203 cycles, 4,657 checks, 12
                                                                         commits, 874 frames out, 441
                                                                         processor-seconds
reset from unknown state                 ``make netlist-reset-x``        passed, 40,000 cycles after reset with no
                                                                         unknown sample, 931 reads, 1 grant record,
                                                                         ``init_done`` seen
cut reset caught                         ``make netlist-reset-x-mutant`` passed, 2,000 unknown samples of
                                                                         ``s_axil_rvalid`` and ``s_axil_arready`` in
                                                                         1,000 cycles
routed netlists equal to the RTL         ``make equiv``                  14 of 14 proved, the 13 blocks and the top
======================================== =============================== ==================================================

The routed netlists are those of the layout table in the synthesis note
(``build/pnr/<layout>/final.v``). The cell counts below are those after
layout, fillers, decaps and taps left out:

=========== ========== ======= ================================================
layout      cells      seconds result
=========== ========== ======= ================================================
tl_timer    431        0       proved
cls         2,263      0       proved
ing         8,666      2       proved, x as don't-care
csr         10,856     4       proved, x as don't-care
stat        24,376     4       proved
pol         41,640     7       proved
dem         23,269     5       proved
buf         23,719     2       proved
sch         32,586     45      proved, x as don't-care
map         59,420     19      proved, x as don't-care
qm          62,364     31      proved, x as don't-care
dba         81,363     27      proved, x as don't-care
tl          116,956    37      proved, x as don't-care
top         429,909    220     proved, x as don't-care
=========== ========== ======= ================================================

Each check also compares the RAM macros at their pins (127 in the top). The
check was shown to fail on an earlier tree, with one ``AND2`` cell of the
timer's netlist changed to an ``OR2`` (see Equivalence), and was not shown to
fail again on this one. Not run on this tree: the netlist tests on the
routed top (they run on the synthesized netlist), any netlist test of the
full build, and timing in simulation, since the cells run without delays.
