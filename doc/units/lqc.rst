Lock-quality check
==================

The lock-quality check decides, window by window, whether the bits leaving the detector
can be trusted. TRACK alone does not prove that: a loop can relock with the baseline far
off, or track noise at low SNR, and stay in TRACK while its decisions are wrong. So we
measure the residuals of the loops over separate windows of W words on the framer-input
timeline and let a bit leave unflagged only when its window passed and the check has
settled. Per window the check forms the mean and the mean square of the selected
detector's error against the reference of its decided pattern, the mean signed phase
error of the timing loop and the count of raw run-length violations. A window outside its
limits erases the bits it covers at the back of the framer.

The residual must separate a loop fault from a property of the medium. Marks 10 % long or
short leave the decisions right, and so does an offset that the Viterbi levels have
absorbed, while the equalizer's LMS error against fixed targets reads both as a large
mean. So with the Viterbi selected both tests take its branch error against the adapted
level of the decided branch. With the threshold detector selected the mean test takes the
zero-crossing values of the decided transitions, which a slicing offset moves one for one
and mark asymmetry does not once the baseline loop's crossing term has settled, and the
mean square stays on the LMS error. The calibration is in `Calibration`_.

After every load or re-init the check only erases for a settle time of
``LQC_SETTLE_WORDS`` words, so the loops can converge on the worst medium that must pass.
A residual still out of range after that starts the settle time again, re-initializing
the taps and levels when the mean square failed, and after the next settle time it
restarts acquisition once through the timing loop. Every loss of lock re-initializes every
adaptive loop. A slicing offset that the timing loop reports restarts the baseline alone,
unless software has frozen it.

