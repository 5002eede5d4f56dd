Grant-request mapper (ask_map)
==============================

The mapper turns each allocation ID's service profile, demand and congestion
scale into the requests that the allocation engine grants from. The engine
sweeps the IDs of a port one per cycle with the map frame ``M``, and the
mapper answers every sweep exactly four cycles later, in order. Each sweep
also reads the ID's demand from the tracker, which answers two cycles later.
Two RAMs hold the per-ID state: the profile table, written by firmware, and
the budgets, written back by the engine after each pass. The 32 group scaling
rows, their reciprocals and the scales of the current pass sit in flops in
``ask_map_scale``.

For each swept ID, with ``I = 2^interval_log``, ``pos = (M - phase) mod I``
and the rules of the interface note (Map contents), the answer holds:

================== ==================================================================
field              value
================== ==================================================================
``active``         ``enable`` and not suppressed, from the pass copy of
                   ``tl_map_suppressed[port][terminal]``
``budget``         ``bf``, that is ``fixed`` when ``pos = 0``, else the stored budget
``assured_budget`` ``ba``, that is ``assured`` when ``pos = 0``, else the stored budget
``poll``           ``q``: 1 in status-reporting mode when ``pos = 0`` or the stored
                   pending flag is set, else 0, and always 0 in traffic-monitoring mode
``report_req``     ``active`` and ``q = 1``
``guaranteed``     ``G = q + bf + min(ba, d1)``
``non_assured``    ``N = S(na)``
``best_effort``    ``B = S(min(room, d1 - ga - na))``
``frames_left``    ``I - pos``
``terminal``,      from the profile
``weight``,
``maximum``
================== ==================================================================

Here ``d`` is the tracker's demand, plus ``monitor_step`` in
traffic-monitoring mode when ``pos = 0``. That sum is the probe, so the probe
is served from the fixed and assured budgets first and only its words beyond
them pass through ``S``.

An inactive ID, and an ID whose demand read was not answered, answers with
``poll``, ``guaranteed``, ``non_assured`` and ``best_effort`` at zero but with
both budgets, so the engine writes them back
unchanged and they open and carry over as for an active ID. The engine splits
each guaranteed grant as poll, fixed, assured and returns both remainders in
``budget_write_t``, with ``poll_missed`` set when the grant was smaller than
the poll (``g < q``, so ``q = 1`` and ``g = 0``). The mapper stores that bit
as the ID's pending flag beside the budgets. An inactive ID answers
``q = 0``, so its write-back clears the flag.

Ports
-----

=================================================== ===== =====================================================
port                                                dir   use
=================================================== ===== =====================================================
``dba_map_sweep_valid``, ``dba_map_sweep``          in    one ID per cycle, never in a pass's first two cycles
``dba_map_frame``                                   in    map frame ``M``, only bits 5:0 are used
``map_dba_request_valid``, ``map_dba_request``      out   answer four cycles after the sweep
``dba_map_budget_valid``, ``dba_map_budget``        in    budgets left and ``poll_missed`` for one ID
``map_dem_read_valid``, ``map_dem_read``            out   the sweep itself, in the sweep cycle
``dem_map_demand_valid``, ``dem_map_demand``        in    demand ``d``, two cycles after the read
``qm_map_group_yellow``                             in    sampled in the frame-start cycle
``timer_map_frame_start``                           in    latches the yellow depths
``csr_map_pass_start``                              in    starts the scale computation and copies the
                                                          suppressed bits, ``P``
``tl_map_suppressed``                               in    copied in ``P``
``csr_map_cfg_req``, ``map_csr_cfg_rsp``            both  profile and group scaling tables
=================================================== ===== =====================================================

Request pipeline
----------------

