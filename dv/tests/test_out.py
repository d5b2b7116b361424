"""Output unit: elastic buffer order, overflow, gap flag, resets and idle."""

import sys
from collections import deque
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
import simrun  # noqa: E402

SOURCES = [
    "rtl/hd_pkg.sv",
    "rtl/hd_clock_gate.sv",
    "rtl/hd_ram_sp.sv",
    "rtl/hd_out.sv",
    "dv/tb/hd_tb_pkg.sv",
    "dv/tb/hd_out_tb.sv",
]

SINK_ON = 0
EMPTY_LATENCY = 5


def build(depth):
    name = "out_tb" if depth == 2048 else f"out_tb_d{depth}"
    return simrun.build(name, "hd_out_tb", SOURCES, defines=["HD_LARGE"],
                        extra_args=[f"-GDEPTH={depth}"])


def tuser_of(count, order, lock, gap):
    return count | (order << 32) | (lock << 35) | (gap << 36)


class Model:
    """Reference buffer: a queue of kept symbols, full at `depth` symbols held."""

    def __init__(self, depth):
        self.depth = depth
        self.queue = deque()
        self.gap_pending = 0
        self.expect_overflow = set()
        self.expect_tag = set()
        self.levels = []
        self.level = 0
        self.stats = dict(inputs=0, outputs=0, drops=0, gaps=0, srst=0, hard=0, kept=0,
                          resumed=0)
        self.soft_last = False
        self.latency = []
        self.max_run = 0
        self.run = 0
        self.last_out = None
        self.errors = []
        self.first_drop = None
        self.min_count = 1 << 32
        self.max_count = 0
        self.begin = 0

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(text)

    def cycle(self, t, recs):
        hard = "R" in recs
        soft = recs.get("S")
        if hard:
            if "I" in recs or "O" in recs:
                self.error(f"cycle {t}: symbol or beat during hard reset")
            self.queue.clear()
            self.gap_pending = 0
            self.stats["hard"] += 1
        soft_first = soft is not None and not self.soft_last
        if soft is None and self.soft_last and "I" in recs:
            self.stats["resumed"] += 1
        self.soft_last = soft is not None
        if soft is not None:
            self.stats["srst"] += 1
            if "I" in recs:
                self.error(f"cycle {t}: testbench drove a symbol in software reset")
            if soft["tvalid"]:
                if not self.queue:
                    self.error(f"cycle {t}: beat offered in software reset with nothing held")
                elif (soft["tdata"], soft["tuser"]) != self.expected_beat(self.queue[0]):
                    self.error(f"cycle {t}: offered beat in software reset is not the oldest symbol")
        if "I" in recs and not hard and soft is None:
            sym = recs["I"]
            self.stats["inputs"] += 1
            self.min_count = min(self.min_count, sym["count"])
            self.max_count = max(self.max_count, sym["count"])
            if sym["tag"]:
                self.expect_tag.add(t + 1)
            if len(self.queue) >= self.depth:
                self.expect_overflow.add(t + 1)
                if self.first_drop is None:
                    self.first_drop = t
                self.gap_pending = 1
                self.stats["drops"] += 1
            else:
                sym["gap"] = self.gap_pending
                self.stats["gaps"] += self.gap_pending
                self.gap_pending = 0
                sym["empty"] = len(self.queue) == 0
                self.queue.append(sym)
        if "O" in recs:
            beat = recs["O"]
            self.stats["outputs"] += 1
            if not self.queue:
                self.error(f"cycle {t}: beat with nothing held")
            else:
                head = self.queue.popleft()
                want = self.expected_beat(head)
                if (beat["tdata"], beat["tuser"]) != want:
                    self.error(f"cycle {t}: beat {beat['tdata']:018x} {beat['tuser']:010x}, "
                               f"expected {want[0]:018x} {want[1]:010x}")
                if head["empty"]:
                    self.latency.append(t - head["cycle"])
            self.run = self.run + 1 if self.last_out == t - 1 else 1
            self.max_run = max(self.max_run, self.run)
            self.last_out = t
        if soft is not None:
            keep = soft["tvalid"] and not soft["tready"]
            head = self.queue[0] if self.queue else None
            if keep and soft_first:
                self.stats["kept"] += 1
            self.queue.clear()
            if keep and head is not None:
                self.queue.append(head)
            self.gap_pending = 0
        if len(self.queue) != self.level:
            self.level = len(self.queue)
            self.levels.append((t + 1, self.level))

    @staticmethod
    def expected_beat(sym):
        return sym["llr"], tuser_of(sym["count"], sym["order"], sym["lock"], sym["gap"])


