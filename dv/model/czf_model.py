from collections import deque
from dataclasses import dataclass, field
from fractions import Fraction
from pathlib import Path
import math
import re

import numpy as np

import czf_float as fp

# SIZES
NANT = 16  # physical transmit chains
NLANE = 8  # lanes of the sounding datapath, one beat of a vector over antennas
FRAME_NARROW = 8  # F of a job of up to eight antennas
FRAME_WIDE = 16  # F of a job of 9 to 16 antennas


def package_constant(name):
    """A localparam int of rtl/czf_pkg.sv, so that the model follows the package."""
    path = Path(__file__).resolve().parents[2] / "rtl" / "czf_pkg.sv"
    found = re.search(r"localparam\s+int\s+%s\s*=\s*(\d+)\s*;" % name, path.read_text())
    if found is None:
        raise RuntimeError("%s not found in %s" % (name, path))
    return int(found.group(1))


# Antennas a job may use. The dispatch check refuses more with BAD_MODE.
SOUND_ANT_MAX = package_constant("SOUND_ANT_MAX")
NSTREAM = 8
NUSER = 8
MAX_GROUPS = 1024
MAX_FIELDS = 128
MAX_LAYOUT_BITS = 1024
NTONE = 4096
NSLOT = 4
NLAYOUT = 8
TONE_LAT = 16
TXV_LAT = 4
TXV_QUEUE_DEPTH = 2
JOB_QUEUE_DEPTH = 4
RESULT_FIFO_DEPTH = 4
TONE_SHIFT_RESET = 11
RESET_LAG = 2  # rst_n is registered twice before it reaches the units

# JOB TIME
# From the specification's job-time table. T0 and T_PIPE are those of F = 8, and the tables give both
# frames.
T_GRANT = 7
T0 = 640
T_PIPE_A = 353
T_PIPE_B = 10
T_DONE = 3
T0_OF_FRAME = {8: T0, 16: 896}
T_PIPE_OF_FRAME = {8: (T_PIPE_A, T_PIPE_B), 16: (452, 8)}  # T_PIPE = A + B P


# The largest sum T_GRANT + T_PIPE + T_DONE that still meets the 72,000-cycle bound of the
# worst-case job. Cases that must outlast a job they cannot time exactly use it as a margin.
JOB_TIME_MAX = 72000
JOB_OVERHEAD_MAX = JOB_TIME_MAX - T0 - (MAX_GROUPS - 1) * 64

# ERROR PATHS
# From the specification: a job is taken TAKE_LAT cycles after a doorbell that finds the engine
# idle, a job that fails its checks pushes its result CHECK_LAT cycles after the take, and an error
# beat or abort pushes ERR_LAT cycles after the beat or the access cycle of the APB write. JOB_DONE
# is a register set by the push and irq is registered from it, so irq is first high two cycles
# after the push cycle.
TAKE_LAT = 1
CHECK_LAT = 6
# A job queued behind another is taken in the first cycle in which the engine is idle, the cycle after
# the other job's result push.
PUSH_TO_TAKE = 1
ERR_LAT = 3
PUSH_TO_IRQ = 2


def job_frame(nt):
    """F of a job of nt antennas: 8 up to eight antennas, 16 from 9 to 16."""
    return FRAME_WIDE if nt > NLANE else FRAME_NARROW


def group_period(k, frame=FRAME_NARROW):
    return frame * k


def start_time(frame=FRAME_NARROW):
    """T0, the grant to the start of group 0."""
    return T0_OF_FRAME[frame]


def pipe_time(period, frame=FRAME_NARROW):
    """T_PIPE, the start of the last group to the write of its word."""
    base, per_period = T_PIPE_OF_FRAME[frame]
    return base + per_period * period


def job_time(k, ngroups, skipped=0, frame=FRAME_NARROW):
    period = group_period(k, frame)
    return T_GRANT + start_time(frame) + (ngroups - 1 + skipped) * period + pipe_time(period, frame) + T_DONE


def dispatch_time(k, ngroups, skipped=0, frame=FRAME_NARROW):
    return job_time(k, ngroups, skipped, frame) - T_GRANT


# REPORT BUFFER
# Each user holds a share of the 512-beat buffer for the whole job. When the shares add up to more, the
# users get equal shares, which only layouts outside the job-time conditions need.
REPORT_BUFFER_BEATS = 512
SHARE_BASE_BEATS = 32
SHARE_LEAD_CYCLES = 600


