from fractions import Fraction
from pathlib import Path
import math
import re

import numpy as np
import pytest

import czf_channel as ch
import czf_float as fp
import czf_model as model

# EXACT REFERENCE


def exact_value(x):
    x = int(x)
    sign, exponent, fraction = (x >> 24) & 1, (x >> 16) & 0xFF, x & 0xFFFF
    if exponent == 0:
        return Fraction(0)
    value = Fraction((1 << 16) | fraction, 1 << 16) * Fraction(2) ** (exponent - 127)
    return -value if sign else value


def exact_round(value):
    """Round a rational to the format: 17-bit significand, ties to even, flush and saturate."""
    if value == 0:
        return 0, False
    sign = 1 if value < 0 else 0
    magnitude = abs(value)
    exponent = math.floor(math.log2(magnitude.numerator) - math.log2(magnitude.denominator))
    while Fraction(2) ** exponent > magnitude:
        exponent -= 1
    while Fraction(2) ** (exponent + 1) <= magnitude:
        exponent += 1
    scaled = magnitude / Fraction(2) ** (exponent - 16)
    whole = scaled.numerator // scaled.denominator
    rest = scaled - whole
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole % 2 == 1):
        whole += 1
    if whole == 1 << 17:
        whole >>= 1
        exponent += 1
    biased = exponent + 127
    if biased < 1:
        return 0, False
    if biased > 255:
        return (sign << 24) | fp.FP_MAX, True
    return (sign << 24) | (biased << 16) | (whole & 0xFFFF), False


def random_floats(rng, count, exponents=(1, 255)):
    sign = rng.integers(0, 2, count)
    exponent = rng.integers(exponents[0], exponents[1] + 1, count)
    fraction = rng.integers(0, 1 << 16, count)
    return (sign << 24) | (exponent << 16) | fraction


def operand_sets(rng, count):
    sets = []
    # wide exponents, near exponents and cancellation
    a = random_floats(rng, count)
    sets.append((a, random_floats(rng, count)))
    near = random_floats(rng, count, (100, 140))
    other = (near + rng.integers(-40, 40, count) * (1 << 16)) & fp.FP_MASK
    sets.append((near, other))
    flip = near ^ (rng.integers(0, 2, count) << 24)
    sets.append((near, (flip + rng.integers(-3, 4, count)) & fp.FP_MASK))
    small = random_floats(rng, count, (1, 20))
    sets.append((small, random_floats(rng, count, (100, 150))))
    large = random_floats(rng, count, (200, 255))
    sets.append((large, random_floats(rng, count, (120, 255))))
    zero = rng.integers(0, 1 << 16, count) | (rng.integers(0, 2, count) << 24)
    sets.append((zero, a))
    return sets


# FLOAT UNITS


def test_add_against_fractions():
    rng = np.random.default_rng(11)
    for a, b in operand_sets(rng, 4000):
        y, overflow = fp.add(a, b)
        for i in range(len(a)):
            expect, flag = exact_round(exact_value(a[i]) + exact_value(b[i]))
            assert (int(y[i]), bool(overflow[i])) == (expect, flag), (hex(a[i]), hex(b[i]))


def test_mul_against_fractions():
    rng = np.random.default_rng(12)
    for a, b in operand_sets(rng, 4000):
        y, overflow = fp.mul(a, b)
        for i in range(len(a)):
            expect, flag = exact_round(exact_value(a[i]) * exact_value(b[i]))
            assert (int(y[i]), bool(overflow[i])) == (expect, flag), (hex(a[i]), hex(b[i]))


def test_add_ties_to_even():
    one = fp.FP_ONE
    # 1 + 2^-17 is a tie that stays at 1; 1 + 3 * 2^-17 rounds up to the even neighbour
    half_ulp = (127 - 17) << 16
    assert int(fp.add(one, half_ulp)[0]) == one
    three_half = ((127 - 16) << 16) | 0x8000
    assert int(fp.add(one, three_half)[0]) == one + 2


def test_flush_and_saturate():
    tiny = 1 << 16  # 2^-126
    assert int(fp.mul(tiny, (126 << 16))[0]) == 0  # 2^-127 flushes
    assert int(fp.mul(tiny, fp.FP_ONE)[0]) == tiny
    y, overflow = fp.mul(fp.FP_MAX, fp.FP_MAX | fp.SIGN_BIT)
    assert int(y) == fp.FP_MAX | fp.SIGN_BIT and bool(overflow)
    y, overflow = fp.add(fp.FP_MAX, fp.FP_MAX)
    assert int(y) == fp.FP_MAX and bool(overflow)
    assert int(fp.add(fp.FP_ONE, fp.FP_ONE | fp.SIGN_BIT)[0]) == 0
    assert int(fp.neg(0x1000000)) == 0


def test_recip_matches_note_figures():
    fraction = np.arange(1, 1 << 16)
    y, z = fp.recip_core(fraction)
    assert ((y >= 1 << 33) & (y < 1 << 34)).all()
    assert ((z >= 1 << 16) & (z < 1 << 17)).all()
    ideal = 2.0 ** 33 / (fraction + 65536.0)
    error = np.abs(z - ideal)
    assert error.max() < 0.5221
    assert (error > 0.5).sum() == 257
    assert model.SIN_TABLE.shape == (257,)
    assert int(fp.recip(127 << 16)[0]) == 127 << 16
    assert int(fp.recip(fp.FP_ONE | fp.SIGN_BIT | 0x8000)[0]) == fp.SIGN_BIT | (126 << 16) | 0x5555
    y, overflow = fp.recip(0x1234)
    assert int(y) == fp.FP_MAX and bool(overflow)
    assert int(fp.recip(254 << 16)[0]) == 0


def test_rsqrt_matches_note_figures():
    worst = 0.0
    misses = 0
    for exponent in (127, 128):
        fraction = np.arange(0, 1 << 16)
        y, z = fp.rsqrt_core(np.full_like(fraction, exponent), fraction)
        used = ~((fraction == 0) & (exponent % 2 == 1))
        assert ((y[used] >= 1 << 33) & (y[used] < 1 << 34)).all()
        assert ((z[used] >= 1 << 16) & (z[used] < 1 << 17)).all()
        parity = 1 - exponent % 2
        ideal = 2.0 ** 17 / np.sqrt((fraction + 65536.0) / 65536.0 * 2 ** parity)
        error = np.abs(z - ideal)[used]
        worst = max(worst, error.max())
        misses += int((error > 0.5).sum())
    assert worst < 0.517
    assert misses == 773
    assert int(fp.rsqrt(129 << 16)[0]) == 126 << 16  # 1/sqrt(4)
    y, overflow = fp.rsqrt(fp.FP_ONE | fp.SIGN_BIT)
    assert int(y) == fp.FP_MAX and bool(overflow)


def test_rsqrt_close_to_exact():
    rng = np.random.default_rng(3)
    x = random_floats(rng, 20000) & ~fp.SIGN_BIT
    y = fp.to_float(fp.rsqrt(x)[0])
    exact = 1 / np.sqrt(fp.to_float(x))
    assert (np.abs(y / exact - 1) < 2 ** -16 * 0.52 * 2).all()


def test_q11_rounding():
    values = [0.5, -0.5, 2 ** -12, 3 * 2 ** -12, -3 * 2 ** -12, 2047 / 2048, 2047.5 / 2048, -1.0, -1.0 - 2 ** -12, -1.0 - 2 ** -11, 0.0]
    q, sat = fp.to_q11(fp.from_float(values))
    assert list(q) == [1024, -1024, 0, 2, -2, 2047, 2047, -2048, -2048, -2048, 0]
    assert list(sat) == [False] * 6 + [True, False, False, True, False]


def test_tree_order():
    # the tree is not associative, so a wrong order shows
    big = fp.from_float(2.0 ** 20)
    terms = np.array([big, fp.FP_ONE, fp.neg(big), fp.FP_ONE, 0, 0, 0, 0])
    total, _ = fp.sum8(terms)
    ones = fp.add(big, fp.FP_ONE)[0]
    expect = fp.add(fp.add(ones, fp.add(fp.neg(big), fp.FP_ONE)[0])[0], 0)[0]
    assert int(total) == int(expect)


def test_cmul_matches_complex():
    rng = np.random.default_rng(4)
    x = fp.from_complex(rng.standard_normal(1000) + 1j * rng.standard_normal(1000))
    y = fp.from_complex(rng.standard_normal(1000) + 1j * rng.standard_normal(1000))
    z, _ = fp.cmul(x, y, conj_y=True)
    exact = fp.to_complex(x) * np.conj(fp.to_complex(y))
    assert np.abs(fp.to_complex(z) - exact).max() < 1e-3 * np.abs(exact).max()


# ANGLES AND V


def test_sin_table():
    for index in range(0, 1024, 7):
        s, c = model.sin_cos(index)
        assert abs(fp.to_float(s) - math.sin(2 * math.pi * index / 1024)) < 2 ** -16
        assert abs(fp.to_float(c) - math.cos(2 * math.pi * index / 1024)) < 2 ** -16


@pytest.mark.parametrize("nt", range(2, 9))
def test_decomposition_round_trip(nt):
    rng = np.random.default_rng(nt)
    for nc in range(1, min(4, nt) + 1):
        v = ch.random_unitary(rng, 100, nt, nc)
        phi, psi = ch.decompose(v)
        assert np.abs(ch.rebuild(phi, psi, nt, nc) - ch.phase_normalised(v)).max() < 1e-12
        for codebook in ch.CODEBOOKS:
            phi_code, psi_code = ch.quantise(phi, psi, codebook)
            rebuilt = ch.rebuild(*ch.dequantise(phi_code, psi_code, codebook), nt, nc)
            b_psi, b_phi = codebook
            step = math.pi / 2 ** b_phi + math.pi / 2 ** (b_psi + 2)
            bound = step * ch.angle_count(nt, nc) / 2
            assert np.abs(rebuilt - ch.phase_normalised(v)).max() < bound


@pytest.mark.parametrize("nt", range(1, 9))
def test_bit_true_v(nt):
    rng = np.random.default_rng(100 + nt)
    for nc in range(1, min(4, nt) + 1):
        channel = ch.rayleigh(rng, 200, nc, nt)
        v = ch.steering(channel, nc)
        phi, psi = ch.decompose(v)
        phi_code, psi_code = ch.quantise(phi, psi, (7, 9))
        phi_idx = np.zeros((200, 8, 8), dtype=np.int64)
        psi_idx = np.zeros((200, 8, 8), dtype=np.int64)
        m = min(nc, nt - 1)
        phi_idx[:, :nt - 1, :m] = model.phi_index(phi_code[:, :nt - 1, :m], 9)
        psi_idx[:, :nt, :m] = model.psi_index(psi_code[:, :nt, :m], 7)
        bit_true, overflow = model.rebuild_v(phi_idx, psi_idx, nt, nc)
        assert not overflow.any()
        vq = fp.to_complex(bit_true)

        # orthonormal within 2^-10
        gram = np.conj(vq).transpose(0, 2, 1) @ vq
        assert np.abs(gram - np.eye(nc)).max() < 2 ** -10

        # same V as the float64 rebuild of the same angles
        rebuilt = ch.rebuild(*ch.dequantise(phi_code, psi_code, (7, 9)), nt, nc)
        assert np.abs(vq - rebuilt).max() < 2 ** -12


def test_givens_order_matters():
    # Nt = 2, Nc = 1 with phi11 and psi21: V = [e^{j phi} cos psi, sin psi]
    phi = np.zeros((1, 8, 8), dtype=np.int64)
    psi = np.zeros((1, 8, 8), dtype=np.int64)
    phi[0, 0, 0] = 256  # pi/2
    psi[0, 1, 0] = 64  # pi/8
    v, _ = model.rebuild_v(phi, psi, 2, 1)
    value = fp.to_complex(v)[0, :, 0]
    assert abs(value[0] - 1j * math.cos(math.pi / 8)) < 2 ** -15
    assert abs(value[1] - math.sin(math.pi / 8)) < 2 ** -15


# GAUSS-JORDAN AND WEIGHTS


def random_h(rng, groups, nt, ncs, correlated=False):
    vs = []
    for nc in ncs:
        make = ch.correlated if correlated else ch.rayleigh
        v = ch.steering(make(rng, groups, nc, nt), nc)
        phi, psi = ch.decompose(v)
        phi_code, psi_code = ch.quantise(phi, psi, (7, 9))
        phi_idx, psi_idx = model.angle_indices(phi_code, psi_code, nt, nc, (7, 9))
        vs.append(model.rebuild_v(phi_idx, psi_idx, nt, nc)[0])
    return model.stack_h(vs)


def test_gauss_jordan_against_numpy():
    rng = np.random.default_rng(21)
    for ncs in ([1] * 8, [2, 2, 2, 2], [4, 4], [1, 2, 1], [3]):
        k = sum(ncs)
        h = random_h(rng, 300, 8, ncs)
        g, _ = model.gram(h, k, 8, 0)
        x, flagged, overflow, _ = model.gauss_jordan(g, 0)
        gc = fp.to_complex(g)
        cond = np.linalg.cond(gc)
        xc = fp.to_complex(x)
        inverse = np.linalg.inv(gc)
        error = np.linalg.norm(xc - inverse, axis=(1, 2), ord=2) / np.linalg.norm(inverse, axis=(1, 2), ord=2)
        # 17-bit significands: relative error within 2^-14 times the condition number of G
        assert (error < 2 ** -14 * cond).all()
        assert not flagged.any() and not overflow.any()


def test_gram_is_hermitian():
    rng = np.random.default_rng(22)
    h = random_h(rng, 50, 6, [2, 2])
    g, _ = model.gram(h, 4, 6, fp.from_float(0.25))
    gc = fp.to_complex(g)
    assert np.array_equal(gc, np.conj(gc.transpose(0, 2, 1)))
    assert (np.diagonal(gc, axis1=1, axis2=2).imag == 0).all()


def test_singular_group_flagged():
    rng = np.random.default_rng(23)
    h = random_h(rng, 20, 8, [1, 1, 1])
    h[0][:, 1] = h[0][:, 0]
    h[1][:, 1] = h[1][:, 0]
    result = model.weights(h, 3, 8, lam=0, threshold=fp.from_float(2.0 ** -10))
    assert result.flagged.all()
    # matched filter: W is H^H, scaled per column
    w = fp.to_complex(result.w)[:, :8, :3]
    hc = fp.to_complex(h)[:, :3, :8]
    assert np.array_equal(w, np.conj(hc).transpose(0, 2, 1))


def test_weights_null_other_streams():
    rng = np.random.default_rng(24)
    h = random_h(rng, 500, 8, [1] * 8)
    result = model.weights(h, 8, 8)
    hc = fp.to_complex(h)
    w = fp.to_complex(result.w)
    product = hc @ w
    leak = np.abs(product - np.eye(8) * np.diagonal(product, axis1=1, axis2=2)[:, None, :]) ** 2
    ratio = leak.sum(axis=1) / np.abs(np.diagonal(product, axis1=1, axis2=2)) ** 2
    assert np.percentile(10 * np.log10(ratio + 1e-30), 99) < -60


def test_su_weights_are_v():
    rng = np.random.default_rng(25)
    h = random_h(rng, 50, 4, [2])
    result = model.weights(h, 2, 4, su=True, gain=fp.FP_ONE)
    hc = fp.to_complex(h)[:, :2, :4]
    expect = np.conj(hc).transpose(0, 2, 1)
    q = result.q11[:, :4, :2, 0] + 1j * result.q11[:, :4, :2, 1]
    assert np.abs(q / 2048 - expect).max() < 2 ** -10
    assert (result.q11[:, 4:] == 0).all() and (result.q11[:, :, 2:] == 0).all()


