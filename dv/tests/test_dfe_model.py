"""Decision-feedback model checks"""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from hd_model import acq, chain, dfe, floatchain, qam, signal, slicer  # noqa: E402
from hd_model.adapt import CMA_R2, EQ_CMA, EQ_DD, EQ_HOLD, EQ_SAG, EQ_WHITEN  # noqa: E402
from hd_model.params import LEVEL_A  # noqa: E402


def report(text):
    print(text, flush=True)


def symbols(count, order, seed):
    _, re, im = qam.random_symbols(count, order, np.random.default_rng(seed))
    return re + 1j * im


def two_ray(s, delay, gain, noise=0.0, seed=0):
    """Integer r(n) = s(n) + gain s(n - delay) + noise."""
    r = s.astype(complex).copy()
    r[delay:] += gain * s[:-delay]
    if noise:
        rng = np.random.default_rng(seed)
        r += noise * (rng.normal(size=r.size) + 1j * rng.normal(size=r.size))
    return np.floor(r.real + 0.5) + 1j * np.floor(r.imag + 0.5)


def start_with_restart(count):
    flags = np.zeros(count, bool)
    flags[0] = True
    return flags


# Floating-point reference

def nearest(value, order):
    """Nearest level per axis in floating point, clamped to the outermost levels."""
    a = LEVEL_A[order]
    levels = 2 << order

    def axis(x):
        index = np.clip(np.floor((x + levels * a) / (2 * a)), 0, levels - 1)
        return (2 * index + 1 - levels) * a

    return axis(value.real) + 1j * axis(value.imag)


def float_section(r, order, mode, taps=None, step=None, delay=4):
    """Section in floating point: HARD DD-LMS or SOFT CMA, tap step mu = M 2^(-19-s) in units of 1.0."""
    b = np.zeros(dfe.DFE_TAPS, complex) if taps is None else np.asarray(taps, complex).copy()
    mu = 0.0 if step is None else step[0] * 2.0 ** (-19 - step[1])
    history = np.zeros(dfe.DFE_TAPS, complex)
    pending = []
    z = np.zeros(r.size, complex)
    edge = ((2 << order) - 1) * LEVEL_A[order]
    for n in range(r.size):
        z[n] = r[n] - np.dot(b, history)
        d = nearest(z[n], order)
        if mode == dfe.HARD:
            f, e = d, z[n] - d
        else:
            f = np.clip(z[n].real, -edge, edge) + 1j * np.clip(z[n].imag, -edge, edge)
            e = z[n] * (abs(z[n]) ** 2 - CMA_R2[order]) / 2 ** 22
        pending.append((e, history.copy()))
        if n >= 2 * delay and len(pending) > delay:
            e_old, x_old = pending[-1 - delay]
            b += mu * e_old * np.conj(x_old)
        history = np.concatenate([[f], history[:-1]])
    return z, b


# Output sum

