import numpy as np

import czf_channel as ch
import czf_float as fp
import czf_model as model
from cases_ppdu import random_mode
from cases_recovery import commit, setup, variant
from cases_reset import reset_values
from make_case import (
    APB_WRITE_CYCLES, CTRL_ABORT, DESC_WINDOW_BASE, descriptor_address, FAULT_SLOT_DELAY, ID_VALUE, REG_COUNT_SLOT_DELAY, REG_CTRL,
    REG_FAULT, REG_ID, REG_IRQ_ENABLE, REG_LAYOUT_BASE, REG_RESULT_INFO, REG_RESULT_SLOT_DELAY, REG_USER_BASE,
    REPORT_BASE, REPORT_REGION, RESP_SLVERR, Case, Plan, check_limit_step, standard_map)

SNR_NONE, SNR_USER, SNR_STREAM, SNR_INVALID = model.SNR_NONE, model.SNR_USER, model.SNR_STREAM, model.SNR_INVALID
CODE_MIN = model.SNR_CODE_MIN
CODE_MAX = model.SNR_CODE_MAX

# Held report beats are given this many cycles after the grant, inside the memory contract, in the
# header cases that place an abort, an error beat or a reset on the header step.
HOLD_AFTER_GRANT = 150

# From the specification (section Flow): group 0's slot in cycle s takes group 0 only when the beat
# that completes it arrived in cycle s - (T_HOLD + U + T_HDR) or earlier, for U users.
T_HOLD = 4
T_HDR = 4


def header_slot_window(users):
    return T_HOLD + users + T_HDR


# JOBS


def snr_layout(nt, nc, user, header_bits, position, mode):
    """The two layout shapes of make_case with a header of the given length and SNR fields."""
    if user % 2 == 0:
        return ch.make_layout(nt, nc, ch.CODEBOOKS[1], header_bits=header_bits, skip_after=[4] * min(nc, 2),
                              pad_bits=3, snr_pos=position, snr_mode=mode)
    return ch.make_layout(nt, nc, ch.CODEBOOKS[0], header_bits=header_bits, skip_before=[4], snr_pos=position,
                          snr_mode=mode)


def narrow_layout(nt, nc, header_bits, position, mode):
    """The shorter of the two shapes for every user, for reports whose beats a case places."""
    return ch.make_layout(nt, nc, ch.CODEBOOKS[0], header_bits=header_bits, skip_before=[4], snr_pos=position,
                          snr_mode=mode)


def snr_job(case, tag, ncs, snr, ngroups, nfft, slot, channel="iid", scale=2.0 ** -4, mmse=True, **options):
    """A job whose user u has a header of snr[u] = (bits, position, mode, codes).

    codes is one code in mode 1, one a stream in mode 2, and None for a layout whose codes are not read.
    """
    nt = bin(options.get("ant_mask", 0xFF)).count("1")
    layouts = [snr_layout(nt, nc, u, *snr[u][:3]) for u, nc in enumerate(ncs)]
    codes = [snr[u][3] for u in range(len(ncs))]
    return case.add_job(tag, ncs, ngroups, nfft, 16, slot, channel, lam=scale, mmse=mmse, snr_codes=codes,
                        layouts=layouts, **options)


def rerun(case, plan, tag, record=True, **changes):
    """The plan's job on the same reports with other fields, and the model's result, checked against
    the limit step. Its words are expected only when record is set."""
    fields = dict(plan.job.__dict__)
    fields.update(tag=tag, **changes)
    job = model.Job(**fields)
    result = model.run_job(job, case.layouts, case.memory)
    assert result.status == model.JOB_OK and result.complete
    check_limit_step(job, result)
    for group in range(job.ngroups if record else 0):
        case.weight_lines.append("%02x %03x %s" % (tag, group, model.word_hex(result.words[group])))
    return Plan(job, result)


def float_bits(value):
    return int(fp.from_float(value))


def rows_of(plan, user):
    first = sum(u.nc for u in plan.job.users[:user])
    return list(range(first, first + plan.job.users[user].nc))


def finish(case):
    case.counters()
    case.status(idle=True)


def run_and_commit(case, plan, name):
    """Firmware runs the job, then the tone thread commits its bank with a probe PPDU."""
    case.run_job(plan)
    case.signal(name + "_done", "fw")
    commit(case, plan, name + "_done", name + "_used")
    case.wait(name + "_used", "fw")


