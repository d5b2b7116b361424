"""Front end unit test against the bit-true model"""

import importlib
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
import simrun  # noqa: E402

sys.path.insert(0, str(simrun.ROOT / "dv" / "model"))

NAME = "front_tb"
LAT = 11
IN_MIN, IN_MAX = -8192, 8191
TARGET = 1 << 22
SOURCES = ["rtl/hd_pkg.sv", "dv/tb/hd_tb_pkg.sv", "rtl/hd_clock_gate.sv", "rtl/hd_front_mul.sv",
           "rtl/hd_front_agc.sv", "rtl/hd_front.sv", "dv/tb/hd_front_tb.sv"]

DEFAULT_CFG = {
    "dc_en": 1,
    "dc_shift": 2,
    "iq_en": 1,
    "iq_ovr": 0,
    "iq_step": 6,
    "iq_gain_ovr": 0,
    "iq_phase_ovr": 0,
    "agc_en": 1,
    "agc_freeze": 0,
    "agc_win": 4,
    "agc_step": 4,
    "agc_target": TARGET,
}

CFG_FIELDS = ["dc_en", "dc_shift", "iq_en", "iq_ovr", "iq_step", "iq_gain_ovr", "iq_phase_ovr",
              "agc_en", "agc_freeze", "agc_win", "agc_step", "agc_target"]

COLUMNS = ["cycle", "valid", "re", "im", "sat_dc", "sat_iq", "sat_agc", "in_gap",
           "agc_gain", "iq_gain", "iq_phase", "power", "en"]
HELD = ["re", "im", "agc_gain", "iq_gain", "iq_phase", "power"]
COMPARED = ["re", "im", "sat_dc", "sat_iq", "sat_agc", "in_gap", "agc_gain", "iq_gain",
            "iq_phase", "power"]


# ---------------------------------------------------------------------------
# Stimulus

def qam16(rng, n, rms):
    """Random 16-QAM samples with the given complex RMS."""
    levels = np.array([-3, -1, 1, 3])
    sym = rng.choice(levels, n) + 1j * rng.choice(levels, n)
    return sym * rms / np.sqrt(10.0)


def tone(n, freq, amp):
    return amp * np.exp(2j * np.pi * freq * np.arange(n))


def impair(sig, gain=1.0, phase_deg=0.0, dc=0j):
    """Receiver IQ imbalance on the Q branch and a DC offset, quantized and clipped to 14 bits."""
    phi = np.deg2rad(phase_deg)
    re = sig.real
    im = gain * (sig.imag * np.cos(phi) + sig.real * np.sin(phi))
    re = np.clip(np.round(re + dc.real), IN_MIN, IN_MAX).astype(np.int64)
    im = np.clip(np.round(im + dc.imag), IN_MIN, IN_MAX).astype(np.int64)
    return re, im


# ---------------------------------------------------------------------------
# Simulation

@pytest.fixture(scope="module")
def binary():
    print("[front] building testbench", flush=True)
    defines, _ = simrun.file_list("large")
    return simrun.build(NAME, "hd_front_tb", SOURCES, defines=defines)


def simulate(binary, case, valid, re, im, cfg, extra=(), seed=1, enable=None, changes=()):
    """Run the testbench on one stimulus and return the dump as a dict of arrays.

    enable: the unit enable per stimulus line, high throughout when None.
    changes: (cycle, cfg) pairs, each presented at i_cfg from that cycle on.
    """
    out_dir = simrun.BUILD / NAME / "cases"
    out_dir.mkdir(parents=True, exist_ok=True)
    stim = out_dir / f"{case}.stim"
    dump = out_dir / f"{case}.dump"
    columns = [valid, re, im] if enable is None else [valid, re, im, enable]
    np.savetxt(stim, np.column_stack(columns), fmt="%d")
    args = [f"+stim={stim}", f"+dump={dump}", f"+nsamp={len(re)}"]
    if enable is not None:
        args.append("+with_en=1")
    args += [f"+{key}={int(value)}" for key, value in cfg.items()]
    if changes:
        table = out_dir / f"{case}.changes"
        rows = [[cycle] + [int(new[key]) for key in CFG_FIELDS] for cycle, new in changes]
        np.savetxt(table, np.array(rows, np.int64), fmt="%d")
        args.append(f"+changes={table}")
    args += list(extra)
    print(f"[front] {case}: simulating {len(re)} samples (seed {seed})", flush=True)
    simrun.run(binary, args, seed=seed)
    data = np.loadtxt(dump, dtype=np.int64, ndmin=2)
    return {name: data[:, k] for k, name in enumerate(COLUMNS)}


