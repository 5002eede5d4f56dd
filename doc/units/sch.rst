Uplink scheduler (ask_sch)
==========================

The scheduler chooses the next frame for the uplink, reads it from the
buffer and sends it as a 128-bit AXI4-Stream under a pacer. It is split into
``ask_sch_drr`` (selection over eight strict-priority levels of deficit round
robin, and the scheduling table) and ``ask_sch_tx`` (reader commands, pacer,
beat formatter and release).

Every admission counts for its queue from ``A + 4``. A selection is made in
the first cycle in which a frame counts and no selected frame is waiting for
its first beat. The selected queue is popped in that cycle ``T``, and the
frame leaves after every frame selected before it.

Ports
-----

=============================================== ===== =====================================================
port                                            dir   use
=============================================== ===== =====================================================
``qm_sch_admit_valid``, ``qm_sch_admit``        in    admission in ``A``; only the queue is used
``sch_qm_pop_valid``, ``sch_qm_pop_queue``      out   selection in ``T``
``qm_sch_pop_valid``, ``qm_sch_pop_desc``       in    the selected frame in ``T + 1``
``sch_buf_read_valid``, ``sch_buf_read``        out   ``first_cell`` and ``length``, held until ready
``buf_sch_row_valid``, ``buf_sch_row``          in    frame rows, ``last`` on the final one
``sch_mac_t*``, ``mac_sch_tready``              both  uplink stream
``sch_qm_release_valid``, ``sch_qm_release``    out   frame whose first beat was taken in ``U``, in ``U + 1``
``csr_sch_uplink_25g``                          in    pacer rate
``csr_sch_cfg_req``, ``sch_csr_cfg_rsp``        both  table 5 and ``init_done``
=============================================== ===== =====================================================

Selection
---------

Per queue the unit keeps the number of counted frames not yet selected and a
next pointer in flops, and the deficit and the quantum taken at the last join
in a RAM. Each level has a head, a tail and a busy bit.

============ =======================================================================
cycle        work
============ =======================================================================
``A``        scheduling row of the queue read
``A + 1``    row registered
``A + 3``    join applied at the clock edge, so the frame counts from ``A + 4``
``T``        highest busy level found, its head queue popped, busy window opens
``T + 1``    deficit and quantum of the queue read, length in and registered
``T + 2``    count lowered, deficit charged, queue leaves, rotates or stays
============ =======================================================================

A queue joins when its count goes from zero to one. It is appended to the
tail of the level named in its row, with its deficit set to the row's
quantum. A later change of level or quantum therefore applies from the next
join. At ``T + 2`` a queue whose count was one leaves its level. Otherwise the
length is taken from the deficit, and a deficit at or below zero moves the
queue to the tail and adds its quantum.

The interface applies the whole update at the selection. The unit can only
do it once the state row and the length are in, so joins that would land in
``T`` to ``T + 2`` are held in a one-entry register and applied at the end of
``T + 3``. They then follow the update, as they follow the selection in the
interface. Joins come at least four cycles apart, so one entry is enough. The
next selection cannot come before the first beat of this frame, which is at
``T + 3`` at the earliest, so holding a join never delays a selection or a
count that a selection could see. The checker asserts this.

Reader and formatter
--------------------

============ =======================================================================
cycle        work
============ =======================================================================
``T + 1``    descriptor pushed into the two-entry frame queue, read command
             presented from the descriptor, then from a register until taken
``T + 2``    first row from the buffer when it was granted its bank in ``T + 1``,
             otherwise in ``T + 3``
``T + 3``    first beat presented, if the pacer allows
later        rows into a two-entry row queue, beats formed from the head row
============ =======================================================================

The first beat can therefore be presented at ``U + 4``, or ``U + 5`` when a row
write holds the frame's bank, while the pacer lets a 64-byte frame start only
at ``U + 8`` or ``U + 9`` at 25 Gb/s.

A read command is presented only in the cycle its descriptor returns, with
that descriptor's first cell and length, and afterwards only while it is
held. No selection fires while a command waits. The checker asserts both,
because the scheduler stand-in of the cell proof keeps the same rules.

