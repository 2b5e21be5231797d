"""NCO, parabolic interpolators and compactor."""

from bisect import bisect_right

from .words import BitWord, SwitchTag

NCO_STEP_MIN = 1048576
NCO_STEP_MAX = 16525557
ONE = 1 << 24
HALF = 1 << 23
STEP_DELAY = 7  # sample word in clock t uses r_nom and F of clock t - 7
OUTPUT_CLOCKS = 5
FE_LEAD_BITS = 32
FE_SWITCH_CLOCKS = 2
RESET_PAIR = (NCO_STEP_MIN, 1 << 20, False)
NEVER = -(1 << 60)


def recip_table():
    return [((1 << 37) // ((1 << 23) + (1 << 14) * i + (1 << 13)) + 1) // 2 for i in range(512)]


TABLE = recip_table()


def reciprocal(r):
    """floor(2^40 / r) by table, one Newton step and a remainder correction."""
    shift = 24 - r.bit_length()
    x = r << shift
    y0 = TABLE[(x >> 14) & 511]
    p = x * y0
    e = ((1 << 37) - 1 - p) >> 13
    y1 = (y0 * e) >> 10
    q1 = (y1 >> (9 - shift)) + 1
    rem = (1 << 40) - q1 * r
    if rem < 0:
        return q1 - 1
    if rem >= r:
        return q1 + 1
    return q1


def step_pair(r_nom, freq):
    """(r, q, clamped) from the nominal step and the relative frequency."""
    r_raw = r_nom + ((r_nom * freq) >> 24)
    r = min(max(r_raw, NCO_STEP_MIN), NCO_STEP_MAX)
    return r, reciprocal(r), r_raw != r


def sat(value, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return low if value < low else high if value > high else value


def farrow(x0, x1, x2, x3, mu):
    t = 1024 - mu
    a = x3 - x2 - x1 + x0
    b = -x3 + 3 * x2 - x1 - x0
    u = t * a + (b << 10)
    return sat(x1 + ((t * u + (1 << 20)) >> 21), 10)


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
        self.events = []
        self.index_history = History(0)
        self.release = NEVER
        self._reset(NEVER)
        if cfg is not None:
            self.load(0, cfg)

    def _reset(self, clock):
        self.r_nom = History(0)
        self.target = History(0)
        self.freq = History(0)
        self.kicks = []  # (clock, kick) since the last word
        self.kick_cleared = NEVER
        self.last_word_clock = NEVER
        self.phi = 0
        self.index = 0
        self.index_history.set(clock + 1, 0)
        self.armed = None  # (B, mode) of an armed switch
        self.requests = []
        self.fe_switched = True
        self.samples = [0, 0]  # x[-2], x[-1]
        self.pending_bits = []  # bits of the newest word, interpolated when the next arrives
        self.held = []  # compactor contents as (sample, tag lane flag, mode)
        self.sent = 0
        self.released = False

    # Controls

    def set_pending(self, cfg):
        self.pending_cfg = cfg

    def load(self, clock, cfg, restart=False):
        # load_active comes in the first clock after a reset, which is clock 0 of the pipeline
        if not restart and not self.released:
            self.release = clock
            self.released = True
        self.r_nom.set(clock + 1, cfg.nco.step)
        self.target.set(clock + 1, cfg.detect.target)
        if restart:
            self.kicks = [(c, k) for c, k in self.kicks if c > clock]
            self.kick_cleared = clock
            self.armed = None

    def soft_reset(self, clock):
        self._reset(clock)

    def nco_ctrl(self, clock, ctrl):
        if ctrl.freq_valid:
            self.freq.set(clock + 1, ctrl.freq)
        if ctrl.kick_valid and ctrl.kick:
            self.kicks.append((clock, ctrl.kick))

    def switch_req(self, clock, request):
        if self.armed is None:
            self.armed = (request.index, request.mode, clock + 1)
            self.fe_switched = False
            self.events.append((clock + 1, "switch_ack", 1))
        else:
            self.requests.append((clock, request))

    def nco_index(self, clock):
        return self.index_history(clock)

    def take_events(self):
        events, self.events = self.events, []
        return events

    # Data

    def _kick(self, clock):
        total = 0
        for when, kick in self.kicks:
            if self.last_word_clock <= when < clock and when > self.kick_cleared:
                total = sat(total + kick, 25)
        self.kicks = [(c, k) for c, k in self.kicks if c >= clock]
        return total

    def push(self, clock, word):
        """A valid sample word presented in this clock. Returns [(clock, BitWord)]."""
        # The pipeline shows its reset pair, unclamped, until clock 6 after the release
        if clock - STEP_DELAY < self.release:
            r, q, clamped = RESET_PAIR
        else:
            r, q, clamped = step_pair(self.r_nom(clock - STEP_DELAY), self.freq(clock - STEP_DELAY))
        kick = self._kick(clock)
        self.last_word_clock = clock
        r0 = min(max(r + kick, 0), NCO_STEP_MAX)
        clamped = clamped or r0 != r + kick
        armed = self.armed if self.armed is not None and self.armed[2] <= clock else None

        out = self._interpolate(clock, word.sample)

        bits = []
        p = self.phi
        index = self.index
        for lane in range(4):
            s = p + (r0 if lane == 0 else r)
            if s < ONE:
                p = s
                continue
            res = s - ONE
            tag = None
            p = res
            q_bit = q
            if armed is not None:
                boundary, mode, _ = armed
                pending = self.pending_cfg
                if index == (boundary - 1) & 0xFFFF and pending.detect.target != self.target(clock):
                    if pending.detect.target == 1:
                        p = min(res + HALF, ONE - 1)
                    else:
                        p = res - HALF
                if index == boundary:
                    new_step = min(max(pending.nco.step, NCO_STEP_MIN), NCO_STEP_MAX)
                    old_step = min(max(self.r_nom(clock - STEP_DELAY), NCO_STEP_MIN), NCO_STEP_MAX)
                    g = (new_step * reciprocal(old_step)) >> 28
                    p = min((res >> 12) * g, ONE - 1)
                    r, q, _ = step_pair(pending.nco.step, self.freq(clock - STEP_DELAY))
                    tag = mode
                    self.r_nom.set(clock - STEP_DELAY, pending.nco.step)
                    self.target.set(clock + 1, pending.detect.target)
                    self.armed = armed = None
                    self._take_request(clock + 1)
            mu = min((res * q_bit) >> 30, 1023)
            bits.append((lane, mu, tag))
            index = (index + 1) & 0xFFFF
        self.phi = p
        self.index = index
        self.index_history.set(clock + 1, index)
        self.pending_bits = bits

        if clamped:
            self.events.append((clock + 1, "clamp", 1))
        if self.armed is not None and not self.fe_switched and self.armed[2] <= clock:
            lead = (index - (self.armed[0] - FE_LEAD_BITS)) & 0xFFFF
            if lead < 0x8000:
                self.fe_switched = True
                self.events.append((clock + FE_SWITCH_CLOCKS, "fe_switch", 1))
        return out

    def _take_request(self, clock):
        if self.requests:
            when, request = self.requests.pop(0)
            self.switch_req(max(when, clock), request)

    def _interpolate(self, clock, samples):
        """Bits of the previous word, now that its next sample is known."""
        x = self.samples
        base = len(x) - 4  # x[m] of lane 0 of the previous word
        x.extend(int(v) for v in samples)
        for lane, mu, tag in self.pending_bits:
            m = base + lane
            value = farrow(x[m - 2], x[m - 1], x[m], x[m + 1], mu)
            self.held.append((value, tag))
        self.pending_bits = []
        del x[:-6]

        out = []
        while len(self.held) >= 4:
            group, self.held = self.held[:4], self.held[4:]
            tag = SwitchTag()
            for position, (_, mode) in enumerate(group):
                if mode is not None:
                    tag = SwitchTag(1, position, mode)
            out.append(
                (
                    clock + OUTPUT_CLOCKS,
                    BitWord(1, self.sent & 0xFFFF, tuple(v for v, _ in group), 0, tag),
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
