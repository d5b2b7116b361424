"""Bit-true chain from input samples to output beats

A restart is given by its ACTION_COUNT, so it was issued at the slot of the symbol before and uses
the init_mode and center committed for that symbol. Timing recovery takes a commit in the cycle
after the slot start that applies it. The front end registers the committed set once more, and each
of its steps reads that copy at its own pipeline position, as the front-end description gives, so
the front-end output stays bit-exact through a commit.
"""

import inspect

import numpy as np

from . import acq, adapt, carrier, dfe, feq, front, out, pwr, registers, slicer, timing
from .fixed import as_int, split_complex, step_value
from .params import D_ADAPT, FOLD, TAP_FRAC, get_build, path_output, path_source

MAX_PASSES = 16
FRONT_REGISTER = 1
TRACK_DELAY = 4


def default_cfg():
    """Committed set with every unit in a plain pass-through setting."""
    return {
        "front": dict(front.DEFAULT_CFG),
        "timing": dict(timing.DEFAULT_CFG),
        "adapt": {"init_mode": adapt.INIT_CENTER, "center": 0},
        "carrier": dict(carrier.DEFAULT_CFG, **acq.DEFAULT_FE),
        "slicer": dict(carrier.DEFAULT_SLICER),
        "dfe": {},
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
        elif kind == "dfe_taps":
            continue
        else:
            raise ValueError(f"unknown action {kind}")
    return commits, sorted(restarts), sorted(tap_writes, key=lambda item: item[0])


def dfe_tap_writes(actions):
    """{first symbol: complex taps (NPOL, DFE_TAPS)} of the ('dfe_taps', first_symbol, taps) actions."""
    return {int(action[1]): np.atleast_2d(np.asarray(action[2], complex)) for action in actions or []
            if action[0] == "dfe_taps"}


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
        # Choose the kept row from the last bank energy pass before the restart slot
        if mode == adapt.INIT_AUTO and not spec.small:
            mode = adapt.walk_choice(taps_at, issued, spec)
        result = adapt.init_taps(current, mode, center, spec)
        events.append((first, result["mode"], result["sat"]))
        segments = [seg for seg in segments if seg[0] < first] + [(first, result["taps"])]
    return segments, events


def track_cycles(track, slot_start):
    """(cycle, high) edges of the sequencer's tracking flag from its value per slot.

    The sequencer steps in the last cycle of a slot, so the flag of slot n holds from four cycles after
    the start of slot n - 1.
    """
    track = np.asarray(track, bool)
    changes = np.nonzero(track[1:] != track[:-1])[0] + 1
    return [(int(slot_start[n - 1]) + TRACK_DELAY, bool(track[n])) for n in changes]


def seen_limit(n, slot_start):
    """Last cycle in which an edge of the tracking flag is known after slot n."""
    return int(slot_start[n - 1]) + TRACK_DELAY


def front_fields(full):
    """cfg.front of a committed set with PWR_CTRL.AGC_FREEZE_LOCKED added as agc_freeze_locked.

    The register model decodes the bit into cfg.pwr, and the front end registers it with cfg.front.
    """
    return dict(full["front"], agc_freeze_locked=pwr.cfg_of(full.get("pwr"))["agc_freeze_locked"])


def sample_units(re, im, valid, cfg_sets, spec, power, track_edges):
    """Front end and timing unit until the commit cycles settle, with the tracking edges given in cycles.

    Returns (fronts, timing result, slot starts, commit switch cycles).
    """
    base = cfg_sets[0][1]

    def sample(cycle):
        return cycle if power is None else power.sample_at(cycle)

    front_track = [(sample(cycle) + FRONT_REGISTER, high) for cycle, high in track_edges]
    timing_track = [(sample(cycle), high) for cycle, high in track_edges]
    switch = {}
    for _ in range(MAX_PASSES):
        front_cfg = [(0, front_fields(base))]
        timing_cfg = [(0, base["timing"])]
        for symbol, full in cfg_sets[1:]:
            if symbol in switch:
                at = sample(switch[symbol])
                front_cfg.append((at + FRONT_REGISTER, front_fields(full)))
                timing_cfg.append((at, full["timing"]))
        fronts = [front.run(re[pol], im[pol], valid[pol], front_cfg, track=front_track) for pol in range(spec.npol)]
        x_re, x_im = zip(*(timing.align_front(f["y_re"], f["y_im"]) for f in fronts))
        tim = timing.run(np.array(x_re), np.array(x_im), timing_cfg, spec, track=timing_track)
        if power is not None:
            tim = power.admit(tim)
        slot_start = tim["strobe_cycle"][1::2] + feq.SLOT_DELAY
        new_switch = {s: int(slot_start[s]) + 1 for s, _ in cfg_sets[1:] if s < slot_start.size}
        if new_switch == switch:
            return fronts, tim, slot_start, switch
        switch = new_switch
    raise RuntimeError("commit cycles did not settle")


def run(re, im, valid, cfg, taps, actions=None, build="large", lock=0, holds=(), keep=(), sequencer=False,
        power=None, until=None, track=(), lane_widths=None, running=None):
    """Whole chain, input samples to output beats per polarization.

    re, im, valid: arrays (NPOL, nsamples) of the input samples in every cycle after the datapath
    reset is released (14-bit I and Q, TVALID).
    cfg: the committed set at reset, {'front': {...}, 'timing': {...}, 'adapt': {...},
    'carrier': {...}, 'slicer': {...}, 'dfe': {...}} with cfg_t field names (missing fields take
    default_cfg(), and missing feedback fields their register reset values). The feedback taps
    start at zero.
    taps: complex integer array (NPATH, NTAPS), the tap store content after reset.
    actions: list of ('commit', commit_done_count, cfg update), ('restart', action_count) and
    ('taps', first_symbol, taps), and ('dfe_taps', first_symbol, taps) with the feedback taps
    (NPOL, DFE_TAPS) written before that symbol reaches the section.
    lock: lock flag per polarization (scalar or (NPOL, nsym)).
    holds: (first slot, slot count) pairs in which tap updates are dropped; keep: slots whose taps
    are kept in the adaptation records.
    With an adaptation mode other than hold in any committed set the taps adapt in closed loop
    (cfg.adapt steps as (mant, shift), like every other step in the chain).
    sequencer: drive the closed loop from acq.Sequencer (cfg['acq'] holds cfg_acq_t), with the TUSER
    lock bit from the sequencer instead of `lock`. The front end and the timing unit then take the
    sequencer's tracking flag, so the chain runs again until the cycles of its edges settle.
    track: (cycle, high) edges of the tracking flag for a run without the sequencer, low before the first.
    power: idle.Power of the stretch for a run with idle mode. The front end and timing unit then
    run on the samples taken, their strobes are given in cycles and the pairs of a closed source
    are dropped before the symbol count.
    until: with the closed loop, a function of (symbol n, records so far) asked after every symbol
    whose count ends in ten ones; the run ends after n when it returns True, and every per-symbol
    result then stops at n.
    lane_widths: adapt.LaneWidths of a narrower update lane, for width studies (None for the RTL widths).
    running: function of the symbol n giving STATUS.RUNNING as the sequencer's step of n sees it (None
    for always 1).
    Returns a dict: 'tdata', 'tuser' (lists per polarization of integers), the unit results
    'front', 'timing', 'feq', 'carrier', 'restarts', 'slot_start', 'switch_cycle', and 'adapt'
    (the adaptation records of closed_loop, None without adaptation).
    """
    spec = get_build(build)
    re = np.atleast_2d(as_int(re))[: spec.npol]
    im = np.atleast_2d(as_int(im))[: spec.npol]
    valid = np.atleast_2d(np.asarray(valid, bool))[: spec.npol]
    if power is not None:
        re, im, valid = power.take(re, im, valid)
    commits, restarts, tap_writes = _normalize_actions(actions)
    cfg_sets = committed_sets(cfg, commits)
    base = cfg_sets[0][1]

    # Run the sample-rate units and the closed loop until the tracking edges settle
    track_edges = [] if sequencer else sorted((int(cycle), bool(high)) for cycle, high in track)
    for _ in range(MAX_PASSES):
        fronts, tim, slot_start, switch = sample_units(re, im, valid, cfg_sets, spec, power, track_edges)
        nsym = slot_start.size
        engine = None
        if not (sequencer or adaptive(cfg_sets)):
            break

        # Stop a pass early once the sequencer leaves the tracking edges it was run with
        def stop(n, records, assumed=tuple(track_edges)):
            seen = track_cycles(records["track"][: n + 1], slot_start)
            if seen != [edge for edge in assumed if edge[0] <= seen_limit(n, slot_start)]:
                return True
            return until is not None and until(n, records)

        # Close the adaptation and carrier loops symbol by symbol
        filtered, loop, engine = closed_loop(tim["z_re"], tim["z_im"], tim["last"], cfg_sets, commits, restarts,
                                             tap_writes, taps, spec, holds, keep, sequencer,
                                             idle=None if power is None else power.step_idle(slot_start),
                                             until=stop if sequencer else until,
                                             dfe_writes=dfe_tap_writes(actions), lane_widths=lane_widths,
                                             running=running)
        seen = track_cycles(engine["track"], slot_start) if sequencer else track_edges
        if seen == track_edges:
            break
        track_edges = seen
    else:
        raise RuntimeError("tracking edges did not settle")

    if engine is not None:
        nsym = filtered["count"].size
        filtered["slot_start"] = slot_start
        events = engine["restarts"]
        if sequencer:
            lock = engine["locks"]
    else:
        # Filter with the tap schedule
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
        "adapt": engine,
    }


