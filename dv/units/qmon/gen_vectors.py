#!/usr/bin/env python3
"""Stimulus and expected files for the sw_qmon testbench, from a clock-level model of the unit page."""

import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))

from unit_vectors import case_steps, write_vectors  # noqa: E402

LANES = 4
DEPTH = 1024
HIST_BINS = 15
COUNT_MAX = 0xFFFF_FFFF

IDLE, ARMED, TRIGGERED, DONE = 0, 1, 2, 3

ADDR = {
    "QM_CTRL": 0x500,
    "QM_JITTER": 0x504,
    "QM_MARGIN": 0x508,
    "QM_STATUS": 0x50C,
    "CAP_CTRL": 0x510,
    "CAP_STATUS": 0x514,
}
HIST_MARK = 0x580
HIST_SPACE = 0x5C0
WINDOW = 0x1000

TAPS = {"adc": 0, "fe": 1, "interp": 2, "eq": 3, "decisions": 4}
TRIGGERS = {"soft": 0, "defect": 1, "lock": 2, "slip": 3}
EVENTS = ("defect", "lock", "slip")


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def sample_byte(sample):
    # bits 9:2 of a 10-bit sample
    return (sample & 0x3FF) >> 2


class Average:
    """Jitter or margin average: registered, squared or passed on, then summed."""

    def __init__(self, square):
        self.square = square
        self.pipe = [None, None]
        self.total = 0
        self.count = 0
        self.result = 0
        self.valid = 0
        self.windows = 0

    def step(self, value, log2, restart, clear):
        arriving = self.pipe[1]
        if restart:
            self.pipe = [None, None]
            self.total = 0
            self.count = 0
            if clear:
                self.result = 0
                self.valid = 0
            return
        if arriving is not None:
            self.total += arriving * arriving if self.square else arriving
            self.count += 1
            if self.count == 1 << log2:
                self.result = self.total >> log2
                self.valid = 1
                self.windows += 1
                self.total = 0
                self.count = 0
        self.pipe = [value, self.pipe[0]]


class Histogram:
    """Runs counted only with every bit and both neighbours clean, since the last restart."""

    def __init__(self, count_max=COUNT_MAX):
        self.count_max = count_max
        self.marks = [0] * HIST_BINS
        self.spaces = [0] * HIST_BINS
        self.pending = {}
        self.restart_walk()

    def restart_walk(self):
        self.last_index = None
        self.run = []  # erase flags of the current run
        self.run_value = None
        self.before = None  # erase flag of the bit before the run, None when unseen

    def bit(self, value, erased, events):
        if self.run_value is None:
            self.run_value = value
            self.run = [erased]
            return
        if value == self.run_value:
            self.run.append(erased)
            return
        counted = self.before is False and not any(self.run) and not erased
        if counted:
            events.append((self.run_value, min(len(self.run), HIST_BINS)))
        self.before = self.run[-1]
        self.run_value = value
        self.run = [erased]

    def word(self, index, bits, erase):
        if self.last_index is not None and index != (self.last_index + LANES) & 0xFFFF:
            self.restart_walk()
        self.last_index = index
        events = []
        for lane in range(LANES):
            self.bit((bits >> lane) & 1, bool((erase >> lane) & 1), events)
        return events

    def step(self, clock, word, clear):
        if clear:
            self.marks = [0] * HIST_BINS
            self.spaces = [0] * HIST_BINS
            self.pending = {}
            self.restart_walk()
            return
        for mark, length in self.pending.pop(clock, []):
            bins = self.marks if mark else self.spaces
            bins[length - 1] = min(bins[length - 1] + 1, self.count_max)
        if word is not None:
            events = self.word(*word)
            if events:
                self.pending.setdefault(clock + 3, []).extend(events)


