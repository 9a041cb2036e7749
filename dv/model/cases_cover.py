import czf_channel as ch
import czf_model as model
from cases_recovery import commit, finish_case, setup, variant
from make_case import (
    APB_SETUP_CYCLES, CTRL_ABORT, CTRL_CANCEL_COMMIT, DESC_WINDOW_BASE, descriptor_address, DRAIN, FAULT_BAD_ENTRY, FAULT_PPDU_MUTED,
    FAULT_TXV_REFUSED, REG_COUNT_MUTED, REG_COUNT_TXV_REFUSED, REG_CTRL, REG_FAULT, REG_IRQ_ENABLE,
    REG_IRQ_STATUS, REG_RESULT_INFO, REG_STATUS, Case)

CTRL_RELEASE = (1 << 3, 1 << 4)


# SHARED STEPS


def add_job_with_layout(case, make_layout, *args, **options):
    """A job whose users get the layouts of make_layout(nt, nc, user) instead of the defaults."""
    case.default_layout = make_layout
    try:
        return case.add_job(*args, **options)
    finally:
        del case.default_layout


def release(case, bank):
    case.write(REG_CTRL, CTRL_RELEASE[bank])
    case.table.release(bank)


def last_write_offset(plan):
    """Doorbell access cycle to the cycle of the job's last weight write."""
    return model.job_time(plan.job.k, plan.job.ngroups) - model.T_DONE


def idle_to_access(cycles):
    """Firmware idle after an APB command that puts the next access `cycles` after its access."""
    return cycles - 1 - APB_SETUP_CYCLES


def tone_sync(case, name):
    """Tone thread: hand a step to the firmware and wait until it is done."""
    case.idle(DRAIN)
    case.signal(name, "tones")
    case.wait(name + "_done", "tones")


