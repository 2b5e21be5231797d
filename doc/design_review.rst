Design review
=============

The plan was reviewed before any design work, from the requirements and the plan alone.
Each case was worked step by step through the plan, and only faults that could be shown
with a failing case were kept. Later changes to the architecture were reviewed the same
way: the NCO redesign as a time accumulator (NCO-1 to NCO-5), the crossing term of
the baseline loop (BASE-1 and BASE-2) and the lock-quality check with its operating point
and safe settings (LQ-1 to LQ-5), and timing at the operating point (OP-1 to OP-5). The
table gives each failing case, its severity, the fix that went into the specification, or
the reason why there is none yet, and the test or run that covers it. A test runs with
``make test-<name>`` and a proof under ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 8 30 8 30 24

   * - Case
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - DR-01
     - The phase detector used the mid-point it had just decided on, so the error was
       minus its own magnitude at every transition and the integrator ran to the clamp.
     - high
     - The phase convention follows the target. PR(a,b,b,a) decides on mid-points and
       takes the sample between two differing decisions as the error, PR(a,b,a) decides on
       samples and takes the mid-point (:doc:`units/detect`, Slicing).
     - ``detect_rules``, ``timing_loop_random``, ``top_lock_*_ci`` at both targets
   * - DR-02
     - RLL rule A flipped every pair that disagreed with both neighbours, which deleted
       legal 2T runs of d = 1 codes and fought rule B on d = 2 runs of two.
     - high
     - Rule A flips two equal decisions only when the zero-crossing value between them
       opposes both. The rules run in a fixed order and no bit flips twice
       (:doc:`units/detect`, RLL correction).
     - ``detect_rule_a``, ``detect_rules``, proof ``detect_runs``, ``top_bd*``,
       ``top_arc_noisy``
   * - DR-03
     - Stage 2 of the frequency detector waited for sync distances in search mode, but the
       first match started framing, so no second distance came. In series the stages
       overran the 4,000-bit budget.
     - high
     - The framer stays in acquisition and reports every match and distance until TRACK.
       Stage 2 runs from the start as a supervisor and discards distances outside its
       capture range (:doc:`units/framer`, :doc:`units/timing_loop`).
     - ``timing_loop_fd2``, ``framer_acq``, ``top_lock_*_ci``
   * - DR-04
     - Stage 1 counted corrected bits, which hide the short runs of a slow NCO, and
       counted the sync's own long runs as violations, so it stepped the wrong way.
     - high
     - Stage 1 reads the raw slicer bits, uses per-mode run limits outside the sync's
       runs and adds the direction of detected phase slips.
     - ``timing_loop_random``, ``top_lock_*_ci`` from both signs of offset
   * - DR-05
     - mu computed with a reciprocal that lags a rising step reached 1 or more, so a
       sample was interpolated a whole sample early.
     - medium
     - The NCO is a time accumulator, and mu is the fraction of the instant's own time, so
       it is below 1 by construction and needs no reciprocal (:doc:`units/interp`).
     - proof ``nco``, ``interp_rates``, ``top_arc_noisy``
   * - DR-06
     - Latencies counted in clocks drift with the rate, so at CD 1x the timing loop and a
       clock-counted delay line misaligned the detector select by about 55 bits.
     - medium
     - Stages after the compactor advance on valid words and every latency is words plus
       clocks. The threshold delay line is word-gated.
     - proof ``detect_delay``, ``detect_bubbles``, ``top_cd8_clean``, ``top_dvd1_noisy``,
       ``top_bubbles``
   * - DR-07
     - A frame-boundary switch between rates changed the step on a word boundary, up to
       three samples from bit B, and a change of D moved the sample stream.
     - high
     - The gap from bit B-1 to bit B is T_old x (1 - phi_old) + T_new x phi_new and every
       later gap is T_new (review NCO-2 below). D changes only by command switch, and
       arming a frame-boundary switch across D answers PSLVERR.
     - ``interp_switch``, ``top_switch_frame``, ``top_reg_switch_rules``
   * - DR-08
     - A soft reset under backpressure dropped ``tvalid`` with a beat presented and lost
       part of a frame without a flag.
     - high
     - The output FIFO and the AXI port are outside the soft reset and drain. The first
       word after the soft reset carries the discontinuity flag.
     - ``out_fifo_directed``, proof ``out_fifo``, ``top_soft_reset``
   * - DR-09
     - A soft reset with a switch tag in flight left the switch pending for ever and the
       working copies split between two modes.
     - high
     - A soft reset cancels the switch and reports it. On release every working copy loads
       from the active entry.
     - proof ``cfg_shadow``, ``regs_directed``, ``top_switch_soft_reset``
   * - DR-10
     - A dropout sent the loop back to acquisition through its own violation monitor, and
       an expired hold either re-entered TRACK a bit off or ran stage 1 on noise.
     - high
     - A hold request always means HOLD with the integrator restored from an earlier copy.
       The loss monitors skip held words, and an expired hold goes through HOLD_EXPIRED to
       phase acquisition.
     - proofs ``lock_fsm``, ``defect_freeze`` and ``hold_exit``, ``timing_loop_hold``,
       ``timing_loop_hold_limit``, ``framer_hold``, ``top_dropout_BD2``,
       ``top_dropout_DVD8``, ``top_bright_BD4``, ``top_defect_sync_DVD8``,
       ``top_defect_long_BD2``
   * - DR-11
     - A model stepped every clock would take 15 to 60 minutes for the one-million-bit
       rows, against CI's ten.
     - high
     - The model vectorizes the front end and steps the bit domain per valid word. CI runs
       the reduced rows of the test plan and ``make targets`` runs every row.
     - ``top_lock_*_ci`` in CI, ``make targets``
   * - DR-12
     - A whole-word switch processed up to three bits of the old frame with the new d and
       levels.
     - low
     - The RLL corrector, the Viterbi level table, the detector select, the framer and the
       packer switch exactly at bit B. The other units switch for the tagged word, as
       their pages state.
     - ``detect_switch``, ``viterbi_switch``, ``framer_switch``, ``top_switch_frame``,
       ``top_switch_target``, ``top_vit_switch_target``, ``top_vit_switch_round_trip``
   * - DR-13
     - The interrupt was forced low during a soft reset while sticky status stayed set.
     - low
     - The soft reset leaves the registers, status and ``irq_o`` alone.
     - ``regs_directed``, ``top_reg_irq_w1c``
   * - Second review 1
     - A short defect during frequency acquisition returned the loop to TRACK, which ended
       the erasures while the frequency was still 2 % off.
     - high
     - HOLD stores the state it was entered from and returns to TRACK only from TRACK.
     - proof ``lock_fsm``, ``timing_loop_acq_hold``
   * - Second review 2
     - Sync matching and the output used NRZ levels, while disc syncs are defined by
       transitions and appear in both polarities.
     - high
     - The framer converts decided levels to transitions before sync matching. Sync
       patterns and AXI data are transitions, and a transition is erased when either of
       its levels is.
     - ``framer_polarity``, every bit-exact stream test
   * - Second review 3
     - A frame-boundary switch between PR targets left the sampling phase half a bit off,
       the detector's unstable point.
     - medium
     - The switch gap carries the target's sampling position, half a period forward one
       way and back the other (review NCO-2 and NCO-3 below, :doc:`units/interp`).
     - ``interp_switch``, ``top_switch_target``
   * - Second review 4
     - A switch armed late in a frame got a boundary that the compactor had already
       passed, so the mode changed mid-frame.
     - high
     - The framer adds whole frame lengths to its prediction until B lies at least
       ``SWITCH_LEAD_BITS`` beyond the NCO's index.
     - ``framer_latearm``, ``framer_highindex``, ``framer_rearm``, ``top_switch_frame``
   * - Second review 5
     - A rate change at a frame boundary kept an absolute integrator that no longer fit
       the new step, so the loop slipped.
     - medium
     - The integrator is a relative frequency that multiplies the nominal step, so it
       needs no rescaling.
     - ``top_switch_frame``
   * - Second review 6
     - Stage 2 corrected a frequency error that stage 1 and the phase loop had already
       removed and broke lock.
     - high
     - Stage 2 derives its target from the average integrator over the measured interval,
       corrects only the difference, and is off in TRACK.
     - ``timing_loop_fd2``, ``top_lock_*_ci``
   * - NCO-1
     - A negative kick just after a word's advance (t = 0.02 samples, kick -0.03 at
       T = 1.067) puts the next instant in the previous word. An unsigned t wraps to about
       32 samples and loses about 26 bits without a flag. At CD 1x a 0.1-bit correction
       is -0.93 samples, so one word in ten would be hit.
     - high
     - t is signed, and each lane reaches one word of history. A negative kick is limited
       to ``NCO_GAP_MIN`` behind the previous instant and t to ``NCO_TIME_MIN``
       (:doc:`units/interp`, Kick).
     - ``interp_kick``, ``top_kick_behind_ARC``, ``top_kick_behind_CD1``
   * - NCO-2
     - Placing bit B one old period after B-1 is wrong for PR(a,b,a), whose samples sit
       at cell centres. From CD 2x to DVD 1x at D = 8 (T from 4.63 to 1.53) every new bit
       comes 1.55 samples late, a whole bit, so a bit is lost and stage 2 of the
       frequency detector sees a short frame.
     - high
     - Each target has a sampling position phi in the cell, and the gap from B-1 to B is
       T_old x (1 - phi_old) + T_new x phi_new in the RTL and the model. The channel
       generator changes the rate at the cell edge, as a disc does.
     - ``interp_switch``, ``top_switch_ratio`` (CD 2x to DVD 1x, lost and repeated bits
       counted against the transmitted stream)
   * - NCO-3
     - A target change and back must return the phase, so one way is an advance by half
       a period, 0.53 samples at T = 1.067. A word can then hold five instants, two of
       them in one sample interval, which lanes tied to samples cannot produce.
     - high
     - Lanes are bit slots, at most four instants are taken per word and a fifth is
       carried into the next word as a negative t.
     - ``interp_switch``, ``top_switch_round_trip``
   * - NCO-4
     - A switch armed within about 70 bits of the next frame start gets a B that the NCO
       and front end have already passed, and an equality compare then fires 65,536 bits
       later, mid-frame.
     - high
     - The framer offers the first frame start at least ``SWITCH_LEAD_BITS`` ahead of the
       NCO, otherwise the next, and the index is compared in a modulo window.
     - ``framer_latearm``, ``top_switch_late_arm``
   * - NCO-5
     - A soft reset after the front end passed B but before the tag left the framer
       reloads the old entry on media that is already in the new format (26 % off
       frequency from DVD 2x to BD 1x), and the loop cycles in acquisition.
     - medium
     - Once the front end has passed B the new entry is the active one, and a later soft
       reset completes the switch and reports it completed (:doc:`interface`, Requests
       that meet).
     - ``regs_directed``, ``top_switch_reset_after``, ``top_switch_reset_before``,
       ``top_switch_soft_reset``
   * - BASE-1
     - A DC step of 40 sample units lies inside the eye, flips no decision and leaves the
       running digital sum where it was, so a baseline loop driven by the digital sum alone
       never takes it. The timing loop loses lock within 330 to 1,250 bits, and over
       200,000 bits ARC relocks with the slicer off and sends 275 wrong bits unflagged.
     - high
     - The loop adds the sum of the zero-crossing values of each word's transitions,
       scaled by ``CROSS_SHIFT`` (:doc:`units/asym`, Baseline loop). The archive row's
       20,000-bit DC step is a known failure. With the lock-quality check the model erases
       every bit of that stream, so no wrong bit leaves unflagged, but there is no lock.
     - ``asym_cross_step``, ``asym_cross_aba``, proof ``asym_baseline``,
       ``top_asym_*_cross``, ``top_asym_dc_step_bypass_ARC_cross_long``,
       ``top_asym_dc_step_bypass_DVD8_cross_long``
   * - BASE-2
     - Before the timing loop locks, the samples beside a decided transition are not at the
       crossing, so the crossing term moves the baseline on timing error and delays
       acquisition (11 of 80 model mark streams locked late at c = 7, one never).
     - medium
     - The crossing term steps only while the timing loop is in TRACK. The digital-sum term
       runs in every state.
     - ``asym_cross_track``, proof ``asym_baseline``, ``top_asym_*_cross``
   * - LQ-1
     - Framing judged at the next sync comes a frame too late. On BD a false first match
       frames 1,932 bits, and by the time the missing sync shows it, 411 of the frame's
       483 words have left the 72-word delay line without a flag. Asking for a found sync
       in every frame instead erases up to 1,900 good bits after a dropout over one sync,
       against the 300-bit recovery target.
     - high
     - After framing starts, bits are erased until a sync is found at the flywheel
       position (d = 0), so a false first match never leaves as data. Inserted syncs keep
       framing as before. A frame closed by a missed or off-position sync outside a defect
       carries ``frame_error`` on its last word, which the framer holds until the window
       closes (:doc:`units/framer`, Confirmation, Frame errors and Erasures at the back).
     - ``framer_falsematch``, ``framer_confirm``, ``framer_window255``, proofs
       ``framer_confirm`` and ``framer_mark``, ``top_false_match_BD4``,
       ``top_false_match_ARC``, and ``top_dropout_sync_CD24``, ``_DVD8``, ``_BD4`` and
       ``_ARC``, which resume within 300 bits of a 500-bit dropout over a sync.
   * - LQ-2
     - Feeding sync evidence into a rule of N failed windows in a row, then loss of lock,
       loops through the framer. On DVD or BD the first confirming sync needs 372 to 483
       words, four 64-word windows fail first, the loop returns to FREQ_ACQ and no good
       bit is ever delivered.
     - high
     - Loss of lock comes only from timing evidence (phase-error mean, violation rate,
       consecutive sync misses). The check's windows are separate, not sliding, and its
       verdicts only erase (:doc:`units/lqc`, Windows and Judgement).
     - proofs ``lqc_window`` and ``lqc_judge``, ``lqc_loss``, ``lqc_settle``, and at the
       top level ``top_lock_slow_DVD8_ci``, ``top_lock_slow_BD1_ci`` and the BD and DVD
       stream tests, which deliver unerased bits after the first confirming sync.
   * - LQ-3
     - A count of wrong decisions misses a loop that is off but makes few errors. After
       the archive DC step the baseline is 20 units off at good SNR, the errors stay below
       any limit that is quiet at the operating point, and both detectors err the same
       way, so their disagreements do not rise either.
     - high
     - The check tests the loop residuals per window: mean and mean square of the detector
       error against its reference level, mean signed phase error and the raw violation
       count. A 20-unit offset reads about 20 against a window spread near one unit. After
       a relock, bits stay erased until ``SETTLE_WINDOWS`` judged windows pass
       (:doc:`units/lqc`, Judgement and Settle count).
     - ``lqc_mean``, ``lqc_msq``, ``lqc_phase``, ``lqc_viol``, ``lqc_settle``,
       ``lqc_random``, proof ``lqc_judge``. At the top level the archive DC step at the
       recommended shifts (``top_asym_dc_step_bypass_ARC_cross``) leaves no unflagged bit
       and returns to TRACK 1,616 bits after the step. The same step written at ``BASELINE_SHIFT`` 2 and
       ``CROSS_SHIFT`` 0, which the registers store as 8 and 6
       (``top_asym_dc_step_bypass_ARC``), keeps lock and leaves no unflagged bit, but its
       baseline ends 4.5 units off against 4 (known failures).
   * - LQ-4
     - Clamping each field alone cannot keep settings safe where fields interact. A sync
       tolerance of 3 is safe with 32 care bits (a chance match of about 1.3e-6 per
       position) but not with 12 (about 0.07), and the check's own limits depend on its
       window.
     - medium
     - The specification states joint safe regions. A field unsafe on its own is clamped
       at write. An entry outside a joint region is refused at arming with ``PSLVERR`` and
       ``IRQ_STATUS.CFG_REFUSED`` (:doc:`interface`, Clamps, Joint rules and Safe
       regions).
     - ``regs_directed``, ``top_reg_reset``, ``top_reg_first_access``,
       ``top_reg_switch_rules``, proof ``regs_safe``, and the register model in
       ``dv/model/tests/test_regs.py`` (``make model``)
   * - LQ-5
     - Answering every failed check with FREQ_ACQ restarts the timing loop, which was not
       at fault, and leaves the baseline, taps and levels where they were. The relock
       comes back with the baseline still off and the channel cycles with every bit
       erased.
     - high
     - A mean-square failure reloads the taps and the levels from the mode entry and
       leaves timing in TRACK. A mean failure erases only, because a baseline restarted
       from the envelope mid-point kept failing where the offset was real and broke lock
       on the model. Any loss of lock re-initializes every adaptive loop, the baseline
       from the envelope mid-point at acquisition gain (:doc:`units/lqc`,
       Re-initialization). The timing loop flags the word with which it loses lock
       (``lost`` in its residual), so a return from HOLD to acquisition is not a loss.
     - ``lqc_mean``, ``lqc_msq``, ``lqc_loss``, proof ``lqc_judge``, ``adeq_reinit``,
       ``viterbi_reinit``, ``asym_reinit``, ``top_defect_acquire_BD2``, and every
       top-level stream test
   * - OP-1
     - A fallback to threshold decisions while the Viterbi levels settle slips at the
       operating point. DVD8 at 11 dB in TRACK, then a frame-boundary switch or a level
       re-init: the detector falls back, the loop slips and the framer fills or drops
       bits.
     - high
     - Not in the design. The phase detector takes threshold decisions in every state, so
       the loop does not hold lock at the operating point at all. A tentative-decision
       source without a fallback does not fix that. Taken from the survivor of the best
       state 12 steps deep (11, 284 and 98 errors in about 79,400 bits on DVD8, BD4 and
       ARC, against 11, 284 and 97 at full depth) with the gains re-derived for the longer
       loop (6 words plus 14 clocks), it locks ``top_vit_lock_ARC`` at 2,992 bits on the
       model but not the operating-point streams. 69 % of the phase errors on DVD8 at 11 dB
       lie above the lock test's level with the loop in phase, and stage 1 of the
       frequency detector runs to the NCO clamp on noise. Such a source also hides a
       whole-bit slip from every loop residual until the framer's next sync, so it is left
       out (README, Known issues).
     - ``top_op_lock_DVD8``, ``top_op_lock_BD4``, ``top_op_lock_ARC``, known failures
   * - OP-2
     - A re-init that fires again on every failing window never converges. Marks 10 %
       long on DVD8 after a load: the residual starts out of range, each window reloads
       levels and taps, and the stream stays erased though its bits are right.
     - high
     - After any load, switch, re-init or restart the check erases for
       ``LQC_SETTLE_WORDS`` (512) judged words without escalating. The first failure after
       that re-initializes the taps and levels on a mean-square failure, the next one
       restarts acquisition once, and only a passing window re-arms it
       (:doc:`units/lqc`, Settle time and escalation).
     - ``lqc_escalate``, ``lqc_settle``, proof ``lqc_judge`` (no re-init or restart inside
       the settle time, at most one restart until re-armed), ``top_asym_pos_bypass_DVD8_cross``,
       ``top_asym_pos_bypass_ARC_cross``
   * - OP-3
     - The loss tests beat the defect flag. BD4 at 10.3 dB in TRACK, a 500-bit dropout:
       raw violations pass their noise rate within one window before the envelope flag
       rises, the window declares a loss and the loop reacquires instead of coasting.
     - high
     - The TRACK loss windows of the timing loop and its no-progress verdicts wait in a
       word-gated queue of 12 words plus 4 clocks until the defect detector delivers the
       defect marks of the same word, 15 words after the word and so 5 words past the
       largest detection latency of 39 bits. A loss window is summed there over the words
       that no defect or guard marks, so it skips a defect and stretches across it and a
       dense train of short defects does not blind it. A no-progress verdict is dropped
       when its own word is marked (:doc:`units/timing_loop`, Verdicts and the defect
       detector). The lock-quality check skips every window that a defect mark
       touches, and its marks are final at the framer input, so its verdicts need no wait
       of their own (:doc:`units/lqc`, Judgement). At good SNR the freeze reaches the
       timing loop 3 decision words before the dropout's own decisions, so the race needs
       noise near the operating point, where the loop does not lock yet (OP-1).
     - ``timing_loop_loss_defect``, ``timing_loop_acq_defect``, ``lqc_defect_guard``,
       ``top_train_DVD4``, proofs ``verdict_queue``, ``lock_fsm``, ``lqc_judge``,
       ``lqc_window``;
       ``top_op_dropout_DVD8``, ``top_op_dropout_BD4``, ``top_op_dropout_ARC`` remain
       known failures because the loop does not lock at the operating point
   * - OP-4
     - A DC step is still a loss of lock. DVD8 at 11 dB in TRACK, a 40-unit step: spaces
       fall below the minimum run in the raw slicer bits, the violation rate counts as
       timing evidence, and in FREQ_ACQ stage 1 reads the imbalance as a clock error.
     - high
     - The detector pairs the violations of marks with those of spaces. Only pairs feed
       stage 1, the quiet test and the loss test, and an unpaired opposite excess of 8 sets
       an offset flag in the residual (:doc:`units/timing_loop`, Marks and spaces apart).
       On that flag the lock-quality check restarts the baseline alone, unless software
       has frozen it, and the bits across the restart are erased by its blind and settle
       rules. Every baseline restart loads the envelope mid-point averaged over about 64
       words, because a single mid-point swings by tens of units and a 16-word average
       still by about 17. On the archive stream at 30 dB the open eye leaves the run
       lengths almost untouched, so lock is still lost there through the phase-error test.
       The loss re-init restarts the baseline near the step, and TRACK returns 1,616 bits
       after the step. No bit leaves unflagged.
     - ``timing_loop_offset``, ``asym_reinit``, proof ``lqc_judge``,
       ``top_asym_dc_step_bypass_ARC_cross``, ``top_asym_dc_step_bypass_ARC_vit``,
       ``top_lqc_baseline20_thr``, ``top_lqc_baseline20_vit``, ``top_lqc_dc_step_thr``,
       ``top_lqc_dc_step_vit``
   * - OP-5
     - HOLD and the no-progress timer ignored acquisition. BD4 from +2 % with a 200-bit
       dropout in FREQ_ACQ left for TRACK with an unconverged integrator, and a timer
       shorter than the stage-2 wait for two syncs, or one that ran through HOLD,
       restarted an acquisition that was going right.
     - medium
     - HOLD returns to the state it came from, and HOLD_EXPIRED leads to PHASE_ACQ only
       from TRACK. The timer counts valid bits in FREQ_ACQ and PHASE_ACQ, pauses in HOLD,
       restarts at the first accepted stage-2 distance of an acquisition, so that one that
       keeps measuring frames and failing its lock windows still ends, and its length
       ``ACQ_TIMEOUT`` is clamped to 4,096 bits (:doc:`units/timing_loop`, No-progress
       timer).
     - proof ``lock_fsm``, ``timing_loop_acq_hold``, ``timing_loop_acq_expired``,
       ``timing_loop_acq_restart``, ``timing_loop_acq_slow``, ``regs_directed``,
       ``top_defect_acquire_BD2``

