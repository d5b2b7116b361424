"""Tap store and adaptation tests: host access, restart initialization and tap updates"""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import simrun  # noqa: E402
from hd_model import adapt  # noqa: E402
from hd_model.params import D_ADAPT  # noqa: E402

BUILDS = {
    "large": {"define": "HD_LARGE", "npath": 4, "ntaps": 64},
    "small": {"define": "HD_SMALL", "npath": 1, "ntaps": 32},
}
SOURCES = [
    "rtl/hd_pkg.sv",
    "dv/tb/hd_tb_pkg.sv",
    "rtl/hd_clock_gate.sv",
    "rtl/hd_csa.sv",
    "rtl/hd_booth.sv",
    "rtl/hd_adapt_square.sv",
    "rtl/hd_adapt_reflect.sv",
    "rtl/hd_adapt_energy.sv",
    "rtl/hd_adapt_cma.sv",
    "rtl/hd_adapt_err.sv",
    "rtl/hd_adapt_init.sv",
    "rtl/hd_adapt_lane.sv",
    "rtl/hd_adapt.sv",
    "dv/tb/hd_adapt_tb.sv",
]
MODES = {"center": 0, "keep_h": 1, "keep_v": 2, "auto": 3}
HH, HV, VH, VV = 0, 1, 2, 3
ONE = 1 << 15
TAP_MIN, TAP_MAX = -(1 << 17), (1 << 17) - 1
# Extra fraction bits of the lane accumulator
LANE_FRACTION = adapt.LaneWidths().fraction


class Build:
    def __init__(self, name):
        self.name = name
        self.npath = BUILDS[name]["npath"]
        self.ntaps = BUILDS[name]["ntaps"]
        self.small = name == "small"
        self.walk = self.npath * self.ntaps // 4


def settle(build):
    """Wait that lets a whole bank energy pass see taps written before it, so INIT_AUTO sees them."""
    return f"Q {2 * build.walk}"


def make_sim(name):
    print(f"\n[adapt] building the {name} testbench", flush=True)
    binary = simrun.build(f"adapt3_{name}", "hd_adapt_tb", SOURCES, defines=[BUILDS[name]["define"]])
    return Build(name), binary


@pytest.fixture(scope="module", params=[pytest.param("large", marks=pytest.mark.slow), "small"])
def sim(request):
    return make_sim(request.param)


@pytest.fixture(scope="module")
def large_sim():
    return make_sim("large")


@pytest.fixture(scope="module")
def small_sim():
    return make_sim("small")


# Stimulus, run and dump

def run_stim(sim, name, lines, seed=1):
    build, binary = sim
    folder = simrun.BUILD / f"adapt3_{build.name}" / "cases"
    folder.mkdir(parents=True, exist_ok=True)
    stim = folder / f"{name}.stim"
    dump = folder / f"{name}.dump"
    stim.write_text("\n".join(lines) + "\n")
    print(f"[adapt] {build.name} {name}: {len(lines)} stimulus records", flush=True)
    simrun.run(binary, [f"+stim={stim}", f"+dump={dump}"], seed=seed)
    return parse_dump(dump, build)


def tap_pair(text):
    """Split a hex ctap_t word into signed (re, im)."""
    word = int(text, 16)
    re, im = word >> 18, word & 0x3FFFF
    return tuple(v - (1 << 18) if v >> 17 else v for v in (re, im))


def parse_dump(path, build):
    out = {k: [] for k in ("I", "U", "O", "D", "M", "T", "F", "H", "Z", "S", "P", "X", "Y", "B")}
    snapshot = None
    for line in path.read_text().split("\n"):
        f = line.split()
        if not f:
            continue
        code = f[0]
        if code == "T":
            p, k = int(f[1]), int(f[2])
            if snapshot is None or (p == 0 and k == 0):
                snapshot = {"re": np.zeros((build.npath, build.ntaps), np.int64),
                            "im": np.zeros((build.npath, build.ntaps), np.int64),
                            "extra": np.zeros((build.npath, build.ntaps, 2), np.int64)}
                out["T"].append(snapshot)
            snapshot["re"][p, k], snapshot["im"][p, k] = tap_pair(f[3])
            extra = int(f[4], 16)
            snapshot["extra"][p, k] = (extra >> LANE_FRACTION, extra & ((1 << LANE_FRACTION) - 1))
        elif code in ("O", "F"):
            out[code].append((int(f[1]), [f[2][::-1][p] == "1" for p in range(len(f[2]))]))
        elif code == "D":
            out["D"].append((int(f[1]), int(f[2])) + tap_pair(f[3]))
        elif code == "S":
            out["S"].append(tuple(int(v) for v in f[1:-1]) + (int(f[-1], 16),))
        elif code in out:
            out[code].append(tuple(int(v) for v in f[1:]))
        else:
            raise AssertionError(f"unknown dump record {line}")
    return out


def write_lines(taps_re, taps_im, unwritten=()):
    lines = []
    npath, ntaps = taps_re.shape
    for p in range(npath):
        for k in range(ntaps):
            if (p, k) not in unwritten:
                lines.append(f"W {p} {k} {taps_re[p, k]} {taps_im[p, k]}")
    return lines


def model_init(build, before, mode, center):

    taps = before["re"].astype(np.float64) + 1j * before["im"].astype(np.float64)
    result = adapt.init_taps(taps, mode, center, build=build.name)
    new = np.asarray(result["taps"])
    return new.real.astype(np.int64), new.imag.astype(np.int64), np.asarray(result["sat"], bool)


