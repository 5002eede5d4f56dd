Askeaton-DBA interface
======================

This note specifies what is seen at the ports and registers of ``ask_top``.
It is written so that a reference model and a testbench can be built from it
alone. Internal structure is in the block specification.

Clock, reset and time
---------------------

The block has one clock, ``clk``, at 311.04 MHz, and one active-low
asynchronous reset, ``rst_n``, whose release the integrator synchronizes to
``clk``. There is no other clock or reset domain, so a reset always resets the
whole block.

While ``rst_n`` is low the block accepts no transfer on any port:
``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``,
``tl_framer_grant_valid``, ``m_axis_tvalid``, ``s_axil_bvalid`` and
``s_axil_rvalid`` are low, and framer words are ignored. A reset in the middle
of traffic discards every frame, descriptor, queue, map and pending AXI4-Lite
transaction. The master must not expect a response to a transaction that was
in flight when reset was asserted.

We number cycles from reset. Cycle 0 is the cycle in which ``rst_n`` is
released, the one that ends with the first rising edge at which it is high,
and an input presented in cycle ``c`` is sampled at the rising edge that ends
cycle ``c``. The internal cycle count ``now`` equals ``c`` during cycle ``c``
and wraps at 2^32.

A frame is 38,880 cycles. Frame ``n`` starts in cycle ``38,880 * n``, and
``frame_start`` is high during the first cycle of every frame, starting with
cycle 0. The frame cycle is ``c mod 38,880`` and the frame number is
``floor(c / 38,880)``.

Tables held in RAM are cleared after every reset. The clear takes at most
8,192 cycles, and ``STATUS.init_done`` rises when it is complete. Register
accesses work from cycle 0. A table command issued before ``init_done`` waits
until the clear has finished, so it stays busy longer. The clear leaves every
membership range 0 to 0 and every VLAN row invalid, so until firmware writes
them a frame that passes the port checks is dropped and counted once, as not a
member, or with VID 0 as invalid VLAN.

Ports
-----

Framer upstream
~~~~~~~~~~~~~~~

One group per port ``p`` (``NUM_PORTS`` of them). There is no ready signal, and
the block never needs one.

============================= ====== ========================================================
signal                        width  meaning
============================= ====== ========================================================
``framer_ing_valid[p]``       1      a word is present this cycle
``framer_ing_kind[p]``        2      0 frame word, 1 queue report, 2 delimiter report
``framer_ing_sof[p]``         1      first word of an Ethernet frame (kind 0)
``framer_ing_eof[p]``         1      last word of an Ethernet frame (kind 0)
``framer_ing_last_bytes[p]``  2      valid bytes in the last word, less one (kind 0 with eof)
``framer_ing_fcs_error[p]``   1      FCS check failed (kind 0 with eof)
``framer_ing_terminal[p]``    7      terminal that sent the word
``framer_ing_alloc[p]``       9      allocation index within the port
``framer_ing_frame_tag[p]``   2      upstream frame in which the word was sent, mod 4
``framer_ing_data[p]``        32     frame bytes, report words or delimiter word
============================= ====== ========================================================

Frame words carry four bytes, the first byte on the wire in bits 31:24. An end
word with ``last_bytes = k`` carries ``k + 1`` valid bytes in its upper bytes.
Frames include their FCS, and every length in this note counts it. A frame of
``w`` words has length ``4 * (w - 1) + last_bytes + 1`` bytes.

A queue report (kind 1) gives in ``data`` the words queued for allocation index
``alloc`` when the report was sent, and ``frame_tag`` names the upstream frame
in which it was sent. A delimiter report (kind 2) gives in ``data[15:0]`` the
word position at which a burst delimiter was found, in words of the port's
rate for that frame, and ``frame_tag`` names that frame. The block resolves a
tag to the latest frame number not after the current one with that value mod
4. A queue report or delimiter report must reach the port no later than the
frame after the one it names.

At 9.95328 Gb/s the framer presents at most one word per cycle, and at
2.48832 Gb/s at most one in four cycles. Reports and delimiter words may
appear between the words of a frame and do not disturb it.

Grant records
~~~~~~~~~~~~~

One valid/ready stream per port carries the map for each frame. Fields are
stable while ``valid`` is high and ``ready`` is low.

================================= ===== ==============================================
signal                            width meaning
================================= ===== ==============================================
``tl_framer_grant_valid[p]``      1     record present
``tl_framer_grant_ready[p]``      1     framer accepts the record
``tl_framer_grant_alloc[p]``      9     allocation index
``tl_framer_grant_start[p]``      16    first word of the grant
``tl_framer_grant_size[p]``       16    words granted
``tl_framer_grant_report_req[p]`` 1     the terminal must send a queue report
``tl_framer_grant_quiet[p]``      1     this record is the quiet window
``tl_framer_grant_last[p]``       1     last record of the map
``tl_framer_grant_fallback[p]``   1     the map is the fallback map
================================= ===== ==============================================

Burst control and timing
~~~~~~~~~~~~~~~~~~~~~~~~

================================ ===== ==================================================
signal                           width meaning
================================ ===== ==================================================
``tl_framer_burst_reset[p]``     1     burst-receiver reset strobe, one cycle
``tl_framer_burst_window[p]``    1     expected-burst window is open
``tl_framer_burst_terminal[p]``  7     terminal whose window is open
``tl_framer_rate_low[p]``        1     the current frame runs at 2.48832 Gb/s
``frame_start``                  1     first cycle of a frame
================================ ===== ==================================================

Uplink
~~~~~~

An AXI4-Stream master, ``m_axis_tdata`` (128 bits), ``m_axis_tkeep`` (16),
``m_axis_tlast``, ``m_axis_tvalid`` and ``m_axis_tready``. Beat ``b`` of a
frame carries frame bytes ``16b`` to ``16b + 15``, byte ``16b + i`` in bits
``8i + 7`` to ``8i``. ``tkeep`` is all ones except on the last beat, where it
has ones in its low bits for the bytes present. ``tlast`` marks the last beat.
The FCS is not forwarded, so a frame of length ``L`` leaves as ``L - 4``
bytes. Once the first beat of a frame is presented, ``tvalid`` stays high
until the handshake of its ``tlast`` beat, so a MAC never sees an underrun.
``tvalid`` may be low between frames, and the block obeys ``tready`` at every
beat.

Control
~~~~~~~

An AXI4-Lite slave with 16-bit byte addresses and 32-bit data on all five
channels (``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``,
``s_axil_r*``). ``awprot`` and ``arprot`` are ignored. ``irq`` is a registered
level. It is high in cycle ``c + 1`` if some bit is set in both ``IRQ_STATUS``
and ``IRQ_ENABLE`` as a read with its AR handshake in cycle ``c`` would return
them, and low otherwise.

Write and read timing:

- The write channels are accepted independently, one handshake on each per
  write. A write takes effect in the cycle ``W`` in which the later of its AW
  and W handshakes completes, and ``bvalid`` rises in cycle ``W + 1``. No AW
  or W handshake is accepted while ``bvalid`` is high, so the next write can
  complete from the cycle after the B handshake.
- ``rvalid`` rises in the cycle after the AR handshake, with the value the
  register held in the AR handshake cycle. The next AR handshake is accepted
  from the cycle after the R handshake. A read and a write of the same
  register in the same cycle return the old value.
- Reads and writes proceed at the same time and never wait for each other.
- ``wstrb`` enables bytes of read-write registers and of ``IRQ_STATUS``. A
  write to a command register acts whatever its strobes.
- An unmapped address, a write to a read-only register, a write of a value
  outside a field's legal range, and the table errors below return SLVERR and
  change nothing. The range is checked on the value that the write leaves
  after its strobes are applied. A read of an unmapped address returns zero
  with SLVERR.
- ``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are high in
  every cycle in which these rules, and the hold after a staged group scaling
  row (see Shadow registers and commit), allow a handshake.

Shadow registers and commit
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every change of configuration reaches the block at a frame boundary. Writes go
to shadow registers and to a staged-write queue, and writing ``COMMIT`` arms
their apply at the next frame start.

- Shadowed registers: ``UPLINK``, ``HANDOVER_CYCLE``, ``RESERVE_CELLS`` and
  every read-write port register (``PORT_CTRL``, ``MAX_LENGTH``, ``OVERHEAD``,
  ``WINDOW``, ``QUIET``, ``ENCAP_WORDS``, ``DEADLINE``, ``FAULT_LIMIT``,
  ``REPORT_LAG``, ``DRIFT_LIMIT``, ``IDLE_WORDS``). A write changes the
  shadow, and a read returns the shadow. The block uses the active copy,
  which takes the shadow at an apply. Both hold the reset value after reset.
