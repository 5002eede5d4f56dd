Mutation testing
================

We plant one-line faults in copies of the RTL and check that the unit tests
notice them. The faults are deliberate test bugs. They live only in
``dv/mutants/mutants.tsv`` and in copies under ``build/mutants/``, and the
design itself never carries a switch for them.

The table holds 57 live rows across the twelve units. Every row gives the
line, the old and new text and the test that should catch it. The table is
committed before any mutant is run. A row leaves it only if its fault does
not build or its line is gone, and later
draws only add rows. The first draw gave M01 to M30. The timing and uplink-rate
changes removed the lines of four rows, and a second draw added M31 to M34 in
their place. When the allocation classes, statistics, drift handling and the
gap-free uplink were built, two more lines were gone (M21, M25), and a third
draw added M35 to M44 from the lines that work had added or changed. The
fourth draw added M45 to M54 from the lines changed by the fixes of the
allocation review cases and the shorter apply. The fifth draw added M55 to
M64 from the lines of hierarchical policing.

Drawing the lines
-----------------

The draw reads every ``.sv`` file under ``rtl/<unit>/`` for ``ing``, ``cls``,
``pol``, ``buf``, ``qm``, ``sch``, ``dem``, ``map``, ``dba``, ``tl``, ``csr``
and ``stat``. Checkers, the package, the RAM wrappers and the top level are not
drawn from. A line is a candidate when it holds one whole statement with at
least one operator in it. That statement is an ``if`` or ``else if``
condition, a continuous or procedural assignment, a port connection or a
function return. The draw skips the following lines:

- comments, blank lines and declarations
- loop headers and generate conditions
- lines that name ``rst_n``, so the reset branches stay as they are
- lines that drive ``*_unused`` signals
- statements that run over several lines, because a fault on one of their
  lines could leave the statement unbalanced

A candidate is control logic when it is a condition, or when its expression
has no top-level ``+`` or ``-`` and either its target ends in a flag,
handshake or state word (``valid``, ``ready``, ``en``, ``done``, ``phase``
and similar) or its expression is a comparison or a logical combination. Every
other candidate is a data path line.

All control candidates are shuffled by one ``shuf`` call and all data
candidates by another. The units then take turns in the order above, each
taking its next line in shuffled order. Control turns start at ``ing`` and
data turns start at ``csr``, so the first draw gave every unit two or three
rows.

The random source for ``shuf`` is 1 MiB of SHA-256 blocks of the seed, a tag
and a block number, written to ``build/mutants/draw/``. The first draw used
seed 1:

.. code-block:: sh

   dv/mutants/draw.py --seed 1

A later draw appends rows and skips lines already in the table. Its rows are
numbered on from the highest id in the table, not from the row count, so the
ids of rows that left are not given out again. The second draw asked for
three control rows and one data row, the kinds of the four rows that had
left:

.. code-block:: sh

   dv/mutants/draw.py --seed 2 --control 3 --data 1

The turns start at ``ing`` and ``csr`` again, so the new rows are in ``ing``,
``cls``, ``pol`` and ``csr`` rather than in the units that lost rows. ``qm``
is left with one row (M13), and ``ing``, ``cls`` and ``csr`` have four each.

The third draw took five control and five data rows from the lines added or
changed since the commit before that work (``5f85a52``), which
``--changed-since`` reads from ``git diff``. Files not yet tracked count as
changed throughout:

.. code-block:: sh

   dv/mutants/draw.py --seed 3 --changed-since 5f85a52 --control 5 --data 5

Its rows keep the default test of their file.

The fourth draw took five control and five data rows in the same way from
the lines changed since ``0924aa2``, the commit before the fixes of the
allocation review cases, the report age limit and the shorter apply. Its
rows (M45 to M54) fall in the demand tracker, the mapper, the allocation
engine and the commit block, and keep the default test of their file. They
were committed before their first run:

.. code-block:: sh

   dv/mutants/draw.py --seed 4 --changed-since 0924aa2 --control 5 --data 5

