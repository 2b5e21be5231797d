#!/usr/bin/env python3
"""Lock time, slips, silent bit errors and erasures of an output stream against the truth."""

import argparse
import json
import os
import sys
from pathlib import Path

import numpy as np
from scipy import signal

from sw_model import channel, regs, top

WINDOW = 256
ALIGN_MIN = 64
SEARCH = 48
FIRST_SEARCH = 4096
CLEAN_MATCH = 0.9
DEFECT_GUARD = 600
RESUME_RUN = 256
# A silent failure window: this many unflagged errors within this many output bits. A case
# at a noise-limited operating point gives its own count (silent_burst in case.json).
SILENT_BURST = 4
SILENT_SPAN = 256
# Transmitted-bit index of the first unflagged wrong bits, kept in measure.json
SILENT_BITS_LISTED = 64
# Lock time: decision windows that match the transmitted bits at the final offset
ALIGNED_MATCH = 0.8
FINAL_TRIES = 16
TRACK, HOLD = 2, 3
INDEX_MASK = 0xFFFF


def defect_intervals(defect):
    """(first, last) channel bits of every run of defect bits in the truth."""
    flags = np.concatenate([[0], defect.astype(np.int8), [0]])
    edges = np.flatnonzero(np.diff(flags))
    return [(int(a), int(b) - 1) for a, b in zip(edges[::2], edges[1::2])]


def recovery(intervals, truth_index, erase, errors, changes):
    """Per defect: the bits from its end to the first unerased bit that begins a run of
    RESUME_RUN unerased bits, the unerased bits in error inside it, and the slips from
    its start to RESUME_RUN bits past the resume point."""
    keep = ~erase
    # Start of the unerased run that each output bit belongs to, and that run's length
    run_start = np.zeros(keep.size, dtype=np.int64)
    run_length = np.zeros(keep.size, dtype=np.int64)
    edges = np.flatnonzero(np.diff(np.concatenate([[0], keep.astype(np.int8), [0]])))
    for first, end in zip(edges[::2], edges[1::2]):
        run_start[first:end] = first
        run_length[first:end] = end - first
    results = []
    for first, last in intervals:
        inside = (truth_index >= first) & (truth_index <= last)
        after = np.flatnonzero((truth_index > last) & keep
                               & ((run_length >= RESUME_RUN) | (run_start + run_length == keep.size)))
        resume = int(truth_index[after[0]] - last - 1) if after.size else None
        begin = int(np.argmax(truth_index >= first)) if (truth_index >= first).any() else keep.size
        stop = after[0] + RESUME_RUN if after.size else keep.size
        results.append({
            "first": first,
            "last": last,
            "resume_bits": resume,
            "silent_errors": int(np.count_nonzero(errors & keep & inside)),
            "slips": len([c for c in changes if begin <= c[0] < stop]),
        })
    return results


def output_bits(beats):
    """Transitions and erasures of every output bit in order, and the beat of each bit."""
    data, erase, beat_of = [], [], []
    for number, word in enumerate(beats):
        count = word.user.count if word.last else 32
        count = 32 if count == 0 else count
        for position in range(count):
            data.append((word.data >> position) & 1)
            erase.append((word.user.erase >> position) & 1)
            beat_of.append(number)
    return np.array(data, dtype=np.int8), np.array(erase, dtype=bool), np.array(beat_of, dtype=np.int64)


def flagged_frames(beats):
    """Per output bit, whether its packet ends in a word with frame_error. The ECC treats
    such a frame as erased."""
    flagged, packet = [], []
    for word in beats:
        count = word.user.count if word.last else 32
        packet.append(32 if count == 0 else count)
        if word.last:
            flagged += [bool(word.user.frame_error)] * sum(packet)
            packet = []
    flagged += [False] * sum(packet)
    return np.array(flagged, dtype=bool)


