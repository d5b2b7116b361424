"""Top-level idle mode against the bit-true chain"""

import copy
import sys
import time
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import test_acq_top as acq_top  # noqa: E402
import test_top as top  # noqa: E402
from hd_model import acq, idle  # noqa: E402
from test_acq_top import ACQ_CTRL, ACQ_STATUS, CTRL_START, acq_fields, acq_writes  # noqa: E402

CTRL_IDLE = 1 << 3
STATUS_RUNNING, STATUS_IDLE = 1 << 0, 1 << 1
ACQ_STATE_MASK = 0xF
ACQ_LOCK_MASK = 0x30000
SYMBOL_UNITS = ("feq", "adapt", "carrier", "slicer", "acq", "mon", "out")

# Short windows, so that lock and every confirmation after idle mode take a few hundred symbols
IDLE_ACQ = {"metric_win": 8, "t_settle": 600, "t_whiten": 1, "lock_windows": 3}

# Per idle period: cycles before the request, cycles in idle mode, cycles before the exit write.
# The timing unit resumes where it stopped, 65 samples after the boundary that closed the source,
# so an exit from IDLE takes its boundary at nearly the same phase every time. Exits written in
# DRAIN, with the timing unit still running, cover the other phases.
PERIODS = [(0, 900, 0), (1, 1500, 2), (2, 700, 1), (3, 1200, 3), (5, 20, 0), (6, 24, 3), (4, 30, 2),
           (7, 26, 1)]

# Idle period in which a commit is written, to be applied at the first slot after the exit
COMMIT_PERIOD = 1


def report(text):
    print(f"[idle] {text}", flush=True)


class IdleRun(top.TopRun):
    """Top-level run that records the idle request, the enables and the source."""

    folder = "tb_idle"
    tag = "idle"
    timeout = 600

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.flags.append("power_record")

    def run(self):
        records = super().run()

        # Align the power record with the input record, which closes a cycle earlier
        table = np.loadtxt(records.dir / "power.txt", dtype=np.int64, ndmin=2)[: records.cycle.size]
        assert np.array_equal(table[:, 0], records.cycle), "power and input records cover different cycles"
        records.idle, records.src_open, records.en_front, records.en_timing = (table[:, k].astype(bool)
                                                                               for k in range(1, 5))
        records.en_symbol = {name: table[:, 5 + k].astype(bool) for k, name in enumerate(SYMBOL_UNITS)}
        records.en_feq = records.en_symbol["feq"]
        return records


def edges(level):
    """Cycles where a level rises and falls."""
    step = np.diff(level.astype(np.int64))
    return np.flatnonzero(step == 1) + 1, np.flatnonzero(step == -1) + 1


def stretch_power(records, span):
    start, end = span
    return idle.Power(records.idle[start:end], records.en_front[start:end], records.src_open[start:end])


def check_power(records, span, result, label):
    """Check the recorded enables and source against the state table on the model's strobes.

    The strobes of the model come from the samples that the recorded en_front lets through. A strobe
    depends only on the enables before it, so a recording that the state table reproduces from
    those strobes is also the model's own prediction.
    """
    start, end = span
    power = stretch_power(records, span)
    on_time = power.on_time(result["timing"])
    want = idle.sequence(power.idle, on_time)
    recorded = [("en_front", "en_front", power.en_front),
                ("en_timing", "en_front", records.en_timing[start:end])]
    recorded += [(f"en_{unit}", "en_symbol", level[start:end]) for unit, level in records.en_symbol.items()]
    recorded.append(("src_open", "src_open", power.src_open))
    for name, rule, got in recorded:
        differ = np.flatnonzero(want[rule] != got)
        if differ.size:
            cycle = int(differ[0])
            state = idle.STATE_NAMES[want["state"][cycle]]
            raise AssertionError(f"{label}: {name} is {int(got[cycle])} in cycle {cycle} of the stretch, "
                                 f"the state table gives {int(want[rule][cycle])} in {state}")
    report(f"  {label}: enables and source follow the state table over {end - start} cycles")
    return power, on_time, want


def phases(power, on_time, want):
    """Entry and exit of every idle period: the state left and the phase, which is the number of
    cycles from the first cycle in which a pair boundary can be taken to the boundary taken."""
    rises, falls = edges(power.idle)
    entry = [int(on_time[on_time > rise][0] - (rise + 1)) for rise in rises if np.any(on_time > rise)]
    leave = []
    for fall in falls:
        wake = np.flatnonzero(want["state"][fall:] == idle.WAKE)
        if not wake.size:
            continue
        first = fall + int(wake[0]) + idle.WAKE_CYCLES - 1
        taken = on_time[on_time >= first]
        if taken.size:
            leave.append((idle.STATE_NAMES[want["state"][fall]], int(taken[0] - first)))
    return entry, leave


