Burst timeline (ask_tl)
=======================

Each port has one ask_tl. It keeps the port's maps as the allocation engine
writes them, picks the map for frame ``N + 2`` at the deadline of frame ``N``,
charges it to the demand tracker, hands it to the framer in frame ``N + 1``
and plays it in frame ``N + 2``. While a map plays, the unit drives the
burst-receiver strobes and expected-burst windows, attributes the framer's
delimiter reports to bursts, and keeps a fault count per terminal that can
suppress a terminal from later passes.

The map rows sit in four one-port RAM banks. Everything that has to be read at
random or several times per cycle (one start word per burst, the delimiter
bookkeeping and the terminal rows) is held in flops and walked in terminal
order, because bursts follow in increasing terminal number.

Ports
-----

============================================ ===== ===================================================
port                                         dir   use
============================================ ===== ===================================================
``timer_tl_frame_cycle``, ``_frame_number``  in    frame timebase from ask_tl_timer
``timer_tl_frame_start``                     in    samples the port rate for an empty map
``csr_tl_regs``, ``csr_tl_handover_cycle``   in    this port's registers and ``HANDOVER_CYCLE``
``dba_tl_write_valid``, ``dba_tl_write``     in    map records of all ports, one per cycle
``dba_tl_done_valid``, ``dba_tl_done``       in    a map is complete
``tl_framer_grant_*``                        out   handover stream, valid and ready
``tl_framer_burst_*``                        out   strobes and windows
``tl_framer_rate_low``                       out   rate of the current frame
``ing_tl_delim_valid``, ``ing_tl_delim``     in    delimiter reports of this port
``tl_dem_charge_valid``, ``tl_dem_charge``   out   the selected map, one record per cycle
``tl_map_suppressed``                        out   suppressed bit of every terminal row
``tl_csr_pass_late``                         out   one pulse when the full map missed the deadline
``tl_csr_delim_fault``                       out   one pulse when a terminal becomes suppressed
``tl_csr_ranging``                           out   one pulse per report inside a quiet window
``tl_csr_drift``                             out   one pulse in a cycle with a drift event
``tl_csr_handover_cut``                      out   one pulse per cut handover
``csr_tl_drift_limit``                       in    ``DRIFT_LIMIT`` of this port
``csr_tl_pops``, ``tl_csr_queues``           both  heads, fill and drop counts of both event queues,
                                                   and a pop per queue from a register read
``csr_tl_cfg_req``, ``tl_csr_cfg_rsp``       both  table 11 (terminal), index ``128 * PORT + terminal``
============================================ ===== ===================================================

Map banks and roles
-------------------

The four banks take the roles active (frame ``N``), handed over (``N + 1``),
full and fallback (both for ``N + 2``). A record write is taken when its port
is ``PORT``, its slot is below ``ALLOCS_PER_PORT`` and the port has not yet
selected this frame. It goes to the bank of its kind at its slot. A record
with ``burst_first`` also sets the burst entry of its terminal in the kind's
burst table. A done is taken under the same conditions and keeps the map's
count, rate, quiet length and overhead.

At the deadline the selected map, its shape and its burst table are frozen,
together with ``WINDOW`` (tolerance and strobe offset) and ``REPORT_LAG``.
These two registers therefore apply per map, from the map selected at the next
deadline. ``FAULT_LIMIT`` is read when an outcome is recorded.

The rotation happens at the end of cycle 38,878, one cycle before the frame
ends, so that the registered outputs for word 0 already come from the new map.
Bank roles are swapped by index. Burst tables and shapes are copied from role
to role:

=============== ===================================== ========================
role            after the rotation holds              RAM bank
=============== ===================================== ========================
active          the map handed over last frame         old handed-over bank
handed over     the map selected at the deadline       selected bank
full            cleared, next pass                     old active bank
fallback        cleared, next pass                     the bank not selected
previous        the map of the frame that just ended   none (burst table only)
=============== ===================================== ========================

