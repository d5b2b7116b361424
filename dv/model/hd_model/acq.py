"""Acquisition sequencer"""

from collections import deque
from dataclasses import dataclass
from fractions import Fraction
from typing import NamedTuple

import numpy as np

from .params import LEVEL_A, PATH_HH, PATH_HV, PATH_VH, PATH_VV, get_build
from .registers import reset_cfg

ACQ_DELAY = 32
TIMER_MAX = (1 << 24) - 1
COUNT_MAX = 15
LIST_LEN = 8

IDLE, SETTLE, WHITEN, CMA, SAG, DD, LOCKED, HOLDOFF = range(8)
STATE_NAMES = ("IDLE", "SETTLE", "WHITEN", "CMA", "SAG", "DD", "LOCKED", "HOLDOFF")
EQ_HOLD, EQ_WHITEN, EQ_CMA, EQ_SAG, EQ_DD = range(5)
INIT_CENTER, INIT_KEEP_H, INIT_KEEP_V, INIT_AUTO = range(4)
GAIN_MAX = 3

# Equalizer mode, tracking flag and detector of each state (None: committed FD_EN)
STATE_OUTPUTS = {
    IDLE: (EQ_HOLD, False, None),
    SETTLE: (EQ_HOLD, False, None),
    WHITEN: (EQ_WHITEN, False, None),
    CMA: (EQ_CMA, False, None),
    SAG: (EQ_SAG, False, False),
    DD: (EQ_DD, False, False),
    LOCKED: (EQ_DD, True, False),
    HOLDOFF: (EQ_HOLD, False, None),
}
STATE_LIMIT = {SETTLE: "t_settle", WHITEN: "t_whiten", CMA: "t_cma", SAG: "t_sag", DD: "t_dd", HOLDOFF: "t_holdoff"}

DEFAULT_ACQ = {
    "seq_en": 0, "auto_retry": 1, "max_restarts": 8, "metric_win": 10, "lock_windows": 3, "loss_windows": 3,
    "t_settle": 0x1000, "t_whiten": 0x4000, "t_cma": 0x10000, "t_sag": 0x10000, "t_dd": 0x8000,
    "t_holdoff": 0x400, "mse_lock": 0xA3D7, "mse_loss": 0xF5C3, "mse_dd": 0x147AE, "disp_open": 0x100000, "kurt_frac": 0x4000,
    "line_frac": 0x2000, "det_frac": 0x8000,
    "gear_en": 0, "step_gear": ((1, 14), (1, 15), (1, 16), (1, 17)), "disp_gear": (0x40000, 0x20000, 0x10000),
    "car_sched": 0,
}
# Tracking set and lowered frequency gain of the carrier schedule, committed with the carrier
CARRIER_SETS = {"kp_track": (4, 2), "ki_track": (13, 11), "kf_low": (1, 8)}
CAR_SET_HOST, CAR_SET_PULL, CAR_SET_LOW, CAR_SET_TRACK = range(4)
GEARS = 4
DEFAULT_CENTERS = {"large": (32, 28, 36, 24, 40, 20, 44, 16), "small": (16, 14, 18, 12, 20, 10, 22, 8)}

# Frequency estimator run: load gap and the register fields with their reset values
FE_GAP = 16
FE_FIELDS = ("fe_en", "fe_last", "fe_start", "fe_stage")
DEFAULT_FE = {name: reset_cfg()["carrier"][name] for name in FE_FIELDS}


class FeCtl(NamedTuple):
    """Estimator control word of one slot, the fields of car_fe_ctl_t in their order."""

    quiet: int = 0
    acc: int = 0
    block_end: int = 0
    first_block: int = 0
    stage_end: int = 0
    b: int = 0
    load: int = 0


FE_IDLE = FeCtl()


