ask_buf: shared cell buffer
===========================

ask_buf holds every frame between ingress and the uplink. The buffer is
``NUM_CELLS`` cells of 128 bytes (8,192 at full size, 1,024 in the layout
build), each cell four 256-bit rows. Cell ``c`` lives in data bank ``c[0]`` at
rows ``{c >> 1, row}``. Each bank is a one-port RAM that does one access a
cycle. Frames are chains of cells linked through a link RAM. The unit hands
out cells to the ingress ports, takes their row writes, walks and frees the
chains of bad or dropped frames, and reads good frames back out toward the
scheduler.

The unit has no configuration table, so it takes no part in the table clear
after reset.

Ports
-----

=============================== ====== ================================================
signal                          dir    meaning
=============================== ====== ================================================
``ing_buf_cell_req_valid[p]``   in     port ``p`` wants a cell, held until answered
``ing_buf_cell_req[p]``         in     ``first``, ``prev_cell`` to link from, preferred ``bank``
``buf_ing_cell_rsp_valid[p]``   out    one-cycle answer
``buf_ing_cell_rsp[p]``         out    ``none`` or ``cell_index``
``ing_buf_row_valid[p]``        in     row write, held until ready
``buf_ing_row_ready[p]``        out    the write is taken this cycle
``ing_buf_row[p]``              in     ``cell_index``, ``row``, 256-bit ``data``
``ing_buf_reclaim_valid[p]``    in     one-cycle pulse, a chain to free
``ing_buf_reclaim[p]``          in     ``first_cell``, ``cell_count``
``qm_buf_reclaim_valid``        in     the same from the queue manager
``qm_buf_reclaim``              in     ``first_cell``, ``cell_count``
``sch_buf_read_valid``          in     read command, held until ready
``buf_sch_read_ready``          out    command taken
``sch_buf_read``                in     ``first_cell``, ``length`` in bytes
``buf_sch_row_valid``           out    row present, held until ready
``sch_buf_row_ready``           in     scheduler takes the row
``buf_sch_row``                 out    ``last``, 256-bit ``data``
``buf_csr_free_cells``          out    cells on both free lists
=============================== ====== ================================================

Normal operation
----------------

Free lists
~~~~~~~~~~

Each bank has its own free list. Cells that have never been used come from a
counter, so every cell is free after reset without a walk. Returned cells go
into a FIFO in a 1R1W RAM. A four-entry prefetch queue in flops sits in front
of both sources and is refilled at one cell a cycle, so allocation never waits
on a RAM read. When the FIFO RAM is empty and no refill is landing, a returned
cell skips the RAM and goes straight into the prefetch queue. This keeps a
nearly empty list from stalling allocation for the three cycles of the RAM
path.

``buf_csr_free_cells`` counts every cell on a list, the prefetched ones
included. It rises in the cycle after a cell is returned and falls in the cycle
after it is handed out.

Allocation
~~~~~~~~~~

The allocator answers one request a cycle. Ports are served round robin among
those that can be answered now:

- the preferred bank has a prefetched cell, which is taken;
- the preferred list is empty and the other bank has a prefetched cell, which
  is taken;
- both lists are empty, and the answer is ``none``.

A port whose preferred list holds cells that are still on their way into the
prefetch queue is skipped for that cycle, so that it does not hold up the
others. When ``first`` is clear, the link of ``prev_cell`` is written with the
new cell in the cycle of the answer.

For the first cell of a frame (``first`` set), an odd port's preferred bank is
the opposite of the one it asks for. The upstream frames of all ports are
aligned, and ports that receive minimum frames in step would otherwise write
all their rows into one bank together. Split over both banks, each bank is
busy for four cycles at a time, so the reader needs its turn on a bank less
often. Later cells of a chain still alternate banks as the port asks.

Row writes
~~~~~~~~~~

Each bank takes one access a cycle. Ports that want the same bank are served
round robin, and a write is written into the bank in the cycle of its
handshake. A write wins over the reader, except in the cycle after a write has
held the reader off that bank: then the reader takes its turn and every write
to the bank waits. The reader therefore gets the bank in at least one of any
two cycles in which it wants it. ``buf_ing_row_ready`` is low while another
port writes the bank or the reader takes its turn. A row waits at most seven
cycles, for three other ports and four reader turns.