============ ==================================================================
cycle        sweep in cycle ``c``
============ ==================================================================
c            profile and budget RAMs read, demand read issued
c + 1        interval position, budgets opened, poll and probe chosen and the
             group's scale looked up, all from the RAM outputs. Beside them,
             the three demand offsets ``bf - p``, ``bf + ba - p`` and
             ``bf + ba + non_assured - p``, with ``p`` the probe, each formed
             for the opening and the stored budgets and then selected.
             Beside them, ``room_full = maximum - q - bf - ba`` and
             ``room_offset = maximum - q + non_assured - p`` for both budget
             cases, and the product ``non_assured * s`` reduced to two rows,
             all registered
c + 2        ``d`` arrives; the three differences of ``d`` and the offsets and
             the three candidates for ``G``, side by side; the signs then select
             ``G``, the words to be scaled into ``N`` and the best-effort cap.
             Beside them, the registered position picks ``room_full`` and
             ``room_offset``, and the two rows of ``S(non_assured)`` enter the
             two sums that choose the best-effort words ``min(room, cap)``,
             where ``room = room_full - S(non_assured)``
c + 3        ``N`` and ``B``, two products side by side, from flops
c + 4        ``map_dba_request_valid`` and the request, from flops
============ ==================================================================

We never chain the demand subtraction and a multiply, and cycle ``c + 2``
holds no multiplier. Every product is built the same way, as sixteen partial
products reduced to two rows by 3:2 compressors. ``S(non_assured)`` is
formed in ``c + 1`` from the profile's budget and the group's scale, and only
the high halves of its rows and the carry out of their low halves are
registered. Their sum is ``S(non_assured)``, and it enters the room sums of
``c + 2`` as three operands. Each difference of ``d`` is a
single subtraction of a registered offset, because the probe is folded into
the offsets in ``c + 1``. The room assumes that ``d`` covers
``bf + ba + non_assured``. When it does not, the cap is zero and ``B`` is zero
for any room, so the room never waits for ``d``. Because ``S`` is monotonic,
``S(min(room, cap))`` is the product of whichever of the two is smaller. The
two tests on the room are ``room_full > S(non_assured)`` for a room above
zero and ``S(non_assured) + d > room_offset`` for ``room < cap``, because the
budgets cancel in ``room_full`` plus the demand offset. Each is the sign of
one multi-operand sum, and a cap held at 65,536 always picks the room. A
demand of 2^25 or more is above any ``room_offset``, so it enters the second
sum held at 2^25, which keeps that sum at 28 bits. The chosen words are
registered for one product in ``c + 3``, and cycle ``c + 3`` multiplies flop
outputs only. The rows of ``N`` and ``B`` are summed in bytes, each carry
picking one of two sums of the next byte, because with a plain multiply
synthesis built a ripple carry across the product. All three products are 16
by 17 bits.

The budget RAM has one read and one write port. A sweep read and an engine
write can meet in one cycle on different IDs. The engine writes an ID only
after its answer, so the read never needs the write that is still on its way,
and there is no forwarding. The pending flag travels with the budgets, so it
needs none either.

Suppression
-----------

In the pass-start cycle ``P`` the mapper copies the suppressed bits of every
port, and each sweep of the pass looks its terminal up in that copy in
``c + 2``. A row change that is visible in ``P`` counts for the pass, and one
that becomes visible later counts from the next pass start. An outcome that
reaches its terminal row in ``T + 5`` is visible from ``T + 6``, so it
suppresses the terminal from the passes with ``P >= T + 6``. A row clear
counts from the first pass that starts once the cleared row is visible. A
terminal is therefore never split within a map.

Congestion scale
----------------

``ask_map_scale`` keeps, per group, the row (``Lo``, ``Up``), the reciprocal
``K = floor(2^32 / (Up - Lo))`` in 33 bits and the scale ``s`` in 17 bits.
The yellow depths ``Y`` are latched in the frame's first cycle ``F``. The
pass starts in ``P``, which is ``F`` unless a commit replays staged rows
first, and the scales are computed from ``P`` with the rows as the replay
left them. When ``P = F`` the depths go straight from
``qm_map_group_yellow`` into the sample, as before.

============ ==================================================================
cycle        pass start in cycle ``P``
============ ==================================================================
P            per group: ``Up - Y`` and the case (full, zero or between) from
             the depths of ``F``, registered
