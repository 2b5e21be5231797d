Test plan
=========

Stanwood-PRML is verified against one bit-true Python model (:doc:`model`). The model and
every test are written from the specification (:doc:`datapath`, :doc:`interface` and the
unit pages), and expected values come from the model or from the specification's own
numbers, never from the RTL. Unit testbenches cover each unit's page, SymbiYosys proves
the properties that simulation misses most easily, and the top-level testbench in
``dv/tb`` checks the whole block at its ports. Every test runs with ``make test-<name>``
from the repository root and is part of ``make test`` unless the tables say otherwise.
The design review cases and the tests that cover them are listed in :doc:`design_review`.

``make ci`` runs the suite once. Its tests are built with coverage in ``build/coverage``,
the result of ``make test`` is taken from that run, and ``make coverage`` only merges the
data the passing tests wrote (:doc:`coverage`). ``make test`` on its own runs the same
tests without the instrumentation in ``build``.

Requirements and their tests
----------------------------

The targets of the requirements, their corner cases and their proof properties map to the
tests below. `Target runs`_ gives the lengths and rows.

==================  ==========================================================================
Target              Tests
==================  ==========================================================================
Lock                lock from a 2 % offset within 4,000 bits at every rate, then no slip under
                    0.5 % modulation over 50,000 bits: ``top_lock_*_ci`` and
                    ``top_lock_short_*`` in CI, the million-bit rows, the worst seed of every
                    row and sign, ``make targets-lock-seeds`` and ``make targets-model``
Bit-true            every stream test, beat for beat, and its register read-back
Accuracy            Viterbi within 0.5 dB of a floating-point MLSE at a BER of 1e-4 on
                    PR(a,b,b,a): ``make targets-accuracy`` (:doc:`accuracy`), CI subset in
                    ``test_detectors.py``
Defect recovery     dropout up to 500 bits, no slip, valid bits within 300 bits, every wrong
                    bit inside erased: ``top_dropout_*``, ``top_bright_BD4``,
                    ``top_defect_sync_DVD8``, ``top_defect_back_DVD8``, ``top_err_dropout``,
                    ``top_defect_target_<row>`` (``make targets-defect``), defects
                    beside a sync (``top_abrupt_sync_end_*``,
                    ``top_abrupt_after_sync_BD4_vit``), a 500-bit dropout against the
                    hold limit (``top_abrupt_hold_500_DVD8``, ``make hold-spans``),
                    ``top_held_sync_hold_*``, and at the operating point
                    ``top_op_dropout_*``
Mode switching      no bit lost or duplicated at a frame-boundary switch: ``top_switch_frame``,
                    ``top_switch_target``, ``top_switch_ratio``, ``top_cd_sync_alias_*``,
                    ``top_switch_round_trip``, ``top_switch_late_arm``,
                    ``top_vit_switch_round_trip``, ``top_switch_pair_*``
Silent failure      no unflagged wrong bit that noise does not explain (:doc:`datapath`):
                    ``top_false_match_*``, ``top_dropout_sync_*``, the asymmetry streams,
                    ``top_lqc_*``, ``top_op_*``, ``top_abrupt_*``, ``make targets-sweep`` and
                    its failing streams ``top_sweep_*``
Lock at the         lock and dropout recovery at each target row's operating point with the
operating point     Viterbi selected: ``top_op_lock_*``, ``top_op_dropout_*``,
                    ``top_op_bd4_14db``
==================  ==========================================================================

==================  ==========================================================================
Corner case         Tests
==================  ==========================================================================
NCO burst           four samples and then none in adjacent clocks: ``interp_burst``, the
                    ``compactor`` proof, ``top_bubbles``
Defect in a sync    ``top_defect_sync_DVD8`` (9 bits into a sync), ``top_dropout_sync_*``,
                    ``defect_sync``, and defects ending in a sync,
                    ``top_abrupt_sync_end_*``
Reset, switch       under traffic: ``top_reset_traffic``, ``top_soft_reset``,
                    ``top_vit_soft_reset``, ``top_switch_command``, ``top_switch_soft_reset``,
                    ``top_switch_reset_after``, ``top_switch_reset_before``, unit ``*_reset``
First access        ``top_reg_first_access`` after ``rst_ni``, ``top_soft_reset_first_access``
                    after ``DP_RESET``, and no defect on the first words of a clean stream:
                    ``top_reset_clean_*``, and after a command switch:
                    ``top_switch_now_clean_DVD4_thr_n05_14``
Full-scale codes    ADC codes pinned at 0 or 255: ``top_full_scale``, ``top_pinned``,
                    ``top_vit_pinned``, ``top_err_pinned``, ``fe_clip``, ``asym_pinned``,
                    ``viterbi_full_scale``
Run of one          ``detect_straddle_d1``, ``detect_straddle_d2``, across a word boundary
==================  ==========================================================================

==================  ==========================================================================
Property            Proof in ``dv/formal``
==================  ==========================================================================
Compactor           ``compactor``, count and order conserved
Path metrics        ``vit_acs``, metrics stay in their modulo range
HOLD exit           ``lock_fsm`` and ``hold_exit``, HOLD left within its stated bound, also
                    bound into the top level as ``HoldExitAfterDefect_A``
Acquisition         ``lock_fsm``, FREQ_ACQ and PHASE_ACQ give a no-progress verdict within
progress            ``ACQ_TIMEOUT``, and HOLD_EXPIRED goes to PHASE_ACQ only from TRACK
Verdicts and        ``verdict_queue``, a loss verdict is committed exactly when the word
defects             closing a failing window of unmarked TRACK words leaves the queue;
                    ``lqc_judge``, a window with a defect mark is never judged
Defect flags        ``defect_hyst``, dropout and bright flags follow the hysteresis rule of
                    ``DEF_HYST`` word by word
Safe settings       ``regs_safe``, every clamped field (``ASYM_CTRL`` shifts, defect fields,
                    ``DEF_HYST``, ``MEAN_LIMIT``) reads back inside its range
Shadow registers    ``cfg_shadow`` and ``framer_shadow``, no working copy changes mid-frame
Word kinds          ``framer_kind``, the framer classes each word by the kind that travels
                    with it; ``framer_misses``, a holding word keeps the miss count unless
                    it accepts a held sync, which clears it (``framer_misses_cover`` reaches
                    both)
Clean frames        ``framer_proven``, with free word kinds a frame closes without
                    ``frame_error`` only between two syncs at d = 0 without neighbours, one
                    frame apart, and a framing start opens an unconfirmed frame
                    (``framer_proven_cover`` reaches a framing start from acquisition words)
==================  ==========================================================================

Every proof property is also written as concurrent SVA that runs in the Verilator tests.
``make formal`` runs every ``.sby`` job under ``dv/formal``, and the unit pages state each
proof's depth.

Unit tests and proofs
---------------------

The file-driven unit testbenches include ``dv/units/common/sw_unit_tb.svh``, which reads
one line of ``+stim`` and ``+expect`` (or of the ``+cases`` file) per clock, compares with
``check``, stops past ``+max_clocks`` and prints the single ``PASS`` or ``FAIL`` line. A
short line, or an expected file longer than the stimulus, is an error. Each unit page
describes its cases.

Unit tests are named after their unit (``framer_`` with ``tol`` is ``framer_tol``) and
are listed in ``dv/units/<unit>/unit.mk``. The proofs are the folders of ``dv/formal``.
The cases of the no-progress timer, the defect hysteresis and the residuals of the
selected detector check the following:

=============================  ===================================================================
Test                           Stimulus and check
=============================  ===================================================================
``timing_loop_acq_restart``    FREQ_ACQ without progress, restarted twice by the verdicts of a
                               64-bit timer (the second time across a hold that pauses it), and
                               ``restart_i`` in
                               TRACK, in an idle clock, on a held word, on the word leaving HOLD
                               and before a command switch that drops it
``timing_loop_acq_slow``       an acquisition of more than 200 words with a 50-word timer that is
                               never restarted, because stage 2 accepts a distance every 40 words
``timing_loop_acq_expired``    holds that expire in FREQ_ACQ, PHASE_ACQ and TRACK, which must
                               return to FREQ_ACQ, PHASE_ACQ and PHASE_ACQ
``timing_loop_offset``         raw spaces one bit short in TRACK, which must raise offset flags
                               and keep TRACK, then short marks and spaces together, which
                               must lose lock
``timing_loop_loss_defect``    violations on words that a dropout's guard marks give no loss, the
                               same violations unmarked lose lock 19 clocks after the word that
                               closes the window, and a verdict committed in a hold returns it
                               to FREQ_ACQ
``timing_loop_acq_defect``     timer verdicts on marked words are dropped, and the first clean
                               one restarts acquisition 19 clocks after its word
``lqc_defect_guard``           a window with a defect-marked word is skipped, and the same errors
                               unmarked fail their window
``defect_noise_band``          a signal faded to about the dropout level with noise, one defect
                               with a band of 96 where no band gives 22 short ones
``defect_lanes``               dropouts starting at each lane at the recommended fields
``defect_latency``             the worst-case detection latency for a dropout and a bright defect
                               against a pre-guard of 56. Each first defect bit must be erased
                               from 17 bits ahead of it.
``defect_short``               dropouts and bright defects of two and three words, seen by the
                               word test alone and erased from 17 bits ahead
``defect_word``                word test hits one at a time and in a burst 20 words apart, which
                               never shuts the noise gate, and near misses that shut it until a
                               soft reset. Every hit that the gate passes must be erased from 17
                               bits ahead.
``defect_word_boundary``       one-word and 4-bit dropouts across the word boundary, quiet and
                               near, from lanes 1 to 3, and a near pair that must not be flagged
