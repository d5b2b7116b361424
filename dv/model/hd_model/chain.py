"""Bit-true chain from input samples to output beats

A restart is given by its ACTION_COUNT, so it was issued at the slot of the symbol before and uses
the init_mode and center committed for that symbol. Timing recovery takes a commit in the cycle
after the slot start that applies it, and the front end, which registers the committed set once
more, from the input sample one cycle later. Front-end samples near a commit are not bit-exact.
"""

import numpy as np

from . import adapt, carrier, feq, front, out, timing
from .fixed import as_int, split_complex
from .params import get_build

MAX_PASSES = 16
FRONT_REGISTER = 1


def default_cfg():
    """Committed set with every unit in a plain pass-through setting."""
    return {
        "front": dict(front.DEFAULT_CFG),
        "timing": dict(timing.DEFAULT_CFG),
        "adapt": {"init_mode": adapt.INIT_CENTER, "center": 0},
        "carrier": dict(carrier.DEFAULT_CFG),
        "slicer": dict(carrier.DEFAULT_SLICER),
    }


def _merge(base, update):
    merged = {unit: dict(fields) for unit, fields in base.items()}
    for unit, fields in (update or {}).items():
        merged.setdefault(unit, {}).update(fields)
    return merged


def _normalize_actions(actions):
    commits, restarts, tap_writes = {}, [], []
    for action in actions or []:
        kind = action[0]
        if kind == "commit":
            commits[int(action[1])] = action[2]
        elif kind == "restart":
            restarts.append(int(action[1]))
        elif kind == "taps":
            tap_writes.append((int(action[1]), action[2]))
        else:
            raise ValueError(f"unknown action {kind}")
    return commits, sorted(restarts), sorted(tap_writes, key=lambda item: item[0])


def committed_sets(cfg, commits):
    """Committed configuration after each commit, as a sorted list of (symbol, full cfg)."""
    sets = [(-1, _merge(default_cfg(), cfg))]
    for symbol in sorted(commits):
        sets.append((symbol, _merge(sets[-1][1], commits[symbol])))
    return sets


def _cfg_for_symbol(sets, symbol):
    chosen = sets[0][1]
    for start, value in sets:
        if start <= symbol:
            chosen = value
    return chosen


def tap_schedule(initial, cfg_sets, restarts, tap_writes, nsym, build="large"):
    """Taps per symbol segment after host writes and restarts.

    Returns (segments, events): segments is a list of (first_symbol, taps), and events a list of
    (action_count, applied mode, sat per path) for every restart.
    """
    spec = get_build(build)
    re, im = split_complex(initial)
    segments = [(0, re + 1j * im)]
    changes = sorted([(s, "taps", value) for s, value in tap_writes] + [(s, "restart", None) for s in restarts],
                     key=lambda item: (item[0], item[1] == "restart"))
    events = []

    def taps_at(symbol):
        chosen = segments[0][1]
        for start, value in segments:
            if start <= symbol:
                chosen = value
        return chosen

    def mode_of(symbol):
        return int(_cfg_for_symbol(cfg_sets, symbol)["adapt"].get("init_mode", adapt.INIT_CENTER))

    for first, kind, value in changes:
        if kind == "taps":
            segments.append((first, np.asarray(value, complex)))
            segments.sort(key=lambda item: item[0])
            continue

        # Apply a restart issued in the slot before
        issued = first - 1
        fields = _cfg_for_symbol(cfg_sets, issued)["adapt"]
        mode = int(fields.get("init_mode", adapt.INIT_CENTER))
        center = int(fields.get("center", 0))
        current = taps_at(issued)
        if mode == adapt.INIT_AUTO and not spec.small:
            counted = [j for j in range(issued - 1, -1, -1)
                       if mode_of(j) == adapt.INIT_AUTO and mode_of(j - 1) == adapt.INIT_AUTO]
            if counted:
                reference = taps_at(counted[0])
                mode = adapt.choose_mode(reference, adapt.INIT_AUTO, spec)
            else:
                mode = adapt.INIT_KEEP_H
        result = adapt.init_taps(current, mode, center, spec)
        events.append((first, result["mode"], result["sat"]))
        segments = [seg for seg in segments if seg[0] < first] + [(first, result["taps"])]
    return segments, events


