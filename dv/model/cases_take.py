import czf_model as model
from cases_recovery import commit, finish_case, setup
from cases_sel import held_words, iid_vs, new_job, new_table, place, predict, program_table, sel_result, stage_sel
from make_case import (
    APB_READ_CYCLES, APB_SETUP_CYCLES, APB_WRITE_CYCLES, CTRL_ABORT, CTRL_FLUSH, DESC_WINDOW_BASE, FAULT_JOB_ERROR,
    REG_CTRL, REG_FAULT, REG_IRQ_STATUS, REG_RESULT_INFO, Case)

CTRL_RELEASE = (1 << 3, 1 << 4)
IRQ_DONE = 1 << 0
IRQ_FAULT = 1 << 1
REG_SEL_MIN_METRIC = 0x644

# Every read is issued at least this many cycles before its last beat, so a read issued by a job
# keeps STATUS bit 16 high well past the cycles in which the cases look at it.
LATENCY = (200, 256)


# FIRMWARE CLOCK


def command_cycles(line):
    words = line.split()
    if not words or words[0].startswith("#"):
        return 0
    if words[0] in ("write", "doorbell"):
        return APB_WRITE_CYCLES
    if words[0] == "read":
        assert int(words[1], 16) < DESC_WINDOW_BASE, "a table read has more wait states"
        return APB_READ_CYCLES
    if words[0] == "idle":
        return int(words[1])
    raise AssertionError("no fixed length: " + line)


class Clock:
    """Firmware cycles from the access cycle of the last command written so far, which is cycle 0."""

    def __init__(self, case):
        self.case = case
        self.mark = len(case.firmware)

    @property
    def setup(self):
        """Cycle of the next command's setup phase."""
        return 1 + sum(command_cycles(line) for line in self.case.firmware[self.mark:])

    @property
    def last_access(self):
        return self.setup - 1

    def idle_to(self, setup):
        wait = setup - self.setup
        assert wait >= 0, "the firmware is already past cycle %d" % setup
        if wait:
            self.case.fw("idle %d" % wait)

    def write_at(self, access, address, data):
        self.idle_to(access - APB_SETUP_CYCLES)
        self.case.write(address, data)

    def status_at(self, access, **fields):
        """STATUS whose value is that of cycle `access`."""
        self.idle_to(access - APB_SETUP_CYCLES)
        self.case.status_fields(**fields)


# SHARED STEPS


def release(case, bank):
    case.write(REG_CTRL, CTRL_RELEASE[bank])
    case.table.release(bank)


def quiet(case):
    """No job, result, beat, fault or interrupt."""
    case.status_fields(queue=0, busy=0, results=0, owed=0)
    case.read(REG_FAULT, case.faults)
    case.read(REG_IRQ_STATUS, 0, IRQ_DONE | IRQ_FAULT)


def clear_events(case):
    """Check the interrupt bits and the fault bitmap, then clear both."""
    raised = IRQ_DONE | (IRQ_FAULT if case.faults else 0)
    case.read(REG_IRQ_STATUS, raised, IRQ_DONE | IRQ_FAULT)
    case.read(REG_FAULT, case.faults)
    if case.faults:
        case.write(REG_FAULT, case.faults)
    case.write(REG_IRQ_STATUS, IRQ_DONE | IRQ_FAULT)
    case.faults = 0
    case.read(REG_FAULT, 0)
    case.read(REG_IRQ_STATUS, 0, IRQ_DONE | IRQ_FAULT)


def aborted_result(case, plan, cycles):
    """A job that ended ABORTED with no grant, `cycles` from its doorbell access to irq."""
    case.job_error(plan, model.JOB_ABORTED)
    case.result_read(plan.job.tag, model.JOB_ABORTED, bank=0, singular=None, overflow=None, weight_sat=None,
                     cycles_doorbell=cycles, cycles_dispatch=0, slot_delay=0, limited=0)


def done_result(case, plan, cycles):
    """A job that ran to its end, `cycles` from its doorbell access to irq. Its bank must be finished."""
    case.plan_result(plan, cycles_doorbell=cycles, slot_delay=0)


def last_write(plan):
    """Doorbell access of a job that finds the engine idle to the write of its last word."""
    job = plan.job
    return model.job_time(job.k, job.ngroups, frame=job.frame) - model.T_DONE


def end_of_taken(plan, take):
    """irq of a job taken in cycle `take` that runs to its end with its grant on time."""
    job = plan.job
    return take - model.TAKE_LAT + model.job_time(job.k, job.ngroups, frame=job.frame)


# ONE COMMAND IN THE TAKE CYCLE


