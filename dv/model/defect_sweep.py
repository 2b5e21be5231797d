#!/usr/bin/env python3
"""Defects seen and unflagged wrong bits inside them, top model, one defect per stream."""

import argparse
import re
import sys
from collections import Counter
from multiprocessing import Pool
from pathlib import Path

import numpy as np

import gen_case
import measure
import silent_sweep
from sw_model import channel, damage, defect, formats, lqc, timing_loop
from sw_model.framer import sd

ROWS = ("BD1", "BD2", "DVD8", "BD4", "ARC", "CD8")
MOVING = {"freq_offset": silent_sweep.OFFSET, "modulation": silent_sweep.MODULATION}
CONDITIONS = {"offset 0": {}, "offset +2%": MOVING}
# A stream that is almost wholly erased has not locked and says little about the defect
DELIVERING = 0.99
# Erasure leads are looked for this far ahead of a defect
LEAD_REACH = 128
# A defect start counts for the defect when its first bit lies this close to it. The index
# runs with the channel bit only while the loop tracks.
START_REACH = 128
# Clean streams of the lock targets, where the shortest marks pull the envelope down most
CLEAN_SNR = 26.0
CLEAN_MARKS = {"marks nominal": 0.0, "marks long": gen_case.ASYMMETRY,
               "marks short": -gen_case.ASYMMETRY}
# Words after reset before the envelopes have come down from full scale
WARM_WORDS = 20
# Short defects of the word test: one stream per row, kind, edge and noise, with defects of 4
# to 34 bits spaced so that each has its own guards and the noise gate stays open, after the
# loop has locked. A ramp of 0 is an abrupt edge and None the channel's own ramp of 8 bits.
SHORT_LENGTHS = tuple(range(4, 36, 2))
SHORT_FIRST = 6000
SHORT_SPACING = 700
SHORT_OFFSET = 0.004
SHORT_ABRUPT = {"0.5 code": 42.1, "1.5 code": 32.5}
SHORT_RAMPED = {"0.5 code": 42.1, "26 dB": CLEAN_SNR, "operating point": None}
# Clean streams for false defect starts: an SNR in dB, or a step above the operating point
CLEAN_POINTS = {"26 dB": ("snr", CLEAN_SNR), "20 dB": ("snr", 20.0), "+3 dB": ("step", 3.0),
                "operating point": ("step", 0.0)}
# Unflagged wrong bits inside a short defect fail the sweep at these noises, where noise
# cannot explain them
SHORT_STRICT = ("0.5 code", "1.5 code")
ROWS_ALL = ("CD1", "CD8", "CD24", "DVD1", "DVD4", "DVD8", "BD1", "BD2", "BD4", "ARC")
# Held span of a 500-bit defect in a locked stream at 0.5 code of noise from +2 % and -2 %
# with 0.5 % modulation. The streams run with a hold limit far above any span, so that an
# expiry does not cut the hold short, and the recommended limit is the smallest multiple of
# HOLD_STEP at least HOLD_MARGIN above the worst span of its row.
HOLD_FIRST = 7005
HOLD_BITS = 9000
HOLD_NOISE = 0.5
HOLD_KINDS = ("dropout", "lift", "bright")
HOLD_RAMPS = (0, None)
HOLD_OPEN_LIMIT = 0xFFFF
HOLD_STEP = 32
HOLD_MARGIN = 48
# Trains of short defects as a scratch makes them: 4 to 30 bits long and 100 to 500 bits
# apart, drawn from the seed, from bit 6,000 on in a stream of 20,000 bits
TRAIN_LENGTHS = (4, 30)
TRAIN_GAPS = (100, 500)
TRAIN_BITS = 20_000
# Streams of the reported kinds, drawn per seed by gen_case.py: lifts of 480 units on BD4
# (+2 %, threshold detector, 0.5 code, 4 to 30 bits, and over space runs of 4 to 7 bits),
# lifts on CD24 (-2 %, Viterbi, 1.5 codes, 8 to 30 bits, and over space runs of 8 to 11
# bits), archive dropouts of 4 to 12 bits (-2 %, threshold, 0.5 code, abrupt, and +2 %,
# Viterbi, 1.5 codes, ramps of 8), and a command switch to the same row on clean DVD4
SHORT_DRAWS = {
    "lifts BD4": ("BD4", "short_draw_lift_plus_n05_abrupt", 20_000),
    "lifts CD24": ("CD24", "short_draw_lift8_minus_n15_abrupt_vit", 20_000),
    "dropouts ARC": ("ARC", "short_draw_dropout_minus_n05_abrupt", 20_000),
    "ramped dropouts ARC": ("ARC", "short_draw_dropout_plus_n15_ramp_vit", 20_000),
    "space lifts BD4": ("BD4", "space_lift_4to7_plus_n05", 20_000),
    "space lifts CD24": ("CD24", "space_lift_8to11_minus_n15_vit", 20_000),
    "switch DVD4": ("DVD4", "switch_clean_minus_n05", 12_000),
}
# An unflagged wrong bit this close to a defect is charged to it (the recommended guards)
DRAW_REACH = 64
# A defect start this many clocks after the switch write is charged to the switch
SWITCH_REACH_CLOCKS = 512
# Resume after the defects of top-level streams, found by name in the top-level test list.
# Defects whose guarded spans touch are judged as one, from the end of the last.
TOP_TESTS = Path(__file__).resolve().parent.parent / "tb" / "top.mk"
RESUME_LIMIT = damage.DEFECT_TARGETS["defect_resume_bits"]
# Framer-input decisions compared with the transmitted bits to place the model's bit index
SHIFT_REACH = 64
SHIFT_BITS = 2000