def check_valid_timing(dump, nsamp):
    """o_valid low through the fill, then high every cycle, and no flag without it."""
    valid = dump["valid"]
    assert np.all(valid[:LAT] == 0), "o_valid high during the pipeline fill"
    assert np.all(valid[LAT:] == 1), "o_valid dropped after the fill"
    assert np.count_nonzero(valid) == nsamp
    for flag in ("sat_dc", "sat_iq", "sat_agc", "in_gap"):
        assert np.all(dump[flag][valid == 0] == 0), f"{flag} high while o_valid is low"


def outputs(dump):
    sel = dump["valid"] == 1
    return {name: dump[name][sel] for name in COMPARED}


# ---------------------------------------------------------------------------
# Model

def load_model():
    try:
        return importlib.import_module("hd_model.front")
    except ModuleNotFoundError as err:
        pytest.fail(f"bit-true model hd_model.front is not available ({err})")


def model_outputs(valid, re, im, cfg):
    """Run the bit-true model and return its per-sample outputs under the dump's names."""
    front = load_model()
    res = front.run(np.asarray(re), np.asarray(im), np.asarray(valid),
                    list(cfg) if isinstance(cfg, list) else dict(cfg))
    names = {"re": ("re", "y_re"), "im": ("im", "y_im"), "sat_dc": ("sat_dc",),
             "sat_iq": ("sat_iq",), "sat_agc": ("sat_agc",), "in_gap": ("in_gap", "gap"),
             "agc_gain": ("agc_gain",), "iq_gain": ("iq_gain",), "iq_phase": ("iq_phase",),
             "power": ("power",)}
    out = {}
    for name, keys in names.items():
        for key in keys:
            if key in res:
                out[name] = np.asarray(res[key], np.int64)
                break
        else:
            pytest.fail(f"model result has no field for {name}")
    return out


def compare_with_model(case, dump, valid, re, im, cfg):
    print(f"[front] {case}: comparing with the bit-true model", flush=True)
    seen = outputs(dump)
    expected = model_outputs(valid, re, im, cfg)
    errors = []
    for name in COMPARED:
        exp = expected[name][: len(seen[name])]
        assert len(exp) == len(seen[name]), f"model gave {len(exp)} samples for {name}"
        bad = np.flatnonzero(exp != seen[name])
        if bad.size:
            k = bad[0]
            errors.append(f"{name}: {bad.size} mismatches, first at sample {k} "
                          f"(model {exp[k]}, RTL {seen[name][k]})")
    assert not errors, f"{case}: " + "; ".join(errors)
    print(f"[front] {case}: {len(seen['re'])} samples match", flush=True)


def db(x):
    return 10.0 * np.log10(x)


# ---------------------------------------------------------------------------
# Tests

def test_bypass_fullscale(binary):
    """Every stage off: the output is the input, rails and gaps included."""
    rng = np.random.default_rng(11)
    n = 4000
    re = rng.integers(IN_MIN, IN_MAX + 1, n)
    im = rng.integers(IN_MIN, IN_MAX + 1, n)
    re[::7] = IN_MIN
    im[::7] = IN_MIN
    re[3::11] = IN_MAX
    im[5::13] = IN_MAX
    valid = (rng.random(n) > 0.1).astype(np.int64)
    cfg = dict(DEFAULT_CFG, dc_en=0, iq_en=0, agc_en=0)
    dump = simulate(binary, "bypass", valid, re, im, cfg)
    check_valid_timing(dump, n)
    out = outputs(dump)
    assert np.array_equal(out["re"], np.where(valid == 1, re, 0))
    assert np.array_equal(out["im"], np.where(valid == 1, im, 0))
    assert np.array_equal(out["in_gap"], 1 - valid)
    for flag in ("sat_dc", "sat_iq"):
        assert not out[flag].any(), f"{flag} set in bypass"
    # Only the power report can saturate here, and it reads full scale when it does
    assert np.array_equal(out["sat_agc"], (out["power"] == (1 << 26) - 1).astype(np.int64))
    assert not out["agc_gain"].any() and not out["iq_gain"].any() and not out["iq_phase"].any()
    compare_with_model("bypass", dump, valid, re, im, cfg)


