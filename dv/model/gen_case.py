#!/usr/bin/env python3
"""Write one top-level test case directory for a named scenario and seed."""

import argparse
import json
from dataclasses import replace
import sys
from pathlib import Path

import numpy as np

from sw_model import channel, damage, formats, framer, regs, top

OTHER_ROW = {"CD8": "DVD1", "CD24": "DVD4", "DVD1": "CD8", "DVD4": "CD24", "DVD8": "BD4",
             "BD1": "BD1", "BD2": "DVD4", "BD4": "ARC", "ARC": "BD4", "CD1": "CD1"}
SAME_TARGET = {"DVD4": "CD24", "CD24": "DVD4", "BD4": "ARC", "ARC": "BD4", "CD8": "DVD1",
               "DVD1": "CD8", "DVD8": "DVD8", "BD1": "BD1", "BD2": "BD2", "CD1": "CD1"}
NCO_LATENCY_CLOCKS = 14
SWITCH_LEAD = 450
LATE_ARM_BITS = 40

# NCO scenarios: the row switched to and the target of each entry (None keeps the row's)
NCO_SWITCH = {
    "switch_ratio": ("DVD1", None),
    "switch_round_trip": ("ARC", 1),
    "switch_late_arm": ("CD24", None),
    "switch_reset_after": ("CD8", None),
    "switch_reset_before": ("CD8", None),
}
SWITCH_TARGETS = {"silent_errors": 0, "slips": 0, "misframed": 0, "lost_bits": 0,
                  "duplicated_bits": 0}

# Scenarios that run a base scenario on changed mode entries: (base, overrides of every entry)
VITERBI_ON = {"detect__detector": 1}
EXTREME_TAPS = [-512, 511, -512, 511, -512, 511, 511, -512, 511, -512, 511]
# Envelope settings that see a dropout within the timing loop's HOLD copy (defect page,
# detection latency): decay 2^-2 per word, and a level low enough that the 14T run of the
# DVD sync does not collapse the envelopes below it
DEFECT_FIELDS = {"defect__attack_shift": 1, "defect__decay_shift": 2,
                 "defect__bright_level": 200}
# Two dropouts 40 bits apart hold the loop as one defect, because the freeze stays high
# between them (about 1,100 bits). This limit covers the pair, and at the recommended limit
# the hold expires and the loop relocks.
BACK_HOLD_LIMIT = 1200
# Baseline loop at the asymmetry page's settling example without the crossing term, and
# the limit equalizer on
BASELINE_ON = {"asym__baseline_shift": 2, "asym__cross_shift": 0}
LIMIT_ON = {"detect__limit_eq_bypass": 0, "asym__limit_level": 64, "asym__boost": 64}
VARIANTS = {
    "vit_clean": ("clean", VITERBI_ON),
    "vit_noisy": ("noisy", VITERBI_ON),
    "vit_lock": ("lock", VITERBI_ON),
    "vit_soft_reset": ("soft_reset", VITERBI_ON),
    "vit_pinned": ("pinned", VITERBI_ON),
    "vit_switch_target": ("switch_target", VITERBI_ON),
    "vit_switch_round_trip": ("switch_round_trip", VITERBI_ON),
    "adapt_limits": ("noisy", {**VITERBI_ON, "eq__mu_shift": 0, "eq__leak_shift": 0,
                               "eq__tap_init": EXTREME_TAPS, "detect__level_a": 170,
                               "detect__level_b": 170, "vit__threshold": 1,
                               "asym__baseline_shift": 1, "asym__cross_shift": 0}),
    "adapt_freeze": ("noisy", {**VITERBI_ON, "eq__mu_shift": 8, "eq__leak_shift": 6,
                               "vit__threshold": 4, "asym__baseline_shift": 8}),
    "dropout": ("dropout", DEFECT_FIELDS),
    "bright": ("bright", DEFECT_FIELDS),
    "defect_sync": ("defect_sync", DEFECT_FIELDS),
    "defect_long": ("defect_long", DEFECT_FIELDS),
    "defect_acquire": ("defect_acquire", DEFECT_FIELDS),
    "defect_back": ("defect_back", {**DEFECT_FIELDS, "tl__hold_limit": BACK_HOLD_LIMIT}),
    "defect_back_expire": ("defect_back_expire", DEFECT_FIELDS),
    "asym_pos_limit": ("asym_pos", {**BASELINE_ON, **LIMIT_ON}),
    "asym_pos_bypass": ("asym_pos", BASELINE_ON),
    "asym_neg_limit": ("asym_neg", {**BASELINE_ON, **LIMIT_ON}),
    "asym_neg_bypass": ("asym_neg", BASELINE_ON),
    "asym_dc_step_limit": ("asym_dc_step", {**BASELINE_ON, **LIMIT_ON}),
    "asym_dc_step_bypass": ("asym_dc_step", BASELINE_ON),
    "asym_clean_limit": ("asym_clean", {**BASELINE_ON, **LIMIT_ON}),
    "asym_clean_bypass": ("asym_clean", BASELINE_ON),
    "clean_frames": ("clean_frames", {"asym__baseline_shift": 0, "asym__cross_shift": 0}),
    # TL_GAIN 0x0711_0105 and TL_LOSS 0x008A_833D, which the registers store clamped
    "tl_unsafe": ("clean", {"tl__kp_acq": 5, "tl__ki_acq": 1, "tl__kp_track": 17,
                            "tl__ki_track": 7, "tl__loss_viol_limit": 61, "tl__loss_window": 131,
                            "tl__loss_phase_level": 138}),
}
# The asymmetry streams again at another baseline shift, named asym_<stream>_shift<s>, and
# at the asymmetry page's recommended shifts with the crossing term, asym_<stream>_cross
ASYM_STREAMS = ("asym_pos_limit", "asym_pos_bypass", "asym_neg_limit", "asym_neg_bypass",
                "asym_dc_step_limit", "asym_dc_step_bypass", "asym_clean_limit",
                "asym_clean_bypass")
ASYM_SHIFTS = range(0, 17)
ASYM_CROSS = {"asym__baseline_shift": 8, "asym__cross_shift": 7}
for stream in ASYM_STREAMS:
    base, fields = VARIANTS[stream]
    for shift in ASYM_SHIFTS:
        VARIANTS[f"{stream}_shift{shift}"] = (base, {**fields, "asym__baseline_shift": shift})
    VARIANTS[f"{stream}_cross"] = (base, {**fields, **ASYM_CROSS})
