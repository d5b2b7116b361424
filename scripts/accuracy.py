#!/usr/bin/env python3
"""Error budget of the chain against the floating-point chain, and the loss budget of the floating-point chain"""

import argparse
import dataclasses
import sys
from multiprocessing import Pool
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))
from hd_model import adapt, chain, channel, dfe, floatchain, qam, signal, timing  # noqa: E402
from hd_model.params import LEVEL_A, get_build  # noqa: E402
from test_accuracy_top import ACQUIRE_4096, TRACKING_SCHEDULE  # noqa: E402
from test_top import Build, centre_taps, run_cfg  # noqa: E402

SAMPLE_RATE = 480e6
AMPLITUDE = 1500.0

# Cases: label, build, symbol rate, order code, Es/N0, symbols, front-end override
CASES = [
    ("QPSK 110 Mbaud", "large", 110e6, 0, 25.0, 3000, {}),
    ("QPSK 28 Mbaud", "large", 28e6, 0, 25.0, 3000, {}),
    ("QPSK 6 Mbaud", "large", 6e6, 0, 25.0, 1500, {}),
    ("QPSK 110 Mbaud small", "small", 110e6, 0, 25.0, 3000, {}),
    ("4096-QAM 110 Mbaud", "large", 110e6, 5, 42.0, 12000, {"dc_shift": 12, "agc_win": 8, "agc_step": 10}),
    ("1024-QAM 110 Mbaud small", "small", 110e6, 4, 36.0, 12000,
     {"dc_shift": 12, "agc_win": 8, "agc_step": 10, "agc_target": int(qam.mean_energy(4))}),
]


def stimulus(build, baud, order, esn0, nsym, seed, linewidth=0.0):
    """Shaped QAM with band-limited noise at Es/N0, the same waveform on every polarization, and Wiener
    phase noise of the given linewidth in Hz on the carrier."""
    rng = np.random.default_rng(seed)
    count = int(nsym * SAMPLE_RATE / baud)
    _, symbols = signal.random_qam(nsym + 64, order, rng)
    wave = signal.qam_waveform(symbols, baud, count, beta=0.2, pulse="rrc", rms=AMPLITUDE, span=8,
                               delay=0.3, freq=2000.0)

    # Draw the phase walk from its own generator, so the data and noise stay those of the seed
    if linewidth > 0:
        walk = np.random.default_rng(seed + 1000).normal(size=count) * channel.phase_noise_sigma(linewidth)
        wave = wave * np.exp(1j * np.cumsum(walk))
    sigma2 = AMPLITUDE ** 2 * SAMPLE_RATE / baud / 10 ** (esn0 / 10)
    noise = np.sqrt(sigma2 / 2) * (rng.normal(size=count) + 1j * rng.normal(size=count))
    wave = wave + np.convolve(noise, channel.noise_filter(1.5 * baud), mode="same")
    re, im = signal.quantize(wave)
    return np.stack([re] * build.npol), np.stack([im] * build.npol), symbols


def error_db(bit, flt, first):
    """Error power of a bit-true stage against the floating-point one, relative to its signal power."""
    size = min(bit.size, flt.size)
    bit, flt = bit[first:size], flt[first:size]
    return 10 * np.log10(np.mean(np.abs(bit - flt) ** 2) / np.mean(np.abs(flt) ** 2))


def mer_db(z, d):
    return 10 * np.log10(np.mean(np.abs(d) ** 2) / np.mean(np.abs(z - d) ** 2))


def symbol_gain(z, symbols, first):
    """Complex gain of z[first:] against the transmitted symbols, at the symbol offset that fits best."""
    best = None
    for offset in range(-64, 64):
        index = np.arange(first, z.size) + offset
        if index.min() < 0 or index.max() >= symbols.size:
            continue
        sent = symbols[index]
        gain = np.vdot(sent, z[first:]) / np.vdot(sent, sent)
        residual = np.mean(np.abs(z[first:] - gain * sent) ** 2)
        if best is None or residual < best[0]:
            best = (residual, gain)
    return best[1]


def detrended_std(values):
    """Standard deviation around a straight line fitted over the same span."""
    index = np.arange(values.size)
    return float(np.std(values - np.polyval(np.polyfit(index, values, 1), index)))


