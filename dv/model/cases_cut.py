from dataclasses import dataclass

import czf_model as model
import czf_select as sel
from cases_mmse import held_job, held_ready, hold_beats, run_and_commit
from cases_recovery import commit, setup
from cases_reset import reset_values
from cases_sel import (
    SelPlan, clear_result, doorbell_sel, iid_vs, needed_bytes, new_job, new_table, pass_list, pass_starts, place,
    predict, program_table, reset_words, run_sel, sel_result, stage_sel)
from make_case import (
    APB_READ_CYCLES, APB_WRITE_CYCLES, CTRL_ABORT, CTRL_FLUSH, FAULT_AXI_ERROR, FAULT_JOB_ERROR, ID_VALUE, REG_CTRL,
    REG_ID, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_RESULT_INFO, RESP_SLVERR, Case, Plan, job_cycles, standard_map)

# Memory latency of the cases that hold one beat to a cycle, so that every other beat is in well before it
SHORT_LATENCY = (8, 64)


# FIRMWARE TIME
# A case places a command on a cycle counted from the access cycle of a doorbell. The mark is the
# index of the firmware line after that doorbell, which starts one cycle after its access.


def line_cycles(line):
    words = line.split()
    if words[0] in ("write", "write_err", "doorbell", "doorbell_err"):
        return APB_WRITE_CYCLES
    if words[0] == "read":
        assert int(words[1], 16) < 0x1000, "a timed read must be of a register"
        return APB_READ_CYCLES
    if words[0] == "idle":
        return int(words[1])
    assert words[0] in ("#", "signal"), "no fixed time for: %s" % line
    return 0


def ring(case):
    """The doorbell, and the mark its access cycle counts from."""
    case.fw("doorbell")
    return len(case.firmware)


def ring_sel(case, plan):
    doorbell_sel(case, plan)
    return len(case.firmware)


def now(case, mark):
    """Cycle, from the doorbell access, in which the next firmware line starts."""
    return 1 + sum(line_cycles(line) for line in case.firmware[mark:])


def start_at(case, mark, cycle):
    idle = cycle - now(case, mark)
    assert idle >= 0, "%s: firmware is %d cycles late for cycle %d" % (case.name, -idle, cycle)
    if idle:
        case.fw("idle %d" % idle)


def access_at(case, mark, cycle):
    """Idle so that the next APB command has its access phase in `cycle`."""
    start_at(case, mark, cycle - APB_WRITE_CYCLES + 1)


def control_at(case, mark, cycle, value):
    access_at(case, mark, cycle)
    case.write(REG_CTRL, value)


def reset_at(case, mark, cycle, length=1):
    """rst_n low from `cycle`, so the block is in reset from cycle + RESET_LAG."""
    start_at(case, mark, cycle)
    case.fw("reset %d" % length)


# EVENTS OF A SOUNDING JOB
# Cycles from the access cycle of a doorbell that found the engine idle and the shadow grantable.


def grant_cycle():
    return model.T_GRANT


def slot_cycle(job, group):
    return model.T_GRANT + model.start_time(job.frame) + group * job.period


def word_cycle(job, group):
    """The second half-word of the group's word. The first is written one cycle earlier."""
    return slot_cycle(job, group) + model.pipe_time(job.period, job.frame)


def last_write_cycle(job):
    return word_cycle(job, job.ngroups - 1)


# EVENTS OF A SELECTION JOB


def sel_take_offset(plan):
    """Take to the start of pass 0, and to the push of a job that fails its checks."""
    return sel.SEL_CHECK_BASE + plan.c


def sel_slot_cycle(plan, number, group):
    start = pass_starts(plan)[number]
    return start + model.start_time(model.FRAME_NARROW) + group * pass_list(plan)[number].period


# RESULTS


def irq_cycles(cycle):
    """RESULT_CYCLES_DOORBELL of a job whose result is pushed ERR_LAT after `cycle`."""
    return cycle + model.ERR_LAT + model.PUSH_TO_IRQ


def cut_result(case, plan, status, cycles, granted=True):
    """Wait for a sounding job that ends early, `cycles` from its doorbell to irq, and check its result."""
    case.error_result(plan, status, cycles + 20, cycles, bank=plan.bank if granted else 0, singular=None,
                      overflow=None, weight_sat=None,
                      cycles_dispatch=cycles - model.T_GRANT if granted else 0)


def cut_sel_result(case, plan, status, cycles, started=True):
    """Wait for a selection job that ends early, `cycles` from its doorbell to irq, and check its result."""
    case.faults |= 1 << FAULT_JOB_ERROR
    if status == model.JOB_AXI_ERROR:
        case.faults |= 1 << FAULT_AXI_ERROR
    case.fw("wait_irq %d" % (cycles + 20))
    case.fw("expect_job_cycles %d" % cycles)
    case.read(REG_IRQ_STATUS, 1, 1)
    dispatch = cycles - model.TAKE_LAT - sel_take_offset(plan) if started else 0
    sel_result(case, plan, status=status, cycles_doorbell=cycles, cycles_dispatch=dispatch)
    clear_result(case)


