"""Front end: DC removal, IQ correction, AGC"""

import bisect

import numpy as np

from .fixed import as_int
from .schedule import Schedule

LATENCY = 11

# Cycle, relative to the input of a sample, in which each step reads the registered configuration
READ_DC_INPUT = 0
READ_DC_UPDATE = 1
READ_IQ_COEF = 2
READ_IQ_ERROR = 9
READ_IQ_UPDATE = 10
READ_POWER_INPUT = 13
READ_POWER_UPDATE = 14
READ_AGC_ERROR = 16
READ_AGC_STEP = 17
READ_AGC_UPDATE = 18

DEFAULT_CFG = {
    "dc_en": 0, "dc_shift": 0, "iq_en": 0, "iq_ovr": 0, "iq_step": 0,
    "iq_gain_ovr": 0, "iq_phase_ovr": 0, "agc_en": 0, "agc_freeze": 0,
    "agc_win": 0, "agc_step": 0, "agc_target": 1 << 22,
    "agc_step_track": 12, "agc_win_track": 10, "iq_step_track": 14, "dc_shift_track": 15,
    "agc_freeze_locked": 0,
}

# Fields that FRONT_TRACK replaces while the registered i_track is high
TRACKED_FIELDS = ("agc_step", "agc_win", "iq_step", "dc_shift")

S16_MIN, S16_MAX = -32768, 32767
ACC_MIN, ACC_MAX = -(1 << 30), (1 << 30) - 1
LG_MIN, LG_MAX = -4 * (1 << 31), 8 * (1 << 31) - 1
DC_SHIFT_BASE = 6
DC_FRAC = 22
PM_MAX = (1 << 26) - 1
ERR_FRAC = 12
ERR_MIN = -8192


def log2_approx(value):
    """Piecewise-linear log2 with 12 fraction bits of a 26-bit unsigned value."""
    value = int(value)
    if value <= 0:
        return 0
    k = value.bit_length() - 1
    return 4096 * k + (((value << (25 - k)) >> 13) & 4095)


def agc_error(target, power):
    """AGC loop error and its limit flag: the power deficit on the scale of the target's octave."""
    octave = max(int(target).bit_length() - 1, 0)
    raw = ((int(target) - int(power)) << ERR_FRAC) >> octave
    return max(raw, ERR_MIN), raw < ERR_MIN


def _clamp(value, low, high):
    if value < low:
        return low, True
    if value > high:
        return high, True
    return value, False


def _signed16(value):
    value = int(value) & 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def _fields(cfg):
    merged = dict(DEFAULT_CFG)
    merged.update(cfg)
    merged["iq_gain_ovr"] = _signed16(merged["iq_gain_ovr"])
    merged["iq_phase_ovr"] = _signed16(merged["iq_phase_ovr"])
    return merged


def tracked(cfg, track):
    """Schedule of cfg with the FRONT_TRACK settings in place of their fields while the registered i_track is high.

    track: list of (first_cycle, high) of the registered copy of i_track, low before the first. A change
    of the flag acts like a new set of the four fields in that cycle, so each step takes it at its own
    pipeline position. With agc_freeze_locked (PWR_CTRL.AGC_FREEZE_LOCKED) the flag also sets agc_freeze,
    so the gain update holds from the same sample as a committed freeze would.
    """
    schedule = Schedule(cfg)
    edges = sorted((int(cycle), bool(high)) for cycle, high in track)
    starts = sorted(set(schedule.starts) | {cycle for cycle, _ in edges})
    merged = []
    for start in starts:
        fields = _fields(schedule.at(start))
        high = False
        for cycle, value in edges:
            if cycle <= start:
                high = value
        if high:
            fields = dict(fields, **{name: fields[f"{name}_track"] for name in TRACKED_FIELDS})
            if fields["agc_freeze_locked"]:
                fields["agc_freeze"] = 1
        merged.append((start, fields))
    return merged