def written_rows(build, before, mode):
    """Rows an initialization rewrites, from the document's mode table."""
    if build.small or mode == "center":
        return set(range(build.npath))
    if mode == "auto":
        mode = "keep_v" if port_v_heavier(before) else "keep_h"
    return {HH, HV} if mode == "keep_v" else {VH, VV}


def port_v_heavier(snapshot):
    """Bank energies, floor(sum of four squares / 2^14), of input V above those of input H."""
    power = (snapshot["re"] ** 2 + snapshot["im"] ** 2).reshape(snapshot["re"].shape[0], -1, 4).sum(axis=2)
    energy = power >> 14
    return int(energy[[HV, VV]].sum()) > int(energy[[HH, VH]].sum())


def check_restart_timing(dump, restarts):
    """Every restart changes the taps at the edge that ends phase 3 of its own slot."""
    assert len(dump["I"]) == restarts, f"{len(dump['I'])} restarts seen"
    for (start,) in dump["I"]:
        changes = [u for u in dump["U"] if start <= u[0] <= start + 8]
        for cycle, prev_valid, prev_phase in changes:
            assert cycle == start + 4 and prev_valid == 1 and prev_phase == 3, \
                f"taps changed in cycle {cycle}, restart in {start}"
        for cycle, _ in [o for o in dump["O"] if start <= o[0] <= start + 8]:
            assert cycle == start + 4, f"saturation flag in cycle {cycle}, restart in {start}"


def sat_after(dump, start, npath):
    flags = [o[1] for o in dump["O"] if o[0] == start + 4]
    return np.array(flags[0] if flags else [False] * npath, bool)


def random_taps(rng, build, scale=TAP_MAX):
    shape = (build.npath, build.ntaps)
    return rng.integers(-scale - 1, scale + 1, shape), rng.integers(-scale - 1, scale + 1, shape)


def init_case(sim, name, mode, center, taps, unwritten=(), gap_max=0, seed=1):
    """Write taps, restart once, and compare with the model."""
    build, _ = sim
    lines = [f"C {MODES[mode]} {center} 15", f"P {gap_max}"]
    lines += write_lines(taps[0], taps[1], unwritten)
    lines += [settle(build) if mode == "auto" else "Q 3", "Z", "I", "Z"]
    dump = run_stim(sim, name, lines, seed)
    assert len(dump["T"]) == 2
    before, after = dump["T"]
    check_restart_timing(dump, 1)

    want_re, want_im, want_sat = model_init(build, before, mode, center)
    bad = np.argwhere((after["re"] != want_re) | (after["im"] != want_im))
    for p, k in bad[:5]:
        print(f"  path {p} tap {k}: expected ({want_re[p, k]}, {want_im[p, k]}), "
              f"seen ({after['re'][p, k]}, {after['im'][p, k]})")
    assert bad.size == 0, f"{len(bad)} taps differ from hd_model.adapt"
    seen_sat = sat_after(dump, dump["I"][0][0], build.npath)
    assert np.array_equal(seen_sat, want_sat), f"o_sat {seen_sat}, expected {want_sat}"

    # Written rows lose their extra bits, kept rows keep them
    rows = written_rows(build, before, mode)
    for p in range(build.npath):
        if p in rows:
            assert not after["extra"][p].any(), f"extra bits left in written path {p}"
        else:
            assert np.array_equal(after["extra"][p], before["extra"][p]), f"kept path {p} changed"
    return before, after, seen_sat


# Tests

def test_host_write_read(sim):
    build, _ = sim
    rng = np.random.default_rng(5)
    lines = ["C 0 0 15", "P 3"]
    expected = {}
    for _ in range(200):
        p, k = int(rng.integers(build.npath)), int(rng.integers(build.ntaps))
        re, im = (int(v) for v in rng.integers(TAP_MIN, TAP_MAX + 1, 2))
        lines.append(f"W {p} {k} {re} {im}")
        expected[(p, k)] = (re, im)
        if rng.integers(3) == 0:
            lines.append(f"R {p} {k}")
    for p, k in expected:
        lines.append(f"R {p} {k}")
    lines.append("Z")
    dump = run_stim(sim, "host", lines)
    assert len(dump["D"]) >= len(expected)
    last = {}
    for p, k, re, im in dump["D"]:
        last[(p, k)] = (re, im)
    for key, value in expected.items():
        assert last[key] == value, f"read of path {key[0]} tap {key[1]}"
    snap = dump["T"][-1]
    for (p, k), (re, im) in expected.items():
        assert (snap["re"][p, k], snap["im"][p, k]) == (re, im)
        assert not snap["extra"][p, k].any(), "host write left extra bits"
    assert not dump["I"] and not dump["O"]


def test_host_read_is_registered(sim):
    build, _ = sim
    lines = ["C 0 0 15", "W 0 3 1234 -77", "R 0 3", "K 0 3 -5 6", "R 0 3"]
    dump = run_stim(sim, "host_timing", lines)
    # The read register follows the write one cycle later
    assert [d[2:] for d in dump["D"]] == [(1234, -77), (1234, -77), (-5, 6), (-5, 6)]


@pytest.mark.parametrize("mode", ["center", "keep_h", "keep_v", "auto"])
def test_init_mode(sim, mode):
    build, _ = sim
    rng = np.random.default_rng(100 + MODES[mode])
    for case in range(3):
        center = int(rng.integers(build.ntaps))
        taps = random_taps(rng, build)
        # Put -2^17 where the reflection reads it, to exercise the saturation
        if case != 2 and not build.small:
            for p in (HH, HV, VH, VV):
                taps[0][p, center] = TAP_MIN
                taps[1][p, center] = TAP_MIN
        unwritten = {(HH, k) for k in range(6)}
        if not build.small:
            unwritten |= {(VV, k) for k in range(4)}
        _, _, seen_sat = init_case(sim, f"init_{mode}_{case}", mode, center, taps, unwritten,
                                   gap_max=2 * case, seed=case + 1)
        if case != 2 and mode != "center" and not build.small:
            assert seen_sat.any(), "the saturation of a negated -2^17 was not exercised"


