"""Mode-entry field map, mirrored from sw_pkg.sv."""

MODE_WORDS = 64
FIR_TAPS = 15
EQ_TAPS = 11

MW_FE_CTRL = 0
MW_FIR_COEF = 1
MW_NCO_PERIOD = 16
MW_SYNC_RUNS = 17
MW_DETECT_CTRL = 18
MW_PR_LEVELS = 19
MW_TL_GAIN = 20
MW_TL_FD1 = 21
MW_TL_FD2 = 22
MW_TL_LOCK = 23
MW_TL_HOLD = 24
MW_TL_LOSS = 25
MW_TL_ACQ = 26
MW_SYNC_PATTERN = 28
MW_SYNC_MASK = 29
MW_FRAMER_CTRL = 30
MW_FRAME_LEN = 31
MW_ASYM_CTRL = 32
MW_LIMIT_EQ = 33
MW_EQ_CTRL = 34
MW_EQ_TAP = 35
MW_VIT_CTRL = 46
MW_DEF_ENV = 48
MW_DEF_LEVEL = 49
MW_DEF_GUARD = 50
MW_ASYM_ACQ = 51
MW_LQC_CTRL = 52
MW_LQC_LIMIT = 53

# (group, field, word, lsb, width, signed)
FIELDS = [
    ("fe", "gain", MW_FE_CTRL, 0, 8, False),
    ("fe", "offset", MW_FE_CTRL, 8, 8, True),
    ("fe", "decim", MW_FE_CTRL, 16, 2, False),
    ("nco", "period", MW_NCO_PERIOD, 0, 24, False),
    ("detect", "target", MW_DETECT_CTRL, 0, 1, False),
    ("detect", "rll", MW_DETECT_CTRL, 1, 1, False),
    ("detect", "rll_enable", MW_DETECT_CTRL, 2, 1, False),
    ("detect", "detector", MW_DETECT_CTRL, 3, 1, False),
    ("detect", "limit_eq_bypass", MW_DETECT_CTRL, 4, 1, False),
    ("detect", "level_a", MW_PR_LEVELS, 0, 9, False),
    ("detect", "level_b", MW_PR_LEVELS, 16, 9, False),
    ("tl", "kp_acq", MW_TL_GAIN, 0, 5, False),
    ("tl", "ki_acq", MW_TL_GAIN, 8, 5, False),
    ("tl", "kp_track", MW_TL_GAIN, 16, 5, False),
    ("tl", "ki_track", MW_TL_GAIN, 24, 5, False),
    ("tl", "run_min", MW_TL_FD1, 0, 5, False),
    ("tl", "run_max", MW_TL_FD1, 8, 5, False),
    ("tl", "fd1_shift", MW_TL_FD1, 16, 5, False),
    ("tl", "fd1_window", MW_TL_FD1, 24, 8, False),
    ("tl", "fd2_range", MW_TL_FD2, 0, 12, False),
    ("tl", "fd2_shift", MW_TL_FD2, 24, 5, False),
    ("tl", "frame_recip", MW_TL_HOLD, 16, 16, False),
    ("tl", "freq_lock_words", MW_TL_LOCK, 0, 8, False),
    ("tl", "phase_lock_level", MW_TL_LOCK, 8, 8, False),
    ("tl", "phase_lock_words", MW_TL_LOCK, 16, 8, False),
    ("tl", "hold_limit", MW_TL_HOLD, 0, 16, False),
    ("tl", "loss_viol_limit", MW_TL_LOSS, 0, 8, False),
    ("tl", "loss_window", MW_TL_LOSS, 8, 8, False),
    ("tl", "loss_phase_level", MW_TL_LOSS, 16, 8, False),
    ("tl", "acq_timeout", MW_TL_ACQ, 0, 16, False),
    ("framer", "pattern", MW_SYNC_PATTERN, 0, 32, False),
    ("framer", "mask", MW_SYNC_MASK, 0, 32, False),
    ("framer", "sync_len", MW_FRAMER_CTRL, 0, 6, False),
    ("framer", "tolerance", MW_FRAMER_CTRL, 8, 4, False),
    ("framer", "window", MW_FRAMER_CTRL, 16, 8, False),
    ("framer", "miss_limit", MW_FRAMER_CTRL, 24, 4, False),
    ("framer", "frame_len", MW_FRAME_LEN, 0, 16, False),
    ("framer", "acq_run_a", MW_SYNC_RUNS, 0, 5, False),
    ("framer", "acq_run_b", MW_SYNC_RUNS, 8, 5, False),
    ("framer", "acq_run_tol", MW_SYNC_RUNS, 16, 2, False),
    ("framer", "acq_run_offset", MW_SYNC_RUNS, 24, 6, False),
    ("asym", "baseline_shift", MW_ASYM_CTRL, 0, 5, False),
    ("asym", "cross_shift", MW_ASYM_CTRL, 8, 5, False),
    ("asym", "limit_level", MW_ASYM_CTRL, 16, 10, False),
    ("asym", "boost", MW_LIMIT_EQ, 0, 10, True),
    ("asym", "acq_shift", MW_ASYM_ACQ, 0, 5, False),
    ("asym", "acq_words", MW_ASYM_ACQ, 8, 8, False),
    ("eq", "mu_shift", MW_EQ_CTRL, 0, 5, False),
    ("eq", "leak_shift", MW_EQ_CTRL, 8, 5, False),
    ("vit", "threshold", MW_VIT_CTRL, 0, 8, False),
    ("defect", "attack_shift", MW_DEF_ENV, 0, 5, False),
    ("defect", "decay_shift", MW_DEF_ENV, 8, 5, False),
    ("defect", "dropout_level", MW_DEF_LEVEL, 0, 10, False),
    ("defect", "bright_level", MW_DEF_LEVEL, 16, 10, True),
    ("defect", "pre_guard", MW_DEF_GUARD, 0, 8, False),
    ("defect", "post_guard", MW_DEF_GUARD, 8, 12, False),
    ("lqc", "window_shift", MW_LQC_CTRL, 0, 3, False),
    ("lqc", "settle_windows", MW_LQC_CTRL, 8, 4, False),
    ("lqc", "viol_limit", MW_LQC_CTRL, 16, 8, False),
    ("lqc", "mean_limit", MW_LQC_LIMIT, 0, 8, False),
    ("lqc", "msq_limit", MW_LQC_LIMIT, 8, 8, False),
    ("lqc", "phase_limit", MW_LQC_LIMIT, 16, 8, False),
]

# (group, field, first word, count, width, signed)
ARRAYS = [
    ("fe", "coef", MW_FIR_COEF, FIR_TAPS, 10, True),
    ("eq", "tap_init", MW_EQ_TAP, EQ_TAPS, 10, True),
]

GROUPS = ("fe", "nco", "detect", "tl", "framer", "asym", "eq", "vit", "defect", "lqc")


def word_mask(word):
    mask = 0
    for _, _, w, lsb, width, _ in FIELDS:
        if w == word:
            mask |= ((1 << width) - 1) << lsb
    for _, _, first, count, width, _ in ARRAYS:
        if first <= word < first + count:
            mask |= (1 << width) - 1
    return mask


def sign(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value