class Capture:
    """Capture states with the held words kept as a plain list, oldest first."""

    def __init__(self):
        self.state = IDLE
        self.triggered = 0
        self.held = []
        self.waiting = None  # word taken in the previous clock
        self.post_left = 0
        self.done_pulse = 0
        self.setup_busy = False
        self.setup_launched = False

    def capturing(self):
        return self.state in (ARMED, TRIGGERED)

    def window(self, access, write, word):
        error = write or self.capturing() or self.setup_busy
        if error or not self.setup_launched or word >= len(self.held):
            return 0, error
        return self.held[word], error

    def step(self, tap_word, event, arm_bit, stop_bit, soft_bit, pre_count, setup_read):
        capturing = self.capturing()
        blocked = arm_bit or stop_bit
        self.done_pulse = 0

        # the word taken in the previous clock reaches the ring now
        if self.waiting is not None:
            self.held.append(self.waiting)
            if len(self.held) > DEPTH:
                self.held.pop(0)
            self.waiting = None

        trigger = self.state == ARMED and (event or soft_bit) and not blocked
        may_take = self.state == ARMED or (self.state == TRIGGERED and self.post_left > 0)
        take = tap_word is not None and may_take and not blocked
        last = self.state == TRIGGERED and self.post_left == 0

        if arm_bit and not stop_bit:
            self.state = ARMED
            self.triggered = 0
            self.held = []
            self.post_left = 0
            take = False
        elif stop_bit and capturing:
            self.state = DONE
            self.done_pulse = 1
        elif trigger:
            self.state = TRIGGERED
            self.triggered = 1
            self.post_left = DEPTH - pre_count - (1 if take else 0)
        elif last:
            self.state = DONE
            self.done_pulse = 1
        elif self.state == TRIGGERED and take:
            self.post_left -= 1

        if take:
            self.waiting = tap_word

        # the setup phase of a window read looks at the state before this edge
        self.setup_busy = setup_read is not None and capturing
        self.setup_launched = setup_read is not None and setup_read and not capturing


class Model:
    def __init__(self, bin_width=32):
        self.count_max = (1 << bin_width) - 1
        self.reset()

    def reset(self):
        self.jitter_log2 = 0
        self.margin_log2 = 0
        self.tap = 0
        self.trigger = 0
        self.pre_count = 0
        self.jitter = Average(square=True)
        self.margin = Average(square=False)
        self.hist = Histogram(self.count_max)
        self.capture = Capture()
        self.clock = 0
        self.done_out = 0

    def read_register(self, addr, write):
        """Read data and error of an access, from the state before the clock edge."""
        if addr & 3:
            return 0, True
        if WINDOW <= addr < WINDOW + 4 * DEPTH:
            return self.capture.window(True, write, (addr - WINDOW) >> 2)
        if not 0x500 <= addr < 0x600:
            return 0, True
        if HIST_MARK <= addr < HIST_MARK + 4 * HIST_BINS:
            return (0, True) if write else (self.hist.marks[(addr - HIST_MARK) >> 2], False)
        if HIST_SPACE <= addr < HIST_SPACE + 4 * HIST_BINS:
            return (0, True) if write else (self.hist.spaces[(addr - HIST_SPACE) >> 2], False)
        if addr == ADDR["QM_CTRL"]:
            return (0 if write else self.jitter_log2 | self.margin_log2 << 8), False
        if addr == ADDR["CAP_CTRL"]:
            value = self.tap | self.trigger << 4 | self.pre_count << 16
            return (0 if write else value), False
        if write or addr not in ADDR.values():
            return 0, True
        cap = self.capture
        values = {
            ADDR["QM_JITTER"]: self.jitter.result,
            ADDR["QM_MARGIN"]: self.margin.result,
            ADDR["QM_STATUS"]: self.jitter.valid | self.margin.valid << 1,
            ADDR["CAP_STATUS"]: cap.state | cap.triggered << 2 | len(cap.held) << 16,
        }
        return values[addr], False

    def step(self, s):
        """One clock. Returns (check, rdata, error, capture_done)."""
        if not s["rst_n"]:
            self.reset()
            return 0, 0, 0, 0
        done_out = self.capture.done_pulse
        check, rdata, error = 0, 0, False
        write_qm = write_cap = False
        if s["access"]:
            check = 1
            rdata, error = self.read_register(s["addr"], s["write"])
            if s["write"]:
                rdata = 0
            write_qm = s["write"] and s["addr"] == ADDR["QM_CTRL"]
            write_cap = s["write"] and s["addr"] == ADDR["CAP_CTRL"]
        wdata, strb = s["wdata"], s["strb"]

        clear = write_qm and strb & 8 and wdata >> 31 & 1
        arm_bit = write_cap and strb & 8 and wdata >> 28 & 1
        soft_bit = write_cap and strb & 8 and wdata >> 29 & 1
        stop_bit = write_cap and strb & 8 and wdata >> 30 & 1

        self.jitter.step(s["phase"], self.jitter_log2, write_qm, clear)
        self.margin.step(s["margin"], self.margin_log2, write_qm, clear)
        self.hist.step(self.clock, s["detect"], clear)

        tap_word = s["taps"][self.tap] if self.tap < len(s["taps"]) else None
        event = {1: s["defect"], 2: s["lock"], 3: s["slip"]}.get(self.trigger, 0)
        setup_read = None
        if s["setup"] and WINDOW <= s["addr"] < WINDOW + 4 * DEPTH and not s["addr"] & 3:
            setup_read = not s["write"]
        self.capture.step(tap_word, event, bool(arm_bit), bool(stop_bit), bool(soft_bit),
                          self.pre_count, setup_read)

        # register writes land at the edge
        if write_qm:
            if strb & 1:
                self.jitter_log2 = wdata & 0xF
            if strb & 2:
                self.margin_log2 = wdata >> 8 & 0xF
        if write_cap:
            if strb & 1:
                self.tap = wdata & 7
                self.trigger = wdata >> 4 & 3
            if strb & 4:
                self.pre_count = (self.pre_count & 0x300) | (wdata >> 16 & 0xFF)
            if strb & 8:
                self.pre_count = (self.pre_count & 0xFF) | (wdata >> 16 & 0x300)
        self.clock += 1
        return check, rdata, int(bool(error)), done_out


