"""NCO as a time accumulator, parabolic interpolators and compactor."""

from bisect import bisect_right

from .words import BitWord, SwitchTag

FRACTION = 19
ONE = 1 << FRACTION
FOUR = 4 << FRACTION
NCO_PERIOD_MIN = 532273
NCO_PERIOD_MAX = 8388608
NCO_GAP_MIN = 262144
NCO_TIME_MIN = -3 << FRACTION
KICK_MIN = -(1 << 21)
KICK_MAX = (1 << 21) - 1
INDEX_MASK = 0xFFFF

MULTIPLES_DELAY = 3  # the multiples register in clock c holds T of N and F of clock c - 3
OUTPUT_CLOCKS = 5
FE_LEAD_BITS = 32
FE_SWITCH_CLOCKS = 2
NEVER = -(1 << 60)

# Targets and their sampling position in the cell (1 for half a bit)
PR_ABA = 0
PHI = {0: 1, 1: 0}


def sat(value, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return low if value < low else high if value > high else value


def period(nominal, freq):
    """(T, clamped) of a pipeline from its nominal register and the frequency register."""
    raw = nominal - ((nominal * freq) >> 24)
    clamped = min(max(raw, NCO_PERIOD_MIN), NCO_PERIOD_MAX)
    return clamped, clamped != raw


def farrow(x0, x1, x2, x3, mu):
    a = x3 - x2 - x1 + x0
    b = -x3 + 3 * x2 - x1 - x0
    u = mu * a + (b << 10)
    return sat(x1 + ((mu * u + (1 << 20)) >> 21), 10)


def signed16(value):
    value &= INDEX_MASK
    return value - 0x10000 if value & 0x8000 else value


class History:
    """A register value over clocks: value(t) is the last one set at or before t."""

    def __init__(self, value):
        self.clocks = [NEVER]
        self.values = [value]

    def set(self, clock, value):
        while self.clocks and self.clocks[-1] >= clock:
            self.clocks.pop()
            self.values.pop()
        self.clocks.append(clock)
        self.values.append(value)

    def __call__(self, clock):
        return self.values[bisect_right(self.clocks, clock) - 1]


class Interp:
    def __init__(self, cfg=None):
        self.pending_cfg = cfg
        self.pending_new = cfg
        self.events = []
        self.corners = {}
        self.index_history = History(0)
        self._reset(NEVER)
        if cfg is not None:
            self.load(0, cfg)

    def _reset(self, clock):
        self.release = None  # clock 0, the first clock that reaches the unit after a reset
        self.nominal = [History(0), History(0)]
        self.pending_period = History(0)  # N of the idle pipeline, which follows the pending entry
        self.cache = {}
        self.freq = History(0)
        self.role = History(0)  # R, the pipeline in use
        self.target = History(PR_ABA)
        self.loads = set()  # clocks of load_active and switch_now
        self.kicks = []  # (clock, kick) not yet taken into S
        self.kick_cleared = clock
        self.t = 0
        self.index = 0
        self.index_history.set(clock + 1, 0)
        self.armed = None  # (B, mode, first and last armed clock)
        self.requests = []
        self.fe_switched = True
        self.tag_carried = None
        self.history = [0] * 8  # words w-1 and w of the samples
        self.history_fresh = [True] * 8  # the zeros after a reset count as fresh samples
        self.pending_bits = []  # lanes of the newest word, interpolated when the next arrives
        self.held = []
        self.sent = 0

    # Controls

    def set_pending(self, cfg):
        self.pending_cfg = cfg
        self.pending_new = cfg

    def _mark(self, clock):
        """Every call that carries a clock. set_pending carries none, so the pending period
        is taken as written in the clock of the next call."""
        if self.release is None:
            self.release = clock
        if self.pending_new is not None:
            self.pending_period.set(clock + 1, self.pending_new.nco.period)
            self.pending_new = None

    def load(self, clock, cfg, restart=False):
        self._mark(clock)
        self.loads.add(clock)
        self.nominal[self.role(clock)].set(clock + 1, cfg.nco.period)
        self.target.set(clock + 1, cfg.detect.target)
        if restart:
            self.kick_cleared = clock
            self.tag_carried = None
            if self.armed is not None:
                self.armed = self.armed[:3] + (clock,)

    def soft_reset(self, clock):
        self._reset(clock)

    def nco_ctrl(self, clock, ctrl):
        self._mark(clock)
        if ctrl.freq_valid:
            self.freq.set(clock + 1, ctrl.freq)
        if ctrl.kick_valid and ctrl.kick:
            self.kicks.append((clock, ctrl.kick))

    def switch_req(self, clock, request):
        self._mark(clock)
        if self.armed is not None and self.armed[3] < clock:
            self.armed = None
        if self.armed is None:
            self.armed = (request.index, request.mode, clock + 1, 1 << 62)
            self.fe_switched = False
            self.events.append((clock + 1, "switch_ack", 1))
        else:
            self.requests.append((clock, request))

    def nco_index(self, clock):
        return self.index_history(clock)

    def take_events(self):
        events, self.events = self.events, []
        return events

    def _count(self, name):
        self.corners[name] = self.corners.get(name, 0) + 1

    # Period pipelines

    def _nominal(self, pipeline, clock):
        """N of a pipeline in this clock. The idle one loads the pending period every clock."""
        if clock <= self.release:
            return 0
        if self.role(clock - 1) != pipeline:
            return self.pending_period(clock)
        return self.nominal[pipeline](clock)

    def multiples(self, pipeline, clock):
        """(T, clamped) in the multiples register of a pipeline in this clock. Its inputs
        are three clocks old, and every later write lands after them, so a value once
        formed stays valid."""
        if self.release is None or clock - self.release < 2:
            return NCO_PERIOD_MIN, False
        key = (pipeline, clock)
        if key not in self.cache:
            if len(self.cache) > 64:
                self.cache.clear()
            source = clock - MULTIPLES_DELAY
            nominal = self._nominal(pipeline, source)
            freq = self.freq(source) if source > self.release else 0
            self.cache[key] = period(nominal, freq)
        return self.cache[key]

    def period(self, clock):
        """period_o in this clock, T of the pipeline in use one clock before its multiples."""
        return self.multiples(self.role(clock), clock + 1)[0]

    def _armed_at(self, clock):
        return self.armed is not None and self.armed[2] <= clock <= self.armed[3]

    def _delta(self, clock, t_use, t_other):
        pending = self.pending_cfg.detect.target
        old = self.target(clock)
        return (t_other >> 1 if PHI[pending] else 0) - (t_use >> 1 if PHI[old] else 0)

    def _limit(self, clock):
        """L, the most negative kick a word may apply, from the state of this clock."""
        role = self.role(clock)
        t_use, _ = self.multiples(role, clock)
        if not self._armed_at(clock):
            return NCO_GAP_MIN - min(t_use, FOUR)
        # The switch gap is never below the upper half of T_R, whatever the targets
        t_other, _ = self.multiples(1 - role, clock)
        return NCO_GAP_MIN - min(t_use - (t_use >> 1), t_other, FOUR)

    def _operands(self, clock):
        """O_1 to O_4 and the clamp flag that the operand register loads in this clock."""
        role = self.role(clock + 1)
        t_use, clamp_use = self.multiples(role, clock)
        plain = ([t_use * j for j in range(1, 5)], clamp_use, None)
        if clock in self.loads or not self._armed_at(clock):
            return plain
        distance = signed16(self.armed[0] - self.index_history(clock + 1))
        if not 1 <= distance <= 4:
            return plain
        t_other, clamp_other = self.multiples(1 - role, clock)
        delta = self._delta(clock, t_use, t_other)
        boundary = t_use * distance + delta
        offsets = [t_use * j if j < distance else boundary + t_other * (j - distance)
                   for j in range(1, 5)]
        return offsets, clamp_use or clamp_other, t_use + delta

    def _kick(self, clock):
        """D of a word in this clock. S is empty after every word, and a switch_now or
        reset empties Q and S at the end of its clock."""
        total = 0
        if not self.kicks:
            return 0
        for when, kick in sorted(self.kicks):
            cleared = when <= self.kick_cleared < clock
            if when + 2 <= clock and not cleared:
                t_use, _ = self.multiples(self.role(when), when)
                total = sat(total - ((kick * t_use) >> 24), 22)
        self.kicks = [(c, k) for c, k in self.kicks if c + 2 > clock and c > self.kick_cleared]
        if total >= 0:
            return total  # L is always below zero, since every period exceeds 2 NCO_GAP_MIN
        limit = self._limit(clock - 1)
        if limit > total:
            self._count("kick_limited")
        return max(total, limit)

    # Data

    def push(self, clock, word):
        """A valid sample word presented in this clock. Returns [(clock, BitWord)]."""
        self._mark(clock)
        offsets, clamped, junction = self._operands(clock - 1)
        applied = self._kick(clock)
        out = self._interpolate(clock, word.sample, word.fresh)

        t = self.t
        candidates = [t] + [t + offset for offset in offsets]
        taken = 0
        while taken < 4 and candidates[taken] < FOUR:
            taken += 1
        lanes = []
        for lane in range(taken):
            when = candidates[lane]
            lanes.append([when >> FRACTION, (when & (ONE - 1)) >> 9, None])

        # A bit B carried as a fifth instant or past the word is lane 0 of the next word
        if self.tag_carried is not None and taken:
            lanes[0][2] = self.tag_carried
            self.tag_carried = None

        # Bit B and the end of the switch
        if self._armed_at(clock) and clock not in self.loads:
            boundary, mode = self.armed[:2]
            distance = signed16(boundary - self.index)
            if distance <= taken:
                if 0 <= distance < taken:
                    lanes[distance][2] = mode
                else:
                    self.tag_carried = mode
                    self._count("boundary_carried")
                if junction is not None and junction < ONE:
                    self._count("junction_below_one_sample")
                new = 1 - self.role(clock)
                self.nominal[new].set(clock + 1, self.pending_period(clock + 1))
                self.role.set(clock + 1, new)
                self.target.set(clock + 1, self.pending_cfg.detect.target)
                self._count("switch")
                self.armed = None
                self._take_request(clock + 1)
        if self.armed is not None and self.armed[3] <= clock:
            self.armed = None

        # Advance
        advance = candidates[taken] - FOUR
        following = advance + applied
        if applied < 0 and advance >= 0 > following:
            self._count("kick_behind_word")
        if taken == 4 and candidates[4] < FOUR:
            self._count("fifth_instant")
        if any(lane[0] < 0 for lane in lanes):
            self._count("instant_in_history")
        if any(a[0] == b[0] for a, b in zip(lanes, lanes[1:])):
            self._count("two_in_one_interval")
        if following < NCO_TIME_MIN:
            self._count("time_clamped")
        self.t = max(following, NCO_TIME_MIN)
        self.index = (self.index + taken) & INDEX_MASK
        self.index_history.set(clock + 1, self.index)
        self.pending_bits = lanes

        if clamped:
            self.events.append((clock + 1, "clamp", 1))
        if self.armed is not None and not self.fe_switched and self._armed_at(clock):
            lead = (self.index - (self.armed[0] - FE_LEAD_BITS)) & INDEX_MASK
            if lead < 0x8000:
                self.fe_switched = True
                self.events.append((clock + FE_SWITCH_CLOCKS, "fe_switch", 1))
        return out

    def _take_request(self, clock):
        if self.requests:
            when, request = self.requests.pop(0)
            self.switch_req(max(when, clock), request)

    def _interpolate(self, clock, samples, fresh):
        """Lanes of the previous word, now that lanes 0 and 1 of this word are known. A bit is
        fresh when any of its four samples is."""
        x = self.history + [int(v) for v in samples]
        x_fresh = self.history_fresh + [bool(fresh >> lane & 1) for lane in range(4)]
        for n, mu, tag in self.pending_bits:
            base = 4 + n  # x[n] of the previous word
            value = farrow(x[base - 1], x[base], x[base + 1], x[base + 2], mu)
            self.held.append((value, tag, any(x_fresh[base - 1 : base + 3])))
        self.pending_bits = []
        self.history = x[4:]
        self.history_fresh = x_fresh[4:]

        out = []
        while len(self.held) >= 4:
            group, self.held = self.held[:4], self.held[4:]
            tag = SwitchTag()
            for position, (_, mode, _) in enumerate(group):
                if mode is not None:
                    tag = SwitchTag(1, position, mode)
            mask = sum(1 << position for position, item in enumerate(group) if item[2])
            out.append(
                (
                    clock + OUTPUT_CLOCKS,
                    BitWord(1, self.sent & INDEX_MASK, tuple(v for v, _, _ in group), 0, tag,
                            mask),
                )
            )
            self.sent += 4
        return out


def run(sample_words, cfg, controls=(), pending=None):
    """Bit words for (clock, SampleWord) with timed NcoCtrl inputs [(clock, NcoCtrl)]."""
    unit = Interp(cfg)
    unit.set_pending(pending if pending is not None else cfg)
    controls = sorted(controls, key=lambda item: item[0])
    out = []
    for clock, word in sample_words:
        while controls and controls[0][0] < clock:
            unit.nco_ctrl(*controls.pop(0))
        out += unit.push(clock, word)
    return out, unit
