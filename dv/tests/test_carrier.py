"""Carrier loop unit test against the bit-true model, with the slicer in the loop"""

import re
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
import simrun  # noqa: E402

sys.path.insert(0, str(simrun.ROOT / "dv" / "model"))

from hd_model import carrier as carrier_model  # noqa: E402
from hd_model import chain  # noqa: E402
from hd_model import dfe as dfe_model  # noqa: E402
from hd_model import qam  # noqa: E402
from hd_model.params import D_CAR, LEVEL_A, NLLR, get_build  # noqa: E402

SOURCES = ["rtl/hd_pkg.sv", "rtl/hd_clock_gate.sv", "rtl/hd_pipe.sv", "rtl/hd_sincos_rom.sv", "rtl/hd_carrier_mul.sv",
           "rtl/hd_carrier_fd.sv", "rtl/hd_carrier_rot.sv", "rtl/hd_carrier_err.sv", "rtl/hd_carrier_derot.sv",
           "rtl/hd_carrier_loop.sv", "rtl/hd_carrier_slot.sv", "rtl/hd_carrier_cfg.sv",
           "rtl/hd_carrier_gate.sv", "rtl/hd_carrier_fe_pol.sv", "rtl/hd_carrier_fe_seq.sv",
           "rtl/hd_carrier_fe.sv", "rtl/hd_carrier.sv", "rtl/hd_slicer_mul.sv",
           "rtl/hd_slicer_axis.sv", "rtl/hd_slicer_llr.sv", "rtl/hd_slicer.sv", "dv/tb/hd_carrier_tb.sv"]
PHASE_TURN = 1 << 24
SCALES = [4096] * 6
# kp = 10/4, ki = 10/256
TRACK = {"loop_en": 1, "freeze": 0, "kp": (10, 2), "ki": (10, 8), "freq_init": 0}


def report(text):
    print(text, flush=True)


# ---------------------------------------------------------------------------
# Stimulus

def symbols(order, count, rng):
    _, re, im = qam.random_symbols(count, order, rng)
    return re + 1j * im


