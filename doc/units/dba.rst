Allocation engine (ask_dba)
===========================

The allocation engine runs one pass per frame. The pass starts in the first
cycle of frame ``N`` and builds the fallback and full maps of every port for
frame ``M = N + 2``. It reads the port registers once, in that first cycle,
and keeps them for the whole pass. Every step is a streaming sweep of one item
per cycle, and no step searches a RAM.

The pass has two halves. The first builds the fallback map of every port in
turn, so that all four are complete by about cycle 7,270 whatever the load. The
second goes back to port 0 and, port by port, shares what the guaranteed
step left among the non-assured and best-effort requests, runs the fill and
writes the full map.

Fallback half, per port:

#. request sweep: every allocation ID of the port is swept to the mapper and
   its answer is stored in the request RAMs. The guaranteed words are summed
   per ``frames_left`` value in two parts, the first part (poll and fixed
   words) and the assured part. The first part of each terminal is kept, and
   each part counts the terminals whose first part it is. The sums of ``N``
   and ``B`` and the weights of the IDs that ask for words in each class are
   formed;
#. cut: a scan of the 128 parts, each loaded with its words and one overhead
   per terminal counted there, finds whether the requests fit the room ``C``
   and, if not, the cut part and the words left there. The terminals whose
   first part comes before the cut are marked open;
#. guaranteed sweep: the request RAM is read in serving order, each grant is
   computed, opening terminals at the cut part while words are left, its
   budget write-back is sent to the mapper, the grant is stored for both maps,
   and its terminal is marked open. The class reservations are formed from
   the terminals of the grants;
#. terminal scan and record sweep, which place the fallback map.

Full half, per port:

#. non-assured step, then best-effort step. Each takes no sweep when its
   share ``R`` is zero or below or no ID asks for words in the class, one
   sweep when its requests fit, and otherwise two weighted rounds, each after
   a serial divide for ``k``, and the last sweep in serving order;
#. fill: a first sweep for missing guaranteed and non-assured words, a second
   for what is still missing, then the extension of the last open grant. The
   first sweep is left out when it has nothing to give, that is when the map
   was not clipped and the non-assured step met every request or had none,
   or when ``F`` is zero or below. The second always runs, because it sends
   every full grant to placement;
#. terminal scan and record sweep, which place the full map.

Cycle budget
------------

When the non-assured requests exceed their share, the last sweep of the step
gives out every word that is left, so the best-effort share is zero or below
and that step does nothing. Two mixes are then the longest, and take the same
time to within a cycle: non-assured requests that fit (one sweep) with
over-subscribed best-effort requests (two divides and three sweeps) and the
second fill sweep alone, or over-subscribed non-assured requests with both
fill sweeps. Best-effort rounds leave ``F`` at zero on a clipped port and
follow a met non-assured step on any other, so they never meet both fill
sweeps. A clipped port has at most an overhead left after the guaranteed
step and is shorter. No step depends on the rate or the quiet window.

Each sweep of 512 IDs takes 512 issue cycles and drains before the next
begins, so rows written back never meet a read of the next sweep.

=============================================== ============ ==========
step                                            per port     four ports
=============================================== ============ ==========
setup and done                                  2            8
request sweep and answer drain                  519          2,076
cut scan, fetch and load a cycle each           131          524
guaranteed sweep and write-back                 517          2,068
terminal scan and record sweep                  650          2,600
**fallback half**                               **1,819**    **7,276**
setup, hand-over to the scan and done           3            12
non-assured step, one sweep                     519          2,076
best-effort step, two divides and three sweeps  1,621        6,484
second fill sweep and extension                 519          2,076
terminal scan and record sweep                  649          2,596
**full half**                                   **3,311**    **13,244**
**end of the pass**                                          **20,520**
=============================================== ============ ==========

A sweep takes 517 cycles with its drain and a divide 33, and each class step
spends one cycle on every decision between them.

The measured worst case is 20,521 cycles at both 9.95328 and 2.48832 Gb/s,
for both longest mixes (``unit-dba-worst``, which runs each load at both
rates), against the target of 30,000. A pass in which every port is clipped
ends at about 14,540. The pass of a frame with a commit starts after the
replay of the staged profile, group scaling and terminal rows, at most 1,024
cycles after the frame start (the interface note, Shadow registers and
commit), and ends later by as much. ``top-commit-apply-worst`` runs the
longest such apply, 256 group scaling rows, before the longest mix of steps,
and its pass ends in frame cycle 21,537 (``PASS_CYCLES``).

Ports
-----