class Traffic:
    """Random words on every input, with run-shaped decided bits."""

    def __init__(self, rng):
        self.rng = rng
        self.rate = 0.8
        self.detect_rate = 0.8
        self.phase_rate = 0.5
        self.margin_rate = 0.8
        self.event_rate = 0.0
        self.runs = "clean"
        self.erase_rate = 0.0
        self.index = 0
        self.bit = 0
        self.left = 3
        self.erase_left = 0
        self.interp_index = 0
        self.phase_value = None
        self.margin_value = None

    def run_length(self):
        r = self.rng
        if self.runs == "clean":
            return r.randint(16, 24) if r.random() < 0.05 else r.randint(3, 11)
        if self.runs == "short":
            return r.choice((1, 1, 2, 2, 3))
        return r.randint(16, 40) if r.random() < 0.05 else r.randint(1, 16)

    def next_bit(self):
        if self.left == 0:
            self.bit ^= 1
            self.left = self.run_length()
        self.left -= 1
        erased = 0
        if self.erase_left:
            self.erase_left -= 1
            erased = 1
        elif self.rng.random() < self.erase_rate:
            self.erase_left = self.rng.randint(0, 7)
            erased = 1
        return self.bit, erased

    def samples(self):
        return [self.rng.randint(-512, 511) for _ in range(LANES)]

    def clock(self):
        r = self.rng
        s = {}
        taps = [None] * 8
        if r.random() < self.rate:
            codes = [r.randint(0, 255) for _ in range(LANES)]
            s["adc"] = (1, codes)
            taps[0] = sum(c << (8 * i) for i, c in enumerate(codes))
        else:
            s["adc"] = (0, [r.randint(0, 255) for _ in range(LANES)])
        for name, tap in (("fe", 1), ("interp", 2), ("eq", 3)):
            samples = self.samples()
            valid = r.random() < self.rate
            s[name] = (int(valid), samples)
            if valid:
                taps[tap] = sum(sample_byte(v) << (8 * i) for i, v in enumerate(samples))
        s["interp_index"] = self.interp_index
        if s["interp"][0]:
            self.interp_index = (self.interp_index + LANES) & 0xFFFF
        if r.random() < self.detect_rate:
            bits = erase = 0
            for lane in range(LANES):
                b, e = self.next_bit()
                bits |= b << lane
                erase |= e << lane
            s["detect"] = (self.index, bits, erase)
            s["detect_raw"] = (1, self.index, bits, erase)
            taps[4] = self.index << 16 | erase << 4 | bits
            self.index = (self.index + LANES) & 0xFFFF
        else:
            s["detect"] = None
            s["detect_raw"] = (0, r.randint(0, 0xFFFF), r.randint(0, 15), r.randint(0, 15))
        phase = r.randint(-2048, 2047)
        if r.random() < 0.05:
            phase = r.choice((-2048, 2047))
        if self.phase_value is not None:
            phase = self.phase_value
        s["phase_raw"] = (int(r.random() < self.phase_rate), phase)
        s["phase"] = phase if s["phase_raw"][0] else None
        margin = r.randint(0, 4095) if self.margin_value is None else self.margin_value
        s["margin_raw"] = (int(r.random() < self.margin_rate), margin)
        s["margin"] = margin if s["margin_raw"][0] else None
        for name in EVENTS:
            s[name] = int(r.random() < self.event_rate)
        s["taps"] = taps
        return s