# SNR MODES AND CODES


def modes_case(seed):
    case = Case("mmse_snr_modes", seed, "cg_snr.mode, c_snr_user_shared, c_snr_stream_several, c_snr_code_min, "
                "c_snr_code_max: an MMSE job with one code for a two-stream user, three codes for a three-stream "
                "user, codes on the first and the last bits of their headers, an unaligned code and users at "
                "-10 dB and 53.75 dB; then two pairs of users with identical V in one group each, the pair at "
                "-10 dB not flagged and the pair at 53.75 dB flagged singular; weights exact", [])
    modes = snr_job(case, 0x31, [2, 3, 1, 2], [
        (16, 0, SNR_USER, [CODE_MIN]),
        (40, 16, SNR_STREAM, [CODE_MAX, 40, -20]),
        (8, 0, SNR_STREAM, [100]),
        (64, 37, SNR_USER, [-40]),
    ], 12, 256, 0, "iid", scale=2.0 ** -3)
    assert modes.result.codes == [CODE_MIN] * 2 + [CODE_MAX, 40, -20, 100] + [-40] * 2

    # users of one parity share a codebook, so identical V give identical rows of H
    low, high = 2, 5
    pairs = snr_job(case, 0x32, [1, 1, 1, 1], [
        (16, 0, SNR_USER, [CODE_MIN]),
        (24, 8, SNR_USER, [CODE_MAX]),
        (16, 8, SNR_STREAM, [CODE_MIN]),
        (24, 16, SNR_STREAM, [CODE_MAX]),
    ], 8, 256, 1, "iid", scale=2.0 ** -4, ant_mask=0x0F, threshold=2.0 ** -10,
        identical=[(low, 0, 2), (high, 1, 3)])
    flagged = pairs.result.detail.flagged
    assert not flagged[low] and flagged[high] and pairs.result.singular == 1

    setup(case, [modes, pairs])
    run_and_commit(case, modes, "modes")
    run_and_commit(case, pairs, "pairs")
    finish(case)
    return case


def range_case(seed):
    scale_high = 2.0 ** 127
    scale_low = 2.0 ** -110
    case = Case("mmse_lambda_range", seed, "c_lambda_saturated, c_lambda_flushed, c_result_overflow: codes -128 "
                "and 127 with JOB_LAMBDA 2^127, which saturates the conversion of the -128 rows and sets the "
                "float-overflow bit, then with 2^-110, which flushes the conversion of the 127 rows to zero, "
                "then a fixed job with JOB_LAMBDA at the largest float, which no conversion touches; weights "
                "and results exact", [])
    snr = [(16, 0, SNR_USER, [CODE_MIN]), (24, 8, SNR_STREAM, [CODE_MAX, CODE_MIN]), (8, 0, SNR_USER, [CODE_MAX])]
    high = snr_job(case, 0x41, [1, 2, 1], snr, 6, 256, 0, "correlated", scale=scale_high)
    low_rows = [0, 2]
    high_rows = [1, 3]
    assert high.result.overflow
    assert all(high.result.lambdas[k] == fp.FP_MAX for k in low_rows)
    assert all(0 < high.result.lambdas[k] < fp.FP_MAX for k in high_rows)

    low = rerun(case, high, 0x42, lam=float_bits(scale_low))
    assert all(low.result.lambdas[k] == 0 for k in high_rows)
    assert all(low.result.lambdas[k] != 0 for k in low_rows)

    largest = rerun(case, high, 0x43, lam=fp.FP_MAX, mmse=False)
    assert all(largest.result.lambdas == fp.FP_MAX)

    setup(case, [high])
    run_and_commit(case, high, "high")
    run_and_commit(case, low, "low")
    run_and_commit(case, largest, "largest")
    finish(case)
    return case


# JOBS ALTERNATING ON THE TWO BANKS


