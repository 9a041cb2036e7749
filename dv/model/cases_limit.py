import numpy as np

import czf_float as fp
import czf_model as model
from cases_mmse import finish, rerun, run_and_commit
from cases_ppdu import random_mode
from cases_recovery import commit, setup, variant
from cases_reset import reset_values
from make_case import (
    APB_SETUP_CYCLES, CTRL_ABORT, ID_VALUE, REG_CTRL, REG_ID, REG_IRQ_ENABLE, Case,
    limit_step, register_limit, row_bound, row_powers, standard_map, with_alpha)

ONES = [fp.FP_ONE] * model.NANT
SIGN = fp.SIGN_BIT
SMALLEST = 1 << fp.FRAC_BITS  # 2^-126, the smallest positive float
HUGE = fp.from_float(2.0 ** 127)


def encode(values):
    return [int(fp.from_float(v)) for v in values]


def spread(mask, values, outside=None):
    """Eight encodings: values in order on the antennas of the mask, `outside` (or 1.0) elsewhere."""
    limits = list(ONES if outside is None else outside)
    for value, p in zip(values, model.active_antennas(mask)):
        limits[p] = value
    return limits


# JOBS ON THE SAME REPORTS


def limited(case, plan, tag, limits, record=True, **changes):
    return rerun(case, plan, tag, record, limit=True, ant_limit=list(limits), **changes)


def row_power(plan):
    """p(a) of every group and active row as floats: r(a) of the step with every limit 1.0."""
    job = model.Job(**dict(plan.job.__dict__, limit=True, ant_limit=list(ONES)))
    _, r, _, _ = limit_step(job, plan.result.detail)
    return fp.to_float(r)[:, :job.nt]


def giving_rows(plan):
    """Active row whose r(a) is m, in every group."""
    _, r, _, _ = limit_step(plan.job, plan.result.detail)
    return r.argmax(axis=-1)


def same_words(first, second):
    return (first.result.words == second.result.words).all()


def tight_limits(plan, others=64.0):
    """One antenna just below its smallest row power over the groups, the others far above any row.

    The tight antenna is the one whose smallest row power is largest, so no group's word fades.
    Returns the limits and the active index of the tight antenna.
    """
    powers = row_power(plan)
    tight = int(powers.min(axis=0).argmax())
    floor = powers[:, tight].min()
    assert floor > 2.0 ** -10, "every antenna has a group with a tiny row"
    values = [others] * plan.job.nt
    values[tight] = 0.9 * floor
    return spread(plan.job.ant_mask, encode(values)), tight


def share_limits(plan, unlimited=0.5, factors=None):
    """Limits at the quantile of each antenna's row powers that leaves about the given share of groups
    unlimited when the rows are independent, each times its factor."""
    powers = row_power(plan)
    nt = plan.job.nt
    factors = [1.0] * nt if factors is None else factors
    share = unlimited ** (1.0 / nt)
    values = [float(np.quantile(powers[:, a], share)) * factors[a] for a in range(nt)]
    return spread(plan.job.ant_mask, encode(values))


def check_interpolated(plan, entries, nfft):
    """Every interpolated weight of the map on the plan's words within the looser bound."""
    job = plan.job
    result = plan.result
    if result.overflow:
        return 0
    _, _, _, flushed = limit_step(job, result.detail)
    occupied, group, alpha = model.tmap_fields(np.asarray(entries[:nfft], dtype=np.int64))
    live = occupied & (group < job.ngroups)
    weights = model.tone_weights(result.words, group, alpha, live, job.ngroups)
    powers = row_powers(weights)
    ahead = np.minimum(group + 1, job.ngroups - 1)
    checked = 0
    for a, p in enumerate(model.active_antennas(job.ant_mask)):
        held = live & ~flushed[np.where(live, group, 0), a] & ~flushed[np.where(live, ahead, 0), a]
        bound = row_bound(fp.to_float(job.ant_limit[p]), job.k, interpolated=True)
        assert (np.sqrt(powers[held, p]) <= bound).all(), "interpolated row %d above its bound" % a
        checked += int(held.sum())
    return checked


