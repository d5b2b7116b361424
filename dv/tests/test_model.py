"""Model self-checks"""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from hd_model import acq, adapt, carrier, chain, channel, feq, floatchain, front, maxlog, out, qam, signal, slicer, timing  # noqa: E402,E501
from hd_model.params import D_ADAPT, D_CAR, LEVEL_A, TAP_FRAC  # noqa: E402

ORDERS = range(6)


def report(text):
    print(text, flush=True)


# Gray map

@pytest.mark.parametrize("order", ORDERS)
def test_gray_round_trip(order):
    rng = np.random.default_rng(100 + order)
    bits, re, im = qam.random_symbols(4000, order, rng)
    back = qam.demap(re, im, order)
    report(f"order {order}: {len(bits)} symbols mapped and demapped")
    assert np.array_equal(back, bits)


@pytest.mark.parametrize("order", ORDERS)
def test_gray_adjacent_levels_differ_in_one_bit(order):
    count = qam.num_levels(order)
    labels = qam.gray(np.arange(count))
    diff = labels[1:] ^ labels[:-1]
    popcount = np.array([bin(int(d)).count("1") for d in diff])
    report(f"order {order}: {count} levels, popcounts {set(popcount.tolist())}")
    assert np.all(popcount == 1)
    assert len(set(labels.tolist())) == count
    assert np.array_equal(qam.gray_inverse(labels), np.arange(count))


@pytest.mark.parametrize("order", ORDERS)
def test_level_values(order):
    values = qam.level_values(order)
    count = qam.num_levels(order)
    assert values[0] == -(count - 1) * LEVEL_A[order]
    assert np.all(np.diff(values) == 2 * LEVEL_A[order])
    energy = qam.mean_energy(order)
    report(f"order {order}: mean energy {energy:.0f}")
    assert abs(np.log2(energy) - 22) < 0.1


def test_bit_order_msb_first():
    # I index 1 of QPSK is the positive level, label 1, so b0 = 1
    bits = qam.indices_to_bits(np.array([1]), np.array([0]), 0)
    assert bits.tolist() == [[1, 0]]
    # 16-QAM I index 2 has label 3, b0 b1 = 1 1; Q index 1 has label 1, b2 b3 = 0 1
    bits = qam.indices_to_bits(np.array([2]), np.array([1]), 1)
    assert bits.tolist() == [[1, 1, 0, 1]]


@pytest.mark.parametrize("order", ORDERS)
def test_decision_ties_and_clamp(order):
    a = LEVEL_A[order]
    count = qam.num_levels(order)
    values = qam.level_values(order)
    midpoints = values[:-1] + a
    assert np.array_equal(qam.decide_index(midpoints, order), np.arange(1, count))
    assert np.array_equal(qam.decide_index(midpoints - 1, order), np.arange(0, count - 1))
    assert qam.decide_index(-40000, order) == 0
    assert qam.decide_index(40000, order) == count - 1


# Max-log brute force

@pytest.mark.parametrize("order", ORDERS)
def test_maxlog_axis_equals_2d(order):
    rng = np.random.default_rng(200 + order)
    count = 300 if order < 5 else 60
    re = rng.integers(-32768, 32768, count)
    im = rng.integers(-32768, 32768, count)
    per_axis = maxlog.metric(re, im, order)
    full = maxlog.metric_2d(re, im, order)
    report(f"order {order}: {count} points, per-axis and 2-D search compared")
    assert np.array_equal(per_axis, full)


@pytest.mark.parametrize("order", ORDERS)
def test_maxlog_sign_is_hard_decision(order):
    rng = np.random.default_rng(300 + order)
    re = rng.integers(-32768, 32768, 2000)
    im = rng.integers(-32768, 32768, 2000)
    raw = maxlog.metric(re, im, order)
    bits = qam.demap(re, im, order)
    nonzero = raw != 0
    assert np.all((raw[nonzero] > 0) == (bits[nonzero] == 0))


# Restart initialization

def random_taps(rng, npath=4, ntaps=64, scale=1 << 14):
    re = rng.integers(-scale, scale, (npath, ntaps))
    im = rng.integers(-scale, scale, (npath, ntaps))
    return re + 1j * im


def test_init_center():
    rng = np.random.default_rng(1)
    taps = random_taps(rng)
    out = adapt.init_taps(taps, "center", 20)
    expected = np.zeros((4, 64), complex)
    expected[0, 20] = expected[3, 20] = 1 << TAP_FRAC
    report(f"INIT_CENTER applied mode {out['mode']}")
    assert np.array_equal(out["taps"], expected)
    assert not out["sat"].any()


def test_init_small_build_is_center():
    rng = np.random.default_rng(2)
    taps = random_taps(rng, 1, 32)
    for mode in range(4):
        out = adapt.init_taps(taps, mode, 7, "small")
        expected = np.zeros((1, 32), complex)
        expected[0, 7] = 1 << TAP_FRAC
        assert out["mode"] == adapt.INIT_CENTER
        assert np.array_equal(out["taps"], expected)


@pytest.mark.parametrize("mode", ["keep_h", "keep_v"])
def test_init_keep_reflection(mode):
    rng = np.random.default_rng(3)
    taps = random_taps(rng)
    center = 25
    out = adapt.init_taps(taps, mode, center)["taps"]
    if mode == "keep_h":
        kept, direct, cross, direct_src, cross_src = (0, 1), 3, 2, 0, 1
    else:
        kept, direct, cross, direct_src, cross_src = (2, 3), 0, 1, 3, 2
    for path in kept:
        assert np.array_equal(out[path], taps[path])
    for k in range(64):
        source = 2 * center - k
        if 0 <= source < 64:
            assert out[direct, k] == np.conj(taps[direct_src, source])
            assert out[cross, k] == -np.conj(taps[cross_src, source])
        else:
            assert out[direct, k] == 0 and out[cross, k] == 0
    report(f"{mode}: reflection about {center} checked tap by tap")


def test_init_saturation():
    taps = np.zeros((4, 64), complex)
    taps[0, 10] = 5 - 1j * (1 << 17)
    taps[1, 12] = -(1 << 17) + 3j
    out = adapt.init_taps(taps, "keep_h", 10)
    assert out["taps"][3, 10] == 5 + 1j * ((1 << 17) - 1)
    assert out["taps"][2, 8] == ((1 << 17) - 1) + 3j
    assert out["sat"].tolist() == [False, False, True, True]


def test_init_auto_picks_larger_row():
    rng = np.random.default_rng(4)
    taps = random_taps(rng, scale=1 << 8)
    taps[1, 30] = 30000
    assert adapt.init_taps(taps, "auto", 30)["mode"] == adapt.INIT_KEEP_V
    taps[0, 30] = 31000
    assert adapt.init_taps(taps, "auto", 30)["mode"] == adapt.INIT_KEEP_H


def unitary_section(rng):
    a = rng.normal(size=2) @ [1, 1j]
    b = rng.normal(size=2) @ [1, 1j]
    norm = np.sqrt(abs(a) ** 2 + abs(b) ** 2)
    a, b = a / norm, b / norm
    return np.array([[a, b], [-np.conj(b), np.conj(a)]])


def paraunitary_channel(rng, sections):
    """Jones matrix polynomial J[k] (2x2 per lag, lags -sections..sections) of a lossless channel."""
    lags = 2 * sections + 1
    channel = np.zeros((lags, 2, 2), complex)
    channel[sections] = unitary_section(rng)
    for _ in range(sections):
        # Delay diag(z, z^-1) then a rotation keeps the [[A, B], [-B~, A~]] form
        shifted = np.zeros_like(channel)
        shifted[:-1, 0, :] = channel[1:, 0, :]
        shifted[1:, 1, :] = channel[:-1, 1, :]
        rotation = unitary_section(rng)
        channel = np.einsum("ij,kjl->kil", rotation, shifted)
    return channel


def butterfly_response(taps, channel, center):
    """Combined response W(z) J(z) as lags x 2 x 2, lag 0 at index center + offset."""
    ntaps = taps.shape[1]
    offset = (channel.shape[0] - 1) // 2
    w = np.zeros((ntaps, 2, 2), complex)
    w[:, 0, 0], w[:, 0, 1], w[:, 1, 0], w[:, 1, 1] = taps[0], taps[1], taps[2], taps[3]
    total = np.zeros((ntaps + channel.shape[0] - 1, 2, 2), complex)
    for k in range(ntaps):
        for m in range(channel.shape[0]):
            total[k + m] += w[k] @ channel[m]
    return total, center + offset


@pytest.mark.parametrize("seed", range(5))
def test_init_keep_v_on_converged_v_row(seed):
    rng = np.random.default_rng(50 + seed)
    center = 31
    sections = 3
    channel = paraunitary_channel(rng, sections)
    lags = channel.shape[0]

    # Ideal equalizer is the para-conjugate W[c + j] = J[-j]^H, integer taps
    ideal = np.zeros((64, 2, 2), complex)
    for m in range(lags):
        lag = m - sections
        ideal[center - lag] = channel[m].conj().T
    scale = 1 << TAP_FRAC
    taps = np.zeros((4, 64), complex)
    taps[2] = np.round(ideal[:, 1, 0].real * scale) + 1j * np.round(ideal[:, 1, 0].imag * scale)
    taps[3] = np.round(ideal[:, 1, 1].real * scale) + 1j * np.round(ideal[:, 1, 1].imag * scale)
    taps[0] = random_taps(rng, 1)[0]
    taps[1] = random_taps(rng, 1)[0]

    out = adapt.init_taps(taps, "keep_v", center)["taps"] / scale
    response, zero = butterfly_response(out, channel, center)
    target = np.zeros_like(response)
    target[zero] = np.eye(2)
    error = np.max(np.abs(response - target))
    report(f"seed {seed}: KEEP_V response error from identity {error:.2e}")
    assert error < 4 * lags / scale


def test_init_auto_weighs_both_outputs():
    # Row H alone leans to its own input, but both rows together take more from input V
    taps = np.zeros((4, 64), complex)
    taps[0, 30] = 1000
    taps[1, 30] = 800
    taps[2, 30] = 100
    taps[3, 30] = 2000
    assert adapt.init_taps(taps, "auto", 30)["mode"] == adapt.INIT_KEEP_V
    taps[2, 30] = 2000
    assert adapt.init_taps(taps, "auto", 30)["mode"] == adapt.INIT_KEEP_H


def test_init_auto_tie_keeps_h():
    taps = np.zeros((4, 64), complex)
    taps[0, 5] = 100
    taps[1, 9] = 100j
    assert adapt.init_taps(taps, "auto", 5)["mode"] == adapt.INIT_KEEP_H


# Slicer against the brute-force max-log


def edge_inputs(order):
    values = qam.level_values(order)
    a = LEVEL_A[order]
    points = [values, values + a, values + a - 1, values - a, values - a + 1, values + 1, values - 1]
    extremes = np.array([-32768, -32767, -10000, -1, 0, 1, 10000, 32766, 32767])
    return np.unique(np.clip(np.concatenate(points + [extremes]), -32768, 32767))


@pytest.mark.parametrize("order", ORDERS)
def test_slicer_decision_exhaustive(order):
    y = np.arange(-32768, 32768)
    index, level, err = slicer.decide_axis(y, np.full(y.size, order))
    expected = qam.decide_index(y, order)
    report(f"order {order}: reciprocal decision checked on every 16-bit input")
    assert np.array_equal(index, expected)
    assert np.array_equal(level, qam.index_to_value(expected, order))
    assert np.array_equal(err, y - level)


@pytest.mark.parametrize("order", ORDERS)
def test_slicer_llr_equals_brute_force(order):
    rng = np.random.default_rng(400 + order)
    edges = edge_inputs(order)
    grid_re, grid_im = np.meshgrid(edges, edges[::3])
    count = 3000
    re = np.concatenate([grid_re.ravel(), rng.integers(-32768, 32768, count),
                         np.rint(rng.normal(0, 1500, count)).astype(np.int64)])
    im = np.concatenate([grid_im.ravel(), rng.integers(-32768, 32768, count),
                         np.rint(rng.normal(0, 1500, count)).astype(np.int64)])
    re = np.clip(re, -32768, 32767)
    im = np.clip(im, -32768, 32767)
    mismatches = 0
    for scale in (0, 1, 4096, 9000, 65535):
        scales = [0] * 6
        scales[order] = scale
        result = slicer.run(re, im, order, scales)
        expected, expected_sat = maxlog.llr(re, im, order, scale)
        mismatches += int(np.sum(np.any(result["llr"] != expected, axis=1)))
        mismatches += int(np.sum(result["sat"] != expected_sat))
        raw = maxlog.metric(re, im, order)
        m = 2 * (order + 1)
        assert np.array_equal(result["metric"][:, :m], np.abs(raw))
        assert np.all(result["metric"] >= 0) and np.all(result["metric"] < (1 << 28))
    report(f"order {order}: {re.size} symbols x 5 scales, {mismatches} mismatches")
    assert mismatches == 0


@pytest.mark.parametrize("order", ORDERS)
def test_slicer_llr_sign_and_unused(order):
    rng = np.random.default_rng(500 + order)
    re = rng.integers(-32768, 32768, 5000)
    im = rng.integers(-32768, 32768, 5000)
    result = slicer.run(re, im, order, [3000] * 6)
    bits = qam.demap(re, im, order)
    m = 2 * (order + 1)
    llr = result["llr"]
    assert np.all(llr[:, m:] == 0)
    assert np.all(np.abs(llr[:, :m]) >= 1) and np.all(np.abs(llr[:, :m]) <= 31)
    assert np.array_equal(llr[:, :m] > 0, bits == 0)


def test_slicer_effective_order():
    result = slicer.run([100], [200], 7, [4096] * 6, "large")
    assert result["order"][0] == 5
    result = slicer.run([100], [200], 5, [4096] * 6, "small")
    assert result["order"][0] == 4
    assert np.all(result["llr"][0, 10:] == 0)


def test_slicer_default_scale_on_level():
    # 4096 gives 8 for QPSK and 6 on the least reliable bits of the other orders
    for order in ORDERS:
        values = qam.level_values(order)
        result = slicer.run(values, values, order, [4096] * 6)
        m = order + 1
        least = np.abs(result["llr"][:, m - 1]).min()
        report(f"order {order}: smallest |LLR| on a level {least}")
        assert least == (8 if order == 0 else 6)


def test_tdata_tuser_packing():
    rng = np.random.default_rng(7)
    llr = rng.integers(-31, 32, (50, 12))
    words = out.pack_tdata(llr)
    assert all(out.unpack_tdata(w) == list(row) for w, row in zip(words, llr))
    tuser = out.pack_tuser([0xFFFFFFFF, 5], [5, 2], [1, 0], [0, 1])
    assert tuser[0] == (0xFFFFFFFF | (5 << 32) | (1 << 35))
    assert out.unpack_tuser(tuser[1]) == {"count": 5, "order": 2, "lock": 0, "gap": 1}
    assert max(tuser) < (1 << 37)


# Equalizer filter

