"""Decision-feedback unit test against the bit-true section model"""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
import simrun  # noqa: E402

sys.path.insert(0, str(simrun.ROOT / "dv" / "model"))

from hd_model import dfe, qam  # noqa: E402
from hd_model.adapt import EQ_CMA, EQ_DD, EQ_HOLD, EQ_SAG, EQ_WHITEN  # noqa: E402
from hd_model.params import LEVEL_A, get_build  # noqa: E402

SOURCES = ["rtl/hd_pkg.sv", "dv/tb/hd_tb_pkg.sv", "rtl/hd_clock_gate.sv", "rtl/hd_pipe.sv",
           "rtl/hd_dfe_guard.sv", "rtl/hd_dfe_err.sv", "rtl/hd_dfe_store.sv", "rtl/hd_dfe_sum.sv",
           "rtl/hd_dfe_loop.sv", "rtl/hd_dfe.sv", "dv/tb/hd_dfe_tb.sv"]

# Cycles from i_valid to o_valid, and the later points that belong to a symbol
LATENCY = 8
GUARD_CYCLE = 9
UPDATE_CYCLE = 6
SLOT_LEAD = 20
RESET_CYCLES = 4
FIELDS = 44
SMP_MIN, SMP_MAX = -32768, 32767
TAP_MIN, TAP_MAX = -(1 << 17), (1 << 17) - 1

CFG_FIELDS = ("mode_hold", "mode_cma", "mode_sag", "mode_dd", "mode_track", "fallback", "freeze")


def report(text):
    print(text, flush=True)


# ---------------------------------------------------------------------------
# Stimulus: one dict per symbol, turned into one line per cycle

def new_symbol(cfg, **fields):
    symbol = {"gap": 4, "r": None, "cfg": dict(cfg), "order": 0, "leak_shift": 0, "decim_m1": 0,
              "eq_mode": EQ_DD, "track": 0, "restart": 0, "snap_hold": 0, "writes": [], "reads": [],
              "reset_before": False}
    symbol.update(fields)
    return symbol


def cfg_line(cfg):
    full = dfe.full_cfg(cfg)
    steps = []
    for name in ("step_soft", "step_hard", "step_track"):
        mant, shift = full[name]
        steps += [mant, shift]
    return [int(full[name]) for name in CFG_FIELDS] + steps + [
        int(full["guard_en"]), int(full["guard_win"]), int(full["guard_loss"]), int(full["guard_trip"]),
        int(full["guard_dwell"])]


def idle_line(rst_n, last):
    line = [rst_n] + [0] * (FIELDS - 1)
    line[16:37] = last[16:37]
    return line