def silent_windows(errors, burst=SILENT_BURST):
    """Disjoint stretches of SILENT_SPAN output bits that start at an unflagged error and
    hold at least burst of them."""
    positions = np.flatnonzero(errors)
    windows = []
    k = 0
    while k < positions.size:
        inside = np.searchsorted(positions, positions[k] + SILENT_SPAN) - k
        if inside >= burst:
            windows.append((int(positions[k]), int(inside)))
            k += inside
        else:
            k += 1
    return windows


def best_offset(truth, data, keep, first, size, low, high):
    """Offset d in [low, high] that makes data[k] match truth[k + d] most often."""
    x = np.where(keep[first : first + size], 2 * data[first : first + size] - 1, 0).astype(float)
    lo = max(first + low, 0)
    hi = min(first + size + high, truth.size)
    if hi - lo < size or not x.any():
        return None, 0.0
    y = 2.0 * truth[lo:hi] - 1.0
    corr = signal.correlate(y, x, mode="valid", method="fft")
    best = int(np.argmax(corr))
    matched = (corr[best] + np.count_nonzero(x)) / 2.0
    return lo + best - first, matched / np.count_nonzero(x)


def mismatches(truth, data, keep, first, size, offset):
    k = np.arange(first, first + size)
    t = k + offset
    valid = keep[first : first + size] & (t >= 0) & (t < truth.size)
    wrong = np.zeros(size, dtype=bool)
    wrong[valid] = data[k[valid]] != truth[t[valid]]
    return wrong


def lock_time(nrz, decisions, defect):
    """Channel bit from which the timing loop stays in TRACK or HOLD and the decided NRZ bits
    at the framer input stay aligned with the transmitted ones, or None. Windows near a
    defect are not judged."""
    if not decisions:
        return None
    table = np.array(decisions, dtype=np.int64)
    index, state, bits = table[:, 0], table[:, 1], table[:, 2]
    data = ((bits[:, None] >> np.arange(4)) & 1).astype(np.int8).ravel()

    # The index restarts at a reset or a command switch, and so does the lock
    breaks = np.flatnonzero(((index[1:] - index[:-1]) & INDEX_MASK) != 4) + 1
    start = 4 * int(breaks[-1]) if breaks.size else 0
    outside = np.flatnonzero((state != TRACK) & (state != HOLD))
    track_from = max(start, 4 * (int(outside[-1]) + 1) if outside.size else 0)

    near = np.zeros(nrz.size, dtype=bool)
    if defect.any():
        near = np.convolve(defect.astype(int), np.ones(2 * DEFECT_GUARD + 1, dtype=int),
                           mode="same")[: nrz.size] > 0
    keep = np.ones(data.size, dtype=bool)
    firsts = list(range(start, data.size - WINDOW + 1, WINDOW))

    # Final offset and polarity from the last windows that match anywhere in the stream
    offset = None
    for first in firsts[::-1][:FINAL_TRIES]:
        for candidate in (data, 1 - data):
            found, score = best_offset(nrz, candidate, keep, first, WINDOW, -first, nrz.size)
            if found is not None and score >= ALIGNED_MATCH:
                offset, data = found, candidate
                break
        if offset is not None:
            break
    if offset is None:
        return None

    aligned_from = start
    judged = False
    for first in firsts:
        low, high = first + offset, first + offset + WINDOW
        if low < 0 or high > nrz.size or near[max(low, 0) : high].any():
            continue
        judged = True
        found, _ = best_offset(nrz, data, keep, first, WINDOW, offset - SEARCH, offset + SEARCH)
        match = 1.0 - mismatches(nrz, data, keep, first, WINDOW, offset).mean()
        if found != offset or match < ALIGNED_MATCH:
            aligned_from = first + WINDOW
    lock = max(track_from, aligned_from)
    if not judged or lock >= data.size - WINDOW:
        return None
    return int(lock + offset)


