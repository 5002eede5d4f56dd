Code coverage
=============

The simulator that runs ``make test`` counts no coverage, so ``make coverage``
builds the C++ testbenches a second time with Verilator, with line and user
coverage on and assertions enabled. Each test it runs keeps its usual
arguments and writes its own data file. It runs only the tests listed as kept
below, which reach every point that the whole set of tests reaches. The data files are merged with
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
from a ``final`` block. The script also splits generated functions at 1,000
statements, because the unsplit sequential block of the top level is one
function of some 11,000 lines. The build then takes a third of the processor
time and runs as fast with the same counts (*Top-level verification of the
frame path and registers*, Run time). A testbench must therefore call ``final()`` on its
model before it returns.

Every binary is built first, with ``make -k -j$(JOBS)`` and the two
top-level binaries first, because they take longest. The tests then start in
the order of ``dv/test_seconds.txt``, longest first, as in ``make test``.
Under ``make ci-steps`` the builds and runs take their jobs from the job slots
that the four long CI steps share. ``dv/run_test.sh`` adds ``+verilator+coverage+file+`` with the test's
own data file to each run when the coverage make file sets
``COVERAGE_RUN_DATA``. A dry run first checks that every test in the target
runs through ``dv/run_test.sh``, because a test that did not would write no
data file.

The simulator of ``make test`` writes no coverage counts, so the tests run a
second time here, and ``make coverage`` never reads the results of
``make test``. It clears its own data and results before every run and fails on
an RTL file changed after its builds started, so it cannot report the counts of
an older tree. ``tools/README.rst`` gives the experiment behind this.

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

Choice of runs
--------------

Most tests reach no line, branch or cover point that other tests do not
reach too, and the coverage runs of every test take 92 processor-minutes,
against 9 to 12 for the runs of ``make test`` since the checkers were made cheap in
its simulator. ``make coverage-select`` therefore runs every test with coverage
and hands the data files to ``dv/coverage/choose_runs.py``, which reads each
run's hit points the way the report counts them (lines and branches inside the
exclusions left out, cover points by source line) and picks runs greedily by
new points per processor second until every point that any run hit is hit.
It then drops each picked run, longest first, that the others make redundant,
and writes the rest to ``dv/coverage/skipped.txt``. The file is generated and
says so. It fails without writing when a run did not pass or left no data.

``make coverage`` leaves out the tests of that file, so its figures are those
of the whole set on the tree the file was chosen on. A test that is not in
the file, a new one for example, is always run. A later change can move a
point to a skipped test. The target then reports the point as missed, or the
figures fall, and ``make coverage-select`` is run again. ``make test`` runs
every test.

The current file was chosen on the tree with hierarchical policing and its
unit and top-level tests, just before the per-aggregate counter add was split
at the RAM output. Its full run (204 tests, all passed) reached 6,432
points. 26 runs keep all of them, in 121 of the 5,537 processor seconds:
``top-grant-drift-corners``, ``top-layout-regs``, ``top-layout-random`` and
23 unit tests. Two of these are aggregate tests (``unit-pol-agg-clamp`` and
``unit-pol-agg-random-init``). The other aggregate tests reach no point that
the kept runs miss.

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
``dv/known_failures.txt`` turns the misses that match its expected result
into known issues, and every other miss still fails. A missing tool
or data file, a line of the merged file that cannot be parsed, an exclusion
that no longer matches its source, or an RTL file changed after the builds
started always fails the target.

Results
-------

These figures come from the coverage step of ``.ci/run`` on the tree of the
README, in which the mapper takes its suppressed bits at the pass start. It
ran the 26 tests kept by the choice above, all of them passing, with the
exclusions below in place. The choice was made on the tree with hierarchical
policing, before the per-VLAN and per-aggregate counters came to share one
counter bank, and the three tests added since are not among the 26. On that tree, ``make coverage`` and ``make coverage-report
COVERAGE_SKIP=`` on the data of the full run of all 204 tests gave the same
figures except for ``stat``, which had 300 lines, and the total of 4554/4555
lines, and after the split counter add ``make coverage`` gave 307 lines and
113 branches for ``stat`` (4561/4562 and 1809/1815 in all). The shared bank
left ``stat`` with 240 lines and 84 branches, and the mapper's pass copy of
the suppressed bits added five lines and two branches to ``map``, all hit.

======== ================== =================
unit     lines              branches
======== ================== =================
buf      258/258 (100%)     124/124 (100%)
cls      109/109 (100%)     36/36 (100%)
csr      510/510 (100%)     220/220 (100%)
dba      908/908 (100%)     384/387 (99.2%)
dem      384/384 (100%)     130/130 (100%)
ing      340/340 (100%)     111/112 (99.1%)
map      296/296 (100%)     95/95 (100%)
pol      259/259 (100%)     127/127 (100%)
qm       285/285 (100%)     125/125 (100%)
ram      31/32 (96.9%)      17/18 (94.4%)
sch      232/232 (100%)     109/109 (100%)
stat     240/240 (100%)     84/84 (100%)
tl       622/622 (100%)     220/221 (99.5%)
top      25/25 (100%)       none
total    4499/4500 (99.98%) 1782/1788 (99.7%)
======== ================== =================

