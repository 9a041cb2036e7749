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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", choices=("givens", "gj"), required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=200, help="cases")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    lines = givens_lines(rng, args.count) if args.unit == "givens" else gj_lines(rng, args.count)
    path = os.path.join(args.out, args.unit + ".txt")
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")
    print("%s: %d cases" % (path, args.count))


if __name__ == "__main__":
    main()
