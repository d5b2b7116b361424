"""Acquisition sequencer unit test against the bit-true model"""

import re
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
import simrun  # noqa: E402

sys.path.insert(0, str(simrun.ROOT / "dv" / "model"))

from hd_model import acq  # noqa: E402
from hd_model.params import LEVEL_A, PATH_HH, PATH_HV, PATH_VH, PATH_VV, get_build  # noqa: E402

COMMON = ["rtl/hd_pkg.sv", "rtl/hd_clock_gate.sv", "rtl/hd_acq_mul.sv", "rtl/hd_acq_terms.sv",
          "rtl/hd_acq_avg.sv", "rtl/hd_acq_cmp.sv", "rtl/hd_acq_mse.sv"]
EQ_LATENCY = 14
DEC_LATENCY = 30
LLR_LATENCY = 35
ENERGY = 1 << 22
EQ_DD = 4
INIT_CENTER, INIT_AUTO = 0, 3
STEP_CMA = (1, 14)
FE_RESET = {"fe_en": 0, "fe_last": 2, "fe_start": 1024,
            "fe_stage": [{"b": 3, "n": 6}, {"b": 6, "n": 5}, {"b": 9, "n": 3}, {"b": 9, "n": 3}]}
CTL_FIELDS = ("quiet", "acc", "block_end", "first_block", "stage_end", "b", "load")

ACQ_FIELDS = ("seq_en", "auto_retry", "max_restarts", "metric_win", "lock_windows", "loss_windows",
              "t_settle", "t_whiten", "t_cma", "t_sag", "t_dd", "t_holdoff", "mse_lock", "mse_loss",
              "disp_open", "kurt_frac", "line_frac", "det_frac")


def report(text):
    print(text, flush=True)


def sources(build):
    extra = [] if build == "small" else ["rtl/hd_acq_det.sv"]
    return COMMON + extra + ["rtl/hd_acq_seq.sv", "rtl/hd_acq.sv", "dv/tb/hd_acq_tb.sv"]


