Askeaton-DBA block specification
================================

Askeaton-DBA is the upstream half of an optical line terminal for a four-port
10-gigabit passive optical LAN. Frames from four PON ports are parsed,
classified, policed and stored in a shared cell buffer, then scheduled onto one
128-bit AXI4-Stream uplink. Beside the frame path, an allocation engine builds
a grant map for every port in every 125 µs frame. What is visible at the ports
and registers is specified in the interface note (*Askeaton-DBA interface*), which
also gives every latency that a model needs. This note describes how the block
is built.

Clock, reset and sizes
----------------------

The block runs on one clock at 311.04 MHz, the word rate of a 32-bit
9.95328 Gb/s upstream, so a 125 µs frame is 38,880 cycles. There is one
active-low asynchronous reset, released synchronously by the integrator.
Every flop that holds control state is reset. RAM contents are not reset;
each unit that owns a table clears it by a walk after reset, and the register
block holds every table command until all walks are done.

Sizes are parameters of ``ask_top``. The full build and the layout build
differ only in these:

=================== ========== ============
parameter           full build layout build
=================== ========== ============
``NUM_PORTS``       4          1
``ALLOCS_PER_PORT`` 512        256
``NUM_POLICERS``    4,096      512
``NUM_CELLS``       8,192      1,024
=================== ========== ============

VLANs (4,096), queues (256), congestion groups (32) and terminals per port
(128) are fixed. The policer's aggregates follow the ports, one per terminal
of each port (512 in the full build, 128 in the layout build). The file lists ``rtl/ask_full.f`` and ``rtl/ask_layout.f``
name the sources and, for the layout build, the parameters.

Units
-----

======== ========= ==================================================================
unit     instances job
======== ========= ==================================================================
ask_ing  one/port  parse tags, membership, length and FCS status, cell assembly, events
ask_cls  1         per-port frame slots, VLAN table lookup
ask_pol  1         trTCM engine, VLAN and aggregate lanes, forwarding, refresh walk
ask_buf  1         two data banks, free lists, cell chains, reclaim, egress reader
ask_qm   1         admission, per-queue frame lists, depths per queue and group
ask_sch  1         strict priority over DRR, pacer, AXI4-Stream formatter, re-mark
ask_dem  1         demand per allocation ID from queue reports
ask_map  1         service profiles, interval budgets, requests per class
ask_dba  1         the time-shared allocation pass for all ports
ask_tl   one/port  map banks, handover, strobes, windows, delimiter checks
ask_stat 1         64-bit per-VLAN and per-ID counters, snapshot and clear commands
ask_csr  1         AXI4-Lite registers, shadows and commit, table commands, counters, IRQ
======== ========= ==================================================================

The frame timer (``ask_tl_timer``) counts cycles and frames from reset and
drives ``frame_start`` to the framers and to every unit.

Shared definitions live in the package ``ask_pkg``: widths, the decision
latencies, the packed structs that pass between units (descriptors, events,
requests, map records) and the configuration bus. Every RAM is an instance of
``ask_ram_1p`` (one port) or ``ask_ram_2p`` (one read and one write port).
In synthesis the wrappers map arrays above 4,096 bits to ASAP7 macros:
``fakeram7_256x256`` for rows wider than 64 bits, ``fakeram7_2048x39`` for
deep narrow arrays and ``fakeram7_256x32`` otherwise, and
``fakeregfile_128x64`` for two-port arrays. A two-port RAM built packed
(``PACKED``) takes macros from 1,024 bits. Its whole 64-bit columns hold the
low bits of an entry, and the remaining bits of a power of two of entries
share one macro row, each written through the macro's write mask, in a
``fakeregfile_32x46`` where that takes less area. It reads zero in the cycle
after no read, so that RAMs read one at a time can be merged with an OR, as
the demand tracker's note describes. The buffer packs its narrow link, list
and returned-cell arrays this way. Behavioural models of those macros sit in
``rtl/ram/macros`` for netlist simulation, and defining ``ASK_RAM_MACROS``
maps the two-port wrapper onto them in any simulation.

Frame path
----------

A frame enters ``ask_ing`` as 32-bit words. The parser finds the outer tag,
checks membership against its terminal's four VID ranges, and packs the bytes
into 256-bit rows, four to a 128-byte cell. The first two rows stay in the
port's staging until the frame is known to be at least 64 bytes long, so runts
never reach the buffer. A good frame leaves a descriptor three cycles after its
end word. A bad frame that took cells is sent straight to reclaim.

``ask_cls`` gives each port a fixed frame slot every 16 cycles. The slot reads
the VLAN row and issues one policer op two cycles later. ``ask_pol`` colours
the frame in its VLAN policer and, in a second lane of the same pipeline, in
its terminal's aggregate, eight cycles after that. ``ask_qm`` admits or drops
it at a fixed twelve cycles after the slot. Admitted frames join their queue's frame list.
``ask_sch`` selects one frame ahead of the uplink, pops it from ``ask_qm``,
asks ``ask_buf`` to read its cell chain and forms 128-bit beats, re-marking the
outer tag on the way. Queue depths fall when the frame's first beat is
accepted, so admission never depends on how fast the reader frees cells.

