"""Carrier recovery with the slicer decision in the loop"""

import math
from fractions import Fraction

import numpy as np

from . import slicer
from .fixed import as_int, step_value
from .params import D_CAR, LEVEL_A, get_build

PHASE_W = 24
ROT_LATENCY = 10
ERR_LATENCY = 3

DEFAULT_CFG = {"loop_en": 0, "freeze": 0, "fd_en": 0, "kp": (0, 0), "ki": (0, 0), "kf": (0, 0), "fd_span": 0,
               "fd_ring_tol": 0, "freq_init": 0, "dd_weight": 0}

# Rings whose points all lie at odd multiples of 45 degrees, per order code
RING_LEVEL = ((1,), (1, 3), (1, 3, 7), (1, 3, 7, 9, 11, 13, 15), (1, 3, 7, 9, 11, 19, 21, 23),
              (1, 3, 7, 9, 11, 19, 21, 23))
RING_GAIN = tuple(tuple(int(round(2 ** 21 / (math.sqrt(2) * level * LEVEL_A[order]))) for level in levels)
                  for order, levels in enumerate(RING_LEVEL))
FD_RECIP = (0,) + tuple(int(round(4096 / k)) for k in range(1, 17))

# The DD detector weight stops growing below this level from 256-QAM up
DD_WEIGHT_FLOOR = 5
FD_AGE_NONE = 31
FD_SPAN_MAX = 16
FD_CLAMP = 1 << 17
DEFAULT_SLICER = {"order": 0, "llr_scale": [4096] * 6}


def dd_weight_norm(order):
    """N = sum(i^2 + j^2) / sum((i^2 + j^2) / max(|i|, |j|, c)^2) over the points, and the level c."""
    levels = 2 << order
    odd = [2 * k - levels + 1 for k in range(levels)]
    floor = DD_WEIGHT_FLOOR if order >= 3 else levels - 1
    total = sum(i * i + j * j for i in odd for j in odd)
    weighted = sum(Fraction(i * i + j * j, max(abs(i), abs(j), floor) ** 2) for i in odd for j in odd)
    return Fraction(total) / weighted, floor


def dd_weight_table(order):
    """Q[(m - 1) / 2] = round(256 N / max(m, c)^2) for the odd levels m of the order."""
    norm, floor = dd_weight_norm(order)
    return tuple(math.floor(256 * norm / max(m, floor) ** 2 + Fraction(1, 2)) for m in range(1, 2 << order, 2))


DD_WEIGHT = tuple(dd_weight_table(order) for order in range(6))


