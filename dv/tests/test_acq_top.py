"""Top-level acquisition and misconvergence scenarios"""

import inspect
import math
import sys
import time
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import test_top as top  # noqa: E402
from hd_model import acq, adapt, chain, channel, judge, qam  # noqa: E402

SAMPLE_RATE = 480e6
BAUD = 110e6

# Registers of the sequencer
ACQ_CTRL = 0x200
ACQ_LIMITS = {"t_settle": 0x204, "t_whiten": 0x208, "t_cma": 0x20C, "t_sag": 0x210, "t_dd": 0x214,
              "t_holdoff": 0x218, "mse_lock": 0x21C, "mse_loss": 0x220, "disp_open": 0x224, "kurt_frac": 0x228,
              "line_frac": 0x22C, "det_frac": 0x230, "mse_dd": 0x258}
ACQ_CENTER0, ACQ_CENTER1, ACQ_STATUS = 0x234, 0x238, 0x240
ACQ_SCHED, ACQ_STEP_GEAR, ACQ_DISP_GEAR = 0x25C, 0x260, 0x268
EQ_CTRL = 0x100
CTRL_START = 1
STATUS_LOCK = 0x300
IRQ_ACQ_FAIL = 1 << 6

# Sequencer settings of the scenarios: whitening off, windows of 1,024 symbols
SCENARIO_ACQ = {"seq_en": 1, "auto_retry": 1, "max_restarts": 8, "metric_win": 10, "lock_windows": 3,
                "loss_windows": 3, "t_settle": 1000, "t_whiten": 1, "t_cma": 20000, "t_sag": 10000, "t_dd": 10000,
                "t_holdoff": 1000}

# Decision error rate above which a lock window counts as false, per order, QPSK to 256-QAM at Es/N0
# 30 dB and 1024- and 4096-QAM at 40 and 42 dB. The rates tell a misconverged lock from a noisy correct
# one, which the decision judge of test_top cannot, and the dense ones rest on few runs.
JUDGE_RATE = {0: 0.01, 1: 0.01, 2: 0.1, 3: 0.5, 4: 0.15, 5: 0.5}
IID_LOCK_LIMIT = 200_000


def report(text):
    print(f"[acq] {text}", flush=True)


def acq_fields(**changes):
    fields = dict(acq.DEFAULT_ACQ)
    fields["center_list"] = list(acq.DEFAULT_CENTERS["large"])
    fields.update(SCENARIO_ACQ)
    fields.update(changes)
    return fields


def acq_writes(fields):
    control = (fields["seq_en"] | fields["auto_retry"] << 1 | fields["max_restarts"] << 4 | fields["metric_win"] << 8
               | fields["lock_windows"] << 12 | fields["loss_windows"] << 16)
    writes = [(ACQ_CTRL, control)]
    writes += [(offset, fields[name]) for name, offset in ACQ_LIMITS.items()]
    centers = fields["center_list"]
    writes.append((ACQ_CENTER0, sum(centers[k] << (8 * k) for k in range(4))))
    writes.append((ACQ_CENTER1, sum(centers[4 + k] << (8 * k) for k in range(4))))
    writes.append((ACQ_SCHED, fields["gear_en"] | fields["car_sched"] << 1))
    steps = [mant | shift << 4 for mant, shift in fields["step_gear"]]
    writes += [(ACQ_STEP_GEAR + 4 * k, steps[2 * k] | steps[2 * k + 1] << 16) for k in range(2)]
    writes += [(ACQ_DISP_GEAR + 4 * g, level) for g, level in enumerate(fields["disp_gear"])]
    return writes


