"""Mode-entry decode and encode, and the config.txt reader."""

from dataclasses import dataclass, field
from types import SimpleNamespace

from . import fields as F
from . import qmon


class ModeCfg(SimpleNamespace):
    """Decoded mode entry with the sub-records of mode_cfg_t."""

    def copy(self):
        return ModeCfg(**{g: SimpleNamespace(**vars(getattr(self, g))) for g in F.GROUPS})


def decode(words):
    words = list(words) + [0] * (F.MODE_WORDS - len(words))
    groups = {g: {} for g in F.GROUPS}
    for group, name, word, lsb, width, signed in F.FIELDS:
        value = (words[word] >> lsb) & ((1 << width) - 1)
        groups[group][name] = F.sign(value, width) if signed else value
    for group, name, first, count, width, signed in F.ARRAYS:
        values = []
        for tap in range(count):
            value = words[first + tap] & ((1 << width) - 1)
            values.append(F.sign(value, width) if signed else value)
        groups[group][name] = values
    return ModeCfg(**{g: SimpleNamespace(**v) for g, v in groups.items()})


def encode(values):
    """Pack a {group: {field: value}} mapping into 64 mode words."""
    words = [0] * F.MODE_WORDS
    for group, name, word, lsb, width, _ in F.FIELDS:
        value = values.get(group, {}).get(name, 0)
        words[word] |= (int(value) & ((1 << width) - 1)) << lsb
    for group, name, first, count, width, _ in F.ARRAYS:
        taps = values.get(group, {}).get(name, [0] * count)
        for tap, value in enumerate(taps):
            words[first + tap] |= int(value) & ((1 << width) - 1)
    return words


@dataclass
class Config:
    """The register programming of one test case (config.txt)."""

    tables: list = field(default_factory=lambda: [[0] * F.MODE_WORDS for _ in range(4)])
    regs: list = field(default_factory=list)
    timed: list = field(default_factory=list)
    reads: list = field(default_factory=list)  # (clock, name, value, mask), checked by the testbench
    setup: list = field(default_factory=list)  # MODE and REG lines in file order

    @classmethod
    def parse(cls, lines):
        config = cls()
        for number, line in enumerate(lines, 1):
            parts = line.split("#", 1)[0].split()
            if not parts:
                continue
            if parts[0] == "MODE" and len(parts) == 4:
                mode, offset, value = int(parts[1]), int(parts[2]), int(parts[3], 16)
                config.tables[mode][offset] = value & F.word_mask(offset)
                config.setup.append(("MODE", mode, offset, value))
            elif parts[0] == "REG" and len(parts) == 3:
                config.regs.append((parts[1], int(parts[2], 16)))
                config.setup.append(("REG", parts[1], int(parts[2], 16)))
            elif parts[0] == "TIMED" and len(parts) == 5 and parts[2] == "REG":
                config.timed.append((int(parts[1]), parts[3], int(parts[4], 16)))
            elif parts[0] == "TIMED" and len(parts) == 6 and parts[2] == "READ":
                config.reads.append((int(parts[1]), parts[3], int(parts[4], 16),
                                     int(parts[5], 16)))
            else:
                raise ValueError(f"config line {number} not understood: {line.strip()}")
        return config

    def lines(self):
        out = []
        for mode, words in enumerate(self.tables):
            for offset, value in enumerate(words):
                if F.word_mask(offset):
                    out.append(f"MODE {mode} {offset} {value:x}")
        out += [f"REG {name} {value:x}" for name, value in self.regs]
        timed = [(clock, f"TIMED {clock} REG {name} {value:x}") for clock, name, value in self.timed]
        timed += [(clock, f"TIMED {clock} READ {name} {value:x} {mask:x}")
                  for clock, name, value, mask in self.reads]
        out += [line for _, line in sorted(timed, key=lambda item: item[0])]
        return out


# Register map of the APB slave
ID_VALUE = 0x5357_5052
VERSION_VALUE = 0x0001_0000
MODE_BASE = 0x0100
MODE_STRIDE = 0x0100
MODES = 4
IRQ_MASK = 0x3FFFF
VIT_LEVELS = 10

ADAPT_TAP_FREEZE = 1 << 0
ADAPT_LEVEL_FREEZE = 1 << 1
ADAPT_BASELINE_FREEZE = 1 << 2
ADAPT_MASK = 0x7

