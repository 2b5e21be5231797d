"""Supported rows, their sync patterns and their mode-table values."""

from dataclasses import dataclass

from . import regs

ADC_RATE = 320e6
PERIOD_FRACTION = 19
DECIM_CODE = {1: 0, 2: 1, 4: 2, 8: 3}


@dataclass(frozen=True)
class Format:
    row: str
    rate: float  # channel bits per second
    decim: int
    r: float  # nominal step as listed in the rate table
    d: int
    k: int
    frame_len: int
    sync: str  # transitions in time order, first bit first
    tolerance: int
    target: str  # "aba" or "abba"
    cutoff: float  # optical cutoff 2NA/lambda in cycles per channel bit
    afe_boost: float  # analog equalizer ahead of the ADC, see channel.afe_equalizer

    @property
    def run_min(self):
        return self.d + 1

    @property
    def run_max(self):
        return self.k + 1

    @property
    def step(self):
        return self.r

    @property
    def bits_per_adc_sample(self):
        return self.r / self.decim

    @property
    def period(self):
        """Nominal period T_nom in input samples per bit."""
        return 1.0 / self.r

    @property
    def period_word(self):
        return round(self.period * (1 << PERIOD_FRACTION))

    @property
    def sync_runs(self):
        edges = [i for i, bit in enumerate(self.sync) if bit == "1"]
        return [b - a for a, b in zip(edges, edges[1:])]

    @property
    def sync_span(self):
        """Bits from the first sync edge to the edge that starts the data."""
        return sum(self.sync_runs)


# Disc-like syncs as transitions. The CD sync is two 11T runs, DVD has a 14T run after
# two short ones, BD and the archive format have two 9T runs.
CD_SYNC = "100000000001000000000010"
DVD_SYNC = "10001000010000000000000100010001"
BD_SYNC = "10010000000010000000010010001001"

# Optical cutoff 2NA/lambda over the channel bit length (CD 0.277 um at 780 nm and 0.45,
# DVD 0.133 um at 650 nm and 0.6, BD 0.0745 um at 405 nm and 0.85). The archive format
# is taken 12 % denser than BD.
CD_CUTOFF = 0.320
DVD_CUTOFF = 0.246
BD_CUTOFF = 0.313
ARC_CUTOFF = 0.275

# The BD sync takes a tolerance of 1 because legal d = 1 data can lie within two
# transitions of it, and the framer would start framing on that data. The CD and DVD syncs
# take a tolerance of 0 because legal d = 2 data can lie one transition from them (runs of
# 8, 3 and 11 bits for CD, and of 4, 5, 9, 5, 4 and 4 bits for DVD), and a lone match on
# such data starts a frame with no flag.
FORMATS = {
    f.row: f
    for f in [
        Format("CD1", 4.3218e6, 8, 0.10804, 2, 10, 588, CD_SYNC, 0, "abba", CD_CUTOFF, 0.5),
        Format("CD8", 34.574e6, 8, 0.86436, 2, 10, 588, CD_SYNC, 0, "abba", CD_CUTOFF, 0.5),
        Format("CD24", 103.72e6, 2, 0.64827, 2, 10, 588, CD_SYNC, 0, "abba", CD_CUTOFF, 0.5),
        Format("DVD1", 26.16e6, 8, 0.65400, 2, 10, 1488, DVD_SYNC, 0, "abba", DVD_CUTOFF, 1.0),
        Format("DVD4", 104.64e6, 2, 0.65400, 2, 10, 1488, DVD_SYNC, 0, "abba", DVD_CUTOFF, 1.0),
        Format("DVD8", 209.28e6, 1, 0.65400, 2, 10, 1488, DVD_SYNC, 0, "abba", DVD_CUTOFF, 1.0),
        Format("BD1", 66.0e6, 4, 0.82500, 1, 7, 1932, BD_SYNC, 1, "aba", BD_CUTOFF, 1.0),
        Format("BD2", 132.0e6, 2, 0.82500, 1, 7, 1932, BD_SYNC, 1, "aba", BD_CUTOFF, 1.0),
        Format("BD4", 264.0e6, 1, 0.82500, 1, 7, 1932, BD_SYNC, 1, "aba", BD_CUTOFF, 1.0),
        Format("ARC", 300.0e6, 1, 0.93750, 1, 7, 1932, BD_SYNC, 1, "aba", ARC_CUTOFF, 1.5),
    ]
}

# CD 2x is no row of the rate table. A switch test takes it to DVD 1x at D = 8, a period
# ratio of about 3.
EXTRA_FORMATS = {
    "CD2": Format("CD2", 8.6436e6, 8, 0.21609, 2, 10, 588, CD_SYNC, 0, "abba", CD_CUTOFF, 0.5),
}

FD2_RANGE = {588: 24, 1488: 60, 1932: 78}

# No-progress timer in bits: three frames at a 2 % offset, so one missed sync is tolerated
ACQ_TIMEOUT = {588: 4096, 1488: 4608, 1932: 6144}

# Hold limit in bits, the timing-loop page's recommended setting per format
HOLD_LIMIT = {588: 640, 1488: 672, 1932: 640}

# Acquisition run pair (a, b, tolerance, offset) of the framer's run detector. Only DVD
# uses it: its 14T run and the 4T run after it, which ends 27 bits into the sync.
ACQ_RUNS = {1488: (14, 4, 1, 23)}

# Rows whose lock and slip targets CI measures
CI_ROWS = ("CD8", "DVD8", "BD1", "ARC")

