"""Butterfly equalizer filter"""

import numpy as np

from .fixed import as_int, join_complex, sat, split_complex
from .params import D_ADAPT, FOLD, SMP_W, TAP_FRAC, get_build, path_output, path_source
from .schedule import Schedule

LATENCY = {"large": 14, "small": 12}
SLOT_DELAY = 2


def pairs(stream, last):
    """Arrange a half-symbol stream (with its last flags) as [mid, on-time] per symbol.

    The first strobe after reset must be a mid-symbol sample and the flags must alternate.
    A trailing mid-symbol sample without its on-time partner is dropped.
    """
    last = np.asarray(last, np.int64)
    count = last.size - (last.size % 2)
    expected = np.arange(count) % 2
    if not np.array_equal(last[:count], expected):
        raise ValueError("last flags must alternate starting with a mid-symbol sample")
    return count // 2


def delay_line(stream_re, stream_im, nsym, depth):
    """Matrix (nsym, depth) of x(n - k/2) per symbol n and position k, zero before the first sample.

    stream_*: half-symbol samples in arrival order (2n = mid, 2n+1 = on-time of symbol n).
    """
    stream_re = as_int(stream_re)[: 2 * nsym]
    stream_im = as_int(stream_im)[: 2 * nsym]
    line_re = np.concatenate([np.zeros(depth, np.int64), stream_re])
    line_im = np.concatenate([np.zeros(depth, np.int64), stream_im])
    index = depth + 2 * np.arange(nsym)[:, None] + 1 - np.arange(depth)[None, :]
    return line_re[index], line_im[index]


def _taps_array(taps, spec):
    re, im = split_complex(taps)
    if re.shape != (spec.npath, spec.ntaps):
        raise ValueError(f"taps must be ({spec.npath}, {spec.ntaps})")
    return re, im


def _bank_array(bank_en, spec):
    if bank_en is None:
        return np.ones((spec.npath, spec.nbank), bool)
    bank = np.asarray(bank_en, bool)
    if bank.shape != (spec.npath, spec.nbank):
        raise ValueError(f"bank_en must be ({spec.npath}, {spec.nbank})")
    return bank


def run(hs_re, hs_im, last, taps, bank_en=None, build="large", strobe_cycle=None, commit_arm=None):
    """Butterfly filter, indexed by symbol.

    hs_re, hs_im: arrays (NPOL, nstrobes) of half-symbol samples in strobe order; last: (nstrobes,).
    taps: complex integer array (NPATH, NTAPS) in Q2.15, or a list of (first_symbol, taps).
    bank_en: bool array (NPATH, NBANK) or a list of (first_symbol, array); None enables every bank.
    build: 'large' or 'small'. The line reads as zero before the first sample after reset.
    strobe_cycle: optional cycle of every strobe, to give the slot start and output cycles.
    commit_arm: optional callable(symbol, slot_start_cycle) -> tag, else no symbol is tagged.
    Returns a dict: 'y' (complex integer array (NPOL, nsym)), 'y_re', 'y_im', 'sat' (NPOL, nsym),
    'count', 'tag' (nsym), and with strobe_cycle 'slot_start' and 'valid_cycle' (nsym).
    """
    spec = get_build(build)
    hs_re = np.atleast_2d(as_int(hs_re))
    hs_im = np.atleast_2d(as_int(hs_im))
    nsym = pairs(hs_re[0], last)
    depth = spec.ntaps + 2 * D_ADAPT

    # Build the delay lines
    lines = [delay_line(hs_re[pol], hs_im[pol], nsym, depth) for pol in range(spec.npol)]

    # Split the symbols into tap and bank segments
    tap_schedule = Schedule(taps if isinstance(taps, list) else [(0, taps)])
    bank_schedule = Schedule(bank_en if isinstance(bank_en, list) else [(0, bank_en)])
    bounds = sorted({0, nsym} | {s for s, _ in tap_schedule.changes() if 0 < s < nsym}
                    | {s for s, _ in bank_schedule.changes() if 0 < s < nsym})

    acc_re = np.full((spec.npol, nsym), 1 << (TAP_FRAC - 1), np.int64)
    acc_im = np.full((spec.npol, nsym), 1 << (TAP_FRAC - 1), np.int64)
    for start, stop in zip(bounds[:-1], bounds[1:]):
        w_re, w_im = _taps_array(tap_schedule.at(start), spec)
        enable = np.repeat(_bank_array(bank_schedule.at(start), spec), FOLD, axis=1)
        w_re = np.where(enable, w_re, 0)
        w_im = np.where(enable, w_im, 0)
        for path in range(spec.npath):
            x_re, x_im = lines[path_source(path)]
            seg_re = x_re[start:stop, : spec.ntaps]
            seg_im = x_im[start:stop, : spec.ntaps]
            out = path_output(path)
            acc_re[out, start:stop] += seg_re @ w_re[path] - seg_im @ w_im[path]
            acc_im[out, start:stop] += seg_im @ w_re[path] + seg_re @ w_im[path]

    y_re, sat_re = sat(acc_re >> TAP_FRAC, SMP_W)
    y_im, sat_im = sat(acc_im >> TAP_FRAC, SMP_W)
    counts = np.arange(nsym, dtype=np.int64) & 0xFFFFFFFF
    result = {
        "y": join_complex(y_re, y_im),
        "y_re": y_re,
        "y_im": y_im,
        "sat": sat_re | sat_im,
        "count": counts,
        "tag": np.zeros(nsym, bool),
    }
    if strobe_cycle is not None:
        strobe_cycle = np.asarray(strobe_cycle, np.int64)
        slot_start = strobe_cycle[1: 2 * nsym: 2] + SLOT_DELAY
        result["slot_start"] = slot_start
        result["valid_cycle"] = slot_start + LATENCY[spec.name]
        if commit_arm is not None:
            result["tag"] = np.array([bool(commit_arm(s, int(slot_start[s]))) for s in range(nsym)], bool)
    return result


def regressor(hs_re, hs_im, nsym, build="large"):
    """o_reg_x per symbol: arrays (nsym, NBANK, FOLD) of x(n - D_ADAPT - (4b+f)/2) for one polarization."""
    spec = get_build(build)
    depth = spec.ntaps + 2 * D_ADAPT
    x_re, x_im = delay_line(hs_re, hs_im, nsym, depth)
    shape = (nsym, spec.nbank, FOLD)
    return x_re[:, 2 * D_ADAPT:].reshape(shape), x_im[:, 2 * D_ADAPT:].reshape(shape)