def alternate_case(seed):
    case = Case("mmse_alternate_banks", seed, "c_lambda_fixed_after_mmse, c_lambda_mmse_after_fixed: jobs "
                "alternating MMSE, fixed lambda and JOB_LAMBDA = 0 on the two banks, on the same reports and on "
                "others of another K; an MMSE job with JOB_LAMBDA = 0 writes exactly the words of a fixed job "
                "with lambda = 0, and no job takes the lambda of the job before", [19])
    six = case.add_job(0x51, [2, 1, 1, 2], 8, 256, 16, 0, "iid", lam=2.0 ** -2, mmse=True)
    fixed_zero = rerun(case, six, 0x52, mmse=False, lam=0)
    mmse_zero = rerun(case, six, 0x53, lam=0)
    assert (mmse_zero.result.words == fixed_zero.result.words).all()
    assert mmse_zero.result.overflow == fixed_zero.result.overflow
    assert mmse_zero.result.singular == fixed_zero.result.singular
    assert (six.result.words != fixed_zero.result.words).any()

    three_mmse = case.add_job(0x55, [1, 2], 8, 256, 16, 1, "correlated", lam=2.0 ** -1, ant_mask=0x3F, mmse=True)
    three = rerun(case, three_mmse, 0x54, mmse=False, lam=float_bits(2.0 ** -6))
    assert (three.result.words != three_mmse.result.words).any()
    six_fixed = rerun(case, six, 0x56, mmse=False, lam=float_bits(2.0 ** -2))
    assert (six_fixed.result.words != six.result.words).any()

    setup(case, [six, three_mmse])
    plans = [six, fixed_zero, mmse_zero, three, three_mmse, six_fixed]
    for n, plan in enumerate(plans):
        run_and_commit(case, plan, "job%d" % n)
    finish(case)
    return case


# DISPATCH CHECKS