# Closed adaptation loop

def adaptive(cfg_sets):
    """True when any committed set selects an adaptation mode other than hold, enables the sequencer or
    selects a feedback mode other than OFF."""
    return any(int(full["adapt"].get("mode", adapt.EQ_HOLD)) != adapt.EQ_HOLD
               or int(full.get("acq", {}).get("seq_en", 0))
               or any(int(full.get("dfe", {}).get(name, 0)) for name in dfe.MODE_FIELDS) for _, full in cfg_sets)


def padded_streams(hs_re, hs_im, nsym, spec):
    """Half-symbol streams as complex arrays with ntaps zeros in front, one row per polarization."""
    rows = []
    for pol in range(spec.npol):
        re = as_int(hs_re[pol])[: 2 * nsym].astype(float)
        im = as_int(hs_im[pol])[: 2 * nsym].astype(float)
        rows.append(np.concatenate([np.zeros(spec.ntaps, complex), re + 1j * im]))
    return np.array(rows)


def window(streams, n, spec):
    """x(n - k/2) for k = 0 .. NTAPS-1 of every polarization, zero before the first sample."""
    stop = spec.ntaps + 2 * n + 2
    return streams[:, stop - spec.ntaps: stop][:, ::-1]


def dfe_cfg(fields, build="large"):
    """cfg.dfe for the sections: reset values of the register map for missing fields."""
    merged = dict(registers.reset_cfg(get_build(build).name)["dfe"])
    merged.update(fields or {})
    return merged


