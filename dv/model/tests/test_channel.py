"""Channel generator: run lengths, frame structure and the truth."""

import numpy as np
import pytest

from sw_model import channel, formats


def runs_of(transitions):
    edges = np.flatnonzero(transitions)
    return edges, np.diff(edges)


@pytest.mark.parametrize("row", ["CD8", "DVD8", "BD4", "ARC"])
def test_frames_and_runs(row):
    fmt = formats.FORMATS[row]
    chan = channel.generate(row, 30_000, 11, snr_db=25.0, freq_offset=0.01)
    edges, runs = runs_of(chan.transitions)

    # Every frame starts with the sync and frames are back to back
    assert np.all(np.diff(chan.frame_start) == fmt.frame_len)
    pattern = np.array([int(c) for c in fmt.sync[: fmt.sync_span]], dtype=np.uint8)
    for start in chan.frame_start[:-1]:
        assert np.array_equal(chan.transitions[start : start + fmt.sync_span], pattern)

    # Data runs obey (d, k); only the sync carries runs outside them
    in_sync = np.zeros(chan.transitions.size, dtype=bool)
    for start in chan.frame_start:
        in_sync[start : start + fmt.sync_span] = True
    data_runs = runs[~in_sync[edges[:-1]]]
    assert data_runs.min() >= fmt.run_min
    assert data_runs.max() <= fmt.run_max

    # NRZ and transitions agree, and the sampled stream covers the bits
    assert np.array_equal(chan.transitions[1:], chan.nrz[1:] ^ chan.nrz[:-1])
    assert chan.sampled_bits > 29_000


def test_sync_is_unique_in_data():
    chan = channel.generate("CD8", 40_000, 12)
    edges, runs = runs_of(chan.transitions)
    twins = np.flatnonzero((runs[1:] == 11) & (runs[:-1] == 11))
    assert twins.size == len(chan.frame_start)


@pytest.mark.parametrize("share", [0.0, 1.0])
def test_sync_run_next_to_sync(share):
    """sync_run puts an 11T data run right before or after the share of CD syncs."""
    chan = channel.generate("CD8", 20_000, 12, sync_run=share)
    edges, runs = runs_of(chan.transitions)
    neighbours = 0
    for start in chan.frame_start[1:-1]:
        first = int(np.searchsorted(edges, start))
        neighbours += int(runs[first - 1] == 11 or runs[first + 2] == 11)
        assert runs[first - 1] != 11 or runs[first + 2] != 11
    assert neighbours == (len(chan.frame_start) - 2 if share else 0)


def test_slicer_on_clean_stream():
    """A clean stream sliced at the true bit centres gives the transmitted levels."""
    chan = channel.generate("DVD8", 20_000, 13, freq_offset=0.02, modulation=0.005)
    codes = chan.adc[chan.valid].reshape(-1).astype(float) - 128.0
    values = np.interp(chan.bit_time[: chan.sampled_bits], np.arange(codes.size), codes)
    assert np.array_equal((values >= 0).astype(np.uint8), chan.nrz[: chan.sampled_bits])


def test_gaps_pause_the_stream():
    plain = channel.generate("BD4", 8_000, 14)
    gapped = channel.generate("BD4", 8_000, 14, valid_gaps=0.3)
    assert np.array_equal(plain.adc, gapped.adc[gapped.valid])
    assert 0.6 < gapped.valid.mean() < 0.8


def test_format_switch_at_frame_start():
    chan = channel.generate("DVD4", 20_000, 15, switch=("CD24", 5_652))
    assert 5_652 in set(chan.frame_start.tolist())
    after = chan.frame_start[chan.frame_start >= 5_652]
    assert np.all(np.diff(after) == formats.FORMATS["CD24"].frame_len)


