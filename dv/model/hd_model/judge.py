"""Misconvergence judge"""

import math

import numpy as np
from scipy import stats

from . import channel, out, qam
from .params import get_build

DEFAULT_RATE = 1e-2
PHASE_STEPS = 32

# Short locked stretches: the beats aligned at least, the share of the judge rate taken as the rate of a
# correct lock, and the chance that a correct lock exceeds the count limit of a short stretch
ALIGN_BEATS = 256
CORRECT_SHARE = 1.0 / 3.0
FALSE_ALARM = 1e-4


def _q_inverse(p):
    """Inverse of the Gaussian tail function by bisection."""
    low, high = 0.0, 40.0
    for _ in range(200):
        mid = 0.5 * (low + high)
        if 0.5 * math.erfc(mid / math.sqrt(2.0)) > p:
            low = mid
        else:
            high = mid
    return 0.5 * (low + high)


def eye_limit_db(order, rate=DEFAULT_RATE):
    """Signal to interference ratio below which the symbol error rate exceeds rate.

    Interference is taken as Gaussian, and the symbol error rate of square M-QAM as
    2 (1 - 1/L) Q(sqrt(3 SIR / (M - 1))), L levels per axis.
    """
    levels = qam.num_levels(order)
    points = levels * levels
    per_axis = rate / (2.0 * (1.0 - 1.0 / levels))
    q = _q_inverse(per_axis)
    return 10.0 * math.log10(q * q * (points - 1) / 3.0)


def received_response(times, echoes_symbols=((0.0, 1.0),), xpol=0.0, npol=2, rolloff=channel.ROLLOFF,
                      xpol_into=(1.0, 1.0)):
    """Noiseless response h[r, p, t] from a transmitted symbol of polarization p to receiver input r.

    times are in symbols after the symbol instant. xpol is the cross-polar coupling and xpol_into
    its scale per receiver input, as in the channel model. Gains and carrier phase common to every
    path are left out, because the verdict uses ratios.
    """
    times = np.asarray(times, float)
    pulse = np.zeros(times.shape, complex)
    for delay, gain in echoes_symbols:
        pulse += gain * channel.rrc(times - delay, rolloff)
    response = np.zeros((npol, npol) + times.shape, complex)
    for r in range(npol):
        for p in range(npol):
            response[r, p] = pulse if r == p else xpol * xpol_into[r] * pulse
    return response


def combined_response(taps, phase, echoes_symbols=((0.0, 1.0),), xpol=0.0, build="large",
                      rolloff=channel.ROLLOFF, xpol_into=(1.0, 1.0)):
    """Combined channel and equalizer response c[q, p, j] at one sampling phase.

    c[q, p, j] is the contribution of the symbol sent j symbols earlier on polarization p to
    output q. The filter is y_q(n) = sum over k of w[2q + r][k] x_r(n - k/2), and the receiver
    samples x_r at the symbol instants plus phase.
    """
    spec = get_build(build)
    taps = np.asarray(taps, complex)
    span = max(abs(delay) for delay, _ in echoes_symbols) + channel.SPAN
    first = -int(math.ceil(span))
    last = int(math.ceil(span + spec.ntaps / 2))
    lags = np.arange(first, last + 1)
    k = np.arange(spec.ntaps)
    times = lags[:, None] - k[None, :] / 2.0 + phase
    h = received_response(times, echoes_symbols, xpol, spec.npol, rolloff, xpol_into)
    c = np.zeros((spec.npol, spec.npol, lags.size), complex)
    for q in range(spec.npol):
        for r in range(spec.npol):
            w = taps[spec.npol * q + r]
            for p in range(spec.npol):
                c[q, p] += h[r, p] @ w
    return c, lags


