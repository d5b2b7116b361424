"""Decision-feedback section"""

from collections import deque

import numpy as np

from .adapt import CMA_R2, EQ_CMA, EQ_DD, EQ_HOLD, EQ_SAG
from .fixed import step_value
from .params import LEVEL_A, get_build
from .slicer import RECIP

DFE_TAPS = 16
D_DFE = 4
SOFT_SHIFT = 4
EXTRA_BITS = 12
ACC_MIN = -(1 << 29)
ACC_MAX = (1 << 29) - 1
EPS_MIN = -(1 << 17)
EPS_MAX = (1 << 17) - 1
WIN_MIN = 4
RUN_MAX = 15

OFF, SOFT, HARD = 0, 1, 2
ARMED, FALLBACK = 0, 1

DEFAULT_CFG = {
    "mode_hold": 0, "mode_cma": 0, "mode_sag": 0, "mode_dd": 0, "mode_track": 0, "fallback": 0, "freeze": 0,
    "step_soft": (0, 0), "step_hard": (0, 0), "step_track": (0, 0), "guard_en": 0, "guard_win": 0,
    "guard_loss": 0, "guard_trip": 0, "guard_dwell": 0,
}

MODE_FIELD = {EQ_HOLD: "mode_hold", EQ_CMA: "mode_cma", EQ_SAG: "mode_sag", EQ_DD: "mode_dd"}
MODE_FIELDS = ("mode_hold", "mode_cma", "mode_sag", "mode_dd", "mode_track")


def full_cfg(cfg=None):
    """cfg_dfe_t with the defaults of this module for missing fields."""
    merged = dict(DEFAULT_CFG)
    merged.update(cfg or {})
    return merged


def mode_class(code):
    """Feedback mode of a 2-bit code: 0 OFF, 1 SOFT, 2 and 3 HARD."""
    code = int(code) & 3
    return HARD if code >= 2 else code


def scheduled_mode(cfg, eq_mode, track):
    """Mode of a symbol from the equalizer mode and tracking flag of its slot."""
    if track:
        return mode_class(cfg["mode_track"])
    field = MODE_FIELD.get(int(eq_mode))
    return OFF if field is None else mode_class(cfg[field])


def fallback_mode(cfg):
    """DFE_CTRL.FALLBACK as a mode: 0 OFF, every other code SOFT."""
    return OFF if int(cfg["fallback"]) & 3 == 0 else SOFT


def sat16(value):
    return min(max(value, -32768), 32767)


def decide(value, order):
    """(index, level, clamped) of one axis with the slicer's rule."""
    a = LEVEL_A[order]
    levels = 2 << order
    u = value + levels * a
    uc = min(max(u, 0), 2 * levels * a - 1)
    q = (uc * RECIP[order]) >> 16
    index = q - 1 if uc < q * 2 * a else q
    return index, (2 * index + 1 - levels) * a, u != uc


def soft_value(value, order):
    """Fed-back value of SOFT mode: clamped to the outermost level, rounded to a multiple of 16."""
    edge = ((2 << order) - 1) * LEVEL_A[order]
    clamped = min(max(value, -edge), edge)
    return ((clamped + (1 << (SOFT_SHIFT - 1))) >> SOFT_SHIFT) << SOFT_SHIFT


def cma_error(z_re, z_im, order):
    p = z_re * z_re + z_im * z_im - CMA_R2[order]
    q = (p + (1 << 9)) >> 10
    return (z_re * q + (1 << 11)) >> 12, (z_im * q + (1 << 11)) >> 12


def scale_error(e_re, e_im, step):
    """eps of both parts and whether either was clamped; step is (mant, shift)."""
    mant, shift = step
    half = (1 << (shift - 1)) if shift > 0 else 0
    raw_re = (e_re * mant * (1 << 16) + half) >> shift
    raw_im = (e_im * mant * (1 << 16) + half) >> shift
    eps_re = min(max(raw_re, EPS_MIN), EPS_MAX)
    eps_im = min(max(raw_im, EPS_MIN), EPS_MAX)
    return eps_re, eps_im, eps_re != raw_re or eps_im != raw_im


