#!/usr/bin/env python3
"""Acquisition and robustness target runs"""

import argparse
import math
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "dv" / "model"))
from hd_model import acq, chain, channel, judge, qam, signal  # noqa: E402
from hd_model.params import LEVEL_A  # noqa: E402

SAMPLE_RATE = 480e6
BAUD = 110e6
AMPLITUDE = 1500.0
SEEDS = 40
ACQ_LIMIT = 60_000
IID_LIMIT = 200_000
JUDGE_RATE = {1: 0.01, 3: 0.5}

# Lock and loss thresholds below the MSE of a random point on the grid, 1/(M - 1) of 2^22
MSE_THRESHOLDS = {1: (0xA3D7, 0x147AE), 3: (6291, 12583)}

# Sequencer settings of the target runs
TARGET_ACQ = {"seq_en": 1, "auto_retry": 1, "max_restarts": 8, "metric_win": 10, "lock_windows": 3,
              "loss_windows": 3, "t_settle": 1000, "t_whiten": 1, "t_cma": 20000, "t_sag": 10000, "t_dd": 10000,
              "t_holdoff": 1000}


def run_cfg(order):
    """Committed set of the runs: loops tuned for 110 Mbaud, sequencer on."""
    return {
        "front": {"dc_en": 1, "dc_shift": 12, "iq_en": 1, "iq_ovr": 0, "iq_step": 10, "iq_gain_ovr": 0,
                  "iq_phase_ovr": 0, "agc_en": 1, "agc_freeze": 0, "agc_win": 6, "agc_step": 10,
                  "agc_target": 0x400000},
        "timing": {"inc": signal.timing_increment(BAUD), "loop_en": 1, "freeze": 0, "kp": (1, 0), "ki": (1, 10)},
        "adapt": {"mode": 0, "init_mode": 0, "center": 32},
        "carrier": {"loop_en": 1, "freeze": 0, "kp": (4, 1), "ki": (13, 9), "freq_init": 0, "fd_en": 1,
                    "fd_span": 8, "fd_ring_tol": 128, "kf": (1, 2)},
        "slicer": {"order": order, "llr_scale": [4096] * 6},
        "acq": dict(TARGET_ACQ, mse_lock=MSE_THRESHOLDS[order][0], mse_loss=MSE_THRESHOLDS[order][1]),
    }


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
        sigma = math.sqrt(SAMPLE_RATE / BAUD / 10 ** (esn0 / 10) / 2)
        wave += sigma * (rng.standard_normal(nsamples) + 1j * rng.standard_normal(nsamples))
        part_re, part_im = signal.quantize(wave * amplitude)
        re.append(part_re)
        im.append(part_im)
    return np.array(re), np.array(im)


def mmse_bound_db(level_db, esn0):
    """SINR bound of any linear equalizer on 1 + a z^-k, from the architecture's formula."""
    a2 = 10 ** (level_db / 10)
    noise = 10 ** (-esn0 / 10)
    return 10 * math.log10(math.sqrt((1 + a2 + noise) ** 2 - 4 * a2) / noise - 1)


def judge_model(result, index, order, rate, from_count=0):
    """First correct lock of both polarizations from the model, and the false windows."""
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
            if chunk.size >= 512 and chunk.mean() > rate:
                false_windows += 1
    return first, false_windows


def model_run(re, im, order, **acq_fields):
    valid = np.ones(re.shape, bool)
    cfg = run_cfg(order)
    cfg["acq"].update(acq_fields)
    return chain.run(re, im, valid, cfg, centre_taps(), build="large", sequencer=True)


