import czf_model as model
from make_case import (
    APB_READ_CYCLES, APB_SETUP_CYCLES, CTRL_ABORT, CTRL_FLUSH, DESC_WINDOW_BASE, descriptor_address, DRAIN, FAULT_DOORBELL_FULL, REG_CTRL,
    REG_IRQ_STATUS, REG_JOB_ID, REG_LAYOUT_BASE, REG_RESULT_INFO, RESP_DECERR, RESP_SLVERR, Case, Plan,
    standard_map)


# SHARED STEPS


def commit(case, plan, after, signal, symbols=None, gap=True):
    """Tone thread: wait for `after`, commit the plan's bank and run one PPDU on it."""
    case.wait(after, "tones")
    case.txv(case.full_txv(plan), model.TXV_OK)
    if gap:
        case.ppdu_gap()
    nfft = model.nfft_tones(plan.job.nfft_code)
    if symbols is None:
        symbols = case.probe_symbols(nfft, range(plan.job.k), case.table.tone_shift)
    cfg = case.ppdu(symbols)
    assert cfg.bank == plan.bank
    case.idle(DRAIN)
    case.signal(signal, "tones")
    return cfg


def active_ppdu(case, plan, after, signal):
    """Tone thread: a random PPDU on the active bank, which must still hold the plan's weights."""
    assert case.table.active == plan.bank
    nfft = model.nfft_tones(plan.job.nfft_code)
    return commit(case, plan, after, signal, case.random_symbols(nfft, 1))


def setup(case, plans):
    """Preamble, every layout of the case and the tone maps of the given plans."""
    case.preamble()
    case.program_layouts()
    for plan in plans:
        job = plan.job
        nfft = model.nfft_tones(job.nfft_code)
        case.program_tone_map(job.slot, standard_map(case, nfft, job.ngroups), nfft)


def finish_case(case, after):
    case.wait(after, "fw")
    case.counters()
    case.status(idle=True)


def variant(plan, tag, **changes):
    """A job like the plan's with other fields, for jobs that must fail their checks."""
    fields = dict(plan.job.__dict__)
    fields.update(tag=tag, **changes)
    return Plan(model.Job(**fields), None)


# AXI ERRORS


def axi_error_case(name, seed, resp, late):
    what = "SLVERR" if resp == RESP_SLVERR else "DECERR"
    where = "the last beat of the last user's report" if late else "a beat in the middle of a report"
    case = Case(name, seed, "use case 5: %s on %s ends the job with AXI_ERROR within the bound, the shadow "
                "returns to EMPTY, PPDUs on the active bank before and after are exact and the next job "
                "is exact" % (what, where), [11], use_cases=[5])
    first = case.add_job(0x81, [2, 2], 8, 256, 16, 0, "iid", ant_mask=0x0F)
    failing = case.add_job(0x82, [1, 1, 1, 1], 48, 256, 4, 1, "correlated", record=False)
    following = case.add_job(0x83, [2], 6, 512, 16, 2, "unitary", ant_mask=0xF0, frobenius=True)
    user = len(failing.job.users) - 1 if late else 2
    layout = case.layouts[failing.job.users[user].layout]
    if late:
        # the beat of the last bit the job needs
        bit = layout.header_bits + failing.job.ngroups * layout.group_bits - 1
    else:
        bit = layout.header_bits + failing.job.ngroups // 2 * layout.group_bits
    needed = case.error_beat(failing, user, bit, resp)
    setup(case, [first, following])
    case.run_job(first)
    case.signal("first_done", "fw")
    commit(case, first, "first_done", "first_used")

    # the failing job, with a PPDU on the active bank while it runs
    case.wait("first_used", "fw")
    case.stage(failing)
    case.fw("doorbell")
    case.grant(failing)
    case.signal("failing_started", "fw")
    case.error_result(failing, model.JOB_AXI_ERROR, model.error_bound(failing.job.k, needed), bank=failing.bank,
                      singular=None, overflow=None, weight_sat=None)
    case.status_fields(queue=0, results=0, pending=False)
    case.signal("failing_done", "fw")

    active_ppdu(case, first, "failing_started", "during_done")
    case.wait("failing_done", "tones")
    case.txv(case.full_txv(first, bank=failing.bank), model.TXV_EMPTY)
    case.idle(8)
    active_ppdu(case, first, "during_done", "after_done")

    # owed beats arrive within the contract, then the next job keeps the formula
    case.wait("after_done", "fw")
    case.fw("idle 300")
    case.status_fields(queue=0, busy=0, results=0, owed=0)
    case.run_job(following)
    case.signal("following_done", "fw")
    commit(case, following, "following_done", "tones_done")
    finish_case(case, "tones_done")
    return case


