from dataclasses import dataclass, field
import math

import numpy as np

import czf_float as fp
import czf_model as model

# SIZES
MAX_CANDIDATES = 32
MAX_SAMPLES = 16
MAX_STREAMS = 32
MAX_CANDIDATE_STREAMS = 4
PASS_CANDIDATES = 8
PASS_STREAMS = 8
MAX_PASSES = 6

# TIME
SEL_CHECK_BASE = 8  # SEL_CHECK_LAT = 8 + C
SEL_STORE_BASE = 104  # SEL_STORE = 104 + 2P
SEL_STORE_PER_PERIOD = 2
METRIC_BASE = 64
ARGMAX_BASE = 8
NORM_BASE = 64
PROJECTION_BASE = 64
# At F = 16 a row takes two cycles in the steps that read rows, and each step has its own fixed
# part (B_STORE, B_METRIC, B_NORM and B_PROJ of the specification).
ROW_CYCLES = {8: 1, 16: 2}
STEP_BASES = {8: dict(store=SEL_STORE_BASE, metric=METRIC_BASE, norm=NORM_BASE, projection=PROJECTION_BASE),
              16: dict(store=153, metric=72, norm=64, projection=72)}

# RULE
ALPHA2_RESET = 126 << fp.FRAC_BITS  # 0.5
FLOOR_EXPONENT = 107  # 2^-20
RESIDUAL_FLOOR = FLOOR_EXPONENT << fp.FRAC_BITS  # 2^-20, a stream's residual against its E0
CUT_MASK = fp.FP_MASK & ~0xFF

# Stop reasons of the last iteration.
STOP_NO_ACTIVE = "no_active"  # no candidate active at the argmax
STOP_MIN_METRIC = "min_metric"  # cut(M(c*)) <= SEL_MIN_METRIC
STOP_U_LIMIT = "u_limit"  # U_LIMIT users chosen
STOP_NONE_LEFT = "none_left"  # a candidate was chosen and none is active after it


# SNR_POW
# SNR_POW[k] = 10^(n/40) with n = 88 + k. Each entry is rounded on integers: a candidate a 2^e is
# compared with the value through a^40 2^(40e) against 10^n. No entry is a tie, because 10^(n/40) is
# rational only for n a multiple of 40, which gives 0.1 or a power of ten from 1 to 10^5, and 0.1 is not
# dyadic while the others have at most 17 significant bits.
SNR_OFFSET = 88
SNR_CODE_MIN = -128
SNR_CODE_MAX = 127


def _pow_compare(numerator, exponent, n):
    """Sign of numerator * 2^exponent - 10^(n/40), for a positive integer numerator."""
    left = numerator ** 40
    right = 1
    if exponent >= 0:
        left <<= 40 * exponent
    else:
        right <<= -40 * exponent
    if n >= 0:
        right *= 10 ** n
    else:
        left *= 10 ** -n
    return (left > right) - (left < right)


def snr_pow_entry(code):
    """SNR_POW of one code, 10^((22 + code/4)/10) rounded to the float format, ties to even."""
    n = SNR_OFFSET + code

    # exponent, then the significand below the value
    exponent = math.floor(n * math.log2(10) / 40)
    while _pow_compare(1, exponent, n) > 0:
        exponent -= 1
    while _pow_compare(1, exponent + 1, n) <= 0:
        exponent += 1
    significand = int(10 ** (n / 40) * 2.0 ** (fp.FRAC_BITS - exponent))
    significand = min(max(significand, 1 << fp.FRAC_BITS), (1 << fp.SIG_BITS) - 1)
    while _pow_compare(significand, exponent - fp.FRAC_BITS, n) > 0:
        significand -= 1
    while significand + 1 < 1 << fp.SIG_BITS and _pow_compare(significand + 1, exponent - fp.FRAC_BITS, n) <= 0:
        significand += 1

    # nearest, ties to even
    above = _pow_compare(2 * significand + 1, exponent - fp.SIG_BITS, n)
    if above < 0 or (above == 0 and significand & 1):
        significand += 1
    if significand >> fp.SIG_BITS:
        significand >>= 1
        exponent += 1
    return ((exponent + fp.BIAS) << fp.FRAC_BITS) | (significand & 0xFFFF)


SNR_POW = np.array([snr_pow_entry(code) for code in range(SNR_CODE_MIN, SNR_CODE_MAX + 1)], dtype=np.int64)


def snr_pow(code):
    """SNR_POW of codes, scalars or arrays of signed integers."""
    return SNR_POW[np.asarray(code, dtype=np.int64) - SNR_CODE_MIN]


