"""Top-level tests of the bank energy and the MER means"""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
from hd_model import adapt, mon  # noqa: E402
from test_top import (COMMIT_DONE, SAT_COUNT, TAP_ADDR, Build, TopRun, beat_segments, centre_taps,  # noqa: E402
                      check_invariants, compare, model_segment, random_taps, run_cfg)

BANK_ENERGY = 0x12C
SYMBOL_COUNT = 0x020
MON_CTRL, MER, MER_ERR, MER_SIG = 0x280, 0x284, 0x28C, 0x294
SAT_MER = (28, 29)
ENERGY_SHIFT, ENERGY_MAX = 14, (1 << 24) - 1
TAP_MIN = -(1 << 17)

# Counts of the two MER_WIN commits
CLAMP_COUNT, LONG_COUNT = 2000, 2300


def signed16(value):
    return ((value & 0xFFFF) ^ 0x8000) - 0x8000


# Bank energy of every bank

def energy_taps(build, rng):
    taps = random_taps(build, rng)

    # Fill the last bank with the most negative value, which gives the largest energy, 2^23
    taps[-1, -4:] = TAP_MIN + 1j * TAP_MIN

    # Put parts above 16 bits into the bank before it
    sign = rng.choice([-1, 1], size=(4, 2))
    large = sign * rng.integers(1 << 15, 1 << 17, size=(4, 2))
    taps[-1, -8:-4] = large[:, 0] + 1j * large[:, 1]
    return taps