IRQ_BITS = {
    "fifo_overflow": 0,
    "switch_done": 1,
    "switch_aborted": 2,
    "lock_acquired": 3,
    "lock_lost": 4,
    "hold_expired": 5,
    "sync_inserted": 6,
    "frame_lost": 7,
    "slip": 8,
    "defect_start": 9,
    "defect_end": 10,
    "nco_clamp": 11,
    "adc_clip": 12,
    "capture_done": 13,
    "quality_fail": 14,
    "cfg_refused": 15,
    "quality_restart": 16,
    "acq_restart": 17,
}

# Counter name, event, width in bits
COUNTERS = [
    ("CNT_ADC_CLIP", "adc_clip", 48),
    ("CNT_RLL_CORR", "rll_corrections", 48),
    ("CNT_FIFO_OVERFLOW", "fifo_overflow", 32),
    ("CNT_SYNC_FOUND", "sync_found", 32),
    ("CNT_SYNC_INSERTED", "sync_inserted", 32),
    ("CNT_SLIP", "slip", 32),
    ("CNT_FRAME_LOST", "frame_lost", 32),
    ("CNT_LOCK_LOST", "lock_lost", 32),
    ("CNT_DEFECT", "defect_start", 32),
    ("CNT_VIT_DIS", "vit_disagree", 48),
    ("CNT_QUALITY_FAIL", "quality_fail", 32),
    ("CNT_QUALITY_REINIT", "quality_reinit", 32),
    ("CNT_QUALITY_RESTART", "quality_restart", 32),
    ("CNT_ACQ_RESTART", "acq_restart", 32),
]
WIDE_COUNTERS = ("CNT_ADC_CLIP", "CNT_RLL_CORR", "CNT_VIT_DIS")

GLOBALS = {
    "ID": 0x000,
    "VERSION": 0x004,
    "CTRL": 0x008,
    "MODE_CTRL": 0x00C,
    "MODE_STATUS": 0x010,
    "STATUS": 0x014,
    "NCO_PERIOD": 0x018,
    "FREQ": 0x01C,
    "IRQ_STATUS": 0x020,
    "IRQ_ENABLE": 0x024,
    "CNT_CTRL": 0x030,
    "CNT_ADC_CLIP_LO": 0x040,
    "CNT_ADC_CLIP_HI": 0x044,
    "CNT_RLL_CORR_LO": 0x048,
    "CNT_RLL_CORR_HI": 0x04C,
    "CNT_FIFO_OVERFLOW": 0x050,
    "CNT_SYNC_FOUND": 0x054,
    "CNT_SYNC_INSERTED": 0x058,
    "CNT_SLIP": 0x05C,
    "CNT_FRAME_LOST": 0x060,
    "CNT_LOCK_LOST": 0x064,
    "ADAPT_CTRL": 0x028,
    "CNT_DEFECT": 0x068,
    "CNT_VIT_DIS_LO": 0x070,
    "CNT_VIT_DIS_HI": 0x074,
    "CNT_QUALITY_FAIL": 0x078,
    "CNT_QUALITY_REINIT": 0x07C,
    "DEFECT_LAST": 0x080,
    "BASELINE": 0x084,
    "CNT_QUALITY_RESTART": 0x088,
    "CNT_ACQ_RESTART": 0x08C,
    **{f"EQ_TAP{k}": 0x0A0 + 4 * k for k in range(F.EQ_TAPS)},
    **{f"VIT_LEVEL{k}": 0x0D0 + 4 * k for k in range(VIT_LEVELS)},
}
MONITOR = {"QM_CTRL": qmon.QM_CTRL, "QM_JITTER": qmon.QM_JITTER, "QM_MARGIN": qmon.QM_MARGIN,
           "QM_STATUS": qmon.QM_STATUS, "CAP_CTRL": qmon.CAP_CTRL, "CAP_STATUS": qmon.CAP_STATUS}
WRITABLE = {"CTRL", "MODE_CTRL", "IRQ_STATUS", "IRQ_ENABLE", "CNT_CTRL", "ADAPT_CTRL"}
NAMES = {addr: name for name, addr in GLOBALS.items()}

# A monitor-range access holds PREADY low for two clocks. The monitor sees its setup in the
# first access clock and its access in the second, and the answer leaves in the third.
MONITOR_WAIT_STATES = 2
MONITOR_DELAY = 1