def test_center_explicit(sim):
    build, _ = sim
    rng = np.random.default_rng(7)
    center = 13
    _, after, seen_sat = init_case(sim, "center_explicit", "center", center, random_taps(rng, build))
    want = np.zeros((build.npath, build.ntaps), np.int64)
    want[HH, center] = ONE
    if not build.small:
        want[VV, center] = ONE
    assert np.array_equal(after["re"], want) and not after["im"].any()
    assert not seen_sat.any()


def test_small_modes_act_as_center(small_sim):
    sim = small_sim
    build, _ = sim
    rng = np.random.default_rng(9)
    for mode in ("keep_h", "keep_v", "auto"):
        _, after, _ = init_case(sim, f"small_{mode}", mode, 5, random_taps(rng, build))
        want = np.zeros((1, build.ntaps), np.int64)
        want[HH, 5] = ONE
        assert np.array_equal(after["re"], want) and not after["im"].any()


@pytest.mark.slow
def test_reflect_spike(large_sim):
    sim = large_sim
    build, _ = sim
    center, j, m = 20, 17, 35
    shape = (build.npath, build.ntaps)
    taps = (np.zeros(shape, np.int64), np.zeros(shape, np.int64))
    taps[0][HH, j], taps[1][HH, j] = 1000, 300
    taps[0][HV, m], taps[1][HV, m] = -400, TAP_MIN
    taps[0][HV, 2], taps[1][HV, 2] = TAP_MIN, 9
    taps[0][VV, 7], taps[1][VV, 7] = 55, 66
    _, after, seen_sat = init_case(sim, "reflect_spike", "keep_h", center, taps)
    want_re = np.zeros(shape, np.int64)
    want_im = np.zeros(shape, np.int64)
    want_re[HH, j], want_im[HH, j] = 1000, 300
    want_re[HV, m], want_im[HV, m] = -400, TAP_MIN
    want_re[HV, 2], want_im[HV, 2] = TAP_MIN, 9
    want_re[VV, 2 * center - j], want_im[VV, 2 * center - j] = 1000, -300
    want_re[VH, 2 * center - m], want_im[VH, 2 * center - m] = 400, TAP_MIN
    want_re[VH, 2 * center - 2], want_im[VH, 2 * center - 2] = TAP_MAX, 9
    assert np.array_equal(after["re"], want_re) and np.array_equal(after["im"], want_im)
    assert list(seen_sat) == [False, False, True, False]


@pytest.mark.slow
def test_auto_converged_on_v(large_sim):
    sim = large_sim
    build, _ = sim
    # Both outputs locked to the V input, the H row's energy sits on its cross path
    center = 31
    shape = (build.npath, build.ntaps)
    taps = (np.zeros(shape, np.int64), np.zeros(shape, np.int64))
    taps[0][HV, center], taps[1][HV, center] = 20000, -9000
    taps[0][VV, center], taps[1][VV, center] = 21000, 8000
    taps[0][VV, center + 1], taps[1][VV, center + 1] = 3000, -1000
    taps[0][HH, center - 1] = 100
    _, after, _ = init_case(sim, "auto_on_v", "auto", center, taps, gap_max=3)
    # The V row is kept and the H row is rebuilt from it
    assert after["re"][VV, center] == 21000 and after["im"][VV, center] == 8000
    assert after["re"][HH, center] == 21000 and after["im"][HH, center] == -8000
    assert after["re"][HH, center - 1] == 3000 and after["im"][HH, center - 1] == 1000
    assert not after["re"][HV].any() and not after["im"][HV].any()


@pytest.mark.slow
def test_auto_equal_energy_keeps_h(large_sim):
    sim = large_sim
    build, _ = sim
    center = 10
    shape = (build.npath, build.ntaps)
    taps = (np.zeros(shape, np.int64), np.zeros(shape, np.int64))
    # Both inputs weigh 15 + 36 in bank energy units, although input V is 4,653 ahead before the floor
    taps[0][HH, 3], taps[1][HH, 3] = 300, 400
    taps[0][HV, 9], taps[1][HV, 9] = -500, 0
    taps[0][VV, 4] = 777
    taps[0][VH, 40] = 774
    _, after, _ = init_case(sim, "auto_equal", "auto", center, taps)
    assert after["re"][VV, 17] == 300 and after["im"][VV, 17] == -400
    assert after["re"][VH, 11] == 500 and after["im"][VH, 11] == 0
    assert after["re"][VV, 4] == 0


