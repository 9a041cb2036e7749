#!/usr/bin/env python3
import argparse
import os
import sys
from dataclasses import dataclass

import numpy as np

import czf_channel as ch
import czf_float as fp
import czf_model as model

# Testbench timing assumed where a case races the two threads to the cycle. `signal` and `wait`
# take no cycle, so a thread released by `wait` issues its next line in the cycle the signal was
# raised, and an APB transfer spends one setup cycle before its access phase. A read returns the
# value of the first cycle of its access phase, however many wait states follow.
APB_SETUP_CYCLES = 1
APB_WRITE_CYCLES = APB_SETUP_CYCLES + 1  # no wait state
APB_READ_CYCLES = APB_WRITE_CYCLES + 1  # a register, an unmapped address or a locked tone-map slot
APB_TABLE_READ_CYCLES = APB_WRITE_CYCLES + 3  # a descriptor entry or an unlocked tone-map slot

REPORT_BASE = 0x12_3400_0000
REPORT_REGION = 0x10_0000
IRQ_MARGIN = 20000
DRAIN = model.TONE_LAT + 4

# REGISTERS
REG_ID = 0x000
REG_VERSION = 0x004
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_IRQ_STATUS = 0x010
REG_IRQ_ENABLE = 0x014
REG_FAULT = 0x018
REG_CSI_MAX_AGE = 0x01C
REG_TONE_SHIFT = 0x020
REG_COUNT_MUTED = 0x024
REG_COUNT_TONE_SAT = 0x028
REG_COUNT_TONE_RANGE = 0x02C
REG_COUNT_SLOT_DELAY = 0x030
REG_COUNT_TXV_REFUSED = 0x034
REG_JOB_MODE = 0x100
REG_JOB_GROUPS = 0x104
REG_JOB_LAMBDA = 0x108
REG_JOB_THRESHOLD = 0x10C
REG_JOB_GAIN = 0x110
REG_JOB_ID = 0x114
REG_DOORBELL = 0x118
REG_JOB_ANT_LIMIT = 0x120
REG_USER_BASE = 0x140
REG_RESULT_INFO = 0x1C0
REG_RESULT_WEIGHT_SAT = 0x1C4
REG_RESULT_CYCLES_DOORBELL = 0x1C8
REG_RESULT_CYCLES_DISPATCH = 0x1CC
REG_RESULT_SLOT_DELAY = 0x1D0
REG_RESULT_POP = 0x1D4
REG_RESULT_LIMITED = 0x1D8
REG_LAYOUT_BASE = 0x200
REG_JOB_ANT_HI = 0x240
REG_JOB_ANT_LIMIT_HI = 0x260
DESC_WINDOW_BASE = 0x1000
DESC_WINDOW_HI_BASE = 0x1400
DESC_WINDOW_WORDS = 32  # words of entry pairs in each window of a layout
TMAP_WINDOW_BASE = 0x10000

ID_VALUE = 0x435A4642
VERSION_VALUE = model.VERSION_VALUE

FAULT_DOORBELL_FULL = 0
FAULT_LOCKED_WRITE = 1
FAULT_APB_DECODE = 2
FAULT_PPDU_MUTED = 4
FAULT_TONE_RANGE = 5
FAULT_TONE_SAT = 6
FAULT_WEIGHT_SAT = 7
FAULT_SLOT_DELAY = 8
FAULT_TXV_REFUSED = 9
FAULT_AXI_ERROR = 10
FAULT_JOB_ERROR = 11
FAULT_SINGULAR = 12
FAULT_BAD_ENTRY = 13

CTRL_ABORT = 1 << 0
CTRL_FLUSH = 1 << 1
CTRL_CANCEL_COMMIT = 1 << 2

MODE_LIMIT_BIT = 15

RESP_SLVERR = 2
RESP_DECERR = 3


@dataclass
class Plan:
    job: model.Job
    result: model.JobResult
    bank: int = None


def hex_lanes(values):
    """(n, lanes, 2) I/Q to 8 hex digits a lane, lane 0 in the low bits: 64 digits for the eight input
    lanes, 128 for the 16 output antennas."""
    values = np.asarray(values, dtype=np.int64)
    raw = (values & 0xFFFF).astype("<u2").reshape(len(values), -1)
    data = raw.view(np.uint8)
    return [row[::-1].tobytes().hex() for row in data]


def job_cycles(job, skipped=0):
    """Doorbell to irq of the job by the formula, on the job's frame."""
    return model.job_time(job.k, job.ngroups, skipped, frame=job.frame)


def dispatch_cycles(job, skipped=0):
    return model.dispatch_time(job.k, job.ngroups, skipped, frame=job.frame)


def register_limit(p):
    """Address of JOB_ANT_LIMIT of physical antenna p."""
    return REG_JOB_ANT_LIMIT + 4 * p if p < 8 else REG_JOB_ANT_LIMIT_HI + 4 * (p - 8)


def descriptor_address(layout, j):
    """Address of the word that holds entries 2j and 2j + 1 of a layout, j of 0 to 63."""
    assert 0 <= j < 2 * DESC_WINDOW_WORDS
    if j < DESC_WINDOW_WORDS:
        return DESC_WINDOW_BASE + 128 * layout + 4 * j
    return DESC_WINDOW_HI_BASE + 128 * layout + 4 * (j - DESC_WINDOW_WORDS)


# LIMIT STEP
# The step of section Power limits written again from the specification, to check the model's
# limited groups and m, and the bounds that every stored word of a limited job must meet.

LIMIT_EPSILON = 2.0 ** -12
Q11_ONE = 2.0 ** 11


def limit_step(job, detail):
    """m, r, the limited groups and the rows whose step values fell below the float range.

    r is (groups, F) by active row, +0 past Nt.
    """
    groups = detail.scale.shape[0]
    re, im = detail.w
    rows_count = re.shape[-2]
    active = np.arange(rows_count) < job.nt
    used = np.arange(model.NSTREAM) < job.k
    rr, _ = fp.mul(re, re)
    ii, _ = fp.mul(im, im)
    power, _ = fp.add(rr, ii)
    q, _ = fp.mul(detail.scale, detail.scale)
    terms, _ = fp.mul(power, q[:, None, :])
    terms = np.where(used, terms, 0)
    rows, _ = fp.sum8(terms)
    limits = np.zeros(rows_count, dtype=np.int64)
    for a, p in enumerate(model.active_antennas(job.ant_mask)):
        limits[a] = job.ant_limit[p]
    reciprocal, _ = fp.recip(np.where(active, limits, fp.FP_ONE))
    r, _ = fp.mul(rows, reciprocal[None, :])
    r = np.where(active, r, 0)

    # a product of non-zero operands that gives +0; sums of values that are +0 or positive cannot
    flushed = ((re != 0) & (rr == 0)) | ((im != 0) & (ii == 0))
    flushed |= ((power != 0) & (q[:, None, :] != 0) & (terms == 0))
    flushed = (flushed & used).any(axis=-1)
    flushed |= ((detail.scale != 0) & (q == 0) & used).any(axis=-1)[:, None]
    flushed |= (rows != 0) & (r == 0)

    # positive floats order as their encodings
    m = r.max(axis=-1)
    limited = np.full(groups, job.limit) & (m > fp.FP_ONE)
    return m, r, limited, flushed & active


def row_powers(q11):
    """P(a) of each row of Q1.11 words (..., antennas, 8 columns, 2)."""
    parts = np.asarray(q11, dtype=np.float64) / Q11_ONE
    return (parts ** 2).sum(axis=(-1, -2))


def row_bound(limit, k, interpolated=False):
    """Largest sqrt(P(a)) of section Power limits for a limit as a float value."""
    rounding = np.sqrt(2 * k) * (2.0 ** -11 if interpolated else 2.0 ** -12)
    return np.sqrt(limit * (1 + LIMIT_EPSILON)) + rounding