Reclaim
~~~~~~~

Each of the ``NUM_PORTS + 1`` sources has a four-entry queue. The heads of
these queues are moved round robin, one a cycle, into a list of waiting chains.
A pulse with ``cell_count`` zero is dropped at this move.

The list is kept in a 1R1W RAM of ``NUM_CELLS`` rows indexed by cell. The row
of a waiting chain's first cell holds the chain queued behind it, so appending
a chain writes the row of the tail's first cell. The head chain sits in a
register. When the walker takes the head, the row of its first cell is read,
and the next head arrives from the RAM in the following cycle, which is the
earliest cycle in which the walker can take another chain. A chain that finds
the list empty, or that arrives as the walker takes the last one, goes straight
into the head register.

The walker takes one chain at a time. A step returns the current cell to its
bank's free list and reads its link, and the link is registered before the
next step, so a chain moves at one cell per two cycles. The next chain loads
in the cycle of the last step, so single-cell chains go at one a cycle.

The walker has priority on the link RAM read port. It uses it at most every
other cycle, so the reader's prefetch waits at most one cycle.

Egress reader
~~~~~~~~~~~~~

Read commands go into a two-entry queue, so two frames can wait while a third
is being read. A command that arrives while the reader is idle and the queue is
empty skips the queue, and its first row is read from the bank in the cycle of
the command handshake. A frame has ``ceil(length / 32)`` rows. The reader
issues one row read a cycle in any cycle in which its three-entry output queue
has room for the row once the read in flight has landed, and it is granted the
bank (see Row writes). From the cycle after a cell becomes current, when the frame goes on
past it, the reader reads the cell's link. The last row of a cell is issued
only once the next cell is known, which is three cycles after the link read at
the latest, so reads go on across cells and banks without a gap. The next
frame's first row is read in the cycle after the previous frame's last row.

A row read into an empty output queue is offered on ``buf_sch_row`` straight
from the bank in the next cycle and is queued only when the scheduler does not
take it. The bank's read data thus reaches the scheduler's row queue through
two multiplexers and no flop.

A cell goes back to its free list in the cycle after its last needed row is
read from the bank. The return is held in a register for that cycle, so the
read command's path ends in the reader. When the return came straight from
the row read, the command ran on through the reader into the free lists'
counts, which was the full build's latest path in synthesis and missed setup
by 41.8 ps after layout. The reader's returns never wait. When the walker
returns a cell to the same bank in the same cycle, the walker holds its step
for a cycle.

Rows for the uplink
~~~~~~~~~~~~~~~~~~~

The uplink takes at most one beat a cycle, which is half a row. When the first
row of a frame is offered in cycle ``a``, row ``k`` is offered by cycle
``a + 2k`` unless the output queue and the scheduler's row queue are full,
because a write holds the reader off its bank for one cycle at most. A cell's
last row waits for the next link, but that link is read from the cycle after
the cell becomes current and is known three cycles after it at the latest
(four when the walker takes the link port first), which is no later than the
row's turn at half a row a cycle. The scheduler therefore never runs out of
rows inside a frame, at any frame length and with all ports writing at line
rate.

Reclaim backlog
~~~~~~~~~~~~~~~

The chain list cannot overflow, whatever the traffic. Every chain in the list
owns its first cell, which is in no other chain and on no free list until the
walker returns it, and the walker returns it only after it has taken the chain
off the list and read the chain's row. So the list never holds more than
``NUM_CELLS`` chains, and two waiting chains never share a row. Reclaims are
never dropped and never held back.

The source queues are emptied at one chain a cycle, and each source pulses at
most once every four cycles. The queue manager sends at most one pulse per
four cycles and a port at most one per frame, and a frame that takes a cell
is at least 15 words long, so all sources together stay below one pulse a
cycle and a source queue holds one or two chains. The checker still flags a
pulse into a full source queue.