@pytest.mark.slow
def test_auto_restart_under_other_mode(large_sim):
    """A restart that asks for INIT_AUTO finds a current comparison whatever mode is committed."""
    sim = large_sim
    build, _ = sim
    rng = np.random.default_rng(37)
    center = 30
    cases = (("center", True), ("keep_h", False), ("keep_v", True), ("keep_h", True))
    lines = ["P 1"]
    for committed, cross_heavy in cases:
        taps = random_taps(rng, build, 20000)
        heavy = HV if cross_heavy else HH
        taps[0][heavy] *= 4
        taps[1][heavy] *= 4
        lines += [f"C {MODES[committed]} {center} 15"] + write_lines(taps[0], taps[1])
        lines += [settle(build), "O 3", "Z", "I", "Z", "O -1", "Q 1"]
    dump = run_stim(sim, "auto_other_mode", lines, seed=9)
    check_restart_timing(dump, len(cases))
    assert [m[0] for m in dump["M"]] == [MODES["auto"]] * len(cases), "restart did not ask for INIT_AUTO"
    for i, (committed, cross_heavy) in enumerate(cases):
        before, after = dump["T"][2 * i], dump["T"][2 * i + 1]
        rows = written_rows(build, before, "auto")
        print(f"[adapt] committed {committed}: rows {sorted(rows)} rewritten", flush=True)
        assert rows == ({HH, HV} if cross_heavy else {VH, VV}), "the stimulus did not set the heavier row"
        want_re, want_im, want_sat = model_init(build, before, "auto", center)
        assert np.array_equal(after["re"], want_re) and np.array_equal(after["im"], want_im), \
            f"restart {i} under committed {committed} did not follow the current comparison"
        seen_sat = sat_after(dump, dump["I"][i][0], build.npath)
        assert np.array_equal(seen_sat, want_sat), f"o_sat {seen_sat}, expected {want_sat}"


def test_energy_walk(sim):
    """One bank per slot in walk order, each value replaced only when the walk reaches its bank."""
    build, _ = sim
    rng = np.random.default_rng(180)
    nbank = build.ntaps // 4
    taps = random_taps(rng, build)
    lines = ["P 0", "V 3000 3000 200", "B 1"] + write_lines(taps[0], taps[1]) + [f"Q {build.walk + 3}"]
    # Rewrite the last bank of the first path and wait for a full pass after it
    lines += [f"W 0 {build.ntaps - 4 + k} {TAP_MIN} {TAP_MAX}" for k in range(4)]
    lines += [settle(build)] + pause_dump()
    dump, _, _ = check_adapt(sim, "energy_walk", lines, seed=6)

    # Each slot changes only the bank that the walk measured in it
    samples = {}
    for count, q, b, value in dump["B"]:
        samples.setdefault(count, np.zeros((build.npath, nbank), np.int64))[q, b] = value
    counts = sorted(samples)
    changed = 0
    for before, after in zip(counts, counts[1:]):
        moved = np.argwhere(samples[after] != samples[before])
        for q, b in moved:
            assert q * nbank + b == after % build.walk, f"bank {q}/{b} changed in slot {after}"
        changed += len(moved)
    print(f"[adapt] {build.name} energy walk: {len(counts)} slots sampled, {changed} bank changes", flush=True)
    assert changed >= build.walk, "too few bank changes to check the walk order"

    # The last sample equals the energies of the dumped taps, computed here from the format
    snap = dump["T"][-1]
    power = (snap["re"] ** 2 + snap["im"] ** 2).reshape(build.npath, nbank, 4).sum(axis=2)
    assert np.array_equal(samples[counts[-1]], power >> 14), "energies after a full pass differ from the taps"
    assert samples[counts[-1]][0, nbank - 1] == (4 * (TAP_MIN ** 2 + TAP_MAX ** 2)) >> 14, "rewritten bank not measured"


@pytest.mark.slow
def test_auto_uses_the_last_full_pass(large_sim):
    """INIT_AUTO decides from the pass that ended before the restart, not from the taps of its slot."""
    sim = large_sim
    build, _ = sim
    center = 30
    shape = (build.npath, build.ntaps)
    taps = (np.zeros(shape, np.int64), np.zeros(shape, np.int64))
    taps[0][HH, center] = 20000
    taps[0][VV, center + 2] = 5000
    lines = ["P 0", f"C {MODES['auto']} {center} 15", "B 1"] + write_lines(taps[0], taps[1]) + [settle(build)]

    # Input V becomes heavier two writes before a restart, which therefore still keeps H
    lines += [f"W {HV} {center} 30000 0", f"W {VV} {center} 0 30000"] + pause_dump() + ["I"] + pause_dump()

    # After a full pass the same taps keep V
    lines += write_lines(taps[0], taps[1]) + [f"W {HV} {center} 30000 0", f"W {VV} {center} 0 30000"]
    lines += [settle(build)] + pause_dump() + ["I"] + pause_dump()
    dump, _, _ = check_adapt(sim, "auto_last_pass", lines, seed=8)
    check_restart_timing(dump, 2)
    stale_before, stale_after, fresh_before, fresh_after = dump["T"][:4]
    assert port_v_heavier(stale_before) and port_v_heavier(fresh_before), "input V is not the heavier one"
    assert np.array_equal(stale_after["re"][HV], stale_before["re"][HV]), "the first restart did not keep H"
    assert np.array_equal(fresh_after["re"][VV], fresh_before["re"][VV]), "the second restart did not keep V"


def test_repeated_restarts_with_gaps(sim):
    build, _ = sim
    rng = np.random.default_rng(23)
    taps = random_taps(rng, build, 60000)
    lines = ["C 1 30 15", "P 4"] + write_lines(taps[0], taps[1]) + ["Q 3"]
    for mode, center in (("keep_h", 30), ("keep_v", 12), ("auto", 40), ("center", 3)):
        lines += [f"C {MODES[mode]} {center % build.ntaps} 15", settle(build) if mode == "auto" else "Q 3", "Z",
                  "I", "Z"]
    dump = run_stim(sim, "repeated", lines, seed=5)
    check_restart_timing(dump, 4)
    snaps = dump["T"]
    assert len(snaps) == 8
    for i, (mode, center) in enumerate((("keep_h", 30), ("keep_v", 12), ("auto", 40), ("center", 3))):
        want_re, want_im, _ = model_init(build, snaps[2 * i], mode, center % build.ntaps)
        assert np.array_equal(snaps[2 * i + 1]["re"], want_re), f"restart {i} ({mode})"
        assert np.array_equal(snaps[2 * i + 1]["im"], want_im), f"restart {i} ({mode})"


