"""Top-level commits of the front-end fields"""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import test_top as top  # noqa: E402

BAUD = 110e6
ORDER = 2
SPACING = 400
IQ_GAIN_OVR, IQ_PHASE_OVR = 0x048, 0x04C

# Front-end changes committed one after another, each one or two fields of one group
CHANGES = {
    "dc": [
        {"dc_shift": 8},
        {"dc_en": 0},
        {"dc_en": 1, "dc_shift": 11},
    ],
    "iq": [
        {"iq_step": 7},
        {"iq_ovr": 1, "iq_gain_ovr": 0x0300, "iq_phase_ovr": 0xFD80},
        {"iq_ovr": 0, "iq_step": 12},
        {"iq_en": 0},
        {"iq_en": 1},
    ],
    "agc": [
        {"agc_win": 9},
        {"agc_step": 9},
        {"agc_win": 5, "agc_step": 5},
        {"agc_target": 0x3C0000},
        {"agc_freeze": 1},
        {"agc_freeze": 0, "agc_target": 0x400000},
        {"agc_en": 0},
        {"agc_en": 1, "agc_win": 8, "agc_step": 12},
    ],
}


def report(text):
    print(f"[front-top] {text}", flush=True)


def program_front(sim, cfg, front):
    """Shadow writes of the four front-end registers."""
    writes = top.register_writes(dict(cfg, front=front))
    for addr, value in writes:
        if addr in (top.FRONT_CTRL, top.AGC_TARGET, IQ_GAIN_OVR, IQ_PHASE_OVR):
            sim.w(addr, value)


@pytest.mark.parametrize("build_name,group", [("large", group) for group in CHANGES] + [("small", "agc")],
                         ids=list(CHANGES) + ["agc-small"])
def test_front_commit_midstream(build_name, group):
    build = top.Build(build_name)
    sim = top.TopRun(f"front_commit_{group}_{build_name}", build, BAUD, order=ORDER, esn0=30.0, cfo=2000.0)
    cfg = top.run_cfg(build, BAUD, order=ORDER)
    taps = top.centre_taps(build)
    sim.preamble(cfg, taps)
    sim.wait_symbols(2 * SPACING)

    # Commit each change at the next symbol while the stream runs
    front = dict(cfg["front"])
    for change in CHANGES[group]:
        front.update(change)
        sim.mark(" ".join(f"{name}={value}" for name, value in change.items()))
        program_front(sim, cfg, front)
        sim.commit_wait()
        sim.wait_symbols(SPACING)
    sim.finish()
    records = sim.run()
    top.check_invariants(records)

    # Model the commits at the symbols that COMMIT_DONE reported
    done = records.reads(top.COMMIT_DONE)[1:]
    assert len(done) == len(CHANGES[group]), f"{len(done)} commits read back, {len(CHANGES[group])} made"
    actions = [("commit", symbol, {"front": change}) for symbol, change in zip(done, CHANGES[group])]
    report(f"{group}: commits at symbols {done}")
    span = records.segments()[-1]
    result = top.model_segment(records, span, cfg, taps, actions=actions)
    beats = [top.beat_segments(b)[-1] for b in records.beats]
    top.compare(result, beats, f"{group} commit beats", require=(len(done) + 1) * SPACING)