# LIMITS THAT NEVER BIND


def never_case(seed):
    case = Case("limit_never_binds", seed, "c_limit_group_unlimited: limited jobs whose limits no group "
                "reaches, per-stream with every limit above the largest row of its antenna, Frobenius at "
                "unit gain with the reset limits of 1.0, and limits 1% above the largest row, so m is just "
                "below 1.0: RESULT_LIMITED is 0 and every word equals that of the same job without the limit "
                "bit, which also runs", [])
    base = case.add_job(0x11, [2, 1, 1], 8, 256, 16, 0, "iid", record=False)
    powers = row_power(base)
    above = [2.0 ** np.ceil(np.log2(x)) * (1 + case.rng.random()) for x in powers.max(axis=0)]
    loose = limited(case, base, 0x12, spread(0xFF, encode(above)))
    plain = rerun(case, base, 0x13)
    assert loose.result.limited == 0 and same_words(loose, plain)

    frobenius = case.add_job(0x14, [1, 2], 6, 256, 16, 1, "correlated", frobenius=True, ant_mask=0x3E,
                             record=False)
    reset_limits = limited(case, frobenius, 0x15, ONES)
    frobenius = rerun(case, frobenius, 0x16)
    assert reset_limits.result.limited == 0 and same_words(reset_limits, frobenius)

    near = [1.01 * x for x in powers.max(axis=0)]
    close = limited(case, base, 0x17, spread(0xFF, encode(near)))
    m = fp.to_float(close.result.detail.m)
    assert close.result.limited == 0 and same_words(close, plain) and m.max() > 0.98 and m.max() <= 1.0

    setup(case, [base, frobenius])
    for n, plan in enumerate([loose, plain, reset_limits, frobenius, close]):
        run_and_commit(case, plan, "job%d" % n)
    finish(case)
    return case


# ONE TIGHT ANTENNA


TIGHT_MODES = [
    # streams, mask, options, groups
    ([1], 0xFF, dict(su=True, gain=1.25), 64),
    ([1], 0xFF, dict(), 64),
    ([1, 1], 0x3F, dict(channel="correlated"), 48),
    ([2, 2], 0xF6, dict(lam=2.0 ** -8), 32),
    ([1] * 8, 0xFF, dict(), 24),
]


def tight_case(seed):
    case = Case("limit_tight_antenna", seed, "cg_limit.ring, c_limit_su, c_limit_group_limited: one antenna "
                "limited just below its smallest row power and the others far above every row, at K = 1 (SU, "
                "and one stream on eight antennas), 2, 4 and 8, so that every group is limited and its m comes "
                "from its own rows of the tight antenna: RESULT_LIMITED equals Ngroups, that row ends at its "
                "limit within the bounds, and the words are exact", [20])
    plans = []
    for n, (streams, mask, options, groups) in enumerate(TIGHT_MODES):
        options = dict(options)
        channel = options.pop("channel", "iid")
        base = case.add_job(0x20 + n, streams, groups, 256, 4, n % 4, channel, ant_mask=mask, record=False,
                            **options)
        limits, tight = tight_limits(base)
        plan = limited(case, base, 0x30 + n, limits)
        assert plan.result.limited == groups
        assert (giving_rows(plan) == tight).all()
        plans.append(plan)

    setup(case, plans[:4])
    for n, plan in enumerate(plans):
        if n == 4:
            case.program_tone_map(plan.job.slot, standard_map(case, 256, plan.job.ngroups), 256)
        run_and_commit(case, plan, "job%d" % n)
    finish(case)
    return case


# LIMITS BY PHYSICAL ANTENNA