The unit is ``sw_lqc`` in ``rtl/lqc`` with the file list ``rtl/lqc/sw_lqc.f``. Its
submodules are ``sw_word_delay`` (the common word-gated delays, here with zero-length parts
allowed, that bring the input streams onto the check's timeline), ``sw_lqc_window`` (per-word sums and the window accumulators) and
``sw_lqc_judge`` (limit products, comparisons, settle count, settle time, re-init, restart
and verdict).

Every rule below depends only on the order of the words and on their bit indices, never
on clock timing, so a per-word model follows the unit bit for bit.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - 80 MHz clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``soft_rst_i``
     - in
     - 1
     - datapath soft reset (``CTRL.DP_RESET``), synchronous, level
   * - ``mode_ctrl_i``
     - in
     - ``mode_ctrl_t``
     - ``load_active`` and ``switch_now`` are used
   * - ``cfg_active_i``
     - in
     - ``mode_cfg_t``
     - active entry, field ``lqc``
   * - ``cfg_pending_i``
     - in
     - ``mode_cfg_t``
     - pending entry, field ``lqc``
   * - ``detect_i``
     - in
     - ``detect_word_t``
     - the framer-input word (``detect_o`` of ``sw_defect``), ``valid``, ``index``,
       ``tag`` and ``erase`` are used
   * - ``defect_mark_i``
     - in
     - 1
     - the defect mark D of the ``detect_i`` word (``defect_mark_o`` of ``sw_defect``)
   * - ``decision_i``
     - in
     - ``decision_word_t``
     - threshold decision words as the timing loop receives them, ``valid``, ``bits`` and
       ``crossing`` are used
   * - ``residual_i``
     - in
     - ``timing_residual_t``
     - per decision word from ``sw_timing_loop``, undelayed
   * - ``adapt_ctrl_i``
     - in
     - ``adapt_ctrl_t``
     - software freeze bits, ``baseline`` is used (see `Re-initialization`_)
   * - ``adeq_error_i``
     - in
     - ``detector_error_t``
     - LMS error words from ``sw_adeq``
   * - ``branch_error_i``
     - in
     - ``detector_error_t``
     - branch error words from ``sw_viterbi`` (``error_o``)
   * - ``verdict_o``
     - out
     - ``quality_verdict_t``
     - one verdict per closed window, to the framer's ``verdict_i``
   * - ``reinit_o``
     - out
     - ``adapt_reinit_t``
     - re-init request to ``sw_asym``, ``sw_adeq`` and ``sw_viterbi``, valid for one clock
   * - ``restart_o``
     - out
     - 1
     - pulse, restart acquisition, to ``restart_i`` of ``sw_timing_loop``
   * - ``quality_fail_o``
     - out
     - 1
     - pulse, a judged window failed (``IRQ_QUALITY``)
   * - ``quality_reinit_o``
     - out
     - 1
     - pulse, a re-init was issued
   * - ``quality_restart_o``
     - out
     - 1
     - pulse, a restart was issued (``IRQ_QUALITY_RESTART``, ``CNT_QUALITY_RESTART``)
   * - ``quality_ok_o``
     - out
     - 1
     - level, the latest verdict let its bits through (``erase`` = 0)

Registers
---------

The fields are per mode and live in the mode words ``LQC_CTRL`` and ``LQC_LIMIT`` (see
:doc:`../interface`). The registers clamp them at write. The unit clamps
``window_shift`` and ``settle_windows`` once more when it loads them, and starts from the
clamped zero entry (W = 8, SETTLE = 1) before the first load, so the accumulators keep
their widths whatever a working copy holds. Its arithmetic is exact for every 8-bit value
of the limits.

.. list-table::
   :header-rows: 1

   * - Field
     - Range after the clamp
     - Use
   * - ``window_shift``
     - 3 to 5
     - W = 2^window_shift words per window
   * - ``settle_windows``
     - 1 to 15
     - judged windows that must pass in a row before bits leave unflagged (SETTLE)
   * - ``viol_limit``
     - 0 to W (joint rule at arming)
     - fail when V > ``viol_limit``
   * - ``mean_limit``
     - 1 to ``LQC_MEAN_LIMIT_MAX`` (12)
     - fail when abs(S1) > ``mean_limit`` * M
   * - ``msq_limit``
     - 1 to ``LQC_MSQ_LIMIT_MAX`` (255)
     - fail when S2 > 64 * ``msq_limit`` * N
   * - ``phase_limit``
     - 1 to ``LQC_PHASE_LIMIT_MAX`` (64)
     - fail when Np > 0 and abs(P) > ``phase_limit`` * Np

The working copy holds these six fields and ``detect.detector`` of the same entry, which
selects the residual. The settle time is the constant ``LQC_SETTLE_WORDS`` (512) of
``sw_lqc_pkg``, not a register, because the loops converge in words on every row (see
`Calibration`_).

Word stream
-----------

The check steps once per word of the framer-input timeline. Word k is the k-th valid
word on ``detect_i`` since the last reset, and I(k) is its lane-0 index. The check steps
word k in the clock in which word k + 2 arrives (``CHECK_WORDS``), because the Viterbi
forms the branch error of a word's bits two words after the word has passed the detector
select. For word k the check uses five inputs of the same index:

- the framer-input word d(k) itself, for ``index``, ``bits``, ``tag`` and ``erase``,
  with its defect mark D(k);
- the timing residual r(k) of decision word k;
- the crossings x(k) of decision word k (see `Crossings`_);
- the equalizer error word a(k);
- the branch error word b(k).

All five are the same sequence of valid words with fixed latencies in words plus clocks,
so the unit brings them together by word order, with word-gated delays (see
`Alignment`_). Assertions check that the indices are equal. An error word that is missing
when its word is stepped gives no used lane.

Timing residual
~~~~~~~~~~~~~~~

``sw_timing_loop`` gives one ``timing_residual_t`` per decision word that is not dropped
by a soft reset, with the fields of :doc:`timing_loop` (Residuals). The check reads
``lock_state``, the phase sum E and count N of the word's transitions, the raw violations
NS + NL, ``lost`` and ``offset``. A held, blank or ignored word carries 0 in all of them
except ``lock_state`` and ``lost``.

Crossings
~~~~~~~~~

The check takes the zero-crossing values of every decision word as the baseline loop's
crossing term takes them (:doc:`asym`), without the sign of the direction. Lane i has a
transition when its bit of ``bits`` differs from the bit before it, which for lane 0 is
lane 3 of the previous valid decision word. After a reset the first word has no
transition into lane 0. The value of a transition into lane i is ``crossing[i]`` of the
word, the sample on PR(a,b,b,a) and the mid-point before the bit on PR(a,b,a), which the
threshold detector selects on the target of the entry that the word belongs to
(:doc:`detect`, Zero crossings).

Used lanes
~~~~~~~~~~

The residual depends on the ``detect.detector`` field of the working copy of word k:

.. list-table::
   :header-rows: 1

   * - Detector
     - Mean lanes and their value
     - Square lanes and their value
   * - Viterbi
     - the square lanes, with e
     - ``used`` of b(k), with e the branch error of b(k)
   * - threshold
     - the transition lanes of x(k), with the crossing value
     - ``used`` of a(k), with e the LMS error of a(k)

A lane counts only when the ``erase`` bit i of d(k) is clear. The defect detector erases
every bit inside a defect and its guards at the framer input, and the threshold path
erases bits of its own, so none of these lanes contribute. The error words do not clear
``used`` inside a dropout, which is why the check reads the erasures of the framer-input
word.

Per-word contributions
~~~~~~~~~~~~~~~~~~~~~~

With y the value of a mean lane and c(e) = e clipped to the range -255 to 255::

    s1(k) = sum over mean lanes of y            (13-bit signed)
    m(k)  = number of mean lanes                (0 to 4)
    s2(k) = sum over square lanes of c(e)^2     (18-bit, at most 4 * 65025)
    n(k)  = number of square lanes              (0 to 4)
    p(k)  = phase_sum of r(k)
    np(k) = phase_count of r(k)
    v(k)  = violations of r(k)

Note that S1 sums its values unclipped and only the square uses the clipped value.

Windows
-------

A window is a run of consecutive words, separate from its neighbours, not sliding. The
first word after a reset or a command switch opens a window, and the word after a closing
word opens the next. Each window accumulates::

    S1 = sum of s1    M  = sum of m     S2 = sum of s2    N  = sum of n
    P  = sum of p     Np = sum of np    V  = sum of v

It also keeps F, the lane-0 index of its first word, A, a flag set when any of its
words has a ``lock_state`` other than TRACK or HOLD or has ``lost`` set, and G, a flag set
when any of its words has D(k) = 1.

A window closes with the word at which its word count reaches W of that word's working
copy (count >= W, so a frame-boundary switch that shrinks W closes a longer window at the
tagged word). A closing word k gives one verdict with ``last`` = I(k) + 3 (mod 2^16).

Judgement
~~~~~~~~~

A window is judged when all four hold:

- A is 0 (every word in TRACK or HOLD);
- G is 0 (no bit of the window lies in a defect or its guards);
- it is not blind (see `Re-initialization`_);
- it does not hold one to four burst words (see `Residual bursts`_);
- N >= 2 * W.

Otherwise it is skipped: it is not judged, its verdict has ``erase`` = 1, it gives no
event and it leaves the settle count alone. The G rule keeps a dropout from failing a
window through the bits just ahead of its pre-guard, whose decisions it can already
spoil, and so from issuing a re-init or a restart that the timing loop would then follow.
The defect marks of a framer-input word are final, because the defect detector has taken
bit word k + 15 when word k reaches the framer input, 5 words more than its largest
detection latency (:doc:`defect`, Detection latency and pre-guard). The check therefore
commits every verdict after the defect detector has passed the window's end plus that
latency, with no delay of its own.

A judged window fails when any of these holds, with the limits of the closing word's
working copy:

.. list-table::
   :header-rows: 1

   * - Test
     - Fails when
     - Response
   * - mean
     - M > 0 and abs(S1) > ``mean_limit`` * M
     - erase, escalate
   * - mean square
     - S2 > 64 * ``msq_limit`` * N
     - erase, escalate
   * - phase
     - Np > 0 and abs(P) > ``phase_limit`` * Np
     - erase only
   * - violations
     - V > ``viol_limit``
     - erase only

Phase and violation failures erase only, because loss of lock stays with the timing
loop's own monitors. A mean or mean-square failure is escalated as described in
`Settle time and escalation`_.

Settle count
~~~~~~~~~~~~

The settle count s runs from SETTLE (``settle_windows``) down to 0. s is set to SETTLE of
the working copy

- after a reset (``load_active``) and at a command switch,
- by every word whose ``lock_state`` is not TRACK or HOLD,
- when the check issues a re-init,
- when a judged window fails.

A judged window that passes with s > 0 has ``erase`` = 1 and decrements s. A judged
window that passes with s = 0 has ``erase`` = 0. So after TRACK is entered from
acquisition, after a loss of lock, after a re-init and after any reset, bits stay erased
until SETTLE judged windows in a row have passed, and those windows are erased too.
Skipped windows neither count nor break the run. A verdict never has ``erase`` = 0 while
s is above zero.

Settle time and escalation
~~~~~~~~~~~~~~~~~~~~~~~~~~

The settle time H counts words down from ``LQC_SETTLE_WORDS`` (512) to 0. H is set to 512
after a reset, by ``load_active``, at a command switch, at a word with ``tag.active`` and
whenever the check issues a re-init or a restart. When a judged window closes, H is
lowered by the window's word count, but not below 0, so acquisition, defects and blind
windows do not use up the settle time. The window is inside the settle time when H was
above 0 before that step.

A judged window that fails its mean or mean-square test outside the settle time
escalates. The escalation state E is one of three:

.. list-table::
   :header-rows: 1

   * - E
     - Response to a failure outside the settle time
     - Next E
   * - re-init
     - re-init of ``taps`` and ``levels`` when the mean square failed, none for a mean
       failure alone, and H = 512 in both cases
     - restart
   * - restart
     - ``restart_o`` and ``quality_restart_o`` for one clock, H = 512
     - spent
   * - spent
     - none, the window only erases
     - spent

E returns to re-init after a reset, at ``load_active``, at a command switch, at a word
with ``tag.active`` and with every window that closes with ``erase`` = 0, a judged pass at
s = 0 with no burst word. Such a window is the only rearming event in operation without a
mode change, so a restart is followed by another only after the check has passed a window
again. A burst in the three words after it may still erase its bits. A failure inside the settle time,
a skipped window and a loss of lock leave E alone.

A mean failure does not restart the baseline on its own. On the model a baseline restarted
from the envelope mid-point with the timing loop in TRACK broke lock
(``top_asym_pos_bypass_ARC`` lost lock 50 words after it), and so did a re-init of every
loop in TRACK on 30 of 72 runs (see `Calibration`_). The baseline restarts only through
acquisition, where every loop starts again.

The timing loop answers ``restart_i`` by leaving for FREQ_ACQ at its next decision word,
and that word is a loss of lock, so every adaptive loop is re-initialized by the rule
below. If the residual is still out of range after the restart, every later window fails
or is skipped and E stays spent, so the bits stay erased and nothing is restarted again.
This state is allowed and reported: ``CNT_QUALITY_RESTART`` and ``CNT_QUALITY_FAIL``
keep counting, and ``STATUS.QUALITY_OK`` stays low. Software leaves it with a mode load or
a soft reset.

Re-initialization
~~~~~~~~~~~~~~~~~

A re-init is issued by a word, never by a clock, in two cases:

- a judged window that fails its mean-square test escalates with E = re-init, issued by
  its closing word, which re-initializes the taps and the levels;
- loss of lock: a word whose residual has ``lost`` set. It re-initializes the baseline,
  the taps and the levels, and sets s = SETTLE. A return from HOLD to an acquisition
  state is not a loss of lock, because the timing loop does not set ``lost`` for it.
- a slicing offset: a word whose residual has ``offset`` set and ``lost`` clear, while
  ``adapt_ctrl_i.baseline`` is low in the clock before the request leaves on ``reinit_o``.
  It re-initializes the baseline alone and sets s = SETTLE.

The timing loop sets ``offset`` when the violations of marks and spaces move in opposite
directions (:doc:`timing_loop`, Marks and spaces apart). Such a word is not a loss of lock,
and the timing loop stays in its state. We leave a baseline that software has frozen
alone, because a frozen baseline that is off is a fault this check must erase, and a
restart would hide it. Bits decided across an offset restart are covered like those of
any other re-init: the windows before the restart index are blind and erased, and the
settle time follows. Every offset restart is counted in ``CNT_QUALITY_REINIT``. Note that
a freeze written after the request has left does not stop it, because the asymmetry unit
applies a pending baseline request whatever the freeze (:doc:`asym`, Baseline re-init).

The offset rule does not read G. An offset flag on a word of a window that a defect or its
guards touched restarts the baseline as anywhere else, and the window itself is skipped
like every window with G set. The timing loop raises no offset flag on a held word and
clears its mark and space counts there (:doc:`timing_loop`, Marks and spaces apart), so
such a flag comes from the guard words before or after the freeze. We let it act because
a needless restart only erases more bits, while a dropped flag would leave a real offset
that meets a defect in place until the counts build up again.

The request carries ``index`` = I(k) + ``REINIT_LEAD_BITS`` (128, mod 2^16) for the issuing
word k. Each adaptive unit keeps it pending and applies it before the first word it
accepts at or after that index. A word issues at most one request, with the
flags OR-ed.

After a re-init the check is blind until the re-init has taken effect. A re-init stays
outstanding from the word that issues it, and X is the index of the latest one. While
one is outstanding, a window whose first index F has sd(F, X) < 0 is blind and skipped
(sd as on the :doc:`framer` page). The first window that closes with sd(F, X) >= 0 is
judged as usual and clears the outstanding re-init. A reset or a command switch clears it
too. Without this rule the windows between the request and its index would
fail again and push the pending index ahead for ever. At W = 32 the blind period is one
window, at W = 8 it is four.

Residual bursts
~~~~~~~~~~~~~~~

A dropout or a lift of a few bits can leave every sample inside the range of clean data,
so the defect detector's amplitude tests miss it, but the decisions across it stop matching
the samples. We catch it on the residuals. Word k is a burst word when the clipped squares
of it and the word before, over their square lanes, exceed a limit::

    s2(k - 1) + s2(k) > B * msq_limit * (n(k - 1) + n(k))

B is 48 with the Viterbi selected and 128 with the threshold detector (``BURST_SCALE_*`` in
``sw_lqc_pkg``), taken from the working copy of word k. The word before is the previous
stepped word, across windows, command switches and tags, and none after a reset. A window
counts its burst words up to 7, and every window with one erases its bits whatever its
judgement. A window with one to four burst words is skipped, so that a short defect neither
fails it nor starts the settle count or the escalation. A window with more is judged as
usual, because a loop fault that raises every residual must still fail its mean-square
test.

A short defect spoils decisions a few bits ahead of its first bit, before its burst. So
the verdict of a window is held until ``REACH_WORDS`` (3) more words have been stepped,
and it leaves erased when any of them is a burst word. A burst word therefore erases its
own window and, when it is one of the first three words of a window, the window before.
A reset or a command switch drops a held verdict, whose bits the framer then erases as
uncovered or flushes.

The scales come from the model. On clean streams at 26 dB from both signs of the 2 %
offset, with nominal, long and short marks (seed 100, 20,000 bits each, every row), the
two-word mean square reaches 10,294 with the Viterbi and 15,106 with the threshold
detector, both on the archive row, and 7,222 elsewhere. At the recommended ``msq_limit``
of 200 the limits are 9,600 and 25,600. The Viterbi limit lies under the archive row's clean
maximum, and on the model the archive row at 26 dB gives 0 to 3 burst words per 20,000 bits
with the Viterbi selected. The short abrupt dropouts that the word test missed reach 11,559
(DVD4, Viterbi) and well above 25,600 on the archive row with the threshold detector.

Processing order
~~~~~~~~~~~~~~~~

For each word k, in this order:

1. at a reset or command switch, the restart (see `Restarts and mode switching`_);
2. the working copy, H = 512 and E = re-init, if the word is tagged;
3. the loss-of-lock and offset rules, which may issue a re-init and set s = SETTLE;
4. s = SETTLE if ``lock_state`` is not TRACK or HOLD, or ``lost`` is set;
5. the word's contributions added to the open window, and its burst test;
6. the held verdict, erased if the word is a burst word, and given if this is its third
   word;
7. if the word closes the window, the blind test, the settle time, the judgement, the
   verdict, the settle update and any escalation of the window, and the verdict is held;
8. H = 512 if the word issued a re-init.

Steps 3 and 7 never both issue a re-init, because a loss-of-lock word marks its window A
and the window is skipped.

Verdicts, events and status
---------------------------

``verdict_o`` is valid for one clock per closed window, with the third word stepped after
its closing word (see `Residual bursts`_). A verdict covers the bits after
the previous verdict's ``last`` up to and including its own ``last``. The framer erases
the covered bits when ``erase`` is 1, and it erases every bit that reaches its back
before a verdict covers it. After a command switch the discarded window's bits are
covered by the next verdict, which erases them because s = SETTLE.

.. list-table::
   :header-rows: 1

   * - Output
     - When
   * - ``quality_fail_o``
     - one clock with the verdict of every failing judged window
   * - ``quality_reinit_o``
     - one clock with every valid ``reinit_o``
   * - ``restart_o``, ``quality_restart_o``
     - one clock with the verdict of a window that escalates with E = restart
   * - ``quality_ok_o``
     - level, 1 when the latest verdict given had ``erase`` = 0, 0 after a reset or a
       command switch until such a verdict

In the top level ``quality_fail``, ``quality_reinit`` and ``quality_restart`` go to
``hw_events_t``, ``quality_ok`` to ``hw_status_t`` and ``restart_o`` to ``restart_i`` of
the timing loop.

Restarts and mode switching
---------------------------

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
   * - ``rst_ni`` low or ``soft_rst_i`` high
     - every register to its reset value, delay lines empty, no open window, no re-init,
       s = 15, H = 512, E = re-init, no crossing history, ``quality_ok_o`` = 0
   * - ``load_active``
     - working copy from the active entry, s = SETTLE, H = 512, E = re-init
   * - ``switch_now``
     - restart at the switch word: working copy from the pending entry as it was at
       ``switch_now``, the open window discarded, s = SETTLE, H = 512, E = re-init, no
       re-init outstanding, ``quality_ok_o`` = 0; no verdict of a window that closed on a word
       that arrived at or before ``switch_now``
   * - word with ``tag.active``
     - working copy from the pending entry for this word and every later one, H = 512,
       E = re-init, the open window continues

The framer flushes its delay line at ``switch_now``, and the words that arrived at or
before that clock leave no bit. The unit tags every word with an epoch that flips at
``switch_now`` and drops, at ``verdict_o``, the verdict of a window whose closing word
belongs to an older epoch. Without this a verdict of such a window, which the check gives
two words after its closing word, would reach the framer after the flush, stay at the
head of its queue and leave the next word uncovered. The window is still judged, and its
events and settle update happen as usual.

The switch word is the decision word that arrives at the timing loop in the clock of
``switch_now``, or the first one after it when none arrives in that clock. It is the word
at which the timing loop restarts. Its residual carries FREQ_ACQ and ``lost`` = 0, so it
is not a loss of lock. Windows after a command switch are skipped until
the loop is back in TRACK, and SETTLE windows must pass after that.

The entry is staged at ``switch_now`` and applied when the switch word reaches the check,
14 words later. A second command switch before that applies its own entry to both switch
words. The words between them are in acquisition and erased either way, but the window
boundaries then follow the second entry.

At a frame-boundary switch the tagged word already uses the new W, limits and SETTLE. The
pending entry is stable while the tag is between the detector select and the back of the
framer, so reading it at the tagged word is safe.

The equalizer and the Viterbi load their taps and levels from the new entry at the tagged
word, so the check starts the settle time there as at any other load. A frame-boundary
switch leaves s alone, because the loops keep their lock and the windows around the switch
are judged as usual. Take ``top_switch_ratio``, a switch from CD2 to DVD1 at bit 15,528
with the threshold detector selected. The equalizer converges on the new entry over about
six windows, and meanwhile its LMS error has a mean square of 242 x 64 per lane in the
window from bit 15,488 against the limit of 200 x 64, while no decision is wrong. Without
the settle time this failure would re-initialize the taps and levels and start the
convergence again, a blind window and a second failure (305 x 64) would follow, and bits
would stay erased up to 16,127. With it the window only erases, the next two windows (173
and 95) pass while s counts down, and bits leave unflagged again from 15,872.

Alignment
---------

A latency of n words plus c clocks means that the output for input word k is valid c
clocks after the clock in which input word k + n arrived. The detector select passes word
k 14 words plus 6 clocks after the equalizer's input word k (``VIT_PATH_WORDS``,
``VIT_PATH_CLOCKS``), and ``sw_defect`` registers it once more, so ``detect_i`` carries
word k 14 words plus 7 clocks after the equalizer's input word k. The unit delays
``detect_i`` by ``CHECK_WORDS`` (2) words and 0 clocks, so that word k is stepped in the
clock in which word k + 2 arrives, and the other streams by parameters that the top level
sets from the unit pages:

=================================  ===============================================  =====  ======
Stream                             Parameter                                        Words  Clocks
=================================  ===============================================  =====  ======
``residual_i`` with the crossings  ``RESIDUAL_WORDS``, ``RESIDUAL_CLOCKS``          14     3
``adeq_error_i``                   ``ADEQ_ERROR_WORDS``, ``ADEQ_ERROR_CLOCKS``      14     2
``branch_error_i``                 ``BRANCH_ERROR_WORDS``, ``BRANCH_ERROR_CLOCKS``  0      2
=================================  ===============================================  =====  ======

The residual leaves the timing loop 2 clocks after decision word k, which the threshold
detector gives 2 words plus 2 clocks after its input, so 14 words plus 3 clocks meet the
stepped word. The crossings are formed in the clock of the decision word and wait 2
clocks to join the residual. The equalizer gives its output word 4 clocks after its input
word and the error word 1 word plus 1 clock after that. The error word of equalizer word j
carries the index of word j - 1, so it must meet stepped word j - 1, and 14 words plus 2
clocks do that. The first error word after a reset belongs to the word before the first
framer-input word, so the unit drops it before the delay line.

The Viterbi gives the branch error of decided word j 1 clock after its input word j + 16
(:doc:`viterbi`, Branch error), and the framer-input word j + 2 arrives 3 clocks after
that input word, so 2 clocks meet the stepped word j. The Viterbi's branch error words
that meet no stepped word, such as the first one after a reset, are ignored. The
assertions on the index flag any other latency in the first word.