ARM_FRAME = 1 << 8
SWITCH_NOW = 1 << 9

# Safe settings. Every entry resets to these words and to 0 elsewhere.
RESET_WORDS = {F.MW_SYNC_MASK: 0xFFFF_FFFF, F.MW_FRAMER_CTRL: 0x0000_0020,
               F.MW_ASYM_CTRL: 0x0000_0600,
               F.MW_EQ_CTRL: 0x0000_0008, F.MW_DEF_LEVEL: 0x0032_0090,
               F.MW_DEF_GUARD: 0x0000_4038, F.MW_DEF_HYST: 0x0040_0060,
               F.MW_LQC_CTRL: 0x0000_0103, F.MW_LQC_LIMIT: 0x0001_0101,
               F.MW_TL_ACQ: 0x0000_1000}

EQ_MU_SHIFT_MIN = 8
DEF_DECAY_SHIFT_MAX = 2
DEF_DROPOUT_LEVEL_MIN = 144
DEF_BRIGHT_LEVEL_MIN = 50
DEF_BRIGHT_LEVEL_MAX = 225
DEF_PRE_GUARD_MIN = 56
DEF_POST_GUARD_MIN = 64
DEF_DROPOUT_HYST_MIN = 96
DEF_BRIGHT_HYST_MIN = 64
LQC_WINDOW_SHIFT_MIN = 3
LQC_WINDOW_SHIFT_MAX = 5
LQC_SETTLE_MIN = 1
LQC_MEAN_LIMIT_MAX = 12
LQC_MSQ_LIMIT_MAX = 255
LQC_PHASE_LIMIT_MAX = 64
ASYM_BASELINE_SHIFT_MIN = 8
ASYM_CROSS_SHIFT_MIN = 6
ASYM_CROSS_SHIFT_MAX = 8
ACQ_TIMEOUT_MIN = 4096
TL_KP_TRACK_MAX = 14
TL_LOSS_VIOL_LIMIT_MAX = 16
TL_LOSS_WINDOW_MAX = 64
TL_LOSS_PHASE_LEVEL_MAX = 40
VIT_PEAK_MIN = 128
VIT_PEAK_MAX = 511

# Fields clamped at write: word, lsb, width, signed, lowest, highest
CLAMPS = [
    (F.MW_EQ_CTRL, 0, 5, False, EQ_MU_SHIFT_MIN, 31),
    (F.MW_DEF_ENV, 8, 5, False, 0, DEF_DECAY_SHIFT_MAX),
    (F.MW_DEF_LEVEL, 0, 10, False, DEF_DROPOUT_LEVEL_MIN, 1023),
    (F.MW_DEF_LEVEL, 16, 10, True, DEF_BRIGHT_LEVEL_MIN, DEF_BRIGHT_LEVEL_MAX),
    (F.MW_DEF_GUARD, 0, 8, False, DEF_PRE_GUARD_MIN, 255),
    (F.MW_DEF_GUARD, 8, 12, False, DEF_POST_GUARD_MIN, 0xFFF),
    (F.MW_TL_GAIN, 16, 5, False, 0, TL_KP_TRACK_MAX),
    (F.MW_TL_LOSS, 0, 8, False, 0, TL_LOSS_VIOL_LIMIT_MAX),
    (F.MW_TL_LOSS, 8, 8, False, 0, TL_LOSS_WINDOW_MAX),
    (F.MW_TL_LOSS, 16, 8, False, 0, TL_LOSS_PHASE_LEVEL_MAX),
    (F.MW_DEF_HYST, 0, 10, False, DEF_DROPOUT_HYST_MIN, 1023),
    (F.MW_DEF_HYST, 16, 10, False, DEF_BRIGHT_HYST_MIN, 1023),
    (F.MW_LQC_CTRL, 0, 3, False, LQC_WINDOW_SHIFT_MIN, LQC_WINDOW_SHIFT_MAX),
    (F.MW_LQC_CTRL, 8, 4, False, LQC_SETTLE_MIN, 15),
    (F.MW_LQC_LIMIT, 0, 8, False, 1, LQC_MEAN_LIMIT_MAX),
    (F.MW_LQC_LIMIT, 8, 8, False, 1, LQC_MSQ_LIMIT_MAX),
    (F.MW_LQC_LIMIT, 16, 8, False, 1, LQC_PHASE_LIMIT_MAX),
    (F.MW_ASYM_CTRL, 8, 5, False, ASYM_CROSS_SHIFT_MIN, ASYM_CROSS_SHIFT_MAX),
    (F.MW_TL_ACQ, 0, 16, False, ACQ_TIMEOUT_MIN, 0xFFFF),
]