P + 1        groups 0 to 15 multiplied, ``s = (Up - Y) * K`` bits 31:16
P + 2        groups 16 to 31 multiplied on the same 16 multipliers
P + 3        every scale of the pass is in flops
============ ==================================================================

The first sweep may come in cycle ``P + 2``. It looks its scale up in
``P + 3`` and first multiplies by it in ``P + 4``, so no answer waits. Since
``Up - Y < Up - Lo``, the product stays below 2^32 and its bits 31:16 are the
scale. A group whose case is full or zero skips the product.

The reciprocal is computed by the register block when the row is staged, and
a replayed group scaling write carries it in bits 74:42 of the request data,
above the row in bits 41:0. The unit divides nothing.

============ ==================================================================
cycle        group scaling command taken in cycle ``T``
============ ==================================================================
T            row and ``K`` registered, checked and the read row selected
T + 1        ack, with ``error`` for a refused row or a bad index; a written
             row and its ``K`` are stored at the end of this cycle
============ ==================================================================

A row with ``Up > 0`` and ``Up <= Lo`` is refused and changes nothing. A row
with ``Up = 0`` is stored with ``K = 0`` whatever the request carries.

The row and its ``K`` become visible in the cycle after the ack, so a row
acknowledged before ``P`` is sampled in ``P`` and one acknowledged in ``P``
is not. An ack in ``P`` or ``P + 1`` would otherwise change ``K`` between the
sample and its multiply round, so the write is held back until the end of
``P + 2`` and the row counts from the next pass. The unit takes no new
command while a write is held back. Group scaling rows are staged, so in the
design each one is acknowledged in its replay slot, at ``W_k + 2``, before
``P``, and the hold never acts. The unit test still drives acks at the pass
start to cover it.

Tables
------

The profile table (number 6) is indexed ``512 * port + alloc`` and lives in a
one-port RAM at row ``port * ALLOCS_PER_PORT + alloc``. The sweep owns that port
in every cycle it reads, so a table command waits for a cycle with no sweep.
The engine sweeps one port's IDs at a time, in ``ALLOCS_PER_PORT``
consecutive cycles with other steps of the pass between the ports, so a
command waits at most about ``ALLOCS_PER_PORT`` cycles (512 at full size),
and ``STATUS.table_busy`` stays set for that long. A read is acknowledged one
cycle after its RAM access with the row in bits 122:0. A write changes only
the profile. The stored budgets are kept, so a new ``fixed`` or ``assured``
value opens at the start of the ID's next interval.

The group scaling table (number 7) is served by ``ask_map_scale`` whether or
not a sweep runs, with the timing above.

The request is ignored in the cycle of the ack and the one after, while the
register block drops it. An index at or above ``512 * NUM_PORTS``, or with an
allocation index at or above ``ALLOCS_PER_PORT``, and a group scaling index at
or above 32 are acknowledged with ``error`` and change nothing.

RAMs and flops
--------------

=========== ======================= ===== ============== =========================================
RAM         rows                    width wrapper        macros, full size and layout size
=========== ======================= ===== ============== =========================================
profile     ``NUM_PORTS * ALLOCS``  123   ``ask_ram_1p`` 8 and 1 ``fakeram7_256x256``
budgets     ``NUM_PORTS * ALLOCS``  45    ``ask_ram_2p`` 16 and 2 ``fakeregfile_128x64``
=========== ======================= ===== ============== =========================================

The scaling unit holds 32 rows of 42 bits, 32 reciprocals of 33 bits, 32
scales of 17 bits, the frame-start depths of 21 bits and the pass-start
sample of 23 bits per group, about 4,400 flops at both sizes, and 16
multipliers of 21 by 33 bits. The pass copy of the suppressed bits takes 512
flops in the full build and 128 in the layout build. The divider that fed the
reciprocals now sits in the register block.

With the product in ``c + 2``, ``make synth`` of the whole block gave the
best-effort choice 422 ps in the full build and 191 ps in the layout build,
and ``c + 3`` 475 ps and 530 ps. On the current tree the choice has 603 ps
in the full build and more than 719 ps in the layout build, and the mapper's
latest path is the scaling unit's multiply, with 336 ps and 343 ps.

