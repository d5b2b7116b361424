"""Carrier recovery with the slicer decision in the loop"""

import math
from fractions import Fraction
from typing import NamedTuple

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


# Fourth-power frequency estimator widths and CORDIC angles
FE_SQ_CLAMP = 1 << 17
FE_BLK_CLAMP = 1 << 17
FE_NORM_W = 17
FE_XY_W = 19
FE_ITER = 16
FE_B_W = 4
FE_GAP = 16
FE_ATAN = tuple(int(round(2 ** 24 * math.atan(2.0 ** -i) / (2 * math.pi))) for i in range(FE_ITER))


class FeCtl(NamedTuple):
    """Estimator control of one symbol, the fields of car_fe_ctl_t (quiet is the top bit)."""

    quiet: int = 0
    acc: int = 0
    block_end: int = 0
    first_block: int = 0
    stage_end: int = 0
    b: int = 0
    load: int = 0

    def pack(self):
        """The packed car_fe_ctl_t value."""
        flags = (self.quiet << 4) | (self.acc << 3) | (self.block_end << 2) | (self.first_block << 1) | self.stage_end
        return (int(flags) << (FE_B_W + 1)) | ((int(self.b) & ((1 << FE_B_W) - 1)) << 1) | int(self.load)

    @classmethod
    def unpack(cls, value):
        value = int(value)
        flags = value >> (FE_B_W + 1)
        return cls((flags >> 4) & 1, (flags >> 3) & 1, (flags >> 2) & 1, (flags >> 1) & 1, flags & 1,
                   (value >> 1) & ((1 << FE_B_W) - 1), value & 1)


FE_IDLE = FeCtl()


def _as_ctl(value):
    if value is None:
        return FE_IDLE
    if isinstance(value, FeCtl):
        return value
    if isinstance(value, (tuple, list)):
        return FeCtl(*(int(v) for v in value))
    return FeCtl.unpack(value)


def _clamp(value, limit):
    clamped = min(max(value, -limit), limit - 1)
    return clamped, clamped != value