def run(re, im, valid, cfg, taps, actions=None, build="large", lock=0):
    """Whole chain, input samples to output beats per polarization.

    re, im, valid: arrays (NPOL, nsamples) of the input samples in every cycle after the datapath
    reset is released (14-bit I and Q, TVALID).
    cfg: the committed set at reset, {'front': {...}, 'timing': {...}, 'adapt': {...},
    'carrier': {...}, 'slicer': {...}} with cfg_t field names (missing fields take default_cfg()).
    taps: complex integer array (NPATH, NTAPS), the tap store content after reset.
    actions: list of ('commit', commit_done_count, cfg update), ('restart', action_count) and
    ('taps', first_symbol, taps).
    lock: lock flag per polarization (scalar or (NPOL, nsym)).
    Returns a dict: 'tdata', 'tuser' (lists per polarization of integers), the unit results
    'front', 'timing', 'feq', 'carrier', 'restarts', and 'slot_start', 'switch_cycle'.
    """
    spec = get_build(build)
    re = np.atleast_2d(as_int(re))[: spec.npol]
    im = np.atleast_2d(as_int(im))[: spec.npol]
    valid = np.atleast_2d(np.asarray(valid, bool))[: spec.npol]
    commits, restarts, tap_writes = _normalize_actions(actions)
    cfg_sets = committed_sets(cfg, commits)
    base = cfg_sets[0][1]

    # Run the sample-rate units until the commit cycles settle
    switch = {}
    for _ in range(MAX_PASSES):
        front_cfg = [(0, base["front"])]
        timing_cfg = [(0, base["timing"])]
        for symbol, full in cfg_sets[1:]:
            if symbol in switch:
                front_cfg.append((switch[symbol] + FRONT_REGISTER, full["front"]))
                timing_cfg.append((switch[symbol], full["timing"]))
        fronts = [front.run(re[pol], im[pol], valid[pol], front_cfg) for pol in range(spec.npol)]
        x_re, x_im = zip(*(timing.align_front(f["y_re"], f["y_im"]) for f in fronts))
        tim = timing.run(np.array(x_re), np.array(x_im), timing_cfg, spec)
        slot_start = tim["strobe_cycle"][1::2] + feq.SLOT_DELAY
        new_switch = {s: int(slot_start[s]) + 1 for s, _ in cfg_sets[1:] if s < slot_start.size}
        if new_switch == switch:
            break
        switch = new_switch
    else:
        raise RuntimeError("commit cycles did not settle")

    # Filter with the tap schedule
    nsym = slot_start.size
    segments, events = tap_schedule(taps, cfg_sets, restarts, tap_writes, nsym, spec)
    filtered = feq.run(tim["z_re"], tim["z_im"], tim["last"], segments, None, spec, tim["strobe_cycle"])
    filtered["tag"] = np.isin(np.arange(nsym), list(commits))

    # Close the carrier loop through the slicer
    start_cfg = {"carrier": base["carrier"], "slicer": base["slicer"]}
    commit_cfg = {s: {"carrier": full["carrier"], "slicer": full["slicer"]} for s, full in cfg_sets[1:]}
    loop = carrier.run(filtered["y_re"], filtered["y_im"], start_cfg, commits=commit_cfg, build=spec)

    # Pack the output beats
    lock = np.broadcast_to(np.asarray(lock, np.int64), (spec.npol, nsym)) if np.ndim(lock) < 2 else \
        np.asarray(lock, np.int64)
    tdata = [out.pack_tdata(loop["llr"][pol]) for pol in range(spec.npol)]
    tuser = [out.pack_tuser(filtered["count"], loop["order"], lock[pol], 0) for pol in range(spec.npol)]
    return {
        "tdata": tdata,
        "tuser": tuser,
        "front": fronts,
        "timing": tim,
        "feq": filtered,
        "carrier": loop,
        "restarts": events,
        "slot_start": slot_start,
        "switch_cycle": switch,
    }