def check_limit_step(job, result):
    """The model's limited groups, m and count against limit_step, and every word of a limited job
    against the bounds on stored words."""
    detail = result.detail
    if not job.limit:
        assert result.limited == 0 and not detail.limited.any()
        return
    m, r, limited, flushed = limit_step(job, detail)
    assert (np.asarray(detail.limited) == limited).all(), "limited groups differ from the specification's step"
    assert (np.asarray(detail.m) == m).all(), "m differs from the specification's step"
    assert result.limited == int(limited.sum())
    if result.overflow:
        return
    k = job.k
    powers = row_powers(detail.q11)
    parts = np.abs(detail.q11)
    for a, p in enumerate(model.active_antennas(job.ant_mask)):
        value = fp.to_float(job.ant_limit[p])
        held = ~flushed[:, a]
        assert (np.sqrt(powers[held, a]) <= row_bound(value, k)).all(), "row %d above its bound" % a
        # the row that gives m keeps its power in a limited group, unless a part saturated
        giving = held & limited & (r[:, a] == m) & ~((parts[:, a] >= 2047).any(axis=(-1, -2)))
        low = np.sqrt(value * (1 - LIMIT_EPSILON)) - np.sqrt(2 * k) * 2.0 ** -12
        assert (np.sqrt(powers[giving, a]) >= low).all(), "row %d below its limit in a limited group" % a


