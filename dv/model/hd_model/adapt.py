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


# Adaptation modes

EQ_HOLD = 0
EQ_WHITEN = 1
EQ_CMA = 2
EQ_SAG = 3
EQ_DD = 4

EXTRA_BITS = 12


class Engine:
    """Tap store with the update engine, stepped one slot at a time by chain.closed_loop.

    The tap state is the 30-bit word of every component. The filter view is its top 18 bits.
    """

    def __init__(self, taps, cfg, build="large"):
        self.spec = get_build(build)
        re, im = split_complex(taps)
        self.acc_re = re << EXTRA_BITS
        self.acc_im = im << EXTRA_BITS
        self.cfg = dict(cfg)
        self.restarts = []
        self.previous = None
        self.current = self._view()

    def _view(self):
        return (self.acc_re >> EXTRA_BITS).astype(float) + 1j * (self.acc_im >> EXTRA_BITS).astype(float)

    def commit(self, n, cfg):
        self.cfg = dict(cfg)

    def host_write(self, n, taps):
        re, im = split_complex(taps)
        self.acc_re = re << EXTRA_BITS
        self.acc_im = im << EXTRA_BITS
        self.current = self._view()

    def filter_taps(self, n):
        self.previous = self.current
        return self.current

    def error(self, n, y_re, y_im, err_re, err_im, order):
        pass

    def slot(self, n, regressor, hold=False):
        pass

    def restart(self, n, cfg):
        mode = int(cfg.get("init_mode", INIT_CENTER))
        center = int(cfg.get("center", 0))
        taps = join_complex(self.acc_re >> EXTRA_BITS, self.acc_im >> EXTRA_BITS)
        result = init_taps(taps, mode, center, self.spec)
        self.restarts.append((n + 1, result["mode"], result["sat"]))
        re, im = split_complex(result["taps"])
        self.acc_re = re << EXTRA_BITS
        self.acc_im = im << EXTRA_BITS
        self.current = self._view()


class FloatEngine:
    """Update engine of the floating-point chain: the structure of Engine in real arithmetic."""

    def __init__(self, taps, cfg, build="large"):
        self.spec = get_build(build)
        re, im = split_complex(taps)
        self.w = re.astype(float) + 1j * im.astype(float)
        self.cfg = dict(cfg)
        self.restarts = []

    def commit(self, n, cfg):
        self.cfg = dict(cfg)

    def host_write(self, n, taps):
        re, im = split_complex(taps)
        self.w = re.astype(float) + 1j * im.astype(float)

    def filter_taps(self, n):
        return self.w

    def error(self, n, y, err, order):
        pass

    def slot(self, n, regressor, hold=False):
        pass

    def restart(self, n, cfg):
        taps = np.rint(self.w.real) + 1j * np.rint(self.w.imag)
        result = init_taps(taps, int(cfg.get("init_mode", INIT_CENTER)), int(cfg.get("center", 0)), self.spec)
        self.restarts.append((n + 1, result["mode"], result["sat"]))
        self.w = result["taps"].astype(complex)