# DISPATCH CHECKS


def check_case(name, seed, description, findings, failing_plans):
    """A job on the active bank, jobs that fail their checks, then the next job exact.

    failing_plans(case, base) returns [(plan, status, prepare)], prepare a firmware step or None.
    """
    case = Case(name, seed, description, findings, use_cases=[5])
    first = case.add_job(0x91, [1, 1, 1], 6, 256, 16, 0, "iid", ant_mask=0x77)
    following = case.add_job(0x92, [2, 1], 5, 1024, 16, 1, "correlated", lam=2.0 ** -6)
    failing = failing_plans(case, following)
    setup(case, [first, following])
    case.run_job(first)
    case.signal("first_done", "fw")
    commit(case, first, "first_done", "first_used")

    case.wait("first_used", "fw")
    for plan, status, prepare in failing:
        if prepare is not None:
            prepare()
        case.failed_check(plan, status)
    case.status_fields(queue=0, busy=0, results=0, owed=0)
    case.signal("checks_done", "fw")

    active_ppdu(case, first, "checks_done", "after_done")
    case.wait("after_done", "fw")
    case.run_job(following)
    case.signal("following_done", "fw")
    commit(case, following, "following_done", "tones_done")
    finish_case(case, "tones_done")
    return case


def short_report_case(seed):
    def failing(case, base):
        plans = []
        for user, tag in ((1, 0xA1), (0, 0xA2)):
            users = [model.UserCfg(u.address, u.length, u.layout, u.nc) for u in base.job.users]
            layout = case.layouts[users[user].layout]
            users[user].length = -(-(layout.header_bits + base.job.ngroups * layout.group_bits) // 8) - 1
            plans.append((variant(base, tag, users=users), model.JOB_SHORT_REPORT, None))
        # one group more than the longest report holds
        layouts = [case.layouts[u.layout] for u in base.job.users]
        groups = max(-(-(8 * u.length - layout.header_bits) // layout.group_bits)
                     for u, layout in zip(base.job.users, layouts)) + 1
        plans.append((variant(base, 0xA3, ngroups=groups), model.JOB_SHORT_REPORT, None))
        return plans
    return check_case("err_short_report", seed, "use case 5: reports one byte shorter than their layout "
                      "needs, and a job with more groups than its reports hold, end SHORT_REPORT 9 cycles "
                      "after the doorbell; the active bank and the next job are exact", [], failing)


def bad_mode_case(seed):
    def failing(case, base):
        job = base.job
        users = job.users
        three = [users[0], users[1], model.UserCfg(users[1].address, users[1].length, users[1].layout, 1)]
        wide = model.UserCfg(users[0].address, users[0].length, users[0].layout, 3)
        four = model.UserCfg(users[0].address, users[0].length, users[0].layout, 4)
        changes = [
            dict(ant_mask=0),
            dict(ant_mask=0x03, users=[wide]),  # a user with more streams than Nt
            dict(ant_mask=0x0F, users=three + [users[1]]),  # K = 5 above Nt = 4
            dict(users=[four, four, four]),  # K = 12 above 8
            dict(ngroups=0),
            dict(ngroups=1025),
            dict(nfft_code=5),
            dict(ng_code=5),
            dict(su=True),
        ]
        return [(variant(base, 0xB0 + n, **c), model.JOB_BAD_MODE, None) for n, c in enumerate(changes)]
    return check_case("err_bad_mode", seed, "use case 5: jobs with a zero antenna mask, a user wider than "
                      "Nt, K above Nt, K above 8, Ngroups 0 and 1,025, FFT and grouping codes of 5 and SU "
                      "with two users end BAD_MODE; the active bank and the next job are exact", [], failing)


def bad_layout_case(seed):
    def failing(case, base):
        job = base.job
        user = job.users[0]
        entries = case.layouts[user.layout].entries
        spare = [index for index in range(model.NLAYOUT) if case.layouts[index] is None]

        def program(index, regs):
            def step():
                case.layouts[index] = regs
                base_address = REG_LAYOUT_BASE + 8 * index
                case.write(base_address, regs.cfg_word)
                case.write(base_address + 4, regs.group_word)
                padded = regs.entries + [0] * (len(regs.entries) % 2)
                for j in range(len(padded) // 2):
                    word = padded[2 * j] | (padded[2 * j + 1] << 16)
                    case.write(descriptor_address(index, j), word)
            return step

        # four-bit skip fields until the users' fields need one slot more than the period has
        others = sum(-(-case.layouts[u.layout].num_fields // 2) for u in job.users[1:])
        skips = [(2 << 14) | (3 << 10)] * (2 * (job.period - others + 1) - len(entries))
        wide_bits = case.layouts[user.layout].group_bits + 4 * len(skips)
        regs = [model.LayoutRegs([], 16, 100), model.LayoutRegs(list(entries), 16, 0),
                model.LayoutRegs(list(entries) + skips, 16, wide_bits)]

        # header and group bits past the range, then the user's own fields one bit longer than its group
        for n in range(3, 6):
            own = case.layouts[job.users[n % len(job.users)].layout]
            bits = model.layout_bits(own)
            regs.append([model.LayoutRegs(list(own.entries), model.MAX_LAYOUT_BITS + 1, own.group_bits),
                         model.LayoutRegs(list(own.entries), own.header_bits, model.MAX_LAYOUT_BITS + 1),
                         model.LayoutRegs(list(own.entries), own.header_bits, bits - 1)][n - 3])
        plans = []
        for n, layout in enumerate(regs):
            index = spare[n % len(spare)]
            users = [model.UserCfg(u.address, u.length, u.layout, u.nc) for u in job.users]
            users[n % len(users)].layout = index
            plans.append((variant(base, 0xC1 + n, users=users), model.JOB_BAD_LAYOUT, program(index, layout)))
        return plans
    return check_case("err_bad_layout", seed, "use case 5: jobs naming a layout with no fields, one with "
                      "no group bits, one whose fields do not fit the group period, one of 1,025 header "
                      "bits, one of 1,025 group bits and one whose field widths add up to one bit more than "
                      "its group bits end BAD_LAYOUT; the active bank and the next job are exact", [],
                      failing)


# STALE CSI


def stale_job_case(seed):
    case = Case("err_stale_job", seed, "use case 5: a job queued behind a running one is older than "
                "CSI_MAX_AGE when it is taken and ends STALE, the running job and the active bank are "
                "untouched, then the next job is exact", [], use_cases=[5])
    first = case.add_job(0xD1, [1, 1], 4, 256, 16, 0, "iid", ant_mask=0x0F)
    running = case.add_job(0xD2, [2, 2], 12, 512, 16, 1, "correlated")
    following = case.add_job(0xD3, [3], 5, 256, 16, 2, "unitary", ant_mask=0x3F)
    stale = variant(running, 0xD4)
    setup(case, [first, running, following])
    case.run_job(first)
    case.signal("first_done", "fw")
    commit(case, first, "first_done", "first_used")

    # the running job is taken at once, the queued one only after it ends, long past the limit
    age = 300
    assert model.T0 > age
    case.wait("first_used", "fw")
    case.set_csi_max_age(age)
    case.stage(running)
    case.fw("doorbell")
    case.grant(running)
    case.write(REG_JOB_ID, stale.job.tag)
    case.fw("doorbell")
    case.fw("idle 20")
    case.status_fields(queue=1, busy=1, results=0)
    case.fw("wait_irq %d" % case.timeout(running))
    case.finish(running)
    case.fw("idle %d" % (model.TAKE_LAT + model.CHECK_LAT + 20))
    case.job_error(stale, model.JOB_STALE)
    case.status_fields(queue=0, busy=0, results=2)
    case.plan_result(running, cycles_doorbell=model.job_time(running.job.k, running.job.ngroups))
    case.result_read(stale.job.tag, model.JOB_STALE, cycles_dispatch=0)
    case.clear_irq()
    case.read(REG_RESULT_INFO, 0)
    case.set_csi_max_age(0xFFFFFFFF)
    case.signal("checks_done", "fw")

    active_ppdu(case, first, "checks_done", "after_done")
    commit(case, running, "after_done", "running_used")
    case.wait("running_used", "fw")
    case.run_job(following)
    case.signal("following_done", "fw")
    commit(case, following, "following_done", "tones_done")
    finish_case(case, "tones_done")
    return case


def stale_txv_case(seed):
    case = Case("err_stale_txv", seed, "use case 5: with CSI_MAX_AGE below the age of both banks, TX vectors "
                "are refused STALE and leave the pending queue as it was, a vector accepted before still "
                "serves its PPDU, and after the limit is raised the next vector is accepted", [],
                use_cases=[5])
    first = case.add_job(0xE1, [1, 1, 1, 1], 6, 512, 16, 0, "iid")
    second = case.add_job(0xE2, [2], 4, 256, 16, 1, "unitary", ant_mask=0x0F)
    setup(case, [first, second])
    case.run_job(first)
    case.signal("first_done", "fw")
    commit(case, first, "first_done", "first_used")
    case.wait("first_used", "fw")
    case.run_job(second)
    case.signal("second_done", "fw")

    # one vector accepted while the limit is still open
    case.wait("second_done", "tones")
    case.txv(case.full_txv(first), model.TXV_OK)
    case.idle(8)
    case.signal("accepted", "tones")
    case.wait("accepted", "fw")
    case.status_fields()
    case.set_csi_max_age(200)
    case.signal("limited", "fw")

    # both banks are older than 200 cycles by now
    case.wait("limited", "tones")
    case.tsf_now = 1 << 20
    case.txv(case.full_txv(second), model.TXV_STALE)
    case.idle(6)
    case.txv(case.full_txv(first), model.TXV_STALE)
    case.idle(6)
    case.txv(model.TxVector(second.bank, second.job.nfft_code, 0x0F, [0], [5]), model.TXV_MALFORMED)
    case.ppdu_gap()
    cfg = case.ppdu(case.random_symbols(512, 1))
    assert cfg.bank == first.bank
    case.idle(4)
    cfg = case.ppdu(case.random_symbols(256, 1))
    assert cfg.muted
    case.idle(DRAIN)
    case.signal("refused", "tones")

    case.wait("refused", "fw")
    case.status_fields(muted=True)
    case.set_csi_max_age(0xFFFFFFFF)
    case.signal("opened", "fw")
    case.tsf_now = 0
    commit(case, second, "opened", "tones_done", case.random_symbols(256, 2))
    finish_case(case, "tones_done")
    return case


def stale_burst_case(seed):
    case = Case("err_stale_burst", seed, "five stale jobs back to back behind a running job, with the result "
                "FIFO full and firmware reading results late: every result arrives in order, none is lost, "
                "the active bank and the next job are exact", [9], use_cases=[5])
    first = case.add_job(0xF1, [1, 2], 5, 256, 16, 0, "iid", ant_mask=0x3C)
    running = case.add_job(0xF2, [1, 1, 1, 1], 10, 256, 16, 1, "correlated", ant_mask=0xF0)
    following = case.add_job(0xF3, [2, 2], 4, 512, 16, 2, "iid")
    stale = [variant(running, 0xF4 + n) for n in range(5)]
    setup(case, [first, running, following])
    case.run_job(first)
    case.signal("first_done", "fw")
    commit(case, first, "first_done", "first_used")

    # four stale jobs fill the queue while the running job holds the engine
    age = 300
    case.wait("first_used", "fw")
    case.set_csi_max_age(age)
    case.stage(running)
    case.fw("doorbell")
    case.grant(running)
    case.fw("idle 10")
    for plan in stale[:4]:
        case.write(REG_JOB_ID, plan.job.tag)
        case.fw("doorbell")
    case.status_fields(queue=4, busy=1, results=0)
    case.fw("wait_irq %d" % case.timeout(running))
    case.finish(running)

    # three stale results fill the FIFO behind the running job's, the fourth holds the engine
    case.fw("idle 100")
    case.write(REG_JOB_ID, stale[4].job.tag)
    case.fw("doorbell")
    case.fw("idle 400")
    case.status_fields(queue=1, busy=1, results=4)
    for plan in stale:
        case.job_error(plan, model.JOB_STALE)
    case.plan_result(running, cycles_doorbell=model.job_time(running.job.k, running.job.ngroups))
    for plan in stale:
        case.fw("idle 30")
        case.result_read(plan.job.tag, model.JOB_STALE, cycles_dispatch=0)
    case.status_fields(queue=0, busy=0, results=0)
    case.clear_irq()
    case.read(REG_RESULT_INFO, 0)
    case.set_csi_max_age(0xFFFFFFFF)
    case.signal("checks_done", "fw")

    active_ppdu(case, first, "checks_done", "after_done")
    commit(case, running, "after_done", "running_used")
    case.wait("running_used", "fw")
    case.run_job(following)
    case.signal("following_done", "fw")
    commit(case, following, "following_done", "tones_done")
    finish_case(case, "tones_done")
    return case


# ABORT AND FLUSH


def abort_case(seed):
    latency = (1500, 2000)
    case = Case("err_abort_slow", seed, "abort with eight reads outstanding at %d to %d cycles, beyond the "
                "contract: the job ends ABORTED %d cycles after the write, STATUS shows beats owed, the next "
                "job waits for them and is exact, and the active bank is untouched" % (
                    latency[0], latency[1], model.ERR_LAT), [11], use_cases=[5])
    case.memory_options.append("latency %d %d" % latency)
    first = case.add_job(0x61, [1], 4, 256, 16, 0, "iid", ant_mask=0x0F)
    aborted = case.add_job(0x62, [1] * 8, 32, 256, 16, 1, "iid", record=False)
    following = case.add_job(0x63, [2], 3, 256, 16, 2, "correlated", ant_mask=0x33)
    setup(case, [first, following])

    # every read takes longer than T0, so the first group slot is always skipped
    assert latency[0] > model.T0
    case.stage(first)
    case.fw("doorbell")
    case.grant(first)
    slow_job(case, first, latency)
    case.signal("first_done", "fw")
    commit(case, first, "first_done", "first_used")

    case.wait("first_used", "fw")
    case.stage(aborted)
    case.fw("doorbell")
    case.grant(aborted)
    case.fw("idle 200")
    case.status_fields(queue=0, busy=1, results=0)
    case.write(REG_CTRL, CTRL_ABORT)
    case.fw("wait_irq %d" % (model.ERR_LAT + model.PUSH_TO_IRQ))
    # from the doorbell's access cycle: the idle, one read and the abort write
    span = 1 + 200 + APB_READ_CYCLES + APB_SETUP_CYCLES + model.ERR_LAT + model.PUSH_TO_IRQ
    case.fw("expect_job_cycles %d" % span)
    case.job_error(aborted, model.JOB_ABORTED)
    case.status_fields(queue=0, busy=1, results=1, owed=1)
    case.result_read(aborted.job.tag, model.JOB_ABORTED, aborted.bank, singular=None, overflow=None,
                     weight_sat=None, cycles_doorbell=span, slot_delay=None)
    case.clear_irq()

    # the next job is queued at once but dispatched only when no beat is owed
    case.stage(following)
    case.fw("doorbell")
    case.status_fields(queue=1, busy=1, owed=1)
    case.grant(following)
    case.signal("aborted", "fw")
    slow_job(case, following, latency, formula=False)
    case.signal("following_done", "fw")

    active_ppdu(case, first, "aborted", "after_done")
    commit(case, following, "following_done", "tones_done")
    finish_case(case, "tones_done")
    return case


def slow_job(case, plan, latency, formula=True):
    """Wait for a job on a memory slower than its contract and check it with the slot count."""
    job = plan.job
    longest = model.T0 + (job.ngroups + 4) * (latency[1] + 64) + model.JOB_OVERHEAD_MAX + 2 * latency[1]
    case.fw("wait_irq %d" % longest)
    case.slot_result(plan, formula=formula)


def slow_memory_case(seed):
    latency = (700, 900)
    case = Case("mem_slow_slots", seed, "memory latency of %d to %d cycles, beyond the contract: group "
                "slots are skipped, the weights are exact, the status is OK and the job time equals the "
                "formula plus P times RESULT_SLOT_DELAY; TX vectors naming the bank being written are "
                "refused BUSY" % latency, [], use_cases=[2])
    case.memory_options.append("latency %d %d" % latency)
    assert latency[0] > model.T0
    plan = case.add_job(0x6A, [1, 1, 2], 24, 512, 16, 3, "correlated", ant_mask=0xF3)
    setup(case, [plan])
    case.stage(plan)
    case.fw("doorbell")
    case.grant(plan)
    case.signal("started", "fw")

    # no read returns before T0, so the bank is still being written
    case.wait("started", "tones")
    case.idle(100)
    busy = case.full_txv(plan)
    for _ in range(3):
        case.txv(busy, model.TXV_BUSY)
        case.idle(150)

    slow_job(case, plan, latency)
    case.signal("done", "fw")
    commit(case, plan, "done", "tones_done")
    finish_case(case, "tones_done")
    return case


def flush_case(seed):
    case = Case("err_flush_queue", seed, "flush with four jobs queued behind a running one and a doorbell "
                "right after it: the doorbell finds the queue still full, the running job completes, the "
                "four flushed jobs push ABORTED in order, the fourth waits for a free result entry, the "
                "active bank is untouched and the next job is exact", [9, 1], use_cases=[5])
    first = case.add_job(0x70, [1, 1], 4, 256, 16, 2, "unitary", ant_mask=0x03)
    running = case.add_job(0x71, [1, 1, 1, 1, 1, 1], 24, 1024, 16, 0, "iid", ant_mask=0x7E)
    following = case.add_job(0x76, [2, 1], 6, 256, 16, 1, "unitary", ant_mask=0x0F)
    flushed = [variant(running, 0x72 + n) for n in range(4)]
    setup(case, [first, running, following])
    case.run_job(first)
    case.signal("first_done", "fw")
    commit(case, first, "first_done", "first_used")

    case.wait("first_used", "fw")
    case.stage(running)
    case.fw("doorbell")
    case.grant(running)
    case.fw("idle 10")
    for plan in flushed:
        case.write(REG_JOB_ID, plan.job.tag)
        case.fw("doorbell")
    case.status_fields(queue=4, busy=1, results=0)
    case.stage(following)
    case.write(REG_CTRL, CTRL_FLUSH)
    # flushed jobs leave the queue only when they are taken, after the running job
    case.fw("doorbell_err")
    case.faults |= 1 << FAULT_DOORBELL_FULL
    case.status_fields(queue=4, busy=1, results=0)

    # the running job pushes first, then three flushed jobs, and the fourth waits
    late = model.job_time_bound(running.job.k, running.job.ngroups) + 200
    case.fw("idle %d" % late)
    case.finish(running)
    case.status_fields(queue=0, busy=1, results=4)
    case.read(REG_IRQ_STATUS, 1, 1)
    case.fw("doorbell")
    case.status_fields(queue=1, busy=1, results=4)
    case.plan_result(running, cycles_doorbell=model.job_time(running.job.k, running.job.ngroups))
    for plan in flushed:
        case.job_error(plan, model.JOB_ABORTED)
        case.fw("idle 20")
        case.result_read(plan.job.tag, model.JOB_ABORTED, cycles_dispatch=0)
    case.clear_irq()
    case.read(REG_RESULT_INFO, 0)
    # the next job is taken but waits for the running job's READY bank to be committed
    case.status_fields(queue=0, busy=1, results=0, owed=0)
    case.signal("flushed", "fw")

    active_ppdu(case, first, "flushed", "after_done")
    commit(case, running, "after_done", "running_used")
    case.wait("running_used", "fw")
    case.grant(following)
    case.wait_job(following, formula=False)
    case.signal("following_done", "fw")
    commit(case, following, "following_done", "tones_done")
    finish_case(case, "tones_done")
    return case


# SINGULAR GROUPS


def singular_case(seed):
    case = Case("err_singular_g250", seed, "singular groups, among them two users with identical V and "
                "lambda = 0, get matched-filter weights and are counted; then a job of 250 groups whose last "
                "batch is not full flags exactly the groups the model flags", [8], use_cases=[3, 5])
    # users of one parity share a layout and its codebook, so their quantised V are identical too
    last = [(g, 0, 2) for g in range(240, 252)] + [(g, 1, 3) for g in range(0, 252, 17)]
    singular = case.add_job(0x51, [1, 1, 1, 1], 252, 1024, 4, 0, "iid", lam=0.0, threshold=2.0 ** -10,
                            identical=last)
    groups = case.add_job(0x52, [1, 1, 1, 1], 250, 1024, 4, 1, "correlated", lam=0.0, threshold=2.0 ** -10,
                          identical=[(3, 0, 2), (101, 1, 3)])
    assert singular.result.singular == len(last) and groups.result.singular == 2
    setup(case, [singular, groups])
    case.run_job(singular)
    case.signal("singular_done", "fw")
    commit(case, singular, "singular_done", "singular_used")
    case.wait("singular_used", "fw")
    case.run_job(groups)
    case.signal("groups_done", "fw")
    commit(case, groups, "groups_done", "tones_done")
    finish_case(case, "tones_done")
    return case


def cases():
    return {
        "err_slverr_mid_job": lambda seed: axi_error_case("err_slverr_mid_job", seed, RESP_SLVERR, False),
        "err_decerr_last_beat": lambda seed: axi_error_case("err_decerr_last_beat", seed, RESP_DECERR, True),
        "err_short_report": short_report_case,
        "err_bad_mode": bad_mode_case,
        "err_bad_layout": bad_layout_case,
        "err_stale_job": stale_job_case,
        "err_stale_txv": stale_txv_case,
        "err_stale_burst": stale_burst_case,
        "err_abort_slow": abort_case,
        "err_flush_queue": flush_case,
        "err_singular_g250": singular_case,
        "mem_slow_slots": slow_memory_case,
    }