The previous frame's burst table is kept for the delimiter checks. With
``REPORT_LAG`` up to 1,024 words and bursts as short as one grant word, every
burst of a frame can still be open after the frame ends, so we keep the whole
table rather than a FIFO of the last bursts. The active bank itself is free
for the next pass from the rotation on.

Deadline and charges
--------------------

The port selects in the first cycle ``S`` whose frame cycle is at least
``min(DEADLINE, 38,280)``. Only dones presented before ``S`` count, so a done
in the deadline cycle itself is late.

============================== ==========================================================
case                           selected map
============================== ==========================================================
full done                      full map
fallback done, full not done   fallback map, every record marked, ``pass_late``
neither                        empty map, one quiet record of size 0 marked fallback,
                               at the rate the port had at the start of frame ``N``,
                               ``pass_late``
============================== ==========================================================

``tl_csr_pass_late`` pulses in ``S + 1``. The charge stream reads the selected
bank from ``S + 1`` and presents the records in slot order in cycles ``S + 3``
to ``S + 2 + count``, with ``frame_tag = (N + 2) mod 4`` and ``words = size``.
It always ends before the rotation.

Handover
--------

At frame cycle ``HANDOVER_CYCLE`` the handed-over map is streamed: the quiet
record (``start`` 0, ``alloc`` 0, ``size`` the quiet length), then rows 0 to
``count - 1``. ``last`` marks the final record and ``fallback`` every record of
a fallback or empty map. When ``HANDOVER_CYCLE`` is 38,879 the map already sits
in the active role and is taken from there. Rows are read ahead into a
four-entry FIFO, and the first record is valid three cycles after the handover
cycle. After that one record is offered per cycle while ``ready`` is high.

After reset, frames 0 and 1 have empty maps at 9.95328 Gb/s that are not
marked fallback, so the handover in frame 0 is one quiet record of size 0 with
``last``.

A handover still running when the next one starts is cut. So is one still
running at the rotation that returns its bank to the pass, which only happens
when ``HANDOVER_CYCLE`` is 38,879 and the map was streamed from the active
role. A row read issued in the cycle of the cut still lands, and the records
in the FIFO drain ahead of the next map's quiet record. None of them has
``last``, because ``last`` is decided when the final row is read. We chose
this over marking the newest queued record, which could already be on the
outputs with ``valid`` high and must not change. If the final row is read in
the cycle of the cut, the map is complete and no cut is reported.
``tl_csr_handover_cut`` pulses in the cycle after the cut.

The checker numbers the maps at their handover starts, but a start takes no
new number while no record of the current map has been read, because such a
map is never offered. It asserts that every record pushed into the FIFO after
a quiet record belongs to that quiet record's map, and that a quiet record
opens the next map, however many handovers start while the framer stalls.

Strobes and windows
-------------------

The walkers work on the word of the next cycle, ``w = c`` at 9.95328 Gb/s and
``w = floor(c / 4)`` at 2.48832 Gb/s, and their outputs are registered.

- Strobe walker: holds the next burst to strobe. It fires in the first cycle of
  word ``start - overhead + STROBE_OFFSET`` and steps to the next burst.
- Window walker: holds the latest burst whose window has opened. In each cycle
  it steps to the next burst when that burst's window opens, at
  ``D - TOLERANCE``, and the window is shown while ``w <= D + TOLERANCE``.
  The terminal output is 0 while the window is closed.

Several windows can be open at word 0 when the tolerance is wider than the
bursts. A third walker therefore walks the handed-over map during the frame
before it plays, and the window walker starts from the last burst whose window
is open at word 0. A window is clipped at word 0 and at the frame end only.
It can reach into the quiet window, but a report there still counts as
ranging.

Walker registers
~~~~~~~~~~~~~~~~

Every walker (strobe, window, the window's start walker and the two outcome
walkers below) holds three bursts of its table in registers:

======== ============================ ==========================================
entry    holds                        refilled on a step from
======== ============================ ==========================================
current  valid, terminal, start word  next
next     valid, terminal, start word  after, with its start word read from the
                                      table
