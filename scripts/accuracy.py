#!/usr/bin/env python3
"""Error budget of the chain: bit-true stages against the floating-point chain on the same samples"""

import argparse
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))
from hd_model import chain, channel, floatchain, signal  # noqa: E402
from hd_model.params import LEVEL_A  # noqa: E402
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--phase-curve", action="store_true",
                        help="print the carrier phase detector curve at 4096-QAM and 42 dB instead")
    args = parser.parse_args()
    if args.phase_curve:
        print("| Rotation | Detector output | MER |")
        print("|---|---|---|")
        for theta, detector, mer in phase_detector_curve(5, 42.0, args.seed):
            print(f"| {theta * 1000:.0f} mrad | {detector:+.5f} | {mer:.1f} dB |", flush=True)
        return
    print("| Case | Front end | Farrow | Filter | Rotator | Timing jitter | Phase jitter | Output power | "
          "Phase offset | MER bit-true | MER floating point |")
    print("|---|---|---|---|---|---|---|---|---|---|---|")
    for label, build_name, baud, order, esn0, nsym, front in CASES:
        print(f"[accuracy] {label}: {nsym} symbols at Es/N0 {esn0:g} dB", file=sys.stderr, flush=True)
        r = budget(label, build_name, baud, order, esn0, nsym, front, args.seed)
        print(f"| {r['case']} | {r['front']:.1f} dB | {r['farrow']:.1f} dB | {r['filter']:.1f} dB | "
              f"{r['rotator']:.1f} dB | {r['timing_jitter'] * 100:.2f} % | {r['phase_jitter'] * 1000:.1f} mrad | "
              f"{r['power']:+.3f} dB | {r['phase_offset'] * 1000:+.1f} mrad | "
              f"{r['mer_bit']:.2f} dB | {r['mer_float']:.2f} dB |", flush=True)


if __name__ == "__main__":
    main()
