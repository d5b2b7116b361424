"""Fourth-power frequency estimator model checks"""

import math
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from hd_model import carrier, qam  # noqa: E402

TURN = 1 << 24
RAD = TURN / (2 * math.pi)
HALF_LSB = math.sqrt(2) / 2
# Worst CORDIC gain, by which a rounding error of one step can grow in the steps after it
CORDIC_GAIN = math.prod(math.sqrt(1 + 4.0 ** -i) for i in range(carrier.FE_ITER))
# The loop is closed with zero gains, so only a load moves the frequency
ZERO_GAINS = {"loop_en": 1, "freeze": 0, "kp": (0, 0), "ki": (0, 0), "freq_init": 0}
LEAD = 8


def report(text):
    print(text, flush=True)


def stream(order, count, w, esn0, seed):
    """Symbols of the order whose phase advances by w phase units per symbol, 16-bit integers."""
    rng = np.random.default_rng(seed)
    _, re, im = qam.random_symbols(count, order, rng)
    tx = (re + 1j * im) * np.exp(2j * np.pi * w * np.arange(count) / TURN)
    if esn0 is not None:
        rms = math.sqrt(qam.mean_energy(order) / 10 ** (esn0 / 10) / 2)
        tx = tx + rms * (rng.normal(size=count) + 1j * rng.normal(size=count))
    y_re = np.clip(np.round(tx.real), -32768, 32767).astype(np.int64)
    y_im = np.clip(np.round(tx.imag), -32768, 32767).astype(np.int64)
    return y_re[None], y_im[None]


def run_stage(order, b, n_exp, w, esn0, seed):
    count = LEAD + (1 << (b + n_exp)) + carrier.FE_GAP + 8
    y_re, y_im = stream(order, count, w, esn0, seed)
    ctls, loads = carrier.fe_ladder([(b, n_exp)], LEAD, count)
    out = carrier.run(y_re, y_im, {"carrier": ZERO_GAINS, "slicer": {"order": order}}, build="small", fe_ctl=ctls)
    return out, ctls, loads[0]


def float_stage(z, b, n_exp):
    """Block means, pair products and angle of the stage in double precision, from the same z."""
    u = (z.astype(complex) ** 4) / 2.0 ** 36
    blocks = u.reshape(1 << n_exp, 1 << b).mean(axis=1)
    pairs = blocks[1:] * np.conj(blocks[:-1])
    return u, blocks, pairs, pairs.sum()


def arithmetic_bound(z, b, n_exp):
    """Largest |t - angle| in phase units that the integer arithmetic can cause, for this z.

    s is rounded to within sqrt(2)/2, so u = (s + e)^2 / 2^12 is off by at most
    (sqrt(2) |s| + 1/2) / 2^12 plus its own rounding of sqrt(2)/2. A block mean is off by at
    most the largest error of its symbols plus its rounding. With every mean off by at most e_a,
    P is off by at most sum(|a_k| + |a_k-1|) e_a + (2^N - 1) e_a^2, which turns it by at most the
    arcsine of that over |P|. Normalization drops less than one LSB of each part of a vector of at
    least 2^15 (when it shifts), the CORDIC leaves at most atan(2^-15), each of its 16 steps
    drops less than one LSB of x and y, grown by at most the CORDIC gain and read against the
    normalized modulus, and the angle table is rounded to half a unit per entry.
    """
    u, blocks, pairs, total = float_stage(z, b, n_exp)
    s_mod = np.abs(z.astype(complex) ** 2) / 4096.0
    e_u = (math.sqrt(2) * s_mod + 0.5) / 4096.0 + HALF_LSB
    e_a = float(e_u.max()) + HALF_LSB
    a_mod = np.abs(blocks)
    e_p = float(np.sum(a_mod[1:] + a_mod[:-1])) * e_a + len(pairs) * e_a ** 2
    p_mod = abs(total)
    assert e_p < p_mod, "product sum too small for a bound"
    shift = max(int(max(abs(total.real), abs(total.imag))).bit_length() - 16, 0)
    v_mod = p_mod / 2 ** shift
    angle = math.asin(e_p / p_mod)
    angle += math.sqrt(2) / v_mod if shift else 0.0
    angle += math.atan(2.0 ** -(carrier.FE_ITER - 1))
    angle += carrier.FE_ITER * math.sqrt(2) * CORDIC_GAIN / v_mod
    return angle * RAD + carrier.FE_ITER * 0.5