def test_taps_survive_reset(sim):
    build, _ = sim
    rng = np.random.default_rng(29)
    taps = random_taps(rng, build)
    lines = ["C 0 7 15", "P 1"] + write_lines(taps[0], taps[1]) + ["Q 2", "Z", "X 8", "Q 2", "Z"]
    dump = run_stim(sim, "reset", lines)
    before, after = dump["T"]
    assert np.array_equal(before["re"], taps[0]) and np.array_equal(before["im"], taps[1])
    assert np.array_equal(after["re"], taps[0]) and np.array_equal(after["im"], taps[1])


def test_writes_while_disabled(sim):
    build, _ = sim
    rng = np.random.default_rng(31)
    taps = random_taps(rng, build)
    center = 9

    # Host writes and reads with the unit clock enable low
    lines = ["C 0 0 15", "P 2", "E 0"] + write_lines(taps[0], taps[1])
    lines += [f"R {p} {k}" for p in range(build.npath) for k in (0, center, build.ntaps - 1)]
    lines += ["K 0 3 -4321 765", "Z"]

    # Restarts with the enable still low
    lines += [f"C {MODES['keep_h']} {center} 15", "Q 2", "Z", "I", "Z"]
    lines += [f"C {MODES['center']} {center + 2} 15", "Q 2", "Z", "I", "Z"]
    dump = run_stim(sim, "disabled", lines, seed=7)
    old = (taps[0][0, 3], taps[1][0, 3])
    taps[0][0, 3], taps[1][0, 3] = -4321, 765

    print("[adapt] disabled: checking host writes", flush=True)
    written = dump["T"][0]
    assert np.array_equal(written["re"], taps[0]) and np.array_equal(written["im"], taps[1]), \
        "host writes lost while i_en is low"
    for p, k, re, im in dump["D"][:-2]:
        assert (re, im) == (taps[0][p, k], taps[1][p, k]), f"read of path {p} tap {k}"
    assert [d[2:] for d in dump["D"][-2:]] == [old, (-4321, 765)], "read after a disabled write"

    print("[adapt] disabled: checking both restarts against hd_model.adapt", flush=True)
    check_restart_timing(dump, 2)
    for (before, after), (mode, c) in zip((dump["T"][1:3], dump["T"][3:5]),
                                          (("keep_h", center), ("center", center + 2))):
        want_re, want_im, _ = model_init(build, before, mode, c)
        assert np.array_equal(after["re"], want_re) and np.array_equal(after["im"], want_im), \
            f"{mode} restart while i_en is low"


# Adaptation against hd_model.adapt.AdaptEngine

HOLD, WHITEN, CMA, SAG, DD = 0, 1, 2, 3, 4
Y_LAT = {"large": 14, "small": 12}
ERR_LAT_EXTRA = 18
STEP_NAMES = ("step_whiten", "step_cma", "step_sag", "step_dd", "step_track")


def tap_acc(snapshot):
    """Accumulators (re, im) from a tap dump, in the model's units of 12 extra fraction bits."""
    scale = adapt.EXTRA_BITS - LANE_FRACTION
    return (((snapshot["re"] << LANE_FRACTION) | snapshot["extra"][..., 0]) << scale,
            ((snapshot["im"] << LANE_FRACTION) | snapshot["extra"][..., 1]) << scale)


def slot_inputs(build, dump):
    """Per-slot inputs of the engine, from the settings, regressors and symbols the testbench sent."""
    npol = 1 if build.small else 2
    nbank = build.ntaps // 4
    steps = {r[0]: r[1:] for r in dump["P"]}
    reg = {}
    for count, p, k, re, im in dump["X"]:
        pair = reg.setdefault(count, (np.zeros((npol, build.ntaps), np.int64),
                                      np.zeros((npol, build.ntaps), np.int64)))
        pair[0][p, k], pair[1][p, k] = re, im
    sym = {}
    for count, p, yre, yim, ere, eim in dump["Y"]:
        entry = sym.setdefault(count, [np.zeros(npol, np.int64) for _ in range(4)])
        entry[0][p], entry[1][p], entry[2][p], entry[3][p] = yre, yim, ere, eim
    slots = []
    for rec in dump["S"]:
        count, start, mode, track, order, leak, decim, freeze, snap, restart, center, init, restart_init, en, trim = rec
        assert en == 1, "the engine comparison needs i_en high"
        st = steps[count]
        cfg = {"mode": mode, "center": center, "decim_m1": decim, "leak_shift": leak, "freeze": freeze,
               "init_mode": init}
        for i, name in enumerate(STEP_NAMES):
            cfg[name] = (st[2 * i], st[2 * i + 1])
        trim_bits = np.array([(trim >> i) & 1 for i in range(build.npath * nbank)], bool)
        y_re, y_im, e_re, e_im = sym[count]
        slots.append({"count": count, "start": start, "cfg": cfg, "mode": mode, "track": track,
                      "order": order, "y": (y_re, y_im), "err": (e_re, e_im), "reg": reg[count],
                      "restart": bool(restart), "center": center, "init": restart_init,
                      "trim": trim_bits.reshape(build.npath, nbank), "snap": bool(snap)})
    assert [sl["count"] for sl in slots] == list(range(len(slots))), "slot counts not consecutive"
    return slots


