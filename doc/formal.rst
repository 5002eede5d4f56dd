Formal proofs at small sizes
============================

We prove two of the block's invariants with SymbiYosys on small instances of
the RTL: the grant map of the allocation engine (no overlap, the burst
overhead ahead of every burst, everything inside the frame less the quiet
window) and cell conservation in the buffer (a cell is never handed out twice,
never returned twice or early, and always returned once its frame is given
up). Each proof has a harness of its own in ``formal/``. It instantiates the
unit at small parameters, drives it from a constructive stand-in of its
neighbours, tracks one or two symbolic items and holds the properties as
one-expression immediate assertions, because the synthesis front end takes
nothing else. The same properties are written again as concurrent SVA in a
checker bound to each harness (``formal/twins``) and run in the simulator.

``make formal`` runs every proof and twin simulation in parallel and
prints ``formal: N passed, N failed``. It fails on any failed, undecided or
timed-out proof unless its name is listed in ``dv/known_failures.txt``. Each
proof gets at most 480 s (``FORMAL_TIMEOUT``). Results, logs and run times go
to ``build/formal/results``. Both ``.sby`` files also hold a ``prove`` task
(PDR) for an unbounded attempt. ``make formal`` runs the cell proof's, not the
map proof's.

Map invariants
--------------

The harness ``ask_grant_map_proof`` runs ``ask_dba`` with one port and four
allocation IDs. A stand-in mapper answers every sweep exactly four cycles
later with free guaranteed requests, except that ``frames_left`` is kept in 1
to 64. Its poll, assured budget, non-assured and best-effort requests, weight
and maximum are zero, so the proof covers the guaranteed step, the fallback
map and a full map that the fill can only extend, not the weighted classes. The
port registers, the frame number and the frame start are free inputs, and a
frame start is offered only while the engine is idle. Reset is free after the
first cycle. The harness can narrow the offered words, frames-left values and
overhead fields by parameter, but the proof uses the full ranges.

Two IDs are picked by free inputs that hold their value (``pick_a``,
``pick_b``). Their records are captured from ``dba_tl_write`` and checked when
the map's ``dba_tl_done`` arrives, using the done's rate, quiet length and
overhead:

============================== =======================================================
property                       violated when
============================== =======================================================
no overlap                     the two records share a word
overhead ahead of a burst      a record starts a burst less than ``overhead`` words
                               after the end of a record of another terminal (both
                               orders)
after the quiet window         a record starts before ``quiet_length + overhead``
inside the frame               a record ends after word 38,880 (9,720 at the low rate)
============================== =======================================================

The terminal count is a package constant (128) rather than a parameter, and
the terminal scan and clear walk take one cycle per terminal. The proof
therefore reads a copy of the package made in the build folder with
``TERMS_PER_PORT = 4`` and ``TERM_W = 2``. The RTL files themselves are read
unchanged. With four terminals the fallback map of the first pass is done
about 170 cycles after reset and the full map about 35 cycles later, so the
BMC depth is 215. We measured those cycles by simulating the harness with
random inputs. With the engine's earlier, fixed-class pass the maps were done
by cycle 125 and the depth was 130. At depth 130 the current engine completes
no map, and that bound passes in 84 s without checking anything, which is why
the depth was raised.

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

- ``formal-cells`` runs the ``prove`` task, PDR (abc pdr) for an unbounded
  proof. It has no helper invariants and does not finish (see Known issues).
- ``formal-cells-bmc`` runs the ``bmc`` task, BMC (abc bmc3) from reset to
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
is why ``formal-cells`` stays in and fails.

Two faults, each planted once by hand in a copy of the RTL in the build
folder, fail the bounded check and the Verilator twin: a walker that returns
one cell more than its chain holds (never returned twice or early, step 11)
and frame lists that link a push onto a list that a pop empties in the same
cycle (kept by its queue, step 12).

Results
-------

================================ ======================================= ======================= ========
check                            method and size                         result                  run time
================================ ======================================= ======================= ========
``formal-grant-map``             BMC (abc bmc3) to depth 215, 4 IDs,     undecided, time-out     480 s
                                 4 terminals                             after step 170
``formal-cells``                 PDR (abc pdr), 4 cells, 2 queues        undecided, time-out     480 s
``formal-cells-bmc``             BMC (abc bmc3) to depth 19, 4 cells,    pass                    71 s
                                 2 queues
``formal-cells-cover``           cover (smtbmc yices), 4 cells, 2 queues pass, 5 of 5 points     26 s
``formal-grant-map-twin``        simulation, 4 IDs, 128 terminals,       pass, 10,439 maps,      2 s
                                 4,000,000 cycles                        3,778 pairs checked
``formal-cells-twin``            simulation, 4 cells, 2 queues,          pass, 37,067 handouts   37 s
                                 1,000,000 cycles                        of the picked cell,
                                                                         18,589 frame pops
``formal-cells-twin-verilator``  the same in Verilator, seed 2           pass, 36,858 handouts,  4 s
                                                                         18,589 frame pops
================================ ======================================= ======================= ========

``make formal`` takes 8 minutes on 8 cores, set by the time limits of the map
proof and the unbounded cell proof. The twin builds take under a minute each.

The twin simulations also bind the units' own checkers (``ask_dba_check`` and
``ask_buf_check``), and both pass. They draw a new pick at every reset, which
comes every 20,000 cycles (map) or 5,000 cycles (cells).

Known issues
------------

- The map proof does not finish. With the current engine BMC reaches step
  170 in about two minutes, and step 171, the first in which a map can be
  done, does not finish within the time limit. With the earlier fixed-class
  engine it stopped the same way after step 104. The same wall was hit in runs of ten minutes and more with two
  IDs, with guaranteed words cut to 6 or 10 bits, with frames-left cut to two
  values and with the overhead fields cut to one or two bits (the harness
  parameters ``ALLOCS_PER_PORT``, ``WORDS_BITS``, ``BIN_BITS`` and
  ``OVERHEAD_BITS``). The solver has to show that the grants, summed by
  terminal in record order, fit the room that the cut computed from sums by
  frames-left, which is hard for a bit-level solver. With the overhead tied
  to 15 words, no quiet window, the full rate, two IDs and 6-bit grants, BMC
  did reach depth 115 in about six minutes, but grants that small never reach
  the frame end, so that run says nothing about the last property. The
  word-level solvers (yices and bitwuzla through smtbmc) were slower, and PDR
  (task ``prove``) ran for 20 minutes without a result. The proof stays in
  and fails until lemmas (for example the terminal totals against the scan's
  final burst start) split the arithmetic.
- The cell proof has no unbounded result. PDR (``formal-cells``) ran for
  about 12 minutes at four cells without a result, as it did for 13 minutes
  at 8 and 16 cells on the buffer alone. k-induction (smtbmc) needs helper
  invariants that place the picked cell in exactly one of the never-used
  counter, the returned-cell FIFO, the prefetch queue, the allocator's answer,
  a source queue, the chain list, the walker, the reader's command queue or
  current frame and the frame lists, and that follow each chain through the
  link RAMs. These have not been written, so the harness holds none, and
  ``formal-cells`` stays listed in ``dv/known_failures.txt``. Without them,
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
