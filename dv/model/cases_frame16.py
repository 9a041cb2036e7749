import numpy as np

import czf_channel as ch
import czf_float as fp
import czf_model as model
from cases_limit import (
    encode, giving_rows, limited, reset_while_writing, row_power, run_interpolated, spread, tight_limits, write_cycle)
from cases_mmse import finish, run_and_commit
from cases_ppdu import TXV_LEAD, Ppdu, run_train
from cases_recovery import active_ppdu, commit, finish_case, setup, variant
from cases_sel import (
    begin, check_argmax, drops, floored, iid_vs, new_job, new_table, place, predict, run_sel, search)
from make_case import (
    APB_SETUP_CYCLES, CTRL_ABORT, DRAIN, FAULT_WEIGHT_SAT, REG_CTRL, REG_FAULT, REG_IRQ_ENABLE, REG_IRQ_STATUS,
    REPORT_BASE, REPORT_REGION, RESP_SLVERR, Case, Mode, job_cycles, job_case, standard_map, with_alpha)

WIDE = model.NLANE + 1  # fewest antennas of a job at F = 16
ALL = 0xFFFF
HALF = 8  # first antenna of the upper half
IRQ_FAULT = 1 << 1


# SHARED STEPS


def require_frame16():
    """The cases run jobs of more than eight antennas, which the block refuses while SOUND_ANT_MAX is 8."""
    assert model.SOUND_ANT_MAX == model.NANT, "jobs of more than eight antennas are still refused"
    assert hasattr(model, "job_frame"), "the model has no frame"


def describe(case, text):
    case.description = text
    return case


def wide(plan):
    """The plan's job runs at F = 16, with P = 16K."""
    job = plan.job
    assert job.nt >= WIDE and job.frame == model.FRAME_WIDE and job.period == 16 * job.k
    return plan


