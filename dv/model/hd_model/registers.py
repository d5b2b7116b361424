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