def check_counts(beats, label):
    counts = [user & 0xFFFFFFFF for _, _, user in beats]
    assert counts and counts[0] == 0, f"{label}: the first beat has count {counts[:1]}"
    assert counts == list(range(len(counts))), f"{label}: a symbol was lost or repeated"
    assert not any(user >> 36 & 1 for _, _, user in beats), f"{label}: gap flag set"


class IdleScenario:
    def __init__(self, name, baud):
        self.build = top.Build("large")
        self.baud = baud
        self.sim = IdleRun(name, self.build, baud, order=0, esn0=30.0)
        self.sim.max_cycles = 4_000_000
        self.cfg = top.run_cfg(self.build, baud, order=0)
        self.cfg["acq"] = acq_fields(**IDLE_ACQ)
        self.taps = top.centre_taps(self.build)

        # Set committed in idle mode: a narrower timing loop and another LLR scale
        self.commit = copy.deepcopy(self.cfg)
        mant, shift = self.commit["timing"]["ki"]
        self.commit["timing"]["ki"] = (mant, shift + 1)
        self.commit["slicer"]["llr_scale"] = [3000] * 6

    def start(self):
        sim = self.sim
        sim.mark("configure")
        sim.program(self.cfg)
        for addr, value in acq_writes(dict(self.cfg["acq"], seq_en=0)):
            sim.w(addr, value)
        sim.load_taps(self.taps)
        sim.commit_wait()
        sim.add("WAIT", int(2 * (self.build.ntaps + 24) * top.SAMPLE_RATE / self.baud) + 400)
        sim.mark("start")
        sim.add("MUTE", 0)
        sim.add("SRST")
        sim.add("DPWAIT")

        # Run, then hand the mode to the sequencer at a tagged symbol
        sim.w(top.CTRL, CTRL_START)
        sim.w(ACQ_CTRL, acq_writes(self.cfg["acq"])[0][1])
        sim.commit_wait()

    def wait_locked(self):
        self.sim.add("POLL", f"{ACQ_STATUS:03x}", f"{ACQ_STATE_MASK:08x}", f"{acq.LOCKED:08x}")
        self.sim.d(ACQ_STATUS)

    def idle_period(self, number, before, hold, after, commit=None):
        sim = self.sim
        sim.add("WAIT", before + 1)
        sim.mark(f"idle {number}")
        sim.w(top.CTRL, CTRL_IDLE)
        sim.add("WAIT", hold)

        # Read the sequencer and the status in idle mode
        sim.d(ACQ_STATUS)
        sim.d(top.STATUS)
        if commit is not None:
            for addr, value in top.register_writes(commit):
                sim.w(addr, value)
            sim.w(top.COMMIT, 1)
        sim.add("WAIT", after + 1)
        sim.mark(f"exit {number}")
        sim.w(top.CTRL, 0)
        sim.d(ACQ_STATUS)
        if commit is not None:
            sim.add("POLL", f"{top.COMMIT:03x}", f"{top.PENDING:08x}", "00000000")
            sim.d(top.COMMIT_DONE)

    def actions(self, records):
        done = records.reads(top.COMMIT_DONE)
        return [("commit", done[1], {"acq": {"seq_en": 1}}),
                ("commit", done[2], {"timing": self.commit["timing"], "slicer": self.commit["slicer"]})]


