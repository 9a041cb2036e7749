import numpy as np

import czf_model as model
from cases_cover import descriptor_words
from cases_recovery import commit, finish_case, setup
from make_case import (
    DESC_WINDOW_BASE, descriptor_address, DRAIN, FAULT_APB_DECODE, FAULT_BAD_ENTRY, FAULT_LOCKED_WRITE, REG_CTRL, REG_FAULT,
    REG_LAYOUT_BASE, REG_USER_BASE, RESERVED_BITS, Case, standard_map)

CTRL_RELEASE = (1 << 3, 1 << 4)
UNMAPPED = 0x3FFFC
GARBAGE = (1 << 11) | 0x3FF  # an occupied entry of group 1,023, past every job's Ngroups


def expect_locks(case, locked, job_slots=(), replaced=None):
    """The slots the test treats as locked must be those the model locks."""
    assert set(locked) == model.locked_slots(case.table, job_slots, replaced), (
        case.name, sorted(locked), sorted(model.locked_slots(case.table, job_slots, replaced)))


def layout_write(case, index, locked):
    """Rewrite both layout registers and the first descriptor word with their own values."""
    regs = case.layouts[index]
    base = REG_LAYOUT_BASE + 8 * index
    entries = regs.entries + [0] * (len(regs.entries) % 2)
    words = [(base, regs.cfg_word), (base + 4, regs.group_word),
             (DESC_WINDOW_BASE + 128 * index, entries[0] | (entries[1] << 16))]
    for address, value in words:
        if locked:
            # a changed value shows it if the write got through
            case.fw("write_err %x %x" % (address, value ^ 1))
        else:
            case.write(address, value)
    if locked:
        case.faults |= 1 << FAULT_LOCKED_WRITE


def slots_case(seed):
    case = Case("lock_slots", seed, "APB writes and reads of tone-map slots referenced by a queued job, a "
                "running job, a job waiting for its grant, a READY bank, a USED bank, a pending TX vector, "
                "the current PPDU and the configuration a commit replaced within L cycles get PSLVERR, as "
                "do writes to layouts named by a queued, waiting or running job; free slots and layouts "
                "take them, and every PPDU is exact", [4])
    first = case.add_job(0x31, [2, 2], 6, 256, 16, 0, "iid")
    second = case.add_job(0x32, [1, 1, 1], 5, 512, 16, 1, "correlated", ant_mask=0x0F)
    first_layouts = sorted({u.layout for u in first.job.users})
    second_layouts = sorted({u.layout for u in second.job.users})
    spare = next(index for index in range(model.NLAYOUT) if case.layouts[index] is None)
    setup(case, [first, second])
    case.program_tone_map(2, standard_map(case, 256, 4), 256)
    case.program_tone_map(3, standard_map(case, 256, 4), 256)

    # the first job runs and the second waits in the queue behind it
    case.stage(first)
    case.fw("doorbell")
    case.grant(first)
    case.stage(second)
    case.fw("doorbell")
    expect_locks(case, [0, 1], [0, 1])
    case.map_write(0, 3, GARBAGE, locked=True)
    case.map_read(0, 3, locked=True)
    case.map_write(1, 7, GARBAGE, locked=True)
    case.map_read(1, 7, locked=True)
    for index in first_layouts + second_layouts:
        layout_write(case, index, locked=True)
    case.map_write(2, 9, (1 << 11) | 2)
    case.map_read(2, 9)
    case.write(REG_LAYOUT_BASE + 8 * spare, 14 | (24 << 16))
    case.read(REG_LAYOUT_BASE + 8 * spare, 14 | (24 << 16))
    case.fw("write_err %x 0" % UNMAPPED)
    case.fw("read_err %x" % UNMAPPED)
    case.faults |= 1 << FAULT_APB_DECODE
    case.status_fields(queue=1, busy=1, results=0)

    # READY: the second job is taken and waits for the shadow, holding its slot and layouts
    case.wait_job(first, last_doorbell=False)
    expect_locks(case, [0, 1], [1])
    case.map_write(0, 3, GARBAGE, locked=True)
    case.map_read(0, 3, locked=True)
    case.map_write(1, 8, GARBAGE, locked=True)
    case.map_read(1, 8, locked=True)
    for index in second_layouts:
        layout_write(case, index, locked=True)
    case.status_fields(queue=0, busy=1, results=0, owed=0)
    case.signal("first_done", "fw")

    # pending: a TX vector names the READY bank
    case.wait("first_done", "tones")
    case.txv(case.full_txv(first), model.TXV_OK)
    case.idle(8)
    case.signal("pending", "tones")
    case.wait("pending", "fw")
    expect_locks(case, [0, 1], [1])
    case.map_write(0, 4, GARBAGE, locked=True)
    case.map_read(0, 4, locked=True)
    case.map_write(1, 4, GARBAGE, locked=True)
    case.signal("pending_checked", "fw")

    # current PPDU and USED bank: the commit lets the second job start on the other bank
    case.wait("pending_checked", "tones")
    case.ppdu_gap()
    case.ppdu(case.probe_symbols(256, range(4), case.table.tone_shift), on_commit=lambda: case.grant(second),
              events={(0, 100): [lambda: case.tone_line("signal current")]})
    case.idle(DRAIN)
    case.wait("current", "fw")
    expect_locks(case, [0, 1], [1])
    case.map_write(0, 5, GARBAGE, locked=True)
    case.map_write(1, 5, GARBAGE, locked=True)
    case.map_write(3, 5, (1 << 11) | 1)
    for index in second_layouts:
        layout_write(case, index, locked=True)
    for index in first_layouts:
        layout_write(case, index, locked=False)
    case.wait_job(second, formula=False)
    expect_locks(case, [0, 1], [])
    case.map_write(1, 6, GARBAGE, locked=True)
    case.signal("second_done", "fw")

    # the replaced configuration: a swap at no gap, then the old bank released at once
    case.wait("second_done", "tones")
    case.txv(case.full_txv(first), model.TXV_OK)
    case.idle(6)
    case.txv(case.full_txv(second), model.TXV_OK)
    case.ppdu_gap()
    case.ppdu(case.random_symbols(256, 1))
    case.ppdu(case.random_symbols(512, 1), events={(0, 0): [lambda: case.tone_line("signal swap")]})
    replaced = model.PpduCfg(False, first.bank, first.job.slot)
    case.wait("swap", "fw")
    case.write(REG_CTRL, CTRL_RELEASE[first.bank])
    case.table.release(first.bank)
    assert case.table.state[first.bank] == model.BANK_EMPTY
    expect_locks(case, [0, 1], [], replaced)
    case.map_write(0, 8, GARBAGE, locked=True)
    case.fw("idle 30")
    expect_locks(case, [1], [])
    case.map_write(0, 8, (1 << 11) | 3)
    case.map_read(0, 8)
    for index in second_layouts:
        layout_write(case, index, locked=False)
    case.status_fields(queue=0, busy=0, results=0)
    case.signal("swap_checked", "fw")

    # the second job's bank stays exact
    case.idle(DRAIN)
    case.wait("swap_checked", "tones")
    case.txv(case.full_txv(second), model.TXV_OK)
    case.ppdu_gap()
    case.ppdu(case.probe_symbols(512, range(3), case.table.tone_shift))
    case.idle(DRAIN)
    case.signal("tones_done", "tones")
    finish_case(case, "tones_done")
    return case


