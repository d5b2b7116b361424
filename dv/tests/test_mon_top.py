"""Top-level tests of the monitor"""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
from hd_model import chain, mon  # noqa: E402
from test_adapt_top import adapt_fields, band_limit, mode_schedule, schedule_actions, spike_taps, stage  # noqa: E402
from test_top import (ACTION_COUNT, CTRL, Build, TopRun, beat_segments, centre_taps, check_invariants,  # noqa: E402
                      compare, model_segment, run_cfg)

MON_CTRL, MER, MER_ERR, MER_SIG = 0x280, 0x284, 0x28C, 0x294
CAP_ADDR, CAP_DATA_LO, CAP_DATA_HI, CAP_STATUS = 0x2A0, 0x2A4, 0x2A8, 0x2AC
SYMBOL_COUNT = 0x020
CTRL_CAPTURE, CTRL_SNAPSHOT = 1 << 4, 1 << 5


def wait_idle_capture(sim):
    """Wait until the capture or snapshot has started and finished; BUSY rises only at the action's slot."""
    sim.wait_symbols(2)
    sim.add("POLL", f"{CAP_STATUS:03x}", "00000001", "00000000")


def read_capture(sim, count):
    sim.w(CAP_ADDR, 1 << 16)
    for _ in range(count):
        sim.d(CAP_DATA_LO)
        sim.d(CAP_DATA_HI)


def capture_words(records, count):
    low, high = records.reads(CAP_DATA_LO)[-count:], records.reads(CAP_DATA_HI)[-count:]
    return np.array([(hi & 0xF) << 32 | lo for lo, hi in zip(low, high)], np.int64)


def signed16(value):
    return ((value & 0xFFFF) ^ 0x8000) - 0x8000


# MER against the model

def test_mer_against_model():
    build = Build("large")
    baud = 110e6
    width = 8
    sim = TopRun("mon_mer", build, baud, order=2, esn0=28.0)
    band_limit(sim)
    cfg = run_cfg(build, baud, order=2)
    taps = centre_taps(build)
    sim.w(MON_CTRL, width)
    sim.preamble(cfg, taps)
    for _ in range(12):
        sim.wait_symbols(700)
        sim.d(SYMBOL_COUNT)
        for pol in range(build.npol):
            sim.d(MER_ERR + 4 * pol)
            sim.d(MER_SIG + 4 * pol)
            sim.d(MER + 4 * pol)
    sim.finish()
    records = sim.run()
    spans = records.segments()
    result = model_segment(records, spans[-1], cfg, taps)
    beats = [beat_segments(b)[-1] for b in records.beats]
    compare(result, beats, "MER run beats", require=8000)

    # Every read returns the window that closed last before it, with the model's sums and code
    loop = result["carrier"]
    counts = records.reads(SYMBOL_COUNT)
    checked = 0
    for pol in range(build.npol):
        dec = np.stack([loop["d_re"][pol], loop["d_im"][pol]], axis=1)
        err = np.stack([loop["e_re"][pol], loop["e_im"][pol]], axis=1)
        windows = mon.mer_windows(dec, err, width)
        errs = records.reads(MER_ERR + 4 * pol)
        sigs = records.reads(MER_SIG + 4 * pol)
        codes = records.reads(MER + 4 * pol)
        for count, got_err, got_sig, got_code in zip(counts, errs, sigs, codes):
            # The slicer trails the equalizer count, so the last two windows closed before it qualify
            closed = [i for i, c in enumerate(windows["close"]) if c < count]
            assert closed, f"no window closed before count {count}"
            candidates = {(int(windows["err"][i]), int(windows["sig"][i]), int(windows["mer"][i]))
                          for i in closed[-2:]}
            assert (got_err, got_sig, signed16(got_code)) in candidates, \
                f"pol {pol} at count {count}: read {(got_err, got_sig, signed16(got_code))}, model {candidates}"
            checked += 1
        last = signed16(codes[-1]) / 256
        print(f"[top]   pol {pol}: MER {last:.2f} dB over 2^{width} symbols", flush=True)
    print(f"[top]   {checked} MER reads equal the model", flush=True)
    check_invariants(records)