@pytest.mark.parametrize("baud", [110e6, 28e6], ids=["110M", "28M"])
def test_idle_periods_and_resets(baud):
    """Idle periods in lock, a software and a hard reset in idle mode, every beat against the model."""
    scenario = IdleScenario(f"idle_{int(baud / 1e6)}M", baud)
    sim = scenario.sim
    scenario.start()
    scenario.wait_locked()

    # Enter and leave idle mode in lock, each time at another phase
    for number, (before, hold, after) in enumerate(PERIODS):
        scenario.idle_period(number, before, hold, after, scenario.commit if number == COMMIT_PERIOD else None)
        scenario.wait_locked()
        sim.wait_symbols(300)

    # Software reset in idle mode and an access in the first cycle after it. The reset write clears
    # CTRL.IDLE, so idle mode is requested again right after the access.
    sim.mark("software reset in idle")
    sim.w(top.CTRL, CTRL_IDLE)
    sim.add("WAIT", 600)
    sim.add("SRST")
    sim.add("DPWAIT")
    sim.r(0x000, top.ID_VALUE)
    sim.w(top.CTRL, CTRL_IDLE)
    sim.r(top.STATUS, STATUS_IDLE, STATUS_IDLE | STATUS_RUNNING)
    sim.r(ACQ_STATUS, acq.IDLE, ACQ_STATE_MASK | ACQ_LOCK_MASK)
    sim.add("WAIT", 800)
    sim.mark("exit after software reset")
    sim.w(top.CTRL, 0)
    sim.wait_symbols(600)

    # Hard reset in idle mode, and an access in the first cycle after it
    sim.mark("hard reset in idle")
    sim.w(top.CTRL, CTRL_IDLE)
    sim.add("WAIT", 600)
    sim.add("HRST", 20)
    sim.r(0x000, top.ID_VALUE)
    sim.r(top.STATUS, 0, 0xF)
    sim.r(top.TIM_INC, 0x75555555)
    sim.r(ACQ_STATUS, acq.IDLE, ACQ_STATE_MASK | ACQ_LOCK_MASK)
    sim.wait_symbols(600)
    sim.finish()
    records = sim.run()
    top.check_invariants(records)

    spans = records.segments()
    report(f"datapath stretches {spans}")
    assert len(spans) == 4, f"expected the muted start and three stretches, found {len(spans)}"
    groups = [top.beat_segments(beats)[-3:] for beats in records.beats]

    # Both resets came in idle mode, and every enable is high from the first reset edge on
    for name, (_, end), (start, _) in (("software", spans[1], spans[2]), ("hard", spans[2], spans[3])):
        assert not records.en_front[end - 1] and not records.en_feq[end - 1], \
            f"the {name} reset came outside idle mode"
        levels = [records.en_front, records.en_timing] + list(records.en_symbol.values())
        assert all(level[end + 1:start].all() for level in levels), f"an enable is low during the {name} reset"
        report(f"{name} reset in idle mode for {start - end} cycles")
    assert all(len(group) == 3 for group in groups), "expected three count sequences after the start"

    # Stretch with the idle periods: model with the sequencer and the recorded idle request
    span = spans[1]
    result = model_stretch(records, span, scenario.cfg, scenario.taps, scenario.actions(records),
                           stretch_power(records, span))
    power, on_time, want = check_power(records, span, result, "idle periods")
    entry, leave = (values[: len(PERIODS)] for values in phases(power, on_time, want))
    report(f"  entry phases {entry}")
    report(f"  exit states and phases {leave}")
    assert len(entry) == len(PERIODS) and len(leave) == len(PERIODS)
    assert {state for state, _ in leave} == {"IDLE", "DRAIN"}, "the exits did not leave both IDLE and DRAIN"
    assert len(set(entry)) >= 3 and len({phase for _, phase in leave}) >= 3, \
        "idle periods did not cover several phases"

    for pol in range(scenario.build.npol):
        beats = groups[pol][0]
        check_counts(beats, f"pol {pol} idle periods")

        # Every admitted symbol left before the reset, because the reset came in idle mode
        assert len(beats) == len(result["tdata"][pol]), \
            f"pol {pol}: {len(beats)} beats, the model admitted {len(result['tdata'][pol])} symbols"
    compare_all(result, [group[0] for group in groups], "stretch with idle periods")

    # The commit written in idle mode tagged the first symbol after the exit
    tagged = records.reads(top.COMMIT_DONE)[2]
    fall = edges(power.idle)[1][COMMIT_PERIOD]
    first = int(np.flatnonzero(result["slot_start"] > fall)[0])
    report(f"  commit in idle mode tagged symbol {tagged}, first symbol after the exit {first}")
    assert tagged == first

    # The sequencer leaves LOCKED at each idle request and confirms lock in DD after the exit
    check_relock(records, span, result, power)

    # Every lock of the stretch gives the sent symbols. The locked stretches between idle periods
    # are about 300 beats, too short for the judge windows, so they are counted whole.
    for judged, errors in acq_top.locked_errors(records, 0, segment=-3):
        assert judged >= 1000, f"only {judged} locked beats to judge"
        assert errors <= acq_top.JUDGE_RATE[0] * judged, f"{errors} decision errors in {judged} locked beats"

    # Software reset: idle mode again right after it, then running
    taps_after = np.round(result["adapt"]["final"])
    span = spans[2]
    after_srst = copy.deepcopy(scenario.commit)
    # The reset clears STATUS.RUNNING, which holds the sequencer in IDLE as SEQ_EN = 0 does
    after_srst["acq"]["seq_en"] = 0
    result = model_stretch(records, span, after_srst, taps_after, None, stretch_power(records, span))
    power, on_time, want = check_power(records, span, result, "after the software reset")
    assert not power.idle[0] and not power.en_front.all(), "the block did not enter idle mode after the reset"
    for pol in range(scenario.build.npol):
        check_counts(groups[pol][1], f"pol {pol} after the software reset")
        assert len(groups[pol][1]) == len(result["tdata"][pol])
    compare_all(result, [group[1] for group in groups], "after the software reset")

    # Hard reset: registers at reset, idle request cleared, taps kept
    span = spans[3]
    power = stretch_power(records, span)
    assert not power.idle.any() and power.en_front.all() and power.src_open.all()
    result = model_stretch(records, span, top.reset_cfg(scenario.build), taps_after, None, power)
    check_power(records, span, result, "after the hard reset")
    for pol in range(scenario.build.npol):
        check_counts(groups[pol][2], f"pol {pol} after the hard reset")
    compare_all(result, [group[2] for group in groups], "after the hard reset")


