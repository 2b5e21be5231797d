"""Quality monitor and capture buffer, clock by clock from the register and unit pages."""

import heapq
from dataclasses import dataclass, field

QM_BASE = 0x0500
QM_END = 0x0600
WINDOW_BASE = 0x1000
WINDOW_END = 0x2000
WINDOW_WORDS = 1024

QM_CTRL = 0x500
QM_JITTER = 0x504
QM_MARGIN = 0x508
QM_STATUS = 0x50C
CAP_CTRL = 0x510
CAP_STATUS = 0x514
HIST_MARK = 0x580
HIST_SPACE = 0x5C0
HIST_BINS = 15
BIN_MAX = (1 << 32) - 1

QM_CLEAR = 1 << 31
CAP_ARM = 1 << 28
CAP_SOFT_TRIGGER = 1 << 29
CAP_STOP = 1 << 30

IDLE, ARMED, TRIGGERED, DONE = range(4)
TAP_ADC, TAP_FRONT_END, TAP_INTERP, TAP_EQUALIZER, TAP_DECISIONS = range(5)
TRIGGER_EVENTS = {1: "defect_start", 2: "lock_lost", 3: "slip"}

# Pipeline depths in clocks, from the input clock to the update edge
AVERAGE_ADD = 2
RUN_UPDATE = 3


def in_range(addr):
    addr &= 0xFFFF
    return QM_BASE <= addr < QM_END or WINDOW_BASE <= addr < WINDOW_END


def sample_word(samples):
    """Capture word of four 10-bit samples, bits 9:2 of each, lane 0 lowest."""
    word = 0
    for lane, value in enumerate(samples):
        word |= ((int(value) >> 2) & 0xFF) << (8 * lane)
    return word


def adc_word(codes):
    word = 0
    for lane, code in enumerate(codes):
        word |= (int(code) & 0xFF) << (8 * lane)
    return word


def decision_word(index, bits, erase):
    return (bits & 0xF) | (erase & 0xF) << 4 | (index & 0xFFFF) << 16


def byte_mask(strb):
    return sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)


@dataclass
class Average:
    """One of the two averages: window sum, count and the result register."""

    square: bool
    width: int
    log2: int = 0
    total: int = 0
    count: int = 0
    result: int = 0
    valid: bool = False

    def add(self, value):
        self.total += value * value if self.square else value & ((1 << self.width) - 1)
        self.count += 1
        if self.count == 1 << self.log2:
            self.result = self.total >> self.log2
            self.valid = True
            self.total = 0
            self.count = 0

    def restart(self, clear):
        self.total = 0
        self.count = 0
        if clear:
            self.result = 0
            self.valid = False


@dataclass
class RunWalk:
    """Run-length walk over the decided bits and the two sets of bins."""

    marks: list = field(default_factory=lambda: [0] * HIST_BINS)
    spaces: list = field(default_factory=lambda: [0] * HIST_BINS)
    last_index: int = None
    value: int = None
    length: int = 0
    clean: bool = False
    before_ok: bool = False
    last_erased: bool = True

    def restart(self):
        self.last_index = None
        self.value = None

    def clear(self):
        self.marks = [0] * HIST_BINS
        self.spaces = [0] * HIST_BINS
        self.restart()

    def closed_runs(self, index, bits, erase):
        """Runs closed by one valid word, as (value, length) in bit order."""
        if self.last_index is not None and index != (self.last_index + 4) & 0xFFFF:
            self.value = None
        self.last_index = index
        closed = []
        for lane in range(4):
            bit = bits >> lane & 1
            erased = bool(erase >> lane & 1)
            if self.value is None:
                self.value, self.length, self.clean, self.before_ok = bit, 1, not erased, False
            elif bit == self.value:
                self.length += 1
                self.clean = self.clean and not erased
            else:
                if self.clean and self.before_ok and not erased:
                    closed.append((self.value, self.length))
                self.value, self.length, self.clean = bit, 1, not erased
                self.before_ok = not self.last_erased
            self.last_erased = erased
        return closed

    def count(self, runs):
        for value, length in runs:
            bins = self.marks if value else self.spaces
            slot = min(length, HIST_BINS) - 1
            bins[slot] = min(bins[slot] + 1, BIN_MAX)


