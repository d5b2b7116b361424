"""Floating-point chain

Every unit follows the structure of the bit-true chain with real arithmetic: no rounding, no
saturation and no table quantization. The NCOs keep their wrap rules, so both chains place
their strobes and symbols on the same samples while the loops agree.
"""

import functools
import math

import numpy as np

from . import adapt, chain, dfe, front, qam, timing
from .fixed import split_complex, step_value
from .params import D_ADAPT, D_CAR, LEVEL_A, get_build, path_output, path_source
from .schedule import Schedule


def _front_fields(cfg):
    fields = dict(front.DEFAULT_CFG)
    fields.update(cfg)
    fields["iq_gain_ovr"] = front._signed16(fields["iq_gain_ovr"])
    fields["iq_phase_ovr"] = front._signed16(fields["iq_phase_ovr"])
    return fields


def agc_error(target, power):
    """AGC loop error of the bit-true front end, without truncation."""
    octave = max(int(target).bit_length() - 1, 0)
    return max((target - power) * 2.0 ** (front.ERR_FRAC - octave), float(front.ERR_MIN))


def run_front(re, im, valid, cfg, gain=None, hold_from=None):
    """Float front end of one polarization, same indexing and units as front.run.

    gain: None for the AGC loop, or a fixed linear gain that replaces the loop's gain.
    hold_from: first sample with the tracking flag high, from which agc_freeze_locked holds the gain,
    or None for never. The tracking settings themselves are not modelled here.
    """
    count = len(re)
    changes = [(start, _front_fields(value)) for start, value in Schedule(cfg).changes()]
    schedule = Schedule(changes)
    y = np.zeros(count, complex)
    dc_re = dc_im = 0.0
    acc_g = acc_p = 0.0
    pacc = 0.0
    acc_g_hist = [0.0] * (count + 1)
    acc_p_hist = [0.0] * (count + 1)
    lg_hist = [0.0] * (count + 1)
    for n in range(count):
        fields = schedule.at(n)
        x_re = float(re[n]) if valid[n] else 0.0
        x_im = float(im[n]) if valid[n] else 0.0

        # Remove DC
        d_re = 4 * x_re - dc_re / 2 ** (front.DC_FRAC - 2)
        d_im = 4 * x_im - dc_im / 2 ** (front.DC_FRAC - 2)
        if fields["dc_en"]:
            scale = 2.0 ** -(fields["dc_shift"] + front.DC_SHIFT_BASE)
            dc_re += (x_re * 2 ** front.DC_FRAC - dc_re) * scale
            dc_im += (x_im * 2 ** front.DC_FRAC - dc_im) * scale
        else:
            dc_re = dc_im = 0.0

        # Correct IQ and update the estimator
        if not fields["iq_en"]:
            cg = cp = 0.0
        elif fields["iq_ovr"]:
            cg, cp = float(fields["iq_gain_ovr"]), float(fields["iq_phase_ovr"])
        else:
            cg = acc_g_hist[n - 8] / 2 ** 15 if n >= 8 else 0.0
            cp = acc_p_hist[n - 8] / 2 ** 15 if n >= 8 else 0.0
        u_re = d_re
        u_im = d_im + (cg * d_im + cp * d_re) / 2 ** 15
        if not fields["iq_en"]:
            acc_g = acc_p = 0.0
        elif not fields["iq_ovr"]:
            acc_g += (u_re * u_re - u_im * u_im) / 2 ** fields["iq_step"]
            acc_p -= (u_re * u_im) / 2 ** fields["iq_step"]
        acc_g_hist[n + 1] = acc_g
        acc_p_hist[n + 1] = acc_p

        # Apply and update the AGC
        code = lg_hist[n - 12] / 2 ** 20 if n >= 12 else 0.0
        whole = math.floor(code / 2048)
        linear = (2048 + code - 2048 * whole) / 2048 * 2.0 ** whole if gain is None else gain
        y_re = u_re * linear / 4
        y_im = u_im * linear / 4
        win = fields["agc_win"]
        pacc += ((y_re * y_re + y_im * y_im) * 2 ** 8 - pacc) / 2 ** win
        lg = lg_hist[n]
        held = fields["agc_freeze_locked"] and hold_from is not None and n >= hold_from
        if not fields["agc_en"]:
            lg = 0.0
        elif not (fields["agc_freeze"] or held):
            err = agc_error(fields["agc_target"], pacc / 2 ** 8)
            lg += err * 2.0 ** (15 - fields["agc_step"])
        lg_hist[n + 1] = lg
        y[n] = y_re + 1j * y_im
    return y