def schedule(symbols, npol):
    """Cycle lines and the valid cycle of every symbol.

    Host writes of a symbol land in the cycles just before the previous symbol, where neither the
    pre-sum nor an update of that section touches the taps. Reads follow the update of their symbol.
    """
    count = len(symbols)
    valid = np.zeros(count, np.int64)
    cycle = RESET_CYCLES + SLOT_LEAD + 2
    first_writes = len(symbols[0]["writes"]) + (len(symbols[1]["writes"]) if count > 1 else 0)
    cycle += first_writes
    for n, sym in enumerate(symbols):
        if n > 0:
            need = 4
            if n + 1 < count:
                need = max(need, 7 + len(symbols[n + 1]["writes"]) + len(symbols[n - 1]["reads"]))
            if sym["reset_before"]:
                need = max(need, 30 + RESET_CYCLES + SLOT_LEAD + len(symbols[n + 1]["writes"]
                                                                    if n + 1 < count else []))
            cycle += max(int(sym["gap"]), need)
        valid[n] = cycle
    total = int(valid[-1]) + 30
    lines = [None] * total
    base = [1] + [0] * (FIELDS - 1)
    base[16:37] = [0, 0, 0] + cfg_line(symbols[0]["cfg"])
    for t in range(total):
        lines[t] = list(base)
    reset_at = [RESET_CYCLES]
    for n, sym in enumerate(symbols):
        if sym["reset_before"]:
            start = int(valid[n]) - SLOT_LEAD - 2 - RESET_CYCLES - len(symbols[n + 1]["writes"] if n + 1 < count
                                                                        else [])
            reset_at.append(start)
            for t in range(start, start + RESET_CYCLES):
                lines[t][0] = 0
    for t in range(RESET_CYCLES):
        lines[t][0] = 0

    # Symbol counts restart after every reset
    counts = np.zeros(count, np.int64)
    number = 0
    for n, sym in enumerate(symbols):
        if sym["reset_before"]:
            number = 0
        counts[n] = number
        number += 1

    # Configuration, held after each symbol until the next one
    for n, sym in enumerate(symbols):
        end = int(valid[n + 1]) if n + 1 < count else total
        for t in range(int(valid[n]), end):
            lines[t][16:37] = [int(sym["order"]), int(sym["leak_shift"]), int(sym["decim_m1"])] + \
                cfg_line(sym["cfg"])
    for n, sym in enumerate(symbols):
        t = int(valid[n])
        line = lines[t]
        line[9] = 1
        line[10] = 1 if sym["tag"] else 0
        line[11] = int(counts[n])
        for p in range(npol):
            line[12 + 2 * p] = int(sym["r"][p].real)
            line[13 + 2 * p] = int(sym["r"][p].imag)
        for phase in range(4):
            slot = lines[t - SLOT_LEAD + phase]
            slot[1] = 1 if phase == 0 else 0
            slot[2] = 1
            slot[3] = phase
            slot[4] = int(counts[n])
            slot[5] = int(sym["eq_mode"])
            slot[6] = int(sym["track"])
            slot[7] = int(sym["restart"]) if phase == 0 else 0
            slot[8] = int(sym["snap_hold"])
        lines[t + UPDATE_CYCLE][42] = 1

    # Host writes before the symbol ahead, reads after the update of their symbol
    for n, sym in enumerate(symbols):
        if not sym["writes"]:
            continue
        if n == 0:
            end = int(valid[0]) - (len(symbols[1]["writes"]) if count > 1 else 0)
        elif n == 1:
            end = int(valid[0])
        else:
            end = int(valid[n - 1])
        for j, (pol, index, re, im) in enumerate(sym["writes"]):
            line = lines[end - len(sym["writes"]) + j]
            line[37:42] = [1, pol, index, re, im]
    for n, sym in enumerate(symbols):
        for j, (pol, index) in enumerate(sym["reads"]):
            line = lines[int(valid[n]) + UPDATE_CYCLE + j]
            line[37:42] = [0, pol, index, 0, 0]
            line[43] = 1
    return lines, valid, counts


def assign_tags(symbols):
    """Tag the first symbol and every symbol whose committed settings change."""
    previous = None
    for n, sym in enumerate(symbols):
        key = (tuple(cfg_line(sym["cfg"])), sym["order"], sym["leak_shift"], sym["decim_m1"])
        sym["tag"] = n == 0 or key != previous or sym["reset_before"] or symbols[n - 1].get("force_tag", False)
        previous = key


# ---------------------------------------------------------------------------
# Model

def run_model(symbols, build):
    """Model results of every polarization over the whole run, in the dump layout.

    One section model runs through every hard reset, because the reset keeps the taps with their
    extra fraction bits. Rebuilding the model from the 18-bit taps would drop those bits.
    """
    spec = get_build(build)
    count = len(symbols)
    results = []
    for p in range(spec.npol):
        section = dfe.Section(p, spec)
        out = {name: np.zeros(count, bool if name in dfe.BOOL_FIELDS else np.int64) for name in dfe.RESULT_FIELDS}
        taps_re = np.zeros((count, dfe.DFE_TAPS), np.int64)
        taps_im = np.zeros((count, dfe.DFE_TAPS), np.int64)
        for n, sym in enumerate(symbols):
            if sym["reset_before"]:
                section.reset()
            writes = [(index, re, im) for pol, index, re, im in sym["writes"] if pol == p]
            result = section.step(int(sym["r"][p].real), int(sym["r"][p].imag), dfe.full_cfg(sym["cfg"]),
                                  min(int(sym["order"]), spec.max_order), sym["leak_shift"], sym["decim_m1"],
                                  sym["eq_mode"], bool(sym["track"]), restart=bool(sym["restart"]),
                                  snap_hold=bool(sym["snap_hold"]), writes=writes)
            for name in dfe.RESULT_FIELDS:
                out[name][n] = result[name]
            taps_re[n], taps_im[n] = section.taps()
        out["taps_re"] = taps_re
        out["taps_im"] = taps_im
        results.append(out)
    return results


