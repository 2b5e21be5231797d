#!/usr/bin/env python3
"""Whether noise explains the unflagged wrong bits of a lock stream."""

import argparse
import json
import sys
from pathlib import Path

import numpy as np
from scipy import stats

import gen_case
import measure
from sw_model import channel, detect, formats, mlse, regs, top
from sw_model.words import BitWord

SETTLE_BITS = 20_000
EDGE_BITS = 600
# The top model runs on the ADC codes from this many bits before the bit under test to this
# many after it, which covers its lock and framing confirmation
BEFORE_BITS = 20_000
AFTER_BITS = 10_000
NOISE_SEEDS = (1, 2, 3)
PHASE_BINS = 4
LOOP_SETTLE_BITS = 2_000
# Bits each side of a wrong decision whose runs decide whether the RLL rules can see it
RUN_REACH = 12
ALIGN_REACH = 400


def case_stream(scenario, row, seed, bits, **changes):
    """The case's channel and register lines, the channel with changed generator arguments."""
    chan, config, ready, spec = gen_case.build(scenario, row, seed, bits)
    if changes:
        chan = channel.generate(spec["row"], bits, seed, **{**spec["channel"], **changes})
    return chan, config, ready


def hidden(decided, position, run_min):
    """A wrong decision is hidden when every run around it keeps the d constraint."""
    part = decided[max(position - RUN_REACH, 0) : position + RUN_REACH + 1].astype(np.int8)
    edges = np.flatnonzero(np.diff(part))
    return edges.size < 2 or np.diff(edges).min() >= run_min


