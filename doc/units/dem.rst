Demand tracker (ask_dem)
========================

The demand tracker answers the mapper's demand read for every swept ID. In
status-reporting mode it keeps the last queue report and the data words
granted since it was sent, and a read during frame ``N`` returns
``max(0, R - S)``, where ``R`` is the last report presented before frame
``N``, ``t`` the frame it was sent in, and ``S`` the data words of the ID in
the selected maps of frames ``t + 1`` to ``N + 1``. The report counts only
while it is fresh, until the end of the epoch of 1,024 frames after the one
it arrived in, and the read returns zero after that. In traffic-monitoring mode
it keeps an estimate ``E``, which the pass read of frame ``N`` first moves on
from the grant and the used words of frame ``N - 2``, and the read returns
the new ``E``. Each port has its own bank, so the port's report, used-word
event and charge can all be taken in every cycle. Reads come from the mapper,
one per cycle for any port, and are answered exactly two cycles later.

We never add up charges per report. Every charge is added to a running total
``C`` of the ID, modulo 2^32. When a report arrives we store with it the base
``B``, the total of the charges for frames up to its send frame. A read then
needs one subtraction, ``S = C - B``, with ``C`` taken without any charge for
frame ``N + 2``. Charges are counted in data words, the grant's words less one
when it carries ``report_req``.

``C`` wraps, and ``C - B`` would wrap back to a small ``S`` after about 2^32
charged words, some 110,000 frames of full grants. The age limit keeps every
report that reads use well inside that. A fresh report was sent at most one
frame before it arrived and is read at most 2,047 frames after it, so ``S``
covers at most 2,049 map frames of at most 38,880 words each, below 2^27.

Bank contents
-------------

Per ID, each bank keeps:

- the charge history: ``C``, the map frame ``L`` of the newest charge, and the
  data words of the charges for frames ``L`` to ``L - 4`` (zero where the ID
  had no grant);
- two report slots, each ``R``, ``B`` and the report's frame tag. One holds
  the latest report and the other the one before;
- the estimate ``E`` and the profile's ``monitor_step``;
- used words for four frames, one slot per frame tag, each with bits 7:2 of
  its frame as a stamp;
- eight flag bits in flops: profile enable and mode, which slot is the
  latest, whether the latest report arrived in the current frame, whether the
  newest charge is for frame ``N + 2``, and three age flags. ``fresh`` is set
  while the latest report counts, ``aged`` once an epoch boundary has passed
  since it arrived, and ``prior_fresh`` holds ``fresh`` of the report before
  it as it stood when the latest one arrived.

A read in frame ``N`` uses the latest slot and ``fresh``, or the other slot
and ``prior_fresh`` when the latest report arrived in frame ``N``. It uses
``C``, or ``C`` less the newest charge when that charge is for ``N + 2``. The
arrival and ``N + 2`` flags are cleared together at frame start, so these
choices need no frame compare.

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
written. The report sets ``fresh``, and copies the old ``fresh`` to
``prior_fresh`` unless it overwrites a report of the same frame. The base is
``B = C - (charges for frames after t)``, taken from the history. Reports
trail by at most one frame, so the charges after ``t`` are for frames
``t + 1`` to ``t + 3`` and always lie in the history. A charge that is still
on its way to the history is for a frame after ``t`` and leaves ``B``
unchanged whether it is seen or not.

A charge for map frame ``f`` arrives in frame ``f - 2``, which fixes ``f`` from
its tag. The history shifts by ``f - L``, the charge goes into the newest
entry, and ``C`` grows by its data words.

A used-word event belongs, like a report pulse, to the frame of the framer
word one cycle earlier. The ingress parser sends one event per frame word in
the next cycle, with the word's own index and tag and one word, or one plus
``ENCAP_WORDS`` for a start word. An event of frame ``P`` with tag ``k``
names the latest frame ``f <= P`` with ``f mod 4 = k``. It is added to slot
``k``, saturating at 65,535, when ``f`` is ``P`` or ``P - 1``, and is dropped
otherwise. Slot ``k`` restarts from zero when its stamp is not that of ``f``.
This is the rule of the interface note: a word presented up to the last
cycle of frame ``f + 1`` counts for ``f``. An event pulsed in the first cycle
of frame ``N`` may still name ``N - 2``, and its slot is written in cycle 1,
before any read of the frame.