The review of the lock-quality check also found that five seeds per row catch a late lock
that occurs in one stream of twenty less than half the time, so the lock time is measured
on at least ten seeds per row and sign of offset, with the starting phase varied
(:doc:`test_plan`, Lock time).

Faults found in the built design
--------------------------------

A check of the built design against the requirements and the specification found the
faults below, each with a stream that sent wrong bits without a flag, stalled a relock or
read back a wrong register. The mends changed the framer's frame-error rule, the loss
windows of the timing loop and its lock test, so they touch the architecture, and they
were not reviewed again by a reviewer outside the work.

.. list-table::
   :header-rows: 1
   :widths: 8 30 8 30 24

   * - Case
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - CHK-1
     - BD4 locked and confirmed, a phase jump of +0.68 bit slips the loop by one bit, and a
       dropout then covers the frame's closing sync. The sync was inserted in a holding
       word with no frame error, and about 200 of the frame's unflagged bits were one bit
       off. A frame 8 bits long followed by a dropout over the next sync, or by a frame 8
       bits short, left a whole frame 8 bits off without ``frame_error``.
     - high
     - The framer keeps an aligned flag, set only by a sync accepted at d = 0 with no
       neighbour match and cleared by a framing start, a slip, a sync inserted in TRACK
       and an ambiguous sync. A frame leaves without ``frame_error`` only when it closes
       on such a sync while the flag was already set. A sync inserted during HOLD keeps
       the flag but flags the frame it closes, because that frame's bits before the defect
       were never judged (:doc:`units/framer`, Frame errors). The bits after the defect
       are in the next frame, so the recovery target holds.
     - ``framer_misalign``, proof ``framer_confirm``, ``top_frame_jump_dropout_BD4``,
       ``top_frame_long_dropout_BD4``, ``top_frame_long_short_BD4``
   * - CHK-2
     - DVD4 locked, a rate step of 0.3 to 1 % and then twelve 34-bit dropouts 384 bits
       apart. Every 64-word loss window touched a defect and its verdict was dropped, so
       the loss monitor went blind while the phase drifted, and a frame left 112 wrong
       bits unflagged.
     - high
     - The TRACK loss windows are summed in the verdict queue over the words that no
       defect or guard marks, so a window skips each defect and stretches across it
       (:doc:`units/timing_loop`, Verdicts and the defect detector). On the model one
       stream of twelve at each step of 0.3, 0.6 and 1 % still sends wrong bits unflagged
       (README, Known issues).
     - ``top_train_DVD4``, ``timing_loop_loss_defect``, proof ``verdict_queue``,
       ``make targets-train``
   * - CHK-3
     - BD2 locked with the Viterbi selected, one 9-bit dropout. The envelope followers
       cannot fall below ``DROPOUT_LEVEL`` within a few words, no defect was flagged and
       two transitions left wrong. Short bright defects passed the same way.
     - high
     - A word test runs beside the followers and judges every sample against a slow
       mid-point reference. Two quiet or three near samples in a row, a lifted sample, a
       jump onto or off lifted samples, or a lifted pair of words flag a word, unless a
       noise gate has shut (:doc:`units/defect`, Word test). The gate counts near misses
       outside defects, not the hits themselves, so a train of short defects never shuts
       it. It adds defect words only, and the latency bound that ``PRE_GUARD`` covers is
       unchanged. At the operating point the gate is shut for most of a stream, and short
       dropouts on CD8, BD1 and BD2 still leave wrong bits unflagged (:doc:`units/defect`,
       Short defects).
     - ``defect_short``, ``defect_word``, ``defect_word_train``, ``defect_word_gate``,
       proof ``defect_hyst``, ``top_defect_short_BD2``, ``top_dropout_short_BD2``,
       ``top_bright_short_BD4``, ``top_abrupt_train_12_DVD4_vit``, ``make targets-short``
       (its trains), ``make defect-sweep``
   * - CHK-4
     - CD24 locked, a frame 11 bits short and the next frame's first data run 11T. The
       sync's second 11T run and the data run form the pattern exactly at d = 0, and the
       slipped frame left as 588 unflagged bits without ``slip`` or ``frame_error``.
     - high
     - A sync at d = 0 is held until every start within its own length on both sides has
       been correlated. With a match beside it the sync is still taken, but it confirms
       nothing, flags its frame and clears the aligned flag (:doc:`units/framer`, Frame
       errors).
     - ``framer_ambiguous``, proof ``framer_confirm``, ``top_frame_short_run_CD24``,
       ``top_frame_long_run_CD24``
   * - CHK-5
     - The registers accepted ``MU_SHIFT`` 7 (the reset value), ``POST_GUARD`` 0 (the
       reset value), a track gain ``KP_TRACK`` of 17 and loss-test limits that let the
       phase wander in TRACK, each with frames of unflagged wrong bits.
     - high
     - ``MU_SHIFT`` is clamped to 8 or more, ``POST_GUARD`` to 64 or more, ``KP_TRACK`` to
       14 or less and the loss-test limit, window and phase level to 16, 64 and 40 or
       less, and the reset entry lies inside these ranges (:doc:`interface`, Safe
       settings).
     - ``regs_directed``, proof ``regs_safe``, ``top_tl_unsafe_CD1``
   * - CHK-6
     - ARC from +2 % at 0.4 code entered TRACK, lost it a few hundred bits later and did
       not relock, and the archive DC step returned to TRACK 7,617 bits after the step.
       The baseline restarted tens of units off on DC-free data, and every accepted
       stage-2 distance restarted the no-progress timer, so an acquisition that cycled
       between FREQ_ACQ and PHASE_ACQ never ended. Archive streams from +2 % at 0.5 code
       with long runs at about +/-272 units locked after 4,000 bits in 6 of 200 cases.
       Their lock windows failed back to FREQ_ACQ twice, and the TRACK reached after that
       was lost within about 400 bits.
     - high
     - The restart averages the envelope mid-point over 64 words, only the first accepted
       stage-2 distance of an acquisition restarts the timer, and a lock window must pass
       with a margin of 8 (:doc:`units/timing_loop`, Lock state machine and No-progress timer). The
       crossing term of the baseline stays gated by TRACK, because outside TRACK it moved
       the baseline the wrong way on the model. The archive row acquires with
       ``ki_acq`` 4, because at 5 its acquisition loop rings (:doc:`units/timing_loop`,
       Recommended settings). A stage-2 result applied in PHASE_ACQ restarts the lock
       window, whose evidence was gathered at the old frequency, so all 200 streams lock
       within 4,000 bits. The archive row also takes half the stage-1 step
       (``fd1_shift`` 15), because a stage-1 hand-over one whole step (0.4 %) off was not
       pulled in (``top_lock_noise_ARC_263``).
     - ``timing_loop_lock``, ``timing_loop_lock_fd2``, ``timing_loop_acq_slow``, proof
       ``lock_fsm``,
       ``top_lock_noise_ARC_97``, ``top_lock_noise_ARC_154``, ``top_lock_noise_ARC_263``,
       ``top_asym_dc_step_bypass_ARC_cross``, ``top_asym_dc_step_bypass_ARC_vit``,
       ``make targets-lock-seeds-archive``
   * - CHK-7
     - A tap-0 capture counted the ADC words of clocks with ``CTRL.DP_RESET`` 1, and
       ``MODE_STATUS.IN_FLIGHT`` fell when the interpolator took the request, long before
       ``ARMED``.
     - medium
     - The monitor's ADC valid is gated by the soft reset, and ``IN_FLIGHT`` is held in
       the registers from the request until ``ARMED`` falls.
     - ``top_qmon_tap0_soft_reset``, ``top_reg_in_flight``, ``regs_directed``
   * - CHK-8
     - Every unit port had 2.5 ns of input and output delay, so between two units the
       driver could use 9.75 ns while the receiver assumed arrival at 2.5 ns, and the unit
       results did not bound the block. The hold margin had been cut to 0.1 ns.
     - medium
     - Each internal connection has a driver share and a receiver arrival that add up to
       one period less the uncertainty, and hold keeps an early derate with its stated
       value (:doc:`implementation`, Constraints).
     - ``make synth-units``, ``make pnr``
   * - CHK-9
     - BD4 from -2 % locked and confirmed, threshold detector, 0.5 code, one dropout with
       abrupt edges over bits 12,251 to 12,259. The one word wholly inside it deviated by
       58 in sum and the word before by 298, the pair missed the quiet limit of 320, and the
       frame left with 4 wrong bits and no erasure or ``frame_error``. Abrupt dropouts of 4
       to 9 bits and bright defects of 4 to 10 bits passed the same way on every row, and
       on the archive row the quiet limit followed ``DROPOUT_LEVEL`` down to 128.
     - high
     - The word test judges every sample against the reference: two quiet or three near
       samples in a row, three low-lying samples that move by less than 16, a lifted sample
       or a jump, across the word boundary, behind a noise gate, and the reference holds
       while the envelopes stand in a defect (:doc:`units/defect`, Word test). The registers
       clamp ``DROPOUT_LEVEL`` to at least 144 so the quiet band is never off. Three abrupt
       archive dropouts of 4 to 6 bits and one 4-bit DVD4 dropout still pass unflagged, and
       at the operating point the gate leaves short defects to the envelopes. On the archive
       row the pair band of 16 starts false defects on weak 2T runs, which now fail nine
       asymmetry streams on lock or DC without an unflagged bit (README, Known issues).
     - ``top_abrupt_dropout_9_BD4``, the other ``top_abrupt_*`` tests, ``make
       targets-short``, ``defect_word_*``, proof ``defect_hyst``, ``regs_directed``, proof
       ``regs_safe``, ``make defect-sweep``
   * - CHK-10
     - With the port budgets adding up to one period, only ``sw_detect``, ``sw_out_fifo``
       and ``sw_lqc`` had a layout of their current RTL, and the whole block had never been
       timed after placement.
     - medium
     - ``sw_defect``, ``sw_regs``, ``sw_asym``, ``sw_qmon`` and ``sw_framer`` were laid out
       and the whole block was placed and repaired (:doc:`implementation`, After placement
       and Layout). Mode-word writes to ``sw_regs`` are posted and its decoded entries
       leave from flops, and it now closes after routing, as does the whole block after
       placement. ``sw_qmon`` closes with the 0.1 ns hold margin of designs with the RAM
       macro (CHK-16). The units that do not close yet are listed in the README (Known
       issues).
     - ``make pnr``, ``syn/place.sh sw_prml_top``
   * - CHK-11
     - The framer took the kind of each word (acquisition, holding, tracking) from the
       timing loop's state in the clock in which the word reached it, tens of bits after
       the loop had processed the same bits. It saw HOLD over clean bits before a defect
       and TRACK over the end of one, so a sync inserted at the end of a dropout cleared
       the frame's proof and a clean sync before a defect was not accepted. Valid bits
       resumed a frame late (ARC, a dropout ending 18 bits into the sync at 9,660). A
       held sync resolved in a holding word stopped the simulation on
       ``HoldKeepsMisses_A``.
     - high
     - The kind of every decision word travels with it from the timing loop to the
       framer, and a holding word holds and accepts a clean sync at d = 0 like a tracking
       word (:doc:`units/framer`, Word kinds and Through a defect). The assertion states
       the page's rule. A match from acquisition words starts framing when it resolves in
       a tracking word, so framing after acquisition starts no later than before, and no
       framing start is taken as proof of alignment (proof ``framer_proven``).
     - ``top_abrupt_sync_end_ARC_vit``, ``top_abrupt_after_sync_BD4_vit``,
       ``top_abrupt_sync_end_263_BD4``, ``top_held_sync_hold_40_BD2``,
       ``top_held_sync_hold_110_BD2``, ``framer_holdmiss``, ``framer_holdwindow``,
       ``framer_holdsync``, ``framer_acqframe``, ``top_defect_acquire_BD2``, proofs
       ``framer_kind``, ``framer_misses`` and ``framer_proven``
   * - CHK-12
     - A 500-bit dropout on DVD8 with abrupt edges was reported from its first word and
       its end 35 bits late, so with the 64-bit post-guard the hold reached the recommended
       ``hold_limit`` of 600 bits and expired, and no valid bit left for 5,000 bits.
     - high
     - The recommended ``hold_limit`` is the worst held span of a 500-bit defect on the
       model plus 48 bits, rounded up to 32: 640 bits on CD, BD and the archive row and
       672 on DVD (:doc:`units/timing_loop`, Recommended settings).
     - ``top_abrupt_hold_500_DVD8``, ``make hold-spans``
   * - CHK-13
     - After a reset the first bit word is built from the zero history of the front end
       and the interpolator, and the word test called it quiet, so a clean stream counted
       a defect over bits 0 to 3.
     - medium
     - The front end marks the samples built from its zero history after every restart, the
       interpolator marks each bit interpolated from one, and the word test does not judge
       a word with a marked lane (:doc:`units/defect`, Word test).
     - ``defect_word_settle``, ``defect_word_restart``, proofs ``defect_hyst`` and
       ``front_end_fresh``, ``top_reset_clean_DVD8_thr_n06_3``,
       ``top_reset_clean_BD4_thr_n05_3``, ``top_reset_clean_CD24_thr_n15_7``
   * - CHK-14
     - Abrupt dropouts of 4 to 6 bits ring through the front-end FIR to 25 to 114 units
       from the word test's reference, and a short lift can stay inside the range of clean
       marks, so no amplitude band of the word test sees them and their wrong bits left
       unflagged (archive row, DVD4 inside a 9T mark, CD24 lifts over spaces).
     - high
     - The lock-quality check flags residual bursts: two words whose clipped squared
       residuals against the decided pattern exceed a multiple of ``MSQ_LIMIT`` erase their
       window and the window before it, through a verdict held three words
       (:doc:`units/lqc`, Residual bursts).
     - ``lqc_burst``, proofs ``lqc_judge`` and ``lqc_window``,
       ``top_abrupt_dropout_ARC_thr_n05_303``, ``top_short_dropout_ARC_C``,
       ``top_short_dropout_ARC_vit_ramp_C``, ``top_short_bright_CD24_vit_B``,
       ``make targets-short``, ``make targets-short-draws``
   * - CHK-15
     - A ``switch_now`` or ``load_active`` restarts the front-end history in mid-stream, and
       the bit words built from it reached the word test with the reference of the clean
       stream, so a clean DVD4 stream counted a one-word defect at the switch.
     - medium
     - The restart marks travel with the samples and bits (CHK-13), so the first words
       after a mid-stream restart are not judged either.
     - ``defect_word_restart``, proof ``front_end_fresh``, ``top_switch_clean_DVD4``,
       ``top_switch_now_clean_DVD4_thr_n05_14``
   * - CHK-16
     - In ``sw_qmon`` detailed routing took about 0.11 ns of hold slack from the RAM
       macro's address and data-in pins after the last hold repair, so the unit missed hold
       by 0.058 ns at the fast corner with a repair margin of 0.05 ns.
     - medium
     - Designs that hold the capture RAM repair hold to 0.1 ns (:doc:`implementation`,
       Constraints).
     - ``make pnr PNR_UNITS=sw_qmon``
