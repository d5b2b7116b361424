"""Gray-mapped square QAM"""

import numpy as np

from .params import LEVEL_A, get_build


def effective_order(order, build="large"):
    """Order code used by a build (the small build treats code 5 as code 4)."""
    order = int(order)
    if not 0 <= order <= 7:
        raise ValueError(f"order code {order} out of range")
    limit = get_build(build).max_order
    return min(order, limit)


def bits_per_axis(order):
    return int(order) + 1


def num_levels(order):
    return 1 << bits_per_axis(order)


def level_a(order):
    return LEVEL_A[int(order)]


def level_values(order):
    """Integer level values of one axis, index 0 the most negative."""
    count = num_levels(order)
    index = np.arange(count, dtype=np.int64)
    return (2 * index - count + 1) * level_a(order)


def gray(index):
    index = np.asarray(index, np.int64)
    return index ^ (index >> 1)


def gray_inverse(label):
    label = np.asarray(label, np.int64)
    index = label.copy()
    shift = label >> 1
    while np.any(shift):
        index ^= shift
        shift >>= 1
    return index


def index_to_value(index, order):
    index = np.asarray(index, np.int64)
    return (2 * index - num_levels(order) + 1) * level_a(order)


def decide_index(value, order):
    """Nearest level index, ties to the upper level, clamped at the outermost levels."""
    value = np.asarray(value, np.int64)
    a = level_a(order)
    count = num_levels(order)
    index = (value + count * a) // (2 * a)
    return np.clip(index, 0, count - 1)


def axis_bits(label, order):
    """Bits of a Gray label, MSB first, shape (..., m)."""
    label = np.asarray(label, np.int64)
    m = bits_per_axis(order)
    shifts = np.arange(m - 1, -1, -1, dtype=np.int64)
    return ((label[..., None] >> shifts) & 1).astype(np.int64)


def bits_to_label(bits):
    bits = np.asarray(bits, np.int64)
    m = bits.shape[-1]
    weights = np.left_shift(np.int64(1), np.arange(m - 1, -1, -1, dtype=np.int64))
    return (bits * weights).sum(axis=-1)


def bits_to_indices(bits, order):
    """Symbol bits b_0..b_{2m-1} (shape (..., 2m)) to (I index, Q index)."""
    bits = np.asarray(bits, np.int64)
    m = bits_per_axis(order)
    if bits.shape[-1] != 2 * m:
        raise ValueError(f"expected {2 * m} bits per symbol")
    label_i = bits_to_label(bits[..., :m])
    label_q = bits_to_label(bits[..., m:])
    return gray_inverse(label_i), gray_inverse(label_q)


def indices_to_bits(index_i, index_q, order):
    bits_i = axis_bits(gray(index_i), order)
    bits_q = axis_bits(gray(index_q), order)
    return np.concatenate([bits_i, bits_q], axis=-1)


def map_bits(bits, order):
    """Symbol bits to integer (re, im) level values."""
    index_i, index_q = bits_to_indices(bits, order)
    return index_to_value(index_i, order), index_to_value(index_q, order)


def demap(re, im, order):
    """Hard decision of (re, im) to symbol bits."""
    return indices_to_bits(decide_index(re, order), decide_index(im, order), order)


def constellation(order):
    """Every point as (re, im, bits), in index order I-major."""
    count = num_levels(order)
    index_i, index_q = np.meshgrid(np.arange(count), np.arange(count), indexing="ij")
    index_i = index_i.ravel()
    index_q = index_q.ravel()
    bits = indices_to_bits(index_i, index_q, order)
    return index_to_value(index_i, order), index_to_value(index_q, order), bits


def random_symbols(count, order, rng):
    """Random bits and their mapped (re, im) values."""
    bits = rng.integers(0, 2, size=(count, 2 * bits_per_axis(order)), dtype=np.int64)
    re, im = map_bits(bits, order)
    return bits, re, im


def mean_energy(order):
    values = level_values(order).astype(np.float64)
    return 2.0 * np.mean(values ** 2)
