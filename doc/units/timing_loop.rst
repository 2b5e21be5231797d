Timing loop
===========

The timing loop closes the loop from the threshold decisions back to the NCO. For every
decision word it measures the phase error at each transition, adds up run-length
violations and phase slips as frequency evidence, and updates a proportional-integral
filter. The integrator is a relative frequency that the NCO applies as a factor
(1 + freq) to its nominal step, and the proportional part is a one-off phase kick. A
state machine steps through frequency acquisition, phase acquisition and tracking,
freezes the loop while the defect detector asks for it, and restarts acquisition on its
own when lock is lost or when acquisition makes no progress. A second frequency detector compares the distances between syncs
reported by the framer with the frame length and, during acquisition, sets the integrator
from them.

The unit is ``sw_timing_loop`` in ``rtl/timing`` with the file list
``rtl/timing/sw_timing_loop.f``. Its submodules are ``sw_tl_detector`` (phase detector,
run-length and slip evidence), ``sw_tl_lock_fsm`` (state machine and its counters) and
``sw_tl_filter`` (loop filter, both frequency detectors and the HOLD copy).

Ports
-----

==================================  ===  =====================  ========================================
Port                                Dir  Type or width          Meaning
==================================  ===  =====================  ========================================
``clk_i``                           in   1                      80 MHz clock
``rst_ni``                          in   1                      asynchronous reset, active low
``soft_rst_i``                      in   1                      datapath soft reset (``CTRL.DP_RESET``),
                                                                synchronous, level
``mode_ctrl_i``                     in   ``mode_ctrl_t``        ``load_active`` and ``switch_now`` are
                                                                used
``cfg_active_i``                    in   ``mode_cfg_t``         active entry, fields ``tl`` and
                                                                ``framer.frame_len``
``cfg_pending_i``                   in   ``mode_cfg_t``         pending entry, same fields
``decision_i``                      in   ``decision_word_t``    decisions from the threshold detector,
                                                                undelayed
``sync_i``                          in   ``sync_event_t``       sync found by the framer, one clock per
                                                                event
``frame_lost_i``                    in   1                      pulse, the framer lost frame lock (its
                                                                ``frame_lost_o``)
``restart_i``                       in   1                      pulse, restart acquisition from the
                                                                nominal period (see `Restart from the
                                                                nominal period`_), tied to 0 at the top
                                                                level
``hold_req_i``                      in   1                      freeze request from the defect detector,
                                                                level
``mark_valid_i``, ``mark_index_i``  in   1, ``bit_index_t``     a word at the framer input and its index
                                                                (``detect_o`` of the defect detector)
``defect_mark_i``                   in   1                      the defect mark D of that word
                                                                (``defect_mark_o`` of the defect
                                                                detector)
``nco_ctrl_o``                      out  ``nco_ctrl_t``         relative frequency and phase kick for
                                                                the NCO
``lock_state_o``                    out  ``lock_state_e``       state of the lock state machine
``freq_o``                          out  ``FREQ_W``             the integrator, same value as
                                                                ``nco_ctrl_o.freq``
``lock_acquired_o``                 out  1                      pulse, PHASE_ACQ to TRACK
``lock_lost_o``                     out  1                      pulse, TRACK to FREQ_ACQ through a
                                                                loss-of-lock monitor or a frame loss
``hold_expired_o``                  out  1                      pulse, HOLD to HOLD_EXPIRED
``acq_restart_o``                   out  1                      pulse, the no-progress timer restarted
                                                                acquisition
``phase_err_o``                     out  ``phase_err_t``        phase error for the quality monitor's
                                                                jitter estimate, see `Phase detector`_
``residual_o``                      out  ``timing_residual_t``  residuals of every decision word for the
                                                                lock-quality check, see `Residuals`_
``word_kind_valid_o``               out  1                      the kind of the word now at the framer
                                                                input leaves, see `Word kinds`_
``word_kind_o``                     out  ``lock_state_e``       that kind, the state after the word's
                                                                own step
==================================  ===  =====================  ========================================

Registers
---------

Every field is per mode and lives in the mode entry (see :doc:`../interface`). The unit
works from a working copy of the fields below.

==========================  =====  =============================================================
Field                       Width  Use
==========================  =====  =============================================================
``kp_acq``, ``ki_acq``      5      proportional and integral shift in FREQ_ACQ and PHASE_ACQ
``kp_track``, ``ki_track``  5      proportional and integral shift in TRACK
``run_min``, ``run_max``    5      a raw run shorter than ``run_min`` or longer than ``run_max``
                                   is a violation
``fd1_shift``               5      stage-1 gain, the integrator moves by net evidence times
                                   2^fd1_shift
``fd1_window``              8      stage-1 evidence is summed over this many words before it is
                                   applied
``fd2_range``               12     stage-2 capture range, in bits around ``frame_len``
``fd2_shift``               5      stage-2 step, 0 sets the integrator to the estimate
``frame_recip``             16     ``round(2^25 / frame_len)``
``freq_lock_words``         8      quiet words that end FREQ_ACQ
``phase_lock_level``        8      largest phase error of a good transition during PHASE_ACQ, in
                                   sample LSBs
``phase_lock_words``        8      length of the PHASE_ACQ lock window, in words
``hold_limit``              16     bits that may be held before HOLD_EXPIRED
``loss_viol_limit``         8      paired run-length violations in one loss window that mean
                                   loss of lock
``loss_window``             8      loss monitor window, in words
``loss_phase_level``        8      phase error of a slip and of a big error, in sample LSBs
``acq_timeout``             16     bits of acquisition after its start or its first accepted
                                   stage-2 distance before a restart, at least
                                   ``ACQ_TIMEOUT_MIN``
``framer.frame_len``        16     nominal distance between syncs, in bits
==========================  =====  =============================================================

``frame_recip`` is scaled by 2^25 rather than 2^32 so that it fits its 16-bit field. The
scale needs ``frame_len`` of at least 513, which every row meets (588 is the shortest).

The working copy resets to 0 in every field except ``acq_timeout``, which resets to
``ACQ_TIMEOUT_MIN`` (4,096) like the mode entry, so the timer never runs with a shorter
length.

Word processing
---------------

Every valid decision word is processed once, in the order it arrives. A word is ignored
when ``soft_rst_i``, ``mode_ctrl_i.load_active`` or ``mode_ctrl_i.switch_now`` is high in
the clock in which it arrives. Bubbles change nothing.

In the formulas below ``clamp(x, W)`` clamps x to the W-bit two's complement range,
``>>>`` is the arithmetic right shift (towards minus infinity), and ``x << k`` is the
exact product x * 2^k before any clamp. Bit n of the channel is lane i of a word, and
bit n - 1 of lane 0 is lane 3 of the previous processed word.

Held and blank words
~~~~~~~~~~~~~~~~~~~~

A word is *held* when the state before it is HOLD or HOLD_EXPIRED, or when
``hold_req_i`` is high in the clock in which it arrives. Because HOLD is entered on the
request and left on the first word without it, this is the same as saying that
``hold_req_i`` was high with this word or with the previous processed word (a restart
forgets the previous word).

A word is *blank* when it is held or carries ``tag.active``. A blank word gives no phase
error and no evidence: E = 0, N = 0 and every count below is 0. It still records its
lane-3 values for the next word, and it restarts the trackers, so the next word does not
measure a transition, a run or a slip across it.

Phase detector
~~~~~~~~~~~~~~

The phase detector uses the corrected bits ``bits`` and the convention of
:doc:`detect`. There is a transition between bits n - 1 and n when they differ, and its
zero-crossing value z[n - 1] is ``crossing[i]`` of the word for a transition into lane i.
The threshold detector has already selected it by target: it is the mid-point of bit
n - 1 for PR(a,b,a), which for lane 0 comes from the previous word, and the sample of bit
n for PR(a,b,b,a) (:doc:`detect`, Zero crossings). The detector takes the target on the
same loads as the loop's working copy, so the loop keeps no target and no mid-point of
its own.

The error of a transition into lane i is signed by its direction::

    e[i] = +z   when bits[i] = 1 (rising)
    e[i] = -z   when bits[i] = 0 (falling)        (11-bit result)

A positive error means we sample late: the signal has crossed zero before the point that
should sit on the crossing. A positive kick and a positive frequency both move the
following bit instants earlier, so the loop uses e as it is.

