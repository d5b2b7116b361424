"""Power control: idle drain and wake sequence, resets in idle, bank trimming and restore."""

import sys
from collections import defaultdict
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import simrun  # noqa: E402
from hd_model import pwr  # noqa: E402

SOURCES = ["rtl/hd_pkg.sv", "rtl/hd_pwr.sv", "dv/tb/hd_pwr_tb.sv"]

# Cycles from an admitted pair to the output buffer write in the testbench's chain
FLIGHT = 2 + 34 + 2
RUN, CLOSE, DRAIN, STOP, IDLE, START, WAKE = range(7)
ALIGN = 64
DECISION_SLOT = 31
AGC_POWER = 0x068
TIM_INTEG = 0x088


def build(name):
    define = "HD_SMALL" if name == "small" else "HD_LARGE"
    return simrun.build(f"pwr_tb_{name}", "hd_pwr_tb", SOURCES, defines=[define])


def run(build_name, mode, tmp_path, seed, strobe_gap=1):
    binary = build(build_name)
    dump = tmp_path / f"pwr_{build_name}_{mode}_{strobe_gap}.txt"
    print(f"[test_pwr] {build_name} build, {mode}, strobe gap {strobe_gap}, seed {seed}",
          flush=True)
    simrun.run(binary, [f"+dump={dump}", f"+mode={mode}", f"+strobe_gap={strobe_gap}"], seed=seed)
    recs = defaultdict(list)
    for line in dump.read_text().splitlines():
        fields = line.split()
        recs[fields[0]].append(fields[1:])
    assert not recs["X"], recs["X"][:5]
    return recs


def cycles_of(recs):
    """Expand the change records of the idle run into per-cycle rows."""
    rows = {}
    for r in recs["C"]:
        values = [int(x) for x in r]
        rows[values[0]] = values[1:]
    last = max(rows)
    out = []
    prev = None
    for c in range(min(rows), last + 1):
        if c in rows:
            prev = rows[c]
        else:
            # Cycles without a record carry no strobe and no slot
            prev = prev[:4] + [0, prev[5], 0] + prev[7:]
        out.append((c, prev))
    return out


class IdleSequence:
    """The idle state table of the power section, one step per cycle."""

    def __init__(self, drain, wake):
        self.drain, self.wake = drain, wake
        self.reset()

    def reset(self):
        self.state, self.count, self.en, self.sample_en, self.src = RUN, 0, 1, 1, 1

    def step(self, rst_n, idle, pair_end):
        if not rst_n:
            self.reset()
            return
        if self.state == RUN:
            if idle:
                self.state = CLOSE
        elif self.state == CLOSE:
            if not idle:
                self.state = RUN
            elif pair_end:
                self.src, self.count, self.state = 0, 0, DRAIN
        elif self.state == DRAIN:
            if not idle:
                self.count, self.state = 0, WAKE
            elif self.count == self.drain - 1:
                self.en, self.state = 0, STOP
            else:
                self.count += 1
        elif self.state == STOP:
            self.sample_en, self.state = 0, IDLE
        elif self.state == IDLE:
            if not idle:
                self.sample_en, self.state = 1, START
        elif self.state == START:
            self.en, self.count, self.state = 1, 0, WAKE
        elif self.state == WAKE:
            if self.count != self.wake - 1:
                self.count += 1
            elif pair_end:
                self.src, self.state = 1, RUN


