"""Top-level frequency estimator runs"""

import sys
import time
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import test_acq_top as acq_top  # noqa: E402
import test_idle_top as idle_top  # noqa: E402
import test_top as top  # noqa: E402
from hd_model import acq, chain, channel, judge, registers  # noqa: E402
from test_acq_top import ACQ_CTRL, ACQ_STATUS, CTRL_START, acq_writes  # noqa: E402
from test_adapt_top import read_tap_words, read_taps  # noqa: E402
from test_carrier_top import signed24  # noqa: E402

SAMPLE_RATE = top.SAMPLE_RATE
BAUD = 110e6
CAR_FREQ = 0x190
FRONT_TRACK, CAR_FE, CAR_FE_STAGES = 0x070, 0x1A8, 0x1AC
SAT_CAR_FE = (registers.SAT_INDEX["SAT_CAR_FE_H"], registers.SAT_INDEX["SAT_CAR_FE_V"])
CTRL_IDLE = idle_top.CTRL_IDLE
PHASE_UNITS = 1 << 24

# Sequencer timers of the CI runs: a short settle and no whitening, the rest at reset
CI_TIMERS = {"t_settle": 500, "t_whiten": 1}

# Runs at 6 Mbaud are cut to this many symbols after the ladder in the CI variant
CI_AFTER_LADDER = 6000


def report(text):
    print(f"[fe] {text}", flush=True)


def ladder_length(carrier):
    """Symbols from the first of stage 0 to the load of the last stage, and the last stage's B."""
    stages = carrier["fe_stage"][: carrier["fe_last"] + 1]
    return sum((1 << (stage["b"] + stage["n"])) + acq.FE_GAP - 1 for stage in stages) + 1, stages[-1]["b"]


def capture(b):
    """Largest residual in phase units per symbol that a stage with blocks of 2^b keeps inside half a turn."""
    return PHASE_UNITS // (8 << b)


def fe_words(carrier):
    """CAR_FE and CAR_FE_STAGES for the estimator fields of a committed set."""
    control = carrier["fe_en"] | carrier["fe_last"] << 2 | carrier["fe_start"] << 16
    stages = sum((stage["b"] | stage["n"] << 4) << (8 * index) for index, stage in enumerate(carrier["fe_stage"]))
    return [(CAR_FE, control), (CAR_FE_STAGES, stages)]


def front_track_word(front):
    return (front["agc_step_track"] | front["agc_win_track"] << 4 | front["iq_step_track"] << 8
            | front["dc_shift_track"] << 12)


def rate_cfg(build, baud, order):
    """Register reset values, the order and CAR_FE.EN. Away from 110 Mbaud the front end and timing
    loop take the rate settings of the other top-level tests, because the reset values serve 110 Mbaud."""
    cfg = registers.reset_cfg(build.name)
    cfg["slicer"]["order"] = order
    cfg["carrier"]["fe_en"] = 1
    if baud != BAUD:
        rated = top.run_cfg(build, baud, order=order)
        cfg["front"].update(rated["front"])
        cfg["timing"].update(rated["timing"])
    return cfg