def expected_taps(symbols, model, p):
    """Taps after symbol m as the RTL shows them, with the writes placed ahead of symbol m + 1."""
    re = model["taps_re"].copy()
    im = model["taps_im"].copy()
    for m in range(len(symbols) - 1):
        for pol, index, wre, wim in symbols[m + 1]["writes"]:
            if pol == p:
                re[m, index] = wre
                im[m, index] = wim
    return re, im


def check_writes(symbols, model):
    """The writes of symbol n must not meet an update or a restart after symbol n - 1."""
    for n, sym in enumerate(symbols):
        if n == 0 or not sym["writes"]:
            continue
        assert not symbols[n - 1]["restart"], f"write at {n} after a restart"
        for pol, *_ in sym["writes"]:
            assert not model[pol]["updated"][n - 1], f"write at {n} meets the update of pol {pol}"


# ---------------------------------------------------------------------------
# Simulation and comparison

def simulate(build, case, symbols):
    npol = get_build(build).npol
    assign_tags(symbols)
    lines, valid, counts = schedule(symbols, npol)
    name = f"dfe_{build}"
    defines, _ = simrun.file_list(build)
    binary = simrun.build(name, "hd_dfe_tb", SOURCES, defines=defines)
    out_dir = simrun.BUILD / name / "cases"
    out_dir.mkdir(parents=True, exist_ok=True)
    stim = out_dir / f"{case}.stim"
    dump = out_dir / f"{case}.dump"
    stim.write_text("\n".join(" ".join(str(x) for x in line) for line in lines) + "\n")
    report(f"[dfe] {build} {case}: {len(symbols)} symbols in {len(lines)} cycles")
    simrun.run(binary, [f"+stim={stim}", f"+dump={dump}"])
    return parse(dump, valid, counts, npol, len(symbols))


def parse(dump, valid, counts, npol, count):
    by_valid = {int(t): n for n, t in enumerate(valid)}
    seen = {key: np.full((count, npol), -99, np.int64)
            for key in ("z_re", "z_im", "sat", "mode", "fallback", "trips")}
    for key in ("trip", "loss", "sat_tap"):
        seen[key] = np.zeros((count, npol), np.int64)
    seen["taps_re"] = np.full((count, npol, dfe.DFE_TAPS), -1 << 40, np.int64)
    seen["taps_im"] = np.full((count, npol, dfe.DFE_TAPS), -1 << 40, np.int64)
    seen["reads"] = {}
    for text in dump.read_text().splitlines():
        f = text.split()
        kind, values = f[0], [int(x) for x in f[1:]]
        cycle = values[0]
        if kind == "V":
            n = by_valid.get(cycle - LATENCY)
            assert n is not None and counts[n] == values[1], f"output at cycle {cycle} belongs to no symbol"
            p = values[2]
            seen["z_re"][n, p], seen["z_im"][n, p], seen["sat"][n, p], seen["mode"][n, p] = values[3:7]
        elif kind == "Q":
            n = by_valid.get(cycle - GUARD_CYCLE)
            if n is not None:
                p = values[1]
                seen["fallback"][n, p], seen["trips"][n, p] = values[2:4]
        elif kind == "P":
            p = values[1]
            n = by_valid.get(cycle - GUARD_CYCLE)
            if values[2] or values[3]:
                assert n is not None, f"guard pulse at cycle {cycle} belongs to no symbol"
                seen["trip"][n, p] |= values[2]
                seen["loss"][n, p] |= values[3]
            if values[4]:
                m = by_valid.get(cycle - UPDATE_CYCLE)
                assert m is not None, f"tap saturation at cycle {cycle} belongs to no update"
                seen["sat_tap"][m, p] = 1
        elif kind == "T":
            m = by_valid.get(cycle - UPDATE_CYCLE)
            p = values[1]
            seen["taps_re"][m, p] = values[2::2]
            seen["taps_im"][m, p] = values[3::2]
        elif kind == "R":
            seen["reads"][cycle - 1] = (values[1], values[2])
    return seen


