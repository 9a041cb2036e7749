#!/usr/bin/env python3
import argparse
import copy
import os

import numpy as np

import czf_channel as ch
import czf_float as fp
import czf_model as model


def hex_float(x):
    return "%07x" % int(x)


# GIVENS


def shapes(low=2, high=8):
    return [(nt, nc) for nt in range(low, high + 1) for nc in range(1, min(4, nt) + 1)]


def random_indices(rng, nt, nc):
    """Angle indices from legal codes of random widths."""
    phi_idx = np.zeros((1, model.NANT, model.NANT), dtype=np.int64)
    psi_idx = np.zeros((1, model.NANT, model.NANT), dtype=np.int64)
    for kind, row, col in ch.angle_order(nt, nc):
        if kind == ch.FIELD_PHI:
            width = int(rng.integers(1, 10))
            phi_idx[0, row, col] = model.phi_index(rng.integers(0, 1 << width), width)
        else:
            width = int(rng.integers(1, 8))
            psi_idx[0, row, col] = model.psi_index(rng.integers(0, 1 << width), width)
    return phi_idx, psi_idx


def channel_indices(rng, nt, nc, correlated):
    make = ch.correlated if correlated else ch.rayleigh
    v = ch.steering(make(rng, 1, nc, nt), nc)
    codebook = ch.CODEBOOKS[int(rng.integers(0, 2))]
    phi, psi = ch.decompose(v)
    phi_code, psi_code = ch.quantise(phi, psi, codebook)
    return model.angle_indices(phi_code, psi_code, nt, nc, codebook)


def givens_block(nt, nc, phi_idx, psi_idx, first=()):
    """One case. Angles named in `first` lead, in that order, and the case is marked to be sent
    with two angles in every beat, so that they share a beat."""
    order = ch.angle_order(nt, nc)
    order = list(first) + [angle for angle in order if angle not in first]
    lines = ["case %d %d %d" % (nt, nc, int(len(first) > 0))]
    for kind, row, col in order:
        index = phi_idx[0, row, col] if kind == ch.FIELD_PHI else psi_idx[0, row, col]
        lines.append("angle %d %d %d %d" % (int(kind == ch.FIELD_PSI), row, col, index))
    v, _ = model.rebuild_v(phi_idx, psi_idx, nt, nc)
    for row in range(nt):
        for col in range(nc):
            lines.append("v %d %d %s %s" % (row, col, hex_float(v[0][0, row, col]), hex_float(v[1][0, row, col])))
    lines.append("end")
    return lines