def sparse_case(seed):
    case = Case("limit_sparse_mask", seed, "c_limit_zero_outside_mask: mask 0xA5 with a different limit on "
                "each of its four chains, so that about half the groups are limited, and a zero, a negative, "
                "the smallest and the largest float on the four chains outside it; limits are taken by physical "
                "antenna, so the words differ from those of the same limits taken by active index, and several "
                "antennas give m over the groups; words exact", [])
    mask = 0xA5
    base = case.add_job(0x41, [2, 1], 24, 256, 16, 0, "unitary", ant_mask=mask, record=False)
    limits = share_limits(base, factors=[0.9, 1.1, 1.0, 1.2])
    for p, value in zip((1, 3, 4, 6), (0, SIGN | fp.FP_ONE, SMALLEST, fp.FP_MAX)):
        limits[p] = value
    plan = limited(case, base, 0x42, limits)
    assert 0 < plan.result.limited < base.job.ngroups
    rows = giving_rows(plan)[plan.result.detail.limited]
    assert len(set(rows.tolist())) >= 2

    # the words of a design that took the limit of active row a from JOB_ANT_LIMIT(a), with 1.0 in
    # place of the limits there that are not positive
    by_index = list(limits)
    for a, p in enumerate(model.active_antennas(mask)):
        positive = not limits[a] & SIGN and limits[a] >> fp.FRAC_BITS != 0
        by_index[p] = limits[a] if positive else fp.FP_ONE
    assert not same_words(limited(case, base, 0x43, by_index, record=False), plan)

    unlimited = rerun(case, base, 0x45)
    assert not same_words(unlimited, plan)
    setup(case, [base])
    run_and_commit(case, plan, "limited")
    run_and_commit(case, unlimited, "plain")
    finish(case)
    return case


# SINGULAR GROUPS, MMSE AND FROBENIUS


def modes_case(seed):
    case = Case("limit_singular_mmse", seed, "c_limit_frobenius, c_limit_mmse: limited jobs "
                "with groups flagged singular (identical users, lambda 0), an MMSE job with Frobenius "
                "normalization and an MMSE job per stream, each with limits that bind in some groups and not "
                "in others; flagged groups are limited like any other, and words and results are exact", [])
    singular = case.add_job(0x51, [1, 1, 2], 12, 256, 16, 0, "iid", ant_mask=0x3F, threshold=2.0 ** -10,
                            identical=[(2, 0, 1), (7, 0, 1), (9, 0, 1)], record=False)
    flagged = singular.result.detail.flagged
    assert flagged[[2, 7, 9]].all()
    # the largest row of flagged group 2 is brought just above its limit
    limits = share_limits(singular)
    powers = row_power(singular)
    row = int(powers[2].argmax())
    physical = model.active_antennas(0x3F)[row]
    limits[physical] = min(limits[physical], int(fp.from_float(0.95 * powers[2, row])))
    singular = limited(case, singular, 0x52, limits)
    detail = singular.result.detail
    assert (detail.limited & flagged).any() and (detail.limited & ~flagged).any()
    assert not detail.limited.all()

    plans = [singular]
    for n, frobenius in enumerate((True, False)):
        base = case.add_job(0x53 + 2 * n, [2, 1, 1, 2], 10, 256, 16, 1 + n, "correlated", lam=2.0 ** -2,
                            mmse=True, frobenius=frobenius, gain=1.25, record=False)
        plan = limited(case, base, 0x54 + 2 * n, share_limits(base))
        assert 0 < plan.result.limited < base.job.ngroups
        plans.append(plan)

    setup(case, plans)
    for n, plan in enumerate(plans):
        run_and_commit(case, plan, "job%d" % n)
    finish(case)
    return case


# THE BYPASS AT m = 1.0


