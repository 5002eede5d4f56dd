Demand tracker (ask_dem)
========================

The demand tracker keeps, for every allocation ID, the last queue report and
the words granted since it was sent. A read during frame ``N`` returns
``max(0, R - S)``, where ``R`` is the last report presented before frame ``N``,
``t`` the frame it was sent in, and ``S`` the words of the ID in the selected
maps of frames ``t + 1`` to ``N + 1``. Each port has its own bank, so the
port's report and charge can both be taken in every cycle. Reads come from
the mapper, one per cycle for any port, and are answered exactly two cycles
later.

We never add up charges per report. Every charge is added to a running total
``C`` of the ID, modulo 2^32. When a report arrives we store with it the base
``B``, the total of the charges for frames up to its send frame. A read then
needs one subtraction, ``S = C - B``, with ``C`` taken without any charge for
frame ``N + 2``.

Bank contents
-------------

Per ID, each bank keeps:

- the charge history: ``C``, the map frame ``L`` of the newest charge, and the
  words of the charges for frames ``L``, ``L - 1``, ``L - 2`` and ``L - 3``
  (zero where the ID had no grant);
- two report slots, each ``R``, ``B`` and the report's frame tag. One holds
  the latest report and the other the one before;
- five flag bits in flops: profile enable and mode, which slot is the latest,
  whether the latest report arrived in the current frame, and whether the
  newest charge is for frame ``N + 2``.

A read in frame ``N`` uses the latest slot, or the other slot when the latest
report arrived in frame ``N``. It uses ``C``, or ``C`` less the newest charge
when that charge is for ``N + 2``. The last two flags are cleared together at
frame start, so both choices need no frame compare.

Events
------

A report pulse belongs to the frame of the framer word, one cycle earlier, so a
pulse in the first cycle of a frame belongs to the frame before. Its send
frame ``t`` is the latest frame not after that arrival frame with
``t mod 4 = frame_tag``. A report for an ID whose profile is disabled, or for
an index at or above ``ALLOCS_PER_PORT``, is dropped and
``dem_csr_report_ignored`` pulses for the port in the next cycle.

An accepted report goes into the older slot and makes it the latest, unless
the latest report arrived in the same frame, in which case it overwrites that
slot. Either way the slot that reads use during the arrival frame is never
written. The base is ``B = C - (charges for frames after t)``, taken from the
history. Reports trail by at most one frame, so the charges after ``t`` are
for frames ``t + 1`` to ``t + 3`` and always lie in the history. A charge that
is still on its way to the history is for a frame after ``t`` and leaves
``B`` unchanged whether it is seen or not.

A charge for map frame ``f`` arrives in frame ``f - 2``, which fixes ``f`` from
its tag. The history shifts by ``f - L``, the charge goes into the newest
entry, and ``C`` grows by its words. The report word of a grant is counted
like any other word.

Tracker enable and mode are copied from every profile write seen on the
configuration bus, from the first cycle the request is valid. The mapper
acknowledges those writes. The tracker does not.

Pipelines
---------

============ ==================================================================
cycle        report on port ``p``, pulse in cycle ``c``
============ ==================================================================
c            enable checked, slot picked, flags updated, history read
c + 1        history out, ``dem_csr_report_ignored`` for a dropped report
c + 2        history registered, charges after ``t`` summed
c + 3        base ``B = C - sum``
c + 4        slot written
============ ==================================================================

============ ==================================================================
cycle        charge on port ``p``, pulse in cycle ``c``
============ ==================================================================
c            map frame resolved, history read
c + 1        history out
c + 2        history registered, shifted, ``C`` increased
c + 3        history and read copy written, ``N + 2`` flag set
============ ==================================================================

============ ==================================================================
cycle        read in cycle ``r``
============ ==================================================================
r            slot and flags looked up, slot and read copy read on the port
r + 1        ``S`` and ``R - S`` formed side by side, clamp at zero
r + 2        ``dem_map_demand_valid`` and ``dem_map_demand``, from flops
============ ==================================================================

The charge update is a read-modify-write over three cycles with no
forwarding, so one ID must not be charged twice within four cycles on a port.
The timeline charges each ID once per map, which keeps well clear of that.

Reads must not be issued in the first five cycles of a frame (frame cycles 0
to 4). A report pulsed in the last cycles of the previous frame is usable in
the new frame, but its slot is written only four cycles after the pulse.
Table reads keep out of that window on their own, and the checker asserts it
for the mapper's reads.

Table
-----

The demand table (number 8) is read-only and indexed ``512 * port + alloc``.
A read returns the report that reads in the current frame use: ``R`` in bits
31:0, ``S`` in bits 63:32 and its frame tag in bits 65:64. Before the first
report ``R`` and the tag are zero and ``S`` is every word charged since reset,
up to frame ``N + 1``. Table reads take the read path in cycles with no demand
read and outside the frame-start window, and are acknowledged two cycles after
they are taken. A write, or an index out of range, is acknowledged with
``error`` in the next cycle.

RAMs
----

All bank RAMs have ``ALLOCS_PER_PORT`` rows and use ``ask_ram_2p``. The
history is kept twice, so the charge update and the report each have a read
port. The read copy holds only ``C`` and ``C`` less the newest charge.

=================== ======= ===== ================================================
RAM, per port       copies  width ``fakeregfile_128x64`` macros, full and layout
=================== ======= ===== ================================================
charge history      2       128   8 and 4 each
read copy           1       64    4 and 2
report slots        2       66    8 and 4 each
=================== ======= ===== ================================================

A full-size build has 144 register-file macros and 10,240 flag flops in the
tracker. We judged the copies cheaper than any scheme that stalls the
framer, which cannot be held off.

Reset
-----

Every flag and pipeline valid is reset, so after reset every ID is disabled
and its reports are ignored. A walk then writes zero to every row of every
bank in ``ALLOCS_PER_PORT`` cycles, and ``init_done`` rises when it ends.
Charges and reads are not taken during the walk. Reads return zero.

Not built yet
-------------

- Traffic-monitoring estimates. Reports for a monitoring-mode ID are kept,
  but its reads return zero demand.
- Used words (``ing_dem_used_valid`` and ``ing_dem_used``) are accepted and
  ignored.

Verification
------------

The bound checker asserts the two-cycle read answer, the read window at frame
start, the charge spacing per ID, one frame tag per charge burst, that every
ignored pulse follows a report, and the table handshake.

=========================== ===================================================================
test                        what it covers
=========================== ===================================================================
``unit-mapdem-dem``         four ports, 70 frames of 400 cycles with charges at cycle 250,
                            reports at random and in the cycles around frame start, reports
                            sent a frame early and arriving after that frame's charges, reads
                            of the ID being reported in the same cycle, disabled IDs, table
                            reads and errors, and a reset under traffic with a report in the
                            first cycle after it
``unit-mapdem-dem-random``  the same from a random initial state
=========================== ===================================================================

The testbench shortens the frame, which the tracker never sees, since it
counts frames only by ``timer_dem_frame_start`` and ``timer_dem_frame_number``.
