import czf_model as model
from cases_recovery import commit, finish_case, setup
from make_case import (
    APB_CYCLES, FAULT_DOORBELL_FULL, REG_CTRL, REG_JOB_GROUPS, REG_JOB_ID, Case, Plan)

CTRL_RELEASE = (1 << 3, 1 << 4)
RESULT_READ_COMMANDS = 6  # info, saturation, two cycle counts, slot delay, pop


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
        setup_cycle += RESULT_READ_COMMANDS * APB_CYCLES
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
        access = APB_CYCLES
        queued = []
        for k in range(model.JOB_QUEUE_DEPTH):
            case.write(REG_JOB_ID, 0x80 + 8 * n + k)
            case.fw("doorbell")
            access += 2 * APB_CYCLES
            queued.append((0x80 + 8 * n + k, access))
        late = 0x80 + 8 * n + model.JOB_QUEUE_DEPTH
        case.write(REG_JOB_ID, late)
        case.status_fields(queue=model.JOB_QUEUE_DEPTH, busy=1, results=0)
        access += 2 * APB_CYCLES

        # the queue count is taken at the start of the cycle, so the take frees no entry in its own cycle
        bell = take + offset
        case.fw("idle %d" % (bell - access - APB_CYCLES))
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
        results = [(push, lambda: case.plan_result(plan, cycles_doorbell=job_time))]
        for tag, doorbell, done in checked:
            cycles = done + model.PUSH_TO_IRQ - doorbell
            results.append((done, (lambda t, c: lambda: case.result_read(t, model.JOB_BAD_MODE, cycles_doorbell=c,
                                                                         cycles_dispatch=0))(tag, cycles)))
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


def cases():
    return {
        "cover_doorbell_at_take": doorbell_take_case,
    }
