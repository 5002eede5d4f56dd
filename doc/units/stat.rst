Statistics (ask_stat)
=====================

The statistics unit keeps six 64-bit counters per VID (bytes and frames in
green, yellow and red), two per aggregate (red bytes and red frames) and two
per allocation ID (granted words and frames with a grant). Every counter is a
read-modify-write on a RAM row. Software reaches a row through the register
block, which sends one command at a time to copy the row into the snapshot
registers and, on request, to clear it in the same operation.

The unit taps three streams that already exist at the top level. The
classifier's descriptor gives the VID, the length and the drop flag of every
slot, the policer's result eight cycles later gives the final color, the
aggregate index and ``agg_red``, and the timelines' charge streams give the
grants of each selected map. Admission is not consulted, because a frame is
counted in the color it leaves the policer with whether or not it is admitted.

Ports
-----

============================================== === =============================================================
port                                           dir use
============================================== === =============================================================
``cls_stat_desc_valid``, ``cls_stat_desc``     in  classifier descriptor, in ``S + 2``
``pol_stat_result_valid``, ``pol_stat_result`` in  color and aggregate of a frame with a valid row, in ``A - 2``
``tl_stat_charge_valid``, ``tl_stat_charge``   in  charge stream of every port
``csr_stat_cmd_valid``, ``csr_stat_cmd``       in  one pulse per command, in ``W + 1``
``stat_csr_done``                              out one pulse when the command has its snapshot
``stat_csr_data``                              out the twelve snapshot words, from flops
``stat_csr_init_done``                         out every counter RAM cleared after reset
============================================== === =============================================================

The register block checks the row range, the table number and the busy rule,
holds ``STAT_INDEX`` and ``STATUS.stat_busy``, and reads ``STAT_DATA0`` to
``STAT_DATA11`` straight from ``stat_csr_data``. Its busy flag is set by the
command write and cleared by ``stat_csr_done``, and the data flops load at
that same edge, so a read that sees ``stat_busy`` low also sees the new
snapshot. ``stat_csr_init_done`` is part of ``STATUS.init_done``, so table
commands wait for the counters as well and no VLAN row can be valid before
they are cleared.

Frame intake
------------

Descriptors arrive at most one per four cycles and the color follows eight
cycles later, so a two-entry ring holds the VID and length of each frame with
a valid row until its color arrives. Frames with an invalid row never get a
color and are not pushed. The color pops the ring in ``A - 2`` and the update
is registered for ``A - 1``. The policer reports red for both red actions and
sets its drop flag only when the frame is dropped, so a red frame without the
flag is counted as yellow. The aggregate index and ``agg_red`` are registered
beside the update, and a frame with ``agg_red`` set is passed to the
per-aggregate counters in the same cycle.

Counter bank
------------

The per-VLAN and per-aggregate counters are two instances of one counter
bank (``ask_stat_bank``). The bank holds one or more one-port RAMs with two
entries to a row, the clear walk, the update and command pipelines, the RAM
slots and the merge of a command with the update of its window. An update
names one RAM and an entry, and a command reads its entry in every RAM.

============ =========== =================== ===========================
instance     ``ENTRIES`` ``INDEX_W``         ``RAMS``
============ =========== =================== ===========================
``u_vlan``   4,096       12 (the VID)        3, one per color
``u_agg``    128 * ports 9 (``agg``)         1
============ =========== =================== ===========================

The RAM of an update is its color for ``u_vlan`` and always 0 for ``u_agg``,
and a command's snapshot has one pair per RAM.

Per-VLAN counters
-----------------

Each color has its own one-port RAM of 2,048 rows of 256 bits. A row holds two
VIDs, the even one in bits 127:0, and each VID has its bytes counter in the
low 64 bits and its frames counter in the high 64 bits. Putting two VIDs in a
row fills the 256-bit macros exactly and halves the macro count against one
VID per row.

