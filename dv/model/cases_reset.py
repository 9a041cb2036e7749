import czf_float as fp
import czf_model as model
from cases_recovery import commit, finish_case, setup
from make_case import (
    DRAIN, ID_VALUE, REG_CSI_MAX_AGE, REG_FAULT, REG_ID, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_JOB_GAIN,
    REG_RESULT_INFO, REG_TONE_SHIFT, Case, standard_map, with_alpha)


def reset_values(case, tones_running):
    """Registers right after a reset. The TX-vector and tone fields wait while tones still run."""
    case.read(REG_IRQ_ENABLE, 0)
    # a refused vector or a muted PPDU out of reset raises FAULT, so only JOB_DONE is known here
    case.read(REG_IRQ_STATUS, 0, 1 if tones_running else 3)
    case.read(REG_RESULT_INFO, 0)
    case.read(REG_CSI_MAX_AGE, 0xFFFFFFFF)
    case.read(REG_TONE_SHIFT, model.TONE_SHIFT_RESET)
    case.read(REG_JOB_GAIN, fp.FP_ONE)
    case.status_fields(queue=0, busy=0, results=0, muted=True, owed=0, pending=not tones_running)
    if not tones_running:
        case.read(REG_FAULT, 0)


def restart(case, plan):
    """After a reset: interrupts on again, layout registers rewritten, then the next job.

    The descriptor entries and the tone maps are RAM and are not written again.
    """
    case.write(REG_IRQ_ENABLE, 1)
    case.program_layouts(registers_only=True)
    slot = plan.job.slot
    for tone in (0, 17, 130, 255):
        case.map_read(slot, tone)
    case.run_job(plan)


def mid_case(seed):
    delay = 3
    length = 5
    case = Case("reset_mid_job_ppdu", seed, "reset while a job reads its reports and a PPDU is half sent: "
                "the rest of that PPDU leaves on time muted, a TX vector in flight gets no response, an APB "
                "read, a TX vector and a tone fall in the first cycle out of reset, registers read their "
                "reset values, and the next job and PPDU are exact", [12])
    first = case.add_job(0x11, [1, 2], 8, 512, 16, 0, "iid", ant_mask=0x1F)
    running = case.add_job(0x12, [1] * 8, 64, 256, 16, 1, "iid", record=False)
    following = case.add_job(0x13, [2, 2], 6, 256, 16, 2, "correlated", ant_mask=0xF0)
    setup(case, [first, following])
    case.run_job(first)
    case.signal("first_done", "fw")
    commit(case, first, "first_done", "first_used")

    case.wait("first_used", "fw")
    case.stage(running)
    case.fw("doorbell")
    case.grant(running)
    case.signal("running", "fw")

    # rst_n falls `delay` cycles after tone 200, so tone 200 + delay + length + 2 is the first out of reset
    out = 200 + delay + length + model.RESET_LAG
    case.wait("running", "tones")
    case.idle(100)
    case.txv(case.full_txv(first), model.TXV_OK)
    case.ppdu_gap()
    after_reset = model.TxVector(first.bank, first.job.nfft_code, first.job.ant_mask, [0, 1], [1, 2])
    events = {
        (0, 200): [case.reset_from_tones("reset", delay, length)],
        (0, 201): [lambda: case.txv(case.full_txv(first), None)],
        (0, out): [lambda: case.txv(after_reset, model.TXV_EMPTY)],
    }
    case.ppdu(case.random_symbols(512, 2), events=events)
    case.idle(30)
    cfg = case.ppdu(case.random_symbols(256, 1))
    assert cfg.muted
    case.idle(DRAIN)

    case.wait("reset", "fw")
    case.fw("idle %d" % delay)
    case.fw("reset %d" % length)
    case.read(REG_ID, ID_VALUE)
    reset_values(case, tones_running=True)
    restart(case, following)
    case.signal("following_done", "fw")
    commit(case, following, "following_done", "tones_done")
    finish_case(case, "tones_done")
    return case


