from dataclasses import dataclass, field
from fractions import Fraction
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
MAX_PASSES = 7

# TIME
SEL_CHECK_BASE = 8  # SEL_CHECK_LAT = 8 + C
SEL_STORE_BASE = 104  # SEL_STORE = 104 + 2P
SEL_STORE_PER_PERIOD = 2
METRIC_BASE = 64
ARGMAX_BASE = 8
NORM_BASE = 64
PROJECTION_BASE = 64

# RULE
ALPHA2_RESET = 126 << fp.FRAC_BITS  # 0.5
FLOOR_EXPONENT = 107  # 2^-20
CUT_MASK = fp.FP_MASK & ~0xFF

# Stop reasons of the last iteration.
STOP_NO_ACTIVE = "no_active"  # no candidate active at the argmax
STOP_MIN_METRIC = "min_metric"  # cut(M(c*)) <= SEL_MIN_METRIC
STOP_U_LIMIT = "u_limit"  # U_LIMIT users chosen
STOP_NONE_LEFT = "none_left"  # a candidate was chosen and none is active after it


# SNR_POW


def snr_pow_entry(code):
    """SNR_POW of one code, 10^((22 + code/4)/10) rounded to the float format, ties to even."""
    raise NotImplementedError


SNR_POW = None  # indexed by code + 128


def snr_pow(code):
    """SNR_POW of codes, scalars or arrays of signed integers."""
    raise NotImplementedError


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
        raise NotImplementedError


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
        return (self.ant_mask | (((self.users - 1) & 7) << 8) | (int(self.su) << 12)
                | (int(self.frobenius) << 13) | (int(self.mmse) << 14) | (int(self.limit) << 15)
                | (self.slot << 16) | (1 << 18) | (self.nfft_code << 20) | (self.ng_code << 24))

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
    period: int  # P = 8K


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
    cycles_doorbell: int = 0  # T_sel, or the refusal time
    cycles_dispatch: int = 0
    rows: tuple = None  # r(c, j, s) as (re, im) of shape (C, 4, S, 8)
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
        raise NotImplementedError

    @property
    def order_words(self):
        """(RESULT_SEL_ORDER0, RESULT_SEL_ORDER1)."""
        raise NotImplementedError

    def info_word(self, job):
        """RESULT_INFO: tag, status, bank 0, valid, float overflow, no singular group."""
        raise NotImplementedError


# CHECKS AND PASSES


def candidate_streams(job, table):
    """Nc(c) of the job's candidates c < C."""
    return [cand.nc for cand in table.candidates[:job.c]]


def check_selection(job, table, layouts, tsf=0, csi_max_age=0xFFFFFFFF):
    """Checks of a selection job in order of priority. Returns a status code of czf_model."""
    raise NotImplementedError


def passes(job, table):
    """Passes of the job's candidates as SelPass, packed in index order."""
    raise NotImplementedError


# TIME


def pass_time(period, s_last, skipped=0):
    """Cycles of one pass, T0 + (s_last + d) P + SEL_STORE."""
    raise NotImplementedError


def sel_time(c, s, n, periods, s_last, argmaxes, rows, skipped=None):
    """T_sel, doorbell access to the first cycle of irq, of a job that passes its checks.

    periods: P of each pass. argmaxes: argmax steps A. rows: R_j of every projection, one entry a
    stream of each chosen candidate whose iteration went on past its argmax. skipped: slots skipped
    in each pass, none if not given.
    """
    raise NotImplementedError


def refused_time(c):
    """Doorbell access to irq of a selection job that fails its checks on an idle engine, 11 + C."""
    raise NotImplementedError


# RULE


def row_norms(rows):
    """n(x) of rows (re, im) with eight entries on the last axis, and the overflow of each."""
    raise NotImplementedError


def t16(terms):
    """T16 over the last axis, up to 16 terms, absent ones +0. Returns the sum and overflow."""
    raise NotImplementedError


def cut(x):
    """x with fraction bits 7:0 cleared."""
    raise NotImplementedError


def select_rows(rows, nc, weights, u_limit, k_limit, alpha2, min_metric):
    """The rule on rows r(c, j, s) given as (re, im) of shape (C, 4, S, 8).

    nc: Nc(c) of each candidate. weights: (C, 4) w(c, j) encodings. Rows of streams j >= Nc(c) are
    not read. Returns a SelOutcome with the order of choice and the trace of every iteration.
    """
    raise NotImplementedError


def candidate_rows(job, table, layouts, memory):
    """Rows r(c, j, s), SNR codes and reconstruction flags of the job's candidates from their reports.

    Returns (rows, codes, overflow, complete): rows as in select_rows, codes per candidate (None
    without SNR weighting), the overflow of the reconstruction of groups 0 to s_last, and whether every
    descriptor named all its angles.
    """
    raise NotImplementedError


def run_selection(job, table, layouts, memory, tsf=0, csi_max_age=0xFFFFFFFF, skipped=None):
    """Result of a selection job whose doorbell finds the engine idle and that sees no read error.

    skipped: slots skipped in each pass, none if not given. A refused job gives its status, no choice
    and the refusal time.
    """
    raise NotImplementedError