def field_pairs(case, users):
    return sum(-(-case.layouts[u.layout].num_fields // 2) for u in users)


def wide_job_case(name, mode, ngroups, seed, text):
    require_frame16()
    assert bin(mode.ant_mask).count("1") >= WIDE
    case = job_case(name, mode, ngroups, seed, findings=())
    assert case.table.meta[1].ant_mask == mode.ant_mask
    return describe(case, text)


# JOBS OF ONE MODE


def nt9_case(seed):
    mode = Mode([1, 2], ([1], [2]), "iid", {}, ant_mask=0x8F0F)
    return wide_job_case("f16_nt9", mode, 20, seed, "c_f16_nt9: a job of nine antennas (mask 0x8F0F, JOB_ANT_HI "
                         "0x8F), so beat 1 holds one row, with a one-stream and a two-stream user and 20 groups: "
                         "P = 48, the job time equals the formula at F = 16, and probe, random and subset PPDUs "
                         "are exact on all 16 outputs")


def one_stream_case(seed):
    mode = Mode([1], ([0], [1]), "correlated", {}, ant_mask=ALL)
    return wide_job_case("f16_u1s1_g64", mode, 64, seed, "c_f16_nt16: one stream on 16 antennas with 64 groups "
                         "of correlated channels: P = 16, the job time equals the formula, and the PPDUs are "
                         "exact")


def two_users_case(seed):
    mode = Mode([4, 4], ([1], [4]), "correlated", {"lam": 2.0 ** -8, "frobenius": True}, ant_mask=ALL)
    return wide_job_case("f16_u2s4", mode, 40, seed, "c_f16_nt16: two four-stream users on 16 antennas with "
                         "Frobenius normalization, lambda 2^-8 and 40 groups, 216 angles a group: P = 128, the "
                         "job time equals the formula and the PPDUs are exact")


def su_case(seed):
    mode = Mode([3], ([0], [3]), "iid", {"su": True, "gain": 1.25}, ant_mask=0xEFF7)
    return wide_job_case("f16_su", mode, 50, seed, "c_f16_su: SU with three streams on 14 antennas (mask "
                         "0xEFF7) at gain 1.25 with 50 groups: the job time equals the formula and the PPDUs "
                         "are exact")


# DESCRIPTOR ROWS 8 TO 15


def row_tag(entry):
    kind, _, row, col = model.entry_fields(entry)
    return kind, row, col


def clear_row_bit3(regs):
    """The layout with bit 3 of every row cleared, as a decoder that keeps three row bits reads it."""
    entries = []
    for value in regs.entries:
        kind, width, row, col = model.entry_fields(value)
        entries.append(value if kind == ch.FIELD_SKIP else model.entry_word(kind, width, row & 7, col))
    return model.LayoutRegs(entries, regs.header_bits, regs.group_bits, regs.snr_pos, regs.snr_mode)


def rows_case(seed):
    require_frame16()
    case = Case("f16_desc_rows", seed, "c_f16_nt16: a four-stream and a two-stream user on 16 antennas whose "
                "layouts hold phi(14,3), psi(15,3), psi(15,1) and every other row of 8 to 15, 162 angles a "
                "group: weights and job time exact; the model gives other words when bit 3 of the rows is "
                "dropped", [])
    plan = wide(case.add_job(0x21, [4, 2], 24, 256, 16, 0, "iid", ant_mask=ALL))
    job = plan.job
    named = set()
    for u in job.users:
        named |= {row_tag(e) for e in case.layouts[u.layout].entries}
    assert (ch.FIELD_PHI, 14, 3) in named and (ch.FIELD_PSI, 15, 3) in named and (ch.FIELD_PSI, 15, 1) in named
    assert field_pairs(case, job.users) <= job.period

    misread = list(case.layouts)
    for u in job.users:
        misread[u.layout] = clear_row_bit3(case.layouts[u.layout])
    wrong = model.run_job(job, misread, case.memory)
    assert wrong.status != model.JOB_OK or not wrong.complete or (wrong.words != plan.result.words).any(), (
        "the rows' bit 3 does not change the words")

    setup(case, [plan])
    run_and_commit(case, plan, "job")
    finish(case)
    return case


# LIMITS THAT BIND IN EVERY GROUP


LIMIT_STREAMS = ([1, 2, 3], [2, 2, 1, 2], [1] * 8)  # K = 6, 7 and 8
LIMIT_GROUPS = 96


def limit_case(seed):
    require_frame16()
    case = Case("f16_limit_k678", seed, "c_f16_limit, c_limit_group_limited: limited jobs on 16 antennas at K "
                "= 6, 7 and 8 (P = 96, 112 and 128) with %d groups each, one antenna limited just below its "
                "smallest row power and the others far above every row, so the limit binds in every group: "
                "RESULT_LIMITED equals Ngroups, the words are exact and each job time equals the formula"
                % LIMIT_GROUPS, [])
    plans = []
    for n, streams in enumerate(LIMIT_STREAMS):
        base = wide(case.add_job(0x30 + n, streams, LIMIT_GROUPS, 1024, 8, n, "iid", ant_mask=ALL,
                                 record=False))
        limits, tight = tight_limits(base)
        plan = limited(case, base, 0x38 + n, limits)
        assert plan.job.k == 6 + n
        assert plan.result.limited == LIMIT_GROUPS
        assert (giving_rows(plan) == tight).all()
        plans.append(plan)

    setup(case, plans)
    for n, plan in enumerate(plans):
        run_and_commit(case, plan, "job%d" % n)
    finish(case)
    return case


# MMSE AND LIMITS WITH THE TIGHT ANTENNA IN THE UPPER HALF


UPPER_MODES = [
    # streams, mask, MMSE, groups, channel seed
    ([2, 1, 1], ALL, True, 32, 0x1601),
    ([1] * 8, 0x7FFE, False, 24, 0x1602),
]


def upper_case(seed):
    require_frame16()
    case = Case("f16_limit_upper", seed, "c_f16_limit, c_f16_mmse: a limited MMSE job of K = 4 on 16 antennas "
                "and a limited job of K = 8 on 14 antennas (mask 0x7FFE), on fixed channels, the tight limit "
                "on the antenna of the upper half whose smallest row power is largest, just below it, and the "
                "others far above every row: every group is limited through that antenna's row, RESULT_LIMITED "
                "equals Ngroups, and the words and job times are exact", [])
    plans = []
    for n, (streams, mask, mmse, groups, channel_seed) in enumerate(UPPER_MODES):
        options = dict(mmse=True, lam=2.0 ** -4) if mmse else {}
        base = wide(case.add_job(0x40 + n, streams, groups, 256, 4, n, "iid", ant_mask=mask, record=False,
                                 channel_rng=np.random.default_rng(channel_seed), **options))
        powers = row_power(base)
        upper = [a for a, p in enumerate(model.active_antennas(mask)) if p >= HALF]
        tight = max(upper, key=lambda a: powers[:, a].min())
        floor = powers[:, tight].min()
        assert floor > 2.0 ** -10, "every upper antenna has a group with a tiny row"
        values = [64.0] * base.job.nt
        values[tight] = 0.9 * floor
        plan = limited(case, base, 0x48 + n, spread(mask, encode(values)))
        assert plan.job.mmse == mmse
        assert plan.result.limited == groups
        assert (giving_rows(plan) == tight).all()
        plans.append(plan)

    setup(case, plans)
    for n, plan in enumerate(plans):
        run_and_commit(case, plan, "job%d" % n)
    finish(case)
    return case


# A SINGULAR GROUP


def singular_case(seed):
    require_frame16()
    case = Case("f16_singular", seed, "c_f16_nt16, c_group_singular: four one-stream users on 16 antennas with "
                "lambda 0, where users 0 and 2 share V in groups 3 and 40 and users 1 and 3 in group 17: exactly "
                "those groups are flagged singular and get the weights of the specification, and the job time "
                "and PPDUs are exact", [])
    same = [(3, 0, 2), (40, 0, 2), (17, 1, 3)]
    plan = wide(case.add_job(0x51, [1, 1, 1, 1], 48, 256, 4, 0, "iid", ant_mask=ALL, lam=0.0,
                             threshold=2.0 ** -10, identical=same))
    assert plan.result.singular == len(same)
    assert sorted(np.flatnonzero(plan.result.detail.flagged)) == [3, 17, 40]
    setup(case, [plan])
    run_and_commit(case, plan, "job")
    finish(case)
    return case


# INTERPOLATION


def interp_case(seed):
    require_frame16()
    case = Case("f16_interp", seed, "c_f16_nt16, c_interp_even, c_interp_odd: jobs on 16 antennas and on 12 "
                "(mask 0x3FFC), read through maps with random and positional alpha: probe and random PPDUs are "
                "exact on all 16 outputs", [])
    plans = []
    maps = []
    for n, (streams, mask, kind) in enumerate((([1, 1, 1], ALL, "random"), ([2, 2], 0x3FFC, "positional"))):
        plan = wide(case.add_job(0x61 + n, streams, 16, 256, 16, n, "correlated", ant_mask=mask))
        maps.append(with_alpha(standard_map(case, 256, 16), 256, 16, case.rng, kind))
        plans.append(plan)
    run_interpolated(case, plans, maps)
    return case


# SELECTION


SEL_GROUPS = 8
SEL_SAMPLES = [1, 4, 7]
SHARED_GROUP = 4
FLOOR_CODES = [[100], [90], [0], [0], [0]]


def selection_case(seed):
    require_frame16()
    case = Case("f16_sel", seed, "c_f16_sel, c_sel_drop, c_sel_floor: selection jobs on 16 antennas: four "
                "one-stream candidates with exact twins, one twin dropped by the other; five one-stream "
                "candidates of which one equals another in one sample group only, both weighted first by their "
                "SNR codes, so that the second one's normalization gives q = +0; and four candidates of 2, 1, 3 and 2 streams on 12 antennas (mask 0xF7F1): choice, "
                "counts and job times exact", [])
    nt = model.NANT

    def twin_build():
        vs = iid_vs(case.rng, [1, 1, 1, 1], nt, SEL_GROUPS)
        vs[2] = vs[0].copy()
        table = new_table(place(case, vs, nt, shapes=[0, 1, 0, 1]), SEL_SAMPLES)
        return [predict(case, new_job(0x71, ALL, 4, 3), table)]

    def twin_dropped(plans):
        order = plans[0].result.order
        return (0 in order) != (2 in order) and any(c in (0, 2) for _, c, _ in drops(plans[0]))

    # SNR weighting puts the two candidates that share a group first, so the second one's residual
    # is normalized while others are still active
    def floor_build():
        vs = iid_vs(case.rng, [1] * 5, nt, SEL_GROUPS)
        vs[1][SHARED_GROUP] = vs[0][SHARED_GROUP]
        cands = place(case, vs, nt, shapes=[0, 0, 1, 2, 3], snr=True, snr_codes=FLOOR_CODES)
        return [predict(case, new_job(0x72, ALL, 5, 3, snr=True), new_table(cands, SEL_SAMPLES))]

    def floor_reached(plans):
        sample = SEL_SAMPLES.index(SHARED_GROUP)
        return any(sample in samples for _, _, samples in floored(plans[0]))

    twins = search(case, twin_build, twin_dropped)[0]
    floor = search(case, floor_build, floor_reached)[0]
    mixed_nt = 12
    vs = iid_vs(case.rng, [2, 1, 3, 2], mixed_nt, SEL_GROUPS)
    mixed = predict(case, new_job(0x73, 0xF7F1, 4, 3, u_limit=3), new_table(place(case, vs, mixed_nt),
                                                                              SEL_SAMPLES))
    assert bin(0xF7F1).count("1") == mixed_nt

    begin(case)
    for plan in (twins, floor, mixed):
        check_argmax(plan)
        run_sel(case, plan)
    finish(case)
    return case


# THE WORST JOB AGAINST THE FORMULA


def boundary_addresses():
    return [REPORT_BASE + (u + 1) * REPORT_REGION - (4 if u % 2 == 0 else 8) for u in range(8)]


def worst_case(seed):
    require_frame16()
    case = Case("f16_job_u8s1_g1024", seed, "c_f16_nt16: the worst job at F = 16, eight one-stream users on 16 "
                "antennas with 1,024 groups, and then the worst job at F = 8, the same users on antennas 0 to 7, "
                "both with every read at the 256-cycle limit and every report starting 4 or 8 bytes below a 4 "
                "KB boundary: each job time equals the formula (P = 128 and P = 64), and probe PPDUs are exact",
                [6])
    case.memory_options.append("latency 256 256")
    groups = model.MAX_GROUPS
    sixteen = wide(case.add_job(0x81, [1] * 8, groups, 4096, 4, 0, "iid", ant_mask=ALL,
                                addresses=boundary_addresses()))
    eight = case.add_job(0x82, [1] * 8, groups, 4096, 4, 1, "iid", ant_mask=0x00FF,
                         addresses=[a + 8 * REPORT_REGION for a in boundary_addresses()])
    assert eight.job.period == 64 and sixteen.job.period == 128
    # the figures of the specification's job-time section and of release 1.4
    assert job_cycles(sixteen.job) == 7 + 896 + 1023 * 128 + 1476 + 3 == 133326
    assert job_cycles(eight.job) == 67115
    setup(case, [sixteen, eight])
    run_and_commit(case, sixteen, "sixteen")
    run_and_commit(case, eight, "eight")
    finish(case)
    return case


# THE LAYOUT CHECK ON EITHER FRAME


SKIP = ch.Field(ch.FIELD_SKIP, 3)


def padded(nt, nc, fields):
    """The 802.11 angles of (nt, nc) followed by skip fields up to `fields` entries."""
    layout = ch.make_layout(nt, nc, ch.CODEBOOKS[1], header_bits=16, pad_bits=2)
    extra = fields - len(layout.fields)
    assert extra >= 0
    return ch.make_layout(nt, nc, ch.CODEBOOKS[1], header_bits=16, skip_after=[SKIP.width] * extra, pad_bits=2)


def bad_layout_case(seed):
    require_frame16()
    case = Case("f16_bad_layout", seed, "c_f16_nt16, cg_result.status: field pairs against P = F K. Two "
                "one-stream users on 16 antennas whose layouts hold 32 pairs run at P = 32 and are exact; the "
                "same job with its first user on a layout of 18 pairs (33 in all) is refused BAD_LAYOUT. That "
                "layout runs on antennas 0 to 7 beside a four-stream user at P = 40 with 40 pairs and is exact; "
                "a skip pair more on the four-stream user is refused BAD_LAYOUT", [])
    fits = padded(16, 1, 34)
    longer = padded(8, 1, 36)
    plain = padded(16, 1, 30)
    four = padded(8, 4, 44)
    plan16 = wide(case.add_job(0x91, [1, 1], 10, 256, 16, 0, "iid", ant_mask=ALL, layouts=[fits, plain]))
    assert field_pairs(case, plan16.job.users) == plan16.job.period == 32
    plan8 = case.add_job(0x92, [1, 4], 10, 256, 16, 1, "iid", ant_mask=0x00FF, layouts=[longer, four])
    assert field_pairs(case, plan8.job.users) == plan8.job.period == 40
    assert model.check_job(plan8.job, case.layouts) == model.JOB_OK

    # the refused jobs name the longer layouts in place of their users' own
    longer_index = plan8.job.users[0].layout
    four_more = padded(8, 4, 46)
    more_index = case.layout_index(four_more)
    first16 = plan16.job.users[0]
    users16 = [model.UserCfg(first16.address, first16.length, longer_index, 1)] + list(plan16.job.users[1:])
    refused16 = variant(plan16, 0x93, users=users16)
    assert field_pairs(case, users16) == 33
    second8 = plan8.job.users[1]
    users8 = list(plan8.job.users[:1]) + [model.UserCfg(second8.address, second8.length, more_index, 4)]
    refused8 = variant(plan8, 0x94, users=users8)
    assert field_pairs(case, users8) == 41

    setup(case, [plan16, plan8])
    run_and_commit(case, plan16, "sixteen")
    case.failed_check(refused16, model.JOB_BAD_LAYOUT)
    run_and_commit(case, plan8, "eight")
    case.failed_check(refused8, model.JOB_BAD_LAYOUT)
    finish(case)
    return case


# PPDUS THAT SWITCH FRAME


def switch_case(seed):
    require_frame16()
    case = Case("f16_ppdu_switch", seed, "c_f16_after_f8: a PPDU for the 16-antenna bank, then one for the "
                "8-antenna bank (mask 0x0F0F), then one for part of the 16-antenna job's users, each at the "
                "minimum gap: every tone of all 16 outputs is exact at its input cycle plus L", [], use_cases=[4])
    sixteen = wide(case.add_job(0xA1, [2, 1, 1], 12, 512, 16, 0, "iid", ant_mask=ALL))
    eight = case.add_job(0xA2, [1, 2], 10, 256, 16, 1, "correlated", ant_mask=0x0F0F)
    setup(case, [sixteen, eight])
    run_and_commit(case, eight, "eight")
    case.run_job(sixteen)
    case.signal("sixteen_done", "fw")

    case.wait("sixteen_done", "tones")
    part = model.TxVector(sixteen.bank, sixteen.job.nfft_code, ALL, [2, 0], [1, 2])
    ppdus = [Ppdu(sixteen, case.full_txv(sixteen), case.random_symbols(512, 1, 16384)),
             Ppdu(eight, case.full_txv(eight), case.random_symbols(256, 1, 16384)),
             Ppdu(sixteen, part, case.random_symbols(512, 1, 16384))]
    configs = run_train(case, ppdus, TXV_LEAD + 10, [0, 0])
    assert [c.bank for c in configs] == [sixteen.bank, eight.bank, sixteen.bank]
    case.idle(DRAIN)
    case.signal("tones_done", "tones")
    finish_case(case, "tones_done")
    return case


# ERRORS, ABORT AND RESET IN A JOB AT F = 16


def error_case(seed):
    require_frame16()
    case = Case("f16_err_slverr", seed, "c_f16_nt16, cg_result.status: SLVERR on a beat in the middle of a "
                "report of a 16-antenna job ends it with AXI_ERROR within the bound of its group at P = 16K, "
                "the shadow returns to EMPTY, a PPDU on the active bank (11 antennas) is exact, and the next job, "
                "on 15 antennas, is exact", [11], use_cases=[5])
    first = wide(case.add_job(0xB1, [1, 1], 8, 256, 16, 0, "iid", ant_mask=0x7F0F))
    failing = wide(case.add_job(0xB2, [2, 1, 1], 48, 256, 4, 1, "correlated", ant_mask=ALL, record=False))
    following = wide(case.add_job(0xB3, [2, 2], 6, 256, 16, 2, "unitary", ant_mask=0x7FFF))
    user = 1
    layout = case.layouts[failing.job.users[user].layout]
    bit = layout.header_bits + failing.job.ngroups // 2 * layout.group_bits
    needed = case.error_beat(failing, user, bit, RESP_SLVERR)
    bound = model.error_bound(failing.job.k, needed, frame=failing.job.frame)
    setup(case, [first, following])
    run_and_commit(case, first, "first")

    case.stage(failing)
    case.fw("doorbell")
    case.grant(failing)
    case.signal("failing_started", "fw")
    case.error_result(failing, model.JOB_AXI_ERROR, bound, bank=failing.bank, singular=None, overflow=None,
                      weight_sat=None)
    active_ppdu(case, first, "failing_started", "during_done")

    case.wait("during_done", "fw")
    case.fw("idle 300")
    case.status_fields(queue=0, busy=0, results=0, owed=0)
    run_and_commit(case, following, "following")
    finish(case)
    return case


ABORT_GROUP = 20  # the abort falls in the slot of this group


def abort_case(seed):
    require_frame16()
    case = Case("f16_abort", seed, "c_f16_nt16, cg_abort: CTRL.ABORT while a 16-antenna job of K = 8 writes its "
                "words ends it ABORTED 3 cycles after the write, the shadow returns to EMPTY and the active bank "
                "(10 antennas) is untouched; once no beat is owed, the next job, on 13 antennas, is exact", [11],
                use_cases=[5])
    first = wide(case.add_job(0xC1, [1, 2], 6, 256, 16, 0, "iid", ant_mask=0xF0F3))
    aborted = wide(case.add_job(0xC2, [1] * 8, 64, 256, 4, 1, "iid", ant_mask=ALL, record=False))
    following = wide(case.add_job(0xC3, [4], 5, 256, 16, 2, "correlated", ant_mask=0xFFF8))
    setup(case, [first, following])
    run_and_commit(case, first, "first")

    wait = write_cycle(aborted.job, ABORT_GROUP) - 1
    case.stage(aborted)
    case.fw("doorbell")
    case.grant(aborted)
    case.fw("idle %d" % wait)
    case.write(REG_CTRL, CTRL_ABORT)
    case.fw("wait_irq %d" % (model.ERR_LAT + model.PUSH_TO_IRQ + 1))
    span = 1 + wait + APB_SETUP_CYCLES + model.ERR_LAT + model.PUSH_TO_IRQ
    case.fw("expect_job_cycles %d" % span)
    case.job_error(aborted, model.JOB_ABORTED)
    case.result_read(aborted.job.tag, model.JOB_ABORTED, aborted.bank, singular=None, overflow=None,
                     weight_sat=None, cycles_doorbell=span, slot_delay=None, limited=None)
    case.clear_irq()
    case.fw("idle 300")
    case.status_fields(queue=0, busy=0, results=0, owed=0)
    case.signal("aborted", "fw")
    active_ppdu(case, first, "aborted", "after_done")
    case.wait("after_done", "fw")
    run_and_commit(case, following, "following")
    finish(case)
    return case


def reset_case(seed):
    require_frame16()
    case = Case("f16_reset_mid_job", seed, "c_f16_nt16, c_reset_mid_job: reset while a 16-antenna job of K = 6 "
                "writes its words: registers read their reset values, and then a job staged again is "
                "exact (14 antennas, mask 0xDFFB) and its bank serves a probe PPDU", [12], use_cases=[5])
    running = wide(case.add_job(0xD1, [2, 2, 2], 40, 256, 4, 0, "iid", ant_mask=ALL, record=False))
    following = wide(case.add_job(0xD2, [1, 1, 1], 12, 256, 16, 1, "correlated", ant_mask=0xDFFB))
    setup(case, [following])
    reset_while_writing(case, running, 10)
    case.write(REG_IRQ_ENABLE, 1)
    case.program_layouts(registers_only=True)
    run_and_commit(case, following, "following")
    finish(case)
    return case


# WEIGHT SATURATION


def weight_sat_case(seed, name, ant_mask, users, lam, gain, parts):
    """One group whose every weight part saturates, counted once each in RESULT_WEIGHT_SAT."""
    require_frame16()
    nt = bin(ant_mask).count("1")
    case = Case(name, seed, "c_weight_saturated: one group on %d antennas (mask 0x%04X) with %d single-stream "
                "users, lambda %g and JOB_GAIN 0x%07X: all %d parts of the word saturate, RESULT_WEIGHT_SAT reads "
                "%d, FAULT.WEIGHT_SAT and IRQ_STATUS.FAULT are set by the job, and a probe PPDU gives the "
                "saturated words" % (nt, ant_mask, users, lam, gain, parts, parts), [], use_cases=[3])
    plan = wide(case.add_job(0xE1, [1] * users, 1, 256, 16, 0, "iid", lam=lam, gain=float(fp.to_float(gain)),
                             ant_mask=ant_mask))
    assert plan.job.gain == gain
    assert plan.result.weight_sat == parts == 2 * nt * users
    setup(case, [plan])

    # nothing has saturated before the job
    case.read(REG_FAULT, 0)
    case.read(REG_IRQ_STATUS, 0, IRQ_FAULT)
    case.run_job(plan)
    case.read(REG_FAULT, case.faults)
    case.read(REG_IRQ_STATUS, IRQ_FAULT, IRQ_FAULT)
    case.write(REG_FAULT, 1 << FAULT_WEIGHT_SAT)
    case.write(REG_IRQ_STATUS, IRQ_FAULT)
    case.faults &= ~(1 << FAULT_WEIGHT_SAT)
    case.read(REG_FAULT, case.faults)
    case.read(REG_IRQ_STATUS, 0, IRQ_FAULT)
    case.signal("sat_done", "fw")
    commit(case, plan, "sat_done", "sat_used")
    case.wait("sat_used", "fw")
    finish(case)
    return case


def weight_sat_144_case(seed):
    return weight_sat_case(seed, "f16_weight_sat_144", 0x0FFF, 6, 0.01, int(fp.from_float(1000.0)), 144)


def weight_sat_256_case(seed):
    return weight_sat_case(seed, "f16_weight_sat_256", ALL, 8, 0.0, fp.FP_MAX, 256)


def cases():
    return {
        "f16_nt9": nt9_case,
        "f16_u1s1_g64": one_stream_case,
        "f16_u2s4": two_users_case,
        "f16_su": su_case,
        "f16_desc_rows": rows_case,
        "f16_limit_k678": limit_case,
        "f16_limit_upper": upper_case,
        "f16_singular": singular_case,
        "f16_interp": interp_case,
        "f16_sel": selection_case,
        "f16_job_u8s1_g1024": worst_case,
        "f16_bad_layout": bad_layout_case,
        "f16_ppdu_switch": switch_case,
        "f16_err_slverr": error_case,
        "f16_abort": abort_case,
        "f16_reset_mid_job": reset_case,
        "f16_weight_sat_144": weight_sat_144_case,
        "f16_weight_sat_256": weight_sat_256_case,
    }