def spread_bound(z, b, n_exp):
    """Six standard errors of the angle of P in phase units, from the spread of the pair products.

    The products are taken as independent, which overstates the error of the first-order
    terms (the noise of a block enters two neighbouring products with opposite signs).
    """
    _, _, pairs, total = float_stage(z, b, n_exp)
    turned = pairs * np.exp(-1j * np.angle(total))
    return 6 * math.sqrt(float(np.sum(turned.imag ** 2))) / abs(total) * RAD


def stage_case(order, b, n_exp, w, esn0, seed):
    out, ctls, load = run_stage(order, b, n_exp, w, esn0, seed)
    stage = slice(LEAD, LEAD + (1 << (b + n_exp)))
    z = out["r_re"][0, stage] + 1j * out["r_im"][0, stage]
    delta = int(out["delta"][0, load])
    _, _, _, total = float_stage(z, b, n_exp)
    delta_float = math.atan2(total.imag, total.real) * RAD / 2 ** (b + 2)
    arith = arithmetic_bound(z, b, n_exp) / 2 ** (b + 2) + 0.5
    spread = spread_bound(z, b, n_exp) / 2 ** (b + 2) + 1
    return out, load, delta, delta_float, arith, spread


ORDERS = [(0, "QPSK"), (1, "16-QAM"), (3, "256-QAM")]
# Residuals inside half a turn of 4 w 2^B, about half the largest the stage takes
STAGES = [(3, 6, 134218), (6, 5, 20000), (9, 3, 2500)]


@pytest.mark.parametrize("b, n_exp, w", STAGES)
@pytest.mark.parametrize("esn0", [None, 30.0])
@pytest.mark.parametrize("order, name", ORDERS)
def test_fe_stage_estimate(order, name, esn0, b, n_exp, w):
    """One stage returns the residual of the stream, with the sign that lowers the frequency.

    delta must lie within the arithmetic bound of the same estimator in double precision on the
    same rotator output, and within that bound plus six standard errors of the pair products of
    the residual itself.
    """
    noise = "noise-free" if esn0 is None else f"{esn0:.0f} dB"
    for sign in (1, -1):
        residual = sign * w
        out, load, delta, delta_float, arith, spread = stage_case(order, b, n_exp, residual, esn0,
                                                                  seed=100 * b + order + (sign > 0))
        report(f"[fe] {name} {noise} (B, N) = ({b}, {n_exp}) w = {residual}: delta {delta}, double "
               f"{delta_float:.1f}, arithmetic bound {arith:.1f}, spread bound {spread:.1f}")

        # Check the arithmetic against the same estimator in double precision
        assert not out["sat_fe"].any(), "estimator clamped on a nominal stream"
        assert abs(delta - delta_float) <= arith, "integer estimate beyond the arithmetic bound"

        # Check the estimate against the residual of the stream
        assert abs(delta - residual) <= arith + spread, "estimate off the residual"

        # Check that the load lowers the frequency by the estimate, and only there
        freq = out["freq"][0]
        assert np.all(freq[:load] == 0), "frequency moved before the load"
        assert np.all(freq[load:] == -delta), "load did not lower the frequency by delta"
        assert np.sign(delta) == sign, "a stream whose phase advances must lower the frequency"
        assert np.all(out["delta"][0, :LEAD + (1 << (b + n_exp)) - 1] == 0), "delta set before stage_end"


