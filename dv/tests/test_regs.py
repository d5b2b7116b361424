"""Register block tests against the host interface description"""

import fcntl
import subprocess
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
import simrun  # noqa: E402

TB_SOURCES = ["dv/tb/hd_apb_bfm.sv", "dv/tb/hd_regs_tb.sv"]

# Register map offsets
ID, BUILD, CTRL, STATUS = 0x000, 0x004, 0x008, 0x00C
COMMIT, COMMIT_COUNT, COMMIT_DONE, ACTION_COUNT = 0x010, 0x014, 0x018, 0x01C
SYMBOL_COUNT, IRQ_STATUS, IRQ_ENABLE, SAT_SUMMARY = 0x020, 0x024, 0x028, 0x02C
SAT_SUMMARY_HI = 0x030
FRONT_CTRL, AGC_TARGET, TIM_CTRL, TIM_INC = 0x040, 0x044, 0x080, 0x084
EQ_CTRL, EQ_FREEZE = 0x100, 0x104
TAP_ADDR, TAP_DATA_I, TAP_DATA_Q, BANK_ENERGY = 0x120, 0x124, 0x128, 0x12C
ACQ_STATUS, ACQ_MSE, ACQ_DISP = 0x240, 0x244, 0x24C
MER, MER_ERR, MER_SIG = 0x284, 0x28C, 0x294
CAP_ADDR, CAP_DATA_LO, CAP_DATA_HI, CAP_STATUS = 0x2A0, 0x2A4, 0x2A8, 0x2AC
TRIM_MASK = 0x2E0
CAR_CTRL, CAR_FREQ_INIT, ORDER, LLR_SCALE = 0x180, 0x18C, 0x1C0, 0x1C4
FRONT_TRACK, CAR_FE, CAR_FE_STAGES = 0x070, 0x1A8, 0x1AC
OUT_LEVEL, SAT_COUNT = 0x300, 0x400
DFE_CTRL, DFE_STEP_SOFT, DFE_STEP_HARD, DFE_STEP_TRACK = 0x340, 0x344, 0x348, 0x34C
DFE_GUARD, DFE_DWELL, DFE_STATUS = 0x350, 0x354, 0x358

CTRL_START, CTRL_STOP, CTRL_SRST, CTRL_IDLE, CTRL_RESTART = 1, 2, 4, 8, 64
CTRL_CAPTURE, CTRL_SNAPSHOT = 16, 32
STATUS_RESTART_PENDING, STATUS_CAPTURE_PENDING, STATUS_SNAPSHOT_PENDING = 8, 16, 32
COMMIT_GO, COMMIT_AT = 1, 2
PENDING, TAGGED, LATE = 1 << 8, 1 << 9, 1 << 10
IRQ_OVF_H, IRQ_OVF_V, IRQ_COMMIT_DONE, IRQ_COMMIT_LATE, IRQ_SAT = 1, 2, 4, 8, 1 << 9
IRQ_LOCK, IRQ_LOSS, IRQ_ACQ_FAIL, IRQ_CAPTURE_DONE, IRQ_SNAPSHOT_DONE = 16, 32, 64, 128, 256
IRQ_GUARD = 1 << 10
IRQ_ALL = 0x7FF
HW_ACQ_FAIL, HW_CAPTURE_DONE, HW_SNAPSHOT_DONE = 4, 2, 1
OVF_OUT_H = 30
SAT_ERR_H, SAT_DEC_ERR_H, SAT_UPD_ERR_H, SAT_CAR_FD_H = 18, 32, 34, 36
SAT_DFE_H, SAT_DFE_TAP_H, DFE_GUARD_H, SAT_CAR_FE_H = 38, 40, 42, 44
NSAT = 46
SRST_CYCLES = 8
V_EVENTS = {1, 3, 5, 7, 11, 13, 15, 16, 17, 19, 21, 23, 25, 27, 29, 31, 33, 35, 37, 39, 41, 43, 45}
DFE_TAPS = 16
CAP_DEPTH = 4096


def register_map(build):
    """Configuration and status registers as (offset, access, reset, field mask) from the register map."""
    small = build == "small"
    regs = [
        (ID, "RO", 0x48440001, 0xFFFFFFFF),
        (BUILD, "RO", 0x01410820 if small else 0x00541040, 0xFFFFFFFF),
        (STATUS, "RO", 0, 0x33F),
        (COMMIT_DONE, "RO", 0, 0xFFFFFFFF),
        (ACTION_COUNT, "RO", 0, 0xFFFFFFFF),
        (SAT_SUMMARY, "RO", 0, 0xFFFFFFFF),
        (SAT_SUMMARY_HI, "RO", 0, 0xFFFFFFFF),
        (BANK_ENERGY, "RO", 0, 0xFFFFFFFF),
        (ACQ_STATUS, "RO", 0, 0xFFFFFFFF),
        (CAP_ADDR, "RW", 0, 0x10FFF),
        (CAP_STATUS, "RO", 0, 0xFFFFFFFF),
        (COMMIT_COUNT, "RW", 0, 0xFFFFFFFF),
        (IRQ_ENABLE, "RW", 0, IRQ_ALL),
        (FRONT_CTRL, "RW", 0x0A61A1C1, 0x0FF3F3F1),
        (AGC_TARGET, "RW", 0x00400000, 0x03FFFFFF),
        (0x048, "RW", 0, 0xFFFF),
        (0x04C, "RW", 0, 0xFFFF),
        (TIM_CTRL, "RW", 0x0A102101, 0x1FF1FF03),
        (TIM_INC, "RW", 0x75555555, 0xFFFFFFFF),
        (FRONT_TRACK, "RW", 0xFEAC, 0xFFFF),
        (0x08C, "RW", 0x3, 0xF),
        (0x090, "RW", 3000, 0xFFFF),
        (EQ_CTRL, "RW", 0x1000 if small else 0x2000, 0x1F3F1F37 if small else 0x1F3F3F37),
        (EQ_FREEZE, "RW", 0, 0x1 if small else 0xF),
        (0x108, "RW", 0xC1, 0x1FF),
        (0x10C, "RW", 0xE1, 0x1FF),
        (0x110, "RW", 0xE1, 0x1FF),
        (0x114, "RW", 0x101, 0x1FF),
        (0x118, "RW", 0x121, 0x1FF),
        (TAP_ADDR, "TAP", 0, 0x1041F if small else 0x1073F),
        (CAR_CTRL, "RW", 0x1, 0xF),
        (0x184, "RW", 0x00710001, 0x01FF01FF),
        (0x188, "RW", 0x00A10840, 0x01FFFFFF),
        (CAR_FREQ_INIT, "RW", 0, 0xFFFFFF),
        (ORDER, "RW", 0, 0x7),
    ]
    for k, value in enumerate((0x1000,) * 6):
        regs.append((LLR_SCALE + 4 * k, "RW", value, 0xFFFF))
    regs.append((0x200, "RW", 0x00033A82, 0xFFFF3))
    acq_24 = (0x1000, 0x4000, 0x10000, 0x10000, 0x8000, 0x400, 0xA3D7, 0xF5C3, 0x100000)
    for k, value in enumerate(acq_24):
        regs.append((0x204 + 4 * k, "RW", value, 0xFFFFFF))
    for k, value in enumerate((0x4000, 0x2000, 0x8000)):
        regs.append((0x228 + 4 * k, "RW", value, 0xFFFF))
    if small:
        regs += [(0x234, "RW", 0x0C120E10, 0x1F1F1F1F), (0x238, "RW", 0x08160A14, 0x1F1F1F1F)]
    else:
        regs += [(0x234, "RW", 0x18241C20, 0x3F3F3F3F), (0x238, "RW", 0x102C1428, 0x3F3F3F3F)]
    regs += [
        (0x1A0, "RW", 0x00BD0024, 0x01FF01FF),
        (0x1A4, "RW", 0x81, 0x1FF),
        (CAR_FE, "RW", 0x0400000C, 0xFFFF000D),
        (CAR_FE_STAGES, "RW", 0x39476573, 0x7F7F7F7F),
        (0x258, "RW", 0x147AE, 0xFFFFFF),
        (0x25C, "RW", 0, 0x3),
        (0x260, "RW", 0x00F100E1, 0x01FF01FF),
        (0x264, "RW", 0x01110101, 0x01FF01FF),
        (0x268, "RW", 0x40000, 0xFFFFFF),
        (0x26C, "RW", 0x20000, 0xFFFFFF),
        (0x270, "RW", 0x10000, 0xFFFFFF),
        (0x280, "RW", 0xA, 0x30F if small else 0x31F),
        (0x2C0, "RW", 0x400, 0xF03),
        (0x2C4, "RW", 0x20, 0xFFFFFF),
        (0x2C8, "RW", 0x8000, 0xFFFFFF),
        (0x2CC, "RW", 0x10000, 0xFFFFFF),
        (0x2D0, "RW", 0x100, 0xFFFFFF),
        (0x2D4, "RW", 0x2, 0x70F0F),
        (DFE_CTRL, "RW", 0, 0x1FFF if small else 0x3FFF),
        (DFE_STEP_SOFT, "RW", 0xE1, 0x1FF),
        (DFE_STEP_HARD, "RW", 0x101, 0x1FF),
        (DFE_STEP_TRACK, "RW", 0x121, 0x1FF),
        (DFE_GUARD, "RW", 0x00100080, 0xFFFF0FF1),
        (DFE_DWELL, "RW", 0x1000, 0xFFFFFF),
        (DFE_STATUS, "RO", 0, 0xFFFFFFFF),
    ]
    for p in range(2):
        mask_v = 0 if (small and p == 1) else 1
        access = "ROV" if (small and p == 1) else "RO"
        regs += [
            (0x050 + 4 * p, access, 0, 0xFFFF * mask_v),
            (0x058 + 4 * p, access, 0, 0xFFFF * mask_v),
            (0x060 + 4 * p, access, 0, 0xFFFF * mask_v),
            (0x068 + 4 * p, access, 0, 0x3FFFFFF * mask_v),
            (0x190 + 4 * p, access, 0, 0xFFFFFF * mask_v),
            (0x198 + 4 * p, access, 0, 0xFFFF * mask_v),
            (OUT_LEVEL + 4 * p, access, 0, 0xFFF * mask_v),
            (ACQ_MSE + 4 * p, access, 0, 0xFFFFFFFF),
            (ACQ_DISP + 4 * p, access, 0, 0xFFFFFFFF),
            (MER + 4 * p, access, 0, 0xFFFFFFFF),
            (MER_ERR + 4 * p, access, 0, 0xFFFFFFFF),
            (MER_SIG + 4 * p, access, 0, 0xFFFFFFFF),
        ]
    for q in range(4):
        regs.append((TRIM_MASK + 4 * q, "ROV" if (small and q > 0) else "RO", 0, 0xFFFFFFFF))
    regs.append((0x088, "RO", 0, 0xFFFFFFFF))
    return regs