def impair(tx, phase, noise_rms, rng):
    """Rotate by a phase per symbol, add noise, quantize to 16 bits."""
    rx = tx * np.exp(1j * phase)
    rx = rx + noise_rms * (rng.normal(size=tx.shape) + 1j * rng.normal(size=tx.shape))
    re = np.clip(np.round(rx.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(rx.imag), -32768, 32767).astype(np.int64)
    return re, im


def cfg_fields(carrier, slicer):
    mant_p, shift_p = carrier["kp"]
    mant_i, shift_i = carrier["ki"]
    mant_f, shift_f = carrier.get("kf", (0, 0))
    return ([carrier["loop_en"], carrier["freeze"], mant_p, shift_p, mant_i, shift_i,
             carrier["freq_init"] & 0xFFFFFF, slicer["order"]] + list(slicer["llr_scale"])
            + [mant_f, shift_f, carrier.get("fd_span", 0), carrier.get("fd_ring_tol", 0),
               carrier.get("dd_weight", 0)])


DATA_AT = 2 + 19 + 2


def make_records(y_re, y_im, reset_cfg, commits, rng, fd_mode=None, restarts=()):
    """Stimulus records with random idle gaps.

    i_cfg holds the committed set, which changes only at a tagged symbol, because the slicer
    loads its copy when the tag reaches it several cycles later. Each record also carries the
    detector mode of its slot and the restart pulse of its slot, which restarts the next symbol.
    """
    npol, count = y_re.shape
    modes = np.zeros(count, np.int64) if fd_mode is None else np.asarray(fd_mode, np.int64)
    restarts = set(int(r) for r in restarts)
    committed = cfg_fields(reset_cfg["carrier"], reset_cfg["slicer"])
    records = [[0, 0] + committed + [0, 0] + [0] * (2 * npol)]
    for n in range(count):
        gap = int(rng.choice([3, 3, 3, 4, 7]))
        tag = 0
        if n in commits:
            committed = cfg_fields(commits[n]["carrier"], commits[n]["slicer"])
            tag = 1
        data = []
        for p in range(npol):
            data += [int(y_re[p, n]), int(y_im[p, n])]
        records.append([gap, tag] + committed + [int(modes[n]), int(n + 1 in restarts)] + data)
    return records


# ---------------------------------------------------------------------------
# Simulation

def simulate(build, case, records, inject=None, extra=()):
    name = f"carrier2_{build}"
    defines, _ = simrun.file_list(build)
    binary = simrun.build(name, "hd_carrier_tb", SOURCES, defines=defines)
    out_dir = simrun.BUILD / name / "cases"
    out_dir.mkdir(parents=True, exist_ok=True)
    stim = out_dir / f"{case}.stim"
    dump = out_dir / f"{case}.dump"
    stim.write_text("\n".join(" ".join(str(x) for x in rec) for rec in records) + "\n")
    max_cycles = 100 + sum(rec[0] + 1 for rec in records) * 2
    plusargs = [f"+stim={stim}", f"+dump={dump}", f"+max_cycles={max_cycles}"]
    plusargs += list(extra)
    if inject is not None:
        errors = out_dir / f"{case}.inject"
        errors.write_text("\n".join(" ".join(str(int(x)) for x in row.ravel()) for row in inject) + "\n")
        plusargs.append(f"+inject={errors}")
    report(f"[carrier] {build} {case}: running {len(records) - 1} symbols")
    simrun.run(binary, plusargs)
    npol = get_build(build).npol
    count = len(records) - 1
    seen = {key: np.zeros((npol, count), np.int64)
            for key in ("z_re", "z_im", "sat_rot", "err_re", "err_im", "sat_err", "freq", "phase",
                        "sat_loop", "sat_llr", "src_re", "src_im")}
    for key in ("u", "f", "sat_fd"):
        seen[key] = np.zeros((npol, count), np.int64)
    seen["llr"] = np.zeros((npol, count, NLLR), np.int64)
    seen["order"] = np.zeros(count, np.int64)
    unused_state = []
    for line in dump.read_text().splitlines():
        f = line.split()
        if f[0] == "G":
            seen["fd_ticks"] = int(f[1])
            continue
        n, p = int(f[1]), int(f[2]) if f[0] != "L" else int(f[3])
        if f[0] == "Z":
            seen["z_re"][p, n], seen["z_im"][p, n], seen["sat_rot"][p, n] = map(int, f[3:6])
        elif f[0] == "E":
            seen["err_re"][p, n], seen["err_im"][p, n], seen["sat_err"][p, n] = map(int, f[3:6])
        elif f[0] == "S":
            seen["src_re"][p, n], seen["src_im"][p, n] = map(int, f[3:5])
        elif f[0] == "F":
            if p >= npol:
                unused_state.append((int(f[3]), int(f[4])))
                continue
            freq = int(f[3])
            seen["freq"][p, n] = freq - (1 << 24) if freq & 0x800000 else freq
            seen["phase"][p, n] = int(f[4])
            seen["sat_loop"][p, n] = int(f[5])
        elif f[0] == "Q":
            seen["u"][p, n], seen["f"][p, n], seen["sat_fd"][p, n] = map(int, f[3:6])
        elif f[0] == "L":
            seen["order"][n] = int(f[2])
            seen["sat_llr"][p, n] = int(f[4])
            seen["llr"][p, n] = [int(x) for x in f[5:5 + NLLR]]
    # Loop clamp events are dumped as running totals
    seen["sat_loop"] = np.diff(np.concatenate([np.zeros((npol, 1), np.int64), seen["sat_loop"]], axis=1),
                               axis=1)
    if unused_state:
        assert all(v == (0, 0) for v in unused_state), "o_freq[1] or o_phase[1] not zero in the small build"
        report(f"[carrier] {build} {case}: unused polarization state reads zero")
    return seen


def derotate(e_re, e_im, phi):
    """Derotated error and its clamp flag, from the slicer error and the phase of each symbol."""
    shape = np.shape(phi)
    err_re, err_im, flag = (np.zeros(shape, np.int64) for _ in range(3))
    for idx in np.ndindex(shape):
        c, s = carrier_model.cos_sin(int(phi[idx]))
        er, ei = int(e_re[idx]), int(e_im[idx])
        raw_re = (er * c + ei * s + (1 << 15)) >> 16
        raw_im = (ei * c - er * s + (1 << 15)) >> 16
        err_re[idx] = min(max(raw_re, -32768), 32767)
        err_im[idx] = min(max(raw_im, -32768), 32767)
        flag[idx] = int(err_re[idx] != raw_re or err_im[idx] != raw_im)
    return err_re, err_im, flag


def expected(build, records, reset_cfg, commits, fd_mode=None, restarts=None):
    npol = get_build(build).npol
    count = len(records) - 1
    data = np.array([rec[DATA_AT:] for rec in records[1:]], np.int64).reshape(count, npol, 2)
    extra = {}
    if fd_mode is not None or restarts is not None:
        extra = {"fd_mode": fd_mode, "restarts": restarts}
    want = carrier_model.run(data[:, :, 0].T, data[:, :, 1].T, reset_cfg, commits=commits, build=build,
                             **extra)
    _, _, want["sat_err"] = derotate(want["e_re"], want["e_im"], want["phi"])
    return want


def compare(tag, seen, want, records, detector=False):
    failures = 0
    keys = ["z_re", "z_im", "sat_rot", "err_re", "err_im", "sat_err", "freq", "phase", "sat_loop", "llr",
            "sat_llr", "order"]
    keys += ["u", "f", "sat_fd"] if detector else []
    # The detector stages are clocked exactly once per FD symbol
    fd_symbols = int(np.count_nonzero(records_modes(records)))
    if seen["fd_ticks"] != fd_symbols:
        failures += 1
        report(f"[carrier] {tag}: detector stage clocked {seen['fd_ticks']} times for {fd_symbols} FD symbols")
    else:
        report(f"[carrier] {tag}: detector stage clocked once per FD symbol ({fd_symbols})")
    for key in keys:
        expect = np.asarray(want[key]).astype(np.int64)
        bad = np.argwhere(seen[key] != expect)
        if bad.size:
            failures += 1
            idx = tuple(bad[0])
            n = idx[1] if expect.ndim >= 2 else idx[0]
            report(f"[carrier] {tag}: {key} differs in {len(bad)} places, first at {idx}: "
                   f"input {records[n + 1]}, expected {expect[idx]}, seen {seen[key][idx]}")
        else:
            report(f"[carrier] {tag}: {key} matches ({expect.size} values)")
    return failures


def records_modes(records):
    return np.array([rec[DATA_AT - 2] for rec in records[1:]], np.int64)


def phase_error(seen, tx, pol):
    """Angle of the rotated symbol against the transmitted one, in radians."""
    z = seen["z_re"][pol] + 1j * seen["z_im"][pol]
    return np.angle(z * np.conj(tx))


# ---------------------------------------------------------------------------
# Tests

def test_carrier_phase_step():
    """A phase step on a locked 16-QAM loop is taken out, bit-exact with the model."""
    build = "large"
    rng = np.random.default_rng(5)
    count, step_at = 1600, 500
    order = 1
    tx = np.stack([symbols(order, count, rng) for _ in range(2)])
    offset = np.array([[0.05], [-0.08]])
    phase = offset + np.where(np.arange(count) >= step_at, 0.15, 0.0)[None, :] * np.array([[1], [-1]])
    y_re, y_im = np.zeros((2, count), np.int64), np.zeros((2, count), np.int64)
    for p in range(2):
        y_re[p], y_im[p] = impair(tx[p], phase[p], 40.0, rng)
    reset_cfg = {"carrier": TRACK, "slicer": {"order": order, "llr_scale": SCALES}}
    records = make_records(y_re, y_im, reset_cfg, {}, rng)
    seen = simulate(build, "phase_step", records)
    want = expected(build, records, reset_cfg, {})
    failures = compare("phase step", seen, want, records)

    for p in range(2):
        err = phase_error(seen, tx[p], p)
        before = err[step_at - 200:step_at]
        after = err[step_at + 300:]
        report(f"[carrier] phase step pol {p}: mean error before {before.mean():+.4f} rad, "
               f"after {after.mean():+.4f} rad, rms after {after.std():.4f} rad")
        assert abs(before.mean()) < 0.01 and abs(after.mean()) < 0.01
        assert after.std() < 0.03
        decided = qam.decide_index(seen["z_re"][p], order), qam.decide_index(seen["z_im"][p], order)
        sent = qam.decide_index(tx[p].real, order), qam.decide_index(tx[p].imag, order)
        wrong = np.sum((decided[0] != sent[0]) | (decided[1] != sent[1]))
        settled = np.sum(((decided[0] != sent[0]) | (decided[1] != sent[1]))[step_at + 300:])
        report(f"[carrier] phase step pol {p}: {wrong} symbol errors in total, {settled} after settling")
        assert settled == 0
    assert failures == 0


@pytest.mark.parametrize("build", ["large", "small"])
@pytest.mark.parametrize("cma_y", [0, 1])
def test_carrier_cma_source(build, cma_y):
    """The source of the CMA term is z turned back by its own phase where the section runs, else y.

    The testbench has no section, so z is the rotator output, and it marks each polarization as
    running by a pattern of the symbol count. The phase turns through every quadrant, and a burst
    of full-scale inputs clamps the turned-back value.
    """
    npol = get_build(build).npol
    rng = np.random.default_rng(31 + cma_y)
    count, order = 1200, 3
    tx = np.stack([symbols(order, count, rng) for _ in range(npol)])
    y_re, y_im = np.zeros((npol, count), np.int64), np.zeros((npol, count), np.int64)
    for p in range(npol):
        y_re[p], y_im[p] = impair(tx[p], 0.3 + 0.7 * p, 30.0, rng)
    burst = slice(600, 640)
    y_re[:, burst] = rng.choice([-32768, 32767], size=(npol, 40))
    y_im[:, burst] = rng.choice([-32768, 32767], size=(npol, 40))
    open_loop = dict(TRACK, loop_en=0, freq_init=40000)
    reset_cfg = {"carrier": open_loop, "slicer": {"order": order, "llr_scale": SCALES}}
    records = make_records(y_re, y_im, reset_cfg, {}, rng)
    seen = simulate(build, f"cma_source_{cma_y}", records, extra=[f"+cma_y={cma_y}"])
    want = expected(build, records, reset_cfg, {})
    failures = compare(f"cma source {cma_y}", seen, want, records)

    # Reference: the chain model's source of the engine and the sequencer
    src_re, src_im = np.zeros((npol, count), np.int64), np.zeros((npol, count), np.int64)
    running = 0
    for n in range(count):
        y = (y_re[:, n], y_im[:, n])
        modes = [{"mode": dfe_model.SOFT if ((n >> p) ^ (n >> 2)) & 1 else dfe_model.OFF} for p in range(npol)]
        if not cma_y:
            running += sum(mode["mode"] != dfe_model.OFF for mode in modes)
            step = {name: want[name][:, n] for name in ("phi", "z_re", "z_im")}
            y = chain.section_cma_input(y, step, modes)
        src_re[:, n], src_im[:, n] = y
    clamped = int(np.count_nonzero((np.abs(src_re) == 32767) | (src_re == -32768)))
    report(f"[carrier] {build} cma_y {cma_y}: {running} turned-back values, {clamped} at full scale")
    for key, expect in (("src_re", src_re), ("src_im", src_im)):
        bad = np.argwhere(seen[key] != expect)
        if bad.size:
            failures += 1
            idx = tuple(bad[0])
            report(f"[carrier] {build} cma_y {cma_y}: {key} differs in {len(bad)} places, first at {idx}: "
                   f"expected {expect[idx]}, seen {seen[key][idx]}")
        else:
            report(f"[carrier] {build} cma_y {cma_y}: {key} bit-exact over {count} symbols")
    assert cma_y or running >= npol * count // 4
    assert failures == 0


def test_carrier_frequency_offset():
    """A small frequency offset is tracked by the integrator, bit-exact with the model."""
    build = "large"
    rng = np.random.default_rng(9)
    count = 2500
    order = 0
    freq = np.array([2.0e-4, -1.5e-4])
    tx = np.stack([symbols(order, count, rng) for _ in range(2)])
    y_re, y_im = np.zeros((2, count), np.int64), np.zeros((2, count), np.int64)
    for p in range(2):
        y_re[p], y_im[p] = impair(tx[p], 0.2 + 2 * np.pi * freq[p] * np.arange(count), 60.0, rng)
    reset_cfg = {"carrier": TRACK, "slicer": {"order": order, "llr_scale": SCALES}}
    # Commit at 1200: 16-QAM is not sent, so only the gains and the integrator reload matter
    commits = {1200: {"carrier": dict(TRACK, kp=(12, 2), ki=(9, 8), freq_init=-3000),
                      "slicer": {"order": order, "llr_scale": SCALES}}}
    records = make_records(y_re, y_im, reset_cfg, commits, rng)
    seen = simulate(build, "frequency", records)
    want = expected(build, records, reset_cfg, commits)
    failures = compare("frequency offset", seen, want, records)

    for p in range(2):
        target = -freq[p] * PHASE_TURN
        for start, stop in ((800, 1200), (2000, count)):
            held = seen["freq"][p, start:stop].mean()
            report(f"[carrier] frequency pol {p}, symbols {start}..{stop}: integrator {held:.1f}, "
                   f"expected {target:.1f}")
            assert abs(held - target) < 0.05 * abs(target)
        err = phase_error(seen, tx[p], p)[2000:]
        # The residual angle is the pi/2 ambiguity of QPSK plus the tracking error
        err = np.angle(np.exp(4j * err)) / 4
        report(f"[carrier] frequency pol {p}: residual phase rms {err.std():.4f} rad")
        assert err.std() < 0.05
    assert failures == 0


def test_carrier_freeze_and_open_loop():
    """Freeze holds the integrator and an open loop rotates by freq_init only."""
    build = "large"
    rng = np.random.default_rng(13)
    count = 900
    order = 2
    tx = np.stack([symbols(order, count, rng) for _ in range(2)])
    y_re, y_im = np.zeros((2, count), np.int64), np.zeros((2, count), np.int64)
    for p in range(2):
        y_re[p], y_im[p] = impair(tx[p], 0.02 + 2 * np.pi * 5e-5 * np.arange(count), 20.0, rng)
    reset_cfg = {"carrier": TRACK, "slicer": {"order": order, "llr_scale": SCALES}}
    commits = {
        300: {"carrier": dict(TRACK, freeze=1, freq_init=-838), "slicer": reset_cfg["slicer"]},
        600: {"carrier": dict(TRACK, loop_en=0, freq_init=1000), "slicer": {"order": 3, "llr_scale": SCALES}},
    }
    records = make_records(y_re, y_im, reset_cfg, commits, rng)
    seen = simulate(build, "freeze", records)
    want = expected(build, records, reset_cfg, commits)
    failures = compare("freeze and open loop", seen, want, records)
    for p in range(2):
        frozen = np.unique(seen["freq"][p, 300:600])
        opened = np.unique(seen["freq"][p, 600:])
        report(f"[carrier] freeze pol {p}: integrator during freeze {frozen.tolist()}, "
               f"open loop {opened.tolist()}")
        assert frozen.tolist() == [-838] and opened.tolist() == [1000]
        steps = np.diff(seen["phase"][p, 601:].astype(np.int64) * 256) % PHASE_TURN
        assert np.all(np.abs(steps - 1000) <= 256)
    assert failures == 0


def test_carrier_saturation_small_build():
    """Full-scale input saturates the rotator, the small build has one loop."""
    build = "small"
    rng = np.random.default_rng(17)
    count = 400
    order = 4
    tx = symbols(order, count, rng)[None, :]
    y_re, y_im = impair(tx[0], np.full(count, 0.7), 10.0, rng)
    y_re = y_re[None, :].copy()
    y_im = y_im[None, :].copy()
    y_re[0, 100:110] = 32767
    y_im[0, 100:110] = 32767
    y_re[0, 200:205] = -32768
    y_im[0, 200:205] = 32767
    reset_cfg = {"carrier": dict(TRACK, kp=(15, 0), ki=(15, 0), freq_init=(1 << 23) - 1),
                 "slicer": {"order": 5, "llr_scale": SCALES}}
    records = make_records(y_re, y_im, reset_cfg, {}, rng)
    seen = simulate(build, "saturation", records)
    want = expected(build, records, reset_cfg, {})
    report(f"[carrier] saturation: {int(seen['sat_rot'].sum())} rotator and "
           f"{int(seen['sat_loop'].sum())} loop clamp events")
    assert seen["sat_rot"].sum() > 0
    assert compare("small build saturation", seen, want, records) == 0


def test_carrier_commit_keeps_frequency():
    """Commits that leave freq_init alone keep the tracked frequency, a new freq_init reloads it."""
    build = "large"
    rng = np.random.default_rng(21)
    count = 3400
    freq = np.array([2.0e-4, -1.5e-4])
    # 4096-QAM from 1000 to 1600, QPSK elsewhere
    orders = np.where((np.arange(count) >= 1000) & (np.arange(count) < 1600), 5, 0)
    tx = np.zeros((2, count), complex)
    for p in range(2):
        for order in (0, 5):
            tx[p][orders == order] = symbols(order, count, rng)[orders == order]
    y_re, y_im = np.zeros((2, count), np.int64), np.zeros((2, count), np.int64)
    for p in range(2):
        y_re[p], y_im[p] = impair(tx[p], 0.2 + 2 * np.pi * freq[p] * np.arange(count), 4.0, rng)

    def slicer_cfg(order):
        return {"order": order, "llr_scale": SCALES}

    retuned = dict(TRACK, kp=(12, 2))
    reload_value = -2500
    reset_cfg = {"carrier": TRACK, "slicer": slicer_cfg(0)}
    commits = {
        1000: {"carrier": TRACK, "slicer": slicer_cfg(5)},
        1600: {"carrier": TRACK, "slicer": slicer_cfg(0)},
        2200: {"carrier": retuned, "slicer": slicer_cfg(0)},
        2800: {"carrier": dict(retuned, freq_init=reload_value), "slicer": slicer_cfg(0)},
        3300: {"carrier": dict(retuned, freq_init=reload_value), "slicer": slicer_cfg(0)},
    }
    records = make_records(y_re, y_im, reset_cfg, commits, rng)
    seen = simulate(build, "commit_reload", records)

    for p in range(2):
        target = -freq[p] * PHASE_TURN
        trace = seen["freq"][p]
        for at, what in ((1000, "order to 4096-QAM"), (1600, "order to QPSK"), (2200, "kp only")):
            report(f"[carrier] commit pol {p} at {at} ({what}): integrator {trace[at - 1]} -> {trace[at]}, "
                   f"tracking {target:.1f}")
            assert abs(trace[at] - trace[at - 1]) < 64 and abs(trace[at] - target) < 0.05 * abs(target)
        report(f"[carrier] commit pol {p} at 2800 (freq_init {reload_value}): integrator "
               f"{trace[2799]} -> {trace[2800]}")
        assert abs(trace[2800] - reload_value) < 64
        settled = trace[3200:].mean()
        report(f"[carrier] commit pol {p}: integrator after the reload settles at {settled:.1f}")
        assert abs(settled - target) < 0.05 * abs(target)
        report(f"[carrier] commit pol {p} at 3300 (nothing changed): integrator "
               f"{trace[3299]} -> {trace[3300]}")
        assert abs(trace[3300] - trace[3299]) < 64 and abs(trace[3300] - target) < 0.05 * abs(target)
        z = seen["z_re"][p] + 1j * seen["z_im"][p]
        for start, stop in ((1100, 1600), (1700, 2800), (3100, count)):
            order = int(orders[start])
            wrong = np.sum((qam.decide_index(z.real[start:stop], order)
                            != qam.decide_index(tx[p].real[start:stop], order))
                           | (qam.decide_index(z.imag[start:stop], order)
                              != qam.decide_index(tx[p].imag[start:stop], order)))
            report(f"[carrier] commit pol {p}, symbols {start}..{stop}: {wrong} symbol errors")
            assert wrong == 0

    want = expected(build, records, reset_cfg, commits)
    assert compare("commit reload", seen, want, records) == 0


@pytest.mark.parametrize("build", ["large", "small"])
def test_carrier_error_clamp(build):
    """Full-scale errors injected on an open loop clamp the derotated error and are flagged."""
    rng = np.random.default_rng(29)
    npol = get_build(build).npol
    count = 600
    order = 2
    tx = np.stack([symbols(order, count, rng) for _ in range(npol)])
    y_re, y_im = np.zeros((npol, count), np.int64), np.zeros((npol, count), np.int64)
    for p in range(npol):
        y_re[p], y_im[p] = impair(tx[p], np.full(count, 0.3), 20.0, rng)
    # Open loop turning 1/256 of a circle per symbol, so every angle is seen
    reset_cfg = {"carrier": dict(TRACK, loop_en=0, freq_init=1 << 16),
                 "slicer": {"order": order, "llr_scale": SCALES}}
    extremes = np.array([-32768, -32767, 32767, 32766, 30000, -30000, 0, 100])
    inject = rng.choice(extremes, size=(count, npol, 2))
    inject[::7] = rng.integers(-32768, 32768, size=inject[::7].shape)
    records = make_records(y_re, y_im, reset_cfg, {}, rng)
    seen = simulate(build, "error_clamp", records, inject=inject)

    # The injected errors replace the slicer errors on the derotation path only
    want = expected(build, records, reset_cfg, {})
    want["err_re"], want["err_im"], want["sat_err"] = derotate(inject[:, :, 0].T, inject[:, :, 1].T,
                                                               want["phi"])
    flagged = int(want["sat_err"].sum())
    report(f"[carrier] error clamp {build}: {flagged} of {want['sat_err'].size} errors clamp")
    assert 0 < flagged < want["sat_err"].size
    assert compare(f"{build} error clamp", seen, want, records) == 0


# ---------------------------------------------------------------------------
# Frequency detector

# kf = 8/64, pairs up to 8 symbols apart, ring window 2 a^2
ACQUIRE = dict(TRACK, kf=(8, 6), fd_span=8, fd_ring_tol=128)


def offset_records(build, order, offsets, count, esn0, rng, reset_cfg, commits=None, fd_mode=None,
                   restarts=()):
    """Symbols of one order per polarization with a carrier offset in cycles per symbol."""
    npol = get_build(build).npol
    tx = np.stack([symbols(order, count, rng) for _ in range(npol)])
    amplitude = np.sqrt(np.mean(np.abs(tx) ** 2) / 2) / 10 ** (esn0 / 20)
    y_re, y_im = np.zeros((npol, count), np.int64), np.zeros((npol, count), np.int64)
    for p in range(npol):
        y_re[p], y_im[p] = impair(tx[p], 0.4 + 2 * np.pi * offsets[p] * np.arange(count), amplitude, rng)
    records = make_records(y_re, y_im, reset_cfg, commits or {}, rng, fd_mode=fd_mode, restarts=restarts)
    return tx, records


def test_carrier_fd_pull_in_and_hand_off():
    """QPSK at +1% and -1% of the symbol rate is pulled in by the detector and handed to DD.

    The frequency gain is lowered 400 symbols before the switch, as the hand-off rule asks.
    """
    build = "large"
    rng = np.random.default_rng(31)
    count, settle, switch = 2600, 1100, 1500
    offsets = (0.01, -0.01)
    fd_mode = (np.arange(count) < switch).astype(np.int64)
    reset_cfg = {"carrier": ACQUIRE, "slicer": {"order": 0, "llr_scale": SCALES}}
    commits = {settle: {"carrier": dict(ACQUIRE, kf=(8, 10)), "slicer": reset_cfg["slicer"]}}
    tx, records = offset_records(build, 0, offsets, count, 30.0, rng, reset_cfg, commits=commits,
                                 fd_mode=fd_mode)
    seen = simulate(build, "fd_pull_in", records)
    want = expected(build, records, reset_cfg, commits, fd_mode=fd_mode, restarts=[])
    failures = compare("fd pull-in", seen, want, records, detector=True)

    for p, offset in enumerate(offsets):
        target = -offset * PHASE_TURN
        held = seen["freq"][p, settle - 300:settle]
        report(f"[carrier] fd pull-in pol {p}: integrator {held.mean():.0f} +- {held.std():.0f} "
               f"before the gain is lowered, target {target:.0f}")
        assert abs(held.mean() - target) < 0.02 * abs(target)

        # The ring phase error and the DD error share their lock points, so the hand-off has no step
        err = phase_error(seen, tx[p], p)
        err = np.convolve(np.angle(np.exp(4j * err)) / 4, np.ones(20) / 20, "valid")
        steady = np.abs(err[count - 600:count - 20]).max()
        handed = np.abs(err[switch:switch + 100]).max()
        report(f"[carrier] fd hand-off pol {p}: 20-symbol mean phase error up to {handed:.4f} rad after the "
               f"switch, up to {steady:.4f} rad in steady DD")
        assert handed < 2 * steady

        # Compare the integrator move across the switch with the same measure in steady DD tracking
        trace = seen["freq"][p]

        def move(at):
            return abs(trace[at + D_CAR:at + D_CAR + 20].mean() - trace[at - 20:at].mean())

        jump = move(switch)
        jitter = max(move(at) for at in range(count - 500, count - D_CAR - 20))
        report(f"[carrier] fd hand-off pol {p}: integrator moves {jump:.0f} across the switch, "
               f"up to {jitter:.0f} in steady DD tracking")
        assert jump <= jitter
        settled = seen["freq"][p, count - 600:]
        report(f"[carrier] fd hand-off pol {p}: DD integrator {settled.mean():.0f} +- {settled.std():.0f}")
        assert abs(settled.mean() - target) < 0.01 * abs(target)
    assert failures == 0


@pytest.mark.parametrize("order", [0, 1, 2, 3, 4, 5])
def test_carrier_fd_every_order(order):
    """At every order the pair difference pulls towards +1% and -1% offsets, bit-exact with the model."""
    build = "large"
    rng = np.random.default_rng(37 + order)
    offsets = (0.01, -0.01)
    count, esn0, cfg = 3000, 50.0, ACQUIRE
    if order >= 3:
        count = 8000
    if order == 5:
        # Few 4096-QAM points lie on clean rings, so widen the window and the span and run longer
        count, esn0, cfg = 20000, 60.0, dict(ACQUIRE, fd_ring_tol=255, fd_span=12)
    reset_cfg = {"carrier": cfg, "slicer": {"order": order, "llr_scale": SCALES}}
    tx, records = offset_records(build, order, offsets, count, esn0, rng, reset_cfg,
                                 fd_mode=np.ones(count, np.int64))
    seen = simulate(build, f"fd_order_{order}", records)
    want = expected(build, records, reset_cfg, {}, fd_mode=np.ones(count, np.int64), restarts=[])
    failures = compare(f"fd order {order}", seen, want, records, detector=True)
    for p, offset in enumerate(offsets):
        pairs = seen["f"][p] != 0
        report(f"[carrier] fd order {order} pol {p}: {int(want['hit'][p].sum())} ring symbols, "
               f"{int(pairs.sum())} pairs, mean pair term {seen['f'][p][pairs].mean():.0f}, "
               f"integrator {seen['freq'][p, -1]} for {-offset * PHASE_TURN:.0f}")
        assert pairs.sum() >= 3
        assert np.sign(seen["f"][p][pairs][:3].sum()) == -np.sign(offset)
    assert failures == 0


@pytest.mark.parametrize("build", ["large", "small"])
def test_carrier_fd_modes_restarts_commits(build):
    """Mode switches, restarts and commits of the detector settings at tagged symbols."""
    rng = np.random.default_rng(41)
    npol = get_build(build).npol
    count = 2400
    offsets = (0.004, -0.007)[:npol]
    fd_mode = np.ones(count, np.int64)
    fd_mode[500:540] = 0
    fd_mode[700] = 0
    fd_mode[1100:1400] = 0
    fd_mode[1401::97] = 0
    restarts = [300, 301, 900, 903, 1250, 1800, 1805]
    slicer16 = {"order": 1, "llr_scale": SCALES}
    reset_cfg = {"carrier": ACQUIRE, "slicer": slicer16}
    commits = {
        400: {"carrier": dict(ACQUIRE, fd_span=3, fd_ring_tol=255, kf=(15, 7)), "slicer": slicer16},
        903: {"carrier": dict(ACQUIRE, fd_span=40, fd_ring_tol=20), "slicer": {"order": 2, "llr_scale": SCALES}},
        1600: {"carrier": dict(ACQUIRE, fd_span=0, freq_init=-2000), "slicer": slicer16},
        2000: {"carrier": dict(ACQUIRE, freeze=1), "slicer": {"order": 7, "llr_scale": SCALES}},
    }
    tx, records = offset_records(build, 1, offsets, count, 25.0, rng, reset_cfg, commits=commits,
                                 fd_mode=fd_mode, restarts=restarts)
    seen = simulate(build, "fd_modes", records)
    want = expected(build, records, reset_cfg, commits, fd_mode=fd_mode, restarts=restarts)
    for r in restarts:
        report(f"[carrier] restart at {r}: integrator {want['freq'][0, r]}, phase {want['phase'][0, r]}")
    pairs_after_span0 = int(np.count_nonzero(want["f"][:, 1600:2000]))
    report(f"[carrier] fd modes {build}: {int(np.count_nonzero(want['f']))} pairs, none expected with "
           f"span 0 ({pairs_after_span0})")
    assert pairs_after_span0 == 0
    assert compare(f"fd modes {build}", seen, want, records, detector=True) == 0


@pytest.mark.parametrize("build", ["large", "small"])
def test_carrier_fd_clamp(build):
    """Symbols far above their ring in a wide window clamp the pair term and are flagged."""
    rng = np.random.default_rng(43)
    npol = get_build(build).npol
    count = 1500
    cfg = dict(ACQUIRE, loop_en=0, fd_span=1, fd_ring_tol=255)
    reset_cfg = {"carrier": cfg, "slicer": {"order": 0, "llr_scale": SCALES}}
    tx, records = offset_records(build, 0, (0.0, 0.0)[:npol], count, 2.0, rng, reset_cfg,
                                 fd_mode=np.ones(count, np.int64))
    seen = simulate(build, "fd_clamp", records)
    want = expected(build, records, reset_cfg, {}, fd_mode=np.ones(count, np.int64), restarts=[])
    flagged = int(want["sat_fd"].sum())
    report(f"[carrier] fd clamp {build}: {flagged} of {int(np.count_nonzero(want['f']))} pair terms clamp")
    assert flagged > 0
    assert compare(f"fd clamp {build}", seen, want, records, detector=True) == 0


def test_carrier_phase_noise_4096():
    """4096-QAM at 42 dB with Wiener phase noise of 2e-7 times the symbol rate keeps 39 dB MER."""
    build = "large"
    rng = np.random.default_rng(47)
    count, skip = 8000, 2000
    linewidth = 2e-7
    # Weight the DD detector, because with the loop delay of 8 symbols the raw detector false-locks on
    # one polarization of this seed (40.3/25.1 dB in the model) before the phase noise matters
    gains = dict(TRACK, kp=(12, 2), ki=(10, 7), dd_weight=1)
    reset_cfg = {"carrier": gains, "slicer": {"order": 5, "llr_scale": SCALES}}
    tx = np.stack([symbols(5, count, rng) for _ in range(2)])
    amplitude = np.sqrt(np.mean(np.abs(tx) ** 2) / 2) / 10 ** (42.0 / 20)
    y_re, y_im = np.zeros((2, count), np.int64), np.zeros((2, count), np.int64)
    for p in range(2):
        walk = np.cumsum(np.sqrt(2 * np.pi * linewidth) * rng.normal(size=count))
        y_re[p], y_im[p] = impair(tx[p], walk, amplitude, rng)
    records = make_records(y_re, y_im, reset_cfg, {}, rng)
    seen = simulate(build, "phase_noise", records)
    want = expected(build, records, reset_cfg, {})
    failures = compare("phase noise", seen, want, records)
    for p in range(2):
        z = seen["z_re"][p, skip:] + 1j * seen["z_im"][p, skip:]
        energy = np.mean(np.abs(tx[p]) ** 2)
        mer = 10 * np.log10(energy / np.mean(np.abs(z - tx[p, skip:]) ** 2))
        report(f"[carrier] phase noise pol {p}: MER {mer:.2f} dB against the sent symbols")
        assert mer >= 39.0
    assert failures == 0


# ---------------------------------------------------------------------------
# Weighted DD detector

def weight_rows():
    """Q[m] = round(256 N / max(m, c)^2) of every order, from the detector formula."""
    rows = []
    for order in range(6):
        levels = range(1, 2 << order, 2)
        floor = 5 if order >= 3 else (2 << order) - 1
        energy = sum(i * i + j * j for i in levels for j in levels)
        weighted = sum(Fraction(i * i + j * j, max(i, j, floor) ** 2) for i in levels for j in levels)
        rows.append([round(256 * Fraction(energy) / weighted / max(m, floor) ** 2) for m in levels])
    return rows


def package_table(name):
    text = (simrun.ROOT / "rtl" / "hd_pkg.sv").read_text()
    body = re.search(rf"localparam int {name}\[[^=]*=\s*'\{{(.*?)\}};", text, re.S)
    assert body is not None, f"{name} not found in the package"
    return [[int(v) for v in row.split(",")] for row in re.findall(r"'\{([^{}]*)\}", body.group(0))] \
        or [[int(v) for v in body.group(1).split(",")]]


def test_carrier_dd_weight_table():
    """The package weights and reciprocals follow the detector formula and give the level index."""
    want = weight_rows()
    table = package_table("CAR_DD_WEIGHT")
    recip = package_table("CAR_DD_RECIP")[0]
    for order, row in enumerate(want):
        report(f"[carrier] weight table order {order}: {row[:4]} ... {row[-1]}")
        assert table[order][:len(row)] == row and not any(table[order][len(row):])
        a = LEVEL_A[order]
        assert recip[order] == -(-(1 << 16) // (2 * a))
        for m in range(1, 2 << order, 2):
            assert (m * a * recip[order]) >> 16 == (m - 1) // 2
    assert [r[0] for r in want[:3]] == [256, 256, 256] and all(v == 256 for v in want[2])


@pytest.mark.parametrize("order, esn0, start", [(3, 30.0, 0.10), (4, 36.0, 0.07), (5, 42.0, 0.04)])
def test_carrier_dd_high_order_pull_in(order, esn0, start):
    """Started beyond the raw detector's false lock points, the weighted loop reaches the true lock."""
    build = "large"
    rng = np.random.default_rng(53 + order)
    count = 6000
    tx = np.stack([symbols(order, count, rng) for _ in range(2)])
    amplitude = np.sqrt(np.mean(np.abs(tx) ** 2) / 2) / 10 ** (esn0 / 20)
    y_re, y_im = np.zeros((2, count), np.int64), np.zeros((2, count), np.int64)
    for p, phase in enumerate((start, -1.1 * start)):
        y_re[p], y_im[p] = impair(tx[p], np.full(count, phase), amplitude, rng)
    # kp = 4/2, ki = 13/512, the gains of the top-level tests
    reset_cfg = {"carrier": dict(TRACK, kp=(4, 1), ki=(13, 9), dd_weight=1),
                 "slicer": {"order": order, "llr_scale": SCALES}}
    records = make_records(y_re, y_im, reset_cfg, {}, rng)
    seen = simulate(build, f"dd_pull_in_{order}", records)
    want = expected(build, records, reset_cfg, {})
    failures = compare(f"dd pull-in order {order}", seen, want, records)
    half = count // 2
    for p in range(2):
        err = phase_error(seen, tx[p], p)[half:]
        z = seen["z_re"][p, half:] + 1j * seen["z_im"][p, half:]
        mer = 10 * np.log10(np.mean(np.abs(tx[p, half:]) ** 2) / np.mean(np.abs(z - tx[p, half:]) ** 2))
        report(f"[carrier] dd pull-in order {order} pol {p}: mean phase error {err.mean() * 1000:+.1f} mrad, "
               f"MER {mer:.2f} dB at Es/N0 {esn0:g} dB")
        assert abs(err.mean()) < 0.005
        assert mer >= esn0 - 1.0
    assert failures == 0


def test_carrier_dd_weight_commits():
    """Order and weight commits at tagged symbols reach the decisions of their own symbols."""
    build = "large"
    rng = np.random.default_rng(59)
    count = 2400
    orders = np.where((np.arange(count) >= 600) & (np.arange(count) < 1500), 5, 3)
    tx = np.zeros((2, count), complex)
    for p in range(2):
        for order in (3, 5):
            tx[p][orders == order] = symbols(order, count, rng)[orders == order]
    y_re, y_im = np.zeros((2, count), np.int64), np.zeros((2, count), np.int64)
    for p in range(2):
        y_re[p], y_im[p] = impair(tx[p], np.full(count, 0.03 * (1 - 2 * p)), 4.0, rng)

    def committed(order, weight):
        return {"carrier": dict(TRACK, dd_weight=weight), "slicer": {"order": order, "llr_scale": SCALES}}

    reset_cfg = committed(3, 1)
    commits = {600: committed(5, 1), 1000: committed(5, 0), 1200: committed(5, 1), 1500: committed(3, 1),
               1900: committed(3, 0), 2100: committed(3, 1)}
    records = make_records(y_re, y_im, reset_cfg, commits, rng)
    seen = simulate(build, "dd_weight_commits", records)
    want = expected(build, records, reset_cfg, commits)
    for at in sorted(commits):
        report(f"[carrier] dd weight commit at {at}: order {commits[at]['slicer']['order']}, "
               f"dd_weight {commits[at]['carrier']['dd_weight']}")
    assert compare("dd weight commits", seen, want, records, detector=True) == 0


# ---------------------------------------------------------------------------
# Fourth-power frequency estimator

LADDER = [(3, 6), (6, 5), (9, 3)]
FE_FIELDS = 7


def slow_gaps(count, rng):
    """Idle gaps in stretches of 150 symbols that alternate between the highest rate and slow rates."""
    gaps = np.zeros(count, np.int64)
    for first in range(0, count, 150):
        stretch = gaps[first:first + 150]
        if (first // 150) % 2 == 0:
            stretch[:] = rng.choice([3, 3, 3, 4], size=stretch.size)
        else:
            stretch[:] = rng.choice([5, 9, 17, 40, 75], size=stretch.size)
    return gaps


def fe_make_records(y_re, y_im, reset_cfg, commits, gaps, ctls, restarts=(), keeps=None):
    """Stimulus records with the estimator control of each slot and the keep flags of its restart.

    A record carries the restart pulse of its slot, which restarts the next symbol, so the keep
    flags of a restart at r go into record r - 1.
    """
    npol, count = y_re.shape
    restarts = set(int(r) for r in restarts)
    keeps = dict(keeps or {})
    committed = cfg_fields(reset_cfg["carrier"], reset_cfg["slicer"])
    records = [[0, 0] + committed + [0, 0] + [0] * (2 * npol) + [0] * (FE_FIELDS + npol)]
    for n in range(count):
        tag = 0
        if n in commits:
            committed = cfg_fields(commits[n]["carrier"], commits[n]["slicer"])
            tag = 1
        data = []
        for p in range(npol):
            data += [int(y_re[p, n]), int(y_im[p, n])]
        restart = n + 1 in restarts
        keep = [int(v) for v in keeps.get(n + 1, (0,) * npol)][:npol] if restart else [0] * npol
        records.append([int(gaps[n]), tag] + committed + [0, int(restart)] + data
                       + [int(v) for v in carrier_model._as_ctl(ctls[n])] + keep)
    return records


def fe_simulate(build, case, records):
    """Run the testbench and add the estimator clamp and estimate of every symbol to the results."""
    seen = simulate(build, case, records)
    npol = get_build(build).npol
    count = len(records) - 1
    seen["sat_fe"] = np.full((npol, count), -1, np.int64)
    seen["delta"] = np.full((npol, count), -1 << 40, np.int64)
    dump = simrun.BUILD / f"carrier2_{build}" / "cases" / f"{case}.dump"
    for line in dump.read_text().splitlines():
        f = line.split()
        if f[0] == "X":
            seen["sat_fe"][int(f[2]), int(f[1])] = int(f[3])
        elif f[0] == "D":
            seen["delta"][int(f[2]), int(f[1])] = int(f[3])
    return seen


def fe_expected(build, records, reset_cfg, commits, ctls, restarts=(), keeps=None):
    npol = get_build(build).npol
    count = len(records) - 1
    data = np.array([rec[DATA_AT:DATA_AT + 2 * npol] for rec in records[1:]], np.int64).reshape(count, npol, 2)
    want = carrier_model.run(data[:, :, 0].T, data[:, :, 1].T, reset_cfg, commits=commits, build=build,
                             restarts=list(restarts), restart_keep=keeps, fe_ctl=ctls)
    _, _, want["sat_err"] = derotate(want["e_re"], want["e_im"], want["phi"])
    return want


def fe_compare(tag, seen, want, records):
    failures = compare(tag, seen, want, records)
    for key in ("sat_fe", "delta"):
        expect = np.asarray(want[key]).astype(np.int64)
        bad = np.argwhere(seen[key] != expect)
        if bad.size:
            failures += 1
            idx = tuple(bad[0])
            report(f"[carrier] {tag}: {key} differs in {len(bad)} places, first at {idx}: "
                   f"input {records[idx[1] + 1]}, expected {expect[idx]}, seen {seen[key][idx]}")
        else:
            report(f"[carrier] {tag}: {key} matches ({expect.size} values)")
    return failures


def fe_streams(build, order, offsets, count, esn0, rng):
    npol = get_build(build).npol
    tx = np.stack([symbols(order, count, rng) for _ in range(npol)])
    amplitude = np.sqrt(np.mean(np.abs(tx) ** 2) / 2) / 10 ** (esn0 / 20)
    y_re, y_im = np.zeros((npol, count), np.int64), np.zeros((npol, count), np.int64)
    for p in range(npol):
        y_re[p], y_im[p] = impair(tx[p], 0.4 + 2 * np.pi * offsets[p] * np.arange(count), amplitude, rng)
    return tx, y_re, y_im


@pytest.mark.parametrize("order", [0, 3])
def test_carrier_fe_ladder(order):
    """Three estimator stages pull +1% and -1% of the symbol rate in, at fast and slow symbol rates.

    The slots are quiet from the first symbol to the last load, as the sequencer sends them, and
    the DD loop takes over after it. After the (9, 3) stage the residual must lie well inside the
    quarter of its pull-in range, 2^(22 - 9) / 4 phase units per symbol.
    """
    build = "large"
    rng = np.random.default_rng(61 + order)
    offsets = (0.01, -0.01)
    lead, tail = 24, 600
    ctls, loads = carrier_model.fe_ladder(LADDER, lead, lead + 1)
    count = loads[-1] + tail
    ctls, loads = carrier_model.fe_ladder(LADDER, lead, count)
    ctls = [carrier_model.FeCtl(quiet=1) if n < lead else ctl for n, ctl in enumerate(ctls)]
    reset_cfg = {"carrier": TRACK, "slicer": {"order": order, "llr_scale": SCALES}}
    tx, y_re, y_im = fe_streams(build, order, offsets, count, 30.0, rng)
    # Run every gap from a stage end to its load at the highest symbol rate
    gaps = slow_gaps(count, rng)
    for load in loads:
        gaps[load - carrier_model.FE_GAP: load + 1] = 3
    records = fe_make_records(y_re, y_im, reset_cfg, {}, gaps, ctls)
    seen = fe_simulate(build, f"fe_ladder_{order}", records)
    want = fe_expected(build, records, reset_cfg, {}, ctls)
    failures = fe_compare(f"fe ladder order {order}", seen, want, records)

    for p, offset in enumerate(offsets):
        target = -offset * PHASE_TURN
        steps = [int(want["freq"][p, load]) for load in loads]
        report(f"[carrier] fe ladder order {order} pol {p}: frequency after each load {steps}, "
               f"target {target:.0f}, {int(want['sat_fe'][p].sum())} clamps")
        assert abs(steps[-1] - target) < (1 << 13) / 4
        tracked = seen["freq"][p, count - 200:]
        report(f"[carrier] fe ladder order {order} pol {p}: DD integrator {tracked.mean():.0f} "
               f"+- {tracked.std():.0f}")
    assert failures == 0


@pytest.mark.parametrize("build", ["large", "small"])
def test_carrier_fe_loads_and_restarts(build):
    """Loads while DD runs, quiet toggled, loads under freeze and an open loop, restarts with keep."""
    rng = np.random.default_rng(67)
    npol = get_build(build).npol
    count = 1900
    order = 0
    offsets = (6e-4, -4e-4)[:npol]
    base_cfg = dict(TRACK, freq_init=500)
    slicer_cfg = {"order": order, "llr_scale": SCALES}
    reset_cfg = {"carrier": base_cfg, "slicer": slicer_cfg}
    commits = {455: {"carrier": dict(base_cfg, freeze=1), "slicer": slicer_cfg},
               470: {"carrier": base_cfg, "slicer": slicer_cfg},
               495: {"carrier": dict(base_cfg, loop_en=0), "slicer": slicer_cfg},
               505: {"carrier": base_cfg, "slicer": slicer_cfg}}

    # Stages, quiet stretches and loads
    ctls = [carrier_model.FE_IDLE] * count

    def stage(first, b, n_exp, quiet=0):
        run, _ = carrier_model.fe_ladder([(b, n_exp)], first, count)
        for n in range(first, first + (1 << (b + n_exp))):
            ctls[n] = run[n]._replace(quiet=quiet)

    def mark(n, **fields):
        ctls[n] = ctls[n]._replace(**fields)

    stage(100, 4, 3)
    mark(243, load=1)
    stage(320, 5, 2)
    for n in range(300, 420):
        mark(n, quiet=1)
    for n in (463, 500, 520):
        mark(n, load=1)
    stage(600, 3, 4, quiet=1)
    for n in (743, 900, 1000, 1100):
        mark(n, load=1)
    stage(1200, 6, 2)
    for n in range(1200, 1500):
        mark(n, quiet=int((n // 37) % 2 == 0))
    mark(1471, load=1)
    stage(1520, 2, 3)
    mark(1567, load=1)

    # Restarts with every keep pattern, after the last load because the specification leaves open
    # what a restart does to the estimator
    keeps = {1600: (1, 0), 1650: (0, 1), 1700: (1, 1), 1750: (0, 0), 1800: (1, 0)}
    keeps = {r: flags[:npol] for r, flags in keeps.items()}
    restarts = sorted(keeps)

    tx, y_re, y_im = fe_streams(build, order, offsets, count, 30.0, rng)
    # Symbols far above the mean energy clamp the fourth power inside a stage
    y_re[:, [130, 131, 140]] = 30000
    y_im[:, [130, 131, 140]] = 200
    records = fe_make_records(y_re, y_im, reset_cfg, commits, slow_gaps(count, rng), ctls, restarts, keeps)
    seen = fe_simulate(build, f"fe_loads_{build}", records)
    want = fe_expected(build, records, reset_cfg, commits, ctls, restarts, keeps)
    failures = fe_compare(f"fe loads {build}", seen, want, records)

    # Check the model's own view of the cases
    freq = want["freq"]
    delta = want["delta"]
    for n in (243, 463, 500, 520, 743, 1471):
        report(f"[carrier] fe loads {build}: load at {n}, delta {delta[:, n - 1].tolist()}, "
               f"frequency {freq[:, n - 1].tolist()} -> {freq[:, n].tolist()}")
    assert np.all(freq[:, 463] == freq[:, 462]) and np.all(freq[:, 500] == freq[:, 499])
    assert np.all(delta[:, 463] == delta[:, 520]) and np.all(delta[:, 520] != 0)
    for r, flags in keeps.items():
        report(f"[carrier] fe loads {build}: restart at {r} keep {list(flags)}, frequency "
               f"{freq[:, r - 1].tolist()} -> {freq[:, r].tolist()}")
        for p, keep in enumerate(flags):
            assert freq[p, r] == (freq[p, r - 1] if keep else 500)
    assert np.all(want["sat_fe"][:, [130, 131, 140]]) and np.all(want["sat_fe"][:, 147])
    assert failures == 0


def test_carrier_fe_edge_stages():
    """Stages of single-symbol blocks, of one block and of long blocks, and a residual that aliases.

    The (6, 5) stage comes first, so 4 w 2^6 of the +40000 residual lies beyond half a turn and
    the stage returns w - 2^16, which the (0, 4) stage after it takes out. A stage of one block
    returns zero.
    """
    build = "large"
    rng = np.random.default_rng(71)
    offsets = (40000 / PHASE_TURN, -3000 / PHASE_TURN)
    stages = [(6, 5), (0, 4), (5, 0), (11, 1)]
    lead, tail = 20, 120
    _, loads = carrier_model.fe_ladder(stages, lead, lead + 1)
    count = loads[-1] + tail
    ctls, loads = carrier_model.fe_ladder(stages, lead, count)
    ctls = [carrier_model.FeCtl(quiet=1) if n < lead else ctl for n, ctl in enumerate(ctls)]
    reset_cfg = {"carrier": TRACK, "slicer": {"order": 0, "llr_scale": SCALES}}
    tx, y_re, y_im = fe_streams(build, 0, offsets, count, 40.0, rng)
    records = fe_make_records(y_re, y_im, reset_cfg, {}, slow_gaps(count, rng), ctls)
    seen = fe_simulate(build, "fe_edge_stages", records)
    want = fe_expected(build, records, reset_cfg, {}, ctls)
    failures = fe_compare("fe edge stages", seen, want, records)

    deltas = want["delta"][:, loads].tolist()
    report(f"[carrier] fe edge stages: loads at {loads}, deltas {deltas}, final frequency "
           f"{want['freq'][:, -1].tolist()}")
    assert abs(deltas[0][0] - (40000 - (1 << 16))) < 400 and abs(deltas[1][0] + 3000) < 400
    assert deltas[0][2] == 0 and deltas[1][2] == 0
    assert failures == 0


def test_carrier_fe_block_mean_at_limit():
    """A block mean exactly at the largest 18-bit value is kept and not counted as clamped.

    The loop stays quiet at phase 0, so every symbol of y = 9744 - 123j leaves z = 9744 - 116j and
    u.re = 131071, and each single-symbol block of the (0, 1) stages has that mean.
    """
    build = "large"
    npol = get_build(build).npol
    y_value = (9744, -123)
    z_re, z_im, _ = carrier_model.rotate(*y_value, *carrier_model.cos_sin(0))
    u_re, u_im, _ = carrier_model.fe_fourth_power(z_re, z_im)
    a_re, _, clamped = carrier_model.fe_block_mean(u_re, u_im, 0)
    assert a_re == (1 << 17) - 1 and not clamped

    lead, count = 8, 120
    ctls, loads = carrier_model.fe_ladder([(0, 1), (0, 1)], lead, count)
    ctls = [carrier_model.FeCtl(*ctl)._replace(quiet=1) for ctl in ctls]
    y_re = np.full((npol, count), y_value[0], np.int64)
    y_im = np.full((npol, count), y_value[1], np.int64)
    reset_cfg = {"carrier": TRACK, "slicer": {"order": 0, "llr_scale": SCALES}}
    records = fe_make_records(y_re, y_im, reset_cfg, {}, np.full(count, 3, np.int64), ctls)
    seen = fe_simulate(build, "fe_block_mean_at_limit", records)
    want = fe_expected(build, records, reset_cfg, {}, ctls)
    failures = fe_compare("fe block mean at limit", seen, want, records)

    accumulated = [n for n, ctl in enumerate(ctls) if ctl.acc]
    report(f"[carrier] fe block mean at limit: {len(accumulated)} blocks, loads at {loads}")
    assert len(accumulated) == 4 and not np.asarray(want["sat_fe"])[:, accumulated].any()
    assert failures == 0


def test_carrier_fe_load_at_reload():
    """A load on a tagged symbol that reloads freq_init lowers the new start value by the estimate."""
    build = "small"
    rng = np.random.default_rng(73)
    count = 500
    slicer_cfg = {"order": 1, "llr_scale": SCALES}
    reset_cfg = {"carrier": dict(TRACK, freq_init=-200), "slicer": slicer_cfg}
    ctls, loads = carrier_model.fe_ladder([(5, 3)], 40, count)
    ctls = [carrier_model.FeCtl(quiet=1) if n < 40 else ctl for n, ctl in enumerate(ctls)]
    commits = {loads[0]: {"carrier": dict(TRACK, freq_init=1234), "slicer": slicer_cfg}}
    tx, y_re, y_im = fe_streams(build, 1, (-2e-3,), count, 35.0, rng)
    records = fe_make_records(y_re, y_im, reset_cfg, commits, slow_gaps(count, rng), ctls)
    seen = fe_simulate(build, "fe_load_at_reload", records)
    want = fe_expected(build, records, reset_cfg, commits, ctls)
    failures = fe_compare("fe load at reload", seen, want, records)
    delta = int(want["delta"][0, loads[0]])
    report(f"[carrier] fe load at reload: delta {delta}, frequency {want['freq'][0, loads[0] - 1]} -> "
           f"{want['freq'][0, loads[0]]}")
    assert want["freq"][0, loads[0]] == 1234 - delta and delta != 0
    assert failures == 0