Every admission cycle ``A`` is a multiple of four, because the frame slot ``S``
is, so we give each access a fixed slot in every four-cycle window and no two
ever meet on a RAM. A free-running phase counter, zero in cycle 0, names the
slots:

======== ============ ===================================================
phase    cycle        access
======== ============ ===================================================
3        ``A - 1``    update reads its row in the RAM of its color
0        ``A``        command reads its row in all three RAMs
1        ``A + 1``    command writes the row back with its VID zeroed
2        ``A + 2``    update writes its row
======== ============ ===================================================

The update takes four cycles: the read, the RAM output of its color with the
VID's half picked and the split add started, the select of each high half by
its carry (bytes plus ``L``, frames plus one), and the write. The next update reads in ``A + 3``, after the write, so a
line-rate stream on one VID needs no forwarding.

A command that meets the update of its own window is the only hazard. The
update read its row before the command and writes it after the clear, so in
``A + 1`` the update stage merges the command, with both comparisons made in
``A``:

- the snapshot takes the update's new pair instead of the RAM output when both
  name the same VID and color, so an update with ``A`` equal to the command's
  read cycle is in the snapshot;
- with ``clear``, the update's row is written with the command's VID zeroed.
  This covers the command's own VID (the update is already in the snapshot)
  and the other VID of the same row, whose clear the update would otherwise
  overwrite with the value it read.

A command reaches the unit in ``W + 1`` and reads in the first phase-0 cycle
``R`` from then on, so ``R`` lies in ``W + 1`` to ``W + 4``. The snapshot holds
every update with ``A <= R``, which for multiples of four is the same set as
``A <= W + 4``. The snapshot is complete in ``R + 1``, and ``stat_busy`` falls
at that edge.

Per-aggregate counters
----------------------

A frame that its aggregate turned red (``agg_red``) adds ``L`` to the red
bytes and one to the red frames of aggregate ``agg``. The per-VLAN update of
the same frame still counts its final color as above. The bank instance
``u_agg`` has a single RAM: a one-port RAM of ``64 * NUM_PORTS`` rows of 256 bits, two aggregates to a row (the even one
in bits 127:0), bytes in the low 64 bits and frames in the high 64 bits. At
the full size this fills one 256x256 macro.

It uses the same four slots in the same phases (update read in ``A - 1``,
command read in ``A``, clear in ``A + 1``, update write in ``A + 2``) and the
same merge of a command with the update of its own window. Its phase counter
is its own, and the checker asserts that it equals the VLAN one. A
table 2 command therefore holds every ``agg_red`` frame with ``A <= W + 4``,
a clear removes them, and the command is done by ``W + 5``, as for a VID.

The unit takes the row index from ``STAT_INDEX`` bits 8:0 without a range
check, because the register block refuses a row at or above
``128 * NUM_PORTS`` and table 3.

Per-ID counters
---------------

Each port has its own bank, so all ports can charge in the same cycle. A bank
is a two-port RAM of ``ALLOCS_PER_PORT`` rows of 128 bits, words in the low
half and frames in the high half. A charge with ``words > 0`` is a
read-modify-write in which the add is split at bit 32, so that no stage holds
more than one 32-bit carry chain:

============ ===================================================================
cycle        charge or command op issued in cycle ``c``
============ ===================================================================
c            row read
c + 1        RAM output, replaced by the op now in ``c + 3`` or by the write
             of ``c`` when either is for the same row; registered
c + 2        low halves of both counters added (zero instead of the row for a
             clear), from the op one ahead when it has the same row
c + 3        high halves plus the carries, from the write of ``c + 2`` when the
             op one ahead has the same row; row written; a command's snapshot
             and ``stat_csr_done``
============ ===================================================================

The choice of low base is registered once per 16-bit lane in ``c + 1``, so the
adder in ``c + 2`` starts from flops with a small fan-out.

