"""Tap store and restart initialization"""

import numpy as np

from .fixed import TAP_W_MAX, join_complex, split_complex
from .params import PATH_HH, PATH_HV, PATH_VH, PATH_VV, TAP_FRAC, get_build

INIT_CENTER = 0
INIT_KEEP_H = 1
INIT_KEEP_V = 2
INIT_AUTO = 3

INIT_NAMES = {"center": INIT_CENTER, "keep_h": INIT_KEEP_H, "keep_v": INIT_KEEP_V, "auto": INIT_AUTO}


def _mode_code(mode):
    if isinstance(mode, str):
        return INIT_NAMES[mode.lower().removeprefix("init_")]
    return int(mode)


def _negate(value):
    """Negate with saturation at the tap range."""
    out = -value
    flag = out > TAP_W_MAX
    return np.minimum(out, TAP_W_MAX), flag


def _reflect(re, im, center, ntaps):
    """Return (re, im, inside) of w[2c-k] for k = 0..ntaps-1, zero outside the line."""
    source = 2 * center - np.arange(ntaps)
    inside = (source >= 0) & (source < ntaps)
    index = np.where(inside, source, 0)
    return np.where(inside, re[index], 0), np.where(inside, im[index], 0), inside


def row_energy(taps, path):
    re, im = split_complex(taps)
    return int(np.sum(re[path] ** 2 + im[path] ** 2))


def choose_mode(taps, mode, build="large"):
    """Resolve INIT_AUTO and the small build to the mode actually applied."""
    code = _mode_code(mode)
    if get_build(build).small:
        return INIT_CENTER
    if code == INIT_AUTO:
        return INIT_KEEP_V if row_energy(taps, PATH_HV) > row_energy(taps, PATH_HH) else INIT_KEEP_H
    return code


def init_taps(taps, mode, center, build="large"):
    """Restart initialization of the butterfly taps.

    taps: complex integer array (NPATH, NTAPS), or a (re, im) pair, in Q2.15.
    mode: init_mode code 0..3 or 'center', 'keep_h', 'keep_v', 'auto'.
    center: cfg.adapt.center.
    Returns a dict with 'taps' (complex integer array), 'mode' (the mode applied) and 'sat'
    (bool per path, a negation or conjugate saturated while writing that path).
    """
    spec = get_build(build)
    re, im = split_complex(taps)
    if re.shape != (spec.npath, spec.ntaps):
        raise ValueError(f"taps must be ({spec.npath}, {spec.ntaps})")
    center = int(center)
    if not 0 <= center < spec.ntaps:
        raise ValueError("center out of range")
    applied = choose_mode((re, im), mode, spec)
    new_re, new_im = re.copy(), im.copy()
    sat = np.zeros(spec.npath, bool)

    # Place the centre spike
    if applied == INIT_CENTER:
        new_re[:] = 0
        new_im[:] = 0
        new_re[PATH_HH, center] = 1 << TAP_FRAC
        if spec.npath > 1:
            new_re[PATH_VV, center] = 1 << TAP_FRAC
        return {"taps": join_complex(new_re, new_im), "mode": applied, "sat": sat}

    # Rewrite one row from the kept row, read before any write
    if applied == INIT_KEEP_H:
        direct_src, cross_src, direct_dst, cross_dst = PATH_HH, PATH_HV, PATH_VV, PATH_VH
    elif applied == INIT_KEEP_V:
        direct_src, cross_src, direct_dst, cross_dst = PATH_VV, PATH_VH, PATH_HH, PATH_HV
    else:
        raise ValueError(f"unknown init mode {mode}")

    d_re, d_im, _ = _reflect(re[direct_src], im[direct_src], center, spec.ntaps)
    c_re, c_im, _ = _reflect(re[cross_src], im[cross_src], center, spec.ntaps)

    # Write the conjugate to the direct path
    conj_im, flag_direct = _negate(d_im)
    new_re[direct_dst] = d_re
    new_im[direct_dst] = conj_im

    # Write the negated conjugate to the cross path
    neg_re, flag_cross = _negate(c_re)
    new_re[cross_dst] = neg_re
    new_im[cross_dst] = c_im

    sat[direct_dst] = bool(np.any(flag_direct))
    sat[cross_dst] = bool(np.any(flag_cross))
    return {"taps": join_complex(new_re, new_im), "mode": applied, "sat": sat}