after    valid, terminal              a search of the table above after
======== ============================ ==========================================

A walker decides from current and next alone, so its compare reads only
registers, and a step costs one 128-terminal search and one 128-way read, each
from a register. All five walkers take their step from one module,
``ask_tl_step``. A walker can still step in every cycle, which short bursts
with zero overhead need. For the window walker, and for its start walker
before any window is open, current is empty and next holds the map's first
burst.

The cycle of the next clock, which all walkers compare against, is held in a
register set from the timer one cycle earlier.

The first three bursts of the handed-over map and the start words of the first
two are found by a three-stage pipeline that runs all the time. The
handed-over table changes only at the rotation, so the pipeline has settled
four cycles later and holds until the next rotation. At the rotation the
strobe walker and the newer outcome walker load from it, and the start walker
is cleared and loads from it at frame cycle 7.

Delimiter checks
----------------

A report belongs to the frame ``X`` with ``X mod 4 = frame_tag``, where ``X``
is the current or the previous frame. A report is handled as follows:

#. Arrival (``c``): a report inside ``X``'s quiet window pulses
   ``tl_csr_ranging`` in ``c + 1`` and is pushed into the ranging queue at the
   end of ``c + 1``. A report at or beyond the frame's last word, or for a map
   with no bursts, is dropped.
#. Split (``c + 1``): every burst of ``X`` compares its start word with the
   report word plus the delimiter words, a sum registered on arrival, and the
   last burst at or before the report and the first burst after it are found
   by priority encoders.
#. Owner (``c + 2``): the nearer expected delimiter wins, the earlier burst on
   a tie, which reproduces the midpoint spans. The report is on time when it
   is within ``D +- TOLERANCE`` of its owner. Both candidates are compared with
   the window bounds in parallel, and the owner picks the result.
#. Record (``c + 3``): the owner's seen bit, and its on-time bit when on time,
   are set in the bit set of ``X``'s parity. An on-time report also writes
   its offset, the key minus the owner's start word, so the latest on-time
   report of a burst gives the burst's offset. Both differences are formed in
   the owner stage beside the window compares.

Two outcome walkers, one for the active and one for the previous frame, close
bursts in time order. They use the walker registers described above, and at
the rotation the newer walker's three entries pass to the older one. Burst
``k`` is due in the last cycle ``T`` of word ``span end + REPORT_LAG`` of its
frame. Its bits are read in ``T + 4``, so
exactly the reports presented up to ``T`` count. The outcome is on time,
out of window or missing, and it reaches the terminal row at the end of
``T + 5``. Two outcomes can land in one cycle, and the previous frame's is
applied first. Each outcome carries the offset (zero unless on time) and bits
7:0 of its frame number, which the delay line holds in place of the set
parity.

The frame's bit set is cleared at the rotation that makes it active. A report
in flight at the rotation moves with its table, and one for the frame two back
is dropped. In the last cycle of a frame the tables have already rotated, and
the arrival logic allows for it.

Terminal rows
-------------

Each of the 128 rows holds ``fault_count``, ``last_outcome`` and
``suppressed``, in flops cleared by reset. An on-time outcome clears the
count. A fault adds one, saturating at 255, and sets ``suppressed`` when the
count is at least a non-zero ``FAULT_LIMIT``. ``tl_csr_delim_fault`` pulses in
the cycle after a row becomes suppressed. Suppression lasts until firmware
writes the row.

The rows of both outcomes are read a cycle early. In ``T + 4`` the last stage
of the outcome delay line gives the two terminals to ``ask_tl_terminal``,
which copies their rows into two registers. A row that an outcome or a
clearing write changes at the end of ``T + 4`` is forwarded into them with
the write's priority. The update in ``T + 5`` therefore starts from
registers, and the 128-way select is off its path. The checker asserts in
every cycle that both registers equal the rows of the outcome terminals.