Arithmetic
----------

At the largest window, W = 32 words or 128 lanes, no accumulator can overflow:

============  ===============  =========================  ==============
Sum           Per word         Window bound               Width
============  ===============  =========================  ==============
S1            -4096 to 4092    -131072 to 130944          18 bits signed
M             0 to 4           0 to 128                   8 bits
S2            0 to 260100      0 to 8323200 (below 2^23)  23 bits
N             0 to 4           0 to 128                   8 bits
P             -16384 to 16383  -524288 to 524256          20 bits signed
Np, V         0 to 7           0 to 224                   8 bits
window count  1                32                         6 bits
============  ===============  =========================  ==============

The limit products are formed at full width: ``mean_limit`` * M and ``phase_limit`` * Np
as 16-bit products, and 64 * ``msq_limit`` * N as 21 bits (64 * 255 * 128 = 2088960), so
the comparisons are exact for any 8-bit field.

Latency and margins
-------------------

==========================================================================  =====  ======
Path                                                                        Words  Clocks
==========================================================================  =====  ======
``decision_i`` of the timing loop to ``residual_o``                         0      2
closing word on ``detect_i`` to its ``verdict_o``                           2      4
issuing word on ``detect_i`` to ``reinit_o``, ``restart_o`` and the events  2      4
==========================================================================  =====  ======