The transition into lane 0 counts only when the previous processed word was not blank
(the flag ``prev_ok``). Per word the detector forms::

    E = sum of e[i] over the transitions of the word          (13-bit)
    N = number of transitions                                  (0..4)

For example, with PR(a,b,b,a), previous lane-3 bit 1, ``bits`` = (0, 0, 1, 1) and
``sample`` and ``crossing`` = (-20, 7, 12, 30), the transitions are into lane 0 (falling,
z = -20) and lane 2 (rising, z = 12), so E = 20 + 12 = 32 and N = 2. Both say we sample
late.

The quality monitor gets one phase error per word that holds exactly one counted
transition (N = 1) and is not held: ``phase_err_o`` carries E of that word, valid one
clock after the detector stage registers it. Words with two or more transitions are left
out, because their single errors are not kept apart in E. A soft reset clears the output.

Slips
~~~~~

A slip is a jump of the phase error by about one bit between two transitions of the same
direction. We compare a rising transition with the last rising one and a falling
transition with the last falling one, because marks that are short or long move the two
edges of a mark in opposite directions, so the errors of neighbouring transitions differ
by twice that shift even at the right frequency. A clock error moves both directions
alike and still shows as a slip in each. With one chain over every transition, the
stream of ``top_marks_short_BD2`` (marks 0.3 bit short, 0.4 % offset, 1.5 ADC codes of
noise) gave 120 slips in the first 3,700 bits of FREQ_ACQ, slow and fast about alike,
and stage 1 walked the integrator between +1.5 % and +2.8 % without ever seeing its
quiet words.

Let L = ``loss_phase_level``. For each direction d (rising or falling) the detector keeps
the error p[d] of the last transition of that direction (within the word, or carried from
earlier words while ``last_ok[d]`` is set). A transition of direction d with error e is a

- slow slip when ``last_ok[d]``, p[d] > L and e < -L (the NCO fell a bit behind),
- fast slip when ``last_ok[d]``, p[d] < -L and e > L.

After each transition p[d] = e and ``last_ok[d]`` = 1. A blank word clears both
``last_ok`` flags.

Run lengths
~~~~~~~~~~~

Runs are measured on the raw decisions ``raw``, before RLL correction, because the
corrector removes exactly the short runs that reveal a slow NCO. The tracker keeps the
last raw bit ``last_raw``, the length ``run_len`` of the current run (saturating at 31)
and ``run_ok``. Lane by lane, in order:

- when ``raw[i]`` equals the previous raw bit, ``run_len = min(run_len + 1, 31)``;
- otherwise the run ends. If ``run_ok`` is set it is short when ``run_len < run_min``
  and long when ``run_len > run_max``. Then ``run_len = 1`` and ``run_ok = 1``.

A blank word sets ``run_ok = 0`` and ``last_raw = raw[3]``. The run limits must lie
outside the runs of the sync pattern (``run_max`` of 11 for CD, 14 for DVD, 9 for BD), so
a correct sync never counts as long.

A run of ones is a mark and a run of zeros a space. The word gives each polarity a signed
count, +1 for every short run and -1 for every long run that ends in the word (Em for
marks, Es for spaces).

Marks and spaces apart
~~~~~~~~~~~~~~~~~~~~~~

A clock error shortens or lengthens marks and spaces alike, while a slicing offset
lengthens one polarity and shortens the other. A DC step that lifts the signal, for
example, turns the shortest spaces into runs below ``run_min`` and leaves the marks
alone or makes them long. So we pair the violations of the two polarities and take only
the pairs as timing evidence.

Two signed counters, ``unpaired_marks`` (Um) and ``unpaired_spaces`` (Us), hold the
violations not yet paired, and ``leak_count`` counts words. For every word that is not
blank:

1. ``m = Um + Em`` and ``s = Us + Es``;
2. when m and s are both positive, ``c = min(m, s, PAIRS_PER_WORD)``, when both are
   negative, ``c = -min(-m, -s, PAIRS_PER_WORD)``, otherwise c = 0, and then
   ``m = m - c`` and ``s = s - c``;
3. the word counts ``NS = 2c`` short runs when c > 0 and ``NL = -2c`` long runs when
   c < 0;
4. when ``|s - m| >= OFFSET_LIMIT`` the word carries an offset flag, and Um, Us and
   ``leak_count`` return to 0;
5. otherwise ``leak_count = (leak_count + 1) mod UNPAIRED_LEAK_WORDS``, and when it wraps
   to 0 both m and s move one step towards 0. Um and Us then take m and s, clamped to
   +-``UNPAIRED_MAX``.

A blank word, a restart and a soft reset set Um, Us and ``leak_count`` to 0. The constants
are parameters of ``sw_tl_pkg``.

=======================  =====  ================================================================
Constant                 Value  Reason
=======================  =====  ================================================================
``PAIRS_PER_WORD``       2      keeps NS + NL of a word at 4 or less
``OFFSET_LIMIT``         8      opposite excess that restarts the baseline
``UNPAIRED_LEAK_WORDS``  16     noise leaves single violations that must not add up to an offset
``UNPAIRED_MAX``         15     counter range, 5 bits signed
=======================  =====  ================================================================

For example, a word with a short mark and a short space while Um = Us = 0 gives c = 1,
NS = 2, and both counters stay at 0. Five words that each end one short space, with no
mark violation, give no timing evidence at all and leave Us = 5. Three more make
s - m = 8, and the eighth word carries the offset flag. A short mark and a long space in
one word give m = 1 and s = -1, which is no pair and moves the excess by 2.

Only the pairs reach stage 1 (through V), the quiet test of FREQ_ACQ and the loss test
(through NV), so a slicing offset is neither a clock error nor a loss of lock. The offset
flag goes to the lock-quality check in the word's residual, and the check restarts the
baseline from the envelope mid-point (:doc:`lqc`, Re-initialization). The flag is formed
in every state, and the check decides whether to act on it.

Per-word counts
~~~~~~~~~~~~~~~

========  ===============================================================================
Name      Value
========  ===============================================================================
NS, NL    paired short runs, paired long runs of the word (see `Marks and spaces apart`_)
NSS, NFS  slow slips, fast slips in the word
V         evidence ``NS + NSS - NL - NFS`` (positive means the NCO is slow)
NV        violations ``NS + NL``
NB        big errors, transitions with ``|e| > loss_phase_level``
NP        poor transitions, with ``|e| > phase_lock_level``
quiet     ``NS + NL + NSS + NFS = 0``
========  ===============================================================================

Residuals
~~~~~~~~~

The lock-quality check (:doc:`lqc`) gets one ``residual_o`` word for every valid decision
word that arrives while ``soft_rst_i`` is low, ignored words included, in the order they
arrive. It is valid 2 clocks after its decision word, like the other outputs, and a soft
reset in either of those clocks drops it.

===============  ============================================================================
Field            Value
===============  ============================================================================
``index``        ``index`` of the decision word
``lock_state``   the state before the word's own update, which is the state the word is
                 processed in
``phase_sum``    E of the word, sign-extended to 15 bits
``phase_count``  N of the word
``violations``   NS + NL of the word (at most 4)
``lost``         1 when a loss of lock, a committed no-progress verdict or ``restart_i`` acts
                 with this word, else 0
``offset``       the offset flag of the word (see `Marks and spaces apart`_)
===============  ============================================================================

A held, blank or ignored word carries 0 in ``phase_sum``, ``phase_count``,
``violations`` and ``offset``. A return from HOLD or HOLD_EXPIRED to FREQ_ACQ carries
``lost`` = 0, because the loop had not lost lock. The exceptions are a word with
``restart_i`` or a committed verdict, which carries ``lost`` = 1 in HOLD as well. The
lock-quality check re-initializes every adaptive loop on a word with ``lost`` set. The word that arrives
with ``switch_now`` is ignored and carries FREQ_ACQ, because the restart has already
taken effect when its state is read.

Loop filter
~~~~~~~~~~~

The integrator I is 21 bits (``FREQ_W``) in units of 2^-24. The gains are ``kp_acq`` and
``ki_acq`` in FREQ_ACQ and PHASE_ACQ, ``kp_track`` and ``ki_track`` in TRACK. For a word
that is not held::

    kick = clamp(E << kp, 22)
    dI   = clamp(E << ki, 22)
    dF   = clamp(F << fd1_shift, 22)    (stage-1 window end in FREQ_ACQ, else 0)
    I1   = clamp(I + dI + dF, 21)