The fifth draw took five control and five data rows from the lines changed
since ``9005080``, the tree before hierarchical policing. Only the policer,
the table decode of the register block and the statistics block had
candidate lines, and the rows (M55 to M64) fall in ``ask_pol``,
``ask_pol_lane``, ``ask_csr_table`` and ``ask_stat_agg``. Before the draw the
default test of the two policer files became ``unit-pol-agg-random``, which
runs both lanes and the color decision, and that of ``ask_stat_agg`` became
``unit-stat-agg-line-rate``, which reads back every aggregate row. The rows
were committed before their first run:

.. code-block:: sh

   dv/mutants/draw.py --seed 5 --changed-since 9005080 --control 5 --data 5

Fault operators
---------------

The operator list is fixed in the draw script. For each drawn line the
operators that change it are shuffled with a random source made from the seed
and the line's place, and the first one is taken. An operator changes the
first match in the statement's expression, never its target.

==================== ====================================================
operator             change
==================== ====================================================
eq-to-ne             ``==`` becomes ``!=``
ne-to-eq             ``!=`` becomes ``==``
lt-to-le             ``<`` becomes ``<=``
le-to-lt             ``<=`` becomes ``<``
gt-to-ge             ``>`` becomes ``>=``
ge-to-gt             ``>=`` becomes ``>``
and-to-or            ``&&`` becomes ``||``
or-to-and            ``||`` becomes ``&&``
drop-not             a ``!`` is removed
drop-invert          a ``~`` is removed
invert-condition     an ``if`` condition ``c`` becomes ``!(c)``
drop-term            the last term of an ``&&`` chain is removed
add-to-sub           ``+`` becomes ``-``
sub-to-add           ``-`` becomes ``+``
bitand-to-bitor      ``&`` becomes ``|``
bitor-to-bitand      ``|`` becomes ``&``
xor-to-or            ``^`` becomes ``|``
shift-left-to-right  ``<<`` becomes ``>>``
shift-right-to-left  ``>>`` becomes ``<<``
flip-constant        ``1'b0`` and ``1'b1`` swap, as do ``'0`` and ``'1``
constant-plus-one    a number outside a bit range or cast width grows by one
swap-mux             the two arms of a ``?:`` swap
==================== ====================================================

Choosing the test
-----------------

The draw script fills in a default test for each file. Before the table was
committed, seven rows were given another test that aims at the line:

- M04 and M07 change the table clear after reset, which only a test started
  from a random initial state can see (``unit-cls-random-init``,
  ``unit-pol-random-init``).
- M08 changes the forwarding match at age 8 (``unit-pol-hazard``).
- M09 changes the bucket clamp on a rate rewrite (``unit-pol-clamp``).
- M12 lets the reader's link fetch collide with the reclaim walker, which
  only mixed traffic with bad frames exercises (``unit-buf-traffic``).
- M15 swaps the held join in the scheduler, which needs long random traffic
  (``unit-qmsch-random``).
- M23 breaks the quiet-window mask (``unit-dba-quiet``).

M62 was given ``unit-stat-agg-random-init`` for the same reason as M04 and
M07, because it stops the clear of the aggregate counter RAM after its first
row.

M09 has since left the table. The four rows of the second draw keep the
default test of their file, because each of those tests checks the signal the
line drives:

- M31 inverts the S-tag match, and ``unit-ing-random`` sends 802.1ad frames
  with and without a C-tag.
- M32 raises ``cls_csr_vlan_invalid`` on every lookup, and ``unit-cls``
  checks that pulse on every descriptor.
- M33 moves the policer's finished-op history to odd cycles, which changes
  when state is written back. ``unit-pol-random`` reads the state rows back
  against its model.
- M34 swaps the read response, and ``unit-csr`` expects ``SLVERR`` from an
  unmapped read and ``OKAY`` from the others.

The first run left seven rows alive. For each we first ran every other test
of the unit on the mutated copy, and six rows now name a different test. Their
old and new text are unchanged.

- M07 survived ``unit-pol-random-init``. Counting down, the clear walk
  reaches the last policer after two rows and stops, and ``unit-pol-reset``
  fails on the contents of the rows it reads back after reset.
- M11 survived ``unit-buf-read-rate``. In ``unit-buf-traffic`` the buffer
  never drains and cells are lost.
- M13 crashed ``unit-qmsch-random`` with a segmentation fault in the harness,
  which counts as a survivor. ``unit-qmsch-hazard`` fails on the group yellow
  depth and the release color.