def ratio_limit(power, target, span=256):
    """An encoding L near the power p (an encoding) with mul(p, recip(L)) equal to the target, or None."""
    candidates = np.arange(power - span, power + span + 1, dtype=np.int64)
    ratio, _ = fp.mul(np.full_like(candidates, power), fp.recip(candidates)[0])
    hits = candidates[ratio == target]
    return None if len(hits) == 0 else int(hits[0])


def boundary_case(seed):
    case = Case("limit_m_one", seed, "the bypass at m = 1.0: a limited job whose largest r(a) is exactly 1.0 "
                "in one group, which is not limited, so RESULT_LIMITED is 0 and the words equal the unlimited "
                "job's, then the same job with the limit giving the next float above 1.0 in that group, which "
                "is limited and scaled by rsqrt(m); words and results exact", [])
    base = case.add_job(0x61, [1, 2], 6, 256, 16, 0, "iid", ant_mask=0x1F, record=False)
    job = base.job
    _, r, _, _ = limit_step(model.Job(**dict(job.__dict__, limit=True, ant_limit=list(ONES))), base.result.detail)
    found = None
    for a in np.argsort(-r.max(axis=0)[:job.nt]):
        group = int(r[:, a].argmax())
        if (r[:, a] == r[group, a]).sum() > 1:
            continue
        power = int(r[group, a])
        exact = ratio_limit(power, fp.FP_ONE)
        above = ratio_limit(power, fp.FP_ONE + 1)
        if exact is not None and above is not None:
            found = int(a), group, exact, above
            break
    assert found is not None, "no limit gives m = 1.0 exactly"
    a, group, exact, above = found
    values = [HUGE] * job.nt
    values[a] = exact
    at_one = limited(case, base, 0x62, spread(job.ant_mask, values))
    values[a] = above
    past_one = limited(case, base, 0x63, spread(job.ant_mask, values))
    plain = rerun(case, base, 0x64)
    assert at_one.result.detail.m[group] == fp.FP_ONE and at_one.result.limited == 0
    assert same_words(at_one, plain)
    assert past_one.result.detail.m[group] == fp.FP_ONE + 1 and past_one.result.limited == 1
    assert past_one.result.detail.limited[group]

    setup(case, [base])
    for n, plan in enumerate([at_one, past_one, plain]):
        run_and_commit(case, plan, "job%d" % n)
    finish(case)
    return case


# DISPATCH CHECKS OF THE LIMITS


def checks_case(seed):
    case = Case("limit_bad_mode", seed, "cg_limit.refusal, c_limit_zero_outside_mask: limited jobs with a "
                "negative limit, a zero limit, and limits of zero exponent (with and without the sign) on an "
                "antenna of the mask end BAD_MODE 9 cycles after the doorbell with no grant; the same limits "
                "with the limit bit clear, and zero and negative limits only outside the mask (0x0F, limits 4 "
                "to 7 at zero or below) with the bit set, run OK with the float-overflow bit clear and exact "
                "words; JOB_ANT_LIMIT reads back as written", [21], use_cases=[5])
    first = case.add_job(0x71, [1, 1], 6, 256, 16, 0, "iid", ant_mask=0x66, limit=True,
                         ant_limit=spread(0x66, encode([0.3, 0.2, 0.25, 0.4])))
    base = case.add_job(0x72, [2, 1], 5, 256, 16, 1, "correlated", ant_mask=0xFF, record=False)
    bad = [(2, SIGN | fp.FP_ONE), (5, 0), (7, 0x00ABCD), (0, SIGN | 0x001234)]
    failing = []
    for n, (p, value) in enumerate(bad):
        limits = encode([0.5] * 8)
        limits[p] = value
        failing.append(variant(base, 0x80 + n, limit=True, ant_limit=limits))
    clear = rerun(case, base, 0x73, ant_limit=[SIGN | fp.FP_ONE, 0, 0x00ABCD, SIGN | 0x001234] * 2)
    plain = rerun(case, base, 0x74, record=False)
    assert same_words(clear, plain)

    outside = case.add_job(0x75, [1, 2], 5, 256, 16, 2, "unitary", ant_mask=0x0F, record=False)
    limits = spread(0x0F, encode([0.2, 0.3, 0.25, 0.35]), [fp.FP_ONE] * 4 + [0] * 4)
    outside = limited(case, outside, 0x76, limits)
    assert not outside.result.overflow and outside.result.limited > 0

    setup(case, [first, base, outside])
    run_and_commit(case, first, "first")
    for plan in failing:
        case.failed_check(plan, model.JOB_BAD_MODE)
    for p in range(model.NANT):
        case.read(register_limit(p), case.staged_limits[p])
    case.status_fields(queue=0, busy=0, results=0, owed=0)
    run_and_commit(case, clear, "clear")
    run_and_commit(case, outside, "outside")
    finish(case)
    return case


