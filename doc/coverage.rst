Coverage
========

Coverage is collected in the same run of the suite that gives the result of ``make test``,
so no test runs twice. When ``coverage`` or ``ci`` is among the goals, every test of
``make test`` is built with Verilator's ``--coverage-line --coverage-user`` and writes its
own data file. ``make coverage`` then merges the files of the tests that passed with
``verilator_coverage``, and ``dv/coverage/report.py`` turns the result into line and branch
figures for every file under ``rtl/`` and a check of the cover points of :doc:`test_plan`.
Testbenches and bind files are instrumented too, but only files under ``rtl/`` are counted.

What is counted
---------------

Verilator 5.052 records three kinds of point with these options.

========  ================================================================================
Kind      Where Verilator places a point
========  ================================================================================
line      the statements of an ``always`` block or function that sit outside its branches,
          and every ``case`` item, ``default`` included
branch    each arm of an ``if`` and of a ``?:`` inside procedural code. An ``if`` without
          ``else`` still has two arms. Some arms of an ``if``-``else if`` chain are filed as
          line points instead.
user      every ``cover property`` (``--coverage-user``), counted once per clock in which it
          matches
========  ================================================================================

Continuous ``assign`` statements, port connections and assertions carry no point, so a
file made only of those (``sw_fe_gain.sv``, the packages) is listed with "no points".
Toggle, expression and state-machine coverage are not collected.

A source line is covered when a line or branch point whose statements include that line
was hit, as the ``DA`` records of ``verilator_coverage --write-info`` give it. A branch arm
is one branch point, identified by file, line, column and arm (``if``, ``else``,
``cond_then``, ``cond_else``), and it is hit when any instance in any test hit it. We read
arms from the merged data file rather than from the ``BRDA`` records, because Verilator
repeats an arm's ``BRDA`` record on every line of its body. A cover point of the test plan
is hit when the points with its label, summed over instances, matched at least once.

Only tests that pass are counted. A failing test has not shown that the logic it reached
works, so its data file is left out and the test is listed at the top of the report. The
known failures of ``dv/known_failures.txt`` are left out the same way and marked as such
in that list.

Running it
----------

``make ci`` and ``make coverage`` run the suite through the target ``coverage-suite``, which
make runs once per invocation. ``make test`` then only returns the suite's status, and
``make coverage`` runs ``dv/coverage/run.sh``, which merges and reports without starting a
simulator. ``make coverage`` alone runs the instrumented suite first and reports even when
a test fails, while ``make ci`` stops at ``make test`` as before. ``make test`` on its own
builds nothing for coverage and works in ``$(BUILD)`` as always.

The instrumented run takes the test names from ``UNIT_TESTS``, exactly as ``make test``
does, and runs ``SUITE_JOBS`` of them at a time (one per core unless set). It works in
``$(BUILD)/coverage`` (``COVERAGE_BUILD``), so the instrumented top-level testbench never
replaces the ordinary one. ``dv/scripts/run_suite.sh`` clears the data folder and rebuilds
that testbench first, logged as the test ``top_build``, because the tests that follow
share it. With ``COVERAGE_DIR`` set, ``dv/scripts/vsim.sh`` and ``dv/tb/run_top.sh`` add
the two coverage options and a data file named after the test, ``data/<test>.vsim.dat`` or
``data/<test>.top.dat``, so tests that run in parallel never share a file.

The instrumentation must not change what the testbenches see. The top-level tests, which
compare every beat with the model, give the same results and logs with and without it
(see Results).

===============================  ===================================================================
File in ``$(BUILD)/coverage``    Contents
===============================  ===================================================================
``report.txt``                   the report printed by ``make coverage``
``merged.dat``                   the merged data of every passing test
``line.info``, ``branch.info``   lcov files of the line and branch points, for any lcov viewer
``annotate/``                    every source with its counts (``verilator_coverage --annotate``),
                                 uncovered lines marked with ``%``
``data/``                        the data file of each test and the file list of each build
``logs/<test>.log``              the output of each ``make test-<test>``, with its exit status
                                 and seconds in ``logs/<test>.result``
``suite.result``                 the exit status of the suite, returned by ``make test``
===============================  ===================================================================

Pass rule
---------

``make coverage`` passes only when all of these hold:

- Line and branch coverage of ``rtl/``, after exclusions, are each at least 90 %.
- Every cover point named in the test plan was hit.
- Every ``.sv`` file of a shipped file list (``rtl/*/sw_*.f``) was simulated by a passing
  test, or holds no procedural code.
- Every test of the list, and the testbench build, left a log and a result, every passing
  test wrote a data file, every tool ran, and every line of its output was parsed.
- Every exclusion still points at a coverage point, and no excluded point was hit.

The report lists the uncovered lines and branch arms of each file, then every failed
check, and ends with one line of this form::

  coverage: lines NN.N%, branches NN.N%, cover points N/M

Exclusions
----------

``dv/coverage/exclusions.txt`` holds one exclusion a line: the file, the place and the
reason. The place is a function or task name followed by ``()``, which stands for the
lines from its header to its ``endfunction`` or ``endtask``, or a line or a range
(``79-84``). A name follows the code when other lines of the file are added or removed, so
we use one wherever the excluded code is a whole function. The points on those lines leave
both the count and the total.

We exclude only code that no input can reach, such as the ``default`` arm of a ``case``
that lists every value of its selector or a constant function that runs at elaboration.
Code that a test should reach is never excluded, even when the test is hard to write.
Saturation arms of arithmetic, for example, stay in the count unless the widths
themselves prove that the limit cannot be crossed. The report fails an exclusion whose
lines hold no point, because the code has moved, one whose points were hit, because that
code is reachable after all, and a name that is not found exactly once in its file.

The list holds three constant functions. Each is called only to set a localparam, so
Verilator evaluates it at elaboration and its line points can never be hit in simulation.

==============================  ======================  ==================================
File (``rtl/``)                 Function                Sets
==============================  ======================  ==================================
``regs/sw_regs.sv``             ``build_word_masks``    ``WORD_MASK``, the writable bits of
                                                        every mode word
``regs/sw_regs.sv``             ``build_entry_reset``   ``ENTRY_RESET``, the reset value of
                                                        every mode entry
``timing/sw_timing_loop.sv``    ``reset_work``          ``RESET_WORK``, the reset value of
                                                        the loop's working copy
==============================  ======================  ==================================

Results
-------

The figures below come from ``make coverage`` in a local run of ``make ci`` on this
release, with every test passing except the 22 known failures of ``make test``, which are
not counted. The report gave ``coverage: lines 99.7%, branches 96.4%, cover points 9/9``:
4,600 of 4,612 lines and 1,004 of 1,042 branch arms, with the three constant functions above
excluded. That run stopped at ``make mutants`` (row 14, since waived), so ``make coverage``
was run on its own afterwards in the same clone, on the data that the suite had written. Every file not listed below was at 100 % of both.

==================================  =======  ===========
File (``rtl/``), below 100 %        Lines    Branch arms
==================================  =======  ===========
``asym/sw_asym.sv``                 63/63    12/14
``asym/sw_asym_limit.sv``           83/83    4/6
``detect/sw_detect_runs.sv``        129/130  29/30
``framer/sw_framer_ctrl.sv``        225/229  49/50
``framer/sw_framer_packer.sv``      117/120  25/26
``interp/sw_interp_nco.sv``         125/125  44/46
``lqc/sw_lqc_judge.sv``             185/185  45/46
``regs/sw_regs.sv``                 351/351  97/102
``timing/sw_tl_detector.sv``        167/167  43/50
``timing/sw_tl_filter.sv``          102/105  34/38
``timing/sw_tl_lock_fsm.sv``        262/262  63/70
``timing/sw_tl_verdict_queue.sv``   38/38    5/6
``viterbi/sw_vit_acs.sv``           96/97    14/16
``viterbi/sw_vit_levels.sv``        119/119  26/28
==================================  =======  ===========

Instrumentation does not change the results. The top-level tests, run once with and once
without coverage, gave the same result and the same log apart from the simulator's
wall-time and speed figures, and took 1.7 % longer with coverage. The instrumented
top-level testbench takes about twice as long to build.

The arms not reached are mostly saturation and limit branches that the channel streams do
not drive (the limit equalizer's clip of a negative level, the kick-sum limits of the NCO,
the loop filter's integrator clamps, the ACS metric guards) and lock-state branches for
events that never meet in one clock in any stream. The 7 arms of ``sw_tl_detector`` lie
in the pairing of marks and spaces (:doc:`units/timing_loop`, Marks and spaces apart). No
test reaches the limit of two pairs per word or the clamp of an unpaired count at 15, and
where long marks pair with long spaces every word has at least as many long-mark as
long-space violations.
``rtl/common/sw_sp_ram.sv`` has no point of its own, because the wrapper only selects the
RAM model or the macro. The model is reached through the capture buffer of the quality
monitor.