def run_engine(build, dump):
    """Replay the run on the model; return the per-slot results and the tap comparisons."""

    slots = slot_inputs(build, dump)
    engine = adapt.AdaptEngine(build.name)
    hosts = sorted(dump["H"])
    zs = sorted(zip([z[0] for z in dump["Z"]], range(len(dump["Z"]))))
    results = []
    compared = []

    def due(limit_of_host, limit_z, last_end):
        """Apply host writes and tap comparisons that come before the next step, in cycle order."""
        while True:
            host = hosts[0] if hosts and hosts[0][0] < limit_of_host(hosts[0]) else None
            z = zs[0] if zs and zs[0][0] <= limit_z else None
            if host is None and z is None:
                return
            if z is not None and (host is None or z[0] <= host[0]):
                zs.pop(0)
                assert z[0] >= last_end, f"tap dump in cycle {z[0]} inside a slot"
                compared.append((z[1], tuple(part.copy() for part in engine.acc)))
            else:
                hosts.pop(0)
                engine.host_write(host[1], host[2], host[3], host[4])

    last_end = 0
    for sl in slots:
        start = sl["start"]
        due(lambda h, s=start: s + (h[2] % 4) + 3, start, last_end)
        res = engine.step(cfg=sl["cfg"], mode=sl["mode"], track=sl["track"], order=sl["order"],
                          y=sl["y"], err=sl["err"], reg=sl["reg"], restart=sl["restart"],
                          restart_center=sl["center"], restart_init=sl["init"], trim=sl["trim"],
                          snap_hold=sl["snap"])
        res["start"] = start
        results.append(res)
        last_end = start + 7
    due(lambda h: 1 << 62, 1 << 62, last_end)
    return slots, results, compared


def check_adapt(sim, name, lines, seed=1):
    """Run a stimulus, replay it on the model and compare taps, energies and saturation pulses."""
    return compare_adapt(sim, name, run_stim(sim, name, lines, seed))


def compare_adapt(sim, name, dump):
    build, _ = sim
    print(f"[adapt] {build.name} {name}: {len(dump['S'])} slots, replaying on hd_model.adapt", flush=True)
    slots, results, compared = run_engine(build, dump)

    # Taps, with their extra fraction bits
    assert compared, "no tap dump to compare"
    for index, want in compared:
        seen = tap_acc(dump["T"][index])
        bad = np.argwhere((seen[0] != want[0]) | (seen[1] != want[1]))
        for p, k in bad[:5]:
            print(f"  dump {index} path {p} tap {k}: expected ({want[0][p, k]}, {want[1][p, k]}), "
                  f"seen ({seen[0][p, k]}, {seen[1][p, k]})")
        assert bad.size == 0, f"dump {index}: {len(bad)} taps differ from hd_model.adapt"

    # Bank energies after every slot
    energy = {}
    for count, q, b, value in dump["B"]:
        energy.setdefault(count, {})[(q, b)] = value
    # A host write that lands in a slot between the filter read and the update cycle of its tap is
    # seen by the model's energy of that slot but not by the filter, so a bank measured in such a
    # slot is skipped until the walk measures it again
    host_cycles = [h[0] for h in dump["H"]]
    nbank = build.ntaps // 4
    checked = 0
    for count, seen in energy.items():
        want = results[count]["energy"]
        for (q, b), value in seen.items():
            index = q * nbank + b
            if count >= index:
                start = slots[count - (count - index) % build.walk]["start"]
                if any(start <= c < start + 7 for c in host_cycles):
                    continue
            assert value == want[q, b], f"slot {count} bank energy {q}/{b}: {value}, expected {want[q, b]}"
            checked += 1
    assert checked or not energy, "every bank energy sample was skipped"

    # Saturation pulses of the taps and of the scaled error
    err_lat = Y_LAT[build.name] + ERR_LAT_EXTRA + 4
    want_tap = {}
    want_err = {}
    for sl, res in zip(slots, results):
        if np.any(res["sat_tap"]):
            want_tap[sl["start"] + 8] = list(res["sat_tap"])
        if np.any(res["sat_init"]):
            want_tap[sl["start"] + 4] = list(res["sat_init"])
        if np.any(res["sat_err"]):
            want_err[sl["start"] + err_lat] = list(res["sat_err"])
    # Pulses of the last slots fall after the end of the run, so compare up to the last slot start
    first = slots[0]["start"] if slots else 0
    last = slots[-1]["start"] if slots else 0
    want_tap = {c: bits for c, bits in want_tap.items() if c < last}
    want_err = {c: bits for c, bits in want_err.items() if c < last}
    seen_tap = {c: bits[:build.npath] for c, bits in dump["O"] if first <= c < last}
    seen_err = {c: bits for c, bits in dump["F"] if c < last}
    assert seen_tap == want_tap, f"o_sat pulses {sorted(seen_tap.items())[:6]}, expected {sorted(want_tap.items())[:6]}"
    npol = 1 if build.small else 2
    seen_err = {c: bits[:npol] for c, bits in seen_err.items()}
    want_err = {c: [bool(v) for v in bits] for c, bits in want_err.items()}
    assert seen_err == want_err, f"o_sat_err pulses {sorted(seen_err.items())[:6]}, expected {sorted(want_err.items())[:6]}"
    updates = sum(1 for r in results if r["updated"])
    print(f"[adapt] {build.name} {name}: {updates} update slots, {len(compared)} tap dumps, "
          f"{len(want_tap)} tap and {len(want_err)} error saturation pulses match", flush=True)
    return dump, slots, results


def start_lines(build, rng, scale=20000, gap=0, amps=(3000, 3000, 200)):
    """Load random taps in hold mode, then set amplitudes and energy dumps."""
    taps = random_taps(rng, build, scale)
    lines = [f"P {gap}", f"V {amps[0]} {amps[1]} {amps[2]}"]
    lines += write_lines(taps[0], taps[1]) + ["Q 2", "B 1"]
    return lines


