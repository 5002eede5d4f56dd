Design review
=============

The plan was reviewed before any design work by reviewers who had no part in
it and saw only the requirements and the plan. They worked concrete cases
through it and reported faults they could show. A second reading of the plan
against the requirements found six more cases (S1 to S6). Each row gives the
failing case, its severity, the fix or the reason for none, and the test or
run that covers it. A row whose test does not exist yet says so.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - The model could not reproduce the block's decisions: whether a report was
       used depended on commit length, colours on an arbiter pointer and
       admission on when the reader freed cells.
     - high
     - Every decision is taken at a cycle fixed by port events: per-port frame
       slots, depths released at the first uplink beat, free bytes from
       accounted cells, reports used from the next frame, selection at a fixed
       point after the previous first beat.
     - ``top-random-1``, ``top-random-2``, ``top-random-config-3``,
       ``top-random-rinit-4``, ``top-grant-report-collision``
   * - R2
     - The service interval gated every class, so one ID with interval 2 left
       every other map empty and aligned intervals clipped the same IDs in
       every interval.
     - high
     - The interval governs only the fixed and assured budget and polling.
       Profiles have a phase, clipped words stay in the budget, clipping
       starts at a rotating index.
     - ``unit-dba-clip``, ``unit-dba-random``, ``unit-mapdem-map``,
       ``top-grant-intervals``
   * - R3
     - Delimiter reports were charged to the wrong burst, so discovery
       responses suppressed an innocent terminal and a late delimiter counted
       twice.
     - high
     - Reports are attributed by word position to spans, quiet-window reports
       go to ranging, each burst records one outcome, reports carry their
       frame. Spans now split at midpoints (S3).
     - ``unit-tl-grant-path``, ``top-grant-delimiter-ranging``,
       ``top-grant-delimiter-outside``, ``top-grant-delimiter-missing``,
       ``top-grant-delimiter-late-short``
   * - R4
     - New policer rates reached the multiplier too late, so a frame two
       cycles behind a rate change was coloured with the old rate.
     - high
     - Ops match contexts at issue; the newest older op's rates and time feed
       the multiplier and its buckets are forwarded at the add stage.
     - ``unit-pol-hazard``, ``unit-pol-random``, ``top-policer-rewrite``,
       ``top-random-config-3``
   * - R5
     - Traffic-monitoring estimates collapsed under load because the framer
       strips encapsulation words that the grant paid for.
     - high
     - Used words add a per-port number of encapsulation words per frame.
     - Not covered yet: the parser adds ``ENCAP_WORDS`` to its used-word
       events, but traffic-monitoring estimates are not built.
   * - R6
     - Runts exhausted the buffer, taking a cell per cycle against half a
       cell of reclaim.
     - medium
     - The first two rows stay in port staging until the frame is known to be
       at least 64 bytes long.
     - ``top-errors``, ``top-runt-flood``
   * - R7
     - Overhead for best-effort terminals was reserved before guaranteed
       grants, clipping guaranteed words and raising a false error.
     - medium
     - Overhead is reserved class by class and unused reservations are
       released before the fill.
     - Guaranteed reservation: ``unit-dba-random``. The later classes and the
       release step are not built, so the case itself has no test yet.
   * - R8
     - The cell-ownership invariant left out frames in the decision path.
     - low
     - A descriptor in the decision path is an owner.
     - ``unit-buf-traffic`` (ownership model over all owners),
       ``top-truncation`` and ``top-errors`` (every cell back on the free
       lists), ``formal-cells`` (bounded at depth 20, the buffer with the
       queue manager and decision path as stand-ins) and its twin
       ``formal-cells-twin``
   * - R9
     - Counters did not fit the 16-bit address space.
     - low
     - Counters are read through an indirect window with a 64-bit snapshot.
     - Not covered yet: the per-VLAN and per-ID counters are not built.
   * - R10
     - The fill sweep could stop with exactly one overhead unallocated.
     - low
     - A remainder too small to open a burst extends the last open grant.
     - Not covered yet: the fill step is not built.

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - Clipping from a rotating index could give one frame to an ID with
       100,000 fixed words per four frames and nothing to an ID with 1,000
       words per one-frame interval, whose words are then lost although the
       load is feasible.
     - high
     - Guaranteed requests are served by increasing frames left in their
       interval, and only IDs at the cut level are served from the rotating
       index.
     - ``unit-dba-clip``, ``top-grant-intervals``
   * - S2
     - Admission counted free space in bytes while frames use whole cells,
       so 64-byte yellow frames could fill every cell while admission still
       saw half the buffer free, and green frames were then truncated.
     - high
     - Free space is 128 bytes times the cells not taken by admitted frames
       or the reserve, and each frame's cells are added and released with its
       depths.
     - ``top-yellow-flood``
   * - S3
     - A late delimiter of a short burst, still inside its window, fell in
       the next burst's span, so a healthy terminal was counted as missing
       and the next one saw two reports.
     - high
     - Spans split at the midpoints between expected delimiter words, and an
       on-time report takes precedence over a stray one.
     - ``unit-tl-grant-path``, ``top-grant-delimiter-late-short``
   * - S4
     - An idle traffic-monitoring ID without fixed words could reach an
       estimate of zero and never be granted again.
     - medium
     - Settled in the interface note: estimates change only in frames with a
       grant, and the first frame of each interval adds a probe of
       ``monitor_step`` words.
     - Not covered yet: traffic-monitoring estimates are not built. The case
       is in the test plan.
   * - S5
     - Best effort received words while a non-assured request was still
       unmet after the two weighted rounds.
     - medium
     - Settled in the interface note: a third sweep gives what is left to
       unmet non-assured requests before best effort.
     - Not covered yet: the non-assured and best-effort classes are not
       built. The case is in the test plan.
   * - S6
     - A report decoded after a frame boundary was charged only against
       grants after its arrival frame, so the same demand was granted twice.
     - high
     - Reports carry the frame in which they were sent, and demand subtracts
       the selected grants of every frame after that one.
     - ``unit-mapdem-dem``, ``top-grant-report-collision``