- Staged tables: policer config (2), profile (6), group scaling (7),
  terminal (11) and aggregate config (13), the tables that a run-time mode or the allocation pass
  reads. A ``TBL_CMD`` write to one of them checks the command as described
  under Tables and, when it passes, appends the table number, the index and
  ``TBL_DATA0`` to ``TBL_DATA3`` to the staged-write queue, which holds 256
  rows. It gets OKAY, clears ``STATUS.table_error``, does not set
  ``STATUS.table_busy`` and does not change the table until the apply. A
  ``TBL_CMD`` write to a staged table when the queue holds 256 rows gets
  SLVERR and stages nothing. A read command of a staged table is immediate
  and returns the active row, not a staged one.
- Immediate: ``IRQ_STATUS``, ``IRQ_ENABLE``, the counter window
  (``STAT_INDEX``, ``STAT_CMD``), ``COMMIT``, the table window
  (``TBL_DATA0`` to ``TBL_DATA3``, ``TBL_INDEX``, ``TBL_CMD``) and the other
  tables (membership, VLAN, queue admission, group admission, queue
  scheduling), which only the frame path reads. A read command of any table
  is immediate.

A group scaling row with ``Up > Lo`` has its reciprocal ``K`` (see Congestion
scaling) computed when it is staged. After the ``TBL_CMD`` write that stages
it, accepted in cycle ``W``, ``s_axil_awready`` and ``s_axil_wready`` are low
in cycles ``W + 1`` to ``W + 33``, so the next write is accepted in cycle
``W + 34`` at the earliest. Reads are not held. A staged group scaling row
with ``Up = 0`` or ``Up <= Lo``, and a row of any other staged table, holds
nothing.

A write of ``COMMIT`` with bit 0 set in cycle ``W`` arms the apply at the
first frame start ``F >= W + 3``, a multiple of 38,880. A write with bit 0
clear does nothing. A write of ``COMMIT`` gets SLVERR, whatever its bit 0,
while ``STATUS.table_busy`` is set. The apply runs as follows:

- In cycle ``F - 1`` every shadowed register is copied to its active
  register, so the block uses the new values from cycle ``F`` on.
- The staged rows are replayed one at a time, first the profile, group
  scaling and terminal rows in the order they were staged, then the policer
  configuration and aggregate configuration rows in the order they were
  staged. With ``a`` rows of the
  first kind and ``n`` rows in all, row ``k = 0, 1, ... n - 1`` of this
  order acts exactly as a ``TBL_CMD`` write of that row written in cycle
  ``W_k``, with ``W_0 = F - 1`` and ``W_(k+1) = W_k + d_k``. The slot
  ``d_k`` is 4 cycles for a profile, group scaling or terminal row and 16
  cycles for a policer or aggregate configuration row. Each table's own
  timing rules apply from ``W_k``, for example a policer row is applied by the
  maintenance op at the smallest ``M >= W_k + 2`` with ``M mod 4 = 0``, and an
  aggregate row by the aggregate maintenance op at the same ``M``. When the owner answers
  a replayed row with an error (a group scaling row with ``Up > 0`` and
  ``Up <= Lo``), the row is not written, ``STATUS.table_error`` is set and
  the replay goes on. Replayed rows never clear ``STATUS.table_error``, so
  after the apply it shows whether any row was refused since the last
  firmware table command.
- The allocation pass of frame ``F / 38,880`` starts in cycle
  ``P = W_a + 1 = F + 4 a``, after the last profile, group scaling and
  terminal row, so it uses every shadowed register and every row of those
  tables. ``P = F`` when none was staged. The policer and aggregate rows are
  replayed while the pass runs, because the pass does not read them.

A commit is pending from cycle ``W + 1`` to cycle ``W_n``, the cycle after
the last slot (``F - 1`` when nothing was staged), which is ``P - 1`` when no
policer row was staged. While it is
pending every write gets SLVERR and changes nothing, except writes of
``IRQ_STATUS``, ``IRQ_ENABLE``, ``STAT_INDEX`` and ``STAT_CMD``, which act as
usual. Reads are always served. ``COMMIT_STATUS`` shows ``pending`` and the
number of rows in the staged-write queue, which falls by one in each
``W_k`` with ``k < n``. Rows staged and shadows written without a ``COMMIT``
wait for one, however many frames pass. A reset empties the queue, disarms
the commit, stops a replay between rows and sets shadow and active registers
to their reset values. The replay does not set ``STATUS.table_busy``.

The pass starts at most 1,024 cycles after ``F``, for 256 profile, group
scaling or terminal rows, and the policer and aggregate rows end at most
``4 a + 16 (n - a) <= 4,096`` cycles after ``F``. The pass time target counts
from ``F`` whatever the apply, and ``PASS_CYCLES`` includes the apply.

Run-time modes change through a commit as follows:

================================ =====================================================
mode                             takes effect
================================ =====================================================
port rate (``PORT_CTRL``)        passes from frame ``F``; maps built before at the old
                                 rate are handed over, timed and checked at that rate,
                                 and the port switches at the first frame whose map
                                 was built at the new rate, see Strobes and windows
quiet window, burst overhead     passes from frame ``F``
demand mode (profile row)        pass of frame ``F``
marking and red action           policer ops from the row's ``M``
(policer row)
aggregate rates, enable and red  aggregate ops from the row's ``M``
action (aggregate row)
uplink rate (``UPLINK``)         pacer from cycle ``F``
congestion thresholds            pass of frame ``F``, with ``Y`` still sampled in
(group scaling row)              cycle ``F``
profiles                         pass of frame ``F``
terminal clear (terminal row)    row cleared in ``W_k + 1``, passes from frame ``F``
other shadowed registers         cycle ``F``
================================ =====================================================

Frame path
----------

Parsing
~~~~~~~

Bytes 12 and 13 of a frame give its first tag protocol identifier.

============================ ============== ===================================
bytes 12-13 and 16-17        format         outer tag
============================ ============== ===================================
``0x8100``                   802.1Q         bytes 14-15
``0x88A8`` then ``0x8100``   802.1ad S+C    bytes 14-15 (the S-tag)
``0x88A8`` then other        802.1ad S only bytes 14-15
anything else                untagged       none
============================ ============== ===================================

The outer tag control word gives PCP (bits 15-13), DEI (bit 12) and VID (bits
11-0). An untagged frame takes its terminal's default VID and PCP from the
membership row, with DEI 0.

Checks
~~~~~~

A frame is dropped at its end, and counted once under the first status that
applies in this order:

#. malformed: a start word arrives while a frame is open (the open frame is
   dropped and the new one proceeds), or a frame word arrives with no frame
   open (the word is dropped and counted);
#. runt: shorter than 64 bytes. A runt writes no buffer cell;
#. oversize: longer than the port's ``MAX_LENGTH``. Storage stops at the word
   that exceeds it;
#. FCS error: ``fcs_error`` set on the end word;
#. truncated: no buffer cell was free when the frame needed one (see Free
   cells);
#. not a member: the VID (after the default for untagged frames) lies in none
   of the terminal's four ranges. A range with ``lo > hi`` is empty.

A port that is not enabled (``PORT_CTRL.enable`` low) ignores every framer
word, reports included.

Decision timing
~~~~~~~~~~~~~~~

Every decision is taken at a cycle fixed by the port events. For a frame on
port ``p`` whose end word is presented in cycle ``E``:

=================== ====================================================== ==========
event               cycle                                                  name
=================== ====================================================== ==========
frame slot          smallest ``S >= E + 4`` with ``S mod 16 = 4p``          ``S``
VLAN lookup         ``S``
policer op          ``S + 2``                                              ``I``
admission           ``S + 12``                                             ``A``
visible to uplink   from ``A + 4``
=================== ====================================================== ==========

Each port has one slot every 16 cycles, and a frame of at least 64 bytes
takes at least 16 cycles, so a slot is always free and no frame waits behind
another. Frames are ordered per queue by ``A``.

A VLAN row written by a table command in cycle ``W`` is seen by lookups with
``S >= W + 3``, and earlier lookups see the old row. Writes to the queue and
group admission rows, the scheduler rows and the membership rows take effect
within eight cycles of ``W``. A decision in that window may see the old or the
new row, and the order is free.

Classification
~~~~~~~~~~~~~~

The VLAN table has one row per VID. A frame whose row is invalid is dropped
and counted in ``VLAN_INVALID_DROPS``. Otherwise the row gives its policer,
queue, congestion group, traffic class and re-mark rule.

Policing
~~~~~~~~

Each policer is a two-rate three-color marker after RFC 2698. CIR and PIR are
in bytes per cycle with 32 fractional bits, CBS and PBS in bytes. Buckets
``Tc`` and ``Tp`` are kept in units of 2^-32 bytes, with the time ``last`` of
their last update.

Frame ops run at ``I``, which is 2 mod 4. Maintenance ops run at cycles that
are 0 mod 4. An op at cycle ``t`` first refills the context::

    d  = (t - last) mod 2^32, then d = 2^31 if d > 2^31
    Tc = min(Tc + CIR * d, CBS * 2^32)
    Tp = min(Tp + PIR * d, PBS * 2^32)
    last = t