def random_stream(rng, count, scale=3000):
    return rng.integers(-scale, scale, (2, count)), rng.integers(-scale, scale, (2, count))


@pytest.mark.parametrize("position", [0, 1, 32, 63])
def test_feq_single_tap(position):
    rng = np.random.default_rng(8)
    count = 400
    hs_re, hs_im = random_stream(rng, count)
    last = np.arange(count) % 2
    taps = np.zeros((4, 64), complex)
    taps[0, position] = taps[3, position] = 1 << TAP_FRAC
    result = feq.run(hs_re, hs_im, last, taps)
    nsym = count // 2
    for pol in range(2):
        stream = hs_re[pol] + 1j * hs_im[pol]
        index = 2 * np.arange(nsym) + 1 - position
        ok = index >= 0
        assert np.array_equal(result["y"][pol][ok], stream[index[ok]])
    report(f"tap at {position}: output equals x(n - {position}/2)")


def test_feq_against_direct_sum():
    rng = np.random.default_rng(9)
    count = 300
    hs_re, hs_im = random_stream(rng, count, 32768)
    last = np.arange(count) % 2
    taps = rng.integers(-(1 << 17), 1 << 17, (4, 64)) + 1j * rng.integers(-(1 << 17), 1 << 17, (4, 64))
    bank = rng.random((4, 16)) < 0.8
    result = feq.run(hs_re, hs_im, last, taps, bank)
    stream = hs_re + 1j * hs_im
    saturated = 0
    for n in range(count // 2):
        for pol in range(2):
            total_re = 1 << 14
            total_im = 1 << 14
            for path in (2 * pol, 2 * pol + 1):
                source = path % 2
                for k in range(64):
                    if not bank[path, k // 4]:
                        continue
                    x = stream[source, 2 * n + 1 - k] if 2 * n + 1 - k >= 0 else 0
                    w = taps[path, k]
                    total_re += int(w.real) * int(x.real) - int(w.imag) * int(x.imag)
                    total_im += int(w.real) * int(x.imag) + int(w.imag) * int(x.real)
            y_re = min(max(total_re >> 15, -32768), 32767)
            y_im = min(max(total_im >> 15, -32768), 32767)
            saturated += (y_re != total_re >> 15) or (y_im != total_im >> 15)
            assert result["y_re"][pol, n] == y_re and result["y_im"][pol, n] == y_im
            assert result["sat"][pol, n] == ((y_re != total_re >> 15) or (y_im != total_im >> 15))
    report(f"direct sum agrees, {saturated} saturated outputs among them")
    assert saturated > 0


def test_feq_rounding_ties_up():
    hs_re = np.array([[0, 1, 0, -1, 0, 3]])
    hs_im = np.zeros((1, 6), np.int64)
    taps = np.zeros((1, 32), complex)
    taps[0, 0] = 1 << 14
    result = feq.run(hs_re, hs_im, [0, 1, 0, 1, 0, 1], taps, None, "small")
    # 0.5 -> 1, -0.5 -> 0, 1.5 -> 2
    assert result["y_re"][0].tolist() == [1, 0, 2]


def test_feq_slot_timing():
    hs = np.zeros((2, 6), np.int64)
    taps = np.zeros((4, 64), complex)
    result = feq.run(hs, hs, [0, 1, 0, 1, 0, 1], taps, strobe_cycle=[40, 44, 48, 52, 57, 61])
    assert result["slot_start"].tolist() == [46, 54, 63]
    assert result["valid_cycle"].tolist() == [60, 68, 77]


# Front end

def test_front_pass_through():
    rng = np.random.default_rng(10)
    # Keep |x|^2 below the 26-bit power limit so no flag is expected
    re = rng.integers(-5000, 5000, 500)
    im = rng.integers(-5000, 5000, 500)
    valid = rng.random(500) < 0.9
    result = front.run(re, im, valid, {})
    assert np.array_equal(result["y_re"], np.where(valid, re, 0))
    assert np.array_equal(result["y_im"], np.where(valid, im, 0))
    assert np.array_equal(result["in_gap"], ~valid)
    assert not result["sat_dc"].any() and not result["sat_agc"].any()


def test_front_log2_approx():
    values = np.unique(np.logspace(0, np.log2((1 << 26) - 1), 400, base=2).astype(np.int64))
    approx = np.array([front.log2_approx(v) for v in values]) / 4096
    error = np.abs(approx - np.log2(values)).max()
    report(f"piecewise-linear log2 error {error:.4f}")
    assert error < 0.09
    assert front.log2_approx(1 << 22) == 22 * 4096
    assert front.log2_approx(3 << 20) == 21 * 4096 + 2048


def test_front_loops_converge():
    rng = np.random.default_rng(11)
    count = 40000
    noise = rng.normal(size=count) + 1j * rng.normal(size=count)
    # IQ imbalance: Q gain 1.1 and 0.05 rad skew, plus DC, at about half the target power
    i_axis = noise.real * 700 + 300
    q_axis = 1.1 * (noise.imag * np.cos(0.05) + noise.real * np.sin(0.05)) * 700 - 200
    # DC time constant 2^10 and AGC step 2^-12, in the offset codes of the register fields
    cfg = {"dc_en": 1, "dc_shift": 4, "iq_en": 1, "iq_step": 8, "agc_en": 1, "agc_win": 8,
           "agc_step": 8, "agc_target": 1 << 22}
    result = front.run(np.rint(i_axis), np.rint(q_axis), np.ones(count, bool), cfg)
    tail = slice(count - 10000, count)
    y = result["y_re"][tail] + 1j * result["y_im"][tail]
    power = np.mean(np.abs(y) ** 2)
    ratio = np.mean(y.real ** 2) / np.mean(y.imag ** 2)
    corr = np.mean(y.real * y.imag) / np.sqrt(np.mean(y.real ** 2) * np.mean(y.imag ** 2))
    dc = abs(np.mean(y))
    report(f"front loops: power {power / 2**22:.3f} x target, axis ratio {ratio:.3f}, corr {corr:.3f}, "
           f"dc {dc:.1f}, gain code {result['agc_gain'][-1]}")
    assert abs(10 * np.log10(power / 2 ** 22)) < 0.5
    assert abs(ratio - 1) < 0.05 and abs(corr) < 0.03 and dc < 60


# Timing recovery

def test_farrow_properties():
    rng = np.random.default_rng(12)
    for _ in range(2000):
        v = [int(x) for x in rng.integers(-8000, 8000, 4)]
        assert timing.farrow(*v, 0) == (v[1], False)
    # A cubic is reproduced to within rounding
    coeff = rng.normal(size=4) * [1000, 800, 300, 100]
    worst = 0.0
    for mu in range(0, 65536, 997):
        t = np.array([-1, 0, 1, 2], float)
        values = [int(round(np.polyval(coeff, x))) for x in t]
        got, _ = timing.farrow(*values, mu)
        exact = np.polyval(coeff, mu / 65536)
        worst = max(worst, abs(got - exact))
    report(f"Farrow on a cubic: worst error {worst:.2f} LSB")
    assert worst < 3

    # Full-range samples stay within the guard-bit rounding of the exact Lagrange value
    worst = 0.0
    for _ in range(5000):
        vm1, v0, v1, v2 = (int(x) for x in rng.integers(-32768, 32768, 4))
        mu = int(rng.integers(0, 65536))
        got, saturated = timing.farrow(vm1, v0, v1, v2, mu)
        if saturated:
            continue
        m = mu / 65536
        c1 = -2 * vm1 - 3 * v0 + 6 * v1 - v2
        c2 = 3 * vm1 - 6 * v0 + 3 * v1
        c3 = -vm1 + 3 * v0 - 3 * v1 + v2
        worst = max(worst, abs(got - (v0 + m * (c1 + m * (c2 + m * c3)) / 6)))
    report(f"Farrow on full-range samples: worst error {worst:.2f} LSB")
    assert worst < 0.75


def test_timing_open_loop_grid():
    rng = np.random.default_rng(13)
    count = 600
    x_re = rng.integers(-3000, 3000, (2, count))
    x_im = rng.integers(-3000, 3000, (2, count))
    result = timing.run(x_re, x_im, {"inc": 1 << 30})
    assert result["wrap_sample"][0] == 35
    assert np.all(np.diff(result["wrap_sample"]) == 4) and np.all(result["mu"] == 0)
    base = result["wrap_sample"] + 1
    assert np.array_equal(result["z_re"], x_re[:, base])
    assert np.array_equal(result["strobe_cycle"], result["wrap_sample"] + 18)
    assert result["last"][:4].tolist() == [0, 1, 0, 1]


def test_timing_fraction_matches_residue():
    rng = np.random.default_rng(14)
    count = 3000
    x = rng.integers(-3000, 3000, (1, count))
    inc = 1234567891
    result = timing.run(x, x, {"inc": inc}, "small")
    residues = []
    accumulator = 0
    for n in range(32, count):
        total = accumulator + inc
        accumulator = total % (1 << 32)
        if total >= (1 << 32):
            residues.append(accumulator)
    residues = np.array(residues[: result["mu"].size], float)
    exact = residues / inc * 65536
    worst = np.abs(result["mu"] - exact).max()
    report(f"{result['mu'].size} wraps, mu error at most {worst:.2f} / 65536")
    assert worst < 4


def test_timing_loop_delays():
    rng = np.random.default_rng(15)
    count = 2000
    x_re = rng.integers(-3000, 3000, (2, count))
    x_im = rng.integers(-3000, 3000, (2, count))
    cfg = {"inc": 1 << 30, "loop_en": 1, "kp": (3, 10), "ki": (5, 12)}
    result = timing.run(x_re, x_im, cfg)
    cycles = [c for c, _ in result["error"]]
    integ_changes = np.flatnonzero(np.diff(result["integ"])) + 1
    u_changes = np.flatnonzero(np.diff(result["u"])) + 1
    assert set(integ_changes.tolist()) <= {c + 8 for c in cycles}
    assert set(u_changes.tolist()) <= {c + 9 for c in cycles}
    assert len(integ_changes) > len(cycles) // 2
    assert result["integ"][-1] == result["integ"][integ_changes[-1]] != 0
    first = cycles[0]
    expected = ((5 * result["error"][0][1] * 256) >> 12)
    assert result["integ"][first + 8] == expected and result["integ"][first + 7] == 0
    report(f"{len(cycles)} loop updates, integ at strobe + 8 and u at strobe + 9")


# Carrier recovery

def test_sine_table():
    table = np.array(carrier.TABLE)
    assert table.size == 1024 and table[0] == 50 and table[-1] == 65535
    for phi in range(0, 1 << 24, 4099):
        c, s = carrier.cos_sin(phi)
        angle = 2 * np.pi * ((phi >> 12) + 0.5) / 4096
        assert abs(c - 65535 * np.cos(angle)) <= 0.5 and abs(s - 65535 * np.sin(angle)) <= 0.5


def test_carrier_open_loop_rotation():
    rng = np.random.default_rng(16)
    y = rng.integers(-3000, 3000, (2, 300)) + 1j * rng.integers(-3000, 3000, (2, 300))
    freq = 12345
    result = carrier.run(y.real, y.imag, {"carrier": {"freq_init": freq}, "slicer": {"order": 3}})
    phi = (freq * (np.arange(300) + 1)) % (1 << 24)
    assert np.array_equal(result["phi"][0], phi)
    angle = 2 * np.pi * ((phi >> 12) + 0.5) / 4096
    expected = y * np.exp(1j * angle) * 65535 / 65536
    worst = np.abs(result["z_re"] + 1j * result["z_im"] - expected).max()
    report(f"open-loop rotator error {worst:.2f} LSB")
    assert worst < 1.2


def test_carrier_delay_is_d_car_symbols():
    rng = np.random.default_rng(17)
    bits, symbols = signal.random_qam(200, 0, rng)
    y = np.rint(symbols * 2048)
    cfg = {"carrier": {"loop_en": 1, "kp": (1, 2), "ki": (0, 0)}, "slicer": {"order": 0}}
    base = carrier.run(y.real[None], y.imag[None], cfg, build="small")
    bumped = y.copy()
    bumped[50] *= np.exp(0.3j)
    moved = carrier.run(np.rint(bumped.real)[None], np.rint(bumped.imag)[None], cfg, build="small")
    differ = np.flatnonzero(base["phi"][0] != moved["phi"][0])
    report(f"phase first differs at symbol {differ[0]}")
    assert differ[0] == 50 + D_CAR


def test_carrier_tag_reloads_integrator():
    y = np.full((1, 40), 1448.0) + 1448j
    cfg = {"carrier": {"freq_init": 100}, "slicer": {"order": 0}}
    result = carrier.run(y.real, y.imag, cfg, commits={20: {"carrier": {"freq_init": -300}, "slicer": {"order": 1}}},
                         build="small")
    assert np.all(result["freq"][0, :20] == 100) and np.all(result["freq"][0, 20:] == -300)
    assert np.all(result["order"][:20] == 0) and np.all(result["order"][20:] == 1)


def test_carrier_commit_keeps_tracked_frequency():
    rng = np.random.default_rng(19)
    _, symbols = signal.random_qam(600, 0, rng)
    y = symbols * 2048 * np.exp(2j * np.pi * 0.001 * np.arange(600))
    cfg = {"carrier": {"loop_en": 1, "kp": (1, 0), "ki": (1, 8), "freq_init": 0}, "slicer": {"order": 0}}
    same = {"carrier": {"loop_en": 1, "kp": (1, 0), "ki": (1, 8), "freq_init": 0}, "slicer": {"order": 1}}
    moved = {"carrier": {"loop_en": 1, "kp": (1, 0), "ki": (1, 8), "freq_init": 77}, "slicer": {"order": 0}}
    kept = carrier.run(np.rint(y.real)[None], np.rint(y.imag)[None], cfg, commits={400: same}, build="small")
    reloaded = carrier.run(np.rint(y.real)[None], np.rint(y.imag)[None], cfg, commits={400: moved}, build="small")
    report(f"frequency before the commit {kept['freq'][0, 399]}, after {kept['freq'][0, 400]}, "
           f"reloaded {reloaded['freq'][0, 400]}")
    assert abs(kept["freq"][0, 399]) > 1000
    assert abs(kept["freq"][0, 400] - kept["freq"][0, 399]) < 100
    # The reload starts from freq_init and adds the integral step of the detector output six symbols back
    step = (int(reloaded["pd"][0, 394]) * 256) >> 8
    assert reloaded["freq"][0, 400] == (77 * 256 + step) >> 8


def test_carrier_loop_locks_static_phase():
    rng = np.random.default_rng(18)
    bits, symbols = signal.random_qam(3000, 0, rng)
    y = symbols * 2048 * np.exp(0.3j)
    cfg = {"carrier": {"loop_en": 1, "kp": (1, 0), "ki": (1, 8)}, "slicer": {"order": 0}}
    result = carrier.run(np.rint(y.real)[None], np.rint(y.imag)[None], cfg, build="small")
    z = result["z_re"][0, 2000:] + 1j * result["z_im"][0, 2000:]
    d = result["d_re"][0, 2000:] + 1j * result["d_im"][0, 2000:]
    mer = 10 * np.log10(np.mean(np.abs(d) ** 2) / max(np.mean(np.abs(z - d) ** 2), 1e-9))
    report(f"QPSK with 0.3 rad offset, MER after 2000 symbols {mer:.1f} dB")
    assert mer > 30


# Whole chain

RATE = 60e6


def clean_input(order, nsym, delay, seed, freq=0.0):
    rng = np.random.default_rng(seed)
    count = nsym * 8 - 200
    re, im = [], []
    for _ in range(2):
        _, symbols = signal.random_qam(nsym, order, rng)
        wave = signal.qam_waveform(symbols, RATE, count, delay=delay, freq=freq)
        part_re, part_im = signal.quantize(wave)
        re.append(part_re)
        im.append(part_im)
    return np.array(re), np.array(im), np.ones((2, count), bool)


def centre_taps(center=32, ntaps=64, npath=4):
    taps = np.zeros((npath, ntaps), complex)
    taps[0, center] = 1 << TAP_FRAC
    taps[npath - 1, center] = 1 << TAP_FRAC
    return taps


def base_cfg(order, loop=0):
    return {
        "timing": {"inc": signal.timing_increment(RATE), "loop_en": loop, "kp": (1, 0), "ki": (1, 8)},
        "slicer": {"order": order, "llr_scale": [4096] * 6},
        "carrier": {"loop_en": 0, "freq_init": 0},
    }


def mer_db(z, d):
    return 10 * np.log10(np.mean(np.abs(d) ** 2) / max(np.mean(np.abs(z - d) ** 2), 1e-9))


@pytest.fixture(scope="module")
def aligned_input():
    # Front delay 11 plus the first wrap at sample 35 puts every strobe on a symbol instant at 5/8
    return clean_input(2, 800, 0.625, 20)


def test_chain_clean_signal(aligned_input):
    re, im, valid = aligned_input
    result = chain.run(re, im, valid, base_cfg(2), centre_taps())
    loop = result["carrier"]
    # Skip the symbols filtered while the line still fills with zeros
    ok = np.arange(loop["z_re"].shape[1]) >= 32
    for pol in range(2):
        z = loop["z_re"][pol][ok] + 1j * loop["z_im"][pol][ok]
        d = loop["d_re"][pol][ok] + 1j * loop["d_im"][pol][ok]
        mer = mer_db(z, d)
        report(f"pol {pol}: {ok.sum()} symbols, MER {mer:.1f} dB")
        assert mer > 45
    user = [out.unpack_tuser(w) for w in result["tuser"][0]]
    assert [u["count"] for u in user] == list(range(len(user)))
    assert all(u["order"] == 2 and u["gap"] == 0 for u in user)
    assert len(result["tdata"][1]) == len(user)


def test_chain_commit_switches_at_symbol(aligned_input):
    re, im, valid = aligned_input
    actions = [("commit", 300, {"slicer": {"order": 0}, "timing": {"inc": (1 << 30) + 5000},
                                "front": {"iq_en": 1, "iq_ovr": 1, "iq_gain_ovr": 3000}})]
    result = chain.run(re, im, valid, base_cfg(2), centre_taps(), actions)
    orders = [out.unpack_tuser(w)["order"] for w in result["tuser"][0]]
    assert orders[:300] == [2] * 300 and set(orders[300:]) == {0}
    fields = [out.unpack_tdata(w) for w in result["tdata"][0][295:305]]
    assert all(all(v != 0 for v in row[:6]) and all(v == 0 for v in row[6:]) for row in fields[:5])
    assert all(all(v != 0 for v in row[:2]) and all(v == 0 for v in row[2:]) for row in fields[5:])
    switch = result["switch_cycle"][300]
    assert switch == result["slot_start"][300] + 1
    inc_total = result["timing"]["inc_total"]
    assert inc_total[switch] == 1 << 30 and inc_total[switch + 1] == (1 << 30) + 5000
    plain = front.run(re[0], im[0], valid[0], {})
    changed = np.flatnonzero(plain["y_im"] != result["front"][0]["y_im"])
    assert changed[0] == switch - 1
    report(f"commit at symbol 300: slicer switched there, timing increment in cycle {switch + 1}, "
           f"front end from sample {changed[0]}")


def test_chain_restart_center(aligned_input):
    re, im, valid = aligned_input
    rng = np.random.default_rng(21)
    start = rng.integers(-2000, 2000, (4, 64)) + 1j * rng.integers(-2000, 2000, (4, 64))
    cfg = base_cfg(2)
    cfg["adapt"] = {"init_mode": 0, "center": 30}
    result = chain.run(re, im, valid, cfg, start, [("restart", 200)])
    tim = result["timing"]
    before = feq.run(tim["z_re"], tim["z_im"], tim["last"], start)
    after = feq.run(tim["z_re"], tim["z_im"], tim["last"], centre_taps(30))
    y = result["feq"]["y"]
    assert np.array_equal(y[:, :200], before["y"][:, :200])
    assert np.array_equal(y[:, 200:], after["y"][:, 200:])
    assert result["restarts"][0][1] == adapt.INIT_CENTER
    report("restart with ACTION_COUNT 200: new taps from symbol 200 on")


def test_chain_restart_auto_compares_in_every_slot(aligned_input):
    # The pass balance is kept whatever mode is committed, so INIT_AUTO committed in the slot of the
    # restart finds it as current as one committed long before. Before the first pass has ended
    # (slots 0 to 63) there is no balance and H is kept.
    re, im, valid = aligned_input
    start = centre_taps(30)
    start[0, 30] = 1000
    start[1, 30] = 30000
    cfg = base_cfg(2)
    cfg["adapt"] = {"init_mode": 0, "center": 30}
    auto = {"adapt": {"init_mode": adapt.INIT_AUTO, "center": 30}}
    early = chain.run(re, im, valid, cfg, start, [("commit", 101, auto), ("restart", 102)])
    late = chain.run(re, im, valid, cfg, start, [("commit", 100, auto), ("restart", 103)])
    first = chain.run(re, im, valid, dict(cfg, adapt=auto["adapt"]), start, [("restart", 1)])
    report(f"restart in the commit slot: {early['restarts'][0][1]}, two slots later: {late['restarts'][0][1]}, "
           f"in slot 0: {first['restarts'][0][1]}")
    assert early["restarts"][0][1] == late["restarts"][0][1] == adapt.INIT_KEEP_V
    assert first["restarts"][0][1] == adapt.INIT_KEEP_H

    # A restart in slot 63 still has no balance, one in slot 64 has that of slots 0 to 63
    edge = [chain.run(re, im, valid, dict(cfg, adapt=auto["adapt"]), start, [("restart", count)])
            for count in (64, 65)]
    report(f"restart in slot 63: {edge[0]['restarts'][0][1]}, in slot 64: {edge[1]['restarts'][0][1]}")
    assert edge[0]["restarts"][0][1] == adapt.INIT_KEEP_H and edge[1]["restarts"][0][1] == adapt.INIT_KEEP_V


@pytest.mark.parametrize("freq_init", [0, 23456])
def test_float_and_bit_true_agree(aligned_input, freq_init):
    re, im, valid = aligned_input
    cfg = base_cfg(2)
    # Target the input power so the AGC settles near unit gain
    target = int(np.mean(re[0].astype(float) ** 2 + im[0].astype(float) ** 2))
    cfg["front"] = {"dc_en": 1, "dc_shift": 15, "agc_en": 1, "agc_win": 6, "agc_step": 11,
                    "agc_target": target}
    cfg["carrier"] = {"loop_en": 0, "freq_init": freq_init}
    taps = centre_taps()
    taps[1, 34] = 90 - 40j
    taps[2, 28] = -30 + 70j
    bit = chain.run(re, im, valid, cfg, taps)
    ref = floatchain.run(re, im, valid, cfg, taps)
    assert np.array_equal(bit["timing"]["strobe_cycle"], ref["timing"]["strobe_cycle"])
    front_bit = bit["front"][0]["y_re"] + 1j * bit["front"][0]["y_im"]
    front_error = np.abs(front_bit - ref["front"][0]).max()
    ok = np.ones(bit["carrier"]["z_re"].shape[1], bool)
    z_bit = bit["carrier"]["z_re"] + 1j * bit["carrier"]["z_im"]
    z_error = np.abs(z_bit[:, ok] - ref["z"][:, ok]).max()
    report(f"freq_init {freq_init}: front error {front_error:.2f} LSB, symbol error {z_error:.2f} LSB")

    # Bound the front end by the gain-code step (2^-11 of a sample up to 8192) plus rounding, and the
    # symbol path by that plus the equalizer and rotator rounding, 8 LSB of an RMS of 2048
    assert front_error < 4.5
    assert z_error < 8
    if freq_init:
        return

    # A stationary constellation also gives the same MER and LLRs once the AGC has settled
    ok[:100] = False
    mer_bit = [mer_db(z_bit[p, ok], bit["carrier"]["d_re"][p, ok] + 1j * bit["carrier"]["d_im"][p, ok])
               for p in range(2)]
    mer_float = [mer_db(ref["z"][p, ok], ref["d"][p, ok]) for p in range(2)]
    report(f"MER bit-true {mer_bit[0]:.1f}/{mer_bit[1]:.1f} dB, float {mer_float[0]:.1f}/{mer_float[1]:.1f} dB")
    assert min(mer_float) > 25
    assert all(abs(b - f) < 1.5 for b, f in zip(mer_bit, mer_float))
    llr_bit = bit["carrier"]["llr"][:, ok]
    llr_ref = np.clip(ref["llr"][:, ok], -31, 31)
    assert np.abs(llr_bit - llr_ref).max() <= 2


def test_float_and_bit_true_agree_closed_timing_loop():
    re, im, valid = clean_input(2, 800, 0.3, 22)
    cfg = base_cfg(2, loop=1)
    bit = chain.run(re, im, valid, cfg, centre_taps())
    ref = floatchain.run(re, im, valid, cfg, centre_taps())
    count = min(bit["carrier"]["z_re"].shape[1], ref["z"].shape[1])
    ok = np.ones(count, bool)
    z_bit = (bit["carrier"]["z_re"] + 1j * bit["carrier"]["z_im"])[:, :count]
    z_error = np.abs(z_bit[:, ok] - ref["z"][:, :count][:, ok]).max()
    same = np.mean(bit["timing"]["strobe_cycle"][: 2 * count] == ref["timing"]["strobe_cycle"][: 2 * count])
    report(f"closed timing loop: {same:.3f} of strobes on the same cycle, symbol error {z_error:.2f} LSB")
    assert same > 0.99
    assert z_error < 10


def test_chain_small_build(aligned_input):
    re, im, valid = aligned_input
    cfg = base_cfg(5)
    result = chain.run(re[:1], im[:1], valid[:1], cfg, centre_taps(16, 32, 1), build="small")
    user = [out.unpack_tuser(w) for w in result["tuser"][0]]
    assert len(result["tdata"]) == 1
    assert {u["order"] for u in user} == {4}
    fields = np.array([out.unpack_tdata(w) for w in result["tdata"][0]])
    assert np.all(fields[:, 10:] == 0) and np.all(fields[:, :10] != 0)
    report(f"small build: {len(user)} beats, order code 5 sent as 4")


def test_loop_decision_matches_slicer():
    y = np.arange(-32768, 32768, 7)
    for order in ORDERS:
        _, level, err = slicer.decide_axis(y, np.full(y.size, order))
        scalar = np.array([slicer.decide_scalar(int(v), order) for v in y])
        assert np.array_equal(scalar[:, 0], level) and np.array_equal(scalar[:, 1], err)


def test_feq_regressor_positions():
    rng = np.random.default_rng(23)
    stream_re = rng.integers(-3000, 3000, 400)
    stream_im = rng.integers(-3000, 3000, 400)
    reg_re, reg_im = feq.regressor(stream_re, stream_im, 200)
    for n in (0, 3, 60, 123, 199):
        for bank in (0, 7, 15):
            for phase in range(4):
                index = 2 * n + 1 - 2 * D_ADAPT - (4 * bank + phase)
                assert reg_re[n, bank, phase] == (stream_re[index] if index >= 0 else 0)
                assert reg_im[n, bank, phase] == (stream_im[index] if index >= 0 else 0)


def test_register_reset_fields():
    from hd_model import registers  # noqa: PLC0415

    cfg = registers.reset_cfg()
    assert cfg["front"] == {"dc_en": 1, "dc_shift": 12, "iq_en": 1, "iq_ovr": 0, "iq_step": 10, "agc_en": 1,
                            "agc_freeze": 0, "agc_win": 6, "agc_step": 10, "agc_target": 0x400000,
                            "iq_gain_ovr": 0, "iq_phase_ovr": 0, "agc_step_track": 12, "agc_win_track": 10,
                            "iq_step_track": 14, "dc_shift_track": 15}
    assert cfg["timing"] == {"loop_en": 1, "freeze": 0, "kp": (1, 2), "ki": (1, 10), "inc": 0x75555555,
                             "narrow_steps": 3, "narrow_period": 3000}
    assert cfg["adapt"]["center"] == 32 and cfg["adapt"]["init_mode"] == 0
    assert [cfg["adapt"][f"step_{n}"][1] for n in ("whiten", "cma", "sag", "dd", "track")] == [12, 14, 14, 16, 18]
    assert cfg["carrier"]["kp"] == (1, 0) and cfg["carrier"]["ki"] == (1, 7) and cfg["carrier"]["loop_en"] == 1
    assert cfg["carrier"]["fd_span"] == 64 and cfg["carrier"]["fd_ring_tol"] == 8 and cfg["carrier"]["kf"] == (1, 10)
    assert cfg["slicer"]["llr_scale"] == [4096] * 6
    assert (cfg["carrier"]["fe_en"], cfg["carrier"]["fe_last"], cfg["carrier"]["fe_start"]) == (0, 3, 1024)
    assert [(stage["b"], stage["n"]) for stage in cfg["carrier"]["fe_stage"]] == [(3, 7), (5, 6), (7, 4), (9, 3)]
    assert registers.reset_cfg("small")["adapt"]["center"] == 16
    changed = registers.cfg_from_registers({0x18C: 0xFFFF00, 0x1C0: 4})
    assert changed["carrier"]["freq_init"] == 0xFFFF00 and changed["slicer"]["order"] == 4
    estimator = registers.cfg_from_registers({0x1A8: 0xFFFF000D, 0x1AC: 0x7F00F001})["carrier"]
    assert (estimator["fe_en"], estimator["fe_last"], estimator["fe_start"]) == (1, 3, 0xFFFF)
    assert [(stage["b"], stage["n"]) for stage in estimator["fe_stage"]] == [(1, 0), (0, 7), (0, 0), (15, 7)]
    front_track = registers.cfg_from_registers({0x070: 0x1234})["front"]
    assert [front_track[name] for name in ("agc_step_track", "agc_win_track", "iq_step_track", "dc_shift_track")] \
        == [4, 3, 2, 1]
    assert registers.SAT_INDEX["SAT_CAR_FE_H"] == 44 and registers.SAT_INDEX["SAT_CAR_FE_V"] == 45


def test_slicer_error_never_clamps():
    y = np.arange(-32768, 32768, 3)
    for order in ORDERS:
        result = slicer.run(y, y[::-1], order, [4096] * 6)
        assert not result["sat_err"].any()
        assert np.array_equal(result["err_re"], y - result["d_re"])


# Closed adaptation loop

def loop_input(order=3, nsym=1500, seed=30, freq=150e3):
    rng = np.random.default_rng(seed)
    count = int(nsym * 480e6 / RATE) + 400
    re, im = [], []
    for _ in range(2):
        _, symbols = signal.random_qam(nsym, order, rng)
        wave = signal.qam_waveform(symbols, RATE, count, delay=0.3, freq=freq, rms=1500, pulse="rrc",
                                   noise_rms=30, rng=rng)
        part_re, part_im = signal.quantize(wave)
        re.append(part_re)
        im.append(part_im)
    return np.array(re), np.array(im), np.ones((2, count), bool)


def loop_cfg(order=3):
    cfg = base_cfg(order, loop=1)
    cfg["carrier"] = {"loop_en": 1, "kp": (4, 1), "ki": (13, 9), "freq_init": 0}
    return cfg


def test_closed_loop_without_updates_equals_open_loop():
    re, im, valid = loop_input()
    rng = np.random.default_rng(31)
    taps = rng.integers(-2000, 2000, (4, 64)) + 1j * rng.integers(-2000, 2000, (4, 64))
    taps[0, 32] += 30000
    taps[3, 32] += 30000
    actions = [("commit", 400, {"carrier": {"kp": (3, 1)}, "slicer": {"order": 2}}), ("restart", 900)]
    opened = chain.run(re, im, valid, loop_cfg(), taps, actions)

    # Step the loop symbol by symbol with the engine holding its taps
    commits, restarts, writes = chain._normalize_actions(actions)
    sets = chain.committed_sets(loop_cfg(), commits)
    tim = opened["timing"]
    filtered, loop, records = chain.closed_loop(tim["z_re"], tim["z_im"], tim["last"], sets, commits, restarts,
                                                writes, taps, chain.get_build("large"))
    for name in ("y_re", "y_im", "sat"):
        assert np.array_equal(filtered[name], opened["feq"][name]), name
    for name in ("z_re", "z_im", "d_re", "err_re", "err_im", "phi", "freq", "sat_err", "llr", "order"):
        assert np.array_equal(loop[name], opened["carrier"][name]), name
    assert records["restarts"][0][0] == opened["restarts"][0][0] == 900
    assert not records["updated"].any()

    # Same for the float chain
    flat = floatchain.run(re, im, valid, loop_cfg(), taps, actions)
    ftim = flat["timing"]
    stepped = floatchain.closed_loop(ftim["z"], ftim["last"][: 2 * flat["y"].shape[1]], sets, restarts, writes,
                                     taps)
    worst = max(np.abs(stepped[name] - flat[name]).max() for name in ("y", "z", "d"))
    report(f"closed loop without updates: {filtered['y_re'].shape[1]} symbols bit-exact, float within {worst:.1e}")
    assert worst < 1e-6


# Adaptation arithmetic

def test_cma_r2_is_the_constellation_ratio():
    for order in ORDERS:
        levels = qam.level_values(order).astype(float)
        points = np.abs(levels[:, None] + 1j * levels[None, :]).ravel() ** 2
        assert adapt.CMA_R2[order] == round(np.mean(points ** 2) / np.mean(points))


def test_cma_error_rounding_and_zero_on_the_ring():
    rng = np.random.default_rng(40)
    y = rng.integers(-32768, 32768, (2, 5000))
    for order in ORDERS:
        c_re, c_im = adapt.cma_error((y[0], y[1]), order)
        exact = (y[0] + 1j * y[1]) * (y[0] ** 2 + y[1] ** 2 - adapt.CMA_R2[order]) / 2.0 ** 22
        assert np.abs(c_re - exact.real).max() <= 33 and np.abs(c_im - exact.imag).max() <= 33
        assert np.abs(c_re).max() < 1 << 25 and np.abs(c_im).max() < 1 << 25
    point = qam.level_values(0)[1]
    assert adapt.cma_error((np.array([point]), np.array([point])), 0) == (0, 0)


def test_mode_errors():
    y = (np.array([3000, -3000, 10, 0]), np.array([-200, 2000, 0, -5]))
    err = (np.array([40, 40, -7, 9]), np.array([-3, 3, 0, -1]))
    for mode in (adapt.EQ_HOLD, adapt.EQ_WHITEN, adapt.EQ_DD):
        e = adapt.mode_error(mode, y, err, 3)
        want = {adapt.EQ_HOLD: (0 * y[0], 0 * y[1]), adapt.EQ_WHITEN: y, adapt.EQ_DD: err}[mode]
        assert np.array_equal(e[0], want[0]) and np.array_equal(e[1], want[1])

    # Stop-and-go passes a DD part only where its sign bit equals the CMA part's
    c_re, c_im = adapt.cma_error(y, 3)
    s_re, s_im = adapt.mode_error(adapt.EQ_SAG, y, err, 3)
    for d, c, s in ((err[0], c_re, s_re), (err[1], c_im, s_im)):
        assert np.array_equal(s, np.where((d < 0) == (c < 0), d, 0))
    zero_c = adapt.mode_error(adapt.EQ_SAG, (np.array([0]), np.array([0])), (np.array([5]), np.array([-5])), 3)
    assert zero_c == (5, 0), "a zero CMA part has sign bit 0 and passes only a non-negative DD part"


def test_scale_error_rounding_clamp_and_zero_mantissa():
    e = np.arange(-70000, 70000, 37)
    for shift in (0, 1, 7, 16, 23, 31):
        for mant in (0, 1, 9, 15):
            eps_re, eps_im, sat = adapt.scale_error((e, -e), (shift, mant))
            exact = np.array([(v * mant * 2 ** 16 + (2 ** (shift - 1) if shift else 0)) // 2 ** shift for v in e])
            assert np.array_equal(eps_re, np.clip(exact, -(1 << 17), (1 << 17) - 1))
            assert np.array_equal(sat, (np.abs(exact) > (1 << 17) - 1) | (np.abs(np.array(
                [(-v * mant * 2 ** 16 + (2 ** (shift - 1) if shift else 0)) // 2 ** shift for v in e])) > (1 << 17) - 1))
            if mant == 0:
                assert not eps_re.any() and not eps_im.any()


# The lane of an 18-bit error, a 16-bit regressor and 12 extra fraction bits, that the narrower
# widths are counted against
FULL_LANE = adapt.LaneWidths(18, 16, 27, adapt.EXTRA_BITS)


def test_update_is_a_normalized_lms_step():
    # One update moves a tap by M * 2^(3-s) * e * conj(x) in units of the 2,048 LSB RMS and a unit tap
    spec = chain.get_build("large")
    acc = (np.zeros((4, 64), np.int64), np.zeros((4, 64), np.int64))
    e = (np.array([2048, 0]), np.array([0, 0]))
    x = (np.full((2, 64), 2048), np.zeros((2, 64), np.int64))
    shift, mant = 12, 3
    for widths in (FULL_LANE, adapt.LaneWidths()):
        eps_re, eps_im, _ = adapt.scale_error(e, (shift, mant), widths.cuts()[0])
        new, sat = adapt.update_taps(acc, (eps_re, eps_im), x, leak_shift=0, freeze=0, build=spec, widths=widths)
        assert not sat.any()
        assert np.all(new[0][:2] == -round(mant * 2.0 ** (3 - shift) * 2 ** 27))
        assert not new[0][2:].any() and not new[1].any()


def reference_update(acc, eps, reg, leak, spec):
    """Direct per-tap form of the update with Python integers."""
    out_re = acc[0].copy()
    out_im = acc[1].copy()
    clamped = [False] * spec.npath
    for q in range(spec.npath):
        p, src = q // 2, q % 2
        for k in range(spec.ntaps):
            a_re, a_im = int(acc[0][q, k]), int(acc[1][q, k])
            er, ei = int(eps[0][p]), int(eps[1][p])
            xr, xi = int(reg[0][src, k]), int(reg[1][src, k])
            d_re = (er * xr + ei * xi + 128) // 256
            d_im = (ei * xr - er * xi + 128) // 256
            l_re = a_re // 2 ** leak if leak else 0
            l_im = a_im // 2 ** leak if leak else 0
            raw = (a_re - l_re - d_re, a_im - l_im - d_im)
            out_re[q, k] = min(max(raw[0], -(1 << 29)), (1 << 29) - 1)
            out_im[q, k] = min(max(raw[1], -(1 << 29)), (1 << 29) - 1)
            clamped[q] |= (out_re[q, k], out_im[q, k]) != raw
    return out_re, out_im, clamped


@pytest.mark.parametrize("leak", [0, 1, 7, 15])
def test_update_taps_against_direct_form(leak):
    spec = chain.get_build("large")
    rng = np.random.default_rng(41 + leak)
    acc = (rng.integers(-(1 << 29), 1 << 29, (4, 64)), rng.integers(-(1 << 29), 1 << 29, (4, 64)))
    acc[0][0, :4] = (1 << 29) - 1
    acc[1][3, 8:12] = -(1 << 29)
    eps = (rng.integers(-(1 << 17), 1 << 17, 2), rng.integers(-(1 << 17), 1 << 17, 2))
    reg = (rng.integers(-32768, 32768, (2, 64)), rng.integers(-32768, 32768, (2, 64)))
    new, sat = adapt.update_taps(acc, eps, reg, leak_shift=leak, freeze=0, build=spec, widths=FULL_LANE)
    want_re, want_im, clamped = reference_update(acc, eps, reg, leak, spec)
    assert np.array_equal(new[0], want_re) and np.array_equal(new[1], want_im)
    assert list(sat) == clamped
    report(f"leak shift {leak}: update equals the direct form, clamps per path {clamped}")


def narrow_update(acc, e, step, reg, leak, cuts, spec):
    """Update of a lane narrowed by cuts (error, regressor, gradient term, fraction), in its own units."""
    eps_cut, data_cut, product_cut, fraction_cut = cuts
    shift, mant = step
    scale = shift + eps_cut
    top = 1 << (17 - eps_cut)
    eps = [[min(max((int(v) * mant * 2 ** 16 + (2 ** (scale - 1) if scale else 0)) // 2 ** scale, -top), top - 1)
            for v in part] for part in e]
    rounding = 8 - eps_cut - data_cut + product_cut + fraction_cut
    limit = 1 << (29 - fraction_cut)
    out_re, out_im = acc[0].copy(), acc[1].copy()
    for q in range(spec.npath):
        p, src = q // 2, q % 2
        for k in range(spec.ntaps):
            a_re, a_im = int(acc[0][q, k]) // 2 ** fraction_cut, int(acc[1][q, k]) // 2 ** fraction_cut
            xr, xi = int(reg[0][src, k]) // 2 ** data_cut, int(reg[1][src, k]) // 2 ** data_cut
            er, ei = eps[0][p], eps[1][p]
            sums = (er * xr + ei * xi, ei * xr - er * xi)
            if rounding > 0:
                d_re, d_im = ((value + 2 ** (rounding - 1)) // 2 ** rounding * 2 ** product_cut for value in sums)
            else:
                d_re, d_im = (value * 2 ** (product_cut - rounding) for value in sums)
            raw_re = a_re - (a_re // 2 ** leak if leak else 0) - d_re
            raw_im = a_im - (a_im // 2 ** leak if leak else 0) - d_im
            out_re[q, k] = min(max(raw_re, -limit), limit - 1) * 2 ** fraction_cut
            out_im[q, k] = min(max(raw_im, -limit), limit - 1) * 2 ** fraction_cut
    return out_re, out_im


@pytest.mark.parametrize("cuts", [(1, 0, 0, 0), (0, 3, 0, 0), (0, 0, 2, 0), (0, 0, 0, 4), (2, 3, 1, 4), (4, 4, 0, 0),
                                  (1, 4, 0, 4)])
def test_narrow_lane_against_direct_form(cuts):
    spec = chain.get_build("large")
    rng = np.random.default_rng(sum(cuts) + 7)
    full = FULL_LANE
    widths = adapt.LaneWidths(full.eps - cuts[0], full.data - cuts[1], full.product - cuts[2], full.fraction - cuts[3])
    assert widths.cuts() == cuts
    grain = 1 << cuts[3]
    acc = tuple(rng.integers(-(1 << 29) // grain, (1 << 29) // grain, (4, 64)) * grain for _ in range(2))
    acc[0][0, :4] = (1 << 29) - grain
    acc[1][3, 8:12] = -(1 << 29)
    e = (rng.integers(-3000, 3000, 2), rng.integers(-3000, 3000, 2))
    reg = (rng.integers(-32768, 32768, (2, 64)), rng.integers(-32768, 32768, (2, 64)))
    for step, leak in (((13, 5), 0), ((18, 1), 3)):
        eps_re, eps_im, _ = adapt.scale_error(e, step, cuts[0])
        new, _ = adapt.update_taps(acc, (eps_re, eps_im), reg, leak_shift=leak, freeze=0, build=spec, widths=widths)
        want_re, want_im = narrow_update(acc, e, step, reg, leak, cuts, spec)
        assert np.array_equal(new[0], want_re) and np.array_equal(new[1], want_im)
    report(f"cuts {cuts}: narrowed update equals the direct form")


def test_update_freeze_trim_and_whitening_rules():
    spec = chain.get_build("large")
    rng = np.random.default_rng(45)
    acc = (rng.integers(-(1 << 26), 1 << 26, (4, 64)), rng.integers(-(1 << 26), 1 << 26, (4, 64)))
    eps = (np.array([5000, -7000]), np.array([300, 900]))
    reg = (rng.integers(-4000, 4000, (2, 64)), rng.integers(-4000, 4000, (2, 64)))
    plain, _ = adapt.update_taps(acc, eps, reg, leak_shift=0, freeze=0, build=spec)
    trim = np.zeros((4, 16), bool)
    trim[1, 0] = trim[2, 15] = True
    for freeze in range(16):
        new, _ = adapt.update_taps(acc, eps, reg, leak_shift=0, freeze=freeze, trim=trim, build=spec)
        for q in range(4):
            if freeze >> q & 1:
                assert np.array_equal(new[0][q], acc[0][q]) and np.array_equal(new[1][q], acc[1][q])
            else:
                banks = np.repeat(trim[q], 4)
                assert not new[0][q][banks].any() and not new[1][q][banks].any()
                assert np.array_equal(new[0][q][~banks], plain[0][q][~banks])

    # Whitening keeps the reference of the direct paths and zeroes every odd-distance tap
    for center in (32, 31, 5):
        new, _ = adapt.update_taps(acc, eps, reg, leak_shift=3, freeze=0, whiten=True, center=center, build=spec)
        odd = (np.arange(64) - center) % 2 == 1
        with_leak, _ = adapt.update_taps(acc, eps, reg, leak_shift=3, freeze=0, build=spec)
        for q in range(4):
            assert not new[0][q][odd].any() and not new[1][q][odd].any()
            even = ~odd
            if q in (0, 3):
                even[center] = False
                assert new[0][q][center] == acc[0][q][center] and new[1][q][center] == acc[1][q][center]
            assert np.array_equal(new[0][q][even], with_leak[0][q][even])

    # A trim of the reference bank zeroes the bank but keeps the reference in whitening
    trim = np.zeros((4, 16), bool)
    trim[0, 8] = trim[3, 8] = True
    new, _ = adapt.update_taps(acc, eps, reg, leak_shift=0, freeze=0, trim=trim, whiten=True, center=33, build=spec)
    for q in (0, 3):
        assert new[0][q][33] == acc[0][q][33] and new[1][q][33] == acc[1][q][33]
        assert not new[0][q][[32, 34, 35]].any() and not new[1][q][[32, 34, 35]].any()


def test_bank_energy_units():
    taps = (np.zeros((4, 64), np.int64), np.zeros((4, 64), np.int64))
    taps[0][0, 32] = 1 << 15
    taps[0][3, :] = -(1 << 17)
    taps[1][3, :] = -(1 << 17)
    energy = adapt.bank_energy(taps)
    assert energy[0, 8] == 65536 and energy[0].sum() == 65536
    assert np.all(energy[3] == 1 << 23) and not energy[1:3].any()


def test_engine_energy_walk():
    # One bank per slot in walk order, each published value that of the taps read in its slot
    spec = chain.get_build("large")
    rng = np.random.default_rng(47)
    fields = engine_fields(mode=adapt.EQ_HOLD)
    engine = adapt.AdaptEngine(spec, (rng.integers(-(1 << 29), 1 << 29, (4, 64)),
                                      rng.integers(-(1 << 29), 1 << 29, (4, 64))))
    zeros = (np.zeros(2, np.int64),) * 2
    reg = (np.zeros((2, 64), np.int64),) * 2
    previous = np.zeros((4, 16), np.int64)
    for m in range(140):
        if m == 70:
            engine.host_write(3, 60, -(1 << 17), 5)
        taps = engine.taps()
        energy = engine.step(cfg=fields, mode=adapt.EQ_HOLD, track=False, order=3, y=zeros, err=zeros,
                             reg=reg)["energy"]
        path, bank = divmod(m % 64, 16)
        moved = np.argwhere(energy != previous)
        assert all((q, b) == (path, bank) for q, b in moved), f"slot {m}: banks {moved.tolist()} changed"
        assert energy[path, bank] == adapt.bank_energy(taps)[path, bank]
        previous = energy
    assert np.array_equal(previous, adapt.bank_energy(engine.taps()))
    report("engine: one bank per slot, a pass of 64 slots")


def engine_fields(**fields):
    merged = chain.engine_cfg({"mode": adapt.EQ_DD, "decim_m1": 0})
    merged.update(fields)
    return merged


def run_engine(slots, fields, restart_at=(), hold=(), mode_of=None, spec="large"):
    """Drive the engine with a constant error and regressor; returns the update slots."""
    spec = chain.get_build(spec)
    engine = adapt.AdaptEngine(spec)
    reg = (np.full((spec.npol, spec.ntaps), 100), np.zeros((spec.npol, spec.ntaps), np.int64))
    updated = []
    for m in range(slots):
        mode = mode_of(m) if mode_of else fields["mode"]
        result = engine.step(cfg=fields, mode=mode, track=False, order=3, y=(np.full(spec.npol, 2000),) * 2,
                             err=(np.full(spec.npol, 300),) * 2, reg=reg, restart=m in restart_at,
                             snap_hold=m in hold)
        if result["updated"]:
            updated.append(m)
    return updated, engine


@pytest.mark.parametrize("decim", [1, 2, 8, 64])
def test_engine_update_slots_and_decimation(decim):
    updated, _ = run_engine(400, engine_fields(decim_m1=decim - 1))
    assert updated[0] == D_ADAPT, "slots 0 to D_ADAPT - 1 after a reset are blanked"
    assert np.all(np.diff(updated) == decim)


def test_engine_restart_blanks_and_restarts_decimation():
    updated, _ = run_engine(200, engine_fields(decim_m1=2), restart_at={50})
    before = [m for m in updated if m < 50]
    after = [m for m in updated if m >= 50]
    assert before[-1] < 50 and after[0] == 50 + D_ADAPT + 1, "first update after a restart in slot s is s + D_ADAPT + 1"
    assert np.all(np.diff(after) == 3)


def test_engine_snapshot_hold_drops_without_deferring():
    plain, _ = run_engine(300, engine_fields(decim_m1=3))
    held, _ = run_engine(300, engine_fields(decim_m1=3), hold=set(range(100, 164)))
    assert held == [m for m in plain if not 100 <= m < 164]


def test_engine_hold_symbols_update_nothing_and_the_error_symbol_decides():
    # Updates follow the mode of the error symbol, D_ADAPT slots earlier
    fields = engine_fields()
    updated, _ = run_engine(120, fields, mode_of=lambda m: adapt.EQ_DD if 30 <= m < 60 else adapt.EQ_HOLD)
    assert updated == list(range(30 + D_ADAPT, 60 + D_ADAPT))


def test_engine_loop_timing_matches_update_taps():
    # W_{m+1} = update(W_m, error of symbol m - D_ADAPT, regressor presented in slot m)
    spec = chain.get_build("large")
    rng = np.random.default_rng(46)
    fields = engine_fields(leak_shift=9)
    start = (rng.integers(-(1 << 27), 1 << 27, (4, 64)), rng.integers(-(1 << 27), 1 << 27, (4, 64)))
    engine = adapt.AdaptEngine(spec, start)
    errors = []
    acc = start
    for m in range(40):
        y = (rng.integers(-9000, 9000, 2), rng.integers(-9000, 9000, 2))
        err = (rng.integers(-900, 900, 2), rng.integers(-900, 900, 2))
        reg = (rng.integers(-9000, 9000, (2, 64)), rng.integers(-9000, 9000, (2, 64)))
        mode = [adapt.EQ_DD, adapt.EQ_CMA, adapt.EQ_SAG, adapt.EQ_WHITEN][m % 4]
        errors.append((mode, y, err))
        result = engine.step(cfg=fields, mode=mode, track=False, order=3, y=y, err=err, reg=reg)
        if m >= D_ADAPT:
            old_mode, old_y, old_err = errors[m - D_ADAPT]
            e = adapt.mode_error(old_mode, old_y, old_err, 3)
            eps = adapt.scale_error(e, adapt.step_of(fields, old_mode, False), adapt.LaneWidths().cuts()[0])[:2]
            acc, _ = adapt.update_taps(acc, eps, reg, leak_shift=9, freeze=0, whiten=old_mode == adapt.EQ_WHITEN,
                                       center=32)
            assert result["updated"]
        assert np.array_equal(engine.acc[0], acc[0]) and np.array_equal(engine.acc[1], acc[1])
    report(f"engine: {40 - D_ADAPT} update slots follow update_taps with the error of symbol m - D_ADAPT")


def test_engine_restart_uses_the_last_pass():
    # A restart in slot s with INIT_AUTO uses the balance of the last pass that ended by slot s - 1
    spec = chain.get_build("large")
    fields = engine_fields(mode=adapt.EQ_HOLD, init_mode=adapt.INIT_AUTO, center=30)
    engine = adapt.AdaptEngine(spec)
    zeros = (np.zeros(2, np.int64),) * 2
    reg = (np.zeros((2, 64), np.int64),) * 2
    engine.host_write(0, 30, 1000, 0)
    for m in range(64):
        engine.step(cfg=fields, mode=adapt.EQ_HOLD, track=False, order=3, y=zeros, err=zeros, reg=reg)
    engine.host_write(1, 30, 30000, 0)
    for m in range(64, 127):
        engine.step(cfg=fields, mode=adapt.EQ_HOLD, track=False, order=3, y=zeros, err=zeros, reg=reg)
    engine.step(cfg=fields, mode=adapt.EQ_HOLD, track=False, order=3, y=zeros, err=zeros, reg=reg, restart=True)
    assert engine.restarts[-1] == adapt.INIT_KEEP_H, "the pass that saw the HV write has not ended"
    engine.step(cfg=fields, mode=adapt.EQ_HOLD, track=False, order=3, y=zeros, err=zeros, reg=reg, restart=True)
    assert engine.restarts[-1] == adapt.INIT_KEEP_V


@pytest.mark.parametrize("committed", [adapt.INIT_CENTER, adapt.INIT_KEEP_H, adapt.INIT_KEEP_V])
def test_engine_auto_restart_under_another_mode(committed):
    # A sequencer restart asks for INIT_AUTO while another mode is committed, and still finds the
    # balance of the pass before
    spec = chain.get_build("large")
    fields = engine_fields(mode=adapt.EQ_HOLD, init_mode=committed, center=30)
    engine = adapt.AdaptEngine(spec)
    zeros = (np.zeros(2, np.int64),) * 2
    reg = (np.zeros((2, 64), np.int64),) * 2
    engine.host_write(0, 30, 1000, 0)
    engine.host_write(1, 30, 30000, 0)
    engine.host_write(2, 30, -500, 0)
    engine.host_write(3, 30, 2000, 0)
    for m in range(64):
        engine.step(cfg=fields, mode=adapt.EQ_HOLD, track=False, order=3, y=zeros, err=zeros, reg=reg)
    engine.step(cfg=fields, mode=adapt.EQ_HOLD, track=False, order=3, y=zeros, err=zeros, reg=reg, restart=True,
                restart_center=30, restart_init=adapt.INIT_AUTO)
    taps = engine.taps()
    report(f"committed mode {committed}: restart applied {engine.restarts[-1]}, HH[30] {taps[0][0, 30]}, "
           f"HV[30] {taps[0][1, 30]}")
    assert engine.restarts[-1] == adapt.INIT_KEEP_V
    assert taps[0][0, 30] == 2000 and taps[0][1, 30] == 500


# Monitor

def test_mer_log_is_within_the_table_truncation():
    from hd_model import mon  # noqa: PLC0415

    assert mon.LOG_TABLE[0] == 0 and mon.LOG_TABLE[64] == round(4096 * np.log2(1.5))
    rng = np.random.default_rng(50)
    values = np.concatenate([np.arange(1, 600), rng.integers(1, 1 << 40, 4000)])
    for x in values:
        exact = 4096 * np.log2(int(x))
        got = mon.log2_q12(int(x))
        assert exact - 0.011 * 4096 - 0.5 <= got <= exact + 0.5
    for _ in range(2000):
        err, sig = (int(v) for v in rng.integers(1, 1 << 32, 2))
        code = mon.mer_code(err, sig)
        assert abs(code / 256 - 10 * np.log10(sig / err)) <= 0.04 + 1 / 512
    assert mon.mer_code(0, 5) == 32767 and mon.mer_code(0, 0) == 32767 and mon.mer_code(3, 0) == -32768
    report("MER code within 0.04 dB of 10 log10(sig / err)")


def test_mer_windows_follow_the_count():
    from hd_model import mon  # noqa: PLC0415

    rng = np.random.default_rng(51)
    dec = rng.integers(-3000, 3000, (1000, 2))
    err = rng.integers(-200, 200, (1000, 2))
    result = mon.mer_windows(dec, err, 4, count0=5)
    assert list(result["close"][:3]) == [10, 26, 42], "windows close where count mod 16 is 15"
    first = slice(11, 27)
    assert result["err"][1] == int(np.sum(err[first] ** 2)) >> 4
    assert result["sig"][1] == int(np.sum(dec[first] ** 2)) >> 4
    assert result["err"][0] == int(np.sum(err[:11] ** 2)) >> 4, "the first window is cut short by count0"

    # A change of window keeps windows aligned to the count
    win = np.where(np.arange(1000) < 100, 4, 6)
    changed = mon.mer_windows(dec, err, win)
    after = [c for c in changed["close"] if c >= 100]
    assert after[0] == 127 and after[1] == 191
    assert changed["err"][list(changed["close"]).index(127)] == int(np.sum(err[96:128] ** 2)) >> 6

    # Saturation at 2^40 - 1, reached after 512 full-scale symbols of 2^31 each
    big = np.full((600, 2), -32768)
    sat = mon.mer_windows(big, big, 15)
    assert not sat["sat"][:511].any() and sat["sat"][511:].all() and not sat["close"].size


def test_capture_and_snapshot_words():
    from hd_model import mon  # noqa: PLC0415

    assert mon.capture_word((-2, 5), 0x1237) == (0x7 << 32) | (0xFFFE << 16) | 5
    words = mon.capture_words(np.array([[1, -1], [-32768, 32767]]), 15)
    assert list(words) == [(15 << 32) | (1 << 16) | 0xFFFF, (0 << 32) | (0x8000 << 16) | 0x7FFF]
    taps = np.zeros((4, 64, 2), np.int64)
    taps[2, 5] = (-(1 << 17), (1 << 17) - 1)
    snap = mon.snapshot_words(taps)
    assert snap.shape == (256,) and snap[2 * 64 + 5] == (0x20000 << 18) | 0x1FFFF
    feedback = np.zeros((2, 16, 2), np.int64)
    feedback[1, 3] = (-1, 2)
    snap = mon.snapshot_words(taps, feedback)
    assert snap.shape == (288,) and snap[256 + 16 + 3] == (0x3FFFF << 18) | 2 and snap[2 * 64 + 5] != 0
    assert mon.snapshot_hold(100, "large") == (101, 172) and mon.snapshot_hold(7, "small") == (8, 19)
    assert mon.snapshot_accepted([10, 40, 82, 83, 160], "large") == [True, False, False, True, True]

# Misconvergence judge

def test_judge_eye_limit_meets_rate():
    from hd_model import judge
    import math
    limits = [judge.eye_limit_db(order, 1e-2) for order in ORDERS]
    report("eye limits (dB) at rate 1e-2: " + ", ".join(f"{value:.1f}" for value in limits))
    assert all(later > earlier for earlier, later in zip(limits, limits[1:]))
    for order, limit in zip(ORDERS, limits):
        levels = qam.num_levels(order)
        sir = 10 ** (limit / 10)
        ser = (1 - 1 / levels) * math.erfc(math.sqrt(3 * sir / (levels ** 2 - 1)) / math.sqrt(2))
        assert abs(ser - 1e-2) < 1e-5


def test_judge_eye_of_matched_filter_and_single_source():
    from hd_model import judge
    matched = channel.matched_taps(64, 32)
    taps = np.zeros((4, 64), complex)
    taps[0] = matched
    taps[3] = matched
    verdict = judge.eye_verdict(taps, 5)
    report(f"matched filter: SIR {verdict[0]['sir_db']:.1f} dB, {verdict[1]['sir_db']:.1f} dB")
    assert [v["open"] for v in verdict] == [True, True]
    for source in (0, 1):
        verdict = judge.eye_verdict(channel.single_source_taps(64, 32, source), 3)
        report(f"both outputs on pol {source}: sources {[v['source'] for v in verdict]}")
        assert [v["source"] for v in verdict] == [source, source]
        assert [v["open"] for v in verdict] == [source == 0, source == 1]


def test_judge_echo_beyond_span_closes_eye():
    from hd_model import judge
    matched = channel.matched_taps(64, 32)
    taps = np.zeros((4, 64), complex)
    taps[0] = matched
    taps[3] = matched
    verdict = judge.eye_verdict(taps, 3, echoes_symbols=((0.0, 1.0), (40.0, 0.5)))
    report(f"-6 dB echo at 40 symbols: SIR {verdict[0]['sir_db']:.2f} dB")
    assert abs(verdict[0]["sir_db"] - 6.02) < 0.1
    assert not verdict[0]["open"]


def test_judge_cross_polar_coupling_lowers_sir():
    from hd_model import judge
    matched = channel.matched_taps(64, 32)
    taps = np.zeros((4, 64), complex)
    taps[0] = matched
    taps[3] = matched
    verdict = judge.eye_verdict(taps, 1, xpol=0.1)
    report(f"-20 dB coupling: SIR {verdict[0]['sir_db']:.2f} dB")
    assert abs(verdict[0]["sir_db"] - 20.0) < 0.1


@pytest.mark.parametrize("turns", range(4))
def test_judge_alignment(turns):
    from hd_model import judge
    rng = np.random.default_rng(40 + turns)
    sent = {"index": np.arange(500, 9500), "order": np.full(9000, 2)}
    sent["i"] = rng.integers(0, 8, 9000)
    sent["q"] = rng.integers(0, 8, 9000)
    count = np.arange(1000, 7000)
    seen_i, seen_q = judge.rotate_indices(sent["i"][count - 800], sent["q"][count - 800], 2, turns)
    offset, found = judge.align(sent, count, seen_i, seen_q, 2)
    errors = judge.decision_errors(sent, count, seen_i, seen_q, 2, offset, found)
    report(f"turns {turns}: offset {offset}, found {found}, errors {errors.sum()}")
    assert (offset, found) == (-300, turns)
    assert not errors.any()
    wrong = rng.integers(0, 8, count.size)
    errors = judge.decision_errors(sent, count, wrong, seen_q, 2, offset, found)
    assert errors.mean() > 0.8


def test_judge_periodic_data_and_false_lock():
    from hd_model import judge
    rng = np.random.default_rng(63)
    period_i = rng.integers(0, 4, 63)
    period_q = rng.integers(0, 4, 63)
    sent = {"index": np.arange(20000), "order": np.full(20000, 1),
            "i": np.tile(period_i, 318)[:20000], "q": np.tile(period_q, 318)[:20000]}

    # Lock on the right symbols, then on noise
    count = np.arange(12000)
    index_i = sent["i"][count + 1234].copy()
    index_q = sent["q"][count + 1234].copy()
    index_i[8000:] = rng.integers(0, 4, 4000)
    labels = [list(qam.indices_to_bits(i, q, 1)) for i, q in zip(index_i, index_q)]
    llr = [[-5 if bit else 5 for bit in row] for row in labels]
    tdata = out.pack_tdata(llr)
    lock = (count >= 2000).astype(np.int64)
    tuser = out.pack_tuser(count, 1, lock, 0)
    beats = list(zip(count, tdata, tuser))
    verdict = judge.lock_verdict(sent, beats, window=2000)
    report(f"periodic data: {verdict}")
    assert verdict["first_lock"] == 2000
    assert verdict["windows"] == 5
    assert verdict["false_windows"] == 2


# Ring-based frequency detector

def grid_symbols(order, count, rng):
    """Points of the order on the exact level grid, as the slicer expects them."""
    levels = qam.num_levels(order)
    index = rng.integers(0, levels, (2, count))
    return (2 * index - levels + 1) * LEVEL_A[order]


def test_fd_ring_table_by_search():
    for order in ORDERS:
        odd = range(1, qam.num_levels(order), 2)
        energies = {}
        for i in odd:
            for j in odd:
                energies.setdefault(i * i + j * j, set()).add((i, j))
        rings = [i for i in odd if energies[2 * i * i] == {(i, i)}][:8]
        report(f"order {order}: rings {rings}")
        assert tuple(rings) == carrier.RING_LEVEL[order]
        assert carrier.ring_energy(order) == [2 * i * i * LEVEL_A[order] ** 2 for i in rings]
        assert all(0 < gain < 1 << 16 for gain in carrier.RING_GAIN[order])


def test_fd_fourth_power_of_ring_points():
    worst = 0.0
    for order in ORDERS:
        a = LEVEL_A[order]
        for level, gain in zip(carrier.RING_LEVEL[order], carrier.RING_GAIN[order]):
            for quadrant in range(4):
                for theta in (-0.2, -0.01, 0.0, 0.004, 0.05, 0.3):
                    point = level * a * (1 + 1j) * 1j ** quadrant * np.exp(1j * theta)
                    z_re, z_im = int(round(point.real)), int(round(point.imag))
                    angle = np.angle(z_re + 1j * z_im) - np.pi / 4 - quadrant * np.pi / 2
                    modulus = abs(z_re + 1j * z_im) / (level * a * np.sqrt(2))
                    expected = -(1 << 12) * modulus ** 4 * np.exp(4j * angle)
                    w = carrier.fourth_power(z_re, z_im, gain)
                    worst = max(worst, abs(complex(*w) - expected))
    report(f"fourth power: worst error {worst:.1f} LSB of 4096")
    assert worst < 16


def test_fd_ring_window():
    for order in ORDERS:
        a2 = LEVEL_A[order] ** 2
        rings = carrier.ring_energy(order)
        for tol in (0, 1, 17, 64, 255):
            window = (tol * a2) >> 6
            assert window < 4 * a2
            for ring, gain in zip(rings, carrier.RING_GAIN[order]):
                for energy in (ring - window, ring, ring + window):
                    assert carrier.ring_match(energy, order, tol) == (True, gain)
                for energy in (ring - window - 1, ring + window + 1):
                    assert carrier.ring_match(energy, order, tol) == (False, 0)


def test_fd_pair_term_is_scaled_sine():
    worst = 0.0
    for k in range(1, 17):
        for delta in np.linspace(-1.5, 1.5, 31):
            base = 0.37 * k
            w = (1 << 12) * np.exp(1j * (base + delta))
            ref = (1 << 12) * np.exp(1j * base)
            fd, clamped = carrier.pair_term(int(round(w.real)), int(round(w.imag)), int(round(ref.real)),
                                            int(round(ref.imag)), k)
            expected = -(1 << 16) * np.sin(delta) / k
            worst = max(worst, abs(fd - expected) / (1 << 16))
            assert not clamped
    report(f"pair term: worst error {worst * 100:.2f} % of 2^16")
    assert worst < 0.01
    fd, clamped = carrier.pair_term(60000, -60000, -60000, -60000, 1)
    assert clamped and fd == -(1 << 17)
    fd, clamped = carrier.pair_term(60000, 60000, -60000, 60000, 1)
    assert clamped and fd == (1 << 17) - 1


def test_fd_age_reference_and_restart():
    rng = np.random.default_rng(70)
    y = grid_symbols(0, 60, rng)
    mode = np.ones(60, int)
    mode[20] = 0
    cfg = {"carrier": {"loop_en": 0, "fd_span": 3, "fd_ring_tol": 8}, "slicer": {"order": 0}}
    result = carrier.run(y[:1], y[1:], cfg, fd_mode=mode, restarts=[40], build="small")
    age = result["age"][0]
    assert result["hit"][0].sum() == 59
    assert age[0] == 31 and np.all(age[1:20] == 1)
    assert age[20] == 1 and age[21] == 31 and age[22] == 1
    assert age[40] == 31 and age[41] == 1
    assert np.all(result["fd"][0, [0, 21, 40]] == 0)
    assert np.all(result["u"][0, mode == 1] == result["pe"][0, mode == 1])
    assert result["u"][0, 20] == result["pd"][0, 20] and result["f"][0, 20] == 0

    # Drop pairs beyond the span
    sparse = y.copy()
    sparse[:, np.arange(60) % 3 != 0] = 0
    cfg["carrier"]["fd_span"] = 2
    result = carrier.run(sparse[:1], sparse[1:], cfg, fd_mode=1, build="small")
    assert np.all(result["age"][0, 3:][result["hit"][0, 3:]] == 3)
    assert not result["fd"][0].any()
    cfg["carrier"].update({"fd_span": 3, "freq_init": 200000})
    result = carrier.run(sparse[:1], sparse[1:], cfg, fd_mode=1, build="small")
    assert np.count_nonzero(result["fd"][0]) == 19


def test_fd_entry_delay_and_restart_reload():
    rng = np.random.default_rng(71)
    y = grid_symbols(0, 200, rng)
    cfg = {"carrier": {"loop_en": 1, "kp": (1, 2), "ki": (1, 8), "kf": (1, 0), "fd_span": 8, "fd_ring_tol": 32,
                       "freq_init": 500}, "slicer": {"order": 0}}
    base = carrier.run(y[:1], y[1:], cfg, fd_mode=1, build="small")
    bumped = y.astype(complex)[0] + 1j * y[1]
    bumped[80] *= np.exp(0.2j)
    moved = carrier.run(np.rint(bumped.real)[None], np.rint(bumped.imag)[None], cfg, fd_mode=1, build="small")
    differ = np.flatnonzero(base["phi"][0] != moved["phi"][0])
    report(f"FD entry of symbol 80 first moves the phase of symbol {differ[0]}")
    assert differ[0] == 80 + D_CAR

    # A restarted loop behaves like symbol 0 after reset
    restarted = carrier.run(y[:1], y[1:], cfg, fd_mode=1, restarts=[120], build="small")
    fresh = carrier.run(y[:1, 120:], y[1:, 120:], cfg, fd_mode=1, build="small")
    for name in ("phi", "freq", "u", "f", "age", "z_re", "z_im"):
        assert np.array_equal(restarted[name][0, 120:], fresh[name][0]), name
    assert np.array_equal(restarted["phi"][0, :120], base["phi"][0, :120])


@pytest.mark.parametrize("order", [0, 1, 3])
@pytest.mark.parametrize("offset", [0.01, -0.01])
def test_fd_pull_in_and_hand_off(order, offset):
    rng = np.random.default_rng(72 + order)
    count = 12000 if order < 3 else 16000
    switch = count - 3000
    points = grid_symbols(order, count, rng)
    y = (points[0] + 1j * points[1]) * np.exp(2j * np.pi * offset * np.arange(count) + 0.7j)
    y += (rng.standard_normal(count) + 1j * rng.standard_normal(count)) * 2048 * 10 ** (-45 / 20) / np.sqrt(2)
    mode = (np.arange(count) < switch).astype(int)
    cfg = {"carrier": {"loop_en": 1, "kp": (4, 1), "ki": (13, 9), "kf": (1, 2), "fd_span": 8, "fd_ring_tol": 128},
           "slicer": {"order": order}}
    result = carrier.run(np.rint(y.real)[None], np.rint(y.imag)[None], cfg, fd_mode=mode, build="small")
    target = -offset * (1 << 24)
    steps = np.diff(result["phi"][0, switch - 1001: switch]) % (1 << 24)
    freq = np.where(steps >= 1 << 23, steps - (1 << 24), steps).mean()
    z = result["z_re"][0] + 1j * result["z_im"][0]
    d = result["d_re"][0] + 1j * result["d_im"][0]

    # Compare the phase error of the last FD symbols and the first DD symbols
    before = np.sqrt(np.mean(np.angle(z[switch - 1000: switch] / d[switch - 1000: switch]) ** 2))
    after = np.sqrt(np.mean(np.angle(z[switch: switch + 200] / d[switch: switch + 200]) ** 2))
    mer = mer_db(z[-1000:], d[-1000:])
    report(f"order {order}, offset {offset:+.2%}: mean phase step {freq / target:.4f} of the offset, "
           f"RMS phase error {before:.4f} rad before the hand-off, {after:.4f} after, DD MER {mer:.1f} dB")
    assert abs(freq / target - 1) < 0.02
    assert after < 1.5 * before + 0.005
    assert mer > 35


# Acquisition sequencer

ACQ_TABLE = {0: (16773632, 4193408, 256, 0, 0), 1: (3359232, 839808, 1278, 2, 20972),
             2: (798848, 199712, 5376, 12, 24966), 3: (197192, 49298, 21780, 56, 25906),
             4: (48672, 12168, 88243, 240, 26138), 5: (12168, 3042, 352972, 992, 26195)}
SHORT_TIMERS = {"seq_en": 1, "metric_win": 10, "t_settle": 100, "t_whiten": 200, "t_cma": 5000, "t_sag": 5000,
                "t_dd": 5000, "t_holdoff": 300}


def unit_taps():
    taps = np.zeros((4, 64), complex)
    taps[0, 32] = 1 << TAP_FRAC
    taps[3, 32] = 1 << TAP_FRAC
    return taps


def state_changes(result):
    states = result["state"]
    return [(int(n), acq.STATE_NAMES[states[n]]) for n in np.flatnonzero(np.diff(states)) + 1]


def test_acq_term_table():
    for order, row in ACQ_TABLE.items():
        table = acq.TERM_TABLE[order]
        assert (table["G"], table["B"], table["RINV"], table["J"], table["X"]) == row


@pytest.mark.parametrize("order", ORDERS)
def test_acq_points_lie_on_the_ring_grid(order):
    levels = qam.num_levels(order)
    odd = np.arange(1, levels, 2)
    a = LEVEL_A[order]
    worst = 0
    for i in odd:
        for q in odd:
            terms = acq.symbol_terms(complex(i * a, q * a), 0j, 0j, order)
            worst = max(worst, terms["x_disp"])
            assert not terms["sat"]
    report(f"order {order}: largest dispersion term of a constellation point {worst}")
    assert worst == 0


def test_acq_terms_at_full_scale():
    terms = acq.symbol_terms(complex(-32768, -32768), complex(32767, 32767), complex(-32768, -32768), 5)
    assert terms["sat"] and terms["x_pow"] == 65535 and terms["x_mse"] == (1 << 24) - 1
    assert terms["x_cr"] == -65536 and terms["x_ci"] == 0
    terms = acq.symbol_terms(complex(32767, -32768), complex(-32768, -32768), 0j, 5)
    assert terms["sat"] and terms["x_ci"] == 65535
    terms = acq.symbol_terms(complex(2048, 0), complex(0, 2048), complex(3, -4), 0)
    assert terms["x_pow"] == 8192 and terms["x_cr"] == 0 and terms["x_ci"] == -8192 and terms["x_mse"] == 25
    assert not terms["sat"]


def test_acq_butterfly_determinant():
    singular, detail = acq.butterfly_singular(unit_taps(), 0x8000)
    dc = detail["dc"]
    report(f"unit taps: s {dc['s'][0]}, nH {dc['nH']}, nV {dc['nV']}, dd {dc['dd']}")
    assert not singular and dc["s"][0] == 4096 and dc["nH"] == dc["nV"] == 256 and dc["dd"] == 256 ** 2
    for source in (0, 1):
        taps = np.rint(channel.single_source_taps(64, 32, source)).astype(complex)
        singular, detail = acq.butterfly_singular(taps, 0x8000)
        assert singular and detail["dc"]["dd"] == 0 and detail["quarter"]["dd"] == 0
    mixed = unit_taps()
    mixed[1, 32] = mixed[2, 32] = 0.9 * (1 << TAP_FRAC)
    # Squared determinant 0.0361 against the squared row norms 3.2761 gives the ratio 0.011
    assert acq.butterfly_singular(mixed, 0x8000)[0]
    assert not acq.butterfly_singular(mixed, 0x100)[0]
    full = np.full((4, 64), 32767 + 32767j)
    assert acq.butterfly_singular(full, 0x8000)[1]["sat_rows"] == (True, True)


def grid_stream(order, count, rng, npol=2):
    levels = qam.num_levels(order)
    index = rng.integers(0, levels, (2, npol, count))
    return ((2 * index[0] - levels + 1) + 1j * (2 * index[1] - levels + 1)) * LEVEL_A[order]


def test_acq_acquires_open_eye():
    rng = np.random.default_rng(80)
    y = grid_stream(1, 12000, rng)
    cfg = {"acq": dict(SHORT_TIMERS), "slicer": {"order": 1}}
    result = acq.run(y, y, np.zeros_like(y), unit_taps(), cfg)
    changes = state_changes(result)
    report(f"states {changes}")
    names = [name for _, name in changes]
    assert names == ["SETTLE", "WHITEN", "CMA", "SAG", "DD", "LOCKED"]
    starts = dict((name, n) for n, name in changes)
    assert starts["WHITEN"] - starts["SETTLE"] == 100 and starts["CMA"] - starts["WHITEN"] == 200

    # Evaluate a window only when it lies inside the state, 32 steps after its last symbol
    for name, following in (("CMA", "SAG"), ("SAG", "DD")):
        step = starts[following] - 1
        assert (step - acq.ACQ_DELAY) % 1024 == 1023
        assert step - starts[name] + 1 >= 1024 + acq.ACQ_DELAY
        assert step - starts[name] + 1 - 1024 < 1024 + acq.ACQ_DELAY
    dwell = starts["LOCKED"] - starts["DD"]
    assert 1024 + acq.ACQ_DELAY + 2 * 1024 <= dwell < 2 * 1024 + acq.ACQ_DELAY + 2 * 1024
    assert list(np.flatnonzero(result["restart"])) == [starts["WHITEN"]]
    assert result["restart_center"][starts["WHITEN"]] == 32 and result["restart_init"][starts["WHITEN"]] == 0
    lock = result["lock"]
    assert np.all(lock[starts["LOCKED"]:]) and not lock[: starts["LOCKED"]].any()
    assert np.all(result["eq_mode"][starts["LOCKED"]:] == acq.EQ_DD) and result["track"][starts["LOCKED"]:].all()
    assert np.all(result["eq_mode"][starts["CMA"]: starts["SAG"]] == acq.EQ_CMA)


def test_acq_single_ring_restarts_to_the_bound():
    rng = np.random.default_rng(81)
    count = 40000
    y = np.rint(2048 * np.exp(2j * np.pi * rng.random((2, count))))
    cfg = {"acq": dict(SHORT_TIMERS, max_restarts=3), "slicer": {"order": 1}}
    result = acq.run(y, y, np.full_like(y, 300 + 300j), unit_taps(), cfg)
    restarts = np.flatnonzero(result["restart"])
    fails = np.flatnonzero(result["acq_fail"])
    report(f"restarts at {list(restarts)}, centres {list(result['restart_center'][restarts])}, fails {list(fails)}")
    assert list(result["restart_center"][restarts][:4]) == [32, 28, 36, 24]
    assert list(result["restarts"][restarts][:4]) == [0, 1, 2, 3]
    assert fails.size >= 2 and result["state"][fails[0]] == acq.HOLDOFF
    assert result["state"][fails[0] + 300] == acq.SETTLE and result["state"][fails[0] + 299] == acq.HOLDOFF
    assert fails[0] - 1 <= acq.verdict_bound(cfg["acq"])
    assert not result["lock"].any()


def test_acq_line_capture():
    count = 12000
    tone = np.rint(2048 * np.exp(2j * np.pi * 0.05 * np.arange(count)))
    y = np.array([tone, tone])
    cfg = {"acq": dict(SHORT_TIMERS), "slicer": {"order": 2}}
    result = acq.run(y, y, np.zeros_like(y), unit_taps(), cfg)
    window = result["windows"][2]
    report(f"tone: Cr {window['Cr']}, Ci {window['Ci']}, P {window['P']}, line {window['line']}")
    assert all(window["line"])
    restarts = np.flatnonzero(result["restart"])
    assert restarts.size >= 2 and result["restart_center"][restarts[1]] == 28


def test_acq_butterfly_restart_keeps_centre():
    rng = np.random.default_rng(82)
    y = grid_stream(1, 8000, rng)
    taps = np.rint(channel.single_source_taps(64, 32, 1)).astype(complex)
    cfg = {"acq": dict(SHORT_TIMERS), "slicer": {"order": 1}}
    result = acq.run(y, y, np.zeros_like(y), taps, cfg)
    restarts = np.flatnonzero(result["restart"])
    report(f"restarts {list(restarts)}, init {list(result['restart_init'][restarts])}")
    assert result["restart_init"][restarts[1]] == acq.INIT_AUTO and result["restart_center"][restarts[1]] == 32
    assert result["state"][restarts[1]] == acq.CMA
    assert acq.run(y, y, np.zeros_like(y), taps, cfg, build="large")["windows"][3]["singular"]


def test_acq_loss_and_idle():
    rng = np.random.default_rng(83)
    count = 30000
    y = grid_stream(1, count, rng)
    e = np.zeros_like(y)
    cfg = {"acq": dict(SHORT_TIMERS), "slicer": {"order": 1}}
    locked = acq.run(y, y, e, unit_taps(), cfg)
    first = int(np.flatnonzero(locked["lock"][:, 0])[0])

    # Fade the V polarization alone, then both
    e[1, first + 3000:] = 400 + 400j
    e[0, first + 12000:] = 400 + 400j
    result = acq.run(y, y, e, unit_taps(), cfg)
    lock = result["lock"]
    drop_v = int(np.flatnonzero(~lock[first:, 1])[0]) + first
    drop_h = int(np.flatnonzero(~lock[first:, 0])[0]) + first
    report(f"lock at {first}, V dropped at {drop_v}, H at {drop_h}, state then {acq.STATE_NAMES[result['state'][drop_h]]}")
    assert lock[drop_v:drop_h, 0].all() and result["state"][drop_v] == acq.LOCKED
    assert result["state"][drop_h] == acq.SETTLE
    assert drop_v - (first + 3000) < 5 * 1024 and drop_h - (first + 12000) < 5 * 1024

    # Idle mode sends LOCKED back to DD with the flags clear
    idle = np.zeros(count, bool)
    idle[first + 500] = True
    result = acq.run(y, y, np.zeros_like(y), unit_taps(), cfg, idle=idle)
    assert result["state"][first + 501] == acq.DD and not result["lock"][first + 501].any()
    assert result["lock"][-1].all()


def test_acq_pass_through_and_host_restart():
    rng = np.random.default_rng(84)
    y = grid_stream(0, 3000, rng)
    cfg = {"acq": {"seq_en": 0}, "adapt": {"mode": acq.EQ_CMA, "center": 30, "init_mode": acq.INIT_AUTO},
           "carrier": {"fd_en": 1}, "slicer": {"order": 0}}
    actions = [("commit", 1000, {"adapt": {"mode": acq.EQ_DD}, "carrier": {"fd_en": 0}}), ("restart", 1500)]
    result = acq.run(y, y, np.zeros_like(y), unit_taps(), cfg, actions=actions)
    assert np.all(result["state"] == acq.IDLE) and not result["lock"].any()
    assert np.all(result["eq_mode"][:1000] == acq.EQ_CMA) and np.all(result["eq_mode"][1000:] == acq.EQ_DD)
    assert np.all(result["fd_mode"][:1000]) and not result["fd_mode"][1000:].any()

    assert list(np.flatnonzero(result["restart"])) == [1500]
    assert result["restart_center"][1500] == 30 and result["restart_init"][1500] == acq.INIT_AUTO

    # The sequencer takes over with the first step that sees SEQ_EN = 1
    cfg["acq"]["seq_en"] = 1
    result = acq.run(y, y, np.zeros_like(y), unit_taps(), cfg)
    assert result["eq_mode"][0] == acq.EQ_CMA and result["fd_mode"][0]
    assert result["state"][1] == acq.SETTLE and result["eq_mode"][1] == acq.EQ_HOLD and result["fd_mode"][1]


@pytest.mark.parametrize("seed", range(6))
def test_acq_verdict_bound_on_random_streams(seed):
    rng = np.random.default_rng(90 + seed)
    count = 60000
    timers = {name: int(rng.integers(0, 3000)) for name in ("t_settle", "t_whiten", "t_cma", "t_sag", "t_dd",
                                                              "t_holdoff")}
    fields = dict(timers, seq_en=1, metric_win=int(rng.integers(5, 9)), max_restarts=int(rng.integers(0, 4)),
                  lock_windows=int(rng.integers(0, 4)))

    # Switch between an open eye, a fuzzy ring, a tone and a noisy eye every few thousand symbols
    y = grid_stream(1, count, rng)
    e = np.zeros_like(y)
    for start in range(0, count, 4000):
        kind = rng.integers(0, 4)
        stop = start + 4000
        if kind == 1:
            y[:, start:stop] = np.rint(2048 * np.exp(2j * np.pi * rng.random((2, 4000))))
        elif kind == 2:
            y[:, start:stop] = np.rint(2048 * np.exp(2j * np.pi * 0.1 * np.arange(4000)))
        elif kind == 3:
            e[:, start:stop] = 500
    cfg = {"acq": fields, "slicer": {"order": 1}}
    result = acq.run(y, y, e, unit_taps(), cfg)
    bound = acq.verdict_bound(fields)
    states = result["state"]

    # From every first slot of SETTLE, a step enters LOCKED or fails within the bound
    starts = np.flatnonzero((states[1:] == acq.SETTLE) & (states[:-1] != acq.SETTLE)) + 1
    verdicts = np.flatnonzero(((states[1:] == acq.LOCKED) & (states[:-1] != acq.LOCKED)) | result["acq_fail"][1:])
    checked = 0
    for start in starts:
        later = verdicts[verdicts >= start]
        if start + bound <= count:
            assert later.size and later[0] <= start + bound - 1, f"no verdict within {bound} of slot {start}"
            checked += 1
    report(f"seed {seed}: bound {bound}, {len(starts)} attempts, {checked} checked, "
           f"{int(result['acq_fail'].sum())} failures, {len(state_changes(result))} state changes")
    assert checked >= 1


def test_acq_ring_index_limit_is_no_saturation():
    terms = acq.symbol_terms(complex(4000, 4000), 0j, 0j, 0)
    assert acq.TERM_TABLE[0]["J"] == 0 and not terms["sat"]
    rng = np.random.default_rng(85)
    # Stay clear of the other limits, so only the ring index reaches its bound
    y = np.rint(800 * (rng.standard_normal((2, 400)) + 1j * rng.standard_normal((2, 400))))
    assert np.abs(y).max() < 5792
    result = acq.run(y, y, np.zeros_like(y), unit_taps(), {"acq": {"seq_en": 0}, "slicer": {"order": 0}})
    assert not result["sat"].any()


def test_acq_dd_timeout_beats_a_window_that_does_not_lock():
    rng = np.random.default_rng(86)
    y = grid_stream(1, 16000, rng)
    e = np.full_like(y, 200 + 0j)
    fields = dict(SHORT_TIMERS)
    cfg = {"acq": fields, "slicer": {"order": 1}}
    free = acq.run(y, y, e, unit_taps(), cfg)
    start = dict((name, n) for n, name in reversed(state_changes(free)))["DD"]

    # Find the first window the DD state evaluates and time the state out in the same step
    step = next(n for n in range(start, 16000) if (n - acq.ACQ_DELAY) % 1024 == 1023
                and n - start + 1 >= 1024 + acq.ACQ_DELAY)
    fields["t_dd"] = step - start + 1
    timed = acq.run(y, y, e, unit_taps(), cfg)
    report(f"DD from slot {start}, window and timeout at the step of {step}")
    assert timed["state"][step] == acq.DD
    assert timed["restart"][step + 1] and timed["state"][step + 1] == acq.WHITEN
    assert free["state"][step + 1] == acq.DD


def test_sequencer_disabled_follows_the_host_mode():
    # With SEQ_EN = 0 the sequencer passes the committed mode through; only a restart differs,
    # because it also restarts the carrier loop there
    re, im, valid = clean_input(2, 1500, 0.625, 60)
    cfg = base_cfg(2)
    cfg["carrier"] = {"loop_en": 1, "kp": (1, 2), "ki": (3, 12), "freq_init": 0}
    cfg["adapt"] = {"mode": adapt.EQ_HOLD, "center": 32}
    actions = [("commit", 100, {"adapt": {"mode": adapt.EQ_CMA, "center": 32}}),
               ("commit", 800, {"adapt": {"mode": adapt.EQ_DD, "center": 32}})]
    host = chain.run(re, im, valid, cfg, centre_taps(), actions)
    driven = chain.run(re, im, valid, cfg, centre_taps(), actions, sequencer=True)
    assert all(np.array_equal(host["tdata"][p], driven["tdata"][p]) for p in range(2))
    assert not driven["adapt"]["locks"].any()

    restarted = chain.run(re, im, valid, cfg, centre_taps(), actions + [("restart", 1200)], sequencer=True)
    held = chain.run(re, im, valid, cfg, centre_taps(), actions + [("restart", 1200)])
    first = [np.flatnonzero(restarted["carrier"]["phi"][p] != held["carrier"]["phi"][p])[0] for p in range(2)]
    assert first == [1200, 1200] and restarted["restarts"][0][0] == held["restarts"][0][0] == 1200
    report("sequencer disabled: host mode passed through, the restart also restarts the carrier at 1200")


def test_acq_commit_at_the_current_slot():
    sequencer = acq.Sequencer({"acq": {"seq_en": 0}, "adapt": {"mode": acq.EQ_CMA}}, "large")
    assert sequencer.controls(0).eq_mode == acq.EQ_CMA
    sequencer.commit(0, {"acq": {"seq_en": 1}, "adapt": {"mode": acq.EQ_DD}})
    assert sequencer.controls(0).eq_mode == acq.EQ_DD
    zeros = np.zeros(2, complex)
    assert sequencer.step(0, zeros, zeros, zeros, unit_taps()).state == acq.SETTLE
    with pytest.raises(ValueError):
        sequencer.commit(0, {"acq": {"seq_en": 0}})


def test_judge_alignment_after_order_switch():
    from hd_model import judge
    rng = np.random.default_rng(47)

    # QPSK decisions of the first 3,000 symbols, then 6,000 symbols of 4096-QAM
    sent = {"index": np.arange(9000), "order": np.where(np.arange(9000) < 3000, 0, 5)}
    sent["i"] = np.where(sent["order"] == 0, rng.integers(0, 2, 9000), rng.integers(0, 64, 9000))
    sent["q"] = np.where(sent["order"] == 0, rng.integers(0, 2, 9000), rng.integers(0, 64, 9000))
    count = np.arange(1000, 3000)
    offset, turns = judge.align(sent, count, sent["i"][count - 700], sent["q"][count - 700], 0)
    errors = judge.decision_errors(sent, count, sent["i"][count - 700], sent["q"][count - 700], 0, offset, turns)
    report(f"QPSK before the switch: offset {offset}, turns {turns}, errors {errors.sum()}")
    assert (offset, turns) == (-700, 0)
    assert not errors.any()

    # A decision aligned with a symbol of the other order is an error
    shifted = judge.decision_errors(sent, count, sent["i"][count - 700], sent["q"][count - 700], 0, 2000, turns)
    assert shifted.all()


def test_judge_relock_on_another_quarter_turn():
    from hd_model import judge
    rng = np.random.default_rng(64)
    sent = {"index": np.arange(12000), "order": np.full(12000, 1), "i": rng.integers(0, 4, 12000),
            "q": rng.integers(0, 4, 12000)}
    count = np.arange(10000)
    index_i, index_q = sent["i"][count + 500].copy(), sent["q"][count + 500].copy()
    turned_i, turned_q = judge.rotate_indices(index_i[6000:].copy(), index_q[6000:].copy(), 1, 1)
    index_i[6000:], index_q[6000:] = turned_i, turned_q
    labels = [list(qam.indices_to_bits(i, q, 1)) for i, q in zip(index_i, index_q)]
    tdata = out.pack_tdata([[-5 if bit else 5 for bit in row] for row in labels])
    lock = ((count < 5000) | (count >= 6000)).astype(np.int64)
    beats = list(zip(count, tdata, out.pack_tuser(count, 1, lock, 0)))
    verdict = judge.lock_verdict(sent, beats, window=1000)
    report(f"relock on another quarter turn: {verdict}")
    assert verdict["windows"] == 9 and verdict["false_windows"] == 0


def test_judge_short_stretches_and_tails():
    from hd_model import judge
    rng = np.random.default_rng(65)
    sent = {"index": np.arange(12000), "order": np.full(12000, 1), "i": rng.integers(0, 4, 12000),
            "q": rng.integers(0, 4, 12000)}
    count = np.arange(10000)
    index_i, index_q = sent["i"][count + 500].copy(), sent["q"][count + 500].copy()

    # Lock on a misconverged eye for 40 beats, then correctly for 100 beats, then in a long stretch
    # whose tail of 300 beats is noise
    index_i[1000:1040] = rng.integers(0, 4, 40)
    index_q[1000:1040] = rng.integers(0, 4, 40)
    index_i[9700:] = rng.integers(0, 4, 300)
    lock = (((count >= 1000) & (count < 1040)) | ((count >= 3000) & (count < 3100)) | (count >= 5000))
    labels = [list(qam.indices_to_bits(i, q, 1)) for i, q in zip(index_i, index_q)]
    tdata = out.pack_tdata([[-5 if bit else 5 for bit in row] for row in labels])
    beats = list(zip(count, tdata, out.pack_tuser(count, 1, lock.astype(np.int64), 0)))
    verdict = judge.lock_verdict(sent, beats, window=1000)
    report(f"short stretches and a noisy tail: {verdict}")
    assert verdict["windows"] == 2 + 5 and verdict["false_windows"] == 2

    # A few errors in a short correct stretch stay within the count limit
    assert judge.count_limit(100, 0.01, 1000) >= 3 and judge.count_limit(1000, 0.01, 1000) == 10


def test_chain_stops_early_on_request():
    re, im, valid = clean_input(1, 3200, 0.625, 87)
    cfg = base_cfg(1)
    cfg["carrier"] = {"loop_en": 1, "kp": (1, 2), "ki": (3, 12), "freq_init": 0}
    cfg["adapt"] = {"mode": adapt.EQ_CMA, "center": 32}
    full = chain.run(re, im, valid, cfg, centre_taps(), sequencer=True)
    asked = []

    # End the run at the second symbol that ends a block of 1,024
    def until(n, records):
        asked.append(n)
        return n >= 2047

    short = chain.run(re, im, valid, cfg, centre_taps(), sequencer=True, until=until)
    report(f"stop asked at {asked}, {full['feq']['count'].size} symbols in the full run, "
           f"{short['feq']['count'].size} in the short one")
    assert asked == [1023, 2047] and short["feq"]["count"].size == 2048
    for pol in range(2):
        assert np.array_equal(short["tdata"][pol], full["tdata"][pol][:2048])
        assert np.array_equal(short["tuser"][pol], full["tuser"][pol][:2048])
    assert np.array_equal(short["adapt"]["states"], full["adapt"]["states"][:2048])


def test_acq_centre_gain_from_the_first_whitening():
    # H at 0.3 and V at 0.55 of the symbol scale give P near 740 and 2,480, gains 3 and 2; the data
    # turns to full scale after the first moving restart, which must not change the gains
    rng = np.random.default_rng(88)
    y = grid_stream(1, 1400, rng)
    y[0, :500] *= 0.3
    y[1, :500] *= 0.55
    y = np.rint(y)
    fields = dict(SHORT_TIMERS, metric_win=5, t_whiten=200, t_cma=150, disp_open=0)
    result = acq.run(y, y, np.zeros_like(y), unit_taps(), {"acq": fields, "slicer": {"order": 1}})
    restarts = [(int(n), acq.STATE_NAMES[result["state"][n]], tuple(int(g) for g in result["restart_gain"][n]))
                for n in np.flatnonzero(result["restart"])]
    report(f"restarts {restarts}")
    assert restarts[0][1:] == ("WHITEN", (1, 1))
    assert len(restarts) >= 3 and all(gain == (3, 2) for _, _, gain in restarts[1:])

    # A whitening shorter than a window plus ACQ_DELAY measures nothing
    short = acq.run(y, y, np.zeros_like(y), unit_taps(),
                    {"acq": dict(fields, t_whiten=60), "slicer": {"order": 1}})
    gains = [tuple(int(g) for g in short["restart_gain"][n]) for n in np.flatnonzero(short["restart"])]
    report(f"short whitening: restart gains {gains}")
    assert len(gains) >= 2 and all(gain == (1, 1) for gain in gains)


def test_acq_centre_gain_steps():
    assert [acq.centre_gain(p) for p in (0, 1365, 1366, 3276, 3277, 8192)] == [3, 3, 2, 2, 1, 1]


def test_init_center_gain():
    rng = np.random.default_rng(89)
    taps = random_taps(rng)
    out = adapt.init_taps(taps, "center", 20, gain=(3, 2))
    expected = np.zeros((4, 64), complex)
    expected[0, 20] = 3 << TAP_FRAC
    expected[3, 20] = 2 << TAP_FRAC
    assert np.array_equal(out["taps"], expected) and not out["sat"].any()

    # A gain of 0 counts as 1, and the keep modes write no centre value
    assert np.array_equal(adapt.init_taps(taps, "center", 20, gain=(0, 0))["taps"],
                          adapt.init_taps(taps, "center", 20)["taps"])
    for mode in ("keep_h", "keep_v"):
        assert np.array_equal(adapt.init_taps(taps, mode, 20, gain=(3, 3))["taps"],
                              adapt.init_taps(taps, mode, 20)["taps"])
    small = adapt.init_taps(random_taps(rng, 1, 32), 0, 7, "small", gain=(2, 1))
    assert small["taps"][0, 7] == 2 << TAP_FRAC


def test_chain_moving_restart_writes_the_centre_gain():
    # A weak input leaves P of the first whitening below 1,365 on both outputs, so the moving
    # restart after the CMA timeout writes a centre of 3.0, and whitening keeps it
    re, im, valid = clean_input(1, 1600, 0.625, 90)
    re, im = np.rint(re * 0.2).astype(np.int64), np.rint(im * 0.2).astype(np.int64)
    cfg = base_cfg(1)
    cfg["adapt"] = {"mode": adapt.EQ_HOLD, "center": 32}
    cfg["acq"] = dict(SHORT_TIMERS, metric_win=5, t_whiten=200, t_cma=150, disp_open=0)
    result = chain.run(re, im, valid, cfg, centre_taps(), sequencer=True, keep=range(1500))
    seq = result["adapt"]["seq"]
    windows = [w for w in seq.windows if w["m"] < 400]
    restarts = result["adapt"]["restarts"]
    report(f"restarts at {[first for first, _, _ in restarts]}, first whitening P "
           f"{[w['P'] for w in windows[-3:]]}")
    assert len(restarts) >= 2
    attempt, moving = restarts[0][0], restarts[1][0]
    kept = result["adapt"]["taps"]
    first, second = acq.DEFAULT_CENTERS["large"][:2]
    assert kept[attempt][0, first] == kept[attempt][3, first] == 1 << TAP_FRAC
    assert kept[moving][0, second] == kept[moving][3, second] == 3 << TAP_FRAC
    assert kept[moving + 100][0, second] == kept[moving + 100][3, second] == 3 << TAP_FRAC
    assert np.count_nonzero(kept[moving]) == 2


# Weighted DD carrier detector

DD_WEIGHT_LISTED = {0: (256,), 1: (256, 256), 2: (256, 256, 256, 256), 3: (1358, 1358, 1358, 693, 419, 281, 201, 151),
                    4: (5285, 5285, 5285, 2696, 1631), 5: (21010, 21010, 21010, 10719, 6484)}
DD_WEIGHT_LAST = {4: (157, 137), 5: (141, 132)}


def test_dd_weight_table():
    for order, listed in DD_WEIGHT_LISTED.items():
        table = carrier.DD_WEIGHT[order]
        assert len(table) == qam.num_levels(order) // 2
        assert table[:len(listed)] == listed
    for order, last in DD_WEIGHT_LAST.items():
        assert carrier.DD_WEIGHT[order][-2:] == last

    # The largest error on every level keeps the weighted output inside 24 bits
    for order in ORDERS:
        a = LEVEL_A[order]
        for m in range(1, qam.num_levels(order), 2):
            for e_re, e_im in ((-32768, 32767), (32767, -32768)):
                pd = carrier.dd_detector(e_re, e_im, m * a, -m * a, order)
                assert -(1 << 23) <= pd < 1 << 23
    report(f"weights of 256-QAM {carrier.DD_WEIGHT[3]}")


@pytest.mark.parametrize("order", ORDERS)
def test_dd_detector_gain(order):
    # On noiseless points turned by a small angle the weight keeps the mean output of the raw
    # detector, about -2^16 times the angle, and leaves the raw detector below 256-QAM
    rng = np.random.default_rng(91 + order)
    levels = qam.num_levels(order)
    a = LEVEL_A[order]
    theta = 0.01
    index = rng.integers(0, levels, (2, 20000))
    d = ((2 * index[0] - levels + 1) + 1j * (2 * index[1] - levels + 1)) * a
    z = np.rint(d * np.exp(1j * theta))
    e = z - d
    values = [carrier.dd_detector(int(er), int(ei), int(dr), int(di), order)
              for er, ei, dr, di in zip(e.real, e.imag, d.real, d.imag)]
    raw = [(int(er) * int(di) - int(ei) * int(dr) + 32) >> 6 for er, ei, dr, di in zip(e.real, e.imag, d.real, d.imag)]
    gain = -np.mean(values) / (theta * (1 << 16))
    report(f"order {order}: mean gain {gain:.3f} of the ideal, {np.mean(values) / np.mean(raw):.4f} of the raw one")
    assert abs(np.mean(values) / np.mean(raw) - 1) < 0.03
    assert abs(gain - 1) < 0.1
    if order < 3:
        assert values == raw


def test_dd_weight_follows_the_committed_bit():
    # Raw output until the tagged symbol 50 commits dd_weight, the weight of the listed 256-QAM table after
    rng = np.random.default_rng(92)
    levels, a = qam.num_levels(3), LEVEL_A[3]
    index = rng.integers(0, levels, (2, 100))
    d = ((2 * index[0] - levels + 1) + 1j * (2 * index[1] - levels + 1)) * a
    y = np.rint(d * np.exp(0.004j))
    car = {"loop_en": 0, "freq_init": 0}
    loop = carrier.Loop({"carrier": car, "slicer": {"order": 3}}, 1)
    commit = {"carrier": dict(car, dd_weight=1), "slicer": {"order": 3}}
    for n in range(100):
        step = loop.step(n, [int(y[n].real)], [int(y[n].imag)], commit if n == 50 else None)
        e_re, e_im, d_re, d_im = step["e_re"][0], step["e_im"][0], step["d_re"][0], step["d_im"][0]
        raw = (e_re * d_im - e_im * d_re + 32) >> 6
        level = max(abs(d_re), abs(d_im)) // a
        expected = raw if n < 50 else (raw * DD_WEIGHT_LISTED[3][(level - 1) // 2] + 128) >> 8
        assert step["pd"][0] == expected, f"symbol {n}"
    report("DD detector raw before the commit of dd_weight at symbol 50, weighted from it")


# Float frequency estimator

@pytest.mark.parametrize("offset", [0.01, -0.01, 0.003])
def test_float_ladder_removes_offset(offset):
    stages = [(3, 6), (6, 5), (9, 3)]
    rng = np.random.default_rng(4242)
    length = sum((1 << (b + n)) + floatchain.FE_GAP - 1 for b, n in stages) + 1
    count = length + 200
    levels = qam.num_levels(3)
    a = LEVEL_A[3]
    symbols = ((2 * rng.integers(0, levels, (2, count)) - levels + 1)
               + 1j * (2 * rng.integers(0, levels, (2, count)) - levels + 1)) * a
    y = symbols * np.exp(2j * np.pi * offset * np.arange(count))
    cfg = {"carrier": {"loop_en": 1, "kp": (0, 0), "ki": (0, 0)}, "slicer": {"order": 3}}
    loop = floatchain.CarrierStep(cfg, 2, stages=stages)
    done_at = None
    for n in range(count):
        loop.step(n, y[:, n], fe_start=n == 0)
        if done_at is None and loop.ladders[0].done:
            done_at = n
    word = -offset * (1 << 24)
    residual = [integ / 256 - word for integ in loop.integ]
    estimates = [[round(v) for v in ladder.estimates] for ladder in loop.ladders]
    report(f"offset {offset * 100:+.1f} %: estimates {estimates}, residual {residual[0]:.1f}/{residual[1]:.1f} "
           f"words, done after {done_at + 1} symbols")

    # Each load slot is also the first symbol of the next stage, and the self-noise of noiseless
    # 256-QAM leaves a few tens of words after a final stage of 4,096 symbols
    assert done_at + 1 == length
    assert all(abs(value) < 100 for value in residual)