def givens_cases(rng, count, every):
    lines = []
    for case in range(count):
        nt, nc = every[case % len(every)]
        kind = (case // len(every)) % 3
        if kind == 0:
            phi_idx, psi_idx = random_indices(rng, nt, nc)
        else:
            phi_idx, psi_idx = channel_indices(rng, nt, nc, kind == 2)
        lines += givens_block(nt, nc, phi_idx, psi_idx)
    return lines


def givens_lines(rng, count):
    """`count` cases of up to eight antennas, then three of each shape of 9 to 16 antennas and
    two at 16 antennas and four streams whose phi(14, 3) and psi(15, 3) share a beat."""
    lines = givens_cases(rng, count, shapes())
    wide = shapes(model.NLANE + 1, model.NANT)
    lines += givens_cases(rng, 3 * len(wide), wide)
    pair = ((ch.FIELD_PHI, 14, 3), (ch.FIELD_PSI, 15, 3))
    for kind in range(2):
        nt, nc = model.NANT, 4
        if kind == 0:
            phi_idx, psi_idx = random_indices(rng, nt, nc)
        else:
            phi_idx, psi_idx = channel_indices(rng, nt, nc, False)
        lines += givens_block(nt, nc, phi_idx, psi_idx, first=pair)
    return lines


# GAUSS-JORDAN


def channel_h(rng, nt, ncs, correlated):
    """Bit-true H of one group whose reconstructed H has a condition number up to 100."""
    make = ch.correlated if correlated else ch.rayleigh
    k = sum(ncs)
    while True:
        vs = []
        for nc in ncs:
            v = ch.steering(make(rng, 1, nc, nt), nc)
            phi, psi = ch.decompose(v)
            phi_code, psi_code = ch.quantise(phi, psi, (7, 9))
            vs.append(model.rebuild_v(*model.angle_indices(phi_code, psi_code, nt, nc, (7, 9)), nt, nc)[0])
        h = model.stack_h(vs)
        if ch.condition(fp.to_complex(h)[:, :k, :nt])[0] <= 100:
            return h


def split_streams(rng, k):
    ncs = []
    while sum(ncs) < k:
        ncs.append(int(rng.integers(1, min(4, k - sum(ncs)) + 1)))
    return ncs


def gj_block(g, k, su, threshold):
    x, flagged, _, _ = model.gauss_jordan(g, threshold)
    if su or flagged[0]:
        x = model.identity(1, k)
    lines = ["case %d %d %s" % (k, int(su), hex_float(threshold))]
    for r in range(k):
        for c in range(r, k):
            lines.append("g %d %d %s %s" % (r, c, hex_float(g[0][0, r, c]), hex_float(g[1][0, r, c])))
    for r in range(k):
        for c in range(k):
            lines.append("x %d %d %s %s" % (r, c, hex_float(x[0][0, r, c]), hex_float(x[1][0, r, c])))
    # An SU job bypasses the inversion, so it flags nothing.
    lines.append("flag %d" % int(flagged[0] and not su))
    lines.append("end")
    return lines


def gj_lines(rng, count):
    lines = []
    default_threshold = int(fp.from_float(2.0 ** -16))
    for case in range(count):
        kind = case % 6
        k = case % 8 + 1
        nt = int(rng.integers(k, 9))
        lam = 0 if rng.integers(0, 2) == 0 else int(fp.from_float(2.0 ** -int(rng.integers(4, 12))))
        su = False
        threshold = default_threshold

        if kind == 4 and k <= 4:
            # single user steering
            su = True
            h = channel_h(rng, nt, [k], False)
        else:
            h = channel_h(rng, nt, split_streams(rng, k), kind == 1)
        if kind == 2 and k >= 2:
            # two streams with identical V
            lam = 0
            h[0][:, 1] = h[0][:, 0]
            h[1][:, 1] = h[1][:, 0]
        g, _ = model.gram(h, k, nt, lam)
        if kind == 3:
            # threshold on the smallest pivot, and one unit above it
            _, _, _, pivots = model.gauss_jordan(g, 0)
            smallest = int(pivots[0][np.argmin(fp.to_float(pivots[0]))])
            threshold = smallest + int(rng.integers(0, 2))
        if kind == 5:
            # a negative threshold never flags a positive pivot
            threshold = int(fp.neg(fp.FP_ONE))
        lines += gj_block(g, k, su, threshold)
    return lines


# WEIGHT PRODUCT
# Cycle, counted from the cycle in which row 0 of the group is written into the input stores,
# in which wprod_overflow is first high for an overflow of each operation, from the unit note of
# czf_wprod (section Ports, overflow timing). Entries are numbered in the order of their stage.

LIMIT_LAT = 48  # LIMIT_LAT of czf_pkg, the limit step between the scales and the scaling
# At F = 16 the residual carries each entry on its second beat and adds the two trees of T, the
# column norms add their two trees, and the limit step reads up to 16 rows.
WIDE_TERM_LAG = 3  # FADD_LAT
WIDE_LIMIT_LAG = 8  # rows 8 to 15


def overflow_cycles(operations, group, k, nt, frobenius, frame=model.FRAME_NARROW):
    """Every cycle at which an operation of the group raises wprod_overflow."""
    p = model.group_period(k, frame)
    wide = frame == model.FRAME_WIDE
    beats = 2 if wide else 1
    term = WIDE_TERM_LAG + 1 if wide else 0  # the entry's beat 1 and the add of the trees
    norm = WIDE_TERM_LAG if wide else 0
    limit = norm + (WIDE_LIMIT_LAG if wide else 0)
    cycles = []

    def entries(name, base, order):
        for a, b in zip(*np.nonzero(operations[name][group])):
            cycles.append(base + order(int(a), int(b)))

    def unresolved(name):
        # At F = 16 the model gives one flag for the two trees and their add, which the unit
        # raises in different cycles, so such groups are kept out of the vectors.
        if wide and operations[name][group].any():
            raise ValueError("%s overflows at F = 16, where its cycle is not resolved" % name)

    entries("product", 25, lambda a, kk: kk * nt + a)
    unresolved("residual_product")
    entries("residual_product", 41 + p, lambda kk, c: c * k + kk)
    entries("residual_sum", 44 + term + p, lambda kk, c: beats * (c * k + kk))
    entries("residual_difference", 47 + term + p, lambda kk, c: beats * (c * k + kk))
    entries("correction_product", 63 + 2 * p, lambda a, c: c * nt + a)
    entries("correction_sum", 66 + 2 * p, lambda a, c: c * nt + a)
    entries("power", 71 + 2 * p, lambda a, c: c * nt + a)
    entries("output", 112 + LIMIT_LAT + limit + 3 * p, lambda a, c: c * nt + a)
    unresolved("norm")
    for c in np.nonzero(operations["norm"][group])[0]:
        cycles.append(80 + 2 * p + (int(c) + 1) * nt)
    if operations["total"][group]:
        cycles.append(91 + norm + 3 * p)
    for c in np.nonzero(operations["root"][group])[0]:
        cycles.append(99 + norm + 3 * p + int(c))
    for c in np.nonzero(operations["gain"][group])[0]:
        cycles.append(101 + norm + 3 * p + int(c))

    # limit step
    # R is formed from the start, not from the group, and never overflows in a job that passed
    # its checks, so the vectors hold no such case.
    if operations["limit_recip"][group].any():
        raise ValueError("a limit reciprocal overflows")
    for c in np.nonzero(operations["limit_square"][group])[0]:
        cycles.append(103 + norm + 3 * p + int(c))
    for a in np.nonzero(operations["limit_product"][group].any(axis=1))[0]:
        cycles.append(115 + norm + 3 * p + int(a))
    for a in np.nonzero(operations["limit_sum"][group])[0]:
        cycles.append(124 + norm + 3 * p + int(a))
    for a in np.nonzero(operations["limit_ratio"][group])[0]:
        cycles.append(126 + norm + 3 * p + int(a))
    if operations["limit_root"][group]:
        cycles.append(146 + limit + 3 * p)
    for c in np.nonzero(operations["limit_scale"][group])[0]:
        cycles.append(149 + limit + 3 * p + int(c))
    return cycles


def h_matrix(values):
    """H (1, 8, F) from complex values of K rows and Nt antennas."""
    values = np.asarray(values, dtype=complex)
    k, nt = values.shape
    frame = model.job_frame(nt)
    re = np.zeros((1, 8, frame), dtype=np.int64)
    im = np.zeros((1, 8, frame), dtype=np.int64)
    re[0, :k, :nt] = fp.from_float(values.real)
    im[0, :k, :nt] = fp.from_float(values.imag)
    return re, im


def x_matrix(values):
    values = np.asarray(values, dtype=complex)
    return fp.from_float(values.real)[None], fp.from_float(values.imag)[None]


def random_mask(rng, nt, antennas=8):
    """Nt antennas of the first `antennas` physical ones."""
    return sum(1 << int(p) for p in rng.choice(antennas, size=nt, replace=False))


def sparse_mask(rng, nt):
    """A mask of Nt antennas with at least one gap below its top antenna."""
    while True:
        mask = random_mask(rng, nt)
        if mask & (mask + 1) != 0:
            return mask


def channel_groups(rng, groups, k, nt):
    """Bit-true H of a job's groups from one user split, each with a condition number up to 100."""
    if nt == 1:
        re = np.zeros((groups, 8, 8), dtype=np.int64)
        re[:, 0, 0] = fp.FP_ONE
        return re, np.zeros_like(re)
    ncs = split_streams(rng, k)
    make = ch.correlated if rng.integers(0, 2) else ch.rayleigh
    kept = []
    while sum(len(part[0]) for part in kept) < groups:
        vs = []
        for nc in ncs:
            v = ch.steering(make(rng, 2 * groups, nc, nt), nc)
            phi, psi = ch.decompose(v)
            phi_code, psi_code = ch.quantise(phi, psi, (7, 9))
            indices = model.angle_indices(phi_code, psi_code, nt, nc, (7, 9))
            vs.append(model.rebuild_v(*indices, nt, nc)[0])
        h = model.stack_h(vs)
        good = ch.condition(fp.to_complex(h)[:, :k, :nt]) <= 100
        kept.append((h[0][good], h[1][good]))
    re = np.concatenate([part[0] for part in kept])[:groups]
    im = np.concatenate([part[1] for part in kept])[:groups]
    return re, im


def inverse_groups(h, k, nt, lam, use_identity, threshold):
    """X of every group, the inverse that czf_gj gives, or I where it flags or is told to."""
    g, _ = model.gram(h, k, nt, lam)
    x, flagged, _, _ = model.gauss_jordan(g, threshold)
    use_identity = use_identity | flagged
    eye = model.identity(len(use_identity), k)
    x = (np.where(use_identity[:, None, None], eye[0], x[0]),
         np.where(use_identity[:, None, None], eye[1], x[1]))
    return x, use_identity


def pick_groups(pair, keep):
    return tuple(part[keep] for part in pair)


# Limits of antennas 8 to 15 that a draw of release 1.4 never made come from a stream of their own,
# so that every job drawn then keeps its draws. wprod_lines sets it.
UPPER_RNG = None


def half_words(words):
    """The two 1,536-bit half-words of one group's word (16, 8, 2) as hex, half 0 first."""
    words = np.asarray(words)
    assert words.shape == (model.NANT, model.NSTREAM, 2), "a word by physical antenna"
    halves = []
    for half in range(2):
        value = 0
        for p in range(8):
            for c in range(model.NSTREAM):
                coef = (int(words[8 * half + p, c, 0]) & 0xFFF) | ((int(words[8 * half + p, c, 1]) & 0xFFF) << 12)
                value |= coef << (24 * (8 * p + c))
        halves.append("%0384x" % value)
    return halves


def last_half(mask):
    """Half of the highest masked antenna, written second."""
    return int(mask >> 8 != 0)


class WprodJob:
    """A job of czf_wprod. lambdas are the eight values of the λ register by row, given for a job
    with the MMSE bit, where lam is the job's scale. Otherwise every row takes lam. limits are the
    sixteen JOB_ANT_LIMIT values by physical antenna, driven also when the limit bit is clear."""

    def __init__(self, k, nt, mask, su=False, frobenius=False, lam=0, gain=fp.FP_ONE, bank=0,
                 flush_group=-1, flush_row=-1, lambdas=None, limit=False, limits=None):
        self.k = k
        self.nt = nt
        self.mask = mask
        self.su = su
        self.frobenius = frobenius
        self.lam = int(lam)
        self.gain = int(gain)
        self.bank = bank
        self.flush_group = flush_group
        self.flush_row = flush_row
        self.lambdas = None if lambdas is None else [int(value) for value in lambdas]
        self.limit = limit
        self.limits = [fp.FP_ONE] * model.NANT if limits is None else [int(value) for value in limits]
        self.groups = []
        self.results = []  # m, limited and the step's overflow of each group

    def row_lambdas(self):
        if self.lambdas is None:
            return self.lam
        return np.array(self.lambdas[:self.k], dtype=np.int64)

    def row_limits(self):
        return [self.limits[p] for p in model.active_antennas(self.mask)]

    def product(self, h, x, use_identity, limit=None):
        limit = self.limit if limit is None else limit
        return model.weight_product(h, x, use_identity, self.k, self.nt, self.row_lambdas(),
                                    self.gain, self.frobenius, limit=limit,
                                    row_limits=self.row_limits() if limit else None)

    def add(self, h, x, use_identity, sources=None):
        """Adds groups with the model's weights. sources names the one overflow source expected of
        each group ("limit" for the limit step), and None expects none."""
        groups = len(use_identity)
        use_identity = use_identity | self.su
        eye = model.identity(groups, self.k)
        x = (np.where(use_identity[:, None, None], eye[0], x[0]),
             np.where(use_identity[:, None, None], eye[1], x[1]))
        result = self.product(h, x, use_identity)
        limited = result.limited
        limit_overflow = result.limit_overflow
        if not self.limit and (limited.any() or limit_overflow.any()):
            raise ValueError("a job without the limit bit has limited groups or step overflows")
        words = model.to_words(result.q11, self.mask)
        for n in range(groups):
            halves = half_words(words[n])
            raised = [name for name in model.OVERFLOW_SOURCES if result.sources[name][n]]
            wanted = [sources[n]] if sources and sources[n] else []
            if raised != wanted:
                raise ValueError("group raises %s, expected %s" % (raised, wanted))
            if bool(result.overflow[n]) != bool(raised):
                raise ValueError("group overflow %d with sources %s" % (result.overflow[n], raised))
            cycles = overflow_cycles(result.operations, n, self.k, self.nt, self.frobenius,
                                     model.job_frame(self.nt))
            self.groups.append(((h[0][n:n + 1], h[1][n:n + 1]), (x[0][n:n + 1], x[1][n:n + 1]),
                                bool(use_identity[n]), min(cycles, default=-1),
                                halves, int(result.saturated[n]),
                                bool(limited[n])))
            self.results.append((int(result.m[n]), bool(limited[n]), bool(limit_overflow[n])))
        return result

    def lines(self):
        lambdas = self.lambdas if self.lambdas is not None else [self.lam] * 8
        out = ["job %d %d %04x %d %d %s %s %d %d %d %d %d" % (
            self.k, self.nt, self.mask, int(self.su), int(self.frobenius), hex_float(self.lam),
            hex_float(self.gain), self.bank, self.flush_group, self.flush_row,
            int(self.lambdas is not None), int(self.limit))]
        out.append("lambdas " + " ".join(hex_float(value) for value in lambdas))
        out.append("limits " + " ".join(hex_float(value) for value in self.limits))
        second = last_half(self.mask)
        for h, x, identity_group, rise, halves, saturated, limited in self.groups:
            out.append("group %d %d %d %d" % (int(identity_group), rise, saturated, int(limited)))
            for r in range(self.k):
                for a in range(self.nt):
                    out.append("h %d %d %s %s" % (r, a, hex_float(h[0][0, r, a]), hex_float(h[1][0, r, a])))
            for r in range(self.k):
                for c in range(self.k):
                    out.append("x %d %d %s %s" % (r, c, hex_float(x[0][0, r, c]), hex_float(x[1][0, r, c])))
            # half-words in the order of their writes
            out.append("half %d %s" % (1 - second, halves[1 - second]))
            out.append("half %d %s" % (second, halves[second]))
        out.append("end")
        return out


GAINS = (1.0, 1.0, 1.25, 0.75, 4.0, 64.0)  # 4 and 64 saturate
TINY = 2.0 ** -126  # smallest positive float


def row_lambdas(rng, k):
    """The MMSE scale and eight row values λ_k = mul(scale, SNR_LIN[c_k]) from random codes. Rows
    from K up hold values that no residual entry may read."""
    scale = int(fp.from_float(2.0 ** -int(rng.integers(0, 6))))
    codes = rng.integers(model.SNR_CODE_MIN, model.SNR_CODE_MAX + 1, size=8)
    values, _ = model.snr_lambdas(scale, codes)
    values = [int(value) for value in values]
    for r in range(k, 8):
        values[r] = int(rng.integers(1, fp.FP_MASK + 1))
    return scale, values


def refused_limit(rng):
    """A limit that dispatch refuses in the mask: zero, negative or of zero exponent."""
    kind = int(rng.integers(0, 3))
    if kind == 0:
        return 0
    if kind == 1:
        return fp.SIGN_BIT | int(rng.integers(0, fp.SIGN_BIT))
    return int(rng.integers(0, 1 << fp.FRAC_BITS))


def upper_refused(rng):
    """Refused limits of antennas 8 to 15, from a stream of their own."""
    source = rng if UPPER_RNG is None else UPPER_RNG
    return [refused_limit(source) for _ in range(8)]


def row_power(k, nt, gain, frobenius):
    """Mean row power p(a) of a group: K columns of power gain^2 per stream, or gain^2 in all."""
    power = fp.to_float(np.int64(gain)) ** 2
    return power / nt if frobenius else power * k / nt


def draw_limits(rng, job, kind):
    """Limits by physical antenna. tight: one antenna well below the others. spread: every antenna
    near the mean row power. loose: limits that no group reaches, some so large that R is +0.
    huge: every R +0. Antennas outside the mask take limits that dispatch refuses inside it, and
    refused gives those to every antenna, which only a job without the limit bit may have."""
    mean = row_power(job.k, job.nt, job.gain or fp.FP_ONE, job.frobenius)
    active = model.active_antennas(job.mask)
    limits = [refused_limit(rng) for _ in range(8)] + upper_refused(rng)
    tight = active[int(rng.integers(0, len(active)))]
    if kind == "refused":
        return limits
    for p in active:
        if kind == "tight":
            factor = rng.uniform(0.05, 0.3) if p == tight else rng.uniform(1.5, 4.0)
            limits[p] = int(fp.from_float(mean * factor))
        elif kind == "spread":
            limits[p] = int(fp.from_float(mean * rng.uniform(0.4, 3.0)))
        elif kind == "huge" or rng.integers(0, 2):
            limits[p] = int(fp.from_float(2.0 ** int(rng.integers(127, 129)) * rng.uniform(1, 2)))
        else:
            limits[p] = int(fp.from_float(2.0 ** int(rng.integers(30, 100))))
    return limits


def check_unbound(job, h, x, use_identity):
    """A job whose limits no group reaches writes the words of the same job without the bit."""
    with_limit = job.product(h, x, use_identity)
    without = job.product(h, x, use_identity, limit=False)
    if np.asarray(with_limit.limited).any():
        raise ValueError("limits meant never to bind limit a group")
    if not np.array_equal(with_limit.q11, without.q11):
        raise ValueError("limits that never bind change a word")


def channel_setup(rng, k, nt, groups, su=False, identity_share=0.2, per_row=False, limits=None,
                  frobenius=None, mask=None, gain=None):
    """A job and its groups of random channels, X = I where flagged, drawn or SU. limits is None for
    a job without the limit bit, else the kind of draw_limits."""
    lam = 0 if rng.integers(0, 2) == 0 else int(fp.from_float(2.0 ** -int(rng.integers(3, 12))))
    lambdas = None
    if per_row and not su:
        lam, lambdas = row_lambdas(rng, k)
    if frobenius is None:
        frobenius = bool(rng.integers(0, 2))
    if gain is None:
        gain = float(rng.choice(GAINS))
    job = WprodJob(k, nt, random_mask(rng, nt) if mask is None else mask, su=su,
                   frobenius=frobenius, lam=lam, gain=int(fp.from_float(gain)),
                   bank=int(rng.integers(0, 2)), lambdas=lambdas, limit=limits is not None)
    if limits is None:
        limits = "refused" if rng.integers(0, 2) else "spread"
    job.limits = draw_limits(rng, job, limits)
    h = channel_groups(rng, groups, k, nt)
    x, use_identity = inverse_groups(h, k, nt, job.row_lambdas(),
                                     (rng.random(groups) < identity_share) | su,
                                     int(fp.from_float(2.0 ** -16)))
    return job, h, x, use_identity


def channel_job(rng, k, nt, groups, su=False, flush=False, per_row=False, limits=None, **options):
    job, h, x, use_identity = channel_setup(rng, k, nt, groups, su=su, per_row=per_row,
                                            limits=limits, **options)
    if flush:
        job.flush_group = int(rng.integers(1, groups))
        job.flush_row = int(rng.integers(1, k))
    if limits in ("loose", "huge") or options.get("gain") == 0.0:
        check_unbound(job, h, x, use_identity)
    job.add(h, x, use_identity)
    return job


def tight_job(rng, k, nt, groups, sparse, su=False, frobenius=False, mask=None):
    """Many groups at the shortest period under one tight antenna, so that each group's m comes
    from its own rows. Most groups are limited, and no two limited groups share an m."""
    if mask is None:
        mask = sparse_mask(rng, nt) if sparse else random_mask(rng, nt)
    while True:
        job = channel_job(rng, k, nt, groups, su=su, per_row=bool(rng.integers(0, 2)),
                          limits="tight", frobenius=frobenius, mask=mask, gain=1.0)
        m = [value for value, limited, _ in job.results if limited]
        if 2 * len(m) >= groups and len(set(m)) == len(m):
            return job


def limit_value(job, value):
    """The job's limits with every antenna in the mask at one value."""
    limits = list(job.limits)
    for p in model.active_antennas(job.mask):
        limits[p] = int(value)
    return limits


def boundary_jobs(rng, k, nt, su=False, frobenius=False, mask=None):
    """Two jobs of the same four groups with every antenna in the mask at one limit. In the first,
    group 1 has m exactly 1.0 and is not limited. In the second the limit is one unit lower, and
    group 1 has the next float above 1.0 and is limited. The other groups fall on either side."""
    if mask is None:
        mask = random_mask(rng, nt)
    while True:
        job, h, x, use_identity = channel_setup(rng, k, nt, 4, su=su, limits="spread",
                                                frobenius=frobenius, mask=mask, gain=1.0)
        target = (pick_groups(h, [1]), pick_groups(x, [1]), use_identity[1:2])
        # At limits of 1.0, R is 1.0 and m is the largest p(a).
        job.limits = limit_value(job, fp.FP_ONE)
        peak = int(job.product(*target).m[0])
        found = {}
        for value in range(peak - 4, peak + 5):
            job.limits = limit_value(job, value)
            m = int(job.product(*target).m[0])
            if m in (fp.FP_ONE, fp.FP_ONE + 1):
                found.setdefault(m, value)
        if len(found) == 2:
            break
    jobs = []
    for m in (fp.FP_ONE, fp.FP_ONE + 1):
        bound = copy.copy(job)
        bound.groups = []
        bound.results = []
        bound.bank = int(rng.integers(0, 2))
        bound.limits = limit_value(job, found[m])
        bound.add(h, x, use_identity)
        if bound.results[1][:2] != (m, m > fp.FP_ONE):
            raise ValueError("group 1 has m %07x, expected %07x" % (bound.results[1][0], m))
        if m == fp.FP_ONE:
            unlimited = bound.product(*target, limit=False)
            if half_words(model.to_words(unlimited.q11, mask)[0]) != bound.groups[1][4]:
                raise ValueError("a group at m = 1.0 changes its word")
        jobs.append(bound)
    return jobs


# Groups of values that no job produces, each raising exactly one overflow source. The
# matrices are K x Nt for H and K x K for X, identity marks X = I.
BIG = (2 - 2 ** -16) * 2.0 ** 64  # FP_MAX / 2^64
OVERFLOW_CASES = (
    # A product of the first stage overflows and the next term of its sum cancels it exactly.
    dict(source="product", k=3, nt=3, identity=False,
         h=[[2.0 ** 64, 0, 0], [2.0 ** 64, 0, 0], [0, 0.5, 0]],
         x=[[2.0 ** 70, 0, 0], [-BIG, 0, 0], [1, 1, 1]]),
    # X λ overflows in a column of W that the correction meets only through tiny entries.
    dict(source="residual", k=2, nt=2, identity=False, lam=2.0 ** 70,
         h=[[1, 0], [0, 1]], x=[[2.0 ** -100, 2.0 ** 63], [2.0 ** -126, 0]]),
    # W E overflows in one term and is cancelled by the next.
    dict(source="correction", k=2, nt=2, identity=False, lam=2.0 ** 36,
         h=[[1.5 * 2.0 ** 67, 1.25 * 2.0 ** 17], [2.0 ** 70, 0]],
         x=[[0, 0], [-(2.0 ** -27), (2 - 2 ** -16) * 2.0 ** -24]]),
    # The power of the last entry of the group.
    dict(source="norm", k=2, nt=3, identity=True, h=[[0.5, 0.25, 0], [0.125, 0.5, 2.0 ** 70]]),
    # The power of the first entry.
    dict(source="norm", k=3, nt=4, identity=True,
         h=[[2.0 ** 66, 0.5, 0, 0], [0, 0.5, 0.5, 0], [0, 0, 0.5, 0.5]]),
    # A column norm, each power in range.
    dict(source="norm", k=2, nt=2, identity=True,
         h=[[1.5 * 2.0 ** 64, 0], [1.5 * 2.0 ** 64, 0.5]]),
    # The Frobenius sum, every column norm in range.
    dict(source="norm", k=8, nt=8, identity=True, frobenius=True,
         h=np.eye(8) * 1.5 * 2.0 ** 63),
    # The root of a zero column.
    dict(source="norm", k=3, nt=3, identity=True, h=[[0.5, 0, 0], [0, 0, 0], [0, 0, 0.5]]),
    # The gain multiply of a tiny column.
    dict(source="norm", k=2, nt=2, identity=True, gain=2.0 ** 70,
         h=[[1, 0], [0, 2.0 ** -63]]),
    # The scaling: W times its root rounds above 1 and the gain is FP_MAX.
    dict(source="output", k=1, nt=1, identity=True, gain="max", h=[[1 + 107 / 2.0 ** 16]]),
)


def quiet_companions(rng, job, groups, scale=1.0):
    """Matched-filter groups that raise no overflow in the job, drawn again until none does. H is
    multiplied by scale, a power of two."""
    for _ in range(1000):
        h = tuple(fp.from_float(fp.to_float(part) * scale)
                  for part in channel_groups(rng, groups, job.k, job.nt))
        result = job.product(h, model.identity(groups, job.k), np.ones(groups, dtype=bool))
        if not result.overflow.any():
            return h
    raise ValueError("no companion groups without an overflow")


def overflow_job(rng, case, mask=None):
    """Two matched-filter groups, the case and one more."""
    k = case["k"]
    nt = case["nt"]
    gain = case.get("gain", 1.0)
    gain = fp.FP_MAX if gain == "max" else int(fp.from_float(gain))
    job = WprodJob(k, nt, random_mask(rng, nt) if mask is None else mask,
                   frobenius=case.get("frobenius", False),
                   lam=int(fp.from_float(case.get("lam", 0.0))), gain=gain,
                   bank=int(rng.integers(0, 2)))
    job.limits = draw_limits(rng, job, "spread")
    # Matched-filter companions, two before the case and one after, which no λ of the case can
    # make overflow. A gain of the case that they would overflow with draws them again.
    h = quiet_companions(rng, job, 3)
    x = x_matrix(case["x"]) if "x" in case else model.identity(1, k)
    case_h = h_matrix(case["h"])
    h = tuple(np.concatenate([part[:2], case_part, part[2:]]) for part, case_part in zip(h, case_h))
    x = tuple(np.concatenate([eye[:2], case_part, eye[2:]])
              for eye, case_part in zip(model.identity(3, k), x))
    use_identity = np.array([True, True, case["identity"], True])
    job.add(h, x, use_identity, [None, None, case["source"], None])
    return job


# Matched-filter groups that overflow in the limit step, as K x Nt H. Active antenna `row` takes
# the limit `value` and the others 1.0. The same group in a job without the limit bit raises
# nothing. r(a) passes FP_MAX at the smallest limit once p(a) is above 8.
LIMIT_OVERFLOW_CASES = (
    # r(a), one stream strong on one antenna, with gain 4
    dict(k=1, nt=2, gain=4.0, row=0, value=TINY, h=[[1, 0.25]]),
    # r(a), one antenna strong in four streams, with gain 2
    dict(k=4, nt=4, gain=2.0, row=0, value=TINY,
         h=[[1, 0.125, 0, 0], [1, 0, 0.125, 0], [1, 0, 0, 0.125], [1, 0.125, 0.125, 0]]),
    # r(a) under Frobenius normalization, with gain 4
    dict(k=2, nt=3, gain=4.0, frobenius=True, row=1, value=TINY, h=[[0.125, 1, 0], [0, 1, 0.125]]),
    # q(c) of a tiny column, with gain 4
    dict(k=2, nt=2, gain=4.0, row=0, value=1.0, h=[[2.0 ** -63, 0], [0, 1]]),
    # a row product alone: the root of e rounds up, so e q passes FP_MAX while q stays below it.
    # The companions' q would pass it at unit column norms, so their H is doubled.
    dict(k=1, nt=2, gain=float(fp.to_float(np.int64(0xBF6A0A))), row=0, value=1.0,
         h=[[1 + 7 / 2.0 ** 16, 0]], companion_scale=2.0),
    # p(a), three terms near 2^128
    dict(k=3, nt=3, gain=2.0 ** 64, row=0, value=1.0,
         h=[[1, 2.0 ** -4, 0], [1, 0, 2.0 ** -4], [1, 2.0 ** -4, 2.0 ** -4]]),
)


def limit_overflow_job(rng, case, limit, mask=None):
    """Two matched-filter groups, the case and one more, with or without the limit bit."""
    k = case["k"]
    nt = case["nt"]
    job = WprodJob(k, nt, random_mask(rng, nt) if mask is None else mask,
                   frobenius=case.get("frobenius", False),
                   gain=int(fp.from_float(case["gain"])), bank=int(rng.integers(0, 2)),
                   limit=limit)
    limits = [refused_limit(rng) for _ in range(8)] + upper_refused(rng)
    for a, p in enumerate(model.active_antennas(job.mask)):
        limits[p] = int(fp.from_float(case["value"] if a == case["row"] else 1.0))
    job.limits = limits
    h = quiet_companions(rng, job, 3, case.get("companion_scale", 1.0))
    case_h = h_matrix(case["h"])
    h = tuple(np.concatenate([part[:2], case_part, part[2:]]) for part, case_part in zip(h, case_h))
    job.add(h, model.identity(4, k), np.ones(4, dtype=bool), [None, None, "limit" if limit else None, None])
    return job


def random_limits(rng):
    """No limit bit in two jobs of three, else a random kind of limits."""
    if rng.integers(0, 3):
        return None
    return ("tight", "spread", "loose")[int(rng.integers(0, 3))]


def upper_mask(rng, nt):
    """A mask of Nt antennas of the sixteen with at least one of antennas 8 to 15."""
    while True:
        mask = random_mask(rng, nt, model.NANT)
        if last_half(mask):
            return mask


SPREAD_MASK = 0x0FF0  # antennas 4 to 11
UPPER_MASK = 0xFF00  # antennas 8 to 15


def upper_jobs(rng):
    """Jobs whose masks reach antennas 8 to 15, with limits on those antennas."""
    jobs = []
    # eight antennas across the halves and in the upper half, at the shortest period of each K
    for mask in (SPREAD_MASK, UPPER_MASK):
        for k in (1, 2, 4, 8):
            jobs.append(channel_job(rng, k, 8, 24 if k == 1 else 8, per_row=k == 4, mask=mask,
                                    limits=random_limits(rng)))
    # two antennas either side of the halves' boundary, the outermost two and one antenna alone
    for mask, k in ((0x0180, 2), (0x8001, 1), (0x8000, 1), (0x0100, 1)):
        jobs.append(channel_job(rng, k, bin(mask).count("1"), 6, mask=mask,
                                limits=random_limits(rng)))
    # random masks of the sixteen antennas, limited and not
    for nt in range(1, 9):
        k = int(rng.integers(1, nt + 1))
        jobs.append(channel_job(rng, k, nt, int(rng.integers(3, 9)), mask=upper_mask(rng, nt),
                                per_row=rng.random() < 1 / 3,
                                limits=("tight", "spread", "loose", None)[nt % 4]))
    # long runs under one tight antenna, the tight one on the upper antennas where it falls
    for k, mask in ((1, UPPER_MASK), (2, SPREAD_MASK), (4, None), (8, UPPER_MASK)):
        nt = 8 if mask is not None else int(rng.integers(max(k, 2), 9))
        mask = upper_mask(rng, nt) if mask is None else mask
        jobs.append(tight_job(rng, k, nt, 24, False, frobenius=k == 4, mask=mask))
    jobs.append(tight_job(rng, 2, 5, 12, False, su=True, mask=upper_mask(rng, 5)))
    # m exactly 1.0 and the next float above it
    jobs += boundary_jobs(rng, 2, 8, mask=SPREAD_MASK)
    jobs += boundary_jobs(rng, 3, 4, frobenius=True, mask=upper_mask(rng, 4))
    # a flush in the middle of a group, then an exact group
    for k, mask in ((3, SPREAD_MASK), (6, UPPER_MASK)):
        jobs.append(channel_job(rng, k, 8, 6, flush=True, mask=mask, limits="tight"))
        jobs.append(channel_job(rng, k, 8, 1, mask=mask, limits="tight"))
    # an overflow of the scaling and of r(a) on an upper antenna
    jobs.append(overflow_job(rng, OVERFLOW_CASES[-1], mask=0x4000))
    case = LIMIT_OVERFLOW_CASES[0]
    jobs.append(limit_overflow_job(rng, case, True, mask=0x0280))
    jobs.append(limit_overflow_job(rng, case, False, mask=0x0280))
    return jobs


FULL_MASK = 0xFFFF


def binding_job(rng, k, nt, groups, mask=None):
    """Many groups at the shortest period, every one of them limited, each with its own m."""
    if mask is None:
        mask = random_mask(rng, nt, model.NANT)
    while True:
        job = channel_job(rng, k, nt, groups, per_row=bool(rng.integers(0, 2)), limits="tight",
                          mask=mask, gain=1.0)
        m = [value for value, _, _ in job.results]
        if all(limited for _, limited, _ in job.results) and len(set(m)) == len(m):
            return job


# Overflow cases of 9 to 16 antennas, each on a source whose cycle the model resolves at F = 16.
WIDE_OVERFLOW_CASES = (
    # the scaling, as the last case of OVERFLOW_CASES, with the row in beat 1
    dict(source="output", k=1, nt=12, identity=True, gain="max",
         h=[[0] * 10 + [1 + 107 / 2.0 ** 16, 0]]),
    # the gain multiply of a tiny column
    dict(source="norm", k=2, nt=9, identity=True, gain=2.0 ** 70,
         h=[[1] + [0] * 8, [0] * 8 + [2.0 ** -63]]),
)

WIDE_LIMIT_OVERFLOW_CASES = (
    # r(a) of a row in beat 1, one stream strong on one antenna, with gain 4
    dict(k=1, nt=16, gain=4.0, row=12, value=TINY, h=[[0] * 12 + [1, 0.25, 0, 0]]),
)


def wide_jobs(rng):
    """Jobs of 9 to 16 antennas, at F = 16."""
    jobs = []
    # Nt = 9 and 16 at K = 1, 4 and 8, mixed modes, limited and not
    for nt in (9, 16):
        for k in (1, 4, 8):
            for limits in ("tight", None):
                jobs.append(channel_job(rng, k, nt, int(rng.integers(3, 6)),
                                        per_row=rng.random() < 1 / 3, limits=limits,
                                        mask=random_mask(rng, nt, model.NANT)))
    # every mode once more on random masks of 9 to 16 antennas
    for nt in range(9, 17):
        k = int(rng.integers(1, 9))
        jobs.append(channel_job(rng, k, nt, int(rng.integers(3, 7)), per_row=nt % 2 == 0,
                                frobenius=nt % 3 == 0, mask=random_mask(rng, nt, model.NANT),
                                limits=("tight", "spread", "loose", None)[nt % 4]))
    # SU, identity groups, MMSE rows and Frobenius normalization
    for nt, k in ((9, 1), (16, 4)):
        jobs.append(channel_job(rng, k, nt, 4, su=True, mask=random_mask(rng, nt, model.NANT)))
        jobs.append(channel_job(rng, k, nt, 6, identity_share=0.5, limits="spread",
                                mask=random_mask(rng, nt, model.NANT)))
    for k in (2, 8):
        jobs.append(channel_job(rng, k, 16, 4, per_row=True, frobenius=True, limits="tight",
                                mask=FULL_MASK))
        jobs.append(channel_job(rng, k, 13, 4, per_row=True, frobenius=False,
                                mask=random_mask(rng, 13, model.NANT)))
    # limits that never bind, and m exactly 1.0 and the next float above it
    jobs.append(channel_job(rng, 4, 16, 4, limits="huge", mask=FULL_MASK))
    jobs.append(channel_job(rng, 8, 11, 4, limits="loose", mask=random_mask(rng, 11, model.NANT)))
    jobs += boundary_jobs(rng, 3, 12, mask=random_mask(rng, 12, model.NANT))
    jobs += boundary_jobs(rng, 8, 16, frobenius=True, mask=FULL_MASK)
    # long runs at the shortest period
    for k in (1, 8):
        jobs.append(channel_job(rng, k, 16, 24, mask=FULL_MASK))
    # at 16 antennas and K = 6 to 8 every group limited, over many groups
    for k in (6, 7, 8):
        jobs.append(binding_job(rng, k, 16, 24, mask=FULL_MASK))
    jobs.append(binding_job(rng, 1, 10, 32))
    # a flush in the middle of a group, then an exact group
    for k, nt in ((4, 12), (8, 16)):
        mask = random_mask(rng, nt, model.NANT)
        jobs.append(channel_job(rng, k, nt, 6, flush=True, mask=mask, limits="tight"))
        jobs.append(channel_job(rng, k, nt, 1, mask=mask, limits="tight"))
    # overflows of the scaling, the gain multiply and r(a), and r(a) without the limit bit
    for case in WIDE_OVERFLOW_CASES:
        jobs.append(overflow_job(rng, case, mask=random_mask(rng, case["nt"], model.NANT)))
    for case in WIDE_LIMIT_OVERFLOW_CASES:
        jobs.append(limit_overflow_job(rng, case, True, mask=FULL_MASK))
        jobs.append(limit_overflow_job(rng, case, False, mask=FULL_MASK))
    return jobs


def saturated_job(rng, k, nt, groups, mask, lam, gain):
    """Groups of a zero-forcing job whose gain saturates every part of every word, with the
    overflow sources that the model finds in each group. Drawn again until one source at most
    raises in each group."""
    parts = 2 * k * nt
    for _ in range(100):
        job = WprodJob(k, nt, mask, lam=int(fp.from_float(lam)), gain=int(gain),
                       bank=int(rng.integers(0, 2)))
        job.limits = draw_limits(rng, job, "refused")
        h = channel_groups(rng, groups, k, nt)
        x, use_identity = inverse_groups(h, k, nt, job.row_lambdas(), np.zeros(groups, dtype=bool),
                                         int(fp.from_float(2.0 ** -16)))
        result = job.product(h, x, use_identity)
        raised = [[name for name in model.OVERFLOW_SOURCES if result.sources[name][n]]
                  for n in range(groups)]
        if all(len(names) <= 1 for names in raised) and (result.saturated == parts).all():
            job.add(h, x, use_identity, [names[0] if names else None for names in raised])
            return job
    raise ValueError("no saturated job of K %d on %d antennas" % (k, nt))


def saturation_jobs(rng):
    """Words whose saturated parts pass 255: 144 parts at Nt 12 and K 6 with gain 1000, and every
    one of the 256 parts at Nt 16 and K 8 with gain FP_MAX."""
    return [saturated_job(rng, 6, 12, 3, 0x0FFF, 0.01, fp.from_float(1000.0)),
            saturated_job(rng, 8, 16, 3, FULL_MASK, 0.01, fp.FP_MAX)]


def wprod_lines(rng, count):
    """Jobs of count groups or more, then the overflow cases, then jobs of the upper antennas."""
    global UPPER_RNG
    UPPER_RNG = rng.spawn(1)[0]
    jobs = []
    pairs = [(k, nt) for nt in range(1, 9) for k in range(1, nt + 1)]
    # every K and Nt, mixed modes, a third with λ by row and a third with limits
    for k, nt in pairs:
        jobs.append(channel_job(rng, k, nt, int(rng.integers(2, 5)), per_row=rng.random() < 1 / 3,
                                limits=random_limits(rng)))
    # long runs at the shortest period
    for k in (1, 2, 4, 8):
        jobs.append(channel_job(rng, k, int(rng.integers(max(k, 2), 9)), 24))
    # long runs under one tight antenna, on eight antennas and on a sparse mask
    for k in (1, 2, 4, 8):
        jobs.append(tight_job(rng, k, 8, 24, False, frobenius=k in (2, 8)))
        if k < 8:
            jobs.append(tight_job(rng, k, int(rng.integers(max(k, 2), 8)), 24, True,
                                  frobenius=k in (1, 4)))
    # SU under a tight antenna
    jobs.append(tight_job(rng, 1, 8, 16, False, su=True))
    jobs.append(tight_job(rng, 4, 6, 12, True, su=True, frobenius=True))
    # SU, every group matched-filter
    for k in range(1, 5):
        jobs.append(channel_job(rng, k, int(rng.integers(max(k, 2), 9)), 4, su=True))
    # m exactly 1.0 and the next float above it
    for k, nt, su, frobenius in ((1, 4, False, False), (2, 8, False, True), (3, 5, True, False),
                                 (8, 8, False, False)):
        jobs += boundary_jobs(rng, k, nt, su=su, frobenius=frobenius)
    # limits that never bind: huge ones with R = +0, and a zero gain
    jobs.append(channel_job(rng, 4, 7, 4, limits="huge"))
    jobs.append(channel_job(rng, 2, 5, 4, limits="tight", gain=0.0))
    # a flush in the middle of a group, then an exact group
    for k in (2, 5, 8):
        nt = int(rng.integers(k, 9))
        jobs.append(channel_job(rng, k, nt, 6, flush=True))
        jobs.append(channel_job(rng, k, nt, 1))
    for k in (3, 8):
        nt = int(rng.integers(k, 9))
        jobs.append(channel_job(rng, k, nt, 6, flush=True, limits="tight"))
        jobs.append(channel_job(rng, k, nt, 1, limits="tight"))
    total = sum(len(job.groups) for job in jobs)
    while total < count:
        k = int(rng.integers(1, 9))
        job = channel_job(rng, k, int(rng.integers(k, 9)), int(rng.integers(4, 16)),
                          per_row=rng.random() < 1 / 3, limits=random_limits(rng))
        jobs.append(job)
        total += len(job.groups)
    for case in OVERFLOW_CASES:
        jobs.append(overflow_job(rng, case))
    # the same groups flushed in row 1 of the group after the overflow, before it reaches the flag
    for case in OVERFLOW_CASES:
        if case["k"] >= 2:
            job = overflow_job(rng, case)
            job.flush_group = 3
            job.flush_row = 1
            jobs.append(job)
    for case in LIMIT_OVERFLOW_CASES:
        jobs.append(limit_overflow_job(rng, case, True))
        jobs.append(limit_overflow_job(rng, case, False))
    for case in LIMIT_OVERFLOW_CASES:
        if case["k"] >= 2:
            job = limit_overflow_job(rng, case, True)
            job.flush_group = 3
            job.flush_row = 1
            jobs.append(job)
    jobs += upper_jobs(rng)
    # Jobs of 9 to 16 antennas draw from a stream of their own, after every job of release 1.5.
    jobs += wide_jobs(rng.spawn(1)[0])
    jobs += saturation_jobs(rng.spawn(1)[0])
    limited_results = [result for job in jobs if job.limit for result in job.results]
    print("wprod: %d jobs, %d groups, %d jobs with the limit bit, %d of their groups, %d limited, "
          "%d at m = 1.0, %d at the next float, %d with an overflow of the limit step, "
          "%d jobs on antennas 8 to 15, %d at F = 16, %d words of more than 255 saturated "
          "parts" % (
              len(jobs), sum(len(job.groups) for job in jobs), sum(job.limit for job in jobs),
              len(limited_results), sum(limited for _, limited, _ in limited_results),
              sum(m == fp.FP_ONE for m, _, _ in limited_results),
              sum(m == fp.FP_ONE + 1 for m, _, _ in limited_results),
              sum(overflow for _, _, overflow in limited_results),
              sum(last_half(job.mask) for job in jobs),
              sum(job.nt > model.NLANE for job in jobs),
              sum(group[5] > 255 for job in jobs for group in job.groups)))
    lines = []
    for job in jobs:
        lines += job.lines()
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", choices=("givens", "gj", "wprod"), required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=200, help="cases")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    make = {"givens": givens_lines, "gj": gj_lines, "wprod": wprod_lines}[args.unit]
    lines = make(rng, args.count)
    path = os.path.join(args.out, args.unit + ".txt")
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")
    print("%s: %d cases" % (path, args.count))


if __name__ == "__main__":
    main()