def settle(case):
    """Owed beats drain within the memory contract, then the block is idle."""
    case.fw("idle 300")
    case.status_fields(queue=0, busy=0, results=0, owed=0)


def refused_empty(case, plan, name):
    """Tone thread: a TX vector naming the bank of a job that ended early is refused EMPTY."""
    case.signal(name, "fw")
    case.wait(name, "tones")
    case.txv(case.full_txv(plan), model.TXV_EMPTY)
    case.idle(8)
    case.signal(name + "_checked", "tones")
    case.wait(name + "_checked", "fw")


def after_reset(case, name):
    """Both threads meet after a reset, registers read their reset values, and firmware restores
    interrupts and layout registers. The selection table is back to its reset words."""
    case.signal(name + "_out", "fw")
    case.wait(name + "_out", "tones", reset=True)
    case.signal(name + "_settled", "tones")
    case.wait(name + "_settled", "fw")
    case.read(REG_ID, ID_VALUE)
    reset_values(case, tones_running=False)
    case.sel_words = reset_words()
    case.write(REG_IRQ_ENABLE, 1)
    case.program_layouts(registers_only=True)


def sel_plan(case, tag, ncs, mask, samples, u_limit=2, table=None):
    """A selection job on candidates of the given streams, with one group per sample up to the last."""
    nt = bin(mask).count("1")
    if table is None:
        vs = iid_vs(case.rng, ncs, nt, samples[-1] + 1)
        table = new_table(place(case, vs, nt), samples)
    return predict(case, new_job(tag, mask, len(ncs), len(samples), u_limit=u_limit), table)


def final_jobs(case, weight, selection, name):
    """A selection job and a weight job after the cuts, both exact, the weights through a probe PPDU."""
    if selection is not None:
        run_sel(case, selection)
    run_and_commit(case, weight, name)
    case.counters()
    case.status(idle=True)


# THE SIX INPUTS


def abort_last_write_case(seed):
    offsets = (1, 2)
    case = Case("cut_abort_last_write", seed, "jobs of 3 groups on 2 antennas aborted with the access cycle %s "
                "cycles before the second half-word of the last word: each ends ABORTED %d cycles after the "
                "access, its bank goes EMPTY and a TX vector naming it is refused EMPTY, and the next job and "
                "its PPDU are exact" % (" and ".join(map(str, offsets)), model.ERR_LAT), [], use_cases=[5])
    rounds = []
    for n, offset in enumerate(offsets):
        for ncs in ([1, 1], [2]):
            cut = case.add_job(0x10 + len(rounds), ncs, 3, 256, 16, 0, "iid", ant_mask=0x03, record=False)
            following = case.add_job(0x30 + len(rounds), [1, 1, 1], 4, 256, 16, 1, "correlated",
                                     ant_mask=0x0F)
            rounds.append((cut, following, offset))
    setup(case, [rounds[0][1]])

    for n, (cut, following, offset) in enumerate(rounds):
        case.stage(cut)
        mark = ring(case)
        case.grant(cut)
        abort = last_write_cycle(cut.job) - offset
        control_at(case, mark, abort, CTRL_ABORT)
        cut_result(case, cut, model.JOB_ABORTED, irq_cycles(abort))
        settle(case)
        refused_empty(case, cut, "cut%d" % n)
        run_and_commit(case, following, "following%d" % n)
    case.counters()
    case.status(idle=True)
    return case


def report_beat(case, cand, last):
    """Address of the beat that holds the last byte of groups 0 to `last` of a candidate's report."""
    return (cand.address + needed_bytes(case, cand, last) - 1) & ~15


def split_plan(case, tag, c, mask, samples):
    """A selection job whose last candidate completes group 0 in one beat and its last sample group in
    the next, so that the two beats can be placed one or a few cycles apart."""
    while True:
        plan = sel_plan(case, tag, [1] * c, mask, samples)
        cand = plan.table.candidates[-1]
        first = report_beat(case, cand, 0)
        if report_beat(case, cand, samples[-1]) == first + 16:
            return plan, first


def sel_error_pass_case(seed):
    counts = (5, 6, 7, 8)
    gaps = (1, 2, 3)
    samples = [0, 1]
    case = Case("cut_sel_error_pass", seed, "selection jobs of %s single-stream candidates on 4 antennas, one "
                "pass of sample groups %s, with SLVERR on the beat that holds the last byte of the pass, %s "
                "cycles after the beat that completes group 0, both given after every other beat: each ends "
                "AXI_ERROR %d cycles after the error beat, and the next selection job and a weight job with its "
                "PPDU are exact" % (", ".join(map(str, counts)), samples, ", ".join(map(str, gaps)),
                                    model.ERR_LAT), [], use_cases=[5])
    case.memory_options.append("latency %d %d" % SHORT_LATENCY)
    mask = 0x0F
    rounds = []
    for c in counts:
        for gap in gaps:
            plan, first = split_plan(case, 0x40 + len(rounds), c, mask, samples)
            assert len(pass_list(plan)) == 1
            rounds.append((plan, first, gap))
    selection = sel_plan(case, 0x5F, [1] * 6, mask, [0, 2], u_limit=3)
    weight = case.add_job(0x60, [1, 1], 3, 256, 16, 0, "iid", ant_mask=mask)
    setup(case, [weight])

    for n, (plan, first, gap) in enumerate(rounds):
        name = "error%d" % n
        cycle = pass_starts(plan)[0] + 2 * SHORT_LATENCY[1]
        # holds count from the signal, raised in the cycle after the doorbell access
        case.memory_options.append("hold %x %s %d" % (first, name, cycle - gap - 1))
        case.memory_options.append("hold %x %s %d" % (first + 16, name, cycle - 1))
        case.memory_options.append("error %x %x" % (first + 16, RESP_SLVERR))
        doorbell_sel(case, plan)
        case.signal(name, "fw")
        cut_sel_result(case, plan, model.JOB_AXI_ERROR, irq_cycles(cycle))
        settle(case)
    final_jobs(case, weight, selection, "weight")
    return case


