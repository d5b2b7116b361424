"""Top-level acquisition and misconvergence scenarios"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import test_top as top  # noqa: E402
from hd_model import judge, qam  # noqa: E402

SAMPLE_RATE = 480e6


def report(text):
    print(f"[acq] {text}", flush=True)


def periodic(values, period):
    return bool(np.array_equal(values[period:], values[:-period]))


def label_bits(record, order):
    """Label bits b0 (I MSB) onwards of every recorded symbol, shape (n, 2m)."""
    return qam.indices_to_bits(record["i"], record["q"], order)


# Stimulus of the scenarios

def test_scenario_stimulus():
    build = top.Build("large")
    baud = 110e6
    order = 1
    iid_from = 4500
    sim = top.TopRun("scenario_stimulus", build, baud, order=order, esn0=60.0)
    sim.plusargs.update({"pn_period": 63, "iid_from": iid_from, "trib_missing_h": "1", "trib_idle_v": "6",
                         "trib_period": 15, "fade": "2500:500:20"})
    cfg = top.run_cfg(build, baud, order=order)
    sim.preamble(cfg, top.centre_taps(build))
    sim.wait_symbols(6000)
    sim.finish()
    records = sim.run()
    top.check_invariants(records)

    # Check the tributaries and the switch to independent data
    sent = [judge.read_tx(records.dir / f"tx_{name}.txt") for name in "hv"]
    for pol, record in enumerate(sent):
        bits = label_bits(record, order)
        before = record["index"] < iid_from
        after = ~before
        report(f"pol {pol}: {before.sum()} symbols before the switch, {after.sum()} after")
        assert before.sum() > 3000 and after.sum() > 1000
        if pol == 0:
            assert not bits[before, 0].any(), "missing tributary b0 carries data"
            assert periodic(bits[before, 1:], 63), "PN reset period 63 not seen"
        else:
            assert periodic(bits[before][:, [1, 2]], 15), "idle tributaries are not periodic in 15"
            assert periodic(bits[before][:, [0, 3]], 63), "PN reset period 63 not seen"
        assert 0.4 < bits[after, 0].mean() < 0.6
        assert not periodic(bits[after], 63), "data after the switch still periodic"

    # Check the fade depth on the input samples, in symbol time from the first sample
    power = np.abs(records.re[0].astype(float) + 1j * records.im[0]) ** 2
    symbol = np.arange(power.size) * baud / SAMPLE_RATE
    faded = power[(symbol > 2550) & (symbol < 2950)].mean()
    normal = power[(symbol > 3100) & (symbol < 4000)].mean()
    depth = 10 * np.log10(normal / faded)
    report(f"fade depth {depth:.1f} dB")
    assert 19.0 < depth < 21.0