Buffer bandwidth
~~~~~~~~~~~~~~~~

Each data bank is a one-port RAM of 256-bit rows doing one access per cycle.
Four ports write at most 0.71 rows per cycle in total (three rows in 17 cycles
per port with 68-byte frames), and the uplink reads at most 0.5 rows per cycle,
so the two banks' 2.0 accesses per cycle leave room. Writes win every bank
conflict. Cells alternate banks within a frame, and the reader prefetches the
next cell's link so that reads use the cycles that writes leave.

Cell ownership
~~~~~~~~~~~~~~

Every cell is owned by exactly one of a free list, a frame being assembled, a
descriptor in the decision path, the reclaim queue, a queued frame or the
egress reader. Admission counts cells of admitted frames against the buffer
less a reserve (``RESERVE_CELLS``) that covers frames in assembly, in the
decision path and in the reader, so the free lists do not run dry while
admission still accepts frames. When they do run dry, the parser truncates
the frame and reclaims its cells at its end.

Grant path
----------

During frame N the allocation pass builds the maps for frame N + 2 of every
port. ``ask_dba`` sweeps all allocation IDs of all ports at one ID per cycle.
For each ID ``ask_map`` turns the profile and the interval budget into
requests, and ``ask_dem`` supplies demand where a class needs it. The engine
checks the guaranteed requests against the frame's room, clips them when they
do not fit, writes the fallback map, and then the full map, into the port's map
banks in ``ask_tl``. Each map is placed by a terminal scan, which turns
per-terminal totals into burst start words by prefix sums, and a record sweep,
which gives each grant its start word and its slot in time order.

At the port's deadline ``ask_tl`` selects the full map if it is complete and
the fallback map otherwise, charges the selected map to the demand tracker, and
hands it to the framer at a fixed cycle of the next frame. During the map's own
frame it drives the burst-receiver strobe and the expected-burst windows, and
it attributes the framer's delimiter reports to bursts to record one outcome
per burst.

The pass serves the classes in order. It builds every port's guaranteed
grants and fallback map first, then, port by port, the non-assured and
best-effort steps with their weighted rounds, the release of unused overhead
reservations and the fill, and last the full maps. The mapper scales the
non-assured and best-effort requests of each ID by its congestion group's
yellow depth at frame start, and the demand tracker gives each ID either its
reported demand or its traffic-monitoring estimate.

Configuration
-------------

``ask_csr`` decodes AXI4-Lite and holds every run-time register. Tables are
reached by an indirect command that goes over one configuration bus to the unit
that owns the table. The bus carries one request at a time. The request rises
in the cycle after the command write and stays until the owner acknowledges it
once. Owners serve requests in cycles their own pipelines leave free, and the
two owners whose timing the model must know (the VLAN table and the policer
configuration) serve them at fixed cycles.

Configuration changes reach the block at a frame boundary. The run-time
registers are held twice, as a shadow that firmware writes and reads and an
active copy that the units use. Rows for the five tables that the pass or a
run-time mode reads (policer config, aggregate config, profile, group scaling
and terminal) are
appended to a 256-row staged-write queue instead of going to their owner.
Writing ``COMMIT`` arms the apply. In the last cycle before the next frame
starts, the shadows are copied to the active registers, and from the frame's
first cycle the queue is replayed over the configuration bus in fixed slots.
Profile, group scaling and terminal rows, which the pass reads, go first in
4-cycle slots, and the allocation pass starts when they are done, so it sees
them all, while the group yellow depths are still sampled in the frame's
first cycle. Policer and aggregate rows follow in 16-cycle slots, in the
order they were staged, while the pass runs. A
group scaling row gets its reciprocal from a serial divider when it is
staged, so its replay needs no divide. Fixed slots keep every replayed row's
cycle a function of the commit alone, which the model needs for the policer
and aggregate rows. The tables that only the frame path reads (membership, VLAN, admission
and scheduling) stay immediate, because no mode or pass decision depends on
them.

Errors
------

================================================ =====================================================
case                                             action
================================================ =====================================================
FCS error, runt, oversize, malformed stream      drop at end of frame, reclaim, count per port
not a member                                     drop, reclaim, count per port
invalid VLAN row                                 drop, reclaim, count
no free cell                                     truncate, drop at end of frame, count per port
red with drop action, admission refused          drop, reclaim, count
report for a disabled allocation ID              ignore, count per port
delimiter out of window, missing burst           fault count, suppression at the limit, interrupt
guaranteed requests over the room, late pass     clip or fallback, interrupt
unmapped address, busy table command, bad value  SLVERR
================================================ =====================================================

Unit notes
----------

Each unit's pipeline, RAMs and corner cases are described in its own note in
``doc/units``.