def test_frobenius_normalisation():
    rng = np.random.default_rng(26)
    h = random_h(rng, 50, 8, [2, 2])
    result = model.weights(h, 4, 8, frobenius=True)
    q = (result.q11[..., 0] + 1j * result.q11[..., 1]) / 2048
    total = (np.abs(q) ** 2).sum(axis=(1, 2))
    assert np.abs(total - 1).max() < 0.01
    assert (result.scale[:, 0] == result.scale[:, 3]).all()


# TONE PATH


def tone_setup(shift=11, ant_mask=0xFF, lanes=None):
    words = np.zeros((4, model.NANT, 8, 2), dtype=np.int64)
    tone_map = np.zeros(4096, dtype=np.int64)
    tone_map[:256] = (1 << 11) | (np.arange(256) % 4)
    cfg = model.PpduCfg(False, 0, 0, 0, ant_mask, lanes if lanes is not None else {0: 0, 1: 1}, shift, 4)
    return words, tone_map, cfg


def test_tone_hand_computed():
    words, tone_map, cfg = tone_setup()
    # antenna 0: w(0,0) = 1000 + 500j, w(0,1) = -300 + 0j; antenna 3: w(3,1) = 2047 - 2048j
    words[2, 0, 0] = [1000, 500]
    words[2, 0, 1] = [-300, 0]
    words[2, 3, 1] = [2047, -2048]
    lanes = np.zeros((1, 8, 2), dtype=np.int64)
    lanes[0, 0] = [2048, -1024]
    lanes[0, 1] = [100, 3]
    out = model.precode(cfg, words, tone_map, [2], lanes)
    # y0 = (2048 - 1024j)(1000 + 500j) + (100 + 3j)(-300) = 2560000 - 300j... exact integers
    re0 = 2048 * 1000 - (-1024) * 500 + 100 * -300
    im0 = 2048 * 500 + (-1024) * 1000 + 3 * -300
    assert list(out[0, 0]) == [(re0 + 1024) >> 11, (im0 + 1024) >> 11]
    re3 = 100 * 2047 - 3 * -2048
    im3 = 100 * -2048 + 3 * 2047
    assert list(out[0, 3]) == [(re3 + 1024) >> 11, (im3 + 1024) >> 11]
    assert list(out[0, 3]) == [103, -97]


def test_tone_rounding_saturation_and_mask():
    words, tone_map, cfg = tone_setup(shift=1, ant_mask=0x0F)
    words[1, 0, 0] = [3, 0]
    words[1, 1, 0] = [-3, 0]
    words[1, 2, 0] = [2047, 0]
    words[1, 5, 0] = [5, 0]
    lanes = np.zeros((1, 8, 2), dtype=np.int64)
    lanes[0, 0] = [1, 0]
    counts = model.ToneCounts()
    out = model.precode(cfg, words, tone_map, [1], lanes, counts)
    # (3 + 1) >> 1 = 2 and (-3 + 1) >> 1 = -1: the shift rounds half up
    assert out[0, 0, 0] == 2 and out[0, 1, 0] == -1
    assert out[0, 5, 0] == 0  # outside the mask
    lanes[0, 0] = [32767, 0]
    out = model.precode(cfg, words, tone_map, [1], lanes, counts)
    assert out[0, 2, 0] == 32767 and counts.saturated == 1


def test_tone_unoccupied_range_and_groups():
    words, tone_map, cfg = tone_setup(shift=0)
    words[:, 0, 0] = [1, 0]
    tone_map[5] = 2  # unoccupied
    tone_map[6] = (1 << 11) | 9  # group above Ngroups
    lanes = np.ones((4, 8, 2), dtype=np.int64)
    counts = model.ToneCounts()
    out = model.precode(cfg, words, tone_map, [4, 5, 6, 300], lanes, counts)
    assert list(out[:, 0, 0]) == [1, 0, 0, 0]
    assert counts.range_errors == 1


# INTERPOLATION

CORNER_WORDS = (-2048, -2047, -1025, -1024, -129, -128, -2, -1, 0, 1, 2, 127, 128, 1023, 1024, 2046, 2047)


def lerp_exact(w0, w1, alpha):
    """Nearest integer to (1 - alpha/256) w0 + (alpha/256) w1, halves rounded up."""
    return math.floor(Fraction((256 - alpha) * w0 + alpha * w1, 256) + Fraction(1, 2))


def word_pairs(rng, count):
    corners = np.array(CORNER_WORDS)
    w0, w1 = np.meshgrid(corners, corners, indexing="ij")
    spread = rng.integers(-2048, 2048, size=(2, count))
    return np.concatenate([w0.ravel(), spread[0]]), np.concatenate([w1.ravel(), spread[1]])


def test_interpolate_against_fractions():
    rng = np.random.default_rng(11)
    w0, w1 = word_pairs(rng, 2000)
    for alpha in range(256):
        got = model.interpolate(w0, w1, alpha)
        expect = [lerp_exact(int(a), int(b), alpha) for a, b in zip(w0, w1)]
        assert list(got) == expect, alpha


def test_interpolate_between_and_ends():
    rng = np.random.default_rng(12)
    w0, w1 = word_pairs(rng, 20000)
    low = np.minimum(w0, w1)
    high = np.maximum(w0, w1)
    for alpha in range(256):
        got = model.interpolate(w0, w1, alpha)
        assert ((got >= low) & (got <= high)).all(), alpha
        assert ((got >= -2048) & (got <= 2047)).all()
    assert (model.interpolate(w0, w1, 0) == w0).all()
    # 255/256 of the way with a step of at most 4,095 stays within 16 of w1
    assert (np.abs(model.interpolate(w0, w1, 255) - w1) <= 16).all()
    assert model.interpolate(-2048, 2047, 128) == 0 and model.interpolate(2047, -2048, 128) == 0
    assert model.interpolate(-2048, 2047, 1) == -2032 and model.interpolate(2047, -2048, 1) == 2031
    assert model.interpolate(0, 1, 128) == 1 and model.interpolate(1, 0, 128) == 1
    assert model.interpolate(0, -1, 128) == 0 and model.interpolate(-1, 0, 128) == 0


def test_tmap_fields_and_stored_bits():
    assert model.tmap_stored(0xFFFFFFFF) == 0x00FF0BFF
    assert model.tmap_stored(0xFF00F400) == 0
    assert model.tmap_value(1, 0x3FF, 0xFF) == 0x00FF0BFF
    assert model.tmap_value(0, 5, 0x80) == 0x00800005
    occupied, group, alpha = model.tmap_fields([0xFFFFFFFF, 0x00010805])
    assert list(occupied) == [True, True] and list(group) == [1023, 5] and list(alpha) == [255, 1]
    assert model.VERSION_VALUE == 0x00020001


def random_bank(rng, ngroups, size=None):
    return rng.integers(-2048, 2048, size=(size or ngroups, model.NANT, 8, 2))


def product_exact(cfg, weight, lanes):
    """Output of one tone by Python integers from its (16, 8, 2) weight."""
    out = []
    for p in range(model.NANT):
        parts = []
        for part in range(2):
            y = 0
            for lane, column in cfg.lane_column.items():
                xr, xi = int(lanes[lane, 0]), int(lanes[lane, 1])
                wr, wi = int(weight[p, column, 0]), int(weight[p, column, 1])
                y += xr * wr - xi * wi if part == 0 else xr * wi + xi * wr
            if cfg.shift:
                y = math.floor(Fraction(y, 1 << cfg.shift) + Fraction(1, 2))
            y = min(max(y, -32768), 32767)
            parts.append(y if (cfg.ant_mask >> p) & 1 else 0)
        out.append(parts)
    return out


def test_tone_interpolated_against_exact():
    rng = np.random.default_rng(13)
    ngroups = 6
    words = random_bank(rng, ngroups)
    cfg = model.PpduCfg(False, 0, 0, 0, 0b1001011010111101, {0: 0, 1: 3, 2: 7, 3: 5}, 9, ngroups)
    tone_map = np.zeros(4096, dtype=np.int64)
    alphas = rng.integers(0, 256, size=256)
    alphas[:8] = [0, 1, 127, 128, 129, 254, 255, 64]
    groups = rng.integers(0, ngroups, size=256)
    tone_map[:256] = [model.tmap_value(1, int(g), int(a)) for g, a in zip(groups, alphas)]
    lanes = rng.integers(-32768, 32768, size=(256, 8, 2))
    out = model.precode(cfg, words, tone_map, np.arange(256), lanes)
    for tone in range(256):
        g, a = int(groups[tone]), int(alphas[tone])
        upper = words[g + 1] if g + 1 < ngroups else None
        weight = np.empty((model.NANT, 8, 2), dtype=np.int64)
        for index in np.ndindex(model.NANT, 8, 2):
            w0 = int(words[g][index])
            weight[index] = w0 if upper is None else lerp_exact(w0, int(upper[index]), a)
        assert out[tone].tolist() == product_exact(cfg, weight, lanes[tone]), tone


def release_1_0_precode(cfg, words, tone_map, tone_index, lanes):
    """The tone product with the word of the tone's own group, as release 1.0 computed it."""
    out = np.zeros((len(tone_index), model.NANT, 2), dtype=np.int64)
    for n, t in enumerate(tone_index):
        entry = int(tone_map[t])
        if t >= model.nfft_tones(cfg.nfft_code) or not entry >> 11 & 1 or (entry & 0x3FF) >= cfg.ngroups:
            continue
        out[n] = product_exact(cfg, words[entry & 0x3FF], lanes[n])
    return out


def test_alpha_zero_is_release_1_0():
    rng = np.random.default_rng(14)
    ngroups = 9
    words = random_bank(rng, ngroups)
    cfg = model.PpduCfg(False, 0, 0, 0, 0xFFFF, {s: s for s in range(8)}, 11, ngroups)
    tone_map = np.zeros(4096, dtype=np.int64)
    tone_map[:256] = (1 << 11) | rng.integers(0, 12, size=256)
    tone_map[rng.integers(0, 256, size=20)] &= 0x3FF
    lanes = rng.integers(-32768, 32768, size=(300, 8, 2))
    index = np.concatenate([np.arange(256), rng.integers(256, 4096, size=44)])
    counts = model.ToneCounts()
    out = model.precode(cfg, words, tone_map, index, lanes, counts)
    assert (out == release_1_0_precode(cfg, words, tone_map, index, lanes)).all()
    assert counts.range_errors == 44
    # junk in the reserved bits changes nothing
    junk = tone_map | (rng.integers(0, 256, size=4096) << 24) | (rng.integers(0, 16, size=4096) << 12) | (
        rng.integers(0, 2, size=4096) << 10)
    assert (model.precode(cfg, words, junk, index, lanes) == out).all()


def single_weight(words, group, alpha, ngroups, occupied=1):
    """Weight of one tone through precode: 2^shift on lane s of a shift-0 tone gives column s."""
    cfg = model.PpduCfg(False, 0, 0, 4, 0xFFFF, {0: 0}, 0, ngroups)
    tone_map = np.zeros(4096, dtype=np.int64)
    tone_map[7] = model.tmap_value(occupied, group, alpha)
    lanes = np.zeros((1, 8, 2), dtype=np.int64)
    lanes[0, 0] = [1, 0]
    return model.precode(cfg, words, tone_map, [7], lanes)[0]


def test_last_group_forced():
    rng = np.random.default_rng(15)
    words = random_bank(rng, 4, size=1024)
    for alpha in (1, 128, 255):
        # group 3 of four: the word past the bank's groups is never read
        assert (single_weight(words, 3, alpha, 4) == words[3, :, 0]).all()
        expect = model.interpolate(words[2, :, 0], words[3, :, 0], alpha)
        assert (single_weight(words, 2, alpha, 4) == expect).all()
    # a bank holding only its own groups: no index past them is formed
    short = words[:4]
    assert (single_weight(short, 3, 255, 4) == words[3, :, 0]).all()
    assert (single_weight(words[:1], 0, 200, 1) == words[0, :, 0]).all()
    # zeroed tones stay zero whatever their alpha
    assert (single_weight(words, 2, 200, 4, occupied=0) == 0).all()
    assert (single_weight(words, 5, 200, 4) == 0).all()


def test_group_1023():
    rng = np.random.default_rng(16)
    words = random_bank(rng, 1024)
    # Ngroups 1,024: g + 1 = 1,024 is not wrapped to group 0
    assert (single_weight(words, 1023, 255, 1024) == words[1023, :, 0]).all()
    expect = model.interpolate(words[1022, :, 0], words[1023, :, 0], 255)
    assert (single_weight(words, 1022, 255, 1024) == expect).all()
    # Ngroups 1,023: group 1,023 is past the bank and gives zero data, 1,022 is forced
    assert (single_weight(words, 1023, 255, 1023) == 0).all()
    assert (single_weight(words, 1022, 255, 1023) == words[1022, :, 0]).all()
    expect = model.interpolate(words[1021, :, 0], words[1022, :, 0], 9)
    assert (single_weight(words, 1021, 9, 1023) == expect).all()


def test_map_write_and_read_back_mask():
    import make_case
    case = make_case.Case("mask", 1, "mask", [])
    case.map_write(2, 17, 0xFFFFFFFF)
    case.map_write(2, 18, 0xA5F7FEC3)
    case.map_read(2, 17)
    case.map_read(2, 18)
    assert case.tone_maps[2][17] == 0x00FF0BFF and case.tone_maps[2][18] == 0x00F70AC3
    assert case.firmware[-2:] == ["read 18044 ff0bff ffffffff", "read 18048 f70ac3 ffffffff"]
    case.program_tone_map(3, np.full(256, 0xFFFFFFFF, dtype=np.int64), 256)
    assert (case.tone_maps[3][:256] == 0x00FF0BFF).all() and (case.tone_maps[3][256:] == 0).all()
    assert case.firmware[-1] == "write %x ffffffff" % (make_case.TMAP_WINDOW_BASE + 0xC000 + 4 * 255)


def test_lane_map_and_commit():
    table = model.BankTable()
    job = model.Job(1, 0xFF, [model.UserCfg(0, 0, 0, n) for n in (2, 1, 3)], 4)
    result = model.JobResult(model.JOB_OK, words=np.zeros((4, model.NANT, 8, 2), dtype=np.int64))
    bank = table.grant()
    table.finish(bank, job, result)
    assert bank == 1 and table.state[1] == model.BANK_READY
    txv = model.TxVector(1, 0, 0xFF, [2, 0], [3, 2])
    assert table.present(txv) == (True, model.TXV_OK)
    assert table.present(model.TxVector(1, 0, 0xFF, [2, 0], [3, 1])) == (False, model.TXV_MODE)
    assert table.present(model.TxVector(0, 0, 0xFF, [0], [2])) == (False, model.TXV_EMPTY)
    assert table.present(model.TxVector(1, 5, 0xFF, [0], [2])) == (False, model.TXV_MALFORMED)
    assert not table.grantable()
    cfg = table.commit()
    assert cfg.lane_column == {0: 3, 1: 4, 2: 5, 3: 0, 4: 1}
    assert table.active == 1 and table.state[1] == model.BANK_USED
    assert table.grantable() and table.shadow == 0
    table.present(txv)
    table.present(txv)
    assert table.present(txv) == (False, model.TXV_FULL)
    assert table.commit().bank == 1 and table.commit().bank == 1
    assert table.commit().muted and table.muted_count == 1


def test_release_and_cancel():
    table = model.BankTable()
    job = model.Job(1, 0x0F, [model.UserCfg(0, 0, 0, 1)], 1)
    table.finish(table.grant(), job, model.JobResult(model.JOB_OK, words=np.zeros((1, model.NANT, 8, 2), dtype=np.int64)))
    txv = model.TxVector(1, 0, 0x0F, [0], [1])
    table.present(txv)
    table.release(1)
    assert table.state[1] == model.BANK_READY  # named by a pending vector
    table.cancel()
    assert not table.pending and table.grantable() is False
    table.release(1)
    assert table.state[1] == model.BANK_EMPTY and table.grantable()
    assert table.present(txv) == (False, model.TXV_EMPTY)


