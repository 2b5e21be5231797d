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
38 minutes on eight cores. Every target runs from the repository root and writes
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
lock-quality check erases its settling windows.

| Figure | Target | Result | Make target |
|---|---|---|---|
| Lock from 2 %, 60,000-bit streams with 0.5 % modulation, CD8, DVD8 (-2 %), BD1 (-2 %), ARC | 4,000 bits | 984, 909, 867 and 2,483 bits, first unflagged bit 8,977, 3,154, 4,082 and 51,203 (on CD8 and ARC set by false dropout flags on clean data, with bits unflagged from 1,847 and 6,014 before them), no slip, no unflagged error | `make test` (`top_lock_*_ci`) |
| Lock on the three seeds that locked late before the digital-sum gate and the PHASE_ACQ retry, BD2 seed 30, BD4 seed 35, ARC seed 33 | 4,000 bits | 1,979, 886 and 2,940 bits (15,997, 4,571 and 5,708 before), no slip, no unflagged error | `make test` (`top_lock_short_*`) |
| Lock with the Viterbi selected, ARC | 4,000 bits, no unflagged error | 1,860 bits, no unflagged error | `make test` (`top_vit_lock_ARC`) |
| Defect recovery, 500-bit dropout (BD2, DVD8), bright defect (BD4), 500-bit dropout over a sync (CD24, DVD8, BD4, ARC) | no slip, valid bits within 300 bits, every wrong bit erased | resume after 73 to 124 bits, no slip, no unflagged error | `make test` (`top_dropout_*`, `top_bright_BD4`, `top_dropout_sync_*`) |
| False first match in TRACK, BD4 and ARC | no misframed bit unflagged | every frame framed on the false match erased or flagged, no unflagged error | `make test` (`top_false_match_*`) |
| Mode switching at a frame boundary, BD4-DVD8, CD24-BD2, ARC target change, CD2-DVD1 (period ratio 3), round trip, late arm | no bit lost or duplicated | none lost or duplicated, bit-identical to the model | `make test` |
| Detector accuracy, bit-true Viterbi against a floating-point MLSE at a BER of 1e-4, ideal timing | within 0.5 dB | DVD8 10.96 against 11.02 dB, BD4 10.41 against 10.12 dB, ARC 11.76 against 11.80 dB, measured before the lock-quality check joined the model and not rerun | `make targets-accuracy` |
| RTL against the bit-true model | bit-identical | every beat and register read identical in every top-level stream test, the known failures included | `make test` |
| Unit and top-level tests | all pass | 222 passed, 0 failed, 16 known failures (see Known issues) | `make test` |
| Model tests | all pass | 134 passed, 0 failed | `make model` |
| Proofs | all pass | 33 of 33 SymbiYosys jobs pass | `make formal` |
| Mutants | killed or proved equivalent, at most two waived | 52 killed, 2 proved equivalent by eqy, 1 waived (row 57, reason in `dv/mutants/waivers.tsv`) | `make mutants` |
| Line and branch coverage, cover points | 90 %, every cover point | 99.4 % of lines, 97.4 % of branch arms, 9 of 9 cover points | `make coverage` |
| Slow-corner setup slack at 80 MHz after the flow's placement and `repair_timing`, `sw_adeq` | 0 ns or better | +0.501 ns, 86,368 cells, hold +0.327 ns | `make synth-place` |
| Layout of `sw_regs` alone at 80 MHz | routed, no DRC, no negative slack | routed, 0 DRC errors, worst setup slack +0.953 ns and hold slack +0.140 ns over both corners, 21,801 cells, 0.44 mm2 of cell area, on this release's RTL before the lock-quality clamp maxima moved to 31 and 255 | `make pnr` (its step for this unit) |
| Layout of `sw_timing_loop`, `sw_defect`, `sw_out_fifo`, `sw_detect`, `sw_asym` at 80 MHz | routed, no DRC, no negative slack | all five routed with 0 DRC errors and positive slack at both corners, on their RTL and constraints before this release (implementation page) | `make pnr` (its steps for these units) |
| Synthesized netlists of all 13 units, from X in Icarus | every control output known after reset | pass on every unit, 8,079 to 8,087 clocks each with a reset in mid-traffic, on netlists of this release's RTL (run unit by unit with `dv/gate/run_gate.sh reset`, the command of `make gate-units`) | `make gate-units` |

## Known issues

Each line is a failing test, a missed target, a weakness or a check not run, with its
reason. The failing tests are listed in `dv/known_failures.txt`, so they are run and
reported but do not fail CI.