# FLOAT OVERFLOW OF THE STEP


def overflow_clear_case(seed):
    case = Case("limit_overflow_clear", seed, "limited jobs that raise nothing from the step: limits of 2^127 "
                "and the largest float, whose reciprocals are +0, so m = +0 in every group; a zero gain, so "
                "every scale and m are +0; both with the float-overflow bit clear, RESULT_LIMITED 0 and "
                "words equal to the unlimited job's", [21])
    base = case.add_job(0x91, [2, 2], 6, 256, 16, 0, "iid", ant_mask=0xF0, record=False)
    huge = limited(case, base, 0x92, spread(0xF0, [HUGE, fp.FP_MAX, HUGE, fp.FP_MAX]))
    assert (huge.result.detail.m == 0).all()
    plain = rerun(case, base, 0x93, record=False)
    assert same_words(huge, plain) and not huge.result.overflow and huge.result.limited == 0
    silent = limited(case, base, 0x94, spread(0xF0, encode([0.01] * 4)), gain=0)
    assert (silent.result.detail.m == 0).all() and not silent.result.overflow
    assert silent.result.limited == 0 and not silent.result.words.any()

    setup(case, [base])
    run_and_commit(case, huge, "huge")
    run_and_commit(case, silent, "silent")
    finish(case)
    return case


def overflow_ratio_case(seed):
    case = Case("limit_overflow_r", seed, "c_limit_overflow: the smallest positive limit, 2^-126, on one "
                "antenna of SU jobs at gains of 2, 3 and 4, so that r = p(a) R overflows in the groups whose "
                "row on that antenna passes the float range: the float-overflow bit as the model predicts, set "
                "at gain 4 and clear at gain 2, from r alone; every group limited, words exact", [23])
    base = case.add_job(0xA1, [2], 8, 256, 16, 0, "iid", ant_mask=0x3C, su=True, record=False)
    plans = []
    for n, gain in enumerate((2.0, 3.0, 4.0)):
        limits = spread(0x3C, [SMALLEST, fp.FP_ONE, fp.FP_ONE, fp.FP_ONE])
        plan = limited(case, base, 0xA2 + n, limits, gain=int(fp.from_float(gain)))
        operations = plan.result.detail.operations
        raised = [name for name, flags in operations.items() if np.asarray(flags).any()]
        assert raised in ([], ["limit_ratio"]), raised
        assert plan.result.limited == base.job.ngroups
        plans.append(plan)
    assert not plans[0].result.overflow and plans[2].result.overflow

    setup(case, [base])
    for n, plan in enumerate(plans):
        run_and_commit(case, plan, "job%d" % n)
    finish(case)
    return case


# INTERPOLATED TONES


def run_interpolated(case, plans, maps):
    """Firmware of the interpolation cases: every map programmed first, then each job run and its
    bank committed for a probe PPDU and a random one, all on 256 tones."""
    case.preamble()
    case.program_layouts()
    for plan, entries in zip(plans, maps):
        case.program_tone_map(plan.job.slot, entries, 256)
    for n, plan in enumerate(plans):
        case.run_job(plan)
        case.signal("job%d_done" % n, "fw")
        commit(case, plan, "job%d_done" % n, "probe%d" % n)
        case.wait("probe%d" % n, "fw")
        case.signal("random%d" % n, "fw")
        commit(case, plan, "random%d" % n, "job%d_used" % n, case.random_symbols(256, 2))
        case.wait("job%d_used" % n, "fw")
    finish(case)