def stream_truth(chan):
    """What measure.py compares the output with."""
    return {"transitions": chan.transitions, "nrz": chan.nrz,
            "frame_start": chan.frame_start, "defect": chan.defect}


def run_recorded(chan, config, owner, name, recording):
    """Run the top model on a stream while one method of a model class is replaced by a
    recorder, and put the method back afterwards."""
    original = getattr(owner, name)
    setattr(owner, name, recording)
    try:
        model = gen_case.top.Top(config.lines())
        beats = model.run(chan.valid, chan.adc)
    finally:
        setattr(owner, name, original)
    return model, beats


def missed_lengths(flagged, defects):
    """Lengths of the defects (first bit, length) that no defective word comes within a word
    of. The index runs with the channel bit once the loop tracks."""
    words = np.unwrap(np.array(flagged, dtype=float), period=1 << 16) if flagged else np.array([])
    return [length for first, length in defects
            if not np.any((words >= first - 4) & (words <= first + length + 4))]


def run_point(job):
    row, name, snr, args, stress, seed, bits = job
    rng = np.random.default_rng(seed)
    params = {"phase": float(rng.uniform(0.0, 1.0)), "snr_db": snr, **args,
              "defects": [(stress, bits // 2, silent_sweep.DEFECT_BITS)]}
    chan = channel.generate(row, bits, seed, **params)
    config = gen_case.regs.Config()
    config.tables[0] = formats.mode_words(row, detect__detector=1)
    model = gen_case.top.Top(config.lines())
    beats = model.run(chan.valid, chan.adc)
    truth = stream_truth(chan)
    seen = {}
    recovery = measure.recovery

    def recording(intervals, truth_index, erase, errors, changes):
        seen.update(intervals=intervals, truth_index=truth_index, erase=erase)
        return recovery(intervals, truth_index, erase, errors, changes)

    measure.recovery = recording
    result = measure.measure(truth, beats, chan.sampled_bits)
    measure.recovery = recovery
    names = [event for _, event, _ in model.trace.events]
    firsts = [value[0] for _, event, value in model.trace.events if event == "defect_start"]
    inside = 0
    if firsts:
        firsts = np.unwrap(np.array(firsts, dtype=float), period=1 << 16)
        start = bits // 2
        inside = int(np.count_nonzero((firsts >= start - START_REACH)
                                      & (firsts <= start + silent_sweep.DEFECT_BITS + START_REACH)))
    return {"row": row, "condition": name, "stress": stress, "snr": round(snr, 2), "seed": seed,
            "defects": names.count("defect_start"), "inside": inside,
            "silent": result.get("defect_silent_errors", 0),
            "erased": round(result["erased_fraction"], 3), "lead": erasure_lead(seen)}


def erasure_lead(seen):
    """Erased bits right ahead of the defect's first bit up to the last unerased one, None
    when no bit within LEAD_REACH ahead of it leaves unerased (the stream is not locked
    there)."""
    if not seen.get("intervals"):
        return None
    first = seen["intervals"][0][0]
    index, keep = seen["truth_index"], ~seen["erase"]
    ahead = index[keep & (index < first) & (index >= first - LEAD_REACH)]
    return int(first - 1 - ahead.max()) if ahead.size else None


def word_extremes(job):
    """Largest and smallest sample of every bit word the top model's defect detector gets,
    on a stream with one defect or none at the operating point, or with extra channel
    arguments instead of the operating point."""
    row, stress, seed, bits = job[:4]
    extra = job[4] if len(job) > 4 else None
    seen = []
    push = defect.Defect.push

    def recording(unit, clock, word):
        seen.append((max(word.sample), min(word.sample)))
        return push(unit, clock, word)

    rng = np.random.default_rng(seed)
    params = {"phase": float(rng.uniform(0.0, 1.0)), "snr_db": silent_sweep.operating_point(row)}
    detector = 1
    if extra:
        params.update(extra)
        detector = params.pop("detector", detector)
    if stress != "none":
        params["defects"] = [(stress, bits // 2, silent_sweep.DEFECT_BITS)]
    chan = channel.generate(row, bits, seed, **params)
    config = gen_case.regs.Config()
    config.tables[0] = formats.mode_words(row, detect__detector=detector)
    run_recorded(chan, config, defect.Defect, "push", recording)
    return row, stress, np.array(seen)


def replay(extremes, attack, decay):
    """Envelope amplitude and bottom in sample units after every word, by the page's rule."""
    peak, bottom = defect.PEAK_RESET, defect.BOTTOM_RESET
    amplitude, low = np.empty(len(extremes)), np.empty(len(extremes))
    for k, (largest, smallest) in enumerate(extremes):
        peak = defect.follow(peak, int(largest), attack, decay, True)
        bottom = defect.follow(bottom, int(smallest), attack, decay, False)
        amplitude[k], low[k] = (peak - bottom) / 256, bottom / 256
    return amplitude, low


def inside(extremes, kind, skip=200, lead=8):
    """Words of the longest stretch where the word swing (dropout) or the smallest sample
    (bright) marks the defect, less the first words of the envelope's response."""
    swing = (extremes[:, 0] - extremes[:, 1]).astype(float)
    if kind == "dropout":
        smooth = np.convolve(swing, np.ones(9) / 9, "same")
        mask = smooth < 0.7 * np.median(swing)
    else:
        mask = np.convolve(extremes[:, 1].astype(float), np.ones(9) / 9, "same") > 100
    mask[:skip] = False
    best, first = (0, 0, 0), None
    for k, flag in enumerate(mask):
        if not flag:
            first = None
            continue
        first = k if first is None else first
        if k - first + 1 > best[0]:
            best = (k - first + 1, first, k)
    return slice(best[1] + lead, best[2] - 2) if best[0] > 40 else slice(0, 0)


def longest_break(amplitude, level, band):
    """Longest run of words without the dropout flag between two flagged words, by the
    page's rule on the replayed amplitude."""
    raised, last, longest = False, None, 0
    for k, value in enumerate(amplitude):
        raised = value < level or (raised and value < level + band)
        if raised:
            if last is not None:
                longest = max(longest, k - last - 1)
            last = k
    return longest


def envelopes(args):
    jobs = [(row, stress, seed, args.bits) for row in args.rows
            for stress in ("none", "dropout", "bright")
            for seed in range(args.first_seed, args.first_seed + args.seeds)]
    found = {}
    with Pool(args.jobs) as pool:
        for row, stress, extremes in pool.imap(word_extremes, jobs):
            found.setdefault((row, stress), []).append(extremes)
    cfg = formats.mode_cfg(args.rows[0]).defect
    print(f"envelopes at ATTACK_SHIFT {cfg.attack_shift}, DECAY_SHIFT {cfg.decay_shift}")
    for row in args.rows:
        clean = np.concatenate([replay(e, cfg.attack_shift, cfg.decay_shift)[0][200:]
                                for e in found[(row, "none")]])
        dropout, bright = [], []
        fields = formats.mode_cfg(row).defect
        longest = 0
        for e in found[(row, "dropout")]:
            dropout.append(replay(e, cfg.attack_shift, cfg.decay_shift)[0][inside(e, "dropout")])
            longest = max(longest, longest_break(dropout[-1], fields.dropout_level,
                                                 fields.dropout_hyst))
        for e in found[(row, "bright")]:
            bright.append(replay(e, cfg.attack_shift, cfg.decay_shift)[1][inside(e, "bright")])
        dropout, bright = np.concatenate(dropout), np.concatenate(bright)
        if not dropout.size or not bright.size:
            print(f"{row}: defect not found in the words")
            continue
        print(f"{row}: clean amplitude min {clean.min():.0f}, 0.1 % {np.percentile(clean, 0.1):.0f}; "
              f"dropout amplitude median {np.median(dropout):.0f}, max {dropout.max():.0f}; "
              f"bright bottom min {bright.min():.0f}, median {np.median(bright):.0f}; "
              f"longest break of the dropout flag inside a dropout {4 * longest} bits")
    return 0


def clean_envelopes(args):
    """Smallest envelope amplitude and dips below the dropout level on the clean lock streams
    (26 dB, threshold detector, both signs of the offset) with nominal, long and short marks,
    at each row's own recommended fields."""
    jobs = [(row, "none", seed, args.bits,
             {"snr_db": CLEAN_SNR, "detector": 0, "freq_offset": sign * silent_sweep.OFFSET,
              "modulation": silent_sweep.MODULATION, "asymmetry": asymmetry})
            for row in args.rows
            for sign in (1, -1)
            for asymmetry in CLEAN_MARKS.values()
            for seed in range(args.first_seed, args.first_seed + args.seeds)]
    found = {}
    with Pool(args.jobs) as pool:
        for row, _, extremes in pool.imap(word_extremes, jobs):
            found.setdefault(row, []).append(extremes)
    for row in args.rows:
        cfg = formats.mode_cfg(row).defect
        lowest, starts = None, 0
        for extremes in found[row]:
            amplitude = replay(extremes, cfg.attack_shift, cfg.decay_shift)[0][WARM_WORDS:]
            below = amplitude < cfg.dropout_level
            starts += int(np.count_nonzero(below[1:] & ~below[:-1]) + below[0])
            lowest = amplitude.min() if lowest is None else min(lowest, amplitude.min())
        print(f"{row}: {len(found[row])} clean streams at {CLEAN_SNR:.0f} dB, amplitude min "
              f"{lowest:.0f} against DROPOUT_LEVEL {cfg.dropout_level}, {starts} dips below it")
    return 0


def short_point(job):
    """Defect starts and unflagged wrong bits of one stream, and the short defects that no
    defective word comes near. stress is None for a clean stream."""
    row, name, snr, args, stress, ramp, seed, bits = job
    rng = np.random.default_rng(seed)
    params = {"phase": float(rng.uniform(0.0, 1.0)), "snr_db": snr, **args}
    if stress:
        edge = () if ramp is None else (ramp,)
        params["defects"] = [(stress, SHORT_FIRST + SHORT_SPACING * k, length, *edge)
                             for k, length in enumerate(SHORT_LENGTHS)]
    chan = channel.generate(row, bits, seed, **params)
    config = gen_case.regs.Config()
    config.tables[0] = formats.mode_words(row, detect__detector=1)
    flagged = []
    counts = {"word_starts": 0, "startup_starts": 0, "hits": 0, "blocked": 0}
    push = defect.Defect.push

    def recording(unit, clock, word):
        states = push(unit, clock, word)
        state = states[0][1]
        if unit.dropout or unit.bright or state.active:
            flagged.append(word.index)
        if state.start and not (unit.dropout or unit.bright):
            counts["word_starts"] += 1
        if state.start and word.index < 4 * WARM_WORDS:
            counts["startup_starts"] += 1
        counts["hits"] += unit.hit
        counts["blocked"] += unit.hit and not state.active
        return states

    model, beats = run_recorded(chan, config, defect.Defect, "push", recording)
    result = measure.measure(stream_truth(chan), beats, chan.sampled_bits)
    names = [event for _, event, _ in model.trace.events]
    missed = []
    if stress:
        missed = missed_lengths(flagged, [(SHORT_FIRST + SHORT_SPACING * k, length)
                                          for k, length in enumerate(SHORT_LENGTHS)])
    edge = "clean" if not stress else ("ramp 8" if ramp is None else f"ramp {ramp}")
    return {"row": row, "condition": name, "stress": stress or "clean", "edge": edge,
            "snr": round(snr, 2), "seed": seed, "defects": names.count("defect_start"),
            **counts, "missed": missed, "silent": result.get("defect_silent_errors", 0),
            "erased": round(result["erased_fraction"], 3)}


def train_point(job):
    """Short defects missed and unflagged wrong bits in one train. Every unflagged wrong bit
    of the stream counts, because a missed defect spoils decisions past its last bit, and
    noise at these levels explains none."""
    row, noise, snr, kind, detector, seed = job
    rng = np.random.default_rng(seed)
    defects, first = [], SHORT_FIRST
    while first + TRAIN_LENGTHS[1] + SHORT_SPACING < TRAIN_BITS:
        length = int(rng.integers(TRAIN_LENGTHS[0], TRAIN_LENGTHS[1] + 1))
        defects.append((kind, first, length, 0))
        first += int(rng.integers(TRAIN_GAPS[0], TRAIN_GAPS[1] + 1))
    params = {"phase": float(rng.uniform(0.0, 1.0)), "snr_db": snr, "freq_offset": SHORT_OFFSET,
              "defects": defects}
    chan = channel.generate(row, TRAIN_BITS, seed, **params)
    config = gen_case.regs.Config()
    config.tables[0] = formats.mode_words(row, detect__detector=detector)
    flagged = []
    push = defect.Defect.push

    def recording(unit, clock, word):
        states = push(unit, clock, word)
        if states[0][1].active:
            flagged.append(word.index)
        return states

    _, beats = run_recorded(chan, config, defect.Defect, "push", recording)
    result = measure.measure(stream_truth(chan), beats, chan.sampled_bits)
    missed = missed_lengths(flagged, [(first, length) for _, first, length, _ in defects])
    return {"row": row, "noise": noise, "kind": kind, "detector": detector, "seed": seed,
            "defects": len(defects), "missed": missed,
            "silent": result["silent_errors"] + result["slips"] + result["misframed_unflagged"],
            "erased": round(result["erased_fraction"], 3)}


def trains(args):
    """Trains of short defects at 0.5 and 1.5 codes with either detector, abrupt edges."""
    rows = args.rows if args.rows != list(ROWS) else list(ROWS_ALL)
    jobs = [(row, noise, snr, kind, detector, seed)
            for row in rows
            for noise, snr in SHORT_ABRUPT.items()
            for kind in ("dropout", "bright", "lift")
            for detector in (0, 1)
            for seed in range(args.first_seed, args.first_seed + args.seeds)]
    totals = {}
    failed = False
    with Pool(args.jobs) as pool:
        for result in pool.imap(train_point, jobs):
            print(" ".join(f"{key} {value}" for key, value in result.items()), flush=True)
            total = totals.setdefault(result["row"], [0, 0, 0, 0])
            total[0] += result["defects"]
            total[1] += len(result["missed"])
            total[2] += result["silent"]
            total[3] += result["silent"] > 0
            failed |= result["silent"] > 0
    for row, (count, missed, silent, streams) in totals.items():
        print(f"{row} trains: {count} defects, {missed} missed, {silent} unflagged wrong bits "
              f"in {streams} streams")
    return 1 if failed else 0


def draw_point(job):
    """Unflagged wrong bits at the defects of one drawn stream, the defects missed, the
    slowest resume after a dropout, and the defect starts after a command switch."""
    kind, seed = job
    row, variant, bits = SHORT_DRAWS[kind]
    chan, config, _, spec = gen_case.build(variant, row, seed, bits)
    flagged = []
    push = defect.Defect.push

    def recording(unit, clock, word):
        states = push(unit, clock, word)
        if states[0][1].active:
            flagged.append(word.index)
        return states

    model, beats = run_recorded(chan, config, defect.Defect, "push", recording)
    result = measure.measure(stream_truth(chan), beats, chan.sampled_bits)
    defects = chan.params["defects"]
    wrong = [bit for bit in result["silent_error_bits"]
             if any(first - DRAW_REACH <= bit < first + length + DRAW_REACH
                    for _, first, length, *_ in defects)]
    starts = [clock for clock, event, _ in model.trace.events if event == "defect_start"]
    switch = [clock for clock, name, value in config.timed if name == "MODE_CTRL"]
    at_switch = [clock for clock in starts
                 if switch and switch[0] <= clock < switch[0] + SWITCH_REACH_CLOCKS]
    resumes = [item["resume_bits"] for item in result.get("defects", [])]
    return {"kind": kind, "row": row, "seed": seed, "defects": len(defects),
            "missed": missed_lengths(flagged, [(first, length) for _, first, length, *_ in defects]),
            "unflagged_at_defects": len(wrong), "first_wrong": wrong[:4],
            "silent": result["silent_errors"], "resume": max(resumes) if resumes and None not in resumes
            else (None if resumes else 0), "starts": len(starts), "starts_at_switch": len(at_switch),
            "switch_bit": spec.get("switch_bit")}


def short_draws(args):
    """Streams of the reported short-defect and switch kinds, counted per kind."""
    jobs = [(kind, seed) for kind in args.kinds
            for seed in range(args.first_seed, args.first_seed + args.seeds)]
    totals = {kind: {"streams": 0, "unflagged at a defect": 0, "unflagged anywhere": 0,
                     "with a missed defect": 0, "resume over 300 bits": 0,
                     "a defect counted": 0, "a defect at the switch": 0} for kind in args.kinds}
    with Pool(args.jobs) as pool:
        for result in pool.imap(draw_point, jobs):
            print(" ".join(f"{key} {value}" for key, value in result.items()), flush=True)
            total = totals[result["kind"]]
            total["streams"] += 1
            total["unflagged at a defect"] += result["unflagged_at_defects"] > 0
            total["unflagged anywhere"] += result["silent"] > 0
            total["with a missed defect"] += bool(result["missed"])
            total["resume over 300 bits"] += result["resume"] is None or \
                result["resume"] > gen_case.damage.DEFECT_TARGETS["defect_resume_bits"]
            total["a defect counted"] += result["starts"] > 0
            total["a defect at the switch"] += result["starts_at_switch"] > 0
    failed = False
    switch_counts = ("streams", "unflagged anywhere", "a defect counted", "a defect at the switch")
    for kind, total in totals.items():
        names = switch_counts if kind.startswith("switch") else \
            [name for name in total if name not in switch_counts[2:]]
        print(f"{kind}: " + ", ".join(f"{total[name]} {name}" for name in names))
        if kind.startswith("switch"):
            failed |= total["a defect counted"] > 0 or total["unflagged anywhere"] > 0
        else:
            failed |= total["unflagged anywhere"] > 0
            failed |= "dropouts" in kind and total["resume over 300 bits"] > 0
    return 1 if failed else 0


def short_jobs(rows, seed, clean_bits):
    bits = SHORT_FIRST + SHORT_SPACING * len(SHORT_LENGTHS)
    jobs = []
    for row in rows:
        for noise, snr in SHORT_ABRUPT.items():
            for stress in ("dropout", "bright", "lift"):
                jobs.append((row, noise, snr, {"freq_offset": SHORT_OFFSET}, stress, 0, seed, bits))
        for noise, snr in SHORT_RAMPED.items():
            snr = silent_sweep.operating_point(row) if snr is None else snr
            for stress in ("dropout", "bright"):
                jobs.append((row, noise, snr, {"freq_offset": SHORT_OFFSET}, stress, None, seed, bits))
        for point, (kind, value) in CLEAN_POINTS.items():
            snr = value if kind == "snr" else silent_sweep.operating_point(row) + value
            for sign in (1, -1):
                for marks, asymmetry in CLEAN_MARKS.items():
                    jobs.append((row, f"{point}, {sign * 2:+d} %, {marks}", snr,
                                 {**MOVING, "freq_offset": sign * silent_sweep.OFFSET,
                                  "asymmetry": asymmetry}, None, None, seed, clean_bits))
    return jobs


def short_defects(args):
    """Word test: short defects with abrupt edges at 0.5 and 1.5 codes, ramped ones at 0.5
    code, 26 dB and the operating point, and defect starts on clean streams at 26 dB, 20 dB,
    3 dB above the operating point and at it, from both signs of the 2 % offset with nominal,
    long and short marks."""
    rows = args.rows if args.rows != list(ROWS) else list(ROWS_ALL)
    jobs = short_jobs(rows, args.first_seed, args.bits)
    missed, silent, starts = {}, {}, {}
    failed = False
    with Pool(args.jobs) as pool:
        for result in pool.imap(short_point, jobs):
            print(" ".join(f"{key} {value}" for key, value in result.items()), flush=True)
            row = result["row"]
            if result["stress"] == "clean":
                point = result["condition"].split(", ")[0]
                total = starts.setdefault((row, point), [0, 0, 0, 0])
                total[0] += result["defects"]
                total[1] += result["word_starts"]
                total[2] += result["startup_starts"]
                total[3] += 1
                if point == "26 dB" and result["defects"] > result["startup_starts"]:
                    failed = True
                continue
            key = (row, result["stress"], result["edge"], result["condition"])
            missed[key] = result["missed"]
            silent[key] = result["silent"]
            if result["silent"] and result["condition"] in SHORT_STRICT:
                failed = True

    print("short defects missed (lengths in bits) and unflagged wrong bits inside them")
    for key in missed:
        print(f"{' '.join(key)}: missed {missed[key] or 'none'}, unflagged {silent[key]}")
    print("defect starts on clean streams")
    for (row, point), (total, word, startup, streams) in starts.items():
        print(f"{row} {point}: {total} starts on {streams} streams, {word} by the word test alone, "
              f"{startup} in the first {WARM_WORDS} words")
    return 1 if failed else 0


def hold_point(job):
    """Held spans of one stream with one 500-bit defect: from the first word whose kind is
    HOLD to the first word after it that is neither HOLD nor HOLD_EXPIRED, in bits."""
    row, kind, ramp, sign, detector, seed = job
    rng = np.random.default_rng(seed)
    edge = () if ramp is None else (ramp,)
    params = {"phase": float(rng.uniform(0.0, 1.0)), "adc_noise": HOLD_NOISE, **MOVING,
              "freq_offset": sign * silent_sweep.OFFSET,
              "defects": [(kind, HOLD_FIRST, silent_sweep.DEFECT_BITS, *edge)]}
    chan = channel.generate(row, HOLD_BITS, seed, **params)
    config = gen_case.regs.Config()
    config.tables[0] = formats.mode_words(row, detect__detector=detector,
                                          tl__hold_limit=HOLD_OPEN_LIMIT)
    kinds = []
    push = timing_loop.TimingLoop.push

    def recording(unit, clock, word, hold_req=0):
        before = unit.state
        out = push(unit, clock, word, hold_req)
        kinds.append((word.index, before, unit.state))
        return out

    model, _ = run_recorded(chan, config, timing_loop.TimingLoop, "push", recording)

    held = (timing_loop.HOLD, timing_loop.HOLD_EXPIRED)
    index = np.unwrap(np.array([item[0] for item in kinds], dtype=float), period=1 << 16)
    spans, start, tracked = [], None, False
    for position, (_, before, after) in enumerate(kinds):
        if after in held and start is None:
            start, tracked = position, before == timing_loop.TRACK
        elif after not in held and start is not None:
            spans.append((int(index[position] - index[start]), tracked))
            start = None
    starts = [value[0] for _, event, value in model.trace.events if event == "defect_start"]
    longest = max(spans) if spans else (None, False)
    return {"row": row, "kind": kind, "edge": "ramp 8" if ramp is None else f"ramp {ramp}",
            "offset": f"{sign * 2:+d} %", "detector": "viterbi" if detector else "threshold",
            "seed": seed, "holds": len(spans), "span": longest[0], "from_track": longest[1],
            "defect_starts": len(starts), "expired": any(event == "hold_expired"
                                                         for _, event, _ in model.trace.events)}


def hold_spans(args):
    """Held span of every row for 500-bit dropouts, lifts and bright defects with abrupt
    and ramped edges, and the hold limit that covers the worst one with the margin."""
    rows = args.rows if args.rows != list(ROWS) else list(ROWS_ALL)
    jobs = [(row, kind, ramp, sign, detector, seed)
            for row in rows
            for kind in HOLD_KINDS
            for ramp in HOLD_RAMPS
            for sign in (1, -1)
            for detector in (0, 1)
            for seed in range(args.first_seed, args.first_seed + args.seeds)]
    worst = {}
    failed = False
    with Pool(args.jobs) as pool:
        for result in pool.imap(hold_point, jobs):
            print(" ".join(f"{key} {value}" for key, value in result.items()), flush=True)
            if result["span"] is None or not result["from_track"]:
                failed = True
                continue
            key = (result["row"], result["kind"], result["edge"])
            worst[key] = max(worst.get(key, 0), result["span"])
    print(f"longest held span in bits, and the hold limit that leaves {HOLD_MARGIN} bits above it")
    for row in rows:
        spans = {key[1:]: value for key, value in worst.items() if key[0] == row}
        if not spans:
            print(f"{row}: no hold entered from TRACK")
            continue
        largest = max(spans.values())
        limit = -(-(largest + HOLD_MARGIN) // HOLD_STEP) * HOLD_STEP
        listed = ", ".join(f"{kind} {edge} {value}" for (kind, edge), value in sorted(spans.items()))
        print(f"{row}: {listed}; worst {largest}, hold_limit {limit}, "
              f"recommended {formats.mode_cfg(row).tl.hold_limit}")
        if limit > formats.mode_cfg(row).tl.hold_limit:
            failed = True
    return 1 if failed else 0


def top_stream(name):
    """Row, scenario, seed and bits of a top-level stream test."""
    pattern = re.compile(rf"top_measured_test,{re.escape(name)},(\w+),(\w+),(\d+),(\d+),")
    found = pattern.search(TOP_TESTS.read_text())
    if not found:
        raise SystemExit(f"{name}: no stream test of that name in {TOP_TESTS.name}")
    row, scenario, seed, bits = found.groups()
    return row, scenario, int(seed), int(bits)


def index_shift(decisions, nrz):
    """Transmitted bit minus model bit index, from the decided levels of the stream's
    second half. The index runs with the channel bit while the loop tracks without a slip."""
    table = np.array(decisions, dtype=np.int64)
    index = np.unwrap(table[:, 0].astype(float), period=1 << 16).astype(np.int64)
    bits = ((table[:, 2][:, None] >> np.arange(4)) & 1).ravel()
    position = (index[:, None] + np.arange(4)).ravel()
    part = slice(position.size // 2, position.size // 2 + SHIFT_BITS)
    best, shift = 0.0, 0
    for candidate in range(-SHIFT_REACH, SHIFT_REACH + 1):
        sent = position[part] + candidate
        inside = (sent >= 0) & (sent < nrz.size)
        match = np.mean(bits[part][inside] == nrz[sent[inside]])
        match = max(match, 1.0 - match)
        if match > best:
            best, shift = match, candidate
    return shift


def guarded_spans(intervals, pre_guard, post_guard):
    """Defect intervals with their guards, merged where they touch: (first, last, ends)
    with ends the last bits of the defects inside."""
    spans = []
    for first, last in intervals:
        if spans and first - pre_guard <= spans[-1][1] + post_guard + 1:
            spans[-1] = (spans[-1][0], last, spans[-1][2] + [last])
        else:
            spans.append((first, last, [last]))
    return spans


def resume_point(job):
    """Resume after every defect of one top-level stream and what erases the bits between
    the post-guard and the resume."""
    name, row, scenario, seed, bits = job
    chan, config, ready, _ = gen_case.build(scenario, row, seed, bits)
    windows = []
    close = lqc.QualityCheck._close

    def recording(unit, clock, word, copy):
        first = unit.first
        blind = unit.outstanding is not None and sd(unit.first, unit.outstanding) < 0
        lanes = unit.sums[2]
        reason = ("skipped, acquisition" if unit.acquiring
                  else "skipped, defect marks in it" if unit.defective
                  else "blind" if blind else "skipped, few lanes" if lanes < 2 << copy.window_shift
                  else None)
        verdict, reinit = close(unit, clock, word, copy)
        failed = unit.windows[-1][3]
        if reason is None:
            reason = f"failed {'+'.join(failed)}" if failed else "settling"
        windows.append((first, verdict.last, verdict.erase, reason))
        return verdict, reinit

    lqc.QualityCheck._close = recording
    try:
        model = gen_case.top.Top(config.lines(), ready)
        beats = model.run(chan.valid, chan.adc)
    finally:
        lqc.QualityCheck._close = close
    seen = {}
    recovery = measure.recovery

    def measured(intervals, truth_index, erase, errors, changes):
        seen.update(truth_index=truth_index, erase=erase)
        return recovery(intervals, truth_index, erase, errors, changes)

    measure.recovery = measured
    try:
        result = measure.measure(stream_truth(chan), beats, chan.sampled_bits)
    finally:
        measure.recovery = recovery
    index, erase = seen["truth_index"], seen["erase"]
    _, bit_erase, _ = measure.output_bits(beats)
    frame_error = measure.flagged_frames(beats) & ~bit_erase
    shift = index_shift(model.trace.decisions, np.asarray(chan.nrz))

    # What erases each bit: a seen defect with its guards, then the check, then the framer
    copy = model.defect.copy
    cause = {}
    for first, last, erased, reason in windows:
        for bit in range((last - first) % (1 << 16) + 1):
            if erased:
                cause[(first + bit) & 0xFFFF] = f"window {reason}"
    seen_spans = [value for _, event, value in model.trace.events if event == "defect_end"]
    for first, last in seen_spans:
        for bit in range(-copy.pre_guard, (last - first) % (1 << 16) + copy.post_guard + 1):
            cause[(first + bit) & 0xFFFF] = "defect marks"

    spans = guarded_spans(measure.defect_intervals(chan.defect), copy.pre_guard, copy.post_guard)
    rows = []
    for number, (first, last, ends) in enumerate(spans):
        after = np.flatnonzero((index > last) & ~erase)
        resume = int(index[after[0]] - last - 1) if after.size else None
        runs = [item["resume_bits"] for item in result["defects"] if item["last"] in ends]
        run = None if None in runs else max(runs)
        # Clean bits before the next span's pre-guard, and what erases those the output keeps back
        room = spans[number + 1][0] - copy.pre_guard - last - 1 if number + 1 < len(spans) else None
        stop = last + 1 + min(resume if resume is not None else RESUME_LIMIT,
                              room if room is not None else RESUME_LIMIT)
        held = Counter()
        for position in np.flatnonzero((index > last + copy.post_guard) & (index < stop) & erase):
            if frame_error[position]:
                held["frame_error"] += 1
            else:
                held[cause.get(int(index[position] - shift) & 0xFFFF, "framer")] += 1
        rows.append({"first": first, "last": last, "defects": len(ends), "resume": resume,
                     "resume_run": run, "room": room,
                     "late": resume is None or resume > RESUME_LIMIT,
                     "erased_by": dict(held.most_common())})
    return {"test": name, "row": row, "silent": result["silent_errors"], "spans": rows}


def resume_streams(args):
    """Bits from the end of each defect of the named top-level streams to the first unflagged
    bit after it, and to the run of measure.py, with what erases the bits after the
    post-guard."""
    jobs = [(name, *top_stream(name)) for name in args.resume]
    late = 0
    with Pool(args.jobs) as pool:
        for result in pool.imap(resume_point, jobs):
            for span in result["spans"]:
                late += span["late"]
                causes = ", ".join(f"{count} {why}" for why, count in span["erased_by"].items())
                print(f"{result['test']} {span['first']}-{span['last']} defects {span['defects']} "
                      f"resume {span['resume']} run {span['resume_run']} room {span['room']}"
                      f"{' LATE' if span['late'] else ''}; erased after the post-guard: "
                      f"{causes or 'none'}", flush=True)
            if result["silent"]:
                print(f"{result['test']}: {result['silent']} unflagged wrong bits")
    print(f"{late} defect spans resume more than {RESUME_LIMIT} bits after their end")
    return 1 if late else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rows", nargs="+", default=list(ROWS))
    parser.add_argument("--stress", nargs="+", default=["dropout"], choices=["dropout", "bright"])
    parser.add_argument("--step", type=float, default=0.0, help="dB above the operating point")
    parser.add_argument("--seeds", type=int, default=4)
    parser.add_argument("--first-seed", type=int, default=100)
    parser.add_argument("--bits", type=int, default=20_000)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--envelopes", action="store_true",
                        help="envelope statistics of clean data, dropouts and bright defects instead")
    parser.add_argument("--clean", action="store_true",
                        help="envelope minimum and false dropout starts on clean 26 dB streams instead")
    parser.add_argument("--short", action="store_true",
                        help="short defects of 4 to 34 bits and defect starts on clean streams instead")
    parser.add_argument("--hold", action="store_true",
                        help="held spans of 500-bit defects against the hold limit instead")
    parser.add_argument("--train", action="store_true",
                        help="trains of short defects 100 to 500 bits apart instead")
    parser.add_argument("--short-draws", action="store_true",
                        help="streams of the reported short defects and command switches instead")
    parser.add_argument("--kinds", nargs="+", default=list(SHORT_DRAWS), choices=list(SHORT_DRAWS))
    parser.add_argument("--resume", nargs="+", metavar="TEST",
                        help="resume after the defects of these top-level stream tests instead")
    args = parser.parse_args()
    if args.short_draws:
        return short_draws(args)
    if args.resume:
        return resume_streams(args)
    if args.hold:
        return hold_spans(args)
    if args.train:
        return trains(args)
    if args.short:
        return short_defects(args)
    if args.clean:
        return clean_envelopes(args)
    if args.envelopes:
        args.seeds = min(args.seeds, 3)
        return envelopes(args)

    jobs = [(row, name, silent_sweep.operating_point(row) + args.step, channel_args, stress, seed,
             args.bits)
            for row in args.rows
            for stress in args.stress
            for name, channel_args in CONDITIONS.items()
            for seed in range(args.first_seed, args.first_seed + args.seeds)]
    totals = {}
    leads = []
    with Pool(args.jobs) as pool:
        for result in pool.imap(run_point, jobs):
            print(" ".join(f"{key} {value}" for key, value in result.items()), flush=True)
            if result["lead"] is not None:
                leads.append(result["lead"])
            total = totals.setdefault((result["row"], result["stress"]), [0, 0, 0, 0, 0, 0])
            total[0] += 1
            total[1] += result["erased"] < DELIVERING
            total[2] += result["inside"] > 0
            total[3] += result["inside"]
            total[4] += result["defects"] - result["inside"]
            total[5] += result["silent"]
    for (row, stress), (streams, delivering, seen, inside, elsewhere, silent) in totals.items():
        print(f"{row} {stress}: {streams} streams, {delivering} with unerased output, defect seen "
              f"in {seen}, {inside} starts at the defect and {elsewhere} elsewhere, {silent} "
              f"unflagged wrong bits inside defects")
    if leads:
        print(f"erasure ahead of the defect's first bit: {min(leads)} to {max(leads)} bits "
              f"on {len(leads)} streams")
    return 1 if any(total[5] for total in totals.values()) else 0


if __name__ == "__main__":
    sys.exit(main())