def test_report_shares():
    # the examples of the specification: one user of 809 group bits, eight of 373
    assert not model.equal_shares(8, [808]) and model.equal_shares(8, [809])
    assert model.report_shares(8, [809]) == [512]
    assert not model.equal_shares(64, [372] * 8) and model.equal_shares(64, [373] * 8)
    assert model.report_shares(64, [373] * 8) == [64] * 8
    assert [model.report_shares(8 * users, [1024] * users)[0] for users in (2, 3, 4)] == [256, 128, 128]
    assert model.report_shares(64, [100] * 8) == [32 + 2 * 5] * 8


def test_job_time_formula():
    assert model.job_time(8, 1024) - model.job_time(8, 1) == 1023 * 64
    assert model.job_time(1, 3) - model.job_time(1, 1) == 16


# REPORTS


def test_report_round_trip():
    rng = np.random.default_rng(31)
    nt, nc, groups = 6, 3, 17
    layout = ch.make_layout(nt, nc, (5, 7), header_bits=29, skip_before=[3], skip_after=[4, 4], pad_bits=5)
    v = ch.random_unitary(rng, groups, nt, nc)
    phi, psi = ch.decompose(v)
    phi_code, psi_code = ch.quantise(phi, psi, (5, 7))
    data = ch.pack_report(rng, layout, phi_code, psi_code)
    regs = model.LayoutRegs(layout.entries(), layout.header_bits, layout.group_bits)
    phi_idx, psi_idx, complete = model.unpack_angles(data, regs, groups, nt, nc)
    assert complete
    m = min(nc, nt - 1)
    for i in range(m):
        for k in range(i, nt - 1):
            assert np.array_equal(phi_idx[:, k, i], model.phi_index(phi_code[:, k, i], 7))
        for l in range(i + 1, nt):
            assert np.array_equal(psi_idx[:, l, i], model.psi_index(psi_code[:, l, i], 5))


def test_dispatch_checks():
    layouts = [model.LayoutRegs([0] * 14, 16, 120)] * 8
    user = model.UserCfg(0, 1000, 0, 1)
    job = model.Job(1, 0xFF, [user] * 8, 60)
    assert model.check_job(job, layouts) == model.JOB_OK
    assert model.check_job(model.Job(1, 0x0F, [user] * 8, 60), layouts) == model.JOB_BAD_MODE
    wide = [model.LayoutRegs([0] * 17, 16, 120)] * 8
    assert model.check_job(job, wide) == model.JOB_BAD_LAYOUT
    # fourteen one-bit fields fill 14 group bits exactly, and 13 are too few
    assert model.check_job(job, [model.LayoutRegs([0] * 14, 16, 14)] * 8) == model.JOB_OK
    assert model.check_job(job, [model.LayoutRegs([0] * 14, 16, 13)] * 8) == model.JOB_BAD_LAYOUT
    skip16 = (2 << 14) | (15 << 10)
    assert model.check_job(job, [model.LayoutRegs([skip16] * 2, 16, 31)] * 8) == model.JOB_BAD_LAYOUT
    assert model.check_job(job, [model.LayoutRegs([0] * 14, 1025, 120)] * 8) == model.JOB_BAD_LAYOUT
    assert model.check_job(job, [model.LayoutRegs([0] * 14, 16, 1025)] * 8) == model.JOB_BAD_LAYOUT
    # a layout that no user names is not checked
    assert model.check_job(job, layouts[:1] + [model.LayoutRegs([], 16, 0)] * 7) == model.JOB_OK
    assert model.check_job(model.Job(1, 0xFF, [user] * 8, 67), layouts) == model.JOB_SHORT_REPORT
    assert model.check_job(job, layouts, tsf=101, csi_max_age=100) == model.JOB_STALE


# MMSE REGULARIZATION


def decimal_snr_lin(code):
    """SNR_LIN of a code from 60-digit decimal arithmetic, and its distance from the nearest midpoint of
    the format's grid, relative to the value."""
    from decimal import Decimal, localcontext
    with localcontext() as context:
        context.prec = 60
        value = Fraction(Decimal(10) ** (-(Decimal(22) + Decimal(code) / 4) / 10))
    exponent = math.floor(math.log2(value))
    scaled = value / Fraction(2) ** (exponent - 16)
    gap = abs(scaled - math.floor(scaled) - Fraction(1, 2)) / scaled
    return exact_round(value)[0], gap


def test_snr_lin_against_decimal():
    for code in range(-128, 128):
        expect, gap = decimal_snr_lin(code)
        # the decimal value is good to about 1e-59, far inside its distance from a rounding midpoint
        assert gap > Fraction(1, 10 ** 40), code
        assert int(model.snr_lin(code)) == expect, code
    assert int(model.snr_lin(-128)) == (130 << 16) | 0x4000  # 10 = 1.25 * 2^3
    assert int(model.snr_lin(-88)) == fp.FP_ONE
    assert abs(fp.to_float(model.snr_lin(0)) / 10 ** -2.2 - 1) < 2 ** -17
    assert abs(fp.to_float(model.snr_lin(127)) / 10 ** -5.375 - 1) < 2 ** -17
    assert (np.diff(fp.to_float(model.SNR_LIN)) < 0).all()


def rtl_snr_table(module):
    """Entries of a generated SNR table in rtl/ by signed code, every one of the 256 codes present."""
    path = Path(__file__).resolve().parents[2] / "rtl" / (module + ".sv")
    entries = {}
    for line in path.read_text().splitlines():
        match = re.match(r"\s*8'h([0-9a-f]{2}):\s*data = 25'h([0-9a-f]+);", line)
        if match:
            entries[int(match.group(1), 16)] = int(match.group(2), 16)
    assert sorted(entries) == list(range(256)), module
    return {index - 256 if index >= 128 else index: value for index, value in entries.items()}


def test_snr_lin_table_of_the_rtl():
    # The RTL's table is a generated constant file; every one of its 256 entries must be the model's.
    for code, value in rtl_snr_table("czf_snr_rom").items():
        assert value == int(model.snr_lin(code)), code


def test_snr_lambdas_saturate_and_flush():
    lam, overflow = model.snr_lambdas(fp.FP_MAX, [-128, -88, 0])
    assert list(lam) == [fp.FP_MAX, fp.FP_MAX, int(fp.mul(fp.FP_MAX, model.snr_lin(0))[0])]
    assert list(overflow) == [True, False, False]
    tiny = 1 << 16  # 2^-126
    lam, overflow = model.snr_lambdas(tiny, [127, -88, -128])
    assert list(lam) == [0, tiny, int(fp.mul(tiny, model.snr_lin(-128))[0])] and not overflow.any()
    lam, overflow = model.snr_lambdas(0, list(range(-128, 128)))
    assert not lam.any() and not overflow.any()


def test_layout_and_mode_words():
    regs = model.LayoutRegs([0] * 5, 48, 100, snr_pos=0x3FF, snr_mode=2)
    assert regs.cfg_word == 5 | (48 << 16)
    assert regs.group_word == 100 | (0x3FF << 16) | (2 << 28)
    assert model.LayoutRegs([0] * 5, 48, 100).group_word == 100
    assert model.layout_group_stored(0xFFFFFFFF) == 0x33FF07FF
    assert model.layout_cfg_stored(0xFFFFFFFF) == 0x07FF00FF
    job = model.Job(1, 0x0F, [model.UserCfg(0, 0, 0, 1)] * 2, 1, slot=2, mmse=True)
    assert job.mode_word == 0x0F | (1 << 8) | (1 << 14) | (2 << 16)
    assert model.Job(1, 0x0F, [model.UserCfg(0, 0, 0, 1)] * 2, 1).mode_word & (1 << 14) == 0


def snr_layout(nt, nc, header_bits, snr_pos, snr_mode):
    return ch.make_layout(nt, nc, (7, 9), header_bits=header_bits, snr_pos=snr_pos, snr_mode=snr_mode)


def report_job(rng, nt, layouts, ncs, ngroups, lam, codes, mmse=True, su=False):
    """A job whose users' reports, with their SNR codes, are in memory. Returns (job, layout registers,
    memory)."""
    memory = model.Memory()
    regs = []
    users = []
    for u, (layout, nc) in enumerate(zip(layouts, ncs)):
        v = ch.steering(ch.rayleigh(rng, ngroups, nc, nt), nc)
        phi_code, psi_code = ch.quantise(*ch.decompose(v), (7, 9))
        data = ch.pack_report(rng, layout, phi_code, psi_code, snr_codes=codes[u])
        address = 0x1000 * (u + 1) + 3 * u
        memory.write(address, data)
        regs.append(model.LayoutRegs(layout.entries(), layout.header_bits, layout.group_bits, layout.snr_pos,
                                     layout.snr_mode))
        users.append(model.UserCfg(address, len(data), u, nc))
    job = model.Job(1, (1 << nt) - 1, users, ngroups, su=su, lam=int(lam), threshold=0, gain=fp.FP_ONE,
                    mmse=mmse)
    return job, regs, memory


def test_snr_codes_round_trip():
    rng = np.random.default_rng(41)
    layout = snr_layout(6, 3, 45, 13, ch.SNR_STREAM)
    phi_code, psi_code = ch.quantise(*ch.decompose(ch.random_unitary(rng, 4, 6, 3)), (7, 9))
    plain = ch.pack_report(np.random.default_rng(5), layout, phi_code, psi_code)
    coded = ch.pack_report(np.random.default_rng(5), layout, phi_code, psi_code, snr_codes=[-128, 127, -1])
    regs = model.LayoutRegs(layout.entries(), 45, layout.group_bits, 13, ch.SNR_STREAM)
    assert model.read_snr_codes(coded, regs, 3) == [-128, 127, -1]
    # only the 24 code bits differ
    before = np.unpackbits(np.frombuffer(plain, dtype=np.uint8), bitorder="little")
    after = np.unpackbits(np.frombuffer(coded, dtype=np.uint8), bitorder="little")
    changed = np.flatnonzero(before != after)
    assert len(plain) == len(coded) and changed.min() >= 13 and changed.max() < 13 + 24
    assert [int(after[13 + b]) for b in range(8)] == [0] * 7 + [1]  # -128, LSB first
    # one code for the user, copied to each stream
    regs.snr_mode = ch.SNR_USER
    assert model.read_snr_codes(coded, regs, 3) == [-128] * 3
    with pytest.raises(AssertionError):
        ch.pack_report(rng, snr_layout(6, 3, 36, 13, ch.SNR_STREAM), phi_code, psi_code, snr_codes=[0, 0, 0])


def test_mmse_scale_zero_is_fixed_lambda_zero():
    rng = np.random.default_rng(42)
    ncs = [2, 1, 3, 1]
    layouts = [snr_layout(8, nc, 8 * nc + 7 * (u % 2), 7 * (u % 2), ch.SNR_STREAM if u < 2 else ch.SNR_USER)
               for u, nc in enumerate(ncs)]
    codes = [[-88, 40], [-128], [127], [0]]
    job, regs, memory = report_job(rng, 8, layouts, ncs, 40, 0, codes)
    mmse = model.run_job(job, regs, memory)
    assert mmse.status == model.JOB_OK and mmse.codes == [-88, 40, -128, 127, 127, 127, 0]
    job.mmse = False
    fixed = model.run_job(job, regs, memory)
    assert fixed.codes is None and not fixed.lambdas.any() and not mmse.lambdas.any()
    assert np.array_equal(mmse.words, fixed.words)
    assert (mmse.overflow, mmse.singular, mmse.weight_sat) == (fixed.overflow, fixed.singular, fixed.weight_sat)


def test_one_stream_gram_by_hand():
    rng = np.random.default_rng(43)
    nt = 5
    scale = int(fp.from_float(0.7))
    layout = snr_layout(nt, 1, 24, 9, ch.SNR_USER)
    for code in (-128, -50, 0, 37, 127):
        job, regs, memory = report_job(rng, nt, [layout], [1], 12, scale, [[code]])
        result = model.run_job(job, regs, memory)
        lam, overflow = exact_round(exact_value(scale) * exact_value(model.snr_lin(code)))
        assert list(result.lambdas) == [lam] and result.codes == [code] and not overflow
        g, _ = model.gram(result.h, 1, nt, result.lambdas)
        for group in range(job.ngroups):
            # each term is add(mul(re, re), neg(mul(im, neg(im)))), then the tree, then lambda
            terms = []
            for a in range(8):
                re = exact_value(result.h[0][group, 0, a]) if a < nt else 0
                im = exact_value(result.h[1][group, 0, a]) if a < nt else 0
                terms.append(exact_round(exact_value(exact_round(re * re)[0]) + exact_value(exact_round(im * im)[0]))[0])
            while len(terms) > 1:
                terms = [exact_round(exact_value(x) + exact_value(y))[0] for x, y in zip(terms[0::2], terms[1::2])]
            expect = exact_round(exact_value(terms[0]) + exact_value(lam))[0]
            assert int(g[0][group, 0, 0]) == expect and int(g[1][group, 0, 0]) == 0
            assert int(result.detail.x[0][group, 0, 0]) == int(fp.recip(expect)[0])


def test_per_row_lambda_of_equal_rows_is_the_scalar():
    rng = np.random.default_rng(44)
    for ncs in ([1] * 8, [2, 1, 1], [4]):
        k = sum(ncs)
        h = random_h(rng, 60, 8, ncs)
        lam = int(fp.from_float(0.03))
        scalar = model.weights(h, k, 8, lam)
        for rows in ([lam] * k, [lam] * 8, np.full((60, k), lam)):
            per_row = model.weights(h, k, 8, rows)
            for name in ("q11", "scale", "flagged", "overflow", "saturated"):
                assert np.array_equal(getattr(per_row, name), getattr(scalar, name)), name
            for part in range(2):
                assert np.array_equal(per_row.w[part], scalar.w[part])
                assert np.array_equal(per_row.x[part], scalar.x[part])


def test_per_row_lambda_gives_mmse_weights():
    rng = np.random.default_rng(45)
    k = 6
    h = random_h(rng, 300, 8, [1] * k)
    lam = fp.from_float(rng.uniform(0.01, 2.0, size=k))
    result = model.weights(h, k, 8, lam)
    hc = fp.to_complex(h)[:, :k, :]
    hh = np.conj(hc).transpose(0, 2, 1)
    reference = hh @ np.linalg.inv(hc @ hh + np.diag(fp.to_float(lam)))
    w = fp.to_complex(result.w)[:, :, :k]
    error = np.linalg.norm(w - reference, axis=1) / np.linalg.norm(reference, axis=1)
    # the same lambdas taken by column in the residual leave errors of order 1 here
    assert error.max() < 2 ** -12
    g, _ = model.gram(h, k, 8, lam)
    g0, _ = model.gram(h, k, 8, 0)
    for row in range(k):
        assert np.array_equal(g[0][:, row, row], fp.add(g0[0][:, row, row], lam[row])[0])