and I becomes I1, unless a stage-2 result is applied with this word (below). A held word
gives a kick of 0 and leaves I alone, except that the word entering HOLD sets I to the
HOLD copy.

Stage-1 frequency detector
~~~~~~~~~~~~~~~~~~~~~~~~~~

Stage 1 runs only in FREQ_ACQ. It sums V of every word that is not held into a 12-bit
accumulator A and counts the words in ``fd1_count``. When ``fd1_count + 1 >= fd1_window``
the window ends on this word with F = A + V, and A and ``fd1_count`` return to 0.
Otherwise ``A = A + V`` and ``fd1_count = fd1_count + 1``. A ``fd1_window`` of 0 or 1
applies every word. The gain per unit of net evidence is 2^fd1_shift LSBs of I.

Stage-2 frequency detector
~~~~~~~~~~~~~~~~~~~~~~~~~~

Stage 2 compares the distance between two syncs with ``frame_len``. Over the interval it
uses the average of I, because stage 1 and the phase loop have already moved I during
it, and a correction of only the distance error would repeat theirs.

A 40-bit register S adds the value of I before each processed word (held or not),
modulo 2^40. A found sync (``sync_i.valid``) arriving with word k does this:

1. ``dS = (S - S_snap) mod 2^40`` read as signed, where S is the value before word k.
2. ``S_snap = S`` and ``primed = 1``.
3. The sync *launches* a measurement when all hold: the state before word k is
   FREQ_ACQ or PHASE_ACQ, word k is not held, ``primed`` was already 1, ``first`` is 0,
   and ``|distance - frame_len| <= fd2_range``. Otherwise it is discarded.

A launched measurement passes three word-gated stages and is applied with word k + 3::

    word k     DS = clamp(dS >>> 12, 24)         De = distance - frame_len   (17-bit)
    word k+1   Pa = DS * frame_recip             Pc = De * frame_recip
    word k+2   T  = clamp((Pa >>> 11) - (Pc >>> 1), 21)
    word k+3   I  = clamp(I + ((T - I) >>> fd2_shift), 21)

Pa >>> 11 is the average I over the interval, since DS * 2^12 holds about
``frame_len / 4`` words of I. Pc >>> 1 is the distance error as a relative frequency. In
the application I is the value before word k + 3, and the application replaces I1 of
that word (its dI and dF are dropped, its stage-1 window still ends). The result is
applied only when the state before word k + 3 is FREQ_ACQ or PHASE_ACQ and the word is
not held. Otherwise it is dropped. Stage 2 never acts in TRACK. A result applied in
FREQ_ACQ also ends frequency acquisition (see the state table), because a measured
frame length is more accurate than anything stage 1 can add, and later stage-1 windows
would otherwise pull the integrator away from it again. A result applied in PHASE_ACQ
restarts the lock window (`Lock state machine`_).

For example, with BD (``frame_len`` = 1932, ``frame_recip`` = 17368), I constant at
0 over the interval and a distance of 1894, De = -38, Pc = -659984 and T = 329992, a
frequency of +1.97 %. Had I averaged +1 % (167772) over the same 483 words, Pa >>> 11
would add about 167772 and T would be near +2.97 %, so the estimate always refers to what
the NCO actually did.

HOLD copy
~~~~~~~~~

A delay line keeps I after each of the last ``DEFECT_DETECT_WORDS`` = 16 processed words
(a parameter of ``sw_tl_pkg``). The word entering HOLD sets I to the value after the
processed word 16 words earlier (0 when fewer words have passed since ``rst_ni`` or the
soft reset). ``DEFECT_DETECT_WORDS`` is the detection latency of the defect detector in
decision words: a defective sample reaches this unit in a decision word at most 16 words
before ``hold_req_i`` rises for it. The copy is therefore taken before the first
defective word, and the errors that word caused in I are undone. A defect detector with a
longer latency needs a larger value here.

Lock state machine
------------------

The state changes only on processed words and on restarts. Lock and loss of lock are
judged over windows of words rather than single words, because at low SNR a locked loop
still sees many transitions with a large error. In PHASE_ACQ we take windows of
``phase_lock_words`` words. A window locks when its poor transitions (``|e| >
phase_lock_level``) fall short of half its transitions by at least ``LOCK_MARGIN`` / 2 = 4,
and the net count of slips, slow minus fast, is within ``LOCK_SLIP_LIMIT`` = 2 either way.
Both are constants of ``sw_tl_pkg``. A loop at the wrong frequency spreads its errors over
the whole bit and keeps slipping in one direction, so it fails one test or both. A window
that fails starts the next one. For example, a 16-word window with 20 transitions, 6 of
them poor, and one slow slip locks. With 7 poor transitions, or with three slow slips and
no fast one, it does not. A window of n words holds at most 4n / ``run_min`` + 1
transitions, so with ``run_min`` = 3 a window shorter than 6 words can never lock.

A stage-2 result applied with a PHASE_ACQ word restarts the lock window. The word's counts
are dropped, and ``lock_count``, ``lock_balance`` and ``slip_balance`` start again from 0
with the next word. ``fail_count`` is kept, because the restart is no failed test. We do
this because the evidence of the window so far was gathered at the old frequency. A window
that passed just after a step would hand TRACK an integrator that the phase error never
confirmed, and on the archive row such a TRACK can be lost within about 600 bits
(`Recommended settings`_). The loss window of the violations runs on, and a word that both
applies a result and ends a lock window restarts it and neither locks nor fails.

The margin keeps a loop that only just passes out of TRACK. With windows passing at half
the transitions poor, the archive row from +2 % at 0.4 ADC code of noise (seeds 22 and 47)
entered TRACK with a balance of -2 and -6 and lost lock at the first loss window, 256 bits
later, because the track gains let the phase spread past ``loss_phase_level``. With the
margin those windows fail, the next one passes at -16 and -29, and TRACK holds. The
top-level test ``top_lock_noise_ARC_97`` runs such a stream (4,000 bits) and requires lock
within 4,000 bits with no loss of lock.

Stage 1 can end FREQ_ACQ at the wrong frequency, because a loop that is slightly off can
still see ``freq_lock_words`` quiet words in a row. Phase acquisition then fails window
after window and would never recover on its own, so we count the failed lock tests in
``fail_count``. The fourth failed test in one stay in PHASE_ACQ (``PHASE_ACQ_TRIES`` = 4,
a constant of ``sw_tl_pkg``, not a register field) sends the loop back to FREQ_ACQ with
that word. Counted from its entry or from the last word that applied a stage-2 result,
whichever is later, PHASE_ACQ therefore lasts at most
``PHASE_ACQ_TRIES * max(1, phase_lock_words)`` processed words. Stage 2 could extend a
stay by restarting its window, but the no-progress timer still bounds the acquisition,
because only its first accepted distance restarts the timer. The return is handled like any other state change: every
monitor and the stage-1 window start again from 0, and ``quiet_count`` must build up again
before stage 1 can end FREQ_ACQ. The integrator is kept as it is, neither cleared nor
replaced by the HOLD copy, and the word's own kick and integrator step are taken with the
acquisition gains as for any PHASE_ACQ word. Stage 2 is not touched. Its sum, snapshot and
pipeline run on, and a result launched in PHASE_ACQ is still applied in FREQ_ACQ. This is
not a loss of lock and ``lock_lost_o`` stays low, because the loop was never locked. The
lock-quality check and the framer see a word in FREQ_ACQ after one in PHASE_ACQ, not after
one in TRACK, and the bits were erased all along.

In TRACK the same idea watches the phase. A loss window fails when more than half of its
transitions were big errors (``|e| > loss_phase_level``), or as soon as its paired
run-length violations exceed ``loss_viol_limit``. These windows are not summed here. They
are summed in the verdict queue once the defect detector has marked their words, over the
TRACK words that no defect or guard touches (see `Verdicts and the defect detector`_).
Lock is lost at once when the framer reports a frame loss after the loop has been in
TRACK for ``TRACK_SETTLE_WORDS`` = 16 words or more. The framer keeps its frame through
HOLD and drops it only on a word of kind FREQ_ACQ, PHASE_ACQ or HOLD_EXPIRED (see `Word
kinds`_). That word reaches the framer 12 words plus 5 clocks after it arrives here and
the pulse comes four clocks later, so a pulse from the words before TRACK can still
arrive in the first TRACK words. We ignore that early pulse.
A real frame loss needs several missed syncs, which takes far longer than 16 words.

