VLAN classifier (ask_cls)
=========================

The classifier gives every frame a fixed lookup cycle and reads its VLAN row.
Each port owns one frame slot every 16 cycles, in the cycles with
``now mod 16 = 4p``, so the four slots are spread one every four cycles and
no arbitration is needed. A frame that reaches the decision path is at least
16 words long, so a port never has a second descriptor waiting when the next
one arrives.

An ingress descriptor pulses in cycle ``E + 3``. It is held in the port's
register until the first slot cycle at or after ``E + 4``, which is the slot
``S`` of the interface note. In ``S`` the held VID addresses the VLAN table,
and in ``S + 2`` the decision leaves toward the queue manager and the
policer.

Ports
-----

=============================================== ===== =====================================================
port                                            dir   use
=============================================== ===== =====================================================
``timer_cls_now``                               in    cycle count, bits 3:0 give the slot
``ing_cls_desc_valid``, ``ing_cls_desc``        in    one pulse per frame and port in ``E + 3``
``cls_qm_desc_valid``, ``cls_qm_desc``          out   every frame in ``S + 2``, with ``drop`` for a bad row
``cls_pol_op_valid``, ``cls_pol_op``            out   frames with a valid row in ``S + 2``
``cls_csr_vlan_invalid``                        out   one pulse per dropped frame in ``S + 2``
``csr_cls_cfg_req``, ``cls_csr_cfg_rsp``        both  table 1 (VLAN), and ``init_done``
=============================================== ===== =====================================================

Pipeline
--------

========== ===================================================================
cycle      work
========== ===================================================================
``E + 3``  descriptor registered in the port's hold
``S``      VID of the slot's port drives the RAM address
``S + 1``  row out of the RAM, decision formed and registered
``S + 2``  ``cls_qm_desc``, ``cls_pol_op`` and ``cls_csr_vlan_invalid`` valid
========== ===================================================================

The descriptor sent to the queue manager takes queue, group, traffic class
and both re-mark bits from the row, and VID, port, tag format, length, first
cell and cell count from the ingress descriptor. A dropped frame carries zero
in the row fields. The policer op carries the row's policer, the length and
the frame's DEI. It also carries the row's ``aggregate`` bit (bit 31) and the
frame's aggregate index ``agg = 128 * port + terminal``, built from the port and
terminal of the ingress descriptor. The index is sent whether or not the bit is
set, and the policer decides whether the aggregate is taken. Since ``S`` is 0
mod 4, the op always lands on the policer's frame phase (2 mod 4).

VLAN table
----------

======== ====== ======= ================ ======================================
rows     width  wrapper macro            content
======== ====== ======= ================ ======================================
4,096    32     1p      fakeram7_2048x39 ``vlan_row_t``, one row per VID
======== ====== ======= ================ ======================================

The wrapper builds the table from two of these macros, one for each half of
the VIDs. Bit 31 (``aggregate``) fits in the 39-bit macro word, so the table
needs no further macro for it.

The RAM is one-port, so lookups and table commands take turns by cycle. Every
slot cycle (``now mod 4 = 0``) is kept for lookups, whatever the number of
ports, and table commands use the other three cycles of each four.

A request that appears in ``W + 1`` is served in the first cycle
``X >= W + 2`` with ``now mod 4 != 0``. A write lands in ``X`` and is seen by
every lookup from the next slot cycle on, which gives the interface rule that
a lookup at ``S >= W + 3`` sees the new row. A read returns the row in
``rdata`` bits 31:0. The acknowledge is raised in ``X + 2``. An index at or
above 4,096 is answered with ``error`` and touches nothing.

A write whose policer field is at or above the ``NUM_POLICERS`` parameter is
refused the same way, whether or not the row is valid. The policer decodes
only the low bits of its index, so such a row would otherwise reach policer
``policer mod NUM_POLICERS``. The register block already answers such a
``TBL_CMD`` with SLVERR and sends no request, so the unit's own refusal only
matters for requests from elsewhere.

Reset and errors
----------------

After reset a walk writes zero to all 4,096 rows, one per cycle, and
``init_done`` rises in the cycle after the last write. While the walk runs the
RAM belongs to it, and every frame whose slot falls in that time is dropped as
an invalid VLAN without a read. The descriptor holds and the output valids
are reset, and nothing in the data path relies on initial values.

Assertions
----------

``ask_cls_check`` checks that a port never receives a descriptor while one is
waiting, outside its own slot cycle, that each lookup leaves exactly two
cycles later on phase 2, that an op is sent only with an undropped descriptor,
that the invalid-VLAN pulse matches the drop flag, that table accesses never
use a slot cycle, that every table request is acknowledged once, within
eight cycles, while the request is held, and that a refused write never
reaches the RAM and is answered with ``error``. A cover point counts refused
policer fields.

Verification
------------

The unit testbench (``dv/unit/cls``) drives descriptors on all four ports
from random terminals and random table reads and writes, and checks every
decision, op and table response against a model of the row visibility rule. A
quarter of the writes name a policer inside the build and a quarter name the
last policer or the first one past it. Every written row has a random bit 31,
and the bench checks each op's ``aggregate`` bit against the row and its
``agg`` against ``128 * port + terminal``. A run fails when it checks no op
with the bit clear or none with it set.

========================= ======================================== ======== =============
test                      build                                    checks   ops, bit 0/1
========================= ======================================== ======== =============
``unit-cls``              ``NUM_POLICERS`` 4,096                   66,720   8,639 / 8,753
``unit-cls-random-init``  the same from a random initial state     66,720   8,639 / 8,753
``unit-cls-layout``       ``NUM_POLICERS`` 512, the layout size    66,720   8,484 / 8,999
========================= ======================================== ======== =============

All three pass. At the layout size 8,435 writes are refused, 1,854 of them
naming policer 512 exactly. The bench runs four ports only, so the layout
build's single port is covered by the same index rule at port 0.