def abort_slot_case(seed):
    groups = (1, 2)
    case = Case("cut_abort_slot", seed, "aborts with the access cycle one cycle before the slot of group 1 and "
                "of group 2, in pass 0 of a selection job and in a weight job, with the group's data ready: "
                "each ends ABORTED %d cycles after the access with the banks unchanged or the shadow EMPTY, "
                "and the next selection job and weight job are exact" % model.ERR_LAT, [], use_cases=[5])
    mask = 0x0F
    table = None
    selections = []
    for g in groups:
        plan = sel_plan(case, 0x70 + g, [1, 1, 1], mask, [1, 3], table=table)
        table = plan.table
        selections.append((plan, g))
    weights = [(case.add_job(0x78 + g, [1, 1], 6, 256, 16, 0, "iid", ant_mask=mask, record=False), g)
               for g in groups]
    selection = sel_plan(case, 0x7F, [1, 1, 1], mask, [1, 3], table=table)
    weight = case.add_job(0x7E, [2, 1], 4, 256, 16, 1, "correlated", ant_mask=mask)
    setup(case, [weight])

    for plan, g in selections:
        assert len(pass_list(plan)) == 1
        mark = ring_sel(case, plan)
        abort = sel_slot_cycle(plan, 0, g) - 1
        control_at(case, mark, abort, CTRL_ABORT)
        cut_sel_result(case, plan, model.JOB_ABORTED, irq_cycles(abort))
        settle(case)
    for n, (plan, g) in enumerate(weights):
        case.stage(plan)
        mark = ring(case)
        case.grant(plan)
        abort = slot_cycle(plan.job, g) - 1
        control_at(case, mark, abort, CTRL_ABORT)
        cut_result(case, plan, model.JOB_ABORTED, irq_cycles(abort))
        settle(case)
        refused_empty(case, plan, "slot%d" % n)
    final_jobs(case, weight, selection, "weight")
    return case


def reset_locked_case(seed):
    lows = (300, 301)
    case = Case("cut_reset_locked", seed, "rst_n low for one cycle %s cycles after the doorbell of a job of 20 "
                "groups on 4 antennas with two single-stream users, while the job holds its layouts locked: "
                "registers read their reset values, and after each reset the next job and its PPDU are "
                "exact" % " and ".join(map(str, lows)), [12])
    rounds = []
    for n, low in enumerate(lows):
        cut = case.add_job(0x90 + n, [1, 1], 20, 256, 16, 0, "iid", ant_mask=0x0F, record=False)
        following = case.add_job(0x98 + n, [1, 1], 5, 256, 16, 1, "correlated", ant_mask=0x0F)
        rounds.append((cut, following, low))
    setup(case, [rounds[0][1]])

    for n, (cut, following, low) in enumerate(rounds):
        case.stage(cut)
        mark = ring(case)
        case.grant(cut)
        reset_at(case, mark, low)
        after_reset(case, "reset%d" % n)
        run_and_commit(case, following, "following%d" % n)
    case.counters()
    case.status(idle=True)
    return case


def flush_sel_queued_case(seed):
    delay = 50
    case = Case("cut_flush_sel_queued", seed, "a selection job queued behind a weight job of 10 groups is "
                "flushed %d cycles after its doorbell: the weight job ends OK on its formula, the selection job "
                "pushes ABORTED in the cycle after its take, which follows the weight job's push, then the same "
                "selection job runs exact and the weight job's bank gives exact tones" % delay, [9],
                use_cases=[5])
    mask = 0x0F
    running = case.add_job(0xA0, [1, 1], 10, 256, 16, 0, "iid", ant_mask=mask)
    queued = sel_plan(case, 0xA1, [1, 1, 1, 2], mask, [0, 4], u_limit=2)
    again = sel_plan(case, 0xA2, [1, 1, 1, 2], mask, [0, 4], u_limit=2, table=queued.table)
    setup(case, [running])

    # the selection table is written first, so that the selection doorbell follows the weight job's closely
    program_table(case, queued.table)
    case.stage(running)
    start = ring(case)
    case.grant(running)
    stage_sel(case, queued.job)
    doorbell = now(case, start) + 1
    mark = ring(case)
    control_at(case, mark, delay, CTRL_FLUSH)
    case.status_fields(queue=1, busy=1, results=0)

    # the weight job pushes after its last write, the selection job is taken in the next cycle and its
    # flushed result is pushed one cycle later
    take = last_write_cycle(running.job) + 1 + model.PUSH_TO_TAKE - doorbell
    cycles = take + 1 + model.PUSH_TO_IRQ
    start_at(case, mark, cycles + 1)
    case.finish(running)
    case.read(REG_IRQ_STATUS, 1, 1)
    case.status_fields(queue=0, busy=0, results=2)
    case.plan_result(running, cycles_doorbell=job_cycles(running.job))
    case.faults |= 1 << FAULT_JOB_ERROR
    sel_result(case, queued, status=model.JOB_ABORTED, cycles_doorbell=cycles, cycles_dispatch=0)
    clear_result(case)
    run_sel(case, again)
    case.signal("flushed", "fw")
    commit(case, running, "flushed", "running_used")
    case.wait("running_used", "fw")
    case.counters()
    case.status(idle=True)
    return case