- M02, M25 and M30 passed every test of their unit. They name the directed
  tests below.
- M19 is waived, see below.

Directed tests
--------------

Four survivors got tests of their own in ``dv/mutants/``. Each is a
SystemVerilog bench around one module, clocked by a small C++ driver
(``tb_main.cpp``) that resets it, stops it at a cycle limit and fails when the
bench reports a failed check. The expected values come from the interface
note and the unit notes, never from the RTL. The four tests also run in
``make test``.

============================= ===================== ================================================== ======
test                          module                checks                                             closes
============================= ===================== ================================================== ======
``unit-csr-table-commands``   ``ask_csr``           A read and a write command to every table number   M30
                                                    from 0 to 15, at index 0, the last row and one
                                                    past the end. The response, the single request on
                                                    the configuration bus and ``STATUS`` must follow
                                                    the table rules (672 checks).
``unit-tl-terminal-rows``     ``ask_tl_terminal``   Random outcomes on the older and newer inputs,     M25
                                                    each terminal also given a cycle ahead,
                                                    clearing writes, row reads and requests for other
                                                    ports, in eight phases of fault limit and terminal
                                                    spread. A model of counting, saturation,
                                                    suppression and the ``delim_fault`` pulse checks
                                                    every cycle (70,214 checks).
``unit-ing-cell-banks``       ``ask_ing``           240 frames of 17 to 600 words with short and long  M02
                                                    gaps, against a buffer stand-in that honours the
                                                    preferred bank. A linked cell request must prefer
                                                    the bank other than its previous cell's, and
                                                    first-cell requests must alternate (2,442 checks).
``unit-stat-agg-rows``        ``ask_stat_bank``     Started from a random initial state. Every         M62
                                                    aggregate row must read zero after the clear
                                                    walk. 3,000 red frames of 1 to 16,383 bytes on
                                                    random aggregates follow, then every row is read
                                                    with clear against a model and read again for
                                                    zero (3,072 checks).
============================= ===================== ================================================== ======

The unit tests could not reach these faults. In the grant-path test the bad
terminal never holds the last burst of a map, so no terminal is suppressed by
the previous frame's outcome. The ingress test does not look at the bank
preference, which only affects buffer bandwidth. The register test issues no
command to the policer state table. The statistics bench builds its model
before it reads the command line, so its random-initial-state runs start from
zeros (see Results).

Running
-------

``make mutants`` runs every row in parallel, each in its own copy of
``rtl/``, ``dv/``, ``tools/``, ``pnr/`` (whose unit list the Makefile
reads) and the Makefile under ``build/mutants/<id>/``.
The row's old text is looked up in the copy. Where the text occurs more than
once, the copy nearest the recorded line is changed. The named test is then
built and run there with its own make, and the outcome goes to
``build/mutants/<id>.outcome`` with the build and test output in
``build/mutants/<id>.log``. An unmutated copy under
``build/mutants/baseline/`` runs every named test at the same time.

Every copy gets an empty ``build/`` folder first. Some unit builds write their
log beside their build folder before anything creates it, and in the first run
this made every ``cls``, ``pol`` and ``csr`` row look like a build error.

====================== ==========================================================
outcome                meaning
====================== ==========================================================
killed                 the test failed on a check, an assertion or its cycle limit
survived               the test passed
time-out               the test ran past the wall-clock limit, which is no kill
crash                  the simulator died on a signal with no failed check in the log
build error            the test did not build, so the row must leave the table
line gone              the old text is no longer in the file, so the row must leave
not judged             the test fails on the unmutated copy as well
====================== ==========================================================

The run prints every row's outcome and closes with
``mutants: N killed, N survived, N of them waived``, where time-outs and
crashes count as survivors. It fails when a row is anything but killed, unless
the row is waived in the table's ``waiver`` column with a reason or listed as
``mutant-<id>`` in ``dv/known_failures.txt`` with its expected outcome and a
reason after the hash. At
most two rows may be waived.

The variables below can be set on the make command line.

================== ======================= ============================================
variable           default                 use
================== ======================= ============================================
``MUTANT_UNITS``   all units               units whose rows run, such as ``"cls csr"``
``MUTANT_JOBS``    ``JOBS``                rows run at once, unless a calling make shares
                                           its job slots, as ``make ci-steps`` does
