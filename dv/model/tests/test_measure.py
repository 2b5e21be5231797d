"""Figures of measure.py on hand-made alignments."""

import numpy as np

import measure


def test_defect_intervals():
    defect = np.zeros(40, dtype=bool)
    defect[5:9] = True
    defect[39] = True
    assert measure.defect_intervals(defect) == [(5, 8), (39, 39)]


def test_recovery_of_one_dropout():
    # 2,000 output bits, one bit behind the truth after a slip at output bit 1,500
    size = 2000
    truth_index = np.arange(size) + 100
    truth_index[1500:] += 1
    erase = np.zeros(size, dtype=bool)
    erase[880:1190] = True  # dropout 1,000 to 1,199 plus guards, erasures end at 1,289
    erase[1300:1302] = True  # a short erased patch that does not count as resumed
    errors = np.zeros(size, dtype=bool)
    errors[[950, 1000, 1150]] = True  # truth 1,050 and 1,250 erased, truth 1,100 not
    erase[1000] = False
    changes = [(1500, 100, 101)]
    result = measure.recovery([(1000, 1199)], truth_index, erase, errors, changes)[0]
    assert result["resume_bits"] == 1302 + 100 - 1200
    assert result["silent_errors"] == 1
    assert result["slips"] == 1


def test_dropout_inside_sync_keeps_the_stream():
    """A dropout placed 10 bits into a sync changes neither the data nor the frame starts,
    and its truth interval is exactly the requested one."""
    from sw_model import channel, damage

    plain = channel.generate("DVD8", 12_000, 4, snr_db=30.0)
    chan = damage.defect_at_sync("DVD8", 12_000, 4, 6_000, 300, offset=10, snr_db=30.0)
    frame = chan.params["damage"]["frame"]
    assert frame in set(plain.frame_start.tolist()) and frame >= 6_000
    assert (chan.transitions == plain.transitions).all()
    assert measure.defect_intervals(chan.defect) == [(frame + 10, frame + 309)]


def test_lock_time_from_decisions():
    """The loop stays in TRACK from word 300 and the decisions are right from bit 2,048,
    two bits behind the truth and inverted. HOLD through the defect keeps the lock."""
    rng = np.random.default_rng(5)
    nrz = rng.integers(0, 2, 9000).astype(np.int8)
    defect = np.zeros(9000, dtype=bool)
    defect[6000:6200] = True
    decided = 1 - np.roll(nrz, -2)[:8000]
    decided[:2048] = rng.integers(0, 2, 2048)
    decided[6002:6202] = 0
    words = decided.reshape(-1, 4)
    states = [0] * 100 + [2] * 200 + [2] * 1200 + [3] * 60 + [2] * 440
    decisions = [(4 * k & 0xFFFF, states[k], int(sum(int(b) << n for n, b in enumerate(word))))
                 for k, word in enumerate(words)]
    assert measure.lock_time(nrz, decisions, defect) == 2048 + 2
    states[1800] = 4
    decisions[1800] = (decisions[1800][0], 4, decisions[1800][2])
    assert measure.lock_time(nrz, decisions, defect) == 4 * 1801 + 2


def test_silent_window_count_of_a_noise_limited_case():
    """Eight scattered errors in 256 bits are noise at an operating point but a loop fault
    at the default count, and sixteen are a fault either way."""
    errors = np.zeros(4096, dtype=bool)
    errors[100:356:32] = True
    errors[2000:2256:16] = True
    assert len(measure.silent_windows(errors)) == 2
    assert measure.silent_windows(errors, burst=16) == [(2000, 16)]


def test_open_frame_is_not_judged():
    """Two closed frames of 1,024 bits and one word of a third whose tlast has not left. Its
    wrong bits count once the frame closes without frame_error, and not before."""
    from sw_model.words import AxisUser, OutWord

    rng = np.random.default_rng(8)
    transitions = rng.integers(0, 2, 3000).astype(np.int8)
    truth = {"transitions": transitions, "frame_start": np.array([0, 1024, 2048]),
             "defect": np.zeros(3000, dtype=bool)}
    sent = transitions[:2080].copy()
    sent[2048:] ^= 1

    def beats(tail_closed):
        words = []
        for number in range(65):
            data = sum(int(bit) << k for k, bit in enumerate(sent[32 * number : 32 * number + 32]))
            last = number in (31, 63) or (number == 64 and tail_closed)
            user = AxisUser(frame_start=int(number in (0, 32, 64)), sync_found=int(number in (0, 32, 64)))
            words.append(OutWord(last=int(last), user=user, data=data))
        return words

    result = measure.measure(truth, beats(False))
    assert result["silent_errors"] == 0 and result["open_bits"] == 32
    assert result["frames"] == 2 and result["misframed"] == 0
    result = measure.measure(truth, beats(True))
    assert result["silent_errors"] == 32 and result["open_bits"] == 0


def test_new_framing_after_frame_loss_is_no_slip():
    """A clean frame, 1,024 erased bits inside a defect, then a clean frame 3 bits further
    on. Across an unframed packet, where frame lock was lost, the move is a new framing.
    Across an erased frame it is a slip."""
    from sw_model.words import AxisUser, OutWord

    rng = np.random.default_rng(9)
    transitions = rng.integers(0, 2, 4000).astype(np.int8)
    defect = np.zeros(4000, dtype=bool)
    defect[1024:2048] = True
    truth = {"transitions": transitions, "frame_start": np.array([0, 1024, 2051, 3075]),
             "defect": defect}
    sent = np.concatenate([transitions[:2048], transitions[2051:3075]])

    def beats(middle_framed):
        words = []
        for number in range(96):
            data = sum(int(bit) << k for k, bit in enumerate(sent[32 * number : 32 * number + 32]))
            start = number in (0, 64) or (number == 32 and middle_framed)
            user = AxisUser(frame_start=int(start), sync_found=int(start),
                            erase=0xFFFFFFFF if 32 <= number < 64 else 0)
            words.append(OutWord(last=int(number in (31, 63, 95)), user=user, data=data))
        return words

    result = measure.measure(truth, beats(False))
    assert result["alignment_changes"] and result["slips"] == 0 and result["silent_errors"] == 0
    assert result["misframed_unflagged"] == 0
    assert measure.measure(truth, beats(True))["slips"] == 1



def test_short_last_window_keeps_the_alignment():
    """1,028 clean output bits two bits behind the truth. The last window holds 4 bits, which
    also match at other offsets, and must neither slip nor count an error. With the same 4
    bits taken one bit later they count as errors instead of a slip."""
    from sw_model.words import AxisUser, OutWord

    rng = np.random.default_rng(1)
    transitions = rng.integers(0, 2, 1100).astype(np.int8)
    truth = {"transitions": transitions, "frame_start": np.array([2]),
             "defect": np.zeros(1100, dtype=bool)}

    def beats(tail_shift):
        sent = np.concatenate([transitions[2:1026], transitions[1026 + tail_shift : 1030 + tail_shift]])
        words = []
        for number in range(33):
            bits = sent[32 * number : 32 * number + 32]
            data = sum(int(bit) << k for k, bit in enumerate(bits))
            user = AxisUser(frame_start=int(number == 0), sync_found=int(number == 0),
                            count=len(bits) % 32)
            words.append(OutWord(last=int(number == 32), user=user, data=data))
        return words

    result = measure.measure(truth, beats(0))
    assert result["output_bits"] == 1028
    assert result["slips"] == 0 and result["alignment_changes"] == []
    assert result["silent_errors"] == 0
    moved = measure.measure(truth, beats(1))
    assert moved["slips"] == 0 and moved["silent_errors"] > 0
