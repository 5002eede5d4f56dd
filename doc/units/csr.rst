Register block (ask_csr)
========================

The register block is the AXI4-Lite slave of the design. It decodes every
write in the cycle ``W`` of its later handshake, answers reads from the
registers of the AR handshake cycle, drives the configuration bus for table
commands, starts counter snapshots, counts the global and per-port drops and
raises ``irq``. Three modules sit below it. ``ask_csr_ports`` holds the
per-port register windows with their drop counters and event-queue reads,
``ask_csr_table`` checks table commands and drives the configuration bus, and
``ask_csr_commit`` holds what a commit needs: the active copy of the shadowed
registers, the staged-write queue with the divider for the scaling
reciprocals, and the replay. It also gives the
allocation pass its start pulse.

Firmware reads and writes the shadowed registers in ``ask_csr``, and the
rest of the block sees only the active copy on ``csr_all_regs`` and
``csr_tl_drift_limit``. A table command to a staged table is checked as any
other and then pushed into the queue instead of onto the bus. At the apply
the replay puts each staged row into the same request register that a
firmware command uses, so an owner cannot tell a replayed row from a written
one.

Ports
-----

Only the ports that the commit added are listed. The others are described in
the interface note and in ``ask_top``.

========================== ===== ==========================================================
port                       dir   use
========================== ===== ==========================================================
``timer_csr_frame_start``  in    the timer's frame start, passed on as the pass start
``timer_csr_frame_cycle``  in    frame cycle, the apply starts in cycle 38,878
``csr_all_pass_start``     out   one cycle per frame, ``P``, to the engine and the mapper
``csr_all_regs``           out   active registers, changed only at the end of ``F - 1``
``csr_tl_drift_limit``     out   active drift limits, changed with ``csr_all_regs``
========================== ===== ==========================================================

Table and counter decode
------------------------

``ask_csr_table`` checks a ``TBL_CMD`` against the table number, the index
range and the access, and picks the owner whose answer it waits for. The
aggregate tables belong to the policer, which holds the aggregates as a second
lane beside the VLAN policers.

======== ================= ============================ ====== ====== ========
number   table             rows                         access staged owner
======== ================= ============================ ====== ====== ========
2        policer config    ``NUM_POLICERS``             RW     yes    policer
12       policer state     ``NUM_POLICERS``             RO     no     policer
13       aggregate config  ``128 * NUM_PORTS``          RW     yes    policer
14       aggregate state   ``128 * NUM_PORTS``          RO     no     policer
15       none
======== ================= ============================ ====== ====== ========

Table 15 is the only unknown number, and it gets SLVERR for a read and a
write. A write of table 13 is staged like a policer row. A read of table 13 is
immediate and returns the active row. The VLAN row check still looks only at
the policer field, so bit 31 (``aggregate``) passes to the classifier as
written.

``STAT_CMD`` takes the counter table from bits 1:0 and sends it to the
counters with the row and ``clear``. A read of ``STAT_CMD`` returns both table
bits and ``clear`` of the last accepted command. A command gets SLVERR and
nothing is sent when its row is out of range for its table:

======= ============= ==========================================================
table   counters      refused when
======= ============= ==========================================================
0       per-VLAN      row at or above 4,096
1       per-ID        port (``row / 512``) at or above ``NUM_PORTS``, or index
                      at or above ``ALLOCS_PER_PORT``
2       per-aggregate row at or above ``128 * NUM_PORTS``
3       none          always
======= ============= ==========================================================

Write checks
------------

A commit adds three refusals to the write decode. While ``COMMIT_STATUS``
shows pending, every write gets SLVERR except ``IRQ_STATUS``, ``IRQ_ENABLE``,
``STAT_INDEX`` and ``STAT_CMD``, which keep their own checks. A write command
to a staged table gets SLVERR when the queue holds 256 rows, and ``COMMIT``
joins ``TBL_CMD``, ``TBL_INDEX`` and the data registers in the refusals while
``STATUS.table_busy`` is set. A staged command clears ``STATUS.table_error``
and updates the ``TBL_CMD`` read-back, but leaves ``table_busy`` low and the
bus idle.

