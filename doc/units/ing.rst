Ingress parser (ask_ing)
========================

There is one ingress parser per PON port. It takes the framer's 32-bit word
stream, finds each frame's tag, length and status, packs the bytes into
256-bit rows and 128-byte cells of the shared buffer, and hands every good
frame to the classifier as one descriptor in cycle ``E + 3``, where ``E`` is
the cycle of the frame's end word. Queue reports and delimiter reports pass
straight through to the demand tracker and the burst timeline. The framer
cannot be held off, so nothing in the unit ever waits on the word stream.

The unit is split in three files:

- ``ask_ing`` decodes words, tracks the open frame, takes cells, sends a
  used-word event for every frame word and runs the close pipeline that
  issues descriptors, drop events and reclaims;
- ``ask_ing_stage`` holds up to three rows until their cell is known and the
  buffer takes them;
- ``ask_ing_member`` owns the port's membership RAM, its clear after reset
  and its table access.

Ports
-----

================================================= ===== =====================================================
port                                              dir   use
================================================= ===== =====================================================
``framer_ing_valid``, ``framer_ing_word``         in    framer word, ignored while ``PORT_CTRL.enable`` is low
``csr_ing_regs``                                  in    ``enable``, ``max_length``, ``encap_words``
``ing_cls_desc_valid``, ``ing_cls_desc``          out   one pulse per good frame in ``E + 3``
``ing_buf_cell_req_valid``, ``ing_buf_cell_req``  out   cell request, held until answered
``buf_ing_cell_rsp_valid``, ``buf_ing_cell_rsp``  in    ``none`` or the cell index
``ing_buf_row_valid``, ``ing_buf_row``            out   row write, held until ``buf_ing_row_ready``
``ing_buf_reclaim_valid``, ``ing_buf_reclaim``    out   one-cycle pulse, a chain to free
``ing_dem_report_valid``, ``ing_dem_report``      out   queue report, one cycle after its word
``ing_tl_delim_valid``, ``ing_tl_delim``          out   delimiter report, one cycle after its word
``ing_dem_used_valid``, ``ing_dem_used``          out   used words of one frame word, one cycle after it
``ing_csr_event``                                 out   one-cycle drop pulses, one bit per dropped frame
``csr_ing_cfg_req``, ``ing_csr_cfg_rsp``          both  table 0 (membership) rows of this port
``timer_ing_now``                                 in    not used
================================================= ===== =====================================================

Pipeline
--------

A frame's words are handled in the cycle they arrive (``s0``). The end word
in cycle ``E`` writes a close record, and the rest follows at fixed cycles.

========== ==================================================================
cycle      work
========== ==================================================================
``E``      length, oversize, FCS and truncation known, last cell taken, last
           row pushed to staging, close record registered
``E + 1``  tag format, VID, PCP and DEI chosen, membership ranges compared,
           first status found
``E + 2``  status, descriptor fields and events registered, reclaim armed
``E + 3``  ``ing_cls_desc_valid`` and ``ing_csr_event``
========== ==================================================================

A start word that arrives while a frame is open closes that frame as
malformed in the same way, with the start word's cycle in place of ``E``. A
frame word with no frame open is dropped and gives a malformed pulse three
cycles later.

The outer tag is taken from bytes 12 to 15 (word 3) and the second TPID from
bytes 16 and 17 (word 4). A frame of at least 64 bytes always has both words.

Rows and cells
--------------

Byte ``j`` of a frame goes to cell ``j / 128`` of its chain, row
``(j mod 128) / 32``, lane ``j mod 32`` at bits ``8 * lane + 7`` to
``8 * lane``. Word ``w`` of a row is therefore bits ``32w + 31`` to ``32w`` with
its bytes reversed. Bytes past the end of an end word are written as zero.
Seven words are held in an assembly register, and the eighth word or the end
word pushes the row to staging.

The first cell is taken by the word that brings the frame to 64 bytes (word
15), and cell ``k`` by word ``32k``. A row carries the cell that was current
when it was pushed, except row 0, which is pushed at word 7 before any cell is
taken. It waits in staging marked pending and gets cell 0 written in when
word 15 takes it. A runt never gets past that point, so its pending row is
dropped at its end and it never writes a row or takes a cell into a chain.

Staging holds three rows and is written at most once every eight words, so
it needs the buffer to take a row within about eight cycles. An assertion
checks that a push never finds it full.

Spare cell
~~~~~~~~~~

The buffer may take six cycles to answer a cell request, and a 64-byte frame
learns that it needs cell 0 only in its end cycle. We therefore keep one
spare cell per port, fetched ahead of need:

- a spare is requested whenever a frame of two or more words is open and the
  port holds none. With a chain open it is linked from the chain's last cell
  (``first`` clear), otherwise ``first`` is set and the bank alternates;
- a frame that needs a cell takes the spare. Without a spare the frame is
  truncated;
- a request answered with ``none`` is repeated while a frame is open;
- after 64 cycles with no frame open and no frame word, the spare goes back
  as a one-cell reclaim, so ``FREE_CELLS`` returns to its full count once
  traffic stops.

Cells are needed at least 16 cycles apart. A spare is requested within two
cycles of the previous one being taken, or of the next frame's start word, so
a good frame always finds one unless the free lists are empty. A spare fetched for a frame that then ends
becomes the first cell of the next frame. Its link from the previous frame's
last cell is never followed, because the reader and the reclaim walk use the
cell count.

Drops and reclaim
-----------------

A frame is dropped under the first status that applies, in the order of the
interface note: malformed, runt, oversize, FCS error, truncated, not a
member. Each drop pulses one bit of ``ing_csr_event``. A one-word frame that
closes a malformed frame pulses malformed and runt in one cycle. The
``report_ignored`` bit is tied low.

Storage stops at the word that takes the frame past ``MAX_LENGTH`` and at a
truncation. A bad frame that holds cells is reclaimed once, with its first
cell and cell count. The reclaim waits until no row of the frame is left in
staging and no cell request is outstanding, because a request may still link
from the frame's last cell. This takes a few cycles, far less than the 16
cycles between two frames that hold cells.

Used words
----------

Used words are counted per grant, so they follow the words and not the
Ethernet frames. Every frame word taken in cycle ``c``, stray words
included, gives a used-word event in ``c + 1`` with the allocation index and
frame tag of that word and a count of one, or one plus ``ENCAP_WORDS`` when
the word has ``sof`` set. A frame that spans the grants of several frames
is thus counted under each grant's own tag, and its encapsulation words go
with its first word. The event does not depend on the frame's status, so a
dropped or cut frame is counted like a good one. The framer presents at most
one word per cycle, so the events need no queue.

Membership RAM
--------------

========== ======= ======= ================= ====================================
rows       width   wrapper macro at layout   contents
========== ======= ======= ================= ====================================
128        111     1P      fakeram7_256x256  ``member_row_t`` per terminal
========== ======= ======= ================= ====================================

The row of the frame's terminal is read once, one or two cycles after the
start word, and kept in a register for the frame. A table write to the same
terminal while the frame is open is copied into that register too, so the
membership check in ``E + 1`` sees every write made up to ``E``. Table
accesses have priority over the frame read. The read has about ten cycles of
slack before a frame of 64 bytes can end, so a table access delays it by one
cycle at most and never moves the decision.

The table answers only indices whose bits 15:7 equal the port number. It
acknowledges one cycle after it takes the request, with ``rdata`` for a read,
and never sets ``error``.

Reset
-----

Every control register is reset by ``rst_n``, and an open frame, the staging
rows, the spare cell and a waiting reclaim are lost. The buffer is reset with
the unit, so no cell leaks. After reset the membership RAM is cleared by a
walk of 128 cycles, and ``init_done`` stays low until it ends. A frame whose
row is needed during the walk sees a zero row, as the table will hold once
the walk is done.

Verification
------------

The unit testbench in ``dv/unit/ing`` drives the parser alone against a
buffer model that answers cell requests after one to six cycles and takes
rows at random. Its reference model classifies every frame from the
interface rules and checks the descriptor cycle and fields, the stored bytes
through the cell chain, the drop counts, the used-word event of every frame
word, the report events, table reads and writes, and that every cell is free
after the drain.

============================== ============================================================
test                           stimulus
============================== ============================================================
``unit-ing-directed``          boundary lengths, cut frames, a one-word frame after a cut, strays
``unit-ing-random``            5,000 random frames, reports, table writes and disabled stretches
``unit-ing-random-init``       the same from a random initial state
``unit-ing-back-to-back``      600 back-to-back 64-byte frames, cell answers up to six cycles late
``unit-ing-low-rate``          one word in four cycles
``unit-ing-exhaust``           twelve cells and slow egress, so frames are truncated
``unit-ing-reset``             resets in mid-frame, a frame and a table write in the first cycle after
``unit-ing-spanning``          300 frames up to 9,600 bytes whose tag moves on every 1 to 400
                               words, words with other indices, ``ENCAP_WORDS`` changing
============================== ============================================================

Not built yet
-------------

Cell requests do not stop early for a frame already known not to be a
member. The frame keeps storing and is reclaimed at its end.