def compare(tag, symbols, seen, model, build):
    npol = get_build(build).npol
    failures = 0
    for p in range(npol):
        want = model[p]
        checks = {
            "z_re": want["z_re"], "z_im": want["z_im"], "sat": want["sat"].astype(int),
            "mode": want["mode"], "fallback": want["fallback"].astype(int), "trips": want["trips"],
            "trip": want["trip"].astype(int), "loss": want["loss"].astype(int),
            "sat_tap": (want["sat_tap"] | want["sat_err"]).astype(int),
        }
        for key, expect in checks.items():
            bad = np.flatnonzero(seen[key][:, p] != expect)
            if bad.size:
                failures += 1
                n = bad[0]
                report(f"[dfe] {tag} pol {p}: {key} differs at {bad.size} symbols, first {n}: "
                       f"expected {expect[n]}, seen {seen[key][n, p]}")
        taps_re, taps_im = expected_taps(symbols, want, p)
        bad = np.flatnonzero((seen["taps_re"][:, p] != taps_re).any(axis=1)
                             | (seen["taps_im"][:, p] != taps_im).any(axis=1))
        if bad.size:
            failures += 1
            m = bad[0]
            report(f"[dfe] {tag} pol {p}: taps differ after {bad.size} symbols, first {m}: "
                   f"expected {taps_re[m].tolist()} {taps_im[m].tolist()}, "
                   f"seen {seen['taps_re'][m, p].tolist()} {seen['taps_im'][m, p].tolist()}")
    report(f"[dfe] {tag}: {len(symbols)} symbols compared, {failures} fields differ")
    return failures


def check_reads(tag, symbols, seen, model, valid):
    """Every host read returns the tap of the section after the update of its symbol."""
    done = 0
    for m, sym in enumerate(symbols):
        for j, (pol, index) in enumerate(sym["reads"]):
            cycle = int(valid[m]) + UPDATE_CYCLE + j
            re, im = expected_taps(symbols, model[pol], pol)
            got = seen["reads"].get(cycle)
            assert got == (re[m, index], im[m, index]), \
                f"{tag}: read of pol {pol} tap {index} after {m}: expected {(re[m, index], im[m, index])}, seen {got}"
            done += 1
    report(f"[dfe] {tag}: {done} host reads match")
    return done


def run_case(build, case, symbols):
    model = run_model(symbols, build)
    check_writes(symbols, model)
    seen = simulate(build, case, symbols)
    return seen, model


# ---------------------------------------------------------------------------
# Stimulus builders

def qam_symbols(count, order, rng):
    a = LEVEL_A[order]
    levels = 2 << order
    re = (2 * rng.integers(0, levels, count) + 1 - levels) * a
    im = (2 * rng.integers(0, levels, count) + 1 - levels) * a
    return re + 1j * im


def echo_channel(s, coefs, noise, rng):
    """r(n) = s(n) + sum of c[k] s(n - k) + noise, rounded to integers and clamped to 16 bits."""
    r = s.astype(complex).copy()
    for k, c in coefs.items():
        r[k:] += c * s[:-k]
    r += noise * (rng.normal(size=r.size) + 1j * rng.normal(size=r.size))
    re = np.clip(np.floor(r.real + 0.5), SMP_MIN, SMP_MAX)
    im = np.clip(np.floor(r.imag + 0.5), SMP_MIN, SMP_MAX)
    return re + 1j * im


def tap_writes(pol, values):
    """Host writes of all 16 taps of a section, values as complex taps in units of 2^-15."""
    out = []
    for k, value in enumerate(values):
        re = int(np.clip(np.floor(value.real * 32768 + 0.5), TAP_MIN, TAP_MAX))
        im = int(np.clip(np.floor(value.imag * 32768 + 0.5), TAP_MIN, TAP_MAX))
        out.append((pol, k, re, im))
    return out


def echo_taps(coefs):
    values = np.zeros(dfe.DFE_TAPS, complex)
    for k, c in coefs.items():
        values[k - 1] = c
    return values


def build_symbols(npol, count, cfg, r_per_pol, **fields):
    symbols = []
    for n in range(count):
        sym = new_symbol(cfg, **{key: (value[n] if isinstance(value, (list, np.ndarray)) else value)
                                 for key, value in fields.items()})
        sym["r"] = [r_per_pol[p][n] for p in range(npol)]
        symbols.append(sym)
    return symbols


# ---------------------------------------------------------------------------
# Tests

BUILDS = ["large", "small"]


