"""Top-level tests of the whole demodulator against the bit-true chain model"""

import copy
import os
import re
import subprocess
import sys
import time
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import simrun  # noqa: E402
from hd_model import adapt, chain, channel, floatchain, judge, out, qam, signal  # noqa: E402
from hd_model import front as front_model  # noqa: E402

TB_SOURCES = ["dv/tb/hd_apb_bfm.sv", "dv/tb/hd_tx_bfm.sv", "dv/tb/hd_chan_bfm.sv",
              "dv/tb/hd_axis_sink_bfm.sv", "dv/tb/hd_tb.sv"]

# The power wrapper only watches hd_tb until its own plusargs are given, so the top-level and the
# power tests share its build of each configuration
TOP_TB, TOP_TB_SOURCES = "hd_power_tb", TB_SOURCES + ["dv/tb/hd_power_tb.sv"]

SAMPLE_RATE = 480e6

# Register offsets and fields
CTRL, STATUS, COMMIT, COMMIT_COUNT, COMMIT_DONE, ACTION_COUNT = 0x008, 0x00C, 0x010, 0x014, 0x018, 0x01C
IRQ_STATUS = 0x024
FRONT_CTRL, AGC_TARGET, FRONT_TRACK, TIM_CTRL, TIM_INC = 0x040, 0x044, 0x070, 0x080, 0x084
EQ_CTRL, EQ_FREEZE, TAP_ADDR, TAP_DATA_I, TAP_DATA_Q = 0x100, 0x104, 0x120, 0x124, 0x128
CAR_CTRL, CAR_GAIN, CAR_FREQ_INIT, ORDER, LLR_SCALE = 0x180, 0x184, 0x18C, 0x1C0, 0x1C4
CAR_TRACK, CAR_KF_LOW = 0x1A0, 0x1A4
DFE_CTRL, DFE_STEP_SOFT, DFE_STEP_HARD, DFE_STEP_TRACK = 0x340, 0x344, 0x348, 0x34C
DFE_GUARD, DFE_DWELL, DFE_STATUS = 0x350, 0x354, 0x358
SAT_COUNT = 0x400
OVF_OUT = (30, 31)
SAT_DFE, SAT_DFE_TAP, DFE_GUARD_TRIPS = (38, 39), (40, 41), (42, 43)
NSAT = 44
CTRL_SRST, CTRL_RESTART = 1 << 2, 1 << 6
PENDING = 1 << 8
ID_VALUE = 0x48440001

# Randomizer seeds of the transmitters, the testbench defaults
PN_SEED_H, PN_SEED_V = 1, 0x5A5A5


class Build:
    def __init__(self, name):
        self.name = name
        self.small = name == "small"
        self.npol = 1 if self.small else 2
        self.npath = self.npol * self.npol
        self.ntaps = 32 if self.small else 64
        self.max_order = 4 if self.small else 5
        self.undefined = self.ntaps // 2 - 1


def reset_cfg(build):
    """Committed set after a hard reset, from the reset values of the register map."""
    return {
        "front": {"dc_en": 1, "dc_shift": 12, "iq_en": 1, "iq_ovr": 0, "iq_step": 10, "iq_gain_ovr": 0,
                  "iq_phase_ovr": 0, "agc_en": 1, "agc_freeze": 0, "agc_win": 6, "agc_step": 10,
                  "agc_target": 0x400000},
        "timing": {"inc": 0x75555555, "loop_en": 1, "freeze": 0, "kp": (1, 2), "ki": (1, 10)},
        "adapt": {"init_mode": 0, "center": 16 if build.small else 32},
        "carrier": {"loop_en": 1, "freeze": 0, "kp": (1, 0), "ki": (1, 7), "freq_init": 0},
        "slicer": {"order": 0, "llr_scale": [4096] * 6},
    }


def increment(baud):
    return int(round(2 ** 32 * 2 * baud / SAMPLE_RATE))


def run_cfg(build, baud, order=0, carrier_loop=1, freq_init=0):
    """Committed set used by the tests: loops tuned for the symbol rate, LLR scale 4096."""
    cfg = reset_cfg(build)

    # Scale the timing gains with the increment to keep the loop bandwidth in symbols
    octaves = int(round(np.log2(110e6 / baud)))

    # Keep the DC notch and the AGC loop narrow against the symbol rate, so neither follows the data
    cfg["front"].update({"dc_shift": min(15, 10 + octaves), "agc_win": min(15, 6 + octaves),
                         "agc_step": min(15, 6 + octaves)})
    # The small build's detector sums one polarization instead of two, so double its gains
    mant = 2 if build.small else 1
    cfg["timing"].update({"inc": increment(baud), "kp": (mant, octaves), "ki": (mant, 10 + octaves)})
    cfg["carrier"].update({"loop_en": carrier_loop, "kp": (4, 1), "ki": (13, 9), "freq_init": freq_init})
    cfg["slicer"].update({"order": order, "llr_scale": [4096] * 6})
    return cfg


def register_writes(cfg):
    """Shadow register writes that hold a committed set."""
    front, timing, carrier = cfg["front"], cfg["timing"], cfg["carrier"]
    slicer, eq = cfg["slicer"], cfg["adapt"]
    writes = [
        (FRONT_CTRL, front["dc_en"] | front["dc_shift"] << 4 | front["iq_en"] << 8 | front["iq_ovr"] << 9
         | front["iq_step"] << 12 | front["agc_en"] << 16 | front["agc_freeze"] << 17
         | front["agc_win"] << 20 | front["agc_step"] << 24),
        (AGC_TARGET, front["agc_target"]),
        (0x048, front["iq_gain_ovr"] & 0xFFFF),
        (0x04C, front["iq_phase_ovr"] & 0xFFFF),
        (TIM_CTRL, timing["loop_en"] | timing["freeze"] << 1 | timing["kp"][0] << 8 | timing["kp"][1] << 12
         | timing["ki"][0] << 20 | timing["ki"][1] << 24),
        (TIM_INC, timing["inc"]),
        # Tracking front-end settings and timing narrowing, only where a test sets them
        *([(FRONT_TRACK, front_track_word(front))] if any(name in front for name in TRACK_FIELDS) else []),
        *([(0x08C, timing["narrow_steps"])] if "narrow_steps" in timing else []),
        *([(0x090, timing["narrow_period"])] if "narrow_period" in timing else []),
        (EQ_CTRL, eq["init_mode"] << 4 | eq["center"] << 8),
        (CAR_CTRL, carrier["loop_en"] | carrier["freeze"] << 1),
        (CAR_GAIN, carrier["kp"][0] | carrier["kp"][1] << 4 | carrier["ki"][0] << 16 | carrier["ki"][1] << 20),
        (CAR_FREQ_INIT, carrier["freq_init"] & 0xFFFFFF),
        (ORDER, slicer["order"]),
    ]
    writes += [(LLR_SCALE + 4 * k, value) for k, value in enumerate(slicer["llr_scale"])]
    if "kp_track" in carrier:
        writes.append((CAR_TRACK, step_word(carrier["kp_track"]) | step_word(carrier["ki_track"]) << 16))
        writes.append((CAR_KF_LOW, step_word(carrier["kf_low"])))
    if "dfe" in cfg:
        writes += dfe_register_writes(cfg["dfe"])
    return writes