The price is a list entry for every cell, two entries to a register-file
row, which comes to 32 macros at full size.

Pipeline
--------

Cycles are counted from the event in each row.

=========================== ===== ================================================
event                       cycle what happens
=========================== ===== ================================================
cell request seen           0     arbitration, bank choice, prefetch pop
                            1     ``buf_ing_cell_rsp_valid`` pulse, link write
row write handshake         0     row written into its bank
reclaim pulse               0     chain enters its source queue
                            1     moved into the chain list (head register when
                                  the list is empty)
                            2     walker loads the chain (when idle)
                            3     first cell returned, its link read
                            4     link registered
                            5     second cell returned, and so on
last needed row of a cell   0     row read from its bank
                            1     cell returned to its free list
cell returned               0     free list push
                            1     cell counted free; in the prefetch queue on bypass
                            3     in the prefetch queue through the FIFO RAM
read command handshake      0     first row read from its bank (reader idle,
                                  queue empty, bank granted), otherwise command
                                  queued
                            1     first ``buf_sch_row_valid``, from the bank
=========================== ===== ================================================

After reset, the ready outputs stay low in cycle 0, and the first cell can be
answered in cycle 3.

RAMs
----

All RAMs sit behind the project's wrappers. Contents are never cleared: a link
is always written before it is read, and a row before it is read out.

================= =============== ===================== ============ ===== =============================================
RAM               entries         width                 wrapper      lanes macros (full size / layout build)
================= =============== ===================== ============ ===== =============================================
data, per bank    ``2*NUM_CELLS`` 256                   ask_ram_1p   1     fakeram7_256x256, 64 / 8 per bank
link              ``NUM_CELLS``   log2(``NUM_CELLS``)   ask_ram_2p   4     fakeregfile_128x64, 16 / 2
returned cells,   ``NUM_CELLS/2`` log2(``NUM_CELLS``)-1 ask_ram_2p   4     fakeregfile_128x64, 8 / 1 per bank
per bank
chain list        ``NUM_CELLS``   log2(``NUM_CELLS``)+8 ask_ram_2p   2     fakeregfile_128x64, 32 / 4
================= =============== ===================== ============ ===== =============================================

The link RAM takes allocation writes and walker or reader reads in the same
cycle, and the returned-cell FIFOs and the chain list take a write and a read
in the same cycle, so all three use the 1R1W wrapper. Their entries are
narrow, so the wrapper packs several into one 64-bit register-file row (the
lanes above) and writes one entry through the macro's write mask. A read of
one entry while another entry of the same row is written returns the stored
entry, so the packing changes no timing. Every RAM packs a power of two
entries to a row, the most that fit, so that row and lane are slices of the
address and no divider sits behind the late read addresses of the walker, the
reader and the chain list's head. At full size the three take 64
register-file macros, against 192 with one entry to a row. Filling the
returned-cell FIFOs' rows with five or seven entries and the chain list's
with three would save 12 more, at the price of a division by a constant in
each address.
``unit-ram-lanes-*`` runs the packed wrapper at each of these shapes against
a model, and ``unit-buf-macro-*`` runs the unit with every RAM mapped to its
macro model.

The small queues are flops: the prefetch queues (2 x 4 x 12 bits), the reclaim
queues (5 x 4 x 21), the list head (21), the read command queue (2 x 23) and
the output queue (3 x 257).

Errors and reset
----------------

The unit has no error outputs. Requests that break the contract are caught by
the assertions in the bound checker rather than handled: an out-of-range cell
index, a read command of length zero, a write into a free cell, a reclaim pulse
less than four cycles after the last one from the same source, a reclaim
queue overflow, or a chain whose first cell is already waiting in the list.

A reset discards every chain, queue and frame in progress. All control state is
reset, both free lists restart with all their cells unused, and ``FREE_CELLS``
reads ``NUM_CELLS`` again. Nothing is accepted while ``rst_n`` is low or in the
first cycle after it rises.

Assertions
----------

