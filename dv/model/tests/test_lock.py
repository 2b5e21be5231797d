"""Lock targets of the closed-loop model on the streams of the lock rows."""

import pytest

import gen_case
import measure
from sw_model import top



def run_prefix(scenario, row, seed, bits, prefix):
    """The model on the ADC words that hold the first prefix bits of a generated case.

    The generator draws its data and noise for the whole stream, so a lock row is only
    reproduced by generating it at its full length.
    """
    chan, config, _, spec = gen_case.build(scenario, row, seed, bits)
    last = int(chan.bit_time[min(prefix, bits - 1)] // 4) + 1
    model = top.Top(config.lines())
    words = model.run(chan.valid[:last], chan.adc[:last])
    truth = {"transitions": chan.transitions, "nrz": chan.nrz,
             "frame_start": chan.frame_start, "defect": chan.defect}
    result = measure.measure(truth, words, min(prefix, chan.sampled_bits), model.trace.decisions)
    return result, measure.check(result, spec["targets"])


def test_dvd1_slow_locks_in_budget():
    """The one-million-bit DVD1 stream from -2 % of make targets, seed 30."""
    result, failures = run_prefix("lock_slow", "DVD1", 30, 1_000_000, 20_000)
    assert not failures, failures
    assert result["misframed"] == 0


@pytest.mark.parametrize("row,bits", [("CD8", 30_000), ("CD1", 60_000)])
def test_cd_sync_alias_is_not_framed(row, bits):
    """An 11T run beside the CD sync matches 11 bits off. CD8 is the stream of
    top_sync_run_CD8."""
    result, failures = run_prefix("sync_run", row, 30, bits, bits)
    assert not failures, failures