def _excess_kurtosis(order):
    levels = 2 << order
    values = [2 * i - levels + 1 for i in range(levels)]
    second = Fraction(sum(v * v for v in values), levels)
    fourth = Fraction(sum(v ** 4 for v in values), levels)
    # |s|^2 = I^2 + Q^2 with I and Q independent and alike
    moment4 = 2 * fourth + 2 * second * second
    moment2 = 2 * second
    value = (moment4 / (moment2 * moment2) - 1) * (1 << 16)
    return int(value + Fraction(1, 2)) if value > 0 else 0


def _ring_table(order):
    a = LEVEL_A[order]
    levels = 2 << order
    g = 8 * a * a
    return {"G": g, "B": 2 * a * a, "RINV": (1 << 32) // g, "J": ((levels - 1) ** 2 - 1) // 4,
            "X": _excess_kurtosis(order)}


TERM_TABLE = tuple(_ring_table(order) for order in range(6))


def _mse_scale(order):
    # Follow the squared level spacing from 64-QAM up and hold the 64-QAM value below
    a = LEVEL_A[order]
    reference = LEVEL_A[2] ** 2
    if order < 2:
        return 1 << 16
    return (2 * (1 << 16) * a * a + reference) // (2 * reference)


MSE_SCALE = tuple(_mse_scale(order) for order in range(6))


def mse_threshold(value, order):
    """Slicer MSE that a threshold register value stands for at an order."""
    return (int(value) * MSE_SCALE[order]) >> 16