@pytest.mark.parametrize("build", BUILDS)
def test_dfe_off_bypass(build):
    """OFF passes r through unchanged, whatever the taps and the equalizer mode."""
    npol = get_build(build).npol
    rng = np.random.default_rng(3)
    count = 240
    r = []
    for p in range(npol):
        values = rng.integers(SMP_MIN, SMP_MAX + 1, size=(count, 2))
        values[:8] = [[SMP_MIN, SMP_MAX], [SMP_MAX, SMP_MIN], [0, 0], [-1, 1]] * 2
        r.append(values[:, 0] + 1j * values[:, 1])
    cfg = {"mode_hold": 0, "mode_cma": 0, "mode_sag": 0, "mode_dd": 0, "mode_track": 0, "freeze": 3}
    symbols = build_symbols(npol, count, cfg, r, eq_mode=rng.integers(0, 5, count),
                            track=rng.integers(0, 2, count), gap=rng.choice([4, 4, 5, 9], count))
    symbols[0]["writes"] = sum((tap_writes(p, 0.5 * (rng.normal(size=16) + 1j * rng.normal(size=16)))
                                for p in range(npol)), [])
    seen, model = run_case(build, "off_bypass", symbols)
    for p in range(npol):
        assert np.array_equal(seen["z_re"][:, p], np.real(r[p]).astype(np.int64))
        assert np.array_equal(seen["z_im"][:, p], np.imag(r[p]).astype(np.int64))
    report(f"[dfe] {build} off_bypass: z equals r on every symbol")
    assert compare(f"{build} off_bypass", symbols, seen, model, build) == 0


@pytest.mark.parametrize("build", BUILDS)
def test_dfe_hard_fixed_orders(build):
    """HARD with host-written taps that match a synthetic echo, every order, order changes at tags."""
    spec = get_build(build)
    npol = spec.npol
    rng = np.random.default_rng(5)
    per_order = 120
    orders = list(range(spec.max_order + 1)) + [0]
    coefs = [{1: 0.45 - 0.2j, 2: -0.15 + 0.1j, 7: 0.05j, 16: 0.03}, {1: -0.3 + 0.3j, 3: 0.12, 9: -0.06 - 0.04j}]
    s = [np.concatenate([qam_symbols(per_order, o, rng) for o in orders]) for p in range(npol)]
    r = [echo_channel(s[p], coefs[p], 6.0, rng) for p in range(npol)]
    order = np.repeat(orders, per_order)
    cfg = {"mode_dd": 2, "mode_hold": 2, "freeze": 3}
    symbols = build_symbols(npol, len(order), cfg, r, order=order, eq_mode=EQ_DD,
                            gap=rng.choice([4, 4, 4, 6], len(order)))
    symbols[0]["writes"] = sum((tap_writes(p, echo_taps(coefs[p])) for p in range(npol)), [])
    seen, model = run_case(build, "hard_fixed", symbols)
    assert compare(f"{build} hard_fixed", symbols, seen, model, build) == 0

    # The section removes the echo, so decisions of z match the sent points
    for p in range(npol):
        errors = 0
        for n in range(20, len(order)):
            o = int(order[n])
            d_re = qam.index_to_value(qam.decide_index(seen["z_re"][n, p], o), o)
            d_im = qam.index_to_value(qam.decide_index(seen["z_im"][n, p], o), o)
            errors += int(d_re != s[p][n].real or d_im != s[p][n].imag)
        report(f"[dfe] {build} hard_fixed pol {p}: {errors} decision errors in {len(order) - 20} symbols")
        assert errors < len(order) // 50


