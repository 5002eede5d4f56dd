# Askeaton-DBA

Askeaton-DBA is the upstream half of an optical line terminal for a four-port
10-gigabit passive optical LAN. It parses, classifies, polices and buffers the
Ethernet frames of four PON ports and schedules them onto one 128-bit
AXI4-Stream uplink, and it computes a grant map for every port in every
125 µs frame. It is written in SystemVerilog for one clock at 311.04 MHz in
ASAP7.

```
          framer words, 4 ports                                     AXI4-Lite
                 |                                                      |
            +----v----+  descriptors  +---------+                  +----v----+
            | ask_ing |-------------->| ask_cls |                  | ask_csr |--> irq
            +-+--+--+-+               +----+----+                  +----+----+
      rows,   |  |  |                      | policer op                 | configuration bus
      cells   |  |  | reports              v                            v to every table
         +----v-+|  | delimiters      +---------+
         |ask_buf||  |                 | ask_pol |
         +--+---+|  |                 +----+----+
   egress   |    |  |                      | colour
   rows     |    |  |   reclaim       +----v----+  admit, pop, release  +---------+
            |    |  |  <--------------| ask_qm  |<--------------------->| ask_sch |--> AXI4-Stream
            +----+--+---------------->+---------+    read commands      +---------+    uplink
                 |  |
            +----v--+--+   +---------+   +---------+   +--------+
            | ask_dem  |-->| ask_map |<->| ask_dba |-->| ask_tl |x4 --> grant records,
            +----------+   +---------+   +---------+   +--------+      strobes, windows
```

## Documents

- `doc/spec.rst`: the block specification, with a note per unit in `doc/units/`.
- `doc/interface.rst`: ports, registers, tables and decision timing.
- `doc/design_review.rst`: the review findings and the tests that cover them.
- `doc/verification.rst`: the test plan and its status.
- `doc/coverage.rst`, `doc/formal.rst`, `doc/mutants.rst`: coverage, proofs and mutation testing.
- `doc/synthesis.rst`: constraints, synthesis results and timing.
- `sw/ask_regs.h`: the register map for software.
- `tools/README.rst`: which tool runs each step, and their versions.

## Building and testing

The test command is:

```
make lint test elab
```

CI runs it through `.ci/run` together with `make coverage`, `make formal` and
`make mutants`. The script starts `make ci-steps`, which runs the proofs, the
tests, coverage and mutants side by side under one make with as many job
slots as cores, so that the four share the cores without running more jobs
than there are. Lint and the synthesis front end run meanwhile, and each
step's result is counted on its own. Every make target used alone takes
`JOBS` parallel jobs, which defaults to the number of cores. `make test` and
`make coverage` start the longest tests first, in the order of
`dv/test_seconds.txt` (`make test-seconds` rewrites it from the last run).

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full build and the layout build, with the checkers; every waiver is in `rtl/lint_waivers.vlt` with its reason. `make format-check` (part of `make lint`) fails on every RTL file that `verible-verilog-format` with its default options would change |
| `make test` | unit and top-level tests on fixed seeds with assertions on, some from a random initial state |
| `make elab` | the synthesis front end reads the whole design at both sizes and refuses latches, combinational loops, undriven and multiply driven nets |
| `make coverage` | the same tests built with line and branch coverage, merged and reported per unit, with the cover points of the checkers |
| `make formal` | SymbiYosys proofs at small sizes, with their assertion twins run in simulation |
| `make mutants` | the mutation table of deliberate one-line test bugs, each applied to a copy and run against its test |
| `make synth` | synthesis and setup timing of the full build and the layout build (outside CI) |
| `make pnr` | synthesis and layout of each of the 13 blocks at the layout size, then of the whole layout build, with the stock OpenROAD flow, the results table, then the netlist checks (outside CI) |
| `make netlist-checks` | top-level tests and a reset from unknown values on the synthesized layout netlist, and the routed netlist of every block and of the top proved equal to its RTL (outside CI) |

