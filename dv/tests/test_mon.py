"""Monitor: MER against the model, capture and snapshot words and timing, host read order."""

import sys
from collections import defaultdict
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import simrun  # noqa: E402

SOURCES = [
    "rtl/hd_pkg.sv",
    "rtl/hd_clock_gate.sv",
    "rtl/hd_ram_sp.sv",
    "rtl/hd_mon_log_rom.sv",
    "rtl/hd_mon_mer.sv",
    "rtl/hd_mon.sv",
    "dv/tb/hd_mon_tb.sv",
]

# Idle cycles between four-cycle slots: about 110 Mbaud and about 6 Mbaud
RATES = {"fast": (0, 1), "slow": (72, 80)}

CAP_DEPTH = 4096
FIRST_WIN = 3
POINT_EQ, POINT_ROT, POINT_ERR, POINT_DEC = 0, 1, 2, 3
ACTION_CAPTURE, ACTION_SNAPSHOT, ACTION_BOTH = 1, 2, 3
READ_LATENCY = 3
DFE_TAPS = 16

# Slots a snapshot holds, every tap at four per slot
SNAP_SLOTS = {"large": (4 * 64 + 2 * DFE_TAPS) // 4, "small": (32 + DFE_TAPS) // 4}


def build(name):
    define = "HD_SMALL" if name == "small" else "HD_LARGE"
    return simrun.build(f"mon_tb_{name}", "hd_mon_tb", SOURCES, defines=[define])


def parse(path):
    """Group the dump lines by record type."""
    recs = defaultdict(list)
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if fields:
            recs[fields[0]].append(fields[1:])
    return recs


def run(build_name, rate, tmp_path, seed):
    binary = build(build_name)
    dump = tmp_path / f"mon_{build_name}_{rate}.txt"
    gap_min, gap_max = RATES[rate]
    print(f"[test_mon] {build_name} build, {rate} rate, seed {seed}", flush=True)
    simrun.run(binary, [f"+dump={dump}", f"+gap_min={gap_min}", f"+gap_max={gap_max}"], seed=seed)
    return parse(dump)


class Stimulus:
    """Symbols, valid cycles, slot timing and taps as the testbench drove them."""

    def __init__(self, recs):
        npol, npath, ntaps = (int(x) for x in recs["G"][0])
        self.npol, self.npath, self.ntaps = npol, npath, ntaps
        self.build = "small" if npol == 1 else "large"
        count = max(int(r[0]) for r in recs["Y"]) + 1
        self.values = np.zeros((count, npol, 4, 2), dtype=np.int64)
        for r in recs["Y"]:
            n, p = int(r[0]), int(r[1])
            self.values[n, p] = np.array([int(x) for x in r[2:10]]).reshape(4, 2)
        self.valid = {}
        for r in recs["V"]:
            self.valid[(int(r[0]), int(r[1]))] = int(r[2])
        self.phase3 = {}
        self.hold = {}
        for r in recs["H"]:
            slot, phase, hold, cycle = (int(x) for x in r)
            self.hold[(slot, phase)] = hold
            if phase == 3:
                self.phase3[slot] = cycle
        self.taps = defaultdict(lambda: np.zeros((npath, ntaps, 2), dtype=np.int64))
        for r in recs["W"]:
            slot, q, k, re, im = (int(x) for x in r)
            self.taps[slot][q, k] = (re, im)
        self.dfe_taps = defaultdict(lambda: np.zeros((npol, DFE_TAPS, 2), dtype=np.int64))
        for r in recs["F"]:
            slot, p, k, re, im = (int(x) for x in r)
            self.dfe_taps[slot][p, k] = (re, im)

    def point_value(self, n, point, pol):
        # Y columns: equalizer, rotator, decision, error
        column = {POINT_EQ: 0, POINT_ROT: 1, POINT_DEC: 2, POINT_ERR: 3}[point]
        return self.values[n, pol, column]

    def point_cycle(self, n, point):
        return self.valid[(n, min(point, 2))]


def check_mer(recs, stim, mon):
    """Window results against the model, sampled exactly at the stated latency."""
    count = stim.values.shape[0]
    win = np.full(count, FIRST_WIN, dtype=np.int64)
    for r in sorted(recs["K"], key=lambda r: int(r[0])):
        win[int(r[0]):] = int(r[1])
    observed = {(int(r[0]), int(r[1])): tuple(int(x) for x in r[2:5]) for r in recs["O"]}
    before = {(int(r[0]), int(r[1])): tuple(int(x) for x in r[2:5]) for r in recs["B"]}
    sat_seen = {int(r[0]): int(r[1]) for r in recs["T"]}
    done = max(n for n, _ in observed) + 1
    closes = 0
    saturated = 0
    for p in range(stim.npol):
        dec = stim.values[:done, p, 2]
        err = stim.values[:done, p, 3]
        model = mon.mer_windows(dec, err, win[:done], count0=0)
        last = (0, 0, 0)
        close_at = {int(i): k for k, i in enumerate(model["close"])}
        for n in range(done):
            assert before[(n, p)] == last, f"pol {p} symbol {n}: output changed early"
            if n in close_at:
                k = close_at[n]
                last = (int(model["mer"][k]), int(model["err"][k]), int(model["sig"][k]))
                closes += 1
            assert observed[(n, p)] == last, f"pol {p} symbol {n}: {observed[(n, p)]}, model {last}"
            sat_bit = (sat_seen[n] >> p) & 1
            assert sat_bit == int(model["sat"][n]), f"pol {p} symbol {n}: saturation {sat_bit}"
            saturated += sat_bit
    assert not recs["X"], recs["X"][:3]
    assert saturated > 0, "the full-scale phase never saturated an accumulator"
    print(f"[test_mon] {closes} windows and {saturated} saturated symbols match the model",
          flush=True)


def expected_ram(recs, stim, mon):
    """Replay the actions by the specification's rules; return writes, done and busy events."""
    slots = SNAP_SLOTS[stim.build]
    writes = []
    done = []
    busy = []
    busy_until = -1
    capture = None
    last_snap = None
    for r in recs["A"]:
        cycle, kind, n, point, pol = (int(x) for x in r)
        if kind in (ACTION_SNAPSHOT, ACTION_BOTH):
            if last_snap is not None and last_snap <= n <= last_snap + slots:
                continue
            last_snap = n
            first, last = mon.snapshot_hold(n, stim.build)
            assert (first, last) == (n + 1, n + slots)
            if capture is not None and cycle < capture["end"]:
                writes = [w for w in writes if not (w[2] == capture["id"] and w[0] > cycle + 1)]
                done = [d for d in done if d[2] != capture["id"]]
                busy[-1] = (busy[-1][0], None)
            # Equalizer taps first, then the feedback taps, H section first
            words = mon.snapshot_words(stim.taps[n + 1], stim.dfe_taps[n + 1])
            end = stim.phase3[n + slots] + 2
            for a, word in enumerate(words):
                writes.append((end - 1, a, ("snap", n), int(word)))
            done.append((end, "snapshot", ("snap", n)))
            busy.append((cycle + 1, end))
            busy_until = end
            capture = None
            continue
        if cycle < busy_until:
            continue
        values = np.array([stim.point_value(n + 1 + a, point, pol) for a in range(CAP_DEPTH)])
        words = mon.capture_words(values, n + 1)
        ident = ("cap", n)
        for a, word in enumerate(words):
            writes.append((stim.point_cycle(n + 1 + a, point) + 1, a, ident, int(word)))
        end = stim.point_cycle(n + CAP_DEPTH, point) + 2
        done.append((end, "capture", ident))
        busy.append((cycle + 1, end))
        busy_until = end
        capture = {"id": ident, "end": end}
    return writes, done, busy


def check_capture(recs, stim, mon):
    writes, done, busy = expected_ram(recs, stim, mon)

    # Done pulses
    seen = [(int(r[0]), r[1]) for r in recs["E"]]
    assert seen == [(c, kind) for c, kind, _ in done], f"done pulses {seen}, expected {done}"

    # Busy edges, merged where one operation follows the last directly
    edges = [(int(r[0]), int(r[1])) for r in recs["U"]]
    rises = [c for c, v in edges if v == 1]
    falls = [c for c, v in edges if v == 0]
    merged = []
    for start, end in busy:
        if merged and merged[-1][1] is None:
            merged[-1] = (merged[-1][0], end)
        else:
            merged.append((start, end))
    assert rises == [s for s, _ in merged], f"busy rises {rises}, expected {merged}"
    assert falls == [e for _, e in merged], f"busy falls {falls}, expected {merged}"

    # Reads against the RAM contents at the read
    write_cycles = {w[0] for w in writes}
    order = sorted(writes, key=lambda w: w[0])
    ram = {}
    k = 0
    checked = 0
    for r in recs["R"]:
        start, addr, word, latency = (int(x) for x in r)
        while k < len(order) and order[k][0] <= start:
            ram[order[k][1]] = order[k][3]
            k += 1
        if addr not in ram:
            continue
        assert word == ram[addr], f"read of {addr} at {start}: {word:#x}, expected {ram[addr]:#x}"
        wanted = READ_LATENCY + (1 if start + 1 in write_cycles else 0)
        assert latency == wanted, f"read at {start}: latency {latency}, expected {wanted}"
        checked += 1
    assert checked >= 3 * CAP_DEPTH, f"only {checked} reads checked"

    # Updates held in exactly the snapshot slots
    held = set()
    accepted = [w[2][1] for w in writes if w[2][0] == "snap" and w[1] == 0]
    slots = SNAP_SLOTS[stim.build]
    for n in accepted:
        held.update(range(n + 1, n + slots + 1))
    for (slot, phase), hold in stim.hold.items():
        assert hold == (slot in held), f"slot {slot} phase {phase}: hold {hold}"
    print(f"[test_mon] {checked} reads, {len(done)} done pulses and {len(stim.hold)} slot holds "
          f"match", flush=True)


@pytest.mark.parametrize("build_name", [pytest.param("large", marks=pytest.mark.slow), "small"])
@pytest.mark.parametrize("rate", ["fast", "slow"])
def test_monitor(build_name, rate, tmp_path):
    from hd_model import mon  # noqa: PLC0415

    recs = run(build_name, rate, tmp_path, seed=3 if rate == "fast" else 5)
    stim = Stimulus(recs)
    check_mer(recs, stim, mon)
    check_capture(recs, stim, mon)