def abort_half_words_case(seed):
    masks = (0xFF, 0x0FF0, 0x0FFF)
    group = 5
    case = Case("cut_abort_half_words", seed, "jobs of 10 groups with four single-stream users on antennas %s, "
                "aborted with the access cycle two cycles before the second half-word of group %d, so that "
                "the first half-word is written in the cycle the job ends: each ends ABORTED %d cycles after "
                "the access, its bank goes EMPTY and a TX vector naming it is refused EMPTY, and the next job "
                "and its PPDU are exact" % (", ".join("%04x" % m for m in masks), group, model.ERR_LAT),
                [], use_cases=[5])
    rounds = []
    for n, mask in enumerate(masks):
        cut = case.add_job(0xB0 + n, [1, 1, 1, 1], 10, 256, 16, 0, "iid", ant_mask=mask, record=False)
        following = case.add_job(0xB8 + n, [2, 1], 6, 256, 16, 1, "correlated", ant_mask=mask)
        rounds.append((cut, following))
    setup(case, [rounds[0][1]])

    for n, (cut, following) in enumerate(rounds):
        case.stage(cut)
        mark = ring(case)
        case.grant(cut)
        abort = word_cycle(cut.job, group) - 2
        control_at(case, mark, abort, CTRL_ABORT)
        cut_result(case, cut, model.JOB_ABORTED, irq_cycles(abort))
        settle(case)
        refused_empty(case, cut, "cut%d" % n)
        run_and_commit(case, following, "following%d" % n)
    case.counters()
    case.status(idle=True)
    return case


# SWEEPS
# Each round starts from an idle block with a doorbell, and every cycle below counts from that
# doorbell's access. A round ends with each of its results read and checked, then a settle.


@dataclass
class End:
    """How a job ends: status, push cycle and doorbell, take and start of work (grant or pass 0)."""
    plan: object
    status: int
    push: int
    doorbell: int
    take: int
    started: bool = True

    @property
    def selection(self):
        return isinstance(self.plan, SelPlan)

    @property
    def cycles(self):
        return self.push + model.PUSH_TO_IRQ - self.doorbell

    @property
    def work(self):
        """Cycle of the grant or of the start of pass 0."""
        if self.selection:
            return self.take + sel_take_offset(self.plan)
        return self.take + model.CHECK_LAT


def sounding_end(plan, doorbell, take, status=model.JOB_OK, cut=None, granted=None):
    """A sounding job taken at `take`. cut: the cycle of the abort or error beat that ends it."""
    if status == model.JOB_OK:
        push = take - model.TAKE_LAT + job_cycles(plan.job) - model.PUSH_TO_IRQ
        return End(plan, status, push, doorbell, take)
    if granted is None:
        granted = cut >= take + model.CHECK_LAT
    return End(plan, status, cut + model.ERR_LAT, doorbell, take, granted)


def selection_end(plan, doorbell, take, status=model.JOB_OK, cut=None, started=None):
    if status == model.JOB_OK:
        push = take - model.TAKE_LAT + plan.result.cycles_doorbell - model.PUSH_TO_IRQ
        return End(plan, status, push, doorbell, take)
    if started is None:
        started = cut >= take + sel_take_offset(plan)
    return End(plan, status, cut + model.ERR_LAT, doorbell, take, started)


def flushed_end(plan, doorbell, take):
    return End(plan, model.JOB_ABORTED, take + 1, doorbell, take, started=False)


def refused_end(plan, doorbell=0):
    take = doorbell + model.TAKE_LAT
    return End(plan, plan.status, take + sel_take_offset(plan), doorbell, take, started=False)


def read_end(case, end):
    plan = end.plan
    ok = end.status == model.JOB_OK
    if not ok:
        case.faults |= 1 << FAULT_JOB_ERROR
    if end.status == model.JOB_AXI_ERROR:
        case.faults |= 1 << FAULT_AXI_ERROR
    dispatch = end.cycles - (end.work - end.doorbell) if end.started else 0
    if end.selection:
        sel_result(case, plan, status=end.status, cycles_doorbell=end.cycles, cycles_dispatch=dispatch)
        return
    if end.started:
        case.grant(plan)
    if ok:
        case.finish(plan)
        case.plan_result(plan, cycles_doorbell=end.cycles, cycles_dispatch=dispatch)
        return
    if plan.bank is not None:
        case.table.finish(plan.bank, plan.job, model.JobResult(end.status))
    case.result_read(plan.job.tag, end.status, bank=plan.bank or 0, singular=None, overflow=None, weight_sat=None,
                     cycles_doorbell=end.cycles, cycles_dispatch=dispatch)