# Both FIRs delay the stream by one sample, so that a frame-boundary switch between a row
# with the low-pass and one without keeps bit B on its cell
IDENTITY_FIR = [0, 256] + [0] * 13
LOWPASS_FIR = [64, 128, 64] + [0] * 12
LOWPASS_BELOW = 0.15

# PR levels in sample LSBs (level_a, level_b) for a peak of about 400
PR_LEVELS = {"aba": (100, 200), "abba": (60, 150)}

# Baseline restart after a re-init of the lock-quality check. No unit page recommends
# values yet, so these are a fast loop for 256 bits.
BASELINE_ACQ_SHIFT = 4
BASELINE_ACQ_WORDS = 64

# Dropout level and release in sample units. Clean data at 26 dB dips to 176 on the
# archive row and 178 on CD and DVD, so the levels sit below that. The release stays high
# so that a noise peak inside a dropout rarely ends the flag.
DROPOUT_LEVEL = {"ARC": 144}
DROPOUT_LEVEL_OTHER = 168
DROPOUT_RELEASE = {"ARC": 272}
DROPOUT_RELEASE_OTHER = 288

# Lock-quality check, windows of 32 words, as calibrated on the selected detector's residuals
LQC_VALUES = {"window_shift": 5, "settle_windows": 2, "viol_limit": 8, "mean_limit": 12,
              "msq_limit": 200, "phase_limit": 48}


def sync_word(fmt):
    """Sync pattern and care mask as register values, first bit in bit 0."""
    pattern = sum(1 << i for i, bit in enumerate(fmt.sync) if bit == "1")
    mask = (1 << len(fmt.sync)) - 1
    return pattern, mask


def timing_values(fmt):
    """Timing-loop fields of one row, from the recommended settings of the timing-loop page."""
    archive = fmt.row == "ARC"
    values = {
        "kp_acq": 12,
        "ki_acq": 4 if archive else 5,
        "kp_track": 11,
        "ki_track": 3,
        "run_min": fmt.run_min,
        "run_max": max(fmt.run_max, max(fmt.sync_runs)),
        "fd1_shift": 15 if archive else 16,
        "fd1_window": 4,
        "fd2_range": FD2_RANGE[fmt.frame_len],
        "fd2_shift": 0,
        "frame_recip": round((1 << 25) / fmt.frame_len),
        "freq_lock_words": 48 if fmt.d == 2 else 40,
        "phase_lock_level": 20 if archive else 28,
        "phase_lock_words": 64,
        "hold_limit": HOLD_LIMIT[fmt.frame_len],
        "loss_viol_limit": 12 if fmt.d == 2 else 16,
        "loss_window": 64,
        "loss_phase_level": 28 if archive else 40,
        "acq_timeout": ACQ_TIMEOUT[fmt.frame_len],
    }
    return values


def find(row):
    return FORMATS[row] if row in FORMATS else EXTRA_FORMATS[row]


def values(row, **overrides):
    """Field values of a row's mode entry as {group: {field: value}}."""
    fmt = find(row)
    pattern, mask = sync_word(fmt)
    level_a, level_b = PR_LEVELS[fmt.target]
    fir = LOWPASS_FIR if fmt.r < LOWPASS_BELOW else IDENTITY_FIR
    result = {
        "fe": {"gain": 64, "offset": 0, "decim": DECIM_CODE[fmt.decim], "coef": fir},
        "nco": {"period": fmt.period_word},
        "detect": {
            "target": 1 if fmt.target == "abba" else 0,
            "rll": 1 if fmt.d == 2 else 0,
            "rll_enable": 1,
            "detector": 0,
            "limit_eq_bypass": 1,
            "level_a": level_a,
            "level_b": level_b,
        },
        "tl": timing_values(fmt),
        "framer": {
            "pattern": pattern,
            "mask": mask,
            "sync_len": len(fmt.sync),
            "tolerance": fmt.tolerance,
            "window": 4,
            "miss_limit": 3,
            "frame_len": fmt.frame_len,
            **dict(zip(("acq_run_a", "acq_run_b", "acq_run_tol", "acq_run_offset"),
                       ACQ_RUNS.get(fmt.frame_len, (0, 0, 0, 0)))),
        },
        "asym": {"baseline_shift": 8, "cross_shift": 7, "limit_level": 200, "boost": 0,
                 "acq_shift": BASELINE_ACQ_SHIFT, "acq_words": BASELINE_ACQ_WORDS},
        "eq": {"mu_shift": 10, "leak_shift": 16, "tap_init": [0] * 5 + [256] + [0] * 5},
        "vit": {"threshold": 32},
        "defect": {
            "attack_shift": 1,
            "decay_shift": 2,
            "dropout_level": DROPOUT_LEVEL.get(fmt.row, DROPOUT_LEVEL_OTHER),
            "bright_level": 128,
            "pre_guard": 60,
            "post_guard": 64,
            "dropout_hyst": DROPOUT_RELEASE.get(fmt.row, DROPOUT_RELEASE_OTHER)
            - DROPOUT_LEVEL.get(fmt.row, DROPOUT_LEVEL_OTHER),
            "bright_hyst": 64,
        },
        "lqc": dict(LQC_VALUES),
    }
    for key, value in overrides.items():
        group, name = key.split("__", 1)
        result[group][name] = value
    return result


def mode_words(row, **overrides):
    return regs.encode(values(row, **overrides))


def mode_cfg(row, **overrides):
    return regs.decode(mode_words(row, **overrides))