UNMAPPED = [0x034, 0x03C, 0x074, 0x07C, 0x094, 0x0FC, 0x11C, 0x130, 0x17C, 0x1B0, 0x1BC, 0x1DC,
            0x1FC, 0x23C, 0x254, 0x27C, 0x29C, 0x2B0, 0x2D8, 0x2DC, 0x2F0, 0x308, 0x33C, 0x35C,
            0x3FC, 0x4B8, 0x4BC, 0x800, 0xFFC]


def tap_addr_kept(word, small):
    """TAP_ADDR as stored: paths that do not exist fold onto one that does, and the feedback
    paths keep four index bits."""
    index, path, auto = word & 0x3F, (word >> 8) & 0x7, (word >> 16) & 1
    if small:
        index &= 0x1F
    if path & 4:
        path = 4 if small else 4 | (path & 1)
        index &= DFE_TAPS - 1
    elif small:
        path = 0
    return index | path << 8 | auto << 16


class Script:
    """Register test steps with the values the interface description predicts."""

    def __init__(self, build):
        self.build = build
        self.small = build == "small"
        self.ntaps = 32 if self.small else 64
        self.npath = 1 if self.small else 4
        self.nbank = self.ntaps // 4
        self.lines = []
        self.srst_pulses = []
        self.wait_lines = {}
        self.restarts = []
        self.captures = []
        self.snapshots = []
        self.cap_reads = []

    def mark(self, text):
        self.lines.append(f"MARK {text}")

    def w(self, addr, data, strb=0xF, err=0):
        self.lines.append(f"W {addr:03x} {data & 0xFFFFFFFF:08x} {strb:x} {err:x}")

    def r(self, addr, expect=0, mask=0xFFFFFFFF, err=0):
        self.lines.append(f"R {addr:03x} {expect & 0xFFFFFFFF:08x} {mask & 0xFFFFFFFF:08x} {err:x}")

        # A tap read waits one cycle for the registered address to reach the tap store
        if addr == TAP_DATA_I and not err:
            self.wait_lines[len(self.lines)] = 1

    def at(self, offset, op, a=0, b=0):
        self.lines.append(f"AT {offset} {op} {a:x} {b:x}")

    def step(self, op, a=0, b=0):
        self.lines.append(f"{op} {a:x} {b:x}")

    def expect(self, pin, value):
        self.lines.append(f"EXPECT {pin} {value:x}")

    def status(self, field, index, value):
        self.lines.append(f"STATUS {field} {index} {value:x}")

    def text(self):
        return "\n".join(self.lines) + "\n"


def sext18(value):
    value &= 0x3FFFF
    return value | 0xFFFC0000 if value & 0x20000 else value


def case_reset_and_access(s):
    regs = register_map(s.build)

    # Read every reset value and unmapped offset
    s.mark("reset values")
    for offset, _, reset, mask in regs:
        s.r(offset, reset & mask)
    for offset in UNMAPPED:
        s.r(offset, 0, err=1)
    for offset in UNMAPPED:
        s.w(offset, 0xFFFFFFFF, err=1)
    s.r(SYMBOL_COUNT, 0)
    s.r(0x001, 0x48440001)
    s.r(0x003, 0x48440001)

    # Write ones, zeros and a pattern into every RW register and back to the reset value
    s.mark("access types")
    for offset, access, reset, mask in regs:
        if access == "TAP":
            for pattern in (0xFFFFFFFF, 0x00000000, 0xA5A5A5A5, 0x5A5A5A5A, 0x0000033F, 0x0001062A):
                s.w(offset, pattern)
                s.r(offset, tap_addr_kept(pattern, s.small))
            s.w(offset, reset)
            s.r(offset, reset & mask)
        elif access == "RW":
            for pattern in (0xFFFFFFFF, 0x00000000, 0xA5A5A5A5, 0x5A5A5A5A):
                s.w(offset, pattern)
                s.r(offset, pattern & mask)
            s.w(offset, reset)
            s.r(offset, reset & mask)
        else:
            s.w(offset, 0xFFFFFFFF, err=1)
            s.r(offset, reset & mask)

    # Byte strobes
    s.mark("byte strobes")
    for offset in (COMMIT_COUNT, TIM_INC):
        s.w(offset, 0)
        s.w(offset, 0x11223344, strb=0x1)
        s.r(offset, 0x00000044)
        s.w(offset, 0x55667788, strb=0x6)
        s.r(offset, 0x00667744)
        s.w(offset, 0x99AABBCC, strb=0x8)
        s.r(offset, 0x99667744)
        s.w(offset, 0xFFFFFFFF, strb=0x0)
        s.r(offset, 0x99667744)
    s.w(TIM_INC, 0x75555555)
    s.w(COMMIT_COUNT, 0)
    s.w(FRONT_CTRL, 0xFFFFFFFF, strb=0x4)
    s.r(FRONT_CTRL, (0x0A61A1C1 & ~0x00FF0000) | (0x00FF0000 & 0x0FF3F3F1))
    s.w(FRONT_CTRL, 0x0A61A1C1)

    # Action bits need their byte strobe
    s.w(CTRL, CTRL_SRST, strb=0xE)
    s.r(STATUS, 0, mask=0x4)
    s.expect("dp_rst_n", 1)
    s.w(CTRL, CTRL_START, strb=0x0)
    s.r(STATUS, 0, mask=0x1)

    # Status inputs reach their registers
    s.mark("status registers")
    values = {"agc_gain": (0x050, 0x1234, 0xFFFF), "iq_gain": (0x058, 0x8765, 0xFFFF),
              "iq_phase": (0x060, 0x0F0F, 0xFFFF), "agc_power": (0x068, 0x2ABCDEF, 0x3FFFFFF),
              "car_freq": (0x190, 0x876543, 0xFFFFFF), "car_phase": (0x198, 0xFEDC, 0xFFFF),
              "out_level": (OUT_LEVEL, 0x800, 0xFFF)}
    for field, (base, value, mask) in values.items():
        for p in range(2):
            data = (value + p) & mask
            s.status(field, p, data)
            s.r(base + 4 * p, 0 if (s.small and p == 1) else data)
            s.status(field, p, 0)
    s.status("tim_integ", 0, 0x89ABCDEF)
    s.r(0x088, 0x89ABCDEF)
    s.status("tim_integ", 0, 0)
    s.status("lock", 0, 3)
    s.step("WAIT", 4)
    s.r(STATUS, 0x100 if s.small else 0x300, mask=0x300)
    s.status("lock", 0, 0)
    s.step("WAIT", 4)
    s.r(IRQ_STATUS, 0x30, mask=IRQ_ALL)
    s.w(IRQ_STATUS, IRQ_ALL)
    s.step("COUNT", 0x12345678)
    s.r(SYMBOL_COUNT, 0x12345678)
    s.step("COUNT", 0)


