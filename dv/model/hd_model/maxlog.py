"""Brute-force max-log LLR"""

import numpy as np

from . import qam


def axis_metric(value, order):
    """Per-axis max-log metric of every bit of one axis, shape (..., m).

    min over levels with the bit 1 of (y - c)^2 minus min over levels with the bit 0,
    so a positive metric favours bit 0.
    """
    value = np.asarray(value, np.int64)
    levels = qam.level_values(order)
    bits = qam.axis_bits(qam.gray(np.arange(levels.size)), order)
    dist = (value[..., None] - levels) ** 2
    big = np.iinfo(np.int64).max
    out = []
    for k in range(bits.shape[1]):
        one = np.where(bits[:, k] == 1, dist, big).min(axis=-1)
        zero = np.where(bits[:, k] == 0, dist, big).min(axis=-1)
        out.append(one - zero)
    return np.stack(out, axis=-1)


def metric(re, im, order):
    """Per-axis metrics of a symbol, bits b_0..b_{2m-1}."""
    return np.concatenate([axis_metric(re, order), axis_metric(im, order)], axis=-1)


def metric_2d(re, im, order, chunk=256):
    """Same metric searched over the full 2-D constellation."""
    re = np.asarray(re, np.int64).ravel()
    im = np.asarray(im, np.int64).ravel()
    point_re, point_im, bits = qam.constellation(order)
    big = np.iinfo(np.int64).max
    out = np.empty((re.size, bits.shape[1]), np.int64)
    for start in range(0, re.size, chunk):
        stop = start + chunk
        dist = (re[start:stop, None] - point_re) ** 2 + (im[start:stop, None] - point_im) ** 2
        for k in range(bits.shape[1]):
            one = np.where(bits[:, k] == 1, dist, big).min(axis=-1)
            zero = np.where(bits[:, k] == 0, dist, big).min(axis=-1)
            out[start:stop, k] = one - zero
    return out


def llr(re, im, order, scale):
    """Scaled 6-bit LLRs from the brute-force metric, shape (n, 12), and the saturation flag per symbol.

    The metric magnitude is scaled by llr_scale with the shift 32 - 2*order and rounded half up,
    limited to 31, a zero is sent as 1, and the sign is that of the hard decision.
    """
    re = np.atleast_1d(np.asarray(re, np.int64))
    im = np.atleast_1d(np.asarray(im, np.int64))
    raw = metric(re, im, order)
    shift = 32 - 2 * int(order)
    magnitude = (np.abs(raw) * int(scale) + (1 << (shift - 1))) >> shift
    saturated = magnitude > 31
    magnitude = np.minimum(magnitude, 31)
    magnitude = np.where(magnitude == 0, 1, magnitude)
    decided = qam.demap(re, im, order)
    sign = np.where(raw > 0, 1, np.where(raw < 0, -1, np.where(decided == 0, 1, -1)))
    out = np.zeros((re.size, 12), np.int64)
    out[:, : raw.shape[1]] = sign * magnitude
    return out, saturated.any(axis=1)