``defect_word_gate``           probes (hits) 12 words apart that never feed the gate, near misses 20
                               words apart that shut it, near misses beside a probe that add
                               nothing, and samples 400 below S that count as near misses
``defect_word_gate_edges``     a near miss from G at rest (511) that leaves G at 1535 and a probe
                               right after it that must pass, near misses in two words in a row
                               that shut the gate at once, loads, a command switch, a tagged word
                               and bubbles among the settling words, deep samples at
                               ``BRIGHT_LEVEL`` 0 that are no near misses, and at
                               ``DROPOUT_LEVEL`` 200 a pair inside the near-miss band of 88 but
                               outside the near band of 80
``defect_word_reset``          a soft reset must clear G, A, P and the flags kept from the word
                               before, and the four fresh words after it are not judged, checked
                               against the same words without a reset
``defect_word_settle``         zero-history words after ``rst_ni`` and a soft reset that must not be
                               flagged, the fifth word not paired with the fourth, and a dropout
                               right after the settling words that must be seen
``defect_word_restart``        fresh words at S in mid-stream, as after a command switch, that must
                               not be flagged nor pair with the next word, and the same words
                               unmarked, which must be
``defect_word_train``          36 short dropouts and lifts 12 to 25 words apart, each erased from
                               17 bits ahead, because hits never feed the gate
``defect_word_off``            ``DROPOUT_LEVEL`` 128 turns the quiet test off and ``BRIGHT_LEVEL`` 0
                               the lift tests, each checked against a level that turns it on
``defect_word_flat``           dropouts to a tenth over long runs of 330 at the archive level, seen
                               by the flat run alone, runs from lanes 2 and 3 of the word before,
                               a step of 16 and a transition in steps of 75 that must not be
                               flagged, the band and step edges on the first word after a soft
                               reset, and a soft reset that drops the flat samples before it
``defect_word_crossing``       dropouts to a tenth over long runs of 330 at the archive level,
                               28 to 48 from S, in one word, across the boundary and with a step
                               of 15, and clean transitions through S that must not be flagged:
                               a fast crossing, three low-lying samples in steps of 20 and 40,
                               steps of exactly 16, and a step of 16 beside a flat one
``defect_word_hold``           a bright defect and a dropout with a DC step, 500 bits each, that
                               must end with their post-guard, which needs S held through them
``defect_word_tail``           clean long marks at 250 right after a 500-bit bright defect, near
                               where a following S would stand, none of which may be flagged
``lqc_crossing``               threshold detector with an LMS offset of 30 that must pass,
                               crossings 20 off on PR(a,b,b,a) and -20 off on PR(a,b,a), and
                               partly or fully erased lanes
``lqc_escalate``               past the settle time, a mean failure, a rearming pass, a
                               mean-square re-init, one restart and later failures that only
                               erase, on both detectors, with a loss of lock after the restart
``lqc_offset``                 offset flags in TRACK and FREQ_ACQ that must restart the baseline
                               alone with the windows before the restart erased, a flag with
                               the baseline frozen by software that must restart nothing, and a
                               flag on a defect-marked word that must restart the baseline
=============================  ===================================================================

``defect_hyst`` runs by k-induction at depth 8 on the envelope followers, with free words
and free mode fields. ``lock_fsm`` also carries the no-progress bound, proved for a constant
``ACQ_TIMEOUT`` of at most 40.

============  ============================  ==================================================
Unit          Proofs                        Tests
============  ============================  ==================================================
Front end     ``front_end_decim``,          ``fe_`` with ``clip``, ``decim``, ``fir``,
              ``front_end_sat``             ``switch``, ``reset``
Interpolator  ``compactor``, ``nco`` (two   ``interp_`` with ``burst``, ``rates``, ``kick``,
              jobs)                         ``switch``, ``reset``
Timing loop   ``lock_fsm``, ``hold_exit``,  ``timing_loop_`` with ``hold``, ``hold_limit``,
              ``verdict_queue``             ``acq_hold``, ``loss``, ``loss_defect``,
                                            ``lock``, ``retry``, ``slip``, ``fd2``,
                                            ``switch``, ``phase``, ``acq_restart``,
                                            ``acq_defect``, ``acq_slow``, ``acq_expired``,
                                            ``random``
Asymmetry     ``asym_baseline`` (two jobs)  ``asym_`` with ``positive``, ``negative``,
                                            ``dc_step``, ``cross_step``, ``cross_aba``,
                                            ``cross_track``, ``sum_freq``, ``limit``,
                                            ``pinned``, ``reset``, ``reinit``
Detector      ``detect_delay``,             ``detect_`` with ``straddle_d1``,
              ``detect_runs``               ``straddle_d2``, ``rule_a``, ``rules``,
                                            ``switch``, ``reset``, ``bubbles``, ``long``
Equalizer     ``adeq`` (three jobs)         ``adeq_`` with ``converge_aba``,
                                            ``converge_abba``, ``freeze_leak``, ``limits``,
                                            ``bubbles``, ``reset``, ``switch``, ``long``,
                                            ``reinit``
Viterbi       ``vit_acs``, ``vit_levels``,  ``viterbi_`` with ``clean_abba``, ``clean_aba``,
              ``vit_reinit``                ``noisy_abba``, ``noisy_aba``, ``limits``,
                                            ``freeze``, ``reset``, ``full_scale``,
                                            ``switch``, ``bubbles``, ``long``, ``reinit``
Defect        ``defect_erase``,             ``defect_`` with ``dropout``, ``bright``,
              ``defect_freeze``,            ``sync``, ``back``, ``long``, ``guard_max``,
              ``defect_hyst``               ``reset``, ``switch``, ``guard_switch``,
                                            ``noise_band``, ``lanes``, ``latency``
Framer        ``framer_confirm``,           ``framer_`` with ``tol``, ``polarity``,
              ``framer_mark``,              ``flywheel``, ``slip``, ``acq``, ``defect``,
              ``framer_neighbour``,         ``bigslip``, ``switch``, ``latearm``, ``reset``,
              ``framer_shadow``,            ``random``, ``short``, ``highindex``, ``rearm``,
              ``framer_verdict``,           ``neighbour``, ``runs``, ``hold``,
              ``framer_kind``,              ``falsematch``, ``confirm``, ``verdict``,
              ``framer_misses``,            ``window255``, ``flush``, ``holdmiss``,
              ``packer``, ``flop_fifo``     ``holdwindow``
Lock quality  ``lqc`` (three jobs)          ``lqc_`` with ``clean``, ``mean``, ``msq``,
                                            ``phase``, ``viol``, ``settle``, ``loss``,
                                            ``defect``, ``defect_guard``, ``reset``,
                                            ``switch``, ``crossing``, ``escalate``,
                                            ``random``
Monitor       ``qmon`` (two jobs)           ``qmon_`` with ``tap_adc``, ``tap_fe``,
                                            ``tap_interp``, ``tap_eq``, ``tap_decisions``,
                                            ``pre_counts``, ``stop``, ``window``,
                                            ``hist_clean``, ``hist_noisy``, ``averages``,
                                            ``reset``, ``regs``, ``hist_saturate``
Output FIFO   ``out_fifo``                  ``out_fifo_directed``, ``out_fifo_random``
Registers     ``cfg_shadow``,               ``regs_directed``
              ``regs_safe``
RAM wrapper                                 ``sp_ram_random``
============  ============================  ==================================================

Top-level testbench
-------------------

``tb_sw_prml_top`` drives ``sw_prml_top`` with an 80 MHz clock and starts from random
initial state (``+verilator+rand+reset+2``). An APB4 requester runs, in order and back to
back, the transfers that C code queues through ``sw_apb_write``, ``sw_apb_read`` and
``sw_apb_access``. The C side only queues, because the simulator does not let an exported
DPI task wait on the clock. ``sw_tb_dpi.c`` programs ``config.txt`` through the offsets of
``sw/include/sw_prml_regs.h``, and ``sw_tb_regtests.c`` holds the register tests.

An ADC driver plays ``adc.txt`` one line per clock. The AXI4-Stream sink drives random
``tready`` (``+ready_pct``, default 70) or follows ``ready.txt``. A scoreboard compares
every beat (``tdata``, the whole of ``tuser``, ``tlast``) with ``expect.txt`` in order and
reports the first mismatches with the beat number and the first differing bit. A watchdog
fails the test when no beat arrives for ``+watchdog`` clocks (default 20,000) after the
stream ends, or when the run exceeds ``+max_clocks``. A test ends with exactly one line,
``PASS <name>`` or ``FAIL <name> <n> errors``.

A case is a directory with ``config.txt``, ``adc.txt`` and ``expect.txt``, and optionally
``ready.txt``, ``truth.txt``, ``decisions.txt`` and ``reads.txt`` (:doc:`model`). The
testbench writes ``CTRL`` = 1, every ``MODE`` and ``REG`` line in file order and
``CTRL`` = 0, back to back, and samples line 0 of ``adc.txt`` at the first rising edge
after the one that completes the last write. A ``TIMED c REG`` line puts the setup phase
of its write on the edge that samples line c and the access phase on the next edge. Two
timed writes therefore need at least two clocks between them, and a case whose timed write
cannot start on time fails.

