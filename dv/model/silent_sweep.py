#!/usr/bin/env python3
"""Silent failures of the top model over SNR, offset, marks, DC steps and defects."""

import argparse
import json
import sys
from multiprocessing import Pool

import numpy as np

import gen_case
import measure
from sw_model import channel, formats

# The PR(a,b,b,a) rows take the DVD8 operating point and the BD rows the BD4 one
OPERATING_DB = gen_case.OPERATING_DB
REFERENCE_ROW = {"abba": "DVD8", "aba": "BD4"}
# SNR steps in dB from the operating point, None for no noise, of the plain and the
# stressed points
GRIDS = {
    "full": ((-3, -2, -1, 0, 3, 6, None), (0, 3, None)),
    "reduced": ((-3, 0, 6, None), (0,)),
}
OFFSET = 0.02
MODULATION = 0.005
# More wrong unflagged bits than this in one window of output is a loop that has lost its
# signal, not isolated detection errors
BURST_WINDOW = 256
BURST_ERRORS = 16
DEFECT_BITS = 500
LOCK_LIMIT = 4000


def operating_point(row):
    if row in OPERATING_DB:
        return OPERATING_DB[row]
    return OPERATING_DB[REFERENCE_ROW[formats.find(row).target]]


def conditions(row, grid):
    """(name, SNR in dB or None for no noise, channel arguments, stress) of every point.
    The stressed points run from the +2 % offset with modulation."""
    point = operating_point(row)
    snr = lambda step: None if step is None else point + step
    moving = {"freq_offset": OFFSET, "modulation": MODULATION}
    plain_steps, stress_steps = GRIDS[grid]
    items = []
    for step in plain_steps:
        items.append(("offset 0", snr(step), {}, None))
        items.append(("offset +2%", snr(step), moving, None))
        items.append(("offset -2%", snr(step), {**moving, "freq_offset": -OFFSET}, None))
    for step in stress_steps:
        items.append(("marks long", snr(step), {**moving, "asymmetry": gen_case.ASYMMETRY}, None))
        items.append(("marks short", snr(step), {**moving, "asymmetry": -gen_case.ASYMMETRY}, None))
        for stress in ("DC step", "dropout", "bright"):
            items.append((stress, snr(step), moving, stress))
    return items