def expected_energy(taps, build):
    parts = np.stack([taps.real, taps.imag], axis=-1).astype(np.int64)
    power = (parts ** 2).sum(axis=-1).reshape(build.npath, build.ntaps // 4, 4).sum(axis=-1)
    return np.minimum(power >> ENERGY_SHIFT, ENERGY_MAX)


@pytest.mark.parametrize("build_name", ["large", "small"])
def test_bank_energy_reads(build_name):
    build = Build(build_name)
    baud = 110e6
    nbank = build.ntaps // 4
    sim = TopRun("bank_energy", build, baud, order=0, esn0=25.0)
    cfg = run_cfg(build, baud, order=0)
    taps = energy_taps(build, np.random.default_rng(61))
    want = expected_energy(taps, build)
    model = adapt.bank_energy((taps.real, taps.imag), build_name)
    assert np.array_equal(want, model), "the model and the test disagree on the energies"
    assert want.max() == 1 << 23

    # Write the taps in hold mode and let the walk pass every bank
    sim.preamble(cfg, taps)
    sim.add("WAIT", 2000)

    # List every bank, then two addresses on each feedback path, which read 0
    addresses = [(path, 4 * bank + bank % 4, int(want[path, bank]))
                 for path in range(build.npath) for bank in range(nbank)]
    addresses += [(4 + pol, index, 0) for pol in range(build.npol) for index in (0, 13)]

    # Address each one, then read at once, after 300 cycles and three times 100 cycles apart
    for path, index, _ in addresses:
        sim.w(TAP_ADDR, path << 8 | index)
        sim.d(BANK_ENERGY)
        sim.add("WAIT", 300)
        sim.d(BANK_ENERGY)
        for _ in range(3):
            sim.add("WAIT", 100)
            sim.d(BANK_ENERGY)
    sim.finish()
    records = sim.run()

    # Compare the beats
    spans = records.segments()
    result = model_segment(records, spans[-1], cfg, taps)
    beats = [beat_segments(b)[-1] for b in records.beats]
    compare(result, beats, "bank energy run beats", require=1000)

    # Check every read against the energy of its bank
    reads = records.reads(BANK_ENERGY)
    assert len(reads) == 5 * len(addresses), f"{len(reads)} BANK_ENERGY reads for {len(addresses)} addresses"
    wrong = []
    for number, (path, index, expected) in enumerate(addresses):
        got = reads[5 * number: 5 * number + 5]
        if any(value != expected for value in got):
            wrong.append(f"path {path} index {index}: read {got}, expected {expected}")
    for text in wrong[:8]:
        print(f"[top]   {text}", flush=True)
    print(f"[top]   {len(addresses) - len(wrong)} of {len(addresses)} addresses read their energy "
          f"(bank 0 of HH {int(want[0, 0])}, largest {int(want.max())})", flush=True)
    assert not wrong, f"{len(wrong)} addresses read a wrong energy"
    check_invariants(records)


# MER means above 32 bits

def read_mer(sim, npol):
    sim.d(SYMBOL_COUNT)
    for pol in range(npol):
        sim.d(MER_ERR + 4 * pol)
        sim.d(MER_SIG + 4 * pol)
        sim.d(MER + 4 * pol)
    sim.d(SYMBOL_COUNT)


def window_values(windows, close_index):
    index = list(windows["close"]).index(close_index)
    return int(windows["err"][index]), int(windows["sig"][index]), int(windows["mer"][index])


@pytest.mark.parametrize("build_name", ["large", "small"])
def test_mer_mean_clamp(build_name):
    build = Build(build_name)
    baud = 110e6
    sim = TopRun("mer_clamp", build, baud, order=0, esn0=25.0)
    cfg = run_cfg(build, baud, order=0)
    taps = centre_taps(build)
    sim.w(MON_CTRL, 15)
    sim.preamble(cfg, taps)

    # Read the registers before any window has closed
    sim.wait_symbols(CLAMP_COUNT - 300)
    read_mer(sim, build.npol)

    # Commit one-symbol windows at CLAMP_COUNT, so that window holds every symbol since the reset
    sim.w(MON_CTRL, 0)
    sim.commit_wait(at=CLAMP_COUNT)
    read_mer(sim, build.npol)

    # Return to long windows, so the last one-symbol window stays in the registers
    sim.w(MON_CTRL, 15)
    sim.commit_wait(at=LONG_COUNT)
    sim.wait_symbols(50)
    read_mer(sim, build.npol)
    read_mer(sim, build.npol)
    for pol in range(build.npol):
        sim.d(SAT_COUNT + 4 * SAT_MER[pol])
    sim.finish()
    records = sim.run()

    # Compare the beats
    spans = records.segments()
    result = model_segment(records, spans[-1], cfg, taps)
    beats = [beat_segments(b)[-1] for b in records.beats]
    compare(result, beats, "MER clamp run beats", require=LONG_COUNT)
    assert records.reads(COMMIT_DONE)[-2:] == [CLAMP_COUNT, LONG_COUNT], "a MER_WIN commit landed late"

    # Model the windows with the committed widths
    loop = result["carrier"]
    counts = records.reads(SYMBOL_COUNT)
    assert len(counts) == 8, f"{len(counts)} SYMBOL_COUNT reads"
    for pol in range(build.npol):
        dec = np.stack([loop["d_re"][pol], loop["d_im"][pol]], axis=1)
        err = np.stack([loop["e_re"][pol], loop["e_im"][pol]], axis=1)
        widths = np.full(dec.shape[0], 15)
        widths[CLAMP_COUNT:LONG_COUNT] = 0
        windows = mon.mer_windows(dec, err, widths)
        errs = records.reads(MER_ERR + 4 * pol)
        sigs = records.reads(MER_SIG + 4 * pol)
        codes = [signed16(code) for code in records.reads(MER + 4 * pol)]
        reads = list(zip(errs, sigs, codes))
        assert len(reads) == 4, f"pol {pol}: {len(reads)} MER reads"

        # Check that the window at CLAMP_COUNT reaches the clamp
        clamped = window_values(windows, CLAMP_COUNT)
        assert clamped[1] == mon.MEAN_MAX, f"pol {pol}: model MER_SIG {clamped[1]} at the clamp count"
        assert windows["sat"][CLAMP_COUNT], f"pol {pol}: the model does not count the clamp"
        print(f"[top]   pol {pol}: model window at {CLAMP_COUNT} MER_ERR {clamped[0]}, MER_SIG {clamped[1]}, "
              f"MER {clamped[2] / 256:.2f} dB", flush=True)

        # Expect zeros before the first window closed
        assert counts[1] < CLAMP_COUNT and not windows["close"][windows["close"] < counts[1]].size
        assert reads[0] == (0, 0, 0), f"pol {pol}: read {reads[0]} before any window closed"

        # Match each read in one-symbol windows with a window that closed after the clamp
        recent = [i for i in windows["close"] if CLAMP_COUNT < i < counts[3]]
        for position, name in enumerate(("MER_ERR", "MER_SIG", "MER")):
            values = {window_values(windows, i)[position] for i in recent}
            assert reads[1][position] in values, \
                f"pol {pol}: {name} {reads[1][position]} between counts {counts[2]} and {counts[3]}, model {values}"

        # Expect the last one-symbol window once the long windows are back
        last = window_values(windows, LONG_COUNT - 1)
        for number in (2, 3):
            assert counts[2 * number + 1] < (1 << 15) - 1
            assert reads[number] == last, f"pol {pol}: read {reads[number]}, model {last}"

        # Count the saturated symbols
        saturated = int(windows["sat"][:counts[-1]].sum())
        seen = records.reads(SAT_COUNT + 4 * SAT_MER[pol])[-1]
        print(f"[top]   pol {pol}: SAT_MER {seen}, model {saturated}; MER reads {reads}", flush=True)
        assert seen == saturated, f"pol {pol}: SAT_MER {seen}, model {saturated}"
    check_invariants(records)