def eye_verdict(taps, order, echoes_symbols=((0.0, 1.0),), xpol=0.0, build="large", rate=DEFAULT_RATE,
                rolloff=channel.ROLLOFF, xpol_into=(1.0, 1.0)):
    """Eye of each output from a tap snapshot and the known channel.

    An output's eye is open when its largest cursor comes from its own polarization and the
    power of every other cursor, crosstalk included, stays below eye_limit_db under it. The
    sampling phase is searched over a symbol and the best one is kept, so a closed verdict never
    depends on the timing estimate. Returns a list per output of dicts with 'open', 'sir_db',
    'source', 'lag' and 'phase'.
    """
    spec = get_build(build)
    limit = eye_limit_db(order, rate)
    best = [None] * spec.npol
    for step in range(PHASE_STEPS):
        phase = step / PHASE_STEPS
        c, lags = combined_response(taps, phase, echoes_symbols, xpol, spec, rolloff, xpol_into)
        power = np.abs(c) ** 2
        for q in range(spec.npol):
            source, index = np.unravel_index(int(np.argmax(power[q])), power[q].shape)
            main = power[q, source, index]
            rest = power[q].sum() - main
            sir = 10.0 * math.log10(main / rest) if rest > 0 else math.inf
            if main == 0:
                sir = -math.inf
            entry = {"sir_db": sir, "source": int(source), "lag": int(lags[index]), "phase": phase}
            if best[q] is None or sir > best[q]["sir_db"]:
                best[q] = entry
    for q, entry in enumerate(best):
        entry["open"] = entry["source"] == q and entry["sir_db"] >= limit
        entry["limit_db"] = limit
    return best


def read_tx(path):
    """Symbols written by the transmitter model: arrays index, order, I index, Q index."""
    table = np.loadtxt(path, dtype=np.int64, ndmin=2)
    return {"index": table[:, 0], "order": table[:, 1], "i": table[:, 2], "q": table[:, 3]}


def beat_decisions(beats):
    """Hard decisions from the LLR signs of (cycle, tdata, tuser) beats.

    A positive LLR means label bit 0. Returns arrays count, order, lock, I index and Q index.
    """
    count = np.zeros(len(beats), np.int64)
    order = np.zeros(len(beats), np.int64)
    lock = np.zeros(len(beats), np.int64)
    index_i = np.zeros(len(beats), np.int64)
    index_q = np.zeros(len(beats), np.int64)
    for row, (_, tdata, tuser) in enumerate(beats):
        fields = out.unpack_tuser(tuser)
        code = int(fields["order"])
        llr = out.unpack_tdata(tdata)
        m = code + 1
        bits = (np.asarray(llr[: 2 * m]) < 0).astype(np.int64)
        index_i[row], index_q[row] = qam.bits_to_indices(bits, code)
        count[row] = fields["count"]
        order[row] = code
        lock[row] = fields["lock"]
    return {"count": count, "order": order, "lock": lock, "i": index_i, "q": index_q}


def rotate_indices(index_i, index_q, order, quarter_turns):
    """Indices of the points turned by quarter_turns times 90 degrees."""
    top = qam.num_levels(order) - 1
    for _ in range(quarter_turns % 4):
        index_i, index_q = top - index_q, index_i
    return index_i, index_q


def _values(index_i, index_q, order):
    top = qam.num_levels(order) - 1
    return (2 * np.asarray(index_i) - top) + 1j * (2 * np.asarray(index_q) - top)


def align(tx, rx_count, rx_i, rx_q, order):
    """Offset from beat count to transmitted index and the quarter turn that match them best.

    The offset is taken from the peak of the cross-correlation. With periodic data it is only
    known modulo the period, which leaves the comparison unchanged. Returns (offset, turns), where
    the decisions are the transmitted points turned by turns quarter turns.
    """
    # Leave out the symbols sent at another order. Mapped with this order's levels, the points of a
    # denser order are far larger and can outweigh the true peak of the correlation.
    sent = np.where(tx["order"] == order, _values(tx["i"], tx["q"], order), 0)
    seen = _values(rx_i, rx_q, order)
    first_tx = int(tx["index"][0])
    span = int(tx["index"][-1]) - first_tx + 1
    line = np.zeros(span, complex)
    line[tx["index"] - first_tx] = sent
    base = int(rx_count[0])
    window = np.zeros(int(rx_count[-1]) - base + 1, complex)
    window[rx_count - base] = seen
    size = 1 << int(math.ceil(math.log2(span + window.size)))
    corr = np.fft.ifft(np.fft.fft(line, size) * np.conj(np.fft.fft(window, size)))
    shift = int(np.argmax(np.abs(corr[:span])))
    turns = int(round(-np.angle(corr[shift]) / (np.pi / 2))) % 4
    offset = first_tx + shift - base
    return offset, turns