def test_mmse_refusals():
    user = model.UserCfg(0, 1000, 0, 2)
    job = model.Job(1, 0xFF, [user, model.UserCfg(0, 1000, 1, 1)], 20, mmse=True)

    def layouts(header_bits, snr_pos, snr_mode, other=(8, 0, 1)):
        return [model.LayoutRegs([0] * 14, header_bits, 120, snr_pos, snr_mode),
                model.LayoutRegs([0] * 14, other[0], 120, other[1], other[2])] + [model.LayoutRegs([], 0, 0, 0, 3)] * 6

    # two codes of user 0 in mode 2, one of user 1 in mode 1, up to the end of the header
    assert model.check_job(job, layouts(24, 8, 2)) == model.JOB_OK
    assert model.check_job(job, layouts(24, 9, 2)) == model.JOB_BAD_LAYOUT
    assert model.check_job(job, layouts(24, 16, 1)) == model.JOB_OK
    assert model.check_job(job, layouts(24, 17, 1)) == model.JOB_BAD_LAYOUT
    assert model.check_job(job, layouts(24, 0, 0)) == model.JOB_BAD_LAYOUT
    assert model.check_job(job, layouts(24, 0, 3)) == model.JOB_BAD_LAYOUT
    assert model.check_job(job, layouts(0, 0, 1)) == model.JOB_BAD_LAYOUT
    assert model.check_job(job, layouts(24, 8, 2, other=(8, 1, 1))) == model.JOB_BAD_LAYOUT
    assert model.check_job(job, layouts(24, 8, 2, other=(8, 0, 0))) == model.JOB_BAD_LAYOUT
    assert model.check_job(job, layouts(1024, 1016, 1)) == model.JOB_OK

    # a job that is not MMSE, or is SU, never looks at the fields
    job.mmse = False
    assert model.check_job(job, layouts(0, 0, 3)) == model.JOB_OK
    su = model.Job(1, 0xFF, [user], 20, su=True, mmse=True)
    assert model.check_job(su, layouts(0, 0, 0)) == model.JOB_OK

    # priority: BAD_MODE first, SHORT_REPORT after
    job.mmse = True
    assert model.check_job(model.Job(1, 0xFF, [user] * 2, 0, mmse=True), layouts(0, 0, 3)) == model.JOB_BAD_MODE
    short = model.Job(1, 0xFF, [model.UserCfg(0, 10, 0, 2), user], 20, mmse=True)
    assert model.check_job(short, layouts(24, 8, 2)) == model.JOB_SHORT_REPORT
    assert model.check_job(short, layouts(24, 9, 2)) == model.JOB_BAD_LAYOUT


def test_mmse_conversion_in_a_job():
    rng = np.random.default_rng(46)
    ncs = [1, 2]
    layouts = [snr_layout(4, 1, 8, 0, ch.SNR_USER), snr_layout(4, 2, 20, 3, ch.SNR_STREAM)]
    scale = int(fp.from_float(3.0))
    job, regs, memory = report_job(rng, 4, layouts, ncs, 6, scale, [[-20], [-128, 90]])
    result = model.run_job(job, regs, memory)
    assert result.codes == [-20, -128, 90] and not result.lambda_overflow
    assert list(result.lambdas) == [int(fp.mul(scale, model.snr_lin(c))[0]) for c in (-20, -128, 90)]
    g, _ = model.gram(result.h, 3, 4, 0)
    x, _, _, _ = model.gauss_jordan(model.gram(result.h, 3, 4, result.lambdas)[0], 0)
    assert np.array_equal(result.detail.x[0], x[0]) and not np.array_equal(g[0], model.gram(result.h, 3, 4, scale)[0])

    # saturated lambda: FP_MAX and the overflow bit
    job.lam = fp.FP_MAX
    result = model.run_job(job, regs, memory)
    assert result.lambda_overflow and result.overflow and result.lambdas[1] == fp.FP_MAX

    # SU converts nothing and takes no code
    job, regs, memory = report_job(rng, 4, layouts[1:], [2], 3, fp.FP_MAX, [[-128, -128]], su=True)
    result = model.run_job(job, regs, memory)
    assert result.codes is None and not result.lambda_overflow and list(result.lambdas) == [fp.FP_MAX] * 2


# POWER LIMITS
# (streams of each user, Nt, options of weights) of the release 1.2 comparison
RELEASE_1_2_MODES = (
    ([1] * 8, 8, dict()),
    ([1] * 8, 8, dict(gain=0x7F4000)),
    ([2, 2, 2, 2], 8, dict(frobenius=True, lam=0x7A0000)),
    ([4, 4], 8, dict(gain=0x810000)),
    ([1, 2, 1], 6, dict(threshold=0x770000, lam=0x780000)),
    ([1], 8, dict(su=True)),
    ([3], 5, dict(su=True, gain=0x850000)),
    ([2, 1, 1], 4, dict(lam=[0x7A0000, 0x7B0000, 0x7C0000, 0x790000])),
    ([1, 1], 2, dict(gain=0x820000)),
    ([1], 1, dict()),
)

# SHA-256 of the words, scales and flags of RELEASE_1_2_MODES, written by the release 1.2 model
# (the model as of the commit that specified the power limits) with release_digest below.
RELEASE_1_2_DIGEST = "204b97b1671d44e083903baa88802a0b231e87c63a7df4b01848c55e76312af1"

# limits that a job with the limit bit refuses, and some it takes
BAD_LIMITS = (0, 0x0001234, fp.SIGN_BIT, fp.SIGN_BIT | fp.FP_ONE, fp.SIGN_BIT | fp.FP_MAX)
GOOD_LIMITS = (0x0010000, 0x0010001, fp.FP_ONE, fp.FP_MAX)


def release_groups(rng, groups, ncs, nt):
    """H from random angle indices, so every value is an integer from the first step."""
    vs = []
    for nc in ncs:
        phi = rng.integers(0, 1024, (groups, 8, 8))
        psi = rng.integers(0, 256, (groups, 8, 8))
        vs.append(model.rebuild_v(phi, psi, nt, nc)[0])
    h = model.stack_h(vs)
    # identical users in the first group of a multi-user mode
    if len(ncs) > 1 and ncs[0] == ncs[1]:
        h[0][0, ncs[0]:2 * ncs[0]] = h[0][0, :ncs[0]]
        h[1][0, ncs[0]:2 * ncs[0]] = h[1][0, :ncs[0]]
    return h


def release_digest(groups=40, limits=None):
    """Digest of the weights of RELEASE_1_2_MODES. limits(nt) gives extra arguments of weights."""
    import hashlib
    rng = np.random.default_rng(1200)
    digest = hashlib.sha256()
    results = []
    for ncs, nt, options in RELEASE_1_2_MODES:
        h = release_groups(rng, groups, ncs, nt)
        extra = limits(nt) if limits else {}
        result = model.weights(h, sum(ncs), nt, **options, **extra)
        for array in (result.q11, result.scale, result.flagged, result.overflow, result.saturated):
            digest.update(np.ascontiguousarray(array, dtype="<i8").tobytes())
        results.append(result)
    return digest.hexdigest(), results


def test_limit_bit_clear_is_release_1_2():
    digest, results = release_digest()
    assert digest == RELEASE_1_2_DIGEST
    # limits that dispatch would refuse change nothing while the bit is clear
    junk = (BAD_LIMITS + (0x7E0000, 0x0010000, fp.FP_MAX))[:8]
    digest, clear = release_digest(limits=lambda nt: dict(limit=False, row_limits=junk[:nt]))
    assert digest == RELEASE_1_2_DIGEST
    for plain, result in zip(results, clear):
        assert not result.limited.any() and not result.limit_overflow.any()
        assert not result.sources["limit"].any()
        assert np.array_equal(result.scale_limited, result.scale)
        for name in model.OVERFLOW_SOURCES:
            assert np.array_equal(plain.sources[name], result.sources[name]), name


def test_limit_bit_clear_in_a_job():
    rng = np.random.default_rng(50)
    nt, ncs = 6, [2, 1, 2]
    layouts = [ch.make_layout(nt, nc, (7, 9), header_bits=8) for nc in ncs]
    job, regs, memory = report_job(rng, nt, layouts, ncs, 30, 0, [None] * 3, mmse=False)
    job.ant_mask = 0b11011011
    plain = model.run_job(job, regs, memory)
    job.ant_limit = BAD_LIMITS + (0x7E0000, 0x7A0000, 0x010000)
    clear = model.run_job(job, regs, memory)
    assert clear.status == model.JOB_OK and clear.limited == 0
    assert np.array_equal(clear.words, plain.words)
    assert (clear.overflow, clear.singular, clear.weight_sat) == (plain.overflow, plain.singular, plain.weight_sat)
    assert job.mode_word & (1 << 15) == 0
    job.limit = True
    assert job.mode_word & (1 << 15)
    assert model.check_job(job, regs) == model.JOB_BAD_MODE


def limit_job(rng, nt, ncs, ngroups, mask=None, **options):
    layouts = [ch.make_layout(nt, nc, (7, 9), header_bits=8) for nc in ncs]
    job, regs, memory = report_job(rng, nt, layouts, ncs, ngroups, 0, [None] * len(ncs), mmse=False)
    if mask is not None:
        job.ant_mask = mask
    for name, value in options.items():
        setattr(job, name, value)
    return job, regs, memory


def test_limits_that_never_bind():
    rng = np.random.default_rng(51)
    for ncs, nt, mask, options in (([1] * 8, 8, 0xFF, dict(gain=fp.from_float(1.25))),
                                   ([2, 2], 5, 0b10110110, dict(frobenius=True)),
                                   ([3], 4, 0b00111100, dict(su=True, gain=fp.from_float(2.0)))):
        job, regs, memory = limit_job(rng, nt, ncs, 25, mask, **options)
        plain = model.run_job(job, regs, memory)
        k = sum(ncs)
        # p(a) of a row is at most K gain^2, so a limit of twice that never binds
        top = 2 * k * fp.to_float(job.gain) ** 2
        for limits in ((int(fp.from_float(top)),) * 8, (fp.FP_MAX,) * 8):
            job.limit = True
            job.ant_limit = limits
            limited = model.run_job(job, regs, memory)
            assert limited.status == model.JOB_OK and limited.limited == 0
            assert not limited.detail.limited.any() and not limited.detail.limit_overflow.any()
            assert np.array_equal(limited.words, plain.words)
            assert (limited.overflow, limited.singular, limited.weight_sat) == (
                plain.overflow, plain.singular, plain.weight_sat)
            job.limit = False


def test_one_row_by_hand():
    # One active row and one stream. X = I, so W = conj(H) = (0.5, -0.5), with a gain of 2.0 and a
    # limit of 0.5 on the row. The exact values of 1/sqrt(0.5) and 1/sqrt(8) are 0.1 ulp from
    # 0x07F6A0A and 0x07D6A0A, well inside the 0.517 ulp of rsqrt, so both results are forced.
    h = np.zeros((1, 8, 8), dtype=np.int64), np.zeros((1, 8, 8), dtype=np.int64)
    h[0][0, 0, 0] = 0x07E0000  # 0.5
    h[1][0, 0, 0] = 0x07E0000
    eye = model.identity(1, 1)
    steps = {
        "e": 0x07E0000,  # 0.25 + 0.25
        "s": 0x0806A0A,  # mul(rsqrt(0.5), 2.0) = 2 * 1.4142151
        "q": 0x0820000,  # 2.8284302^2 = 8.0000177, rounded to 8.0
        "R": 0x0800000,  # recip(0.5)
        "m": 0x0820000,  # p = 0.5 * 8.0 = 4.0, r = 4.0 * 2.0
        "s'": 0x07F0000,  # mul(2.8284302, rsqrt(8.0) = 0.35355377) = 1.0000000
    }
    assert exact_round(exact_value(steps["s"]) ** 2) == (steps["q"], False)
    assert exact_round(exact_value(steps["s"]) * exact_value(0x07D6A0A)) == (steps["s'"], False)
    result = model.weight_product(h, eye, np.ones(1, dtype=bool), 1, 1, gain=0x0800000, limit=True,
                                  row_limits=[0x07E0000])
    assert int(result.scale[0, 0]) == steps["s"]
    assert int(result.m[0]) == steps["m"] and int(result.ratio[0, 0]) == steps["m"]
    assert result.limited[0] and int(result.scale_limited[0, 0]) == steps["s'"]
    # 0.5 * 1.0 = 1,024 / 2^11 on each part, a row power of exactly the limit
    assert result.q11[0, 0, 0].tolist() == [1024, -1024] and result.saturated[0] == 0
    assert model.row_powers(result.q11, 1)[0, 0] == 0.5
    assert not result.overflow[0] and not result.limit_underflow.any()
    # without the limit 0.5 * 2.8284302 saturates both parts
    plain = model.weight_product(h, eye, np.ones(1, dtype=bool), 1, 1, gain=0x0800000)
    assert plain.q11[0, 0, 0].tolist() == [2047, -2048] and plain.saturated[0] == 2


def one_row_job(limit, gain, antenna=5, others=0, limit_bit=True):
    """An SU job of one stream on one antenna, whose V is 1.0, so W = 1.0 in every group."""
    rng = np.random.default_rng(52)
    layout = ch.make_layout(1, 1, (7, 9), header_bits=8, skip_before=[8])
    zero = np.zeros((3, 8, 8), dtype=np.int64)
    memory = model.Memory()
    data = ch.pack_report(rng, layout, zero, zero)
    memory.write(0x2000, data)
    regs = [model.LayoutRegs(layout.entries(), layout.header_bits, layout.group_bits)]
    limits = [others] * 8
    limits[antenna] = limit
    job = model.Job(1, 1 << antenna, [model.UserCfg(0x2000, len(data), 0, 1)], 3, su=True, gain=gain,
                    limit=limit_bit, ant_limit=tuple(limits))
    return model.run_job(job, regs, memory)


def test_one_row_job_by_hand():
    # W = 1.0, n = 1.0, s = gain = 2.0, q = 4.0, p = 4.0, R = recip(0.5) = 2.0, m = 8.0,
    # s' = mul(2.0, 0x07D6A0A) = 0x07E6A0A = 0.70709229, and 0.70709229 * 2^11 = 1,448.125.
    result = one_row_job(0x07E0000, 0x0800000)
    assert result.status == model.JOB_OK and result.limited == 3 and not result.overflow
    assert (result.detail.m == 0x0820000).all() and (result.detail.scale_limited[:, 0] == 0x07E6A0A).all()
    # the word sits at physical antenna 5, and the zero limits of the other antennas are not looked at
    assert (result.words[:, 5, 0] == [1448, 0]).all()
    assert not result.words[:, [0, 1, 2, 3, 4, 6, 7]].any() and not result.words[:, :, 1:].any()


def test_m_at_one_and_the_next_float():
    # W = 0.5 on one row: n = 0.25, rsqrt(0.25) = 2.0 exactly, and a gain of 0.5 gives s = 1.0,
    # q = 1.0 and p = 0.25. A limit of 0.25 gives R = 4.0 and m = 1.0 exactly. A limit of
    # 0x07CFFFE = 0.25 (1 - 2^-16) gives R = 4 (1 + 2^-16) (the exact value is 2^-16 ulp away) and
    # m = 1 + 2^-16, the next float. rsqrt of it is 1 - 2^-17 + 3 2^-35, forced to 0x07EFFFF.
    h = np.zeros((2, 8, 8), dtype=np.int64), np.zeros((2, 8, 8), dtype=np.int64)
    h[0][:, 0, 0] = 0x07E0000
    eye = model.identity(2, 1)
    limits = [[0x07D0000], [0x07CFFFE]]
    result = model.weight_product(h, eye, np.ones(2, dtype=bool), 1, 1, gain=0x07E0000, limit=True,
                                  row_limits=limits)
    assert (result.scale[:, 0] == fp.FP_ONE).all()
    assert result.m.tolist() == [fp.FP_ONE, fp.FP_ONE + 1]
    assert result.limited.tolist() == [False, True]
    assert result.scale_limited[:, 0].tolist() == [fp.FP_ONE, 0x07EFFFF]
    # 0.5 (1 - 2^-17) 2^11 = 1,024 - 2^-7 still rounds to 1,024
    assert result.q11[:, 0, 0].tolist() == [[1024, 0], [1024, 0]]
    assert not result.overflow.any()