``MUTANT_TIMEOUT`` 300                     wall-clock limit of one test in seconds
================== ======================= ============================================

A unit's rows can join CI through ``MUTANT_UNITS`` from the commit in which
its own tests first pass.

Rows that left the table
------------------------

Seven lines were gone after later changes, so their rows left the table.
Their ids are not reused.

===== ====== ======= ============================ ================= ==================================================
row   unit   kind    line                         operator          reason
===== ====== ======= ============================ ================= ==================================================
M09   pol    control ``ask_pol.sv:520``           invert-condition  line gone after the policer timing change
                                                                    (3265287), which compares the split refill sum
                                                                    against the new capacity a stage earlier
M11   buf    control ``ask_buf_reader.sv:93``     sub-to-add        line gone after the 25 Gb/s first-beat change
                                                                    (de4c55e), whose reader bypass computes it from
                                                                    the bypassed row count
M14   qm     control ``ask_qm_list.sv:91``        and-to-or         line gone after the 25 Gb/s first-beat change
                                                                    (de4c55e), whose one-cycle pop removed the
                                                                    second pop stage
M26   tl     data    ``ask_tl_timeline.sv:100``   swap-mux          line gone after the burst timeline timing change
                                                                    (d7871e0), which takes the window terminal from
                                                                    registered entries
M21   map    data    ``ask_map.sv:256``           constant-plus-one line gone when the mapper was rebuilt for every
                                                                    class (32dd8a5), whose interval mask is formed
                                                                    in another statement
M25   tl     control ``ask_tl_terminal.sv:102``   drop-not          line gone when drift flags joined the terminal
                                                                    rows (cbefba3), which split the statement over
                                                                    two lines
M39   map    control ``ask_map.sv:465``           lt-to-le          line gone when the mapper chose its best-effort
                                                                    words in ``c + 2`` and scaled them once in
                                                                    ``c + 3``, which removed the compare of the room
                                                                    with the cap; the row had been waived as
                                                                    equivalent
===== ====== ======= ============================ ================= ==================================================

The same changes moved the text of seven rows without changing it. Their line
numbers in the table were updated, and their old and new text are as drawn.
M27 moved twice more, to line 251, when the walker types moved into the
package and the walkers' steps into one module. M30 moved to another file,
line 83 of ``ask_csr_table.sv``, when the register block's table commands
became a module of their own. Its text, operator and test are as drawn.

===== =============================== ========= ========
row   file                            old line  new line
===== =============================== ========= ========
M07   ``rtl/pol/ask_pol.sv``          95        96
M08   ``rtl/pol/ask_pol.sv``          206       207
M12   ``rtl/buf/ask_buf_reader.sv``   147       168
M27   ``rtl/tl/ask_tl_timeline.sv``   162       251
M28   ``rtl/csr/ask_csr.sv``          161       163
M29   ``rtl/csr/ask_csr.sv``          206       208
M30   ``rtl/csr/ask_csr.sv``          354       356
===== =============================== ========= ========

Later changes and the formatting of the RTL with Verible moved the lines of
more rows without changing their text. The table now gives the lines of the
formatted files, and so does the results table below.

Hierarchical policing moved nine rows. The policer's context walk, forwarding
and finished-op history went into the lane module ``ask_pol_lane.sv``, which
serves both lanes, and the register block gained the aggregate tables. Four
of the rows were carried to lines whose text had changed:

- M07 and M08 name the lane's context (``clear_context``, ``op_tag_s[8].ctx``,
  ``issue_context_s0``) where they named the policer. The faults are the
  same.
- M30 compares with ``TBL_AGG_STATE``, the new last table, in place of
  ``TBL_POL_STATE``. The fault is the same.
- M52 tests the staged table against the set ``{TBL_POL_CFG, TBL_AGG_CFG}``
  with ``inside``, which has no ``==`` for ``eq-to-ne`` to change, so its
  operator became ``invert-condition``. The line is no longer the drawn one,
  and the row is kept as a fault on the staging choice of the commit block.

Strictly, a row leaves the table when its line is gone. We kept these four
because each still plants the same kind of fault in the same decision, and
we ran them again on the current tree (see Results).