# Fields of FRONT_TRACK from the least significant nibble up
TRACK_FIELDS = ("agc_step_track", "agc_win_track", "iq_step_track", "dc_shift_track")


def front_track_word(front):
    """FRONT_TRACK from the tracking fields of cfg.front, the model's defaults for the missing ones."""
    values = [front.get(name, front_model.DEFAULT_CFG[name]) & 15 for name in TRACK_FIELDS]
    return sum(value << (4 * k) for k, value in enumerate(values))


def step_word(step):
    mant, shift = step
    return mant | shift << 4


def dfe_register_writes(dfe):
    """Shadow register writes of the decision-feedback fields that a committed set gives."""
    writes = []
    fields = ("mode_hold", "mode_cma", "mode_sag", "mode_dd", "mode_track", "fallback", "freeze")
    if any(name in dfe for name in fields):
        ctrl = 0
        for position, name in enumerate(fields):
            ctrl |= (dfe.get(name, 0) & 3) << (2 * position)
        writes.append((DFE_CTRL, ctrl))
    for addr, name in ((DFE_STEP_SOFT, "step_soft"), (DFE_STEP_HARD, "step_hard"), (DFE_STEP_TRACK, "step_track")):
        if name in dfe:
            writes.append((addr, step_word(dfe[name])))
    if any(name in dfe for name in ("guard_en", "guard_win", "guard_loss", "guard_trip")):
        writes.append((DFE_GUARD, dfe.get("guard_en", 0) | dfe.get("guard_win", 8) << 4
                       | dfe.get("guard_loss", 0) << 8 | dfe.get("guard_trip", 16) << 16))
    if "guard_dwell" in dfe:
        writes.append((DFE_DWELL, dfe["guard_dwell"]))
    return writes


class TopRun:
    """One simulation: plusargs, the host script, and the records it leaves."""

    # Records folder, log tag, echoed testbench lines and time limit, which the power and idle runs change
    folder = "tb_top"
    tag = "top"
    echo = ("TB",)
    timeout = 1800

    def __init__(self, name, build, baud, ppm=0.0, order=0, esn0=30.0, cfo=0.0, seed=1):
        self.name = name
        self.build = build
        self.baud = baud
        self.lines = []
        self.plusargs = {"baud": baud, "ppm": ppm, "order": order, "esn0": esn0, "cfo": cfo,
                         "amplitude": 1500.0, "pn_length": 23}

        # Send different data on H and V, so that an output locked on the wrong polarization or a
        # crossed path cannot match the model by chance
        self.plusargs.update({"pn_seed_h": PN_SEED_H, "pn_seed_v": PN_SEED_V})
        self.flags = ["mute"]
        if os.environ.get("HD_DUMP_STAGES"):
            self.flags.append("dump_stages")
        self.seed = seed
        self.max_cycles = 2_000_000

    # Script steps
    def add(self, *words):
        """One script line; the testbench reads every number as hexadecimal."""
        self.lines.append(" ".join(f"{word:x}" if isinstance(word, int) else str(word) for word in words))

    def w(self, addr, data, strb=0xF, err=0):
        self.add("W", f"{addr:03x}", f"{data & 0xFFFFFFFF:08x}", f"{strb:x}", err)

    def r(self, addr, expect, mask=0xFFFFFFFF):
        self.add("R", f"{addr:03x}", f"{expect & 0xFFFFFFFF:08x}", f"{mask:08x}")

    def d(self, addr):
        self.add("D", f"{addr:03x}")

    def mark(self, text):
        self.add("MARK", text)

    def program(self, cfg):
        for addr, value in register_writes(cfg):
            self.w(addr, value)

    def load_taps(self, taps):
        self.w(TAP_ADDR, 1 << 16)
        for path in range(self.build.npath):
            for k in range(self.build.ntaps):
                value = taps[path, k]
                self.w(TAP_DATA_I, int(value.real) & 0x3FFFF)
                self.w(TAP_DATA_Q, int(value.imag) & 0x3FFFF)

    def read_taps(self):
        self.w(TAP_ADDR, 1 << 16)
        for _ in range(self.build.npath * self.build.ntaps):
            self.d(TAP_DATA_I)
            self.d(TAP_DATA_Q)

    def commit_wait(self, at=None):
        if at is None:
            self.w(COMMIT, 1)
        else:
            self.w(COMMIT_COUNT, at)
            self.w(COMMIT, 3)
        self.add("POLL", f"{COMMIT:03x}", f"{PENDING:08x}", "00000000")
        self.d(COMMIT_DONE)

    def preamble(self, cfg, taps, zero_cycles=None):
        """Configure while the input is muted, then start the stream with a software reset.

        The muted input fills every delay line with zeros, so the first symbols after the reset
        match a model that starts from empty lines.
        """
        self.mark("configure")
        self.r(0x000, ID_VALUE)
        self.program(cfg)
        self.load_taps(taps)
        self.commit_wait()
        self.start_stream(zero_cycles)
        self.r(0x000, ID_VALUE)

    def start_stream(self, zero_cycles=None):
        """Let the muted input fill every delay line with zeros, then unmute and reset."""
        if zero_cycles is None:
            zero_cycles = int(2 * (self.build.ntaps + 24) * SAMPLE_RATE / self.baud) + 400
        self.add("WAIT", zero_cycles)
        self.mark("start")
        self.add("MUTE", 0)
        self.add("SRST")
        self.add("DPWAIT")

    def commit_schedule(self, cfg, schedule, program=None):
        """Commit each (symbol, change) of schedule at its symbol after the start; returns that symbol.

        program writes the shadow registers of a whole set, the common writes by default.
        """
        current = cfg
        elapsed = 0
        for at, change in schedule:
            self.wait_symbols(at - elapsed)
            elapsed = at
            current = chain._merge(current, change)
            (program or self.program)(current)
            self.commit_wait()
        return elapsed

    def wait_symbols(self, count):
        self.add("WAIT", int(count * SAMPLE_RATE / self.baud) + 1)

    def finish(self):
        for pol in range(self.build.npol):
            self.d(SAT_COUNT + 4 * OVF_OUT[pol])
        self.d(COMMIT)

    # Simulation
    def band_limit_noise(self, run_dir):
        """Limit the noise to the channel band, as the tuner filter in front of the converter does."""
        path = run_dir / "noise_filter.txt"
        channel.write_noise_filter(path, channel.noise_filter(1.5 * self.baud))
        self.plusargs["noise_filter"] = path

    def testbench(self):
        return build_top(self.build.name)

    def run(self):
        binary = self.testbench()
        run_dir = simrun.BUILD / f"{self.folder}_{self.build.name}" / self.name
        run_dir.mkdir(parents=True, exist_ok=True)
        self.band_limit_noise(run_dir)
        (run_dir / "script.txt").write_text("\n".join(self.lines) + "\n")
        args = [f"+{key}={value}" for key, value in self.plusargs.items()]
        args += [f"+{flag}" for flag in self.flags]
        args += [f"+script={run_dir / 'script.txt'}", f"+outdir={run_dir}", f"+max_cycles={self.max_cycles}"]
        print(f"[{self.tag}] {self.name}: simulating {self.build.name} build at {self.baud / 1e6:g} Mbaud", flush=True)
        start = time.time()
        cmd = [str(binary), f"+verilator+seed+{self.seed}", "+verilator+rand+reset+2",
               "+verilator+error+limit+1000"] + args + simrun.coverage_args(binary)
        result = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                timeout=self.timeout, cwd=run_dir)
        (run_dir / "sim.log").write_text(result.stdout)
        lines = result.stdout.splitlines()
        for line in lines:
            if line.startswith(self.echo) or "Error" in line or "ERROR" in line:
                print(f"[{self.tag}]   {line}", flush=True)
        print(f"[{self.tag}] {self.name}: {time.time() - start:.1f} s, exit {result.returncode}", flush=True)
        if "TB:" not in result.stdout:
            print(result.stdout[-3000:], flush=True)
            raise AssertionError(f"{self.name}: simulation did not start (exit {result.returncode})")
        return Records(run_dir, self.build, result)


