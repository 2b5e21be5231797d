"""Damage to the recorded bits: a broken sync and one-bit slips on the disc."""

import argparse
import itertools
import json
import sys
from pathlib import Path

import numpy as np

from . import channel, top
from .formats import FORMATS

KINDS = ("sync_miss", "slip_early", "slip_late")

# A damaged sync must stay this far from a match at every shift this close to its place
ALIAS_SHIFTS = 16
MARGIN = 2

# The defect-recovery target of the requirements, for a dropout of up to 500 bits
DEFECT_TARGETS = {"defect_slips": 0, "defect_resume_bits": 300, "defect_silent_errors": 0,
                  "silent_errors": 0}
DEFECT_MAX_BITS = 500

TARGETS = {
    "sync_miss": {"slips": 0, "silent_errors": 0, "misframed": 0},
    "slip_early": {"slips": 1, "silent_errors": 0, "misframed": 0},
    "slip_late": {"slips": 1, "silent_errors": 0, "misframed": 0},
}


def sync_distance(fmt, transitions, start):
    pattern = np.array([int(c) for c in fmt.sync], dtype=np.uint8)
    if start < 0 or start + pattern.size > transitions.size:
        return pattern.size
    return int(np.count_nonzero(transitions[start : start + pattern.size] != pattern))


def legal_runs(fmt, transitions, first, last):
    """Every run that starts inside [first, last] lies within the row's limits. The sync's
    own long runs count as legal."""
    longest = max(fmt.run_max, max(fmt.sync_runs))
    edges = np.flatnonzero(transitions)
    runs = np.diff(edges)[(edges[:-1] >= first) & (edges[:-1] <= last)]
    return bool(np.all((runs >= fmt.run_min) & (runs <= longest)))


def break_sync(fmt, transitions, start):
    """Move one or two edges of the sync at start by one bit, so that it no longer
    matches within the tolerance near its place. The first edge stays, so the frame
    start is unchanged. Returns the damaged copy."""
    edges = [start + i for i, c in enumerate(fmt.sync[: fmt.sync_span + 1]) if c == "1"][1:]
    moves = [(edge, step) for edge in edges for step in (-1, 1)]
    candidates = [(move,) for move in moves] + [
        pair for pair in itertools.combinations(moves, 2) if pair[0][0] != pair[1][0]
    ]
    following = np.flatnonzero(transitions[start + fmt.sync_span + 1 :])
    check_end = start + fmt.sync_span + 1 + (int(following[0]) if following.size else 0)

    # Aliases of the sync that the data already had are left alone
    shifts = [0] + [
        shift
        for shift in range(-ALIAS_SHIFTS, ALIAS_SHIFTS + 1)
        if sync_distance(fmt, transitions, start + shift) > fmt.tolerance
    ]

    best, best_score = None, 0
    for candidate in candidates:
        damaged = transitions.copy()
        for edge, step in candidate:
            damaged[edge] = 0
        for edge, step in candidate:
            damaged[edge + step] = 1
        if np.count_nonzero(damaged) != np.count_nonzero(transitions):
            continue
        if not legal_runs(fmt, damaged, start - fmt.run_max - 4, check_end):
            continue
        score = min(sync_distance(fmt, damaged, start + shift) for shift in shifts) - fmt.tolerance
        if score > best_score:
            best, best_score = damaged, score
        if best_score >= MARGIN:
            break
    if best is None:
        raise ValueError(f"no legal edge move breaks the sync at bit {start}")
    return best


def slip_bit(fmt, transitions, starts, start, change):
    """Add (change = 1) or remove (change = -1) one bit of a data run near the middle of
    the frame at start. Returns the new transitions, frame starts and the bit position."""
    data_first = start + fmt.sync_span + 1
    data_last = start + fmt.frame_len - 1
    edges = np.flatnonzero(transitions)
    inside = edges[(edges >= data_first) & (edges < data_last)]
    middle = start + fmt.frame_len // 2
    order = inside[np.argsort(np.abs(inside - middle), kind="stable")]
    for edge in order:
        following = edges[edges > edge]
        if not following.size or following[0] >= data_last:
            continue
        length = int(following[0] - edge)
        if (change > 0 and length < fmt.run_max) or (change < 0 and length > fmt.run_min):
            position = int(edge) + 1
            break
    else:
        raise ValueError(f"no data run in the frame at bit {start} can change length")

    if change > 0:
        transitions = np.insert(transitions, position, 0)
    else:
        transitions = np.delete(transitions, position)
    starts = starts + change * (starts > position)
    return transitions, starts, position