def mse_register(mse, order):
    """Smallest register value whose threshold at an order reaches the slicer MSE."""
    return -(-int(mse) * (1 << 16) // MSE_SCALE[order])


@dataclass(frozen=True)
class Controls:
    eq_mode: int = EQ_HOLD
    track: bool = False
    fd_mode: bool = False
    restart: bool = False
    restart_center: int = 0
    restart_init: int = INIT_CENTER
    restart_gain: tuple = (1, 1)
    lock: tuple = (False, False)
    state: int = IDLE
    restarts: int = 0
    mse: tuple = (0, 0)
    disp: tuple = (0, 0)
    mse_valid: bool = False
    acq_fail: bool = False
    sat: tuple = (False, False)
    gear: int = 0
    step_cma: tuple = None
    carrier: dict = None
    car_set: int = CAR_SET_HOST
    fe_ctl: FeCtl = FE_IDLE
    restart_keep: tuple = (False, False)


CONTROL_FIELDS = tuple(Controls.__dataclass_fields__)


def _sat(value, low, high):
    clamped = min(max(value, low), high)
    return clamped, clamped != value


def symbol_terms(y, y_prev, e, order):
    """Per-symbol terms of one polarization: x_pow, x_kurt, x_disp, x_cr, x_ci, x_mse and sat."""
    yr, yi = int(y.real), int(y.imag)
    pr, pi = int(y_prev.real), int(y_prev.imag)
    er, ei = int(e.real), int(e.imag)
    table = TERM_TABLE[order]
    flags = []

    # Energy, kurtosis and ring distance
    u = yr * yr + yi * yi
    w, flag = _sat(u >> 9, 0, 65535)
    flags.append(flag)
    t = (u + table["B"]) >> 8

    # The limit of j only picks the outermost ring and is no saturation
    j = min((t * table["RINV"]) >> 24, table["J"])
    dist = u - (j * table["G"] + table["B"])
    a, flag = _sat(abs(dist) >> 9, 0, 65535)
    flags.append(flag)

    # Lag-one autocorrelation
    x_cr, flag = _sat((yr * pr + yi * pi) >> 9, -65536, 65535)
    flags.append(flag)
    x_ci, flag = _sat((yi * pr - yr * pi) >> 9, -65536, 65535)
    flags.append(flag)

    # Slicer error energy
    x_mse, flag = _sat(er * er + ei * ei, 0, (1 << 24) - 1)
    flags.append(flag)
    return {"x_pow": w, "x_kurt": (w * w) >> 8, "x_disp": (a * a) >> 8, "x_cr": x_cr, "x_ci": x_ci,
            "x_mse": x_mse, "sat": any(flags)}


def _complex_parts(value):
    return int(np.real(value)), int(np.imag(value))


def _cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def butterfly_singular(taps, det_frac):
    """Determinant check of the 2x2 butterfly from the tap sums at DC and a quarter of the half-symbol rate.

    Returns (singular, detail), detail holding per frequency ('dc', 'quarter') the sums s (four
    complex, HH HV VH VV), dd, nH, nV, gd and 'singular', and 'sat_rows' (H, V).
    """
    taps = np.asarray(taps)
    ntaps = taps.shape[1]
    rotation = [1, -1j, -1, 1j]
    detail = {}
    sat_rows = [False, False]
    singular_all = True
    for name in ("dc", "quarter"):
        sums = []
        for path in (PATH_HH, PATH_HV, PATH_VH, PATH_VV):
            total_re, total_im = 0, 0
            for k in range(ntaps):
                re, im = _complex_parts(taps[path, k])
                if name == "quarter":
                    re, im = _complex_parts(complex(re, im) * rotation[k % 4])
                total_re += re
                total_im += im
            s_re, flag_re = _sat(total_re >> 3, -32768, 32767)
            s_im, flag_im = _sat(total_im >> 3, -32768, 32767)
            if flag_re or flag_im:
                sat_rows[path // 2] = True
            sums.append((s_re, s_im))
        hh, hv, vh, vv = sums
        first = _cmul(hh, vv)
        second = _cmul(hv, vh)
        dr = (first[0] - second[0]) >> 16
        di = (first[1] - second[1]) >> 16
        dd = dr * dr + di * di
        n_h = (hh[0] ** 2 + hh[1] ** 2 + hv[0] ** 2 + hv[1] ** 2) >> 16
        n_v = (vh[0] ** 2 + vh[1] ** 2 + vv[0] ** 2 + vv[1] ** 2) >> 16
        gd = (int(det_frac) * n_h) >> 16
        singular = dd < gd * n_v
        singular_all = singular_all and singular
        detail[name] = {"s": [complex(*s) for s in sums], "dd": dd, "nH": n_h, "nV": n_v, "gd": gd,
                        "singular": singular}
    detail["sat_rows"] = tuple(sat_rows)
    return singular_all, detail


def centre_gain(power):
    """Centre tap value of later restarts from the window power P of the first whitening."""
    if 6 * int(power) < 1 << 13:
        return GAIN_MAX
    if 5 * int(power) < 1 << 14:
        return 2
    return 1


def verdict_bound(cfg_acq):
    """Bnd = t_SETTLE + (MAX_RESTARTS + 1) * Tseg with t_x = max(ACQ_T_x, 1)."""
    fields = dict(DEFAULT_ACQ)
    fields.update(cfg_acq)

    def limit(name):
        return max(int(fields[name]), 1)

    segment = limit("t_whiten") + limit("t_cma") + limit("t_sag") + limit("t_dd")
    return limit("t_settle") + (int(fields["max_restarts"]) + 1) * segment


def _merge(base, update):
    merged = {unit: dict(fields) for unit, fields in base.items()}
    for unit, fields in (update or {}).items():
        merged.setdefault(unit, {}).update(fields)
    return merged


class Sequencer:
    """Symbol-indexed model of hd_acq.

    controls(n) gives the outputs of the slot of symbol n. step(n, ...) takes symbol n and returns
    controls(n + 1). Commits and host restarts are announced before the steps reach them.
    """

    def __init__(self, cfg, build="large"):
        self.spec = get_build(build)
        base = {"acq": dict(DEFAULT_ACQ), "adapt": {"mode": EQ_HOLD, "center": self.spec.ntaps // 2,
                                                   "init_mode": INIT_CENTER},
                "carrier": dict(DEFAULT_FE, fd_en=0), "slicer": {"order": 0}}
        base["acq"]["center_list"] = list(DEFAULT_CENTERS[self.spec.name])
        self.active = _merge(base, cfg)
        self.commits = {}
        self.host = set()
        self.next_symbol = 0

        # Sequencer state
        self.state = IDLE
        self.timer = 1
        self.restarts = 0
        self.index = 0
        self.lock = [False] * self.spec.npol
        self.good = [0] * self.spec.npol
        self.bad = [0] * self.spec.npol
        self.gain = [1] * self.spec.npol
        self.gear = 0

        # Estimator run of the current slot: phase None, "stage", "gap" or "last" (load slot of the last stage)
        self.fe = {"phase": None, "stage": 0, "count": 0, "gap": 0, "load": False, "done": False, "last": 0}
        self.fe_ctl = FE_IDLE
        self.keep = (False,) * self.spec.npol

        # Pass the host setting through until a step sees SEQ_EN = 1
        self.pass_through = True

        # Metric streams
        self.sums = [{name: 0 for name in ("P", "K", "D", "E", "Cr", "Ci")} for _ in range(self.spec.npol)]
        self.previous = [0j] * self.spec.npol
        self.results = {}
        self.windows = []
        self.mse = [0] * self.spec.npol
        self.disp = [0] * self.spec.npol
        self.guard = deque([(False,) * self.spec.npol] * ACQ_DELAY)
        self.current = self._outputs(0, self.active, fail=False, restart=None, mse_valid=False,
                                     sat=(False,) * self.spec.npol)

    # Announcements
    def commit(self, symbol, update):
        """Committed fields tagged to symbol, announced before the step of symbol - 1.

        A commit for the slot the model stands at takes effect at once, as its controls already
        follow the committed set.
        """
        symbol = int(symbol)
        if symbol < self.next_symbol:
            raise ValueError(f"commit for symbol {symbol} announced after its slot")
        if symbol == self.next_symbol:
            self.active = _merge(self.active, update)
            self.current = self._outputs(symbol, self.active, self.current.acq_fail, self._pending_restart(),
                                         self.current.mse_valid, self.current.sat[: self.spec.npol])
            return
        self.commits[symbol] = _merge(self.commits.get(symbol, {}), update)

    def _pending_restart(self):
        if self.current.restart and self.next_symbol not in self.host:
            return (self.current.restart_center, self.current.restart_init,
                    self.current.restart_gain[: self.spec.npol])
        return None

    def host_restart(self, symbol):
        """CTRL.RESTART pulse in the slot of symbol (ACTION_COUNT - 1)."""
        self.host.add(int(symbol))

    def controls(self, n):
        if n != self.next_symbol:
            raise ValueError(f"controls of slot {n} asked while the model is at slot {self.next_symbol}")
        return self.current

    # Metric stream of one symbol
    def _stream(self, n, y, e, cfg):
        acq = cfg["acq"]
        order = min(int(cfg["slicer"]["order"]), self.spec.max_order)
        k = max(int(acq["metric_win"]), 5)
        sat = []
        for pol in range(self.spec.npol):
            terms = symbol_terms(complex(y[pol]), self.previous[pol], complex(e[pol]), order)
            self.previous[pol] = complex(y[pol])
            sat.append(terms["sat"])
            sums = self.sums[pol]
            for name, term in (("P", "x_pow"), ("K", "x_kurt"), ("D", "x_disp"), ("E", "x_mse"), ("Cr", "x_cr"),
                               ("Ci", "x_ci")):
                sums[name] = sums[name] - (sums[name] >> k) + terms[term]

        # Close a window on counts with the low k bits all ones
        window_end = (n & ((1 << k) - 1)) == (1 << k) - 1
        if window_end:
            self.results[n] = self._compare(n, k, order, acq)
            for pol in range(self.spec.npol):
                self.mse[pol] = self.results[n]["E"][pol]
                self.disp[pol] = self.results[n]["D"][pol]
        return window_end, sat

    def _compare(self, m, k, order, acq):
        table = TERM_TABLE[order]
        result = {"m": m, "k": k, "W": 1 << k, "singular": False, "gear": self.gear}
        for name in ("P", "K", "D", "E", "Cr", "Ci", "good", "bad", "high", "open", "ring", "line"):
            result[name] = []
        result["calm"] = [[] for _ in range(GEARS - 1)]
        tk = (int(acq["kurt_frac"]) * table["X"]) >> 16
        for pol in range(self.spec.npol):
            values = {name: self.sums[pol][name] >> k for name in ("P", "K", "D", "E", "Cr", "Ci")}
            for name, value in values.items():
                result[name].append(value)
            p = values["P"]
            h = (int(acq["disp_open"]) * p) >> 16
            g = (((1 << 16) + tk) * p) >> 16
            lp = (int(acq["line_frac"]) * p) >> 16
            result["good"].append(values["E"] < mse_threshold(acq["mse_lock"], order))
            result["bad"].append(values["E"] > mse_threshold(acq["mse_loss"], order))
            result["high"].append(values["E"] > mse_threshold(acq["mse_dd"], order))
            result["open"].append(values["D"] * (1 << 16) < h * p)
            for gear, level in enumerate(list(acq["disp_gear"])[: GEARS - 1]):
                result["calm"][gear].append(values["D"] * (1 << 16) < ((int(level) * p) >> 16) * p)
            result["ring"].append(tk > 0 and values["K"] * (1 << 8) < g * p)
            result["line"].append(int(acq["line_frac"]) > 0 and values["Cr"] ** 2 + values["Ci"] ** 2 > lp * lp)
        self.windows.append(result)
        return result

    # Sequencer step
    def step(self, n, y, d, e, taps=None, run=True, idle=False, guard_loss=None):
        """Take symbol n (equalizer output y, decision d, slicer error e per polarization and the taps
        filtered for it) and return the controls of slot n + 1.

        guard_loss: the decision-feedback guard's loss request after symbol n per polarization (None
        for none). The step of n acts on the request of n - ACQ_DELAY, as on the window results.
        """
        if n != self.next_symbol:
            raise ValueError(f"step of symbol {n} while the model is at slot {self.next_symbol}")
        cfg = self.active
        window_end, sat = self._stream(n, y, e, cfg)

        # Check the butterfly on the taps filtered after a window end
        previous = self.results.get(n - 1)
        if previous is not None and not self.spec.small and taps is not None:
            previous["singular"], detail = butterfly_singular(taps, cfg["acq"]["det_frac"])
            sat = [flag or row for flag, row in zip(sat, detail["sat_rows"])]

        # Take the window result of n - ACQ_DELAY when the whole window lies in the state
        evaluated = self.results.pop(n - ACQ_DELAY, None)
        for old in [m for m in self.results if m < n - ACQ_DELAY]:
            del self.results[old]
        if evaluated is not None and self.timer < evaluated["W"] + ACQ_DELAY:
            evaluated = None

        # Take the guard's loss request of n - ACQ_DELAY
        flags = (False,) * self.spec.npol if guard_loss is None else tuple(bool(flag) for flag in guard_loss)
        self.guard.append(flags[: self.spec.npol])
        guard = self.guard.popleft()

        state = self.state
        fail, restart = self._transition(cfg, bool(run), bool(idle), evaluated, guard)

        # Drop a running stage on a restart, a change to IDLE, idle mode or CAR_FE.EN clear, and clear
        # done but for idle mode
        cleared = restart is not None or (self.state == IDLE and state != IDLE) or not cfg["carrier"]["fe_en"]
        self._fe_advance(dropped=cleared or bool(idle), cleared=cleared)

        # Move to the slot of n + 1
        self.next_symbol = n + 1
        if self.next_symbol in self.commits:
            self.active = _merge(self.active, self.commits.pop(self.next_symbol))
        self._fe_word(self.next_symbol, self.active)
        self.current = self._outputs(self.next_symbol, self.active, fail, restart, window_end, tuple(sat))
        return self.current

    def _transition(self, cfg, run, idle, result, guard=()):
        acq = cfg["acq"]
        state = self.state
        centers = list(acq["center_list"])
        acquiring = state in (CMA, SAG, DD)
        limit = STATE_LIMIT.get(state)
        timeout = limit is not None and self.timer >= int(acq[limit])
        lock_windows = max(int(acq["lock_windows"]), 1)
        loss_windows = max(int(acq["loss_windows"]), 1)
        fail = False
        restart = None
        target = state
        renew = False
        self.pass_through = not acq["seq_en"]
        estimating = bool(acq["seq_en"]) and bool(cfg["carrier"]["fe_en"])
        self.keep = (False,) * self.spec.npol

        # Measure the centre gain in the first whitening of an attempt, whatever rule applies
        if state == WHITEN and self.restarts == 0 and result is not None:
            self.gain = [centre_gain(power) for power in result["P"]]

        def counted(kind):
            nonlocal fail, restart, target, renew
            if self.restarts < int(acq["max_restarts"]):
                self.restarts += 1
                if kind == "moving":
                    self.index = (self.index + 1) % LIST_LEN
                    restart = (centers[self.index], INIT_CENTER, tuple(self.gain))
                    target = WHITEN

                    # Keep the frequency unless the window may have caught a tone
                    line = result is not None and any(result["line"])
                    self.keep = (estimating and not line,) * self.spec.npol
                else:
                    restart = (centers[self.index], INIT_AUTO, (1,) * self.spec.npol)
                    target = CMA
                    self.keep = (estimating,) + (False,) * (self.spec.npol - 1)
                renew = True
            else:
                fail = True
                target = HOLDOFF

        if not acq["seq_en"] or not run:
            target = IDLE
        elif state == IDLE:
            target = SETTLE
            self.restarts, self.index = 0, 0
        elif state == SETTLE and timeout:
            self.index = 0
            self.gain = [1] * self.spec.npol
            restart = (centers[0], INIT_CENTER, tuple(self.gain))
            target = WHITEN
        elif state == WHITEN and timeout:
            target = CMA
        elif acquiring and result is not None and result["singular"]:
            counted("butterfly")
        elif acquiring and result is not None and any(r or l for r, l in zip(result["ring"], result["line"])):
            counted("moving")
        elif state == CMA and result is not None and all(result["open"]) and (
                not acq["gear_en"] or self.gear == GEARS - 1) and (not estimating or self.fe["done"]):
            target = SAG
        elif state == SAG and result is not None and not any(result["high"]):
            target = DD
        elif state == DD and result is not None and all(
                min(g + 1, COUNT_MAX) >= lock_windows and ok for g, ok in zip(self.good, result["good"])):
            target = LOCKED
        elif acquiring and timeout:
            counted("moving")
        elif state == LOCKED:
            if idle:
                target = DD
            elif result is not None or any(guard):
                if result is not None:
                    self.good = [min(g + 1, COUNT_MAX) if ok else 0 for g, ok in zip(self.good, result["good"])]
                    self.bad = [min(b + 1, COUNT_MAX) if bad else 0 for b, bad in zip(self.bad, result["bad"])]
                    for pol in range(self.spec.npol):
                        if self.lock[pol] and self.bad[pol] >= loss_windows:
                            self.lock[pol] = False
                        elif not self.lock[pol] and self.good[pol] >= lock_windows:
                            self.lock[pol] = True

                # Drop the lock of a polarization whose guard asks for it
                for pol, flag in enumerate(guard):
                    if flag:
                        self.lock[pol] = False
                        self.good[pol] = 0
                if not any(self.lock):
                    target = SETTLE
                    self.restarts, self.index = 0, 0
        elif state == HOLDOFF and timeout and acq["auto_retry"]:
            target = SETTLE
            self.restarts, self.index = 0, 0

        # Move to the next CMA gear in a step that keeps the state
        if state == CMA and target == CMA and restart is None and not fail and result is not None \
                and acq["gear_en"] and self.gear < GEARS - 1 and all(result["calm"][self.gear]):
            self.gear += 1

        # Count good windows in a DD step that keeps the state
        if state == DD and target == DD and result is not None:
            self.good = [min(g + 1, COUNT_MAX) if ok else 0 for g, ok in zip(self.good, result["good"])]

        # Restart the timer and the window counts on a restart or a change of state
        if target != state or renew or restart is not None:
            self.timer = 1
            self.good = [0] * self.spec.npol
            self.bad = [0] * self.spec.npol
        else:
            self.timer = min(self.timer + 1, TIMER_MAX)
        if target != CMA or restart is not None:
            self.gear = 0
        if target == LOCKED and state != LOCKED:
            self.lock = [True] * self.spec.npol
        elif target != LOCKED:
            self.lock = [False] * self.spec.npol
        self.state = target
        return fail, restart

    def _fe_advance(self, dropped, cleared):
        """Advance the estimator run past the slot of the step, whose word it follows."""
        fe = self.fe
        word = self.fe_ctl
        fe["load"] = False
        if dropped:
            fe["phase"] = None
            if cleared:
                fe["done"] = False
        elif fe["phase"] == "stage":
            if word.stage_end:
                fe["phase"], fe["gap"] = "gap", 1
            else:
                fe["count"] += 1
        elif fe["phase"] == "gap":
            fe["gap"] += 1
            if fe["gap"] == FE_GAP:
                fe["load"] = True
                if fe["stage"] >= fe["last"]:
                    fe["phase"], fe["done"] = "last", True
                else:
                    fe["phase"], fe["stage"], fe["count"] = "stage", fe["stage"] + 1, 0
        elif fe["phase"] == "last":
            fe["phase"] = None

    def _fe_word(self, symbol, cfg):
        """Form the estimator word of a slot from the run state and the registers committed for it.

        A host restart drops the run from the slot of its pulse, so a new run can start in that slot.
        """
        fe = self.fe
        car = cfg["carrier"]
        if symbol in self.host:
            fe["phase"], fe["done"], fe["load"] = None, False, False

        # Start a run in CMA once the state timer reaches START
        enabled = not self.pass_through and bool(car["fe_en"])
        if enabled and fe["phase"] is None and not fe["done"] and self.state == CMA \
                and self.timer >= int(car["fe_start"]):
            fe["phase"], fe["stage"], fe["count"] = "stage", 0, 0
        fe["last"] = int(car["fe_last"])
        if not enabled:
            self.fe_ctl = FE_IDLE
            return
        quiet = int(not fe["done"] or fe["phase"] == "last")
        if fe["phase"] != "stage":
            self.fe_ctl = FeCtl(quiet=quiet, load=int(fe["load"]))
            return

        # Give B with every symbol of the stage, because the carrier reduces each block with it
        stage = list(car["fe_stage"])[fe["stage"]]
        b, count = int(stage["b"]), fe["count"]
        self.fe_ctl = FeCtl(quiet=quiet, acc=1, block_end=int((count & ((1 << b) - 1)) == (1 << b) - 1),
                            first_block=int((count >> b) == 0),
                            stage_end=int(count == (1 << (b + int(stage["n"]))) - 1), b=b, load=int(fe["load"]))

    def _outputs(self, symbol, cfg, fail, restart, mse_valid, sat):
        npol = self.spec.npol
        if self.pass_through:
            eq_mode, track, fd_mode = int(cfg["adapt"]["mode"]), False, bool(cfg["carrier"]["fd_en"])
        else:
            eq_mode, track, fd_mode = STATE_OUTPUTS[self.state]
            if fd_mode is None:
                fd_mode = bool(cfg["carrier"]["fd_en"]) and not cfg["carrier"]["fe_en"]
        pulse, center, init, gain = False, 0, INIT_CENTER, (1,) * npol
        keep = (False,) * npol
        if restart is not None:
            pulse, (center, init, gain) = True, restart
            keep = self.keep
        if symbol in self.host:
            pulse, center, init = True, int(cfg["adapt"]["center"]), int(cfg["adapt"]["init_mode"])
            gain = (1,) * npol
            keep = (False,) * npol
        pad = (False,) * (2 - npol)
        zero = (0,) * (2 - npol)
        one = (1,) * (2 - npol)
        step_cma = None
        gains = None
        acq = cfg["acq"]
        if not self.pass_through and acq["gear_en"]:
            step_cma = tuple(int(part) for part in list(acq["step_gear"])[self.gear])

        # Pull-in gains and the weighted detector until lock, tracking gains and the raw detector after
        car_set = CAR_SET_HOST
        if not self.pass_through and acq["car_sched"]:
            car = dict(CARRIER_SETS, **cfg["carrier"])
            locked = self.state == LOCKED
            late = self.state in (SAG, DD, LOCKED) or (self.state == CMA and self.gear == GEARS - 1)
            car_set = CAR_SET_TRACK if locked else CAR_SET_LOW if late else CAR_SET_PULL
            gains = {"kp": car["kp_track"] if locked else car.get("kp", (0, 0)),
                     "ki": car["ki_track"] if locked else car.get("ki", (0, 0)),
                     "kf": car["kf_low"] if late else car.get("kf", (0, 0)),
                     "dd_weight": 0 if locked else 1}
        return Controls(gear=self.gear, step_cma=step_cma, carrier=gains, car_set=car_set,
                        eq_mode=eq_mode, track=track, fd_mode=fd_mode, restart=pulse, restart_center=center,
                        restart_init=init, restart_gain=tuple(gain) + one, lock=tuple(self.lock) + pad, state=self.state, restarts=self.restarts,
                        mse=tuple(self.mse) + zero, disp=tuple(self.disp) + zero, mse_valid=mse_valid,
                        acq_fail=fail, sat=tuple(sat) + pad, fe_ctl=self.fe_ctl, restart_keep=tuple(keep) + pad)


def run(y, d, e, taps, cfg, actions=None, build="large", run=None, idle=None, guard_loss=None):
    """Open-loop sequencer over a recorded symbol stream.

    y, d, e: complex arrays (NPOL, nsym). taps: one (NPATH, NTAPS) array or (first_symbol, taps)
    segments. actions: ('commit', symbol, update) and ('restart', symbol), the host restart pulse
    in the slot of symbol. run, idle: bool arrays (nsym,) per step, None for always running and
    never idle. guard_loss: bool array (NPOL, nsym) of the decision-feedback loss request after
    each symbol, None for none. Returns arrays with the Controls field names, entry n being the slot of symbol n
    (nsym + 1 entries), and 'windows', the list of window results in symbol order.
    """
    spec = get_build(build)
    y = np.atleast_2d(np.asarray(y))
    d = np.atleast_2d(np.asarray(d))
    e = np.atleast_2d(np.asarray(e))
    nsym = y.shape[1]
    if isinstance(taps, list):
        segments = sorted(((int(first), np.asarray(value)) for first, value in taps), key=lambda item: item[0])
    else:
        segments = [(0, np.asarray(taps))]
    run = np.ones(nsym, bool) if run is None else np.asarray(run, bool)
    idle = np.zeros(nsym, bool) if idle is None else np.asarray(idle, bool)
    guard_loss = np.zeros((spec.npol, nsym), bool) if guard_loss is None else np.atleast_2d(np.asarray(guard_loss, bool))

    sequencer = Sequencer(cfg, spec)
    for action in actions or []:
        if action[0] == "commit":
            sequencer.commit(action[1], action[2])
        elif action[0] == "restart":
            sequencer.host_restart(action[1])
        else:
            raise ValueError(f"unknown action {action[0]}")

    entries = [sequencer.controls(0)]
    segment = 0
    for n in range(nsym):
        while segment + 1 < len(segments) and segments[segment + 1][0] <= n:
            segment += 1
        entries.append(sequencer.step(n, y[:, n], d[:, n], e[:, n], segments[segment][1], run=run[n],
                                      idle=idle[n], guard_loss=guard_loss[:, n]))
    out = {name: np.array([getattr(entry, name) for entry in entries]) for name in CONTROL_FIELDS
           if name not in ("step_cma", "carrier", "fe_ctl")}

    # Keep the optional step and gains as objects, None where the committed values apply
    for name in ("step_cma", "carrier", "fe_ctl"):
        out[name] = np.empty(len(entries), object)
        for index, entry in enumerate(entries):
            out[name][index] = getattr(entry, name)
    out["windows"] = sequencer.windows
    return out