def pack_samples(samples):
    return sum((v & 0x3FF) << (10 * i) for i, v in enumerate(samples))


class Generator:
    def __init__(self, seed, bin_width):
        self.rng = random.Random(seed)
        self.traffic = Traffic(self.rng)
        self.model = Model(bin_width)
        self.stim = []
        self.expect = []
        self.rst_n = 1

    def clock(self, setup=0, access=0, write=0, addr=0, wdata=0, strb=0, events=(), rst_n=1):
        s = self.traffic.clock()
        s.update(rst_n=rst_n, setup=setup, access=access, write=write, addr=addr, wdata=wdata,
                 strb=strb)
        for name in events:
            s[name] = 1
        check, rdata, error, done = self.model.step(s)
        adc_valid, codes = s["adc"]
        det_valid, det_index, det_bits, det_erase = s["detect_raw"]
        fields = [
            rst_n, setup, access, write, addr, wdata, strb,
            adc_valid, sum(c << (8 * i) for i, c in enumerate(codes)),
            s["fe"][0], pack_samples(s["fe"][1]),
            s["interp"][0], pack_samples(s["interp"][1]), s["interp_index"],
            s["eq"][0], pack_samples(s["eq"][1]),
            det_valid, det_index, det_bits, det_erase,
            s["phase_raw"][0], s["phase_raw"][1] & 0xFFF,
            s["margin_raw"][0], s["margin_raw"][1],
            s["defect"], s["lock"], s["slip"],
        ]
        self.stim.append(" ".join(f"{v:x}" for v in fields))
        self.expect.append(f"{check:x} {rdata:x} {error:x} {done:x}")
        return rdata, error

    def transfer(self, addr, write, wdata=0, strb=0xF, events=(), gap=1):
        self.clock(setup=1, write=write, addr=addr, wdata=wdata, strb=strb)
        result = self.clock(access=1, write=write, addr=addr, wdata=wdata, strb=strb,
                            events=events)
        for _ in range(gap):
            self.clock()
        return result

    def idle(self, clocks):
        for _ in range(clocks):
            self.clock()


def parse_value(text):
    return int(text, 0)


def register_address(name):
    if name in ADDR:
        return ADDR[name]
    if name.startswith("HIST_MARK"):
        return HIST_MARK + 4 * (int(name[9:]) - 1)
    if name.startswith("HIST_SPACE"):
        return HIST_SPACE + 4 * (int(name[10:]) - 1)
    if name.startswith("WINDOW"):
        return WINDOW + 4 * int(name[6:])
    return parse_value(name)


def cap_ctrl_value(args, fields):
    """CAP_CTRL write data: the settings written last, updated by args, and the command bits."""
    value = 0
    for arg in args:
        key, _, text = arg.partition("=")
        if key == "tap":
            fields["tap"] = TAPS[text] if text in TAPS else int(text)
        elif key == "trigger":
            fields["trigger"] = TRIGGERS[text]
        elif key == "pre":
            fields["pre"] = int(text)
        elif key == "arm":
            value |= 1 << 28
        elif key == "soft":
            value |= 1 << 29
        elif key == "stop":
            value |= 1 << 30
    return value | fields["tap"] | fields["trigger"] << 4 | fields["pre"] << 16