def sent_indices(tx, rx_count, order, offset):
    """Indices of the symbols sent at the beats' counts plus offset, -1 where none was sent at order."""
    lookup_i = np.full(int(tx["index"].max()) + 1, -1, np.int64)
    lookup_q = np.full_like(lookup_i, -1)
    lookup_i[tx["index"]] = np.where(tx["order"] == order, tx["i"], -1)
    lookup_q[tx["index"]] = np.where(tx["order"] == order, tx["q"], -1)
    where = np.asarray(rx_count) + offset
    inside = (where >= 0) & (where < lookup_i.size)
    sent_i = np.where(inside, lookup_i[np.clip(where, 0, lookup_i.size - 1)], -1)
    sent_q = np.where(inside, lookup_q[np.clip(where, 0, lookup_q.size - 1)], -1)
    return sent_i, sent_q


def decision_errors(tx, rx_count, rx_i, rx_q, order, offset, turns):
    """Per beat, True where the decision differs from the transmitted symbol after the turn.

    A symbol sent at another order than the decisions' counts as an error.
    """
    sent_i, sent_q = sent_indices(tx, rx_count, order, offset)
    turned_i, turned_q = rotate_indices(np.asarray(rx_i), np.asarray(rx_q), order, -turns % 4)
    return (turned_i != sent_i) | (turned_q != sent_q)


# Decision error rate against the sent symbols: held within JUDGE_FACTOR of the symbol error rate that
# Gaussian error at the MER against the sent symbols gives, with a binomial allowance per count. The
# rate is taken per block of JUDGE_BLOCK symbols, because the rate at the mean MER of a stretch whose
# MER dips understates the errors of the dip.
JUDGE_FACTOR = 1.25
JUDGE_BLOCK = 256


def gaussian_ser(mer_db, order):
    """Symbol error rate of square QAM under Gaussian error at an MER of mer_db.

    Each axis is a PAM of L levels with the error probability 2 (1 - 1/L) Q(sqrt(3 MER / (M - 1))),
    and the symbol is wrong when either axis is.
    """
    levels = qam.num_levels(order)
    argument = math.sqrt(3.0 * 10.0 ** (mer_db / 10.0) / (levels * levels - 1))
    axis = 2.0 * (1.0 - 1.0 / levels) * 0.5 * math.erfc(argument / math.sqrt(2.0))
    return 1.0 - (1.0 - axis) ** 2


def sent_points(tx, rx_count, order, offset, turns):
    """Transmitted points of the beats, turned into the frame of the decisions.

    The points are in units of the half level spacing (odd integers on each axis), and a beat whose
    symbol was sent at another order or outside the record gives NaN.
    """
    sent_i, sent_q = sent_indices(tx, rx_count, order, offset)
    known = (sent_i >= 0) & (sent_q >= 0)
    turned_i, turned_q = rotate_indices(sent_i, sent_q, order, turns)
    return np.where(known, _values(turned_i, turned_q, order), np.nan)


def sent_mer_db(soft, points, order):
    """MER of the slicer input soft (slicer LSB) against the sent points (half level spacings)."""
    scaled = np.asarray(soft, complex) / qam.level_a(order)
    return 10.0 * math.log10(np.mean(np.abs(points) ** 2) / max(np.mean(np.abs(scaled - points) ** 2), 1e-12))


def binomial_bounds(count, low, high, false_alarm=FALSE_ALARM):
    """Fewest and most errors in count symbols that error rates of low and high reach.

    The lower bound is the count that a rate of low falls below with the chance false_alarm, and the
    upper bound the count that a rate of high exceeds with that chance.
    """
    lower = int(stats.binom.ppf(false_alarm, count, low)) if low > 0 else 0
    upper = int(stats.binom.isf(false_alarm, count, min(high, 1.0))) if high > 0 else 0
    return lower, upper


