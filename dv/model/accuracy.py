#!/usr/bin/env python3
import argparse
import sys

import numpy as np

import czf_channel as ch
import czf_float as fp
import czf_model as model
import czf_select as sel

TARGET_DB = -40.0
MAX_CONDITION = 100.0
CHUNK = 2000

# MMSE run: every stream's SNR code is drawn uniformly over the codes from 0 to 40 dB, and JOB_LAMBDA
# is the stream count unless given.
MMSE_SNR_DB = (0.0, 40.0)
MMSE_SEED_OFFSET = 1000

# Power limits by physical antenna. At the default gain of 1.25 the average row power of eight
# one-stream users is 1.56, so the limits bind on antennas 4 to 7 in about a fifth of the groups.
DEFAULT_LIMITS = "8,8,6,6,4,4,3,3"

# Sixteen antennas: the same eight one-stream users over all 16 chains, F = 16. The average row power
# halves to 0.78, so the limits are halved too, and the tight ones sit on antennas 12 to 15 in beat 1.
WIDE_NT = 16
WIDE_LIMITS = "4,4,4,4,4,4,4,4,4,4,4,4,2,2,1.5,1.5"
WIDE_SEED_OFFSET = 3000

# Selection: sets of 16 candidates of one or two streams over 8 antennas and 4 sample groups, at three
# antenna correlations, each with unit weights and with SNR weighting over 0 to 40 dB.
SEL_SEED_OFFSET = 2000
SEL_CANDIDATES = 16
SEL_SAMPLES = 4
SEL_CORRELATIONS = (0.0, 0.7, 0.9)
SEL_ALPHA2 = 0.5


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


def measure(h, nt, k, gain, frobenius, row_limits):
    """Leakage of the λ = 0 weights, and the words of the same groups in a job with the limit bit.

    The limited words take the limit step and the Q1.11 conversion of the model on the W and s_c of
    the unlimited run, which is what a limited job computes from them.
    """
    hc = channel_matrix(h, nt, k)
    hardware = []
    unrounded = []
    saturated = 0
    limited = {"plain": [], "words": [], "limited": [], "row": [], "checked": []}
    for start in range(0, h[0].shape[0], CHUNK):
        part = (h[0][start:start + CHUNK], h[1][start:start + CHUNK])
        result = model.weights(part, k, nt, lam=0, threshold=0, gain=gain, frobenius=frobenius)
        hardware.append(q11_matrix(result.q11, nt, k))
        unrounded.append(fp.to_complex(result.w)[:, :nt, :k])
        saturated += int(result.saturated.sum())

        step = model.limit_step(result.w, result.scale, k, nt, row_limits)
        words, _, output_overflow = model.output_q11(result.w, step.scale, k, nt)
        overflow = result.overflow | step.overflow | output_overflow.any(axis=(1, 2))
        limited["plain"].append(result.q11)
        limited["words"].append(words)
        limited["limited"].append(step.limited)
        limited["row"].append(step.row)
        limited["checked"].append(~overflow[:, None] & ~step.underflow[:, :nt])
    w_hw = np.concatenate(hardware)
    w_float = np.concatenate(unrounded)
    hh = np.conj(hc).transpose(0, 2, 1)
    w_ref = hh @ np.linalg.inv(hc @ hh)
    limited = {name: np.concatenate(parts) for name, parts in limited.items()}
    return leakage_db(hc, w_hw), leakage_db(hc, w_float), leakage_db(hc, w_ref), saturated, limited


def limit_figures(h, nt, k, row_limits, limited):
    """Leakage of limited words, power given up, which antenna gave m, and rows above the bound."""
    hc = channel_matrix(h, nt, k)
    leakage = leakage_db(hc, q11_matrix(limited["words"], nt, k))
    scaled = limited["limited"]
    plain_power = model.row_powers(limited["plain"], k)[:, :nt]
    power = model.row_powers(limited["words"], k)[:, :nt]
    bound = model.row_power_bound(np.asarray(row_limits), k)
    above = (np.sqrt(power) > bound) & limited["checked"]
    return dict(
        leakage=leakage,
        leakage_limited=leakage[scaled],
        given_up=10 * np.log10(power.sum() / plain_power.sum()),
        given_up_limited=(10 * np.log10(power[scaled].sum() / plain_power[scaled].sum())
                          if scaled.any() else 0.0),
        binding=np.bincount(limited["row"][scaled], minlength=nt),
        above=int(above.sum()),
        checked=int(limited["checked"].sum()),
    )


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


