"""Register fields to committed configuration"""

from .params import get_build

# Register offset, cfg part, then (field, lsb, width) per member
LAYOUT = {
    0x040: ("front", [("dc_en", 0, 1), ("dc_shift", 4, 4), ("iq_en", 8, 1), ("iq_ovr", 9, 1),
                      ("iq_step", 12, 4), ("agc_en", 16, 1), ("agc_freeze", 17, 1), ("agc_win", 20, 4),
                      ("agc_step", 24, 4)]),
    0x044: ("front", [("agc_target", 0, 26)]),
    0x048: ("front", [("iq_gain_ovr", 0, 16)]),
    0x04C: ("front", [("iq_phase_ovr", 0, 16)]),
    0x070: ("front", [("agc_step_track", 0, 4), ("agc_win_track", 4, 4), ("iq_step_track", 8, 4),
                      ("dc_shift_track", 12, 4)]),
    0x080: ("timing", [("loop_en", 0, 1), ("freeze", 1, 1), ("kp.mant", 8, 4), ("kp.shift", 12, 5),
                       ("ki.mant", 20, 4), ("ki.shift", 24, 5)]),
    0x084: ("timing", [("inc", 0, 32)]),
    0x08C: ("timing", [("narrow_steps", 0, 4)]),
    0x090: ("timing", [("narrow_period", 0, 16)]),
    0x100: ("adapt", [("mode", 0, 3), ("init_mode", 4, 2), ("center", 8, 6), ("decim_m1", 16, 6),
                      ("leak_shift", 24, 4), ("cma_y", 28, 1)]),
    0x104: ("adapt", [("freeze", 0, 4)]),
    0x180: ("carrier", [("loop_en", 0, 1), ("freeze", 1, 1), ("fd_en", 2, 1), ("dd_weight", 3, 1)]),
    0x184: ("carrier", [("kp.mant", 0, 4), ("kp.shift", 4, 5), ("ki.mant", 16, 4), ("ki.shift", 20, 5)]),
    0x188: ("carrier", [("fd_span", 0, 8), ("fd_ring_tol", 8, 8), ("kf.mant", 16, 4), ("kf.shift", 20, 5)]),
    0x18C: ("carrier", [("freq_init", 0, 24)]),
    0x1A0: ("carrier", [("kp_track.mant", 0, 4), ("kp_track.shift", 4, 5), ("ki_track.mant", 16, 4),
                        ("ki_track.shift", 20, 5)]),
    0x1A4: ("carrier", [("kf_low.mant", 0, 4), ("kf_low.shift", 4, 5)]),
    0x1A8: ("carrier", [("fe_en", 0, 1), ("fe_last", 2, 2), ("fe_start", 16, 16)]),
    0x1AC: ("carrier", [(f"fe_stage.{stage}.{half}", 8 * stage + lsb, width) for stage in range(4)
                        for half, lsb, width in (("b", 0, 4), ("n", 4, 3))]),
    0x1C0: ("slicer", [("order", 0, 3)]),
    0x340: ("dfe", [("mode_hold", 0, 2), ("mode_cma", 2, 2), ("mode_sag", 4, 2), ("mode_dd", 6, 2),
                    ("mode_track", 8, 2), ("fallback", 10, 2), ("freeze", 12, 2)]),
    0x350: ("dfe", [("guard_en", 0, 1), ("guard_win", 4, 4), ("guard_loss", 8, 4), ("guard_trip", 16, 16)]),
    0x354: ("dfe", [("guard_dwell", 0, 24)]),
    0x2C0: ("pwr", [("trim_en", 0, 1), ("agc_freeze_locked", 1, 1), ("retrim_windows", 8, 4)]),
    0x2C4: ("pwr", [("trim_thresh", 0, 24)]),
    0x2C8: ("pwr", [("release_mse", 0, 24)]),
    0x2CC: ("pwr", [("probe_interval", 0, 24)]),
    0x2D0: ("pwr", [("restore_thresh", 0, 24)]),
    0x2D4: ("pwr", [("trim_hold", 0, 4), ("trim_step", 8, 4), ("trim_rise", 16, 3)]),
}
for _index, _name in enumerate(("step_whiten", "step_cma", "step_sag", "step_dd", "step_track")):
    LAYOUT[0x108 + 4 * _index] = ("adapt", [(f"{_name}.mant", 0, 4), (f"{_name}.shift", 4, 5)])