All of this is exact integer arithmetic. A frame of ``L`` bytes, with
``B = L * 2^32``, is then colored and debited:

- color-blind, or color-aware with DEI 0: red if ``Tp < B``; else yellow if
  ``Tc < B``, with ``Tp -= B``; else green, with ``Tp -= B`` and ``Tc -= B``;
- color-aware with DEI 1: red if ``Tp < B``; else yellow, with ``Tp -= B``.

A red frame is dropped when the policer's ``red_drop`` is set and counted in
``RED_DROPS``. Otherwise it is re-marked: admission treats it as yellow, and it
leaves with DEI set.

Policer configuration rows are staged (see Shadow registers and commit). A
row replayed as a table command written in cycle ``W`` (``W_k`` of its apply) is
applied by the maintenance op at the smallest ``M >= W + 2`` with
``M mod 4 = 0``. That op refills the context to ``M`` at the old rates, then
installs the new rates and sizes and clamps ``Tc`` to the new CBS and ``Tp`` to
the new PBS. When the row's ``fill`` bit is set, both buckets are set full
instead. Every later op on the context, including a frame op at ``M + 2``,
sees the new row. After reset every context has zero rates, zero sizes, empty
buckets and ``last = 0``.

The block also refreshes idle contexts in free maintenance slots. A refresh is
an op without a frame. It never changes a later color when CIR refills CBS and
PIR refills PBS within 2^31 cycles (19.44 Mb/s for buckets of 2^24 - 1 bytes)
and no context stays idle for 2^32 cycles, so the model need not follow it.
Otherwise a context idle for more than 2^31 cycles may refill more than the
clamped model predicts.

Hierarchical policing
~~~~~~~~~~~~~~~~~~~~~

Each terminal of each port has an aggregate, a second two-rate three-color
marker that caps the sum of the terminal's VLANs. Aggregate ``a`` belongs to
terminal ``t`` of port ``p`` with ``a = 128 * p + t``; there are
``128 * NUM_PORTS`` of them. An aggregate has the CIR, PIR, CBS, PBS,
buckets, ``last`` and ``red_drop`` of a policer, and an ``enable`` bit. It is
always color-aware. The aggregates are a second lane of the policer beside
the VLAN policers: a frame's aggregate op runs at the same ``I`` as its
policer op, and aggregate maintenance ops run at cycles that are 0 mod 4,
beside the policers' own. The refill at an op, the configuration op of a row
and the refresh of idle aggregates follow the rules of Policing exactly, with
the aggregate's own rates, sizes and ``last``.

A frame takes its aggregate when the VLAN row's ``aggregate`` bit is set and
the aggregate's ``enable`` is set; otherwise it does not, and nothing below
that names the aggregate applies. A frame of ``L`` bytes, with
``B = L * 2^32``, at policer ``v`` and aggregate ``a`` is colored at ``I``
after both are refilled to ``I``:

1. ``c1`` is the color of ``v`` by the rules of Policing, without its debit.
2. The entry color ``e`` is ``c1``, except that ``e`` is yellow when ``c1`` is
   red and ``v``'s ``red_drop`` is clear. Re-marked traffic therefore still
   spends the aggregate's peak bucket.
3. ``c2`` is the color-aware color of ``a``: red if ``e`` is red or
   ``Tp(a) < B``; else yellow if ``e`` is yellow or ``Tc(a) < B``; else green.
   A frame that does not take its aggregate has ``c2 = e``.
4. The final color ``f`` is the worse of ``c1`` and ``c2`` (green, yellow,
   red in that order).
5. ``a`` is debited by ``c2``: green ``Tp -= B`` and ``Tc -= B``, yellow
   ``Tp -= B``, red nothing. ``v`` is debited by ``f`` the same way. A frame
   that does not take its aggregate leaves ``a`` as it is.
6. The frame is dropped when ``c1`` is red and ``v``'s ``red_drop`` is set, or
   when it takes its aggregate, ``c2`` is red and ``a``'s ``red_drop`` is set.
   Such a frame is counted in ``RED_DROPS``. Any other frame with ``f`` red is
   re-marked: admission treats it as yellow, and it leaves with DEI set.
7. The aggregate turned the frame red when it takes its aggregate, ``c2`` is
   red and ``e`` is not red. Such a frame is counted in the aggregate's
   counters (see Per-aggregate counters), whether it is dropped or re-marked.

With every ``aggregate`` bit clear, or every aggregate disabled, ``f = c1`` and
every color, debit and drop is as in Policing. Both lanes colour and debit in
the same pipeline, so the decision timing of Decision timing does not change:
each op sees its own context after the debit of every earlier op on it.

Aggregate rows are a table of their own (aggregate config, 13) with the
layout of a policer row in which bit 119 is ``enable``. They are staged like
policer rows, and a row replayed as a table command written in cycle ``W`` is
applied by the aggregate maintenance op at the smallest ``M >= W + 2`` with
``M mod 4 = 0``, with the refill, clamp and ``fill`` rules of a policer row.
Every later op on the aggregate, including a frame op at ``M + 2``, sees the
new row. An aggregate disabled and enabled again keeps refilling at its
rates while disabled. After reset every aggregate is disabled, with zero
rates, zero sizes, empty buckets and ``last = 0``, and every VLAN row has
``aggregate`` clear. The aggregate state table (14) reads an aggregate's
buckets as the policer state table reads a policer's.

Admission
~~~~~~~~~

Admission keeps, per queue and per congestion group, green and yellow byte
depths, and the total ``cells`` of admitted frames still counted. A frame of
``L`` bytes takes ``n = ceil(L / 128)`` cells. Free bytes are::

    free = 128 * max(0, NUM_CELLS - RESERVE_CELLS - cells)

A frame for queue ``q`` and group ``g`` with color ``c`` (green, or yellow for
yellow and re-marked red) is admitted at ``A`` when all of these hold, with
``Q = green(q) + yellow(q)`` and ``G = green(g) + yellow(g)``:

- ``cells + n <= NUM_CELLS - RESERVE_CELLS``;
- ``Q + L <= green_thresh(q)`` and ``G + L <= green_thresh(g)``;
- ``Q + L <= floor(free * 2^alpha / 16)``, with the queue's ``green_alpha``
  for green and ``yellow_alpha`` for yellow;
- for yellow only, ``yellow(q) + L <= yellow_thresh(q)`` and
  ``yellow(g) + L <= yellow_thresh(g)``.

An admitted frame adds ``L`` to its color's depth in the queue and the group,
and ``n`` to ``cells``. A refused frame is dropped and counted in
``ADMIT_DROPS``. The depths and cells fall by the same amounts when the frame's
first beat is accepted on the uplink in cycle ``U``. A decision at ``A`` sees
every admission before ``A`` and every release with ``U <= A - 4``, and no
release with ``U >= A - 3``.

Free cells
~~~~~~~~~~

``FREE_CELLS`` counts the cells on the free lists. Besides the cells of stored
frames, each port can hold one spare cell. It takes the spare from the free
lists while a frame of two or more words is open and it holds none, runts
included, and returns it after 64 cycles with no frame open and no frame word.
The spares therefore keep ``FREE_CELLS`` up to one cell a port lower while
frames arrive, below ``NUM_CELLS`` even while only runts arrive.

The egress reader frees each cell of the frame selected for the uplink once it
has read the cell's rows. It reads up to five 32-byte rows (160 bytes) ahead
of the uplink, so it frees cells before the frame's first beat is accepted and
its cells leave ``cells`` at ``U``. At rest with the uplink stalled before that
beat, ``FREE_CELLS`` is ``NUM_CELLS - cells`` plus the cells of the selected
frame that lie wholly within its first 160 bytes. With every cell admitted, a
one-cell frame is then stored in such a cell and refused at admission rather
than truncated.

Uplink order
~~~~~~~~~~~~

Each queue has a level (7 is served first) and a quantum in bytes, which must
be at least ``MAX_LENGTH``. Each level keeps an ordered list of backlogged
queues, and each queue a deficit. The scheduler selects one frame at a time:

- A frame counts for its queue from cycle ``A + 4``. A queue that gains a
  frame while it has none joins the tail of its level's list with deficit
  equal to its quantum.
- A selection takes the head queue ``q`` of the highest level whose list is
  not empty, and takes the oldest frame of ``q``, of length ``L``.
  ``deficit(q) -= L``. If ``q`` has no frame left it leaves the list and its
  deficit becomes zero. Otherwise, if ``deficit(q) <= 0``, ``q`` moves to the
  tail and its quantum is added to its deficit. Otherwise ``q`` stays at the
  head.
- Selections are made one frame ahead. The first selection is made in the
  first cycle in which a frame counts. Each later selection is made in the
  first cycle ``T >= U + 1`` in which a frame counts, where ``U`` is the cycle
  in which the previously selected frame's first beat was accepted. Joins that
  take effect in cycle ``T`` are applied before the selection in ``T``.

Frames leave in selection order. A level or quantum change applies from the
queue's next join.