===== ============================ ============================
row   before                       now
===== ============================ ============================
M07   ``ask_pol.sv:98``            ``ask_pol_lane.sv:108``
M08   ``ask_pol.sv:209``           ``ask_pol_lane.sv:219``
M13   ``ask_qm_adm.sv:289``        ``ask_qm_adm.sv:293``
M30   ``ask_csr_table.sv:83``      ``ask_csr_table.sv:85``
M33   ``ask_pol.sv:273``           ``ask_pol_lane.sv:283``
M34   ``ask_csr.sv:703``           ``ask_csr.sv:713``
M52   ``ask_csr_commit.sv:59``     ``ask_csr_commit.sv:60``
M53   ``ask_csr_commit.sv:227``    ``ask_csr_commit.sv:228``
M54   ``ask_csr_commit.sv:288``    ``ask_csr_commit.sv:289``
===== ============================ ============================

The old text of M22 is also on line 151 of ``ask_dba.sv``. The run changes the
copy nearest the recorded line 146, which is the drawn one.

Results
-------

The last run was ``make mutants MUTANT_JOBS=1`` in the working tree after the
fifth draw. The unmutated copy passes all 26 named tests, 56 of the 57 rows
are killed, M19 survives and is waived, and the target exits with zero. Every
outcome in the table below is from this run, except that of M39, which had
left the table before it.

The run before it was the mutants step of ``.ci/run`` in a clean clone on an
8-core machine, on the tree with the packed RAMs of the demand tracker and
the buffer and the mapper's new pipeline. The unmutated copy passes all 23
named tests, 46 of the 47 rows are killed, M19 survives and is waived, and
the target exits with zero. After the RTL was
formatted, the unmutated copy (``dv/mutants/mutant.py baseline``, as run by
``make mutant-baseline``) passed all 23 named tests on the formatted tree, and
every row ran again through its own ``make mutant-<id>`` target with the same
outcomes (46 killed, M19 survived and waived).