def exact_limit_step(w, scale, k, nt, row_limits, limit):
    """The limit step of one group on rationals: adds and multiplies rounded by exact_round, and
    recip and rsqrt taken from the float model, whose own tests check them against the note.
    Returns m, limited, s'_c of c < K and the step's overflow under the rule."""
    overflow = False
    recips = []
    for value in row_limits:
        r, o = fp.recip(int(value))
        recips.append(int(r))
        overflow |= bool(o)
    squares = []
    for c in range(k):
        q, o = exact_round(exact_value(scale[c]) ** 2)
        squares.append(q)
        overflow |= o
    ratios = []
    for a in range(nt):
        terms = []
        for c in range(8):
            if c >= k:
                terms.append(0)
                continue
            re = exact_round(exact_value(w[0][a, c]) ** 2)[0]
            im = exact_round(exact_value(w[1][a, c]) ** 2)[0]
            e = exact_round(exact_value(re) + exact_value(im))[0]
            t, o = exact_round(exact_value(e) * exact_value(squares[c]))
            terms.append(t)
            overflow |= o
        while len(terms) > 1:
            pairs = [exact_round(exact_value(x) + exact_value(y)) for x, y in zip(terms[0::2], terms[1::2])]
            overflow |= any(o for _, o in pairs)
            terms = [t for t, _ in pairs]
        r, o = exact_round(exact_value(terms[0]) * exact_value(recips[a]))
        ratios.append(r)
        overflow |= o
    m = max(ratios, key=exact_value)
    limited = limit and exact_value(m) > 1
    scales = [int(s) for s in scale[:k]]
    if limited:
        root, o = fp.rsqrt(m)
        overflow |= bool(o)
        products = [exact_round(exact_value(s) * exact_value(int(root))) for s in scales]
        scales = [s for s, _ in products]
        overflow |= any(o for _, o in products)
    return m, limited, scales, overflow and limit


def test_limit_step_against_fractions():
    rng = np.random.default_rng(53)
    checked = 0
    for ncs, nt, frobenius, gain in (([1] * 8, 8, False, 1.25), ([2, 2], 6, True, 1.0), ([3], 3, False, 4.0)):
        k = sum(ncs)
        h = random_h(rng, 12, nt, ncs)
        limits = fp.from_float(2.0 ** rng.uniform(-3, 2, size=(12, nt)))
        limits[0] = 0x0010000  # the smallest limit overflows r at the largest gain
        for limit in (True, False):
            result = model.weights(h, k, nt, gain=fp.from_float(gain), frobenius=frobenius, limit=limit,
                                   row_limits=limits)
            if limit and gain == 4.0:
                assert result.limit_overflow[0]
            for group in range(12):
                w = (result.w[0][group], result.w[1][group])
                m, limited, scales, overflow = exact_limit_step(w, result.scale[group], k, nt, limits[group], limit)
                assert int(result.m[group]) == m
                assert bool(result.limited[group]) == limited
                assert result.scale_limited[group, :k].tolist() == scales
                assert bool(result.limit_overflow[group]) == overflow
                checked += 1
    assert checked == 72


def test_accuracy_path_is_the_limited_weights():
    rng = np.random.default_rng(54)
    h = random_h(rng, 40, 8, [1] * 8)
    limits = fp.from_float([8.0, 8.0, 6.0, 6.0, 4.0, 4.0, 3.0, 3.0])
    limited = model.weights(h, 8, 8, gain=fp.from_float(1.25), limit=True, row_limits=limits)
    plain = model.weights(h, 8, 8, gain=fp.from_float(1.25))
    step = model.limit_step(plain.w, plain.scale, 8, 8, limits)
    words, saturated, _ = model.output_q11(plain.w, step.scale, 8, 8)
    assert np.array_equal(words, limited.q11) and np.array_equal(saturated, limited.saturated)
    assert np.array_equal(step.limited, limited.limited) and 0 < limited.limited.sum() < 40


def bound_jobs(rng):
    """Random limited groups: (result, k, nt, limits by active row) over several modes.

    Each block of 30 groups is a job of its own limits.
    """
    jobs = []
    for ncs, nt, options in (([1] * 8, 8, dict(gain=1.25)), ([2, 2, 2, 2], 8, dict(frobenius=True)),
                             ([1, 1, 2], 6, dict(gain=2.0)), ([1], 8, dict(su=True)),
                             ([4], 4, dict(su=True, gain=0.75)), ([2, 1], 3, dict(gain=1.0))):
        k = sum(ncs)
        gain = fp.from_float(options.pop("gain", 1.0))
        h = random_h(rng, 150, nt, ncs, correlated=bool(rng.integers(0, 2)))
        # limits around the average row power, down to 1/64 of it, so most groups bind
        average = k * fp.to_float(gain) ** 2 / nt
        limits = fp.from_float(average * 2.0 ** rng.uniform(-6, 1.5, size=(5, nt)))
        limits = np.repeat(limits, 30, axis=0)
        result = model.weights(h, k, nt, gain=gain, limit=True, row_limits=limits, **options)
        jobs.append((result, k, nt, limits))
    return jobs


def test_row_power_bound():
    rng = np.random.default_rng(55)
    rows = lower = limited = 0
    for result, k, nt, limits in bound_jobs(rng):
        powers = model.row_powers(result.q11, k)[:, :nt]
        # float64 from the parts one by one
        parts = result.q11[:, :nt, :k].astype(np.float64) / 2048
        assert np.array_equal(powers, (parts ** 2).sum(axis=(-1, -2)))
        values = fp.to_float(limits)
        bound = np.sqrt(values * (1 + 2.0 ** -12)) + math.sqrt(2 * k) * 2.0 ** -12
        assert np.array_equal(model.row_power_bound(limits, k), bound)
        kept = ~result.overflow[:, None] & ~result.limit_underflow[:, :nt]
        assert (np.sqrt(powers) <= bound)[kept].all()
        rows += int(kept.sum())

        # before the rounding of step 7 each row is within L (1 + 2^-12)
        w = fp.to_complex(result.w)[:, :nt, :k] * fp.to_float(result.scale_limited)[:, None, :k]
        exact = (np.abs(w) ** 2).sum(axis=-1)
        assert (exact <= values * (1 + 2.0 ** -12))[kept].all()

        # the row that gives m keeps its limit to within the lower bound
        floor = np.sqrt(values * (1 - 2.0 ** -12)) - math.sqrt(2 * k) * 2.0 ** -12
        groups = np.flatnonzero(result.limited & ~result.overflow & (result.saturated == 0))
        row = result.limit_row[groups]
        assert np.array_equal(model.row_power_floor(limits[groups, row], k), floor[groups, row])
        good = ~result.limit_underflow[groups, row]
        assert (np.sqrt(powers[groups, row]) >= floor[groups, row])[good].all()
        lower += int(good.sum())
        limited += int(result.limited.sum())
    assert rows > 4000 and lower > 400 and limited > 500


def test_interpolated_row_power_bound():
    rng = np.random.default_rng(56)
    pairs = 0
    for result, k, nt, limits in bound_jobs(rng):
        kept = ~result.overflow & ~result.limit_underflow[:, :nt].any(axis=1)
        # neighbouring groups of one job
        first = np.flatnonzero(kept[:-1] & kept[1:] & (np.arange(1, 150) % 30 != 0))
        w0 = result.q11[first]
        w1 = result.q11[first + 1]
        row_limits = limits[first]
        for alpha in (1, 64, 128, 200, 255):
            tone = model.interpolate(w0, w1, alpha)
            norms = np.sqrt(model.row_powers(tone, k)[:, :nt])
            assert (norms <= model.row_power_bound(row_limits, k, interpolated=True)).all()
            pairs += len(first)
    assert pairs > 2000
    # the example of the specification: the tone is above both words
    tone = model.interpolate([100, 99], [99, 100], 128)
    assert tone.tolist() == [100, 100] and 100 ** 2 * 2 > 100 ** 2 + 99 ** 2


def test_limit_refusals():
    user = model.UserCfg(0, 1000, 0, 2)
    layouts = [model.LayoutRegs([0] * 14, 16, 120)] * 8
    for bad in BAD_LIMITS:
        for antenna in (0, 3, 7):
            limits = [fp.FP_ONE] * 8
            limits[antenna] = bad
            job = model.Job(1, 0b10001001, [user], 20, limit=True, ant_limit=tuple(limits))
            assert model.check_job(job, layouts) == model.JOB_BAD_MODE
            # outside the mask, or with the bit clear, the limit is not looked at
            job.ant_mask = 0xFF ^ (1 << antenna)
            assert model.check_job(job, layouts) == model.JOB_OK
            job.ant_mask = 0b10001001
            job.limit = False
            assert model.check_job(job, layouts) == model.JOB_OK
    for good in GOOD_LIMITS:
        job = model.Job(1, 0xFF, [user], 20, limit=True, ant_limit=(good,) * 8)
        assert model.check_job(job, layouts) == model.JOB_OK
    # BAD_MODE comes before BAD_LAYOUT and SHORT_REPORT
    job = model.Job(1, 0xFF, [model.UserCfg(0, 1, 0, 2)], 20, limit=True, ant_limit=(0,) * 8)
    assert model.check_job(job, [model.LayoutRegs([], 16, 0)] * 8) == model.JOB_BAD_MODE
    assert model.run_job(job, layouts, model.Memory()).status == model.JOB_BAD_MODE


def test_limit_overflow_rule():
    rng = np.random.default_rng(57)
    # zero and negative limits outside the mask raise nothing
    job, regs, memory = limit_job(rng, 4, [1, 1, 2], 20, 0b01101010, limit=True,
                                  ant_limit=(0, fp.FP_ONE, fp.FP_ONE | fp.SIGN_BIT, 0x7F8000, 0, fp.FP_ONE,
                                             fp.FP_ONE, fp.SIGN_BIT))
    result = model.run_job(job, regs, memory)
    assert result.status == model.JOB_OK and not result.overflow and 0 < result.limited <= 20

    # huge limits give R = +0 and m = +0, and a zero gain q = +0 and m = +0
    for limits, gain in (((fp.FP_MAX,) * 8, fp.FP_ONE), ((0x0FE0000,) * 8, fp.FP_ONE), ((fp.FP_ONE,) * 8, 0)):
        job.ant_limit = limits
        job.gain = gain
        result = model.run_job(job, regs, memory)
        assert result.status == model.JOB_OK and not result.overflow and result.limited == 0
        assert (result.detail.m == 0).all() and not result.detail.limit_overflow.any()

    # The smallest limit gives R = 2^126. With W = 1.0 on one row p(a) = gain^2, and r overflows once
    # p(a) 2^126 passes FP_MAX, just under 2^129, so from a gain of about 2.83.
    for gain, overflow in ((2.0, False), (2.75, False), (3.0, True), (4.0, True)):
        result = one_row_job(0x0010000, int(fp.from_float(gain)))
        assert result.status == model.JOB_OK and result.overflow == overflow
        assert result.detail.operations["limit_ratio"].any() == overflow
        assert result.detail.sources["limit"].all() == overflow and result.limited == 3
        # r saturates at FP_MAX, so the group is still limited and scaled
        assert (result.detail.m == fp.FP_MAX).all() == overflow
    assert not one_row_job(0x0010000, int(fp.from_float(4.0)), limit_bit=False).overflow

    job, regs, memory = limit_job(rng, 8, [1] * 8, 10, None, gain=int(fp.from_float(4.0)), limit=True,
                                  ant_limit=(0x0010000,) * 8)
    result = model.run_job(job, regs, memory)
    assert result.overflow and result.detail.sources["limit"].all()
    assert not result.detail.sources["output"].any()


def test_limited_count_and_job_time():
    rng = np.random.default_rng(58)
    job, regs, memory = limit_job(rng, 8, [2, 2, 2, 2], 40, None, frobenius=True, limit=True,
                                  ant_limit=(fp.FP_ONE,) * 6 + (int(fp.from_float(0.06)),) * 2)
    result = model.run_job(job, regs, memory)
    assert result.limited == int(result.detail.limited.sum()) and 0 < result.limited < 40
    assert result.limited == int((fp.to_float(result.detail.m) > 1.0).sum())
    # the limited rows are those of the two tight antennas
    assert set(result.detail.limit_row[result.detail.limited].tolist()) <= {6, 7}
    assert model.T_PIPE_A == 353
    assert model.job_time(8, 1024) == 7 + 640 + 1023 * 64 + 353 + 10 * 64 + 3 == 67115


# TOP-LEVEL CASES


def read_case(folder):
    def lines(name):
        with open(folder / name) as f:
            return [line.split() for line in f if line.strip() and not line.startswith("#")]
    return {name: lines(name + ".txt") for name in ("memory", "firmware", "tones", "expect", "weights", "case")}


def test_case_files(tmp_path):
    import make_case
    for name in make_case.registry():
        if name.endswith("g1024"):
            continue
        case = make_case.registry()[name](3)
        case.write_files(str(tmp_path / name))
        files = read_case(tmp_path / name)
        tones = [line for line in files["tones"] if line[0] == "tone"]
        assert len(tones) == len(files["expect"])
        for address, data in (line for line in files["memory"] if line[0] not in ("latency", "error", "hold")):
            assert int(address, 16) % 16 == 0 and len(data) == 32
        for line in files["tones"]:
            assert line[0] in ("tone", "idle", "txv", "signal", "wait")
        signals = {line[1] for line in files["tones"] + files["firmware"] if line[0] == "signal"}
        waits = {line[1] for line in files["tones"] + files["firmware"] if line[0] == "wait"}
        assert waits <= signals


def test_probe_recovers_weights(tmp_path):
    import make_case
    case = make_case.job_case("probe", make_case.MODES["u4s2"], 5, 7)
    case.write_files(str(tmp_path))
    files = read_case(tmp_path)
    words = {int(group, 16): int(word, 16) for _, group, word in files["weights"]}
    tone_map = next(m for m in case.tone_maps if m is not None)
    tones = [line for line in files["tones"] if line[0] == "tone"]
    checked = 0
    # the probe PPDU is the first K symbols of 256 tones, lane s carrying 2^11 on I
    for number in range(8 * 256):
        lane, tone = divmod(number, 256)
        entry = int(tone_map[tone])
        out = int(files["expect"][number][0], 16)
        data = int(tones[number][1], 16)
        assert (data >> (32 * lane)) & 0xFFFF == 2048
        if not entry >> 11 & 1 or (entry & 0x3FF) >= 5:
            assert out == 0
            continue
        word = words[entry & 0x3FF]
        for antenna in range(8):
            coef = (word >> (24 * (8 * antenna + lane))) & 0xFFFFFF
            expect_i = coef & 0xFFF
            expect_q = coef >> 12
            got = (out >> (32 * antenna)) & 0xFFFFFFFF
            assert (got & 0xFFFF) == (expect_i | (0xF000 if expect_i & 0x800 else 0))
            assert (got >> 16) == (expect_q | (0xF000 if expect_q & 0x800 else 0))
            checked += 1
    assert checked > 8 * 200 * 8 * 0.9


# UNIT VECTORS


def test_arith_vectors_against_fractions(tmp_path):
    import subprocess
    import sys
    subprocess.run([sys.executable, "gen_arith_vectors.py", "--out", str(tmp_path), "--seed", "5", "--count", "300"],
                   check=True, cwd=__file__.rsplit("/", 1)[0] or ".", capture_output=True)
    for name, operation in (("fadd.txt", lambda a, b: a + b), ("fmul.txt", lambda a, b: a * b)):
        with open(tmp_path / name) as f:
            for line in f:
                a, b, y, overflow = (int(word, 16) for word in line.split())
                expect, flag = exact_round(operation(exact_value(a), exact_value(b)))
                assert (y, bool(overflow)) == (expect, flag), line
    with open(tmp_path / "cmul.txt") as f:
        for line in f:
            a, b, conj_b, y, overflow = (int(word, 16) for word in line.split())
            ar, ai = a & fp.FP_MASK, a >> 25
            br, bi = b & fp.FP_MASK, b >> 25
            if conj_b:
                bi = int(fp.neg(bi))
            products = [exact_round(exact_value(x) * exact_value(z)) for x, z in ((ar, br), (ai, bi), (ar, bi), (ai, br))]
            re = exact_round(exact_value(products[0][0]) - exact_value(products[1][0]))
            im = exact_round(exact_value(products[2][0]) + exact_value(products[3][0]))
            assert y == (im[0] << 25) | re[0], line
            assert bool(overflow) == (any(p[1] for p in products) or re[1] or im[1]), line


