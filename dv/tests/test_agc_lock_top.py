"""Top-level AGC hold while locked"""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import test_top as top  # noqa: E402
from hd_model import acq, chain, front  # noqa: E402
from test_acq_top import ACQ_CTRL, ACQ_STATUS, CTRL_START, acq_fields, acq_writes  # noqa: E402
from test_idle_top import IDLE_ACQ  # noqa: E402

SAMPLE_RATE = top.SAMPLE_RATE
BAUD = 60e6
CYCLES_PER_SYMBOL = int(SAMPLE_RATE / BAUD)
PWR_CTRL, AGC_GAIN = 0x2C0, 0x050
AGC_FREEZE_LOCKED = 1 << 1
RETRIM_WINDOWS_RESET = 4 << 8
STATUS_LOCK_H, STATUS_LOCK_V = 1 << 8, 1 << 9

# Acquisition front end of the reported case
FRONT = {"agc_en": 1, "agc_win": 5, "agc_step": 6}

# Level step while locked. The channel model has a single fade window, so the input rises by STEP_DB at
# transmitter symbol FADE_SYMBOL and falls back STEP_CYCLES later, once.
STEP_DB = 0.7
STEP_CYCLES = 400
FADE_SYMBOL = 6000
LOCK_LIMIT = 4500

# Output counts of the AGC_GAIN reads, 200 cycles apart around the level step
READ_COUNTS = list(range(4800, 6400, 25))

# Samples before a register read over which the model's gain must be steady for an exact comparison
READ_WINDOW = 64


def report(text):
    print(f"[agc-lock] {text}", flush=True)


class AgcLockRun:
    def __init__(self, build_name):
        self.build = top.Build(build_name)
        self.sim = top.TopRun(f"agc_lock_{build_name}", self.build, BAUD, order=0, esn0=30.0)
        self.sim.plusargs["fade"] = f"{FADE_SYMBOL}:{STEP_CYCLES / CYCLES_PER_SYMBOL:g}:{-STEP_DB:g}"
        self.cfg = top.run_cfg(self.build, BAUD, order=0)
        self.cfg["front"].update(FRONT)
        self.cfg["acq"] = acq_fields(**IDLE_ACQ, center_list=list(acq.DEFAULT_CENTERS[build_name]))
        self.cfg["pwr"] = {"agc_freeze_locked": 1}
        self.taps = top.centre_taps(self.build)
        self.lock_mask = STATUS_LOCK_H if self.build.small else STATUS_LOCK_H | STATUS_LOCK_V

    def script(self):
        sim = self.sim

        # Configure with the sequencer off and commit before the software reset
        sim.mark("configure")
        sim.program(self.cfg)
        sim.w(PWR_CTRL, RETRIM_WINDOWS_RESET | AGC_FREEZE_LOCKED)
        for addr, value in acq_writes(dict(self.cfg["acq"], seq_en=0)):
            sim.w(addr, value)
        sim.load_taps(self.taps)
        sim.commit_wait()
        sim.start_stream()

        # Start the sequencer at a tagged symbol
        sim.w(top.CTRL, CTRL_START)
        sim.w(ACQ_CTRL, acq_writes(self.cfg["acq"])[0][1])
        sim.commit_wait()

        # Wait for lock
        tries = LOCK_LIMIT * CYCLES_PER_SYMBOL // 2
        sim.add("POLL", f"{top.STATUS:03x}", f"{self.lock_mask:08x}", f"{self.lock_mask:08x}", f"{tries:x}")
        sim.mark("locked")
        sim.d(ACQ_STATUS)

        # Read the gain and the lock flags around the level step
        for count in READ_COUNTS:
            sim.add("COUNT", count)
            for pol in range(self.build.npol):
                sim.d(AGC_GAIN + 4 * pol)
            sim.d(top.STATUS)
        sim.d(ACQ_STATUS)
        sim.finish()

    def actions(self, records):
        tagged = records.reads(top.COMMIT_DONE)[1]
        return [("commit", tagged, {"acq": {"seq_en": 1}})]


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def register_reads(records, span, addr):
    """(sample of the stretch, value) of every read of addr."""
    return [(int(np.searchsorted(records.cycle, int(words[0]))) - span[0], int(words[2], 16))
            for words in records.apb if int(words[1], 16) == addr]


def front_alone(records, span, cfg, track, freeze_locked):
    """Front end alone on the recorded stretch, with the model's tracking edges."""
    start, end = span
    fields = dict(cfg["front"], agc_freeze_locked=freeze_locked)
    return [front.run(records.re[pol, start:end], records.im[pol, start:end],
                      records.valid[pol, start:end].astype(bool), fields, track=track)
            for pol in range(len(records.beats))]