In the table, s is the state before the word. Conditions are tested top down and the
first match wins. A word that restarts acquisition changes the result as described in
`Restart from the nominal period`_.

.. list-table::
   :header-rows: 1

   * - s
     - Condition on the word
     - Next state and actions
   * - FREQ_ACQ, PHASE_ACQ, TRACK
     - ``hold_req_i`` high
     - HOLD, ``stored = s``, ``hold_bits = 4``, I = HOLD copy
   * - HOLD
     - ``hold_req_i`` low
     - ``stored`` (TRACK only when ``stored`` is TRACK)
   * - HOLD
     - ``hold_bits + 4 >= hold_limit``
     - HOLD_EXPIRED, pulse ``hold_expired_o``
   * - HOLD
     - otherwise
     - HOLD, ``hold_bits = hold_bits + 4``
   * - HOLD_EXPIRED
     - ``hold_req_i`` low
     - PHASE_ACQ when ``stored`` is TRACK, otherwise ``stored``, I kept
   * - FREQ_ACQ
     - a stage-2 result is applied with the word
     - PHASE_ACQ
   * - FREQ_ACQ
     - ``quiet_count' >= freq_lock_words``
     - PHASE_ACQ
   * - PHASE_ACQ
     - ``loss_count' > loss_viol_limit``
     - FREQ_ACQ
   * - PHASE_ACQ
     - a stage-2 result is applied with the word
     - PHASE_ACQ, ``lock_count``, ``lock_balance`` and ``slip_balance`` to 0,
       ``fail_count`` kept
   * - PHASE_ACQ
     - ``lock_count' >= phase_lock_words``, ``lock_balance' <= -LOCK_MARGIN`` and
       ``|slip_balance'| <= LOCK_SLIP_LIMIT``
     - TRACK, pulse ``lock_acquired_o``
   * - PHASE_ACQ
     - ``lock_count' >= phase_lock_words`` and ``fail_count + 1 >= PHASE_ACQ_TRIES``
     - FREQ_ACQ, I kept, no pulse
   * - PHASE_ACQ
     - ``lock_count' >= phase_lock_words``
     - PHASE_ACQ, ``lock_count``, ``lock_balance`` and ``slip_balance`` to 0,
       ``fail_count = fail_count + 1``
   * - TRACK
     - a committed loss verdict arrives with the word, or a frame loss arrives with the
       word and ``settle_count = TRACK_SETTLE_WORDS`` before it
     - FREQ_ACQ, pulse ``lock_lost_o``

The primed counts are the values after this word, computed as follows for a word that is
not held.

=================  ================  ==============================  ====================
Counter            Counted in        Update per word                 Range
=================  ================  ==============================  ====================
``quiet_count``    FREQ_ACQ          +1 when quiet, else 0           0 to 255, saturating
``lock_count``     PHASE_ACQ         +1                              0 to 255, saturating
``lock_balance``   PHASE_ACQ         + 2 NP - N                      11-bit signed
``slip_balance``   PHASE_ACQ         + NSS - NFS                     11-bit signed
``fail_count``     PHASE_ACQ         +1 at a lock window that fails  0 to 3
``loss_count``     PHASE_ACQ         + NV                            0 to 255, saturating
``window_count``   PHASE_ACQ         +1                              0 to 255, saturating
``settle_count``   TRACK             +1                              0 to 16, saturating
=================  ================  ==============================  ====================

A balance sums at most 255 words of four transitions, so it stays within +-1020 and
needs no saturation. When the state does not change and ``window_count' >=
loss_window``, the PHASE_ACQ loss window ends and ``window_count`` and ``loss_count``
return to 0. Whenever the state changes, and on every held word, every counter above and
the stage-1 accumulator and count return to 0. These monitors therefore skip held words
and start clean at HOLD entry and exit. The TRACK loss windows of the verdict queue are
not among them, because they already skip every marked word.

A defect during acquisition returns the loop to the acquisition state it interrupted,
whether the hold expired or not. An unlocked loop therefore never reaches TRACK through
HOLD, and an acquisition that was going right carries on where it stopped. Only a loop
that was tracking goes to PHASE_ACQ after an expired hold, because its frequency is still
good but its phase may have drifted while it coasted. For example, BD4 from +2 % with a
200-bit dropout in FREQ_ACQ goes back to FREQ_ACQ with the acquisition gains, and stage 1
and stage 2 continue with the integrator restored from the HOLD copy.

With ``hold_limit`` unchanged, HOLD lasts at most ``max(1, ceil(hold_limit / 4) - 1)``
words with s = HOLD, and HOLD or
HOLD_EXPIRED is left on the first processed word without ``hold_req_i``. The proof
``lock_fsm`` shows both.

At the top level ``hold_req_i`` is the defect detector's ``freeze``, and the two sides
combine into one bound. Let Rs be the post-guard count that the defect's stop sets, its
own post-guard unless the guard of an earlier defect reaches further (:doc:`defect`,
Defects and guards). HOLD or HOLD_EXPIRED is left 6 clocks after the defect detector
receives clean bit word ``ceil(Rs / 4) + 1`` counted from the last defective word.
``freeze`` falls 4 clocks after that word arrives, and in the same clock the decision
word of the bit word three earlier reaches the timing loop, sees no request and ends HOLD
two clocks later. With the recommended post-guard of 64, for example, HOLD ends 6 clocks
after the 17th clean word, whose last bit lies 68 bits past the defect. A ``load_active``
in the clock of that decision word drops it, and the next processed word ends HOLD
instead.

Verdicts and the defect detector
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A dropout makes run-length violations and big phase errors from its first bit on, while
the defect detector flags it up to 39 bits later (:doc:`defect`, Detection latency and
pre-guard). A loss window summed at once would call the dropout a loss of lock,
re-initialize every loop and reacquire instead of coasting. So we sum the TRACK loss
windows, and queue the no-progress verdicts of the timer, only once the defect detector's
marks of the words are final, and every word that a defect or its guards touch is left
out of its window.

The queue is a word-gated line (``sw_word_delay``) of ``VERDICT_WORDS`` words plus
``VERDICT_CLOCKS`` clocks, parameters that the top level sets to 12 and 4. Every decision
word that the residual stream carries enters it, ignored words included, with its
``index``, its no-progress verdict T, a flag C and its counts NV, NB and N. C is 1 when
the word is counted, that is, processed in TRACK (state before the word) and not held. A
held or ignored word enters with C = T = 0. The word leaves the line in the clock in
which the defect detector delivers the same word to the framer input, together with its
defect mark D (``defect_mark_o`` of :doc:`defect`), which is 1 when any of its bits lies
in ``[first - P, last + G]`` of some defect. The index of the mark word must equal the
index of the word leaving the line, which an assertion checks.

The mark of word k reaches the framer input after the defect detector has taken bit word
k + 15. The largest detection latency is 10 words (39 bits), so every defect that starts
in or before word k and is deep enough to be told from data has been flagged by then, and
its pre-guard of at least 56 bits reaches back past its first bit. A defect that is not
seen by then starts after word k, and its pre-guard, if it reaches word k, is in D too.

A word that leaves with C = 1 and D = 0 is a window word. The queue keeps the TRACK loss
window in three registers and updates them with each window word only:

==================  ====================  ==============================
Register            Update per word       Range
==================  ====================  ==============================
``window_words``    +1                    0 to ``loss_window - 1``
``window_viol``     + NV                  0 to 255
``window_balance``  + 2 NB - N            11-bit signed
==================  ====================  ==============================

The window fails on the word after which ``window_viol > loss_viol_limit``, or
``window_words >= loss_window`` and ``window_balance > 0``. It ends on a failure and when
``window_words >= loss_window``, and the three registers return to 0. A failure commits a
loss verdict. Words with D = 1 or C = 0 change nothing, so a window never clears at a
defect or a HOLD and simply stretches across them. The no-progress verdict leaves with
its own word and is committed when D = 0 and dropped when D = 1.

A committed verdict is kept in a pending register and belongs to the first processed word
that arrives in the clock of the commit or later, like an event from the framer. With the
word the loss verdict acts as follows:

- in TRACK the word goes to FREQ_ACQ as in the table above, pulses ``lock_lost_o`` and
  its residual carries ``lost`` = 1;