def test_unit_vectors_consistent(tmp_path):
    import subprocess
    import sys
    here = __file__.rsplit("/", 1)[0] or "."
    for unit in ("givens", "gj"):
        subprocess.run([sys.executable, "gen_unit_vectors.py", "--unit", unit, "--out", str(tmp_path), "--seed", "9",
                        "--count", "60"], check=True, cwd=here, capture_output=True)

    # V against a float64 rebuild of the same angle indices
    blocks = wide = 0
    with open(tmp_path / "givens.txt") as f:
        for line in f:
            words = line.split()
            if words[0] == "case":
                nt, nc = int(words[1]), int(words[2])
                reordered = len(words) > 3 and int(words[3]) == 1
                phi = np.zeros((1, 16, 8))
                psi = np.zeros((1, 16, 8))
                v = np.zeros((nt, nc), dtype=complex)
                angles = []
            elif words[0] == "angle":
                is_psi, row, col, index = (int(w) for w in words[1:])
                (psi if is_psi else phi)[0, row, col] = 2 * math.pi * index / 1024
                angles.append((is_psi, row, col))
            elif words[0] == "v":
                v[int(words[1]), int(words[2])] = fp.to_float(int(words[3], 16)) + 1j * fp.to_float(int(words[4], 16))
            elif words[0] == "end":
                order = [(int(kind == ch.FIELD_PSI), r, c) for kind, r, c in ch.angle_order(nt, nc)]
                # a case marked as reordered sends some angles first, each angle still once
                if reordered:
                    assert sorted(angles) == sorted(order) and angles != order
                else:
                    assert angles == order
                assert np.abs(ch.rebuild(phi, psi, nt, nc)[0] - v).max() < 2 ** -12
                blocks += 1
                wide += nt > 8
    assert blocks >= 60 and (wide == 0 or wide >= 8)

    # X against the float64 inverse of G
    flagged = 0
    with open(tmp_path / "gj.txt") as f:
        for line in f:
            words = line.split()
            if words[0] == "case":
                k, su = int(words[1]), int(words[2])
                g = np.zeros((k, k), dtype=complex)
                x = np.zeros((k, k), dtype=complex)
            elif words[0] in ("g", "x"):
                value = fp.to_float(int(words[3], 16)) + 1j * fp.to_float(int(words[4], 16))
                (g if words[0] == "g" else x)[int(words[1]), int(words[2])] = value
            elif words[0] == "flag":
                flag = int(words[1])
            elif words[0] == "end":
                g = np.triu(g) + np.conj(np.triu(g, 1)).T
                if su or flag:
                    assert np.array_equal(x, np.eye(k))
                    flagged += flag
                else:
                    inverse = np.linalg.inv(g)
                    error = np.linalg.norm(x - inverse, 2) / np.linalg.norm(inverse, 2)
                    assert error < 2 ** -14 * np.linalg.cond(g)
    assert flagged > 0


# LOCKS, RESET AND THE FURTHER CASES


def small_table():
    table = model.BankTable()
    words = np.zeros((2, model.NANT, 8, 2), dtype=np.int64)
    for tag, slot in ((1, 2), (2, 3)):
        job = model.Job(tag, 0x0F, [model.UserCfg(0, 0, 0, 1)], 2, slot=slot)
        table.finish(table.grant(), job, model.JobResult(model.JOB_OK, words=words))
        if tag == 1:
            table.present(model.TxVector(1, 0, 0x0F, [0], [1]))
            table.commit()
    return table


def test_locked_slots():
    table = small_table()
    # bank 1 USED and current (slot 2), bank 0 READY (slot 3)
    assert model.locked_slots(table) == {2, 3}
    assert model.locked_slots(table, job_slots=[0]) == {0, 2, 3}
    table.release(0)
    assert model.locked_slots(table) == {2}
    replaced = table.current
    table.commit()
    assert table.current.muted
    assert model.locked_slots(table) == {2}
    table.release(1)
    assert table.state[1] == model.BANK_USED  # active banks are never released
    assert model.locked_slots(table, replaced=replaced) == {2}


def test_bank_table_reset():
    table = small_table()
    words = table.words
    table.reset()
    assert table.state == [model.BANK_EMPTY, model.BANK_EMPTY] and table.active == 0
    assert table.current.muted and not table.pending and table.words is words
    assert table.tone_shift == model.TONE_SHIFT_RESET and table.csi_max_age == 0xFFFFFFFF


def tone_timeline(lines):
    """TX vectors and PPDU starts of a tones.txt on one cycle axis; a wait counts as a long pause."""
    cycle = 0
    vectors = []
    starts = []
    for line in lines:
        if line[0] == "txv":
            vectors.append((cycle, int(line[7], 16), int(line[8], 16)))
        elif line[0] == "tone":
            if int(line[2], 16) >> 13 & 1:
                starts.append(cycle)
            cycle += 1
        elif line[0] == "idle":
            cycle += int(line[1])
        elif line[0] == "wait":
            cycle += 10 ** 6
    return vectors, starts


def test_random_ppdu_case(tmp_path):
    import make_case
    case = make_case.registry()["ppdu_random_200"](5)
    case.write_files(str(tmp_path))
    files = read_case(tmp_path)
    vectors, starts = tone_timeline(files["tones"])
    assert len(starts) == 200

    # replay the pending queue: every accepted vector serves a PPDU at least 64 cycles later
    events = [(cycle + model.TXV_LAT, 1, n) for n, (cycle, accept, _) in enumerate(vectors) if accept]
    events += [(cycle, 0, None) for cycle in starts]
    pending = []
    muted = 0
    back_to_back = sum(1 for a, b in zip(starts, starts[1:]) if b - a in (256, 512, 1024, 2048, 4096))
    for cycle, kind, n in sorted(events):
        if kind == 0:
            if pending:
                assert cycle - vectors[pending.pop(0)][0] >= 64
            else:
                muted += 1
        else:
            pending.append(n)
            assert len(pending) <= 2
    assert not pending
    assert back_to_back >= 20
    codes = {int(line[2], 16) for line in files["tones"] if line[0] == "txv"}
    assert len(codes) >= 4 and 4 in codes
    refused = sum(1 for _, accept, _ in vectors if not accept)
    fw = files["firmware"]
    assert ["read", "24", "%x" % muted, "ffffffff"] in fw
    assert ["read", "34", "%x" % refused, "ffffffff"] in fw


def test_random_alpha_case_keeps_the_traffic(tmp_path):
    import make_case
    plain = make_case.registry()["ppdu_random_200"](3)
    alpha = make_case.registry()["ppdu_random_alpha_200"](3)
    plain.write_files(str(tmp_path / "plain"))
    alpha.write_files(str(tmp_path / "alpha"))
    plain_files = read_case(tmp_path / "plain")
    alpha_files = read_case(tmp_path / "alpha")
    assert plain_files["tones"] == alpha_files["tones"]
    assert plain_files["memory"] == alpha_files["memory"]
    assert len(plain_files["expect"]) == len(alpha_files["expect"])
    changed = sum(a != b for a, b in zip(plain_files["expect"], alpha_files["expect"]))
    assert changed > len(plain_files["expect"]) // 10

    # map writes differ only in alpha and reserved bits, and some carry each
    def map_writes(files):
        return [(int(line[1], 16), int(line[2], 16)) for line in files["firmware"]
                if line[0] == "write" and int(line[1], 16) >= make_case.TMAP_WINDOW_BASE]
    writes = list(zip(map_writes(plain_files), map_writes(alpha_files)))
    assert writes and all(p[0] == a[0] for p, a in writes)
    assert all(p[1] == a[1] & 0xBFF for p, a in writes)
    assert sum(1 for _, a in writes if a[1] & 0xFF0000) > len(writes) // 4
    assert sum(1 for _, a in writes if a[1] & make_case.RESERVED_BITS) > len(writes) // 20
    others = [(p, a) for p, a in zip(plain_files["firmware"], alpha_files["firmware"]) if p != a]
    assert all(p[0] == "write" and int(p[1], 16) >= make_case.TMAP_WINDOW_BASE or p[1] in ("28", "18")
               for p, a in others)


def test_reset_mutes_the_rest_of_the_ppdu(tmp_path):
    import make_case
    case = make_case.registry()["reset_mid_job_ppdu"](4)
    case.write_files(str(tmp_path))
    files = read_case(tmp_path)
    tones = [line for line in files["tones"] if line[0] == "tone"]
    starts = [n for n, line in enumerate(tones) if int(line[2], 16) >> 13 & 1]
    # the PPDU cut by the reset is the second one; from its tone 210 on every output is zero
    cut = starts[1]
    for n in range(cut + 210, cut + 1024):
        assert int(files["expect"][n][0], 16) == 0
        assert files["expect"][n][1:] == tones[n][2:]
    assert any(int(files["expect"][n][0], 16) != 0 for n in range(cut, cut + 190))
    # the vector in flight at the reset is not answered, the one just after it is refused EMPTY
    lines = [line for line in files["tones"] if line[0] == "txv"]
    assert [line[7:] for line in lines[2:4]] == [["0", "2"], ["0", "2"]]
    assert ["reset", "5"] in files["firmware"]


def test_further_cases_name_what_they_cover(tmp_path):
    import make_case
    for name, build in make_case.registry().items():
        if not name.startswith(("err_", "lock_", "reset_", "ppdu_random", "ppdu_mode", "txv_commit", "mem_")):
            continue
        if name == "ppdu_random_200":
            continue
        case = build(2)
        assert case.findings or case.use_cases, name
        case.write_files(str(tmp_path / name))
        files = read_case(tmp_path / name)
        commands = {line[0] for line in files["firmware"]}
        assert commands <= {"write", "write_err", "read", "read_err", "doorbell", "doorbell_err", "wait_irq",
                            "expect_job_cycles", "expect_job_cycles_slots", "read_slots", "read_slot_flag", "idle",
                            "signal", "wait", "reset"}, name


# SIXTEEN TRANSMIT CHAINS


def test_word_placement_over_sixteen_antennas():
    rng = np.random.default_rng(71)
    q11 = rng.integers(-2048, 2048, size=(3, 8, 8, 2))
    mask = 0b1010_0101_1100_0011  # eight antennas, four in each half
    words = model.to_words(q11, mask)
    assert words.shape == (3, 16, 8, 2)
    physical = [0, 1, 6, 7, 8, 10, 13, 15]
    assert model.active_antennas(mask) == physical
    for a, p in enumerate(physical):
        assert (words[:, p] == q11[:, a]).all()
    assert (words[:, [2, 3, 4, 5, 9, 11, 12, 14]] == 0).all()

    # coefficient of antenna p and column c at bits 24(8p + c), I low and Q high, 768 hex digits
    text = model.word_hex(words[1])
    assert len(text) == 768
    value = int(text, 16)
    for p in range(16):
        for c in range(8):
            coef = (value >> (24 * (8 * p + c))) & 0xFFFFFF
            assert coef & 0xFFF == int(words[1, p, c, 0]) & 0xFFF, (p, c)
            assert coef >> 12 == int(words[1, p, c, 1]) & 0xFFF, (p, c)
    # one coefficient alone: antenna 15, column 7 is the top 24 bits
    single = np.zeros((16, 8, 2), dtype=np.int64)
    single[15, 7] = [-1, 1]
    assert int(model.word_hex(single), 16) == (0x001FFF << (24 * 127))


def test_job_on_upper_antennas_is_the_lower_job_placed():
    rng = np.random.default_rng(72)
    nt, groups = 4, 5
    layout = ch.make_layout(nt, 2, (5, 7), header_bits=8)
    regs = [model.LayoutRegs(layout.entries(), layout.header_bits, layout.group_bits)] * 8
    memory = model.Memory()
    users = []
    for u in range(2):
        v = ch.random_unitary(rng, groups, nt, 2)
        phi, psi = ch.decompose(v)
        phi_code, psi_code = ch.quantise(phi, psi, (5, 7))
        data = ch.pack_report(rng, layout, phi_code, psi_code)
        memory.write(0x1000 * (u + 1), data)
        users.append(model.UserCfg(0x1000 * (u + 1), len(data), 0, 2))
    low = model.run_job(model.Job(1, 0x000F, users, groups), regs, memory)
    high = model.run_job(model.Job(2, 0xC300, users, groups), regs, memory)
    split = model.run_job(model.Job(3, 0x8181, users, groups), regs, memory)
    assert low.status == high.status == split.status == model.JOB_OK
    assert (low.detail.q11 == high.detail.q11).all() and (low.detail.q11 == split.detail.q11).all()
    assert (high.words[:, [8, 9, 14, 15]] == low.words[:, :4]).all()
    assert (high.words[:, :8] == 0).all() and (high.words[:, 10:14] == 0).all()
    assert (split.words[:, [0, 7, 8, 15]] == low.words[:, :4]).all()
    # the tone path drives only the masked antennas, 8 to 15 included
    cfg = model.PpduCfg(False, 0, 0, 0, 0xC300, {0: 0, 1: 1, 2: 2, 3: 3}, 0, groups)
    tone_map = np.zeros(4096, dtype=np.int64)
    tone_map[:256] = (1 << 11) | (np.arange(256) % groups)
    lanes = np.zeros((4, 8, 2), dtype=np.int64)
    for s in range(4):
        lanes[s, s] = [1, 0]
    out = model.precode(cfg, high.words, tone_map, [0, 1, 2, 3], lanes)
    assert out.shape == (4, 16, 2)
    for s in range(4):
        assert (out[s] == high.words[s % groups, :, s]).all()
    assert (out[:, :8] == 0).all()


def test_limits_by_physical_antenna_above_seven():
    user = model.UserCfg(0, 1000, 0, 2)
    layouts = [model.LayoutRegs([0] * 14, 16, 120)] * 8
    limits = [fp.FP_ONE] * 16
    limits[12] = 0
    job = model.Job(1, 0x1F00, [user], 20, limit=True, ant_limit=limits)
    assert model.check_job(job, layouts) == model.JOB_BAD_MODE
    job.ant_mask = 0x2F00  # antenna 12 outside the mask
    assert model.check_job(job, layouts) == model.JOB_OK
    limits[12] = int(fp.from_float(2.5))
    job = model.Job(1, 0x1F00, [user], 20, limit=True, ant_limit=limits)
    assert job.row_limits == [fp.FP_ONE] * 4 + [limits[12]]
    # eight limits are those of antennas 0 to 7, the others keep 1.0
    short = model.Job(1, 0x0101, [user], 20, limit=True, ant_limit=[fp.FP_ZERO + 5] * 8)
    assert short.ant_limit == [5] * 8 + [fp.FP_ONE] * 8 and short.row_limits == [5, fp.FP_ONE]


def test_more_than_eight_antennas_refused(monkeypatch):
    # while the package's SOUND_ANT_MAX is 8
    monkeypatch.setattr(model, "SOUND_ANT_MAX", 8)
    layouts = [model.LayoutRegs([0] * 14, 16, 120)] * 8
    user = model.UserCfg(0, 1000, 0, 1)
    for mask in (0xFF00, 0x00FF, 0xAAAA, 0x8001):
        assert model.check_job(model.Job(1, mask, [user], 60), layouts) == model.JOB_OK, hex(mask)
    for mask in (0x01FF, 0xFF80, 0xFFFF, 0x5557):
        job = model.Job(1, mask, [user], 60)
        assert model.check_job(job, layouts) == model.JOB_BAD_MODE, hex(mask)
        # BAD_MODE comes before BAD_LAYOUT and SHORT_REPORT
        assert model.check_job(job, [model.LayoutRegs([], 16, 0)] * 8) == model.JOB_BAD_MODE
        assert model.run_job(job, layouts, model.Memory()).status == model.JOB_BAD_MODE
    job = model.Job(1, 0x0301, [user], 60)
    assert job.mode_word & 0xFF == 0x01 and job.ant_hi_word == 0x03