def take_case(seed, name, ctrl, selection=False, flushed=False):
    """A running job, a job queued behind it and one behind that, and CTRL written with its access in the
    cycle in which the first queued job is taken.

    selection: the taken job is a selection job. flushed: CTRL.FLUSH is written while the first job runs,
    so the taken job is a flushed head.
    """
    aborting = bool(ctrl & CTRL_ABORT)
    flushing = flushed or bool(ctrl & CTRL_FLUSH)
    head = "a selection job" if selection else "a flushed job" if flushed else "a job of 2 groups"
    if aborting:
        taken_text = "%s taken in that cycle ends ABORTED with no grant and no read, pushed %d cycles later" % (
            head, model.ERR_LAT)
    else:
        taken_text = "%s taken in that cycle runs and is exact" % head
    behind_text = "is flushed and pushes ABORTED one cycle after its take" if flushing else "runs and is exact"
    case = Case(name, seed, "a job of 3 groups on 2 antennas pushes its result, and CTRL = 0x%x has its access "
                "in the next cycle%s; %s, the job behind it %s, STATUS shows the banks and the queue around the "
                "take, every result, cycle count, fault and interrupt bit is exact, and the next job's bank gives "
                "exact tones" % (
                    ctrl, " with FLUSH written while the first job runs" if flushed else "", taken_text,
                    behind_text), [], use_cases=[5])
    case.memory_options.append("latency %d %d" % LATENCY)
    running = case.add_job(0x61, [1], 3, 256, 16, 0, "iid", ant_mask=0x03, record=False)
    if selection:
        nt = 4
        vs = iid_vs(case.rng, [1] * 4, nt, 6)
        taken = predict(case, new_job(0x62, 0x0F, 4, 2, u_limit=2), new_table(place(case, vs, nt), [1, 5]))
        assert taken.status == model.JOB_OK
    else:
        taken = case.add_job(0x62, [1], 2, 256, 16, 1, "correlated", ant_mask=0x30, record=not aborting)
    behind = case.add_job(0x63, [1, 2], 4, 256, 16, 2, "iid", ant_mask=0x0F, record=not flushing)
    following = None
    if not aborting:
        committed = taken
    elif flushing:
        following = case.add_job(0x64, [2, 1], 3, 512, 16, 3, "unitary", ant_mask=0xF0)
        committed = following
    else:
        committed = behind
    setup(case, [committed])
    if selection:
        program_table(case, taken.table)
    quiet(case)

    # the running job, then two jobs queued behind it
    case.fw("# cycles from the running job's doorbell access")
    case.stage(running)
    case.fw("doorbell")
    case.grant(running)
    clock = Clock(case)
    if selection:
        stage_sel(case, taken.job)
    else:
        case.stage(taken)
    case.fw("doorbell")
    taken_bell = clock.last_access
    case.stage(behind)
    case.fw("doorbell")
    behind_bell = clock.last_access
    if flushed:
        case.write(REG_CTRL, CTRL_FLUSH)
    push = last_write(running) + 1
    take = push + model.PUSH_TO_TAKE
    case.fw("# CTRL in the take cycle")
    clock.write_at(take, REG_CTRL, ctrl)
    case.finish(running)

    if aborting:
        # the taken job is in the engine and changes no bank
        clock.status_at(take + 2, queue=1, busy=1, results=1, owed=0)
        assert case.table.state == [model.BANK_EMPTY, model.BANK_READY]
        clock.write_at(take + 5, REG_CTRL, CTRL_RELEASE[1])
        case.table.release(1)
        taken_push = take + model.ERR_LAT
    else:
        # the shadow is released before the taken job's grant, 6 cycles after its take
        clock.write_at(take + 2, REG_CTRL, CTRL_RELEASE[1])
        case.table.release(1)
        clock.status_at(take + 4, queue=1, busy=1, results=1, owed=0)
        case.grant(taken)
        taken_push = end_of_taken(taken, take) - model.PUSH_TO_IRQ
    behind_take = taken_push + model.PUSH_TO_TAKE
    if aborting:
        # no read was issued for the taken job, and the job behind it is taken
        if flushing:
            clock.status_at(take + 8, queue=0, busy=0, results=3, owed=0)
        else:
            clock.status_at(take + 8, queue=0, busy=1, results=2, owed=0)
    if flushing:
        behind_push = behind_take + 1
        settled = behind_push + 1
    else:
        case.grant(behind)
        behind_push = end_of_taken(behind, behind_take) - model.PUSH_TO_IRQ
        settled = taken_push + 1
    clock.idle_to(max(settled, clock.setup))

    # results in order of their pushes
    done_result(case, running, push + model.PUSH_TO_IRQ)
    irq_of_taken = taken_push + model.PUSH_TO_IRQ - taken_bell
    if aborting and selection:
        case.faults |= 1 << FAULT_JOB_ERROR
        sel_result(case, taken, status=model.JOB_ABORTED, cycles_doorbell=irq_of_taken, cycles_dispatch=0,
                   slot_delay=0, overflow=False)
    elif aborting:
        aborted_result(case, taken, irq_of_taken)
    else:
        case.finish(taken)
        done_result(case, taken, irq_of_taken)
    if flushing:
        aborted_result(case, behind, behind_push + model.PUSH_TO_IRQ - behind_bell)
        case.status()
        clear_events(case)
    else:
        clear_events(case)
        case.fw("wait_irq %d" % (behind_push + model.PUSH_TO_IRQ + 20 - clock.setup))
        cycles = behind_push + model.PUSH_TO_IRQ - behind_bell
        case.fw("expect_job_cycles %d" % cycles)
        case.finish(behind)
        done_result(case, behind, cycles)
        case.clear_irq()
    case.read(REG_RESULT_INFO, 0)
    case.status_fields(queue=0, busy=0, results=0, owed=0)
    case.status()

    # the selection table is unlocked once the taken job has pushed
    if selection:
        case.write(REG_SEL_MIN_METRIC, 1)
        case.read(REG_SEL_MIN_METRIC, 1)
        held_words(case)[REG_SEL_MIN_METRIC] = 1

    # a job on an idle block, or the bank of the job that ran
    if committed is following:
        release(case, 1)
        case.run_job(following)
    case.signal("take_done", "fw")
    commit(case, committed, "take_done", "tones_done")
    finish_case(case, "tones_done")
    return case


