#!/usr/bin/env python3
import argparse
import os

import numpy as np

import czf_channel as ch
import czf_float as fp
import czf_model as model


def hex_float(x):
    return "%07x" % int(x)


# GIVENS


def shapes():
    return [(nt, nc) for nt in range(2, 9) for nc in range(1, min(4, nt) + 1)]


def random_indices(rng, nt, nc):
    """Angle indices from legal codes of random widths."""
    phi_idx = np.zeros((1, 8, 8), dtype=np.int64)
    psi_idx = np.zeros((1, 8, 8), dtype=np.int64)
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


def givens_block(nt, nc, phi_idx, psi_idx):
    lines = ["case %d %d" % (nt, nc)]
    for kind, row, col in ch.angle_order(nt, nc):
        index = phi_idx[0, row, col] if kind == ch.FIELD_PHI else psi_idx[0, row, col]
        lines.append("angle %d %d %d %d" % (int(kind == ch.FIELD_PSI), row, col, index))
    v, _ = model.rebuild_v(phi_idx, psi_idx, nt, nc)
    for row in range(nt):
        for col in range(nc):
            lines.append("v %d %d %s %s" % (row, col, hex_float(v[0][0, row, col]), hex_float(v[1][0, row, col])))
    lines.append("end")
    return lines


