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
       ``top-random-rinit-4``, ``top-grant-report-collision``,
       ``top-commit-pass-start`` (a 4,288-cycle apply before the pass),
       ``top-modes-random-1``, ``top-modes-random-2`` (commits in mid-traffic)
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
       ``top-random-config-3``, ``top-commit-policer`` (rates rewritten by
       commits in both directions with frames on all four ports)
   * - R5
     - Traffic-monitoring estimates collapsed under load because the framer
       strips encapsulation words that the grant paid for.
     - high
     - Used words add a per-port number of encapsulation words per frame.
     - ``top-grant-monitor`` (monitoring IDs whose grants are filled with
       frames plus ``ENCAP_WORDS`` of 2 and 1 keep growing),
       ``unit-mapdem-dem``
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
     - ``top-grant-classes`` (the case itself on port 2), ``unit-dba-share``
   * - R8
     - The cell-ownership invariant left out frames in the decision path.
     - low
     - A descriptor in the decision path is an owner.
     - ``unit-buf-traffic`` (ownership model over all owners),
       ``top-truncation`` and ``top-errors`` (every cell back on the free
       lists), ``formal-cells-bmc`` (bounded at depth 19, the buffer and
       the queue manager's frame lists, with the decision path as a
       stand-in; the unbounded ``formal-cells`` is undecided) and its twins
       ``formal-cells-twin`` and ``formal-cells-twin-verilator``
   * - R9
     - Counters did not fit the 16-bit address space.
     - low
     - Counters are read through an indirect window with a 64-bit snapshot.
     - ``top-stats-race``, ``top-stats-grant``, ``unit-stat-line-rate``,
       ``unit-stat-grant``
   * - R10
     - The fill sweep could stop with exactly one overhead unallocated.
     - low
     - A remainder too small to open a burst extends the last open grant.
     - ``top-grant-classes`` (the case itself on port 3), ``unit-dba-share``,
       ``top-grant-unallocated``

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
     - Estimates change only in frames with a grant, and the first frame of
       each interval adds a probe of ``monitor_step`` words.
     - ``top-grant-monitor`` (an ID going idle, probed and resuming),
       ``unit-mapdem-dem``
   * - S5
     - Best effort received words while a non-assured request was still
       unmet after the two weighted rounds.
     - medium
     - A third sweep gives what is left to unmet non-assured requests before
       best effort.
     - ``top-grant-classes`` (port 0), ``unit-dba-share``
   * - S6
     - A report decoded after a frame boundary was charged only against
       grants after its arrival frame, so the same demand was granted twice.
     - high
     - Reports carry the frame in which they were sent, and demand subtracts
       the selected grants of every frame after that one.
     - ``unit-mapdem-dem``, ``top-grant-report-collision``

Review of the allocation classes
--------------------------------

The rules for the assured, non-assured and best-effort classes, congestion
scaling, the fill step and traffic-monitoring estimates were reviewed in the
same way before their RTL was written, by a reviewer who saw only the
requirements and the interface note. Cases C3, C4, C9 and C11 changed the
rules. The others are listed as known issues with the reason they stay.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - C1
     - Overhead is reserved for every terminal with a guaranteed request
       before the clip, so a terminal whose poll is clipped away still holds
       an overhead. A one-frame ID with 38,000 fixed words beside 127 polled
       terminals ended 137 fixed words short although the load fits.
     - high
     - None yet. Reserving overhead in serving order needs a per-terminal
       first level in the cut scan. Listed as a known issue.
     - Not covered.
   * - C2
     - A poll clipped in the first frame of its interval is not carried over,
       so an ID with no report behind a large fixed ID is never polled.
     - high
     - None yet. A pending poll per ID is needed. Listed as a known issue.
     - Not covered.
   * - C3
     - At the cut level, one ID's late assured request of 100,000 words took
       another ID's 10,000 fixed words in index order.
     - high
     - Within one ``frames_left`` level, poll and fixed words of every ID are
       served before any assured words.
     - ``unit-dba-clip``, ``top-grant-classes``
   * - C4
     - Demand counted report words as data, so two queued words were never
       granted while the ID was polled every frame.
     - high
     - ``S`` counts the data words of the selected grants, one report word
       less for each grant that carries ``report_req``.
     - ``unit-mapdem-dem``, ``top-grant-report-collision``
   * - C5
     - Used words are counted in the frame of each Ethernet frame's first
       word, so a fully used grant that holds no frame start shows no use and
       the estimate falls to zero.
     - high
     - None yet. Counting each word under its own frame tag needs per-frame
       events from the parser. Listed as a known issue.
     - Not covered.
   * - C6
     - The monitoring probe is guaranteed and never scaled, so probing IDs of
       a congested group still take fiber time.
     - high
     - None. The probe is what keeps an idle ID from starving (S4). Listed
       as a known issue.
     - Not covered.
   * - C7
     - With an empty fallback map handed over, it was unclear whether budgets
       fall.
     - medium
     - Budgets fall by the computed guaranteed grant whether or not the map
       is selected.
     - ``top-grant-deadline``
   * - C8
     - When the non-assured step has no room, the fill serves best effort
       ahead of non-assured requests in index order.
     - medium
     - None yet. A fill in class order needs three sweeps. Listed as a
       known issue.
     - Not covered.
   * - C9
     - A scaling row with ``Up <= Lo`` had two readings and divided by zero
       or a negative span.
     - medium
     - Such a row is refused with the table error. ``K`` is 33 bits wide.
     - ``unit-mapdem-map``
   * - C10
     - The room can be negative (a long quiet window, many polled
       terminals).
     - medium
     - Every step then grants nothing, and the fill gives ``max(0, F)``.
       A quiet window longer than a low-rate frame stays listed.
     - ``unit-dba-quiet``
   * - C11
     - A grant of at most ``IDLE_WORDS`` counted as filled with nothing used,
       so an idle ID's estimate grew.
     - medium
     - A grant counts as filled only when some words were used.
     - ``unit-mapdem-dem``, ``top-grant-monitor``
   * - C12
     - Fill words are not charged to the budgets, and ``report_req`` on a
       fill grant was undefined.
     - low
     - ``report_req`` is set only when the guaranteed grant holds the report
       word. Fill words stay uncharged, so an interval can receive a few
       words more than its budget.
     - ``top-grant-classes``
   * - C13
     - The extension stops at the ID's maximum, so a map can leave exactly
       one overhead unallocated.
     - low
     - None. The extension follows R10. Such maps are counted by the
       unallocated-word measurement.
     - ``top-grant-unallocated``
   * - C14
     - The 32-bit charged total wraps after about 14 s without a report, and
       an old demand returns.
     - low
     - None yet. Listed as a known issue.
     - Not covered.
   * - C15
     - The rotating index ``M mod ALLOCS_PER_PORT`` barely moves when only a
       few low indices are used, so one of them is clipped in most frames.
     - low
     - None yet. Listed as a known issue.
     - Not covered.
