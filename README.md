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

CI runs it through `.ci/run`, then `make coverage`, `make formal` and
`make mutants`.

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
  configuration rows in maintenance slots and a refresh walk.
- A 1 MiB buffer in two 256-bit banks with per-bank free lists, cell chains,
  reclaim of bad and dropped frames, and a prefetching egress reader.
- Colour-aware admission over 256 queues and 32 congestion groups with green
  and yellow thresholds under a dynamic limit computed from admitted cells.
- Eight strict-priority levels over deficit round robin, a 10 or 25 Gb/s
  pacer, 128-bit AXI4-Stream beats and PCP and DEI re-marking.

Grant path:
- A frame timer from reset, 38,880 cycles a frame, with per-port rate of
  9.95328 or 2.48832 Gb/s.
- The allocation pass over all 2,048 IDs for four ports: the fixed class with
  service intervals of 1 to 64 frames, phases, carried-over budgets and the
  report-word poll; clipping by frames left in the interval from a rotating
  index; fallback and full maps; the deadline per port.
- Burst placement in terminal order after the quiet window, four map banks per
  port, the handover stream with last and fallback marks, burst-receiver
  strobes and expected-burst windows on the computed words at both rates, and
  delimiter checks with one outcome per burst, fault counts and suppression.
- Demand per ID from queue reports tagged with their send frame.

Control:
- AXI4-Lite with all five channels, indirect access to every table over one
  configuration bus, per-port drop counters and interrupts.

## Measured results

| figure | target | result | measured by |
|---|---|---|---|
| 64-byte frames on four ports at 9.95328 Gb/s through classifier and policer | no loss | 77.76 Mframes/s decided, 0 lost of 8,000, spread over 64 contexts and on one context | `make test` (`top-line-rate`, `top-line-rate-one-context`) |
| allocation pass, all 2,048 IDs active | within 30,000 cycles of frame start | 9,617 cycles at 9.95328 Gb/s, 9,605 at 2.48832 Gb/s | `make test` (`top-grant-all-ids`) |
| fixed-point bucket against an ideal bucket after 2 ms, 64 kb/s to 10 Gb/s | within one byte | at most 1.3e-4 bytes | `make test` (`unit-pol-accuracy`) |
| 64-byte frames at 25 Gb/s uplink | line rate, 8.36 cycles apart | 8.36 cycles apart (20.90 at 10 Gb/s) | `make test` (`top-uplink-rate`) |
| unallocated words when demand exceeds capacity | fewer than one burst overhead | not measured: only the fixed class is built | |
| setup slack at 311.04 MHz, ASAP7 slow corner | 0 ps or better | +95 ps full build, +66 ps layout build | `make synth` |
| line and branch coverage | 90% each | 99.9% of lines, 99.4% of branches, every cover point hit | `make coverage` |
| mutation table | every row killed, at most two waived | 29 killed, 1 waived as equivalent | `make mutants` |
| cell conservation proof | proved at small size | bounded to depth 20 at 8 cells | `make formal` (`formal-cells`) |
| map invariant proof | proved at small size | undecided within 480 s | `make formal` (`formal-grant-map`) |

## Known issues

| item | reason |
|---|---|
| Assured, non-assured and best-effort classes, congestion scaling, release and fill steps | not built; maps carry the fixed class and its polls only, so the unallocated-word target is not measured |
| Traffic-monitoring demand estimates | not built; used-word events are counted by the parser but not used |
| Shadow registers and commit at a frame boundary | not built; register and table writes take effect at once |
| 64-bit per-VLAN statistics and per-ID grant counters with their snapshot window | not built |
| Formal proof of the map invariants (`formal-grant-map`) | undecided: the bounded check does not finish the first step at which a map completes within its 480 s limit; listed in `dv/known_failures.txt` |
| Cover points on every checker instance | each point is hit, but the layout-size checkers of the policer, timeline, allocation engine and demand tracker and the timeline checkers of ports 1 to 3 miss some of theirs, because no test sends delimiter faults on those ports or runs long enough at the layout size |
| Cell conservation proof | bounded at depth 20 on the buffer alone, with the queue manager and decision path as stand-ins; no unbounded proof |
| Reclaim rate | the walker returns 0.5 cells per cycle on long chains, which meets the plan's rate with no margin; chains wait in a shared queue sized for the worst backlog derived from the interface's traffic bounds, which nothing enforces beyond an assertion |
| Uplink bank conflicts | minimum frames leave at line rate in the tests, but frames of other lengths whose row writes fill one bank for more than about five cycles can still delay a first beat, because the selection rule leaves the reader little time to fetch the first row |
| Area | the link RAM and free-list FIFOs use two-port register-file macros at 12 or 13 of 64 bits; the demand tracker uses 144 register-file macros and about 10,000 flag flops; the four timelines keep burst tables in flops |
| Handover cut | a handover still running when its bank is reused for a later map is cut without a last record; no test covers it |
| Policer index at small sizes | a VLAN row naming a policer at or above `NUM_POLICERS` uses the index modulo `NUM_POLICERS`; the interface note does not define it |
| Timing margins | the worst paths (policer product sum, allocation engine cut scan) meet the clock by 66 to 95 ps, and the margins move between synthesis runs; hold timing and the fast corner are not run |
| Layout, equivalence and netlist simulation (`make pnr`) | not set up; the layout build is 233,107 cells after synthesis, so it will be laid out unit by unit |
