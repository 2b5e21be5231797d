# Stanwood-PRML

Stanwood-PRML is a multi-format PRML read channel for optical storage, written in
SystemVerilog for one 80 MHz clock on IHP SG13G2. It takes four 8-bit ADC samples per
clock, recovers timing by interpolation, decides bits with a threshold detector and RLL
corrector, frames them on the disc's sync patterns and delivers up to 300 Mb/s of channel
bits on a 32-bit AXI4-Stream with per-bit erasure flags. Control and status use APB4 with
one interrupt.

```
            +-----------+   +-------------------+   +--------------------+
 ADC 4x8 -->| front end |-->| interpolator, NCO |-->| threshold detector |--+
            | gain, D,  |   | and compactor     |   | and RLL corrector  |  |
            | 15-tap FIR|   +-------------------+   +--------------------+  |
            +-----------+        ^  step, kick          |  decisions        | word-gated
                                 |                      v                   | delay line
                                 |              +-------------+             v
                                 +--------------| timing loop |<-- syncs --+----------+
                                                | FD, PD, PI, |            | sync and |
                                                | lock FSM    |            | framer,  |
                                                +-------------+            | packer   |
                                                                           +----------+
                                                                                |
 APB4 <--> registers, mode tables, interrupt        AXI4-Stream <-- output FIFO <+
```

## Features

- Four samples per clock at 320 MS/s, decimation by 1, 2, 4 or 8, digital gain, offset
  and a programmable 15-tap FIR.
- 24-bit NCO with a table-plus-Newton reciprocal, four parabolic interpolators and a
  loss-free compactor into dense words of four samples.
- Timing loop with a two-stage frequency detector (run-length violations, then frame
  length), a target-aware zero-crossing phase detector, a proportional-integral filter
  with separate acquisition and tracking gains, and a FREQ_ACQ, PHASE_ACQ, TRACK, HOLD,
  HOLD_EXPIRED state machine that relocks on its own.
- Threshold detector for PR(a,b,a) and PR(a,b,b,a) with the RLL-based bit correction
  of "A Robust PRML Read Channel with Digital Timing Recovery for Multi-Format Optical
  Disc" (ISCAS 2006) for d = 1 and d = 2.
- Framer with four correlators, error tolerance, a sync window, flywheel, slip
  realignment and conversion of decided levels to transitions.
- Four mode tables with working copies that switch at a frame boundary or on command.
- A 16-entry output FIFO that never stalls the channel and flags every loss.

The adaptive equalizer, the adaptive Viterbi detector, the defect detector, the asymmetry
control with the limit equalizer and the quality monitor are not built yet. Their
register fields are already in the mode tables.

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
It runs `lint`, `elab`, `test`, `formal`, `mutants` and `coverage`, in about 18 minutes
on eight cores. Every target runs from the repository root and writes to `build/`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every file list |
| `make elab` | Yosys reads the whole design and fails on a latch, loop, undriven or multiply driven net |
| `make test` | unit and top-level tests, fixed seeds, assertions on, random initial state |
| `make formal` | every SymbiYosys proof |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each against its test |
| `make model` | tests of the bit-true model and the channel generator |
| `make coverage` | line and branch coverage of the RTL over the test suite |
| `make targets` | the lock target at every rate row over one million bits (outside CI) |
| `make synth` | synthesis and timing at the slow corner (outside CI) |

Tools: Verilator 5.052, slang, Yosys 0.69 with the slang front end, SymbiYosys, Python 3.11
with NumPy and SciPy, and OpenROAD-flow-scripts with the IHP SG13G2 kit for layout.

## Measured results

Each figure names the make target that measured it. The lock rows use 1,000,000-bit
streams from the channel generator with a 2 % frequency offset (``lock`` fast,
``lock_slow`` slow), 0.5 % sinusoidal rate modulation over 50,000 bits, seed 30, and
every output beat of the RTL matched the bit-true model before `measure.py` ran.