def _lagrange(vm1, v0, v1, v2, mu):
    c1 = -2 * vm1 - 3 * v0 + 6 * v1 - v2
    c2 = 3 * vm1 - 6 * v0 + 3 * v1
    c3 = -vm1 + 3 * v0 - 3 * v1 + v2
    return v0 + mu * (c1 + mu * (c2 + mu * c3)) / 6


def run_timing(x, cfg, build="large", start=0.0):
    """Float timing recovery on complex arrays (NPOL, nsamples), same indexing as timing.run.

    start: NCO phase at the first increment, in symbols from 0 to 0.5. The bit-true NCO always
    starts at 0. Besides the strobes, returns 'instant', the input sample index of every strobe.
    """
    x = np.atleast_2d(np.asarray(x, complex))
    npol, count = x.shape
    spec = get_build(build)
    ted_pols = 1 if spec.small else npol
    changes = [(start, timing._fields(value)) for start, value in Schedule(cfg).changes()]
    schedule = Schedule(changes)
    phase = (start % 0.5) * 2.0 ** 33
    integ = 0.0
    loop_u = 0.0
    u_hist = [0.0] * (count + 1)
    events = {}
    strobes = []
    last_next = 0
    previous = None
    mid = None
    for n in range(count):
        fields = schedule.at(n)
        u_hist[n] = loop_u

        # Run the loop filter steps
        integ_next, u_next = integ, loop_u
        for kind, update in events.pop(n, []):
            if kind == "gains":
                update["kp"], update["ki"], update["freeze"] = fields["kp"], fields["ki"], fields["freeze"]
            elif kind == "integ" and fields["loop_en"] and not update["freeze"]:
                mant, shift = update["ki"]
                integ_next = integ + mant * update["error"] * 256 / 2 ** shift
            elif kind == "u" and fields["loop_en"]:
                mant, shift = update["kp"]
                u_next = mant * update["error"] / 2 ** shift + integ / 256
        if not fields["loop_en"]:
            integ_next = u_next = 0.0
        integ, loop_u = integ_next, u_next

        if n < timing.NCO_START:
            continue
        programmed = schedule.at(n - 1)["inc"]
        increment = min(max(programmed - u_hist[n - 1], float(programmed // 2)), 2.0 ** 31)
        total = phase + increment
        phase = total % 2 ** 32
        if total < 2 ** 32:
            continue
        if n + 2 >= count:
            break

        # Interpolate at the exact fraction of the programmed increment
        inc_c = min(max(schedule.at(n - timing.RECIP_DELAY)["inc"], 2 ** 26), 2 ** 31)
        mu = phase / inc_c
        base = n + 1
        z = _lagrange(x[:, base + 1], x[:, base], x[:, base - 1], x[:, base - 2], mu)
        cycle = n + timing.STROBE_DELAY
        strobes.append((cycle, last_next, z, base - mu))
        if last_next:
            if previous is not None:
                error = 0.0
                for pol in range(ted_pols):
                    error += (previous[pol].real - z[pol].real) * mid[pol].real
                    error += (previous[pol].imag - z[pol].imag) * mid[pol].imag
                update = {"error": error}
                for offset, kind in ((timing.GAIN_READ, "gains"), (timing.INTEG_WRITE, "integ"),
                                     (timing.U_WRITE, "u")):
                    events.setdefault(cycle + offset, []).append((kind, update))
            previous = z
        else:
            mid = z
        last_next ^= 1
    return {
        "strobe_cycle": np.array([s[0] for s in strobes], np.int64),
        "last": np.array([s[1] for s in strobes], np.int64),
        "z": np.array([s[2] for s in strobes], complex).T.reshape(npol, len(strobes)),
        "instant": np.array([s[3] for s in strobes]),
    }


def run_feq(z, last, segments, build="large"):
    """Float butterfly filter on complex half-symbol samples (NPOL, nstrobes).

    segments: the tap schedule, or one complex array (NPATH, NTAPS) of Q2.15 taps kept unrounded.
    """
    spec = get_build(build)
    z = np.atleast_2d(z)
    nsym = len(last) // 2
    index = 2 * np.arange(nsym)[:, None] + 1 - np.arange(spec.ntaps)[None, :]
    inside = index >= 0
    windows = [np.where(inside, z[pol][np.maximum(index, 0)], 0) for pol in range(spec.npol)]
    exact = isinstance(segments, np.ndarray)
    schedule = Schedule([(0, segments)] if exact else segments)
    bounds = sorted({0, nsym} | {s for s, _ in schedule.changes() if 0 < s < nsym})
    y = np.zeros((spec.npol, nsym), complex)
    for start, stop in zip(bounds[:-1], bounds[1:]):
        if exact:
            taps = segments / 2 ** 15
        else:
            re, im = split_complex(schedule.at(start))
            taps = (re + 1j * im) / 2 ** 15
        for path in range(spec.npath):
            y[path_output(path), start:stop] += windows[path_source(path)][start:stop] @ taps[path]
    return y


def decide(value, order):
    """Nearest level of float values, ties up, clamped."""
    a = LEVEL_A[order]
    levels = 2 << order
    index = np.clip(np.floor((np.asarray(value) + levels * a) / (2 * a)), 0, levels - 1)
    return (2 * index + 1 - levels) * a


@functools.lru_cache(maxsize=None)
def _weight_norm(order):
    # Keep the norm per order, because its exact sum over every point is slow at 4096-QAM
    norm, floor = chain.carrier.dd_weight_norm(order)
    return float(norm), floor


def dd_weight(d, order, weight=True):
    """Weight N / max(m, c)^2 of the DD detector for the decision d, or 1 with the weight off."""
    if not weight:
        return 1.0
    norm, floor = _weight_norm(order)
    level = max(abs(d.real), abs(d.imag)) / LEVEL_A[order]
    return norm / max(level, floor) ** 2


def _round(value):
    return math.floor(value + 0.5)


def _rotation(phi, quantize):
    """Rotation of the NCO phase phi (2^24 a turn), from the sine table with 'table' in quantize."""
    if "table" not in quantize:
        return np.exp(2j * np.pi * phi / 2 ** 24)
    c, s = chain.carrier.cos_sin(math.floor(phi) & 0xFFFFFF)
    return (c + 1j * s) / 2 ** 16


# Symbols from the end of an estimator stage to the load of its estimate
FE_GAP = 16


class FrequencyLadder:
    """Fourth-power frequency estimator of one polarization with real arithmetic, as in the carrier unit.

    stages: list of (B, N), a stage of 2^N blocks of 2^B symbols each. Call start() at the first symbol
    of a run, then load() and take() for every symbol. No sums are rounded or clamped, and the angle is
    exact.
    """

    def __init__(self, stages, gap=FE_GAP):
        self.stages = [(int(b), int(n)) for b, n in stages]
        self.gap = int(gap)
        self.estimates = []
        self.reset()

    def reset(self):
        """Drop a running stage or gap and clear done, as a restart does."""
        self.running = False
        self.done = False
        self.stage = 0
        self.count = 0
        self.wait = 0
        self.block = 0j
        self.product = 0j
        self.previous = 0j
        self.delta = 0.0

    @property
    def quiet(self):
        return not self.done

    def start(self):
        if not self.running and not self.done:
            self.running = True
            self.stage = 0
            self.count = 0
            self.wait = 0

    def load(self):
        """Load of the coming symbol in phase units (2^24 a turn) per symbol, 0.0 where there is none.

        Call it before the symbol is rotated, because the load symbol is the first one rotated at the new
        frequency, then call take() with its rotator output."""
        if not self.running or not self.wait:
            return 0.0

        # Count the gap down to the load, which starts the next stage
        self.wait -= 1
        if self.wait:
            return 0.0
        self.stage += 1
        self.count = 0
        if self.stage == len(self.stages):
            self.running = False
            self.done = True
        return self.delta

    def take(self, z):
        """Rotator output z of the symbol."""
        if not self.running or self.wait:
            return

        # Sum the fourth power over the block, then multiply with the block before
        b, n = self.stages[self.stage]
        self.block += z ** 4
        if (self.count + 1) % (1 << b) == 0:
            mean = self.block / (1 << b)
            self.block = 0j
            if self.count >> b == 0:
                self.product = 0j
            else:
                self.product += mean * np.conj(self.previous)
            self.previous = mean

        # Turn the angle of the product sum into a frequency word at the stage end
        if self.count == (1 << (b + n)) - 1:
            turn = np.angle(self.product) / (2 * np.pi) * 2 ** 24 if self.product != 0 else 0.0
            self.delta = turn / 2 ** (b + 2)
            self.estimates.append(self.delta)
            self.wait = self.gap
        self.count += 1


def run_carrier(y, cfg, commits=None, build="large", phase=None, quantize=()):
    """Float carrier loop and decisions, same structure as carrier.run.

    phase: None for the loop, or the rotation of every symbol (NPOL, nsym) in radians, which
    replaces the NCO. quantize: arithmetic of the bit-true carrier to keep, any of 'table' (17-bit
    sine table at a 24-bit phase), 'rotator' (rotator output rounded to 16 bits) and 'detector'
    (detector output rounded as in the RTL).
    """
    y = np.atleast_2d(y)
    npol, nsym = y.shape
    commits = dict(commits or {})
    spec = get_build(build)

    def fields_of(full):
        car = dict(chain.carrier.DEFAULT_CFG)
        car.update(full.get("carrier", {}))
        sl = dict(chain.carrier.DEFAULT_SLICER)
        sl.update(full.get("slicer", {}))
        return (step_value(car["kp"]), step_value(car["ki"]), bool(car["loop_en"] and not car["freeze"]),
                chain.carrier._signed24(car["freq_init"]), min(int(sl["order"]), spec.max_order),
                [float(v) for v in sl["llr_scale"]], bool(car["dd_weight"]))

    kp, ki, closed, freq_init, order, scale, weight = fields_of(cfg)
    integ = [freq_init * 256.0] * npol
    phi = [0.0] * npol
    queue = [[0.0] * D_CAR for _ in range(npol)]
    z = np.zeros((npol, nsym), complex)
    d = np.zeros((npol, nsym), complex)
    orders = np.zeros(nsym, np.int64)
    scales = np.zeros(nsym)
    for n in range(nsym):
        reload = False
        if n in commits:
            previous_freq = freq_init
            kp, ki, closed, freq_init, order, scale, weight = fields_of(commits[n])
            reload = freq_init != previous_freq
        orders[n] = order
        scales[n] = scale[order]
        for pol in range(npol):
            g = queue[pol].pop(0) if closed else (queue[pol].pop(0) * 0.0)
            prop = g * kp[0] / 2 ** kp[1]
            inc = g * ki[0] * 256 / 2 ** ki[1]
            base = freq_init * 256.0 if (n == 0 or reload) else integ[pol]
            integ[pol] = base + inc
            phi[pol] = (phi[pol] + integ[pol] / 256 + prop) % 2 ** 24
            if phase is not None:
                phi[pol] = phase[pol, n] / (2 * np.pi) * 2 ** 24 % 2 ** 24
            zn = y[pol, n] * _rotation(phi[pol], quantize)
            if "rotator" in quantize:
                zn = complex(min(max(_round(zn.real), -32768), 32767), min(max(_round(zn.imag), -32768), 32767))
            dn = decide(zn.real, order) + 1j * decide(zn.imag, order)
            e = zn - dn
            if "detector" in quantize:
                raw = _round((e.real * dn.imag - e.imag * dn.real) / 64)
                pd = raw
                if weight:
                    level = int(max(abs(dn.real), abs(dn.imag)) // LEVEL_A[order])
                    pd = _round(raw * chain.carrier.DD_WEIGHT[order][(level - 1) // 2] / 256)
                queue[pol].append(pd)
            else:
                queue[pol].append((e.real * dn.imag - e.imag * dn.real) / 64 * dd_weight(dn, order, weight))
            z[pol, n] = zn
            d[pol, n] = dn
    return {"z": z, "d": d, "order": orders, "scale": scales}


def soft_llr(z, order, scale):
    """Unrounded, unclipped LLRs (metric * scale / 2^S) per symbol, shape (nsym, 12)."""
    out = np.zeros((z.size, 12))
    for code in np.unique(order):
        rows = np.flatnonzero(order == code)
        m = int(code) + 1
        levels = qam.level_values(int(code)).astype(float)
        labels = qam.axis_bits(qam.gray(np.arange(levels.size)), int(code))
        for axis, values in enumerate((z.real[rows], z.imag[rows])):
            dist = (values[:, None] - levels[None, :]) ** 2
            for k in range(m):
                one = np.where(labels[:, k] == 1, dist, np.inf).min(axis=1)
                zero = np.where(labels[:, k] == 0, dist, np.inf).min(axis=1)
                out[rows, axis * m + k] = (one - zero) * scale[rows] / 2.0 ** (32 - 2 * int(code))
    return out


def run(re, im, valid, cfg, taps, actions=None, build="large", switch_cycle=None, holds=(), keep=(), track_from=None):
    """Float chain with the arguments of chain.run.

    switch_cycle: optional {commit symbol: first sample-rate cycle with the new set}, for example
    the 'switch_cycle' of a bit-true run, else computed from this chain's own slots.
    track_from: first symbol with the tracking flag set, which selects the tracking steps of the
    equalizer and the feedback section and MODE_TRACK, and holds the AGC gain with
    PWR_CTRL.AGC_FREEZE_LOCKED, or None for never.
    Returns a dict: 'front' (NPOL, nsamples), 'timing', 'y' (equalizer output), 'z', 'd', 'llr'
    (NPOL, nsym, 12) and 'mer_db' per polarization over every symbol.
    """
    spec = get_build(build)
    re = np.atleast_2d(re)[: spec.npol]
    im = np.atleast_2d(im)[: spec.npol]
    valid = np.atleast_2d(np.asarray(valid, bool))[: spec.npol]
    commits, restarts, tap_writes = chain._normalize_actions(actions)
    cfg_sets = chain.committed_sets(cfg, commits)
    base = cfg_sets[0][1]

    switch = dict(switch_cycle or {})
    hold_from = None
    holding = track_from is not None and any(chain.front_fields(full)["agc_freeze_locked"] for _, full in cfg_sets)
    for _ in range(chain.MAX_PASSES):
        front_cfg = [(0, chain.front_fields(base))] + [(switch[s] + chain.FRONT_REGISTER, chain.front_fields(full))
                                                       for s, full in cfg_sets[1:] if s in switch]
        timing_cfg = [(0, base["timing"])] + [(switch[s], full["timing"]) for s, full in cfg_sets[1:]
                                              if s in switch]
        fronts = np.array([run_front(re[pol], im[pol], valid[pol], front_cfg, hold_from=hold_from)
                           for pol in range(spec.npol)])
        x = np.concatenate([np.zeros((spec.npol, timing.FRONT_TO_TIMING), complex), fronts], axis=1)
        tim = run_timing(x, timing_cfg, spec)
        slot_start = tim["strobe_cycle"][1::2] + chain.feq.SLOT_DELAY

        # Place the tracking edge as the bit-true chain does, from the slot before track_from
        new_hold = None
        if holding and track_from <= 0:
            new_hold = 0
        elif holding and track_from <= slot_start.size:
            new_hold = int(slot_start[track_from - 1]) + chain.TRACK_DELAY + chain.FRONT_REGISTER
        new_switch = switch if switch_cycle is not None else \
            {s: int(slot_start[s]) + 1 for s, _ in cfg_sets[1:] if s < slot_start.size}
        if new_switch == switch and new_hold == hold_from:
            break
        switch, hold_from = new_switch, new_hold

    nsym = slot_start.size
    engine = None
    if chain.adaptive(cfg_sets):
        loop = closed_loop(tim["z"], tim["last"][: 2 * nsym], cfg_sets, restarts, tap_writes, taps, spec, holds,
                           keep, track_from)
        y, engine = loop["y"], loop
    else:
        segments, _ = chain.tap_schedule(taps, cfg_sets, restarts, tap_writes, nsym, spec)
        y = run_feq(tim["z"], tim["last"][: 2 * nsym], segments, spec)
        start_cfg = {"carrier": base["carrier"], "slicer": base["slicer"]}
        commit_cfg = {s: {"carrier": full["carrier"], "slicer": full["slicer"]} for s, full in cfg_sets[1:]}
        loop = run_carrier(y, start_cfg, commit_cfg, spec)
    llr = np.array([soft_llr(loop["z"][pol], loop["order"], loop["scale"]) for pol in range(spec.npol)])
    error = np.mean(np.abs(loop["z"] - loop["d"]) ** 2, axis=1)
    signal = np.mean(np.abs(loop["d"]) ** 2, axis=1)
    return {
        "front": fronts,
        "timing": tim,
        "y": y,
        "z": loop["z"],
        "d": loop["d"],
        "order": loop["order"],
        "llr": llr,
        "mer_db": 10 * np.log10(signal / np.maximum(error, 1e-30)),
        "adapt": engine,
    }


# Closed adaptation loop

class FloatSection:
    """Decision-feedback section of one polarization with real arithmetic, as dfe.Section.

    Taps keep the Q2.15 units of the bit-true section. The error-propagation guard, restarts and
    snapshot holds are not modelled, so a scheduled HARD symbol is always HARD and the taps are
    never cleared.
    """

    def __init__(self, pol=0):
        self.pol = int(pol)
        self.taps = np.zeros(dfe.DFE_TAPS, complex)
        self.history = np.zeros(dfe.DFE_TAPS, complex)
        self.queue = [None] * dfe.D_DFE
        self.blank = dfe.D_DFE
        self.decim = 0

    def step(self, r, cfg, order, leak_shift, decim_m1, eq_mode, track):
        """Section output z of the rotated symbol r, and the update due after it."""
        mode = dfe.scheduled_mode(cfg, eq_mode, track)
        z = r if mode == dfe.OFF else r - np.dot(self.taps, self.history) / 2 ** 15
        d = decide(z.real, order) + 1j * decide(z.imag, order)

        # Feed back the decision, or the clamped output in SOFT mode
        if mode == dfe.HARD:
            fed = d
        elif mode == dfe.SOFT:
            edge = ((2 << order) - 1) * LEVEL_A[order]
            fed = complex(min(max(z.real, -edge), edge), min(max(z.imag, -edge), edge))
        else:
            fed = 0.0

        # Queue the scaled error with the history it belongs to
        entry = None
        if mode != dfe.OFF and int(eq_mode) != adapt.EQ_HOLD:
            if mode == dfe.HARD:
                error = z - d
            else:
                error = z * (abs(z) ** 2 - adapt.cma_r2_exact(order)) / 2 ** 22
            name = "step_track" if track else ("step_soft" if mode == dfe.SOFT else "step_hard")
            mant, shift = step_value(cfg[name])
            entry = (error * mant * 2.0 ** -(shift + 4), self.history.copy())
        self.queue.append(entry)
        due = self.queue.pop(0)

        # Apply the update after the symbol, with the rules of the bit-true section
        blanked = self.blank > 0
        if blanked:
            self.blank -= 1
        frozen = (int(cfg["freeze"]) >> self.pol) & 1 == 1
        if not blanked and self.decim == 0 and due is not None and not frozen:
            leak = int(leak_shift)
            if leak > 0:
                self.taps = self.taps - self.taps / 2 ** leak
            self.taps = self.taps + due[0] * np.conj(due[1])
        if blanked:
            self.decim = 0
        else:
            self.decim = 0 if self.decim >= int(decim_m1) else self.decim + 1

        # Shift the history, which an OFF symbol clears
        if mode == dfe.OFF:
            self.history = np.zeros(dfe.DFE_TAPS, complex)
        else:
            self.history = np.concatenate([[fed], self.history[:-1]])
        return z


class CarrierStep:
    """Float carrier loops and decisions, one symbol of every polarization per call, as run_carrier."""

    def __init__(self, cfg, npol, build="large", stages=None, source="rotator"):
        self.spec = get_build(build)
        self.npol = npol
        self._load(cfg)
        self.integ = [self.freq_init * 256.0] * npol
        self.phi = [0.0] * npol
        self.queue = [[0.0] * D_CAR for _ in range(npol)]
        self.ladders = [FrequencyLadder(stages) for _ in range(npol)] if stages else None
        self.source = source

    def _load(self, full):
        car = dict(chain.carrier.DEFAULT_CFG)
        car.update(full.get("carrier", {}))
        sl = dict(chain.carrier.DEFAULT_SLICER)
        sl.update(full.get("slicer", {}))
        self.kp = step_value(car["kp"])
        self.ki = step_value(car["ki"])
        self.closed = bool(car["loop_en"] and not car["freeze"])
        self.freq_init = chain.carrier._signed24(car["freq_init"])
        self.weight = bool(car["dd_weight"])
        self.order = min(int(sl["order"]), self.spec.max_order)
        self.scale = [float(v) for v in sl["llr_scale"]]

    def step(self, n, y, commit=None, section=None, fe_start=False, on_load=None):
        """Symbol n of every polarization; section gives the feedback output z of (pol, r, order).

        With stages, fe_start starts the estimator run at n, and the loop entries stay zero until its last
        stage has loaded. The estimator takes the rotator output, or the section output with source
        'section'. on_load(pol, delta) is called at a load, before the section takes the symbol."""
        reload = False
        if commit is not None:
            previous = self.freq_init
            self._load(commit)
            reload = self.freq_init != previous
        z = np.zeros(self.npol, complex)
        d = np.zeros(self.npol, complex)
        err = np.zeros(self.npol, complex)
        for pol in range(self.npol):
            ladder = self.ladders[pol] if self.ladders else None
            quiet = ladder is not None and ladder.quiet
            load = 0.0
            if ladder is not None:
                if fe_start:
                    ladder.start()
                load = ladder.load() if self.closed else 0.0
                if load and on_load is not None:
                    on_load(pol, load)
            g = self.queue[pol].pop(0) if self.closed else 0.0
            prop = g * self.kp[0] / 2 ** self.kp[1]
            inc = g * self.ki[0] * 256 / 2 ** self.ki[1]
            base = self.freq_init * 256.0 if (n == 0 or reload) else self.integ[pol]
            self.integ[pol] = base + inc - load * 256
            self.phi[pol] = (self.phi[pol] + self.integ[pol] / 256 + prop) % 2 ** 24
            rotation = np.exp(2j * np.pi * self.phi[pol] / 2 ** 24)
            z[pol] = y[pol] * rotation
            if ladder is not None and self.source == "rotator":
                ladder.take(z[pol])
            if section is not None:
                z[pol] = section(pol, z[pol], self.order)
            if ladder is not None and self.source == "section":
                ladder.take(z[pol])
            d[pol] = decide(z[pol].real, self.order) + 1j * decide(z[pol].imag, self.order)
            e = z[pol] - d[pol]
            entry = (e.real * d[pol].imag - e.imag * d[pol].real) / 64 * dd_weight(d[pol], self.order, self.weight)
            self.queue[pol].append(0.0 if quiet else entry)
            err[pol] = e / rotation
        return {"z": z, "d": d, "err": err, "order": self.order, "scale": self.scale[self.order]}


def closed_loop(z, last, cfg_sets, restarts, tap_writes, taps, build="large", holds=(), keep=(), track_from=None,
                stages=None, fe_start=None, fe_source="rotator", turn_taps=False):
    """Float filter, carrier, decision feedback, slicer and tap updates with the slots and delays of
    chain.closed_loop. track_from is the first symbol with the tracking flag set, as the sequencer
    sets it in LOCKED, or None for never. stages, a list of (B, N), runs the frequency estimator from
    the symbol fe_start on, with fe_source as in CarrierStep. turn_taps turns the feedback taps by
    the frequency of every load, so that a section in SOFT or HARD keeps cancelling its echo."""
    spec = get_build(build)
    z = np.atleast_2d(z)
    nsym = len(last) // 2
    streams = np.concatenate([np.zeros((spec.npol, spec.ntaps), complex), z[:, : 2 * nsym]], axis=1)
    source = np.array([path_source(q) for q in range(spec.npath)])
    output = np.array([path_output(q) for q in range(spec.npath)])
    writes = {first: value for first, value in tap_writes}
    restart_set = set(restarts)
    held = np.zeros(nsym, bool)
    for first, count in holds:
        held[max(first, 0): max(first + count, 0)] = True
    keep = set(keep)

    def regressor(n):
        if n < 0:
            zeros = np.zeros((spec.npol, spec.ntaps))
            return zeros, zeros
        stop = spec.ntaps + 2 * n + 2
        x = streams[:, stop - spec.ntaps: stop][:, ::-1]
        return x.real, x.imag

    base = cfg_sets[0][1]
    start_re, start_im = split_complex(taps)
    engine = adapt.FloatEngine(spec, (start_re * 2.0 ** adapt.EXTRA_BITS, start_im * 2.0 ** adapt.EXTRA_BITS))
    loop = CarrierStep({"carrier": base["carrier"], "slicer": base["slicer"]}, spec.npol, spec, stages, fe_source)
    sets = dict(cfg_sets[1:])
    fields = chain.engine_cfg(base["adapt"], spec)
    dfe_fields = chain.dfe_cfg(base.get("dfe"), spec)
    sections = [FloatSection(pol) for pol in range(spec.npol)]
    y = np.zeros((spec.npol, nsym), complex)
    zs = np.zeros((spec.npol, nsym), complex)
    ds = np.zeros((spec.npol, nsym), complex)
    orders = np.zeros(nsym, np.int64)
    scales = np.zeros(nsym)
    kept = {}

    for n in range(nsym):
        if n in sets:
            fields = chain.engine_cfg(sets[n]["adapt"], spec)
            dfe_fields = chain.dfe_cfg(sets[n].get("dfe"), spec)
        track = track_from is not None and n >= track_from
        if n in writes:
            new_re, new_im = split_complex(writes[n])
            engine.acc = (new_re * 2.0 ** adapt.EXTRA_BITS, new_im * 2.0 ** adapt.EXTRA_BITS)

        # Filter in Q2.15 tap units
        w_re, w_im = engine.taps()
        w = w_re + 1j * w_im
        if n in keep:
            kept[n] = w.copy()
        stop = spec.ntaps + 2 * n + 2
        x = streams[:, stop - spec.ntaps: stop][:, ::-1]
        acc = np.zeros(spec.npol, complex)
        np.add.at(acc, output, np.sum(w * x[source], axis=1))
        y[:, n] = acc / 2 ** 15

        # Carrier, decisions and the error back at the equalizer output
        def feedback(pol, r, order):
            return sections[pol].step(r, dfe_fields, order, fields["leak_shift"], fields["decim_m1"], fields["mode"],
                                      track)

        # Turn tap k by k times the load, the change of the rotation between a symbol and the one fed back
        def turn(pol, delta):
            if turn_taps:
                lags = np.arange(1, dfe.DFE_TAPS + 1)
                sections[pol].taps = sections[pol].taps * np.exp(-2j * np.pi * delta * lags / 2 ** 24)

        step = loop.step(n, y[:, n], sets.get(n) if n in sets else None, section=feedback, fe_start=n == fe_start,
                         on_load=turn)
        zs[:, n], ds[:, n], orders[n], scales[n] = step["z"], step["d"], step["order"], step["scale"]

        # Queue this symbol's error and apply the update due in this slot
        engine.step(cfg=fields, mode=fields["mode"], track=track, order=step["order"],
                    y=(y[:, n].real, y[:, n].imag), err=(step["err"].real, step["err"].imag),
                    reg=regressor(n - D_ADAPT), restart=n + 1 in restart_set, snap_hold=bool(held[n]))
    final_re, final_im = engine.taps()
    return {"y": y, "z": zs, "d": ds, "order": orders, "scale": scales, "engine": engine, "taps": kept,
            "final": final_re + 1j * final_im, "dfe_final": np.array([section.taps for section in sections]),
            "freq": np.array(loop.integ) / 256,
            "estimates": [ladder.estimates for ladder in loop.ladders] if loop.ladders else None}
