"""Acquisition target setup on the RTL"""

import sys
import time
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import acq_target  # noqa: E402
import test_acq_top as acqtop  # noqa: E402
import test_top as top  # noqa: E402
from hd_model import acq, chain, channel, dfe  # noqa: E402

SAMPLE_RATE = 480e6
STEP_REGISTERS = {"step_whiten": 0x108, "step_cma": 0x10C, "step_sag": 0x110, "step_dd": 0x114, "step_track": 0x118}
CAR_FD = 0x188
SYMBOLS = 20000


def report(text):
    print(f"[target] {text}", flush=True)


def target_writes(cfg):
    """Register writes of the target settings that the common programming leaves at reset."""
    writes = [(offset, cfg["adapt"][name][0] | cfg["adapt"][name][1] << 4) for name, offset in STEP_REGISTERS.items()
              if name in cfg["adapt"]]
    carrier = cfg["carrier"]
    writes.append((top.CAR_CTRL, carrier["loop_en"] | carrier["freeze"] << 1 | carrier["fd_en"] << 2
                   | carrier.get("dd_weight", 0) << 3))
    writes.append((CAR_FD, carrier["fd_span"] | carrier["fd_ring_tol"] << 8 | carrier["kf"][0] << 16
                   | carrier["kf"][1] << 20))
    return writes


@pytest.mark.parametrize("seed", [0, 3])
def test_target_acq_setup_bit_exact(seed):
    # Take the echo, offset and settings of one seed of the acquisition target
    setup = acq_target.acq_setup(seed)
    cfg = acq_target.run_cfg(3)
    fields = acqtop.acq_fields(**cfg["acq"])
    build = top.Build("large")
    sim = top.TopRun(f"target_acq_{seed}", build, acq_target.BAUD, order=3, esn0=30.0,
                     cfo=setup["offset"] * acq_target.BAUD, seed=seed + 1)
    sim.max_cycles = 40_000_000
    report(f"seed {seed}: echo {setup['delay']:.2f} symbols at {setup['level']:.2f} dB, offset "
           f"{setup['offset'] * 100:+.3f} % of the symbol rate")

    # Write the echo for the channel model
    path = top.simrun.BUILD / "tb_top_large" / sim.name
    path.mkdir(parents=True, exist_ok=True)
    channel.write_channel(path / "channel.txt", channel.echo_channel(setup["echoes"], acq_target.BAUD))
    sim.plusargs["channel"] = path / "channel.txt"

    # Configure with the sequencer off, start the stream, then turn the sequencer on at a tagged symbol
    taps = acq_target.centre_taps()
    sim.mark("configure")
    sim.program(cfg)
    for addr, value in target_writes(cfg) + acqtop.acq_writes(dict(fields, seq_en=0)):
        sim.w(addr, value)
    sim.load_taps(taps)
    sim.commit_wait()
    sim.add("WAIT", int(2 * (build.ntaps + 24) * SAMPLE_RATE / acq_target.BAUD) + 400)
    sim.mark("start")
    sim.add("MUTE", 0)
    sim.add("SRST")
    sim.add("DPWAIT")
    sim.w(top.CTRL, acqtop.CTRL_START)
    sim.w(acqtop.ACQ_CTRL, acqtop.acq_writes(fields)[0][1])
    sim.commit_wait()
    for _ in range(SYMBOLS // 4000 + 1):
        sim.wait_symbols(4000)
        sim.d(acqtop.ACQ_STATUS)
    sim.finish()
    records = sim.run()
    top.check_invariants(records)
    for cycle, text in acqtop.status_trace(records):
        report(f"  cycle {cycle}: {text}")

    # Run the model on the recorded input and compare every beat
    tagged = records.reads(top.COMMIT_DONE)[1]
    start, end = records.segments()[-1]
    end = min(end, start + int((SYMBOLS + 200) * SAMPLE_RATE / acq_target.BAUD))
    began = time.time()
    result = chain.run(records.re[:, start:end], records.im[:, start:end],
                       records.valid[:, start:end].astype(bool), dict(cfg, acq=dict(fields, seq_en=0)), taps,
                       actions=[("commit", tagged, {"acq": {"seq_en": 1}})], build="large", sequencer=True)
    states = result["adapt"]["states"]
    changes = [(int(n), acq.STATE_NAMES[states[n]]) for n in np.flatnonzero(np.diff(states)) + 1]
    report(f"model in {time.time() - began:.0f} s, sequencer on from {tagged}, states {changes}")
    beats = [[beat for beat in top.beat_segments(b)[-1] if (beat[2] & 0xFFFFFFFF) < SYMBOLS] for b in records.beats]
    top.compare(result, beats, "beats of the target setup", require=SYMBOLS // 2)
    assert {"SETTLE", "WHITEN", "CMA", "SAG"} <= {name for _, name in changes}

    # Check that the feedback section ran SOFT in CMA and HARD in SAG
    modes = set(np.unique(result["adapt"]["dfe"]["mode"]).tolist())
    report(f"feedback modes of the section: {sorted(modes)}")
    assert {dfe.SOFT, dfe.HARD} <= modes
