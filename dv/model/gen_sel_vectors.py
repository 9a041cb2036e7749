#!/usr/bin/env python3
import argparse
import os

import numpy as np

import czf_channel as ch
import czf_float as fp
import czf_model as model
import czf_select as sel

NLANE = 8
NGROUPS = 1024
MAX_NT = 16

# Fixed parts of the steps at F = 16, where each pass drains through the beat sums of the dot
# product and of the energy, 4 cycles each. They stand in for the model's until it gives them,
# and must equal them once it does.
WIDE_BASES = dict(metric=72, norm=64, projection=72)


def step_bases(frame):
    bases = dict(sel.STEP_BASES[frame])
    if frame == model.FRAME_WIDE:
        for step, value in WIDE_BASES.items():
            if bases[step] is None:
                bases[step] = value
            elif bases[step] != value:
                raise ValueError("the model's %s base at F = 16 is %d, czf_sel's %d" % (
                    step, bases[step], value))
    return bases

ABORT_NONE = 0
ABORT_FLUSH = 1
ABORT_RESET = 2

# stop_reason of czf_sel's control part
STOP_CODES = {sel.STOP_NO_ACTIVE: 0, sel.STOP_MIN_METRIC: 1, sel.STOP_U_LIMIT: 2, sel.STOP_NONE_LEFT: 3}
EVENTS = ("floor", "tie", "cut_tie", "drop", "drop_partial")


def hex_float(x):
    return "%07x" % int(x)


def value(x):
    return float(fp.to_float(np.int64(x)))


# EXPECTED RESULTS
# The rule of the selection model on the rows, and what the testbench checks of it: the choice,
# the stop reason, the cycles from iterate to done, and how often each event of czf_sel's control
# part has cause to fire.


class Expected:
    def __init__(self, outcome, nc, samples, frame):
        self.outcome = outcome
        self.chosen = list(outcome.order)
        self.chosen_streams = outcome.streams
        self.stop = STOP_CODES[outcome.stop]
        self.overflow = bool(outcome.overflow)
        self.iterations = outcome.iterations
        self.dropped = [c for step in outcome.iterations for c in step.dropped]
        row = sel.ROW_CYCLES[frame]
        bases = step_bases(frame)
        self.cycles = (row * samples * sum(nc) + bases["metric"]
                       + len(outcome.iterations) * (len(nc) + sel.ARGMAX_BASE)
                       + sum((row * samples + bases["norm"])
                             + (row * samples * projection.rows + bases["projection"])
                             for step in outcome.iterations for projection in step.projections))
        self.events = self.count_events(nc)

    def count_events(self, nc):
        """Events from the trace. A tie needs the uncut M(c), which the trace gives by stream, so
        M(c) is formed again from E0 and the M_after of each candidate's last projection."""
        events = dict.fromkeys(EVENTS, 0)
        streams = {c: [int(m) for m in self.outcome.e0[c]] for c in range(len(nc))}
        for step in self.iterations:
            if step.active:
                terms = np.array([streams[c] for c in step.active], dtype=np.int64)
                uncut, _ = sel.candidate_metric(terms)
                uncut = dict(zip(step.active, (int(m) for m in uncut)))
                if any(int(sel.cut(uncut[c])) != step.metrics[c] for c in step.active):
                    raise ValueError("M(c) formed again differs from the trace")
                best = max(step.active, key=lambda c: (value(step.metrics[c]), -c))
                tied = [c for c in step.active if c != best and step.metrics[c] == step.metrics[best]]
                if tied:
                    events["tie"] += 1
                    events["cut_tie"] += int(any(uncut[c] != uncut[best] for c in tied))
            for projection in step.projections:
                events["floor"] += len(projection.floored)
            for c, hits in step.dropped.items():
                events["drop"] += 1
                events["drop_partial"] += int(len(hits) < nc[c])
            for c, after in step.m_after.items():
                if c not in step.dropped:
                    streams[c] = list(after) + [0] * (sel.MAX_CANDIDATE_STREAMS - nc[c])
        return events

    def metrics(self, iteration=None):
        """Cut M(c) of every active candidate at one argmax, or at all of them."""
        steps = self.iterations if iteration is None else [self.iterations[iteration]]
        return [m for step in steps for m in step.metrics.values()]


