#!/usr/bin/env python3
import argparse
import os

import numpy as np

import czf_float as fp

SIGN = fp.SIGN_BIT


def encode(sign, exponent, fraction):
    return (np.asarray(sign, dtype=np.int64) << 24) | (np.asarray(exponent, dtype=np.int64) << 16) | np.asarray(fraction, dtype=np.int64)


def random_floats(rng, count, low=1, high=255):
    return encode(rng.integers(0, 2, count), rng.integers(low, high + 1, count), rng.integers(0, 1 << 16, count))


def junk_zeros(rng, count):
    return encode(rng.integers(0, 2, count), 0, rng.integers(0, 1 << 16, count))


def hex_float(x):
    return "%07x" % int(x)


def hex_complex(re, im):
    return "%013x" % ((int(im) << 25) | int(re))


def search_pairs(rng, want, count, draws=1 << 22):
    """Significand pairs whose 34-bit product satisfies want(product)."""
    found_a = []
    found_b = []
    while len(found_a) < count:
        a = rng.integers(1 << 16, 1 << 17, draws)
        b = rng.integers(1 << 16, 1 << 17, draws)
        hit = want(a * b)
        found_a += list(a[hit])
        found_b += list(b[hit])
    return np.array(found_a[:count]) & 0xFFFF, np.array(found_b[:count]) & 0xFFFF


# ADD


def add_operands(rng, count):
    one = fp.FP_ONE
    pairs = [
        # ties to even and rounding carries
        (one, 110 << 16),
        (one, (111 << 16) | 0x8000),
        (one | SIGN, 110 << 16 | SIGN),
        ((127 << 16) | 1, 110 << 16),
        ((127 << 16) | 0xFFFF, 110 << 16),
        ((127 << 16) | 0xFFFF, 111 << 16),
        ((127 << 16) | 0xFFFF, 109 << 16),
        (one, (110 << 16) | 1),
        (one, (110 << 16) | SIGN),
        (one, (111 << 16) | SIGN),
        ((128 << 16), (110 << 16) | SIGN),
        ((128 << 16), (111 << 16) | SIGN),
        ((128 << 16), (109 << 16) | 0xFFFF | SIGN),
        # cancellation
        (one, one | SIGN),
        ((127 << 16) | 1, one | SIGN),
        ((127 << 16) | 0x8000, (126 << 16) | 0xFFFF | SIGN),
        ((140 << 16) | 0x1234, (140 << 16) | 0x1233 | SIGN),
        ((128 << 16), (127 << 16) | 0xFFFF | SIGN),
        # flush boundary
        ((2 << 16), (1 << 16) | SIGN),
        ((2 << 16) | 1, (2 << 16) | SIGN),
        ((1 << 16) | 0x8000, (1 << 16) | SIGN),
        ((1 << 16), (1 << 16)),
        ((1 << 16) | 1, (1 << 16) | SIGN),
        ((1 << 16), 0),
        # saturation
        (fp.FP_MAX, fp.FP_MAX),
        (fp.FP_MAX | SIGN, fp.FP_MAX | SIGN),
        (fp.FP_MAX, (238 << 16)),
        (fp.FP_MAX, (239 << 16)),
        (fp.FP_MAX, (239 << 16) | SIGN),
        ((255 << 16), (255 << 16)),
        ((254 << 16) | 0xFFFF, (254 << 16) | 0xFFFF),
        (fp.FP_MAX, fp.FP_MAX | SIGN),
        # zeros and signs
        (0, 0),
        (SIGN, SIGN),
        (0x00ABCD, SIGN | 0x001234),
        (SIGN | 0xFFFF, one),
        (one | SIGN, 0x00FFFF),
        (0x00FFFF, (200 << 16) | SIGN),
        # exponent extremes and wide gaps
        ((255 << 16), (1 << 16)),
        ((1 << 16) | SIGN, (255 << 16) | 0x5555),
        (one, (127 - 17) << 16 | 0x0001),
        (one, (127 - 18) << 16 | 0xFFFF),
        (one | SIGN, (127 - 18) << 16 | 0x0001),
        (one, (127 - 19) << 16 | SIGN),
        (one, (127 - 40) << 16 | SIGN),
        (one, (127 - 41) << 16 | SIGN),
        (one, (127 - 60) << 16),
        ((128 << 16), (127 - 40) << 16 | SIGN),
    ]
    a = np.array([p[0] for p in pairs], dtype=np.int64)
    b = np.array([p[1] for p in pairs], dtype=np.int64)

    # random sets: wide, close exponents, near cancellation
    close = random_floats(rng, count, 100, 160)
    other = (close + rng.integers(-20, 21, count) * (1 << 16)) & fp.FP_MASK
    other = np.where((other >> 16 & 0xFF) == 0, close, other)
    near = close ^ (rng.integers(0, 2, count) << 24)
    near = (near + rng.integers(-4, 5, count)) & fp.FP_MASK
    wide_a = random_floats(rng, count)
    wide_b = random_floats(rng, count)
    ops_a = np.concatenate([a, b, wide_a, close, close])
    ops_b = np.concatenate([b, a, wide_b, other, near])
    return ops_a, ops_b