def model_stretch(records, span, cfg, taps, actions, power):
    start, end = span
    t0 = time.time()
    result = top.chain.run(records.re[:, start:end], records.im[:, start:end],
                           records.valid[:, start:end].astype(bool), cfg, taps, actions=actions,
                           build=records.build.name, sequencer=True, power=power)
    report(f"  model: {end - start} cycles, {int(power.en_front.sum())} samples taken, "
           f"{len(result['tuser'][0])} symbols, {time.time() - t0:.1f} s")
    return result


def compare_all(result, beats, label):
    count = min(len(b) for b in beats)
    top.compare(result, beats, label, require=min(count, 200))


def check_relock(records, span, result, power):
    states = result["adapt"]["states"]
    slot_start = result["slot_start"]
    rises, falls = edges(power.idle)

    # Place the register reads in the stretch
    def reads(addr):
        return [(int(np.searchsorted(records.cycle, int(words[0]))) - span[0], int(words[2], 16))
                for words in records.apb if int(words[1], 16) == addr]

    acq_status, status = reads(ACQ_STATUS), reads(top.STATUS)
    for number, (rise, fall) in enumerate(zip(rises, falls)):
        # Model: LOCKED from the last step before the request, DD from the first step that saw it,
        # LOCKED again later. The state of slot n + 1 is the one that the step of n decided.
        before = np.flatnonzero(slot_start + idle.STEP_PHASE < rise)
        after = np.flatnonzero(slot_start > fall)
        assert before.size and after.size, f"idle {number}: no symbols around the period"
        assert states[before[-1] + 1] == acq.LOCKED, f"idle {number}: the model was not locked at the request"
        assert states[after[0]] == acq.DD, f"idle {number}: the model does not confirm lock after the exit"
        relock = after[np.flatnonzero(states[after] == acq.LOCKED)]
        assert relock.size, f"idle {number}: the model never locked again"

        # Block: DD with clear flags in idle mode and right after the exit, then LOCKED before the next request
        following = rises[number + 1] if number + 1 < len(rises) else power.idle.size
        inside = [value for row, value in acq_status if rise <= row < fall]
        later = [value for row, value in acq_status if fall <= row < following]
        assert inside and all(v & ACQ_STATE_MASK == acq.DD and not v & ACQ_LOCK_MASK for v in inside), \
            f"idle {number}: ACQ_STATUS in idle mode {[hex(v) for v in inside]}"
        flags = [value for row, value in status if rise <= row < fall]
        assert flags and all(v & STATUS_IDLE and v & STATUS_RUNNING for v in flags), \
            f"idle {number}: STATUS in idle mode {[hex(v) for v in flags]}"
        assert later and later[0] & ACQ_STATE_MASK == acq.DD, f"idle {number}: ACQ_STATUS after the exit {later[:1]}"
        assert any(v & ACQ_STATE_MASK == acq.LOCKED for v in later), f"idle {number}: no LOCKED after the exit"
        report(f"  idle {number}: DD after the exit, model locked again {int(relock[0] - after[0])} symbols later")
