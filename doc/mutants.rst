Mutants
=======

A mutant is a deliberate one-line fault in the RTL. We put it in a copy of the
repository and run the test named for it. The test must fail, through its own
comparison, one of the design's assertions or its cycle watchdog. A mutant that still
passes shows a gap in the tests. It gets a new test, or it is shown to be equivalent to
the design with eqy or mcy, and at most two survivors may be waived, each with a reason.

The mutants live in ``dv/mutants/mutants.tsv``, one row each:

.. list-table::
   :header-rows: 1

   * - Column
     - Meaning
   * - ``id``
     - row number, never reused
   * - ``file``, ``line``
     - the line as drawn
   * - ``class``
     - ``control`` or ``data`` (rule below)
   * - ``operator``
     - the fault applied
   * - ``old``, ``new``
     - the line before and after, verbatim
   * - ``test``
     - the ``make test-<name>`` target expected to catch it

The table is committed before any run. A row leaves it only when its line no longer
builds or is gone, and later draws only add rows.

Drawing
-------

``dv/mutants/draw.sh`` draws the lines. The candidates are the lines of every ``.sv``
file under ``rtl/`` to which at least one operator applies. Packages, include files,
the generated reciprocal table, declarations, loop headers, asynchronous reset tests,
assertions and checker logic under ```ifndef SYNTHESIS`` are left out.

A candidate is control when it sits in an ``always_ff`` block, names a valid, ready,
state, counter, pointer, enable, reset, load, switch, lock, tag or flag signal, or holds
a branch condition. Every other candidate is data. Each class is drawn once with
``shuf`` and a fixed ``--random-source``, 15 control lines and 15 data lines for the
first 30 rows. Lines already in the table are never drawn again.

The operators, in their fixed order, are: ``==`` to ``!=``, ``!=`` to ``==``, ``&&`` to
``||``, ``||`` to ``&&``, ``+`` to ``-``, ``-`` to ``+``, ``<`` to ``<=``, ``>=`` to
``>``, ``>`` to ``>=``, ``1'b1`` to ``1'b0``, ``1'b0`` to ``1'b1`` (which also drops a
reset value), a decimal constant plus one, and the inversion of an ``if`` condition. The
first match on the line is changed. For the n-th drawn row, the operator is number
n modulo k among the k operators that apply to its line, so the list is used evenly.

The test for a row follows from its file: the unit's broadest test, or the test for
that submodule where the unit has one (for example ``fe_decim`` for
``sw_fe_decim.sv``).

Running
-------

``make mutants`` runs ``dv/mutants/run.sh``. For each row whose test exists it copies
the repository to ``build/mutants/<id>/``, replaces the line, and runs the test there.
Because line numbers move as the RTL changes, a line that no longer matches at its
number is looked up by its exact old text, and it is used when it occurs exactly once.
Before the first mutant of each test, the test is run once on a clean copy. The
outcomes are:

.. list-table::
   :header-rows: 1

   * - Outcome
     - Meaning
   * - killed
     - the test failed (or hung past ``MUTANT_TIMEOUT``, 900 s by default)
   * - survived
     - the test passed with the fault in place
   * - build error
     - the mutated design did not build, which is not a kill
   * - line gone
     - the old text is no longer in the file
   * - test fails unmutated
     - the clean design already fails that test, so the row proves nothing
   * - no test
     - the test does not exist yet, and the row waits for its unit

``make mutants`` fails on any survivor, build error, missing line or failing clean
test. Rows without a test are listed and do not fail the run. ``run.sh ID...`` runs
only the given rows. The results go to ``build/mutants/results.tsv``.

Results
-------

One run of all 30 rows was made on the RTL as it stood when the table was drawn, with
every named test passing on the clean copy. Row 29 was found one line below its drawn
number and applied there.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Count
     - Rows
   * - killed
     - 24
     - 1, 3 to 6, 8, 9, 11 to 13, 15 to 19, 21, 22, 24 to 30
   * - survived
     - 6
     - 2, 7, 10, 14, 20, 23
   * - not run
     - 0
     -

The survivors are open, so ``make mutants`` fails until each has a new test or an
equivalence proof:

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Test that passed
   * - 2
     - ``fe_switch_o`` resets to 1 in ``sw_interp``
     - ``interp_rates``
   * - 7
     - inverted ``!armed_i`` test in ``sw_framer_ctrl``
     - ``framer_random``
   * - 10
     - ``found_q`` resets to 1 in ``sw_framer_ctrl``
     - ``framer_random``
   * - 14
     - ``dp_reset_prev_q`` resets to 1 in ``sw_regs``
     - ``regs_directed``
   * - 20
     - ``<`` to ``<=`` in the slow-slip test of ``sw_tl_detector``
     - ``timing_loop_random``
   * - 23
     - ``-`` to ``+`` in the switch lead of ``sw_framer_ctrl``
     - ``framer_random``
