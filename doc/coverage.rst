Code coverage
=============

The simulator that runs ``make test`` counts no coverage, so ``make coverage``
builds every C++ testbench a second time with Verilator, with line and user
coverage on and assertions enabled. Each test then runs with its usual
arguments and writes its own data file. The data files are merged with
``verilator_coverage`` and a short script computes line and branch figures per
file, per unit and in total over ``rtl/``. The checkers in ``rtl/check`` and
the RAM macro models in ``rtl/ram/macros`` are left out.

Method
------

The testbenches are not changed. The coverage make file runs each
testbench's own build and test rules with the build folder set to
``build/coverage`` and the simulator command replaced by
``dv/coverage/verilate.sh``. That script calls Verilator and binds a small
writer module into the top module of the build. The writer saves the counters
from a ``final`` block. A testbench must therefore call ``final()`` on its
model before it returns. The run lines are taken from a dry run of the test rules, and
``+verilator+coverage+file+`` is added to each one. The grant tests run on
the top-level binary, because ``grant.mk`` builds the same sources with the
same options a second time. The target checks that the two build commands
still agree.

Verilator places its points as follows, and the script counts them so:

- A line point covers one block of statements and lists the source lines it
  spans. A line is hit when any point that spans it was hit. Continuous
  assignments and declarations carry no line point.
- Branch points are the two arms of every ``if`` (an ``if`` without ``else``
  still has an ``else`` arm), the two arms of every conditional operator, and
  every case item including ``default``.
- Points at one place in the source are added up over instances and builds.
  A point is hit when any instance hit it.
- Toggle and expression coverage are not measured.

A run that fails its own checks still counts, because the stimulus was
applied. Its verdict is printed. A run that ends without writing its data
file (an assertion stops Verilator at once, for example) makes the target
fail.

Running
-------

.. code-block:: sh

   make coverage          # build, run and report
   make coverage-report   # report again from the data of the last run

The target prints one row per file and per unit, then every point not hit,
the hit count of every cover property in the checkers, and a closing line
``coverage: lines N.N%, branches N.N%``. It fails when lines or branches are
below 90%, when a cover property was never hit, or when the checkers hold no
cover property at all. Listing ``coverage-target`` in
``dv/known_failures.txt`` turns those misses into known issues. A missing tool
or data file, a line of the merged file that cannot be parsed, an exclusion
that no longer matches its source, or an RTL file changed after the builds
started always fails the target.

Results
-------

These figures come from one run of ``make coverage`` on the current tree,
with the checkers' cover properties in place. Each unit was measured by that
target, from its own unit tests (named below) together with every top-level
test that was run. All 82 runs passed and wrote their data. On a shared
8-core machine the target took 8 minutes when every build started from clean
and under 3 minutes when the builds were reused. The builds take most of that
time.

======== ============================== ================= =================
unit     unit tests                     lines             branches
======== ============================== ================= =================
buf      ``unit-buf*``                  244/244 (100%)    124/126 (98.4%)
cls      ``unit-cls*``                  109/109 (100%)    36/36 (100%)
csr      ``unit-csr*``                  324/325 (99.7%)   149/150 (99.3%)
dba      ``unit-dba-*``                 365/365 (100%)    156/156 (100%)
dem      ``unit-mapdem-dem*``           253/253 (100%)    89/89 (100%)
ing      ``unit-ing-*``                 360/360 (100%)    111/112 (99.1%)
map      ``unit-mapdem-map*``           138/138 (100%)    42/42 (100%)
pol      ``unit-pol-*``                 231/231 (100%)    106/107 (99.1%)
qm       ``unit-qmsch-*``               285/285 (100%)    125/125 (100%)
ram      all                            12/12 (100%)      8/8 (100%)
sch      ``unit-qmsch-*``               232/232 (100%)    109/109 (100%)
tl       ``unit-tl-*``                  519/521 (99.6%)   165/167 (98.8%)
top      ``top-*``                      23/23 (100%)      none
total                                   3095/3098 (99.9%) 1220/1227 (99.4%)
======== ============================== ================= =================

Note that a Verilator line point covers a whole block of statements and that
continuous assignments carry none. These figures say less than the same
percentages from a tool that counts every statement. The points not hit are
these:

============================ ============================================= ==========================================
point                        what it is                                    stimulus that would hit it
============================ ============================================= ==========================================
``ask_csr.sv`` fault limit   a write of the per-port ``FAULT_LIMIT``       that register added to ``top-regs``
``ask_ing.sv`` word count    the saturating arm of the frame word count    a frame of more than 65,535 words
``ask_pol_mul.sv`` product   the saturating arm of the refill product      a context idle long enough at a high rate
``ask_buf_reclaim.sv``       the shared chain queue refusing a move when   a reclaim backlog above the queue depth,
                             it is full (two arms)                         which legal traffic cannot reach
