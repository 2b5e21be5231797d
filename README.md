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
  loss-free compactor into dense four-bit words.
- Timing loop with a two-stage frequency detector (run-length violations, then frame
  length), a target-aware zero-crossing phase detector, a proportional-integral filter
  with separate acquisition and tracking gains, and a FREQ_ACQ, PHASE_ACQ, TRACK, HOLD,
  HOLD_EXPIRED state machine that relocks on its own.
- Threshold detector for PR(a,b,a) and PR(a,b,b,a) with the RLL-based bit correction
  of the reference paper for d = 1 and d = 2.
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
It runs `lint`, `elab`, `test`, `formal` and `mutants`. Every target runs from the
repository root and writes to `build/`.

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
| RTL against the bit-true model | bit-identical | every beat identical in every top-level stream test | `make test` |
| Top-level and unit tests | all pass | see the test log | `make test` |
| Proofs | all pass | see the proof log | `make formal` |
| Mutants | 30 killed or proved equivalent | see `doc/mutants.rst` | `make mutants` |
| Line and branch coverage | 90 % | see `doc/coverage.rst` | `make coverage` |
| Slow-corner setup slack at 80 MHz, whole block, before placement | 0 ns or better | fails, see Known issues | `make synth` |

## Known issues

