import numpy as np

import czf_model as model
from cases_cover import descriptor_words
from cases_recovery import commit, finish_case, setup, variant
from cases_tables import layout_write
from make_case import (
    APB_READ_CYCLES, APB_SETUP_CYCLES, APB_TABLE_READ_CYCLES, APB_WRITE_CYCLES, DESC_WINDOW_BASE, descriptor_address,
    FAULT_APB_DECODE, FAULT_LOCKED_WRITE, FAULT_PPDU_MUTED, ID_VALUE, REG_COUNT_MUTED, REG_CTRL, REG_DOORBELL,
    REG_FAULT, REG_ID, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_JOB_ANT_HI, REG_JOB_ID, REG_LAYOUT_BASE,
    REG_RESULT_INFO, REG_RESULT_LIMITED, REG_RESULT_POP, REG_STATUS, REG_VERSION, TMAP_WINDOW_BASE, VERSION_VALUE,
    Case, register_limit, standard_map)

# Holes of the register space, and addresses past the descriptor and tone-map windows
UNMAPPED = (0x038, 0x0FC, 0x1E8, 0x03C, 0x648, 0x1FC, 0x25C, 0xFFC, 0x1800, 0xFFFC, 0x20000, 0x3FFFC)
WRITE_ONLY = (REG_CTRL, REG_DOORBELL, REG_RESULT_POP)
RESULT_REGISTERS = list(range(REG_RESULT_INFO, REG_RESULT_POP, 4)) + list(range(REG_RESULT_LIMITED, 0x1E8, 4))
STREAM_LEAD = 10  # cycles from the shared cycle to the first muted PPDU start
STREAM_STARTS = 200
MAP_TONES = (0, 1, 127, 128, 255)


class Timeline:
    """Firmware lines with their cycles, counted from a cycle that both threads share.

    A read takes the value of its first access cycle, so its expected value may be given as a function
    of that cycle.
    """

    def __init__(self, case):
        self.case = case
        self.cycle = 0  # cycle in which the next line starts

    def access(self):
        return self.cycle + APB_SETUP_CYCLES

    def write(self, address, value, refused=False):
        access = self.access()
        self.case.fw("%s %x %x" % ("write_err" if refused else "write", address, value))
        self.cycle += APB_WRITE_CYCLES
        return access

    def doorbell(self):
        access = self.access()
        self.case.fw("doorbell")
        self.cycle += APB_WRITE_CYCLES
        return access

    def read(self, address, value, mask=0xFFFFFFFF, table=False):
        access = self.access()
        if callable(value):
            value = value(access)
        self.case.read(address, value, mask)
        self.cycle += APB_TABLE_READ_CYCLES if table else APB_READ_CYCLES
        return access

    def refused_read(self, address):
        access = self.access()
        self.case.fw("read_err %x" % address)
        self.cycle += APB_READ_CYCLES
        return access

    def idle_until(self, access):
        """Idle so that the next APB line has its first access cycle in `access`."""
        cycles = access - self.access()
        assert cycles >= 0
        if cycles:
            self.case.fw("idle %d" % cycles)
            self.cycle += cycles


class MutedStream:
    """COUNT_MUTED and the PPDU_MUTED fault bit while a muted PPDU starts in each of several cycles.

    A counter or fault bit takes an event one cycle after the port sees it, a write clears it in its
    access cycle, and an event taken in the cycle of the clear still counts. Every read follows a
    clear of what it reads.
    """

    def __init__(self, first_start, starts):
        self.taken = [first_start + 1 + n for n in range(starts)]
        self.count_clears = []
        self.fault_clears = []

    def events(self, access, clears):
        since = max(cycle for cycle in clears if cycle < access)
        return sum(1 for cycle in self.taken if since <= cycle < access)

    def count(self, access):
        return self.events(access, self.count_clears)

    def fault(self, access):
        return int(self.events(access, self.fault_clears) > 0)

    def final(self):
        return self.count(self.taken[-1] + 1)


# READS OF EACH CLASS


def stage_registers(case, plan):
    """Stage the plan's job and return the registers written, with their values."""
    first = len(case.firmware)
    case.stage(plan)
    return [(int(line.split()[1], 16), int(line.split()[2], 16)) for line in case.firmware[first:]
            if line.startswith("write ")]


