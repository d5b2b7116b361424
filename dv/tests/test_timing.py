"""Timing recovery unit test"""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import simrun  # noqa: E402
from hd_model import timing  # noqa: E402

SOURCES = [
    "rtl/hd_pkg.sv",
    "rtl/hd_clock_gate.sv",
    "rtl/hd_timing_recip.sv",
    "rtl/hd_timing_farrow.sv",
    "rtl/hd_timing_loop.sv",
    "rtl/hd_timing.sv",
    "dv/tb/hd_tb_pkg.sv",
    "dv/tb/hd_timing_tb.sv",
]
DRAIN_CYCLES = 64
MODEL_MARGIN = 48
FS = 480e6
WORK = simrun.BUILD / "timing_cases"


def log(message):
    print(f"[timing] {message}", flush=True)


def increment(baud):
    return round(2**32 * 2 * baud / FS)


def rrc(t, beta):
    """Root-raised-cosine pulse, t in symbols."""
    t = np.asarray(t, float)
    out = np.empty_like(t)
    zero = np.abs(t) < 1e-9
    edge = np.abs(np.abs(4 * beta * t) - 1) < 1e-6
    rest = ~(zero | edge)
    out[zero] = 1 - beta + 4 * beta / np.pi
    out[edge] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                     + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    tr = t[rest]
    out[rest] = (np.sin(np.pi * tr * (1 - beta)) + 4 * beta * tr * np.cos(np.pi * tr * (1 + beta))) \
        / (np.pi * tr * (1 - (4 * beta * tr) ** 2))
    return out


def qpsk(count, baud, ppm, seed, beta=0.25, amp=3000, span=8, offset=0.3):
    """RRC-shaped QPSK on both polarizations, sampled at 480 MHz * (1 + ppm)."""
    rng = np.random.default_rng(seed)
    t = np.arange(count) * baud / (FS * (1 + ppm * 1e-6)) + offset
    nsym = int(t[-1]) + 2 * span + 2
    nearest = np.floor(t).astype(int)
    x = np.zeros((2, 2, count), np.int64)
    for pol in range(2):
        symbols = rng.choice([-1.0, 1.0], size=(nsym, 2))
        acc = np.zeros((count, 2))
        for shift in range(-span, span + 1):
            k = nearest + shift
            acc += rrc(t - k, beta)[:, None] * symbols[np.clip(k + span, 0, nsym - 1)]
        x[pol] = np.clip(np.round(acc * amp), -32768, 32767).T.astype(np.int64)
    return x


def noise(count, seed, scale=32767):
    rng = np.random.default_rng(seed)
    return np.clip(np.round(rng.uniform(-1, 1, (2, 2, count)) * scale), -32768, 32767).astype(np.int64)


class Binaries(dict):
    """Testbench binaries built on first use, one build at a time across parallel workers."""

    def __missing__(self, build):
        define = "HD_LARGE" if build == "large" else "HD_SMALL"
        self[build] = simrun.build(f"timing_{build}", "hd_timing_tb", SOURCES, defines=[define])
        return self[build]


@pytest.fixture(scope="module")
def binaries():
    return Binaries()


def config_args(cfg, suffix=""):
    kp = cfg.get("kp", (0, 0))
    ki = cfg.get("ki", (0, 0))
    return [f"+inc{suffix}={cfg['inc']}", f"+loop_en{suffix}={cfg.get('loop_en', 0)}",
            f"+freeze{suffix}={cfg.get('freeze', 0)}", f"+kp_mant{suffix}={kp[0]}", f"+kp_shift{suffix}={kp[1]}",
            f"+ki_mant{suffix}={ki[0]}", f"+ki_shift{suffix}={ki[1]}"]


def simulate(binaries, name, x, cfg, build="large", extra=(), enable=None):
    """Run the testbench on x (pol, re/im, sample) and parse its dump.

    enable: the unit enable per input sample, high throughout when None.
    """
    folder = WORK / name
    folder.mkdir(parents=True, exist_ok=True)
    rows = x.transpose(2, 0, 1).reshape(x.shape[2], 4)
    if enable is not None:
        rows = np.column_stack([rows, enable])
    np.savetxt(folder / "in.txt", rows, fmt="%d")
    args = [f"+in={folder / 'in.txt'}", f"+out={folder / 'out.txt'}", f"+max_cycles={x.shape[2] + 1000}"]
    if enable is not None:
        args.append("+with_en=1")
    args += config_args(cfg) + list(extra)
    simrun.run(binaries[build], args)
    strobes, integ_changes, sat_loop_cycles, counts = [], [], [], None
    for line in (folder / "out.txt").read_text().splitlines():
        fields = line.split()
        if fields[0] == "S":
            strobes.append([int(v) for v in fields[1:]])
        elif fields[0] == "I":
            integ_changes.append((int(fields[1]), int(fields[2])))
        elif fields[0] == "L":
            sat_loop_cycles.append(int(fields[1]))
        elif fields[0] == "C":
            counts = [int(v) for v in fields[1:]]
    assert counts is not None, "testbench dump has no closing record"
    cycles = counts[0]
    integ = np.zeros(cycles, np.int64)
    for cycle, value in integ_changes:
        integ[cycle:] = value
    return {"strobes": np.array(strobes, np.int64).reshape(-1, 8), "integ": integ, "cycles": cycles,
            "sat_nco": counts[2], "sat_loop": counts[3], "sat_loop_cycles": np.array(sat_loop_cycles, np.int64)}