``ask_buf_check`` is bound to the unit. It keeps a free bit for every cell and
checks that a cell handed out was free, that a cell pushed onto a free list was
not, that rows are written only into owned cells, that the reader reads only
owned cells, and that ``buf_csr_free_cells`` matches the pushes and pops. It
also checks every handshake (held until taken, one answer per request, an
answer within six cycles of the request, a row write taken within six cycles),
the rule for the other bank (with the odd ports' first cells swapped) and for
``none``, the reclaim queues (no overflow, no underflow, pulses at least four
cycles apart), the chain list (a first cell waits once, the count stays within
``NUM_CELLS``, the head is present exactly when the list is not empty), the
link port and bank port sharing (the reader is held off its bank for one cycle
at most, a row write waits seven cycles at most), and the output queue.

Tests
-----

The testbench drives random traffic on every port: frames of 2 to 300 rows,
a quarter of them bad and reclaimed by their port, the rest handed to a queue
manager model that drops a fifth through its reclaim and sends the others to
the reader in random order, with random ``sch_buf_row_ready``. A reference
model tracks the owner of every cell and the data of every row. Each traffic
run resets the unit in mid-traffic with a cell request in the first cycle
after reset, stalls the queue manager until frames are truncated, then drains.
After the drain, every cell must be free, and allocating until ``none`` must
hand out every cell exactly once.

=================================== ====================== ==========================================
test                                build                  result
=================================== ====================== ==========================================
``unit-buf-traffic``                4 ports, 8,192 cells   pass, data, ownership, drain, truncation
``unit-buf-traffic-random-init``    4 ports, 8,192 cells   pass from a random initial state
``unit-buf-exhaust``                4 ports, 8,192 cells   pass, ``none`` when empty, then recovery
``unit-buf-reclaim-rate``           4 ports, 8,192 cells   300 cells in 598 cycles, 0.502 cells/cycle
``unit-buf-read-rate``              4 ports, 8,192 cells   2,032 rows in 2,032 cycles with no writes,
                                                           first row 1 cycle after the first command
``unit-buf-small-traffic``          1 port, 1,024 cells    pass
``unit-buf-small-exhaust``          1 port, 1,024 cells    pass
``unit-buf-small-random-init``      1 port, 1,024 cells    pass from a random initial state
``unit-buf-reclaim-backlog``        4 ports, 8,192 cells   pass, 7,557 chains, at least 1,273 waiting
``unit-buf-small-reclaim-backlog``  1 port, 1,024 cells    pass, 770 chains, at least 255 waiting
``unit-buf-macro-traffic``          4 ports, 8,192 cells,  pass, as ``unit-buf-traffic`` on another
                                    macro models           seed
``unit-buf-macro-backlog``          4 ports, 8,192 cells,  pass, 7,557 chains, at least 1,273 waiting
                                    macro models
``unit-buf-small-macro-traffic``    1 port, 1,024 cells,   pass
                                    macro models
=================================== ====================== ==========================================

The macro builds define ``SYNTHESIS``, so every RAM wrapper maps its RAM to
the macros and packed lanes that synthesis uses, with the macro models of
``rtl/ram/macros`` behind them. The other builds use the wrappers' flop
models.

The reclaim rate test frees one 60-cell chain from each of the five sources at
once. The read rate test writes 60 frames and then reads them all back with
``sch_buf_row_ready`` held high.

The backlog test takes every cell, frees one 128-cell chain from each source
and then every other cell as a one-cell chain, with each source pulsing every
five cycles (every four in the small build) whatever the walker does. The
waiting count is a lower bound taken from the pulses sent and the free count.
Afterwards every cell must be free and handed out exactly once.

The joined testbench of the buffer, queue manager and scheduler
(``dv/unit/bufqm``) runs the uplink tests below, with the reclaims of refused
frames on top. In ``unit-bufqm-reclaim-burst``, port 0 sends a 9,600-byte
frame with an FCS error while ports 1 to 3 send minimum frames into a queue
whose admission row is zero, so a one-cell chain comes back every 4 to 8
cycles while the walker spends about 150 cycles on the long chain.

In the line-rate tests, all four ports send frames back to back at one word a
cycle into one queue, and the uplink takes them at 25 Gb/s. The queue
overflows, so admission refuses part of the traffic and a frame always waits.
The testbench fails a frame whose ``tvalid`` falls before its ``tlast`` beat,
and a first beat that comes later than the pacer allows while the frame has
been read and the wire is free. The line rate is the line bytes (``L + 20``)
over the cycles between first beats, after the first ten frames.

=============================== ================================ ============================================
test                            lengths, ``tready``              result
=============================== ================================ ============================================
``unit-bufqm-line-rate-sweep``  64 to 130 bytes, 1,200 cycles    pass, 7,127 frames, 25.000 Gb/s, no gap,
                                each, always high                no late start, every length at least 0.9993
                                                                 of line rate
``unit-bufqm-line-rate-mix``    64 to 1,518 bytes with 10% of    pass, 1,331 frames, 25.000 Gb/s, no gap,
                                9,600, always high               no late start
``unit-bufqm-line-rate-jumbo``  9,600 bytes, always high         pass, 61 frames, 25.000 Gb/s, no gap,
                                                                 no late start
``unit-bufqm-line-rate-mac``    as the mix, ``tready`` from a    pass, 781 frames, 24.960 Gb/s, no gap
                                25 Gb/s MAC
=============================== ================================ ============================================

Layout
------

``make pnr-buf`` lays out the unit alone at the layout size (``NUM_PORTS=1``,
``NUM_CELLS=1024``) with the flow settings of the synthesis note, and
``make equiv-buf`` proves the routed netlist equal to the RTL. Each bank is
eight ``fakeram7_256x256`` macros, and every row data and address bit reaches
all eight of them.

The unit budget starts every input 50 ps after the clock edge at the port, but
at WC the clock tree reaches the unit's flops about 650 to 700 ps and its
macros about 270 to 300 ps after that edge. Every input bit therefore needs a
few hundred picoseconds of hold delay before its first flop or macro. In the
block, the neighbours launch from the same tree, so most of this delay is owed
to the unit budget. Hold repair stops at a cap of added buffers. In an
earlier run the unit reached it in the clock tree step (5,041 buffers) and
again in the global route step (6,075), with paths still failing, and in the
run of the table below it reached the cap of 5,461 in the clock tree step
(5,460 buffers) and added 5,011 in the global route step. For this unit
alone, the global route step therefore:

- keeps 50 ps more hold slack at the macro clock pins
  (``pnr/macro_hold_margin.tcl``), because the delay of the routed nets to
  eight macros is only estimated there,
- repairs hold once more without the cap (3,553 more buffers in the earlier
  run, 2,545 in the run below) and routes the changed nets again
  (``pnr/hold_repair.tcl``),
- takes the macro margin off again, so that routing and the final report time
  the macros against the unit SDC alone.

======================================= ===========================================
figure                                  ``make pnr-buf``, in ``make pnr``
======================================= ===========================================
cells, without fillers, taps and decaps 23,719
area, with the macros                   49,459 um2
utilization                             46.4%
worst setup slack at WC                 +435 ps, ``sch_buf_read[3]`` into
                                        ``u_reader.rows_left``
worst hold slack at BC                  +35 ps
negative setup or hold slack            none, at WC and BC
router DRC violations                   0
unrouted nets and wiring faults         0
======================================= ===========================================

These figures are from the run of ``make pnr`` on the tree of the README (see
the synthesis note, Layout).

Before the reader's return was registered, the unit missed setup at WC by
41.8 ps on the path from ``sch_buf_read`` into ``free_ram_count``, and hold
at WC by 8.3 ps at a data macro.

The final report counts 220 pins above the library's slew limit of 320 ps,
the worst at 883 ps, all at pins of hold buffers (138 inputs and 82
outputs). Slew is not one of the
layout criteria. In an earlier run (147 such pins), a trial that repaired
slew and then hold once more after the last hold repair left 32 such pins,
the worst at 797 ps, with 2,473 more cells, and was not kept.

Not built yet
-------------

- Reclaim runs at exactly one cell per two cycles on long chains. A second
  walker interleaved with the first would double it if the decision path ever
  needs more.
