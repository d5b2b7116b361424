#!/usr/bin/env python3
"""Error budget of the chain against the floating-point chain, and the loss budget of the floating-point chain"""

import argparse
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))
from hd_model import chain, channel, floatchain, qam, signal, timing  # noqa: E402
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


def stimulus(build, baud, order, esn0, nsym, seed):
    """Shaped QAM with band-limited noise at Es/N0, the same waveform on every polarization."""
    rng = np.random.default_rng(seed)
    count = int(nsym * SAMPLE_RATE / baud)
    _, symbols = signal.random_qam(nsym + 64, order, rng)
    wave = signal.qam_waveform(symbols, baud, count, beta=0.2, pulse="rrc", rms=AMPLITUDE, span=8,
                               delay=0.3, freq=2000.0)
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
EQ_DD = 4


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

    def __init__(self, seed, tracked=False, nsym=12000, order=5, baud=110e6, esn0=42.0):
        self.build = Build("large")
        self.spec = get_build("large")
        self.order = order
        self.baud = baud
        cfg = run_cfg(self.build, baud, order=order)
        if tracked:
            cfg = chain._merge(cfg, ACQUIRE_4096)
        else:
            cfg["front"].update(LADDER_FRONT)

        # Committed sets by symbol, the tracking schedule's included
        self.sets = [(0, cfg)]
        for symbol, change in TRACKING_SCHEDULE if tracked else ():
            self.sets.append((symbol, chain._merge(self.sets[-1][1], change)))
        self.cfg = cfg
        self.re, self.im, self.symbols = stimulus(self.build, baud, order, esn0, nsym, seed)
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

        # Adaptation from the same taps, against the floating-point chain with fixed taps
        actions = [("commit", symbol, change) for symbol, change in TRACKING_SCHEDULE if len(self.sets) > 1]
        fixed = floatchain.run(self.re, self.im, self.valid, self.cfg, taps, actions=actions)
        cfg = chain._merge(self.cfg, {"adapt": LADDER_ADAPT})
        adaptive = floatchain.run(self.re, self.im, self.valid, cfg, taps, actions=actions)
        cost = ladder_mer(fixed["z"][0], fixed["d"][0]) - ladder_mer(adaptive["z"][0], adaptive["d"][0])
        rows.append(("DD-LMS adaptation", rows[-1][1] - cost))
        report(f"DD-LMS adaptation: {rows[-1][1]:.2f} dB ({cost:+.2f} dB against fixed taps)")
        return rows, start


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


def tracking_table(args):
    """Print the bit-true MER of the 4096-QAM case with the tracking flag raised after acquisition, as the
    sequencer raises it in LOCKED, with the reset values of AGC_TRACK and the narrowing registers."""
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
                        help="print only the bit-true MER at 4096-QAM with the tracking AGC step and timing narrowing")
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
    if not args.ladder:
        error_budget(args)
    if not args.case:
        start = loss_budget(args)
        if not args.ladder:
            bandwidth_table(args, start)


def loss_budget(args):
    """Print the MER of the floating-point receiver with one impairment added per row."""
    columns = []
    start = None
    for tracked in (False, True):
        name = "tracking schedule" if tracked else "case settings"
        rows, start = Ladder(args.seed, tracked).rows(
            lambda text: print(f"[accuracy] {name}: {text}", file=sys.stderr, flush=True), start)
        columns.append(rows)
    print("| Receiver | MER, case settings | Cost | MER, tracking schedule | Cost |")
    print("|---|---|---|---|---|")
    for index, label in enumerate(label for label, _ in columns[0]):
        cells = []
        for rows in columns:
            previous = rows[max(index - 1, 0)][1]
            cells.append(f"{rows[index][1]:.2f} dB | {previous - rows[index][1]:+.2f} dB")
        print(f"| {label} | {' | '.join(cells)} |", flush=True)
    return start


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