def steps_lines(steps):
    return [f"S {i} {shift} {mant}" for i, (shift, mant) in enumerate(steps)]


def pause_dump():
    return ["H 1", "G 12", "Z", "H 0"]


DEFAULT_STEPS = ((12, 1), (14, 1), (14, 1), (16, 1), (18, 1))


@pytest.mark.parametrize("mode", ["hold", "whiten", "cma", "sag", "dd"])
def test_mode(sim, mode):
    build, _ = sim
    code = {"hold": HOLD, "whiten": WHITEN, "cma": CMA, "sag": SAG, "dd": DD}[mode]
    rng = np.random.default_rng(40 + code)
    order = 3 if mode in ("cma", "sag") else 0
    lines = start_lines(build, rng, gap=2)
    lines += steps_lines(((10, 3), (13, 5), (11, 7), (9, 15), (18, 1))) + ["L 0 0 0"]
    lines += [f"A {code} 0 {order}", "Q 30"] + pause_dump() + ["Q 25"] + pause_dump()
    dump, _, results = check_adapt(sim, f"mode_{mode}", lines, seed=code + 1)
    if mode == "hold":
        assert not any(r["updated"] for r in results)
    else:
        assert sum(r["updated"] for r in results) > 30, "too few update slots"
        assert not np.array_equal(dump["T"][0]["re"], dump["T"][-1]["re"]), "taps never moved"


@pytest.mark.parametrize("step", [(0, 15), (31, 1), (5, 0), (16, 15), (1, 8)])
def test_step_codes(sim, step):
    build, _ = sim
    rng = np.random.default_rng(60 + step[0] + step[1])
    lines = start_lines(build, rng, amps=(3000, 3000, 400))
    lines += steps_lines((step,) * 5) + ["L 0 0 0", "A 4 0 0", "Q 30"] + pause_dump()
    lines += ["A 2 0 4", "Q 20"] + pause_dump()
    check_adapt(sim, f"step_{step[0]}_{step[1]}", lines)


@pytest.mark.parametrize("leak", [1, 6, 15])
def test_leakage(sim, leak):
    build, _ = sim
    rng = np.random.default_rng(80 + leak)
    lines = start_lines(build, rng, scale=TAP_MAX)
    lines += steps_lines(((12, 0),) * 4 + ((18, 1),)) + [f"L {leak} 0 0", "A 4 0 0", "Q 24"]
    lines += pause_dump() + steps_lines(DEFAULT_STEPS) + ["A 4 1 0", "Q 20"] + pause_dump()
    check_adapt(sim, f"leak_{leak}", lines)


def test_saturation_count(sim):
    build, _ = sim
    rng = np.random.default_rng(91)
    lines = start_lines(build, rng, scale=120000, amps=(32000, 32000, 30000))
    lines += steps_lines(((4, 15), (0, 15), (2, 9), (0, 15), (3, 3))) + ["L 0 0 0"]
    lines += ["A 1 0 0", "Q 20", "A 2 0 5", "Q 20", "A 3 0 2", "Q 20", "A 4 0 0", "Q 20"]
    lines += pause_dump()
    dump, _, results = check_adapt(sim, "saturation", lines, seed=3)
    assert any(r["sat_tap"].any() for r in results), "no tap saturation exercised"
    assert any(r["sat_err"].any() for r in results), "no scaled error saturation exercised"


def test_saturation_one_tap(sim):
    build, _ = sim
    rng = np.random.default_rng(95)
    shape = (build.npath, build.ntaps)
    taps = (np.zeros(shape, np.int64), np.zeros(shape, np.int64))
    tap = build.ntaps // 2 + 3
    taps[0][0, tap], taps[1][0, tap] = TAP_MAX, TAP_MIN
    # The clamped tap is written last, so the host address points at its phase during the run
    lines = ["P 1", "V 3000 3000 300"] + write_lines(taps[0], taps[1], {(0, tap)})
    lines += [f"W 0 {tap} {TAP_MAX} {TAP_MIN}", "Q 2", "B 1"]
    lines += steps_lines(((12, 1), (14, 1), (14, 1), (10, 1), (18, 1))) + ["L 0 0 0", "A 4 0 0", "Q 40"]
    lines += pause_dump()
    _, _, results = check_adapt(sim, "saturation_one_tap", lines, seed=4)
    assert sum(r["sat_tap"].any() for r in results) >= 3, "too few slots with a clamped tap"


@pytest.mark.parametrize("decim", [1, 2, 8, 64])
def test_decimation(sim, decim):
    build, _ = sim
    rng = np.random.default_rng(100 + decim)
    run = max(40, 3 * decim + 20)
    lines = start_lines(build, rng, gap=1)
    lines += steps_lines(DEFAULT_STEPS) + [f"L 0 {decim - 1} 0", "A 2 0 1", f"Q {run}"]
    lines += pause_dump() + [f"Q {decim + 5}"] + pause_dump()
    dump, slots, results = check_adapt(sim, f"decim_{decim}", lines)
    counts = [sl["count"] for sl, r in zip(slots, results) if r["updated"]]
    assert len(counts) >= 2, "fewer than two update slots"
    assert all((b - a) == decim for a, b in zip(counts, counts[1:])), f"update slots {counts[:8]}"