def interp_case(seed):
    case = Case("limit_interp", seed, "c_limit_interp: limited jobs on banks read through maps with random and "
                "positional alpha: every interpolated weight of the map meets the looser bound of interpolated "
                "tones, and probe and random PPDUs are exact", [22])
    plans = []
    maps = []
    for n, (streams, mask, kind) in enumerate((([1, 1, 1], 0x7F, "random"), ([4], 0xFF, "positional"))):
        base = case.add_job(0xB1 + n, streams, 16, 256, 16, n, "correlated", ant_mask=mask, record=False)
        plan = limited(case, base, 0xB3 + n, share_limits(base))
        assert 0 < plan.result.limited < base.job.ngroups
        entries = with_alpha(standard_map(case, 256, 16), 256, 16, case.rng, kind)
        assert check_interpolated(plan, entries, 256) > 0
        plans.append(plan)
        maps.append(entries)

    run_interpolated(case, plans, maps)
    return case


# JOBS ALTERNATING ON THE TWO BANKS


def alternate_case(seed):
    case = Case("limit_alternate_banks", seed, "jobs alternating limited and unlimited on the two banks, on the "
                "same reports with other limits and on reports of another K and mask, so that no job takes the "
                "limits or the limit bit of the job before; words and results exact", [])
    four = case.add_job(0xC1, [2, 2], 10, 256, 16, 0, "iid", ant_mask=0xFF, record=False)
    two = case.add_job(0xC2, [1, 1], 10, 256, 16, 1, "correlated", ant_mask=0x5A, record=False)
    plans = []
    for base, tag in ((four, 0xC3), (two, 0xC5)):
        powers = row_power(base)
        low = [float(np.quantile(powers[:, a], 0.3)) for a in range(base.job.nt)]
        high = [float(np.quantile(powers[:, a], 0.8)) for a in range(base.job.nt)]
        tight = limited(case, base, tag, spread(base.job.ant_mask, encode(low)))
        loose = limited(case, base, tag + 1, spread(base.job.ant_mask, encode(high)))
        plans.append((tight, loose, rerun(case, base, tag + 8)))
    (four_tight, four_loose, four_plain), (two_tight, two_loose, two_plain) = plans
    for tight, loose, plain in plans:
        assert not same_words(tight, plain) and not same_words(loose, plain) and not same_words(tight, loose)
    again = rerun(case, four, 0xCF, limit=True, ant_limit=four_tight.job.ant_limit)
    order = [four_tight, four_plain, two_tight, four_loose, two_plain, two_loose, again]

    setup(case, [four, two])
    for n, plan in enumerate(order):
        run_and_commit(case, plan, "job%d" % n)
    finish(case)
    return case


# ABORT, ERROR AND RESET IN A LIMITED JOB


def write_cycle(job, group):
    """Cycles from the doorbell access to the write of the group's word."""
    return model.job_time(job.k, group + 1, frame=job.frame) - model.T_DONE


def reset_while_writing(case, plan, group):
    """Stages and starts the plan's job, resets the block while it writes the word of the group,
    and reads the register reset values once the reset has settled."""
    case.stage(plan)
    case.fw("doorbell")
    case.grant(plan)
    case.fw("idle %d" % write_cycle(plan.job, group))
    case.fw("reset 3")
    case.signal("reset_out", "fw")
    case.wait("reset_out", "tones", reset=True)
    case.signal("reset_settled", "tones")
    case.wait("reset_settled", "fw")
    case.read(REG_ID, ID_VALUE)
    reset_values(case, tones_running=False)


