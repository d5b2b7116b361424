"""Top-level tracking at the dense orders"""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import test_acq_top as acq_top  # noqa: E402
import test_adapt_top as adapt_top  # noqa: E402
import test_top as top  # noqa: E402
from hd_model import acq, chain, channel, qam  # noqa: E402

# Loop settings at 4096-QAM from the start: the AGC aimed at the mean energy of the order, slow IQ and
# DC loops, and the weighted DD detector for pull-in
ACQUIRE_4096 = {
    "front": {"agc_target": int(qam.mean_energy(5)), "agc_win": 8, "agc_step": 8, "iq_step": 13, "dc_shift": 15},
    "carrier": {"dd_weight": 1},
}

# Values that the sequencer's tracking schedule sets, by symbols after the start
TRACKING_SCHEDULE = [
    (3000, {"carrier": {"dd_weight": 0}}),
]

# Front-end values of the tracking schedule once the loops have settled, which a host commits with a
# switch to a dense order while the sequencer does not yet set them
TRACKING_FRONT = {"agc_step": 12, "iq_step": 14, "dc_shift": 15}

# Thresholds of the lock at the order the host switches to: the reset values for QPSK, and 0.6 and 0.9
# times 2^22 / (M - 1) for the dense orders, as register values of that order
ORDER_THRESHOLDS = {
    0: {"mse_lock": acq.DEFAULT_ACQ["mse_lock"], "mse_loss": acq.DEFAULT_ACQ["mse_loss"]},
    4: {"mse_lock": acq.mse_register(2400, 4), "mse_loss": acq.mse_register(3600, 4)},
    5: {"mse_lock": acq.mse_register(600, 5), "mse_loss": acq.mse_register(900, 5)},
}
MSE_LOCK, MSE_LOSS = 0x21C, 0x220
MER = 0x284

# Symbols between the count read from TUSER and the commit target, and the early transmitter switch
SWITCH_AHEAD = 3000
TX_MARGIN = 1000


def report(text):
    print(f"[accuracy] {text}", flush=True)


def program(sim, cfg):
    """Shadow writes of a committed set, with the DD weight that the common writes leave out."""
    sim.program(cfg)
    car = cfg["carrier"]
    sim.w(top.CAR_CTRL, car["loop_en"] | car["freeze"] << 1 | car.get("dd_weight", 0) << 3)


def acquire_cfg(build, baud):
    cfg = top.run_cfg(build, baud, order=5)
    for unit, fields in ACQUIRE_4096.items():
        cfg[unit].update(fields)
    return cfg


def start_tracked(sim, cfg, taps, nsym):
    """Start a run as the common preamble does and commit the tracking schedule at its symbols."""
    sim.mark("configure")
    sim.r(0x000, top.ID_VALUE)
    program(sim, cfg)
    sim.load_taps(taps)
    sim.commit_wait()
    sim.start_stream()
    elapsed = sim.commit_schedule(cfg, TRACKING_SCHEDULE, program=lambda current: program(sim, current))
    sim.wait_symbols(nsym - elapsed)
    sim.finish()


def tracked_actions(records):
    """Model actions of the tracking schedule, at the symbols read from COMMIT_DONE."""
    done = records.reads(top.COMMIT_DONE)[-len(TRACKING_SCHEDULE):]
    return [("commit", symbol, change) for symbol, (_, change) in zip(done, TRACKING_SCHEDULE)]


# Phase noise

# Wiener linewidth of the test plan at 110 Mbaud, and the accuracy target
LINEWIDTH = 22.0
MER_TARGET = 39.0


@pytest.mark.xfail(strict=True, raises=top.AccuracyMissed,
                   reason="beats bit-exact, but the MER is 36.52 and 35.57 dB at 22 Hz, because the same "
                   "chain without phase noise stays below 39 dB at 4096-QAM (test_top.py::test_4096_accuracy, "
                   "36.91 and 36.75 dB)")
