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


def run(y_re, y_im, cfg, tags=None, commits=None, build="large"):
    """Carrier loops of every polarization with the slicer decision, indexed by symbol.

    y_re, y_im: arrays (NPOL, nsym) of equalizer output symbols in arrival order after reset.
    cfg: dict with 'carrier' (cfg_carrier_t fields, kp and ki as (mant, shift), a dict or a packed
    step_t) and 'slicer' (cfg_slicer_t fields 'order', 'llr_scale'), the committed set at reset.
    tags, commits: symbols with meta.tag set, and for each the committed set it loads, either as
    commits = {symbol: cfg} (tags follow from it) or tags alone with the same cfg reloaded.
    A tagged symbol reloads the integrator only when its freq_init differs from the active one.
    Returns a dict of arrays (NPOL, nsym): 'z_re', 'z_im', 'sat_rot', 'd_re', 'd_im', 'e_re', 'e_im'
    (slicer error sat16(z - d)), 'pd', 'err_re', 'err_im', 'sat_err' (derotated error and its
    clamp), 'freq' (o_freq after
    the symbol), 'phase' (o_phase of the symbol), 'phi', 'sat_loop'; per symbol 'order' and
    'llr_scale' (nsym, 6) as used by the slicer, and the slicer results under 'llr' (NPOL, nsym, 12)
    and 'sat_llr' (NPOL, nsym).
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

    names = ("z_re", "z_im", "d_re", "d_im", "e_re", "e_im", "pd", "err_re", "err_im", "freq", "phase", "phi")
    out = {name: np.zeros((npol, nsym), np.int64) for name in names}
    out["sat_rot"] = np.zeros((npol, nsym), bool)
    out["sat_loop"] = np.zeros((npol, nsym), bool)
    out["sat_err"] = np.zeros((npol, nsym), bool)
    orders = np.zeros(nsym, np.int64)
    scales = np.zeros((nsym, 6), np.int64)

    active_cfg = cfg
    car = _carrier_fields(active_cfg.get("carrier", {}))
    order, scale = _slicer_fields(active_cfg.get("slicer", {}), build)
    rows_re = [list(map(int, row)) for row in y_re]
    rows_im = [list(map(int, row)) for row in y_im]

    integ = [car["freq_init"] << 8] * npol
    phi = [0] * npol
    queue = [[0] * D_CAR for _ in range(npol)]

    for n in range(nsym):
        # Reload the active copy on a tagged symbol
        tagged = n in tag_set
        reload = False
        if tagged:
            active_cfg = commits.get(n, active_cfg)
            previous_freq = car["freq_init"]
            car = _carrier_fields(active_cfg.get("carrier", {}))
            order, scale = _slicer_fields(active_cfg.get("slicer", {}), build)
            reload = car["freq_init"] != previous_freq
        orders[n] = order
        scales[n] = scale
        mant_p, shift_p = car["kp"]
        mant_i, shift_i = car["ki"]
        closed = car["loop_en"] and not car["freeze"]

        for pol in range(npol):
            # Advance the loop filter and NCO
            u = queue[pol].pop(0)
            g = u if closed else 0
            prop = (g * mant_p) >> shift_p
            inc = (g * mant_i * 256) >> shift_i
            base = (car["freq_init"] << 8) if (n == 0 or reload) else integ[pol]
            total = base + inc
            integ[pol] = min(max(total, -(1 << 31)), (1 << 31) - 1)
            out["sat_loop"][pol, n] = integ[pol] != total
            step = ((integ[pol] >> 8) + prop) & 0xFFFFFF
            phi[pol] = (phi[pol] + step) & 0xFFFFFF

            # Rotate
            c, s = cos_sin(phi[pol])
            z_re, z_im, flag = rotate(rows_re[pol][n], rows_im[pol][n], c, s)

            # Decide
            d_re, e_re = slicer.decide_scalar(z_re, order)
            d_im, e_im = slicer.decide_scalar(z_im, order)
            e_re, _ = _sat16(e_re)
            e_im, _ = _sat16(e_im)

            # Queue the phase detector output
            pd = (e_re * d_im - e_im * d_re + (1 << 5)) >> 6
            queue[pol].append(pd)

            # Derotate the error
            err_re, clamp_re = _sat16((e_re * c + e_im * s + (1 << 15)) >> 16)
            err_im, clamp_im = _sat16((e_im * c - e_re * s + (1 << 15)) >> 16)
            out["sat_err"][pol, n] = clamp_re or clamp_im

            out["z_re"][pol, n], out["z_im"][pol, n], out["sat_rot"][pol, n] = z_re, z_im, flag
            out["d_re"][pol, n], out["d_im"][pol, n] = d_re, d_im
            out["e_re"][pol, n], out["e_im"][pol, n] = e_re, e_im
            out["pd"][pol, n] = pd
            out["err_re"][pol, n], out["err_im"][pol, n] = err_re, err_im
            out["freq"][pol, n] = integ[pol] >> 8
            out["phase"][pol, n] = phi[pol] >> 8
            out["phi"][pol, n] = phi[pol]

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