def recovery_case(seed):
    case = Case("limit_recovery", seed, "c_limit_abort: an abort in the middle of the word writes of a limited "
                "job, which ends ABORTED with RESULT_LIMITED counting its limited words written before the "
                "abort; SLVERR in the middle of a limited job; and a reset during a limited job, after which "
                "every JOB_ANT_LIMIT reads 1.0; each followed by a limited job with exact words and results",
                [], use_cases=[5])
    first = case.add_job(0xD1, [1, 1], 6, 256, 16, 0, "iid", ant_mask=0x0F, record=False)
    first = limited(case, first, 0xD2, tight_limits(first)[0])
    running = []
    for n in range(3):
        base = case.add_job(0xD3 + n, [2, 1, 1], 24, 256, 16, 1, "iid", record=False)
        running.append(limited(case, base, 0xE3 + n, tight_limits(base)[0], record=False))
    following = []
    for n in range(3):
        base = case.add_job(0xD6 + n, [1, 2], 5, 256, 16, 2, "correlated", ant_mask=0xE3, record=False)
        powers = row_power(base)
        values = [float(np.median(powers[:, a])) for a in range(base.job.nt)]
        following.append(limited(case, base, 0xE6 + n, spread(0xE3, encode(values))))
    aborted, failing, reset = running
    setup(case, [first, following[0]])
    run_and_commit(case, first, "first")

    # abort half a period after the write of group 10, so groups 0 to 10 are written
    job = aborted.job
    cycle = write_cycle(job, 10) + job.period // 2
    case.stage(aborted)
    case.fw("doorbell")
    case.grant(aborted)
    case.fw("idle %d" % (cycle - 1 - APB_SETUP_CYCLES))
    case.write(REG_CTRL, CTRL_ABORT)
    span = cycle + model.ERR_LAT + model.PUSH_TO_IRQ
    written = int(aborted.result.detail.limited[:11].sum())
    assert written == 11
    case.error_result(aborted, model.JOB_ABORTED, span + 20, span, bank=aborted.bank, singular=None,
                      overflow=None, weight_sat=None, cycles_dispatch=span - model.T_GRANT, limited=written)
    case.fw("idle 300")
    case.status_fields(queue=0, busy=0, results=0, owed=0)
    run_and_commit(case, following[0], "after_abort")

    # SLVERR on a beat of user 1 that group 12 needs
    layout = case.layouts[failing.job.users[1].layout]
    needed = case.error_beat(failing, 1, layout.header_bits + 12 * layout.group_bits, 2)
    case.stage(failing)
    case.fw("doorbell")
    case.grant(failing)
    case.error_result(failing, model.JOB_AXI_ERROR, model.error_bound(failing.job.k, needed), bank=failing.bank,
                      singular=None, overflow=None, weight_sat=None, limited=None)
    case.fw("idle 300")
    case.status_fields(queue=0, busy=0, results=0, owed=0)
    run_and_commit(case, following[1], "after_error")

    # reset while the words are written
    reset_while_writing(case, reset, 8)
    for p in range(model.NANT):
        case.read(register_limit(p), fp.FP_ONE)
    case.write(REG_IRQ_ENABLE, 1)
    case.program_layouts(registers_only=True)
    case.program_tone_map(following[2].job.slot, standard_map(case, 256, following[2].job.ngroups), 256)
    run_and_commit(case, following[2], "after_reset")
    finish(case)
    return case


# RANDOM LIMITED JOBS


def random_limits(rng, plan):
    """Limits around each antenna's row powers, so some groups are limited and some not, and random
    values outside the mask, zero and negative ones among them."""
    nt = plan.job.nt
    limits = share_limits(plan, factors=[2.0 ** rng.uniform(-1.0, 1.0) for _ in range(nt)])
    outside = [int(rng.choice([fp.FP_ONE, 0, SIGN | fp.FP_ONE, SMALLEST, fp.FP_MAX,
                                int(fp.from_float(float(rng.uniform(0.1, 4.0))))])) for _ in range(model.NANT)]
    return [limits[p] if (plan.job.ant_mask >> p) & 1 else outside[p] for p in range(model.NANT)]