def program_layout(case, index, regs):
    """Firmware step: layout registers and entries of one layout."""
    def step():
        case.layouts[index] = regs
        base = REG_LAYOUT_BASE + 8 * index
        case.write(base, regs.cfg_word)
        case.write(base + 4, regs.group_word)
        entries = regs.entries + [0] * (len(regs.entries) % 2)
        for j in range(len(entries) // 2):
            case.write(descriptor_address(index, j), entries[2 * j] | (entries[2 * j + 1] << 16))
    return step


def bad_layout_case(seed):
    case = Case("mmse_bad_layout", seed, "cg_result.status, c_header_single_user: MMSE jobs whose user has SNR "
                "mode 0 or 3, one code one bit past its header, codes in mode 2 one bit past the header where a "
                "single code would fit, no header at all, or a code one bit past a 1,024-bit header end "
                "BAD_LAYOUT 9 cycles after the doorbell, BAD_MODE and BAD_LAYOUT keep their priority over it and "
                "SHORT_REPORT yields to it; an SU job with the MMSE bit and no SNR fields, a fixed job naming "
                "invalid SNR fields and an MMSE job with a bad layout staged for a user past its user count "
                "run OK with exact weights, and the last one has its code on the last bits of a 1,024-bit "
                "header", [], use_cases=[5])
    first = snr_job(case, 0x61, [1, 1, 1], [(16, 0, SNR_USER, [10])] * 3, 6, 256, 0, "iid", ant_mask=0x77)
    single = case.add_job(0x62, [3], 6, 256, 16, 1, "unitary", ant_mask=0x3C, su=True, mmse=True,
                          snr_codes=[None], layouts=[snr_layout(4, 3, 0, 0, 0, SNR_NONE)])
    fixed = case.add_job(0x63, [1, 1], 5, 256, 16, 2, "correlated", ant_mask=0x0F, lam=2.0 ** -6,
                         layouts=[snr_layout(4, 1, 0, 16, 12, SNR_INVALID), snr_layout(4, 1, 1, 0, 0, SNR_STREAM)])
    following = snr_job(case, 0x64, [2, 1], [(24, 8, SNR_STREAM, [-70, 15]), (1024, 1016, SNR_USER, [CODE_MAX])],
                        5, 256, 3, "iid", scale=2.0 ** -5)
    spare = next(index for index in range(model.NLAYOUT) if case.layouts[index] is None)

    def layout_of(user, **changes):
        regs = case.layouts[following.job.users[user].layout]
        fields = dict(regs.__dict__)
        fields.update(changes)
        return model.LayoutRegs(**fields)

    def failing(tag, user, regs, status=model.JOB_BAD_LAYOUT, **changes):
        users = [model.UserCfg(u.address, u.length, u.layout, u.nc) for u in following.job.users]
        users[user].layout = spare
        return variant(following, tag, users=users, **changes), status, program_layout(case, spare, regs)

    short = [model.UserCfg(u.address, u.length, u.layout, u.nc) for u in following.job.users]
    short[0].length -= 10
    checks = [
        failing(0x71, 1, layout_of(1, snr_mode=SNR_NONE)),
        failing(0x72, 0, layout_of(0, snr_mode=SNR_INVALID)),
        failing(0x73, 1, layout_of(1, header_bits=16, snr_pos=9)),
        failing(0x74, 0, layout_of(0, header_bits=25, snr_pos=10)),
        failing(0x75, 1, layout_of(1, header_bits=0, snr_pos=0)),
        failing(0x76, 1, layout_of(1, snr_pos=1017)),
        failing(0x77, 1, layout_of(1, snr_mode=SNR_NONE), ngroups=0, status=model.JOB_BAD_MODE),
    ]
    short[1].layout = spare
    checks.append((variant(following, 0x78, users=short), model.JOB_BAD_LAYOUT,
                   program_layout(case, spare, layout_of(1, snr_mode=SNR_INVALID))))
    # one code fits where a code for each of the user's two streams does not
    assert layout_of(0, header_bits=25, snr_pos=10).snr_pos + 8 <= 25

    setup(case, [first, single, fixed, following])
    run_and_commit(case, first, "first")
    for plan, status, prepare in checks:
        prepare()
        case.failed_check(plan, status)
    case.status_fields(queue=0, busy=0, results=0, owed=0)
    run_and_commit(case, single, "single")
    run_and_commit(case, fixed, "fixed")

    # a layout with invalid SNR fields named only past the user count is not checked
    program_layout(case, spare, layout_of(0, snr_mode=SNR_INVALID))()
    case.write(REG_USER_BASE + 16 * (model.NUSER - 1) + 12, spare)
    run_and_commit(case, following, "following")
    finish(case)
    return case


# HEADER STEP AT A KNOWN CYCLE
# Every user of these jobs has a report of two beats: the header and group 0 in the first, group 1 in
# the second. Each beat is held to a cycle of its own, users in order, so group 0 is complete in every
# buffer with the first beat of the last user, the ready beat.


def held_job(case, tag, users, nt, ant_mask, slot):
    """One-stream users whose header and group 0 fit the first beat of an aligned report."""
    layouts = [narrow_layout(nt, 1, 16, 0, SNR_USER) if u % 2 == 0 else narrow_layout(nt, 1, 16, 8, SNR_STREAM)
               for u in range(users)]
    header = layouts[0].header_bits
    group = layouts[0].group_bits
    offset = next(byte for byte in range(16) if header + group <= 8 * (16 - byte) < header + 2 * group)
    assert header + 2 * group <= 8 * (32 - offset)
    codes = [[int(case.rng.integers(CODE_MIN, CODE_MAX + 1))] for _ in range(users)]
    case.regions += users
    addresses = [REPORT_BASE + (case.regions - u) * REPORT_REGION + 0x400 + offset for u in range(users)]
    return case.add_job(tag, [1] * users, 2, 256, 16, slot, "iid", lam=2.0 ** -4, mmse=True, snr_codes=codes,
                        layouts=layouts, addresses=addresses, ant_mask=ant_mask)


def hold_beats(case, plan, name, ready, error_at=None):
    """Hold every beat of the plan's reports; the ready beat is `ready` cycles after the doorbell access.

    error_at: the cycle of the last user's second beat, which then answers SLVERR. Returns the cycle of
    the last held beat.
    """
    users = plan.job.users
    first = ready - 2 * (len(users) - 1)
    last = ready
    for u, user in enumerate(users):
        beat = user.address & ~15
        second = first + 2 * u + 1
        if u == len(users) - 1 and error_at is not None:
            second = error_at
            case.memory_options.append("error %x %x" % (beat + 16, RESP_SLVERR))
        # the signal is raised in the cycle after the doorbell access
        case.memory_options.append("hold %x %s %d" % (beat, name, first + 2 * u - 1))
        case.memory_options.append("hold %x %s %d" % (beat + 16, name, second - 1))
        last = max(last, second)
    return last


def held_ready(plan):
    return model.T_GRANT + HOLD_AFTER_GRANT + 2 * (len(plan.job.users) - 1)


def following_job(case, tag, n, slot):
    mmse = n % 2 == 0
    return case.add_job(tag, [1, 1], 2, 256, 16, slot, "correlated" if mmse else "iid", ant_mask=0x03,
                        lam=2.0 ** -3, mmse=mmse)


def header_abort_case(seed):
    users = 4
    offsets = range(0, users + 9)
    resets = (users, users + 2)
    case = Case("mmse_header_abort", seed, "c_header_abort, c_header_reset: MMSE jobs whose reports arrive on "
                "known cycles, with an abort swept from the beat that completes group 0 to %d cycles after it, "
                "over the header step, one offset a round, each job ending ABORTED %d cycles after the write; "
                "then rst_n low %s cycles after that beat; every round is followed by a job, MMSE and fixed in "
                "turn, with exact weights" % (offsets[-1], model.ERR_LAT, " and ".join(map(str, resets))),
                [19], use_cases=[5])
    rounds = []
    for n in range(len(offsets) + len(resets)):
        held = held_job(case, 0x80 + n, users, 4, 0x0F, 0)
        rounds.append((held, following_job(case, 0xA0 + n, n, 1)))
    case.preamble()
    case.program_layouts()
    case.program_tone_map(1, standard_map(case, 256, 2), 256)

    # cycles are counted from each doorbell's access cycle
    for n, ((held, following), offset) in enumerate(zip(rounds, offsets)):
        name = "abort%d" % n
        ready = held_ready(held)
        hold_beats(case, held, name, ready)
        case.fw("# abort %d cycles after the ready beat" % offset)
        case.stage(held)
        case.fw("doorbell")
        case.grant(held)
        case.signal(name, "fw")
        abort = ready + offset
        case.fw("idle %d" % (abort - APB_WRITE_CYCLES))
        case.write(REG_CTRL, CTRL_ABORT)
        cycles = abort + model.ERR_LAT + model.PUSH_TO_IRQ
        case.error_result(held, model.JOB_ABORTED, cycles + 20, cycles, bank=held.bank, singular=None,
                          overflow=None, weight_sat=None, cycles_dispatch=cycles - model.T_GRANT)
        case.fw("idle 300")
        case.status_fields(queue=0, busy=0, results=0, owed=0)
        run_and_commit(case, following, "following%d" % n)

    # rst_n falls `offset` cycles after the ready beat, and the block enters reset after the last held beat
    for n, ((held, following), offset) in enumerate(zip(rounds[len(offsets):], resets)):
        name = "reset%d" % n
        ready = held_ready(held)
        last = hold_beats(case, held, name, ready)
        low = ready + offset
        assert low + model.RESET_LAG > last
        case.fw("# rst_n low %d cycles after the ready beat" % offset)
        case.stage(held)
        case.fw("doorbell")
        case.grant(held)
        case.signal(name, "fw")
        case.fw("idle %d" % (low - 1))
        case.fw("reset 3")
        case.signal(name + "_out", "fw")
        case.wait(name + "_out", "tones", reset=True)
        case.signal(name + "_settled", "tones")
        case.wait(name + "_settled", "fw")
        case.read(REG_ID, ID_VALUE)
        reset_values(case, tones_running=False)
        case.write(REG_IRQ_ENABLE, 1)
        case.program_layouts(registers_only=True)
        run_and_commit(case, following, "after_reset%d" % n)
    finish(case)
    return case


def header_error_case(seed):
    users = 4
    offsets = range(1, users + 9)
    case = Case("mmse_header_error", seed, "c_header_error: MMSE jobs whose reports arrive on known cycles, "
                "with SLVERR on the beat after the one that completes group 0, swept from 1 to %d cycles after "
                "it, over the header step, one offset a round, each job ending AXI_ERROR %d cycles after the "
                "beat; every round is followed by a job, MMSE and fixed in turn, with exact weights" % (
                    offsets[-1], model.ERR_LAT), [19], use_cases=[5])
    rounds = []
    for n in range(len(offsets)):
        held = held_job(case, 0x80 + n, users, 4, 0x0F, 0)
        rounds.append((held, following_job(case, 0xA0 + n, n, 1)))
    case.preamble()
    case.program_layouts()
    case.program_tone_map(1, standard_map(case, 256, 2), 256)

    for n, ((held, following), offset) in enumerate(zip(rounds, offsets)):
        name = "error%d" % n
        ready = held_ready(held)
        beat = ready + offset
        hold_beats(case, held, name, ready, error_at=beat)
        case.fw("# SLVERR %d cycles after the ready beat" % offset)
        case.stage(held)
        case.fw("doorbell")
        case.grant(held)
        case.signal(name, "fw")
        cycles = beat + model.ERR_LAT + model.PUSH_TO_IRQ
        case.error_result(held, model.JOB_AXI_ERROR, cycles + 20, cycles, bank=held.bank, singular=None,
                          overflow=None, weight_sat=None, cycles_dispatch=cycles - model.T_GRANT)
        case.fw("idle 300")
        case.status_fields(queue=0, busy=0, results=0, owed=0)
        run_and_commit(case, following, "following%d" % n)
    finish(case)
    return case


def header_slow_case(seed):
    case = Case("mmse_header_slow", seed, "c_header_after_slot, c_header_slot_skipped, c_slot_skipped: a memory "
                "slower than its contract gives the beat that completes every user's group 0 from two cycles "
                "inside to two cycles outside the header step's window before group 0's slot, for one user "
                "and for eight; group 0's slot is skipped exactly when the rule of the specification says, "
                "RESULT_SLOT_DELAY, COUNT_SLOT_DELAY and both cycle counts follow, and the weights are "
                "exact", [18], use_cases=[2])
    slot_start = model.T_GRANT + model.T0
    rounds = []
    for users in (1, model.NUSER):
        window = header_slot_window(users)
        for lead in range(window - 2, window + 3):
            plan = held_job(case, 0x80 + len(rounds), users, 8, 0xFF, len(rounds) % 2)
            rounds.append((plan, lead, int(lead < window)))
    case.preamble()
    case.program_layouts()
    for slot in (0, 1):
        case.program_tone_map(slot, standard_map(case, 256, 2), 256)

    for n, (plan, lead, skipped) in enumerate(rounds):
        job = plan.job
        name = "slow%d" % n
        hold_beats(case, plan, name, slot_start - lead)
        case.fw("# ready beat %d cycles before group 0's slot" % lead)
        case.stage(plan)
        case.fw("doorbell")
        case.grant(plan)
        case.signal(name, "fw")
        cycles = model.job_time(job.k, job.ngroups, skipped)
        case.fw("wait_irq %d" % (cycles + 200))
        case.fw("expect_job_cycles %d" % cycles)
        case.finish(plan)
        case.read(REG_COUNT_SLOT_DELAY, skipped)
        case.read(REG_FAULT, skipped << FAULT_SLOT_DELAY, 1 << FAULT_SLOT_DELAY)
        case.plan_result(plan, cycles_doorbell=cycles, cycles_dispatch=cycles - model.T_GRANT, slot_delay=skipped)
        case.clear_irq()
        case.read(REG_RESULT_INFO, 0)
        case.write(REG_COUNT_SLOT_DELAY, 0)
        case.write(REG_FAULT, 1 << FAULT_SLOT_DELAY)
        case.signal(name + "_done", "fw")
        commit(case, plan, name + "_done", name + "_used")
        case.wait(name + "_used", "fw")
    finish(case)
    return case


# WORST MODE


def worst_case(seed):
    case = Case("mmse_u8s1_g1024_4k", seed, "c_header_late: an MMSE job of eight one-stream users on eight "
                "antennas with 1,024 groups, every report 4 bytes below a 4 KB boundary with its code at bit 40, "
                "so that the code comes with the second burst, and every read at the 256-cycle limit: the job "
                "time equals the formula and the weights are exact", [17], use_cases=[2])
    case.memory_options.append("latency 256 256")
    users = model.NUSER
    addresses = [REPORT_BASE + (u + 1) * REPORT_REGION - 4 for u in range(users)]
    layouts = [snr_layout(8, 1, u, 48, 40, SNR_USER if u % 2 == 0 else SNR_STREAM) for u in range(users)]
    codes = [[int(case.rng.integers(CODE_MIN, CODE_MAX + 1))] for _ in range(users)]
    plan = case.add_job(0x90, [1] * users, model.MAX_GROUPS, 4096, 4, 0, "iid", lam=2.0 ** -2, mmse=True,
                        snr_codes=codes, layouts=layouts, addresses=addresses)
    layout_list = [case.layouts[u.layout] for u in plan.job.users]
    assert model.meets_job_time_conditions(plan.job.period, layout_list)
    setup(case, [plan])
    run_and_commit(case, plan, "job")
    finish(case)
    return case


# RANDOM JOBS


def random_header(rng, nc, mode):
    """Header bits and SNR position with the codes inside the header."""
    codes = nc if mode == SNR_STREAM else 1
    header = int(rng.choice([0, 8, 16, 24, 40, 64, 100, 200]))
    header = max(header, 8 * codes + int(rng.integers(0, 3)) * 8)
    return header, int(rng.integers(0, header - 8 * codes + 1))


def random_codes(rng, count):
    """Codes over the whole range, with the extremes drawn often."""
    draws = rng.integers(CODE_MIN, CODE_MAX + 1, size=count)
    extremes = rng.choice([CODE_MIN, CODE_MAX], size=count)
    return [int(c) for c in np.where(rng.random(count) < 0.2, extremes, draws)]


def random_case(seed, count=16):
    import cases_limit
    case = Case("mmse_random_%d" % count, seed, "cg_snr.mode, cg_snr.count, cg_job.mmse, c_limit_mmse: %d jobs of "
                "random mode, MMSE and fixed mixed, SU among them, with random headers, SNR modes, positions and "
                "codes and random JOB_LAMBDA, half of them with random power limits, each committed in turn on "
                "the two banks: results, job times and weights exact" % count, [19])
    rng = case.rng
    # The limits come from a generator of their own, so the jobs are those of the case without limits.
    limit_rng = np.random.default_rng([seed, 0x1A])
    plans = []
    for n in range(count):
        su = rng.integers(0, 10) == 0
        ncs, options = random_mode(rng, su=su)
        channel = options.pop("channel")
        mmse = bool(rng.integers(0, 5) < 3)
        if mmse:
            options["lam"] = float(rng.choice([0.0, 2.0 ** -8, 2.0 ** -4, 2.0 ** -1, 1.0, 8.0]))
        nt = bin(options["ant_mask"]).count("1")
        layouts = []
        codes = []
        for u, nc in enumerate(ncs):
            mode = int(rng.choice([SNR_USER, SNR_STREAM]))
            header, position = random_header(rng, nc, mode)
            layouts.append(snr_layout(nt, nc, u, header, position, mode))
            codes.append(random_codes(rng, nc if mode == SNR_STREAM else 1))
        # each job brings its own layouts, programmed just before its doorbell
        case.layouts = [None] * model.NLAYOUT
        case.layout_keys = {}
        nfft = int(rng.choice([256, 512]))
        limit = bool(limit_rng.integers(0, 2))
        plan = case.add_job(n + 1, ncs, int(rng.integers(4, 21)), nfft, 16, 0, channel, mmse=mmse,
                            snr_codes=codes, layouts=layouts, record=not limit, **options)
        if limit:
            plan = cases_limit.limited(case, plan, n + 1, cases_limit.random_limits(limit_rng, plan))
        plan.layouts = list(case.layouts)
        plans.append(plan)
    case.preamble()

    for n, plan in enumerate(plans):
        job = plan.job
        locked = model.locked_slots(case.table)
        job.slot = int(rng.choice([s for s in range(model.NSLOT) if s not in locked]))
        nfft = model.nfft_tones(job.nfft_code)
        case.program_layouts(plan.layouts)
        case.program_tone_map(job.slot, standard_map(case, nfft, job.ngroups), nfft)
        run_and_commit(case, plan, "job%d" % n)
    finish(case)
    return case


# CODES IN EITHER HALF OF A REPORT ROW
# Each code sits in a report beat of the given parity, counted from the report's first beat, and
# the report starts at either parity of the 32-byte rows, so the codes are taken from the low and
# from the high 128 bits of a 256-bit read of the buffer. The header bits around them are random,
# so the other half of the read never holds the same code.

# (address offset in bytes, header bits, SNR position, SNR mode, streams) of each user
HALF_USERS = [
    [(0, 64, 0, SNR_USER, 1), (16, 64, 8, SNR_USER, 1), (3, 200, 100, SNR_USER, 1), (0, 256, 160, SNR_USER, 1),
     (16, 256, 140, SNR_USER, 1), (0, 400, 300, SNR_USER, 1), (9, 300, 180, SNR_USER, 1),
     (31, 128, 20, SNR_USER, 1)],
    [(0, 64, 40, SNR_STREAM, 2), (14, 160, 8, SNR_STREAM, 2), (16, 300, 200, SNR_STREAM, 2),
     (7, 1024, 1000, SNR_STREAM, 2)],
    [(5, 128, 104, SNR_STREAM, 3), (21, 512, 384, SNR_USER, 2), (0, 136, 128, SNR_USER, 1),
     (16, 392, 256, SNR_STREAM, 2)],
]

# With JOB_LAMBDA 1.0 these codes give λ_k from 0.01 to 1, which moves every weight.
HALF_CODE_LOW = -88
HALF_CODE_HIGH = -8


def code_beats(offset, position, codes):
    """Report beats, counted from the first, that hold the first and the last bit of the codes."""
    first = 8 * offset + position
    return first // 128, (first + 8 * codes - 1) // 128


def header_halves_case(seed):
    case = Case("mmse_header_halves", seed, "c_snr_stream_several: MMSE jobs whose users' codes lie in even "
                "and odd report beats, across beat boundaries and deep in 1,024-bit headers, with reports "
                "starting at both parities of a 32-byte row, so that the two 128-bit halves of every 256-bit "
                "buffer read differ where the codes sit; JOB_LAMBDA 1.0 and codes from -88 to -8, so every "
                "code moves the weights; weights exact", [])
    rng = case.rng
    plans = []
    parities = set()
    for n, users in enumerate(HALF_USERS):
        ncs = [user[4] for user in users]
        nt = 8
        layouts = []
        codes = []
        addresses = []
        for u, (offset, header, position, mode, nc) in enumerate(users):
            count = nc if mode == SNR_STREAM else 1
            layouts.append(snr_layout(nt, nc, u, header, position, mode))
            codes.append([int(c) for c in rng.integers(HALF_CODE_LOW, HALF_CODE_HIGH + 1, size=count)])
            addresses.append(REPORT_BASE + (case.regions + u) * REPORT_REGION + 0x200 + offset)
            first, last = code_beats(offset, position, count)
            parities.update({(offset // 16 % 2, first % 2), (offset // 16 % 2, last % 2)})
        case.layouts = [None] * model.NLAYOUT
        case.layout_keys = {}
        plan = case.add_job(0x60 + n, ncs, 4, 256, 16, n % 2, "iid", lam=1.0, mmse=True, snr_codes=codes,
                            layouts=layouts, addresses=addresses)
        assert model.meets_job_time_conditions(plan.job.period, [case.layouts[u.layout] for u in plan.job.users])
        plan.layouts = list(case.layouts)
        plans.append(plan)
    assert parities == {(0, 0), (0, 1), (1, 0), (1, 1)}

    case.preamble()
    for n, plan in enumerate(plans):
        job = plan.job
        case.program_layouts(plan.layouts)
        if n < 2:
            case.program_tone_map(job.slot, standard_map(case, 256, job.ngroups), 256)
        run_and_commit(case, plan, "job%d" % n)
    finish(case)
    return case


# SNR TABLE


def table_case(seed):
    case = Case("mmse_snr_table", seed, "cg_snr.code: every one of the 256 SNR codes, eight a job over 32 MMSE jobs "
                "of two four-stream users with one code a stream, each job's JOB_LAMBDA set so that its rows "
                "take lambda near 1/2, so that every entry of SNR_LIN reaches the diagonal and the residual; "
                "weights exact", [])
    rng = case.rng
    plans = []
    for n in range(32):
        codes = [int(c) for c in rng.permutation(np.arange(CODE_MIN + 8 * n, CODE_MIN + 8 * n + 8))]
        middle = CODE_MIN + 8 * n + 3.5
        scale = 0.5 * 10.0 ** ((22 + middle / 4) / 10)
        plan = snr_job(case, 0x90 + n, [4, 4], [
            (40, 0, SNR_STREAM, codes[:4]),
            (48, 8, SNR_STREAM, codes[4:]),
        ], 2, 256, n % 2, "iid", scale=scale)
        assert plan.result.codes == codes
        assert not plan.result.overflow
        plans.append(plan)

    setup(case, plans[:2])
    for n, plan in enumerate(plans):
        run_and_commit(case, plan, "table%d" % n)
    finish(case)
    return case


def cases():
    return {
        "mmse_snr_modes": modes_case,
        "mmse_lambda_range": range_case,
        "mmse_alternate_banks": alternate_case,
        "mmse_bad_layout": bad_layout_case,
        "mmse_header_abort": header_abort_case,
        "mmse_header_error": header_error_case,
        "mmse_header_slow": header_slow_case,
        "mmse_u8s1_g1024_4k": worst_case,
        "mmse_random_16": random_case,
        "mmse_snr_table": table_case,
        "mmse_header_halves": header_halves_case,
    }
