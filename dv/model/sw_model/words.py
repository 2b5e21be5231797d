"""Python images of the packed word structures of sw_pkg.sv."""

from dataclasses import dataclass, field

LANES = 4
SAMPLE_W = 10
INDEX_W = 16


def _signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class Packed:
    """pack() and unpack() from LAYOUT, listed from the MSB down as in the SV struct."""

    LAYOUT = ()

    def pack(self):
        value = 0
        for name, width, kind in self.LAYOUT:
            item = getattr(self, name)
            value <<= _width(width, kind)
            if isinstance(kind, type):
                value |= item.pack()
            elif kind in ("s4", "u4"):
                lanes = 0
                for lane in range(LANES):
                    lanes |= (int(item[lane]) & ((1 << width) - 1)) << (lane * width)
                value |= lanes
            else:
                value |= int(item) & ((1 << width) - 1)
        return value

    @classmethod
    def unpack(cls, value):
        items = {}
        for name, width, kind in reversed(cls.LAYOUT):
            size = _width(width, kind)
            part = value & ((1 << size) - 1)
            value >>= size
            if isinstance(kind, type):
                items[name] = kind.unpack(part)
            elif kind in ("s4", "u4"):
                lanes = [(part >> (lane * width)) & ((1 << width) - 1) for lane in range(LANES)]
                items[name] = tuple(_signed(v, width) if kind == "s4" else v for v in lanes)
            elif kind == "s":
                items[name] = _signed(part, width)
            else:
                items[name] = part
        return cls(**items)

    @classmethod
    def width(cls):
        return sum(_width(w, k) for _, w, k in cls.LAYOUT)


def _width(width, kind):
    if isinstance(kind, type):
        return kind.width()
    return width * LANES if kind in ("s4", "u4") else width


@dataclass(slots=True)
class AdcWord(Packed):
    valid: int = 0
    code: tuple = (0, 0, 0, 0)
    LAYOUT = (("valid", 1, "u"), ("code", 8, "u4"))


@dataclass(slots=True)
class SampleWord(Packed):
    valid: int = 0
    sample: tuple = (0, 0, 0, 0)
    fresh: int = 0
    LAYOUT = (("valid", 1, "u"), ("sample", SAMPLE_W, "s4"), ("fresh", 4, "u"))


@dataclass(slots=True)
class SwitchTag(Packed):
    active: int = 0
    lane: int = 0
    mode: int = 0
    LAYOUT = (("active", 1, "u"), ("lane", 2, "u"), ("mode", 2, "u"))


@dataclass(slots=True)
class BitWord(Packed):
    valid: int = 0
    index: int = 0
    sample: tuple = (0, 0, 0, 0)
    defect: int = 0
    tag: SwitchTag = field(default_factory=SwitchTag)
    fresh: int = 0
    LAYOUT = (
        ("valid", 1, "u"),
        ("index", INDEX_W, "u"),
        ("sample", SAMPLE_W, "s4"),
        ("fresh", 4, "u"),
        ("defect", 4, "u"),
        ("tag", 0, SwitchTag),
    )


@dataclass(slots=True)
class DecisionWord(Packed):
    valid: int = 0
    index: int = 0
    sample: tuple = (0, 0, 0, 0)
    crossing: tuple = (0, 0, 0, 0)
    raw: int = 0
    bits: int = 0
    corrected: int = 0
    defect: int = 0
    tag: SwitchTag = field(default_factory=SwitchTag)
    LAYOUT = (
        ("valid", 1, "u"),
        ("index", INDEX_W, "u"),
        ("sample", SAMPLE_W, "s4"),
        ("crossing", SAMPLE_W, "s4"),
        ("raw", 4, "u"),
        ("bits", 4, "u"),
        ("corrected", 4, "u"),
        ("defect", 4, "u"),
        ("tag", 0, SwitchTag),
    )


@dataclass(slots=True)
class DetectWord(Packed):
    valid: int = 0
    index: int = 0
    bits: int = 0
    erase: int = 0
    tag: SwitchTag = field(default_factory=SwitchTag)
    LAYOUT = (
        ("valid", 1, "u"),
        ("index", INDEX_W, "u"),
        ("bits", 4, "u"),
        ("erase", 4, "u"),
        ("tag", 0, SwitchTag),
    )


@dataclass(slots=True)
class AxisUser(Packed):
    count: int = 0
    frame_error: int = 0
    discontinuity: int = 0
    slip: int = 0
    sync_found: int = 0
    frame_start: int = 0
    erase: int = 0
    LAYOUT = (
        ("count", 6, "u"),
        ("frame_error", 1, "u"),
        ("discontinuity", 1, "u"),
        ("slip", 1, "u"),
        ("sync_found", 1, "u"),
        ("frame_start", 1, "u"),
        ("erase", 32, "u"),
    )


@dataclass(slots=True)
class OutWord(Packed):
    last: int = 0
    user: AxisUser = field(default_factory=AxisUser)
    data: int = 0
    LAYOUT = (("last", 1, "u"), ("user", 0, AxisUser), ("data", 32, "u"))

    def expect_line(self):
        return f"{self.data:08x} {self.user.pack():011x} {self.last}"

    @classmethod
    def from_line(cls, line):
        data, user, last = line.split()[:3]
        return cls(last=int(last), user=AxisUser.unpack(int(user, 16)), data=int(data, 16))


@dataclass(slots=True)
class NcoCtrl(Packed):
    freq_valid: int = 0
    freq: int = 0
    kick_valid: int = 0
    kick: int = 0
    LAYOUT = (("freq_valid", 1, "u"), ("freq", 21, "s"), ("kick_valid", 1, "u"), ("kick", 22, "s"))


@dataclass(slots=True)
class SyncEvent(Packed):
    valid: int = 0
    index: int = 0
    distance: int = 0
    first: int = 0
    LAYOUT = (("valid", 1, "u"), ("index", INDEX_W, "u"), ("distance", INDEX_W, "u"), ("first", 1, "u"))


@dataclass(slots=True)
class SwitchReq(Packed):
    valid: int = 0
    index: int = 0
    mode: int = 0
    LAYOUT = (("valid", 1, "u"), ("index", INDEX_W, "u"), ("mode", 2, "u"))
