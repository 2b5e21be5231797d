Mutants
=======

A mutant is a deliberate one-line fault in the RTL. We put it in a copy of the
repository and run the test named for it. The test must fail, through its own
comparison, one of the design's assertions or its cycle watchdog. A mutant that still
passes shows a gap in the tests. It gets a new test, or it is shown to be equivalent to
the design with eqy or mcy, and at most two survivors may be waived, each with a reason.

The mutants live in ``dv/mutants/mutants.tsv``, one row each. The table is committed
before any run. A row leaves it only when its line no longer builds or is gone, and later
draws only add rows.

====================  ============================================================
Column                Meaning
====================  ============================================================
``id``                row number, never reused
``file``, ``line``    the line as drawn
``class``             ``control`` or ``data`` (`Drawing`_)
``operator``          the fault applied
``old``, ``new``      the line before and after, verbatim
``test``              the ``make test-<name>`` target expected to catch it
====================  ============================================================

Drawing
-------

``dv/mutants/draw.sh`` draws the lines. The candidates are the lines of every ``.sv``
file under ``rtl/`` to which at least one operator applies. Packages, include files,
the generated reciprocal table, declarations, loop headers, asynchronous reset tests,
assertions and checker logic under ```ifndef SYNTHESIS`` are left out.

A candidate is control when it sits in an ``always_ff`` block, names a valid, ready,
state, counter, pointer, enable, reset, load, switch, lock, tag or flag signal, or holds
a branch condition. Every other candidate is data. Each class is drawn with ``shuf`` and
a fixed ``--random-source``, 15 control lines and 15 data lines for the first 30 rows.
Lines already in the table are never drawn again. A unit that joins later adds its own
rows by naming its folder with the same seed and rules, for example
``dv/mutants/draw.sh 2 2 rtl/lqc`` for two control and two data rows.

The operators, in their fixed order, are: ``==`` to ``!=``, ``!=`` to ``==``, ``&&`` to
``||``, ``||`` to ``&&``, ``+`` to ``-``, ``-`` to ``+``, ``<`` to ``<=``, ``>=`` to
``>``, ``>`` to ``>=``, ``1'b1`` to ``1'b0``, ``1'b0`` to ``1'b1`` (which also drops a
reset value), a decimal constant plus one, and the inversion of an ``if`` condition. The
first match on the line is changed. The n-th drawn row takes operator number n modulo k
among the k operators that apply to its line, so the list is used evenly.

The test for a row follows from its file: the unit's broadest test, or the test for that
submodule where the unit has one (for example ``fe_decim`` for ``sw_fe_decim.sv``).

Running
-------

``make mutants`` runs ``dv/mutants/run.sh``. Before the rows, each named test is run once
on a clean copy. For each row whose test exists, the script copies the repository to
``build/mutants/<id>/``, replaces the line and runs the test there. ``run.sh ID...`` runs
only the given rows. The rows run ``MUTANT_JOBS`` at a time (half the cores by default),
each in its own copy, and each Verilator build uses ``VSIM_JOBS`` threads (2 by default).
The results go to ``build/mutants/results.tsv`` in table order, so the job count never
changes them.

Line numbers move as the RTL changes, so a line that no longer matches at its number is
looked up by its exact old text. It is used when it occurs once in the file. Otherwise the
occurrence nearest the drawn number is used, provided it lies within ``MUTANT_DRIFT``
lines (32 by default) and no other one is equally near. The limit keeps a rewritten block
from moving the fault to another line with the same text. For example, a fault drawn at
line 290 whose text now occurs at lines 274 (reset branch) and 291 (flush branch) goes to
line 291.

=========================  ========================================================================
Outcome                    Meaning
=========================  ========================================================================
killed                     the test failed through its own comparison, an assertion or its cycle
                           watchdog
equivalent                 the row has an equivalence proof (`Equivalent mutants`_), and eqy
                           proved it
survived                   the test passed with the fault in place
time-out                   the test ran past ``MUTANT_TIMEOUT`` (900 s by default), which is not a
                           kill
build error                the mutated design did not build, which is not a kill
line gone                  the old text is no longer in the file
test fails unmutated       the clean design already fails that test, so the row proves nothing
not proved equivalent      the equivalence proof of the row failed or could not run
no test                    the test does not exist yet, and the row waits for its unit
=========================  ========================================================================

``make mutants`` fails on any outcome other than killed, equivalent or no test. Rows
without a test are listed and do not fail the run.

Equivalent mutants
------------------

A row whose fault cannot change the ports is settled by a proof instead of its test.
Its eqy configuration is ``dv/mutants/equiv/<id>.eqy``, and a comment line in it names
the unit's file list. ``run.sh`` applies the fault to the copy as usual and then calls
``dv/mutants/equiv/prove.sh <id> <copy>``, which builds the design from the file list in
the repository and the mutant from the same list in the copy, and runs eqy on the two.
The row counts as equivalent only when eqy reports every partition proved.

Both sides start from the state that ``rst_ni`` gives. The configuration simulates one
reset clock with ``sim -w``, which writes the reset values as initial values, because
eqy otherwise lets unmatched registers start anywhere. The registers that the fault
touches are left unmatched, so the proof follows them through the clocks after reset.
Partitions go to ``sat`` (induction, depth 4) first, and to ``abc pdr`` where the
configuration names them.

===  =====================================  ==================================================
Row  Fault                                  Why the ports cannot see it
===  =====================================  ==================================================
55   ``>`` to ``>=`` on the upper           a sum of exactly the limit saturates to the same
     saturation of the baseline             value
     accumulator
===  =====================================  ==================================================

Rows 57 and 14 are waived (``dv/mutants/waivers.tsv``). Row 57 sets the pending-match
flag in ``CTRL_STATE_RESET`` of ``sw_framer_pkg``, the state that ``sw_framer_ctrl`` loads
at reset and at a flush, to 1, so every reset and flush leaves a pending match of length 0
and kind none. Such a match gives no event and no frame start when it resolves, and the
next match overwrites all of its fields. We believe the mutant is equivalent, but no
equivalence proof of it has been run.

Row 14 resets ``dp_reset_prev_q`` of ``sw_regs`` to 1. ``load_active`` is
``first_clock_q || (dp_reset_prev_q && !dp_reset_q)``, and ``first_clock_q`` is 1 exactly
while the two reset values differ. One clock after reset ``dp_reset_prev_q`` holds the
value of ``dp_reset_q`` in both. Its eqy proof closed on the register block of the release
before, but with this release's one-hot mode-word read select eqy splits the block into
about 16,850 partitions and does not finish within the 900 s limit of ``run.sh``, so the
proof was taken out and the row is waived.

Rows
----

The table holds 55 rows. A row that left because its line was rewritten or removed leaves
a gap in the numbers. The first 30 rows were drawn across the units of the first top
level, and each later unit drew its own share, half in control logic.

==============================  ===================================================================
Rows                            Units
==============================  ===================================================================
1 to 30 except 2, 8, 19 and 27  interpolator, output FIFO, timing loop, threshold detector, framer,
                                registers and front end
32, 33                          interpolator (``rtl/interp``)
35 to 38, 40, 60                adaptive equalizer (``rtl/adeq``)
42, 44, 55, 56                  defect detector and asymmetry unit (``rtl/defect``, ``rtl/asym``)
45 to 48                        quality monitor (``rtl/qmon``)
49 to 54                        Viterbi detector (``rtl/viterbi``)
57, 58, 59                      framer, timing loop and front end
61 to 64                        lock-quality check (``rtl/lqc``)
==============================  ===================================================================

These rows are killed by a test other than the unit's broadest:

===  ==================================  ==================================================
Row  Fault                               Killed by
===  ==================================  ==================================================
7    inverted ``!armed_i`` test in       ``framer_rearm``, because the request leaves
     ``sw_framer_ctrl``                  WAIT_DISARM one clock late and takes the next frame
                                         start
10   ``found`` set to 1 in the reset     ``framer_reset``, through a spurious
     state of ``sw_framer_ctrl``         ``sync_found_o`` event and
                                         ``RecordWithBoundaryEvent_A``
20   ``<`` to ``<=`` in the slow-slip    ``timing_loop_slip``
     test of ``sw_tl_detector``
23   ``-`` to ``+`` in the switch lead   ``framer_highindex``, because the wrong lead moves B
     of ``sw_framer_ctrl``               by many frames once the NCO index passes 2^14
63   ``>`` to ``>=`` in the              ``lqc_msq``, whose errors of +-8 put the sum of
     mean-square test of                 squares exactly on the bound
     ``sw_lqc_judge``
===  ==================================  ==================================================

Results
-------

In the local run of ``make ci`` on this release ``make mutants`` ran all 55 rows.

=====================================  =====  ==================
Outcome                                Count  Rows
=====================================  =====  ==================
killed                                 52     every other row
proved equivalent                      1      55
waived                                 2      14, 57
survived, not settled or without test  0
=====================================  =====  ==================