def generate_with(framed_bits, record, row, bits, seed, **impairments):
    """One channel stream with the generator's framed bits taken from framed_bits. The
    generator has no hook between its framed bits and the optics, so we swap its
    framed_bits for this one call, and its random draws stay as they were."""
    original = channel.framed_bits
    channel.framed_bits = framed_bits
    try:
        chan = channel.generate(row, bits, seed, **impairments)
    finally:
        channel.framed_bits = original
    chan.params["damage"] = record
    return chan


def generate(kind, row, bits, seed, after_bit, **impairments):
    """channel.generate with the frame that starts first at or after after_bit damaged.
    The damage is made to the recorded transitions before the optics, so the ADC stream,
    chan.transitions, chan.nrz and chan.frame_start all show it."""
    if kind not in KINDS:
        raise ValueError(f"unknown damage {kind}")
    if impairments.get("switch") is not None:
        raise ValueError("damage and a row switch cannot be combined")
    fmt = FORMATS[row]
    record = {}
    original = channel.framed_bits

    def damaged_bits(fmt_used, rng, total, *args, **kwargs):
        # One spare bit lets a removed bit leave the stream at full length
        transitions, starts = original(fmt_used, rng, total + 1, *args, **kwargs)
        frame = int(starts[starts >= after_bit][0])
        if kind == "sync_miss":
            transitions = break_sync(fmt, transitions, frame)
            position = frame
        else:
            change = -1 if kind == "slip_early" else 1
            transitions, starts, position = slip_bit(fmt, transitions, starts, frame, change)
        record.update(kind=kind, frame=frame, bit=position)
        return transitions[:total], starts[starts < total]

    return generate_with(damaged_bits, record, row, bits, seed, **impairments)


def break_syncs(row, bits, seed, after_bit, count, **impairments):
    """channel.generate with the syncs of count frames in a row broken, from the first frame
    start at or after after_bit."""
    fmt = FORMATS[row]
    record = {}
    original = channel.framed_bits

    def damaged_bits(fmt_used, rng, total, *args, **kwargs):
        transitions, starts = original(fmt_used, rng, total, *args, **kwargs)
        frames = [int(start) for start in starts[starts >= after_bit][:count]]
        for frame in frames:
            transitions = break_sync(fmt, transitions, frame)
        record.update(kind="syncs_missed", frames=frames, bit=frames[-1])
        return transitions, starts

    return generate_with(damaged_bits, record, row, bits, seed, **impairments)


