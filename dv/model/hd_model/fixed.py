"""Fixed-point helpers"""

import numpy as np


def as_int(x):
    """Return x as an int64 array, refusing values that are not whole numbers."""
    arr = np.asarray(x)
    if arr.dtype.kind in "iub":
        return arr.astype(np.int64)
    if arr.dtype.kind == "c":
        raise TypeError("complex value where an integer is expected")
    out = np.rint(arr).astype(np.int64)
    if not np.array_equal(out, arr):
        raise ValueError("value is not a whole number")
    return out


def split_complex(x):
    """Return (re, im) int64 arrays from a complex array or a (re, im) pair."""
    if isinstance(x, tuple) and len(x) == 2:
        return as_int(x[0]), as_int(x[1])
    arr = np.asarray(x)
    if arr.dtype.kind == "c":
        return as_int(arr.real), as_int(arr.imag)
    return as_int(arr), np.zeros(arr.shape, np.int64)


def join_complex(re, im):
    """Return an integer-valued complex128 array (exact below 2^53)."""
    return np.asarray(re, np.int64).astype(np.float64) + 1j * np.asarray(im, np.int64).astype(np.float64)


def smin(width):
    return -(1 << (width - 1))


def smax(width):
    return (1 << (width - 1)) - 1


def sat(x, width):
    """Saturate to a signed width, returning (value, flag array)."""
    x = np.asarray(x, np.int64)
    lo, hi = smin(width), smax(width)
    out = np.clip(x, lo, hi)
    return out, out != x


def usat(x, width):
    """Saturate to an unsigned width, returning (value, flag array)."""
    x = np.asarray(x, np.int64)
    out = np.clip(x, 0, (1 << width) - 1)
    return out, out != x


def wrap(x, width):
    """Wrap to a signed width (two's complement overflow)."""
    x = np.asarray(x, np.int64)
    mask = (1 << width) - 1
    half = 1 << (width - 1)
    return ((x + half) & mask) - half


def uwrap(x, width):
    x = np.asarray(x, np.int64)
    return x & ((1 << width) - 1)


def shift_round(x, shift, mode="half_up"):
    """Arithmetic right shift with rounding.

    mode 'half_up' adds 2^(shift-1) and floors, 'floor' truncates toward minus infinity,
    'half_even' rounds ties to even, 'half_away' rounds ties away from zero.
    """
    x = np.asarray(x, np.int64)
    shift = np.asarray(shift, np.int64)
    if np.any(shift < 0):
        raise ValueError("negative shift")
    if mode == "floor":
        return x >> shift
    half = np.where(shift > 0, np.left_shift(np.int64(1), np.maximum(shift - 1, 0)), 0)
    if mode == "half_up":
        return (x + half) >> shift
    if mode == "half_away":
        mag = (np.abs(x) + half) >> shift
        return np.where(x < 0, -mag, mag)
    if mode == "half_even":
        q = x >> shift
        rem = x - (q << shift)
        up = (rem > half) | ((rem == half) & (shift > 0) & ((q & 1) == 1))
        return q + up.astype(np.int64)
    raise ValueError(f"unknown rounding mode {mode}")


def to_signed(value, width):
    """Interpret an unsigned field as two's complement."""
    return wrap(value, width)


def to_unsigned(value, width):
    return uwrap(value, width)


def step_value(step):
    """Return (mant, shift) of a step_t given as a dict, a tuple or a packed 9-bit integer."""
    if isinstance(step, dict):
        return int(step["mant"]), int(step["shift"])
    if isinstance(step, (tuple, list)):
        return int(step[0]), int(step[1])
    packed = int(step)
    return packed & 0xF, (packed >> 4) & 0x1F


TAP_W_MIN = -(1 << 17)
TAP_W_MAX = (1 << 17) - 1