The full decode of a write, with every address and range check, ends late in
the cycle because the AXI inputs arrive a fifth of the period after the edge.
Three strobes are therefore formed from only the refusals that can apply to
their addresses:

============================ ===============================================================
strobe                       refused when
============================ ===============================================================
data register write          ``table_busy``, a pending commit, or an unaligned address
``COMMIT``                   ``table_busy`` or a pending commit (and bit 0 must be set)
``TBL_CMD``                  the command's own checks, ``table_busy``, a pending commit, or
                             a staged write with 256 rows queued
============================ ===============================================================

The bound checker asserts that each strobe equals the full decode in every
cycle. The range checks merge each checked register with the written bytes on
their own, in every port, and the address only picks the result, so the
compares run beside the address decode instead of behind it.

Staged-write queue
------------------

A row is the table number, the index and ``TBL_DATA0`` to ``TBL_DATA3``, 148
bits, in a 256-row ``ask_ram_1p``. The queue is filled from both ends:
profile, group scaling and terminal rows from row 0 upwards, policer and
aggregate config rows from row 255 downwards, each end in staging order. The
two kinds of the far end share one run, so a mix of policer and aggregate rows
is replayed in the order it was staged. Both counts rise in the
staging cycle, and their sum is the row count of ``COMMIT_STATUS``, so the
two ends never meet. The row itself reaches the RAM one cycle later from a
push register, so that the RAM write does not hang on the write decode. The
push register and the divider load in every cycle in which the divider is
idle, not on the staging strobe. No row can be staged while it divides, so the
load of the staging cycle is the one that is used. The
queue always drains completely at an apply, so each count is its write
address and the replay reads from the ends. No pointer wraps.

A group scaling row with ``Up > Lo`` also takes its reciprocal
``K = floor(2^32 / (Up - Lo))`` into bits 74:42 of its data, where the row
has no field. A restoring divider, one quotient bit per cycle, computes it
before the push:

============ ==================================================================
cycle        staging write of a group scaling row with ``Up > Lo`` in ``W``
============ ==================================================================
W            row into the push register, span registered, divider cleared
W + 1        33 division steps, to ``W + 33``; the write channel is held
W + 34       row and ``K`` written to the RAM; the next write may be accepted
============ ==================================================================

The hold is ``awready`` and ``wready`` low, so the block needs no second
divider and no queue of rows waiting for one. A group scaling row with
``Up = 0`` or ``Up <= Lo`` carries zero in bits 74:42, and the rows of the
other tables are kept as written. Either is pushed in ``W + 1``.

Pushes stop once a commit is pending, and reads happen only in the replay.
One port is therefore enough. The last push can fall in the ``COMMIT`` cycle
``W`` (a row staged in ``W - 1``), and the first read is in ``F - 2 >= W + 1``.

Apply
-----

The rows that the pass reads (profile, group scaling, terminal) go first, in
4-cycle slots, and the pass starts after them. Policer and aggregate rows
follow in 16-cycle slots while the pass runs, because the policer applies
each of them in a maintenance op of its lane and the pass never reads them.

============= ==============================================================
cycle         action
============= ==============================================================
``W``         ``COMMIT`` with bit 0 accepted, pending from ``W + 1``
``F - 2``     pending seen in frame cycle 38,878, replay starts, the first
              row read (row 0, or row 255 when only policer and aggregate
              rows are staged)
``F - 1``     shadows copied to the active registers, which the block uses
              from ``F``; this is also ``W_0``
``W_k``       row ``k`` goes into the request register, its count falls by
              one and the slot counter loads 3, or 15 for a policer or
              aggregate row
``W_k + 3``   row ``k + 1`` read ahead (``W_k + 15`` after a policer or
              aggregate row)
``W_a``       no profile, group scaling or terminal row left
``P``         pass start, ``W_a + 1 = F + 4a``
``W_n``       no row left, pending cleared
============= ==============================================================

The rule that ``F >= W + 3`` needs no arithmetic of its own. A ``COMMIT``
written in ``F - 3`` or earlier is pending in ``F - 2``, and one written in
``F - 2`` or ``F - 1`` is not yet, so it waits for the next frame.

