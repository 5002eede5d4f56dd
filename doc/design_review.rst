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
       ``top-commit-pass-start`` (256 rows applied before the pass, which
       starts at ``F + 1,024``, the latest the interface note allows),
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
       lists), ``formal-cells`` (bounded at depth 19, the buffer and
       the queue manager's frame lists, with the decision path as a
       stand-in; the unbounded ``formal-cells-prove`` is undecided) and its twins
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
rules before the RTL was written, and C1, C2, C5, C6, C8, C14 and C15 were
fixed after it. C13 stays, with its reason in the table.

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
     - Overhead is reserved in serving order. Each part of the cut scan is
       loaded with one overhead for every terminal whose earliest part with
       words it is, and at the cut a terminal is opened, in serving order,
       only while more than an overhead is left. Class reservations count
       terminals by their guaranteed grants.
     - ``unit-dba-overhead`` (the case itself, with its 38,000 words, and a
       cut in the assured parts), ``unit-dba-clip``,
       ``top-grant-overhead-order``
   * - C2
     - A poll clipped in the first frame of its interval is not carried over,
       so an ID with no report behind a large fixed ID is never polled.
     - high
     - A poll stays pending after a pass that offered it and granted
       ``g = 0``, and is asked for again in every later frame, across the
       end of the interval if need be, until a guaranteed grant serves it.
       The engine returns ``poll_missed`` with the budgets, and the mapper
       keeps it beside them.
     - ``unit-mapdem-map`` (polls missed, asked for again and dropped when
       the ID drops out), ``unit-dba-clip`` and ``unit-dba-random``
       (``poll_missed`` in every write-back), ``top-grant-poll-carry`` (an
       unreported ID behind a large fixed ID polled in every interval),
       failing on the previous design.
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
     - Used words are counted per grant. The parser sends an event for every
       frame word, under that word's own index and frame tag, and adds
       ``ENCAP_WORDS`` once per Ethernet frame, in the frame named by its
       first word. A word counts when it is presented by the end of the
       frame after the one it names.
     - ``unit-ing-spanning`` (tags that move on within jumbo frames),
       ``unit-mapdem-dem`` (events at frame start for two frames back), both
       failing on the previous RTL, and ``top-grant-monitor-jumbo``
       (monitoring IDs whose jumbo frames span grants keep their estimate),
       failing on the previous design.
   * - C6
     - The monitoring probe is guaranteed and never scaled, so probing IDs of
       a congested group still take fiber time.
     - high
     - The probe is added to the ID's demand in the first frame of its
       interval, so it is served from the fixed and then the assured budget,
       and only the words beyond both become non-assured and best-effort
       words, which are scaled. A probe into a group at or above its upper
       threshold gives nothing beyond the budgets, and an idle ID of an
       uncongested group is still probed (S4).
     - ``unit-mapdem-map`` (probes beyond the budgets at scales of 0 and
       between), ``top-grant-congestion-probe`` (the congestion test's loads
       with a monitoring ID per group, probes at zero scale and above),
       failing on the previous design.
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
     - The fill serves the classes in order: a first sweep gives missing
       guaranteed and non-assured words, a second what is then still
       missing, which can only be best effort, and the extension follows.
       The first sweep is left out when nothing can be missing or no words
       are left, so the longest pass keeps its length.
     - ``unit-dba-fill-order`` (the case itself and a guaranteed request above
       the cut filled first), ``unit-dba-share``, ``top-grant-fill-order``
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
     - Reports age out. A report presented in frame ``a`` counts for the
       passes up to the end of epoch ``floor(a / 1,024) + 1`` of 1,024 frames,
       at most 2,047 frames, during which ``S`` stays below 2^27. The demand
       table shows the age in bit 98.
     - ``unit-mapdem-report-age`` (the age limit at each epoch position, and
       charges past 2^32 words with no report), failing on the previous RTL.
   * - C15
     - The rotating index ``M mod ALLOCS_PER_PORT`` barely moves when only a
       few low indices are used, so one of them is clipped in most frames.
     - low
     - Every sweep that serves IDs in turn takes them in a bit-reversed
       order that starts at ``M mod ALLOCS_PER_PORT``, so the place of a few
       low-index IDs changes in every frame. Of ``a`` competing IDs with
       indices below ``a``, where ``2^(j-1) < a <= 2^j``, each is served last
       once or twice in every aligned run of ``2^j`` frames, and exactly
       once when ``a = 2^j``.
     - ``unit-dba-rotation``, ``top-grant-clip-rotation``

Review of hierarchical policing
-------------------------------

The design review of hierarchical policing found the cases below. Each fix
is a rule of the interface note, and each test checks it at the top level
against the model.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - H1
     - Re-marked VLAN-red traffic went around the aggregate. Terminal T has
       VID A (CIR = PIR = 100 Mb/s, red re-mark) and VID B (CIR = PIR =
       1 Gb/s) in an aggregate of CIR = PIR = 200 Mb/s with red drop, and
       sends 500 Mb/s on each, so T left the policer above the aggregate's
       PIR.
     - high
     - A frame enters its aggregate with the entry colour ``e``, which is
       yellow for a VLAN-red frame that is re-marked, so it spends the
       aggregate's peak bucket or is dropped there.
     - ``top-agg-h1`` (the case itself, every run of departures within
       ``PBS + PIR * time``), PASS
   * - H2
     - A shared VLAN spent its tokens on frames that an aggregate dropped.
       VID V (CIR = PIR = 1 Gb/s, drop) is shared by T1 on port 0 (aggregate
       PIR 100 Mb/s, drop) and T2 on port 1 (aggregate PIR 1 Gb/s), and with
       T1 at 2 Gb/s T2 lost part of its 500 Mb/s.
     - medium
     - The policer is debited by the final colour ``f`` and the aggregate by
       ``c2``, so a frame the aggregate drops costs the VLAN nothing.
     - ``top-agg-h2`` (the case itself, every frame of T2 out, both lanes'
       buckets read back after each phase), PASS
   * - H3
     - A serial aggregate stage lengthened the decision path beyond what the
       admission reserve covers, so frames could be truncated while
       admission still accepted.
     - low
     - The aggregates are a second lane of the policer pipeline in lockstep
       with the VLAN lane, and admission stays at ``S + 12``.
     - ``top-agg-h3`` (stalled uplink, admitted cells at the limit, no
       truncation), ``top-agg-yellow-flood`` (the yellow flood with every
       frame in an aggregate), PASS
   * - H4
     - An aggregate row applied in the maintenance slot just before or just
       after a frame op on that aggregate, with frames of other ports'
       terminals on the same VID in the neighbouring slots.
     - low
     - A row is applied by the aggregate maintenance op at ``M``, and every
       later op on the aggregate, a frame op at ``M + 2`` included, sees the
       new row.
     - ``top-agg-h4`` (ops at ``M - 2`` and ``M + 2`` for raised and
       lowered rates), PASS
