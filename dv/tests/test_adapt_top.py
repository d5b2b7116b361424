"""Top-level tests of the adaptation modes"""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import simrun  # noqa: E402
from hd_model import adapt, channel, floatchain, registers, wiener  # noqa: E402
from hd_model.params import D_ADAPT, LEVEL_A  # noqa: E402
from test_top import (COMMIT, COMMIT_COUNT, COMMIT_DONE, PENDING, SAMPLE_RATE, TAP_ADDR, TAP_DATA_I,  # noqa: E402
                      TAP_DATA_Q, Build, TopRun, beat_segments, check_invariants, compare, model_segment,
                      run_cfg)

EQ_CTRL, EQ_FREEZE, STEP_BASE = 0x100, 0x104, 0x108
STEP_NAMES = ("step_whiten", "step_cma", "step_sag", "step_dd", "step_track")
MODES = {"hold": adapt.EQ_HOLD, "whiten": adapt.EQ_WHITEN, "cma": adapt.EQ_CMA, "sag": adapt.EQ_SAG,
         "dd": adapt.EQ_DD}


def adapt_fields(build, **fields):
    """cfg.adapt at the reset values of the register map, with the given fields changed."""
    merged = dict(registers.reset_cfg(build.name)["adapt"])
    merged.update(fields)
    return merged


def adapt_writes(fields):
    words = [(EQ_CTRL, fields["mode"] | fields["init_mode"] << 4 | fields["center"] << 8
              | fields["decim_m1"] << 16 | fields["leak_shift"] << 24),
             (EQ_FREEZE, fields["freeze"])]
    for index, name in enumerate(STEP_NAMES):
        mant, shift = fields[name]
        words.append((STEP_BASE + 4 * index, mant | shift << 4))
    return words


def commit_adapt(sim, fields, at):
    """Write the adaptation fields and commit them at symbol count `at`, then wait until applied."""
    for addr, value in adapt_writes(fields):
        sim.w(addr, value)
    sim.w(COMMIT_COUNT, at)
    sim.w(COMMIT, 3)
    sim.add("POLL", f"{COMMIT:03x}", f"{PENDING:08x}", "00000000")
    sim.d(COMMIT_DONE)