def descriptor_words(regs):
    entries = regs.entries + [0] * (len(regs.entries) % 2)
    return [entries[2 * j] | (entries[2 * j + 1] << 16) for j in range(len(entries) // 2)]


# MODES


def modes_case(seed):
    case = Case("cover_modes_gap", seed, "cg_job.streams, cg_job.users, cg_job.nfft, cg_job.grouping, "
                "cg_txv.users, cg_txv.nfft, c_tone_gap: a K = 7 job of seven users on 2,048 tones with "
                "grouping 2, a job with grouping 1 whose layouts hold skip fields of 12 and 16 bits, and "
                "PPDUs with idle cycles between and inside their symbols", [])
    seven = case.add_job(0x17, [1] * 7, 5, 2048, 2, 0, "iid")

    def wide_skips(nt, nc, user):
        return ch.make_layout(nt, nc, ch.CODEBOOKS[user % 2], header_bits=24, skip_before=[12],
                              skip_after=[16], pad_bits=5)

    skipping = add_job_with_layout(case, wide_skips, 0x18, [2, 1], 6, 512, 1, 1, "correlated",
                                   ant_mask=0x5A, lam=2.0 ** -7)
    setup(case, [seven, skipping])
    case.run_job(seven)
    case.signal("seven_done", "fw")

    # idle cycles at a symbol start and inside a symbol
    case.wait("seven_done", "tones")
    case.txv(case.full_txv(seven), model.TXV_OK)
    case.ppdu_gap()
    gaps = {(1, 0): [lambda: case.idle(7)], (1, 1000): [lambda: case.idle(3)]}
    cfg = case.ppdu(case.random_symbols(2048, 2), events=gaps)
    assert cfg.bank == seven.bank
    case.idle(DRAIN)
    case.signal("seven_used", "tones")

    case.wait("seven_used", "fw")
    case.run_job(skipping)
    case.signal("skipping_done", "fw")

    case.wait("skipping_done", "tones")
    case.txv(case.full_txv(skipping), model.TXV_OK)
    case.ppdu_gap()
    symbols = case.probe_symbols(512, range(skipping.job.k), case.table.tone_shift)
    gaps = {(2, 0): [lambda: case.idle(1)], (2, 511): [lambda: case.idle(2)]}
    cfg = case.ppdu(symbols, events=gaps)
    assert cfg.bank == skipping.bank
    case.idle(DRAIN)
    case.signal("tones_done", "tones")
    finish_case(case, "tones_done")
    return case


# ABORT


def abort_case(seed):
    case = Case("cover_abort_edges", seed, "c_abort_ignored, c_abort_checking, c_abort_at_grant, "
                "c_abort_at_last_write, cg_bank.bank1_step: an abort with the engine idle does nothing, an "
                "abort in the middle of the checks ends its job ABORTED with no grant and the banks unchanged, "
                "an abort in the grant cycle and one in the cycle of the last weight write end their jobs "
                "ABORTED with bank 1 EMPTY, then the next job on bank 1 is exact", [])
    at_grant = case.add_job(0x21, [1, 1], 3, 256, 16, 0, "iid", ant_mask=0x0F, record=False)
    at_last = case.add_job(0x22, [2, 1], 4, 256, 16, 0, "correlated", ant_mask=0x3C, record=False)
    following = case.add_job(0x23, [1, 2], 5, 512, 16, 1, "unitary", ant_mask=0xF0)
    setup(case, [at_grant, following])

    # nothing runs, so nothing is pushed
    case.write(REG_CTRL, CTRL_ABORT)
    case.fw("idle 20")
    case.read(REG_IRQ_STATUS, 0)
    case.read(REG_RESULT_INFO, 0)
    case.status_fields(queue=0, busy=0, results=0, owed=0)

    # the abort write has its access in the middle of the checks, so no grant is given
    in_check = variant(at_grant, 0x24)
    offset = model.TAKE_LAT + model.CHECK_LAT // 2
    case.stage(in_check)
    case.fw("doorbell")
    case.fw("idle %d" % idle_to_access(offset))
    case.write(REG_CTRL, CTRL_ABORT)
    span = offset + model.ERR_LAT + model.PUSH_TO_IRQ
    case.fw("wait_irq %d" % (span + 20))
    case.fw("expect_job_cycles %d" % span)
    case.job_error(in_check, model.JOB_ABORTED)
    case.result_read(in_check.job.tag, model.JOB_ABORTED, bank=0, singular=None, overflow=None,
                     weight_sat=None, cycles_doorbell=span, cycles_dispatch=0, slot_delay=None)
    case.clear_irq()
    case.status_fields(queue=0, busy=0, results=0, owed=0)

    # the abort write has its access in the grant cycle
    case.stage(at_grant)
    case.fw("doorbell")
    case.fw("idle %d" % idle_to_access(model.T_GRANT))
    case.write(REG_CTRL, CTRL_ABORT)
    case.grant(at_grant)
    span = model.T_GRANT + model.ERR_LAT + model.PUSH_TO_IRQ
    case.fw("wait_irq %d" % (span + 20))
    case.fw("expect_job_cycles %d" % span)
    case.job_error(at_grant, model.JOB_ABORTED)
    case.result_read(at_grant.job.tag, model.JOB_ABORTED, bank=None, singular=None, overflow=None,
                     weight_sat=None, cycles_doorbell=span, slot_delay=None)
    case.clear_irq()
    case.status_fields(queue=0, busy=0, results=0)

    # the abort write has its access in the cycle of the last weight write
    case.stage(at_last)
    case.fw("doorbell")
    case.fw("idle %d" % idle_to_access(last_write_offset(at_last)))
    case.write(REG_CTRL, CTRL_ABORT)
    case.grant(at_last)
    assert at_last.bank == 1
    span = last_write_offset(at_last) + model.ERR_LAT + model.PUSH_TO_IRQ
    case.fw("wait_irq %d" % (span + 20))
    case.fw("expect_job_cycles %d" % span)
    case.job_error(at_last, model.JOB_ABORTED)
    case.result_read(at_last.job.tag, model.JOB_ABORTED, at_last.bank, singular=None, overflow=None,
                     weight_sat=None, cycles_doorbell=span, cycles_dispatch=span - model.T_GRANT,
                     slot_delay=None)
    case.clear_irq()
    case.status_fields(queue=0, busy=0, results=0, owed=0)

    case.run_job(following)
    assert following.bank == 1
    case.signal("following_done", "fw")
    commit(case, following, "following_done", "tones_done")
    finish_case(case, "tones_done")
    return case


# BANK RELEASES


def release_case(seed):
    case = Case("cover_bank_release", seed, "c_release_ignored, c_release_at_grant, cg_bank.bank0_step, "
                "cg_bank.bank1_step: releases of a READY and of a USED bank of each index act, releases of "
                "the active bank, of a WRITING bank and of a bank named by a pending vector are ignored, "
                "and a release of the shadow in the grant cycle leaves the job to finish exact", [])
    plans = [case.add_job(0x30 + n, [1, 2] if n % 2 else [2, 1], 2, 256, 16, n % 4, "iid", ant_mask=0x0F)
             for n in range(6)]
    first, second, third, fourth, fifth, sixth = plans
    setup(case, plans[:4])

    def ppdu_on(plan, after, signal):
        commit(case, plan, after, signal, case.random_symbols(256, 1))

    # the active bank, EMPTY after reset
    release(case, 0)
    case.status()

    # a READY bank 1
    case.run_job(first)
    release(case, 1)
    assert case.table.state[1] == model.BANK_EMPTY
    case.status()

    # the active bank once it is USED
    case.run_job(second)
    case.signal("second_done", "fw")
    ppdu_on(second, "second_done", "second_used")
    case.wait("second_used", "fw")
    release(case, 1)
    assert case.table.state[1] == model.BANK_USED
    case.status()

    # a WRITING bank 0, then the same bank once READY
    case.stage(third)
    case.fw("doorbell")
    case.grant(third)
    case.fw("idle 50")
    release(case, 0)
    assert case.table.state[0] == model.BANK_WRITING
    case.status_fields(queue=0, busy=1)
    case.wait_job(third)
    release(case, 0)
    assert case.table.state[0] == model.BANK_EMPTY
    case.status()

    # a USED bank 1 as the shadow
    case.run_job(fourth)
    case.signal("fourth_done", "fw")
    ppdu_on(fourth, "fourth_done", "fourth_used")
    case.wait("fourth_used", "fw")
    release(case, 1)
    assert case.table.state[1] == model.BANK_EMPTY
    case.status()

    # bank 0 is the shadow and named by a pending vector, then committed twice and released
    case.run_job(fifth)
    case.signal("fifth_done", "fw")
    ppdu_on(fifth, "fifth_done", "fifth_used")
    case.wait("fifth_used", "tones")
    case.txv(case.full_txv(fourth), model.TXV_OK)
    tone_sync(case, "named")
    case.wait("named", "fw")
    release(case, 0)
    assert case.table.state[0] == model.BANK_USED
    case.status()
    case.signal("named_done", "fw")
    assert case.ppdu(case.random_symbols(256, 1)).bank == 0
    case.idle(20)
    case.txv(case.full_txv(fifth), model.TXV_OK)
    case.ppdu_gap()
    assert case.ppdu(case.random_symbols(256, 1)).bank == 1
    case.idle(DRAIN)
    case.signal("both_used", "tones")
    case.wait("both_used", "fw")
    release(case, 0)
    assert case.table.state[0] == model.BANK_EMPTY
    case.status()

    # the release acts in the cycle after its access, which is the grant cycle
    case.stage(sixth)
    case.fw("doorbell")
    case.fw("idle %d" % idle_to_access(model.T_GRANT - 1))
    case.grant(sixth)
    release(case, 0)
    assert case.table.state[0] == model.BANK_WRITING
    case.wait_job(sixth)
    case.status()
    case.signal("sixth_done", "fw")
    commit(case, sixth, "sixth_done", "tones_done")
    finish_case(case, "tones_done")
    return case


# TX VECTORS AT THE END OF A JOB


def job_end_case(seed):
    offsets = (0, 1, 2, 3)
    case = Case("cover_txv_job_end", seed, "c_txv_job_end_at_response, c_txv_job_end_at_check: vectors naming "
                "the shadow answered in the cycle of its job's last weight write and in the push cycle after "
                "it are refused BUSY, and those answered 2 and 3 cycles after the write find the bank READY, "
                "are accepted and serve the next PPDU", [])
    plans = [case.add_job(0x40 + n, [2, 2] if n % 2 else [1, 1, 1], 3, 256, 16, n % 2, "correlated")
             for n in range(len(offsets))]
    setup(case, plans[:2])

    for n, (plan, offset) in enumerate(zip(plans, offsets)):
        name = "job%d" % n
        case.stage(plan)
        case.fw("doorbell")
        case.grant(plan)
        case.signal(name, "fw")

        # the doorbell's access cycle is D, so the tone thread goes on at D + 1
        case.wait(name, "tones")
        case.idle(last_write_offset(plan) + offset - 1 - model.TXV_LAT)
        if offset < 2:
            case.txv(case.full_txv(plan), model.TXV_BUSY)
            case.idle(10)
        case.wait_job(plan)
        case.txv(case.full_txv(plan), model.TXV_OK)
        case.ppdu_gap()
        cfg = case.ppdu(case.random_symbols(256, 1))
        assert cfg.bank == plan.bank
        case.idle(DRAIN)
        case.signal(name + "_used", "tones")
        case.wait(name + "_used", "fw")
    case.counters()
    case.status(idle=True)
    return case


# REGISTERS


def register_case(seed):
    case = Case("cover_registers", seed, "c_apb_bad_entry, c_counter_clear_at_event, c_fault_clear_at_event, "
                "c_result_overflow, K above 15: invalid descriptor entries are refused and the word reads back "
                "unchanged, COUNT_MUTED and PPDU_MUTED cleared in the cycle that takes a muted PPDU start, "
                "COUNT_TXV_REFUSED and TXV_REFUSED cleared in the cycle that takes a refused vector, a "
                "BAD_MODE job of eight four-stream users and a job whose normalization overflows", [])
    plain = case.add_job(0x51, [1, 2], 4, 256, 16, 0, "iid", ant_mask=0x1F)
    overflowing = case.add_job(0x52, [1], 3, 256, 16, 1, "correlated", ant_mask=0x0F, lam=8.0,
                               gain=2.0 ** 127)
    assert overflowing.result.overflow
    user = plain.job.users[0]
    wide = model.UserCfg(user.address, user.length, user.layout, 4)
    too_many = variant(plain, 0x53, users=[wide] * 8)
    setup(case, [plain, overflowing])

    # invalid entries in a free layout: the word stays as it was
    spare = next(index for index in range(model.NLAYOUT) if case.layouts[index] is None)
    address = DESC_WINDOW_BASE + 128 * spare
    phi = (0 << 14) | (8 << 10) | (5 << 7) | (2 << 4)
    psi = (1 << 14) | (6 << 10) | (4 << 7) | (1 << 4)
    skip = (2 << 14) | (15 << 10)
    good = phi | (psi << 16)
    case.write(address, good)
    case.read(address, good)
    invalid = [
        (3 << 14) | (2 << 10),  # type 3
        (0 << 14) | (9 << 10) | (5 << 7) | (2 << 4),  # phi of 10 bits
        (0 << 14) | (3 << 10) | (7 << 7) | (1 << 3) | (2 << 4),  # phi row 15
        (0 << 14) | (3 << 10) | (2 << 7) | (3 << 4),  # phi col above row
        (1 << 14) | (7 << 10) | (4 << 7) | (1 << 4),  # psi of 8 bits
        (1 << 14) | (3 << 10) | (2 << 7) | (2 << 4),  # psi col equal to row
    ]
    for n, entry in enumerate(invalid):
        word = (entry | (skip << 16)) if n % 2 else (skip | (entry << 16))
        case.fw("write_err %x %x" % (address, word))
        case.read(address, good)
    case.faults |= 1 << FAULT_BAD_ENTRY
    case.read(REG_FAULT, 1 << FAULT_BAD_ENTRY, 1 << FAULT_BAD_ENTRY)

    case.run_job(plain)
    case.signal("plain_done", "fw")

    # muted PPDU starts: COUNT_MUTED and then FAULT written in the cycle after the start
    case.wait("plain_done", "tones")
    for name in ("count", "fault"):
        case.signal(name, "tones")
        case.idle(APB_SETUP_CYCLES - 1)
        assert case.ppdu(case.random_symbols(256, 1)).muted
        tone_sync(case, name + "_checked")

    # refused vectors: COUNT_TXV_REFUSED and then FAULT written in the cycle after the response
    malformed = model.TxVector(0, plain.job.nfft_code, 0, [0], [1])
    for name in ("refused_count", "refused_fault"):
        case.txv(malformed, model.TXV_MALFORMED)
        case.idle(model.TXV_LAT + 1 - APB_SETUP_CYCLES)
        case.signal(name, "tones")
        tone_sync(case, name + "_checked")

    case.txv(case.full_txv(plain), model.TXV_OK)
    case.ppdu_gap()
    case.ppdu(case.probe_symbols(256, range(plain.job.k), case.table.tone_shift))
    case.idle(DRAIN)
    case.signal("tones_done", "tones")

    case.wait("count", "fw")
    case.write(REG_COUNT_MUTED, 0)
    case.wait("count_checked", "fw")
    case.read(REG_COUNT_MUTED, 1)
    case.write(REG_COUNT_MUTED, 0)
    case.read(REG_COUNT_MUTED, 0)
    case.write(REG_FAULT, 1 << FAULT_PPDU_MUTED)
    case.read(REG_FAULT, 0, 1 << FAULT_PPDU_MUTED)
    case.signal("count_checked_done", "fw")

    case.wait("fault", "fw")
    case.write(REG_FAULT, 1 << FAULT_PPDU_MUTED)
    case.wait("fault_checked", "fw")
    case.read(REG_FAULT, 1 << FAULT_PPDU_MUTED, 1 << FAULT_PPDU_MUTED)
    case.read(REG_COUNT_MUTED, 1)
    case.signal("fault_checked_done", "fw")
    case.table.muted_count = 1

    case.wait("refused_count", "fw")
    case.write(REG_COUNT_TXV_REFUSED, 0)
    case.wait("refused_count_checked", "fw")
    case.read(REG_COUNT_TXV_REFUSED, 1)
    case.write(REG_COUNT_TXV_REFUSED, 0)
    case.read(REG_COUNT_TXV_REFUSED, 0)
    case.write(REG_FAULT, 1 << FAULT_TXV_REFUSED)
    case.read(REG_FAULT, 0, 1 << FAULT_TXV_REFUSED)
    case.signal("refused_count_checked_done", "fw")

    case.wait("refused_fault", "fw")
    case.write(REG_FAULT, 1 << FAULT_TXV_REFUSED)
    case.wait("refused_fault_checked", "fw")
    case.read(REG_FAULT, 1 << FAULT_TXV_REFUSED, 1 << FAULT_TXV_REFUSED)
    case.read(REG_COUNT_TXV_REFUSED, 1)
    case.signal("refused_fault_checked_done", "fw")
    case.table.refused_count = 1

    # K of 32 fails the mode check, then a job whose gain overflows the scale
    case.wait("tones_done", "fw")
    case.failed_check(too_many, model.JOB_BAD_MODE)
    case.run_job(overflowing)
    case.counters()
    case.status(idle=True)
    return case


def table_read_case(seed):
    case = Case("cover_table_read_busy", seed, "c_table_read_contended: descriptor reads of the layouts of "
                "a running eight-user job take wait states, at most 64 each, return the programmed words and "
                "leave the job time and weights exact", [])
    running = case.add_job(0x54, [1] * 8, 40, 256, 8, 0, "iid")
    setup(case, [running])
    case.stage(running)
    case.fw("doorbell")
    case.grant(running)
    case.fw("idle %d" % (model.T0 + 40))
    for _ in range(4):
        for cfg in running.job.users[:2]:
            for j, word in enumerate(descriptor_words(case.layouts[cfg.layout])):
                case.read(descriptor_address(cfg.layout, j), word)
    case.wait_job(running)
    case.signal("running_done", "fw")
    commit(case, running, "running_done", "tones_done")
    finish_case(case, "tones_done")
    return case


# CANCEL_COMMIT AND A VECTOR IN RESET


def cancel_case(seed):
    delay = 3
    length = 6
    case = Case("cover_cancel_reset", seed, "c_cancel_at_commit, c_cancel_at_accept, c_txv_in_reset: "
                "CANCEL_COMMIT acting in a PPDU-start cycle with two vectors pending and in the response "
                "cycle of an accepted vector, then a TX vector presented while the block is in reset gets "
                "no response and the next PPDU is muted", [12])
    first = case.add_job(0x61, [1, 2], 4, 256, 16, 0, "iid", ant_mask=0x0F)
    second = case.add_job(0x62, [2, 2], 5, 256, 16, 1, "unitary")
    setup(case, [first, second])
    case.run_job(first)
    case.signal("first_done", "fw")
    commit(case, first, "first_done", "first_used", case.random_symbols(256, 1))
    case.wait("first_used", "fw")
    case.run_job(second)
    case.signal("second_done", "fw")

    one = case.full_txv(first)
    two = case.full_txv(second)
    steps = []

    def symbols():
        return case.random_symbols(256, 1)

    def pause(name):
        case.idle(DRAIN)
        case.signal(name, "tones")
        case.wait(name + "_read", "tones")
        steps.append(("status", name, case.status_value(queue=0, results=0)))

    def cancel(name):
        case.signal(name, "tones")
        steps.append(("cancel", name, None))

    # the write's access is one cycle before the PPDU start, so the cancel acts in the start cycle
    case.wait("second_done", "tones")
    case.txv(one, model.TXV_OK)
    case.idle(6)
    case.txv(two, model.TXV_OK)
    case.idle(70)
    cancel("at_commit")
    case.idle(1 + APB_SETUP_CYCLES)
    assert case.ppdu(symbols(), after_take=case.table.cancel).bank == first.bank
    pause("after_commit")
    assert case.ppdu(symbols()).muted
    pause("after_muted")

    # the cancel acts in the response cycle of the second vector, which is queued after it
    case.txv(one, model.TXV_OK)
    case.idle(8)
    case.txv(two, None)
    case.idle(model.TXV_LAT - 1 - APB_SETUP_CYCLES)
    cancel("at_accept")
    case.resolve(lambda response: response < case.tone_cycle + 1 + APB_SETUP_CYCLES)
    case.table.cancel()
    case.idle(10)
    assert [t.bank for t in case.table.pending] == [second.bank]
    pause("after_accept")
    case.idle(10)
    assert case.ppdu(symbols()).bank == second.bank
    assert case.ppdu(symbols()).muted

    # a vector in the middle of a reset is dropped without a response
    case.idle(DRAIN)
    case.reset_from_tones("reset", delay, length)()
    case.idle(delay + model.RESET_LAG + 2)
    case.txv(two, None)
    case.idle(length + 20)
    assert case.ppdu(symbols()).muted
    case.idle(DRAIN)
    case.signal("tones_done", "tones")

    for kind, name, value in steps:
        case.wait(name, "fw")
        if kind == "cancel":
            case.write(REG_CTRL, CTRL_CANCEL_COMMIT)
        else:
            case.read(REG_STATUS, *value)
            case.signal(name + "_read", "fw")
    case.wait("reset", "fw")
    case.fw("idle %d" % delay)
    case.fw("reset %d" % length)
    case.write(REG_IRQ_ENABLE, 1)
    case.read(REG_IRQ_STATUS, 0, 1)
    case.read(REG_RESULT_INFO, 0)
    finish_case(case, "tones_done")
    return case


def cases():
    return {
        "cover_modes_gap": modes_case,
        "cover_abort_edges": abort_case,
        "cover_bank_release": release_case,
        "cover_txv_job_end": job_end_case,
        "cover_registers": register_case,
        "cover_table_read_busy": table_read_case,
        "cover_cancel_reset": cancel_case,
    }