def engine_cfg(fields, build="large"):
    """cfg.adapt for the update engine: reset values of the register map for missing fields, and
    the steps turned from the chain's (mant, shift) into the engine's (shift, mant)."""
    merged = dict(registers.reset_cfg(get_build(build).name)["adapt"])
    merged.update(fields)
    for name in ("step_whiten", "step_cma", "step_sag", "step_dd", "step_track"):
        mant, shift = step_value(merged[name])
        merged[name] = (shift, mant)
    return merged


def section_cma_input(y, step, dfe_step):
    """Equalizer output for the update engine and the sequencer, replaced by the section output z
    derotated into the equalizer frame for every polarization whose section is not OFF.

    The chain applies it unless EQ_CTRL.CMA_Y (cfg.adapt.cma_y) is set. With the section in the loop,
    a CMA term of y drives the equalizer to cancel the post-cursor that the section already removes.
    """
    y_re, y_im = np.array(y[0], np.int64), np.array(y[1], np.int64)
    for pol, result in enumerate(dfe_step):
        if result["mode"] == dfe.OFF:
            continue
        c, s = carrier.cos_sin(step["phi"][pol])
        z_re, z_im = int(step["z_re"][pol]), int(step["z_im"][pol])
        y_re[pol] = min(max((z_re * c + z_im * s + (1 << 15)) >> 16, -32768), 32767)
        y_im[pol] = min(max((z_im * c - z_re * s + (1 << 15)) >> 16, -32768), 32767)
    return y_re, y_im