def load_case(seed):
    case = Case("lock_load_ppdu", seed, "a tone map loaded into a free slot while a two-symbol PPDU runs "
                "leaves that PPDU exact, and a job that uses the loaded slot is exact", [4])
    first = case.add_job(0x41, [1, 1], 8, 1024, 16, 0, "iid", ant_mask=0x0F)
    second = case.add_job(0x42, [2, 1, 1], 10, 1024, 16, 2, "correlated")
    setup(case, [first])
    case.run_job(first)
    case.signal("first_done", "fw")

    case.wait("first_done", "tones")
    case.txv(case.full_txv(first), model.TXV_OK)
    case.ppdu_gap()
    case.ppdu(case.random_symbols(1024, 2), events={(0, 10): [lambda: case.tone_line("signal loading")]})
    case.idle(DRAIN)
    case.signal("ppdu_done", "tones")

    case.wait("loading", "fw")
    case.program_tone_map(2, standard_map(case, 1024, 10), 1024)
    for tone in (0, 511, 512, 1023):
        case.map_read(2, tone)
    case.wait("ppdu_done", "fw")
    case.run_job(second)
    case.signal("second_done", "fw")
    commit(case, second, "second_done", "tones_done")
    finish_case(case, "tones_done")
    return case


def swap_case(seed):
    case = Case("lock_swap_cycle", seed, "back-to-back PPDUs on alternating banks with APB tone-map writes "
                "two cycles before, in and two cycles after each swap cycle: free slots take them, the old "
                "and new configuration's slots refuse them, and every PPDU and a later job on the written "
                "slot are exact", [4])
    first = case.add_job(0x21, [1, 1, 1, 1], 4, 256, 16, 0, "iid", ant_mask=0xF0)
    second = case.add_job(0x22, [2, 2], 5, 256, 16, 1, "unitary")
    third = case.add_job(0x23, [1, 2], 8, 256, 16, 2, "correlated", ant_mask=0x3F)
    setup(case, [first, second, third])
    case.run_job(first)
    case.signal("first_done", "fw")
    commit(case, first, "first_done", "first_used", case.random_symbols(256, 1))
    case.wait("first_used", "fw")
    case.run_job(second)
    case.signal("second_done", "fw")

    # six PPDUs with no gap, each vector sent during the PPDU before its own
    order = [first, second, first, second, first, second]
    case.wait("second_done", "tones")
    case.txv(case.full_txv(order[0]), model.TXV_OK)
    case.ppdu_gap()
    free = 2
    plans = []
    for k, plan in enumerate(order):
        events = {}
        if k + 1 < len(order):
            nxt = order[k + 1]
            events[(0, 100)] = [(lambda p: lambda: case.txv(case.full_txv(p), model.TXV_OK))(nxt)]
            events[(0, 253)] = [(lambda n: lambda: case.tone_line("signal swap%d" % n))(k + 1)]
            plans.append((plan, nxt))
        case.ppdu(case.random_symbols(256, 1), events=events)
    case.idle(DRAIN)
    case.signal("train_done", "tones")

    # the firmware wakes three cycles before the swap: accesses at c - 2, c and c + 2
    tones = list(range(20, 200, 7))
    for k, (old, new) in enumerate(plans, start=1):
        case.wait("swap%d" % k, "fw")
        old_slot, new_slot = old.job.slot, new.job.slot
        steps = {
            1: [("w", free, False), ("w", free, False), ("w", old_slot, True)],
            2: [("w", free, False), ("w", new_slot, True), ("w", free, False)],
            3: [("w", old_slot, True), ("w", free, False), ("w", new_slot, True)],
            4: [("w", 3, False), ("r", free, False), ("w", free, False)],
            5: [("w", free, False), ("w", free, False), ("w", free, False)],
        }[k]
        for kind, slot, locked in steps:
            tone = tones.pop(0)
            if kind == "r":
                case.map_read(slot, tone, locked)
            else:
                value = (1 << 11) | int(case.rng.integers(0, third.job.ngroups + 2))
                case.map_write(slot, tone, GARBAGE if locked else value, locked)
    case.wait("train_done", "fw")
    for tone in range(20, 200, 7):
        case.map_read(free, tone)
    case.run_job(third)
    case.signal("third_done", "fw")
    commit(case, third, "third_done", "tones_done")
    finish_case(case, "tones_done")
    return case


