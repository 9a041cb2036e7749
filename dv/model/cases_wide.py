import copy

import numpy as np

import czf_channel as ch
import czf_float as fp
import czf_model as model
import czf_select as sel
import make_case as mc
from cases_cover import descriptor_words
from cases_limit import (
    encode, giving_rows, limited, reset_while_writing, row_power, run_interpolated, same_words, share_limits,
    spread, tight_limits)
from cases_mmse import finish, run_and_commit
from cases_recovery import check_case, commit, setup, variant
from cases_sel import (
    begin, check_argmax, drops, failed_sel, idle_status, iid_vs, new_job, new_table, place, predict, read_table,
    run_sel, spread_samples, table_with)
from make_case import (
    DRAIN, FAULT_APB_DECODE, FAULT_BAD_ENTRY, FAULT_LOCKED_WRITE, MODES, REG_FAULT, REG_IRQ_ENABLE,
    REG_JOB_ANT_LIMIT, REG_JOB_ID, REG_JOB_MODE, REG_LAYOUT_BASE, REG_VERSION, Case, Mode, job_case, standard_map,
    with_alpha)

HALF = 8  # first antenna of the upper half
VERSION_2_0_1 = 0x00020001
LIMIT_STORED = (1 << 25) - 1
SKIP_ONE = ch.Field(ch.FIELD_SKIP, 1).entry()
SKIP_WIDE = ch.Field(ch.FIELD_SKIP, 16).entry()
SIGN = fp.SIGN_BIT
ONES = [fp.FP_ONE] * 16


# SHARED STEPS


def require_wide():
    """Upper-half masks only mean something on the 16-chain model, so older models fail here."""
    assert model.NANT == 16 and hasattr(model, "entry_valid"), "the model does not place rows on 16 antennas"


def halves(mask):
    return mask & 0xFF, mask >> HALF


def is_spread(mask):
    low, high = halves(mask)
    return low != 0 and high != 0


def limit_address(p):
    if p < HALF:
        return REG_JOB_ANT_LIMIT + 4 * p
    return mc.REG_JOB_ANT_LIMIT_HI + 4 * (p - HALF)


def describe(case, text):
    case.description = text
    return case


def check_staging(case, jobs):
    """Replay the firmware's register writes and check the mask and limits that each doorbell queues.

    jobs maps a tag to its model.Job or SelJob. Refused writes change nothing, and a reset returns every
    staging register to its reset value.
    """
    registers = {mc.REG_JOB_ANT_HI: 0, REG_JOB_MODE: 0, REG_JOB_ID: 0}
    for p in range(16):
        registers[limit_address(p)] = fp.FP_ONE
    rung = set()
    for line in case.firmware:
        words = line.split()
        if not words:
            continue
        if words[0] == "write":
            registers[int(words[1], 16)] = int(words[2], 16)
        elif words[0] == "reset":
            registers = {address: 0 for address in registers}
            for p in range(16):
                registers[limit_address(p)] = fp.FP_ONE
        elif words[0] == "doorbell":
            tag = registers[REG_JOB_ID] & 0xFF
            if tag not in jobs:
                continue
            job = jobs[tag]
            staged = (registers[REG_JOB_MODE] & 0xFF) | ((registers[mc.REG_JOB_ANT_HI] & 0xFF) << HALF)
            assert staged == job.ant_mask, "%s: job %02x queued with mask %04x, not %04x" % (
                case.name, tag, staged, job.ant_mask)
            if getattr(job, "limit", False):
                for p in model.active_antennas(job.ant_mask):
                    assert registers[limit_address(p)] & LIMIT_STORED == job.ant_limit[p] & LIMIT_STORED, (
                        "%s: job %02x queued with the wrong limit on antenna %d" % (case.name, tag, p))
            rung.add(tag)
    assert rung == set(jobs), "%s: jobs never rung: %s" % (case.name, sorted(set(jobs) - rung))


def upper_rows(words):
    return np.asarray(words)[:, HALF:]


# EIGHT ANTENNAS OVER BOTH HALVES AND IN THE UPPER HALF


def spread_case(seed):
    require_wide()
    mode = Mode([2, 2, 2, 2], ([3, 1], [2, 2]), "unitary", {"gain": 1.25, "threshold": 2.0 ** -10},
                ant_mask=0x0FF0)
    case = job_case("wide_mask_spread", mode, 40, seed, findings=())
    assert case.table.meta[1].ant_mask == 0x0FF0
    return describe(case, "c_bank_upper_half, c_ppdu_spread_mask: four two-stream users on antennas 4 to 11 "
                    "(mask 0x0FF0, JOB_ANT_HI 0x0F) with 40 groups: job time equals the formula, the weights "
                    "of the probe PPDU and the tones of random and subset PPDUs are bit-exact on all 16 "
                    "outputs, and antennas 0 to 3 and 12 to 15 output zero")


def upper_case(seed):
    require_wide()
    mode = Mode([1] * 8, ([7, 2, 5], [1, 1, 1]), "iid", {}, ant_mask=0xFF00)
    case = job_case("wide_mask_upper", mode, 24, seed, findings=())
    assert case.table.meta[1].ant_mask == 0xFF00
    return describe(case, "c_bank_upper_half: eight one-stream users on antennas 8 to 15 (JOB_MODE mask 0, "
                    "JOB_ANT_HI 0xFF) with 24 groups: the job is not refused for a zero low mask, its time "
                    "equals the formula, and probe, random and subset PPDUs are bit-exact with antennas 0 to "
                    "7 at zero")


# TX VECTORS THAT DIFFER IN THE UPPER HALF