Every stream test ends with a read-back (``+reads``). Once the stream has drained, the
testbench reads each line of ``reads.txt`` and compares the data under the line's mask and
``PSLVERR``. The file holds the monitor registers (``QM_CTRL``, ``CAP_CTRL``,
``CAP_STATUS``, ``QM_JITTER``, ``QM_MARGIN``, ``QM_STATUS``, the 30 histogram bins and the
capture window), every global counter with ``_LO`` read before ``_HI``, and
``IRQ_STATUS`` unless the case writes it. Every unit runs whatever the mode entry selects,
so ``QM_MARGIN`` and ``CNT_VIT_DIS`` are compared in every stream. Two rules show up only
in the read-back. The defect detector's output word in the first clock of a soft reset
still reaches the monitor, which is outside the soft reset, while the framer ignores it
(``top_soft_reset``, ``top_vit_soft_reset``). ``clip_o`` is registered, so the clips of
the last ADC word are counted one clock after it (``top_full_scale``).

Port checks
~~~~~~~~~~~

==================================  ============================================================
Check                               Rule
==================================  ============================================================
``axis_hold_a``                     while ``tvalid`` is high and ``tready`` low, ``tvalid``,
                                    ``tdata``, ``tuser`` and ``tlast`` hold in the next clock
``axis_known_a``, ``apb_known_a``   outputs are never X out of reset (payload only while
                                    ``tvalid``, APB response only in the access phase)
``apb_idle_zero_a``                 ``prdata_o`` and ``pslverr_o`` are zero outside the access
                                    phase
``apb_ready_a``                     ``pready_o`` is high out of reset
``axis_count_a``                    a word without ``tlast`` carries a count of 32
reset outputs                       every output, ``pready_o`` included, is low from ``rst_ni``
                                    falling until the second rising edge after it rises
``HoldExitAfterDefect_A``           the timing loop meets its HOLD exit bound after every
                                    defect (``sw_hold_exit_check.sv``, bound into
                                    ``sw_prml_top``)
==================================  ============================================================

Cover points
------------

The cover points are in the top-level testbench, and ``make coverage`` requires every one
of them (:doc:`coverage`). An inserted sync is a ``frame_start`` without ``sync_found``.

========================================  ==================================================
Cover point                               Property
========================================  ==================================================
beat held under backpressure              ``axis_stall_c``
frame end with fewer than 32 valid bits   ``axis_short_last_c``
discontinuity, slip, inserted sync        ``axis_discontinuity_c``, ``axis_slip_c``,
                                          ``axis_inserted_c``
frame closed with ``frame_error``         ``axis_frame_error_c``
``PSLVERR`` answered                      ``apb_error_c``
``irq_o`` rising                          ``irq_rise_c``
ADC bubble                                ``adc_bubble_c``
========================================  ==================================================

Measurements
------------

``dv/model/measure.py`` lines up the output with ``truth.txt`` and reports the figures
defined in :doc:`model` (Lock and slip measurement, Silent-failure judgement), and
``dv/model/check_case.py`` adds the bits lost or repeated at each switch and the corner
check. A stream test that names a target passes only when every beat matches and its
targets are met.

Lock time
~~~~~~~~~

The requirement's 4,000 bits apply to ``lock_bits``, the channel bit from which the
timing loop stays in TRACK and its decisions stay aligned with the transmitted bits. A
256-bit window of decisions counts as aligned at 80 % matching bits, because threshold
decisions at the operating point match about 88 % at the right offset and under 75 % at
a wrong one.

Beside it we report the first unflagged output bit (``first_unflagged_bits``). Framing
confirmation erases every bit after the first sync in TRACK until a later sync is found at
its flywheel position, so the first unflagged bit can come up to two frames after the lock
(3,864 bits on BD). It can also come before the lock when the loop lost its first TRACK
and the bits sent before that were right.

One seed per row hides late locks, so the lock time is measured on ten seeds per row and
sign, and the seed also sets the starting phase. ``make targets-lock-seeds`` runs seeds 30
to 39 of the ``lock`` (+2 %) and ``lock_slow`` (-2 %) streams on every row on the model and
fails on a lock after 4,000 bits, a slip or an unflagged wrong bit (:doc:`accuracy`). The
worst stream of every row and sign runs on the RTL as a ``top_lock_short_*`` or
``top_lock_slow_short_*`` test.

The two tools differ where the loop coasts. ``lock_seeds.py`` takes the lock from the last
entry to TRACK, so a loop that holds through a defect flag and returns to TRACK locks again
at its return, and it gives the first output bit that leaves unerased. ``measure.py``
counts HOLD as locked and gives the first unflagged bit after the last erasure it does not
expect. On such a stream the top-level test reports the first lock, and its first
unflagged bit comes after the erasure around the flag.

Top-level tests
---------------

Generated cases are written to ``build/top/<name>`` by ``dv/model/gen_case.py`` with the
seed shown. The scenarios are those of :doc:`model` (Test cases). Where a table gives no
scenario, it is the test name without ``top_`` and the row (``vit_clean`` for
``top_vit_bd2_clean``).

Register tests
~~~~~~~~~~~~~~

These tests run through the C header (``dv/tb/sw_tb_regtests.c``), so an offset that
differs between the header and the RTL fails them. Each passes when every response, read,
``MODE_STATUS`` value and ``irq_o`` sample is as expected.

========================  ======================================================================
Name                      What it checks
========================  ======================================================================
``top_reg_reset``         reset value of every global register and mapped mode word, the
                          writable bits of every mode word with the clamped fields read back
                          clamped, and the reset values again after a second ``rst_ni``
``top_reg_first_access``  a transfer whose setup phase is on the first edge after ``rst_ni``
                          rises (it waits for ``pready_o``) and transfers one, two and three
                          clocks later, among them a clamped write, an accepted arm and a
                          refused arm
``top_reg_errors``        ``PSLVERR`` with zero read data and no effect for unmapped globals,
                          reserved mode words, the monitor range, the capture window, addresses
                          above it, misaligned addresses and writes to read-only registers, byte
                          strobes, ignored ``pprot_i`` and command registers reading zero
``top_reg_switch_rules``  arming without a stream, ``PSLVERR`` for ``MODE_CTRL`` and
                          pending-entry writes while armed, cancel by ``DP_RESET``,
                          ``ARM_FRAME`` refused and ``SWITCH_NOW`` under ``DP_RESET``, arming
                          across ``DECIM``, arm and command in one write, command switch, clamps
                          after byte strobes, and an arm, a command switch and the end of a soft
                          reset refused by the joint rules with ``PSLVERR``, ``CFG_REFUSED`` and
                          ``irq_o``
``top_reg_irq_w1c``       ``SWITCH_ABORTED`` and ``irq_o`` through enable, W1C of zero, of other
                          bits and with the byte disabled, the soft reset leaving status and
                          ``irq_o`` alone, and a clear
========================  ======================================================================

``dv/model/tests/test_regs.py`` (part of ``make model``) checks the register model against
the clamps and joint rules of :doc:`interface`, and one of its cases runs the top model on
an entry that a joint rule refuses at release, so the datapath stays in reset and no beat
leaves.

Mode tables of the tests
~~~~~~~~~~~~~~~~~~~~~~~~

Every generated case starts from the mode entries of ``dv/model/sw_model/formats.py``,
which hold the recommended settings of the unit pages for every row. The example tables of
``sw_prml_regs.h`` must hold the same values. These fields are equal on every row:

====================================================  =========  ==========================  ====================
Field                                                 Value      Word                        Source
====================================================  =========  ==========================  ====================
``BASELINE_SHIFT``, ``CROSS_SHIFT``                   8, 7       ``ASYM_CTRL`` 0x00C8_0708   :doc:`units/asym`
``BASELINE_ACQ_SHIFT``, ``BASELINE_ACQ_WORDS``        4, 64      ``ASYM_ACQ`` 0x0000_4004    no page value yet
``MU_SHIFT``, ``LEAK_SHIFT``                          10, 16     ``EQ_CTRL`` 0x0000_100A     :doc:`units/adeq`
``ATTACK_SHIFT``, ``DECAY_SHIFT``                     1, 2       ``DEF_ENV`` 0x0000_0201     :doc:`units/defect`
``DROPOUT_LEVEL``, ``BRIGHT_LEVEL``                   168, 128   ``DEF_LEVEL`` 0x0080_00A8   :doc:`units/defect`
``PRE_GUARD``, ``POST_GUARD``                         60, 64     ``DEF_GUARD`` 0x0000_403C   :doc:`units/defect`
``DROPOUT_HYST``, ``BRIGHT_HYST``                     120, 64    ``DEF_HYST`` 0x0040_0078    :doc:`units/defect`
``WINDOW_SHIFT``, ``SETTLE_WINDOWS``, ``VIOL_LIMIT``  5, 2, 8    ``LQC_CTRL`` 0x0008_0205    :doc:`units/lqc`
``MEAN_LIMIT``, ``MSQ_LIMIT``, ``PHASE_LIMIT``        12, 200,   ``LQC_LIMIT`` 0x0030_C80C   :doc:`units/lqc`
                                                      48
====================================================  =========  ==========================  ====================

Three fields differ by row. The archive row uses ``DROPOUT_LEVEL`` 144 and
``DROPOUT_HYST`` 128 (``DEF_LEVEL`` 0x0080_0090, ``DEF_HYST`` 0x0040_0080), because its
clean envelope dips lowest.
``TL_ACQ.ACQ_TIMEOUT`` is three frames at a 2 % offset, so one missed sync is tolerated:
4,096 bits for CD, 4,608 for DVD and 6,144 for BD and the archive row.

The baseline acquisition values lie inside the clamps and joint rules of
:doc:`interface` but have not been tuned on streams. A test of another setting programs
it in its own scenario and leaves the tables alone:

===================================  ==============================================================
Scenarios                            Fields programmed
===================================  ==============================================================
``asym_*``, ``asym_*_shift8``        ``BASELINE_SHIFT`` 2 or 8 and ``CROSS_SHIFT`` 0, which the
                                     registers store as 8 and 6