- in HOLD or HOLD_EXPIRED with ``stored`` = TRACK, ``stored`` becomes FREQ_ACQ,
  ``lock_lost_o`` pulses and the residual carries ``lost`` = 1. The state stays HOLD while
  ``hold_req_i`` is high and returns to FREQ_ACQ after it, also from HOLD_EXPIRED.

The no-progress verdict restarts acquisition from the nominal period (`Restart from the
nominal period`_), in HOLD as well.

Each verdict belongs to one stretch of the loop. The line, the window registers and the
pending registers are emptied on every word that ends a tracking stretch or the count of
the timer, so a verdict of an older stretch never acts on a newer one. Tracking means
TRACK, or HOLD or HOLD_EXPIRED with ``stored`` = TRACK, so a HOLD that returns to TRACK
keeps the window. The line is emptied

- on a word after which tracking has begun or ended (lock acquired, loss of lock, frame
  loss, HOLD_EXPIRED to PHASE_ACQ from TRACK),
- on a word that launches a stage-2 measurement or restarts acquisition,
- at ``switch_now``, ``rst_ni`` and ``soft_rst_i``.

The emptying word's own counts and verdict are dropped with the line. A frame-boundary
switch changes nothing here. The tagged word is blank, so it adds no transition or
violation, but it is a window word like any other.

Note that dropping the verdict of every window that a defect touches would blind the
monitor in a dense train of short defects. For example, 34-bit dropouts 384 bits apart on
DVD4 mark about 175 bits of every 384 with their guards, so every 64-word window touches
one. The loop holds at each dropout with its frequency from before a rate step, slips
while it tracks between them, and no verdict would ever be committed. Skipping the marked
words instead gives one judged window about every 120 words there, and the loop loses
lock on the slips (``top_train_DVD4``).

For example, a 500-bit dropout on BD4 at 10.3 dB starts at bit 40,000 (word 10,000) while
the loop tracks with 32-word loss windows. Its violations pass ``loss_viol_limit`` from
word 10,003 on. The defect detector flags the dropout on bit word 10,009, and its pre-guard
of 60 bits marks words 9,994 to 10,008. When words 9,994 to 10,008 leave the line they are
marked and add nothing, so the window that began before the dropout is still short and
has no violations. The freeze of bit word 10,009 holds decision words from 10,006 on, and
the loop coasts through the dropout. The window goes on with the first unmarked word after
the post-guard.

Latency of a verdict
^^^^^^^^^^^^^^^^^^^^

Decision word k leaves the line 5 clocks after decision word k + 12 arrives (12 words
plus 4 clocks after its entry, which is 1 clock after the word arrives). A verdict of word
k, from its own timer or from the window that it closes, is committed in that clock and
acts with the first processed word that arrives in it or later, whose outputs show the
result 2 clocks after that word. At the top rate of about
one word per clock that is about 17 words plus 2 clocks, or 70 bits, after word k. The
lock and loss figures of the targets are far longer, so the wait costs nothing there.

No-progress timer
~~~~~~~~~~~~~~~~~

Acquisition can stall without any monitor noticing, for example when stage 1 has pulled
the integrator the wrong way on a DC imbalance and stage 2 discards every distance, or
when FREQ_ACQ and PHASE_ACQ keep handing the loop back and forth while stage 2 keeps
accepting distances. The timer ``acq_bits`` catches this. It counts 4 for every processed
word that is not held and whose state before the word is FREQ_ACQ or PHASE_ACQ. It keeps
its value through HOLD and HOLD_EXPIRED, so a defect pauses it. A flag ``acq_measured``
records that the current acquisition has launched a stage-2 measurement. The timer
returns to 0 and the flag is set when a counted word launches the first measurement
(an accepted distance, `Stage-2 frequency detector`_) while the flag is clear. Both
return to 0 when

- the state before or after the word is TRACK,
- the word restarts acquisition, or the loop restarts through ``switch_now``, ``rst_ni`` or
  ``soft_rst_i``.

Later distances do not restart the timer. An acquisition that measures a frame every
1,932 bits and still fails its lock windows is restarted ``acq_timeout`` bits after its
first measurement, rather than never.

The timer expires on a word that it counts, that does not launch the first measurement and
that does not take the loop to TRACK, when ``acq_bits + 4 >= acq_timeout``. That word carries a
no-progress verdict into the queue of `Verdicts and the defect detector`_, and the timer
saturates at 2^17 - 1 rather than wrapping, so every later counted word expires as well.
The word with which a committed verdict arrives restarts acquisition from the nominal
period, and ``acq_restart_o`` pulses with its other outputs. A verdict of a word inside a
defect or its guards is dropped, and the next clean expiring word gives another. With
``acq_timeout`` unchanged, FREQ_ACQ and PHASE_ACQ together give the first verdict at most
``max(1, ceil(acq_timeout / 4))`` counted words after the first accepted distance, TRACK
or restart, and at most twice that many after TRACK or a restart. The proof ``lock_fsm``
shows both bounds.

So the loop has no state it cannot leave. HOLD and HOLD_EXPIRED last only while a defect
is active, and every other path that does not reach TRACK ends in a restart from the
nominal period within ``2 * acq_timeout`` bits of acquisition.

The length must cover the stage-2 wait for two syncs, or the timer restarts an
acquisition that was going right. A found sync can come up to one frame after the timer
starts, and the distance that it launches one frame later, so the wait is two frames at
the longest frame (2 x 1,932 = 3,864 bits for BD and ARC), or 3,942 processed bits at a
2 % offset. ``ACQ_TIMEOUT_MIN`` is 4,096 and the registers clamp the field to it. The
recommended values (see `Recommended settings`_) add one more frame, so that one sync
missed during acquisition does not restart the loop: 4,608 bits for DVD and 6,144 for BD
and ARC. CD rows use the minimum, which already spans six CD frames.

Restart from the nominal period
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A word restarts acquisition from the nominal period when a committed no-progress verdict
or a ``restart_i`` belongs to it (see `Events from the framer`_). The word's own update is
replaced as follows.

- The state becomes FREQ_ACQ and ``stored`` becomes FREQ_ACQ. When the word carries
  ``hold_req_i`` the HOLD rows of the table still apply (an active defect always means
  HOLD), and the later return from HOLD or HOLD_EXPIRED goes to FREQ_ACQ.
- I becomes 0 and the kick is 0, so the NCO runs on its nominal period.
- Every counter of the table above, ``fail_count``, the stage-1 accumulator and count,
  ``acq_bits``, ``acq_measured``, ``primed`` and the stage-2 pipeline return to 0. A stage-2 result due with
  this word is dropped.
- The HOLD copy is cleared to 0, so a defect soon after the restart cannot bring back an
  integrator from before it.
- ``lock_acquired_o`` stays low. ``lock_lost_o`` still pulses when the word also loses
  lock in TRACK, and ``hold_expired_o`` when it expires a hold.

S, ``S_snap``, the working copy and the detector's trackers (last bits, run length, last
phase error) are kept. The trackers describe the bit stream rather than the loop, and S
matters only once ``primed`` is set again by the next found sync. The residual of the
word carries ``lost`` = 1, which makes the lock-quality check re-initialize every adaptive
loop.

Word kinds
~~~~~~~~~~

The framer judges each word by the state that held for it, so every decision word leaves
the loop with a kind. The kind is the state after the word's own step, that is the
``state_d`` of the clock in which the word is processed, including a restart by
``switch_now`` in that clock. So a word with ``hold_req_i`` high has kind HOLD or
HOLD_EXPIRED, the first word after a hold has the state the hold returns to, and a word
that commits a loss of lock in TRACK has FREQ_ACQ. A word that the loop ignores (one that
arrives with ``load_active`` or ``switch_now``) gets the state after its clock as well.

Each word enters a separate line with its kind and index in the clock after it arrives,
like the verdict queue, and the line is an ``sw_word_delay`` with the same
``VERDICT_WORDS`` and ``VERDICT_CLOCKS``. The kind of decision word k therefore leaves on
``word_kind_valid_o`` and ``word_kind_o`` 5 clocks after decision word k + 12 arrives, in
the clock in which the defect detector delivers word k to the framer input. Only
``rst_ni`` and ``soft_rst_i`` empty the line. A restart, a command switch or the emptying
of the verdict queue leaves it alone, because the words already in flight keep their
kinds. After a reset the first 12 words reach the framer without a kind, and the framer
takes them as acquisition words (:doc:`framer`, Word kinds). ``KindWithItsWord_A`` checks
that a leaving kind's index equals ``mark_index_i``, the index of the framer input word.