def test_truth_round_trip(tmp_path):
    chan = channel.generate("BD4", 3_000, 16, defects=[("dropout", 1_000, 200)])
    channel.write_truth(chan, tmp_path / "truth.txt")
    truth = channel.read_truth(tmp_path / "truth.txt")
    assert np.array_equal(truth["transitions"], chan.transitions)
    assert np.array_equal(truth["frame_start"], chan.frame_start[chan.frame_start < 3_000])
    assert truth["defect"].sum() == 200


def test_rate_change_at_cell_edge():
    """At a switch the new rate starts at the left edge of bit B, as on a disc, so the
    gap between the centres of B-1 and B is half an old plus half a new period."""
    old, new = formats.find("CD2"), formats.find("DVD1")
    chan = channel.generate("CD2", 20_000, 17, switch=("DVD1", 10_000))
    samples_old = old.decim / old.r
    samples_new = new.decim / new.r
    edge = chan.timeline.sample_of([10_000.0])[0]
    assert abs(chan.timeline.positions([edge])[0] - 10_000.0) < 1e-9
    gap = chan.bit_time[10_000] - chan.bit_time[9_999]
    assert abs(gap - (samples_old + samples_new) / 2) < 1e-6
    assert abs(chan.bit_time[10_001] - chan.bit_time[10_000] - samples_new) < 1e-6
    assert abs(chan.bit_time[9_999] - chan.bit_time[9_998] - samples_old) < 1e-6


def test_switch_and_back():
    """A list of switches, the same row for a change of target alone, keeps the frames
    back to back and the rate unchanged."""
    fmt = formats.FORMATS["ARC"]
    plain = channel.generate("ARC", 12_000, 18)
    first = int(plain.frame_start[2])
    back = first + 2 * fmt.frame_len
    chan = channel.generate("ARC", 12_000, 18, switch=[("ARC", first), ("ARC", back)])
    assert chan.switches == [("ARC", first), ("ARC", back)]
    assert {first, back} <= set(chan.frame_start.tolist())
    assert np.all(np.diff(chan.frame_start) == fmt.frame_len)
    assert np.allclose(np.diff(chan.bit_time[:chan.sampled_bits]), 1.0 / fmt.bits_per_adc_sample)


def test_noise_seed_keeps_the_data():
    """noise_seed redraws the noise alone, and the default draws it from the data's seed."""
    plain = channel.generate("ARC", 6_000, 19, snr_db=20.0, freq_offset=0.02)
    again = channel.generate("ARC", 6_000, 19, snr_db=20.0, freq_offset=0.02)
    other = channel.generate("ARC", 6_000, 19, snr_db=20.0, freq_offset=0.02, noise_seed=5)
    clean = channel.generate("ARC", 6_000, 19, freq_offset=0.02, noise_seed=5)
    assert np.array_equal(plain.adc, again.adc)
    assert np.array_equal(plain.transitions, other.transitions)
    assert np.array_equal(plain.bit_time, other.bit_time)
    assert not np.array_equal(plain.adc, other.adc)
    assert np.abs(other.adc.astype(int) - clean.adc.astype(int)).max() > 0
    assert np.array_equal(clean.adc, channel.generate("ARC", 6_000, 19, freq_offset=0.02).adc)


def test_rate_step_keeps_the_data():
    """A rate step shortens every bit from its edge on and leaves the data and frames alone."""
    fmt = formats.FORMATS["DVD4"]
    plain = channel.generate("DVD4", 12_000, 20, freq_offset=-0.02)
    chan = channel.generate("DVD4", 12_000, 20, freq_offset=-0.02, rate_step=(6_000, 0.01))
    assert np.array_equal(plain.transitions, chan.transitions)
    assert np.array_equal(plain.frame_start, chan.frame_start)
    before = 1.0 / (fmt.bits_per_adc_sample * 0.98)
    after = 1.0 / (fmt.bits_per_adc_sample * 0.98 * 1.01)
    assert np.allclose(np.diff(chan.bit_time[1_000:5_999]), before)
    assert np.allclose(np.diff(chan.bit_time[6_001:chan.sampled_bits]), after)