def expand_case(lines, seed, bin_width):
    gen = Generator(seed, bin_width)
    traffic = gen.traffic
    cap_fields = {"tap": 0, "trigger": 0, "pre": 0}
    # a short reset first, with the rest of the stimulus random
    for _ in range(3):
        gen.clock(rst_n=0)
    for number, word, args in case_steps(lines):
        opts = dict(a.partition("=")[::2] for a in args if "=" in a)
        flags = [a for a in args if "=" not in a]
        events = tuple(opts["event"].split(",")) if "event" in opts else ()
        strb = parse_value(opts.get("strb", "0xf"))
        gap = int(opts.get("gap", "1"))
        if word == "traffic":
            traffic.rate = float(opts.get("rate", traffic.rate))
            traffic.detect_rate = float(opts.get("detect", traffic.detect_rate))
            traffic.phase_rate = float(opts.get("phase", traffic.phase_rate))
            traffic.margin_rate = float(opts.get("margin", traffic.margin_rate))
            traffic.event_rate = float(opts.get("events", traffic.event_rate))
            traffic.runs = opts.get("runs", traffic.runs)
            traffic.erase_rate = float(opts.get("erase", traffic.erase_rate))
            if "phase_value" in opts:
                value = opts["phase_value"]
                traffic.phase_value = None if value == "random" else int(value, 0)
            if "margin_value" in opts:
                value = opts["margin_value"]
                traffic.margin_value = None if value == "random" else int(value, 0)
        elif word == "idle":
            gen.idle(int(args[0]))
        elif word == "event":
            gen.clock(events=tuple(args[0].split(",")))
        elif word == "index_jump":
            traffic.index = (traffic.index + int(args[0])) & 0xFFFF
        elif word == "cap":
            gen.transfer(ADDR["CAP_CTRL"], 1, cap_ctrl_value(args, cap_fields), strb, events, gap)
        elif word == "qm":
            value = parse_value(opts.get("jitter", "0")) | parse_value(opts.get("margin", "0")) << 8
            if "clear" in flags:
                value |= 1 << 31
            gen.transfer(ADDR["QM_CTRL"], 1, value, strb, events, gap)
        elif word == "write":
            gen.transfer(register_address(args[0]), 1, parse_value(args[1]), strb, events, gap)
        elif word == "read":
            gen.transfer(register_address(args[0]), 0, events=events, gap=gap)
        elif word == "read_stats":
            for name in ("QM_CTRL", "QM_JITTER", "QM_MARGIN", "QM_STATUS", "CAP_CTRL", "CAP_STATUS"):
                gen.transfer(ADDR[name], 0, gap=0)
        elif word == "read_hist":
            for base in (HIST_MARK, HIST_SPACE):
                for n in range(HIST_BINS):
                    gen.transfer(base + 4 * n, 0, gap=0)
        elif word == "read_window":
            first = int(opts.get("first", "0"))
            count = int(opts.get("count", str(DEPTH)))
            for k in range(first, first + count):
                gen.transfer(WINDOW + 4 * k, 0, gap=0)
        elif word == "wait_state":
            target = {"idle": IDLE, "armed": ARMED, "triggered": TRIGGERED, "done": DONE}[args[0]]
            limit = int(opts.get("max", "20000"))
            while gen.model.capture.state != target:
                limit -= 1
                if limit < 0:
                    sys.exit(f"line {number}: state {args[0]} never reached")
                gen.clock()
        elif word == "wait_window":
            # until two more windows of the named average have completed
            average = gen.model.jitter if args[0] == "jitter" else gen.model.margin
            target = average.windows + 2
            limit = int(opts.get("max", "300000"))
            while average.windows < target:
                gen.clock()
                limit -= 1
                if limit < 0:
                    sys.exit(f"line {number}: no window completed")
            gen.idle(4)
        elif word == "read_setup_at_last":
            # a window read whose setup phase is the clock of the last capture write
            limit = 20000
            cap = gen.model.capture
            while not (cap.state == TRIGGERED and cap.post_left == 0 and cap.waiting is not None):
                gen.clock()
                limit -= 1
                if limit < 0:
                    sys.exit(f"line {number}: last capture write never reached")
            gen.idle(int(opts.get("offset", "0")))
            gen.transfer(WINDOW + 4 * int(opts.get("word", "0")), 0)
        elif word == "reset":
            clocks = int(args[0]) if args else 2
            for _ in range(clocks - 1):
                gen.clock(rst_n=0)
            if "access_first" in flags:
                # setup phase in the last reset clock, access in the first clock after it
                addr = register_address(opts.get("addr", "CAP_STATUS"))
                write = 1 if "data" in opts else 0
                data = parse_value(opts.get("data", "0"))
                gen.clock(rst_n=0, setup=1, addr=addr, write=write, wdata=data, strb=0xF)
                gen.clock(access=1, addr=addr, write=write, wdata=data, strb=0xF)
                gen.idle(1)
            else:
                gen.clock(rst_n=0)
        else:
            sys.exit(f"line {number}: unknown command {word}")
    gen.idle(8)
    return gen


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", type=Path)
    parser.add_argument("out_dir", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--bin-width", type=int, default=32, help="width of the histogram bins")
    args = parser.parse_args()
    gen = expand_case(args.case.read_text().splitlines(), args.seed, args.bin_width)
    write_vectors(args.out_dir, gen.stim, gen.expect)
    print(f"{args.case.name}: {len(gen.stim)} clocks")
    return 0


if __name__ == "__main__":
    sys.exit(main())
