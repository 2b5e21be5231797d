"""Resume listing of the defect sweep: spans, stream lookup and index placement."""

import numpy as np

import defect_sweep


def test_guarded_spans_merge_where_guards_touch():
    # Guards of 60 and 64: 1,000 to 1,009 owes bits up to 1,073, so a defect from 1,134 touches it
    spans = defect_sweep.guarded_spans([(1000, 1009), (1134, 1140), (1300, 1304)], 60, 64)
    assert spans == [(1000, 1140, [1009, 1140]), (1300, 1304, [1304])]


def test_top_stream_reads_the_test_list():
    assert defect_sweep.top_stream("top_dropout_short_BD2") == ("BD2", "short_dropouts", 120, 11500)
    assert defect_sweep.top_stream("top_abrupt_train_12_DVD4_vit") == (
        "DVD4", "abrupt_train_12_vit", 8, 15000)


def test_index_shift_places_the_model_index():
    rng = np.random.default_rng(3)
    nrz = rng.integers(0, 2, 12000).astype(np.int8)
    shift = -3
    decisions = []
    for index in range(100, 11000, 4):
        bits = sum(int(nrz[index + lane + shift]) << lane for lane in range(4))
        decisions.append((index & 0xFFFF, 2, bits))
    assert defect_sweep.index_shift(decisions, nrz) == shift