def selection_sets(rng, sets, nt, rho, codebook):
    """Rows r(c, j, s) of the model for `sets` candidate sets, as (sets, C, 4, S, F) encodings, and Nc.

    Every candidate draws one or two streams and an independent channel in each sample group, with
    antenna correlation rho, and its V is reconstructed bit-true from the quantized angles.
    """
    ncs = rng.integers(1, 3, size=(sets, SEL_CANDIDATES))
    shape = (sets, SEL_CANDIDATES, sel.MAX_CANDIDATE_STREAMS, SEL_SAMPLES, model.job_frame(nt))
    re = np.zeros(shape, dtype=np.int64)
    im = np.zeros(shape, dtype=np.int64)
    for nc in (1, 2):
        where = np.argwhere(ncs == nc)
        groups = len(where) * SEL_SAMPLES
        v = ch.steering(ch.correlated(rng, groups, nc, nt, rho), nc)
        phi_code, psi_code = ch.quantise(*ch.decompose(v), codebook)
        phi_idx, psi_idx = model.angle_indices(phi_code, psi_code, nt, nc, codebook)
        rebuilt, _ = model.rebuild_v(phi_idx, psi_idx, nt, nc)
        parts = [part.reshape(len(where), SEL_SAMPLES, nt, nc).transpose(0, 3, 1, 2) for part in rebuilt]
        re[where[:, 0], where[:, 1], :nc, :, :nt] = parts[0]
        im[where[:, 0], where[:, 1], :nc, :, :nt] = fp.neg(parts[1])
    return (re, im), ncs


def float_selection(rows, ncs, weights, u_limit, k_limit, alpha2):
    """Greedy semi-orthogonal selection in float64 on complex rows (C, 4, S, F), in the order of the
    block's rule but with exact comparisons: no cut in the argmax and no floor in the normalization."""
    g = np.array(rows, dtype=complex)
    e0 = weights * (np.abs(g) ** 2).sum(axis=(-1, -2))
    metric = e0.copy()
    order = []
    out = set()
    streams = 0
    while True:
        active = [c for c in range(len(ncs)) if c not in order and c not in out and ncs[c] + streams <= k_limit]
        if not active:
            return order
        best = max(active, key=lambda c: (metric[c].sum(), -c))
        if not metric[best].sum() > 0:
            return order
        order.append(best)
        streams += ncs[best]
        active = [c for c in active if c != best and ncs[c] + streams <= k_limit]
        if len(order) == u_limit or not active:
            return order
        for j in range(ncs[best]):
            x = g[best, j]
            q = x / np.sqrt((np.abs(x) ** 2).sum(axis=-1))[:, None]
            rows_of = [(c, i) for c in active for i in range(ncs[c])] + [(best, i) for i in range(j + 1, ncs[best])]
            for c, i in rows_of:
                g[c, i] -= (g[c, i] * np.conj(q)).sum(axis=-1)[:, None] * q
        after = weights * (np.abs(g) ** 2).sum(axis=(-1, -2))
        for c in active:
            if ((metric[c] - after[c])[:ncs[c]] >= alpha2 * e0[c, :ncs[c]]).any():
                out.add(c)
            else:
                metric[c] = after[c]


def measure_selection(rng, sets, nt, rho, snr, codebook):
    """How often the model's order, its set of users and its first choice equal those of the float64
    selection, and the users the model chose."""
    rows, ncs = selection_sets(rng, sets, nt, rho, codebook)
    alpha2 = int(fp.from_float(SEL_ALPHA2))
    same_order = 0
    same_set = 0
    same_first = 0
    chosen = 0
    for index in range(sets):
        weights = np.full((SEL_CANDIDATES, sel.MAX_CANDIDATE_STREAMS), fp.FP_ONE, dtype=np.int64)
        if snr:
            low, high = (int(c) for c in ch.snr_code(MMSE_SNR_DB))
            codes = rng.integers(low, high + 1, size=SEL_CANDIDATES)
            weights = np.repeat(sel.snr_pow(codes)[:, None], sel.MAX_CANDIDATE_STREAMS, axis=1)
        part = (rows[0][index], rows[1][index])
        nc = [int(n) for n in ncs[index]]
        k_limit = min(nt, model.NSTREAM)
        outcome = sel.select_rows(part, nc, weights, model.NUSER, k_limit, alpha2, 0)
        reference = float_selection(fp.to_complex(part), nc, fp.to_float(weights), model.NUSER, k_limit, SEL_ALPHA2)
        same_order += int(outcome.order == reference)
        same_set += int(sorted(outcome.order) == sorted(reference))
        same_first += int(outcome.order[:1] == reference[:1])
        chosen += len(outcome.order)
    return same_order, same_set, same_first, chosen