The four clocks are the lane selection and squares, the per-word sums and accumulation,
the limit products, and the comparison with the settle and re-init logic. A multiply by
N happens once per window, and windows close at most every 8 words, so the products
could take more clocks, but one is enough.

The framer's back is 72 words behind its front. The first bits of a window leave the back
72 - W words after its closing word enters, at least 40 words at W = 32, and the verdict
needs 2 words plus 4 clocks, at most 6 words. That leaves a margin of at least 34 words.

The re-init index lies 32 words ahead of the issuing word. When ``reinit_o`` is valid,
4 clocks after word k + 2 entered the check and so at most 6 words after word k, the
Viterbi detector has accepted at most word k + 23 and the equalizer at most k + 27. The
baseline loop, 1 word plus 2 clocks ahead of the equalizer, has accepted at most word
k + 30, so every unit gets the request at least 1 word before the word it applies to.

Recommended settings
--------------------

Every format row of the model (``dv/model/sw_model/formats.py``) uses the same values,
calibrated on the model's top-level streams:

==================  ====================
Field               Value
==================  ====================
``window_shift``    5 (W = 32 words)
``settle_windows``  2
``viol_limit``      8
``mean_limit``      12
``msq_limit``       200 (S2 > 12800 * N)
``phase_limit``     48
==================  ====================

At W = 32 a re-init blinds the check for one window, the settle time covers 16 windows
(2,048 bits), and the bits of a window still have at least 34 words of margin in the
framer (see `Latency and margins`_).

Calibration
-----------

We calibrated the residuals on the bit-true model with ``dv/model/lqc_residuals.py``. It
runs 20,000-bit streams with either detector and records the sums of every window. The
healthy set is the streams that must pass: marks 10 % long and 10 % short with the limit
equalizer on and bypassed, at ``BASELINE_SHIFT`` 8 and ``CROSS_SHIFT`` 7, and clean and
noisy streams, each on CD8, DVD4, DVD8, BD2, BD4 and ARC (36 streams). The faulty set is a
baseline 20 units off (a DC step of 20 units at bit 10,000 with the baseline loop off) and
a DC step of 40 units at good SNR with the loop at the recommended shifts, each on DVD8,
BD4 and ARC. Commands: ``lqc_residuals.py --record-only --json FILE``, which turns the
escalation off, then ``lqc_residuals.py report FILE``.

Residuals per mean lane and per square lane at W = 32, healthy set, 5,135 judged windows
per detector (50th, 99th and 99.9th percentile and maximum):

=================================  ====================  ==========================
Detector                           abs(S1) / M           S2 / N
=================================  ====================  ==========================
threshold (crossings, LMS square)  1.4, 7.2, 12.5, 16.7  1,219, 4,141, 5,278, 5,581
Viterbi (branch error)             1.5, 8.5, 10.8, 12.9  739, 2,614, 3,555, 4,324
=================================  ====================  ==========================

The mean-square limit of the recommended settings, 12,800 per lane, stays more than twice
the healthy maximum with either detector.

With the baseline 20 units off, every judged window that lies wholly after the step reads
a mean crossing value of at least 15.1 on DVD8, 16.3 on BD4 and 12.8 on ARC, 75 or 76
windows per row, and the check erases the rest of each stream. With the Viterbi the first
windows after the step read 19 to 33 per lane. The levels then absorb the offset, as they
are meant to, and after 26 to 28 failing windows the branch error passes while the
decisions are right. The DC step of 40 units fails 2 to 5 windows with either detector
until the baseline loop has followed it. On ARC the step breaks lock with either detector,
as it does without the check.

Failing windows against ``mean_limit``, healthy set and the windows wholly after the
20-unit fault (both detectors, 5,135 healthy windows each):

==============  ==========================  ========================  ======================
``mean_limit``  Healthy failing, threshold  Healthy failing, Viterbi  Fault windows passing,
                                                                      threshold
==============  ==========================  ========================  ======================
10              15                          15                        0
12              8                           3                         0
14              2                           0                         3
16              1                           0                         9
==============  ==========================  ========================  ======================

So 12 is the largest limit at which every window of the 20-unit fault fails, and it is
``LQC_MEAN_LIMIT_MAX`` and the recommended value. Its cost on healthy media is 11 windows
in 10,270, which erase only.