def test_fullscale_clipping(binary):
    """Clipped full-scale input after a quiet start drives every clamp of the chain."""
    rng = np.random.default_rng(12)
    quiet = tone(3000, 0.013, 60.0)
    loud = tone(5000, 0.007, 14000.0) + qam16(rng, 5000, 2000.0)
    re, im = impair(np.concatenate([quiet, loud]), gain=1.05, phase_deg=3.0, dc=400 - 300j)
    re[6000:6200:2], im[6000:6200:2] = IN_MIN, IN_MIN
    re[6001:6200:2], im[6001:6200:2] = IN_MAX, IN_MAX
    valid = np.ones(len(re), np.int64)
    cfg = dict(DEFAULT_CFG, dc_shift=0)
    dump = simulate(binary, "fullscale", valid, re, im, cfg)
    check_valid_timing(dump, len(re))
    out = outputs(dump)
    assert out["re"].min() >= -32768 and out["re"].max() <= 32767
    assert out["sat_dc"].any(), "rail-to-rail steps with a fast DC loop must clamp d"
    assert out["sat_agc"].any(), "full scale after a quiet start must clamp the AGC output"
    compare_with_model("fullscale", dump, valid, re, im, cfg)


def test_dc_removal_with_gaps(binary):
    """DC offset on both axes with TVALID gaps: the output mean goes to zero."""
    rng = np.random.default_rng(13)
    n = 20000
    re, im = impair(qam16(rng, n, 2048.0), dc=600 - 450j)
    valid = (rng.random(n) > 0.05).astype(np.int64)
    valid[9000:9100] = 0
    cfg = dict(DEFAULT_CFG)
    dump = simulate(binary, "dc_gaps", valid, re, im, cfg)
    check_valid_timing(dump, n)
    out = outputs(dump)
    assert np.array_equal(out["in_gap"], 1 - valid), "o_in_gap does not follow TVALID"
    tail = slice(12000, n)
    y = out["re"][tail] + 1j * out["im"][tail]
    rms = np.sqrt(np.mean(np.abs(y) ** 2))
    mean = np.mean(y)
    print(f"[front] dc_gaps: residual DC {abs(mean) / rms * 100:.2f} % of RMS", flush=True)
    assert abs(mean) < 0.03 * rms, "DC not removed to within 3 % of the RMS"
    compare_with_model("dc_gaps", dump, valid, re, im, cfg)


def test_iq_imbalance_qam(binary):
    """Gain 1.1 and 5 degree phase imbalance: equal axis power and no correlation after settling."""
    rng = np.random.default_rng(14)
    n = 40000
    re, im = impair(qam16(rng, n, 2048.0), gain=1.1, phase_deg=5.0, dc=150 + 80j)
    valid = np.ones(n, np.int64)
    cfg = dict(DEFAULT_CFG, iq_step=7)
    dump = simulate(binary, "iq_qam", valid, re, im, cfg)
    check_valid_timing(dump, n)
    out = outputs(dump)
    tail = slice(25000, n)
    yi = out["re"][tail].astype(float)
    yq = out["im"][tail].astype(float)
    ratio = db(np.mean(yi ** 2) / np.mean(yq ** 2))
    corr = np.mean(yi * yq) / np.sqrt(np.mean(yi ** 2) * np.mean(yq ** 2))
    print(f"[front] iq_qam: axis power ratio {ratio:.3f} dB, correlation {corr:.4f}", flush=True)
    assert abs(ratio) < 0.25, "gain imbalance not removed to 0.25 dB"
    assert abs(corr) < 0.02, "phase imbalance not removed to a correlation of 0.02"

    # Coefficients that balance the stimulus itself: Q' = G Q + P I
    xi = re[tail] - re[tail].mean()
    xq = im[tail] - im[tail].mean()
    c = np.mean(xi * xq) / np.mean(xi * xi)
    r = np.mean(xq * xq) / np.mean(xi * xi)
    gain_ideal = 1.0 / np.sqrt(r - c * c) - 1.0
    phase_ideal = -(1.0 + gain_ideal) * c
    gain_est = np.mean(out["iq_gain"][tail]) / 2.0 ** 15
    phase_est = np.mean(out["iq_phase"][tail]) / 2.0 ** 15
    print(f"[front] iq_qam: estimates gain {gain_est:.4f} phase {phase_est:.4f}, "
          f"ideal {gain_ideal:.4f} {phase_ideal:.4f}", flush=True)
    assert abs(gain_est - gain_ideal) < 0.01
    assert abs(phase_est - phase_ideal) < 0.01
    compare_with_model("iq_qam", dump, valid, re, im, cfg)