def reset_entry():
    words = [0] * F.MODE_WORDS
    for word, value in RESET_WORDS.items():
        words[word] = value
    return words


def clamp(word, value):
    """A merged mode word as stored: every clamped field limited to its range."""
    for field_word, lsb, width, signed, lowest, highest in CLAMPS:
        if field_word != word:
            continue
        raw = (value >> lsb) & ((1 << width) - 1)
        number = F.sign(raw, width) if signed else raw
        number = min(max(number, lowest), highest)
        value = value & ~(((1 << width) - 1) << lsb) | (number & ((1 << width) - 1)) << lsb
    # A baseline shift of 0 turns the digital-sum term off and stays, 1 to 7 store the minimum
    if word == F.MW_ASYM_CTRL and 0 < value & 0x1F < ASYM_BASELINE_SHIFT_MIN:
        value = value & ~0x1F | ASYM_BASELINE_SHIFT_MIN
    return value


def entry_safe(words):
    """The joint rules on the stored words of one entry."""
    length = min(words[F.MW_FRAMER_CTRL] & 0x3F, 32)
    tolerance = (words[F.MW_FRAMER_CTRL] >> 8) & 0xF
    care = bin(words[F.MW_SYNC_MASK] & ((1 << length) - 1)).count("1")
    window_shift = words[F.MW_LQC_CTRL] & 7
    viol_limit = (words[F.MW_LQC_CTRL] >> 16) & 0xFF
    target = words[F.MW_DETECT_CTRL] & 1
    viterbi = words[F.MW_DETECT_CTRL] >> 3 & 1
    level_a = words[F.MW_PR_LEVELS] & 0x1FF
    level_b = words[F.MW_PR_LEVELS] >> 16 & 0x1FF
    peak = 2 * level_a + (2 if target else 1) * level_b
    levels = not viterbi or (level_b >= level_a and VIT_PEAK_MIN <= peak <= VIT_PEAK_MAX)
    return care >= 8 * (tolerance + 1) and viol_limit <= 1 << window_shift and levels


@dataclass
class Access:
    """One APB access phase: the values on the bus at the clock edge that ends it."""

    write: bool
    addr: int
    data: int = 0
    strb: int = 0xF


@dataclass
class ModeCtrl:
    """mode_ctrl_t as seen by the datapath during one clock."""

    load_active: bool = False
    switch_now: bool = False
    frame_switch_armed: bool = False
    pending_mode: int = 0
    dp_reset: bool = False


def byte_mask(strb):
    return sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)


def mode_location(addr):
    """(mode, word) of a mapped mode word, or None."""
    if addr < MODE_BASE or addr >= MODE_BASE + MODES * MODE_STRIDE:
        return None
    mode, offset = divmod(addr - MODE_BASE, MODE_STRIDE)
    word = offset // 4
    return (mode, word) if F.word_mask(word) else None