def unused_user_case(seed):
    case = Case("cover_layout_unused_user", seed, "c_layout_write_unused_user: a job of two users is queued "
                "behind a running one with USER_CFG 2 to 7 naming a layout that no used user names; writes "
                "of that layout's registers and descriptor words while the job is queued, waits for its "
                "grant and runs complete without PSLVERR and read back as written, although they leave it "
                "with no fields, while the layouts of the job's own users refuse writes; the job ignores "
                "the unused users and ends OK with exact weights", [])
    running = case.add_job(0x61, [1, 1, 1], 6, 256, 16, 0, "iid", ant_mask=0x0F)
    queued = case.add_job(0x62, [2, 1], 5, 256, 16, 1, "correlated", ant_mask=0x0F)
    own = sorted({u.layout for u in queued.job.users})
    unused = next(index for index in range(model.NLAYOUT) if case.layouts[index] is None)
    case.layouts[unused] = model.LayoutRegs(list(case.layouts[own[0]].entries), 8, 64)
    setup(case, [queued])

    def rewrite(fields, header_bits, group_bits, entries):
        base = REG_LAYOUT_BASE + 8 * unused
        regs = model.LayoutRegs(entries, header_bits, group_bits)
        words = [(base, fields | (header_bits << 16)), (base + 4, regs.group_word)]
        words += [(descriptor_address(unused, j), word) for j, word in enumerate(descriptor_words(regs))]
        for address, value in words:
            case.write(address, value)
        for address, value in words:
            case.read(address, value)
        case.layouts[unused] = regs

    # the unused users name the spare layout with four streams each, so counting them fails the checks
    case.stage(running)
    case.fw("doorbell")
    case.grant(running)
    case.stage(queued)
    for user in range(len(queued.job.users), model.NUSER):
        case.write(REG_USER_BASE + 16 * user + 12, unused | (3 << 4))
    case.fw("doorbell")
    assert model.check_job(queued.job, case.layouts) == model.JOB_OK

    # queued: only the layouts of users 0 and 1 are locked
    skips = [(2 << 14) | (width << 10) for width in range(16)]
    rewrite(0, 0, 0, skips[1:5])
    case.read(REG_FAULT, 0, (1 << FAULT_LOCKED_WRITE) | (1 << FAULT_BAD_ENTRY))
    for index in own:
        layout_write(case, index, locked=True)
    case.status_fields(queue=1, busy=1, results=0)

    # taken, and waiting for its grant while the running job's bank is READY
    case.wait_job(running, last_doorbell=False)
    case.status_fields(queue=0, busy=1, results=0)
    rewrite(100, model.MAX_LAYOUT_BITS + 1, model.MAX_LAYOUT_BITS + 1, skips[5:11])
    for index in own:
        layout_write(case, index, locked=True)
    case.write(REG_CTRL, CTRL_RELEASE[running.bank])
    case.table.release(running.bank)
    case.grant(queued)

    # running
    case.fw("idle 100")
    case.status_fields(queue=0, busy=1, results=0)
    rewrite(0, 0, 0, skips[11:13])
    case.wait_job(queued, formula=False)
    case.signal("queued_done", "fw")
    commit(case, queued, "queued_done", "tones_done")
    finish_case(case, "tones_done")
    return case