# results pushed within this many cycles of the first are read together
CLOSE_PUSHES = 40


def collect(case, mark, ends):
    """Read the results of a round in push order and return the sounding plans that ended OK.

    Results pushed close together are read after the last of them, and a later one is waited for by its
    interrupt, so JOB_DONE is cleared between them.
    """
    ends = sorted(ends, key=lambda e: e.push)
    close = [e for e in ends if e.push <= ends[0].push + CLOSE_PUSHES]
    late = ends[len(close):]
    assert len(late) <= 1
    start_at(case, mark, max(now(case, mark), close[-1].push + model.PUSH_TO_IRQ + 1))
    case.read(REG_IRQ_STATUS, 1, 1)
    for end in close:
        read_end(case, end)
    case.clear_irq()
    for end in late:
        assert end.push > now(case, mark) + 10, "%s: a result came before JOB_DONE was cleared" % case.name
        case.fw("wait_irq %d" % (end.push + model.PUSH_TO_IRQ - now(case, mark) + 20))
        case.fw("expect_job_cycles %d" % end.cycles)
        case.read(REG_IRQ_STATUS, 1, 1)
        read_end(case, end)
        case.clear_irq()
    case.read(REG_RESULT_INFO, 0)
    settle(case)
    return [e.plan for e in ends if e.status == model.JOB_OK and not e.selection]


def use_banks(case, plans, name):
    """Commit the banks of jobs that ended OK, each with a probe PPDU, so the shadow is grantable again."""
    for n, plan in enumerate(plans):
        case.signal("%s_%d" % (name, n), "fw")
        commit(case, plan, "%s_%d" % (name, n), "%s_%d_used" % (name, n))
        case.wait("%s_%d_used" % (name, n), "fw")


class Sweep:
    """Jobs of a sweep case, drawn as the rounds need them, with tags in order."""

    def __init__(self, case, mask=0x0F):
        self.case = case
        self.mask = mask
        self.tag = 0
        self.refusal = None
        self.programmed = set()

    def layouts(self):
        """Program the layouts that jobs drawn since the last call added. No job is queued then."""
        new = [regs if index not in self.programmed else None for index, regs in enumerate(self.case.layouts)]
        if any(regs is not None for regs in new):
            self.case.program_layouts(new)
        self.programmed |= {index for index, regs in enumerate(self.case.layouts) if regs is not None}

    def program_map(self):
        """Slot 0, which the sweep's weight jobs name, spreads its tones over three groups."""
        self.case.program_tone_map(0, standard_map(self.case, 256, 3), 256)

    def next_tag(self):
        self.tag = (self.tag + 1) & 0xFF
        return self.tag

    def job(self, ncs=(1, 1), ngroups=3, mask=None, slot=0, channel="iid"):
        plan = self.case.add_job(self.next_tag(), list(ncs), ngroups, 256, 16, slot, channel,
                                 ant_mask=self.mask if mask is None else mask, record=False)
        self.layouts()
        return plan

    def selection(self, ncs=(1, 1, 1), samples=(1, 3), u_limit=2, mask=None):
        plan = sel_plan(self.case, self.next_tag(), list(ncs), self.mask if mask is None else mask, list(samples),
                        u_limit=u_limit)
        self.layouts()
        return plan

    def held(self, users):
        """An MMSE job of one-stream users whose report beats a case holds to known cycles."""
        plan = held_job(self.case, self.next_tag(), users, 4, self.mask, 0)
        self.layouts()
        return plan

    def refused(self):
        """A selection job of 32 candidates with SU set, which fails BAD_MODE 8 + C cycles after its take."""
        if self.refusal is None:
            nt = bin(self.mask).count("1")
            cand = place(self.case, iid_vs(self.case.rng, [1], nt, 1), nt)[0]
            self.refusal = new_table([cand] * sel.MAX_CANDIDATES, [0])
            self.layouts()
        job = new_job(self.next_tag(), self.mask, sel.MAX_CANDIDATES, 1, su=True)
        return predict(self.case, job, self.refusal, expect=model.JOB_BAD_MODE)


def queue_behind(case, refused, plan):
    """Doorbell a selection job that fails its checks and queue the plan behind it.

    Returns the mark, the plan's doorbell and the cycle of its take, the one after the refusal's push.
    """
    # the refusal does not depend on the table, which stays locked from its doorbell
    if isinstance(plan, SelPlan):
        program_table(case, plan.table)
    stage_sel(case, refused.job)
    mark = ring(case)
    if isinstance(plan, SelPlan):
        stage_sel(case, plan.job)
    else:
        case.stage(plan)
    doorbell = now(case, mark) + 1
    case.fw("doorbell")
    take = refused_end(refused).push + model.PUSH_TO_TAKE
    return mark, doorbell, take