``asym_*_cross``, ``asym_*_vit``     ``BASELINE_SHIFT`` 8, ``CROSS_SHIFT`` 7
``clean_frames``                     ``BASELINE_SHIFT`` 0 and ``CROSS_SHIFT`` 0, stored as 0 and 6
``adapt_limits``                     ``BASELINE_SHIFT`` 1 and ``CROSS_SHIFT`` 0, stored as 8 and 6,
                                     and the equalizer and Viterbi fields at their limits
                                     (``MU_SHIFT`` 0, which the registers store as 7)
defect scenarios, ``op_dropout``     ``ATTACK_SHIFT`` 1, ``DECAY_SHIFT`` 2 and ``BRIGHT_LEVEL`` 200
===================================  ==============================================================

Stream tests
~~~~~~~~~~~~

A stream test passes when every beat matches ``expect.txt`` in order, no beat is extra or
missing, no port check fires and the read-back matches the model.

=========================  =========  =================  ==================================================
Name                       Row        Scenario           What it covers
=========================  =========  =================  ==================================================
``top_cd8_clean``          CD8        clean              d = 2, PR(a,b,b,a), D = 8
``top_cd24_noisy``         CD24       noisy              d = 2, D = 2, with noise
``top_dvd1_noisy``         DVD1       noisy              d = 2, D = 8, with noise
``top_dvd4_clean``         DVD4       clean              d = 2, D = 2
``top_dvd8_noisy``         DVD8       noisy              d = 2, D = 1, with noise
``top_bd1_clean``          BD1        clean              d = 1, PR(a,b,a), D = 4
``top_bd2_noisy``          BD2        noisy              d = 1, D = 2, with noise
``top_bd4_clean``          BD4        clean              d = 1, D = 1
``top_arc_noisy``          ARC        noisy              d = 1 at the top rate
``top_pinned``             BD4        pinned             single ADC codes pinned at 0 and 255 in a noisy
                                                         stream
``top_bubbles``            DVD8       gaps               ADC bubbles
``top_backpressure``       ARC        clean              ``tready`` high 30 % of the time
``top_overflow``           ARC        overflow           words dropped by a stalled sink, then the
                                                         discontinuity flag
``top_soft_reset``         BD4        soft_reset         ``CTRL.DP_RESET`` in mid-stream under backpressure
``top_reset_traffic``      BD4, DVD8  clean              ``rst_ni`` at stream clock 2,500, then a fresh
                                                         DVD8 case. Beats before the reset must match a
                                                         prefix of the first case.
``top_switch_frame``       DVD4       switch_frame       frame-boundary switch to another rate at the same
                                                         D, armed late in a frame
``top_switch_target``      BD2        switch_target      frame-boundary switch from PR(a,b,a) and d = 1 to
                                                         PR(a,b,b,a) and d = 2
``top_switch_command``     BD4        switch_command     command switch under traffic
``top_switch_soft_reset``  DVD4       switch_soft_reset  soft reset while a frame-boundary switch is in
                                                         flight
``top_sync_miss``          DVD8       sync_miss          one sync damaged past the tolerance, so the
                                                         flywheel inserts it
``top_slip_early``         BD4        slip_early         one channel bit missing from a frame
``top_slip_late``          BD4        slip_late          one extra channel bit in a frame
``top_random_21`` to 23    random     random             random row and impairments from the seed
``top_full_scale``         BD4        committed          ADC codes only 0 or 255 with long pinned stretches
                                                         (``dv/tests/cases/top/full_scale``, expected beats
                                                         written by the model at test time)
=========================  =========  =================  ==================================================

Damaged recordings
~~~~~~~~~~~~~~~~~~

``top_sync_miss``, ``top_slip_early`` and ``top_slip_late`` run at 30 dB with a 0.4 %
offset over 20,000 bits, so the loop is in TRACK and framed well before the damage.
``sw_model.damage`` changes the recorded transitions of the first frame that starts at or
after bit 10,000, before the optics, so the ADC stream and ``truth.txt`` both show it.
``sync_miss`` moves one or two edges of that frame's sync by one bit, keeping every run
legal. It takes the first move that puts the sync two transitions beyond the tolerance at
every shift within 16 bits, or else the move that gets furthest, and never leaves a match.
The margin comes to one transition for CD, two for DVD and three for BD. ``slip_early``
removes one bit from the data run nearest the middle of the frame, and ``slip_late`` adds
one.

With the window of 4 the framer inserts the broken sync at its expected place, fills the
early frame with one erased bit and drops the one surplus bit of the late one. A slip test
needs exactly one word flagged ``slip`` and no inserted frame start, and the missed-sync
test exactly one frame start without ``sync_found`` and no slip. All three need no silent
error and no frame off a transmitted frame start.

The held-sync streams break a sync the same way on BD2 from +2 % with 0.5 % rate
modulation, 0.5 code of noise and the threshold detector, in the first frame that starts
at or after bit 8,000, when the framing is confirmed. The flywheel inserts it in a
tracking word (miss count 1), and the next sync is found at d = 0 and held
(:doc:`units/framer`, Framing). A dropout of 85 bits with abrupt edges then starts a few
dozen bits after that sync, so that the word which resolves the held sync is a holding
word, and the sync must be accepted there with the miss count back at 0. Both streams
carry the defect-recovery targets and no silent failure, over 14,000 bits with seed 1.

Which dropout start makes the resolving word (the one holding bit 62 of the frame at the
latest) a holding word depends on how far the framer's view of the lock state trails the
timing loop, so two starts are kept:

==============================  =========  ==================================================
Name                            Row, seed  Dropout start after the held sync's first bit
==============================  =========  ==================================================
``top_held_sync_hold_110_BD2``  BD2, 1     110 bits
``top_held_sync_hold_40_BD2``   BD2, 1     40 bits, just after the sync
==============================  =========  ==================================================

Framing faults
~~~~~~~~~~~~~~

These streams misframe a frame after lock and frame confirmation, at 0.5 ADC code of
noise with a 0.4 % offset and 0.5 % rate modulation. The fault lies in the first frame
that starts after bit 4,000 or three frames, whichever is later (``framing_fault`` in
``gen_case.py``). Frames are made longer or shorter on the disc by adding or removing
data bits near the frame's middle, one at a time as in ``slip_early`` and ``slip_late``.
Every test needs no unflagged wrong bit and no misframed frame with unflagged bits.

==============================  =========  ==================================================
Name                            Row, seed  Stimulus
==============================  =========  ==================================================
``top_frame_jump_dropout_BD4``  BD4, 122   the sampling phase jumps by +0.68 bit in the
                                           middle of the frame, and a 100-bit dropout starts
                                           8 bits into its closing sync
``top_frame_long_dropout_BD4``  BD4, 123   the frame is 8 bits long, and a 300-bit dropout
                                           is centred on the sync that the flywheel expects
                                           one frame after the missed one
``top_frame_long_short_BD4``    BD4, 121   the frame is 8 bits long and the frame two frames
                                           later 8 bits short
``top_frame_short_run_CD24``    CD24, 124  the frame is 11 bits short and the next frame's
                                           first data run is 11T, so the sync's neighbour
                                           match lies where the frame should end
``top_frame_long_run_CD24``     CD24, 125  the frame is 11 bits long and its last data run
                                           is 11T
==============================  =========  ==================================================

NCO cases and sync aliases
~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests aim at the cases of the NCO review (:doc:`design_review`). Each is checked
beat for beat and then by ``check_case.py``. Every case needs no silent error, no slip and
no frame off a transmitted frame start, and the switch cases also no lost and no repeated
bit.

===========================  ============  =======================  =============================================
Name                         Row           Scenario, seed           What it covers
===========================  ============  =======================  =============================================
``top_kick_behind_ARC``      ARC           kick, 31                 a negative kick puts the next instant before
                                                                    the word's start, interpolated from the word
                                                                    before
``top_kick_behind_CD1``      CD1           kick, 32                 the same at CD 1x with D = 8
``top_switch_ratio``         CD2 to DVD1   switch_ratio, 36         same target, period ratio of 3 at D = 8
``top_cd_sync_alias_37``     CD2 to DVD1   switch_ratio, 37         CD data one transition from the sync at the
                                                                    recommended tolerance of 0
``top_cd_sync_alias_33``     CD2 to DVD1   switch_ratio, 33         the same with other data
``top_switch_round_trip``    ARC           switch_round_trip, 34    PR(a,b,a) to PR(a,b,b,a) and back two frames
                                                                    later, a half-sample gap and a carried fifth
                                                                    instant
``top_switch_late_arm``      DVD4 to CD24  switch_late_arm, 35      armed 40 bits before a frame start, so B is
                                                                    the frame start after it
``top_switch_reset_after``   DVD1 to CD8   switch_reset_after, 39   soft reset after the front end passed B. The
                                                                    new entry is loaded and locks within three
                                                                    frames.
``top_switch_reset_before``  DVD1          switch_reset_before, 40  soft reset before the front end passed B. The
                                                                    switch is cancelled and the old row relocks.
``top_dvd_sync_alias_85``    DVD8          clean_frames, 85         DVD data one transition from the sync at bit
                                                                    723 (runs of 4, 5, 9, 5, 4 and 4 bits) at
                                                                    tolerance 0. Targets: lock within 4,000 bits,
                                                                    no slip, no silent error, no misframed frame.
``top_sync_run_CD8``         CD8           sync_run, 30             an 11T data run next to half of the syncs,
                                                                    lock targets and no misframed frame
===========================  ============  =======================  =============================================