Reports age by epochs of 1,024 frames, which start at the frames whose number
is a multiple of 1,024. In the first cycle of such a frame every ID with
``aged`` set clears ``fresh``, and every ID sets ``aged``. An accepted report
sets ``fresh`` and sets ``aged`` only when it is pulsed in that same cycle,
because it then arrived in the epoch before. A report thus stays fresh until
the second boundary after its arrival frame, as the interface note requires.
The flags change only at frame start and on reports, so a read takes its age
from flops at the cycle of the request, and nothing is added after the RAMs.

Tracker enable, mode and ``monitor_step`` are copied from every profile write
seen on the configuration bus, from the first cycle the request is valid. The
mapper acknowledges those writes. The tracker does not. ``IDLE_WORDS`` of each
port is taken at frame start, as the pass takes its registers.

Monitoring estimate
-------------------

Each bank keeps its estimates in ``ask_dem_estimate``, which takes the used-word
events, the monitor steps from the profile snoop and the bank's reads, and
gets the read copy of the history one cycle after each read.

The pass read of frame ``N`` takes ``g``, the history entry whose frame is
``N - 2`` (zero when none is), and ``u``, used slot ``(N - 2) mod 4`` when its
stamp matches. Then ``E`` stays when ``g = 0``, grows by ``monitor_step``
(saturating) when ``u > 0`` and ``u + IDLE_WORDS >= g``, and becomes ``u``
otherwise. The update is written back in the next cycle for every enabled
monitoring ID, and the read answers with the new ``E``.

The same read clears used slot ``(N - 2) mod 4`` of the ID through the slot's
write port, which no event writes in frame ``N``, because events in frame
``N`` name ``N`` or ``N - 1``. The RAM returns the old row to the read. The
stamp also covers an ID that some pass does not read. A stale slot could be
taken only if it is 256 frames old and no pass read the ID in between.

Pipelines
---------

============ ==================================================================
cycle        report on port ``p``, pulse in cycle ``c``
============ ==================================================================
c            enable checked, slot picked, flags updated, history read
c + 1        history out, the four prefix sums of the history and the count
             of entries after ``t``, ``dem_csr_report_ignored`` for a dropped
             report
c + 2        ``C``, the prefix sums and the one-hot count registered, ``C``
             less each prefix sum formed, the count selects ``B``
c + 3        slot written, entry kept one more cycle for forwarding
============ ==================================================================

============ ==================================================================
cycle        charge on port ``p``, pulse in cycle ``c``
============ ==================================================================
c            map frame resolved, history read
c + 1        history out
c + 2        history registered, shifted, ``C`` increased by the data words
c + 3        history and read copy written, ``N + 2`` flag set
============ ==================================================================

============ ==================================================================
cycle        used-word event on port ``p``, pulse in cycle ``c``
============ ==================================================================
c            frame resolved from the frame of cycle ``c - 1``, used slot read
c + 1        words added (from the last write when it was the same row and
             slot), slot written
============ ==================================================================

============ ==================================================================
cycle        read in cycle ``r``
============ ==================================================================
r            slot, flags and age looked up; row and slot matched against report
             stages 2 and 3; slot (unless it is forwarded), read copy,
             estimate, step and used slot read on the port; a pass read clears
             the used slot
r + 1        report entry from the slot RAM, or from the stage register matched
             in ``r`` when its report is written in ``r`` or ``r + 1``; ``S``
             and ``R - S`` formed as exact sums and gated by the registered
             age; new ``E`` formed and written back
r + 2        ``dem_map_demand_valid`` and ``dem_map_demand``, from flops
============ ==================================================================

The charge update is a read-modify-write over three cycles with no
forwarding, so one ID must not be charged twice within four cycles on a port.
The timeline charges each ID once per map, which keeps well clear of that.
The estimate is written back one cycle after its read, also with no
forwarding, so the pass must not read one monitoring ID in two consecutive
cycles. It reads each ID once per frame.