The pass start is the timer's frame start unless the replay is running in
``F``, or a registered pulse in the cycle after ``W_a``. With nothing staged
ahead of the pass ``W_a`` is ``F - 1``, and both fall in ``F``, so such a
frame starts its pass exactly as before. The engine counts ``PASS_CYCLES``
on the timer's frame cycle, so the apply is included.

A replayed row picks its owner as a firmware command does, but sets neither
``table_busy`` nor clears ``table_error``. An error answer to it sets
``table_error``, which stays set through the rest of the replay, so firmware
sees after the apply whether any row was refused. Because writes are refused
while pending and ``COMMIT`` is refused while a command is busy, the bus is
idle in ``F - 1`` and nothing else meets a replayed row, including the policer
and aggregate rows of the pass's first 4,096 cycles. A reset clears the counts, the pending
flag and the replay, and the RAM contents are dropped with the counts.

Replay latency
--------------

Measured from ``W_k`` to the owner's ack in a run of the whole block. The
request is on the bus from ``W_k + 1`` and must be off it by ``W_(k+1)``.

======================================== ====== ============
row                                      slot   ack
======================================== ====== ============
profile                                  4      ``W_k + 2``
terminal                                 4      ``W_k + 2``
group scaling, written or refused        4      ``W_k + 2``
policer configuration                    16     ``W_k + 13``
======================================== ====== ============

Every ``W_k`` is 3 mod 4, because ``F`` is a multiple of 16 and both slots
are multiples of 4, so a policer row always meets its maintenance op in
``W_k + 5`` and is acknowledged 8 cycles later. An aggregate row has the same
slot and meets the aggregate maintenance op in the same cycle. Its ack has not
been measured at the top level, because the policer in this tree does not yet
answer tables 13 and 14. The mapper and the timeline
ignore a request in its ack cycle and the one after, which the 4-cycle slot
leaves free. A profile row waits for a cycle without a sweep. The sweep of
the previous frame's pass has ended by ``F - 1`` unless that pass ran into
the next frame, which the pass time target excludes, and the sweep of this
frame's pass starts after ``P``.

The longest apply ahead of the pass is 256 profile, group scaling or terminal
rows, so the pass starts by frame cycle 1,024, as ``unit-csr-commit``
measures with 256 group scaling rows. ``top-commit-apply-worst`` applies 256
group scaling rows before the longest mix of steps at the top level, and its
pass ends in frame cycle 21,537 (``PASS_CYCLES``), within the target of
30,000. The engine's own longest pass is 20,521 cycles (``unit-dba-worst``).

Timing
------

Before the strobes above were formed apart, the write address reached the
commit unit's counts and divider through the whole write decode and its
fan-out. That path moved between +173 ps and +551 ps from one layout build to
the next, and fell to -142 ps in a trial that changed only the buffer. The
table gives the least setup slack in the netlists of ``make synth``, before
and after these changes, which touched only the register block and the
policer. Both runs were made before the margin changes of the other units
were merged. The latest path of the commit unit now ends in its row counts.

=============================== ============== ============== ============== ==============
registers                       full before    full after     layout before  layout after
=============================== ============== ============== ============== ==============
commit unit (``u_commit``)      +292 ps        +575 ps        +173 ps        +844 ps
rest of the block               +368 ps        +777 ps        +250 ps        +856 ps
=============================== ============== ============== ============== ==============

``make synth`` on the tree of the README gives the commit unit +647 ps in
the full build and +640 ps in the layout build (see the synthesis note,
Results).

RAMs and flops
--------------

=========== ====== ===== ============== ===========================================
RAM         rows   width wrapper        macro at both sizes
=========== ====== ===== ============== ===========================================
queue       256    148   ``ask_ram_1p`` one ``fakeram7_256x256``
=========== ====== ===== ============== ===========================================

The active copy adds 614 flops of registers and 32 of drift limits, the push
register 157, the replay control 43 and the divider 81.

Verification
------------