def every_register(case, staged):
    """Every register of each class back to back, with the engine idle and the result FIFO empty.

    The write-only registers are mapped, so they read without PSLVERR, but their value is not given.
    """
    case.read(REG_ID, ID_VALUE)
    case.read(REG_VERSION, VERSION_VALUE)
    case.read(REG_VERSION + 3, VERSION_VALUE)  # PADDR bits 1:0 are ignored
    case.status_fields(queue=0, busy=0, results=0, muted=case.table.current.muted, owed=0)
    case.read(REG_IRQ_STATUS, 0, 1)
    case.read(REG_IRQ_ENABLE, 1)
    case.set_csi_max_age(case.table.csi_max_age)
    case.set_tone_shift(case.table.tone_shift)
    for address, value in staged:
        case.read(address, value)
    case.read(REG_JOB_ANT_HI, case.staged_ant_hi)
    for p, value in enumerate(case.staged_limits):
        case.read(register_limit(p), value)
    for index, regs in enumerate(case.layouts):
        if regs is not None:
            case.read(REG_LAYOUT_BASE + 8 * index, model.layout_cfg_stored(regs.cfg_word))
            case.read(REG_LAYOUT_BASE + 8 * index + 4, model.layout_group_stored(regs.group_word))
    for address in RESULT_REGISTERS:
        case.read(address, 0)
    for address in WRITE_ONLY:
        case.read(address, 0, 0)
    case.counters()


def unmapped_reads(case):
    for address in UNMAPPED:
        case.fw("read_err %x" % address)
    case.faults |= 1 << FAULT_APB_DECODE


def descriptor_reads(case, plan):
    return [(descriptor_address(layout, j), word)
            for layout in sorted({user.layout for user in plan.job.users})
            for j, word in enumerate(descriptor_words(case.layouts[layout]))]


def map_address(slot, tone):
    return TMAP_WINDOW_BASE + 0x4000 * slot + 4 * tone


def table_reads(line, case, plan, free_slot, locked_slot=None):
    """Descriptor words of the plan's layouts and entries of a free slot in turn, and after each pair a
    refused read of a locked slot when one is given."""
    words = descriptor_reads(case, plan)
    for n, (address, word) in enumerate(words[:len(MAP_TONES)]):
        tone = MAP_TONES[n]
        line.read(address, word, table=True)
        line.read(map_address(free_slot, tone), int(case.tone_maps[free_slot][tone]), table=True)
        if locked_slot is not None:
            line.refused_read(map_address(locked_slot, tone))
            case.faults |= 1 << FAULT_LOCKED_WRITE
    line.read(words[-1][0] + 2, words[-1][1], table=True)  # PADDR bits 1:0 are ignored


# COUNTER STREAM


def muted_stream(case, name):
    """Tone thread: one-tone PPDUs, each muted and each starting in a cycle of its own."""
    case.wait(name, "tones")
    case.idle(STREAM_LEAD)
    for _ in range(STREAM_STARTS):
        lanes = case.rng.integers(-8192, 8193, size=(1, 8, 2))
        assert case.ppdu([(np.array([0]), lanes)]).muted
    case.idle(model.TONE_LAT + 4)
    case.signal(name + "_done", "tones")


