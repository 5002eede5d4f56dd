Allocation engine (ask_dba)
===========================

The allocation engine runs one pass per frame. The pass starts in the first
cycle of frame ``N`` and builds, port after port, the fallback and full maps
for frame ``M = N + 2``. It reads the port registers once, in that first
cycle, and keeps them for the whole pass. Each port goes through five steps,
each a streaming sweep of one item per cycle:

#. request sweep: every allocation ID of the port is swept to the mapper and
   its answer is stored in the request RAM, while the guaranteed words are
   summed per ``frames_left`` value and one burst overhead is reserved per
   terminal that holds a guaranteed request;
#. cut: a scan of the 64 sums finds whether the requests fit the room
   ``C = W - Qw - n_G * OH`` and, if not, the cut level ``f*`` and the words
   left for it;
#. grant sweep: the request RAM is read from the rotating index
   ``r = M mod ALLOCS_PER_PORT``, wrapping, each grant is computed, its budget
   write-back is sent to the mapper, the grant is stored and its words and
   record are added to its terminal's totals;
#. terminal scan: the 128 terminal totals of the port are turned into burst
   start words and slot bases by prefix sums, from word ``Qw``;
#. record sweep: the grant store is read in index order, and each grant
   takes its start word and slot from its terminal's cursor and is written
   to the timeline.

When all ports have their fallback map, the full maps are built by a second
terminal scan and record sweep per port. Only the fixed class is built, so the
full map holds the same grants as the fallback map.

We need no multiply for the room because the reservation is added one overhead
at a time, as each terminal first shows a guaranteed request. Sums are kept in
17 bits and saturate, which is above any room, so the fit and cut decisions
are exact.

Ports
-----

=================================================== ===== ==================================================
port                                                dir   use
=================================================== ===== ==================================================
``timer_dba_frame_start``                           in    starts the pass when the engine is idle
``timer_dba_frame_cycle``                           in    sampled for ``dba_csr_pass_cycles``
``timer_dba_frame_number``                          in    ``M`` is this plus two, taken at pass start
``csr_dba_regs``                                    in    rate, guard, preamble, delimiter and quiet window
``dba_map_sweep_valid``, ``dba_map_sweep``          out   one ID per cycle
``dba_map_frame``                                   out   ``M``, held from pass start
``map_dba_request_valid``, ``map_dba_request``      in    answer exactly 4 cycles after its sweep
``dba_map_budget_valid``, ``dba_map_budget``        out   one write-back per ID and pass
``dba_tl_write_valid``, ``dba_tl_write``            out   one record per cycle on the shared bus
``dba_tl_done_valid``, ``dba_tl_done``              out   one pulse per map, after its last record
``dba_csr_clipped``                                 out   one-cycle pulse on the port's bit
``dba_csr_pass_cycles``                             out   frame cycle of the last full done
=================================================== ===== ==================================================

Pipelines
---------

Cycles are counted from the first item of each sweep. Items follow one per
cycle with no stall.

============ ======================================================================
cycle        request sweep
============ ======================================================================
S            ``dba_map_sweep_valid`` with ``{alloc, port}``
S + 4        answer from the mapper
S + 5        answer registered, inactive IDs forced to ``G = 0``
S + 6        request RAM written, sum of its ``frames_left`` bin and reservation updated
============ ======================================================================

============ ======================================================================
cycle        grant sweep
============ ======================================================================
G            request RAM read at ``(r + k) mod ALLOCS_PER_PORT``
G + 1        RAM data
G + 2        row registered, grant computed, words left at the cut level reduced
G + 3        grant store written, terminal totals read
G + 4        budget write-back on the port, terminal totals written
============ ======================================================================

The grant of an ID is ``G`` when the port fits or its ``frames_left`` is
below the cut level, zero above it, and ``min(G, left)`` at it. The fixed
words of a grant are ``g - 1`` when it carries the report request and ``g``
otherwise, so the write-back is ``budget - max(0, g - report_req)``.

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