@pytest.mark.parametrize("build_name", ["large", "small"])
def test_agc_hold_while_locked(build_name):
    run = AgcLockRun(build_name)
    run.script()
    records = run.sim.run()
    top.check_invariants(records)
    span = records.segments()[-1]

    # Model the stretch with the sequencer
    model_cfg = dict(run.cfg, acq=dict(run.cfg["acq"], seq_en=0))
    result = top.model_segment(records, span, model_cfg, run.taps, actions=run.actions(records))
    edges = chain.track_cycles(result["adapt"]["track"], result["slot_start"])
    report(f"model tracking edges (cycle, high): {edges}")
    assert edges and edges[0][1], "the model never reached LOCKED"
    assert len(edges) == 1, "the model left LOCKED during the run"
    hold = edges[0][0] + chain.FRONT_REGISTER
    samples = len(result["front"][0]["agc_gain"])

    # Check that the level step falls inside the locked stretch. The input record starts with the
    # channel, so its row is the channel's sample index.
    step_first = FADE_SYMBOL * CYCLES_PER_SYMBOL - span[0]
    step_last = step_first + STEP_CYCLES
    report(f"gain held from sample {hold}, level step at samples {step_first} to {step_last}, {samples} samples")
    assert hold + READ_WINDOW < step_first and step_last + 1000 < samples, "the level step is not inside the lock"

    # Check the size of the step on the recorded input
    start = span[0]
    power = records.re[:, start:].astype(float) ** 2 + records.im[:, start:].astype(float) ** 2
    inside = power[:, step_first + 50: step_last - 50].mean()
    around = np.concatenate([power[:, step_first - 1000: step_first], power[:, step_last: step_last + 1000]],
                            axis=1).mean()
    rise = 10 * np.log10(inside / around)
    report(f"input level {rise:+.2f} dB during the step")
    assert abs(rise - STEP_DB) < 0.3, f"input level step of {rise:+.2f} dB"

    # Check that the model holds the gain and that a run with the bit clear moves it
    track = [(cycle + chain.FRONT_REGISTER, high) for cycle, high in edges]
    held = front_alone(records, span, model_cfg, track, 1)
    free = front_alone(records, span, model_cfg, track, 0)
    for pol in range(run.build.npol):
        gain = result["front"][pol]["agc_gain"]
        assert np.array_equal(gain, held[pol]["agc_gain"]), f"pol {pol}: the chain did not carry AGC_FREEZE_LOCKED"
        before = np.unique(gain[:hold])
        locked = np.unique(gain[hold:])
        moved = np.unique(free[pol]["agc_gain"][hold:])
        report(f"  pol {pol}: model gain 0x{gain[hold]:04x} while locked, {before.size} codes before lock, "
               f"{moved.size} codes while locked with the bit clear (0x{moved.min():04x} to 0x{moved.max():04x})")
        assert locked.size == 1, f"pol {pol}: the model gain moved while locked with AGC_FREEZE_LOCKED set"
        assert before.size > 1, f"pol {pol}: the model gain did not move before lock"
        assert moved.size > 1, f"pol {pol}: the model gain did not move while locked with the bit clear"

    # Check the lock flags and the gain read while locked
    status = register_reads(records, span, top.STATUS)
    assert all(value & run.lock_mask == run.lock_mask for _, value in status), \
        f"lock lost during the reads: {[hex(value) for _, value in status]}"
    for pol in range(run.build.npol):
        gain = result["front"][pol]["agc_gain"]
        reads = register_reads(records, span, AGC_GAIN + 4 * pol)
        assert len(reads) == len(READ_COUNTS), f"pol {pol}: {len(reads)} AGC_GAIN reads"
        assert reads[0][0] > hold + READ_WINDOW, f"pol {pol}: the first read came before the hold"
        assert reads[0][0] < step_first and reads[-1][0] > step_last, f"pol {pol}: the reads miss the level step"
        seen = sorted({value for _, value in reads})
        report(f"  pol {pol}: AGC_GAIN read {len(reads)} times, values {[hex(value) for value in seen]}")
        wrong = []
        for sample, value in reads:
            # The front end shows sample n on its status outputs in cycle n + LATENCY
            shown = gain[sample - front.LATENCY - READ_WINDOW: sample - front.LATENCY + 1]
            assert np.unique(shown).size == 1, f"pol {pol}: model gain not steady before the read at {sample}"
            if signed16(value) != shown[-1]:
                wrong.append(f"sample {sample}: read 0x{value:04x}, model 0x{shown[-1] & 0xFFFF:04x}")
        assert not wrong, f"pol {pol}: AGC_GAIN differs from the model while locked: " + "; ".join(wrong[:6])

    # Compare every beat
    beats = [top.beat_segments(b)[-1] for b in records.beats]
    top.compare(result, beats, "beats with the AGC held in lock", require=READ_COUNTS[-1])
