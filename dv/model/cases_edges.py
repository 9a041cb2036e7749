import czf_channel as ch
import czf_model as model
from cases_cover import add_job_with_layout
from cases_recovery import active_ppdu, commit, finish_case, setup
from make_case import (
    APB_READ_CYCLES, APB_WRITE_CYCLES, CTRL_ABORT, FAULT_DOORBELL_FULL, REG_CTRL, REG_JOB_GROUPS, REG_JOB_ID,
    REPORT_BASE, REPORT_REGION, RESP_SLVERR, Case, Plan, standard_map)

CTRL_RELEASE = (1 << 3, 1 << 4)
# The czf_wprod architecture note (section Latency) puts the first X row of a group 162 + 4P cycles
# before the write of the group's word.
X_ROW_LEAD = 162
X_ROW_LEAD_PERIODS = 4
# Reads of one result before its pop: info, saturation and the two cycle counts. The slot delay and
# the limited count are left out, so that the results drain faster than the queued jobs push them.
RESULT_READS = 4


def read_results(case, start, results):
    """Read and pop results in order, the first command's setup in cycle `start`.

    results: (push cycle, read) pairs, read a function that issues the reads and the pop. Asserts that
    each result is pushed before it is read and that no push finds the FIFO full.
    """
    setup_cycle = start
    pops = []
    for push, read in results:
        assert setup_cycle > push
        read()
        setup_cycle += RESULT_READS * APB_READ_CYCLES + APB_WRITE_CYCLES
        pops.append(setup_cycle - 1)
    for push, _ in results:
        held = sum(1 for other, _ in results if other < push) - sum(1 for pop in pops if pop < push)
        assert held < model.RESULT_FIFO_DEPTH
    return setup_cycle


# DOORBELL IN THE TAKE CYCLE


def doorbell_take_case(seed):
    offsets = range(-3, 4)
    case = Case("cover_doorbell_at_take", seed, "c_doorbell_at_take, c_doorbell_refused: four failing jobs "
                "queued behind a running one, and a fifth doorbell swept from 3 cycles before to 3 cycles "
                "after the take of the first queued job, one offset a round; a doorbell up to and in the take "
                "cycle finds the queue full and is refused, a later one is queued and runs, and every result "
                "and cycle count is exact", [9])
    runs = [case.add_job(0x10 + n, [1], 2, 256, 16, 0, "iid", ant_mask=0x03, record=n == len(offsets) - 1)
            for n in range(len(offsets))]
    setup(case, runs[-1:])

    # cycles are counted from the access cycle of each round's first doorbell
    for n, (plan, offset) in enumerate(zip(runs, offsets)):
        job = plan.job
        case.fw("# doorbell %d cycles from the take" % offset)
        case.stage(plan)
        case.fw("doorbell")
        case.grant(plan)
        job_time = model.job_time(job.k, job.ngroups)
        push = job_time - model.T_DONE + 1
        take = push + model.PUSH_TO_TAKE

        # four jobs with no groups fill the queue
        case.write(REG_JOB_GROUPS, 0)
        access = APB_WRITE_CYCLES
        queued = []
        for k in range(model.JOB_QUEUE_DEPTH):
            case.write(REG_JOB_ID, 0x80 + 8 * n + k)
            case.fw("doorbell")
            access += 2 * APB_WRITE_CYCLES
            queued.append((0x80 + 8 * n + k, access))
        late = 0x80 + 8 * n + model.JOB_QUEUE_DEPTH
        case.write(REG_JOB_ID, late)
        case.status_fields(queue=model.JOB_QUEUE_DEPTH, busy=1, results=0)
        access += APB_WRITE_CYCLES + APB_READ_CYCLES

        # the queue count is taken at the start of the cycle, so the take frees no entry in its own cycle
        bell = take + offset
        case.fw("idle %d" % (bell - access - APB_WRITE_CYCLES))
        refused = bell <= take
        if refused:
            case.fw("doorbell_err")
            case.faults |= 1 << FAULT_DOORBELL_FULL
        else:
            case.fw("doorbell")
            queued.append((late, bell))

        # each queued job fails BAD_MODE and the next is taken in the cycle after its push
        checked = []
        free = take
        for tag, doorbell in queued:
            started = max(free, doorbell + model.TAKE_LAT)
            done = started + model.CHECK_LAT
            checked.append((tag, doorbell, done))
            free = done + model.PUSH_TO_TAKE
            failing = Plan(model.Job(tag, job.ant_mask, job.users, 0), None)
            assert model.check_job(failing.job, case.layouts) == model.JOB_BAD_MODE
            case.job_error(failing, model.JOB_BAD_MODE)

        start = take + 4
        case.fw("idle %d" % (start - 1 - bell))
        case.finish(plan)
        results = [(push, lambda: case.plan_result(plan, cycles_doorbell=job_time, slot_delay=None, limited=None))]
        for tag, doorbell, done in checked:
            cycles = done + model.PUSH_TO_IRQ - doorbell
            results.append((done, (lambda t, c: lambda: case.result_read(
                t, model.JOB_BAD_MODE, cycles_doorbell=c, cycles_dispatch=0, slot_delay=None,
                limited=None))(tag, cycles)))
        read_results(case, start, results)
        case.clear_irq()
        case.status_fields(queue=0, busy=0, results=0, owed=0)

        # the bank goes back to EMPTY for the next round, and the last one is committed
        if n + 1 < len(runs):
            case.write(REG_CTRL, CTRL_RELEASE[plan.bank])
            case.table.release(plan.bank)
            assert case.table.state[plan.bank] == model.BANK_EMPTY
            case.status()
    case.signal("runs_done", "fw")

    commit(case, runs[-1], "runs_done", "tones_done")
    finish_case(case, "tones_done")
    return case


