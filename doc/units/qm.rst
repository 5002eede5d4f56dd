Queue manager (ask_qm)
======================

The queue manager decides for every frame that leaves the policer whether it
enters its uplink queue, keeps the frames of each of the 256 queues in
decision order, and hands the oldest frame of a queue to the scheduler on
request. It is split into ``ask_qm_adm`` (admission, depths and the admission
tables) and ``ask_qm_list`` (frame lists and descriptors).

A frame reaches the unit twice. The classifier descriptor arrives in
``D = S + 2`` and the policer color in ``S + 10``. The decision is taken at
``A = S + 12``. An admitted frame pulses ``qm_sch_admit_valid`` in ``A`` and
joins its queue's list. Every other frame is returned to the buffer with one
``qm_buf_reclaim_valid`` pulse in ``A + 1``.

Ports
-----

=============================================== ===== =====================================================
port                                            dir   use
=============================================== ===== =====================================================
``cls_qm_desc_valid``, ``cls_qm_desc``          in    every frame in ``D``, at most one in four cycles
``pol_qm_result_valid``, ``pol_qm_result``      in    color and drop in ``D + 8`` for frames without ``drop``
``csr_qm_reserve_cells``                        in    cells held back from admission
``qm_sch_admit_valid``, ``qm_sch_admit``        out   queue and length of an admitted frame in ``A``
``qm_buf_reclaim_valid``, ``qm_buf_reclaim``    out   first cell and cell count of a dropped frame in ``A + 1``
``qm_csr_red_drop``, ``qm_csr_admit_drop``      out   one pulse in ``A + 1`` per red drop or refusal
``sch_qm_pop_valid``, ``sch_qm_pop_queue``      in    pop request in ``P``
``qm_sch_pop_valid``, ``qm_sch_pop_desc``       out   oldest frame of the queue in ``P + 1``
``sch_qm_release_valid``, ``sch_qm_release``    in    frame whose first beat left in ``U``, pulsed in ``U + 1``
``qm_map_group_yellow``                         out   yellow bytes of each group, from flops
``csr_qm_cfg_req``, ``qm_csr_cfg_rsp``          both  tables 3, 4, 9 and 10, and ``init_done``
=============================================== ===== =====================================================

Frames dropped by the classifier are reclaimed but counted there, not here.

Admission pipeline
------------------

Descriptors wait in a four-entry FIFO, which holds at most three frames
because frames come at least four cycles apart and a frame stays ten cycles.

============ =======================================================================
cycle        work
============ =======================================================================
``A - 10``   descriptor in, queue admission row read
``A - 9``    descriptor and row pushed into the FIFO
``A - 2``    policer result in, group depths and group row of the frame selected,
             free cells taken from the cell total, queue depth row read
``A - 1``    queue, group, dynamic-limit and cell checks, decision registered
``A``        admit pulse, list push, depths and cell total raised
``A + 1``    reclaim and counter pulses for a dropped frame
============ =======================================================================

Yellow and re-marked red frames are checked as yellow. The dynamic limit
``free * 2^alpha / 16`` with ``free = 128 * avail`` is formed as
``avail << (alpha + 3)``, so no multiplier is needed. All checks compare
``depth + L`` with the threshold in 23 bits.

Depth accounting
~~~~~~~~~~~~~~~~

The group depths and the cell total are flops. A release lowers them at the
end of its pulse cycle ``U + 1`` and an admission raises them at the end of
``A``. The snapshot taken in ``A - 2`` therefore holds every release with
``U <= A - 4`` and every earlier admission, and no later release.

The queue depths sit in a 1R1W RAM that is read in ``A - 2`` and written in
``A``. A release reads its queue's row and writes it back one cycle later. It
is kept off the read port in ``A - 2`` and ``A - 1`` (it waits in a holding
register for at most two cycles), so no row is written in ``A - 1`` and the
row read in ``A - 2`` is still current when the admission writes it. A read
returns the old row when the same row is written in its cycle, so the last
write is forwarded to the next cycle. With this schedule a release reaches
the decision's read exactly when ``U <= A - 4``.

Releases treat color red as yellow, since a re-marked red frame was admitted
as yellow.

Frame lists
-----------

Each queue has a head and a tail first cell and a non-empty bit in flops.
Descriptors and next pointers are stored in two one-port RAMs indexed by the
frame's first cell, so no descriptor allocator is needed.

============ =======================================================================
cycle        pop of queue ``q``
============ =======================================================================
``P``        descriptor and link RAMs read at the head cell of ``q``; if head equals
             tail the list empties now
``P + 1``    descriptor out; the head moves to the link unless the list emptied
============ =======================================================================

A push in ``A`` writes the descriptor and, for a non-empty list, the link of
the old tail. A pop read owns the RAM ports, so a push that meets one writes
a cycle later. A pop and a push on the same queue in the same cycle act as pop
first. A push that lands on a list emptied by a pop in ``P`` or ``P + 1``
starts a new list, and the pop then leaves the head alone. Pops are at least
four cycles apart, so a push is held back only when it meets a pop, and its
link write lands before the next pop reads it.

The RAM address in ``P`` comes from the scheduler's selection through the
256-way head lookup. This is the longest path of the pop. It was moved into
``P`` to bring the descriptor back a cycle earlier, so that the uplink's first
row can be read sooner after a selection.

The re-marked red state travels as color red in the descriptor and in the
egress descriptor, so the scheduler sets DEI for it.

Memories
--------

=================== ================ ====== ============ =============================================
memory              rows             bits   wrapper      macros in synthesis (full size)
=================== ================ ====== ============ =============================================
queue admission     256              50     one-port     2 of ``fakeram7_256x32``
queue depth         256              56     1R1W         2 of ``fakeregfile_128x64``
frame descriptors   ``NUM_CELLS``    36     one-port     4 of ``fakeram7_2048x39`` (8 of 256x32 at 1,024 cells)
frame links         ``NUM_CELLS``    13     one-port     4 of ``fakeram7_2048x39`` (4 of 256x32 at 1,024 cells)
=================== ================ ====== ============ =============================================

The list heads and tails (2 x 256 x 13 bits), the group rows (32 x 42 bits)
and the group depths (2 x 32 x 21 bits) are flops, each array below 4,096
bits.

Tables
------

Table 3 (queue admission) is a RAM access in a cycle without a descriptor.
Table 4 (group admission) is a flop access. Tables 9 and 10 are read-only. A
queue depth read uses a cycle in which neither a decision nor a release reads
the depth RAM, and returns the row with the last write forwarded. A group
depth row has zero cells. An index at or above 256 (queues) or 32 (groups),
and a write to table 9 or 10, are acknowledged with ``error``. The unit
acknowledges once and takes a new request from the cycle after the
acknowledgement, when the register block has dropped the old one.

Reset
-----

Every flop of the unit is reset. After reset a walk writes zero into the 256
rows of the queue admission and queue depth RAMs, one row a cycle, and
``init_done`` stays low for those 256 cycles. The group rows and depths are
reset flops. The descriptor and link RAMs are not cleared, because a row is
always written before it is read.

Not built
---------

Nothing of the unit's contract is left out. The frame lists keep no count of
frames per queue, so the depth table gives bytes and cells only.

Tests
-----

The unit is tested together with ``ask_sch`` in ``dv/unit/qmsch`` (see the
scheduler section).
