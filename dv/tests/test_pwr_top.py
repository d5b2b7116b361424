"""Top-level tests of power control"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import test_acq_top as acq_top  # noqa: E402
import test_top as top  # noqa: E402
from test_adapt_top import adapt_fields, adapt_writes  # noqa: E402

PWR_CTRL, TRIM_THRESH, RELEASE_MSE, PROBE_INTERVAL, TRIM_MASK = 0x2C0, 0x2C4, 0x2C8, 0x2CC, 0x2E0
MON_CTRL, MER = 0x280, 0x284
IRQ_LOSS = 1 << 5
LOCK_BIT = 35

# Rain fade: coupling from -45 to -20 dB and an echo of -20 dB 26 samples (about 6 symbols) late
XPOL_CLEAR = 10 ** (-45 / 20)
XPOL_RAIN = 10 ** (-20 / 20)
ECHO_SAMPLE = 26
ECHO_GAIN = 10 ** (-20 / 20)
RAIN_SETTINGS = {"trim_thresh": 0x20, "release_mse": 0x8000, "probe_interval": 0xFFFFFF, "retrim_windows": 4}
RAIN_DELAY = 2000
RAIN_WINDOWS = 36
WINDOW = 1024


def report(text):
    print(f"[pwr] {text}", flush=True)


class PowerRun(top.TopRun):
    """A top-level run whose extra plusargs drive the power wrapper, which can change the channel in mid-run."""

    folder = "tb_power"
    tag = "pwr"
    echo = ("TB", "POWER")


def power_scenario(name, **fields):
    scenario = acq_top.Scenario(name, **fields)
    old = scenario.sim
    scenario.sim = PowerRun(name, old.build, old.baud, order=old.plusargs["order"], esn0=old.plusargs["esn0"])
    scenario.sim.max_cycles = old.max_cycles
    return scenario


def pwr_writes(sim, settings, trim_en=1):
    sim.w(PWR_CTRL, trim_en | settings["retrim_windows"] << 8)
    sim.w(TRIM_THRESH, settings["trim_thresh"])
    sim.w(RELEASE_MSE, settings["release_mse"])
    sim.w(PROBE_INTERVAL, settings["probe_interval"])


def power_events(records, kind):
    """(count, words) of every wrapper line of one kind, in order."""
    found = []
    for line in records.stdout.splitlines():
        if line.startswith(f"POWER: {kind}"):
            words = line.replace(",", "").split()
            found.append((int(words[words.index("count") + 1]), words))
    return found


def signed16(value):
    return ((value & 0xFFFF) ^ 0x8000) - 0x8000


# Design review R2: rain fade after the cross banks are trimmed

def test_rain_fade_restores_cross_banks():
    scenario = power_scenario("pwr_rain", order=1, esn0=30.0, mse_loss=0x28F5C, mse_dd=0x28F5C)
    build = scenario.build
    sim = scenario.sim
    sim.plusargs.update({"xpol_re": XPOL_CLEAR,
                         "rain": f"{RAIN_DELAY}:{XPOL_RAIN:.5f}:{ECHO_SAMPLE}:{ECHO_GAIN:.5f}"})

    # Track with a faster step, so the restored banks converge within a few windows
    scenario.cfg["adapt"] = adapt_fields(build, step_track=(1, 14))
    for addr, value in adapt_writes(scenario.cfg["adapt"]):
        sim.w(addr, value)
    pwr_writes(sim, RAIN_SETTINGS)
    scenario.cfg["pwr"] = dict(RAIN_SETTINGS, trim_en=1)
    sim.w(MON_CTRL, 10)
    scenario.start()
    for _ in range(RAIN_WINDOWS):
        sim.wait_symbols(WINDOW)
        sim.d(acq_top.ACQ_STATUS)
        for pol in range(build.npol):
            sim.d(MER + 4 * pol)
        for path in range(build.npath):
            sim.d(TRIM_MASK + 4 * path)
    records = scenario.run()
    top.check_invariants(records)

    # The cross paths were trimmed in tracking before the fade
    trimmed = power_events(records, "cross paths trimmed")
    fades = power_events(records, "rain fade")
    assert trimmed, "the cross-path banks were never all trimmed in tracking"
    assert fades, "the rain fade was never applied"
    fade = fades[0][0]
    fade_cycle = int(fades[0][1][fades[0][1].index("cycle") + 1])
    trims = [(count, int(words[2], 16)) for count, words in power_events(records, "trim")]
    first_trim = trims[0][0]
    report(f"first trim at count {first_trim}, cross paths trimmed at {trimmed[0][0]}, fade at {fade}")

    # The echo needs taps 12 half-symbols from the reference tap, in banks of the direct paths that
    # were trimmed at the fade
    mask_at_fade = [mask for count, mask in trims if count <= fade][-1]
    offset = round(2 * ECHO_SAMPLE * scenario.baud / 480e6)
    for path in (0, build.npath - 1):
        for tap in (build.ntaps // 2 - offset, build.ntaps // 2 + offset):
            assert mask_at_fade >> (path * 16 + tap // 4) & 1, f"path {path}: bank {tap // 4} not trimmed at the fade"

    # Every bank is restored within two metric windows and the decision delay after the fade
    restores = [count for count, mask in trims if count > fade and mask == 0]
    assert restores, "no restore after the fade"
    delay = restores[0] - fade
    report(f"banks restored {delay} symbols after the fade")
    assert delay <= 2 * WINDOW + 64 + 64
    later = [(count, mask) for count, mask in trims if count > restores[0]]
    for count, mask in later:
        report(f"  trim mask {mask:x} at count {count}")

    # No restart and no loss of lock from the first locked beat on
    locked_from = None
    for pol in range(build.npol):
        beats = top.beat_segments(records.beats[pol])[-1]
        lock = np.array([user >> LOCK_BIT & 1 for _, _, user in beats])
        counts = np.array([user & 0xFFFFFFFF for _, _, user in beats])
        first = int(np.flatnonzero(lock)[0])
        dropped = counts[first:][lock[first:] == 0]
        assert not dropped.size, f"pol {pol}: lock flag dropped at count {dropped[0]}"
        locked_from = max(locked_from or 0, int(counts[first]))
    restarts = [count for count, _ in power_events(records, "restart") if count >= locked_from]
    assert not restarts, f"restart after lock at counts {restarts}"
    assert not records.reads(top.IRQ_STATUS)[-1] & IRQ_LOSS, "LOSS interrupt raised"
    status = [(int(row[0]), int(row[2], 16) & 15) for row in records.apb if int(row[1], 16) == acq_top.ACQ_STATUS]
    states = [state for cycle, state in status if cycle > fade_cycle]
    assert all(state == acq_top.acq.LOCKED for state in states), f"sequencer left LOCKED: {states}"

    # Compare every beat with the model, trims and restores included
    last = min(max(user & 0xFFFFFFFF for _, _, user in top.beat_segments(beats)[-1]) for beats in records.beats)
    report(f"beats compared with the model up to count {last}")
    result = acq_top.check_exact(scenario, records, last + 1)

    # Every mask change of the RTL comes at the count the model gives
    modelled = []
    for first, mask in sorted(result["adapt"]["trim"].items()):
        if first <= last:
            bits = [int(bit) << (16 * path + bank) for path, row in enumerate(mask) for bank, bit in enumerate(row)]
            modelled.append((first, sum(bits)))
    seen = [(count, mask) for count, mask in trims if count <= last]
    report(f"{len(seen)} trim mask changes, {len(modelled)} in the model")
    assert seen == modelled, f"trim masks {seen[:4]}, model {modelled[:4]}"

    # MER falls with the fade and returns to within 1 dB of its value before it
    reads = [(int(row[0]), int(row[1], 16), signed16(int(row[2], 16)) / 256) for row in records.apb]
    for pol in range(build.npol):
        mer = [(cycle, value) for cycle, addr, value in reads if addr == MER + 4 * pol]
        before = [value for cycle, value in mer if cycle < fade_cycle][-1]
        after = [value for cycle, value in mer if cycle > fade_cycle]
        report(f"pol {pol}: MER {before:.2f} dB before the fade, lowest {min(after):.2f} dB, "
               f"last {after[-1]:.2f} dB")
        assert min(after) < before - 3.0, f"pol {pol}: the fade did not lower the MER"
        assert after[-1] >= before - 1.0, f"pol {pol}: MER did not recover"


# Idle mode at the top level

CTRL_IDLE = 1 << 3
UNIT_ENABLES = ("front", "timing", "feq", "adapt", "carrier", "dfe", "slicer", "acq", "mon", "out")


def idle_periods(records):
    """(count, first cycle, end cycle, units whose enable was seen high) of every idle period."""
    periods = []
    for count, words in power_events(records, "idle"):
        high = words[-1]
        units = [name for name, bit in zip(UNIT_ENABLES, high) if bit == "1"]
        periods.append((count, int(words[words.index("cycle") + 1]), int(words[words.index("to") + 1]), units))
    return periods


def test_idle_stops_every_clock_and_relocks():
    scenario = power_scenario("pwr_idle_relock", order=1, esn0=30.0)
    build = scenario.build
    sim = scenario.sim
    scenario.start()
    scenario.wait_lock(acq_top.IID_LOCK_LIMIT)
    sim.wait_symbols(1000)

    # Fill the output buffers, enter idle mode and let the sinks drain them inside it
    for pol in range(build.npol):
        sim.add("HOLD", pol, 1)
    sim.wait_symbols(400)
    sim.mark("idle entry")
    sim.w(top.CTRL, CTRL_IDLE)
    sim.add("WAIT", 1500)
    sim.d(acq_top.ACQ_STATUS)
    for pol in range(build.npol):
        sim.add("HOLD", pol, 0)
        sim.add("READY", pol, 1000, 0, 1, 1)
    sim.add("WAIT", 3000)
    sim.mark("idle exit")
    sim.w(top.CTRL, 0)
    sim.wait_symbols(500)
    sim.d(acq_top.ACQ_STATUS)
    scenario.wait_lock(20000)
    sim.wait_symbols(500)
    records = scenario.run()
    top.check_invariants(records)

    # Every unit enable stays low for the whole idle period
    periods = idle_periods(records)
    assert len(periods) == 1, f"expected one idle period, found {periods}"
    count, first_cycle, end_cycle, high = periods[0]
    report(f"idle from cycle {first_cycle} to {end_cycle}, enables seen high: {high or 'none'}")
    assert not high, f"clock enables high in idle mode: {high}"

    # The buffers drain inside idle mode, and the counts continue without loss or repeat
    for pol in range(build.npol):
        beats = top.beat_segments(records.beats[pol])[-1]
        counts = [user & 0xFFFFFFFF for _, _, user in beats]
        assert counts == list(range(counts[0], counts[0] + len(counts))), f"pol {pol}: a beat was lost or repeated"
        inside = [c for cycle, _, user in beats if first_cycle <= cycle < end_cycle for c in [user & 0xFFFFFFFF]]
        report(f"pol {pol}: {len(inside)} beats delivered inside idle mode, up to count {max(inside, default=None)}")
        assert len(inside) > 100, f"pol {pol}: the output buffer did not drain in idle mode"
        after = [user for cycle, _, user in beats if cycle >= end_cycle]
        exit_count = after[0] & 0xFFFFFFFF

        # Lock is confirmed again on symbols after the exit before it is reported
        lock = np.array([user >> LOCK_BIT & 1 for user in after])
        relock = np.flatnonzero(lock)
        assert relock.size, f"pol {pol}: no lock after idle mode"
        first_locked = after[relock[0]] & 0xFFFFFFFF
        report(f"pol {pol}: first beat after idle {exit_count}, locked again from {first_locked}")
        assert first_locked >= exit_count + 3 * WINDOW, f"pol {pol}: lock reported without new lock windows"

    # The step after the idle request leaves LOCKED for DD, which holds through idle mode until the
    # lock windows after the exit have passed
    states = [value & 15 for value in records.reads(acq_top.ACQ_STATUS)]
    report(f"sequencer states read: {[acq_top.acq.STATE_NAMES[s] for s in states]}")
    assert states[-4] == acq_top.acq.LOCKED, "not locked before idle mode"
    assert states[-3] == acq_top.acq.DD, "the sequencer did not leave LOCKED on the idle request"
    assert states[-2] == acq_top.acq.DD, "the sequencer did not stay in DD after idle mode"
    assert states[-1] == acq_top.acq.LOCKED

    # Both locks, before idle mode and after it, give the sent symbols
    for judged, errors in acq_top.locked_errors(records, 1):
        assert judged >= 1000, f"only {judged} locked beats to judge"
        assert errors <= acq_top.JUDGE_RATE[1] * judged, f"{errors} decision errors in {judged} locked beats"

    # Symbols delivered before the idle request are bit-exact
    entry_cycle = records.event_values("MARK idle entry")[0][0]
    entry_count = min(max(user & 0xFFFFFFFF for cycle, _, user in top.beat_segments(beats)[-1] if cycle < entry_cycle)
                      for beats in records.beats)
    acq_top.check_exact(scenario, records, entry_count + 1)