@pytest.mark.parametrize("build_name", ["large", "small"])
@pytest.mark.parametrize("strobe_gap", [1, 19])
def test_idle(build_name, strobe_gap, tmp_path):
    recs = run(build_name, "idle", tmp_path, seed=11 + strobe_gap, strobe_gap=strobe_gap)
    _, _, drain, wake = (int(x) for x in recs["G"][0])
    seq = IdleSequence(drain, wake)
    rows = cycles_of(recs)
    entries = exits = resets_in_idle = 0
    flight_end = -1
    was_idle_en = False
    started = False
    previous = None
    for c, (rst_n, idle, en, src, strobe, last, _slot, busy, _phase, sample_en) in rows:
        # Registers hold random values until the first reset edge
        if started:
            assert (en, sample_en, src) == (seq.en, seq.sample_en, seq.src), \
                f"cycle {c}: enables {en} {sample_en} source {src}, expected {seq.en} " \
                f"{seq.sample_en} {seq.src} in state {seq.state}"

            # Stop the sample-rate units after the symbol-rate units and start them before, except
            # at a reset edge, which raises both
            assert en <= sample_en, f"cycle {c}: symbol-rate enable high without the sample rate"
            if previous is not None and previous[2] and previous[1] != sample_en:
                assert previous[0] == 0, f"cycle {c}: sample-rate enable moved with the symbol rate high"
        started = started or not rst_n
        previous = (en, sample_en, rst_n)

        # Every admitted pair finds the enables up until it has left the chain
        if rst_n and strobe and last and src:
            flight_end = c + FLIGHT
        if not rst_n:
            flight_end = -1
            if seq.state == IDLE or (was_idle_en and not en):
                resets_in_idle += 1
        elif c <= flight_end:
            assert en, f"cycle {c}: enable low with a symbol in flight"
        if busy:
            assert en, f"cycle {c}: chain valid with the enable low"

        if en == 0 and seq.en == 0 and not was_idle_en:
            entries += 1
        if was_idle_en and en:
            exits += 1
        was_idle_en = en == 0
        seq.step(rst_n, idle, strobe and last)
    assert entries >= 20 and exits >= 20, f"{entries} entries, {exits} exits"
    assert resets_in_idle >= 1, "no reset landed in idle mode"
    print(f"[test_pwr] {len(rows)} cycles, {entries} idle entries, {exits} exits, "
          f"{resets_in_idle} reset cycles in idle", flush=True)


def split_mask(value, npath, nbank):
    return [(value >> (q * nbank)) & ((1 << nbank) - 1) for q in range(npath)]


@pytest.mark.parametrize("build_name", ["large", "small"])
def test_trimming(build_name, tmp_path):
    recs = run(build_name, "trim", tmp_path, seed=21)
    npath, nbank, _, _ = (int(x) for x in recs["G"][0])
    energy = defaultdict(dict)
    for r in recs["N"]:
        cycle, q, b, value = (int(x) for x in r)
        energy[cycle][(q, b)] = value

    events = []
    for r in recs["L"]:
        rec = [int(x) for x in r]
        events.append((rec[0], 2, rec))
    for r in recs["M"]:
        events.append((int(r[0]), 1, None))
    for r in recs["R"]:
        events.append((int(r[0]), 0, int(r[1])))
    seen = []
    for r in recs["Q"]:
        cycle, rst_n, value = int(r[0]), int(r[1]), int(r[2], 16)
        seen.append((cycle, rst_n, split_mask(value, npath, nbank)))
    resets = [c for c, rst_n, _ in seen if not rst_n]
    for c in resets:
        events.append((c, -1, None))
    events.sort(key=lambda e: (e[0], e[1]))

    model = pwr.Trimming("small" if npath == 1 else "large")
    center = int(recs["L"][0][4])
    model.reset(center)
    expected = []
    whole = 0
    for cycle, kind, rec in events:
        if kind == -1:
            model.reset(center)
            continue
        if kind == 0:
            model.restart(rec)
            center = rec
            continue
        if kind == 1:
            model.mse_valid()
            continue
        (_, count, track, trim_en, _center, thresh, release, probe_interval, retrim_windows, mse0, mse1,
         mse_valid, restore_thresh, trim_rise, trim_hold, trim_step) = rec
        cfg = {"trim_en": trim_en, "trim_thresh": thresh, "release_mse": release, "probe_interval": probe_interval,
               "retrim_windows": retrim_windows, "restore_thresh": restore_thresh, "trim_rise": trim_rise,
               "trim_hold": trim_hold, "trim_step": trim_step}
        shown = energy.get(cycle, {})
        table = [[shown.get((q, b), 0) for b in range(nbank)] for q in range(npath)]
        before = model.trim.copy()
        model.slot_end(count, table, (mse0, mse1), track, cfg, pulse=mse_valid)
        if not np.array_equal(model.trim, before):
            mask = [int(sum(int(bit) << b for b, bit in enumerate(row))) for row in model.trim]
            expected.append((cycle + 1, mask))
            whole += any(m == (1 << nbank) - 1 for m in mask)

    observed = [(c, m) for c, rst_n, m in seen if rst_n and c not in resets]
    observed = [(c, m) for c, m in observed if not any(r <= c <= r + 1 for r in resets)]
    expected = [(c, m) for c, m in expected if not any(r <= c <= r + 1 for r in resets)]
    assert observed == expected, f"trim changes {observed[:6]}, expected {expected[:6]}"
    reasons = dict(model.reasons, **{"whole path": whole})
    for reason in ("trim", "grow", "hold", "unsettled", "undo", "whole path", "mse", "restart", "probe", "leave"):
        if reason == "whole path" and npath == 1:
            continue
        assert reasons.get(reason, 0) > 0, f"the run never exercised {reason}: {reasons}"
    print(f"[test_pwr] {len(expected)} trim changes match, reasons {reasons}", flush=True)


