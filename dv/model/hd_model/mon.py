"""Monitor: MER, capture and tap snapshot"""

import math

import numpy as np

from .params import get_build

LOG_TABLE = np.array([round(4096 * math.log2(1 + i / 128)) for i in range(128)], np.int64)
MER_SCALE = 12330
ACC_MAX = (1 << 40) - 1
MEAN_MAX = (1 << 32) - 1
CAP_DEPTH = 4096
SNAP_SLOTS = {"large": 72, "small": 12}


def log2_q12(x):
    """log2(x) in units of 2^-12 through the leading one and the seven bits below it."""
    x = int(x)
    k = x.bit_length() - 1
    m = (x >> (k - 7) if k >= 7 else x << (7 - k)) - 128
    return 4096 * k + int(LOG_TABLE[m])


def mer_code(err_mean, sig_mean):
    """MER in 1/256 dB from the two window means, with the two special cases."""
    if err_mean == 0:
        return 32767
    if sig_mean == 0:
        return -32768
    diff = log2_q12(sig_mean) - log2_q12(err_mean)
    return (diff * MER_SCALE + (1 << 15)) >> 16


def mer_windows(dec, dec_err, win, count0=0):
    """Windows of one polarization from cleared accumulators; see the monitor document."""
    dec = np.asarray(dec, np.int64)
    dec_err = np.asarray(dec_err, np.int64)
    count = dec.shape[0]
    widths = np.broadcast_to(np.asarray(win, np.int64), (count,))
    energy = dec_err[:, 0] ** 2 + dec_err[:, 1] ** 2
    power = dec[:, 0] ** 2 + dec[:, 1] ** 2
    acc_e = acc_s = 0
    closes, errs, sigs, mers = [], [], [], []
    sat = np.zeros(count, bool)

    for index in range(count):
        # Accumulate with saturation
        acc_e += int(energy[index])
        acc_s += int(power[index])
        if acc_e > ACC_MAX or acc_s > ACC_MAX:
            sat[index] = True
            acc_e = min(acc_e, ACC_MAX)
            acc_s = min(acc_s, ACC_MAX)

        # Close the window on the last count of a 2^W block
        width = int(widths[index])
        n = (count0 + index) & 0xFFFFFFFF
        if n % (1 << width) == (1 << width) - 1:
            err_mean, sig_mean = acc_e >> width, acc_s >> width

            # Clamp the means to 32 bits, counted like an accumulator clamp of the same symbol
            if err_mean > MEAN_MAX or sig_mean > MEAN_MAX:
                sat[index] = True
                err_mean = min(err_mean, MEAN_MAX)
                sig_mean = min(sig_mean, MEAN_MAX)
            closes.append(index)
            errs.append(err_mean)
            sigs.append(sig_mean)
            mers.append(mer_code(err_mean, sig_mean))
            acc_e = acc_s = 0
    return {"close": np.array(closes, np.int64), "err": np.array(errs, np.int64), "sig": np.array(sigs, np.int64),
            "mer": np.array(mers, np.int64), "sat": sat}


def capture_word(value, count):
    """36-bit capture word: count bits 3:0, real part, imaginary part."""
    re, im = int(value[0]), int(value[1])
    return ((int(count) & 0xF) << 32) | ((re & 0xFFFF) << 16) | (im & 0xFFFF)


def capture_words(values, first_count):
    values = np.asarray(values, np.int64)
    return np.array([capture_word(values[a], first_count + a) for a in range(values.shape[0])], np.int64)


def _words(taps):
    taps = np.asarray(taps, np.int64)
    words = ((taps[..., 0] & 0x3FFFF) << 18) | (taps[..., 1] & 0x3FFFF)
    return words.reshape(-1)


def snapshot_words(taps, dfe_taps=None):
    """Words of every tap at address path * NTAPS + k: real part 35:18, imaginary part 17:0.

    dfe_taps, (NPOL, DFE_TAPS, 2) like taps, puts b[k + 1] of section p at NPATH * NTAPS + 16 p + k.
    """
    words = _words(taps)
    if dfe_taps is None:
        return words
    return np.concatenate([words, _words(dfe_taps)])


def snapshot_hold(action_count, build):
    """First and last symbol whose slot holds updates, for an action in the slot of symbol action_count."""
    n = int(action_count)
    return n + 1, n + SNAP_SLOTS[get_build(build).name]


def snapshot_accepted(action_counts, build):
    """Whether each SNAPSHOT action (slots ascending) is taken or falls in an earlier one's hold."""
    slots = SNAP_SLOTS[get_build(build).name]
    taken = []
    busy_until = None
    for n in action_counts:
        accept = busy_until is None or int(n) > busy_until
        taken.append(accept)
        if accept:
            busy_until = int(n) + slots
    return taken
