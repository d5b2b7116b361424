"""Host windows during a software reset"""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import simrun  # noqa: E402
from hd_model import mon, registers  # noqa: E402
from hd_model.registers import (CAP_ADDR, CAP_DATA_HI, CAP_DATA_LO, CTRL, CTRL_SRST, DFE_TAPS,  # noqa: E402
                                SRST_CYCLES, STATUS, TAP_ADDR, TAP_DATA_I, TAP_DATA_Q, HostWindows)
from test_top import Build, TopRun, centre_taps, run_cfg  # noqa: E402

BAUD = 110e6
CAP_STATUS = 0x2AC
CTRL_SNAPSHOT = 1 << 5
AUTO_INC = 1 << 16

# Setup phases placed in each reset cycle and in the first cycle after the reset
OFFSETS = range(1, SRST_CYCLES + 2)

# Cycles from the last transfer of a case to its checks, enough to outlast the reset
SETTLE = SRST_CYCLES + 4

# Tap write pairs, as (path, index)
WRITE_TAPS = [(0, 5), (4, 2)]


def report(text):
    print(f"[srst] {text}", flush=True)


def tap_addr(path, index, auto=False):
    return (AUTO_INC if auto else 0) | path << 8 | index


def feedback_taps(build):
    """Feedback taps whose real parts reach every value of capture word bits 35:32."""
    taps = np.zeros((build.npol, DFE_TAPS, 2), np.int64)
    for pol in range(build.npol):
        for index in range(DFE_TAPS):
            nibble = (5 * index + 3 * pol) % 16
            taps[pol, index, 0] = nibble << 14 | (0x1357 * (index + 1) + 0x0A5 * pol) & 0x3FFF
            taps[pol, index, 1] = (0x2F1B * (index + 3) + 0x1111 * pol) & 0x3FFFF
    return taps


class WindowRun(TopRun):
    """A run whose cases each start with a software reset, the transfers under test placed after it."""

    folder = "tb_srst"
    tag = "srst"

    def __init__(self, name, build):
        super().__init__(name, build, BAUD, order=0, esn0=30.0)
        self.flags += ["apb_trace", "check_dp_rebuild"]
        self.max_cycles = 400_000
        self.cases = []
        self.count = 0

    def transfer(self, *words):
        self.add(*words)
        self.count += 1

    def dw(self, addr, data, strb=0xF):
        self.transfer("DW", f"{addr:03x}", f"{data & 0xFFFFFFFF:08x}", f"{strb:x}")

    def read(self, addr):
        self.transfer("DR", f"{addr:03x}")

    def write(self, addr, data):
        self.transfer("W", f"{addr:03x}", f"{data & 0xFFFFFFFF:08x}", "f", 0)

    def start_case(self, label):
        self.mark(label)
        self.case = {"label": label, "first": self.count, "placed": []}

    def srst(self):
        self.case["srst"] = self.count
        self.transfer("SRST")

    def wait(self, cycles):
        if cycles > 0:
            self.add("WAIT", cycles)

    def place(self, offset):
        """Place the next transfer's setup phase in cycle t + offset, straight after the reset write."""
        self.wait(offset - 1)
        self.case["placed"].append((self.count, offset))

    def read_back_tap(self, path, index):
        """Read the address and the tap once the reset is over."""
        self.wait(SETTLE)
        self.read(TAP_ADDR)
        self.write(TAP_ADDR, tap_addr(path, index))
        self.read(TAP_DATA_I)
        self.read(TAP_DATA_Q)

    def end_case(self):
        self.case["last"] = self.count
        self.cases.append(self.case)

    def run(self):
        """Run, and keep the trace and the log of a run that an assertion stopped mid-record."""
        run_dir = simrun.BUILD / f"{self.folder}_{self.build.name}" / self.name
        try:
            records = super().run()
            return Outcome(run_dir, records.passed, records.stdout)
        except (ValueError, IndexError, OSError) as error:
            report(f"records of {self.name} are incomplete ({error})")
            log = run_dir / "sim.log"
            return Outcome(run_dir, False, log.read_text() if log.exists() else "")