Once a frame's first beat is presented, ``tvalid`` stays high up to its
``tlast`` handshake. The formatter presents the first beat as soon as the
first row is in its row queue, with no extra wait: a row holds two beats, and
when the buffer offers a frame's first row in cycle ``a``, it offers row ``k``
by cycle ``a + 2k`` unless the queues are full (see the buffer's note). Rows therefore arrive at least as
fast as ``tready`` can take beats. The checker asserts that ``tvalid`` stays
high from the first presented beat of a frame to its ``tlast`` handshake.

Beat ``b`` is half ``b mod 2`` of row ``b / 2``, so no byte shifting is
needed. The last beat is number ``ceil((L - 4) / 16) - 1``, and its ``tkeep``
covers ``(L - 4) mod 16`` bytes (all 16 when that is zero). Rows after the
last beat hold only FCS bytes and are dropped up to the row marked ``last``.
On the first beat of a tagged frame, byte 14 is re-marked: PCP (bits 7:5)
takes the traffic class when ``remark_pcp`` is set, and DEI (bit 4) becomes 1
for color red, or the yellow bit when ``remark_dei`` is set.

The frame queue holds the frame on the wire and the one selected behind it. A
third frame is never selected before the second one starts.

Pacer
-----

The credit is a signed 32-bit number of bytes with 16 fractional bits. In
every cycle the new credit is ``min(rate, credit + rate - debit)``, where the
rate is 658,436 or 263,374 and the debit is ``(L + 20) << 16`` in the cycle of
a first-beat handshake and zero otherwise. The rate is therefore gained in the
handshake cycle too. ``tvalid`` of a first beat is held low while the credit
is negative, and later beats wait only for rows and ``tready``.

The cap of one cycle's rate keeps the fraction of a cycle left over when a
frame starts, so back-to-back 64-byte frames at 25 Gb/s leave 8.361 cycles
apart on average, and an idle uplink cannot save up a burst.

Release
-------

The first-beat handshake in ``U`` is passed to the selection, which may
select again from ``U + 1``, and ``sch_qm_release_valid`` pulses in ``U + 1``
with the frame's queue, group, color, length and cell count.

Memories
--------

=================== ====== ====== ============ ==========================
memory              rows   bits   wrapper      macro in synthesis
=================== ====== ====== ============ ==========================
queue scheduling    256    17     one-port     ``fakeram7_256x32``
deficit state       256    30     one-port     ``fakeram7_256x32``
=================== ====== ====== ============ ==========================

The frame counts (256 x 14 bits), next pointers (256 x 8 bits) and level
pointers are flops.

Tables, errors and reset
------------------------

Table 5 is served in a cycle without an admission read. An index at or above
256 is acknowledged with ``error``. Every flop is reset. After reset a walk
clears the 256 scheduling rows and ``init_done`` stays low for 256 cycles. The
deficit RAM is written at every join before it is read and is not cleared.

The deficit is 16 bits and stays in range when every quantum is at least the
largest frame, as the interface requires. A smaller quantum can wrap it.

Tests
-----

``dv/unit/qmsch`` runs both units together against a buffer model that
serves read commands from stored frame bytes. It holds back the first row of
a frame at random, then offers a row in at least one of any two cycles, as
the buffer does. Its reference model, written
from the interface note, predicts every admission, reclaim and drop pulse,
every selection cycle and queue, every uplink byte, ``tkeep`` and ``tlast``,
every release, the group yellow depths in each cycle, the pacer credit at
each first beat and the depth tables once traffic has drained.

=========================== ====================================================== ==========
test                        stimulus                                               result
=========================== ====================================================== ==========
``unit-qmsch-random``       12 queues, 4 groups, tight thresholds, light load and  pass
                            overload, random ``tready`` and buffer, 10 and 25 Gb/s
``unit-qmsch-random-init``  the same from a random initial state                   pass
``unit-qmsch-hazard``       one queue near empty, so pushes meet pops and releases pass
                            meet decisions (over 800 and 1,900 cases)
``unit-qmsch-drr``          two queues with quanta 1,600 and 3,200 (byte share     pass
                            2.04), a higher level, and lengths that divide the
                            quantum
``unit-qmsch-throughput``   64-byte frames at 25 Gb/s, no frame waits once the     pass
                            credit is not negative
``unit-qmsch-line-rate``    the same, within 0.01 cycles of the pacer's 8.361      pass
                            cycles per frame
``unit-qmsch-tables``       request from the first cycle after reset, read-back,   pass
                            errors, tables of other units
``unit-qmsch-reset``        reset in mid-traffic, then jumbo frames                pass
=========================== ====================================================== ==========

``make unit-qmsch-line-rate`` measures 8.3605 cycles between minimum frames.
At the top level, 64-byte frames from all four ports into one queue leave
8.36 cycles apart at 25 Gb/s and 20.90 at 10 Gb/s, to the two decimals that
``make top-uplink-rate`` prints, against the pacer's 8.361 and 20.902. The
line-rate tests of the buffer, queue manager and scheduler together
(``unit-bufqm-line-rate-*``) run every length from 64 to 130 bytes, a mix and
jumbo frames at 25 Gb/s while all four ports write at line rate, and reach
25.000 Gb/s with no gap in any frame (see the buffer's note).