def select(columns, nc, weights, u_limit, k_limit, alpha2, min_metric):
    """The rule on V's columns (N, S, F) by global stream: row r(c, j, s) is the conjugate of
    column j of candidate c at sample s."""
    count = len(nc)
    samples = columns[0].shape[1]
    frame = columns[0].shape[2]
    shape = (count, sel.MAX_CANDIDATE_STREAMS, samples, frame)
    re = np.zeros(shape, dtype=np.int64)
    im = np.zeros(shape, dtype=np.int64)
    w = np.full((count, sel.MAX_CANDIDATE_STREAMS), fp.FP_ONE, dtype=np.int64)
    stream = 0
    for c, n in enumerate(nc):
        re[c, :n] = columns[0][stream:stream + n]
        im[c, :n] = fp.neg(columns[1][stream:stream + n])
        w[c, :n] = weights[stream:stream + n]
        stream += n
    outcome = sel.select_rows((re, im), nc, w, u_limit, k_limit, alpha2, min_metric, frame)
    return Expected(outcome, nc, samples, frame)


# JOBS


class UnitJob:
    def __init__(self, kind, nt, nc, samples, u_limit, k_limit, snr=False, codes=None,
                 alpha2=0.5, min_metric=0.0):
        self.kind = kind
        self.nt = nt
        self.nc = list(nc)
        self.samples = list(samples)
        self.u_limit = u_limit
        self.k_limit = k_limit
        self.snr = snr
        self.codes = codes if codes is not None else [[0] * n for n in self.nc]
        self.alpha2 = int(fp.from_float(alpha2)) if isinstance(alpha2, float) else int(alpha2)
        self.min_metric = (int(fp.from_float(min_metric)) if isinstance(min_metric, float)
                           else int(min_metric))
        self.columns = None
        self.abort = (ABORT_NONE, 0, 0)
        self.result = None

    @property
    def cands(self):
        return len(self.nc)

    @property
    def streams(self):
        return sum(self.nc)

    @property
    def frame(self):
        return model.job_frame(self.nt)

    def weights(self):
        weights = []
        for c, n in enumerate(self.nc):
            for j in range(n):
                weights.append(int(sel.snr_pow(self.codes[c][j])) if self.snr else fp.FP_ONE)
        return weights

    def passes(self):
        """(first candidate, candidates, first stream, streams) of each pass, as the model packs
        them."""
        job = sel.SelJob(tag=0, ant_mask=(1 << self.nt) - 1, c=self.cands, s=len(self.samples))
        table = sel.SelTable([sel.SelCandidate(0, 0, 0, n) for n in self.nc], self.samples)
        return [(run.candidates[0], len(run.candidates), run.first_stream, run.k)
                for run in sel.passes(job, table)]

    def check(self):
        if not 1 <= self.cands <= sel.MAX_CANDIDATES or self.streams > sel.MAX_STREAMS:
            raise ValueError("candidates or streams out of range")
        if any(n < 1 or n > min(4, self.nt) for n in self.nc):
            raise ValueError("a candidate has more streams than Nt")
        if not 1 <= self.k_limit <= min(self.nt, 8) or not 1 <= self.u_limit <= 8:
            raise ValueError("limits out of range")
        if not 1 <= len(self.samples) <= sel.MAX_SAMPLES or any(
                b <= a for a, b in zip(self.samples, self.samples[1:])) or self.samples[-1] >= NGROUPS:
            raise ValueError("samples not strictly increasing")
        sign, exponent, _ = fp.fields(self.alpha2)
        if sign or exponent == 0 or exponent >= 127:
            raise ValueError("alpha2 not a positive float below 1.0")
        sign, exponent, _ = fp.fields(self.min_metric)
        if sign and exponent:
            raise ValueError("negative minimum metric")
        if len(self.passes()) > sel.MAX_PASSES:
            raise ValueError("more than seven passes")
        if self.columns[0].shape != (self.streams, len(self.samples), self.frame):
            raise ValueError("columns of the wrong shape")
        if (self.columns[0][:, :, self.nt:] != 0).any() or (self.columns[1][:, :, self.nt:] != 0).any():
            raise ValueError("entries at or above Nt are not +0")

    def evaluate(self):
        self.check()
        self.result = select(self.columns, self.nc, self.weights(), self.u_limit, self.k_limit,
                             self.alpha2, self.min_metric)
        return self.result

    def lines(self):
        r = self.result
        order = r.chosen + [0] * (8 - len(r.chosen))
        out = ["job %s %d %d %d %d %d %d %s %s %d %d %d %d" % (
            self.kind, self.cands, len(self.samples), self.u_limit, self.k_limit, int(self.snr),
            self.nt, hex_float(self.alpha2), hex_float(self.min_metric), self.abort[0],
            self.abort[1], self.abort[2], len(self.passes()))]
        out.append("samples " + " ".join(str(s) for s in self.samples))
        for c, n in enumerate(self.nc):
            codes = list(self.codes[c]) + [0] * (4 - n)
            out.append("cand %d %d %s" % (c, n, " ".join(str(code & 0xFF) for code in codes)))
        for first, count, stream, streams in self.passes():
            out.append("pass %d %d %d %d" % (first, count, stream, streams))
        for stream in range(self.streams):
            for s in range(len(self.samples)):
                entries = []
                for a in range(self.frame):
                    entries.append(hex_float(self.columns[0][stream, s, a]))
                    entries.append(hex_float(self.columns[1][stream, s, a]))
                out.append("col %d %d %s" % (stream, s, " ".join(entries)))
        out.append("expect %d %d %s %d %d %d %d %d %d %d %d" % (
            len(r.chosen), r.chosen_streams, " ".join(str(c) for c in order), int(r.overflow),
            r.stop, r.cycles, r.events["floor"], r.events["tie"], r.events["cut_tie"],
            r.events["drop"], r.events["drop_partial"]))
        out.append("end")
        return out