=================================================== ===== ==================================================
port                                                dir   use
=================================================== ===== ==================================================
``csr_dba_pass_start``                              in    starts the pass when the engine is idle
``timer_dba_frame_cycle``                           in    sampled for ``dba_csr_pass_cycles``
``timer_dba_frame_number``                          in    ``M`` is this plus two, taken at pass start
``csr_dba_regs``                                    in    rate, guard, preamble, delimiter and quiet window
``dba_map_sweep_valid``, ``dba_map_sweep``          out   one ID per cycle
``dba_map_frame``                                   out   ``M``, held from pass start
``map_dba_request_valid``, ``map_dba_request``      in    answer exactly 4 cycles after its sweep
``dba_map_budget_valid``, ``dba_map_budget``        out   one write-back per ID and pass, fixed and assured
``dba_tl_write_valid``, ``dba_tl_write``            out   one record per cycle on the shared bus
``dba_tl_done_valid``, ``dba_tl_done``              out   one pulse per map, after its last record
``dba_csr_clipped``                                 out   one-cycle pulse on the port's bit
``dba_csr_pass_cycles``                             out   frame cycle of the last full done
=================================================== ===== ==================================================

Parameters
----------

==================== ======= ======================================================
parameter            default use
==================== ======= ======================================================
``NUM_PORTS``        4       ports served in one pass
``ALLOCS_PER_PORT``  512     allocation IDs of each port, a power of two
``NUM_TERMS``        128     terminals of each port, a power of two
``MAX_FRAMES_LEFT``  64      highest ``frames_left``, and half the parts of the cut
``FRAME_WORDS_FULL`` 38,880  frame words at 9.95328 Gb/s
``FRAME_WORDS_LOW``  9,720   frame words at 2.48832 Gb/s
==================== ======= ======================================================

The build uses the defaults of the last four, and only the map proof sets
them smaller, so that a whole pass at its size takes under 200 cycles. A
terminal number must be below ``NUM_TERMS``.

Modules
-------

============== ==============================================================
module         contents
============== ==============================================================
ask_dba        pass sequencer, request sweep and request RAMs
ask_dba_cut    part sums, terminal first parts and counts, room, cut scan
ask_dba_tally  class reservations, request sums and weight sums per port
ask_dba_grant  guaranteed sweep, terminals opened at the cut, budget write-back
ask_dba_share  class steps, fill sweep and the grants so far
ask_dba_divide serial divider for ``k``
ask_dba_fill   open terminals per port, fill words and the last open grant
ask_dba_place  grant store, terminal totals, burst placement and records
============== ==============================================================

Pipelines
---------

Cycles are counted from the first item of each sweep. Items follow one per
cycle with no stall.

============ ======================================================================
cycle        request sweep
============ ======================================================================
S            ``dba_map_sweep_valid`` with ``{alloc, port}``
S + 4        answer from the mapper
S + 5        answer registered, inactive IDs forced to ``G = N = B = 0``
S + 6        request RAMs written, part sums, class sums and terminal first part updated
S + 7        terminal counts of the old and new first part updated
============ ======================================================================

The first part of each terminal is a flop per terminal, lowered in place by
a compare of its own, so the update needs no select. Only the counts of the
two parts involved, read through a 128-way select, take the next cycle.

============ ======================================================================
cycle        cut scan
============ ======================================================================
K            part sum and terminal count fetched
K + 1        load = part sum + count * ``OH``, saturated
K + 2        running sum compared with the room, cut part and words left taken
============ ======================================================================

After the scan every terminal compares its first part with the cut part, and
the open flags are registered before the guaranteed sweep reads them.

============ ======================================================================
cycle        guaranteed sweep
============ ======================================================================
G            request, class and budget RAMs read at ``rev((r + k) mod ALLOCS_PER_PORT)``
G + 1        RAM data, cut part ``x`` formed, terminal's open flag read
G + 2        row registered, grant computed, words left at the cut reduced
G + 3        grant stored for placement and the later steps, terminal marked open,
             class reservations updated
G + 4        budget split, first stage: ``rest = max(0, g - q)`` and ``bf + ba``
G + 5        budget write-back on the port
============ ======================================================================

The serving order comes from a counter ``k``, the reversed index ``r`` of the
map frame, one adder and a reversal of wires. The grant of an ID is ``G`` when
the port fits or its ``frames_left`` is below the cut level, and zero above
it. At the level, ``x`` is ``h = min(q + bf, G)`` for a cut in the first parts
and ``ga = G - h`` for a cut in the assured parts. ``x`` and the open flag of
the terminal are taken a cycle ahead, and an opening by the item just before
comes from a one-entry bypass. Both outcomes, terminal open and opened now,
are formed from one subtraction each (``left - x`` and ``left - OH - x``),
and so are the grants with ``h`` added for a cut in the assured parts, so
only selects follow the sign. The write-back keeps
``bf - rest`` fixed words and ``ba`` assured words, or, when ``rest`` passes
``bf``, none and ``bf + ba - rest``, which is the split in the order poll,
fixed, assured. It also sets ``poll_missed`` when the grant is smaller than
the poll, which the mapper keeps as the ID's pending poll.