for _index, _name in enumerate(("step_soft", "step_hard", "step_track")):
    LAYOUT[0x344 + 4 * _index] = ("dfe", [(f"{_name}.mant", 0, 4), (f"{_name}.shift", 4, 5)])
for _order in range(6):
    LAYOUT[0x1C4 + 4 * _order] = ("slicer", [(f"llr_scale.{_order}", 0, 16)])

RESET = {
    0x040: 0x0A61A1C1, 0x044: 0x00400000, 0x048: 0, 0x04C: 0, 0x080: 0x0A102101, 0x084: 0x75555555,
    0x100: 0x00002000, 0x104: 0, 0x108: 0x000000C1, 0x10C: 0x000000E1, 0x110: 0x000000E1,
    0x114: 0x00000101, 0x118: 0x00000121, 0x180: 0x00000001, 0x184: 0x00710001, 0x188: 0x00A10840,
    0x18C: 0, 0x1A0: 0x00BD0024, 0x1A4: 0x00000081, 0x1A8: 0x0400000C, 0x1AC: 0x39476573, 0x1C0: 0, 0x1C4: 0x1000, 0x1C8: 0x1000, 0x1CC: 0x1000, 0x1D0: 0x1000, 0x1D4: 0x1000,
    0x1D8: 0x1000, 0x340: 0, 0x344: 0x000000E1, 0x348: 0x00000101, 0x34C: 0x00000121, 0x350: 0x00100080,
    0x354: 0x00001000, 0x070: 0x0000FEAC, 0x08C: 3, 0x090: 3000, 0x2C0: 0x00000400, 0x2C4: 0x20,
    0x2C8: 0x8000, 0x2CC: 0x10000, 0x2D0: 0x100, 0x2D4: 0x2,
}
SMALL_RESET = {0x100: 0x00001000}

# Saturation and event counters by index
SAT_EVENTS = (
    "SAT_IN_GAP_H", "SAT_IN_GAP_V", "SAT_FRONT_DC_H", "SAT_FRONT_DC_V", "SAT_FRONT_IQ_H", "SAT_FRONT_IQ_V",
    "SAT_FRONT_AGC_H", "SAT_FRONT_AGC_V", "SAT_TIM_NCO", "SAT_TIM_LOOP", "SAT_FARROW_H", "SAT_FARROW_V",
    "SAT_FEQ_H", "SAT_FEQ_V", "SAT_TAP_HH", "SAT_TAP_HV", "SAT_TAP_VH", "SAT_TAP_VV", "SAT_ERR_H", "SAT_ERR_V",
    "SAT_CAR_ROT_H", "SAT_CAR_ROT_V", "SAT_CAR_LOOP_H", "SAT_CAR_LOOP_V", "SAT_LLR_H", "SAT_LLR_V",
    "SAT_ACQ_METRIC_H", "SAT_ACQ_METRIC_V", "SAT_MER_H", "SAT_MER_V", "OVF_OUT_H", "OVF_OUT_V",
    "SAT_DEC_ERR_H", "SAT_DEC_ERR_V", "SAT_UPD_ERR_H", "SAT_UPD_ERR_V", "SAT_CAR_FD_H", "SAT_CAR_FD_V",
    "SAT_DFE_H", "SAT_DFE_V", "SAT_DFE_TAP_H", "SAT_DFE_TAP_V", "DFE_GUARD_H", "DFE_GUARD_V",
    "SAT_CAR_FE_H", "SAT_CAR_FE_V",
)
SAT_INDEX = {name: index for index, name in enumerate(SAT_EVENTS)}


def reset_registers(build="large"):
    values = dict(RESET)
    if get_build(build).small:
        values.update(SMALL_RESET)
    return values


