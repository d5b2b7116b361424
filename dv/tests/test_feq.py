"""Equalizer filter tests against the bit-true model and an independent reference"""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import simrun  # noqa: E402
from hd_model.params import D_ADAPT  # noqa: E402

BUILDS = {
    "large": {"define": "HD_LARGE", "npol": 2, "ntaps": 64},
    "small": {"define": "HD_SMALL", "npol": 1, "ntaps": 32},
}
SOURCES = [
    "rtl/hd_pkg.sv",
    "rtl/hd_clock_gate.sv",
    "rtl/hd_csa.sv",
    "rtl/hd_booth.sv",
    "rtl/hd_feq_lane.sv",
    "rtl/hd_feq_tree.sv",
    "rtl/hd_feq.sv",
    "dv/tb/hd_tb_pkg.sv",
    "dv/tb/hd_feq_tb.sv",
]
FOLD = 4
TAP_FRAC = 15
LATENCY = {"large": 14, "small": 12}
TAP_MIN, TAP_MAX = -(1 << 17), (1 << 17) - 1
SMP_MIN, SMP_MAX = -(1 << 15), (1 << 15) - 1


class Build:
    def __init__(self, name):
        self.name = name
        self.npol = BUILDS[name]["npol"]
        self.npath = self.npol * self.npol
        self.ntaps = BUILDS[name]["ntaps"]
        self.nbank = self.ntaps // FOLD
        self.line = self.ntaps + 2 * D_ADAPT


@pytest.fixture(scope="module", params=[pytest.param("large", marks=pytest.mark.slow), "small"])
def sim(request):
    name = request.param
    print(f"\n[feq] building the {name} testbench", flush=True)
    binary = simrun.build(f"feq2_{name}", "hd_feq_tb", SOURCES, defines=[BUILDS[name]["define"]])
    return Build(name), binary


# Independent reference