# COLUMNS


def pack(values, nt):
    """Columns (N, S, F) from complex values (N, S, nt)."""
    values = np.asarray(values, dtype=complex)
    re = np.zeros(values.shape[:2] + (model.job_frame(nt),), dtype=np.int64)
    im = np.zeros_like(re)
    re[:, :, :nt] = fp.from_float(values.real)
    im[:, :, :nt] = fp.from_float(values.imag)
    return re, im


def unpack(columns, nt):
    return fp.to_complex(columns)[:, :, :nt]


def reported_v(rng, nt, nc, groups, correlated=False):
    """Bit-true V as czf_givens rebuilds it, (groups, nt, nc) complex."""
    if nt == 1:
        return np.ones((groups, 1, 1), dtype=complex)
    make = ch.correlated if correlated else ch.rayleigh
    v = ch.steering(make(rng, groups, nc, nt), nc)
    codebook = ch.CODEBOOKS[int(rng.integers(0, 2))]
    phi, psi = ch.decompose(v)
    phi_code, psi_code = ch.quantise(phi, psi, codebook)
    indices = model.angle_indices(phi_code, psi_code, nt, nc, codebook)
    (re, im), overflow = model.rebuild_v(*indices, nt, nc)
    if overflow.any():
        raise ValueError("reconstruction overflows")
    return fp.to_complex((re, im))


def reported_columns(rng, nt, nc, samples):
    """Columns of every candidate from reconstructed V, as (N, S, F). The candidates of one width
    are rebuilt together."""
    correlated = bool(rng.integers(0, 2))
    first = np.cumsum([0] + list(nc))
    values = np.zeros((first[-1], samples, nt), dtype=complex)
    for width in sorted(set(nc)):
        owners = [c for c, n in enumerate(nc) if n == width]
        v = reported_v(rng, nt, width, len(owners) * samples, correlated)
        v = v.reshape(len(owners), samples, nt, width)
        for position, c in enumerate(owners):
            values[first[c]:first[c + 1]] = v[position].transpose(2, 0, 1)
    re = np.zeros((first[-1], samples, model.job_frame(nt)), dtype=np.int64)
    im = np.zeros_like(re)
    # V is exact in the format already, so this packs without rounding.
    re[:, :, :nt] = fp.from_float(values.real)
    im[:, :, :nt] = fp.from_float(values.imag)
    return re, im


def unit_columns(rng, count, samples, nt):
    """Random unit columns, (count, S, nt) complex."""
    values = rng.standard_normal((count, samples, nt)) + 1j * rng.standard_normal((count, samples, nt))
    return values / np.linalg.norm(values, axis=-1, keepdims=True)


def random_samples(rng, count, span):
    return sorted(int(s) for s in rng.choice(span, size=count, replace=False))


def split_streams(rng, nt, cands, total=sel.MAX_STREAMS, widest=4):
    widest = min(widest, nt)
    nc = []
    for c in range(cands):
        room = total - sum(nc) - (cands - c - 1)
        nc.append(int(rng.integers(1, min(widest, room) + 1)))
    return nc


def random_codes(rng, nc):
    codes = []
    for n in nc:
        if rng.integers(0, 2):
            codes.append([int(rng.integers(-128, 128))] * n)
        else:
            codes.append([int(rng.integers(-128, 128)) for _ in range(n)])
    return codes


ALPHAS = (0.5, 0.25, 0.75, 0.9, 0.125, 1 - 2.0 ** -16, 2.0 ** -10)