class Outcome:
    def __init__(self, run_dir, passed, stdout):
        self.dir = run_dir
        self.passed = passed
        self.stdout = stdout


def start_run(name, build_name):
    """Configure, load the feedback taps, then fill the capture RAM with a snapshot."""
    build = Build(build_name)
    sim = WindowRun(name, build)
    cfg = run_cfg(build, BAUD, order=0)
    sim.preamble(cfg, centre_taps(build))

    # Load every feedback tap
    sim.mark("feedback taps")
    sim.w(TAP_ADDR, tap_addr(4, 0, auto=True))
    for pol_taps in feedback_taps(build):
        for re, im in pol_taps:
            sim.w(TAP_DATA_I, int(re))
            sim.w(TAP_DATA_Q, int(im))

    # Take a snapshot and wait for it
    sim.mark("snapshot")
    sim.w(CTRL, CTRL_SNAPSHOT)
    sim.wait_symbols(2)
    sim.add("POLL", f"{CAP_STATUS:03x}", "00000001", "00000000")
    return sim


def status_cases(sim):
    # Read STATUS in every other cycle from t + 1 and from t + 2
    for first in (1, 2):
        sim.start_case(f"STATUS from t+{first}")
        sim.srst()
        sim.place(first)
        for _ in range(5):
            sim.read(STATUS)
        sim.end_case()


def snapshot_base(build):
    return build.npath * build.ntaps


# Trace replay

def parse_trace(path):
    rows = []
    for line in path.read_text().splitlines():
        setup, done, write, addr, wdata, strb, rdata, err, busy, complete = line.split()
        rows.append({"setup": int(setup), "done": int(done), "write": int(write), "addr": int(addr, 16),
                     "wdata": int(wdata, 16), "strb": int(strb, 16), "rdata": int(rdata, 16), "err": int(err),
                     "busy": int(busy), "complete": int(complete)})
    return rows


def is_srst(row):
    return row["write"] and row["addr"] & 0xFFC == CTRL and row["strb"] & 1 and row["wdata"] & CTRL_SRST


def snapshot_words(model, build):
    """Capture RAM after a snapshot of the taps that the model holds."""
    taps = np.array([[model.taps[(path, k)] for k in range(build.ntaps)] for path in range(build.npath)], np.int64)
    dfe = np.array([[model.taps[(4 + pol, k)] for k in range(DFE_TAPS)] for pol in range(build.npol)], np.int64)
    return {address: int(word) for address, word in enumerate(mon.snapshot_words(taps, dfe))}


def describe(row):
    kind = f"W {row['wdata']:08x} strb {row['strb']:x}" if row["write"] else "R"
    return f"{kind} 0x{row['addr']:03x} setup {row['setup']} done {row['done']}"


