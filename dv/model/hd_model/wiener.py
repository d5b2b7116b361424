"""Linear MMSE bound and acquisition budget"""

import math

import numpy as np

from . import floatchain, timing
from .adapt import cma_r2_exact
from .params import D_ADAPT, LEVEL_A, get_build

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

    def adapt(self, stages, centre=None, gain=1.0, measure=2048):
        """Float CMA and DD stages from a centre spike, with the update delay of the chain.

        stages: list of (mode, step, symbols), mode 'cma', 'sag' or 'dd'. SAG and DD run on an ideal
        carrier, the phase of the best fit at their start. Returns the MER over the last `measure` symbols of
        every stage, as a list of (mode, step, mer_db per polarization).
        """
        npol, ntaps = self.spec.npol, self.ntaps
        centre = ntaps // 2 if centre is None else centre
        w = np.zeros((npol, npol * ntaps), complex)
        for pol in range(npol):
            w[pol, pol * ntaps + centre] = gain
        r2 = cma_r2_exact(self.order) / float(1 << 22)
        x = self.x * self.scale
        delays = [row["centre"] for row in self.best]
        n = self.skip
        pending = []
        report = []
        rotated = False
        for mode, step, count in stages:
            mu = step_gain(step)
            y_stage = np.zeros((npol, count), complex)
            if mode != "cma" and not rotated:
                rotated = True
                # Rotate the taps onto the transmitted phase once, as a locked carrier would
                for pol in range(npol):
                    y0 = x[n - measure:n] @ w[pol]
                    s0 = self.s[pol, n - measure - delays[pol]:n - delays[pol]]
                    gain_fit = np.vdot(y0, s0)
                    if abs(gain_fit) > 0:
                        w[pol] *= gain_fit / abs(gain_fit)
            for k in range(count):
                if n >= x.shape[0]:
                    raise ValueError("budget input too short for the stages")
                regressor = x[n]
                y = w @ regressor
                y_stage[:, k] = y
                cma = y * (np.abs(y) ** 2 - r2)
                if mode == "cma":
                    error = cma
                elif mode == "sag":
                    dd = y - decide(y, self.order)
                    error = (np.where((dd.real < 0) == (cma.real < 0), dd.real, 0)
                             + 1j * np.where((dd.imag < 0) == (cma.imag < 0), dd.imag, 0))
                else:
                    error = y - decide(y, self.order)
                pending.append((error, regressor))

                # Apply the error of symbol n - D_ADAPT
                if len(pending) > D_ADAPT:
                    old_error, old_regressor = pending.pop(0)
                    w -= mu * np.outer(old_error, old_regressor.conj())
                n += 1
            mers = []
            for pol in range(npol):
                window = range(delays[pol] - self.ntaps // 2, delays[pol] + self.ntaps // 2 + 1)
                mer, delays[pol] = _tail_mer(y_stage[pol, count - measure:], self.s[pol], n - measure, window)
                mers.append(mer)
            report.append((mode, step, mers))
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
