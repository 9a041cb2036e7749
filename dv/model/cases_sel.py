import copy
from dataclasses import dataclass

import numpy as np

import czf_channel as ch
import czf_float as fp
import czf_model as model
import czf_select as sel
from cases_ppdu import antenna_counts
from cases_recovery import commit, setup
from cases_reset import reset_values
from cases_tables import layout_write
from make_case import (
    APB_WRITE_CYCLES, CTRL_ABORT, DESC_WINDOW_BASE, descriptor_address, FAULT_AXI_ERROR, FAULT_JOB_ERROR, FAULT_LOCKED_WRITE,
    FAULT_SLOT_DELAY, ID_VALUE, REG_COUNT_SLOT_DELAY, REG_CTRL, REG_FAULT, REG_ID, REG_IRQ_ENABLE, REG_IRQ_STATUS,
    REG_JOB_GROUPS, REG_JOB_ID, REG_JOB_MODE, REG_LAYOUT_BASE, REG_RESULT_CYCLES_DISPATCH,
    REG_RESULT_CYCLES_DOORBELL, REG_RESULT_INFO, REG_RESULT_LIMITED, REG_RESULT_POP, REG_RESULT_SLOT_DELAY,
    REG_RESULT_WEIGHT_SAT, REG_USER_BASE, REPORT_BASE, REPORT_REGION, RESP_SLVERR, Case)

# REGISTERS
REG_JOB_SEL = 0x11C
REG_RESULT_SEL = 0x1DC
REG_RESULT_SEL_ORDER = (0x1E0, 0x1E4)
REG_SEL_CAND = 0x400  # + 16c: SEL_ADDR_LO, SEL_ADDR_HI, SEL_LEN, SEL_CFG
REG_SEL_SAMPLE = 0x600
REG_SEL_ALPHA2 = 0x640
REG_SEL_MIN_METRIC = 0x644

NCAND = sel.MAX_CANDIDATES
NSAMPLE = sel.MAX_SAMPLES
ALPHA2_RESET = int(fp.from_float(0.5))
BELOW_ONE = fp.FP_ONE - 1  # the largest float below 1.0
SIGN = fp.SIGN_BIT

# Stop reasons as the cover module numbers them
STOP_CODES = {sel.STOP_NO_ACTIVE: 0, sel.STOP_MIN_METRIC: 1, sel.STOP_U_LIMIT: 2, sel.STOP_NONE_LEFT: 3}

# Margin of every wait for a selection job's interrupt beyond its exact time
SEL_IRQ_MARGIN = 2000

# Held beats of the slow-memory case sit this many cycles before the skip decision that they must miss
HOLD_MARGIN_DIVISOR = 2


# JOBS AND PLANS


@dataclass
class SelPlan:
    job: sel.SelJob
    table: sel.SelTable
    result: sel.SelResult
    layouts: list = None  # programmed before the job when set

    @property
    def status(self):
        return self.result.status

    @property
    def c(self):
        return self.job.c


def new_job(tag, mask, c, s, u_limit=8, k_limit=None, **options):
    """A selection job, with K_LIMIT of Nt unless given."""
    k_limit = min(8, bin(mask).count("1")) if k_limit is None else k_limit
    return sel.SelJob(tag=tag, ant_mask=mask, c=c, s=s, u_limit=u_limit, k_limit=k_limit, **options)


def changed(job, **changes):
    fields = dict(job.__dict__)
    fields.update(changes)
    return sel.SelJob(**fields)


def new_table(cands, samples, alpha2=ALPHA2_RESET, min_metric=0):
    return sel.SelTable(list(cands), full_samples(samples), alpha2, min_metric)


def table_with(table, **changes):
    fields = dict(candidates=list(table.candidates), samples=list(table.samples), alpha2=table.alpha2,
                  min_metric=table.min_metric)
    fields.update(changes)
    return sel.SelTable(**fields)


def full_samples(samples):
    return list(samples) + [0] * (NSAMPLE - len(samples))


def predict(case, job, table, skipped=None, tsf=0, csi_max_age=0xFFFFFFFF, expect=model.JOB_OK):
    """The model's result of a selection job on the case's memory and layouts as they are now."""
    table = copy.deepcopy(table)
    result = sel.run_selection(job, table, list(case.layouts), case.memory, tsf=tsf, csi_max_age=csi_max_age,
                               skipped=skipped)
    if expect is not None:
        assert result.status == expect, "%s: job %02x gives status %d, expected %d" % (
            case.name, job.tag, result.status, expect)
    if result.status == model.JOB_OK:
        assert result.complete, "%s: a candidate's layout does not name all its angles" % case.name
    return SelPlan(job, table, result)


def pass_list(plan):
    return sel.passes(plan.job, plan.table)


def stop_code(plan):
    return STOP_CODES[plan.result.stop]


def pass_starts(plan, skipped=None):
    """Cycle of the start of each pass and of the metric pass, from the doorbell access.

    The step times are those of the specification (section Time).
    """
    job = plan.job
    last = plan.table.samples[job.s - 1]
    passes = pass_list(plan)
    skipped = skipped or [0] * len(passes)
    cycle = model.TAKE_LAT + sel.SEL_CHECK_BASE + job.c
    starts = []
    for one, d in zip(passes, skipped):
        starts.append(cycle)
        cycle += model.T0 + (last + d) * one.period + sel.SEL_STORE_BASE + 2 * one.period
    starts.append(cycle)
    return starts


def refusal_time(c):
    """Doorbell access to irq of a selection job that fails its checks on an idle engine."""
    return model.TAKE_LAT + sel.SEL_CHECK_BASE + c + model.PUSH_TO_IRQ


# TRACE
# Conditions that a case must reach, read from the model's trace of the iterations.


def m_of(streams):
    """M(c) from the four M(c, j) encodings, absent streams +0."""
    m = list(streams) + [0] * (4 - len(streams))
    low, _ = fp.add(np.int64(m[0]), np.int64(m[1]))
    high, _ = fp.add(np.int64(m[2]), np.int64(m[3]))
    total, _ = fp.add(low, high)
    return int(total)


def cut(value):
    return int(value) & sel.CUT_MASK


def argmax_metrics(plan, n):
    """Uncut M(c) of every active candidate at the argmax of iteration n: E0 at the first, and M_after
    of the iteration before at the others."""
    step = plan.result.iterations[n]
    if n == 0:
        streams = {c: [int(v) for v in plan.result.e0[c, :plan.table.candidates[c].nc]] for c in step.active}
    else:
        streams = {c: plan.result.iterations[n - 1].m_after[c] for c in step.active}
    metrics = {c: m_of(value) for c, value in streams.items()}
    assert all(cut(metrics[c]) == step.metrics[c] for c in step.active), "cut(M) of the trace differs"
    return metrics


def argmax_ties(plan):
    """(iteration, chosen, later candidate, equal uncut) of every later active candidate whose cut(M)
    equals the chosen one's."""
    ties = []
    for n, step in enumerate(plan.result.iterations):
        if step.chosen is None:
            continue
        metrics = argmax_metrics(plan, n)
        for c in step.active:
            if c > step.chosen and step.metrics[c] == step.metrics[step.chosen]:
                ties.append((n, step.chosen, c, metrics[c] == metrics[step.chosen]))
    return ties


def check_argmax(plan):
    """Every argmax of the trace chose the lowest-index active candidate of the largest cut(M)."""
    for n, step in enumerate(plan.result.iterations):
        if not step.active:
            continue
        argmax_metrics(plan, n)
        values = {c: fp.to_float(np.int64(v)) for c, v in step.metrics.items()}
        top = max(values.values())
        first = min(c for c, v in values.items() if v == top)
        floor = fp.to_float(np.int64(plan.table.min_metric))
        assert step.chosen == (first if top > floor else None), "argmax of the trace is not the rule's"


def floored(plan):
    return [(n, p.stream, list(p.floored)) for n, step in enumerate(plan.result.iterations)
            for p in step.projections if p.floored]


def drops(plan):
    """(iteration, candidate, streams whose test held) of every drop."""
    return [(n, c, list(js)) for n, step in enumerate(plan.result.iterations) for c, js in step.dropped.items()]


# REPORTS
# Candidates are built from V of each group, as (groups, nt, nc) arrays, with the default layouts of the
# model's cases, which alternate in codebook, header and skip fields with the candidate's index.


def iid_vs(rng, ncs, nt, groups):
    return [ch.steering(ch.rayleigh(rng, groups, nc, nt), nc) for nc in ncs]


def shared_vs(rng, ncs, nt, groups, rho):
    """Candidates that share one channel with weight rho, so their streams are correlated by about rho."""
    base = ch.rayleigh(rng, groups, 4, nt)
    vs = []
    for nc in ncs:
        own = ch.rayleigh(rng, groups, nc, nt)
        vs.append(ch.steering(rho * base[:, :nc, :] + np.sqrt(1.0 - rho ** 2) * own, nc))
    return vs