def test_cw_tone_image(binary):
    """CW tone with imbalance: the image is suppressed by at least 40 dB after settling."""
    n = 40000
    freq = 0.0123
    re, im = impair(tone(n, freq, 2048.0), gain=0.92, phase_deg=-4.0, dc=-250 + 120j)
    valid = np.ones(n, np.int64)
    cfg = dict(DEFAULT_CFG, iq_step=7)
    dump = simulate(binary, "cw_tone", valid, re, im, cfg)
    check_valid_timing(dump, n)
    out = outputs(dump)
    k = np.arange(n)
    y = out["re"] + 1j * out["im"]

    def image_db(seg):
        want = abs(np.mean(y[seg] * np.exp(-2j * np.pi * freq * k[seg])))
        image = abs(np.mean(y[seg] * np.exp(2j * np.pi * freq * k[seg])))
        return db((image / want) ** 2)

    before = image_db(slice(0, 2000))
    after = image_db(slice(30000, n))
    print(f"[front] cw_tone: image {before:.1f} dB at the start, {after:.1f} dB settled", flush=True)
    assert after < -40.0, "image rejection below 40 dB"
    compare_with_model("cw_tone", dump, valid, re, im, cfg)


def test_agc_steps(binary):
    """Input level steps of +12 dB and -12 dB: the output power returns to the target."""
    rng = np.random.default_rng(15)
    seg = 8000
    levels = [600.0, 2400.0, 600.0]
    sig = np.concatenate([qam16(rng, seg, lvl) for lvl in levels])
    re, im = impair(sig)
    valid = np.ones(len(re), np.int64)
    cfg = dict(DEFAULT_CFG)
    dump = simulate(binary, "agc_steps", valid, re, im, cfg)
    check_valid_timing(dump, len(re))
    out = outputs(dump)
    y = out["re"].astype(float) + 1j * out["im"].astype(float)
    codes = []
    for s in range(len(levels)):
        tail = slice(s * seg + 5000, (s + 1) * seg)
        err = db(np.mean(np.abs(y[tail]) ** 2) / TARGET)
        codes.append(int(np.median(out["agc_gain"][tail])))
        print(f"[front] agc_steps: segment {s} power {err:+.3f} dB from target, gain code {codes[-1]}",
              flush=True)
        assert abs(err) < 0.5, f"segment {s}: output power {err:+.2f} dB from the target"
    # 12 dB is 2.0 in log2 amplitude, 4096 codes; the linear mantissa adds up to about 9 %
    assert abs((codes[0] - codes[1]) - 4096) < 400
    assert abs((codes[2] - codes[1]) - 4096) < 400
    power_tail = out["power"][2 * seg - 2000: 2 * seg]
    assert abs(db(np.mean(power_tail) / TARGET)) < 1.0, "o_power does not report the output power"
    compare_with_model("agc_steps", dump, valid, re, im, cfg)


def test_agc_tracking_step(binary):
    """The AGC takes FRONT_TRACK's AGC step while i_track is high and its own step again after it falls."""
    rng = np.random.default_rng(17)
    seg = 8000
    levels = [600.0, 2400.0, 600.0, 2400.0]
    sig = np.concatenate([qam16(rng, seg, lvl) for lvl in levels])
    re, im = impair(sig)
    valid = np.ones(len(re), np.int64)
    track_on, track_off = 12000, 20000

    # Give FRONT_TRACK the other three fields of FRONT_CTRL, so only the AGC step changes
    cfg = dict(DEFAULT_CFG, agc_step_track=10, agc_win_track=DEFAULT_CFG["agc_win"],
               iq_step_track=DEFAULT_CFG["iq_step"], dc_shift_track=DEFAULT_CFG["dc_shift"])
    extra = [f"+track_on={track_on}", f"+track_off={track_off}"]
    dump = simulate(binary, "agc_tracking_step", valid, re, im, cfg, extra=extra)
    check_valid_timing(dump, len(re))
    out = outputs(dump)

    # Compare the gain moves in the first 1,000 samples after a level step, with and without tracking
    gain = out["agc_gain"].astype(float)
    moves = [abs(gain[start + 1000] - gain[start]) for start in (seg, 2 * seg, 3 * seg)]
    print(f"[front] agc_tracking_step: gain moves {moves[0]:.0f} before, {moves[1]:.0f} while and "
          f"{moves[2]:.0f} after tracking", flush=True)
    assert moves[1] < moves[0] / 16 and moves[1] < moves[2] / 16, "tracking step not slower by 2^6"

    # The registered copy of i_track selects the step one cycle after it is presented
    front = load_model()
    schedule = front.tracked(cfg, [(track_on + 1, True), (track_off + 1, False)])
    compare_with_model("agc_tracking_step", dump, valid, re, im, schedule)