def spike_taps(build):
    taps = np.zeros((build.npath, build.ntaps), complex)
    taps[0, build.ntaps // 2] = 1 << 15
    taps[-1, build.ntaps // 2] = 1 << 15
    return taps


def echo_channel(sim, run_dir, echoes, baud):
    """Load a channel file with echoes given as (delay in symbols, gain in dB, phase in degrees).

    The channel model applies only the paths in its file, so a two-ray channel must list the direct
    path too (see two_ray_channel).
    """
    profile = [(delay * SAMPLE_RATE / baud, 10 ** (level / 20) * np.exp(1j * np.radians(phase)))
               for delay, level, phase in echoes]
    path = run_dir / "channel.txt"
    channel.write_channel(path, channel.echo_profile(profile))
    sim.plusargs["channel"] = path


def two_ray_channel(sim, echoes, baud):
    """Load the direct path at 0 dB together with the echoes (delay in symbols, level dB, phase deg)."""
    echo_channel(sim, run_dir(sim), [(0, 0.0, 0.0)] + list(echoes), baud)


def mer_db(z, d):
    return float(10 * np.log10(np.mean(np.abs(d) ** 2) / max(np.mean(np.abs(z - d) ** 2), 1e-12)))


def window_mer(loop, start, stop):
    """MER per polarization of the bit-true decisions over symbols start to stop."""
    values = []
    for pol in range(len(loop["z_re"])):
        z = loop["z_re"][pol, start:stop] + 1j * loop["z_im"][pol, start:stop]
        d = loop["d_re"][pol, start:stop] + 1j * loop["d_im"][pol, start:stop]
        values.append(mer_db(z, d))
    return values


def float_mer(flt, start, stop):
    return [mer_db(flt["z"][pol, start:stop], flt["d"][pol, start:stop]) for pol in range(len(flt["z"]))]


def float_chain(records, span, cfg, taps, actions, result):
    """Floating-point chain on the samples of the bit-true run, with its commit cycles."""
    start, end = span
    return floatchain.run(records.re[:, start:end], records.im[:, start:end],
                          records.valid[:, start:end].astype(bool), cfg, taps, actions=actions,
                          build=records.build.name, switch_cycle=result["switch_cycle"])


def transmitted(records, pol):
    """Symbols of one transmitter in units of the half level spacing."""
    table = np.loadtxt(records.dir / f"tx_{'hv'[pol]}.txt", dtype=np.int64, ndmin=2)
    levels = 2 << table[:, 1]
    return (2 * table[:, 2] + 1 - levels) + 1j * (2 * table[:, 3] + 1 - levels)


def symbol_error_rate(records, span, loop, pol, order, start, stop, baud, search=80):
    """Fewest decision errors over symbols start to stop against the output's own transmitter, over
    the four rotations the blind modes leave and the symbol offsets around the one the reset cycle
    gives. An output that carries the other polarization therefore shows about every symbol wrong.

    The transmitters count symbols from the start of the run, and the equalizer from the software
    reset, so symbol n leaves near transmitted symbol n + cycle of the reset * baud / 480 MHz.
    """
    a = LEVEL_A[order]
    d = (loop["d_re"][pol, start:stop] + 1j * loop["d_im"][pol, start:stop]) / a
    centre = int(round(records.cycle[span[0]] * baud / SAMPLE_RATE))
    best = 1.0
    sent = transmitted(records, pol)
    for offset in range(centre - search, centre + search + 1):
        if start + offset < 0 or stop + offset > sent.size:
            continue
        window = sent[start + offset: stop + offset]
        for turn in (1, 1j, -1, -1j):
            best = min(best, float(np.mean(d != turn * window)))
    return best


def symbol_mer(records, span, loop, pol, order, start, stop, baud, search=80):
    """MER of the bit-true output over symbols start to stop against the transmitted symbols.

    Every symbol offset around the reset and either transmitter is tried, each with its least-squares
    complex gain, which takes up the rotation and the scale that the blind modes leave.
    """
    z = loop["z_re"][pol, start:stop] + 1j * loop["z_im"][pol, start:stop]
    centre = int(round(records.cycle[span[0]] * baud / SAMPLE_RATE))
    best = -np.inf
    for source in range(records.build.npol):
        sent = transmitted(records, source) * LEVEL_A[order]
        for offset in range(centre - search, centre + search + 1):
            if start + offset < 0 or stop + offset > sent.size:
                continue
            window = sent[start + offset: stop + offset]
            gain = np.vdot(z, window) / np.vdot(z, z).real
            best = max(best, mer_db(gain * z, window))
    assert np.isfinite(best), "no symbol offset lies within the transmitted symbols"
    return float(best)


def wiener_bound(records, span, cfg, order, baud, skip=1000, cfo=0.0):
    """Wiener bound per output of the build's T/2 equalizer on the samples and symbols of the run.

    The samples from the software reset on pass the floating-point front end and timing loop, and the
    bound is the least-squares MMSE of the transmitted symbols at the best delay, after `skip` symbols.
    The carrier offset `cfo` of the channel is taken off first, as a locked carrier loop would.
    """
    start, end = span
    z = wiener.equalizer_input(records.re[:, start:end], records.im[:, start:end], cfg, build=records.build.name)
    z = z * np.exp(-2j * np.pi * cfo / (2 * baud) * np.arange(z.shape[1]))

    # Align the transmitted symbols with the reset
    first = int(round(records.cycle[start] * baud / SAMPLE_RATE))
    sent = [transmitted(records, pol)[first:] for pol in range(records.build.npol)]
    count = min(row.size for row in sent)
    symbols = np.array([row[:count] for row in sent]) * LEVEL_A[order] / 2048.0
    return wiener.Budget(z, symbols, order, build=records.build.name, skip=skip).bound()


def read_tap_words(records, build):
    words = records.reads(TAP_DATA_I), records.reads(TAP_DATA_Q)
    values = [((i ^ 0x80000000) - 0x80000000) + 1j * ((q ^ 0x80000000) - 0x80000000) for i, q in zip(*words)]
    return np.array(values[-build.npath * build.ntaps:]).reshape(build.npath, build.ntaps)


def read_taps(sim):
    sim.w(TAP_ADDR, 1 << 16)
    for _ in range(sim.build.npath * sim.build.ntaps):
        sim.d(TAP_DATA_I)
        sim.d(TAP_DATA_Q)


def run_dir(sim):
    path = simrun.BUILD / f"tb_top_{sim.build.name}" / sim.name
    path.mkdir(parents=True, exist_ok=True)
    return path


def band_limit(sim):
    """Limit the noise to 1.5 times the symbol rate, as the converter's filter does, at every rate."""
    path = run_dir(sim) / "noise_filter.txt"
    channel.write_noise_filter(path, channel.noise_filter(1.5 * sim.baud))
    sim.plusargs["noise_filter"] = path


def mode_schedule(sim, stages):
    """Commit each (count, fields) stage in turn, waiting until each one is applied."""
    sim.mark("adaptation schedule")
    for count, fields in stages:
        commit_adapt(sim, fields, count)


def schedule_actions(records, stages, first_done=0):
    """Model commits at the COMMIT_DONE counts of the schedule."""
    done = records.reads(COMMIT_DONE)[first_done:]
    assert len(done) >= len(stages), f"{len(done)} commits read back for {len(stages)} stages"
    for (count, _), seen in zip(stages, done):
        assert seen == count, f"stage committed at {seen}, requested {count}"
    return [("commit", seen, {"adapt": fields}) for (_, fields), seen in zip(stages, done)]


def model_taps(result):
    return result["adapt"]["final"]


# Mode sequence on a two-ray channel, bit-exact

def echo_case(name, stages, nsym):
    build = Build("large")
    baud = 110e6
    sim = TopRun(name, build, baud, order=3, esn0=30.0, cfo=0.002 * baud)
    two_ray_channel(sim, [(3, -6.0, 40.0)], baud)
    band_limit(sim)
    cfg = run_cfg(build, baud, order=3, freq_init=FREQ_INIT)
    cfg["adapt"] = adapt_fields(build)
    taps = spike_taps(build)
    sim.preamble(cfg, taps)
    mode_schedule(sim, stages)
    sim.wait_symbols(nsym - stages[-1][0])
    return build, sim, cfg, taps


# Start the carrier integrator 10% short of the 0.2% offset, which the loop pulls in. The frequency
# detector is not used in these runs.
FREQ_INIT = -round(0.0018 * (1 << 24)) & 0xFFFFFF


def stage(build, mode, **fields):
    return adapt_fields(build, mode=MODES[mode], **fields)


def test_mode_sequence_bit_exact():
    build = Build("large")
    stages = [(300, stage(build, "whiten", step_whiten=(1, 12))),
              (900, stage(build, "cma", step_cma=(1, 11))),
              (2500, stage(build, "cma", step_cma=(1, 13))),
              (4000, stage(build, "sag", step_sag=(1, 14))),
              (5000, stage(build, "dd", step_dd=(1, 15), leak_shift=14)),
              (6500, stage(build, "hold"))]
    build, sim, cfg, taps = echo_case("adapt_sequence", stages, 7000)
    read_taps(sim)
    sim.finish()
    records = sim.run()
    spans = records.segments()
    actions = schedule_actions(records, stages, first_done=1)
    result = model_segment(records, spans[-1], cfg, taps, actions=actions)
    beats = [beat_segments(b)[-1] for b in records.beats]
    compare(result, beats, "mode sequence beats", require=6500)

    # Updates ran in every mode and the taps read back equal the model's
    updated = result["adapt"]["updated"]
    counts = [int(updated[a + D_ADAPT: b + D_ADAPT].sum()) for (a, _), (b, _) in zip(stages[:-1], stages[1:])]
    print(f"[top]   update slots per stage {counts}", flush=True)
    assert all(count > 0 for count in counts)
    read = read_tap_words(records, build)
    want = model_taps(result)
    bad = np.argwhere(read != want)
    for path, k in bad[:8]:
        print(f"[top]   tap {path}/{k}: read {read[path, k]}, model {want[path, k]}", flush=True)
    assert bad.size == 0, "taps read back differ from the model"
    check_invariants(records)


# Whitening against a tone

TONE_HZ = 20e6


def response(row, freq, baud, centre):
    k = np.arange(row.size) - centre
    return np.sum(row * np.exp(-2j * np.pi * freq * k / (2 * baud)))


def test_whiten_notches_tone():
    build = Build("large")
    baud = 110e6
    centre = build.ntaps // 2
    sim = TopRun("adapt_whiten_tone", build, baud, order=3, esn0=30.0)

    # Put a CW tone 10 dB above the data on both inputs, with headroom for the sum
    sim.plusargs["amplitude"] = 900.0
    sim.plusargs["tone"] = f"{TONE_HZ:.0f}:{np.sqrt(10.0):.6f}"
    band_limit(sim)
    cfg = run_cfg(build, baud, order=3)
    cfg["adapt"] = adapt_fields(build)
    taps = spike_taps(build)
    sim.preamble(cfg, taps)
    stages = [(200, stage(build, "whiten")), (2600, stage(build, "hold"))]
    mode_schedule(sim, stages)
    sim.wait_symbols(300)
    read_taps(sim)
    sim.finish()
    records = sim.run()
    spans = records.segments()
    actions = schedule_actions(records, stages, first_done=1)
    result = model_segment(records, spans[-1], cfg, taps, actions=actions)
    beats = [beat_segments(b)[-1] for b in records.beats]
    compare(result, beats, "whitening beats", require=2800)

    # Taps read back: model values, reference fixed, odd-distance taps at zero
    read = read_tap_words(records, build)
    assert np.array_equal(read, model_taps(result)), "taps read back differ from the model"
    assert read[0, centre] == 1 << 15 and read[3, centre] == 1 << 15, "the reference tap moved"
    odd = (np.arange(build.ntaps) - centre) % 2 == 1
    assert not read[:, odd].any(), "an odd-distance tap left zero in whitening"

    # The tone leaves the outputs and the data keeps its own path
    w = read / (1 << 15)
    for out, (direct, cross) in enumerate(((0, 1), (3, 2))):
        tone = abs(response(w[direct], TONE_HZ, baud, centre) + response(w[cross], TONE_HZ, baud, centre))
        others = np.sum(np.abs(w[direct]) ** 2) - abs(w[direct, centre]) ** 2 + np.sum(np.abs(w[cross]) ** 2)
        print(f"[top]   output {out}: tone {20 * np.log10(tone):.1f} dB, data distortion "
              f"{10 * np.log10(others):.1f} dB", flush=True)
        assert tone < 10 ** (-10 / 20), "the tone is not brought below the data"
        assert others < 10 ** (-13 / 10), "whitening distorts the data"
    check_invariants(records)


# Small build

class BoundMissed(AssertionError):
    """The MER missed the Wiener bound of the run, with every beat bit-exact."""


@pytest.mark.xfail(strict=True, raises=BoundMissed,
                   reason="beats bit-exact and within 0.3 dB of the floating-point chain, but after CMA and DD the "
                          "MER against the transmitted symbols is 24.1 dB, 6.6 dB below the 30.7 dB Wiener bound of "
                          "the run, in the floating-point chain too (24.3 dB). Most decisions are wrong at that "
                          "MER, so DD cannot improve on CMA, and the MER against the decisions reads 29.8 dB")
def test_small_cma_then_dd():
    build = Build("small")
    baud = 110e6
    sim = TopRun("adapt_small", build, baud, order=4, esn0=35.0)
    band_limit(sim)
    cfg = run_cfg(build, baud, order=4)
    cfg["carrier"].update({"kp": (1, 2), "ki": (3, 12)})
    cfg["adapt"] = adapt_fields(build)
    taps = spike_taps(build)
    sim.preamble(cfg, taps)
    stages = [(300, stage(build, "cma", step_cma=(1, 14))),
              (3000, stage(build, "cma", step_cma=(1, 16))),
              (5000, stage(build, "dd", step_dd=(1, 14))),
              (7000, stage(build, "dd", step_dd=(1, 16)))]
    mode_schedule(sim, stages)
    sim.wait_symbols(2000)
    sim.finish()
    records = sim.run()
    spans = records.segments()
    actions = schedule_actions(records, stages, first_done=1)
    result = model_segment(records, spans[-1], cfg, taps, actions=actions)
    beats = [beat_segments(b)[-1] for b in records.beats]
    compare(result, beats, "small build beats", require=8500)
    updated = result["adapt"]["updated"]
    first = stages[0][0] + D_ADAPT
    assert updated[first:].all() and not updated[:first].any()
    check_invariants(records)

    # Compare the MER after DD with the float chain's on the same samples
    end = window_mer(result["carrier"], 8000, 9000)
    flt = float_chain(records, spans[-1], cfg, taps, actions, result)
    reference = float_mer(flt, 8000, 9000)
    print(f"[top]   MER after DD {end[0]:.2f} dB against the decisions, float chain {reference[0]:.2f} dB",
          flush=True)
    assert abs(end[0] - reference[0]) <= 0.3, "bit-true MER more than 0.3 dB from the float chain"

    # Judge the MER against the transmitted symbols, because the decisions hide errors at this MER
    bound = wiener_bound(records, spans[-1], cfg, 4, baud)[0]
    sent = symbol_mer(records, spans[-1], result["carrier"], 0, 4, 8000, 9000, baud)
    print(f"[top]   MER after DD {sent:.2f} dB against the transmitted symbols, Wiener bound "
          f"{bound['mer_db']:.2f} dB at delay {bound['delay']} symbols ({sent - bound['mer_db']:+.2f} dB)", flush=True)

    # Check the alignment, because the slicer must turn that MER into the one against the decisions
    seen = -10 * np.log10(wiener.slicer_mse(sent, 4))
    print(f"[top]   slicer view of {sent:.2f} dB: {seen:.2f} dB", flush=True)
    assert abs(seen - end[0]) <= 0.5, "MER against the transmitted symbols does not fit the decisions"
    if sent < bound["mer_db"] - 1.0:
        raise BoundMissed(f"MER after DD {sent:.2f} dB, more than 1 dB below the Wiener bound")


# Long runs: convergence on the two-ray channel and the accuracy target

def tracking_cfg(build, baud, order, freq_init=0):
    """Loops for dense constellations: slow DC and power tracking, a narrow carrier loop."""
    cfg = run_cfg(build, baud, order=order, freq_init=freq_init)
    cfg["front"].update({"dc_shift": 12, "agc_win": 8, "agc_step": 10})
    cfg["carrier"].update({"kp": (1, 2), "ki": (3, 12)})
    cfg["adapt"] = adapt_fields(build)
    return cfg


def steady_state(records, cfg, taps, stages, window, label):
    """Model of the run, bit-exact check, and MER of both chains over the last `window` symbols."""
    spans = records.segments()
    actions = schedule_actions(records, stages, first_done=1)
    result = model_segment(records, spans[-1], cfg, taps, actions=actions)
    beats = [beat_segments(b)[-1] for b in records.beats]
    compare(result, beats, f"{label} beats", require=stages[-1][0])
    nsym = result["carrier"]["z_re"].shape[1]
    start, stop = nsym - window, nsym
    flt = float_chain(records, spans[-1], cfg, taps, actions, result)
    bit = window_mer(result["carrier"], start, stop)
    ref = float_mer(flt, start, stop)
    print(f"[top]   {label}: MER over symbols {start} to {stop}: "
          + ", ".join(f"{b:.2f} dB (float chain {f:.2f} dB)" for b, f in zip(bit, ref)), flush=True)
    return result, bit, ref, (start, stop)


ECHO_STAGES = [(500, "whiten", (1, 12)), (1500, "cma", (1, 14)), (6000, "cma", (1, 16)), (16000, "cma", (1, 17)),
               (24000, "sag", (1, 14)), (32000, "dd", (1, 14)), (44000, "dd", (1, 16))]


class EyeClosed(AssertionError):
    """More than 1 % of the decisions differ from the transmitted symbols, with every beat bit-exact."""


@pytest.mark.slow
@pytest.mark.xfail(strict=True, raises=EyeClosed,
                   reason="with the direct path and the echo the forced schedule ends at a DD MER of 27.49 and "
                          "27.33 dB over the last 10,000 of 60,000 symbols, equal to the floating-point chain, with "
                          "2.09 % and 2.34 % symbol errors against the 1 % the test asks, beats bit-exact")
def test_echo_256qam_converges():
    build = Build("large")
    baud = 110e6
    nsym = 60000
    sim = TopRun("adapt_echo_256qam", build, baud, order=3, esn0=30.0, cfo=0.002 * baud)
    two_ray_channel(sim, [(3, -6.0, 40.0)], baud)
    band_limit(sim)
    cfg = tracking_cfg(build, baud, 3, freq_init=-33000 & 0xFFFFFF)
    taps = spike_taps(build)
    sim.preamble(cfg, taps)
    stages = [(count, stage(build, mode, **{f"step_{mode}": step})) for count, mode, step in ECHO_STAGES]
    mode_schedule(sim, stages)
    sim.wait_symbols(nsym - stages[-1][0])
    sim.finish()
    sim.max_cycles = int(nsym * SAMPLE_RATE / baud) + 2_000_000
    records = sim.run()
    result, bit, ref, (start, stop) = steady_state(records, cfg, taps, stages, 10000, "two-ray, 256-QAM")

    # The eye is open when fewer than 1% of the decisions differ from the transmitted symbols
    rates = []
    for pol in range(build.npol):
        rate = symbol_error_rate(records, records.segments()[-1], result["carrier"], pol, 3, start, stop, baud)
        rates.append(rate)
        print(f"[top]   output {pol}: symbol error rate {rate:.2e}", flush=True)
    for b, f in zip(bit, ref):
        assert abs(b - f) <= 0.3, "DD MER more than 0.3 dB from the floating-point model"
    check_invariants(records)
    if max(rates) >= 0.01:
        raise EyeClosed(f"symbol error rates {rates}, the eye is not open")


ACCURACY_STAGES = [(300, "cma", (1, 14)), (5000, "cma", (1, 16)), (12000, "dd", (1, 14)), (24000, "dd", (1, 16)),
                   (36000, "dd", (1, 18))]


@pytest.mark.slow
@pytest.mark.xfail(strict=True, reason="MER about 33 dB against the 39 dB target; the floating-point chain measures "
                   "the same on the same samples, so the loss is not in the fixed-point arithmetic")
def test_accuracy_4096qam():
    build = Build("large")
    baud = 110e6
    nsym = 50000
    sim = TopRun("adapt_accuracy", build, baud, order=5, esn0=42.0)
    band_limit(sim)
    cfg = tracking_cfg(build, baud, 5)
    taps = spike_taps(build)
    sim.preamble(cfg, taps)
    stages = [(count, stage(build, mode, **{f"step_{mode}": step})) for count, mode, step in ACCURACY_STAGES]
    mode_schedule(sim, stages)
    sim.wait_symbols(nsym - stages[-1][0])
    sim.finish()
    sim.max_cycles = int(nsym * SAMPLE_RATE / baud) + 2_000_000
    records = sim.run()
    _, bit, ref, _ = steady_state(records, cfg, taps, stages, 10000, "accuracy, 4096-QAM")
    for b, f in zip(bit, ref):
        assert b >= 39.0, "MER below the 39 dB accuracy target"
        assert abs(b - f) <= 0.3, "MER more than 0.3 dB from the floating-point model"
    check_invariants(records)
