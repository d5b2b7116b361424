"""Idle mode in the bit-true chain"""

import numpy as np

RUN, CLOSE, DRAIN, STOP, IDLE, START, WAKE = range(7)
STATE_NAMES = ("RUN", "CLOSE", "DRAIN", "STOP", "IDLE", "START", "WAKE")
DRAIN_CYCLES = 64
WAKE_CYCLES = 16
STEP_PHASE = 3

STROBE_KEYS = ("last", "wrap_sample", "mu")
LANE_KEYS = ("z_re", "z_im", "sat_farrow")


def sequence(idle, on_time, count=None):
    """Enables and source of hd_pwr per cycle from the datapath reset release.

    idle: i_idle per cycle. on_time: cycles of the strobes with hs_last high. Returns a dict of
    per-cycle arrays: 'state', 'en_front' (also en_timing), 'en_symbol' (the symbol-rate units) and
    'src_open'. Each entry holds the value in that cycle, and the inputs of a cycle act from the next.
    """
    idle = np.asarray(idle, bool)
    count = idle.size if count is None else count
    boundary = np.zeros(count, bool)
    on_time = np.asarray(on_time, np.int64)
    boundary[on_time[(on_time >= 0) & (on_time < count)]] = True
    result = {"state": np.zeros(count, np.int64)}
    for name in ("en_front", "en_symbol", "src_open"):
        result[name] = np.zeros(count, bool)

    state, counter = RUN, 0
    en_front = en_symbol = source = True
    for t in range(count):
        result["state"][t] = state
        result["en_front"][t] = en_front
        result["en_symbol"][t] = en_symbol
        result["src_open"][t] = source
        request = bool(idle[t])

        # Take the state table step of this cycle
        if state == RUN:
            if request:
                state = CLOSE
        elif state == CLOSE:
            if not request:
                state = RUN
            elif boundary[t]:
                source = False
                state, counter = DRAIN, 0
        elif state == DRAIN:
            if not request:
                state, counter = WAKE, 0
            elif counter == DRAIN_CYCLES - 1:
                en_symbol = False
                state = STOP
            else:
                counter += 1
        elif state == STOP:
            en_front = False
            state = IDLE
        elif state == IDLE:
            if not request:
                en_front = True
                state = START
        elif state == START:
            en_symbol = True
            state, counter = WAKE, 0
        elif state == WAKE:
            # Take a boundary already in the last counted cycle, as DRAIN acts in its own last
            # cycle. The exit then takes 19 cycles from the CTRL write plus the wait for a boundary.
            if counter < WAKE_CYCLES - 1:
                counter += 1
            elif boundary[t]:
                source = True
                state = RUN
    return result


class Power:
    """Idle request, front-end enable and source of one stretch between resets.

    Column c of each array is cycle c after the datapath reset release, as for the input samples
    of chain.run. Sample index m counts only the cycles with en_front high.
    """

    def __init__(self, idle, en_front, src_open):
        self.idle = np.asarray(idle, bool)
        self.en_front = np.asarray(en_front, bool)
        self.src_open = np.asarray(src_open, bool)
        if not self.idle.size == self.en_front.size == self.src_open.size:
            raise ValueError("idle, en_front and src_open must cover the same cycles")
        self.taken = np.flatnonzero(self.en_front)

    @classmethod
    def predicted(cls, idle, on_time):
        """Power of the state table for an idle request and the on-time strobe cycles."""
        seq = sequence(idle, on_time)
        return cls(idle, seq["en_front"], seq["src_open"])

    def take(self, re, im, valid):
        """Input samples that the front end registers, in sample order."""
        if np.shape(re)[-1] != self.en_front.size:
            raise ValueError(f"{np.shape(re)[-1]} input cycles against {self.en_front.size} power cycles")
        return re[..., self.taken], im[..., self.taken], valid[..., self.taken]

    def sample_at(self, cycle):
        """Index of the first sample taken in or after a cycle."""
        return int(np.searchsorted(self.taken, cycle))

    def cycle_of(self, sample):
        """Cycle that carries a sample index.

        The front end latency lets the timing unit index samples past the record, which are placed
        one per cycle after its end.
        """
        sample = np.asarray(sample, np.int64)
        beyond = sample - self.taken.size + self.en_front.size
        if not self.taken.size:
            return beyond
        return np.where(sample < self.taken.size, self.taken[np.minimum(sample, self.taken.size - 1)], beyond)

    def admit(self, tim):
        """Timing results with strobes in cycles and the pairs of a closed source removed.

        The strobes of a pair see the same source, because it changes only after an on-time
        strobe. A pair split by enables that do not follow that rule (a pass of settle) is dropped
        and counted in 'split_pairs'. 'emitted_cycle', 'emitted_last' and 'emitted_open' keep
        every strobe, admitted or not. Per-sample arrays stay indexed by sample.
        """
        cycles = self.cycle_of(tim["strobe_cycle"])
        last = np.asarray(tim["last"], np.int64)
        keep = self.src_open[np.minimum(cycles, self.src_open.size - 1)]
        whole = min(keep[0::2].size, keep[1::2].size)
        mid, on_time = keep[0:2 * whole:2], keep[1:2 * whole:2]
        split = int(np.sum(mid != on_time))
        keep[0:2 * whole:2] = keep[1:2 * whole:2] = mid & on_time

        admitted = dict(tim)
        admitted["strobe_cycle"] = cycles[keep]
        for key in STROBE_KEYS:
            admitted[key] = np.asarray(tim[key])[keep]
        for key in LANE_KEYS:
            admitted[key] = np.asarray(tim[key])[:, keep]
        admitted["emitted_cycle"] = cycles
        admitted["emitted_last"] = last
        admitted["emitted_open"] = keep
        admitted["split_pairs"] = split
        return admitted

    def on_time(self, tim):
        """Cycles of the on-time strobes emitted by the timing unit, admitted or not."""
        return tim["emitted_cycle"][tim["emitted_last"] == 1]

    def step_idle(self, slot_start):
        """Per symbol step: CTRL.IDLE was high in a cycle since the step before.

        The step of symbol n is taken in phase 3 of its slot, and the first step looks back to the
        reset release.
        """
        steps = np.minimum(np.asarray(slot_start, np.int64) + STEP_PHASE, self.idle.size - 1)
        high = np.concatenate([[0], np.cumsum(self.idle)])
        since = np.concatenate([[0], steps[:-1] + 1])
        return high[steps + 1] - high[since] > 0


def settle(idle, emitted, limit=64):
    """Power that agrees with the timing unit it stops.

    emitted(power) returns the cycles of the on-time strobes that the timing unit emits on the
    samples that power lets through. The strobes of a cycle depend only on the enables before it,
    so the iteration converges, at about two passes per idle period.
    """
    idle = np.asarray(idle, bool)
    power = Power(idle, np.ones(idle.size, bool), np.ones(idle.size, bool))
    for _ in range(limit):
        new = Power.predicted(idle, emitted(power))
        if np.array_equal(new.en_front, power.en_front) and np.array_equal(new.src_open, power.src_open):
            return new
        power = new
    raise RuntimeError("idle enables did not settle")
