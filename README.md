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
  state machine that coasts through defects and relocks on its own.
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
- Defect detector with envelope followers for dropouts and bright defects, freeze of
  every adaptive loop, and erasures with programmable guards.
- Framer with four correlators, error tolerance, a neighbour rule against false matches,
  a sync window, a flywheel that runs through HOLD, slip realignment and conversion of
  decided levels to transitions. Bits stay erased after framing starts until a sync is
  found at the flywheel position, and a frame whose closing sync was missed or off
  position carries a frame error flag on its last word.
- Lock-quality check over windows of 8 to 32 words: the mean and mean square of the
  equalizer's LMS error, the mean phase error and the raw run-length violations. A failing
  window is erased in the framer's delay line, bits stay erased after a relock until the
  residuals have settled, a mean-square failure reloads the equalizer taps and the Viterbi
  levels, and a loss of lock restarts every adaptive loop.
- Safe settings: fields that could cause a silent failure are clamped at write, and a
  switch to an entry outside a joint safe region (sync tolerance against care bits,
  violation limit against the window) is refused with `PSLVERR` and a status bit.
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
It runs `lint`, `elab`, `test`, `model`, `formal`, `mutants` and `coverage`, in about
30 minutes on eight cores. Every target runs from the repository root and writes
to `build/`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every file list |
| `make elab` | Yosys reads the whole design and fails on a latch, loop, undriven or multiply driven net |
| `make test` | unit and top-level tests, fixed seeds, assertions on, random initial state |
| `make model` | tests of the bit-true model, the channel generator and the accuracy subset |
| `make formal` | every SymbiYosys proof |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each against its test |
| `make coverage` | line and branch coverage of the RTL over the test suite |
| `make targets` | lock, defect-recovery, switch, capture and accuracy targets at full length, the lock sweep over seeds and the silent-failure sweep (outside CI) |
| `make targets-lock-seeds` | lock time at every row from both signs of a 2 % offset on seeds 30 to 39, on the model (outside CI) |
| `make targets-sweep` | silent-failure sweep of the model over rows, SNR, offsets, marks, DC steps and defects (outside CI) |
| `make synth` | synthesis of the whole block, the flow's floorplan repair and slow-corner timing (outside CI) |
| `make synth-units` | the same for every unit alone (outside CI) |
| `make synth-place` | the flow's placement and post-placement repair for the units that miss before placement, timed at the slow corner (outside CI) |
| `make pnr` | layout of every unit alone (outside CI) |
| `make gate` | the whole block's synthesized netlist from X in Icarus, and the register tests and six stream tests on it in Verilator (outside CI, after `make synth`) |
| `make gate-units` | the reset check from X on the netlists of `sw_timing_loop`, `sw_defect` and `sw_out_fifo` (outside CI, after their synthesis) |

Tools: Verilator 5.052, Icarus Verilog 13, slang, Yosys 0.69 with the slang front end,
SymbiYosys, eqy, Python 3.11 with NumPy and SciPy, and OpenROAD-flow-scripts with the
IHP SG13G2 kit.

## Measured results

Each figure names the make target that measured it, and every output beat of the RTL
matched the bit-true model before `measure.py` or `check_case.py` judged it. The lock rows
use 1,000,000-bit streams from the channel generator with a 2 % frequency offset (`lock`
fast, `lock_slow` slow), 0.5 % sinusoidal rate modulation over 50,000 bits and seed 30.