The full build has four ports, 512 allocation IDs per port, 4,096 policers,
512 aggregates and 8,192 cells. The layout build (`rtl/ask_layout.f`) has one
port, 256 allocation IDs, 512 policers, 128 aggregates and 1,024 cells. `make pnr` lays out each of
the 13 blocks of the layout build whole, the three past 40,000 cells among
them, from one config (`pnr/config.mk`) and one SDC (`pnr/ask_unit.sdc`,
which gives each block the top's port budgets), and then the whole layout
build from the same config with the SDC of synthesis (`syn/ask_top.sdc`).
Tests that fail today are listed in `dv/known_failures.txt` and in the known
issues below, each with the result that its failure must give. They run and
are reported, and fail CI only when they end in any other result. The commands of
the simulator, synthesis, layout and equivalence tools are in `tools/`.

## Features that work today

Frame path:
- 802.1Q, 802.1ad (S-tag and C-tag, or S-tag alone) and untagged frames; the
  terminal's default VID and PCP; membership against four VID ranges per
  terminal; runt, oversize, FCS, malformed-stream and truncation drops with
  per-port counters. Runts never reach the buffer.
- Per-port frame slots every 16 cycles, a 4,096-entry VLAN table, and 4,096
  RFC 2698 policers (colour-blind and colour-aware, drop or re-mark of red)
  with lazy refill, 32 fractional bits, forwarding between back-to-back ops,
  configuration rows in maintenance slots and a refresh walk. A VLAN row that
  names a policer beyond the build is refused.
- Hierarchical policing: an aggregate trTCM for each terminal of each port
  (512, or 128 in the layout build) caps the sum of the terminal's VLANs. It
  is a second lane of the policer pipeline, in lockstep with the VLAN lane,
  with its own configuration and state RAMs, maintenance slots and refresh
  walk, and one colour stage decides both lanes, so the decision latency is
  unchanged. The aggregate is colour-aware with the VLAN's colour as its
  pre-colour (re-marked VLAN-red frames enter it as yellow), the final colour
  is the worse of the two, the aggregate is debited by its own colour and the
  VLAN by the final one, and a VLAN row's aggregate bit and the aggregate's
  enable choose which frames take it.
- A 1 MiB buffer in two 256-bit banks with per-bank free lists, cell chains,
  reclaim of bad and dropped frames through a list linked in the cells
  themselves, so no reclaim waits or is lost, and a prefetching egress reader
  that gets its bank at least every other cycle.
- Colour-aware admission over 256 queues and 32 congestion groups with green
  and yellow thresholds under a dynamic limit computed from admitted cells.
- Eight strict-priority levels over deficit round robin, a 10 or 25 Gb/s
  pacer, 128-bit AXI4-Stream beats with `tvalid` held from a frame's first
  beat to its last, and PCP and DEI re-marking.

Grant path:
- A frame timer from reset, 38,880 cycles a frame, with per-port rate of
  9.95328 or 2.48832 Gb/s.
- The allocation pass over all 2,048 IDs for four ports: fixed and assured
  budgets per service interval of 1 to 64 frames with phases and carry-over,
  the report-word poll, kept pending until a grant serves it, and the
  monitoring probe, scaled beyond the budgets; clipping by frames left in
  the interval, poll and fixed words before assured words, in a
  bit-reversed serving order that rotates every frame; guaranteed burst
  overhead reserved in serving order and the rest class by class;
  non-assured and best-effort requests shared in two weighted rounds and a
  sweep; release of unused reservations, a fill in class order and the
  extension of the last open grant; fallback
  maps of the guaranteed grants and full maps of every class; the deadline
  per port.
- Congestion scaling of non-assured and best-effort requests by each group's
  yellow depth at frame start, with the slope computed by a serial divider
  when the row is staged.
- Demand per ID from queue reports tagged with their send frame, which age
  out after 1,024 to 2,047 frames, or from traffic-monitoring estimates built
  from grants and the used words of each grant, word by word.
- Burst placement in terminal order after the quiet window, four map banks per
  port, the handover stream with last and fallback marks and a defined cut,
  burst-receiver strobes and expected-burst windows on the computed words at
  both rates, and delimiter checks with one outcome per burst, fault counts,
  suppression taken by each allocation pass at its start, drift offsets and
  events, and a ranging queue for reports in quiet windows.

Control:
- AXI4-Lite with all five channels, indirect access to every table over one
  configuration bus, per-port drop counters and interrupts.
- Shadow registers and a 256-row staged-write queue for the policer,
  aggregate, profile, group scaling and terminal tables. Writing `COMMIT` applies them at the next
  frame start: the shadows are copied in one cycle, the profile, group scaling
  and terminal rows are replayed in 4-cycle slots before the allocation pass
  starts, and the policer and aggregate rows in 16-cycle slots beside it. Scaling
  reciprocals are computed when a row is staged. Port rate,
  quiet window, burst overhead, uplink rate, demand mode, marking, red action,
  thresholds and profiles all change this way, and maps built at an old port
  rate are still honoured at it.
- 64-bit green, yellow and red byte and frame counters for every VLAN (by the
  final colour), red byte and frame counters for every aggregate of the
  frames it turned red, and granted-word and granted-frame counters for every
  allocation ID, read as a
  whole-row snapshot through an index window, with an optional clear.

## Release status

Release 1.0 was stated on the tree before hierarchical policing. This tree
is release 1.0 with hierarchical policing added (a per-terminal aggregate
lane in the policer, its tables, staged rows and counters), and with the
allocation pass taking every terminal's suppression once at its start. Every feature of
the specification is built and tested at the top level, CI passes, `make pnr`
passes on this tree (every block and the
whole layout build meet every layout criterion, every routed netlist is
proved to implement its RTL, and the synthesized netlist passes three
top-level cases and leaves reset with every control output known), and `make synth`
meets the clock in both builds. The known issues below hold no data
corruption, hang, starvation or missing feature. The release carries these
limits, each listed below with its reason:

- the map invariant is proved by composition at one port, two IDs and two
  terminals, and the bounded check of the whole engine (`formal-grant-map`)
  stays undecided and is listed in `dv/known_failures.txt`;
- the cell return bound is proved in open cycles, so it does not bound the
  time that the uplink's `tready` and the pacer hold rows back;
- the layout has no KLayout DRC or LVS, and the macros are timed at one
  typical corner;
- the worst path of synthesis still moves by 100 ps or more between trees,
  and the mapper's scaling unit, which was 29 ps short of the 320 ps design
  margin on the tree before, meets it on this tree only by 16 ps and 23 ps.

## Measured results

| figure | target | result | measured by |
|---|---|---|---|
| 64-byte frames on four ports at 9.95328 Gb/s through classifier and policer | no loss | 77.76 Mframes/s decided and 0 lost of 8,000 in both tests, spread over 64 contexts (`top-line-rate`) and on one context (`top-line-rate-one-context`) | `make test` (`top-line-rate`, `top-line-rate-one-context`) |
| allocation pass, all 2,048 IDs active, every class | within 30,000 cycles of frame start | 21,537 cycles at the top level after a full queue of 256 group scaling rows applied before the longest mix of steps (20,513 without the apply), every map full with `DEADLINE` at 30,000 (`top-commit-apply-worst`); 20,521 at both rates in the engine's own test of the two longest mixes (`unit-dba-worst`); 13,383 at 9.95328 Gb/s and 12,473 at 2.48832 Gb/s with maps clipped at the top level (`top-grant-pass-time`) | `make test` (`top-commit-apply-worst`, `unit-dba-worst`, `top-grant-pass-time`) |
| unallocated words when demand exceeds capacity | fewer than one burst overhead | 0 words in the worst of 70 over-subscribed maps, at both rates, with and without quiet windows, with released reservations and with one overhead left after the fill (12 maps with fill words, 9 with an extension); the test fails on copies of the design without the fill or without the extension | `make test` (`top-grant-unallocated`) |
| fixed and assured words, up to demand, in every service interval | every interval | 511 intervals of 1 to 16 frames on four ports (`top-grant-intervals-assured-short`), and 325 and 449 intervals of 1 to 64 frames on the layout build's port at the high rate (`top-layout-intervals-assured`) and the low rate (`top-layout-intervals-low-rate`), none short | `make test` (`top-grant-intervals-assured-short`, `top-layout-intervals-assured`, `top-layout-intervals-low-rate`) |
| fixed-point bucket against an ideal bucket after 2 ms, 64 kb/s to 10 Gb/s | within one byte | at most 1.33e-4 bytes (the peak bucket at 100 Mb/s) | `make test` (`unit-pol-accuracy`) |
| 64-byte frames on four ports at 9.95328 Gb/s through the VLAN and aggregate lanes | no loss | 77.76 Mframes/s decided and 0 lost of 8,000 in both tests, every frame on one VLAN context and each port's frames on one terminal's aggregate (`top-agg-line-rate`), and over 64 VLANs and 16 terminals a port (`top-agg-line-rate-many`) | `make test` (`top-agg-line-rate`, `top-agg-line-rate-many`) |
| VLAN and aggregate buckets at the top against an ideal bucket after 2 ms, 64 kb/s to 10 Gb/s | within one byte | at most 1.40e-4 bytes in each lane (at 300 Mb/s), over 22 contexts a lane at 11 rates, each rate as CIR and as PIR | `make test` (`top-agg-accuracy`) |
| uplink at 25 Gb/s, every frame length from 64 to 130 bytes, four ports writing at line rate | line rate, no gap inside a frame | the mean spacing of every length at most 0.010 cycles from the pacer's (8.354 against 8.361 cycles at 64 bytes), lowest 24.98 Gb/s at 83 bytes, jumbo mix at 1.0000 of line rate, no gap cycle | `make test` (`top-uplink-gapless`) |
| per-VLAN counters at line rate | no update lost | every counter equal to the model after four ports of back-to-back 64-byte frames, every colour and drop reason, with 4,108 frames counted and no row different (`top-stats-vlan`), and no snapshot different in 192 commands (`top-stats-race`) | `make test` (`top-stats-vlan`, `top-stats-race`) |
| setup slack at 311.04 MHz, ASAP7 slow corner | 0 ps or better | +303 ps full build and +308 ps layout build, both on a timeline's delimiter on-time compare; the five paths where the worst path used to move keep at least 320 ps, a tenth of the period, in both builds (mapper's scaling unit +336 / +343 ps, buffer +735 / +689 ps, policer +634 / +589 ps with both lanes, register block +647 / +640 ps, allocation engine's share divider +743 / +719 ps); the counters, with the shared counter bank of both frame tables, keep +742 ps in the full build and +701 ps in the layout build | `make synth` |
| lint | no warning, every waiver with its reason, RTL formatted with Verible | no warning from Verilator `-Wall` or slang on either build, every waiver in `rtl/lint_waivers.vlt` with its reason, all 71 RTL files as the formatter writes them | `make lint` |
| elaboration | no latch, combinational loop, undriven or multiply driven net | none at either size | `make elab` |
| tests | every test passes, backpressure, errors and reset under traffic, random initial state, assertions on | 207 of 207 unit and top-level tests pass, 24 of them for hierarchical policing | `make test` |
| line and branch coverage | 90% each, every cover point | 99.98% of lines (4,499 of 4,500), 99.7% of branches (1,782 of 1,788), every line and branch of the aggregate lane, its tables, the shared counter bank and the mapper's pass copy of the suppressed bits hit; all 69 cover points hit, counted over every instance; measured by the coverage step of `.ci/run` on this tree with the 26 runs that `make coverage-select` kept on the tree with hierarchical policing before the counter bank was shared, with the constant functions and unreachable arms excluded (see the coverage note) | `make coverage` |
| mutation table | every row killed, at most two waived | 57 rows: 56 killed, M19 waived as equivalent (M39 left the table when its line left the mapper); the fifth draw added M55 to M64 from the lines of hierarchical policing, and M62 first survived, until a directed test of the aggregate counter rows was added | `make mutants` |
| cell conservation proof | proved at small size | proved unbounded by 1-induction at 4 cells, frames of up to 2 cells and 2 queues, with the buffer, its reclaim path and the queue manager's frame lists, the return bound included: a released cell is back on a free list within 64 open cycles, those in which the scheduler holds back no row that the reader offers (57 passes and 56 fails on copies), against a scheduler stand-in that may hold rows back for any time and whose other rules `ask_qm_check` and `ask_sch_check` assert on the real scheduler in every top-level test | `make formal` (`formal-cells-prove`, `formal-cells`) |
| map invariant proof | proved at small size | proved by composition at one port, 2 IDs and 2 terminals, `frames_left` 1, requests up to 7 words, overhead up to 3 words and frames of 10 and 40 words: the cut, the guaranteed sweep, the fill, the round divider and the class steps of the share by k-induction on their own units, the engine's own logic (pass sequencer, request sweep, request store, tally unit) by k-induction against stand-ins that keep only what those proofs guarantee, and placement by k-induction over any number of maps with grants up to 15 words; every assumption of a unit proof is asserted by another proof, except two rules of the share's stand-in in the engine proof (its busy timing and its wait for placement), taken from its RTL (see the formal note); the whole-engine bounded check is undecided within 480 s | `make formal` (`formal-grant-map-cut`, `-sweep`, `-fill`, `-divide`, `-share`, `-engine`, `-place`, `formal-grant-map`) |
| layout at the layout size, each block whole and the whole layout build | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | all 13 blocks and the top meet every criterion on this tree (table below; `map` and the top were laid out on this tree, the 12 other blocks by `make pnr-units` on the tree just before the mapper change, whose RTL of those blocks is the same), the top in its first run: no DRC violation, no unrouted net, WNS and TNS 0 at both corners; worst setup slack at WC +214.4 ps among the blocks (`dem`, on a port budget) and +514.7 ps in the top, worst hold slack at BC +11.7 ps among the blocks (`dba`) and +14.4 ps in the top (inside the buffer's reclaim path); `map` +585.6 ps setup and +34.4 ps hold, in its second layout after its hold repair was given the buffer's uncapped pass | `make pnr-units`, `make pnr-map`, `make pnr-top`, `make pnr-table` |
| synthesized layout netlist | one top-level test passes, every control output known after reset from X | frames (`random_short`), grants (`grant_report_sweep`) and both together (`modes_random`) pass on the 357,098-cell netlist of this tree, and no control output is unknown in 40,000 cycles after reset; the routed netlists of the 13 blocks and of the top are proved equal to the RTL of this tree (14 of 14) | `make netlist-checks` as one target, the last step of `make pnr` |
| CI run time | ten minutes for `make lint test elab`, half an hour for the six targets | 23 minutes 13 s for `.ci/run` held to two cores (`taskset -c 0,1`, in a clean clone with an empty environment, with `make lint test elab` on the other six), with 241 checks passed and the listed `formal-grant-map` failed by its time-out; 8 minutes 19 s for `.ci/run` on 8 cores, with the same counts; 2 minutes 37 s for `make lint test elab` held to six cores beside that two-core run (207 tests) | `.ci/run` and `make lint test elab` in clean clones with an empty environment |

The layout of `make pnr` on this tree, as `make pnr-table` printed it (area in µm² with the macros, slack in ps, WNS and TNS 0 where every path meets; worst slacks and settings in the synthesis note):

| layout | cells | area | utilization | setup WC WNS / TNS | hold WC WNS / TNS | setup BC WNS / TNS | hold BC WNS / TNS | DRC | unrouted |
|---|---|---|---|---|---|---|---|---|---|
| `tl` | 116,956 | 18,274 | 51.6% | 0 / 0 | 0 / 0 | 0 / 0 | 0 / 0 | 0 | 0 |
| `dba` | 81,363 | 14,972 | 47.5% | 0 / 0 | 0 / 0 | 0 / 0 | 0 / 0 | 0 | 0 |
| `qm` | 62,364 | 14,748 | 50.0% | 0 / 0 | 0 / 0 | 0 / 0 | 0 / 0 | 0 | 0 |
| `map` | 52,389 | 10,400 | 53.3% | 0 / 0 | 0 / 0 | 0 / 0 | 0 / 0 | 0 | 0 |
| `sch` | 32,586 | 5,641 | 49.8% | 0 / 0 | 0 / 0 | 0 / 0 | 0 / 0 | 0 | 0 |
| `dem` | 23,269 | 9,941 | 47.9% | 0 / 0 | 0 / 0 | 0 / 0 | 0 / 0 | 0 | 0 |
| `pol` | 41,640 | 22,227 | 29.0% | 0 / 0 | 0 / 0 | 0 / 0 | 0 / 0 | 0 | 0 |
| `stat` | 24,376 | 73,903 | 45.6% | 0 / 0 | 0 / 0 | 0 / 0 | 0 / 0 | 0 | 0 |
| `buf` | 23,719 | 49,459 | 46.4% | 0 / 0 | 0 / 0 | 0 / 0 | 0 / 0 | 0 | 0 |
| `csr` | 10,856 | 4,162 | 32.3% | 0 / 0 | 0 / 0 | 0 / 0 | 0 / 0 | 0 | 0 |
| `ing` | 8,666 | 3,983 | 31.8% | 0 / 0 | 0 / 0 | 0 / 0 | 0 / 0 | 0 | 0 |
| `cls` | 2,263 | 7,014 | 17.3% | 0 / 0 | 0 / 0 | 0 / 0 | 0 / 0 | 0 | 0 |
| `tl_timer` | 431 | 58 | 53.7% | 0 / 0 | 0 / 0 | 0 / 0 | 0 / 0 | 0 | 0 |
| `top` | 417,639 | 228,882 | 35.8% | 0 / 0 | 0 / 0 | 0 / 0 | 0 / 0 | 0 | 0 |

## Known issues

| item | reason |
|---|---|
| Setup timing | `make synth` meets the clock with 303 ps to spare in the full build and 308 ps in the layout build, both on a timeline's delimiter on-time compare, which was not given the 320 ps design margin, and the worst path still moves by 100 ps or more between trees whose RTL differs elsewhere (+166 ps and +280 ps on the two trees before hierarchical policing, +268 ps with it, and +247 ps with the shared counter bank, in the full build). The mapper's scaling unit keeps +336 ps and +343 ps on this tree, above that margin, but it has moved between +291 ps and +375 ps over the last five trees with its RTL unchanged, and was 29 ps short of it on the tree before; its group scale multiply ends in a ripple of full adders that no change has yet split. The per-aggregate counter add first came out at +63 ps in the layout build and was split at the RAM output, and the per-VLAN add now shares that split (see the statistics note). The synthesis tool's own layout estimate meets with only 21 ps and 7 ps. Hold timing and the fast corner are not run in synthesis; layout times both, and every block and the top meet after layout |
| Review case C13 (see the design review note) | kept as designed: the extension stops at the ID's maximum, so a map whose every ID is at its maximum can leave one overhead or more unallocated; such a map has no demand left to grant |
| Formal proof of the map invariants (`formal-grant-map`) | the invariant is proved by composition at one port, two IDs and two terminals, with `frames_left` 1 only, because the cut's proof covers that value alone. The tally store of each port and the interleaving of four ports are not proved. Some rules of the share's stand-in in the engine proof (its busy timing and its wait for placement) come from its RTL and the unit note, not from the share proof, and the share proof feeds guaranteed grants in index order where the engine rotates them. The share proof took 252 to 479 s alone in the runs that the formal note lists (123 s in the 2-core CI run of this tree) and has a limit of 1,200 s of its own, and its cover run does not reach a weighted round. The whole-engine bounded check stops after step 25 of the 190 steps of a full pass within its 480 s limit and is listed in `dv/known_failures.txt`; a shorter pass at small size would not help, because the round divider's 33 cycles follow the package's word width |
| Cover points on every checker instance | the coverage report adds each point up over every instance and build, and every point is hit. Per instance, `top-grant-drift-corners`, `top-grant-event-wrap` and `top-layout-event-wrap` drive the timeline cases on every port and at the layout size, `top-layout-pass-time` and `top-layout-report-sweep` hit the layout-size points of the allocation engine and demand tracker (each counted once alone with coverage), and three layout-size policer points cannot be reached at the top level (reasons in `dv/coverage/exclusions.txt`). `cover_drift_two_events` is hit on port 0 only. No count per instance was made of the full run |
| Cell conservation return bound (`formal-cells-prove`) | the bound counts open cycles, so it says nothing of how long `tready` and the pacer hold rows back, and a cell in the reader waits that long. The proof has one port. The ingress stand-in builds one frame at a time and does not hold the real ingress's spare cell between frames, and the decision stand-in takes one frame at a time. The decision path and the scheduler stay stand-ins in the proof |
| Reclaim rate | the walker returns one cell every two cycles on long chains (0.502 cells per cycle in `unit-buf-reclaim-rate`). Chains that wait are linked through their first cells, so none is lost, and the backlog test (`unit-buf-reclaim-backlog`) frees every cell again, but a faster walker would need a second one interleaved with the first (see the buffer note, Not built yet) |
| Drift and ranging corners | the wrap of the dropped drift-event count at 2^16 is tested on the timeline unit only (`unit-tl-drift-wrap`, 516 frames, 90 s of processor time in `make unit-tl-drift-wrap`), because a port queues at most 128 drift events a frame and the 512 frames it needs, about 20 million cycles, are beyond a top-level run. At the top level the model's drift count is not checked across its wrap. The ranging count's wrap, two drift events in one cycle, terminal clears meeting outcomes and reports in the last cycle before their outcome are tested at the top level (`top-grant-event-wrap`, `top-grant-drift-corners`) |
| Unallocated-word and service checks | on random loads the unallocated-word target catches a missing extension only where exactly one overhead is left; `top-grant-unallocated` catches copies of the design without the fill (56 failed checks) and without the extension (42) through its one-overhead loads on ports 2 and 3, and `top-grant-classes` fails on both copies. The fixed-and-assured service check was run against a copy of the design that never opens the assured budget, before the check was split by interval length, and found 95 of 1,201 intervals short. Intervals of 17 to 64 frames are checked on the layout build's one port only |
| Area | the demand tracker uses 188 register-file macros and keeps 16,384 per-ID flags in flops, because four of them change for every ID at a frame or epoch start and they are read in the request cycle; the timelines keep their burst tables, outcome state and terminal rows in flops because they are searched or compared across all terminals at once (see the unit notes). The buffer's RAMs pack a power of two entries to a register-file row; five or seven to a row in the returned-cell FIFOs would save 12 macros at the price of a divider by a constant in the address |
| CI run time | the tests still run twice, in the simulator for `make test` and under Verilator for `make coverage`, because the simulator counts no coverage (see the tools note, `tools/README.rst`). `make coverage` runs only the 26 tests that `make coverage-select` chose on an earlier tree, so a point that moves to a skipped test shows as a miss until the choice is made again. The proofs run one after another on 2 cores, and the whole-engine map check alone spends its 480 s limit, so they set the end of a 2-core run |
| Layout (`make pnr`) | every block and the top meet every criterion, but no KLayout DRC or LVS is run on the merged GDS (the RAM macros are empty cells in it), the macros are timed at their one typical corner at both WC and BC, and no signal integrity or on-chip variation is timed. The thinnest hold margins are +11.7 ps (`dba`) and +14.4 ps (top), just above the repair's margin of 10 ps (the top had +2.6 ps on the tree before, from the allocation engine's map write registers to a timeline's bank RAM). `map` met hold only in its second layout, once its hold repair took the buffer's macro margin and uncapped pass: the first stopped at the repair's buffer cap with the profile RAM's data pins 31.4 ps short at BC. `buf` leaves 220 pins above the library's slew limit at its hold buffers, the worst at 883 ps, and the top 61 pins at its rebuffers, the worst at 457 ps (slew is not a layout criterion). On the release tree the top routed clean in the fourth of four runs, after the pin columns of the register files were kept free of M5 and its macro halo raised to 12 um (the third run had left 3 violations at one pin column and the first 50, see the synthesis note); with three more macros for hierarchical policing it routed clean in the first run of each of its layouts with those settings, as it did on this tree |
| Netlist checks | the netlist tests run in two states without the checkers, on the synthesized netlist rather than the routed one, and the reset run is idle (no frames, one grant record). The equivalence proof is one way (the netlist implements the RTL), and `tl`, `dba`, `qm`, `map`, `sch`, `csr`, `ing` and the top are proved with the RTL's unknown values as don't-care |
| Interface note figures not measured | the longest time that a table command keeps `STATUS.table_busy` set, the spare cell that each port takes from the free lists and the cells that the egress reader frees ahead of the uplink are stated from the RTL, and no test measures them. The tests look at `irq` two or more cycles after each change of `IRQ_STATUS` or `IRQ_ENABLE`, so none of them pins the one cycle that the note gives. The note does not say that an event sets its `IRQ_STATUS` bit even when a write of one clears that bit in the same cycle, nor that `irq` is low while `rst_n` is low, which is what the block does in both cases. `top-grant-handover-cut` works out the records of a cut map as those taken plus four, which would be wrong for a map cut before any record was read; none of its cases has one, and `top-grant-handover-stall` checks such cuts against the model |
| Hierarchical policing tests | the review case H3 names an existing admission-limit test with a stalled uplink, and no such test ran at the reset value of the reserve, so `top-agg-h3` is a new test of that case and `top-agg-yellow-flood` reruns the existing yellow flood, whose uplink is slow (15% ready) rather than stalled, with every frame in an aggregate. In the H1 case as the review gives it the VLAN with re-mark stays mostly green, because it is debited by the final colour, so `top-agg-h1` adds a second phase with that VLAN alone to drive re-marked frames into the aggregate; H2's aggregates have CIR equal to PIR, so it has no yellow frames. The accuracy test gives both lanes the same rates. The hierarchical policing tests run on the full build, except `top-layout-agg-line-rate`, `top-layout-regs` and `top-layout-commit`. The model does not follow refresh ops and the state checks compare 16 bits of `last`, which holds at the rates used but not at rates below about 20 kb/s over long idle times. `unit-pol-agg-clamp` relies on no aggregate refresh landing in the one maintenance slot between a time jump and the next frame, which holds for its seed (about 1 in 512 a jump otherwise). The policer's checker reads the lanes' internal signals by hierarchical reference from its binding on `ask_pol` |