def random_case(seed, count=16):
    case = Case("limit_random_%d" % count, seed, "cg_limit.ring, c_limit_group_limited, c_limit_group_unlimited: "
                "%d jobs of random mode, three in four limited, with limits around each antenna's row powers and "
                "random values outside the mask, SU, Frobenius, MMSE and fixed lambda mixed, half of them read "
                "through maps with random alpha, each committed in turn on the two banks: results, job times "
                "and words exact, every word and interpolated weight within its bound" % count, [20, 22])
    rng = case.rng
    plans = []
    for n in range(count):
        su = rng.integers(0, 8) == 0
        ncs, options = random_mode(rng, su=su)
        channel = options.pop("channel")
        nfft = int(rng.choice([256, 512]))
        ngroups = int(rng.integers(4, 33))
        case.layouts = [None] * model.NLAYOUT
        case.layout_keys = {}
        mmse = not su and rng.integers(0, 4) == 0
        if mmse:
            options["lam"] = 2.0 ** -3
        base = case.add_job(n + 1, ncs, ngroups, nfft, 16, 0, channel, mmse=mmse, record=False, **options)
        if rng.integers(0, 4) < 3:
            plan = limited(case, base, n + 1, random_limits(rng, base))
        else:
            plan = rerun(case, base, n + 1)
        plan.layouts = list(case.layouts)
        kind = str(rng.choice(["plain", "random"]))
        plan.entries = with_alpha(standard_map(case, nfft, ngroups), nfft, ngroups, rng, kind)
        if plan.job.limit:
            check_interpolated(plan, plan.entries, nfft)
        plans.append(plan)
    assert sum(p.result.limited for p in plans) > 0
    assert any(p.job.limit and p.result.limited < p.job.ngroups for p in plans)
    case.preamble()

    for n, plan in enumerate(plans):
        job = plan.job
        locked = model.locked_slots(case.table)
        job.slot = int(rng.choice([s for s in range(model.NSLOT) if s not in locked]))
        nfft = model.nfft_tones(job.nfft_code)
        case.program_layouts(plan.layouts)
        case.program_tone_map(job.slot, plan.entries, nfft)
        run_and_commit(case, plan, "job%d" % n)
    finish(case)
    return case


# WORST MODE


def worst_case(seed):
    case = Case("limit_u8s1_g1024", seed, "the worst mode limited: eight one-stream users on eight antennas "
                "with 1,024 groups and limits at the quantile of each antenna's row powers that leaves about half "
                "the groups unlimited: the job time equals the formula, and RESULT_LIMITED and the words are exact",
                [20], use_cases=[2])
    base = case.add_job(0xF1, [1] * 8, model.MAX_GROUPS, 4096, 4, 0, "iid", record=False)
    plan = limited(case, base, 0xF2, share_limits(base))
    assert 0 < plan.result.limited < model.MAX_GROUPS
    setup(case, [plan])
    run_and_commit(case, plan, "job")
    finish(case)
    return case


def cases():
    return {
        "limit_never_binds": never_case,
        "limit_tight_antenna": tight_case,
        "limit_sparse_mask": sparse_case,
        "limit_singular_mmse": modes_case,
        "limit_m_one": boundary_case,
        "limit_bad_mode": checks_case,
        "limit_overflow_clear": overflow_clear_case,
        "limit_overflow_r": overflow_ratio_case,
        "limit_interp": interp_case,
        "limit_alternate_banks": alternate_case,
        "limit_recovery": recovery_case,
        "limit_random_16": random_case,
        "limit_u8s1_g1024": worst_case,
    }