def parse(path):
    depth = None
    begin = end = None
    cycles = {}
    overflow = set()
    tag = set()
    levels = []
    idle = []
    for line in Path(path).read_text().splitlines():
        f = line.split()
        if not f:
            continue
        kind = f[0]
        if kind == "P":
            depth = int(f[2])
            continue
        t = int(f[1])
        if kind == "B":
            begin = t
        elif kind == "E":
            end = t
        elif kind == "F":
            overflow.add(t)
        elif kind == "T":
            tag.add(t)
        elif kind == "L":
            levels.append((t, int(f[2])))
        elif kind == "D":
            idle.append((t, int(f[2]), int(f[3])))
        elif kind == "R":
            cycles.setdefault(t, {})["R"] = True
        elif kind == "S":
            cycles.setdefault(t, {})["S"] = dict(tvalid=int(f[2]), tready=int(f[3]),
                                                 tdata=int(f[4], 16), tuser=int(f[5], 16))
        elif kind == "I":
            cycles.setdefault(t, {})["I"] = dict(cycle=t, count=int(f[2], 16), llr=int(f[3], 16),
                                                 order=int(f[4]), lock=int(f[5]), tag=int(f[6]))
        elif kind == "O":
            cycles.setdefault(t, {})["O"] = dict(tdata=int(f[2], 16), tuser=int(f[3], 16))
    return depth, begin, end, cycles, overflow, tag, levels, idle


def check(path, scenario):
    depth, begin, end, cycles, overflow, tag, levels, idle = parse(path)
    assert depth and begin is not None and end is not None, "dump incomplete"
    model = Model(depth)
    model.begin = begin
    for t in sorted(c for c in cycles if c >= begin):
        model.cycle(t, cycles[t])
    dut_levels = [(t, v) for t, v in levels if t > begin]
    st = model.stats
    print(f"[check] {scenario} depth {depth}: {st['inputs']} in, {st['outputs']} out, "
          f"{st['drops']} dropped, {st['gaps']} gap beats, {st['srst']} srst cycles, "
          f"{st['hard']} hard reset cycles, {st['kept']} beats kept through srst, "
          f"{st['resumed']} symbols right after srst, longest beat run {model.max_run}", flush=True)
    assert not model.errors, "\n".join(model.errors)
    assert model.expect_overflow == {t for t in overflow if t > begin}, "overflow pulses differ"
    assert model.expect_tag == {t for t in tag if t > begin}, "tag_done pulses differ"
    if dut_levels != model.levels:
        diff = next(i for i, (a, b) in enumerate(zip(dut_levels + [None] * len(model.levels),
                                                      model.levels + [None] * len(dut_levels)))
                    if a != b)
        raise AssertionError(f"o_level differs at change {diff}: dut {dut_levels[diff:diff + 3]}, "
                             f"model {model.levels[diff:diff + 3]}")
    assert not model.queue, f"{len(model.queue)} symbols never left"
    assert st["outputs"] > 0
    if model.latency:
        print(f"[check] latency through an empty buffer {min(model.latency)}..{max(model.latency)} "
              f"cycles", flush=True)
    # Check that idle windows with TREADY high drain the buffer
    drained = 0
    for (t0, on, mode), nxt in zip(idle, idle[1:] + [(end, 0, 0)]):
        if on and mode == SINK_ON:
            last = [v for t, v in model.levels if t <= nxt[0]]
            assert not last or last[-1] == 0, f"idle window at {t0} did not drain"
            drained += 1
    model.stats["idle_drained"] = drained
    return model


def run_case(depth, scenario, seed, count_base=0):
    binary = build(depth)
    dump = binary.parent.parent / f"dump_{scenario}_{depth}_{seed}.txt"
    print(f"[run] {scenario} depth {depth} seed {seed}", flush=True)
    plusargs = [f"+scenario={scenario}", f"+dump={dump}", f"+seed={seed}",
                f"+count_base={count_base:08x}"]
    out = simrun.run(binary, plusargs=plusargs, seed=seed, timeout=300)
    assert "[tb] DONE" in out, out[-2000:]
    return check(dump, scenario)


def test_random():
    model = run_case(2048, "random", 11, count_base=0xFFFFE000)
    assert model.stats["inputs"] > 5000
    assert model.max_count >= 0xFFFFE000 and model.min_count < 0x2000, "count did not wrap"


def test_overflow_bursty():
    model = run_case(2048, "overflow", 12)
    st = model.stats
    assert st["drops"] > 0 and st["gaps"] > 0
    assert model.max_run >= 4, "no beat-per-cycle burst seen"


def test_rate_and_full_boundary():
    model = run_case(2048, "rate", 13)
    assert model.stats["drops"] > 0
    assert model.latency and min(model.latency) == EMPTY_LATENCY
    assert model.first_drop > model.begin + 20000, "drop while the sink kept up"


def test_soft_reset():
    model = run_case(2048, "srst", 14)
    st = model.stats
    assert st["srst"] > 0 and st["drops"] > 0 and st["kept"] > 0 and st["resumed"] > 0


def test_hard_reset():
    model = run_case(2048, "hard", 15)
    assert model.stats["hard"] > 0


def test_idle():
    model = run_case(2048, "idle", 16)
    assert model.stats["drops"] > 0 and model.stats["idle_drained"] > 0


@pytest.mark.parametrize("seed", [21, 22, 23, 24])
def test_mixed_small_depth(seed):
    model = run_case(16, "mixed", seed)
    assert model.stats["drops"] > 0