# JOB AND TABLE


@dataclass
class SelCandidate:
    address: int
    length: int
    layout: int
    nc: int

    @property
    def cfg_word(self):
        """SEL_CFG as written: layout and streams minus one."""
        return (self.layout & 7) | (((self.nc - 1) & 3) << 4)


@dataclass
class SelTable:
    candidates: list  # SelCandidate of entries 0 up
    samples: list  # SEL_SAMPLE of entries 0 up
    alpha2: int = ALPHA2_RESET  # SEL_ALPHA2 encoding
    min_metric: int = 0  # SEL_MIN_METRIC encoding

    def register_writes(self):
        """(offset, value) of every table register the entries give, in address order."""
        writes = []
        for c, cand in enumerate(self.candidates):
            base = 0x400 + 16 * c
            writes += [(base, cand.address & 0xFFFFFFFF), (base + 4, (cand.address >> 32) & 0xFF),
                       (base + 8, cand.length & 0xFFFFF), (base + 12, cand.cfg_word)]
        writes += [(0x600 + 4 * i, sample & 0x3FF) for i, sample in enumerate(self.samples)]
        writes += [(0x640, self.alpha2 & fp.FP_MASK), (0x644, self.min_metric & fp.FP_MASK)]
        return writes


@dataclass
class SelJob:
    tag: int
    ant_mask: int
    c: int  # candidates, 1 to 32
    s: int  # sample groups, 1 to 16
    u_limit: int = 8
    k_limit: int = 8
    snr: bool = False  # SNR weighting
    su: bool = False
    tsf: int = 0
    # JOB_MODE fields and job registers that a selection job ignores
    users: int = 1
    frobenius: bool = False
    mmse: bool = False
    limit: bool = False
    slot: int = 0
    nfft_code: int = 0
    ng_code: int = 0
    ngroups: int = 0

    @property
    def nt(self):
        return bin(self.ant_mask).count("1")

    @property
    def mode_word(self):
        """JOB_MODE as staged, with the select bit."""
        return ((self.ant_mask & 0xFF) | (((self.users - 1) & 7) << 8) | (int(self.su) << 12)
                | (int(self.frobenius) << 13) | (int(self.mmse) << 14) | (int(self.limit) << 15)
                | (self.slot << 16) | (1 << 18) | (self.nfft_code << 20) | (self.ng_code << 24))

    @property
    def ant_hi_word(self):
        """JOB_ANT_HI as staged: antennas 8 to 15."""
        return (self.ant_mask >> 8) & 0xFF

    @property
    def sel_word(self):
        """JOB_SEL as staged."""
        return ((self.c - 1) | ((self.s - 1) << 8) | ((self.u_limit - 1) << 16) | ((self.k_limit - 1) << 20)
                | (int(self.snr) << 24))


@dataclass
class SelPass:
    candidates: list  # candidate indices in order
    first_stream: int  # global stream of the pass's first stream
    k: int  # streams of the pass
    period: int  # P = F K


@dataclass
class SelProjection:
    stream: int  # j of the chosen candidate
    rows: int  # R_j, rows projected a sample
    floored: list  # samples s whose normalization fell below 2^-20


@dataclass
class SelIteration:
    active: list  # active candidates at the argmax
    metrics: dict  # cut(M(c)) encoding of each active candidate
    chosen: int = None  # c*, None when the argmax stopped the job
    stop: str = None  # stop reason when the job stopped in this iteration
    projections: list = field(default_factory=list)  # SelProjection of each stream of c*
    dropped: dict = field(default_factory=dict)  # dropped candidate -> its streams j whose test held
    m_before: dict = field(default_factory=dict)  # candidate -> M(c, j) encodings before the iteration
    m_after: dict = field(default_factory=dict)  # candidate -> M_after(c, j) encodings


@dataclass
class SelOutcome:
    order: list  # chosen candidates in order of choice
    streams: int  # streams chosen
    stop: str
    iterations: list  # SelIteration of each argmax
    overflow: bool  # an operation of the rule overflowed
    e0: np.ndarray  # (C, 4) E0(c, j) encodings, +0 past Nc(c)