The other users of the state (the threshold detector, the asymmetry unit,
``STATUS.LOCK_STATE`` and the residuals) still take ``lock_state_o``, the present state.

Events from the framer
----------------------

``sync_i``, ``frame_lost_i`` and ``restart_i`` are clock events. Each one belongs to the
first valid processed word that arrives in the same clock or later, and it is held in a
pending register until then. A found sync feeds stage 2. A frame loss matters only in TRACK, as
described above. Events that belong to a held word are used only for the S snapshot.
The framer reports at most one event per frame, so two never meet in one pending
register. ``first`` marks a sync with no previous one, whose distance is meaningless.

Restarts and mode switching
---------------------------

=======================================  =======================================================
Event                                    Effect
=======================================  =======================================================
``rst_ni`` low or ``soft_rst_i`` high    every register to its reset value: FREQ_ACQ, I = 0, S =
                                         0, the HOLD copy 0, the working copy 0, no pending
                                         event, the verdict queue empty
``load_active``                          working copy from the active entry
``switch_now``                           working copy from the pending entry, then a restart:
                                         FREQ_ACQ with I kept, the verdict queue emptied
``restart_i``, or the no-progress timer  the word restarts acquisition from the nominal period,
                                         see `Restart from the nominal period`_
valid word with ``tag.active``           working copy from the pending entry for this word and
                                         every later one
=======================================  =======================================================

A restart by ``switch_now`` returns every register to its reset value except I, S,
``S_snap``, the HOLD copy and the working copy. The state is FREQ_ACQ, and the trackers, counters, stage-2
pipeline, ``primed`` and pending events are cleared in the clock of ``switch_now``, so an
event in a later clock waits for the next word as usual. A word that arrived one clock
before ``switch_now`` completes its update of I, the kick, S and the HOLD copy, and its
event pulse is still given. The tagged word of a frame-boundary switch is
blank, because the NCO steps its phase at bit B when the target changes. The integrator
is relative to the nominal step, so it needs no rescaling when the rate changes.

Timing and latency
------------------

A decision word that arrives in clock t is registered by ``sw_tl_detector`` at the end
of t, the filter and the state machine update at the end of t + 1, and
``nco_ctrl_o``, ``freq_o``, ``lock_state_o``, the pulses and ``phase_err_o`` show the
result in clock t + 2. The latency is 0 words plus 2 clocks. ``freq_valid`` and
``kick_valid`` are high for exactly that one clock per processed word, ``kick`` is 0 in
every other clock, and ``freq`` holds its value. ``phase_err_o.valid`` is high in that
clock only when the word gives a phase error. The kind of a decision word leaves 12 words
plus 5 clocks after the word arrives, with the same word at the framer input (see `Word
kinds`_).

Around the whole loop a kick takes these steps:

=====================================================  ============  =================
Path                                                   Words         Clocks
=====================================================  ============  =================
decision word to ``nco_ctrl_o`` (this unit)            0             2
kick to the phase of a sample word (:doc:`interp`)     0             1
sample word to its bits in a bit word (:doc:`interp`)  1 input word  5 plus compaction
bit word to ``decision_o`` (:doc:`detect`)             2             2
=====================================================  ============  =================

That is 3 words plus 10 clocks and up to one clock of compaction. At the top rate a word
arrives about every clock, so the loop takes about 14 clocks or 54 bits, inside the
budget of 64 bits. The frequency path is 7 clocks longer, because the NCO adopts a new
``freq`` only with its reciprocal.

Recommended settings
--------------------

The values below were chosen with the project model and its channel generator, using
the front-end settings of the model's rows. With them the phase detector has a slope of
160 to 185 sample LSBs per bit at every row, and its error peaks at about 70 LSBs for CD,
60 for DVD and BD and 44 for ARC. The slip level (``loss_phase_level``) sits at 55 to 67 %
of that peak and the phase lock level at 40 to 47 %, which is why ARC has its own
column.

``hold_limit`` must let every defect of up to 500 bits pass without expiry, whatever its
edges. The hold starts when the defect detector reports the defect and ends as given under
`Lock state machine`_, so it covers the defect itself, the detection latency at its start
and at its end, and the 64-bit post-guard with the 4 bits of the word that ends HOLD. The
fixed part is 568 bits for a 500-bit defect. We measured the whole span, from the first
word whose step leaves the loop in HOLD to the first word after the hold, with
``make hold-spans`` (``defect_sweep.py --hold``). It runs a 500-bit dropout, lift (480
sample units) or bright defect in mid-stream on every row, with abrupt edges and with the
generator's 8-bit ramps, from +2 % and -2 % with 0.5 % modulation, at 0.5 ADC code of
noise, with either detector and seeds 1 to 8. The streams run with ``hold_limit`` at
65,535, so that no expiry cuts a span short.

=========  ============  ===================  ==============
Rows       Longest span  Latency, both ends   ``hold_limit``
=========  ============  ===================  ==============
CD rows    592           24                   640
DVD rows   624           56                   672
BD rows    584           16                   640
ARC        580           12                   640
=========  ============  ===================  ==============

The longest spans come from dropouts, whose end the envelopes see last, and DVD8 is the
worst row. Each limit is the smallest multiple of 32 bits at least 48 bits above the
longest span of its rows, so a defect that the envelopes see a little later than any we
ran still does not expire. HOLD expires when a held word would bring ``hold_bits`` to the
limit, so a span of 624 bits passes a limit of 672 with 12 words to spare. A coasting
loop does not follow the rate modulation of the lock target. At 0.5 % with a period of
50,000 bits the rate changes by up to 6.3e-7 per bit, so after H held bits the phase is
off by up to about 3.1e-7 H^2 bits, which is 0.13 bit at 640 and 0.14 bit at 672.

Note that a defect starting inside the post-guard of the previous one keeps ``hold_req_i``
high between the two (see :doc:`defect`), so the loop sees one hold and ``hold_bits``
counts both defects and the gap. For example, two 500-bit dropouts 40 bits apart on DVD8
hold the loop for bits 9,984 to 11,103 of its decision words, which is 1,120 bits. With
the limit of 672 the hold expires on word 10,652, the loop leaves HOLD_EXPIRED on word
11,104 and reaches TRACK one lock window later, on word 11,360. Valid bits then resume
3,770 bits after the second dropout on the model's stream of
``make test-top_defect_back_expire_DVD8`` (seed 71), and 2,630 to 4,020 bits over seeds 60
to 79 of the same stream on the model (``gen_case.py`` and ``measure.py``), where seed 79
misses the 4,000 bits that the test allows. The return
from HOLD_EXPIRED is an acquisition word, so the framer loses frame lock (:doc:`framer`,
Through a defect) and the bits stay erased until a new framing is confirmed by a sync
found at the flywheel position.
The expiry is intended. Restarting the count on a
new defect would let a train of defects hold the loop without bound, and after 1,120 held
bits the phase may be 0.39 bit off. A drive that
must coast through such pairs on a steady disc can raise the limit. With 1,200 the same
pair returns from HOLD straight to TRACK and valid bits resume 97 bits after the second
dropout (``make test-top_defect_back_DVD8``, seed 71).

==========================================  =======  ========  =======  ======
Field                                       CD rows  DVD rows  BD rows  ARC
==========================================  =======  ========  =======  ======
``kp_acq``, ``ki_acq``                      12, 5    12, 5     12, 5    12, 4
``kp_track``, ``ki_track``                  11, 3    11, 3     11, 3    11, 3
``run_min``, ``run_max``                    3, 11    3, 14     2, 9     2, 9
``fd1_shift``, ``fd1_window``               16, 4    16, 4     16, 4    15, 4
``fd2_range``, ``fd2_shift``                24, 0    60, 0     78, 0    78, 0
``frame_recip``                             57065    22550     17368    17368
``freq_lock_words``                         48       48        40       40
``phase_lock_level``, ``phase_lock_words``  28, 64   28, 64    28, 64   20, 64
``hold_limit``                              640      672       640      640
``loss_viol_limit``, ``loss_window``        12, 64   12, 64    16, 64   16, 64
``loss_phase_level``                        40       40        40       28
``acq_timeout``                             4096     4608      6144     6144
==========================================  =======  ========  =======  ======