Detectors, adaptive loops and defects
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests run with the Viterbi detector selected (``DETECT_CTRL.DETECTOR`` = 1) or with
the defect detector set to react. Every test except ``top_adapt_limits`` and
``top_vit_pinned``, whose samples or taps are wrong by design, then runs ``measure.py``
(``check_case.py`` for the round trip) with a target of no silent error. The defect tests
use attack shift 1, decay shift 2, bright level 200 and the row's dropout level, which see
a full dropout within the HOLD copy of the timing loop. Their targets are those of the
requirements for a dropout of up to 500 bits.

===============================  =========  ================================================
Name                             Row, seed  What it covers
===============================  =========  ================================================
``top_vit_bd2_clean``            BD2, 41    Viterbi on d = 1 PR(a,b,a), 40 % ``tready``
``top_vit_bd2_noisy``            BD2, 42    the same at 24 dB with rate modulation
``top_vit_dvd4_clean``           DVD4, 43   Viterbi on d = 2 PR(a,b,b,a), 40 % ``tready``
``top_vit_dvd4_noisy``           DVD4, 44   the same at 24 dB with rate modulation
``top_vit_switch_target``        BD2, 45    target switch to DVD4 with the Viterbi on in
                                            both entries
``top_vit_switch_round_trip``    ARC, 46    as ``top_switch_round_trip`` with the Viterbi
``top_vit_lock_ARC``             ARC, 47    lock from +2 % with the Viterbi
``top_adapt_limits``             BD4, 48    taps from -512 and 511, ``MU_SHIFT`` 0, no leak,
                                            levels from a = b = 511, level threshold 1,
                                            baseline shift 1
``top_adapt_freeze``             BD2, 49    ``ADAPT_CTRL`` written under traffic, with
                                            ``MU_SHIFT`` 8, leak shift 6, level threshold 4
``top_vit_soft_reset``           BD4, 50    soft reset with the Viterbi selected
``top_vit_pinned``               BD4, 51    ADC codes pinned at 0 and 255, Viterbi selected
``top_dropout_BD2``              BD2, 52    a 500-bit dropout
``top_dropout_DVD8``             DVD8, 53   the same on a d = 2 row
``top_bright_BD4``               BD4, 54    a 500-bit bright defect
``top_defect_sync_DVD8``         DVD8, 55   a 500-bit dropout starting 9 bits into a sync
``top_defect_long_BD2``          BD2, 56    a 2,000-bit dropout past the recommended hold
                                            limit, through HOLD_EXPIRED. Targets: no silent
                                            error and no unerased error inside it.
``top_defect_short_BD2``         BD2, 121   a 9-bit dropout at bit 9,900, locked, 0.5 code,
                                            Viterbi. Targets: no silent error, no unerased
                                            error inside it.
``top_dropout_short_BD2``        BD2, 120   twenty dropouts of 4 to 23 bits, 300 bits
                                            apart, with the same targets
``top_bright_short_BD4``         BD4, 120   twenty bright defects of 4 to 30 bits, with the
                                            same targets
``top_defect_acquire_BD2``       BD2, 70    a 500-bit dropout from bit 200, before frame
                                            lock. Unerased output within 4,000 bits of its
                                            end, no slip, no unerased error.
``top_defect_back_DVD8``         DVD8, 71   two 500-bit dropouts 40 bits apart at
                                            ``HOLD_LIMIT`` 1,200, one hold of 1,120 bits.
                                            Resume taken after the second.
``top_defect_back_expire_DVD8``  DVD8, 71   the same at the recommended ``HOLD_LIMIT``.
                                            The hold expires and the loop relocks through
                                            PHASE_ACQ, so the resume target is 4,000 bits.
                                            No misframed frame.
===============================  =========  ================================================

Short defects with abrupt edges
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These streams follow a drive's report of short defects that left wrong bits without an
erasure flag. Each one is RLL data with syncs from a 2 % offset, whose sign the seed
draws, with 0.5 % sinusoidal rate modulation over 50,000 bits and white noise of 0.5 or 1.5
ADC codes RMS on the samples (``adc_noise``, about 42.1 and 32.5 dB). Every mode entry
keeps its recommended settings. A dropout multiplies the signal by 0.1 and a lift adds
480 sample units, both with abrupt edges (a ramp of 0 bits in ``channel.generate``). The
first defect starts at bit 6,000, after lock and frame confirmation, and each later one
starts 700 to 1,500 bits after the one before. The seed draws the kinds, lengths and gaps
until the most defects of the set are placed or the next one would come within 1,000 bits
of the end. The targets are lock within 4,000 bits, no slip, no silent failure, and no
unflagged wrong bit inside a defect or anywhere else. Note that the resume distance is
measured but is no target of these streams.

The names read ``top_abrupt_<set>_<row>_<detector>_<noise>_<seed>``. The set is
``dropout`` (up to 20 dropouts of 4 to 12 bits), ``lift`` (up to 20 lifts of 4 to 30 bits)
or ``mixed`` (up to 16 of either kind, 4 to 30 bits). The detector is ``thr`` or ``vit``
and the noise ``n05`` or ``n15``.

======================================  =========  =========================================
Name                                    Row, seed  What it covers
======================================  =========  =========================================
``top_abrupt_dropout_9_BD4``            BD4, 4     one dropout over bits 12,251 to 12,259
                                                   from -2 %, threshold detector, 0.5 code,
                                                   16,000 bits, the stream of the report
``top_abrupt_dropout_BD4_thr_n05_301``  BD4, 301   12 dropouts in 20,000 bits
``top_abrupt_lift_BD4_thr_n05_302``     BD4, 302   13 lifts in 20,000 bits
``top_abrupt_mixed_CD8_thr_n05_301``    CD8, 301   11 defects of either kind in 20,000 bits
``top_abrupt_dropout_ARC_thr_n05_303``  ARC, 303   12 dropouts in 20,000 bits
``top_abrupt_mixed_BD2_vit_n15_302``    BD2, 302   11 defects, Viterbi, 1.5 codes
``top_abrupt_mixed_DVD4_vit_n05_303``   DVD4, 303  12 defects, Viterbi, on PR(a,b,b,a)
``top_abrupt_train_12_DVD4_vit``        DVD4, 8    twelve dropouts from -2 %, Viterbi, 0.5
                                                   code, 15,000 bits (see below)
``top_abrupt_lift_20_BD4``              BD4, 41    twenty lifts from +2 %, threshold
                                                   detector, 0.5 code, 36,000 bits (see
                                                   below)
======================================  =========  =========================================

Two of these streams keep some defects where a drive reported them and draw the others
from the seed. In ``top_abrupt_train_12_DVD4_vit`` the first seven dropouts cover bits
9,501 to 9,524, 9,613 to 9,622, 9,828 to 9,851, 10,134 to 10,147, 10,364 to 10,390,
10,472 to 10,479 and 10,652 to 10,659. Five more of 4 to 30 bits follow, each starting 100
to 500 bits after the one before, 25 to 125 words apart, as a scratch leaves them. In
``top_abrupt_lift_20_BD4`` one lift covers bits 23,119 to 23,126. The seed draws 19 gaps of
700 to 1,500 bits and 19 lengths of 4 to 30 bits, and as many lifts as fit after bit 6,000
go ahead of the fixed one, the rest after it.

The set ``train`` draws up to 20 defects of either kind, 4 to 30 bits long and 100 to 500
bits apart, over 16,000 bits. It runs under ``make targets-short`` only.

``make targets-short`` runs the wider draws through ``dv/scripts/run_suite.sh``, and
``make targets`` runs it too. It holds 55 streams:

* ``mixed``, 30,000 bits and 16 defects, on BD1, BD2, BD4, DVD4, DVD8, CD8 and CD24 with
  either detector and either noise (seeds 201 to 228);
* ``lift``, 36,000 bits and 20 lifts, on BD4 with either detector and noise (seeds 241 to
  244);
* ``dropout``, 36,000 bits and 20 dropouts, on ARC with either detector and noise, two
  seeds each (251 to 258);
* ``top_abrupt_dropout_9_BD4_vit``, the stream of the report with the Viterbi selected;
* ``train``, 16,000 bits and 20 defects, on BD1, BD2, BD4, DVD4, DVD8, CD8 and CD24 with
  either detector at 0.5 code (``top_abrupt_train_<row>_<detector>_n05_<seed>``, seeds 261
  to 267 with the threshold detector and 271 to 277 with the Viterbi).

Clean streams after a reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A clean stream must never start a defect, and the first word after ``CTRL.DP_RESET`` is
the one most likely to, because the envelopes, S and the front end all start from their
reset values there. These streams are read from the first clock after the release, as
every stream is, but their first sample lies 16 to 48 bits into the data (drawn from the
seed) rather than on the rise of the first mark. They carry a 2 % offset with 0.5 %
sinusoidal rate modulation over 50,000 bits, white ADC noise, the threshold detector and
the recommended entry, over 8,000 bits. ``measure.py`` takes ``defect_starts`` from the
``CNT_DEFECT`` read-back and ``defect_start_irq`` from ``IRQ_STATUS.DEFECT_START``, which
the testbench has checked against the RTL, and both must be 0. A missing read counts as
missed. No unflagged wrong bit and no slip are allowed either.

==========================================  =========  ==================================================
Name                                        Row, seed  Stream
==========================================  =========  ==================================================
``top_reset_clean_DVD8_thr_n06_3``          DVD8, 3    from -2 %, 0.6 code
``top_reset_clean_BD4_thr_n05_3``           BD4, 3     from +2 %, 0.5 code
``top_reset_clean_CD24_thr_n15_7``          CD24, 7    from -2 %, 1.5 codes
``top_switch_now_clean_DVD4_thr_n05_14``    DVD4, 14   from -2 %, 0.5 code, 6,000 bits, a command switch
                                                       to entry 1 (the same recommended entry) at bit
                                                       4,351, after lock and framing