@dataclass
class SelResult:
    status: int
    users: int = 0
    streams: int = 0
    order: list = field(default_factory=list)
    overflow: bool = False
    stop: str = None
    iterations: list = field(default_factory=list)
    passes: list = field(default_factory=list)
    skipped: list = field(default_factory=list)  # skipped slots of each pass
    cycles_doorbell: int = 0  # T_sel, or the refusal time; None at a frame whose step times are not given
    cycles_dispatch: int = 0
    rows: tuple = None  # r(c, j, s) as (re, im) of shape (C, 4, S, F)
    codes: list = None  # SNR code of each stream of each candidate, with SNR weighting
    weights: np.ndarray = None  # (C, 4) w(c, j) encodings
    e0: np.ndarray = None
    complete: bool = True  # every candidate's descriptor named all its angles

    @property
    def slot_delay(self):
        """RESULT_SLOT_DELAY."""
        return sum(self.skipped)

    @property
    def result_sel(self):
        """RESULT_SEL: users chosen (3:0), streams chosen (11:8)."""
        if self.status != model.JOB_OK:
            return 0
        return self.users | (self.streams << 8)

    @property
    def order_words(self):
        """(RESULT_SEL_ORDER0, RESULT_SEL_ORDER1)."""
        if self.status != model.JOB_OK:
            return 0, 0
        order = list(self.order) + [0] * (8 - len(self.order))
        words = [sum((order[4 * half + b] & 0x1F) << (8 * b) for b in range(4)) for half in range(2)]
        return words[0], words[1]

    def info_word(self, job):
        """RESULT_INFO: tag, status, bank 0, valid, float overflow, no singular group."""
        return (job.tag & 0xFF) | (self.status << 8) | (1 << 13) | (int(self.overflow) << 14)


# CHECKS AND PASSES


def candidate_streams(job, table):
    """Nc(c) of the job's candidates c < C."""
    return [cand.nc for cand in table.candidates[:job.c]]