def own_shares(period, group_bits):
    """Buffer beats that each user asks for, from the group period and each user's GROUP_BITS."""
    ahead = -(-(SHARE_LEAD_CYCLES + period) // period)
    return [SHARE_BASE_BEATS + 2 * -(-(ahead * bits) // 256) for bits in group_bits]


def equal_shares(period, group_bits):
    return sum(own_shares(period, group_bits)) > REPORT_BUFFER_BEATS


def report_shares(period, group_bits):
    if not equal_shares(period, group_bits):
        return own_shares(period, group_bits)
    users = len(group_bits)
    return [REPORT_BUFFER_BEATS >> (users - 1).bit_length()] * users


def meets_job_time_conditions(period, layouts, frame=FRAME_NARROW):
    """The layout conditions under which the job-time formula holds. At F = 16 only the shares count."""
    if sum(layout.group_bits for layout in layouts) > 24 * period:
        return False
    return frame == FRAME_WIDE or all(layout.header_bits + 3 * layout.group_bits <= 2048 for layout in layouts)


def job_time_bound(k, ngroups, frame=FRAME_NARROW):
    """Latest doorbell-to-irq count the specification allows a job with no skipped slot.

    At F = 8 it is the 72,000-cycle bound's margin on top of the slots. F = 16 has no such bound, so
    it is the formula itself.
    """
    if frame == FRAME_WIDE:
        return job_time(k, ngroups, frame=frame)
    return T0 + (ngroups - 1) * group_period(k, frame) + JOB_OVERHEAD_MAX


def check_fail_time():
    """Doorbell to irq of a job that fails its checks on an idle engine."""
    return TAKE_LAT + CHECK_LAT + PUSH_TO_IRQ


def error_bound(k, group, frame=FRAME_NARROW):
    """Latest irq after the doorbell of a job whose first error beat belongs to group `group`.

    Within the memory contract the beat has arrived by the start of that group.
    """
    return T_GRANT + start_time(frame) + group * group_period(k, frame) + ERR_LAT + PUSH_TO_IRQ


# ENCODINGS
NFFT_CODES = {256: 0, 512: 1, 1024: 2, 2048: 3, 4096: 4}
NG_CODES = {1: 0, 2: 1, 4: 2, 8: 3, 16: 4}

BANK_EMPTY, BANK_WRITING, BANK_READY, BANK_USED = range(4)

JOB_OK = 0
JOB_AXI_ERROR = 1
JOB_SHORT_REPORT = 2
JOB_STALE = 3
JOB_BAD_LAYOUT = 4
JOB_BAD_MODE = 5
JOB_ABORTED = 6

TXV_OK = 0
TXV_BUSY = 1
TXV_EMPTY = 2
TXV_STALE = 3
TXV_MODE = 4
TXV_MALFORMED = 5
TXV_FULL = 6

FIELD_PHI, FIELD_PSI, FIELD_SKIP = 0, 1, 2


def nfft_tones(code):
    return 256 << code


def active_antennas(mask):
    return [p for p in range(NANT) if (mask >> p) & 1]


# SIN AND COS


def _sin_table():
    table = []
    for i in range(257):
        value = math.sin(2 * math.pi * i / 1024)
        # Rounding the float64 sine is only safe away from a tie of the 17-bit grid.
        if value != 0:
            _, exponent = math.frexp(value)
            scaled = value * 2.0 ** (17 - exponent)
            assert abs(scaled - math.floor(scaled) - 0.5) > 1e-6
        table.append(int(fp.from_float(value)))
    return np.array(table, dtype=np.int64)


SIN_TABLE = _sin_table()


def sin_cos(index):
    index = np.asarray(index, dtype=np.int64) & 1023
    quadrant = index >> 8
    offset = index & 255
    low = SIN_TABLE[offset]
    high = SIN_TABLE[256 - offset]
    sin = np.choose(quadrant, [low, high, fp.neg(low), fp.neg(high)])
    cos = np.choose(quadrant, [high, fp.neg(low), fp.neg(high), low])
    return sin, cos


def phi_index(code, width):
    return (2 * np.asarray(code, dtype=np.int64) + 1) << (9 - width)


def psi_index(code, width):
    return (2 * np.asarray(code, dtype=np.int64) + 1) << (7 - width)


def angle_indices(phi_code, psi_code, nt, nc, codebook):
    """Index arrays (groups, F, 8) of quantised angles, codebook given as (b_psi, b_phi)."""
    b_psi, b_phi = codebook
    groups = phi_code.shape[0]
    m = min(nc, nt - 1)
    rows = job_frame(nt)
    phi_idx = np.zeros((groups, rows, 8), dtype=np.int64)
    psi_idx = np.zeros((groups, rows, 8), dtype=np.int64)
    phi_idx[:, :nt - 1, :m] = phi_index(phi_code[:, :nt - 1, :m], b_phi)
    psi_idx[:, :nt, :m] = psi_index(psi_code[:, :nt, :m], b_psi)
    return phi_idx, psi_idx


# SNR TABLE
# SNR_LIN[c] = 10^(-(22 + c/4)/10) = 10^(-n/40) with n = 88 + c. Every comparison is made on the 40th
# powers, which are rational, so each entry is rounded exactly. No entry is a tie, because 10^(-n/40)
# is a dyadic rational only for n = -40 and n = 0, where it is 10 and 1.
SNR_CODE_MIN = -128
SNR_CODE_MAX = 127
SNR_CODE_OFFSET = 88


def _at_most_snr(n, numerator, exponent):
    """numerator * 2^exponent <= 10^(-n/40), for a positive numerator."""
    return Fraction(numerator) ** 40 * Fraction(2) ** (40 * exponent) <= Fraction(10) ** -n


def snr_lin_entry(code):
    """SNR_LIN of one code, rounded to the float format to nearest with ties to even."""
    n = SNR_CODE_OFFSET + code
    exponent = math.floor(-n * math.log2(10) / 40)
    while not _at_most_snr(n, 1, exponent):
        exponent -= 1
    while _at_most_snr(n, 1, exponent + 1):
        exponent += 1

    # largest 17-bit significand not above the value
    low, high = 1 << fp.FRAC_BITS, (1 << fp.SIG_BITS) - 1
    while low < high:
        middle = (low + high + 1) // 2
        if _at_most_snr(n, middle, exponent - fp.FRAC_BITS):
            low = middle
        else:
            high = middle - 1
    significand = low

    # round at the midpoint above it, ties to even
    half = Fraction(2 * significand + 1) ** 40 * Fraction(2) ** (40 * (exponent - fp.SIG_BITS))
    power = Fraction(10) ** -n
    if power > half or (power == half and significand & 1):
        significand += 1
    if significand >> fp.SIG_BITS:
        significand >>= 1
        exponent += 1
    return ((exponent + fp.BIAS) << fp.FRAC_BITS) | (significand & 0xFFFF)


# indexed by code - SNR_CODE_MIN
SNR_LIN = np.array([snr_lin_entry(code) for code in range(SNR_CODE_MIN, SNR_CODE_MAX + 1)], dtype=np.int64)


def snr_lin(code):
    return SNR_LIN[np.asarray(code, dtype=np.int64) - SNR_CODE_MIN]


def snr_lambdas(scale, codes):
    """lambda_k = mul(JOB_LAMBDA, SNR_LIN[c_k]) of each code, and its overflow flag."""
    return fp.mul(np.int64(scale), snr_lin(codes))


# RECONSTRUCTION OF V


def rebuild_v(phi_idx, psi_idx, nt, nc):
    """Bit-true V as (re, im) arrays of shape (groups, nt, nc), and an overflow flag.

    phi_idx[:, k, i] and psi_idx[:, l, i] are angle indices in units of 2*pi/1024.
    """
    groups = phi_idx.shape[0]
    re = np.zeros((groups, nt, nc), dtype=np.int64)
    im = np.zeros((groups, nt, nc), dtype=np.int64)
    re[:, np.arange(nc), np.arange(nc)] = fp.FP_ONE
    overflow = np.zeros(groups, dtype=bool)

    for i in reversed(range(min(nc, nt - 1))):
        # rotations
        for l in range(nt - 1, i, -1):
            s, c = sin_cos(psi_idx[:, l, i])
            s = s[:, None]
            c = c[:, None]
            for part in (re, im):
                x = part[:, i, :].copy()
                y = part[:, l, :].copy()
                cx, o1 = fp.mul(c, x)
                sy, o2 = fp.mul(s, y)
                sx, o3 = fp.mul(s, x)
                cy, o4 = fp.mul(c, y)
                part[:, i, :], o5 = fp.add(cx, fp.neg(sy))
                part[:, l, :], o6 = fp.add(sx, cy)
                overflow |= (o1 | o2 | o3 | o4 | o5 | o6).any(axis=-1)

        # phases
        for k in range(i, nt - 1):
            s, c = sin_cos(phi_idx[:, k, i])
            row, o = fp.cmul((re[:, k, :], im[:, k, :]), (c[:, None], s[:, None]))
            re[:, k, :], im[:, k, :] = row
            overflow |= o.any(axis=-1)
    return (re, im), overflow


# WEIGHTS


def row_lambdas(lam, k=NSTREAM):
    """lambda of each of the eight rows, from one value for every row or from one per row.

    lam is a scalar, an array whose last axis gives rows 0 up (K or 8 of them), or such an array per
    group. Rows past the values given are +0, since nothing reads them.
    """
    lam = np.asarray(lam, dtype=np.int64)
    if lam.ndim == 0:
        return np.full(NSTREAM, lam, dtype=np.int64)
    rows = lam.shape[-1]
    assert k <= rows <= NSTREAM, "a lambda for every row of the job"
    return np.pad(lam, [(0, 0)] * (lam.ndim - 1) + [(0, NSTREAM - rows)])


def antenna_frame(width, nt, frame=None):
    """Tree of the sums over antennas for vectors of `width` entries.

    The frame is the job's unless given. Entries at and above Nt are +0, and T16 over a vector
    whose beat 1 is +0 equals T8 over beat 0 bit for bit, so a vector wider than an F = 8 frame is
    summed with T16.
    """
    frame = job_frame(nt) if frame is None else frame
    assert frame in (FRAME_NARROW, FRAME_WIDE) and nt <= max(width, frame) <= NANT
    return max(width, frame)


def pad_antennas(x, width):
    """(re, im) padded with +0 on the antenna axis (-1) to `width` entries."""
    missing = width - x[0].shape[-1]
    if missing == 0:
        return x
    pad = [(0, 0)] * (x[0].ndim - 1) + [(0, missing)]
    return np.pad(x[0], pad), np.pad(x[1], pad)


def gram(h, k, nt, lam, frame=None):
    """G = H H^H + diag(lambda_r) on the K x K block, H padded to (groups, 8, F).

    lam is one lambda for every row or one per row (see row_lambdas). H may have 8 or 16 antenna
    columns, +0 from Nt up; the sums run on the job's frame unless one is given.
    """
    frame = antenna_frame(h[0].shape[-1], nt, frame)
    h = pad_antennas(h, frame)
    rows = (h[0][:, :, None, :], h[1][:, :, None, :])
    cols = (h[0][:, None, :, :], h[1][:, None, :, :])
    g, overflow = fp.cdot_frame(rows, cols, frame, conj_b=True)
    g = (g[0][:, :k, :k].copy(), g[1][:, :k, :k].copy())
    overflow = overflow[:, :k, :k]
    upper = np.triu(np.ones((k, k), dtype=bool))
    overflow = (overflow & upper).any(axis=(1, 2))

    diag, o = fp.add(np.diagonal(g[0], axis1=1, axis2=2), row_lambdas(lam, k)[..., :k])
    overflow |= o.any(axis=-1)
    g[0][:, np.arange(k), np.arange(k)] = diag

    # lower triangle mirrors the upper one
    lower = np.tril(np.ones((k, k), dtype=bool), -1)
    g[0][:, lower] = g[0].transpose(0, 2, 1)[:, lower]
    g[1][:, lower] = fp.neg(g[1].transpose(0, 2, 1)[:, lower])
    return g, overflow


def gauss_jordan(g, threshold):
    """In-place Gauss-Jordan of the specification. Returns X, flagged, overflow and the pivots."""
    re = g[0].copy()
    im = g[1].copy()
    groups, k, _ = re.shape
    flagged = np.zeros(groups, dtype=bool)
    overflow = np.zeros(groups, dtype=bool)
    others = np.arange(k)
    pivots = np.zeros((groups, k), dtype=np.int64)

    for p in range(k):
        d = re[:, p, p].copy()
        pivots[:, p] = d
        r, o = fp.recip(d)
        overflow |= o
        flagged |= ~(fp.to_float(d) > 0) | fp.less(d, threshold)

        keep = others != p
        pivot_row, o1 = fp.cscale((re[:, p, :], im[:, p, :]), r[:, None])
        column = (re[:, :, p].copy(), im[:, :, p].copy())
        product, o2 = fp.cmul((column[0][:, :, None], column[1][:, :, None]),
                              (pivot_row[0][:, None, :], pivot_row[1][:, None, :]))
        updated, o3 = fp.cadd((re, im), product, subtract=True)
        new_column, o4 = fp.cscale(column, fp.neg(r)[:, None])

        inner = keep[:, None] & keep[None, :]
        overflow |= (o1 & keep).any(axis=-1)
        overflow |= ((o2 | o3) & inner).any(axis=(1, 2))
        overflow |= (o4 & keep).any(axis=-1)

        re = np.where(inner, updated[0], re)
        im = np.where(inner, updated[1], im)
        re[:, p, keep] = pivot_row[0][:, keep]
        im[:, p, keep] = pivot_row[1][:, keep]
        re[:, keep, p] = new_column[0][:, keep]
        im[:, keep, p] = new_column[1][:, keep]
        re[:, p, p] = r
        im[:, p, p] = 0
    return (re, im), flagged, overflow, pivots


def identity(groups, k):
    re = np.zeros((groups, k, k), dtype=np.int64)
    re[:, np.arange(k), np.arange(k)] = fp.FP_ONE
    return re, np.zeros_like(re)


def pad_square(x, size=8):
    k = x[0].shape[-1]
    pad = [(0, 0), (0, size - k), (0, size - k)]
    return np.pad(x[0], pad), np.pad(x[1], pad)


@dataclass
class WeightResult:
    q11: np.ndarray  # (groups, F active antennas, 8 columns, 2) Q1.11 I and Q
    w: tuple  # corrected W before scaling, floats
    scale: np.ndarray  # s_c per group and column
    x: tuple
    flagged: np.ndarray
    overflow: np.ndarray
    saturated: np.ndarray  # saturated parts per group
    sources: dict = None  # overflow of steps 3 to 7 per group, by source
    operations: dict = None  # overflow of each operation of steps 3 to 7 that counts, by entry
    scale_limited: np.ndarray = None  # s'_c per group and column
    m: np.ndarray = None  # largest r(a) of each group
    limited: np.ndarray = None  # limit bit set and m above 1.0
    limit_overflow: np.ndarray = None  # overflow of the limit step that counts, per group
    ratio: np.ndarray = None  # r(a) of each active row, +0 past Nt
    limit_row: np.ndarray = None  # active row whose r(a) is m, the first of equal ones
    limit_underflow: np.ndarray = None  # a power, product or sum of the row's step fell below the range


def weights(h, k, nt, lam=0, threshold=0, gain=fp.FP_ONE, su=False, frobenius=False, limit=False,
            row_limits=None, frame=None):
    """Steps 1 to 7 of the weight computation for H of shape (groups, 8, F).

    lam is one lambda for every row or one per row (see row_lambdas). row_limits gives the
    JOB_ANT_LIMIT of each active row's physical antenna, in active-row order (see limit_step). The
    sums over antennas run on the job's frame unless one is given.
    """
    groups = h[0].shape[0]

    # G and its inverse
    g, overflow = gram(h, k, nt, lam, frame)
    x, flagged, o, _ = gauss_jordan(g, threshold)
    overflow = overflow | o
    if su:
        # An SU job bypasses steps 1 and 2: nothing is flagged and their overflows do not count.
        overflow = np.zeros_like(overflow)
        flagged = np.zeros_like(flagged)
    use_identity = flagged | su
    eye = identity(groups, k)
    x = (np.where(use_identity[:, None, None], eye[0], x[0]),
         np.where(use_identity[:, None, None], eye[1], x[1]))

    result = weight_product(h, x, use_identity, k, nt, lam, gain, frobenius, limit, row_limits, frame)
    result.flagged = flagged
    result.overflow = result.overflow | overflow
    return result


# Overflow sources of steps 3 to 7, in the order of the stages that raise them.
OVERFLOW_SOURCES = ("product", "residual", "correction", "norm", "limit", "output")
OPERATION_SOURCES = {
    "product": "product",
    "residual_product": "residual",
    "residual_sum": "residual",
    "residual_difference": "residual",
    "correction_product": "correction",
    "correction_sum": "correction",
    "power": "norm",
    "norm": "norm",
    "total": "norm",
    "root": "norm",
    "gain": "norm",
    "limit_recip": "limit",
    "limit_square": "limit",
    "limit_product": "limit",
    "limit_sum": "limit",
    "limit_ratio": "limit",
    "limit_root": "limit",
    "limit_scale": "limit",
    "output": "output",
}


def weight_product(h, x, use_identity, k, nt, lam=0, gain=fp.FP_ONE, frobenius=False, limit=False,
                   row_limits=None, frame=None):
    """Steps 3 to 7 for H (groups, 8, F) and X (groups, k, k) with use_identity per group.

    W, the corrected W and the words have F antenna rows. The residual products T and the column
    powers n_c sum over antennas on the job's frame unless one is given, and every other sum is T8.

    The overflow of each group is also split by source: the W products, the residual, the
    correction, the powers, norms, roots and gain multiplies, the limit step, and the scaling of
    the entries. The flags of each counted operation are kept by entry: [a][k] for the W products,
    [k][c] for the residual, [a][c] for the correction, the powers, the limit products and the
    scaling, [c] for the column norms, roots and gain multiplies, q(c) and s'_c, [a] for R, p(a)
    and r(a), and one flag a group for the Frobenius sum and rsqrt(m).
    """
    groups = h[0].shape[0]
    frame = antenna_frame(h[0].shape[-1], nt, frame)
    h = pad_antennas(h, frame)
    x8 = pad_square(x)
    sources = {name: np.zeros(groups, dtype=bool) for name in OVERFLOW_SOURCES}

    # W = H^H X
    hh = (h[0].transpose(0, 2, 1)[:, :, None, :], h[1].transpose(0, 2, 1)[:, :, None, :])
    xt = (x8[0].transpose(0, 2, 1)[:, None, :, :], x8[1].transpose(0, 2, 1)[:, None, :, :])
    w, o = fp.cdot8(xt, hh, conj_b=True)
    active = np.zeros((frame, 8), dtype=bool)
    active[:nt, :k] = True
    operations = {"product": o & active}

    # residual correction
    t, o1 = fp.cdot_frame((h[0][:, :, None, :], h[1][:, :, None, :]),
                          (w[0].transpose(0, 2, 1)[:, None, :, :], w[1].transpose(0, 2, 1)[:, None, :, :]), frame)
    xl, o2 = fp.cscale(x8, row_lambdas(lam, k)[..., :, None])
    s, o3 = fp.cadd(t, xl)
    delta = np.zeros((8, 8), dtype=np.int64)
    delta[np.arange(8), np.arange(8)] = fp.FP_ONE
    e, o4 = fp.cadd((np.broadcast_to(delta, s[0].shape), np.zeros_like(s[1])), s, subtract=True)
    live = np.zeros((8, 8), dtype=bool)
    live[:k, :k] = True
    e = (np.where(live, e[0], 0), np.where(live, e[1], 0))
    correction, o5 = fp.cdot8((w[0][:, :, None, :], w[1][:, :, None, :]),
                              (e[0].transpose(0, 2, 1)[:, None, :, :], e[1].transpose(0, 2, 1)[:, None, :, :]))
    corrected, o6 = fp.cadd(w, correction)
    counted = ~use_identity[:, None, None]
    operations["residual_product"] = (o1 | o2) & live & counted
    operations["residual_sum"] = o3 & live & counted
    operations["residual_difference"] = o4 & live & counted
    operations["correction_product"] = o5 & active & counted
    operations["correction_sum"] = o6 & active & counted
    skip = use_identity[:, None, None]
    w = (np.where(skip, w[0], corrected[0]), np.where(skip, w[1], corrected[1]))

    # normalisation
    rr, o1 = fp.mul(w[0], w[0])
    ii, o2 = fp.mul(w[1], w[1])
    power, o3 = fp.add(rr, ii)
    norm, o4 = fp.frame_sum(power.transpose(0, 2, 1), frame)
    used = np.arange(8) < k
    operations["power"] = (o1 | o2 | o3) & active
    operations["norm"] = o4 & used
    first = np.arange(8) == 0
    if frobenius:
        total, o = fp.sum8(np.where(used, norm, 0))
        operations["total"] = o
        root, o = fp.rsqrt(total)
        operations["root"] = o[:, None] & first
        root = np.repeat(root[:, None], 8, axis=1)
        scale, o = fp.mul(root, np.int64(gain))
        operations["gain"] = o & first
    else:
        operations["total"] = np.zeros(groups, dtype=bool)
        root, o = fp.rsqrt(norm)
        operations["root"] = o & used
        scale, o = fp.mul(root, np.int64(gain))
        operations["gain"] = o & used

    # power limits
    step = limit_step(w, scale, k, nt, row_limits, limit)
    operations.update(step.operations)

    # Q1.11
    q11, saturated, operations["output"] = output_q11(w, step.scale, k, nt)
    for name, flags in operations.items():
        source = OPERATION_SOURCES[name]
        sources[source] |= flags.reshape(groups, -1).any(axis=-1)
    overflow = np.zeros(groups, dtype=bool)
    for name in OVERFLOW_SOURCES:
        overflow |= sources[name]
    return WeightResult(q11, w, scale, x, np.zeros(groups, dtype=bool), overflow, saturated,
                        sources, operations, step.scale, step.m, step.limited, sources["limit"],
                        step.ratio, step.row, step.underflow)


def output_q11(w, scale, k, nt):
    """Step 7: each part of W[a][c] s_c in Q1.11 on the active entries.

    W has 8 or 16 antenna rows. Returns the words (groups, rows, 8, 2), the saturated parts of each
    group and the overflow of each entry's multiply.
    """
    active = np.zeros((w[0].shape[1], 8), dtype=bool)
    active[:nt, :k] = True
    scaled, o = fp.cscale(w, scale[:, None, :])
    qi, sat_i = fp.to_q11(scaled[0])
    qq, sat_q = fp.to_q11(scaled[1])
    qi = np.where(active, qi, 0)
    qq = np.where(active, qq, 0)
    saturated = ((sat_i & active).sum(axis=(1, 2)) + (sat_q & active).sum(axis=(1, 2)))
    return np.stack([qi, qq], axis=-1), saturated, o & active


# POWER LIMITS
# Bounds on the row norm of stored words and of interpolated weights.
LIMIT_EPSILON = 2.0 ** -12
STORED_ROUNDING = 2.0 ** -12
INTERPOLATED_ROUNDING = 2.0 ** -11


@dataclass
class LimitStep:
    scale: np.ndarray  # s'_c
    m: np.ndarray
    limited: np.ndarray
    ratio: np.ndarray  # r(a)
    row: np.ndarray  # active row that gives m
    underflow: np.ndarray  # per active row
    operations: dict  # counted overflow flags by operation

    @property
    def overflow(self):
        """The step's counted overflow of each group."""
        groups = self.m.shape[0]
        flags = [flags.reshape(groups, -1).any(axis=1) for flags in self.operations.values()]
        return np.any(flags, axis=0)


def limit_row_values(row_limits, nt, rows=None):
    """JOB_ANT_LIMIT of each active row padded to the job's frame with 1.0, the reset value.

    row_limits holds Nt encodings, or Nt a group as (groups, Nt). None gives 1.0 on every row.
    rows is the padded length, the job's frame unless given.
    """
    rows = job_frame(nt) if rows is None else rows
    if row_limits is None:
        return np.full(rows, fp.FP_ONE, dtype=np.int64)
    values = np.asarray(row_limits, dtype=np.int64) & fp.FP_MASK
    assert values.shape[-1] == nt, "a limit for every active row"
    pad = [(0, 0)] * (values.ndim - 1) + [(0, rows - nt)]
    return np.pad(values, pad, constant_values=fp.FP_ONE)


def limit_step(w, scale, k, nt, row_limits=None, limit=True):
    """s'_c of every group from W after step 4 (re, im of shape (groups, F, 8)) and s_c (groups, 8).

    Every value of the step is formed whatever the limit bit, so m and r(a) can be read for any
    job. Only a job with the bit set is limited or counts the step's overflow. The row powers p(a)
    sum over columns with T8 at either frame.
    """
    groups = scale.shape[0]
    width = w[0].shape[1]
    assert nt <= width
    rows = np.arange(width) < nt
    columns = np.arange(NSTREAM) < k
    active = rows[:, None] & columns[None, :]
    counted = bool(limit)

    # e(a, c), the powers that n_c sums
    real_square, _ = fp.mul(w[0], w[0])
    imag_square, _ = fp.mul(w[1], w[1])
    power, _ = fp.add(real_square, imag_square)

    # q(c) and the row sums
    square, o_square = fp.mul(scale, scale)
    terms, o_terms = fp.mul(power, square[:, None, :])
    terms = np.where(active, terms, 0)
    row_sum, o_sum = fp.sum8(terms)
    row_sum = np.where(rows, row_sum, 0)

    # r(a) against each row's limit
    recips, o_recip = fp.recip(limit_row_values(row_limits, nt, width))
    recips = np.broadcast_to(np.where(rows, recips, 0), (groups, width))
    ratio, o_ratio = fp.mul(row_sum, recips)
    ratio = np.where(rows, ratio, 0)

    # m and the compare with 1.0
    values = np.where(rows, fp.to_float(ratio), -np.inf)
    row = np.argmax(values, axis=1)
    m = ratio[np.arange(groups), row]
    limited = counted & (fp.to_float(m) > 1.0)

    # s'_c
    root, o_root = fp.rsqrt(m)
    reduced, o_reduced = fp.mul(scale, root[:, None])
    scale_limited = np.where(limited[:, None], reduced, scale)

    # underflow of the row's products
    # A sum of terms that are +0 or positive never falls below the range, so only products are watched.
    zero = fp.is_zero
    underflow = ((zero(real_square) & ~zero(w[0])) | (zero(imag_square) & ~zero(w[1]))) & active
    underflow = underflow.any(axis=2)
    underflow |= ((zero(square) & ~zero(scale)) & columns).any(axis=1)[:, None]
    underflow |= ((zero(terms) & ~zero(power) & ~zero(square)[:, None, :]) & active).any(axis=2)
    underflow |= zero(ratio) & ~zero(row_sum) & ~zero(recips)
    underflow &= rows

    operations = {
        "limit_recip": np.broadcast_to(o_recip & rows, (groups, width)) & counted,
        "limit_square": o_square & columns & counted,
        "limit_product": o_terms & active & counted,
        "limit_sum": o_sum & rows & counted,
        "limit_ratio": o_ratio & rows & counted,
        "limit_root": o_root & limited,
        "limit_scale": o_reduced & columns & limited[:, None],
    }
    return LimitStep(scale_limited, m, limited, ratio, row, underflow, operations)


def row_power_bound(limit, k, interpolated=False):
    """Bound on sqrt(P(a)) of a row whose antenna has this JOB_ANT_LIMIT encoding.

    The bound on stored words, or with interpolated set the looser one on interpolated weights.
    limit may be an array of encodings.
    """
    rounding = INTERPOLATED_ROUNDING if interpolated else STORED_ROUNDING
    value = fp.to_float(limit)
    return np.sqrt(value * (1 + LIMIT_EPSILON)) + np.sqrt(2 * k) * rounding


def row_power_floor(limit, k):
    """Lower bound on sqrt(P(a)) that the row giving m keeps in a limited group."""
    value = fp.to_float(limit)
    return np.sqrt(value * (1 - LIMIT_EPSILON)) - np.sqrt(2 * k) * STORED_ROUNDING


def row_powers(words, k=NSTREAM):
    """P(a) of every row: the sum of (I^2 + Q^2) / 2^22 over columns c < k.

    words is (..., 8 rows, 8 columns, 2) in Q1.11, stored words by physical antenna or the weights
    of tones. The sums are exact in float64.
    """
    words = np.asarray(words, dtype=np.int64)[..., :k, :]
    return (words ** 2).sum(axis=(-1, -2)) / float(1 << 22)


def stack_h(vs):
    """H (groups, 8, F) from each user's bit-true V (re, im) of shape (groups, nt, nc)."""
    groups = vs[0][0].shape[0]
    width = job_frame(max(v[0].shape[1] for v in vs))
    re = np.zeros((groups, 8, width), dtype=np.int64)
    im = np.zeros((groups, 8, width), dtype=np.int64)
    row = 0
    for v in vs:
        nt, nc = v[0].shape[1:]
        for n in range(nc):
            re[:, row, :nt] = v[0][:, :, n]
            im[:, row, :nt] = fp.neg(v[1][:, :, n])
            row += 1
    return re, im


def to_words(q11, ant_mask):
    """Place active antenna rows (groups, 8 or 16, 8, 2) at their physical antennas (groups, 16, 8, 2)."""
    q11 = np.asarray(q11)
    words = np.zeros((q11.shape[0], NANT) + q11.shape[2:], dtype=q11.dtype)
    physical = active_antennas(ant_mask)
    assert len(physical) <= q11.shape[1], "a row for every antenna"
    for a, p in enumerate(physical):
        words[:, p] = q11[:, a]
    return words


def word_hex(word):
    """3,072-bit weight word of one group as 768 hex digits."""
    value = 0
    for p in range(NANT):
        for c in range(NSTREAM):
            coef = (int(word[p, c, 0]) & 0xFFF) | ((int(word[p, c, 1]) & 0xFFF) << 12)
            value |= coef << (24 * (8 * p + c))
    return "%0768x" % value


# MEMORY


class Memory:
    BEAT = 16

    def __init__(self):
        self.beats = {}

    def write(self, address, data):
        for offset, byte in enumerate(data):
            beat, lane = divmod(address + offset, self.BEAT)
            self.beats.setdefault(beat * self.BEAT, bytearray(self.BEAT))[lane] = byte

    def read(self, address, length):
        out = bytearray(length)
        for offset in range(length):
            beat, lane = divmod(address + offset, self.BEAT)
            data = self.beats.get(beat * self.BEAT)
            if data is not None:
                out[offset] = data[lane]
        return bytes(out)

    def lines(self):
        for address in sorted(self.beats):
            yield "%x %s" % (address, bytes(reversed(self.beats[address])).hex())


# JOBS


# LAYOUT REGISTERS
LAYOUT_FIELDS_MASK = 0xFF
LAYOUT_BITS_MASK = 0x7FF  # header bits (26:16) and group bits (10:0)
LAYOUT_HEADER_LSB = 16
SNR_POS_LSB = 16
SNR_POS_MASK = 0x3FF
SNR_MODE_LSB = 28
SNR_MODE_MASK = 3
LAYOUT_CFG_STORED = LAYOUT_FIELDS_MASK | (LAYOUT_BITS_MASK << LAYOUT_HEADER_LSB)
LAYOUT_GROUP_STORED = LAYOUT_BITS_MASK | (SNR_POS_MASK << SNR_POS_LSB) | (SNR_MODE_MASK << SNR_MODE_LSB)

SNR_NONE, SNR_USER, SNR_STREAM, SNR_INVALID = range(4)
SNR_CODE_BITS = 8

# DESCRIPTOR ENTRIES
# The row's bit 3 sits in entry bit 3, which release 1.x kept reserved and wrote as 0.
DESC_ROWS = 16
PHI_MAX_ROW = 14
PSI_MAX_ROW = 15
PHI_MAX_WIDTH = 9
PSI_MAX_WIDTH = 7
FIELD_INVALID = 3


def entry_fields(entry):
    """(kind, width, row, col) of a 16-bit descriptor entry."""
    entry = int(entry)
    row = ((entry >> 7) & 7) | (((entry >> 3) & 1) << 3)
    return (entry >> 14) & 3, ((entry >> 10) & 15) + 1, row, (entry >> 4) & 7


def entry_word(kind, width, row=0, col=0):
    """The 16-bit entry of the given fields, reserved bits 2:0 clear."""
    return (kind << 14) | ((width - 1) << 10) | ((row & 7) << 7) | ((row >> 3) << 3) | (col << 4)


def entry_valid(entry):
    """The descriptor write check: an invalid entry is refused with BAD_ENTRY."""
    kind, width, row, col = entry_fields(entry)
    if kind == FIELD_PHI:
        return col <= row <= PHI_MAX_ROW and width <= PHI_MAX_WIDTH
    if kind == FIELD_PSI:
        return col < row <= PSI_MAX_ROW and width <= PSI_MAX_WIDTH
    return kind == FIELD_SKIP


@dataclass
class LayoutRegs:
    entries: list  # 16-bit descriptor entries
    header_bits: int
    group_bits: int
    snr_pos: int = 0
    snr_mode: int = SNR_NONE

    @property
    def num_fields(self):
        return len(self.entries)

    @property
    def cfg_word(self):
        """LAYOUT_CFG as written: field count and header bits."""
        return self.num_fields | (self.header_bits << LAYOUT_HEADER_LSB)

    @property
    def group_word(self):
        """LAYOUT_GROUP_BITS as written: group bits, SNR position and SNR mode."""
        return self.group_bits | (self.snr_pos << SNR_POS_LSB) | (self.snr_mode << SNR_MODE_LSB)

    def snr_codes(self, nc):
        """Codes a user of nc streams has in its header: 1 in mode 1, nc in mode 2, else None."""
        return {SNR_USER: 1, SNR_STREAM: nc}.get(self.snr_mode)


def layout_cfg_stored(value):
    """What LAYOUT_CFG keeps of a written value, and so what a read returns."""
    return value & LAYOUT_CFG_STORED


def layout_group_stored(value):
    """What LAYOUT_GROUP_BITS keeps of a written value, and so what a read returns."""
    return value & LAYOUT_GROUP_STORED


@dataclass
class UserCfg:
    address: int
    length: int
    layout: int
    nc: int


@dataclass
class Job:
    tag: int
    ant_mask: int
    users: list
    ngroups: int
    nfft_code: int = 0
    ng_code: int = 0
    slot: int = 0
    su: bool = False
    frobenius: bool = False
    lam: int = 0
    threshold: int = 0
    gain: int = fp.FP_ONE
    tsf: int = 0
    mmse: bool = False
    limit: bool = False
    ant_limit: tuple = (fp.FP_ONE,) * NANT  # JOB_ANT_LIMIT by physical antenna

    def __post_init__(self):
        # Cases of release 1.4 give the eight limits of antennas 0 to 7, the others keep their reset value.
        limits = list(self.ant_limit)
        assert len(limits) in (NLANE, NANT), "a limit for antennas 0 to 7 or for all 16"
        self.ant_limit = limits + [fp.FP_ONE] * (NANT - len(limits))

    @property
    def nt(self):
        return bin(self.ant_mask).count("1")

    @property
    def k(self):
        return sum(u.nc for u in self.users)

    @property
    def frame(self):
        """F: 8 up to eight antennas, 16 from 9 to 16."""
        return job_frame(self.nt)

    @property
    def period(self):
        return group_period(self.k, self.frame)

    @property
    def row_limits(self):
        """JOB_ANT_LIMIT of each active antenna, in active-row order."""
        return [int(self.ant_limit[p]) & fp.FP_MASK for p in active_antennas(self.ant_mask)]

    @property
    def ant_hi_word(self):
        """JOB_ANT_HI as staged: antennas 8 to 15."""
        return (self.ant_mask >> 8) & 0xFF

    @property
    def per_row_lambda(self):
        """lambda_k comes from the users' SNR codes: the MMSE bit is set and SU is not."""
        return self.mmse and not self.su

    @property
    def mode_word(self):
        """JOB_MODE as staged."""
        return ((self.ant_mask & 0xFF) | ((len(self.users) - 1) << 8) | (int(self.su) << 12)
                | (int(self.frobenius) << 13) | (int(self.mmse) << 14) | (int(self.limit) << 15) | (self.slot << 16)
                | (self.nfft_code << 20) | (self.ng_code << 24))


@dataclass
class JobResult:
    status: int
    bank: int = 0
    overflow: bool = False
    singular: int = 0
    weight_sat: int = 0
    words: np.ndarray = None  # (groups, 16 physical antennas, 8, 2)
    v: list = None
    h: tuple = None
    detail: WeightResult = None
    complete: bool = True
    codes: list = None  # SNR code of each row k < K, for a job with per-row lambda
    lambdas: np.ndarray = None  # lambda_k of each row k < K
    lambda_overflow: bool = False  # a conversion of a code overflowed
    limited: int = 0  # RESULT_LIMITED, words written for limited groups


def layout_bits(layout):
    """Bits that the fields of one group take, every entry type counted."""
    return sum(((entry >> 10) & 15) + 1 for entry in layout.entries[:layout.num_fields])


def snr_codes_fit(layout, nc):
    """A valid SNR mode whose codes lie inside the header, as an MMSE job needs of each user."""
    codes = layout.snr_codes(nc)
    return codes is not None and layout.snr_pos + SNR_CODE_BITS * codes <= layout.header_bits


def positive_limit(value):
    """A limit that a job with the limit bit accepts: sign clear and exponent not 0."""
    sign, exponent, _ = fp.fields(int(value) & fp.FP_MASK)
    return sign == 0 and exponent != 0


def check_job(job, layouts, tsf=0, csi_max_age=0xFFFFFFFF):
    """Dispatch checks in order of priority. Returns a status code."""
    nt = job.nt
    if (job.ant_mask == 0 or nt > SOUND_ANT_MAX or any(u.nc > nt for u in job.users) or job.k > 8 or job.k > nt
            or not 1 <= job.ngroups <= MAX_GROUPS or job.nfft_code > 4 or job.ng_code > 4
            or (job.su and len(job.users) > 1)
            or (job.limit and not all(positive_limit(value) for value in job.row_limits))):
        return JOB_BAD_MODE
    fields = 0
    for u in job.users:
        layout = layouts[u.layout]
        if (not 1 <= layout.num_fields <= MAX_FIELDS or not 1 <= layout.group_bits <= MAX_LAYOUT_BITS
                or layout.header_bits > MAX_LAYOUT_BITS or layout_bits(layout) > layout.group_bits):
            return JOB_BAD_LAYOUT
        fields += -(-layout.num_fields // 2)
        if job.per_row_lambda and not snr_codes_fit(layout, u.nc):
            return JOB_BAD_LAYOUT
    if fields > job.period:
        return JOB_BAD_LAYOUT
    for u in job.users:
        layout = layouts[u.layout]
        if u.length < -(-(layout.header_bits + job.ngroups * layout.group_bits) // 8):
            return JOB_SHORT_REPORT
    if ((tsf - job.tsf) & ((1 << 64) - 1)) > csi_max_age:
        return JOB_STALE
    return JOB_OK


def unpack_angles(data, layout, ngroups, nt, nc):
    """Angle indices of one user from its report bytes, and whether every angle was named."""
    bits = np.unpackbits(np.frombuffer(data, dtype=np.uint8), bitorder="little").astype(np.int64)
    m = min(nc, nt - 1)
    # Rows at or above Nt are read like any other and never used.
    phi = np.zeros((ngroups, DESC_ROWS, 8), dtype=np.int64)
    psi = np.zeros((ngroups, DESC_ROWS, 8), dtype=np.int64)
    named = set()
    starts = layout.header_bits + np.arange(ngroups) * layout.group_bits
    offset = 0
    for entry in layout.entries:
        kind, width, row, col = entry_fields(entry)
        positions = starts[:, None] + offset + np.arange(width)[None, :]
        code = (bits[positions] << np.arange(width)[None, :]).sum(axis=1)
        if kind == FIELD_PHI:
            phi[:, row, col] = phi_index(code, width)
            named.add((FIELD_PHI, row, col))
        elif kind == FIELD_PSI:
            psi[:, row, col] = psi_index(code, width)
            named.add((FIELD_PSI, row, col))
        offset += width
    needed = set()
    for i in range(m):
        needed |= {(FIELD_PHI, kk, i) for kk in range(i, nt - 1)}
        needed |= {(FIELD_PSI, l, i) for l in range(i + 1, nt)}
    rows = job_frame(nt)
    return phi[:, :rows], psi[:, :rows], needed <= named


def read_snr_codes(data, layout, nc):
    """SNR code of each of a user's nc streams from its report header, as signed integers."""
    count = layout.snr_codes(nc)
    bits = np.unpackbits(np.frombuffer(data, dtype=np.uint8), bitorder="little").astype(np.int64)
    codes = []
    for n in range(count):
        start = layout.snr_pos + SNR_CODE_BITS * n
        value = int((bits[start:start + SNR_CODE_BITS] << np.arange(SNR_CODE_BITS)).sum())
        codes.append(value - (1 << SNR_CODE_BITS) if value >> (SNR_CODE_BITS - 1) else value)
    return codes * nc if count == 1 else codes


def run_job(job, layouts, memory, tsf=0, csi_max_age=0xFFFFFFFF):
    """Weights and result of a job that gets its grant and no read error."""
    status = check_job(job, layouts, tsf, csi_max_age)
    if status != JOB_OK:
        return JobResult(status)

    vs = []
    codes = []
    complete = True
    overflow = np.zeros(job.ngroups, dtype=bool)
    for u in job.users:
        layout = layouts[u.layout]
        data = memory.read(u.address, -(-(layout.header_bits + job.ngroups * layout.group_bits) // 8))
        phi, psi, named = unpack_angles(data, layout, job.ngroups, job.nt, u.nc)
        complete &= named
        v, o = rebuild_v(phi, psi, job.nt, u.nc)
        overflow |= o
        vs.append(v)
        if job.per_row_lambda:
            codes += read_snr_codes(data, layout, u.nc)
    h = stack_h(vs)

    # regularization of each row
    lambda_overflow = False
    if job.per_row_lambda:
        lambdas, o = snr_lambdas(job.lam, codes)
        lambda_overflow = bool(o.any())
    else:
        codes = None
        lambdas = np.full(job.k, job.lam, dtype=np.int64)

    detail = weights(h, job.k, job.nt, lambdas, job.threshold, job.gain, job.su, job.frobenius, job.limit,
                     job.row_limits)
    return JobResult(
        status=JOB_OK,
        overflow=bool((overflow | detail.overflow).any()) or lambda_overflow,
        singular=int(detail.flagged.sum()),
        weight_sat=int(detail.saturated.sum()),
        words=to_words(detail.q11, job.ant_mask),
        v=vs,
        h=h,
        detail=detail,
        complete=complete,
        codes=codes,
        lambdas=lambdas,
        lambda_overflow=lambda_overflow,
        limited=int(detail.limited.sum()),
    )


def result_info(job, result):
    return (job.tag | (result.status << 8) | (result.bank << 12) | (1 << 13)
            | (int(result.overflow) << 14) | (result.singular << 16))


# TX VECTORS AND BANKS


@dataclass
class TxVector:
    bank: int
    nfft_code: int
    ant_mask: int
    users: list  # job user of each PPDU user
    nss: list
    count: int = None  # txv_users when it differs from the lists

    @property
    def user_count(self):
        return len(self.users) if self.count is None else self.count

    def user_field(self):
        return sum((u & 7) << (3 * j) for j, u in enumerate(self.users[:8]))

    def nss_field(self):
        return sum((n & 7) << (3 * j) for j, n in enumerate(self.nss[:8]))


@dataclass
class BankMeta:
    tag: int
    tsf: int
    ant_mask: int
    nc: list
    nfft_code: int
    ng_code: int
    ngroups: int
    slot: int
    su: bool

    @property
    def k(self):
        return sum(self.nc)


def meta_of(job):
    return BankMeta(job.tag, job.tsf, job.ant_mask, [u.nc for u in job.users], job.nfft_code,
                    job.ng_code, job.ngroups, job.slot, job.su)


@dataclass
class PpduCfg:
    muted: bool
    bank: int = 0
    slot: int = 0
    nfft_code: int = 0
    ant_mask: int = 0
    lane_column: dict = field(default_factory=dict)  # input lane -> W column
    shift: int = TONE_SHIFT_RESET
    ngroups: int = 0


MUTED = PpduCfg(muted=True)


class BankTable:
    """Bank states, the pending TX-vector queue and commit, at transaction level."""

    def __init__(self):
        self.state = [BANK_EMPTY, BANK_EMPTY]
        self.meta = [None, None]
        self.words = [None, None]
        self.active = 0
        self.pending = deque()
        self.current = MUTED
        self.tone_shift = TONE_SHIFT_RESET
        self.csi_max_age = 0xFFFFFFFF
        self.muted_count = 0
        self.refused_count = 0

    def reset(self):
        """Reset of the block: the weight RAM keeps its words, every state returns to reset."""
        words = self.words
        self.__init__()
        self.words = words

    @property
    def shadow(self):
        return 1 - self.active

    def check(self, txv, tsf=0):
        count = txv.user_count
        nss = txv.nss[:count]
        if (not 1 <= count <= 8 or any(n == 0 or n > 4 for n in nss) or sum(nss) > 8
                or txv.nfft_code > 4 or txv.ant_mask == 0):
            return TXV_MALFORMED
        state = self.state[txv.bank]
        if state == BANK_WRITING:
            return TXV_BUSY
        if state == BANK_EMPTY:
            return TXV_EMPTY
        meta = self.meta[txv.bank]
        if ((tsf - meta.tsf) & ((1 << 64) - 1)) > self.csi_max_age:
            return TXV_STALE
        if (txv.nfft_code != meta.nfft_code or txv.ant_mask != meta.ant_mask
                or any(u >= len(meta.nc) for u in txv.users[:count])
                or len(set(txv.users[:count])) != count
                or any(n != meta.nc[u] for u, n in zip(txv.users, nss))):
            return TXV_MODE
        if len(self.pending) >= TXV_QUEUE_DEPTH:
            return TXV_FULL
        return TXV_OK

    def present(self, txv, tsf=0):
        """Check a TX vector and queue it when accepted. Returns (accept, code)."""
        code = self.check(txv, tsf)
        if code == TXV_OK:
            self.pending.append(txv)
        else:
            self.refused_count += 1
        return code == TXV_OK, code

    def names_shadow(self):
        return any(t.bank == self.shadow for t in self.pending)

    def grantable(self):
        return self.state[self.shadow] in (BANK_EMPTY, BANK_USED) and not self.names_shadow()

    def grant(self):
        assert self.grantable()
        bank = self.shadow
        self.state[bank] = BANK_WRITING
        return bank

    def finish(self, bank, job, result):
        assert self.state[bank] == BANK_WRITING
        result.bank = bank
        if result.status == JOB_OK:
            self.state[bank] = BANK_READY
            self.meta[bank] = meta_of(job)
            self.words[bank] = result.words
        else:
            self.state[bank] = BANK_EMPTY

    def release(self, bank):
        if bank != self.active and self.state[bank] != BANK_WRITING and not any(t.bank == bank for t in self.pending):
            self.state[bank] = BANK_EMPTY

    def cancel(self):
        self.pending.clear()

    def commit(self):
        """PPDU start: the head of the queue becomes the current configuration."""
        if not self.pending:
            self.current = MUTED
            self.muted_count += 1
            return self.current
        txv = self.pending.popleft()
        if txv.bank != self.active:
            self.active = txv.bank
        if self.state[self.active] == BANK_READY:
            self.state[self.active] = BANK_USED
        meta = self.meta[txv.bank]
        lanes = {}
        lane = 0
        for user, nss in zip(txv.users[:txv.user_count], txv.nss):
            first = sum(meta.nc[:user])
            for q in range(nss):
                lanes[lane] = first + q
                lane += 1
        self.current = PpduCfg(False, txv.bank, meta.slot, txv.nfft_code, txv.ant_mask, lanes,
                               self.tone_shift, meta.ngroups)
        return self.current


# TABLE LOCKS


def locked_slots(table, job_slots=(), replaced=None):
    """Tone-map slots that refuse APB access.

    job_slots: slots of queued and running jobs. replaced: the configuration that a commit replaced
    within the last L cycles, if any.
    """
    slots = set(job_slots)
    for bank in range(2):
        if table.state[bank] in (BANK_READY, BANK_USED):
            slots.add(table.meta[bank].slot)
    for txv in table.pending:
        slots.add(table.meta[txv.bank].slot)
    for cfg in (table.current, replaced):
        if cfg is not None and not cfg.muted:
            slots.add(cfg.slot)
    return slots


# TONE MAPS
# APB form of an entry. Only these fields are stored, the reserved bits read back as zero.
TMAP_GROUP_MASK = 0x3FF
TMAP_OCCUPIED_BIT = 11
TMAP_ALPHA_LSB = 16
ALPHA_W = 8
ALPHA_MASK = (1 << ALPHA_W) - 1
TMAP_STORED_MASK = (ALPHA_MASK << TMAP_ALPHA_LSB) | (1 << TMAP_OCCUPIED_BIT) | TMAP_GROUP_MASK
VERSION_VALUE = 0x00020001


def tmap_value(occupied, group, alpha=0):
    return ((int(occupied) & 1) << TMAP_OCCUPIED_BIT) | (group & TMAP_GROUP_MASK) | (
        (alpha & ALPHA_MASK) << TMAP_ALPHA_LSB)


def tmap_stored(value):
    """What a slot keeps of a written entry, and so what a read returns."""
    return value & TMAP_STORED_MASK


def tmap_fields(entry):
    """(occupied, group, alpha) of entries, scalars or arrays."""
    entry = np.asarray(entry, dtype=np.int64)
    occupied = ((entry >> TMAP_OCCUPIED_BIT) & 1) == 1
    return occupied, entry & TMAP_GROUP_MASK, (entry >> TMAP_ALPHA_LSB) & ALPHA_MASK


def forced_alpha(group, alpha, ngroups):
    """alpha of the tone after forcing: 0 where group g + 1 is not in the bank."""
    group = np.asarray(group, dtype=np.int64)
    return np.where(group + 1 >= ngroups, 0, np.asarray(alpha, dtype=np.int64))


def interpolate(w0, w1, alpha):
    """w0 + ((alpha * (w1 - w0) + 128) >>> 8) on every real part; alpha broadcasts against the words."""
    w0 = np.asarray(w0, dtype=np.int64)
    w1 = np.asarray(w1, dtype=np.int64)
    return w0 + ((np.asarray(alpha, dtype=np.int64) * (w1 - w0) + 128) >> 8)


def tone_weights(words, group, alpha, live, ngroups):
    """Weights of each tone: (n, 16, 8, 2) from the bank's words, entry groups and alphas.

    The word of group g + 1 is read only where the forced alpha is nonzero, so a bank written with
    fewer groups, or an unwritten word, never reaches the result.
    """
    group = np.asarray(group, dtype=np.int64)
    alpha = np.where(live, forced_alpha(group, alpha, ngroups), 0)
    first = np.where(live, group, 0)
    blend = alpha != 0
    w0 = words[first]
    w1 = words[np.where(blend, first + 1, first)]
    return interpolate(w0, w1, alpha[:, None, None, None])


# TONE PATH


@dataclass
class ToneCounts:
    range_errors: int = 0
    saturated: int = 0


def precode(cfg, words, tone_map, tone_index, lanes, counts=None):
    """Outputs of valid tones of one PPDU configuration.

    tone_index: (n,) tone indices; lanes: (n, 8, 2) input I and Q; words: the bank's words;
    tone_map: the slot's 4,096 entries. Returns (n, 16, 2) antenna I and Q.
    """
    tone_index = np.asarray(tone_index, dtype=np.int64)
    lanes = np.asarray(lanes, dtype=np.int64)
    n = tone_index.shape[0]
    out = np.zeros((n, NANT, 2), dtype=np.int64)
    if cfg.muted:
        return out
    in_range = tone_index < nfft_tones(cfg.nfft_code)
    entry = np.asarray(tone_map, dtype=np.int64)[tone_index & (NTONE - 1)]
    occupied, group, alpha = tmap_fields(entry)
    live = in_range & occupied & (group < cfg.ngroups)
    if counts is not None:
        counts.range_errors += int((~in_range).sum())

    w = tone_weights(words, group, alpha, live, cfg.ngroups)
    acc = np.zeros((n, NANT, 2), dtype=np.int64)
    for lane, column in cfg.lane_column.items():
        xr = lanes[:, lane, 0][:, None]
        xi = lanes[:, lane, 1][:, None]
        wr = w[:, :, column, 0]
        wi = w[:, :, column, 1]
        acc[:, :, 0] += xr * wr - xi * wi
        acc[:, :, 1] += xr * wi + xi * wr
    shifted = round_shift(acc, cfg.shift)
    clipped = np.clip(shifted, -32768, 32767)
    mask = np.array([(cfg.ant_mask >> p) & 1 for p in range(NANT)], dtype=bool)
    clipped = np.where(mask[None, :, None], clipped, 0)
    saturated = ((shifted != clipped) & mask[None, :, None]).any(axis=(1, 2)) & live
    if counts is not None:
        counts.saturated += int(saturated.sum())
    out[live] = clipped[live]
    return out


def round_shift(y, shift):
    if shift == 0:
        return y
    return (y + (1 << (shift - 1))) >> shift


def tuser(tone, symbol_start=False, ppdu_start=False):
    return (tone & 0xFFF) | (int(symbol_start) << 12) | (int(ppdu_start) << 13)
