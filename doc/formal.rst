Formal proofs at small sizes
============================

We prove two of the block's invariants with SymbiYosys on small instances of
the RTL: the grant map of the allocation engine (no overlap, the burst
overhead ahead of every burst, everything inside the frame less the quiet
window) and cell conservation in the buffer (a cell is never handed out twice,
never returned twice or early, and always returned once its frame is given
up). Each proof has a harness of its own in ``formal/``. It instantiates the
unit at small parameters, drives it from a constructive stand-in of its
neighbours, tracks one or two symbolic items or a tally, and holds the properties as
one-expression immediate assertions, because the synthesis front end takes
nothing else. The same properties are written again as concurrent SVA in a
checker bound to each harness (``formal/twins``) and run in the simulator,
and the map twins run in Verilator as well.

``make formal`` runs every proof and twin simulation in parallel and
prints ``formal: N passed, N failed``. It fails on any failed, undecided or
timed-out proof unless its name is listed in ``dv/known_failures.txt``. Each
proof gets at most 480 s (``FORMAL_TIMEOUT``). Results, logs and run times go
to ``build/formal/results``. Every ``.sby`` file also holds a ``prove`` task
(PDR) for an unbounded attempt. ``make formal`` runs the cell proof's
(``formal-cells-prove``), not those of the map proofs.

Map invariants
--------------

The map invariant is proved in two parts that meet at the inputs of the
placement unit ``ask_dba_place``. The room part runs the whole engine and
asserts that the grants it hands to placement arrive in the right order and
that their tally fits the frame less its quiet window. The placement part
runs ``ask_dba_place`` alone, offers it any grants in that order whose tally
fits, and asserts the map invariants on the records it writes. The placement
part assumes only what the room part asserts. Both sets of assertions also
run as concurrent twins in the simulator and in Verilator, which is where the
room part's assertions are checked while its proof is undecided.