``ask_tl.sv`` report lag     the clamp of ``REPORT_LAG`` to 1,024 words    a ``REPORT_LAG`` above 1,024
``ask_tl.sv`` stream stop    a map stream still busy in the rotate cycle   grant ready held low to the end of a frame
``ask_tl_terminal.sv``       a fault count held at 255                     255 faulty bursts of one terminal with
                                                                           ``FAULT_LIMIT`` 0
============================ ============================================= ==========================================

Exclusions
----------

Exclusions are kept in ``dv/coverage/exclusions.txt``, one a line. Each gives
the file, a piece of text found on exactly one line of it, the number of lines
from that line on, and the reason. The text keeps an exclusion in place when
lines move, and the target fails when the text is gone or no point is left on
the excluded lines. Every point that starts on an excluded line is dropped
from both figures.

============================ ==============================================================
lines                        reason
============================ ==============================================================
``ask_dba.sv`` phase default All eight values of the three-bit pass phase are listed in the
                             case, so its default arm cannot be taken.
``ask_tl.sv`` handover arms  The register block refuses a ``HANDOVER_CYCLE`` above 38,000,
                             so a handover never starts in the last cycle of a frame and
                             its ``frame_last`` arms are dead in the block.
``ask_tl_delim.sv`` judge    Verilator places the counter of an arm that ends in ``return``
                             after the return, so these arms always read zero. The on-time
                             and out-of-window outcomes are checked by the delimiter tests.
============================ ==============================================================

Cover points
------------

The checkers hold 22 cover properties, one or two per case of the test plan.
They are listed with the tests that hit them in ``doc/verification.rst``. A
point counts the cycles in which its expression held, so a frame event counts
once and a state such as empty free lists counts every cycle it lasts. These
are the counts of the run above, added up over every instance and build:

============== ============================== ========
checker        point                          hits
============== ============================== ========
``ask_qm``     ``cover_admit_meets_pop``      2,935
``ask_qm``     ``cover_admit_meets_last_pop`` 1,024
``ask_pol``    ``cover_four_slot_chain``      13,865
``ask_pol``    ``cover_frame_behind_config``  8,275
``ask_pol``    ``cover_elapsed_clamped``      63
``ask_ing``    ``cover_truncated``            279
``ask_ing``    ``cover_runt``                 12,242
``ask_ing``    ``cover_reclaim``              5,590
``ask_ing``    ``cover_reclaim_chain``        3,609
``ask_buf``    ``cover_reclaim_from_ingress`` 6,344
``ask_buf``    ``cover_reclaim_from_queues``  12,220
``ask_buf``    ``cover_both_lists_empty``     61,143
``ask_tl``     ``cover_fallback_handed``      23
``ask_tl``     ``cover_delim_on_time``        1,385
``ask_tl``     ``cover_delim_out_of_window``  209
``ask_tl``     ``cover_delim_missing``        395
``ask_tl``     ``cover_delim_on_edge``        210
``ask_tl``     ``cover_rate_switch_due``      21
``ask_dba``    ``cover_clipped_map``          49
``ask_dem``    ``cover_report_meets_read``    350
``ask_csr``    ``cover_command_before_init``  5
``ask_csr``    ``cover_read_with_write``      98
============== ============================== ========

Every point is hit in the full-size build. Like lines and branches, a cover
point counts once per source line, added up over every instance and build,
so ``make coverage`` passes. Some instances of the checkers never hit their
points, and a count per instance would report 22 misses:

- the layout-size checkers of ``ask_pol``, ``ask_dba``, ``ask_dem`` and
  ``ask_tl`` (``top-layout-regs``, ``top-layout-random`` and
  ``unit-dba-layout`` are short and never reach these cases), 3 points for
  ``ask_pol``, 6 for ``ask_tl`` and one each for the other two;
- the timeline checkers of ports 1 to 3 for the out-of-window, missing and
  window-edge points, because no test sends such a delimiter report on those
  ports, and those of ports 2 and 3 for the rate switch, because
  ``top-grant-rate-switch`` switches ports 0 and 1 only.

What was not run
----------------

- Six long top-level tests are skipped to keep the target short:
  ``top-grant-intervals``, ``top-grant-maps``, ``top-grant-all-ids``,
  ``top-grant-strobes``, ``top-random-2`` and ``top-random-rinit-4``. In an earlier run
  with them, none of them hit a line or branch that the other tests missed.
- No test was extended for the cover points. The per-instance misses above
  would need the delimiter tests repeated on ports 1 to 3 and longer
  layout-size tests of the policer, timeline, allocation engine and demand
  tracker.