| Figure | Target | Result | Make target |
|---|---|---|---|
| Lock from +2 %, CD1, CD8, CD24 | 4,000 bits | 1,021, 636, 729 bits, no slip | `make targets` |
| Lock from -2 %, CD1, CD8, CD24 | 4,000 bits | 981, 717, 1,598 bits, no slip | `make targets` |
| Lock from +2 %, DVD1, DVD4, DVD8 | 4,000 bits | 944, 1,146, 632 bits, no slip (also with the DVD sync tolerance of 0) | `make targets` |
| Lock from -2 %, DVD1, DVD4, DVD8 | 4,000 bits | 1,208, 1,226, 653 bits, no slip (also with the DVD sync tolerance of 0) | `make targets` |
| Lock from +2 %, BD1, BD2, BD4 | 4,000 bits | 664, 885, 889 bits, no slip | `make targets` |
| Lock from -2 %, BD1, BD2, BD4 | 4,000 bits | 868, 1,249, 1,793 bits, no slip | `make targets` |
| Lock from +2 % and -2 %, ARC, threshold detector | 4,000 bits, no unflagged error | 857 and 2,077 bits, no slip; 2 unflagged bit errors at +2 % | `make targets` |
| Detector accuracy, bit-true Viterbi against a floating-point MLSE at a BER of 1e-4, PR(a,b,b,a) (DVD8), ideal timing | within 0.5 dB | the model is 0.06 dB ahead (10.96 against 11.02 dB), 0.22 dB behind at the 95 % confidence limits, at least 100 errors per point around 1e-4 | `make targets-accuracy` |
| Archive lock streams with the Viterbi selected, +2 % and -2 %, bit-true model | no unflagged error | 0 and 0 unflagged errors over one million bits each (measured before the identity FIR moved to tap 1) | `accuracy.py lock` (see the accuracy page) |
| Defect recovery after a 500-bit dropout, CD1, CD24, DVD1, DVD8, BD1, BD4, ARC | no slip, valid bits within 300 bits, every wrong bit erased | resume after 69 to 70 bits, no slip, no unflagged error at every row | `make targets-defect` |
| Mode switching at a frame boundary, CI pairs BD4-DVD8, CD24-BD2, ARC target change, CD2-DVD1 (period ratio 3), and the 16 pairs of `make targets` | no bit lost or duplicated | none lost or duplicated, bit-identical to the model, every pair run on this release | `make test`, `make targets` |
| Asymmetry at the recommended `BASELINE_SHIFT` 8 and `CROSS_SHIFT` 7, DC step of 40 sample units over 200,000 bits (ARC) and 400,000 bits (DVD8) | lock kept, no unflagged error, baseline within 4 units | both hold lock through the step with no unflagged error; on the model the baseline stays within 3.6 units, and BD4 over 200,000 bits does the same | `make targets` (`top_asym_dc_step_*_cross_long`) |
| Asymmetry streams at 20,000 bits, the same settings, BD2, BD4, ARC, DVD8 | lock within 4,000 bits, no unflagged error, baseline within 4 units from 2,000 bits | 6 of 9 meet every target; three miss (see Known issues) | `make test` (`top_asym_*_cross`) |
| RTL against the bit-true model | bit-identical | every beat identical in every top-level stream test, the known failures included | `make test` |
| Unit and top-level tests | all pass | 197 passed, 0 failed, 15 known failures (see Known issues) | `make test` |
| Model tests | all pass | 111 passed, 0 failed | `make model` |
| Proofs | all pass | 23 of 23 SymbiYosys jobs pass | `make formal` |
| Mutants | killed or proved equivalent, at most two waived | 48 killed, 2 proved equivalent by eqy, 1 waived (row 57, reason in `dv/mutants/waivers.tsv`) | `make mutants` |
| Line and branch coverage, cover points | 90 %, every cover point | 99.7 % of lines, 97.6 % of branch arms, 8 of 8 cover points | `make coverage` |
| Slow-corner setup slack at 80 MHz after the flow's floorplan repair, units alone | 0 ns or better | 9 of 12 units pass; `sw_interp` -2.225 ns, `sw_adeq` -6.276 ns, `sw_viterbi` -31.850 ns; the table is on the implementation page | `make synth-units` |
| Slow-corner setup slack at 80 MHz after the flow's placement and its `repair_timing`, units that miss before placement | 0 ns or better | `sw_interp` +0.093 ns, `sw_viterbi` +0.097 ns, `sw_adeq` **-0.879 ns**; the table is on the implementation page | `make synth-place` |
| Slow-corner setup slack at 80 MHz after the flow's floorplan repair, whole block | 0 ns or better | -142.511 ns, 600,928 cells | `make synth` |
| Synthesized netlist of the whole block, from X in Icarus | every control output known after reset | no output unknown in any of 6,501 clocks, with traffic and a reset in mid-traffic, on the netlist of the RTL before the baseline loop's crossing term (not rerun after it) | `make gate` |
| Synthesized netlist of the whole block, top-level tests in Verilator | one top-level test passes | 5 register tests and 6 stream tests pass, every beat identical to the model, on the same netlist | `make gate` |
| Synthesized netlists of `sw_timing_loop`, `sw_defect` and `sw_out_fifo`, from X in Icarus | every control output known after reset | pass, 8,079 clocks each | `make gate-units` |
| Layout of units alone at 80 MHz, `sw_timing_loop`, `sw_defect`, `sw_out_fifo`, `sw_detect`, `sw_asym` | routed, no DRC, no negative slack | all five routed with 0 DRC errors; worst setup slack +0.706 ns (`sw_asym`), worst hold slack +0.057 ns (`sw_timing_loop`), at both corners; `sw_timing_loop` ran on earlier constraints and RTL (implementation page) | `make pnr` (its steps for these units) |

