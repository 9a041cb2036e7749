import numpy as np

# FORMAT
FRAC_BITS = 16
SIG_BITS = 17
BIAS = 127
EXP_MAX = 255
SIGN_BIT = 1 << 24
FP_ZERO = 0
FP_ONE = BIAS << FRAC_BITS
FP_MAX = (EXP_MAX << FRAC_BITS) | 0xFFFF
FP_MASK = (1 << 25) - 1

# A significand S stands for S * 2^(base - SCALE) with this offset.
SCALE = BIAS + FRAC_BITS

# Exponent gaps past this are folded into a sticky bit before the add.
ALIGN_LIMIT = 40

Q11_MIN = -2048
Q11_MAX = 2047


def as_int(x):
    return np.asarray(x, dtype=np.int64)


def fields(x):
    x = as_int(x)
    return (x >> 24) & 1, (x >> 16) & 0xFF, x & 0xFFFF


def significand(exponent, fraction):
    return np.where(exponent == 0, 0, fraction | (1 << FRAC_BITS))


def is_zero(x):
    return fields(x)[1] == 0


def bit_length(value):
    value = as_int(value)
    length = np.zeros_like(value)
    rest = value.copy()
    for step in (32, 16, 8, 4, 2, 1):
        high = (rest >> step) != 0
        length += np.where(high, step, 0)
        rest = np.where(high, rest >> step, rest)
    return length + (rest != 0)


def round_pack(sign, magnitude, base):
    """Round sign * magnitude * 2^(base - SCALE) to the format."""
    sign = as_int(sign)
    magnitude = as_int(magnitude)
    base = as_int(base)
    length = bit_length(magnitude)
    shift = length - SIG_BITS

    # right shift with ties to even
    right = np.clip(shift, 0, 62)
    kept = magnitude >> right
    rest = magnitude & ((np.int64(1) << right) - 1)
    half = np.where(right > 0, np.int64(1) << np.maximum(right - 1, 0), 0)
    up = (right > 0) & ((rest > half) | ((rest == half) & ((kept & 1) == 1)))
    kept = kept + up

    # left shift is exact
    left = np.clip(-shift, 0, 62)
    kept = np.where(shift < 0, magnitude << left, kept)

    exponent = base + shift
    carry = kept >> SIG_BITS
    kept = np.where(carry != 0, kept >> 1, kept)
    exponent = exponent + carry

    zero = (magnitude == 0) | (exponent < 1)
    overflow = ~zero & (exponent > EXP_MAX)
    packed = (sign << 24) | (np.clip(exponent, 0, EXP_MAX) << FRAC_BITS) | (kept & 0xFFFF)
    packed = np.where(overflow, (sign << 24) | FP_MAX, packed)
    packed = np.where(zero, 0, packed)
    return packed, overflow


# BASIC OPERATIONS


def neg(x):
    x = as_int(x)
    return np.where(is_zero(x), 0, x ^ SIGN_BIT)


def add(a, b):
    a = as_int(a)
    b = as_int(b)
    sign_a, exp_a, frac_a = fields(a)
    sign_b, exp_b, frac_b = fields(b)
    sig_a = significand(exp_a, frac_a)
    sig_b = significand(exp_b, frac_b)

    # order by magnitude
    swap = (b & 0xFFFFFF) > (a & 0xFFFFFF)
    big_sign = np.where(swap, sign_b, sign_a)
    big_exp = np.where(swap, exp_b, exp_a)
    big_sig = np.where(swap, sig_b, sig_a)
    small_sign = np.where(swap, sign_a, sign_b)
    small_exp = np.where(swap, exp_a, exp_b)
    small_sig = np.where(swap, sig_a, sig_b)

    # align, folding far operands into a sticky unit
    gap = big_exp - small_exp
    gap_used = np.minimum(gap, ALIGN_LIMIT)
    big_aligned = big_sig << gap_used
    small_aligned = np.where(gap > ALIGN_LIMIT, (small_sig != 0).astype(np.int64), small_sig)

    total = np.where(big_sign == small_sign, big_aligned + small_aligned, big_aligned - small_aligned)
    return round_pack(big_sign, total, big_exp - gap_used)


def sub(a, b):
    return add(a, neg(b))


