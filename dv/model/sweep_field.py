#!/usr/bin/env python3
"""Measure a gen_case.py stream on the top model over a range of one mode field."""

import argparse
import json
import sys

import gen_case
import measure
from sw_model import formats, top

FIGURES = ("lock_bits", "slips", "silent_errors", "misframed", "erased_fraction",
           "defect_resume_bits", "defect_silent_errors", "dc_excess")


def run(scenario, row, seed, bits, field, value, extra=None):
    name, overrides = gen_case.VARIANTS.get(scenario, (scenario, {}))
    chan, config, ready, spec = gen_case.build(scenario, row, seed, bits)
    fields = {**overrides, **(extra or {}), field: value}
    config.tables[0] = formats.mode_words(spec["row"], **fields)
    model = top.Top(config.lines(), ready)
    words = model.run(chan.valid, chan.adc)
    truth = {"transitions": chan.transitions, "nrz": chan.nrz,
             "frame_start": chan.frame_start, "defect": chan.defect}
    result = measure.measure(truth, words, chan.sampled_bits, model.trace.decisions)
    figures = {key: result[key] for key in FIGURES if key in result}
    if "baseline_error" in spec["targets"]:
        baseline = gen_case.baseline_figures(model, chan, spec)
        figures.update(baseline_error=baseline["error"], baseline_low=baseline["low"],
                       baseline_high=baseline["high"])
    failures = measure.check({**result, **figures}, spec["targets"])
    figures["targets_met"] = not failures
    return figures


def override(text):
    key, value = text.split("=", 1)
    return key, int(value, 0)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--scenario", required=True)
    parser.add_argument("--row", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--bits", type=int, default=20_000)
    parser.add_argument("--field", required=True, help="group__field, for example eq__mu_shift")
    parser.add_argument("--values", type=int, nargs="+", required=True)
    parser.add_argument("--set", type=override, nargs="*", default=[], metavar="FIELD=VALUE",
                        help="further fields held at one value")
    parser.add_argument("--json", help="write the figures to this file")
    args = parser.parse_args()

    points = []
    for value in args.values:
        figures = run(args.scenario, args.row, args.seed, args.bits, args.field, value,
                      dict(args.set))
        print(f"{args.field} {value:5d}  " + ", ".join(f"{k} {v}" for k, v in figures.items()),
              flush=True)
        points.append({"value": value, **figures})
    if args.json:
        with open(args.json, "w") as out:
            json.dump(points, out, indent=1)
    return 0


if __name__ == "__main__":
    sys.exit(main())