class RegisterFile:
    """sw_regs stepped once per clock, from the first clock after the internal reset."""

    def __init__(self):
        self.tables = [reset_entry() for _ in range(MODES)]
        self.dp_reset = False
        self.next_mode = 0
        self.active_mode = 0
        self.armed = False
        self.in_flight = False
        self.irq_status = 0
        self.irq_enable = 0
        self.irq = False
        self.counters = {name: 0 for name, _, _ in COUNTERS}
        self.snapshots = {name: 0 for name in WIDE_COUNTERS}
        self.status = {"lock_state": 0, "frame_locked": 0, "nco_clamped": 0,
                       "switch_in_flight": 0, "defect_active": 0, "quality_ok": 0,
                       "frame_confirmed": 0, "nco_period": 0x08_1F31,
                       "freq": 0, "defect_first": 0, "defect_last": 0, "baseline": 0,
                       "eq_taps": [0] * F.EQ_TAPS, "vit_levels": [0] * VIT_LEVELS}
        self.adapt_ctrl = 0
        # Set by the datapath model before an access: the NCO's front-end switch pulse of
        # the armed switch has reached the registers
        self.front_end_passed = False
        self.load_active = True
        self.switch_now = False
        self.active_pending = None
        # Accesses to the monitor ranges go to this callable, which returns (prdata, error)
        self.forward = None

    # Outputs during the current clock
    def mode_ctrl(self):
        return ModeCtrl(self.load_active, self.switch_now, self.armed, self.next_mode,
                        self.dp_reset)

    def cfg_active(self):
        return decode(self.tables[self.active_mode])

    def cfg_pending(self):
        return decode(self.tables[self.next_mode])

    def read_value(self, name):
        if name == "ID":
            return ID_VALUE
        if name == "VERSION":
            return VERSION_VALUE
        if name == "CTRL":
            return int(self.dp_reset)
        if name == "MODE_CTRL":
            return self.next_mode
        if name == "MODE_STATUS":
            return self.active_mode | self.armed << 8 | self.in_flight << 9
        if name == "STATUS":
            s = self.status
            return (s["lock_state"] & 7 | s["frame_locked"] << 4 | s["nco_clamped"] << 5
                    | s["defect_active"] << 6 | s["quality_ok"] << 7 | s["frame_confirmed"] << 8)
        if name == "NCO_PERIOD":
            return self.status["nco_period"] & 0xFF_FFFF
        if name == "FREQ":
            return F.sign(self.status["freq"], 21) & 0xFFFF_FFFF
        if name == "IRQ_STATUS":
            return self.irq_status
        if name == "IRQ_ENABLE":
            return self.irq_enable
        if name == "CNT_CTRL":
            return 0
        if name == "ADAPT_CTRL":
            return self.adapt_ctrl
        if name == "BASELINE":
            return self.status["baseline"] & 0xFFFF_FFFF
        if name == "DEFECT_LAST":
            first, last = self.status["defect_first"], self.status["defect_last"]
            return (first & 0xFFFF) | (last & 0xFFFF) << 16
        if name.startswith("EQ_TAP"):
            return self.status["eq_taps"][int(name[6:])] & 0xFFFF_FFFF
        if name.startswith("VIT_LEVEL"):
            return self.status["vit_levels"][int(name[9:])] & 0xFFFF_FFFF
        if name.endswith("_LO"):
            return self.counters[name[:-3]] & 0xFFFF_FFFF
        if name.endswith("_HI"):
            return self.snapshots[name[:-3]]
        return self.counters[name]

    def _error(self, access):
        """PSLVERR of an access phase, from the state before the edge."""
        return self._refusal(access) is not None

    def _refusal(self, access):
        """None for an accepted access, else "rule" or, for a write refused only by a
        joint safe-setting rule, "unsafe". The rules are read on the entry as stored before
        the edge, so a check sees every earlier write."""
        addr = access.addr & 0xFFFF
        if addr & 3:
            return "rule"
        location = mode_location(addr)
        if location is not None:
            refused = access.write and self.armed and location[0] == self.next_mode
            return "rule" if refused else None
        name = NAMES.get(addr)
        if name is None:
            return "rule"
        if not access.write:
            return None
        if name not in WRITABLE:
            return "rule"
        data = access.data & byte_mask(access.strb)
        if name == "CTRL":
            release = access.strb & 1 and not data & 1 and self.dp_reset
            unsafe = release and not entry_safe(self.tables[self.active_mode])
            return "unsafe" if unsafe else None
        if name != "MODE_CTRL":
            return None
        if self.armed:
            return "rule"
        arm = bool(access.strb & 2 and data & ARM_FRAME)
        now = bool(access.strb & 2 and data & SWITCH_NOW)
        target = data & 3 if access.strb & 1 else self.next_mode
        if arm and now:
            return "rule"
        if arm and self.dp_reset:
            return "rule"
        if arm:
            decim = (self.tables[target][F.MW_FE_CTRL] >> 16) & 3
            active = (self.tables[self.active_mode][F.MW_FE_CTRL] >> 16) & 3
            if decim != active:
                return "rule"
        if (arm or now) and not entry_safe(self.tables[target]):
            return "unsafe"
        return None

    def step(self, access=None, events=None, status=None):
        """One clock edge. Returns (prdata, pslverr) of the access phase, if any."""
        if access is not None and self.forward is not None and qmon.in_range(access.addr):
            response = self.forward(access)
            for _ in range(1 + MONITOR_WAIT_STATES):
                self.step(None, events, status)
                events = None
            return response
        events = events or {}
        irq_next = bool(self.irq_status & self.irq_enable)
        prdata, error = 0, False
        set_bits = 0
        clear_bits = 0
        clear_counters = False
        arm = False
        command = False
        clears_dp_reset = False
        write_dp_reset = None
        new_next = self.next_mode
        name = None

        # Access phase, decided on the state before the edge
        if access is not None:
            refusal = self._refusal(access)
            error = refusal is not None
            if refusal == "unsafe":
                set_bits |= 1 << IRQ_BITS["cfg_refused"]
            addr = access.addr & 0xFFFF
            name = NAMES.get(addr)
            if not access.write and not error:
                location = mode_location(addr)
                if location is not None:
                    prdata = self.tables[location[0]][location[1]]
                else:
                    prdata = self.read_value(name)
            elif access.write and not error:
                mask = byte_mask(access.strb)
                data = access.data & mask
                location = mode_location(addr)
                if location is not None:
                    mode, word = location
                    old = self.tables[mode][word]
                    self.tables[mode][word] = clamp(word, (old & ~mask | data) & F.word_mask(word))
                elif name == "CTRL" and access.strb & 1:
                    write_dp_reset = bool(data & 1)
                elif name == "MODE_CTRL":
                    if access.strb & 1:
                        new_next = data & 3
                    arm = bool(access.strb & 2 and data & ARM_FRAME)
                    command = bool(access.strb & 2 and data & SWITCH_NOW)
                elif name == "IRQ_STATUS":
                    clear_bits = data & IRQ_MASK
                elif name == "IRQ_ENABLE":
                    self.irq_enable = (self.irq_enable & ~mask | data) & IRQ_MASK
                elif name == "CNT_CTRL" and access.strb & 1:
                    clear_counters = bool(data & 1)
                elif name == "ADAPT_CTRL" and access.strb & 1:
                    self.adapt_ctrl = data & ADAPT_MASK

        # Switch state, in the order of the specification. A soft reset completes an armed
        # switch once the front end has passed bit B, and cancels it before that.
        was_armed = self.armed
        if write_dp_reset and self.armed and self.front_end_passed:
            self.armed = False
            self.active_mode = self.next_mode
            set_bits |= 1 << IRQ_BITS["switch_done"]
        elif write_dp_reset and self.armed:
            self.armed = False
            set_bits |= 1 << IRQ_BITS["switch_aborted"]
        elif events.get("switch_done") and self.armed:
            self.armed = False
            self.active_mode = self.next_mode
            set_bits |= 1 << IRQ_BITS["switch_done"]
        elif arm:
            self.armed = True

        # IN_FLIGHT holds from the framer's request until ARMED falls
        if not (was_armed and self.armed):
            self.in_flight = False
        elif self.status["switch_in_flight"]:
            self.in_flight = True

        # Command switch: the load pulse is in the next clock, ACTIVE_MODE follows at its end
        if self.active_pending is not None:
            self.active_mode = self.active_pending
            self.active_pending = None
        switch_pulse = False
        if command:
            self.active_pending = new_next
            switch_pulse = not self.dp_reset if write_dp_reset is None else not write_dp_reset
        self.next_mode = new_next

        if write_dp_reset is not None:
            clears_dp_reset = self.dp_reset and not write_dp_reset
            self.dp_reset = write_dp_reset
        self.load_active = clears_dp_reset
        self.switch_now = switch_pulse

        # Interrupt sources
        for source, bit in IRQ_BITS.items():
            if source in ("switch_done", "switch_aborted", "cfg_refused"):
                continue
            if events.get(source):
                set_bits |= 1 << bit
        self.irq = irq_next
        self.irq_status = (self.irq_status & ~clear_bits | set_bits) & IRQ_MASK

        # Counters and snapshots
        if name in tuple(f"{counter}_LO" for counter in WIDE_COUNTERS) and access is not None \
                and not access.write and not error:
            self.snapshots[name[:-3]] = self.counters[name[:-3]] >> 32
        for counter, event, width in COUNTERS:
            base = 0 if clear_counters else self.counters[counter]
            self.counters[counter] = min(base + int(events.get(event, 0)), (1 << width) - 1)
        if clear_counters:
            self.snapshots = {key: 0 for key in self.snapshots}

        if status is not None:
            self.status.update(status)
        if not self.armed:
            self.front_end_passed = False
        return prdata, error