class Records:
    """Parsed records of one run."""

    def __init__(self, run_dir, build, result):
        self.dir = run_dir
        self.build = build
        self.stdout = result.stdout
        self.passed = result.returncode == 0 and "TB PASSED" in result.stdout and "%Error" not in result.stdout
        converters = {3 + 2 * p + 1: (lambda text: int(text, 16)) for p in range(build.npol)}
        table = np.loadtxt(run_dir / "input.txt", dtype=np.int64, ndmin=2, converters=converters)
        self.cycle = table[:, 0]
        self.rst = table[:, 1]
        self.dp = table[:, 2]
        self.valid = np.stack([table[:, 3 + 2 * p] for p in range(build.npol)])
        words = np.stack([table[:, 4 + 2 * p] for p in range(build.npol)])
        self.re = ((words & 0x3FFF) ^ 0x2000) - 0x2000
        self.im = (((words >> 16) & 0x3FFF) ^ 0x2000) - 0x2000
        self.beats = [self._beats(run_dir / f"beats_{'hv'[p]}.txt") for p in range(build.npol)]
        self.events = [line.split(" ", 1) for line in (run_dir / "events.txt").read_text().splitlines()]
        self.apb = [line.split() for line in (run_dir / "apb.txt").read_text().splitlines()]

    @staticmethod
    def _beats(path):
        beats = []
        for line in path.read_text().splitlines():
            if line.startswith("#"):
                continue
            cycle, tdata, tuser = line.split()
            beats.append((int(cycle), int(tdata, 16), int(tuser, 16)))
        return beats

    def segments(self):
        """(start row, end row) of every stretch with the datapath out of reset."""
        spans = []
        start = None
        for row in range(self.dp.size):
            if self.dp[row] and start is None and row > 0 and not self.dp[row - 1]:
                start = row
            elif not self.dp[row] and start is not None:
                spans.append((start, row))
                start = None
        if start is not None:
            spans.append((start, self.dp.size))
        return spans

    def reads(self, addr):
        return [int(words[2], 16) for words in self.apb if int(words[1], 16) == addr]

    def event_values(self, name):
        return [(int(cycle), text) for cycle, text in self.events if text.startswith(name)]


def beat_segments(beats):
    """Split a beat list where the count sequence restarts after a reset."""
    groups = [[]]
    last = None
    for beat in beats:
        count = beat[2] & 0xFFFFFFFF
        if last is not None and count <= last and count < 0x80000000 and last - count < 0x80000000:
            groups.append([])
        groups[-1].append(beat)
        last = count
    return groups


def model_segment(records, span, cfg, taps, actions=None):
    """Bit-true model of one stretch between resets.

    Every stretch starts from empty equalizer lines. After the muted start this follows from the
    zeros in the lines. After a reset in mid-traffic the datapath description leaves the line
    content undefined, and the block was seen to restart from an empty line, so the comparison also
    covers the first symbols after each reset and the carrier loop that they feed.
    """
    start, end = span
    re = records.re[:, start:end]
    im = records.im[:, start:end]
    valid = records.valid[:, start:end].astype(bool)
    t0 = time.time()
    result = chain.run(re, im, valid, cfg, taps, actions=actions, build=records.build.name, sequencer=True)
    print(f"[top]   model: {end - start} samples, {len(result['tuser'][0])} symbols, {time.time() - t0:.1f} s",
          flush=True)
    return result


def compare(result, beats, label, skip_below=0, require=100):
    """Compare beats with the model by count; returns the number compared."""
    compared = 0
    mismatches = []
    tdata = result["tdata"]
    tuser = result["tuser"]
    for pol, pol_beats in enumerate(beats):
        for cycle, data, user in pol_beats:
            count = user & 0xFFFFFFFF
            if count < skip_below:
                continue
            if count >= len(tdata[pol]):
                mismatches.append(f"pol {pol} count {count} beyond the model's {len(tdata[pol])} symbols")
                continue
            want_user = tuser[pol][count]
            if data != tdata[pol][count] or (user & ~(1 << 36)) != want_user:
                mismatches.append(
                    f"pol {pol} count {count} cycle {cycle}: tdata {data:018x} tuser {user:010x}, "
                    f"model tdata {tdata[pol][count]:018x} tuser {want_user:010x}")
            compared += 1
    print(f"[top]   {label}: {compared} beats compared, {len(mismatches)} mismatches", flush=True)
    for text in mismatches[:8]:
        print(f"[top]     {text}", flush=True)
    assert compared >= require, f"{label}: only {compared} beats compared"
    assert not mismatches, f"{label}: {len(mismatches)} beats differ from the model"
    return compared


def mer_db(z, d):
    return 10 * np.log10(np.mean(np.abs(d) ** 2) / max(np.mean(np.abs(z - d) ** 2), 1e-9))


