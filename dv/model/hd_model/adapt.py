"""Tap store and restart initialization"""

from dataclasses import dataclass

import numpy as np

from .fixed import TAP_W_MAX, join_complex, split_complex
from .params import D_ADAPT, FOLD, PATH_HH, PATH_HV, PATH_VH, PATH_VV, TAP_FRAC, get_build, path_output, path_source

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


def port_balance(energy):
    """Bank energies from input H minus those from input V, over both outputs (HH + VH - HV - VV)."""
    energy = np.asarray(energy)
    source = np.array([path_source(q) for q in range(energy.shape[0])])
    return energy[source == 0].sum() - energy[source == 1].sum()


def auto_keeps_v(energy):
    """INIT_AUTO keeps the V row when input V carries more bank energy than input H; ties keep H."""
    return bool(port_balance(energy) < 0)


def centre_value(gain, pol):
    """Centre tap of polarization pol for a restart gain, in Q2.15."""
    return max(int(gain[pol]), 1) << TAP_FRAC


def choose_mode(taps, mode, build="large"):
    """Resolve INIT_AUTO and the small build to the mode actually applied."""
    code = _mode_code(mode)
    if get_build(build).small:
        return INIT_CENTER
    if code == INIT_AUTO:
        return INIT_KEEP_V if auto_keeps_v(bank_energy(split_complex(taps), build)) else INIT_KEEP_H
    return code


def walk_bank(slot, build="large"):
    """(path, bank) whose energy the walk measures in a slot."""
    spec = get_build(build)
    return divmod(int(slot) % (spec.npath * spec.nbank), spec.nbank)