class Section:
    """One polarization of hd_dfe, one symbol per step() from the reset on.

    taps are the 18-bit taps b[1..16] left from before the reset, zero when not given. The history
    starts empty, because its length is reset. The state is kept in Python integers, which are
    faster than NumPy arrays of 16 entries.
    """

    def __init__(self, pol=0, build="large", taps=None):
        self.pol = int(pol)
        self.spec = get_build(build)
        values = np.zeros(DFE_TAPS, complex) if taps is None else np.asarray(taps)
        self.acc_re = [int(v) << EXTRA_BITS for v in np.real(values)]
        self.acc_im = [int(v) << EXTRA_BITS for v in np.imag(values)]
        self.reset()

    def reset(self):
        """Either reset: control state and the length of the history. The taps are data."""
        self.blank = D_DFE
        self.decim = 0
        self.clear_guard()
        self.queue = deque([None] * D_DFE)
        self.hist_re = [0] * DFE_TAPS
        self.hist_im = [0] * DFE_TAPS

    def clear_guard(self):
        self.state = ARMED
        self.position = 0
        self.count = 0
        self.dwell = 0
        self.run = 0

    def taps(self):
        """18-bit taps b[1..16] as (re, im) lists."""
        return [a >> EXTRA_BITS for a in self.acc_re], [a >> EXTRA_BITS for a in self.acc_im]

    def write(self, index, re, im):
        """Host write of b[index + 1], clearing its extra fraction bits."""
        self.acc_re[int(index)] = int(re) << EXTRA_BITS
        self.acc_im[int(index)] = int(im) << EXTRA_BITS

    def clear(self):
        """Restart: taps with their extra bits, history and guard."""
        self.acc_re = [0] * DFE_TAPS
        self.acc_im = [0] * DFE_TAPS
        self.hist_re = [0] * DFE_TAPS
        self.hist_im = [0] * DFE_TAPS
        self.clear_guard()
        self.blank = D_DFE
        self.decim = 0

    def _guard(self, cfg, sched, clamped, track):
        """Advance the guard with one symbol; returns (trip, loss)."""
        trip = False
        if not int(cfg["guard_en"]):
            self.clear_guard()
            return False, False
        if sched == HARD:
            if self.state == ARMED:
                self.position += 1
                self.count += int(clamped)
                if self.position >= 1 << max(int(cfg["guard_win"]), WIN_MIN):
                    if self.count > int(cfg["guard_trip"]):
                        trip = True
                        self.state = FALLBACK
                        self.dwell = 0
                        self.run = min(self.run + 1, RUN_MAX)
                    else:
                        self.run = 0
                    self.position = 0
                    self.count = 0
            else:
                self.dwell += 1
                if self.dwell >= max(int(cfg["guard_dwell"]), 1):
                    self.state = ARMED
                    self.position = 0
                    self.count = 0
        limit = int(cfg["guard_loss"])
        loss = bool(track) and limit != 0 and self.run >= limit
        return trip, loss

    def _update(self, due, leak):
        """Leak and update every tap with a queued error and its history; returns the clamp flag."""
        eps_re, eps_im, _, x_re, x_im = due
        sat_tap = False
        for name, grad in (("acc_re", [(eps_re * xr + eps_im * xi + (1 << 7)) >> 8 for xr, xi in zip(x_re, x_im)]),
                           ("acc_im", [(eps_im * xr - eps_re * xi + (1 << 7)) >> 8 for xr, xi in zip(x_re, x_im)])):
            acc = getattr(self, name)
            if leak > 0:
                raw = [a - (a >> leak) + g for a, g in zip(acc, grad)]
            else:
                raw = [a + g for a, g in zip(acc, grad)]
            new = [ACC_MIN if v < ACC_MIN else ACC_MAX if v > ACC_MAX else v for v in raw]
            sat_tap = sat_tap or new != raw
            setattr(self, name, new)
        return sat_tap

    def step(self, r_re, r_im, cfg, order, leak_shift, decim_m1, eq_mode, track, restart=False, snap_hold=False,
             writes=()):
        """Symbol n: feedback sum, error, guard and the update between n and n + 1.

        cfg: full cfg_dfe_t committed for n. order: effective order code of n. writes: host writes
        (index, re, im) that land before n. Returns a dict of the symbol's results.
        """
        for index, re, im in writes:
            self.write(index, re, im)
        r_re, r_im = int(r_re), int(r_im)
        order = int(order)
        eq_mode = int(eq_mode)

        # Effective mode of this symbol
        sched = scheduled_mode(cfg, eq_mode, track)
        mode = fallback_mode(cfg) if sched == HARD and self.state == FALLBACK else sched

        # Subtract the feedback sum
        sat = False
        if mode == OFF:
            z_re, z_im = r_re, r_im
        else:
            b_re = [a >> EXTRA_BITS for a in self.acc_re]
            b_im = [a >> EXTRA_BITS for a in self.acc_im]
            h_re, h_im = self.hist_re, self.hist_im
            s_re = sum(map(int.__mul__, b_re, h_re)) - sum(map(int.__mul__, b_im, h_im))
            s_im = sum(map(int.__mul__, b_re, h_im)) + sum(map(int.__mul__, b_im, h_re))
            raw_re = r_re - ((s_re + (1 << 14)) >> 15)
            raw_im = r_im - ((s_im + (1 << 14)) >> 15)
            z_re, z_im = sat16(raw_re), sat16(raw_im)
            sat = z_re != raw_re or z_im != raw_im

        # Decide, and form the fed-back value
        _, d_re, clamp_re = decide(z_re, order)
        _, d_im, clamp_im = decide(z_im, order)
        if mode == HARD:
            f_re, f_im = d_re, d_im
        elif mode == SOFT:
            f_re, f_im = soft_value(z_re, order), soft_value(z_im, order)
        else:
            f_re = f_im = 0

        # Scale the error of this symbol and queue it with its history
        entry = None
        eps = (0, 0)
        if mode != OFF and eq_mode != EQ_HOLD:
            if mode == HARD:
                e_re, e_im = z_re - d_re, z_im - d_im
            else:
                e_re, e_im = cma_error(z_re, z_im, order)
            name = "step_track" if track else ("step_soft" if mode == SOFT else "step_hard")
            eps_re, eps_im, sat_eps = scale_error(e_re, e_im, step_value(cfg[name]))
            entry = (eps_re, eps_im, sat_eps, self.hist_re, self.hist_im)
            eps = (eps_re, eps_im)
        self.queue.append(entry)
        due = self.queue.popleft()

        # Advance the guard
        trip, loss = self._guard(cfg, sched, mode == HARD and (clamp_re or clamp_im), track)

        # Apply the update due after this symbol
        blanked = self.blank > 0
        if blanked:
            self.blank -= 1
        frozen = (int(cfg["freeze"]) >> self.pol) & 1 == 1
        updated = not blanked and self.decim == 0 and due is not None and not frozen and not snap_hold
        sat_tap = sat_err = False
        if updated:
            sat_err = due[2]
            sat_tap = self._update(due, int(leak_shift))
        if blanked:
            self.decim = 0
        else:
            self.decim = 0 if self.decim >= int(decim_m1) else self.decim + 1

        # Shift the history, which an OFF symbol clears; the queue keeps the old lists
        if mode == OFF:
            self.hist_re = [0] * DFE_TAPS
            self.hist_im = [0] * DFE_TAPS
        else:
            self.hist_re = [f_re] + self.hist_re[:-1]
            self.hist_im = [f_im] + self.hist_im[:-1]

        # Clear everything at a restart in this symbol's slot
        if restart:
            self.clear()
            loss = False

        return {"z_re": z_re, "z_im": z_im, "sat": sat, "mode": mode, "sched": sched, "f_re": f_re, "f_im": f_im,
                "d_re": d_re, "d_im": d_im, "eps_re": eps[0], "eps_im": eps[1], "updated": updated,
                "sat_tap": sat_tap, "sat_err": sat_err, "trip": trip, "loss": loss,
                "fallback": self.state == FALLBACK, "trips": self.run}