============ ======================================================================
cycle        class or fill sweep
============ ======================================================================
P            request, class, guaranteed-grant and class-word RAMs read at ``r + k``
P + 1        RAM data, both 8 x 16 halves of ``weight * k`` formed
P + 2        row registered, need of the class, weighted share and unmet words
P + 3        words given: all, weighted, last-sweep or fill words
P + 4        class words written back, sums updated, full grant to placement
============ ======================================================================

The words left for the last sweep and the fill are a register updated every
cycle at ``P + 3``, so items are served in serving order without a search.
The first fill sweep adds its words to the non-assured class words, so the
second reads them back with the rest of the row. ``F`` is formed once, at the
start of the first fill sweep that runs, and carries into the second, which
alone captures the last open grant and sends the full grants to placement. The
fill reads the open flag of the item's terminal a cycle ahead, at ``P + 2``,
and takes an opening by the item just before from a one-entry bypass. Both
outcomes of the
fill (terminal open, terminal opened now) are formed from one subtraction
each.

============ ======================================================================
cycle        terminal scan and record sweep
============ ======================================================================
C            terminal totals read
C + 1        RAM data
C + 2        terminal with words: cursor written with ``{first, B + OH, slot base}``
R            grant store read at ``port * ALLOCS_PER_PORT + i``
R + 1        RAM data
R + 2        row registered, cursor read when the grant is not zero
R + 3        record formed from the cursor, cursor advanced by the grant
R + 4        ``dba_tl_write_valid``
============ ======================================================================

The totals and the cursors are read, changed and written back in
consecutive cycles. The row written in the previous cycle is still old in the
RAM read data, so it is taken from a one-entry bypass when the terminal
matches.

Arithmetic
----------

Request and part sums are kept in 17 bits and saturate, which is above any
room, so the fit, cut and class decisions are exact. The class shares and the
words left by each step are signed, because the reservations can take them
below zero. The reservation of each class is the difference of two running
reservations, formed during the guaranteed sweep as terminals first appear
in nested sets (an ID with ``g > 0``, one with ``g > 0`` or ``N > 0``, one
with any request), so a terminal whose grant shows up after its ``N`` is
still counted in the right class. The words left after the guaranteed step
are the room less the guaranteed words and the overheads of the terminals
that the sweep opened.

Each part's load adds the terminal count times ``OH``, an 8 by 10 bit
product in a stage of its own. Loads and the running sum saturate at 17
bits like the part sums.

The divider is restoring, one quotient bit per cycle, with the 16-bit share
shifted up by 16 bits as dividend and the 17-bit weight sum as divisor. A
weight sum of zero gives ``k = 0`` at once. The weighted share is
``weight * k_high + floor(weight * k_low / 65,536)``, which equals
``floor(weight * k / 65,536)``.

The share starts a division or a sweep straight from its class compare, so
that compare must not drive the enables of wide registers. The divider's
operands follow its inputs in every idle cycle, and a start only sets the
running flag and clears the quotient. A start is therefore taken only while
the divider is idle, which the share keeps and the checker asserts. The
words left for the last sweep are loaded in every cycle outside a sweep, so
they hold the value of the cycle that starts it.

The class words of the port in hand read as zero until the first sweep of
their class has written every row. In a fill sweep the class words and the
total are summed with each word count the fill can give (none, the room
with the terminal open, the room less ``OH`` or the unmet words), and the
fill's flags select one, because adding the fill's result put a second carry
chain behind the fill's room subtraction. The extension is registered before
the rewrite of its grant, which adds its words to the terminal total without
a new record. A full grant carries ``report_req`` only when its guaranteed
grant is at least one word.

RAMs
----