@pytest.mark.parametrize("order", [1, 3, 5])
def test_exact_sum_with_random_taps(order):
    """Every z of HARD mode matches an exact integer sum of random taps and decisions."""
    rng = np.random.default_rng(10 + order)
    count = 400
    taps = rng.integers(-(1 << 17), 1 << 17, dfe.DFE_TAPS) + 1j * rng.integers(-(1 << 17), 1 << 17, dfe.DFE_TAPS)
    r = rng.integers(-12000, 12000, count) + 1j * rng.integers(-12000, 12000, count)
    out = dfe.run_section({"r": r, "cfg": {"mode_dd": 2}, "order": order, "eq_mode": EQ_DD, "taps": taps})
    b_re, b_im = taps.real.astype(np.int64).tolist(), taps.imag.astype(np.int64).tolist()
    a = LEVEL_A[order]
    levels = 2 << order
    f_re, f_im = [0] * dfe.DFE_TAPS, [0] * dfe.DFE_TAPS
    clamped = 0
    for n in range(count):
        s_re = sum(b_re[k] * f_re[k] - b_im[k] * f_im[k] for k in range(dfe.DFE_TAPS))
        s_im = sum(b_re[k] * f_im[k] + b_im[k] * f_re[k] for k in range(dfe.DFE_TAPS))
        raw = (int(r[n].real) - ((s_re + (1 << 14)) >> 15), int(r[n].imag) - ((s_im + (1 << 14)) >> 15))
        z = tuple(min(max(v, -32768), 32767) for v in raw)
        clamped += z != raw
        assert (out["z_re"][n], out["z_im"][n]) == z, f"symbol {n}"
        assert out["sat"][n] == (z != raw)
        d = [(2 * min(max((v + levels * a) // (2 * a), 0), levels - 1) + 1 - levels) * a for v in z]
        assert (out["f_re"][n], out["f_im"][n]) == tuple(d)
        f_re, f_im = [d[0]] + f_re[:-1], [d[1]] + f_im[:-1]
    report(f"order {order}: {count} symbols equal to the exact sum, {clamped} clamped")
    assert clamped > 0


@pytest.mark.parametrize("order", [0, 3, 5])
def test_known_echo_is_cancelled(order):
    """A noiseless two-ray channel with its echo tap given gives back the sent symbols."""
    s = symbols(3000, order, 20 + order)
    gain = 0.55 - 0.3j
    delay = 3
    b = np.zeros(dfe.DFE_TAPS, complex)
    b[delay - 1] = np.round(gain.real * 2 ** 15) + 1j * np.round(gain.imag * 2 ** 15)
    r = two_ray(s, delay, b[delay - 1] / 2 ** 15)
    out = dfe.run_section({"r": r, "cfg": {"mode_dd": 2}, "order": order, "eq_mode": EQ_DD, "taps": b,
                           "restart": np.zeros(r.size, bool)})
    z = out["z_re"] + 1j * out["z_im"]
    z_float, _ = float_section(r, order, dfe.HARD, b / 2 ** 15)
    worst = max(np.max(np.abs(z.real - s.real)), np.max(np.abs(z.imag - s.imag)))
    report(f"order {order}: largest |z - s| per axis {worst}, float reference "
           f"{np.max(np.abs(z_float - s)):.2f}")
    assert worst <= 1
    assert np.max(np.abs(z - z_float)) <= 1.5


def test_off_bypasses_and_clears_history():
    """OFF gives z = r and clears the history, so feedback restarts from the next symbols only."""
    order = 3
    s = symbols(200, order, 31)
    b = np.zeros(dfe.DFE_TAPS, complex)
    b[0] = 1 << 14
    cfgs = [{"mode_dd": 2}] * 200
    cfgs = [{"mode_dd": 0} if 100 <= n < 103 else cfg for n, cfg in enumerate(cfgs)]
    out = dfe.run_section({"r": s, "cfg": cfgs, "order": order, "eq_mode": EQ_DD, "taps": b})
    z = out["z_re"] + 1j * out["z_im"]
    report(f"modes around the OFF stretch: {out['mode'][98:106].tolist()}")
    assert np.array_equal(out["mode"][100:103], [dfe.OFF] * 3)
    assert np.array_equal(z[100:103], s[100:103])
    assert not out["sat"][100:103].any()
    assert z[103] == s[103], "the symbol after OFF sees an empty history"
    echo = np.floor(s[103].real / 2 + 0.5) + 1j * np.floor(s[103].imag / 2 + 0.5)
    assert z[104] == s[104] - echo


# Schedule of modes

def test_schedule_follows_equalizer_mode():
    cfg = dfe.full_cfg({"mode_hold": 1, "mode_cma": 1, "mode_sag": 3, "mode_dd": 2, "mode_track": 0})
    expected = {EQ_HOLD: dfe.SOFT, EQ_WHITEN: dfe.OFF, EQ_CMA: dfe.SOFT, EQ_SAG: dfe.HARD, EQ_DD: dfe.HARD}
    for eq_mode, mode in expected.items():
        assert dfe.scheduled_mode(cfg, eq_mode, False) == mode
        assert dfe.scheduled_mode(cfg, eq_mode, True) == dfe.OFF
    report("every equalizer mode and the tracking flag map to their DFE_CTRL fields")


# Adaptation

@pytest.mark.parametrize("delay, gain", [(1, 0.6 + 0.2j), (4, -0.45 + 0.35j), (10, 0.7j)])
def test_dd_lms_converges_to_the_echo(delay, gain):
    """HARD DD-LMS from zero taps reaches the echo tap, as the floating-point reference does."""
    order = 3
    s = symbols(30000, order, 40 + delay)
    r = two_ray(s, delay, gain, noise=25.0, seed=delay)
    step = (1, 11)
    out = dfe.run_section({"r": r, "cfg": {"mode_dd": 2, "step_hard": step}, "order": order,
                           "eq_mode": EQ_DD, "restart": start_with_restart(r.size)})
    b = (out["taps_re"][-1] + 1j * out["taps_im"][-1]) / 2 ** 15
    _, b_float = float_section(r, order, dfe.HARD, step=step)
    others = np.delete(b, delay - 1)
    report(f"echo {gain} at {delay}: tap {b[delay - 1]:.4f}, float {b_float[delay - 1]:.4f}, "
           f"largest other {np.max(np.abs(others)):.4f}")
    assert abs(b[delay - 1] - gain) < 0.01
    assert abs(b[delay - 1] - b_float[delay - 1]) < 0.01
    assert np.max(np.abs(others)) < 0.01


@pytest.mark.parametrize("decim_m1, leak", [(0, 0), (0, 18), (3, 0)])
def test_float_chain_section_follows_the_bit_true_section(decim_m1, leak):
    """The section of the floating-point chain reaches the taps and output of the bit-true one."""
    order = 3
    delay, gain = 4, -0.45 + 0.35j
    s = symbols(20000, order, 70 + decim_m1)
    r = two_ray(s, delay, gain, noise=25.0, seed=decim_m1)

    # Start both sections at 80 % of the echo, so neither goes through a burst of wrong decisions
    start = np.zeros(dfe.DFE_TAPS, complex)
    start[delay - 1] = np.round(0.8 * gain.real * 2 ** 15) + 1j * np.round(0.8 * gain.imag * 2 ** 15)
    cfg = dfe.full_cfg({"mode_dd": 2, "step_hard": (1, 11)})
    out = dfe.run_section({"r": r, "cfg": cfg, "order": order, "eq_mode": EQ_DD, "decim_m1": decim_m1,
                           "leak_shift": leak, "taps": start})
    b = (out["taps_re"][-1] + 1j * out["taps_im"][-1]) / 2 ** 15

    # Step the float section through the same symbols
    section = floatchain.FloatSection()
    section.taps = start.copy()
    z_float = np.array([section.step(value, cfg, order, leak, decim_m1, EQ_DD, False) for value in r])
    b_float = section.taps / 2 ** 15
    z = out["z_re"] + 1j * out["z_im"]
    rms = np.sqrt(np.mean(np.abs(z[-5000:] - z_float[-5000:]) ** 2))
    report(f"decimation {decim_m1 + 1}, leak {leak}: echo tap {b[delay - 1]:.4f}, float {b_float[delay - 1]:.4f}, "
           f"largest tap difference {np.max(np.abs(b - b_float)):.4f}, output difference {rms:.2f} LSB rms")
    assert abs(b[delay - 1] - gain) < 0.01
    assert np.max(np.abs(b - b_float)) < 0.005
    assert rms < 8


def test_soft_recursion_is_stable_for_a_weaker_echo():
    """SOFT feedback with a post-cursor weaker than the reference keeps z on the sent symbols."""
    order = 3
    s = symbols(5000, order, 50)
    gain = 0.8 + 0.1j
    b = np.zeros(dfe.DFE_TAPS, complex)
    b[1] = np.round(gain.real * 2 ** 15) + 1j * np.round(gain.imag * 2 ** 15)
    r = two_ray(s, 2, b[1] / 2 ** 15)
    out = dfe.run_section({"r": r, "cfg": {"mode_dd": 1}, "order": order, "eq_mode": EQ_DD, "taps": b})
    z = out["z_re"] + 1j * out["z_im"]
    z_float, _ = float_section(r, order, dfe.SOFT, b / 2 ** 15)
    bound = abs(gain) * 8 * np.sqrt(2) / (1 - abs(gain)) + 2
    worst = np.max(np.abs(z - s))
    report(f"SOFT with echo {gain}: largest |z - s| {worst:.1f} (bound {bound:.1f}), float reference "
           f"{np.max(np.abs(z_float - s)):.2e}")
    assert worst < bound
    assert np.max(np.abs(z - z_float)) < bound


def test_soft_cma_converges_to_the_echo():
    """SOFT mode adapts by the CMA gradient of z towards the echo tap from zero taps."""
    order = 1
    s = symbols(40000, order, 60)
    gain = 0.4 - 0.25j
    r = two_ray(s, 2, gain, noise=20.0, seed=6)
    step = (1, 13)
    out = dfe.run_section({"r": r, "cfg": {"mode_cma": 1, "step_soft": step}, "order": order,
                           "eq_mode": EQ_CMA, "restart": start_with_restart(r.size)})
    b = (out["taps_re"][-1] + 1j * out["taps_im"][-1]) / 2 ** 15
    _, b_float = float_section(r, order, dfe.SOFT, step=step)
    report(f"CMA echo {gain}: tap {b[1]:.4f}, float {b_float[1]:.4f}")
    assert abs(b[1] - gain) < 0.05
    assert abs(b[1] - b_float[1]) < 0.02


def test_restart_blanks_and_first_update_uses_the_next_error():
    order = 1
    s = symbols(60, order, 70)
    r = two_ray(s, 1, 0.5)
    restart = np.zeros(s.size, bool)
    restart[20] = True
    out = dfe.run_section({"r": r, "cfg": {"mode_dd": 2, "step_hard": (8, 0)}, "order": order,
                           "eq_mode": EQ_DD, "restart": restart, "taps": np.full(dfe.DFE_TAPS, 1000 + 0j)})
    updated = np.flatnonzero(out["updated"]).tolist()
    report(f"updates after symbols {updated[:3]} ... {updated[14:20]}")
    assert updated[0] == dfe.D_DFE
    assert not out["updated"][21: 21 + dfe.D_DFE].any()
    assert out["updated"][21 + dfe.D_DFE]
    assert not np.any(out["taps_re"][20]) and not np.any(out["taps_im"][20])
    # The first update after the restart uses the error of symbol 21 with its empty history
    assert not np.any(out["taps_re"][25]) and not np.any(out["taps_im"][25])
    assert np.any(out["taps_re"][26] != 0) or np.any(out["taps_im"][26] != 0)


def test_decimation_freeze_hold_and_writes():
    order = 2
    count = 80
    s = symbols(count, order, 80)
    r = two_ray(s, 1, 0.3, noise=30.0, seed=8)
    hold = np.zeros(count, bool)
    hold[40:44] = True
    cfgs = [{"mode_dd": 2, "step_hard": (1, 4), "freeze": 1 if 60 <= n < 64 else 2} for n in range(count)]
    writes = {52: [(3, 1234, -77)]}
    out = dfe.run_section({"r": r, "cfg": cfgs, "order": order, "eq_mode": EQ_DD, "decim_m1": 2,
                           "snap_hold": hold, "writes": writes, "restart": start_with_restart(count)})
    updated = np.flatnonzero(out["updated"])
    report(f"updates after {updated.tolist()}")
    assert updated[0] == 1 + dfe.D_DFE
    candidates = [m for m in range(1 + dfe.D_DFE, count, 3) if not hold[m] and not 60 <= m < 64]
    assert updated.tolist() == candidates
    written = (out["taps_re"][52][3], out["taps_im"][52][3])
    report(f"tap b[4] after symbol 51 {(out['taps_re'][51][3], out['taps_im'][51][3])}, after the write {written}")
    assert written == (1234, -77)
    assert (out["taps_re"][53][3], out["taps_im"][53][3]) != written


# Saturation

def test_tap_and_error_saturation_flags():
    """A full-scale b[16] is pushed further by the first update whose history reaches it."""
    count = 24
    taps = np.zeros(dfe.DFE_TAPS, complex)
    taps[15] = (1 << 17) - 1
    out = dfe.run_section({"r": np.full(count, 10000 + 10000j), "cfg": {"mode_dd": 2, "step_hard": (15, 0)},
                           "order": 0, "eq_mode": EQ_DD, "taps": taps})
    report(f"updates {np.flatnonzero(out['updated']).tolist()}, eps clamped "
           f"{np.flatnonzero(out['sat_err']).tolist()}, taps clamped {np.flatnonzero(out['sat_tap']).tolist()}")
    assert np.flatnonzero(out["updated"]).tolist() == list(range(dfe.D_DFE, count))
    assert out["sat_err"][dfe.D_DFE:].all() and not out["sat_err"][: dfe.D_DFE].any()

    # The error of symbol 16 is the first whose history holds f(n - 16)
    first = 16 + dfe.D_DFE
    assert not out["sat_tap"][:first].any() and out["sat_tap"][first]
    assert out["taps_re"][first - 1][15] == out["taps_re"][first][15] == (1 << 17) - 1


# Guard

def guard_cfg(**fields):
    cfg = {"mode_dd": 2, "mode_track": 2, "fallback": 1, "guard_en": 1, "guard_win": 4, "guard_trip": 2,
           "guard_dwell": 8, "guard_loss": 2}
    cfg.update(fields)
    return cfg


def test_guard_trips_on_clamped_decisions():
    """Windows of 16 HARD symbols with three clamped decisions trip, fall back and build a run."""
    order = 1
    count = 100
    s = symbols(count, order, 90)
    r = s.copy()
    for first in (3, 27):
        r[first: first + 6: 2] = 3000 + 0j
    out = dfe.run_section({"r": r, "cfg": guard_cfg(), "order": order, "eq_mode": EQ_DD, "track": 1, "taps": np.zeros(dfe.DFE_TAPS, complex)})
    trips = np.flatnonzero(out["trip"]).tolist()
    fallback = np.flatnonzero(out["mode"] == dfe.SOFT).tolist()
    report(f"trips after {trips}, SOFT symbols {fallback}, loss after {np.flatnonzero(out['loss']).tolist()}")
    assert trips == [15, 39]
    assert fallback == list(range(16, 24)) + list(range(40, 48))
    assert out["trips"][15] == 1 and out["trips"][39] == 2 and out["trips"][63] == 0
    assert np.flatnonzero(out["loss"]).tolist() == list(range(39, 63))


def test_guard_sees_an_error_propagation_burst():
    """Wrong decisions injected into a strong echo cancelled by HARD feedback trip the guard."""
    order = 3
    count = 4000
    s = symbols(count, order, 91)
    gain = 0.85 - 0.3j
    b = np.zeros(dfe.DFE_TAPS, complex)
    b[0] = np.round(gain.real * 2 ** 15) + 1j * np.round(gain.imag * 2 ** 15)
    r = two_ray(s, 1, b[0] / 2 ** 15, noise=15.0, seed=9)
    burst = 2000
    r[burst: burst + 8] += 12 * LEVEL_A[order] * (1 + 1j)
    cfg = guard_cfg(guard_win=6, guard_trip=3, guard_dwell=64, guard_loss=0)
    out = dfe.run_section({"r": r, "cfg": cfg, "order": order, "eq_mode": EQ_DD, "taps": b})
    z = out["z_re"] + 1j * out["z_im"]
    wrong = np.flatnonzero(np.abs(nearest(z, order) - s) > 0)
    trips = np.flatnonzero(out["trip"]).tolist()
    report(f"{wrong.size} wrong decisions from symbol {wrong.min() if wrong.size else None}, trips after {trips}")
    assert not np.any(out["trip"][:burst])
    assert any(burst <= t < burst + 128 for t in trips)


def test_guard_disabled_and_restart_clear():
    order = 1
    count = 64
    r = np.full(count, 3000 + 0j)
    restart = np.zeros(count, bool)
    restart[20] = True
    off = dfe.run_section({"r": r, "cfg": guard_cfg(guard_en=0), "order": order, "eq_mode": EQ_DD, "track": 1,
                           "taps": np.zeros(dfe.DFE_TAPS, complex)})
    on = dfe.run_section({"r": r, "cfg": guard_cfg(), "order": order, "eq_mode": EQ_DD, "track": 1,
                          "taps": np.zeros(dfe.DFE_TAPS, complex), "restart": restart})
    report(f"disabled: {off['trip'].sum()} trips; enabled with a restart after 20: trips after "
           f"{np.flatnonzero(on['trip']).tolist()}")
    assert not off["trip"].any() and not off["fallback"].any() and not off["loss"].any()
    assert np.flatnonzero(on["trip"]).tolist() == [15, 36, 60]
    assert on["trips"][20] == 0 and on["trips"][36] == 1


# Closed-loop chain

def chain_input(nsym, seed):
    rng = np.random.default_rng(seed)
    count = nsym * 8 - 200
    re, im = [], []
    for _ in range(2):
        _, sent = signal.random_qam(nsym, 2, rng)
        wave = signal.qam_waveform(sent, 60e6, count, delay=0.625, freq=2e-5)
        part_re, part_im = signal.quantize(wave)
        re.append(part_re)
        im.append(part_im)
    return np.array(re), np.array(im), np.ones((2, count), bool)


def chain_cfg():
    taps = np.zeros((4, 64), complex)
    taps[0, 32] = taps[3, 32] = 1 << 15
    cfg = {"timing": {"inc": signal.timing_increment(60e6), "loop_en": 0, "kp": (1, 0), "ki": (1, 8)},
           "slicer": {"order": 2, "llr_scale": [4096] * 6},
           "carrier": {"loop_en": 1, "kp": (1, 2), "ki": (3, 12), "freq_init": 0},
           "adapt": {"mode": EQ_DD, "center": 32, "step_dd": (1, 14)}}
    return cfg, taps


def test_chain_with_the_section_off_passes_r():
    re, im, valid = chain_input(1200, 95)
    cfg, taps = chain_cfg()
    result = chain.run(re, im, valid, cfg, taps)
    loop = result["carrier"]
    records = result["adapt"]["dfe"]
    report(f"{loop['z_re'].shape[1]} symbols per polarization, modes {sorted(set(records['mode'].ravel().tolist()))}")
    assert np.array_equal(loop["z_re"], loop["r_re"]) and np.array_equal(loop["z_im"], loop["r_im"])
    assert not records["mode"].any() and not records["updated"].any()


def test_chain_section_follows_its_slot_controls():
    """The chain's sections give what run_section gives for the r, controls and commits they saw."""
    re, im, valid = chain_input(1600, 96)
    cfg, taps = chain_cfg()
    cfg["dfe"] = {"mode_dd": 2, "step_hard": (1, 12), "guard_en": 1, "guard_win": 5, "guard_trip": 1,
                  "guard_dwell": 20, "fallback": 1}
    later = {"dfe": {"mode_dd": 1, "step_soft": (1, 15), "freeze": 2}, "adapt": {"mode": EQ_DD, "center": 32,
                                                                                 "leak_shift": 12, "decim_m1": 1}}
    actions = [("restart", 300), ("commit", 900, later), ("dfe_taps", 1200, np.full((2, 16), 300 - 200j))]
    result = chain.run(re, im, valid, cfg, taps, actions)
    loop = result["carrier"]
    records = result["adapt"]["dfe"]
    count = loop["z_re"].shape[1]
    committed = [chain._cfg_for_symbol(chain.committed_sets(cfg, {900: later}), n) for n in range(count)]
    for pol in range(2):
        stimulus = {
            "r": (loop["r_re"][pol], loop["r_im"][pol]),
            "cfg": [chain.dfe_cfg(full["dfe"]) for full in committed],
            "order": loop["order"],
            "leak_shift": [int(full["adapt"].get("leak_shift", 0)) for full in committed],
            "decim_m1": [int(full["adapt"].get("decim_m1", 0)) for full in committed],
            "eq_mode": EQ_DD,
            "restart": np.arange(count) == 299,
            "writes": {1200: [(k, 300, -200) for k in range(16)]},
            "pol": pol,
        }
        alone = dfe.run_section(stimulus)
        report(f"pol {pol}: {records['updated'][pol].sum()} updates, {records['trip'][pol].sum()} trips, "
               f"modes {sorted(set(records['mode'][pol].tolist()))}")
        assert np.array_equal(alone["z_re"], loop["z_re"][pol]) and np.array_equal(alone["z_im"], loop["z_im"][pol])
        for name in ("mode", "updated", "trip", "fallback", "sat_tap"):
            assert np.array_equal(alone[name], records[name][pol]), name
        final = result["adapt"]["dfe_final"][pol]
        assert np.array_equal(alone["taps_re"][-1], final.real) and np.array_equal(alone["taps_im"][-1], final.imag)
        assert records["updated"][pol].any()

        # The slicer and the carrier decide z
        _, d_re, _ = slicer.decide_axis(loop["z_re"][pol], loop["order"])
        assert np.array_equal(d_re, loop["d_re"][pol])



def test_cma_input_is_the_section_output_turned_back():
    """With cma_source the engine gets z turned back by the carrier phase, within one LSB of the exact rotation."""
    rng = np.random.default_rng(97)
    worst = 0.0
    for _ in range(400):
        y = (rng.integers(-20000, 20000, 2), rng.integers(-20000, 20000, 2))
        step = {"phi": rng.integers(0, 1 << 24, 2).tolist(), "z_re": rng.integers(-20000, 20000, 2).tolist(),
                "z_im": rng.integers(-20000, 20000, 2).tolist()}
        modes = rng.integers(0, 3, 2)
        got_re, got_im = chain.section_cma_input(y, step, [{"mode": int(mode)} for mode in modes])
        for pol in range(2):
            if modes[pol] == dfe.OFF:
                assert got_re[pol] == y[0][pol] and got_im[pol] == y[1][pol]
                continue
            angle = 2 * np.pi * (((step["phi"][pol] >> 12) & 0xFFF) + 0.5) / 4096
            exact = (step["z_re"][pol] + 1j * step["z_im"][pol]) * np.exp(-1j * angle) * 65535 / 65536
            worst = max(worst, abs(got_re[pol] - exact.real), abs(got_im[pol] - exact.imag))
    report(f"largest difference from the exact rotation {worst:.3f} LSB")
    assert worst <= 1.0


def test_cma_source_acts_only_where_the_section_runs():
    """cma_source changes nothing with the section OFF, and changes the CMA updates with the section SOFT."""
    re, im, valid = chain_input(1200, 98)
    cfg, taps = chain_cfg()
    cfg["adapt"].update(mode=EQ_CMA, step_cma=(1, 12))
    finals = {}
    for soft in (0, 1):
        for source in (0, 1):
            run_cfg = {unit: dict(fields) for unit, fields in cfg.items()}
            run_cfg["adapt"]["cma_source"] = source
            run_cfg["dfe"] = {"mode_cma": soft, "step_soft": (1, 13)}
            result = chain.run(re, im, valid, run_cfg, taps)
            finals[(soft, source)] = (result["adapt"]["final"], result["tdata"])
    off_same = np.array_equal(finals[(0, 0)][0], finals[(0, 1)][0]) and finals[(0, 0)][1] == finals[(0, 1)][1]
    soft_moved = np.abs(finals[(1, 0)][0] - finals[(1, 1)][0]).max()
    report(f"section OFF: same taps and beats {off_same}; section SOFT: largest tap difference {soft_moved:.0f}")
    assert off_same
    assert soft_moved > 0


# Sequencer input

def test_sequencer_drops_lock_on_the_guard_request():
    """The request of symbol q unlocks its polarization at the step of q + ACQ_DELAY, both send LOCKED to SETTLE."""
    rng = np.random.default_rng(97)
    count = 16000
    levels = qam.num_levels(1)
    index = rng.integers(0, levels, (2, 2, count))
    y = ((2 * index[0] - levels + 1) + 1j * (2 * index[1] - levels + 1)) * LEVEL_A[1]
    taps = np.zeros((4, 64), complex)
    taps[0, 32] = taps[3, 32] = 1 << 15
    cfg = {"acq": {"seq_en": 1, "metric_win": 10, "t_settle": 100, "t_whiten": 200, "t_cma": 5000,
                   "t_sag": 5000, "t_dd": 5000}, "slicer": {"order": 1}}
    free = acq.run(y, y, np.zeros_like(y), taps, cfg)
    locked = int(np.flatnonzero(free["state"] == acq.LOCKED)[0])
    first, second = locked + 500, locked + 3000
    loss = np.zeros((2, count), bool)
    loss[1, first] = True
    loss[:, second] = True
    result = acq.run(y, y, np.zeros_like(y), taps, cfg, guard_loss=loss)
    lock = result["lock"]
    report(f"LOCKED from slot {locked}, V request after {first}, both after {second}")
    assert np.array_equal(result["state"][: first + acq.ACQ_DELAY + 1], free["state"][: first + acq.ACQ_DELAY + 1])
    assert lock[first + acq.ACQ_DELAY].all()
    assert lock[first + acq.ACQ_DELAY + 1].tolist() == [True, False]
    assert not lock[first + acq.ACQ_DELAY + 1: first + acq.ACQ_DELAY + 1025, 1].any()
    assert result["state"][first + acq.ACQ_DELAY + 1] == acq.LOCKED
    assert result["state"][second + acq.ACQ_DELAY] == acq.LOCKED
    assert result["state"][second + acq.ACQ_DELAY + 1] == acq.SETTLE


# Update arithmetic

def reference_run(r, taps, order, mode, step, leak):
    """Every symbol in one mode from a reset, written from the formulas of the specification."""
    a = LEVEL_A[order]
    levels = 2 << order
    acc = [[int(t.real) << 12, int(t.imag) << 12] for t in taps]
    history = [(0, 0)] * 16
    queue = []
    out = []
    mant, shift = step
    for n, value in enumerate(r):
        b = [(re >> 12, im >> 12) for re, im in acc]
        s_re = sum(br * fr - bi * fi for (br, bi), (fr, fi) in zip(b, history))
        s_im = sum(br * fi + bi * fr for (br, bi), (fr, fi) in zip(b, history))
        z = [min(max(int(value.real) - ((s_re + (1 << 14)) >> 15), -32768), 32767),
             min(max(int(value.imag) - ((s_im + (1 << 14)) >> 15), -32768), 32767)]
        d = [(2 * min(max((v + levels * a) // (2 * a), 0), levels - 1) + 1 - levels) * a for v in z]
        if mode == dfe.HARD:
            f, e = d, [z[0] - d[0], z[1] - d[1]]
        else:
            edge = (levels - 1) * a
            f = [((min(max(v, -edge), edge) + 8) >> 4) * 16 for v in z]
            p = z[0] ** 2 + z[1] ** 2 - CMA_R2[order]
            q = (p + 512) >> 10
            e = [(v * q + 2048) >> 12 for v in z]
        eps = [min(max((v * mant * 65536 + ((1 << (shift - 1)) if shift else 0)) >> shift, -(1 << 17)),
                   (1 << 17) - 1) for v in e]
        queue.append((eps, list(history)))
        if n >= 4:
            (e_re, e_im), x = queue[n - 4]
            for k in range(16):
                x_re, x_im = x[k]
                grad = ((e_re * x_re + e_im * x_im + 128) >> 8, (e_im * x_re - e_re * x_im + 128) >> 8)
                for part in range(2):
                    old = acc[k][part]
                    acc[k][part] = min(max(old - ((old >> leak) if leak else 0) + grad[part], -(1 << 29)),
                                       (1 << 29) - 1)
        history = [tuple(f)] + history[:-1]
        out.append((z[0], z[1], [(re >> 12, im >> 12) for re, im in acc]))
    return out


@pytest.mark.parametrize("mode, order, step, leak", [(dfe.HARD, 3, (5, 9), 0), (dfe.HARD, 5, (15, 3), 7),
                                                     (dfe.HARD, 0, (15, 0), 0), (dfe.SOFT, 1, (3, 12), 0),
                                                     (dfe.SOFT, 4, (9, 10), 11)])
def test_update_matches_the_formulas(mode, order, step, leak):
    rng = np.random.default_rng(100 + order)
    count = 300
    taps = rng.integers(-40000, 40000, 16) + 1j * rng.integers(-40000, 40000, 16)
    if step == (15, 0):
        # Start next to full scale so that updates clamp
        taps = rng.choice([-1, 1], 16) * 130900 + 1j * rng.choice([-1, 1], 16) * 130900
    r = rng.integers(-6000, 6000, count) + 1j * rng.integers(-6000, 6000, count)
    cfg = {"mode_dd": mode, "step_hard": step, "step_soft": step}
    out = dfe.run_section({"r": r, "cfg": cfg, "order": order, "eq_mode": EQ_DD, "leak_shift": leak, "taps": taps})
    want = reference_run(r, taps, order, mode, step, leak)
    for n, (z_re, z_im, b) in enumerate(want):
        assert (out["z_re"][n], out["z_im"][n]) == (z_re, z_im), f"z of symbol {n}"
        assert list(zip(out["taps_re"][n].tolist(), out["taps_im"][n].tolist())) == b, f"taps after symbol {n}"
    report(f"mode {mode} order {order}: {count} symbols and "
           f"{out['updated'].sum()} updates equal to the formulas, {out['sat_tap'].sum()} with a clamped tap")
    assert out["sat_tap"].any() == (step == (15, 0))


# Registers

def test_feedback_register_fields():
    from hd_model import registers  # noqa: PLC0415

    cfg = registers.reset_cfg()["dfe"]
    assert cfg == {"mode_hold": 0, "mode_cma": 0, "mode_sag": 0, "mode_dd": 0, "mode_track": 0, "fallback": 0,
                   "freeze": 0, "step_soft": (1, 14), "step_hard": (1, 16), "step_track": (1, 18), "guard_en": 0,
                   "guard_win": 8, "guard_loss": 0, "guard_trip": 16, "guard_dwell": 4096}
    changed = registers.cfg_from_registers({0x340: 0x2E4B, 0x348: 0x1A7, 0x350: 0xBEEF0591, 0x354: 0xFFABCDEF})
    fields = changed["dfe"]
    report(f"DFE_CTRL 0x2E4B, DFE_GUARD 0xBEEF0591: {fields}")
    assert (fields["mode_hold"], fields["mode_cma"], fields["mode_sag"], fields["mode_dd"]) == (3, 2, 0, 1)
    assert (fields["mode_track"], fields["fallback"], fields["freeze"]) == (2, 3, 2)
    assert fields["step_hard"] == (7, 26) and fields["step_soft"] == (1, 14)
    assert (fields["guard_en"], fields["guard_win"], fields["guard_loss"], fields["guard_trip"]) == (1, 9, 5, 0xBEEF)
    assert fields["guard_dwell"] == 0xABCDEF
    assert registers.cfg_from_registers({0x340: 0x3000}, "small")["dfe"]["freeze"] == 1
