#!/usr/bin/env python3
"""Acquisition and robustness target runs"""

import argparse
import math
import multiprocessing
import os
import sys
import time
from pathlib import Path

# Keep each worker process on one BLAS thread, the pool already fills the cores it may use
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import numpy as np  # noqa: E402
from scipy.signal import lfilter  # noqa: E402

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "dv" / "model"))
from hd_model import acq, adapt, carrier, chain, channel, front, judge, qam, signal, timing, wiener  # noqa: E402
from hd_model.params import LEVEL_A, get_build  # noqa: E402

SAMPLE_RATE = 480e6
BAUD = 110e6
AMPLITUDE = 1500.0
SEEDS = 40
ACQ_LIMIT = 60_000
IID_LIMIT = 200_000
# Memory allowed per worker. A worker peaked at 0.8 GB in the budget of a seed.
JOB_MEMORY_GB = 1.5
JUDGE_RATE = {1: 0.01, 3: 0.5}

# Noise band of the stimulus in symbol rates, that of the top-level tests
NOISE_BAND = 1.5

# A run ends once both lock flags have held for this many symbols
HELD_LOCK = 8192

# Lock and loss MSE below that of a random point on the grid, 1/(M - 1) of 2^22, and the hand-off MSE
# of SAG above it at 256-QAM, where SAG leaves an MSE of 17,500 to 20,000
MSE_THRESHOLDS = {1: (0xA3D7, 0x147AE, 0x147AE), 3: (12000, 16000, 24576)}

# Sequencer settings of the target runs
TARGET_ACQ = {"seq_en": 1, "auto_retry": 1, "max_restarts": 8, "metric_win": 10, "lock_windows": 3,
              "loss_windows": 3, "t_settle": 1000, "t_whiten": 1, "t_cma": 20000, "t_sag": 10000, "t_dd": 10000,
              "t_holdoff": 1000}

# Feedback section of both targets: SOFT in CMA, HARD from SAG on with SOFT fallback, guard off
TARGET_DFE = {"mode_cma": 1, "mode_sag": 2, "mode_dd": 2, "mode_track": 2, "fallback": 1, "step_soft": (1, 13),
              "step_hard": (1, 14)}

# Settings of 256-QAM that differ from the common set. The AGC is faster so that it settles within
# SETTLE. Steps change once per state. The CMA gears and the carrier schedule are left off, because
# no run of the target has used them yet. To study them, set gear_en and car_sched to 1, with t_cma
# at 40,000 and disp_open at 0x8000.
ORDER_SETTINGS = {
    1: {},
    3: {"front": {"agc_step": 7},
        "adapt": {"step_cma": (1, 14), "step_sag": (1, 14), "step_dd": (1, 15)},
        "carrier": {"kf": (1, 4), "kp_track": (4, 2), "ki_track": (13, 11), "kf_low": (1, 8)},
        "acq": {"t_settle": 3000, "t_cma": 24000, "t_sag": 18000, "t_dd": 16000, "disp_open": 0x10000,
                "gear_en": 0, "step_gear": ((1, 14), (1, 15), (1, 16), (1, 17)),
                "disp_gear": (0x50000, 0x20000, 0x10000), "car_sched": 0}},
}

# Model-only settings of the target runs, kept out of run_cfg because the RTL tests share it. None are
# left: the CMA term is taken from the section output at the reset value of EQ_CTRL.CMA_Y.
MODEL_SETTINGS = {1: {}, 3: {}}

# Float budget of every seed: the input of the Wiener bound and the stages of the float loop, run at
# zero carrier offset on noise and data of their own
BUDGET_SYMBOLS = 66_000
BUDGET_SEED = 7000
BUDGET_STAGES = (("cma", (1, 14), 4000), ("cma", (1, 15), 6000), ("cma", (1, 16), 10000), ("cma", (1, 17), 12000),
                 ("sag", (1, 16), 6000), ("dd", (1, 16), 6000))

# Blind schedule with the feedback section, on the same samples, with the steps and feedback modes of
# ORDER_SETTINGS in the state lengths of its timers: CMA with SOFT feedback, then SAG and DD with HARD
# feedback, each state split in two halves so that its middle is reported, 58,000 symbols in all.
# Entries are (mode, step, symbols, feedback, feedback step).
DFE_SCHEDULE = (("cma", (1, 14), 12000, "soft", (1, 13)), ("cma", (1, 14), 12000, "soft", (1, 13)),
                ("sag", (1, 14), 9000, "hard", (1, 14)), ("sag", (1, 14), 9000, "hard", (1, 14)),
                ("dd", (1, 15), 8000, "hard", (1, 14)), ("dd", (1, 15), 8000, "hard", (1, 14)))

# Reachable figure of every seed: both sections from the joint MMSE taps, tracking with DD at the
# reset tracking steps, once with HARD and once with SOFT feedback, read as the slicer MSE of the last
# symbols
REACH_STEP = (1, 18)
REACH_SYMBOLS = 20_000
REACH_MEASURE = 8192

# Echo bins of the acquisition table
DELAY_BINS = (1.0, 4.0, 7.0, 10.0)
LEVEL_BINS = (-6.0, -4.0, -2.5, -1.0)


def run_cfg(order):
    """Committed set of the runs: loops tuned for 110 Mbaud, sequencer on."""
    cfg = {
        "front": {"dc_en": 1, "dc_shift": 12, "iq_en": 1, "iq_ovr": 0, "iq_step": 10, "iq_gain_ovr": 0,
                  "iq_phase_ovr": 0, "agc_en": 1, "agc_freeze": 0, "agc_win": 6, "agc_step": 10,
                  "agc_target": 0x400000},
        "timing": {"inc": signal.timing_increment(BAUD), "loop_en": 1, "freeze": 0, "kp": (1, 0), "ki": (1, 10)},
        "adapt": {"mode": 0, "init_mode": 0, "center": 32},
        "carrier": {"loop_en": 1, "freeze": 0, "kp": (4, 1), "ki": (13, 9), "freq_init": 0, "fd_en": 1,
                    "fd_span": 8, "fd_ring_tol": 128, "kf": (1, 2)},
        "slicer": {"order": order, "llr_scale": [4096] * 6},
        "acq": dict(TARGET_ACQ, **{name: acq.mse_register(mse, order) for name, mse in
                                   zip(("mse_lock", "mse_loss", "mse_dd"), MSE_THRESHOLDS[order])}),
        "dfe": dict(TARGET_DFE),
    }
    for unit, fields in ORDER_SETTINGS[order].items():
        cfg[unit].update(fields)
    return cfg


def centre_taps():
    taps = np.zeros((4, 64), complex)
    matched = channel.matched_taps(64, 32)
    taps[0] = matched
    taps[3] = matched
    return taps