def misses(leakage):
    """Groups whose worst stream is not below the target, and the worst stream of every group."""
    worst = leakage.max(axis=1)
    return np.flatnonzero(worst > TARGET_DB), worst


def percentile_99(leakage):
    return np.percentile(leakage, 99)


def run(args, nt, groups, seed, limits):
    """Every figure of one antenna count. Returns (passed, failed, target missed)."""
    ncs = [int(n) for n in args.streams.split(",")]
    k = sum(ncs)
    codebook = tuple(int(b) for b in args.codebook.split(","))
    gain = int(fp.from_float(args.gain))
    print("Nt %d (F = %d), streams %s, gain %.6g (0x%07x), %s normalisation, lambda 0, codebook %s"
          % (nt, model.job_frame(nt), ncs, fp.to_float(gain), gain, "Frobenius" if args.frobenius else "per-stream",
             codebook))

    row_limits = [int(fp.from_float(float(value))) for value in limits.split(",")][:nt]
    assert len(row_limits) == nt, "a limit for every antenna"
    missed = False
    met_sets = 0
    limit_runs = []
    sets = channel_sets(seed, groups, nt, ncs, codebook)
    for name, h, cond, _ in sets:
        count = len(cond)
        hw, unrounded, reference, saturated, limited = measure(h, nt, k, gain, args.frobenius, row_limits)
        limit_runs.append(limit_figures(h, nt, k, row_limits, limited))
        above, worst = misses(hw)
        for group in above:
            print("  %s group %5d: condition %6.1f, worst stream %6.1f dB"
                  % (name, group, cond[group], worst[group]))
        figure = percentile_99(hw)
        print("%-10s %5d groups, condition up to %.1f: 99th percentile leakage %.1f dB "
              "(before Q1.11 %.1f dB, float64 ZF %.1f dB), %d groups above %.0f dB, worst %.1f dB, "
              "%d saturated parts"
              % (name, count, cond.max(), figure, np.percentile(unrounded, 99),
                 np.percentile(reference, 99), len(above), TARGET_DB, worst.max(), saturated))
        missed |= not figure < TARGET_DB
        met_sets += int(figure < TARGET_DB)
    print("target %.0f dB at Nt %d %s" % (TARGET_DB, nt, "missed" if missed else "met"))

    # MMSE: the same groups with per-row lambda, measured against float64 MMSE weights, no target
    scale = int(fp.from_float(k if args.mmse_scale is None else args.mmse_scale))
    low, high = (int(c) for c in ch.snr_code(MMSE_SNR_DB))
    print("MMSE: JOB_LAMBDA %.6g (0x%07x), SNR codes of every stream uniform over %d to %d (%.0f to %.0f dB), "
          "relative error of each stream's weight column against float64 MMSE weights on the same H, "
          "lambdas and normalisation, measured only" % (fp.to_float(scale), scale, low, high, *MMSE_SNR_DB))
    rng = np.random.default_rng(seed + MMSE_SEED_OFFSET)
    measured = 0
    for name, h, cond, _ in sets:
        lambdas, overflows = mmse_lambdas(scale, draw_codes(rng, len(cond), k))
        hw, unrounded, saturated, flagged, _ = measure_mmse(h, nt, k, lambdas, gain, args.frobenius)
        figure = np.percentile(hw, 99) if hw.size else float("nan")
        ok = bool(np.isfinite(figure)) and hw.shape == (len(cond), k)
        measured += int(ok)
        print("%-15s %5d groups: 99th percentile relative error %s (before Q1.11 %.2e), largest %.2e, "
              "%d flagged groups, %d saturated parts, %d lambda overflows"
              % ("mmse " + name, len(cond), "%.2e" % figure if ok else "missing", np.percentile(unrounded, 99),
                 hw.max(), flagged, saturated, overflows))
    # power limits: the same groups in a job with the limit bit, no target
    print("Power limits: JOB_ANT_LIMIT %s on antennas 0 to %d, the same groups and gain in a job with the "
          "limit bit, leakage of the limited words and the power they give up against the same words "
          "without limits, measured only"
          % (", ".join("%.6g" % fp.to_float(value) for value in row_limits), nt - 1))
    bounded = 0
    for (name, _, cond, _), figures in zip(sets, limit_runs):
        count = len(cond)
        scaled = len(figures["leakage_limited"])
        limited_figure = ("%.1f dB" % percentile_99(figures["leakage_limited"])) if scaled else "none"
        print("%-18s %5d groups, %d limited (%.1f%%), binding antenna counts %s: 99th percentile leakage %.1f dB "
              "(limited groups %s), power given up %.2f dB (limited groups %.2f dB), %d of %d rows above "
              "the stored-word bound"
              % ("limited " + name, count, scaled, 100.0 * scaled / count,
                 " ".join(str(int(n)) for n in figures["binding"]), percentile_99(figures["leakage"]),
                 limited_figure, figures["given_up"], figures["given_up_limited"],
                 figures["above"], figures["checked"]))
        bounded += int(figures["above"] == 0 and figures["checked"] > 0
                       and bool(np.isfinite(figures["leakage"]).all()))

    # selection: the model's choice against a float64 selection on the same reconstructed V, no target
    print("Selection: %d sets of %d candidates of 1 or 2 streams a setting, %d sample groups, Nt %d, U_LIMIT 8, "
          "K_LIMIT %d, SEL_ALPHA2 %.2g, the model's order and set of users against a float64 selection on the same "
          "reconstructed V, measured only"
          % (args.sel_sets, SEL_CANDIDATES, SEL_SAMPLES, nt, min(nt, model.NSTREAM), SEL_ALPHA2))
    rng = np.random.default_rng(seed + SEL_SEED_OFFSET)
    settings = [(rho, snr) for rho in SEL_CORRELATIONS for snr in (False, True)]
    selected = 0
    for rho, snr in settings:
        same_order, same_set, same_first, chosen = measure_selection(rng, args.sel_sets, nt, rho, snr, codebook)
        selected += int(args.sel_sets > 0)
        share = 100.0 / max(args.sel_sets, 1)
        print("selection rho %.1f %-12s %4d sets: same order %5.1f%%, same users %5.1f%%, same first choice %5.1f%%, "
              "%.2f users chosen on average"
              % (rho, "SNR weights" if snr else "unit weights", args.sel_sets, share * same_order, share * same_set,
                 share * same_first, chosen / max(args.sel_sets, 1)))

    passed = met_sets + measured + bounded + selected
    return passed, 3 * len(sets) + len(settings) - passed, missed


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
    parser.add_argument("--sel-sets", type=int, default=100, help="candidate sets of each selection setting")
    parser.add_argument("--limits", default=DEFAULT_LIMITS, help="JOB_ANT_LIMIT of antennas 0 to 7 in the "
                        "limited run, the first Nt of them active")
    parser.add_argument("--wide-groups", type=int, default=10000, help="groups of the run over %d antennas, "
                        "none if 0" % WIDE_NT)
    parser.add_argument("--wide-limits", default=WIDE_LIMITS, help="JOB_ANT_LIMIT of antennas 0 to 15 in the "
                        "limited run over %d antennas" % WIDE_NT)
    args = parser.parse_args()

    passed, failed, missed = run(args, args.nt, args.groups, args.seed, args.limits)
    if args.wide_groups:
        print()
        wide = run(args, WIDE_NT, args.wide_groups, args.seed + WIDE_SEED_OFFSET, args.wide_limits)
        passed += wide[0]
        failed += wide[1]
        missed |= wide[2]
    print("%d passed, %d failed" % (passed, failed))
    return 1 if missed or failed else 0


if __name__ == "__main__":
    sys.exit(main())