The pacer meters frame starts at the uplink rate: 10.046939 bytes per cycle
at 25 Gb/s and 4.018776 at 10 Gb/s, held with 16 fractional bits
(658,436 and 263,374). A credit gains the rate every cycle, the cycle of a
first-beat handshake included, and is capped at one cycle's rate, so the next
credit is ``min(rate, credit + rate - debit)``. A frame's
first beat is presented only while the credit is not negative, and its
handshake subtracts ``(L + 20) * 2^16`` (preamble and inter-frame gap
included). The credit is zero after reset. The cap keeps the fraction left
when a frame starts. While frames wait and ``tready`` is high, frames of
every length therefore leave at the line rate, and minimum frames leave 8.361
cycles apart on average at 25 Gb/s and 20.902 at 10 Gb/s.

Egress re-marking
~~~~~~~~~~~~~~~~~

A tagged frame's outer tag control word (bytes 14-15) is rewritten on egress:

- when the VLAN row's ``remark_pcp`` is set, PCP becomes the row's traffic
  class;
- when ``remark_dei`` is set, DEI becomes 0 for green and 1 for yellow;
- a re-marked red frame leaves with DEI 1 whatever the rule.

Untagged frames leave unchanged.

Grant path
----------

During frame ``N`` the allocation pass computes the maps for frame ``N + 2``
for every port. The pass starts in cycle ``P`` of the frame, which is the
frame's first cycle unless a commit's staged rows are replayed first (see
Shadow registers and commit), and reads the registers then. A map is built for
the port rate at that time: 38,880 words
at 9.95328 Gb/s, 9,720 at 2.48832 Gb/s.

Map contents
~~~~~~~~~~~~

An allocation ID (port ``p``, index ``i``) takes part when its profile is
enabled and its terminal is not suppressed. For the map frame ``M``, with
``I = 2^interval_log`` and position ``pos = (M - phase) mod I``, the pass
forms three requests from the ID's profile, its demand ``d`` (see Demand)
and the scale ``s`` of its congestion group (see Congestion scaling).

Budgets and polls:

- Two budgets, fixed ``bf`` and assured ``ba``, open to ``fixed`` and
  ``assured`` when ``pos = 0``. After each pass they fall by the fixed and
  assured words of the ID's guaranteed grant, which the full and the fallback
  map share. Words not granted stay in the budgets until the interval ends. A
  disabled or suppressed ID requests nothing, but its budgets still open and
  carry over.
- An ID in status-reporting mode is polled in the first frame of its
  interval. Its poll ``q`` is one report word when ``pos = 0`` or when it has
  a pending poll, and zero otherwise. The poll is pending after a pass in
  which the ID took part with ``q = 1`` and received ``g = 0``, so a poll
  that was clipped away is asked for again in every later frame until a
  guaranteed grant serves it, across the end of the interval if need be.
  Every other pass clears the pending poll, including a pass in which the ID
  does not take part. Reset clears it, and a profile write leaves it. A grant
  carries the ``report_req`` flag, in both maps, when its ID has ``q = 1``
  and its guaranteed grant ``g`` is at least one word.
- An ID in traffic-monitoring mode has no poll (``q = 0``). Its probe of
  ``monitor_step`` words is added to its demand in the first frame of its
  interval: ``d = E + monitor_step`` when ``pos = 0``, a sum that does not
  wrap, else ``d = E`` (see Demand). The probe is therefore served from the fixed budget, then from
  the assured budget, and only the words beyond both become non-assured and
  best-effort words, which are scaled.
- ``frames_left = I - pos``.

Requests, in words, with ``d1 = max(0, d - bf)`` the demand left after the
fixed words:

- guaranteed ``G = q + bf + ga``, with assured words ``ga = min(ba, d1)``;
- non-assured ``N = S(na)``, with ``na = min(non_assured, d1 - ga)``;
- best effort ``B = S(min(room, d1 - ga - na))``, with
  ``room = max(0, maximum - G - N)``.

``S(x) = floor(x * s / 65,536)`` scales a request by the group's scale ``s``,
from 0 to 65,536. Poll, fixed and assured words are never scaled, and every
word above them is. A probe into a group whose yellow depth is at or above
its upper threshold (``s = 0``) therefore adds nothing beyond the ID's
budgets. An inactive ID has ``G = N = B = 0``.

A guaranteed grant of ``g`` words is split in the order poll, fixed, assured:
``gq = min(g, q)``, ``gf = min(g - gq, bf)`` and ``ga' = g - gq - gf``. The
budgets after the pass are ``bf - gf`` and ``ba - ga'``, whether or not the
map is selected at the deadline. Words that the ID receives in the
non-assured, best-effort and fill steps never change its budgets.

A profile row is staged and reaches the table at an apply, and the pass of
the apply's frame uses it (see Shadow registers and commit). It leaves the
budgets as they are, so a changed ``fixed`` or ``assured`` opens at the start of the ID's next
interval.

Congestion scaling
~~~~~~~~~~~~~~~~~~

Each congestion group has a scaling row with a lower threshold ``Lo`` and an
upper threshold ``Up`` in bytes. The pass of frame ``N`` uses the group's
yellow depth ``Y`` sampled in the frame's first cycle ``F = 38,880 N``. ``Y``
counts every yellow or re-marked red frame of the group admitted at
``A <= F - 1`` whose first beat was not accepted on the uplink at
``U <= F - 2``. The scale is:

- ``s = 65,536`` when ``Up = 0`` (scaling off) or ``Y <= Lo``;
- ``s = 0`` when ``Y >= Up``;
- otherwise ``s = floor((Up - Y) * K / 65,536)`` with
  ``K = floor(2^32 / (Up - Lo))``.

``K`` is 33 bits wide and is computed when the row is staged (see Shadow
registers and commit). A row with ``Up > 0`` and ``Up <= Lo`` is staged but
not written. Its ``TBL_CMD`` write gets OKAY, and the mapper answers its
replay with an error, which sets ``STATUS.table_error``. The pass of the
apply's frame ``N`` uses the rows as the apply left them, with ``Y`` sampled
in cycle ``F``.

Serving order
~~~~~~~~~~~~~

Wherever the IDs of a port are served one after another, at the cut of the
guaranteed step, in the last sweep of a class step and in the fill, they are
taken in the serving order of the map frame ``M``. With ``rev(x)`` the index
``x`` with its ``log2(ALLOCS_PER_PORT)`` bits reversed and
``r = rev(M mod ALLOCS_PER_PORT)``, the ``k``-th ID served, for ``k = 0`` to
``ALLOCS_PER_PORT - 1``, is ``rev((r + k) mod ALLOCS_PER_PORT)``. The first
ID served is ``M mod ALLOCS_PER_PORT``. For 512 IDs and ``M = 3`` the order
starts 3, 259, 131, 387, 67.

The order places ID ``i`` at position ``rev(i)`` on a ring and starts at
position ``r``, which moves by half the ring from each even ``M`` to the next
and covers the ring evenly within a few frames, so the place of a few
low-index IDs in the order changes in every frame. Take
the IDs that compete in one sweep to be those with indices below ``a``, with
``2^(j-1) < a <= 2^j``. In every run of ``2^j`` map frames that starts at a
multiple of ``2^j``, each of them is served first in one or two frames of the
run, and last in one or two. When ``a = 2^j`` each takes every place in the
order exactly once in the run. An ID that is cut short only when it is served
last is therefore cut short in exactly one frame of such a run when
``a = 2^j``, and otherwise in one or two, against one or two for each of the
others.

Guaranteed step
~~~~~~~~~~~~~~~

The frame's room is ``C = W - Qw``, where ``W`` is the frame's words and
``Qw`` the quiet window's length when the map frame has one. Every terminal
that receives words needs one overhead of ``OH = guard + preamble +
delimiter`` words, and it is reserved in the order in which the guaranteed
words are served.

Each request is split into its first part ``h = q + bf`` (poll and fixed
words) and its assured part ``ga``. The parts are ordered by increasing
``frames_left``, and within one ``frames_left`` value every first part comes
before any assured part. A terminal's first part is the earliest part in this
order in which one of its IDs has words, and the load of a part is its words
plus ``OH`` for every terminal whose first part it is.

- If the loads of all parts sum to at most ``C``, every ID receives ``g = G``.
- Otherwise the map is clipped and ``IRQ_STATUS.clipped`` is set for the port.
  The cut is the first part (level ``f*``, first or assured) at which the
  running sum of the loads exceeds ``C``. When ``C`` is below zero this is
  the first part, whatever its load. IDs with ``frames_left < f*`` receive
  ``G`` and IDs with ``frames_left > f*`` receive 0. At level ``f*`` an ID
  receives its share of the cut part, added to ``h`` when the cut is in the
  assured parts. It receives no assured words when the cut is in the first
  parts.