# Constellation capture

def test_capture_read():
    build = Build("large")
    baud = 110e6
    sim = TopRun("mon_capture", build, baud, order=3, esn0=30.0)
    band_limit(sim)
    cfg = run_cfg(build, baud, order=3)
    taps = centre_taps(build)
    sim.w(MON_CTRL, 10 | 1 << 4 | 1 << 8)
    sim.preamble(cfg, taps)
    sim.wait_symbols(500)
    sim.w(CTRL, CTRL_CAPTURE)
    wait_idle_capture(sim)
    sim.d(ACTION_COUNT)
    read_capture(sim, mon.CAP_DEPTH)
    sim.finish()
    records = sim.run()
    spans = records.segments()
    result = model_segment(records, spans[-1], cfg, taps)
    beats = [beat_segments(b)[-1] for b in records.beats]
    compare(result, beats, "capture run beats", require=5000)

    # Rotator output of V from ACTION_COUNT on
    first = records.reads(ACTION_COUNT)[-1]
    loop = result["carrier"]
    values = np.stack([loop["z_re"][1, first: first + mon.CAP_DEPTH], loop["z_im"][1, first: first + mon.CAP_DEPTH]],
                      axis=1)
    want = mon.capture_words(values, first)
    got = capture_words(records, mon.CAP_DEPTH)
    bad = np.flatnonzero(got != want)
    for address in bad[:8]:
        print(f"[top]   address {address}: read {got[address]:09x}, model {want[address]:09x}", flush=True)
    print(f"[top]   capture from count {first}: {mon.CAP_DEPTH - bad.size} of {mon.CAP_DEPTH} words equal",
          flush=True)
    assert bad.size == 0
    check_invariants(records)


# Tap snapshot during CMA

@pytest.mark.parametrize("baud", [110e6, 6e6], ids=["110M", "6M"])
def test_snapshot_during_cma(baud):
    build = Build("large")
    nsym = 2500 if baud > 50e6 else 1500
    sim = TopRun(f"mon_snapshot_{int(baud / 1e6)}M", build, baud, order=3, esn0=30.0)
    band_limit(sim)
    cfg = run_cfg(build, baud, order=3)
    cfg["adapt"] = adapt_fields(build)
    taps = spike_taps(build)
    sim.preamble(cfg, taps)
    stages = [(200, stage(build, "cma", step_cma=(1, 12)))]
    mode_schedule(sim, stages)
    sim.wait_symbols(300)
    sim.w(CTRL, CTRL_SNAPSHOT)
    wait_idle_capture(sim)
    sim.d(ACTION_COUNT)
    read_capture(sim, build.npath * build.ntaps)
    sim.wait_symbols(nsym - 600)
    sim.finish()
    sim.max_cycles = int(nsym * 480e6 / baud) + 2_000_000
    records = sim.run()
    spans = records.segments()

    # Updates are held in the 64 slots from ACTION_COUNT on, and dropped there
    first = records.reads(ACTION_COUNT)[-1]
    actions = schedule_actions(records, stages, first_done=1)
    held, _ = mon.snapshot_hold(first - 1, build.name)
    result = model_segment(records, spans[-1], cfg, taps, actions=actions)
    start, end = spans[-1]
    result_held = chain.run(records.re[:, start:end], records.im[:, start:end],
                            records.valid[:, start:end].astype(bool), cfg, taps, actions=actions, build="large",
                            holds=[(held, mon.SNAP_SLOTS["large"])], keep=[held])
    beats = [beat_segments(b)[-1] for b in records.beats]
    compare(result_held, beats, "beats before and after the snapshot", require=nsym - 100)
    updated = result_held["adapt"]["updated"]
    assert not updated[held: held + mon.SNAP_SLOTS["large"]].any()
    assert updated[held - 1] and updated[held + mon.SNAP_SLOTS["large"]]

    # The snapshot holds the taps that filter the held symbols
    w = result_held["adapt"]["taps"][held]
    want = mon.snapshot_words(np.stack([w.real, w.imag], axis=-1).astype(np.int64))
    got = capture_words(records, build.npath * build.ntaps)
    print(f"[top]   snapshot at count {first}: {int(np.sum(got == want))} of {want.size} words equal", flush=True)
    assert np.array_equal(got, want)
    differs = any(not np.array_equal(a, b) for a, b in zip(result["tdata"], result_held["tdata"]))
    assert differs, "the hold did not change the beats, so the check cannot tell a held run from a free one"
    check_invariants(records)


