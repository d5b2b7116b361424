"""Slicer and soft demapper"""

import numpy as np

from .fixed import as_int, sat
from .params import LEVEL_A, LLR_MAX, NLLR, get_build

RECIP = tuple(-(-(1 << 16) // (2 * a)) for a in LEVEL_A)
DEC_LATENCY = 5
LLR_LATENCY = 9


def effective_order(order, build="large"):
    return np.minimum(np.asarray(order, np.int64), get_build(build).max_order)


def llr_shift(order):
    return 32 - 2 * np.asarray(order, np.int64)


def decide_axis(y, order):
    """Index, level and error of one axis, with the reciprocal and its correction."""
    y = np.asarray(y, np.int64)
    order = np.asarray(order, np.int64)
    a = np.asarray(LEVEL_A, np.int64)[order]
    recip = np.asarray(RECIP, np.int64)[order]
    levels = np.left_shift(np.int64(2), order)
    u = y + levels * a
    uc = np.clip(u, 0, 2 * levels * a - 1)
    q = (uc * recip) >> 16
    index = np.where(uc < q * 2 * a, q - 1, q)
    level = (2 * index + 1 - levels) * a
    return index, level, y - level


def decide_scalar(y, order):
    """Scalar decision used inside the carrier loop, returning (level, error)."""
    a = LEVEL_A[order]
    levels = 2 << order
    uc = min(max(y + levels * a, 0), 2 * levels * a - 1)
    q = (uc * RECIP[order]) >> 16
    index = q - 1 if uc < q * 2 * a else q
    level = (2 * index + 1 - levels) * a
    return level, y - level


def axis_llr(y, order, scale):
    """LLRs of every label bit of one axis, shape (n, MAX m) with unused bits zero, and sat flags."""
    y = np.asarray(y, np.int64)
    order = np.broadcast_to(np.asarray(order, np.int64), y.shape)
    scale = np.broadcast_to(np.asarray(scale, np.int64), y.shape)
    index, level, err = decide_axis(y, order)
    a = np.asarray(LEVEL_A, np.int64)[order]
    bits = order + 1
    shift = llr_shift(order)
    llr = np.zeros(y.shape + (6,), np.int64)
    saturated = np.zeros(y.shape + (6,), bool)
    metric = np.zeros(y.shape + (6,), np.int64)
    for position in range(6):
        used = position < bits
        j = np.maximum(bits - 1 - position, 0)
        bit = (index >> j) & 1
        cleared = (index >> j) << j
        competitor = np.where(bit == 1, cleared - 1, cleared + (np.int64(1) << j))
        delta = np.abs(index - competitor)
        sign = np.where(bit == 1, 1, -1)
        term = a * delta + sign * err
        quarter = (a * delta) * term
        rounded = (quarter * scale + (np.int64(1) << (shift - 3))) >> (shift - 2)
        magnitude = np.minimum(rounded, LLR_MAX)
        magnitude = np.where(magnitude == 0, 1, magnitude)
        label_bit = ((index ^ (index >> 1)) >> j) & 1
        value = np.where(label_bit == 0, magnitude, -magnitude)
        llr[..., position] = np.where(used, value, 0)
        saturated[..., position] = used & (rounded > LLR_MAX)
        metric[..., position] = np.where(used, 4 * quarter, 0)
    return llr, saturated, metric, bits


def run(z_re, z_im, order, llr_scale, build="large"):
    """Decisions, errors and LLRs of one polarization.

    z_re, z_im: 16-bit rotated symbol per symbol. order: programmed order code, scalar or per symbol.
    llr_scale: the six 16-bit scales (indexed by order code), or an array (nsym, 6) per symbol.
    Returns a dict: 'order' (effective), 'index_re', 'index_im', 'd_re', 'd_im',
    'err_re', 'err_im' (sat16 of z - d), 'sat_err' (that clamp), 'llr' (nsym, 12),
    'sat' (LLR saturation per symbol),
    'metric' (nsym, 12, raw M per LLR).
    """
    z_re = np.atleast_1d(as_int(z_re))
    z_im = np.atleast_1d(as_int(z_im))
    count = z_re.size
    order = np.broadcast_to(effective_order(order, build), (count,))
    scales = np.asarray(llr_scale, np.int64)
    if scales.ndim == 1:
        scales = np.broadcast_to(scales, (count, 6))
    scale = scales[np.arange(count), order]

    index_re, d_re, e_re = decide_axis(z_re, order)
    index_im, d_im, e_im = decide_axis(z_im, order)
    llr_i, sat_i, metric_i, bits = axis_llr(z_re, order, scale)
    llr_q, sat_q, metric_q, _ = axis_llr(z_im, order, scale)

    # Place the I bits, then the Q bits
    llr = np.zeros((count, NLLR), np.int64)
    metric = np.zeros((count, NLLR), np.int64)
    for code in np.unique(order):
        rows = order == code
        m = int(code) + 1
        llr[rows, :m] = llr_i[rows, :m]
        llr[rows, m: 2 * m] = llr_q[rows, :m]
        metric[rows, :m] = metric_i[rows, :m]
        metric[rows, m: 2 * m] = metric_q[rows, :m]
    err_re, clamp_re = sat(e_re, 16)
    err_im, clamp_im = sat(e_im, 16)
    return {
        "order": order.copy(),
        "index_re": index_re,
        "index_im": index_im,
        "d_re": d_re,
        "d_im": d_im,
        "err_re": err_re,
        "err_im": err_im,
        "llr": llr,
        "sat": (sat_i | sat_q).any(axis=-1),
        "sat_err": clamp_re | clamp_im,
        "metric": metric,
    }
