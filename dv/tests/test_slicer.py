"""Slicer unit test against the bit-true model and the brute-force max-log LLR"""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
import simrun  # noqa: E402

sys.path.insert(0, str(simrun.ROOT / "dv" / "model"))

from hd_model import maxlog, qam  # noqa: E402
from hd_model.params import LEVEL_A, LLR_MAX, NLLR, get_build  # noqa: E402

SOURCES = ["rtl/hd_pkg.sv", "dv/tb/hd_tb_pkg.sv", "rtl/hd_clock_gate.sv", "rtl/hd_pipe.sv",
           "rtl/hd_slicer_mul.sv", "rtl/hd_slicer_axis.sv", "rtl/hd_slicer_llr.sv", "rtl/hd_slicer.sv",
           "dv/tb/hd_slicer_tb.sv"]
DEFAULT_SCALE = 4096
SMP_MIN, SMP_MAX = -32768, 32767


def report(text):
    print(text, flush=True)


# ---------------------------------------------------------------------------
# Stimulus

def axis_values(order, rng, count):
    """Values of one axis: thresholds and ties, full scale, and random values in and beyond range."""
    a = LEVEL_A[order]
    levels = qam.num_levels(order)
    thresholds = (2 * np.arange(1, levels) - levels) * a
    edges = np.concatenate([thresholds - 1, thresholds, thresholds + 1])
    values = (2 * np.arange(levels) - levels + 1) * a
    special = np.concatenate([edges, values, [SMP_MIN, SMP_MIN + 1, -1, 0, 1, SMP_MAX - 1, SMP_MAX],
                              values - 2 * levels * a, values + 2 * levels * a])
    span = levels * a
    near = rng.integers(-span - 4 * a, span + 4 * a + 1, size=count)
    full = rng.integers(SMP_MIN, SMP_MAX + 1, size=count // 4)
    noisy = rng.choice(values, size=count) + np.round(rng.normal(0, a / 3, size=count)).astype(np.int64)
    out = np.concatenate([special, near, full, noisy])
    return np.clip(out, SMP_MIN, SMP_MAX).astype(np.int64)


def make_case(build, seed, count_per_order):
    """Records: gap, tag, order, six scales, then (re, im) per polarization.

    Every order segment starts with a tagged symbol. Untagged symbols present a different
    configuration on i_cfg, which the slicer must ignore.
    """
    rng = np.random.default_rng(seed)
    npol = get_build(build).npol
    records = []
    scales_reset = [DEFAULT_SCALE] * 6
    records.append([0, 0, 0] + scales_reset + [0] * (2 * npol))
    codes = [0, 1, 2, 3, 4, 5, 6, 7, 5, 0]
    for segment, code in enumerate(codes):
        order = qam.effective_order(code, build)
        scales = [int(x) for x in rng.integers(0, 1 << 16, size=6)]
        if segment == 0:
            scales = [DEFAULT_SCALE] * 6
        elif segment == 1:
            scales = [0xFFFF] * 6
        elif segment == 2:
            scales = [0] * 6
        values = [axis_values(order, rng, count_per_order) for _ in range(2 * npol)]
        length = max(v.size for v in values)
        values = [np.concatenate([v, rng.choice(v, length - v.size)]) for v in values]
        for pol_axis in range(2 * npol):
            rng.shuffle(values[pol_axis])
        for index in range(length):
            tag = 1 if index == 0 else 0
            gap = int(rng.choice([3, 3, 3, 4, 5, 9]))
            if tag:
                cfg = [code] + scales
            else:
                cfg = [int(rng.integers(0, 8))] + [int(x) for x in rng.integers(0, 1 << 16, size=6)]
            data = [int(values[pa][index]) for pa in range(2 * npol)]
            records.append([gap, tag] + cfg + data)
    return records


def active_config(records):
    """Order code and scale each symbol is sliced with, from the reset record and the tags."""
    order = records[0][2]
    scales = records[0][3:9]
    out = []
    for rec in records[1:]:
        if rec[1]:
            order = rec[2]
            scales = rec[3:9]
        out.append((order, list(scales)))
    return out


# ---------------------------------------------------------------------------
# Simulation

def simulate(build, case, records):
    name = f"slicer2_{build}"
    defines, _ = simrun.file_list(build)
    binary = simrun.build(name, "hd_slicer_tb", SOURCES, defines=defines)
    out_dir = simrun.BUILD / name / "cases"
    out_dir.mkdir(parents=True, exist_ok=True)
    stim = out_dir / f"{case}.stim"
    dump = out_dir / f"{case}.dump"
    stim.write_text("\n".join(" ".join(str(x) for x in rec) for rec in records) + "\n")
    max_cycles = 40 + sum(rec[0] + 1 for rec in records) * 2
    report(f"[slicer] {build} {case}: running {len(records) - 1} symbols")
    simrun.run(binary, [f"+stim={stim}", f"+dump={dump}", f"+max_cycles={max_cycles}"])
    npol = get_build(build).npol
    count = len(records) - 1
    dec = np.zeros((count, npol, 4), np.int64)
    llr = np.zeros((count, npol, NLLR), np.int64)
    sat = np.zeros((count, npol), np.int64)
    sat_err = np.zeros((count, npol), np.int64)
    order = np.zeros(count, np.int64)
    seen_dec = np.zeros((count, npol), bool)
    seen_llr = np.zeros((count, npol), bool)
    for line in dump.read_text().splitlines():
        f = line.split()
        if f[0] == "D":
            n, p = int(f[1]), int(f[2])
            dec[n, p] = [int(x) for x in f[3:7]]
            sat_err[n, p] = int(f[7])
            seen_dec[n, p] = True
        elif f[0] == "L":
            n, p = int(f[1]), int(f[3])
            order[n] = int(f[2])
            sat[n, p] = int(f[4])
            llr[n, p] = [int(x) for x in f[5:5 + NLLR]]
            seen_llr[n, p] = True
    assert seen_dec.all() and seen_llr.all(), "dump is missing symbols"
    return {"dec": dec, "llr": llr, "sat": sat, "sat_err": sat_err, "order": order}


# ---------------------------------------------------------------------------
# Independent expectation from the brute-force metric

def expected_bruteforce(build, records):
    npol = get_build(build).npol
    active = active_config(records)
    count = len(active)
    dec = np.zeros((count, npol, 4), np.int64)
    llr = np.zeros((count, npol, NLLR), np.int64)
    sat = np.zeros((count, npol), np.int64)
    sat_err = np.zeros((count, npol), np.int64)
    order_out = np.zeros(count, np.int64)
    data = np.array([rec[9:] for rec in records[1:]], np.int64).reshape(count, npol, 2)
    for code in sorted(set(a[0] for a in active)):
        rows = np.array([i for i, a in enumerate(active) if a[0] == code])
        order = qam.effective_order(code, build)
        m = order + 1
        shift = 32 - 2 * order
        scale = np.array([active[i][1][order] for i in rows], np.int64)
        order_out[rows] = order
        for p in range(npol):
            re = data[rows, p, 0]
            im = data[rows, p, 1]
            ire = qam.decide_index(re, order)
            iim = qam.decide_index(im, order)
            dre = qam.index_to_value(ire, order)
            dim = qam.index_to_value(iim, order)
            dec[rows, p, 0] = dre
            dec[rows, p, 1] = dim
            dec[rows, p, 2] = np.clip(re - dre, SMP_MIN, SMP_MAX)
            dec[rows, p, 3] = np.clip(im - dim, SMP_MIN, SMP_MAX)
            sat_err[rows, p] = clamped(re - dre) | clamped(im - dim)
            bits = qam.indices_to_bits(ire, iim, order)
            metric = maxlog.metric(re, im, order)
            mag = np.abs(metric)
            rounded = (mag * scale[:, None] + (1 << (shift - 1))) >> shift
            value = np.minimum(rounded, LLR_MAX)
            value = np.where(value == 0, 1, value)
            value = np.where(bits == 1, -value, value)
            llr[rows, p, :2 * m] = value
            sat[rows, p] = (rounded > LLR_MAX).any(axis=1)
    return {"dec": dec, "llr": llr, "sat": sat, "sat_err": sat_err, "order": order_out}


def clamped(error):
    return ((error < SMP_MIN) | (error > SMP_MAX)).astype(np.int64)


def compare(tag, seen, want, records):
    failures = 0
    for key in ("dec", "llr", "sat", "sat_err", "order"):
        bad = np.argwhere(seen[key] != want[key])
        if bad.size:
            failures += 1
            n = bad[0][0]
            report(f"[slicer] {tag}: {key} differs in {len(bad)} places, first at symbol {n}: "
                   f"input {records[n + 1]}, expected {want[key][n].tolist()}, "
                   f"seen {seen[key][n].tolist()}")
        else:
            report(f"[slicer] {tag}: {key} matches for {want[key].shape[0]} symbols")
    return failures


def check_signs(seen, build):
    """Every used LLR carries the decided bit as its sign, unused LLRs are zero."""
    npol = get_build(build).npol
    for n in range(seen["order"].size):
        order = int(seen["order"][n])
        m = order + 1
        for p in range(npol):
            a = LEVEL_A[order]
            ire = (seen["dec"][n, p, 0] // a + qam.num_levels(order) - 1) // 2
            iim = (seen["dec"][n, p, 1] // a + qam.num_levels(order) - 1) // 2
            bits = qam.indices_to_bits(np.array(ire), np.array(iim), order)
            values = seen["llr"][n, p]
            assert np.all(np.abs(values) <= LLR_MAX)
            assert np.all(values[2 * m:] == 0)
            assert np.all(np.where(bits == 1, values[:2 * m] < 0, values[:2 * m] > 0)), \
                f"sign mismatch at symbol {n}, pol {p}"


# ---------------------------------------------------------------------------
# Tests

@pytest.mark.parametrize("build", ["large", "small"])
def test_slicer_bruteforce(build):
    records = make_case(build, seed=11, count_per_order=300)
    seen = simulate(build, "bruteforce", records)
    want = expected_bruteforce(build, records)
    check_signs(seen, build)
    report(f"[slicer] {build}: LLR signs follow the decisions")
    metric_zero = sum(int(np.sum(maxlog.metric(np.array([r[9 + 2 * p]]), np.array([r[10 + 2 * p]]),
                                                qam.effective_order(a[0], build)) == 0))
                      for r, a in zip(records[1:], active_config(records))
                      for p in range(get_build(build).npol))
    report(f"[slicer] {build}: {int(seen['sat'].sum())} saturated symbol-polarizations, "
           f"{metric_zero} LLRs with a zero metric")
    assert seen["sat"].sum() > 0 and metric_zero > 0
    assert compare(f"{build} brute force", seen, want, records) == 0


def sweep_case(seed, stride):
    """Every order with the I axis swept over the full 16-bit range, Q random."""
    rng = np.random.default_rng(seed)
    records = [[0, 0, 0] + [DEFAULT_SCALE] * 6 + [0] * 4]
    sweep = np.arange(SMP_MIN, SMP_MAX + 1, stride)
    for order in range(6):
        scales = [int(x) for x in rng.integers(1 << 10, 1 << 14, size=6)]
        for index, value in enumerate(sweep):
            data = [int(value), int(rng.integers(SMP_MIN, SMP_MAX + 1)),
                    int(sweep[-1 - index]), int(rng.integers(-4096, 4096))]
            records.append([3, 1 if index == 0 else 0, order] + scales + data)
    return records


def test_slicer_sweep():
    """Full-range sweep of every order against the brute-force metric."""
    records = sweep_case(seed=31, stride=7)
    seen = simulate("large", "sweep", records)
    want = expected_bruteforce("large", records)
    check_signs(seen, "large")
    ones = int(np.sum(np.abs(seen["llr"]) == 1))
    report(f"[slicer] sweep: {int(seen['sat'].sum())} symbol-polarizations saturated, "
           f"{ones} LLRs at +-1")
    # A 16-bit input never clamps the error, so the sweep at full scale expects no flag
    largest = int(np.abs(seen["dec"][:, :, 2:]).max())
    report(f"[slicer] sweep: largest slicer error {largest}, error clamp flagged "
           f"{int(seen['sat_err'].sum())} times, expected {int(want['sat_err'].sum())}")
    assert seen["sat"].sum() > 0 and ones > 0
    assert compare("large sweep", seen, want, records) == 0


@pytest.mark.parametrize("build", ["large", "small"])
def test_slicer_model(build):
    from hd_model import slicer as slicer_model
    records = make_case(build, seed=23, count_per_order=200)
    seen = simulate(build, "model", records)
    want = run_model(slicer_model, build, records)
    assert compare(f"{build} model", seen, want, records) == 0


def run_model(slicer_model, build, records):
    """Call the bit-true model and return its results in the dump layout."""
    npol = get_build(build).npol
    active = active_config(records)
    count = len(active)
    orders = np.array([a[0] for a in active], np.int64)
    scales = np.array([a[1] for a in active], np.int64)
    data = np.array([rec[9:] for rec in records[1:]], np.int64).reshape(count, npol, 2)
    dec = np.zeros((count, npol, 4), np.int64)
    llr = np.zeros((count, npol, NLLR), np.int64)
    sat = np.zeros((count, npol), np.int64)
    sat_err = np.zeros((count, npol), np.int64)
    order_out = np.zeros(count, np.int64)
    for p in range(npol):
        result = slicer_model.run(data[:, p, 0], data[:, p, 1], orders, scales, build)
        dec[:, p] = np.stack([result["d_re"], result["d_im"], result["err_re"], result["err_im"]], axis=1)
        llr[:, p] = result["llr"]
        sat[:, p] = result["sat"]
        sat_err[:, p] = clamped(data[:, p, 0] - result["d_re"]) | clamped(data[:, p, 1] - result["d_im"])
        order_out = result["order"]
    return {"dec": dec, "llr": llr, "sat": sat, "sat_err": sat_err, "order": order_out}