def set_run(fmt, transitions, start, length, backward=False):
    """Make the data run that starts at the edge at start (or, backward, ends at it) exactly
    length bits, by moving edges inside the runs that follow (or precede) it. The runs
    taken up keep their total, and what they leave is split into legal runs below 11T."""
    edges = np.flatnonzero(transitions)
    if backward:
        taken = edges[edges < start][::-1]
        distances = start - taken
    else:
        taken = edges[edges > start]
        distances = taken - start
    longest = min(fmt.run_max, 10)
    total = next(int(d) for d in distances if d >= length + fmt.run_min)
    rest = total - length
    pieces = [rest] if rest <= longest else [rest // 2, rest - rest // 2]
    changed = transitions.copy()
    span = slice(start - total + 1, start) if backward else slice(start + 1, start + total)
    changed[span] = 0
    position = start
    for piece in [length] + pieces[:-1]:
        position += -piece if backward else piece
        changed[position] = 1
    return changed


def reframe(row, bits, seed, after_bit, changes, **impairments):
    """channel.generate with frames made longer or shorter on the disc. changes holds
    (frame, bits, run) per frame, frame counted from the first frame start at or after
    after_bit. Data bits are added or removed near the frame's middle, one at a time as
    in the slip streams. run "last" then makes the frame's last data run 11T, and run
    "next" the first data run of the frame after it, so that the sync's neighbour match
    falls where the changed frame should have ended."""
    fmt = FORMATS[row]
    record = {}
    original = channel.framed_bits

    def changed_bits(fmt_used, rng, total, *args, **kwargs):
        spare = sum(max(-change, 0) for _, change, _ in changes)
        transitions, starts = original(fmt_used, rng, total + spare, *args, **kwargs)
        first = int(np.searchsorted(starts, after_bit))
        frames = []
        for offset, change, run in changes:
            frame = int(starts[first + offset])
            for _ in range(abs(change)):
                transitions, starts, _ = slip_bit(fmt, transitions, starts, frame,
                                                  1 if change > 0 else -1)
            if run == "last":
                transitions = set_run(fmt, transitions, int(starts[first + offset + 1]), 11,
                                      backward=True)
            elif run == "next":
                following = int(starts[first + offset + 1])
                transitions = set_run(fmt, transitions, following + fmt.sync_span, 11)
            frames.append({"frame": frame, "change": change, "run": run})
        record.update(kind="reframe", frames=frames)
        return transitions[:total], starts[starts < total]

    return generate_with(changed_bits, record, row, bits, seed, **impairments)


def defect_at_sync(row, bits, seed, after_bit, length, offset=0, kind="dropout", **impairments):
    """channel.generate with one defect of length bits that starts offset bits after the
    first frame start at or after after_bit, so an offset below the sync length starts it
    inside the sync. Defects draw nothing from the generator's random stream, so the data
    and noise are those of the same stream without the defect."""
    if impairments.get("defects"):
        raise ValueError("the defect is placed here, give no other")
    plain = channel.generate(row, bits, seed, **impairments)
    frame = int(plain.frame_start[plain.frame_start >= after_bit][0])
    chan = channel.generate(row, bits, seed, defects=[(kind, frame + offset, length)], **impairments)
    chan.params["damage"] = {"kind": kind, "frame": frame, "bit": frame + offset, "length": length}
    return chan


def false_match(row, bits, seed, track_bit, after=400, **impairments):
    """channel.generate with an exact copy of the sync placed in the data after track_bit,
    so that it is the first match that the framer sees in TRACK. Real syncs from 400 bits
    before track_bit up to the copy are broken, and the copy keeps clear of every other
    sync by twice its length, so the neighbour rule does not drop it."""
    fmt = FORMATS[row]
    pattern = np.array([int(c) for c in fmt.sync], dtype=np.uint8)
    record = {}
    original = channel.framed_bits

    def copied_bits(fmt_used, rng, total, *args, **kwargs):
        transitions, starts = original(fmt_used, rng, total, *args, **kwargs)
        edges = np.flatnonzero(transitions)
        for position in edges[edges >= track_bit + after]:
            end = position + pattern.size - 1
            following = edges[edges > end]
            if not following.size or end + fmt.run_max + 1 >= total:
                break
            if np.any(np.abs(starts - position) < 2 * pattern.size):
                continue
            trial = transitions.copy()
            trial[position : end + 1] = pattern
            if legal_runs(fmt, trial, position - fmt.run_max - 1, end + fmt.run_max + 1):
                for start in starts[(starts >= track_bit - after) & (starts < position)]:
                    trial = break_sync(fmt, trial, int(start))
                record.update(kind="false_match", bit=int(position),
                              broken=[int(x) for x in starts[(starts >= track_bit - after)
                                                             & (starts < position)]])
                return trial, starts
        raise ValueError(f"no place for a copy of the sync after bit {track_bit}")

    return generate_with(copied_bits, record, row, bits, seed, **impairments)


def check_case(directory):
    """The model's beats hold the damage: one slipped frame for a slip, one inserted frame
    start and no slip for a missed sync. Returns a list of failures."""
    directory = Path(directory)
    info = json.loads((directory / "case.json").read_text())
    kind = info["channel"]["damage"]["kind"]
    beats = top.read_expect(directory / "expect.txt")
    slipped = sum(1 for word in beats if word.user.slip)
    inserted = sum(1 for word in beats if word.user.frame_start and not word.user.sync_found)
    wanted = (0, 1) if kind == "sync_miss" else (1, 0)
    failures = []
    if (slipped, inserted) != wanted:
        failures.append(f"{kind}: {slipped} slipped frames and {inserted} inserted frame "
                        f"starts, expected {wanted[0]} and {wanted[1]}")
    return failures


def main():
    parser = argparse.ArgumentParser(description="check that a damaged case shows its damage")
    parser.add_argument("case")
    args = parser.parse_args()
    failures = check_case(args.case)
    for failure in failures:
        print(f"  FAIL {failure}")
    print(f"{'FAIL' if failures else 'PASS'} damage {Path(args.case).name}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