def abort_behind(case, sweep, offset):
    """Abort `offset` cycles from the take of a weight job queued behind a refused selection job."""
    refused = sweep.refused()
    plan = sweep.job()
    mark, doorbell, take = queue_behind(case, refused, plan)
    abort = take + offset
    assert abort > doorbell
    case.fw("# abort %+d cycles from the take" % offset)
    control_at(case, mark, abort, CTRL_ABORT)
    first = refused_end(refused)
    if first.take <= abort < first.push:
        first = selection_end(refused, 0, first.take, model.JOB_ABORTED, abort, started=False)
        take = first.push + model.PUSH_TO_TAKE
        second = sounding_end(plan, doorbell, take)
    elif abort >= take:
        second = sounding_end(plan, doorbell, take, model.JOB_ABORTED, abort)
    else:
        second = sounding_end(plan, doorbell, take)
    return collect(case, mark, [first, second])


def abort_alone(case, plan, abort, ends_at=None):
    """Abort a job that found the engine idle. ends_at: the cycle of its last write, after which the abort
    finds a finished job."""
    mark = ring_sel(case, plan) if isinstance(plan, SelPlan) else None
    if mark is None:
        case.stage(plan)
        mark = ring(case)
    control_at(case, mark, abort, CTRL_ABORT)
    take = model.TAKE_LAT
    if isinstance(plan, SelPlan):
        end = selection_end(plan, 0, take, model.JOB_ABORTED, abort)
    elif ends_at is not None and abort > ends_at:
        end = sounding_end(plan, 0, take)
    else:
        end = sounding_end(plan, 0, take, model.JOB_ABORTED, abort)
    return collect(case, mark, [end])


def sweep_abort_case(seed):
    case = Case("cut_sweep_abort", seed, "CTRL.ABORT swept over a few cycles around each step of a job: the "
                "take of a job queued behind a refused one, the grant, the header step, the slots of groups 0 and "
                "1, a slot and the end of each pass of a selection job, both half-words of a word on both antenna "
                "halves and at F = 16, the last write and the push; every job ends with the status, push cycle, "
                "bank and result fields of the specification, and weight jobs that end OK are committed and give "
                "exact tones", [], use_cases=[5])
    sweep = Sweep(case)
    final = case.add_job(0xF0, [1, 1], 4, 256, 16, 1, "correlated", ant_mask=0x0F)
    setup(case, [final])
    sweep.layouts()
    sweep.program_map()
    done = []

    # take and checks of a queued job
    for offset in (-2, -1, 0, 1, 2, 5, 6):
        done += abort_behind(case, sweep, offset)
        use_banks(case, done, "take%d" % len(done))
        done = []

    # grant of a job on an idle engine
    for offset in (-1, 0, 1, 2):
        done += abort_alone(case, sweep.job(), grant_cycle() + offset)

    # header step of MMSE jobs whose beats are held to known cycles
    users = 4
    for n, offset in enumerate((0, 1, users + 3, users + 4, users + 5)):
        plan = sweep.held(users)
        ready = held_ready(plan)
        hold_beats(case, plan, "header%d" % n, ready)
        case.stage(plan)
        mark = ring(case)
        case.signal("header%d" % n, "fw")
        case.fw("# abort %d cycles after the beat that completes group 0" % offset)
        control_at(case, mark, ready + offset, CTRL_ABORT)
        done += collect(case, mark, [sounding_end(plan, 0, 1, model.JOB_ABORTED, ready + offset)])

    # group slots 0 and 1
    for group in (0, 1):
        for offset in (-2, -1, 0, 1):
            plan = sweep.job(ngroups=4)
            done += abort_alone(case, plan, slot_cycle(plan.job, group) + offset)

    # a slot in pass 0, the end of pass 0 and the end of the last pass of a selection job
    for offset in (-2, -1, 0, 1):
        plan = sweep.selection()
        done += abort_alone(case, plan, sel_slot_cycle(plan, 0, 1) + offset)
    for number in (1, 2):
        for offset in (-2, -1, 0, 1):
            plan = sweep.selection(ncs=(4, 4, 1), samples=(0, 1))
            assert len(pass_list(plan)) == 2
            done += abort_alone(case, plan, pass_starts(plan)[number] + offset)

    # the two half-words of group 2, on the lower half, across both halves and at F = 16
    for mask in (0x000F, 0x0C30, 0x0FFF):
        for offset in (-3, -2, -1, 0, 1):
            plan = sweep.job(ncs=(1, 1, 1), ngroups=5, mask=mask)
            done += abort_alone(case, plan, word_cycle(plan.job, 2) + offset)
    use_banks(case, done, "cut")
    done = []

    # the last write and the push
    for offset in (-2, -1, 0, 1, 2):
        plan = sweep.job(ngroups=3)
        last = last_write_cycle(plan.job)
        done += abort_alone(case, plan, last + offset, ends_at=last)
        use_banks(case, done, "last%d" % (offset + 2))
        done = []

    final_jobs(case, final, None, "final")
    return case