``fd2_range`` is about 4 % of the frame, twice the offset of the lock target. Stage 1 is
deliberately strong (0.4 % per unit of evidence, 0.2 % on ARC) because at a 2 % offset
only a small part of the slips shows up as a violation or a detected slip.

Note that at ARC, the densest row, the phase detector curve is close to a sine. A slip
then moves the error smoothly through zero rather than in one jump, and the slip test
(a change of more than twice ``loss_phase_level`` between two transitions of one
direction) only fires when the level sits well below the peak. With a level of 32,
almost three quarters of the 44-LSB peak, noise makes about as many slips in the wrong
direction as the offset makes in the right one, and stage 1 is left with little more than the runs of one that
appear whenever the phase is off. At 28 the detected slips follow the offset. Raw runs of one are rare once the
loop is locked (about one in 10,000 words at ARC).

ARC also acquires with a weaker integral gain, ``ki_acq`` 4 against 5 on the other rows.
At 3.75 bits per clock the loop delay of 3 words plus 10 clocks is about 50 bits there,
the longest of any row, and with ``ki_acq`` 5 the acquisition loop is underdamped. In
PHASE_ACQ its phase then swings through 30 to 50 LSBs over a few hundred bits, so a lock
window finds about half of its transitions above the level of 20 and fails, and after
four such windows the loop goes back to FREQ_ACQ. A window that does pass while the
swing crosses zero can hand TRACK an integrator about 0.13 % off. The track gains take
about 100 words to pull that in, while the phase sits past ``loss_phase_level``, so the
first loss window fails. On the 0.5-code streams of ``make targets-lock-seeds-archive``
from +2 %, 100 PHASE_ACQ stays fell back to FREQ_ACQ with ``ki_acq`` 5 and 3 streams lost
their first TRACK, against 23 and 1 with 4. At 26 dB ``ki_acq`` 5 left 7 of its 200
streams from +2 % and 1 from -2 % locking after 4,000 bits (worst 6,032 and 4,517), and
with 4 none does (`Measured lock`_). The proportional gain is no way out. On streams of
the same kind the loop is unstable at ``kp_acq`` 13 and most of them never lock, and at
11 more of them lock late than at 12.

For the same reason ARC takes half the stage-1 step of the other rows, ``fd1_shift``
15 (0.2 % per unit of evidence). Stage 1 moves I in whole steps and ends FREQ_ACQ once
``freq_lock_words`` words pass without evidence, and a loop 0.4 % off slips only about
once every 60 words at ARC, so with the full step it can end one step away from the rate.
The acquisition loop does not pull 0.4 % in at this delay. With ``fd1_shift`` 16, on
``top_lock_noise_ARC_263`` (0.4 code from +2 %) stage 1 ends 0.39 % and then 0.38 % fast,
both PHASE_ACQ stays fail all four windows, and the two syncs of the first 4,000 bits are
decided 4 and 6 transitions off the pattern against a tolerance of 1, so stage 2 never
measures a frame and the stream locks at 5,230 bits. With the half step stage 1 ends
0.16 % fast at bit 1,376, one lock window passes and the stream locks at 1,894 bits on
the RTL. The price is a slower stage 1. The median archive lock rises by about 150 to 330 bits, and
at 26 dB stage 1 can wander between steps for longer than its budget below (seed 75
from +2 % ends FREQ_ACQ at bit 3,384 and locks at 3,894, against 847 with the full step). A stage-2 result can also be
off at this delay, because it averages I over a frame in which the loop was still
slipping. That is why a step restarts the lock window (`Lock state machine`_).

The lock window of 64 words (256 bits) holds about 55 transitions on DVD. On the model's
channel at 16 dB a locked DVD loop has about 46 % poor transitions, and a loop slipping
at 2.2 % off frequency about 60 % at 16 dB and 26 dB alike, with a net of three or more
slips per window at 26 dB. A shorter window lets a slipping loop pass by chance, and a
longer one costs lock time.

The lock budget per stage, in channel bits, is below. Stage 2 runs alongside stage 1 and
needs two found syncs, so its column is the time of its earliest correction and is not
added to the others. Phase acquisition takes at least one lock window (256 bits
with 64 words), and its budget leaves room for a first window spoiled by the settling
phase and one more.

======  =======  ==================  =================  ======  =====
Format  Stage 1  Stage 2 (parallel)  Phase acquisition  Margin  Total
======  =======  ==================  =================  ======  =====
CD      1500     1176                1000               1500    4000
DVD     1500     2976                1000               1500    4000
BD      1500     3864                1000               1500    4000
ARC     1500     3864                1000               1500    4000
======  =======  ==================  =================  ======  =====

Measured lock
~~~~~~~~~~~~~

The lock of the lock tests in CI, on the RTL against the model, is on :doc:`../model`
(Lock and defect streams), and the lock on ten seeds of every row and sign is on
:doc:`../accuracy` (Lock time on every seed). Both take the lock bit of ``measure.py``,
the bit from which the loop stays in TRACK with its decisions aligned to the transmitted
bits. The first unflagged bit follows one to three frames later, because the framer
confirms its framing at a sync found at the flywheel position and the lock-quality check
erases its settle windows.

The archive row is also measured on 200 streams (seeds 0 to 199) from each sign, 8,000
bits each, with the threshold detector, once at the 26 dB of the lock streams and once
with white ADC noise of 0.5 code and long runs at about +/-272 units
(``make targets-lock-seeds-archive``). A retry is a return from PHASE_ACQ to FREQ_ACQ
after four failed lock windows.

===========  ======  ===============  ======  ==========  =======  ==============
Noise        Offset  Worst lock       Median  Over 4,000  Retries  Losses of lock
===========  ======  ===============  ======  ==========  =======  ==============
26 dB        +2 %    3,894 (seed 75)  1,198   0           5        0
26 dB        -2 %    3,841 (seed 114) 1,306   0           7        0
0.5 code     +2 %    2,901 (seed 185) 1,198   0           1        0
0.5 code     -2 %    3,057 (seed 105) 1,196   0           7        0
===========  ======  ===============  ======  ==========  =======  ==============