def random_job(rng, kind="random", cands=None, samples=None, nt=None, u_limit=None, k_limit=None,
               snr=None, widest=4, span=None):
    nt = int(rng.integers(1, 9)) if nt is None else nt
    cands = int(rng.integers(1, 33)) if cands is None else cands
    samples = int(rng.integers(1, 17)) if samples is None else samples
    span = samples + int(rng.integers(0, 24)) if span is None else span
    nc = split_streams(rng, nt, cands, widest=widest)
    snr = bool(rng.integers(0, 2)) if snr is None else snr
    job = UnitJob(kind, nt, nc, random_samples(rng, samples, span),
                 int(rng.integers(1, 9)) if u_limit is None else u_limit,
                 int(rng.integers(1, min(nt, 8) + 1)) if k_limit is None else k_limit,
                 snr=snr, codes=random_codes(rng, nc),
                 alpha2=ALPHAS[int(rng.integers(0, len(ALPHAS)))])
    job.columns = reported_columns(rng, nt, nc, samples)
    job.evaluate()
    # a threshold under some of the metrics chosen
    metrics = sorted(job.result.metrics())
    if rng.integers(0, 4) == 0 and metrics:
        job.min_metric = metrics[int(rng.integers(0, len(metrics)))]
        job.evaluate()
    return job


# DIRECTED JOBS


def collinear_jobs(rng, nt_low=2, nt_high=8):
    """Single-stream candidates in pairs, the second a small turn of the first, so that some
    pairs meet the drop test and some do not."""
    jobs = []
    for alpha2, eps in ((0.5, 0.05), (0.9, 0.2), (0.99, 0.05), (0.25, 0.5), (0.75, 2.0 ** -8)):
        nt = int(rng.integers(nt_low, nt_high + 1))
        pairs = int(rng.integers(2, 6))
        samples = int(rng.integers(1, 9))
        base = unit_columns(rng, pairs, samples, nt)
        turn = unit_columns(rng, pairs, samples, nt)
        near = base + eps * rng.uniform(0.2, 1.0, (pairs, 1, 1)) * turn
        near /= np.linalg.norm(near, axis=-1, keepdims=True)
        values = np.empty((2 * pairs, samples, nt), dtype=complex)
        values[0::2] = base
        values[1::2] = near
        job = UnitJob("collinear", nt, [1] * (2 * pairs), random_samples(rng, samples, samples + 12),
                     8, min(nt, 8), alpha2=alpha2)
        job.columns = pack(values, nt)
        job.evaluate()
        jobs.append(job)
    return jobs


def claim(job, holds, what):
    """A directed job must keep the property it was written for."""
    if not holds:
        raise ValueError("%s job lost its case: %s" % (job.kind, what))


TWINS = ((4, [1, 1, 1, 1], 1), (8, [2, 1, 3, 3], 2), (6, [3, 1, 3], 0), (8, [4, 4], 0))


def twin_jobs(rng, twins=TWINS, turned=(2, 8)):
    """Bitwise copies of a candidate, of one and of several streams, each dropped once its
    original is chosen, and a copy turned by 90 degrees, whose metric is the same exactly."""
    jobs = []
    for nt, nc, source in twins:
        samples = int(rng.integers(1, 17))
        job = UnitJob("twins", nt, nc, random_samples(rng, samples, 40), 8, min(nt, 8))
        job.columns = reported_columns(rng, nt, nc, samples)
        first = [0] + [int(v) for v in np.cumsum(nc)]
        for part in job.columns:
            part[first[-2]:first[-1]] = part[first[source]:first[source + 1]]
        result = job.evaluate()
        # A twin is dropped in the iteration that chooses its original only if that iteration
        # removes at least alpha2 of its first metric. Once earlier choices have taken more than
        # the rest, it stays and can be chosen on the rounding noise of its rows.
        claim(job, source in result.chosen, "original chosen")
        jobs.append(job)
    for nt in turned:
        samples = int(rng.integers(1, 9))
        values = unit_columns(rng, 3, samples, nt)
        values[2] = 1j * values[0]
        job = UnitJob("twins", nt, [1, 1, 1], random_samples(rng, samples, 20), 8, min(nt, 8))
        job.columns = pack(values, nt)
        result = job.evaluate()
        claim(job, result.chosen[0] == 0 and 2 in result.dropped, "turned twin dropped")
        jobs.append(job)
    return jobs


def repeat_jobs(rng):
    """A four-stream candidate that repeats the stream of a chosen single-stream candidate, so
    that it is dropped on one stream only, and the mirror case."""
    jobs = []
    for order in ("single_first", "wide_first"):
        for attempt in range(200):
            nt = 8
            samples = int(rng.integers(1, 9))
            values = unit_columns(rng, 5 + 2, samples, nt)
            # candidate 0 single, candidate 1 four streams, candidate 2 and 3 single, new
            repeated = int(rng.integers(0, 4))
            values[1 + repeated] = values[0]
            nc = [1, 4, 1, 1]
            codes = [[0], [0, 0, 0, 0], [0], [0]]
            snr = False
            if order == "single_first":
                # the single stream outweighs the four
                snr = True
                codes = [[120], [-100] * 4, [int(rng.integers(-128, 0))], [int(rng.integers(-128, 0))]]
            job = UnitJob("repeat", nt, nc, random_samples(rng, samples, 20), 8, 8, snr=snr,
                         codes=codes, alpha2=0.9)
            job.columns = pack(values[:7], nt)
            result = job.evaluate()
            if order == "single_first" and result.events["drop_partial"]:
                break
            if order == "wide_first" and result.chosen[:1] == [1] and 0 in result.dropped:
                break
        else:
            raise ValueError("no repeat case found")
        jobs.append(job)
    return jobs