def measure(truth, beats, sampled_bits=None, decisions=None, burst=SILENT_BURST):
    transitions = truth["transitions"].astype(np.int8)
    if sampled_bits is not None:
        transitions = transitions[:sampled_bits]
    data, bit_erase, _ = output_bits(beats)
    frame_flagged = flagged_frames(beats)
    erase = bit_erase | frame_flagged
    keep = ~erase
    result = {"output_bits": int(data.size), "erased_fraction": float(erase.mean()) if data.size else 1.0,
              "frame_error_bits": int(np.count_nonzero(frame_flagged))}

    # A frame whose tlast word has not left by the end of the stream has no verdict yet, and
    # the ECC holds a frame until its tlast word, so its bits are aligned but not judged.
    # An open packet that is no frame is judged, because the framer erases it whole.
    _, _, beat_of = output_bits(beats)
    lasts = [n for n, word in enumerate(beats) if word.last]
    tail = lasts[-1] + 1 if lasts else 0
    open_from = int(np.searchsorted(beat_of, tail)) \
        if tail < len(beats) and beats[tail].user.frame_start else data.size
    judged = np.arange(data.size) < open_from
    result["open_bits"] = int(np.count_nonzero(keep & ~judged))

    # Follow the alignment window by window. Words were lost before a word flagged as a
    # discontinuity, so the alignment is searched afresh there and the jump is no slip.
    restarts = [0] + [
        int(np.searchsorted(beat_of, number))
        for number, word in enumerate(beats)
        if word.user.discontinuity and number > 0
    ]
    offsets = np.full(data.size, np.iinfo(np.int64).min, dtype=np.int64)
    errors = np.zeros(data.size, dtype=bool)
    changes = []
    offset = None
    for begin, end in zip(restarts, restarts[1:] + [data.size]):
        offset = None
        for first in range(begin, end, WINDOW):
            size = min(WINDOW, end - first)
            if np.count_nonzero(keep[first : first + size]) < max(size // 4, 1):
                continue
            # A few bits at the end of a stretch match some other offset by chance, so a window
            # shorter than ALIGN_MIN keeps the alignment it has and counts its mismatches
            if offset is not None and size < ALIGN_MIN:
                errors[first : first + size] = mismatches(transitions, data, keep, first, size, offset)
                offsets[first : first + size] = offset
                continue
            low, high = (-FIRST_SEARCH, FIRST_SEARCH) if offset is None else (offset - SEARCH, offset + SEARCH)
            found, score = best_offset(transitions, data, keep, first, size, low, high)
            if found is None:
                continue
            if offset is not None and found != offset and score >= CLEAN_MATCH:
                back = max(begin, first - WINDOW)
                span = first + size - back
                before = mismatches(transitions, data, keep, back, span, offset)
                after = mismatches(transitions, data, keep, back, span, found)
                cost = np.concatenate([[0], np.cumsum(before)]) + np.concatenate(
                    [np.cumsum(after[::-1])[::-1], [0]]
                )
                split = int(np.argmin(cost))
                errors[back : back + split] = before[:split]
                errors[back + split : first + size] = after[split:]
                offsets[back : back + split] = offset
                offsets[back + split : first + size] = found
                changes.append((back + split, offset, found))
                offset = found
                continue
            if offset is None:
                if score < CLEAN_MATCH:
                    continue
                offset = found
            errors[first : first + size] = mismatches(transitions, data, keep, first, size, offset)
            offsets[first : first + size] = offset

    # Short stretches between aligned windows take the alignment of their neighbours
    missing = offsets == np.iinfo(np.int64).min
    if (~missing).any() and missing.any():
        known = np.flatnonzero(~missing)
        gaps = np.flatnonzero(missing)
        after = known[np.clip(np.searchsorted(known, gaps), 0, known.size - 1)]
        before = known[np.clip(np.searchsorted(known, gaps) - 1, 0, known.size - 1)]
        # A stretch stays with the neighbour on its own side of a discontinuity, and
        # otherwise with the nearer one. Taking the next aligned window alone hands the
        # last unerased bits before a long erased stretch the alignment found after it.
        segment = np.searchsorted(restarts, np.arange(data.size), side="right")
        use_before = (np.abs(gaps - before) <= np.abs(after - gaps)) | (segment[after] != segment[gaps])
        use_before &= segment[before] == segment[gaps]
        offsets[gaps] = np.where(use_before, offsets[before], offsets[after])
        for position in np.flatnonzero(missing & keep):
            errors[position : position + 1] = mismatches(transitions, data, keep, position, 1, offsets[position])

    aligned = offsets != np.iinfo(np.int64).min
    truth_index = np.where(aligned, np.arange(data.size) + offsets, -1)

    # Erasures inside a defect and its guards are expected
    expected = np.zeros(data.size, dtype=bool)
    defect = truth["defect"]
    if defect.any():
        near = np.convolve(defect.astype(int), np.ones(2 * DEFECT_GUARD + 1, dtype=int), mode="same") > 0
        inside = (truth_index >= 0) & (truth_index < near.size)
        expected[inside] = near[truth_index[inside]]
    # The bits the framer fills after an early sync are erased by rule, in the slipped frame's last word
    slipped = np.array([bool(word.user.slip) for word in beats] + [False], dtype=bool)
    expected |= slipped[beat_of] if data.size else expected
    # A frame_error packet's unerased bits do not delay the lock, but its erased bits count
    # like any other, so an erased relock inside such a frame still ends before the lock
    expected |= frame_flagged & ~bit_erase
    unexpected = erase & ~expected
    late = np.flatnonzero(unexpected)
    lock_position = int(late[-1]) + 1 if late.size else 0
    locked = lock_position < data.size and aligned[lock_position:].any()
    if locked:
        first_aligned = lock_position + int(np.argmax(aligned[lock_position:]))
        result["first_unflagged_bits"] = int(truth_index[first_aligned])
    else:
        result["first_unflagged_bits"] = None
    nrz = truth["nrz"] if "nrz" in truth else np.cumsum(truth["transitions"]) & 1
    result["lock_bits"] = lock_time(np.asarray(nrz, dtype=np.int8)[: transitions.size], decisions,
                                    truth["defect"][: transitions.size])

    # An offset change across a loss of frame lock is a new framing, not a slip. The frame in
    # progress closed with frame_error, the framer started again from an unframed packet,
    # and the frames on either side are judged by misframed_unflagged.
    packet_beats = [0] + [n + 1 for n in lasts if n + 1 < len(beats)]
    unframed = [int(np.searchsorted(beat_of, n)) for n in packet_beats if not beats[n].user.frame_start]
    unflagged = np.flatnonzero(keep)

    def reframed(position):
        before = unflagged[unflagged < position]
        after = unflagged[unflagged >= position]
        return before.size > 0 and after.size > 0 and any(before[-1] < start < after[0] for start in unframed)

    result["slips"] = len([c for c in changes if c[0] >= lock_position and not reframed(c[0])])
    result["alignment_changes"] = [(int(p), int(a), int(b)) for p, a, b in changes]
    # A non-erased bit that never lines up with the truth cannot be trusted either
    errors &= judged
    result["unaligned_bits"] = int(np.count_nonzero(keep & ~aligned & judged))
    result["silent_errors"] = int(np.count_nonzero(errors & keep)) + result["unaligned_bits"]
    wrong = np.flatnonzero(errors & keep)[:SILENT_BITS_LISTED]
    result["silent_error_bits"] = [int(truth_index[k]) for k in wrong]
    after = slice(lock_position, data.size)
    result["erased_after_lock"] = float(erase[after].mean()) if lock_position < data.size else 1.0

    # Defect recovery, judged by the worst defect of the stream
    defects = recovery(defect_intervals(defect), truth_index, erase, errors, changes)
    result["defects"] = defects
    if defects:
        resumes = [d["resume_bits"] for d in defects]
        result["defect_resume_bits"] = None if None in resumes else max(resumes)
        result["defect_silent_errors"] = sum(d["silent_errors"] for d in defects)
        result["defect_slips"] = sum(d["slips"] for d in defects)
        result["defect_length"] = max(d["last"] - d["first"] + 1 for d in defects)
        result["defect_resume_last_bits"] = defects[-1]["resume_bits"]

    # DC content of the unerased output after lock against that of the transmitted bits
    if lock_position < data.size:
        level = np.cumsum(data[lock_position:]) & 1
        sent = np.cumsum(transitions) & 1
        output_dc = abs(float(level[keep[lock_position:]].mean()) - 0.5) if keep[lock_position:].any() else 0.5
        result["dc_excess"] = max(output_dc - abs(float(sent.mean()) - 0.5), 0.0)

    # Frames whose first bit is not a transmitted frame start
    starts = set(int(k) for k in truth["frame_start"])
    firsts = np.searchsorted(beat_of, [n for n, word in enumerate(beats) if word.user.frame_start])
    firsts = firsts[firsts < open_from]
    placed = [int(truth_index[k]) for k in firsts if aligned[k]]
    result["frames"] = len(placed)
    result["misframed"] = sum(1 for k in placed if k not in starts)

    # Silent failures: a slip, a misframed frame that leaves any bit unflagged, or a window
    # of unflagged errors too dense for the detector's own noise
    ends = [int(np.searchsorted(beat_of, lasts[int(np.searchsorted(lasts, beat_of[k]))] + 1))
            if k < data.size and np.searchsorted(lasts, beat_of[k]) < len(lasts) else data.size
            for k in firsts]
    # A frame with unerased bits is misframed when it starts off a transmitted frame start
    # or closes in the wrong place: an unerased bit of it belongs to the next transmitted
    # frame, or it ends before its transmitted frame does without the slip flag.
    sent_starts = np.sort(truth["frame_start"])
    sent_frame = np.searchsorted(sent_starts, truth_index, side="right")

    def misframed_bits(k, end):
        if not keep[k:end].any():
            return False
        if int(truth_index[k]) not in starts:
            return True
        unerased = keep[k:end] & aligned[k:end]
        if np.any(sent_frame[k:end][unerased] != sent_frame[k]):
            return True
        following = sent_starts[sent_frame[k]] if sent_frame[k] < sent_starts.size else None
        if following is None or following >= transitions.size or slipped[beat_of[end - 1]] \
                or not aligned[end - 1]:
            return False
        return bool(truth_index[end - 1] + 1 != following)

    result["misframed_unflagged"] = sum(
        1 for k, end in zip(firsts, ends) if k < data.size and aligned[k] and misframed_bits(k, end))
    windows = silent_windows(errors & keep, burst)
    result["silent_windows"] = len(windows)
    result["silent_window_starts"] = [position for position, _ in windows]
    result["silent_failures"] = result["slips"] + result["misframed_unflagged"] + len(windows)
    return result


TARGET_TEXT = {
    "lock_bits": "bits to lock",
    "first_unflagged_bits": "bits to the first unflagged output bit",
    "slips": "slips after lock",
    "silent_errors": "silent bit errors",
    "misframed": "frames off the transmitted frame start",
    "misframed_unflagged": "frames off a transmitted frame with unflagged bits",
    "silent_windows": "windows of unflagged errors",
    "silent_failures": "silent failures",
    "defect_resume_bits": "bits from a defect's end to unerased output",
    "defect_silent_errors": "unerased bit errors inside a defect",
    "defect_slips": "slips across a defect",
    "defect_resume_last_bits": "bits from the last defect's end to unerased output",
    "baseline_error": "baseline distance in sample units from its level after settling",
    "dc_excess": "DC content of the output above that of the transmitted bits",
    "relock_bits": "bits from the DC step to the lock",
    "step_lock_bits": "bits to lock before the DC step",
    "lock_losses": "losses of lock",
    "defect_starts": "defects counted (CNT_DEFECT)",
    "defect_start_irq": "IRQ_STATUS.DEFECT_START",
}


def missed(result, targets):
    """Names of the targets that the result misses. A figure that was not found misses."""
    return [name for name, limit in targets.items()
            if result.get(name) is None or result[name] > limit]


def check(result, targets):
    return [f"{TARGET_TEXT.get(name, name)} {result.get(name)} above {targets[name]}"
            for name in missed(result, targets)]


def write_verdict(step, failed):
    """Add one line to the running test's verdict file for run_suite.sh: the step, PASS or
    FAIL, and the name of every check it failed. Outside the suite nothing is written."""
    folder, test = os.environ.get("VERDICT_DIR"), os.environ.get("TEST_NAME")
    if not folder or not test:
        return
    Path(folder).mkdir(parents=True, exist_ok=True)
    with open(Path(folder) / f"{test}.verdict", "a") as out:
        out.write(f"{step} FAIL {' '.join(failed)}\n" if failed else f"{step} PASS\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case directory with truth.txt and case.json")
    parser.add_argument("--beats", help="beats to measure (default expect.txt of the case)")
    args = parser.parse_args()

    case = Path(args.case)
    info = json.loads((case / "case.json").read_text())
    truth = channel.read_truth(case / "truth.txt")
    beats = top.read_expect(args.beats or case / "expect.txt")
    decisions = case / "decisions.txt"
    result = measure(truth, beats, info.get("sampled_bits"),
                     top.read_decisions(decisions) if decisions.exists() else None,
                     info.get("silent_burst", SILENT_BURST))
    # A lock kept through the step counts as 0
    if "dc_step" in info:
        lock = result["lock_bits"]
        step = info["dc_step"]["bit"]
        result["relock_bits"] = None if lock is None else max(lock - step, 0)
        if decisions.exists():
            # The word index wraps at 2^16, so a step past bit 65,535 is found by position
            table = top.read_decisions(decisions)
            position, before = table[0][0] if table else 0, []
            for previous, item in zip([None] + table[:-1], table):
                if previous is not None:
                    position += (item[0] - previous[0]) & INDEX_MASK
                if position < step:
                    before.append(item)
            nrz = truth["nrz"] if "nrz" in truth else np.cumsum(truth["transitions"]) & 1
            result["step_lock_bits"] = lock_time(np.asarray(nrz, dtype=np.int8)[:step], before,
                                                 truth["defect"][:step])
    if "baseline" in info:
        result["baseline_error"] = info["baseline"]["error"]
    # The final register reads, which the testbench has checked against the RTL
    reads = case / "reads.txt"
    if reads.exists():
        for line in reads.read_text().split("\n"):
            fields = line.split()
            if len(fields) < 3 or fields[0] != "READ":
                continue
            address, value = int(fields[1], 16), int(fields[2], 16)
            if address == regs.GLOBALS["CNT_LOCK_LOST"]:
                result["lock_losses"] = value
            elif address == regs.GLOBALS["CNT_DEFECT"]:
                result["defect_starts"] = value
            elif address == regs.GLOBALS["IRQ_STATUS"]:
                result["defect_start_irq"] = (value >> regs.IRQ_BITS["defect_start"]) & 1
    targets = info.get("targets", {})
    failures = check(result, targets)

    print(f"case {case.name} row {info.get('row')} scenario {info.get('scenario')}")
    for key in ("output_bits", "lock_bits", "first_unflagged_bits", "slips", "silent_errors", "unaligned_bits",
                "open_bits", "erased_fraction", "erased_after_lock", "frames", "misframed",
                "misframed_unflagged", "frame_error_bits", "silent_windows", "silent_failures",
                "defect_length", "defect_resume_bits", "defect_silent_errors", "defect_slips",
                "defect_resume_last_bits", "baseline_error", "dc_excess", "relock_bits",
                "step_lock_bits", "lock_losses", "defect_starts", "defect_start_irq"):
        if key in result:
            print(f"  {key:20} {result[key]}")
    (case / "measure.json").write_text(json.dumps(result, indent=1) + "\n")
    write_verdict("measure", missed(result, targets))
    for failure in failures:
        print(f"  FAIL {failure}")
    print(f"{'FAIL' if failures else 'PASS'} measure {case.name}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