def spatial_vs(rng, ncs, nt, groups, rho):
    """Candidates with the antenna correlation rho of czf_channel."""
    return [ch.steering(ch.correlated(rng, groups, nc, nt, rho), nc) for nc in ncs]


def orthogonal_vs(rng, ncs, nt, groups):
    """Candidates whose streams are columns of one unitary matrix in every group."""
    assert sum(ncs) <= nt
    u = ch.random_unitary(rng, groups, nt, nt)
    vs = []
    first = 0
    for nc in ncs:
        vs.append(u[:, :, first:first + nc].copy())
        first += nc
    return vs


def completed(rng, column, nc, position):
    """nc orthonormal columns, one of them the given column (groups, nt) at `position`."""
    groups, nt = column.shape
    start = np.concatenate([column[:, :, None], ch.rayleigh(rng, groups, nt, nc - 1)], axis=2)
    q, r = np.linalg.qr(start)
    q = q * np.sign(np.diagonal(r, axis1=1, axis2=2)).conj()[:, None, :]
    order = list(range(1, nc))
    order.insert(position, 0)
    return q[:, :, order]


CHANNEL_KINDS = ("iid", "orthogonal", "shared0.5", "shared0.9", "spatial0.7", "spatial0.95")


def channel_vs(rng, ncs, nt, groups, kind):
    """V of each candidate for one of CHANNEL_KINDS."""
    if kind == "orthogonal" and sum(ncs) <= nt:
        return orthogonal_vs(rng, ncs, nt, groups)
    if kind.startswith("shared"):
        return shared_vs(rng, ncs, nt, groups, float(kind[6:]))
    if kind.startswith("spatial"):
        return spatial_vs(rng, ncs, nt, groups, float(kind[7:]))
    return iid_vs(rng, ncs, nt, groups)


def place(case, vs, nt, layouts=None, snr=False, snr_codes=None, addresses=None, shapes=None):
    """Reports of candidates in memory, one a region, and their table entries.

    vs: V of each candidate over the groups of its report. layouts: a ch.Layout for a candidate in place
    of the default one, or None. shapes: the index whose default layout a candidate takes (its own by
    default), so that twins share a codebook. snr: layouts with SNR fields and codes in the headers,
    snr_codes[c] or drawn over 0 to 40 dB.
    """
    cands = []
    for c, v in enumerate(vs):
        nc = v.shape[2]
        layout = None if layouts is None else layouts[c]
        if layout is None:
            shape = c if shapes is None else shapes[c]
            layout = case.default_snr_layout(nt, nc, shape) if snr else case.default_layout(nt, nc, shape)
        codes = None
        if layout.snr_mode != ch.SNR_NONE:
            codes = snr_codes[c] if snr_codes is not None else case.draw_snr_codes(layout, nc)
        phi, psi = ch.decompose(v)
        phi_code, psi_code = ch.quantise(phi, psi, case.layout_codebook(layout))
        data = ch.pack_report(case.rng, layout, phi_code, psi_code, int(case.rng.integers(0, 17)),
                              snr_codes=codes)
        if addresses is None:
            address = REPORT_BASE + case.regions * REPORT_REGION + int(case.rng.integers(0, 4096))
        else:
            address = addresses[c]
        case.regions += 1
        case.memory.write(address, data)
        cands.append(sel.SelCandidate(address, len(data), case.layout_index(layout), nc))
    return cands