def floor_jobs(rng):
    """Residuals at the q floor: a stream that repeats the one before it in its own candidate, a
    zero column in one sample, and a norm exactly at 2^-20 and one unit below it."""
    jobs = []
    for nt in (3, 8):
        samples = int(rng.integers(2, 9))
        values = unit_columns(rng, 4, samples, nt)
        values[1] = values[0]
        job = UnitJob("floor", nt, [2, 1, 1], random_samples(rng, samples, 30), 8, min(nt, 8))
        job.columns = pack(values, nt)
        job.evaluate()
        jobs.append(job)
    # a zero column of the strongest candidate in one sample
    nt = 4
    samples = 5
    values = unit_columns(rng, 3, samples, nt)
    values[0] *= 1.5
    values[0, 2] = 0
    job = UnitJob("floor", nt, [1, 1, 1], random_samples(rng, samples, 9), 8, nt)
    job.columns = pack(values, nt)
    job.evaluate()
    jobs.append(job)
    # a lone entry of 2^-10 squares to 2^-20 exactly, one of 2^-10 (1 - 2^-16) rounds below
    for tiny in (2.0 ** -10, 2.0 ** -10 * (1 - 2.0 ** -16)):
        nt = 2
        values = np.zeros((2, 2, nt), dtype=complex)
        values[0, 0, 0] = 1.0
        values[0, 1, 1] = tiny
        values[1, 0, 0] = 0.5
        values[1, 1] = [0.25, 0.25]
        job = UnitJob("floor", nt, [1, 1], [1, 3], 8, 2)
        job.columns = pack(values, nt)
        job.evaluate()
        jobs.append(job)
    return jobs


def tie_jobs(rng):
    """Equal metrics: orthogonal unit candidates, and metrics that differ only in the fraction bits
    that the cut clears, with the larger uncut metric at the higher index and at the lower one.
    One more whose metrics differ in bit 8 of the fraction, which is no tie."""
    jobs = []
    nt = 4
    values = np.zeros((4, 1, nt), dtype=complex)
    for c in range(4):
        values[c, 0, 3 - c] = 1.0 if c % 2 else 1j
    job = UnitJob("tie", nt, [1, 1, 1, 1], [0], 8, 4)
    job.columns = pack(values, nt)
    result = job.evaluate()
    claim(job, result.chosen == [0, 1, 2, 3] and result.events["tie"] == 3
          and result.events["cut_tie"] == 0, "exact ties")
    jobs.append(job)
    # M = 1 for e0, and 1 + eps^2 for e1 + eps e2, each sum exact
    for eps, plain_first, winner in ((2.0 ** -6, True, 0), (2.0 ** -6, False, 0),
                                     (2.0 ** -4, True, 1), (2.0 ** -5, True, 0)):
        nt = 4
        values = np.zeros((3, 1, nt), dtype=complex)
        plain, raised = (0, 1) if plain_first else (1, 0)
        values[plain, 0, 0] = 1.0
        values[raised, 0, 1] = 1.0
        values[raised, 0, 2] = eps * 1j
        values[2, 0, 3] = 0.5
        job = UnitJob("tie", nt, [1, 1, 1], [int(rng.integers(0, 40))], 8, 4)
        job.columns = pack(values, nt)
        result = job.evaluate()
        cut_tie = eps ** 2 < 2.0 ** -8
        claim(job, result.chosen[0] == winner and result.events["cut_tie"] == int(cut_tie),
              "cut tie at eps %g" % eps)
        jobs.append(job)
    # the same on reconstructed columns, a copy turned in phase and raised slightly
    nt = 8
    samples = int(rng.integers(1, 5))
    values = unit_columns(rng, 4, samples, nt)
    values[3] = values[1] * (1 + 2.0 ** -12) * np.exp(1j * 0.3)
    values[2] = values[0] * (1 + 2.0 ** -13)
    job = UnitJob("tie", nt, [1, 1, 1, 1], random_samples(rng, samples, 10), 8, 8, alpha2=0.999)
    job.columns = pack(values, nt)
    result = job.evaluate()
    claim(job, result.events["cut_tie"] > 0, "cut tie of near copies")
    jobs.append(job)
    return jobs