def check_selection(job, table, layouts, tsf=0, csi_max_age=0xFFFFFFFF):
    """Checks of a selection job in order of priority. Returns a status code of czf_model."""
    assert 1 <= job.c <= MAX_CANDIDATES and 1 <= job.s <= MAX_SAMPLES
    assert 1 <= job.u_limit <= 8 and 1 <= job.k_limit <= 8
    nt = job.nt
    cands = table.candidates[:job.c]
    ncs = candidate_streams(job, table)
    samples = table.samples[:job.s]
    alpha_sign, alpha_exponent, _ = fp.fields(int(table.alpha2) & fp.FP_MASK)
    floor_sign, floor_exponent, _ = fp.fields(int(table.min_metric) & fp.FP_MASK)
    if (job.su or job.ant_mask == 0 or nt > model.SOUND_ANT_MAX or sum(ncs) > MAX_STREAMS or any(nc > nt for nc in ncs)
            or job.k_limit > nt or any(samples[i] >= samples[i + 1] for i in range(job.s - 1))
            or alpha_sign or alpha_exponent == 0 or alpha_exponent >= fp.BIAS
            or (floor_sign and floor_exponent != 0)):
        return model.JOB_BAD_MODE

    for cand in cands:
        layout = layouts[cand.layout]
        if (not 1 <= layout.num_fields <= model.MAX_FIELDS
                or not 1 <= layout.group_bits <= model.MAX_LAYOUT_BITS
                or layout.header_bits > model.MAX_LAYOUT_BITS
                or model.layout_bits(layout) > layout.group_bits):
            return model.JOB_BAD_LAYOUT
        if job.snr and not model.snr_codes_fit(layout, cand.nc):
            return model.JOB_BAD_LAYOUT
    for run in passes(job, table):
        if sum(-(-layouts[cands[c].layout].num_fields // 2) for c in run.candidates) > run.period:
            return model.JOB_BAD_LAYOUT

    groups = samples[-1] + 1
    for cand in cands:
        layout = layouts[cand.layout]
        if cand.length < -(-(layout.header_bits + groups * layout.group_bits) // 8):
            return model.JOB_SHORT_REPORT
    if ((tsf - job.tsf) & ((1 << 64) - 1)) > csi_max_age:
        return model.JOB_STALE
    return model.JOB_OK


def passes(job, table):
    """Passes of the job's candidates as SelPass, packed in index order, with P = F K."""
    frame = model.job_frame(job.nt)
    result = []
    members = []
    k = 0
    first = 0
    for c, nc in enumerate(candidate_streams(job, table)):
        assert 1 <= nc <= MAX_CANDIDATE_STREAMS
        if members and (len(members) >= PASS_CANDIDATES or k + nc > PASS_STREAMS):
            result.append(SelPass(members, first, k, model.group_period(k, frame)))
            first += k
            members = []
            k = 0
        members.append(c)
        k += nc
    result.append(SelPass(members, first, k, model.group_period(k, frame)))
    assert len(result) <= MAX_PASSES
    return result


# TIME


def time_known(frame):
    return None not in STEP_BASES[frame].values()


def pass_time(period, s_last, skipped=0, frame=model.FRAME_NARROW):
    """Cycles of one pass, T0 + (s_last + d) P + SEL_STORE, or None while SEL_STORE is not given."""
    if STEP_BASES[frame]["store"] is None:
        return None
    store = STEP_BASES[frame]["store"] + SEL_STORE_PER_PERIOD * period
    return model.start_time(frame) + (s_last + skipped) * period + store


def sel_time(c, s, n, periods, s_last, argmaxes, rows, skipped=None, frame=model.FRAME_NARROW):
    """T_sel, doorbell access to the first cycle of irq, of a job that passes its checks.

    periods: P of each pass. argmaxes: argmax steps A. rows: R_j of every projection, one entry a
    stream of each chosen candidate whose iteration went on past its argmax. skipped: slots skipped
    in each pass, none if not given. None at a frame whose step times are not given.
    """
    skipped = [0] * len(periods) if skipped is None else list(skipped)
    assert len(skipped) == len(periods)
    if not time_known(frame):
        return None
    bases = STEP_BASES[frame]
    row = ROW_CYCLES[frame]
    total = model.TAKE_LAT + SEL_CHECK_BASE + c
    total += sum(pass_time(period, s_last, d, frame) for period, d in zip(periods, skipped))
    total += row * s * n + bases["metric"]
    total += argmaxes * (c + ARGMAX_BASE)
    total += sum((row * s + bases["norm"]) + (row * s * r + bases["projection"]) for r in rows)
    return total + model.PUSH_TO_IRQ


def refused_time(c):
    """Doorbell access to irq of a selection job that fails its checks on an idle engine, 11 + C."""
    return model.TAKE_LAT + SEL_CHECK_BASE + c + model.PUSH_TO_IRQ


# RULE


def row_frame(rows, frame=None):
    """Tree of the sums over antennas for rows (re, im) of 8 or 16 entries on the last axis.

    Rows of an F = 8 job may be given with 16 entries, the upper eight +0, because T16 over them
    equals T8 over the lower eight bit for bit.
    """
    width = rows[0].shape[-1]
    assert width in (model.FRAME_NARROW, model.FRAME_WIDE)
    return width if frame is None else max(width, frame)


def widen(rows, frame):
    missing = frame - rows[0].shape[-1]
    pad = [(0, 0)] * (rows[0].ndim - 1) + [(0, missing)]
    return np.pad(fp.as_int(rows[0]), pad), np.pad(fp.as_int(rows[1]), pad)


def row_norms(rows, frame=None):
    """n(x) of rows (re, im) with 8 or 16 entries on the last axis, and the overflow of each.

    The sum runs on the tree of the frame, T8 or T16, taken from the rows unless given.
    """
    frame = row_frame(rows, frame)
    re, im = widen(rows, frame)
    real_square, o1 = fp.mul(re, re)
    imag_square, o2 = fp.mul(im, im)
    power, o3 = fp.add(real_square, imag_square)
    norm, o4 = fp.frame_sum(power, frame)
    return norm, (o1 | o2 | o3).any(axis=-1) | o4


def t16(terms):
    """T16 over the last axis, up to 16 terms, absent ones +0. Returns the sum and overflow."""
    return fp.sum16(terms)


def cut(x):
    """x with fraction bits 7:0 cleared."""
    return fp.as_int(x) & CUT_MASK


def stream_metrics(rows, weights, frame=None):
    """M(c, j) = mul(w(c, j), T16 over s of n(g(c, j, s))) of rows (C, 4, S, F), and the overflow."""
    norms, o1 = row_norms(rows, frame)
    total, o2 = t16(norms)
    metric, o3 = fp.mul(weights, total)
    return metric, o1.any(axis=-1) | o2 | o3


def candidate_metric(metric):
    """M(c) from M(c, j) of shape (C, 4), streams past Nc(c) already +0."""
    low, o1 = fp.add(metric[:, 0], metric[:, 1])
    high, o2 = fp.add(metric[:, 2], metric[:, 3])
    total, o3 = fp.add(low, high)
    return total, o1 | o2 | o3


def normalized(row, frame=None):
    """q(s) of one stream's rows (S, F): x rsqrt(n(x)), or +0 where n(x) is below 2^-20.

    Returns q, the samples below the floor and the overflow of the counted operations.
    """
    frame = row_frame(row, frame)
    row = widen(row, frame)
    norm, overflow = row_norms(row, frame)
    floored = fp.fields(norm)[1] < FLOOR_EXPONENT
    root, o1 = fp.rsqrt(norm)
    scaled, o2 = fp.cscale(row, root[:, None])
    overflow = overflow | ((o1 | o2.any(axis=-1)) & ~floored)
    q = (np.where(floored[:, None], 0, scaled[0]), np.where(floored[:, None], 0, scaled[1]))
    return q, floored, overflow


def project(rows, q, frame=None):
    """x - (sum over a of x[a] conj(q[a])) q of rows (R, S, F) against q (S, F), and the overflow.

    The sum is T8 or T16 by the frame, taken from the rows unless given.
    """
    frame = row_frame(rows, frame)
    rows = widen(rows, frame)
    q = widen(q, frame)
    qb = (q[0][None], q[1][None])
    d, o1 = fp.cdot_frame(rows, qb, frame, conj_b=True)
    product, o2 = fp.cmul((d[0][..., None], d[1][..., None]), qb)
    result, o3 = fp.cadd(rows, product, subtract=True)
    return result, o1 | (o2 | o3).any(axis=-1)


def select_rows(rows, nc, weights, u_limit, k_limit, alpha2, min_metric, frame=None):
    """The rule on rows r(c, j, s) given as (re, im) of shape (C, 4, S, F).

    nc: Nc(c) of each candidate. weights: (C, 4) w(c, j) encodings. Rows of streams j >= Nc(c) are
    not read. The sums over antennas run on the frame, F of the rows unless given. Returns a
    SelOutcome with the order of choice and the trace of every iteration.
    """
    frame = row_frame(rows, frame)
    re, im = widen(rows, frame)
    re = re.copy()
    im = im.copy()
    count, streams_max, samples, _ = re.shape
    assert streams_max == MAX_CANDIDATE_STREAMS and samples <= MAX_SAMPLES
    nc = [int(n) for n in nc]
    live = np.arange(MAX_CANDIDATE_STREAMS)[None, :] < np.array(nc)[:, None]
    re = np.where(live[:, :, None, None], re, 0)
    im = np.where(live[:, :, None, None], im, 0)
    weights = np.where(live, fp.as_int(weights), 0)
    alpha2 = np.int64(alpha2)
    floor_value = fp.to_float(np.int64(min_metric))

    # metric pass
    metric, o = stream_metrics((re, im), weights, frame)
    overflow = bool((o & live).any())
    metric = np.where(live, metric, 0)
    e0 = metric.copy()

    order = []
    streams = 0
    dropped = set()
    iterations = []
    while True:
        # argmax
        active = [c for c in range(count)
                  if c not in order and c not in dropped and nc[c] + streams <= k_limit]
        total, o = candidate_metric(metric)
        overflow |= bool(o[active].any())
        metrics = {c: int(cut(total[c])) for c in active}
        step = SelIteration(active, metrics)
        iterations.append(step)
        if not active:
            step.stop = STOP_NO_ACTIVE
            break
        values = fp.to_float(np.array([metrics[c] for c in active], dtype=np.int64))
        best = active[int(np.argmax(values))]
        if not values.max() > floor_value:
            step.stop = STOP_MIN_METRIC
            break
        order.append(best)
        streams += nc[best]
        step.chosen = best
        active = [c for c in active if c != best and nc[c] + streams <= k_limit]
        if len(order) == u_limit:
            step.stop = STOP_U_LIMIT
            break
        if not active:
            step.stop = STOP_NONE_LEFT
            break

        # projection, one stream of c* after the other
        for j in range(nc[best]):
            q, floored, o = normalized((re[best, j], im[best, j]), frame)
            overflow |= bool(o.any())
            targets = [(c, i) for c in active for i in range(nc[c])]
            targets += [(best, i) for i in range(j + 1, nc[best])]
            step.projections.append(SelProjection(j, len(targets), [int(s) for s in np.flatnonzero(floored)]))
            which = tuple(np.array(targets).T)
            result, o = project((re[which], im[which]), q, frame)
            overflow |= bool(o.any())
            re[which] = result[0]
            im[which] = result[1]

        # drop test
        chosen_rows = np.array(active)
        after, o = stream_metrics((re[chosen_rows], im[chosen_rows]), weights[chosen_rows], frame)
        mask = live[chosen_rows]
        after = np.where(mask, after, 0)
        before = metric[chosen_rows]
        loss, o1 = fp.add(before, fp.neg(after))
        bound, o2 = fp.mul(alpha2, e0[chosen_rows])
        floor, o3 = fp.mul(np.int64(RESIDUAL_FLOOR), e0[chosen_rows])
        overflow |= bool(((o | o1 | o2 | o3) & mask).any())
        hit = ((fp.to_float(loss) >= fp.to_float(bound)) | (fp.to_float(after) < fp.to_float(floor))) & mask
        for row, c in enumerate(active):
            step.m_before[c] = [int(v) for v in before[row, :nc[c]]]
            step.m_after[c] = [int(v) for v in after[row, :nc[c]]]
            if hit[row].any():
                dropped.add(c)
                step.dropped[c] = [int(j) for j in np.flatnonzero(hit[row])]
            else:
                metric[c] = after[row]
    return SelOutcome(order, streams, iterations[-1].stop, iterations, overflow, e0)


def candidate_rows(job, table, layouts, memory):
    """Rows r(c, j, s), SNR codes and reconstruction flags of the job's candidates from their reports.

    Returns (rows, codes, overflow, complete): rows as in select_rows, codes per candidate (None
    without SNR weighting), the overflow of the reconstruction of groups 0 to s_last, and whether every
    descriptor named all its angles.
    """
    nt = job.nt
    samples = list(table.samples[:job.s])
    groups = samples[-1] + 1
    shape = (job.c, MAX_CANDIDATE_STREAMS, job.s, model.job_frame(nt))
    re = np.zeros(shape, dtype=np.int64)
    im = np.zeros(shape, dtype=np.int64)
    codes = [] if job.snr else None
    overflow = False
    complete = True
    for c, cand in enumerate(table.candidates[:job.c]):
        layout = layouts[cand.layout]
        data = memory.read(cand.address, -(-(layout.header_bits + groups * layout.group_bits) // 8))
        phi, psi, named = model.unpack_angles(data, layout, groups, nt, cand.nc)
        complete &= named
        v, o = model.rebuild_v(phi, psi, nt, cand.nc)
        overflow |= bool(o.any())
        # row r(c, j, s) is the conjugate of column j at sample group s
        for s, group in enumerate(samples):
            re[c, :cand.nc, s, :nt] = v[0][group].T
            im[c, :cand.nc, s, :nt] = fp.neg(v[1][group].T)
        if job.snr:
            codes.append(model.read_snr_codes(data, layout, cand.nc))
    return (re, im), codes, overflow, complete


def run_selection(job, table, layouts, memory, tsf=0, csi_max_age=0xFFFFFFFF, skipped=None):
    """Result of a selection job whose doorbell finds the engine idle and that sees no read error.

    skipped: slots skipped in each pass, none if not given. A refused job gives its status, no choice
    and the refusal time.
    """
    status = check_selection(job, table, layouts, tsf, csi_max_age)
    if status != model.JOB_OK:
        return SelResult(status, cycles_doorbell=refused_time(job.c))

    rows, codes, overflow, complete = candidate_rows(job, table, layouts, memory)
    ncs = candidate_streams(job, table)
    weights = np.full((job.c, MAX_CANDIDATE_STREAMS), fp.FP_ONE, dtype=np.int64)
    if job.snr:
        for c, stream_codes in enumerate(codes):
            weights[c, :len(stream_codes)] = snr_pow(stream_codes)
    outcome = select_rows(rows, ncs, weights, job.u_limit, job.k_limit, table.alpha2, table.min_metric)

    runs = passes(job, table)
    skipped = [0] * len(runs) if skipped is None else list(skipped)
    projected = [p.rows for step in outcome.iterations for p in step.projections]
    s_last = table.samples[job.s - 1]
    total = sel_time(job.c, job.s, sum(ncs), [run.period for run in runs], s_last, len(outcome.iterations),
                     projected, skipped, model.job_frame(job.nt))
    return SelResult(
        status=model.JOB_OK,
        users=len(outcome.order),
        streams=outcome.streams,
        order=outcome.order,
        overflow=overflow or outcome.overflow,
        stop=outcome.stop,
        iterations=outcome.iterations,
        passes=runs,
        skipped=skipped,
        cycles_doorbell=total,
        cycles_dispatch=None if total is None else total - model.TAKE_LAT - SEL_CHECK_BASE - job.c,
        rows=rows,
        codes=codes,
        weights=weights,
        e0=outcome.e0,
        complete=complete,
    )