| Figure | Target | Result | Make target |
|---|---|---|---|
| Lock from +2 %, CD1, CD8, CD24 | 4,000 bits | 925, 633, 790 bits, no slip | `make targets` |
| Lock from -2 %, CD1, CD8, CD24 | 4,000 bits | 1,153, 1,605, 715 bits, no slip | `make targets` |
| Lock from +2 %, DVD1, DVD4, DVD8 | 4,000 bits | 794, 915, 730 bits, no slip | `make targets` |
| Lock from -2 %, DVD1, DVD4, DVD8 | 4,000 bits | **8,706**, 2,127, 1,640 bits, no slip | `make targets` |
| Lock from +2 %, BD1, BD2, BD4 | 4,000 bits | 1,014, 1,153, 1,141 bits, no slip | `make targets` |
| Lock from -2 %, BD1, BD2, BD4 | 4,000 bits | 693, 680, 1,305 bits, no slip | `make targets` |
| Lock from +2 % and -2 %, ARC | 4,000 bits | 2,124 and 726 bits, no slip, 2 unflagged bit errors each | `make targets` |
| RTL against the bit-true model | bit-identical | every beat identical in all 31 top-level stream tests | `make test` |
| Unit and top-level tests | all pass | 80 passed, 0 failed, 1 known failure (`top_sync_run_CD8`) | `make test` |
| Proofs | all pass | 11 of 11 SymbiYosys jobs pass | `make formal` |
| Mutants | 30 killed or proved equivalent, at most two waived | 28 killed, 2 proved equivalent by eqy, none waived | `make mutants` |
| Line and branch coverage, cover points | 90 %, every cover point | 99.5 % of lines, 96.9 % of branch arms, 8 of 8 cover points | `make coverage` |
| Slow-corner setup slack at 80 MHz, `sw_interp` before placement | 0 ns or better | -12.03 ns, 175,050 cells | `syn/synth.sh` (the unit step of `make synth`) |
| Layout of `sw_timing_loop` at 80 MHz | routed, no DRC, no negative slack | 16,816 cells, after global route setup +0.047 ns and hold +0.200 ns, detailed routing ended with 0 violations, final report not yet produced | `make pnr` (its `sw_timing_loop` step) |
| Slow-corner setup slack at 80 MHz, whole block before placement | 0 ns or better | fails, 386,092 cells on the RTL before the last interpolator restructure, see Known issues | `make synth` |

## Known issues

Each line is a failing test, a missed target, a weakness found in review or a feature
not yet built, with its reason.

| Item | Kind | Reason |
|---|---|---|
| `top_sync_run_CD8` fails (listed in `dv/known_failures.txt`) | failing test | An 11T data run beside the CD sync makes an exact match 11 bits off. Stage 2 of the frequency detector takes the false distance and the framer starts frames off the transmitted start: 82 unflagged bit errors and 6 misframed frames in 30,000 bits. The fix belongs in the framer (reject a match 11 bits from a found one) or in stage 2. |
| DVD1 from -2 % locks at 8,706 bits | missed target | For DVD the run-length limit sits above the sync's 14T run, so a fast NCO shows no long-run violation and stage 1 lives on slip evidence alone. On this stream the early syncs are missed, so stage 2 gets no distance inside its range either. Two rounds of loop changes did not close it. |
| ARC lock streams carry 2 unflagged bit errors per million bits | weakness | Threshold-detector errors at the archive density in TRACK, not slips. The Viterbi detector that should remove them is not built. |
| 80 MHz is not met before placement | missed target | `sw_interp` times at -12.03 ns with 175,050 cells after two rounds of restructuring. Its 24 x 21 products need a second stage each and the loop product `(phi >>> 12) * g` must become an adder-tracked register, which changes latencies on the unit page. The whole block synthesized to 386,092 cells, well over the 80,000 to 110,000 cell budget, and before placement its worst paths are the unbuffered soft-reset net and ABC's buffer chains. |
| `make pnr` is incomplete | missed target | Only `sw_timing_loop` was laid out, and its final report step has not completed, so the sign-off numbers of `syn/pnr.sh` are missing. The front-end layout stopped in detailed routing. The other units were not laid out. |
| Gate-level check from X | not run | The synthesized netlist has not been run through a top-level test in Icarus. |
| A PR(a,b,a) to PR(a,b,b,a) switch can leave bit B up to 0.485 bit late | weakness | When bit B would fall in the same sample interval as bit B - 1, the half-bit step is clamped and the timing loop removes the rest (see the interpolator page). |
| HOLD drops framing | weakness | The framer leaves framing whenever the loop leaves TRACK, HOLD included, so a defect costs a reframe at the next sync. This works against the defect-recovery target once the defect detector exists. |
| Compactor and packer proofs are bounded | weakness | The compactor proof runs to depth 24 and the packer proof to depth 9 at 8-bit words, because induction did not close. |
| Counter saturation | weakness | The 32-bit and 48-bit counters are driven to saturation with `force` in the register test, not by real events. |
| Adaptive equalizer, adaptive Viterbi, defect detector, asymmetry control with the limit equalizer, quality monitor and capture buffer | not built | Their mode-table fields and interrupt bits exist. The lock, accuracy, defect and mode-switch targets that depend on them are not measured. |