def reference(build, taps_re, taps_im, bank_en, samples):
    """Return (y_re, y_im, sat) per symbol and polarization, exact integer arithmetic."""
    s_re, s_im = samples
    nsym = s_re.shape[1] // 2
    y_re = np.zeros((nsym, build.npol), np.int64)
    y_im = np.zeros((nsym, build.npol), np.int64)
    sat = np.zeros((nsym, build.npol), bool)
    for n in range(nsym):
        for pol in range(build.npol):
            acc_re = 1 << (TAP_FRAC - 1)
            acc_im = 1 << (TAP_FRAC - 1)
            for path in (build.npol * pol + q for q in range(build.npol)):
                src = path % build.npol if build.npol > 1 else 0
                for k in range(build.ntaps):
                    if not bank_en[path][k // FOLD]:
                        continue
                    idx = 2 * n + 1 - k
                    xr = int(s_re[src, idx]) if idx >= 0 else 0
                    xi = int(s_im[src, idx]) if idx >= 0 else 0
                    wr, wi = int(taps_re[path, k]), int(taps_im[path, k])
                    acc_re += wr * xr - wi * xi
                    acc_im += wr * xi + wi * xr
            out_re, out_im = acc_re >> TAP_FRAC, acc_im >> TAP_FRAC
            y_re[n, pol] = min(max(out_re, SMP_MIN), SMP_MAX)
            y_im[n, pol] = min(max(out_im, SMP_MIN), SMP_MAX)
            sat[n, pol] = y_re[n, pol] != out_re or y_im[n, pol] != out_im
    return y_re, y_im, sat


def model_run(build, taps_re, taps_im, bank_en, samples):
    """Expected outputs from the verifier's model, shaped like the reference."""
    from hd_model import feq  # noqa: PLC0415

    last = np.arange(samples[0].shape[1]) % 2
    taps = taps_re.astype(np.float64) + 1j * taps_im.astype(np.float64)
    result = feq.run(samples[0], samples[1], last, taps, bank_en=np.asarray(bank_en, bool),
                     build=build.name)
    return result["y_re"].T, result["y_im"].T, result["sat"].T


# Stimulus and dump

def setting_lines(build, taps_re, taps_im, bank_en):
    lines = []
    for p in range(build.npath):
        for k in range(build.ntaps):
            lines.append(f"W {p} {k} {taps_re[p, k]} {taps_im[p, k]}")
        mask = sum(1 << b for b in range(build.nbank) if bank_en[p][b])
        lines.append(f"B {p} {mask:x}")
    return lines


def write_stim(path, build, taps_re, taps_im, bank_en, samples, gaps, arm_percent=25, inserts=None):
    """inserts: {symbol: records} placed after the previous slot has ended, before the pair."""
    lines = [f"A {arm_percent}"] + setting_lines(build, taps_re, taps_im, bank_en)
    s_re, s_im = samples
    for i in range(s_re.shape[1]):
        if inserts and i % 2 == 0 and i // 2 in inserts:
            lines += ["G 8"] + inserts[i // 2]
        data = " ".join(f"{s_re[pol, i]} {s_im[pol, i]}" for pol in range(build.npol))
        lines.append(f"X {gaps[i]} {i % 2} {data}")
    path.write_text("\n".join(lines) + "\n")


def to_signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def parse_dump(path, build):
    starts, regs, outs, errors = [], [], [], []
    for line in path.read_text().split("\n"):
        f = line.split()
        if not f:
            continue
        if f[0] == "S":
            starts.append((int(f[1]), int(f[2]), int(f[3])))
        elif f[0] == "R":
            regs.append((int(f[1]), int(f[2]), int(f[3]), int(f[4], 16)))
        elif f[0] == "Y":
            word = int(f[5], 16)
            ys = []
            for pol in range(build.npol):
                c = (word >> (32 * pol)) & 0xFFFFFFFF
                ys.append((to_signed(c >> 16, 16), to_signed(c & 0xFFFF, 16)))
            sat = [f[4][::-1][pol] == "1" for pol in range(build.npol)]
            outs.append((int(f[1]), int(f[2]), int(f[3]), sat, ys))
        else:
            errors.append(line)
    return starts, regs, outs, errors


def run_case(sim, tmp_name, taps_re, taps_im, bank_en, samples, gaps, seed=1, inserts=None):
    build, binary = sim
    folder = simrun.BUILD / f"feq2_{build.name}" / "cases"
    folder.mkdir(parents=True, exist_ok=True)
    stim = folder / f"{tmp_name}.stim"
    dump = folder / f"{tmp_name}.dump"
    write_stim(stim, build, taps_re, taps_im, bank_en, samples, gaps, inserts=inserts)
    print(f"[feq] {build.name} {tmp_name}: {samples[0].shape[1] // 2} symbols", flush=True)
    simrun.run(binary, [f"+stim={stim}", f"+dump={dump}"], seed=seed)
    return parse_dump(dump, build)


def check_timing(build, starts, regs, outs, nsym):
    """Slot spacing, phases, counts, latency and tags, independent of the data."""
    assert len(starts) == nsym, f"{len(starts)} slots for {nsym} pairs"
    assert len(outs) == nsym, f"{len(outs)} outputs for {nsym} pairs"
    assert [s[1] for s in starts] == list(range(nsym)), "slot counts do not step by one from 0"
    phases = {}
    for cycle, count, phase, _ in regs:
        phases.setdefault(count, []).append((cycle, phase))
    for cycle, count, _ in starts:
        assert phases[count] == [(cycle + f, f) for f in range(4)], f"slot {count} is not 4 cycles"
    for i in range(1, nsym):
        assert starts[i][0] - starts[i - 1][0] >= 4, "slots overlap"
    for (s_cycle, s_count, arm), (y_cycle, y_count, tag, _, _) in zip(starts, outs):
        assert y_cycle - s_cycle == LATENCY[build.name], f"latency {y_cycle - s_cycle}"
        assert y_count == s_count and tag == arm, f"meta of symbol {s_count}"


def check_values(build, outs, expected, first):
    y_re, y_im, sat = expected
    bad = 0
    for n in range(first, len(outs)):
        _, _, _, sat_seen, ys = outs[n]
        for pol in range(build.npol):
            want = (int(y_re[n, pol]), int(y_im[n, pol]), bool(sat[n, pol]))
            seen = (ys[pol][0], ys[pol][1], sat_seen[pol])
            if want != seen:
                bad += 1
                if bad <= 5:
                    print(f"  symbol {n} pol {pol}: expected {want}, seen {seen}")
    assert bad == 0, f"{bad} output mismatches"


def check_regressor(build, regs, samples):
    from hd_model import feq  # noqa: PLC0415

    s_re, s_im = samples
    nsym = s_re.shape[1] // 2
    model = [feq.regressor(s_re[pol], s_im[pol], nsym, build=build.name) for pol in range(build.npol)]
    checked = 0
    for _, count, phase, word in regs:
        for pol in range(build.npol):
            for bank in range(build.nbank):
                c = (word >> (32 * (pol * build.nbank + bank))) & 0xFFFFFFFF
                idx = 2 * count + 1 - 2 * D_ADAPT - FOLD * bank - phase
                want = (int(s_re[pol, idx]), int(s_im[pol, idx])) if idx >= 0 else (0, 0)
                seen = (to_signed(c >> 16, 16), to_signed(c & 0xFFFF, 16))
                assert want == seen, f"o_reg_x symbol {count} phase {phase} pol {pol} bank {bank}"
                m_re, m_im = model[pol][:2]
                assert (int(m_re[count, bank, phase]), int(m_im[count, bank, phase])) == seen, \
                    f"o_reg_x against hd_model.feq.regressor, symbol {count}"
                checked += 1
    assert checked > 0


def random_samples(rng, build, nsym, full_scale=False):
    shape = (build.npol, 2 * nsym)
    if full_scale:
        return (rng.choice([SMP_MIN, SMP_MAX], shape), rng.choice([SMP_MIN, SMP_MAX], shape))
    return (rng.integers(-12000, 12000, shape), rng.integers(-12000, 12000, shape))


def random_taps(rng, build, scale=3000):
    shape = (build.npath, build.ntaps)
    return rng.integers(-scale, scale, shape), rng.integers(-scale, scale, shape)


def all_banks(build):
    return [[True] * build.nbank for _ in range(build.npath)]


def compare_all(sim, name, taps, bank_en, samples, gaps, seed=1):
    build, _ = sim
    nsym = samples[0].shape[1] // 2
    starts, regs, outs, errors = run_case(sim, name, taps[0], taps[1], bank_en, samples, gaps, seed)
    assert not errors, errors[:3]
    check_timing(build, starts, regs, outs, nsym)
    expected = reference(build, taps[0], taps[1], bank_en, samples)
    print(f"[feq] {name}: checking {nsym} outputs against the reference", flush=True)
    check_values(build, outs, expected, 0)
    print(f"[feq] {name}: checking {nsym} outputs against hd_model.feq", flush=True)
    check_values(build, outs, model_run(build, taps[0], taps[1], bank_en, samples), 0)
    check_regressor(build, regs, samples)
    return outs, expected


# Tests

def test_center_tap_passes_data(sim):
    build, _ = sim
    rng = np.random.default_rng(11)
    nsym = 80
    taps_re = np.zeros((build.npath, build.ntaps), np.int64)
    taps_im = np.zeros_like(taps_re)
    for pol in range(build.npol):
        taps_re[build.npol * pol + pol, 0] = 1 << TAP_FRAC
    samples = random_samples(rng, build, nsym)
    gaps = [1] * (2 * nsym)
    starts, regs, outs, errors = run_case(sim, "center", taps_re, taps_im, all_banks(build),
                                          samples, gaps)
    assert not errors
    check_timing(build, starts, regs, outs, nsym)
    for n in range(nsym):
        for pol in range(build.npol):
            want = (int(samples[0][pol, 2 * n + 1]), int(samples[1][pol, 2 * n + 1]))
            assert outs[n][4][pol] == want, f"symbol {n} pol {pol}"
            assert not outs[n][3][pol]


def test_random_back_to_back(sim):
    build, _ = sim
    rng = np.random.default_rng(21)
    nsym = 120
    compare_all(sim, "random_b2b", random_taps(rng, build), all_banks(build),
                random_samples(rng, build, nsym), [1] * (2 * nsym))


def test_gaps_do_not_change_output(sim):
    build, _ = sim
    rng = np.random.default_rng(31)
    nsym = 120
    taps = random_taps(rng, build)
    samples = random_samples(rng, build, nsym)
    gaps = list(rng.integers(1, 7, 2 * nsym))
    outs_gap, _ = compare_all(sim, "random_gaps", taps, all_banks(build), samples, gaps, seed=3)
    outs_b2b, _ = compare_all(sim, "random_nogaps", taps, all_banks(build), samples,
                              [1] * (2 * nsym), seed=4)
    assert [o[3:] for o in outs_gap] == [o[3:] for o in outs_b2b]


def test_full_scale_saturation(sim):
    build, _ = sim
    rng = np.random.default_rng(41)
    nsym = 80
    shape = (build.npath, build.ntaps)
    taps = (rng.choice([TAP_MIN, TAP_MAX], shape), rng.choice([TAP_MIN, TAP_MAX], shape))
    outs, expected = compare_all(sim, "full_scale", taps, all_banks(build),
                                 random_samples(rng, build, nsym, full_scale=True),
                                 list(rng.integers(1, 4, 2 * nsym)))
    assert expected[2].any(), "full-scale case did not saturate"


def test_full_scale_worst_case(sim):
    build, _ = sim
    nsym = 60
    shape = (build.npath, build.ntaps)
    taps = (np.full(shape, TAP_MIN), np.full(shape, TAP_MIN))
    samples = (np.full((build.npol, 2 * nsym), SMP_MIN), np.full((build.npol, 2 * nsym), SMP_MAX))
    compare_all(sim, "worst_case", taps, all_banks(build), samples, [1] * (2 * nsym))


def test_bank_enables_off(sim):
    build, _ = sim
    rng = np.random.default_rng(51)
    nsym = 100
    bank_en = [[bool(rng.integers(2)) for _ in range(build.nbank)] for _ in range(build.npath)]
    bank_en[0][0] = False
    compare_all(sim, "banks_off", random_taps(rng, build, 20000), bank_en,
                random_samples(rng, build, nsym), list(rng.integers(1, 3, 2 * nsym)))


def test_settings_change_between_symbols(sim):
    build, _ = sim
    rng = np.random.default_rng(71)
    nsym = 120
    change = 70
    taps_a, taps_b = random_taps(rng, build, 30000), random_taps(rng, build, 30000)
    banks_a = all_banks(build)
    banks_b = [[bool(rng.integers(2)) for _ in range(build.nbank)] for _ in range(build.npath)]
    samples = random_samples(rng, build, nsym)
    gaps = list(rng.integers(1, 4, 2 * nsym))
    inserts = {change: setting_lines(build, taps_b[0], taps_b[1], banks_b)}
    starts, regs, outs, errors = run_case(sim, "change", taps_a[0], taps_a[1], banks_a, samples,
                                          gaps, inserts=inserts)
    assert not errors
    check_timing(build, starts, regs, outs, nsym)

    # Expected values switch at the change symbol
    ref_a = reference(build, taps_a[0], taps_a[1], banks_a, samples)
    ref_b = reference(build, taps_b[0], taps_b[1], banks_b, samples)
    expected = tuple(np.concatenate([a[:change], b[change:]]) for a, b in zip(ref_a, ref_b))
    print(f"[feq] change: checking {nsym} outputs against the reference", flush=True)
    check_values(build, outs, expected, 0)

    from hd_model import feq  # noqa: PLC0415

    as_complex = lambda t: t[0].astype(np.float64) + 1j * t[1].astype(np.float64)  # noqa: E731
    result = feq.run(samples[0], samples[1], np.arange(2 * nsym) % 2,
                     [(0, as_complex(taps_a)), (change, as_complex(taps_b))],
                     bank_en=[(0, np.asarray(banks_a, bool)), (change, np.asarray(banks_b, bool))],
                     build=build.name)
    print(f"[feq] change: checking {nsym} outputs against hd_model.feq", flush=True)
    check_values(build, outs, (result["y_re"].T, result["y_im"].T, result["sat"].T), 0)


def data_lines(build, samples):
    s_re, s_im = samples
    lines = []
    for i in range(s_re.shape[1]):
        data = " ".join(f"{s_re[pol, i]} {s_im[pol, i]}" for pol in range(build.npol))
        lines.append(f"X 1 {i % 2} {data}")
    return lines


def run_lines(sim, name, lines, seed=1):
    build, binary = sim
    folder = simrun.BUILD / f"feq2_{build.name}" / "cases"
    folder.mkdir(parents=True, exist_ok=True)
    stim, dump = folder / f"{name}.stim", folder / f"{name}.dump"
    stim.write_text("\n".join(lines) + "\n")
    simrun.run(binary, [f"+stim={stim}", f"+dump={dump}"], seed=seed)
    return parse_dump(dump, build)


def test_random_initial_state(sim):
    build, _ = sim
    rng = np.random.default_rng(61)
    nsym = build.ntaps // 2 + 10
    taps = random_taps(rng, build, 30000)
    samples = random_samples(rng, build, nsym)
    lines = ["A 0"] + setting_lines(build, taps[0], taps[1], all_banks(build))
    lines += data_lines(build, samples)
    expected = reference(build, taps[0], taps[1], all_banks(build), samples)

    # Seeds give different random content of the line and staging before the first pair
    runs = []
    for seed in (1, 2, 3):
        print(f"[feq] {build.name} initial state: seed {seed}", flush=True)
        starts, regs, outs, errors = run_lines(sim, f"initial_{seed}", lines, seed)
        assert not errors, errors[:3]
        check_timing(build, starts, regs, outs, nsym)
        check_values(build, outs, expected, 0)
        check_regressor(build, regs, samples)
        runs.append((regs, [o[:2] + o[3:] for o in outs]))
    assert runs[0] == runs[1] == runs[2], "outputs depend on the initial state"


def test_reset_restarts_count(sim):
    build, _ = sim
    rng = np.random.default_rng(81)
    taps = random_taps(rng, build)
    lengths = (50, 7, 50)
    samples = [random_samples(rng, build, n) for n in lengths]
    lines = ["A 25"] + setting_lines(build, taps[0], taps[1], all_banks(build))
    for segment, part in enumerate(samples):
        lines += data_lines(build, part)
        if segment < len(samples) - 1:
            # Reset while the last slots are still in the pipeline
            lines += ["G 3", "Z 4", "G 2"]
    print(f"[feq] {build.name} reset: segments of {lengths} symbols", flush=True)
    starts, _, outs, errors = run_lines(sim, "reset", lines, seed=5)
    assert not errors

    # Counts restart at zero and symbols cut by the reset never appear
    counts = [s[1] for s in starts]
    assert counts == [n for length in lengths for n in range(length)], "counts around the resets"
    bounds = [0] + [i for i in range(1, len(starts)) if counts[i] == 0] + [len(starts)]
    for segment, part in enumerate(samples):
        first_cycle = starts[bounds[segment]][0]
        end_cycle = starts[bounds[segment + 1]][0] if segment + 1 < len(samples) else None
        seen = [o for o in outs if o[0] > first_cycle and (end_cycle is None or o[0] < end_cycle)]
        if end_cycle is None:
            assert [o[1] for o in seen] == list(range(lengths[segment])), "outputs of the last segment"
        else:
            assert seen and [o[1] for o in seen] == list(range(len(seen))), f"outputs of segment {segment}"
        print(f"[feq] reset: segment {segment} against a line of zeros", flush=True)
        check_values(build, seen, reference(build, taps[0], taps[1], all_banks(build), part), 0)

    # The last segment matches a fresh start fed the same samples
    print("[feq] reset: comparing the last segment with a fresh start", flush=True)
    fresh_lines = ["A 25"] + setting_lines(build, taps[0], taps[1], all_banks(build))
    _, _, fresh, errors = run_lines(sim, "reset_fresh", fresh_lines + data_lines(build, samples[-1]),
                                    seed=6)
    assert not errors
    last = [o for o in outs if o[0] > starts[bounds[-2]][0]]
    assert [o[1:2] + o[3:] for o in last] == [o[1:2] + o[3:] for o in fresh]