==========================================  =========  ==================================================

Short defects the word test misses, and a command switch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These streams repeat a drive's report of short defects that left wrong bits without an
erasure flag, and of a defect reported at a command switch on clean data. Each seed was
picked from ``make targets-short-draws``, which draws 100 streams per kind on the model and
counts the streams that fail. The channel is the one of the abrupt streams above with the
sign of the offset fixed by the scenario name. In ``space_lift`` a lift of 480 units covers
exactly one space run of the data, so the lifted samples land near the level of a mark and
the edges step no further than a transition. In ``short_draw`` the defects are drawn as in
the ``dropout`` set, abrupt or with ramps of 8 bits. The defect streams keep the targets of
the abrupt streams, and the dropout streams are also held to the resume target of 300 bits.
In ``switch_clean`` entry 1 holds the recommended entry of the same row, and ``MODE_CTRL`` is
written with ``NEXT_MODE`` 1 and ``SWITCH_NOW`` at a bit that the seed draws from 4,000 to
8,000. ``CNT_DEFECT`` and ``IRQ_STATUS.DEFECT_START`` must read 0 at the end, and no
unflagged wrong bit may leave. Frames cut by the switch are not judged there, because
``measure.py`` does not take a frame without ``tlast`` before a discontinuity as erased.

=====================================  =========  =============================================
Name                                   Row, seed  What it covers
=====================================  =========  =============================================
``top_short_bright_CD24_vit_B``        CD24, 6    from -2 %, Viterbi, 1.5 codes, 11 lifts of 8
                                                  to 11 bits, the one over bits 10,816 to
                                                  10,826 unflagged
``top_short_dropout_ARC_C``            ARC, 14    from -2 %, threshold detector, 0.5 code, 12
                                                  abrupt dropouts of 4 to 12 bits, the one over
                                                  bits 13,301 to 13,304 unflagged
``top_short_dropout_ARC_vit_ramp_C``   ARC, 44    from +2 %, Viterbi, 1.5 codes, 12 dropouts of
                                                  4 to 12 bits with ramps of 8, the one over
                                                  bits 7,931 to 7,934 unflagged
``top_switch_clean_DVD4``              DVD4, 95   from -2 %, threshold detector, 0.5 code,
                                                  ``SWITCH_NOW`` at bit 4,230, 12,000 bits
=====================================  =========  =============================================

Defects beside a sync and the hold limit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four more streams of the same kind repeat a drive's report of valid bits that resumed a
frame late after a defect. They take the channel above (0.5 code, abrupt edges, 0.5 %
modulation, recommended settings) with the offset sign fixed, 13,000 bits, and a lead-in
that places the frame starts where the report had them. A lead-in of one frame puts the BD
and archive syncs at multiples of 1,932 bits, so a sync starts at 9,660 and at 11,592. The
report gives no DVD8 frame start, only a dropout in the middle of a frame, so a lead-in of
558 bits places the frame 6,510 to 7,997 around it. The report gives no offset for the
drawn BD4 case either, which runs from -2 %. Besides the targets of the abrupt streams,
valid bits must resume within 300 bits of the end of every defect.

The framer judges each word by the state that the timing loop reached with the same word
(:doc:`units/framer`, Word kinds). A word is a holding word when the loop held on it, which
covers the defect, its post-guard and the few clean words before the defect that the loop
already holds on (11 bits in ``top_held_sync_hold_40_BD2``). A dropout that ends inside a
sync has that sync inserted in a holding word, which keeps ``aligned``, so the frame after
it closes without ``frame_error`` at its own sync and its bits leave after the post-guard.
A clean sync at d = 0 in holding words is held and accepted as in tracking words. The
clean words further ahead of a defect are tracking words, so a sync found there starts its
frame as usual. The 500-bit dropout holds the loop for less than the recommended ``hold_limit``
(:doc:`units/timing_loop`, Recommended settings), so the hold never expires and the loop
returns to TRACK.

==================================  =========  ===============================================
Name                                Row, seed  What it covers
==================================  =========  ===============================================
``top_abrupt_sync_end_ARC_vit``     ARC, 1     from +2 %, Viterbi, a dropout over bits 9,499
                                               to 9,678, ending 18 bits into the sync at 9,660
``top_abrupt_after_sync_BD4_vit``   BD4, 1     from -2 %, Viterbi, dropouts over 10,754 to
                                               10,783 and 11,675 to 11,691, the second 83 bits
                                               after the sync at 11,592
``top_abrupt_sync_end_263_BD4``     BD4, 2     from -2 %, threshold detector, a dropout over
                                               9,421 to 9,683, ending in the sync at 9,660
``top_abrupt_hold_500_DVD8``        DVD8, 2    from +2 %, threshold detector, a 500-bit
                                               dropout over 7,005 to 7,504 in mid-frame, which
                                               the defect detector reports from 7,004 to 7,547
==================================  =========  ===============================================

Asymmetry
~~~~~~~~~

The asymmetry streams run at 30 dB with a 0.4 % offset over 20,000 bits. Where the limit
equalizer is on, the clip level is 64 and the boost 64 (0.125). The DC step is added to
the ADC codes from the clock of the middle bit on, so it is 40 sample units at unity gain.
Besides the beat check and the lock, slip and silent-failure targets, ``gen_case.py``
records the model's baseline in every clock from 2,000 bits after the step (or after the
start), and ``measure.py`` checks it:

- after a DC step it stays within 4 sample units of its level before the step plus the
  step;
- without a step it stays within a band of 8 sample units, 4 on each side of its middle;
- the unerased output after lock carries no more DC than the transmitted bits, by at most
  0.01 in the fraction of ones of the NRZ level.

Each stream runs with the same row and seed under four names. ``top_asym_<stream>`` is
written with ``BASELINE_SHIFT`` 2 and ``CROSS_SHIFT`` 0 and ``_shift8`` with 8 and 0. The
registers store both as 8 and 6, so a ``_shift8`` test runs the same entry as its base
stream and neither runs without the crossing term. ``_cross`` uses the recommended 8 and 7,
and its DC steps need lock within 4,000 bits before the step (``step_lock_bits``) and TRACK
regained within 4,000 bits of it (``relock_bits``) in place of lock from the start of the
stream. ``_vit`` uses them too with the Viterbi selected, and needs no silent error, no slip and
lock within 4,000 bits (for a DC step, TRACK regained within 4,000 bits of the step,
``relock_bits``). It has no baseline or DC-content target. The DVD8 streams have no base
stream.

============================  ====  ====  ==================================================
Stream                        Row   Seed  What it covers
============================  ====  ====  ==================================================
``asym_pos_limit_BD2``        BD2   72    marks 10 % longer than spaces, limit equalizer on
``asym_neg_bypass_BD2``       BD2   73    marks 10 % shorter, limit equalizer bypassed
``asym_dc_step_limit_BD4``    BD4   74    a DC step of 10 ADC codes, limit equalizer on
``asym_pos_bypass_ARC``       ARC   75    marks 10 % longer, limit equalizer bypassed
``asym_neg_limit_ARC``        ARC   76    marks 10 % shorter, limit equalizer on
``asym_dc_step_bypass_ARC``   ARC   77    the DC step, limit equalizer bypassed
``asym_pos_bypass_DVD8``      DVD8  78    marks 10 % longer, limit equalizer bypassed
``asym_neg_bypass_DVD8``      DVD8  79    marks 10 % shorter, limit equalizer bypassed
``asym_dc_step_bypass_DVD8``  DVD8  80    the DC step, limit equalizer bypassed
============================  ====  ====  ==================================================

Operating point and lock quality
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The operating point of a target row is the SNR at which the bit-true Viterbi reaches a BER
of 1e-4 with ideal timing. These streams run over 20,000 bits with the Viterbi selected.
At that SNR the detector itself leaves isolated errors, so ``measure.py`` counts a silent
window only at 16 unflagged errors in 256 bits (``silent_burst`` in ``case.json``). With
ideal timing the model left at most 8 in any 256 bits, so 16 marks a loop fault. Their
targets are no slip, ``silent_failures`` = 0 and ``misframed_unflagged`` = 0, plus those
below. ``top_op_bd4_14db`` lies 3.6 dB above the operating point and keeps the window of
4. Its ``silent_errors`` may not exceed the errors of the bit-true Viterbi with ideal
timing on the same data and noise, which are 0 (``IDEAL_14DB_ERRORS`` in ``gen_case.py``
gives the command).

=============================  =========  ==============================================
Name                           Row, seed  Stimulus and targets
=============================  =========  ==============================================
``top_op_lock_DVD8``           DVD8, 110  10.96 dB, +2 % with 0.5 % modulation over
                                          50,000 bits, lock within 4,000 bits
``top_op_lock_BD4``            BD4, 111   the same at 10.41 dB
``top_op_lock_ARC``            ARC, 112   the same at 11.76 dB
``top_op_bd4_14db``            BD4, 113   14 dB with a 0.2 % offset, no lock target,
                                          ``silent_errors`` = 0
``top_op_dropout_<row>``       114 to     a ``top_op_lock_<row>`` stream with a 500-bit
                               116        dropout at bit 10,000 and the defect-recovery
                                          targets
``top_op_dc_step_DVD8``        DVD8, 100  a ``top_op_lock_DVD8`` stream with a DC step of
                                          40 sample units at bit 10,000, lock before the
                                          step and within 4,000 bits after it
