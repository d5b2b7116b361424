"""Idle mode in the bit-true model"""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
from hd_model import acq, chain, idle, out  # noqa: E402
from test_model import base_cfg, centre_taps, clean_input  # noqa: E402


def report(text):
    print(f"[idle] {text}", flush=True)


def falls(level):
    return np.flatnonzero(np.diff(level.astype(np.int64)) == -1) + 1


def rises(level):
    return np.flatnonzero(np.diff(level.astype(np.int64)) == 1) + 1


def request(count, periods):
    level = np.zeros(count, bool)
    for first, stop in periods:
        level[first:stop] = True
    return level


# State table

@pytest.mark.parametrize("write,leave", [(49, 299), (50, 300), (55, 307)])
def test_entry_and_exit_cycles(write, leave):
    """Enables and source around one idle period with boundaries every 9 cycles.

    CTRL.IDLE is registered, so the request reaches hd_pwr in the cycle after the write. Entry takes
    67 cycles from the write to the symbol-rate stop plus the wait for a boundary, and the exit 19
    cycles to the open source plus the wait.
    """
    boundaries = np.arange(3, 600, 9)
    level = request(600, [(write + 1, leave + 1)])
    seq = idle.sequence(level, boundaries)

    # Close after the first boundary taken, drain 64 cycles, then stop symbol rate and sample rate
    close = boundaries[boundaries >= write + 2][0]
    assert list(falls(seq["src_open"])) == [close + 1]
    assert list(falls(seq["en_symbol"])) == [write + 67 + close - (write + 2)]
    assert list(falls(seq["en_front"])) == [close + 2 + idle.DRAIN_CYCLES]

    # Sample rate first, symbol rate next, then the source at the first boundary after the wake count
    assert list(rises(seq["en_front"])) == [leave + 2]
    assert list(rises(seq["en_symbol"])) == [leave + 3]
    opened = boundaries[boundaries >= leave + 18][0]
    assert list(rises(seq["src_open"])) == [leave + 19 + opened - (leave + 18)]
    report(f"write {write}: closed at {close + 1}, stopped at {close + 66}; write {leave}: opened at {opened + 1}")


def test_request_withdrawn():
    """A request that falls in CLOSE leaves everything running, and one that falls in DRAIN never stops a unit."""
    boundaries = np.arange(20, 800, 40)
    seq = idle.sequence(request(800, [(100, 110)]), boundaries)
    assert seq["src_open"].all() and seq["en_front"].all() and seq["en_symbol"].all()

    seq = idle.sequence(request(800, [(100, 150)]), boundaries)
    assert seq["en_front"].all() and seq["en_symbol"].all()
    assert list(falls(seq["src_open"])) == [boundaries[boundaries >= 101][0] + 1]
    assert list(rises(seq["src_open"])) == [boundaries[boundaries >= 150 + idle.WAKE_CYCLES][0] + 1]