The charge stream can hold the read port in every cycle for a whole map, so a
command cannot be given a fixed slot. It issues as an op in the first cycle in
which its port has no charge of another ID to issue. A charge of its own ID
issues the command at once and rides with it instead of going to the RAM. The
op adds that charge after taking its snapshot, or writes it alone when it
clears. The snapshot therefore holds exactly the charges in cycles up to
``W``, whatever the wait, and a clear never loses a charge. A stream is at
most 512 records long, so a command is done by ``W + 516``.

The forwarding covers charges of one ID in consecutive cycles, which the
timeline never produces (one charge per ID per map), so the bank has no spacing
rule for its callers to keep.

Clear after reset
-----------------

The VLAN RAMs, the aggregate RAM and the banks are cleared by walks that
write one row per cycle from cycle 0: 2,048 cycles for the VLAN RAMs,
``64 * NUM_PORTS`` for the aggregate RAM and ``ALLOCS_PER_PORT`` for the
banks. ``stat_csr_init_done`` waits for all of them. Updates and charges are
ignored during the walk, and a command that arrives waits for it. None can be
lost, because frames are dropped as not a member or as invalid VLAN and maps
are empty until table commands run, and those wait for ``init_done`` too.

RAMs
----

=============== ======= =========== ===== ====== =============================
RAM             wrapper rows x bits count build  macros
=============== ======= =========== ===== ====== =============================
VLAN, per color 1p      2,048 x 256 3     both   8 ``fakeram7_256x256`` each
aggregate       1p      256 x 256   1     full   1 ``fakeram7_256x256``
aggregate       1p      64 x 256    1     layout 1 ``fakeram7_256x256``
grant, per port 2p      512 x 128   4     full   8 ``fakeregfile_128x64`` each
grant, per port 2p      256 x 128   1     layout 4 ``fakeregfile_128x64``
=============== ======= =========== ===== ====== =============================

The full build uses 25 256x256 macros and 32 register-file macros, and the
layout build 25 and 4. The VLAN RAMs do not shrink at the layout size,
because the VLAN table has 4,096 VIDs at both sizes. At the layout size the
aggregate RAM uses a quarter of its macro, which is still smaller than 16,384
bits of flops.

Timing
------

Both frame tables use the split add of the counter bank. In ``A``, as the row
leaves the RAM, the low halves are added with their carry and the high halves
are incremented, and both high candidates are registered, so stage ``A + 1``
only selects each high half by its carry. The grant adds are split over two
stages as above. We synthesized ``ask_stat`` on
its own with the block's constraints (``syn/ask_top.sdc``) at the full size:

================================== ==========
figure                             value
================================== ==========
cells                              19,084
registers                          3,309
area (macros included)             77,556
``fakeram7_256x256``               24
``fakeregfile_128x64``             32
worst setup slack                  +134 ps
slack by the layout estimate       +358 ps
================================== ==========

The worst path was the VLAN update's bytes add into the written row, when the
VLAN counters still added the whole 64 bits in ``A + 1``. The grant banks keep
more than 900 ps. These figures were measured before the per-aggregate
counters were added. The port budgets of the constraints stand
in for the neighbouring units here, so the figures of the whole block come
from ``make synth``.

The aggregate add first had the VLAN add's structure. In ``make synth`` it
became the slowest path of the whole block, at +63 ps in the layout build and
+315 ps in the full build, because synthesis built the 64-bit add from the
registered half as one ripple into the snapshot and the written row. The
aggregate counters were therefore given the split add. After that change no
``u_stat`` path was among the worst of either build in ``make synth``: the
worst had +807 ps or more in the full build and +738 ps in the layout build.
The shared bank now gives the VLAN counters the same split add. In
``make synth`` on the tree of the README the worst ``u_stat`` path has
+742 ps in the full build and +701 ps in the layout build, both the VLAN
bytes sum from the RAM output into the low half's add.

