"""Top-level carrier pull-in at 256-QAM"""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import test_top as top  # noqa: E402
from hd_model import chain  # noqa: E402
from test_adapt_top import echo_channel, independent, run_dir  # noqa: E402
from test_carrier_top import CAR_FD, CAR_FREQ, EQ_CMA, EQ_CTRL, car_fd_word, signed24  # noqa: E402

SAMPLE_RATE = 480e6
BAUD = 110e6
ORDER = 3

# Loop settings of the acquisition target at 256-QAM
FD_SETTINGS = {"fd_span": 8, "fd_ring_tol": 128, "kf": (1, 4)}
PULL_IN_GAINS = {"kp": (4, 1), "ki": (13, 9)}
STEP_CMA = (1, 16)
PULL_SYMBOLS = 16000

# Echo of the acquisition target's set, delay in symbols, level in dB, phase in degrees
TWO_RAY = [(3.35, -4.5, 40.0)]


class PullInMiss(AssertionError):
    """The frequency word missed the offset, with every beat bit-exact."""


def report(text):
    print(f"[acq-schedule] {text}", flush=True)


@pytest.mark.xfail(strict=True, raises=AssertionError,
                   reason="the RTL and the model part from symbol 36 on (one LLR one step apart on the flat channel), "
                          "with the frequency detector running in CMA at 256-QAM, and the cause is not located yet. "
                          "Apart from that, the ring detector does not pull in 1 % at 256-QAM and 30 dB: in the model "
                          "on the same settings the frequency word stays between -2,300 and +51,000 against -167,772, "
                          "on the flat channel as on the two-ray one")
@pytest.mark.parametrize("echoes", [[], TWO_RAY], ids=["flat", "two_ray"])
def test_fd_pull_in_256qam(echoes):
    build = top.Build("large")
    offset = 0.01
    name = f"fd_256_{'two_ray' if echoes else 'flat'}"
    sim = independent(top.TopRun(name, build, BAUD, order=ORDER, esn0=30.0, cfo=offset * BAUD))
    sim.max_cycles = 40_000_000
    if echoes:
        echo_channel(sim, run_dir(sim), echoes, BAUD)
    cfg = top.run_cfg(build, BAUD, order=ORDER)
    cfg["front"]["agc_step"] = 7
    cfg["adapt"]["mode"] = EQ_CMA
    cfg["adapt"]["step_cma"] = STEP_CMA
    cfg["carrier"].update(PULL_IN_GAINS)
    cfg["carrier"].update(FD_SETTINGS)
    cfg["carrier"]["fd_en"] = 1
    taps = top.centre_taps(build)

    # Pull in with the frequency detector while CMA adapts
    sim.mark("configure")
    sim.program(cfg)
    sim.w(EQ_CTRL, EQ_CMA | cfg["adapt"]["init_mode"] << 4 | cfg["adapt"]["center"] << 8)
    sim.w(top.CAR_CTRL, 1 | 1 << 2)
    sim.w(CAR_FD, car_fd_word(cfg["carrier"]))
    sim.load_taps(taps)
    sim.commit_wait()
    sim.add("WAIT", int(2 * (build.ntaps + 24) * SAMPLE_RATE / BAUD) + 400)
    sim.mark("start")
    sim.add("MUTE", 0)
    sim.add("SRST")
    sim.add("DPWAIT")
    sim.wait_symbols(PULL_SYMBOLS)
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
    top.compare(result, beats, "pull-in beats", require=PULL_SYMBOLS - 1000)

    # Check the frequency word of the last 2,000 symbols against the offset
    target = -offset * (1 << 24)
    freqs = [signed24(value) for value in records.reads(CAR_FREQ)[:1] + records.reads(CAR_FREQ + 4)[:1]]
    tail = result["carrier"]["freq"][:, -2000:]
    report(f"frequency words {freqs} against {target:.0f}, model over the last 2,000 symbols from "
           f"{tail.min(axis=1).tolist()} to {tail.max(axis=1).tolist()}")
    if not all(abs(f / target - 1) < 0.05 for f in freqs):
        raise PullInMiss("frequency word more than 5 % from the offset")
    if not np.all(np.abs(tail / target - 1) < 0.05):
        raise PullInMiss("model frequency left the 5 % band in the last 2,000 symbols")