def test_random_requests_keep_order():
    """Random requests and boundaries: the enables fall and rise in order and the source moves only at pairs."""
    rng = np.random.default_rng(3)
    count = 40000
    boundaries = np.cumsum(rng.integers(3, 40, size=count // 3))
    boundaries = boundaries[boundaries < count]
    edges = np.sort(rng.choice(count, size=120, replace=False))
    level = np.zeros(count, bool)
    for first, stop in zip(edges[0::2], edges[1::2]):
        level[first:stop] = True
    seq = idle.sequence(level, boundaries)
    front, symbol, source = seq["en_front"], seq["en_symbol"], seq["src_open"]

    assert not np.any(symbol & ~front), "a symbol-rate enable is high while the sample rate is stopped"
    assert not np.any(source & ~symbol), "the source is open while the symbol-rate units are stopped"
    moved = np.flatnonzero(np.diff(source.astype(np.int64))) + 1
    assert np.all(np.isin(moved - 1, boundaries)), "the source moved in a cycle not after a pair boundary"
    for stop in falls(symbol):
        assert not source[stop - idle.DRAIN_CYCLES:stop].any(), f"drain shorter than 64 cycles at {stop}"
    for stop in falls(front):
        assert not symbol[stop - 1], f"sample rate stopped before the symbol rate at {stop}"
    for first in rises(symbol):
        assert front[first - 1], f"symbol rate started before the sample rate at {first}"
    report(f"{len(falls(front))} stops and {len(moved)} source changes over {count} cycles")
    assert len(falls(front)) >= 10


# Samples, strobes and steps

def test_admit_drops_closed_pairs():
    power = idle.Power(np.zeros(12, bool), [1, 1, 0, 1, 1, 1, 0, 0, 1, 1, 1, 1],
                       [1, 1, 1, 1, 0, 0, 0, 0, 0, 1, 1, 1])
    assert list(power.taken) == [0, 1, 3, 4, 5, 8, 9, 10, 11]
    assert power.sample_at(2) == 2 and power.sample_at(6) == 5 and power.sample_at(8) == 5
    tim = {"strobe_cycle": np.array([1, 2, 3, 4, 7]), "last": np.array([0, 1, 0, 1, 0]),
           "wrap_sample": np.arange(5), "mu": np.arange(5), "z_re": np.arange(10).reshape(2, 5),
           "z_im": -np.arange(10).reshape(2, 5), "sat_farrow": np.zeros((2, 5), bool)}
    admitted = power.admit(tim)
    assert list(admitted["strobe_cycle"]) == [1, 3, 10]
    assert list(admitted["last"]) == [0, 1, 0]
    assert admitted["z_re"].tolist() == [[0, 1, 4], [5, 6, 9]]
    assert list(power.on_time(admitted)) == [3, 5]

    assert admitted["split_pairs"] == 0

    # A source that changes between the two strobes of a pair drops the pair and counts it
    split = idle.Power(np.zeros(6, bool), np.ones(6, bool), [1, 1, 0, 0, 0, 0])
    admitted = split.admit({key: value[..., :2] for key, value in tim.items()})
    assert admitted["split_pairs"] == 1 and admitted["strobe_cycle"].size == 0


def test_step_sees_idle_since_previous_step():
    level = request(100, [(20, 21), (60, 90)])
    slot_start = np.array([0, 10, 16, 30, 40, 95])
    # Steps in cycles 3, 13, 19, 33, 43 and 98
    assert idle.Power(level, np.ones(100), np.ones(100)).step_idle(slot_start).tolist() == \
        [False, False, False, True, False, True]


# Whole chain

@pytest.fixture(scope="module")
def stream():
    return clean_input(0, 2400, 0.625, 20)


def emitted_by(re, im, valid, cfg):
    def emitted(power):
        result = chain.run(re, im, valid, cfg, centre_taps(), power=power)
        return power.on_time(result["timing"])
    return emitted


def test_chain_runs_on_taken_samples(stream):
    """The chain with idle periods equals the chain on the taken samples without the closed pairs."""
    re, im, valid = stream
    cfg = base_cfg(0, loop=1)
    count = re.shape[1]
    level = request(count, [(3000, 4500), (9000, 9400), (12001, 14000)])
    power = idle.settle(level, emitted_by(re, im, valid, cfg))
    result = chain.run(re, im, valid, cfg, centre_taps(), power=power)

    # Run the plain chain on the samples taken
    keep = power.taken
    plain = chain.run(re[:, keep], im[:, keep], valid[:, keep], cfg, centre_taps())
    tim, ref = result["timing"], plain["timing"]
    assert tim["split_pairs"] == 0
    assert np.array_equal(power.cycle_of(ref["strobe_cycle"]), tim["emitted_cycle"])
    admitted = tim["emitted_open"]
    dropped = int(np.sum(~admitted)) // 2
    assert np.array_equal(ref["z_re"][:, admitted], tim["z_re"]) and np.array_equal(ref["z_im"][:, admitted],
                                                                                    tim["z_im"])

    # The symbols before the first closed pair are the same, and the count has no gap
    first = int(np.flatnonzero(~admitted)[0]) // 2
    assert result["tdata"][0][:first] == plain["tdata"][0][:first]
    counts = [out.unpack_tuser(word)["count"] for word in result["tuser"][0]]
    assert counts == list(range(len(counts)))
    assert len(counts) == len(plain["tuser"][0]) - dropped
    stops = len(falls(power.en_front))
    report(f"{stops} stops, {count - keep.size} samples lost, {dropped} pairs dropped, {len(counts)} symbols")
    assert stops == 3 and dropped > 0

    # Slots start in real cycles, never while the front end is stopped
    strobes = result["slot_start"] - chain.feq.SLOT_DELAY
    assert power.en_front[strobes[strobes < count]].all()


def test_settle_matches_single_pass(stream):
    """The settled enables reproduce themselves from the strobes they let through."""
    re, im, valid = stream
    cfg = base_cfg(0, loop=1)
    level = request(re.shape[1], [(5000, 6000)])
    power = idle.settle(level, emitted_by(re, im, valid, cfg))
    again = idle.Power.predicted(level, emitted_by(re, im, valid, cfg)(power))
    assert np.array_equal(again.en_front, power.en_front) and np.array_equal(again.src_open, power.src_open)


def test_sequencer_confirms_lock_after_idle():
    """An idle period in LOCKED: DD with clear flags from the first step that saw the request, and
    LOCKED again only after the lock windows on symbols from after the exit."""
    re, im, valid = clean_input(0, 4600, 0.625, 20)
    plain_cfg = base_cfg(0, loop=1)
    cfg = base_cfg(0, loop=1)
    cfg["adapt"] = {"init_mode": 0, "center": 32}
    cfg["acq"] = dict(acq.DEFAULT_ACQ, seq_en=1, metric_win=8, t_settle=300, t_whiten=1, lock_windows=3,
                      center_list=list(acq.DEFAULT_CENTERS["large"]))
    level = request(re.shape[1], [(22000, 23000)])
    power = idle.settle(level, emitted_by(re, im, valid, plain_cfg))
    result = chain.run(re, im, valid, cfg, centre_taps(), sequencer=True, power=power)
    free = chain.run(re, im, valid, cfg, centre_taps(), sequencer=True)
    states = result["adapt"]["states"]
    locks = np.array([out.unpack_tuser(word)["lock"] for word in result["tuser"][0]])

    # The state of slot n + 1 is decided by the step of n
    first = int(np.flatnonzero(power.step_idle(result["slot_start"]))[0])
    assert states[first] == acq.LOCKED and locks[first] == 1
    assert states[first + 1] == acq.DD and locks[first + 1] == 0
    assert result["tdata"][0][: first + 1] == free["tdata"][0][: first + 1]

    window = 1 << cfg["acq"]["metric_win"]
    relock = first + 1 + int(np.flatnonzero(states[first + 1:] == acq.LOCKED)[0])
    report(f"idle seen at the step of {first}, LOCKED again at slot {relock}")
    assert relock - first > cfg["acq"]["lock_windows"] * window
    assert locks[relock] == 1 and not locks[first + 1: relock].any()