def txv_case(seed):
    require_wide()
    case = Case("wide_txv_mode_upper", seed, "c_txv_mode_upper: TX vectors whose antenna mask equals the "
                "bank's in bits 7:0 and differs only in bits 15:8, naming a USED bank of mask 0x0FF0 (upper "
                "bits cleared, changed and added) and a READY bank of mask 0x00FF (upper bits added), are "
                "refused MODE; alone they leave the next PPDU muted and the active bank unchanged, behind "
                "an accepted vector they leave it at the head, and the PPDUs it serves are exact", [])
    spread_plan = case.add_job(0x11, [1, 2, 1], 4, 256, 16, 0, "iid", ant_mask=0x0FF0)
    low_plan = case.add_job(0x12, [2, 2], 5, 256, 16, 1, "correlated", ant_mask=0x00FF)
    setup(case, [spread_plan, low_plan])
    run_and_commit(case, spread_plan, "spread")
    assert case.table.active == spread_plan.bank
    case.run_job(low_plan)
    case.signal("low_done", "fw")

    spread_job = spread_plan.job
    low_job = low_plan.job
    on_spread = [0x0EF0, 0x8FF0, 0x00F0, 0xFFF0, 0x0FF0 ^ 0x0800]
    on_low = [0x01FF, 0x80FF, 0xFFFF]
    for mask in on_spread:
        assert halves(mask)[0] == halves(spread_job.ant_mask)[0] and mask != spread_job.ant_mask
    for mask in on_low:
        assert halves(mask)[0] == halves(low_job.ant_mask)[0] and mask != low_job.ant_mask

    def spread_vector(mask):
        return model.TxVector(spread_plan.bank, spread_job.nfft_code, mask, [0, 1, 2], [1, 2, 1])

    def low_vector(mask):
        return model.TxVector(low_plan.bank, low_job.nfft_code, mask, [1], [2])

    # refused alone: nothing pending, so the PPDU is muted on the same active bank
    case.wait("low_done", "tones")
    for mask in on_spread:
        case.txv(spread_vector(mask), model.TXV_MODE)
        case.idle(6)
    for mask in on_low:
        case.txv(low_vector(mask), model.TXV_MODE)
        case.idle(6)
    case.ppdu_gap()
    cfg = case.ppdu(case.random_symbols(256, 1))
    assert cfg.muted and case.table.active == spread_plan.bank
    case.idle(DRAIN)
    case.signal("alone_done", "tones")

    case.wait("alone_done", "fw")
    case.status()
    case.signal("alone_checked", "fw")

    # refused behind an accepted vector of each bank
    case.wait("alone_checked", "tones")
    case.txv(case.full_txv(spread_plan), model.TXV_OK)
    case.idle(6)
    case.txv(spread_vector(on_spread[0]), model.TXV_MODE)
    case.idle(6)
    case.txv(low_vector(on_low[0]), model.TXV_MODE)
    case.ppdu_gap()
    cfg = case.ppdu(case.probe_symbols(256, range(spread_job.k), case.table.tone_shift))
    assert cfg.bank == spread_plan.bank and not cfg.muted
    case.idle(DRAIN)
    case.txv(case.full_txv(low_plan), model.TXV_OK)
    case.idle(6)
    case.txv(low_vector(on_low[2]), model.TXV_MODE)
    case.idle(6)
    case.txv(spread_vector(on_spread[3]), model.TXV_MODE)
    case.ppdu_gap()
    cfg = case.ppdu(case.probe_symbols(256, range(low_job.k), case.table.tone_shift))
    assert cfg.bank == low_plan.bank and not cfg.muted
    case.idle(DRAIN)
    case.signal("tones_done", "tones")

    case.wait("tones_done", "fw")
    finish(case)
    check_staging(case, {p.job.tag: p.job for p in (spread_plan, low_plan)})
    return case


# LIMITS WITH THE TIGHT ANTENNA IN THE UPPER HALF


LIMIT_MODES = [
    # streams, mask, groups
    ([1], 0xF00F, 48),
    ([1] * 8, 0x0FF0, 24),
]


# The channels come from generators of their own, so every seed limits the same rows. The reports'
# padding and addresses still follow the case's seed.
LIMIT_CHANNEL_SEEDS = (0x5701, 0x5702)


def upper_tight(case, tag, streams, mask, groups, slot, channel_seed):
    """A job whose tight antenna is the upper antenna with the largest smallest row power."""
    base = case.add_job(tag, streams, groups, 256, 4, slot, "iid", ant_mask=mask, record=False,
                        channel_rng=np.random.default_rng(channel_seed))
    powers = row_power(base)
    upper = [a for a, p in enumerate(model.active_antennas(mask)) if p >= HALF]
    tight = max(upper, key=lambda a: powers[:, a].min())
    floor = powers[:, tight].min()
    assert floor > 2.0 ** -10, "%s: the fixed channel gives every upper antenna a tiny row" % case.name
    return base, powers, tight, floor


def limit_case(seed):
    require_wide()
    case = Case("wide_limit_upper", seed, "c_limit_group_limited, c_limit_zero_outside_mask: limited jobs "
                "on fixed channels whose tight antenna lies in the upper half, K = 1 on mask 0xF00F and K = 8 "
                "on mask 0x0FF0, "
                "the tight limit just below that antenna's smallest row power and the others far above every "
                "row, so every group is limited through its row of the upper antenna; zero and negative limits "
                "on upper antennas outside the mask are accepted; RESULT_LIMITED equals Ngroups and the words "
                "are exact; then the same job with a zero limit on its upper tight antenna is refused BAD_MODE",
                [20])
    plans = []
    refused = []
    for n, (streams, mask, groups) in enumerate(LIMIT_MODES):
        base, powers, tight, floor = upper_tight(case, 0x20 + n, streams, mask, groups, n, LIMIT_CHANNEL_SEEDS[n])
        values = [64.0] * base.job.nt
        values[tight] = 0.9 * floor
        outside = list(ONES)
        unused = [p for p in range(HALF, 16) if not (mask >> p) & 1]
        outside[unused[0]] = 0
        outside[unused[-1]] = SIGN | fp.FP_ONE
        limits = spread(mask, encode(values), outside)
        plan = limited(case, base, 0x30 + n, limits)
        assert plan.result.limited == groups
        assert (giving_rows(plan) == tight).all()
        assert model.active_antennas(mask)[tight] >= HALF
        plans.append(plan)
        zeroed = list(limits)
        zeroed[model.active_antennas(mask)[tight]] = 0
        refused.append(variant(plan, 0x38 + n, ant_limit=zeroed))

    setup(case, plans)
    for n, plan in enumerate(plans):
        run_and_commit(case, plan, "job%d" % n)
    for plan in refused:
        case.failed_check(plan, model.JOB_BAD_MODE)
    finish(case)
    check_staging(case, {p.job.tag: p.job for p in plans + refused})
    return case