An on-time outcome also stores its offset, nine bits that cover
``+-255`` words, and an on-time outcome with ``|offset| >= DRIFT_LIMIT``
(limit not zero) sets the row's ``drift`` flag. The limit is read in the cycle
the outcome is applied. Faults leave the offset as it was.

A table command whose index has bits 15:7 equal to ``PORT`` is acknowledged in
the next cycle. A read returns the row in bits 27:0 as it was in the request
cycle, with the offset sign-extended to bits 26:11, and any write clears it. An outcome in the same cycle as a clearing
write is applied to the cleared row. No table is held in RAM, so
``init_done`` is high from reset.

Event queues
------------

The drift queue sits in ``ask_tl_terminal`` and takes up to two events per
cycle, the older frame's first. The ranging queue sits in ``ask_tl_delim``
and takes one per cycle. Both are 16-entry circular buffers in flops with a
five-bit fill count and a 16-bit wrapping drop count.

A pop from the register block arrives in the AR handshake cycle, while the
register block returns the head of that same cycle, and it is ignored when
the queue is empty. Room is counted after the pop, so a push that meets a pop
on a full queue is kept. An event without room is dropped and counted, and
its pulse to the register block still fires. The checker asserts that every
event is either queued or counted, that nothing is dropped while there is
room, that the drop counts follow, that no queue exceeds 16 entries and that
no pop reaches an empty queue.

RAMs and flops
--------------

=============== ======================== ======= ============== ===================================
store           rows                     width   wrapper        macros per bank
=============== ======================== ======= ============== ===================================
map bank (x4)   ``ALLOCS_PER_PORT``      42      ``ask_ram_1p`` fakeram7_256x32, 2 wide, 2 deep
                                                                at 512 rows and 1 deep at 256
burst tables    5 x 128 terminals        17      flops
walkers         5 walkers and the head   56      flops
outcome bits    2 x 128 terminals        2       flops
outcome offsets 2 x 128 terminals        9       flops
terminal rows   128                      21      flops
rows read ahead 2                        21      flops
drift queue     16                       24      flops
ranging queue   16                       32      flops
=============== ======================== ======= ============== ===================================

A bank row is ``alloc``, ``start``, ``size`` and ``report_req``. Terminal and
``burst_first`` live only in the burst tables.

Only the map banks sit behind the RAM wrapper. The tables in flops stay there
for these reasons:

- Burst tables. The delimiter split compares the start words of all 128
  terminals of a table with the report in one cycle. Besides, every valid bit
  of the active table is searched in each cycle by the priority trees of the
  strobe, window and newer outcome walkers, whose start words are read at
  three terminals of the table in the same cycle, and the handed-over table
  is searched and read by the head pipeline and the start walker. At the
  rotation every table is copied to the next role in one cycle. A RAM offers
  none of these parallel accesses.
- Outcome bits. Both bit sets are read by the outcome walkers, and a set is
  cleared as a whole at the rotation that makes it active.
- Outcome offsets. The record stage writes one offset a cycle while both
  outcome walkers read, and each set of 128 x 9 bits is well below the
  4,096 bits at which the wrapper maps a RAM to a macro, so the wrapper would
  build the same flops.
- Terminal rows. The suppressed bits of all 128 rows leave the unit in
  parallel on ``tl_map_suppressed``, and two outcomes and a table write can
  change rows in one cycle.
- Queues. Sixteen entries each, too small for a macro.

Reset
-----

Reset clears the done flags, roles, valid bits of every burst table, shapes,
walkers, pipelines, terminal rows and the queue pointers, fill and drop
counts. Offsets and queue entries are only read behind a set on-time bit or a
non-zero fill. The map banks are not cleared, because
no row is read beyond the count of a map written since reset. While reset is
low the handover FIFO is empty, so ``tl_framer_grant_valid`` is low.

Verification
------------