class Case:
    def __init__(self, name, seed, description, findings, use_cases=()):
        self.name = name
        self.seed = seed
        self.description = description
        self.findings = findings
        self.use_cases = list(use_cases)
        self.rng = np.random.default_rng(seed)
        self.firmware = []
        self.tones = []
        self.expect = []
        self.memory = model.Memory()
        self.memory_options = []
        self.table = model.BankTable()
        self.tone_maps = [None] * model.NSLOT
        self.layouts = [None] * model.NLAYOUT
        self.layout_keys = {}
        self.regions = 0
        self.counts = model.ToneCounts()
        self.faults = 0
        self.weight_lines = []
        self.tone_cycle = 0
        self.in_flight = []  # (response cycle, line, txv, expected code, user count)
        self.tsf_now = 0  # TSF seen by TX-vector checks, in the same units as the jobs' TSF
        self.reset_window = None  # (first, last) cycle of the block in reset, tone-thread cycles
        self.reset_windows = []
        self.muted_from = None  # first tone cycle muted by a reset in the current PPDU
        self.staged_limits = [fp.FP_ONE] * model.NANT  # JOB_ANT_LIMIT as firmware last wrote them
        self.staged_ant_hi = 0  # JOB_ANT_HI as firmware last wrote it

    # FIRMWARE THREAD

    def fw(self, line):
        self.firmware.append(line)

    def write(self, address, data):
        self.fw("write %x %x" % (address, data))

    def read(self, address, expect, mask=0xFFFFFFFF):
        self.fw("read %x %x %x" % (address, expect & mask, mask))

    def preamble(self):
        self.read(REG_ID, ID_VALUE)
        self.read(REG_VERSION, VERSION_VALUE)
        self.write(REG_IRQ_ENABLE, 1)

    def layout_index(self, layout):
        key = (tuple(layout.entries()), layout.header_bits, layout.group_bits, layout.snr_pos, layout.snr_mode)
        if key not in self.layout_keys:
            index = len(self.layout_keys)
            assert index < model.NLAYOUT, "too many layouts in one case"
            self.layout_keys[key] = index
            self.layouts[index] = model.LayoutRegs(layout.entries(), layout.header_bits, layout.group_bits,
                                                   layout.snr_pos, layout.snr_mode)
        return self.layout_keys[key]

    def program_layouts(self, layouts=None, registers_only=False):
        self.fw("# descriptor layouts")
        layouts = self.layouts if layouts is None else layouts
        for index, regs in enumerate(layouts):
            if regs is None:
                continue
            base = REG_LAYOUT_BASE + 8 * index
            self.write(base, regs.cfg_word)
            self.write(base + 4, regs.group_word)
            if registers_only:
                continue
            entries = regs.entries + [0] * (len(regs.entries) % 2)
            for j in range(len(entries) // 2):
                self.write(descriptor_address(index, j), entries[2 * j] | (entries[2 * j + 1] << 16))

    def program_tone_map(self, slot, entries, nfft):
        self.fw("# tone map slot %d" % slot)
        # the slot is RAM, so entries past nfft keep what was written there before
        full = np.zeros(model.NTONE, dtype=np.int64)
        if self.tone_maps[slot] is not None:
            full[:] = self.tone_maps[slot]
        written = np.asarray(entries[:nfft], dtype=np.int64)
        full[:nfft] = model.tmap_stored(written)
        self.tone_maps[slot] = full
        for tone in range(nfft):
            self.write(TMAP_WINDOW_BASE + 0x4000 * slot + 4 * tone, int(written[tone]))

    def status(self, muted=None, idle=False):
        """STATUS with the bank and pending fields, and optionally the muted and queue fields."""
        expect = ((self.table.state[0] << 8) | (self.table.state[1] << 10) | (self.table.active << 12)
                  | (len(self.table.pending) << 13))
        mask = (3 << 8) | (3 << 10) | (1 << 12) | (3 << 13) | (1 << 16)
        if muted is not None:
            expect |= int(muted) << 15
            mask |= 1 << 15
        if idle:
            mask |= 0xF
        self.read(REG_STATUS, expect, mask)

    def counters(self):
        self.read(REG_COUNT_MUTED, self.table.muted_count)
        self.read(REG_COUNT_TONE_SAT, self.counts.saturated)
        self.read(REG_COUNT_TONE_RANGE, self.counts.range_errors)
        self.read(REG_COUNT_SLOT_DELAY, 0)
        self.read(REG_COUNT_TXV_REFUSED, self.table.refused_count)
        faults = self.faults
        faults |= (self.table.muted_count > 0) << FAULT_PPDU_MUTED
        faults |= (self.counts.range_errors > 0) << FAULT_TONE_RANGE
        faults |= (self.counts.saturated > 0) << FAULT_TONE_SAT
        faults |= (self.table.refused_count > 0) << FAULT_TXV_REFUSED
        self.read(REG_FAULT, faults)

    def map_write(self, slot, tone, value, locked=False):
        """One tone-map entry by APB. A locked slot refuses it and keeps its entry."""
        address = TMAP_WINDOW_BASE + 0x4000 * slot + 4 * tone
        if locked:
            self.fw("write_err %x %x" % (address, value))
            self.faults |= 1 << FAULT_LOCKED_WRITE
            return
        self.write(address, value)
        if self.tone_maps[slot] is None:
            self.tone_maps[slot] = np.zeros(model.NTONE, dtype=np.int64)
        self.tone_maps[slot][tone] = model.tmap_stored(value)

    def map_read(self, slot, tone, locked=False):
        address = TMAP_WINDOW_BASE + 0x4000 * slot + 4 * tone
        if locked:
            self.fw("read_err %x" % address)
            self.faults |= 1 << FAULT_LOCKED_WRITE
            return
        self.read(address, int(self.tone_maps[slot][tone]))

    def set_tone_shift(self, shift):
        self.write(REG_TONE_SHIFT, shift)
        self.read(REG_TONE_SHIFT, shift)
        self.table.tone_shift = shift

    # JOBS

    def add_job(self, tag, ncs, ngroups, nfft, ng, slot, channel="iid", lam=0.0, frobenius=False,
                gain=1.0, threshold=2.0 ** -20, ant_mask=0xFF, su=False, addresses=None, identical=None,
                record=True, mmse=False, snr_codes=None, layouts=None, limit=False, ant_limit=None,
                channel_rng=None):
        """Channel, reports in memory and the model's result for one job.

        ant_mask takes any 16-bit mask. limit sets the job's limit bit, and ant_limit gives the
        JOB_ANT_LIMIT encodings by physical antenna, 16 of them or 8 for antennas 0 to 7 (1.0 each
        when left out). The words of a limited job are also held to the
        bounds of section Power limits.

        mmse sets the job's MMSE bit, and lam is then its scale. layouts: a ch.Layout for each user in
        place of the default ones. snr_codes: for each user, None or the codes written into its header
        at its layout's SNR position (one code, or a list of one a stream). An MMSE job given neither
        takes the default layouts with SNR fields and codes drawn over 0 to 40 dB. channel_rng: the
        generator of the channel, in place of the case's, for a case that means one fixed channel.
        """
        nt = bin(ant_mask).count("1")
        users = []
        vs = []
        draw = self.rng if channel_rng is None else channel_rng
        for u, nc in enumerate(ncs):
            if channel == "iid":
                v = ch.steering(ch.rayleigh(draw, ngroups, nc, nt), nc)
            elif channel == "correlated":
                v = ch.steering(ch.correlated(draw, ngroups, nc, nt), nc)
            else:
                v = ch.random_unitary(draw, ngroups, nt, nc)
            vs.append(v)
        if identical is not None:
            for group, first, second in ([identical] if isinstance(identical, tuple) else identical):
                vs[second][group] = vs[first][group]

        if mmse and layouts is None:
            layouts = [self.default_snr_layout(nt, nc, u) for u, nc in enumerate(ncs)]
        if mmse and snr_codes is None:
            snr_codes = [self.draw_snr_codes(layout, nc) for layout, nc in zip(layouts, ncs)]

        for u, nc in enumerate(ncs):
            layout = self.default_layout(nt, nc, u) if layouts is None else layouts[u]
            codebook = self.layout_codebook(layout)
            phi, psi = ch.decompose(vs[u])
            phi_code, psi_code = ch.quantise(phi, psi, codebook)
            extra = int(self.rng.integers(0, 17))
            codes = None if snr_codes is None else snr_codes[u]
            data = ch.pack_report(self.rng, layout, phi_code, psi_code, extra, snr_codes=codes)
            if addresses is None:
                address = REPORT_BASE + self.regions * REPORT_REGION + int(self.rng.integers(0, 4096))
            else:
                address = addresses[u]
            self.regions += 1
            self.memory.write(address, data)
            users.append(model.UserCfg(address, len(data), self.layout_index(layout), nc))

        job = model.Job(tag, ant_mask, users, ngroups, model.NFFT_CODES[nfft], model.NG_CODES[ng], slot,
                        su, frobenius, int(fp.from_float(lam)), int(fp.from_float(threshold)),
                        int(fp.from_float(gain)), mmse=mmse, limit=limit,
                        ant_limit=[fp.FP_ONE] * model.NANT if ant_limit is None else list(ant_limit))
        result = model.run_job(job, self.layouts, self.memory)
        assert result.status == model.JOB_OK and result.complete
        check_limit_step(job, result)
        for group in range(ngroups if record else 0):
            self.weight_lines.append("%02x %03x %s" % (tag, group, model.word_hex(result.words[group])))
        return Plan(job, result)

    def default_layout(self, nt, nc, user):
        """Two layouts a shape: alternate users differ in codebook, header, skip fields and padding."""
        if user % 2 == 0:
            return ch.make_layout(nt, nc, ch.CODEBOOKS[1], header_bits=40 + 8 * nc,
                                  skip_after=[4] * min(nc, 2), pad_bits=3)
        return ch.make_layout(nt, nc, ch.CODEBOOKS[0], header_bits=8 * nc, skip_before=[4])

    def default_snr_layout(self, nt, nc, user):
        """The default layout of the user with codes in its header: one a stream after the first 40 bits
        of the even users' header, one for the user at the end of the odd users' header."""
        layout = self.default_layout(nt, nc, user)
        if user % 2 == 0:
            layout.snr_pos, layout.snr_mode = 40, ch.SNR_STREAM
        else:
            layout.snr_pos, layout.snr_mode = 8 * (nc - 1), ch.SNR_USER
        return layout

    def draw_snr_codes(self, layout, nc, low_db=0.0, high_db=40.0):
        """Codes of a layout's SNR mode, uniform over the codes from low_db to high_db."""
        count = {ch.SNR_USER: 1, ch.SNR_STREAM: nc}[layout.snr_mode]
        low, high = ch.snr_code(low_db), ch.snr_code(high_db)
        return [int(c) for c in self.rng.integers(low, high + 1, size=count)]

    @staticmethod
    def layout_codebook(layout):
        b_phi = next((f.width for f in layout.fields if f.kind == ch.FIELD_PHI), 9)
        b_psi = next((f.width for f in layout.fields if f.kind == ch.FIELD_PSI), 7)
        return b_psi, b_phi

    def stage(self, plan, limits=True):
        """Staging registers and user words of the plan's job. limits=False writes no JOB_ANT_LIMIT, so
        the job takes the limits that the block holds, which must be the job's own."""
        job = plan.job
        self.fw("# stage job %d" % job.tag)
        self.write(REG_JOB_MODE, job.mode_word | (int(job.limit) << MODE_LIMIT_BIT))
        self.stage_ant_hi(job)
        self.write(REG_JOB_GROUPS, job.ngroups)
        self.write(REG_JOB_LAMBDA, job.lam)
        self.write(REG_JOB_THRESHOLD, job.threshold)
        self.write(REG_JOB_GAIN, job.gain)
        self.write(REG_JOB_ID, job.tag)
        for u, user in enumerate(job.users):
            base = REG_USER_BASE + 16 * u
            self.write(base, user.address & 0xFFFFFFFF)
            self.write(base + 4, user.address >> 32)
            self.write(base + 8, user.length)
            self.write(base + 12, user.layout | ((user.nc - 1) << 4))
        if limits:
            self.stage_limits(job)
        else:
            assert self.staged_limits == list(job.ant_limit), "the held limits are not the job's"

    def stage_ant_hi(self, job):
        """JOB_ANT_HI when the job's antennas 8 to 15 differ from what was last written, so that
        firmware of jobs on antennas 0 to 7 stays that of release 1.4."""
        if job.ant_hi_word != self.staged_ant_hi:
            self.write(REG_JOB_ANT_HI, job.ant_hi_word)
            self.staged_ant_hi = job.ant_hi_word

    def stage_limits(self, job):
        """JOB_ANT_LIMIT of antennas 0 to 7 and of the masked antennas 8 to 15 for a limited job, and
        any other only when it differs from the staged one."""
        for p, value in enumerate(job.ant_limit):
            named = p < 8 or (job.ant_mask >> p) & 1
            if (job.limit and named) or value != self.staged_limits[p]:
                self.write(register_limit(p), value)
                self.staged_limits[p] = value

    def grant(self, plan):
        plan.bank = self.table.grant()

    def finish(self, plan):
        self.table.finish(plan.bank, plan.job, plan.result)
        result = plan.result
        self.faults |= (result.weight_sat > 0) << FAULT_WEIGHT_SAT
        self.faults |= (result.singular > 0) << FAULT_SINGULAR

    def timeout(self, plan):
        return job_cycles(plan.job) + IRQ_MARGIN

    def wait_job(self, plan, formula=True, last_doorbell=True, extra_timeout=0):
        """Wait for the job's interrupt, check its result and pop it.

        formula: the job's doorbell found the engine idle and the shadow grantable. last_doorbell: no
        doorbell followed it, so the testbench's own count from the doorbell applies too.
        """
        job = plan.job
        result = plan.result
        self.fw("wait_irq %d" % (self.timeout(plan) + extra_timeout))
        self.finish(plan)
        cycles = job_cycles(job)
        if formula and last_doorbell:
            self.fw("expect_job_cycles %d" % cycles)
        self.read(REG_IRQ_STATUS, 1, 1)
        self.read(REG_RESULT_INFO, model.result_info(job, result))
        self.read(REG_RESULT_WEIGHT_SAT, result.weight_sat)
        if formula:
            self.read(REG_RESULT_CYCLES_DOORBELL, cycles)
        self.read(REG_RESULT_CYCLES_DISPATCH, dispatch_cycles(job))
        self.read(REG_RESULT_SLOT_DELAY, 0)
        self.read(REG_RESULT_LIMITED, result.limited)
        self.write(REG_IRQ_STATUS, 1)
        self.read(REG_IRQ_STATUS, 0, 1)
        self.write(REG_RESULT_POP, 0)
        self.read(REG_RESULT_INFO, 0)

    def run_job(self, plan):
        self.stage(plan)
        self.fw("doorbell")
        self.grant(plan)
        self.wait_job(plan)

    # RESULTS AND ERRORS

    def result_read(self, tag, status, bank=0, singular=0, overflow=False, weight_sat=0,
                    cycles_doorbell=None, cycles_dispatch=None, slot_delay=0, pop=True, limited=0):
        """Check the head of the result FIFO. None leaves a field unchecked."""
        info = (tag | (status << 8) | ((bank or 0) << 12) | (1 << 13) | (int(bool(overflow)) << 14)
                | ((singular or 0) << 16))
        mask = 0xFFFFFFFF
        if bank is None:
            mask &= ~(1 << 12)
        if overflow is None:
            mask &= ~(1 << 14)
        if singular is None:
            mask &= ~(0x7FF << 16)
        self.read(REG_RESULT_INFO, info, mask)
        if weight_sat is not None:
            self.read(REG_RESULT_WEIGHT_SAT, weight_sat)
        if cycles_doorbell is not None:
            self.read(REG_RESULT_CYCLES_DOORBELL, cycles_doorbell)
        if cycles_dispatch is not None:
            self.read(REG_RESULT_CYCLES_DISPATCH, cycles_dispatch)
        if slot_delay is not None:
            self.read(REG_RESULT_SLOT_DELAY, slot_delay)
        if limited is not None:
            self.read(REG_RESULT_LIMITED, limited)
        if pop:
            self.write(REG_RESULT_POP, 0)

    def plan_result(self, plan, pop=True, **fields):
        """The model's result of a completed job."""
        job = plan.job
        result = plan.result
        fields.setdefault("cycles_dispatch", dispatch_cycles(job))
        fields.setdefault("limited", result.limited)
        self.result_read(job.tag, model.JOB_OK, plan.bank, result.singular, result.overflow,
                         result.weight_sat, pop=pop, **fields)

    def clear_irq(self):
        self.write(REG_IRQ_STATUS, 1)
        self.read(REG_IRQ_STATUS, 0, 1)

    def job_error(self, plan, status):
        """A job that ends with an error status: its shadow, if granted, returns to EMPTY."""
        if plan.bank is not None:
            self.table.finish(plan.bank, plan.job, model.JobResult(status))
        self.faults |= 1 << FAULT_JOB_ERROR
        if status == model.JOB_AXI_ERROR:
            self.faults |= 1 << FAULT_AXI_ERROR

    def error_result(self, plan, status, timeout, cycles=None, **fields):
        """Wait for a job that ends with an error status, check its result and pop it.

        cycles: the exact count from the doorbell to irq, when the case knows it. fields go to
        result_read.
        """
        self.fw("wait_irq %d" % timeout)
        if cycles is not None:
            self.fw("expect_job_cycles %d" % cycles)
            fields.setdefault("cycles_doorbell", cycles)
        self.job_error(plan, status)
        self.read(REG_IRQ_STATUS, 1, 1)
        self.result_read(plan.job.tag, status, **fields)
        self.clear_irq()
        self.read(REG_RESULT_INFO, 0)

    def slot_result(self, plan, skipped=True, formula=True):
        """Check a completed job by the number of group slots that the block reports as skipped.

        skipped: at least one slot was skipped, so the fault bit must be set. formula: the job's
        doorbell found the engine idle and the shadow grantable. The slot counter and fault bit are
        cleared afterwards.
        """
        job = plan.job
        cycles = job_cycles(job)
        self.finish(plan)
        self.read(REG_IRQ_STATUS, 1, 1)
        self.read(REG_RESULT_SLOT_DELAY, 0, 0)
        if formula:
            self.fw("expect_job_cycles_slots %d %d%s" % (cycles, job.period, "" if skipped else " 0"))
            self.fw("read_slots %x %x %d" % (REG_RESULT_CYCLES_DOORBELL, cycles, job.period))
        self.fw("read_slots %x %x %d" % (REG_RESULT_CYCLES_DISPATCH, dispatch_cycles(job), job.period))
        self.fw("read_slots %x 0 1" % REG_COUNT_SLOT_DELAY)
        if skipped:
            self.read(REG_FAULT, 1 << FAULT_SLOT_DELAY, 1 << FAULT_SLOT_DELAY)
        else:
            self.fw("read_slot_flag %x %x" % (REG_FAULT, 1 << FAULT_SLOT_DELAY))
        self.plan_result(plan, cycles_dispatch=None, slot_delay=None)
        self.clear_irq()
        self.read(REG_RESULT_INFO, 0)
        self.write(REG_COUNT_SLOT_DELAY, 0)
        self.write(REG_FAULT, 1 << FAULT_SLOT_DELAY)
        self.faults &= ~(1 << FAULT_SLOT_DELAY)

    def failed_check(self, plan, status):
        """Doorbell a job that fails a dispatch check on an idle engine, and check its result."""
        assert model.check_job(plan.job, self.layouts, self.tsf_now, self.table.csi_max_age) == status
        self.stage(plan)
        self.fw("doorbell")
        self.error_result(plan, status, model.check_fail_time(), model.check_fail_time(), cycles_dispatch=0)

    def status_fields(self, queue=None, busy=None, results=None, banks=True, pending=True, muted=None,
                      owed=None):
        """STATUS, with each field given checked. pending=False while the tone thread may be queueing."""
        self.read(REG_STATUS, *self.status_value(queue, busy, results, banks, pending, muted, owed))

    def status_value(self, queue=None, busy=None, results=None, banks=True, pending=True, muted=None,
                     owed=None):
        """STATUS as the model has it now, as (value, mask)."""
        expect = 0
        mask = 0
        fields = [(queue, 0, 7), (busy, 3, 1), (results, 4, 7), (muted, 15, 1), (owed, 16, 1)]
        if banks:
            fields += [(self.table.state[0], 8, 3), (self.table.state[1], 10, 3), (self.table.active, 12, 1)]
        if pending:
            fields.append((len(self.table.pending), 13, 3))
        for value, shift, width in fields:
            if value is not None:
                expect |= int(value) << shift
                mask |= width << shift
        return expect, mask

    def set_csi_max_age(self, age):
        self.write(REG_CSI_MAX_AGE, age)
        self.read(REG_CSI_MAX_AGE, age)
        self.table.csi_max_age = age

    def error_beat(self, plan, user, bit, resp):
        """Make the beat that holds report bit `bit` of `user` answer with RRESP = resp.

        Returns the first group that needs the beat.
        """
        cfg = plan.job.users[user]
        layout = self.layouts[cfg.layout]
        beat = (cfg.address + bit // 8) & ~15
        self.memory_options.append("error %x %x" % (beat, resp))
        first_bit = 8 * (beat - cfg.address)
        return max(0, (first_bit - layout.header_bits) // layout.group_bits)

    # TONE THREAD
    # Cycles are counted from the last `wait`, and a TX vector takes effect in its response cycle.

    def tone_line(self, line):
        self.tones.append(line)

    def signal(self, name, thread):
        (self.fw if thread == "fw" else self.tone_line)("signal %s" % name)

    def wait(self, name, thread, reset=False):
        """A wait. reset: the block is reset while the tone thread waits, after every vector settled."""
        if thread == "fw":
            self.fw("wait %s" % name)
            return
        assert self.reset_window is None, "a reset must fall in the tone lines before the wait"
        self.resolve(lambda response: True)
        if reset:
            self.reset_model()
        self.tone_line("wait %s" % name)
        self.tone_cycle = 0
        self.reset_windows = []
        self.muted_from = None

    def occupy(self, cycles, commit=False, after_take=None):
        """Advance the tone thread, committing at its first cycle when asked.

        after_take: called between the commit and the vectors answered in the same cycle, the place of
        a CANCEL_COMMIT in that cycle.
        """
        start = self.tone_cycle
        self.pass_reset(start + 1)
        self.resolve(lambda response: response < start)
        cfg = None
        if commit:
            assert not self.in_reset(start), "PPDU start while the block is in reset"
            # a vector answered in the PPDU-start cycle is checked before the commit, queued after it
            coincident = [v for v in self.in_flight if v[0] == start]
            self.in_flight = [v for v in self.in_flight if v[0] != start]
            decided = [(v, self.table.check(v[2], self.tsf_now)) for v in coincident]
            cfg = self.table.commit()
            self.muted_from = None
            if after_take is not None:
                after_take()
            for v, code in decided:
                self.settle(v, code)
        self.pass_reset(start + cycles)
        self.resolve(lambda response: response < start + cycles)
        self.tone_cycle += cycles
        return cfg

    def resolve(self, due):
        ready = [v for v in self.in_flight if due(v[0])]
        self.in_flight = [v for v in self.in_flight if not due(v[0])]
        for v in sorted(ready, key=lambda v: v[0]):
            self.settle(v, self.table.check(v[2], self.tsf_now))

    def settle(self, vector, code):
        response, line, txv, expect_code, count = vector
        assert expect_code is None or code == expect_code, "%s: vector %s expected code %d, model gives %d" % (
            self.name, txv, expect_code, code)
        if code == model.TXV_OK:
            self.table.pending.append(txv)
        else:
            self.table.refused_count += 1
        self.tones[line] = "txv %x %x %04x %x %06x %06x %x %x" % (
            txv.bank, txv.nfft_code, txv.ant_mask, count, txv.user_field(), txv.nss_field(),
            int(code == model.TXV_OK), code)

    def drop(self, vector):
        """A vector that a reset takes away: the testbench expects no response, whatever the code."""
        response, line, txv, expect_code, count = vector
        code = model.TXV_EMPTY if expect_code is None else expect_code
        self.tones[line] = "txv %x %x %04x %x %06x %06x %x %x" % (
            txv.bank, txv.nfft_code, txv.ant_mask, count, txv.user_field(), txv.nss_field(),
            int(code == model.TXV_OK), code)

    def idle(self, cycles):
        if cycles > 0:
            self.tone_line("idle %d" % cycles)
            self.occupy(cycles)

    def txv(self, txv, expect_code):
        vector = (self.tone_cycle + model.TXV_LAT, len(self.tones), txv, expect_code, txv.user_count)
        self.tone_line("txv")
        if any(first - model.TXV_LAT <= self.tone_cycle <= last for first, last in self.reset_windows):
            self.drop(vector)
        else:
            self.in_flight.append(vector)

    def full_txv(self, plan, bank=None):
        job = plan.job
        return model.TxVector(plan.bank if bank is None else bank, job.nfft_code, job.ant_mask,
                              list(range(len(job.users))), [u.nc for u in job.users])

    # RESET
    # The firmware holds rst_n low from cycle r for N cycles. The block is then in reset from r + 2 to
    # r + N + 1, tones presented from r + 2 - L on are lost, and the first tone out of reset is muted.

    def reset_model(self):
        self.table.reset()
        self.staged_limits = [fp.FP_ONE] * model.NANT
        self.staged_ant_hi = 0
        self.counts = model.ToneCounts()
        self.faults = 0

    def schedule_reset(self, low_cycle, length):
        """Reset at a tone-thread cycle, with rst_n low from `low_cycle` for `length` cycles."""
        assert self.reset_window is None
        window = (low_cycle + model.RESET_LAG, low_cycle + length + model.RESET_LAG - 1)
        self.reset_window = window
        self.reset_windows.append(window)

    def in_reset(self, cycle):
        return any(first <= cycle <= last for first, last in self.reset_windows)

    def pass_reset(self, upto):
        """Apply the scheduled reset once the tone thread reaches its first cycle in reset."""
        if self.reset_window is None or self.reset_window[0] >= upto:
            return
        first, last = self.reset_window
        self.resolve(lambda response: response < first)
        dropped = [v for v in self.in_flight if v[0] - model.TXV_LAT <= last]
        self.in_flight = [v for v in self.in_flight if v[0] - model.TXV_LAT > last]
        for vector in dropped:
            self.drop(vector)
        self.reset_model()
        self.reset_window = None
        self.muted_from = last + 1

    def reset_from_tones(self, name, delay, length):
        """Tone-thread action: signal the firmware, which resets the block `delay` cycles later."""
        def action():
            self.tone_line("signal %s" % name)
            self.schedule_reset(self.tone_cycle + delay, length)
        return action

    # PPDUS

    def ppdu(self, symbols, txv_at=None, on_commit=None, events=None, after_take=None):
        """One PPDU from (tone indices, lanes) symbols. txv_at = (symbol, tone, txv, code).

        events: {(symbol, tone): [action, ...]}, each action a function called before that tone's
        line, so a TX vector or a signal it adds falls in the cycle of that tone.
        """
        events = {key: list(actions) for key, actions in (events or {}).items()}
        if txv_at is not None:
            events.setdefault(txv_at[:2], []).insert(0, lambda: self.txv(txv_at[2], txv_at[3]))
        for action in events.get((0, 0), []):
            action()
        cfg = self.occupy(1, commit=True, after_take=after_take)
        if on_commit is not None:
            on_commit()
        words = None if cfg.muted else self.table.words[cfg.bank]
        tone_map = None if cfg.muted else self.tone_maps[cfg.slot]
        for number, (index, lanes) in enumerate(symbols):
            live = cfg if self.muted_from is None else model.MUTED
            out = model.precode(live, words, tone_map, index, lanes, self.counts)
            inputs = hex_lanes(lanes)
            outputs = hex_lanes(out)
            muted = hex_lanes(np.zeros((1, model.NANT, 2), dtype=np.int64))[0]
            count = len(index)
            for n in range(count):
                first = number == 0 and n == 0
                if not first:
                    for action in events.get((number, n), []):
                        action()
                    self.occupy(1)
                cycle = self.tone_cycle - 1
                user = model.tuser(int(index[n]), n == 0, first)
                last = int(n == count - 1)
                data = muted if self.muted_from is not None and cycle >= self.muted_from else outputs[n]
                self.tone_line("tone %s %04x %x" % (inputs[n], user, last))
                self.expect.append("%s %04x %x" % (data, user, last))
        return cfg

    def probe_symbols(self, nfft, lanes_used, shift):
        symbols = []
        for lane in lanes_used:
            data = np.zeros((nfft, 8, 2), dtype=np.int64)
            data[:, lane, 0] = 1 << shift
            symbols.append((np.arange(nfft), data))
        return symbols

    def random_symbols(self, nfft, count, amplitude=8192, extra_tones=()):
        symbols = []
        for _ in range(count):
            index = np.concatenate([np.arange(nfft), np.asarray(extra_tones, dtype=np.int64)])
            data = self.rng.integers(-amplitude, amplitude + 1, size=(len(index), 8, 2))
            symbols.append((index, data))
        return symbols

    def ppdu_gap(self):
        self.idle(64)

    # OUTPUT

    def write_files(self, folder):
        self.resolve(lambda response: True)
        assert not self.tones or not self.tones[-1].startswith("txv")
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, "memory.txt"), "w") as out:
            for line in self.memory_options:
                out.write(line + "\n")
            for line in self.memory.lines():
                out.write(line + "\n")
        with open(os.path.join(folder, "firmware.txt"), "w") as out:
            out.write("\n".join(self.firmware) + "\n")
        with open(os.path.join(folder, "tones.txt"), "w") as out:
            out.write("\n".join(self.tones) + "\n")
        with open(os.path.join(folder, "expect.txt"), "w") as out:
            out.write("\n".join(self.expect) + ("\n" if self.expect else ""))
        with open(os.path.join(folder, "weights.txt"), "w") as out:
            out.write("# job group word\n")
            out.write("\n".join(self.weight_lines) + ("\n" if self.weight_lines else ""))
        with open(os.path.join(folder, "case.txt"), "w") as out:
            out.write("name %s\n" % self.name)
            out.write("seed %d\n" % self.seed)
            out.write("description %s\n" % self.description)
            out.write("findings %s\n" % (" ".join(str(f) for f in self.findings) or "none"))
            if self.use_cases:
                out.write("use_cases %s\n" % " ".join(str(u) for u in self.use_cases))


# TONE MAPS


def tone_map(nfft, ngroups, rng, unoccupied=(), beyond=()):
    """Groups spread evenly over the tones, with unoccupied tones and tones past Ngroups."""
    entries = np.zeros(model.NTONE, dtype=np.int64)
    groups = np.arange(nfft) * ngroups // nfft
    entries[:nfft] = (1 << 11) | groups
    for tone in unoccupied:
        entries[tone] = int(rng.integers(0, 1024))
    for tone in beyond:
        entries[tone] = (1 << 11) | int(rng.integers(ngroups, 1024))
    return entries


def standard_map(case, nfft, ngroups):
    guard = [nfft // 2 - 1, nfft // 2, nfft // 2 + 1]
    beyond = [nfft // 2 + 5] if ngroups < 1024 else []
    return tone_map(nfft, ngroups, case.rng, unoccupied=[0] + guard, beyond=beyond)


# Kinds of interpolated map: no alpha, alpha from the tone's place between its group and the next
# (as firmware computes it for an even spread), alpha on every tone, alpha on about half the tones
ALPHA_KINDS = ("plain", "positional", "random", "partial")


def set_alpha(entries, nfft, alpha):
    """The map with alpha in bits 23:16 of its first nfft entries, zeroed tones included.

    alpha is one fraction for every tone or an array of nfft.
    """
    entries = np.array(entries, dtype=np.int64)
    entries[:nfft] = (entries[:nfft] & ~(model.ALPHA_MASK << model.TMAP_ALPHA_LSB)) | (
        np.asarray(alpha, dtype=np.int64) << model.TMAP_ALPHA_LSB)
    return entries


def with_alpha(entries, nfft, ngroups, rng, kind):
    """The map with alpha of the given kind on its first nfft entries."""
    tones = np.arange(nfft)
    if kind == "positional":
        alpha = (tones * ngroups % nfft) * 256 // nfft
    elif kind == "random":
        alpha = rng.integers(0, 256, size=nfft)
    elif kind == "partial":
        alpha = np.where(rng.random(nfft) < 0.5, rng.integers(1, 256, size=nfft), 0)
    else:
        assert kind == "plain", kind
        alpha = np.zeros(nfft, dtype=np.int64)
    return set_alpha(entries, nfft, alpha)


RESERVED_BITS = (0xFF << 24) | (0xF << 12) | (1 << 10)


def with_reserved_junk(entries, nfft, rng, share=0.25):
    """Random ones in the reserved bits of a share of the first nfft entries, as old firmware left them."""
    entries = np.array(entries, dtype=np.int64)
    junk = rng.integers(0, 1 << 32, size=nfft) & RESERVED_BITS
    entries[:nfft] |= np.where(rng.random(nfft) < share, junk, 0)
    return entries


# CASES


@dataclass
class Mode:
    streams: list
    subset: tuple  # job users and streams of a PPDU that serves part of the job
    channel: str
    options: dict
    ant_mask: int = 0xFF


MODES = {
    "u8s1": Mode([1] * 8, ([7, 2, 5], [1, 1, 1]), "iid", {}),
    "u2s4": Mode([4, 4], ([1], [4]), "correlated", {"lam": 2.0 ** -8, "frobenius": True}),
    "u4s2": Mode([2, 2, 2, 2], ([3, 1], [2, 2]), "unitary", {"gain": 1.25, "threshold": 2.0 ** -10}),
    "u1s1": Mode([1], ([0], [1]), "correlated", {}),
    "su": Mode([3], ([0], [3]), "iid", {"su": True, "gain": 1.25}, ant_mask=0b10110100),
}


def job_case(name, mode, ngroups, seed, findings=(2, 3)):
    nt = bin(mode.ant_mask).count("1")
    case = Case(name, seed, "Nt %d, K %d job (users of %s streams, mask %02x) with %d groups: job time, "
                "result, then probe and random PPDUs on its bank" % (
                    nt, sum(mode.streams), mode.streams, mode.ant_mask, ngroups), list(findings))
    nfft = 4096 if ngroups > 256 else 256 if ngroups <= 64 else 1024
    ng = max(1, min(16, nfft // ngroups))
    ng = 1 << (ng.bit_length() - 1)
    slot = int(case.rng.integers(0, 4))
    options = dict(mode.options)
    if mode.streams == [2, 2, 2, 2] and ngroups == 5:
        options["identical"] = (2, 0, 1)
    plan = case.add_job(0x40 + ngroups % 64, mode.streams, ngroups, nfft, ng, slot, mode.channel,
                        ant_mask=mode.ant_mask, **options)

    # firmware
    case.preamble()
    case.program_layouts()
    case.program_tone_map(slot, standard_map(case, nfft, ngroups), nfft)
    case.status(muted=True, idle=True)
    case.run_job(plan)
    case.status(muted=True, idle=True)
    case.signal("job_done", "fw")

    # tones: probe every coefficient, then random data, then a subset of users at another shift
    case.wait("job_done", "tones")
    case.txv(case.full_txv(plan), model.TXV_OK)
    case.ppdu_gap()
    case.ppdu(case.probe_symbols(nfft, range(plan.job.k), case.table.tone_shift))
    case.idle(3)
    case.txv(case.full_txv(plan), model.TXV_OK)
    case.ppdu_gap()
    case.ppdu(case.random_symbols(nfft, 2))
    case.idle(DRAIN)
    case.signal("probe_done", "tones")

    # The shift changes before the subset PPDU is computed, as it does in simulated time.
    case.wait("probe_done", "fw")
    case.set_tone_shift(int(case.rng.choice([0, 7, 9, 12])))
    case.signal("shift_set", "fw")

    case.wait("shift_set", "tones")
    users, nss = mode.subset
    case.txv(model.TxVector(plan.bank, plan.job.nfft_code, plan.job.ant_mask, users, nss), model.TXV_OK)
    case.ppdu_gap()
    case.ppdu(case.random_symbols(nfft, 1, amplitude=32767))
    case.idle(DRAIN)
    case.signal("tones_done", "tones")

    case.wait("tones_done", "fw")
    case.counters()
    case.status(muted=False, idle=True)
    return case


def boundary_case(seed):
    case = Case("report_4k_boundary", seed, "eight one-stream users whose reports start 4 or 8 bytes "
                "below a 4 KB boundary, every read at the 256-cycle limit: job time equals the formula", [6])
    case.memory_options.append("latency 256 256")
    ngroups = 64
    addresses = [REPORT_BASE + (u + 1) * REPORT_REGION - (4 if u % 2 == 0 else 8) for u in range(8)]
    plan = case.add_job(0x66, [1] * 8, ngroups, 256, 4, 0, "iid", addresses=addresses)
    case.preamble()
    case.program_layouts()
    case.program_tone_map(0, standard_map(case, 256, ngroups), 256)
    case.run_job(plan)
    case.signal("job_done", "fw")

    case.wait("job_done", "tones")
    case.txv(case.full_txv(plan), model.TXV_OK)
    case.ppdu_gap()
    case.ppdu(case.probe_symbols(256, range(8), case.table.tone_shift))
    case.idle(DRAIN)
    case.signal("tones_done", "tones")
    case.wait("tones_done", "fw")
    case.counters()
    case.status(muted=False, idle=True)
    return case


def back_to_back_case(seed):
    case = Case("jobs_back_to_back", seed, "two jobs doorbelled back to back: the second waits for the "
                "first job's bank to be committed, PPDUs on both banks are exact", [1])
    first = case.add_job(0x11, [2, 2, 2, 2], 5, 256, 16, 0, "iid")
    second = case.add_job(0x12, [1] * 8, 3, 512, 16, 1, "correlated")
    case.preamble()
    case.program_layouts()
    case.program_tone_map(0, standard_map(case, 256, 5), 256)
    case.program_tone_map(1, standard_map(case, 512, 3), 512)

    case.stage(first)
    case.fw("doorbell")
    case.stage(second)
    case.fw("doorbell")
    case.grant(first)
    case.wait_job(first, last_doorbell=False)
    case.status()
    case.signal("first_done", "fw")

    # the second job is granted only after the first job's bank is committed
    case.wait("first_done", "tones")
    case.txv(case.full_txv(first), model.TXV_OK)
    case.ppdu_gap()
    busy = model.TxVector(0, second.job.nfft_code, second.job.ant_mask, [0], [1])
    case.ppdu(case.probe_symbols(256, range(8), case.table.tone_shift),
              txv_at=(1, 44, busy, model.TXV_BUSY), on_commit=lambda: case.grant(second))
    case.idle(DRAIN)

    case.wait_job(second, formula=False, extra_timeout=10000)
    case.signal("second_done", "fw")

    case.wait("second_done", "tones")
    case.txv(case.full_txv(second), model.TXV_OK)
    case.ppdu_gap()
    case.ppdu(case.probe_symbols(512, range(8), case.table.tone_shift))
    case.idle(DRAIN)
    case.signal("tones_done", "tones")

    case.wait("tones_done", "fw")
    case.counters()
    case.status(muted=False, idle=True)
    return case


def small_job(case, tag, ncs, slot, channel="iid", nfft=256, ngroups=2):
    return case.add_job(tag, ncs, ngroups, nfft, 16, slot, channel)


def muted_case(seed):
    case = Case("ppdu_muted", seed, "PPDUs without an accepted TX vector are muted on time, a vector "
                "accepted in the PPDU-start cycle serves the next PPDU, and out-of-range tones are muted", [])
    plan = small_job(case, 0x21, [2, 1], 2, nfft=256, ngroups=4)
    case.preamble()
    case.program_layouts()
    case.program_tone_map(2, standard_map(case, 256, 4), 256)
    case.status(muted=True, idle=True)
    case.signal("start", "fw")

    # before any job
    case.wait("start", "tones")
    case.ppdu(case.random_symbols(256, 1))
    case.idle(DRAIN)
    case.signal("muted_done", "tones")

    case.wait("muted_done", "fw")
    case.status(muted=True, idle=True)
    case.run_job(plan)
    case.signal("job_done", "fw")

    # accepted, then a PPDU with tone indices past the FFT size
    case.wait("job_done", "tones")
    case.txv(case.full_txv(plan), model.TXV_OK)
    case.ppdu_gap()
    case.ppdu(case.random_symbols(256, 2, extra_tones=[256, 300, 4095]))
    case.idle(5)

    # the response cycle of this vector is the PPDU-start cycle, so it serves the next PPDU
    case.txv(case.full_txv(plan), model.TXV_OK)
    case.idle(model.TXV_LAT)
    cfg = case.ppdu(case.random_symbols(256, 1))
    assert cfg.muted
    case.idle(1)
    cfg = case.ppdu(case.random_symbols(256, 1))
    assert not cfg.muted
    case.ppdu(case.random_symbols(256, 1))
    case.idle(DRAIN)
    case.signal("tones_done", "tones")

    case.wait("tones_done", "fw")
    case.counters()
    case.status(muted=True, idle=True)
    return case


def refused_case(seed):
    case = Case("txv_refused", seed, "refused TX vectors (EMPTY, MODE, MALFORMED, BUSY) leave the pending "
                "queue and the active bank unchanged", [])
    first = small_job(case, 0x31, [1, 1, 1], 0)
    second = small_job(case, 0x32, [2, 2], 1, channel="unitary", nfft=512, ngroups=5)
    case.preamble()
    case.program_layouts()
    case.program_tone_map(0, standard_map(case, 256, 2), 256)
    case.program_tone_map(1, standard_map(case, 512, 5), 512)
    case.run_job(first)
    case.signal("first_done", "fw")

    case.wait("first_done", "tones")
    job = first.job
    case.txv(model.TxVector(0, job.nfft_code, job.ant_mask, [0, 1, 2], [1, 1, 1]), model.TXV_EMPTY)
    case.idle(8)
    case.txv(case.full_txv(first), model.TXV_OK)
    case.ppdu_gap()
    case.ppdu(case.random_symbols(256, 1))

    # bank 1 is active: a refused vector leaves nothing pending, so the next PPDU is muted
    case.idle(10)
    case.txv(model.TxVector(1, job.nfft_code + 1, job.ant_mask, [0], [1]), model.TXV_MODE)
    case.ppdu_gap()
    cfg = case.ppdu(case.random_symbols(256, 1))
    assert cfg.muted and case.table.active == 1
    case.idle(DRAIN)

    # a refused vector behind an accepted one leaves the accepted one at the head
    case.txv(case.full_txv(first), model.TXV_OK)
    case.idle(6)
    case.txv(model.TxVector(1, job.nfft_code, job.ant_mask, [0, 0], [1, 1]), model.TXV_MODE)
    case.idle(6)
    case.txv(model.TxVector(1, job.nfft_code, job.ant_mask, [3], [1]), model.TXV_MODE)
    case.idle(6)
    case.txv(model.TxVector(1, job.nfft_code, job.ant_mask, [0], [2]), model.TXV_MODE)
    case.idle(6)
    case.txv(model.TxVector(1, job.nfft_code, 0x7F, [0], [1]), model.TXV_MODE)
    case.idle(6)
    case.txv(model.TxVector(1, job.nfft_code, job.ant_mask, [], []), model.TXV_MALFORMED)
    case.idle(6)
    case.txv(model.TxVector(1, job.nfft_code, job.ant_mask, list(range(8)), [1] * 8, count=9),
             model.TXV_MALFORMED)
    case.idle(6)
    case.txv(model.TxVector(1, job.nfft_code, job.ant_mask, [0], [5]), model.TXV_MALFORMED)
    case.idle(6)
    case.txv(model.TxVector(1, 5, job.ant_mask, [0], [1]), model.TXV_MALFORMED)
    case.idle(6)
    case.txv(model.TxVector(1, job.nfft_code, 0, [0], [1]), model.TXV_MALFORMED)
    case.ppdu_gap()
    cfg = case.ppdu(case.random_symbols(256, 1))
    assert cfg.bank == 1 and not cfg.muted
    case.idle(DRAIN)
    case.signal("ppdu_done", "tones")

    # a vector naming the shadow while the second job writes it
    case.wait("ppdu_done", "fw")
    case.stage(second)
    case.fw("doorbell")
    case.grant(second)
    case.signal("second_running", "fw")
    case.wait("second_running", "tones")
    case.idle(300)
    busy = model.TxVector(0, second.job.nfft_code, second.job.ant_mask, [0, 1], [2, 2])
    case.txv(busy, model.TXV_BUSY)
    case.idle(10)

    case.wait_job(second)
    case.signal("second_done", "fw")
    case.wait("second_done", "tones")
    case.txv(case.full_txv(second), model.TXV_OK)
    case.ppdu_gap()
    cfg = case.ppdu(case.probe_symbols(512, range(4), case.table.tone_shift))
    assert cfg.bank == 0
    case.idle(DRAIN)
    case.signal("tones_done", "tones")

    case.wait("tones_done", "fw")
    case.counters()
    case.status(muted=False, idle=True)
    return case


def pending_case(seed):
    case = Case("txv_pending_two", seed, "TX vectors two PPDUs early: a queue of two, FULL on the third, "
                "back-to-back PPDUs on alternating banks with no gap", [])
    first = small_job(case, 0x51, [1, 2, 1], 0, nfft=256, ngroups=3)
    second = small_job(case, 0x52, [3], 1, channel="correlated", nfft=256, ngroups=4)
    case.preamble()
    case.program_layouts()
    case.program_tone_map(0, standard_map(case, 256, 3), 256)
    case.program_tone_map(1, standard_map(case, 256, 4), 256)
    case.run_job(first)
    case.signal("first_done", "fw")

    # the second job goes to bank 0 after bank 1 is committed
    case.wait("first_done", "tones")
    case.txv(case.full_txv(first), model.TXV_OK)
    case.ppdu_gap()
    case.ppdu(case.random_symbols(256, 1))
    case.idle(DRAIN)
    case.signal("committed", "tones")

    case.wait("committed", "fw")
    case.run_job(second)
    case.signal("second_done", "fw")

    case.wait("second_done", "tones")
    case.txv(case.full_txv(first), model.TXV_OK)
    case.idle(5)
    case.txv(case.full_txv(second), model.TXV_OK)
    case.idle(5)
    case.txv(model.TxVector(1, first.job.nfft_code, first.job.ant_mask, [2, 0], [1, 1]), model.TXV_FULL)
    case.idle(70)
    cfg = case.ppdu(case.probe_symbols(256, range(4), case.table.tone_shift),
                    txv_at=(2, 17, model.TxVector(1, 0, 0xFF, [2, 1], [1, 2]), model.TXV_OK))
    assert cfg.bank == 1
    cfg = case.ppdu(case.probe_symbols(256, range(3), case.table.tone_shift))
    assert cfg.bank == 0
    cfg = case.ppdu(case.random_symbols(256, 1))
    assert cfg.bank == 1 and cfg.lane_column == {0: 3, 1: 1, 2: 2}
    cfg = case.ppdu(case.random_symbols(256, 1))
    assert cfg.muted
    case.idle(DRAIN)
    case.signal("tones_done", "tones")

    case.wait("tones_done", "fw")
    case.counters()
    case.status(muted=True, idle=True)
    return case


def race_case(offset, seed):
    label = "same" if offset == 0 else ("before%d" % -offset if offset < 0 else "after%d" % offset)
    case = Case("txv_race_%s" % label, seed, "TX vector naming the USED shadow %d cycles from the dispatch "
                "grant of a new job (negative: earlier)" % offset, [5])
    first = small_job(case, 0x71, [1, 1], 0)
    second = small_job(case, 0x72, [2], 1, channel="unitary")
    third = small_job(case, 0x73, [1, 1, 1, 1], 2, ngroups=3)
    case.preamble()
    case.program_layouts()
    case.program_tone_map(0, standard_map(case, 256, 2), 256)
    case.program_tone_map(1, standard_map(case, 256, 2), 256)
    case.program_tone_map(2, standard_map(case, 256, 3), 256)

    # bank 1 with the first job, then bank 0 with the second, both committed once
    case.run_job(first)
    case.signal("first_done", "fw")
    case.wait("first_done", "tones")
    case.txv(case.full_txv(first), model.TXV_OK)
    case.ppdu_gap()
    case.ppdu(case.random_symbols(256, 1))
    case.idle(DRAIN)
    case.signal("first_used", "tones")
    case.wait("first_used", "fw")
    case.run_job(second)
    case.signal("second_done", "fw")
    case.wait("second_done", "tones")
    case.txv(case.full_txv(second), model.TXV_OK)
    case.ppdu_gap()
    case.ppdu(case.random_symbols(256, 1))
    case.idle(DRAIN)
    case.signal("second_used", "tones")
    assert case.table.state == [model.BANK_USED, model.BANK_USED] and case.table.shadow == 1

    # race: doorbell access at c + lead + APB_SETUP_CYCLES, grant T_GRANT later, vector at c + n
    lead = 20
    case.wait("second_used", "fw")
    case.stage(third)
    case.status(muted=False, idle=True)
    case.signal("race", "fw")
    case.fw("idle %d" % lead)
    case.fw("doorbell")
    vector_cycle = offset + lead + APB_SETUP_CYCLES + model.T_GRANT
    assert vector_cycle >= 0
    case.wait("race", "tones")
    case.idle(vector_cycle)
    shadow_txv = case.full_txv(first, bank=1)

    if offset <= 0:
        # the vector is in flight at the grant, so the job waits for the commit of bank 1
        case.txv(shadow_txv, model.TXV_OK)
        case.ppdu_gap()
        cfg = case.ppdu(case.random_symbols(256, 1))
        assert cfg.bank == 1
        case.grant(third)
        assert third.bank == 0
        case.wait_job(third, formula=False)
    else:
        case.grant(third)
        case.txv(shadow_txv, model.TXV_BUSY)
        case.idle(4)
        case.txv(case.full_txv(second), model.TXV_OK)
        case.ppdu_gap()
        cfg = case.ppdu(case.random_symbols(256, 1))
        assert cfg.bank == 0 and third.bank == 1
        case.wait_job(third)
    case.signal("third_done", "fw")
    case.idle(DRAIN)
    case.wait("third_done", "tones")
    case.txv(case.full_txv(third), model.TXV_OK)
    case.ppdu_gap()
    case.ppdu(case.probe_symbols(256, range(4), case.table.tone_shift))
    case.idle(DRAIN)
    case.signal("tones_done", "tones")

    case.wait("tones_done", "fw")
    case.counters()
    case.status(muted=False, idle=True)
    return case


def registry():
    cases = {}
    for mode in ("u8s1", "u2s4", "u4s2"):
        for ngroups in (1, 5, 1024):
            name = "job_%s_g%d" % (mode, ngroups)
            cases[name] = (lambda n, m, g: lambda seed: job_case(n, MODES[m], g, seed))(name, mode, ngroups)
    # group counts that leave the four Gauss-Jordan slots partly used (finding 2)
    for ngroups in (2, 3, 1023):
        name = "job_u4s2_g%d" % ngroups
        cases[name] = (lambda n, g: lambda seed: job_case(n, MODES["u4s2"], g, seed, findings=(2,)))(name, ngroups)
    cases["job_u1s1_g64"] = lambda seed: job_case("job_u1s1_g64", MODES["u1s1"], 64, seed, findings=(2,))
    cases["job_su_g100"] = lambda seed: job_case("job_su_g100", MODES["su"], 100, seed, findings=())
    cases["report_4k_boundary"] = boundary_case
    cases["jobs_back_to_back"] = back_to_back_case
    cases["ppdu_muted"] = muted_case
    cases["txv_refused"] = refused_case
    cases["txv_pending_two"] = pending_case
    for offset in range(-8, 9):
        label = "same" if offset == 0 else ("before%d" % -offset if offset < 0 else "after%d" % offset)
        cases["txv_race_%s" % label] = (lambda o: lambda seed: race_case(o, seed))(offset)

    # the further cases build on this module, so they are imported here
    import cases_mutants
    import cases_apb
    import cases_cover
    import cases_edges
    import cases_frame16
    import cases_interp
    import cases_limit
    import cases_mmse
    import cases_ppdu
    import cases_recovery
    import cases_sel
    import cases_reset
    import cases_tables
    import cases_wide
    import cases_take
    import cases_cut
    cases.update(cases_ppdu.cases())
    cases.update(cases_recovery.cases())
    cases.update(cases_tables.cases())
    cases.update(cases_reset.cases())
    cases.update(cases_cover.cases())
    cases.update(cases_edges.cases())
    cases.update(cases_interp.cases())
    cases.update(cases_mutants.cases())
    cases.update(cases_apb.cases())
    cases.update(cases_mmse.cases())
    cases.update(cases_limit.cases())
    cases.update(cases_sel.cases())
    cases.update(cases_wide.cases())
    cases.update(cases_take.cases())
    cases.update(cases_cut.cases())
    # Jobs of more than eight antennas run once the sounding path takes them.
    if model.SOUND_ANT_MAX > model.NLANE:
        cases.update(cases_frame16.cases())
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("name", nargs="?")
    parser.add_argument("--out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--list", action="store_true")
    args = parser.parse_args()
    cases = registry()
    if args.list:
        print("\n".join(cases))
        return 0
    if args.name not in cases or not args.out:
        parser.error("give a case name from --list and --out")
    case = cases[args.name](args.seed)
    case.write_files(args.out)
    print("%s: %d firmware lines, %d tone lines, %d expected tones" % (
        args.name, len(case.firmware), len(case.tones), len(case.expect)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