The settle time comes from the same streams with every adaptive loop re-initialized once
near bit 10,000 while the timing loop stays in TRACK (``lqc_residuals.py --record-only
--settle``). On the 56 runs that recovered, the first passing judged window ended 33 to 481
words after the request on the streams with marks 10 % long or short, and at most 993 words
on the noisy DVD4 stream, which lost lock twice on the way. 30 of the 72 runs lost lock,
and 16 had no passing window in the 10,000 bits that followed, most of them with marks
10 % short. So the first escalation re-initializes at most the taps and levels, and every
loop is re-initialized together only through acquisition. ``LQC_SETTLE_WORDS`` = 512 covers
the marks streams that recovered. Acquisition does not use it up, because only judged
windows count. A re-init of the baseline alone or of the taps and levels alone was not
measured this way.

Worked example
--------------

Take the Viterbi selected, W = 8, SETTLE = 2, ``mean_limit`` = 4, ``msq_limit`` = 8,
``phase_limit`` = 16 and ``viol_limit`` = 4, with I(k) = 4k after a reset, every lane used
and no bit erased. Words 0 to 5 are in PHASE_ACQ and every later word is in TRACK. A full
window has M = N = 32, so its limits are abs(S1) > 128, S2 > 16384 and abs(P) > 16 * Np.

======  ========  ===  ==========================================  ==========  =======  ========  =========
Window  Words     F    Sums                                        Outcome     s after  ``last``  ``erase``
======  ========  ===  ==========================================  ==========  =======  ========  =========
0       0 to 7    0    A = 1                                       skipped     2        31        1
1       8 to 15   32   S1 = 40, S2 = 2000, P = 30, Np = 20, V = 1  pass        1        63        1
2       16 to 23  64   as window 1                                 pass        0        95        1
3       24 to 31  96   as window 1                                 pass        0        127       0
4       32 to 39  128  S1 = 700                                    mean fails  2        159       1
5       40 to 47  160  as window 1                                 pass        1        191       1
6       48 to 55  192  as window 1                                 pass        0        223       1
7       56 to 63  224  as window 1                                 pass        0        255       0
======  ========  ===  ==========================================  ==========  =======  ========  =========

Window 0 is skipped because words 0 to 5 were in acquisition, and word 5 sets s = 2.
Window 3 is the first unflagged one, and ``quality_ok_o`` rises with its verdict. Window 4
has a mean error of 700 / 32, about 22 per lane, the signature of a baseline that relocked
20 units off. Its closing word 39 raises ``quality_fail_o`` and sets s = 2. The settle time
still has 488 of its 512 words after the reset, because only windows 1 to 3 were judged,
so the window only erases. Windows 5 and
6 pass and are erased while s counts down, and window 7 is the next unflagged window.

Had the same failure come after the settle time, word 39 would have started the settle
time again with E = restart and no re-init. A mean failure 512 judged words later, with
no unflagged verdict in between, would then have raised ``restart_o``, and a third one
only erases. Had window 4 failed its mean-square test instead, word 39 would also have
issued a re-init of the taps and the levels with ``index`` = 156 + 128 = 284, and windows
5 to 8 would have been blind.

Had the timing loop lost lock with word 25, its residual would carry ``lost`` = 1, and word
25 would have issued a re-init of all three loops with ``index`` = 100 + 128 = 228 and set
s = 2. Window 3 would then be blind and its bits erased.

Passed windows before a DC step
-------------------------------

A window next to an erased relock can pass with every bit right and still look wrong
when the stream is aligned from the far side of the relock. The archive DC-step stream
(seed 77) at ``BASELINE_SHIFT`` 2 and ``CROSS_SHIFT`` 0, run on the model with the
register clamp bypassed, is such a case. Its framer-input window 9,728 to 9,855 is judged
in TRACK and passes with a mean of 9.7 per lane (limit 12), S2 = 442,769 (limit
1,638,400), a phase error of 2.2 per transition (limit 48) and no violation. Bits 9,728
to 9,789 leave unflagged and match the transmitted bits at the alignment of the frames
before them. The sync at 9,790 opens the frame that the step at bit 10,000 breaks, that
frame carries ``frame_error``, and the next window (mean 33.5) fails. Every bit from
9,790 to 15,600 is erased, and after the relock the output lines up 15 bits later. At
that alignment 27 of the 62 unerased bits before 9,790 differ from the transmitted bits.
So ``measure.py`` gives a stretch too short to be aligned alone the alignment of the
nearer aligned neighbour on its own side of a discontinuity, and the stream then counts
no unflagged wrong bit.

Verification
------------

The proofs run on each stage alone with free inputs, so they hold for any window sums and
any word stream, and ``abc pdr`` closes them without a depth bound. Each property is also a
concurrent assertion in the RTL that every simulation checks.

.. list-table::
   :header-rows: 1

   * - Proof (``make formal``)
     - Properties
     - Time
   * - ``dv/formal/lqc/lqc_judge.sby``
     - no verdict with ``erase`` = 0 while s > 0, or from a failing, blind or skipped
       window; a failing judged window raises ``quality_fail_o``; a re-init carries
       I(k) + 128, sets s = SETTLE and comes only from a failure, a loss of lock or an
       offset flag; an offset restarts the baseline only while software has not frozen
       it, and the window closing with it is blind; ``quality_ok_o`` follows the latest
       verdict; inside the settle time a failing window issues no re-init and no restart;
       every re-init and restart loads H = 512; at most one restart until an unflagged
       verdict, a load, a switch word or a tagged word rearms it; a tagged word escalates
       nothing; a window with G = 1 is skipped, fails and restarts nothing, and re-inits
       only through a loss of lock or an offset flag
     - 1 s
   * - ``dv/formal/lqc/lqc_window.sby``
     - a window starts at the word after the previous closing word or at a switch word,
       so with dense indices verdicts cover adjoining ranges with no gap and no overlap;
       a window closes at W words; no window runs past 32 words; a word outside TRACK and
       HOLD marks its window; G, once set, stays set up to the closing word
     - 5 s
   * - ``dv/formal/lqc/lqc_burst.sby``
     - bounded at 12 clocks (BMC): the burst flag of every word equals a 32-bit reference
       of the rule in `Residual bursts`_ on it and the word before, and the burst count of
       a window counts those flags up to 7; the properties of ``lqc_window`` hold as well
     - 305 s
   * - ``dv/formal/lqc/lqc_unit.sby``
     - every word reaches the window with W from 8 to 32 and the judge with SETTLE of at
       least 1, whatever the mode entries hold
     - 1 s

