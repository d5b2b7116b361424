"""Timing recovery: NCO, Farrow interpolator, Gardner detector, PI loop

The proportional term p of an update is formed with the kp read at strobe + 5 whatever loop_en is,
and its clamp is reported only when loop_en was high at strobe + 7, as the loop filter table gives.
"""

import numpy as np

from .fixed import as_int, step_value
from .schedule import Schedule

NCO_START = 32
STROBE_DELAY = 18
GAIN_READ = 5
INTEG_WRITE = 7
U_WRITE = 8
RECIP_DELAY = 23
FRONT_TO_TIMING = 11

DEFAULT_CFG = {"inc": 1 << 30, "loop_en": 0, "freeze": 0, "kp": (0, 0), "ki": (0, 0), "narrow_steps": 3,
               "narrow_period": 3000}

S32_MIN, S32_MAX = -(1 << 31), (1 << 31) - 1


def _sat32(value):
    if value < S32_MIN:
        return S32_MIN, True
    if value > S32_MAX:
        return S32_MAX, True
    return value, False


def _fields(cfg):
    merged = dict(DEFAULT_CFG)
    merged.update(cfg)
    merged["kp"] = step_value(merged["kp"])
    merged["ki"] = step_value(merged["ki"])
    merged["inc"] = int(merged["inc"]) & 0xFFFFFFFF
    return merged


def narrowed(fields, step):
    """kp and ki of narrowing step `step`: kp halved and ki quartered per step, shifts held at 31."""
    step = min(step, int(fields["narrow_steps"]))
    (kp_mant, kp_shift), (ki_mant, ki_shift) = fields["kp"], fields["ki"]
    return (kp_mant, min(kp_shift + step, 31)), (ki_mant, min(ki_shift + 2 * step, 31))


def reciprocal(inc):
    inc_c = min(max(int(inc), 1 << 26), 1 << 31)
    return (1 << 48) // inc_c


def fraction(residue, recip):
    return min(((int(residue) >> 10) * recip) >> 22, 65535)


def farrow(vm1, v0, v1, v2, mu):
    """Cubic Farrow of one real lane, returning (value, saturated)."""
    c1 = -2 * vm1 - 3 * v0 + 6 * v1 - v2
    c2 = 3 * vm1 - 6 * v0 + 3 * v1
    c3 = -vm1 + 3 * v0 - 3 * v1 + v2
    t3 = (c3 * mu) >> 14
    h2 = t3 + 4 * c2
    t2 = (h2 * mu) >> 16
    h1 = t2 + 4 * c1
    t1 = (h1 * mu) >> 16
    q = t1 * 174763
    d = (q + (1 << 21)) >> 22
    y = v0 + d
    if y < -32768:
        return -32768, True
    if y > 32767:
        return 32767, True
    return y, False


def align_front(front_re, front_im):
    """Place front-end output sample n at timing sample n + 11 (earlier samples read zero)."""
    front_re = as_int(front_re)
    front_im = as_int(front_im)
    pad = np.zeros(FRONT_TO_TIMING, np.int64)
    return np.concatenate([pad, front_re]), np.concatenate([pad, front_im])


