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

``make formal`` runs both proofs and both twin simulations in parallel and
prints ``formal: N passed, N failed``. It fails on any failed, undecided or
timed-out proof unless its name is listed in ``dv/known_failures.txt``. Each
proof gets at most 480 s (``FORMAL_TIMEOUT``). Results, logs and run times go
to ``build/formal/results``. Both ``.sby`` files also hold a ``prove`` task
(PDR) for an unbounded attempt, which ``make formal`` does not run.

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

The harness ``ask_cells_proof`` runs ``ask_buf`` with one port and 8 cells.
The ingress stand-in builds one frame of up to three cells at a time, linking
each cell to the one before, writes rows only into the newest cell at most
once per eight cycles, and closes a frame only with no request or row write in
flight. A bad frame is reclaimed by the ingress. A good frame waits in a
two-entry queue and is then either reclaimed by the queue manager stand-in or
read, with a length that ends anywhere in its last cell. Reclaim pulses of one
source are at least four cycles apart and are not sent into a full queue. The
scheduler holds a row back for at most one cycle in two.

One cell is picked by a free input that holds its value (``pick_cell``) and
followed through three states: free, in use (handed out) and released (its
frame was reclaimed or its read command taken).

=============================== ======================================================
property                        violated when
=============================== ======================================================
never handed out twice          the cell is handed out while not free
never returned twice or early   the cell reaches a free list while not released
returned within the bound       the cell stays released for 96 cycles
=============================== ======================================================

A one-row frame that finds the reader idle is read, and its cell returned, in
the cycle its command is taken, so a return in the same cycle as the release
is allowed. The bound of 96 cycles covers a full buffer read ahead of the cell
at one row per two cycles with write conflicts. A random run of 200,000
cycles passed with the bound set to 40.

The buffer cannot be read at ``NUM_CELLS = 4``. In ``ask_buf_free`` the
prefetch room is compared in ``FREE_W`` bits, and ``FREE_W'(PREFETCH_DEPTH)``
is 0 when ``FREE_W`` is 2, so no cell is ever prefetched and the first request
is never answered (the unit checker's six-cycle answer fails in cycle 12). The
shipped sizes are not affected. We use 8 cells, the smallest size that works.

Results
-------

=========================== ======================================= ======================= ========
check                       method and size                         result                  run time
=========================== ======================================= ======================= ========
``formal-grant-map``        BMC (abc bmc3) to depth 215, 4 IDs,     undecided, time-out     480 s
                            4 terminals                             after step 170
``formal-cells``            BMC (abc bmc3) to depth 20, 8 cells     pass                    120 s
``formal-grant-map-twin``   simulation, 4 IDs, 128 terminals,       pass, 10,439 maps,      2 s
                            4,000,000 cycles                        3,778 pairs checked
``formal-cells-twin``       simulation, 8 cells, 1,000,000 cycles   pass, 22,015 handouts   11 s
                                                                    of the picked cell
=========================== ======================================= ======================= ========

``make formal`` takes 8 minutes on 8 cores, set by the time limit of the map
proof. The twin builds take under a minute each.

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
- The cell proof is bounded at depth 20, because each further step about
  doubles the solver time (depth 21 would take about five minutes). A cell
  can be handed out, given up, returned and handed out again within 17 cycles
  (checked once by hand with an inverted assertion), so one reuse is inside
  the bound, but the 96-cycle return bound cannot be reached by the proof and
  rests on the twin simulation. PDR at 8 and 16 cells ran for 13 minutes
  without a result.
- The decision path and ``ask_qm`` are stand-ins in the cell proof, so cell
  conservation across the queue manager is covered by simulation only.
- ``ask_tl`` is not in the map proof. The map is checked on the records that
  the allocation engine writes, not on the stream handed to the framer.