def _wrap(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def fe_fourth_power(z_re, z_im):
    """(u.re, u.im, clamped) of a rotator output, s clamped to 18 bits."""
    z_re, z_im = int(z_re), int(z_im)
    s_re, flag_re = _clamp((z_re * z_re - z_im * z_im + (1 << 11)) >> 12, FE_SQ_CLAMP)
    s_im, flag_im = _clamp((z_re * z_im + (1 << 10)) >> 11, FE_SQ_CLAMP)
    u_re = (s_re * s_re - s_im * s_im + (1 << 11)) >> 12
    u_im = (s_re * s_im + (1 << 10)) >> 11
    return u_re, u_im, flag_re or flag_im


def fe_block_mean(sum_re, sum_im, b):
    """(a.re, a.im, clamped): the block sum over 2^b symbols reduced to its mean."""
    half = (1 << (b - 1)) if b > 0 else 0
    a_re, flag_re = _clamp((int(sum_re) + half) >> b, FE_BLK_CLAMP)
    a_im, flag_im = _clamp((int(sum_im) + half) >> b, FE_BLK_CLAMP)
    return a_re, a_im, flag_re or flag_im


def fe_angle(p_re, p_im):
    """Angle of the product sum in phase units (24-bit signed), by the 16-step vectoring CORDIC."""
    p_re, p_im = int(p_re), int(p_im)
    if p_re == 0 and p_im == 0:
        return 0

    # Normalize to 17 bits
    shift = max(max(abs(p_re), abs(p_im)).bit_length() - (FE_NORM_W - 1), 0)
    x0, y0 = p_re >> shift, p_im >> shift

    # Turn the left half plane by half a turn
    if x0 < 0:
        x, y, t = -x0, -y0, 1 << 23
    else:
        x, y, t = x0, y0, 0

    # Rotate towards the real axis
    for i in range(FE_ITER):
        if y >= 0:
            x, y, t = x + (y >> i), y - (x >> i), t + FE_ATAN[i]
        else:
            x, y, t = x - (y >> i), y + (x >> i), t - FE_ATAN[i]
        x, y = _wrap(x, FE_XY_W), _wrap(y, FE_XY_W)
    return _wrap(t, PHASE_W)


def fe_delta(t, b):
    """Frequency estimate in phase LSBs per symbol from the angle of a stage with blocks of 2^b."""
    return (int(t) + (1 << (b + 1))) >> (b + 2)


def fe_ladder(stages, start, nsym, gap=FE_GAP):
    """Control words of a run of stages [(B, N), ...] from symbol start, as the sequencer sends them.

    Every slot from start to the load of the last stage is quiet. b is given on every symbol of a
    stage, because each block_end reduces its block with it. Returns nsym FeCtl and the load symbols.
    """
    ctls = [FE_IDLE] * nsym
    loads = []
    first = start
    for b, n_exp in stages:
        length = 1 << (b + n_exp)
        for c in range(length):
            if first + c < nsym:
                load = 1 if (c == 0 and loads and loads[-1] == first) else 0
                ctls[first + c] = FeCtl(1, 1, int((c & ((1 << b) - 1)) == (1 << b) - 1), int((c >> b) == 0),
                                        int(c == length - 1), b, load)
        for symbol in range(first + length, first + length + gap - 1):
            if symbol < nsym:
                ctls[symbol] = FeCtl(quiet=1)
        first += length + gap - 1
        loads.append(first)
    if loads[-1] < nsym:
        ctls[loads[-1]] = FeCtl(quiet=1, load=1)
    for symbol in range(start, min(loads[-1], nsym)):
        ctls[symbol] = ctls[symbol]._replace(quiet=1)
    return ctls, loads


class Estimator:
    """Fourth-power frequency estimator of one polarization."""

    def __init__(self):
        self.block = (0, 0)
        self.open = False
        self.product = (0, 0)
        self.previous = (0, 0)
        self.delta = 0

    def step(self, z_re, z_im, ctl):
        """Take the rotator output of a symbol under its control word, return the clamp flag."""
        if not ctl.acc:
            self.open = False
            return False

        # Add the fourth power to the block. A block starts at a symbol with acc that follows a
        # block_end or a symbol without acc, so a stage cut short leaves nothing behind.
        u_re, u_im, clamped = fe_fourth_power(z_re, z_im)
        start_re, start_im = self.block if self.open else (0, 0)
        self.block = (start_re + u_re, start_im + u_im)
        self.open = not ctl.block_end
        if not ctl.block_end:
            return clamped

        # Reduce the block and accumulate the product with the block before
        a_re, a_im, flag = fe_block_mean(self.block[0], self.block[1], int(ctl.b))
        clamped = clamped or flag
        if ctl.first_block:
            self.product = (0, 0)
        else:
            b_re, b_im = self.previous
            self.product = (self.product[0] + a_re * b_re + a_im * b_im,
                            self.product[1] + a_im * b_re - a_re * b_im)
        self.previous = (a_re, a_im)

        # Find the estimate at the end of the stage
        if ctl.stage_end:
            self.delta = fe_delta(fe_angle(*self.product), int(ctl.b))
        return clamped


LOOP_FIELDS = ("r_re", "r_im", "z_re", "z_im", "d_re", "d_im", "e_re", "e_im", "pd", "err_re", "err_im", "freq", "phase", "phi",
               "sat_rot", "sat_loop", "sat_err", "hit", "pe", "fd", "sat_fd", "u", "f", "age", "sat_fe", "delta")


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
        self.estimators = [Estimator() for _ in range(npol)]
        self.restart_next = False
        self.keep_next = (0,) * npol

    def step(self, n, y_re, y_im, commit=None, fd_mode=False, restart=False, restart_now=None, gains=None,
             section=None, fe_ctl=None, restart_keep=None, keep_now=None):
        """Symbol n of every polarization.

        commit: the committed set loaded by a tagged symbol n, or None. fd_mode is car_fd_mode of
        symbol n. restart is acq_restart in the slot of symbol n, which restarts the loop at
        symbol n + 1, and restart_keep its keep flag per polarization (a sequence of 0/1, None for
        all 0). restart_now forces (True) or suppresses (False) a restart at symbol n itself,
        for callers that list the restarted symbols, with keep_now its keep flags (None for all 0).
        gains: the sequencer's kp, ki, kf and dd_weight for symbol n in place of the committed
        ones, or None. section: None, or a function of (polarization, r_re, r_im, order) that gives
        the decision-feedback output z of the rotated symbol r. The frequency detector and the
        estimator take r. fe_ctl: the estimator control word of symbol n, a FeCtl, a tuple in its
        field order or a packed car_fe_ctl_t value, None for all fields 0; it applies to both
        polarizations. Returns a dict of lists per polarization with the LOOP_FIELDS names, and
        'order', 'llr_scale'. 'delta' is the estimate held after the symbol and 'sat_fe' its clamp.
        """
        ctl = _as_ctl(fe_ctl)

        # Restart the loop at the first symbol after the pulse
        if restart_now is None:
            restarting, keep = self.restart_next, self.keep_next
        else:
            restarting, keep = bool(restart_now), tuple(keep_now or (0,) * self.npol)
        self.restart_next = bool(restart)
        self.keep_next = tuple(int(bool(v)) for v in (restart_keep or (0,) * self.npol))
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
            fresh = n == 0 or reload or (restarting and not keep[pol])
            base = (car["freq_init"] << 8) if fresh else self.integ[pol]
            load = (self.estimators[pol].delta << 8) if (ctl.load and closed) else 0
            total = base + inc - load
            self.integ[pol] = min(max(total, -(1 << 31)), (1 << 31) - 1)
            sat_loop = self.integ[pol] != total
            step = ((self.integ[pol] >> 8) + prop) & 0xFFFFFF
            previous_phi = 0 if restarting else self.phi[pol]
            self.phi[pol] = (previous_phi + step) & 0xFFFFFF

            # Rotate, and pass the decision-feedback section
            c, s = cos_sin(self.phi[pol])
            r_re, r_im, flag = rotate(int(y_re[pol]), int(y_im[pol]), c, s)
            z_re, z_im = (r_re, r_im) if section is None else section(pol, r_re, r_im, self.order)

            # Estimate the residual frequency of the rotator output
            sat_fe = self.estimators[pol].step(r_re, r_im, ctl)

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
            if ctl.quiet:
                entry = (0, 0)
            self.queue[pol].append(entry)

            # Derotate the error
            err_re, clamp_re = _sat16((e_re * c + e_im * s + (1 << 15)) >> 16)
            err_im, clamp_im = _sat16((e_im * c - e_re * s + (1 << 15)) >> 16)

            values = {"r_re": r_re, "r_im": r_im, "z_re": z_re, "z_im": z_im, "d_re": d_re, "d_im": d_im, "e_re": e_re, "e_im": e_im,
                      "pd": pd, "err_re": err_re, "err_im": err_im, "freq": self.integ[pol] >> 8,
                      "phase": self.phi[pol] >> 8, "phi": self.phi[pol], "sat_rot": flag, "sat_loop": sat_loop,
                      "sat_err": clamp_re or clamp_im, "hit": hit, "pe": pe, "fd": fd, "sat_fd": sat_fd,
                      "u": entry[0], "f": entry[1], "age": age, "sat_fe": sat_fe,
                      "delta": self.estimators[pol].delta}
            for name, value in values.items():
                result[name][pol] = value
        result["order"] = self.order
        result["llr_scale"] = list(self.scale)
        return result


def run(y_re, y_im, cfg, tags=None, commits=None, build="large", fd_mode=None, restarts=None, fe_ctl=None,
        restart_keep=None):
    """Carrier loops of every polarization with the slicer decision, indexed by symbol.

    y_re, y_im: arrays (NPOL, nsym) of equalizer output symbols in arrival order after reset.
    cfg: dict with 'carrier' (cfg_carrier_t fields, kp and ki as (mant, shift), a dict or a packed
    step_t) and 'slicer' (cfg_slicer_t fields 'order', 'llr_scale'), the committed set at reset.
    tags, commits: symbols with meta.tag set, and for each the committed set it loads, either as
    commits = {symbol: cfg} (tags follow from it) or tags alone with the same cfg reloaded.
    A tagged symbol reloads the integrator only when its freq_init differs from the active one.
    fd_mode: None (every symbol in DD mode) or the mode of each symbol, 1 for FD (scalar or (nsym,)).
    restarts: None or the symbols r that start a restarted loop (the pulse came in the slot of r - 1).
    restart_keep: None or {r: keep flag per polarization} for those restarts, 0 where not listed.
    fe_ctl: None (every field 0) or the estimator control word of each symbol, a sequence of nsym
    FeCtl, tuples or packed values, or {symbol: control word} with 0 elsewhere.
    Returns a dict of arrays (NPOL, nsym): 'z_re', 'z_im', 'sat_rot', 'd_re', 'd_im', 'e_re', 'e_im'
    (slicer error sat16(z - d)), 'pd', 'err_re', 'err_im', 'sat_err' (derotated error and its
    clamp), 'freq' (o_freq after the symbol), 'phase' (o_phase of the symbol), 'phi', 'sat_loop',
    'hit', 'pe', 'fd', 'sat_fd', 'u', 'f' (the queue entry left by the symbol), 'age' (pair distance seen
    by the symbol, 31 for none), 'sat_fe' (o_sat_fe), 'delta' (estimate held after the symbol); per
    symbol 'order' and 'llr_scale' (nsym, 6) as used by the slicer, and the slicer results under 'llr'
    (NPOL, nsym, 12) and 'sat_llr' (NPOL, nsym).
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
    keeps = {int(r): tuple(flags) for r, flags in dict(restart_keep or {}).items()}
    if isinstance(fe_ctl, dict):
        ctls = [fe_ctl.get(n) for n in range(nsym)]
    elif fe_ctl is None:
        ctls = [None] * nsym
    else:
        ctls = list(fe_ctl)
        if len(ctls) != nsym:
            raise ValueError("fe_ctl needs one control word per symbol")

    out = {name: np.zeros((npol, nsym), np.int64) for name in LOOP_FIELDS}
    for name in ("sat_rot", "sat_loop", "sat_err", "hit", "sat_fd", "sat_fe"):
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
                         fd_mode=bool(fd_mode[n]), restart_now=n in restart_set, keep_now=keeps.get(n),
                         fe_ctl=ctls[n])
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