def readback_values(rng):
    """Entries that set each stored field to several values, with and without reserved ones."""
    values = [0, 0xFFFFFFFF, RESERVED_BITS, 0x00FF0BFF]
    for group in (0, 1, 0x155, 0x2AA, 0x3FF):
        for occupied in (0, 1):
            values.append(model.tmap_value(occupied, group))
    for alpha in (1, 0x55, 0x7F, 0x80, 0xAA, 0xFE, 0xFF):
        values.append(model.tmap_value(int(rng.integers(0, 2)), int(rng.integers(0, 1024)), alpha))
    for bit in list(range(10)) + [11] + list(range(16, 24)):
        values.append(1 << bit)
    for bit in [10] + list(range(12, 16)) + list(range(24, 32)):
        values.append((1 << bit) | model.tmap_value(1, int(rng.integers(0, 1024)), int(rng.integers(0, 256))))
    for _ in range(8):
        values.append(int(rng.integers(0, 1 << 32)))
    return values


def readback_case(seed):
    case = Case("tmap_readback", seed, "APB write and read-back of tone-map entries in every slot: group, "
                "occupied and alpha at several values each (alpha 0, 1, 0x80 and 0xFF among them) and one "
                "bit at a time, every reserved bit (10, 15:12, 31:24) written as one and read as zero, "
                "rewrites that clear alpha, the entries still held after a job and a PPDU, and a probe PPDU "
                "on a map with ones in every reserved bit that is exact as a plain map", [24])
    plan = case.add_job(0x71, [2, 1], 4, 256, 16, 3, "iid", ant_mask=0x0F)
    case.preamble()
    case.program_layouts()

    # every field and reserved bit of each slot, at tones spread over the window
    values = readback_values(case.rng)
    held = []
    for slot in range(model.NSLOT):
        spread = case.rng.choice(np.arange(256, 4095), len(values) - 2, replace=False)
        tones = [0, 4095] + [int(t) for t in spread]
        order = case.rng.permutation(len(values))
        written = [(tones[n], values[int(k)]) for n, k in enumerate(order)]
        for tone, value in written:
            case.map_write(slot, tone, value)
        for tone, _ in written:
            case.map_read(slot, tone)
        held += [(slot, tone) for tone, _ in written]

    # a rewrite replaces the whole entry
    for slot in range(model.NSLOT):
        tone = 1000 + slot
        case.map_write(slot, tone, model.tmap_value(1, 0x3FF, 0xFF))
        case.map_read(slot, tone)
        case.map_write(slot, tone, model.tmap_value(1, 0x3FF, 0) | RESERVED_BITS)
        case.map_read(slot, tone)
        case.map_write(slot, tone, RESERVED_BITS)
        case.map_read(slot, tone)
        held.append((slot, tone))

    # old firmware: a plain map with ones in every reserved bit
    entries = standard_map(case, 256, plan.job.ngroups) | RESERVED_BITS
    case.program_tone_map(3, entries, 256)
    for tone in (0, 1, 127, 128, 200, 255):
        case.map_read(3, tone)
    case.run_job(plan)
    case.signal("job_done", "fw")
    commit(case, plan, "job_done", "tones_done")

    # the entries of the other slots are still held
    case.wait("tones_done", "fw")
    for slot, tone in held:
        if slot != 3:
            case.map_read(slot, tone)
    case.counters()
    case.status(idle=True)
    return case


def cases():
    return {
        "tmap_readback": readback_case,
        "lock_slots": slots_case,
        "lock_load_ppdu": load_case,
        "lock_swap_cycle": swap_case,
        "cover_layout_unused_user": unused_user_case,
    }
