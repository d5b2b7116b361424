"""Test signal synthesis"""

import numpy as np

from . import qam

SAMPLE_RATE = 480e6


def rrc(beta, span, oversample):
    """Root-raised-cosine pulse on a time grid in symbols, unit energy per symbol."""
    t = np.arange(-span * oversample, span * oversample + 1) / oversample
    return rrc_at(t, beta)


def rrc_at(t, beta):
    t = np.asarray(t, float)
    out = np.empty_like(t)
    near_zero = np.abs(t) < 1e-9
    edge = np.abs(np.abs(4 * beta * t) - 1) < 1e-9
    regular = ~near_zero & ~edge
    tr = t[regular]
    out[regular] = (np.sin(np.pi * tr * (1 - beta)) + 4 * beta * tr * np.cos(np.pi * tr * (1 + beta))) / \
        (np.pi * tr * (1 - (4 * beta * tr) ** 2))
    out[near_zero] = 1 - beta + 4 * beta / np.pi
    out[edge] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta)) +
                                     (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    return out


def timing_increment(symbol_rate):
    """cfg.timing.inc for a symbol rate, twice the symbol rate over the sample rate."""
    return int(round(2 ** 32 * 2 * symbol_rate / SAMPLE_RATE))


def rc_at(t, beta):
    """Raised-cosine (Nyquist) pulse, zero at every other symbol instant."""
    t = np.asarray(t, float)
    denom = 1 - (2 * beta * t) ** 2
    edge = np.abs(denom) < 1e-9
    safe = np.where(edge, 1.0, denom)
    out = np.sinc(t) * np.cos(np.pi * beta * t) / safe
    return np.where(edge, np.pi / 4 * np.sinc(1 / (2 * beta)), out)


def qam_waveform(symbols, symbol_rate, nsamples, beta=0.2, delay=0.0, freq=0.0, phase=0.0, span=12,
                 rms=2048.0, noise_rms=0.0, rng=None, ppm=0.0, pulse="rc"):
    """Pulse-shaped complex baseband at 480 Msps from complex symbols.

    delay: timing offset in symbols; freq: carrier offset in Hz; ppm: sample clock offset;
    pulse: 'rc' (raised cosine, no ISI at the symbol instants) or 'rrc'.
    Symbols of unit mean energy give the complex RMS rms at the symbol instants.
    """
    symbols = np.asarray(symbols, complex)
    rate = symbol_rate * (1 + ppm * 1e-6)
    t = np.arange(nsamples) * rate / SAMPLE_RATE - delay
    wave = np.zeros(nsamples, complex)
    first = np.floor(t).astype(int)
    for offset in range(-span, span + 1):
        index = first + offset
        inside = (index >= 0) & (index < symbols.size)
        shape = rc_at if pulse == "rc" else rrc_at
        wave[inside] += symbols[index[inside]] * shape(t[inside] - index[inside], beta)
    wave *= rms
    wave *= np.exp(1j * (2 * np.pi * freq * np.arange(nsamples) / SAMPLE_RATE + phase))
    if noise_rms:
        rng = rng or np.random.default_rng(0)
        wave += noise_rms / np.sqrt(2) * (rng.normal(size=nsamples) + 1j * rng.normal(size=nsamples))
    return wave


def quantize(wave, width=14):
    """Round to integers and clamp to a signed width, returning (re, im)."""
    limit = (1 << (width - 1)) - 1
    re = np.clip(np.rint(wave.real), -limit - 1, limit).astype(np.int64)
    im = np.clip(np.rint(wave.imag), -limit - 1, limit).astype(np.int64)
    return re, im


def random_qam(count, order, rng):
    bits, re, im = qam.random_symbols(count, order, rng)
    return bits, (re + 1j * im) / np.sqrt(qam.mean_energy(order))