def run(re, im, valid, cfg, track=()):
    """Front end of one polarization, indexed by input sample (cycle after reset).

    re, im: 14-bit input integers per sample; valid: TVALID per sample (low gives a zero sample).
    cfg: dict of cfg_front_t fields, or a list of (first_cycle, dict) for a changing configuration,
    where first_cycle is the first cycle in which the unit's registered copy holds the set (one
    cycle after it is presented at i_cfg). Each step reads the copy at its own pipeline position.
    track: (first_cycle, high) pairs of the registered tracking flag, which selects the FRONT_TRACK
    settings (agc_step_track, agc_win_track, iq_step_track, dc_shift_track) and, with agc_freeze_locked,
    holds the gain.
    Returns a dict of per-sample arrays, index n = sample n, which leaves the unit in cycle n + 11:
    'y_re', 'y_im' (16-bit output), 'sat_dc', 'sat_iq', 'sat_agc', 'in_gap' (flags),
    'iq_gain', 'iq_phase', 'agc_gain', 'power' (status outputs in that cycle),
    'd_re', 'd_im', 'u_re', 'u_im' (stage outputs, 2 fraction bits).
    """
    re = as_int(re)
    im = as_int(im)
    valid = np.asarray(valid, bool)
    count = re.size
    schedule = Schedule(tracked(cfg, track) if track else cfg)

    out = {name: np.zeros(count, np.int64) for name in (
        "y_re", "y_im", "d_re", "d_im", "u_re", "u_im", "iq_gain", "iq_phase", "agc_gain", "power")}
    for name in ("sat_dc", "sat_iq", "sat_agc", "in_gap"):
        out[name] = np.zeros(count, bool)

    # Clear the estimator state
    dc_re = dc_im = 0
    acc_g = acc_p = 0
    pacc = 0
    acc_g_hist = [0] * (count + 1)
    acc_p_hist = [0] * (count + 1)
    lg_hist = [0] * (count + 1)
    lg_clamped = [False] * (count + 1)
    pm_hist = [0] * (count + 1)
    pm_limited = [False] * (count + 1)

    starts = schedule.starts
    sets = [_fields(value) for value in schedule.values]

    def read(k):
        """Registered configuration in the cycle n + k, where sample n entered in cycle n."""
        return sets[max(bisect.bisect_right(starts, n + k) - 1, 0)]

    for n in range(count):
        gap = not valid[n]
        x_re = 0 if gap else int(re[n])
        x_im = 0 if gap else int(im[n])

        # Remove DC
        r_re = (dc_re + (1 << (DC_FRAC - 3))) >> (DC_FRAC - 2)
        r_im = (dc_im + (1 << (DC_FRAC - 3))) >> (DC_FRAC - 2)
        d_re, clamp_re = _clamp(4 * x_re - r_re, S16_MIN, S16_MAX)
        d_im, clamp_im = _clamp(4 * x_im - r_im, S16_MIN, S16_MAX)
        sat_dc = clamp_re or clamp_im
        # The input term is shifted one cycle before the update, so it can take the older shift
        fields = read(READ_DC_UPDATE)
        if fields["dc_en"]:
            shift = fields["dc_shift"] + DC_SHIFT_BASE
            shift_in = read(READ_DC_INPUT)["dc_shift"] + DC_SHIFT_BASE
            dc_re = dc_re - (dc_re >> shift) + ((x_re << DC_FRAC) >> shift_in)
            dc_im = dc_im - (dc_im >> shift) + ((x_im << DC_FRAC) >> shift_in)
        else:
            dc_re = dc_im = 0

        # Choose the IQ coefficients
        fields = read(READ_IQ_COEF)
        if not fields["iq_en"]:
            cg = cp = 0
        elif fields["iq_ovr"]:
            cg, cp = fields["iq_gain_ovr"], fields["iq_phase_ovr"]
        else:
            cg = acc_g_hist[n - 8] >> 15 if n >= 8 else 0
            cp = acc_p_hist[n - 8] >> 15 if n >= 8 else 0

        # Correct IQ
        u_re = d_re
        t = cg * d_im + cp * d_re + (1 << 14)
        u_im, clamp_q = _clamp(d_im + (t >> 15), S16_MIN, S16_MAX)
        sat_iq = clamp_q

        # Update the IQ estimator
        fields = read(READ_IQ_UPDATE)
        if not fields["iq_en"]:
            acc_g = acc_p = 0
        elif not fields["iq_ovr"]:
            step = read(READ_IQ_ERROR)["iq_step"]
            e_g = u_re * u_re - u_im * u_im
            e_p = u_re * u_im
            acc_g, clamp_g = _clamp(acc_g + (e_g >> step), ACC_MIN, ACC_MAX)
            acc_p, clamp_p = _clamp(acc_p - (e_p >> step), ACC_MIN, ACC_MAX)
            sat_iq = sat_iq or clamp_g or clamp_p
        acc_g_hist[n + 1] = acc_g
        acc_p_hist[n + 1] = acc_p

        # Apply the gain
        g = lg_hist[n - 12] >> 20 if n >= 12 else 0
        mant = 2048 + (g & 2047)
        shift = 13 - (g >> 11)
        y_re, clamp_yr = _clamp((((u_re * mant) >> (shift - 1)) + 1) >> 1, S16_MIN, S16_MAX)
        y_im, clamp_yi = _clamp((((u_im * mant) >> (shift - 1)) + 1) >> 1, S16_MIN, S16_MAX)

        # Measure the power
        win = read(READ_POWER_UPDATE)["agc_win"]
        win_in = read(READ_POWER_INPUT)["agc_win"]
        power = y_re * y_re + y_im * y_im
        pacc = pacc - (pacc >> win) + ((power << 8) >> win_in)
        pm_raw = pacc >> 8
        pm_hist[n + 1] = min(pm_raw, PM_MAX)
        pm_limited[n + 1] = pm_raw > PM_MAX

        # Update the gain
        lg = lg_hist[n]
        fields = read(READ_AGC_UPDATE)
        if not fields["agc_en"]:
            lg = 0
        elif not fields["agc_freeze"]:
            err, limited = agc_error(read(READ_AGC_ERROR)["agc_target"], pm_hist[n + 1])
            step = read(READ_AGC_STEP)["agc_step"]
            lg, clamped = _clamp(lg + (err << (15 - step)), LG_MIN, LG_MAX)
            lg_clamped[n + 1] = clamped or limited
        lg_hist[n + 1] = lg

        # Record status and flags
        lg_seen = n - 7 >= 0
        pm_seen = n - 4 >= 0
        out["sat_agc"][n] = clamp_yr or clamp_yi or (lg_seen and lg_clamped[n - 7]) or \
            (pm_seen and pm_limited[n - 4])
        out["sat_dc"][n] = sat_dc
        out["sat_iq"][n] = sat_iq
        out["in_gap"][n] = gap
        out["iq_gain"][n] = acc_g >> 15
        out["iq_phase"][n] = acc_p >> 15
        out["agc_gain"][n] = (lg_hist[n - 7] >> 20) if lg_seen else 0
        out["power"][n] = pm_hist[n - 4] if pm_seen else 0
        out["y_re"][n], out["y_im"][n] = y_re, y_im
        out["d_re"][n], out["d_im"][n] = d_re, d_im
        out["u_re"][n], out["u_im"][n] = u_re, u_im
    return out


def parse_tdata(words):
    """Input TDATA words to 14-bit (I, Q)."""
    words = np.asarray(words, np.int64)
    i_field = words & 0x3FFF
    q_field = (words >> 16) & 0x3FFF
    return np.where(i_field >= 8192, i_field - 16384, i_field), np.where(q_field >= 8192, q_field - 16384, q_field)