def case_irq_and_counters(s):
    s.mark("counters and interrupts")

    # Every counter counts its own event and the summary follows
    for index in range(NSAT):
        s.step("SAT", index, index + 1)
    summary = 0
    for index in range(NSAT):
        expected = 0 if (s.small and index in V_EVENTS) else index + 1
        s.r(SAT_COUNT + 4 * index, expected)
        if expected:
            summary |= 1 << index
    s.r(SAT_SUMMARY, summary & 0xFFFFFFFF)
    s.r(SAT_SUMMARY_HI, summary >> 32)
    s.r(IRQ_STATUS, IRQ_SAT | IRQ_GUARD | IRQ_OVF_H | (0 if s.small else IRQ_OVF_V), mask=IRQ_ALL)

    # Clear needs a strobe, and a clear meeting an event reads 1
    s.w(SAT_COUNT + 4 * 8, 0, strb=0)
    s.r(SAT_COUNT + 4 * 8, 9)
    s.w(SAT_COUNT + 4 * 8, 0, strb=0x2)
    s.r(SAT_COUNT + 4 * 8, 0)
    s.at(1, "SAT", 8, 1)
    s.w(SAT_COUNT + 4 * 8, 0xFFFFFFFF)
    s.r(SAT_COUNT + 4 * 8, 1)
    s.at(0, "SAT", 8, 1)
    s.w(SAT_COUNT + 4 * 8, 0)
    s.r(SAT_COUNT + 4 * 8, 0)
    s.at(2, "SAT", 8, 1)
    s.w(SAT_COUNT + 4 * 8, 0)
    s.step("WAIT", 2)
    s.r(SAT_COUNT + 4 * 8, 1)

    # A clear meeting an event on a non-zero counter also reads 1
    s.step("SAT", 8, 4)
    s.r(SAT_COUNT + 4 * 8, 5)
    s.at(1, "SAT", 8, 1)
    s.w(SAT_COUNT + 4 * 8, 0)
    s.r(SAT_COUNT + 4 * 8, 1)

    # A long run of events counts exactly
    s.w(SAT_COUNT + 4 * 9, 0)
    s.step("SAT", 9, 100000)
    s.r(SAT_COUNT + 4 * 9, 100000)

    # Back-to-back counter reads during a run of events hold off the carry visits as much as the
    # bus can. The register block checks every value read against its reference count.
    s.w(SAT_COUNT + 4 * 9, 0)
    s.at(0, "SAT", 9, 3000)
    for index in range(500):
        s.r(SAT_COUNT + 4 * ((9, 37, 0)[index % 3]), 0, mask=0)
    s.step("WAIT", 2500)
    s.r(SAT_COUNT + 4 * 9, 3000)
    for index in range(NSAT):
        s.w(SAT_COUNT + 4 * index, 0)
    s.r(SAT_SUMMARY, 0)
    s.r(SAT_SUMMARY_HI, 0)

    # The carrier and slicer decision errors count apart, and a new counter sets the SAT interrupt
    s.w(IRQ_STATUS, IRQ_ALL)
    s.step("SAT", SAT_DEC_ERR_H, 3)
    s.r(SAT_COUNT + 4 * SAT_DEC_ERR_H, 3)
    s.r(SAT_COUNT + 4 * SAT_ERR_H, 0)
    s.r(SAT_SUMMARY, 0)
    s.r(SAT_SUMMARY_HI, 1 << (SAT_DEC_ERR_H - 32))
    s.r(IRQ_STATUS, IRQ_SAT)
    s.step("SAT", SAT_CAR_FD_H, 2)
    s.r(SAT_SUMMARY_HI, (1 << (SAT_DEC_ERR_H - 32)) | (1 << (SAT_CAR_FD_H - 32)))
    for index in (SAT_DEC_ERR_H, SAT_CAR_FD_H):
        s.w(SAT_COUNT + 4 * index, 0)
    s.r(SAT_SUMMARY_HI, 0)

    # The frequency estimator counters sit at the top of SAT_SUMMARY_HI and set SAT
    s.w(IRQ_STATUS, IRQ_ALL)
    for index in (SAT_CAR_FE_H, SAT_CAR_FE_H + 1):
        present = not (s.small and index in V_EVENTS)
        s.step("SAT", index, 5)
        s.r(SAT_COUNT + 4 * index, 5 if present else 0)
        s.r(SAT_SUMMARY_HI, (1 << (index - 32)) if present else 0)
        if present:
            s.r(IRQ_STATUS, IRQ_SAT)
        s.w(SAT_COUNT + 4 * index, 0)
        s.w(IRQ_STATUS, IRQ_ALL)
    s.r(SAT_SUMMARY_HI, 0)

    # W1C with and without a meeting event
    s.w(IRQ_STATUS, IRQ_ALL)
    s.r(IRQ_STATUS, 0)
    s.step("SAT", OVF_OUT_H, 1)
    s.r(IRQ_STATUS, IRQ_OVF_H | IRQ_SAT)
    s.w(IRQ_STATUS, IRQ_OVF_H, strb=0x2)
    s.r(IRQ_STATUS, IRQ_OVF_H | IRQ_SAT)
    s.at(1, "SAT", OVF_OUT_H, 1)
    s.w(IRQ_STATUS, IRQ_OVF_H)
    s.r(IRQ_STATUS, IRQ_OVF_H | IRQ_SAT)
    s.w(IRQ_STATUS, IRQ_OVF_H)
    s.r(IRQ_STATUS, IRQ_SAT)
    s.w(IRQ_STATUS, IRQ_SAT, strb=0x2)
    s.r(IRQ_STATUS, 0)
    s.w(SAT_COUNT + 4 * OVF_OUT_H, 0)

    # Interrupt output follows status and enable
    s.expect("irq", 0)
    s.w(IRQ_ENABLE, IRQ_OVF_H)
    s.expect("irq", 0)
    s.step("SAT", OVF_OUT_H, 1)
    s.step("WAIT", 2)
    s.expect("irq", 1)
    s.w(IRQ_ENABLE, 0)
    s.step("WAIT", 2)
    s.expect("irq", 0)
    s.w(IRQ_STATUS, IRQ_ALL)
    s.w(SAT_COUNT + 4 * OVF_OUT_H, 0)