def test_descriptor_entry_check_edges():
    phi, psi, skip = model.FIELD_PHI, model.FIELD_PSI, model.FIELD_SKIP
    entry = model.entry_word
    assert model.entry_valid(entry(phi, 9, 14, 7))
    assert model.entry_valid(entry(phi, 1, 14, 0))
    assert not model.entry_valid(entry(phi, 9, 15, 7))
    assert not model.entry_valid(entry(phi, 9, 15, 0))
    assert model.entry_valid(entry(phi, 4, 7, 7))  # refused by release 1.4, whose rows stopped at 6
    assert not model.entry_valid(entry(phi, 10, 5, 2))
    assert not model.entry_valid(entry(phi, 3, 2, 3))
    assert model.entry_valid(entry(psi, 7, 15, 7))
    assert model.entry_valid(entry(psi, 7, 15, 0))
    assert model.entry_valid(entry(psi, 1, 8, 7))
    assert not model.entry_valid(entry(psi, 8, 15, 1))
    assert not model.entry_valid(entry(psi, 3, 7, 7))
    assert not model.entry_valid(entry(psi, 3, 0, 0))
    assert model.entry_valid(entry(skip, 16)) and model.entry_valid(entry(skip, 1))
    assert not model.entry_valid(entry(model.FIELD_INVALID, 1))
    # row bit 3 sits in entry bit 3, and reserved bits 2:0 change nothing
    assert entry(psi, 7, 15, 7) == (1 << 14) | (6 << 10) | (7 << 7) | (1 << 3) | (7 << 4)
    assert model.entry_fields(entry(psi, 7, 15, 7) | 0b111) == (psi, 7, 15, 7)
    for kind, width, row, col in ((phi, 5, 14, 6), (psi, 3, 9, 1), (skip, 16, 0, 0)):
        assert ch.Field(kind, width, row, col).entry() == entry(kind, width, row, col)
        assert model.entry_fields(entry(kind, width, row, col)) == (kind, width, row, col)
    # a release 1.x entry (bit 3 written 0) keeps its row
    assert model.entry_fields((0 << 14) | (8 << 10) | (5 << 7) | (2 << 4)) == (phi, 9, 5, 2)


def test_rows_above_nt_are_read_and_not_used():
    rng = np.random.default_rng(73)
    nt, nc, groups = 4, 2, 6
    layout = ch.make_layout(nt, nc, (5, 7), pad_bits=14)
    v = ch.random_unitary(rng, groups, nt, nc)
    phi, psi = ch.decompose(v)
    phi_code, psi_code = ch.quantise(phi, psi, (5, 7))
    data = ch.pack_report(rng, layout, phi_code, psi_code)
    plain = model.LayoutRegs(layout.entries(), 0, layout.group_bits)
    base = model.unpack_angles(data, plain, groups, nt, nc)
    # the same bits with the padding named as angles of rows 8, 14 and 15
    extra = [model.entry_word(model.FIELD_PHI, 5, 14, 0), model.entry_word(model.FIELD_PSI, 5, 15, 1),
             model.entry_word(model.FIELD_PHI, 4, 8, 3)]
    named = model.LayoutRegs(layout.entries() + extra, 0, layout.group_bits)
    wide = model.unpack_angles(data, named, groups, nt, nc)
    assert base[2] and wide[2]
    assert (base[0] == wide[0]).all() and (base[1] == wide[1]).all()


def test_layouts_of_128_entries_and_the_second_window():
    import make_case as mc
    assert mc.descriptor_address(0, 0) == 0x1000
    assert mc.descriptor_address(0, 31) == 0x107C
    assert mc.descriptor_address(0, 32) == 0x1400
    assert mc.descriptor_address(3, 45) == 0x1400 + 128 * 3 + 4 * 13
    assert mc.descriptor_address(7, 63) == 0x1400 + 128 * 7 + 124
    with pytest.raises(AssertionError):
        mc.descriptor_address(0, 64)
    assert model.LayoutRegs([0] * 128, 0, 128).cfg_word == 128
    assert model.layout_cfg_stored(0x1FF) == 0xFF

    # 128 fields pass when the period holds them, 129 fail
    user = model.UserCfg(0, 10000, 0, 8)
    job = model.Job(1, 0xFF00, [user], 4)
    assert job.period == 64
    assert model.check_job(job, [model.LayoutRegs([0] * 128, 0, 128)] * 8) == model.JOB_OK
    assert model.check_job(job, [model.LayoutRegs([0] * 129, 0, 129)] * 8) == model.JOB_BAD_LAYOUT
    small = model.Job(1, 0x00FF, [model.UserCfg(0, 10000, 0, 7)], 4)
    assert model.check_job(small, [model.LayoutRegs([0] * 113, 0, 113)] * 8) == model.JOB_BAD_LAYOUT
    assert model.check_job(small, [model.LayoutRegs([0] * 112, 0, 112)] * 8) == model.JOB_OK

    # firmware writes entries 64 to 127 through the second window, at the layout's own offset
    case = mc.Case("layout_windows", 1, "", [])
    skip = model.entry_word(model.FIELD_SKIP, 1)
    entries = [skip | (n & 7) for n in range(101)]
    case.layouts[5] = model.LayoutRegs(entries, 0, 101)
    case.program_layouts()
    writes = {int(words[1], 16): int(words[2], 16) for words in (line.split() for line in case.firmware)
              if words[0] == "write"}
    assert writes[0x200 + 40] == 101
    for j in range(51):
        low = entries[2 * j]
        high = entries[2 * j + 1] if 2 * j + 1 < len(entries) else 0
        address = 0x1000 + 640 + 4 * j if j < 32 else 0x1400 + 640 + 4 * (j - 32)
        assert writes[address] == low | (high << 16), j
    assert len([a for a in writes if 0x1000 <= a < 0x1800]) == 51


def test_staging_of_the_upper_antennas():
    import make_case as mc
    case = mc.Case("staging", 1, "", [])
    user = model.UserCfg(0x1000, 100, 0, 1)
    plans = [mc.Plan(model.Job(1, 0x00F0, [user], 2), None),
             mc.Plan(model.Job(2, 0x0F00, [user], 2), None),
             mc.Plan(model.Job(3, 0x0F01, [user], 2), None),
             mc.Plan(model.Job(4, 0x0003, [user], 2, limit=True), None)]
    limits = [fp.FP_ONE] * 16
    limits[9] = 77
    limits[14] = 78
    plans.append(mc.Plan(model.Job(5, 0x0201, [user], 2, limit=True, ant_limit=limits), None))
    seen = []
    for plan in plans:
        start = len(case.firmware)
        case.stage(plan)
        seen.append([line for line in case.firmware[start:] if line.startswith("write")])
    addresses = [[int(line.split()[1], 16) for line in lines] for lines in seen]
    # the first job writes no JOB_ANT_HI, since the reset value is its own
    assert 0x240 not in addresses[0]
    assert "write 240 f" in seen[1] and 0x240 not in addresses[2]
    assert "write 240 0" in seen[3]
    # a limited job writes antennas 0 to 7, and of 8 to 15 those in its mask or changed
    assert [a for a in addresses[3] if 0x120 <= a < 0x140 or 0x260 <= a < 0x280] == [0x120 + 4 * p for p in range(8)]
    upper = [line for line in seen[4] if 0x260 <= int(line.split()[1], 16) < 0x280]
    assert upper == ["write 264 4d", "write 278 4e"]
    assert "write 240 2" in seen[4]
    case.reset_model()
    assert case.staged_ant_hi == 0 and case.staged_limits == [fp.FP_ONE] * 16


# SUMS OVER SIXTEEN ANTENNAS
# A scalar reimplementation of the sums over antennas: every add and multiply is rounded from the
# exact rational by exact_round, and the trees are written out term by term.


class Exact:
    """Scalar float operations on encodings that keep the overflow of every operation."""

    def __init__(self):
        self.overflow = False

    def add(self, a, b):
        value, flag = exact_round(exact_value(a) + exact_value(b))
        self.overflow |= flag
        return value

    def mul(self, a, b):
        value, flag = exact_round(exact_value(a) * exact_value(b))
        self.overflow |= flag
        return value

    @staticmethod
    def neg(a):
        return 0 if (int(a) >> 16) & 0xFF == 0 else int(a) ^ fp.SIGN_BIT

    def cmul(self, x, y, conj_y=False):
        yr, yi = int(y[0]), (self.neg(y[1]) if conj_y else int(y[1]))
        re = self.add(self.mul(x[0], yr), self.neg(self.mul(x[1], yi)))
        im = self.add(self.mul(x[0], yi), self.mul(x[1], yr))
        return re, im

    def tree8(self, terms):
        terms = [int(t) for t in terms] + [0] * (8 - len(terms))
        assert len(terms) == 8
        t = terms
        return self.add(self.add(self.add(t[0], t[1]), self.add(t[2], t[3])),
                        self.add(self.add(t[4], t[5]), self.add(t[6], t[7])))

    def tree16(self, terms):
        terms = [int(t) for t in terms] + [0] * (16 - len(terms))
        assert len(terms) == 16
        return self.add(self.tree8(terms[:8]), self.tree8(terms[8:]))

    def antenna_sum(self, terms, nt):
        return self.tree16(terms) if nt > 8 else self.tree8(terms)

    def cantenna_sum(self, terms, nt):
        return (self.antenna_sum([t[0] for t in terms], nt), self.antenna_sum([t[1] for t in terms], nt))

    def ctree8(self, terms):
        return self.tree8([t[0] for t in terms]), self.tree8([t[1] for t in terms])


def exact_q11(x):
    """Q1.11 of an encoding: nearest integer of x 2^11, ties to even, saturated."""
    value = round(exact_value(x) * 2048)
    return min(max(value, -2048), 2047)


def exact_weights(h, x, use_identity, k, nt, lam, gain, frobenius=False):
    """Steps 1 and 3 to 7 of one group with the limit bit clear, from H (8, F) and X (k, k).

    Returns G, the corrected W (nt x k), n_c, s_c and the Q1.11 words (nt, k, 2).
    """
    ops = Exact()
    hv = [[(int(h[0][r, a]), int(h[1][r, a])) for a in range(nt)] for r in range(k)]
    xv = [[(int(x[0][r, c]), int(x[1][r, c])) for c in range(k)] for r in range(k)]

    # G over the antennas
    g = {}
    for r in range(k):
        for c in range(r, k):
            g[r, c] = ops.cantenna_sum([ops.cmul(hv[r][a], hv[c][a], conj_y=True) for a in range(nt)], nt)
        g[r, r] = (ops.add(g[r, r][0], lam[r]), g[r, r][1])

    # W over the streams
    w = [[ops.ctree8([ops.cmul(xv[m][c], hv[m][a], conj_y=True) for m in range(k)]) for c in range(k)]
         for a in range(nt)]

    # residual T over the antennas, correction over the streams
    if not use_identity:
        e = [[None] * k for _ in range(k)]
        for r in range(k):
            for c in range(k):
                t = ops.cantenna_sum([ops.cmul(hv[r][a], w[a][c]) for a in range(nt)], nt)
                xl = (ops.mul(xv[r][c][0], lam[r]), ops.mul(xv[r][c][1], lam[r]))
                s = (ops.add(t[0], xl[0]), ops.add(t[1], xl[1]))
                delta = fp.FP_ONE if r == c else 0
                e[r][c] = (ops.add(delta, ops.neg(s[0])), ops.add(0, ops.neg(s[1])))
        corrected = []
        for a in range(nt):
            row = []
            for c in range(k):
                d = ops.ctree8([ops.cmul(w[a][m], e[m][c]) for m in range(k)])
                row.append((ops.add(w[a][c][0], d[0]), ops.add(w[a][c][1], d[1])))
            corrected.append(row)
        w = corrected

    # column powers over the antennas
    norms = []
    for c in range(k):
        powers = [ops.add(ops.mul(w[a][c][0], w[a][c][0]), ops.mul(w[a][c][1], w[a][c][1])) for a in range(nt)]
        norms.append(ops.antenna_sum(powers, nt))
    if frobenius:
        root = int(fp.rsqrt(ops.tree8(norms))[0])
        scales = [ops.mul(root, gain)] * k
    else:
        scales = [ops.mul(int(fp.rsqrt(n)[0]), gain) for n in norms]
    words = [[(exact_q11(ops.mul(w[a][c][0], scales[c])), exact_q11(ops.mul(w[a][c][1], scales[c])))
              for c in range(k)] for a in range(nt)]
    return g, w, norms, scales, words


def test_t16_against_fractions():
    rng = np.random.default_rng(81)
    ops = Exact()
    for count in (9, 12, 16):
        terms = fp.from_float(rng.standard_normal((60, count)) * 2.0 ** rng.integers(-20, 20, (60, count)))
        total, _ = fp.sum16(terms)
        for row in range(60):
            assert int(total[row]) == ops.tree16(list(terms[row]))
    # Each beat loses its 1.0 against 2^30 before the beats meet, so T16 gives +0. Pairing antenna
    # a with antenna a + 8 first would give 2.0.
    big = int(fp.from_float(2.0 ** 30))
    terms = np.array([big, fp.FP_ONE] + [0] * 6 + [fp.neg(big), fp.FP_ONE] + [0] * 6)
    assert int(fp.sum16(terms)[0]) == 0
    assert int(fp.sum8(terms[:8])[0]) == big
    # the overflow of the joining add
    top = np.array([fp.FP_MAX] + [0] * 7 + [fp.FP_MAX] + [0] * 7)
    assert bool(fp.sum16(top)[1]) and not fp.sum8(top[:8])[1]
    with pytest.raises(ValueError):
        fp.frame_sum(terms, 8)


def test_t16_over_a_zero_beat_is_t8():
    rng = np.random.default_rng(82)
    terms = fp.from_float(rng.standard_normal((3000, 8)) * 2.0 ** rng.integers(-60, 60, (3000, 8)))
    terms[:100] = fp.neg(terms[:100])
    eight, o8 = fp.sum8(terms)
    sixteen, o16 = fp.sum16(np.pad(terms, [(0, 0), (0, 8)]))
    assert np.array_equal(eight, sixteen) and np.array_equal(o8, o16)


@pytest.mark.parametrize("nt", range(9, 17))
def test_bit_true_v_at_sixteen(nt):
    rng = np.random.default_rng(200 + nt)
    for nc in range(1, 5):
        channel = ch.rayleigh(rng, 100, nc, nt)
        v = ch.steering(channel, nc)
        phi, psi = ch.decompose(v)
        phi_code, psi_code = ch.quantise(phi, psi, (7, 9))
        phi_idx, psi_idx = model.angle_indices(phi_code, psi_code, nt, nc, (7, 9))
        assert phi_idx.shape == (100, 16, 8)
        bit_true, overflow = model.rebuild_v(phi_idx, psi_idx, nt, nc)
        assert not overflow.any() and bit_true[0].shape == (100, nt, nc)
        vq = fp.to_complex(bit_true)
        gram = np.conj(vq).transpose(0, 2, 1) @ vq
        assert np.abs(gram - np.eye(nc)).max() < 2 ** -10
        rebuilt = ch.rebuild(*ch.dequantise(phi_code, psi_code, (7, 9)), nt, nc)
        assert np.abs(vq - rebuilt).max() < 2 ** -12
        # the quantised angles describe the channel's own steering vectors
        assert np.abs(np.abs(np.conj(rebuilt).transpose(0, 2, 1) @ v) - np.eye(nc)).max() < 0.05