def error_verdict(errors, soft, points, order, factor=JUDGE_FACTOR, block=JUDGE_BLOCK):
    """Judge decision errors against the symbol error rate that the MER against the sent symbols gives.

    errors: per symbol, True where the decision differs from the sent symbol; soft: the slicer input of
    the same symbols; points: their sent points from sent_points. The Gaussian rate is the mean of the
    rates at the MER of each block of consecutive symbols (the last block takes the remainder), and
    the count of errors must lie between the binomial bounds of that rate divided and multiplied by
    factor. Returns a dict with 'passed', 'errors', 'symbols', 'rate', 'predicted', 'ratio', 'mer_db'
    (of the whole stretch), 'lower' and 'upper'.
    """
    errors = np.asarray(errors, bool)
    points = np.asarray(points, complex)
    soft = np.asarray(soft, complex)
    if np.isnan(points).any():
        raise ValueError("every judged symbol needs a sent point of the order")
    mer = sent_mer_db(soft, points, order)

    # Average the Gaussian rate over the blocks
    parts = np.split(np.arange(errors.size), list(range(block, errors.size - block + 1, block)))
    predicted = sum(part.size * gaussian_ser(sent_mer_db(soft[part], points[part], order), order)
                    for part in parts) / errors.size
    count = int(errors.sum())
    lower, upper = binomial_bounds(errors.size, predicted / factor, predicted * factor)
    rate = count / errors.size
    return {"passed": lower <= count <= upper, "errors": count, "symbols": int(errors.size), "rate": rate,
            "predicted": predicted, "ratio": rate / predicted if predicted > 0 else math.inf if count else 1.0,
            "mer_db": mer, "lower": lower, "upper": upper}


def count_limit(beats, rate, window):
    """Most decision errors allowed in a chunk of beats judged at rate.

    A full window is held to the rate. A shorter chunk may also reach the error count that a correct
    lock, erring at CORRECT_SHARE times the rate, exceeds only with the chance FALSE_ALARM.
    """
    if beats >= window:
        return rate * beats
    correct = rate * CORRECT_SHARE
    errors = 0
    below = (1.0 - correct) ** beats
    total = below
    while 1.0 - total > FALSE_ALARM and errors < beats:
        below *= (beats - errors) / (errors + 1) * correct / (1.0 - correct)
        errors += 1
        total += below
    return max(rate * beats, errors)


def lock_verdict(tx, beats, window=2048, rate=DEFAULT_RATE):
    """Judge every stretch of beats with the lock flag set.

    The decisions of each window of locked beats are compared with the transmitted symbols,
    after the offset and quarter turn found over their own stretch of consecutive locked beats. A stretch is
    judged in full windows, the last one ending with the stretch, and a stretch shorter than a window is
    judged whole against count_limit. Returns a dict with
    'locked' (any lock), 'first_lock' (count of the first locked beat or None), 'false_windows'
    (windows above rate), 'windows', 'worst_rate', 'offset' and 'turns'.
    """
    rx = beat_decisions(beats)
    locked = rx["lock"] == 1
    result = {"locked": bool(locked.any()), "first_lock": None, "false_windows": 0, "windows": 0,
              "worst_rate": 0.0, "offset": None, "turns": None}
    if not locked.any():
        return result
    rows = np.flatnonzero(locked)
    result["first_lock"] = int(rx["count"][rows[0]])
    order = int(rx["order"][rows[0]])

    # Resolve the phase ambiguity once per locked stretch, because a new lock may take another quarter turn
    breaks = np.flatnonzero(np.diff(rows) > 1) + 1
    for stretch in np.split(rows, breaks):
        # Align a short stretch with the beats before it, because a few beats can match the sent
        # symbols by chance at a wrong offset
        span = np.arange(max(0, min(stretch[0], stretch[-1] + 1 - ALIGN_BEATS)), stretch[-1] + 1)
        offset, turns = align(tx, rx["count"][span], rx["i"][span], rx["q"][span], order)
        errors = decision_errors(tx, rx["count"][stretch], rx["i"][stretch], rx["q"][stretch], order, offset,
                                 turns)
        if result["offset"] is None:
            result["offset"], result["turns"] = offset, turns

        # Judge full windows, then the tail within the last window of the stretch
        starts = list(range(0, stretch.size - window + 1, window))
        if stretch.size % window:
            starts.append(max(stretch.size - window, 0))
        for start in starts:
            chunk = errors[start:start + window]
            share = float(chunk.mean())
            result["windows"] += 1
            result["worst_rate"] = max(result["worst_rate"], share)
            if chunk.sum() > count_limit(chunk.size, rate, window):
                result["false_windows"] += 1
    return result