def case_commit(s):
    s.mark("commit at the next symbol")
    s.w(IRQ_STATUS, IRQ_ALL)
    s.w(ORDER, 3)
    s.expect("order", 0)
    s.w(COMMIT, COMMIT_GO)
    s.r(COMMIT, PENDING)
    s.step("SLOT", 100)
    s.expect("order", 3)
    s.r(COMMIT, PENDING | TAGGED)
    s.r(COMMIT_DONE, 100)
    s.w(COMMIT, COMMIT_GO, err=1)
    s.w(COMMIT_COUNT, 7, err=1)
    s.r(COMMIT_COUNT, 0)
    s.step("SLOT", 101)
    s.r(COMMIT, PENDING | TAGGED)
    s.step("TAGDONE")
    s.r(COMMIT, 0)
    s.r(IRQ_STATUS, IRQ_COMMIT_DONE)
    s.w(IRQ_STATUS, IRQ_COMMIT_DONE)

    s.mark("commit write meeting a slot start")
    s.w(ORDER, 1)
    s.at(0, "SLOTSTART", 102)
    s.w(COMMIT, COMMIT_GO)
    s.expect("order", 3)
    s.step("WAIT", 3)
    s.step("SLOT", 103)
    s.expect("order", 1)
    s.r(COMMIT_DONE, 103)
    s.step("TAGDONE")
    s.r(COMMIT, 0)

    s.mark("commit at a count")
    s.w(ORDER, 5)
    s.w(COMMIT_COUNT, 200)
    s.w(COMMIT, COMMIT_GO | COMMIT_AT)
    for count in (197, 198, 199):
        s.step("SLOT", count)
        s.expect("order", 1)
    s.r(COMMIT, PENDING | COMMIT_AT)
    s.step("SLOT", 200)
    s.expect("order", 5)
    s.r(COMMIT, PENDING | TAGGED | COMMIT_AT)
    s.r(COMMIT_DONE, 200)
    s.step("TAGDONE")
    s.r(COMMIT, COMMIT_AT)
    s.r(IRQ_STATUS, IRQ_COMMIT_DONE)
    s.w(IRQ_STATUS, IRQ_ALL)

    s.mark("late commit")
    s.w(ORDER, 2)
    s.w(COMMIT_COUNT, 300)
    s.w(COMMIT, COMMIT_GO | COMMIT_AT)
    s.step("SLOT", 305)
    s.expect("order", 2)
    s.r(COMMIT, PENDING | TAGGED | LATE | COMMIT_AT)
    s.r(COMMIT_DONE, 305)
    s.r(IRQ_STATUS, IRQ_COMMIT_LATE)
    s.step("TAGDONE")
    s.r(COMMIT, LATE | COMMIT_AT)
    s.r(IRQ_STATUS, IRQ_COMMIT_LATE | IRQ_COMMIT_DONE)
    s.w(IRQ_STATUS, IRQ_ALL)

    s.mark("commit across the count wrap")
    s.w(ORDER, 4)
    s.w(COMMIT_COUNT, 0xFFFFFFFE)
    s.w(COMMIT, COMMIT_GO | COMMIT_AT)
    s.r(COMMIT, PENDING | COMMIT_AT)
    s.step("SLOT", 0x7FFFFFFE)
    s.expect("order", 2)
    s.step("SLOT", 0xFFFFFFFD)
    s.expect("order", 2)
    s.step("SLOT", 0x00000001)
    s.expect("order", 4)
    s.r(COMMIT, PENDING | TAGGED | LATE | COMMIT_AT)
    s.r(COMMIT_DONE, 1)
    s.step("TAGDONE")
    s.w(IRQ_STATUS, IRQ_ALL)

    s.mark("shadow writes around the commit slot")
    s.w(COMMIT_COUNT, 400)
    s.w(ORDER, 1)
    s.w(COMMIT, COMMIT_GO | COMMIT_AT)
    s.r(COMMIT, PENDING | COMMIT_AT)
    s.w(ORDER, 3)
    s.at(0, "SLOTSTART", 400)
    s.w(ORDER, 0)
    s.step("WAIT", 2)
    s.expect("order", 3)
    s.r(ORDER, 0)
    s.step("TAGDONE")
    s.w(COMMIT, COMMIT_GO)
    s.r(COMMIT, PENDING)
    s.step("SLOT", 401)
    s.expect("order", 0)
    s.r(COMMIT, PENDING | TAGGED)
    s.step("TAGDONE")
    s.r(COMMIT, 0)
    s.w(IRQ_STATUS, IRQ_ALL)

    s.mark("software reset ends a tagged commit, keeps an untagged one")
    s.w(ORDER, 2)
    s.w(COMMIT, COMMIT_GO)
    s.step("SLOT", 500)
    s.r(COMMIT, PENDING | TAGGED)
    s.w(CTRL, CTRL_SRST)
    s.srst_pulses.append(SRST_CYCLES)
    s.r(COMMIT, 0)
    s.r(IRQ_STATUS, IRQ_COMMIT_DONE)
    s.w(IRQ_STATUS, IRQ_ALL)
    s.step("WAIT", 10)
    s.w(ORDER, 1)
    s.w(COMMIT_COUNT, 600)
    s.w(COMMIT, COMMIT_GO | COMMIT_AT)
    s.w(CTRL, CTRL_SRST)
    s.srst_pulses.append(SRST_CYCLES)
    s.r(COMMIT, PENDING | COMMIT_AT)
    s.r(IRQ_STATUS, 0)
    s.step("WAIT", 10)
    s.step("SLOT", 600)
    s.expect("order", 1)
    s.r(COMMIT, PENDING | TAGGED | COMMIT_AT)
    s.step("TAGDONE")
    s.r(COMMIT, COMMIT_AT)
    s.w(IRQ_STATUS, IRQ_ALL)

    s.mark("software reset in the cycle of the commit slot")
    s.w(ORDER, 3)
    s.w(COMMIT, COMMIT_GO)
    s.at(0, "SLOTSTART", 700)
    s.w(CTRL, CTRL_SRST)
    s.srst_pulses.append(SRST_CYCLES)
    s.r(COMMIT, 0)
    s.expect("order", 3)
    s.r(IRQ_STATUS, IRQ_COMMIT_DONE)
    s.w(IRQ_STATUS, IRQ_ALL)
    s.step("WAIT", 10)

    # Start the slot one cycle after the read's access phase, which is the setup phase of the
    # reset write, so the reset meets the second cycle of the tag's flight
    s.mark("software reset in the cycle after the commit slot")
    s.w(ORDER, 2)
    s.w(COMMIT, COMMIT_GO)
    s.at(1, "SLOTSTART", 710)
    s.r(COMMIT, PENDING)
    s.w(CTRL, CTRL_SRST)
    s.srst_pulses.append(SRST_CYCLES)
    s.r(COMMIT, 0)
    s.r(COMMIT_DONE, 710)
    s.expect("order", 2)
    s.r(IRQ_STATUS, IRQ_COMMIT_DONE)
    s.w(IRQ_STATUS, 0x3FF)
    s.step("WAIT", 10)


def case_commit_timing(s):
    s.mark("commit write in the cycle before a slot start")
    s.w(IRQ_STATUS, IRQ_ALL)
    s.w(ORDER, 2)
    s.at(1, "SLOTSTART", 800)
    s.w(COMMIT, COMMIT_GO)
    s.step("WAIT", 2)
    s.expect("order", 2)
    s.r(COMMIT_DONE, 800)
    s.r(COMMIT, PENDING | TAGGED)
    s.step("TAGDONE")

    s.mark("commit target on the second of two slots back to back")
    s.w(ORDER, 3)
    s.w(COMMIT_COUNT, 811)
    s.w(COMMIT, COMMIT_GO | COMMIT_AT)
    s.step("SLOTS", 810, 2)
    s.expect("order", 3)
    s.r(COMMIT_DONE, 811)
    s.r(COMMIT, PENDING | TAGGED | COMMIT_AT)
    s.step("TAGDONE")

    # The next slot is half the count range away, so it is not due and the commit waits
    s.mark("commit requested in a slot, followed by one half the count range away")
    target = 0x900
    s.w(ORDER, 4)
    s.w(COMMIT_COUNT, target)
    s.at(0, "SLOTS", target + 0x7FFFFFFF, 2)
    s.w(COMMIT, COMMIT_GO | COMMIT_AT)
    s.step("WAIT", 10)
    s.expect("order", 3)
    s.r(COMMIT, PENDING | COMMIT_AT)
    s.step("SLOT", target)
    s.expect("order", 4)
    s.r(COMMIT_DONE, target)
    s.r(COMMIT, PENDING | TAGGED | COMMIT_AT)
    s.step("TAGDONE")
    s.r(IRQ_STATUS, IRQ_COMMIT_DONE)
    s.w(IRQ_STATUS, IRQ_ALL)

    s.mark("late commit on a slot that follows another")
    s.w(ORDER, 1)
    s.w(COMMIT_COUNT, 0x950)
    s.at(0, "SLOTS", 0x95F, 2)
    s.w(COMMIT, COMMIT_GO | COMMIT_AT)
    s.step("WAIT", 10)
    s.r(COMMIT_DONE, 0x960)
    s.r(COMMIT, PENDING | TAGGED | LATE | COMMIT_AT)
    s.step("TAGDONE")
    s.r(IRQ_STATUS, IRQ_COMMIT_DONE | IRQ_COMMIT_LATE)
    s.w(IRQ_STATUS, IRQ_ALL)