@pytest.mark.parametrize("b, n_exp", [(6, 5), (9, 3)])
def test_fe_alias_beyond_half_turn(b, n_exp):
    """4 w 2^B beyond half a turn reads as w - 2^(22 - B), or w + 2^(22 - B) below minus half."""
    edge = 1 << (21 - b)
    for residual in (edge + edge // 4, -edge - edge // 4):
        out, load, delta, delta_float, arith, spread = stage_case(0, b, n_exp, residual, None, seed=7 + b)
        alias = residual - int(np.sign(residual)) * (1 << (22 - b))
        report(f"[fe] QPSK (B, N) = ({b}, {n_exp}) w = {residual}: delta {delta}, alias {alias}, "
               f"bound {arith + spread:.1f}")
        assert abs(delta - alias) <= arith + spread, "alias not at w - sign(w) 2^(22 - B)"
        assert np.sign(delta) == -np.sign(residual)


def test_fe_cordic_angle():
    """The angle of random vectors of every size and quadrant, against atan2."""
    rng = np.random.default_rng(3)
    worst = 0.0
    for _ in range(20000):
        size = int(rng.integers(1, 43))
        p_re = int(rng.integers(-(1 << size), 1 << size))
        p_im = int(rng.integers(-(1 << size), 1 << size))
        if p_re == 0 and p_im == 0:
            continue
        t = carrier.fe_angle(p_re, p_im)
        assert -(1 << 23) <= t < (1 << 23)
        shift = max(max(abs(p_re), abs(p_im)).bit_length() - 16, 0)
        v_mod = math.hypot(p_re, p_im) / 2 ** shift
        bound = ((math.sqrt(2) / v_mod if shift else 0.0) + math.atan(2.0 ** -15)
                 + 16 * math.sqrt(2) * CORDIC_GAIN / v_mod) * RAD + 8
        error = (t - math.atan2(p_im, p_re) * RAD + TURN / 2) % TURN - TURN / 2
        assert abs(error) <= bound, f"angle of ({p_re}, {p_im}) off by {error:.1f}"
        if v_mod >= 1 << 15:
            worst = max(worst, abs(error))
    report(f"[fe] CORDIC: largest error {worst:.1f} units on normalized vectors")
    assert carrier.fe_angle(0, 0) == 0
    assert abs(carrier.fe_angle(1 << 40, 0)) <= 81
    assert abs(carrier.fe_angle(0, 1 << 40) - (1 << 22)) <= 81
    assert abs(abs(carrier.fe_angle(-(1 << 40), 0)) - (1 << 23)) <= 81


def test_fe_cordic_stays_in_width():
    """x and y of the CORDIC fit 19 bits for the extreme normalized vectors."""
    extremes = [(-(1 << 16), -(1 << 16)), (-(1 << 16), (1 << 16) - 1), ((1 << 16) - 1, (1 << 16) - 1),
                ((1 << 16) - 1, -(1 << 16)), (-(1 << 16), 0), (0, -(1 << 16))]
    for x0, y0 in extremes:
        x, y = (-x0, -y0) if x0 < 0 else (x0, y0)
        for i in range(carrier.FE_ITER):
            x, y = (x + (y >> i), y - (x >> i)) if y >= 0 else (x - (y >> i), y + (x >> i))
            assert -(1 << 18) <= x < (1 << 18) and -(1 << 18) <= y < (1 << 18), (x0, y0, i)
    report("[fe] CORDIC x and y fit 19 bits at the extreme vectors")


def test_fe_clamps_count():
    """s clamps on its symbol, a on the block_end symbol, and only with acc.

    A clamped s gives a fourth power above 2^21, so its block mean clamps as well.
    """
    count = LEAD + 64 + carrier.FE_GAP + 8
    y_re = np.full(count, 2048, np.int64)
    y_im = np.full(count, 2048, np.int64)
    # s.re clamps above 2^17 * 2^12, s.im above 2^17 * 2^11
    big = [LEAD + 3, LEAD + 20, LEAD + 21]
    y_re[big], y_im[big] = 32000, 100
    y_re[LEAD - 2], y_im[LEAD - 2] = 32000, 0
    # A block of 8 at modulus 12000 clamps its mean but not s
    y_re[LEAD + 40: LEAD + 48], y_im[LEAD + 40: LEAD + 48] = 12000, 0
    ctls, _ = carrier.fe_ladder([(3, 3)], LEAD, count)
    out = carrier.run(y_re[None], y_im[None], {"carrier": ZERO_GAINS, "slicer": {"order": 0}}, build="small",
                      fe_ctl=ctls)
    flagged = np.flatnonzero(out["sat_fe"][0]).tolist()
    report(f"[fe] clamp flags at {flagged}")
    assert flagged == [LEAD + 3, LEAD + 7, LEAD + 20, LEAD + 21, LEAD + 23, LEAD + 47]

    # Check the clamped values
    s_im = (32000 * 100 + 1024) >> 11
    assert carrier.fe_fourth_power(32000, 100) == ((131071 ** 2 - s_im ** 2 + 2048) >> 12,
                                                   (131071 * s_im + 1024) >> 11, True)
    assert carrier.fe_fourth_power(12000, 0) == ((35156 ** 2 + 2048) >> 12, 0, False)
    assert carrier.fe_block_mean(8 * 301746, -8 * 300000, 3) == (131071, -131072, True)
    assert carrier.fe_block_mean(-5, 7, 0) == (-5, 7, False)
    assert carrier.fe_block_mean(-12, 13, 3) == (-1, 2, False)


def test_fe_one_block_stage_and_delta_hold():
    """A stage of one block gives delta 0, and delta holds until the next stage_end."""
    count = 400
    y_re, y_im = stream(0, count, 3000, None, seed=5)
    ctls, loads = carrier.fe_ladder([(4, 3), (5, 0), (3, 2)], LEAD, count)
    out = carrier.run(y_re, y_im, {"carrier": ZERO_GAINS, "slicer": {"order": 0}}, build="small", fe_ctl=ctls)
    deltas = out["delta"][0]
    first = int(deltas[loads[0]])
    report(f"[fe] ladder loads at {loads}, deltas {first}, {int(deltas[loads[1]])}, {int(deltas[loads[2]])}")
    assert abs(first - 3000) <= 4
    assert np.all(deltas[LEAD + 127: loads[0] + 32 - 1] == first)
    assert deltas[loads[1]] == 0
    freq = out["freq"][0]
    assert freq[loads[0]] == -first and freq[loads[1]] == -first
    assert freq[loads[2]] == -first - deltas[loads[2]]


def test_fe_load_needs_closed_loop():
    """load moves the integrator only with loop_en 1 and freeze 0."""
    count = LEAD + 64 + carrier.FE_GAP + 8
    y_re, y_im = stream(0, count, 5000, None, seed=9)
    ctls, loads = carrier.fe_ladder([(3, 3)], LEAD, count)
    for loop_en, freeze, moved in ((1, 0, True), (0, 0, False), (1, 1, False)):
        cfg = dict(ZERO_GAINS, loop_en=loop_en, freeze=freeze, freq_init=-77)
        out = carrier.run(y_re, y_im, {"carrier": cfg, "slicer": {"order": 0}}, build="small", fe_ctl=ctls)
        delta = int(out["delta"][0, loads[0]])
        want = -77 - delta if moved else -77
        report(f"[fe] loop_en {loop_en} freeze {freeze}: delta {delta}, frequency {out['freq'][0, loads[0]]}")
        assert delta != 0 and out["freq"][0, loads[0]] == want and out["freq"][0, -1] == want


def test_fe_quiet_and_restart_keep():
    """quiet zeroes the entries, a restart keeps the integrator of a polarization with keep 1."""
    count = 300
    rng = np.random.default_rng(11)
    _, re, im = qam.random_symbols(2 * count, 0, rng)
    tx = (re + 1j * im).reshape(2, count) * np.exp(2j * np.pi * 4000 * np.arange(count) / TURN)
    y_re, y_im = np.rint(tx.real).astype(np.int64), np.rint(tx.imag).astype(np.int64)
    cfg = {"carrier": {"loop_en": 1, "kp": (10, 2), "ki": (10, 8), "freq_init": 33}, "slicer": {"order": 0}}

    # Check that quiet holds the loop filter
    quiet = [carrier.FeCtl(quiet=int(50 <= n < 150)) for n in range(count)]
    out = carrier.run(y_re, y_im, cfg, fe_ctl=quiet)
    assert np.all(out["u"][:, 50:150] == 0) and np.any(out["u"][:, :50] != 0)
    held = out["freq"][:, 50 + 8: 150 + 8]
    assert np.all(held == held[:, :1]), "frequency moved while the entries were quiet"
    assert np.any(out["freq"][:, 150 + 8:] != held[:, :1])

    # Check keep per polarization at a restart
    plain = carrier.run(y_re, y_im, cfg)
    kept = carrier.run(y_re, y_im, cfg, restarts=[200], restart_keep={200: (1, 0)})
    report(f"[fe] restart at 200: frequency before {plain['freq'][:, 199].tolist()}, "
           f"after {kept['freq'][:, 200].tolist()}")
    assert kept["freq"][0, 200] == plain["freq"][0, 199]
    assert kept["freq"][1, 200] == 33
    assert np.all(kept["phi"][:, 200] == kept["freq"][:, 200] & 0xFFFFFF), "phase did not start from zero"
    assert np.all(kept["freq"][:, 200: 200 + carrier.D_CAR] == kept["freq"][:, 200:201]), "entries not dropped"


@pytest.mark.xfail(strict=True, reason="the (3, 6) stage leaves 6 of 200 residuals of 256-QAM at "
                   "30 dB beyond the half turn of the (6, 5) stage after it, largest 63,358")
def test_fe_default_ladder_first_residual_256():
    """After the first stage of the earlier reset ladder, 256-QAM at +-1% leaves a residual that the
    second one takes.

    The (6, 5) stage reads residuals up to 2^(21 - 6) = 32768 phase units per symbol without alias.
    """
    limit = 1 << (21 - 6)
    errors = []
    for seed in range(200):
        residual = 167772 if seed % 2 else -167772
        _, _, delta, _, _, _ = stage_case(3, 3, 6, residual, 30.0, seed=1000 + seed)
        errors.append(residual - delta)
    errors = np.abs(errors)
    report(f"[fe] 256-QAM 30 dB after (3, 6): residual rms {np.sqrt(np.mean(errors ** 2)):.0f}, largest "
           f"{errors.max()}, {int(np.sum(errors >= limit))} of {errors.size} at or beyond {limit}")
    assert np.all(errors < limit)


def test_fe_reset_ladder_first_residual_256():
    """After the first stage of the reset ladder, (3, 7), 256-QAM at +-1% leaves a residual that the
    (5, 6) stage after it reads without alias, up to 2^(21 - 5) = 65536 phase units per symbol."""
    limit = 1 << (21 - 5)
    errors = []
    for seed in range(200):
        residual = 167772 if seed % 2 else -167772
        _, _, delta, _, _, _ = stage_case(3, 3, 7, residual, 30.0, seed=1000 + seed)
        errors.append(residual - delta)
    errors = np.abs(errors)
    report(f"[fe] 256-QAM 30 dB after (3, 7): residual rms {np.sqrt(np.mean(errors ** 2)):.0f}, largest "
           f"{errors.max()}, {int(np.sum(errors >= limit))} of {errors.size} at or beyond {limit}")
    assert np.all(errors < limit)