# ABORT AND ERROR BEAT


def abort_error_case(seed):
    offsets = range(-2, 3)
    beat_after_grant = 250
    case = Case("cover_abort_error_sweep", seed, "c_abort_with_error, c_abort_running, c_axi_error_running: "
                "the first report beat of a job answers SLVERR %d cycles after the grant, and an abort is "
                "swept from 2 cycles before to 2 cycles after it, one offset a job; an earlier abort ends the "
                "job ABORTED and the beat is discarded, an abort in the cycle of the beat or later leaves it "
                "AXI_ERROR, every result and cycle count is exact, and the next job is exact" % beat_after_grant,
                [11], use_cases=[5])
    jobs = [case.add_job(0x20 + n, [1], 8, 256, 16, 0, "iid", ant_mask=0x03, record=False)
            for n in range(len(offsets))]
    following = case.add_job(0x2F, [1, 1], 6, 256, 16, 1, "correlated", ant_mask=0x0F)
    setup(case, [following])

    # cycles are counted from each doorbell's access cycle; the beat's read follows the grant, so the
    # beat stays within the memory contract
    beat = model.T_GRANT + beat_after_grant
    assert beat_after_grant < 256 and beat_after_grant + model.ERR_LAT < model.T0
    for n, (plan, offset) in enumerate(zip(jobs, offsets)):
        job = plan.job
        name = "beat%d" % n
        case.error_beat(plan, 0, 0, RESP_SLVERR)
        address = job.users[0].address & ~15
        case.memory_options.append("hold %x %s %d" % (address, name, beat - 1))
        case.fw("# abort %d cycles from the error beat" % offset)
        case.stage(plan)
        case.fw("doorbell")
        case.grant(plan)
        case.signal(name, "fw")
        abort = beat + offset
        case.fw("idle %d" % (abort - APB_WRITE_CYCLES))
        case.write(REG_CTRL, CTRL_ABORT)

        # an error beat in the cycle of the abort wins, and an abort after the beat finds the job ended
        status = model.JOB_ABORTED if offset < 0 else model.JOB_AXI_ERROR
        end = abort if offset < 0 else beat
        cycles = end + model.ERR_LAT + model.PUSH_TO_IRQ
        case.error_result(plan, status, cycles + 20, cycles, bank=plan.bank, cycles_dispatch=cycles - model.T_GRANT)

        # owed beats drain within the contract
        case.fw("idle 400")
        case.status_fields(queue=0, busy=0, results=0, owed=0)

    case.run_job(following)
    case.signal("following_done", "fw")
    commit(case, following, "following_done", "tones_done")
    finish_case(case, "tones_done")
    return case


# EQUAL REPORT SHARES