def case_actions(s):
    s.mark("capture and snapshot actions")
    s.w(CTRL, CTRL_CAPTURE)
    s.r(STATUS, STATUS_CAPTURE_PENDING, mask=0x3F)
    s.w(CTRL, CTRL_CAPTURE)
    s.step("SLOT", 3000)
    s.captures.append(3000)
    s.r(ACTION_COUNT, 3001)
    s.r(STATUS, 0, mask=0x3F)
    s.step("SLOT", 3001)
    s.w(CTRL, CTRL_SNAPSHOT)
    s.r(STATUS, STATUS_SNAPSHOT_PENDING, mask=0x3F)
    s.w(CTRL, CTRL_SNAPSHOT)
    s.step("SLOT", 3100)
    s.snapshots.append(3100)
    s.r(ACTION_COUNT, 3101)
    s.r(STATUS, 0, mask=0x3F)
    s.step("SLOT", 3101)

    s.mark("three actions issued at one slot")
    s.w(CTRL, CTRL_RESTART | CTRL_CAPTURE | CTRL_SNAPSHOT)
    s.r(STATUS, STATUS_RESTART_PENDING | STATUS_CAPTURE_PENDING | STATUS_SNAPSHOT_PENDING, mask=0x3F)
    s.step("SLOT", 3200)
    s.restarts.append(3200)
    s.captures.append(3200)
    s.snapshots.append(3200)
    s.r(ACTION_COUNT, 3201)
    s.r(STATUS, 0, mask=0x3F)

    s.mark("capture write meeting a slot start")
    s.at(0, "SLOTSTART", 3300)
    s.w(CTRL, CTRL_CAPTURE)
    s.r(STATUS, STATUS_CAPTURE_PENDING, mask=0x3F)
    s.r(ACTION_COUNT, 3201)
    s.step("WAIT", 3)
    s.step("SLOT", 3301)
    s.captures.append(3301)
    s.r(ACTION_COUNT, 3302)

    s.mark("snapshot pending across a software reset")
    s.w(CTRL, CTRL_SNAPSHOT)
    s.w(CTRL, CTRL_SRST)
    s.srst_pulses.append(SRST_CYCLES)
    s.step("SLOTSTART", 3400)
    s.r(STATUS, STATUS_SNAPSHOT_PENDING | 0x4, mask=0x3F)
    s.step("WAIT", 10)
    s.r(ACTION_COUNT, 3302)
    s.step("SLOT", 0)
    s.snapshots.append(0)
    s.r(ACTION_COUNT, 1)
    s.r(STATUS, 0, mask=0x3F)

    s.mark("hardware event interrupts")
    s.w(IRQ_STATUS, IRQ_ALL)
    for event, bit in ((HW_ACQ_FAIL, IRQ_ACQ_FAIL), (HW_CAPTURE_DONE, IRQ_CAPTURE_DONE),
                       (HW_SNAPSHOT_DONE, IRQ_SNAPSHOT_DONE)):
        s.step("HWEVENT", event)
        s.r(IRQ_STATUS, bit)
        s.expect("irq", 0)
        s.w(IRQ_ENABLE, bit)
        s.expect("irq", 1)
        s.w(IRQ_ENABLE, IRQ_ALL & ~bit)
        s.expect("irq", 0)
        s.at(1, "HWEVENT", event)
        s.w(IRQ_STATUS, bit)
        s.r(IRQ_STATUS, bit)
        s.w(IRQ_STATUS, bit)
        s.r(IRQ_STATUS, 0)
        s.w(IRQ_ENABLE, 0)
    s.step("HWEVENT", HW_ACQ_FAIL | HW_CAPTURE_DONE | HW_SNAPSHOT_DONE)
    s.r(IRQ_STATUS, IRQ_ACQ_FAIL | IRQ_CAPTURE_DONE | IRQ_SNAPSHOT_DONE)
    s.w(IRQ_STATUS, IRQ_ALL)