def budget(label, build_name, baud, order, esn0, nsym, front, seed):
    build = Build(build_name)
    cfg = run_cfg(build, baud, order=order)
    cfg["front"].update(front)
    taps = centre_taps(build)
    re, im, symbols = stimulus(build, baud, order, esn0, nsym, seed)
    valid = np.ones_like(re, bool)
    bit = chain.run(re, im, valid, cfg, taps, build=build_name)
    flt = floatchain.run(re, im, valid, cfg, taps, build=build_name, switch_cycle=bit["switch_cycle"])

    # Compare the stages of polarization H over the second half of the run
    front_bit = bit["front"][0]["y_re"] + 1j * bit["front"][0]["y_im"]
    farrow_bit = bit["timing"]["z_re"][0] + 1j * bit["timing"]["z_im"][0]
    filter_bit = bit["feq"]["y_re"][0] + 1j * bit["feq"]["y_im"][0]
    z = bit["carrier"]["z_re"][0] + 1j * bit["carrier"]["z_im"][0]
    d = bit["carrier"]["d_re"][0] + 1j * bit["carrier"]["d_im"][0]
    half_sym = z.size // 2
    row = {
        "case": label,
        "front": error_db(front_bit, flt["front"][0], front_bit.size // 2),
        "farrow": error_db(farrow_bit, flt["timing"]["z"][0], farrow_bit.size // 2),
        "filter": error_db(filter_bit, flt["y"][0], half_sym),
        "rotator": error_db(z, flt["z"][0], half_sym),
        "mer_bit": mer_db(z[half_sym:], d[half_sym:]),
        "mer_float": mer_db(flt["z"][0][half_sym:], flt["d"][0][half_sym:]),
    }

    # Take the AGC output power and the carrier phase against the transmitted symbols
    target = cfg["front"]["agc_target"]
    row["power"] = 10 * np.log10(np.mean(np.abs(front_bit[front_bit.size // 2:]) ** 2) / target)
    phase = float(np.angle(symbol_gain(z, symbols, half_sym)))
    row["phase_offset"] = phase - np.pi / 2 * round(phase / (np.pi / 2))

    # Take the timing jitter from the on-time strobe instants, in symbols
    timing = bit["timing"]
    on_time = timing["last"] == 1
    instants = timing["wrap_sample"][on_time] - timing["mu"][on_time] / 2.0 ** 16
    instants = instants[instants.size // 2:]
    row["timing_jitter"] = detrended_std(instants) * baud / SAMPLE_RATE

    # Take the carrier phase jitter around the tracked offset, in radians
    phase = np.unwrap(bit["carrier"]["phi"][0][half_sym:] * 2 * np.pi / 2 ** 24)
    row["phase_jitter"] = detrended_std(phase)
    return row


def phase_detector_curve(order, esn0, seed):
    """Mean decision-directed phase detector output against a fixed rotation, over the full
    constellation with Gaussian noise at Es/N0, relative to the signal power."""
    rng = np.random.default_rng(seed)
    levels = (2 * np.arange(2 << order) + 1 - (2 << order)).astype(float)
    grid = (levels[:, None] + 1j * levels[None, :]).ravel() * LEVEL_A[order]
    power = np.mean(np.abs(grid) ** 2)
    sent = np.tile(grid, 8)
    sigma = np.sqrt(power / 10 ** (esn0 / 10) / 2)
    sent = sent + sigma * (rng.normal(size=sent.size) + 1j * rng.normal(size=sent.size))
    rows = []
    for theta in np.arange(0.0, 0.0601, 0.005):
        z = sent * np.exp(1j * theta)
        d = floatchain.decide(z.real, order) + 1j * floatchain.decide(z.imag, order)
        e = z - d
        detector = np.mean(e.real * d.imag - e.imag * d.real) / power
        rows.append((theta, detector, mer_db(z, d)))
    return rows


# Loss budget of the floating-point chain

LADDER_FRONT = {"dc_shift": 12, "agc_win": 8, "agc_step": 10}
LADDER_ADAPT = {"mode": 4, "step_dd": (1, 18)}
LADDER_DFE = {"mode_dd": dfe.HARD, "step_hard": (1, 16)}
EQ_DD = 4

# Tracking values at 4096-QAM, committed after the acquisition values of the tests

TRACKING_FRONT = {"agc_win": 10, "agc_step": 12, "iq_step": 14, "dc_shift": 15}
TRACKING_ADAPT = {"mode": EQ_DD, "step_track": (1, 18), "decim_m1": 0}
TRACKING_DFE = {"mode_track": dfe.HARD, "step_track": (1, 18)}
TIMING_STEPS = (3000, 6000, 9000)
TRACK_FROM = 12000
TRACKING_SYMBOLS = 36000
LINEWIDTH = 22.0


def timing_step(step):
    """Timing gains narrowed by 2^step from the case gains, ki quartered for every halving of kp."""
    return {"timing": {"kp": (1, step), "ki": (1, 10 + 2 * step)}}


def tracking_changes(parts, extra=()):
    """(symbol, change) commits of the tracking values named in parts, after the weighted DD detector
    is turned off at symbol 3,000 as the tests do, with the (symbol, change) pairs of extra on top."""
    changes = {symbol: dict(change) for symbol, change in TRACKING_SCHEDULE}

    def add(symbol, change):
        changes[symbol] = chain._merge(changes[symbol], change) if symbol in changes else change

    if "front" in parts:
        add(TIMING_STEPS[0], {"front": TRACKING_FRONT})
    if "timing" in parts:
        for step, symbol in enumerate(TIMING_STEPS, 1):
            add(symbol, timing_step(step))
    if "adapt" in parts:
        add(TRACK_FROM, {"adapt": TRACKING_ADAPT})
    if "dfe" in parts:
        add(TRACK_FROM, {"dfe": TRACKING_DFE})
    for symbol, change in extra:
        add(symbol, change)
    return sorted(changes.items())


def exact_taps(build):
    """Matched filter taps of centre_taps before rounding, in Q2.15."""
    taps = np.zeros((build.npath, build.ntaps), complex)
    k = np.arange(build.ntaps)
    matched = 0.5 * channel.rrc((k - build.ntaps // 2) / 2.0) * 2 ** 15
    taps[0] = matched
    if build.npath > 1:
        taps[3] = matched
    return taps


def quantize16(values):
    """Round to the 16-bit data of the bit-true chain."""
    return np.clip(np.floor(values.real + 0.5), -32768, 32767) + 1j * np.clip(np.floor(values.imag + 0.5), -32768,
                                                                                32767)


def align(y, symbols, first):
    """Offset of the transmitted symbols that fits y[first:] best."""
    best = None
    for offset in range(-64, 64):
        index = np.arange(first, y.size) + offset
        if index.min() < 0 or index.max() >= symbols.size:
            continue
        residual = abs(np.vdot(symbols[index], y[first:]))
        if best is None or residual > best[0]:
            best = (residual, offset)
    return best[1]


def genie(y, symbols, order):
    """Gain, phase ramp and transmitted points that map y onto the grid, fitted over the second half."""
    first = y.size // 2
    offset = align(y, symbols, first)
    index = np.arange(y.size) + offset
    sent = np.where((index >= 0) & (index < symbols.size), symbols[np.clip(index, 0, symbols.size - 1)], 0)
    sent = sent * np.sqrt(qam.mean_energy(order))

    # Fit the phase ramp to blocks of 100 symbols, because the inner points alone give no angle
    block = 100
    count = (y.size - first) // block
    products = (y[first:first + count * block] * np.conj(sent[first:first + count * block])).reshape(count, block)
    centres = first + block * np.arange(count) + (block - 1) / 2
    line = np.polyfit(centres, np.unwrap(np.angle(products.sum(axis=1))), 1)
    turned = y[first:] * np.exp(-1j * np.polyval(line, np.arange(first, y.size)))
    gain = np.vdot(sent[first:], turned).real / np.vdot(sent[first:], sent[first:]).real
    return gain, np.polyval(line, np.arange(y.size)), sent


def ladder_mer(z, d):
    half = z.size // 2
    return mer_db(z[half:], d[half:])


class Ladder:
    """Floating-point receiver of the 4096-QAM case that takes one impairment at a time."""

    def __init__(self, seed, tracked=False, nsym=12000, order=5, baud=110e6, esn0=42.0, linewidth=0.0):
        self.build = Build("large")
        self.spec = get_build("large")
        self.order = order
        self.baud = baud
        self.tracked = tracked
        cfg = run_cfg(self.build, baud, order=order)
        if tracked:
            cfg = chain._merge(cfg, ACQUIRE_4096)
            self.changes = tracking_changes(("front", "timing"))
        else:
            cfg["front"].update(LADDER_FRONT)
            self.changes = []

        # Committed sets by symbol, the tracking values included
        self.sets = [(0, cfg)]
        for symbol, change in self.changes:
            self.sets.append((symbol, chain._merge(self.sets[-1][1], change)))
        self.cfg = cfg
        self.re, self.im, self.symbols = stimulus(self.build, baud, order, esn0, nsym, seed, linewidth)
        self.valid = np.ones_like(self.re, bool)

    def sample_sets(self, unit, **fields):
        """Settings of a sample-rate unit by sample, near the symbols of the committed sets."""
        return [(int(symbol * SAMPLE_RATE / self.baud), dict(full[unit], **fields)) for symbol, full in self.sets]

    def front(self, gain=None, loops=(), data16=False):
        """Front end with the fixed gain, or the AGC loop where gain is None, and the loops named in
        loops ('dc', 'iq') as the case sets them."""
        cfg = self.sample_sets("front")
        for _, fields in cfg:
            for name in ("dc", "iq"):
                fields[f"{name}_en"] = fields[f"{name}_en"] if name in loops else 0
        out = np.array([floatchain.run_front(self.re[p], self.im[p], self.valid[p], cfg, gain=gain)
                        for p in range(self.spec.npol)])
        return quantize16(out) if data16 else out

    def filter(self, fronts, start, loop=False, taps=None, data16=False):
        x = np.concatenate([np.zeros((self.spec.npol, timing.FRONT_TO_TIMING), complex), fronts], axis=1)
        cfg = self.sample_sets("timing", loop_en=int(loop))
        tim = floatchain.run_timing(x, cfg, self.spec, start=0.0 if loop else start % 0.5)

        # Skip one strobe from half a symbol on, so the strobe phase covers a whole symbol
        skip = 0 if loop else int(start % 1.0 >= 0.5)
        z = tim["z"][:, skip:]
        z = quantize16(z) if data16 else z
        last = tim["last"][skip:]
        nsym = last.size // 2
        segments = exact_taps(self.build) if taps is None else [(0, taps)]
        y = floatchain.run_feq(z, last[: 2 * nsym], segments, self.spec)
        return quantize16(y) if data16 else y

    def carrier(self, y, phase=None, quantize=()):
        commits = {symbol: full for symbol, full in self.sets[1:]}
        return floatchain.run_carrier(y, self.cfg, commits, phase=phase, quantize=quantize, build=self.spec)

    def genie_mer(self, y):
        """MER against the transmitted points, which stays smooth where decisions fail."""
        gain, phase, sent = genie(y[0], self.symbols, self.order)
        return ladder_mer(y[0] * np.exp(-1j * phase) / gain, sent)

    def best_start(self, fronts):
        """Strobe phase with the highest MER, from a coarse and a fine scan and a golden-section search.

        Near the best phase the MER falls by several dB for 1 % of a symbol, so the scan narrows in
        three steps.
        """
        def score(start):
            return self.genie_mer(self.filter(fronts, start % 1.0))

        centre = 0.0
        for width in (1.0, 1 / 8):
            grid = centre + width * (np.arange(16) / 16 - 0.5)
            centre = grid[int(np.argmax([score(s) for s in grid]))]
        low, high = centre - 1 / 128, centre + 1 / 128
        ratio = (np.sqrt(5) - 1) / 2
        a, b = high - ratio * (high - low), low + ratio * (high - low)
        fa, fb = score(a), score(b)
        for _ in range(10):
            if fa > fb:
                high, b, fb = b, a, fa
                a = high - ratio * (high - low)
                fa = score(a)
            else:
                low, a, fa = a, b, fb
                b = low + ratio * (high - low)
                fb = score(b)
        return ((a + b) / 2) % 1.0

    def rows(self, report, start=None):
        """(label, MER) after each added impairment, polarization H over the second half, and the
        strobe phase of the ideal receiver, searched for unless start gives it."""
        rows = []

        def add(label, z, d):
            rows.append((label, ladder_mer(z[0], d[0])))
            report(f"{label}: {rows[-1][1]:.2f} dB")

        # Ideal receiver: the power, the strobe phase and the carrier phase known
        fronts = self.front(gain=1.0)
        if start is None:
            report("searching the strobe phase")
            start = self.best_start(fronts)
        report(f"strobe phase {start:.4f} symbols")
        gain, _, _ = genie(self.filter(fronts, start)[0], self.symbols, self.order)
        gain = 1 / gain
        fronts = self.front(gain=gain)
        y = self.filter(fronts, start)
        _, phase, _ = genie(y[0], self.symbols, self.order)
        phases = np.stack([-phase] * self.spec.npol)
        loop = self.carrier(y, phase=phases)
        add("Ideal receiver", loop["z"], loop["d"])

        # Fixed-point arithmetic
        taps = centre_taps(self.build)
        y = self.filter(fronts, start, taps=taps)
        loop = self.carrier(y, phase=phases)
        add("Taps at 18 bits", loop["z"], loop["d"])
        y = self.filter(quantize16(fronts), start, taps=taps, data16=True)
        loop = self.carrier(y, phase=phases)
        add("Data at 16 bits", loop["z"], loop["d"])
        loop = self.carrier(y, phase=phases, quantize=("table", "rotator"))
        add("Sine table and rotator", loop["z"], loop["d"])

        # Loops, one at a time
        loop = self.carrier(y, quantize=("table", "rotator"))
        add("Carrier loop", loop["z"], loop["d"])
        quantize = ("table", "rotator", "detector")
        loop = self.carrier(y, quantize=quantize)
        add("Detector rounding", loop["z"], loop["d"])
        for label, loops, agc in (("DC notch", ("dc",), gain), ("IQ correction", ("dc", "iq"), gain),
                                  ("AGC loop", ("dc", "iq"), None)):
            fronts = self.front(gain=agc, loops=loops, data16=True)
            loop = self.carrier(self.filter(fronts, start, taps=taps, data16=True), quantize=quantize)
            add(label, loop["z"], loop["d"])
        loop = self.carrier(self.filter(fronts, start, loop=True, taps=taps, data16=True), quantize=quantize)
        add("Timing loop", loop["z"], loop["d"])

        # Adaptation and then the section from the same taps, as differences of the whole chain
        fixed = self.chain(taps)
        previous = ladder_mer(fixed["z"][0], fixed["d"][0])
        for label, parts in (("DD-LMS adaptation", ("adapt",)), ("Decision feedback, HARD", ("adapt", "dfe"))):
            result = self.chain(taps, parts)
            mer = ladder_mer(result["z"][0], result["d"][0])
            rows.append((label, rows[-1][1] - (previous - mer)))
            report(f"{label}: {rows[-1][1]:.2f} dB ({previous - mer:+.2f} dB against the row above)")
            previous = mer
        return rows, start

    def chain(self, taps, parts=()):
        """Floating-point chain with the loops of the column, and DD-LMS ('adapt') and the section in HARD
        mode ('dfe') when parts names them: in tracking from TRACK_FROM with the tracking values, or
        from the start with LADDER_ADAPT and LADDER_DFE."""
        if self.tracked:
            changes = tracking_changes(("front", "timing") + tuple(parts))
            actions = [("commit", symbol, change) for symbol, change in changes]
            return floatchain.run(self.re, self.im, self.valid, self.cfg, taps, actions=actions,
                                  track_from=TRACK_FROM if parts else None)
        cfg = self.cfg
        if "adapt" in parts:
            cfg = chain._merge(cfg, {"adapt": LADDER_ADAPT})
        if "dfe" in parts:
            cfg = chain._merge(cfg, {"dfe": LADDER_DFE})
        return floatchain.run(self.re, self.im, self.valid, cfg, taps)


# Timing loop bandwidth

BANDWIDTH_SYMBOLS = 36000
NARROW_FROM = 3000
NARROW_EVERY = 3000
BANDWIDTH_STEPS = 4


def narrowed_gains(step):
    """Timing gains narrowed by 2^step from the case gains, ki quartered for every halving of kp, so the
    damping stays the same."""
    return {"kp": (1, step), "ki": (1, 10 + 2 * step)}


def gardner_errors(z):
    """Gardner detector output of every pair after the first, summed over the polarizations."""
    mid, on = z[:, 0:-1:2], z[:, 1::2]
    count = min(mid.shape[1], on.shape[1])
    mid, on = mid[:, 1:count], on[:, :count]
    return np.sum(((on[:, :-1] - on[:, 1:]) * np.conj(mid)).real, axis=0)


class Bandwidth:
    """Floating-point timing loop of the 4096-QAM case, narrowed after acquisition, with the front-end gain
    fixed, no DC notch or IQ correction, the matched-filter taps and the carrier phase fitted."""

    def __init__(self, seed, start):
        self.ladder = Ladder(seed, nsym=BANDWIDTH_SYMBOLS)
        self.start = start
        fronts = self.ladder.front(gain=1.0)
        gain, _, _ = genie(self.ladder.filter(fronts, start)[0], self.ladder.symbols, self.ladder.order)
        self.fronts = self.ladder.front(gain=1 / gain)
        self.padded = np.concatenate([np.zeros((self.ladder.spec.npol, timing.FRONT_TO_TIMING), complex),
                                      self.fronts], axis=1)
        self.base = dict(self.ladder.cfg["timing"], loop_en=1)

    def slope(self, offset=0.02):
        """Mean detector output per symbol of timing offset, from the open loop on either side of the best
        strobe phase."""
        means = []
        for shift in (-offset, offset):
            phase = self.start + shift
            tim = floatchain.run_timing(self.padded, dict(self.base, loop_en=0), self.ladder.spec,
                                        start=phase % 0.5)
            means.append(np.mean(gardner_errors(tim["z"][:, int(phase % 1.0 >= 0.5):])))
        return abs(means[1] - means[0]) / (2 * offset)

    def noise_bandwidth(self, gains, slope):
        """Loop noise bandwidth times the symbol period of the linearized PI loop."""
        inc = self.base["inc"]
        (kp_mant, kp_shift), (ki_mant, ki_shift) = gains["kp"], gains["ki"]
        proportional = kp_mant * 2.0 ** -kp_shift * slope / inc
        integral = ki_mant * 2.0 ** -ki_shift * slope / inc
        return (proportional + integral / proportional) / 4

    def run(self, schedule):
        """(MER, timing jitter in symbols) over the second half, for a list of (symbol, gains)."""
        baud = self.ladder.baud
        cfg = [(int(symbol * SAMPLE_RATE / baud), dict(self.base, **gains)) for symbol, gains in schedule]
        tim = floatchain.run_timing(self.padded, cfg, self.ladder.spec)
        nsym = tim["last"].size // 2
        y = floatchain.run_feq(tim["z"], tim["last"][: 2 * nsym], exact_taps(self.ladder.build), self.ladder.spec)
        instants = tim["instant"][tim["last"] == 1]
        jitter = detrended_std(instants[instants.size // 2:]) * baud / SAMPLE_RATE
        return self.ladder.genie_mer(y), jitter


def bandwidth_rows(seed, start, report):
    """MER and timing jitter against the loop bandwidth, narrowed one step every NARROW_EVERY symbols and
    in a single step at NARROW_FROM."""
    study = Bandwidth(seed, start)
    slope = study.slope()
    report(f"detector slope {slope:.4g} per symbol")
    rows = []
    for step in range(BANDWIDTH_STEPS + 1):
        gains = narrowed_gains(step)
        stepped = [(0, narrowed_gains(0))] + [(NARROW_FROM + NARROW_EVERY * (k - 1), narrowed_gains(k))
                                              for k in range(1, step + 1)]
        row = {"step": step, "gains": gains, "bandwidth": study.noise_bandwidth(gains, slope)}
        row["stepped"] = study.run(stepped)
        report(f"kp 2^-{step}: in steps, MER {row['stepped'][0]:.2f} dB, jitter {row['stepped'][1] * 100:.3f} %")
        if step > 1:
            row["once"] = study.run([(0, narrowed_gains(0)), (NARROW_FROM, gains)])
            report(f"kp 2^-{step}: at once, MER {row['once'][0]:.2f} dB, jitter {row['once'][1] * 100:.3f} %")
        else:
            row["once"] = row["stepped"]
        rows.append(row)
    return rows


def bandwidth_table(args, start=None):
    """Print the floating-point MER of the 4096-QAM case against the timing loop bandwidth."""
    def report(text):
        print(f"[accuracy] timing loop: {text}", file=sys.stderr, flush=True)

    if start is None:
        report("searching the strobe phase")
        start = Ladder(args.seed).best_start(Ladder(args.seed).front(gain=1.0))
    rows = bandwidth_rows(args.seed, start, report)
    print("| kp | ki | Noise bandwidth | Jitter, in steps | MER, in steps | Jitter, at once | MER, at once |")
    print("|---|---|---|---|---|---|---|")
    for row in rows:
        (kp_mant, kp_shift), (ki_mant, ki_shift) = row["gains"]["kp"], row["gains"]["ki"]
        print(f"| {kp_mant}/2^{kp_shift} | {ki_mant}/2^{ki_shift} | {row['bandwidth']:.2e} | "
              f"{row['stepped'][1] * 100:.3f} % | {row['stepped'][0]:.2f} dB | {row['once'][1] * 100:.3f} % | "
              f"{row['once'][0]:.2f} dB |", flush=True)


# Tracking loops of the block

TRACK_SYMBOLS = 24000
TRACK_FROM = 3000
TRACK_VARIANTS = [
    ("Tracking flag low", None, {}),
    ("Tracking flag high, reset values", TRACK_FROM, {}),
    ("Tracking AGC step only", TRACK_FROM, {"timing": {"narrow_steps": 0}}),
    ("Timing narrowing only", TRACK_FROM, {"front": {"agc_step_track": ACQUIRE_4096["front"]["agc_step"]}}),
]


def flag_table(args):
    """Print the bit-true MER of the 4096-QAM case with the tracking flag raised after acquisition, as the
    sequencer raises it in LOCKED, with the reset values of FRONT_TRACK and the narrowing registers."""
    build = Build("large")
    baud = 110e6
    cfg = chain._merge(run_cfg(build, baud, order=5), ACQUIRE_4096)
    taps = centre_taps(build)
    re, im, _ = stimulus(build, baud, 5, 42.0, TRACK_SYMBOLS, args.seed)
    valid = np.ones_like(re, bool)
    actions = [("commit", symbol, change) for symbol, change in TRACKING_SCHEDULE]
    print("| Run | MER bit-true H | MER bit-true V |")
    print("|---|---|---|")
    for label, first, change in TRACK_VARIANTS:
        print(f"[accuracy] tracking loops: {label}", file=sys.stderr, flush=True)
        track = [] if first is None else [(int(first * SAMPLE_RATE / baud), True)]
        bit = chain.run(re, im, valid, chain._merge(cfg, change), taps, actions=actions, track=track)
        z = bit["carrier"]["z_re"] + 1j * bit["carrier"]["z_im"]
        d = bit["carrier"]["d_re"] + 1j * bit["carrier"]["d_im"]
        half = z.shape[1] // 2
        mer = [mer_db(z[pol, half:], d[pol, half:]) for pol in range(build.npol)]
        print(f"| {label} | {mer[0]:.2f} dB | {mer[1]:.2f} dB |", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--phase-curve", action="store_true",
                        help="print the carrier phase detector curve at 4096-QAM and 42 dB instead")
    parser.add_argument("--case", default="", help="run only the cases whose label contains this text")
    parser.add_argument("--ladder", action="store_true",
                        help="print only the loss budget of the floating-point chain at 4096-QAM and 42 dB")
    parser.add_argument("--bandwidth", action="store_true",
                        help="print only the floating-point MER at 4096-QAM against the timing loop bandwidth")
    parser.add_argument("--tracking", action="store_true",
                        help="print only the floating-point MER at 4096-QAM as the tracking values are added")
    parser.add_argument("--variants", action="store_true",
                        help="print only the floating-point MER at 4096-QAM with one tracking value changed at a time")
    parser.add_argument("--order-switch", action="store_true",
                        help="print only the slicer MSE around the switch from QPSK to 4096-QAM with the section HARD")
    parser.add_argument("--bit-true-tracking", action="store_true",
                        help="print only the bit-true and floating-point MER at 4096-QAM with every tracking value")
    parser.add_argument("--linewidth", type=float, default=0.0,
                        help="Wiener linewidth in Hz of the --bit-true-tracking stimulus")
    parser.add_argument("--flag", action="store_true",
                        help="print only the bit-true MER at 4096-QAM with the tracking AGC step and timing narrowing")
    parser.add_argument("--lane-widths", action="store_true",
                        help="print only the bit-true MER at 4096-QAM and the DD-LMS convergence at 256-QAM with "
                             "narrower update lanes (--case selects rows by label)")
    parser.add_argument("--lane-step", type=int, default=None,
                        help="shift of the equalizer tracking step in the --lane-widths runs at 4096-QAM "
                             "(mantissa 1, the shift of TRACKING_ADAPT when not given)")
    parser.add_argument("--jobs", type=int, default=1, help="processes of the --lane-widths runs")
    parser.add_argument("--start", type=float, default=None,
                        help="strobe phase of the ideal receiver in symbols, searched for when not given")
    args = parser.parse_args()
    if args.phase_curve:
        print("| Rotation | Detector output | MER |")
        print("|---|---|---|")
        for theta, detector, mer in phase_detector_curve(5, 42.0, args.seed):
            print(f"| {theta * 1000:.0f} mrad | {detector:+.5f} | {mer:.1f} dB |", flush=True)
        return
    if args.bandwidth:
        bandwidth_table(args, args.start)
        return
    if args.tracking:
        tracking_table(args)
        return
    if args.variants:
        variants_table(args)
        return
    if args.order_switch:
        switch_table(args)
        return
    if args.bit_true_tracking:
        tracking_bit_true(args)
        return
    if args.flag:
        flag_table(args)
        return
    if args.lane_widths:
        lane_table(args)
        return
    if not args.ladder:
        error_budget(args)
    if not args.case:
        start = loss_budget(args)
        if not args.ladder:
            bandwidth_table(args, start)
            tracking_table(args)
            flag_table(args)


def loss_budget(args):
    """Print the MER of the floating-point receiver with one impairment added per row."""
    columns = []
    start = None
    for tracked in (False, True):
        name = "tracking values" if tracked else "case settings"
        nsym = TRACKING_SYMBOLS if tracked else 12000
        rows, start = Ladder(args.seed, tracked, nsym=nsym).rows(
            lambda text: print(f"[accuracy] {name}: {text}", file=sys.stderr, flush=True), start)
        columns.append(rows)
    print("| Receiver | MER, case settings | Cost | MER, tracking values | Cost |")
    print("|---|---|---|---|---|")
    for index, label in enumerate(label for label, _ in columns[0]):
        cells = []
        for rows in columns:
            previous = rows[max(index - 1, 0)][1]
            cells.append(f"{rows[index][1]:.2f} dB | {previous - rows[index][1]:+.2f} dB")
        print(f"| {label} | {' | '.join(cells)} |", flush=True)
    return start


# Tracking values

TRACKING_ROWS = [
    ("Acquisition values of the tests", (), 0.0),
    ("AGC, IQ and DC tracking", ("front",), 0.0),
    ("Timing loop narrowed in three steps", ("front", "timing"), 0.0),
    ("DD-LMS tracking", ("front", "timing", "adapt"), 0.0),
    ("Decision feedback, HARD", ("front", "timing", "adapt", "dfe"), 0.0),
    (f"Wiener phase noise, {LINEWIDTH:g} Hz", ("front", "timing", "adapt", "dfe"), LINEWIDTH),
]


def tracking_mer(seed, parts, linewidth, extra=(), nsym=TRACKING_SYMBOLS):
    """Floating-point MER of H at 4096-QAM with the tracking values in parts, over the last third of a run
    of TRACKING_SYMBOLS, or over the second half of a shorter one."""
    ladder = Ladder(seed, tracked=True, nsym=nsym, linewidth=linewidth)
    actions = [("commit", symbol, change) for symbol, change in tracking_changes(parts, extra)]
    track = TRACK_FROM if {"adapt", "dfe"} & set(parts) else None
    result = floatchain.run(ladder.re, ladder.im, ladder.valid, ladder.cfg, centre_taps(ladder.build),
                            actions=actions, track_from=track)
    first = 2 * nsym // 3 if nsym >= TRACKING_SYMBOLS else nsym // 2
    return mer_db(result["z"][0][first:], result["d"][0][first:])


def tracking_table(args):
    """Print the floating-point MER at 4096-QAM as the tracking values are added one group at a time."""
    seeds = (args.seed, args.seed + 1)
    print(f"| Values | {' | '.join(f'MER, seed {seed}' for seed in seeds)} |")
    print(f"|---|{'---|' * len(seeds)}")
    for label, parts, linewidth in TRACKING_ROWS:
        cells = []
        for seed in seeds:
            mer = tracking_mer(seed, parts, linewidth)
            print(f"[accuracy] tracking: {label}, seed {seed}: {mer:.2f} dB", file=sys.stderr, flush=True)
            cells.append(f"{mer:.2f} dB")
        print(f"| {label} | {' | '.join(cells)} |", flush=True)


def tracking_run(seed, linewidth=0.0, lane_widths=None, step=None):
    """Stimulus, actions and taps of the bit-true tracking run at 4096-QAM, and the bit-true result.
    step replaces the equalizer tracking step (mant, shift).

    Without the sequencer the bit-true chain has no tracking flag, so DD-LMS and the section in DD mode
    run from TRACK_FROM with the tracking steps as their DD steps, which is the same arithmetic."""
    ladder = Ladder(seed, tracked=True, nsym=TRACKING_SYMBOLS, linewidth=linewidth)
    step = TRACKING_ADAPT["step_track"] if step is None else step
    dd = {"adapt": {"mode": EQ_DD, "step_dd": step, "decim_m1": TRACKING_ADAPT["decim_m1"]},
          "dfe": {"mode_dd": dfe.HARD, "step_hard": TRACKING_DFE["step_track"]}}
    changes = tracking_changes(("front", "timing"), [(TRACK_FROM, dd)])
    actions = [("commit", symbol, change) for symbol, change in changes]
    taps = centre_taps(ladder.build)
    bit = chain.run(ladder.re, ladder.im, ladder.valid, ladder.cfg, taps, actions=actions, lane_widths=lane_widths)
    return ladder, actions, taps, bit


def bit_true_mer(bit, pol, first):
    z = bit["carrier"]["z_re"][pol] + 1j * bit["carrier"]["z_im"][pol]
    d = bit["carrier"]["d_re"][pol] + 1j * bit["carrier"]["d_im"][pol]
    return mer_db(z[first:], d[first:])


def tracking_bit_true(args):
    """Print the bit-true and floating-point MER of H at 4096-QAM with every tracking value, over the last third."""
    print(f"[accuracy] bit-true chain with the tracking values, seed {args.seed}, linewidth {args.linewidth:g} Hz",
          file=sys.stderr, flush=True)
    ladder, actions, taps, bit = tracking_run(args.seed, args.linewidth)
    print(f"[accuracy] floating-point chain with the tracking values, seed {args.seed}", file=sys.stderr, flush=True)
    flt = floatchain.run(ladder.re, ladder.im, ladder.valid, ladder.cfg, taps, actions=actions,
                         switch_cycle=bit["switch_cycle"])
    first = 2 * TRACKING_SYMBOLS // 3
    print("| Polarization | MER bit-true | MER floating point | Difference |")
    print("|---|---|---|---|")
    for pol in range(ladder.spec.npol):
        mer_bit = bit_true_mer(bit, pol, first)
        mer_float = mer_db(flt["z"][pol][first:], flt["d"][pol][first:])
        print(f"| {'HV'[pol]} | {mer_bit:.2f} dB | {mer_float:.2f} dB | {mer_bit - mer_float:+.2f} dB |", flush=True)


# Alternatives to single tracking values, each with every other value kept
ALL_PARTS = ("front", "timing", "adapt", "dfe")
TRACKING_VARIANTS = [
    ("Equalizer tracking step 2^-20", 0.0, [(TRACK_FROM, {"adapt": {"step_track": (1, 20)}})], TRACKING_SYMBOLS),
    ("Equalizer tracking step 2^-22", 0.0, [(TRACK_FROM, {"adapt": {"step_track": (1, 22)}})], TRACKING_SYMBOLS),
    ("Section tracking step 2^-16", 0.0, [(TRACK_FROM, {"dfe": {"step_track": (1, 16)}})], TRACKING_SYMBOLS),
    ("Section tracking step 2^-20", 0.0, [(TRACK_FROM, {"dfe": {"step_track": (1, 20)}})], TRACKING_SYMBOLS),
    ("Carrier kp 1, ki 13/2048 from symbol 12,000", 0.0,
     [(TRACK_FROM, {"carrier": {"kp": (1, 0), "ki": (13, 11)}})], TRACKING_SYMBOLS),
    (f"Carrier kp 1, ki 13/2048 from symbol 12,000, {LINEWIDTH:g} Hz", LINEWIDTH,
     [(TRACK_FROM, {"carrier": {"kp": (1, 0), "ki": (13, 11)}})], TRACKING_SYMBOLS),
    (f"Carrier kp 12/4, ki 10/128 from symbol 12,000, {LINEWIDTH:g} Hz", LINEWIDTH,
     [(TRACK_FROM, {"carrier": {"kp": (12, 2), "ki": (10, 7)}})], TRACKING_SYMBOLS),
    ("Run of 12,000 symbols, MER over the second half", 0.0, [], 12000),
]


def variants_table(args):
    """Print the floating-point MER at 4096-QAM with one tracking value changed at a time."""
    print(f"| Change | MER, seed {args.seed} |")
    print("|---|---|")
    for label, linewidth, extra, nsym in TRACKING_VARIANTS:
        mer = tracking_mer(args.seed, ALL_PARTS, linewidth, extra, nsym)
        print(f"[accuracy] variant: {label}: {mer:.2f} dB", file=sys.stderr, flush=True)
        print(f"| {label} | {mer:.2f} dB |", flush=True)


# Order switch with the feedback taps in place

SWITCH_SYMBOLS = 24000
SWITCH_RECEIVER = 8000
SWITCH_TRANSMITTER = 9000
SWITCH_ECHO = (5, -14.0, 60.0)


def switch_stimulus(seed, baud=110e6, esn0=42.0):
    """QPSK and then 4096-QAM from SWITCH_TRANSMITTER on, both at unit mean energy, through the echo of
    SWITCH_ECHO, with band-limited noise at Es/N0 of the direct path."""
    rng = np.random.default_rng(seed)
    count = int(SWITCH_SYMBOLS * SAMPLE_RATE / baud)
    _, low = signal.random_qam(SWITCH_SYMBOLS + 64, 0, rng)
    _, high = signal.random_qam(SWITCH_SYMBOLS + 64, 5, rng)
    sent = np.where(np.arange(low.size) < SWITCH_TRANSMITTER, low, high)
    delay, level, phase = SWITCH_ECHO
    received = sent.copy()
    received[delay:] += 10 ** (level / 20) * np.exp(1j * np.radians(phase)) * sent[:-delay]
    wave = signal.qam_waveform(received, baud, count, beta=0.2, pulse="rrc", rms=AMPLITUDE, span=8, delay=0.3,
                               freq=2000.0)
    sigma2 = AMPLITUDE ** 2 * SAMPLE_RATE / baud / 10 ** (esn0 / 10)
    noise = np.sqrt(sigma2 / 2) * (rng.normal(size=count) + 1j * rng.normal(size=count))
    wave = wave + np.convolve(noise, channel.noise_filter(1.5 * baud), mode="same")
    re, im = signal.quantize(wave)
    return np.stack([re] * 2), np.stack([im] * 2)


SWITCH_VARIANTS = ("front end kept", "front end moved", "every tracking value")


def switch_blocks(seed, variant, block=1000):
    """Slicer MSE of H per block from SWITCH_RECEIVER - 2,000 on, for the order switch of the decision-feedback
    tests in the floating-point chain: the QPSK loops of the tests, DD-LMS with the tracking flag from symbol
    3,000, the section HARD with the steps of the tests, and the order committed at SWITCH_RECEIVER. The
    variant keeps the front end, moves it to the tracking values and the order's energy with the order,
    or also narrows the timing loop in three steps 1,000 symbols apart and takes TRACKING_DFE."""
    build = Build("large")
    re, im = switch_stimulus(seed)
    cfg = run_cfg(build, 110e6, order=0)
    cfg["adapt"]["mode"] = EQ_DD
    cfg["dfe"] = dict(dfe.DEFAULT_CFG, mode_dd=dfe.HARD, mode_track=dfe.HARD, step_hard=(1, 13), step_track=(1, 15))
    change = {"slicer": {"order": 5}}
    actions = []
    if variant != SWITCH_VARIANTS[0]:
        change["front"] = dict(TRACKING_FRONT, agc_target=int(qam.mean_energy(5)))
    if variant == SWITCH_VARIANTS[2]:
        change["dfe"] = TRACKING_DFE
        actions = [("commit", SWITCH_RECEIVER + 1000 * step, timing_step(step)) for step in (1, 2, 3)]
    result = floatchain.run(re, im, np.ones_like(re, bool), cfg, centre_taps(build),
                            actions=[("commit", SWITCH_RECEIVER, change)] + actions, track_from=3000)
    error = np.abs(result["z"][0] - result["d"][0]) ** 2
    firsts = range(SWITCH_RECEIVER - 2000, error.size - block + 1, block)
    return [(first, float(np.mean(error[first:first + block]))) for first in firsts]


def switch_table(args):
    """Print the slicer MSE around the order switch to 4096-QAM for every variant."""
    columns = []
    for variant in SWITCH_VARIANTS:
        print(f"[accuracy] order switch: {variant}, seed {args.seed}", file=sys.stderr, flush=True)
        columns.append(switch_blocks(args.seed, variant))
    print(f"| First symbol | {' | '.join(f'Slicer MSE, {variant}' for variant in SWITCH_VARIANTS)} |")
    print(f"|---|{'---|' * len(SWITCH_VARIANTS)}")
    for rows in zip(*columns):
        print(f"| {rows[0][0]:,} | {' | '.join(f'{value:,.0f}' for _, value in rows)} |", flush=True)


# Update lane widths

LANE_FIELDS = (("eps", "Scaled error"), ("data", "Regressor"), ("product", "Gradient term"),
               ("fraction", "Accumulator fraction"))
LANE_CUTS = (1, 2, 3, 4)

# Cuts in bits of (error, regressor, gradient term, fraction) run together
LANE_COMBINATIONS = [(3, 4, 0, 4), (2, 4, 0, 4), (1, 4, 0, 4), (3, 4, 4, 4)]

# DD-LMS convergence at 256-QAM: a post-cursor of -30 dB at 60 degrees put into tap 38 of HH and VV,
# removed by DD-LMS from CONVERGE_FROM on
CONVERGE_ORDER = 3
CONVERGE_ESN0 = 36.0
CONVERGE_SYMBOLS = 24000
CONVERGE_FROM = 3000
CONVERGE_STEP = (1, 15)
CONVERGE_BUMP = (38, 0.03, 60.0)
CONVERGE_BLOCK = 500
CONVERGE_WINDOW = 2000
CONVERGE_MARGIN = 1.0


def lane_rows():
    """(label, LaneWidths) of the full-resolution lane, every single cut and the combinations."""
    full = adapt.LaneWidths(eps=18, data=16, product=27, fraction=adapt.EXTRA_BITS)
    rows = [("Full-resolution lane", full)]
    for field, label in LANE_FIELDS:
        for cut in LANE_CUTS:
            rows.append((f"{label} -{cut}", dataclasses.replace(full, **{field: getattr(full, field) - cut})))
    for cuts in LANE_COMBINATIONS:
        fields = {field: getattr(full, field) - cut for (field, _), cut in zip(LANE_FIELDS, cuts)}
        names = ", ".join(f"{label.lower()} -{cut}" for (_, label), cut in zip(LANE_FIELDS, cuts) if cut)
        rows.append((f"Together: {names}", dataclasses.replace(full, **fields)))
    return rows


def converge_run(seed, lane_widths):
    """MER of H at 256-QAM per block of CONVERGE_BLOCK symbols from CONVERGE_FROM, over the first
    CONVERGE_WINDOW symbols from there, and over the last third of the run."""
    build = Build("large")
    re, im, _ = stimulus(build, 110e6, CONVERGE_ORDER, CONVERGE_ESN0, CONVERGE_SYMBOLS, seed)
    front = {"front": {"agc_target": int(qam.mean_energy(CONVERGE_ORDER))}}
    cfg = chain._merge(run_cfg(build, 110e6, order=CONVERGE_ORDER), chain._merge(ACQUIRE_4096, front))
    dd = {"adapt": {"mode": EQ_DD, "step_dd": CONVERGE_STEP}}
    actions = [("commit", symbol, change) for symbol, change in
               tracking_changes(("front", "timing"), [(CONVERGE_FROM, dd)])]
    taps = centre_taps(build)
    index, level, angle = CONVERGE_BUMP
    bump = np.round(level * 2 ** 15 * np.exp(1j * np.radians(angle)))
    taps[0, index] += bump
    taps[3, index] += bump
    bit = chain.run(re, im, np.ones_like(re, bool), cfg, taps, actions=actions, lane_widths=lane_widths)
    z = bit["carrier"]["z_re"][0] + 1j * bit["carrier"]["z_im"][0]
    d = bit["carrier"]["d_re"][0] + 1j * bit["carrier"]["d_im"][0]
    blocks = [mer_db(z[first:first + CONVERGE_BLOCK], d[first:first + CONVERGE_BLOCK])
              for first in range(CONVERGE_FROM, z.size - CONVERGE_BLOCK + 1, CONVERGE_BLOCK)]
    window = slice(CONVERGE_FROM, CONVERGE_FROM + CONVERGE_WINDOW)
    return blocks, mer_db(z[window], d[window]), mer_db(z[2 * z.size // 3:], d[2 * z.size // 3:])


def lane_job(job):
    """One run of the lane study: ('track', seed) or ('converge', seed) with the widths."""
    kind, seed, label, widths, step = job
    if kind == "track":
        result = bit_true_mer(tracking_run(seed, lane_widths=widths, step=step)[3], 0, 2 * TRACKING_SYMBOLS // 3)
        print(f"[accuracy] lane widths: {label}, 4096-QAM seed {seed}: {result:.2f} dB", file=sys.stderr, flush=True)
    else:
        result = converge_run(seed, widths)
        print(f"[accuracy] lane widths: {label}, 256-QAM seed {seed}: {result[1]:.2f} dB, {result[2]:.2f} dB",
              file=sys.stderr, flush=True)
    return result


def settle_symbols(blocks, level):
    """Symbols after CONVERGE_FROM until the first block at or above level, None if none is."""
    for index, mer in enumerate(blocks):
        if mer >= level:
            return index * CONVERGE_BLOCK
    return None


def lane_table(args):
    """Print the bit-true MER at 4096-QAM and the DD-LMS convergence at 256-QAM for narrower update lanes."""
    seeds = (args.seed, args.seed + 1)
    rows = [row for row in lane_rows() if row[0] == "Full-resolution lane" or args.case in row[0]]
    step = TRACKING_ADAPT["step_track"] if args.lane_step is None else (1, args.lane_step)
    jobs = [(kind, seed, label, widths, step) for label, widths in rows for kind in ("track", "converge")
            for seed in (seeds if kind == "track" else seeds[:1])]
    print(f"[accuracy] lane widths: {len(jobs)} runs on {args.jobs} processes, 4096-QAM tracking step "
          f"{step[0]} x 2^-{step[1]}", file=sys.stderr, flush=True)
    with Pool(args.jobs) as pool:
        results = pool.map(lane_job, jobs, chunksize=1)
    found = {(job[0], job[1], job[2]): result for job, result in zip(jobs, results)}
    base = [found["track", seed, "Full-resolution lane"] for seed in seeds]
    level = found["converge", seeds[0], "Full-resolution lane"][2] - CONVERGE_MARGIN
    print(f"| Lane | {' | '.join(f'MER 4096-QAM, seed {seed}' for seed in seeds)} | Loss, mean | "
          f"MER 256-QAM, first {CONVERGE_WINDOW:,} | MER 256-QAM, last third | Symbols to {level:.2f} dB |")
    print(f"|---|{'---|' * len(seeds)}---|---|---|---|")
    for label, _ in rows:
        mers = [found["track", seed, label] for seed in seeds]
        loss = np.mean(base) - np.mean(mers)
        blocks, window, final = found["converge", seeds[0], label]
        settle = settle_symbols(blocks, level)
        cells = " | ".join(f"{mer:.2f} dB" for mer in mers)
        print(f"| {label} | {cells} | {loss:+.2f} dB | {window:.2f} dB | {final:.2f} dB | "
              f"{'not reached' if settle is None else f'{settle:,}'} |", flush=True)


def error_budget(args):
    """Print the bit-true stages against the floating-point chain for every case."""
    print("| Case | Front end | Farrow | Filter | Rotator | Timing jitter | Phase jitter | Output power | "
          "Phase offset | MER bit-true | MER floating point |")
    print("|---|---|---|---|---|---|---|---|---|---|---|")
    for label, build_name, baud, order, esn0, nsym, front in CASES:
        if args.case not in label:
            continue
        print(f"[accuracy] {label}: {nsym} symbols at Es/N0 {esn0:g} dB", file=sys.stderr, flush=True)
        r = budget(label, build_name, baud, order, esn0, nsym, front, args.seed)
        print(f"| {r['case']} | {r['front']:.1f} dB | {r['farrow']:.1f} dB | {r['filter']:.1f} dB | "
              f"{r['rotator']:.1f} dB | {r['timing_jitter'] * 100:.2f} % | {r['phase_jitter'] * 1000:.1f} mrad | "
              f"{r['power']:+.3f} dB | {r['phase_offset'] * 1000:+.1f} mrad | "
              f"{r['mer_bit']:.2f} dB | {r['mer_float']:.2f} dB |", flush=True)


if __name__ == "__main__":
    main()