def test_freeze_each_path(sim):
    build, _ = sim
    rng = np.random.default_rng(120)
    lines = start_lines(build, rng)
    lines += steps_lines(((10, 3), (13, 5), (11, 7), (9, 15), (18, 1))) + ["A 4 0 0"]
    lines += pause_dump()

    # Run past the hold that each dump leaves in the error queue
    run = f"Q {12 + D_ADAPT}"
    for path in range(build.npath):
        lines += [f"L 0 0 {1 << path}", run] + pause_dump()
    lines += ["L 0 0 15", run] + pause_dump()
    dump, _, _ = check_adapt(sim, "freeze", lines)
    snaps = dump["T"]
    for path in range(build.npath):
        before, after = tap_acc(snaps[path]), tap_acc(snaps[path + 1])
        assert np.array_equal(before[0][path], after[0][path]), f"frozen path {path} changed"
        assert not np.array_equal(before[0][(path + 1) % build.npath], after[0][(path + 1) % build.npath]) \
            or build.npath == 1, f"path next to frozen path {path} did not adapt"


def test_host_write_against_update(sim):
    build, _ = sim
    rng = np.random.default_rng(130)
    lines = start_lines(build, rng)
    lines += steps_lines(((10, 3), (13, 5), (11, 7), (9, 15), (18, 1))) + ["L 0 0 0", "A 4 0 0", "Q 14"]
    # Offsets put the write in the cycle of the update, one cycle before it, and after it
    cases = []
    for tap, offset in ((5, 3), (6, 4), (7, 5), (9, 2), (10, 6), (12, 2), (13, 1)):
        value = int(rng.integers(-30000, 30000))
        lines.append(f"J 0 {tap} {value} {-value} {offset}")
        cases.append((tap, value))
    lines += pause_dump() + ["Q 3"] + pause_dump()
    dump, slots, results = check_adapt(sim, "host_against_update", lines)

    # A write in the update cycle of its tap is stored exactly
    starts = {sl["start"] for sl, r in zip(slots, results) if r["updated"]}
    hits = 0
    for cycle, path, tap, re, im in dump["H"][-len(cases):]:
        if cycle - tap % 4 - 3 in starts:
            hits += 1
    print(f"[adapt] {hits} of {len(cases)} host writes met the update of their tap", flush=True)
    assert hits >= 3, "too few host writes met an update in its cycle"


def test_whiten_then_cma(sim):
    build, _ = sim
    rng = np.random.default_rng(140)
    center = build.ntaps // 2 - 3
    lines = start_lines(build, rng)
    lines += [f"C 0 {center} 0", "Q 2", "I"]
    lines += steps_lines(((9, 5), (12, 3), (12, 3), (14, 1), (18, 1))) + ["L 0 0 0", "A 1 0 0", "Q 30"]
    lines += pause_dump() + ["A 2 0 2", "Q 20"] + pause_dump()
    lines += ["A 1 0 2", "Q 20"] + pause_dump()
    dump, _, results = check_adapt(sim, "whiten_cma", lines)
    white, released, again = (tap_acc(t) for t in dump["T"][-3:])
    ref = [0] if build.small else [0, 3]
    for q in ref:
        assert white[0][q, center] == ONE << 12 and white[1][q, center] == 0, "reference tap moved"
    odd = [k for k in range(build.ntaps) if (k - center) % 2]
    assert not white[0][:, odd].any() and not white[1][:, odd].any(), "odd taps not held at zero"
    assert released[0][:, odd].any(), "odd taps not released in CMA"
    assert not again[0][:, odd].any(), "odd taps not cleared in whitening"


def test_tracking_and_mode_changes(sim):
    build, _ = sim
    rng = np.random.default_rng(150)
    lines = start_lines(build, rng, gap=3)
    lines += steps_lines(((10, 3), (13, 5), (11, 7), (12, 9), (14, 2))) + ["L 3 1 0"]
    for code, track, order in ((1, 0, 0), (2, 0, 5), (3, 1, 3), (0, 0, 0), (4, 0, 1), (4, 1, 1), (3, 0, 4)):
        lines += [f"A {code} {track} {order}", f"Q {int(rng.integers(3, 9))}"]
    lines += ["I"] + pause_dump() + ["Q 16"] + pause_dump()
    check_adapt(sim, "tracking", lines)


def test_trim_and_snapshot_hold(sim):
    build, _ = sim
    rng = np.random.default_rng(160)
    lines = start_lines(build, rng)
    lines += steps_lines(((10, 3), (13, 5), (11, 7), (9, 15), (18, 1))) + ["L 0 0 0", "A 4 0 0"]
    lines += ["T 0 0 1", f"T 0 {build.ntaps // 4 - 1} 1", "Q 16"] + pause_dump()
    lines += ["N 1", "Q 6", "N 0", "T 0 0 0", "Q 8"] + pause_dump()
    dump, _, results = check_adapt(sim, "trim_snap", lines)
    trimmed = tap_acc(dump["T"][0])
    assert not trimmed[0][0, 0:4].any() and not trimmed[1][0, 0:4].any(), "trimmed bank not zero"


def test_whiten_reference_in_trimmed_bank(sim):
    build, _ = sim
    rng = np.random.default_rng(170)
    center = build.ntaps // 2 + 1
    lines = start_lines(build, rng)
    lines += [f"C 0 {center} 0", "Q 2", "I"]
    lines += steps_lines(((9, 5), (12, 3), (12, 3), (14, 1), (18, 1))) + ["L 0 0 0", "A 1 0 0"]
    lines += [f"T 0 {center // 4} 1", "Q 16"] + pause_dump()
    dump = run_stim(sim, "whiten_trim_reference", lines)
    seen = tap_acc(dump["T"][-1])
    assert seen[0][0, center] == ONE << 12 and seen[1][0, center] == 0, "reference tap moved"
    assert not seen[0][0, [k for k in range(4 * (center // 4), 4 * (center // 4) + 4) if k != center]].any()
    compare_adapt(sim, "whiten_trim_reference", dump)
