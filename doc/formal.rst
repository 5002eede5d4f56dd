Formal proofs at small sizes
============================

We prove two of the block's invariants with SymbiYosys on small instances of
the RTL: the grant map of the allocation engine (no overlap, the burst
overhead ahead of every burst, everything inside the frame less the quiet
window) and cell conservation in the buffer (a cell is never handed out twice,
never returned twice or early, and always returned once its frame is given
up). Each proof has a harness of its own in ``formal/``. It instantiates the
unit at small parameters, drives it from a constructive stand-in of its
neighbours, tracks one or two symbolic items or a tally in ghost books, and holds the properties as
one-expression immediate assertions, because the synthesis front end takes
nothing else. The same properties are written again as concurrent SVA in a
checker bound to each harness (``formal/twins``) and run in the simulator,
and the map twins run in Verilator as well.

``make formal`` runs every proof and twin simulation in parallel and
prints ``formal: N passed, N failed``. It fails on any failed, undecided or
timed-out proof unless ``dv/known_failures.txt`` lists its name with that
result (``formal-grant-map`` is listed for a time-out only, so a
counterexample or a missing result of it fails). Each
proof gets at most 480 s (``FORMAL_TIMEOUT``), except the share's, which
took 252 s to 479 s in the five runs listed under Results, the slowest on a
loaded machine, and gets 1,200 s so that a busy machine does not end it.
Results, logs and run times go to ``build/formal/results``. The proof script of the whole-engine map check
also holds a ``prove`` task (PDR) for an unbounded attempt, which
``make formal`` does not run. The room lemmas, the round divider, the class
steps of the share, the engine's own logic, the placement and the cells, the
cells' return bound included, are proved by k-induction
(``formal-grant-map-cut``, ``-sweep``, ``-fill``, ``-divide``, ``-share``,
``-engine``, ``-place`` and ``formal-cells-prove``).

Map invariants
--------------

The map invariant is proved in two parts that meet at the inputs of the
placement unit ``ask_dba_place``. The room part shows that the grants the
engine hands to placement, with one overhead for every terminal that gets
words, fit the frame less its quiet window. The placement part runs
``ask_dba_place`` alone, offers it any grants in the engine's order whose
tally fits, and asserts the map invariants on the records it writes. The
placement part assumes only what the room part asserts.

Each unit of the engine is proved on its own, against a stand-in of the rest
of the engine. A further proof runs the engine's own logic (the pass
sequencer, the request sweep, the request store and the tally unit) against
stand-ins of the units, and asserts what the unit proofs assume of the engine.
Together they give the composed result below.

