"""Trimming of outer tap banks"""

import numpy as np

from . import registers
from .params import FOLD, get_build

ALIGN = 64
DECISION_SLOT = 31
WINDOW_LAG = 32
PROBE_MAX = (1 << 24) - 1
HOLD_MAX = 15



def is_direct(path, npath):
    return path in (0, npath - 1)


class Trimming:
    """Trim state of hd_pwr, one slot end per call.

    The outermost bank still on at each end of a path (its edge bank) is trimmed with the low banks
    behind it, up to trim_step banks, after it has been below trim_thresh at trim_hold decisions in a
    row. An edge bank whose energy has risen over its value as a new edge by the trim_rise share and
    restore_thresh brings back the trimmed bank outside it. The MSE at the first trim is the base of the restore and trim
    levels.
    """

    def __init__(self, build="large", center=0):
        self.spec = get_build(build)
        self.reasons = {}
        self.reset(center)

    def reset(self, center=0):
        spec = self.spec
        self.trim = np.zeros((spec.npath, spec.nbank), bool)
        self.hold = np.zeros((spec.npath, 2), np.int64)
        self.fresh = np.ones((spec.npath, 2), bool)
        self.edge_base = np.zeros((spec.npath, 2), np.int64)
        self.mse_base = 0
        self.last_cut = np.zeros((spec.npath, spec.nbank), bool)
        self.cut_mse = [0] * spec.npol
        self.cut_windows = 0
        self.pending = False
        self.frozen = False
        self.window = False
        self.restart_pending = False
        self.retrim = 0
        self.probe = 0
        self.ref = int(center) // FOLD

    # Inputs between slot ends
    def restart(self, center):
        """acq_restart in phase 0 of a slot, with its centre tap."""
        self.restart_pending = True
        self.ref = int(center) // FOLD

    def mse_valid(self):
        self.window = True
        if self.pending and self.cut_windows < 2:
            self.cut_windows += 1

    def _count(self, name):
        self.reasons[name] = self.reasons.get(name, 0) + 1

    def levels(self, cfg):
        """MSE levels above the base for a restore and for a further trim step."""
        rise = int(cfg["trim_rise"])
        return self.mse_base + (self.mse_base >> rise), self.mse_base + (self.mse_base >> (rise + 1))

    def undo_level(self, cfg):
        """MSE level per polarization above its MSE at the last cut that takes the cut back."""
        shift = int(cfg["trim_rise"]) + 3
        return [value + (value >> shift) for value in self.cut_mse]

    def evaluate(self, energy, mse, cfg):
        """One trimming step at a decision slot; returns the new mask and updates the end states."""
        spec = self.spec
        new = self.trim.copy()
        worst = max(int(value) for value in mse[: spec.npol])
        calm = (not self.trim.any() or worst <= self.levels(cfg)[1]) and not self.pending and not self.frozen
        hold = int(cfg["trim_hold"])
        step = int(cfg["trim_step"]) or spec.nbank
        for path in range(spec.npath):
            direct = is_direct(path, spec.npath)
            low = [int(energy[path][b]) < int(cfg["trim_thresh"]) and not (direct and b == self.ref)
                   for b in range(spec.nbank)]
            on = np.flatnonzero(~self.trim[path])
            for end in range(2):
                if not on.size:
                    self.hold[path, end] = 0
                    self.fresh[path, end] = True
                    continue
                edge = int(on[0]) if end == 0 else int(on[-1])
                inward = 1 if end == 0 else -1
                value = int(energy[path][edge])
                outside = edge - inward
                base = int(self.edge_base[path, end])
                grows = (not self.fresh[path, end] and 0 <= outside < spec.nbank
                         and value >= base + (base >> int(cfg["trim_rise"])) + int(cfg["restore_thresh"]))
                cuts = False
                if grows:
                    new[path, outside] = False
                    self.hold[path, end] = 0
                    self._count("grow")
                elif low[edge] and not calm:
                    self.hold[path, end] = 0
                    self._count("unsettled")
                elif low[edge]:
                    if self.hold[path, end] + 1 >= hold:
                        bank = edge
                        for _ in range(step):
                            if not (0 <= bank < spec.nbank) or self.trim[path, bank] or not low[bank]:
                                break
                            new[path, bank] = True
                            bank += inward
                        self.hold[path, end] = 0
                        cuts = True
                        self._count("trim")
                    else:
                        self.hold[path, end] += 1
                        self._count("hold")
                else:
                    self.hold[path, end] = 0
                if self.fresh[path, end]:
                    self.edge_base[path, end] = value
                self.fresh[path, end] = grows or cuts
        if not self.trim.any():
            self.mse_base = worst
        return new

    def slot_end(self, count, energy, mse, track, cfg, pulse=False):
        """End of phase 3 of the slot of symbol count; the mask it returns is used from count + 1 on.

        energy: the bank energies that hd_adapt shows in phase 3 of the slot, (NPATH, NBANK).
        mse: acq_mse per polarization in that cycle. track: acq_track of the slot. pulse: acq_mse_valid
        in that same cycle, which sets the window flag for the next decision.
        """
        any_trim = bool(self.trim.any())
        decision = (int(count) % ALIGN) == DECISION_SLOT
        interval = int(cfg["probe_interval"])
        probe_hit = any_trim and interval != 0 and self.probe + 1 == interval
        leave = any_trim and (not track or not int(cfg["trim_en"]))
        worst = max(int(value) for value in mse[: self.spec.npol])
        mse_high = worst > int(cfg["release_mse"]) and worst > self.levels(cfg)[0]
        by_mse = decision and self.window and any_trim and mse_high
        restore = self.restart_pending or probe_hit or leave or by_mse
        for name, hit in (("restart", self.restart_pending), ("probe", probe_hit), ("leave", leave),
                          ("mse", by_mse)):
            if hit:
                self._count(name)
        window = self.window
        bump = pulse and self.pending and self.cut_windows < 2
        if pulse:
            self.window = True
        elif decision:
            self.window = False
        self.restart_pending = False

        if restore:
            self.trim[:] = False
            self.hold[:] = 0
            self.fresh[:] = True
            self.pending = False
            self.frozen = False
            self.cut_windows = 0
            self.retrim = int(cfg["retrim_windows"])
            self.probe = 0
            return self.trim.copy()
        if any_trim and self.probe != PROBE_MAX:
            self.probe += 1
        windows = self.cut_windows
        if bump:
            self.cut_windows += 1
        if decision and window:
            if self.retrim:
                self.retrim -= 1
            elif self.pending and windows >= 2 and any(
                    int(value) > level for value, level in zip(mse[: self.spec.npol], self.undo_level(cfg))):
                self.trim &= ~self.last_cut
                self.hold[:] = 0
                self.fresh[:] = True
                self.pending = False
                self.frozen = True
                self._count("undo")
            elif int(cfg["trim_en"]) and track:
                checked = self.pending and windows >= 2
                before = self.trim
                self.trim = self.evaluate(energy, mse, cfg)
                cut = self.trim & ~before
                if cut.any():
                    self.last_cut = cut
                    self.cut_mse = [int(value) for value in mse[: self.spec.npol]]
                    self.cut_windows = 0
                    self.pending = True
                elif checked:
                    self.pending = False
        return self.trim.copy()


class WindowFeed:
    """MSE windows of the sequencer as hd_pwr sees them.

    A window that ends with symbol e reaches hd_pwr within ACQ_DELAY slots, and the model hands it
    over at the end of slot e + WINDOW_LAG, before that slot's decision. This is exact when windows
    end on counts with n mod 64 = 63.
    """

    def __init__(self, npol):
        self.pending = []
        self.mse = [0] * npol

    def add(self, end, values):
        self.pending.append((int(end) + WINDOW_LAG, [int(v) for v in values]))

    def take(self, slot, trimming):
        while self.pending and self.pending[0][0] <= slot:
            _, self.mse = self.pending.pop(0)
            trimming.mse_valid()
        return self.mse


def cfg_of(fields):
    """cfg.pwr with the register reset values for missing fields."""
    merged = dict(registers.reset_cfg()["pwr"])
    merged.update(fields or {})
    return merged