def stop_jobs(rng):
    """Every stop condition, the metric threshold at the best cut metric and one unit below."""
    jobs = []
    # none active at the first argmax
    job = random_job(rng, "stop", cands=5, nt=4, k_limit=1, u_limit=8, samples=3)
    job.nc = [2, 3, 2, 4, 2]
    job.columns = reported_columns(rng, 4, job.nc, 3)
    job.codes = random_codes(rng, job.nc)
    job.evaluate()
    jobs.append(job)
    # threshold above every metric, at the best one exactly and one unit below it
    base = random_job(rng, "stop", cands=6, nt=4, k_limit=4, u_limit=8, samples=4, snr=False)
    best = max(base.result.metrics(0))
    for threshold in (int(fp.from_float(1e6)), best, best - 1):
        job = UnitJob("stop", base.nt, base.nc, base.samples, 8, 4, alpha2=base.alpha2,
                     min_metric=threshold)
        job.columns = base.columns
        job.evaluate()
        jobs.append(job)
    # U_LIMIT users
    for u_limit in (1, 2, 5):
        jobs.append(random_job(rng, "stop", cands=10, nt=8, u_limit=u_limit, k_limit=8,
                               widest=1))
    # no candidate active after a choice: one candidate, streams at K_LIMIT
    jobs.append(random_job(rng, "stop", cands=1, nt=3, u_limit=2, k_limit=3))
    jobs.append(random_job(rng, "stop", cands=4, nt=4, u_limit=8, k_limit=4, widest=4))
    return jobs


def snr_jobs(rng, nt=4):
    """SNR weighting with the extreme codes, one code a user and one a stream."""
    jobs = []
    for codes in (([-128], [127], [0, 0], [127, -128]), ([127, 127, 127], [-128], [-1], [1, 2])):
        nc = [len(c) for c in codes]
        job = UnitJob("snr", nt, nc, [2, 5, 9], 8, 4, snr=True, codes=[list(c) for c in codes])
        job.columns = reported_columns(rng, nt, nc, 3)
        job.evaluate()
        jobs.append(job)
    return jobs


def overflow_jobs(rng):
    """An entry whose square overflows, a metric that overflows in its SNR weight, a sample whose
    rows overflow in the projection, and a candidate whose streams' metrics overflow in their sum."""
    jobs = []
    job = random_job(rng, "overflow", cands=4, nt=4, samples=3, snr=False, u_limit=8)
    job.columns[0][1, 1, 2] = fp.from_float(2.0 ** 70)
    job.evaluate()
    jobs.append(job)
    job = random_job(rng, "overflow", cands=3, nt=2, samples=2, snr=True, u_limit=8)
    job.codes[0] = [127] * job.nc[0]
    job.columns[0][0, 0, 0] = fp.from_float(2.0 ** 60)
    job.evaluate()
    jobs.append(job)

    # One sample of stream 0 near the top of the range, so that the dot product, the update and
    # the argmax scan overflow as well.
    job = random_job(rng, "overflow", cands=3, nt=4, samples=2, snr=False, u_limit=3, k_limit=4)
    for part in job.columns:
        part[0, 0] = fp.from_float(fp.to_float(part[0, 0]) * 2.0 ** 126)
    job.evaluate()
    jobs.append(job)

    # Two streams of candidate 0 with metrics of 2^128.5 each, so that only their sum M(c)
    # overflows, at the argmax.
    while True:
        job = random_job(rng, "overflow", cands=3, nt=4, samples=2, snr=False, u_limit=3, k_limit=4)
        if job.nc[0] >= 2:
            break
    for part in job.columns:
        part[0:2] = fp.from_float(fp.to_float(part[0:2]) * 2.0 ** 63.75)
    job.evaluate()
    jobs.append(job)
    return jobs


def aborted(rng, job, kind, where):
    """The job with a flush or a reset in a pass or in the iterations, and a clean job of the same
    candidates with other columns after it."""
    if where == "pass":
        p = int(rng.integers(0, len(job.passes())))
        items = (job.samples[-1] + 1) * job.passes()[p][3] * job.frame // NLANE
        job.abort = (kind, p, int(rng.integers(0, items)))
    else:
        # not with iterate, nor with done, which a flush in that cycle cannot take back
        job.abort = (kind, -1, int(rng.integers(1, job.result.cycles - 1)))
    job.kind = "flush" if kind == ABORT_FLUSH else "reset"
    clean = UnitJob("clean", job.nt, job.nc, job.samples, job.u_limit, job.k_limit, snr=job.snr,
                    codes=job.codes, alpha2=job.alpha2, min_metric=job.min_metric)
    clean.columns = reported_columns(rng, job.nt, job.nc, len(job.samples))
    clean.evaluate()
    return [job, clean]