All harnesses are built at small sizes through parameters (the engine's
``NUM_TERMS``, ``MAX_FRAMES_LEFT``, ``FRAME_WORDS_FULL`` and
``FRAME_WORDS_LOW``, and each unit's own ``ALLOCS_PER_PORT``, ``NUM_TERMS``
and ``MAX_FRAMES_LEFT``, whose defaults are the full build's values), so no
copy of the package is needed and the RTL is read unchanged.

Room of the maps
~~~~~~~~~~~~~~~~

The room is split into five lemmas, each proved on one unit alone by
k-induction (smtbmc with bitwuzla):

- the cut (``ask_dba_cut``) finds the cut of the rows it was given, and the
  words and overheads ahead of that cut, with the words left at it, fit the
  room;
- the guaranteed sweep (``ask_dba_grant``) never hands out more than the cut
  left, which makes the fallback map fit;
- the fill (``ask_dba_fill``) never fills or extends past the words left,
  which makes the full map fit once the class steps have left their grants
  within the room;
- the divider (``ask_dba_divide``) gives ``k = floor(R' * 65,536 / Wt)``;
- the class steps (``ask_dba_share`` with its divider and fill) never give a
  class more than its share, an ID more than its request or a round more than
  its words, and leave the grants with their overheads within the room at the
  fill start.

============================== ================== =============================================== =====
target                         unit               size                                            depth
============================== ================== =============================================== =====
``formal-grant-map-cut``       ``ask_dba_cut``    2 rows, 2 terminals, ``frames_left`` 1, words   6
                                                  up to 15, overhead up to 7, frame and quiet
                                                  window up to 63 words
``formal-grant-map-sweep``     ``ask_dba_grant``  2 rows, 2 terminals, ``frames_left`` 1 or 2,    7
                                                  words up to 7, overhead up to 3, words left at
                                                  the cut up to 31, any cut and serving order
``formal-grant-map-fill``      ``ask_dba_fill``   one port, 4 IDs, 4 terminals, words up to 15,   8
                                                  overhead up to 7, frame and quiet window up to
                                                  63 words
``formal-grant-map-divide``    ``ask_dba_divide`` full widths, words below 64, weight sums below  1
                                                  8, a start in any cycle
``formal-grant-map-share``     ``ask_dba_share``  one port, 2 IDs, 2 terminals, requests up to 7, 6
                                                  weights up to 3, overhead up to 3, frame and
                                                  quiet window up to 63 words
============================== ================== =============================================== =====

The depth is that of both the base case and the induction step. Each target
has a ``cover`` task (``formal-grant-map-cut-cover`` and so on) that reaches a
full operation: a cut in the assured parts with words left and an open
terminal, and a cut that fits, at step 12; a sweep that ends with the whole
room handed out, at step 8, and a grant that opens its terminal at the cut,
at step 5; an extension of the last open grant after a fill, at step 7, and
fill words given in the cycle after an item opened its terminal, at step 4; a
quotient with a remainder, at step 34; a grant of the best-effort step's last
sweep, at step 30, and an extension after both classes gave words, at step
32. A weighted round needs the divider's 33 cycles, beyond the cover run's
reach within the time limit, and is reached in the share's twin runs, which
count its grants and fail without them.

Each harness drives its unit from a stand-in that keeps the order of the
engine, holds the rows and the port registers free but fixed, and keeps ghost
books next to the unit. The books are written as assertions, which makes them
the strengthening that k-induction needs. The books of the cut and the fill
are inductive at their depth. Those of the sweep are not on their own, so its
depth covers a whole sweep instead: a sweep of two rows hands out its last
grant within seven cycles of its start, and it starts only when the unit is
idle, so an induction window that ends in a violation holds the start.

The books are shared modules, so that the same logic checks the units inside
the whole engine in the twin runs:

===================================== ==========================================================
module                                contents
===================================== ==========================================================
``ask_grant_cut_books``               the steps of the cut, and its sums, counts and scan against
                                      the rows added so far and the cut of the rows
``ask_grant_cut_spec``                the cut of a set of rows, worked out row by row from the
                                      unit note: the first part whose load with the load ahead
                                      passes the room, the words left there and the terminals
                                      whose first part comes before it
``ask_grant_cut_total``               the words of each row ahead of a cut, the terminals whose
                                      overhead it counted, and their total with the words left
``ask_grant_sweep_books``             the fallback map's tally, and the words still to come: the
                                      rows not yet granted, the cut words of the item in the last
                                      stage, the overheads not yet charged and the words left
``ask_grant_fill_books``              granted words, filled words and one overhead for every open
                                      terminal since the clear, the room at the fill start, and
                                      the extension
===================================== ==========================================================

The harness ``ask_grant_cut_proof`` adds two held rows in index order, with
any gaps, after a clear, and starts the scan in any cycle after the last add,
the next one included, which is when the engine starts it. Rows, overhead,
frame and quiet window are free and held. It asserts:

=============================== ================================================
property                        violated when
=============================== ================================================
sums, counts, first parts       a part sum, a terminal count (with a move in
                                flight) or a terminal's first part differs from
                                those of the rows added so far
scan                            a stage of the scan, the running sum or the cut
                                taken so far differs from what the age of the
                                scan gives, or the part-ordered loads differ
                                from the loads of the rows
cut                             after the scan, the fit, cut level and part,
                                words left or open terminals differ from
                                ``ask_grant_cut_spec``
what the cut leaves             after the scan, a row with words ahead of the
                                cut has no overhead counted, or the words and
                                overheads ahead with the words left are not
                                zero and pass the room
=============================== ================================================

The harness ``ask_grant_sweep_proof`` runs the sweep over two held rows with
any cut that counts the overhead of every terminal with words ahead of it,
which is what the cut proof asserts. The read data of the request RAM is the
held row of the address read a cycle before. It asserts that the fallback map
tally plus the words still to come always equals what the cut left
(``ask_grant_cut_total``), that the tally never passes it, and that every ID
gets one grant, on its row's terminal and no larger than its ``G``.

The harness ``ask_grant_fill_proof`` drives ``ask_dba_fill`` like the share
does: grants of any size and terminal after a clear, a fill start, items that
move from the read of their terminal to the fill words and to the full grant
one cycle apart, an optional first sweep, the final sweep and the extension a
cycle after it has drained. It asserts that, before the fill, the fill's own
sums and open flags match the books and the reservation is one overhead per
open terminal, and that from the fill start:

=============================== ================================================
property                        violated when
=============================== ================================================
books of the fill               granted, filled and overhead words plus the
                                words left differ from the frame less the
                                window, or something is filled when the grants
                                and overheads had already passed it
fill words                      an item gets more than its unmet words
extension                       the extension passes the words left, or is not
                                the last open grant below its maximum, on an
                                open terminal, grown to at most its maximum
full map                        the books with the extension pass the frame
                                less the window
=============================== ================================================

What each lemma assumes, and where it is shown:

======================== ===================================================== =========================================
lemma                    assumes                                               shown by
======================== ===================================================== =========================================
cut                      each row added once, in index order, between a clear  engine proof (``cut_add_wrong``,
                         and the scan; port registers held                     ``cut_start_wrong``, ``cut_clear_wrong``,
                                                                               ``plan_held_wrong``)
sweep                    the rows read are the rows added; the cut holds and   engine proof (``sweep_read_wrong``,
                         counts every terminal with words ahead of it; a start ``sweep_env_wrong``); cut proof (what the
                         only while the sweep is idle                          cut leaves)
fill                     an item holding words before the fill sits on an open share proof (``share_held_closed``,
                         terminal; granted words below 65,536; registers       ``share_granted_wide``); engine proof
                         change only after a clear                             (``plan_held_wrong``)
full map (composition)   grants of the class steps with their overheads fit    share proof (``share_over_room``, and
                         the room at the fill start; the full map handed to    ``full_tally_wrong`` on the share's
                         placement is exactly the granted and filled words     grants); engine proof
                         with one overhead per open terminal and the extension (``full_map_wrong``, the share's grants
                                                                               are exactly what placement gets)
share                    rows read are the rows of the request sweep; the      engine proof (``share_read_wrong``,
                         tallies are those of the rows and guaranteed grants;  ``share_tally_wrong``,
                         guaranteed grants at most ``G``, on the row's         ``share_room_wrong``,
                         terminal, once per ID, fitting the room or all zero;  ``share_order_wrong``); sweep proof
                         the share starts after the guaranteed step and runs   (grant within ``G``, on its row, once,
                         alone                                                 tally within what the cut left); cut
                                                                               proof (what the cut leaves)
share, divider           every quotient is ``floor(words * 65,536 / weight)``  divider proof at words below 64 and
                         for words and weights in range                        weights below 8, range asserted in the
                                                                               share proof
placement                a clear walk, grants once it has ended, one grant per engine proof (``place_order_wrong``);
                         ID and extensions of IDs with words, the scan after   sweep proof and share proof (one grant
                         every ID with placement idle, then the record sweep;  per ID, extensions, every ID placed by
                         the tally fits                                        the extension); the room lemmas above
                                                                               (tally)
engine (stand-ins)       the rules each stand-in keeps (see The engine's own   the unit proofs, except the share's rules
                         logic)                                                taken from its RTL
======================== ===================================================== =========================================

The composed result follows from the rows above. At one port, two IDs and two
terminals, with ``frames_left`` 1, requests up to 7 words, weights up to 3, an
overhead up to 3 words, frames of 10 and 40 words and a quiet window up to 63
words, every map of every pass hands placement grants that fit the frame less
its quiet window with one overhead for every terminal that gets words, and
placement writes records that never overlap, keep an overhead ahead of every
burst and stay inside the frame. These are the ranges that every proof of the
chain covers. The fallback map rests on the cut, the sweep and the engine
proof. The full map rests as well on the class steps of ``ask_dba_share``,
whose lemma below proves the facts of the full map row.

Class steps of the share
~~~~~~~~~~~~~~~~~~~~~~~~

The harness ``ask_grant_share_proof`` runs ``ask_dba_share`` whole, with its
divider and fill, at one port, two IDs and two terminals. Its stand-in keeps
the engine's order for a pass: a clear, one guaranteed grant for every ID in
index order with any gaps, the end of the guaranteed step, the share start,
and the next clear only once the share is idle. The read data is the row of
the ID read a cycle before. The class tallies are worked out from the rows and
the guaranteed grants by ``ask_grant_share_tally``, as the interface note's
non-assured and best-effort steps define them, not taken from the tally unit.

=============================== ================================================
input                           range offered
=============================== ================================================
``G``, ``N``, ``B``             up to 7 words each
guaranteed grant                up to 7 words, cut to ``G``, and every grant
                                zero unless the grants with one overhead for
                                every terminal that gets words fit the room
maximum                         up to 15 words
weight                          0 to 3
overhead                        up to 3 words
frame, quiet window             up to 63 words each
terminal, report flag, rotation free
placement idle                  free in every cycle
reset                           free after the first cycle
=============================== ================================================

Rows, rotation and port registers are free and taken at the clear, so they
hold for the pass. It asserts:

=============================== ================================================
property                        violated when
=============================== ================================================
running tally                   the tally of a class sweep passes the words it
                                was given (``R'`` of the round, ``R`` of the
                                class, or what the last sweep has left)
class share                     the words of the class in hand pass its share
                                ``R``, or are above zero while ``R <= 0``
both classes                    the class words pass ``L`` less the
                                reservations of the classes that gave words
requests                        an ID's class words pass its ``N`` or ``B``,
                                its first fill words pass ``(G + N) - (g + n)``
                                or its words pass ``G + N + B``
weighted rounds                 the weight sum of a round is not that of the IDs
                                whose request is not met, its words are not
                                ``R'``, a grant is not
                                ``min(N - n, floor(weight * k / 65,536))``, or
                                these shares of the unmet IDs pass ``R'``
fill start                      the grants and overheads pass the frame less
                                the quiet window while any word is granted
                                (``share_over_room``)
held on an open terminal        an item holding words reaches the fill on a
                                closed terminal (``share_held_closed``)
granted words                   the fill's granted words reach 65,536
                                (``share_granted_wide``)
full map                        at the extension, the words and overheads
                                placed differ from the fill's books
                                (``full_tally_wrong``)
full grants                     an ID gets a second grant, a grant other than
                                ``g + n + b + f1 + f2`` or on another terminal,
                                or an extension that does not grow its placed
                                grant by the extra words to at most its maximum
=============================== ================================================

The books of the harness hold each ID's words by class and by fill sweep as
the share hands them out, the age of the sweep, which gives the count and
every valid flag, the IDs past each stage, and the class words at the sweep
start. They are asserted against the share's RAMs, tallies and registers and
against the fill's books (``ask_grant_fill_books``), whose properties are
asserted here as well.

The divider is proved on its own by ``ask_grant_divide_proof``, with a start
in any idle cycle, words below 64 and weight sums below 8, which covers what
the share harness offers. A start during a division is assumed away, because
the divider ignores it. The share harness asserts that the divider runs only
in the divide state, and the share starts it only from the class and round
steps, so the share never gives one. It asserts that every quotient is
``floor(words * 65,536 / weight)``, or zero for a zero weight
(``ask_grant_divide_books``), and that after ``s`` steps the quotient holds the
top ``s`` bits of the result and the remainder what is left of the top ``s``
bits of the dividend, below the weight. The share harness assumes the
quotient and asserts that the divider's inputs stay in that range.

The harness ``ask_grant_map_proof`` runs ``ask_dba`` whole with one port,
four allocation IDs, four terminals, ``frames_left`` from 1 to 2 and frames of
400 and 100 words. A stand-in mapper answers every sweep exactly four cycles
later with free requests in every class.

=============================== ================================================
input                           range offered
=============================== ================================================
active, terminal, report flag   terminal below 4
``frames_left``                 1 or 2
poll, fixed and assured budgets up to 511 words each
``G``, ``N``, ``B``, maximum    up to 511 words each
weight                          0 to 255
guard, preamble, delimiter      up to 31 words each
quiet window and its period     free
rate, frame number              free, frame start only while the engine is idle
reset                           free after the first cycle
=============================== ================================================

No class is held at zero, so the cut, the non-assured and best-effort steps
with their weighted rounds and last sweeps, the release of unused
reservations, the fill, the extension of the last open grant and both maps are
all open to the solver. The harness follows the grants on the placement
unit's ports as ``ask_dba`` drives them. It sums, per map, the words handed
over and one overhead for every terminal that gets words, and asserts:

=============================== ================================================
property                        violated when
=============================== ================================================
room                            the map has words and the quiet window plus
                                the tally passes the frame's words
grant in its step               a grant comes outside the grant step of a map
every ID once                   an ID gets a second grant that is not an
                                extension
extension                       an extension names an ID without words, another
                                terminal, or a size other than the old plus
                                the extra words
scan after every ID             the terminal scan starts before every ID has
                                its grant
no start while busy             the scan or the record sweep starts while
                                placement is busy, or a clear walk starts
                                inside a map
=============================== ================================================

Its twin runs also carry the books of the three lemmas on the units inside the
engine, each lemma's assumptions and the three facts of the class steps, and
count the grants and extensions they reach, failing without them. They drew a
longest pass of 188 and 189 cycles from the frame start to the last map done, so a
bounded check from reset must reach depth 190 to cover a full pass.
``formal-grant-map`` runs BMC (abc bmc3) of this harness to that depth. It is
undecided (see Known issues).

Each lemma was run once against a copy of its unit in the build folder with
one planted fault, and failed:

==================== ======================================== ======================================
unit                 fault planted in the copy                result
==================== ======================================== ======================================
``ask_dba_fill``     An item's fill words on a newly opened   ``formal-grant-map-fill`` fails at
                     terminal leave the overhead in the       step 4 (books of the fill), 5 s
                     words left
``ask_dba_fill``     The extension is not held to the words   ``formal-grant-map-fill`` fails at
                     left                                     step 7 (full map), 34 s
``ask_dba_grant``    A terminal opened at the cut leaves its  ``formal-grant-map-sweep`` fails at
                     overhead in the words left               step 5 (books of the sweep), 6 s
``ask_dba_cut``      The part loads leave out the overheads   ``formal-grant-map-cut`` passes the
                     of their terminals                       base case to depth 6 and fails the
                                                              induction step (scan), 11 s. BMC of
                                                              the same copy to depth 16 fails the
                                                              scan at step 8
``ask_dba_share``    The last sweep gives every ID its unmet  ``formal-grant-map-share`` passes the
                     words, whatever is left                  base case to depth 6 and fails the
                                                              induction step (books of the sweep),
                                                              41 s
==================== ======================================== ======================================

The copy of ``ask_dba_share`` also fails the share's Verilator twin (seed 2)
at cycle 174 on the books of the sweep. Three of the other copies were run in
the Verilator twin of the whole engine (seed 2). The cut without the
overheads fails the cut's books (scan), the sweep without the overhead fails
the sweep's books at cycle 4,759, and the fill without the overhead fails the
engine's own checker (fill words within the words left) at cycle 62,613.

The engine's own logic
~~~~~~~~~~~~~~~~~~~~~~

The harness ``ask_grant_engine_proof`` runs ``ask_dba`` with one port, two
IDs, two terminals, ``frames_left`` 1 or 2 and frames of 40 and 10 words. The
pass sequencer, the request sweep, the three request RAMs and the tally unit
are the RTL. The cut, the guaranteed sweep, the share and placement are
stand-ins in ``formal/grant_map/engine``, modules of the same names and ports
that the proof and its twins read in place of the RTL files, so
``ask_dba.sv`` is read unchanged and the stand-ins depend only on the ports of
the units. Every choice of a stand-in is a free input of the harness. The
mapper answers four cycles after each sweep with requests of up to 7 words,
weights up to 3 and guard, preamble and delimiter up to 3 words each.

Each stand-in keeps only these rules:

============== ========================================================= ==================================
stand-in       rules kept                                                source
============== ========================================================= ==================================
cut            busy from the cycle after its start until a free cycle;   cut proof (busy only from the
               results free and changed only when the scan ends; the     cycle after the start while it
               room is the frame less the quiet window at the start      scans, results held, room)
sweep          reads only while active, every ID once in any order;      sweep proof (one grant per ID, on
               complete in any cycle once every ID is read and no grant  its row's terminal, at most ``G``,
               is in flight; each grant three cycles after its read, on  reads only while active, each
               the terminal read, of any size up to the ``G`` read       grant three cycles after its read)
share          busy from the cycle after its start; any reads while      unit note (the fill waits for the
               busy; grants to placement, and the end of the share,      clear walk); not asserted by the
               only once placement has been idle after the start; any    share proof
               grant, extension and extra words
placement      busy free in every cycle; no records                      none
============== ========================================================= ==================================

The harness keeps the books of every unit proof's stand-in next to the
engine (the cut's steps and adds, the sweep's active flag, the share's steps
from the clear to the end of the share, and placement's map steps), the rows
as the cut and the tally unit take them, and the guaranteed grants. It
asserts:

======================== =======================================================
property                 violated when
======================== =======================================================
``cut_clear_wrong``      a clear comes while the cut is busy or scanning
``cut_add_wrong``        a row is added outside the adding step, after the last
                         ID, or with an ID other than the count of rows added
``cut_start_wrong``      the scan starts with an add, before every row is
                         added, or while the cut is busy
``plan_held_wrong``      the overhead, frame or quiet window changes after the
                         cycle that follows a clear, or the serving order after
                         the clear, before the next clear
``sweep_env_wrong``      the sweep starts while active or with a grant in
                         flight, the active phase differs from the sweep
                         proof's model, or a row is added or the cut runs while
                         it is active
``sweep_read_wrong``     a row read by the sweep differs from the row added
                         under its ID (terminal, report flag, bin, ``G``, first
                         part, ``N`` and ``B`` flags)
``share_read_wrong``     a row read by the share differs from the row added
                         under its ID (terminal, report flag, ``G``, ``N``,
                         ``B``, weight, maximum)
``share_order_wrong``    a clear, a guaranteed grant, the end of the guaranteed
                         step or the share start breaks the share proof's
                         order, or an ID gets a second guaranteed grant
``share_tally_wrong``    while the share is busy, a reservation, request sum or
                         weight sum of the tally unit differs from those of the
                         rows and guaranteed grants (``ask_grant_share_tally``)
``share_room_wrong``     the room the share takes at the end of the guaranteed
                         step is not the frame less the quiet window
``full_map_wrong``       in the full half, placement gets anything other than
                         the share's grants and extensions, its clear is not
                         the share start, or its scan starts while the share is
                         busy, or the share sends a grant in the fallback half
``place_order_wrong``    a clear, grant, scan or record start breaks
                         placement's map steps, or a fallback map gives an ID a
                         second grant or an extension, or scans before every ID
                         has its grant
======================== =======================================================

The invariants that make these inductive are asserted as well: the sweep
counters against the answers in flight and the rows added, the contents of
the request and class-request RAMs against the rows, the tally unit's sums,
terminal sets and reservations against the rows added and the IDs granted so
far, the stored tally, the stand-ins' state, and the step of every book in
each phase. The guaranteed grants may come in any order here, which is wider
than the share proof's stand-in (see Known issues).

``formal-grant-map-engine`` proves all of them by k-induction at depth 6
(smtbmc with bitwuzla). The ``cover`` task (``formal-grant-map-engine-cover``)
reaches a share read of the second ID with a weight at step 26, both class
reservations above zero during the share at step 25 and a full map done after
both IDs were granted at step 31. Five copies of ``ask_dba`` with one fault
each, made in the build folder, fail it within 15 s each: the share reading
the other ID's row (``share_read_wrong``), the tally not cleared at a pass
start and the class flags of the tally taken a stage early (the tally
invariants), the extension passed to placement beside a guaranteed grant, and
the full map's scan not waiting for placement (both ``place_order_wrong``).
The twin runs bind the same flags as concurrent assertions
(``ask_grant_engine_proof_check``), and the copy with the class flags a stage
early fails the Verilator twin with seed 3 at cycle 165, on the tally
invariants.

Placement
~~~~~~~~~

The harness ``ask_grant_place_proof`` runs ``ask_dba_place`` with one port.
Its stand-in keeps the engine's order: a clear walk, one grant for every ID in
any order with gaps, extensions of IDs that hold words, the terminal scan and
the record sweep. It drops any offer that breaks this order or whose tally
would not fit the frame less its quiet window, which are exactly the room
part's assertions. The map kind, overhead, quiet window and frame words are
free and held for the map, as are the grant sizes, terminals, report flags and
extra words. The grant store, totals and cursors start with any contents.

Two IDs are picked by free inputs that hold their value (``pick_a``,
``pick_b``). Their records are captured from ``dba_tl_write`` and checked when
the record sweep has ended:

============================== =======================================================
property                       violated when
============================== =======================================================
no overlap                     the two records share a word
overhead ahead of a burst      a record starts a burst less than ``overhead`` words
                               after the end of a record of another terminal (both
                               orders)
after the quiet window         a record starts before ``quiet_length + overhead``
inside the frame               a record ends after the frame's words
record of the grant            the record's size or terminal is not the ID's grant
every grant its record         an ID with words has no record
============================== =======================================================

Every record is also checked as it is written, against the layout that the
grants give: bursts in terminal order from the end of the quiet window, each
an overhead and then its terminal's words, and the grants of a terminal in
index order. The books kept for this carry the proof from one map to the next:

============================== =======================================================
book                           violated when
============================== =======================================================
steps                          a clear walk, sum, scan or record item is in flight
                               outside its map step, or the scan or record counts
                               leave their range
grant store                    the stored grant of a written ID is not its grant
terminal totals                a total with the sum in flight is not its terminal's
                               words and records, or a total is not zero behind the
                               clear walk
scan                           the running burst start and slot differ from those of
                               the terminals scanned so far
cursors                        a cursor differs from its terminal's burst start and
                               slot plus the grants placed so far
records                        a record written differs from its ID's place, size,
                               terminal, report flag, slot or first mark, or a
                               picked record is captured before or after its ID
tally                          the tally differs from the words and overheads of the
                               written IDs, or passes the frame less the window
============================== =======================================================

``formal-grant-map-place`` proves all of them by k-induction at depth 8
(smtbmc with bitwuzla), over any number of maps, at two IDs, two terminals,
grants and extra words up to 15, overhead up to 3 and frames and quiet windows
up to 63 words. The ``cover`` task (``formal-grant-map-place-cover``) reaches
the checks at step 22 with both records in hand. The twin runs use four IDs,
four terminals and the full widths, with the books bound as well. With the
overhead between bursts left out of a copy of ``ask_dba_place``, the
induction step fails on the books of the scan in 21 s.

Cell conservation
-----------------

The harness ``ask_cells_proof`` runs ``ask_buf`` with one port and four cells
beside the queue manager's frame lists (``ask_qm_list``) with two queues.
Everything that holds a cell between its handout and its return is real RTL:
allocation, both free lists with their prefetch queues, the link RAM, the bank
arbitration, the reclaim source queues, the list of waiting chains linked
through first cells, the walker, the egress reader, and the frame lists with
their descriptor and link RAMs. Cell indices, cell counts, lengths and queue
numbers are package constants, so the proof and its twins read a copy of the
package made in the build folder with ``CELL_W = 2``, ``CELL_COUNT_W = 3``,
``LEN_W = 10``, ``NUM_QUEUES = 2`` and ``QUEUE_W = 1``. The RTL files are read
unchanged.

Reset is free after the first cycle, and every choice of the stand-ins below
is a free input in every cycle: cell requests and their bank, row writes with
their cell and row, closing a frame good or bad, the decision, admit or drop
and the queue, the pop and its queue, the tail bytes of the length, and the
row ready.

The neighbours that stay stand-ins only offer work. They hold no cell the RTL
could lose, and each follows the rule that the real unit keeps:

================ ========================================= ==========================================
stand-in         what it assumes                           where the real unit is checked
================ ========================================= ==========================================
ingress          One frame of one or two cells at a time,  ``ask_buf_check`` (rows only into owned
                 each cell linked to the one before, rows  cells, reclaim pulses four cycles apart,
                 into either cell of the frame in any      no pulse into a full queue, the first
                 cycle, back to back, a frame closed with  cell of a pulse not free),
                 no request or row in flight. A bad frame  ``ask_ing_check`` (a request that is not
                 is reclaimed with one pulse, at least     a frame's first links from the cell
                 four cycles after the last one and never  answered last), and the top-level tests
                 into a full source queue.                 ``top-truncation`` and ``top-errors``
                                                           (every cell back on the free lists)
decision path    Every good frame is decided once in       ``ask_qm_check`` (admit or reclaim
                 ``ask_qm_adm``, four cycles or more after exactly once, descriptors four cycles
                 the last decision, and is either pushed   apart, a held list write never meets a
                 onto one queue's list with its first      push)
                 cell, cell count and length, or
                 reclaimed with one pulse.
scheduler        Pops only a non-empty queue, four cycles  ``ask_qm_check`` (pops four cycles apart,
                 apart and never while a read command      only a non-empty queue), ``ask_sch_check``
                 waits. Sends the popped first cell and    (a command in the cycle each descriptor
                 length as a read command in the cycle     returns, with its first cell and length,
                 the descriptor returns, and holds it      no command without a pop or a held one,
                 until taken. Takes or holds back rows     no pop beside a command), and the joined
                 at will, for any number of cycles.        tests ``unit-bufqm-*`` of the real buffer,
                                                           queue manager and scheduler (the owner of
                                                           every cell tracked, every cell free after
                                                           the drain)
================ ========================================= ==========================================

The length of a frame ends anywhere in its last cell, so the reader needs
exactly the frame's cells. The decision stand-in takes one frame at a time and
the scheduler stand-in one read command at a time, which the real units do not.

One cell is picked by a free input that holds its value (``pick_cell``) and
followed through three states: free, in use (handed out) and released (its
frame was reclaimed or its read command taken). While its frame is on a list,
the harness counts the frames ahead of it in that queue, so it knows which pop
must hand the frame back.

=============================== ======================================================
property                        violated when
=============================== ======================================================
never handed out twice          the cell is handed out while not free
never returned twice or early   the cell reaches a free list while not released
returned within the bound       the cell stays released for 64 open cycles
kept by its queue               the queue that holds the cell's frame reads as empty
handed back in turn             the pop that must return the cell's frame returns
                                another first cell
=============================== ======================================================

An open cycle is a cycle in which the scheduler does not hold back a row that
the reader offers (not ``buf_sch_row_valid`` with ``sch_buf_row_ready`` low).
The bound counts open cycles only, because a cell in the reader waits on the
uplink, which the real scheduler passes on through its row ready for as long
as ``tready`` and the pacer hold beats back. The bound of 64 open cycles
allows four for each of the 16 rows of all four cells. The proof holds a
tighter bound as well: a copy of the harness with ``RETURN_BOUND = 57`` passes
the ``prove`` task, and one with 56 fails its induction step (``make
formal-cells-prove`` on copies, with the reader's return register; before
that register the limits were 56 and 55). A cell on the
reclaim path does not wait on the uplink, and its wait is bounded in every
cycle (see Return bound).

The reader returns a cell from a register in the cycle after its last row is
read, so a return never shares a cycle with the release of its frame, though
the property still allows it.

Four cells work since the prefetch room in ``ask_buf_free`` is counted in four
bits. The twins bind ``ask_buf_check``, whose six-cycle answer to every cell
request holds at this size.

Invariants
~~~~~~~~~~

The unbounded proof is a 1-induction. The properties alone are not inductive,
because a state that breaks none of them can still hold a cell twice or not
at all. The harness therefore states where every cell is. It counts, for each
of the four cells, the places that hold it, reading the RTL state by
hierarchical reference, and asserts that the count is one. A frame or chain
holds its first cell and the cells linked from it in the link RAM, as many as
its cell count, length or rows give. The places are:

- the never-used range, the returned-cell FIFO, the fill stage and the
  prefetch queue of the cell's bank,
- the allocator's answer, the frame in building, the frame waiting for its
  decision and the push to the frame lists,
- every frame on a queue's list, found from the head through the list's link
  RAM, and the read command, which carries a popped frame from the cycle its
  descriptor returns,
- the two reclaim pulses, both source queues, the chain list, found from its
  head through the chain RAM, and the walker,
- the reader's command queue and its current frame, whose next cell is the
  fetched link, the link being read or the link RAM row, and the reader's
  return register.

The other invariants make the count meaningful, tie the picked cell's
tracking state to the place that holds it, and bound its age by its place
(see Return bound). Each is a one-expression immediate assertion in the
``prove`` task only, and a concurrent twin in the checker:

=============================== ==============================================================
invariant                       holds that
=============================== ==============================================================
``cell_once``                   every cell is in exactly one of the places above
``free_tally``                  a bank's free count is its never-used cells plus its
                                returned-cell FIFO, fill stage and prefetch queue, each within
                                its depth
``*_pointers``                  the write pointer of the returned-cell FIFOs, prefetch queues,
                                source queues and the reader's command queue is the read
                                pointer plus the count
``*_sizes``, ``*_size``         every frame and chain in a list, queue, register or pulse has
                                one or two cells, and a length or row count that needs exactly
                                that many
``build_chain``                 the frame in building is open exactly when it has cells, and
                                its chain ends at its last cell
``request_state``               a cell request in flight links from the open frame's last
                                cell, and is marked first exactly when no frame is open
``answer_state``                an answer comes only for a request, and the link write beside
                                it names the open frame's last cell and the answered cell
``queue_state``                 a queue is non-empty exactly when its frame tally is, and its
                                last frame is its tail. In the cycle after a pop the head is
                                the link just read, and a held write counts as written.
``chain_list_state``            the chain list has a head in the register or on the RAM port
                                exactly when it has chains, and its last chain is the tail
``walker_state``                an active walker has one or two cells left, and waits for a
                                link only while active
``reader_state``                the current frame has rows and at most two cells, and the next
                                cell is fetched or awaited only when the frame goes on past
                                the current cell
``*_order``                     each reclaim pulse, push, drop, held list write and pop in
                                flight of the stand-ins shows the wait count that follows it,
                                and a returning descriptor never meets a held read command
``pick_state_valid``            the picked cell's state is one of its three states
``pick_*_place``                the picked cell is free exactly when it is on a free list or in
                                the answer, and released exactly when it is in a reclaim pulse,
                                a source queue, the chain list, the walker or the reader
``pick_<place>``                the flag that marks the frame in building, the decision, the
                                push, the lists or the read command as holding the picked
                                cell is set exactly when that frame holds it, and the flag of
                                the pop only while its descriptor returns
``pick_position``               a listed picked cell is in the frame at its counted position
                                of its queue
``pick_first_*``                the first cell recorded for the picked cell is that of the
                                frame that holds it
``pick_pulse_age``              a picked cell in a reclaim pulse was released in the cycle
                                before
``pick_source_age``             in a source queue, its age plus two cycles for each chain
                                ahead of it, plus one when the other source has the next turn,
                                is at most 8
``pick_walk_age``               in the chain list or the walker, its age plus the cycles the
                                walker needs to reach it is at most 15 plus the walker holds
                                since the release
``walk_hold_budget``            while it is reclaimed, the walker holds plus the cells in the
                                reader and the read command are at most 3 plus two for each
                                pop since the release
``pop_pace``                    while it is reclaimed, four times the pops since the release
                                is at most its age plus the pop wait count
``open_age_order``              the open age is at most the age, and the age at most 64
``pick_read_age``               in the reader, its open age plus three for each row up to its
                                last needed row, the cost of the output queue (0, 1, 3 or 5
                                for 0 to 3 rows queued or in flight), one unless the reader
                                has its bank turn, and two for each frame ahead still waiting
                                for its link is at most 58
``out_state``                   the output queue and the row in flight hold at most three rows
``turn_state``                  the reader has a bank turn only while it wants that bank
``link_fetch``                  a frame going on past its current cell that has neither the
                                link nor its read has read at most one row of the cell, or two
                                when the walker read the link port in the cycle before
=============================== ==============================================================

Return bound
~~~~~~~~~~~~

The return bound is proved by the same 1-induction. It rests on invariants
that bound the picked cell's age by the work ahead of it in the place that
holds it. Two ages are kept from the release, one in every cycle and one in
open cycles, with two ghost counters: the cycles in which the walker was held,
and the pops.

On the reclaim path the pulse lasts one cycle, and the source queues move one
head a cycle, round robin, so a chain waits at most two cycles for each chain
ahead of it in its queue. It reaches the chain list at an age of at most 9. In
the list and the walker a cell takes two cycles (a step and the link read),
a chain one cycle less, and the walker is never idle while a chain waits, so
the age plus the walker's remaining work is at most 15 plus the walker holds.
The walker is held only when the reader returns a cell to the same bank. Every
hold therefore takes a cell out of the reader, which holds at most three
cells while the picked cell is reclaimed and gains at most two cells for each
pop, and pops come at least four cycles apart. The age of a reclaimed cell is
therefore at most 39 cycles, whatever the uplink does, and its open age is no
larger.

In the reader the order of work is the current frame and then the command
queue, so the rows that must be read up to the picked cell's last needed row
are known. A row is read in every cycle unless the output queue is full, the
bank is taken by a row write, or the last row of a cell waits for the next
link. We charge each row three open cycles:

- its own read,
- one bank hold, because a write that held the reader off gives it the bank in
  the next cycle (``reader_turn``), and the reader still wants it then,
- one cycle of a full output queue. In an open cycle the scheduler takes a row
  whenever one is offered, so the queue fills only in held-back cycles, and
  every row read then was read without cost. The queue's cost of 0, 1, 3 or 5
  open cycles for 0 to 3 rows covers the difference.

The link of a frame that goes on past its first cell is read from the cycle
after the frame loads. When the cell's last row must wait for it, the link
read is already in flight (``link_fetch``), so a frame costs at most two open
cycles for its link. Row writes may come in every cycle, back to back, and
held-back cycles may come in any number, and neither moves the sum of the open
age and these costs up. The sum is at most 58 when the cell is released into
the reader, since the four cells hold at most 16 rows, so the open age of a
cell in the reader stays at most 55 when its last row is read. The return
register holds it one cycle more.

The bound rests on two rules of the scheduler stand-in: it pops at least four
cycles apart, and it sends a read command only for a popped descriptor, in the
cycle the descriptor returns. ``ask_qm_check`` and ``ask_sch_check`` assert
both on the real scheduler. It does not rest on the ingress beyond the rules
in the stand-in table, nor on how often the scheduler takes rows.

A cell counts as in the reader when it is in one of the reader's places, and
one that the reader holds past its last read row owes no rows. The register
that returns a cell a cycle after its last row is read is one of those places
(``reader_free_return_*``), and without its line among them the induction
step fails on ``cell_once``.

The invariants read the internal names below. A change of storage in the
buffer or the frame lists must keep them or rename them in the harness, where
every such read is in one section.

=================== ============================================================
unit                names read
=================== ============================================================
``ask_buf_free``    ``never_used``, ``free_ram_count``, ``ram_read_ptr``,
                    ``ram_write_ptr``, ``fill_valid_s1``, ``fill_from_ram_s1``,
                    ``fill_cell_s1``, ``ram_rdata``, the rows of ``u_returned``
                    and the entries, pointers and count of ``u_prefetch``
``ask_buf``         the rows of ``u_link``, ``link_next``,
                    ``alloc_link_write_*``, ``reader_turn``,
                    ``reader_bank_want``, ``reader_bank_read_bank``,
                    ``reclaim_free_return_valid``,
                    ``free_reclaim_return_ready`` and
                    ``reader_free_return_*``
``ask_buf_reclaim`` the entries, pointers and count of each source queue,
                    ``list_count``, ``head``, ``head_valid``, ``head_read_s1``,
                    ``tail_cell``, the rows of ``u_list_ram``, ``walk_*`` and
                    ``above_mask`` of its source arbiter
``ask_buf_reader``  the entries, pointers and count of ``u_cmd``,
                    ``frame_active``, ``cur_cell``, ``cur_row``, ``rows_left``,
                    ``next_valid``, ``next_cell``, ``link_wait``,
                    ``reader_out_count`` and ``in_flight_s1``
``ask_qm_list``     ``head_cell_q``, ``tail_cell_q``, ``nonempty_q``, the
                    ``pop_*_p1`` registers, ``link_rdata``, ``desc_rdata``, the
                    ``write_*_hold_q`` registers and the rows of ``u_link_ram``
                    and ``u_desc_ram``
=================== ============================================================

Methods
~~~~~~~

We run the properties three ways:

- ``formal-cells-prove`` runs the ``prove`` task, k-induction at depth 1
  (smtbmc with bitwuzla) on the model with its memories mapped to registers,
  of every property and every invariant above.
- ``formal-cells`` runs the ``bmc`` task, BMC (abc bmc3) from reset to
  depth 19, of the five properties.
- ``formal-cells-cover`` runs the ``cover`` task (smtbmc with yices) and fails
  unless every reachability point below is reached.

=========================================================== ===============
reachability point                                          first step
=========================================================== ===============
the cell returned by the walker                             9
the cell returned by the reader after its frame was read    10
the cell handed out a second time                           11
the frame popped after another frame of its queue           12
the cell returned by the reader after more than two         13
held-back cycles
the cell handed out as the last free cell                   14
=========================================================== ===============

Depth 19 therefore holds a full round of a cell through a queue, the reader
and back to a free list, and a second handout after a reclaim. It does not
hold the longest lifetime of a cell, which has no bound here, because the
stand-ins may keep a frame in the building, in the decision or on a list for
as long as they like. The bounded check of the return bound reaches only
waits of up to 19 cycles, and the bound itself rests on the ``prove`` task.

Seven faults, each planted once in a copy of the RTL outside the tree, make
``formal-cells-prove`` fail in its induction step, each within 13 to 21 s.
The failing assertions named are those the solver reported:

============================================================== ============================
fault                                                          failed
============================================================== ============================
a walker that returns one cell more than its chain holds       ``walker_state``
frame lists that link a push onto a list that a pop empties    ``cell_once``,
in the same cycle                                              ``queue_state``,
                                                               ``pick_listed``, kept by its
                                                               queue
a free list that writes a returned cell to its FIFO also when  ``cell_once``, ``free_tally``
it passes it straight to the prefetch queue (a duplicate)
a reader that does not return the last cell of a frame when    ``cell_once``
the frame ends on the cell's last row (a loss)
a reader that reads a cell's link only from the cell's third   ``link_fetch``
row
an arbiter whose pointer never moves                           ``pick_source_age``
a buffer whose row writes always beat the reader               ``pick_read_age``
============================================================== ============================

A copy of the harness that counts the return bound in every cycle fails the
induction step on the bound, because the stand-in may hold rows back for
ever. A copy without any one of the ten invariants of the return bound
(``pick_pulse_age``, ``pick_source_age``, ``pick_walk_age``,
``walk_hold_budget``, ``pop_pace``, ``out_state``, ``link_fetch``,
``turn_state``, ``open_age_order`` and ``pick_read_age``) fails the induction
step as well, each in 16 to 22 s. The bounded check and the twins were not
run against these faults on this harness. On the harness before the bound was
counted in open cycles, the first two faults also failed the bounded check
(at steps 11 and 12) and the Verilator twin.

Results
-------

============================================ ========================================== ============================== ========
check                                        method and size                            result                         run time
============================================ ========================================== ============================== ========
``formal-grant-map``                         BMC (abc bmc3) to depth 190, whole engine, undecided, time-out after step 480 s
                                             4 IDs, 4 terminals, every class            25
``formal-grant-map-cut``                     k-induction (smtbmc, bitwuzla), depth 6,   pass                           16 s
                                             cut, 2 rows, 2 terminals
``formal-grant-map-cut-cover``               cover to depth 16, same size               pass, 2 of 2 points at step 11 5 s
``formal-grant-map-sweep``                   k-induction (smtbmc, bitwuzla), depth 7,   pass                           27 s
                                             guaranteed sweep, 2 rows, 2 terminals, 2
                                             ``frames_left`` values
``formal-grant-map-sweep-cover``             cover to depth 16, same size               pass, 2 of 2 points            1 s
``formal-grant-map-fill``                    k-induction (smtbmc, bitwuzla), depth 8,   pass                           28 s
                                             fill, 4 IDs, 4 terminals
``formal-grant-map-fill-cover``              cover to depth 12, same size               pass, 2 of 2 points            2 s
``formal-grant-map-place``                   k-induction (smtbmc, bitwuzla), depth 8,   pass, over any number of maps  57 s
                                             placement, 2 IDs, 2 terminals, grants up
                                             to 15 words
``formal-grant-map-place-cover``             cover (smtbmc, yices) to depth 23, same    pass, every check reached at   12 s
                                             size                                       step 22
``formal-grant-map-divide``                  k-induction (smtbmc, bitwuzla), depth 1,   pass                           2 s
                                             divider, words below 64, weights below 8
``formal-grant-map-divide-cover``            cover to depth 40, same size               pass, 1 of 1 point at step 34  2 s
``formal-grant-map-share``                   k-induction (smtbmc, bitwuzla), depth 6,   pass                           301 s
                                             share with divider and fill, 2 IDs, 2
                                             terminals
``formal-grant-map-share-cover``             cover to depth 34, same size               pass, 2 of 2 points at steps   56 s
                                                                                        30 and 32
``formal-grant-map-engine``                  k-induction (smtbmc, bitwuzla), depth 6,   pass                           4 s
                                             engine with stand-ins, 1 port, 2 IDs, 2
                                             terminals
``formal-grant-map-engine-cover``            cover to depth 40, same size               pass, 3 of 3 points at steps   8 s
                                                                                        25, 26 and 31
``formal-cells-prove``                       k-induction (smtbmc, bitwuzla), depth 1,   pass, every property, the      57 s
                                             4 cells, 2 queues                          bound of 64 open cycles
                                                                                        included
``formal-cells``                             BMC (abc bmc3) to depth 19, 4 cells,       pass                           78 s
                                             2 queues
``formal-cells-cover``                       cover (smtbmc yices), 4 cells, 2 queues    pass, 6 of 6 points            17 s
``formal-grant-map-twin``                    simulator, whole engine with the lemma     pass, 60,179 maps, 130,380     11 s
                                             books, 4 IDs, 4 terminals, 4,000,000       grants, 466 extensions
                                             cycles
``formal-grant-map-twin-verilator``          Verilator, same, another seed              pass, 60,071 maps, 130,558     15 s
                                                                                        grants, 491 extensions
``formal-grant-map-place-twin``              simulator, placement with its books, 4     pass, 67,701 maps, 25,092      1 s
                                             IDs, 4 terminals, 4,000,000 cycles         pairs checked
``formal-grant-map-place-twin-verilator``    Verilator, same, another seed              pass, 67,814 maps, 25,220      5 s
                                                                                        pairs checked
``formal-grant-map-share-twin``              simulator, share, 2 IDs, 2 terminals,      pass, 44,720 maps, 6,975 round 3 s
                                             2,000,000 cycles                           grants, 50 extensions
``formal-grant-map-share-twin-verilator``    Verilator, same, another seed              pass, 44,802 maps, 6,905 round 4 s
                                                                                        grants, 58 extensions
``formal-grant-map-engine-twin``             simulator, engine with stand-ins, 1 port,  pass, 78,298 maps, 187,017     1 s
                                             2 IDs, 2 terminals, 2,000,000 cycles       share reads, 104,989 full-map
                                                                                        grants
``formal-grant-map-engine-twin-verilator``   Verilator, same, another seed              pass, 78,394 maps, 187,124     3 s
                                                                                        share reads, 104,802 full-map
                                                                                        grants
``formal-cells-twin``                        simulator, 4 cells, 2 queues,              pass, 27,762 handouts of the   1 s
                                             1,000,000 cycles                           picked cell, 13,965 frame
                                                                                        pops, longest wait 303 cycles
                                                                                        or 17 open cycles
``formal-cells-twin-verilator``              Verilator, same, seed 2                    pass, 27,663 handouts, 13,959  1 s
                                                                                        frame pops, longest wait 317
                                                                                        cycles or 19 open cycles
============================================ ========================================== ============================== ========

The figures above are from one run of ``make formal`` with ``JOBS=2`` on this
tree, which took 10 minutes 45 s, set by the share proof and the time limit of
the whole-engine map check, which ran side by side first. The rows of the cut,
sweep, placement and engine proofs and the engine's twins are from runs of
those targets after their last change, two at a time. A second run of ``make
formal`` on the final tree took 9 minutes 50 s, with the same results (27
passed and ``formal-grant-map`` timed out after step 25), the share proof in
252 s, the placement induction in 84 s and the engine proof in 9 s. The twin
builds take under a minute each, and the run times above are those of the runs
alone. Against the tree before the engine proof, the engine proof, its cover
run and its two twins add about 1.5 core-minutes with their builds, and the
placement induction takes 79 s where its bounded check took 44 s. The engine
proof took 4 to 9 s and the placement induction 57 to 84 s in the runs on this
tree, with another proof beside them. The share proof took 301 s and 252 s
here, and 259 s and 297 s in two earlier runs, the second with the machine's
load average near 14, and 479 s in an earlier run with a load near 11, just
inside its time limit. Its cover run writes no waveform (``vcd off``), which
took more than four of its first run's five and a half minutes.

The cell rows are from a whole ``make formal`` with ``JOBS=2`` after the
return bound was counted in open cycles, which took 11 minutes (23 passed,
and ``formal-grant-map`` failed on its time limit as listed). The cell proof's
``prove`` task took 25 to 50 s alone, also after the reader's return was
registered.

Every 100 cycles the cell twins draw the uplink anew as open, random or
stalled (a row taken in one cycle of 16), so stalls chain over several draws.
A twin run fails unless some return waited more than 64 cycles, so that it
shows the bound holding in open cycles only.

The whole-engine twin runs keep the checks of the share proof's assumptions
beside the engine proof, and bind the engine's own checker
(``ask_dba_check``). The cell twin binds ``ask_buf_check``. All pass. The
whole-engine twins and the engine proof's twins reset every 20,000 cycles, and
the placement and cell twins draw a new pick at every reset, which comes every
5,000 cycles.

Known issues
------------

- The map invariant is proved by composition at one port, two IDs and two
  terminals, and not whole, so ``formal-grant-map`` stays listed in
  ``dv/known_failures.txt`` while its bounded check is undecided. The
  divider's quotient at full size is checked in the twin runs only
  (``share_divide_wrong``).
- The engine proof has one port, as have the share lemma and the
  whole-engine check. The tally store of each port, the choice of the port in
  hand and the interleaving of four ports are not proved. With four ports the
  share's clear comes at every port's fallback step, and the registers it
  reads change between the fallback and full halves of its port, which the
  share lemma's stand-in does not offer.
- Some rules of the share's stand-in in the engine proof come from its RTL and
  the unit note, not from the share proof: its busy timing, and its wait for
  placement before it grants or ends. A change of the share that broke one of
  them would pass both the share proof and the engine proof. The cut stand-in
  changes its results only when the scan ends, where the real cut moves them
  during the scan, which nothing in the engine's own logic reads. The full
  map's every ID before the scan rests on the share lemma's check at the
  extension and on the share reaching its extension before it ends.
- The engine serves the guaranteed grants in its rotated order, and the
  engine proof allows any order, but the share lemma's stand-in gives them in
  index order. At two IDs the order 1, 0 is therefore not covered by the
  share lemma. The share lemma also offers the class tallies from the clear
  on, while the engine gives them from the second cycle after the guaranteed
  step ends until the next clear, which the engine proof asserts. The share
  reads them only after its start, as its RTL does.
- The engine proof offers ``frames_left`` 1 and 2 and the cut lemma only 1,
  so the composed result holds for ``frames_left`` 1.
- The share lemma runs at two IDs and two terminals, with requests up to 7
  words, and the divider lemma only for words below 64 and weight sums below
  8, which is all that the share lemma offers it. The share lemma's cover run
  does not reach a weighted round, which needs the divider's 33 cycles. A
  cover run that included one had reached step 32 after close to four
  minutes without it, so the rounds are reached in the twin runs only. The
  induction passes at depth 6. At depth 3 it fails from states that no pass
  reaches, and a run at depth 5 was ended after four and a half minutes
  without a result. Its run time is close to the time limit on a loaded
  machine (see Results).
- The lemmas are proved at small sizes: two rows and two terminals for the
  cut (one ``frames_left`` value) and the sweep (two values), and four IDs
  and four terminals for the fill. At two ``frames_left`` values (four parts)
  the cut's base case stayed in step 5 and its induction step ran for more
  than five minutes before the run was ended, so the cut proof does not cover
  rows below the cut level, which are served whole. The sweep proof does. At
  four rows and four terminals the cut's induction step ran for more than a
  minute before the run was ended. The sweep's base case did not pass step 6
  within 480 s, and its induction step failed at depth 7 from a state in the
  middle of a sweep that no start leads to, because a sweep of four rows is
  longer than the depth and the books alone are not inductive. A proof at
  that size would need the pipeline's items tied to the books as well.
- The whole-engine bounded check (``formal-grant-map``) still stops after step
  25, where the first guaranteed grant can reach placement, far short of the
  190 steps of a full pass, within its 480 s limit. Runs with two IDs and two
  terminals, with 4-bit words and frames of 40 and 10 words, and with smtbmc
  and yices stopped at steps 22 to 25 as well. A shorter pass would not help.
  At two IDs and two terminals the longest pass in a Verilator run of the same
  harness (seed 3, 400,000 cycles) was still 166 cycles, because the round
  divider takes 33 cycles for each of up to four divisions a pass whatever the
  ID count, and its step count follows ``GRANT_WORDS_W`` of the package, not
  a parameter of the share. Even a divider sized to 3-bit words (19 steps)
  would leave a pass of more than 110 cycles, far beyond step 25.
- The fill lemma's stand-in keeps the share's timing: items one cycle apart
  from the read of their terminal to the full grant, and the extension read a
  cycle after the last sweep has drained. These are those of the share's
  pipeline and are not checked on their own, although the fill's books in
  the twin runs would fail if they differed. The rows, the cut and the port
  registers held through the sweep are shown by the engine proof.
- The placement induction runs at two IDs and two terminals. At four IDs and
  four terminals with grants up to 3 words, its induction step at depth 8 ran
  for eight minutes without a result before it was ended. PDR (abc pdr) at
  two IDs and 2-bit grants, without the books, had not finished after 20
  minutes.
- The return bound of the cell proof counts open cycles. It says nothing of
  how long the uplink holds rows back, which in the block follows ``tready``
  and the pacer, so a cell in the reader can wait any number of cycles while
  the uplink stalls. The harness has one port. The reader's bank turn does
  not depend on the number of ports, so the argument of the bound holds for
  the four ports of the full build as well, but it was not run at that size.
- The ingress stand-in builds one frame at a time from cells it requests when
  it needs them. The real ingress requests a spare cell ahead, holds it
  between frames and gives it back with a one-cell reclaim pulse after an
  idle time. Such a spare cell is not among the places of the proof. It is in
  use and not released while held, so the return bound is not touched, and
  ``ask_buf_check`` tracks its ownership in the tests.
- The bounded check stops at depth 19, because each further step about
  doubles the solver time. Depth 20 took 193 s, and 337 s on a loaded
  machine, too close to the time limit. It reaches waits of up to 19 cycles,
  and the return bound of 64 open cycles rests on the ``prove`` task.
- The unbounded cell proof has been run only at four cells, frames of at
  most two cells and two queues. Its invariants take the frame size from the
  harness, but the bank, queue and FIFO sizes they read are those of this
  build, and the limits of the return bound (8, 15 and 58 cycles, and three
  cells outside the reclaim path) are worked out for this size. With yices,
  on the model with its memories kept as arrays, the
  induction step ran for more than ten minutes without a result, and PDR
  (abc pdr) with the invariants had not finished after 12 minutes.
- The decision path (``ask_qm_adm``) and the scheduler are stand-ins in the
  cell proof. They hold no cell, and the rules they keep are checked in the
  real units only by ``ask_qm_check``, ``ask_sch_check`` and simulation. The
  decision stand-in takes one frame at a time, which the real unit does not.
- ``ask_tl`` is not in the map proof. The map is checked on the records that
  the allocation engine writes, not on the stream handed to the framer.