=== ==== ======= =========================== =================== ======================= ========
row unit kind    line                        operator            test                    outcome
=== ==== ======= =========================== =================== ======================= ========
M01 ing  control ``ask_ing.sv:105``          drop-term           unit-ing-random         killed
M02 ing  data    ``ask_ing.sv:336``          swap-mux            unit-ing-cell-banks     killed
M03 ing  control ``ask_ing.sv:484``          drop-term           unit-ing-random         killed
M04 cls  control ``ask_cls.sv:88``           invert-condition    unit-cls-random-init    killed
M05 cls  control ``ask_cls.sv:114``          drop-not            unit-cls                killed
M06 cls  data    ``ask_cls.sv:192``          swap-mux            unit-cls                killed
M07 pol  data    ``ask_pol_lane.sv:108``     add-to-sub          unit-pol-reset          killed
M08 pol  control ``ask_pol_lane.sv:219``     drop-term           unit-pol-hazard         killed
M10 buf  data    ``ask_buf_arb.sv:19``       flip-constant       unit-buf-traffic        killed
M12 buf  control ``ask_buf_reader.sv:185``   drop-term           unit-buf-traffic        killed
M13 qm   data    ``ask_qm_adm.sv:293``       swap-mux            unit-qmsch-hazard       killed
M15 sch  data    ``ask_sch_drr.sv:132``      swap-mux            unit-qmsch-random       killed
M16 sch  control ``ask_sch_drr.sv:134``      flip-constant       unit-qmsch-drr          killed
M17 dem  control ``ask_dem.sv:117``          or-to-and           unit-mapdem-dem         killed
M18 dem  data    ``ask_dem_bank.sv:141``     constant-plus-one   unit-mapdem-dem         killed
M19 map  data    ``ask_map.sv:52``           add-to-sub          unit-mapdem-map         waived
M20 map  control ``ask_map.sv:279``          and-to-or           unit-mapdem-map         killed
M22 dba  control ``ask_dba.sv:146``          invert-condition    unit-dba-random         killed
M23 dba  data    ``ask_dba.sv:206``          drop-invert         unit-dba-quiet          killed
M24 dba  data    ``ask_dba_place.sv:348``    add-to-sub          unit-dba-random         killed
M27 tl   data    ``ask_tl_timeline.sv:251``  flip-constant       unit-tl-grant-path      killed
M28 csr  data    ``ask_csr.sv:193``          swap-mux            unit-csr                killed
M29 csr  data    ``ask_csr.sv:256``          swap-mux            unit-csr                killed
M30 csr  control ``ask_csr_table.sv:85``     le-to-lt            unit-csr-table-commands killed
M31 ing  control ``ask_ing.sv:444``          invert-condition    unit-ing-random         killed
M32 cls  control ``ask_cls.sv:266``          drop-term           unit-cls                killed
M33 pol  control ``ask_pol_lane.sv:283``     invert-condition    unit-pol-random         killed
M34 csr  data    ``ask_csr.sv:713``          swap-mux            unit-csr                killed
M35 cls  control ``ask_cls.sv:113``          or-to-and           unit-cls                killed
M36 buf  control ``ask_buf_reader.sv:125``   drop-term           unit-buf-traffic        killed
M37 dem  data    ``ask_dem_estimate.sv:280`` add-to-sub          unit-mapdem-dem         killed
M38 dem  control ``ask_dem_estimate.sv:295`` flip-constant       unit-mapdem-dem         killed
M39 map  control ``ask_map.sv:465``          lt-to-le            unit-mapdem-map         waived, since left
M40 map  data    ``ask_map_scale.sv:88``     swap-mux            unit-mapdem-map         killed
M41 dba  data    ``ask_dba_fill.sv:180``     swap-mux            unit-dba-share          killed
M42 dba  control ``ask_dba_share.sv:312``    and-to-or           unit-dba-share          killed
M43 tl   data    ``ask_tl_delim.sv:158``     flip-constant       unit-tl-grant-path      killed
M44 stat data    ``ask_stat_grant.sv:207``   and-to-or           unit-stat-grant         killed
M45 dem  control ``ask_dem.sv:322``          drop-not            unit-mapdem-dem         killed
M46 dem  control ``ask_dem_bank.sv:644``     eq-to-ne            unit-mapdem-dem         killed
M47 dem  data    ``ask_dem_bank.sv:652``     drop-invert         unit-mapdem-report-age  killed
M48 map  control ``ask_map.sv:306``          eq-to-ne            unit-mapdem-map         killed
M49 map  data    ``ask_map.sv:470``          swap-mux            unit-mapdem-map         killed
M50 dba  data    ``ask_dba_cut.sv:203``      flip-constant       unit-dba-clip           killed
M51 dba  control ``ask_dba_tally.sv:67``     and-to-or           unit-dba-share          killed
M52 csr  control ``ask_csr_commit.sv:60``    invert-condition    unit-csr-commit         killed
M53 csr  data    ``ask_csr_commit.sv:228``   sub-to-add          unit-csr-commit         killed
M54 csr  data    ``ask_csr_commit.sv:289``   add-to-sub          unit-csr-commit         killed
M55 pol  control ``ask_pol.sv:180``          or-to-and           unit-pol-agg-random     killed
M56 pol  data    ``ask_pol.sv:182``          swap-mux            unit-pol-agg-random     killed
M57 pol  control ``ask_pol_lane.sv:217``     drop-term           unit-pol-agg-random     killed
M58 pol  data    ``ask_pol_lane.sv:594``     swap-mux            unit-pol-agg-random     killed
M59 csr  control ``ask_csr_table.sv:54``     lt-to-le            unit-csr-table-commands killed
M60 stat data    ``ask_stat_bank.sv:63``     shift-right-to-left unit-stat-agg-line-rate killed
M61 stat data    ``ask_stat_bank.sv:73``     constant-plus-one   unit-stat-agg-line-rate killed
M62 stat control ``ask_stat_bank.sv:87``     invert-condition    unit-stat-agg-rows      killed
M63 stat control ``ask_stat_bank.sv:227``    eq-to-ne            unit-stat-agg-line-rate killed
M64 stat data    ``ask_stat_bank.sv:249``    drop-not            unit-stat-agg-line-rate killed
=== ==== ======= =========================== =================== ======================= ========

The first run of the third draw left three rows alive besides the waived M19:

- M36 lets the egress reader take its bank in a cycle in which a row write
  holds it. ``unit-buf-read-rate`` writes nothing while it reads, so the row
  now names ``unit-buf-traffic``, which fails the buffer checker's bank
  assertion.
- M37 cuts the used words to 15 bits in the filled-grant compare of the
  monitoring estimate. The demand tracker test drew grants and used words
  below 2^15 only, so a tenth of both are now drawn from 30,000 to 39,999,
  and ``unit-mapdem-dem`` fails on the estimates.
- M39 turns ``room < cap`` into ``room <= cap`` in the best-effort choice,
  which is waived below.

The first run of the fourth draw left one row alive besides the waived M19
and M39:

- M47 keeps every report fresh at an epoch start instead of ageing the
  reports of two epochs back. ``unit-mapdem-dem`` runs too few frames to
  reach an epoch's end, so the row now names ``unit-mapdem-report-age``,
  which drives frame starts past the limit and fails on the demands.

The first run of the fifth draw left one row alive:

- M62 stops the clear of the aggregate counter RAM after its first row. It
  survived ``unit-stat-agg-random-init``, because the statistics bench
  constructs its model before ``commandArgs`` reads ``+verilator+rand+reset+2``,
  so the RAM starts at zero in every run of that bench. With the arguments
  applied before the model is built (tried in a scratch copy of the bench),
  the same test fails on 2,052 row reads and passes on the unmutated tree.
  The row now names ``unit-stat-agg-rows`` (see Directed tests), whose driver
  reads the arguments first. The policer and register benches built their
  models in the same order, so their random-initial-state runs started from
  zeros as well. All three benches now apply the arguments before the model
  is built. From a random state the register bench then needed every input
  driven to zero in its reset (an undriven event input latched interrupts),
  and the policer bench a falling edge of ``rst_n`` before its first check in
  reset. Every test of the three benches passes after those changes.

The nine moved rows were also run alone on the current tree after the draw,
through ``dv/mutants/mutant.py run``, and all were killed.

After the run the per-aggregate counter add was split at the RAM output,
which moved M60 to M64 down by 20 to 28 lines with their text unchanged. The
table gives the new lines. M44 and M60 to M64 were run again alone on that
tree, after an unmutated copy passed their three tests, and all six were
killed.

The per-VLAN and per-aggregate counters then became two instances of one
counter bank (``ask_stat_bank.sv``), and ``ask_stat_agg.sv`` was removed. M60
to M64 moved into the bank with the same faults. M63 and M64 name the bank's
signals (``cmd_bank_index``, and ``row_a0`` for the row of the update's RAM),
so their old and new text changed with them. A fault on a bank line now
reaches the VLAN counters as well as the aggregate ones. The five rows were
run again alone (``make mutant-M60`` to ``make mutant-M64``) and all were
killed: M60 and M61 by the assertions of ``ask_stat_check``, M62 by the row
reads of ``unit-stat-agg-rows`` and M63 and M64 by the snapshot compares of
``unit-stat-agg-line-rate``.

Waived rows
-----------

M19 turns the profile row of an ID into ``512 * port - alloc``. At the shipped
sizes (four ports of 512 IDs, and one port of 256 for layout) the table has a
power-of-two number of rows, so the new function is a bijection of the rows.
The reset walk clears every row before any sweep or table command is served,
every later access to the profile and budget RAMs goes through the same
function, and sweeps of IDs out of range are masked. Only the place of each
row in the two RAMs changes, and no port can see that, so we waive the row as
an equivalent mutant.

We tried to prove this at two ports of four IDs. The equivalence checker,
after a two-cycle reset and with registers paired freely, gave no answer
within 500 s. eqy proved 522 of its 525 partitions and failed on the three
that hold the RAM addresses (``sweep_row_s0``, the profile RAM address and the
budget RAM write address). These differ by design, and eqy's partitions start
from unrelated register values, so they cannot relate the permuted RAM
contents. Neither attempt is kept as a script, because neither passes.

M39 was waived on the same grounds until its line left the mapper (see the
rows that left above). It changed ``room_s3 < cap`` into ``room_s3 <= cap`` in
the best-effort choice, which only picked which of ``S(room)`` and ``S(cap)``
became the request, and both are equal when the room equals the 16-bit cap.
