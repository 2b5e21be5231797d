"""The whole model on generated streams: lock, alignment and the floating-point bound."""

import numpy as np
import pytest

import measure
from sw_model import channel, float_ref, formats, regs, top

# The bit-true error rate may exceed the float path's by this factor plus this offset
BOUND_FACTOR = 2.0
BOUND_OFFSET = 1e-3


def run_model(chan, row):
    config = regs.Config()
    config.tables[0] = formats.mode_words(row)
    model = top.Top(config.lines())
    return model, model.run(chan.valid, chan.adc)


def truth_of(chan):
    return {"transitions": chan.transitions, "nrz": chan.nrz, "frame_start": chan.frame_start,
            "defect": chan.defect}


def test_clean_stream_locks_without_errors():
    chan = channel.generate("BD4", 20_000, 8, freq_offset=0.004, phase=0.4)
    model, words = run_model(chan, "BD4")
    result = measure.measure(truth_of(chan), words, chan.sampled_bits, model.trace.decisions)
    # The first sync in TRACK starts framing and the next found one confirms it, so the
    # first unflagged bit comes at most two frames after the lock
    frame_len = formats.FORMATS["BD4"].frame_len
    assert result["lock_bits"] is not None and result["lock_bits"] < 1_000
    assert result["first_unflagged_bits"] is not None
    assert result["first_unflagged_bits"] < result["lock_bits"] + 2 * frame_len
    assert result["slips"] == 0
    assert result["silent_errors"] == 0

    # Framed output: every frame holds frame_len bits and starts on a word boundary
    starts = [n for n, w in enumerate(words) if w.user.frame_start]
    lasts = [n for n, w in enumerate(words) if w.last]
    assert len(starts) >= 8
    frame_len = formats.FORMATS["BD4"].frame_len
    for start in starts[:-1]:
        end = next(n for n in lasts if n >= start)
        bits = 32 * (end - start) + words[end].user.count
        assert bits == frame_len
    assert words[0].user.discontinuity == 1


def test_model_is_deterministic(tmp_path):
    chan = channel.generate("DVD8", 6_000, 9, snr_db=26.0, valid_gaps=0.2)
    _, first = run_model(chan, "DVD8")
    _, second = run_model(chan, "DVD8")
    assert [w.expect_line() for w in first] == [w.expect_line() for w in second]


def test_command_switch_empties_framer():
    """No word that left the framer after switch_now reaches the FIFO."""
    import gen_case

    chan, config, _, _ = gen_case.build("switch_command", "BD4", 17, 12_000)
    model = top.Top(config.lines())
    model.run(chan.valid, chan.adc)
    switch = config.timed[0][0] + 2
    beats = model.trace.beats
    first_new = next(n for n, (_, word) in enumerate(beats) if n and word.user.discontinuity)
    assert beats[first_new - 1][0] <= switch + 1
    assert beats[first_new][0] > switch + 1


@pytest.mark.parametrize("row,snr_db", [("BD4", 17.0), ("DVD8", 16.0)])
def test_bit_true_within_float_bound(row, snr_db):
    chan = channel.generate(row, 60_000, 7, snr_db=snr_db, freq_offset=0.004, phase=0.3)
    cfg = formats.mode_cfg(row)
    decided = float_ref.detect(chan, cfg)
    float_transitions = np.abs(np.diff(np.concatenate([[0], decided]))).astype(np.uint8)
    float_rate = float(np.mean(float_transitions[200:-200] != chan.transitions[: decided.size][200:-200]))

    _, words = run_model(chan, row)
    result = measure.measure(truth_of(chan), words, chan.sampled_bits)
    kept = result["output_bits"] * (1.0 - result["erased_fraction"])
    assert kept > 0, (
        f"{row} at {snr_db} dB: all {result['output_bits']} output bits are erased, "
        "so the timing loop never reached TRACK"
    )
    bit_true_rate = result["silent_errors"] / kept
    assert result["slips"] == 0
    assert bit_true_rate <= BOUND_FACTOR * float_rate + BOUND_OFFSET