## Known issues

Each line is a failing test, a missed target, a weakness found in review or by a probe,
or a check not run, with its reason. The failing tests are listed in
`dv/known_failures.txt`, so they are run and reported but do not fail CI.

| Item | Kind | Reason |
|---|---|---|
| 80 MHz is not met before placement | missed target | Every failing path starts at a register with a very high fanout that no step before placement buffers: the soft reset (2,689 loads, -142.5 ns for the whole block), the front end's word valid (1,692 loads, -70.8 ns with the soft reset left out), the interpolator's frequency register (190 loads, -2.225 ns), the equalizer's update queue (287 loads, -6.276 ns), and the Viterbi detector's word enable (1,180 loads, -31.850 ns). The framer passes with ABC's buffers but fails by 61.56 ns on its delay-line enable (1,887 loads) when the floorplan removes them, as the layout configuration does. The flow's placement buffers such nets. With `make synth-place`, `sw_interp` (+0.093 ns) and `sw_viterbi` (+0.097 ns) meet the clock after the flow's placement and `repair_timing`. `sw_adeq` misses by 0.879 ns there, on a path that Yosys's resource sharing makes by merging the leak-target shift of a mode load with the tap update's shifters; a rewrite of that shift that hid it from the tool met timing and was taken out, and the intended fix (leak targets computed a clock after the load) is not made. The whole block, the front end and the framer have not been run through placement. |
| Six asymmetry streams at `BASELINE_SHIFT` = 2 (`top_asym_*`, marks 10 % long or short, a 40-unit DC step, limit equalizer on and bypassed, BD2, BD4, ARC) | failing tests | At this gain the baseline swings 19 to 35 sample units, BD2 does not lock within 20,000 bits, ARC locks at 12,199 bits, and after the DC step on ARC 1,833 wrong bits leave without an erasure flag. The same streams lock with no unflagged error with the loop off or at shift 10. The asymmetry page now recommends shifts of 8 to 16, and the same streams at shift 8 pass, except the DC steps below. |
| DC step of 40 sample units without the crossing term (`top_asym_dc_step_*_shift8`, BD4, ARC, DVD8, and the 200,000-bit ARC stream under `make targets`, all at `CROSS_SHIFT` 0) | failing tests, data corruption at an unsafe setting | The digital-sum term alone never takes the step: the loop loses lock after it and the output stays erased, and over 200,000 bits ARC relocks with the slicer still off and sends 275 wrong bits in 2 misframed frames without a flag. The asymmetry page now names `CROSS_SHIFT` 0 unsafe for such media; the same streams with the recommended `CROSS_SHIFT` 7 are the `_cross` tests below. |
| Archive DC step at the recommended shifts (`top_asym_dc_step_bypass_ARC_cross`) | failing test, data corruption | With `BASELINE_SHIFT` 8 and `CROSS_SHIFT` 7 the 20,000-bit archive stream loses lock before the crossing term has taken the 40-unit step, the term waits for TRACK, and the channel relocks at bit 12,648 with the baseline still 20 units off and 4 wrong bits unflagged. On the model 9 of 10 archive DC-step streams miss a target (one of them silently). The same step over 200,000 bits on ARC and 400,000 on DVD8 holds lock with no unflagged error. A relock with the slicer off is not detected by the loss-of-lock monitors. |
| Short-mark streams at the recommended shifts (`top_asym_neg_limit_ARC_cross`, `top_asym_neg_bypass_DVD8_cross`) | failing tests | The baseline is 7.5 and 5.0 units from its level 2,000 bits after the start against a band of 4, because the timing loop reaches TRACK only near bit 2,200 to 2,500 and the crossing term waits for it. From 2,000 bits after TRACK it stays within the band on 34 of the 35 model streams that miss this way. No unflagged error. |
| Lock on other seeds (`top_lock_short_BD2_30`, `_BD4_35`, `_ARC_33`) | failing tests, missed target | A model sweep of seeds on 20,000-bit lock streams (2 % offset, 26 dB) found BD2 locking at 15,997 bits, BD4 at 4,571 and ARC at 5,708 against 4,000, no slip and no unflagged error; the RTL matches beat for beat. The lock rows of `make targets` use seed 30 and pass. The cause was not found. |
| ARC from +2 % with the threshold detector | missed target | 2 unflagged bit errors over one million bits in TRACK, threshold-detector errors at the archive density, not slips. With the Viterbi selected the model shows none; `top_vit_lock_ARC` shows none on the RTL over 60,000 bits. The lock rows run with the threshold detector, the default of the model's mode tables. |
| Back-to-back dropouts at the recommended `HOLD_LIMIT` (`top_defect_back_expire_DVD8`) | weakness | Two 500-bit dropouts 40 bits apart hold the timing loop once for 1,104 bits, so the hold of 600 bits expires and valid bits resume 322 bits after the second dropout instead of about 70. The defect-recovery target covers one dropout of up to 500 bits, and the timing loop page explains why the limit stays at 600. At a limit of 1,200 the same pair resumes after 74 bits (`top_defect_back_DVD8`). |
| Silent errors at legal but unsafe settings | weakness | With the Viterbi selected, `MU_SHIFT` below 7 drives the equalizer taps to saturation and wrong bits leave unflagged. A `BRIGHT_LEVEL` of 250 or more sees a bright defect late and leaves wrong bits unerased. The safe ranges are on the equalizer and defect pages; no hardware check guards them. |
| Default mode tables of the model keep a slow defect detector | weakness | `formats.py` programs `DECAY_SHIFT` 8 and `BRIGHT_LEVEL` 300 for streams without a defect, outside the defect page's recommended range. The defect tests program the recommended values. Moving every row needs every top-level test run again. |
| Closed-loop timing at low SNR | weakness | On the model, DVD8 loses lock at 14 dB, and BD4 at 14 dB with a 0.2 % offset stays in TRACK while its threshold decisions match the transmitted bits only about 53 % of the time, so its bits would leave unflagged. The loss-of-lock monitors do not see it. Not run on the RTL. |
| Accuracy measured with ideal timing | weakness | The 0.5 dB comparison runs the NCO open at the true bit instants, because the floating-point MLSE samples there too and the closed loop does not hold DVD8 at 14 dB. The closed-loop figures on the accuracy page predate the one-sample FIRs and were not run again. |
| Mutant 57 waived | weakness | `pend_valid_q` set to 1 at reset in `sw_framer_ctrl` survives. We believe it equivalent (reason in `dv/mutants/waivers.tsv`); eqy did not close. |
| Bounded or reduced proofs | weakness | The Viterbi ACS proof runs at 2-bit branch metrics, the NCO proofs restrict kicks to 1/64-bit steps, and the defect erasure proof runs on a 4-word line; each is unbounded at that size. The HOLD exit proof takes post-guards up to 63 bits and a word delay in place of the asymmetry unit and threshold detector; its top-level assertion covers the real path at every post-guard but only in the streams that the tests play. |
| `make pnr` incomplete | missed target | Five of twelve units are laid out (`sw_timing_loop` from its RTL before this release's HOLD and phase-error changes). The front end, interpolator, equalizer, Viterbi detector, framer, quality monitor and registers were not laid out; a `sw_framer` run was stopped in detailed routing with 12,719 violations left after two passes. |
| Gate-level simulation of the synthesized netlist only | weakness | `make gate` runs the whole block's netlist from X in Icarus and five register tests and six stream tests on it in Verilator, and `make gate-units` runs three units from X. All pass. Only the Yosys netlist before the floorplan repair is simulated, with zero delay. No repaired, placed or routed netlist has been simulated, and no SDF timing is used. |
| Counter saturation | weakness | The 32-bit and 48-bit counters are driven to saturation with `force` in the register test, not by real events. |
| Gate-level harness widths | weakness | Icarus cannot elaborate `sw_pkg`, so the gate-level harnesses carry the port widths and field positions by hand. A width change fails the run, but a field moved within the same width would not be seen. |
| Model register reads with units unselected | weakness | The model runs the Viterbi detector, the equalizer and the quality monitor only when a case selects or programs them, while the RTL always runs them. A measured stream that does not select them cannot compare `QM_MARGIN`, `QM_STATUS` or `CNT_VIT_DIS_LO` with the model, so those tests read no registers back. |
| Crossing term outside the default tables | weakness | The model's default mode tables keep `CROSS_SHIFT` 0, because two model tests assume the baseline loop off or asymmetry left in. Only the `_cross` tests run the recommended setting at the top level. |