def givens_lines(rng, count):
    lines = []
    every = shapes()
    for case in range(count):
        nt, nc = every[case % len(every)]
        kind = (case // len(every)) % 3
        if kind == 0:
            phi_idx, psi_idx = random_indices(rng, nt, nc)
        else:
            phi_idx, psi_idx = channel_indices(rng, nt, nc, kind == 2)
        lines += givens_block(nt, nc, phi_idx, psi_idx)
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


def overflow_cycles(operations, group, k, nt, frobenius):
    """Every cycle at which an operation of the group raises wprod_overflow."""
    p = model.group_period(k)
    cycles = []

    def entries(name, base, order):
        for a, b in zip(*np.nonzero(operations[name][group])):
            cycles.append(base + order(int(a), int(b)))

    entries("product", 25, lambda a, kk: kk * nt + a)
    entries("residual_product", 41 + p, lambda kk, c: c * k + kk)
    entries("residual_sum", 44 + p, lambda kk, c: c * k + kk)
    entries("residual_difference", 47 + p, lambda kk, c: c * k + kk)
    entries("correction_product", 63 + 2 * p, lambda a, c: c * nt + a)
    entries("correction_sum", 66 + 2 * p, lambda a, c: c * nt + a)
    entries("power", 71 + 2 * p, lambda a, c: c * nt + a)
    entries("output", 112 + 3 * p, lambda a, c: c * nt + a)
    for c in np.nonzero(operations["norm"][group])[0]:
        cycles.append(80 + 2 * p + (int(c) + 1) * nt)
    if operations["total"][group]:
        cycles.append(91 + 3 * p)
    for c in np.nonzero(operations["root"][group])[0]:
        cycles.append(99 + 3 * p + int(c))
    for c in np.nonzero(operations["gain"][group])[0]:
        cycles.append(101 + 3 * p + int(c))
    return cycles


def h_matrix(values):
    """H (1, 8, 8) from complex values of K rows and Nt antennas."""
    values = np.asarray(values, dtype=complex)
    re = np.zeros((1, 8, 8), dtype=np.int64)
    im = np.zeros((1, 8, 8), dtype=np.int64)
    k, nt = values.shape
    re[0, :k, :nt] = fp.from_float(values.real)
    im[0, :k, :nt] = fp.from_float(values.imag)
    return re, im


def x_matrix(values):
    values = np.asarray(values, dtype=complex)
    return fp.from_float(values.real)[None], fp.from_float(values.imag)[None]


def random_mask(rng, nt):
    return sum(1 << int(p) for p in rng.choice(8, size=nt, replace=False))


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


class WprodJob:
    def __init__(self, k, nt, mask, su=False, frobenius=False, lam=0, gain=fp.FP_ONE, bank=0,
                 flush_group=-1, flush_row=-1):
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
        self.groups = []

    def add(self, h, x, use_identity, sources=None):
        """Adds groups with the model's weights. sources names the one overflow source expected of
        each group, and None expects none."""
        groups = len(use_identity)
        use_identity = use_identity | self.su
        eye = model.identity(groups, self.k)
        x = (np.where(use_identity[:, None, None], eye[0], x[0]),
             np.where(use_identity[:, None, None], eye[1], x[1]))
        result = model.weight_product(h, x, use_identity, self.k, self.nt, self.lam, self.gain,
                                      self.frobenius)
        words = model.to_words(result.q11, self.mask)
        for n in range(groups):
            raised = [name for name in model.OVERFLOW_SOURCES if result.sources[name][n]]
            wanted = [sources[n]] if sources and sources[n] else []
            if raised != wanted:
                raise ValueError("group raises %s, expected %s" % (raised, wanted))
            cycles = overflow_cycles(result.operations, n, self.k, self.nt, self.frobenius)
            self.groups.append(((h[0][n:n + 1], h[1][n:n + 1]), (x[0][n:n + 1], x[1][n:n + 1]),
                                bool(use_identity[n]), min(cycles, default=-1),
                                model.word_hex(words[n]), int(result.saturated[n])))

    def lines(self):
        out = ["job %d %d %02x %d %d %s %s %d %d %d" % (
            self.k, self.nt, self.mask, int(self.su), int(self.frobenius), hex_float(self.lam),
            hex_float(self.gain), self.bank, self.flush_group, self.flush_row)]
        for h, x, identity_group, rise, word, saturated in self.groups:
            out.append("group %d %d %d" % (int(identity_group), rise, saturated))
            for r in range(self.k):
                for a in range(self.nt):
                    out.append("h %d %d %s %s" % (r, a, hex_float(h[0][0, r, a]), hex_float(h[1][0, r, a])))
            for r in range(self.k):
                for c in range(self.k):
                    out.append("x %d %d %s %s" % (r, c, hex_float(x[0][0, r, c]), hex_float(x[1][0, r, c])))
            out.append("word %s" % word)
        out.append("end")
        return out


GAINS = (1.0, 1.0, 1.25, 0.75, 4.0, 64.0)  # 4 and 64 saturate


def channel_job(rng, k, nt, groups, su=False, identity_share=0.2, flush=False):
    lam = 0 if rng.integers(0, 2) == 0 else int(fp.from_float(2.0 ** -int(rng.integers(3, 12))))
    job = WprodJob(k, nt, random_mask(rng, nt), su=su, frobenius=bool(rng.integers(0, 2)),
                   lam=lam, gain=int(fp.from_float(float(rng.choice(GAINS)))),
                   bank=int(rng.integers(0, 2)))
    if flush:
        job.flush_group = int(rng.integers(1, groups))
        job.flush_row = int(rng.integers(1, k))
    h = channel_groups(rng, groups, k, nt)
    x, use_identity = inverse_groups(h, k, nt, lam, rng.random(groups) < identity_share,
                                     int(fp.from_float(2.0 ** -16)))
    job.add(h, x, use_identity)
    return job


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


def overflow_job(rng, case):
    """Two matched-filter groups, the case and one more."""
    k = case["k"]
    nt = case["nt"]
    gain = case.get("gain", 1.0)
    gain = fp.FP_MAX if gain == "max" else int(fp.from_float(gain))
    job = WprodJob(k, nt, random_mask(rng, nt), frobenius=case.get("frobenius", False),
                   lam=int(fp.from_float(case.get("lam", 0.0))), gain=gain,
                   bank=int(rng.integers(0, 2)))
    # Matched-filter companions, two before the case and one after, which no λ of the case can
    # make overflow. A gain of the case that they would overflow with draws them again.
    while True:
        h = channel_groups(rng, 3, k, nt)
        result = model.weight_product(h, model.identity(3, k), np.ones(3, dtype=bool), k, nt,
                                      job.lam, job.gain, job.frobenius)
        if not result.overflow.any():
            break
    x = x_matrix(case["x"]) if "x" in case else model.identity(1, k)
    case_h = h_matrix(case["h"])
    h = tuple(np.concatenate([part[:2], case_part, part[2:]]) for part, case_part in zip(h, case_h))
    x = tuple(np.concatenate([eye[:2], case_part, eye[2:]])
              for eye, case_part in zip(model.identity(3, k), x))
    use_identity = np.array([True, True, case["identity"], True])
    job.add(h, x, use_identity, [None, None, case["source"], None])
    return job


def wprod_lines(rng, count):
    """Jobs of count groups or more, then the overflow cases."""
    jobs = []
    pairs = [(k, nt) for nt in range(1, 9) for k in range(1, nt + 1)]
    total = 0
    # every K and Nt, mixed modes
    for k, nt in pairs:
        jobs.append(channel_job(rng, k, nt, int(rng.integers(2, 5))))
    # long runs at the shortest period
    for k in (1, 2, 4, 8):
        jobs.append(channel_job(rng, k, int(rng.integers(max(k, 2), 9)), 24))
    # SU, every group matched-filter
    for k in range(1, 5):
        jobs.append(channel_job(rng, k, int(rng.integers(max(k, 2), 9)), 4, su=True))
    # a flush in the middle of a group, then an exact group
    for k in (2, 5, 8):
        nt = int(rng.integers(k, 9))
        jobs.append(channel_job(rng, k, nt, 6, flush=True))
        jobs.append(channel_job(rng, k, nt, 1))
    total = sum(len(job.groups) for job in jobs)
    while total < count:
        k = int(rng.integers(1, 9))
        job = channel_job(rng, k, int(rng.integers(k, 9)), int(rng.integers(4, 16)))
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