def draw_symbols(count, order, rng, period=0, iid_from=None):
    """Index pairs per polarization, periodic with period until iid_from, independent after."""
    levels = qam.num_levels(order)
    index = rng.integers(0, levels, (2, 2, count))
    if period:
        stop = count if iid_from is None else min(iid_from, count)
        block = rng.integers(0, levels, (2, 2, period))
        repeats = -(-stop // period)
        index[:, :, :stop] = np.tile(block, repeats)[:, :, :stop]
    return index


def samples(index, order, echoes, cfo, esn0, rng, tone_db=None, amplitude=AMPLITUDE):
    """Input samples of both polarizations at 480 Msps, quantized to 14 bits."""
    levels = qam.num_levels(order)
    count = index.shape[2]
    nsamples = int((count - 20) * SAMPLE_RATE / BAUD)
    scale = LEVEL_A[order] / 2048.0
    re, im = [], []
    for pol in range(2):
        symbols = ((2 * index[0, pol] - levels + 1) + 1j * (2 * index[1, pol] - levels + 1)) * scale
        wave = np.zeros(nsamples, complex)
        for delay, gain in echoes:
            wave += gain * signal.qam_waveform(symbols, BAUD, nsamples, delay=delay, rms=1.0, pulse="rrc", span=8)
        wave *= np.exp(2j * np.pi * cfo * np.arange(nsamples) / SAMPLE_RATE)
        if tone_db is not None:
            wave += channel.tone_amplitude(tone_db) * np.exp(2j * np.pi * 0.21 * BAUD * np.arange(nsamples)
                                                            / SAMPLE_RATE)
        wave += band_noise(nsamples, esn0, rng)
        part_re, part_im = signal.quantize(wave * amplitude)
        re.append(part_re)
        im.append(part_im)
    return np.array(re), np.array(im)


def band_noise(nsamples, esn0, rng):
    """Noise at Es/N0 in the band the down-converter passes, 1.5 times the symbol rate.

    White noise at the input rate is filtered as in the top-level testbench, so the density in
    the band stays at the value set by Es/N0.
    """
    sigma = math.sqrt(SAMPLE_RATE / BAUD / 10 ** (esn0 / 10) / 2)
    white = sigma * (rng.standard_normal(nsamples) + 1j * rng.standard_normal(nsamples))
    return lfilter(channel.noise_filter(NOISE_BAND * BAUD), 1.0, white)


def mmse_bound_db(level_db, esn0):
    """SINR bound of a linear equalizer of any length on 1 + a z^-k with white noise in the band."""
    a2 = 10 ** (level_db / 10)
    noise = 10 ** (-esn0 / 10)
    return 10 * math.log10(math.sqrt((1 + a2 + noise) ** 2 - 4 * a2) / noise - 1)


def handoff_db(order=3):
    """MER at which the slicer MSE meets the lock threshold of the target runs."""
    return wiener.handoff_mer_db(order, MSE_THRESHOLDS[order][0])


def default_jobs():
    """Processes for the target runs: one per core, as many as the available memory holds."""
    cores = len(os.sched_getaffinity(0))
    available = JOB_MEMORY_GB
    with open("/proc/meminfo") as meminfo:
        for line in meminfo:
            if line.startswith("MemAvailable:"):
                available = int(line.split()[1]) / 1048576
    return max(1, min(cores, int(available // JOB_MEMORY_GB)))


def acq_budget(setup, schedule_only=False, bounds_only=False):
    """Wiener bound of the 64-tap butterfly and the float loop's MER after every stage, worst polarization.

    With schedule_only, only the blind schedule runs, from the coarse delay of each polarization. With
    bounds_only, only the linear and the decision-feedback bound are computed.
    """
    order = 3
    rng = np.random.default_rng(BUDGET_SEED + setup["seed"])
    index = draw_symbols(BUDGET_SYMBOLS, order, rng)
    re, im = samples(index, order, setup["echoes"], 0.0, 30.0, rng)
    budget = wiener.Budget(wiener.equalizer_input(re, im, run_cfg(order)), wiener.symbols_of(index, order), order)
    if schedule_only:
        x = budget.x[budget.skip:]
        delays = [wiener.coarse_delay(x[:, pol * budget.ntaps:(pol + 1) * budget.ntaps], budget.s[pol, budget.skip:],
                                      budget.ntaps) for pol in range(budget.spec.npol)]
        schedule = budget.adapt(list(DFE_SCHEDULE), delays=delays)
        return {"schedule": [min(mers) for _, _, mers, _ in schedule]}
    best = budget.bound()
    joint = budget.dfe_bound()
    if bounds_only:
        return {"bound": min(row["mer_db"] for row in best), "dfe": min(row["mer_db"] for row in joint),
                "reach": reachable_mse(budget, joint)}
    stages = budget.adapt(list(BUDGET_STAGES))

    # Feedback figures at the reference symbol that the float CMA settles on
    reference = stages[3][3]
    blind = budget.dfe_at(reference)
    soft = [row["soft_db"] for row in blind]
    schedule = budget.adapt(list(DFE_SCHEDULE))
    return {"bound": min(row["mer_db"] for row in best), "delay": [row["delay"] for row in best],
            "stages": [min(mers) for _, _, mers, _ in stages],
            "dfe": min(row["mer_db"] for row in joint), "dfe_delay": [row["delay"] for row in joint],
            "reference": reference, "blind": min(row["hard_db"] for row in blind),
            "soft": None if None in soft else min(soft),
            "schedule": [min(mers) for _, _, mers, _ in schedule]}


def reachable_mse(budget, joint):
    """Slicer MSE of the worse polarization, in squared LSBs as the block reads it, after DD tracking from the
    joint MMSE taps, the better of HARD and SOFT feedback."""
    start = (np.array([row["w"] for row in joint]) / budget.scale, -np.array([row["g"] for row in joint]))
    delays = [row["delay"] for row in joint]
    figures = []
    for feedback in ("hard", "soft"):
        budget.adapt([("dd", REACH_STEP, REACH_SYMBOLS, feedback, REACH_STEP)], start=start, record=True,
                     delays=delays)
        error = budget.trace["z"][:, -REACH_MEASURE:] - budget.trace["d"][:, -REACH_MEASURE:]
        figures.append(float(np.max(np.mean(np.abs(error) ** 2, axis=1))) * (1 << 22))
    return min(figures)


def judge_model(result, index, order, rate, from_count=0, worst=None):
    """First correct lock of both polarizations from the model, and the false windows.

    worst, a list, collects the decision error rate of every judged window.
    """
    locks = result["adapt"]["locks"]
    loop = result["carrier"]
    first, false_windows = [], 0
    for pol in range(2):
        levels = qam.num_levels(order)
        sent = {"index": np.arange(index.shape[2]), "order": np.full(index.shape[2], order),
                "i": index[0, pol], "q": index[1, pol]}
        rows = np.flatnonzero(locks[pol][from_count:]) + from_count
        first.append(int(rows[0]) if rows.size else None)
        if not rows.size:
            continue
        a = LEVEL_A[order]
        rx_i = (loop["d_re"][pol, rows] // a + levels - 1) // 2
        rx_q = (loop["d_im"][pol, rows] // a + levels - 1) // 2
        offset, turns = judge.align(sent, rows, rx_i, rx_q, order)
        errors = judge.decision_errors(sent, rows, rx_i, rx_q, order, offset, turns)
        for start in range(0, rows.size, 2048):
            chunk = errors[start:start + 2048]
            if chunk.size >= 512 and worst is not None:
                worst.append(float(chunk.mean()))
            if chunk.size >= 512 and chunk.mean() > rate:
                false_windows += 1
    return first, false_windows


def print_settings(order):
    cfg = run_cfg(order)
    for unit in ("front", "adapt", "carrier", "acq", "dfe"):
        fields = ", ".join(f"{name} {value}" for name, value in cfg[unit].items()) or "reset values"
        print(f"[settings] {unit}: {fields}", flush=True)
    for unit, fields in MODEL_SETTINGS[order].items():
        print(f"[settings] {unit}, model only: " + ", ".join(f"{name} {value}" for name, value in fields.items()),
              flush=True)


def held_lock(after=0, length=HELD_LOCK):
    """Stop rule of a run: both flags set over the last `length` symbols, all of them after `after`."""
    def until(n, records):
        return n + 1 - length >= after and bool(records["locks"][:, n + 1 - length:n + 1].all())
    return until


def model_run(re, im, order, until=None, changes=None, **acq_fields):
    """Bit-true chain with the sequencer; changes, {unit: fields}, go over the settings of the run."""
    valid = np.ones(re.shape, bool)
    cfg = run_cfg(order)
    for unit, fields in MODEL_SETTINGS[order].items():
        cfg[unit].update(fields)
    cfg["acq"].update(acq_fields)
    for unit, fields in (changes or {}).items():
        cfg[unit].update(fields)
    return chain.run(re, im, valid, cfg, centre_taps(), build="large", sequencer=True, until=until)


# Acquisition target

def acq_setup(seed, kind=None):
    """Echo, offset and symbols of one seed, all drawn from the seed."""
    rng = np.random.default_rng(seed)
    delay = 3.0 if kind else float(rng.uniform(1.0, 10.0))
    level = 1.0 if kind else float(rng.uniform(-6.0, -1.0))
    phase = float(rng.uniform(0, 2 * np.pi))
    offset = float(rng.uniform(-0.01, 0.01))
    echoes = [(0.0, 1.0), (delay, 10 ** (level / 20) * np.exp(1j * phase))]
    index = draw_symbols(ACQ_LIMIT + 2000, 3, rng)
    return {"seed": seed, "kind": kind, "delay": delay, "level": level, "phase": phase, "offset": offset,
            "echoes": echoes, "index": index, "rng": rng}


def acq_case(case):
    seed, kind, budget_only, model_only = case
    order = 3
    setup = acq_setup(seed, kind)
    start = time.time()
    budget = None if model_only else acq_budget(setup, schedule_only=budget_only == "schedule",
                                                bounds_only=not budget_only)
    if budget_only:
        return {"seed": seed, "kind": kind, "delay": setup["delay"], "level": setup["level"], "phase": setup["phase"],
                "offset": setup["offset"], "budget": budget, "seconds": time.time() - start}
    re, im = samples(setup["index"], order, setup["echoes"], setup["offset"] * BAUD, 30.0, setup["rng"])
    result = model_run(re, im, order, until=held_lock())
    first, false_windows = judge_model(result, setup["index"], order, JUDGE_RATE[order])
    locked = all(f is not None and f < ACQ_LIMIT for f in first) and false_windows == 0
    states = result["adapt"]["states"]
    return {"seed": seed, "kind": kind, "delay": setup["delay"], "level": setup["level"], "phase": setup["phase"],
            "offset": setup["offset"], "first": first, "false": false_windows, "locked": locked,
            "restarts": int(result["adapt"]["seq"].restarts), "last": acq.STATE_NAMES[int(states[-1])],
            "budget": budget, "seconds": time.time() - start}


def stage_names():
    return [f"{mode} {mant}/2^{shift}" for mode, (mant, shift), _ in BUDGET_STAGES]


def schedule_names():
    return [f"{mode}+{feedback[0].upper()}" for mode, _, _, feedback, _ in DFE_SCHEDULE]


def _db(value):
    return f"{'unst':>6}" if value is None else f"{value:6.2f}"


def lock_symbol(row):
    """Symbol at which both polarizations hold lock, or None."""
    first = row["first"]
    return None if None in first else max(first)


def acq_row(row):
    name = row["seed"] if row["kind"] is None else "nmp"
    budget = row["budget"]
    line = f"{name:>5} {row['delay']:6.2f} {row['level']:6.2f} {row['offset'] * 100:+7.3f}"
    if budget is not None and "bound" not in budget:
        return line + " |" + "".join(f" {value:6.2f}" for value in budget["schedule"])
    result = (f" {row['first'][0]!s:>7} {row['first'][1]!s:>7} {lock_symbol(row)!s:>7} {row['false']:5d} "
              f"{row['restarts']:4d} {row['last']:>7} {'lock' if row['locked'] else 'miss':>5}") if "locked" in row else ""
    if budget is None:
        return line + result
    line += f" {budget['bound']:8.2f} {budget['dfe']:6.2f}"
    if "reach" in budget:
        line += f" {budget['reach']:6.0f}"
    if "locked" not in row:
        return (line + f" {budget['blind']:6.2f} {_db(budget['soft'])}"
                + "".join(f" {value:9.2f}" for value in budget["stages"]) + " |"
                + "".join(f" {value:6.2f}" for value in budget["schedule"]))
    return line + result


def acq_header(budget_only, model_only=False):
    line = f"{'seed':>5} {'delay':>6} {'level':>6} {'offset%':>7}"
    result = f" {'lock H':>7} {'lock V':>7} {'lock':>7} {'false':>5} {'rst':>4} {'state':>7} {'result':>5}"
    if budget_only == "schedule":
        return line + " |" + "".join(f" {name:>6}" for name in schedule_names())
    if model_only:
        return line + result
    line += f" {'bound dB':>8} {'DFE':>6}"
    if not budget_only:
        line += f" {'reach':>6}"
    if budget_only:
        return (line + f" {'blind':>6} {'SOFT':>6}" + "".join(f" {name:>9}" for name in stage_names()) + " |"
                + "".join(f" {name:>6}" for name in schedule_names()))
    return line + result


def bin_of(value, edges):
    for k in range(len(edges) - 1):
        if value <= edges[k + 1]:
            return k
    return len(edges) - 2


def acq_table(rows):
    """Locked seeds per echo delay and level bin."""
    print(f"[target-acq] locked seeds by echo delay (symbols) and level (dB)", flush=True)
    header = " ".join(f"{LEVEL_BINS[k]:+.1f} to {LEVEL_BINS[k + 1]:+.1f}" for k in range(len(LEVEL_BINS) - 1))
    print(f"{'delay':>12}  {header}", flush=True)
    for d in range(len(DELAY_BINS) - 1):
        cells = []
        for v in range(len(LEVEL_BINS) - 1):
            inside = [r for r in rows if bin_of(r["delay"], DELAY_BINS) == d and bin_of(r["level"], LEVEL_BINS) == v]
            cells.append(f"{sum(r['locked'] for r in inside)} of {len(inside)}".center(15))
        print(f"{DELAY_BINS[d]:5.1f} to {DELAY_BINS[d + 1]:4.1f}  {' '.join(cells)}", flush=True)


def target_acq(seeds, jobs, minutes=None, budget_only=False, model_only=False):
    began = time.time()
    handoff = handoff_db()
    what = "float budget only" if budget_only else f"DD lock within {ACQ_LIMIT} symbols"
    if budget_only == "schedule":
        what = "float blind schedule only"
    if model_only:
        what += ", bit-true model without the float budget"
    print(f"[target-acq] 256-QAM, 110 Mbaud, 30 dB, {len(seeds)} seeds and the nonminimum-phase echo, "
          f"{what}, {jobs} processes", flush=True)
    print_settings(3)
    print(f"[target-acq] hand-off threshold {handoff:.2f} dB, the MER whose slicer MSE meets ACQ_MSE_LOCK "
          f"{MSE_THRESHOLDS[3][0]}", flush=True)
    if not model_only and budget_only != "schedule":
        print(f"[target-acq] bound dB: linear butterfly, DFE: with the feedback section fed the transmitted symbols "
              f"at the best delay", flush=True)
    if not budget_only and not model_only:
        print(f"[target-acq] reach: slicer MSE of the float chain tracking with DD at {REACH_STEP[0]}/2^{REACH_STEP[1]} "
              f"from the joint MMSE taps, the better of HARD and SOFT feedback, over its last {REACH_MEASURE} symbols",
              flush=True)
    if budget_only is True:
        print(f"[target-acq] blind: the DFE bound at the reference symbol of the float CMA, SOFT: the recursion of "
              f"that solution (unst where unstable)", flush=True)
        print(f"[target-acq] float stages after the bound: " + ", ".join(
            f"{name} for {count}" for name, (_, _, count) in zip(stage_names(), BUDGET_STAGES)), flush=True)
    if budget_only:
        print(f"[target-acq] blind schedule after the bar, each stage's MER: " + ", ".join(
            f"{mode} {m}/2^{s} with {fb} feedback {fm}/2^{fs} for {count}"
            for mode, (m, s), count, fb, (fm, fs) in DFE_SCHEDULE), flush=True)
    else:
        print(f"[target-acq] lock H and lock V: first locked symbol of each polarization, lock: both locked",
              flush=True)
    header = acq_header(budget_only, model_only)
    print(header, flush=True)

    # Start the nonminimum-phase echo first, because it runs the full length
    cases = [(1000, "nonminimum", budget_only, model_only)] + [(seed, None, budget_only, model_only) for seed in seeds]
    rows = []
    stop = None if minutes is None else time.time() + 60 * minutes
    with multiprocessing.Pool(jobs, maxtasksperchild=1) as pool:
        for row in pool.imap_unordered(acq_case, cases):
            if stop is not None and time.time() > stop:
                print(f"[target-acq] stopped after {minutes} minutes, the table holds the seeds finished before",
                      flush=True)
                break
            rows.append(row)
            print(f"{acq_row(row)}  ({row['seconds']:.0f} s, {len(rows)} of {len(cases)} done)", flush=True)

    # Sort and list every seed with its bound
    seeded = sorted((r for r in rows if r["kind"] is None), key=lambda r: r["seed"])
    print(f"[target-acq] all seeds in order", flush=True)
    print(header, flush=True)
    for row in seeded + [r for r in rows if r["kind"] is not None]:
        print(acq_row(row), flush=True)
    if model_only:
        ok = judge_acq(rows, seeded, None)
    elif budget_only == "schedule":
        reached = [r["seed"] for r in seeded if r["budget"]["schedule"][-1] >= handoff]
        print(f"[target-acq] {len(reached)} of {len(seeded)} seeds end the float blind schedule at or above "
              f"{handoff:.2f} dB: {reached}", flush=True)
        ok = len(seeded) == len(seeds)
    else:
        ok = budget_summary(seeded, handoff, budget_only)
        if not budget_only:
            ok = judge_acq(rows, seeded, ok, seeds)
    print(f"[target-acq] run time {(time.time() - began) / 60:.1f} minutes with {jobs} processes", flush=True)
    return ok


def budget_summary(seeded, handoff, budget_only):
    """Seeds per bound against the hand-off threshold; returns the seeds that the linear bound owes."""
    reachable = [r["seed"] for r in seeded if r["budget"]["bound"] >= handoff]
    below = [(r["seed"], round(r["budget"]["bound"], 1)) for r in seeded if r["budget"]["bound"] < handoff]
    print(f"[target-acq] {len(reachable)} of {len(seeded)} seeds have a bound at or above {handoff:.2f} dB: "
          f"{reachable}", flush=True)
    print(f"[target-acq] seeds below the hand-off threshold (seed, bound dB): {below}", flush=True)
    if all("reach" in r["budget"] for r in seeded):
        below = [r["seed"] for r in seeded if r["budget"]["reach"] < MSE_THRESHOLDS[3][0]]
        print(f"[target-acq] {len(below)} of {len(seeded)} seeds have a reachable MSE below the lock threshold "
              f"{MSE_THRESHOLDS[3][0]}: {below}", flush=True)
    figures = (("DFE bound", "dfe"),)
    if budget_only:
        figures += (("blind DFE bound", "blind"), ("SOFT figure", "soft"))
    for name, key in figures:
        above = [r["seed"] for r in seeded if r["budget"][key] is not None and r["budget"][key] >= handoff]
        print(f"[target-acq] {len(above)} of {len(seeded)} seeds have a {name} at or above {handoff:.2f} dB",
              flush=True)
    if budget_only:
        reached = [r["seed"] for r in seeded if r["budget"]["schedule"][-1] >= handoff]
        print(f"[target-acq] {len(reached)} of {len(seeded)} seeds end the float blind schedule at or above "
              f"{handoff:.2f} dB: {reached}", flush=True)
        return len(seeded) == SEEDS
    return reachable


def judge_acq(rows, seeded, reachable, seeds=None):
    """Lock count against 38 of 40, and the seeds above the hand-off threshold that missed."""
    acq_table(seeded)
    locked = sum(r["locked"] for r in seeded)
    misses = [r["seed"] for r in seeded if not r["locked"]]
    nmp = [r for r in rows if r["kind"] is not None]
    missing = sorted(set(seeds or ()) - {r["seed"] for r in seeded})
    print(f"[target-acq] {locked} of {len(seeded)} seeds locked (target 38 of 40), nonminimum-phase echo: "
          f"{('lock at ' + str(lock_symbol(nmp[0])) if nmp[0]['locked'] else 'miss') if nmp else 'not run'}",
          flush=True)
    if missing:
        print(f"[target-acq] seeds not run: {missing}", flush=True)
    if any("budget" in r and r["budget"] is not None for r in seeded):
        print(f"[target-acq] misses (seed, linear bound dB, DFE bound dB): "
              f"{[(r['seed'], round(r['budget']['bound'], 2), round(r['budget']['dfe'], 2)) for r in seeded if not r['locked']]}",
              flush=True)
    else:
        print(f"[target-acq] misses: {misses}", flush=True)

    # Fail a run without the budget, because the seeds that the design owes are unknown
    if reachable is None:
        print(f"[target-acq] float budget not run, so the seeds above the hand-off threshold are not checked and "
              f"the run does not pass", flush=True)
        return False
    owed = [seed for seed in reachable if seed in misses]
    print(f"[target-acq] seeds above the hand-off threshold that did not lock: {owed}", flush=True)
    return locked >= 38 and len(seeded) == SEEDS and not missing and bool(nmp) and not owed


def trace_acq(seed, symbols):
    """Window-by-window trace of one seed: state, MSE, dispersion, detectors and carrier frequency."""
    order = 3
    setup = acq_setup(seed)
    setup["index"] = setup["index"][:, :, :symbols + 2000]
    re, im = samples(setup["index"], order, setup["echoes"], setup["offset"] * BAUD, 30.0, setup["rng"])
    result = model_run(re, im, order)
    ideal = -setup["offset"] * (1 << 24)
    print(f"[trace] seed {seed}: echo {setup['delay']:.2f} symbols at {setup['level']:.2f} dB, offset "
          f"{setup['offset'] * 100:+.3f} %, frequency word to reach {ideal:.0f}", flush=True)
    print(f"{'window':>7} {'state':>7} {'gear':>4} {'MSE H':>6} {'MSE V':>6} {'disp H':>7} {'disp V':>7} {'P H':>5} "
          f"{'flags':>12} {'freq H':>8} {'freq V':>8}", flush=True)
    states = result["adapt"]["states"]
    freq = result["carrier"]["freq"]
    for window in result["adapt"]["seq"].windows:
        m = window["m"]
        if m >= states.size:
            break

        # Dispersion in units of ACQ_DISP_OPEN, so it compares with the register
        disp = [window["D"][p] * (1 << 32) / max(window["P"][p], 1) ** 2 for p in range(2)]
        flags = "".join(f"{'o' if window['open'][p] else '-'}{'r' if window['ring'][p] else '-'}"
                        f"{'l' if window['line'][p] else '-'}{'g' if window['good'][p] else '-'}"
                        f"{'b' if window['bad'][p] else '-'} " for p in range(2))
        print(f"{m:7d} {acq.STATE_NAMES[states[m]]:>7} {window['gear']:4d} {window['E'][0]:6d} {window['E'][1]:6d} {disp[0]:7.0f} "
              f"{disp[1]:7.0f} {window['P'][0]:5d} {flags:>12} {freq[0, m]:8d} {freq[1, m]:8d}", flush=True)


# Schedule study at 256-QAM

# Eight seeds spread over the echo delays and levels, and the nonminimum-phase echo under its own number
STUDY_SEEDS = (0, 2, 8, 11, 13, 20, 25, 33)
STUDY_NMP = 1000
STUDY_HELD = 2048

# Schedules of the study, as changes to the settings of make target-acq
STUDY_SCHEDULES = {
    "target": {},
    "probe": {"acq": {"disp_open": 1, "t_cma": 40000}},
    "open32k": {"acq": {"disp_open": 0x8000}},
    "open32k-dd17": {"acq": {"disp_open": 0x8000, "mse_dd": acq.mse_register(17700, 3)}},
    "gears-dd17": {"acq": {"disp_open": 0x8000, "mse_dd": acq.mse_register(17700, 3), "gear_en": 1,
                           "step_gear": ((1, 14), (1, 14), (1, 15), (1, 16)),
                           "disp_gear": (0x8000, 0x8000, 0x8000)}},
}

# CMA gears with a longer last gear, faster SAG and DD steps, and a longer SAG so that a slow SAG hands off
# instead of restarting
_GEARS = STUDY_SCHEDULES["gears-dd17"]["acq"]
STUDY_SCHEDULES.update({
    "gears-sag30": {"acq": dict(_GEARS, t_sag=30000)},
    "gears-fast": {"acq": dict(_GEARS, t_sag=30000), "adapt": {"step_sag": (1, 13), "step_dd": (1, 14)}},
    "gears-dd20": {"acq": dict(_GEARS, t_sag=30000, mse_dd=acq.mse_register(20000, 3))},
    "gears-long": {"acq": dict(_GEARS, t_sag=30000, step_gear=((1, 14), (1, 15), (1, 16), (1, 17)),
                               disp_gear=(0x8000, 0x6000, 0x5000), disp_open=0x5000)},
})

# Longer DD as well, with the steps of gears-fast or larger ones, since a restart after 40,000 symbols
# cannot lock within the target's 60,000 anyway
STUDY_SCHEDULES.update({
    "fast-long": {"acq": dict(_GEARS, t_sag=30000, t_dd=30000), "adapt": {"step_sag": (1, 13), "step_dd": (1, 14)}},
    "faster-long": {"acq": dict(_GEARS, t_sag=30000, t_dd=30000), "adapt": {"step_sag": (1, 13), "step_dd": (1, 13)},
                    "dfe": {"step_hard": (1, 13)}},
    "fast-long-dd20": {"acq": dict(_GEARS, t_sag=30000, t_dd=30000, mse_dd=acq.mse_register(20000, 3)),
                       "adapt": {"step_sag": (1, 13), "step_dd": (1, 14)}},
})

# The best schedule with the integral path of the carrier loop off, for starts from a coarse frequency
STUDY_SCHEDULES["fast-long-ki0"] = dict(STUDY_SCHEDULES["fast-long"], carrier={"ki": (0, 9)})

# The same with the carrier schedule, which weights the DD detector by the decision level until lock
for _name in ("target", "open32k", "open32k-dd17", "gears-dd17", "fast-long"):
    STUDY_SCHEDULES[_name + "-weight"] = {unit: dict(fields) for unit, fields in STUDY_SCHEDULES[_name].items()}
    STUDY_SCHEDULES[_name + "-weight"].setdefault("acq", {})["car_sched"] = 1


def ideal_carrier(setup):
    """Carrier pinned to the offset of a seed: integrator at the true word, no detector pull, no integral path."""
    return {"fd_en": 0, "ki": (0, 9), "freq_init": int(round(-setup["offset"] * (1 << 24)))}


def coarse_carrier(setup, error):
    """Carrier loop started from the true word off by the fraction error, as after a coarse estimate, detector off."""
    return {"fd_en": 0, "freq_init": int(round(-setup["offset"] * (1 << 24) * (1 + error)))}


def study_changes(name, setup, ideal, coarse=None):
    changes = {unit: dict(fields) for unit, fields in STUDY_SCHEDULES[name].items()}
    if ideal:
        changes.setdefault("carrier", {}).update(ideal_carrier(setup))
    elif coarse is not None:
        changes.setdefault("carrier", {}).update(coarse_carrier(setup, coarse))
    return changes


def state_path(states):
    """First symbol and name of every state the run passed through, in order."""
    edges = [0] + [int(e) for e in np.flatnonzero(np.diff(states)) + 1]
    return [(edge, acq.STATE_NAMES[int(states[edge])]) for edge in edges]


def study_case(job):
    seed, name, ideal, coarse = job
    order = 3
    setup = acq_setup(seed, "nonminimum" if seed == STUDY_NMP else None)
    start = time.time()
    re, im = samples(setup["index"], order, setup["echoes"], setup["offset"] * BAUD, 30.0, setup["rng"])
    result = model_run(re, im, order, until=held_lock(length=STUDY_HELD),
                       changes=study_changes(name, setup, ideal, coarse))
    first, false_windows = judge_model(result, setup["index"], order, JUDGE_RATE[order])
    states = result["adapt"]["states"]
    windows = []
    for window in result["adapt"]["seq"].windows:
        m = window["m"]
        if m >= states.size:
            break
        disp = [window["D"][p] * (1 << 32) / max(window["P"][p], 1) ** 2 for p in range(2)]
        windows.append((m, acq.STATE_NAMES[int(states[m])], int(window["gear"]), [int(e) for e in window["E"][:2]],
                        disp, [int(f) for f in result["carrier"]["freq"][:2, m]]))
    return {"seed": seed, "kind": setup["kind"], "delay": setup["delay"], "level": setup["level"],
            "offset": setup["offset"], "first": first, "false": false_windows,
            "locked": all(f is not None and f < ACQ_LIMIT for f in first) and false_windows == 0,
            "restarts": int(result["adapt"]["seq"].restarts), "path": state_path(states),
            "word": int(round(-setup["offset"] * (1 << 24))),
            "windows": windows, "name": name, "seconds": time.time() - start}


def study_line(row):
    path = ", ".join(f"{state} {edge}" for edge, state in row["path"][1:])
    lock = lock_symbol(row)
    return (f"[study] {row['name']} seed {row['seed']} (echo {row['delay']:.2f} symbols at {row['level']:.2f} dB, "
            f"offset {row['offset'] * 100:+.3f} %): {'lock at ' + str(lock) if row['locked'] else 'miss'}, "
            f"first lock H/V {row['first'][0]}/{row['first'][1]}, false windows {row['false']}, "
            f"{row['restarts']} restarts, {row['seconds']:.0f} s; path {path}")


def target_study(names, seeds, jobs, ideal, windows=False, coarse=None):
    """Bit-true chain with the sequencer for every schedule and seed, lock count per schedule."""
    began = time.time()
    carrier_text = "carrier loop as set"
    if ideal:
        carrier_text = "carrier pinned to the true offset"
    elif coarse is not None:
        carrier_text = f"carrier loop started at the true word times {1 + coarse:g}, frequency detector off"
    print(f"[study] 256-QAM, 110 Mbaud, 30 dB, schedules {names}, seeds {list(seeds)}, {carrier_text}, DD lock within "
          f"{ACQ_LIMIT} symbols, {jobs} processes", flush=True)
    print_settings(3)
    for name in names:
        print(f"[study] schedule {name}: {STUDY_SCHEDULES[name] or 'the settings above'}", flush=True)
    cases = [(seed, name, ideal, coarse) for name in names for seed in seeds]
    rows = []
    with multiprocessing.Pool(jobs, maxtasksperchild=1) as pool:
        for row in pool.imap_unordered(study_case, cases):
            rows.append(row)
            print(study_line(row) + f" ({len(rows)} of {len(cases)} done)", flush=True)
            if windows:
                print(f"[study]   seed {row['seed']}: window end, state, gear, MSE H V, dispersion H V, frequency "
                      f"word H V against {row['word']}", flush=True)
                for m, state, gear, mse, disp, freq in row["windows"]:
                    print(f"[study]   {row['seed']:4d} {m:6d} {state:>7} gear {gear} MSE {mse[0]:6d} {mse[1]:6d} "
                          f"disp {disp[0]:8.0f} {disp[1]:8.0f} freq {freq[0]:8d} {freq[1]:8d}", flush=True)

    # Lock count and lock symbols per schedule
    for name in names:
        inside = sorted((r for r in rows if r["name"] == name), key=lambda r: r["seed"])
        locks = [(r["seed"], lock_symbol(r)) for r in inside if r["locked"]]
        print(f"[study] {name}: {len(locks)} of {len(inside)} locked, (seed, lock symbol) {locks}", flush=True)
    print(f"[study] run time {(time.time() - began) / 60:.1f} minutes", flush=True)
    return len(rows) == len(cases)


# Stage comparison of the float and the bit-true chain

COMPARE_SEEDS = (0, 2)
COMPARE_VARIANTS = ("float", "float ahead", "bit-true", "bit-true z")
COMPARE_STAGES = (("CMA", "cma", 24000), ("SAG", "sag", 18000), ("DD", "dd", 16000))
COMPARE_MARGIN = 200


def compare_input(seed):
    """Budget samples of a seed at zero offset through the bit-true front end and timing loop."""
    setup = acq_setup(seed)
    rng = np.random.default_rng(BUDGET_SEED + seed)
    index = draw_symbols(BUDGET_SYMBOLS, 3, rng)
    re, im = samples(index, 3, setup["echoes"], 0.0, 30.0, rng)
    cfg = run_cfg(3)
    spec = get_build("large")
    valid = np.ones(re.shape, bool)
    fronts = [front.run(re[pol], im[pol], valid[pol], [(0, cfg["front"])]) for pol in range(spec.npol)]
    x_re, x_im = zip(*(timing.align_front(f["y_re"], f["y_im"]) for f in fronts))
    tim = timing.run(np.array(x_re), np.array(x_im), [(0, cfg["timing"])], spec)
    count = tim["z_re"].shape[1] // 2 * 2
    z = tim["z_re"][:, :count] + 1j * tim["z_im"][:, :count]
    budget = wiener.Budget(z, wiener.symbols_of(index, 3), 3)
    budget.bound()
    return setup, tim, budget


def forced_run(tim, first, stop, cma_source, modes, taps, feedback):
    """Bit-true closed loop over symbols first to stop, modes forced by the host, carrier loop open.

    The taps and feedback taps are written COMPARE_MARGIN symbols into the run, where modes (a list
    of (symbol, mode) counted from that point) begin.
    """
    cfg = run_cfg(3)
    cfg["acq"]["seq_en"] = 0
    cfg["adapt"].update(mode=adapt.EQ_HOLD, cma_y=1 - cma_source)
    cfg["carrier"].update(loop_en=0, fd_en=0)
    commits = {COMPARE_MARGIN + at: {"adapt": {"mode": mode}} for at, mode in modes}
    sets = chain.committed_sets(cfg, commits)
    part = slice(2 * first, 2 * stop)
    _, loop, records = chain.closed_loop(tim["z_re"][:, part], tim["z_im"][:, part], tim["last"][part], sets, commits,
                                         [], [(COMPARE_MARGIN, taps)], centre_taps(), get_build("large"),
                                         dfe_writes={COMPARE_MARGIN: feedback})
    return loop, records


def forced_mer(loop, budget, first, stop, delays):
    """MER per polarization over the 2,048 symbols before stop, best gain and delay against the symbols."""
    mers = []
    for pol in range(2):
        z = (loop["z_re"][pol, stop - 2048:stop] + 1j * loop["z_im"][pol, stop - 2048:stop]) / 2048.0
        window = range(delays[pol] - 32, delays[pol] + 33)
        mers.append(wiener._tail_mer(z, budget.s[pol, first:], stop - 2048, window)[0])
    return mers


def compare_case(job):
    """MER at the end of CMA, SAG and DD of one seed in one chain variant."""
    seed, variant = job
    setup, tim, budget = compare_input(seed)
    delays = [row["centre"] for row in budget.best]
    if variant.startswith("float"):
        stages = [(mode, step, count, feedback, feedback_step) for (_, mode, count), (_, step, _, feedback, feedback_step)
                  in zip(COMPARE_STAGES, DFE_SCHEDULE[::2])]
        report = budget.adapt(stages, cma_before_section=variant == "float ahead")
        return {"seed": seed, "variant": variant, "mers": [mers for _, _, mers, _ in report]}

    # Run CMA from a centre spike, with the section SOFT
    cma_source = int(variant == "bit-true z")
    skip = budget.skip
    spike = np.zeros((4, 64), complex)
    spike[0, 32] = spike[3, 32] = 1 << 15
    cma_end = skip + COMPARE_STAGES[0][2]
    first = skip - COMPARE_MARGIN
    loop, records = forced_run(tim, first, cma_end, cma_source, [(0, adapt.EQ_CMA)], spike,
                               np.zeros((2, 16), complex))
    mers = [forced_mer(loop, budget, first, cma_end - first, delays)]

    # Turn the taps onto the transmitted phase, as the float chain does at the end of CMA
    taps = records["final"].copy()
    stop = cma_end - first
    for pol in range(2):
        z = loop["z_re"][pol, stop - 2048:stop] + 1j * loop["z_im"][pol, stop - 2048:stop]
        gain = np.vdot(z, budget.s[pol, cma_end - 2048 - delays[pol]:cma_end - delays[pol]])
        taps[2 * pol:2 * pol + 2] *= gain / abs(gain)
    taps = np.round(taps.real) + 1j * np.round(taps.imag)

    # Run SAG and DD from there, with the section HARD
    first = cma_end - COMPARE_MARGIN
    sag = COMPARE_STAGES[1][2]
    dd = COMPARE_STAGES[2][2]
    loop, _ = forced_run(tim, first, cma_end + sag + dd, cma_source, [(0, adapt.EQ_SAG), (sag, adapt.EQ_DD)], taps,
                         records["dfe_final"])
    for end in (sag, sag + dd):
        mers.append(forced_mer(loop, budget, first, COMPARE_MARGIN + end, delays))
    return {"seed": seed, "variant": variant, "mers": mers}


def target_compare(seeds, jobs):
    """Float and bit-true chains stage by stage on the same half-symbol samples, carrier ideal."""
    print(f"[compare] seeds {list(seeds)} at zero offset, half-symbol samples of the bit-true front end and timing "
          f"loop, host-forced CMA with SOFT feedback, SAG and DD with HARD feedback for "
          f"{', '.join(str(count) for _, _, count in COMPARE_STAGES)} symbols, carrier loop open, {jobs} processes",
          flush=True)
    print(f"[compare] float: the float budget, float ahead: the same with the CMA term taken ahead of the section, "
          f"bit-true: the model with EQ_CTRL.CMA_Y set, bit-true z: the model at the reset value", flush=True)
    rows = {}
    cases = [(seed, variant) for seed in seeds for variant in COMPARE_VARIANTS]
    with multiprocessing.Pool(jobs, maxtasksperchild=1) as pool:
        for row in pool.imap_unordered(compare_case, cases):
            rows[(row["seed"], row["variant"])] = row["mers"]
            print(f"[compare] seed {row['seed']} {row['variant']} done", flush=True)
    print(f"[compare] MER H/V in dB at the end of each stage", flush=True)
    print(f"{'seed':>4} {'stage':>5} " + " ".join(f"{name:>13}" for name in COMPARE_VARIANTS), flush=True)
    for seed in seeds:
        for stage, (name, _, _) in enumerate(COMPARE_STAGES):
            cells = [rows[(seed, variant)][stage] for variant in COMPARE_VARIANTS]
            print(f"{seed:4d} {name:>5} " + " ".join(f"{cell[0]:6.2f}/{cell[1]:6.2f}" for cell in cells), flush=True)
    return len(rows) == len(cases)


# Statistic of the ring frequency detector at 256-QAM

FD_SYMBOLS = 32_000
FD_MERS = (99.0, 30.0, 20.0, 16.0)
FD_WORD = 136_930


def fd_pairs(z, order, ring_tol, span):
    """Pair outputs of the ring frequency detector over a run of symbols, with the model's arithmetic."""
    age, ref, pairs = carrier.FD_AGE_NONE, None, []
    for value in z:
        re, im = int(round(value.real)), int(round(value.imag))
        hit, gain = carrier.ring_match(re * re + im * im, order, ring_tol)
        if not hit:
            age = min(age + 1, carrier.FD_AGE_NONE)
            continue
        w = carrier.fourth_power(re, im, gain)
        if 1 <= age <= span and ref is not None:
            pairs.append(carrier.pair_term(w[0], w[1], ref[0], ref[1], age)[0])
        ref, age = w, 1
    return np.array(pairs, float)


def target_fd():
    """Mean and spread of the detector's pair output at 256-QAM with Gaussian error, with and without offset."""
    cfg = run_cfg(3)["carrier"]
    print(f"[fd] 256-QAM, {FD_SYMBOLS} random symbols with Gaussian error per row, ring tolerance "
          f"{cfg['fd_ring_tol']}, span {cfg['fd_span']}, symbols turned by {FD_WORD} per symbol (0.816 % of the "
          f"symbol rate) or not turned", flush=True)
    print(f"[fd] {'MER dB':>6} {'word':>7} {'pairs':>6} {'mean':>8} {'std':>8} {'mean/(std/sqrt(pairs))':>22}", flush=True)
    rng = np.random.default_rng(FD_WORD)
    a = LEVEL_A[3]
    for mer in FD_MERS:
        for word in (FD_WORD, 0):
            points = ((2 * rng.integers(0, 16, FD_SYMBOLS) - 15) + 1j * (2 * rng.integers(0, 16, FD_SYMBOLS) - 15)) * a
            noise = 2048 * 10 ** (-mer / 20) / math.sqrt(2)
            z = points + noise * (rng.standard_normal(FD_SYMBOLS) + 1j * rng.standard_normal(FD_SYMBOLS))
            z *= np.exp(2j * np.pi * word / (1 << 24) * np.arange(FD_SYMBOLS))
            pairs = fd_pairs(z, 3, cfg["fd_ring_tol"], cfg["fd_span"])
            spread = pairs.std()
            score = pairs.mean() / spread * math.sqrt(pairs.size) if spread > 0 else 0.0
            print(f"[fd] {mer:6.0f} {word:7d} {pairs.size:6d} {pairs.mean():8.0f} {spread:8.0f} {score:22.1f}",
                  flush=True)
    return True


# Frequency detectors on the float CMA output

FD4_SEEDS = (0, 2, 8, 11, 13, 20, 25, 33)
# CMA of the blind schedule with SOFT feedback, longer than its state so the estimators see 24,000
# settled symbols
FD4_CMA = ("cma", (1, 14), 36000, "soft", (1, 13))
FD4_SETTLED = 12000
FD4_OFFSET = 0.01
FD4_WINDOWS = (256, 1024, 4096, 8192)
# Loop gains of the closed frequency loop, as time constants in symbols
FD4_TAUS = (500, 1000, 2000, 4000)
FD4_LAGS = (1, 8)
# Capture band of the closed loop around the offset
FD4_CAPTURE = 0.1


def float_cma_output(seed):
    """Float CMA output of a seed at zero offset, the MER at its end and that of the settled stretch."""
    setup = acq_setup(seed)
    rng = np.random.default_rng(BUDGET_SEED + seed)
    index = draw_symbols(BUDGET_SYMBOLS, 3, rng)
    re, im = samples(index, 3, setup["echoes"], 0.0, 30.0, rng)
    budget = wiener.Budget(wiener.equalizer_input(re, im, run_cfg(3)), wiener.symbols_of(index, 3), 3)
    x = budget.x[budget.skip:]
    delays = [wiener.coarse_delay(x[:, pol * budget.ntaps:(pol + 1) * budget.ntaps], budget.s[pol, budget.skip:],
                                  budget.ntaps) for pol in range(budget.spec.npol)]
    report = budget.adapt([FD4_CMA], record=True, delays=delays)
    return setup, budget.trace["z"], report[-1][2]


def fourth_power_estimate(u, normalize=False, lag=1):
    """Angle of the mean of u[n]^4 conj(u[n-lag]^4), divided by 4 lag, in cycles per symbol."""
    v = u ** 4
    if normalize:
        v = v / np.maximum(np.abs(v), 1e-12)
    return np.angle(np.sum(v[lag:] * np.conj(v[:-lag]))) / (4 * lag) / (2 * np.pi)


def periodogram_estimate(u):
    """Peak of the spectrum of u^4, four times padded and interpolated, divided by 4, in cycles per symbol."""
    size = 4 * u.size
    spectrum = np.abs(np.fft.fft(u ** 4, size)) ** 2
    peak = int(np.argmax(spectrum))
    left, centre, right = spectrum[peak - 1], spectrum[peak], spectrum[(peak + 1) % size]
    shift = 0.5 * (left - right) / (left - 2 * centre + right) if left - 2 * centre + right != 0 else 0.0
    cycles = (peak + shift) / size
    return (cycles - round(cycles)) / 4


def ring_estimate(u, gain):
    """Mean pair output of the model's ring detector over u, divided by its noiseless mean at the offset."""
    pairs = fd_pairs(u * 2048, 3, run_cfg(3)["carrier"]["fd_ring_tol"], run_cfg(3)["carrier"]["fd_span"])
    return pairs.mean() / gain if pairs.size else 0.0


def fourth_power_loop(u, tau, constant, lag=1):
    """First-order frequency loop on u driven by Im(v[n] conj(v[n-lag])), v the fourth power of the derotated
    symbol, with the gain set for a time constant of tau symbols. Returns the estimate after every symbol."""
    kf = 1.0 / (8 * np.pi * lag * tau * constant)
    phase, freq = 0.0, 0.0
    history = np.zeros(lag, complex)
    track = np.zeros(u.size)
    for n, value in enumerate(u):
        v = (value * np.exp(-2j * np.pi * phase)) ** 4
        freq += kf * (v * np.conj(history[n % lag])).imag
        history[n % lag] = v
        phase += freq
        track[n] = freq
    return track


def target_fd4(seeds, jobs):
    """Ring detector and fourth-power delay-and-multiply estimator on the float CMA output of the seeds."""
    print(f"[fd4] 256-QAM, 30 dB, seeds {list(seeds)}, float CMA {FD4_CMA[1][0]}/2^{FD4_CMA[1][1]} with SOFT feedback "
          f"for {FD4_CMA[2]} symbols at zero offset, turned by {FD4_OFFSET * 100:g} % of the symbol rate after "
          f"the equalizer; estimators on the symbols after {FD4_SETTLED}, both polarizations, {jobs} processes",
          flush=True)
    outputs = {}
    with multiprocessing.Pool(jobs) as pool:
        for setup, z, mers in pool.imap_unordered(float_cma_output, seeds):
            outputs[setup["seed"]] = (z, mers)
            print(f"[fd4] seed {setup['seed']}: CMA output {mers[0]:.2f}/{mers[1]:.2f} dB MER at its end", flush=True)

    # Noiseless gains of the two detectors at the offset
    rng = np.random.default_rng(FD_WORD)
    a = LEVEL_A[3] / 2048.0
    clean = ((2 * rng.integers(0, 16, 40000) - 15) + 1j * (2 * rng.integers(0, 16, 40000) - 15)) * a
    turn = np.exp(2j * np.pi * FD4_OFFSET * np.arange(clean.size))
    ring_gain = fd_pairs(clean * turn * 2048, 3, run_cfg(3)["carrier"]["fd_ring_tol"],
                         run_cfg(3)["carrier"]["fd_span"]).mean()
    constant = abs(np.mean(clean ** 4)) ** 2
    print(f"[fd4] noiseless ring pair mean at the offset {ring_gain:.0f}, |E s^4|^2 {constant:.4f}", flush=True)

    # Bias and spread per window length, as a fraction of the offset
    print(f"[fd4] estimate per window as a fraction of the offset (1.0 is exact), mean and spread over windows, "
          f"and the spread in frequency words (2^24 per cycle)", flush=True)
    print(f"[fd4] {'window':>6} {'count':>5} {'offset %':>8} {'detector':>16} {'mean':>7} {'spread':>7} "
          f"{'spread words':>12}", flush=True)
    for window in FD4_WINDOWS:
        for offset in (FD4_OFFSET, 0.0):
            values = {"ring": [], "fourth lag 1": [], "unit fourth": [], "fourth lag 8": [], "periodogram": []}
            for seed in seeds:
                z, _ = outputs[seed]
                for pol in range(z.shape[0]):
                    u = z[pol, FD4_SETTLED:] * np.exp(2j * np.pi * offset * np.arange(z.shape[1] - FD4_SETTLED))
                    for first in range(0, u.size - window + 1, window):
                        part = u[first:first + window]
                        values["ring"].append(ring_estimate(part, ring_gain) * FD4_OFFSET)
                        values["fourth lag 1"].append(fourth_power_estimate(part))
                        values["unit fourth"].append(fourth_power_estimate(part, normalize=True))
                        values["fourth lag 8"].append(fourth_power_estimate(part, lag=8))
                        values["periodogram"].append(periodogram_estimate(part))
            for name, found in values.items():
                found = np.array(found) / FD4_OFFSET
                print(f"[fd4] {window:6d} {found.size:5d} {offset * 100:8.2f} {name:>16} {found.mean():7.3f} "
                      f"{found.std():7.3f} {found.std() * FD4_OFFSET * (1 << 24):12.0f}", flush=True)

    # Pull-in of a closed frequency loop from zero, on the whole CMA output
    print(f"[fd4] closed fourth-power frequency loop from zero at the start of CMA, {FD4_OFFSET * 100:g} % offset: "
          f"first symbol within {FD4_CAPTURE * 100:g} % of the offset, and the mean and spread of the estimate over "
          f"the last 8,192 symbols as a fraction of the offset", flush=True)
    for lag, tau in [(lag, tau) for lag in FD4_LAGS for tau in FD4_TAUS]:
        times, means, spreads = [], [], []
        for seed in seeds:
            z, _ = outputs[seed]
            for pol in range(z.shape[0]):
                u = z[pol] * np.exp(2j * np.pi * FD4_OFFSET * np.arange(z.shape[1]))
                track = fourth_power_loop(u, tau, constant, lag) / FD4_OFFSET
                inside = np.flatnonzero(np.abs(track - 1) <= FD4_CAPTURE)
                times.append(int(inside[0]) if inside.size else None)
                means.append(track[-8192:].mean())
                spreads.append(track[-8192:].std())
        reached = [t for t in times if t is not None]
        print(f"[fd4] lag {lag}, tau {tau:5d}: {len(reached)} of {len(times)} reached, median "
              f"{int(np.median(reached)) if reached else None}, worst {max(reached) if reached else None}; end mean "
              f"{min(means):.3f} to {max(means):.3f}, spread {min(spreads):.3f} to {max(spreads):.3f}", flush=True)
    return True


# Guard statistic

GUARD_ECHO = (10.0, -1.0, 0.7)
GUARD_SYMBOLS = 60_000
GUARD_SEED = 4242
GUARD_WINDOWS = (256, 1024)
GUARD_TRIPS = {256: (1, 2, 4, 8, 16), 1024: (4, 8, 12, 16, 24, 32, 45)}


def min_soft(rows):
    values = [row["soft_db"] for row in rows]
    return None if None in values else min(values)


def guard_windows(budget, trace, win, skip=4096):
    """Per window of HARD symbols: true symbol errors, clamped decisions, slicer MSE and large errors."""
    order = budget.order
    a = LEVEL_A[order] / 2048.0
    levels = qam.num_levels(order)
    rows = []
    for pol in range(budget.spec.npol):
        z, d = trace["z"][pol], trace["d"][pol]
        n = trace["first"] + np.arange(z.size)
        wrong = np.abs(d - budget.s[pol, n - trace["delays"][pol]]) > 1e-9
        e = z - d
        edge = levels * a
        clamp = (z.real >= edge) | (z.real < -edge) | (z.imag >= edge) | (z.imag < -edge)
        large = (np.abs(e.real) > 0.75 * a) | (np.abs(e.imag) > 0.75 * a)
        for first in range(skip, z.size - win + 1, win):
            part = slice(first, first + win)
            rows.append((wrong[part].sum(), clamp[part].sum(), np.mean(np.abs(e[part]) ** 2) * (1 << 22),
                         large[part].sum()))
    return np.array(rows, float)


def target_guard():
    """HARD feedback with correct and with decided symbols fed back, window statistics of both."""
    delay, level, phase = GUARD_ECHO
    print(f"[guard] 256-QAM, 30 dB, echo {delay:g} symbols late at {level:g} dB, taps from the joint MMSE "
          f"solution, DD at 2^-18 on both sections, {GUARD_SYMBOLS} symbols", flush=True)
    rng = np.random.default_rng(GUARD_SEED)
    index = draw_symbols(GUARD_SYMBOLS, 3, rng)
    echoes = [(0.0, 1.0), (delay, 10 ** (level / 20) * np.exp(1j * phase))]
    re, im = samples(index, 3, echoes, 0.0, 30.0, rng)
    budget = wiener.Budget(wiener.equalizer_input(re, im, run_cfg(3)), wiener.symbols_of(index, 3), 3)
    linear = budget.bound()
    joint = budget.dfe_bound()
    soft = budget.dfe_at([r["delay"] for r in joint])
    print(f"[guard] linear bound {min(r['mer_db'] for r in linear):.2f} dB, DFE bound "
          f"{min(r['mer_db'] for r in joint):.2f} dB, SOFT recursion {_db(min_soft(soft))} dB", flush=True)
    start = (np.array([r["w"] for r in joint]) / budget.scale, -np.array([r["g"] for r in joint]))
    delays = [r["delay"] for r in joint]
    traces = {}
    for feedback in ("known", "hard"):
        report = budget.adapt([("dd", (1, 18), GUARD_SYMBOLS - 8000, feedback, (1, 18))], start=start, record=True,
                              delays=delays)
        traces[feedback] = dict(budget.trace, delays=delays)
        print(f"[guard] {feedback} symbols fed back: MER {min(report[-1][2]):.2f} dB over the last 2048", flush=True)
    print(f"[guard] {'window':>6} {'statistic':>9} {'correct p50':>11} {'correct p99':>11} {'HARD p50':>8} "
          f"{'HARD above p99':>14}", flush=True)
    for win in GUARD_WINDOWS:
        known = guard_windows(budget, traces["known"], win)
        hard = guard_windows(budget, traces["hard"], win)
        for column, name in enumerate(("errors", "clamps", "MSE", "large")):
            limit = np.percentile(known[:, column], 99)
            print(f"[guard] {win:6d} {name:>9} {np.median(known[:, column]):11.0f} {limit:11.0f} "
                  f"{np.median(hard[:, column]):8.0f} {np.mean(hard[:, column] > limit):14.2f}", flush=True)

    # Share of windows that trip at each threshold of the clamp count
    print(f"[guard] windows above a clamp count threshold, correct and HARD feedback", flush=True)
    for win in GUARD_WINDOWS:
        known = guard_windows(budget, traces["known"], win)[:, 1]
        hard = guard_windows(budget, traces["hard"], win)[:, 1]
        for trip in GUARD_TRIPS[win]:
            print(f"[guard] {win:6d} TRIP {trip:3d}: correct {np.mean(known > trip):5.2f}, HARD {np.mean(hard > trip):5.2f}",
                  flush=True)
    return True


# Robustness target

# The tone case whitens first and lowers the level so that tone and signal stay inside 14 bits. The
# notch leaves an MSE of 2.3 to 2.9 % of the symbol energy after lock, so its thresholds lie between
# that and the 6.7 % of a random signal.
ROBUST_CASES = {"pn63": {"period": 63}, "pn255": {"period": 255}, "pn256": {"period": 256},
                "tone": {"tone_db": 10.0, "amplitude": 700.0,
                         "acq": {"t_whiten": 8000, "mse_lock": 0x28F5C, "mse_loss": 0x33333,
                                                                  "mse_dd": 0x33333}}}
PERIODIC_SYMBOLS = 30_000
FIRST_STRETCH = 40_000


def robust_case(job):
    case, seed = job
    order = 1
    spec = ROBUST_CASES[case]
    rng = np.random.default_rng(5000 + seed)
    count = PERIODIC_SYMBOLS + IID_LIMIT
    period = spec.get("period", 0)
    index = draw_symbols(count, order, rng, period=period, iid_from=PERIODIC_SYMBOLS if period else None)
    start = time.time()
    re, im = samples(index, order, [(0.0, 1.0)], 0.0, 30.0, rng, tone_db=spec.get("tone_db"),
                     amplitude=spec.get("amplitude", AMPLITUDE))
    switch = PERIODIC_SYMBOLS if period else 0

    # Try a short stretch of independent data first, and run the whole input only without a lock there
    for stretch in (FIRST_STRETCH, IID_LIMIT):
        stop = int((switch + stretch) * SAMPLE_RATE / BAUD)
        result = model_run(re[:, :stop], im[:, :stop], order, until=held_lock(switch), **spec.get("acq", {}))
        correct, _ = judge_model(result, index, order, JUDGE_RATE[order], from_count=switch)
        if all(f is not None for f in correct):
            break
    worst = []
    first, false_windows = judge_model(result, index, order, JUDGE_RATE[order], worst=worst)
    late = not all(f is not None and f < switch + IID_LIMIT for f in correct)
    return {"case": case, "seed": seed, "first": first, "false": false_windows, "correct": correct, "late": late,
            "worst": max(worst, default=0.0),
            "symbols": int(result["feq"]["count"].size), "restarts": int(result["adapt"]["seq"].restarts),
            "seconds": time.time() - start}


def target_robust(seeds, cases, jobs, minutes=None):
    print(f"[target-robust] 16-QAM, 110 Mbaud, 30 dB, {len(seeds)} seeds per case, periodic data for "
          f"{PERIODIC_SYMBOLS} symbols, then lock within {IID_LIMIT} symbols, {jobs} processes", flush=True)
    print_settings(1)
    for case in cases:
        if "acq" in ROBUST_CASES[case]:
            print(f"[settings] acq of the {case} case: {ROBUST_CASES[case]['acq']}", flush=True)

    # Take the seeds in turn across the cases, so a run stopped early has seen every case
    jobs_list = [(case, seed) for seed in seeds for case in cases]
    rows = []
    stop = None if minutes is None else time.time() + 60 * minutes
    with multiprocessing.Pool(jobs) as pool:
        for row in pool.imap_unordered(robust_case, jobs_list):
            if stop is not None and time.time() > stop:
                print(f"[target-robust] stopped after {minutes} minutes, the table holds the seeds finished "
                      f"before", flush=True)
                break
            rows.append(row)
            print(f"[target-robust] {row['case']} seed {row['seed']}: first lock {row['first']}, false windows "
                  f"{row['false']} (worst error rate {row['worst']:.3f}), lock after the switch {row['correct']}, "
                  f"{row['restarts']} restarts, {row['symbols']} symbols run ({row['seconds']:.0f} s)", flush=True)

    # Table per case
    passed = True
    print(f"[target-robust] {'case':>6} {'seeds':>5} {'false locks':>11} {'worst rate':>10} {'late or missing':>15} "
          f"result", flush=True)
    for case in cases:
        inside = [r for r in rows if r["case"] == case]
        false_locks = sum(r["false"] > 0 for r in inside)
        worst = max((r["worst"] for r in inside), default=0.0)
        late = sorted(r["seed"] for r in inside if r["late"])
        ok = false_locks <= 1 and not late
        passed = passed and ok
        verdict = "fail" if not ok else ("pass" if len(inside) == len(seeds) else "incomplete")
        print(f"[target-robust] {case:>6} {len(inside):5d} {false_locks:11d} {worst:10.3f} {len(late):15d} "
              f"{verdict}  late or missing: {late}", flush=True)
    return passed and len(rows) == SEEDS * len(cases)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("target", choices=["acq", "robust", "guard", "compare", "fd", "fd4", "study"])
    parser.add_argument("--seeds", type=int, default=SEEDS, help="number of seeds, 40 for the target")
    parser.add_argument("--first-seed", type=int, default=0)
    parser.add_argument("--cases", nargs="*", default=list(ROBUST_CASES))
    parser.add_argument("--jobs", type=int, help="processes, by default one per core as the memory allows")
    parser.add_argument("--trace", type=int, help="trace one acquisition seed window by window")
    parser.add_argument("--symbols", type=int, default=ACQ_LIMIT, help="symbols of a trace")
    parser.add_argument("--minutes", type=float, help="stop taking results after this time and tabulate them")
    parser.add_argument("--budget", action="store_true", help="run only the float budget of the acquisition seeds")
    parser.add_argument("--schedule", action="store_true",
                        help="run only the float blind schedule of the acquisition seeds, without the bounds")
    parser.add_argument("--model-only", action="store_true",
                        help="run the acquisition seeds on the bit-true model without the float budget (never passes)")
    parser.add_argument("--schedule-name", nargs="*", default=["target"], choices=list(STUDY_SCHEDULES),
                        help="schedules of the study")
    parser.add_argument("--seed-list", type=int, nargs="*", help="seeds of the study, 1000 for the nonminimum-phase "
                        "echo")
    parser.add_argument("--ideal-carrier", action="store_true", help="pin the carrier to the true offset in the study")
    parser.add_argument("--coarse-carrier", type=float, help="start the carrier loop of the study at the true word "
                        "off by this fraction, with the frequency detector off")
    parser.add_argument("--windows", action="store_true", help="print the window metrics of every study run")
    args = parser.parse_args()
    if args.trace is not None:
        trace_acq(args.trace, args.symbols)
        return
    seeds = list(range(args.first_seed, args.first_seed + args.seeds))
    jobs = default_jobs() if args.jobs is None else max(1, args.jobs)
    if args.target == "guard":
        sys.exit(0 if target_guard() else 1)
    if args.target == "study":
        chosen = STUDY_SEEDS if args.seed_list is None else args.seed_list
        sys.exit(0 if target_study(args.schedule_name, chosen, jobs, args.ideal_carrier, args.windows,
                                   args.coarse_carrier) else 1)
    if args.target == "fd4":
        sys.exit(0 if target_fd4(FD4_SEEDS if args.seed_list is None else args.seed_list, jobs) else 1)
    if args.target == "fd":
        sys.exit(0 if target_fd() else 1)
    if args.target == "compare":
        sys.exit(0 if target_compare(seeds if args.seeds != SEEDS else COMPARE_SEEDS, jobs) else 1)
    if args.target == "acq":
        budget = "schedule" if args.schedule else args.budget
        ok = target_acq(seeds, jobs, args.minutes, budget, args.model_only)
    else:
        ok = target_robust(seeds, args.cases, jobs, args.minutes)
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