class FeScenario:
    """Acquisition with the estimator from the register reset values.

    Only the order, CAR_FE.EN, SEQ_EN and the listed changes are written. The sequencer is handed
    the stream at a tagged symbol, as in the other acquisition scenarios.
    """

    run_class = top.TopRun

    def __init__(self, name, order, offset, baud=BAUD, build="large", esn0=30.0, seed=1, acq_fields=None,
                 carrier=None):
        self.build = top.Build(build)
        self.order = order
        self.baud = baud
        self.offset = offset
        self.sim = self.run_class(name, self.build, baud, order=order, esn0=esn0, cfo=offset * baud, seed=seed)
        self.sim.max_cycles = 80_000_000
        self.cfg = rate_cfg(self.build, baud, order)
        self.cfg["carrier"].update(carrier or {})
        self.cfg["acq"] = dict(acq.DEFAULT_ACQ, center_list=list(acq.DEFAULT_CENTERS[build]), seq_en=1)
        self.cfg["acq"].update(acq_fields or {})
        self.taps = top.centre_taps(self.build)
        self.extra = []

    def writes(self):
        """Register writes of the committed set, with SEQ_EN clear."""
        cfg = {unit: fields for unit, fields in self.cfg.items() if unit != "dfe"}
        writes = [(addr, value) for addr, value in top.register_writes(cfg) if addr != FRONT_TRACK]
        writes.append((FRONT_TRACK, front_track_word(self.cfg["front"])))
        writes += acq_writes(dict(self.cfg["acq"], seq_en=0))
        if self.build.small:
            centers = self.cfg["acq"]["center_list"]
            writes.append((acq_top.ACQ_CENTER0, sum(centers[k] << (8 * k) for k in range(4))))
            writes.append((acq_top.ACQ_CENTER1, sum(centers[4 + k] << (8 * k) for k in range(4))))
        return writes + fe_words(self.cfg["carrier"])

    def start(self):
        sim = self.sim
        sim.mark("configure")
        for addr, value in self.writes():
            sim.w(addr, value)
        sim.load_taps(self.taps)
        sim.commit_wait()
        sim.add("WAIT", int(2 * (self.build.ntaps + 24) * SAMPLE_RATE / self.baud) + 400)
        sim.mark("start")
        sim.add("MUTE", 0)
        sim.add("SRST")
        sim.add("DPWAIT")
        self.enable()

    def enable(self):
        """Start the sequencer: CTRL.START, then SEQ_EN committed at a tagged symbol."""
        self.sim.w(top.CTRL, CTRL_START)
        self.sim.w(ACQ_CTRL, acq_writes(self.cfg["acq"])[0][1])
        self.sim.commit_wait()

    def symbols(self, count, every=2000):
        for _ in range(max(count // every, 1)):
            self.sim.wait_symbols(every)
            self.sim.d(ACQ_STATUS)
            for pol in range(self.build.npol):
                self.sim.d(CAR_FREQ + 4 * pol)

    def run(self):
        sim = self.sim
        for index in SAT_CAR_FE[: self.build.npol]:
            sim.d(top.SAT_COUNT + 4 * index)
        sim.finish()
        sim.d(top.IRQ_STATUS)
        started = time.time()
        records = sim.run()
        report(f"{sim.name}: simulated in {time.time() - started:.0f} s")
        for cycle, text in acq_top.status_trace(records):
            report(f"  cycle {cycle}: {text}")
        top.check_invariants(records)
        return records

    def model(self, records, span=None, actions=None, running=None, power=None, seq_en=0, taps=None):
        """Bit-true chain with the sequencer on one recorded stretch, SEQ_EN committed at its tag."""
        start, end = records.segments()[-1] if span is None else span
        if actions is None:
            actions = [("commit", records.reads(top.COMMIT_DONE)[1], {"acq": {"seq_en": 1}})]
        cfg = dict(self.cfg, acq=dict(self.cfg["acq"], seq_en=seq_en))
        started = time.time()
        result = chain.run(records.re[:, start:end], records.im[:, start:end],
                           records.valid[:, start:end].astype(bool), cfg,
                           self.taps if taps is None else taps, actions=actions,
                           build=self.build.name, sequencer=True, running=running, power=power)
        report(f"  model: {result['feq']['count'].size} symbols in {time.time() - started:.0f} s")
        return result


class LockMissed(AssertionError):
    """The estimate landed and every beat was bit-exact, but DD lock was not declared on every polarization."""


class EstimateMissed(AssertionError):
    """Every beat was bit-exact, but the word after the last load lay outside the last stage's capture range."""


def ladder_loads(result):
    return [n for n, word in enumerate(result["adapt"]["fe_ctl"]) if word.load]


def check_estimate(scenario, records, result):
    """The frequency word after the last load against the offset, and the kept word until the next
    restart, with the CAR_FREQ reads inside the same band once the ladder has ended."""
    carrier = scenario.cfg["carrier"]
    length, last_b = ladder_length(carrier)
    true = -scenario.offset * PHASE_UNITS
    words = result["adapt"]["fe_ctl"]
    freq = result["carrier"]["freq"]
    for n in ladder_loads(result):
        report(f"  load at symbol {n}: frequency words {freq[:, n].tolist()} against {true:.0f}")

    # The load of a last stage is the only one without acc, as no stage follows it
    ends = [n for n in ladder_loads(result) if not words[n].acc]
    if not ends:
        raise EstimateMissed("no ladder ran to its last load")
    last = ends[0]
    band = capture(last_b)
    errors = np.abs(freq[:, last] - true)
    report(f"  after the ladder: error {errors.tolist()}, capture of the last stage {band}")
    if not np.all(errors < band):
        raise EstimateMissed(f"error {errors.tolist()} after the ladder, capture of the last stage {band}")

    report(f"  CAR_FREQ reads of H {[signed24(value) for value in records.reads(CAR_FREQ)]}")
    return last


def judge_locks(records, order, npol):
    """Verdict of every locked stretch of the last stretch of beats, per polarization."""
    rate = acq_top.JUDGE_RATE[order]
    verdicts = []
    for pol in range(npol):
        sent = judge.read_tx(records.dir / f"tx_{'hv'[pol]}.txt")
        verdict = judge.lock_verdict(sent, top.beat_segments(records.beats[pol])[-1], rate=rate)
        report(f"  pol {pol}: first lock {verdict['first_lock']}, {verdict['windows']} locked windows, "
               f"{verdict['false_windows']} above rate {rate}, worst {verdict['worst_rate']:.3f}")
        verdicts.append(verdict)
    return verdicts


def check_lock(scenario, records, result, limit):
    """Lock on every polarization before limit, and the decisions of every locked stretch."""
    verdicts = judge_locks(records, scenario.order, scenario.build.npol)
    for pol, verdict in enumerate(verdicts):
        assert verdict["false_windows"] == 0, f"pol {pol}: lock declared with decision errors above the rate"
    locks = result["adapt"]["locks"]
    first = [int(np.flatnonzero(row)[0]) if row.any() else None for row in locks]
    report(f"  model lock from symbols {first}")
    if not all(v["first_lock"] is not None and v["first_lock"] < limit for v in verdicts):
        raise LockMissed(f"lock at {[v['first_lock'] for v in verdicts]}, limit {limit}")


def pull_in(name, order, offset, baud, symbols, build="large", acq_fields=None, carrier=None):
    scenario = FeScenario(name, order, offset, baud=baud, build=build, acq_fields=acq_fields, carrier=carrier)
    scenario.start()
    scenario.symbols(symbols)
    records = scenario.run()
    result = scenario.model(records)
    beats = [top.beat_segments(b)[-1] for b in records.beats]
    top.compare(result, beats, f"{name} beats", require=symbols - 2000)
    check_estimate(scenario, records, result)
    sat = [records.reads(top.SAT_COUNT + 4 * index)[-1] for index in SAT_CAR_FE[: scenario.build.npol]]
    want = [int(result["carrier"]["sat_fe"][pol].sum()) for pol in range(scenario.build.npol)]
    report(f"  estimator saturations {sat}, model {want}")
    assert sat == want
    check_lock(scenario, records, result, symbols)
    return scenario, records, result


# Pull-in at 256-QAM from the reset values

# The reset values do not lock 256-QAM in the bit-true chain with the sequencer alone, although the
# estimate ends within tens of phase units of the offset: the equalizer ends DD with a slicer MSE near
# that of a random point on at least one polarization, above the 10,353 of ACQ_MSE_LOCK at 256-QAM
PULL_IN_REASON = ("from the reset values no run of the bit-true chain declared lock at 256-QAM within 60,000 "
                  "symbols: CMA at 2^-14 hands off at the first window after the ladder with an MER of 15 dB, SAG "
                  "and DD end near 18 dB, and DD times out with a slicer MSE of 17,000 to 20,000. With the earlier "
                  "ladder (3,6), (6,5), (9,3) the first stage left errors up to about 40,000 units, beyond the "
                  "32,768 that stage 1 captures, and the CI run at +1 % and 110 Mbaud ended at errors of 13 (H) "
                  "and 66,193 (V), every beat bit-exact. The reset ladder (3,7), (5,6), (7,4), (9,3) ends about "
                  "9,300 symbols after its start, so the shorter CI run at 6 Mbaud ends inside it")
PULL_IN_RUNS = {"ci": (12000, CI_TIMERS), "full": (60000, {})}


@pytest.mark.xfail(strict=True, raises=(EstimateMissed, LockMissed), reason=PULL_IN_REASON)
@pytest.mark.parametrize("length", ["ci", pytest.param("full", marks=pytest.mark.slow)])
@pytest.mark.parametrize("baud", [BAUD, 6e6], ids=["110M", "6M"])
@pytest.mark.parametrize("offset", [0.01, -0.01], ids=["plus1pct", "minus1pct"])
def test_fd_pull_in_256qam(offset, baud, length):
    """256-QAM on a flat channel at 30 dB with the estimator and the sequencer, from the register reset
    values, which are not final for 256-QAM: only ORDER, CAR_FE.EN and SEQ_EN are written (and the rate
    settings of the front end and timing loop at 6 Mbaud). The CI run shortens SETTLE and leaves out
    the whitening, and runs 12,000 symbols (6,000 at 6 Mbaud) instead of 60,000."""
    symbols, timers = PULL_IN_RUNS[length]
    if length == "ci" and baud < BAUD:
        # Halve the CI run at 6 Mbaud, where a symbol takes 80 samples
        symbols //= 2
    name = f"fe_pull_256_{int(baud / 1e6)}M_{'plus' if offset > 0 else 'minus'}_{length}"
    pull_in(name, 3, offset, baud, symbols, acq_fields=timers)


# Every order below 256-QAM, and the small build

# From the reset values QPSK and 16-QAM at +1 % lock. Every beat of these runs was bit-exact with the model.
NO_LOCK_16QAM = pytest.mark.xfail(
    strict=True, raises=(EstimateMissed, LockMissed),
    reason="16-QAM at -1 % from the reset values: no lock within 20,000 symbols. With the earlier ladder "
           "(3,6), (6,5), (9,3) the ladder ended within 13 units of the offset, but SAG never handed off, "
           "because H stayed at a slicer MSE of 267,000 to 311,000")
NO_LADDER_64QAM = pytest.mark.xfail(
    strict=True, raises=(EstimateMissed, LockMissed),
    reason="64-QAM from the reset values: the line detector of H fires in CMA about every 4,000 symbols "
           "with a slicer MSE near 100,000, and each moving restart clears the word and drops the run, so "
           "no ladder reaches its third stage within 20,000 symbols")
ORDER_MARKS = {(1, -0.01): NO_LOCK_16QAM, (2, 0.01): NO_LADDER_64QAM, (2, -0.01): NO_LADDER_64QAM}
ORDER_CASES = [pytest.param(order, offset, marks=ORDER_MARKS.get((order, offset), []))
               for order in (0, 1, 2) for offset in (0.01, -0.01)]
ORDER_IDS = [f"{('qpsk', '16qam', '64qam')[order]}-{'plus' if offset > 0 else 'minus'}1pct"
             for order in (0, 1, 2) for offset in (0.01, -0.01)]


@pytest.mark.parametrize("order,offset", ORDER_CASES, ids=ORDER_IDS)
def test_fe_pull_in_orders(order, offset):
    """QPSK to 64-QAM at 30 dB and 110 Mbaud with the estimator, from the reset values with the CI timers."""
    name = f"fe_pull_{('qpsk', '16qam', '64qam')[order]}_{'plus' if offset > 0 else 'minus'}"
    pull_in(name, order, offset, BAUD, 20000, acq_fields=CI_TIMERS)


@pytest.mark.xfail(strict=True, raises=(EstimateMissed, LockMissed), reason=PULL_IN_REASON)
def test_fe_pull_in_small_256qam():
    """The small build at 256-QAM and +1 %, as the large build's CI run."""
    pull_in("fe_pull_small_256", 3, 0.01, BAUD, 12000, build="small", acq_fields=CI_TIMERS)


# Restarts, resets and idle mode during and after the ladder

# CMA timer that ends CMA in stage 1, and SAG and DD timers that restart soon after the ladder
DURING_TIMERS = dict(CI_TIMERS, t_cma=2400, max_restarts=3)
AFTER_TIMERS = dict(CI_TIMERS, t_sag=1500, t_dd=1500, max_restarts=3)


def check_kept(result, first, keep):
    """The frequency word at the first restarted symbol is kept or loaded from CAR_FREQ_INIT (0)."""
    freq = result["carrier"]["freq"]
    for pol, flag in enumerate(keep):
        if flag:
            assert freq[pol, first] == freq[pol, first - 1], f"pol {pol}: word not kept at symbol {first}"
        else:
            assert freq[pol, first] == 0, f"pol {pol}: word not loaded from CAR_FREQ_INIT at symbol {first}"


def stage_starts(words, b0):
    """Symbols that start stage 0 of a run, whose blocks have 2^b0 symbols."""
    def first_of_stage0(word):
        return word.acc and word.first_block and word.b == b0 and not word.load

    return [n for n, word in enumerate(words) if first_of_stage0(word) and (n == 0 or not first_of_stage0(words[n - 1]))]


def restart_keeps(result):
    """(first restarted symbol, keep flags) of every restart, the flags of its pulse slot."""
    keeps = result["adapt"]["keep"]
    return [(first, tuple(int(flag) for flag in keeps.get(first - 1, (0, 0)))) for first, _, _ in result["restarts"]]


@pytest.mark.parametrize("when", ["during", "after"])
def test_fe_restart_keeps_word(when):
    """A moving restart by a timeout inside the ladder, or in SAG and DD after it, keeps the frequency
    word, and the next CMA runs the ladder again from stage 0."""
    timers = DURING_TIMERS if when == "during" else AFTER_TIMERS
    scenario = FeScenario(f"fe_restart_{when}", 3, 0.01, acq_fields=timers)
    scenario.start()
    scenario.symbols(16000)
    records = scenario.run()
    result = scenario.model(records)
    beats = [top.beat_segments(b)[-1] for b in records.beats]
    top.compare(result, beats, f"restart {when} the ladder", require=14000)

    # The timeouts keep the word, the attempt restarts load it, and a new ladder follows a kept restart
    restarts = restart_keeps(result)
    report(f"  restarts (first symbol, keep): {restarts}")
    kept = [first for first, keep in restarts if keep == (1, 1)]
    assert kept, "no restart kept the frequency word"
    assert all(keep in ((1, 1), (0, 0)) for _, keep in restarts)
    for first, keep in restarts:
        check_kept(result, first, keep)
    starts = stage_starts(result["adapt"]["fe_ctl"], scenario.cfg["carrier"]["fe_stage"][0]["b"])
    loads = ladder_loads(result)
    report(f"  stage 0 starts at {starts}, loads at {loads}")
    assert any(start > kept[0] for start in starts), "no ladder after the kept restart"
    if when == "after":
        assert len(loads) >= 3 and loads[2] < kept[0], "the first ladder did not end before the restart"
    else:
        assert not any(first < kept[0] for first in loads[2:3]), "the ladder ended before the CMA timeout"
    true = -0.01 * PHASE_UNITS
    for first in kept:
        word = result["carrier"]["freq"][:, first]
        report(f"  word kept at {first}: {word.tolist()} against {true:.0f}")


def test_fe_line_restart_clears_word():
    """A CW tone makes the line detector restart, and that restart loads the word from CAR_FREQ_INIT."""
    scenario = FeScenario("fe_line_restart", 1, 0.01, acq_fields=dict(CI_TIMERS, max_restarts=3))
    scenario.sim.plusargs["amplitude"] = 700.0
    scenario.sim.plusargs["tone"] = f"{0.21 * BAUD:.0f}:{channel.tone_amplitude(10.0):.4f}"
    scenario.start()
    scenario.symbols(12000)
    records = scenario.run()
    result = scenario.model(records)
    beats = [top.beat_segments(b)[-1] for b in records.beats]
    top.compare(result, beats, "line restart", require=10000)
    windows = {w["m"]: w for w in result["adapt"]["seq"].windows}
    cleared = []
    for first, keep in restart_keeps(result):
        window = windows.get(first - 2 - acq.ACQ_DELAY)
        if window is not None and any(window["line"]):
            assert keep == (0, 0), f"line restart at {first} kept the word"
            check_kept(result, first, keep)
            cleared.append(first)
    report(f"  line restarts at {cleared}")
    assert cleared, "the line detector never restarted"


def test_fe_software_reset_in_stage():
    """A software reset in stage 1 and a new start: the ladder runs again from stage 0, bit-exact."""
    scenario = FeScenario("fe_srst_stage", 3, 0.01, acq_fields=CI_TIMERS)
    sim = scenario.sim
    scenario.start()

    # Stage 1 starts about 500 + 1,024 + 1,040 symbols after the start
    scenario.symbols(3000, every=1500)
    sim.mark("software reset in stage 1")
    sim.add("SRST")
    sim.add("DPWAIT")

    # Read the taps, which the reset leaves as they were, while the stopped sequencer holds them
    read_taps(sim)

    # STATUS.RUNNING is clear after the reset: hand the stream to a stopped sequencer, start it, and
    # commit SEQ_EN at a tagged symbol again
    sim.w(ACQ_CTRL, acq_writes(dict(scenario.cfg["acq"], seq_en=0))[0][1])
    sim.commit_wait()
    scenario.enable()
    scenario.symbols(12000)
    records = scenario.run()
    spans = records.segments()
    assert len(spans) == 3, f"expected the muted start and two stretches, found {len(spans)}"
    done = records.reads(top.COMMIT_DONE)
    groups = [top.beat_segments(b)[-2:] for b in records.beats]

    # Before the reset: every beat, with the run in stage 1 at the end
    first = scenario.model(records, span=spans[1], actions=[("commit", done[1], {"acq": {"seq_en": 1}})])
    top.compare(first, [group[0] for group in groups], "before the software reset", require=1500)
    words = first["adapt"]["fe_ctl"]
    report(f"  last word before the reset {words[-1]}")
    assert any(word.acc and word.first_block and word.load for word in words), "stage 1 had not started"

    # After the reset the sequencer keeps SEQ_EN with RUNNING low until SEQ_EN is cleared, then starts
    # at its tag, from the taps read back after the reset
    stopped, tagged = done[2], done[3]
    second = scenario.model(records, span=spans[2], actions=[("commit", stopped, {"acq": {"seq_en": 0}}),
                                                             ("commit", tagged, {"acq": {"seq_en": 1}})],
                            running=lambda n: n >= stopped, seq_en=1, taps=read_tap_words(records, scenario.build))
    top.compare(second, [group[1] for group in groups], "after the software reset", require=8000)
    loads = ladder_loads(second)
    report(f"  loads after the reset at {loads}")
    assert len(loads) >= 3 and loads[0] > tagged
    check_estimate(scenario, records, second)


class FeIdleScenario(FeScenario):
    run_class = idle_top.IdleRun


def test_fe_idle_in_stage():
    """Idle mode entered in stage 1 drops the run, which starts again from stage 0 after the exit."""
    scenario = FeIdleScenario("fe_idle_stage", 3, 0.01, acq_fields=CI_TIMERS)
    sim = scenario.sim
    scenario.start()
    scenario.symbols(2600, every=1300)
    sim.mark("idle in stage 1")
    sim.w(top.CTRL, CTRL_IDLE)
    sim.add("WAIT", 1500)
    sim.d(ACQ_STATUS)
    sim.mark("exit")
    sim.w(top.CTRL, 0)
    scenario.symbols(10000)
    records = scenario.run()
    span = records.segments()[-1]
    power = idle_top.stretch_power(records, span)
    result = scenario.model(records, power=power)
    idle_top.check_power(records, span, result, "idle in stage 1")
    beats = [top.beat_segments(b)[-1] for b in records.beats]
    top.compare(result, beats, "idle in stage 1", require=10000)

    # The run was in stage 1 at the entry and starts again from stage 0 after it
    words = result["adapt"]["fe_ctl"]
    slot_start = result["slot_start"]
    rise = int(idle_top.edges(power.idle)[0][0])
    entry = int(np.searchsorted(slot_start, rise))
    before = [n for n in range(entry) if words[n].load]
    after = [n for n in stage_starts(words, scenario.cfg["carrier"]["fe_stage"][0]["b"]) if n >= entry]
    report(f"  idle from symbol {entry}, loads before it {before}, stage 0 starts after it {after[:2]}")
    assert len(before) == 1, "the idle request did not come in stage 1"
    assert after, "no ladder after idle mode"
    assert len([n for n in range(entry, len(words)) if words[n].load]) >= 3
    check_estimate(scenario, records, result)