================= ================================= ===== ============ ===================================
RAM               rows                              bits  wrapper      full-size mapping
================= ================================= ===== ============ ===================================
request           ``NUM_PORTS * ALLOCS_PER_PORT``   48    ask_ram_1p   2 x fakeram7_2048x39
class requests    ``NUM_PORTS * ALLOCS_PER_PORT``   56    ask_ram_1p   2 x fakeram7_2048x39
budgets           ``ALLOCS_PER_PORT``               60    ask_ram_1p   4 x fakeram7_256x32
guaranteed grants ``NUM_PORTS * ALLOCS_PER_PORT``   16    ask_ram_1p   1 x fakeram7_2048x39
class words       ``ALLOCS_PER_PORT``               32    ask_ram_2p   4 x fakeregfile_128x64
grant store       ``NUM_PORTS * ALLOCS_PER_PORT``   24    ask_ram_1p   1 x fakeram7_2048x39
terminal totals   ``NUM_PORTS * 128``               26    ask_ram_2p   4 x fakeregfile_128x64
terminal cursors  128                               26    ask_ram_2p   flops
================= ================================= ===== ============ ===================================

The request, class-request and guaranteed-grant RAMs hold every port, since
the full half starts after all fallback maps. The budgets are used only by
the guaranteed sweep and hold the port in hand. The grant store holds the
fallback grants until the port's fallback map is written, and then its full
grants. The 128 part sums and terminal counts, the first part of each
terminal, the open flags at the cut, the tally flags of the port in hand and
the open flags of every port (4 x 128) are flops. In the layout build (one
port, 256 IDs) the request, class-request and budget RAMs map to two
fakeram7_256x32 each, the grant store to one, the class words to two
fakeregfile_128x64, and the guaranteed grants and terminal totals stay in
flops.

Reset and errors
----------------

Reset returns the engine to idle and clears every valid, counter, sum, tally
and flag. The RAMs are not cleared, so no walk is needed after reset and
``init_done`` is not involved. Every row is written in a pass before it is
read, the port's terminal totals are cleared by a 128-cycle walk at the start
of each half, and a cursor is written by the scan for every terminal that the
record sweep will look up. A reset in the middle of a pass abandons it, and
the next pass starts at cycle 0 of the next frame.

Clipping is the only error this unit raises. A room below zero, for example a
quiet window longer than the frame, clips every grant to zero and pulses the
port's bit even when no ID asks for words.

The checker asserts:

- the mapper's four-cycle answer, ``frames_left`` from 1 to 64, and the pass
  idle at every frame start and from frame cycle 30,000;
- no guaranteed grant above ``G``, no share of the cut part above the words
  left, a terminal opened at the cut only with more than ``OH`` words left,
  and guaranteed words with the overheads they open never above a room of
  zero or more;
- no class grant above the class need, no last-sweep grant above the words
  left, no fill grant above the unmet words or the room, the class totals
  never above the share, and full grants sent to placement only by the
  second fill sweep and the extension;
- the divider started only when idle and answering only after a start, and a
  divide state always with the divider running or answering;
- ordered class reservations, so no class reservation is below zero;
- in a checker of its own on ask_dba_cut, no terminal count taken below zero,
  and the counts summing to the terminals with words once no move is in
  flight.

Cover points: a clipped map, a cut in the assured parts, a terminal opened
at the cut, a terminal left closed at the cut with words left, both rounds
run, a round with a zero weight sum, the last sweep giving words, each fill
sweep giving words, the first fill sweep left out, and the extension used.

Verification
------------

The testbench drives ask_dba and the frame timer with a stand-in mapper that
answers every sweep from a table of requests after four cycles. Requests are
formed from profiles as the mapper forms them (poll, fixed and assured
budgets, demand, class limits, maximum, scale and weight), and inactive IDs
keep their request fields so that the engine must ignore them. The reference
model computes both maps, both budget write-backs and the clipped bits from
the interface note. Every record is checked in its slot, every done in its
fields and order, and the pass cycle register against the last full done.
The named cases are also checked against fixed sizes written into the
test apart from the model.

========================== ================================================================= =======
test                       stimulus                                                          checks
========================== ================================================================= =======
``unit-dba-random``        six passes of random rates, overheads, windows and loads          248,567
``unit-dba-random-init``   four random passes from a random initial state                    146,498
``unit-dba-clip``          the clipping cases below, then a random pass                      87,036
``unit-dba-quiet``         eight passes of quiet windows at both rates                       388,198
``unit-dba-load``          all 2,048 IDs active, four on each of 512 terminals               183,644
``unit-dba-reset``         a reset in the fallback half, then three passes                   134,611
``unit-dba-share``         the class cases below, then six over-subscribed random passes     318,618
``unit-dba-reset-share``   a reset in the full half, then the class cases and random passes  197,111
``unit-dba-overhead``      the overhead cases below, then three clipped random passes        75,030
``unit-dba-fill-order``    the fill cases below, then three random passes                    142,510
``unit-dba-rotation``      16 map frames of a few low-index IDs over capacity on each port   269,553
``unit-dba-worst``         the worst case, each load at both rates, printed against target   455,108
``unit-dba-layout``        one port with 256 IDs, four random passes                         16,246
========================== ================================================================= =======