def mer_report(result, label, records=None, span=None, cfg=None, taps=None, actions=None, settle=0.5):
    """MER of the bit-true and of the floating-point chain on the same samples and symbols.

    Both figures are taken from the rotator output against the decisions, over the symbols after the
    first `settle` fraction of the run. Returns (bit-true, floating-point) lists per polarization; the
    second is None without the records.
    """
    loop = result["carrier"]
    bit = []
    for pol in range(len(loop["z_re"])):
        z = loop["z_re"][pol] + 1j * loop["z_im"][pol]
        d = loop["d_re"][pol] + 1j * loop["d_im"][pol]
        first = int(z.size * settle)
        bit.append(mer_db(z[first:], d[first:]))
    text = ", ".join(f"{v:.2f} dB" for v in bit)
    flt_mer = None
    if records is not None:
        start, end = span
        flt = floatchain.run(records.re[:, start:end], records.im[:, start:end],
                             records.valid[:, start:end].astype(bool), cfg, taps, actions=actions,
                             build=records.build.name, switch_cycle=result["switch_cycle"])
        flt_mer = []
        for pol in range(len(bit)):
            z, d = flt["z"][pol], flt["d"][pol]
            first = int(z.size * settle)
            flt_mer.append(mer_db(z[first:], d[first:]))
        text += "; floating-point chain " + ", ".join(f"{v:.2f} dB" for v in flt_mer)
    print(f"[top]   {label}: MER {text}", flush=True)
    return bit, flt_mer


class AccuracyMissed(AssertionError):
    """The MER missed the accuracy target, with every beat bit-exact."""


def check_loss(bit, flt, limit=1.0):
    """Fail on an implementation loss above `limit` dB against the floating-point chain."""
    for pol, (b, f) in enumerate(zip(bit, flt)):
        assert b >= f - limit, f"pol {pol}: bit-true MER {b:.2f} dB, {f - b:.2f} dB below the floating-point chain"


class DecisionsWrong(AssertionError):
    """Decision errors outside the judge's bounds against the sent symbols, with every beat bit-exact."""


def judge_decisions(records, result, beats, order, from_count, until=1 << 32, pols=None):
    """Judge the decisions of the beats with counts from from_count up to until against the sent symbols.

    The slicer input of the same symbols comes from the model, which the beats match bit for bit.
    Returns the judge.error_verdict of each polarization in pols (every one by default).
    """
    loop = result["carrier"]
    verdicts = []
    for pol in range(len(beats)) if pols is None else pols:
        pol_beats = beats[pol]
        tx = judge.read_tx(records.dir / f"tx_{'hv'[pol]}.txt")
        kept = [beat for beat in pol_beats if from_count <= (beat[2] & 0xFFFFFFFF) < until]
        assert len(kept) >= 500, f"pol {pol}: only {len(kept)} beats to judge"
        rx = judge.beat_decisions(kept)
        offset, turns = judge.align(tx, rx["count"], rx["i"], rx["q"], order)
        errors = judge.decision_errors(tx, rx["count"], rx["i"], rx["q"], order, offset, turns)
        points = judge.sent_points(tx, rx["count"], order, offset, turns)
        soft = loop["z_re"][pol][rx["count"]] + 1j * loop["z_im"][pol][rx["count"]]
        verdict = judge.error_verdict(errors, soft, points, order)
        print(f"[top]   pol {pol}, order code {order}: {verdict['errors']} decision errors in {verdict['symbols']} "
              f"from count {from_count}, MER against the sent symbols {verdict['mer_db']:.2f} dB, Gaussian rate "
              f"{verdict['predicted']:.2e}, bounds {verdict['lower']} to {verdict['upper']}", flush=True)
        verdicts.append(verdict)
    return verdicts


def misjudged(verdicts, label):
    """Text of every verdict outside its bounds, empty when all pass."""
    return [f"{label} pol {pol}: {v['errors']} errors in {v['symbols']}, bounds {v['lower']} to {v['upper']} "
            f"at {v['mer_db']:.2f} dB" for pol, v in enumerate(verdicts) if not v["passed"]]


def check_decisions(verdicts, label):
    wrong = misjudged(verdicts, label)
    assert not wrong, "; ".join(wrong)


_BUILT = {}


def build_top(name, threads=None):
    if name not in _BUILT:
        defines, sources = simrun.file_list(name)
        print(f"[top] building the {name} testbench", flush=True)
        _BUILT[name] = simrun.build(f"tb_top_{name}", TOP_TB, sources + TOP_TB_SOURCES, defines, threads=threads)
    return _BUILT[name]


def centre_taps(build, scale=1.0):
    taps = np.zeros((build.npath, build.ntaps), complex)
    centre = build.ntaps // 2
    matched = channel.matched_taps(build.ntaps, centre, gain=scale)
    taps[0] = matched
    if build.npath > 1:
        taps[3] = matched
    return taps


def random_taps(build, rng, scale=3000):
    values = rng.integers(-scale, scale + 1, size=(build.npath, build.ntaps, 2))
    taps = values[..., 0] + 1j * values[..., 1]
    centre = build.ntaps // 2
    taps[0, centre] += 1 << 14
    if build.npath > 1:
        taps[3, centre] += 1 << 14
    return taps


def check_invariants(records):
    assert records.passed, f"testbench reported a failure, see {records.dir / 'sim.log'}"


def drops_from_beats(beats):
    total = 0
    for group in beat_segments(beats):
        last = None
        for _, _, user in group:
            count = user & 0xFFFFFFFF
            if user >> 36 & 1:
                total += count - (last + 1 if last is not None else 0)
            last = count
    return total


def the_build(name):
    return Build(name)


# QPSK at three symbol rates with clock and carrier offsets

QPSK_CASES = [("large", 110e6, 200.0), ("large", 28e6, -200.0), ("large", 6e6, 200.0),
              ("small", 110e6, 200.0)]


@pytest.mark.parametrize("build_name,baud,ppm", QPSK_CASES, ids=["110M", "28M", "6M", "small_110M"])
def test_qpsk_rates(build_name, baud, ppm):
    run_qpsk(build_name, baud, ppm)