def check_run(sim, records):
    """Replay the trace through the model and check every transfer of every case."""
    build = sim.build
    rows = parse_trace(records.dir / "apb_trace.txt")
    srsts = [index for index, row in enumerate(rows) if is_srst(row)]
    report(f"{len(rows)} transfers traced, {len(srsts)} software resets")

    # Locate each case by its reset write; the first reset starts the stream
    failures = []
    if len(srsts) < len(sim.cases) + 1:
        failures.append(f"only {max(len(srsts) - 1, 0)} of {len(sim.cases)} cases started, the last transfer "
                        f"{describe(rows[-1]) if rows else 'none'}")
    case_rows = {}
    for case, srst in zip(sim.cases, srsts[1:]):
        first = srst - (case["srst"] - case["first"])
        case_rows[case["label"]] = (case, first, first + case["last"] - case["first"])

    # Replay every transfer, the snapshot filling the capture RAM from the taps
    model = HostWindows(build.name)
    owner = {}
    for label, (case, first, last) in case_rows.items():
        for index in range(first, last):
            owner[index] = label
    counts = {"refused": 0, "okay": 0}
    for index, row in enumerate(rows):
        if row["write"] and row["addr"] == CTRL and row["wdata"] & CTRL_SNAPSHOT:
            model.capture = snapshot_words(model, build)
        want = model.access(row["setup"], row["write"], row["addr"], row["wdata"], row["strb"])
        waits = row["done"] - row["setup"] - 1
        busy = model.srst_busy(row["setup"])
        if busy != bool(row["busy"]):
            failures.append(f"{describe(row)}: model reset state {busy}, bus rebuild {row['busy']}")
        label = owner.get(index)
        if not row["complete"]:
            failures.append(f"{label or 'set-up'}: {describe(row)}: no PREADY after {waits} wait states, "
                            f"the master gave up, model {want}")
            continue
        if label is None:
            if row["err"] != want.err:
                failures.append(f"{describe(row)}: PSLVERR {row['err']}, model {want.err}")
            continue
        if not want.matches(row["err"], row["rdata"], waits):
            failures.append(f"{label}: {describe(row)}: PSLVERR {row['err']} data {row['rdata']:08x} "
                            f"waits {waits}, model {want}")
        if (row["write"], row["addr"]) in registers.SRST_REFUSED:
            counts["refused" if want.err else "okay"] += 1

    # Every case completed every transfer, with its setup phases where they were placed
    for label, (case, first, last) in case_rows.items():
        if last > len(rows):
            failures.append(f"{label}: {len(rows) - first} of {last - first} transfers completed")
            continue
        srst = first + case["srst"] - case["first"]
        t = rows[srst]["done"]
        for position, offset in case["placed"]:
            row = rows[first + position - case["first"]]
            assert row["setup"] == t + offset, \
                f"{label}: setup phase in t+{row['setup'] - t}, placed in t+{offset}"

    # Collect the testbench errors and assertions, each message once
    messages = []
    for line in records.stdout.splitlines():
        if "ERROR" in line or "%Error" in line:
            text = line.split("] ", 1)[-1].strip()
            if text not in messages:
                messages.append(text)
    failures += [f"simulation: {text}" for text in messages]

    report(f"{counts['refused']} window transfers refused and {counts['okay']} answered in the reset cases")
    for text in failures[:16]:
        report(f"  {text}")
    assert not failures, f"{len(failures)} failures, the first: {failures[0]}"
    assert counts["refused"] and counts["okay"], "the cases reached only one kind of answer"
    assert records.passed, f"testbench reported a failure, see {records.dir / 'sim.log'}"
    return model


# Capture data reads

@pytest.mark.parametrize("build_name", ["large", "small"])
def test_srst_capture_read(build_name):
    sim = start_run(f"srst_capture_{build_name}", build_name)
    build = sim.build
    base = snapshot_base(build)
    status_cases(sim)

    for offset in OFFSETS:
        # Leave the high bits of another word stored, then point at the word under test
        target = base + offset
        other = base + (offset + 8) % DFE_TAPS
        sim.start_case(f"CAP_DATA_LO from t+{offset}")
        sim.write(CAP_ADDR, other)
        sim.read(CAP_DATA_LO)
        sim.read(CAP_DATA_HI)
        sim.write(CAP_ADDR, AUTO_INC | target)
        sim.srst()
        sim.place(offset)
        sim.read(CAP_DATA_LO)
        sim.read(CAP_DATA_HI)

        # Read the address and the word again once the reset is over
        sim.wait(SETTLE)
        sim.read(CAP_ADDR)
        sim.write(CAP_ADDR, AUTO_INC | target)
        sim.read(CAP_DATA_LO)
        sim.read(CAP_DATA_HI)
        sim.read(CAP_ADDR)
        sim.end_case()
    sim.finish()

    records = sim.run()
    model = check_run(sim, records)
    report(f"CAP_ADDR ends at 0x{model.cap_addr:05x}")


# Tap write pairs