def shares_case(seed):
    header_bits = model.MAX_LAYOUT_BITS
    case = Case("mem_equal_shares", seed, "layouts outside the job-time conditions, so the report buffer "
                "is split in equal shares: one single-stream user with 1,024 header and 1,024 group bits, "
                "then eight single-stream users with 1,024 header and 400 group bits, every report just "
                "below a 4 KB boundary and every read at the 256-cycle limit; both jobs end OK with exact "
                "weights and take the formula plus P for each slot that RESULT_SLOT_DELAY counts", [],
                use_cases=[2])
    case.memory_options.append("latency 256 256")

    def padded(group_bits):
        def layout(nt, nc, user):
            fields = ch.make_layout(nt, nc, ch.CODEBOOKS[user % 2])
            return ch.make_layout(nt, nc, ch.CODEBOOKS[user % 2], header_bits=header_bits,
                                  pad_bits=group_bits - fields.group_bits)
        return layout

    def boundary(users):
        case.regions += users
        return [REPORT_BASE + (case.regions - u) * REPORT_REGION - (4 if u % 2 else 8) for u in range(users)]

    single = add_job_with_layout(case, padded(model.MAX_LAYOUT_BITS), 0x31, [1], 40, 256, 4, 0, "iid",
                                 ant_mask=0x0F, addresses=boundary(1))
    eight = add_job_with_layout(case, padded(400), 0x32, [1] * 8, 24, 256, 8, 1, "correlated",
                                addresses=boundary(8))
    for plan in (single, eight):
        layouts = [case.layouts[u.layout] for u in plan.job.users]
        assert not model.meets_job_time_conditions(plan.job.period, layouts)
        assert model.equal_shares(plan.job.period, [layout.group_bits for layout in layouts])
    setup(case, [single, eight])

    for n, plan in enumerate((single, eight)):
        job = plan.job
        case.stage(plan)
        case.fw("doorbell")
        case.grant(plan)
        case.fw("wait_irq %d" % (model.job_time(job.k, job.ngroups, job.ngroups + 8) + 2000))

        # the job time and the counters follow the number of skipped slots that the block reports
        case.slot_result(plan, skipped=False)
        case.signal("job%d_done" % n, "fw")
        commit(case, plan, "job%d_done" % n, "job%d_used" % n)
        case.wait("job%d_used" % n, "fw")
    case.counters()
    case.status(idle=True)
    return case


# ABORT WHILE CZF_WPROD TAKES X ROWS


def x_rows_offset(job, group):
    """Doorbell access cycle to the cycle in which row 0 of the group's X reaches czf_wprod."""
    word_write = model.job_time(job.k, group + 1) - model.T_DONE
    return word_write - X_ROW_LEAD - X_ROW_LEAD_PERIODS * job.period


def abort_x_rows_case(seed):
    group = 3
    k = 8
    offsets = range(-1, k + 1)
    shapes = ([2, 2, 2, 2], [1] * 8, [4, 4])
    channels = ("iid", "correlated", "unitary")
    case = Case("cover_abort_x_rows", seed, "c_abort_x_rows, cg_abort.x_row: an abort swept from the cycle "
                "before to the cycle after the %d X rows of group %d reaching czf_wprod, one offset a round; "
                "each aborted job ends ABORTED %d cycles after the write with its bank EMPTY, a PPDU on the "
                "active bank is exact, and the next job keeps the formula time and writes exact weights" % (
                    k, group, model.ERR_LAT), [], use_cases=[5])
    first = case.add_job(0x80, [4, 4], 3, 256, 16, 0, "iid")
    rounds = []
    for n in range(len(offsets)):
        aborted = case.add_job(0x90 + n, shapes[n % 3], 6, 256, 16, 1, channels[n % 3], record=False)
        following = case.add_job(0xA0 + n, shapes[(n + 1) % 3], 3, 256, 16, 0, channels[(n + 2) % 3])
        assert aborted.job.k == following.job.k == k
        rounds.append((aborted, following))
    setup(case, [first])
    case.run_job(first)
    case.signal("first_done", "fw")
    commit(case, first, "first_done", "first_used")
    case.wait("first_used", "fw")

    # cycles are counted from each doorbell's access cycle
    previous = first
    for n, ((aborted, following), offset) in enumerate(zip(rounds, offsets)):
        job = aborted.job
        assert group < job.ngroups - 1
        abort = x_rows_offset(job, group) + offset
        case.fw("# abort %d cycles from X row 0 of group %d" % (offset, group))
        case.stage(aborted)
        case.fw("doorbell")
        case.grant(aborted)
        case.fw("idle %d" % (abort - APB_WRITE_CYCLES))
        case.write(REG_CTRL, CTRL_ABORT)
        cycles = abort + model.ERR_LAT + model.PUSH_TO_IRQ
        case.error_result(aborted, model.JOB_ABORTED, cycles + 20, cycles, bank=aborted.bank, singular=None,
                          overflow=None, weight_sat=None, cycles_dispatch=cycles - model.T_GRANT)
        assert case.table.state[aborted.bank] == model.BANK_EMPTY

        # owed beats drain within the contract, and the active bank still holds the previous weights
        case.fw("idle 300")
        case.status_fields(queue=0, busy=0, results=0, owed=0)
        case.signal("aborted%d" % n, "fw")
        active_ppdu(case, previous, "aborted%d" % n, "active%d" % n)
        case.wait("active%d" % n, "fw")

        case.run_job(following)
        case.signal("following%d" % n, "fw")
        commit(case, following, "following%d" % n, "used%d" % n)
        case.wait("used%d" % n, "fw")
        previous = following
    case.counters()
    case.status(idle=True)
    return case


