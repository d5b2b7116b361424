"""Top-level tests of the decision-feedback section"""

import math
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import acq_target  # noqa: E402
import test_acq_top as acq_top  # noqa: E402
import test_top as top  # noqa: E402
from hd_model import acq, chain, dfe, judge, mon, registers  # noqa: E402
import test_adapt_top as adapt_top  # noqa: E402
from test_adapt_top import mode_schedule, schedule_actions, stage  # noqa: E402
from test_mon_top import CTRL_SNAPSHOT, capture_words, read_capture, wait_idle_capture  # noqa: E402

BAUD = 110e6
SAMPLE_RATE = top.SAMPLE_RATE
OFF, SOFT, HARD = dfe.OFF, dfe.SOFT, dfe.HARD
FEEDBACK_PATH = 4
AUTO_INC = 1 << 16
IRQ_GUARD = 1 << 10
LOCKED = acq.STATE_NAMES.index("LOCKED")
STATUS_FALLBACK = (1 << 4, 1 << 5)

SECTION_GAIN_DB = 6.0


class NoLock(AssertionError):
    """No DD lock was declared within the run, with every beat bit-exact."""


class LockLost(AssertionError):
    """The lock was lost where the test needs it held, with every beat bit-exact."""


def report(text):
    print(f"[dfe] {text}", flush=True)


def echo_gain(level_db, phase_deg):
    return 10 ** (level_db / 20) * np.exp(1j * np.radians(phase_deg))


def two_ray_channel(sim, echoes):
    adapt_top.two_ray_channel(sim, echoes, BAUD)


def echo_taps(build, echoes):
    """Feedback taps b[k] of every output for integer echoes (delay, level dB, phase deg), Q2.15.

    After the matched filter and a carrier aligned with the direct path, an echo k symbols late adds
    g s(n - k) to the decision frame, so b[k] = g cancels it.
    """
    taps = np.zeros((build.npol, dfe.DFE_TAPS), complex)
    for delay, level, phase in echoes:
        gain = echo_gain(level, phase) * (1 << 15)
        taps[:, int(delay) - 1] += round(gain.real) + 1j * round(gain.imag)
    return taps


def scaled_centre_taps(build, echoes):
    """Matched centre taps that undo the AGC's scaling of the echo power, so the direct path has unit gain."""
    power = 1.0 + sum(10 ** (level / 10) for _, level, _ in echoes)
    return top.centre_taps(build, scale=math.sqrt(power))


def write_feedback_taps(sim, taps):
    """Write b[1] to b[16] of every section through the tap window, H first."""
    sim.w(top.TAP_ADDR, AUTO_INC | FEEDBACK_PATH << 8)
    for row in taps:
        for value in row:
            sim.w(top.TAP_DATA_I, int(value.real) & 0x3FFFF)
            sim.w(top.TAP_DATA_Q, int(value.imag) & 0x3FFFF)


def read_feedback_taps(sim, build):
    sim.w(top.TAP_ADDR, AUTO_INC | FEEDBACK_PATH << 8)
    for _ in range(build.npol * dfe.DFE_TAPS):
        sim.d(top.TAP_DATA_I)
        sim.d(top.TAP_DATA_Q)


def feedback_words(records, build, index=-1):
    """The feedback taps of the index-th full read of read_feedback_taps."""
    count = build.npol * dfe.DFE_TAPS
    real, imag = records.reads(top.TAP_DATA_I), records.reads(top.TAP_DATA_Q)
    last = len(real) if index == -1 else (index + 1) * count
    values = [((i ^ 0x80000000) - 0x80000000) + 1j * ((q ^ 0x80000000) - 0x80000000)
              for i, q in zip(real[last - count:last], imag[last - count:last])]
    return np.array(values).reshape(build.npol, dfe.DFE_TAPS)


def preamble(sim, cfg, taps, feedback):
    """The common preamble with the feedback taps written while the input is muted.

    The taps are data, so they survive the software reset that starts the stream, and the model takes
    them before symbol 0.
    """
    sim.mark("configure")
    sim.r(0x000, top.ID_VALUE)
    sim.program(cfg)
    sim.load_taps(taps)
    write_feedback_taps(sim, feedback)
    sim.commit_wait()
    sim.start_stream()
    sim.r(0x000, top.ID_VALUE)


def hold_cfg(build, order, **dfe_fields):
    """Fixed equalizer taps (EQ_HOLD), carrier loop open on a channel without offset, section fields."""
    cfg = top.run_cfg(build, BAUD, order=order, carrier_loop=0)
    cfg["dfe"] = dict(dfe.DEFAULT_CFG, **dfe_fields)
    return cfg


def check_decisions(records, result, beats, order, from_count):
    """Judge the decisions of the beats from from_count on against the sent symbols."""
    top.check_decisions(top.judge_decisions(records, result, beats, order, from_count), f"order code {order}")


def check_lock_held(records):
    """Raise LockLost when ACQ_STATUS leaves LOCKED after the first read in LOCKED, and fail on a restart."""
    trace = acq_trace(records)
    locked_from = next((k for k, (_, value) in enumerate(trace) if value & 15 == LOCKED), None)
    assert locked_from is not None, "the link did not lock"
    after = trace[locked_from:]
    left = [cycle for cycle, value in after if value & 15 != LOCKED]
    if left:
        raise LockLost(f"the sequencer left LOCKED, read at cycle {left[0]}")
    assert len({value >> 8 & 15 for _, value in after}) == 1, "a restart was counted"


def later_lock(beats):
    """Count of the first locked beat of the polarization that locked last."""
    counts = [acq_top.lock_counts(pol_beats) for pol_beats in beats]
    assert None not in counts, f"first locked beats {counts}, a polarization never locked"
    return max(counts)


def model_mer(result, first):
    loop = result["carrier"]
    values = []
    for pol in range(len(loop["z_re"])):
        z = loop["z_re"][pol, first:] + 1j * loop["z_im"][pol, first:]
        d = loop["d_re"][pol, first:] + 1j * loop["d_im"][pol, first:]
        values.append(top.mer_db(z, d))
    return values