The unit's layout at the layout size (``make pnr-stat``, part of ``make pnr``)
met every criterion with the shared bank and the extra macro: 24,376 cells
after layout, 73,903 um2 with the macros, worst setup slack +1,253.6 ps at WC
(the command input to a grant bank's op register, on its port budget) and
worst hold slack +34.4 ps at BC, and ``make equiv-stat`` proved the routed
netlist equal to the RTL. With the separate aggregate block, before the bank
was shared, it had +321.3 ps at WC, from the same input to a grant counter
RAM.

Verification
------------

The unit testbench (``dv/unit/stat``) drives ``ask_stat`` alone with a model
written from the interface note. It applies frames at ``A`` and charges at
their cycle, takes a VLAN or aggregate snapshot after every frame with
``A <= W + 4`` and a per-ID snapshot after every charge up to ``W``, compares
all twelve data words of every command, checks the busy bounds, and reads back
every touched row at the end.

============================== ===============================================================
test                           stimulus
============================== ===============================================================
``unit-stat-line-rate``        one VID at line rate, every color in turn, with back-to-back
                               reads and clears of that VID at every offset
``unit-stat-random``           nine VIDs including both halves of three RAM rows, six
                               aggregates on three RAM rows (30% ``agg_red``), all four
                               ports charging six IDs, repeats in consecutive cycles, random
                               commands on all three tables, every aggregate read at the end
``unit-stat-grant``            charge streams on all ports, commands at every offset of their
                               own ID's charges, and a 512-record stream with the command's
                               ID charged while it waits
``unit-stat-reset``            reset in mid-traffic, a clear in cycle 0 that waits for the
                               walk, then traffic again, aggregates included
``unit-stat-carry``            counters carried past 2^32: maximum frames on one VID at line
                               rate for 1.9 million cycles, and the maximum charge on one
                               ID per port in streams of 2, 3, 5 and 512, with reads racing
``unit-stat-random-init``      the random test from a random initial state
``unit-stat-layout``           the random test at the layout size (one port, 256 IDs)
``unit-stat-agg-line-rate``    a frame every four cycles, 75% with ``agg_red``, half on the
                               six aggregates of the random test and half anywhere, random
                               commands on both frame tables, every aggregate read at the end
``unit-stat-agg-race``         a line-rate stream on both aggregates of one RAM row with
                               clears of either at every offset, failing unless some clear
                               meets a frame at ``A = W + 4`` and some at ``A = W + 5``
``unit-stat-agg-carry``        red bytes of one aggregate carried past 2^32 by 9,600-byte
                               frames at line rate for 1.9 million cycles, reads racing
``unit-stat-agg-random-init``  the aggregate line-rate test from a random initial state
``unit-stat-agg-layout``       the aggregate race at the layout size (128 aggregates)
============================== ===============================================================

Every frame carries an aggregate index, and frames without ``agg_red`` are
read back too, so a count that ignored ``agg_red`` would show. The model
makes a frame with ``agg_red`` red, as the note's rules do. At the top
level the per-aggregate rows are read and cleared against the model by
``top-agg-colors``, read under traffic by ``top-agg-line-rate`` and
``top-agg-line-rate-many``, and compared at the end of ``top-agg-random``
(see the verification note).

With the shared counter bank, every test above, ``unit-stat-agg-rows``,
``top-stats-vlan``, ``top-stats-race``, ``top-agg-colors`` and
``top-agg-line-rate`` pass with the same check counts as before the change.

The checkers (``ask_stat_check`` and ``ask_stat_grant_check``) assert the ring
bounds, the update phase, that every update and every issued op writes its row
three cycles later, that every counted charge is issued or held, the command
protocol and the busy bounds. For table 2 they also assert the row range of
commands and of ``agg_red`` results, the aggregate RAM's update slots, the
four-cycle bound and that only the command's own table answers it. Their cover
points include a command meeting an update of the same VID in each color, a
clear meeting the other VID of its row, a command arriving in each phase, a
held charge, a blocked command, both forwarding paths, all four ports charging
together, and an aggregate command or clear meeting an update of its own
aggregate or of the other aggregate of its row.