def test_report_round_trip_with_four_bit_rows():
    rng = np.random.default_rng(83)
    for nt, nc, codebook in ((16, 4, (7, 9)), (9, 1, (5, 7)), (13, 3, (7, 9))):
        groups = 7
        layout = ch.make_layout(nt, nc, codebook, header_bits=21, skip_before=[5], pad_bits=3)
        phi_code, psi_code = ch.quantise(*ch.decompose(ch.random_unitary(rng, groups, nt, nc)), codebook)
        data = ch.pack_report(rng, layout, phi_code, psi_code)
        regs = model.LayoutRegs(layout.entries(), layout.header_bits, layout.group_bits)
        rows = [model.entry_fields(entry)[2] for entry in regs.entries]
        assert max(rows) == nt - 1 and all(model.entry_valid(entry) for entry in regs.entries)
        phi_idx, psi_idx, complete = model.unpack_angles(data, regs, groups, nt, nc)
        assert complete and phi_idx.shape == (groups, 16, 8)
        b_psi, b_phi = codebook
        for i in range(min(nc, nt - 1)):
            for k in range(i, nt - 1):
                assert np.array_equal(phi_idx[:, k, i], model.phi_index(phi_code[:, k, i], b_phi)), (k, i)
            for l in range(i + 1, nt):
                assert np.array_equal(psi_idx[:, l, i], model.psi_index(psi_code[:, l, i], b_psi)), (l, i)
        # without psi(nt - 1, 0) the user is not complete
        short = model.LayoutRegs([e for e in regs.entries if model.entry_fields(e)[1:] != (b_psi, nt - 1, 0)
                                  or model.entry_fields(e)[0] != model.FIELD_PSI], layout.header_bits,
                                 layout.group_bits)
        assert len(short.entries) == len(regs.entries) - 1
        assert not model.unpack_angles(data, short, groups, nt, nc)[2]
        # phi(14, 3) and psi(15, 3) decode from entry bit 3
        if nt == 16:
            assert (model.FIELD_PHI, b_phi, 14, 3) in [model.entry_fields(e) for e in regs.entries]
            assert (model.FIELD_PSI, b_psi, 15, 3) in [model.entry_fields(e) for e in regs.entries]


def sixteen_h(rng, groups, nt, ncs, correlated=False):
    h = random_h(rng, groups, nt, ncs, correlated)
    assert h[0].shape == (groups, 8, 16)
    return h


@pytest.mark.parametrize("nt, ncs", [(9, [1, 1, 1]), (12, [2, 2, 1, 1]), (16, [1] * 8), (16, [4, 4])])
def test_gram_at_sixteen_against_scalar(nt, ncs):
    rng = np.random.default_rng(84 + nt)
    k = sum(ncs)
    h = sixteen_h(rng, 3, nt, ncs)
    lam = fp.from_float(rng.uniform(0, 0.1, k))
    g, overflow = model.gram(h, k, nt, lam)
    assert not overflow.any()
    for group in range(3):
        eye = model.identity(1, k)
        expect = exact_weights((h[0][group], h[1][group]), (eye[0][0], eye[1][0]), True, k, nt, lam, fp.FP_ONE)[0]
        for (r, c), (re, im) in expect.items():
            assert (int(g[0][group, r, c]), int(g[1][group, r, c])) == (re, im), (group, r, c)
            assert (int(g[0][group, c, r]), int(g[1][group, c, r])) == (re, Exact.neg(im))


@pytest.mark.parametrize("nt, ncs, frobenius", [(9, [2, 1], False), (16, [1] * 8, False), (13, [3, 3], True),
                                                (16, [2, 2, 2, 2], True)])
def test_weights_at_sixteen_against_scalar(nt, ncs, frobenius):
    rng = np.random.default_rng(90 + nt)
    k = sum(ncs)
    groups = 3
    h = sixteen_h(rng, groups, nt, ncs, correlated=True)
    lam = fp.from_float(rng.uniform(0, 0.05, k))
    gain = fp.from_float(1.25)
    result = model.weights(h, k, nt, lam, gain=gain, frobenius=frobenius)
    assert result.q11.shape == (groups, 16, 8, 2) and not result.flagged.any()
    g, _ = model.gram(h, k, nt, lam)
    x, _, _, _ = model.gauss_jordan(g, 0)
    # the last group again with X = I, as a flagged group has it
    plain = model.weight_product(h, model.identity(groups, k), np.ones(groups, dtype=bool), k, nt, lam, gain,
                                 frobenius)
    for group in range(groups):
        eye = model.identity(1, k)
        for use_identity, run, xg in ((False, result, (x[0][group], x[1][group])),
                                      (True, plain, (eye[0][0], eye[1][0]))):
            _, w, _, scales, words = exact_weights((h[0][group], h[1][group]), xg, use_identity, k, nt, lam,
                                                       gain, frobenius)
            assert [[(int(run.w[0][group, a, c]), int(run.w[1][group, a, c])) for c in range(k)]
                    for a in range(nt)] == w
            assert [int(s) for s in run.scale[group, :k]] == scales
            assert run.q11[group, :nt, :k].tolist() == [[list(word) for word in row] for row in words]
            assert not run.q11[group, nt:].any() and not run.q11[group, :, k:].any()


def test_f8_weights_unchanged_by_a_zero_beat():
    rng = np.random.default_rng(86)
    for nt, ncs, options in ((8, [1] * 8, {}), (5, [2, 2], dict(frobenius=True)), (3, [1, 1], dict(su=True))):
        k = sum(ncs)
        h = random_h(rng, 50, nt, ncs)
        assert h[0].shape == (50, 8, 8)
        wide = (np.pad(h[0], [(0, 0), (0, 0), (0, 8)]), np.pad(h[1], [(0, 0), (0, 0), (0, 8)]))
        limits = fp.from_float(rng.uniform(0.05, 1, nt))
        narrow = model.weights(h, k, nt, fp.from_float(0.01), gain=fp.from_float(1.5), limit=True,
                               row_limits=limits, **options)
        for frame in (None, 16):
            padded = model.weights(wide, k, nt, fp.from_float(0.01), gain=fp.from_float(1.5), limit=True,
                                   row_limits=limits, frame=frame, **options)
            assert np.array_equal(padded.q11[:, :8], narrow.q11) and not padded.q11[:, 8:].any()
            for name in ("scale", "scale_limited", "m", "flagged", "overflow", "saturated", "limited"):
                assert np.array_equal(getattr(padded, name), getattr(narrow, name)), name


@pytest.mark.parametrize("nt", [9, 12, 16])
def test_weights_at_sixteen_against_float64(nt):
    rng = np.random.default_rng(87 + nt)
    ncs = [1] * 8 if nt > 10 else [2, 1, 1, 2]
    k = sum(ncs)
    h = sixteen_h(rng, 300, nt, ncs, correlated=nt == 12)
    result = model.weights(h, k, nt, gain=fp.FP_ONE)
    hc = fp.to_complex(h)[:, :k, :nt]
    w = fp.to_complex(result.w)[:, :nt, :k]
    # zero forcing on the model's own H, in float64
    exact = np.conj(hc).transpose(0, 2, 1) @ np.linalg.inv(hc @ np.conj(hc).transpose(0, 2, 1))
    error = np.linalg.norm(w - exact, axis=(1, 2)) / np.linalg.norm(exact, axis=(1, 2))
    cond = ch.condition(hc)
    assert (error < 2 ** -13 * cond ** 2).all()
    exact = exact / np.linalg.norm(exact, axis=1, keepdims=True)
    q = (result.q11[..., 0] + 1j * result.q11[..., 1])[:, :nt, :k] / 2048
    assert np.abs(q - exact).max() < 2 ** -9
    product = hc @ w
    diagonal = np.diagonal(product, axis1=1, axis2=2)
    leak = (np.abs(product - np.eye(k) * diagonal[:, None, :]) ** 2).sum(axis=1) / np.abs(diagonal) ** 2
    assert np.percentile(10 * np.log10(leak + 1e-30), 99) < -60


def test_limit_step_at_sixteen_against_fractions():
    rng = np.random.default_rng(88)
    checked = 0
    for ncs, nt, frobenius, gain in (([1] * 8, 16, False, 1.25), ([2, 2], 11, True, 1.0), ([4], 9, False, 3.0)):
        k = sum(ncs)
        h = sixteen_h(rng, 8, nt, ncs)
        limits = fp.from_float(k * gain ** 2 / nt * 2.0 ** rng.uniform(-4, 1, size=(8, nt)))
        for limit in (True, False):
            result = model.weights(h, k, nt, gain=fp.from_float(gain), frobenius=frobenius, limit=limit,
                                   row_limits=limits)
            assert result.ratio.shape == (8, 16) and not result.ratio[:, nt:].any()
            for group in range(8):
                w = (result.w[0][group], result.w[1][group])
                m, limited, scales, overflow = exact_limit_step(w, result.scale[group], k, nt, limits[group], limit)
                assert int(result.m[group]) == m
                assert bool(result.limited[group]) == limited
                assert result.scale_limited[group, :k].tolist() == scales
                assert bool(result.limit_overflow[group]) == overflow
                checked += int(limited)
    assert checked >= 12


def test_sound_ant_max_of_the_package():
    text = (Path(__file__).resolve().parents[2] / "rtl" / "czf_pkg.sv").read_text()
    assert re.search(r"localparam int SOUND_ANT_MAX = %d;" % model.SOUND_ANT_MAX, text)
    assert model.SOUND_ANT_MAX in (8, 16)


def sixteen_job(rng, nt, ncs, ngroups, mask):
    layouts = [ch.make_layout(nt, nc, (7, 9), header_bits=8) for nc in ncs]
    job, regs, memory = report_job(rng, nt, layouts, ncs, ngroups, 0, [None] * len(ncs), mmse=False)
    job.ant_mask = mask
    return job, regs, memory


def test_checks_of_a_sixteen_antenna_job(monkeypatch):
    layouts = [model.LayoutRegs([0] * 14, 16, 120)] * 8
    user = model.UserCfg(0, 1000, 0, 1)
    job = model.Job(1, 0xFFFF, [model.UserCfg(0, 1000, u, 1) for u in range(8)], 60)
    assert (job.nt, job.frame, job.period) == (16, 16, 128)
    assert (model.Job(1, 0x00FF, [user] * 8, 60).frame, model.Job(1, 0x0301, [user] * 8, 60).frame) == (8, 8)
    expect = model.JOB_OK if model.SOUND_ANT_MAX == 16 else model.JOB_BAD_MODE
    assert model.check_job(job, layouts) == expect
    monkeypatch.setattr(model, "SOUND_ANT_MAX", 16)
    assert model.check_job(job, layouts) == model.JOB_OK
    # the fields of all users must fit P = 16K: 8 users of 32 fields fill 128, one more field is too many
    assert model.check_job(job, [model.LayoutRegs([0] * 32, 16, 120)] * 8) == model.JOB_OK
    assert model.check_job(job, [model.LayoutRegs([0] * 32, 16, 120)] * 7 + [model.LayoutRegs([0] * 33, 16, 120)]
                           ) == model.JOB_BAD_LAYOUT
    one = model.Job(1, 0x1FF, [model.UserCfg(0, 1000, 0, 1)], 60)
    assert one.period == 16
    assert model.check_job(one, [model.LayoutRegs([0] * 32, 16, 120)] * 8) == model.JOB_OK
    assert model.check_job(one, [model.LayoutRegs([0] * 33, 16, 120)] * 8) == model.JOB_BAD_LAYOUT
    # K above Nt, and Nc above Nt, stay refused
    assert model.check_job(model.Job(1, 0x1FF, [model.UserCfg(0, 1000, 0, 4)] * 3, 60), layouts) == model.JOB_BAD_MODE
    assert model.check_job(model.Job(1, 0x1FF, [model.UserCfg(0, 1000, 0, 4)] * 2, 60), layouts) == model.JOB_OK


@pytest.mark.parametrize("nt, ncs, mask", [(16, [1] * 8, 0xFFFF), (9, [2, 1, 1], 0x80FF), (12, [4, 2], 0xF0FF),
                                           (10, [1, 3], 0x3FF0)])
def test_sixteen_antenna_job(monkeypatch, nt, ncs, mask):
    monkeypatch.setattr(model, "SOUND_ANT_MAX", 16)
    rng = np.random.default_rng(89 + nt)
    job, regs, memory = sixteen_job(rng, nt, ncs, 9, mask)
    assert job.nt == nt
    result = model.run_job(job, regs, memory)
    assert result.status == model.JOB_OK and result.complete and not result.overflow
    assert result.words.shape == (9, 16, 8, 2)
    physical = model.active_antennas(mask)
    others = [p for p in range(16) if p not in physical]
    assert not result.words[:, others].any() and not result.words[:, :, job.k:].any()
    # each user's V against its float64 rebuild, and H as the conjugate columns of the Vs
    row = 0
    hc = fp.to_complex(result.h)
    for u, v in zip(job.users, result.v):
        data = memory.read(u.address, u.length)
        phi_idx, psi_idx, _ = model.unpack_angles(data, regs[job.users.index(u)], 9, nt, u.nc)
        values = fp.to_complex(v)
        assert values.shape == (9, nt, u.nc)
        angles = (2 * np.pi * phi_idx / 1024, 2 * np.pi * psi_idx / 1024)
        assert np.abs(values - ch.rebuild(*angles, nt, u.nc)).max() < 2 ** -12
        assert np.array_equal(hc[:, row:row + u.nc, :nt], np.conj(values).transpose(0, 2, 1))
        row += u.nc
    assert not hc[:, :, nt:].any()
    # the words are zero forcing on that H, by active antenna at its physical place
    k = job.k
    h = hc[:, :k, :nt]
    exact = np.conj(h).transpose(0, 2, 1) @ np.linalg.inv(h @ np.conj(h).transpose(0, 2, 1))
    exact = exact / np.linalg.norm(exact, axis=1, keepdims=True)
    words = result.words[:, physical, :k]
    assert np.abs((words[..., 0] + 1j * words[..., 1]) / 2048 - exact).max() < 2 ** -9


def test_job_time_of_both_frames():
    # the specification's worst cases: 67,115 cycles at F = 8 and 133,326 at F = 16
    assert model.job_time(8, 1024) == 7 + 640 + 1023 * 64 + (353 + 640) + 3 == 67115 < 72000
    assert model.job_time(8, 1024, frame=16) == 7 + 896 + 1023 * 128 + (452 + 8 * 128) + 3 == 133326
    assert model.job_time(1, 1, frame=16) == 7 + 896 + 452 + 8 * 16 + 3
    assert model.job_time(3, 10, 2, frame=16) - model.job_time(3, 10, frame=16) == 2 * 48
    assert model.dispatch_time(8, 1024, frame=16) == 133326 - 7
    assert model.error_bound(2, 5, frame=16) - model.error_bound(2, 5) == (896 - 640) + 5 * 16
    for k in range(1, 9):
        job = model.Job(1, 0xFFFF, [model.UserCfg(0, 100, 0, 1)] * k, 10)
        assert job.period == 16 * k and model.job_time(k, 10, frame=job.frame) == model.job_time(
            k, 10, frame=16)


def test_shares_and_conditions_at_sixteen():
    # P = 128: Q = 6, and eight one-stream users reach equal shares from 683 group bits
    assert not model.equal_shares(128, [682] * 8) and model.equal_shares(128, [683] * 8)
    assert model.own_shares(128, [682] * 8) == [64] * 8
    # one user never reaches them: at P = 16, Q = 39
    assert model.own_shares(16, [1024]) == [32 + 2 * 156] and not model.equal_shares(16, [1024])
    # 802.11 layouts of four-stream users at 16 antennas meet the conditions at F = 16
    layouts = [ch.make_layout(16, 4, (7, 9), header_bits=1024) for _ in range(2)]
    assert layouts[0].group_bits == (15 + 14 + 13 + 12) * (9 + 7) == 864
    assert model.meets_job_time_conditions(128, layouts, frame=16)
    # the first-groups condition applies at F = 8 only
    assert not model.meets_job_time_conditions(128, layouts)
    assert not model.meets_job_time_conditions(16, layouts[:1], frame=16)