def test_idle_top():
    """Idle entry and exit in the whole block, with the sink ready, stalled and random."""
    import test_top as top  # noqa: PLC0415

    build = top.Build("large")
    baud = 110e6
    idle_bit = 1 << 3
    sim = top.TopRun("idle_top", build, baud, order=0, esn0=30.0)
    cfg = top.run_cfg(build, baud, order=0)
    sim.preamble(cfg, top.centre_taps(build))
    sim.wait_symbols(300)
    rng = np.random.default_rng(7)
    for round_no in range(9):
        kind = round_no % 3
        for pol in range(build.npol):
            if kind == 1:
                sim.add("HOLD", pol, 1)
            else:
                sim.add("HOLD", pol, 0)
                sim.add("READY", pol, 1000 if kind == 0 else 500, 0, 1, 1)
        sim.mark(f"idle on {kind}")
        sim.w(top.CTRL, idle_bit)

        # Read the sample-rate status twice once the units have stopped, and twice while running
        hold = int(rng.integers(300, 3000))
        sim.add("WAIT", 200)
        for _ in range(2):
            sim.d(TIM_INTEG)
            sim.d(AGC_POWER)
        sim.add("WAIT", hold - 200)
        for _ in range(2):
            sim.d(TIM_INTEG)
            sim.d(AGC_POWER)
        sim.mark("idle off")
        sim.w(top.CTRL, 0)
        for pol in range(build.npol):
            sim.add("HOLD", pol, 0)
        sim.wait_symbols(int(rng.integers(100, 500)))
        sim.d(AGC_POWER)
        sim.add("WAIT", 50)
        sim.d(AGC_POWER)
    # The reset write clears IDLE, so idle mode is requested again right after it
    sim.mark("software reset in idle")
    sim.w(top.CTRL, idle_bit)
    sim.add("WAIT", 500)
    sim.add("SRST")
    sim.w(top.CTRL, idle_bit)
    sim.add("DPWAIT")
    sim.add("WAIT", 500)
    sim.mark("idle off")
    sim.w(top.CTRL, 0)
    sim.wait_symbols(500)
    sim.finish()
    records = sim.run()
    top.check_invariants(records)

    # Counts run on without a gap or a repeat inside each reset segment (the muted start, the
    # stream after the start-up reset and the stream after the reset in idle mode)
    total = 0
    for pol in range(build.npol):
        groups = top.beat_segments(records.beats[pol])
        assert len(groups) == 3, f"pol {pol}: {len(groups)} count segments, expected 3"
        for group in groups:
            counts = [user & 0xFFFFFFFF for _, _, user in group]
            gaps = [user >> 36 & 1 for _, _, user in group]
            assert counts == list(range(counts[0], counts[0] + len(counts))), \
                f"pol {pol}: symbol lost or repeated"
            assert not any(gaps), f"pol {pol}: gap flag set"
            total += len(counts)

    # No symbol enters while idle holds with the sink always ready
    ons = [c for c, text in records.event_values("MARK idle on 0")]
    offs = [c for c, _ in records.event_values("MARK idle off")]
    for on in ons:
        off = min(c for c in offs if c > on)
        inside = [b for b in records.beats[0] if on + 400 < b[0] < off]
        assert not inside, f"beats during idle from cycle {on} to {off}"
    assert len(ons) == 3

    # The front end and timing unit hold their state through idle mode and move while running
    integ = records.reads(TIM_INTEG)
    power = records.reads(AGC_POWER)
    assert len(integ) == 36 and len(power) == 54, f"{len(integ)} and {len(power)} status reads"
    idle_power = [power[6 * k:6 * k + 4] for k in range(9)]
    run_power = [power[6 * k + 4:6 * k + 6] for k in range(9)]
    for round_no in range(9):
        assert len(set(integ[4 * round_no:4 * round_no + 4])) == 1, f"round {round_no}: integrator moved in idle mode"
        assert len(set(idle_power[round_no])) == 1, f"round {round_no}: AGC power moved in idle mode"
    moving = sum(a != b for a, b in run_power)
    assert moving >= 7, f"AGC power moved in only {moving} of 9 running pairs of reads"
    print(f"[test_pwr] {total} beats in order across {len(offs)} idle exits, status held in 9 idle "
          f"periods and moving in {moving} of 9 running periods", flush=True)