# Idle entry and exit with a beat on offer

IDLE_BIT = 1 << 3


def test_idle_with_offered_beat():
    build = Build("large")
    baud = 110e6
    sim = TopRun("idle_offered", build, baud, order=0, esn0=30.0)
    cfg = run_cfg(build, baud, order=0)
    taps = centre_taps(build)
    sim.preamble(cfg, taps)
    sim.wait_symbols(400)
    patterns = {"ready high": (1000, 0, 1, 1), "ready low": None, "ready random": (400, 0, 1, 1)}
    for kind, pattern in patterns.items():
        # Offer a beat, then enter idle in the same cycles
        for pol in range(build.npol):
            if pattern is None:
                sim.add("HOLD", pol, 1)
            else:
                sim.add("HOLD", pol, 0)
                sim.add("READY", pol, *pattern)
        sim.wait_symbols(200)
        sim.mark(f"idle with {kind}")
        sim.add("SNAPBEAT")
        sim.w(CTRL, IDLE_BIT)
        sim.add("WAIT", 1500)

        # Release a held sink inside idle mode, then leave idle
        for pol in range(build.npol):
            sim.add("HOLD", pol, 0)
            sim.add("READY", pol, 1000, 0, 1, 1)
        sim.add("WAIT", 1500)
        sim.w(CTRL, 0)
        sim.wait_symbols(400)
    sim.finish()
    records = sim.run()
    offers = [text.split()[1:] for _, text in records.event_values("OFFER")]
    entry = [cycle for cycle, _ in records.event_values("MARK idle with")]
    assert len(entry) == len(patterns)

    for pol in range(build.npol):
        beats = beat_segments(records.beats[pol])[-1]
        counts = [user & 0xFFFFFFFF for _, _, user in beats]
        assert counts == list(range(counts[0], counts[0] + len(counts))), f"pol {pol}: a beat was lost or repeated"
        assert not any(user >> 36 & 1 for _, _, user in beats), f"pol {pol}: gap flag across idle mode"

        # Every beat on offer at an idle entry reaches the sink once and unchanged
        offered = [words for words in offers if int(words[0]) == pol and words[1] == "1"]
        assert offered, f"pol {pol}: no beat was on offer at any idle entry"
        for _, _, tdata, tuser in offered:
            seen = [b for b in beats if b[2] == int(tuser, 16)]
            assert len(seen) == 1 and seen[0][1] == int(tdata, 16), f"pol {pol}: offered beat {tuser} changed"
        print(f"[top]   pol {pol}: {len(beats)} beats in order, {len(offered)} offered beats kept", flush=True)

    # Symbols that left the equalizer before the first idle request are bit-exact
    spans = records.segments()
    result = model_segment(records, spans[-1], cfg, taps)
    first_idle = min(int(words[3], 16) & 0xFFFFFFFF for words in offers)
    before = [[b for b in beat_segments(p)[-1] if (b[2] & 0xFFFFFFFF) < first_idle] for p in records.beats]
    compare(result, before, "beats before idle mode", require=400)
    check_invariants(records)
