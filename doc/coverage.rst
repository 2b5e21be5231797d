Coverage
========

``make coverage`` runs every test of ``make test`` once more, on simulators built with
Verilator's ``--coverage-line --coverage-user``. Each test writes its own data file, the
files of the tests that pass are merged with ``verilator_coverage``, and
``dv/coverage/report.py`` turns the result into line and branch figures for every file
under ``rtl/`` and a check of the test plan's cover points (:doc:`test_plan`, section
"Cover points"). Testbenches and bind files are instrumented too, but only files under
``rtl/`` are counted.

What Verilator measures
-----------------------

Verilator 5.052 records three kinds of point with these options:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Kind
     - Where Verilator places a point
   * - line
     - the statements of an ``always`` block or function that sit outside its branches,
       and every ``case`` item, ``default`` included
   * - branch
     - each arm of an ``if`` and of a ``?:`` inside procedural code. An ``if`` without
       ``else`` still has two arms. Some arms of an ``if``-``else if`` chain are filed as
       line points instead.
   * - user
     - every ``cover property`` (``--coverage-user``), counted once per clock in which
       it matches

Continuous ``assign`` statements, port connections and assertions carry no point, so a
file made only of those (``sw_fe_gain.sv``, the packages) is listed with "no points".
Toggle, expression and state-machine coverage are not collected.

The report counts source lines and branch arms as follows:

- A source line is covered when a line or branch point whose statements include that
  line was hit. These are the ``DA`` records that ``verilator_coverage --write-info``
  writes for the line and branch points, so a line reads as covered when any point on
  it was hit.
- A branch arm is one branch point, identified by file, line, column and arm (``if``,
  ``else``, ``cond_then``, ``cond_else``). It is hit when any instance, in any test,
  hit it. We read arms from the merged data file rather than from the ``BRDA`` records,
  because Verilator repeats an arm's ``BRDA`` record on every line of its body.
- A cover point of the test plan is hit when the points with its label, summed over
  instances, matched at least once.

Only tests that pass are counted. A failing test has not shown that the logic it
reached works, so its data file is left out and the test is listed at the top of the
report.

Running it
----------

``make coverage`` takes the test names from ``UNIT_TESTS``, exactly as ``make test``
does, and runs ``SUITE_JOBS`` of them at a time (4 unless set). It works in
``$(BUILD)/coverage`` (``COVERAGE_BUILD``), so the coverage build of the top-level
testbench never replaces the ordinary one. The unit tests whose recipes write to a fixed
``build/<unit>`` folder are rebuilt there with coverage.

When ``COVERAGE_DIR`` is set, ``dv/scripts/vsim.sh`` adds the two coverage options and
``+verilator+coverage+file+`` with a file named after the test (``COVERAGE_TEST``), and
``dv/tb/run_top.sh`` does the same for each top-level test. Without it both scripts
behave as before. Each test therefore writes ``data/<test>.vsim.dat`` or
``data/<test>.top.dat``, and tests that run in parallel never share a file.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File in ``$(BUILD)/coverage``
     - Contents
   * - ``report.txt``
     - the report printed by ``make coverage``
   * - ``merged.dat``
     - the merged data of every passing test
   * - ``line.info``, ``branch.info``
     - lcov files of the line and branch points, for any lcov viewer
   * - ``annotate/``
     - every source with its counts (``verilator_coverage --annotate``), uncovered
       lines marked with ``%``
   * - ``logs/<test>.log``
     - the output of each ``make test-<test>``

Pass rule
---------

``make coverage`` passes only when all of these hold:

- Line and branch coverage of ``rtl/``, after exclusions, are each at least 90 %.
- Every cover point named in the test plan was hit.
- Every ``.sv`` file of a shipped file list (``rtl/*/sw_*.f``) was simulated by a passing
  test, or holds no procedural code.
- Every passing test wrote a data file, every tool ran, and every line of its output was
  parsed.
- Every exclusion still points at a coverage point, and no excluded point was hit.

The report lists the uncovered lines and branch arms of each file, then every failed
check, and ends with one line of this form::

  coverage: lines NN.N%, branches NN.N%, cover points N/M

Exclusions
----------

``dv/coverage/exclusions.txt`` holds one exclusion a line: the file, a line or a range
(``79-84``) and the reason. The points on those lines leave both the count and the
total. We exclude only code that no input can reach, such as the ``default`` arm of a
``case`` that lists every value of its selector or a constant function that runs at
elaboration. Code that a test should reach is never excluded, even when the test is hard
to write. Saturation arms of arithmetic, for example, stay in the count unless the widths
themselves prove that the limit cannot be crossed.

The report fails an exclusion whose lines hold no point, because the code has moved and
the line numbers must be corrected. It also fails an exclusion whose points were hit,
because that code is reachable after all.

The list holds one entry at present: ``build_word_masks`` in ``sw_regs.sv``, which is
only called to set the localparam ``WORD_MASK``.

Results
-------

The figures below come from ``make coverage`` in the last full CI run (``.ci/run`` on a
clean clone, eight jobs). Every test passed except ``top_sync_run_CD8``, the known
failure, which is not counted. The run reported
``coverage: lines 99.5%, branches 96.9%, cover points 8/8`` and passed.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - File (``rtl/``), below 100 %
     - Lines
     - Branch arms
   * - ``detect/sw_detect_runs.sv``
     - 126/127 (99.2 %)
     - 27/28 (96.4 %)
   * - ``detect/sw_detect_slicer.sv``
     - 78/78 (100 %)
     - 10/12 (83.3 %)
   * - ``framer/sw_framer_ctrl.sv``
     - 171/175 (97.7 %)
     - 29/30 (96.7 %)
   * - ``framer/sw_framer_packer.sv``
     - 170/173 (98.3 %)
     - 48/48 (100 %)
   * - ``interp/sw_interp_nco.sv``
     - 249/253 (98.4 %)
     - 66/68 (97.1 %)
   * - ``timing/sw_tl_filter.sv``
     - 156/159 (98.1 %)
     - 32/36 (88.9 %)
   * - ``timing/sw_tl_lock_fsm.sv``
     - 167/167 (100 %)
     - 37/42 (88.1 %)

Every other file under ``rtl/`` reached 100 % of its lines and branch arms. The
reciprocal table (``sw_interp_recip_rom.sv``) contributes 516 lines, one per entry.

Least-covered files
~~~~~~~~~~~~~~~~~~~

Every gap below is reachable and needs a test, not an exclusion. Most of them are
saturation limits that the current streams never drive.

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - File
     - Branch arms
     - What is never reached
   * - ``rtl/detect/sw_detect_slicer.sv``
     - 10/12
     - both limits of ``clamp_difference`` (lines 53 and 54), because no test feeds two
       samples whose difference leaves the 8-bit range
   * - ``rtl/timing/sw_tl_lock_fsm.sv``
     - 37/42
     - saturation of the quiet, lock, loss and window counters at 255 (lines 84 to 87)
       and of the hold-bit counter (line 132), and loss of lock on the violation count
       in ``LOCK_PHASE_ACQ`` (lines 156 and 157) while ``timing_loop_random`` fails
   * - ``rtl/timing/sw_tl_filter.sv``
     - 32/36
     - both limits of ``clamp_freq`` and ``clamp_delta`` (lines 43, 44, 49 and 50), and
       the upper and lower saturation of the stage 2 correction (lines 181 to 184)
   * - ``rtl/detect/sw_detect_runs.sv``
     - 27/28
     - a run shorter than the minimum that rule A does not explain (lines 204 and 205)
   * - ``rtl/interp/sw_interp_nco.sv``
     - 49/50
     - the kick-sum limits (lines 66 to 69) and phase saturation on a step in lane 3
       (lines 458 and 459)
   * - ``rtl/framer/sw_framer_ctrl.sv``
     - 29/30
     - a switch request withdrawn in ``REQ_PREDICT`` or ``REQ_REQUEST`` (lines 233, 234,
       242 and 243), and the miss counter at its maximum (line 114)
   * - ``rtl/framer/sw_framer_packer.sv``
     - 48/48
     - a packet that lost its last mark and closes where the next one starts (lines 219
       to 221)

Cover points and files not reached
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - ``axis_slip_c``
     - No top-level stream contains a slip. The framer unit tests cover slips, but the
       cover point watches the AXI4-Stream port.
   * - ``axis_inserted_c``
     - No top-level stream delivers a frame that starts on an inserted sync. A stream
       with a sync pattern damaged beyond the tolerance after framing would reach it.
   * - ``rtl/common/sw_sp_ram.sv``, ``rtl/common/sw_sp_ram_model.sv``
     - The capture buffer of the quality monitor is their only user, and the quality
       monitor is not built yet.