DEFECT_BITS = 500
# A dropout centred on a sync, with the envelope settings of the defect streams
VARIANTS["dropout_sync"] = ("dropout_sync", DEFECT_FIELDS)
# A dropout early in the stream, before the framer can lock, and a pair of dropouts whose
# second one starts inside the post-guard of the first
ACQUIRE_DEFECT_BIT = 200
BACK_GAP_BITS = 40
# A unit that has lost its signal leaves its errors unflagged in bursts, which no stream of
# these tests may show
SILENT_TARGETS = {"silent_failures": 0, "misframed_unflagged": 0}
# Bits from the timing loop's TRACK entry to the copy of the sync in the false-match stream
FALSE_MATCH_AFTER = 400
# SNR of BER 1e-4 for the bit-true Viterbi detector with ideal timing, per target row
OPERATING_DB = {"DVD8": 10.96, "BD4": 10.41, "ARC": 11.76}
OPERATING_OFFSET = 0.02
OPERATING_MODULATION = 0.005
# At the operating point the detector's own noise leaves isolated errors, so only slips,
# misframed frames and dense windows of errors count against these streams. With ideal
# timing and the check's re-inits held off, the bit-true Viterbi left at most 4 (DVD8),
# 2 (BD4) and 8 (ARC) wrong transitions in any 256 of 179,395 bits (seed 11). We count 16
# in 256 as a loop fault, twice the worst noise and far below the half of the bits that a
# loop without its signal gets wrong.
OPERATING_TARGETS = {"slips": 0, **SILENT_TARGETS}
OPERATING_BURST = 16
# The 14 dB stream is held to the errors of the bit-true Viterbi with ideal timing on the
# same data and noise (BD4, seed 113, 20,000 bits), which were 0 of 18,393 bits after 1,000
# settling bits:
#   PYTHONPATH=dv/model python3 -c "import accuracy; accuracy.SETTLE_BITS = 1000;
#     print(accuracy.measure_stream('BD4', 20000, 113, 14.0, floats=False)['viterbi'])"
# The burst rule of the operating point does not apply there.
IDEAL_14DB_ERRORS = 0
# The baseline is frozen a little ahead of a step of 5 ADC codes, which leaves it 20
# sample units off for the rest of the stream
BASELINE_FAULT_CODES = 5
BASELINE_FREEZE_LEAD_BITS = 200
# Framing faults after lock and frame confirmation, noise of 0.5 ADC code. A phase jump
# in mid-frame that the loop later takes as a slip, with a dropout 8 bits into the frame's
# closing sync, and frames transmitted longer or shorter than the window of 4 reaches.
# The CD frames put an 11T data run beside the next sync, so that its neighbour match lies
# where the changed frame should have ended.
FRAMING_FAULTS = {
    "frame_jump_dropout": [],
    "frame_long_dropout": [(0, 8, None)],
    "frame_long_short": [(0, 8, None), (2, -8, None)],
    "frame_short_run": [(0, -11, "next")],
    "frame_long_run": [(0, 11, "last")],
}
FAULT_NOISE_CODES = 0.5
FAULT_BIT = 4000
PHASE_JUMP_BITS = 0.68
JUMP_DROPOUT_AFTER = 8
JUMP_DROPOUT_BITS = 100
LONG_DROPOUT_BITS = 300
# A rate step in TRACK followed by a train of short dropouts, every loss window of the timing
# loop touching one: train_<step> with the step in tenths of a percent
TRAIN_STEPS = {"train_0": 0.0, "train_3": 0.003, "train_6": 0.006, "train_10": 0.01}
TRAIN_STEP_BIT = 12_200
TRAIN_DELAY_BITS = 40
TRAIN_DROPOUTS = 12
TRAIN_DROPOUT_BITS = 34
TRAIN_SPACING_BITS = 384
# Relock streams at 0.5 % rate modulation: four broken syncs in a row after lock, which lose
# frame lock and then lock, and marks 0.3 bit short (0.2 on the archive row) read with 1.5
# ADC codes of noise
SYNCS_MISSED = 4
SYNCS_MISSED_BIT = 8000
SHORT_MARKS = {"BD2": -0.3, "ARC": -0.2}
SHORT_MARKS_NOISE_CODES = 1.5
# Mark asymmetry of the asymmetry streams, and a DC step of ADC codes (4 sample units each)
ASYMMETRY = 0.1
DC_STEP_CODES = 10
UNITS_PER_CODE = 4
ASYM_SETTLE_BITS = 2000
ASYM_SETTLE_UNITS = 4
LOCK_TARGET_BITS = 4000
DC_EXCESS = 0.01
LONG_DEFECT_BITS = 2000
# Defect start inside the sync, in bits after the frame start
SYNC_DEFECT_OFFSET = 9
# ADAPT_CTRL under traffic: fractions of the stream and values written there
FREEZE_STEPS = ((0.30, 0x7), (0.45, 0x0), (0.55, 0x1), (0.65, 0x2), (0.75, 0x4), (0.85, 0x0))