Every stream locks within 4,000 bits. Three ``lock_noise`` streams at 0.4 code from +2 %
are kept in ``make test``, and each locks with no loss of lock on the RTL, matching the
model beat for beat: ``top_lock_noise_ARC_97`` at 861 bits, ``top_lock_noise_ARC_154`` at
1,562 and ``top_lock_noise_ARC_263`` at 1,894.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Check
     - Kind
     - What it shows
   * - ``lock_fsm``
     - SymbiYosys, unbounded (abc pdr)
     - on ``sw_tl_lock_fsm`` with a constant ``hold_limit`` of at most 16: HOLD is left
       within the bound above and on the first word without a request, every word with
       a request leaves the machine in HOLD or HOLD_EXPIRED, and HOLD goes to TRACK only
       when it was entered from TRACK. ``hold_req_i`` is a free input, so the bound holds
       whatever drives it, the defect detector included. With a constant
       ``phase_lock_words`` of at most 15, PHASE_ACQ lasts at most
       ``PHASE_ACQ_TRIES * max(1, phase_lock_words)`` processed words after its entry or
       the last word that applied a stage-2 result, it reaches TRACK only after a whole
       lock window without such a word, and
       ``lock_lost_o`` pulses only on a word that finds the loop tracking. HOLD and HOLD_EXPIRED return
       to the state the hold came from (PHASE_ACQ from HOLD_EXPIRED only when that was
       TRACK, FREQ_ACQ after a restart request or a committed verdict), and such a return
       sets ``lost`` only with a committed verdict. With a constant ``acq_timeout`` of at
       most 40, FREQ_ACQ and PHASE_ACQ give a no-progress verdict at most
       ``max(1, ceil(acq_timeout / 4))`` counted words after the first accepted stage-2
       distance, TRACK or restart, and at most twice that after TRACK or a restart,
       whatever the restart requests and distances do. Only TRACK words that are not held
       enter the loss windows. The committed verdicts are
       free inputs, with a loss only while tracking and a no-progress verdict only outside
       it, as the queue guarantees.
   * - ``verdict_queue``
     - SymbiYosys, bounded at 12 clocks (smtbmc)
     - on ``sw_tl_verdict_queue`` cut down to 3 words plus 2 clocks, with free words,
       counts, verdicts, defect marks, flushes and takes, and constant loss windows and
       violation limits up to 3, against a reference that sums each window over the
       unmarked counted words as they enter and a line of plain registers: a loss verdict
       is committed exactly when the word closing a failing window leaves the line, and
       never otherwise; a no-progress verdict is committed exactly when its own word is
       unmarked; the word leaving meets the mark of its own index.
   * - ``hold_exit``
     - SymbiYosys, unbounded (abc pdr)
     - ``sw_defect`` drives ``hold_req_i`` of the whole ``sw_timing_loop`` as at the top,
       and the decision words follow the bit words by 3 words plus 4 clocks. Samples,
       mode entries, loads, soft resets, decision contents and framer events are free,
       with post-guards up to 63, and so are the restart requests. HOLD and
       HOLD_EXPIRED are left within the combined bound above.
   * - ``timing_loop_hold``, ``_hold_limit``, ``_acq_hold``
     - Verilator, file driven
     - HOLD entry and exit from each state, the hold limit and HOLD_EXPIRED, relock, and
       case 1 (a hold in FREQ_ACQ or PHASE_ACQ returns there)
   * - ``timing_loop_loss``
     - Verilator, file driven
     - loss of lock by violations, by large phase errors and by a frame loss, a frame
       loss ignored in PHASE_ACQ and in the first 16 TRACK words, and relock
   * - ``timing_loop_loss_defect``
     - Verilator, file driven
     - violations on words that a dropout's pre-guard marks, followed by a hold, are left
       out of the loss window and the loop coasts back to TRACK; the same violations with
       no mark lose lock 19 clocks after the word that closes the window (one word per
       clock); a clean window's verdict committed in a hold that starts after it returns
       the hold to FREQ_ACQ. The generator checks these outcomes and the latency.
   * - ``timing_loop_acq_defect``
     - Verilator, file driven
     - the timer expires on words with defect marks, whose verdicts are dropped, and the
       first clean expiring word restarts acquisition 19 clocks later
   * - ``timing_loop_lock``
     - Verilator, file driven
     - lock windows that fail and pass exactly at the balance and slip limits, a window
       at a balance of -6 that the margin fails and one at -8 that locks, and a phase
       balance that loses lock by one big error
   * - ``timing_loop_lock_fd2``
     - Verilator, file driven
     - a stage-2 result applied on the sixth word of a lock window that would pass, which
       locks eight words later, and one applied in the fourth window, whose restarted
       window fails and returns the loop to FREQ_ACQ
   * - ``timing_loop_retry``
     - Verilator, file driven
     - four failed lock windows back to FREQ_ACQ with I kept and no ``lock_lost_o``, three
       failed windows and a fourth that locks, a count cleared by HOLD and by a return
       through the violation limit, and a stage-2 result launched in PHASE_ACQ and applied
       in FREQ_ACQ after the return
   * - ``timing_loop_slip``
     - Verilator, file driven
     - phase errors exactly at the slip level (no slip) and one LSB past it, both ways, a
       slow slip in each direction, and neighbouring transitions that alternate across the
       level (no slip)
   * - ``timing_loop_fd2``
     - Verilator, file driven
     - stage-2 corrections with ``fd2_shift`` of 0 and 2, a discarded distance, and a
       correction in FREQ_ACQ that moves the loop to PHASE_ACQ
   * - ``timing_loop_switch``
     - Verilator, file driven
     - ``switch_now`` with and without a word in its clock, tagged words, soft reset
   * - ``timing_loop_phase``
     - Verilator, file driven
     - the phase error given to the quality monitor: one transition into each lane, the
       largest errors of both signs, two and four transitions (none given), held words,
       the word leaving HOLD, a tagged word, PR(a,b,a) across a word boundary, a soft
       reset with two words in flight, words in the clocks of ``load_active`` and
       ``switch_now``
   * - ``timing_loop_acq_restart``
     - Verilator, file driven
     - a FREQ_ACQ without progress restarted twice by the verdicts of a 64-bit timer, the
       second time across a hold that pauses it, and ``restart_i`` in TRACK, in an idle clock, on a
       held word, on the word leaving HOLD and before a command switch that drops it
   * - ``timing_loop_acq_slow``
     - Verilator, file driven
     - an acquisition in which stage 2 accepts a distance every 40 words while the lock
       windows fail, restarted by a 50-word timer that only the first distance restarts
   * - ``timing_loop_acq_expired``
     - Verilator, file driven
     - holds that expire in FREQ_ACQ, PHASE_ACQ and TRACK and return to FREQ_ACQ,
       PHASE_ACQ and PHASE_ACQ
   * - ``timing_loop_offset``
     - Verilator, file driven
     - raw decisions whose spaces are one bit short, as under a slicing offset: offset
       flags in the residual and TRACK kept, then short marks and spaces together that lose
       lock, and held words that clear the unpaired counts
   * - ``timing_loop_random``
     - Verilator, file driven
     - 20,000 clocks of random words, gaps, holds, events, restart requests, switches and
       resets, with a 96-bit timer in the pending entry and defect marks on held words and
       on 3 % of the others (63 losses of lock, 45 restarts by the timer)
   * - ``syn/synth.sh sw_timing_loop``
     - Yosys and OpenROAD, slow corner, no placement
     - 18,198 cells after the flow's floorplan step, ``repair_design`` and
       ``repair_timing``, and +1.952 ns of setup slack on the clock paths at 12.5 ns, worst
       path from ``decision_i`` at its 4.0 ns share through the run-length tests into the
       unpaired space count
   * - ``syn/pnr.sh sw_timing_loop``
     - OpenROAD flow, slow and fast corners
     - routed on commit 01032b4 with 0 DRC errors, +0.839 ns setup and +0.048 ns hold slack, worst of both corners, 18,212 cells

Expected outputs come from the project model through
``dv/units/timing_loop/gen_vectors.py``, which also carries its own implementation of this
page and stops when the two disagree. Every test compares every output in every clock,
``phase_err_o.valid`` included, the error value while it is valid, ``acq_restart_o``, the
``lost`` and ``offset`` flags of every valid residual, and ``word_kind_valid_o`` and
``word_kind_o``, whose expected values come from the generator's own implementation alone
(the unit adapter does not read the project model's kind record). The generator checks that every leaving kind meets the mark of its word
(``KindWithItsWord_A`` checks the same in the RTL) and that a word with a freeze request
leaves as HOLD or HOLD_EXPIRED unless ``switch_now`` restarts the loop in its clock. It also
checks that the three ``acq_`` cases and the ``lock``, ``lock_fd2``, ``retry`` and
``loss_defect`` cases show what the table says before it writes their vectors, that the
``offset`` case raises offset flags in TRACK before its first loss of lock, and that every
directed step meant to reach TRACK does reach it. The stimulus gives every decision word
its defect mark 5 clocks after decision word k + 12, as at the top level.
The properties of the proof are also written as concurrent assertions in
``sw_tl_lock_fsm`` (``HoldBound_A``, ``HoldExitNow_A``, ``RequestMeansHold_A``,
``HoldToTrackOnlyFromTrack_A``, ``PhaseAcqBound_A``, ``FullWindowBeforeTrack_A``,
``RetryIsNoLoss_A``, ``HoldReturnsToOrigin_A``, ``HoldReturnNotLost_A``,
``AcqTimerBound_A``, ``LossOnlyWhenTracking_A``, ``CountedInTrack_A``) and run in
every unit test, each bound only while its limit is unchanged. ``FailCountRange_A`` keeps
``fail_count`` below ``PHASE_ACQ_TRIES``. Two more assertions check the rest of the HOLD rules in
every unit test: ``HoldEntryRestoresCopy_A`` and ``NoKickWhenHeld_A`` in
``sw_tl_filter`` (the word entering HOLD loads the HOLD copy, a held word gives no kick)
and ``MonitorsClearOnHold_A`` in ``sw_tl_lock_fsm`` (every monitor counter is 0 after a
held word and after a state change).
``ReacquireFromNominal_A`` in ``sw_tl_filter`` checks that a restart leaves I, the kick
and ``primed`` at 0.

The combined bound of ``hold_exit`` is checked as ``HoldExitAfterDefect_A`` in every
top-level test, on the real decision path and at any post-guard. It is bound into
``sw_prml_top`` from ``dv/tb/sw_hold_exit_check.sv``.