class QualityMonitor:
    """sw_qmon fed with what reaches its ports, stepped once the inputs are all known.

    Inputs are recorded against the clock in which they are on the port, in any order,
    and run() replays them in clock order. A register access is recorded against the
    clock of its access phase, and its setup phase is the clock before.
    """

    def __init__(self):
        self.taps = {}  # clock -> {tap: capture word}
        self.detects = {}  # clock -> (index, bits, erase)
        self.phase = {}  # clock -> phase error
        self.margins = {}  # clock -> margin
        self.events = {}  # clock -> set of event names
        self.accesses = {}  # clock -> (write, addr, data, strb)
        self.responses = {}  # clock -> (prdata, error)
        self.done_pulses = []

    # Recording

    def tap(self, clock, tap, word):
        self.taps.setdefault(clock, {})[tap] = word

    def detect(self, clock, index, bits, erase):
        self.detects[clock] = (index & 0xFFFF, bits & 0xF, erase & 0xF)
        self.tap(clock, TAP_DECISIONS, decision_word(index, bits, erase))

    def phase_error(self, clock, value):
        self.phase[clock] = int(value)

    def margin(self, clock, value):
        self.margins[clock] = int(value)

    def event(self, clock, name):
        self.events.setdefault(clock, set()).add(name)

    def access(self, clock, write, addr, data=0, strb=0xF):
        if clock in self.accesses:
            raise ValueError(f"two monitor accesses in clock {clock}")
        self.accesses[clock] = (bool(write), addr & 0xFFFF, data & 0xFFFF_FFFF, strb & 0xF)

    # Replay

    def run(self):
        self._reset_state()
        clocks = set(self.taps) | set(self.detects) | set(self.phase) | set(self.margins) \
            | set(self.events) | set(self.accesses)
        if not clocks:
            return self
        queue = sorted(clocks)
        position = 0
        clock = queue[0]
        while True:
            self._clock(clock)
            while position < len(queue) and queue[position] <= clock:
                position += 1
            following = []
            if position < len(queue):
                following.append(queue[position])
            if self.pipeline:
                following.append(self.pipeline[0][0])
            if self.capture_write is not None or self.done_pulse_due is not None:
                following.append(clock + 1)
            if not following:
                break
            clock = min(following)
        return self

    def _reset_state(self):
        self.jitter = Average(square=True, width=23)
        self.margin_average = Average(square=False, width=12)
        self.walk = RunWalk()
        self.pipeline = []  # heap of (clock, sequence, kind, payload)
        self.sequence = 0
        self.state = IDLE
        self.triggered = False
        self.ring = []
        self.post_left = 0
        self.tap_select = 0
        self.trigger_select = 0
        self.pre_count = 0
        self.capture_write = None  # word taken last clock, written in this one
        self.done_pulse_due = None
        self.done_pulses = []
        self.responses = {}
        self.last_control_write = None
        self.last_clear = None
        self.setup_state = {}

    def _push(self, clock, kind, payload):
        self.sequence += 1
        heapq.heappush(self.pipeline, (clock, self.sequence, kind, payload))

    def _clock(self, clock):
        """Everything seen during one clock, then the edge that ends it."""
        # Outputs of this clock: done pulse and the access response from the present state
        if self.done_pulse_due == clock:
            self.done_pulses.append(clock)
            self.done_pulse_due = None
        access = self.accesses.get(clock)
        if access is not None:
            self.responses[clock] = self._respond(clock, access)
        self.setup_state = {clock + 1: self.state}

        # Inputs of this clock enter their pipelines
        if clock in self.phase:
            self._push(clock + AVERAGE_ADD, "jitter", (clock, self.phase[clock]))
        if clock in self.margins:
            self._push(clock + AVERAGE_ADD, "margin", (clock, self.margins[clock]))
        if clock in self.detects:
            index, bits, erase = self.detects[clock]
            self._push(clock + RUN_UPDATE, "runs", (clock, self.walk.closed_runs(index, bits, erase)))

        # Capture port of this clock
        write, addr, data, strb = access if access is not None else (False, 0, 0, 0)
        cap_write = write and addr == CAP_CTRL and not self.responses[clock][1]
        qm_write = write and addr == QM_CTRL and not self.responses[clock][1]
        mask = byte_mask(strb)
        command = data & mask if cap_write else 0
        arm = bool(command & CAP_ARM)
        soft = bool(command & CAP_SOFT_TRIGGER)
        stop = bool(command & CAP_STOP)
        if stop:
            arm = soft = False

        written_now = self.capture_write
        self.capture_write = None
        if written_now is not None:
            self.ring.append(written_now)
            if len(self.ring) > WINDOW_WORDS:
                self.ring.pop(0)

        word = self.taps.get(clock, {}).get(self.tap_select)
        taking = self.state == ARMED or (self.state == TRIGGERED and self.post_left > 0)
        take = word is not None and taking and not arm and not stop
        trigger = False
        if self.state == ARMED and not arm and not stop:
            chosen = TRIGGER_EVENTS.get(self.trigger_select)
            trigger = soft or (chosen is not None and chosen in self.events.get(clock, ()))

        # Edge at the end of the clock. A monitor write drops what is still in the pipelines,
        # including an add that would complete a window at this very edge.
        clear = qm_write and bool(data & mask & QM_CLEAR)
        if qm_write:
            self.last_control_write = clock
        if clear:
            self.last_clear = clock
        while self.pipeline and self.pipeline[0][0] <= clock:
            _, _, kind, (made, payload) = heapq.heappop(self.pipeline)
            if kind == "runs":
                if self.last_clear is None or made > self.last_clear:
                    self.walk.count(payload)
            elif self.last_control_write is None or made > self.last_control_write:
                (self.jitter if kind == "jitter" else self.margin_average).add(payload)

        # Monitor control
        if qm_write:
            if strb & 1:
                self.jitter.log2 = data & 0xF
            if strb & 2:
                self.margin_average.log2 = data >> 8 & 0xF
            self.jitter.restart(clear)
            self.margin_average.restart(clear)
        if clear:
            self.walk.clear()

        # Edge: capture state
        if take:
            self.capture_write = word
            if self.state == TRIGGERED:
                self.post_left -= 1
        if trigger:
            self.state = TRIGGERED
            self.triggered = True
            self.post_left = WINDOW_WORDS - self.pre_count - (1 if take else 0)
        elif self.state == TRIGGERED and written_now is not None and self.post_left == 0 \
                and self.capture_write is None and not stop and not arm:
            self.state = DONE
            self.done_pulse_due = clock + 1
        if stop and self.state in (ARMED, TRIGGERED):
            self.state = DONE
            self.done_pulse_due = clock + 1
        if arm:
            self.state = ARMED
            self.triggered = False
            self.ring = []
            self.post_left = 0
            self.capture_write = None
            self.done_pulse_due = None
        if cap_write:
            if strb & 1:
                self.tap_select = data & 0x7
                self.trigger_select = data >> 4 & 0x3
            pre = self.pre_count
            if strb & 4:
                pre = pre & ~0xFF | data >> 16 & 0xFF
            if strb & 8:
                pre = pre & 0xFF | (data >> 24 & 0x3) << 8
            self.pre_count = pre

    def _respond(self, clock, access):
        write, addr, data, strb = access
        if addr & 3:
            return 0, True
        if WINDOW_BASE <= addr < WINDOW_END:
            setup = self.setup_state.get(clock, self.state)
            if write or setup in (ARMED, TRIGGERED) or self.state in (ARMED, TRIGGERED):
                return 0, True
            k = (addr - WINDOW_BASE) >> 2
            return (self.ring[k] if k < len(self.ring) else 0), False
        value = self.read_value(addr)
        if value is None:
            return 0, True
        if write:
            return 0, addr not in (QM_CTRL, CAP_CTRL)
        return value, False

    def read_value(self, addr):
        """Register value during the present clock, or None for an unmapped word."""
        if addr == QM_CTRL:
            return self.jitter.log2 | self.margin_average.log2 << 8
        if addr == QM_JITTER:
            return self.jitter.result & 0xFF_FFFF
        if addr == QM_MARGIN:
            return self.margin_average.result & 0xFFF
        if addr == QM_STATUS:
            return int(self.jitter.valid) | int(self.margin_average.valid) << 1
        if addr == CAP_CTRL:
            return self.tap_select | self.trigger_select << 4 | self.pre_count << 16
        if addr == CAP_STATUS:
            return self.state | int(self.triggered) << 2 | len(self.ring) << 16
        for base, bins in ((HIST_MARK, self.walk.marks), (HIST_SPACE, self.walk.spaces)):
            if base <= addr < base + 4 * HIST_BINS:
                return bins[(addr - base) >> 2]
        return None

    # Results for the testbench

    def final_reads(self, window=True, averages=True):
        """(addr, value, mask, error) reads of the settled state, after the last input."""
        reads = [(QM_CTRL, self.read_value(QM_CTRL), 0xFFFF_FFFF, 0),
                 (CAP_CTRL, self.read_value(CAP_CTRL), 0xFFFF_FFFF, 0),
                 (CAP_STATUS, self.read_value(CAP_STATUS), 0xFFFF_FFFF, 0)]
        if averages:
            reads += [(QM_JITTER, self.read_value(QM_JITTER), 0xFFFF_FFFF, 0),
                      (QM_MARGIN, self.read_value(QM_MARGIN), 0xFFFF_FFFF, 0),
                      (QM_STATUS, self.read_value(QM_STATUS), 0x3, 0)]
        for base in (HIST_MARK, HIST_SPACE):
            for n in range(HIST_BINS):
                reads.append((base + 4 * n, self.read_value(base + 4 * n), 0xFFFF_FFFF, 0))
        if window:
            busy = self.state in (ARMED, TRIGGERED)
            held = len(self.ring)
            for k in range(WINDOW_WORDS if busy else min(held + 2, WINDOW_WORDS)):
                if busy:
                    reads.append((WINDOW_BASE + 4 * k, 0, 0xFFFF_FFFF, 1))
                    break
                value = self.ring[k] if k < held else 0
                reads.append((WINDOW_BASE + 4 * k, value, 0xFFFF_FFFF, 0))
        return reads

    @staticmethod
    def refused_accesses():
        """(write, addr, data, error) accesses that answer an error in every state: an
        unmapped and a misaligned monitor word, a read-only write and a window write."""
        return [(False, CAP_STATUS + 4, 0, 1), (False, QM_CTRL + 2, 0, 1),
                (True, QM_JITTER, 0x1234, 1), (True, CAP_STATUS, 0, 1),
                (True, WINDOW_BASE, 0x5A5A_5A5A, 1)]