RESULT_FIELDS = ("z_re", "z_im", "sat", "mode", "sched", "f_re", "f_im", "d_re", "d_im", "eps_re", "eps_im",
                 "updated", "sat_tap", "sat_err", "trip", "loss", "fallback", "trips")
BOOL_FIELDS = ("sat", "updated", "sat_tap", "sat_err", "trip", "loss", "fallback")


def _per_symbol(value, count):
    return np.broadcast_to(np.asarray(value), (count,)).tolist()


def run_section(stimulus, build="large"):
    """Run one polarization of the section over a stimulus, symbol by symbol from a reset.

    stimulus is a dict. Per-symbol entries are sequences of length nsym, and the ones marked
    'scalar or' may be given once for every symbol:

    'r'           rotated equalizer output r(n), a complex integer array or an (re, im) pair of
                  16-bit integer arrays. Its length sets nsym.
    'cfg'         cfg_dfe_t committed for each symbol: a dict (every symbol) or a sequence of nsym
                  dicts. Fields: mode_hold, mode_cma, mode_sag, mode_dd, mode_track, fallback (2-bit
                  codes), freeze (bit p for polarization p), step_soft, step_hard, step_track as
                  (mant, shift), a {'mant', 'shift'} dict or a packed step_t, guard_en, guard_win,
                  guard_loss, guard_trip, guard_dwell. Missing fields take DEFAULT_CFG.
    'order'       scalar or per symbol: ORDER of the symbol (codes above the build's largest act as it)
    'leak_shift'  scalar or per symbol: EQ_CTRL.LEAK_SHIFT of the symbol, default 0
    'decim_m1'    scalar or per symbol: EQ_CTRL.DECIM_M1 of the symbol, default 0
    'eq_mode'     scalar or per symbol: equalizer mode of the symbol's slot (EQ_HOLD 0 .. EQ_DD 4)
    'track'       scalar or per symbol: tracking flag of the symbol's slot, default 0
    'restart'     per symbol or absent: restart pulse in the slot of the symbol; symbol s + 1 is
                  the first one that sees the cleared taps, history and guard
    'snap_hold'   per symbol or absent: snapshot hold of the symbol's slot, which drops the update
                  between that symbol and the next
    'writes'      {n: [(index, re, im), ...]}: host writes of b[index + 1] (index 0..15, 18-bit
                  parts) that land after the update between n - 1 and n and before the sum of n
    'pol'         polarization of the section, 0 (H) or 1 (V), for the freeze bit; default 0
    'taps'        16 complex taps b[1..16] held from before the reset, zero when absent. After a
                  hard reset they are undefined, so a test restarts or writes them before it uses
                  them. The history is empty after the reset.

    Returns a dict of arrays of length nsym (entry n is symbol n):

    'z_re', 'z_im'  section output z(n)
    'sat'           z(n) clamped on either axis (o_sat)
    'mode'          effective mode of n, 0 OFF, 1 SOFT, 2 HARD (o_mode); 'sched' the scheduled mode
    'f_re', 'f_im'  fed-back value f(n); 'd_re', 'd_im' the slicer decision of z(n)
    'eps_re', 'eps_im'  scaled error of n, zero when n forms none
    'updated'       the update between n and n + 1 was applied
    'sat_tap', 'sat_err'  in that update a tap part, or the scaled error, was clamped
                    (o_sat_tap is their OR)
    'trip'          the guard tripped at the end of n (o_guard_trip)
    'loss'          loss of lock request after n (o_guard_loss)
    'fallback', 'trips'  guard in FALLBACK, and the run of trips, after n (o_fallback, o_trips)
    'taps_re', 'taps_im'  (nsym, 16) 18-bit taps b[1..16] after n, that is B(n+1) before any host
                    write that lands before n + 1
    """
    spec = get_build(build)
    r = stimulus["r"]
    if isinstance(r, tuple):
        r_re, r_im = (np.asarray(part, np.int64) for part in r)
    else:
        r = np.asarray(r)
        r_re, r_im = np.real(r).astype(np.int64), np.imag(r).astype(np.int64)
    count = r_re.size
    cfg = stimulus.get("cfg", {})
    if isinstance(cfg, dict):
        cfgs = [full_cfg(cfg)] * count
    else:
        cfgs = [full_cfg(item) for item in cfg]
        if len(cfgs) != count:
            raise ValueError("cfg needs one entry per symbol")
    order = np.minimum(np.broadcast_to(np.asarray(stimulus.get("order", 0), np.int64), (count,)), spec.max_order)
    inputs = {name: _per_symbol(stimulus.get(name, default), count)
              for name, default in (("leak_shift", 0), ("decim_m1", 0), ("eq_mode", EQ_HOLD), ("track", 0),
                                    ("restart", 0), ("snap_hold", 0))}
    writes = stimulus.get("writes", {}) or {}

    section = Section(stimulus.get("pol", 0), spec, stimulus.get("taps"))
    out = {name: np.zeros(count, bool if name in BOOL_FIELDS else np.int64) for name in RESULT_FIELDS}
    taps_re = np.zeros((count, DFE_TAPS), np.int64)
    taps_im = np.zeros((count, DFE_TAPS), np.int64)
    rows_re, rows_im, orders = r_re.tolist(), r_im.tolist(), order.tolist()
    for n in range(count):
        result = section.step(rows_re[n], rows_im[n], cfgs[n], orders[n], inputs["leak_shift"][n],
                              inputs["decim_m1"][n], inputs["eq_mode"][n], bool(inputs["track"][n]),
                              restart=bool(inputs["restart"][n]), snap_hold=bool(inputs["snap_hold"][n]),
                              writes=writes.get(n, ()))
        for name in RESULT_FIELDS:
            out[name][n] = result[name]
        taps_re[n], taps_im[n] = section.taps()
    out["taps_re"] = taps_re
    out["taps_im"] = taps_im
    return out