Reads must not be issued in the first two cycles of a frame. A report pulsed
in the first cycle of frame ``N`` belongs to frame ``N - 1`` and is usable from
a read in cycle 2, while its slot is written only in cycle 3. The read takes
it from the report stage registers instead. A used-word event pulsed in the
first cycle is written in cycle 1, in time for the read in cycle 2. The engine starts its sweep after
this window, and the checker asserts it for the mapper's reads.

Table
-----

The demand table (number 8) is read-only and indexed ``512 * port + alloc``.
A read returns the report that reads in the current frame use: ``R`` in bits
31:0, ``S`` in bits 63:32, its frame tag in bits 65:64, the estimate ``E``
as the latest pass left it in bits 97:66 and whether the report is fresh in
bit 98. ``R`` and ``S`` of an aged report are shown as they stand, ``S``
modulo 2^32. A table read never updates ``E`` or
clears a used slot. Before the first report ``R`` and the tag are zero and
``S`` is every data word charged since reset, up to frame ``N + 1``. Table
reads take the read path in cycles with no demand read and outside the
frame-start window, and are acknowledged two cycles after they are taken. A
write, or an index out of range, is acknowledged with ``error`` in the next
cycle.

Storage
-------

Every bank table has ``ALLOCS_PER_PORT`` rows. The RAMs are ``ask_ram_2p``
instances built packed: whole 64-bit columns of ``fakeregfile_128x64`` macros
hold the low bits of a row, and the remaining bits of 2 to 32 rows share one
macro row, written through the macro's mask. The two tag bits of a report slot
go to a ``fakeregfile_32x46``, 16 rows to a macro row, because it holds them in
less area. A packed RAM reads zero in the cycle after no read, so the read
stage merges the two slots and the four banks with an OR. Only the per-ID flags
are kept in flops.

=============== =========== ====== ========== ==================================
table, per port bits per ID copies macros,    read by
                                   full and
                                   layout
=============== =========== ====== ========== ==================================
charge history  144         1      9 and 5    the charge update
report history  128         1      8 and 4    reports, which need four entries
read copy       144         1      9 and 5    demand and table reads
report slots    66          2      4 and 2    demand and table reads, one slot
                                   each, and  while the other is written
                                   one 32x46
used words      22          4      2 and 1    used-word events and pass reads
                                   each
estimate        32          1      2 and 1    demand and table reads
monitor step    16          1      1 and 1    demand reads
flags           8           1      flops      reports and reads in their
                                              request cycle
=============== =========== ====== ========== ==================================

A full-size build has 188 register-file macros in the tracker, 180 of them
``fakeregfile_128x64`` and 8 ``fakeregfile_32x46``, and the layout build 26,
24 and 2. The three history copies hold the same rows and are written
together. Each has its own read port because a port can take a charge, a
report and a read in one cycle, and the framer cannot be held off. The read
copy gives ``C`` less the newest charge, when that charge is for frame
``N + 2``, as ``C`` less entry 0, which the demand sums take as a fourth
operand. The used words are four RAMs because the event of one frame and the
pass's clear of another are written in the same cycle.

The eight flags stay in flops, 16,384 at full size and 2,048 in the layout
build. A report looks up enable, slot and arrival in its pulse cycle to accept
it and to pick its slot, and a read looks up slot, arrival and age in its
request cycle to pick the slot RAM and the forwarding source. A RAM would
return them a cycle late. ``arrived`` and ``ahead`` are also cleared for every
ID at frame start, and ``fresh`` and ``aged`` are updated for every ID at an
epoch start. Each flag table holds at most 512 bits per port, below the 1,024
bits from which a packed RAM takes macros.

Timing
------

The read has one cycle from the RAM outputs to ``dem_map_demand``. The slot
RAMs are not read when the entry comes from a report stage register, and every
RAM and report entry of a bank reads zero after a cycle without a read, so the
slots and banks merge in an OR behind one-hot row and lane flops. ``S`` and
``R - S`` are two exact 35-bit sums, and the compare of ``S`` with ``R`` reads
their top bits, so no carry chain follows another. Each sum is reduced to two
rows by carry-save adders, and the rows are added in two halves, the low
carry picking one of two high sums.

