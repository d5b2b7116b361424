"""Linear MMSE bound and acquisition budget"""

import math

import numpy as np
from scipy.signal import lfilter

from . import floatchain, timing
from .adapt import cma_r2_exact
from .params import D_ADAPT, LEVEL_A, get_build

# Feedback taps of the decision-feedback section, symbol-spaced, and their update delay
DFE_TAPS = 16
D_DFE = 4


def symbols_of(index, order):
    """Complex symbols at unit mean energy from (I or Q, NPOL, count) level indices."""
    levels = 2 << order
    a = LEVEL_A[order] / 2048.0
    return ((2 * index[0] - levels + 1) + 1j * (2 * index[1] - levels + 1)) * a


def step_gain(step):
    """Tap step of a (mant, shift) register for an error and regressor at the mean symbol scale."""
    mant, shift = step
    return mant * 2.0 ** (3 - shift)


def regressors(z, ntaps):
    """Butterfly regressor of every symbol, x(n - k/2) of each polarization side by side.

    z: complex half-symbol samples (NPOL, 2 * nsym). Returns (nsym, NPOL * ntaps), zero before the
    first sample, in the filter's tap order.
    """
    z = np.atleast_2d(z)
    nsym = z.shape[1] // 2
    index = 2 * np.arange(nsym)[:, None] + 1 - np.arange(ntaps)[None, :]
    inside = index >= 0
    rows = [np.where(inside, row[np.maximum(index, 0)], 0) for row in z]
    return np.concatenate(rows, axis=1)