# INTERPOLATION ON SPREAD MASKS


def interp_case(seed):
    require_wide()
    case = Case("wide_interp_spread", seed, "c_ppdu_spread_mask, c_interp_even, c_interp_odd: jobs on the "
                "spread masks 0x3C3C and 0xC003 read through maps with random and positional alpha: every "
                "one of the 256 parts of each tone's weight is blended, and probe and random PPDUs are exact "
                "on all 16 outputs", [])
    plans = []
    maps = []
    for n, (streams, mask, kind) in enumerate((([1, 1, 1], 0x3C3C, "random"), ([2, 2], 0xC003, "positional"))):
        plan = case.add_job(0x41 + n, streams, 16, 256, 16, n, "correlated", ant_mask=mask)
        assert is_spread(mask)
        entries = with_alpha(standard_map(case, 256, 16), 256, 16, case.rng, kind)
        plans.append(plan)
        maps.append(entries)

    run_interpolated(case, plans, maps)
    check_staging(case, {p.job.tag: p.job for p in plans})
    return case


# A BANK REWRITTEN FROM THE UPPER HALF TO THE LOWER


def rewrite_case(seed):
    require_wide()
    case = Case("wide_bank_rewrite", seed, "c_bank_upper_half: a bank written by a K = 8 job on antennas 8 to "
                "15 and used, then rewritten by a K = 8 job on antennas 0 to 7 with the same 12 groups, is "
                "read by probe, random and interpolated PPDUs: the words of the second job alone, with "
                "antennas 8 to 15 at zero", [])
    upper = case.add_job(0x31, [2, 2, 2, 2], 12, 256, 16, 0, "iid", ant_mask=0xFF00)
    filler = case.add_job(0x32, [1, 1], 6, 256, 16, 1, "correlated", ant_mask=0x0081)
    lower = case.add_job(0x33, [1] * 8, 12, 256, 16, 2, "unitary", ant_mask=0x00FF)
    assert np.any(upper_rows(upper.result.words) != 0)
    assert not np.any(upper_rows(lower.result.words) != 0)

    setup(case, [upper, filler])
    lower_map = with_alpha(standard_map(case, 256, 12), 256, 12, case.rng, "random")
    case.program_tone_map(lower.job.slot, lower_map, 256)
    run_and_commit(case, upper, "upper")
    run_and_commit(case, filler, "filler")
    case.run_job(lower)
    assert lower.bank == upper.bank
    case.signal("lower_done", "fw")

    commit(case, lower, "lower_done", "probe_done")
    case.wait("probe_done", "fw")
    case.signal("random", "fw")
    commit(case, lower, "random", "tones_done", case.random_symbols(256, 2, amplitude=32767))
    case.wait("tones_done", "fw")
    finish(case)
    check_staging(case, {p.job.tag: p.job for p in (upper, filler, lower)})
    return case


# LAYOUTS OF MORE THAN 64 ENTRIES


def long_layout(nt, nc):
    """Angles between long skip fields, so that entries 64 and up hold angles and skips."""
    before = [16 if n % 4 == 0 else 1 + n % 3 for n in range(30)]
    after = [16, 1] * 4
    return ch.make_layout(nt, nc, ch.CODEBOOKS[0], header_bits=24, skip_before=before, skip_after=after,
                          pad_bits=5)