def cfg_from_registers(values, build="large"):
    """Committed configuration from shadow register values {offset: value}.

    Registers that are missing take their reset value. Steps come out as (mant, shift),
    llr_scale as a list of six scales, the form every run function accepts, and fe_stage as a
    list of four {'b', 'n'} dicts.
    """
    registers = reset_registers(build)
    registers.update({int(offset): int(value) for offset, value in values.items()})
    cfg = {part: {} for part in ("front", "timing", "adapt", "carrier", "slicer", "dfe", "pwr")}
    steps = {}
    scales = [0] * 6
    stages = [{} for _ in range(4)]

    # Extract every field
    for offset, (part, fields) in LAYOUT.items():
        word = registers[offset]
        for name, lsb, width in fields:
            value = (word >> lsb) & ((1 << width) - 1)
            if name.startswith("llr_scale."):
                scales[int(name.split(".")[1])] = value
            elif name.startswith("fe_stage."):
                _, stage, half = name.split(".")
                stages[int(stage)][half] = value
            elif "." in name:
                member, half = name.split(".")
                steps.setdefault((part, member), {})[half] = value
            else:
                cfg[part][name] = value

    # Collect steps and scales
    for (part, member), halves in steps.items():
        cfg[part][member] = (halves["mant"], halves["shift"])
    cfg["slicer"]["llr_scale"] = scales
    cfg["carrier"]["fe_stage"] = stages
    if get_build(build).small:
        cfg["adapt"]["center"] &= 0x1F
        cfg["dfe"]["freeze"] &= 1
    return cfg


def reset_cfg(build="large"):
    return cfg_from_registers({}, build)


# Host windows of the register bus
CTRL, STATUS = 0x008, 0x00C
TAP_ADDR, TAP_DATA_I, TAP_DATA_Q = 0x120, 0x124, 0x128
CAP_ADDR, CAP_DATA_LO, CAP_DATA_HI = 0x2A0, 0x2A4, 0x2A8
CTRL_START, CTRL_STOP, CTRL_SRST = 1 << 0, 1 << 1, 1 << 2
STATUS_RUNNING, STATUS_SRST_BUSY = 1 << 0, 1 << 2
SRST_CYCLES = 8
DFE_TAPS = 16
CAP_WORDS = 4096
TAP_READ_WAITS = (1, 1)
CAP_READ_WAITS = (2, 5)

# Accesses that need datapath logic held by the software reset, as (write, offset)
SRST_REFUSED = {(False, CAP_DATA_LO), (False, CAP_DATA_HI), (False, TAP_DATA_I), (True, TAP_DATA_Q)}


def _merge(old, data, strb):
    mask = sum(0xFF << (8 * byte) for byte in range(4) if strb >> byte & 1)
    return (old & ~mask | data & mask) & 0xFFFFFFFF


def _sext18(value):
    value &= 0x3FFFF
    return (value | 0xFFFC0000) if value >> 17 else value


class Response:
    """Expected answer of one transfer. Bits outside mask are not modelled, and waits is a range."""

    def __init__(self, err, data=0, mask=0xFFFFFFFF, waits=(0, 0)):
        self.err = int(err)
        self.data = int(data) & 0xFFFFFFFF
        self.mask = mask
        self.waits = waits

    def matches(self, err, data, waits):
        return (err == self.err and (data & self.mask) == (self.data & self.mask)
                and self.waits[0] <= waits <= self.waits[1])

    def __repr__(self):
        return f"err {self.err} data {self.data:08x} mask {self.mask:08x} waits {self.waits[0]}..{self.waits[1]}"