@pytest.mark.parametrize("build", BUILDS)
def test_dfe_soft_fixed(build):
    """SOFT with fixed taps against a post-cursor echo weaker than the symbol."""
    npol = get_build(build).npol
    rng = np.random.default_rng(7)
    count = 300
    coefs = [{1: 0.35 + 0.1j, 4: -0.1}, {2: 0.25j, 5: 0.08}]
    orders = np.repeat([0, 2, 3], count // 3)
    s = [np.concatenate([qam_symbols(count // 3, o, rng) for o in (0, 2, 3)]) for p in range(npol)]
    r = [echo_channel(s[p], coefs[p], 30.0, rng) for p in range(npol)]
    cfg = {"mode_cma": 1, "mode_dd": 1, "freeze": 3}
    symbols = build_symbols(npol, count, cfg, r, order=orders, eq_mode=rng.choice([EQ_CMA, EQ_DD], count))
    symbols[0]["writes"] = sum((tap_writes(p, echo_taps(coefs[p])) for p in range(npol)), [])
    seen, model = run_case(build, "soft_fixed", symbols)
    assert compare(f"{build} soft_fixed", symbols, seen, model, build) == 0


@pytest.mark.parametrize("build", BUILDS)
def test_dfe_soft_overload(build):
    """SOFT with fixed taps and one sample in ten overloaded to between 2^14 and full scale."""
    npol = get_build(build).npol
    rng = np.random.default_rng(11)
    count = 300
    coefs = [{1: 0.35 + 0.1j, 4: -0.1}, {2: 0.25j, 5: 0.08}]
    orders = np.repeat([0, 2, 3], count // 3)
    s = [np.concatenate([qam_symbols(count // 3, o, rng) for o in (0, 2, 3)]) for p in range(npol)]
    r = [echo_channel(s[p], coefs[p], 30.0, rng) for p in range(npol)]

    # Overload a tenth of the samples
    for p in range(npol):
        hits = rng.choice(count, count // 10, replace=False)
        signs = rng.choice([-1, 1], (2, hits.size))
        sizes = rng.integers(1 << 14, SMP_MAX + 1, (2, hits.size))
        r[p][hits] = signs[0] * sizes[0] + 1j * signs[1] * sizes[1]

    cfg = {"mode_cma": 1, "mode_dd": 1, "freeze": 3}
    symbols = build_symbols(npol, count, cfg, r, order=orders, eq_mode=rng.choice([EQ_CMA, EQ_DD], count))
    symbols[0]["writes"] = sum((tap_writes(p, echo_taps(coefs[p])) for p in range(npol)), [])
    seen, model = run_case(build, "soft_overload", symbols)
    assert compare(f"{build} soft_overload", symbols, seen, model, build) == 0


@pytest.mark.parametrize("build", BUILDS)
def test_dfe_dd_lms(build):
    """DD-LMS from zero taps with steps, leakage and decimation 1, 2 and 8, then eps and tap saturation."""
    npol = get_build(build).npol
    rng = np.random.default_rng(11)
    seg = 160
    plan = [  # step_hard, leak_shift, decim_m1, step_track, track
        ((8, 12), 0, 0, (0, 0), 0),
        ((12, 11), 6, 1, (0, 0), 0),
        ((15, 10), 0, 7, (0, 0), 0),
        ((4, 12), 0, 0, (9, 13), 1),
        ((15, 0), 0, 0, (0, 0), 0),
    ]
    count = seg * len(plan)
    coefs = [{1: 0.3 - 0.1j, 3: 0.1j}, {2: -0.2, 6: 0.1 + 0.05j}]
    s = [qam_symbols(count, 1, rng) for p in range(npol)]
    r = [echo_channel(s[p], coefs[p], 10.0, rng) for p in range(npol)]
    symbols = []
    for index, (step, leak, decim, step_track, track) in enumerate(plan):
        cfg = {"mode_dd": 2, "mode_track": 2, "step_hard": step, "step_track": step_track,
               "freeze": 2 if index == 1 else 0}
        for n in range(seg):
            i = index * seg + n
            symbols.append(new_symbol(cfg, r=[r[p][i] for p in range(npol)], order=1, leak_shift=leak,
                                      decim_m1=decim, eq_mode=EQ_DD, track=track,
                                      gap=int(rng.choice([4, 4, 5]))))
    # Taps near full scale so the large final step clamps them
    symbols[0]["writes"] = sum((tap_writes(p, np.zeros(16)) for p in range(npol)), [])
    last = (len(plan) - 1) * seg
    symbols[last]["writes"] = sum((tap_writes(p, np.full(16, 3.99 - 3.99j)) for p in range(npol)), [])
    symbols[last - 1]["cfg"] = dict(symbols[last - 1]["cfg"], freeze=3)
    seen, model = run_case(build, "dd_lms", symbols)
    for p in range(npol):
        report(f"[dfe] {build} dd_lms pol {p}: {int(model[p]['updated'].sum())} updates, "
               f"{int(model[p]['sat_err'].sum())} with eps clamped, {int(model[p]['sat_tap'].sum())} with a tap clamped")
        assert model[p]["sat_err"].any() and model[p]["sat_tap"].any()
    assert compare(f"{build} dd_lms", symbols, seen, model, build) == 0


@pytest.mark.parametrize("build", BUILDS)
def test_dfe_cma(build):
    """SOFT mode adapting with the CMA error, order changes and a tracking step."""
    npol = get_build(build).npol
    rng = np.random.default_rng(13)
    count = 500
    orders = np.repeat([1, 2, 0], [200, 200, 100])
    coefs = [{1: 0.25, 2: -0.1j}, {1: 0.2j}]
    s = [np.concatenate([qam_symbols(200, 1, rng), qam_symbols(200, 2, rng), qam_symbols(100, 0, rng)])
         for p in range(npol)]
    r = [echo_channel(s[p], coefs[p], 20.0, rng) for p in range(npol)]
    cfg = {"mode_cma": 1, "mode_sag": 1, "mode_track": 1, "step_soft": (9, 14), "step_track": (5, 15)}
    eq = rng.choice([EQ_CMA, EQ_SAG, EQ_HOLD], count, p=[0.6, 0.3, 0.1])
    symbols = build_symbols(npol, count, cfg, r, order=orders, eq_mode=eq,
                            track=(np.arange(count) > 400).astype(int))
    symbols[0]["writes"] = sum((tap_writes(p, np.zeros(16)) for p in range(npol)), [])
    seen, model = run_case(build, "cma", symbols)
    assert compare(f"{build} cma", symbols, seen, model, build) == 0


@pytest.mark.parametrize("build", BUILDS)
def test_dfe_schedule_restart_hold(build):
    """Random equalizer modes, tracking, mode fields, restarts, blanking and snapshot holds."""
    npol = get_build(build).npol
    rng = np.random.default_rng(17)
    count = 600
    coefs = [{1: 0.3, 2: 0.1j}, {1: -0.2j, 3: 0.1}]
    s = [qam_symbols(count, 2, rng) for p in range(npol)]
    r = [echo_channel(s[p], coefs[p], 8.0, rng) for p in range(npol)]
    symbols = []
    cfg = None
    for n in range(count):
        if n % 100 == 0:
            cfg = {name: int(rng.integers(0, 4)) for name in ("mode_hold", "mode_cma", "mode_sag", "mode_dd",
                                                                  "mode_track", "fallback")}
            cfg.update({"freeze": int(rng.integers(0, 4)), "step_soft": (int(rng.integers(0, 16)), 14),
                        "step_hard": (int(rng.integers(1, 16)), 12), "step_track": (3, 14)})
        symbols.append(new_symbol(cfg, r=[r[p][n] for p in range(npol)], order=2,
                                  eq_mode=int(rng.choice([EQ_HOLD, EQ_WHITEN, EQ_CMA, EQ_SAG, EQ_DD, 5])),
                                  track=int(rng.random() < 0.2), restart=int(rng.random() < 0.02),
                                  snap_hold=int(rng.random() < 0.1), decim_m1=int(rng.choice([0, 0, 1])),
                                  gap=int(rng.choice([4, 4, 7, 12]))))
    symbols[0]["writes"] = sum((tap_writes(p, 0.1 * (rng.normal(size=16) + 1j * rng.normal(size=16)))
                                for p in range(npol)), [])
    symbols[1]["restart"] = 1
    seen, model = run_case(build, "schedule", symbols)
    for p in range(npol):
        modes = np.bincount(model[p]["mode"], minlength=3)
        report(f"[dfe] {build} schedule pol {p}: modes OFF/SOFT/HARD {modes.tolist()}, "
               f"{int(model[p]['updated'].sum())} updates")
    assert compare(f"{build} schedule", symbols, seen, model, build) == 0


@pytest.mark.parametrize("build", BUILDS)
def test_dfe_host_access(build):
    """Host writes while frozen take effect for the next sum, and reads return the stored taps."""
    npol = get_build(build).npol
    rng = np.random.default_rng(19)
    count = 200
    coefs = {1: 0.2, 2: 0.1}
    s = [qam_symbols(count, 1, rng) for p in range(npol)]
    r = [echo_channel(s[p], coefs, 8.0, rng) for p in range(npol)]
    symbols = []
    for n in range(count):
        frozen = 3 if (n // 25) % 2 else 0
        cfg = {"mode_dd": 2, "step_hard": (8, 11), "freeze": frozen}
        symbols.append(new_symbol(cfg, r=[r[p][n] for p in range(npol)], order=1, eq_mode=EQ_DD))
    symbols[0]["writes"] = sum((tap_writes(p, np.zeros(16)) for p in range(npol)), [])
    for n in range(count):
        if n > 2 and symbols[n - 1]["cfg"]["freeze"] == 3 and symbols[n - 2]["cfg"]["freeze"] == 3 and n % 3 == 0:
            pol = int(rng.integers(0, npol))
            index = int(rng.integers(0, 16))
            symbols[n]["writes"] = [(pol, index, int(rng.integers(TAP_MIN, TAP_MAX + 1)),
                                     int(rng.integers(TAP_MIN, TAP_MAX + 1)))]
        if n % 7 == 0:
            symbols[n]["reads"] = [(int(rng.integers(0, npol)), int(rng.integers(0, 16))) for _ in range(3)]
    seen, model = run_case(build, "host", symbols)
    assign_tags(symbols)
    _, valid, _ = schedule(symbols, npol)
    assert check_reads(f"{build} host", symbols, seen, model, valid) > 0
    assert compare(f"{build} host", symbols, seen, model, build) == 0


@pytest.mark.parametrize("build", BUILDS)
def test_dfe_guard(build):
    """Guard trips on clamped decisions, falls back, dwells, returns and requests a loss of lock."""
    npol = get_build(build).npol
    rng = np.random.default_rng(23)
    count = 900
    coefs = [{1: 0.6, 2: -0.3j}, {1: 0.5j, 4: 0.3}]
    s = [qam_symbols(count, 3, rng) for p in range(npol)]
    r = [echo_channel(s[p], coefs[p], 20.0, rng) for p in range(npol)]
    symbols = []
    for n in range(count):
        segment = n // 300
        cfg = {"mode_dd": 2, "mode_track": 2, "mode_sag": 1, "fallback": [1, 0, 2][segment], "freeze": 3,
               "guard_en": 0 if 280 <= n < 300 else 1, "guard_win": [4, 0, 5][segment],
               "guard_trip": [3, 1, 6][segment], "guard_dwell": [40, 0, 17][segment],
               "guard_loss": [2, 3, 0][segment]}
        eq = EQ_DD if rng.random() < 0.85 else EQ_SAG
        symbols.append(new_symbol(cfg, r=[r[p][n] for p in range(npol)], order=3, eq_mode=eq,
                                  track=int(n % 200 > 120), restart=int(n in (450, 451, 700))))
    half = [0.5 * echo_taps(coefs[p]) for p in range(npol)]
    symbols[0]["writes"] = sum((tap_writes(p, half[p]) for p in range(npol)), [])
    symbols[453]["writes"] = sum((tap_writes(p, half[p]) for p in range(npol)), [])
    symbols[702]["writes"] = sum((tap_writes(p, half[p]) for p in range(npol)), [])
    seen, model = run_case(build, "guard", symbols)
    for p in range(npol):
        report(f"[dfe] {build} guard pol {p}: {int(model[p]['trip'].sum())} trips, "
               f"{int(model[p]['loss'].sum())} loss requests, {int(model[p]['fallback'].sum())} symbols after "
               f"which the guard is in fallback")
        assert model[p]["trip"].sum() >= 3 and model[p]["loss"].any()
        assert not model[p]["fallback"].all()
    assert compare(f"{build} guard", symbols, seen, model, build) == 0


@pytest.mark.parametrize("build", BUILDS)
def test_dfe_reset_midstream(build):
    """A hard reset keeps the taps, clears the control state and blanks the first updates after it."""
    npol = get_build(build).npol
    rng = np.random.default_rng(29)
    count = 400
    coefs = [{1: 0.3 + 0.1j, 5: -0.1}, {2: 0.2}]
    s = [qam_symbols(count, 2, rng) for p in range(npol)]
    r = [echo_channel(s[p], coefs[p], 8.0, rng) for p in range(npol)]
    cfg = {"mode_dd": 2, "mode_cma": 1, "step_hard": (10, 12), "step_soft": (6, 15), "guard_en": 1,
           "guard_win": 4, "guard_trip": 2, "guard_dwell": 30, "fallback": 1}
    eq = np.where(np.arange(count) % 150 < 50, EQ_CMA, EQ_DD)
    symbols = build_symbols(npol, count, cfg, r, order=2, eq_mode=eq, gap=rng.choice([4, 5, 8], count))
    symbols[0]["writes"] = sum((tap_writes(p, 0.2 * (rng.normal(size=16) + 1j * rng.normal(size=16)))
                                for p in range(npol)), [])
    for at in (130, 260):
        symbols[at]["reset_before"] = True
    seen, model = run_case(build, "reset", symbols)
    assert compare(f"{build} reset", symbols, seen, model, build) == 0