| Item | Kind | Reason |
|---|---|---|
| DC step of 40 sample units at `BASELINE_SHIFT` 2 and `CROSS_SHIFT` 0 (`top_asym_dc_step_bypass_ARC`) | failing test, data corruption at an unsafe setting | 27 wrong bits leave without an erasure flag (1,833 before the lock-quality check). Why the check passes the windows that hold them was not traced. |
| Asymmetry streams at `BASELINE_SHIFT` 2 or 8 with `CROSS_SHIFT` 0 (five `top_asym_*` streams at shift 2, six `top_asym_*_shift8` streams and the 200,000-bit `top_asym_dc_step_bypass_ARC_shift8_long` of `make targets`) | failing tests | Marks 10 % long or short or a DC step leave a real LMS mean error, so the check erases the stream after lock, or the loop relocks late. No unflagged wrong bit in any of them except the line above. Three of them (`top_asym_neg_bypass_BD2_shift8`, `top_asym_pos_bypass_ARC_shift8`, `top_asym_neg_limit_ARC_shift8`) passed before the check. The asymmetry page calls `CROSS_SHIFT` 0 unsafe on such media. |
| DC step and short marks at the recommended shifts (`top_asym_dc_step_bypass_ARC_cross`, `top_asym_neg_limit_ARC_cross`, `top_asym_neg_bypass_DVD8_cross`) | failing tests | The archive DC step breaks lock and the loop does not return to TRACK in 20,000 bits (every bit erased, none wrong). The short-mark streams lock at 6,585 bits or leave the baseline 5.5 units off against 4. |
| Dropout during acquisition (`top_defect_acquire_BD2`) | failing test | The HOLD to FREQ_ACQ step after the dropout counts as a loss of lock, which restarts every adaptive loop, and the timing loop then stays in FREQ_ACQ. Every bit is erased, none wrong. It passed before the check and the late-lock changes. |
| Erasure after some frame-boundary switches | weakness | After the CD2 to DVD1 switch (`top_switch_ratio`) the check erases the rest of the stream. The equalizer taps reload to the identity after a mean-square failure and do not reach the new format's response within the window. The test's switch targets pass. |
| `MEAN_LIMIT` above 20 | weakness | The clamp allows up to 31, and a baseline 20 units off then passes the mean test. The recommended value is 16. |
| Closed-loop timing at the operating point | missed target | The timing loop does not hold lock at the SNR where the Viterbi detector reaches a BER of 1e-4 (DVD8 11 dB, BD4 10.4 dB, ARC 11.8 dB): the phase detector's noise from threshold decisions exceeds the lock and loss levels, and stage 1 of the frequency detector counts noise runs (accuracy page). No closed-loop BER is given. |
| `make targets` not run on this release | check not run | The million-bit lock rows, the lock sweep over seeds (`make targets-lock-seeds`, 18 worst-seed streams), the silent-failure sweep and the long asymmetry streams were last run before the lock-quality check's final rules. Their figures on the accuracy page say so. |
| Equalizer and Viterbi model replays | weakness | The model tests that replay the unit generators' stimulus compare output words, taps and levels only, and leave out the re-init cases and the error export, which the model's replay does not read. The unit testbenches check both against the generators. |
| `make pnr` incomplete | missed target | `sw_regs` is routed on this release with no DRC error and positive slack at both corners. A `sw_framer` layout with the same configuration was stopped in detailed routing with 5,755 violations left after three passes (12,719 after two passes with the stock global-routing layer adjustment), so the framer misses after two real attempts. The front end, interpolator, equalizer, Viterbi detector, quality monitor and lock-quality check were not laid out, and the five units laid out earlier were not rerun on this RTL. |
| Whole block through placement | check not run | Synthesis for placement finished in 50 minutes with 634,108 cells and 6.77 mm2 of cell area, and the run was stopped at the floorplan to leave the machine to the release's CI; placement and `repair_timing` of the whole block were not reached. |
| Mutant 57 waived | weakness | `pend_valid_q` set to 1 at reset in `sw_framer_ctrl` survives. We believe it equivalent (reason in `dv/mutants/waivers.tsv`); eqy did not close. |
| Bounded or reduced proofs | weakness | The Viterbi ACS proof runs at 2-bit branch metrics, the NCO proofs restrict kicks to 1/64-bit steps, the defect erasure proof runs on a 4-word line, and the HOLD exit proof takes post-guards up to 63 bits with a word delay in place of the asymmetry unit and threshold detector. The packer proof is bounded at 9 clocks (k-induction fails from an unreachable state) and the framer verdict proof at 12 clocks. |
| Counter saturation | weakness | The 32-bit and 48-bit counters are driven to saturation with `force` in the register test, not by real events. |
| Gate-level simulation of the synthesized netlist only | weakness | `make gate` ran the whole block's netlist from X and register and stream tests on it on an earlier RTL, and was not rerun on this one. Only the Yosys netlist before the floorplan repair is simulated, with zero delay. No repaired, placed or routed netlist has been simulated, and no SDF timing is used. |
| Gate-level harness widths | weakness | Icarus cannot elaborate `sw_pkg`, so the harnesses take their port widths from one include copied from it, and field positions inside a port are written by hand. A width change, an open netlist input or an unknown harness input fails the run, but a field moved within the same width would not be seen. |