The unit testbench ``tb_sw_lqc`` reads stimulus and expected files that
``dv/units/lqc/gen_vectors.py`` writes. The generator is a separate per-word
implementation of this page. It drives the decision words, the residual, both error
streams and the framer-input words with the latencies in `Alignment`_ and random bubbles,
and it checks every output in every clock. Each LMS error stream starts with the word
before the first framer-input word, with large errors, so the unit fails the test unless
it drops it. The cases other than ``crossing`` and ``random`` run with the Viterbi
selected, where the branch error carries the same offsets as the LMS error. Each case is
``make test-lqc_NAME`` at ``LQC_SEED`` = 1.

================  ======  ========  ======  ========  ========  ====================================
Case              Clocks  Verdicts  Erased  Re-inits  Restarts  Stimulus
================  ======  ========  ======  ========  ========  ====================================
``clean``         469     21        3       0         0         W = 8 and W = 32, index wrap, a soft
                                                                reset between
``mean``          641     25        11      0         0         a mean error of 20 and of -9, each
                                                                failing window erased inside the
                                                                settle time
``msq``           664     41        14      0         0         noise of 60 and of 400 (clipped at
                                                                255), then errors of +-8 that put S2
                                                                exactly on the bound at
                                                                ``msq_limit`` 1, which must pass, on
                                                                the branch error and, with the
                                                                threshold detector, on the LMS error
``phase``         252     16        7       0         0         a phase bias of 40 per transition
``viol``          276     17        8       0         0         up to 3 violations per word
``settle``        388     26        18      0         0         acquisition, HOLD, HOLD_EXPIRED and
                                                                relock with SETTLE = 3
``loss``          415     30        16      2         0         words with ``lost`` leaving TRACK
                                                                and HOLD for FREQ_ACQ, across the
                                                                index wrap
``defect``        452     17        9       0         0         partly and fully unused lanes,
                                                                offset errors inside a defect, a
                                                                dropout whose lanes the error words
                                                                use and the framer-input word
                                                                erases, partly erased words
``defect_guard``  174     18        5       0         0         W = 8, six words of noise 90
                                                                followed by two defect-marked words
                                                                in one window, which is skipped, and
                                                                the same noise with no mark 32 words
                                                                later, whose window fails (the
                                                                generator checks that exactly that
                                                                window fails)
``reset``         503     26        9       0         0         hard and soft resets in mid-traffic
``switch``        2151    182       39      1         0         frame-boundary switch at lane 2 with
                                                                W from 32 to 8 and a tighter mean
                                                                limit, command switches to a looser
                                                                one, and a frame-boundary switch
                                                                past the settle time followed by a
                                                                mean-square failure that only erases
                                                                and, 512 words later, one that
                                                                re-inits
``crossing``      490     31        23      0         0         threshold detector: an LMS offset of
                                                                30 that must pass, crossings 20 off
                                                                with PR(a,b,b,a) selected and -20
                                                                off with PR(a,b,a), partly and fully
                                                                erased lanes
``escalate``      3471    384       165     2         2         past the settle time: a mean
                                                                failure, a rearming pass, a
                                                                mean-square re-init, one restart and
                                                                later failures that only erase, on
                                                                both detectors, with a loss of lock
                                                                after the restart
``offset``        954     63        33      5         0         offset flags in TRACK and in
                                                                FREQ_ACQ that restart the baseline
                                                                alone, with the windows before the
                                                                restart index blind and erased, a
                                                                segment with the baseline frozen by
                                                                software, where the flag restarts
                                                                nothing, and a flag on a
                                                                defect-marked word, which restarts
                                                                the baseline while its window is
                                                                skipped
``random``        3386    136       110     3         0         six segments of mixed lock states,
                                                                noise, offsets, defects, erasures,
                                                                defect marks on a tenth of the
                                                                spans, tags, switches, resets and
                                                                detectors, out-of-range entries
                                                                included
================  ======  ========  ======  ========  ========  ====================================

The other seeds of ``lqc_random`` were not run with these rules.

The top-level streams below ran in the CI run of ``make test`` on the current design, with
every beat and register read-back compared against the model and the index assertions
on, and every one matched the model. Lock, first unflagged bit and unflagged wrong bits
are from ``measure.py``, or from ``check_case.py`` for the switch, alias and kick streams,
which check their own targets and are marked "not measured". The first unflagged bit is
the first aligned bit after the last erasure that no defect of the stream, slip fill or
frame error explains (see `Erasures after lock`_). "Missed" means that a measured target
of the stream failed, and each of those streams is listed in ``dv/known_failures.txt``.
The error streams (``top_err_*``, ``top_slip_*``) carry their injected slip or overflow
by design and check it against their own targets. The lock margin of the timing loop and
the 64-word restart average of the baseline came later, and with them only 31 of these
streams were rerun (the asymmetry streams at the recommended shifts, the CI lock streams,
the late-lock seeds and a set of defect, lock-quality and Viterbi streams). Every one of
them matched the model, and the rows that changed are updated. The other rows are from
the design before.