def reference(x, cfg, cycles, build="large", track=()):
    """Model output over the same cycles, in the testbench dump layout."""
    npol = 2 if build == "large" else 1
    pad = np.zeros((2, 2, cycles - x.shape[2] + MODEL_MARGIN), np.int64)
    full = np.concatenate([x, pad], axis=2)
    model = timing.run(full[:npol, 0], full[:npol, 1], cfg, build=build, track=track)
    keep = model["strobe_cycle"] < cycles
    count = int(keep.sum())
    rows = np.zeros((count, 8), np.int64)
    rows[:, 0] = model["strobe_cycle"][keep]
    rows[:, 1] = model["last"][keep]
    for pol in range(npol):
        rows[:, 2 + 2 * pol] = model["z_re"][pol][keep]
        rows[:, 3 + 2 * pol] = model["z_im"][pol][keep]
        rows[:, 7] |= model["sat_farrow"][pol][keep].astype(np.int64) << pol
    rows[:, 6] = model["integ"][rows[:, 0]]
    return {"strobes": rows, "integ": model["integ"][:cycles], "sat_nco": int(model["sat_nco"][:cycles].sum()),
            "sat_loop": int(model["sat_loop"][:cycles].sum()), "error": model["error"],
            "sat_loop_cycles": np.nonzero(model["sat_loop"][:cycles])[0]}


def window(rtl, first, end):
    """Part of a dump between two cycles, with cycles counted from the first."""
    rows = rtl["strobes"]
    rows = rows[(rows[:, 0] >= first) & (rows[:, 0] < end)].copy()
    rows[:, 0] -= first
    return {"strobes": rows, "integ": rtl["integ"][first:end], "cycles": end - first}


def compare(rtl, ref, counts=True):
    """Bit-exact comparison of every strobe, the integrator trace and the saturation counts."""
    got, want = rtl["strobes"], ref["strobes"]
    names = ["cycle", "last", "h_re", "h_im", "v_re", "v_im", "integ", "sat_farrow"]
    for index in range(min(len(got), len(want))):
        if not np.array_equal(got[index], want[index]):
            diff = [n for n, a, b in zip(names, got[index], want[index]) if a != b]
            raise AssertionError(f"strobe {index} differs in {diff}: rtl {got[index].tolist()} "
                                 f"model {want[index].tolist()}")
    assert len(got) == len(want), f"rtl has {len(got)} strobes, model {len(want)}"
    bad = np.nonzero(rtl["integ"] != ref["integ"])[0]
    assert bad.size == 0, f"o_integ differs first in cycle {bad[0]}: rtl {rtl['integ'][bad[0]]} " \
                          f"model {ref['integ'][bad[0]]}"
    if counts:
        assert rtl["sat_nco"] == ref["sat_nco"], f"o_sat_nco count rtl {rtl['sat_nco']} model {ref['sat_nco']}"
        assert rtl["sat_loop"] == ref["sat_loop"], \
            f"o_sat_loop count rtl {rtl['sat_loop']} model {ref['sat_loop']}"
    log(f"  {len(got)} strobes and {len(rtl['integ'])} integrator cycles match the model")


def check_protocol(rtl):
    """Strobe spacing and pair order, independent of the model."""
    rows = rtl["strobes"]
    assert len(rows) > 4, "too few strobes"
    assert np.all(np.diff(rows[:, 0]) >= 2), "strobes less than two cycles apart"
    assert np.array_equal(rows[:, 1], np.arange(len(rows)) % 2), "o_last does not alternate from 0"