def coarse_delay(x, s, ntaps):
    """Symbol delay D of the strongest correlation between the centre regressor column x(n) and s(n - D)."""
    column = x[:, ntaps // 2]
    size = 1 << int(np.ceil(np.log2(column.size + s.size)))
    corr = np.fft.ifft(np.fft.fft(column, size) * np.conj(np.fft.fft(s, size)))
    lag = int(np.argmax(np.abs(corr)))
    return lag if lag < size - s.size else lag - size


def _pairs(x, s, delay):
    """Rows of x and the symbols s(n - delay) that they estimate, over the symbols both hold."""
    if delay >= 0:
        count = min(x.shape[0] - delay, s.size)
        return x[delay:delay + count], s[:count]
    count = min(x.shape[0], s.size + delay)
    return x[:count], s[-delay:-delay + count]


def mmse(x, s, delays):
    """Least-squares Wiener solution of s(n - D) from x(n) for every D of delays.

    x: (nsym, ntaps) regressors; s: (nsym,) symbols. Returns a list of (D, mse, taps), the error
    being that of the estimate x^T taps against s(n - D), relative to the mean symbol energy.
    """
    r = x.conj().T @ x / x.shape[0]
    results = []
    for delay in delays:
        rows, target = _pairs(x, s, delay)
        cross = rows.conj().T @ target / rows.shape[0]
        taps = np.linalg.solve(r, cross)
        energy = float(np.mean(np.abs(target) ** 2))
        error = energy - float(np.real(np.vdot(cross, taps)))
        results.append((delay, max(error, 1e-12) / energy, taps))
    return results


def lag_correlation(x, s, lags):
    """c[j, i] = mean over n of conj(x[n, j]) s(n - lags[i]), from one FFT per column."""
    size = 1 << int(np.ceil(np.log2(x.shape[0] + s.size + 2 * max(abs(lag) for lag in lags))))
    spectra = np.conj(np.fft.fft(x, size, axis=0)) * np.fft.fft(s, size)[:, None]
    corr = np.fft.ifft(spectra, axis=0)
    return corr[[(-lag) % size for lag in lags]].T / x.shape[0]


def joint_mmse(x, s, delays, nfb=DFE_TAPS):
    """Joint feed-forward and feedback MMSE of s(n - D) with the symbols s(n - D - k) known, k = 1 .. nfb.

    Returns a list of (D, mse, w, g) per delay, the estimate being x(n) w + sum of g[k-1] s(n - D - k),
    so a section that subtracts b[k] f(n - k) has b = -g. The error is relative to the mean symbol energy.
    """
    nsym = x.shape[0]
    rxx = x.conj().T @ x / nsym
    lags = list(range(min(delays), max(delays) + nfb + 1))
    cxs = lag_correlation(x, s, lags)
    auto = np.array([np.vdot(s[: s.size - k], s[k:]) / s.size for k in range(nfb + 1)])
    rff = np.array([[np.conj(auto[j - i]) if j >= i else auto[i - j] for j in range(nfb)] for i in range(nfb)])
    energy = float(np.real(auto[0]))
    results = []
    for delay in delays:
        first = delay - lags[0]
        rxf = cxs[:, first + 1:first + nfb + 1]
        r = np.block([[rxx, rxf], [rxf.conj().T, rff]])
        cross = np.concatenate([cxs[:, first], auto[1:nfb + 1]])
        taps = np.linalg.solve(r, cross)
        error = energy - float(np.real(np.vdot(cross, taps)))
        results.append((delay, max(error, 1e-12) / energy, taps[: x.shape[1]], taps[x.shape[1]:]))
    return results


def recursion_stable(g):
    """True when z(n) = r(n) + sum of g[k-1] z(n - k) is a stable recursion."""
    roots = np.roots(np.concatenate([[1.0], -np.asarray(g)]))
    return bool(roots.size == 0 or np.max(np.abs(roots)) < 1.0)


def soft_mse(x, s, delay, g, w=None):
    """MSE of the recursion z = x w + sum of g[k-1] z(n - k) against s(n - D), with w chosen for it.

    The recursion feeds back its own output, as the section does in SOFT mode. With w None the
    feed-forward taps are the least-squares solution of the filtered regressors, which is the best w for
    that recursion. Returns (mse, w), or (inf, None) for an unstable recursion.
    """
    if not recursion_stable(g):
        return math.inf, None
    poles = np.concatenate([[1.0], -np.asarray(g)])
    rows, target = _pairs(x, s, delay)
    if w is None:
        filtered = lfilter([1.0], poles, rows, axis=0)
        w = np.linalg.lstsq(filtered, target, rcond=None)[0]
    z = lfilter([1.0], poles, rows @ w)
    energy = float(np.mean(np.abs(target) ** 2))
    return float(np.mean(np.abs(z - target) ** 2)) / energy, w


def decide(z, order):
    """Nearest point of the order at the mean symbol energy of one."""
    a = LEVEL_A[order] / 2048.0
    levels = 2 << order

    def axis(v):
        index = np.clip(np.floor((v + levels * a) / (2 * a)), 0, levels - 1)
        return (2 * index - levels + 1) * a

    return axis(z.real) + 1j * axis(z.imag)


def slicer_mse(mer_db, order, count=200_000, seed=1):
    """Mean |z - d|^2 of the slicer for Gaussian error at mer_db, relative to the symbol energy."""
    rng = np.random.default_rng(seed)
    levels = 2 << order
    a = LEVEL_A[order] / 2048.0
    points = ((2 * rng.integers(0, levels, count) - levels + 1) + 1j * (2 * rng.integers(0, levels, count)
                                                                       - levels + 1)) * a
    sigma = math.sqrt(10 ** (-mer_db / 10) / 2)
    z = points + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    return float(np.mean(np.abs(z - decide(z, order)) ** 2))


def handoff_mer_db(order, mse_lock):
    """Lowest MER whose slicer MSE stays below mse_lock (units of 2^22 per symbol energy)."""
    goal = mse_lock / float(1 << 22)
    low, high = 5.0, 45.0
    for _ in range(40):
        mid = (low + high) / 2
        if slicer_mse(mid, order) < goal:
            high = mid
        else:
            low = mid
    return high


class Budget:
    """Float budget of one channel: Wiener bound, CMA gears and DD from the CMA end.

    z: half-symbol samples (NPOL, 2 * nsym) at the equalizer input, s: transmitted symbols at unit
    energy (NPOL, nsym), skip: symbols left out while the front end and timing settle.
    """

    def __init__(self, z, s, order, build="large", skip=4000):
        self.spec = get_build(build)
        self.order = order
        self.ntaps = self.spec.ntaps
        self.x = regressors(np.atleast_2d(z)[: self.spec.npol], self.ntaps)
        self.s = np.atleast_2d(s)[: self.spec.npol]
        self.skip = skip
        self.scale = 1.0 / math.sqrt(float(np.mean(np.abs(self.x[skip:, 0]) ** 2)))

    def bound(self, span=64):
        """Best MMSE over the delay per output polarization: list of dicts with mer_db, delay, taps."""
        x = self.x[self.skip:]
        result = []
        for pol in range(self.spec.npol):
            s = self.s[pol, self.skip:]
            centre = coarse_delay(x[:, pol * self.ntaps:(pol + 1) * self.ntaps], s, self.ntaps)
            rows = mmse(x, s, range(centre - span // 2, centre + span // 2 + 1))
            delay, error, taps = min(rows, key=lambda row: row[1])
            result.append({"mer_db": -10 * math.log10(error), "delay": delay, "centre": centre, "taps": taps})
        self.best = result
        return result

    def dfe_bound(self, span=64, nfb=DFE_TAPS):
        """Best joint MMSE of the butterfly and the feedback section over the delay, per output polarization."""
        x = self.x[self.skip:]
        result = []
        for pol in range(self.spec.npol):
            s = self.s[pol, self.skip:]
            centre = coarse_delay(x[:, pol * self.ntaps:(pol + 1) * self.ntaps], s, self.ntaps)
            rows = joint_mmse(x, s, range(centre - span // 2, centre + span // 2 + 1), nfb)
            delay, error, w, g = min(rows, key=lambda row: row[1])
            result.append({"mer_db": -10 * math.log10(error), "delay": delay, "w": w, "g": g})
        self.dfe_best = result
        return result

    def dfe_at(self, delays, nfb=DFE_TAPS):
        """HARD and SOFT figures per polarization at the given reference delays.

        HARD is the joint MMSE with correct decisions fed back. SOFT runs the recursion of that solution's
        feedback taps on its own output, with the feed-forward taps refitted, and is None where the
        recursion is unstable.
        """
        x = self.x[self.skip:]
        result = []
        for pol, delay in enumerate(delays):
            s = self.s[pol, self.skip:]
            _, error, w, g = joint_mmse(x, s, [delay], nfb)[0]
            soft, _ = soft_mse(x, s, delay, g)
            result.append({"delay": delay, "hard_db": -10 * math.log10(error),
                           "soft_db": None if math.isinf(soft) else -10 * math.log10(soft), "w": w, "g": g})
        return result

    def adapt(self, stages, centre=None, gain=1.0, measure=2048, start=None, record=False, bursts=(),
              delays=None, cma_before_section=False):
        """Float CMA and DD stages from a centre spike, with the update delays of the chain.

        stages: list of (mode, step, symbols) or (mode, step, symbols, feedback, feedback step), mode
        'cma', 'sag' or 'dd' and feedback 'off', 'soft' or 'hard' (off without it), or 'known', which feeds back
        the transmitted symbols at the reference delay. SAG and DD run on an
        ideal carrier, the phase of the best fit at their start. start: optional (w, b) that replaces the
        spike, with b the feedback taps per polarization. bursts: list of (first symbol, count, RMS), noise of
        that RMS (units of the symbol energy) added to z over the symbols of each burst, counted from the
        first symbol of the stages. It reaches the decisions fed back. Returns the MER over the last `measure` symbols of every stage, as a list of
        (mode, step, mer_db per polarization, reference delay per polarization). delays: the reference delays
        to start the MER search from, by default the coarse delays of the bound. With record, self.trace holds
        z, the decisions and the feedback mode of every symbol. cma_before_section: form the CMA term of the
        equalizer update, and the gate of SAG, from the output ahead of the section, as hd_adapt does.
        """
        npol, ntaps = self.spec.npol, self.ntaps
        centre = ntaps // 2 if centre is None else centre
        w = np.zeros((npol, npol * ntaps), complex)
        b = np.zeros((npol, DFE_TAPS), complex)
        if start is None:
            for pol in range(npol):
                w[pol, pol * ntaps + centre] = gain
        else:
            w = np.array(start[0], complex)
            b = np.array(start[1], complex)
        history = np.zeros((npol, DFE_TAPS), complex)
        r2 = cma_r2_exact(self.order) / float(1 << 22)
        a = LEVEL_A[self.order] / 2048.0
        outer = ((2 << self.order) - 1) * a
        x = self.x * self.scale
        if delays is None:
            delays = [row["centre"] for row in self.best]
        delays = list(delays)
        n = self.skip
        pending = []
        pending_fb = []
        report = []
        rotated = start is not None
        total = sum(stage[2] for stage in stages)
        trace = {"z": np.zeros((npol, total), complex), "d": np.zeros((npol, total), complex),
                 "mode": np.zeros(total, np.int64), "first": n} if record else None
        extra = np.zeros((npol, total), complex)
        for first, length, scale in bursts:
            rng = np.random.default_rng(first)
            extra[:, first:first + length] = scale * (rng.standard_normal((npol, length))
                                                      + 1j * rng.standard_normal((npol, length))) / math.sqrt(2)
        k_all = 0
        y_last = None
        for stage in stages:
            mode, step, count = stage[:3]
            feedback = stage[3] if len(stage) > 3 else "off"
            mu = step_gain(step)
            mu_fb = step_gain(stage[4]) if len(stage) > 4 else 0.0
            y_stage = np.zeros((npol, count), complex)
            if mode != "cma" and not rotated:
                rotated = True
                # Rotate the taps onto the transmitted phase once, as a locked carrier would
                for pol in range(npol):
                    y0 = x[n - measure:n] @ w[pol] if y_last is None else y_last[pol]
                    s0 = self.s[pol, n - measure - delays[pol]:n - delays[pol]]
                    gain_fit = np.vdot(y0, s0)
                    if abs(gain_fit) > 0:
                        w[pol] *= gain_fit / abs(gain_fit)
            for k in range(count):
                if n >= x.shape[0]:
                    raise ValueError("budget input too short for the stages")
                regressor = x[n]

                # Filter, then subtract the post-cursor of the symbols fed back
                r = w @ regressor
                if feedback == "off":
                    history[:] = 0
                    y = r
                else:
                    y = r - np.sum(b * history, axis=1)
                y = y + extra[:, k_all]
                y_stage[:, k] = y
                d = decide(y, self.order)
                cma = y * (np.abs(y) ** 2 - r2)
                blind = r * (np.abs(r) ** 2 - r2) if cma_before_section else cma
                if mode == "cma":
                    error = blind
                elif mode == "sag":
                    dd = y - d
                    error = (np.where((dd.real < 0) == (blind.real < 0), dd.real, 0)
                             + 1j * np.where((dd.imag < 0) == (blind.imag < 0), dd.imag, 0))
                else:
                    error = y - d
                pending.append((error, regressor))

                # Feed back the clamped output or the decision, with the error of its mode
                if feedback == "soft":
                    fed = np.clip(y.real, -outer, outer) + 1j * np.clip(y.imag, -outer, outer)
                    pending_fb.append((cma, history.copy()))
                elif feedback == "hard":
                    fed = d
                    pending_fb.append((y - d, history.copy()))
                elif feedback == "known":
                    fed = np.array([self.s[pol, n - delays[pol]] for pol in range(npol)])
                    pending_fb.append((y - d, history.copy()))
                else:
                    fed = np.zeros(npol, complex)
                    pending_fb.append(None)
                if record:
                    trace["z"][:, k_all] = y
                    trace["d"][:, k_all] = d
                    trace["mode"][k_all] = ("off", "soft", "hard", "known").index(feedback)
                history = np.concatenate([fed[:, None], history[:, :-1]], axis=1)

                # Apply the errors of symbols n - D_ADAPT and n - D_DFE
                if len(pending) > D_ADAPT:
                    old_error, old_regressor = pending.pop(0)
                    w -= mu * np.outer(old_error, old_regressor.conj())
                if len(pending_fb) > D_DFE:
                    old = pending_fb.pop(0)
                    if old is not None and mu_fb > 0:
                        b += mu_fb * old[0][:, None] * np.conj(old[1])
                n += 1
                k_all += 1
            y_last = y_stage[:, count - measure:]
            mers = []
            for pol in range(npol):
                window = range(delays[pol] - self.ntaps // 2, delays[pol] + self.ntaps // 2 + 1)
                mer, delays[pol] = _tail_mer(y_stage[pol, count - measure:], self.s[pol], n - measure, window)
                mers.append(mer)
            report.append((mode, step, mers, list(delays)))
        self.w, self.b = w, b
        self.trace = trace
        return report


def _tail_mer(tail, s, start, delays):
    """(MER, delay) of a run of outputs that began at symbol start, best gain and delay against s."""
    best = (-math.inf, 0)
    for delay in delays:
        first = start - delay
        if first < 0 or first + tail.size > s.size:
            continue
        target = s[first:first + tail.size]
        power = float(np.vdot(tail, tail).real)
        if power <= 0:
            continue
        gain = np.vdot(tail, target) / power
        error = float(np.mean(np.abs(gain * tail - target) ** 2))
        best = max(best, (10 * math.log10(float(np.mean(np.abs(target) ** 2)) / max(error, 1e-12)), delay))
    return best


def equalizer_input(re, im, cfg, build="large"):
    """Half-symbol samples of the float front end and timing loop for the input samples."""
    spec = get_build(build)
    fronts = np.array([floatchain.run_front(re[pol], im[pol], np.ones(re.shape[1], bool), cfg["front"])
                       for pol in range(spec.npol)])
    x = np.concatenate([np.zeros((spec.npol, timing.FRONT_TO_TIMING), complex), fronts], axis=1)
    tim = floatchain.run_timing(x, cfg["timing"], spec)
    count = tim["z"].shape[1] // 2 * 2
    return tim["z"][:, :count]