# ABORT SWEPT OVER THE TAKE


SWEEP = range(-3, 4)


def sweep_case(seed):
    case = Case("take_abort_sweep", seed, "a job of 3 groups on 2 antennas with a job of 2 groups queued behind it, "
                "and CTRL.ABORT swept from 3 cycles before to 3 cycles after the take of the queued job, one offset "
                "a round; an abort up to the last word write ends the running job ABORTED and the queued job runs, "
                "one in the push cycle does nothing, one from the take on ends the queued job ABORTED with no grant "
                "and no read; every result, cycle count, bank state, fault and interrupt bit is exact, and the last "
                "job's bank gives exact tones", [], use_cases=[5])
    case.memory_options.append("latency %d %d" % LATENCY)
    rounds = []
    for n, offset in enumerate(SWEEP):
        running = case.add_job(0x10 + n, [1], 3, 256, 16, 0, "iid", ant_mask=0x03, record=False)
        taken = case.add_job(0x20 + n, [1], 2, 256, 16, 0, "correlated", ant_mask=0x0C, record=False)
        rounds.append((offset, running, taken))
    following = case.add_job(0x30, [1, 2], 4, 256, 16, 1, "iid", ant_mask=0x0F)
    setup(case, [following])
    quiet(case)

    for offset, running, taken in rounds:
        write = last_write(running)
        push = write + 1
        take = push + model.PUSH_TO_TAKE
        abort = take + offset
        case.fw("# abort %d cycles from the take, cycles from the running job's doorbell access" % offset)
        case.stage(running)
        case.fw("doorbell")
        case.grant(running)
        clock = Clock(case)
        case.stage(taken)
        case.fw("doorbell")
        taken_bell = clock.last_access
        clock.write_at(abort, REG_CTRL, CTRL_ABORT)
        # releases the bank of a running job that completed before the queued job's grant
        clock.write_at(abort + 2, REG_CTRL, CTRL_RELEASE[1])

        running_aborted = abort <= write
        taken_aborted = abort >= take
        if running_aborted:
            push = abort + model.ERR_LAT
            take = push + model.PUSH_TO_TAKE
            case.job_error(running, model.JOB_ABORTED)
        else:
            case.finish(running)
        case.table.release(1)
        if taken_aborted:
            taken_push = abort + model.ERR_LAT
            clock.status_at(abort + 4, queue=0, busy=0, results=2, owed=0)
        else:
            case.grant(taken)
            case.finish(taken)
            taken_push = end_of_taken(taken, take) - model.PUSH_TO_IRQ
        clock.idle_to(max(taken_push + 1, clock.setup))

        if running_aborted:
            cycles = push + model.PUSH_TO_IRQ
            case.result_read(running.job.tag, model.JOB_ABORTED, running.bank, singular=None, overflow=None,
                             weight_sat=None, cycles_doorbell=cycles, cycles_dispatch=cycles - model.T_GRANT,
                             slot_delay=0, limited=None)
        else:
            done_result(case, running, push + model.PUSH_TO_IRQ)
        if taken_aborted:
            aborted_result(case, taken, taken_push + model.PUSH_TO_IRQ - taken_bell)
        else:
            done_result(case, taken, taken_push + model.PUSH_TO_IRQ - taken_bell)
        case.status_fields(queue=0, busy=0, results=0, owed=0)
        case.status()
        clear_events(case)
        release(case, 1)
        case.status()

    case.run_job(following)
    case.signal("sweep_done", "fw")
    commit(case, following, "sweep_done", "tones_done")
    finish_case(case, "tones_done")
    return case


def cases():
    return {
        "take_abort": lambda seed: take_case(seed, "take_abort", CTRL_ABORT),
        "take_abort_flush": lambda seed: take_case(seed, "take_abort_flush", CTRL_ABORT | CTRL_FLUSH),
        "take_flush": lambda seed: take_case(seed, "take_flush", CTRL_FLUSH),
        "take_abort_sel": lambda seed: take_case(seed, "take_abort_sel", CTRL_ABORT, selection=True),
        "take_abort_flushed": lambda seed: take_case(seed, "take_abort_flushed", CTRL_ABORT, flushed=True),
        "take_abort_sweep": sweep_case,
    }