def stream_reads(case, name, status, extra, clear_after):
    """Firmware: COUNT_MUTED, FAULT and STATUS read back to back and between writes while the stream
    runs, with the reads of `extra(line)` in the middle.

    status gives the STATUS fields that hold over the stream. clear_after: clear PPDU_MUTED once the
    stream has ended and read it as clear.
    """
    muted_stream(case, name)
    stream = MutedStream(STREAM_LEAD, STREAM_STARTS)
    fault_bit = 1 << FAULT_PPDU_MUTED
    case.signal(name, "fw")
    line = Timeline(case)

    def count(access):
        return stream.count(access)

    def fault(access):
        return stream.fault(access) << FAULT_PPDU_MUTED

    # before the first event, and the first event taken in the wait state of a read
    stream.count_clears.append(line.write(REG_COUNT_MUTED, 0))
    line.read(REG_COUNT_MUTED, count)
    stream.fault_clears.append(line.write(REG_FAULT, fault_bit))
    line.idle_until(stream.taken[0])
    line.read(REG_COUNT_MUTED, count)
    line.read(REG_FAULT, fault, fault_bit)
    for _ in range(4):
        line.read(REG_COUNT_MUTED, count)

    extra(line)
    line.read(REG_COUNT_MUTED, count)
    stream.count_clears.append(line.write(REG_COUNT_MUTED, 0))
    line.read(REG_COUNT_MUTED, count)
    line.read(REG_STATUS, *status)
    stream.fault_clears.append(line.write(REG_FAULT, fault_bit))
    line.read(REG_FAULT, fault, fault_bit)
    line.read(REG_COUNT_MUTED, count)
    line.read(REG_ID, ID_VALUE)
    line.read(REG_COUNT_MUTED, count)
    assert line.cycle < stream.taken[-1], "the reads outlast the stream"

    # every event counted once the stream has ended
    case.wait(name + "_done", "fw")
    case.read(REG_COUNT_MUTED, stream.final())
    case.read(REG_FAULT, fault_bit, fault_bit)
    if clear_after:
        case.write(REG_FAULT, fault_bit)
        case.read(REG_FAULT, 0, fault_bit)
    case.table.muted_count = stream.final()


# JOBS THAT FAIL THEIR CHECKS


def check_round(case, plan, slot, offset, probe):
    """A job that fails BAD_MODE on an idle engine, and reads from `offset` cycles around its push.

    probe is "status", "result", "irq" or "map". The push lands in the wait state of the first read
    when the offset is 0, and the read must still return the value of its first access cycle.
    """
    tag = plan.job.tag
    info = tag | (model.JOB_BAD_MODE << 8) | (1 << 13)
    case.write(REG_JOB_ID, tag)
    line = Timeline(case)
    doorbell = line.doorbell()
    push = doorbell + model.TAKE_LAT + model.CHECK_LAT

    def status(access):
        return case.status_value(queue=0, busy=int(access <= push), results=int(access > push), muted=True,
                                 owed=0)[0]

    status_mask = case.status_value(queue=0, busy=0, results=0, muted=True, owed=0)[1]
    line.read(REG_STATUS, status, status_mask)
    line.idle_until(push + offset)
    if probe == "status":
        line.read(REG_STATUS, status, status_mask)
        line.read(REG_STATUS, status, status_mask)
    elif probe == "result":
        line.read(REG_RESULT_INFO, lambda access: info if access > push else 0)
        line.read(REG_RESULT_INFO, lambda access: info if access > push else 0)
    elif probe == "irq":
        line.read(REG_IRQ_STATUS, lambda access: int(access > push), 1)
        line.read(REG_IRQ_STATUS, lambda access: int(access > push), 1)
    else:
        # the slot is locked through the push cycle, and the lock is judged in the first access cycle
        for _ in range(2):
            if line.access() <= push:
                line.refused_read(map_address(slot, 5))
                case.faults |= 1 << FAULT_LOCKED_WRITE
            else:
                line.read(map_address(slot, 5), int(case.tone_maps[slot][5]), table=True)
    assert line.access() > push

    case.job_error(plan, model.JOB_BAD_MODE)
    case.read(REG_IRQ_STATUS, 1, 1)
    case.result_read(tag, model.JOB_BAD_MODE, bank=0, singular=0, overflow=False, weight_sat=0,
                     cycles_doorbell=model.check_fail_time(), cycles_dispatch=0)
    case.clear_irq()
    case.read(REG_RESULT_INFO, 0)


# CASE