def needed_bytes(case, cand, last):
    """Bytes of a report that groups 0 to `last` need."""
    layout = case.layouts[cand.layout]
    return -(-(layout.header_bits + (last + 1) * layout.group_bits) // 8)


def spread_samples(rng, count, last):
    """count strictly increasing sample groups ending at `last`."""
    if count == 1:
        return [last]
    rest = sorted(int(g) for g in rng.choice(last, size=count - 1, replace=False))
    return rest + [last]


def reset_layouts(case):
    case.layouts = [None] * model.NLAYOUT
    case.layout_keys = {}


def mask_of(nt, rng=None):
    if rng is None:
        return (1 << nt) - 1
    mask = 0
    for antenna in rng.permutation(model.NANT)[:nt]:
        mask |= 1 << int(antenna)
    return mask


# FIRMWARE


def table_words(table):
    """Every word of the selection table as it is programmed, by address."""
    words = {}
    for c, cand in enumerate(table.candidates):
        base = REG_SEL_CAND + 16 * c
        words[base] = cand.address & 0xFFFFFFFF
        words[base + 4] = (cand.address >> 32) & 0xFF
        words[base + 8] = cand.length & 0xFFFFF
        words[base + 12] = (cand.layout & 7) | (((cand.nc - 1) & 3) << 4)
    for i, value in enumerate(table.samples):
        words[REG_SEL_SAMPLE + 4 * i] = value & 0x3FF
    words[REG_SEL_ALPHA2] = table.alpha2 & fp.FP_MASK
    words[REG_SEL_MIN_METRIC] = table.min_metric & fp.FP_MASK
    return words


def reset_words():
    """The selection table after reset: every word 0, SEL_ALPHA2 0.5."""
    words = {REG_SEL_CAND + 4 * n: 0 for n in range(4 * NCAND)}
    words.update({REG_SEL_SAMPLE + 4 * i: 0 for i in range(NSAMPLE)})
    words[REG_SEL_ALPHA2] = ALPHA2_RESET
    words[REG_SEL_MIN_METRIC] = 0
    return words


def held_words(case):
    """The case's copy of the selection table as the block holds it."""
    if not hasattr(case, "sel_words"):
        case.sel_words = reset_words()
    return case.sel_words


def program_table(case, table):
    """Write the words of the table that differ from what the block holds."""
    held = held_words(case)
    case.fw("# selection table")
    for address, value in sorted(table_words(table).items()):
        if held[address] != value:
            case.write(address, value)
            held[address] = value


def read_table(case, count, samples=NSAMPLE):
    """Read back the words of the first candidates, the samples and the thresholds."""
    held = held_words(case)
    addresses = [REG_SEL_CAND + 4 * n for n in range(4 * count)]
    addresses += [REG_SEL_SAMPLE + 4 * i for i in range(samples)] + [REG_SEL_ALPHA2, REG_SEL_MIN_METRIC]
    for address in addresses:
        case.read(address, held[address])


def stage_sel(case, job):
    case.fw("# stage selection job %02x" % job.tag)
    case.write(REG_JOB_MODE, job.mode_word)
    case.stage_ant_hi(job)
    case.write(REG_JOB_ID, job.tag)
    case.write(REG_JOB_SEL, job.sel_word)
    if job.ngroups:
        case.write(REG_JOB_GROUPS, job.ngroups)


def order_words(order):
    words = [0, 0]
    for n, c in enumerate(order):
        words[n // 4] |= (c & 0x1F) << (8 * (n % 4))
    return words


def sel_result(case, plan, status=None, cycles_doorbell=None, cycles_dispatch=None, slot_delay=0, overflow=None,
               pop=True):
    """Check every field of the head result of a selection job.

    status: the model's when left out. overflow: the model's for an OK job, and unchecked for a job that
    ends otherwise unless given. cycles_*: None leaves the count unchecked.
    """
    result = plan.result
    status = result.status if status is None else status
    ok = status == model.JOB_OK
    if ok:
        overflow = result.overflow
    info = plan.job.tag | (status << 8) | (1 << 13) | (int(bool(overflow)) << 14)
    if ok:
        assert info == result.info_word(plan.job)
    mask = 0xFFFFFFFF if overflow is not None else 0xFFFFFFFF & ~(1 << 14)
    case.read(REG_RESULT_INFO, info, mask)
    case.read(REG_RESULT_WEIGHT_SAT, 0)
    if cycles_doorbell is not None:
        case.read(REG_RESULT_CYCLES_DOORBELL, cycles_doorbell)
    if cycles_dispatch is not None:
        case.read(REG_RESULT_CYCLES_DISPATCH, cycles_dispatch)
    if slot_delay is not None:
        case.read(REG_RESULT_SLOT_DELAY, slot_delay)
    case.read(REG_RESULT_LIMITED, 0)
    chosen, order = 0, [0, 0]
    if ok:
        chosen = len(result.order) | (result.streams << 8)
        order = order_words(result.order)
        assert result.users == len(result.order)
        assert chosen == result.result_sel and tuple(order) == tuple(result.order_words)
    case.read(REG_RESULT_SEL, chosen)
    case.read(REG_RESULT_SEL_ORDER[0], order[0])
    case.read(REG_RESULT_SEL_ORDER[1], order[1])
    if pop:
        case.write(REG_RESULT_POP, 0)


def clear_result(case):
    case.write(REG_IRQ_STATUS, 1)
    case.read(REG_IRQ_STATUS, 0, 1)
    case.read(REG_RESULT_INFO, 0)
    case.read(REG_RESULT_SEL, 0)


def doorbell_sel(case, plan):
    """Write the plan's table where it differs, stage its job and ring the doorbell."""
    program_table(case, plan.table)
    stage_sel(case, plan.job)
    case.fw("doorbell")


def take_result(case, plan, timeout, job_cycles=None, reads=(), **fields):
    """Wait for a selection job's interrupt, check its head result and clear it.

    job_cycles: the time from the doorbell that the testbench counts too, where it applies. reads:
    (address, value, mask) of registers read before the interrupt status. fields: those of sel_result.
    """
    case.fw("wait_irq %d" % timeout)
    if job_cycles is not None:
        case.fw("expect_job_cycles %d" % job_cycles)
    for address, value, mask in reads:
        case.read(address, value, mask)
    case.read(REG_IRQ_STATUS, 1, 1)
    sel_result(case, plan, **fields)
    clear_result(case)


def wait_sel(case, plan, formula=True, last_doorbell=True, extra_timeout=0):
    """Wait for a selection job that ends OK, check its result and pop it.

    formula: the job's doorbell found the engine idle. last_doorbell: no doorbell followed it, so the
    testbench's own count from the doorbell applies too.
    """
    result = plan.result
    assert result.status == model.JOB_OK
    cycles = result.cycles_doorbell
    take_result(case, plan, cycles + SEL_IRQ_MARGIN + extra_timeout, cycles if formula and last_doorbell else None,
                cycles_doorbell=cycles if formula else None, cycles_dispatch=result.cycles_dispatch,
                slot_delay=result.slot_delay)


def run_sel(case, plan):
    doorbell_sel(case, plan)
    wait_sel(case, plan)


def run_plans(case, plans):
    """Run OK jobs one after another, each with its own layouts where it has them."""
    for plan in plans:
        if plan.layouts is not None:
            case.program_layouts(plan.layouts)
        check_argmax(plan)
        run_sel(case, plan)


def failed_sel(case, plan):
    """Doorbell a selection job that fails a check on an idle engine, and check its result."""
    assert plan.status != model.JOB_OK
    doorbell_sel(case, plan)
    cycles = refusal_time(plan.c)
    assert plan.result.cycles_doorbell == cycles
    case.faults |= 1 << FAULT_JOB_ERROR
    take_result(case, plan, cycles + 20, cycles, cycles_doorbell=cycles, cycles_dispatch=0, overflow=False)


def ended_sel(case, plan, status, cycles, **fields):
    """A selection job that ends with an error status `cycles` after its doorbell access."""
    case.faults |= 1 << FAULT_JOB_ERROR
    if status == model.JOB_AXI_ERROR:
        case.faults |= 1 << FAULT_AXI_ERROR
    take_result(case, plan, cycles + 20, cycles, status=status, cycles_doorbell=cycles,
                cycles_dispatch=cycles - model.TAKE_LAT - sel.SEL_CHECK_BASE - plan.c,
                **fields)


def settle(case):
    """Idle after a job that ended in error, then check that the block is idle."""
    case.fw("idle 300")
    idle_status(case)
    case.status()


def weight_ppdu(case, plan, ready, done):
    """Hand the tone thread a weight job's bank to commit and run a PPDU on, and wait until it has."""
    case.signal(ready, "fw")
    commit(case, plan, ready, done)
    case.wait(done, "fw")


def idle_status(case):
    case.status_fields(queue=0, busy=0, results=0, owed=0)


def finish(case):
    case.counters()
    case.status(idle=True)


def begin(case):
    case.preamble()
    case.program_layouts()
    idle_status(case)


# ONE CANDIDATE AND PACKING


def packing_case(name, seed, description, ncs, mask, last, s, u_limit, k_limit, count, kind="iid", extra=()):
    """Jobs on one table whose candidates pack into `count` passes, each changed as `extra` says."""
    case = Case(name, seed, description, [])
    nt = bin(mask).count("1")
    vs = channel_vs(case.rng, ncs, nt, last + 1, kind)
    table = new_table(place(case, vs, nt), spread_samples(case.rng, s, last))
    job = new_job(0x10, mask, len(ncs), s, u_limit, k_limit)
    plans = [predict(case, job, table)]
    assert len(pass_list(plans[0])) == count, (name, pass_list(plans[0]))
    for n, changes in enumerate(extra):
        plans.append(predict(case, changed(job, tag=0x11 + n, **changes), table))
    begin(case)
    for plan in plans:
        check_argmax(plan)
        run_sel(case, plan)
        idle_status(case)
    read_table(case, len(ncs))
    finish(case)
    return case, plans


def one_candidate_case(seed):
    case, plans = packing_case(
        "sel_one_candidate", seed, "cg_sel.passes, cg_sel.stop: one single-stream candidate on four antennas "
        "with three sample groups: chosen, and the job stops with no candidate active after the choice; then "
        "with one sample group the same; results and job times exact", [1], 0x0F, 5, 3, 8, 1, 1,
        extra=[dict(s=1, k_limit=4)])
    for plan in plans:
        assert plan.result.order == [0] and plan.result.stop == sel.STOP_NONE_LEFT
    return case


def one_pass_case(seed):
    case, plans = packing_case(
        "sel_one_pass", seed, "cg_sel.passes: eight single-stream candidates on eight antennas in one pass of "
        "K = 8, three users chosen, then all eight allowed: results and job times exact", [1] * 8, 0xFF, 9, 4, 3,
        3, 1, extra=[dict(u_limit=8, k_limit=8)])
    assert plans[0].result.stop == sel.STOP_U_LIMIT and len(plans[0].result.order) == 3
    return case


def four_passes_case(seed):
    case, plans = packing_case(
        "sel_four_passes", seed, "cg_sel.passes: 32 single-stream candidates on eight antennas with antenna "
        "correlation 0.7, packed into four passes of eight, up to eight users: results and job times exact",
        [1] * 32, 0xFF, 6, 3, 8, 8, 4, kind="spatial0.7")
    return case


MIXED_NCS = [2, 3, 1, 4, 2, 2, 1, 3, 4, 1, 1, 2]


def mixed_case(seed):
    case, plans = packing_case(
        "sel_mixed_nc", seed, "candidates of %s streams on eight antennas, packed unevenly into passes of K = 6, "
        "8, 8 and 4, with U_LIMIT 4 and K_LIMIT 6, then K_LIMIT 3 so that candidates of more streams are not "
        "active after the first choice: results and job times exact" % MIXED_NCS, MIXED_NCS, 0xFF, 7, 4, 4, 6,
        4, extra=[dict(k_limit=3)])
    assert [one.k for one in pass_list(plans[0])] == [6, 8, 8, 4]
    return case


def k_above_nt_case(seed):
    case, plans = packing_case(
        "sel_k_above_nt", seed, "eight single-stream candidates on two antennas (mask 0x90), so the pass has "
        "K = 8 above Nt = 2: two users fill the span; then K_LIMIT 1; results and job times exact", [1] * 8,
        0x90, 4, 5, 8, 2, 1, extra=[dict(k_limit=1)])
    assert len(plans[0].result.order) <= 2 and len(plans[1].result.order) == 1
    return case


SIX_NCS = [4, 1] * 5 + [4, 3]


def six_passes_case(seed):
    # A pass that ends on its streams holds at least five, as the next candidate has at most four, so
    # seven passes would need 34 streams and six are the most that 32 allow.
    case, plans = packing_case(
        "sel_six_passes", seed, "cg_sel.passes: %s streams on eight antennas, 32 in all, in five passes of "
        "five streams and one of seven, the most passes that 32 streams allow: results and job times exact"
        % SIX_NCS, SIX_NCS, 0xFF, 2, 2, 8, 8, 6, kind="shared0.5")
    return case


# THE RULE


def search(case, build, condition, tries=40):
    """Draw with `build` until the plans it returns meet `condition`. Returns them."""
    for _ in range(tries):
        # a later draw writes its reports over those of the draw before
        state = (case.regions, list(case.layouts), dict(case.layout_keys))
        plans = build()
        if condition(plans):
            return plans
        case.regions, case.layouts, case.layout_keys = state
    raise AssertionError("%s: no draw meets the case's condition" % case.name)


def drops_case(seed):
    case = Case("sel_rule_drops", seed, "c_sel_drop, c_sel_drop_partial: orthogonal candidates of 2, 1, 3 and 2 "
                "streams, all chosen and none dropped; exact twins among four candidates, one twin dropped by the "
                "other; a four-stream candidate whose third stream repeats a chosen one-stream candidate, dropped "
                "by that stream alone (SNR weighting puts the one-stream candidate first); SEL_ALPHA2 of 1.0 "
                "refused BAD_MODE and the largest float below 1.0 accepted, where only the twin is dropped, by its "
                "residual below 2^-20 of its E0 after earlier choices took most of its energy; results and job "
                "times exact", [])
    groups = 6
    samples = [1, 3, 5]

    # orthogonal
    ncs = [2, 1, 3, 2]
    table = new_table(place(case, orthogonal_vs(case.rng, ncs, 8, groups), 8), samples)
    orthogonal = predict(case, new_job(0x21, 0xFF, 4, 3), table)
    assert orthogonal.result.order and sorted(orthogonal.result.order) == [0, 1, 2, 3] and not drops(orthogonal)

    # exact twins at 0 and 2, with the same layout shape
    def twin_build():
        vs = iid_vs(case.rng, [1, 1, 1, 1], 8, groups)
        vs[2] = vs[0].copy()
        table = new_table(place(case, vs, 8, shapes=[0, 1, 0, 1]), samples)
        return [predict(case, new_job(0x22, 0xFF, 4, 3), table)]

    def twin_dropped(plans):
        order = plans[0].result.order
        return (0 in order) != (2 in order) and any(c in (0, 2) and js == [0] for _, c, js in drops(plans[0]))

    twins = search(case, twin_build, twin_dropped)[0]

    # a four-stream candidate repeating the first candidate's stream in its third stream
    def repeat_build():
        first = iid_vs(case.rng, [1], 8, groups)[0]
        four = completed(case.rng, first[:, :, 0], 4, 2)
        rest = iid_vs(case.rng, [1, 2], 8, groups)
        codes = [[100], [0], [20], [20]]
        table = new_table(place(case, [first, four] + rest, 8, snr=True, snr_codes=codes), samples)
        return [predict(case, new_job(0x23, 0xFF, 4, 3, snr=True), table)]

    def repeat_dropped(plans):
        plan = plans[0]
        return plan.result.order[:1] == [0] and (0, 1, [2]) in drops(plan)

    repeat = search(case, repeat_build, repeat_dropped)[0]

    # the largest SEL_ALPHA2 below 1.0, and 1.0 refused
    def near_build():
        vs = shared_vs(case.rng, [1] * 5, 8, groups, 0.9)
        vs[3] = vs[1].copy()
        table = new_table(place(case, vs, 8, shapes=[0, 1, 2, 1, 4]), samples, alpha2=BELOW_ONE)
        return [predict(case, new_job(0x24, 0xFF, 5, 3), table)]

    def only_twin(plans):
        plan = plans[0]
        dropped = drops(plan)
        if len(dropped) != 1 or dropped[0][1] not in (1, 3):
            return False
        # the loss test alone would keep the twin
        n, c, _ = dropped[0]
        step = plan.result.iterations[n]
        loss = fp.to_float(np.int64(step.m_before[c][0])) - fp.to_float(np.int64(step.m_after[c][0]))
        return loss < fp.to_float(np.int64(BELOW_ONE)) * fp.to_float(np.int64(plan.result.e0[c, 0]))

    near = search(case, near_build, only_twin)[0]
    refused = predict(case, changed(near.job, tag=0x25), table_with(near.table, alpha2=fp.FP_ONE),
                      expect=model.JOB_BAD_MODE)

    begin(case)
    run_plans(case, (orthogonal, twins, repeat, near))
    failed_sel(case, refused)
    read_table(case, 5)
    finish(case)
    return case


def ties_case(seed):
    case = Case("sel_rule_ties", seed, "c_sel_tie, c_sel_cut_tie: two exact twins, so the argmax ties on equal "
                "metrics and the lower index is chosen; and candidates whose metrics differ only in the eight "
                "fraction bits that the argmax clears, where a later candidate with the larger metric loses to the "
                "lower index; results and job times exact", [])
    groups = 4

    def exact_build():
        vs = iid_vs(case.rng, [1, 1, 1], 8, groups)
        vs[1] = vs[0].copy()
        table = new_table(place(case, vs, 8, shapes=[0, 0, 1]), [0, 2, 3])
        return [predict(case, new_job(0x31, 0xFF, 3, 3), table)]

    def exact_tie(plans):
        return any(equal and first == 0 and later == 1 for _, first, later, equal in argmax_ties(plans[0]))

    exact = search(case, exact_build, exact_tie)[0]

    def cut_build():
        vs = iid_vs(case.rng, [1] * 8, 8, groups)
        table = new_table(place(case, vs, 8), [1, 2, 3])
        return [predict(case, new_job(0x32, 0xFF, 8, 3, u_limit=4, k_limit=4), table)]

    def larger_later(plans):
        plan = plans[0]
        for n, first, later, equal in argmax_ties(plan):
            metrics = argmax_metrics(plan, n)
            if not equal and fp.to_float(np.int64(metrics[later])) > fp.to_float(np.int64(metrics[first])):
                return True
        return False

    cut_tie = search(case, cut_build, larger_later)[0]
    begin(case)
    run_plans(case, (exact, cut_tie))
    finish(case)
    return case


def floor_case(seed):
    case = Case("sel_rule_floor", seed, "c_sel_floor: a candidate identical to another in one of four sample "
                "groups only, so it is not dropped, and when both are chosen the normalization of that sample "
                "has a residual below 2^-20 and gives q = +0; results and job times exact", [])
    groups = 8

    def build():
        vs = iid_vs(case.rng, [1] * 5, 8, groups)
        vs[1][2] = vs[0][2]
        table = new_table(place(case, vs, 8, shapes=[0, 0, 1, 2, 3]), [0, 2, 5, 7])
        return [predict(case, new_job(0x41, 0xFF, 5, 4), table)]

    plan = search(case, build, lambda plans: any(1 in s for _, _, s in floored(plans[0])))[0]
    begin(case)
    check_argmax(plan)
    run_sel(case, plan)
    finish(case)
    return case


def stops_case(seed):
    case = Case("sel_stops", seed, "cg_sel.stop: every stop condition: no candidate active at the first argmax "
                "(two-stream candidates and K_LIMIT 1), and at a later one after a twin is dropped; the metric at "
                "SEL_MIN_METRIC at the first argmax, at a later one, and SEL_MIN_METRIC of -0 taken as 0; "
                "U_LIMIT users chosen; no candidate active after a choice, by count and by K_LIMIT; each OK with "
                "exact results and job times", [])
    groups = 5
    samples = [0, 2, 4]
    nt = 4
    mask = 0x0F
    plans = []

    # no candidate active at the first argmax
    two = new_table(place(case, iid_vs(case.rng, [2, 2, 2], nt, groups), nt), samples)
    plans.append((predict(case, new_job(0x51, mask, 3, 3, k_limit=1), two), sel.STOP_NO_ACTIVE))
    # a twin dropped, so none active at the second argmax
    vs = iid_vs(case.rng, [1, 1], nt, groups)
    vs[1] = vs[0].copy()
    twins = new_table(place(case, vs, nt, shapes=[0, 0]), samples)
    plans.append((predict(case, new_job(0x52, mask, 2, 3), twins), sel.STOP_NO_ACTIVE))

    # metric at SEL_MIN_METRIC: above every metric, then between the first choice and the rest
    one = new_table(place(case, shared_vs(case.rng, [1] * 4, nt, groups, 0.8), nt), samples)
    high = table_with(one, min_metric=int(fp.from_float(4.0)))
    plans.append((predict(case, new_job(0x53, mask, 4, 3), high), sel.STOP_MIN_METRIC))
    base = predict(case, new_job(0x54, mask, 4, 3), one)
    second = base.result.iterations[1]
    threshold = max(fp.to_float(np.int64(v)) for v in second.metrics.values())
    between = table_with(one, min_metric=int(fp.from_float(threshold)))
    plans.append((predict(case, new_job(0x55, mask, 4, 3), between), sel.STOP_MIN_METRIC))
    negative_zero = table_with(one, min_metric=SIGN)
    zero = predict(case, new_job(0x56, mask, 4, 3), negative_zero)
    assert zero.result.order == base.result.order
    plans.append((zero, base.result.stop))

    # U_LIMIT, and none active after a choice by count and by K_LIMIT
    plans.append((predict(case, new_job(0x57, mask, 4, 3, u_limit=2), one), sel.STOP_U_LIMIT))
    plans.append((predict(case, new_job(0x58, mask, 1, 3), one), sel.STOP_NONE_LEFT))
    plans.append((predict(case, new_job(0x59, mask, 3, 3, k_limit=3), two), sel.STOP_NONE_LEFT))

    for plan, stop in plans:
        assert plan.result.stop == stop, (plan.job.tag, plan.result.stop, stop)
    assert len(plans[3][0].result.order) >= 1 and len(plans[1][0].result.iterations) >= 2
    begin(case)
    run_plans(case, [plan for plan, _ in plans])
    finish(case)
    return case


def snr_case(seed):
    case = Case("sel_snr_weight", seed, "c_sel_snr: SNR weighting with JOB_MODE's MMSE bit clear: two exact twins "
                "and a third candidate, where unit weights choose the lower twin and drop the other, and codes one "
                "dB apart in the higher twin's favour reverse the choice; the unit-weight job again with the MMSE "
                "bit set, which a selection job ignores; per-user and per-stream codes; results and job times "
                "exact", [])
    groups = 4
    samples = [1, 3]
    vs = iid_vs(case.rng, [1, 1, 2], 8, groups)
    vs[1] = vs[0].copy()
    codes = [[40], [44], [20, 30]]
    table = new_table(place(case, vs, 8, snr=True, snr_codes=codes, shapes=[0, 0, 2]), samples)
    unit = predict(case, new_job(0x61, 0xFF, 3, 2), table)
    weighted = predict(case, new_job(0x62, 0xFF, 3, 2, snr=True), table)
    ignored = predict(case, new_job(0x63, 0xFF, 3, 2, mmse=True, users=4, frobenius=True, limit=True, slot=3,
                                    nfft_code=4, ng_code=4, ngroups=1000), table)
    assert 0 in unit.result.order and 1 not in unit.result.order
    assert 1 in weighted.result.order and 0 not in weighted.result.order
    assert ignored.result.order == unit.result.order
    begin(case)
    run_plans(case, (unit, weighted, ignored))
    finish(case)
    return case


def snr_table_case(seed):
    case = Case("sel_snr_table", seed, "c_sel_snr: every SNR code through the SNR weight of a selection job, in "
                "eight jobs of 32 one-stream candidates with one code each, codes -128 to 127 in order; results and "
                "job times exact", [])
    groups = 2
    plans = []
    for job_index in range(8):
        reset_layouts(case)
        vs = iid_vs(case.rng, [1] * 32, 8, groups)
        codes = [[(32 * job_index + c) - 128] for c in range(32)]
        table = new_table(place(case, vs, 8, snr=True, snr_codes=codes, shapes=[0] * 32), [0])
        plan = predict(case, new_job(0x70 + job_index, 0xFF, 32, 1, u_limit=1, snr=True), table)
        plan.layouts = list(case.layouts)
        plans.append(plan)
    begin(case)
    run_plans(case, plans)
    finish(case)
    return case


# CHECKS


def layout_regs(header_bits, group_bits, entries, snr_pos=0, snr_mode=ch.SNR_NONE):
    return model.LayoutRegs(list(entries), header_bits, group_bits, snr_pos, snr_mode)


def put_layout(case, index, regs):
    """Write layout `index` of the block, its first 128 entries at most."""
    case.fw("# layout %d" % index)
    base = REG_LAYOUT_BASE + 8 * index
    case.write(base, regs.cfg_word)
    case.write(base + 4, regs.group_word)
    entries = regs.entries + [0] * (len(regs.entries) % 2)
    for j in range(min(len(entries), model.MAX_FIELDS) // 2):
        case.write(descriptor_address(index, j), entries[2 * j] | (entries[2 * j + 1] << 16))


def checks_case(seed):
    case = Case("sel_checks", seed, "cg_result.status: every BAD_MODE cause of a selection job (SU, a zero mask, "
                "N above 32, a candidate with more streams than Nt, K_LIMIT above Nt, sample groups equal and "
                "decreasing, SEL_ALPHA2 negative, zero, of zero exponent, 1.0 and 2.0, SEL_MIN_METRIC negative), "
                "every BAD_LAYOUT cause (no field, no group bits, fields wider than the group, more than 128 "
                "fields, more than 1,024 header or group bits, the fields of a pass beyond its period, SNR "
                "weighting with SNR mode 0 or 3, codes past the header and no header), SHORT_REPORT judged on the "
                "groups up to the last sample, STALE, and the priority of the four; each refused %d + C cycles "
                "after the doorbell with no choice; the same causes past C, a report long enough for the last "
                "sample but not for JOB_GROUPS, SEL_MIN_METRIC of -0 and a non-increasing pair of samples past S "
                "are accepted; results and job times exact" % (model.TAKE_LAT + sel.SEL_CHECK_BASE
                                                               + model.PUSH_TO_IRQ), [], use_cases=[5])
    nt = 4
    mask = 0x0F
    groups = 12
    last = 5
    samples = [1, 3, last]
    ncs = [1, 2, 1, 4]
    vs = iid_vs(case.rng, ncs, nt, groups)
    cands = place(case, vs, nt, snr=True)
    base_table = new_table(cands, samples)
    base_job = new_job(0x70, mask, 4, 3, u_limit=3, ngroups=model.MAX_GROUPS)
    good = predict(case, base_job, base_table)
    plans = []  # (plan, layouts that differ from the case's, CSI_MAX_AGE)
    tags = iter(range(0x71, 0x100))

    spare = model.NLAYOUT - 1
    assert all(c.layout != spare for c in cands)
    own = copy.deepcopy(case.layouts[cands[0].layout])

    def add(status, job_changes=None, table=None, layouts=None, csi_max_age=None):
        table = base_table if table is None else table
        layouts = dict(layouts or {})
        if any(cand.layout == spare for cand in table.candidates) and spare not in layouts:
            layouts[spare] = own
        saved = list(case.layouts)
        for index, regs in layouts.items():
            case.layouts[index] = regs
        options = {} if csi_max_age is None else dict(tsf=model.TAKE_LAT, csi_max_age=csi_max_age)
        plan = predict(case, changed(base_job, tag=next(tags), **(job_changes or {})), table, expect=status,
                       **options)
        case.layouts = saved
        plans.append((plan, layouts, csi_max_age))
        return plan

    def accepted(job_changes=None, table=None, layouts=None):
        return add(model.JOB_OK, job_changes, table, layouts)

    def with_cand(table, c, **changes):
        cands = list(table.candidates)
        fields = dict(cands[c].__dict__)
        fields.update(changes)
        cands[c] = sel.SelCandidate(**fields)
        return table_with(table, candidates=cands)

    bad_mode = model.JOB_BAD_MODE
    bad_layout = model.JOB_BAD_LAYOUT

    # BAD_MODE
    add(bad_mode, dict(su=True))
    add(bad_mode, dict(ant_mask=0))
    add(bad_mode, dict(c=9), table_with(base_table, candidates=[cands[3]] * 9))
    add(bad_mode, dict(ant_mask=0x07, k_limit=3))  # candidate 3 has four streams
    add(bad_mode, dict(k_limit=5))
    add(bad_mode, table=table_with(base_table, samples=full_samples([1, 3, 3])))
    add(bad_mode, table=table_with(base_table, samples=full_samples([1, 4, 3])))
    for alpha2 in (SIGN | ALPHA2_RESET, 0, 0x00ABCD, fp.FP_ONE, int(fp.from_float(2.0))):
        add(bad_mode, table=table_with(base_table, alpha2=alpha2))
    add(bad_mode, table=table_with(base_table, min_metric=SIGN | fp.FP_ONE))
    # SEL_MIN_METRIC of -0, and samples past S out of order
    accepted(table=table_with(base_table, min_metric=SIGN, samples=full_samples(samples + [9, 9, 2])))

    # BAD_LAYOUT, on a layout of its own for candidate 0
    spare_table = with_cand(base_table, 0, layout=spare)

    def variant(**changes):
        fields = dict(entries=list(own.entries), header_bits=own.header_bits, group_bits=own.group_bits,
                      snr_pos=own.snr_pos, snr_mode=own.snr_mode)
        fields.update(changes)
        return model.LayoutRegs(**fields)

    skip = 2 << 14  # a one-bit skip field
    causes = [
        variant(entries=[]),
        variant(group_bits=0),
        variant(group_bits=model.layout_bits(own) - 1),
        variant(entries=own.entries + [skip] * (model.MAX_FIELDS + 1 - len(own.entries))),
        variant(header_bits=model.MAX_LAYOUT_BITS + 1),
        variant(group_bits=model.MAX_LAYOUT_BITS + 1),
    ]
    for regs in causes:
        add(bad_layout, table=spare_table, layouts={spare: regs})
    # SNR fields, refused with SNR weighting only
    snr_causes = [variant(snr_mode=ch.SNR_NONE), variant(snr_mode=model.SNR_INVALID),
                  variant(snr_pos=own.header_bits - 7), variant(header_bits=0, snr_pos=0)]
    for regs in snr_causes:
        add(bad_layout, dict(snr=True), spare_table, {spare: regs})
    accepted(dict(snr=False), spare_table, {spare: snr_causes[1]})
    accepted(dict(snr=True), spare_table, {spare: own})

    # the fields of a pass within its period: 17 fields alone at P = 8, and beside a three-stream candidate
    long_layout = variant(entries=own.entries + [skip] * (17 - len(own.entries)),
                          group_bits=own.group_bits + 17 - len(own.entries))
    alone = table_with(spare_table, candidates=spare_table.candidates[:1])
    add(bad_layout, dict(c=1), alone, {spare: long_layout})
    three = place(case, iid_vs(case.rng, [3], nt, groups), nt, snr=True)
    pair = table_with(spare_table, candidates=spare_table.candidates[:1] + three)
    accepted(dict(c=2), pair, {spare: long_layout})
    # a bad layout past C
    accepted(dict(c=3), spare_table, {cands[3].layout: variant(entries=[])})

    # SHORT_REPORT on the groups up to the last sample
    need = needed_bytes(case, cands[2], last)
    assert need < needed_bytes(case, cands[2], groups - 1)
    short = with_cand(base_table, 2, length=need - 1)
    add(model.JOB_SHORT_REPORT, table=short)
    accepted(table=with_cand(base_table, 2, length=need))
    accepted(dict(c=3, k_limit=2), with_cand(base_table, 3, length=0))

    # priority: BAD_MODE, BAD_LAYOUT, SHORT_REPORT, STALE
    add(bad_mode, dict(k_limit=5), spare_table, {spare: causes[0]})
    add(bad_layout, table=with_cand(short, 0, layout=spare), layouts={spare: causes[1]})
    add(model.JOB_STALE, csi_max_age=0)
    add(model.JOB_SHORT_REPORT, table=short, csi_max_age=0)

    begin(case)
    run_sel(case, good)
    base = list(case.layouts)
    written = list(base)  # the layouts that the block holds
    for plan, layouts, csi_max_age in plans:
        for index in range(model.NLAYOUT):
            want = layouts.get(index, base[index])
            if want is not None and want is not written[index]:
                put_layout(case, index, want)
                written[index] = want
        if csi_max_age is not None:
            case.set_csi_max_age(csi_max_age)
        if plan.status == model.JOB_OK:
            check_argmax(plan)
            run_sel(case, plan)
        else:
            failed_sel(case, plan)
        if csi_max_age is not None:
            case.set_csi_max_age(0xFFFFFFFF)
    read_table(case, 4)
    finish(case)
    return case


# THE FIELDS OF A PASS
# Candidates of (streams, fields) that pack into passes of K = 5, 5 and 4, whose field pairs fill each
# period exactly: 10 + 30 = 40, 24 + 16 = 40 and 32. The refusals lengthen one layout of a pass that is
# not the job's last by one pair.
PASS_FIELD_CANDIDATES = [(1, 20), (4, 59), (4, 47), (1, 32), (4, 63)]
PASS_FIELD_REFUSALS = [(4, 1, 61), (5, 3, 33)]  # (C, candidate whose layout is lengthened, its fields)


def fields_layout(nt, nc, fields, shape):
    """A layout of exactly `fields` fields: the angles between skip fields, alternating with the shape."""
    angles = len(ch.angle_order(nt, nc))
    if shape % 2 == 0:
        return ch.make_layout(nt, nc, ch.CODEBOOKS[1], header_bits=40 + 8 * nc,
                              skip_after=[1] * (fields - angles), pad_bits=3)
    return ch.make_layout(nt, nc, ch.CODEBOOKS[0], header_bits=8 * nc, skip_before=[4],
                          skip_after=[1] * (fields - angles - 1))


def lengthened(regs, fields):
    """The layout with one-bit skip fields appended up to `fields`, its group bits grown to hold them."""
    extra = fields - regs.num_fields
    return model.LayoutRegs(list(regs.entries) + [ch.Field(ch.FIELD_SKIP, 1).entry()] * extra, regs.header_bits, regs.group_bits + extra,
                            regs.snr_pos, regs.snr_mode)


def pass_pairs(plan, layouts):
    """(sum over its candidates of ceil(FIELDS(c) / 2), P) of each pass of the job."""
    cands = plan.table.candidates
    return [(sum(-(-layouts[cands[c].layout].num_fields // 2) for c in one.candidates), one.period)
            for one in pass_list(plan)]


def pass_fields_case(seed):
    case = Case("sel_pass_fields", seed, "cg_result.status: BAD_LAYOUT of a selection job from the fields of a "
                "pass that is not its last, the first of two and the middle of three, with 41 field pairs "
                "against P = 40 while every other pass fits, refused %d + C cycles after the doorbell with no "
                "choice; the same candidates with that layout back to its own length fill every period exactly "
                "(odd field counts rounded up) and are accepted; results and job times exact"
                % (model.TAKE_LAT + sel.SEL_CHECK_BASE + model.PUSH_TO_IRQ), [], use_cases=[5])
    nt = 8
    mask = mask_of(nt)
    last = 4
    ncs = [nc for nc, _ in PASS_FIELD_CANDIDATES]
    vs = iid_vs(case.rng, ncs, nt, last + 3)
    layouts = [fields_layout(nt, nc, fields, c) for c, (nc, fields) in enumerate(PASS_FIELD_CANDIDATES)]
    cands = place(case, vs, nt, layouts=layouts)
    assert len({cand.layout for cand in cands}) == len(cands)
    table = new_table(cands, spread_samples(case.rng, 3, last))
    own = list(case.layouts)

    # each refusal, then the same candidates accepted
    steps = []
    tags = iter(range(0xA1, 0x100))
    for count, c, fields in PASS_FIELD_REFUSALS:
        index = cands[c].layout
        long_layouts = list(own)
        long_layouts[index] = lengthened(own[index], fields)
        case.layouts = long_layouts
        job = new_job(next(tags), mask, count, 3)
        refused = predict(case, job, table, expect=model.JOB_BAD_LAYOUT)
        case.layouts = own
        accepted = predict(case, changed(job, tag=next(tags)), table)

        # only the pass of candidate c is over its period, and it is not the last
        over = [n for n, (pairs, period) in enumerate(pass_pairs(refused, long_layouts)) if pairs > period]
        runs = pass_list(refused)
        assert len(over) == 1 and c in runs[over[0]].candidates and over[0] < len(runs) - 1, over
        assert model.layout_bits(long_layouts[index]) <= long_layouts[index].group_bits
        assert all(pairs == period for pairs, period in pass_pairs(accepted, own))
        assert [one.k for one in pass_list(accepted)] == [5, 5, 4][:len(runs)]
        steps.append((index, long_layouts[index], refused, accepted))

    begin(case)
    for index, long_layout, refused, accepted in steps:
        put_layout(case, index, long_layout)
        failed_sel(case, refused)
        put_layout(case, index, own[index])
        check_argmax(accepted)
        run_sel(case, accepted)
        idle_status(case)
    read_table(case, len(cands))
    finish(case)
    return case


# MEMORY AT AND BEYOND ITS CONTRACT


def latency_case(seed):
    case = Case("sel_latency_limit", seed, "every read at the 256-cycle limit of the memory contract, reports of "
                "200 groups that start just below a 4 KB boundary, and sample groups that end at group 6 and at "
                "group 1, so each pass reads far less than its reports hold: passes of K = 8 and 5, no slot "
                "skipped, results and job times exact", [6])
    case.memory_options.append("latency 256 256")
    groups = 200
    ncs = [1] * 8 + [2, 3]
    addresses = [REPORT_BASE + (case.regions + c + 1) * REPORT_REGION - 4 * (c % 4 + 1) for c in range(len(ncs))]
    vs = spatial_vs(case.rng, ncs, 8, groups, 0.7)
    cands = place(case, vs, 8, addresses=addresses)
    long_table = new_table(cands, spread_samples(case.rng, 4, 6))
    short_table = new_table(cands, [0, 1])
    plans = [predict(case, new_job(0x11, 0xFF, len(ncs), 4, u_limit=4), long_table),
             predict(case, new_job(0x12, 0xFF, len(ncs), 2, u_limit=6), short_table)]
    assert [one.k for one in pass_list(plans[0])] == [8, 5]
    begin(case)
    run_plans(case, plans)
    finish(case)
    return case


T_HOLD = 4
T_HDR = 4


def narrow(nt, nc):
    return ch.make_layout(nt, nc, ch.CODEBOOKS[0], header_bits=16)


def hold_beats(case, cands, last, name, ready):
    """Hold every beat that groups 0 to `last` of the candidates need, in candidate order, the last one
    `ready` cycles after the doorbell access."""
    beats = []
    for cand in cands:
        end = cand.address + needed_bytes(case, cand, last)
        beats += list(range(cand.address & ~15, end, 16))
    for n, beat in enumerate(beats):
        # the signal is raised in the cycle after the doorbell access
        case.memory_options.append("hold %x %s %d" % (beat, name, ready - (len(beats) - 1 - n) - 1))


def slow_case(seed):
    rounds = [(2, 1), (0, 3)]
    case = Case("sel_slow_slots", seed, "c_slot_skipped: a memory slower than its contract, with every report "
                "beat given on a known cycle so that each pass skips a known number of group slots: passes of "
                "K = 8 and K = 3 skipping %s slots; RESULT_SLOT_DELAY, COUNT_SLOT_DELAY, the SLOT_DELAY fault and "
                "both cycle counts follow the rule with the P of each pass, results exact" % " and ".join(
                    "%d and %d" % r for r in rounds), [], use_cases=[2])
    nt = 4
    mask = 0x0F
    ncs = [4, 4, 1, 2]
    last = 2
    plans = []
    for n, skipped in enumerate(rounds):
        vs = iid_vs(case.rng, ncs, nt, last + 1)
        case.regions += 1
        addresses = [REPORT_BASE + (case.regions + c) * REPORT_REGION + 0x400 for c in range(len(ncs))]
        cands = place(case, vs, nt, layouts=[narrow(nt, nc) for nc in ncs], addresses=addresses)
        table = new_table(cands, [0, last])
        plan = predict(case, new_job(0x20 + n, mask, len(ncs), 2, u_limit=3), table, skipped=list(skipped))
        passes = pass_list(plan)
        assert [one.k for one in passes] == [8, 3] and plan.result.slot_delay == sum(skipped)
        starts = pass_starts(plan, list(skipped))
        for one, start, d in zip(passes, starts, skipped):
            # the beat that completes group 0 misses the slots before slot d by half a period
            window = T_HOLD + len(one.candidates) + T_HDR
            ready = start + model.T0 + d * one.period - window - one.period // HOLD_MARGIN_DIVISOR
            hold_beats(case, [cands[c] for c in one.candidates], last, "slow%d" % n, ready)
        plans.append(plan)

    begin(case)
    for n, plan in enumerate(plans):
        doorbell_sel(case, plan)
        case.signal("slow%d" % n, "fw")
        result = plan.result
        cycles = result.cycles_doorbell
        reads = [(REG_COUNT_SLOT_DELAY, result.slot_delay, 0xFFFFFFFF),
                 (REG_FAULT, 1 << FAULT_SLOT_DELAY, 1 << FAULT_SLOT_DELAY)]
        take_result(case, plan, cycles + 200, cycles, reads, cycles_doorbell=cycles,
                    cycles_dispatch=result.cycles_dispatch, slot_delay=result.slot_delay)
        case.write(REG_COUNT_SLOT_DELAY, 0)
        case.write(REG_FAULT, 1 << FAULT_SLOT_DELAY)
    finish(case)
    return case


# LOCKS


def refused_table_writes(case, cands):
    """Writes of every kind of table word, each refused, then the words read back unchanged."""
    held = held_words(case)
    addresses = [REG_SEL_CAND, REG_SEL_CAND + 16 * 1 + 4, REG_SEL_CAND + 16 * 2 + 8, REG_SEL_CAND + 16 * 3 + 12,
                 REG_SEL_CAND + 16 * (NCAND - 1), REG_SEL_SAMPLE, REG_SEL_SAMPLE + 4 * (NSAMPLE - 1), REG_SEL_ALPHA2,
                 REG_SEL_MIN_METRIC]
    for address in addresses:
        # a changed value shows it if the write got through
        case.fw("write_err %x %x" % (address, held[address] ^ 1))
    case.faults |= 1 << FAULT_LOCKED_WRITE
    for address in addresses:
        case.read(address, held[address])
    for index in sorted({c.layout for c in cands}):
        layout_write(case, index, locked=True)


def accepted_writes(case, free_layouts, slot):
    for index in free_layouts:
        layout_write(case, index, locked=False)
    for tone in (0, 100, 255):
        case.map_write(slot, tone, model.tmap_value(1, tone % 7, tone % 256))
        case.map_read(slot, tone)


def locks_case(seed):
    case = Case("sel_locks", seed, "c_sel_table_locked: the selection table and the layouts of candidates 0 to "
                "C - 1 refuse writes with PSLVERR and LOCKED_WRITE from the cycle after the doorbell, while the "
                "selection job waits behind a weight job and while it runs, and read back unchanged; the layout "
                "of a candidate past C, the layout named by the user registers and the tone-map slot left in "
                "JOB_MODE accept writes meanwhile; afterwards the table takes new values that the next job uses; "
                "results, the weight job's words and job times exact", [4])
    weight = case.add_job(0x81, [2, 2], 30, 256, 16, 0, "iid", ant_mask=0x0F)
    groups = 24
    vs = iid_vs(case.rng, [1] * 6, 8, groups)
    layouts = [None] * 5 + [ch.make_layout(8, 1, ch.CODEBOOKS[0], header_bits=24, skip_before=[6])]
    cands = place(case, vs, 8, layouts=layouts)
    user_layout = case.layout_index(ch.make_layout(2, 1, ch.CODEBOOKS[1], header_bits=8))
    free = sorted({cands[5].layout, user_layout})
    assert not {cands[c].layout for c in range(4)} & set(free)
    slot = 2
    first = predict(case, new_job(0x82, 0xFF, 4, 3, u_limit=3, slot=slot), new_table(cands, [2, 9, 20]))
    second = predict(case, new_job(0x83, 0xFF, 6, 2, u_limit=4),
                     new_table(cands, [3, 7], alpha2=int(fp.from_float(0.3)), min_metric=int(fp.from_float(0.25))))

    setup(case, [weight])
    idle_status(case)
    program_table(case, first.table)
    case.stage(weight)
    case.fw("doorbell")
    case.grant(weight)
    stage_sel(case, first.job)
    case.write(REG_USER_BASE + 12, user_layout)
    case.fw("doorbell")
    # queued behind the weight job
    refused_table_writes(case, cands[:4])
    case.status_fields(queue=1, busy=1, results=0)
    accepted_writes(case, free, slot)
    case.wait_job(weight, last_doorbell=False)
    # running
    refused_table_writes(case, cands[:4])
    case.status_fields(queue=0, busy=1, results=0)
    accepted_writes(case, free, slot)
    wait_sel(case, first, formula=False)
    # free again
    run_sel(case, second)
    read_table(case, 6)
    weight_ppdu(case, weight, "selected", "tones_done")
    finish(case)
    return case


# BANKS, ERRORS, ABORTS AND RESET


def banks_case(seed):
    case = Case("sel_banks", seed, "c_sel_bank_ready, c_sel_flush_pass, c_sel_flush_iterate: with bank 1 active "
                "and bank 0 READY from a finished weight job, selection jobs at the head run without a grant: one "
                "ends OK, one with SLVERR on a beat of its second pass given on a known cycle, one by an abort in "
                "its second pass and one by an abort in its iterations; STATUS shows both bank states unchanged "
                "during and after each, the results and job times are exact, and PPDUs on bank 1 and then on bank "
                "0 give the weight jobs' words", [], use_cases=[5])
    case.memory_options.append("latency 16 128")
    first = case.add_job(0x91, [1, 2], 4, 256, 16, 0, "iid", ant_mask=0x0F)
    second = case.add_job(0x92, [2, 1], 5, 256, 16, 1, "correlated", ant_mask=0x0F)
    nt = 4
    mask = 0x0F
    groups = 6
    samples = [1, 4]
    ncs = [1] * 10
    table = new_table(place(case, shared_vs(case.rng, ncs, nt, groups, 0.5), nt), samples)
    failing_table = new_table(place(case, iid_vs(case.rng, ncs, nt, groups), nt), samples)
    ok = predict(case, new_job(0x93, mask, 10, 2, u_limit=3), table)
    failing = predict(case, new_job(0x94, mask, 10, 2, u_limit=3), failing_table)
    in_pass = predict(case, new_job(0x95, mask, 10, 2, u_limit=4), table)
    in_iterations = predict(case, new_job(0x96, mask, 10, 2, u_limit=4), table)
    assert len(pass_list(ok)) == 2

    # SLVERR on the last beat that the last candidate of the second pass needs, 400 cycles into the pass
    error_cycle = pass_starts(failing)[1] + 400
    cand = failing.table.candidates[9]
    beat = (cand.address + needed_bytes(case, cand, samples[-1]) - 1) & ~15
    case.memory_options.append("hold %x failing %d" % (beat, error_cycle - 1))
    case.memory_options.append("error %x %x" % (beat, RESP_SLVERR))
    abort_pass = pass_starts(in_pass)[1] + 200
    iterations = pass_starts(in_iterations)[-1]
    job = in_iterations.job
    abort_iterations = iterations + job.s * 10 + 64 + job.c + sel.ARGMAX_BASE + 20
    assert abort_iterations + model.ERR_LAT < in_iterations.result.cycles_doorbell - model.PUSH_TO_IRQ
    assert len(in_iterations.result.iterations) >= 2

    setup(case, [first, second])
    case.run_job(first)
    weight_ppdu(case, first, "first_done", "first_used")
    case.run_job(second)
    assert case.table.state == [model.BANK_READY, model.BANK_USED] and case.table.active == 1
    case.status()

    doorbell_sel(case, ok)
    case.fw("idle 100")
    case.status_fields(queue=0, busy=1, results=0)
    wait_sel(case, ok)
    case.status()

    doorbell_sel(case, failing)
    case.signal("failing", "fw")
    ended_sel(case, failing, model.JOB_AXI_ERROR, error_cycle + model.ERR_LAT + model.PUSH_TO_IRQ)
    settle(case)

    for plan, cycle in ((in_pass, abort_pass), (in_iterations, abort_iterations)):
        doorbell_sel(case, plan)
        case.fw("idle %d" % (cycle - APB_WRITE_CYCLES))
        case.write(REG_CTRL, CTRL_ABORT)
        ended_sel(case, plan, model.JOB_ABORTED, cycle + model.ERR_LAT + model.PUSH_TO_IRQ)
        settle(case)
    case.signal("selected", "fw")

    # a PPDU on the active bank, then the READY bank committed
    commit(case, first, "selected", "first_again", case.random_symbols(256, 1))
    commit(case, second, "first_again", "tones_done")
    case.wait("tones_done", "fw")
    finish(case)
    return case


def reset_case(seed):
    case = Case("sel_reset", seed, "c_sel_reset_pass, c_sel_reset_iterate, c_reset_mid_job: rst_n low in the "
                "second pass of a selection job and, in a second round, in its iterations; the selection table "
                "and JOB_SEL read their reset values; the same selection job then runs exact, and a weight job "
                "after it gives exact words", [12])
    nt = 8
    groups = 8
    ncs = [1, 2, 1, 1, 2, 1, 1, 2, 2]
    table = new_table(place(case, iid_vs(case.rng, ncs, nt, groups), nt), [0, 3, 7])
    plan = predict(case, new_job(0xC1, 0xFF, len(ncs), 3, u_limit=4), table)
    weights = [case.add_job(0xC2 + n, [1, 1, 1], 3, 256, 16, 0, "iid", ant_mask=0x3F) for n in range(2)]
    assert len(pass_list(plan)) == 2 and len(plan.result.iterations) >= 2
    starts = pass_starts(plan)
    lows = [starts[1] + 150, starts[-1] + 40]

    setup(case, weights[:1])
    for n, low in enumerate(lows):
        doorbell_sel(case, plan)
        case.fw("idle %d" % (low - 1))
        case.fw("reset 3")
        case.signal("reset%d_out" % n, "fw")
        case.wait("reset%d_out" % n, "tones", reset=True)
        case.signal("reset%d_settled" % n, "tones")
        case.wait("reset%d_settled" % n, "fw")
        case.read(REG_ID, ID_VALUE)
        reset_values(case, tones_running=False)
        case.sel_words = reset_words()
        case.read(REG_JOB_SEL, 0)
        read_table(case, 2)
        case.write(REG_IRQ_ENABLE, 1)
        case.program_layouts(registers_only=True)
        run_sel(case, plan)
        case.run_job(weights[n])
        weight_ppdu(case, weights[n], "weight%d_done" % n, "weight%d_used" % n)
    finish(case)
    return case


def alternate_case(seed):
    case = Case("sel_alternate", seed, "selection and weight jobs alternating in the queue: a selection job, a "
                "weight job, another selection job with other counts and a second weight job doorbelled back to "
                "back; each selection result exact, both cycle counts of the first and the dispatch counts of "
                "every job exact, and both weight jobs' words exact on PPDUs", [])
    w1 = case.add_job(0xA1, [1, 1, 2], 6, 256, 16, 0, "iid", ant_mask=0xFF)
    w2 = case.add_job(0xA2, [2, 2], 5, 256, 16, 1, "correlated", ant_mask=0xF0)
    ncs = [1] * 9
    table = new_table(place(case, spatial_vs(case.rng, ncs, 8, 8, 0.7), 8), [1, 4, 7])
    s1 = predict(case, new_job(0xB1, 0xFF, 9, 3, u_limit=4), table)
    s2 = predict(case, new_job(0xB2, 0xFF, 5, 2, u_limit=2, k_limit=3), table)

    setup(case, [w1, w2])
    doorbell_sel(case, s1)
    case.stage(w1)
    case.fw("doorbell")
    stage_sel(case, s2.job)
    case.fw("doorbell")
    case.stage(w2)
    case.fw("doorbell")
    case.status_fields(queue=3, busy=1, results=0)
    wait_sel(case, s1, last_doorbell=False)
    case.grant(w1)
    case.wait_job(w1, formula=False)
    case.signal("w1_done", "fw")
    commit(case, w1, "w1_done", "w1_used")
    wait_sel(case, s2, formula=False)
    case.grant(w2)
    case.wait_job(w2, formula=False, extra_timeout=2 * s2.result.cycles_doorbell)
    weight_ppdu(case, w2, "w2_done", "tones_done")
    finish(case)
    return case


# RANDOM AND WORST JOBS


def random_case(seed, count=16):
    case = Case("sel_random_%d" % count, seed, "cg_sel.stop, cg_sel.passes: at least %d selection jobs of random antenna "
                "mask, candidates, streams, samples, limits, thresholds and SNR weighting, on channels of random "
                "kind and correlation (iid, orthogonal, shared and antenna-correlated), some with exact twins, "
                "with the ignored fields of JOB_MODE random: results and job times exact" % count, [])
    rng = case.rng
    plans = []
    # Jobs are drawn past the count, up to twice it, until three stop reasons have been reached.
    n = 0
    while n < count or (len({one.result.stop for one in plans}) < 3 and n < 2 * count):
        reset_layouts(case)
        nt = int(rng.choice(antenna_counts([1, 2, 3, 4, 4, 6, 8, 8])))
        mask = mask_of(nt, rng)
        c = int(rng.integers(1, 13))
        ncs = [int(rng.integers(1, min(4, nt) + 1)) for _ in range(c)]
        while sum(ncs) > 32:
            ncs.pop()
        c = len(ncs)
        s = int(rng.integers(1, 9))
        last = int(rng.integers(s - 1, 24))
        kind = str(rng.choice(CHANNEL_KINDS))
        vs = channel_vs(rng, ncs, nt, last + 1 + int(rng.integers(0, 8)), kind)
        if c >= 3 and rng.integers(0, 3) == 0:
            twin = int(rng.integers(2, c))
            source = twin - 2
            if ncs[source] == ncs[twin]:
                vs[twin] = vs[source].copy()
        snr = bool(rng.integers(0, 4) == 0)
        cands = place(case, vs, nt, snr=snr)
        alpha2 = int(fp.from_float(float(rng.uniform(0.2, 0.95))))
        min_metric = 0 if rng.integers(0, 2) else int(fp.from_float(float(rng.uniform(0.0, 1.5))))
        table = new_table(cands, spread_samples(rng, s, last), alpha2, min_metric)
        job = new_job(n + 1, mask, c, s, int(rng.integers(1, 9)), int(rng.integers(1, min(8, nt) + 1)), snr=snr,
                      users=int(rng.integers(1, 9)), frobenius=bool(rng.integers(0, 2)),
                      mmse=bool(rng.integers(0, 2)), limit=bool(rng.integers(0, 2)), slot=int(rng.integers(0, 4)),
                      nfft_code=int(rng.integers(0, 5)), ng_code=int(rng.integers(0, 5)))
        plan = predict(case, job, table)
        plan.layouts = list(case.layouts)
        plans.append(plan)
        n += 1
    assert len({one.result.stop for one in plans}) >= 3
    case.preamble()
    run_plans(case, plans)
    finish(case)
    return case


def worst_case(seed):
    case = Case("sel_u32_g1024", seed, "cg_sel.passes: the worst size, 32 single-stream candidates on eight "
                "antennas with 16 sample groups, the last at group 1,023, U_LIMIT and K_LIMIT of 8: the job "
                "time equals the formula, results exact", [], use_cases=[2])
    groups = model.MAX_GROUPS
    vs = spatial_vs(case.rng, [1] * NCAND, 8, groups, 0.5)
    table = new_table(place(case, vs, 8), spread_samples(case.rng, NSAMPLE, groups - 1))
    plan = predict(case, new_job(0xE1, 0xFF, NCAND, NSAMPLE), table)
    assert len(pass_list(plan)) == 4
    begin(case)
    check_argmax(plan)
    run_sel(case, plan)
    finish(case)
    return case


def cases():
    return {
        "sel_one_candidate": one_candidate_case,
        "sel_one_pass": one_pass_case,
        "sel_four_passes": four_passes_case,
        "sel_mixed_nc": mixed_case,
        "sel_k_above_nt": k_above_nt_case,
        "sel_six_passes": six_passes_case,
        "sel_rule_drops": drops_case,
        "sel_rule_ties": ties_case,
        "sel_rule_floor": floor_case,
        "sel_stops": stops_case,
        "sel_snr_weight": snr_case,
        "sel_snr_table": snr_table_case,
        "sel_checks": checks_case,
        "sel_pass_fields": pass_fields_case,
        "sel_latency_limit": latency_case,
        "sel_slow_slots": slow_case,
        "sel_locks": locks_case,
        "sel_banks": banks_case,
        "sel_reset": reset_case,
        "sel_alternate": alternate_case,
        "sel_random_16": random_case,
        "sel_u32_g1024": worst_case,
    }