def case_status_new(s):
    s.mark("acquisition, monitor and trimming status")
    npol = 1 if s.small else 2
    s.status("acq_state", 0, 6)
    s.status("acq_restarts", 0, 0xA)
    s.r(ACQ_STATUS, 0x00000A06)
    s.status("lock", 0, 3)
    s.r(ACQ_STATUS, 0x00010A06 if s.small else 0x00030A06)
    s.r(STATUS, 0x100 if s.small else 0x300, mask=0x300)
    s.status("lock", 0, 2)
    s.r(ACQ_STATUS, 0x00000A06 if s.small else 0x00020A06)
    s.status("lock", 0, 0)
    s.status("acq_state", 0, 0)
    s.status("acq_restarts", 0, 0)
    s.r(ACQ_STATUS, 0)
    s.w(IRQ_STATUS, IRQ_ALL)
    values = {"acq_mse": (ACQ_MSE, 0xABCDEF, 0xFFFFFF), "acq_disp": (ACQ_DISP, 0x123456, 0xFFFFFF),
              "mer": (MER, 0x9876, 0xFFFF), "mer_err": (MER_ERR, 0xFEDCBA98, 0xFFFFFFFF),
              "mer_sig": (MER_SIG, 0x76543210, 0xFFFFFFFF)}
    for field, (base, value, mask) in values.items():
        for p in range(2):
            data = (value ^ (0x5A5A5A5A * p)) & mask
            s.status(field, p, data)
            s.r(base + 4 * p, data if p < npol else 0)
            s.status(field, p, 0)
            s.r(base + 4 * p, 0)
    for q in range(4):
        data = (0xC35A + 0x1111 * q) & 0xFFFF
        s.status("trim", q, data)
        s.r(TRIM_MASK + 4 * q, data & ((1 << s.nbank) - 1) if q < s.npath else 0)
        s.status("trim", q, 0)
    s.r(CAP_STATUS, 0)
    s.step("BUSY", 1)
    s.r(CAP_STATUS, 1)
    s.step("BUSY", 0)

    s.mark("bank energy of the addressed bank")
    energy = {}
    for path in range(4):
        for bank in range(16):
            energy[(path, bank)] = (0x10000 * path + 0x111 * bank + 0x800001) & 0xFFFFFF
            s.status("bank_energy", 16 * path + bank, energy[(path, bank)])
    index_mask = s.ntaps - 1
    for path, index in ((0, 0), (0, 3), (0, 4), (0, 31), (1, 17), (2, 40), (3, 63), (3, 37)):
        s.w(TAP_ADDR, (path << 8) | index)
        stored_path = path if not s.small else 0
        stored_index = index & index_mask
        s.r(BANK_ENERGY, energy[(stored_path, stored_index // 4)])
    s.w(TAP_ADDR, 0)
    for path in range(4):
        for bank in range(16):
            s.status("bank_energy", 16 * path + bank, 0)


def case_capture(s):
    s.mark("capture reads with every response delay")
    words = {0: (0x89ABCDEF, 0x5), 1: (0x01234567, 0xA), 2: (0x00000000, 0xF),
             0x7FF: (0xFFFFFFFF, 0x0), 0xFFF: (0xDEADBEEF, 0x9)}
    for addr, (low, high) in words.items():
        s.lines.append(f"CAPSET {addr:x} {low:x} {high:x}")
    for delay in (1, 2, 3, 4):
        s.step("CAPDELAY", delay)
        for addr in (0, 0x7FF):
            s.w(CAP_ADDR, addr)
            s.r(CAP_DATA_LO, words[addr][0])
            s.wait_lines[len(s.lines)] = delay + 1
            s.cap_reads.append(addr)
            s.r(CAP_DATA_HI, words[addr][1])
            s.r(CAP_ADDR, addr)
    s.step("CAPDELAY", 1)

    s.mark("capture address auto increment and wrap")
    s.w(CAP_ADDR, (1 << 16) | 0xFFF)
    s.r(CAP_DATA_LO, words[0xFFF][0])
    s.wait_lines[len(s.lines)] = 2
    s.cap_reads.append(0xFFF)
    s.r(CAP_ADDR, (1 << 16) | 0xFFF)
    s.r(CAP_DATA_HI, words[0xFFF][1])
    s.r(CAP_ADDR, 1 << 16)
    for addr in (0, 1, 2):
        s.r(CAP_DATA_LO, words[addr][0])
        s.wait_lines[len(s.lines)] = 2
        s.cap_reads.append(addr)
        s.r(CAP_DATA_HI, words[addr][1])
    s.r(CAP_ADDR, (1 << 16) | 3)
    s.w(CAP_ADDR, 0xFFFF0005, strb=0x1)
    s.r(CAP_ADDR, (1 << 16) | 5)
    s.w(CAP_ADDR, 1)

    s.mark("capture data while a capture runs")
    s.step("BUSY", 1)
    s.r(CAP_DATA_LO, 0, err=1)
    s.r(CAP_DATA_HI, 0, err=1)
    s.w(CAP_ADDR, (1 << 16) | 1)
    s.r(CAP_DATA_HI, 0, err=1)
    s.r(CAP_ADDR, (1 << 16) | 1)
    s.step("BUSY", 0)
    for offset in (CAP_DATA_LO, CAP_DATA_HI):
        s.w(offset, 0xFFFFFFFF, err=1)
    s.r(CAP_ADDR, (1 << 16) | 1)

    s.mark("capture starting while a capture read waits")
    s.step("CAPDELAY", 4)
    s.at(2, "BUSY", 1)
    s.r(CAP_DATA_LO, words[1][0])
    s.wait_lines[len(s.lines)] = 5
    s.cap_reads.append(1)
    s.r(CAP_DATA_HI, 0, err=1)
    s.step("BUSY", 0)
    s.r(CAP_DATA_HI, words[1][1])
    s.r(CAP_ADDR, (1 << 16) | 2)
    s.step("CAPDELAY", 1)
    s.w(CAP_ADDR, 0)


def case_restart(s):
    s.mark("restart action count")
    s.w(CTRL, CTRL_RESTART)
    s.r(STATUS, 0x8, mask=0xF)
    s.w(CTRL, CTRL_RESTART)
    s.step("SLOT", 1000)
    s.restarts.append(1000)
    s.r(ACTION_COUNT, 1001)
    s.r(STATUS, 0, mask=0xF)
    s.step("SLOT", 1001)
    s.r(ACTION_COUNT, 1001)
    s.at(0, "SLOTSTART", 1100)
    s.w(CTRL, CTRL_RESTART)
    s.r(STATUS, 0x8, mask=0xF)
    s.r(ACTION_COUNT, 1001)
    s.step("WAIT", 3)
    s.step("SLOT", 1101)
    s.restarts.append(1101)
    s.r(ACTION_COUNT, 1102)
    s.w(CTRL, CTRL_RESTART)
    s.w(CTRL, CTRL_SRST)
    s.srst_pulses.append(SRST_CYCLES)
    s.r(STATUS, 0xC, mask=0xF)
    s.step("WAIT", 10)
    s.step("SLOT", 0)
    s.restarts.append(0)
    s.r(ACTION_COUNT, 1)
    s.r(STATUS, 0, mask=0xF)


def case_software_reset(s):
    s.mark("software reset timing")
    s.w(CTRL, CTRL_START | CTRL_IDLE)
    s.r(STATUS, 0x3, mask=0xF)
    s.expect("run", 1)
    s.r(CTRL, CTRL_IDLE)
    s.expect("idle", 1)
    s.w(CTRL, CTRL_SRST | CTRL_IDLE)
    s.srst_pulses.append(SRST_CYCLES)
    for _ in range(SRST_CYCLES // 2):
        s.r(STATUS, 0x6, mask=0xF)
    s.expect("dp_rst_n", 1)
    s.r(STATUS, 0x2, mask=0xF)
    s.r(ID, 0x48440001)
    s.r(CTRL, CTRL_IDLE)
    s.w(CTRL, 0)
    s.expect("idle", 0)

    s.mark("software reset restarted by a second write")
    s.w(CTRL, CTRL_SRST)
    s.step("WAIT", 4)
    s.w(CTRL, CTRL_SRST)
    s.srst_pulses.append(14)
    s.step("WAIT", SRST_CYCLES - 2)
    s.expect("dp_rst_n", 0)
    s.step("WAIT", 2)
    s.expect("dp_rst_n", 1)

    s.mark("start and stop in one write")
    s.expect("run", 0)
    s.w(CTRL, CTRL_START)
    s.expect("run", 1)
    s.w(CTRL, CTRL_START | CTRL_STOP)
    s.r(STATUS, 0, mask=0x1)
    s.expect("run", 0)
    s.w(CTRL, CTRL_START | CTRL_SRST)
    s.srst_pulses.append(SRST_CYCLES)
    s.r(STATUS, 0, mask=0x1)
    s.step("WAIT", 10)


def case_taps(s):
    s.mark("tap window")
    ntaps, npath = s.ntaps, s.npath
    last_path = npath - 1

    # Write every tap of every path with auto increment
    s.w(TAP_ADDR, 1 << 16)
    expect = {}
    for q in range(npath):
        for k in range(ntaps):
            re_part = ((q * 977 + k * 131) * 37) & 0x3FFFF
            im_part = ((q * 613 + k * 71) * 53 + 0x20000) & 0x3FFFF
            expect[(q, k)] = (re_part, im_part)
            s.w(TAP_DATA_I, re_part | 0xFFF00000)
            s.w(TAP_DATA_Q, im_part)
    s.r(TAP_ADDR, 1 << 16)
    for q in range(npath):
        for k in range(ntaps):
            s.lines.append(f"TAPCHECK {q:x} {k:x} {expect[(q, k)][0]:x} {expect[(q, k)][1]:x}")

    # Read them back through the window
    for q in range(npath):
        for k in range(ntaps):
            s.r(TAP_DATA_I, sext18(expect[(q, k)][0]))
            s.r(TAP_DATA_Q, sext18(expect[(q, k)][1]))

    # The stored imaginary part belongs to the read real part
    s.w(TAP_ADDR, (last_path << 8) | 5)
    s.r(TAP_DATA_I, sext18(expect[(last_path, 5)][0]))
    s.lines.append(f"TAPSET {last_path:x} 5 1234 4321")
    s.r(TAP_DATA_Q, sext18(expect[(last_path, 5)][1]))
    s.r(TAP_DATA_I, 0x1234)
    s.r(TAP_DATA_Q, 0x4321)
    s.r(TAP_ADDR, (last_path << 8) | 5)

    # Wrap of the index moves to the next path
    s.w(TAP_ADDR, (1 << 16) | (last_path << 8) | (ntaps - 1))
    s.r(TAP_DATA_I, sext18(expect[(last_path, ntaps - 1)][0]))
    s.r(TAP_DATA_Q, sext18(expect[(last_path, ntaps - 1)][1]))
    s.r(TAP_ADDR, 1 << 16)

    # A write with no strobes does not advance the address
    s.w(TAP_ADDR, (1 << 16) | 3)
    s.w(TAP_DATA_Q, 0, strb=0)
    s.r(TAP_ADDR, (1 << 16) | 3)
    s.lines.append(f"TAPCHECK 0 3 {expect[(0, 3)][0]:x} {expect[(0, 3)][1]:x}")

    # A read right after a write returns the written tap, and with auto increment the next tap
    s.mark("tap read after write")
    s.w(TAP_ADDR, (last_path << 8) | 9)
    s.w(TAP_DATA_I, 0x3C3C3)
    s.w(TAP_DATA_Q, 0x0F0F0)
    s.r(TAP_DATA_I, sext18(0x3C3C3))
    s.r(TAP_DATA_Q, sext18(0x0F0F0))
    s.r(TAP_ADDR, (last_path << 8) | 9)
    s.w(TAP_ADDR, (1 << 16) | (last_path << 8) | 9)
    s.w(TAP_DATA_I, 0x2468A)
    s.w(TAP_DATA_Q, 0x13579)
    s.r(TAP_ADDR, (1 << 16) | (last_path << 8) | 10)
    s.r(TAP_DATA_I, sext18(expect[(last_path, 10)][0]))
    s.r(TAP_DATA_Q, sext18(expect[(last_path, 10)][1]))
    s.w(TAP_DATA_I, 0x00777)
    s.w(TAP_DATA_Q, 0x3FF00)
    s.w(TAP_ADDR, (1 << 16) | (last_path << 8) | 9)
    s.r(TAP_DATA_I, sext18(0x2468A))
    s.r(TAP_DATA_Q, sext18(0x13579))
    s.r(TAP_DATA_I, sext18(expect[(last_path, 10)][0]))
    s.r(TAP_DATA_Q, sext18(expect[(last_path, 10)][1]))
    s.r(TAP_DATA_I, sext18(0x00777))
    s.r(TAP_DATA_Q, sext18(0x3FF00))
    s.r(TAP_ADDR, (1 << 16) | (last_path << 8) | 12)
    s.lines.append(f"TAPCHECK {last_path:x} 9 2468a 13579")
    s.lines.append(f"TAPCHECK {last_path:x} b 777 3ff00")

    # Refused writes while running and not frozen
    s.mark("refused tap write")
    s.w(TAP_ADDR, 7)
    s.w(TAP_DATA_I, 0x11111)
    s.w(CTRL, CTRL_START)
    s.w(TAP_DATA_I, 0x22222)
    s.w(TAP_DATA_Q, 0x33333, err=1)
    s.lines.append(f"TAPCHECK 0 7 {expect[(0, 7)][0]:x} {expect[(0, 7)][1]:x}")
    s.r(TAP_ADDR, 7)
    s.w(EQ_FREEZE, 1)
    s.w(TAP_DATA_Q, 0x33333, err=1)
    s.w(COMMIT, COMMIT_GO)
    s.step("SLOT", 2000)
    s.step("TAGDONE")
    s.w(TAP_DATA_Q, 0x33333)
    s.lines.append("TAPCHECK 0 7 22222 33333")
    if not s.small:
        s.w(TAP_ADDR, (1 << 8) | 7)
        s.w(TAP_DATA_I, 0x01010)
        s.w(TAP_DATA_Q, 0x02020, err=1)
        s.lines.append(f"TAPCHECK 1 7 {expect[(1, 7)][0]:x} {expect[(1, 7)][1]:x}")
    s.w(CTRL, CTRL_STOP)
    s.w(TAP_DATA_Q, 0x02020)
    if not s.small:
        s.lines.append("TAPCHECK 1 7 1010 2020")
    s.w(EQ_FREEZE, 0)
    s.w(COMMIT, COMMIT_GO)
    s.step("SLOT", 2001)
    s.step("TAGDONE")
    s.w(IRQ_STATUS, IRQ_ALL)


def case_hard_reset(s):
    s.mark("hard reset with an access in the first cycle after")
    s.w(ORDER, 5)
    s.w(IRQ_ENABLE, IRQ_ALL)
    s.step("SAT", OVF_OUT_H, 3)
    s.step("HRST", 6)
    s.r(ORDER, 0)
    s.r(IRQ_ENABLE, 0)
    s.r(SAT_COUNT + 4 * OVF_OUT_H, 0)
    s.expect("irq", 0)
    s.expect("order", 0)

    s.mark("access phase in the first cycle after the reset")
    s.w(ORDER, 2)
    s.at(0, "HRST", 1)
    s.r(ORDER, 0)
    s.wait_lines[len(s.lines)] = 1
    s.r(ORDER, 0)


def case_dfe(s):
    s.mark("decision-feedback registers commit with the other shadows")
    s.w(IRQ_STATUS, IRQ_ALL)
    ctrl = 2 | 1 << 2 | 1 << 4 | 2 << 6 | 3 << 8 | 1 << 10 | 2 << 12
    ctrl_kept = ctrl & (0x1FFF if s.small else 0x3FFF)
    steps = (0x0C3, 0x0F2, 0x137)
    guard = 1 | 10 << 4 | 3 << 8 | 0x0123 << 16
    s.w(DFE_CTRL, ctrl)
    for offset, value in zip((DFE_STEP_SOFT, DFE_STEP_HARD, DFE_STEP_TRACK), steps):
        s.w(offset, value)
    s.w(DFE_GUARD, guard)
    s.w(DFE_DWELL, 0xABCDEF)
    s.r(DFE_CTRL, ctrl_kept)
    s.expect("dfe_ctrl", 0)
    s.expect("dfe_steps", 0xE1 << 18 | 0x101 << 9 | 0x121)
    s.expect("dfe_guard", 0x00100080)
    s.expect("dfe_dwell", 0x1000)
    s.w(COMMIT, COMMIT_GO)
    s.step("SLOT", 2100)
    s.expect("dfe_ctrl", ctrl_kept)
    s.expect("dfe_steps", steps[0] << 18 | steps[1] << 9 | steps[2])
    s.expect("dfe_guard", guard)
    s.expect("dfe_dwell", 0xABCDEF)
    s.step("TAGDONE")
    s.r(COMMIT, 0)

    s.mark("decision-feedback status")
    s.status("dfe_mode", 0, 2)
    s.status("dfe_mode", 1, 1)
    s.status("dfe_fallback", 0, 1)
    s.status("dfe_trips", 0, 0xA)
    s.status("dfe_trips", 1, 0x5)
    s.r(DFE_STATUS, 0x0A12 if s.small else 0x5A16)
    s.status("dfe_fallback", 0, 0)
    s.status("dfe_fallback", 1, 1)
    s.r(DFE_STATUS, 0x0A02 if s.small else 0x5A26)
    s.w(DFE_STATUS, 0xFFFF, err=1)
    for field in ("dfe_mode", "dfe_fallback", "dfe_trips"):
        for pol in range(2):
            s.status(field, pol, 0)
    s.r(DFE_STATUS, 0)

    s.mark("guard trips set GUARD and the saturations of the section set SAT")
    s.w(IRQ_STATUS, IRQ_ALL)
    s.step("SAT", DFE_GUARD_H, 2)
    s.r(SAT_COUNT + 4 * DFE_GUARD_H, 2)
    s.r(IRQ_STATUS, IRQ_GUARD)
    s.r(SAT_SUMMARY_HI, 1 << (DFE_GUARD_H - 32))
    s.w(IRQ_STATUS, IRQ_GUARD)
    s.step("SAT", DFE_GUARD_H + 1, 1)
    s.r(IRQ_STATUS, 0 if s.small else IRQ_GUARD)
    s.w(IRQ_STATUS, IRQ_ALL)
    for index in (SAT_DFE_H, SAT_DFE_TAP_H):
        s.step("SAT", index, 3)
        s.r(SAT_COUNT + 4 * index, 3)
        s.r(IRQ_STATUS, IRQ_SAT)
        s.w(IRQ_STATUS, IRQ_ALL)
    s.w(IRQ_ENABLE, IRQ_GUARD)
    s.step("SAT", DFE_GUARD_H, 1)
    s.step("WAIT", 2)
    s.expect("irq", 1)
    s.w(IRQ_STATUS, IRQ_GUARD)
    s.expect("irq", 0)
    s.w(IRQ_ENABLE, 0)
    for index in range(SAT_DFE_H, NSAT):
        s.w(SAT_COUNT + 4 * index, 0)
    s.r(SAT_SUMMARY_HI, 0)

    s.mark("feedback taps through the tap window")
    npol = 1 if s.small else 2
    s.w(DFE_CTRL, 0)
    s.w(COMMIT, COMMIT_GO)
    s.step("SLOT", 2101)
    s.step("TAGDONE")
    s.w(TAP_ADDR, 1 << 16 | 4 << 8)
    expect = {}
    for pol in range(npol):
        for k in range(DFE_TAPS):
            re_part = ((pol * 389 + k * 157) * 41 + 0x20000) & 0x3FFFF
            im_part = ((pol * 811 + k * 97) * 29) & 0x3FFFF
            expect[(4 + pol, k)] = (re_part, im_part)
            s.w(TAP_DATA_I, re_part)
            s.w(TAP_DATA_Q, im_part | 0xFFFC0000)
    s.r(TAP_ADDR, 1 << 16 | 4 << 8)
    for (path, k), (re_part, im_part) in expect.items():
        s.lines.append(f"TAPCHECK {path:x} {k:x} {re_part:x} {im_part:x}")
    for pol in range(npol):
        for k in range(DFE_TAPS):
            s.r(TAP_DATA_I, sext18(expect[(4 + pol, k)][0]))
            s.r(TAP_DATA_Q, sext18(expect[(4 + pol, k)][1]))
    last = 4 + npol - 1
    s.w(TAP_ADDR, 1 << 16 | last << 8 | (DFE_TAPS - 1))
    s.r(TAP_DATA_I, sext18(expect[(last, DFE_TAPS - 1)][0]))
    s.r(TAP_DATA_Q, sext18(expect[(last, DFE_TAPS - 1)][1]))
    s.r(TAP_ADDR, 1 << 16 | 4 << 8)
    s.r(BANK_ENERGY, 0)

    # A host change of a feedback tap between the two reads stays out of the pair
    s.w(TAP_ADDR, last << 8 | 9)
    s.r(TAP_DATA_I, sext18(expect[(last, 9)][0]))
    s.lines.append(f"TAPSET {last:x} 9 2345 5432")
    s.r(TAP_DATA_Q, sext18(expect[(last, 9)][1]))
    s.r(TAP_DATA_I, 0x2345)
    s.r(TAP_DATA_Q, 0x5432)
    expect[(last, 9)] = (0x2345, 0x5432)

    # A read right after a feedback tap write returns the written tap
    s.w(TAP_DATA_I, 0x0C0DE)
    s.w(TAP_DATA_Q, 0x2BEEF)
    s.r(TAP_DATA_I, sext18(0x0C0DE))
    s.r(TAP_DATA_Q, sext18(0x2BEEF))
    s.lines.append(f"TAPCHECK {last:x} 9 c0de 2beef")
    expect[(last, 9)] = (0x0C0DE, 0x2BEEF)

    s.mark("feedback tap writes follow the section's freeze")
    s.w(TAP_ADDR, 4 << 8 | 2)
    s.w(EQ_FREEZE, 0xF)
    s.w(COMMIT, COMMIT_GO)
    s.step("SLOT", 2102)
    s.step("TAGDONE")
    s.w(CTRL, CTRL_START)
    s.w(TAP_DATA_I, 0x0ABCD)
    s.w(TAP_DATA_Q, 0x1DCBA, err=1)
    s.lines.append(f"TAPCHECK 4 2 {expect[(4, 2)][0]:x} {expect[(4, 2)][1]:x}")
    s.w(DFE_CTRL, 1 << 12)
    s.w(COMMIT, COMMIT_GO)
    s.step("SLOT", 2103)
    s.step("TAGDONE")
    s.w(TAP_DATA_Q, 0x1DCBA)
    s.lines.append("TAPCHECK 4 2 abcd 1dcba")
    if not s.small:
        s.w(TAP_ADDR, 5 << 8 | 2)
        s.w(TAP_DATA_Q, 0x1DCBA, err=1)
        s.lines.append(f"TAPCHECK 5 2 {expect[(5, 2)][0]:x} {expect[(5, 2)][1]:x}")
    s.w(CTRL, CTRL_STOP)
    for offset in (EQ_FREEZE, DFE_CTRL):
        s.w(offset, 0)
    s.w(COMMIT, COMMIT_GO)
    s.step("SLOT", 2104)
    s.step("TAGDONE")
    s.w(TAP_ADDR, 0)
    s.w(IRQ_STATUS, IRQ_ALL)


def fe_stage_bits(word):
    """Stages of CAR_FE_STAGES as the packed fe_stage member, stage s in bits 7s + 6 to 7s."""
    bits = 0
    for stage in range(4):
        byte = (word >> (8 * stage)) & 0xFF
        bits |= ((byte >> 4 & 0x7) << 4 | (byte & 0xF)) << (7 * stage)
    return bits


def case_estimator_and_tracking(s):
    s.mark("frequency estimator and front-end tracking registers commit with the other shadows")
    s.expect("car_fe", 1024 << 3 | 3 << 1)
    s.expect("car_fe_stages", fe_stage_bits(0x39476573))
    s.expect("front_track", 0xFEAC)
    s.w(CAR_FE, 0xBEEF_FFF7)
    s.w(CAR_FE_STAGES, 0xF1A2B3C4)
    s.w(FRONT_TRACK, 0xFFFF1357)
    s.r(CAR_FE, 0xBEEF0005)
    s.r(CAR_FE_STAGES, 0x71223344)
    s.r(FRONT_TRACK, 0x1357)
    s.expect("car_fe", 1024 << 3 | 3 << 1)
    s.w(COMMIT, COMMIT_GO)
    s.step("SLOT", 2200)
    s.expect("car_fe", 0xBEEF << 3 | 1 << 1 | 1)
    s.expect("car_fe_stages", fe_stage_bits(0x71223344))
    s.expect("front_track", 0x1357)
    s.step("TAGDONE")
    s.r(COMMIT, 0)

    # Byte strobes reach single stages
    s.w(CAR_FE_STAGES, 0x00550000, strb=0x4)
    s.r(CAR_FE_STAGES, 0x71553344)
    for offset, reset in ((CAR_FE, 0x0400000C), (CAR_FE_STAGES, 0x39476573), (FRONT_TRACK, 0xFEAC)):
        s.w(offset, reset)
    s.w(COMMIT, COMMIT_GO)
    s.step("SLOT", 2201)
    s.step("TAGDONE")
    s.expect("car_fe", 1024 << 3 | 3 << 1)
    s.expect("car_fe_stages", fe_stage_bits(0x39476573))
    s.expect("front_track", 0xFEAC)


CASES = [case_reset_and_access, case_commit, case_commit_timing, case_restart, case_actions,
         case_status_new, case_capture, case_software_reset, case_taps, case_dfe,
         case_estimator_and_tracking, case_hard_reset,
         case_irq_and_counters]


def build_regs(build):
    defines, _ = simrun.file_list(build)

    # List the submodules too, so that a change in one of them rebuilds the testbench
    parts = sorted(p.relative_to(simrun.ROOT).as_posix() for p in (simrun.ROOT / "rtl").glob("hd_regs_*.sv"))
    srcs = ["rtl/hd_pkg.sv"] + parts + ["rtl/hd_regs.sv"] + TB_SOURCES

    # Serialize the build, because parallel test workers share the build folder
    simrun.BUILD.mkdir(parents=True, exist_ok=True)
    with open(simrun.BUILD / f"tb_regs_{build}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        return simrun.build(f"tb_regs_{build}", "hd_regs_tb", srcs, defines)


def check_log(script, log_text):
    """Checks on the output record that the script steps cannot express."""
    problems = []
    hard_release = []
    pulses = []
    actions = {"restart": [], "capture": [], "snapshot": []}
    cap_reads = []
    low_at = None
    for line in log_text.splitlines():
        words = line.split()
        cycle = int(words[0])
        if words[1] == "HRST_RELEASE":
            hard_release.append(cycle)
        elif words[1] == "DPRST":
            if words[2] == "0":
                low_at = cycle
            elif low_at is not None:
                pulses.append((low_at, cycle))
                low_at = None
        elif words[1] == "SLOT":
            for name in actions:
                if words[words.index(name) + 1] == "1":
                    actions[name].append(int(words[2]))
        elif words[1] == "ACTION":
            problems.append(f"cycle {cycle}: action pulse outside a slot start")
        elif words[1] == "CAPRD":
            cap_reads.append(int(words[2], 16))
        elif words[1] in ("R", "W"):
            waits = int(words[words.index("waits") + 1])
            line_no = int(words[words.index("line") + 1])
            expected = script.wait_lines.get(line_no, 0)
            if waits != expected:
                problems.append(f"script line {line_no}: {waits} wait states, expected {expected}")

    # Software reset pulses, leaving out those of a hard reset
    soft = [end - start for start, end in pulses
            if not any(start <= release + 2 and end >= release for release in hard_release)
            and start > hard_release[0]]
    if soft != script.srst_pulses:
        problems.append(f"software reset lengths {soft}, expected {script.srst_pulses}")
    expected = {"restart": script.restarts, "capture": script.captures, "snapshot": script.snapshots}
    for name, counts in actions.items():
        if counts != expected[name]:
            problems.append(f"{name} issued at slot counts {counts}, expected {expected[name]}")
    if cap_reads != script.cap_reads:
        problems.append(f"capture words fetched {cap_reads}, expected {script.cap_reads}")
    return problems


def run_logged(binary, plusargs, run_dir, seed=1, timeout=1800):
    """Run like simrun.run, past failed assertions, keeping the whole log and printing a digest."""
    cmd = [str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
           "+verilator+error+limit+10000000"] + list(plusargs) + simrun.coverage_args(binary)
    result = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            timeout=timeout, cwd=run_dir)
    (run_dir / "sim.log").write_text(result.stdout)
    seen = {}
    for line in result.stdout.splitlines():
        if "Assertion failed" in line:
            key = line.split("Assertion failed in ")[-1]
            seen[key] = seen.get(key, 0) + 1
            if seen[key] > 3:
                continue
        print(line, flush=True)
    for key, count in seen.items():
        print(f"[sim] {count} failures of {key}", flush=True)
    failed = result.returncode != 0 or "%Error" in result.stdout or seen
    if failed:
        raise AssertionError(f"simulation {binary.name} failed (exit {result.returncode}), log {run_dir / 'sim.log'}")
    return result.stdout


@pytest.mark.parametrize("build", ["large", "small"])
def test_regs(build):
    print(f"[regs] building {build}", flush=True)
    binary = build_regs(build)
    script = Script(build)
    for case in CASES:
        case(script)
    run_dir = simrun.BUILD / f"tb_regs_{build}" / "run"
    run_dir.mkdir(parents=True, exist_ok=True)
    (run_dir / "script.txt").write_text(script.text())
    print(f"[regs] running {len(script.lines)} steps", flush=True)
    failure = None
    try:
        out = run_logged(binary, [f"+script={run_dir / 'script.txt'}", f"+outdir={run_dir}"], run_dir)
        if "REGS TB PASSED" not in out:
            failure = "no pass line"
    except AssertionError as error:
        failure = str(error)
    problems = check_log(script, (run_dir / "regs_log.txt").read_text())
    for problem in problems:
        print(f"[regs] {problem}", flush=True)
    assert failure is None, failure
    assert not problems


@pytest.mark.slow
def test_counter_saturation():
    """One event held for 2^32 + 3 cycles leaves the counter at 2^32 - 1."""
    binary = build_regs("large")
    script = Script("large")
    script.mark("counter saturation")
    script.w(SAT_COUNT + 4 * 9, 0)
    script.step("SAT", 9, (1 << 32) + 3)
    script.r(SAT_COUNT + 4 * 9, 0xFFFFFFFF)
    script.r(SAT_SUMMARY, 1 << 9, mask=1 << 9)
    script.step("SAT", 9, 5)
    script.r(SAT_COUNT + 4 * 9, 0xFFFFFFFF)
    run_dir = simrun.BUILD / "tb_regs_large" / "saturation"
    run_dir.mkdir(parents=True, exist_ok=True)
    (run_dir / "script.txt").write_text(script.text())
    print("[regs] holding one event for 2^32 + 3 cycles", flush=True)
    out = simrun.run(binary, [f"+script={run_dir / 'script.txt'}", f"+outdir={run_dir}",
                              f"+max_kcycles={((1 << 32) >> 10) + 1000}"], timeout=7200, cwd=run_dir)
    assert "REGS TB PASSED" in out