The pass takes 1,753 cycles per port for the fallback map and 651 per port for
the full map. With four ports the last full map is done at frame cycle 9,617.

RAMs
----

================= ================================= ===== ============ =====================================
RAM               rows                              bits  wrapper      full-size mapping
================= ================================= ===== ============ =====================================
request           ``ALLOCS_PER_PORT`` (512)         53    ask_ram_1p   4 x fakeram7_256x32
grant store       ``NUM_PORTS * ALLOCS_PER_PORT``   24    ask_ram_1p   1 x fakeram7_2048x39
terminal totals   ``NUM_PORTS * 128``               26    ask_ram_2p   4 x fakeregfile_128x64
terminal cursors  128                               26    ask_ram_2p   flops
================= ================================= ===== ============ =====================================

The request RAM holds one port at a time, because the steps of a port end
before the next port is swept. The grant store and the terminal totals hold
every port, since the full maps are built at the end of the pass. The 64
sums and the 128 terminal flags are flops. In the layout build (one port,
256 IDs) the request RAM maps to two fakeram7_256x32, the grant store to one,
and the totals stay in flops.

Reset and errors
----------------

Reset returns the engine to idle and clears every valid, counter, sum and
flag. The RAMs are not cleared, so no walk is needed after reset and
``init_done`` is not involved. Every request row and grant row is written in
a pass before it is read, the port's terminal totals are cleared by a
128-cycle walk during its request sweep, and a cursor is written by the scan
for every terminal that the record sweep will look up. A reset in the middle
of a pass abandons it, and the next pass starts at cycle 0 for frame 2.

Clipping is the only error this unit raises. A room below zero, for example a
quiet window longer than the frame, clips every grant to zero and pulses the
port's bit even when no ID asks for words. The engine needs about a quarter of
the frame, so a pass never meets the next frame start. The checker asserts
this, along with the mapper's four-cycle answer and ``frames_left`` from 1 to
64.

Verification
------------

The testbench drives ask_dba and the frame timer with a stand-in mapper that
answers every sweep from a table of requests after four cycles. Its reference
model computes both maps, every budget write-back and the clipped bits from
the interface specification. Every record is checked in its slot, every done
in its fields and order, and the pass cycle register against the last full
done.

========================= ============================================================ =======
test                      stimulus                                                     checks
========================= ============================================================ =======
``unit-dba-random``       six passes of random rates, overheads, windows and loads     168,960
``unit-dba-random-init``  four random passes from a random initial state               125,033
``unit-dba-clip``         the clipping cases below, then two random passes             60,220
``unit-dba-quiet``        eight passes of quiet windows at both rates                  374,652
``unit-dba-load``         all 2,048 IDs active, four on each of 512 terminals          177,291
``unit-dba-reset``        a reset in the middle of a pass, then three passes           110,424
``unit-dba-layout``       one port with 256 IDs, four random passes                    22,821
========================= ============================================================ =======

The clipping cases are built on all four ports in one pass:

* at 38,880 words, an ID with 100,000 fixed words per four-frame interval in
  its first frame beside an ID with 1,000 words per one-frame interval, which
  must get all 1,000 words;
* a low-rate port with a quiet window and 512 IDs at one level, served from
  the rotating index;
* requests that fill the room exactly, which is not clipped;
* requests one word over the room, cut at one frame left.

The quiet test has one window longer than the frame, which leaves a negative
room. Loads in the random tests range from light to far over capacity.

With 2,048 active IDs on 512 terminals the pass ends at frame cycle 9,617,
inside the 30,000-cycle target. Synthesis of the unit alone at the slow
corner meets the 3,215 ps clock with an estimated 174 ps of slack. The
longest path runs through the cut scan (bin select, saturating add and room
compare).

Not built yet
-------------

* The non-assured, best-effort, release and fill steps. Their sweeps will go
  between the fallback maps and the full maps, and the reservations of
  terminals that received nothing stay unused until then.
* Weight, maximum, non-assured and best-effort fields of the request are
  taken in and ignored.
