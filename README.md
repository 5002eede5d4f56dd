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
| `make lint` | Verilator `-Wall` and slang on the full build and the layout build, with the checkers; every waiver is in `rtl/lint_waivers.vlt` with its reason |
| `make test` | unit and top-level tests on fixed seeds with assertions on, some from a random initial state |
| `make elab` | the synthesis front end reads the whole design at both sizes and refuses latches, combinational loops, undriven and multiply driven nets |
| `make coverage` | the same tests built with line and branch coverage, merged and reported per unit, with the cover points of the checkers |
| `make formal` | SymbiYosys proofs at small sizes, with their assertion twins run in simulation |
| `make mutants` | the mutation table of deliberate one-line test bugs, each applied to a copy and run against its test |
| `make synth` | synthesis and setup timing of the full build and the layout build (outside CI) |

The full build has four ports, 512 allocation IDs per port, 4,096 policers and
8,192 cells. The layout build (`rtl/ask_layout.f`) has one port, 256
allocation IDs, 512 policers and 1,024 cells. Tests that fail today are listed
in `dv/known_failures.txt` and in the known issues below. They run and are
reported, but do not fail CI. Commands that name the simulator and the
synthesis tool are in `tools/`.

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
  suppression, drift offsets and events, and a ranging queue for reports in
  quiet windows.

Control:
- AXI4-Lite with all five channels, indirect access to every table over one
  configuration bus, per-port drop counters and interrupts.
- Shadow registers and a 256-row staged-write queue for the policer, profile,
  group scaling and terminal tables. Writing `COMMIT` applies them at the next
  frame start: the shadows are copied in one cycle, the profile, group scaling
  and terminal rows are replayed in 4-cycle slots before the allocation pass
  starts, and the policer rows in 16-cycle slots beside it. Scaling
  reciprocals are computed when a row is staged. Port rate,
  quiet window, burst overhead, uplink rate, demand mode, marking, red action,
  thresholds and profiles all change this way, and maps built at an old port
  rate are still honoured at it.
- 64-bit green, yellow and red byte and frame counters for every VLAN, and
  granted-word and granted-frame counters for every allocation ID, read as a
  whole-row snapshot through an index window, with an optional clear.

## Measured results

