# Stanwood-PRML

Stanwood-PRML is a multi-format PRML read channel for optical storage, written in
SystemVerilog for one 80 MHz clock on IHP SG13G2. It takes four 8-bit ADC samples per
clock, recovers timing by interpolation, detects bits with an adaptive six-state Viterbi
detector or a threshold detector with RLL correction, flags defects for the ECC, frames
the bits on the disc's sync patterns and delivers up to 300 Mb/s of channel bits on a
32-bit AXI4-Stream with per-bit erasure flags. Control and status use APB4 with one
interrupt.

```
            +-----------+   +-------------------+   +--------------+   +-------------+
 ADC 4x8 -->| front end |-->| interpolator, NCO |-->| baseline and |-->| threshold   |--+
            | gain, D,  |   | and compactor     |   | limit eq.    |   | detector,   |  |
            | 15-tap FIR|   +-------------------+   +--------------+   | RLL, delay  |  |
            +-----------+     ^ period, kick   |         |              +-------------+  |
                              |                |         v                 |  bits        |
                      +-------------+          |   +-----------+   +----------+           |
                      | timing loop |<---------+   | adaptive  |-->| adaptive |---+       |
                      | FD, PD, PI, |<-- bits ------| equalizer |   | Viterbi  |   |       |
                      | lock FSM    |<-- syncs --+  +-----------+   +----------+   v       v
                      +-------------+            |                          +------------------+
                             ^ hold              |                          | detector select, |
                      +-------------+            +--------------------------| defect erasures, |
                      | defect      |-- freeze, erasures ------------------>| sync and framer, |
                      | detector    |                                       | packer           |
                      +-------------+                                       +------------------+
                      | lock-quality|-- window verdicts -------------------------->^
                      | check       |-- re-init of taps, levels, baseline
                      +-------------+
                                                                                   |
 APB4 <--> registers, mode tables, quality monitor, capture buffer, interrupt      v
                                                    AXI4-Stream <-- output FIFO <--+
```

## Features

- Four samples per clock at 320 MS/s, decimation by 1, 2, 4 or 8, digital gain, offset
  and a programmable 15-tap FIR.
- An NCO that accumulates time in samples with a 24-bit period (19 fraction bits), four
  parabolic interpolators on bit slots and a loss-free compactor into dense words of
  four samples. A frame-boundary switch places bit B by the sampling positions of both
  targets, so rate and target changes lose and repeat no bit.