def regressor_pair(streams, n, spec):
    """Regressor of symbol n as (re, im) integer arrays (NPOL, NTAPS), zero before the first symbol."""
    if n < 0:
        zeros = np.zeros((spec.npol, spec.ntaps), np.int64)
        return zeros, zeros
    x = window(streams, n, spec)
    return x.real.astype(np.int64), x.imag.astype(np.int64)


def closed_loop(hs_re, hs_im, last, cfg_sets, commits, restarts, tap_writes, taps, spec, holds=(), keep=(),
                sequencer=False, idle=None, until=None, dfe_writes=None, lane_widths=None, running=None):
    """Filter, carrier, decision feedback, slicer and tap updates stepped one symbol at a time.

    The error of symbol n updates the taps in the slot of symbol n + D_ADAPT with the regressor of
    symbol n, after the filter has read them for that slot. Without the sequencer the engine mode is
    the committed cfg.adapt.mode and a host restart reaches the tap store only, as in a block without
    hd_acq. With it, mode, tracking, detector selection, restarts and lock come from acq.Sequencer.
    holds: (first slot, slot count) pairs in which no update is applied (tap snapshots).
    keep: slots whose taps W_m are kept in the records.
    idle: per step, CTRL.IDLE was high since the step before (None for never).
    dfe_writes: {first symbol: feedback taps (NPOL, DFE_TAPS)} written before that symbol reaches the
    section. The section of each polarization takes the rotated symbol r and the slicer, the carrier's
    phase detector and error, and the sequencer's error terms take its output z. It sees the
    equalizer mode, tracking flag, restart and snapshot hold of the engine's slot, cfg.dfe and the
    order committed for the symbol, and EQ_CTRL.LEAK_SHIFT and DECIM_M1.
    Returns (filtered, loop, records) in the layouts of feq.run and carrier.run, and a dict with the
    per-slot results of the engine: 'updated' (nsym,), 'sat_tap' (nsym, NPATH), 'sat_err'
    (NPOL, nsym), 'taps' {slot: complex taps}, 'final' (complex taps after the last slot),
    'restarts' (list of (first symbol, mode, sat)) and 'engine'; with the sequencer also 'locks'
    (NPOL, nsym), 'states' and 'track' (nsym,), 'seq', and, when a committed set has CAR_FE.EN,
    'fe_ctl' (the estimator's control word of every slot) and 'keep' ({restart slot: keep flags}).
    The section's results are under 'dfe': arrays
    (NPOL, nsym) with the names of dfe.run_section except the taps, under 'dfe_taps' the taps
    B_m {slot: complex (NPOL, DFE_TAPS)} used for the symbols of the kept slots, and under
    'dfe_final' the taps after the last symbol. until ends the run early and running gives
    STATUS.RUNNING, as in run().
    """
    hs_re = np.atleast_2d(as_int(hs_re))
    hs_im = np.atleast_2d(as_int(hs_im))
    nsym = feq.pairs(hs_re[0], last)
    streams = padded_streams(hs_re, hs_im, nsym, spec)
    source = np.array([path_source(q) for q in range(spec.npath)])
    output = np.array([path_output(q) for q in range(spec.npath)])
    writes = {first: value for first, value in tap_writes}
    restart_set = set(restarts)
    held = np.zeros(nsym, bool)
    for first, count in holds:
        held[max(first, 0): max(first + count, 0)] = True
    keep = set(keep)

    base = cfg_sets[0][1]
    start_re, start_im = split_complex(taps)
    engine = adapt.AdaptEngine(spec, (start_re << adapt.EXTRA_BITS, start_im << adapt.EXTRA_BITS), lane_widths)
    loop = carrier.Loop({"carrier": base["carrier"], "slicer": base["slicer"]}, spec.npol, spec)
    seq = None
    if sequencer:
        seq = acq.Sequencer(base, spec)
        for symbol, full in cfg_sets[1:]:
            seq.commit(symbol, {"acq": full.get("acq", {}), "adapt": full["adapt"], "carrier": full["carrier"],
                                "slicer": full["slicer"]})
        for first in restarts:
            seq.host_restart(first - 1)
    sections = [dfe.Section(pol, spec) for pol in range(spec.npol)]
    dfe_writes = dict(dfe_writes or {})
    dfe_records = {name: np.zeros((spec.npol, nsym), bool if name in dfe.BOOL_FIELDS else np.int64)
                   for name in dfe.RESULT_FIELDS}
    records_dfe_taps = {}
    names = ("r_re", "r_im", "z_re", "z_im", "d_re", "d_im", "e_re", "e_im", "pd", "err_re", "err_im", "freq", "phase", "phi",
             "sat_rot", "sat_loop", "sat_err")

    # Pass the estimator's control words and restart keep flags only to a run that enables it
    estimating = seq is not None and any(int(full["carrier"].get("fe_en", 0)) for _, full in cfg_sets)
    if estimating:
        if "fe_ctl" not in inspect.signature(loop.step).parameters:
            raise RuntimeError("the carrier model has no frequency estimator input")
        names += tuple(name for name in ("sat_fe", "delta") if name in carrier.LOOP_FIELDS)
    trace = {name: np.zeros((spec.npol, nsym), np.int64) for name in names}
    orders = np.zeros(nsym, np.int64)
    scales = np.zeros((nsym, 6), np.int64)
    y_re = np.zeros((spec.npol, nsym), np.int64)
    y_im = np.zeros((spec.npol, nsym), np.int64)
    y_sat = np.zeros((spec.npol, nsym), bool)
    records = {"updated": np.zeros(nsym, bool), "sat_tap": np.zeros((nsym, spec.npath), bool),
               "sat_err": np.zeros((spec.npol, nsym), bool), "taps": {}, "restarts": [],
               "locks": np.zeros((spec.npol, nsym), np.int64), "states": np.zeros(nsym, np.int64),
               "track": np.zeros(nsym, bool), "fe_ctl": [], "keep": {}}
    sets = dict(cfg_sets[1:])
    fields = engine_cfg(base["adapt"], spec)
    dfe_fields = dfe_cfg(base.get("dfe"), spec)
    trimming = pwr.Trimming(spec)
    feed = pwr.WindowFeed(spec.npol)
    pwr_fields = pwr.cfg_of(base.get("pwr"))
    records["trim"] = {}

    active = base
    for n in range(nsym):
        if n in sets:
            active = sets[n]
            fields = engine_cfg(active["adapt"], spec)
            dfe_fields = dfe_cfg(active.get("dfe"), spec)
            pwr_fields = pwr.cfg_of(active.get("pwr"))

        # Controls of this slot
        if seq is not None:
            ctl = seq.controls(n)
            records["locks"][:, n] = ctl.lock[: spec.npol]
            records["states"][n] = ctl.state
            records["track"][n] = ctl.track
            mode, track, fd_mode, restart = ctl.eq_mode, ctl.track, ctl.fd_mode, ctl.restart
            restart_center, restart_init, carrier_restart = ctl.restart_center, ctl.restart_init, ctl.restart
            restart_gain = ctl.restart_gain
        else:
            mode, track, fd_mode, restart = fields["mode"], False, bool(active["carrier"].get("fd_en", 0)), \
                n + 1 in restart_set
            restart_center = restart_init = None
            restart_gain = (1, 1)
            carrier_restart = False

        # Take host writes that reach this slot
        if n in writes:
            new_re, new_im = split_complex(writes[n])
            engine.acc = (new_re << adapt.EXTRA_BITS, new_im << adapt.EXTRA_BITS)

        # Filter with the taps as read in this slot, trimmed banks left out
        trim = trimming.trim.copy()
        w_re, w_im = engine.taps()
        w = w_re.astype(float) + 1j * w_im.astype(float)
        if n in keep:
            records["taps"][n] = w.copy()
        x = window(streams, n, spec)
        lanes = ~np.repeat(trim, FOLD, axis=1)
        acc = np.full(spec.npol, (1 + 1j) * (1 << (TAP_FRAC - 1)))
        np.add.at(acc, output, np.sum(np.where(lanes, w * x[source], 0), axis=1))
        raw_re = np.floor(acc.real / (1 << TAP_FRAC)).astype(np.int64)
        raw_im = np.floor(acc.imag / (1 << TAP_FRAC)).astype(np.int64)
        y_re[:, n] = np.clip(raw_re, -32768, 32767)
        y_im[:, n] = np.clip(raw_im, -32768, 32767)
        y_sat[:, n] = (y_re[:, n] != raw_re) | (y_im[:, n] != raw_im)

        # Take feedback tap writes that reach this symbol
        if n in dfe_writes:
            for pol, row in enumerate(dfe_writes[n][: spec.npol]):
                for index, value in enumerate(row):
                    sections[pol].write(index, int(value.real), int(value.imag))
        if n in keep:
            records_dfe_taps[n] = np.array([np.array(part[0]) + 1j * np.array(part[1])
                                            for part in (section.taps() for section in sections)])

        # Rotate, subtract the feedback, decide and derotate the error
        dfe_step = [None] * spec.npol

        def feedback(pol, r_re, r_im, order):
            result = sections[pol].step(r_re, r_im, dfe_fields, order, fields["leak_shift"], fields["decim_m1"],
                                        mode, track, restart=restart, snap_hold=bool(held[n]))
            dfe_step[pol] = result
            return result["z_re"], result["z_im"]

        estimator = {}
        if estimating:
            estimator = {"fe_ctl": tuple(ctl.fe_ctl), "restart_keep": tuple(int(flag) for flag in ctl.restart_keep)}
            records["fe_ctl"].append(ctl.fe_ctl)
            if ctl.restart:
                records["keep"][n] = tuple(ctl.restart_keep[: spec.npol])
        step = loop.step(n, y_re[:, n], y_im[:, n], sets.get(n) if n in sets else None, fd_mode=fd_mode,
                         restart=carrier_restart, gains=None if seq is None else ctl.carrier, section=feedback,
                         **estimator)
        for pol, result in enumerate(dfe_step):
            for name in dfe.RESULT_FIELDS:
                dfe_records[name][pol, n] = result[name]
        for name in names:
            trace[name][:, n] = step[name]
        orders[n] = step["order"]
        scales[n] = step["llr_scale"]

        # Take the sequencer's CMA gear in place of the committed step
        slot_fields = fields
        if seq is not None and ctl.step_cma is not None:
            mant, shift = ctl.step_cma
            slot_fields = dict(fields, step_cma=(shift, mant))

        # Take the CMA term from the section output where the section runs
        cma_y = (y_re[:, n], y_im[:, n])
        if not int(fields["cma_y"]):
            cma_y = section_cma_input(cma_y, step, dfe_step)

        # Queue this symbol's error and apply the update due in this slot
        shown = engine.energy.copy()
        result = engine.step(cfg=slot_fields, mode=mode, track=track, order=step["order"],
                             y=cma_y, err=(trace["err_re"][:, n], trace["err_im"][:, n]),
                             reg=regressor_pair(streams, n - D_ADAPT, spec), restart=restart,
                             restart_center=restart_center, restart_init=restart_init, restart_gain=restart_gain,
                             trim=trim, snap_hold=bool(held[n]))
        records["updated"][n] = result["updated"]
        records["sat_tap"][n] = result["sat_tap"]
        records["sat_err"][:, n] = result["sat_err"]
        if restart:
            records["restarts"].append((n + 1, engine.restarts[-1], result["sat_init"]))

        # Let the sequencer see this symbol
        if seq is not None:
            seq.step(n, cma_y[0] + 1j * cma_y[1], np.array(step["d_re"]) + 1j * np.array(step["d_im"]),
                     np.array(step["e_re"]) + 1j * np.array(step["e_im"]), w,
                     idle=idle is not None and bool(idle[n]), guard_loss=[result["loss"] for result in dfe_step],
                     run=True if running is None else bool(running(n)))
            if seq.windows and seq.windows[-1]["m"] == n:
                feed.add(n, seq.windows[-1]["E"])

        # Decide the trim mask of the next slot at the end of this one
        if restart and seq is not None:
            trimming.restart(restart_center)
        before = trimming.trim.copy()
        trimming.slot_end(n, shown, feed.take(n, trimming), track, pwr_fields)
        if not np.array_equal(before, trimming.trim):
            records["trim"][n + 1] = trimming.trim.copy()

        # Stop early when the caller has seen enough
        if until is not None and n & 1023 == 1023 and n + 1 < nsym and until(n, records):
            nsym = n + 1
            break

    # Cut every per-symbol result at the last symbol run
    for name in names:
        trace[name] = trace[name][:, :nsym]
    orders, scales = orders[:nsym], scales[:nsym]
    y_re, y_im, y_sat = y_re[:, :nsym], y_im[:, :nsym], y_sat[:, :nsym]
    for name in ("updated", "sat_tap", "states", "track"):
        records[name] = records[name][:nsym]
    for name in ("sat_err", "locks"):
        records[name] = records[name][:, :nsym]
    records["dfe"] = {name: value[:, :nsym] for name, value in dfe_records.items()}
    records["dfe_taps"] = records_dfe_taps
    records["dfe_final"] = np.array([np.array(part[0]) + 1j * np.array(part[1])
                                     for part in (section.taps() for section in sections)])

    filtered = {
        "y": y_re.astype(float) + 1j * y_im.astype(float),
        "y_re": y_re,
        "y_im": y_im,
        "sat": y_sat,
        "count": np.arange(nsym, dtype=np.int64) & 0xFFFFFFFF,
        "tag": np.isin(np.arange(nsym), list(commits)),
    }
    for name in ("sat_rot", "sat_loop", "sat_err", "sat_fe"):
        if name in trace:
            trace[name] = trace[name].astype(bool)
    trace["sat_dfe"] = records["dfe"]["sat"]
    trace["order"] = orders
    trace["llr_scale"] = scales
    llrs = np.zeros((spec.npol, nsym, 12), np.int64)
    sat_llr = np.zeros((spec.npol, nsym), bool)
    for pol in range(spec.npol):
        result = slicer.run(trace["z_re"][pol], trace["z_im"][pol], orders, scales, spec)
        llrs[pol] = result["llr"]
        sat_llr[pol] = result["sat"]
    trace["llr"] = llrs
    trace["sat_llr"] = sat_llr
    final_re, final_im = engine.taps()
    records["final"] = final_re.astype(float) + 1j * final_im.astype(float)
    records["engine"] = engine
    records["seq"] = seq
    return filtered, trace, records