The shares of the cut part are given from ``left``, which starts as ``C``
less the loads of the parts before the cut, or 0 when that is below zero.
The IDs of level ``f*`` are taken in serving order, each with ``x`` its words
in the cut part (``h`` or ``ga``). A terminal is open when its first part
comes before the cut or it was opened earlier in this order. An ID with
``x > 0``:

- on an open terminal receives ``min(x, left)``, and ``left`` falls by it;
- on a terminal that is not open, when ``left > OH``, opens the terminal,
  ``left`` falls by ``OH``, and the ID receives ``min(x, left)``, by which
  ``left`` falls again;
- otherwise receives nothing from the cut part.

An ID with ``x = 0`` receives nothing from the cut part. These guaranteed
grants form the fallback map. A terminal whose poll or fixed words are cut
away holds no overhead, so the words it would have taken stay with the IDs
served before it.

Non-assured and best-effort steps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The words left after the guaranteed step are ``L = C - sum(g) - n_g * OH``,
where ``n_g`` counts the terminals with an ID whose ``g > 0``. Overhead is
then reserved class by class. A terminal first appears in the non-assured
class when none of its IDs has ``g > 0`` and one has ``N > 0``, and in the
best-effort class when none has ``g > 0`` or ``N > 0`` and one has ``B > 0``.
When the map is not clipped, ``g = G`` for every ID and these are the
terminals without a guaranteed request.

The non-assured step shares ``R = L - n_N * OH`` words, where ``n_N`` counts
the terminals that first appear in the class, among the requests ``N``:

- If ``R <= 0`` no ID receives anything.
- If ``sum(N) <= R`` every ID receives ``n = N``.
- Otherwise two weighted rounds run. A round with ``R'`` words to share and
  ``Wt`` the sum of the weights of the IDs whose request is not yet met
  computes ``k = floor(R' * 65,536 / Wt)`` and adds
  ``min(N - n, floor(weight * k / 65,536))`` to every such ID. A round with
  ``Wt = 0`` adds nothing. The second round shares what the first left.
  Then a sweep in serving order gives each ID whose request is not met
  ``min(N - n, left)`` until nothing is left.

The best-effort step does the same with the requests ``B``, sharing
``R = (words left by the non-assured step) - n_B * OH``, with ``n_B`` the
terminals that first appear in the best-effort class. The words left by the
non-assured step are ``R - sum(n)`` when its ``R`` is positive, and ``R``
otherwise.

Fill step
~~~~~~~~~

Reservations of terminals that received nothing are released: the words left
for the fill are ``F = W - Qw - sum(g + n + b) - n_open * OH``, where
``n_open`` counts the terminals with granted words. The fill serves the
classes in order, in two sweeps in serving order. The first gives the
guaranteed and non-assured words still missing, ``u = (G + N) - (g + n)``.
The second gives what is still missing after the first,
``u = (G + N + B) - (g + n + b + f1)``, with ``f1`` the ID's words from the
first sweep. In each sweep, every ID with ``u > 0`` is served:

- when its terminal has granted words, from any step or an earlier fill
  item, ``f = min(u, max(0, F))`` and ``F`` falls by it;
- otherwise, only when ``F > OH``, the terminal is opened, ``F`` falls by
  ``OH``, then by ``f = min(u, F)``.

``F`` carries from the first sweep into the second. An ID left short by the
first sweep receives nothing in the second, because ``F`` is then zero or its
terminal stays closed, so the second sweep serves best-effort words. The words
of an ID after the fill are ``w = g + n + b + f1 + f2``.

The last open grant is the last ID in serving order whose words ``w`` are
above zero and below its ``maximum``. When any request is still not met after
the fill, ``(G + N + B) - w > 0`` for some ID, and ``F > 0``, the last open
grant grows by ``e = min(F, maximum - w)``.

The full map holds ``w + e`` words for every ID. When demand exceeds
capacity, the words left unallocated are ``F - e``.

Placement
~~~~~~~~~

A map starts with its quiet window when the frame has one:
``Qw = QUIET.length`` when ``QUIET.length > 0`` and
``(M - QUIET.phase) mod 2^QUIET.period_log = 0``, else ``Qw = 0``. Each
terminal with granted words gets one burst. Bursts follow in increasing
terminal number from word ``Qw``, back to back. A burst starting at word ``B``
is ``OH`` overhead words followed by its grants, in increasing allocation
index, back to back from ``B + OH``. Its expected delimiter word is
``D = B + guard + preamble``.

Handover
~~~~~~~~

Each port hands over the map for frame ``N + 2`` during frame ``N + 1``. The
first record is valid in cycle ``HANDOVER_CYCLE + 3`` of that frame, and the
rest follow as ``ready`` allows. The first record is the quiet-window record
(``quiet`` set, ``start`` 0, ``size = Qw``, possibly zero, ``alloc`` 0). The
grants follow in increasing start word, one record for each ID with words in
the map, so every record but the quiet record has ``size > 0``. The last
record has ``last`` set. Every record of a fallback map has ``fallback`` set.
The framer should accept the whole map before frame ``N + 2`` starts. After
reset, frames 0 and 1 have empty maps, and the map for frame 1 is handed over
in frame 0 as one quiet record of size 0.

The next handover starts in cycle ``HANDOVER_CYCLE`` of the frame, and a
handover that is still running then is cut. The port reads records at most
four ahead of the last one the framer accepted, and a cut stops the reading.
Records already read are still offered, none of them with ``last``, and the
next map follows from its quiet record, so records of two maps never
interleave. When ``ready`` was low in the eight cycles before the cut
(``HANDOVER_CYCLE - 8`` to ``HANDOVER_CYCLE - 1``), the framer receives
exactly the next four records of the cut map. A map whose last record has
already been read is not cut and ends with ``last`` as usual. A cut sets
``IRQ_STATUS.handover_cut`` for the port.

Deadline and fallback
~~~~~~~~~~~~~~~~~~~~~

At cycle ``DEADLINE`` of frame ``N`` the port selects the map for ``N + 2``
(a value above 38,280 acts as 38,280, so that the charges below finish in the
frame). A map counts as complete when its last record was written before that
cycle. When the full map is complete it is selected. Otherwise the fallback map is
selected and handed over marked, and ``IRQ_STATUS.pass_late`` is set for the
port. A map finished after the deadline is never handed over. If neither map
is complete, the port hands over an empty map marked fallback.

The selected map is what the demand tracker charges as granted.

Strobes and windows
~~~~~~~~~~~~~~~~~~~

During frame ``N + 2`` each burst of its map drives:

- ``tl_framer_burst_reset`` for one cycle at the first cycle of word
  ``B + STROBE_OFFSET``;
- ``tl_framer_burst_window`` during every cycle of words ``D - TOLERANCE``
  to ``D + TOLERANCE``, with ``tl_framer_burst_terminal`` set to the burst's
  terminal. Where the windows of neighbouring bursts overlap, the later burst's
  window takes over from its first word.

Word ``w`` of a frame starting in cycle ``F`` occupies cycle ``F + w`` at
9.95328 Gb/s and cycles ``F + 4w`` to ``F + 4w + 3`` at 2.48832 Gb/s.
``tl_framer_rate_low`` gives the rate of the map of the current frame, so a
port switches rate at the first frame whose map was built at the new rate.
The quiet window drives neither strobes nor windows.

Demand
~~~~~~

In status-reporting mode the demand that the pass for frame ``N`` uses for an
ID is ``max(0, R - S)`` while the ID's report is fresh, and zero once it has
aged out. ``R`` is the last report for the ID presented at the port before
frame ``N`` started, ``t`` the frame in which it was sent, and ``S`` the data
words of the ID in the selected maps of frames ``t + 1`` to ``N + 1``, that
is its granted words less one report word for every grant that carries
``report_req``. A report presented during frame ``N``, including in the cycle
in which the pass reads the ID, is used from the pass of ``N + 1``. A report
received before ``init_done``, for a disabled ID or with an index at or above
``ALLOCS_PER_PORT`` is ignored and counted in ``REPORTS_IGNORED``. Before the
first report ``R`` is zero, so the demand is zero.

Reports age in epochs of 1,024 frames, epoch ``e`` holding frames
``1,024 e`` to ``1,024 e + 1,023``. A report presented in frame ``a`` is fresh
for the passes of the frames ``N`` with
``floor(N / 1,024) <= floor(a / 1,024) + 1``, and has aged out from the pass
of frame ``1,024 (floor(a / 1,024) + 2)`` on. A report is therefore used by at
least the 1,024 passes after it arrives and by at most 2,047. The age depends
on the arrival frame alone, so every new report starts fresh, and an ID whose
report has aged out asks for nothing until its next report is used. The
selected map of one frame holds at most 38,880 words, so ``S`` stays far below
2^32 while a report is fresh, and no wrap of a total can bring an aged report
back.

In traffic-monitoring mode the demand is the ID's estimate ``E``, which is
zero after reset, plus the probe in the first frame of the ID's interval (see
Map contents). The pass of frame ``N`` first updates ``E`` from frame
``N - 2``, using ``g``, the ID's data words in the selected map of frame
``N - 2`` (counted as for ``S``), and ``u``, its used words in that frame:

- when ``g = 0``, ``E`` is unchanged;
- when ``u > 0`` and ``u + IDLE_WORDS >= g`` (the grant was used and filled
  to within the port's idle count), ``E`` grows by ``monitor_step``,
  saturating at 2^32 - 1;
- otherwise ``E = u``.

The update is made by every pass for every enabled ID in traffic-monitoring
mode, suppressed or not, so an estimate falls to what an ID used, and grows
only while its grants are filled. Reports play no part in this mode.

Used words
~~~~~~~~~~

Used words are counted per grant, word by word. Every frame word (kind 0)
that the port takes counts one word for the allocation index and frame tag
carried by that word itself, and a word with ``sof`` set counts
``ENCAP_WORDS`` more. The used words ``u`` of an ID in frame ``f`` are the sum
over the words with its index and a tag naming ``f``, saturating at 65,535.

- A word presented in frame ``P`` names the latest frame ``f <= P`` with
  ``f mod 4 = frame_tag``. It counts for ``f`` when ``f`` is ``P`` or
  ``P - 1``, that is when it is presented no later than the last cycle of
  frame ``f + 1``, and it counts for no frame otherwise.
- An Ethernet frame that spans the grants of several frames counts each word
  in the frame of the grant that carried it. Its ``ENCAP_WORDS`` count once,
  in the frame named by its first word, with the ``ENCAP_WORDS`` value in
  force in the cycle that word is presented.
- Every word counts, whatever becomes of its frame: words of frames that are
  later dropped, words past ``MAX_LENGTH``, words of a frame closed as
  malformed and stray words with no frame open. Words presented while
  ``PORT_CTRL.enable`` is low and words with an index at or above
  ``ALLOCS_PER_PORT`` count for no ID.

Report words and delimiter words are not used words, and neither is the
report word of a grant, which ``g`` leaves out. A grant that carries only a
later part of an Ethernet frame is credited with no encapsulation words for
the header of its own fragment, so ``IDLE_WORDS`` should be at least the
encapsulation words of one fragment for IDs whose frames span grants.

Delimiter checks
~~~~~~~~~~~~~~~~

Delimiter reports are attributed by word. The bursts of a map, with expected
delimiter words ``D_0 < D_1 < ...``, divide the words after the quiet window
at the midpoints: burst ``k`` owns the words from ``floor((D_(k-1) + D_k) / 2) + 1``
(from ``Qw`` for the first burst) to ``floor((D_k + D_(k+1)) / 2)`` (to the
end of the frame for the last). A report inside the quiet window is a ranging
report, described below. Each burst records exactly one outcome:

- on time, when a report in its span lies within ``D +- TOLERANCE``;
- out of window, when its span holds reports but none on time;
- missing, when its span holds none.

The outcome is due in cycle ``T``, the last cycle of word
``hi + REPORT_LAG``, where ``hi`` is the last word of the span. A report counts
for the burst when it is presented at the port no later than cycle ``T - 1``,
and later reports are ignored. The tolerance, strobe offset and report lag of
a map are the register values at its deadline. The outcome reaches the
terminal row in cycle ``T + 5``.

An on-time outcome clears the terminal's fault count. Any other outcome is a
fault and adds one, up to 255. A fault that leaves the count at or above a nonzero
``FAULT_LIMIT`` suppresses the terminal, and ``IRQ_STATUS.delim_fault`` is set
for the port when a terminal becomes suppressed. An outcome that suppresses
the terminal in ``T + 5`` takes it out of every pass that starts after that
cycle (``P >= T + 6``, with ``P`` as in Grant path), and a pass that started
earlier still serves it. The suppression lasts until firmware clears the
terminal row, and the clear takes effect from the first pass that starts after
it reaches the row.

Drift
~~~~~

An on-time outcome also has an offset, the word of the burst's latest on-time
report minus ``D``. It lies between ``-TOLERANCE`` and ``+TOLERANCE``. The
terminal row keeps the offset of the terminal's last on-time outcome.

When ``DRIFT_LIMIT`` is not zero, an on-time outcome with
``|offset| >= DRIFT_LIMIT`` is a drift event. It sets the drift flag of the
terminal row until firmware clears the row, sets ``IRQ_STATUS.drift`` for the
port, and is queued in the port's drift queue with the terminal, bits 7:0 of
the burst's frame number and the offset. ``DRIFT_LIMIT`` is read in cycle
``T + 5``, and a read from cycle ``T + 6`` on finds the event in the queue.
When two events arrive in one cycle, the one of the earlier frame is queued
first.

Ranging reports
~~~~~~~~~~~~~~~

A delimiter report whose word lies in its frame's quiet window is queued in
the port's ranging queue with bits 14:0 of that frame's number and the word,
and sets ``IRQ_STATUS.ranging`` for the port. A report presented in cycle
``c`` is in the queue for reads from cycle ``c + 3`` on. Such a report
counts for no burst.

Event queues
~~~~~~~~~~~~

The drift queue and the ranging queue of a port hold 16 entries each.
Firmware reads the head through ``DRIFT_EVENT`` or ``RANGING_EVENT``. A read
returns the head as it stood in the AR handshake cycle, with bit 31 set, and
removes it. A read of an empty queue returns zero and removes nothing.

The queues never hold up the timeline. An event that finds its queue full is
dropped and counted in the dropped field of ``DRIFT_STATUS`` or
``RANGING_STATUS``, which wraps at 2^16. A dropped event still sets its
interrupt bit, and a dropped drift event still sets the row's drift flag.

Statistics
----------

The block keeps 64-bit counters per VLAN, per aggregate and per allocation
ID. They are read
and cleared a row at a time through a snapshot window, described under
Reading and clearing below. Every counter wraps at 2^64 and is zero when
``STATUS.init_done`` rises after reset.

Per-VLAN counters
~~~~~~~~~~~~~~~~~

Each VID has six counters: green bytes, green frames, yellow bytes, yellow
frames, red bytes and red frames. A frame is counted when its VLAN lookup at
``S`` finds a valid row. It adds its length ``L`` (FCS included) to the bytes
counter and one to the frames counter of its VID, in the color with which it
leaves the policer, after its aggregate (the final color ``f`` of
Hierarchical policing):

- green;
- yellow, which includes a red frame that is re-marked, because it leaves with
  DEI set;
- red, for a frame dropped by its policer's or its aggregate's ``red_drop``.

Admission does not change the color or the count. A frame refused by admission
is counted in its color here and also in ``ADMIT_DROPS``. Frames dropped by
the port checks (malformed, runt, oversize, FCS error, truncated, not a
member) and frames whose VLAN row is invalid are not counted per VLAN. They
appear only in the port counters and in ``VLAN_INVALID_DROPS``.

The update of a frame belongs to its admission cycle ``A``.

Per-aggregate counters
~~~~~~~~~~~~~~~~~~~~~~

Each aggregate has two counters, red bytes and red frames, in row
``128 * port + terminal``. A frame that its aggregate turned red (rule 7 of
Hierarchical policing) adds ``L`` to the bytes counter and one to the frames
counter of its aggregate, whether it is then dropped or re-marked. Like a
per-VLAN update, the update belongs to the frame's admission cycle ``A``.

Per-ID grant counters
~~~~~~~~~~~~~~~~~~~~~

Each allocation ID has two counters, granted words and frames with a grant, in
row ``512 * port + index``. They count the map that the port selects at its
deadline. A fallback map therefore counts what it granted, and a map that is
not selected counts nothing. Each grant record of the selected map adds
``size`` to the words counter of its ID and one to its frames counter. The
quiet record is not counted.

The map for frame ``N + 2`` is selected in cycle ``S`` of frame ``N``, the
first cycle whose frame cycle is at least ``min(DEADLINE, 38,280)``. Its
grant records are charged one per cycle in handover order. The record at
position ``k``, with 0 for the first record after the quiet record, is charged
in cycle ``S + 3 + k``, so a map of ``n`` grant records is complete in the
counters for a command written in cycle ``W >= S + 2 + n``. A map has at most
512 records, so this holds from frame cycle 38,794 of frame ``N`` at the
latest.

Reading and clearing
~~~~~~~~~~~~~~~~~~~~

Software writes the row number to ``STAT_INDEX`` and then writes ``STAT_CMD``
with the table in bits 1:0 (0 per-VLAN, 1 per-ID, 2 per-aggregate) and
``clear`` in bit 8. The
command written in cycle ``W`` copies the whole row into ``STAT_DATA0`` to
``STAT_DATA11``. With ``clear`` set it also sets the row to zero, in the same
operation, so no update falls between the copy and the clear. Counters appear
as 32-bit halves, low half first:

================ ====================== ====================== ======================
register         per-VLAN row           per-ID row              per-aggregate row
================ ====================== ====================== ======================
``STAT_DATA0``   green bytes 31:0       granted words 31:0      red bytes 31:0
``STAT_DATA1``   green bytes 63:32      granted words 63:32     red bytes 63:32
``STAT_DATA2``   green frames 31:0      frames 31:0             red frames 31:0
``STAT_DATA3``   green frames 63:32     frames 63:32            red frames 63:32
``STAT_DATA4``   yellow bytes 31:0      0                       0
``STAT_DATA5``   yellow bytes 63:32     0                       0
``STAT_DATA6``   yellow frames 31:0     0                       0
``STAT_DATA7``   yellow frames 63:32    0                       0
``STAT_DATA8``   red bytes 31:0         0                       0
``STAT_DATA9``   red bytes 63:32        0                       0
``STAT_DATA10``  red frames 31:0        0                       0
``STAT_DATA11``  red frames 63:32       0                       0
================ ====================== ====================== ======================

A command meets the updates of its own row by these rules, and a clear never
loses an update:

- per-VLAN row: a frame with ``A <= W + 4`` is in the snapshot, and a clear
  removes it from the row. A frame with ``A >= W + 5`` is counted after the
  command, so after a clear the row holds exactly those frames.
- per-aggregate row: as a per-VLAN row, a frame with ``A <= W + 4`` is in
  the snapshot and removed by a clear, and a frame with ``A >= W + 5`` is
  counted after the command.
- per-ID row: a charge in cycle ``c <= W`` is in the snapshot and removed by a
  clear. A charge in cycle ``c >= W + 1`` is counted after the command.

``STATUS.stat_busy`` is set from cycle ``W + 1`` until the snapshot is
complete. The data registers hold the new snapshot from the first cycle in
which ``stat_busy`` reads as zero, and their value while it is set is
undefined. A per-VLAN or per-aggregate command ends by cycle ``W + 5``, so
``stat_busy`` reads as zero from ``W + 6`` at the latest. A per-ID command waits while its port
charges other IDs, and ``stat_busy`` reads as zero from ``W + 517`` at the
latest. A command written before ``STATUS.init_done`` waits until the
counters are cleared.

A write of ``STAT_CMD`` gets SLVERR and does nothing when its row is out of
range or its table unknown: a per-VLAN row at or above 4,096, a per-ID row
whose port (``row / 512``) is at or above ``NUM_PORTS`` or whose index
(``row mod 512``) is at or above ``ALLOCS_PER_PORT``, a per-aggregate row at
or above ``128 * NUM_PORTS``, or table 3. While ``stat_busy`` is set, writes to
``STAT_INDEX`` and ``STAT_CMD`` get SLVERR and change nothing. Counter
commands and table commands are independent, and neither waits for the other.

Registers
---------

All registers are 32 bits. Fields not listed read as zero and ignore writes.

Global registers
~~~~~~~~~~~~~~~~

========== ====================== ======= ========== ===============================================================
address    name                   access  reset      fields
========== ====================== ======= ========== ===============================================================
``0x0000`` ``ID``                 RO      0x41534B31 block identifier
``0x0004`` ``STATUS``             RO      0          0 init_done, 1 table_busy, 2 table_error, 3 stat_busy
``0x0008`` ``FRAME_NUMBER``       RO      0          current frame number
``0x000C`` ``PASS_CYCLES``        RO      0          cycles from frame start to the last full map of the latest pass
``0x0010`` ``FREE_CELLS``         RO      NUM_CELLS  cells on the free lists
``0x0014`` ``IRQ_STATUS``         RW1C    0          see below
``0x0018`` ``IRQ_ENABLE``         RW      0          same bits as ``IRQ_STATUS``
``0x001C`` ``UPLINK``             RW      1          0 uplink_25g
``0x0020`` ``HANDOVER_CYCLE``     RW      36000      15:0 cycle of the handover, at most 38,000
``0x0024`` ``RESERVE_CELLS``      RW      768        12:0 cells held back from admission, below ``NUM_CELLS``
``0x0028`` ``COMMIT``             command 0          0 arm the apply; reads as zero
``0x002C`` ``COMMIT_STATUS``      RO      0          0 pending, 24:16 rows in the staged-write queue
``0x0040`` ``TBL_DATA0``          RW      0          row bits 31:0
``0x0044`` ``TBL_DATA1``          RW      0          row bits 63:32
``0x0048`` ``TBL_DATA2``          RW      0          row bits 95:64
``0x004C`` ``TBL_DATA3``          RW      0          row bits 127:96
``0x0050`` ``TBL_INDEX``          RW      0          15:0 row index
``0x0054`` ``TBL_CMD``            command 0          3:0 table, 8 write; a read returns the last command
``0x0080`` ``VLAN_INVALID_DROPS`` RO      0          frames dropped for an invalid VLAN row
``0x0084`` ``ADMIT_DROPS``        RO      0          frames refused by admission
``0x0088`` ``RED_DROPS``          RO      0          red frames dropped
``0x0100`` ``STAT_INDEX``         RW      0          15:0 counter row
``0x0104`` ``STAT_CMD``           command 0          1:0 table, 8 clear; a read returns the last command
``0x0110`` ``STAT_DATA0``         RO      0          snapshot bits 31:0
``0x0114`` ``STAT_DATA1``         RO      0          snapshot bits 63:32
``0x0118`` ``STAT_DATA2``         RO      0          snapshot bits 95:64
``0x011C`` ``STAT_DATA3``         RO      0          snapshot bits 127:96
``0x0120`` ``STAT_DATA4``         RO      0          snapshot bits 159:128
``0x0124`` ``STAT_DATA5``         RO      0          snapshot bits 191:160
``0x0128`` ``STAT_DATA6``         RO      0          snapshot bits 223:192
``0x012C`` ``STAT_DATA7``         RO      0          snapshot bits 255:224
``0x0130`` ``STAT_DATA8``         RO      0          snapshot bits 287:256
``0x0134`` ``STAT_DATA9``         RO      0          snapshot bits 319:288
``0x0138`` ``STAT_DATA10``        RO      0          snapshot bits 351:320
``0x013C`` ``STAT_DATA11``        RO      0          snapshot bits 383:352
========== ====================== ======= ========== ===============================================================

``IRQ_STATUS`` bits 3:0 are pass_late per port, 7:4 clipped, 11:8 delim_fault,
15:12 ranging, 16 vlan_invalid, 17 admit_drop, 18 red_drop, 19
report_ignored, 23:20 drift and 27:24 handover_cut. A bit is set by its event
and cleared by writing one. Bits of ports at or above ``NUM_PORTS`` stay zero
in ``IRQ_STATUS``, and in ``IRQ_ENABLE`` they hold what is written and have no
effect. ``STATUS.table_error`` is set when the owner of a table answers a
command with an error and cleared by the next command. Counters wrap at 2^32.

``UPLINK``, ``HANDOVER_CYCLE``, ``RESERVE_CELLS`` and the read-write port
registers are shadowed (see Shadow registers and commit): a read returns the
last value written, and the block uses it from the next apply. A frame in
progress on a port at the apply of a ``PORT_CTRL`` or ``MAX_LENGTH`` change
may see the old or the new value, and the order is free.

Port registers
~~~~~~~~~~~~~~

Port ``p`` has its registers at ``0x1000 + 0x100 * p``. Ports at or above
``NUM_PORTS`` are unmapped.

======== =================== ====== ======== =================================================
offset   name                access reset    fields
======== =================== ====== ======== =================================================
``0x00`` ``PORT_CTRL``       RW     1        0 enable, 1 rate_low
``0x04`` ``MAX_LENGTH``      RW     1522     13:0 bytes, 64 to 9,600
``0x08`` ``OVERHEAD``        RW     0x010304 7:0 guard, 15:8 preamble, 23:16 delimiter words
``0x0C`` ``WINDOW``          RW     0x0104   7:0 tolerance, 15:8 strobe offset in words
``0x10`` ``QUIET``           RW     0        2:0 period_log, 14:8 phase, 31:16 length in words
``0x14`` ``ENCAP_WORDS``     RW     0        7:0 encapsulation words per Ethernet frame
``0x18`` ``DEADLINE``        RW     34000    15:0 cycle of the pass frame, below 38,880
``0x1C`` ``FAULT_LIMIT``     RW     3        7:0 consecutive faults, 0 never suppresses
``0x20`` ``REPORT_LAG``      RW     64       15:0 words, at most 1,024
``0x24`` ``DRIFT_LIMIT``     RW     0        7:0 words, 0 turns drift events off
``0x28`` ``IDLE_WORDS``      RW     0        15:0 unused words of a filled grant
``0x40`` ``RUNT_DROPS``      RO     0        runts dropped
``0x44`` ``FCS_DROPS``       RO     0        FCS errors dropped
``0x48`` ``OVERSIZE_DROPS``  RO     0        oversize frames dropped
``0x4C`` ``MEMBER_DROPS``    RO     0        frames from a non-member VID dropped
``0x50`` ``MALFORMED_DROPS`` RO     0        malformed frames and stray words
``0x54`` ``TRUNCATED_DROPS`` RO     0        frames truncated for lack of cells
``0x58`` ``REPORTS_IGNORED`` RO     0        queue reports ignored, see Demand
``0x60`` ``DRIFT_EVENT``     RO     0        31 valid, 30:24 terminal, 23:16 frame number
                                             bits 7:0, 15:0 offset (two's complement),
                                             a read removes the event
``0x64`` ``DRIFT_STATUS``    RO     0        7:0 entries, 31:16 events dropped
``0x68`` ``RANGING_EVENT``   RO     0        31 valid, 30:16 frame number bits 14:0,
                                             15:0 word, a read removes the event
``0x6C`` ``RANGING_STATUS``  RO     0        7:0 entries, 31:16 reports dropped
======== =================== ====== ======== =================================================

Tables
~~~~~~

Tables are reached through ``TBL_DATA0`` to ``TBL_DATA3``, ``TBL_INDEX`` and
``TBL_CMD``. Writing ``TBL_CMD`` in cycle ``W`` starts one row read or write
and sets ``STATUS.table_busy`` until it completes. A write moves the data
registers into the row, and a read fills them from the row. After
``init_done``, ``table_busy`` reads as zero from cycle ``W + 6`` at the latest,
from ``W + 14`` for the policer and aggregate tables (2, 12, 13 and 14), from
``W + ALLOCS_PER_PORT + 3`` for a profile read and from
``W + ALLOCS_PER_PORT + 4`` for a demand read. The last two wait out the
request sweep of the allocation pass, which reads one port's IDs in
``ALLOCS_PER_PORT`` consecutive cycles. While a command is busy, writes to
``TBL_DATA0`` to ``TBL_DATA3``, ``TBL_INDEX`` and ``TBL_CMD`` get SLVERR. The
command gets SLVERR and does nothing when a command is still busy, when the
table number is unknown, when the index is at or above the table's size, or
when it writes a read-only table. The row's bit 0 is bit 0 of ``TBL_DATA0``.
Unused bits read as zero.

======== ================= ====================== ====== ==========================
number   table             rows                   access index
======== ================= ====================== ====== ==========================
0        membership        128 per port           RW     ``128 * port + terminal``
1        VLAN              4,096                  RW     VID
2        policer config    ``NUM_POLICERS``       RW     policer
3        queue admission   256                    RW     queue
4        group admission   32                     RW     group
5        queue scheduling  256                    RW     queue
6        profile           512 per port           RW     ``512 * port + index``
7        group scaling     32                     RW     group
8        demand            512 per port           RO     ``512 * port + index``
9        queue depth       256                    RO     queue
10       group depth       32                     RO     group
11       terminal          128 per port           RW     ``128 * port + terminal``
12       policer state     ``NUM_POLICERS``       RO     policer
13       aggregate config  128 per port           RW     ``128 * port + terminal``
14       aggregate state   128 per port           RO     ``128 * port + terminal``
======== ================= ====================== ====== ==========================

In builds with ``ALLOCS_PER_PORT`` below 512, profile and demand indices
``512 * port + index`` with ``index >= ALLOCS_PER_PORT`` are out of range.

Row formats, bit ranges inclusive:

membership
    47:0 ``range_lo`` 0 to 3, range ``k`` in bits ``12k + 11`` to ``12k``;
    95:48 ``range_hi`` 0 to 3, range ``k`` in bits ``48 + 12k + 11`` to
    ``48 + 12k``; 107:96 ``default_vid``; 110:108 ``default_pcp``.

VLAN
    11:0 policer, 19:12 queue, 24:20 group, 27:25 traffic class, 28
    ``remark_dei``, 29 ``remark_pcp``, 30 valid, 31 ``aggregate`` (police
    the frame in its terminal's aggregate as well). A write whose policer is at
    or above ``NUM_POLICERS`` gets SLVERR on ``TBL_CMD`` and leaves the row
    unchanged, whether or not the row is valid. Like the other SLVERR cases
    of ``TBL_CMD``, it leaves ``STATUS.table_error`` as it was.

policer config
    34:0 CIR, 69:35 PIR (bytes per cycle, 32 fractional bits), 93:70 CBS,
    117:94 PBS (bytes), 118 ``red_drop``, 119 ``color_aware``, 120 ``fill``
    (acts on the write, reads as zero).

aggregate config
    the policer config layout, with bit 119 ``enable`` in place of
    ``color_aware``: 34:0 CIR, 69:35 PIR, 93:70 CBS, 117:94 PBS, 118
    ``red_drop``, 119 ``enable``, 120 ``fill``.

queue admission
    3:0 ``green_alpha``, 7:4 ``yellow_alpha`` (the dynamic limit is
    ``free * 2^alpha / 16``), 28:8 ``green_thresh``, 49:29 ``yellow_thresh``
    (bytes).

group admission
    20:0 ``green_thresh``, 41:21 ``yellow_thresh`` (bytes).

queue scheduling
    13:0 quantum (bytes), 16:14 level.

profile
    15:0 ``monitor_step``, 31:16 ``maximum``, 47:32 ``non_assured`` (words per
    frame), 69:48 ``assured``, 91:70 ``fixed`` (words per service interval),
    99:92 weight, 105:100 phase, 108:106 ``interval_log`` (0 to 6, and 7 acts
    as 6 and reads back as 7), 113:109 group,
    120:114 terminal, 121 mode (0 status reporting, 1 traffic monitoring), 122
    enable.

group scaling
    20:0 lower, 41:21 upper yellow threshold (bytes).

demand
    31:0 last usable report ``R``, 63:32 words charged since its frame ``S``
    (modulo 2^32), 65:64 the report's frame tag, 97:66 the estimate ``E`` as
    the latest pass left it (a table read does not update it), 98 ``fresh``,
    set when the report in bits 65:0 has not aged out in the frame of the
    read (clear before the first report). A read returns the ``R`` and ``S``
    that the pass of the current frame uses (see Demand), so a report
    presented in frame ``N`` and a map selected at the deadline of frame
    ``N`` appear from frame ``N + 1``. Before the first report ``R`` is zero
    and ``S`` counts every data word charged before the current frame.

queue depth and group depth
    20:0 green bytes, 41:21 yellow bytes, 55:42 cells (queue depth only).

terminal
    7:0 fault count, 9:8 last outcome (0 none, 1 on time, 2 out of window, 3
    missing), 10 suppressed, 26:11 offset of the last on-time outcome (two's
    complement), 27 drift. Any write clears the row. The row is staged, and a
    write replayed as a command in cycle ``W`` clears it in cycle ``W + 1``; an
    outcome that reaches the row in that cycle lands on the cleared row.

policer state and aggregate state
    55:0 ``Tc``, 111:56 ``Tp``, 127:112 bits 15:0 of ``last``.

Meeting requests
----------------

Where two requests meet on one address or resource, the outcome is as follows.

============================================ =================================================
case                                         outcome
============================================ =================================================
report in the cycle its ID is read           used from the next frame's pass
VLAN row write and a lookup of that row      new row at ``S >= W + 3``, old row before
policer row and frames on that context       ops apply in cycle order, see Policing
consecutive frames on one context            each sees every earlier debit exactly
frame admitted as its queue's head leaves    release at ``U`` seen from ``A >= U + 4``,
                                             not at ``A <= U + 3``
admission and scheduler rows                 old or new within eight cycles, order free
register read and write in one cycle         the read returns the old value
table command while one is busy              SLVERR, nothing happens
event queue read and an event in one cycle   the read gets the head before the event, and the
                                             event takes the room the read frees
handover start while the last one runs       the running map is cut, see Handover
profile or group scaling row and a pass      staged, used by the pass of the apply's frame
COMMIT and the frame start                   written in ``W <= F - 3`` applies at ``F``, later
                                             at the next frame start
staging write followed by COMMIT             a row staged in any cycle before the ``COMMIT``
                                             write is replayed by its apply
write while a commit is pending              SLVERR, nothing happens (interrupt and counter
                                             window registers excepted)
staging write into a full queue              SLVERR, nothing staged
COMMIT while a table command is busy         SLVERR, nothing armed
replayed row and firmware access             none meet: writes that could are refused while
                                             pending, reads return the active value
replayed terminal row and an outcome         as a terminal row write in ``W_k``
reset during a replay                        rows not yet replayed are lost, see Shadow
                                             registers and commit
per-VLAN counter command and a frame         frame at ``A <= W + 4`` in the snapshot
per-ID counter command and a charge          charge at ``c <= W`` in the snapshot
counter command or index write while busy    SLVERR, nothing happens
counter read and counter update              counters are plain registers, see below
============================================ =================================================

The per-port and drop counters are read directly and a read returns the value
in the AR handshake cycle, including every event counted before it. The
64-bit per-VLAN and per-ID counters are read through their snapshot window,
with the rules given under Statistics.
