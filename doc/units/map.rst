Grant-request mapper (ask_map)
==============================

The mapper turns each allocation ID's service profile into the requests that
the allocation engine grants from. The engine sweeps the IDs of a port one per
cycle, with the map frame ``M``, and the mapper answers every sweep exactly four
cycles later, in order. Two RAMs hold the per-ID state: the profile table,
written by firmware, and the fixed budget, written back by the engine after
each pass. A third, small table of 32 group scaling rows sits in flops.

This build computes the fixed class and the status-reporting poll. For each
swept ID, with ``I = 2^interval_log`` and ``pos = (M - phase) mod I``:

================ =========================================================
field            value
================ =========================================================
``active``       ``enable`` and not ``tl_map_suppressed[port][terminal]``
``budget``       ``fixed`` when ``pos = 0``, else the stored budget
``report_req``   ``active``, status-reporting mode and ``pos = 0``
``guaranteed``   ``budget + report_req`` when active, else 0
``frames_left``  ``I - pos``
``terminal``     from the profile
``weight``       from the profile
``maximum``      from the profile
``non_assured``  0
``best_effort``  0
================ =========================================================

An inactive ID still gets its budget in the answer, so the engine can write it
back unchanged and the budget opens and carries over as for an active ID.

Ports
-----

=================================================== ===== =====================================================
port                                                dir   use
=================================================== ===== =====================================================
``dba_map_sweep_valid``, ``dba_map_sweep``          in    one ID per cycle, any order
``dba_map_frame``                                   in    map frame ``M``, only bits 5:0 are used
``map_dba_request_valid``, ``map_dba_request``      out   answer four cycles after the sweep
``dba_map_budget_valid``, ``dba_map_budget``        in    remaining fixed words of one ID
``tl_map_suppressed``                               in    sampled two cycles after the sweep
``csr_map_cfg_req``, ``map_csr_cfg_rsp``            both  profile and group scaling tables
``map_dem_read_valid``, ``map_dem_read``            out   tied low, no class reads demand yet
``dem_map_demand_valid``, ``dem_map_demand``        in    unused in this build
``qm_map_group_yellow``                             in    unused in this build
``timer_map_frame_start``                           in    unused in this build
=================================================== ===== =====================================================

Pipeline
--------

============ ==================================================================
cycle        sweep
============ ==================================================================
c            sweep accepted, profile and budget RAMs read at ``port * ALLOCS_PER_PORT + alloc``
c + 1        RAM data out, needed profile fields registered
c + 2        interval position, suppression lookup, budget select, poll flag
c + 3        ``guaranteed`` formed with one add
c + 4        ``map_dba_request_valid`` and the request, from flops
============ ==================================================================

The budget RAM has one read and one write port. A sweep read and an engine
write can meet in one cycle on different IDs. The engine writes an ID only
after its answer, so the read never needs the write that is still on its way,
and there is no forwarding.

Tables
------

The profile table (number 6) is indexed ``512 * port + alloc`` and lives in a
one-port RAM at row ``port * ALLOCS_PER_PORT + alloc``. The sweep owns that port
in every cycle it reads, so a table command waits for a cycle with no sweep.
During the request sweep of a pass this is up to about 2,100 cycles, and
``STATUS.table_busy`` stays set for that long. A read is acknowledged one
cycle after its RAM access with the row in bits 122:0. A write changes only
the profile. The stored budget is kept, so a new ``fixed`` value opens at the
start of the ID's next interval.

The group scaling table (number 7) is 32 rows of 42 bits in flops. Its
commands are served at once, sweep or not. The rows are kept for the scaled
classes and are not used yet.

Both tables acknowledge one cycle after the command is taken. The request is
ignored in the cycle of the ack and the one after, while the register block
drops it.
An index at or above ``512 * NUM_PORTS``, or with an allocation index at or
above ``ALLOCS_PER_PORT``, and a group scaling index at or above 32 are
acknowledged with ``error`` and change nothing.

RAMs
----

=========== ======================= ===== ============== =========================================
RAM         rows                    width wrapper        macros, full size and layout size
=========== ======================= ===== ============== =========================================
profile     ``NUM_PORTS * ALLOCS``  123   ``ask_ram_1p`` 8 and 1 ``fakeram7_256x256``
budget      ``NUM_PORTS * ALLOCS``  22    ``ask_ram_2p`` 16 and 2 ``fakeregfile_128x64``
=========== ======================= ===== ============== =========================================

Reset
-----

Every flop of the control path is reset. After reset a walk writes zero to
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

Not built yet
-------------

The assured, non-assured and best-effort requests, the congestion scale from
the group yellow depths, and the demand reads that feed them are not built.
The group scaling rows and every profile field are stored so that firmware
can already program them.

Verification
------------

The bound checker asserts the four-cycle answer, the request invariants
(``guaranteed`` is zero when inactive and ``budget + report_req`` when active,
``frames_left`` within 1 to 64), that no table access takes the profile RAM
in a sweep cycle, that the engine never writes the budget it is reading, and
the table handshake.

=========================== ===================================================================
test                        what it covers
=========================== ===================================================================
``unit-mapdem-map``         160 IDs on four ports with every interval log, random phases and
                            modes, 140 map frames, clipped grants written back, suppression
                            changes, profile writes and reads that wait behind the sweep,
                            table errors, a reset in mid-sweep and sweeps in the first cycles
                            after it
``unit-mapdem-map-random``  the same from a random initial state
=========================== ===================================================================