# Fixed taps, host-written feedback taps in HARD

DEFAULT_OFF = dict(dfe.DEFAULT_CFG)
TWO_RAY = {1: [(4, -6.0, 40.0)], 3: [(3, -10.0, -70.0)]}
TWO_RAY_ESN0 = {1: 30.0, 3: 40.0}


def fixed_feedback_run(name, build, order, nsym):
    echoes = TWO_RAY[order]
    sim = top.TopRun(name, build, BAUD, order=order, esn0=TWO_RAY_ESN0[order])
    two_ray_channel(sim, echoes)
    cfg = hold_cfg(build, order, mode_hold=HARD)
    taps = scaled_centre_taps(build, echoes)
    feedback = echo_taps(build, echoes)
    preamble(sim, cfg, taps, feedback)
    sim.wait_symbols(nsym)
    read_feedback_taps(sim, build)
    sim.finish()
    records = sim.run()
    top.check_invariants(records)
    span = records.segments()[-1]
    result = top.model_segment(records, span, cfg, taps, actions=[("dfe_taps", 0, feedback)])
    beats = [top.beat_segments(b)[-1] for b in records.beats]
    top.compare(result, beats, f"{name} beats", require=nsym // 2)

    # The section must remove the echo that the fixed taps leave
    plain = top.model_segment(records, span, dict(cfg, dfe=dict(DEFAULT_OFF)), taps)
    with_section, without = model_mer(result, nsym // 2), model_mer(plain, nsym // 2)
    report(f"{name}: model MER {np.round(with_section, 2)} dB with the section, {np.round(without, 2)} dB without")
    assert min(np.subtract(with_section, without)) >= SECTION_GAIN_DB, "the section did not remove the echo"
    assert np.array_equal(feedback_words(records, build), feedback), "feedback taps moved in EQ_HOLD"
    check_decisions(records, result, beats, order, 1000)
    return records, result


@pytest.mark.parametrize("order", [1, 3], ids=["16qam", "256qam"])
def test_fixed_feedback_two_ray(order):
    fixed_feedback_run(f"dfe_fixed_{order}", top.Build("large"), order, 4000)


def test_small_build_256qam_two_ray():
    fixed_feedback_run("dfe_small_256", top.Build("small"), 3, 4000)


# Host access through the tap window

def test_feedback_tap_window():
    build = top.Build("large")
    rng = np.random.default_rng(21)
    sim = top.TopRun("dfe_tap_window", build, BAUD, order=1, esn0=30.0)
    cfg = hold_cfg(build, 1)
    taps = top.centre_taps(build)
    first = rng.integers(-3000, 3001, (build.npol, dfe.DFE_TAPS, 2))
    first = first[..., 0] + 1j * first[..., 1]
    second = rng.integers(-(1 << 17), 1 << 17, (build.npol, dfe.DFE_TAPS, 2))
    second = second[..., 0] + 1j * second[..., 1]
    preamble(sim, cfg, taps, first)
    sim.wait_symbols(500)
    read_feedback_taps(sim, build)

    # Overwrite both sections while OFF, read back, then read V alone from its own path
    sim.mark("second tap set")
    write_feedback_taps(sim, second)
    read_feedback_taps(sim, build)
    sim.w(top.TAP_ADDR, AUTO_INC | (FEEDBACK_PATH + 1) << 8 | 5)
    sim.d(top.TAP_DATA_I)
    sim.d(top.TAP_DATA_Q)

    # Switch the section on at a known count, so the model takes the second set from there
    sim.mark("HARD from a committed count")
    sim.w(top.DFE_CTRL, HARD)
    sim.add("WCOUNT", f"{top.COMMIT_COUNT:03x}", 600)
    sim.w(top.COMMIT, 3)
    sim.add("POLL", f"{top.COMMIT:03x}", f"{top.PENDING:08x}", "00000000")
    sim.d(top.COMMIT_DONE)
    sim.wait_symbols(1500)
    read_feedback_taps(sim, build)
    sim.finish()
    records = sim.run()
    top.check_invariants(records)
    assert np.array_equal(feedback_words(records, build, 0), first), "first set read back differs"
    assert np.array_equal(feedback_words(records, build, 1), second), "second set read back differs"
    v5 = records.reads(top.TAP_DATA_I)[2 * build.npol * dfe.DFE_TAPS]
    assert ((v5 ^ 0x80000000) - 0x80000000) == int(second[1, 5].real), "path 5, index 5 read the wrong tap"
    assert np.array_equal(feedback_words(records, build), second), "taps moved in EQ_HOLD"

    at = records.reads(top.COMMIT_DONE)[-1]
    actions = [("dfe_taps", 0, first), ("dfe_taps", at, second), ("commit", at, {"dfe": {"mode_hold": HARD}})]
    result = top.model_segment(records, records.segments()[-1], cfg, taps, actions=actions)
    beats = [top.beat_segments(b)[-1] for b in records.beats]
    top.compare(result, beats, "beats before and after the switch to HARD", require=1500)


# Tap snapshot with the section adapting

def test_snapshot_with_feedback():
    build = top.Build("large")
    nsym = 2500
    echoes = TWO_RAY[1]
    sim = top.TopRun("dfe_snapshot", build, BAUD, order=1, esn0=30.0)
    two_ray_channel(sim, echoes)
    cfg = hold_cfg(build, 1, mode_dd=HARD, step_hard=(1, 12))
    taps = scaled_centre_taps(build, echoes)
    feedback = np.round(echo_taps(build, echoes) / 2)
    preamble(sim, cfg, taps, feedback)
    stages = [(200, stage(build, "dd", step_dd=(1, 15)))]
    mode_schedule(sim, stages)
    sim.wait_symbols(300)
    sim.w(top.CTRL, CTRL_SNAPSHOT)
    wait_idle_capture(sim)
    sim.d(top.ACTION_COUNT)
    words = build.npath * build.ntaps + build.npol * dfe.DFE_TAPS
    read_capture(sim, words)
    sim.wait_symbols(nsym - 600)
    sim.finish()
    records = sim.run()
    top.check_invariants(records)

    first = records.reads(top.ACTION_COUNT)[-1]
    held, _ = mon.snapshot_hold(first - 1, build.name)
    actions = [("dfe_taps", 0, feedback)] + schedule_actions(records, stages, first_done=1)
    start, end = records.segments()[-1]
    result = chain.run(records.re[:, start:end], records.im[:, start:end], records.valid[:, start:end].astype(bool),
                       cfg, taps, actions=actions, build="large", holds=[(held, mon.SNAP_SLOTS["large"])],
                       keep=[held])
    beats = [top.beat_segments(b)[-1] for b in records.beats]
    top.compare(result, beats, "beats around the snapshot", require=nsym - 100)
    updated = result["adapt"]["updated"]
    assert not updated[held: held + mon.SNAP_SLOTS["large"]].any()

    w = result["adapt"]["taps"][held]
    b = result["adapt"]["dfe_taps"][held]
    want = mon.snapshot_words(np.stack([w.real, w.imag], axis=-1).astype(np.int64),
                              np.stack([b.real, b.imag], axis=-1).astype(np.int64))
    got = capture_words(records, words)
    report(f"snapshot at count {first}: {int(np.sum(got == want))} of {want.size} words equal")
    assert np.array_equal(got, want)
    assert not np.array_equal(b, feedback), "the feedback taps did not adapt before the snapshot"


# Resets in mid-traffic with random feedback taps

def test_resets_with_feedback_taps():
    build = top.Build("large")
    rng = np.random.default_rng(9)
    sim = top.TopRun("dfe_resets", build, BAUD, order=0, esn0=30.0)
    cfg = hold_cfg(build, 0, mode_hold=HARD)
    taps = top.centre_taps(build)
    values = rng.integers(-1500, 1501, (build.npol, dfe.DFE_TAPS, 2))
    feedback = values[..., 0] + 1j * values[..., 1]
    preamble(sim, cfg, taps, feedback)
    sim.add("READY", 0, 800, 0, 1, 1)
    sim.wait_symbols(1500)

    sim.mark("software reset in mid-traffic")
    sim.add("SRST")
    sim.add("DPWAIT")
    sim.r(0x000, top.ID_VALUE)
    sim.r(top.DFE_CTRL, HARD)
    sim.wait_symbols(1500)

    sim.mark("hard reset in mid-traffic")
    sim.add("HRST", 20)
    sim.r(0x000, top.ID_VALUE)
    sim.r(top.DFE_CTRL, 0)
    sim.wait_symbols(800)
    read_feedback_taps(sim, build)
    sim.wait_symbols(800)
    sim.finish()
    records = sim.run()
    top.check_invariants(records)
    spans = records.segments()[1:]
    assert len(spans) == 3, f"expected three datapath segments after the start, found {len(spans)}"
    groups = [top.beat_segments(b)[-3:] for b in records.beats]
    assert np.array_equal(feedback_words(records, build), feedback), "feedback taps changed across the resets"

    # Each stretch starts with an empty history and the taps left behind
    kept = [("dfe_taps", 0, feedback)]
    first = top.model_segment(records, spans[0], cfg, taps, actions=kept)
    top.compare(first, [g[0] for g in groups], "before the software reset", require=1000)
    second = top.model_segment(records, spans[1], cfg, taps, actions=kept)
    top.compare(second, [g[1] for g in groups], "after the software reset", require=1000)
    third = top.model_segment(records, spans[2], top.reset_cfg(build), taps, actions=kept)
    top.compare(third, [g[-1] for g in groups], "after the hard reset", require=1000)


# Sequencer with the feedback modes set by registers

# The feedback modes of the blind schedule, with one step per state where the float schedule steps
# through gears, and the guard at the threshold of the guard section
TARGET_DFE = {"mode_cma": SOFT, "mode_sag": HARD, "mode_dd": HARD, "mode_track": HARD, "fallback": SOFT,
              "step_soft": (1, 13), "step_hard": (1, 14), "step_track": (1, 16), "guard_en": 1, "guard_win": 10,
              "guard_trip": 8, "guard_loss": 0, "guard_dwell": 4096}
TARGET_STEPS = {"step_cma": (1, 14), "step_sag": (1, 15), "step_dd": (1, 16)}
ECHO_SYMBOLS = {"ci": 15_000, "full": 30_000}


@pytest.mark.xfail(strict=True, raises=NoLock,
                   reason="No lock within 30,000 symbols on the two-ray channel: the sequencer is in CMA after "
                          "two restarts at the end, the first 12,000 symbols bit-exact with the model")
@pytest.mark.parametrize("length", ["ci", pytest.param("full", marks=pytest.mark.slow)])
def test_echo_8_symbols_256qam_locks(length):
    """The CI run waits 15,000 symbols for the lock instead of 30,000."""
    build = top.Build("large")
    echoes = [(8, -1.0, 30.0)]
    cfg = acq_target.run_cfg(3)
    cfg["adapt"].update(TARGET_STEPS)
    cfg["dfe"] = dict(dfe.DEFAULT_CFG, **TARGET_DFE)
    fields = acq_top.acq_fields(**cfg["acq"])
    sim = top.TopRun(f"dfe_echo_8_{length}", build, BAUD, order=3, esn0=30.0, seed=3)
    sim.max_cycles = 60_000_000
    two_ray_channel(sim, echoes)
    taps = acq_target.centre_taps()

    sim.mark("configure")
    sim.program(cfg)
    for addr, value in target_writes(cfg) + acq_top.acq_writes(dict(fields, seq_en=0)):
        sim.w(addr, value)
    sim.load_taps(taps)
    sim.commit_wait()
    sim.start_stream()
    sim.w(top.CTRL, acq_top.CTRL_START)
    sim.w(acq_top.ACQ_CTRL, acq_top.acq_writes(fields)[0][1])
    sim.commit_wait()
    for _ in range(ECHO_SYMBOLS[length] // 4000 + 1):
        sim.wait_symbols(4000)
        sim.d(acq_top.ACQ_STATUS)
    sim.finish()
    records = sim.run()
    top.check_invariants(records)
    for cycle, text in acq_top.status_trace(records):
        report(f"  cycle {cycle}: {text}")

    # Compare the first 12,000 symbols with the model, then judge the lock
    tagged = records.reads(top.COMMIT_DONE)[1]
    start, end = records.segments()[-1]
    end = min(end, start + int(12200 * SAMPLE_RATE / BAUD))
    result = chain.run(records.re[:, start:end], records.im[:, start:end], records.valid[:, start:end].astype(bool),
                       dict(cfg, acq=dict(fields, seq_en=0)), taps,
                       actions=[("commit", tagged, {"acq": {"seq_en": 1}})], build="large", sequencer=True)
    beats = [[beat for beat in top.beat_segments(b)[-1] if (beat[2] & 0xFFFFFFFF) < 12000] for b in records.beats]
    top.compare(result, beats, "beats with the sequencer and the section", require=6000)
    verdicts = acq_top.judge_locks(records, 3, rate=0.01)
    assert all(v["false_windows"] == 0 for v in verdicts), "lock declared with decision errors above 1 %"
    if not all(v["locked"] for v in verdicts):
        raise NoLock(f"DD lock declared on {sum(v['locked'] for v in verdicts)} of 2 polarizations")


def target_writes(cfg):
    from test_acq_target_top import target_writes as writes  # noqa: PLC0415

    return writes(cfg)


# Guard trip in LOCKED and recovery

GUARD_DFE = {"mode_dd": HARD, "mode_track": HARD, "fallback": SOFT, "step_hard": (1, 14), "step_track": (1, 16),
             "guard_en": 1, "guard_win": 6, "guard_trip": 4, "guard_loss": 0, "guard_dwell": 1000}
GUARD_SURGE = (26_000, 400, -4.0)
GUARD_SYMBOLS = 34_000


@pytest.mark.xfail(strict=True, raises=LockLost,
                   reason="After the 400-symbol surge both guards trip again at every return to ARMED (counts "
                          "25,503, 26,567, 27,631 and 28,695), and the sequencer loses lock on MSE at count 28,704, "
                          "3,200 symbols after the surge, bit-exact with the model")
def test_guard_trip_in_locked():
    scenario = acq_top.Scenario("dfe_guard", order=1, esn0=30.0)
    scenario.cfg["dfe"] = dict(dfe.DEFAULT_CFG, **GUARD_DFE)
    two_ray_channel(scenario.sim, [(3, -10.0, 20.0)])
    start, length, depth = GUARD_SURGE
    scenario.sim.plusargs["fade"] = f"{start}:{length}:{depth}"
    scenario.start()
    scenario.symbols(start - 2000, every=2000)
    scenario.sim.d(top.SAT_COUNT + 4 * 42)
    scenario.sim.d(top.SAT_COUNT + 4 * 43)
    scenario.symbols(GUARD_SYMBOLS - start + 2000, every=2000)
    for index in (42, 43):
        scenario.sim.d(top.SAT_COUNT + 4 * index)
    scenario.sim.d(top.DFE_STATUS)
    records = scenario.run()
    top.check_invariants(records)
    beats = [top.beat_segments(b)[-1] for b in records.beats]
    cfg = dict(scenario.cfg, acq=dict(scenario.cfg["acq"], seq_en=0))
    result = top.model_segment(records, records.segments()[-1], cfg, scenario.taps, actions=scenario.actions(records))
    top.compare(result, beats, "beats through the guard trip", require=GUARD_SYMBOLS // 2)

    trips = [records.reads(top.SAT_COUNT + 4 * index) for index in (42, 43)]
    report(f"guard trips before the surge {[t[0] for t in trips]}, after {[t[-1] for t in trips]}")
    irq = records.reads(top.IRQ_STATUS)[-1]
    status = records.reads(top.DFE_STATUS)[-1]
    assert any(t[-1] > t[0] for t in trips), "the surge tripped neither guard"
    assert irq & IRQ_GUARD, f"IRQ_STATUS 0x{irq:08x} without GUARD"
    assert not status & (STATUS_FALLBACK[0] | STATUS_FALLBACK[1]), f"DFE_STATUS 0x{status:08x} still in fallback"

    # Lock held through the surge, with no restart, and decisions correct after it
    check_lock_held(records)
    surge_end = acq_top.switch_count(records, BAUD, start + length)
    check_decisions(records, result, beats, 1, surge_end + 3000)


# Order switch in tracking with the feedback taps in place

# Lock thresholds per order, 0.6 and 0.9 times 2^22 / (M - 1) at 4096-QAM
SWITCH_THRESHOLDS = {0: {"mse_lock": 0xA3D7, "mse_loss": 0x147AE},
                     5: {"mse_lock": acq.mse_register(600, 5), "mse_loss": acq.mse_register(900, 5)}}
SWITCH_THRESHOLDS[3] = {name: acq.mse_register(mse, 3) for name, mse in
                        zip(("mse_lock", "mse_loss"), acq_target.MSE_THRESHOLDS[3])}
SWITCH_AHEAD = 3000
TX_MARGIN = 1000


def switch_order(scenario, order):
    """Commit the order and its lock thresholds SWITCH_AHEAD symbols after the count of the last beat.

    The front end keeps its settings, because a change of its loop settings in mid-stream is not
    bit-exact between the block and the model.
    """
    sim = scenario.sim
    sim.program(chain._merge(scenario.cfg, {"slicer": {"order": order}}))
    for addr, name in ((acq_top.ACQ_LIMITS["mse_lock"], "mse_lock"), (acq_top.ACQ_LIMITS["mse_loss"], "mse_loss")):
        sim.w(addr, SWITCH_THRESHOLDS[order][name])
    sim.add("WCOUNT", f"{top.COMMIT_COUNT:03x}", SWITCH_AHEAD)
    sim.w(top.COMMIT, 3)
    sim.add("POLL", f"{top.COMMIT:03x}", f"{top.PENDING:08x}", "00000000")
    sim.d(top.COMMIT_DONE)


def check_switch(records, pol, target, old, new):
    """Counts without a gap, the order changing exactly at the target, lock kept from the switch on."""
    beats = top.beat_segments(records.beats[pol])[-1]
    counts = np.array([user & 0xFFFFFFFF for _, _, user in beats])
    orders = np.array([user >> 32 & 7 for _, _, user in beats])
    locks = np.array([user >> 35 & 1 for _, _, user in beats])
    assert np.all(np.diff(counts) == 1), f"pol {pol}: a symbol was lost or repeated"
    near = (counts >= target - 2000) & (counts < target + 2000)
    assert np.all(orders[near & (counts < target)] == old), f"pol {pol}: order {new} before count {target}"
    assert np.all(orders[near & (counts >= target)] == new), f"pol {pol}: order {old} from count {target} on"
    dropped = counts[(counts >= target - SWITCH_AHEAD) & (locks == 0)]
    if dropped.size:
        raise LockLost(f"pol {pol}: lock lost at count {dropped[0]} around the switch at {target}")


# Each plan commits its orders in turn, with the symbols to run after the transmitter follows
SWITCH_PLANS = {"up_and_down": [(5, 5000), (0, 4000)], "round_trip": [(5, 4000), (0, 3000), (5, 3000)]}


def order_switch_run(name, plan):
    """Lock at QPSK with HARD feedback behind a -14 dB echo, then switch to each order of plan in turn.

    The transmitter follows after the receiver on the way up and before it on the way down, so every
    symbol in between is decided by 4096-QAM, whose points lie within 5 LSB of the QPSK points.
    """
    scenario = acq_top.Scenario(name, order=0, esn0=42.0, **SWITCH_THRESHOLDS[0])
    scenario.cfg["dfe"] = dict(dfe.DEFAULT_CFG, mode_dd=HARD, mode_track=HARD, step_hard=(1, 13),
                               step_track=(1, 15))
    two_ray_channel(scenario.sim, [(5, -14.0, 60.0)])
    scenario.start()
    scenario.wait_lock(60000)

    orders = [0] + [order for order, _ in plan]
    for old, (new, hold) in zip(orders, plan):
        switch_order(scenario, new)
        scenario.symbols(SWITCH_AHEAD + TX_MARGIN if new > old else SWITCH_AHEAD - TX_MARGIN, every=1000)
        scenario.sim.add("TXORDER", new)
        scenario.symbols(hold, every=1000)
    records = scenario.run()
    top.check_invariants(records)
    targets = [int(text.split()[2]) + SWITCH_AHEAD for _, text in records.event_values("WCOUNT")]
    done = records.reads(top.COMMIT_DONE)
    assert len(targets) == len(plan) and set(targets) <= set(done), f"switches at {targets}, COMMIT_DONE {done}"

    # Compare every beat with the model, which takes the sequencer start and every switch
    switches = [("commit", at, {"slicer": {"order": order}, "acq": dict(SWITCH_THRESHOLDS[order])})
                for at, order in zip(targets, orders[1:])]
    cfg = dict(scenario.cfg, acq=dict(scenario.cfg["acq"], seq_en=0))
    start, end = records.segments()[-1]
    result = chain.run(records.re[:, start:end], records.im[:, start:end], records.valid[:, start:end].astype(bool),
                       cfg, scenario.taps, actions=scenario.actions(records) + switches, build="large",
                       sequencer=True, keep=targets[1:])
    beats = [top.beat_segments(b)[-1] for b in records.beats]
    top.compare(result, beats, f"beats through {len(plan)} switches", require=targets[-1])

    # Judge the QPSK decisions between the lock and the first switch
    first_lock = later_lock(beats)
    before = [[beat for beat in pol_beats if (beat[2] & 0xFFFFFFFF) < targets[0]] for pol_beats in beats]
    check_decisions(records, result, before, 0, first_lock)

    # Order change at exactly each count, lock held through every switch
    for pol in range(2):
        for old, new, target in zip(orders, orders[1:], targets):
            check_switch(records, pol, target, old, new)

    # Feedback taps in place at every switch after the first and at the end
    kept = [(f"at the switch at {at}", result["adapt"]["dfe_taps"][at]) for at in targets[1:]]
    for label, taps in kept + [("at the end", result["adapt"]["dfe_final"])]:
        report(f"feedback tap b[5] {label} {np.round(taps[:, 4] / 32768, 3)}")
        assert np.all(np.abs(taps[:, 4]) > 0.5 * 10 ** (-14 / 20) * 32768), f"feedback taps not in place {label}"

    # Decisions of every QPSK stretch after a switch
    for index, (at, order) in enumerate(zip(targets, orders[1:])):
        if order == 0:
            until = targets[index + 1] if index + 1 < len(targets) else 1 << 32
            stretch = [[beat for beat in pol_beats if (beat[2] & 0xFFFFFFFF) < until] for pol_beats in beats]
            check_decisions(records, result, stretch, 0, at + 500)


@pytest.mark.parametrize("plan", [
    pytest.param("up_and_down", marks=pytest.mark.xfail(
        strict=True, raises=LockLost,
        reason="Lock is lost at 4096-QAM before the switch back: H at count 19,488 and V at 20,512, 7,240 and "
        "8,264 symbols after the switch at 12,248 (ACQ_MSE_LOSS 900), bit-exact with the model over 60,568 beats")),
    pytest.param("round_trip", marks=pytest.mark.xfail(
        strict=True, raises=LockLost,
        reason="Lock is lost at 4096-QAM before the switch to QPSK: H at count 19,488 and V at 20,512 after the "
        "switch at 12,248 (ACQ_MSE_LOSS 900), bit-exact with the model over 76,598 beats")),
])
def test_order_switch_with_feedback(plan):
    """QPSK to 4096-QAM and back, and once more to 4096-QAM in the round trip."""
    order_switch_run(f"dfe_order_{plan}", SWITCH_PLANS[plan])


# Acquisition from the register reset values

# Echo of each case as (delay in symbols, level dB, phase deg), 256-QAM at 30 dB and +1 % of the
# symbol rate, as in the acquisition target
RESET_ECHOES = {"echo_8": [(8, -1.0, 30.0)], "nonminimum_phase": [(3, 1.0, 30.0)]}
RESET_OFFSET = 0.01
RESET_SYMBOLS = 20_000
RESET_SYMBOLS_SLOW = 60_000
RESET_REASON = ("The reset values do not acquire at 256-QAM: ACQ_CTRL.SEQ_EN and DFE_CTRL reset to 0 and "
                "ACQ_MSE_LOCK to 0xA3D7, above 2^22/255. ACQ_STATUS reads IDLE with no lock at every read of "
                "the 20,000 symbols, and the 39,992 beats are bit-exact with the model")


def reset_value_run(name, echoes, nsym):
    """Write ORDER and the data of both tap stores, start, and only read after that."""
    build = top.Build("large")
    sim = top.TopRun(name, build, BAUD, order=3, esn0=30.0, cfo=RESET_OFFSET * BAUD, seed=3)
    sim.max_cycles = int(2 * nsym * SAMPLE_RATE / BAUD) + 2_000_000
    two_ray_channel(sim, echoes)
    taps = top.centre_taps(build)
    feedback = np.zeros((build.npol, dfe.DFE_TAPS), complex)

    # Load the tap stores, which hold data that no reset clears
    sim.mark("configure")
    sim.w(top.ORDER, 3)
    sim.load_taps(taps)
    write_feedback_taps(sim, feedback)
    sim.commit_wait()

    # Start, then read the state every 4,000 symbols
    sim.start_stream()
    sim.w(top.CTRL, acq_top.CTRL_START)
    for _ in range(nsym // 4000):
        sim.wait_symbols(4000)
        sim.d(acq_top.ACQ_STATUS)
    sim.finish()
    sim.d(top.IRQ_STATUS)
    records = sim.run()
    top.check_invariants(records)
    for cycle, text in acq_top.status_trace(records):
        report(f"  cycle {cycle}: {text}")

    # The model cannot place CTRL.START to a slot, so it needs the sequencer off at reset
    assert not acq.DEFAULT_ACQ["seq_en"], "SEQ_EN resets to 1: map CTRL.START to its slot before comparing"
    cfg = registers.reset_cfg("large")
    cfg["slicer"]["order"] = 3
    result = top.model_segment(records, records.segments()[-1], cfg, taps, actions=[("dfe_taps", 0, feedback)])
    beats = [top.beat_segments(b)[-1] for b in records.beats]
    top.compare(result, beats, f"{name} beats from the reset values", require=nsym - 1000)

    # Judge every polarization that locked before asking for both, so a false lock is never hidden
    # behind the expected miss. The lock windows are judged at the acquisition rate too, because the
    # decision judge passes a lock on the wrong polarization.
    verdicts = acq_top.judge_locks(records, 3)
    assert all(v["false_windows"] == 0 for v in verdicts), "lock declared on a misconverged equalizer"
    first_locks = [acq_top.lock_counts(pol_beats) for pol_beats in beats]
    locked = [pol for pol, count in enumerate(first_locks) if count is not None]
    for pol in locked:
        kept = [[beat for beat in pol_beats if beat[2] >> 35 & 1] for pol_beats in beats]
        top.check_decisions(top.judge_decisions(records, result, kept, 3, first_locks[pol], pols=[pol]),
                            f"locked pol {pol}")
    if None in first_locks:
        raise NoLock(f"DD lock declared on {2 - first_locks.count(None)} of 2 polarizations")


@pytest.mark.xfail(strict=True, raises=NoLock, reason=RESET_REASON)
@pytest.mark.parametrize("case", list(RESET_ECHOES))
def test_reset_values_256qam(case):
    reset_value_run(f"dfe_reset_{case}", RESET_ECHOES[case], RESET_SYMBOLS)


@pytest.mark.slow
@pytest.mark.xfail(strict=True, raises=NoLock,
                   reason="The reset values do not acquire at 256-QAM, as in test_reset_values_256qam. ACQ_STATUS "
                          "reads IDLE with no lock at every read of the 60,000 symbols, and the 120,004 beats are "
                          "bit-exact with the model")
@pytest.mark.parametrize("case", list(RESET_ECHOES))
def test_reset_values_256qam_full(case):
    reset_value_run(f"dfe_reset_{case}_full", RESET_ECHOES[case], RESET_SYMBOLS_SLOW)


# Guard at 256-QAM, reached through an order switch after lock at 16-QAM

# Windows of 1,024 symbols and a threshold of 8, the setting of the guard section for 256-QAM,
# because windows of 64 symbols trip in normal tracking there
GUARD_256_DFE = dict(GUARD_DFE, guard_win=10, guard_trip=8)
GUARD_256_ESN0 = 33.0
GUARD_256_SURGE = (26_000, 400, -4.0)
GUARD_256_SYMBOLS = 40_000
GUARD_256_LOCK_BY = 18_000
GUARD_256_TX_DELAY = 200


def guard_counts(records):
    return [records.reads(top.SAT_COUNT + 4 * index) for index in top.DFE_GUARD_TRIPS]


def acq_trace(records):
    return [(int(row[0]), int(row[2], 16)) for row in records.apb if int(row[1], 16) == acq_top.ACQ_STATUS]


@pytest.mark.xfail(strict=True, raises=LockLost,
                   reason="Both guards trip in normal tracking at 256-QAM before the surge (counts 16,415 and "
                          "18,439 at WIN 10, TRIP 8), trip at the surge (25,583) and again at the return to ARMED "
                          "(27,607), and the link loses lock on MSE at count 27,680, bit-exact with the model over "
                          "66,952 beats")
def test_guard_trip_256qam_in_locked():
    scenario = acq_top.Scenario("dfe_guard_256", order=1, esn0=GUARD_256_ESN0)
    scenario.cfg["dfe"] = dict(dfe.DEFAULT_CFG, **GUARD_256_DFE)
    two_ray_channel(scenario.sim, [(3, -10.0, 20.0)])
    start, length, depth = GUARD_256_SURGE
    scenario.sim.plusargs["fade"] = f"{start}:{length}:{depth}"
    sim = scenario.sim

    # Lock at 16-QAM, then switch the receiver and shortly after it the transmitter
    scenario.start()
    scenario.wait_lock(GUARD_256_LOCK_BY)
    switch_order(scenario, 3)
    scenario.sim.wait_symbols(SWITCH_AHEAD + GUARD_256_TX_DELAY)
    sim.add("TXORDER", 3)
    scenario.symbols(4000, every=1000)
    for index in top.DFE_GUARD_TRIPS:
        sim.d(top.SAT_COUNT + 4 * index)
    sim.d(top.DFE_STATUS)

    # Run through the surge and well past it
    scenario.symbols(GUARD_256_SYMBOLS - GUARD_256_LOCK_BY - SWITCH_AHEAD - 4000, every=2000)
    for index in top.DFE_GUARD_TRIPS:
        sim.d(top.SAT_COUNT + 4 * index)
    sim.d(top.DFE_STATUS)
    records = scenario.run()
    top.check_invariants(records)

    # The switch lands before the surge
    (_, text), = records.event_values("WCOUNT")
    switch = int(text.split()[2]) + SWITCH_AHEAD
    surge_start = acq_top.switch_count(records, BAUD, start)
    surge_end = acq_top.switch_count(records, BAUD, start + length)
    report(f"order switch at count {switch}, surge from count {surge_start} to {surge_end}")
    assert switch in records.reads(top.COMMIT_DONE), f"switch at {switch} not in COMMIT_DONE"
    assert switch + 2000 < surge_start, "the order switch did not land well before the surge"

    # Bit-exact through the switch and the surge
    commit = ("commit", switch, {"slicer": {"order": 3}, "acq": dict(SWITCH_THRESHOLDS[3])})
    cfg = dict(scenario.cfg, acq=dict(scenario.cfg["acq"], seq_en=0))
    result = top.model_segment(records, records.segments()[-1], cfg, scenario.taps,
                               actions=scenario.actions(records) + [commit])
    beats = [top.beat_segments(b)[-1] for b in records.beats]
    top.compare(result, beats, "beats through the switch and the guard trip", require=GUARD_256_SYMBOLS // 2)
    section = result["adapt"]["dfe"]
    tripped = [np.flatnonzero(section["trip"][pol]) for pol in range(2)]
    report(f"model trips at symbols {[list(t[:8]) for t in tripped]}")
    for pol in range(2):
        check_switch(records, pol, switch, 1, 3)

    # Trip counted and raised, then released
    trips = guard_counts(records)
    status = records.reads(top.DFE_STATUS)
    irq = records.reads(top.IRQ_STATUS)[-1]
    report(f"guard trips before the surge {[t[0] for t in trips]}, after {[t[-1] for t in trips]}, "
           f"DFE_STATUS 0x{status[0]:08x} then 0x{status[-1]:08x}")
    assert any(t[-1] > t[0] for t in trips), "the surge tripped neither guard"
    assert irq & IRQ_GUARD, f"IRQ_STATUS 0x{irq:08x} without GUARD"
    assert not status[-1] & (STATUS_FALLBACK[0] | STATUS_FALLBACK[1]), "a guard is still in fallback"

    # Lock held through the surge, with no restart, and decisions correct after it
    check_lock_held(records)
    check_decisions(records, result, beats, 3, surge_end + 3000)


# A guard that keeps tripping ends the lock

GUARD_HELD_DFE = dict(GUARD_DFE, guard_loss=2, guard_dwell=256)
GUARD_HELD_FADE = (18_000, 3000, 25.0)
GUARD_HELD_SYMBOLS = 28_000
GUARD_HELD_SYMBOLS_SLOW = 62_000


def test_guard_held_loses_lock():
    guard_held_run("dfe_guard_held", GUARD_HELD_SYMBOLS, reacquire=False)


@pytest.mark.slow
def test_guard_held_loses_lock_and_reacquires():
    guard_held_run("dfe_guard_held_full", GUARD_HELD_SYMBOLS_SLOW, reacquire=True)


def guard_held_run(name, nsym, reacquire):
    # Loss on MSE is set out of reach, so only the guard can end the lock
    scenario = acq_top.Scenario(name, order=1, esn0=30.0, mse_loss=0xFFFFFF, mse_dd=0xFFFFFF)
    scenario.cfg["dfe"] = dict(dfe.DEFAULT_CFG, **GUARD_HELD_DFE)

    # Keep the acquisition front end and timing gains in LOCKED. The slower tracking AGC rides a 25 dB
    # fade with a shrunken eye and no error bursts on H, and the bursts are what this case needs.
    front = scenario.cfg["front"]
    scenario.cfg["front"] = dict(front, **{f"{name}_track": front[name] for name in ("agc_step", "agc_win",
                                                                                    "iq_step", "dc_shift")})
    scenario.cfg["timing"] = dict(scenario.cfg["timing"], narrow_steps=0)
    two_ray_channel(scenario.sim, [(3, -10.0, 20.0)])
    start, length, depth = GUARD_HELD_FADE
    scenario.sim.plusargs["fade"] = f"{start}:{length}:{depth}"
    sim = scenario.sim

    scenario.start()
    scenario.symbols(start - 2000, every=2000)
    for index in top.DFE_GUARD_TRIPS:
        sim.d(top.SAT_COUNT + 4 * index)
    scenario.symbols(nsym - start + 2000, every=1000)
    for index in top.DFE_GUARD_TRIPS:
        sim.d(top.SAT_COUNT + 4 * index)
    sim.d(top.STATUS)
    records = scenario.run()
    top.check_invariants(records)

    fade_start = acq_top.switch_count(records, BAUD, start)
    fade_end = acq_top.switch_count(records, BAUD, start + length)
    trips = guard_counts(records)
    irq = records.reads(top.IRQ_STATUS)[-1]
    report(f"fade from count {fade_start} to {fade_end}, guard trips {[t[0] for t in trips]} before, "
           f"{[t[-1] for t in trips]} after")
    assert all(t[-1] - t[0] >= GUARD_HELD_DFE["guard_loss"] for t in trips), "fewer trips than the loss run"
    assert irq & IRQ_GUARD, f"IRQ_STATUS 0x{irq:08x} without GUARD"

    # Bit-exact through the held trips
    cfg = dict(scenario.cfg, acq=dict(scenario.cfg["acq"], seq_en=0))
    result = top.model_segment(records, records.segments()[-1], cfg, scenario.taps, actions=scenario.actions(records))
    beats = [top.beat_segments(b)[-1] for b in records.beats]
    top.compare(result, beats, "beats through the held trips", require=nsym // 2)
    requests = [np.flatnonzero(result["adapt"]["dfe"]["loss"][pol]) for pol in range(2)]

    # Judge the LLR signs against the sent symbols from the later lock up to the fade
    first_lock = later_lock(beats)
    before = [[beat for beat in pol_beats if (beat[2] & 0xFFFFFFFF) < fade_start] for pol_beats in beats]
    check_decisions(records, result, before, 1, first_lock)

    # Locked before the fade, lock flag dropped in it after a loss request
    drops = []
    for pol in range(2):
        counts = np.array([user & 0xFFFFFFFF for _, _, user in beats[pol]])
        locks = np.array([user >> 35 & 1 for _, _, user in beats[pol]])
        assert locks[counts < fade_start].any(), f"pol {pol}: no lock before the fade"
        assert locks[counts == fade_start - 1].all(), f"pol {pol}: lock lost before the fade"
        lost = counts[(counts >= fade_start) & (locks == 0)]
        assert lost.size, f"pol {pol}: lock held through the fade"
        drops.append(int(lost[0]))
    report(f"loss requests from counts {[int(r[0]) if r.size else None for r in requests]}, lock dropped at {drops}")
    assert all(drop < fade_end for drop in drops), "the lock dropped only after the fade"
    assert all(r.size and r[0] < drop for r, drop in zip(requests, drops)), "the model saw no loss request"
    if not reacquire:
        return

    # Locked again after the fade, with no false lock
    for pol in range(2):
        assert beats[pol][-1][2] >> 35 & 1, f"pol {pol}: not locked again at the end"
    status = records.reads(top.STATUS)[-1]
    assert status & acq_top.STATUS_LOCK == acq_top.STATUS_LOCK, f"STATUS 0x{status:08x} without both locks"
    verdicts = acq_top.judge_locks(records, 1, skip=(fade_start - 200, max(drops) + 200))
    assert all(v["false_windows"] == 0 for v in verdicts), "false lock"


# Tap snapshot in LOCKED with the section in HARD

SNAPSHOT_DFE = {"mode_dd": HARD, "mode_track": HARD, "step_hard": (1, 14), "step_track": (1, 16)}


def test_snapshot_in_locked():
    build = top.Build("large")
    scenario = acq_top.Scenario("dfe_snapshot_locked", order=1, esn0=30.0)
    scenario.cfg["dfe"] = dict(dfe.DEFAULT_CFG, **SNAPSHOT_DFE)
    two_ray_channel(scenario.sim, TWO_RAY[1])
    sim = scenario.sim
    scenario.start()
    scenario.wait_lock(30000)
    sim.wait_symbols(1000)
    sim.w(top.CTRL, CTRL_SNAPSHOT)
    wait_idle_capture(sim)
    sim.d(top.ACTION_COUNT)
    sim.d(acq_top.ACQ_STATUS)
    words = build.npath * build.ntaps + build.npol * dfe.DFE_TAPS
    read_capture(sim, words)
    sim.wait_symbols(1000)
    records = scenario.run()
    top.check_invariants(records)

    # Model with the snapshot hold, keeping the taps of its first held slot
    first = records.reads(top.ACTION_COUNT)[-1]
    held, _ = mon.snapshot_hold(first - 1, build.name)
    cfg = dict(scenario.cfg, acq=dict(scenario.cfg["acq"], seq_en=0))
    start, end = records.segments()[-1]
    result = chain.run(records.re[:, start:end], records.im[:, start:end], records.valid[:, start:end].astype(bool),
                       cfg, scenario.taps, actions=scenario.actions(records), build="large", sequencer=True,
                       holds=[(held, mon.SNAP_SLOTS["large"])], keep=[held])
    beats = [top.beat_segments(b)[-1] for b in records.beats]
    top.compare(result, beats, "beats around the snapshot in LOCKED", require=held)

    # Taken in LOCKED with the section in HARD and its taps trained
    engine = result["adapt"]
    report(f"snapshot at count {first}, state {acq.STATE_NAMES[engine['states'][held]]}, "
           f"feedback mode {engine['dfe']['mode'][:, held]}")
    assert engine["states"][held] == LOCKED, "the snapshot was not taken in LOCKED"
    assert np.all(engine["dfe"]["mode"][:, held] == HARD), "the section was not in HARD at the snapshot"
    assert not engine["updated"][held: held + mon.SNAP_SLOTS["large"]].any()
    w = engine["taps"][held]
    b = engine["dfe_taps"][held]
    report(f"feedback tap b[4] at the snapshot {np.round(b[:, 3] / 32768, 3)}")
    assert np.all(np.any(b != 0, axis=1)), "the feedback taps did not adapt before the snapshot"
    want = mon.snapshot_words(np.stack([w.real, w.imag], axis=-1).astype(np.int64),
                              np.stack([b.real, b.imag], axis=-1).astype(np.int64))
    got = capture_words(records, words)
    report(f"snapshot words equal to the model: {int(np.sum(got == want))} of {want.size}")
    assert np.array_equal(got, want)

    # Judge the LLR signs against the sent symbols from the later lock on
    first_lock = later_lock(beats)
    check_decisions(records, result, beats, 1, first_lock)