def abort_jobs(rng, nt=8):
    """A flush and a reset, each in a pass and in the iterations."""
    jobs = []
    for kind in (ABORT_FLUSH, ABORT_RESET):
        for where in ("pass", "iterations"):
            job = random_job(rng, "abort", cands=int(rng.integers(6, 20)), nt=nt, u_limit=8,
                             k_limit=8, samples=int(rng.integers(2, 8)))
            jobs += aborted(rng, job, kind, where)
    return jobs


def sweep_jobs(rng):
    """C from 1 to 32 and S from 1 to 16, with U_LIMIT and K_LIMIT over their ranges."""
    jobs = []
    for c in range(1, 33):
        nt = int(rng.integers(1, 9))
        jobs.append(random_job(rng, "sweep", cands=c, samples=(c - 1) % 16 + 1, nt=nt,
                               u_limit=(c - 1) % 8 + 1, k_limit=(c - 1) % nt + 1))
    return jobs


def long_jobs(rng):
    """The last sample group at 1,023 and 16 samples spread over the groups."""
    jobs = []
    samples = sorted(set([1023] + random_samples(rng, 15, 1023)))
    job = UnitJob("long", 2, [1, 2], samples, 8, 2)
    job.columns = reported_columns(rng, 2, job.nc, 16)
    job.evaluate()
    jobs.append(job)
    return jobs


def wide_jobs(rng, count):
    """Jobs of 9 to 16 antennas, F = 16, each row two beats: Nt of 9, whose beat 1 holds one
    antenna, and of 16, the directed cases again, and random jobs."""
    jobs = []
    for nt in (9, 16, 9, 16, 12):
        jobs.append(random_job(rng, "wide", nt=nt))
    for nt in (9, 16):
        jobs.append(random_job(rng, "wide", cands=32, samples=16, nt=nt, u_limit=8, k_limit=8,
                               widest=1))
    jobs += collinear_jobs(rng, 9, 16)
    jobs += twin_jobs(rng, ((9, [1, 1, 1, 1], 1), (16, [2, 1, 3, 3], 2), (16, [4, 4], 0)),
                      (9, 16))
    jobs += repeat_wide_jobs(rng)
    jobs += floor_wide_jobs(rng)
    jobs += snr_jobs(rng, 16)
    jobs += snr_jobs(rng, 9)
    jobs += tie_wide_jobs()
    jobs += overflow_wide_jobs(rng)
    jobs += abort_jobs(rng, 16)
    job = UnitJob("long", 9, [1, 2], sorted(set([1023] + random_samples(rng, 15, 1023))), 8, 2)
    job.columns = reported_columns(rng, 9, job.nc, len(job.samples))
    job.evaluate()
    jobs.append(job)
    while len(jobs) < count:
        job = random_job(rng, "wide", nt=int(rng.integers(9, MAX_NT + 1)))
        if rng.integers(0, 12) == 0:
            jobs += aborted(rng, job, int(rng.integers(ABORT_FLUSH, ABORT_RESET + 1)),
                            ("pass", "iterations")[int(rng.integers(0, 2))])
        else:
            jobs.append(job)
    return jobs


def repeat_wide_jobs(rng):
    """A four-stream candidate at 16 antennas that repeats the stream of a chosen single-stream
    candidate, dropped on that stream only."""
    for attempt in range(200):
        nt = 16
        samples = int(rng.integers(1, 9))
        values = unit_columns(rng, 7, samples, nt)
        values[1 + int(rng.integers(0, 4))] = values[0]
        codes = [[120], [-100] * 4, [int(rng.integers(-128, 0))], [int(rng.integers(-128, 0))]]
        job = UnitJob("repeat", nt, [1, 4, 1, 1], random_samples(rng, samples, 20), 8, 8, snr=True,
                     codes=codes, alpha2=0.9)
        job.columns = pack(values, nt)
        result = job.evaluate()
        if result.events["drop_partial"]:
            return [job]
    raise ValueError("no repeat case found at 16 antennas")