| figure | target | result | measured by |
|---|---|---|---|
| 64-byte frames on four ports at 9.95328 Gb/s through classifier and policer | no loss | 77.76 Mframes/s decided, 0 lost of 8,000, spread over 64 contexts and on one context | `make test` (`top-line-rate`, `top-line-rate-one-context`) |
| allocation pass, all 2,048 IDs active, every class | within 30,000 cycles of frame start, with any apply | 21,537 cycles at the top level after a full queue of 256 group scaling rows applied before the longest mix of steps (20,513 without the apply), every map full with `DEADLINE` at 30,000; 20,521 at both rates in the engine's own test of the two longest mixes; 13,383 at 9.95328 Gb/s and 12,473 at 2.48832 Gb/s with maps clipped at the top level | `make test` (`top-commit-apply-worst`, `unit-dba-worst`, `top-grant-pass-time`) |
| unallocated words when demand exceeds capacity | fewer than one burst overhead | 0 words in the worst of 71 over-subscribed maps, at both rates, with and without quiet windows and with released reservations (6 maps with fill words, 1 with an extension) | `make test` (`top-grant-unallocated`) |
| fixed and assured words, up to demand, in every service interval | every interval | 1,201 intervals of 1 to 64 frames, none short, 148 of 288 maps clipped | `make test` (`top-grant-intervals-assured`) |
| fixed-point bucket against an ideal bucket after 2 ms, 64 kb/s to 10 Gb/s | within one byte | at most 1.3e-4 bytes | `make test` (`unit-pol-accuracy`) |
| uplink at 25 Gb/s, every frame length from 64 to 130 bytes, four ports writing at line rate | line rate, no gap inside a frame | every length within 0.01 cycles of the pacer's spacing (8.354 cycles at 64 bytes), lowest 24.98 Gb/s at 83 bytes, jumbo mix at line rate, no gap | `make test` (`top-uplink-gapless`) |
| per-VLAN counters at line rate | no update lost | every counter equal to the model after four ports of back-to-back 64-byte frames, every colour and drop reason | `make test` (`top-stats-vlan`, `top-stats-race`) |
| setup slack at 311.04 MHz, ASAP7 slow corner | 0 ps or better | -142 ps full build (demand read), -13 ps layout build (mapper's best-effort choice); the allocation engine has 204 ps and 300 ps to spare | `make synth` |
| line and branch coverage | 90% each, every cover point | 99.9% of lines (4,360 of 4,364), 99.5% of branches (1,725 of 1,734); all 64 cover points hit, counted over every instance | `make coverage` |
| mutation table | every row killed, at most two waived | 48 rows: 46 killed, M19 and M39 waived as equivalent | `make mutants` |
| cell conservation proof | proved at small size | not proved: PDR undecided within 480 s; bounded to depth 19 at 4 cells and 2 queues with the queue manager's frame lists | `make formal` (`formal-cells-prove`, `formal-cells`) |
| map invariant proof | proved at small size | placement part bounded to depth 23 (one full map) at 2 IDs and 2 terminals; room part, with every class, undecided within 480 s | `make formal` (`formal-grant-map-place`, `formal-grant-map`) |
| CI run time | ten minutes for `make lint test elab`, half an hour for the six targets | 42 minutes for `.ci/run` on an 8-core machine, 315 core-minutes in all; `make test` alone about 30 minutes (163 tests, 169 core-minutes), `make coverage` 93 core-minutes of runs; on 2 cores this would take about 160 minutes | `.ci/run` in a clean clone, 8 cores, with one other job on the machine for part of the run |

## Known issues

| item | reason |
|---|---|
| Setup timing | `make synth` misses the clock by 142 ps in the full build on the demand read path (slot select and forwarding into `dem_map_demand`), -46 ps in the run before, and by 13 ps in the layout build on the mapper's best-effort choice, +13 ps in the run before. The demand unit did not change since a run in which its path had 290 ps of slack, so the tool's result moves between runs. Hold timing and the fast corner are not run |
| Review case C13 (see the design review note) | kept as designed: the extension stops at the ID's maximum, so a map whose every ID is at its maximum can leave one overhead or more unallocated; such a map has no demand left to grant |
| Formal proof of the map invariants (`formal-grant-map`) | the room part, which runs the whole engine with requests in every class, is undecided: the bounded check stops near the first grant handed to placement, far short of the 190 steps of a full pass, within its 480 s limit; listed in `dv/known_failures.txt`. The placement part passes only as a bounded check of one map at 2 IDs, 2 terminals and 2-bit grants. Both parts' assertions pass in their twin runs in the simulator and in Verilator |
| Cover points on every checker instance | the coverage report adds each point up over every instance and build, and every point is hit. Per instance, `top-grant-drift-corners`, `top-grant-event-wrap` and `top-layout-event-wrap` drive the timeline cases on every port and at the layout size, `top-layout-pass-time` and `top-layout-report-sweep` hit the layout-size points of the allocation engine and demand tracker (each counted once alone with coverage), and three layout-size policer points cannot be reached at the top level (reasons in `dv/coverage/exclusions.txt`). `cover_drift_two_events` is hit on port 0 only. No count per instance was made of the full run |
| Cell conservation proof (`formal-cells-prove`) | undecided: PDR finds no result within its 480 s limit and the harness has no helper invariants for k-induction; the bounded check (`formal-cells`) reaches depth 19 with the buffer and the queue manager's frame lists, while the decision path and the scheduler stay stand-ins; listed in `dv/known_failures.txt` |
| Reclaim rate | the walker returns 0.5 cells per cycle on long chains, which meets the plan's rate with no margin |
| Drift and ranging corners | the wrap of the dropped drift-event count at 2^16 is tested on the timeline unit only (`unit-tl-drift-wrap`, 516 frames, 90 s of processor time in `make unit-tl-drift-wrap`), because a port queues at most 128 drift events a frame and the 512 frames it needs, about 20 million cycles, are beyond a top-level run. At the top level the model's drift count is not checked across its wrap. The ranging count's wrap, two drift events in one cycle, terminal clears meeting outcomes and reports in the last cycle before their outcome are tested at the top level (`top-grant-event-wrap`, `top-grant-drift-corners`) |
| Unallocated-word and service checks | `top-grant-unallocated` failed on a copy of the design without the fill and on one without the extension, through its released-reservation loads on ports 0 and 1. Those copies were taken from the design before the fixes of review cases C1, C8 and C15 and run with the grant model of that time; on the current design the test sees fill words in 6 maps and an extension in only 1, and it was not run again against copies of the current fill. The directed R10 check in `top-grant-classes` also fails on a copy without the extension. The fixed-and-assured service check of `top-grant-intervals-assured` was run against a copy of the design that never opens the assured budget and found 95 of 1,201 intervals short |
| Area | the demand tracker uses 288 register-file macros and the waiting reclaim list 64; the link RAM and free-list FIFOs use two-port register-file macros at 12 or 13 of 64 bits; the four timelines keep burst tables in flops |
| CI run time | `.ci/run` takes 42 minutes on 8 cores, over the half hour aimed at, and its 315 core-minutes would take about 160 minutes on a 2-core machine, over the 120 that CI allows there. The tests run twice, once in the simulator for `make test` and once under Verilator for `make coverage`, because the simulator counts no coverage (see `tools/README.rst`), and `top-grant-intervals-assured` alone takes about 19 processor-minutes |
| Long test | `top-grant-intervals-assured` runs 2.8 million cycles, about 10 to 27 minutes depending on machine load. It starts first in `make test`. It is not split into shorter runs: each 64-frame interval needs 64 frames of the whole block, and nearly all of its time is spent simulating the design, not in the testbench |
| Layout, equivalence and netlist simulation (`make pnr`) | not set up; the layout build is 330,504 cells after synthesis, so it will be laid out unit by unit |