def window_errors(transitions, data, keep):
    """Wrong unflagged bits in each window of the output. A window takes the offset of its
    last clean match, and windows before the first clean match take that one."""
    windows = []
    offset = None
    for first in range(0, data.size, BURST_WINDOW):
        size = min(BURST_WINDOW, data.size - first)
        if np.count_nonzero(keep[first : first + size]) < max(size // 4, 1):
            continue
        reach = (-measure.FIRST_SEARCH, measure.FIRST_SEARCH) if offset is None else (
            offset - measure.SEARCH, offset + measure.SEARCH)
        found, score = measure.best_offset(transitions, data, keep, first, size, *reach)
        if found is not None and score >= measure.CLEAN_MATCH:
            offset = found
        windows.append((first, size, offset))
    known = [offset for _, _, offset in windows if offset is not None]
    if not known:
        return [int(np.count_nonzero(keep[first : first + size])) for first, size, _ in windows]
    return [int(measure.mismatches(transitions, data, keep, first, size,
                                   known[0] if offset is None else offset).sum())
            for first, size, offset in windows]


def run_point(job):
    row, name, snr, args, stress, seed, bits = job
    rng = np.random.default_rng(seed)
    fields = {"detect__detector": 1}
    params = {"phase": float(rng.uniform(0.0, 1.0)), "snr_db": snr, **args}
    if stress in ("dropout", "bright"):
        params["defects"] = [(stress, bits // 2, DEFECT_BITS)]
        fields.update(gen_case.DEFECT_FIELDS)
    chan = channel.generate(row, bits, seed, **params)
    if stress == "DC step":
        clock = gen_case.bit_clock(chan, bits // 2)
        raised = chan.adc[clock:].astype(np.int16) + gen_case.DC_STEP_CODES
        chan.adc[clock:] = np.clip(raised, 0, 255).astype(np.uint8)

    config = gen_case.regs.Config()
    config.tables[0] = formats.mode_words(row, **fields)
    model = gen_case.top.Top(config.lines())
    beats = model.run(chan.valid, chan.adc)
    truth = {"transitions": chan.transitions, "nrz": chan.nrz,
             "frame_start": chan.frame_start, "defect": chan.defect}
    result = measure.measure(truth, beats, chan.sampled_bits, model.trace.decisions)

    transitions = chan.transitions[: chan.sampled_bits].astype(np.int8)
    data, erase, _ = measure.output_bits(beats)
    counts = window_errors(transitions, data, ~erase)
    burst = sum(count for count in counts if count > BURST_ERRORS)
    silent = (result["slips"] + result["misframed_unflagged"] + burst + result["unaligned_bits"]
              + result.get("defect_silent_errors", 0))
    names = [event for _, event, _ in model.trace.events]
    # The lock target holds from the operating point up
    judged = snr is None or snr >= operating_point(row) - 1e-9
    lock = result["lock_bits"]
    late = judged and (lock is None or lock > LOCK_LIMIT)
    return {
        "row": row, "condition": name, "snr": snr, "seed": seed,
        "lock": lock, "first_unflagged": result["first_unflagged_bits"], "late": late,
        "losses": names.count("lock_lost"),
        "slips": result["slips"], "misframed": result["misframed"],
        "misframed_unflagged": result["misframed_unflagged"],
        "burst_bits": burst, "unaligned_bits": result["unaligned_bits"],
        "defect_silent": result.get("defect_silent_errors", 0),
        "isolated": sum(counts) - burst, "erased": result["erased_fraction"],
        "silent": silent,
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rows", nargs="+", default=list(formats.FORMATS))
    parser.add_argument("--size", type=int, default=1, help="seeds per point")
    parser.add_argument("--grid", choices=sorted(GRIDS), default="full")
    parser.add_argument("--first-seed", type=int, default=100)
    parser.add_argument("--bits", type=int, default=20_000)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--json", help="write every point to this file")
    args = parser.parse_args()

    jobs = [(row, name, snr, channel_args, stress, seed, args.bits)
            for row in args.rows
            for name, snr, channel_args, stress in conditions(row, args.grid)
            for seed in range(args.first_seed, args.first_seed + args.size)]

    results = []
    with Pool(args.jobs) as pool:
        for result in pool.imap(run_point, jobs):
            results.append(result)
            print(" ".join(f"{key} {value}" for key, value in result.items()), flush=True)
    if args.json:
        with open(args.json, "w") as out:
            json.dump(results, out, indent=1)

    print("row   streams  unflagged  judged  late  failing  slips  misframed  burst  unaligned  in defect")
    for row in dict.fromkeys(r["row"] for r in results):
        runs = [r for r in results if r["row"] == row]
        total = lambda key: sum(r[key] for r in runs)
        print(f"{row:5} {len(runs):8} {sum(r['erased'] < 1.0 for r in runs):10} "
              f"{sum(r['snr'] is None or r['snr'] >= operating_point(row) - 1e-9 for r in runs):7} "
              f"{total('late'):5} {sum(bool(r['silent']) for r in runs):8} {total('slips'):6} "
              f"{total('misframed'):10} {total('burst_bits'):6} {total('unaligned_bits'):10} "
              f"{total('defect_silent'):10}")

    failed = [r for r in results if r["silent"] or r["late"]]
    print(f"{len(results)} streams, {sum(bool(r['silent']) for r in results)} with a silent failure, "
          f"{sum(r['late'] for r in results)} locked late or never at or above the operating point")
    for r in failed:
        print(f"  {r['row']} {r['condition']} {r['snr']} dB seed {r['seed']}: lock {r['lock']}, "
              f"first unflagged {r['first_unflagged']}, slips {r['slips']}, "
              f"misframed {r['misframed']} ({r['misframed_unflagged']} unflagged), "
              f"burst bits {r['burst_bits']}, "
              f"unaligned {r['unaligned_bits']}, in defect {r['defect_silent']}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