def fadd_lines(rng, count):
    a, b = add_operands(rng, count)
    y, overflow = fp.add(a, b)
    return [" ".join([hex_float(a[i]), hex_float(b[i]), hex_float(y[i]), "%x" % int(overflow[i])]) for i in range(len(a))]


# MULTIPLY


def mul_operands(rng, count):
    one = fp.FP_ONE
    pairs = [
        (one, one),
        (one | SIGN, (3 << 16)),
        (fp.FP_MAX, one),
        (fp.FP_MAX, (128 << 16)),
        (fp.FP_MAX, fp.FP_MAX | SIGN),
        ((191 << 16), (191 << 16)),
        ((191 << 16) | SIGN, (192 << 16)),
        ((190 << 16) | 0xFFFF, (192 << 16)),
        ((191 << 16) | 0xFFFF, (191 << 16) | 0xFFFF),
        ((64 << 16), (64 << 16)),
        ((64 << 16), (63 << 16)),
        ((63 << 16), (63 << 16) | SIGN),
        ((1 << 16), one),
        ((1 << 16), (126 << 16) | 0xFFFF),
        ((1 << 16) | 1, (126 << 16) | 0xFFFF),
        ((1 << 16) | 0xFFFF, (126 << 16) | 0x8000),
        (0, one),
        (SIGN | 0x1234, fp.FP_MAX),
        (0x00FFFF, 0x00FFFF | SIGN),
        ((255 << 16), (1 << 16)),
        ((255 << 16) | 0xFFFF, (0 << 16) | 0xFFFF),
    ]
    a = [p[0] for p in pairs] + [p[1] for p in pairs]
    b = [p[1] for p in pairs] + [p[0] for p in pairs]

    # exact ties of the 34-bit product at both leading-bit positions
    low = 1 << 16
    for want in (lambda p: (p < 1 << 33) & ((p & (2 * low - 1)) == low),
                 lambda p: (p < 1 << 33) & ((p & (2 * low - 1)) == low) & (((p >> 17) & 1) == 1),
                 lambda p: (p >= 1 << 33) & ((p & (4 * low - 1)) == 2 * low),
                 lambda p: (p >= 1 << 33) & ((p & (4 * low - 1)) == 2 * low) & (((p >> 18) & 1) == 1)):
        fa, fb = search_pairs(rng, want, 8)
        a += list(encode(rng.integers(0, 2, 8), rng.integers(100, 150, 8), fa))
        b += list(encode(rng.integers(0, 2, 8), rng.integers(100, 150, 8), fb))

    # rounding carries into the next binade at the flush and saturation edges
    fa, fb = search_pairs(rng, lambda p: (p < 1 << 33) & (p >= (1 << 33) - (1 << 16)), 8)
    for exp_sum in (127, 128, 382, 383):
        a += list(encode(rng.integers(0, 2, 8), exp_sum // 2, fa))
        b += list(encode(rng.integers(0, 2, 8), exp_sum - exp_sum // 2, fb))

    a = np.array(a, dtype=np.int64)
    b = np.array(b, dtype=np.int64)
    mid_a = random_floats(rng, count, 64, 190)
    mid_b = random_floats(rng, count, 64, 190)
    ops_a = np.concatenate([a, random_floats(rng, count), mid_a, junk_zeros(rng, 16)])
    ops_b = np.concatenate([b, random_floats(rng, count), mid_b, random_floats(rng, 16)])
    return ops_a, ops_b


def fmul_lines(rng, count):
    a, b = mul_operands(rng, count)
    y, overflow = fp.mul(a, b)
    return [" ".join([hex_float(a[i]), hex_float(b[i]), hex_float(y[i]), "%x" % int(overflow[i])]) for i in range(len(a))]


# RECIPROCAL AND RECIPROCAL SQUARE ROOT


def unary_operands(rng, count, exhaustive, exponents):
    values = list(junk_zeros(rng, 8)) + [0, SIGN]
    for e in (1, 2, 125, 126, 127, 128, 129, 252, 253, 254, 255):
        for f in (0, 1, 0x8000, 0xFFFF):
            values += [int(encode(0, e, f)), int(encode(1, e, f))]
    index = np.arange(128)
    for low in (0, 0x1FF, 0x100):
        for e in exponents:
            values += list(encode(0, e, (index << 9) | low))
    values = np.array(values, dtype=np.int64)
    extra = [random_floats(rng, count)]
    if exhaustive:
        for e in exponents:
            extra.append(encode(0, e, np.arange(1 << 16)))
    return np.concatenate([values] + extra)


def frecip_lines(rng, count, exhaustive):
    a = unary_operands(rng, count, exhaustive, (127,))
    y, overflow = fp.recip(a)
    return [" ".join([hex_float(a[i]), hex_float(y[i]), "%x" % int(overflow[i])]) for i in range(len(a))]


def frsqrt_lines(rng, count, exhaustive):
    a = unary_operands(rng, count, exhaustive, (127, 128))
    y, overflow = fp.rsqrt(a)
    return [" ".join([hex_float(a[i]), hex_float(y[i]), "%x" % int(overflow[i])]) for i in range(len(a))]


# COMPLEX UNITS


def random_complex(rng, count, low=100, high=150):
    return random_floats(rng, count, low, high), random_floats(rng, count, low, high)


def cmul_operands(rng, count):
    one = fp.FP_ONE
    ar = [one, one, 0, fp.FP_MAX, (200 << 16), one, (127 << 16) | 1]
    ai = [0, one, one, fp.FP_MAX, (200 << 16) | SIGN, one | SIGN, one]
    br = [one, one, one, fp.FP_MAX, (200 << 16), one, (127 << 16) | 1]
    bi = [one, one | SIGN, 0x00FFFF, fp.FP_MAX | SIGN, (100 << 16), one, one]
    xr, xi = random_complex(rng, count)
    yr, yi = random_complex(rng, count)
    wide = random_complex(rng, count, 1, 255)
    wide_b = random_complex(rng, count, 1, 255)
    a = (np.concatenate([ar, xr, wide[0]]), np.concatenate([ai, xi, wide[1]]))
    b = (np.concatenate([br, yr, wide_b[0]]), np.concatenate([bi, yi, wide_b[1]]))
    return a, b


def cmul_lines(rng, count):
    lines = []
    a, b = cmul_operands(rng, count)
    for conj_b in (0, 1):
        y, overflow = fp.cmul(a, b, bool(conj_b))
        for i in range(len(a[0])):
            lines.append(" ".join([hex_complex(a[0][i], a[1][i]), hex_complex(b[0][i], b[1][i]), "%x" % conj_b,
                                   hex_complex(y[0][i], y[1][i]), "%x" % int(overflow[i])]))
    return lines


def cdot8_lines(rng, count):
    sets = []
    # random terms of similar size, terms with zeros, cancelling pairs, one huge term
    for _ in range(count):
        sets.append((random_complex(rng, 8, 110, 130), random_complex(rng, 8, 110, 130)))
    for _ in range(max(count // 4, 4)):
        a = random_complex(rng, 8, 110, 130)
        b = random_complex(rng, 8, 110, 130)
        zero = rng.integers(0, 2, 8) == 1
        a = (np.where(zero, 0, a[0]), np.where(zero, 0, a[1]))
        sets.append((a, b))
    for _ in range(max(count // 4, 4)):
        a = random_complex(rng, 8, 110, 130)
        b = random_complex(rng, 8, 110, 130)
        a[0][1::2] = a[0][0::2] ^ SIGN
        a[1][1::2] = a[1][0::2]
        b[0][1::2] = b[0][0::2]
        b[1][1::2] = b[1][0::2]
        sets.append((a, b))
    big = random_complex(rng, 8, 110, 130)
    big[0][3] = fp.FP_MAX
    sets.append((big, random_complex(rng, 8, 127, 140)))
    sets.append(((np.zeros(8, dtype=np.int64), np.zeros(8, dtype=np.int64)), random_complex(rng, 8)))

    lines = []
    for index, (a, b) in enumerate(sets):
        conj_b = index % 2
        y, overflow = fp.cdot8(a, b, bool(conj_b))
        words = [hex_complex(a[0][k], a[1][k]) for k in range(8)]
        words += [hex_complex(b[0][k], b[1][k]) for k in range(8)]
        words += ["%x" % conj_b, hex_complex(y[0], y[1]), "%x" % int(overflow)]
        lines.append(" ".join(words))
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=1000, help="random vectors after the directed ones")
    parser.add_argument("--exhaustive", action="store_true", help="every fraction for recip and rsqrt")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    files = {
        "fadd.txt": fadd_lines(rng, args.count),
        "fmul.txt": fmul_lines(rng, args.count),
        "frecip.txt": frecip_lines(rng, args.count, args.exhaustive),
        "frsqrt.txt": frsqrt_lines(rng, args.count, args.exhaustive),
        "cmul.txt": cmul_lines(rng, args.count),
        "cdot8.txt": cdot8_lines(rng, args.count),
    }
    for name, lines in files.items():
        with open(os.path.join(args.out, name), "w") as out:
            out.write("\n".join(lines) + "\n")
        print("%s: %d vectors" % (name, len(lines)))


if __name__ == "__main__":
    main()