Both parts are built at small sizes through the engine's parameters
(``NUM_TERMS``, ``MAX_FRAMES_LEFT``, ``FRAME_WORDS_FULL`` and
``FRAME_WORDS_LOW``, whose defaults are the full build's values), so no copy
of the package is needed.

Room of the maps
~~~~~~~~~~~~~~~~

The harness ``ask_grant_map_proof`` runs ``ask_dba`` with one port, four
allocation IDs, four terminals, ``frames_left`` from 1 to 2 and frames of 400
and 100 words. A stand-in mapper answers every sweep exactly four cycles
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
all open to the solver. The twin run counts the grants and extensions it
reaches and fails without them. The harness follows the grants on the
placement unit's ports as ``ask_dba`` drives them. It sums, per map, the words
handed over and one overhead for every terminal that gets words, and asserts:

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

The twin runs of this harness drew a longest pass of 187 and 188 cycles from
the frame start to the last map done, with two divides in one class, so a
bounded check from reset must reach depth 190 to cover a full pass.
``formal-grant-map`` runs BMC (abc bmc3) to that depth. It is undecided (see
Known issues).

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

``formal-grant-map-place`` runs BMC (smtbmc with yices) at two IDs, two
terminals, grants and extra words up to 3, overhead up to 1 and frames up to
15 words. The first record sweep can end at step 22, and the ``cover`` task
(``formal-grant-map-place-cover``) reaches the checks there with both records
in hand, so depth 23 covers one full map. Each further step costs several
times the one before it, and a run to depth 26 was still in step 23 after
about three minutes. The twin runs use four IDs, four terminals and the full
widths. With the overhead between bursts left out of a copy of
``ask_dba_place``, the proof fails at step 22 in 29 s.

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
is a free input in every cycle: cell requests and their bank, row writes and
their row, closing a frame good or bad, the decision, admit or drop and the
queue, the pop and its queue, the tail bytes of the length, and the row ready.

The neighbours that stay stand-ins only offer work. They hold no cell the RTL
could lose, and each follows the rule that the real unit keeps:

================ ========================================= ==========================================
stand-in         what it assumes                           where the real unit is checked
================ ========================================= ==========================================
ingress          One frame of one or two cells at a time,  ``ask_buf_check`` (rows only into owned
                 each cell linked to the one before, rows  cells, reclaim pulses four cycles apart,
                 only into the newest cell, a frame closed no pulse into a full queue, the first
                 with no request or row in flight. A bad   cell of a pulse not free), and the
                 frame is reclaimed with one pulse, at     top-level tests ``top-truncation`` and
                 least four cycles after the last one and  ``top-errors`` (every cell back on the
                 never into a full source queue.           free lists)
decision path    Every good frame is decided once in       ``ask_qm_check`` (admit or reclaim
                 ``ask_qm_adm``, four cycles or more after exactly once, descriptors four cycles
                 the last decision, and is either pushed   apart, a held list write never meets a
                 onto one queue's list with its first      push)
                 cell, cell count and length, or
                 reclaimed with one pulse.
scheduler        Pops only a non-empty queue, pops four    ``ask_qm_check`` (pops four cycles apart,
                 cycles apart, sends one read command with only a non-empty queue) and the joined
                 the popped first cell and length, and     tests ``unit-bufqm-*`` of the real buffer,
                 holds a row back at most one cycle in     queue manager and scheduler (the owner of
                 two.                                      every cell tracked, every cell free after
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
returned within the bound       the cell stays released for 64 cycles
kept by its queue               the queue that holds the cell's frame reads as empty
handed back in turn             the pop that must return the cell's frame returns
                                another first cell
=============================== ======================================================

A one-row frame that finds the reader idle is read, and its cell returned, in
the cycle its command is taken, so a return in the same cycle as the release
is allowed. The bound of 64 cycles allows four cycles for each of the 16 rows
of all four cells, twice what the bank sharing and the scheduler stand-in each
allow (one row per two cycles). The longest wait seen in the twin runs is 20
cycles.

Four cells work since the prefetch room in ``ask_buf_free`` is counted in four
bits. The twins bind ``ask_buf_check``, whose six-cycle answer to every cell
request holds at this size.

We run the properties three ways:

- ``formal-cells-prove`` runs the ``prove`` task, PDR (abc pdr) for an
  unbounded proof. It has no helper invariants and does not finish (see Known issues).
- ``formal-cells`` runs the ``bmc`` task, BMC (abc bmc3) from reset to
  depth 19.
- ``formal-cells-cover`` runs the ``cover`` task (smtbmc with yices) and fails
  unless every reachability point below is reached.

=========================================================== ===============
reachability point                                          first step
=========================================================== ===============
the cell returned by the walker                             9
the cell returned by the reader after its frame was read    11
the cell handed out a second time                           11
the frame popped after another frame of its queue           12
the cell handed out as the last free cell                   14
=========================================================== ===============

Depth 19 therefore holds a full round of a cell through a queue, the reader
and back to a free list, and a second handout after a reclaim. It does not
hold the longest lifetime of a cell, which has no bound here, because the
stand-ins may keep a frame in the building, in the decision or on a list for
as long as they like. The bounded check is not a proof of conservation, which
is why ``formal-cells-prove`` stays in and fails.

Two faults, each planted once by hand in a copy of the RTL in the build
folder, fail the bounded check and the Verilator twin: a walker that returns
one cell more than its chain holds (never returned twice or early, step 11)
and frame lists that link a push onto a list that a pop empties in the same
cycle (kept by its queue, step 12).

Results
-------

============================================ ========================================== ============================== ========
check                                        method and size                            result                         run time
============================================ ========================================== ============================== ========
``formal-grant-map``                         BMC (abc bmc3) to depth 190, whole         undecided, time-out after step 480 s
                                             engine, 4 IDs, 4 terminals, every class    24
``formal-grant-map-place``                   BMC (smtbmc, yices) to depth 23,           pass                           67 s
                                             placement, 2 IDs, 2 terminals
``formal-grant-map-place-cover``             cover to depth 23, same size               pass, every check reached at   19 s
                                                                                        step 22
``formal-cells-prove``                       PDR (abc pdr), 4 cells, 2 queues           undecided, time-out            480 s
``formal-cells``                             BMC (abc bmc3) to depth 19, 4 cells,       pass                           71 s
                                             2 queues
``formal-cells-cover``                       cover (smtbmc yices), 4 cells, 2 queues    pass, 5 of 5 points            26 s
``formal-grant-map-twin``                    simulator, whole engine, 4 IDs, 4          pass, 61,717 maps, 129,983     10 s
                                             terminals, 4,000,000 cycles                grants, 529 extensions
``formal-grant-map-twin-verilator``          Verilator, same, another seed              pass, 61,652 maps, 130,517     13 s
                                                                                        grants, 507 extensions
``formal-grant-map-place-twin``              simulator, placement, 4 IDs, 4             pass, 67,701 maps, 25,092      4 s
                                             terminals, 4,000,000 cycles                pairs checked
``formal-grant-map-place-twin-verilator``    Verilator, same, another seed              pass, 67,814 maps, 25,220      5 s
                                                                                        pairs checked
``formal-cells-twin``                        simulator, 4 cells, 2 queues,              pass, 37,067 handouts of the   37 s
                                             1,000,000 cycles                           picked cell, 18,589 frame pops
``formal-cells-twin-verilator``              Verilator, same, seed 2                    pass, 36,858 handouts,         4 s
                                                                                        18,589 frame pops
============================================ ========================================== ============================== ========

``make formal`` takes about 8.5 minutes, set by the time limits of the room
proof and the unbounded cell proof. The run times of the map proofs are from
one ``make formal`` run with ``JOBS=2``, those of the map twins were taken
alone, and the cell rows are from their own runs on a loaded machine. The twin
builds take under a minute each.

The engine's twin runs also bind its own checker (``ask_dba_check``), and the
cell twin binds ``ask_buf_check``. All pass. The engine's twins reset every
20,000 cycles, and the placement and cell twins draw a new pick at every
reset, which comes every 5,000 cycles.

Known issues
------------

- The room part of the map proof (``formal-grant-map``) does not finish. BMC
  of the whole engine stops near step 25, where the first guaranteed grant
  can reach placement, far short of the 190 steps of a full pass. There the
  solver must show that grants summed in sweep order, with one overhead for
  every terminal, stay within the room that the cut computed from sums by
  ``frames_left``. Runs with two IDs and two terminals, with 4-bit words and
  frames of 40 and 10 words, and with smtbmc and yices stopped at steps 22 to
  25 and made no progress for one to three minutes before they were ended.
  The engine's steps after the cut, including the weighted rounds, the fill
  and the extension, are therefore covered by the twin runs only. A decided proof needs the room split
  further, for example into lemmas that tie the placement tally to the cut's
  room and to the fill's words left, each proved by induction.
- The placement part is bounded at one map of the smallest useful size. The
  same reordered sums make it slow: grants are added to terminal totals in
  arrival order, and records are laid out in index order. With grants wider
  than 2 bits neither abc bmc3 nor yices (nor bitwuzla at full width)
  finished step 22, the first at which a map can end at two IDs, within one
  to three minutes. At four IDs and four terminals with 2-bit grants, yices
  did not finish step 28, the first such step at that size, within ten
  minutes. PDR at two IDs, two terminals and 4-bit grants ran for a minute
  and a half without a result.
- The cell proof has no unbounded result. PDR (``formal-cells-prove``) ran for
  about 12 minutes at four cells without a result, as it did for 13 minutes
  at 8 and 16 cells on the buffer alone. k-induction (smtbmc) needs helper
  invariants that place the picked cell in exactly one of the never-used
  counter, the returned-cell FIFO, the prefetch queue, the allocator's answer,
  a source queue, the chain list, the walker, the reader's command queue or
  current frame and the frame lists, and that follow each chain through the
  link RAMs. These have not been written, so the harness holds none, and
  ``formal-cells-prove`` stays listed in ``dv/known_failures.txt``. Without them,
  k-induction at depth 8 fails within 10 s, from a state in which the walker
  holds a chain of three cells that returns the picked cell twice.
- The bounded check stops at depth 19, because each further step about
  doubles the solver time. Depth 20 took 193 s, and 337 s on a loaded
  machine, too close to the time limit. The 64-cycle return bound cannot be
  reached within it and rests on the twin simulations.
- The decision path (``ask_qm_adm``) and the scheduler are stand-ins in the
  cell proof. They hold no cell, and the rules they keep are checked in the
  real units only by ``ask_qm_check`` and by simulation.
- ``ask_tl`` is not in the map proof. The map is checked on the records that
  the allocation engine writes, not on the stream handed to the framer.
