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

# MMSE run: every stream's SNR code is drawn uniformly over the codes from 0 to 40 dB, and JOB_LAMBDA
# is the stream count unless given.
MMSE_SNR_DB = (0.0, 40.0)
MMSE_SEED_OFFSET = 1000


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


def draw_codes(rng, groups, k, snr_db=MMSE_SNR_DB):
    """SNR codes (groups, k), uniform over the codes of the SNR range."""
    low, high = (int(c) for c in ch.snr_code(snr_db))
    return rng.integers(low, high + 1, size=(groups, k))


def normalise(w, gain, frobenius):
    """Columns of float W scaled as the block does: each to norm gain, or W to Frobenius norm gain."""
    if frobenius:
        return w * (gain / np.linalg.norm(w, axis=(1, 2)))[:, None, None]
    return w * (gain / np.linalg.norm(w, axis=1))[:, None, :]


def mmse_reference(hc, lambdas, gain, frobenius):
    """Float64 H^H (H H^H + diag(lambda))^-1 on the model's H and lambdas, normalized like the block."""
    hh = np.conj(hc).transpose(0, 2, 1)
    k = hc.shape[1]
    regularized = hc @ hh + np.eye(k) * fp.to_float(lambdas)[:, None, :]
    return normalise(hh @ np.linalg.inv(regularized), gain, frobenius)


def relative_error(w, reference):
    """Relative error of every stream's weight column, (groups, k)."""
    return np.linalg.norm(w - reference, axis=1) / np.linalg.norm(reference, axis=1)


def mmse_lambdas(scale, codes):
    """lambda_k of every group and row from the codes, and the number of conversions that overflowed."""
    lambdas, overflow = model.snr_lambdas(scale, codes)
    return lambdas, int(overflow.sum())


def measure_mmse(h, nt, k, lambdas, gain, frobenius):
    """Relative errors of the model's weights (Q1.11, and before it) against float64 MMSE weights.

    lambdas: (groups, k) lambda_k of each group. Also returns the saturated parts, the flagged groups
    and the Q1.11 weights.
    """
    hc = channel_matrix(h, nt, k)
    words = []
    hardware = []
    unrounded = []
    saturated = 0
    flagged = 0
    for start in range(0, h[0].shape[0], CHUNK):
        part = (h[0][start:start + CHUNK], h[1][start:start + CHUNK])
        result = model.weights(part, k, nt, lam=lambdas[start:start + CHUNK], threshold=0, gain=gain,
                               frobenius=frobenius)
        words.append(result.q11)
        hardware.append(q11_matrix(result.q11, nt, k))
        unrounded.append(fp.to_complex(result.w)[:, :nt, :k] * fp.to_float(result.scale)[:, None, :k])
        saturated += int(result.saturated.sum())
        flagged += int(result.flagged.sum())
    reference = mmse_reference(hc, lambdas, fp.to_float(gain), frobenius)
    return (relative_error(np.concatenate(hardware), reference),
            relative_error(np.concatenate(unrounded), reference), saturated, flagged, np.concatenate(words))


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
    parser.add_argument("--mmse-scale", type=float, help="JOB_LAMBDA of the MMSE run, the stream count if "
                        "not given")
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
    sets = channel_sets(args.seed, args.groups, args.nt, ncs, codebook)
    for name, h, cond, _ in sets:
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

    # MMSE: the same groups with per-row lambda, measured against float64 MMSE weights, no target
    scale = int(fp.from_float(k if args.mmse_scale is None else args.mmse_scale))
    low, high = (int(c) for c in ch.snr_code(MMSE_SNR_DB))
    print("MMSE: JOB_LAMBDA %.6g (0x%07x), SNR codes of every stream uniform over %d to %d (%.0f to %.0f dB), "
          "relative error of each stream's weight column against float64 MMSE weights on the same H, "
          "lambdas and normalisation, measured only" % (fp.to_float(scale), scale, low, high, *MMSE_SNR_DB))
    rng = np.random.default_rng(args.seed + MMSE_SEED_OFFSET)
    measured = 0
    for name, h, cond, _ in sets:
        lambdas, overflows = mmse_lambdas(scale, draw_codes(rng, len(cond), k))
        hw, unrounded, saturated, flagged, _ = measure_mmse(h, args.nt, k, lambdas, gain, args.frobenius)
        figure = np.percentile(hw, 99) if hw.size else float("nan")
        ok = bool(np.isfinite(figure)) and hw.shape == (len(cond), k)
        measured += int(ok)
        print("%-15s %5d groups: 99th percentile relative error %s (before Q1.11 %.2e), largest %.2e, "
              "%d flagged groups, %d saturated parts, %d lambda overflows"
              % ("mmse " + name, len(cond), "%.2e" % figure if ok else "missing", np.percentile(unrounded, 99),
                 hw.max(), flagged, saturated, overflows))
    passed = met_sets + measured
    print("%d passed, %d failed" % (passed, 2 * len(sets) - passed))
    return 1 if missed or measured < len(sets) else 0


if __name__ == "__main__":
    sys.exit(main())