def dd_detector(e_re, e_im, d_re, d_im, order, weight=True):
    """DD detector output, weighted by the larger level of the decision when weight is set."""
    raw = (e_re * d_im - e_im * d_re + (1 << 5)) >> 6
    if not weight:
        return raw
    level = max(abs(d_re), abs(d_im)) // LEVEL_A[order]
    return (raw * DD_WEIGHT[order][(level - 1) // 2] + (1 << 7)) >> 8


def sine_table():
    return [int(round(65535 * math.sin(2 * math.pi * (k + 0.5) / 4096))) for k in range(1024)]


TABLE = sine_table()


def cos_sin(phi):
    """17-bit cosine and sine of a 24-bit phase."""
    top = (int(phi) >> 12) & 0xFFF
    quadrant = top >> 10
    k = top & 1023
    if quadrant == 0:
        return TABLE[1023 - k], TABLE[k]
    if quadrant == 1:
        return -TABLE[k], TABLE[1023 - k]
    if quadrant == 2:
        return -TABLE[1023 - k], -TABLE[k]
    return TABLE[k], -TABLE[1023 - k]


def _sat16(value):
    if value < -32768:
        return -32768, True
    if value > 32767:
        return 32767, True
    return value, False


def _signed24(value):
    value = int(value) & 0xFFFFFF
    return value - (1 << 24) if value & 0x800000 else value


def _carrier_fields(cfg):
    merged = dict(DEFAULT_CFG)
    merged.update(cfg)
    merged["kp"] = step_value(merged["kp"])
    merged["ki"] = step_value(merged["ki"])
    merged["kf"] = step_value(merged["kf"])
    merged["freq_init"] = _signed24(merged["freq_init"])
    return merged


def _slicer_fields(cfg, build):
    merged = dict(DEFAULT_SLICER)
    merged.update(cfg)
    order = int(min(int(merged["order"]), get_build(build).max_order))
    return order, [int(v) for v in merged["llr_scale"]]


def ring_energy(order):
    """Energy R = 2 i^2 a^2 of every ring of the order, in table order."""
    a = LEVEL_A[order]
    return [2 * level * level * a * a for level in RING_LEVEL[order]]


def ring_match(energy, order, ring_tol):
    """(hit, gain) of a symbol energy against the rings of the effective order."""
    a = LEVEL_A[order]
    window = (int(ring_tol) * a * a) >> 6
    for ring, gain in zip(ring_energy(order), RING_GAIN[order]):
        if abs(int(energy) - ring) <= window:
            return True, gain
    return False, 0


def fourth_power(z_re, z_im, gain):
    """Fourth power of the rotated symbol scaled by the ring gain to a modulus near 2^12."""
    v_re = (int(z_re) * gain + (1 << 8)) >> 9
    v_im = (int(z_im) * gain + (1 << 8)) >> 9
    s_re = (v_re * v_re - v_im * v_im + (1 << 11)) >> 12
    s_im = (v_re * v_im + (1 << 10)) >> 11
    w_re = (s_re * s_re - s_im * s_im + (1 << 11)) >> 12
    w_im = (s_re * s_im + (1 << 10)) >> 11
    return w_re, w_im


def pair_term(w_re, w_im, ref_re, ref_im, k):
    """(fd, clamped) of a qualifying symbol and the reference k symbols before it."""
    b_re = (int(ref_re) * FD_RECIP[k] + (1 << 11)) >> 12
    b_im = (int(ref_im) * FD_RECIP[k] + (1 << 11)) >> 12
    c = int(w_re) * b_im - int(w_im) * b_re
    raw = (c + (1 << 7)) >> 8
    fd = min(max(raw, -FD_CLAMP), FD_CLAMP - 1)
    return fd, fd != raw


def rotate(y_re, y_im, c, s):
    z_re, flag_re = _sat16((y_re * c - y_im * s + (1 << 15)) >> 16)
    z_im, flag_im = _sat16((y_re * s + y_im * c + (1 << 15)) >> 16)
    return z_re, z_im, flag_re or flag_im


LOOP_FIELDS = ("r_re", "r_im", "z_re", "z_im", "d_re", "d_im", "e_re", "e_im", "pd", "err_re", "err_im", "freq", "phase", "phi",
               "sat_rot", "sat_loop", "sat_err", "hit", "pe", "fd", "sat_fd", "u", "f", "age")


class Loop:
    """Carrier loops and slicer decisions of every polarization, one symbol per step."""

    def __init__(self, cfg, npol, build="large"):
        self.build = build
        self.npol = npol
        self.car = _carrier_fields(cfg.get("carrier", {}))
        self.order, self.scale = _slicer_fields(cfg.get("slicer", {}), build)
        self.integ = [self.car["freq_init"] << 8] * npol
        self.phi = [0] * npol
        self.queue = [[(0, 0)] * D_CAR for _ in range(npol)]
        self.ref = [(0, 0)] * npol
        self.age = [FD_AGE_NONE] * npol
        self.restart_next = False

    def step(self, n, y_re, y_im, commit=None, fd_mode=False, restart=False, restart_now=None, gains=None,
             section=None):
        """Symbol n of every polarization.

        commit: the committed set loaded by a tagged symbol n, or None. fd_mode is car_fd_mode of
        symbol n. restart is acq_restart in the slot of symbol n, which restarts the loop at
        symbol n + 1. restart_now forces (True) or suppresses (False) a restart at symbol n itself,
        for callers that list the restarted symbols. gains: the sequencer's kp, ki, kf and dd_weight
        for symbol n in place of the committed ones, or None. section: None, or a function of
        (polarization, r_re, r_im, order) that gives the decision-feedback output z of the rotated
        symbol r. The frequency detector keeps r. Returns a dict of lists per polarization with
        the LOOP_FIELDS names, and 'order', 'llr_scale'.
        """
        # Restart the loop at the first symbol after the pulse
        restarting = self.restart_next if restart_now is None else bool(restart_now)
        self.restart_next = bool(restart)
        if restarting:
            self.queue = [[(0, 0)] * D_CAR for _ in range(self.npol)]
            self.age = [FD_AGE_NONE] * self.npol

        # Reload the active copy on a tagged symbol
        reload = False
        if commit is not None:
            previous = self.car["freq_init"]
            self.car = _carrier_fields(commit.get("carrier", {}))
            self.order, self.scale = _slicer_fields(commit.get("slicer", {}), self.build)
            reload = self.car["freq_init"] != previous
        car = self.car
        if gains is not None:
            car = _carrier_fields(dict(car, **gains))
        mant_p, shift_p = car["kp"]
        mant_i, shift_i = car["ki"]
        mant_f, shift_f = car["kf"]
        closed = car["loop_en"] and not car["freeze"]
        span = min(int(car["fd_span"]), FD_SPAN_MAX)
        result = {name: [0] * self.npol for name in LOOP_FIELDS}

        for pol in range(self.npol):
            # Advance the loop filter and NCO
            u, f = self.queue[pol].pop(0)
            g = u if closed else 0
            h = f if closed else 0
            prop = (g * mant_p) >> shift_p
            inc = ((g * mant_i * 256) >> shift_i) + ((h * mant_f * 256) >> shift_f)
            base = (car["freq_init"] << 8) if (n == 0 or reload or restarting) else self.integ[pol]
            total = base + inc
            self.integ[pol] = min(max(total, -(1 << 31)), (1 << 31) - 1)
            sat_loop = self.integ[pol] != total
            step = ((self.integ[pol] >> 8) + prop) & 0xFFFFFF
            previous_phi = 0 if restarting else self.phi[pol]
            self.phi[pol] = (previous_phi + step) & 0xFFFFFF

            # Rotate, and pass the decision-feedback section
            c, s = cos_sin(self.phi[pol])
            r_re, r_im, flag = rotate(int(y_re[pol]), int(y_im[pol]), c, s)
            z_re, z_im = (r_re, r_im) if section is None else section(pol, r_re, r_im, self.order)

            # Decide
            d_re, e_re = slicer.decide_scalar(z_re, self.order)
            d_im, e_im = slicer.decide_scalar(z_im, self.order)
            e_re, _ = _sat16(e_re)
            e_im, _ = _sat16(e_im)

            # Select the ring on the rotator input energy
            hit, gain = False, 0
            if fd_mode:
                energy = int(y_re[pol]) ** 2 + int(y_im[pol]) ** 2
                hit, gain = ring_match(energy, self.order, car["fd_ring_tol"])

            # Form the fourth-power phase error and the pair difference
            age = self.age[pol]
            pe, fd, sat_fd = 0, 0, False
            if hit:
                w_re, w_im = fourth_power(r_re, r_im, gain)
                pe = 4 * w_im
                if 1 <= age <= span:
                    fd, sat_fd = pair_term(w_re, w_im, self.ref[pol][0], self.ref[pol][1], age)
                self.ref[pol] = (w_re, w_im)
                self.age[pol] = 1
            elif fd_mode:
                self.age[pol] = min(age + 1, FD_AGE_NONE)
            else:
                self.age[pol] = FD_AGE_NONE

            # Queue the detector output of the mode
            pd = dd_detector(e_re, e_im, d_re, d_im, self.order, bool(car["dd_weight"]))
            entry = (pe, fd) if fd_mode else (pd, 0)
            self.queue[pol].append(entry)

            # Derotate the error
            err_re, clamp_re = _sat16((e_re * c + e_im * s + (1 << 15)) >> 16)
            err_im, clamp_im = _sat16((e_im * c - e_re * s + (1 << 15)) >> 16)

            values = {"r_re": r_re, "r_im": r_im, "z_re": z_re, "z_im": z_im, "d_re": d_re, "d_im": d_im, "e_re": e_re, "e_im": e_im,
                      "pd": pd, "err_re": err_re, "err_im": err_im, "freq": self.integ[pol] >> 8,
                      "phase": self.phi[pol] >> 8, "phi": self.phi[pol], "sat_rot": flag, "sat_loop": sat_loop,
                      "sat_err": clamp_re or clamp_im, "hit": hit, "pe": pe, "fd": fd, "sat_fd": sat_fd,
                      "u": entry[0], "f": entry[1], "age": age}
            for name, value in values.items():
                result[name][pol] = value
        result["order"] = self.order
        result["llr_scale"] = list(self.scale)
        return result


def run(y_re, y_im, cfg, tags=None, commits=None, build="large", fd_mode=None, restarts=None):
    """Carrier loops of every polarization with the slicer decision, indexed by symbol.

    y_re, y_im: arrays (NPOL, nsym) of equalizer output symbols in arrival order after reset.
    cfg: dict with 'carrier' (cfg_carrier_t fields, kp and ki as (mant, shift), a dict or a packed
    step_t) and 'slicer' (cfg_slicer_t fields 'order', 'llr_scale'), the committed set at reset.
    tags, commits: symbols with meta.tag set, and for each the committed set it loads, either as
    commits = {symbol: cfg} (tags follow from it) or tags alone with the same cfg reloaded.
    A tagged symbol reloads the integrator only when its freq_init differs from the active one.
    fd_mode: None (every symbol in DD mode) or the mode of each symbol, 1 for FD (scalar or (nsym,)).
    restarts: None or the symbols r that start a restarted loop (the pulse came in the slot of r - 1).
    Returns a dict of arrays (NPOL, nsym): 'z_re', 'z_im', 'sat_rot', 'd_re', 'd_im', 'e_re', 'e_im'
    (slicer error sat16(z - d)), 'pd', 'err_re', 'err_im', 'sat_err' (derotated error and its
    clamp), 'freq' (o_freq after the symbol), 'phase' (o_phase of the symbol), 'phi', 'sat_loop',
    'hit', 'pe', 'fd', 'sat_fd', 'u', 'f' (the queue entry left by the symbol), 'age' (pair distance seen
    by the symbol, 31 for none); per symbol 'order' and 'llr_scale' (nsym, 6) as used by the slicer, and the
    slicer results under 'llr' (NPOL, nsym, 12) and 'sat_llr' (NPOL, nsym).
    """
    y_re = np.atleast_2d(as_int(y_re))
    y_im = np.atleast_2d(as_int(y_im))
    npol, nsym = y_re.shape
    commits = dict(commits or {})
    tag_set = set(commits)
    if tags is not None:
        marks = np.asarray(tags)
        if marks.dtype == bool:
            tag_set |= set(np.flatnonzero(marks).tolist())
        else:
            tag_set |= set(int(v) for v in marks.ravel())
    fd_mode = np.broadcast_to(np.asarray(0 if fd_mode is None else fd_mode, bool), (nsym,))
    restart_set = set(int(v) for v in (restarts or ()))

    out = {name: np.zeros((npol, nsym), np.int64) for name in LOOP_FIELDS}
    for name in ("sat_rot", "sat_loop", "sat_err", "hit", "sat_fd"):
        out[name] = np.zeros((npol, nsym), bool)
    orders = np.zeros(nsym, np.int64)
    scales = np.zeros((nsym, 6), np.int64)
    rows_re = y_re.tolist()
    rows_im = y_im.tolist()
    loop = Loop(cfg, npol, build)
    active = cfg

    for n in range(nsym):
        # Reload the active copy on a tagged symbol
        commit = None
        if n in tag_set:
            active = commits.get(n, active)
            commit = active
        step = loop.step(n, [row[n] for row in rows_re], [row[n] for row in rows_im], commit,
                         fd_mode=bool(fd_mode[n]), restart_now=n in restart_set)
        for name in LOOP_FIELDS:
            out[name][:, n] = step[name]
        orders[n] = step["order"]
        scales[n] = step["llr_scale"]

    out["order"] = orders
    out["llr_scale"] = scales
    llrs = np.zeros((npol, nsym, 12), np.int64)
    sat_llr = np.zeros((npol, nsym), bool)
    for pol in range(npol):
        result = slicer.run(out["z_re"][pol], out["z_im"][pol], orders, scales, build)
        llrs[pol] = result["llr"]
        sat_llr[pol] = result["sat"]
    out["llr"] = llrs
    out["sat_llr"] = sat_llr
    return out
