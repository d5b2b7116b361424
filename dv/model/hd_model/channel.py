"""Channel descriptions for the top-level testbench"""

import numpy as np
from scipy import signal

SAMPLE_RATE = 480e6
ROLLOFF = 0.2
SPAN = 8
OVERSAMPLE = 64


def rrc(t, rolloff=ROLLOFF):
    """Root-raised-cosine pulse at times t in symbols, unit energy per symbol."""
    t = np.asarray(t, float)
    beta = rolloff
    out = np.empty_like(t)
    zero = np.isclose(t, 0.0)
    out[zero] = 1.0 - beta + 4.0 * beta / np.pi
    if beta > 0:
        edge = np.isclose(np.abs(t), 1.0 / (4.0 * beta))
    else:
        edge = np.zeros_like(zero)
    out[edge] = beta / np.sqrt(2.0) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                      + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    rest = ~(zero | edge)
    tr = t[rest]
    num = np.sin(np.pi * tr * (1 - beta)) + 4 * beta * tr * np.cos(np.pi * tr * (1 + beta))
    den = np.pi * tr * (1 - (4 * beta * tr) ** 2)
    out[rest] = num / den
    return out


def pulse_grid(span=SPAN, oversample=OVERSAMPLE):
    """Times of the transmitter pulse grid, in symbols."""
    return np.arange(-span * oversample, span * oversample + 1) / oversample


def rrc_pulse(rolloff=ROLLOFF, span=SPAN, oversample=OVERSAMPLE):
    return rrc(pulse_grid(span, oversample), rolloff).astype(complex)


def fractional_delay(delay, length=33, window="blackman"):
    """Windowed-sinc filter that delays by a fractional number of samples (plus length // 2)."""
    centre = length // 2
    n = np.arange(length)
    taps = np.sinc(n - centre - delay) * signal.get_window(window, length, fftbins=False)
    return taps / np.sum(taps)


def echo_profile(echoes, length=33):
    """Sample-spaced taps of a sum of echoes [(delay in samples, complex gain), ...].

    The main path should be the echo with delay 0. The taps carry the common delay length // 2.
    """
    span = max(int(np.ceil(max(delay for delay, _ in echoes))), 0)
    taps = np.zeros(length + span, complex)
    for delay, gain in echoes:
        whole = int(np.floor(delay))
        taps[whole:whole + length] += gain * fractional_delay(delay - whole, length)
    return taps


def composite_pulse(echoes_symbols, rolloff=ROLLOFF, span=SPAN, oversample=OVERSAMPLE):
    """Transmit pulse including echoes given in symbols, on the transmitter grid.

    Used with the symbol-spaced impulse train: the channel response is folded into the pulse,
    so the echoes act at their exact fractional delays.
    """
    grid = pulse_grid(span, oversample)
    out = np.zeros(grid.size, complex)
    for delay, gain in echoes_symbols:
        out += gain * rrc(grid - delay, rolloff)
    return out


def noise_filter(bandwidth, numtaps=255):
    """Low-pass taps with unit passband gain that limit the added noise to +-bandwidth/2.

    The noise density inside the band stays at the value set by Es/N0, as behind a channel filter.
    """
    return signal.firwin(numtaps, bandwidth / SAMPLE_RATE)


def matched_taps(ntaps, center, rolloff=ROLLOFF, gain=1.0):
    """Half-symbol-spaced matched filter in Q2.15 with its peak at the reference tap.

    The half-symbol sum of a unit-energy pulse needs the factor 1/2 for unit gain at the peak.
    """
    k = np.arange(ntaps)
    values = 0.5 * gain * rrc((k - center) / 2.0, rolloff)
    return np.round(values * (1 << 15)).astype(np.int64)


def _write_pairs(path, values):
    values = np.asarray(values, complex).ravel()
    with open(path, "w") as handle:
        handle.write(f"{values.size}\n")
        for value in values:
            handle.write(f"{value.real:.12e} {value.imag:.12e}\n")


def write_pulse(path, pulse):
    """Transmitter pulse file: point count, then one "re im" line per grid point."""
    if np.size(pulse) != 2 * SPAN * OVERSAMPLE + 1:
        raise ValueError("pulse must lie on the transmitter grid")
    _write_pairs(path, pulse)


def write_channel(path, taps):
    """Channel file: tap count, then one "re im" line per sample-spaced tap."""
    _write_pairs(path, taps)


def write_noise_filter(path, taps):
    _write_pairs(path, taps)


def tone_amplitude(level_db):
    """Amplitude of a CW tone level_db above the transmitted signal, whose power is 1."""
    return float(np.sqrt(10.0 ** (level_db / 10.0)))


def phase_noise_sigma(linewidth):
    """Per-sample step of Wiener phase noise whose Lorentzian full width is linewidth in Hz."""
    return float(np.sqrt(2.0 * np.pi * linewidth / SAMPLE_RATE))


def echo_channel(echoes_symbols, baud, length=33):
    """Sample-spaced channel taps for echoes given as [(delay in symbols, complex gain), ...]."""
    samples_per_symbol = SAMPLE_RATE / baud
    return echo_profile([(delay * samples_per_symbol, gain) for delay, gain in echoes_symbols], length)


def single_source_taps(ntaps, center, source, npol=2, rolloff=ROLLOFF):
    """Butterfly taps whose two outputs both take polarization source through a matched filter.

    Path q = 2*output + input, as in the tap store. Every other path is zero.
    """
    taps = np.zeros((npol * npol, ntaps), complex)
    matched = matched_taps(ntaps, center, rolloff)
    for output in range(npol):
        taps[npol * output + source] = matched
    return taps