def read_timing_case(seed):
    case = Case("apb_read_timing", seed, "c_apb_read_register, c_apb_read_unmapped, c_apb_read_map_locked, "
                "c_apb_read_descriptor, c_apb_read_map, c_apb_read_error_after_wait, c_apb_read_back_to_back, "
                "c_apb_write_after_read, c_apb_read_map_during_job, c_apb_read_count_in_wait, c_apb_read_push_in_wait: "
                "every register class, unmapped addresses, "
                "descriptor words and tone-map entries of free and locked slots read back to back and between "
                "writes, with the engine idle and while a job runs; COUNT_MUTED and PPDU_MUTED read while a "
                "muted PPDU starts every cycle, and STATUS, RESULT_INFO, IRQ_STATUS and a slot lock read "
                "around the result push of failing jobs, each read returning the value of its first access "
                "cycle", [])
    running = case.add_job(0x5A, [2, 1, 1], 40, 256, 16, 0, "iid", ant_mask=0x3F)
    failing = [variant(running, 0xB0 + n, ngroups=0, slot=2) for n in range(7)]
    assert all(model.check_job(plan.job, case.layouts) == model.JOB_BAD_MODE for plan in failing)
    setup(case, [running])
    case.program_tone_map(1, standard_map(case, 256, 8), 256)
    case.program_tone_map(2, standard_map(case, 256, 16), 256)
    spare = next(index for index in range(model.NLAYOUT) if case.layouts[index] is None)

    # idle: each class back to back, then reads between writes
    staged = stage_registers(case, running)
    every_register(case, staged)
    unmapped_reads(case)
    case.read(REG_IRQ_STATUS, 2, 3)
    case.read(REG_FAULT, case.faults)
    line = Timeline(case)
    table_reads(line, case, running, 1)
    words = descriptor_reads(case, running)
    for n in range(4):
        address = DESC_WINDOW_BASE + 128 * spare + 4 * n
        case.write(address, words[n][1])
        case.read(address, words[n][1])
        case.map_write(3, 40 + n, (1 << 11) | (n << 16) | n)
        case.map_read(3, 40 + n)
        case.fw("read_err %x" % UNMAPPED[n])
        case.write(REG_IRQ_ENABLE, 1)

    # idle: the counter stream
    idle_status = case.status_value(queue=0, busy=0, results=0, muted=True, owed=0)

    def idle_extra(line):
        table_reads(line, case, running, 1)
        line.refused_read(UNMAPPED[0])
        line.read(REG_IRQ_ENABLE, 1)
        line.write(REG_IRQ_ENABLE, 1)
        line.read(DESC_WINDOW_BASE + 128 * spare, words[0][1], table=True)

    stream_reads(case, "idle_stream", idle_status, idle_extra, clear_after=True)

    # failing jobs: the push in the wait states of STATUS, RESULT_INFO and IRQ_STATUS reads, and the
    # slot lock ending there
    stage_registers(case, failing[0])
    rounds = [("status", -1), ("status", 0), ("status", 1), ("result", 0), ("irq", 0), ("map", 0), ("map", 1)]
    for plan, (probe, offset) in zip(failing, rounds):
        case.fw("# %s %d cycles from the push" % (probe, offset))
        check_round(case, plan, 2, offset, probe)

    # a job runs: its slot and layouts are locked, the free slot is not
    staged = stage_registers(case, running)
    case.fw("doorbell")
    case.grant(running)
    case.fw("idle 20")
    job_status = case.status_value(queue=0, busy=1, results=0, muted=True)

    def job_extra(line):
        table_reads(line, case, running, 1, locked_slot=0)
        layout = running.job.users[0].layout
        line.write(DESC_WINDOW_BASE + 128 * layout, words[0][1] ^ 1, refused=True)
        line.read(DESC_WINDOW_BASE + 128 * layout, words[0][1], table=True)
        line.write(map_address(0, 9), 0, refused=True)
        line.refused_read(map_address(0, 9))
        line.refused_read(UNMAPPED[-1])
        line.read(REG_JOB_ID, running.job.tag)
        line.write(REG_JOB_ID, running.job.tag)

    stream_reads(case, "job_stream", job_status, job_extra, clear_after=False)
    for index in sorted({user.layout for user in running.job.users}):
        layout_write(case, index, locked=True)
    case.status_fields(queue=0, busy=1, results=0, muted=True)
    case.wait_job(running)

    # idle with the job's bank READY, so its slot is still locked
    assert model.locked_slots(case.table) == {0}
    every_register(case, staged)
    unmapped_reads(case)
    line = Timeline(case)
    table_reads(line, case, running, 1, locked_slot=0)
    case.signal("job_done", "fw")
    commit(case, running, "job_done", "tones_done")
    finish_case(case, "tones_done")
    return case


def cases():
    return {"apb_read_timing": read_timing_case}