def floor_wide_jobs(rng):
    """The q floor at F = 16: a stream that repeats the one before it, and a row whose only entry
    lies in beat 1 at 2^-10, which squares to 2^-20 exactly, and one unit below it."""
    jobs = []
    for nt in (9, 16):
        samples = int(rng.integers(2, 9))
        values = unit_columns(rng, 4, samples, nt)
        values[1] = values[0]
        job = UnitJob("floor", nt, [2, 1, 1], random_samples(rng, samples, 30), 8, min(nt, 8))
        job.columns = pack(values, nt)
        job.evaluate()
        claim(job, job.result.events["floor"] > 0, "repeated stream at the floor")
        jobs.append(job)
    for nt, entry in ((9, 8), (16, 13)):
        for tiny in (2.0 ** -10, 2.0 ** -10 * (1 - 2.0 ** -16)):
            values = np.zeros((2, 2, nt), dtype=complex)
            values[0, 0, 0] = 1.0
            values[0, 1, entry] = tiny
            values[1, 0, 0] = 0.5
            values[1, 1, [1, entry]] = 0.25
            job = UnitJob("floor", nt, [1, 1], [1, 3], 8, 2)
            job.columns = pack(values, nt)
            job.evaluate()
            jobs.append(job)
    return jobs


def tie_wide_jobs():
    """Exact ties of orthogonal unit candidates, one in each beat and one across both."""
    nt = 16
    values = np.zeros((4, 1, nt), dtype=complex)
    values[0, 0, 12] = 1j
    values[1, 0, 3] = 1.0
    values[2, 0, [6, 9]] = 0.5 ** 0.5
    values[3, 0, 15] = -1.0
    job = UnitJob("tie", nt, [1, 1, 1, 1], [5], 8, 4)
    job.columns = pack(values, nt)
    result = job.evaluate()
    claim(job, result.chosen == [0, 1, 2, 3] and result.events["tie"] == 3, "exact ties at F = 16")
    return [job]


def overflow_wide_jobs(rng):
    """An entry of beat 1 whose square overflows, and a row whose two beats each stay in range and
    overflow only in their sum."""
    jobs = []
    job = random_job(rng, "overflow", cands=4, nt=12, samples=3, snr=False, u_limit=8)
    job.columns[0][1, 1, 10] = fp.from_float(2.0 ** 70)
    job.evaluate()
    claim(job, job.result.overflow, "beat 1 square overflows")
    jobs.append(job)
    nt = 16
    values = unit_columns(rng, 3, 2, nt)
    values[0, 0, :] = 0
    values[0, 0, 0] = 2.0 ** 64.25
    values[0, 0, 8] = 2.0 ** 64.25
    job = UnitJob("overflow", nt, [1, 1, 1], [0, 4], 3, 4)
    job.columns = pack(values, nt)
    job.evaluate()
    claim(job, job.result.overflow, "beat sum overflows")
    jobs.append(job)
    return jobs


def build_jobs(rng, count, wide_count):
    jobs = []
    jobs += sweep_jobs(rng)
    jobs += collinear_jobs(rng)
    jobs += twin_jobs(rng)
    jobs += repeat_jobs(rng)
    jobs += floor_jobs(rng)
    jobs += tie_jobs(rng)
    jobs += snr_jobs(rng)
    jobs += stop_jobs(rng)
    jobs += overflow_jobs(rng)
    jobs += long_jobs(rng)
    jobs += abort_jobs(rng)
    while len(jobs) < count:
        job = random_job(rng)
        if rng.integers(0, 12) == 0:
            jobs += aborted(rng, job, int(rng.integers(ABORT_FLUSH, ABORT_RESET + 1)),
                            ("pass", "iterations")[int(rng.integers(0, 2))])
        else:
            jobs.append(job)
    jobs += wide_jobs(rng, wide_count)
    # every directed job's claim, so that a change of the rule that loses a case is seen
    seen = dict(floor=0, tie=0, cut_tie=0, drop=0, drop_partial=0)
    stops = [0, 0, 0, 0]
    for job in jobs:
        for name in seen:
            seen[name] += job.result.events[name] > 0
        if job.abort[0] == ABORT_NONE:
            stops[job.result.stop] += 1
    overflow = sum(job.result.overflow for job in jobs)
    wide = sum(job.frame == model.FRAME_WIDE for job in jobs)
    print("sel: %d jobs, %d at F = 16, stops %s, %d with an overflow, jobs with events %s" % (
        len(jobs), wide, stops, overflow, seen))
    if min(stops) == 0 or min(seen.values()) == 0 or overflow == 0:
        raise ValueError("a stop condition, an event or an overflow is never reached")
    return jobs


def sel_lines(rng, count, wide_count):
    lines = []
    for job in build_jobs(rng, count, wide_count):
        lines += job.lines()
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=200, help="jobs at F = 8, at least")
    parser.add_argument("--wide-count", type=int, default=80, help="jobs at F = 16, at least")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    lines = sel_lines(rng, args.count, args.wide_count)
    path = os.path.join(args.out, "sel.txt")
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")
    print("%s written" % path)


if __name__ == "__main__":
    main()