class HostWindows:
    """Tap and capture windows, the running flag and the software reset, one transfer at a time.

    taps is {(path, index): (re, im)} over the equalizer and feedback paths, capture {address: word}.
    A transfer is given by the cycle of its setup phase. Offsets other than the ones modelled here
    answer OKAY with no data bit modelled.
    """

    def __init__(self, build="large", taps=None, capture=None):
        self.build = get_build(build)
        self.taps = dict(taps or {})
        self.capture = dict(capture or {})
        self.tap_addr = 0
        self.cap_addr = 0
        self.staged_re = 0
        self.staged_im = 0
        self.held_im = 0
        self.cap_high = 0
        self.running = False
        self.eq_freeze = 0
        self.dfe_freeze = 0
        self.srst_last = None

    # Software reset
    def srst_busy(self, cycle):
        return self.srst_last is not None and self.srst_last - SRST_CYCLES < cycle <= self.srst_last

    # Tap address
    def tap_path(self):
        return self.tap_addr >> 8 & 7

    def tap_index(self):
        return self.tap_addr & 0x3F

    def _store_tap_addr(self, word):
        path, index, auto = word >> 8 & 7, word & 0x3F, word >> 16 & 1
        if path >= 4:
            path = 4 + (path & 1) if self.build.npol > 1 else 4
            index &= DFE_TAPS - 1
        else:
            path = path if self.build.npol > 1 else 0
            index &= self.build.ntaps - 1
        self.tap_addr = auto << 16 | path << 8 | index

    def _advance_tap(self):
        if not self.tap_addr >> 16 & 1:
            return
        path, index = self.tap_path(), self.tap_index()
        if path >= 4:
            index = (index + 1) % DFE_TAPS
            if index == 0 and self.build.npol > 1:
                path ^= 1
        else:
            index = (index + 1) % self.build.ntaps
            if index == 0:
                path = (path + 1) % self.build.npath
        self.tap_addr = 1 << 16 | path << 8 | index

    def _tap_frozen(self, path):
        if path >= 4:
            return bool(self.dfe_freeze >> (path - 4) & 1)
        return bool(self.eq_freeze >> path & 1)

    # One transfer
    def access(self, setup, write, offset, data=0, strb=0xF):
        """Expected response of a transfer with its setup phase in cycle setup; applies its effects."""
        offset &= 0xFFC
        if (bool(write), offset) in SRST_REFUSED and self.srst_busy(setup):
            return Response(1, 0, 0 if write else 0xFFFFFFFF)
        if write:
            return self._write(setup, offset, data, strb)
        return self._read(setup, offset)

    def _write(self, setup, offset, data, strb):
        if offset == CTRL:
            action = data if strb & 1 else 0
            if action & CTRL_START:
                self.running = True
            if action & CTRL_STOP:
                self.running = False
            if action & CTRL_SRST:
                self.running = False
                self.srst_last = setup + 1 + SRST_CYCLES
            return Response(0, mask=0)
        if offset == TAP_ADDR:
            self._store_tap_addr(_merge(self.tap_addr, data, strb))
            return Response(0, mask=0)
        if offset == CAP_ADDR:
            self.cap_addr = _merge(self.cap_addr, data, strb) & (1 << 16 | CAP_WORDS - 1)
            return Response(0, mask=0)
        if offset == TAP_DATA_I:
            self.staged_re = _merge(self.staged_re, data, strb) & 0x3FFFF
            return Response(0, mask=0)
        if offset == TAP_DATA_Q:
            path = self.tap_path()
            if self.running and not self._tap_frozen(path):
                return Response(1, mask=0)
            if strb:
                self.staged_im = _merge(self.staged_im, data, strb) & 0x3FFFF
                self.taps[(path, self.tap_index())] = (self.staged_re, self.staged_im)
                self._advance_tap()
            return Response(0, mask=0)
        return Response(0, mask=0)

    def _read(self, setup, offset):
        if offset == STATUS:
            value = (STATUS_RUNNING if self.running else 0) | (STATUS_SRST_BUSY if self.srst_busy(setup) else 0)
            return Response(0, value, STATUS_RUNNING | STATUS_SRST_BUSY)
        if offset == TAP_ADDR:
            return Response(0, self.tap_addr)
        if offset == CAP_ADDR:
            return Response(0, self.cap_addr)
        if offset == TAP_DATA_I:
            re, im = self.taps.get((self.tap_path(), self.tap_index()), (None, None))
            if re is None:
                self.held_im = None
                return Response(0, mask=0, waits=TAP_READ_WAITS)
            self.held_im = im
            return Response(0, _sext18(re), waits=TAP_READ_WAITS)
        if offset == TAP_DATA_Q:
            held = self.held_im
            self._advance_tap()
            return Response(0, mask=0) if held is None else Response(0, _sext18(held))
        if offset == CAP_DATA_LO:
            word = self.capture.get(self.cap_addr & CAP_WORDS - 1)
            self.cap_high = None if word is None else word >> 32 & 0xF
            return Response(0, 0 if word is None else word, 0 if word is None else 0xFFFFFFFF,
                            waits=CAP_READ_WAITS)
        if offset == CAP_DATA_HI:
            high = self.cap_high
            if self.cap_addr >> 16 & 1:
                self.cap_addr = self.cap_addr & ~(CAP_WORDS - 1) | (self.cap_addr + 1) & (CAP_WORDS - 1)
            return Response(0, mask=0) if high is None else Response(0, high)
        return Response(0, mask=0)