@pytest.mark.parametrize("build_name", ["large", "small"])
def test_srst_tap_write(build_name):
    sim = start_run(f"srst_tap_write_{build_name}", build_name)
    status_cases(sim)

    # Place the TAP_DATA_Q write in t+1 to t+11, with the TAP_DATA_I write before the reset for the
    # first two and in t+1 to t+9 for the others
    serial = 0
    for path, index in WRITE_TAPS:
        for q_offset in range(1, SRST_CYCLES + 4):
            serial += 1
            re, im = 12345 + 16 * serial, -2345 - 16 * serial
            sim.start_case(f"path {path} index {index}, TAP_DATA_Q from t+{q_offset}")
            sim.write(TAP_ADDR, tap_addr(path, index, auto=True))
            if q_offset < 3:
                sim.dw(TAP_DATA_I, re)
                sim.srst()
                sim.place(q_offset)
            else:
                sim.srst()
                sim.place(q_offset - 2)
                sim.dw(TAP_DATA_I, re)
            sim.dw(TAP_DATA_Q, im)

            sim.read_back_tap(path, index)

            # Write byte 0 of the imaginary part alone, so the tap shows both staging registers
            sim.dw(TAP_DATA_Q, 0x5A + serial, strb=0x1)
            sim.read(TAP_DATA_I)
            sim.read(TAP_DATA_Q)
            sim.end_case()
    sim.finish()

    records = sim.run()
    model = check_run(sim, records)
    for path, index in WRITE_TAPS:
        re, im = model.taps[(path, index)]
        report(f"path {path} index {index} ends at {re:05x} {im:05x}")


# Tap read pairs

@pytest.mark.parametrize("build_name", ["large", "small"])
def test_srst_tap_read(build_name):
    sim = start_run(f"srst_tap_read_{build_name}", build_name)
    status_cases(sim)

    for offset in OFFSETS:
        # Leave the imaginary part of another tap held, then point at the tap under test
        sim.start_case(f"TAP_DATA_I read from t+{offset}")
        sim.write(TAP_ADDR, tap_addr(4, (offset + 8) % DFE_TAPS))
        sim.read(TAP_DATA_I)
        sim.read(TAP_DATA_Q)
        sim.write(TAP_ADDR, tap_addr(4, offset, auto=True))
        sim.srst()
        sim.place(offset)
        sim.read(TAP_DATA_I)
        sim.read(TAP_DATA_Q)

        sim.read_back_tap(4, offset)
        sim.end_case()
    sim.finish()

    records = sim.run()
    check_run(sim, records)


# The model's rule alone

def test_window_model_refusal():
    # Written from the register bus rules, apart from the model's own table
    refused = {(0, CAP_DATA_LO), (0, CAP_DATA_HI), (0, TAP_DATA_I), (1, TAP_DATA_Q)}
    kinds = sorted(refused | {(1, TAP_DATA_I), (0, TAP_DATA_Q), (0, CAP_ADDR), (0, TAP_ADDR), (1, CAP_ADDR)})
    taps = {(4, 3): (0x12345, 0x2ABCD), (4, 4): (0x00111, 0x00222)}
    for offset in range(0, SRST_CYCLES + 3):
        for write, register in kinds:
            model = HostWindows("small", taps=taps, capture={7: 0x9_1234_5678})
            model.access(0, 1, TAP_ADDR, tap_addr(4, 3, auto=True))
            model.access(2, 1, CAP_ADDR, AUTO_INC | 7)

            # Start the reset with its access phase in cycle 5
            model.access(4, 1, CTRL, CTRL_SRST)
            state = (dict(model.taps), model.tap_addr, model.cap_addr, model.staged_re, model.staged_im,
                     model.held_im, model.cap_high)
            setup = 5 + offset
            answer = model.access(setup, write, register, 0x3FFFF)
            expect = (write, register) in refused and 1 <= offset <= SRST_CYCLES
            assert answer.err == int(expect), f"{write} 0x{register:03x} from t+{offset}: {answer}"
            if expect:
                assert answer.waits == (0, 0) and (write or (answer.data, answer.mask) == (0, 0xFFFFFFFF))
                assert state == (model.taps, model.tap_addr, model.cap_addr, model.staged_re, model.staged_im,
                                 model.held_im, model.cap_high), "refused access changed the windows"
    report("the model refuses exactly the four window accesses in t+1 to t+8")
