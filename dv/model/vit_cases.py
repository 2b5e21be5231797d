#!/usr/bin/env python3
"""Top-level cases with the Viterbi detector selected, written like gen_case.py writes its own."""

import argparse
import json
from pathlib import Path

import numpy as np

import gen_case
from sw_model import channel, formats, top

# Name: (stream of gen_case.py, mode overrides, extra)
SCENARIOS = {
    "vit_clean": ("clean", {}, {}),
    "vit_noisy": ("noisy", {}, {}),
    "vit_backpressure": ("noisy", {}, {"ready": 0.6}),
    "vit_switch_target": ("switch_target", {}, {}),
    "vit_soft_reset": ("soft_reset", {}, {}),
    "vit_pinned": ("pinned", {}, {}),
    "vit_limits": ("noisy", {"detect__level_a": 127, "detect__level_b": 127, "eq__mu_shift": 0,
                             "eq__tap_init": [-512, 511] * 5 + [511], "vit__threshold": 1}, {}),
    "vit_freeze_leak": ("noisy", {"eq__mu_shift": 6, "eq__leak_shift": 6, "vit__threshold": 2},
                        {"adapt": ((0.3, 0x3), (0.45, 0x1), (0.6, 0x0))}),
}

# Streams whose every non-erased bit must match the truth
SILENT_FREE = ("vit_clean", "vit_noisy", "vit_backpressure", "vit_switch_target", "vit_soft_reset")


def viterbi_words(row, **overrides):
    return formats.mode_words(row, detect__detector=1, **overrides)


def build(name, row, seed, bits):
    """Channel, register programming, tready and targets of one case."""
    stream, overrides, extra = SCENARIOS[name]
    chan, config, ready, spec = gen_case.build(stream, row, seed, bits)
    row = spec["row"]
    config.tables[0] = viterbi_words(row, **overrides)
    if spec.get("other") is not None:
        config.tables[1] = viterbi_words(spec["other"], **overrides)

    rng = np.random.default_rng(seed + 1)
    if "ready" in extra:
        clocks = chan.valid.size
        ready = (rng.random(clocks) < extra["ready"]).astype(np.uint8)
    for share, value in extra.get("adapt", ()):
        clock = gen_case.bit_clock(chan, int(bits * share))
        config.timed.append((clock, "ADAPT_CTRL", value))
    config.timed.sort(key=lambda item: item[0])

    spec["targets"] = {"silent_errors": 0} if name in SILENT_FREE else {}
    return chan, config, ready, spec


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--scenario", required=True, choices=sorted(SCENARIOS))
    parser.add_argument("--row", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--bits", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--no-expect", action="store_true", help="skip the model run")
    args = parser.parse_args()

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    chan, config, ready, spec = build(args.scenario, args.row, args.seed, args.bits)
    (out / "config.txt").write_text("\n".join(config.lines()) + "\n")
    top.write_adc(out / "adc.txt", chan.valid, chan.adc)
    channel.write_truth(chan, out / "truth.txt")
    if ready is not None:
        (out / "ready.txt").write_text("".join(f"{v}\n" for v in ready))
    info = {
        "scenario": args.scenario,
        "seed": args.seed,
        "bits": args.bits,
        "sampled_bits": chan.sampled_bits,
        "channel": chan.params,
        "row": spec["row"],
        "targets": spec["targets"],
        "switch_bit": spec.get("switch_bit"),
    }
    (out / "case.json").write_text(json.dumps(info, indent=1, default=str) + "\n")
    if not args.no_expect:
        top.run_case(out)


if __name__ == "__main__":
    main()
