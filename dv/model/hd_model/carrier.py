"""Carrier recovery with the slicer decision in the loop"""

import math

import numpy as np

from . import slicer
from .fixed import as_int, step_value
from .params import D_CAR, get_build

PHASE_W = 24
ROT_LATENCY = 10
ERR_LATENCY = 3

DEFAULT_CFG = {"loop_en": 0, "freeze": 0, "kp": (0, 0), "ki": (0, 0), "freq_init": 0}
DEFAULT_SLICER = {"order": 0, "llr_scale": [4096] * 6}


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
    merged["freq_init"] = _signed24(merged["freq_init"])
    return merged


def _slicer_fields(cfg, build):
    merged = dict(DEFAULT_SLICER)
    merged.update(cfg)
    order = int(min(int(merged["order"]), get_build(build).max_order))
    return order, [int(v) for v in merged["llr_scale"]]


def rotate(y_re, y_im, c, s):
    z_re, flag_re = _sat16((y_re * c - y_im * s + (1 << 15)) >> 16)
    z_im, flag_im = _sat16((y_re * s + y_im * c + (1 << 15)) >> 16)
    return z_re, z_im, flag_re or flag_im


LOOP_FIELDS = ("z_re", "z_im", "d_re", "d_im", "e_re", "e_im", "pd", "err_re", "err_im", "freq", "phase", "phi",
               "sat_rot", "sat_loop", "sat_err", "fd", "sat_fd")


class Loop:
    """Carrier loops and slicer decisions of every polarization, one symbol per step."""

    def __init__(self, cfg, npol, build="large"):
        self.build = build
        self.npol = npol
        self.car = _carrier_fields(cfg.get("carrier", {}))
        self.order, self.scale = _slicer_fields(cfg.get("slicer", {}), build)
        self.integ = [self.car["freq_init"] << 8] * npol
        self.phi = [0] * npol
        self.queue = [[0] * D_CAR for _ in range(npol)]

    def step(self, n, y_re, y_im, commit=None, fd_mode=False, restart=False):
        """Symbol n of every polarization.

        commit: the committed set loaded by a tagged symbol n, or None. fd_mode and restart are
        car_fd_mode and acq_restart for the slot of symbol n. Returns a dict of lists per
        polarization with the LOOP_FIELDS names, and 'order', 'llr_scale'.
        """
        # Reload the active copy on a tagged symbol
        reload = False
        if commit is not None:
            previous = self.car["freq_init"]
            self.car = _carrier_fields(commit.get("carrier", {}))
            self.order, self.scale = _slicer_fields(commit.get("slicer", {}), self.build)
            reload = self.car["freq_init"] != previous
        car = self.car
        mant_p, shift_p = car["kp"]
        mant_i, shift_i = car["ki"]
        closed = car["loop_en"] and not car["freeze"]
        result = {name: [0] * self.npol for name in LOOP_FIELDS}

        for pol in range(self.npol):
            # Advance the loop filter and NCO
            u = self.queue[pol].pop(0)
            g = u if closed else 0
            prop = (g * mant_p) >> shift_p
            inc = (g * mant_i * 256) >> shift_i
            base = (car["freq_init"] << 8) if (n == 0 or reload) else self.integ[pol]
            total = base + inc
            self.integ[pol] = min(max(total, -(1 << 31)), (1 << 31) - 1)
            sat_loop = self.integ[pol] != total
            step = ((self.integ[pol] >> 8) + prop) & 0xFFFFFF
            self.phi[pol] = (self.phi[pol] + step) & 0xFFFFFF

            # Rotate
            c, s = cos_sin(self.phi[pol])
            z_re, z_im, flag = rotate(int(y_re[pol]), int(y_im[pol]), c, s)

            # Decide
            d_re, e_re = slicer.decide_scalar(z_re, self.order)
            d_im, e_im = slicer.decide_scalar(z_im, self.order)
            e_re, _ = _sat16(e_re)
            e_im, _ = _sat16(e_im)

            # Queue the phase detector output
            pd = (e_re * d_im - e_im * d_re + (1 << 5)) >> 6
            self.queue[pol].append(pd)

            # Derotate the error
            err_re, clamp_re = _sat16((e_re * c + e_im * s + (1 << 15)) >> 16)
            err_im, clamp_im = _sat16((e_im * c - e_re * s + (1 << 15)) >> 16)

            values = {"z_re": z_re, "z_im": z_im, "d_re": d_re, "d_im": d_im, "e_re": e_re, "e_im": e_im,
                      "pd": pd, "err_re": err_re, "err_im": err_im, "freq": self.integ[pol] >> 8,
                      "phase": self.phi[pol] >> 8, "phi": self.phi[pol], "sat_rot": flag, "sat_loop": sat_loop,
                      "sat_err": clamp_re or clamp_im, "fd": 0, "sat_fd": False}
            for name, value in values.items():
                result[name][pol] = value
        result["order"] = self.order
        result["llr_scale"] = list(self.scale)
        return result


def run(y_re, y_im, cfg, tags=None, commits=None, build="large", fd_mode=False, restarts=()):
    """Carrier loops of every polarization with the slicer decision, indexed by symbol.

    y_re, y_im: arrays (NPOL, nsym) of equalizer output symbols in arrival order after reset.
    cfg: dict with 'carrier' (cfg_carrier_t fields, kp and ki as (mant, shift), a dict or a packed
    step_t) and 'slicer' (cfg_slicer_t fields 'order', 'llr_scale'), the committed set at reset.
    tags, commits: symbols with meta.tag set, and for each the committed set it loads, either as
    commits = {symbol: cfg} (tags follow from it) or tags alone with the same cfg reloaded.
    A tagged symbol reloads the integrator only when its freq_init differs from the active one.
    fd_mode: car_fd_mode per symbol slot (scalar or (nsym,)). restarts: symbols whose slot
    carries acq_restart.
    Returns a dict of arrays (NPOL, nsym): 'z_re', 'z_im', 'sat_rot', 'd_re', 'd_im', 'e_re', 'e_im'
    (slicer error sat16(z - d)), 'pd', 'err_re', 'err_im', 'sat_err' (derotated error and its
    clamp), 'freq' (o_freq after the symbol), 'phase' (o_phase of the symbol), 'phi', 'sat_loop',
    'fd', 'sat_fd'; per symbol 'order' and 'llr_scale' (nsym, 6) as used by the slicer, and the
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
    fd_mode = np.broadcast_to(np.asarray(fd_mode, bool), (nsym,))
    restart_set = set(int(v) for v in restarts)

    out = {name: np.zeros((npol, nsym), np.int64) for name in LOOP_FIELDS}
    for name in ("sat_rot", "sat_loop", "sat_err", "sat_fd"):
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
                         bool(fd_mode[n]), n in restart_set)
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