def ideal_figures(noisy, clean, cfg, run_min):
    """Float slicer, bit-true threshold detector and float MLSE on the stream's own ADC codes
    at the true instants, the noise there, and the count of run-end shifts that noise is
    expected to leave hidden."""
    samples = mlse.ideal_samples(noisy, cfg)
    reference = mlse.ideal_samples(clean, cfg)
    nrz = noisy.nrz[: samples.size]
    counted = np.arange(SETTLE_BITS, samples.size - EDGE_BITS)
    noise = samples - reference
    sigma = float(np.std(noise[counted]))

    # The interpolator passes the full noise of an ADC sample but averages two between
    # samples, so the noise is taken per eighth of a sample of distance from the nearest one
    position = noisy.bit_time[: samples.size]
    distance = np.abs(position - np.round(position))
    phase = np.clip(np.floor(distance * 2 * PHASE_BINS).astype(int), 0, PHASE_BINS - 1)
    phase_sigma = np.array([np.std(noise[counted][phase[counted] == b]) for b in range(PHASE_BINS)])
    bit_sigma = phase_sigma[phase]

    sliced = (samples >= 0).astype(np.uint8)
    wrong = counted[sliced[counted] != nrz[counted]]
    hidden_bits = [int(k) for k in wrong if hidden(sliced, k, run_min)]

    # The bit-true threshold detector and RLL corrector on the same samples, rounded
    values = np.clip(np.round(samples), -512, 511).astype(int)
    words = [(j, BitWord(1, (4 * j) & 0xFFFF, tuple(int(v) for v in values[4 * j : 4 * j + 4]), 0))
             for j in range(values.size // 4)]
    decisions, _ = detect.run(words, cfg)
    corrected = np.array([(word.bits >> lane) & 1 for _, word in decisions for lane in range(4)],
                         dtype=np.uint8)
    inside = counted[counted < corrected.size]
    corrected_bits = [int(k) for k in inside[corrected[inside] != nrz[inside]]]
    decided, _ = mlse.detect(noisy, cfg)
    mlse_wrong = counted[decided[counted] != nrz[counted]]

    # A bit at the end of a run longer than run_min can move to the next run unseen
    edges = np.flatnonzero(np.diff(nrz.astype(np.int8))) + 1
    starts = np.concatenate([[0], edges])
    lengths = np.diff(np.concatenate([starts, [nrz.size]]))
    run_length = np.repeat(lengths, lengths)
    run_end = np.zeros(nrz.size, dtype=bool)
    run_end[starts] = True
    run_end[starts[1:] - 1] = True
    run_end[-1] = True
    margin = reference * (2.0 * nrz - 1.0)
    chance = stats.norm.sf(margin / bit_sigma)
    movable = counted[run_end[counted] & (run_length[counted] > run_min)]
    return {
        "bits": int(counted.size),
        "sigma": sigma,
        "phase_sigma": [float(value) for value in phase_sigma],
        "expected_errors": float(chance[counted].sum()),
        "slicer_errors": int(wrong.size),
        "slicer_hidden_bits": hidden_bits,
        "detector_error_bits": corrected_bits,
        "mlse_errors": int(mlse_wrong.size),
        "expected_hidden": float(chance[movable].sum()),
        "samples": samples,
        "reference": reference,
        "mlse": decided,
        "bit_sigma": bit_sigma,
        "margin": margin,
        "movable": movable,
    }


def window_run(chan, config, ready, bit, ideal=None):
    """Top model on the ADC codes around a bit, measured against the transmitted bits, with
    the detector's own sample of that bit. Given the ideal figures of the same stream, the
    spread of the detector's samples about the noise-free ones is taken after the lock too."""
    first = max(bit - BEFORE_BITS, 0)
    last = min(bit + AFTER_BITS, chan.sampled_bits)
    begin = int(chan.bit_time[first] // 4)
    end = int(chan.bit_time[last] // 4)
    origin = int(np.floor(chan.timeline.positions(np.array([4.0 * begin]))[0]))
    model = top.Top(config.lines(), ready)
    words = model.run(chan.valid[begin:end], chan.adc[begin:end])
    starts = chan.frame_start[(chan.frame_start >= origin) & (chan.frame_start < last)] - origin
    truth = {"transitions": chan.transitions[origin:last], "nrz": chan.nrz[origin:last],
             "frame_start": starts, "defect": chan.defect[origin:last]}
    result = measure.measure(truth, words, None, model.trace.decisions)

    # The detector's bit of the transmitted bit, by the best match of its decisions
    decided = np.array(model.detect.out, dtype=np.int8)
    sample = np.array(model.detect.y[: decided.size])
    sent = chan.nrz[bit - ALIGN_REACH : bit + ALIGN_REACH].astype(np.int8)
    guess = bit - origin
    candidates = [n for n in range(guess - ALIGN_REACH, guess + ALIGN_REACH)
                  if n >= ALIGN_REACH and n + ALIGN_REACH <= decided.size]
    matches = [np.mean(decided[n - ALIGN_REACH : n + ALIGN_REACH] == sent) for n in candidates]
    index = candidates[int(np.argmax(matches))]
    figures = {
        "lock_bits": result["lock_bits"],
        "slips": result["slips"],
        "silent_errors": result["silent_errors"],
        "silent_error_bits": [origin + k for k in result["silent_error_bits"]],
        "detector_sample": int(sample[index]),
    }
    if ideal is not None and result["lock_bits"] is not None:
        bits = np.arange(origin + result["lock_bits"] + LOOP_SETTLE_BITS, last - EDGE_BITS)
        bits = bits[(bits - bit + index >= 0) & (bits - bit + index < sample.size)]
        own = sample[bits - bit + index]
        figures["loop_sigma"] = float(np.std(own - ideal["reference"][bits]))
        figures["ideal_sigma"] = float(np.std(ideal["samples"][bits] - ideal["reference"][bits]))
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--scenario", choices=("lock", "lock_slow"), required=True)
    parser.add_argument("--row", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--bits", type=int, required=True)
    parser.add_argument("--bit", type=int, required=True, help="transmitted bit under test")
    parser.add_argument("--json", help="write the figures here")
    args = parser.parse_args()

    fmt = formats.find(args.row)
    cfg = formats.mode_cfg(args.row)
    case = (args.scenario, args.row, args.seed, args.bits)
    noisy, config, ready = case_stream(*case)
    clean, _, _ = case_stream(*case, snr_db=None)
    ideal = ideal_figures(noisy, clean, cfg, fmt.run_min)
    k = args.bit
    noise = float(ideal["samples"][k] - ideal["reference"][k])
    sigma = ideal["bit_sigma"][k]
    figures = {
        "case": {"scenario": args.scenario, "row": args.row, "seed": args.seed, "bits": args.bits,
                 "bit": k},
        "ideal": {key: value for key, value in ideal.items()
                  if key not in ("samples", "reference", "mlse", "bit_sigma", "margin", "movable")},
        "bit": {"sent": int(noisy.nrz[k]), "noise_free_sample": float(ideal["reference"][k]),
                "ideal_sample": float(ideal["samples"][k]), "sigma": float(sigma),
                "noise_sigmas": noise / sigma,
                "mlse_bit": int(ideal["mlse"][k])},
        "windows": {},
    }

    viterbi = regs.Config(tables=[list(t) for t in config.tables], regs=list(config.regs),
                          timed=list(config.timed))
    viterbi.tables[0] = formats.mode_words(args.row, detect__detector=1)
    runs = {"stream": (noisy, config, ready), "no noise": (clean, config, ready),
            "no offset": case_stream(*case, freq_offset=0.0), "viterbi": (noisy, viterbi, ready)}
    for noise_seed in NOISE_SEEDS:
        runs[f"noise seed {noise_seed}"] = case_stream(*case, noise_seed=noise_seed)
    for name, (chan, lines, stalls) in runs.items():
        figures["windows"][name] = window_run(chan, lines, stalls, k,
                                              ideal if name == "stream" else None)

    # The loop adds its own jitter and baseline wander to the noise of the ideal instants
    stream = figures["windows"]["stream"]
    if "loop_sigma" in stream:
        scale = stream["loop_sigma"] / stream["ideal_sigma"]
        figures["ideal"]["loop_expected_hidden"] = float(
            stats.norm.sf(ideal["margin"] / (ideal["bit_sigma"] * scale))[ideal["movable"]].sum())

    ideal_part = figures["ideal"]
    print(f"{args.scenario} {args.row} seed {args.seed}, bit {k}")
    phases = " ".join(f"{value:.2f}" for value in ideal_part["phase_sigma"])
    print(f"  ideal timing, {ideal_part['bits']} bits: noise sigma {ideal_part['sigma']:.2f} "
          f"(by eighths of a sample from the nearest ADC sample: {phases})")
    print(f"  slicer errors {ideal_part['slicer_errors']} (expected {ideal_part['expected_errors']:.2f}), "
          f"hidden from the RLL rules {ideal_part['slicer_hidden_bits']} "
          f"(expected {ideal_part['expected_hidden']:.2f}), MLSE errors {ideal_part['mlse_errors']}")
    print(f"  bit-true threshold detector and corrector, wrong bits {ideal_part['detector_error_bits']}")
    bit = figures["bit"]
    print(f"  bit {k}: sent {bit['sent']}, noise-free {bit['noise_free_sample']:.1f}, "
          f"with noise {bit['ideal_sample']:.1f} ({bit['noise_sigmas']:+.2f} of sigma "
          f"{bit['sigma']:.2f} there), MLSE decides {bit['mlse_bit']}")
    for name, window in figures["windows"].items():
        print(f"  top model, {name}: lock {window['lock_bits']}, slips {window['slips']}, "
              f"unflagged wrong {window['silent_error_bits']}, "
              f"detector sample {window['detector_sample']}")
    stream = figures["windows"]["stream"]
    if "loop_sigma" in stream:
        print(f"  closed loop: detector noise {stream['loop_sigma']:.2f} against {stream['ideal_sigma']:.2f} "
              f"at the true instants, expected hidden "
              f"{figures['ideal']['loop_expected_hidden']:.2f} over the stream")
    if args.json:
        Path(args.json).parent.mkdir(parents=True, exist_ok=True)
        Path(args.json).write_text(json.dumps(figures, indent=1) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