# SKIP FIELDS AHEAD OF THE FIRST ANGLE


def skips_layout(nt, nc, before, after=0):
    """Every angle of (nt, nc) in 802.11 order with skip fields of 1 to 9 bits before and after."""
    b_psi, b_phi = ch.CODEBOOKS[1]
    fields = [ch.Field(ch.FIELD_SKIP, 1 + n * 5 % 9) for n in range(before)]
    for kind, row, col in ch.angle_order(nt, nc):
        fields.append(ch.Field(kind, b_phi if kind == ch.FIELD_PHI else b_psi, row, col))
    fields += [ch.Field(ch.FIELD_SKIP, 1 + n * 7 % 9) for n in range(after)]
    return ch.Layout(fields, 24, sum(f.width for f in fields) + 4)


# streams, skip fields before and after the first user's angles, groups
SKIP_JOBS = [
    ([1], 2, 0, 12),
    ([4], 10, 0, 12),
    ([4], 0, 10, 12),
    ([4, 4], 40, 0, 20),
    ([4, 4], 0, 40, 20),
]


def skips_ahead_case(seed):
    case = Case("job_skips_ahead", seed, "jobs whose first user's layout starts with skip fields ahead of its "
                "first angle (2 at K = 1, 10 at K = 4 and 40 at K = 8, where the fields fill P), each beside "
                "the same job with the skip fields after the angles: every job time equals the formula, and "
                "the weights of the probe PPDUs are exact", [2])
    plans = []
    for n, (streams, before, after, groups) in enumerate(SKIP_JOBS):
        layouts = [skips_layout(8, streams[0], before, after)]
        layouts += [ch.make_layout(8, nc, ch.CODEBOOKS[0], header_bits=16, pad_bits=3) for nc in streams[1:]]
        plan = case.add_job(0x21 + n, streams, groups, 256, 16, n % 4, "iid", ant_mask=0xFF, layouts=layouts)
        assert model.meets_job_time_conditions(plan.job.period, [case.layouts[u.layout] for u in plan.job.users])
        plans.append(plan)
    first = case.layouts[plans[-2].job.users[0].layout]
    pairs = sum(-(-case.layouts[u.layout].num_fields // 2) for u in plans[-2].job.users)
    assert first.num_fields == 84 and pairs == plans[-2].job.period

    setup(case, plans[:4])
    for n, plan in enumerate(plans):
        if n == 4:
            case.program_tone_map(plan.job.slot, standard_map(case, 256, plan.job.ngroups), 256)
        case.run_job(plan)
        case.signal("job%d_done" % n, "fw")
        commit(case, plan, "job%d_done" % n, "job%d_used" % n)
        case.wait("job%d_used" % n, "fw")
    case.counters()
    case.status(idle=True)
    return case


def cases():
    return {
        "job_skips_ahead": skips_ahead_case,
        "mem_equal_shares": shares_case,
        "cover_doorbell_at_take": doorbell_take_case,
        "cover_abort_error_sweep": abort_error_case,
        "cover_abort_x_rows": abort_x_rows_case,
    }