On the tree before hierarchical policing the same target gave 4446/4447 lines
and 1762/1769 branches. Every line and branch added by the aggregate lane
(``ask_pol.sv``, ``ask_pol_lane.sv``), the aggregate table decode in the
register block and the counters (``ask_stat.sv`` and the shared counter bank
``ask_stat_bank.sv``) is hit, so no exclusion was added. The saturating arm of
the refill product in ``ask_pol_mul.sv``, which no run hit before, is now hit
by ``unit-pol-agg-clamp``.

The line of ``ask_ram_2p`` not hit and one of its branches belong to the
plain macro columns of a two-port RAM, whose read enable is never asserted
in a coverage run. The only such instance is the mapper's budget RAM in the
macro build of ``unit-mapdem``, and that build runs only the demand tests
(``unit-mapdem-dem-macros`` and ``unit-mapdem-report-age-macros``, neither of
which reads the mapper). On an earlier tree the map test, run alone on that
build with coverage outside any make target and with no log kept, passed and
took the arm. No test of the suite does this.

Note that a Verilator line point covers a whole block of statements and that
continuous assignments carry none. These figures say less than the same
percentages from a tool that counts every statement. The branches not hit are
these:

==================================== ========================================================
point                                what it is
==================================== ========================================================
``ask_dba_fill.sv:247``              the extension limited by the ID's maximum headroom
``ask_dba_tally.sv:125``, ``:126``   saturation of the per-port request sums at 17 bits
``ask_ing.sv:163``                   the saturating arm of the frame word count
``ask_ram_2p.sv:115``                a read of the plain macro columns (see above)
``ask_tl.sv:223``                    the clamp of ``REPORT_LAG`` to 1,024 words
==================================== ========================================================

The clamp in ``ask_tl`` is dead at the top level, because the register block
refuses a ``REPORT_LAG`` above 1,024, but the unit testbench drives the
registers directly and could reach it. It is therefore not excluded. No test
of the full run hit any of these points.

Every one of the 69 cover properties was hit in all three runs.
``coverage-target`` is not listed in ``dv/known_failures.txt``.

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
``ask_dba.sv`` phase default The pass phase register is only ever loaded with the nine
                             phases listed in the case, so its default arm cannot be taken.
``ask_tl.sv`` handover arms  The register block refuses a ``HANDOVER_CYCLE`` above 38,000,
                             so a handover never starts in the last cycle of a frame and
                             its ``frame_last`` arms are dead in the block.
``ask_tl_delim.sv`` judge    Verilator places the counter of an arm that ends in ``return``
                             after the return, so these arms always read zero. The on-time
                             and out-of-window outcomes are checked by the delimiter tests.
``ask_dba_share.sv`` default The share state has three bits and the case lists all eight
                             states, so its default arm cannot be taken.
``ask_ram_2p.sv`` lane count ``lane_count`` is only called for localparams, so it runs at
                             elaboration. Verilator still gives its lines run-time
                             counters, which stay at zero.
``ask_map.sv`` tree sizes    ``tree_rows`` and ``tree_levels`` size the compressor tree and
                             are only called for localparams, so they run at elaboration.
============================ ==============================================================

Cover points
------------

The checkers hold 69 cover properties, one or more per case of the test plan.
They are listed with the tests that hit them in *Top-level verification of the
frame path and registers*. A
point counts the cycles in which its expression held, so a frame event counts
once and a state such as empty free lists counts every cycle it lasts. These
are the counts of an earlier full run, added up over every instance and build,
except those of the five aggregate points, which come from the full run of
``make coverage-select`` on the current tree:

================== ======================================== =========
checker            point                                    hits
================== ======================================== =========
``ask_buf``        ``cover_reclaim_from_ingress``           20,280
``ask_buf``        ``cover_reclaim_from_queues``            40,247
``ask_buf``        ``cover_chain_backlog``                  13,463
``ask_buf``        ``cover_both_lists_empty``               179,766
``ask_cls``        ``cover_policer_refused``                8,803
``ask_csr``        ``cover_command_before_init``            6
``ask_csr``        ``cover_replay_scale_row``               610
``ask_csr``        ``cover_queue_full``                     155,571
``ask_csr``        ``cover_pass_after_replay``              145
``ask_csr``        ``cover_read_with_write``                115
``ask_csr``        ``cover_replay_aggregate_after_policer`` 238
``ask_csr``        ``cover_stat_aggregate``                 417
``ask_dba``        ``cover_clipped_map``                    98
``ask_dba``        ``cover_cut_in_assured_parts``           512
``ask_dba``        ``cover_both_rounds``                    213
``ask_dba``        ``cover_round_without_weight``           24
``ask_dba``        ``cover_last_sweep_gives``               2,505
``ask_dba``        ``cover_fill_gives``                     233
``ask_dba``        ``cover_extension``                      14
``ask_dem``        ``cover_report_meets_read``              342
``ask_dem``        ``cover_report_forwarded``               6
``ask_dem``        ``cover_estimate_grows``                 162
``ask_dem``        ``cover_estimate_collapses``             3,905
``ask_dem``        ``cover_used_event``                     62,209
``ask_ing``        ``cover_truncated``                      397
``ask_ing``        ``cover_runt``                           12,649
``ask_ing``        ``cover_reclaim``                        12,896
``ask_ing``        ``cover_reclaim_chain``                  4,140
``ask_map``        ``cover_scale_between``                  781,584
``ask_map``        ``cover_commit_deferred``                143
``ask_map``        ``cover_best_effort``                    16,518
``ask_pol``        ``cover_four_slot_chain``                25,072
``ask_pol``        ``cover_frame_behind_config``            8,283
``ask_pol``        ``cover_elapsed_clamped``                63
``ask_qm``         ``cover_admit_meets_pop``                4,502
``ask_qm``         ``cover_admit_meets_last_pop``           1,468
``ask_stat``       ``cover_command_meets_update``           2,852
``ask_stat``       ``cover_clear_meets_update``             532
``ask_stat``       ``cover_clear_meets_row_neighbour``      114
``ask_stat``       ``cover_command_phase``                  11,513
``ask_stat``       ``cover_all_ports_charge``               34,483
``ask_stat``       ``cover_command_before_init``            4
``ask_stat``       ``cover_agg_command_meets_update``       2,512
``ask_stat``       ``cover_agg_clear_meets_update``         815
``ask_stat``       ``cover_agg_clear_meets_row_neighbour``  785
``ask_stat_grant`` ``cover_charge_held``                    407
``ask_stat_grant`` ``cover_command_blocked``                4,008
``ask_stat_grant`` ``cover_forward_from_write``             369,452
``ask_stat_grant`` ``cover_forward_from_last_write``        304,770
``ask_stat_grant`` ``cover_charge_at_command``              407
``ask_tl``         ``cover_handover_cut``                   18
``ask_tl``         ``cover_drift_dropped``                  234
``ask_tl``         ``cover_drift_two_events``               0
``ask_tl``         ``cover_drift_pop_meets_push_full``      142
``ask_tl``         ``cover_ranging_dropped``                87
``ask_tl``         ``cover_ranging_pop_meets_push_full``    170
``ask_tl``         ``cover_fallback_handed``                25
``ask_tl``         ``cover_delim_on_time``                  10,700
``ask_tl``         ``cover_delim_out_of_window``            378
``ask_tl``         ``cover_delim_missing``                  804
``ask_tl``         ``cover_delim_on_edge``                  377
``ask_tl``         ``cover_rate_switch_due``                49
================== ======================================== =========

Like lines and branches, a cover point counts once per source line, added up
over every instance and build. Some instances of the checkers never hit their points. In the earlier
run with 22 points a count per instance reported 22 misses, and we have not
counted them again:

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

- ``make coverage`` runs 26 of the 204 tests (see Choice of runs). The other
  178 were run with coverage once, by ``make coverage-select`` on the current
  tree, and all passed, so every point not hit above was looked for in every
  test. The top-level aggregate tests (``top-agg-*``,
  ``top-layout-agg-line-rate`` and ``top-commit-aggregate``) ran with
  coverage only there.
- Cover points were not counted per instance on this tree. The per-instance
  misses listed under Cover points are those of the earlier run, and we do
  not know whether the layout-size checkers hit the five aggregate points.
- ``top-grant-drift-corners``, ``top-grant-event-wrap`` and
  ``top-layout-event-wrap`` were written for the missed timeline points. On
  an earlier tree ``top-grant-drift-corners`` and ``top-grant-event-wrap``
  were run alone with the coverage build of the full size and counted per
  instance from their data files. Between them every timeline checker of
  ports 0 to 3 hits the on-time, out-of-window, missing and window-edge
  points, the dropped and pop-meets-push points of both queues, and ports 2
  and 3 hit the rate switch. ``cover_drift_two_events`` is hit on port 0
  only, and ``cover_fallback_handed`` and ``cover_handover_cut`` are left to
  the other tests.
- Three layout-size points of ``ask_pol`` cannot be reached at the top
  level. Their reasons are kept as comments in
  ``dv/coverage/exclusions.txt``, because the report adds up every instance
  and build and reads no per-instance entry.
- On an earlier tree ``top-layout-pass-time`` and ``top-layout-report-sweep``
  were each run alone with the coverage build of the layout size and counted
  from their data files. The first hits ``cover_clipped_map`` of the
  layout-size allocation engine 6 times, and the second hits
  ``cover_report_meets_read`` of the layout-size demand tracker 3 times.