=============================  =========  ==============================================

The lock-quality streams run at 30 dB with a 0.4 % offset and need no silent error and no
slip. Each runs with the threshold detector (``_thr``) and with the Viterbi (``_vit``).

==================================  =========  ===========================================
Name                                Row, seed  Stimulus and targets
==================================  =========  ===========================================
``top_lqc_baseline20_<detector>``   ARC, 117   a step of 5 ADC codes at bit 10,000 with
                                               the baseline frozen by ``ADAPT_CTRL`` 200
                                               bits earlier, so it stays 20 sample units
                                               off to the end
``top_lqc_dc_step_<detector>``      DVD8, 118  a DC step of 40 sample units at bit 10,000
                                               that the baseline loop must follow, TRACK
                                               within 4,000 bits of the step
==================================  =========  ===========================================

Silent failures
~~~~~~~~~~~~~~~

These streams carry the targets ``silent_failures`` = 0 and ``misframed_unflagged`` = 0
besides their own. ``measure.py`` counts every bit of a frame whose last word carries
``frame_error`` as erased.

=========================  =========  ======================================================
Name                       Row, seed  What it covers
=========================  =========  ======================================================
``top_false_match_BD4``    BD4, 90    an exact copy of the sync in the data, 400 bits after
                                      the loop enters TRACK, with the real syncs before it
                                      broken, so the copy is the first match in TRACK and
                                      must leave erased
``top_false_match_ARC``    ARC, 91    the same on the archive row
``top_dropout_sync_CD24``  CD24, 92   a 500-bit dropout centred on a sync, which the
                                      flywheel bridges, with the defect-recovery targets
``top_dropout_sync_DVD8``  DVD8, 93   the same on DVD
``top_dropout_sync_BD4``   BD4, 94    the same on BD
``top_dropout_sync_ARC``   ARC, 95    the same on the archive row
``top_train_DVD4``         DVD4, 3    a rate step of 1 % in TRACK at bit 9,000 and twelve
                                      34-bit dropouts 384 bits apart from 40 bits after it,
                                      so every loss window touches a defect, with no
                                      unflagged wrong bit and no silent failure
``top_train_3_DVD4_3``     DVD4, 3    the same with a step of 0.3 %, whose stream ends
                                      inside a frame opened after the relock, so its
                                      unerased bits are counted as ``open_bits``
``top_train_3_DVD4_7``     DVD4, 7    the same step, where the loop loses lock in the
                                      train and frames again 4 bits away, which is no
                                      slip because frame lock was lost between
=========================  =========  ======================================================

Monitor, error injection and switch pairs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests program the monitor during the stream, and their read-back covers what they
program. The capture window is read up to two words past ``COUNT`` (or with one refused
read while the capture still runs), only both valid bits of ``QM_STATUS`` are compared,
and the read-back ends with five accesses that always answer ``PSLVERR``.
``dv/model/monitor_case.py`` places the monitor writes at least 8 clocks from every other
timed write, and its ``--jitter-edge`` option moves the last ``QM_CTRL`` write next to
phase errors to show that the top level delivers each error in the model's clock.
``dv/model/inject.py`` damages the ADC stream of a clean case, and
``dv/model/switch_case.py`` writes the switch pairs.

===============================  =====  ============================================================
Name                             Row    What it covers
===============================  =====  ============================================================
``top_qmon_hist_clean``          DVD4   d = 2 histograms, jitter over 2^7 errors, margin over 2^8
                                        words, tap 4 captured around a soft trigger with 300 words
                                        before it
``top_qmon_hist_noisy``          CD24   noisy histograms, jitter over 2^5 errors with a ``CLEAR`` at
                                        40 % in a clock with a phase error at the monitor, tap 2
                                        captured, 50 % ``tready``
``top_qmon_jitter_noisy``        ARC    jitter over 2^4 errors, a restart to 2^8 at 30 % and a
                                        ``CLEAR`` back to 2^4 at 70 % between errors in two adjacent
                                        clocks
``top_qmon_window_busy``         BD4    capture armed on the slip trigger on a clean stream, so the
                                        window read is refused, jitter over 2^6 errors
``top_qmon_stop``                DVD8   capture of tap 1 ended by ``STOP`` before any trigger
``top_qmon_tap<t>_trigger<g>``   below  tap t captured with trigger g, 768 words before it, armed at
                                        20 % of the stream
``top_err_pinned``               BD4    pinned codes reach ``CNT_ADC_CLIP`` and ``ADC_CLIP``
``top_err_clip``                 BD4    40 single codes forced to 0 or 255 in TRACK
``top_err_flip``                 DVD4   12 pairs of samples mirrored about mid-scale, reaching
                                        ``CNT_RLL_CORR``
``top_err_stuck_valid``          DVD8   ``adc_valid_i`` low for 3,000 clocks in TRACK while the
                                        codes toggle, no silent error after it
``top_err_overflow``             ARC    ``tready`` low for 400 and 700 clocks,
                                        ``CNT_FIFO_OVERFLOW``, ``FIFO_OVERFLOW`` and the
                                        discontinuity flag, no silent error
``top_err_sync_miss``            DVD8   a damaged sync reaches ``CNT_SYNC_INSERTED`` and
                                        ``SYNC_INSERTED``
``top_err_slip_early``           BD4    a slip reaches ``CNT_SLIP`` and ``SLIP`` and triggers a
                                        capture of tap 4
``top_err_dropout``              DVD8   a 500-bit dropout reaches ``CNT_DEFECT``, ``DEFECT_START``
                                        and ``DEFECT_END``, triggers a capture, defect-recovery
                                        targets
``top_soft_reset_first_access``  BD4    soft reset under traffic with the capture armed by a write
                                        in the first clock after ``DP_RESET`` falls
``top_switch_pair_<a>_<b>``      a, b   switches from a to b and back two frames later, Viterbi
                                        feeding the framer, 60 % ``tready``, ``check_case.py``
===============================  =====  ============================================================

Triggers 0 and 3 run on a clean BD4 stream and a ``slip_early`` stream. Triggers 1 and 2
run on the DVD8 dropout stream, and a soft trigger at 90 % stands behind each event
trigger so that the capture completes either way. No stream of the suite loses lock, so
trigger 2 only shows that no other event fires it. The error-injection tests run
``measure.py`` where the specification flags the damage (overflow, stuck valid, sync, slip
and dropout). Clipped codes and mirrored samples in TRACK are flagged by no rule, so those
tests check the counters and the beats only.

Target runs
~~~~~~~~~~~

The lock tests run the ``lock`` (+2 %) or ``lock_slow`` (-2 %) scenario with 0.5 %
sinusoidal rate modulation over 50,000 bits. They are checked beat for beat and then need
lock within 4,000 channel bits and no cycle slip after it. The defect targets run a
``dropout`` stream with a 500-bit dropout from bit 8,000 on the highest and lowest rate of
every format.

=======================  =========  ============================================================
Run                      Bits       Tests
=======================  =========  ============================================================
``make test`` (CI)       60,000     ``top_lock_CD8_ci``, ``top_lock_slow_DVD8_ci``,
                                    ``top_lock_slow_BD1_ci``, ``top_lock_ARC_ci``
``make test`` (CI)       20,000     ``top_lock_short_BD2_30``, ``top_lock_short_BD4_35``,
                                    ``top_lock_short_ARC_33``
``make test`` (CI)       4,000      ``top_lock_noise_ARC_97``, ARC from +2 % with 0.4 ADC
                                    codes of noise, no loss of lock (``CNT_LOCK_LOST`` 0)
``make test`` (CI)       stream     ``top_qmon_tap<t>_trigger<g>`` for (0, 0), (1, 1), (3, 3)
                                    and (4, 2), and the switch pairs BD4 with DVD8, CD24 with
                                    BD2 and a target switch on ARC
``make targets``         1,000,000  ``top_lock_<row>_full`` and ``top_lock_slow_<row>_full`` for
                                    every row of the rate table, seed 30
``make targets``         20,000     the slowest seed of every row and sign in ``make
                                    targets-lock-seeds`` and nine more of its streams:
                                    ``top_lock_short_<row>_<seed>`` and
                                    ``top_lock_slow_short_<row>_<seed>``, 28 tests
``make targets``         20,000     every stream of ``make targets-sweep`` that fails it:
                                    ``top_sweep_<row>_<condition>_<step>_<seed>``
``make targets-defect``  16,000     ``top_defect_target_<row>`` for CD1, CD24, DVD1, DVD8, BD1,
                                    BD4 and ARC (seeds 60 to 66), also run by ``make targets``
``make targets``         stream     the other 16 capture pairs, every other switch pair of one
                                    decimation and a target switch on every other row
``make targets``         200,000    ``top_asym_dc_step_bypass_ARC_shift8_long`` and
                                    ``top_asym_dc_step_bypass_ARC_cross_long``
``make targets``         400,000    ``top_asym_dc_step_bypass_DVD8_cross_long``
``make targets-short``   16,000 to  ``top_abrupt_*`` outside CI (`Short defects with abrupt
                         36,000     edges`_), also run by ``make targets``
=======================  =========  ============================================================

``make targets`` also runs ``make targets-accuracy`` (the accuracy curves and sweeps of
:doc:`accuracy`), ``make targets-lock-seeds``, ``make targets-lock-seeds-no-reinit`` and
``make targets-sweep``, all on the model. ``make targets-model`` runs the million-bit lock
rows on the model alone at ``LOCK_SEEDS`` (30 and 31 by default). For an unflagged wrong
bit of those rows, ``make model-noise-<scenario>_<row>_<seed>`` decides whether noise
explains it (:doc:`accuracy`, Noise errors of the threshold detector). The Makefile
defines it for the bits found so far.