The bound checker asserts that every replayed row is off the bus with no
command waiting at each ``W_k`` and at ``W_n``, that the request after a
replayed row carries exactly that row, that rows are replayed only while
pending and the count falls by one with each, a queue depth of at most 256,
the copy in frame cycle 38,879, that only the four exempt registers are
written while pending, that the three strobes formed apart agree with the full
write decode, that no write lands while a reciprocal is computed,
and that policer and aggregate rows come only after the other rows. For the
aggregate decode it asserts that only staged tables are replayed, that a
write of a staged table is on the bus only while a commit is pending (so an
aggregate row reaches the policer only from an apply), that no read-only table
is ever written, that every aggregate request and every per-aggregate counter
command has a row below ``128 * NUM_PORTS``, and that no counter command names
table 3. It also asserts one
pass start per frame, in ``F`` unless the apply replays profile, group
scaling or terminal rows, and otherwise in the cycle after the last of them.
Cover points count replayed group scaling rows, a full queue, passes started
after a replay, an aggregate row replayed right after a policer row and
per-aggregate counter commands.

================================= ==============================================================
test                              what it covers
================================= ==============================================================
``unit-csr``                      register access, strobes, errors, event queues, counter and
                                  table commands, with the active copy held at reset values,
                                  reads of tables 13 and 14 answered by the policer at both
                                  index edges, their range and read-only errors, a staged
                                  aggregate write that clears ``table_error``, a VLAN row with
                                  bit 31 set, and ``STAT_CMD`` tables 2 and 3 at the row edges
                                  with the read-back of both table bits
``unit-csr-commit``               shadows read back at once and the active copy compared every
                                  cycle, staged rows that clear ``table_error`` and stay off the
                                  bus, immediate read commands of staged tables, ``COMMIT`` with
                                  bit 0 clear, rows waiting a frame without ``COMMIT``, ``COMMIT``
                                  in ``F - 3``, ``F - 2``, ``F - 1`` and ``F``, every kind of write
                                  refused while pending and the four exceptions, a staging write
                                  two cycles before ``COMMIT``, a write accepted in ``P``,
                                  ``COMMIT_STATUS`` read every other cycle through a replay,
                                  every row on the bus in ``W_k + 1`` in slots of 4 and 16 with
                                  the policer rows last, the reciprocal in each replayed group
                                  scaling row, the write channel held 33 cycles after staging a
                                  row with ``Up > Lo`` and not after one with ``Up = 0``,
                                  ``COMMIT`` refused while busy, owner errors on replayed rows, a
                                  full queue of 256 group scaling rows (pass start 1,024 cycles
                                  after ``F``), a full queue of 128 policer and 128 profile and
                                  terminal rows with writes refused up to ``W_n``, policer rows
                                  alone with the pass at ``F``, a reset in mid-replay and the
                                  pass start of every frame. Eight mixed rows (two ahead of the
                                  pass, then aggregate, policer, aggregate, aggregate, policer,
                                  aggregate as staged) are replayed in that order with
                                  ``COMMIT_STATUS`` read through the apply, and four aggregate
                                  rows alone leave the pass at ``F`` with every ``W_k`` 3 mod
                                  4. Aggregate rows are refused into a full queue, past the last
                                  row and while pending, and a table 13 read is immediate
``unit-csr-random-init``           ``unit-csr`` from a random initial state
``unit-csr-commit-random-init``   ``unit-csr-commit`` from a random initial state
``unit-csr-table-commands``       acceptance of every table number (0 to 15) and index edge, with
                                  write commands to staged tables accepted and kept off the bus
================================= ==============================================================

The owner and counter stand-ins in ``dv/unit/csr`` answer a policer or
aggregate row in ``W_k + 13`` and every other request after a fixed delay. The
expected order, cycles and row counts come from the bench's own model of the
apply rules. Results of this tree:

================================= ======== ========
test                              checks   result
================================= ======== ========
``unit-csr``                      234      pass
``unit-csr-random-init``          234      pass
``unit-csr-commit``               2,230    pass
``unit-csr-commit-random-init``   2,230    pass
``unit-csr-table-commands``       672      pass
================================= ======== ========

At the top level ``top-commit-stage``, ``top-commit-policer`` and
``top-stats-vlan`` pass. ``top-regs`` fails. It still expects table 13 to be
unknown, and the policer of this tree does not answer a table 13 command, so
``table_busy`` stays set and the checks after it fail as well. Its VLAN
row checks also expect 31 bits, and those fail before this change too. No top-level test
reads or writes an aggregate row or a per-aggregate counter yet.