def target_acq(seeds):
    order = 3
    print(f"[target-acq] 256-QAM, 110 Mbaud, 30 dB, {len(seeds)} seeds and the nonminimum-phase echo, "
          f"lock within {ACQ_LIMIT} symbols", flush=True)
    print(f"{'seed':>5} {'delay':>6} {'level':>6} {'phase':>6} {'offset':>8} {'lock H':>7} {'lock V':>7} "
          f"{'false':>5} {'bound dB':>8} {'result':>7}", flush=True)
    cases = [(seed, None) for seed in seeds] + [(1000, "nonminimum")]
    locked = 0
    misses = []
    for seed, kind in cases:
        rng = np.random.default_rng(seed)
        delay = 3.0 if kind else float(rng.uniform(1.0, 10.0))
        level = 1.0 if kind else float(rng.uniform(-6.0, -1.0))
        phase = float(rng.uniform(0, 2 * np.pi))
        offset = float(rng.uniform(-0.01, 0.01))
        echoes = [(0.0, 1.0), (delay, 10 ** (level / 20) * np.exp(1j * phase))]
        index = draw_symbols(ACQ_LIMIT + 2000, order, rng)
        start = time.time()
        re, im = samples(index, order, echoes, offset * BAUD, 30.0, rng)
        result = model_run(re, im, order)
        first, false_windows = judge_model(result, index, order, JUDGE_RATE[order])
        ok = all(f is not None and f < ACQ_LIMIT for f in first) and false_windows == 0
        if kind is None:
            locked += ok
        if not ok:
            misses.append(seed)
        bound = mmse_bound_db(level, 30.0) if level < 0 else float("nan")
        print(f"{seed if kind is None else 'nmp':>5} {delay:6.2f} {level:6.2f} {phase:6.2f} {offset:8.4f} "
              f"{str(first[0]):>7} {str(first[1]):>7} {false_windows:5d} {bound:8.1f} "
              f"{'lock' if ok else 'miss':>7}  ({time.time() - start:.0f} s)", flush=True)
    print(f"[target-acq] {locked} of {len(seeds)} seeds locked (target 38 of 40), misses: {misses}", flush=True)
    return locked >= 38 and len(seeds) == SEEDS


# The tone case whitens first and lowers the level so that tone and signal stay inside 14 bits
ROBUST_CASES = {"pn63": {"period": 63}, "pn255": {"period": 255}, "pn256": {"period": 256},
                "tone": {"tone_db": 10.0, "amplitude": 700.0, "t_whiten": 8000}}


def target_robust(seeds, cases, periodic_symbols=30000):
    order = 1
    print(f"[target-robust] 16-QAM, 110 Mbaud, 30 dB, {len(seeds)} seeds per case, periodic data for "
          f"{periodic_symbols} symbols, then lock within {IID_LIMIT} symbols", flush=True)
    passed = True
    for case in cases:
        spec = ROBUST_CASES[case]
        false_locks, late = 0, []
        for seed in seeds:
            rng = np.random.default_rng(5000 + seed)
            count = periodic_symbols + IID_LIMIT
            period = spec.get("period", 0)
            index = draw_symbols(count, order, rng, period=period, iid_from=periodic_symbols if period else None)
            start = time.time()
            re, im = samples(index, order, [(0.0, 1.0)], 0.0, 30.0, rng, tone_db=spec.get("tone_db"),
                             amplitude=spec.get("amplitude", AMPLITUDE))
            result = model_run(re, im, order, t_whiten=spec.get("t_whiten", TARGET_ACQ["t_whiten"]))
            first, false_windows = judge_model(result, index, order, JUDGE_RATE[order])
            switch = periodic_symbols if period else 0
            correct, _ = judge_model(result, index, order, JUDGE_RATE[order], from_count=switch)
            false_locks += false_windows > 0
            if not all(f is not None and f < switch + IID_LIMIT for f in correct):
                late.append(seed)
            print(f"[target-robust] {case} seed {seed}: first lock {first}, false windows {false_windows}, "
                  f"lock after the switch {correct} ({time.time() - start:.0f} s)", flush=True)
        ok = false_locks <= 1 and not late
        passed = passed and ok
        print(f"[target-robust] {case}: {false_locks} false locks in {len(seeds)} seeds (at most 1), "
              f"late or missing locks {late}, {'pass' if ok else 'fail'}", flush=True)
    return passed and len(seeds) == SEEDS


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("target", choices=["acq", "robust"])
    parser.add_argument("--seeds", type=int, default=SEEDS, help="number of seeds, 40 for the target")
    parser.add_argument("--cases", nargs="*", default=list(ROBUST_CASES))
    args = parser.parse_args()
    seeds = list(range(args.seeds))
    if args.target == "acq":
        ok = target_acq(seeds)
    else:
        ok = target_robust(seeds, args.cases)
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