def run(x_re, x_im, cfg, build="large", track=()):
    """Timing recovery over both polarizations, indexed by timing input sample (cycle after reset).

    x_re, x_im: arrays (NPOL, nsamples) of the 16-bit samples presented in each cycle.
    cfg: dict of cfg_timing_t fields (kp and ki as (mant, shift), a dict or a packed step_t),
    or a list of (first_sample, dict).
    track: (first_cycle, high) pairs of i_track, low before the first.
    Returns a dict:
      'strobe_cycle', 'last', 'wrap_sample', 'mu' (per strobe),
      'z_re', 'z_im', 'sat_farrow' (arrays (NPOL, nstrobes)),
      'sat_nco', 'sat_loop', 'integ', 'u', 'inc_total' (per sample: flags, o_integ, u and I of that
      cycle), 'error' (list of (strobe_cycle, e) per detector output).
    From the first wrap whose Farrow would need a sample past the end of the input, no strobe is
    emitted, while the NCO and loop registers run to the last sample.
    """
    x_re = np.atleast_2d(as_int(x_re))
    x_im = np.atleast_2d(as_int(x_im))
    npol, count = x_re.shape
    ted_pols = 1 if build == "small" or (not isinstance(build, str) and build.small) else npol
    changes = [(start, _fields(value)) for start, value in Schedule(cfg).changes()]
    track_edges = sorted((int(cycle), bool(high)) for cycle, high in track)
    tracking = False
    next_edge = 0
    narrow = narrow_count = 0
    on_time_cycles = set()
    rows_re = [list(map(int, row)) for row in x_re]
    rows_im = [list(map(int, row)) for row in x_im]

    sat_nco = np.zeros(count, bool)
    sat_loop = np.zeros(count, bool)
    integ_out = np.zeros(count, np.int64)
    u_out = np.zeros(count, np.int64)
    inc_total = np.zeros(count, np.int64)

    strobes = []
    errors = []
    events = {}
    phase = 0
    increment = 0
    loop_u = 0
    integ = 0
    last_next = 0
    previous_on_time = None
    mid = None
    inc_history = {}
    ended = False
    recip = 0
    recip_divisor = None
    recip_start = 0

    current = changes[0][1]
    next_change = 1
    for n in range(count):
        while next_change < len(changes) and changes[next_change][0] <= n:
            current = changes[next_change][1]
            next_change += 1
        inc_history[n] = current["inc"]
        while next_edge < len(track_edges) and track_edges[next_edge][0] <= n:
            tracking = track_edges[next_edge][1]
            next_edge += 1

        # Run the sequential divider: a division starts when idle and ends 23 samples later
        if recip_divisor is not None and n == recip_start + RECIP_DELAY:
            recip = reciprocal(recip_divisor)
        inc_c = min(max(current["inc"], 1 << 26), 1 << 31)
        if (recip_divisor is None or n > recip_start + RECIP_DELAY) and inc_c != recip_divisor:
            recip_divisor, recip_start = inc_c, n

        # Record the loop registers of this cycle
        integ_out[n] = integ
        u_out[n] = loop_u

        # Run the loop filter steps of earlier strobes
        integ_next, u_next = integ, loop_u
        for kind, update in events.pop(n, []):
            if kind == "gains":
                update["kp"], update["ki"] = narrowed(current, narrow)
                update["freeze"] = current["freeze"]
            elif kind == "integ":
                update["loop_en"] = bool(current["loop_en"])
                if current["loop_en"] and not update["freeze"]:
                    mant_i, shift_i = update["ki"]
                    integ_next, update["clamp_i"] = _sat32(integ + ((mant_i * update["error"] * 256) >> shift_i))
            elif kind == "u":
                mant_p, shift_p = update["kp"]
                prop, clamp_p = _sat32((mant_p * update["error"]) >> shift_p)
                if current["loop_en"]:
                    u_next = prop + (integ >> 8)
                sat_loop[n] = update["loop_en"] and (clamp_p or update.get("clamp_i", False))
        if not current["loop_en"]:
            integ_next = u_next = 0
        integ, loop_u = integ_next, u_next

        # Step the narrowing on the on-time strobes of a tracking stretch
        if not tracking:
            narrow = narrow_count = 0
        elif n in on_time_cycles and narrow < current["narrow_steps"]:
            if narrow_count + 1 >= current["narrow_period"]:
                narrow, narrow_count = narrow + 1, 0
            else:
                narrow_count += 1
        on_time_cycles.discard(n)

        if n < NCO_START:
            increment = 0
            continue

        # Register the increment from the previous sample
        raw = inc_history[n - 1] - (u_out[n - 1])
        increment = min(max(raw, inc_history[n - 1] >> 1), 1 << 31)
        sat_nco[n] = increment != raw
        inc_total[n] = increment

        total = phase + increment
        phase = total & 0xFFFFFFFF
        if total < (1 << 32):
            continue

        # Interpolate between x(n) and x(n+1)
        if n + 2 >= count or ended:
            ended = True
            continue
        mu = fraction(phase, recip)
        base = n + 1
        z_re, z_im, sat = [], [], []
        for pol in range(npol):
            lane_re, flag_re = farrow(rows_re[pol][base + 1], rows_re[pol][base], rows_re[pol][base - 1],
                                      rows_re[pol][base - 2], mu)
            lane_im, flag_im = farrow(rows_im[pol][base + 1], rows_im[pol][base], rows_im[pol][base - 1],
                                      rows_im[pol][base - 2], mu)
            z_re.append(lane_re)
            z_im.append(lane_im)
            sat.append(flag_re or flag_im)
        cycle = n + STROBE_DELAY
        strobes.append((cycle, last_next, n, mu, z_re, z_im, sat))
        if last_next:
            on_time_cycles.add(cycle)

        # Run the Gardner detector on the on-time sample
        if last_next:
            if previous_on_time is not None:
                error = 0
                for pol in range(ted_pols):
                    error += (previous_on_time[0][pol] - z_re[pol]) * mid[0][pol]
                    error += (previous_on_time[1][pol] - z_im[pol]) * mid[1][pol]
                errors.append((cycle, error))
                update = {"error": error}
                for offset, kind in ((GAIN_READ, "gains"), (INTEG_WRITE, "integ"), (U_WRITE, "u")):
                    events.setdefault(cycle + offset, []).append((kind, update))
            previous_on_time = (z_re, z_im)
        else:
            mid = (z_re, z_im)
        last_next ^= 1

    nstrobe = len(strobes)
    result = {
        "strobe_cycle": np.array([s[0] for s in strobes], np.int64),
        "last": np.array([s[1] for s in strobes], np.int64),
        "wrap_sample": np.array([s[2] for s in strobes], np.int64),
        "mu": np.array([s[3] for s in strobes], np.int64),
        "z_re": np.array([s[4] for s in strobes], np.int64).T.reshape(npol, nstrobe),
        "z_im": np.array([s[5] for s in strobes], np.int64).T.reshape(npol, nstrobe),
        "sat_farrow": np.array([s[6] for s in strobes], bool).T.reshape(npol, nstrobe),
        "sat_nco": sat_nco,
        "sat_loop": sat_loop,
        "integ": integ_out,
        "u": u_out,
        "inc_total": inc_total,
        "error": errors,
    }
    return result