class Scenario:
    """One acquisition run.

    A software reset clears STATUS.RUNNING, and the slot in which a later CTRL.START takes effect is
    not known to the model. So the run starts with SEQ_EN = 0, writes CTRL.START after the reset, and
    then commits SEQ_EN = 1, whose tagged symbol is read from COMMIT_DONE.
    """

    def __init__(self, name, order=1, esn0=30.0, baud=BAUD, seed=1, **fields):
        self.build = top.Build("large")
        self.order = order
        self.baud = baud
        self.sim = top.TopRun(name, self.build, baud, order=order, esn0=esn0, seed=seed)
        self.sim.max_cycles = 60_000_000
        self.cfg = top.run_cfg(self.build, baud, order=order)
        self.cfg["acq"] = acq_fields(**fields)
        self.taps = top.centre_taps(self.build)

    def start(self):
        sim = self.sim
        sim.mark("configure")
        sim.program(self.cfg)
        for addr, value in acq_writes(dict(self.cfg["acq"], seq_en=0)):
            sim.w(addr, value)
        sim.load_taps(self.taps)
        sim.commit_wait()
        sim.add("WAIT", int(2 * (self.build.ntaps + 24) * SAMPLE_RATE / self.baud) + 400)
        sim.mark("start")
        sim.add("MUTE", 0)
        sim.add("SRST")
        sim.add("DPWAIT")

        # Run, then hand the mode to the sequencer at a tagged symbol
        sim.w(top.CTRL, CTRL_START)
        sim.w(ACQ_CTRL, acq_writes(self.cfg["acq"])[0][1])
        sim.commit_wait()

    def actions(self, records):
        """Commits after the start as the model takes them: the sequencer turned on at its tagged symbol."""
        tagged = records.reads(top.COMMIT_DONE)[1]
        return [("commit", tagged, {"acq": {"seq_en": 1}})]

    def symbols(self, count, every=2000):
        """Wait, reading the sequencer status every few thousand symbols."""
        for _ in range(max(count // every, 1)):
            self.sim.wait_symbols(every)
            self.sim.d(ACQ_STATUS)

    def wait_lock(self, limit):
        """Poll until both lock flags are set, for at least limit symbols before the run fails.

        A read takes at least two cycles, so the poll may try one read per two cycles of the limit.
        """
        tries = math.ceil(limit * SAMPLE_RATE / self.baud / 2)
        self.sim.add("POLL", f"{top.STATUS:03x}", f"{STATUS_LOCK:08x}", f"{STATUS_LOCK:08x}", f"{tries:x}")
        self.sim.d(ACQ_STATUS)

    def run(self):
        self.sim.finish()
        self.sim.d(top.IRQ_STATUS)
        start = time.time()
        records = self.sim.run()
        report(f"{self.sim.name}: simulated in {time.time() - start:.0f} s")
        for cycle, text in status_trace(records):
            report(f"  cycle {cycle}: {text}")
        return records


def status_trace(records):
    trace = []
    for cycle, value in [(int(row[0]), int(row[2], 16)) for row in records.apb if int(row[1], 16) == ACQ_STATUS]:
        trace.append((cycle, f"{acq.STATE_NAMES[value & 15]}, {value >> 8 & 15} restarts, lock {value >> 16 & 3:02b}"))
    return trace


def sent_symbols(records):
    return [judge.read_tx(records.dir / f"tx_{name}.txt") for name in "hv"]


def lock_counts(beats):
    """Count of the first beat with the lock flag, or None."""
    for _, _, user in beats:
        if user >> 35 & 1:
            return user & 0xFFFFFFFF
    return None


def judge_locks(records, order, from_count=0, skip=None, segment=-1, rate=None):
    """Verdict of every locked stretch per polarization, beats from from_count on.

    skip is a (first, end) range of counts left out, for a stretch where wrong decisions are expected.
    segment picks the stretch of beats between resets, and rate replaces the judge rate of the order.
    """
    rate = JUDGE_RATE[order] if rate is None else rate
    sent = sent_symbols(records)
    verdicts = []
    for pol in range(2):
        beats = [beat for beat in top.beat_segments(records.beats[pol])[segment] if (beat[2] & 0xFFFFFFFF) >= from_count
                 and not (skip and skip[0] <= (beat[2] & 0xFFFFFFFF) < skip[1])]
        verdict = judge.lock_verdict(sent[pol], beats, rate=rate)
        report(f"  pol {pol}: first lock {verdict['first_lock']}, {verdict['windows']} locked windows, "
               f"{verdict['false_windows']} above rate {rate}, worst {verdict['worst_rate']:.3f}")
        verdicts.append(verdict)
    return verdicts


def locked_errors(records, order, segment=-1, shortest=64):
    """Judged beats and decision errors of the locked beats of each polarization.

    Every stretch of consecutive locked beats is aligned on its own, because idle mode drops the
    symbols sent while it lasts. A stretch shorter than shortest beats is too short to align and is
    left out. Use this where the locked stretches are shorter than the windows of judge_locks.
    """
    sent = sent_symbols(records)
    totals = []
    for pol in range(2):
        rx = judge.beat_decisions(top.beat_segments(records.beats[pol])[segment])
        rows = np.flatnonzero(rx["lock"] == 1)
        judged = errors = 0
        for stretch in np.split(rows, np.flatnonzero(np.diff(rows) > 1) + 1):
            if stretch.size < shortest:
                continue
            args = (rx["count"][stretch], rx["i"][stretch], rx["q"][stretch], order)
            offset, turns = judge.align(sent[pol], *args)
            judged += stretch.size
            errors += int(judge.decision_errors(sent[pol], *args, offset, turns).sum())
        report(f"  pol {pol}: {errors} decision errors in {judged} locked beats")
        totals.append((judged, errors))
    return totals


def model_beats(scenario, records, symbols):
    """Bit-true chain with the sequencer on the recorded input, first symbols only."""
    if "sequencer" not in inspect.signature(chain.run).parameters:
        raise AssertionError("chain.run has no sequencer input, so the scenario cannot be checked bit for bit")
    start, end = records.segments()[-1]
    end = min(end, start + int((symbols + 200) * SAMPLE_RATE / scenario.baud))
    cfg = dict(scenario.cfg, acq=dict(scenario.cfg["acq"], seq_en=0))
    return chain.run(records.re[:, start:end], records.im[:, start:end], records.valid[:, start:end].astype(bool),
                     cfg, scenario.taps, actions=scenario.actions(records), build="large", sequencer=True)


def check_exact(scenario, records, symbols=12000):
    result = model_beats(scenario, records, symbols)
    beats = [[beat for beat in top.beat_segments(b)[-1] if (beat[2] & 0xFFFFFFFF) < symbols] for b in records.beats]
    top.compare(result, beats, "beats with the sequencer", require=symbols // 2)
    return result


def switch_count(records, baud, tx_index):
    """Beat count near which the transmitter symbol tx_index arrives, the transmitter starting at cycle 0."""
    start_cycle = records.cycle[records.segments()[-1][0]]
    return tx_index - int(start_cycle * baud / SAMPLE_RATE)


# Stimulus of the scenarios

def periodic(values, period):
    return bool(np.array_equal(values[period:], values[:-period]))


def test_scenario_stimulus():
    build = top.Build("large")
    order = 1
    iid_from = 4500
    sim = top.TopRun("scenario_stimulus", build, BAUD, order=order, esn0=60.0)
    sim.plusargs.update({"pn_period": 63, "iid_from": iid_from, "trib_missing_h": "1", "trib_idle_v": "6",
                         "trib_period": 15, "fade": "2500:500:20"})
    cfg = top.run_cfg(build, BAUD, order=order)
    sim.preamble(cfg, top.centre_taps(build))
    sim.wait_symbols(6000)
    sim.finish()
    records = sim.run()
    top.check_invariants(records)

    # Check the tributaries and the switch to independent data
    for pol, record in enumerate(sent_symbols(records)):
        bits = qam.indices_to_bits(record["i"], record["q"], order)
        before = record["index"] < iid_from
        after = ~before
        report(f"pol {pol}: {before.sum()} symbols before the switch, {after.sum()} after")
        assert before.sum() > 3000 and after.sum() > 1000
        if pol == 0:
            assert not bits[before, 0].any(), "missing tributary b0 carries data"
            assert periodic(bits[before, 1:], 63), "PN reset period 63 not seen"
        else:
            assert periodic(bits[before][:, [1, 2]], 15), "idle tributaries are not periodic in 15"
            assert periodic(bits[before][:, [0, 3]], 63), "PN reset period 63 not seen"
        assert 0.4 < bits[after, 0].mean() < 0.6
        assert not periodic(bits[after], 63), "data after the switch still periodic"

    # Check the fade depth on the input samples, in symbol time from the first sample
    power = np.abs(records.re[0].astype(float) + 1j * records.im[0]) ** 2
    symbol = np.arange(power.size) * BAUD / SAMPLE_RATE
    faded = power[(symbol > 2550) & (symbol < 2950)].mean()
    normal = power[(symbol > 3100) & (symbol < 4000)].mean()
    depth = 10 * np.log10(normal / faded)
    report(f"fade depth {depth:.1f} dB")
    assert 19.0 < depth < 21.0


# Acquisition on independent data

# Run length, compared length and sequencer settings of the CI and the full runs of independent data
IID_RUNS = {
    "ci": (8000, 6000, {"metric_win": 9, "t_settle": 500, "t_cma": 10000, "t_sag": 5000, "t_dd": 5000,
                        "t_holdoff": 500}),
    "full": (16000, 12000, {}),
}


@pytest.mark.parametrize("length", ["ci", pytest.param("full", marks=pytest.mark.slow)])
@pytest.mark.parametrize("baud", [BAUD, 60e6], ids=["110M", "60M_integer_ratio"])
def test_acq_iid_lock(baud, length):
    """The CI run halves the metric window, every state timer and the run."""
    symbols, exact, timers = IID_RUNS[length]
    scenario = Scenario(f"acq_iid_{int(baud / 1e6)}M_{length}", order=1, baud=baud, **timers)
    scenario.start()
    scenario.symbols(symbols)
    records = scenario.run()
    top.check_invariants(records)
    verdicts = judge_locks(records, 1)
    assert all(v["first_lock"] is not None and v["first_lock"] < symbols for v in verdicts)
    assert all(v["false_windows"] == 0 for v in verdicts)
    check_exact(scenario, records, exact)


# Misconvergence cases: periodic or thin data until it turns independent

MISCONVERGENCE = {
    "pn63": {"pn_period": 63},
    "pn255": {"pn_period": 255},
    "pn256": {"pn_period": 256},
    "idle_tributaries": {"trib_idle_h": "c", "trib_idle_v": "c", "trib_period": 15},
    "missing_tributaries": {"trib_missing_h": "9", "trib_missing_v": "9"},
}


# Switch to independent data and sequencer settings of the CI runs and of the full runs. The CI runs
# halve the metric window and every state timer, so each state holds as many windows as in the full run.
MISCONVERGENCE_RUNS = {
    "ci": (15000, {"metric_win": 9, "t_settle": 500, "t_cma": 10000, "t_sag": 5000, "t_dd": 5000, "t_holdoff": 500}),
    "full": (30000, {}),
}


@pytest.mark.parametrize("length", ["ci", pytest.param("full", marks=pytest.mark.slow)])
@pytest.mark.parametrize("case", list(MISCONVERGENCE))
def test_acq_misconvergence_then_iid(case, length):
    """The CI run sends the periodic or thin data for 15,000 symbols instead of 30,000, with the
    metric window and the state timers halved."""
    iid_from, timers = MISCONVERGENCE_RUNS[length]
    scenario = Scenario(f"acq_{case}_{length}", order=1, **timers)
    scenario.sim.plusargs.update(MISCONVERGENCE[case])
    scenario.sim.plusargs["iid_from"] = iid_from
    scenario.start()
    scenario.symbols(iid_from)
    scenario.wait_lock(IID_LOCK_LIMIT)
    scenario.symbols(4000)
    records = scenario.run()
    top.check_invariants(records)

    # No lock on a misconverged equalizer, then a correct lock after the data turns independent
    verdicts = judge_locks(records, 1)
    switch = switch_count(records, BAUD, iid_from)
    report(f"{case}: data independent from count {switch}")
    assert all(v["false_windows"] == 0 for v in verdicts), "lock declared on a misconverged equalizer"
    for v in verdicts:
        assert v["first_lock"] is not None and v["first_lock"] < switch + IID_LOCK_LIMIT
    check_exact(scenario, records, 12000)


# MSE thresholds and judge rate of the tone case. The notch that removes the tone also removes part of
# the signal spectrum, which leaves an MSE of 2.3 to 2.9 % and up to 1.3 % decision errors on a correct
# lock, so both thresholds sit above 3 % and a misconverged lock still stays far above the rate.
TONE_MSE = {"mse_lock": 0x28F5C, "mse_loss": 0x33333, "mse_dd": 0x33333}
TONE_JUDGE_RATE = 0.1


# Whitening length and sequencer settings of the CI run and of the full run of the tone case
TONE_RUNS = {
    "ci": {"metric_win": 9, "t_settle": 500, "t_whiten": 4000, "t_cma": 10000, "t_sag": 5000, "t_dd": 5000,
           "t_holdoff": 500},
    "full": {"t_whiten": 8000},
}


@pytest.mark.parametrize("length", ["ci", pytest.param("full", marks=pytest.mark.slow)])
def test_acq_cw_tone(length):
    """The CI run halves the metric window and every state timer, whitening included."""
    scenario = Scenario(f"acq_tone_{length}", order=1, **TONE_RUNS[length], **TONE_MSE)
    scenario.sim.plusargs["amplitude"] = 700.0
    scenario.sim.plusargs["tone"] = f"{0.21 * BAUD:.0f}:{channel.tone_amplitude(10.0):.4f}"
    scenario.start()
    scenario.wait_lock(IID_LOCK_LIMIT)
    scenario.symbols(4000)
    records = scenario.run()
    top.check_invariants(records)
    verdicts = judge_locks(records, 1, rate=TONE_JUDGE_RATE)
    assert all(v["false_windows"] == 0 for v in verdicts)
    assert all(v["first_lock"] is not None and v["first_lock"] < IID_LOCK_LIMIT for v in verdicts)
    check_exact(scenario, records, 12000)


# Both butterfly outputs on one polarization

# Polarization rotation and the power lost by the weak polarization
ROTATION_DEG = 42.0
WEAK_GAIN = 0.5
CARRIED = 0.9


def carried_share(records, result, pol, first, last):
    """Normalized correlation of equalizer output pol with the symbols sent on H and on V.

    The output of the bit-true chain is used, which the beats match bit for bit. The lag is searched
    over the whole transmitted record, so no pipeline delay is assumed.
    """
    y = result["feq"]["y"][pol, first:last]
    shares = []
    for record in sent_symbols(records):
        top_level = qam.num_levels(int(record["order"][0])) - 1
        sent = np.zeros(int(record["index"].max()) + 1, complex)
        sent[record["index"]] = (2 * record["i"] - top_level) + 1j * (2 * record["q"] - top_level)
        size = 1 << int(np.ceil(np.log2(sent.size + y.size)))
        corr = np.fft.ifft(np.fft.fft(sent, size) * np.conj(np.fft.fft(y, size)))[: sent.size]
        lag = int(np.argmax(np.abs(corr)))
        window = sent[lag: lag + y.size]
        shares.append(float(np.abs(corr[lag]) / np.sqrt(np.sum(np.abs(y[: window.size]) ** 2)
                                                          * np.sum(np.abs(window) ** 2))))
    return shares


@pytest.mark.parametrize("source", ["h", "v"])
def test_acq_both_outputs_on_one_polarization(source):
    both_outputs_run(f"acq_butterfly_{source}", source, 1)


# QPSK has no ring detector, so the determinant detector alone must keep a misconverged eye from locking
def test_acq_qpsk_both_outputs_on_one_polarization():
    both_outputs_run("acq_butterfly_qpsk", "h", 0)


def both_outputs_run(name, source, order):
    # Rotate the polarizations by 42 degrees and send the other polarization 6 dB weaker, so both
    # receiver ports carry mostly the strong one and CMA from a centre spike pulls both outputs onto it
    scenario = Scenario(name, order=order)
    weak = "v" if source == "h" else "h"
    scenario.sim.plusargs.update({"xpol_re": f"{np.tan(np.radians(ROTATION_DEG)):.6f}", "xpol_into_h": 1.0,
                                  "xpol_into_v": -1.0, f"tx_gain_{weak}": WEAK_GAIN})

    # Commit INIT_AUTO, so the restart for a singular butterfly chooses the kept row from the energies
    scenario.cfg["adapt"]["init_mode"] = adapt.INIT_AUTO
    scenario.start()
    scenario.wait_lock(60000)
    scenario.symbols(6000)
    records = scenario.run()
    top.check_invariants(records)

    # Compare every beat of the run with the model
    last = max(beat[2] & 0xFFFFFFFF for beat in top.beat_segments(records.beats[0])[-1])
    result = check_exact(scenario, records, last + 1)

    # Check that the butterfly restart came after both outputs carried the strong polarization
    strong = "hv".index(source)
    restarts = [(first, mode) for first, mode, _ in result["restarts"] if mode in (adapt.INIT_KEEP_H,
                                                                                  adapt.INIT_KEEP_V)]
    report(f"butterfly restarts (first symbol, kept row): {restarts}")
    assert restarts, "no restart for a singular butterfly"
    first = restarts[0][0]
    for pol in range(2):
        shares = carried_share(records, result, pol, first - 1500, first - 100)
        report(f"  output {'hv'[pol]} before the restart: H {shares[0]:.2f}, V {shares[1]:.2f}")
        assert shares[strong] > CARRIED, f"output {'hv'[pol]} is not on polarization {source} before the restart"

    # Each output locks on its own polarization
    end = result["feq"]["y"].shape[1]
    for pol in range(2):
        shares = carried_share(records, result, pol, end - 3000, end)
        report(f"  output {'hv'[pol]} at the end: H {shares[0]:.2f}, V {shares[1]:.2f}")
    verdicts = judge_locks(records, order)
    assert max(int(text.split(", ")[1].split()[0]) for _, text in status_trace(records)) >= 1
    assert all(v["first_lock"] is not None for v in verdicts), "no lock after the restart"
    assert all(v["first_lock"] > first for v in verdicts), "lock declared before the restart"
    assert all(v["false_windows"] == 0 for v in verdicts), "an output locked on the wrong polarization"


# Echo beyond the equalizer span

# State timers of the CI run of the echo case, as in the restart-bound case
SHORT_TIMERS = {"t_cma": 3000, "t_sag": 3000, "t_dd": 5000}


def acq_echo_beyond_span(name, **timers):
    # A -6 dB echo 40 symbols late leaves an MSE near 25 % of the symbol energy, which no window passes
    scenario = Scenario(name, order=1, max_restarts=2, **timers)
    path = top.simrun.BUILD / "tb_top_large" / name
    path.mkdir(parents=True, exist_ok=True)
    channel.write_channel(path / "channel.txt", channel.echo_channel([(0.0, 1.0), (40.0, 0.5)], BAUD))
    scenario.sim.plusargs["channel"] = path / "channel.txt"
    scenario.start()

    # Read the state every 500 symbols, so the hold-off of 1,000 symbols cannot fall between reads
    bound = acq.verdict_bound(scenario.cfg["acq"])
    scenario.symbols(bound + 4000, every=500)
    records = scenario.run()
    top.check_invariants(records)

    # No lock at all, and no false one
    verdicts = judge_locks(records, 1)
    assert all(v["false_windows"] == 0 for v in verdicts), "false lock behind an echo beyond the span"
    assert not any(v["locked"] for v in verdicts), "lock declared on a channel the equalizer cannot open"

    # The attempt fails within the verdict bound, holds off and starts again
    assert records.reads(top.IRQ_STATUS)[-1] & IRQ_ACQ_FAIL, "no ACQ_FAIL"
    start_cycle = records.cycle[records.segments()[-1][0]]
    trace = [((cycle - start_cycle) * BAUD / SAMPLE_RATE, text.split(",")[0]) for cycle, text in status_trace(records)]
    holdoff = [symbol for symbol, state in trace if state == "HOLDOFF"]
    report(f"verdict bound {bound} symbols, HOLDOFF read at symbols {[round(symbol) for symbol in holdoff]}")
    assert holdoff and holdoff[0] <= bound + 1000, "no HOLDOFF within the verdict bound"
    held = [text for _, text in status_trace(records) if text.startswith("HOLDOFF")]
    assert all(text.split(", ")[1] == "2 restarts" for text in held), "HOLDOFF before the restart bound"
    assert any(symbol > holdoff[-1] and state not in ("HOLDOFF", "IDLE") for symbol, state in trace), \
        "no new attempt after the hold-off"


# Shorter state timers bring the verdict bound from 121,003 to 34,003 symbols, and the MSE stays far
# above every threshold whatever the timers
def test_acq_echo_beyond_span():
    acq_echo_beyond_span("acq_echo_40", **SHORT_TIMERS)


@pytest.mark.slow
def test_acq_echo_beyond_span_full():
    acq_echo_beyond_span("acq_echo_40_full")


# Loss of lock in a deep fade, restart bound and hold-off

def test_acq_deep_fade_loss_and_reacquisition():
    scenario = Scenario("acq_fade", order=1, esn0=30.0)
    scenario.sim.plusargs["fade"] = "22000:12000:25"
    scenario.start()
    scenario.symbols(50000)
    records = scenario.run()
    top.check_invariants(records)
    lock = np.array([user >> 35 & 1 for _, _, user in top.beat_segments(records.beats[0])[-1]])
    first = int(np.flatnonzero(lock)[0])
    lost = int(np.flatnonzero(lock[first:] == 0)[0]) + first
    again = np.flatnonzero(lock[lost:])
    report(f"locked at {first}, lost at {lost}, locked again at {lost + again[0] if again.size else None}")
    assert first < 20000 and lost < 35000 and again.size

    # Decisions inside the fade are wrong until LOSS_WINDOWS bad windows have passed, as specified
    fade_start = switch_count(records, BAUD, 22000)
    assert fade_start <= lost <= fade_start + (3 + 2) * 1024 + acq.ACQ_DELAY
    verdicts = judge_locks(records, 1, skip=(fade_start - 200, lost + 200))
    assert all(v["false_windows"] == 0 for v in verdicts)


# Noise length, status reads, read spacing, lock poll and sequencer settings of the hold-off runs
FAIL_RUNS = {
    "ci": (15000, 13000, 500, 60000,
           {"metric_win": 9, "t_settle": 500, "t_cma": 1500, "t_sag": 1500, "t_dd": 2500, "t_holdoff": 1000}),
    "full": (30000, 26000, 1000, IID_LOCK_LIMIT, {"t_cma": 3000, "t_sag": 3000, "t_dd": 5000, "t_holdoff": 2000}),
}


@pytest.mark.parametrize("length", ["ci", pytest.param("full", marks=pytest.mark.slow)])
def test_acq_fail_holdoff_and_retry(length):
    """The CI run halves the metric window and every state timer, so each state holds as many
    windows as in the full run, and it sends no signal for 15,000 symbols instead of 30,000 and
    polls 60,000 symbols for the lock instead of 200,000."""
    # Send no signal at first, so every attempt ends at the restart bound
    # DD needs a window inside the state and two more to lock, so it gets about five windows
    noise, reads, every, poll, timers = FAIL_RUNS[length]
    scenario = Scenario(f"acq_fail_{length}", order=1, max_restarts=2, **timers)
    scenario.sim.plusargs.update({"tx_mode_h": 2, "tx_mode_v": 2, "iid_from": noise})
    scenario.start()
    scenario.symbols(reads, every=every)
    scenario.wait_lock(poll)
    records = scenario.run()
    top.check_invariants(records)
    states = [text.split(",")[0] for _, text in status_trace(records)]
    assert "HOLDOFF" in states and states.index("HOLDOFF") < len(states) - 1
    assert records.reads(top.IRQ_STATUS)[-1] & IRQ_ACQ_FAIL
    verdicts = judge_locks(records, 1)
    assert all(v["false_windows"] == 0 for v in verdicts)
    bound = acq.verdict_bound(scenario.cfg["acq"])
    report(f"verdict bound {bound} symbols")


# Order change while tracking

# Order, Es/N0 and MSE thresholds of the lock before the switch. The thresholds stay below
# 2^22 / (M - 1) of the order. 64-QAM runs the same switch at an order that locks today.
SWITCH_FROM = {
    "4096qam": (5, 42.0, {name: acq.mse_register(mse, 5) for name, mse in
                          (("mse_lock", 600), ("mse_loss", 900), ("mse_dd", 900))}),
    "64qam": (2, 33.0, {}),
}


NO_LOCK_4096 = pytest.mark.xfail(
    strict=True, reason="no lock at 4096-QAM: the ring dispersion counts the eye as open in the first "
    "CMA window, SAG leaves the MSE at 2,000 to 3,000 (MER 31 to 33 dB) and times out before it "
    "falls below ACQ_MSE_LOSS, and the carrier false lock near 37 mrad caps the MER at 36.2 dB, "
    "above the 600 of ACQ_MSE_LOCK")


# The CI run of the expected failure polls 30,000 symbols for the lock instead of 60,000
@pytest.mark.parametrize("case,poll", [
    pytest.param("4096qam", 30000, marks=NO_LOCK_4096, id="4096qam-ci"),
    pytest.param("4096qam", 60000, marks=[NO_LOCK_4096, pytest.mark.slow], id="4096qam"),
    pytest.param("64qam", 60000, id="64qam"),
])
def test_acq_order_switch_in_tracking(case, poll):
    order, esn0, thresholds = SWITCH_FROM[case]
    scenario = Scenario(f"acq_order_switch_{case}", order=order, esn0=esn0, **thresholds)
    scenario.start()
    scenario.wait_lock(poll)

    # Commit QPSK at the count of the last beat plus 3,000
    scenario.sim.w(top.ORDER, 0)
    scenario.sim.add("WCOUNT", f"{top.COMMIT_COUNT:03x}", 3000)
    scenario.sim.w(top.COMMIT, 3)

    # Switch the transmitter about 1,000 symbols early. QPSK points lie 5 LSB from 4096-QAM points
    # and 132 LSB inside the 64-QAM points of level 5, so the old order still decides them right.
    scenario.symbols(2000)
    scenario.sim.add("TXORDER", 0)
    scenario.symbols(6000)
    records = scenario.run()
    top.check_invariants(records)

    # Check the first QPSK beat, the lock flag and the counts through the switch. The beats in the
    # output pipeline when the lock poll ends still carry the flag of their own slots, so the flag
    # is checked from 1,000 symbols after the commit was written, before the transmitter switches.
    base = int(records.event_values("WCOUNT")[0][1].split()[2])
    target = base + 3000
    for pol in range(2):
        beats = top.beat_segments(records.beats[pol])[-1]
        counts = np.array([user & 0xFFFFFFFF for _, _, user in beats])
        first_qpsk = next(user & 0xFFFFFFFF for _, _, user in beats if (user >> 32 & 7) == 0)
        locked = [user >> 35 & 1 for _, _, user in beats if (user & 0xFFFFFFFF) >= base + 1000]
        report(f"pol {pol}: first QPSK beat {first_qpsk}, target {target}, lock kept {all(locked)}")
        assert np.all(np.diff(counts) == 1), "a symbol was lost or repeated"
        assert first_qpsk == target and all(locked)

    # Judge the lock before the transmitter switch and after the receiver switch
    tx_switch = int(next(index for index, value in zip(*(sent_symbols(records)[0][k] for k in ("index", "order")))
                         if value == 0))
    before = (switch_count(records, BAUD, tx_switch) - 200, 1 << 32)
    if order in JUDGE_RATE:
        assert all(v["false_windows"] == 0 for v in judge_locks(records, order, skip=before))
    assert all(v["false_windows"] == 0 for v in judge_locks(records, 0, from_count=target + 500))


# Resets under traffic with the sequencer running

def test_acq_resets_under_traffic():
    rng = np.random.default_rng(11)
    scenario = Scenario("acq_resets", order=1)
    scenario.taps = top.random_taps(scenario.build, rng)
    scenario.start()
    scenario.symbols(14000)

    # Software reset alone, an access in the first cycle after it, then acquire again
    scenario.sim.mark("software reset in mid-traffic")
    scenario.sim.add("SRST")
    scenario.sim.add("DPWAIT")
    scenario.sim.r(0x000, top.ID_VALUE)
    scenario.sim.d(ACQ_STATUS)
    scenario.sim.w(top.CTRL, CTRL_START)
    scenario.symbols(14000)

    # Hard reset alone: registers return to reset, so the sequencer is off until programmed again
    scenario.sim.mark("hard reset in mid-traffic")
    scenario.sim.add("HRST", 20)
    scenario.sim.r(0x000, top.ID_VALUE)
    scenario.sim.r(ACQ_STATUS, 0, 0xF)
    scenario.sim.r(top.STATUS, 0, STATUS_LOCK)
    scenario.symbols(2000)
    records = scenario.run()
    top.check_invariants(records)
    groups = [top.beat_segments(b) for b in records.beats]

    # Each stretch before a reset ends locked, and the stretch after the hard reset never locks
    for pol in range(2):
        stretches = groups[pol][-3:]
        assert len(stretches) == 3
        for stretch in stretches[:2]:
            assert lock_counts(stretch) is not None, "no lock before the next reset"
        assert lock_counts(stretches[2]) is None

    # Judge the locks of both stretches before the resets
    for segment in (-3, -2):
        verdicts = judge_locks(records, 1, segment=segment)
        assert all(v["false_windows"] == 0 for v in verdicts), "lock declared on a misconverged equalizer"
    srst_status = [value for cycle, value in [(int(r[0]), int(r[2], 16)) for r in records.apb
                                              if int(r[1], 16) == ACQ_STATUS]]
    assert any(value & 15 in (acq.IDLE, acq.SETTLE) for value in srst_status)
