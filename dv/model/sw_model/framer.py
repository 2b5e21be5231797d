"""Sync correlators, framing, boundary records and output packer of sw_framer."""

from collections import deque
from dataclasses import dataclass

from .words import AxisUser, OutWord, SwitchReq, SyncEvent

LOCK_TRACK = 2
LOCK_HOLD = 3
LANES = 4
INDEX_MASK = 0xFFFF
DELAY_WORDS = 72
SYNC_CLOCKS = 4
OUT_CLOCKS = 8
PACK_CLOCKS = OUT_CLOCKS - 1  # the packer's output register is the last clock
DONE_CLOCKS = 6
SWITCH_LEAD_BITS = 128
MISS_MAX = 15
GUARD_BITS = 8
WORD_BITS = 32
RUN_SAT = 63


def sd(a, b):
    """(a - b) mod 2^16 read as a signed 16-bit number."""
    diff = (a - b) & INDEX_MASK
    return diff - 0x10000 if diff & 0x8000 else diff


@dataclass
class SyncCopy:
    pattern: int = 0
    mask: int = 0
    sync_len: int = 0
    tolerance: int = 0
    acq_run_a: int = 0
    acq_run_b: int = 0
    acq_run_tol: int = 0
    acq_run_offset: int = 0


@dataclass
class FrameCopy:
    window: int = 0
    miss_limit: int = 0
    frame_len: int = 0


def sync_copy(cfg):
    if cfg is None:
        return SyncCopy()
    f = cfg.framer
    return SyncCopy(f.pattern, f.mask, f.sync_len, f.tolerance, f.acq_run_a, f.acq_run_b,
                    f.acq_run_tol, f.acq_run_offset)


def frame_copy(cfg):
    if cfg is None:
        return FrameCopy()
    f = cfg.framer
    return FrameCopy(f.window, f.miss_limit, f.frame_len)


@dataclass
class Record:
    """Boundary record: keep bits before x, drop x .. n-1, add fill, new packet at n.

    ``error`` flags the closed packet (the framing cannot prove it aligned), and
    ``confirmed`` is the framing confirmation that holds from bit n on.
    """

    x: int
    n: int
    fill: int
    slip: int
    framed: int
    found: int
    error: int = 0
    confirmed: int = 0


@dataclass
class Match:
    """A correlator or run-detector match, and the pending match P of the neighbour rule."""

    start: int
    length: int
    kind: str = "none"
    near: bool = False
    eligible: bool = False


@dataclass
class Lane:
    match: bool
    start: int
    length: int
    run_match: bool
    run_start: int
    run_detector: bool
    transition: int
    erase: int
    position: int


@dataclass
class MarkedBit:
    data: int
    erase: int
    first: bool = False
    framed: int = 0
    found: int = 0
    last: bool = False
    fill: int = 0
    slip: int = 0
    error: int = 0