# Operating point and lock-quality streams, all at the recommended baseline shifts
VARIANTS["op_lock"] = ("op_lock", VITERBI_ON)
# Short defects in a locked stream at 0.5 code of noise, at the recommended settings: one
# 9-bit dropout, twenty dropouts of 4 to 23 bits, and twenty bright defects of 4 to 30 bits
SHORT_SNR_DB = 42.1
SHORT_FIRST_BIT = 5000
SHORT_SPACING_BITS = 300
SHORT_DEFECTS = {
    "short_dropout": [("dropout", 9900, 9)],
    "short_dropouts": [("dropout", SHORT_FIRST_BIT + SHORT_SPACING_BITS * k, 4 + k)
                       for k in range(20)],
    "short_bright": [("bright", SHORT_FIRST_BIT + SHORT_SPACING_BITS * k, 4 + (26 * k + 9) // 19)
                     for k in range(20)],
}
for short in SHORT_DEFECTS:
    VARIANTS[short] = (short, VITERBI_ON)

# Short defects with abrupt edges in locked streams, as a drive met them: RLL data from a
# 2 % offset with 0.5 % rate modulation over 50,000 bits, white ADC noise of 0.5 or 1.5 codes
# RMS and the recommended settings. A dropout leaves 10 % of the signal and a lift adds 480
# sample units. abrupt_dropout_9 is one 9-bit dropout at a fixed place from -2 %, and
# abrupt_draw_<set>_<noise> draws kinds, lengths and gaps from the seed.
ABRUPT_NOISE = {"n05": 0.5, "n15": 1.5}
ABRUPT_OFFSET = 0.02
ABRUPT_RAMP = 0
ABRUPT_CASES = {"abrupt_dropout_9": (-ABRUPT_OFFSET, "n05", [("dropout", 12_251, 9, ABRUPT_RAMP)])}
# Defects near a sync and a 500-bit dropout, at the bits where a drive met them. A lead-in of
# one frame puts the BD and archive syncs at multiples of 1,932 bits (9,660 and 11,592), and
# one of 558 bits puts the DVD8 frame 6,510 to 7,997 around the 500-bit dropout.
ABRUPT_LEAD_IN = {"abrupt_sync_end": 1932, "abrupt_sync_end_263": 1932,
                  "abrupt_after_sync": 1932, "abrupt_hold_500": 558}
ABRUPT_CASES.update({
    "abrupt_sync_end": (ABRUPT_OFFSET, "n05", [("dropout", 9_499, 180, ABRUPT_RAMP)]),
    "abrupt_sync_end_263": (-ABRUPT_OFFSET, "n05", [("dropout", 9_421, 263, ABRUPT_RAMP)]),
    "abrupt_after_sync": (-ABRUPT_OFFSET, "n05", [("dropout", 10_754, 30, ABRUPT_RAMP),
                                                  ("dropout", 11_675, 17, ABRUPT_RAMP)]),
    "abrupt_hold_500": (ABRUPT_OFFSET, "n05", [("dropout", 7_005, 500, ABRUPT_RAMP)]),
})
# Drawn sets: most defects per stream, kinds, shortest and longest length in bits
ABRUPT_SETS = {
    "mixed": (16, ("dropout", "lift"), 4, 30),
    "lift": (20, ("lift",), 4, 30),
    "dropout": (20, ("dropout",), 4, 12),
    "train": (20, ("dropout", "lift"), 4, 30),
    "lift8": (16, ("lift",), 8, 30),
}
# The first defect comes after lock and frame confirmation, the gaps run from one defect's
# first bit to the next one's, and the last defect leaves room for the post-guard and the
# resume run that measure.py looks for. A train has its defects 100 to 500 bits apart, as
# a scratch leaves them.
ABRUPT_FIRST_BIT = 6000
ABRUPT_GAP_BITS = (700, 1500)
ABRUPT_SET_GAPS = {"train": (100, 500)}
ABRUPT_TAIL_BITS = 1000
# Streams of the report with some defects fixed and the rest drawn from the seed: a train
# of twelve dropouts on DVD4 from -2 %, the first seven as reported, and twenty lifts on BD4
# from +2 % around the 8-bit one that was reported
TRAIN_FIXED = [(9_501, 24), (9_613, 10), (9_828, 24), (10_134, 14), (10_364, 27),
               (10_472, 8), (10_652, 8)]
TRAIN_DRAWN = 5
LIFT_FIXED = (23_119, 8)
LIFT_COUNT = 20
ABRUPT_TARGETS = {"silent_errors": 0, "defect_silent_errors": 0, "defect_slips": 0, "slips": 0,
                  "lock_bits": LOCK_TARGET_BITS, **SILENT_TARGETS}
# The fixed cases near a sync and the 500-bit dropout are also held to the resume target
RESUME_TARGETS = {**ABRUPT_TARGETS,
                  "defect_resume_bits": damage.DEFECT_TARGETS["defect_resume_bits"]}
ABRUPT_REPORTED = ("abrupt_train_12", "abrupt_lift_20")
for case in (*ABRUPT_CASES, *ABRUPT_REPORTED):
    VARIANTS[f"{case}_vit"] = (case, VITERBI_ON)
for draw in ABRUPT_SETS:
    for noise in ABRUPT_NOISE:
        VARIANTS[f"abrupt_draw_{draw}_{noise}_vit"] = (f"abrupt_draw_{draw}_{noise}", VITERBI_ON)
# The same sets with the sign of the offset and the edge fixed by the name,
# short_draw_<set>_<plus or minus>_<noise>_<edge>. A ramp of 8 bits is the channel's own.
SHORT_EDGES = {"abrupt": ABRUPT_RAMP, "ramp": 8}
for draw in ABRUPT_SETS:
    for sign in ("plus", "minus"):
        for noise in ABRUPT_NOISE:
            for edge in SHORT_EDGES:
                short = f"short_draw_{draw}_{sign}_{noise}_{edge}"
                VARIANTS[f"{short}_vit"] = (short, VITERBI_ON)
# Lifts of 480 units placed exactly over a space run of the data, space_lift_<set>_<plus or
# minus>_<noise>, with abrupt edges, 700 to 1,500 bits apart from bit 6,000. A lifted space
# lands near the level of a mark and its edges step no further than a transition does, so
# only the run lengths tell it from data. Sets: most lifts, shortest and longest run.
SPACE_LIFT_SETS = {"4to7": (20, 4, 7), "8to11": (16, 8, 11)}
for draw in SPACE_LIFT_SETS:
    for sign in ("plus", "minus"):
        for noise in ABRUPT_NOISE:
            VARIANTS[f"space_lift_{draw}_{sign}_{noise}_vit"] = (f"space_lift_{draw}_{sign}_{noise}",
                                                                  VITERBI_ON)
# A command switch to a recommended entry of the same row on a clean stream, after lock and
# frame confirmation, switch_clean_<plus or minus>_<noise>. The switch bit is drawn from
# SWITCH_CLEAN_BITS. No defect may be counted.
SWITCH_CLEAN_BITS = (4000, 8000)
SWITCH_NOW = 0x200


def draw_defects(name, rng, bits, draw, ramp):
    """Kinds, first bits and lengths of a drawn set, from the scenario's generator."""
    most, kinds, shortest, longest = ABRUPT_SETS[draw]
    gaps = ABRUPT_SET_GAPS.get(draw, ABRUPT_GAP_BITS)
    defects = []
    start = ABRUPT_FIRST_BIT
    while len(defects) < most:
        length = int(rng.integers(shortest, longest + 1))
        if start + length + ABRUPT_TAIL_BITS > bits:
            break
        defects.append((str(rng.choice(kinds)), start, length, ramp))
        start += int(rng.integers(gaps[0], gaps[1] + 1))
    if not defects:
        raise SystemExit(f"{name}: {bits} bits hold no defect")
    return defects


def abrupt_draw(name, rng, bits):
    """Offset, noise and defects of a drawn abrupt stream, from the scenario's generator."""
    _, _, draw, noise = name.split("_")
    if draw not in ABRUPT_SETS or noise not in ABRUPT_NOISE:
        raise SystemExit(f"unknown scenario {name}")
    offset = ABRUPT_OFFSET * float(rng.choice([-1.0, 1.0]))
    return offset, ABRUPT_NOISE[noise], draw_defects(name, rng, bits, draw, ABRUPT_RAMP)


def space_lifts(name, row, bits, seed, rng, spec):
    """The space_lift stream: the channel again with a lift over the first space run of the
    set's lengths at or after each drawn bit. Defects draw nothing from the channel's own
    random stream, so the second call gives the same data and noise."""
    most, shortest, longest = SPACE_LIFT_SETS[name.split("_")[2]]
    plain = channel.generate(row, bits, seed, **spec["channel"])
    edges = np.flatnonzero(np.diff(np.concatenate([[1], plain.nrz, [1]]) == 0))
    runs = [(int(first), int(end - first)) for first, end in zip(edges[::2], edges[1::2])
            if shortest <= end - first <= longest]
    defects = []
    start = ABRUPT_FIRST_BIT
    for first, length in runs:
        if len(defects) == most or first + length + ABRUPT_TAIL_BITS > bits:
            break
        if first >= start:
            defects.append(("lift", first, length, ABRUPT_RAMP))
            start = first + int(rng.integers(ABRUPT_GAP_BITS[0], ABRUPT_GAP_BITS[1] + 1))
    if not defects:
        raise SystemExit(f"{name}: {bits} bits hold no space run to lift")
    spec["channel"]["defects"] = defects
    return channel.generate(row, bits, seed, **spec["channel"])


def short_draw(name, rng, bits):
    """Offset, noise and defects of a short_draw stream: the sign of the offset and the edge
    come from the name, the rest from the seed."""
    _, _, draw, sign, noise, edge = name.split("_")
    if draw not in ABRUPT_SETS or sign not in RESET_OFFSET or noise not in ABRUPT_NOISE \
            or edge not in SHORT_EDGES:
        raise SystemExit(f"unknown scenario {name}")
    defects = draw_defects(name, rng, bits, draw, SHORT_EDGES[edge])
    return RESET_OFFSET[sign], ABRUPT_NOISE[noise], defects


def abrupt_reported(name, rng, bits):
    """Offset, noise and defects of a reported stream whose other defects are drawn."""
    _, _, shortest, longest = ABRUPT_SETS["train"]
    if name == "abrupt_train_12":
        low, high = ABRUPT_SET_GAPS["train"]
        defects = [("dropout", start, length, ABRUPT_RAMP) for start, length in TRAIN_FIXED]
        start = TRAIN_FIXED[-1][0]
        for _ in range(TRAIN_DRAWN):
            start += int(rng.integers(low, high + 1))
            defects.append(("dropout", start, int(rng.integers(shortest, longest + 1)), ABRUPT_RAMP))
        offset = -ABRUPT_OFFSET
    else:
        # As many lifts ahead of the reported one as fit after ABRUPT_FIRST_BIT, the rest after it
        low, high = ABRUPT_GAP_BITS
        gaps = [int(rng.integers(low, high + 1)) for _ in range(LIFT_COUNT - 1)]
        lengths = [int(rng.integers(shortest, longest + 1)) for _ in range(LIFT_COUNT)]
        ahead = 0
        while ahead < len(gaps) and LIFT_FIXED[0] - sum(gaps[: ahead + 1]) >= ABRUPT_FIRST_BIT:
            ahead += 1
        starts = [LIFT_FIXED[0] - sum(gaps[:k]) for k in range(ahead, 0, -1)] + [LIFT_FIXED[0]]
        for gap in gaps[ahead:]:
            starts.append(starts[-1] + gap)
        lengths[ahead] = LIFT_FIXED[1]
        defects = [("lift", start, length, ABRUPT_RAMP) for start, length in zip(starts, lengths)]
        offset = ABRUPT_OFFSET
    last, length = defects[-1][1], defects[-1][2]
    if last + length + ABRUPT_TAIL_BITS > bits:
        raise SystemExit(f"{name}: the last defect ends at {last + length - 1}, too close to {bits}")
    return offset, ABRUPT_NOISE["n05"], defects


# Clean streams read from the first clock after CTRL.DP_RESET is released, named
# reset_clean_<sign>_<noise>, with a 2 % offset of either sign and ADC noise in codes RMS.
# No defect may be counted on them. The first sample lies somewhere in the data, as on a
# drive, and not at the stream's first bit, where the signal rises from nothing into a mark.
RESET_NOISE = {"n05": 0.5, "n06": 0.6, "n15": 1.5}
RESET_OFFSET = {"plus": 0.02, "minus": -0.02}
RESET_FIRST_BITS = (16.0, 48.0)
# The same clean streams with a command switch to entry 1, which holds the row's recommended
# entry, at SWITCH_NOW_BIT once the loop has locked and framing is confirmed, named
# switch_now_clean_<sign>_<noise>. The restart of the front end must not start a defect.
SWITCH_NOW_BIT = 4351
# A sync missed and inserted after frame confirmation, then the next sync found at d = 0 and
# held, with a dropout of HELD_DROPOUT_BITS from held_sync_hold_<after> bits after that sync's
# first bit, so that the word resolving the held sync is a holding word
HELD_DAMAGE_BIT = 8000
HELD_DROPOUT_BITS = 85
HELD_NOISE_CODES = 0.5


def held_sync(name, row, bits, seed, spec):
    """The held_sync_hold stream: the first sync at or after HELD_DAMAGE_BIT broken, and a
    dropout placed after the sync that follows it. Defects draw nothing from the generator's
    random stream, so the second call gives the same data and noise."""
    after = int(name.split("_")[-1])
    plain = damage.generate("sync_miss", row, bits, seed, HELD_DAMAGE_BIT, **spec["channel"])
    broken = int(plain.params["damage"]["frame"])
    held = int(plain.frame_start[plain.frame_start > broken][0])
    dropout = ("dropout", held + after, HELD_DROPOUT_BITS, ABRUPT_RAMP)
    chan = damage.generate("sync_miss", row, bits, seed, HELD_DAMAGE_BIT, defects=[dropout],
                           **spec["channel"])
    spec["held_sync"] = {"broken": broken, "held": held, "dropout_first": dropout[1],
                         "dropout_last": dropout[1] + dropout[2] - 1}
    return chan


VARIANTS["op_14db"] = ("op_14db", VITERBI_ON)
VARIANTS["op_dropout"] = ("op_dropout", {**VITERBI_ON, **DEFECT_FIELDS})
VARIANTS["lqc_baseline20_thr"] = ("lqc_baseline20", {})
VARIANTS["lqc_baseline20_vit"] = ("lqc_baseline20", VITERBI_ON)
VARIANTS["lqc_dc_step_thr"] = ("lqc_dc_step", {})
VARIANTS["lqc_dc_step_vit"] = ("lqc_dc_step", VITERBI_ON)
# The asymmetry streams at the recommended shifts with the Viterbi detector selected. A
# DC step is judged by the relock after it, the mark streams by the lock from the start.
ASYM_VIT_TARGETS = {"silent_errors": 0, "slips": 0, **SILENT_TARGETS}
VARIANT_TARGETS = {}
for stream in ASYM_STREAMS:
    base, fields = VARIANTS[stream]
    VARIANTS[f"{stream}_vit"] = (base, {**fields, **ASYM_CROSS, **VITERBI_ON})
    reach = {"relock_bits": LOCK_TARGET_BITS} if base == "asym_dc_step" else {"lock_bits": LOCK_TARGET_BITS}
    VARIANT_TARGETS[f"{stream}_vit"] = {**ASYM_VIT_TARGETS, **reach}


# Points of the silent-failure sweep as top-level streams, sweep_<condition>_<step>, with the
# step in dB from the row's operating point (m3 to p6, or clean for no noise). They take the
# sweep's channel and mode fields, so a stream here is the sweep's stream of the same seed.
SWEEP_CONDITIONS = {"zero": "offset 0", "plus": "offset +2%", "minus": "offset -2%",
                    "long": "marks long", "short": "marks short", "dc": "DC step",
                    "dropout": "dropout", "bright": "bright"}
SWEEP_STEPS = {"m3": -3, "m2": -2, "m1": -1, "0": 0, "p3": 3, "p6": 6, "clean": None}
for condition in SWEEP_CONDITIONS:
    for step in SWEEP_STEPS:
        fields = {**VITERBI_ON, **(DEFECT_FIELDS if condition in ("dropout", "bright") else {})}
        VARIANTS[f"sweep_{condition}_{step}"] = (f"sweep_{condition}_{step}", fields)


def sweep_point(name, row):
    """SNR, channel arguments and stress of a sweep point, as silent_sweep.py runs it."""
    import silent_sweep

    _, condition, step = name.split("_")
    step = SWEEP_STEPS[step]
    wanted = None if step is None else silent_sweep.operating_point(row) + step
    for label, snr, arguments, stress in silent_sweep.conditions(row, "full"):
        if label == SWEEP_CONDITIONS[condition] and snr == wanted:
            return snr, arguments, stress
    raise SystemExit(f"{name} is no point of the silent-failure sweep")


def bit_clock(chan, bit):
    """Stream clock in which the ADC word holding the sample of a channel bit is presented."""
    valid_clocks = np.flatnonzero(chan.valid)
    word = min(int(chan.bit_time[bit] // 4), valid_clocks.size - 1)
    return int(valid_clocks[word])


def frame_after(chan, bit):
    starts = chan.frame_start[chan.frame_start >= bit]
    return int(starts[0])


def target_fields(target):
    """Overrides that give an entry the other PR target with that target's levels."""
    if target is None:
        return {}
    level_a, level_b = formats.PR_LEVELS["abba" if target else "aba"]
    return {"detect__target": target, "detect__level_a": level_a, "detect__level_b": level_b}


def nco_switch(name, row, seed, bits, chan, config, spec):
    """Frame-boundary switches of the NCO cases. The stream changes row at each frame
    start B that the framer must pick, at the cell edge."""
    other = spec["other"]
    first = frame_after(chan, bits // 2 if name != "switch_round_trip" else bits // 3)
    if name == "switch_round_trip":
        back = first + 2 * formats.find(row).frame_len
        switches = [(other, first), (row, back)]
        arms = [(first, 0x101), (back, 0x100)]
    elif name == "switch_late_arm":
        # Armed with the ADC at LATE_ARM_BITS before a frame start, the framer must skip it
        switches = [(other, first + formats.find(row).frame_len)]
        arms = None
        config.timed.append((bit_clock(chan, first - LATE_ARM_BITS), "MODE_CTRL", 0x101))
    else:
        switches = [(other, first)]
        arms = [(first, 0x101)]
    chan = channel.generate(row, bits, seed, switch=switches, **spec["channel"])
    for boundary, value in arms or []:
        arm = bit_clock(chan, boundary - SWITCH_LEAD) - NCO_LATENCY_CLOCKS
        config.timed.append((arm, "MODE_CTRL", value))
    spec["switches"] = switches
    spec["corner_targets"] = {"switch": len(switches)}
    if name == "switch_round_trip":
        spec["corner_targets"]["junction_below_one_sample"] = 1
    if name == "switch_late_arm":
        spec["corner_targets"]["first_boundary_skipped"] = 1
    return chan


def switch_reset(name, row, seed, bits, chan, config, spec):
    """A soft reset after the front end passed bit B and before the switch completed, or
    after the NCO took the request and before the front end passed B. A first model run
    gives the clocks of the switch."""
    boundary = frame_after(chan, bits // 2)
    arm = bit_clock(chan, boundary - SWITCH_LEAD) - NCO_LATENCY_CLOCKS
    trial = channel.generate(row, bits, seed, switch=(spec["other"], boundary), **spec["channel"])
    probe = regs.Config(tables=[list(t) for t in config.tables], regs=list(config.regs),
                        timed=list(config.timed) + [(arm, "MODE_CTRL", 0x101)])
    model = top.Top(probe.lines())
    model.run(trial.valid, trial.adc)
    marks = ("switch_ack", "fe_switch", "switch_done")
    events = {event: clock for clock, event, _ in model.trace.events if event in marks}
    if name == "switch_reset_after":
        rise = (events["fe_switch"] + events["switch_done"]) // 2
        switches = [(spec["other"], boundary)]
        chan = trial
    else:
        rise = (events["switch_ack"] + events["fe_switch"]) // 2
        switches = []
    # The write's setup phase is two clocks before DP_RESET rises
    config.timed += [(arm, "MODE_CTRL", 0x101), (rise - 2, "CTRL", 1), (rise + 62, "CTRL", 0)]
    spec["switches"] = switches
    spec["reset_window"] = {key: events[key] for key in marks}
    spec["reset_window"]["reset"] = rise
    after = int(np.searchsorted(chan.frame_start, boundary))
    relock = chan.frame_start[min(after + 3, chan.frame_start.size - 1)]
    spec["targets"] = {"silent_errors": 0, "misframed": 0, "first_unflagged_bits": int(relock)}
    spec["corner_targets"] = {"reset_after_front_end_passed_b" if name == "switch_reset_after"
                              else "reset_before_front_end_passed_b": 1}
    return chan


def false_match(row, bits, seed, chan, config, spec):
    """A first model run gives the clock at which the timing loop enters TRACK, and the
    copy of the sync goes FALSE_MATCH_AFTER bits after the channel bit sampled then."""
    model = top.Top(config.lines())
    model.run(chan.valid, chan.adc)
    locks = [clock for clock, name, _ in model.trace.events if name == "lock_acquired"]
    if not locks:
        raise SystemExit("false_match: the plain stream never reaches TRACK")
    valid_clocks = np.flatnonzero(chan.valid)
    word = int(np.searchsorted(valid_clocks, locks[0]))
    track_bit = int(np.searchsorted(chan.bit_time, 4 * word))
    chan = damage.false_match(row, bits, seed, track_bit, after=FALSE_MATCH_AFTER,
                              **spec["channel"])
    spec["false_match"] = {"track_bit": track_bit, **chan.params["damage"]}
    return chan


def framing_fault(name, row, bits, seed, spec):
    """Stream of a framing-fault scenario, the fault in the first frame that starts after
    FAULT_BIT or three frames, when the framing is confirmed."""
    fmt = formats.find(row)
    after = max(FAULT_BIT, 3 * fmt.frame_len)
    plain = channel.generate(row, bits, seed, **spec["channel"])
    first = frame_after(plain, after)
    if name == "frame_jump_dropout":
        dropout = first + fmt.frame_len + JUMP_DROPOUT_AFTER
        chan = channel.generate(row, bits, seed, phase_jump=(first + fmt.frame_len // 2, PHASE_JUMP_BITS),
                                defects=[("dropout", dropout, JUMP_DROPOUT_BITS)], **spec["channel"])
    else:
        defects = []
        if name == "frame_long_dropout":
            # Centred on the sync that the flywheel expects after the first missed one
            expected = first + 2 * fmt.frame_len
            defects = [("dropout", expected - LONG_DROPOUT_BITS // 2, LONG_DROPOUT_BITS)]
        chan = damage.reframe(row, bits, seed, after, FRAMING_FAULTS[name], defects=defects,
                              **spec["channel"])
    spec["fault_frame"] = first
    return chan


def corners_of(model, spec):
    """Corner counts of the NCO and of the switch requests in one model run. A request
    whose B lies a frame beyond a frame start that was within SWITCH_LEAD_BITS of the NCO
    either way shows that the framer skipped that start for lack of lead."""
    corners = dict(model.interp.corners)
    frame_len = formats.find(spec["row"]).frame_len
    lead = framer.SWITCH_LEAD_BITS
    for clock, name, request in model.trace.events:
        if name != "switch_req":
            continue
        passed = (request.index - frame_len - model.interp.nco_index(clock) + lead) & 0xFFFF
        if passed < 2 * lead:
            corners["first_boundary_skipped"] = corners.get("first_boundary_skipped", 0) + 1

    # Where the soft reset fell against the switch, from this run's own events
    if "reset_window" in spec:
        reset = spec["reset_window"]["reset"]
        seen = {name for clock, name, _ in model.trace.events if clock < reset}
        if "fe_switch" in seen and "switch_done" not in seen:
            corners["reset_after_front_end_passed_b"] = 1
        elif "switch_ack" in seen and "fe_switch" not in seen:
            corners["reset_before_front_end_passed_b"] = 1
    return corners


def scenario(name, row, rng, bits):
    """Channel arguments, register lines and targets of a scenario."""
    spec = {"channel": {}, "timed": [], "other": None, "ready": None, "targets": {}}
    ch = spec["channel"]
    ch["phase"] = float(rng.uniform(0.0, 1.0))
    if name == "clean":
        ch["freq_offset"] = 0.004
    elif name == "noisy":
        ch.update(freq_offset=-0.008, modulation=0.003, snr_db=24.0)
    elif name == "pinned":
        ch.update(freq_offset=0.003, snr_db=30.0, pinned=0.003, amplitude=0.62, dc=0.12)
    elif name == "gaps":
        ch.update(freq_offset=0.006, snr_db=30.0, valid_gaps=0.25)
    elif name == "overflow":
        ch.update(freq_offset=0.002, snr_db=30.0)
        spec["ready"] = "stalls"
    elif name in ("lock", "lock_slow"):
        offset = 0.02 if name == "lock" else -0.02
        ch.update(freq_offset=offset, modulation=0.005, modulation_period=50_000, snr_db=26.0)
        spec["targets"] = {"lock_bits": 4000, "slips": 0, "silent_errors": 0}
    elif name == "lock_noise":
        # Plain ADC noise, where a lock window that only just passed used to let the loop
        # into a TRACK that it lost at the first loss window
        ch.update(freq_offset=0.02, modulation=0.005, modulation_period=50_000, adc_noise=0.4)
        spec["targets"] = {"lock_bits": 4000, "slips": 0, "silent_errors": 0, "lock_losses": 0}
    elif name == "syncs_missed":
        ch.update(freq_offset=0.02, modulation=0.005, modulation_period=50_000,
                  adc_noise=FAULT_NOISE_CODES)
        spec["targets"] = {"slips": 0, "silent_errors": 0, "misframed_unflagged": 0}
    elif name == "marks_short":
        ch.update(freq_offset=0.004, modulation=0.005, modulation_period=50_000,
                  adc_noise=SHORT_MARKS_NOISE_CODES, asymmetry=SHORT_MARKS[row])
        spec["targets"] = {"lock_bits": LOCK_TARGET_BITS, "slips": 0, "silent_errors": 0}
    elif name == "sync_run":
        # Half the syncs get an 11T data run next to them, so the CD sync also matches 11
        # bits off with no error at all
        ch.update(freq_offset=0.02, modulation=0.005, modulation_period=50_000, snr_db=26.0,
                  sync_run=0.5)
        spec["targets"] = {"lock_bits": 4000, "slips": 0, "silent_errors": 0, "misframed": 0}
    elif name in ("dropout", "bright"):
        ch.update(freq_offset=0.004, snr_db=28.0, defects=[(name, bits // 2, DEFECT_BITS)])
        spec["targets"] = dict(damage.DEFECT_TARGETS)
    elif name == "defect_long":
        ch.update(freq_offset=0.004, snr_db=28.0,
                  defects=[("dropout", bits // 2, LONG_DEFECT_BITS)])
        spec["targets"] = {"silent_errors": 0, "defect_silent_errors": 0}
    elif name == "defect_sync":
        ch.update(freq_offset=0.004, snr_db=28.0)
        spec["targets"] = dict(damage.DEFECT_TARGETS)
    elif name == "defect_acquire":
        # Output stays erased until lock, so the resume distance is held to the lock figure
        ch.update(freq_offset=0.004, snr_db=28.0,
                  defects=[("dropout", ACQUIRE_DEFECT_BIT, DEFECT_BITS)])
        spec["targets"] = {"silent_errors": 0, "defect_silent_errors": 0, "defect_slips": 0,
                           "defect_resume_bits": LOCK_TARGET_BITS}
    elif name in ("defect_back", "defect_back_expire"):
        second = bits // 2 + DEFECT_BITS + BACK_GAP_BITS
        ch.update(freq_offset=0.004, snr_db=28.0,
                  defects=[("dropout", bits // 2, DEFECT_BITS), ("dropout", second, DEFECT_BITS)])
        spec["targets"] = {key: value for key, value in damage.DEFECT_TARGETS.items()
                           if key != "defect_resume_bits"}
        spec["targets"]["defect_resume_last_bits"] = damage.DEFECT_TARGETS["defect_resume_bits"]
        # An expired hold relocks from PHASE_ACQ, so the resume is held to the lock figure
        if name == "defect_back_expire":
            spec["targets"].update(defect_resume_last_bits=LOCK_TARGET_BITS, misframed=0)
    elif name in ("asym_pos", "asym_neg", "asym_dc_step", "asym_clean"):
        asymmetry = {"asym_pos": ASYMMETRY, "asym_neg": -ASYMMETRY}.get(name, 0.0)
        ch.update(freq_offset=0.004, snr_db=30.0, asymmetry=asymmetry)
        spec["targets"] = {"silent_errors": 0, "lock_bits": LOCK_TARGET_BITS, "slips": 0,
                           "baseline_error": ASYM_SETTLE_UNITS, "dc_excess": DC_EXCESS,
                           **SILENT_TARGETS}
    elif name in ("op_lock", "op_dropout"):
        ch.update(freq_offset=OPERATING_OFFSET, modulation=OPERATING_MODULATION,
                  modulation_period=50_000, snr_db=OPERATING_DB[row])
        spec["targets"] = {"lock_bits": LOCK_TARGET_BITS, **OPERATING_TARGETS}
        spec["silent_burst"] = OPERATING_BURST
        if name == "op_dropout":
            ch["defects"] = [("dropout", bits // 2, DEFECT_BITS)]
            spec["targets"] = {**OPERATING_TARGETS, "defect_slips": 0, "defect_silent_errors": 0,
                               "defect_resume_bits": damage.DEFECT_TARGETS["defect_resume_bits"]}
    elif name == "op_14db":
        ch.update(freq_offset=0.002, snr_db=14.0)
        spec["targets"] = {**OPERATING_TARGETS, "silent_errors": IDEAL_14DB_ERRORS}
    elif name in ("lqc_baseline20", "lqc_dc_step"):
        ch.update(freq_offset=0.004, snr_db=30.0)
        spec["targets"] = {"silent_errors": 0, "slips": 0, **SILENT_TARGETS}
        if name == "lqc_dc_step":
            spec["targets"]["relock_bits"] = LOCK_TARGET_BITS
    elif name == "false_match":
        # The first match in TRACK is a copy of the sync in the data, which must never
        # leave as an unflagged frame
        ch.update(freq_offset=0.004, snr_db=28.0)
        spec["targets"] = {"silent_errors": 0, "slips": 0, **SILENT_TARGETS}
    elif name == "dropout_sync":
        # A dropout centred on a sync, which the flywheel must insert without losing the
        # framing confirmation
        ch.update(freq_offset=0.004, snr_db=28.0)
        spec["targets"] = {**damage.DEFECT_TARGETS, **SILENT_TARGETS}
    elif name in TRAIN_STEPS:
        step_bit = min(TRAIN_STEP_BIT, bits // 2)
        first = step_bit + TRAIN_DELAY_BITS
        ch.update(freq_offset=-0.02, adc_noise=0.5, rate_step=(step_bit, TRAIN_STEPS[name]),
                  defects=[("dropout", first + k * TRAIN_SPACING_BITS, TRAIN_DROPOUT_BITS)
                           for k in range(TRAIN_DROPOUTS)])
        spec["targets"] = {"silent_errors": 0, **SILENT_TARGETS}
    elif name == "clean_frames":
        # The asym_clean stream with the baseline loop off, measured for frame starts too
        ch.update(freq_offset=0.004, snr_db=30.0, asymmetry=0.0)
        spec["targets"] = {"silent_errors": 0, "lock_bits": LOCK_TARGET_BITS, "slips": 0,
                           "misframed": 0}
    elif name in FRAMING_FAULTS:
        ch.update(freq_offset=0.004, modulation=OPERATING_MODULATION, modulation_period=50_000,
                  adc_noise=FAULT_NOISE_CODES)
        spec["targets"] = {"silent_errors": 0, "misframed_unflagged": 0}
    elif name in ABRUPT_CASES or name in ABRUPT_REPORTED or name.startswith("abrupt_draw_"):
        if name in ABRUPT_CASES:
            offset, noise, defects = ABRUPT_CASES[name]
            noise = ABRUPT_NOISE[noise]
        elif name in ABRUPT_REPORTED:
            offset, noise, defects = abrupt_reported(name, rng, bits)
        else:
            offset, noise, defects = abrupt_draw(name, rng, bits)
        ch.update(freq_offset=offset, modulation=OPERATING_MODULATION, modulation_period=50_000,
                  adc_noise=noise, defects=defects)
        spec["targets"] = dict(ABRUPT_TARGETS)
        if name in ABRUPT_LEAD_IN:
            ch["lead_in"] = ABRUPT_LEAD_IN[name]
            spec["targets"] = dict(RESUME_TARGETS)
    elif name.startswith("short_draw_"):
        offset, noise, defects = short_draw(name, rng, bits)
        ch.update(freq_offset=offset, modulation=OPERATING_MODULATION, modulation_period=50_000,
                  adc_noise=noise, defects=defects)
        # The resume target of the requirements holds for every dropout, short ones included
        kinds = {kind for kind, *_ in defects}
        spec["targets"] = dict(RESUME_TARGETS if kinds == {"dropout"} else ABRUPT_TARGETS)
    elif name.startswith("space_lift_"):
        _, _, draw, sign, noise = name.split("_")
        if draw not in SPACE_LIFT_SETS or sign not in RESET_OFFSET or noise not in ABRUPT_NOISE:
            raise SystemExit(f"unknown scenario {name}")
        ch.update(freq_offset=RESET_OFFSET[sign], modulation=OPERATING_MODULATION,
                  modulation_period=50_000, adc_noise=ABRUPT_NOISE[noise])
        spec["targets"] = dict(ABRUPT_TARGETS)
    elif name.startswith("switch_clean_"):
        _, _, sign, noise = name.split("_")
        if sign not in RESET_OFFSET or noise not in ABRUPT_NOISE:
            raise SystemExit(f"unknown scenario {name}")
        ch.update(freq_offset=RESET_OFFSET[sign], modulation=OPERATING_MODULATION,
                  modulation_period=50_000, adc_noise=ABRUPT_NOISE[noise])
        spec["other"] = row
        spec["switch_bit"] = int(rng.integers(*SWITCH_CLEAN_BITS))
        # The frame cut by the switch has no tlast before the discontinuity word, which
        # measure.py does not take as a frame to erase, so misframed frames are not judged
        spec["targets"] = {"defect_starts": 0, "defect_start_irq": 0, "silent_errors": 0}
    elif name.startswith("reset_clean_"):
        _, _, sign, noise = name.split("_")
        if sign not in RESET_OFFSET or noise not in RESET_NOISE:
            raise SystemExit(f"unknown scenario {name}")
        ch.update(freq_offset=RESET_OFFSET[sign], modulation=OPERATING_MODULATION,
                  modulation_period=50_000, adc_noise=RESET_NOISE[noise],
                  phase=float(rng.uniform(*RESET_FIRST_BITS)))
        spec["targets"] = {"defect_starts": 0, "defect_start_irq": 0, "silent_errors": 0,
                           "slips": 0}
    elif name.startswith("switch_now_clean_"):
        _, _, _, sign, noise = name.split("_")
        if sign not in RESET_OFFSET or noise not in RESET_NOISE:
            raise SystemExit(f"unknown scenario {name}")
        ch.update(freq_offset=RESET_OFFSET[sign], modulation=OPERATING_MODULATION,
                  modulation_period=50_000, adc_noise=RESET_NOISE[noise],
                  phase=float(rng.uniform(*RESET_FIRST_BITS)))
        spec["other"] = row
        spec["targets"] = {"defect_starts": 0, "defect_start_irq": 0, "silent_errors": 0,
                           "slips": 0}
    elif name.startswith("held_sync_hold_"):
        ch.update(freq_offset=ABRUPT_OFFSET, modulation=OPERATING_MODULATION,
                  modulation_period=50_000, adc_noise=HELD_NOISE_CODES)
        spec["targets"] = {**damage.DEFECT_TARGETS, **SILENT_TARGETS}
    elif name in SHORT_DEFECTS:
        ch.update(freq_offset=0.004, snr_db=SHORT_SNR_DB, defects=SHORT_DEFECTS[name])
        spec["targets"] = {"silent_errors": 0, "defect_silent_errors": 0, "defect_slips": 0}
    elif name.startswith("sweep_"):
        import silent_sweep

        snr, arguments, stress = sweep_point(name, row)
        ch.update(snr_db=snr, **arguments)
        # A frame off a transmitted frame start fails only with a bit left unflagged, because
        # the ECC discards a frame_error frame whole and an erased one carries nothing. Such a
        # frame has no bit to line up, so measure.py places it by its neighbours' offset.
        spec["targets"] = {"slips": 0, "unaligned_bits": 0, **SILENT_TARGETS}
        # The sweep counts a window above BURST_ERRORS, measure.py one at silent_burst
        spec["silent_burst"] = silent_sweep.BURST_ERRORS + 1
        if stress in ("dropout", "bright"):
            ch["defects"] = [(stress, bits // 2, silent_sweep.DEFECT_BITS)]
            spec["targets"]["defect_silent_errors"] = 0
        if snr is None or snr >= silent_sweep.operating_point(row) - 1e-9:
            spec["targets"]["lock_bits"] = LOCK_TARGET_BITS
    elif name == "random":
        ch.update(
            freq_offset=float(rng.uniform(-0.02, 0.02)),
            modulation=float(rng.uniform(0.0, 0.005)),
            snr_db=float(rng.uniform(22.0, 34.0)),
            valid_gaps=float(rng.choice([0.0, 0.1, 0.3])),
            asymmetry=float(rng.uniform(-0.1, 0.1)),
        )
    elif name in ("soft_reset", "switch_frame", "switch_target", "switch_command", "switch_soft_reset"):
        ch.update(freq_offset=0.004, snr_db=30.0)
        spec["other"] = OTHER_ROW[row] if name != "switch_frame" else SAME_TARGET[row]
    elif name == "kick":
        # Kicks come at a fixed latency after the bits that caused them, so bubbles are needed
        # to land some of them right after a word advance
        ch.update(freq_offset=0.01, modulation=0.005, modulation_period=20_000, snr_db=26.0,
                  valid_gaps=0.3)
        spec["targets"] = {"silent_errors": 0, "slips": 0}
        spec["corner_targets"] = {"kick_behind_word": 1}
    elif name in NCO_SWITCH:
        ch.update(freq_offset=0.004, snr_db=30.0)
        spec["other"] = NCO_SWITCH[name][0]
        spec["targets"] = dict(SWITCH_TARGETS)
        spec["corner_targets"] = {"switch": 1}
    elif name in damage.KINDS:
        ch.update(freq_offset=0.004, snr_db=30.0)
    else:
        raise SystemExit(f"unknown scenario {name}")
    # Pinned codes and defects corrupt samples, and only the defect detector can flag them
    if name not in ("lock", "lock_slow", "lock_noise", "syncs_missed", "marks_short", "sync_run", "pinned", "dropout", "bright", "kick",
                    "defect_long", "defect_sync", "defect_acquire", "defect_back",
                    "defect_back_expire", "asym_pos", "asym_neg", "asym_dc_step",
                    "asym_clean", "clean_frames", "false_match",
                    "dropout_sync", "op_lock", "op_dropout", "op_14db", "lqc_baseline20",
                    "lqc_dc_step") and name not in NCO_SWITCH and name not in FRAMING_FAULTS \
            and name not in TRAIN_STEPS and name not in SHORT_DEFECTS \
            and name not in ABRUPT_CASES and name not in ABRUPT_REPORTED \
            and not name.startswith("abrupt_draw_") and not name.startswith("reset_clean_") \
            and not name.startswith("switch_now_clean_") \
            and not name.startswith("held_sync_hold_") \
            and not name.startswith("sweep_") and not name.startswith("short_draw_") \
            and not name.startswith("switch_clean_") and not name.startswith("space_lift_"):
        spec["targets"] = {"silent_errors": 0}
    return spec


def build(variant, row, seed, bits):
    name, overrides = VARIANTS.get(variant, (variant, {}))
    rng = np.random.default_rng(seed)
    if row == "random":
        row = str(rng.choice(sorted(formats.FORMATS)))
    spec = scenario(name, row, rng, bits)
    if variant in VARIANT_TARGETS:
        spec["targets"] = dict(VARIANT_TARGETS[variant])
    # A DC step at the recommended shifts is judged by the lock before the step and by the
    # return to TRACK after it, both against the lock target
    if name == "asym_dc_step" and variant.endswith("_cross"):
        spec["targets"].pop("lock_bits", None)
        spec["targets"].update(step_lock_bits=LOCK_TARGET_BITS, relock_bits=LOCK_TARGET_BITS)
    config = regs.Config()
    config.tables[0] = formats.mode_words(row, **overrides)
    other = spec["other"]
    if other is not None:
        target = NCO_SWITCH.get(name, (None, None))[1]
        config.tables[1] = formats.mode_words(other, **{**overrides, **target_fields(target)})
    config.regs.append(("IRQ_ENABLE", 0x3FFF))

    # A first pass without a switch gives the clocks of the stream
    chan = channel.generate(row, bits, seed, **spec["channel"])
    middle = bits // 2
    if name in ("switch_frame", "switch_target"):
        boundary = frame_after(chan, middle)
        chan = channel.generate(row, bits, seed, switch=(other, boundary), **spec["channel"])
        arm = bit_clock(chan, boundary - SWITCH_LEAD) - NCO_LATENCY_CLOCKS
        config.timed.append((arm, "MODE_CTRL", 0x101))
        spec["switch_bit"] = boundary
    elif name == "switch_command":
        chan = channel.generate(row, bits, seed, switch=(other, middle), **spec["channel"])
        config.timed.append((bit_clock(chan, middle) - 2, "MODE_CTRL", 0x201))
        spec["switch_bit"] = middle
    elif name.startswith("switch_clean_"):
        config.timed.append((bit_clock(chan, spec["switch_bit"]) - 2, "MODE_CTRL", SWITCH_NOW | 1))
    elif name.startswith("switch_now_clean_"):
        config.timed.append((bit_clock(chan, SWITCH_NOW_BIT), "MODE_CTRL", 0x201))
    elif name == "switch_soft_reset":
        boundary = frame_after(chan, middle)
        arm = bit_clock(chan, boundary - SWITCH_LEAD) - NCO_LATENCY_CLOCKS
        config.timed += [(arm, "MODE_CTRL", 0x101), (arm + 40, "CTRL", 1), (arm + 104, "CTRL", 0)]
    elif name == "soft_reset":
        start = bit_clock(chan, int(bits * 0.4))
        config.timed += [(start, "CTRL", 1), (start + 64, "CTRL", 0)]
    elif name in damage.KINDS:
        chan = damage.generate(name, row, bits, seed, middle, **spec["channel"])
        spec["targets"] = damage.TARGETS[name]
    elif name == "syncs_missed":
        # Lock must be back within the lock target of the last broken sync
        chan = damage.break_syncs(row, bits, seed, SYNCS_MISSED_BIT, SYNCS_MISSED,
                                  **spec["channel"])
        spec["targets"]["lock_bits"] = chan.params["damage"]["bit"] + LOCK_TARGET_BITS
    elif name == "defect_sync":
        chan = damage.defect_at_sync(row, bits, seed, middle, DEFECT_BITS,
                                     offset=SYNC_DEFECT_OFFSET, **spec["channel"])
    elif name == "dropout_sync":
        chan = damage.defect_at_sync(row, bits, seed, middle, DEFECT_BITS,
                                     offset=-(DEFECT_BITS // 2), **spec["channel"])
    elif name == "false_match":
        chan = false_match(row, bits, seed, chan, config, spec)
    elif name.startswith("held_sync_hold_"):
        chan = held_sync(name, row, bits, seed, spec)
    elif name.startswith("space_lift_"):
        chan = space_lifts(name, row, bits, seed, rng, spec)
    elif name in FRAMING_FAULTS:
        chan = framing_fault(name, row, bits, seed, spec)
    elif name in ("asym_dc_step", "lqc_dc_step", "lqc_baseline20") or name.startswith("sweep_dc_"):
        codes = BASELINE_FAULT_CODES if name == "lqc_baseline20" else DC_STEP_CODES
        step_clock = bit_clock(chan, middle)
        raised = chan.adc[step_clock:].astype(np.int16) + codes
        chan.adc[step_clock:] = np.clip(raised, 0, 255).astype(np.uint8)
        spec["dc_step"] = {"bit": middle, "clock": step_clock, "codes": codes}
        if name == "lqc_baseline20":
            freeze = bit_clock(chan, middle - BASELINE_FREEZE_LEAD_BITS)
            config.timed.append((freeze, "ADAPT_CTRL", regs.ADAPT_BASELINE_FREEZE))
    if variant == "adapt_freeze":
        for fraction, value in FREEZE_STEPS:
            config.timed.append((bit_clock(chan, int(bits * fraction)), "ADAPT_CTRL", value))
        config.timed.sort(key=lambda item: item[0])
    elif name in ("switch_ratio", "switch_round_trip", "switch_late_arm"):
        chan = nco_switch(name, row, seed, bits, chan, config, spec)
    elif name in ("switch_reset_after", "switch_reset_before"):
        chan = switch_reset(name, row, seed, bits, chan, config, spec)

    ready = None
    if spec["ready"] == "stalls":
        clocks = chan.valid.size
        ready = np.ones(clocks, dtype=np.uint8)
        for first, length in ((clocks // 4, 400), (clocks // 2, 700)):
            ready[first : first + length] = 0
    spec["row"] = row
    return chan, config, ready, spec


def name_of(variant):
    return VARIANTS.get(variant, (variant, {}))[0]


def baseline_figures(model, chan, spec):
    """Baseline of the model run from ASYM_SETTLE_BITS after the DC step, or after the
    stream start, to the stream end: its range and its distance from the level it should
    hold. With a DC step that level is the baseline before the step plus the step."""
    last = int(np.flatnonzero(chan.valid)[-1])
    step = spec.get("dc_step")
    start_bit = (step["bit"] if step else 0) + ASYM_SETTLE_BITS
    clocks = np.arange(bit_clock(chan, start_bit), last)
    baseline = np.array([model.asym.baseline(int(clock)) for clock in clocks])
    result = {"from_bit": start_bit, "low": int(baseline.min()), "high": int(baseline.max())}
    if step:
        before = np.arange(bit_clock(chan, step["bit"] - ASYM_SETTLE_BITS), step["clock"])
        level = float(np.mean([model.asym.baseline(int(clock)) for clock in before]))
        level += UNITS_PER_CODE * step["codes"]
        result["level"] = level
        result["error"] = float(np.max(np.abs(baseline - level)))
    else:
        result["error"] = float(baseline.max() - baseline.min()) / 2.0
    result["limit"] = ASYM_SETTLE_UNITS
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--scenario", required=True)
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
    elif (out / "ready.txt").exists():
        (out / "ready.txt").unlink()
    info = {
        "scenario": args.scenario,
        "seed": args.seed,
        "bits": args.bits,
        "sampled_bits": chan.sampled_bits,
        "channel": chan.params,
        **{key: spec[key] for key in ("row", "targets") if key in spec},
        "switch_bit": spec.get("switch_bit"),
        **{key: spec[key] for key in ("switches", "corner_targets", "reset_window", "false_match",
                                      "dc_step", "silent_burst", "fault_frame", "held_sync")
           if key in spec},
    }
    (out / "case.json").write_text(json.dumps(info, indent=1, default=str) + "\n")

    if not args.no_expect:
        model, words = top.run_case(out)
        print(f"{out}: {chan.valid.size} clocks, {len(words)} beats")
        if name_of(args.scenario).startswith("asym_"):
            info["baseline"] = baseline_figures(model, chan, spec)
            (out / "case.json").write_text(json.dumps(info, indent=1, default=str) + "\n")
        if name_of(args.scenario) == "false_match":
            # The case only counts if the framer did take the copy
            import measure
            truth = channel.read_truth(out / "truth.txt")
            # Erasures are ignored here, so that the alignment sees the erased frames too
            plain = [replace(word, user=replace(word.user, erase=0, frame_error=0)) for word in words]
            found = measure.measure(truth, plain, chan.sampled_bits)["misframed"]
            info["false_match"]["misframed"] = found
            (out / "case.json").write_text(json.dumps(info, indent=1, default=str) + "\n")
            if not found:
                raise SystemExit(f"{out}: the framer never framed on the copy of the sync")
        if "corner_targets" in spec:
            info["corners"] = corners_of(model, spec)
            (out / "case.json").write_text(json.dumps(info, indent=1, default=str) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
