import czf_float as fp
import czf_model as model
from cases_recovery import commit, finish_case, setup
from cases_reset import restart
from make_case import (
    APB_SETUP_CYCLES, DESC_WINDOW_BASE, FAULT_JOB_ERROR, ID_VALUE, REG_ID, REG_IRQ_STATUS, REG_RESULT_INFO,
    Case, Plan)


# CSI AGE OF A TX VECTOR


def stale_boundary_case(seed):
    case = Case("txv_stale_boundary", seed, "CSI-age boundary of a TX vector: a vector presented exactly "
                "CSI_MAX_AGE cycles after its job's doorbell is accepted and serves its PPDU, the same vector "
                "one cycle later is refused STALE", [], use_cases=[5])
    plan = case.add_job(0x41, [1, 2], 3, 256, 16, 0, "iid", ant_mask=0x0F)
    setup(case, [plan])
    age = 3000
    assert age > model.job_time(plan.job.k, plan.job.ngroups) + 500

    # doorbell access in cycle c + lead + APB_SETUP_CYCLES, where c is the cycle of the signal
    lead = 20
    case.set_csi_max_age(age)
    case.stage(plan)
    case.signal("doorbell", "fw")
    case.fw("idle %d" % lead)
    case.fw("doorbell")
    case.grant(plan)
    case.wait_job(plan)

    # the job's TSF is zero in the model, so the model's TSF is the age of the bank
    case.wait("doorbell", "tones")
    case.idle(lead + APB_SETUP_CYCLES + age)
    vector = case.full_txv(plan)
    case.tsf_now = age
    case.txv(vector, model.TXV_OK)
    case.resolve(lambda response: response <= case.tone_cycle + model.TXV_LAT)
    case.idle(1)
    case.tsf_now = age + 1
    case.txv(vector, model.TXV_STALE)
    case.ppdu_gap()
    cfg = case.ppdu(case.probe_symbols(256, range(plan.job.k), case.table.tone_shift))
    assert cfg.bank == plan.bank and not cfg.muted
    case.idle(model.TONE_LAT + 4)
    case.signal("tones_done", "tones")
    finish_case(case, "tones_done")
    return case


# TABLES AND JOBS IN THE FIRST CYCLE OUT OF RESET


def first_cycle_tables_case(seed):
    case = Case("reset_first_tables", seed, "accesses in the first cycle out of reset: a descriptor read and "
                "write, a tone-map read and write, and a doorbell of the reset staging registers, which "
                "ends BAD_MODE with no singular group and no float overflow; then the next job is exact",
                [12])
    plan = case.add_job(0x24, [2, 1], 4, 256, 16, 1, "unitary", ant_mask=0x3C)
    setup(case, [plan])
    layout = case.layouts[plan.job.users[0].layout]
    stored = layout.entries[0] | (layout.entries[1] << 16)
    spare_layout = 7
    assert case.layouts[spare_layout] is None
    skip_entry = (2 << 14) | (5 << 10)
    written = skip_entry | ((skip_entry | (1 << 7)) << 16)

    # the firmware goes on in the last cycle of reset, so each access below falls in the first cycle out
    case.fw("reset 3")
    case.read(DESC_WINDOW_BASE, stored)
    case.fw("reset 3")
    case.write(DESC_WINDOW_BASE + 128 * spare_layout, written)
    case.read(DESC_WINDOW_BASE + 128 * spare_layout, written)
    case.fw("reset 3")
    case.map_read(plan.job.slot, 17)
    case.fw("reset 3")
    case.map_write(3, 40, (1 << 11) | 0x155)
    case.map_read(3, 40)

    # a doorbell first: the staging registers hold their reset values
    case.fw("reset 3")
    case.reset_model()
    staged = model.Job(0, 0, [model.UserCfg(0, 0, 0, 1)], 0, 0, 0, 0, False, False, 0, 0, int(fp.FP_ONE))
    status = model.check_job(staged, case.layouts)
    assert status == model.JOB_BAD_MODE
    case.fw("doorbell")
    case.fw("idle %d" % (model.check_fail_time() + 4))
    case.job_error(Plan(staged, None), status)
    case.read(REG_IRQ_STATUS, 3, 3)
    case.result_read(0, status, singular=0, overflow=False, weight_sat=0,
                     cycles_doorbell=model.check_fail_time(), cycles_dispatch=0)
    case.write(REG_IRQ_STATUS, 3)
    case.read(REG_RESULT_INFO, 0)
    case.read(REG_ID, ID_VALUE)

    restart(case, plan)
    case.signal("job_done", "fw")
    commit(case, plan, "job_done", "tones_done")
    case.faults |= 1 << FAULT_JOB_ERROR
    finish_case(case, "tones_done")
    return case


def cases():
    return {
        "txv_stale_boundary": stale_boundary_case,
        "reset_first_tables": first_cycle_tables_case,
    }