def test_tracking_settings(binary):
    """While i_track is high all four FRONT_TRACK settings replace those of FRONT_CTRL, switched like a
    commit of the four fields in the cycle of the registered flag."""
    rng = np.random.default_rng(18)
    seg = 6000
    sig = np.concatenate([qam16(rng, seg, lvl) for lvl in (600.0, 2400.0, 1200.0, 2400.0)])
    re, im = impair(sig, gain=1.05, phase_deg=3.0, dc=150 - 90j)
    valid = np.ones(len(re), np.int64)
    track_on, track_off = 9000, 17000
    cfg = dict(DEFAULT_CFG)
    settings = {"agc_step": 9, "agc_win": 6, "iq_step": 9, "dc_shift": 5}
    cfg.update({f"{name}_track": value for name, value in settings.items()})
    extra = [f"+track_on={track_on}", f"+track_off={track_off}"]
    dump = simulate(binary, "tracking_settings", valid, re, im, cfg, extra=extra)
    check_valid_timing(dump, len(re))

    # Expect the committed fields swapped from the cycle after i_track changes until it falls again
    plain = {name: value for name, value in cfg.items() if not name.endswith("_track")}
    schedule = [(0, plain), (track_on + 1, dict(plain, **settings)), (track_off + 1, plain)]
    compare_with_model("tracking_settings", dump, valid, re, im, schedule)