def test_phase_noise_4096():
    build = top.Build("large")
    baud = 110e6
    nsym = 12000
    sim = top.TopRun("phase_noise_tracked", build, baud, order=5, esn0=42.0, cfo=2000.0)
    sim.plusargs["phase_noise"] = f"{channel.phase_noise_sigma(LINEWIDTH):.6e}"
    sim.max_cycles = 20_000_000
    cfg = acquire_cfg(build, baud)
    taps = top.centre_taps(build)
    start_tracked(sim, cfg, taps, nsym)
    records = sim.run()
    top.check_invariants(records)
    span = records.segments()[-1]
    actions = tracked_actions(records)
    result = top.model_segment(records, span, cfg, taps, actions=actions)
    beats = [top.beat_segments(b)[-1] for b in records.beats]
    top.compare(result, beats, "phase noise beats", require=nsym // 2)
    mer, _ = top.mer_report(result, f"4096-QAM, {LINEWIDTH:g} Hz linewidth")
    if min(mer) < MER_TARGET:
        raise top.AccuracyMissed(f"MER {mer} below {MER_TARGET} dB at {LINEWIDTH:g} Hz")


# Order switches in tracking

def switch_order(scenario, order):
    """Commit the order, its lock thresholds and AGC target and the tracking front-end values at
    SWITCH_AHEAD symbols after the last beat's count."""
    sim = scenario.sim
    front = dict(scenario.cfg["front"], **TRACKING_FRONT)
    front["agc_target"] = int(qam.mean_energy(order))
    sim.program(chain._merge(scenario.cfg, {"front": front, "slicer": {"order": order}}))
    sim.w(MSE_LOCK, ORDER_THRESHOLDS[order]["mse_lock"])
    sim.w(MSE_LOSS, ORDER_THRESHOLDS[order]["mse_loss"])
    sim.add("WCOUNT", f"{top.COMMIT_COUNT:03x}", SWITCH_AHEAD)
    sim.w(top.COMMIT, 3)


def check_switch(records, pol, target, old, new, held_from):
    """Counts without a gap, the order and LLR width changing exactly at the target, lock kept."""
    beats = top.beat_segments(records.beats[pol])[-1]
    counts = np.array([user & 0xFFFFFFFF for _, _, user in beats])
    assert np.all(np.diff(counts) == 1), f"pol {pol}: a symbol was lost or repeated"
    orders = np.array([user >> 32 & 7 for _, _, user in beats])
    near = (counts >= target - 2000) & (counts < target + 2000)
    assert np.all(orders[near & (counts < target)] == old), f"pol {pol}: order {new} before count {target}"
    assert np.all(orders[near & (counts >= target)] == new), f"pol {pol}: order {old} from count {target} on"

    # The LLRs above 2 (c + 1) bits are zero, and the last LLR of each order is in use
    for order in (old, new):
        rows = [data for (_, data, _), count, code in zip(beats, counts, orders) if code == order
                and target - 2000 <= count < target + 2000]
        width = 12 * (order + 1)
        assert all(data >> width == 0 for data in rows), f"pol {pol}: LLRs beyond {2 * (order + 1)} bits"
        assert any((data >> (width - 6)) & 0x3F for data in rows), f"pol {pol}: last LLR of order {order} unused"
    locked = [user >> 35 & 1 for (_, _, user), count in zip(beats, counts) if count >= held_from]
    report(f"pol {pol}: order {old} to {new} at count {target}, lock kept on {sum(locked)} of {len(locked)} beats")
    return all(locked)


def bring_up(name, order, esn0=42.0):
    """Acquire at QPSK and commit the dense order at a count read from TUSER, as the user guide gives."""
    scenario = acq_top.Scenario(name, order=0, esn0=esn0, **ORDER_THRESHOLDS[0])
    scenario.start()
    scenario.wait_lock(60000)
    switch_order(scenario, order)

    # Switch the transmitter after the receiver, because QPSK points lie within 5 LSB of points of
    # every denser order, while dense points decided as QPSK are wrong
    scenario.symbols(SWITCH_AHEAD + TX_MARGIN, every=1000)
    scenario.sim.add("TXORDER", order)
    return scenario


def read_mer(scenario):
    for pol in range(2):
        scenario.sim.d(MER + 4 * pol)


def report_mer(records, label, index=-1):
    """Print the MER of the monitor from one read_mer step, in dB."""
    values = [(records.reads(MER + 4 * pol)[index] ^ 0x8000) - 0x8000 for pol in range(2)]
    report(f"{label}: monitor MER {values[0] / 256:.1f} and {values[1] / 256:.1f} dB")


def switch_targets(records):
    """Commit targets of the switches, from the counts that the WCOUNT steps read from TUSER."""
    return [int(text.split()[2]) + SWITCH_AHEAD for _, text in records.event_values("WCOUNT")]


def compare_switches(scenario, records, orders):
    """Compare every beat with the model, which takes the sequencer start and each switch at its target."""
    actions = scenario.actions(records)
    for target, order in zip(switch_targets(records), orders):
        front = dict(scenario.cfg["front"], **TRACKING_FRONT)
        front["agc_target"] = int(qam.mean_energy(order))
        actions.append(("commit", target, {"front": front, "slicer": {"order": order},
                                           "acq": dict(ORDER_THRESHOLDS[order])}))
    cfg = dict(scenario.cfg, acq=dict(scenario.cfg["acq"], seq_en=0))
    result = top.model_segment(records, records.segments()[-1], cfg, scenario.taps, actions=actions)
    beats = [top.beat_segments(b)[-1] for b in records.beats]
    top.compare(result, beats, "beats through the order switches", require=switch_targets(records)[-1])
    return result, beats


def judge_locked(records, result, beats, order, from_count, until):
    """Judge the locked beats of one order with counts from from_count up to until against the sent symbols."""
    locked = [[beat for beat in pol_beats if beat[2] >> 35 & 1] for pol_beats in beats]
    top.check_decisions(top.judge_decisions(records, result, locked, order, from_count, until), f"order code {order}")


def tx_switches(records, order):
    """Beat counts near which the transmitter turns to order, polarization H."""
    sent = acq_top.sent_symbols(records)[0]
    index = sent["index"][1:][(sent["order"][1:] == order) & (sent["order"][:-1] != order)]
    return [acq_top.switch_count(records, acq_top.BAUD, int(value)) for value in index]


# Symbols after the transmitter switch before the dense decisions are judged, for the AGC to settle
DENSE_SETTLE = 2000


# Symbols run at the dense order after the transmitter switches, in the CI and the full runs
HOLD_SYMBOLS = {"ci": 4000, "full": 8000}


@pytest.mark.parametrize("length", ["ci", pytest.param("full", marks=pytest.mark.slow)])
@pytest.mark.parametrize("order", [4, 5], ids=["1024qam", "4096qam"])
def test_bring_up_from_qpsk(order, length):
    """The CI run holds the dense order for 4,000 symbols instead of 8,000."""
    scenario = bring_up(f"bring_up_{order}_{length}", order)
    scenario.symbols(HOLD_SYMBOLS[length], every=1000)
    read_mer(scenario)
    records = scenario.run()
    top.check_invariants(records)
    report_mer(records, f"order code {order}")
    target, = switch_targets(records)
    result, beats = compare_switches(scenario, records, [order])
    judge_locked(records, result, beats, 0, 0, target)
    judge_locked(records, result, beats, order, tx_switches(records, order)[0] + DENSE_SETTLE, 1 << 32)
    held = [check_switch(records, pol, target, 0, order, target - SWITCH_AHEAD + 1000) for pol in range(2)]
    assert all(held), "lock lost after the switch"


@pytest.mark.parametrize("length", ["ci", pytest.param("full", marks=pytest.mark.slow)])
def test_round_trip_4096(length):
    """The CI run holds each order for 3,000 symbols instead of 6,000."""
    scenario = bring_up(f"round_trip_4096_{length}", 5)
    scenario.symbols(HOLD_SYMBOLS[length] * 3 // 4, every=1000)
    read_mer(scenario)

    # Switch the transmitter to QPSK first, which the 4096-QAM slicer still decides right
    switch_order(scenario, 0)
    scenario.symbols(SWITCH_AHEAD - TX_MARGIN, every=1000)
    scenario.sim.add("TXORDER", 0)
    scenario.symbols(HOLD_SYMBOLS[length] * 3 // 4, every=1000)
    read_mer(scenario)
    records = scenario.run()
    top.check_invariants(records)
    report_mer(records, "4096-QAM", 0)
    report_mer(records, "back at QPSK")
    up, down = switch_targets(records)
    result, beats = compare_switches(scenario, records, [5, 0])
    judge_locked(records, result, beats, 0, 0, up)
    judge_locked(records, result, beats, 0, down + 500, 1 << 32)
    judge_locked(records, result, beats, 5, tx_switches(records, 5)[0] + DENSE_SETTLE, tx_switches(records, 0)[0] - 200)
    held = [check_switch(records, pol, up, 0, 5, up - SWITCH_AHEAD + 1000) for pol in range(2)]
    held += [check_switch(records, pol, down, 5, 0, down - SWITCH_AHEAD) for pol in range(2)]
    assert all(held), "lock lost after a switch"


# Small build at 1024-QAM

# The accuracy case of the small build: the AGC aimed at the order's mean energy and slow front-end loops
SMALL_1024_FRONT = {"dc_shift": 12, "agc_win": 8, "agc_step": 10, "agc_target": int(qam.mean_energy(4))}


@pytest.mark.xfail(strict=True, raises=adapt_top.BoundMissed,
                   reason="beats bit-exact, but the MER against the transmitted symbols is 33.37 dB, 1.5 dB below "
                   "the 34.87 dB Wiener bound of the 32-tap equalizer on the run, with the fixed matched taps")
def test_small_1024_mer():
    build = top.Build("small")
    baud = 110e6
    nsym = 12000
    cfo = 2000.0
    sim = top.TopRun("small_1024", build, baud, order=4, esn0=36.0, cfo=cfo)
    sim.max_cycles = 4_000_000
    cfg = top.run_cfg(build, baud, order=4)
    cfg["front"].update(SMALL_1024_FRONT)
    taps = top.centre_taps(build)
    sim.preamble(cfg, taps)
    sim.wait_symbols(nsym)
    sim.finish()
    records = sim.run()
    top.check_invariants(records)
    span = records.segments()[-1]
    result = top.model_segment(records, span, cfg, taps)
    beats = [top.beat_segments(b)[-1] for b in records.beats]
    top.compare(result, beats, "1024-QAM beats", require=nsym // 2)

    # Take the MER of the second half from the model, whose beats matched the RTL bit for bit
    mer, flt = top.mer_report(result, "small build, 1024-QAM", records, span, cfg, taps)
    loop = result["carrier"]
    count = loop["z_re"].shape[1]
    sent = adapt_top.symbol_mer(records, span, loop, 0, 4, count // 2, count, baud)
    bound = adapt_top.wiener_bound(records, span, cfg, 4, baud, skip=count // 2, cfo=cfo)[0]
    report(f"small build, 1024-QAM: MER {mer[0]:.2f} dB against the decisions, {sent:.2f} dB against the "
           f"transmitted symbols, floating-point chain {flt[0]:.2f} dB, Wiener bound {bound['mer_db']:.2f} dB")
    assert abs(mer[0] - flt[0]) <= 0.3, "bit-true MER more than 0.3 dB from the floating-point chain"
    if sent < bound["mer_db"] - 1.0:
        raise adapt_top.BoundMissed(f"MER {sent:.2f} dB against the transmitted symbols, more than 1 dB below "
                                    f"the Wiener bound of {bound['mer_db']:.2f} dB")
