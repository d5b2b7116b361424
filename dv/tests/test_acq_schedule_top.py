"""Top-level carrier pull-in at 256-QAM"""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import test_top as top  # noqa: E402
from hd_model import carrier, chain  # noqa: E402
from test_adapt_top import two_ray_channel  # noqa: E402
from test_carrier_top import CAR_FREQ, signed24, start_pull_in  # noqa: E402

SAMPLE_RATE = 480e6
BAUD = 110e6
ORDER = 3

# Loop settings of the acquisition target at 256-QAM
FD_SETTINGS = {"fd_span": 8, "fd_ring_tol": 128, "kf": (1, 4)}
FRONT = {"agc_step": 7}
STEP_CMA = (1, 16)
PULL_SYMBOLS = 16000
EXACT_SYMBOLS = 4000

# Echo of the acquisition target's set, delay in symbols, level in dB, phase in degrees
TWO_RAY = [(3.35, -4.5, 40.0)]


class PullInMiss(AssertionError):
    """The frequency word missed the offset, with every beat bit-exact."""


def report(text):
    print(f"[acq-schedule] {text}", flush=True)


def pull_in_run(name, echoes, symbols):
    """Pull in with the frequency detector while CMA adapts, and compare every beat with the model."""
    build = top.Build("large")
    offset = 0.01
    sim = top.TopRun(name, build, BAUD, order=ORDER, esn0=30.0, cfo=offset * BAUD)
    sim.max_cycles = 40_000_000
    if echoes:
        two_ray_channel(sim, echoes, BAUD)
    cfg, taps = start_pull_in(sim, ORDER, FD_SETTINGS, front=FRONT, step_cma=STEP_CMA)
    sim.wait_symbols(symbols)
    for pol in range(2):
        sim.d(CAR_FREQ + 4 * pol)
    sim.finish()
    records = sim.run()
    top.check_invariants(records)

    # Compare every beat with the model
    span = records.segments()[-1]
    result = chain.run(records.re[:, span[0]:span[1]], records.im[:, span[0]:span[1]],
                       records.valid[:, span[0]:span[1]].astype(bool), cfg, taps, sequencer=True)
    beats = [top.beat_segments(b)[-1] for b in records.beats]
    top.compare(result, beats, "pull-in beats", require=symbols - 1000)
    return records, result, -offset * (1 << 24)


def ring_pairs(result):
    """Ring symbols of the equalizer output that have a ring symbol within the span before them."""
    pairs = 0
    for y_re, y_im in zip(result["feq"]["y_re"], result["feq"]["y_im"]):
        last = None
        for n, (re, im) in enumerate(zip(y_re.tolist(), y_im.tolist())):
            hit, _ = carrier.ring_match(re * re + im * im, ORDER, FD_SETTINGS["fd_ring_tol"])
            if hit:
                pairs += last is not None and n - last <= FD_SETTINGS["fd_span"]
                last = n
    return pairs


@pytest.mark.parametrize("echoes", [[], TWO_RAY], ids=["flat", "two_ray"])
def test_fd_bit_exact_256qam(echoes):
    name = f"fd_256_exact_{'two_ray' if echoes else 'flat'}"
    _, result, _ = pull_in_run(name, echoes, EXACT_SYMBOLS)
    pairs = ring_pairs(result)
    report(f"{name}: every beat bit-exact with {pairs} detector pairs")
    assert pairs > 100, f"only {pairs} ring pairs formed, too few to exercise the pair difference"


@pytest.mark.xfail(strict=True, raises=PullInMiss,
                   reason="the ring detector does not pull in 1 % at 256-QAM and 30 dB within 16,000 symbols: the "
                          "words read at the end were -76,163 and -20,273 (flat) and +9,426 and +36,051 (direct "
                          "path and echo) against -167,772, and over the last 2,000 symbols the model's words "
                          "stayed within -80,168 to -49,965 (flat, H) and +7,999 to +36,642 (two-ray, V)")
@pytest.mark.parametrize("echoes", [[], TWO_RAY], ids=["flat", "two_ray"])
def test_fd_pull_in_256qam(echoes):
    name = f"fd_256_{'two_ray' if echoes else 'flat'}"
    records, result, target = pull_in_run(name, echoes, PULL_SYMBOLS)

    # Check the frequency word of the last 2,000 symbols against the offset
    freqs = [signed24(value) for value in records.reads(CAR_FREQ)[:1] + records.reads(CAR_FREQ + 4)[:1]]
    tail = result["carrier"]["freq"][:, -2000:]
    report(f"frequency words {freqs} against {target:.0f}, model over the last 2,000 symbols from "
           f"{tail.min(axis=1).tolist()} to {tail.max(axis=1).tolist()}")
    if not all(abs(f / target - 1) < 0.05 for f in freqs):
        raise PullInMiss("frequency word more than 5 % from the offset")
    if not np.all(np.abs(tail / target - 1) < 0.05):
        raise PullInMiss("model frequency left the 5 % band in the last 2,000 symbols")