def test_agc_power_unbiased(binary):
    """A noise-like input whose detector output spreads widely still settles at the target power."""
    rng = np.random.default_rng(19)
    count = 40000
    sig = 1500.0 / np.sqrt(2) * (rng.normal(size=count) + 1j * rng.normal(size=count))
    re, im = impair(sig)
    valid = np.ones(count, np.int64)
    cfg = dict(DEFAULT_CFG, dc_en=0, iq_en=0)
    dump = simulate(binary, "agc_unbiased", valid, re, im, cfg)
    check_valid_timing(dump, count)
    out = outputs(dump)

    # Compare the settled output power with the target
    y = out["re"].astype(float) + 1j * out["im"].astype(float)
    settled = slice(count // 2, count)
    bias = db(np.mean(np.abs(y[settled]) ** 2) / TARGET)
    power = out["power"][settled].astype(float)
    spread = np.std(power) / np.mean(power)
    print(f"[front] agc_unbiased: output power {bias:+.3f} dB from target, detector spread {spread:.3f}",
          flush=True)
    assert spread > 0.1, "the detector output must spread for this check to mean anything"
    assert abs(bias) < 0.05, f"output power {bias:+.3f} dB from the target"
    compare_with_model("agc_unbiased", dump, valid, re, im, cfg)


def test_agc_freeze(binary):
    """A frozen AGC keeps gain 1.0 from reset while the detector still measures."""
    rng = np.random.default_rng(16)
    n = 6000
    re, im = impair(qam16(rng, n, 1000.0))
    valid = np.ones(n, np.int64)
    cfg = dict(DEFAULT_CFG, agc_freeze=1, dc_en=0, iq_en=0)
    dump = simulate(binary, "agc_freeze", valid, re, im, cfg)
    check_valid_timing(dump, n)
    out = outputs(dump)
    assert not out["agc_gain"].any(), "gain moved while frozen"
    assert np.array_equal(out["re"], re) and np.array_equal(out["im"], im)
    measured = db(np.mean(out["power"][2000:]) / np.mean(re[2000:] ** 2 + im[2000:] ** 2))
    assert abs(measured) < 0.5, "o_power differs from the output power while frozen"
    compare_with_model("agc_freeze", dump, valid, re, im, cfg)


def test_iq_override(binary):
    """Override coefficients are applied as documented and the estimate stays frozen."""
    rng = np.random.default_rng(17)
    n = 6000
    re = rng.integers(IN_MIN, IN_MAX + 1, n)
    im = rng.integers(IN_MIN, IN_MAX + 1, n)
    re[:50], im[:50] = IN_MIN, IN_MIN
    valid = (rng.random(n) > 0.02).astype(np.int64)
    gain_ovr, phase_ovr = 20000, -12000
    cfg = dict(DEFAULT_CFG, dc_en=0, agc_en=0, iq_ovr=1, iq_gain_ovr=gain_ovr,
               iq_phase_ovr=phase_ovr)
    dump = simulate(binary, "iq_override", valid, re, im, cfg)
    check_valid_timing(dump, n)
    out = outputs(dump)

    # Independent evaluation of the correction equations with gain 1.0 after it
    di = 4 * np.where(valid == 1, re, 0)
    dq = 4 * np.where(valid == 1, im, 0)
    raw = dq + ((gain_ovr * dq + phase_ovr * di + (1 << 14)) >> 15)
    uq = np.clip(raw, -32768, 32767)
    assert np.array_equal(out["re"], (di + 2) >> 2)
    assert np.array_equal(out["im"], (uq + 2) >> 2)
    assert np.array_equal(out["sat_iq"], (raw != uq).astype(np.int64))
    assert out["sat_iq"].any(), "the override case must clamp u_q"
    assert not out["iq_gain"].any() and not out["iq_phase"].any(), "estimate moved under override"
    compare_with_model("iq_override", dump, valid, re, im, cfg)


def test_agc_limits(binary):
    """Absent input drives the gain to its top limit, a full-scale input under a low target to its
    bottom limit, and both limits are flagged."""
    rng = np.random.default_rng(18)
    gap, loud = 3000, 6000
    sig = np.concatenate([np.zeros(gap), qam16(rng, loud, 9000.0)])
    re, im = impair(sig)
    valid = np.concatenate([np.zeros(gap, np.int64), np.ones(loud, np.int64)])
    cfg = dict(DEFAULT_CFG, agc_target=1 << 12, agc_win=2, agc_step=2)
    dump = simulate(binary, "agc_limits", valid, re, im, cfg)
    check_valid_timing(dump, len(re))
    out = outputs(dump)
    top, bottom = 8 * 2048 - 1, -4 * 2048
    assert out["agc_gain"].max() == top, "gain did not reach its top limit without input"
    assert out["agc_gain"].min() == bottom, "gain did not reach its bottom limit"
    assert out["sat_agc"][gap - 500:gap].all(), "gain held at the top limit is not flagged"
    assert out["sat_agc"][-500:].all(), "gain held at the bottom limit is not flagged"
    compare_with_model("agc_limits", dump, valid, re, im, cfg)


def test_reset_mid_run(binary):
    """A datapath reset in mid-stream clears every estimator: the run after it matches a fresh
    model run, and o_valid stays low through the reset and the fill."""
    rng = np.random.default_rng(19)
    n, reset_at, reset_len = 8000, 4000, 8
    re, im = impair(qam16(rng, n, 700.0), gain=1.08, phase_deg=4.0, dc=500 - 350j)
    valid = (rng.random(n) > 0.03).astype(np.int64)
    cfg = dict(DEFAULT_CFG)
    dump = simulate(binary, "reset", valid, re, im, cfg,
                    extra=[f"+reset_at={reset_at}", f"+reset_len={reset_len}"])
    cycle = dump["cycle"]
    before = {k: v[cycle <= reset_at] for k, v in dump.items()}
    during = dump["valid"][(cycle > reset_at) & (cycle < reset_at + reset_len)]
    after = {k: v[cycle >= reset_at + reset_len] for k, v in dump.items()}
    assert not during.any(), "o_valid high during reset"

    # Samples still in the pipeline at the reset are lost
    first = reset_at - LAT + 1
    assert np.count_nonzero(before["valid"]) == first
    assert np.all(before["valid"][LAT:] == 1)
    compare_with_model("reset_before", before, valid[:reset_at], re[:reset_at], im[:reset_at], cfg)
    check_valid_timing(after, n - reset_at)
    compare_with_model("reset_after", after, valid[reset_at:], re[reset_at:], im[reset_at:], cfg)


def test_random_init_independence(binary):
    """Two seeds of random initial state give the same valid outputs and status."""
    rng = np.random.default_rng(20)
    n = 3000
    re, im = impair(qam16(rng, n, 1500.0), gain=0.95, phase_deg=2.0, dc=100 + 100j)
    valid = (rng.random(n) > 0.05).astype(np.int64)
    cfg = dict(DEFAULT_CFG)
    first = simulate(binary, "seed_a", valid, re, im, cfg, seed=1)
    second = simulate(binary, "seed_b", valid, re, im, cfg, seed=7)
    for name in COLUMNS:
        a, b = first[name], second[name]
        if name in ("re", "im"):
            a, b = a[first["valid"] == 1], b[second["valid"] == 1]
        assert np.array_equal(a, b), f"{name} depends on the initial state"


def test_iq_estimate_limit(binary):
    """A signal on I alone drives the gain estimate into its limit, which is flagged."""
    rng = np.random.default_rng(21)
    n = 3000
    re = np.clip(np.round(rng.normal(0.0, 1500.0, n)), IN_MIN, IN_MAX).astype(np.int64)
    im = np.zeros(n, np.int64)
    valid = np.ones(n, np.int64)
    cfg = dict(DEFAULT_CFG, iq_step=2, agc_en=0)
    dump = simulate(binary, "iq_limit", valid, re, im, cfg)
    check_valid_timing(dump, n)
    out = outputs(dump)
    assert out["iq_gain"][-1] == 32767, "gain estimate did not reach its limit"
    assert out["sat_iq"][-100:].all(), "the estimate limit is not flagged"
    compare_with_model("iq_limit", dump, valid, re, im, cfg)


# ---------------------------------------------------------------------------
# Clock enable

def stop_pattern(n, rng, count, longest, tail=500):
    """Enable per stimulus line with `count` random stops of 1 to `longest` cycles, high at the end."""
    enable = np.ones(n, np.int64)
    for start in rng.choice(np.arange(100, n - tail - longest), count, replace=False):
        enable[start:start + int(rng.integers(1, longest + 1))] = 0
    return enable


def check_stopped(case, dump, reset=None):
    """Outputs low and every held value unchanged across each cycle with the enable low, except
    the cycles of a reset given as (first cycle, length)."""
    en = dump["en"]
    for flag in ("valid", "sat_dc", "sat_iq", "sat_agc", "in_gap"):
        assert not dump[flag][en == 0].any(), f"{case}: {flag} high with the enable low"
    stopped = np.flatnonzero(en[:-1] == 0)
    if reset is not None:
        cycle = dump["cycle"][stopped]
        stopped = stopped[(cycle < reset[0]) | (cycle >= reset[0] + reset[1])]
    for name in HELD:
        moved = np.flatnonzero(dump[name][stopped + 1] != dump[name][stopped])
        assert moved.size == 0, f"{case}: {name} changed after the stopped cycle {dump['cycle'][stopped[moved[0]]]}"
    print(f"[front] {case}: {stopped.size} stopped cycles hold every output", flush=True)


def test_enable_stops(binary):
    """Stops of 1 to 300 cycles: the samples of the stopped cycles are lost and the output matches the
    model run on the other samples, with every output held while stopped."""
    rng = np.random.default_rng(22)
    n = 20000
    re, im = impair(qam16(rng, n, 1200.0), gain=1.06, phase_deg=3.0, dc=300 - 200j)
    valid = (rng.random(n) > 0.05).astype(np.int64)
    enable = stop_pattern(n, rng, 40, 300)
    cfg = dict(DEFAULT_CFG)
    dump = simulate(binary, "enable_stops", valid, re, im, cfg, enable=enable)
    kept = enable == 1
    print(f"[front] enable_stops: {n - kept.sum()} of {n} samples fall in stops", flush=True)
    check_stopped("enable_stops", dump)
    assert np.count_nonzero(dump["valid"]) == kept.sum(), "output count differs from the samples taken"
    compare_with_model("enable_stops", dump, valid[kept], re[kept], im[kept], cfg)


def test_reset_while_stopped(binary):
    """A reset with the enable low clears every estimator; the run after the stop matches a fresh
    model run on the samples taken after it."""
    rng = np.random.default_rng(23)
    n, reset_at, reset_len = 8000, 4000, 8
    re, im = impair(qam16(rng, n, 700.0), gain=1.08, phase_deg=4.0, dc=500 - 350j)
    valid = (rng.random(n) > 0.03).astype(np.int64)
    enable = np.ones(n, np.int64)
    enable[3900:4300] = 0
    cfg = dict(DEFAULT_CFG)
    dump = simulate(binary, "reset_stopped", valid, re, im, cfg, enable=enable,
                    extra=[f"+reset_at={reset_at}", f"+reset_len={reset_len}", "+reset_en=0"])
    cycle = dump["cycle"]
    check_stopped("reset_stopped", dump, reset=(reset_at, reset_len))

    # Check that the estimators moved before the reset and were cleared by it
    status = ("agc_gain", "iq_gain", "iq_phase", "power")
    held = {name: dump[name][cycle == reset_at][0] for name in status}
    cleared = {name: dump[name][cycle == reset_at + 1][0] for name in status}
    print(f"[front] reset_stopped: status {held} before the reset, {cleared} after", flush=True)
    assert all(held.values()), "an estimator is still at zero before the reset"
    assert not any(cleared.values()), "the reset did not reach the stopped unit"

    before = {k: v[cycle <= reset_at] for k, v in dump.items()}
    after = {k: v[cycle >= reset_at + reset_len] for k, v in dump.items()}
    compare_with_model("reset_stopped_before", before, valid[:3900], re[:3900], im[:3900], cfg)
    kept = enable[reset_at:] == 1
    assert np.count_nonzero(after["valid"]) == kept.sum()
    compare_with_model("reset_stopped_after", after, valid[reset_at:][kept], re[reset_at:][kept],
                       im[reset_at:][kept], cfg)


def test_config_change_midstream(binary):
    """Changes of every field while samples are in flight, some of them a few cycles apart, match the
    model sample for sample, each step taking the new set at its own pipeline position."""
    rng = np.random.default_rng(31)
    n = 9000
    re, im = impair(qam16(rng, n, 1800.0), gain=1.07, phase_deg=4.0, dc=220 - 140j)
    valid = (rng.random(n) > 0.02).astype(np.int64)
    cfg = dict(DEFAULT_CFG)

    # Step every field, then overlap changes within one pipeline depth
    changes = [
        (1500, dict(cfg, dc_shift=5, iq_step=8, agc_win=6, agc_step=7, agc_target=1 << 21)),
        (2500, dict(cfg, dc_en=0, iq_ovr=1, iq_gain_ovr=0x0c00, iq_phase_ovr=0xf400, agc_freeze=1)),
        (3300, dict(cfg, iq_en=0, agc_en=0, dc_shift=1)),
        (4200, dict(cfg, agc_win=2, agc_step=3, iq_step=5)),
        (4205, dict(cfg, agc_target=3 << 21, iq_step=9, dc_shift=4)),
        (4206, dict(cfg, agc_target=1 << 23, agc_win=7, agc_step=9, dc_shift=0)),
        (5600, dict(cfg, iq_ovr=1, iq_gain_ovr=0xfd00, iq_phase_ovr=0x0300, agc_freeze=1, dc_en=0)),
        (5612, dict(cfg, iq_ovr=0, agc_freeze=0, agc_en=0, dc_en=1, dc_shift=3)),
        (5617, dict(cfg, agc_en=1, iq_en=0)),
        (7000, dict(cfg)),
    ]
    dump = simulate(binary, "cfg_change", valid, re, im, cfg, changes=changes)
    check_valid_timing(dump, n)

    # The registered copy takes a set one cycle after it is presented
    schedule = [(0, cfg)] + [(cycle + 1, new) for cycle, new in changes]
    compare_with_model("cfg_change", dump, valid, re, im, schedule)


def test_front_track_settings(binary):
    """While the registered i_track is high every FRONT_TRACK field replaces its FRONT_CTRL field, and
    the model's tracked schedule matches the RTL sample for sample across both switches."""
    rng = np.random.default_rng(23)
    seg = 5000
    sig = np.concatenate([qam16(rng, seg, level) for level in (700.0, 2200.0, 900.0, 2600.0, 1100.0)])
    re, im = impair(sig, gain=0.94, phase_deg=-3.5, dc=-180 + 110j)
    valid = (rng.random(len(re)) > 0.01).astype(np.int64)
    track_on, track_off = 7000, 17000

    # Choose tracking values that differ from FRONT_CTRL's in every field
    cfg = dict(DEFAULT_CFG, agc_step_track=8, agc_win_track=7, iq_step_track=10, dc_shift_track=6)
    for name in ("agc_step", "agc_win", "iq_step", "dc_shift"):
        assert cfg[f"{name}_track"] != cfg[name]
    extra = [f"+track_on={track_on}", f"+track_off={track_off}"]
    dump = simulate(binary, "front_track_settings", valid, re, im, cfg, extra=extra)
    check_valid_timing(dump, len(re))

    # Check that the switch changes the output, so the comparison below can tell the settings apart
    front = load_model()
    schedule = front.tracked(cfg, [(track_on + 1, True), (track_off + 1, False)])
    plain = model_outputs(valid, re, im, cfg)
    switched = model_outputs(valid, re, im, schedule)
    inside = slice(track_on, track_off)
    differ = int(np.count_nonzero(plain["re"][inside] != switched["re"][inside]))
    print(f"[front] front_track_settings: {differ} of {track_off - track_on} outputs change with the tracking "
          f"settings", flush=True)
    assert differ > (track_off - track_on) // 2, "the tracking settings hardly change the output"

    # The registered copy of i_track selects the settings one cycle after it is presented
    compare_with_model("front_track_settings", dump, valid, re, im, schedule)