def mid_ppdu_alpha_case(seed):
    delay = 2
    length = 4
    case = Case("reset_mid_ppdu_alpha", seed, "reset in the middle of a 1,024-tone PPDU on a map with random "
                "alpha on every tone, with interpolated tones in every stage of the tone path: the rest of "
                "the PPDU leaves on time muted, the map keeps its alpha fields through reset, and the next "
                "job's PPDU on an interpolated map, and a random PPDU after it, are exact", [12, 21])
    first = case.add_job(0x16, [2, 1, 1], 12, 1024, 16, 0, "unitary", ant_mask=0xF3)
    following = case.add_job(0x17, [1, 3], 7, 256, 16, 2, "iid", ant_mask=0x1F, lam=2.0 ** -8)
    case.preamble()
    case.program_layouts()
    case.program_tone_map(0, with_alpha(standard_map(case, 1024, 12), 1024, 12, case.rng, "random"), 1024)
    case.program_tone_map(2, with_alpha(standard_map(case, 256, 7), 256, 7, case.rng, "positional"), 256)
    case.run_job(first)
    case.signal("first_done", "fw")
    case.wait("first_done", "tones")
    case.txv(case.full_txv(first), model.TXV_OK)
    case.ppdu_gap()

    # rst_n falls `delay` cycles after tone 600, so tone 600 + delay + length + 2 is the first out of reset
    start = case.tone_cycle
    events = {(0, 600): [case.reset_from_tones("reset", delay, length)]}
    cfg = case.ppdu(case.random_symbols(1024, 1), events=events)
    assert cfg.bank == first.bank and case.muted_from == start + 600 + delay + length + model.RESET_LAG
    case.idle(DRAIN)
    case.signal("tones_reset", "tones")

    case.wait("reset", "fw")
    case.fw("idle %d" % delay)
    case.fw("reset %d" % length)
    case.read(REG_ID, ID_VALUE)
    case.wait("tones_reset", "fw")
    reset_values(case, tones_running=False)
    case.write(REG_IRQ_ENABLE, 1)
    case.program_layouts(registers_only=True)
    for slot, tone in ((0, 0), (0, 301), (0, 1023), (2, 17), (2, 130), (2, 255)):
        case.map_read(slot, tone)
    case.run_job(following)
    case.signal("following_done", "fw")
    commit(case, following, "following_done", "probe_done")
    case.wait("probe_done", "fw")
    case.signal("random", "fw")
    commit(case, following, "random", "tones_done", case.random_symbols(256, 2))
    finish_case(case, "tones_done")
    return case


def first_cycle_case(seed):
    case = Case("reset_first_cycle", seed, "reset with every port quiet, then an APB read, a TX vector and a "
                "PPDU-start tone in the first cycle out of reset: the read completes, the vector is refused "
                "EMPTY, the PPDU is muted and counted, and the next job and PPDU are exact", [12])
    first = case.add_job(0x14, [3], 4, 256, 16, 0, "unitary", ant_mask=0x0F)
    following = case.add_job(0x15, [1, 1, 1, 1, 1], 5, 256, 16, 1, "iid")
    setup(case, [first, following])
    case.run_job(first)
    case.signal("first_done", "fw")
    commit(case, first, "first_done", "first_used")

    # the firmware goes on in the last cycle of reset, so its next access is in the first cycle out
    case.wait("first_used", "fw")
    case.fw("reset 3")
    case.signal("out", "fw")
    case.wait("out", "tones", reset=True)
    case.idle(1)
    case.txv(case.full_txv(first), model.TXV_EMPTY)
    cfg = case.ppdu(case.random_symbols(256, 1))
    assert cfg.muted
    case.idle(DRAIN)
    case.signal("muted_done", "tones")

    case.read(REG_ID, ID_VALUE)
    reset_values(case, tones_running=True)

    case.wait("muted_done", "fw")
    case.status_fields(queue=0, busy=0, results=0, muted=True, owed=0)
    restart(case, following)
    case.signal("following_done", "fw")
    commit(case, following, "following_done", "tones_done")
    finish_case(case, "tones_done")
    return case


def cases():
    return {
        "reset_mid_job_ppdu": mid_case,
        "reset_first_cycle": first_cycle_case,
        "reset_mid_ppdu_alpha": mid_ppdu_alpha_case,
    }