def walk_choice(taps_at, slot, build="large"):
    """INIT_AUTO choice of a restart in a slot, from the last walk pass that ended before it.

    taps_at(m) gives the taps (complex, or a (re, im) pair) that the filter reads in slot m. The
    pass of slots 64 P to 64 P + 63 is used when 64 P + 63 < slot; before the first pass ends the
    choice keeps H.
    """
    spec = get_build(build)
    walk = spec.npath * spec.nbank
    if spec.small or slot < walk:
        return INIT_KEEP_H
    first = (int(slot) // walk - 1) * walk
    energy = np.zeros((spec.npath, spec.nbank), np.int64)
    for m in range(first, first + walk):
        path, bank = walk_bank(m, spec)
        energy[path, bank] = bank_energy(split_complex(taps_at(m)), spec)[path, bank]
    return INIT_KEEP_V if auto_keeps_v(energy) else INIT_KEEP_H


def init_taps(taps, mode, center, build="large", gain=(1, 1)):
    """Restart initialization of the butterfly taps.

    taps: complex integer array (NPATH, NTAPS), or a (re, im) pair, in Q2.15.
    mode: init_mode code 0..3 or 'center', 'keep_h', 'keep_v', 'auto'.
    center: cfg.adapt.center.
    gain: centre tap value per polarization of an INIT_CENTER restart, 1 to 3 (0 counts as 1).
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

    # Place the centre spike with the gain of each polarization
    if applied == INIT_CENTER:
        new_re[:] = 0
        new_im[:] = 0
        new_re[PATH_HH, center] = centre_value(gain, 0)
        if spec.npath > 1:
            new_re[PATH_VV, center] = centre_value(gain, 1)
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



# Adaptation modes and constants

EQ_HOLD = 0
EQ_WHITEN = 1
EQ_CMA = 2
EQ_SAG = 3
EQ_DD = 4

CMA_R2 = (4193408, 5542733, 5791648, 5846743, 5804136, 5812045)
EXTRA_BITS = 12
ACC_MIN = -(1 << 29)
ACC_MAX = (1 << 29) - 1
EPS_MIN = -(1 << 17)
EPS_MAX = (1 << 17) - 1
ENERGY_SHIFT = 14
PROD_SHIFT = 8


@dataclass(frozen=True)
class LaneWidths:
    """Widths of the update lane: scaled error, regressor sample, gradient term D and the extra fraction
    bits of the accumulator. The defaults are the widths of the RTL lane.

    Each width is counted against a full lane of an 18-bit error, a 16-bit regressor, D rounded at the
    accumulator LSB and 12 extra fraction bits. A narrower width drops low bits and keeps the range. The
    error is rounded at the coarser step, the regressor is truncated, and D is rounded to the
    accumulator LSB times 2^(27 - product)."""

    eps: int = 17
    data: int = 12
    product: int = 27
    fraction: int = 8

    def cuts(self):
        """Bits dropped from the error, the regressor, D above the accumulator LSB and the fraction."""
        return 18 - self.eps, 16 - self.data, 27 - self.product, EXTRA_BITS - self.fraction



def _pair(value):
    re, im = value
    return np.asarray(re, np.int64), np.asarray(im, np.int64)


def cma_error(y, order):
    """CMA error c = y * (|y|^2 - R2) in the three rounded steps of the document."""
    y_re, y_im = _pair(y)
    r2 = np.asarray(CMA_R2, np.int64)[np.asarray(order, np.int64)]
    p = y_re * y_re + y_im * y_im - r2
    q = (p + (1 << 9)) >> 10
    return (y_re * q + (1 << 11)) >> 12, (y_im * q + (1 << 11)) >> 12


def mode_error(mode, y, err, order):
    """Error before the step for one mode; zeros for EQ_HOLD."""
    y_re, y_im = _pair(y)
    d_re, d_im = _pair(err)
    mode = int(mode)
    if mode == EQ_WHITEN:
        return y_re.copy(), y_im.copy()
    if mode == EQ_CMA:
        return cma_error((y_re, y_im), order)
    if mode == EQ_SAG:
        c_re, c_im = cma_error((y_re, y_im), order)
        return (np.where((d_re < 0) == (c_re < 0), d_re, 0),
                np.where((d_im < 0) == (c_im < 0), d_im, 0))
    if mode == EQ_DD:
        return d_re.copy(), d_im.copy()
    return np.zeros_like(y_re), np.zeros_like(y_im)


def scale_error(e, step, drop=0):
    """Scaled error sat18(floor((e * mant * 2^16 + h) / 2^shift)); step is (shift, mant).

    drop rounds the error at 2^drop instead and clamps it to the same range in 18 - drop bits."""
    shift, mant = int(step[0]) + int(drop), int(step[1])
    half = (1 << (shift - 1)) if shift > 0 else 0
    out = []
    flags = []
    for part in _pair(e):
        value = (part * mant * (1 << 16) + half) >> shift
        clamped = np.clip(value, EPS_MIN >> drop, EPS_MAX >> drop)
        out.append(clamped)
        flags.append(clamped != value)
    return out[0], out[1], flags[0] | flags[1]


def _path_masks(spec, freeze, trim, whiten, center):
    """Per tap of every path: (keep old value, write zero). The rest takes the update."""
    k = np.arange(spec.ntaps)
    keep = np.zeros((spec.npath, spec.ntaps), bool)
    zero = np.zeros((spec.npath, spec.ntaps), bool)
    if whiten:
        zero[:, (k - center) % 2 == 1] = True
        keep[PATH_HH, center] = True
        if spec.npath > 1:
            keep[PATH_VV, center] = True
    if trim is not None:
        # The whitening reference stays fixed even in a trimmed bank
        banks = np.repeat(np.asarray(trim, bool).reshape(spec.npath, spec.nbank), FOLD, axis=1)
        zero |= banks & ~keep
    frozen = np.array([(int(freeze) >> q) & 1 == 1 for q in range(spec.npath)])
    keep[frozen] = True
    zero[frozen] = False
    return keep, zero


def update_taps(acc, eps, reg, *, leak_shift, freeze, trim=None, whiten=False, center=None, build="large",
                widths=None):
    """One update slot of every path; returns (new_acc, sat per path).

    widths: LaneWidths of a narrower lane, with eps already scaled by scale_error at its drop. The
    accumulator keeps its units, and its low bits below the cut fraction stay zero."""
    spec = get_build(build)
    eps_cut, data_cut, product_cut, fraction_cut = (widths or LaneWidths()).cuts()
    a_re, a_im = _pair(acc)
    e_re, e_im = _pair(eps)
    x_re, x_im = _pair(reg)
    center = spec.ntaps // 2 if center is None else int(center)
    out = np.array([path_output(q) for q in range(spec.npath)])
    src = np.array([path_source(q) for q in range(spec.npath)])

    # Form the gradient term of every tap
    er = e_re[out][:, None]
    ei = e_im[out][:, None]
    xr = x_re[src] >> data_cut
    xi = x_im[src] >> data_cut
    sum_re = er * xr + ei * xi
    sum_im = ei * xr - er * xi
    shift = PROD_SHIFT - eps_cut - data_cut + product_cut + fraction_cut
    if shift > 0:
        sum_re = (sum_re + (1 << (shift - 1))) >> shift
        sum_im = (sum_im + (1 << (shift - 1))) >> shift
    else:
        sum_re = sum_re << -shift
        sum_im = sum_im << -shift
    d_re = sum_re << (product_cut + fraction_cut)
    d_im = sum_im << (product_cut + fraction_cut)

    # Leak and saturate
    leak = int(leak_shift)
    l_re = ((a_re >> fraction_cut >> leak) << fraction_cut) if leak > 0 else 0
    l_im = ((a_im >> fraction_cut >> leak) << fraction_cut) if leak > 0 else 0
    raw_re = a_re - l_re - d_re
    raw_im = a_im - l_im - d_im
    top = (ACC_MAX >> fraction_cut) << fraction_cut
    new_re = np.clip(raw_re, ACC_MIN, top)
    new_im = np.clip(raw_im, ACC_MIN, top)
    clamped = (new_re != raw_re) | (new_im != raw_im)

    # Apply whitening, trim and freeze
    keep, zero = _path_masks(spec, freeze, trim, whiten, center)
    new_re = np.where(keep, a_re, np.where(zero, 0, new_re))
    new_im = np.where(keep, a_im, np.where(zero, 0, new_im))
    sat = np.any(clamped & ~keep & ~zero, axis=1)
    return (new_re, new_im), sat


def bank_energy(taps, build="large"):
    """Energy of every bank of four 18-bit taps, floor(sum re^2 + im^2 / 2^14).

    The walk publishes one bank per slot (walk_bank), so this is what o_bank_energy shows once a
    whole pass has seen the same taps.
    """
    spec = get_build(build)
    re, im = _pair(taps)
    power = (re * re + im * im).reshape(spec.npath, spec.nbank, FOLD)
    return power.sum(axis=2) >> ENERGY_SHIFT


def step_of(cfg, mode, track):
    """(shift, mant) of the step that scales the error of a symbol."""
    name = "step_track" if track else {EQ_WHITEN: "step_whiten", EQ_CMA: "step_cma", EQ_SAG: "step_sag",
                                       EQ_DD: "step_dd"}[int(mode)]
    value = cfg[name]
    if isinstance(value, dict):
        return int(value["shift"]), int(value["mant"])
    return int(value[0]), int(value[1])


class AdaptEngine:
    """Tap store and update engine, one slot per step() call from the reset on."""

    _energy_type = np.int64

    def __init__(self, build="large", acc=None, widths=None):
        self.spec = get_build(build)
        self.widths = widths or LaneWidths()
        shape = (self.spec.npath, self.spec.ntaps)
        if acc is None:
            acc = (np.zeros(shape, np.int64), np.zeros(shape, np.int64))
        self.acc = tuple(np.array(part, np.int64) for part in acc)
        self.decim = 0
        self.blank = D_ADAPT
        self.center = self.spec.ntaps // 2
        self.slot = 0
        self.energy = np.zeros((self.spec.npath, self.spec.nbank), self._energy_type)
        self.balance = 0
        self.keep_v = False
        self.queue = []
        self.restarts = []

    def taps(self):
        return self.acc[0] >> EXTRA_BITS, self.acc[1] >> EXTRA_BITS

    def host_write(self, path, idx, re, im):
        self.acc[0][path, idx] = int(re) << EXTRA_BITS
        self.acc[1][path, idx] = int(im) << EXTRA_BITS

    # Arithmetic, replaced by the floating-point engine
    def _error(self, mode, y, err, order, step):
        e = mode_error(mode, y, err, order)
        eps_re, eps_im, sat = scale_error(e, step, self.widths.cuts()[0])
        return (eps_re, eps_im), sat

    def _update(self, eps, reg, cfg, trim, whiten):
        return update_taps(self.acc, eps, reg, leak_shift=cfg["leak_shift"], freeze=cfg["freeze"], trim=trim,
                           whiten=whiten, center=self.center, build=self.spec, widths=self.widths)

    def _restart_rows(self, init, center, gain=(1, 1)):
        """Restart write from the taps read in this slot; rows not written keep their extra bits."""
        taps = self.taps()
        if int(init) == INIT_AUTO and not self.spec.small:
            init = INIT_KEEP_V if self.keep_v else INIT_KEEP_H
        result = init_taps(taps, init, center, self.spec, gain)
        written = np.ones(self.spec.npath, bool)
        if result["mode"] == INIT_KEEP_H:
            written[[PATH_HH, PATH_HV]] = False
        elif result["mode"] == INIT_KEEP_V:
            written[[PATH_VH, PATH_VV]] = False
        re, im = split_complex(result["taps"])
        new_re = np.where(written[:, None], re << EXTRA_BITS, self.acc[0])
        new_im = np.where(written[:, None], im << EXTRA_BITS, self.acc[1])
        return result, (new_re, new_im)

    def _measure(self, path, bank):
        """Energy of one bank of the taps that the filter reads in this slot."""
        re, im = self.taps()
        taps = slice(FOLD * bank, FOLD * (bank + 1))
        power = re[path, taps] * re[path, taps] + im[path, taps] * im[path, taps]
        return int(power.sum()) >> ENERGY_SHIFT

    def _walk(self, path, bank, value):
        """Publish the walked bank, and at the end of a pass take the INIT_AUTO choice from it."""
        self.energy[path, bank] = value
        if self.spec.small:
            return
        walk = self.spec.npath * self.spec.nbank
        index = self.slot % walk
        sign = 1 if path_source(path) == 0 else -1
        self.balance = (0 if index == 0 else self.balance) + sign * value
        if index == walk - 1:
            self.keep_v = bool(self.balance < 0)

    def step(self, *, cfg, mode, track, order, y, err, reg, restart=False, restart_center=None, restart_init=None,
             restart_gain=(1, 1), trim=None, snap_hold=False):
        spec = self.spec
        walked = walk_bank(self.slot, spec)
        measured = self._measure(*walked)

        # Form, scale and queue the error of this symbol
        mode = int(mode)
        eps, sat_err = None, np.zeros(spec.npol, bool)
        if mode != EQ_HOLD:
            eps, sat_err = self._error(mode, y, err, order, step_of(cfg, mode, track))
        self.queue.append((mode, eps))
        due_mode, due_eps = self.queue.pop(0) if len(self.queue) > D_ADAPT else (EQ_HOLD, None)

        # Blank the restart slot and the D_ADAPT slots after it
        if restart:
            self.blank = D_ADAPT + 1
        blanked = self.blank > 0
        if blanked:
            self.blank -= 1

        # Apply the update of this slot and advance the decimation counter
        updated = (not blanked) and self.decim == 0 and due_mode != EQ_HOLD and not snap_hold
        sat_tap = np.zeros(spec.npath, bool)
        if updated:
            self.acc, sat_tap = self._update(due_eps, reg, cfg, trim, due_mode == EQ_WHITEN)
        if blanked:
            self.decim = 0
        else:
            self.decim = 0 if self.decim >= int(cfg["decim_m1"]) else self.decim + 1

        # Rewrite the rows of a restart with the comparison stored before this slot
        sat_init = np.zeros(spec.npath, bool)
        if restart:
            init = cfg["init_mode"] if restart_init is None else restart_init
            center = cfg["center"] if restart_center is None else restart_center
            result, self.acc = self._restart_rows(init, center, restart_gain)
            self.center = int(center)
            sat_init = np.asarray(result["sat"], bool)
            self.restarts.append(result["mode"])

        # Publish the walked bank after the restart write, which used the choice of earlier passes
        self._walk(*walked, measured)
        self.slot += 1
        return {"energy": self.energy.copy(), "updated": updated, "sat_tap": sat_tap, "sat_init": sat_init, "eps": eps,
                "sat_err": sat_err}


def cma_r2_exact(order):
    """E|s|^4 / E|s|^2 of the constellation, without rounding."""
    from .params import LEVEL_A  # noqa: PLC0415

    levels = 2 << int(order)
    values = (2 * np.arange(levels) + 1 - levels) * LEVEL_A[int(order)]
    points = np.abs(values[:, None] + 1j * values[None, :]) ** 2
    return float(np.mean(points ** 2) / np.mean(points))


class FloatEngine(AdaptEngine):
    """The engine of the floating-point chain: same slots and rules, real arithmetic, no clamps.

    Taps and accumulators keep the units of the bit-true engine (a unit tap is 2^27).
    """

    def __init__(self, build="large", acc=None, widths=None):
        super().__init__(build, acc)
        self.acc = tuple(np.asarray(part, float) for part in self.acc)

    def taps(self):
        return self.acc[0] / 2 ** EXTRA_BITS, self.acc[1] / 2 ** EXTRA_BITS

    def host_write(self, path, idx, re, im):
        self.acc[0][path, idx] = float(re) * 2 ** EXTRA_BITS
        self.acc[1][path, idx] = float(im) * 2 ** EXTRA_BITS

    def _error(self, mode, y, err, order, step):
        y = np.asarray(y[0], float) + 1j * np.asarray(y[1], float)
        d = np.asarray(err[0], float) + 1j * np.asarray(err[1], float)
        c = y * (np.abs(y) ** 2 - cma_r2_exact(order)) / 2 ** 22
        if mode == EQ_WHITEN:
            e = y
        elif mode == EQ_CMA:
            e = c
        elif mode == EQ_SAG:
            e = np.where((d.real < 0) == (c.real < 0), d.real, 0) + 1j * np.where((d.imag < 0) == (c.imag < 0),
                                                                                 d.imag, 0)
        else:
            e = d
        shift, mant = step
        eps = e * mant * 2.0 ** (16 - shift)
        return (eps.real, eps.imag), np.zeros(self.spec.npol, bool)

    def _update(self, eps, reg, cfg, trim, whiten):
        spec = self.spec
        out = np.array([path_output(q) for q in range(spec.npath)])
        src = np.array([path_source(q) for q in range(spec.npath)])
        e = (eps[0] + 1j * eps[1])[out][:, None]
        x = (np.asarray(reg[0], float) + 1j * np.asarray(reg[1], float))[src]
        a = self.acc[0] + 1j * self.acc[1]
        leak = int(cfg["leak_shift"])
        new = a - (a / 2 ** leak if leak > 0 else 0) - e * np.conj(x) / 2 ** 8
        keep, zero = _path_masks(spec, cfg["freeze"], trim, whiten, self.center)
        new = np.where(keep, a, np.where(zero, 0, new))
        return (new.real, new.imag), np.zeros(spec.npath, bool)

    def _restart_rows(self, init, center, gain=(1, 1)):
        spec = self.spec
        a = self.acc[0] + 1j * self.acc[1]
        if int(init) == INIT_AUTO and not spec.small:
            init = INIT_KEEP_V if self.keep_v else INIT_KEEP_H
        mode = choose_mode(np.zeros((spec.npath, spec.ntaps), np.int64), init, spec)
        new = a.copy()
        if mode == INIT_CENTER:
            new[:] = 0
            new[PATH_HH, center] = float(centre_value(gain, 0) << EXTRA_BITS)
            if spec.npath > 1:
                new[PATH_VV, center] = float(centre_value(gain, 1) << EXTRA_BITS)
        else:
            source = 2 * int(center) - np.arange(spec.ntaps)
            inside = (source >= 0) & (source < spec.ntaps)
            index = np.where(inside, source, 0)
            pairs = ((PATH_HH, PATH_HV, PATH_VV, PATH_VH) if mode == INIT_KEEP_H
                     else (PATH_VV, PATH_VH, PATH_HH, PATH_HV))
            direct_src, cross_src, direct_dst, cross_dst = pairs
            new[direct_dst] = np.where(inside, np.conj(a[direct_src][index]), 0)
            new[cross_dst] = np.where(inside, -np.conj(a[cross_src][index]), 0)
        result = {"mode": mode, "sat": np.zeros(spec.npath, bool)}
        return result, (new.real, new.imag)

    _energy_type = float

    def _measure(self, path, bank):
        re, im = self.taps()
        taps = slice(FOLD * bank, FOLD * (bank + 1))
        return float(np.sum(re[path, taps] ** 2 + im[path, taps] ** 2)) / 2 ** ENERGY_SHIFT
