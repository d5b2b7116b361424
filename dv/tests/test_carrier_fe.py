"""Directed case of the carrier's fourth-power frequency estimator, checked against the equations"""

import math
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
import simrun  # noqa: E402
import test_carrier as tc  # noqa: E402

PHASE_TURN = 1 << 24
GAP = 16
ATAN = [int(round(2 ** 24 * math.atan(2.0 ** -i) / (2 * math.pi))) for i in range(16)]
SINE = [int(round(65535 * math.sin(2 * math.pi * (k + 0.5) / 4096))) for k in range(1024)]


def report(text):
    print(text, flush=True)


def clamp(value, width):
    limit = 1 << (width - 1)
    return min(max(value, -limit), limit - 1), not -limit <= value < limit


def wrap(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def rotate(y_re, y_im, phi):
    """Rotator output of one symbol at the 24-bit phase phi."""
    top = (phi >> 12) & 0xFFF
    k = top & 1023
    c, s = [(SINE[1023 - k], SINE[k]), (-SINE[k], SINE[1023 - k]), (-SINE[1023 - k], -SINE[k]),
            (SINE[k], -SINE[1023 - k])][top >> 10]
    z_re, _ = clamp((y_re * c - y_im * s + (1 << 15)) >> 16, 16)
    z_im, _ = clamp((y_re * s + y_im * c + (1 << 15)) >> 16, 16)
    return z_re, z_im


def estimate(z, b, n):
    """Estimate of one stage of 2^n blocks of 2^b symbols, with the clamp flag of every symbol."""
    flags = []
    blocks = []
    for start in range(0, len(z), 1 << b):
        total_re = total_im = 0
        for z_re, z_im in z[start:start + (1 << b)]:
            s_re, f_re = clamp((z_re * z_re - z_im * z_im + (1 << 11)) >> 12, 18)
            s_im, f_im = clamp((z_re * z_im + (1 << 10)) >> 11, 18)
            total_re += (s_re * s_re - s_im * s_im + (1 << 11)) >> 12
            total_im += (s_re * s_im + (1 << 10)) >> 11
            flags.append(f_re or f_im)
        half = (1 << (b - 1)) if b else 0
        a_re, g_re = clamp((total_re + half) >> b, 18)
        a_im, g_im = clamp((total_im + half) >> b, 18)
        flags[-1] = flags[-1] or g_re or g_im
        blocks.append((a_re, a_im))
    p_re = p_im = 0
    for (a_re, a_im), (q_re, q_im) in zip(blocks[1:], blocks[:-1]):
        p_re += a_re * q_re + a_im * q_im
        p_im += a_im * q_re - a_re * q_im
    assert len(blocks) == 1 << n

    # Angle by the vectoring CORDIC, after normalizing to 17 bits
    if p_re == 0 and p_im == 0:
        angle = 0
    else:
        h = max(max(abs(p_re), abs(p_im)).bit_length() - 16, 0)
        x, y = p_re >> h, p_im >> h
        t = 0
        if x < 0:
            x, y, t = -x, -y, 1 << 23
        for i in range(16):
            if y >= 0:
                x, y, t = x + (y >> i), y - (x >> i), t + ATAN[i]
            else:
                x, y, t = x - (y >> i), y + (x >> i), t - ATAN[i]
            x, y = wrap(x, 19), wrap(y, 19)
        angle = wrap(t, 24)
    return (angle + (1 << (b + 1))) >> (b + 2), angle, flags


def read_dump(build, case, npol, count):
    dump = simrun.BUILD / f"carrier2_{build}" / "cases" / f"{case}.dump"
    seen = {key: np.zeros((npol, count), np.int64) for key in ("sat_fe", "delta", "u", "f")}
    for line in dump.read_text().splitlines():
        f = line.split()
        if f[0] == "G":
            seen["fe_ticks"] = int(f[2])
        elif f[0] == "X":
            seen["sat_fe"][int(f[2]), int(f[1])] = int(f[3])
        elif f[0] == "D":
            seen["delta"][int(f[2]), int(f[1])] = int(f[3])
        elif f[0] == "Q":
            seen["u"][int(f[2]), int(f[1])] = int(f[3])
            seen["f"][int(f[2]), int(f[1])] = int(f[4])
    return seen


def fe_records(y_re, y_im, reset_cfg, rng, start, b, n, load, restart, keep, dense=False):
    """Stimulus records with the control word of one stage and the keep flags of one restart."""
    length = 1 << (b + n)
    stage_end = start + length - 1
    records = tc.make_records(y_re, y_im, reset_cfg, {}, rng, restarts=[restart])
    for k, record in enumerate(records[1:]):
        if dense:
            record[0] = 3
        c = k - start
        acc = 0 <= c < length
        block_end = acc and (c & ((1 << b) - 1)) == (1 << b) - 1
        record += [int(k <= load), int(acc), int(block_end), int(acc and (c >> b) == 0),
                   int(k == stage_end), b if acc else 0, int(k == load)]
        record += [int(k == restart - 1 and keep[p]) for p in range(len(keep))]
    return records


def test_carrier_fe_stage_load_and_keep():
    """A quiet QPSK loop at a known offset takes one stage's estimate at its load symbol.

    The loop is quiet up to the load symbol, so the rotator turns by freq_init (0) only and the
    estimate follows from the equations of the estimator alone. The DD loop then tracks, and a
    restart keeps the integrator of H and reloads that of V.
    """
    build = "large"
    npol = 2
    rng = np.random.default_rng(61)
    b, n = 3, 6
    start = 40
    length = 1 << (b + n)
    stage_end = start + length - 1
    load = stage_end + GAP
    restart = load + 700
    count = restart + 300
    offsets = (0.002, -0.003)
    tx = np.stack([tc.symbols(0, count, rng) for _ in range(npol)])
    y_re, y_im = np.zeros((npol, count), np.int64), np.zeros((npol, count), np.int64)
    for p in range(npol):
        y_re[p], y_im[p] = tc.impair(tx[p], 0.3 + 2 * np.pi * offsets[p] * np.arange(count), 30.0, rng)
    reset_cfg = {"carrier": tc.TRACK, "slicer": {"order": 0, "llr_scale": tc.SCALES}}
    records = fe_records(y_re, y_im, reset_cfg, rng, start, b, n, load, restart, (1, 0))
    seen = tc.simulate(build, "fe_stage", records)
    fe = read_dump(build, "fe_stage", npol, count)

    # The estimator stages are clocked once per symbol with acc
    failures = int(fe["fe_ticks"] != length)
    report(f"[carrier fe] estimator clamp stage clocked {fe['fe_ticks']} times for {length} symbols with acc")
    for p in range(npol):
        z = [rotate(int(y_re[p, k]), int(y_im[p, k]), 0) for k in range(start, start + length)]
        delta, angle, flags = estimate(z, b, n)
        offset = offsets[p] * PHASE_TURN
        report(f"[carrier fe] pol {p}: angle {angle}, delta {delta} for an offset of {offset:.1f}")
        assert abs(delta - offset) < 0.01 * abs(offset)

        # The rotator output of the stage is the one the equations take
        got = list(zip(seen["z_re"][p, start:start + length].tolist(), seen["z_im"][p, start:start + length].tolist()))
        if got != z:
            failures += 1
            report(f"[carrier fe] pol {p}: rotator output of the stage differs from the quiet loop")
        want_flags = np.zeros(count, np.int64)
        want_flags[start:start + length] = flags
        if not np.array_equal(fe["sat_fe"][p], want_flags):
            failures += 1
            report(f"[carrier fe] pol {p}: o_sat_fe differs in {int(np.sum(fe['sat_fe'][p] != want_flags))} symbols")
        if fe["delta"][p, stage_end - 1] != 0 or np.any(fe["delta"][p, stage_end:] != delta):
            failures += 1
            report(f"[carrier fe] pol {p}: estimate {fe['delta'][p, stage_end - 1:stage_end + 2].tolist()} "
                   f"around the stage end, expected {delta} from it on")
        else:
            report(f"[carrier fe] pol {p}: estimate {delta} held from the stage end on")

        # Quiet symbols leave zero entries, and the load symbol lowers the integrator by the estimate
        quiet_entries = int(np.count_nonzero(fe["u"][p, :load + 1]) + np.count_nonzero(fe["f"][p, :load + 1]))
        before = np.unique(seen["freq"][p, :load]).tolist()
        report(f"[carrier fe] pol {p}: {quiet_entries} nonzero quiet entries, integrator {before} before the "
               f"load, {seen['freq'][p, load]} at it")
        if quiet_entries or before != [0] or seen["freq"][p, load] != -delta:
            failures += 1

        # The DD loop tracks from the loaded frequency
        held = seen["freq"][p, restart - 300:restart].mean()
        report(f"[carrier fe] pol {p}: DD integrator {held:.1f} before the restart, target {-offset:.1f}")
        assert abs(held + offset) < 0.05 * abs(offset)

    # A restart keeps the integrator of H and loads freq_init into V
    kept = (seen["freq"][0, restart - 1], seen["freq"][0, restart])
    loaded = seen["freq"][1, restart]
    report(f"[carrier fe] restart at {restart}: H {kept[0]} -> {kept[1]}, V {seen['freq'][1, restart - 1]} -> {loaded}")
    if kept[0] != kept[1] or loaded != 0:
        failures += 1
    assert failures == 0


@pytest.mark.parametrize("b, n, dense", [(0, 4, True), (2, 0, False), (4, 3, True)])
def test_carrier_fe_stage_shapes(b, n, dense):
    """Stages of one-symbol blocks, of a single block and of long blocks, every symbol 4 cycles apart
    where dense is set, give the estimate and clamp flags of the equations.

    The stage starts right after reset at full scale, so the squares of some symbols clamp.
    """
    build = "small"
    npol = 1
    rng = np.random.default_rng(67 + b)
    start = 3
    length = 1 << (b + n)
    stage_end = start + length - 1
    load = stage_end + GAP
    count = load + 60
    offset = 0.004 / (1 << b)
    tx = tc.symbols(0, count, rng)[None, :] * 11
    y_re, y_im = tc.impair(tx[0], 0.1 + 2 * np.pi * offset * np.arange(count), 200.0, rng)
    y_re, y_im = y_re[None, :].copy(), y_im[None, :].copy()
    reset_cfg = {"carrier": dict(tc.TRACK, freq_init=0), "slicer": {"order": 0, "llr_scale": tc.SCALES}}
    records = fe_records(y_re, y_im, reset_cfg, rng, start, b, n, load, count - 10, (0,), dense=dense)
    case = f"fe_shape_{b}_{n}"
    seen = tc.simulate(build, case, records)
    fe = read_dump(build, case, npol, count)
    z = [rotate(int(y_re[0, k]), int(y_im[0, k]), 0) for k in range(start, start + length)]
    delta, angle, flags = estimate(z, b, n)
    want_flags = np.zeros(count, np.int64)
    want_flags[start:start + length] = flags
    report(f"[carrier fe] b {b} n {n}: angle {angle}, delta {delta}, {int(sum(flags))} clamped symbols, "
           f"integrator {seen['freq'][0, load]} at the load")
    report(f"[carrier fe] b {b} n {n}: estimator clamp stage clocked {fe['fe_ticks']} times for {length} symbols")
    assert fe["fe_ticks"] == length
    assert np.array_equal(fe["sat_fe"][0], want_flags)
    assert fe["delta"][0, stage_end - 1] == 0 and np.all(fe["delta"][0, stage_end:] == delta)
    assert seen["freq"][0, load] == -delta
    if n == 0:
        assert delta == 0