class Framer:
    """sw_framer stepped once per accepted word. Clocks are those of the unit ports."""

    def __init__(self, cfg=None, verdicts=False):
        # Without verdicts the back runs as if sw_lqc let every bit through
        self.verdicts = deque() if verdicts else None
        self.sync_fields = sync_copy(cfg)
        self.frame_fields = frame_copy(cfg)
        self.pending = None
        self.discontinuity = False
        self.events = []
        self.request = "IDLE"
        self.boundary = 0
        self.ignore_clock = None
        self._clear()

    # Reset of the datapath by rst_ni, soft_rst_i and switch_now
    def _clear(self):
        self.b_prev = 0
        self.e_prev = 1
        self.history = 0
        self.seen = 0
        self.run_cur = RUN_SAT
        self.run_prev = RUN_SAT
        self.last_match = None
        self.pending_match = None
        self.held = None
        self.framed = False
        self.confirmed = False
        self.aligned = False
        self.expected = 0
        self.misses = 0
        self.guard = None
        self.last_sync = None
        self.delay = deque()
        self.records = deque()
        self.queue = deque()
        self.word = []
        self.word_start = (0, 0)
        self.fill_left = 0
        self.packet_slip = 0
        self.packet_error = 0
        self.back_confirmed = 0
        if self.verdicts is not None:
            self.verdicts = deque()
        self.packer_clock = 0
        self.request = "IDLE"

    def load(self, clock, cfg, restart=False):
        """load_active (restart False) or a command switch (restart True) at ``clock``."""
        if restart:
            self._clear()
            self.discontinuity = True
            self.ignore_clock = clock
        self.sync_fields = sync_copy(cfg)
        self.frame_fields = frame_copy(cfg)

    def set_pending(self, cfg):
        self.pending = cfg

    def soft_reset(self, clock):
        self._clear()
        self.discontinuity = True

    def verdict(self, clock, verdict):
        """verdict_i in this clock. Verdicts of a reset or switch_now clock are ignored."""
        if self.verdicts is not None and clock != self.ignore_clock:
            self.verdicts.append(verdict)

    def switch_ack(self, clock):
        if self.request == "REQUEST":
            self.request = "WAIT_TAG"

    def take_events(self):
        events = sorted(self.events, key=lambda event: event[0])
        self.events = []
        return events

    def _event(self, clock, name, value=1):
        self.events.append((clock, name, value))

    # Front: transitions and correlators
    def _correlate(self, word):
        tagged = bool(word.tag.active)
        new_sync = sync_copy(self.pending) if tagged else None
        lanes = []
        for lane in range(LANES):
            bit = (word.bits >> lane) & 1
            erase = (word.erase >> lane) & 1
            transition = bit ^ self.b_prev
            transition_erase = erase | self.e_prev
            self.b_prev = bit
            self.e_prev = erase
            self.history = (self.history >> 1) | (transition << (WORD_BITS - 1))
            self.seen = min(self.seen + 1, WORD_BITS)

            fields = new_sync if tagged and lane >= word.tag.lane else self.sync_fields
            length = min(fields.sync_len, WORD_BITS)
            position = (word.index + lane) & INDEX_MASK
            start = (position - length + 1) & INDEX_MASK
            match = False
            if length and self.seen >= length:
                window = self.history >> (WORD_BITS - length)
                care = fields.mask & ((1 << length) - 1)
                distance = bin((fields.pattern ^ window) & care).count("1")
                match = distance <= fields.tolerance

            # Run detector on the sync's long run pair
            run_match = False
            run_start = 0
            if transition:
                tol = fields.acq_run_tol
                run_match = (
                    fields.acq_run_a != 0
                    and abs(self.run_prev - fields.acq_run_a) <= tol
                    and abs(self.run_cur - fields.acq_run_b) <= tol
                )
                run_start = (position - self.run_cur - fields.acq_run_offset) & INDEX_MASK
                self.run_prev = self.run_cur
                self.run_cur = 1
            else:
                self.run_cur = min(self.run_cur + 1, RUN_SAT)
            lanes.append(Lane(match, start, length, run_match, run_start, fields.acq_run_a != 0,
                              transition, transition_erase, position))
        if tagged:
            self.sync_fields = new_sync
        return lanes

    def _report(self, clock, start):
        # The page leaves the distance of a first event open (the timing loop ignores it).
        # We count it from index 0, as a reset previous-index register would.
        first = self.last_sync is None
        distance = (start - (0 if first else self.last_sync)) & INDEX_MASK
        self.last_sync = start
        self._event(clock, "sync", SyncEvent(valid=1, index=start, distance=distance,
                                             first=int(first)))

    def _lose_frame(self, clock):
        self.records.append(Record(self.expected, self.expected, 0, 0, 0, 0, error=1))
        self.framed = False
        self.confirmed = False
        self.aligned = False
        self.held = None
        self.guard = (self.expected + GUARD_BITS) & INDEX_MASK
        self.misses = 0
        self._event(clock, "frame_lost")

    def _neighbours(self, lanes, word_index, acquisition, tracking):
        """Neighbour steps 1 to 4. Returns the match P resolved in this word, or None."""
        stream = []
        for lane in lanes:
            if acquisition and lane.run_detector:
                if lane.run_match:
                    stream.append(Match(lane.run_start, lane.length))
            elif lane.match:
                stream.append(Match(lane.start, lane.length))

        self.stream = stream
        self.prior_match = self.last_match
        pending = self.pending_match
        resolved = None
        if pending is not None and stream and sd(stream[0].start, pending.start) < pending.length:
            pending.near = True
        if pending is not None and (
            stream or sd(word_index + 3, pending.start) >= 2 * pending.length - 2
        ):
            resolved = pending
            self.pending_match = None

        if stream:
            new = stream[-1]
            previous = stream[-2].start if len(stream) > 1 else self.last_match
            new.near = previous is not None and sd(new.start, previous) < new.length
            self.last_match = new.start
            if acquisition:
                new.kind = "report"
            elif tracking and not self.framed:
                new.kind = "frame"
            new.eligible = not self.framed and (self.guard is None or sd(new.start, self.guard) >= 0)
            self.pending_match = new
        return resolved

    def _frame(self, clock, word_index, lanes, lock_state):
        pulse = clock + SYNC_CLOCKS
        frame = self.frame_fields
        was_framed = self.framed
        was_confirmed = self.confirmed
        tracking = lock_state == LOCK_TRACK
        holding = lock_state == LOCK_HOLD
        acquisition = not tracking and not (holding and self.framed)
        last_start = lanes[-1].start

        resolved = self._neighbours(lanes, word_index, acquisition, tracking)
        acts = resolved is not None and not resolved.near
        starts = (acts and tracking and not self.framed and resolved.kind in ("frame", "report")
                  and resolved.eligible)
        if acts and resolved.kind == "report" and not starts:
            self._report(pulse, resolved.start)

        if not tracking and not holding:
            if self.framed:
                self._lose_frame(pulse)

        elif not self.framed:
            if starts:
                start = resolved.start
                self.records.append(Record(start, start, 0, 0, 1, 1))
                self.framed = True
                self.confirmed = False
                self.aligned = False
                self.expected = (start + frame.frame_len) & INDEX_MASK
                self.misses = 0
                self._event(pulse, "sync_found")
                self._report(pulse, start)

        elif self.held is not None:
            # A sync at d = 0 waits until no match within its length can follow it
            held = self.held
            stream = self.stream
            if stream and sd(stream[0].start, self.expected) < held.length:
                held.near = True
            if stream or sd(word_index + 3, self.expected) >= 2 * held.length - 2:
                self.held = None
                self._accept_held(pulse, held.near)

        elif holding:
            # The flywheel runs through HOLD and takes no slip from the defect. A sync at
            # d = 0 is held as in TRACK, because the loop can hold a few words of clean bits
            # before the defect. An inserted sync flags the closed frame, whose bits before
            # the defect are unjudged.
            lowest = self._lowest_candidate(lanes)
            if lowest is not None and sd(lanes[lowest].start, self.expected) == 0:
                self._hold(lanes, lowest)
            elif sd(last_start, self.expected) >= frame.window:
                self.records.append(Record(self.expected, self.expected, 0, 0, 1, 0, 1,
                                           int(self.confirmed)))
                self.expected = (self.expected + frame.frame_len) & INDEX_MASK
                self._event(pulse, "sync_inserted")

        else:
            lowest = self._lowest_candidate(lanes)
            accepted = lowest is not None
            if accepted:
                lane = lanes[lowest]
                start = lane.start
                offset = sd(start, self.expected)
                if offset == 0:
                    self._hold(lanes, lowest)
                else:
                    confirmed = int(self.confirmed)
                    if offset < 0:
                        record = Record(start, start, -offset, 1, 1, 1, 1, confirmed)
                    else:
                        record = Record(self.expected, start, 0, 1, 1, 1, 1, confirmed)
                    self.aligned = False
                    self.records.append(record)
                    self.expected = (start + frame.frame_len) & INDEX_MASK
                    self.misses = 0
                    self._event(pulse, "sync_found")
                    self._event(pulse, "slip")
                    self._report(pulse, start)
            if not accepted and sd(last_start, self.expected) >= frame.window:
                self.misses = min(self.misses + 1, MISS_MAX)
                if frame.miss_limit and self.misses >= frame.miss_limit:
                    self._lose_frame(pulse)
                else:
                    self.records.append(Record(self.expected, self.expected, 0, 0, 1, 0, 1,
                                               int(self.confirmed)))
                    self.aligned = False
                    self.expected = (self.expected + frame.frame_len) & INDEX_MASK
                    self._event(pulse, "sync_inserted")

        if self.guard is not None and sd(last_start, self.guard) >= 0:
            self.guard = None
        if self.framed != was_framed:
            self._event(pulse, "frame_locked", int(self.framed))
        if self.confirmed != was_confirmed:
            self._event(pulse, "frame_confirmed", int(self.confirmed))

    def _lowest_candidate(self, lanes):
        window = self.frame_fields.window
        for number, lane in enumerate(lanes):
            if lane.match and -window <= sd(lane.start, self.expected) <= window:
                return number
        return None

    def _hold(self, lanes, number):
        lane = lanes[number]
        start = lane.start
        before = [other.start for other in lanes[:number] if other.match]
        after = [other.start for other in lanes[number + 1:] if other.match]
        if self.prior_match is not None:
            before.append(self.prior_match)
        near = any(sd(start, other) < lane.length for other in before) or any(
            sd(other, start) < lane.length for other in after)
        self.held = Match(start, lane.length, near=near)

    def _accept_held(self, pulse, near):
        # Only a sync at the flywheel position without a neighbour confirms and aligns
        start = self.expected
        self.confirmed = self.confirmed or not near
        self.records.append(Record(start, start, 0, 0, 1, 1, int(near or not self.aligned),
                                   int(self.confirmed)))
        self.aligned = not near
        self.expected = (start + self.frame_fields.frame_len) & INDEX_MASK
        self.misses = 0
        self._event(pulse, "sync_found")
        self._report(pulse, start)

    # Frame-boundary switch request
    def _request(self, clock, mode_ctrl, nco_index):
        armed = bool(mode_ctrl.frame_switch_armed) if mode_ctrl is not None else False
        if self.request in ("REQUEST", "WAIT_DISARM") and not armed:
            self.request = "IDLE"
        if self.request != "IDLE" or not armed or not self.framed:
            return
        boundary = self.expected
        steps = 1
        frame_len = self.frame_fields.frame_len
        while frame_len and not (
            SWITCH_LEAD_BITS <= (boundary - nco_index) & INDEX_MASK < 0x8000
        ):
            boundary = (boundary + frame_len) & INDEX_MASK
            steps += 1
        self.boundary = boundary
        self.request = "REQUEST"
        self._event(clock + SYNC_CLOCKS + steps, "switch_req",
                    SwitchReq(valid=1, index=boundary, mode=mode_ctrl.pending_mode))

    # Back: marks from the records
    def _mark(self, lanes):
        marked = []
        applied = False
        for lane in lanes:
            position = lane.position
            bit = MarkedBit(lane.transition, lane.erase)
            if self.records and not applied:
                record = self.records[0]
                if position == (record.x - 1) & INDEX_MASK:
                    bit.last = True
                    bit.fill = record.fill
                    bit.slip = record.slip
                    bit.error = record.error
                elif (position - record.x) & INDEX_MASK < (record.n - record.x) & INDEX_MASK:
                    bit = None
                if position == record.n:
                    bit.first = True
                    bit.framed = record.framed
                    bit.found = record.found
                    self.back_confirmed = record.confirmed
                    self.records.popleft()
                    applied = True
            if self.verdicts is not None:
                covered = self.verdicts and sd(self.verdicts[0].last, position) >= 0
                if not covered or self.verdicts[0].erase:
                    if bit is not None:
                        bit.erase = 1
            if bit is not None:
                if not self.back_confirmed:
                    bit.erase = 1
                marked.append(bit)
        if self.verdicts and sd(self.verdicts[0].last, (lanes[0].position + 3) & INDEX_MASK) <= 0:
            self.verdicts.popleft()
        return marked

    # Packer: one word per clock at most
    def _emit(self, clock, last, out):
        count = len(self.word)
        data = 0
        erase = 0
        for position, (bit, flag) in enumerate(self.word):
            data |= bit << position
            erase |= flag << position
        framed, found = self.word_start
        user = AxisUser(count=count if last else WORD_BITS,
                        frame_error=self.packet_error if last else 0,
                        discontinuity=int(self.discontinuity),
                        slip=self.packet_slip if last else 0,
                        sync_found=found, frame_start=framed, erase=erase)
        out.append((clock + 1, OutWord(last=int(last), user=user, data=data)))
        self.discontinuity = False
        self.word = []
        self.word_start = (0, 0)
        if last:
            self.packet_slip = 0
            self.packet_error = 0

    def _can_act(self):
        if self.fill_left:
            return True
        room = WORD_BITS - len(self.word)
        for position, bit in enumerate(self.queue):
            if position >= room:
                return True
            if bit.last:
                return True
        return len(self.queue) >= room

    def _pack(self, clock, out):
        if self.fill_left:
            room = WORD_BITS - len(self.word)
            count = min(room, self.fill_left)
            self.word += [(0, 1)] * count
            self.fill_left -= count
            if not self.fill_left:
                self._emit(clock, True, out)
            elif len(self.word) == WORD_BITS:
                self._emit(clock, False, out)
            return

        while self.queue and len(self.word) < WORD_BITS:
            if self.queue[0].first and self.word:
                self._emit(clock, True, out)
                return
            bit = self.queue.popleft()
            if bit.first:
                self.word_start = (bit.framed, bit.found and bit.framed)
            self.word.append((bit.data, bit.erase))
            if bit.last:
                self.packet_slip = bit.slip
                self.packet_error = bit.error
                if bit.fill:
                    self.fill_left = bit.fill
                    if len(self.word) == WORD_BITS:
                        self._emit(clock, False, out)
                else:
                    self._emit(clock, True, out)
                return
        if len(self.word) == WORD_BITS:
            self._emit(clock, False, out)

    def _run_packer(self, available, out):
        if self.packer_clock < available:
            self.packer_clock = available
        while self._can_act():
            self._pack(self.packer_clock, out)
            self.packer_clock += 1

    def push(self, clock, word, lock_state, nco_index=0, mode_ctrl=None):
        """One valid detect word. Returns the output words it completes, with clocks."""
        if clock == self.ignore_clock:
            return []
        tagged = bool(word.tag.active)
        if tagged:
            self.frame_fields = frame_copy(self.pending)
        lanes = self._correlate(word)
        self._frame(clock, word.index, lanes, lock_state)
        self._request(clock, mode_ctrl, nco_index)

        out = []
        self.delay.append((lanes, tagged))
        if len(self.delay) > DELAY_WORDS:
            old_lanes, old_tagged = self.delay.popleft()
            self.queue.extend(self._mark(old_lanes))
            self._run_packer(clock + PACK_CLOCKS, out)
            if old_tagged:
                self._event(clock + DONE_CLOCKS, "switch_done")
                if self.request == "WAIT_TAG":
                    self.request = "WAIT_DISARM"
        return out


def run(detect_words, cfg, lock_state=LOCK_TRACK, nco_index=0):
    """Clocked detect words (clock, DetectWord) through one framer with fixed side inputs."""
    framer = Framer(cfg)
    framer.set_pending(cfg)
    out = []
    for clock, word in detect_words:
        if word.valid:
            out += framer.push(clock, word, lock_state, nco_index)
    return out, framer.take_events()