def error_alone(case, plan, beat, cycle, name):
    """A job on an idle engine whose report beat at `beat` answers SLVERR in `cycle`."""
    case.memory_options.append("hold %x %s %d" % (beat, name, cycle - 1))
    case.memory_options.append("error %x %x" % (beat, RESP_SLVERR))
    mark = ring_sel(case, plan) if isinstance(plan, SelPlan) else None
    if mark is None:
        case.stage(plan)
        mark = ring(case)
    case.signal(name, "fw")
    if isinstance(plan, SelPlan):
        end = selection_end(plan, 0, model.TAKE_LAT, model.JOB_AXI_ERROR, cycle)
    else:
        end = sounding_end(plan, 0, model.TAKE_LAT, model.JOB_AXI_ERROR, cycle)
    return collect(case, mark, [end])


def last_beat(case, plan):
    """The last beat that a one-user job or a selection job reads, and the first group that needs it."""
    if isinstance(plan, SelPlan):
        cand = plan.table.candidates[plan.c - 1]
        last = plan.table.samples[plan.job.s - 1]
        return report_beat(case, cand, last), None
    user = plan.job.users[0]
    layout = case.layouts[user.layout]
    bit = layout.header_bits + plan.job.ngroups * layout.group_bits - 1
    beat = (user.address + bit // 8) & ~15
    return beat, max(0, (8 * (beat - user.address) - layout.header_bits) // layout.group_bits)


def sweep_error_case(seed):
    case = Case("cut_sweep_error", seed, "SLVERR given on a known cycle swept over a few cycles around the header "
                "step, the slots of groups 0 and 1, both half-words of a word and a slot of a selection pass; the "
                "error beat is the last one the job reads, so every other beat is in; each job ends AXI_ERROR %d "
                "cycles after the beat with the bank EMPTY, and the jobs after them are exact" % model.ERR_LAT,
                [], use_cases=[5])
    sweep = Sweep(case)
    final = case.add_job(0xF0, [1, 1], 4, 256, 16, 1, "correlated", ant_mask=0x0F)
    selection = sel_plan(case, 0xF1, [1, 1, 1], 0x0F, [1, 3])
    setup(case, [final])
    sweep.layouts()
    sweep.program_map()

    # header step
    users = 4
    for n, offset in enumerate((1, 2, users + 3, users + 4, users + 5)):
        name = "header%d" % n
        plan = sweep.held(users)
        ready = held_ready(plan)
        hold_beats(case, plan, name, ready, error_at=ready + offset)
        case.stage(plan)
        mark = ring(case)
        case.signal(name, "fw")
        collect(case, mark, [sounding_end(plan, 0, 1, model.JOB_AXI_ERROR, ready + offset)])

    # slots of groups 0 and 1, and the half-words of group 2, with the beat of the job's last groups
    events = [(slot_cycle, 0, (-2, -1, 0, 1)), (slot_cycle, 1, (-2, -1, 0, 1)), (word_cycle, 2, (-2, -1, 0, 1))]
    for when, group, offsets in events:
        for offset in offsets:
            plan = sweep.job(ncs=[1], ngroups=96)
            beat, needed = last_beat(case, plan)
            cycle = when(plan.job, group) + offset
            assert slot_cycle(plan.job, needed) > cycle + 16
            error_alone(case, plan, beat, cycle, "error%d" % sweep.tag)

    # a slot of a selection pass
    for offset in (-1, 0, 1):
        plan = sweep.selection(ncs=(1, 1), samples=(1, 40))
        beat, _ = last_beat(case, plan)
        error_alone(case, plan, beat, sel_slot_cycle(plan, 0, 1) + offset, "error%d" % sweep.tag)

    refused_empty(case, plan_of_bank(case), "refused")
    final_jobs(case, final, selection, "final")
    return case


def plan_of_bank(case):
    """A plan naming the shadow bank, for a TX vector that must find it EMPTY."""
    job = model.Job(0, 0x0F, [model.UserCfg(0, 0, 0, 1)], 1, 0, 4, 0, False, False, 0, 0, 0)
    plan = Plan(job, None)
    plan.bank = case.table.shadow
    assert case.table.state[plan.bank] == model.BANK_EMPTY
    return plan


def flush_behind(case, sweep, offset, queued):
    """Flush `offset` cycles from the take of a job queued behind a refused selection job."""
    refused = sweep.refused()
    mark, doorbell, take = queue_behind(case, refused, queued)
    case.fw("# flush %+d cycles from the take" % offset)
    control_at(case, mark, take + offset, CTRL_FLUSH)
    first = refused_end(refused)
    if offset < 0:
        second = flushed_end(queued, doorbell, take)
    elif isinstance(queued, SelPlan):
        second = selection_end(queued, doorbell, take)
    else:
        second = sounding_end(queued, doorbell, take)
    return collect(case, mark, [first, second])


def flush_running(case, running, queued, cycle, command=CTRL_FLUSH):
    """Flush in `cycle` while a weight job runs and another job is queued behind it."""
    if isinstance(queued, SelPlan):
        program_table(case, queued.table)
    case.stage(running)
    mark = ring(case)
    if isinstance(queued, SelPlan):
        stage_sel(case, queued.job)
    else:
        case.stage(queued)
    doorbell = now(case, mark) + 1
    case.fw("doorbell")
    control_at(case, mark, cycle, command)
    first = sounding_end(running, 0, model.TAKE_LAT)
    take = first.push + model.PUSH_TO_TAKE
    if cycle < take:
        second = flushed_end(queued, doorbell, take)
    elif isinstance(queued, SelPlan):
        second = selection_end(queued, doorbell, take)
    else:
        second = sounding_end(queued, doorbell, take)
    return collect(case, mark, [first, second])


def sweep_flush_case(seed):
    case = Case("cut_sweep_flush", seed, "CTRL.FLUSH swept over the take of a weight job and of a selection job "
                "queued behind a refused selection job, and over the last write, the push and the take of a job "
                "queued behind a running weight job, once with ABORT in the push cycle: a job still queued in the "
                "access cycle pushes ABORTED in the cycle after its take, a job taken then or before runs exact, "
                "and weight jobs that end OK give exact tones", [9], use_cases=[5])
    sweep = Sweep(case)
    final = case.add_job(0xF0, [1, 1], 4, 256, 16, 1, "correlated", ant_mask=0x0F)
    setup(case, [final])
    sweep.layouts()
    sweep.program_map()

    for n, offset in enumerate((-2, -1, 0, 1)):
        use_banks(case, flush_behind(case, sweep, offset, sweep.job()), "behind%d" % n)
        flush_behind(case, sweep, offset, sweep.selection())

    # a running weight job with a job queued behind it, taken in last + 2
    for n, (offset, command) in enumerate(((-1, CTRL_FLUSH), (0, CTRL_FLUSH), (1, CTRL_FLUSH),
                                           (1, CTRL_FLUSH | CTRL_ABORT), (2, CTRL_FLUSH), (3, CTRL_FLUSH))):
        running = sweep.job(ngroups=2)
        queued = sweep.selection() if offset >= 2 else sweep.job()
        cycle = last_write_cycle(running.job) + offset
        case.fw("# command %x %+d cycles from the last write" % (command, offset))
        use_banks(case, flush_running(case, running, queued, cycle, command), "running%d" % n)

    final_jobs(case, final, None, "final")
    return case


def reset_round(case, mark, low, name):
    reset_at(case, mark, low)
    after_reset(case, name)


def sweep_reset_case(seed):
    case = Case("cut_sweep_reset", seed, "rst_n low for one cycle, with the block's reset swept over the take of a "
                "job queued behind a refused one, the grant, the header step, the slot of group 0, both half-words "
                "of a word, the last write, the push and the end of a selection pass: registers read their reset "
                "values after each, and the jobs after them are exact", [12])
    sweep = Sweep(case)
    final = case.add_job(0xF0, [1, 1], 4, 256, 16, 1, "correlated", ant_mask=0x0F)
    selection = sel_plan(case, 0xF1, [1, 1, 1], 0x0F, [1, 3])
    setup(case, [final])
    sweep.layouts()
    sweep.program_map()
    lag = model.RESET_LAG
    rounds = 0

    def reset(mark, cycle):
        nonlocal rounds
        case.fw("# the block in reset from cycle %d" % cycle)
        reset_round(case, mark, cycle - lag, "reset%d" % rounds)
        rounds += 1

    for offset in (-1, 0, 1):
        mark, _, take = queue_behind(case, sweep.refused(), sweep.job())
        reset(mark, take + offset)
    for offset in (-1, 0, 1):
        case.stage(sweep.job())
        reset(ring(case), grant_cycle() + offset)
    users = 4
    for offset in (users + 3, users + 5):
        plan = sweep.held(users)
        ready = held_ready(plan)
        last = hold_beats(case, plan, "held%d" % rounds, ready)
        assert ready + offset > last
        case.stage(plan)
        mark = ring(case)
        case.signal("held%d" % rounds, "fw")
        reset(mark, ready + offset)
    for offset in (-1, 0, 1):
        plan = sweep.job(ngroups=4)
        case.stage(plan)
        reset(ring(case), slot_cycle(plan.job, 0) + offset)
    for offset in (-1, 0, 1):
        plan = sweep.job(ncs=(1, 1, 1), ngroups=5, mask=0x0C30)
        case.stage(plan)
        reset(ring(case), word_cycle(plan.job, 2) + offset)
    for offset in (0, 1, 2):
        plan = sweep.job(ngroups=3)
        case.stage(plan)
        reset(ring(case), last_write_cycle(plan.job) + offset)
    run_and_commit(case, sweep.job(ngroups=3), "middle")
    for offset in (-1, 0):
        plan = sweep.selection(ncs=(4, 4, 1), samples=(0, 1))
        reset(ring_sel(case, plan), pass_starts(plan)[1] + offset)

    final_jobs(case, final, selection, "final")
    return case


def cases():
    return {
        "cut_abort_last_write": abort_last_write_case,
        "cut_sel_error_pass": sel_error_pass_case,
        "cut_abort_slot": abort_slot_case,
        "cut_reset_locked": reset_locked_case,
        "cut_flush_sel_queued": flush_sel_queued_case,
        "cut_abort_half_words": abort_half_words_case,
        "cut_sweep_abort": sweep_abort_case,
        "cut_sweep_error": sweep_error_case,
        "cut_sweep_flush": sweep_flush_case,
        "cut_sweep_reset": sweep_reset_case,
    }