- Timing loop with a two-stage frequency detector (run-length violations, then frame
  length, with an acquisition detector for the DVD sync's long run pair), a
  target-aware zero-crossing phase detector, a proportional-integral filter with separate
  acquisition and tracking gains, and a FREQ_ACQ, PHASE_ACQ, TRACK, HOLD, HOLD_EXPIRED
  state machine that coasts through defects and relocks on its own. HOLD returns to the
  state it interrupted, a lock window must pass with a margin, the loss windows count
  only the words outside defects and their guards and stretch across them, and an
  acquisition that makes no progress within `ACQ_TIMEOUT` bits of its start or of its
  first frame measurement restarts from the nominal period with every adaptive loop
  re-initialized.
- Baseline loop driven by the running digital sum of the decided bits once the timing loop
  has left frequency acquisition and, once it tracks, by the signal's value at each zero
  crossing, and a bypassable limit equalizer for d = 1 codes.
- Threshold detector for PR(a,b,a) and PR(a,b,b,a) with the RLL-based bit correction
  of "A Robust PRML Read Channel with Digital Timing Recovery for Multi-Format Optical
  Disc" (ISCAS 2006) for d = 1 and d = 2.
- Four-wide 11-tap adaptive equalizer with power-of-two LMS, freeze and leak.
- Six-state adaptive Viterbi detector serving both targets from one trellis, four steps
  per clock by lookahead, modulo path metrics, 48-step register-exchange survivors and
  ten adaptive reference levels.
- Defect detector with envelope followers for dropouts and bright defects and a word test
  that judges every sample against a slow reference for defects of a few bits, behind a
  noise gate that counts near misses outside defects, flags with hysteresis, freeze of every adaptive loop, and erasures with programmable guards whose
  pre-guard covers the detection latency. A later defect never shortens the post-guard
  still owed to an earlier one.
- Framer with four correlators, error tolerance, a neighbour rule against false matches,
  a sync window, a flywheel that runs through HOLD, a kind for every word (acquisition,
  holding or tracking) that travels with it from the timing loop, slip realignment and conversion of
  decided levels to transitions. Bits stay erased after framing starts until a sync is
  found at the flywheel position, and a frame that the flywheel cannot prove aligned at
  both ends (a sync missed, inserted, slipped or with a neighbour match at either end)
  carries a frame error flag on its last word.
- Lock-quality check over windows of 8 to 32 words on the residuals of the selected
  detector: the Viterbi branch error against its adapted levels, or with the threshold
  detector the zero-crossing values of its decided transitions and the equalizer's LMS
  error, plus the mean phase error and the raw run-length violations. A failing window is
  erased in the framer's delay line, and bits stay erased after a relock until the
  residuals have settled. After every load or re-init the check only erases for a settle
  time of 512 words, then a failure reloads the equalizer taps and Viterbi levels, and the
  next one restarts acquisition once. A loss of lock restarts every adaptive loop.
- Safe settings: fields that could cause a silent failure are clamped at write (among
  them `BASELINE_SHIFT`, `CROSS_SHIFT`, `MEAN_LIMIT`, the equalizer's `MU_SHIFT`, the
  defect detector's decay, level, hysteresis and guards, the tracking gain `KP_TRACK`, the
  loss-test limits and `ACQ_TIMEOUT`), and a
  switch to an entry outside a joint safe region (sync tolerance against care bits,
  violation limit against the window, Viterbi target levels) is refused with `PSLVERR` and a status bit.
- Quality monitor with jitter and margin averages, run-length histograms, counters and a
  1024 x 32 capture buffer on the IHP SG13G2 single-port RAM macro.
- Four mode tables with working copies that switch at a frame boundary or on command.
- A 16-entry output FIFO that never stalls the channel and flags every loss.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, each with a `.f` file list; `rtl/top/sw_prml_top.f` builds the block |
| `dv/` | unit testbenches, the top-level testbench, proofs, the bit-true model, mutants |
| `doc/` | interface, datapath and unit specifications, test plan, review, results |
| `syn/` | elaboration, synthesis and layout scripts with the SDC |
| `sw/include/` | C register header |

## Running

The test command is `make ci`, which `.ci/run` calls after installing SciPy and pytest.
It runs `lint`, `elab`, `test`, `model`, `formal`, `mutants` and `coverage`. Under `make ci`
the tests of `make test` run once, built with coverage in `build/coverage`, and `make
coverage` merges the data they wrote. A local run of `.ci/run` on commit 01032b4, the RTL of this release, from a clean clone
with an empty HOME, on eight cores shared with three layout jobs and a synthesis of the
whole block, passed every target in 71 minutes. Only scripts and documents changed
after it. Every
target runs from the repository root and writes to `build/`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every file list |
| `make elab` | Yosys reads the whole design and fails on a latch, loop, undriven or multiply driven net |
| `make test` | unit and top-level tests, fixed seeds, assertions on, random initial state |
| `make model` | tests of the bit-true model, the channel generator and the accuracy subset |
| `make formal` | every SymbiYosys proof |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each against its test |
| `make coverage` | line and branch coverage of the RTL from the tests' own coverage data (run alone, it runs the suite with coverage first) |
| `make targets` | lock, defect-recovery, switch, capture and accuracy targets at full length, the lock sweep over seeds and the silent-failure sweep (outside CI) |
| `make targets-lock-seeds` | lock time at every row from both signs of a 2 % offset on seeds 30 to 39, on the model (outside CI) |
| `make targets-lock-seeds-archive` | lock time of 200 archive streams per sign of a 2 % offset at 0.5 code and at 26 dB, on the model (outside CI) |
| `make hold-spans` | the held span of 500-bit defects on every row against the recommended `HOLD_LIMIT`, on the model (outside CI) |
| `make targets-sweep` | silent-failure sweep of the model over rows, SNR, offsets, marks, DC steps and defects (outside CI) |
| `make defect-sweep` | defects seen and unflagged wrong bits inside them at each operating point and 3 dB above, short defects with ramps and with abrupt edges, trains of short defects, and false starts on clean streams, on the model (outside CI) |
| `make targets-short` | 55 top-level streams of short defects with abrupt edges on seven rows, both detectors, 0.5 and 1.5 codes, 14 of them trains 100 to 500 bits apart (outside CI, part of `make targets`) |
| `make resume-short` | bits from the end of each defect of the 71 short-defect streams of `make test` and `make targets-short` to the first unflagged bit, and what erases the bits after the post-guard, on the model (outside CI) |
| `make targets-train` | a rate step of 0.3, 0.6 or 1 % in TRACK followed by twelve 34-bit dropouts, DVD4, seeds 1 to 12, on the model (outside CI, part of `make targets`) |
| `make synth` | synthesis of the whole block, the flow's floorplan step, `repair_design` and `repair_timing`, and slow-corner timing (outside CI) |
| `make synth-units` | the same for every unit alone (outside CI) |
| `make synth-place` | the flow's placement and post-placement repair for the units that miss before placement, timed at the slow corner (outside CI) |
| `make pnr` | layout of every unit alone, largest first, `PNR_JOBS` (2) at a time, failing if any unit misses (outside CI) |
| `make gate` | the whole block's synthesized netlist from X in Icarus, and the register tests and six stream tests on it in Verilator (outside CI, after `make synth`) |
| `make gate-units` | the reset check from X on the netlist of every unit in `GATE_UNITS` (the 13 units of `SYNTH_UNITS`), each followed by the same run without the first reset, which must show unknown control outputs (outside CI, after their synthesis) |

Tools: Verilator 5.052, Icarus Verilog 13, slang, Yosys 0.69 with the slang front end,
SymbiYosys, eqy, Python 3.11 with NumPy and SciPy, and OpenROAD-flow-scripts with the
IHP SG13G2 kit.

## Measured results

Each figure names the make target that measured it. Every output beat of the RTL, and every
register read back at the end of a stream, matched the bit-true model before `measure.py`
or `check_case.py` judged it. Lock time is the bit from which the timing loop stays in
TRACK and its decisions stay aligned with the transmitted bits. The first unflagged bit
comes later, because framing confirmation erases up to two frames after lock and the
lock-quality check erases its settling windows. On streams with long or short marks every
mark is 0.125 bit longer or shorter, 1/16 bit at each edge, and the lock and
silent-failure figures are stated for asymmetry up to that amount (asymmetry page,
Choosing the shifts).

| Figure | Target | Result | Make target |
|---|---|---|---|
| Lock from 2 %, 60,000-bit streams with 0.5 % modulation, CD8, DVD8 (-2 %), BD1 (-2 %), ARC | 4,000 bits | 814, 759, 521 and 1,218 bits, no slip, no unflagged error; the output stays unerased from bits 1,847, 3,154 and 4,082 on the first three, and from bit 47,242 on the archive stream, whose last erasure comes from a defect start on clean data (Known issues, false defect starts) | `make test` (`top_lock_*_ci`) |
| Lock on the three seeds that once locked late, BD2 seed 30, BD4 seed 35, ARC seed 33 | 4,000 bits | 753, 838 and 1,338 bits, no slip, no unflagged error | `make test` (`top_lock_short_*`) |
| Lock on every row, both signs of a 2 % offset, seeds 30 to 39 with the starting phase varied (200 streams of 20,000 bits at 26 dB) | 4,000 bits, no slip, no unflagged wrong bit | all 200 within 4,000 bits, worst 3,273 bits (ARC -2 %, seed 32) and at most 1,453 on the other rows, no slip, no unflagged wrong bit, on the model | `make targets-lock-seeds` |
| Lock on the archive row from +2 % and -2 % with 0.5 % modulation, 200 seeds per sign at 0.5 code (long runs at about +/-272 units) and 200 at 26 dB, 8,000 bits, on the model | 4,000 bits | all 800 within 4,000 bits with the archive row's `FD1_SHIFT` of 15, worst 3,894 bits (+2 %, 26 dB) and 3,841 (-2 %, 26 dB), 2,901 and 3,057 at 0.5 code, medians 1,196 to 1,306, no loss of lock. At 0.4 code from +2 % on the RTL, `top_lock_noise_ARC_97`, `_154` and `_263` lock at 861, 1,562 and 1,894 bits with no loss of lock | `make targets-lock-seeds-archive`, `make test` (`top_lock_noise_ARC_*`) |
| No slip over one million bits from 2 %, every row, both signs, seeds 30 and 31, on the model | no slip, no unflagged wrong bit | no slip in any of the 40 streams, lock at 627 to 1,788 bits; one pair of wrong bits from noise in each of the four archive streams with the threshold detector (Known issues), none elsewhere; run on the model before the violation split, the verdict queue and the new dropout levels | `make targets-model` |
| Lock with the Viterbi selected, ARC | 4,000 bits, no unflagged error | 1,081 bits, no unflagged error | `make test` (`top_vit_lock_ARC`) |
| Lock at the operating point with the Viterbi selected, DVD8 10.96 dB, BD4 10.41 dB, ARC 11.76 dB, from +2 % | 4,000 bits, no slip, no silent failure | no lock in 20,000 bits on any of the three, every bit erased, no unflagged bit (known failures) | `make test` (`top_op_lock_*`) |
| BD4 at 14 dB with a 0.2 % offset, the Viterbi selected | no silent failure, no more unflagged wrong bits than the Viterbi with ideal timing leaves on the same stream (0) | lock at 2,911 bits, no slip, no unflagged wrong bit | `make test` (`top_op_bd4_14db`) |
| Silent-failure sweep with the Viterbi selected, every row, offsets, marks, DC steps and defects from 3 dB below the operating point to no noise (360 streams on the full grid, 510 on the reduced grid over three seeds) | no slip, no misframed or wrong bit unflagged | no slip, no unflagged wrong bit inside a defect, and none elsewhere when traced window by window; at the operating point only 3 of 80 full-grid streams lock within 4,000 bits (run before the violation split, the verdict queue and the new dropout levels) | `make targets-sweep` |
| Silent-failure sweep on the final model, reduced grid, one seed (170 streams, every row, offsets, marks, DC steps and defects from 3 dB below the operating point to no noise) | no slip, no misframed or wrong bit unflagged | no slip and no unflagged wrong bit in any stream; one stream (CD24 at zero offset at the operating point, never locked) counts 2 misframed frames by the sweep's rules, not traced; 70 streams at or above the operating point lock late or never | `make targets-sweep SWEEP_GRID=reduced` |
| Defect recovery, 500-bit dropout (BD2, DVD8), bright defect (BD4), 500-bit dropout over a sync (CD24, DVD8, BD4, ARC) | no slip, valid bits within 300 bits, every wrong bit erased | resume after 88 to 151 bits, no slip, no unflagged error | `make test` (`top_dropout_*`, `top_bright_BD4`, `top_dropout_sync_*`) |
| Defects beside a sync and a 500-bit dropout at the recommended hold limit: a dropout ending 18 bits into a sync (ARC, Viterbi), two dropouts the second 83 bits after a sync (BD4, Viterbi), a dropout ending in a sync (BD4), a 500-bit dropout in mid-frame (DVD8), and a held sync resolved in holding words with dropouts 40 and 110 bits after it (BD2) | no slip, valid bits within 300 bits, every wrong bit erased | resume after 175, 92, 168, 178, 176 and 106 bits, no slip, no unflagged error | `make test` (`top_abrupt_sync_end_*`, `top_abrupt_after_sync_BD4_vit`, `top_abrupt_hold_500_DVD8`, `top_held_sync_hold_*`) |
| Held span of 500-bit dropouts, lifts and bright defects with abrupt and 8-bit edges, every row, both signs of 2 %, both detectors, seeds 1 to 8, on the model | below the recommended `HOLD_LIMIT` | worst 592 bits on CD, 624 on DVD, 584 on BD and 580 on ARC, against limits of 640, 672, 640 and 640 | `make hold-spans` |
| Defect recovery at every format's highest and lowest rate, 500-bit dropout after lock (CD1, CD24, DVD1, DVD8, BD1, BD4, ARC) | no slip, valid bits within 300 bits, every wrong bit erased | resume after 76 to 101 bits, no slip, no unflagged error, every beat identical to the model; run before the violation split, the verdict queue and the new dropout levels | `make targets-defect` |
| Defects on the model at each row's operating point and 3 dB above (96 dropout and bright streams of 500 bits) | every defect seen, no unflagged wrong bit inside it | no unflagged wrong bit in any of the 96 streams (defect page, Results on the model) | `make defect-sweep` |
| Dropout during acquisition, BD2 | unerased output within 4,000 bits of its end, no unflagged error | lock at 1,311 bits, no slip, no unflagged error, output unerased 2,487 bits after the dropout | `make test` (`top_defect_acquire_BD2`) |
| Short defects after lock: one 9-bit dropout (BD2, Viterbi selected), 20 dropouts of 4 to 23 bits (BD2), 20 bright defects of 4 to 30 bits (BD4), all with 8-bit ramps | every wrong bit inside a defect erased | every defect flagged, no unflagged wrong bit, no slip | `make test` (`top_defect_short_BD2`, `top_dropout_short_BD2`, `top_bright_short_BD4`) |
| Short defects with abrupt edges after lock from 2 %: the 9-bit BD4 dropout over bits 12,251 to 12,259 (threshold detector, 0.5 code), and streams of 16 to 20 dropouts, lifts of 480 units or both, 700 to 1,500 bits apart | every wrong bit inside a defect erased | all 7 pass with no unflagged wrong bit; `top_abrupt_dropout_ARC_thr_n05_303`, which the word test misses, is erased by the lock-quality check's residual bursts | `make test` (`top_abrupt_*`) |
| Trains of short defects with abrupt edges, 100 to 500 bits apart: the reported DVD4 train of twelve dropouts (Viterbi selected), twenty lifts on BD4 around the reported 8-bit one, and one drawn train per row on BD1, BD2, BD4, DVD4, DVD8, CD8 and CD24 with either detector at 0.5 code | every wrong bit inside a defect erased | all 16 pass, every defect flagged, no unflagged wrong bit, no slip | `make test` (`top_abrupt_train_12_DVD4_vit`, `top_abrupt_lift_20_BD4`), `make targets-short` (`top_abrupt_train_*`) |
| Clean streams read from the first clock after `CTRL.DP_RESET` is released (DVD8 at 0.6 code, BD4 at 0.5, CD24 at 1.5) | no defect counted | `CNT_DEFECT` 0 and no `DEFECT_START` on all three | `make test` (`top_reset_clean_*`) |
| Short defects that the word test misses, drawn to match field reports: an 11-bit lift over a space on CD24 (-2 %, Viterbi selected, 1.5 codes), a 4-bit abrupt archive dropout (-2 %, threshold detector, 0.5 code) and a 4-bit archive dropout with ramps of 8 (+2 %, Viterbi selected, 1.5 codes) | every wrong bit erased, valid bits within 300 bits | no unflagged wrong bit in any, each sent 2 to 6 before the residual bursts; lock at 686, 1,181 and 1,199 bits, worst resume 158, 183 and 180 bits | `make test` (`top_short_*`) |
| Clean DVD4 streams (-2 %, threshold detector, 0.5 code) with a `SWITCH_NOW` to the row's own recommended entry in mid-stream | no defect counted | `CNT_DEFECT` 0 and no `DEFECT_START` in both, which counted one defect at the switch before the restart marks | `make test` (`top_switch_clean_DVD4`, `top_switch_now_clean_DVD4_thr_n05_14`) |
| The same draws on BD1, BD2, BD4, DVD4, DVD8, CD8 and CD24 with either detector at 0.5 and 1.5 codes, lifts on BD4, and 4- to 12-bit dropouts on the archive row (41 streams) | every wrong bit inside a defect erased | all pass with no unflagged wrong bit, every stream matched the model beat for beat, no slip; the three streams whose 4- and 5-bit dropouts the word test misses are erased by the residual bursts of the lock-quality check | `make targets-short` |
| Short defects on the model, one stream per row, kind and noise: abrupt dropouts, bright defects and lifts at 0.5 and 1.5 codes, ramped ones at 0.5 code and 26 dB, 4 to 34 bits, and trains 100 to 500 bits apart (492 defects per row) | every defect seen, no unflagged wrong bit | every defect seen except one 10-bit abrupt bright defect on CD24 (also twice in the CD24 trains, where with the threshold detector it leaves 2 wrong bits unflagged 6 bits after its end) and one 10-bit ramped bright defect on ARC at 0.5 code, which leaves 4 wrong bits unflagged; at the operating point see Known issues. Measured before the residual bursts of the lock-quality check; with them `defect_sweep.py --short` on ARC, DVD4, CD24 and BD4 left no unflagged wrong bit in any defect stream, and the other rows and the train step were not rerun | `make defect-sweep` |
| Framing faults after lock: a +0.68-bit phase jump with a dropout on the closing sync, a frame 8 bits long with a dropout over the next sync, a frame 8 bits long and one 8 bits short (BD4), a frame 11 bits short or long beside an 11T run (CD24) | no misframed frame with unflagged bits, no unflagged wrong bit | every misaligned frame carries `frame_error` or is erased, no unflagged wrong bit | `make test` (`top_frame_*`) |
| Relock after a loss of lock: ARC from +2 % at 0.4 code, the archive DC step of 40 units at the recommended shifts with the Viterbi selected, and four broken syncs in a row on BD2 | TRACK again within 4,000 bits, no unflagged wrong bit | lock at 861 bits with no loss on the first; lock at 1,032 bits kept through the step on the second, with every bit after the step erased and none wrong; one loss of lock at the broken syncs and TRACK again from bit 13,678 on the third | `make test` (`top_lock_noise_ARC_97`, `top_asym_dc_step_bypass_ARC_vit`, `top_syncs_missed_BD2`) |
| A rate step of 1 % in TRACK followed by twelve 34-bit dropouts 384 bits apart (DVD4) | no unflagged wrong bit | loss of lock seen and relocked at 13,625 bits, no slip, no unflagged wrong bit | `make test` (`top_train_DVD4`) |
| The same trains after steps of 0.3, 0.6 and 1 %, seeds 1 to 12, on the model (36 streams) | no unflagged wrong bit | all 36 pass, no unflagged wrong bit | `make targets-train` |
| The track gain and loss-test values that let the phase wander (CD1), written to the registers | no unflagged wrong bit | clamped at write, lock at 729 bits, no unflagged wrong bit | `make test` (`top_tl_unsafe_CD1`) |
| Baseline held 20 units off, and a 40-unit DC step at 30 dB, each with either detector | every wrong bit erased | no unflagged wrong bit in any of the four streams | `make test` (`top_lqc_baseline20_*`, `top_lqc_dc_step_*`) |
| 200,000-bit DC steps of 40 units at the recommended shifts, ARC and DVD8 | no unflagged wrong bit, baseline within 4 units | lock at 1,024 and 448 bits, kept through the step, baseline 3.6 and 3.5 units off, no unflagged wrong bit; the DVD8 stream ran before the archive row's `FD1_SHIFT` of 15 and before `measure.py` found the step past the 16-bit word index by position, and was not rerun | `make targets` (`top_asym_dc_step_bypass_*_cross_long`) |
| False first match in TRACK, BD4 and ARC | no misframed bit unflagged | every frame framed on the false match erased or flagged, no unflagged error | `make test` (`top_false_match_*`) |
| Mode switching at a frame boundary, BD4-DVD8, CD24-BD2, ARC target change, CD2-DVD1 (period ratio 3), round trip, late arm | no bit lost or duplicated | none lost or duplicated, bit-identical to the model | `make test` |
| Frame-boundary switches there and back, 16 row and target pairs with the Viterbi selected, and the capture of each tap with each trigger (16 pairs) | no bit lost or duplicated, every register read equal to the model | none lost or duplicated, no slip, every read equal to the model; run before the violation split, the verdict queue and the new dropout levels | `make targets` (`top_switch_pair_*`, `top_qmon_tap*_trigger*`) |
| Detector accuracy, bit-true Viterbi against a floating-point MLSE at a BER of 1e-4, ideal timing | within 0.5 dB | DVD8 10.96 against 11.02 dB and BD4 10.41 against 10.12 dB, measured on an earlier release and not rerun; ARC rerun on the model before the violation split and the verdict queue does not cross 1e-4 between 11 and 12 dB, because the open-loop run still re-initializes its loops on each loss of lock (Known issues) | `make targets-accuracy` |
| RTL against the bit-true model | bit-identical | every beat and register read identical in every top-level stream test, the known failures included, where a difference cannot be waived | `make test` |
| Unit and top-level tests | all pass | 323 of 342 passed, 0 failed, 19 known failures in the local `make ci`, each failing only on the targets its line waives (see Known issues) | `make test` |
| Model tests | all pass | 215 passed, 0 failed | `make model` |
| Proofs | all pass | 43 of 43 SymbiYosys jobs passed in the local `make ci`, the longest `framer_proven` (bounded at 20 clocks) in 2,049 s of its 2,400 s limit on the loaded machine | `make formal` |
| Mutants | killed or proved equivalent, at most two waived | 52 killed, 1 proved equivalent by eqy, 2 waived (rows 14 and 57, reasons in `dv/mutants/waivers.tsv`; the eqy proof of row 14 no longer finishes on the register block), in the local `make ci` | `make mutants` |
| Line and branch coverage, cover points | 90 %, every cover point | 99.7 % of lines, 96.6 % of branch arms, 9 of 9 cover points | `make coverage` |
| Whole block synthesized and timed before placement, slow corner, after the flow's `repair_design` and `repair_timing` with no wire load | 0 ns or better | +1.727 ns on commit 01032b4, 374,544 cells after the repairs (661,292 from Yosys), every path timed, resets and recovery checks included; worst path from the equalizer's decision register into the baseline accumulator of `sw_asym` | `make synth` |
| Layout at 80 MHz of every unit alone, slow and fast corners | routed, no DRC, no negative setup or hold slack | 10 of 13 units close: `sw_viterbi` +0.388 ns setup and +0.056 ns hold (86,120 cells), `sw_lqc` +0.828/+0.044, `sw_defect` +0.473/+0.053, `sw_timing_loop` +0.839/+0.048, on this release's RTL; `sw_framer`, `sw_regs`, `sw_asym`, `sw_qmon`, `sw_detect` and `sw_out_fifo` on earlier commits whose RTL of these units is the current one but for an unread field. `sw_adeq` routes with 0 DRC errors and misses setup by 0.190 ns; `sw_interp` misses setup by 0.110 ns after global routing and was still in detailed routing, and `sw_front_end` was stopped at global routing and has never been routed (Known issues; every figure per unit, with its commit, on the implementation page) | `make pnr` |
| Whole block after the flow's placement and `repair_timing`, slow corner, ideal clock | 0 ns or better | +0.020 ns setup and +0.020 ns hold, 365,708 cells (+0.109 ns before the repair), worst path inside `sw_asym` (baseline decision register into its accumulator); on the RTL of commit 76250c5, with the register block's posted writes but before this release's other changes, and with a 0.2 ns hold margin since withdrawn | `syn/place.sh sw_prml_top` |
| Synthesized netlists of all 13 units, from X in Icarus | every control output known after reset | pass on every unit, 8,079 to 8,081 clocks each with a reset in mid-traffic, on the Yosys netlists of the RTL before this release's last changes (implementation page) | `make gate-units` |
| Whole block's synthesized netlist, commit c7d666a: reset from X in Icarus, then the five register tests and six stream tests in Verilator | every control output known after reset, tests pass | 6,501 clocks checked with no unknown control or data output (1,024 of 1,024 unknown without the first reset, as required); all five register tests and six streams pass, `top_vit_bd2_noisy` and `top_dropout_BD2` also meet their measured targets | `make gate` |

## Known issues

Each line is a failing test, a missed target, a weakness or a check not run, with its
reason. The failing tests are listed in `dv/known_failures.txt` with the targets that each
line waives. A listed test still fails CI on any other target, and on a difference from the
model, a slip or a misframed frame, which no line can waive. A line waives unflagged wrong
bits only where it names those checks, and only the tests of the first two lines below do
so: the noise errors of the threshold detector and one short archive dropout. No other
known failure sends an unflagged wrong bit.

| Item | Kind | Reason |
|---|---|---|
| Noise errors of the threshold detector on the archive row (`model-lock_ARC_30`, `model-lock_slow_ARC_30`, `model-lock_ARC_31`, `model-lock_slow_ARC_31` of `make targets-model`) | unflagged wrong bits, failing tests outside CI | With the threshold detector at 26 dB each million-bit stream sends one pair of wrong bits without an erasure flag, a transition moved by one bit that leaves every run legal. Noise explains each pair: it moves the sample 3.3 to 4.4 times its RMS to within 5 units of the slicing level, and the closed loop is expected to leave about one such pair in 1.7 million bits. The Viterbi detector and the float MLSE decide every one of these bits right, and the threshold detector has no reliability flag (`make model-noise-*`, accuracy page, Noise errors of the threshold detector). |
| Short defects inside the clean range (`top_short_dropout_ARC_C_22` of `make test`) | unflagged wrong bits, failing test | Abrupt dropouts of 4 to 6 bits ring through the front-end FIR to 25 to 114 units from the reference, and short lifts can stay under the tallest clean marks, so the word test misses them. The lock-quality check now erases them by residual bursts (lqc page, Residual bursts): the four streams that sent 2, 8, 6 and 2 unflagged wrong bits (`top_abrupt_dropout_ARC_thr_n05_303`, `top_abrupt_dropout_ARC_vit_n05_256`, `top_abrupt_dropout_ARC_vit_n15_258`, `top_abrupt_mixed_DVD4_vit_n05_215`) pass beat for beat with none. Such a defect is not frozen, and its window and the one before it are erased (up to 256 bits). The burst limit scales with `MSQ_LIMIT` and its Viterbi scale of 48 lies under the archive row's clean maximum at 26 dB (0 to 3 burst words per 20,000 bits on the model), while the DVD4 dropout reaches only 11,559 against 9,600; `MSQ_LIMIT` above 240 would miss it and is not clamped. The drawn streams of `make test` (`top_short_*`) now pass, but on the model 1 of 25 abrupt archive dropout streams at 0.5 code still sends 2 unflagged wrong bits: seed 22, whose 4-bit dropout over bits 8,852 to 8,855 neither test sees (`make targets-short-draws` at 25 seeds per kind: 0 of 25 with ramps of 8 on the archive row, 0 of 25 lifts over CD24 spaces, against 24, 4 and 3 of 100 before). Lifts of 4 to 7 bits over BD4 spaces, which a field report names, left no unflagged bit on the generator's pulses even before the residual bursts (0 of 86), because its front-end boost makes a lifted space ring past the lifted-sample level, so the mechanism of that report is not reproduced by any test. |
| Short defects at the operating point (`make defect-sweep`, its `--short` step) | unflagged wrong bits on the model, failing target | At the operating point noise keeps the word test's gate shut for most of a stream, so short defects are left to the envelopes. On the three rows whose streams deliver unerased bits there, missed dropouts leave 25 (CD8), 17 (BD1) and 13 (BD2) wrong bits unflagged, and missed bright defects 7 (BD1) and 4 (BD2). A dropout of a few bits cannot be told from noise by amplitude there. |
| Missed bright defect in a CD24 train (`make defect-sweep`, its `--train` step) | unflagged wrong bits on the model, failing target | In the CD24 train at 1.5 codes with the threshold detector (seed 100) the word test misses a 10-bit abrupt bright defect over bits 18,033 to 18,042, and 2 wrong bits leave unflagged at 18,048 and 18,049, after the defect's end. Noise at 1.5 codes does not explain them. |
| False defect starts on clean data (`make defect-sweep`, its `--short` step; six archive `top_asym_*` streams of `make test`) | weakness, failing target, failing tests | The word test starts defects on clean streams: 9 on six archive streams at 26 dB, where the pair band of 16 reaches over the clean 2T minimum of 11.5, and on every row between 20 dB and the operating point (7 to 59 per six streams at 20 dB on DVD, BD and ARC, none on CD). The noise gate now counts near misses, so a train of real defects never shuts it, and at the operating point the starts rose from 403 to 554 over the 60 streams of the table (defect page, Short defects). Each start only erases and holds. With marks 10 % long, or the DC step, six archive `top_asym_*` streams fail their DC check because few or no bits leave unflagged (no unflagged wrong bit in any). On the long-mark streams the starts erase and hold often, and why no frame leaves unflagged on the archive DC steps was not traced. A pair band of 8 removed the archive starts on the model but let two archive short-dropout streams of `make targets-short` send unflagged wrong bits, so it was not taken. |
| Output resumes late after short defects (`make resume-short`) | missed target | On the model 168 of the 1,089 defects of the 71 short-defect streams resume more than 300 bits after their end, counted to the first unflagged bit, and up to 3,124 bits (`top_abrupt_train_DVD4_vit_n05_274`). Defects whose guarded spans touch are counted as one. In 141 of them most of the erased bits lie in windows of the lock-quality check that a defect or its guards touch. Such a window is skipped and erased whole (lock-quality page, Judgement), so at W = 32 the clean bits between two defects less than about 320 bits apart stay erased. That is every late defect of `top_dropout_short_BD2` (defects 300 bits apart, worst 1,587 bits) and of the trains. In 19 a later defect over or just after the closing sync flags the frame that holds them with `frame_error` (framer page, Frame errors), so bits after an earlier defect in that frame stay flagged for up to 2,058 bits. In the other 8, all in trains, less than 120 bits lie between the post-guard and the next defect's pre-guard, and the defect's own flag, held past its end while the envelopes recover (up to 51 bits), erases most of them. A false start on clean data 170 bits after a lift adds to the skipped windows in `top_abrupt_lift_BD4_vit_n15_244` (335 bits). Judging a touched window on its unmarked lanes for erasure alone left 70 late on the model, with the same unflagged wrong bits as the design in the 71 streams, in the 120 trains of `make defect-sweep` and in its short defects on CD8, BD2, DVD8 and ARC, but it is not built. The figures of `measure.py` need 256 unerased bits in a row, which defects closer than about 380 bits never leave, so they read 5,876 and 2,504 bits for `top_dropout_short_BD2` and `top_abrupt_train_12_DVD4_vit`, whose worst first unflagged bits come 1,587 and 1,510 bits after a defect. No unflagged wrong bit results. With the residual bursts of the lock-quality check, which erase a window and the one before it, `top_abrupt_dropout_ARC_vit_n15_258` resumes 928 bits after its dropout on the RTL. |
| Framing after acquisition | weakness | A match whose words the loop processed before TRACK starts framing when it resolves in a tracking word, so `top_defect_acquire_BD2` is unerased 2,487 bits after its dropout. Such a frame is unconfirmed and flagged, and `framer_proven` shows, bounded at 20 clocks, that only two syncs at d = 0 without neighbours one frame apart close a frame clean (framer page, What a clean frame proves). The 200-seed sweep of acquisition dropouts (BD2 from +2 %, Viterbi selected, 0.5 code) that found a stream resuming 5,097 bits after its dropout was not rerun, and that stream is not a test. The stage-2 restart of the lock window (next line) still delays TRACK. |
| Archive stage 1 at half step | weakness | The archive row takes `FD1_SHIFT` 15 (0.2 % per unit of evidence), because with the full step stage 1 handed over one step (about 0.4 %) off, which the acquisition loop does not pull in at the row's loop delay of about 50 bits (`top_lock_noise_ARC_263` locked at 5,230 bits). The half step slows stage 1. The median archive lock of `make targets-lock-seeds-archive` rises by 150 to 330 bits, and at 26 dB the worst streams lock at 3,894 and 3,841 bits, so the margin to 4,000 bits is thin there. Seed 75 from +2 % locks at 847 bits with the full step on the same model, while with the half step stage 1 wanders between steps until bit 3,384. A stage-1 step that starts coarse and halves has not been tried. |
| Lock windows restarted by stage 2 | weakness | A PHASE_ACQ word that applies a stage-2 result restarts the lock window, which can delay TRACK by up to one window (CD1 +2 % seed 37, the worst CD1 stream of `make targets-lock-seeds`, locks at 1,064 bits), and the stay in PHASE_ACQ is then bounded only by the no-progress timer. |
| Hold limit margins | weakness | The recommended `HOLD_LIMIT` leaves 48 bits over the longest held span measured on the model (`make hold-spans`), exactly 48 on DVD (624 against 672), and the DVD tail grew from 604 to 624 bits between 4 and 8 seeds. In the timing loop page's example of two 500-bit dropouts 40 bits apart, seed 79 of seeds 60 to 79 resumes 4,020 bits after the second dropout against 4,000 on the model; CI runs seed 71. |
| Zero history after a mid-stream restart | weakness | The front end marks exactly its first 14 samples after every restart (`rst_ni`, soft reset, `load_active`, `switch_now`) as fresh, the interpolator marks every bit interpolated from a fresh sample, and the word test does not judge a word with a fresh lane (defect page, Word test). On the model (`switch_now_clean_*` streams of `gen_case.py`, 6,000 bits, a command switch to the row's own entry at bit 4,351) the earlier rule, four unjudged words after a reset, started a defect at the switch on 4 of 70 clean streams (DVD4 from -2 % at 0.5 code, seeds 11 to 40: 2; BD2 from +2 % at 0.5 code: 1 of 10; DVD8 from -2 % at 0.6 code: 1 of 10; BD4 and CD24: none of 10 each), and the new rule on none of the same 70. `top_switch_now_clean_DVD4_thr_n05_14` (DVD4 seed 14) passes on the RTL. Other units still take the fresh words after a `switch_now`, the only restart in mid-stream: the equalizer adapts from the third word after the command whatever the flags, the timing loop restarts acquisition in the command's clock, and the envelopes and S of the defect detector run on them. Every bit stays erased until the loop is back in TRACK and the lock-quality check has settled, and no unflagged bit was traced to them, but their effect on the state carried into TRACK was not analysed. |
| Timing at the operating point (`top_op_lock_DVD8`, `_BD4`, `_ARC`, `top_op_dropout_DVD8`, `_BD4`, `_ARC`, `top_op_dc_step_DVD8`) | missed target, failing tests | The phase detector takes threshold decisions, which are about 3 % wrong at the operating point, the lock test counts phase errors above a level, and stage 1 of the frequency detector reads noise-made short runs as a clock error. No stream locks, so every bit is erased and no closed-loop BER can be given. Tentative Viterbi decisions (design review OP-1) were built twice and left out: on the second attempt 69 % of the phase errors on DVD8 at 11 dB still lay above the lock level with the loop in phase, and stage 1 still ran to the NCO clamp. |
| Baseline band of 4 units on asymmetric media (eight `top_asym_*` streams of `make test`, among them the `_shift8` twins that the clamps now store as the same entry) | failing tests | Marks 0.125 bit short or long and the DC steps end with the baseline 4.2 to 5 units from its level. No unflagged wrong bit in any of them. `top_asym_neg_bypass_DVD8_shift8` passed before `CROSS_SHIFT` 0 was clamped to 6. |
| 200,000-bit archive DC step written with `CROSS_SHIFT` 0, which the registers store as 6 (`top_asym_dc_step_bypass_ARC_shift8_long`, `make targets`) | failing test | Lock at 1,024 bits and kept through the step with no unflagged wrong bit, but the baseline ends 5.5 units off against 4. |
| Silent-failure sweep streams (29 `top_sweep_*` streams of `make targets`) | missed target, failing tests | Run through `dv/scripts/run_suite.sh` on the current design, 29 of the streams that the sweep found fail only `lock_bits` (a lock later than 4,000 bits or none), and 17 more now pass and are no longer listed. Three (`top_sweep_CD1_minus_p3_100`, `top_sweep_CD8_plus_0_102`, `top_sweep_CD8_dc_0_101`) also count one frame off a transmitted frame start (`misframed`), which no line can waive, so they fail. In each of them that frame leaves with every bit erased or under `frame_error`, and no stream sends an unflagged wrong bit or a misframed frame with unflagged bits. Every stream matched the model beat for beat. The figures in the list's lines are those of the sweep's earlier run. |
| Misframed frames on the reduced sweep (CD24, zero offset, 10.96 dB, seed 100, `make targets-sweep SWEEP_GRID=reduced`) | weakness, not traced | The stream never locks and sends no unflagged wrong bit, but the sweep's rules count 2 misframed frames as a silent failure. It was found at the end of the work and is not yet a top-level test; whether the frames left with their bits erased or as a `frame_error` packet was not checked. |
| Mean failure leaves the baseline alone | weakness | The architecture has a residual out of range re-initialize its own loop. A baseline restarted in TRACK broke lock on the model (30 of 72 runs when every loop restarted), so a mean failure only erases and, after the settle time, escalates to one restart of acquisition. |
| Crossing residual at unsafe shifts | weakness | With the threshold detector the mean test reads the zero-crossing values of the decided transitions, which misses a slowly growing slicing fault where the LMS mean did. An intermediate rule let 109 wrong bits through on `top_asym_dc_step_limit_BD4` at shift 2 with `CROSS_SHIFT` 0. The final rules and the clamps on both shifts leave none, but the clamps carry that safety. |
| Settle time | weakness | `LQC_SETTLE_WORDS` (512) covers the mark streams that recovered on the model (33 to 481 words), but 16 model runs never recovered within 10,000 bits after a forced re-init of every loop. |
| Viterbi branch-error register written whole | weakness | With field-by-field writes to that register the Verilator top-level model decided wrong bits far from the unit (`top_bd4_clean`). The register is written whole in every clock, and the cause, in the RTL or in Verilator, was not found. |
| Defect latency bound | weakness | The 39-bit detection latency that `PRE_GUARD` of at least 56 covers holds for defect samples inside a band 64 units below the level. At the operating point noise spreads them wider, and in 6 of 48 model dropout streams the flag fell once inside the dropout for 12 to 44 bits, covered there by the post-guard only. No joint rule ties the band or the post-guard to the level. |
| Dropout flag margins | weakness | The recommended dropout levels (144 on the archive row, 168 elsewhere) lie 16 units below the lowest clean envelope on the archive row and 10 units on CD and DVD, measured on 12 streams per row (`make defect-sweep`). A noise peak inside a dropout at the operating point can drop the flag for up to 40 bits on BD4 against a post-guard of 64, and no rule ties the post-guard to the level. |
| Offset restart of the baseline | weakness | At 30 dB a DC step barely moves the raw run lengths, so the offset flag did not fire on the archive DC-step streams, which relock through the loss re-init and its averaged mid-point instead. The 64-word average of the envelope mid-point still spreads about 9.5 units (up to 27) on the DC-free archive stream, a freeze written during the 128-bit lead before a restart does not stop it, and no top-level stream makes an offset restart in TRACK. |
| Mark and space pairing partly exercised | weakness | The tests reach 43 of the 50 branch arms of `sw_tl_detector` (`make coverage`). None reaches `PAIRS_PER_WORD` or the `UNPAIRED_MAX` clamps, and where long marks pair with long spaces only words with at least as many long-mark as long-space violations occur. |
| Loss verdicts and the defect flag | weakness | No top-level test makes a loss verdict race the defect flag at good SNR, because the freeze reaches the timing loop 3 words before the dropout's decisions. The exit from PHASE_ACQ on violations and the framer's frame loss are not held back by the verdict queue. The queue commits a loss of lock 12 words plus 4 clocks after the word that declares it, and the silent-failure sweep, which would show wrong bits decided inside that delay, has not been rerun with it; every CI stream, the slip and error-injection streams included, sends no unflagged wrong bit. |
| Frame before a dropout over a sync | weakness | A sync inserted during HOLD flags the frame it closes, because its bits before the defect were never judged, so a dropout over one sync now sends the frame before it with `frame_error` (1,122 to 1,517 unerased bits on DVD, BD and the archive row, 171 on CD24), where the architecture erases nothing beyond the defect interval. The bits after the dropout resume as before. A frame-length error hidden wholly under a defect and undone by the next frame is still not seen. With the neighbour rule every CD frame that closes on a sync with an 11T data run beside it carries `frame_error` as well. |
| Loss windows across defects | weakness | The architecture clears the loss monitors' windows at HOLD entry and exit. The TRACK loss windows now run across defects and HOLD, counting only unmarked words, so that a dense train of defects cannot blind them. This change was not reviewed by a reviewer outside the work. |
| Relock cases of the design check | weakness | The reported stalls (ARC from +2 % at 0.4 code, DVD8 from -2 % at 0.5 code) were not reproduced on the model over about 90 seeds, so `top_lock_noise_ARC_97`, a stream that lost TRACK and never regained it before the mends, stands in for them, and BD2 with four broken syncs in a row relocks 416 bits later (`top_syncs_missed_BD2`). On the archive row marks 0.2 bit short from +0.4 % at 1.5 codes lock at 10,991 bits against 4,000 on seed 4 (`top_marks_short_ARC_4`, a failing test that waives `lock_bits`), because the short marks put the mean phase error past the lock level. Seed 3 (`top_marks_short_ARC`) locks at 1,404 bits, but only because the archive row's half stage-1 step takes it down a different acquisition path, so the cause stands. The 64-word restart average still spreads 9.5 units on DC-free archive data, and the baseline's crossing term still waits for TRACK, because outside TRACK it moved the baseline the wrong way. |
| Safe-setting minimums of `MU_SHIFT` and `POST_GUARD` | weakness | The clamps at 8 and 64 rest on faults seen on a channel of ideal PR pulses, which the channel generator does not make, so those runs cannot be repeated from the repository. On the generator's streams, with the clamps switched off in the register model, `MU_SHIFT` 4 to 8 and `POST_GUARD` 0, 32 and 64 left no unflagged wrong bit (interface page, Safe regions). |
| Detector accuracy with the loop open (`make accuracy-curve-ARC`) | missed target | With the loop open the lock state machine still loses lock mid-stream and each loss re-initializes every adaptive loop, so the curve counts re-convergence errors and does not cross 1e-4 between 11 and 12 dB (9.3e-4 at 11 dB against 2.1e-4 for the MLSE). The output is almost wholly erased and no bit is wrong unflagged. The DVD8 and BD4 curves were not rerun. |
| Asymmetry model in a load clock | weakness | With both shifts turned off by a load, a decision word in the same clock keeps the model's baseline one clock longer than the RTL and the asymmetry page (`asym_reinit` at seed 5). It cannot happen at the top level, where `CROSS_SHIFT` is never 0. |
| Timing-loop filter rewrite | weakness | The filter's registers were gathered into one struct with one clear. Every timing-loop and top-level test passes on it, but the proof of equivalence with the earlier form did not close within 15 minutes. |
| Reset entry with traffic | weakness | The clamped reset entry (`DROPOUT_LEVEL` 144, gain 0) reports a standing dropout if traffic runs on it before software programs an entry. |
| Parts of `make targets` not run on the final design | check not run | Of `make targets`, only `make targets-short` ran on the design as merged. `make defect-sweep` ran on the defect detector's branch, `make hold-spans` before the lock state machine and the defect detector's changes of this release, each on the model. `make targets-lock-seeds-archive` and `make targets-lock-seeds` ran on the model after the word test's new noise gate, with the archive row's `FD1_SHIFT` of 15. `make targets-train`, the silent-failure sweep (`make targets-sweep`), the million-bit lock rows (`make targets-model`), `make targets-defect`, the capture and switch-pair streams, the 200,000-bit DC steps, the DVD8 and BD4 accuracy curves and the asymmetry sweeps ran on earlier designs or not at all. |
| `make pnr` fails | missed target | `sw_adeq` routes with 0 DRC errors (87,870 cells) but misses setup by 0.190 ns at the slow corner, from `bit_word_i` at its 2.5 ns share through two hold delay cells (1.25 ns) and the choice of the filter's coefficients into `u_fir.coef_q`, where one weak cell drives the select over a long wire (1.47 ns). It was laid out once and no change was tried. `sw_interp` misses setup by 0.110 ns after global routing on this release's RTL (41,852 cells), and its detailed routing (11,033 violations after the second pass) had not finished when this release was made. `sw_front_end` (65,143 cells, +0.199 ns setup and +0.051 ns hold after clock tree synthesis) was stopped at global routing for time and has never been routed. The units were laid out by their own `syn/pnr.sh` steps, up to five at once, and `make pnr` itself has not been run from start to end; `sw_framer`, `sw_regs`, `sw_asym`, `sw_qmon`, `sw_detect` and `sw_out_fifo` were not laid out again on this release (implementation page, Layout). |
| Timing after routing | check not run in full | No unit that routed misses setup or hold. The whole block has no clock tree or routing (implementation page). |
| Hold margin | weakness | Hold keeps 0.1 ns of uncertainty and an early derate of 0.9 on data paths, with a repair margin of 0.05 ns (0.1 ns in designs with the capture RAM), in place of a 0.2 ns repair margin. With 0.2 ns, clock-tree synthesis of `sw_out_fifo`, `sw_detect` and `sw_qmon` stopped on the resizer's buffer limit (1,223, 1,053 and 2,131 hold buffers), and the failing endpoints of the first two were enabled flops whose own Q-to-D loop has 0.11 ns of hold slack at the fast corner, not flops fed from a port. With the derate those loops keep about 0.09 ns. `sw_qmon` keeps only +0.006 ns after detailed routing at 0.1 ns (implementation page). |
| Whole block through placement | check not run in full | Placement and `repair_timing` of the whole block close at +0.020 ns on the RTL of commit 76250c5 (implementation page), and none ran on this release's RTL. No clock tree, routing or sign-off of the whole block was run, because the block is laid out unit by unit. |
| Gate-level simulation | check not run in full | `make gate` passed on the netlist of commit c7d666a, before the mends of the last two releases, and was not rerun on this release's netlist. `make gate-units` ran on netlists of earlier RTL. Only Yosys netlists before the floorplan repair have been simulated, with zero delay. |
| Repeated logic | weakness | `sw_tl_lock_fsm`, `sw_tl_detector`, `sw_tl_verdict_queue`, `sw_lqc_judge`, `sw_lqc_window`, `sw_defect_env` and `sw_defect_mark` repeat their reset values in a synchronous clear branch, and `sw_defect_env` repeats them a third time for a word with a restart mark. The framer proofs `framer_confirm`, `framer_proven` and `framer_neighbour` repeat the probe of neighbour matches, and the equalizer's proofs share their setup code. `sw_lqc_window` writes the burst scales 48 and 128 as shifts beside their package constants, tied to them only by an assertion. The model scripts (`defect_sweep.py`, `lock_seeds.py`, `silent_sweep.py`, `sweep_field.py` and others) each build the dictionary of channel truth that `measure.py` takes. |
| Mutants 57 and 14 waived | weakness | `pend_valid` set to 1 in `CTRL_STATE_RESET` of `sw_framer_ctrl`, which reset and flush both load, survives, and so does `dp_reset_prev_q` reset to 1 in `sw_regs`. We believe both equivalent (reasons in `dv/mutants/waivers.tsv`). No equivalence proof has closed on row 57, and that of row 14, which closed on the release before, splits this release's register block into about 16,850 partitions and does not finish within 900 s. |
| Bounded or reduced proofs | weakness | The Viterbi ACS proof runs at 2-bit branch metrics, the NCO proofs restrict kicks to 1/64-bit steps, the defect erasure proof runs on a 4-word line, the HOLD exit proof takes post-guards up to 63 bits with a word delay in place of the asymmetry unit and threshold detector, and the lock FSM proof takes timeouts up to 40 bits. The packer proof is bounded at 9 clocks, the framer verdict proof, the timing loop's verdict queue proof and the burst rule of the lock-quality check's window stage (`lqc_burst`, whose squares abc pdr did not finish within 40 minutes) at 12 clocks, and `framer_proven` at 20 clocks. abc pdr did not finish the verdict queue proof in 1,200 s. |
| Proof time of the HOLD exit | weakness | With the defect detector's word test in its cone, the `hold_exit` proof takes 7 to 16 minutes of abc pdr (418 s in the local `make ci` of this release), so `dv/scripts/run_formal.sh` gives each proof 2,400 s, and it sets the length of `make formal`. The harness was not cut down to the detector's condition stream. |
| Counter saturation | weakness | The 32-bit and 48-bit counters are driven to saturation with `force` in the register test, not by real events. |
| Gate-level harness widths | weakness | Icarus cannot elaborate `sw_pkg`, so the harnesses take their port widths from one include copied from it, and field positions inside a port are written by hand. A field moved within the same width would not be seen. |