The unit testbench (``dv/unit/tl``) runs ask_tl_timer and ask_tl with a C++
stand-in for the allocation engine and a reference model written from the
interface specification. It checks every cycle's strobe, window, terminal and
rate, every handover record and charge, ``pass_late``, ``ranging``,
``delim_fault``, ``drift`` and ``handover_cut`` pulses, the suppressed vector
at each frame start, all 128 terminal rows with their offsets and drift flags
through the table bus once per frame, and both queues' fill and drop counts
in every cycle. The script covers full,
late-full and missing maps, a done in the deadline cycle, records written
after the deadline and for other ports, both rates and rate changes, quiet
windows, windows that overlap and are open at word 0, and reports that are on
time, one word outside the window, late within the lag, past the lag, on a
span boundary, in the outcome cycle, in the last cycle of a frame, from the
last burst in the next frame and for a frame that never ran. A terminal that
never answers is suppressed at the fault limit and cleared by a write.

``DRIFT_LIMIT`` changes every frame between 0 and 5, so on-time offsets fall
at the limit, one word below and one word above it, on both sides of ``D``,
and with the check off. Reads of both queues come at random, in the cycle of
a push, and on empty queues. Frames without reads fill both queues past 16
entries, and the frames after them read only in push cycles, so pops meet
pushes on a full queue. In frame 12 the framer holds ``ready`` low from five
cycles after the handover until the next handover has started, and the model
expects the two records already taken, then exactly four more of that map
without ``last``, a cut pulse and the next map whole. Frames 14 and 15 hand
over in cycle 38,879 from the active role, and the framer takes nothing in
frame 15, so that map is cut at the rotation.

==================================== ================================================ ==========
test                                 run                                              checks
==================================== ================================================ ==========
``unit-tl-grant-path``               18 frames, seed 1                                4,934,751
``unit-tl-grant-path-random-init``   the same from a random initial state             4,934,751
``unit-tl-grant-path-seed2``         22 frames, seed 2                                6,034,742
``unit-tl-reset``                    reset during a handover in frame 4, random       4,936,837
                                     initial state, then 18 frames
``unit-tl-port1``                    18 frames, seed 11, timeline of port 1           4,933,945
``unit-tl-port2``                    18 frames, seed 21, timeline of port 2           4,935,077
``unit-tl-port3``                    18 frames, seed 31, timeline of port 3           4,935,712
``unit-tl-drift-wrap``               516 frames of drift events with no reads         20,140,878
==================================== ================================================ ==========

``unit-tl-drift-wrap`` has its own script. Every frame from frame 2 maps all
128 terminals with ``DRIFT_LIMIT`` at 1, and each terminal reports one word
before or after its delimiter in turn, so every outcome is a drift event.
Nothing is read, so the queue holds the first 16 events and drops the rest.
The testbench places each push five cycles after the burst's outcome cycle
and checks ``DRIFT_STATUS`` in every cycle, the head at every frame start and
the number of ``drift`` pulses at the end. Of 66,047 events, 66,031 are
dropped, so the dropped field passes 0xffff in frame 514 and ends at 495. The
run takes 90 s of processor time (``make unit-tl-drift-wrap``, with CI running
on the other cores).

All eight pass. The checker also asserts in every cycle that each walker's
entries are neighbouring bursts of its table with the table's start words, and
at the rotation that the head is the first burst of the handed-over map.

Searches use a pairwise tree of depth seven rather than lowest-bit isolation
by a carry, which synthesis turned into a 128-cell ripple chain. Most of the
area is the burst tables and their 128-way multiplexers. In the last run of
``make synth`` the worst setup path inside ask_tl runs from the register
block's table command through the terminal row update into the rows read
ahead, with 249 ps of slack in the full build. In the layout build it ends in
the terminal rows with 502 ps. Before the rows were read ahead, the path from
the older outcome's terminal through the row select into the rows had 28 ps
in the layout build.

Not built yet
-------------

- Report timing is taken at ``ing_tl_delim``, one cycle after the framer
  port, which the interface note states as the ``T - 1`` cut-off.
- The map invariants are proved at small sizes on the records that the
  allocation engine writes, by composition of the unit, engine and placement
  proofs (see the formal note). ``ask_tl`` itself is not in the proof.