Reset
-----

Every flop of the control path is reset. Scales reset to 65,536 and rows and
reciprocals to zero, which is scaling off. The suppression copy resets to zero
and takes the rows at the first pass start. After reset a walk writes zero to
every profile and budget row, one row per cycle, and ``init_done`` stays low
until the last row is written. The walk yields the profile RAM to the sweep,
so it takes ``NUM_PORTS * ALLOCS_PER_PORT`` cycles plus one per sweep in that
time, at most about 4,200 cycles at full size. A sweep that arrives before the
walk has finished is answered on time with an all-zero request, and engine
budget writes are dropped until then. The register block holds table commands
until ``init_done``.

Special cases
-------------

- ``interval_log`` is three bits wide, but the phase and ``frames_left`` cover
  at most 64 frames. We serve an ``interval_log`` of 7 as 6, an interval of
  64 frames.
- A sweep for a port at or above ``NUM_PORTS`` or an index at or above
  ``ALLOCS_PER_PORT`` is answered with an all-zero request.
- A demand above ``bf + ba + non_assured`` by 65,536 or more caps the best
  effort at the room, which is at most ``maximum``, so the cap is held at
  65,536 words.

Verification
------------

The bound checker asserts the four-cycle answer, one demand read per sweep
answered two cycles later, no sweep in the first two cycles of a pass, the
request invariants (zero requests when inactive, ``G`` between ``q + bf`` and
``q + bf + ba``, ``report_req`` with a one-word poll, ``frames_left`` within 1
to 64, best effort within ``maximum``), scales within 0 to 65,536, that no
table access takes the profile RAM in a sweep cycle, that the engine never
writes the budget it is reading, the table handshake, a ``poll_missed``
write-back only for an ID answered with a poll, and for the scaling rows the
stored ``K`` equal to ``floor(2^32 / (Up - Lo))`` and no store in ``P`` or
``P + 1``. Cover points
count scales strictly between 0 and 65,536, writes held back at pass start,
and answers with both non-assured and best-effort words.

=============================== ===================================================================
test                            what it covers
=============================== ===================================================================
``unit-mapdem-map``             160 IDs on four ports with every interval log and mode, random
                                phases, 140 map frames of sweeps with the demand driven by the
                                testbench on and around every budget edge and at the top, yellow
                                depths moving below, between and above the thresholds, scaling
                                rows with ``Up = 0``, spans of 1, 2 and up to 2^21 - 1, refused
                                rows, rows acknowledged in a pass's first two cycles, clipped
                                guaranteed grants split into both budgets and carried over,
                                polls missed by the engine and asked for again until served or
                                the ID drops out, monitoring probes inside and beyond the
                                budgets in scaled groups, suppression changes that fall inside
                                a sweep, profile writes and reads that wait behind the sweep,
                                table errors, a reset in mid-sweep and sweeps in the first
                                cycles after it. Before the random frames, ten IDs on one
                                terminal of ports 1 and 2 are swept in five passes while the
                                port 1 row is set and cleared mid-sweep, in the pass-start cycle
                                and one cycle after it
``unit-mapdem-map-random``      the same from a random initial state
``unit-mapdem-map-pass-delay``  the same with the pass started 37 cycles after the frame start,
                                the depths taken in the frame's first cycle and the rows as
                                acknowledged before the pass start
=============================== ===================================================================

The testbench's model forms each request, the scales and the budget split from
the interface note alone, with the suppressed rows as they were driven in the
pass-start cycle. The run fails unless polls, pending polls, monitoring probes
beyond the budgets at scales of 0 and between, clipped grants, assured words
carried over, scaled non-assured words, best effort held to the maximum,
scaling off, zero and between scales, held back rows, refused rows, a span of
1, depths between the thresholds at a span of 2 and at spans of 2^20 or more,
and random sweeps whose row changed after their pass start all occur.
