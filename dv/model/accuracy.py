#!/usr/bin/env python3
import argparse
import sys

import numpy as np

import czf_channel as ch
import czf_float as fp
import czf_model as model

TARGET_DB = -40.0
MAX_CONDITION = 100.0
CHUNK = 2000


def draw_groups(rng, count, nt, ncs, correlated, codebook):
    """Bit-true H of groups whose reconstructed H has a condition number up to 100.

    Also returns the angle codes of every user, (phi, psi), for the groups kept.
    """
    make = ch.correlated if correlated else ch.rayleigh
    kept_h = []
    kept_cond = []
    kept_codes = []
    total = 0
    while total < count:
        batch = max(64, int((count - total) * 1.3))
        vs = []
        codes = []
        for nc in ncs:
            v = ch.steering(make(rng, batch, nc, nt), nc)
            phi, psi = ch.decompose(v)
            phi_code, psi_code = ch.quantise(phi, psi, codebook)
            codes.append((phi_code, psi_code))
            phi_idx, psi_idx = model.angle_indices(phi_code, psi_code, nt, nc, codebook)
            vs.append(model.rebuild_v(phi_idx, psi_idx, nt, nc)[0])
        h = model.stack_h(vs)
        k = sum(ncs)
        cond = ch.condition(fp.to_complex(h)[:, :k, :nt])
        keep = np.flatnonzero(cond <= MAX_CONDITION)[:count - total]
        kept_h.append((h[0][keep], h[1][keep]))
        kept_cond.append(cond[keep])
        kept_codes.append([(phi_code[keep], psi_code[keep]) for phi_code, psi_code in codes])
        total += len(keep)
    h = (np.concatenate([x[0] for x in kept_h]), np.concatenate([x[1] for x in kept_h]))
    codes = [(np.concatenate([batch[u][0] for batch in kept_codes]),
              np.concatenate([batch[u][1] for batch in kept_codes])) for u in range(len(ncs))]
    return h, np.concatenate(kept_cond), codes


def channel_sets(seed, groups, nt, ncs, codebook):
    """The i.i.d. and correlated sets as (name, H, condition, codes), half the groups each."""
    rng = np.random.default_rng(seed)
    half = groups // 2
    sets = []
    for name, correlated, count in (("iid", False, half), ("correlated", True, groups - half)):
        h, cond, codes = draw_groups(rng, count, nt, ncs, correlated, codebook)
        sets.append((name, h, cond, codes))
    return sets


def channel_matrix(h, nt, k):
    return fp.to_complex(h)[:, :k, :nt]


def q11_matrix(q11, nt, k):
    """Q1.11 weights (groups, antennas, columns, I/Q) as complex W."""
    return (q11[..., 0] + 1j * q11[..., 1])[:, :nt, :k] / 2048.0


def leakage_db(h, w):
    """Leakage of every stream: power of column k on the other rows, relative to (HW)_kk."""
    product = h @ w
    desired = np.abs(np.diagonal(product, axis1=1, axis2=2)) ** 2
    total = (np.abs(product) ** 2).sum(axis=1)
    return 10 * np.log10(np.maximum(total - desired, 1e-30) / desired)


def measure(h, nt, k, gain, frobenius):
    hc = channel_matrix(h, nt, k)
    hardware = []
    unrounded = []
    saturated = 0
    for start in range(0, h[0].shape[0], CHUNK):
        part = (h[0][start:start + CHUNK], h[1][start:start + CHUNK])
        result = model.weights(part, k, nt, lam=0, threshold=0, gain=gain, frobenius=frobenius)
        hardware.append(q11_matrix(result.q11, nt, k))
        unrounded.append(fp.to_complex(result.w)[:, :nt, :k])
        saturated += int(result.saturated.sum())
    w_hw = np.concatenate(hardware)
    w_float = np.concatenate(unrounded)
    hh = np.conj(hc).transpose(0, 2, 1)
    w_ref = hh @ np.linalg.inv(hc @ hh)
    return leakage_db(hc, w_hw), leakage_db(hc, w_float), leakage_db(hc, w_ref), saturated


def misses(leakage):
    """Groups whose worst stream is not below the target, and the worst stream of every group."""
    worst = leakage.max(axis=1)
    return np.flatnonzero(worst > TARGET_DB), worst


def percentile_99(leakage):
    return np.percentile(leakage, 99)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--groups", type=int, default=10000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--nt", type=int, default=8)
    parser.add_argument("--streams", default="1,1,1,1,1,1,1,1", help="streams of each user")
    parser.add_argument("--gain", type=float, default=1.25)
    parser.add_argument("--frobenius", action="store_true")
    parser.add_argument("--codebook", default="7,9", help="b_psi,b_phi")
    args = parser.parse_args()

    ncs = [int(n) for n in args.streams.split(",")]
    k = sum(ncs)
    codebook = tuple(int(b) for b in args.codebook.split(","))
    gain = int(fp.from_float(args.gain))
    print("Nt %d, streams %s, gain %.6g (0x%07x), %s normalisation, lambda 0, codebook %s"
          % (args.nt, ncs, fp.to_float(gain), gain, "Frobenius" if args.frobenius else "per-stream",
             codebook))

    missed = False
    met_sets = 0
    for name, h, cond, _ in channel_sets(args.seed, args.groups, args.nt, ncs, codebook):
        count = len(cond)
        hw, unrounded, reference, saturated = measure(h, args.nt, k, gain, args.frobenius)
        above, worst = misses(hw)
        for group in above:
            print("  %s group %5d: condition %6.1f, worst stream %6.1f dB"
                  % (name, group, cond[group], worst[group]))
        figure = percentile_99(hw)
        print("%-10s %5d groups, condition up to %.1f: 99th percentile leakage %.1f dB "
              "(before Q1.11 %.1f dB, float64 ZF %.1f dB), %d groups above %.0f dB, %d saturated parts"
              % (name, count, cond.max(), figure, np.percentile(unrounded, 99),
                 np.percentile(reference, 99), len(above), TARGET_DB, saturated))
        missed |= not figure < TARGET_DB
        met_sets += int(figure < TARGET_DB)
    print("target %.0f dB %s" % (TARGET_DB, "missed" if missed else "met"))
    print("%d passed, %d failed" % (met_sets, 2 - met_sets))
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