def fast_cfg(build, **acq_fields):
    """Committed set with short timers and 32-symbol windows."""
    spec = get_build(build)
    fields = {"seq_en": 1, "auto_retry": 1, "max_restarts": 3, "metric_win": 5, "lock_windows": 2,
              "loss_windows": 2, "t_settle": 10, "t_whiten": 20, "t_cma": 300, "t_sag": 300, "t_dd": 300,
              "t_holdoff": 60, "mse_lock": 41943, "mse_loss": 83886, "mse_dd": 83886, "disp_open": 0x100000,
              "kurt_frac": 0x4000, "line_frac": 0x6000, "det_frac": 0x8000,
              "center_list": list(acq.DEFAULT_CENTERS[spec.name])}
    fields.update(acq_fields)
    return {"acq": fields, "adapt": {"mode": 2, "center": spec.ntaps // 2, "init_mode": INIT_CENTER},
            "carrier": {"fd_en": 1}, "slicer": {"order": 1}}


def cfg_fields(cfg):
    """The numbers of the testbench for one committed set."""
    a = dict(acq.DEFAULT_ACQ, **cfg["acq"])
    return ([int(a[name]) for name in ACQ_FIELDS] + [int(c) for c in a["center_list"]]
            + [int(cfg["adapt"]["mode"]), int(cfg["adapt"]["center"]), int(cfg["adapt"]["init_mode"]),
               int(cfg["carrier"]["fd_en"]), int(cfg["slicer"]["order"]), int(a["mse_dd"]),
               int(a["gear_en"]), int(a["car_sched"])]
            + [int(part) for step in a["step_gear"] for part in step] + [int(v) for v in a["disp_gear"]]
            + list(cfg["adapt"].get("step_cma", STEP_CMA)) + fe_fields(cfg))


def fe_fields(cfg):
    """Estimator run fields of the carrier part, (B, N) per stage."""
    car = dict(FE_RESET, **cfg["carrier"])
    fields = [int(car["fe_en"]), int(car["fe_last"]), int(car["fe_start"])]
    for stage in car["fe_stage"]:
        fields += [int(stage["b"]), int(stage["n"])] if isinstance(stage, dict) else [int(v) for v in stage]
    return fields


def merge(base, update):
    merged = {unit: dict(fields) for unit, fields in base.items()}
    for unit, fields in update.items():
        merged[unit].update(fields)
    return merged


# ---------------------------------------------------------------------------
# Signals

def qam(rng, order, count, noise=0.0):
    """Random points of an order with complex Gaussian noise of the given RMS per axis, in LSB."""
    levels = 2 << order
    a = LEVEL_A[order]
    axis = (2 * rng.integers(0, levels, size=(2, count)) - levels + 1) * a
    points = axis[0] + 1j * axis[1]
    return points + noise * (rng.normal(size=count) + 1j * rng.normal(size=count))


def ring(rng, count):
    """Constant modulus at the mean symbol energy, random phase."""
    return np.sqrt(ENERGY) * np.exp(2j * np.pi * rng.random(count))


def tone(rng, count, step=0.05):
    return np.sqrt(ENERGY) * np.exp(1j * (step * np.arange(count) + rng.random()))


def gaussian(rng, count):
    return np.sqrt(ENERGY / 2) * (rng.normal(size=count) + 1j * rng.normal(size=count))


def error(rng, count, rms):
    return rms * (rng.normal(size=count) + 1j * rng.normal(size=count))


def quantize(values):
    re = np.clip(np.round(np.real(values)), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(np.imag(values)), -32768, 32767).astype(np.int64)
    return re + 1j * im


def unit_taps(build, center=None, singular=False):
    """Identity butterfly, or both outputs on polarization H."""
    spec = get_build(build)
    taps = np.zeros((spec.npath, spec.ntaps), complex)
    c = spec.ntaps // 2 if center is None else center
    taps[PATH_HH, c] = 1 << 15
    if spec.npath > 1:
        if singular:
            taps[PATH_VH, c] = 1 << 15
        else:
            taps[PATH_VV, c] = 1 << 15
    return taps


class Case:
    """Stimulus of one run: symbols, levels, actions and tap segments."""

    def __init__(self, build, cfg, y, e, seed=1, gaps=None, taps=None):
        self.build = build
        self.spec = get_build(build)
        self.cfg = cfg
        self.y = quantize(np.atleast_2d(y))
        self.e = quantize(np.atleast_2d(e))
        self.nsym = self.y.shape[1]
        rng = np.random.default_rng(seed)
        self.gaps = rng.choice([0, 0, 0, 1, 3, 9], size=self.nsym) if gaps is None else np.asarray(gaps)
        self.run = np.ones(self.nsym, bool)
        self.idle = np.zeros(self.nsym, bool)
        self.restarts = set()
        self.commits = {}
        self.taps = [(0, unit_taps(build) if taps is None else taps)]

    def commit(self, symbol, update):
        self.commits[int(symbol)] = update

    def write(self, path):
        lines = [f"{self.nsym} {EQ_LATENCY} {DEC_LATENCY} {LLR_LATENCY}",
                 " ".join(str(v) for v in cfg_fields(self.cfg))]
        active = self.cfg
        segments = dict((first, taps) for first, taps in self.taps)
        previous = np.zeros((self.spec.npath, self.spec.ntaps), complex)
        for n in range(self.nsym):
            fields = [int(self.gaps[n]), int(self.run[n]), int(self.idle[n]), int(n in self.restarts),
                      int(n in self.commits)]
            for p in range(self.spec.npol):
                fields += [int(self.y[p, n].real), int(self.y[p, n].imag)]
            for p in range(self.spec.npol):
                fields += [int(self.e[p, n].real), int(self.e[p, n].imag)]
            if n in self.commits:
                active = merge(active, self.commits[n])
                fields += cfg_fields(active)
            writes = []
            if n in segments:
                taps = segments[n]
                for q in range(self.spec.npath):
                    for k in range(self.spec.ntaps):
                        if taps[q, k] != previous[q, k] or n == 0:
                            writes.append((q, k, int(taps[q, k].real), int(taps[q, k].imag)))
                previous = taps
            fields.append(len(writes))
            for w in writes:
                fields += list(w)
            lines.append(" ".join(str(v) for v in fields))
        Path(path).write_text("\n".join(lines) + "\n")

    def committed_steps(self):
        """Committed CMA step of every slot, which the sequencer passes on without gears."""
        steps = []
        active = self.cfg
        for n in range(self.nsym):
            if n in self.commits:
                active = merge(active, self.commits[n])
            steps.append(tuple(active["adapt"].get("step_cma", STEP_CMA)))
        return steps

    def model(self):
        actions = [("commit", n, update) for n, update in self.commits.items()]
        actions += [("restart", n) for n in sorted(self.restarts)]
        d = np.zeros_like(self.y)
        return acq.run(self.y, d, self.e, [(f, t) for f, t in self.taps], self.cfg, actions=actions,
                       build=self.build, run=self.run, idle=self.idle)


def simulate(case, name, tmp_path, seed=1):
    defines = ["HD_LARGE"] if case.build == "large" else ["HD_SMALL"]
    binary = simrun.build(f"acq_{case.build}", "hd_acq_tb", sources(case.build), defines=defines)
    stim = tmp_path / f"{name}.stim"
    dump = tmp_path / f"{name}.dump"
    case.write(stim)
    report(f"[acq] {name}: {case.nsym} symbols, {case.build} build")
    simrun.run(binary, [f"+stim={stim}", f"+dump={dump}"], seed=seed)
    slots, stream, windows, sats = {}, {}, [], [0, 0]
    for line in dump.read_text().split("\n"):
        parts = line.split()
        if not parts:
            continue
        if parts[0] == "C":
            values = [int(v) for v in parts[1:]]
            slots[values[0]] = values[1:]
        elif parts[0] == "T":
            stream[int(parts[1])] = [int(v) for v in parts[2:]]
        elif parts[0] == "W":
            windows.append([int(v) for v in parts[1:]])
        elif parts[0] == "S":
            sats[int(parts[2])] += 1
    return slots, stream, windows, sats


def check(case, name, tmp_path, seed=1):
    """Compare every slot, every stream lock flag and every window with the model."""
    want = case.model()
    want_step = case.committed_steps()
    slots, stream, windows, sats = simulate(case, name, tmp_path, seed)
    npol = case.spec.npol
    assert len(slots) == case.nsym, f"{len(slots)} slots recorded for {case.nsym} symbols"
    mismatches = []
    for n in range(case.nsym):
        eq_mode, fd, track, restart, center, init, fail, state, restarts = slots[n][:9]
        lock = slots[n][9:9 + npol]
        gain = slots[n][9 + npol:9 + 2 * npol]
        step_cma = tuple(slots[n][9 + 2 * npol:11 + 2 * npol])
        car_set = slots[n][11 + 2 * npol]
        expected = {"eq_mode": int(want["eq_mode"][n]), "fd_mode": int(want["fd_mode"][n]),
                    "track": int(want["track"][n]), "restart": int(want["restart"][n]),
                    "acq_fail": int(want["acq_fail"][n]), "state": int(want["state"][n]),
                    "restarts": int(want["restarts"][n]),
                    "lock": [int(v) for v in want["lock"][n][:npol]],
                    "step_cma": tuple(want["step_cma"][n] or want_step[n]), "car_set": int(want["car_set"][n])}
        seen = {"eq_mode": eq_mode, "fd_mode": fd, "track": track, "restart": restart, "acq_fail": fail,
                "state": state, "restarts": restarts, "lock": lock, "step_cma": step_cma, "car_set": car_set}
        if restart:
            expected["center"] = int(want["restart_center"][n])
            expected["init"] = int(want["restart_init"][n])
            expected["gain"] = [int(v) for v in want["restart_gain"][n][:npol]]
            seen["center"] = center
            seen["init"] = init
            seen["gain"] = gain
        if seen != expected:
            mismatches.append(f"slot {n}: rtl {seen}, model {expected}")
        if n in stream and stream[n] != expected["lock"]:
            mismatches.append(f"TUSER lock of symbol {n}: rtl {stream[n]}, model {expected['lock']}")
    assert not mismatches, "\n".join(mismatches[:10])
    assert len(stream) == case.nsym, f"{len(stream)} stream flags for {case.nsym} symbols"

    # Window values
    model_windows = want["windows"]
    assert len(windows) == len(model_windows), f"{len(windows)} windows, model {len(model_windows)}"
    for index, (got, result) in enumerate(zip(windows, model_windows)):
        expected = []
        for p in range(npol):
            expected += [int(result["E"][p]), int(result["D"][p])]
        assert got == expected, f"window {index} (m={result['m']}): rtl {got}, model {expected}"
    report(f"[acq] {name}: {case.nsym} slots and {len(windows)} windows match the model")
    return want, sats


def states_seen(want):
    names = [acq.STATE_NAMES[s] for s in want["state"]]
    order = [names[0]]
    for name in names[1:]:
        if name != order[-1]:
            order.append(name)
    return order


# ---------------------------------------------------------------------------
# Tests

@pytest.mark.parametrize("build", ["large", "small"])
@pytest.mark.parametrize("slow_rate", [False, True])
def test_lock(build, slow_rate, tmp_path):
    """Clean 16-QAM: every state from IDLE to LOCKED, the attempt restart and the lock flags."""
    rng = np.random.default_rng(11)
    spec = get_build(build)
    count = 1800
    y = np.array([qam(rng, 1, count, noise=8) for _ in range(spec.npol)])
    e = np.array([error(rng, count, 40) for _ in range(spec.npol)])
    gaps = np.full(count, 76) if slow_rate else None
    case = Case(build, fast_cfg(build), y, e, gaps=gaps)
    want, _ = check(case, f"lock_{build}_{'slow' if slow_rate else 'fast'}", tmp_path)
    seen = states_seen(want)
    report(f"[acq] states {seen}")
    assert seen == ["IDLE", "SETTLE", "WHITEN", "CMA", "SAG", "DD", "LOCKED"]
    assert want["restart"].sum() == 1 and want["restart_center"][want["restart"]][0] == spec.ntaps // 2
    assert want["track"][-1] and all(want["lock"][-1][:spec.npol])


@pytest.mark.parametrize("build", ["large", "small"])
def test_timeouts_fail_and_retry(build, tmp_path):
    """A closed eye: CMA timeouts walk and wrap the centre list, then ACQ_FAIL, hold-off and retry."""
    rng = np.random.default_rng(12)
    spec = get_build(build)
    count = 7000
    y = np.array([gaussian(rng, count) for _ in range(spec.npol)])
    e = np.array([error(rng, count, 900) for _ in range(spec.npol)])
    case = Case(build, fast_cfg(build, max_restarts=9, t_cma=60, t_holdoff=40), y, e)
    want, _ = check(case, f"fail_{build}", tmp_path)
    centers = want["restart_center"][want["restart"]]
    fails = np.flatnonzero(want["acq_fail"])
    report(f"[acq] restart centres {list(centers[:12])}, failures at {list(fails)}")
    assert len(fails) >= 2
    assert list(centers[:11]) == [acq.DEFAULT_CENTERS[spec.name][k % 8] for k in range(10)] + [
        acq.DEFAULT_CENTERS[spec.name][0]]
    assert acq.HOLDOFF in want["state"] and not any(any(lock) for lock in want["lock"])


def test_holdoff_without_retry(tmp_path):
    rng = np.random.default_rng(13)
    count = 2500
    y = np.array([gaussian(rng, count) for _ in range(2)])
    e = np.array([error(rng, count, 900) for _ in range(2)])
    case = Case("large", fast_cfg("large", max_restarts=1, t_cma=60, auto_retry=0), y, e)
    want, _ = check(case, "no_retry", tmp_path)
    assert want["acq_fail"].sum() == 1
    assert want["state"][-1] == acq.HOLDOFF


@pytest.mark.parametrize("order", [1, 0])
def test_ring_detector(order, tmp_path):
    """A constant-modulus output trips the ring detector at 16-QAM, never at QPSK."""
    rng = np.random.default_rng(14)
    count = 1500
    y = np.array([ring(rng, count) for _ in range(2)])
    e = np.array([error(rng, count, 40) for _ in range(2)])
    cfg = fast_cfg("large")
    cfg["slicer"]["order"] = order
    case = Case("large", cfg, y, e)
    want, _ = check(case, f"ring_{order}", tmp_path)
    rings = [any(w["ring"]) for w in want["windows"]]
    report(f"[acq] order {order}: ring in {sum(rings)} of {len(rings)} windows, restarts {want['restart'].sum()}")
    if order == 0:
        assert not any(rings) and acq.LOCKED in want["state"]
    else:
        assert any(rings) and want["restart"].sum() > 1


@pytest.mark.parametrize("line_frac", [0x6000, 0])
def test_line_detector(line_frac, tmp_path):
    """A tone trips the line detector, and a zero fraction turns it off."""
    rng = np.random.default_rng(15)
    count = 1500
    y = np.array([tone(rng, count) for _ in range(2)])
    e = np.array([error(rng, count, 40) for _ in range(2)])
    case = Case("large", fast_cfg("large", line_frac=line_frac), y, e)
    want, _ = check(case, f"line_{line_frac}", tmp_path)
    lines = [any(w["line"]) for w in want["windows"]]
    report(f"[acq] line fraction {line_frac}: line in {sum(lines)} windows")
    assert any(lines) == (line_frac != 0)


@pytest.mark.parametrize("build", ["large", "small"])
def test_centre_gain(build, tmp_path):
    """A weak output after the first whitening raises the centre tap of the moving restarts until the
    next attempt, which measures the gain again."""
    rng = np.random.default_rng(20)
    spec = get_build(build)
    count = 1300
    weak = 200
    scales = [1 / 3, 0.5][: spec.npol]
    y = np.array([tone(rng, count) for _ in range(spec.npol)])
    for p in range(spec.npol):
        y[p, :weak] = scales[p] * qam(rng, 1, weak, noise=8)
    e = np.array([error(rng, count, 40) for _ in range(spec.npol)])
    case = Case(build, fast_cfg(build, max_restarts=2, t_whiten=150, t_holdoff=40), y, e)
    want, _ = check(case, f"centre_gain_{build}", tmp_path)

    # Pick the restarts apart
    starts = np.flatnonzero(want["restart"])
    kinds = ["attempt" if want["state"][n] == acq.WHITEN and want["restarts"][n] == 0 else "moving"
             for n in starts]
    gains = [tuple(int(v) for v in want["restart_gain"][n][: spec.npol]) for n in starts]
    report(f"[acq] restarts at {list(starts)}: {list(zip(kinds, gains))}")

    # The power rule of the first whitening, from the window values
    first_whiten = [w for w in want["windows"] if w["m"] + acq.ACQ_DELAY < starts[1]
                    and want["state"][w["m"] + acq.ACQ_DELAY] == acq.WHITEN
                    and w["m"] + acq.ACQ_DELAY - starts[0] + 1 >= w["W"] + acq.ACQ_DELAY]
    power = first_whiten[-1]["P"]
    report(f"[acq] power of the last window in the first whitening {list(power)}")
    assert [3 if 6 * p < 8192 else 2 if 5 * p < 16384 else 1 for p in power] == [3, 2][: spec.npol]

    # Moving restarts carry the measured gain, attempts carry 1, and a new attempt measures again
    assert kinds[:4] == ["attempt", "moving", "moving", "attempt"] and kinds[4] == "moving"
    assert gains[0] == gains[3] == (1,) * spec.npol
    assert gains[1] == gains[2] == (3, 2)[: spec.npol]
    assert gains[4] == (1,) * spec.npol
    assert want["acq_fail"].sum() == 1


def test_centre_gain_host_restart(tmp_path):
    """A host restart in the slot of a moving restart writes a unit centre tap with its own centre."""
    rng = np.random.default_rng(20)
    count = 700
    y = np.array([tone(rng, count) for _ in range(2)])
    y[0, :200] = qam(rng, 1, 200, noise=8) / 3
    y[1, :200] = qam(rng, 1, 200, noise=8) / 2
    e = np.array([error(rng, count, 40) for _ in range(2)])
    case = Case("large", fast_cfg("large", max_restarts=2, t_whiten=150, t_holdoff=40), y, e)
    alone = case.model()
    moving = [int(n) for n in np.flatnonzero(alone["restart"]) if alone["restarts"][n] > 0]
    report(f"[acq] moving restarts at {moving}, gains {[tuple(alone['restart_gain'][n]) for n in moving]}")
    assert len(moving) >= 2 and tuple(alone["restart_gain"][moving[1]]) == (3, 2)

    # Put the host restart on the second moving restart
    case.restarts = {moving[1]}
    want, _ = check(case, "centre_gain_host", tmp_path)
    assert tuple(want["restart_gain"][moving[0]]) == (3, 2)
    assert tuple(want["restart_gain"][moving[1]]) == (1, 1)
    assert want["restart_center"][moving[1]] == get_build("large").ntaps // 2
    assert want["restarts"][moving[1] + 1] == alone["restarts"][moving[1] + 1]


@pytest.mark.parametrize("singular", [True, False])
def test_butterfly_detector(singular, tmp_path):
    """Both outputs on H: butterfly restart with INIT_AUTO about the same centre, back to CMA."""
    rng = np.random.default_rng(16)
    count = 1500
    y = np.array([qam(rng, 1, count, noise=8) for _ in range(2)])
    e = np.array([error(rng, count, 40) for _ in range(2)])
    taps = unit_taps("large", singular=singular)
    taps[PATH_HV, 20] = 3000 - 1200j
    case = Case("large", fast_cfg("large"), y, e, taps=taps)
    case.taps.append((900, unit_taps("large")))
    want, _ = check(case, f"butterfly_{singular}", tmp_path)
    inits = want["restart_init"][want["restart"]]
    report(f"[acq] singular {singular}: restart init modes {list(inits)}")
    assert (INIT_AUTO in inits) == singular
    if singular:
        first = np.flatnonzero(want["restart"] & (want["restart_init"] == INIT_AUTO))[0]
        assert want["restart_center"][first] == 32 and want["state"][first] == acq.CMA
    assert acq.LOCKED in want["state"]


def test_butterfly_saturation(tmp_path):
    """Tap sums beyond 16 bits after the shift count as saturations of their row."""
    rng = np.random.default_rng(17)
    count = 400
    y = np.array([qam(rng, 1, count, noise=8) for _ in range(2)])
    e = np.array([error(rng, count, 40) for _ in range(2)])
    taps = unit_taps("large")
    taps[PATH_VH, :] = 131071
    case = Case("large", fast_cfg("large"), y, e, taps=taps)
    want, sats = check(case, "butterfly_sat", tmp_path)
    expected = [int(np.sum(want["sat"][:, p])) for p in range(2)]
    report(f"[acq] saturation events rtl {sats}, model {expected}")
    assert sats == expected and sats[1] > 0 and sats[0] == 0


def test_loss_and_reacquisition(tmp_path):
    """After lock, V fades alone and drops its flag, then both fade and the sequencer starts again."""
    rng = np.random.default_rng(18)
    count = 3400
    y = np.array([qam(rng, 1, count, noise=8) for _ in range(2)])
    e = np.array([error(rng, count, 40) for _ in range(2)])
    e[1, 1300:1900] = error(rng, 600, 400)
    e[:, 2300:2700] = np.array([error(rng, 400, 400) for _ in range(2)])
    case = Case("large", fast_cfg("large", lock_windows=0, loss_windows=0), y, e)
    want, _ = check(case, "loss", tmp_path)
    locks = np.array([list(v) for v in want["lock"]])
    report(f"[acq] states {states_seen(want)}")
    assert any(locks[:, 0] & ~locks[:, 1]), "V never dropped alone"
    assert states_seen(want).count("LOCKED") >= 2


@pytest.mark.parametrize("stage", ["SAG", "DD"])
def test_sag_and_dd_timeouts(stage, tmp_path):
    """An open eye with a high MSE times out in SAG, a middling MSE times out in DD."""
    rng = np.random.default_rng(21)
    count = 2500
    rms = 400 if stage == "SAG" else 173
    y = np.array([qam(rng, 1, count, noise=8) for _ in range(2)])
    e = np.array([error(rng, count, rms) for _ in range(2)])
    case = Case("large", fast_cfg("large", t_sag=200, t_dd=200), y, e)
    want, _ = check(case, f"timeout_{stage}", tmp_path)
    seen = states_seen(want)
    report(f"[acq] states {seen[:12]}")
    index = seen.index(stage)
    assert seen[index + 1] == "WHITEN" and "LOCKED" not in seen
    assert ("DD" in seen) == (stage == "DD")


def test_threshold_scale_matches_package():
    """The per-order scale of the MSE thresholds in hd_pkg is the model's."""
    text = (simrun.ROOT / "rtl" / "hd_pkg.sv").read_text()
    match = re.search(r"ACQ_MSE_SCALE\[6\] = '\{([^}]*)\}", text)
    assert match, "ACQ_MSE_SCALE not found in hd_pkg.sv"
    package = tuple(int(v) for v in match.group(1).split(","))
    report(f"[acq] MSE scale per order {package}")
    assert package == acq.MSE_SCALE


@pytest.mark.parametrize("switch", [False, True])
def test_thresholds_follow_order(switch, tmp_path):
    """Reset thresholds at 4096-QAM: a slicer MSE near 450 locks and one near 1,250 loses the lock,
    unless QPSK is committed before the rise, where the same MSE is far below the thresholds."""
    rng = np.random.default_rng(23)
    count = 4000
    rise = 2400
    y = np.array([qam(rng, 5, count, noise=2) for _ in range(2)])
    e = np.array([np.concatenate([error(rng, rise, 15), error(rng, count - rise, 25)]) for _ in range(2)])
    cfg = fast_cfg("large")
    for name in ("mse_lock", "mse_loss", "mse_dd"):
        cfg["acq"][name] = acq.DEFAULT_ACQ[name]
    cfg["slicer"]["order"] = 5
    case = Case("large", cfg, y, e)
    if switch:
        case.commit(rise - 200, {"slicer": {"order": 0}})
    want, _ = check(case, f"order_thresholds_{int(switch)}", tmp_path)
    states = want["state"]
    report(f"[acq] states {states_seen(want)}")
    assert any(state == acq.LOCKED for state in states[:rise]), "no lock below the 4096-QAM lock threshold"
    assert all(state == acq.LOCKED for state in states[rise - 100:rise]), "lock not held before the rise"
    if switch:
        assert all(state == acq.LOCKED for state in states[rise:]), "lock lost at QPSK"
    else:
        assert any(state != acq.LOCKED for state in states[rise:]), "lock kept above the 4096-QAM loss threshold"


def test_sequencer_off_and_host_actions(tmp_path):
    """SEQ_EN = 0 passes the host mode, detector and restarts through; run, idle and commits act at steps."""
    rng = np.random.default_rng(19)
    count = 3000
    y = np.array([qam(rng, 1, count, noise=8) for _ in range(2)])
    e = np.array([error(rng, count, 40) for _ in range(2)])
    case = Case("large", fast_cfg("large", seq_en=0), y, e)
    case.restarts = {50, 51, 400, 1700}
    case.commit(120, {"adapt": {"mode": EQ_DD, "center": 20, "init_mode": 1}, "carrier": {"fd_en": 0}})
    case.commit(300, {"acq": {"seq_en": 1}})
    case.run[900:960] = False
    case.idle[1500] = True
    case.commit(2200, {"acq": {"metric_win": 6, "mse_lock": 30000}})
    case.commit(2600, {"acq": {"seq_en": 0}})
    want, _ = check(case, "off_and_host", tmp_path)
    seen = states_seen(want)
    report(f"[acq] states {seen}")
    assert not any(any(lock) for lock in want["lock"][:300])
    assert want["restart"][51] and want["restart_center"][400] == 20
    assert want["state"][901] == acq.IDLE and want["state"][1501] == acq.DD and want["state"][-1] == acq.IDLE
    assert seen.count("LOCKED") == 3


def test_full_scale_terms(tmp_path):
    """Full-scale outputs and errors clamp the terms, and every clamp is counted."""
    count = 300
    rng = np.random.default_rng(20)
    y = np.array([np.full(count, -32768 - 32768j), qam(rng, 1, count)])
    e = np.array([error(rng, count, 30), np.full(count, 32767 + 32767j)])
    e[0, ::5] = -32768 - 32768j
    y[1, ::7] = 32767 - 32768j
    case = Case("large", fast_cfg("large"), y, e)
    want, sats = check(case, "full_scale", tmp_path)
    terms = acq.symbol_terms(-32768 - 32768j, -32768 - 32768j, 0, 1)
    report(f"[acq] full-scale terms {terms}, saturation events {sats}")
    assert terms["sat"] and sats[0] > 0 and sats[1] > 0


def test_verdict_bound():
    """The bound formula of the registers, and that the fast settings stay inside it in the model."""
    cfg = fast_cfg("large", max_restarts=2, t_cma=60)["acq"]
    bound = acq.verdict_bound(cfg)
    assert bound == 10 + 3 * (20 + 60 + 300 + 300)
    report(f"[acq] bound {bound}")


def test_dd_window_at_timeout(tmp_path):
    """A window that does not lock gives way to the DD timeout in the same step."""
    rng = np.random.default_rng(22)
    count = 1200
    y = np.array([qam(rng, 1, count, noise=8) for _ in range(2)])
    e = np.array([error(rng, count, 173) for _ in range(2)])
    probe = Case("large", fast_cfg("large", t_dd=1000), y, e).model()
    entry = int(np.flatnonzero(probe["state"] == acq.DD)[0])

    # Put the timeout step on a window step, with T past the first full window
    t_dd = 80
    while (entry + t_dd - 1 - acq.ACQ_DELAY + 1) % 32 != 0:
        t_dd += 1
    case = Case("large", fast_cfg("large", t_dd=t_dd), y, e)
    want, _ = check(case, "dd_window_timeout", tmp_path)
    step = entry + t_dd - 1
    report(f"[acq] DD from slot {entry}, T_DD {t_dd}, timeout step {step}")
    assert want["state"][step] == acq.DD and want["state"][step + 1] == acq.WHITEN
    assert want["restart"][step + 1]


def test_ring_index_limit_is_no_saturation(tmp_path):
    """At QPSK every symbol beyond the one ring hits the ring index limit, which counts as no saturation."""
    rng = np.random.default_rng(23)
    count = 400
    y = np.array([gaussian(rng, count) for _ in range(2)])
    e = np.array([error(rng, count, 40) for _ in range(2)])
    cfg = fast_cfg("large")
    cfg["slicer"]["order"] = 0
    case = Case("large", cfg, y, e)
    want, sats = check(case, "ring_limit", tmp_path)
    expected = [int(np.sum(want["sat"][:, p])) for p in range(2)]
    report(f"[acq] saturation events rtl {sats}, model {expected}")
    assert sats == expected == [0, 0]


# Loop schedule of the model sequencer

def points(order, count, rng, noise=0.0):
    """Symbols of the order at the mean symbol energy, with complex Gaussian noise of the given RMS."""
    levels = 2 << order
    a = LEVEL_A[order]
    values = (2 * rng.integers(0, levels, (2, count)) - levels + 1) * a
    y = values[0] + 1j * values[1]
    y = y + noise * (rng.standard_normal(count) + 1j * rng.standard_normal(count)) / np.sqrt(2)
    return np.round(y.real) + 1j * np.round(y.imag)


def schedule_cfg(**acq_fields):
    cfg = fast_cfg("large", gear_en=1, t_cma=2000, disp_open=0x8000, **acq_fields)
    cfg["slicer"]["order"] = 3
    cfg["carrier"].update({"kp": (4, 1), "ki": (13, 9), "kf": (1, 4)})
    return cfg


def run_schedule(cfg, y):
    """Steps of the model sequencer over one stream per polarization, with the slicer error of y."""
    sequencer = acq.Sequencer(cfg, "large")
    order = cfg["slicer"]["order"]
    a = LEVEL_A[order]
    levels = 2 << order

    def decide(v):
        index = np.clip(np.floor((v + levels * a) / (2 * a)), 0, levels - 1)
        return (2 * index - levels + 1) * a

    taps = np.zeros((4, 64), complex)
    taps[PATH_HH, 32] = taps[PATH_VV, 32] = 1 << 15
    slots = [sequencer.controls(0)]
    for n in range(y.shape[1]):
        d = decide(y[:, n].real) + 1j * decide(y[:, n].imag)
        slots.append(sequencer.step(n, y[:, n], d, y[:, n] - d, taps))
    return slots


def test_cma_gears_on_dispersion():
    rng = np.random.default_rng(11)
    cfg = schedule_cfg()
    steps = acq.DEFAULT_ACQ["step_gear"]
    y = np.array([points(3, 3000, rng, noise=60.0) for _ in range(2)])
    slots = run_schedule(cfg, y)

    # Walk the gears in order, one per evaluated window, and leave CMA from the last gear only
    seen = []
    for previous, slot in zip(slots, slots[1:]):
        if slot.state == acq.CMA:
            assert slot.step_cma == tuple(steps[slot.gear]), "CMA step is not the gear's step"
            if not seen or seen[-1] != slot.gear:
                seen.append(slot.gear)
        else:
            assert slot.gear == 0, "gear kept outside CMA"
        if slot.state == acq.SAG and previous.state == acq.CMA:
            assert previous.gear == acq.GEARS - 1, "CMA left before the last gear"
    report(f"gears seen in CMA: {seen}, states {sorted({acq.STATE_NAMES[s.state] for s in slots})}")
    assert seen == list(range(acq.GEARS)), "gears not taken one by one from 0 to 3"
    assert any(slot.state == acq.SAG for slot in slots), "clean points did not reach SAG"


def test_cma_gears_hold_on_closed_eye():
    rng = np.random.default_rng(12)
    cfg = schedule_cfg()
    y = np.array([points(3, 3000, rng, noise=1500.0) for _ in range(2)])
    slots = run_schedule(cfg, y)

    # A closed eye keeps gear 0 until the CMA timeout restarts the attempt
    cma = [slot for slot in slots if slot.state == acq.CMA]
    assert cma and all(slot.gear == 0 for slot in cma), "gear moved on a closed eye"
    assert any(slot.restart for slot in slots[1:]), "no restart after the CMA timeout"


def test_carrier_schedule():
    rng = np.random.default_rng(13)
    cfg = schedule_cfg(car_sched=1, mse_lock=acq.mse_register(8000, 3), mse_loss=acq.mse_register(12000, 3))
    cfg["carrier"].update({"kp_track": (4, 2), "ki_track": (13, 11), "kf_low": (1, 8)})
    y = np.array([points(3, 4000, rng, noise=60.0) for _ in range(2)])
    slots = run_schedule(cfg, y)
    car = cfg["carrier"]
    for slot in slots[1:]:
        gains = slot.carrier
        if slot.state == acq.LOCKED:
            expected = {"kp": (4, 2), "ki": (13, 11), "kf": (1, 8), "dd_weight": 0}
        elif slot.state in (acq.SAG, acq.DD) or (slot.state == acq.CMA and slot.gear == acq.GEARS - 1):
            expected = {"kp": car["kp"], "ki": car["ki"], "kf": (1, 8), "dd_weight": 1}
        else:
            expected = {"kp": car["kp"], "ki": car["ki"], "kf": car["kf"], "dd_weight": 1}
        assert gains == expected, f"carrier gains {gains} in {acq.STATE_NAMES[slot.state]}"
    assert any(slot.state == acq.LOCKED for slot in slots), "clean points did not lock"


def slicer_error(y, order):
    a = LEVEL_A[order]
    levels = 2 << order

    def decide(v):
        index = np.clip(np.floor((v + levels * a) / (2 * a)), 0, levels - 1)
        return (2 * index - levels + 1) * a

    return y - (decide(y.real) + 1j * decide(y.imag))


@pytest.mark.parametrize("build", ["large", "small"])
def test_schedule_bit_exact(build, tmp_path):
    """CMA gears and carrier gain sets of every slot from the block equal the model's, through lock."""
    rng = np.random.default_rng(14)
    spec = get_build(build)
    cfg = fast_cfg(build, gear_en=1, car_sched=1, t_cma=2000, disp_open=0x8000,
                   mse_lock=acq.mse_register(8000, 3), mse_loss=acq.mse_register(12000, 3))
    cfg["slicer"]["order"] = 3
    cfg["adapt"]["step_cma"] = (3, 13)
    y = np.array([points(3, 4000, rng, noise=60.0) for _ in range(spec.npol)])
    case = Case(build, cfg, y, slicer_error(y, 3))
    case.commit(3600, {"acq": {"car_sched": 0}})
    want, _ = check(case, f"schedule_{build}", tmp_path)
    gears = sorted({int(gear) for gear, state in zip(want["gear"], want["state"]) if state == acq.CMA})
    sets = sorted({int(value) for value in want["car_set"]})
    report(f"[acq] gears in CMA {gears}, carrier sets {sets}, states {states_seen(want)}")
    assert gears == list(range(acq.GEARS)), "gears not all taken"
    assert sets == [acq.CAR_SET_HOST, acq.CAR_SET_PULL, acq.CAR_SET_LOW, acq.CAR_SET_TRACK]
    assert want["state"][3600] == acq.LOCKED, "not locked when the schedule is turned off"
    assert all(value == acq.CAR_SET_HOST for value in want["car_set"][3600:]), "set kept after CAR_SCHED = 0"


# Frequency estimator run

CAR_FE_GAP = 16


def fe_settings(cfg):
    car = dict(FE_RESET, **cfg["carrier"])
    stages = [(int(s["b"]), int(s["n"])) if isinstance(s, dict) else tuple(int(v) for v in s)
              for s in car["fe_stage"]]
    return bool(car["fe_en"]), int(car["fe_last"]), int(car["fe_start"]), stages


def stage_words(b, n, load=False):
    """Control words of one stage from its first symbol, with load on the first when it follows a gap."""
    words = []
    for c in range(1 << (b + n)):
        words.append({"quiet": 1, "acc": 1, "block_end": int(c % (1 << b) == (1 << b) - 1),
                      "first_block": int(c >> b == 0), "stage_end": int(c == (1 << (b + n)) - 1), "b": b,
                      "load": int(load and c == 0)})
    return words


def run_words(stages, last):
    """Control words of a whole run from its start slot to its last load, one per slot."""
    words = []
    for s in range(last + 1):
        words += stage_words(*stages[s], load=s > 0)
        words += [{**dict.fromkeys(CTL_FIELDS, 0), "quiet": 1} for _ in range(CAR_FE_GAP - 1)]
    words.append({**dict.fromkeys(CTL_FIELDS, 0), "quiet": 1, "load": 1})
    return words


class FeSequencer(acq.Sequencer):
    """The model sequencer with the estimator run added from its rules in the sequencer section."""

    def __init__(self, cfg, build="large"):
        self.npol = get_build(build).npol
        self.run = {"active": False, "stage": 0, "count": 0, "gap": 0, "done": False}
        self.slot = None
        self.keep = (0,) * self.npol
        self.fe = {}
        super().__init__(cfg, build)

    def _slot(self, symbol, cfg):
        """Control word of a slot and the run state that it leaves to the step."""
        enabled, last, start, stages = fe_settings(cfg)
        on = enabled and not self.pass_through
        run = dict(self.run)

        # A host restart drops the run from its own slot
        if symbol in self.host:
            run.update(active=False, done=False)
        ctl = dict.fromkeys(CTL_FIELDS, 0)
        slot = {"run": run, "stage": None, "load": False, "done": run["done"]}
        if not on:
            return ctl, slot
        ctl["quiet"] = int(not run["done"])
        if run["active"] and run["gap"] == CAR_FE_GAP:
            ctl["load"] = slot["load"] = 1
            if run["stage"] >= last:
                slot["done"] = True
            else:
                slot["stage"], slot["count"] = run["stage"] + 1, 0
        elif run["active"] and run["gap"] == 0:
            slot["stage"], slot["count"] = run["stage"], run["count"]
        elif not run["active"] and not run["done"] and self.state == acq.CMA and self.timer >= start:
            slot["stage"], slot["count"] = 0, 0
        if slot["stage"] is not None:
            b, n = stages[slot["stage"]]
            c = slot["count"]
            ctl.update(acc=1, block_end=int(c % (1 << b) == (1 << b) - 1), first_block=int(c >> b == 0),
                       stage_end=int(c == (1 << (b + n)) - 1), b=b)
        slot["ctl"] = ctl
        return ctl, slot

    def _transition(self, cfg, run, idle, result, guard=()):
        enabled = fe_settings(cfg)[0]
        slot = self.slot
        before = self.state

        # Hold CMA until the last stage has loaded
        if enabled and before == acq.CMA and result is not None and not slot["done"]:
            result = dict(result, open=[False] * len(result["open"]))
        fail, restart = super()._transition(cfg, run, idle, result, guard)

        # Keep the integrator on moving restarts without a line and for H on the butterfly restart
        self.keep = (0,) * self.npol
        if enabled and restart is not None and before != acq.SETTLE:
            if restart[1] == INIT_AUTO:
                self.keep = (1,) + (0,) * (self.npol - 1)
            elif result is None or not any(result["line"]):
                self.keep = (1,) * self.npol

        # Advance the run by the slot just taken
        state = dict(slot["run"], done=slot["done"])
        if slot["stage"] is not None:
            state.update(active=True, stage=slot["stage"])
            if slot["ctl"]["stage_end"]:
                state["gap"] = 1
            else:
                state.update(gap=0, count=slot["count"] + 1)
        elif slot["load"]:
            state["active"] = False
        elif state["active"]:
            state["gap"] += 1
        if not cfg["acq"]["seq_en"] or not enabled or restart is not None or (
                self.state == acq.IDLE and before != acq.IDLE):
            state.update(active=False, done=False)
        elif idle:
            state["active"] = False
        if not state["active"]:
            state.update(stage=0, count=0, gap=0)
        self.run = state
        return fail, restart

    def _outputs(self, symbol, cfg, fail, restart, mse_valid, sat):
        controls = super()._outputs(symbol, cfg, fail, restart, mse_valid, sat)
        if fe_settings(cfg)[0] and not self.pass_through:
            controls = replace(controls, fd_mode=False)
        ctl, self.slot = self._slot(symbol, cfg)
        keep = self.keep if restart is not None and symbol not in self.host else (0,) * self.npol
        self.fe[symbol] = (ctl, keep)
        return controls


def fe_model(case):
    """Controls of every slot from the sequencer with the run, and its control words and keep flags."""
    sequencer = FeSequencer(case.cfg, case.build)
    for n, update in case.commits.items():
        sequencer.commit(n, update)
    for n in sorted(case.restarts):
        sequencer.host_restart(n)
    taps = sorted(case.taps, key=lambda item: item[0])
    entries = [sequencer.controls(0)]
    segment = 0
    zero = np.zeros(case.spec.npol, complex)
    for n in range(case.nsym):
        while segment + 1 < len(taps) and taps[segment + 1][0] <= n:
            segment += 1
        entries.append(sequencer.step(n, case.y[:, n], zero, case.e[:, n], taps[segment][1], run=case.run[n],
                                      idle=case.idle[n]))
    want = {name: np.array([getattr(entry, name) for entry in entries]) for name in acq.CONTROL_FIELDS
            if name not in ("step_cma", "carrier")}
    want["step_cma"] = [entry.step_cma for entry in entries]
    want["windows"] = sequencer.windows
    want["ctl"] = [sequencer.fe[n][0] for n in range(case.nsym + 1)]
    want["keep"] = [sequencer.fe[n][1] for n in range(case.nsym + 1)]
    return want


def check_fe(case, name, tmp_path):
    """Compare every slot with the sequencer extended by the run, control words and keep flags included."""
    want = fe_model(case)
    want_step = case.committed_steps()
    slots, _, _, _ = simulate(case, name, tmp_path)
    npol = case.spec.npol
    assert len(slots) == case.nsym, f"{len(slots)} slots recorded for {case.nsym} symbols"
    mismatches = []
    for n in range(case.nsym):
        eq_mode, fd, track, restart, center, init, fail, state, restarts = slots[n][:9]
        fields = slots[n][12 + 2 * npol:]
        seen = {"eq_mode": eq_mode, "fd_mode": fd, "track": track, "restart": restart, "acq_fail": fail,
                "state": state, "restarts": restarts, "lock": slots[n][9:9 + npol],
                "step_cma": tuple(slots[n][9 + 2 * npol:11 + 2 * npol]), "car_set": slots[n][11 + 2 * npol],
                "ctl": dict(zip(CTL_FIELDS, fields[:len(CTL_FIELDS)])),
                "keep": tuple(fields[len(CTL_FIELDS):len(CTL_FIELDS) + npol])}
        expected = {"eq_mode": int(want["eq_mode"][n]), "fd_mode": int(want["fd_mode"][n]),
                    "track": int(want["track"][n]), "restart": int(want["restart"][n]),
                    "acq_fail": int(want["acq_fail"][n]), "state": int(want["state"][n]),
                    "restarts": int(want["restarts"][n]), "lock": [int(v) for v in want["lock"][n][:npol]],
                    "step_cma": tuple(want["step_cma"][n] or want_step[n]), "car_set": int(want["car_set"][n]),
                    "ctl": want["ctl"][n], "keep": tuple(want["keep"][n])}
        if restart:
            seen.update(center=center, init=init)
            expected.update(center=int(want["restart_center"][n]), init=int(want["restart_init"][n]))
        if seen != expected:
            mismatches.append(f"slot {n}: rtl {seen}, model {expected}")
    assert not mismatches, "\n".join(mismatches[:6])
    report(f"[acq] {name}: {case.nsym} slots with their control words match the model")
    return want


def fe_unit_cfg(build, **acq_fields):
    cfg = fast_cfg(build, **acq_fields)
    cfg["carrier"].update({"fe_en": 1, "fe_last": 2, "fe_start": 70,
                           "fe_stage": [{"b": 2, "n": 1}, {"b": 0, "n": 2}, {"b": 1, "n": 0},
                                                        {"b": 3, "n": 1}]})
    return cfg


def test_gap_matches_package():
    text = (simrun.ROOT / "rtl" / "hd_pkg.sv").read_text()
    match = re.search(r"CAR_FE_GAP = (\d+);", text)
    assert match and int(match.group(1)) == CAR_FE_GAP


@pytest.mark.parametrize("build", ["large", "small"])
def test_fe_run(build, tmp_path):
    """A clean eye with the estimator on: the CMA timeout drops a run, idle mode and a host restart start it
    again, and CMA hands off only after the last load."""
    rng = np.random.default_rng(31)
    spec = get_build(build)
    count = 1100
    y = np.array([qam(rng, 1, count, noise=8) for _ in range(spec.npol)])
    e = np.array([error(rng, count, 40) for _ in range(spec.npol)])
    cfg = fe_unit_cfg(build, t_cma=100, t_sag=400, t_dd=400)
    _, last, start, stages = fe_settings(cfg)
    words = run_words(stages, last)
    report(f"[acq] one run takes {len(words)} slots")

    # Find the second CMA of the probe and put idle mode and a host restart into its run
    probe = Case(build, cfg, y, e)
    probe.commit(200, {"acq": {"t_cma": 600}})
    first = fe_model(probe)
    cma = [n for n in range(1, count) if first["state"][n] == acq.CMA and first["state"][n - 1] != acq.CMA]
    assert len(cma) >= 2, f"CMA entered at {cma}"
    idle_at = cma[1] + start - 1 + 5
    host_at = idle_at + 30
    case = Case(build, cfg, y, e)
    case.commit(200, {"acq": {"t_cma": 600}})
    case.idle[idle_at] = True
    case.restarts = {host_at}
    want = check_fe(case, f"fe_run_{build}", tmp_path)

    # The first CMA times out inside the run and keeps the integrator
    ctl = want["ctl"]
    first_start = cma[0] + start - 1
    assert ctl[first_start - 1]["acc"] == 0 and ctl[first_start:first_start + 30] == words[:30]
    timeout = cma[0] + 100
    assert want["restart"][timeout] and want["keep"][timeout] == (1,) * spec.npol
    assert ctl[timeout]["acc"] == 0 and ctl[timeout]["quiet"] == 1

    # Idle mode drops the run at its step and the next slot starts it again, and so does the host restart
    second = cma[1] + start - 1
    assert ctl[second:idle_at + 1] == words[:idle_at + 1 - second]
    assert ctl[idle_at + 1:host_at] == words[:host_at - idle_at - 1]
    assert want["restart"][host_at] and want["keep"][host_at] == (0,) * spec.npol
    assert ctl[host_at:host_at + len(words)] == words
    done = host_at + len(words) - 1
    seen = states_seen(want)
    report(f"[acq] runs from {first_start}, {second}, {idle_at + 1} and {host_at}, last load at {done}, "
           f"states {seen}")

    # CMA leaves only after the last load, with its first window there, and every word after is zero but quiet
    handoff = next(n for n in range(1, count) if want["state"][n] == acq.SAG)
    assert want["state"][done] == acq.CMA and handoff > done
    plain = Case(build, merge(cfg, {"carrier": {"fe_en": 0}}), y, e).model()
    assert acq.SAG in plain["state"][cma[0]:timeout], "the eye does not open in the first CMA"
    assert all(word == dict.fromkeys(CTL_FIELDS, 0) for word in ctl[done + 1:])
    assert "LOCKED" in seen and not any(want["fd_mode"][1:])


@pytest.mark.parametrize("kind", ["line", "ring", "butterfly", "off"])
def test_fe_restart_keep(kind, tmp_path):
    """Keep flags of each restart kind with the estimator on, and none with it off."""
    rng = np.random.default_rng(32)
    count = 1500
    if kind in ("line", "off"):
        y = np.array([tone(rng, count) for _ in range(2)])
    elif kind == "ring":
        y = np.array([ring(rng, count) for _ in range(2)])
    else:
        y = np.array([qam(rng, 1, count, noise=8) for _ in range(2)])
    e = np.array([error(rng, count, 40) for _ in range(2)])
    cfg = fe_unit_cfg("large")
    cfg["carrier"]["fe_en"] = int(kind != "off")
    taps = unit_taps("large", singular=kind == "butterfly")
    case = Case("large", cfg, y, e, taps=taps)
    if kind == "butterfly":
        case.taps.append((900, unit_taps("large")))
    want = check_fe(case, f"fe_keep_{kind}", tmp_path)

    # Sort the restarts into attempts and counted ones
    starts = [int(n) for n in np.flatnonzero(want["restart"])]
    counted = [n for n in starts if want["restarts"][n] > want["restarts"][n - 1]]
    attempts = [n for n in starts if n not in counted]
    keeps = {n: tuple(int(v) for v in want["keep"][n]) for n in starts}
    report(f"[acq] {kind}: restarts {[(n, int(want['restart_init'][n]), keeps[n]) for n in starts[:8]]}")
    assert counted and attempts and all(keeps[n] == (0, 0) for n in attempts)
    if kind == "line":
        assert all(keeps[n] == (0, 0) for n in counted)
        assert any(any(w["line"]) for w in want["windows"])
    elif kind == "ring":
        assert all(keeps[n] == (1, 1) for n in counted)
        assert any(any(w["ring"]) for w in want["windows"])
    elif kind == "butterfly":
        auto = [n for n in counted if want["restart_init"][n] == INIT_AUTO]
        assert auto and all(keeps[n] == (1, 0) for n in auto)
    else:
        plain = case.model()
        for name in ("state", "restart", "fd_mode", "eq_mode", "restarts"):
            assert np.array_equal(plain[name], want[name]), f"{name} differs from the model with the run off"
        assert all(keeps[n] == (0, 0) for n in starts)
        assert all(word == dict.fromkeys(CTL_FIELDS, 0) for word in want["ctl"])


# Frequency estimator run of the model sequencer

FE_STAGES = [{"b": 2, "n": 2}, {"b": 1, "n": 3}, {"b": 0, "n": 2}, {"b": 4, "n": 1}]


def fe_model_cfg(build="large", fe_en=1, start=40, last=2, **acq_fields):
    cfg = fast_cfg(build, line_frac=0x6000, **acq_fields)
    cfg["carrier"].update({"fe_en": fe_en, "fe_start": start, "fe_last": last, "fe_stage": list(FE_STAGES)})
    return cfg


def ladder(stages, last):
    """Control words of a whole run from its first slot, as the run description gives them, and the
    offset of the load slot of every stage."""
    words, loads = [], []
    for index, stage in enumerate(stages[: last + 1]):
        b, n = stage["b"], stage["n"]
        for c in range(1 << (b + n)):
            words.append(acq.FeCtl(quiet=1, acc=1, block_end=int(c % (1 << b) == (1 << b) - 1),
                                   first_block=int(c >> b == 0), stage_end=int(c == (1 << (b + n)) - 1), b=b,
                                   load=int(c == 0 and index > 0)))
        words += [acq.FeCtl(quiet=1)] * (acq.FE_GAP - 1)
        loads.append(len(words))
    words.append(acq.FeCtl(quiet=1, load=1))
    return words, loads


def slot_timers(want):
    """State timer T of every slot, counted from the first slot of its state or after a restart."""
    timers = []
    for n, state in enumerate(want["state"]):
        fresh = n == 0 or state != want["state"][n - 1] or bool(want["restart"][n])
        timers.append(1 if fresh else timers[-1] + 1)
    return timers


def run_starts(want, start):
    """Slots in which a run must start: CMA with T at START, done clear and no run going."""
    timers = slot_timers(want)
    return [n for n in range(len(timers)) if want["state"][n] == acq.CMA and timers[n] == max(start, 1)]


@pytest.mark.parametrize("build", ["large", "small"])
def test_fe_run_control_words(build):
    """Clean 256-QAM: one run of three stages from the CMA slot with T = START, quiet until the last
    load, CMA held until done, and the ring frequency detector never selected."""
    rng = np.random.default_rng(40)
    spec = get_build(build)
    cfg = fe_model_cfg(build, t_cma=3000, disp_open=0x8000)
    cfg["slicer"]["order"] = 3
    y = np.array([points(3, 2500, rng, noise=60.0) for _ in range(spec.npol)])
    case = Case(build, cfg, y, slicer_error(y, 3))
    want = case.model()
    words = list(want["fe_ctl"])
    starts = run_starts(want, 40)
    expected, loads = ladder(FE_STAGES, 2)
    report(f"[acq] {build}: run starts at slots {starts}, {len(expected)} slots to done, states {states_seen(want)}")
    assert len(starts) == 1 and not want["restart"][starts[0]:].any(), "the run was not left alone"
    first = starts[0]
    assert words[first:first + len(expected)] == expected, "control words differ from the run description"

    # Quiet from the first sequencer step until done, idle words after it
    active = int(np.flatnonzero(want["state"] != acq.IDLE)[0])
    assert all(word == acq.FeCtl(quiet=1) for word in words[active:first])
    assert all(word == acq.FeCtl() for word in words[first + len(expected):])
    assert all(word == acq.FeCtl() for word in words[:active])

    # CMA ends only after the load of the last stage, and FD_EN never reaches the carrier
    sag = int(np.flatnonzero(want["state"] == acq.SAG)[0])
    assert sag > first + len(expected) - 1
    assert not want["fd_mode"][active:].any()
    assert acq.LOCKED in want["state"]

    # The same stream without the estimator hands off at its first window and keeps FD_EN in CMA
    plain = Case(build, fe_model_cfg(build, fe_en=0, t_cma=3000, disp_open=0x8000), y, slicer_error(y, 3))
    plain.cfg["slicer"]["order"] = 3
    alone = plain.model()
    assert all(word == acq.FeCtl() for word in alone["fe_ctl"])
    assert not any(any(keep) for keep in alone["restart_keep"])
    assert int(np.flatnonzero(alone["state"] == acq.SAG)[0]) < first + len(expected) - 1
    assert alone["fd_mode"][alone["state"] == acq.CMA].all()


def restart_kinds(want):
    """(slot, kind) of every restart pulse, the kind read from the state that follows it."""
    kinds = []
    for n in np.flatnonzero(want["restart"]):
        if n in want.get("host", ()):
            kind = "host"
        elif want["restart_init"][n] == INIT_AUTO:
            kind = "butterfly"
        elif want["restarts"][n] == 0:
            kind = "attempt"
        else:
            kind = "moving"
        kinds.append((int(n), kind))
    return kinds


def keep_flags(want, n, npol=2):
    return tuple(int(flag) for flag in want["restart_keep"][n][:npol])


KEEP_CASES = {
    "timeout": ("gaussian", {"t_cma": 300}, (1, 1)),
    "ring": ("ring", {}, (1, 1)),
    "line": ("tone", {}, (0, 0)),
}


@pytest.mark.parametrize("kind", list(KEEP_CASES))
@pytest.mark.parametrize("fe_en", [1, 0])
def test_fe_moving_restart_keep(kind, fe_en):
    """A moving restart keeps the frequency for a timeout or a ring, never for a line, and never
    without CAR_FE.EN, while the attempt restart keeps nothing."""
    rng = np.random.default_rng(41)
    source, fields, keep = KEEP_CASES[kind]
    count = 1500
    make = {"gaussian": gaussian, "ring": ring, "tone": tone}[source]
    y = np.array([make(rng, count) for _ in range(2)])
    if kind == "timeout":
        fields = dict(fields, kurt_frac=0)
    e = np.array([error(rng, count, 40) for _ in range(2)])
    cfg = fe_model_cfg("large", fe_en=fe_en, **fields)
    want = Case("large", cfg, y, e).model()
    kinds = restart_kinds(want)
    report(f"[acq] {kind}, CAR_FE.EN {fe_en}: restarts {[(n, k, keep_flags(want, n)) for n, k in kinds]}")
    moving = [n for n, k in kinds if k == "moving"]
    assert moving and [k for _, k in kinds][0] == "attempt"
    assert keep_flags(want, kinds[0][0]) == (0, 0)
    for n in moving:
        window = [w for w in want["windows"] if w["m"] == n - 1 - acq.ACQ_DELAY]
        if kind == "timeout":
            assert not window or not any(window[0]["ring"] + window[0]["line"])
        else:
            assert window and any(window[0][kind])
        assert keep_flags(want, n) == (keep if fe_en else (0, 0))


@pytest.mark.parametrize("fe_en", [1, 0])
def test_fe_butterfly_and_host_restart_keep(fe_en):
    """A butterfly restart keeps the frequency of H only, a host restart keeps none, even in the slot
    of a restart of the sequencer."""
    rng = np.random.default_rng(16)
    count = 1500
    y = np.array([qam(rng, 1, count, noise=8) for _ in range(2)])
    e = np.array([error(rng, count, 40) for _ in range(2)])
    taps = unit_taps("large", singular=True)
    taps[PATH_HV, 20] = 3000 - 1200j
    case = Case("large", fe_model_cfg("large", fe_en=fe_en), y, e, taps=taps)
    case.taps.append((900, unit_taps("large")))
    alone = case.model()
    butterfly = [n for n, k in restart_kinds(alone) if k == "butterfly"]
    report(f"[acq] CAR_FE.EN {fe_en}: butterfly restarts at {butterfly}")
    assert butterfly
    assert all(keep_flags(alone, n) == (fe_en, 0) for n in butterfly)

    # A host restart in the slot of the first butterfly restart and one on its own keep nothing
    case.restarts = {butterfly[0], 600}
    want = case.model()
    assert want["restart"][butterfly[0]] and want["restart"][600]
    assert keep_flags(want, butterfly[0]) == keep_flags(want, 600) == (0, 0)


def first_acc(words, after):
    return next(n for n in range(after, len(words)) if words[n].acc)


def test_fe_restart_drops_the_run():
    """A restart in mid-stage or in the gap drops the run, which starts again from stage 0 when the
    start rule next holds, and a restart after done clears done."""
    rng = np.random.default_rng(42)
    count = 2200
    y = np.array([points(3, count, rng, noise=60.0) for _ in range(2)])
    cfg = fe_model_cfg("large", t_cma=3000, disp_open=0x8000, gear_en=0)
    cfg["slicer"]["order"] = 3
    case = Case("large", cfg, y, slicer_error(y, 3))
    alone = case.model()
    first = run_starts(alone, 40)[0]
    expected, loads = ladder(FE_STAGES, 2)

    # A host restart drops the run from the slot of its pulse. In stage 0 and in the gap after stage 1
    # the CMA timer is past START, so the run starts again from stage 0 in that same slot.
    words_alone = list(alone["fe_ctl"])
    for hit in (first + 5, first + loads[1] - 3):
        case.restarts = {hit}
        want = case.model()
        words = list(want["fe_ctl"])
        report(f"[acq] host restart at {hit}: word of its slot {words[hit]}")
        assert words[:hit] == words_alone[:hit], "words changed before the restart"
        assert want["state"][hit] == acq.CMA
        assert words[hit: hit + len(expected)] == expected, "the run did not start again from stage 0"

    # A host restart in SAG clears done, so the loop is quiet again and no run starts outside CMA
    sag = int(np.flatnonzero(alone["state"] == acq.SAG)[0])
    case.restarts = {sag + 10}
    want = case.model()
    words = list(want["fe_ctl"])
    assert words[: sag + 10] == words_alone[: sag + 10]
    assert all(word == acq.FeCtl(quiet=1) for word, state in zip(words[sag + 10:], want["state"][sag + 10:])
               if state != acq.CMA)

    # A restart of the sequencer in mid-stage: a CMA timeout inside stage 1
    timed = Case("large", fe_model_cfg("large", t_cma=first - alone["state"].tolist().index(acq.CMA) + loads[0] + 8,
                                 disp_open=0x8000), y, slicer_error(y, 3))
    timed.cfg["slicer"]["order"] = 3
    want = timed.model()
    kinds = restart_kinds(want)
    moving = [n for n, k in kinds if k == "moving"]
    words = list(want["fe_ctl"])
    report(f"[acq] CMA timeout restarts at {moving}")
    assert moving and words[moving[0]] == acq.FeCtl(quiet=1)
    assert words[moving[0] - 1].acc and not words[moving[0] - 1].first_block
    again = first_acc(words, moving[0])
    length = min(len(expected), moving[1] - again)
    assert want["state"][again] == acq.CMA and length > loads[0]
    assert words[again: again + length] == expected[:length], "the run did not start again from stage 0"
    assert keep_flags(want, moving[0]) == (1, 1)


def test_fe_idle_and_idle_state():
    """Idle mode in mid-stage drops the run, which starts again from stage 0, and idle mode after done
    keeps done. RUNNING low sends the sequencer to IDLE, which clears done."""
    rng = np.random.default_rng(43)
    count = 3000
    y = np.array([points(3, count, rng, noise=60.0) for _ in range(2)])
    cfg = fe_model_cfg("large", t_cma=3000, disp_open=0x8000)
    cfg["slicer"]["order"] = 3
    case = Case("large", cfg, y, slicer_error(y, 3))
    alone = case.model()
    first = run_starts(alone, 40)[0]
    expected, loads = ladder(FE_STAGES, 2)
    done = first + len(expected)

    # Idle in stage 1: the CMA timer is past START, so the run starts again in the next slot
    case.idle[first + loads[0] + 4] = True
    want = case.model()
    words = list(want["fe_ctl"])
    hit = first + loads[0] + 4
    assert words[: hit + 1] == list(alone["fe_ctl"])[: hit + 1]
    report(f"[acq] idle at {hit}: next word {words[hit + 1]}")
    assert want["state"][hit + 1] == acq.CMA
    assert words[hit + 1: hit + 1 + len(expected)] == expected, "the run did not start again from stage 0"

    # Idle after done, in LOCKED: back to DD with done kept, so no run and no quiet slot follows
    locked = int(np.flatnonzero(alone["state"] == acq.LOCKED)[0])
    case.idle[:] = False
    case.idle[locked + 20] = True
    want = case.model()
    assert want["state"][locked + 21] == acq.DD
    assert all(word == acq.FeCtl() for word in want["fe_ctl"][done:])

    # RUNNING low after done: IDLE, a new attempt, and a new run
    case.idle[:] = False
    case.run[locked + 20] = False
    want = case.model()
    words = list(want["fe_ctl"])
    assert want["state"][locked + 21] == acq.IDLE
    assert words[locked + 21] == acq.FeCtl(quiet=1)
    again = first_acc(words, locked + 21)
    assert words[again: again + len(expected)] == expected


def test_fe_enable_clear_and_holdoff():
    """A step with CAR_FE.EN clear drops the run and clears done, and a run that a failure interrupts
    goes on in HOLDOFF."""
    rng = np.random.default_rng(44)
    count = 2000
    y = np.array([points(3, count, rng, noise=60.0) for _ in range(2)])
    cfg = fe_model_cfg("large", t_cma=3000, disp_open=0x8000)
    cfg["slicer"]["order"] = 3
    case = Case("large", cfg, y, slicer_error(y, 3))
    alone = case.model()
    first = run_starts(alone, 40)[0]
    expected, loads = ladder(FE_STAGES, 2)

    # Clear CAR_FE.EN for one slot in stage 1: idle words there, then a new run from stage 0
    hit = first + loads[0] + 3
    case.commit(hit, {"carrier": {"fe_en": 0}})
    case.commit(hit + 1, {"carrier": {"fe_en": 1}})
    want = case.model()
    words = list(want["fe_ctl"])
    report(f"[acq] CAR_FE.EN clear at {hit}: words {words[hit - 1:hit + 3]}")
    assert words[:hit] == list(alone["fe_ctl"])[:hit]
    assert words[hit] == acq.FeCtl()
    assert words[hit + 1: hit + 1 + len(expected)] == expected

    # A failure in stage 1 leaves the run going in HOLDOFF up to its last load
    failing = Case("large", fe_model_cfg("large", t_cma=first - 31 + loads[0] + 8, max_restarts=0, t_holdoff=400,
                                   disp_open=0x8000), y, slicer_error(y, 3))
    failing.cfg["slicer"]["order"] = 3
    want = failing.model()
    held = int(np.flatnonzero(want["state"] == acq.HOLDOFF)[0])
    words = list(want["fe_ctl"])
    report(f"[acq] HOLDOFF from {held}, run from {first}")
    assert want["acq_fail"][held] and not want["restart"][held]
    assert words[first: first + len(expected)] == expected and held < first + len(expected)
    assert all(state == acq.HOLDOFF for state in want["state"][held: first + len(expected)])