Known failures
--------------

``make test`` runs every test through ``dv/scripts/run_suite.sh``. Each step that judges
a test adds a line to the test's verdict file with the checks it failed: the testbench
(``model_compare`` for a beat or register read that differs from the model, ``watchdog``,
``assertion``, or ``testbench`` for any other failure), and ``measure.py`` or
``check_case.py`` with the names of the ``case.json`` targets that were missed. A test in
``dv/known_failures.txt`` counts as a known failure only if every check it failed is named
in the second column of its line. These checks cannot be waived, so a listed test that
fails one of them fails CI:

* the testbench checks above;
* ``slips``, ``misframed``, ``misframed_unflagged`` and ``unaligned_bits``;
* ``defect_slips``, ``lost_bits`` and ``duplicated_bits``.

The checks of unflagged wrong bits (``silent_errors``, ``defect_silent_errors``,
``silent_windows`` and ``silent_failures``) are waived only where a line names them, so that
a test that finds such bits stays in the suite. The README lists every such line among its
known issues as a test that sends unflagged wrong bits.

A test that fails with no verdict naming a failed check (a crash, a build error, a time-out
or a missing file) also fails. ``make targets`` and ``make targets-model`` run their tests
through make alone, so for them the list only records the known failures.

Results
-------

In a local run of ``make ci`` on this release ``make test`` ran 333 tests. 311 passed, and
its 22 known failures failed only on the targets that their lines waive (``lock_bits``,
``baseline_error``, ``dc_excess`` or ``defect_resume_bits``, and for
``top_abrupt_dropout_ARC_thr_n05_303`` the unflagged-bit checks its line names). The known-failure
list also holds streams of ``make targets`` and ``make targets-model``: the long archive
DC step at ``CROSS_SHIFT`` 0, the ``top_sweep_*`` streams (:doc:`accuracy`) and the four
million-bit archive lock streams, whose noise pairs are ``silent_errors`` and waive
nothing. Every top-level stream of ``make test`` matched the model beat for beat, the
known failures included. In the same run all 39 SymbiYosys jobs of ``make formal`` passed
(the proofs are on the unit pages). ``make coverage`` and ``make mutants`` are on
:doc:`coverage` and :doc:`mutants`.

Every ``top_op_lock_*`` and ``top_op_dropout_*`` test and ``top_op_dc_step_DVD8`` are
known failures, because the timing loop does not lock at the operating point (design
review OP-1). So are the ``_vit`` stream of short marks on the archive row and the other
asymmetry streams that miss their lock or baseline target. None of them leaves an
unflagged wrong bit.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``make test``, defect recovery (``top_dropout_BD2``, ``top_dropout_DVD8``,
       ``top_bright_BD4``, ``top_dropout_sync_*``)
     - all seven match the model beat for beat and meet their targets (resume within 300
       bits, no slip, no unflagged error). Output resumes 88 to 151 bits after a dropout
       (:doc:`model`, Lock and defect streams) and 123 bits after the bright defect of
       ``top_bright_BD4``, which locks at 959 bits.
   * - ``make test``, other streams near the defect detector (``top_defect_short_BD2``,
       ``top_dropout_short_BD2``, ``top_bright_short_BD4``, ``top_defect_acquire_BD2``,
       ``top_train_DVD4``, ``top_op_bd4_14db``, the four ``top_lock_*_ci``, the four
       ``top_lqc_dc_step_*`` and ``top_lqc_baseline20_*``, and
       ``top_asym_dc_step_bypass_ARC_cross`` and ``_vit``)
     - all 16 match the model beat for beat, with no slip and no unflagged error, and 14
       pass. ``top_asym_dc_step_bypass_ARC_cross`` locks at 1,032 bits and keeps the lock
       through the DC step, but no bit of it leaves unflagged, so its DC check has nothing
       to measure. It is a known failure on ``dc_excess``, and the cause has not been
       traced. ``top_defect_acquire_BD2`` is unerased 2,487 bits after its dropout,
       because the sync at 1,252, which ends in words that the loop processed before
       TRACK, starts framing once it resolves in a tracking word (:doc:`units/framer`,
       Neighbours). ``top_dropout_short_BD2`` passes, and its 7-bit dropout at bit 5,900
       is flagged now that the noise gate counts near misses.
   * - ``make test``, false first match (``top_false_match_*``)
     - every frame framed on the false match erased or flagged, no unflagged error
   * - ``make targets-defect``
     - not run on the current design. In its last run all seven rows matched the model
       beat for beat and passed. Output resumed 76 to 101 bits
       after the dropout (CD1 101, CD24 89, DVD1 89, DVD8 77, BD1 76, BD4 81, ARC 78), with
       no slip and no unflagged error.
   * - ``make targets``, capture and switch pairs
     - not run on the current design. In their last run all 16 capture pairs passed with
       every register read equal to the model, all 16 switch pairs matched the model beat
       for beat, and ``check_case.py`` found no bit lost or duplicated at any switch, the
       two pairs with CD1 included.
   * - ``make targets``, slowest lock streams (``top_lock_short_*``,
       ``top_lock_slow_short_*``)
     - not run on the current design. In their last run all 28 matched the model beat
       for beat with no slip and no unflagged error, and ``top_lock_slow_short_CD24_38``
       (no lock), ``top_lock_short_ARC_39`` (lock at 19,031 bits) and
       ``top_lock_slow_short_CD8_35`` (7,109 bits) failed as listed, after a loss of lock
       and a full re-init (:doc:`accuracy`, Lock time on every seed).
   * - ``make targets``, silent-failure sweep streams (``top_sweep_*``)
     - run through ``dv/scripts/run_suite.sh`` on an earlier design: all 49 matched the
       model beat for beat, 17 passed, 29 failed only their lock targets, and three failed
       ``misframed`` as well (one frame each, sent erased or under ``frame_error``). None
       sent an unflagged wrong bit or a misframed frame with unflagged bits. These streams
       now take ``misframed_unflagged`` in place of ``misframed`` (:doc:`accuracy`,
       Silent-failure sweep), and on the current design those three
       (``top_sweep_CD1_minus_p3_100``, ``top_sweep_CD8_plus_0_102`` and
       ``top_sweep_CD8_dc_0_101``) fail only ``lock_bits``.
   * - ``make test``, short abrupt defects (the seven ``top_abrupt_*`` tests of CI)
     - all seven match the model beat for beat and six pass. In ``top_abrupt_dropout_9_BD4``
       the dropout is erased and no wrong bit leaves unflagged.
       ``top_abrupt_dropout_ARC_thr_n05_303`` sends 2 unflagged wrong bits at a 6-bit
       dropout that the detector does not report. Five of its samples in a row are
       low-lying (within 56 of S), but they step by 27 to 84 from one to the next, so no
       three of them are flat, and only one is quiet or near. It is a known failure that
       the list cannot waive.
   * - ``make test``, defects beside a sync and the hold limit (the four tests of
       `Defects beside a sync and the hold limit`_)
     - not run on the RTL. On the model all four meet their targets. Valid bits resume 80
       to 178 bits after every defect, with no slip and no unflagged wrong bit.
   * - ``make targets-short``
     - all 41 match the model beat for beat and 38 pass, with no slip.
       ``top_abrupt_dropout_ARC_vit_n05_256``, ``top_abrupt_dropout_ARC_vit_n15_258`` and
       ``top_abrupt_mixed_DVD4_vit_n05_215`` send 8, 6 and 2 unflagged wrong bits at
       dropouts of 4 and 5 bits that the detector does not report. Their samples step by
       more than 16 or lie outside the low-lying band, as the known-failure lines give
       them. The resume distance is
       no target here. Output resumes within 300 bits of every defect in 20 of the 48
       streams of both runs, and up to 6,589 bits after a defect in the others. In the seven
       streams examined, the frame that holds such a defect either closes with
       ``frame_error`` or stays erased from the defect to its end. In
       ``top_abrupt_mixed_BD2_vit_n15_208`` and ``top_abrupt_mixed_DVD8_thr_n05_217`` the
       flagged frames close on a sync that the flywheel inserted near a defect. ``make
       resume-short`` lists every defect with what erases the bits after its post-guard.
       Skipped windows of the lock-quality check hold back most of the late ones, and
       ``frame_error`` on the frame before a defect over or just after a sync the rest of
       the isolated ones (README, Known issues).
   * - ``make targets``, long DC-step streams
     - not run on the current design. In their last run
       ``top_asym_dc_step_bypass_ARC_cross_long`` and
       ``top_asym_dc_step_bypass_DVD8_cross_long`` passed (lock at 788 and 448 bits,
       baseline 3.6 and 3.5 units off, no unflagged error), and
       ``top_asym_dc_step_bypass_ARC_shift8_long`` failed as listed (baseline 5.5 units off,
       no unflagged error).
   * - ``make defect-sweep``, the 500-bit defect streams at both points and the short
       defects (the envelope statistics and the clean envelope minima were not run)
     - no 500-bit dropout or bright defect leaves an unflagged wrong bit in 192 streams.
       At 0.5 code and 26 dB every short defect is seen with no unflagged bit, and the
       six clean 26 dB streams of ARC gain 13 false defect starts, which fails the sweep.
       At the operating point the CD8 and BD1 streams let 30 and 38 unflagged wrong bits
       out of short defects they miss (:doc:`units/defect`, Short defects).

The million-bit lock rows of ``make targets`` were not run on this release. ``make
targets-model`` ran them on the model alone (:doc:`model`, Lock target over one million
bits).