def mul(a, b):
    sign_a, exp_a, frac_a = fields(a)
    sign_b, exp_b, frac_b = fields(b)
    product = significand(exp_a, frac_a) * significand(exp_b, frac_b)
    return round_pack(sign_a ^ sign_b, product, exp_a + exp_b - SCALE)


def less(a, b):
    return to_float(a) < to_float(b)


# RECIPROCAL AND RECIPROCAL SQUARE ROOT

RECIP_SEED = np.array([((1 << 19) // (257 + 2 * i) + 1) >> 1 for i in range(128)], dtype=np.int64)


def _rsqrt_seed(j):
    parity, index = j >> 7, j & 127
    weight = (1 << parity) * (256 + 2 * index + 1)
    q = 1
    while (2 * (q + 1) - 1) ** 2 * weight <= 1 << 30:
        q += 1
    return q


RSQRT_SEED = np.array([_rsqrt_seed(j) for j in range(256)], dtype=np.int64)


def recip_core(fraction):
    """Integer steps of the reciprocal for a fraction, giving (Y, Z)."""
    m = as_int(fraction) | (1 << FRAC_BITS)
    r = RECIP_SEED[as_int(fraction) >> 9]
    p = m * r
    e = ((1 << 26) - p) >> 2
    es = e >> 8
    e2 = (es * es) >> 8
    d = (1 << 24) + e + e2
    y = r * d
    z = (y + (1 << 16)) >> 17
    return y, z


def recip(a):
    sign, exponent, fraction = fields(a)
    _, z = recip_core(fraction)
    result_exp = np.where(fraction == 0, 254 - exponent, 253 - exponent)
    result_frac = np.where(fraction == 0, 0, z & 0xFFFF)
    packed = (sign << 24) | (np.maximum(result_exp, 0) << FRAC_BITS) | result_frac
    packed = np.where(result_exp < 1, 0, packed)
    overflow = exponent == 0
    packed = np.where(overflow, FP_MAX, packed)
    return packed, overflow


def rsqrt_core(exponent, fraction):
    parity = 1 - (as_int(exponent) & 1)
    fraction = as_int(fraction)
    t = (fraction | (1 << FRAC_BITS)) << parity
    r = RSQRT_SEED[(parity << 7) | (fraction >> 9)]
    s = r * r
    p = t * s
    e = ((1 << 36) - p) >> 12
    es = e >> 8
    e2 = (es * es) >> 8
    d = (1 << 24) + (e >> 1) + ((3 * e2) >> 3)
    y = r * d
    z = (y + (1 << 16)) >> 17
    return y, z


def rsqrt(a):
    sign, exponent, fraction = fields(a)
    _, z = rsqrt_core(exponent, fraction)
    exact = (fraction == 0) & ((exponent & 1) == 1)
    result_exp = np.where(exact, ((380 - exponent) >> 1) + 1, (380 - exponent) >> 1)
    result_frac = np.where(exact, 0, z & 0xFFFF)
    packed = (result_exp << FRAC_BITS) | result_frac
    overflow = (exponent == 0) | (sign == 1)
    packed = np.where(overflow, FP_MAX, packed)
    return packed, overflow


# CONVERSIONS


def to_float(x):
    sign, exponent, fraction = fields(x)
    value = np.ldexp(1.0 + fraction / 65536.0, (exponent - BIAS).astype(np.int32))
    value = np.where(sign == 1, -value, value)
    return np.where(exponent == 0, 0.0, value)


def from_float(value):
    """Round float64 values to the format, ties to even."""
    value = np.asarray(value, dtype=np.float64)
    mantissa, exponent = np.frexp(np.abs(value))
    magnitude = np.ldexp(mantissa, 53).astype(np.int64)
    packed, _ = round_pack((value < 0).astype(np.int64), magnitude, exponent.astype(np.int64) - 53 + SCALE)
    return packed


def to_q11(x):
    """Q1.11 value and saturation flag."""
    sign, exponent, fraction = fields(x)
    magnitude = significand(exponent, fraction)
    shift = SCALE - 11 - exponent
    right = np.clip(shift, 0, 62)
    kept = magnitude >> right
    rest = magnitude & ((np.int64(1) << right) - 1)
    half = np.where(right > 0, np.int64(1) << np.maximum(right - 1, 0), 0)
    up = (right > 0) & ((rest > half) | ((rest == half) & ((kept & 1) == 1)))
    kept = kept + up
    big = (shift < 0) & (magnitude != 0)
    kept = np.where(shift <= 0, magnitude << np.clip(-shift, 0, 20), kept)
    value = np.where(sign == 1, -kept, kept)
    saturated = big | (value > Q11_MAX) | (value < Q11_MIN)
    value = np.clip(value, Q11_MIN, Q11_MAX)
    return value, saturated


# COMPLEX VALUES
# A complex value is a pair (re, im) of integer arrays.


def cneg(z):
    return neg(z[0]), neg(z[1])


def cmul(x, y, conj_y=False):
    xr, xi = x
    yr, yi = y
    if conj_y:
        yi = neg(yi)
    rr, o1 = mul(xr, yr)
    ii, o2 = mul(xi, yi)
    ri, o3 = mul(xr, yi)
    ir, o4 = mul(xi, yr)
    re, o5 = add(rr, neg(ii))
    im, o6 = add(ri, ir)
    return (re, im), o1 | o2 | o3 | o4 | o5 | o6


def cscale(x, r):
    re, o1 = mul(x[0], r)
    im, o2 = mul(x[1], r)
    return (re, im), o1 | o2


def cadd(x, y, subtract=False):
    if subtract:
        y = cneg(y)
    re, o1 = add(x[0], y[0])
    im, o2 = add(x[1], y[1])
    return (re, im), o1 | o2


def pad8(terms):
    """Pad the last axis to eight terms with +0."""
    terms = as_int(terms)
    missing = 8 - terms.shape[-1]
    if missing < 0:
        raise ValueError("more than eight terms")
    if missing == 0:
        return terms
    pad = [(0, 0)] * (terms.ndim - 1) + [(0, missing)]
    return np.pad(terms, pad)


def sum8(terms):
    """Fixed tree ((t0+t1)+(t2+t3))+((t4+t5)+(t6+t7)) over the last axis."""
    level = pad8(terms)
    overflow = np.zeros(level.shape[:-1], dtype=bool)
    while level.shape[-1] > 1:
        level, flag = add(level[..., 0::2], level[..., 1::2])
        overflow |= flag.any(axis=-1)
    return level[..., 0], overflow


def csum8(terms):
    re, o1 = sum8(terms[0])
    im, o2 = sum8(terms[1])
    return (re, im), o1 | o2


def cdot8(a, b, conj_b=False):
    """Tree sum over the last axis of a[k] * b[k] or a[k] * conj(b[k])."""
    a = (pad8(a[0]), pad8(a[1]))
    b = (pad8(b[0]), pad8(b[1]))
    product, o1 = cmul(a, b, conj_b)
    total, o2 = csum8(product)
    return total, o1.any(axis=-1) | o2


def sum16(terms):
    """T16 = add(T8(t0..t7), T8(t8..t15)) over the last axis, absent terms +0."""
    terms = as_int(terms)
    missing = 16 - terms.shape[-1]
    if missing < 0:
        raise ValueError("more than sixteen terms")
    terms = np.pad(terms, [(0, 0)] * (terms.ndim - 1) + [(0, missing)])
    low, o1 = sum8(terms[..., :8])
    high, o2 = sum8(terms[..., 8:])
    total, o3 = add(low, high)
    return total, o1 | o2 | o3


def frame_sum(terms, frame):
    """Sum over the antennas of a job: T8 at frame 8, T16 at frame 16."""
    if frame == 8:
        return sum8(terms)
    if frame == 16:
        return sum16(terms)
    raise ValueError("frame is 8 or 16")


def cframe_sum(terms, frame):
    re, o1 = frame_sum(terms[0], frame)
    im, o2 = frame_sum(terms[1], frame)
    return (re, im), o1 | o2


def cdot_frame(a, b, frame, conj_b=False):
    """Sum over the antennas (last axis) of a[a] * b[a] or a[a] * conj(b[a]) on the frame's tree."""
    product, o1 = cmul((as_int(a[0]), as_int(a[1])), (as_int(b[0]), as_int(b[1])), conj_b)
    total, o2 = cframe_sum(product, frame)
    return total, o1.any(axis=-1) | o2


def to_complex(z):
    return to_float(z[0]) + 1j * to_float(z[1])


def from_complex(values):
    values = np.asarray(values)
    return from_float(values.real), from_float(values.imag)