=======================================  ==========  ===================  ====================  ================
Test                                     Lock (bit)  First unflagged bit  Unflagged wrong bits  Measured targets
=======================================  ==========  ===================  ====================  ================
``top_adapt_freeze``                     878         3,961                0                     met
``top_asym_dc_step_bypass_ARC``          1,032       10,624               0                     missed
``top_asym_dc_step_bypass_ARC_cross``    11,616      15,586               0                     met
``top_asym_dc_step_bypass_ARC_shift8``   1,032       10,624               0                     missed
``top_asym_dc_step_bypass_ARC_vit``      11,616      15,586               0                     met
``top_asym_dc_step_bypass_DVD8_cross``   448         11,008               0                     met
``top_asym_dc_step_bypass_DVD8_shift8``  448         10,624               0                     met
``top_asym_dc_step_bypass_DVD8_vit``     448         11,008               0                     met
``top_asym_dc_step_limit_BD4``           424         10,496               0                     missed
``top_asym_dc_step_limit_BD4_cross``     680         10,880               0                     met
``top_asym_dc_step_limit_BD4_shift8``    424         10,496               0                     missed
``top_asym_dc_step_limit_BD4_vit``       680         10,880               0                     met
``top_asym_neg_bypass_BD2``              496         3,516                0                     met
``top_asym_neg_bypass_BD2_cross``        496         3,516                0                     met
``top_asym_neg_bypass_BD2_shift8``       496         3,516                0                     met
``top_asym_neg_bypass_BD2_vit``          496         3,516                0                     met
``top_asym_neg_bypass_DVD8_cross``       796         3,156                0                     met
``top_asym_neg_bypass_DVD8_shift8``      796         3,156                0                     met
``top_asym_neg_bypass_DVD8_vit``         796         3,156                0                     met
``top_asym_neg_limit_ARC``               4,837       6,896                0                     missed
``top_asym_neg_limit_ARC_cross``         4,837       6,896                0                     missed
``top_asym_neg_limit_ARC_shift8``        4,837       6,896                0                     missed
``top_asym_neg_limit_ARC_vit``           6,225       8,828                0                     missed
``top_asym_pos_bypass_ARC``              1,545       5,151                0                     missed
``top_asym_pos_bypass_ARC_cross``        1,545       5,151                0                     met
``top_asym_pos_bypass_ARC_shift8``       1,545       5,151                0                     missed
``top_asym_pos_bypass_ARC_vit``          1,545       5,151                0                     met
``top_asym_pos_bypass_DVD8_cross``       937         2,584                0                     met
``top_asym_pos_bypass_DVD8_shift8``      937         2,584                0                     met
``top_asym_pos_bypass_DVD8_vit``         937         2,584                0                     met
``top_asym_pos_limit_BD2``               880         3,772                0                     met
``top_asym_pos_limit_BD2_cross``         880         3,772                0                     met
``top_asym_pos_limit_BD2_shift8``        880         3,772                0                     met
``top_asym_pos_limit_BD2_vit``           880         3,772                0                     met
``top_bright_BD4``                       955         4,474                0                     met
``top_cd_sync_alias_33``                 448         15,616               0                     not measured
``top_cd_sync_alias_37``                 705         15,745               0                     not measured
``top_defect_acquire_BD2``               1,189       3,187                0                     met
``top_defect_back_DVD8``                 649         2,906                0                     met
``top_defect_back_expire_DVD8``          11,365      14,810               0                     met
``top_defect_long_BD2``                  12,329      16,175               0                     met
``top_defect_sync_DVD8``                 882         2,922                0                     met
``top_dropout_BD2``                      452         3,796                0                     met
``top_dropout_DVD8``                     512         2,619                0                     met
``top_dropout_sync_ARC``                 1,360       4,741                0                     met
``top_dropout_sync_BD4``                 623         3,965                0                     met
``top_dropout_sync_CD24``                448         1,453                0                     met
``top_dropout_sync_DVD8``                521         2,911                0                     met
``top_dvd_sync_alias_85``                484         2,554                0                     met
``top_err_dropout``                      448         2,251                0                     met
``top_err_overflow``                     500         4,048                0                     met
``top_err_slip_early``                   1,035       4,129                0                     met
``top_err_stuck_valid``                  573         2,247                0                     met
``top_err_sync_miss``                    448         3,142                0                     met
``top_false_match_ARC``                  7,819       11,084               0                     met
``top_false_match_BD4``                  7,319       10,931               0                     met
``top_kick_behind_ARC``                  1,935       4,930                0                     not measured
``top_kick_behind_CD1``                  866         1,695                0                     not measured
``top_lock_ARC_ci``                      1,515       4,082                0                     met
``top_lock_CD8_ci``                      984         1,847                0                     met
``top_lock_short_ARC_33``                1,896       5,564                0                     met
``top_lock_noise_ARC_97``                2,632       none                 0                     met
``top_lock_short_BD2_30``                1,979       4,082                0                     met
``top_lock_short_BD4_35``                1,320       4,077                0                     met
``top_lock_slow_BD1_ci``                 867         4,082                0                     met
``top_lock_slow_DVD8_ci``                1,165       3,154                0                     met
``top_lqc_baseline20_thr``               none        none                 0                     met
``top_lqc_baseline20_vit``               none        none                 0                     met
``top_lqc_dc_step_thr``                  573         11,009               0                     met
``top_lqc_dc_step_vit``                  573         11,009               0                     met
``top_op_bd4_14db``                      2,911       18,167               0                     met
``top_op_dc_step_DVD8``                  none        none                 0                     missed
``top_op_dropout_ARC``                   none        none                 0                     missed
``top_op_dropout_BD4``                   none        none                 0                     missed
``top_op_dropout_DVD8``                  none        none                 0                     missed
``top_op_lock_ARC``                      none        none                 0                     missed
``top_op_lock_BD4``                      none        none                 0                     missed
``top_op_lock_DVD8``                     none        none                 0                     missed
``top_slip_early``                       583         3,599                0                     met
``top_slip_late``                        512         3,884                0                     met
``top_switch_late_arm``                  448         16,896               0                     not measured
``top_switch_pair_ARC_ARC``              1,541       4,616                0                     not measured
``top_switch_pair_BD4_DVD8``             543         13,695               0                     not measured
``top_switch_pair_CD24_BD2``             448         14,464               0                     not measured
``top_switch_ratio``                     448         15,872               0                     not measured
``top_switch_reset_after``               16,973      17,510               0                     not measured
``top_switch_reset_before``              15,955      18,702               0                     not measured
``top_switch_round_trip``                1,156       4,000                0                     not measured
``top_sync_miss``                        460         2,250                0                     met
``top_sync_run_CD8``                     996         1,847                0                     met
``top_vit_bd2_clean``                    616         3,220                0                     met
``top_vit_bd2_noisy``                    711         4,051                0                     met
``top_vit_dvd4_clean``                   448         2,251                0                     met
``top_vit_dvd4_noisy``                   723         2,488                0                     met
``top_vit_lock_ARC``                     3,552       5,998                0                     met
``top_vit_soft_reset``                   8,804       11,173               0                     met
``top_vit_switch_round_trip``            733         11,009               0                     not measured
``top_vit_switch_target``                436         15,872               0                     met
=======================================  ==========  ===================  ====================  ================

The other top-level tests of ``make test`` (registers, resets, backpressure, bubbles,
capture, command switches and random traffic) measure no lock, and they matched the model
in the same run.

Erasures after lock
-------------------

On a clean stream the first unflagged bit follows the lock by one to three frames, the
wait for framing confirmation plus the settle windows. ``top_lock_CD8_ci`` locks at bit
984 and leaves bits unflagged from 1,847, and ``top_lock_ARC_ci`` locks at 1,515 and
leaves them unflagged from 4,082. In both 60,000-bit streams at 26 dB the check then
judges no window as failed and nothing is erased later.

A defect late in a stream moves the first unflagged bit past it. Its pre-guard and
post-guard are erased, and the windows that the guards overlap keep fewer than 2W used
lanes, so they are skipped and erased whole, because their sums would be too small to
judge.