def pairs(case, job):
    return sum(-(-case.layouts[u.layout].num_fields // 2) for u in job.users)


def changed_word(word):
    value = SKIP_WIDE | (SKIP_WIDE << 16)
    return value if value != word else SKIP_ONE | (SKIP_ONE << 16)


def layout_case(seed):
    require_wide()
    case = Case("wide_layout_long", seed, "c_desc_high_write, c_desc_high_read, c_desc_high_locked: a layout "
                "of 82 entries, long skip fields and the angles of entries 30 to 73, with its words 32 to 40 "
                "in the second descriptor window, beside a layout of 45, so the field pairs fill P = 64: the "
                "job is exact with the formula's time; while it runs, writes to the second window of its "
                "layout get PSLVERR and LOCKED_WRITE and leave the words unchanged, reads return them, and the "
                "second window of a free layout takes writes; after the job the same writes are accepted and "
                "read back; the layout lengthened by two skip fields (65 pairs) is refused BAD_LAYOUT", [])
    mask = 0xF0F0
    nt = 8
    layouts = [long_layout(nt, 4), case.default_layout(nt, 4, 1)]
    plan = case.add_job(0x61, [4, 4], 20, 256, 16, 0, "iid", ant_mask=mask, layouts=layouts)
    job = plan.job
    index = job.users[0].layout
    regs = case.layouts[index]
    assert regs.num_fields > 64 and pairs(case, job) == job.period
    assert model.meets_job_time_conditions(job.period, [case.layouts[u.layout] for u in job.users])
    angles = [n for n, e in enumerate(regs.entries) if model.entry_fields(e)[0] != ch.FIELD_SKIP]
    assert max(angles) >= 64
    words = descriptor_words(regs)
    high = list(range(32, len(words)))
    spare = next(n for n in range(model.NLAYOUT) if case.layouts[n] is None)

    setup(case, [plan])
    for j in high:
        address = mc.descriptor_address(index, j)
        assert "write %x %x" % (address, words[j]) in case.firmware, "second window not programmed"
        case.read(address, words[j])

    # locked while the job is queued and runs
    case.stage(plan)
    case.fw("doorbell")
    case.grant(plan)
    for j in (high[0], high[-1]):
        address = mc.descriptor_address(index, j)
        case.fw("write_err %x %x" % (address, changed_word(words[j])))
        case.read(address, words[j])
    case.fw("write_err %x %x" % (mc.descriptor_address(index, 0), changed_word(words[0])))
    case.faults |= 1 << FAULT_LOCKED_WRITE
    free_word = SKIP_ONE | (SKIP_WIDE << 16)
    case.write(mc.descriptor_address(spare, 40), free_word)
    case.read(mc.descriptor_address(spare, 40), free_word)
    case.fw("idle %d" % (model.T0 + 100))
    for j in high:
        case.read(mc.descriptor_address(index, j), words[j])
    case.wait_job(plan)

    # free again: written, read back and restored
    for j in (high[0], high[-1]):
        address = mc.descriptor_address(index, j)
        case.write(address, changed_word(words[j]))
        case.read(address, changed_word(words[j]))
        case.write(address, words[j])
        case.read(address, words[j])
    case.signal("job_done", "fw")
    commit(case, plan, "job_done", "probe_done")

    # one field pair over the period
    case.wait("probe_done", "fw")
    longer = model.LayoutRegs(list(regs.entries) + [SKIP_ONE] * 2, regs.header_bits, regs.group_bits + 2)
    case.layouts[spare] = longer
    case.program_layouts([longer if n == spare else None for n in range(model.NLAYOUT)])
    first = job.users[0]
    users = [model.UserCfg(first.address, first.length, spare, first.nc)] + list(job.users[1:])
    refused = variant(plan, 0x62, users=users)
    assert pairs(case, refused.job) == job.period + 1
    case.failed_check(refused, model.JOB_BAD_LAYOUT)
    finish(case)
    check_staging(case, {plan.job.tag: plan.job, refused.job.tag: refused.job})
    return case


# FIELDS AT THE END OF A LONG LAYOUT
# A weight job reads at most 84 entries of one layout: K = 8 needs eight antennas, and the other
# user's four streams on them need 44 angles, so the first user's fields fill 42 of the 64 pairs of
# P. A selection pass may hold more streams than Nt, so eight one-stream candidates on two
# antennas leave 57 pairs, and the first candidate's psi can sit at entry 113. One-stream candidates
# keep the choice sensitive to that angle, where two-stream ones on two antennas, which could reach
# entry 121, would span the whole space.

TAIL_SEL_CHANNEL_SEED = 0x7A11  # candidates' V, the same for every seed
# SNR codes that make candidate 0 and its repeat the strongest, so candidate 0 is chosen first
TAIL_SEL_CODES = [[100], [100], [40], [20], [60], [0], [50], [30]]
TAIL_PSI_ENTRY = 113


def tail_skips(count, first):
    return [ch.Field(ch.FIELD_SKIP, 1 + (first + n) * 5 % 9) for n in range(count)]


def tail_weight_layout(nt, nc):
    """The first angle of (nt, nc), 40 skip fields, then the other angles, so the last is entry 83.

    The first entry is an angle, because skip fields ahead of the first user's first angle delay
    the job (job_skips_ahead), which is not what this case is about."""
    b_psi, b_phi = ch.CODEBOOKS[1]
    angles = [ch.Field(kind, b_phi if kind == ch.FIELD_PHI else b_psi, row, col)
              for kind, row, col in ch.angle_order(nt, nc)]
    fields = angles[:1] + tail_skips(40, 0) + angles[1:]
    return ch.Layout(fields, 24, sum(f.width for f in fields) + 4)


def tail_sel_layout():
    """phi(0, 0) at entry 0 and psi(1, 0) at entry 113 of 114, skip fields between, and one SNR code."""
    b_psi, b_phi = ch.CODEBOOKS[1]
    fields = [ch.Field(ch.FIELD_PHI, b_phi, 0, 0)] + tail_skips(TAIL_PSI_ENTRY - 1, 3)
    fields += [ch.Field(ch.FIELD_PSI, b_psi, 1, 0)]
    return ch.Layout(fields, 16, sum(f.width for f in fields) + 2, 4, ch.SNR_USER)


def misread_layouts(case, index):
    """The case's layouts with layout `index` read as three faults would read it: the second window
    decoded as the first, the field count kept in 6 bits, and the last field left out."""
    regs = case.layouts[index]
    entries = list(regs.entries)
    aliased = [entries[j - 64] if j >= 64 else entries[j] for j in range(len(entries))]
    faults = [aliased, entries[:len(entries) % 64], entries[:-1]]
    result = []
    for changed_entries in faults:
        layouts = list(case.layouts)
        layouts[index] = model.LayoutRegs(changed_entries, regs.header_bits, regs.group_bits, regs.snr_pos,
                                          regs.snr_mode)
        result.append(layouts)
    return result


def tail_case(seed):
    require_wide()
    case = Case("wide_layout_tail", seed, "c_sel_layout_tail: the last entries that a job can read. A weight "
                "job of two four-stream users on mask 0xC3C3 whose first layout holds one angle, 40 skip "
                "fields and its other 43 angles, the last at entry 83, beside a layout of 44 angles, so the "
                "pairs fill P = 64: weights exact and the job time that of the formula. A selection job of "
                "eight one-stream candidates on antennas 9 and 14 (mask 0x4200), so its pass has P = 64 at "
                "Nt = 2, whose first candidate's layout of 114 entries has phi at entry 0 and psi at entry "
                "113 with skip fields between; candidate 1 repeats candidate 0's channel and is dropped only "
                "when psi is read right. Choice, counts and time exact; the model gives another result when "
                "the second window is read as the first, when the field count keeps 6 bits and when the last "
                "field is left out", [])

    # weight job
    nt = 8
    weight_layouts = [tail_weight_layout(nt, 4), ch.make_layout(nt, 4, ch.CODEBOOKS[0], header_bits=16, pad_bits=3)]
    plan = case.add_job(0x81, [4, 4], 20, 256, 16, 0, "iid", ant_mask=0xC3C3, layouts=weight_layouts)
    job = plan.job
    regs = case.layouts[job.users[0].layout]
    assert regs.num_fields == 84 and pairs(case, job) == job.period == 64
    assert model.entry_fields(regs.entries[83])[0] != ch.FIELD_SKIP
    assert model.meets_job_time_conditions(job.period, [case.layouts[u.layout] for u in job.users])

    # selection job
    sel_nt = 2
    mask = 0x4200
    last = 6
    vs = iid_vs(np.random.default_rng(TAIL_SEL_CHANNEL_SEED), [1] * 8, sel_nt, last + 1)
    vs[1] = vs[0].copy()
    short = ch.make_layout(sel_nt, 1, ch.CODEBOOKS[1], header_bits=8, pad_bits=5, snr_mode=ch.SNR_USER)
    cands = place(case, vs, sel_nt, layouts=[tail_sel_layout()] + [short] * 7, snr_codes=TAIL_SEL_CODES)
    tail_index = cands[0].layout
    assert case.layouts[tail_index].num_fields == TAIL_PSI_ENTRY + 1
    table = new_table(cands, spread_samples(case.rng, 4, last))
    sel_plan = predict(case, new_job(0x82, mask, 8, 4, snr=True), table)
    assert sel_plan.result.order[0] == 0
    run = sel.passes(sel_plan.job, sel_plan.table)
    assert len(run) == 1 and run[0].period == 64
    assert sum(-(-case.layouts[c.layout].num_fields // 2) for c in cands) == 64
    assert model.meets_job_time_conditions(64, [case.layouts[c.layout] for c in cands])
    assert 1 in [c for _, c, _ in drops(sel_plan)], "the repeated candidate is not dropped"
    for layouts in misread_layouts(case, tail_index):
        wrong = sel.run_selection(sel_plan.job, copy.deepcopy(table), layouts, case.memory)
        assert (wrong.status, wrong.order) != (sel_plan.status, sel_plan.result.order), (
            "a misread of the long layout gives the same choice")

    setup(case, [plan])
    case.status(idle=True)
    run_and_commit(case, plan, "weights")
    check_argmax(sel_plan)
    run_sel(case, sel_plan)
    read_table(case, 8, 4)
    finish(case)
    check_staging(case, {plan.job.tag: plan.job, sel_plan.job.tag: sel_plan.job})
    return case


# MORE THAN EIGHT ANTENNAS


NT_ABOVE_8 = [0x01FF, 0xFF80, 0x1FF0, 0xFF01, 0xFFFF]


def sounding_wide():
    """Jobs of more than eight antennas run once the sounding path takes them."""
    return model.SOUND_ANT_MAX > model.NLANE


def bad_mode_case(seed):
    require_wide()
    if sounding_wide():
        return running_nt_case(seed)
    plans = []

    def failing(case, base):
        for n, mask in enumerate(NT_ABOVE_8):
            assert bin(mask).count("1") > model.SOUND_ANT_MAX
            plans.append(variant(base, 0xB0 + n, ant_mask=mask))
        plans.append(variant(base, 0xB8, ant_mask=0x03FF, limit=True, ant_limit=list(ONES)))
        return [(plan, model.JOB_BAD_MODE, None) for plan in plans]

    case = check_case("wide_bad_mode_nt", seed, "c_job_nt_refused: sounding jobs whose mask has 9 to 16 "
                      "antennas (0x01FF, 0xFF80, 0x1FF0, 0xFF01, 0xFFFF, and 0x03FF with the limit bit and "
                      "positive limits), each with K of 3, end BAD_MODE 9 cycles after the doorbell; the active "
                      "bank and the next job are exact. These refusals are of this release only and change "
                      "when the sounding path takes 16 antennas", [], failing)
    check_staging(case, {p.job.tag: p.job for p in plans})
    return case


# Jobs of 9 to 16 antennas that run, each with K of 3, and their tone-map slots
RUNNING_NT = [(0x01FF, 1), (0xFF01, 2), (0xFFFF, 3)]


def running_nt_case(seed):
    case = Case("wide_bad_mode_nt", seed, "c_job_nt_refused: sounding jobs of 9 and 16 antennas (masks 0x01FF, "
                "0xFF01 and 0xFFFF, each with K of 3) run exact with the formula's time at P = 48; what stays "
                "refused ends BAD_MODE 9 cycles after the doorbell: nine streams on 16 antennas, three streams "
                "on two antennas (mask 0x0101), and a limited job on mask 0x03FF with a zero limit on antenna 9; "
                "the active bank and the jobs after the refusals are exact", [], use_cases=[5])
    first = case.add_job(0x91, [1, 1, 1], 6, 256, 16, 0, "iid", ant_mask=0x77)
    running = [case.add_job(0xB0 + n, [2, 1], 5, 256, 16, slot, "correlated", ant_mask=mask)
               for n, (mask, slot) in enumerate(RUNNING_NT)]
    for plan in running:
        assert plan.job.nt > HALF and plan.job.period == 48
    template = running[-1].job.users[0]
    nine = [model.UserCfg(template.address, template.length, template.layout, nc) for nc in (2, 2, 2, 2, 1)]
    zeroed = list(ONES)
    zeroed[9] = 0
    refused = [
        variant(running[-1], 0xB8, users=nine),
        variant(first, 0xB9, ant_mask=0x0101),
        variant(running[0], 0xBA, ant_mask=0x03FF, limit=True, ant_limit=zeroed),
    ]
    assert refused[0].job.k == 9 and refused[1].job.k > refused[1].job.nt

    setup(case, [first] + running)
    run_and_commit(case, first, "first")
    for plan in refused:
        case.failed_check(plan, model.JOB_BAD_MODE)
    case.status_fields(queue=0, busy=0, results=0, owed=0)
    for n, plan in enumerate(running):
        run_and_commit(case, plan, "wide%d" % n)
    finish(case)
    check_staging(case, {p.job.tag: p.job for p in [first] + running + refused})
    return case


def sel_bad_mode_case(seed):
    require_wide()
    if sounding_wide():
        return sel_running_nt_case(seed)
    case = Case("wide_sel_bad_mode_nt", seed, "c_sel_nt_refused: a selection job of four candidates on the "
                "spread mask 0x0FF0 is exact; the same job with 9, 16 and 9 antennas (0x1FF0, 0xFFFF, 0x0FF1) "
                "is refused BAD_MODE after its checks with no choice, K_LIMIT 8 kept at or below Nt; then the "
                "first job again is exact. These refusals are of this release only and change when the "
                "sounding path takes 16 antennas", [], use_cases=[5])
    nt = 8
    mask = 0x0FF0
    last = 5
    ncs = [1, 2, 1, 2]
    vs = iid_vs(case.rng, ncs, nt, last + 1)
    table = new_table(place(case, vs, nt), spread_samples(case.rng, 3, last))
    good = predict(case, new_job(0x20, mask, len(ncs), 3, u_limit=3), table)
    refused = [predict(case, new_job(0x21 + n, wide, len(ncs), 3, u_limit=3, k_limit=8), table,
                       expect=model.JOB_BAD_MODE) for n, wide in enumerate((0x1FF0, 0xFFFF, 0x0FF1))]
    again = predict(case, new_job(0x28, mask, len(ncs), 3, u_limit=3), table)

    begin(case)
    check_argmax(good)
    run_sel(case, good)
    for plan in refused:
        failed_sel(case, plan)
    idle_status(case)
    check_argmax(again)
    run_sel(case, again)
    read_table(case, len(ncs))
    finish(case)
    check_staging(case, {p.job.tag: p.job for p in [good, again] + refused})
    return case


def sel_running_nt_case(seed):
    case = Case("wide_sel_bad_mode_nt", seed, "c_sel_nt_refused: a selection job of four candidates on the "
                "spread mask 0x0FF0 is exact; the same job with 9, 16 and 9 antennas (0x1FF0, 0xFFFF, 0x0FF1) "
                "on reports of 16 antennas runs exact with K_LIMIT 8; what stays refused ends BAD_MODE after its checks with no choice: the "
                "16-antenna job with SEL_ALPHA2 of 1.0 and the 9-antenna job with the SU bit; then the first job "
                "again is exact", [], use_cases=[5])
    nt = 8
    mask = 0x0FF0
    last = 5
    ncs = [1, 2, 1, 2]
    vs = iid_vs(case.rng, ncs, nt, last + 1)
    table = new_table(place(case, vs, nt), spread_samples(case.rng, 3, last))
    good = predict(case, new_job(0x20, mask, len(ncs), 3, u_limit=3), table)

    # reports of 16 antennas name every angle of nine antennas too
    wide_vs = iid_vs(case.rng, ncs, 16, last + 1)
    wide_table = new_table(place(case, wide_vs, 16), table.samples[:3])
    running = [predict(case, new_job(0x21 + n, wide, len(ncs), 3, u_limit=3, k_limit=8), wide_table)
               for n, wide in enumerate((0x1FF0, 0xFFFF, 0x0FF1))]
    alpha_one = table_with(wide_table, alpha2=fp.FP_ONE)
    refused = [predict(case, new_job(0x25, 0xFFFF, len(ncs), 3, u_limit=3, k_limit=8), alpha_one,
                       expect=model.JOB_BAD_MODE),
               predict(case, new_job(0x26, 0x1FF0, len(ncs), 3, u_limit=1, k_limit=8, su=True), wide_table,
                       expect=model.JOB_BAD_MODE)]
    again = predict(case, new_job(0x28, mask, len(ncs), 3, u_limit=3), table)

    begin(case)
    for plan in [good] + running:
        check_argmax(plan)
        run_sel(case, plan)
    for plan in refused:
        failed_sel(case, plan)
    idle_status(case)
    check_argmax(again)
    run_sel(case, again)
    read_table(case, len(ncs))
    finish(case)
    check_staging(case, {p.job.tag: p.job for p in [good, again] + running + refused})
    return case


# DESCRIPTOR ENTRIES AT THE EDGES OF THE WRITE CHECK


def entry(kind, width, row, col):
    return ch.Field(kind, width, row, col).entry()


# entry, valid by the specification's write check
EDGE_ENTRIES = [
    (entry(ch.FIELD_PHI, 9, 14, 0), True),
    (entry(ch.FIELD_PHI, 1, 14, 7), True),
    (entry(ch.FIELD_PHI, 5, 8, 7), True),
    (entry(ch.FIELD_PHI, 3, 7, 7), True),
    (entry(ch.FIELD_PHI, 5, 15, 0), False),
    (entry(ch.FIELD_PHI, 9, 15, 7), False),
    (entry(ch.FIELD_PHI, 10, 14, 0), False),
    (entry(ch.FIELD_PHI, 4, 6, 7), False),
    (entry(ch.FIELD_PSI, 7, 15, 0), True),
    (entry(ch.FIELD_PSI, 1, 15, 7), True),
    (entry(ch.FIELD_PSI, 5, 8, 7), True),
    (entry(ch.FIELD_PSI, 5, 7, 7), False),
    (entry(ch.FIELD_PSI, 2, 0, 0), False),
    (entry(ch.FIELD_PSI, 8, 15, 0), False),
    (entry(ch.FIELD_SKIP, 16, 15, 7), True),
    ((3 << 14) | (1 << 3) | (7 << 7), False),
]


def entries_case(seed):
    require_wide()
    case = Case("wide_desc_entries", seed, "c_apb_bad_entry, c_desc_high_write, c_desc_high_read: descriptor "
                "words at entries 0 and 1, 66 and 67 and 126 and 127 of a free layout: phi of row 14 (widths "
                "1 and 9), of row 8 and of row 7 = col 7 accepted, phi of row 15, of width 10 and with col above "
                "row refused; psi of row 15 and of row 8 accepted, psi with row = col (7 and 0) and of width 8 "
                "refused; a skip with every row and col bit set accepted and type 3 refused; a refused word "
                "leaves the stored word unchanged and sets BAD_ENTRY; LAYOUT_CFG keeps a count of 128 and of "
                "200 in bits 7:0; a release 1.x layout (row bit 3 clear) reads back unchanged and its job on "
                "mask 0x0C3C is exact", [])
    plan = case.add_job(0x71, [2, 1], 6, 256, 16, 0, "iid", ant_mask=0x0C3C)
    for regs in case.layouts:
        if regs is not None:
            assert all(e & (1 << 3) == 0 for e in regs.entries)
    spare = model.NLAYOUT - 1
    assert case.layouts[spare] is None
    for value, valid in EDGE_ENTRIES:
        assert model.entry_valid(value) == valid, "%04x: the model's write check differs" % value

    setup(case, [plan])
    for index, regs in enumerate(case.layouts):
        if regs is None:
            continue
        case.read(REG_LAYOUT_BASE + 8 * index, model.layout_cfg_stored(regs.cfg_word))
        case.read(REG_LAYOUT_BASE + 8 * index + 4, model.layout_group_stored(regs.group_word))
        for j, word in enumerate(descriptor_words(regs)):
            case.read(mc.descriptor_address(index, j), word)

    # every edge entry in both halves of a word, in both windows
    base = SKIP_ONE | (SKIP_WIDE << 16)
    refused = False
    for j in (0, 33, 63):
        address = mc.descriptor_address(spare, j)
        case.write(address, base)
        case.read(address, base)
        held = base
        for n, (value, _) in enumerate(EDGE_ENTRIES):
            word = (value << 16) | SKIP_WIDE if n % 2 else value | (SKIP_ONE << 16)
            if model.entry_valid(value):
                case.write(address, word)
                held = word
            else:
                case.fw("write_err %x %x" % (address, word))
                refused = True
            case.read(address, held)
    assert refused
    case.faults |= 1 << FAULT_BAD_ENTRY
    case.read(REG_FAULT, 1 << FAULT_BAD_ENTRY, 1 << FAULT_BAD_ENTRY)

    # field counts up to 8 bits
    for count in (128, 200, 0xFF):
        value = count | (40 << 16)
        case.write(REG_LAYOUT_BASE + 8 * spare, value)
        case.read(REG_LAYOUT_BASE + 8 * spare, model.layout_cfg_stored(value))
        assert model.layout_cfg_stored(value) & 0xFF == count

    run_and_commit(case, plan, "job")
    finish(case)
    check_staging(case, {plan.job.tag: plan.job})
    return case


# THE WORST JOB ON A SPREAD MASK


def worst_case(seed):
    require_wide()
    mode = Mode([1] * 8, MODES["u8s1"].subset, "iid", {}, ant_mask=0xAA55)
    case = job_case("wide_job_u8s1_g1024_spread", mode, model.MAX_GROUPS, seed, findings=())
    return describe(case, "c_bank_upper_half, c_ppdu_spread_mask: the worst job, eight one-stream users with "
                    "1,024 groups, on antennas 0, 2, 4, 6, 9, 11, 13 and 15 (mask 0xAA55): the job time equals "
                    "the formula of release 1.4, and probe, random and subset PPDUs are exact")


# REGISTERS


UNMAPPED_WIDE = (0x244, 0x25C, 0x280, 0x1800)


def registers_case(seed):
    require_wide()
    case = Case("wide_registers", seed, "VERSION 0x00020001; JOB_ANT_HI and JOB_ANT_LIMIT of antennas 0 to 15 at "
                "their reset values (0 and 1.0), written and read back with the unlisted bits at zero; 0x244, "
                "0x25C, 0x280 and 0x1800 unmapped; a limited job on mask 0x0C03 is queued by its doorbell with "
                "JOB_ANT_HI and its upper limits, which are then rewritten to 0 and to zero limits while the job "
                "runs: the job keeps its queued mask and limits, its words and RESULT_LIMITED are exact, and the "
                "staging registers read what was written last", [])
    assert model.VERSION_VALUE == VERSION_2_0_1
    base = case.add_job(0x91, [1, 2], 10, 256, 16, 0, "iid", ant_mask=0x0C03, record=False)
    plan = limited(case, base, 0x92, share_limits(base))
    assert 0 < plan.result.limited
    case.preamble()
    case.read(REG_VERSION, VERSION_2_0_1)

    # reset values
    case.read(mc.REG_JOB_ANT_HI, 0)
    for p in range(16):
        case.read(limit_address(p), fp.FP_ONE)

    # read-back with the unlisted bits
    for value in (0xA5, 0xFFFFFFFF, 0x5A00, 0x3C):
        case.write(mc.REG_JOB_ANT_HI, value)
        case.read(mc.REG_JOB_ANT_HI, value & 0xFF)
    case.staged_ant_hi = 0x3C
    for p in range(HALF, 16):
        value = int(case.rng.integers(0, 1 << 32))
        case.write(limit_address(p), value)
        case.read(limit_address(p), value & LIMIT_STORED)
        case.staged_limits[p] = value & LIMIT_STORED
    for address in UNMAPPED_WIDE:
        case.fw("read_err %x" % address)
        case.fw("write_err %x 1" % address)
    case.faults |= 1 << FAULT_APB_DECODE

    # the doorbell copies the staging registers into the queue
    case.program_layouts()
    case.program_tone_map(0, standard_map(case, 256, plan.job.ngroups), 256)
    case.stage(plan)
    case.fw("doorbell")
    case.grant(plan)
    case.write(mc.REG_JOB_ANT_HI, 0)
    for p in range(HALF, 16):
        case.write(limit_address(p), 0)
    case.read(mc.REG_JOB_ANT_HI, 0)
    for p in range(HALF, 16):
        case.read(limit_address(p), 0)
    case.wait_job(plan)
    case.read(mc.REG_JOB_ANT_HI, 0)
    case.staged_ant_hi = 0
    for p in range(HALF, 16):
        case.staged_limits[p] = 0
    case.signal("job_done", "fw")
    commit(case, plan, "job_done", "probe_done")
    case.wait("probe_done", "fw")
    finish(case)
    check_staging(case, {plan.job.tag: plan.job})
    return case


# JOB_ANT_HI AND THE UPPER LIMITS THROUGH A RESET


RESET_HELD_LIMIT = 64.0  # staged before the reset on every antenna outside the running job's own


def reset_staging_case(seed):
    require_wide()
    case = Case("wide_reset_staging", seed, "JOB_ANT_HI 0x30 and JOB_ANT_LIMIT of all 16 antennas staged away "
                "from their reset values for a limited job on mask 0x300F, reset while that job writes its "
                "words: JOB_ANT_HI and JOB_MODE read 0 and every JOB_ANT_LIMIT reads 1.0; a job on mask 0x003F "
                "staged without JOB_ANT_HI is exact; a limited job on mask 0x0FF0 at gain 2.0, staged without "
                "any JOB_ANT_LIMIT write, takes the reset limits of 1.0, so groups are limited through rows of "
                "antennas 8 to 11; its words and RESULT_LIMITED are exact", [], use_cases=[5])
    running_base = case.add_job(0xA1, [1, 2, 1], 24, 256, 16, 0, "iid", ant_mask=0x300F, record=False)
    tight, _ = tight_limits(running_base)
    held = int(fp.from_float(RESET_HELD_LIMIT))
    limits = [value if (0x300F >> p) & 1 else held for p, value in enumerate(tight)]
    running = limited(case, running_base, 0xA2, limits, record=False)
    assert all(value != fp.FP_ONE for value in running.job.ant_limit)
    lower = case.add_job(0xA3, [2, 1, 2], 8, 256, 16, 1, "correlated", ant_mask=0x003F)
    upper_base = case.add_job(0xA4, [1, 1], 12, 256, 16, 2, "iid", ant_mask=0x0FF0, gain=2.0, record=False)
    upper = limited(case, upper_base, 0xA5, ONES)
    assert upper.job.ant_hi_word == 0x0F and running.job.ant_hi_word == 0x30

    # The reset values must decide the upper job's words through its upper rows.
    giving = giving_rows(upper)
    limited_groups = upper.result.detail.limited
    assert upper.result.limited > 0
    assert any(limited_groups[g] and model.active_antennas(0x0FF0)[giving[g]] >= HALF
               for g in range(upper.job.ngroups)), "no group limited through an upper row"
    kept = limited(case, upper_base, 0xA6, [held if p >= HALF else fp.FP_ONE for p in range(16)], record=False)
    assert not same_words(upper, kept), "the held upper limits give the same words"
    widened = variant(lower, 0xA7, ant_mask=0x303F)
    assert model.check_job(widened.job, case.layouts) == model.JOB_OK

    setup(case, [lower, upper])
    reset_while_writing(case, running, 6)
    case.read(REG_JOB_MODE, 0)
    case.read(mc.REG_JOB_ANT_HI, 0)
    for p in range(16):
        case.read(limit_address(p), fp.FP_ONE)
    case.write(REG_IRQ_ENABLE, 1)
    case.program_layouts(registers_only=True)
    run_and_commit(case, lower, "lower")

    case.stage(upper, limits=False)
    case.fw("doorbell")
    case.grant(upper)
    case.wait_job(upper)
    case.signal("upper_done", "fw")
    commit(case, upper, "upper_done", "upper_used")
    case.wait("upper_used", "fw")
    finish(case)
    check_staging(case, {p.job.tag: p.job for p in (running, lower, upper)})
    return case


def cases():
    return {
        "wide_mask_spread": spread_case,
        "wide_mask_upper": upper_case,
        "wide_txv_mode_upper": txv_case,
        "wide_limit_upper": limit_case,
        "wide_interp_spread": interp_case,
        "wide_bank_rewrite": rewrite_case,
        "wide_layout_long": layout_case,
        "wide_bad_mode_nt": bad_mode_case,
        "wide_sel_bad_mode_nt": sel_bad_mode_case,
        "wide_desc_entries": entries_case,
        "wide_job_u8s1_g1024_spread": worst_case,
        "wide_registers": registers_case,
        "wide_reset_staging": reset_staging_case,
        "wide_layout_tail": tail_case,
    }