def run_qpsk(build_name, baud, ppm, run_class=TopRun, name=None, flags=()):
    """QPSK with fixed centre taps, every beat against the model; returns the beats compared."""
    build = Build(build_name)
    nsym = 3000 if baud > 10e6 else 1500
    sim = run_class(name or f"qpsk_{int(baud / 1e6)}M", build, baud, ppm=ppm, order=0, esn0=25.0, cfo=2000.0)
    sim.flags += list(flags)
    cfg = run_cfg(build, baud, order=0)
    taps = centre_taps(build)
    sim.preamble(cfg, taps)
    sim.wait_symbols(nsym)
    sim.finish()
    records = sim.run()
    spans = records.segments()
    print(f"[top]   segments {spans}", flush=True)
    result = model_segment(records, spans[-1], cfg, taps)
    beats = [beat_segments(b)[-1] for b in records.beats]
    compared = compare(result, beats, "QPSK beats", require=nsym // 2)
    mer, flt = mer_report(result, "QPSK", records, spans[-1], cfg, taps)
    check_invariants(records)

    # Check that every output delivers one unbroken run of counts after the reset
    for pol, pol_beats in enumerate(beats):
        counts = np.array([user & 0xFFFFFFFF for _, _, user in pol_beats])
        gaps = sum(user >> 36 & 1 for _, _, user in pol_beats)
        print(f"[top]   pol {pol}: counts {counts[0]} to {counts[-1]} in {counts.size} beats, {gaps} gap flags",
              flush=True)
        assert counts.size >= nsym // 2, f"pol {pol}: only {counts.size} beats after the reset"
        assert np.all(np.diff(counts) == 1) and gaps == 0, f"pol {pol}: counts skip or repeat after the reset"
    assert min(mer) > 12.0, f"MER {mer} too low for QPSK at Es/N0 25 dB"
    check_loss(mer, flt)

    # Judge the decisions of the second half against the sent symbols
    check_decisions(judge_decisions(records, result, beats, 0, nsym // 2), "QPSK")
    return compared


# Every order on a flat channel

def every_order_run(build, order, prefix="order", dense=False):
    """Run one order code at 40 dB, check it against the model, and judge the decisions of the last 40 %.

    With dense the front end starts and steps as DENSE_START and DENSE_SCHEDULE give, over
    DENSE_SYMBOLS. Returns the records, the model result, the beats and the verdicts.
    """
    tx_order = min(order, build.max_order)
    nsym = DENSE_SYMBOLS if dense else 4500
    sim = TopRun(f"{prefix}_{order}", build, 110e6, order=tx_order, esn0=40.0)
    cfg = run_cfg(build, 110e6, order=order, carrier_loop=0)
    schedule = CLOSE_CARRIER
    if dense:
        cfg["front"].update(DENSE_START, agc_target=int(qam.mean_energy(tx_order)))
        schedule = DENSE_SCHEDULE
    taps = centre_taps(build)
    sim.preamble(cfg, taps)

    # Close the carrier loop once the AGC and the timing loop have settled, as the sequencer's
    # settle state does, so the decision-directed detector starts near the true lock point
    def program_loops(current):
        for addr, value in register_writes(current):
            if addr in (CAR_CTRL, FRONT_CTRL):
                sim.w(addr, value)

    sim.wait_symbols(nsym - sim.commit_schedule(cfg, schedule, program=program_loops))
    sim.finish()
    records = sim.run()
    spans = records.segments()
    done = records.reads(COMMIT_DONE)[-len(schedule):]
    actions = [("commit", symbol, change) for symbol, (_, change) in zip(done, schedule)]
    result = model_segment(records, spans[-1], cfg, taps, actions=actions)
    beats = [beat_segments(b)[-1] for b in records.beats]
    compare(result, beats, f"order code {order}", require=600)
    orders = {beat[2] >> 32 & 7 for pol in beats for beat in pol}
    assert orders == {tx_order}, f"TUSER order {orders}, expected {tx_order}"
    mer, flt = mer_report(result, f"order code {order}", records, spans[-1], cfg, taps, actions=actions,
                          settle=0.6)
    check_invariants(records)
    check_loss(mer, flt)
    verdicts = judge_decisions(records, result, beats, tx_order, int(0.6 * nsym))
    return records, result, beats, verdicts


CLOSE_CARRIER = [(1500, {"carrier": {"loop_en": 1}})]


@pytest.mark.parametrize("build_name", ["large", "small"])
def test_every_order(build_name):
    build = Build(build_name)
    wrong = []
    for order in range(6):
        verdicts = every_order_run(build, order)[3]
        if order <= 3:
            wrong += misjudged(verdicts, f"order code {order}")
    assert not wrong, "; ".join(wrong)


# Front end of the dense orders: the AGC aimed at the order's mean energy from the start, then its step
# and the IQ step raised in two gears, by symbols after the start. Fixed taps cannot take out a gain
# error, and at 4096-QAM a gain error of 1 % moves the outermost level by 0.6 of a half level spacing.
# With the QPSK loops of run_cfg the AGC gain wanders by about 2 % over 64 symbols, and a single change
# from AGC_STEP 8 to 12 keeps the error of that moment for thousands of symbols, so either way most
# 4096-QAM decisions are wrong.
DENSE_START = {"agc_win": 8, "agc_step": 8, "iq_step": 13, "dc_shift": 15}
DENSE_SCHEDULE = [(1500, {"carrier": {"loop_en": 1}, "front": {"agc_step": 10}}),
                  (4000, {"front": {"agc_step": 12, "iq_step": 14}})]
DENSE_SYMBOLS = 9000


@pytest.mark.parametrize("build_name", ["large", "small"])
def test_every_order_dense_decisions(build_name):
    build = Build(build_name)
    wrong = []
    for order in sorted({min(code, build.max_order) for code in (4, 5)}):
        wrong += misjudged(every_order_run(build, order, prefix="dense_order", dense=True)[3], f"order code {order}")
    if wrong:
        raise DecisionsWrong(f"decision errors outside the judge's bounds: {'; '.join(wrong)}")


def model_dense_run(build, order, seed):
    """Bit-true chain on a synthesized flat channel at 40 dB with the dense front-end schedule.

    The input follows the testbench: root-raised-cosine pulses, noise limited to 1.5 times the symbol
    rate and an amplitude of 1,500. Returns the model result and the sent symbols of each
    polarization in the format of judge.read_tx.
    """
    baud = 110e6
    rng = np.random.default_rng(seed)
    samples = int(DENSE_SYMBOLS * SAMPLE_RATE / baud)
    levels = qam.num_levels(order)
    sent, re, im = [], [], []
    for _ in range(build.npol):
        index_i, index_q = rng.integers(0, levels, (2, DENSE_SYMBOLS + 40))
        points = qam.index_to_value(index_i, order) + 1j * qam.index_to_value(index_q, order)
        wave = signal.qam_waveform(points / 2048.0, baud, samples, span=channel.SPAN, rms=1.0, pulse="rrc")

        # Add white noise at the Es/N0 of the testbench and limit it to the channel band
        sigma = np.sqrt(SAMPLE_RATE / baud / 10 ** 4.0 / 2)
        noise = sigma * (rng.normal(size=samples + 300) + 1j * rng.normal(size=samples + 300))
        noise = np.convolve(noise, channel.noise_filter(1.5 * baud))[300:300 + samples]
        part_re, part_im = signal.quantize((wave + noise) * 1500.0)
        re.append(part_re)
        im.append(part_im)
        sent.append({"index": np.arange(index_i.size), "order": np.full(index_i.size, order), "i": index_i,
                     "q": index_q})
    cfg = run_cfg(build, baud, order=order, carrier_loop=0)
    cfg["front"].update(DENSE_START, agc_target=int(qam.mean_energy(order)))
    actions = [("commit", at, change) for at, change in DENSE_SCHEDULE]
    result = chain.run(np.array(re), np.array(im), np.ones((build.npol, samples), bool), cfg, centre_taps(build),
                       actions=actions, build=build.name, sequencer=True)
    return result, sent


def slip_outer(index, order):
    """Indices with the outermost level of the axis pulled in by one level."""
    outer = qam.num_levels(order) - 1
    return np.where(index == 0, 1, np.where(index == outer, outer - 1, index))


def test_judge_fails_gain_slip():
    """A one-level gain error at the outer points of 4096-QAM fails the judge, the same decisions pass."""
    build = Build("large")
    order = 5
    result, sent = model_dense_run(build, order, seed=1)
    loop = result["carrier"]
    first = int(0.6 * DENSE_SYMBOLS)
    for pol in range(build.npol):
        beats = [(0, data, user) for data, user in zip(result["tdata"][pol][first:], result["tuser"][pol][first:])]
        rx = judge.beat_decisions(beats)
        offset, turns = judge.align(sent[pol], rx["count"], rx["i"], rx["q"], order)
        points = judge.sent_points(sent[pol], rx["count"], order, offset, turns)
        soft = loop["z_re"][pol][rx["count"]] + 1j * loop["z_im"][pol][rx["count"]]

        # Judge the decisions as they are and with the outer levels slipped
        verdicts = []
        for index_i, index_q in ((rx["i"], rx["q"]), (slip_outer(rx["i"], order), slip_outer(rx["q"], order))):
            errors = judge.decision_errors(sent[pol], rx["count"], index_i, index_q, order, offset, turns)
            verdicts.append(judge.error_verdict(errors, soft, points, order))
        plain, slipped = verdicts
        print(f"[top]   pol {pol}: MER against the sent symbols {plain['mer_db']:.2f} dB, bounds {plain['lower']} "
              f"to {plain['upper']}, {plain['errors']} errors as decided, {slipped['errors']} with the outer levels "
              f"slipped", flush=True)
        assert plain["passed"], f"pol {pol}: the judge fails the decisions of a correct run"
        assert not slipped["passed"], f"pol {pol}: the judge passes the decisions with the outer levels slipped"


# Accuracy at 4096-QAM on a flat channel

@pytest.mark.xfail(strict=True, raises=AccuracyMissed,
                   reason="with the AGC target at the order's energy and the DD weight for pull-in only, "
                   "the beats are bit-exact but the MER is 36.91 and 36.75 dB (floating-point chain 36.79 and "
                   "35.94 dB), below 39 dB. The timing loop costs about 1 dB (see the accuracy section of the "
                   "datapath document)")
def test_4096_accuracy():
    from test_accuracy_top import acquire_cfg, start_tracked, tracked_actions
    build = Build("large")
    baud = 110e6
    nsym = 12000
    sim = TopRun("accuracy_4096", build, baud, order=5, esn0=42.0, cfo=2000.0)
    sim.max_cycles = 20_000_000
    cfg = acquire_cfg(build, baud)
    taps = centre_taps(build)
    start_tracked(sim, cfg, taps, nsym)
    records = sim.run()
    span = records.segments()[-1]
    actions = tracked_actions(records)
    print(f"[top]   tracking schedule committed at symbols {[symbol for _, symbol, _ in actions]}", flush=True)
    result = model_segment(records, span, cfg, taps, actions=actions)
    beats = [beat_segments(b)[-1] for b in records.beats]
    compare(result, beats, "4096-QAM beats", require=nsym // 2)
    mer, flt = mer_report(result, "4096-QAM", records, span, cfg, taps, actions=actions)
    check_invariants(records)
    if min(mer) < 39.0 or any(b < f - 0.3 for b, f in zip(mer, flt)):
        raise AccuracyMissed(f"MER {mer} at 4096-QAM and Es/N0 42 dB, floating-point chain {flt}")


# Backpressure, overflow and an order change at a count taken from TUSER

def test_backpressure_order_change():
    build = Build("large")
    baud = 110e6
    sim = TopRun("backpressure", build, baud, order=5, esn0=40.0)
    cfg = run_cfg(build, baud, order=5)
    taps = centre_taps(build)
    sim.preamble(cfg, taps)
    # Keep V's ready rate below the symbol rate, so that random TREADY alone fills its buffer
    sim.mark("random ready with long stalls on H, slow random ready on V")
    sim.add("READY", 0, 600, 2, 200, 4000)
    sim.add("READY", 1, 100, 0, 1, 1)
    sim.wait_symbols(6000)
    sim.mark("moderate ready, order change at a count from TUSER")
    sim.add("READY", 0, 700, 0, 1, 1)
    sim.add("READY", 1, 700, 0, 1, 1)
    sim.wait_symbols(3000)
    sim.w(ORDER, 0)
    sim.add("WCOUNT", f"{COMMIT_COUNT:03x}", 2600)
    sim.w(COMMIT, 3)
    sim.add("POLL", f"{COMMIT:03x}", f"{PENDING:08x}", "00000000")
    sim.d(COMMIT_DONE)
    sim.d(COMMIT)
    sim.wait_symbols(2000)
    sim.add("READY", 0, 1000, 0, 1, 1)
    sim.add("READY", 1, 1000, 0, 1, 1)
    sim.wait_symbols(3000)
    sim.finish()
    sim.max_cycles = 4_000_000
    records = sim.run()
    spans = records.segments()

    # Commit target from the count seen in TUSER
    base = [text for _, text in records.event_values("WCOUNT")]
    assert base, "no WCOUNT event"
    target = int(base[0].split()[2]) + 2600
    done = records.reads(COMMIT_DONE)[-1]
    commit_state = records.reads(COMMIT)[0]
    print(f"[top]   commit target {target}, COMMIT_DONE {done}, COMMIT 0x{commit_state:08x}", flush=True)
    actions = [("commit", target, {"slicer": {"order": 0}})]
    result = model_segment(records, spans[-1], cfg, taps, actions=actions)
    beats = [beat_segments(b)[-1] for b in records.beats]
    compare(result, beats, "backpressure beats", require=4000)

    # Order switches exactly at the target
    for pol, pol_beats in enumerate(beats):
        first_qpsk = next((b for b in pol_beats if (b[2] >> 32 & 7) == 0), None)
        assert first_qpsk is not None, f"pol {pol}: no QPSK beat"
        assert first_qpsk[2] & 0xFFFFFFFF == target, \
            f"pol {pol}: first QPSK beat has count {first_qpsk[2] & 0xFFFFFFFF}, expected {target}"
        assert all((b[2] >> 32 & 7) == 5 for b in pol_beats if (b[2] & 0xFFFFFFFF) < target)

    # Drops seen in TUSER equal the overflow counters, and some drops happened
    for pol in range(build.npol):
        counted = records.reads(SAT_COUNT + 4 * OVF_OUT[pol])[-1]
        seen = drops_from_beats(records.beats[pol])
        gaps = sum(1 for b in records.beats[pol] if b[2] >> 36 & 1)
        print(f"[top]   pol {pol}: {seen} drops in {gaps} gaps, counter {counted}", flush=True)
        assert seen == counted
        assert gaps > 0, "the stalls caused no overflow"
    assert done == target
    check_invariants(records)


# Resets in mid-traffic

def test_resets_mid_traffic():
    build = Build("large")
    baud = 110e6
    rng = np.random.default_rng(7)
    sim = TopRun("resets", build, baud, order=0, esn0=30.0)
    cfg = run_cfg(build, baud, order=0)
    taps = random_taps(build, rng)
    sim.preamble(cfg, taps)
    sim.add("READY", 0, 800, 0, 1, 1)
    sim.wait_symbols(1500)

    # Wait out the 8 reset cycles instead of DPWAIT, which returns in the first cycle after the
    # reset, so that the read's setup phase falls in that cycle
    sim.mark("software reset in mid-traffic")
    sim.add("SRST")
    sim.add("WAIT", 8)
    sim.r(0x000, ID_VALUE)
    sim.r(ORDER, 0)
    sim.wait_symbols(1500)

    sim.mark("hard reset in mid-traffic")
    sim.add("HRST", 20)
    sim.r(0x000, ID_VALUE)
    sim.r(TIM_INC, 0x75555555)
    sim.r(TIM_CTRL, 0x0A102101)
    sim.r(STATUS, 0, 0xF)
    sim.wait_symbols(800)
    sim.read_taps()
    sim.wait_symbols(800)
    sim.finish()
    records = sim.run()
    spans = records.segments()[1:]
    print(f"[top]   segments {spans}", flush=True)
    assert len(spans) == 3, f"expected three datapath segments after the start, found {len(spans)}"
    groups = [beat_segments(b)[-3:] for b in records.beats]

    # Taps survive both resets
    words = records.reads(TAP_DATA_I), records.reads(TAP_DATA_Q)
    read = np.array([((i ^ 0x80000000) - 0x80000000) + 1j * ((q ^ 0x80000000) - 0x80000000)
                     for i, q in zip(*words)]).reshape(build.npath, build.ntaps)
    assert np.array_equal(read, taps), "taps read back after the resets differ from the taps loaded"

    # First segment from zero lines, then each reset continues from the line left behind
    first = model_segment(records, spans[0], cfg, taps)
    compare(first, [g[0] for g in groups], "before the software reset", require=1000)
    second = model_segment(records, spans[1], cfg, taps)
    compare(second, [g[1] for g in groups], "after the software reset", require=1000)
    third = model_segment(records, spans[2], reset_cfg(build), taps)
    compare(third, [g[-1] for g in groups], "after the hard reset", require=1000)
    for pol in range(build.npol):
        assert groups[pol][1][0][2] & 0xFFFFFFFF in (0,) or groups[pol][1][0][2] >> 36 & 1
    check_invariants(records)


def cover_tag_flight():
    """TAG_FLIGHT of hd_cover_regs, the count of flight cycles that cg_srst_flight bins."""
    text = (simrun.ROOT / "dv" / "tb" / "hd_cover_regs.sv").read_text()
    match = re.search(r"parameter\s+int\s+TAG_FLIGHT\s*=\s*(\d+)", text)
    assert match, "no TAG_FLIGHT parameter in hd_cover_regs.sv"
    return int(match.group(1))


def test_srst_in_commit_flight():
    build = Build("large")
    baud = 110e6
    sim = TopRun("commit_flight", build, baud, order=1, esn0=35.0)
    set_a = run_cfg(build, baud, order=1)
    set_b = copy.deepcopy(set_a)
    set_b["slicer"].update({"order": 2, "llr_scale": [4096, 3000, 5000, 4096, 4096, 4096]})
    set_b["carrier"].update({"kp": (3, 1), "freq_init": 300})
    taps = centre_taps(build)
    sim.preamble(set_a, taps)
    sim.wait_symbols(400)
    sim.program(set_b)
    sim.w(COMMIT, 1)
    sim.add("FLIGHT")
    sim.add("POLL", f"{COMMIT:03x}", f"{PENDING:08x}", "00000000")
    sim.d(COMMIT_DONE)
    sim.wait_symbols(300)
    flight_guess = 60
    sets = []
    for delay in range(flight_guess):
        new = set_b if delay % 2 == 0 else set_a
        sim.program(new)
        sim.w(COMMIT, 1)
        sim.add("TAGSRST", delay)
        sim.add("DPWAIT")
        sim.r(COMMIT, 0, PENDING)
        sim.d(COMMIT_DONE)
        sim.wait_symbols(200)
        sets.append(new)
    sim.finish()
    sim.max_cycles = 4_000_000
    records = sim.run()
    flights = [int(text.split()[1]) for _, text in records.event_values("TAG_FLIGHT")]
    print(f"[top]   tag flight {flights} cycles, reset delays 0 to {flight_guess - 1}", flush=True)
    assert flights and flights[0] + 3 <= flight_guess, "the delay sweep does not cover the tag flight"

    # Fail on a flight longer than the cover bins, whose extra cycles would go unbinned unnoticed
    binned = cover_tag_flight()
    print(f"[top]   cg_srst_flight bins {binned} cycles", flush=True)
    assert max(flights) <= binned, (f"tag flight of {max(flights)} cycles exceeds TAG_FLIGHT {binned} of "
                                    "hd_cover_regs, so cg_srst_flight misses the cycles past it")
    spans = records.segments()[1:]
    assert len(spans) == flight_guess + 1, f"{len(spans)} segments"
    groups = [beat_segments(b)[-len(spans):] for b in records.beats]

    # Each stretch starts on the committed set and ends with the tag of the next commit
    done = records.reads(COMMIT_DONE)
    actions = [("commit", done[1], set_b), ("commit", done[2], sets[0])]
    result = model_segment(records, spans[0], set_a, taps, actions=actions)
    compare(result, [g[0] for g in groups], "segment 0", require=300)
    for index, new in enumerate(sets):
        following = [("commit", done[3 + index], sets[index + 1])] if index + 1 < len(sets) else None
        result = model_segment(records, spans[index + 1], new, taps, actions=following)
        compare(result, [g[index + 1] for g in groups], f"reset {index} cycles after the tag", require=150)
        limit = done[3 + index] if following else 1 << 32
        orders = {b[2] >> 32 & 7 for g in groups for b in g[index + 1] if b[2] & 0xFFFFFFFF < limit}
        assert orders == {new["slicer"]["order"]}, f"delay {index}: orders {orders}"
    check_invariants(records)


def test_srst_between_slots_6mbaud():
    build = Build("large")
    baud = 6e6
    sim = TopRun("srst_between_slots", build, baud, order=0, esn0=30.0)
    cfg = run_cfg(build, baud, order=0)
    taps = centre_taps(build)
    sim.preamble(cfg, taps)
    sim.wait_symbols(400)
    sim.add("SLOTSRST", 500, 20)
    sim.add("DPWAIT")
    sim.r(0x000, ID_VALUE)
    sim.wait_symbols(600)
    sim.finish()
    records = sim.run()
    spans = records.segments()[1:]
    groups = [beat_segments(b)[-2:] for b in records.beats]
    assert len(spans) == 2
    first = model_segment(records, spans[0], cfg, taps)
    compare(first, [g[0] for g in groups], "before the reset", require=300)
    second = model_segment(records, spans[1], cfg, taps)
    for pol in range(build.npol):
        assert groups[pol][1][0][2] & 0xFFFFFFFF == 0, "output did not restart at count 0"
    compare(second, [g[1] for g in groups], "after the reset between slots", require=400)
    check_invariants(records)


def long_stall(symbols, name):
    build = Build("large")
    baud = 110e6
    sim = TopRun(name, build, baud, order=0, esn0=30.0)
    cfg = run_cfg(build, baud, order=0)
    taps = centre_taps(build)
    sim.preamble(cfg, taps)
    sim.wait_symbols(300)
    sim.add("HOLD", 0, 1)
    sim.add("HOLD", 1, 1)
    sim.add("SNAPBEAT")
    sim.wait_symbols(symbols)
    sim.add("HOLD", 0, 0)
    sim.add("HOLD", 1, 0)
    sim.wait_symbols(3000)
    sim.finish()
    sim.max_cycles = int(symbols * SAMPLE_RATE / baud) + 2_000_000
    records = sim.run()
    spans = records.segments()
    result = model_segment(records, spans[-1], cfg, taps)
    beats = [beat_segments(b)[-1] for b in records.beats]
    compare(result, beats, "stall beats", require=2000)
    release = [cycle for cycle, text in records.event_values("HOLD") if text.split()[2] == "0"][0]
    for pol in range(build.npol):
        after = [b for b in beats[pol] if b[0] >= release]
        gap_index = next(i for i, b in enumerate(after) if b[2] >> 36 & 1)
        kept = after[:gap_index]
        first = kept[0][2] & 0xFFFFFFFF
        gap_count = after[gap_index][2] & 0xFFFFFFFF
        drops = records.reads(SAT_COUNT + 4 * OVF_OUT[pol])[-1]
        print(f"[top]   pol {pol}: kept {len(kept)} from count {first}, gap beat count {gap_count}, "
              f"{drops} drops counted", flush=True)
        assert len(kept) == 2048, "buffer did not keep exactly 2048 symbols"
        assert [b[2] & 0xFFFFFFFF for b in kept] == list(range(first, first + 2048))
        assert gap_count == first + 2048 + drops
    check_invariants(records)


def test_long_stall_reduced():
    long_stall(6000, "stall_short")


@pytest.mark.slow
def test_long_stall_full():
    long_stall(70000, "stall_full")


def test_srst_with_offered_beat():
    build = Build("large")
    baud = 110e6
    sim = TopRun("srst_offered", build, baud, order=0, esn0=30.0)
    cfg = run_cfg(build, baud, order=0)
    taps = centre_taps(build)
    sim.preamble(cfg, taps)
    sim.wait_symbols(300)
    sim.add("HOLD", 0, 1)
    sim.add("HOLD", 1, 1)
    sim.wait_symbols(500)
    sim.add("SNAPBEAT")
    sim.add("SRST")
    sim.add("DPWAIT")
    sim.wait_symbols(300)
    sim.add("HOLD", 0, 0)
    sim.add("HOLD", 1, 0)
    sim.wait_symbols(1000)
    sim.finish()
    records = sim.run()
    spans = records.segments()
    offers = [text.split() for _, text in records.event_values("OFFER")]
    srst_cycle = records.event_values("SRST")[-1][0]
    for pol in range(build.npol):
        _, _, valid, tdata, tuser = offers[pol]
        assert valid == "1", "no beat offered when the reset was written"
        after = [b for b in records.beats[pol] if b[0] > srst_cycle]
        assert after[0][1] == int(tdata, 16) and after[0][2] == int(tuser, 16), \
            "the offered beat changed across the software reset"
        assert after[1][2] & 0xFFFFFFFF == 0 and not after[1][2] >> 36 & 1, \
            f"first new beat has count {after[1][2] & 0xFFFFFFFF}, expected 0 without gap"
    spans = spans[1:]
    first = model_segment(records, spans[0], cfg, taps)
    second = model_segment(records, spans[1], cfg, taps)
    groups = [beat_segments(b) for b in records.beats]
    compare(second, [g[-1] for g in groups], "after the reset", require=1000)
    check_invariants(records)


def test_singular_restart_auto():
    build = Build("large")
    baud = 110e6
    rng = np.random.default_rng(11)
    sim = TopRun("singular_restart", build, baud, order=0, esn0=30.0)
    cfg = run_cfg(build, baud, order=0)
    centre = build.ntaps // 2
    taps = np.zeros((4, build.ntaps), complex)
    taps[0] = rng.integers(-300, 300, build.ntaps) + 1j * rng.integers(-300, 300, build.ntaps)
    taps[1] = channel.matched_taps(build.ntaps, centre - 3) + 1j * rng.integers(-900, 900, build.ntaps)
    taps[2] = rng.integers(-2000, 2000, build.ntaps) + 1j * rng.integers(-2000, 2000, build.ntaps)
    taps[3] = channel.matched_taps(build.ntaps, centre + 1) + 1j * rng.integers(-900, 900, build.ntaps)
    taps[3, 5] = -(1 << 17) + 1j * 7
    taps[2, 9] = -(1 << 17) + 1j * 5
    sim.preamble(cfg, taps)
    sim.wait_symbols(200)
    restart_cfg = copy.deepcopy(cfg)
    restart_cfg["adapt"].update({"init_mode": 3, "center": centre - 2})
    sim.w(EQ_CTRL, 3 << 4 | (centre - 2) << 8)
    sim.commit_wait()
    sim.wait_symbols(10)
    sim.w(CTRL, CTRL_RESTART)
    sim.add("POLL", f"{STATUS:03x}", "00000008", "00000000")
    sim.d(ACTION_COUNT)
    sim.read_taps()
    sim.wait_symbols(500)
    sim.finish()
    records = sim.run()
    expected = adapt.init_taps(taps, "auto", centre - 2, "large")
    assert expected["mode"] == adapt.INIT_KEEP_V
    words = records.reads(TAP_DATA_I), records.reads(TAP_DATA_Q)
    read = np.array([((i ^ 0x80000000) - 0x80000000) + 1j * ((q ^ 0x80000000) - 0x80000000)
                     for i, q in zip(*words)]).reshape(4, build.ntaps)
    bad = np.argwhere(read != expected["taps"])
    for path, k in bad[:8]:
        print(f"[top]   tap {path}/{k}: read {read[path, k]}, model {expected['taps'][path, k]}", flush=True)
    assert bad.size == 0, "taps after the INIT_AUTO restart differ from the model"
    action = records.reads(ACTION_COUNT)[-1]
    done = records.reads(COMMIT_DONE)
    spans = records.segments()
    actions = [("commit", done[-1], {"adapt": restart_cfg["adapt"]}), ("restart", action)]
    result = model_segment(records, spans[-1], cfg, taps, actions=actions)
    beats = [beat_segments(b)[-1] for b in records.beats]
    compare(result, beats, "beats across the restart", require=500)
    check_invariants(records)