def gardner(rows, npol):
    """Detector outputs recomputed from the dumped strobes."""
    data = rows[:, 2:2 + 2 * npol]
    mids, ons = data[0::2], data[1::2]
    count = min(len(mids), len(ons))
    mids, ons = mids[:count], ons[:count]
    return np.sum((ons[:-1] - ons[1:]) * mids[1:], axis=1).astype(float), rows[1::2][1:count, 0]


def check_lock(rtl, baud, ppm, cfg, npol=2):
    """Rate, integrator and detector in the last quarter, independent of the model."""
    rows = rtl["strobes"]
    cycles = rtl["cycles"]
    settled = rows[rows[:, 0] > cycles * 3 // 4]
    slope = np.polyfit(np.arange(len(settled)), settled[:, 0], 1)[0]
    nominal = 2**32 / cfg["inc"]
    offset_ppm = (slope / nominal - 1) * 1e6
    log(f"  strobe spacing {slope:.6f} samples, offset {offset_ppm:+.1f} ppm (signal {ppm:+.0f} ppm)")
    assert abs(offset_ppm - ppm) < 20, "mean strobe rate does not follow the sample clock offset"

    integ = rtl["integ"][cycles * 3 // 4:-DRAIN_CYCLES] / 256.0
    expected = cfg["inc"] - 2**32 * 2 * baud / (FS * (1 + ppm * 1e-6))
    log(f"  integrator {integ.mean():.0f} +- {integ.std():.0f}, expected {expected:.0f}")
    assert abs(integ.mean() - expected) < 0.15 * abs(expected) + 2e-5 * cfg["inc"], "integrator off"
    assert integ.std() < 0.25 * abs(expected) + 2e-5 * cfg["inc"], "integrator does not settle"

    error, at = gardner(rows, npol)
    late = error[at > cycles * 3 // 4]
    log(f"  detector mean {late.mean():.3g}, mean magnitude {np.abs(late).mean():.3g}")
    assert abs(late.mean()) < 0.05 * np.abs(late).mean(), "detector mean not near zero"


BASE_28M = {"inc": increment(28e6), "loop_en": 1, "freeze": 0, "kp": (1, 3), "ki": (1, 12)}


LOCK_CASES = [
    # name, baud, ppm, kp, ki, samples, seed
    ("qpsk_6m_minus", 6e6, -200, (7, 7), (13, 16), 160000, 11),
    ("qpsk_28m_plus", 28e6, 200, (1, 3), (1, 12), 60000, 12),
    ("qpsk_28m_minus", 28e6, -200, (1, 3), (1, 12), 60000, 13),
    ("qpsk_110m_plus", 110e6, 200, (1, 3), (1, 14), 60000, 14),
]


@pytest.mark.parametrize("name,baud,ppm,kp,ki,count,seed", LOCK_CASES, ids=[c[0] for c in LOCK_CASES])
def test_lock(binaries, name, baud, ppm, kp, ki, count, seed):
    log(f"{name}: {baud / 1e6:.0f} Mbaud, {ppm:+d} ppm, {count} samples")
    x = qpsk(count, baud, ppm, seed)
    cfg = {"inc": increment(baud), "loop_en": 1, "freeze": 0, "kp": kp, "ki": ki}
    rtl = simulate(binaries, name, x, cfg)
    check_protocol(rtl)
    compare(rtl, reference(x, cfg, rtl["cycles"]))
    check_lock(rtl, baud, ppm, cfg)


def test_lock_small(binaries):
    log("small build: 28 Mbaud, +200 ppm")
    x = qpsk(60000, 28e6, 200, 21)
    cfg = {"inc": increment(28e6), "loop_en": 1, "freeze": 0, "kp": (1, 2), "ki": (1, 11)}
    rtl = simulate(binaries, "small_28m", x, cfg, build="small")
    check_protocol(rtl)
    compare(rtl, reference(x, cfg, rtl["cycles"], build="small"))
    check_lock(rtl, 28e6, 200, cfg, npol=1)


def test_integer_ratio_open(binaries):
    log("60 Mbaud, ratio 4, loop open: every output is an input sample")
    x = qpsk(8000, 60e6, 0, 31)
    cfg = {"inc": 1 << 30, "loop_en": 0}
    rtl = simulate(binaries, "ratio4_open", x, cfg)
    check_protocol(rtl)
    rows = rtl["strobes"]
    assert np.all(np.diff(rows[:, 0]) == 4), "strobes not every 4 cycles"
    # First wrap in sample 35, output x(36) in cycle 53
    assert rows[0, 0] == 53
    base = rows[:, 0] - 17
    valid = base < x.shape[2]
    for pol in range(2):
        assert np.array_equal(rows[valid, 2 + 2 * pol], x[pol, 0, base[valid]]), "real part is not x(n+1)"
        assert np.array_equal(rows[valid, 3 + 2 * pol], x[pol, 1, base[valid]]), "imaginary part is not x(n+1)"
    assert np.all(rtl["integ"] == 0)
    compare(rtl, reference(x, cfg, rtl["cycles"]))


def test_integer_ratio_closed(binaries):
    log("60 Mbaud, ratio 4, loop closed")
    x = qpsk(40000, 60e6, 0, 32, offset=0.1)
    cfg = {"inc": 1 << 30, "loop_en": 1, "kp": (1, 2), "ki": (1, 13)}
    rtl = simulate(binaries, "ratio4_closed", x, cfg)
    check_protocol(rtl)
    compare(rtl, reference(x, cfg, rtl["cycles"]))
    check_lock(rtl, 60e6, 0, cfg)


def test_late_valid(binaries):
    log("i_valid rising in cycle 11 as behind the front end")
    x = qpsk(20000, 28e6, 200, 33)
    x[:, :, :11] = 0
    cfg = dict(BASE_28M)
    rtl = simulate(binaries, "late_valid", x, cfg, extra=["+valid_at=11"])
    check_protocol(rtl)
    compare(rtl, reference(x, cfg, rtl["cycles"]))


def lagrange(x, position):
    """Floating-point cubic Lagrange interpolation of x at a real sample position."""
    base = int(np.floor(position))
    frac = position - base
    points = x[base - 1:base + 3].astype(float)
    weights = np.array([-frac * (frac - 1) * (frac - 2) / 6, (frac + 1) * (frac - 1) * (frac - 2) / 2,
                        -(frac + 1) * frac * (frac - 2) / 2, (frac + 1) * frac * (frac - 1) / 6])
    return float(points @ weights)


@pytest.mark.parametrize("baud,inc", [(28e6, 0x1DDD_DDDD), (110e6, 0x7531_2468)])
def test_farrow_accuracy(binaries, baud, inc):
    log(f"loop open, inc {inc:#x}: outputs against a floating-point interpolator")
    x = qpsk(6000, baud, 0, 34)
    cfg = {"inc": inc, "loop_en": 0}
    rtl = simulate(binaries, f"farrow_accuracy_{inc:x}", x, cfg)
    check_protocol(rtl)
    rows = rtl["strobes"]
    # Exact output instants of the open-loop NCO
    instants = []
    phase = 0
    for n in range(timing.NCO_START, x.shape[2] - 3):
        phase += inc
        if phase >= 1 << 32:
            phase -= 1 << 32
            instants.append(n + 1 - phase / inc)
    count = min(len(instants), len(rows))
    assert count > 500, "too few outputs to check"
    worst = 0.0
    for index in range(count):
        for pol in range(2):
            for part in range(2):
                want = lagrange(x[pol, part], instants[index])
                worst = max(worst, abs(rows[index, 2 + 2 * pol + part] - want))
    log(f"  {count} outputs, largest error {worst:.2f} LSB")
    assert worst <= 2.0, "interpolator error above 2 LSB"


def test_farrow_saturation(binaries):
    log("full-scale noise, loop open: Farrow saturation")
    x = noise(6000, 41)
    cfg = {"inc": 0x2345_6789, "loop_en": 0}
    rtl = simulate(binaries, "farrow_sat", x, cfg)
    check_protocol(rtl)
    assert np.any(rtl["strobes"][:, 7] != 0), "stimulus did not saturate the Farrow"
    compare(rtl, reference(x, cfg, rtl["cycles"]))


def test_nco_clamp(binaries):
    log("increment above 2^31: NCO clamp")
    x = noise(3000, 42, scale=4000)
    cfg = {"inc": 0xC000_0000, "loop_en": 0}
    rtl = simulate(binaries, "nco_clamp", x, cfg)
    check_protocol(rtl)
    assert np.all(np.diff(rtl["strobes"][:, 0]) == 2), "clamped NCO does not strobe every 2 cycles"
    assert rtl["sat_nco"] == rtl["cycles"] - timing.NCO_START
    compare(rtl, reference(x, cfg, rtl["cycles"]))


@pytest.mark.parametrize("build", ["large", "small"])
def test_loop_saturation(binaries, build):
    log(f"{build}: full-scale noise with large gains: loop and NCO clamps")
    x = noise(8000, 43)
    cfg = {"inc": 0x3000_0000, "loop_en": 1, "kp": (15, 0), "ki": (15, 0)}
    rtl = simulate(binaries, f"loop_sat_{build}", x, cfg, build=build)
    check_protocol(rtl)
    assert rtl["sat_loop"] > 0 and rtl["sat_nco"] > 0, "stimulus did not saturate the loop"
    compare(rtl, reference(x, cfg, rtl["cycles"], build=build))



def test_overdriven_onset(binaries):
    log("overdriven onset: loop output above TIM_INC, increment held at its lower bound, relock")
    # Clip the first 3,000 samples hard, as a front end with its gain far too high would
    count, overdriven = 60000, 3000
    x = qpsk(count, 28e6, 200, 51)
    x[..., :overdriven] = qpsk(count, 28e6, 200, 51, amp=100000)[..., :overdriven]
    cfg = {"inc": increment(28e6), "loop_en": 1, "freeze": 0, "kp": (1, 3), "ki": (1, 12)}

    # Check in the model that u passes inc, where a lower bound of 0 would stop the NCO for good
    cycles = count + DRAIN_CYCLES
    pad = np.zeros((2, 2, MODEL_MARGIN + DRAIN_CYCLES), np.int64)
    model = timing.run(np.concatenate([x, pad], axis=2)[:, 0], np.concatenate([x, pad], axis=2)[:, 1], cfg)
    above = np.nonzero(model["u"][:cycles] > cfg["inc"])[0]
    log(f"  model: u above inc in {above.size} cycles, first in cycle {above[0] if above.size else None}")
    assert above.size > 0, "stimulus does not drive u above inc"
    floor = cfg["inc"] >> 1
    held = np.nonzero(model["inc_total"][:cycles] == floor)[0]
    assert np.isin(above + 1, held).all(), "increment not held at inc / 2 while u is above inc"

    rtl = simulate(binaries, "overdriven_onset", x, cfg)
    check_protocol(rtl)
    longest = int(np.diff(rtl["strobes"][:, 0]).max())
    bound = -(-2**32 // floor) + 1
    log(f"  longest strobe gap {longest} samples, bound {bound}")
    assert longest <= bound, "strobes stopped while the loop was overdriven"
    assert rtl["sat_nco"] >= above.size, "o_sat_nco count below the cycles at the lower bound"
    compare(rtl, reference(x, cfg, rtl["cycles"]))
    check_lock(rtl, 28e6, 200, cfg)


def narrowing_shifts(on_time, track_on, track_off, ki_shift, steps, period):
    """ki shift read at strobe + 5 for every on-time strobe, from the narrowing rule alone."""
    shifts = []
    for cycle in on_time:
        read = cycle + 5
        if not track_on <= read - 1 < track_off:
            shifts.append(ki_shift)
            continue
        counted = np.count_nonzero((on_time >= track_on) & (on_time <= read - 1))
        shifts.append(min(ki_shift + 2 * min(counted // period, steps), 31))
    return np.array(shifts)


def test_narrowing(binaries):
    log("narrowing in steps while tracking, and back to the acquisition gains when tracking ends")
    count, track_on, track_off = 60000, 12000, 45000
    steps, period = 3, 400
    x = qpsk(count, 28e6, 200, 52)
    cfg = {"inc": increment(28e6), "loop_en": 1, "freeze": 0, "kp": (1, 3), "ki": (3, 12)}
    extra = [f"+narrow_steps={steps}", f"+narrow_period={period}", f"+track_on={track_on}",
             f"+track_off={track_off}"]
    rtl = simulate(binaries, "narrowing", x, cfg, extra=extra)
    check_protocol(rtl)
    narrow_cfg = dict(cfg, narrow_steps=steps, narrow_period=period)
    compare(rtl, reference(x, narrow_cfg, rtl["cycles"], track=[(track_on, True), (track_off, False)]))

    # Check every integrator step against the detector output and the shift the rule gives
    rows = rtl["strobes"]
    error, at = gardner(rows, 2)
    shifts = narrowing_shifts(rows[1::2, 0], track_on, track_off, cfg["ki"][1], steps, period)[1:len(at) + 1]
    integ = rtl["integ"]
    written = at + 8
    inside = written < rtl["cycles"]
    steps_seen = integ[written[inside]] - integ[written[inside] - 1]
    expected = (cfg["ki"][0] * error[inside].astype(np.int64) * 256) >> shifts[inside]
    bad = np.nonzero(steps_seen != expected)[0]
    assert bad.size == 0, f"integrator step {bad[0]} is {steps_seen[bad[0]]}, rule gives {expected[bad[0]]}"
    used = sorted(set(shifts.tolist()))
    log(f"  {inside.sum()} integrator steps follow the rule, ki shifts used {used}")
    assert used == [12, 14, 16, 18], "stimulus does not reach every narrowing step"
    check_lock(rtl, 28e6, 200, cfg)


def ramps(segments):
    """The same piecewise ramp on every lane, each segment given as (start, slope, samples)."""
    lane = np.concatenate([start + slope * np.arange(count) for start, slope, count in segments])
    return np.broadcast_to(lane, (2, 2, lane.size)).astype(np.int64).copy()


def test_integrator_clamp_reversal(binaries):
    log("integrator at -2^31 meets a step above 2^32 - 1: o_sat_loop at both clamps")
    # Rise slowly so that the integrator falls to -2^31, then drop and fall so that one update
    # takes it from -2^31 to 2^31 - 1, then jump up so that one update takes it back
    reversal = 1000
    x = ramps([(8000, 1, reversal), (8000, -4, 1000), (5000, 4, 1000)])
    cfg = {"inc": 1 << 30, "loop_en": 1, "kp": (0, 0), "ki": (15, 0)}
    cycles = x.shape[2] + DRAIN_CYCLES
    ref = reference(x, cfg, cycles)
    integ, flags = ref["integ"], ref["sat_loop_cycles"]

    # Check in the model that the stimulus reaches the case
    low = int(np.nonzero(integ == timing.S32_MIN)[0][0])
    log(f"  model: integrator reaches -2^31 in cycle {low}")
    assert low < reversal, "integrator does not reach -2^31 before the reversal"
    assert low in flags, "model does not flag the clamp at -2^31"
    swings = np.nonzero((integ[:-1] == timing.S32_MIN) & (integ[1:] == timing.S32_MAX))[0] + 1
    assert swings.size > 0, "integrator never goes from -2^31 to 2^31 - 1 in one update"
    swing = int(swings[0])
    error = dict(ref["error"])[swing - timing.INTEG_WRITE - 1]
    step = (cfg["ki"][0] * error * 256) >> cfg["ki"][1]
    log(f"  model: error {error} gives a step of {step} from -2^31 to 2^31 - 1 in cycle {swing}")
    assert reversal <= swing < reversal + 64, "first swing is not the one at the reversal"
    assert step > 2**32 - 1, "step of the swing is not above 2^32 - 1"
    assert swing in flags, "model does not flag the clamp at 2^31 - 1"

    rtl = simulate(binaries, "integ_clamp_reversal", x, cfg)
    assert rtl["cycles"] == cycles, f"testbench ran {rtl['cycles']} cycles, expected {cycles}"
    check_protocol(rtl)
    log(f"  rtl: o_integ {rtl['integ'][swing - 1]} then {rtl['integ'][swing]} in cycle {swing}")
    assert low in rtl["sat_loop_cycles"], f"o_sat_loop not asserted at the clamp to -2^31 in cycle {low}"
    assert swing in rtl["sat_loop_cycles"], f"o_sat_loop not asserted at the clamp to 2^31 - 1 in cycle {swing}"
    missing = np.setdiff1d(flags, rtl["sat_loop_cycles"])
    extra = np.setdiff1d(rtl["sat_loop_cycles"], flags)
    assert missing.size == 0 and extra.size == 0, \
        f"o_sat_loop differs: missing in cycles {missing.tolist()}, extra in cycles {extra.tolist()}"
    log(f"  o_sat_loop matches the model in all {flags.size} cycles in which it is asserted")
    compare(rtl, ref)

def test_freeze(binaries):
    log("integrator frozen, proportional path active")
    x = qpsk(20000, 28e6, 200, 44)
    cfg = {"inc": increment(28e6), "loop_en": 1, "freeze": 1, "kp": (1, 3), "ki": (1, 12)}
    rtl = simulate(binaries, "freeze", x, cfg)
    check_protocol(rtl)
    assert np.all(rtl["integ"] == 0)
    compare(rtl, reference(x, cfg, rtl["cycles"]))


CHANGE_CASES = [
    # name, second configuration, cycles after an on-time strobe (None: a fixed cycle)
    ("rate_and_gains", {"inc": increment(28e6) + 40000, "loop_en": 1, "freeze": 0, "kp": (3, 4), "ki": (5, 14)}, None),
    ("freeze", dict(BASE_28M, freeze=1), None),
    ("loop_off", dict(BASE_28M, loop_en=0), None),
    ("gains_inside_update", dict(BASE_28M, kp=(3, 4), ki=(5, 14)), 6),
]


@pytest.mark.parametrize("name,second,after", CHANGE_CASES, ids=[c[0] for c in CHANGE_CASES])
def test_config_change(binaries, name, second, after):
    x = qpsk(30000, 28e6, 200, 45)
    change_at = 15001
    if after is not None:
        # Place the change between the gain read (c + 5) and the integrator write (c + 8)
        plain = timing.run(x[:, 0], x[:, 1], BASE_28M)
        on_time = plain["strobe_cycle"][plain["last"] == 1]
        change_at = int(on_time[on_time >= 15000][0]) + after
    log(f"configuration change {name} in cycle {change_at}")
    extra = [f"+change_at={change_at}"] + config_args(second, "2")
    rtl = simulate(binaries, f"change_{name}", x, BASE_28M, extra=extra)
    check_protocol(rtl)
    compare(rtl, reference(x, [(0, BASE_28M), (change_at, second)], rtl["cycles"]))


def run_double_change(binaries, name, gap):
    """Two rate changes gap cycles apart, with the second one compared against the model."""
    x = qpsk(30000, 28e6, 200, 47)
    first, second = 15001, 15001 + gap
    middle = dict(BASE_28M, inc=increment(36e6))
    last = dict(BASE_28M, inc=increment(20e6))
    log(f"{name}: increment changes in cycles {first} and {second}")
    extra = [f"+change_at={first}", f"+change2_at={second}"] + config_args(middle, "2") + config_args(last, "3")
    rtl = simulate(binaries, name, x, BASE_28M, extra=extra)
    check_protocol(rtl)
    compare(rtl, reference(x, [(0, BASE_28M), (first, middle), (second, last)], rtl["cycles"]))


def test_inc_changes_apart(binaries):
    run_double_change(binaries, "inc_apart", 40)


def test_inc_changes_close(binaries):
    run_double_change(binaries, "inc_close", 10)


def test_reset_while_running(binaries):
    log("datapath reset in the middle of a locked run")
    x = qpsk(40000, 28e6, -200, 46)
    cfg = {"inc": increment(28e6), "loop_en": 1, "freeze": 0, "kp": (1, 3), "ki": (1, 12)}
    reset_at, reset_len = 20011, 8
    rtl = simulate(binaries, "reset_mid", x, cfg, extra=[f"+reset_at={reset_at}", f"+reset_len={reset_len}"])
    check_protocol(window(rtl, 0, reset_at))
    check_protocol(window(rtl, reset_at + reset_len, rtl["cycles"]))
    before = window(rtl, 0, reset_at)
    compare(before, reference(x[:, :, :reset_at], cfg, reset_at), counts=False)
    restart = reset_at + reset_len
    after = window(rtl, restart, rtl["cycles"])
    compare(after, reference(x[:, :, restart:], cfg, rtl["cycles"] - restart), counts=False)
    assert rtl["integ"][reset_at + 1:restart + 1].max() == 0, "integrator not cleared by the reset"


@pytest.mark.parametrize("seed", [51, 52, 53])
def test_random(binaries, seed):
    rng = np.random.default_rng(seed)
    cfg = {"inc": int(rng.integers(1 << 26, 1 << 31)), "loop_en": 1,
           "kp": (int(rng.integers(0, 16)), int(rng.integers(0, 12))),
           "ki": (int(rng.integers(0, 16)), int(rng.integers(4, 20)))}
    log(f"random seed {seed}: {cfg}")
    x = noise(10000, seed, scale=float(rng.uniform(1000, 20000)))
    rtl = simulate(binaries, f"random_{seed}", x, cfg)
    check_protocol(rtl)
    compare(rtl, reference(x, cfg, rtl["cycles"]))


@pytest.mark.slow
@pytest.mark.parametrize("baud,ppm", [(6e6, 200), (110e6, -200)])
def test_lock_long(request, binaries, baud, ppm):
    if "slow" not in (request.config.option.markexpr or ""):
        pytest.skip("long case, select it with -m slow")
    log(f"long run: {baud / 1e6:.0f} Mbaud, {ppm:+d} ppm")
    gains = {6e6: ((7, 7), (13, 16)), 110e6: ((1, 3), (1, 14))}[baud]
    x = qpsk(400000, baud, ppm, 61)
    cfg = {"inc": increment(baud), "loop_en": 1, "kp": gains[0], "ki": gains[1]}
    rtl = simulate(binaries, f"long_{int(baud / 1e6)}m", x, cfg)
    check_protocol(rtl)
    compare(rtl, reference(x, cfg, rtl["cycles"]))
    check_lock(rtl, baud, ppm, cfg)


# Clock enable

def stop_pattern(count, rng, stops, longest, tail=500):
    """Enable per input sample with random stops of 1 to `longest` cycles, high at the end."""
    enable = np.ones(count, np.int64)
    for start in rng.choice(np.arange(100, count - tail - longest), stops, replace=False):
        enable[start:start + int(rng.integers(1, longest + 1))] = 0
    return enable


def running_index(rtl, enable, first=0):
    """A dump from cycle `first` on, on the sample index that counts only cycles with the enable high.

    Checks on the way that no strobe comes in a stopped cycle and that o_integ holds across one.
    """
    cycles = rtl["cycles"]
    full = np.ones(cycles, np.int64)
    full[:enable.size] = enable
    rows = rtl["strobes"]
    assert np.all(full[rows[:, 0]] == 1), "strobe in a cycle with the enable low"
    stopped = np.flatnonzero(full[first:-1] == 0) + first
    held = rtl["integ"][stopped + 1] == rtl["integ"][stopped]
    assert held.all(), f"o_integ changed after the stopped cycle {stopped[~held][0]}"
    index = np.cumsum(full[first:]) - 1
    kept = full[first:] == 1
    rows = rows[rows[:, 0] >= first].copy()
    rows[:, 0] = index[rows[:, 0] - first]
    log(f"  {stopped.size} stopped cycles, {int(kept.sum())} cycles running")
    return {"strobes": rows, "integ": rtl["integ"][first:][kept], "cycles": int(kept.sum()),
            "sat_nco": rtl.get("sat_nco"), "sat_loop": rtl.get("sat_loop")}


@pytest.mark.parametrize("build", ["large", "small"])
def test_enable_stops(binaries, build):
    log(f"{build}: stops of 1 to 400 cycles in a locked 28 Mbaud run")
    rng = np.random.default_rng(71)
    x = qpsk(40000, 28e6, 200, 72)
    enable = stop_pattern(x.shape[2], rng, 40, 400)
    cfg = dict(BASE_28M)
    rtl = simulate(binaries, f"enable_stops_{build}", x, cfg, build=build, enable=enable)
    running = running_index(rtl, enable)
    check_protocol(running)
    kept = enable == 1
    compare(running, reference(x[:, :, kept], cfg, running["cycles"], build=build))


def test_saturation_with_stops(binaries):
    log("full-scale noise with large gains, stops starting on loop clamps: each clamp counted once")
    rng = np.random.default_rng(74)
    taken = noise(12000, 75)
    cfg = {"inc": 0x3000_0000, "loop_en": 1, "kp": (15, 0), "ki": (15, 0)}
    ref = reference(taken, cfg, taken.shape[2])
    clamps = ref["sat_loop_cycles"]
    assert clamps.size >= 8, "stimulus did not saturate the loop"

    # Insert a stop just before every other clamp of the run without stops, on lost samples of its own
    pieces, lost, position = [], [], 0
    for index in clamps[::2]:
        pieces += [np.ones(index - position, np.int64), np.zeros(int(rng.integers(1, 60)), np.int64)]
        position = index
    pieces.append(np.ones(taken.shape[2] - position, np.int64))
    enable = np.concatenate(pieces)
    x = noise(enable.size, 76)
    x[:, :, enable == 1] = taken
    log(f"  {clamps.size} loop clamps, {len(clamps[::2])} stops")

    rtl = simulate(binaries, "saturation_stops", x, cfg, enable=enable)
    running = running_index(rtl, enable)
    check_protocol(running)
    compare(running, reference(taken, cfg, running["cycles"]))


def test_reset_while_stopped(binaries):
    log("datapath reset with the enable low in the middle of a locked run")
    x = qpsk(40000, 28e6, -200, 73)
    cfg = dict(BASE_28M)
    reset_at, reset_len = 20011, 8
    enable = np.ones(x.shape[2], np.int64)
    enable[reset_at - 150:reset_at + 250] = 0
    rtl = simulate(binaries, "reset_stopped", x, cfg, enable=enable,
                   extra=[f"+reset_at={reset_at}", f"+reset_len={reset_len}"])
    log(f"  o_integ {rtl['integ'][reset_at]} before the reset, {rtl['integ'][reset_at + 1]} after")
    assert rtl["integ"][reset_at] != 0, "integrator still at zero before the reset"
    assert rtl["integ"][reset_at + 1] == 0, "the reset did not reach the stopped unit"

    before = running_index(window(rtl, 0, reset_at), enable[:reset_at])
    check_protocol(before)
    compare(before, reference(x[:, :, :reset_at][:, :, enable[:reset_at] == 1], cfg, before["cycles"]),
            counts=False)

    restart = reset_at + reset_len
    after = running_index(rtl, enable, first=restart)
    check_protocol(after)
    kept = enable[restart:] == 1
    compare(after, reference(x[:, :, restart:][:, :, kept], cfg, after["cycles"]), counts=False)