The report base is built the same way. The prefix sums of the history fit 18
bits, so each choice of ``B`` subtracts one from the low 18 bits of ``C``,
and its borrow picks the high bits of ``C`` or those bits less one. The count of
newer entries, a 32-bit frame difference taken in halves, is found in
``c + 1`` with the prefix sums, and ``c + 2`` only subtracts and selects.
Every such select is an AND-OR of one-hot terms, because a multiplexer lets
synthesis share one adder behind the select.

Synthesis trades spare time for smaller adders and built a ripple carry
across a whole sum wherever its own estimate allowed, so these paths moved
between runs. Before the split, ``make synth`` gave the demand sum into
``dem_map_demand`` 336 ps in the full build and 221 ps in the layout build,
and the report base 316 ps and 226 ps. On the current tree the demand sum
has 577 ps in the full build, and in the layout build it and the report base
in both builds are no longer among the 5,000 latest endpoints that ``make
synth`` lists, which end at 719 ps and 767 ps.

Reset
-----

Every flag and pipeline valid is reset, so after reset every ID is disabled,
its reports are ignored and it has no fresh report. A walk then writes zero to every row of every
bank in ``ALLOCS_PER_PORT`` cycles, and ``init_done`` rises when it ends.
Charges, used-word events and reads are not taken during the walk. Reads
return zero.

Verification
------------

The bound checker asserts the two-cycle read answer, the read window at frame
start, the charge spacing per ID, one frame tag per charge burst, that every
ignored pulse follows a report, that only a pass read of a monitoring ID
writes its estimate back, that a read of an aged report answers zero, that
only a report makes one fresh, and the table handshake. Cover points count a
report read in its own cycle, a report taken from the stage registers, an
estimate that grows, one that falls to the used words, used-word events, an
event at frame start for two frames back, a report that ages out and a
report at an epoch start.

================================= ===================================================================
test                              what it covers
================================= ===================================================================
``unit-mapdem-dem``               four ports, 70 frames of 400 cycles with charges at cycle 250,
                                  some carrying the report word, reports at random and in the
                                  cycles around frame start, reports sent a frame early and
                                  arriving after that frame's charges, reads of the ID being
                                  reported in the same cycle, reads in frame cycles 2 to 5 of IDs
                                  reported at the boundary, used-word events naming this frame, the
                                  one before and older frames, and in frame-start cycles two frames
                                  back, estimates that grow, grow from zero
                                  after an idle probe, fall to the used words and stay with no
                                  grant, ``IDLE_WORDS`` changes, disabled IDs, table reads and
                                  errors, and a reset under traffic with a report in the first cycle
                                  after it
``unit-mapdem-dem-random``        the same from a random initial state
``unit-mapdem-report-age``        frames of 12 cycles up to frame 111,600: reports that age out after
                                  arriving at an epoch start, in the last cycle of an epoch, pulsed
                                  in the first cycle of an epoch start, and in its second cycle; an
                                  aged and a fresh report read in the frame of the next report; a
                                  report refreshed every 700 frames; full grants of 38,880 words
                                  until the charged total passes 2^32, with fresh reports read
                                  across that wrap; a monitoring ID across epochs with its used
                                  words in events on consecutive cycles and a step of 65,535 words
                                  that saturates its estimate; table rows around the limits
``unit-mapdem-dem-macros``        ``unit-mapdem-dem`` and ``unit-mapdem-report-age`` with the RAM
``unit-mapdem-report-age-macros`` wrappers mapped onto the macro models, so the packed macro rows,
                                  masks and lane selects are simulated
================================= ===================================================================

The testbench shortens the frame, which the tracker never sees, since it
counts frames only by ``timer_dem_frame_start`` and ``timer_dem_frame_number``.
Its reference model follows the interface note. ``unit-mapdem-dem`` sends
used-word events in frame-start cycles that name two frames back, and
``unit-mapdem-report-age`` reaches the age limit and the wrap of the
charged total.