Random loads range from light to far over capacity in each class: light,
best effort over-subscribed, non-assured over-subscribed and guaranteed
clipped, with a quarter of the words at the low rate.

The clipping cases:

* at 38,880 words, an ID with 100,000 fixed words per four-frame interval in
  its first frame beside an ID with 1,000 words per one-frame interval, which
  must get all 1,000 words;
* a low-rate port with a quiet window and 512 IDs at one level, served from
  the rotating index;
* requests that fill the room exactly, which is not clipped;
* requests one word over the room, cut at one frame left;
* a cut in the assured parts: ten IDs of 3,000 fixed and 1,000 assured words
  at one level, where eight get 4,000, one 3,800 and one 3,000;
* a cut in the first parts of ``frames_left = 2`` after the assured words of
  ``frames_left = 1``, where the last ID gets 760 fixed words and none of the
  level gets assured words.

The class cases, each on a port of its own:

* shares at a round boundary: 80 words over weights 1, 2 and 5 give exactly
  10, 20 and 50;
* a round with ``Wt = 0``: both rounds add nothing and the last sweep gives
  20 and 10 words in serving order;
* ``R`` exactly equal to the sum in both classes, served in one sweep each;
* S5: 100 words over three requests of 60 with weights 3, 3 and 1 give 42,
  42 and 14 in the first round, nothing in the second, and the 2 words left
  go to the first unmet non-assured request before best effort gets any;
* R7: 28 terminals with 38,500 guaranteed words and 8-word overheads beside
  100 best-effort-only terminals. Every guaranteed word is granted without a
  clip, the best-effort reservations are released, and the fill opens three
  best-effort terminals with 50, 50 and 32 words;
* R10: a 12-word overhead with 12 words left, every open terminal met and
  one unopened terminal waiting. The last open grant below its maximum grows
  by 12 words, and an ID at its maximum later in the sweep is passed over.

The overhead cases (review case C1):

* the review's case: a one-frame ID with 38,000 fixed words, at its maximum,
  beside 127 terminals each polled for one word at eight frames left. The ID
  gets all 38,000 words in both maps. The polls are cut with 872 words left,
  which open 96 terminals of 9 words each, so both maps hold 97 records;
* a cut in the assured parts with two terminals that have assured words
  only. After the first part of 30,000 words, 8,872 words are left. The open
  terminal's ID gets its 5,000 assured words, the first closed terminal
  served opens with 3,864, and the other gets nothing.

The fill cases (review case C8):

* 12 words left for two non-assured terminals, whose reservations leave the
  step no room, and a best-effort terminal served before both. The fill
  gives the first non-assured ID served 4 words after its overhead, and best
  effort nothing;
* a clipped port with 8 words left at the cut, too few to open the cut
  level's terminal. The non-assured step gives its 5 words on an open
  terminal, and the first fill sweep gives the 3 words left to a guaranteed
  request above the cut on that terminal.

The rotation test (review case C15) places 4, 3, 8 and 2 IDs of equal fixed
requests at indices 0 up on the four ports, so that exactly one of them is
cut short in every frame. Over map frames 2 to 17, in every run of ``2^j``
frames from a multiple of ``2^j``, each ID must be cut short exactly once
when the port has ``2^j`` of them, and once or twice on the port with three.

Synthesis
---------

Synthesis of the unit alone at the slow corner, with the block's constraints,
gave 38,488 cells of which 9,780 are registers, and met the 3,215 ps clock
with 502 ps of slack, or 122 ps by the estimate of the layout. Those figures
predate the fixes of review cases C1, C8 and C15 and were not taken again.

In the layout build after the fixes (``make synth-layout``), the engine's
latest endpoint had 300 ps of slack, in the class words of the share stage,
from the port plan through the fill. The share's divider, started from the
class compare, came out 65 ps late in one run of the layout build, and had
351 ps before the change below, when the class words had 323 ps. On the
current tree the share's latest endpoint is the fill's extension size, with
643 ps in the full build and 648 ps in the layout build, and no endpoint of
the divider is among the 5,000 latest that ``make synth`` lists, which end
at 719 ps and 767 ps. The guaranteed sweep first came out
80 ps late, from the terminal through the open-flag select and the room
arithmetic into the grant, so the cut part and the open flag are taken a
cycle ahead. The write-back split and the weighted-share multiply take two
stages, and the cut scan and the fill read their 128-way select a cycle
ahead, because in one stage they came within about 40 ps of the clock.
