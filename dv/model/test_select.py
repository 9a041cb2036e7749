from decimal import Decimal, localcontext
from fractions import Fraction
import math

import numpy as np
import pytest

import czf_channel as ch
import czf_float as fp
import czf_model as model
import czf_select as sel
from test_model import Exact, rtl_snr_table

HALF = 126 << 16  # 0.5
ALPHA2_MAX = (126 << 16) | 0xFFFF  # 1 - 2^-17
FLOOR = 2.0 ** -20

# FLOAT64 REFERENCE


def float_sus(rows, nc, weights, u_limit, k_limit, alpha2, min_metric):
    """Greedy semi-orthogonal selection in float64 on complex rows (C, 4, S, 8).

    The same rule as the block without the cut of the argmax: per-stream metrics summed over the
    samples, modified Gram-Schmidt against each stream of the chosen candidate with the 2^-20 floor,
    and the per-stream drop test. Returns the order, the drops of each projected iteration as
    {candidate: streams}, and the smallest relative margins (argmax, drop test) of the decisions that
    were not exact ties. The block's cut makes metrics within about 2^-8 of each other tie, so a
    comparison needs an argmax margin above that.
    """
    g = np.array(rows, dtype=complex)
    count = len(nc)
    live = np.arange(4)[None, :] < np.array(nc)[:, None]
    g[~live] = 0
    weights = np.where(live, weights, 0.0)

    def energy(x):
        return weights * (np.abs(x) ** 2).sum(axis=(-1, -2))

    e0 = energy(g)
    metric = e0.copy()
    order = []
    dropped = set()
    streams = 0
    drops = []
    argmax_margin = np.inf
    drop_margin = np.inf
    while True:
        active = [c for c in range(count) if c not in order and c not in dropped and nc[c] + streams <= k_limit]
        if not active:
            break
        totals = {c: metric[c].sum() for c in active}
        best = max(active, key=lambda c: (totals[c], -c))
        for c in active:
            if c != best and totals[c] != totals[best]:
                argmax_margin = min(argmax_margin, abs(totals[best] - totals[c]) / totals[best])
        if totals[best] <= min_metric:
            break
        order.append(best)
        streams += nc[best]
        active = [c for c in active if c != best and nc[c] + streams <= k_limit]
        if len(order) == u_limit or not active:
            break

        for j in range(nc[best]):
            x = g[best, j].copy()
            power = (np.abs(x) ** 2).sum(axis=-1)
            q = np.where((power >= FLOOR)[:, None], x / np.sqrt(np.maximum(power, FLOOR))[:, None], 0)
            targets = [(c, i) for c in active for i in range(nc[c])] + [(best, i) for i in range(j + 1, nc[best])]
            for c, i in targets:
                d = (g[c, i] * np.conj(q)).sum(axis=-1)
                g[c, i] = g[c, i] - d[:, None] * q

        after = energy(g)
        found = {}
        for c in active:
            loss = metric[c] - after[c]
            hit = [j for j in range(nc[c])
                   if loss[j] >= alpha2 * e0[c, j] or after[c][j] < 2.0 ** -20 * e0[c, j]]
            for j in range(nc[c]):
                if e0[c, j] > 0:
                    drop_margin = min(drop_margin, abs(loss[j] - alpha2 * e0[c, j]) / e0[c, j])
            if hit:
                dropped.add(c)
                found[c] = hit
            else:
                metric[c] = after[c]
        drops.append(found)
    return order, drops, (argmax_margin, drop_margin)


def model_drops(outcome):
    return [step.dropped for step in outcome.iterations if step.projections]


# EXACT ROWS


def hadamard8():
    h = np.array([[1]])
    for _ in range(3):
        h = np.block([[h, h], [h, -h]])
    return h.astype(float)


def pack_rows(streams_of, samples, width=8):
    """Rows (C, 4, S, width) as encodings from each candidate's list of (S, width) complex streams."""
    count = len(streams_of)
    rows = np.zeros((count, 4, samples, width), dtype=complex)
    for c, streams in enumerate(streams_of):
        for j, row in enumerate(streams):
            rows[c, j] = row
    encoded = fp.from_complex(rows)
    assert np.array_equal(fp.to_complex(encoded), rows), "rows must be exact in the format"
    return encoded, [len(streams) for streams in streams_of]


def unit_weights(count):
    return np.full((count, 4), fp.FP_ONE, dtype=np.int64)


def run_both(streams_of, samples=2, u_limit=8, k_limit=8, alpha2=HALF, min_metric=0, weights=None, width=8):
    rows, nc = pack_rows(streams_of, samples, width)
    weights = unit_weights(len(nc)) if weights is None else weights
    outcome = sel.select_rows(rows, nc, weights, u_limit, k_limit, alpha2, min_metric)
    reference = float_sus(fp.to_complex(rows), nc, fp.to_float(weights), u_limit, k_limit, fp.to_float(alpha2),
                          fp.to_float(min_metric))
    return outcome, reference


def random_rows(rng, count, samples, scale=1.0, width=8):
    """Random complex rows rounded to the format."""
    shape = (count, samples, width)
    values = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) * scale
    return fp.to_complex(fp.from_complex(values))


def test_orthogonal_set_drops_nothing():
    h = hadamard8()
    scales = [0.5, 2, 1, 0.25, 1.5, 0.75, 1.25, 0.125]
    # every candidate has another Hadamard row in its second sample
    streams_of = [[np.stack([scales[c] * h[c], scales[c] * 1j * h[(c + 3) % 8]])] for c in range(8)]
    outcome, (order, drops, _) = run_both(streams_of)
    assert outcome.order == [1, 4, 6, 2, 5, 0, 3, 7] == order
    assert outcome.stop == sel.STOP_U_LIMIT and outcome.streams == 8
    assert all(not step.dropped for step in outcome.iterations) and drops == [{}] * 7
    # every projection finds an exact zero, so the metrics never move
    for step in outcome.iterations[1:]:
        for c in step.active:
            assert step.metrics[c] == int(sel.cut(outcome.e0[c, 0]))
    assert not outcome.overflow

    # equal rows tie at every step, so the order is the index order
    equal = [[np.stack([h[c], h[(c + 5) % 8]])] for c in range(8)]
    outcome, (order, _, _) = run_both(equal)
    assert outcome.order == list(range(8)) == order


def test_exact_twin_dropped():
    rng = np.random.default_rng(3)
    base = random_rows(rng, 3, 3)
    streams_of = [[2 * base[0]], [base[1]], [2 * base[0]], [base[2]]]
    for alpha2 in (HALF, ALPHA2_MAX):
        outcome, (order, drops, _) = run_both(streams_of, samples=3, u_limit=4, alpha2=alpha2)
        assert outcome.order[0] == 0 and 2 not in outcome.order
        assert outcome.iterations[0].dropped.get(2) == [0]
        assert outcome.order == order
        assert model_drops(outcome)[0].get(2) == drops[0].get(2) == [0]
        # the twin is left with rounding noise only
        after = outcome.iterations[0].m_after[2][0]
        assert fp.to_float(after) < 2 ** -20 * fp.to_float(outcome.e0[2, 0])


def test_twin_after_earlier_choices_dropped_by_the_residual_floor():
    # Two earlier choices take 0.25 + 0.25 of the twins' 0.625 each, below alpha^2 E0 = 0.3125, so
    # the loss test keeps the second twin when the first is chosen; its residual is rounding noise.
    twin = np.array([0.5, 0.5, 0.25, 0.25, 0, 0, 0, 0], dtype=complex)
    unit = np.eye(8, dtype=complex)
    streams_of = [[np.stack([unit[0]] * 2)], [np.stack([unit[1]] * 2)], [np.stack([twin] * 2)],
                  [np.stack([twin] * 2)]]
    outcome, (order, drops, _) = run_both(streams_of, samples=2, u_limit=8, alpha2=HALF)
    assert outcome.order == order == [0, 1, 2]
    assert outcome.iterations[2].dropped.get(3) == [0]
    assert drops[2].get(3) == [0]
    before = fp.to_float(outcome.iterations[2].m_before[3][0])
    after = fp.to_float(outcome.iterations[2].m_after[3][0])
    e0 = fp.to_float(outcome.e0[3, 0])
    assert before - after < 0.5 * e0 and after < 2 ** -20 * e0
    assert outcome.stop == sel.STOP_NO_ACTIVE


def test_repeated_stream_drops_four_stream_candidate():
    h = hadamard8()
    single = [np.stack([2 * h[1], 2 * h[1]])]
    four = [np.stack([0.25 * h[k]] * 2) for k in (0, 2, 1, 3)]
    other = [np.stack([h[4], h[4]])]
    outcome, (order, drops, _) = run_both([single, four, other], u_limit=3)
    assert outcome.iterations[0].chosen == 0
    assert outcome.iterations[0].dropped == {1: [2]} == drops[0]
    assert outcome.order == [0, 2] == order
    # the candidate lost a quarter of its metric, so a test on the whole candidate would keep it
    before = sum(fp.to_float(m) for m in outcome.iterations[0].m_before[1])
    after = sum(fp.to_float(m) for m in outcome.iterations[0].m_after[1])
    assert abs(after - 0.75 * before) < 2 ** -20 * before
    # streams 0, 1 and 3 are untouched
    assert [outcome.iterations[0].m_after[1][j] for j in (0, 1, 3)] == [outcome.iterations[0].m_before[1][j]
                                                                          for j in (0, 1, 3)]


def test_ties_and_the_cut():
    def single(value):
        row = np.zeros((1, 8), dtype=complex)
        row[0, 0] = value
        return [row]

    # n = 1 + 2^-13 differs from 1.0 in fraction bit 3 only, which the cut clears
    near = 1 + 2 ** -14
    outcome, (order, _, _) = run_both([single(1.0), single(near)], samples=1, u_limit=1)
    assert fp.to_float(outcome.e0[1, 0]) == 1 + 2 ** -13
    assert outcome.iterations[0].metrics == {0: fp.FP_ONE, 1: fp.FP_ONE}
    assert outcome.order == [0]
    assert order == [1]  # the float64 selection has no cut

    # n = 1 + 2^-6 + 2^-14 keeps fraction bit 10 after the cut
    outcome, (order, _, _) = run_both([single(1.0), single(1 + 2 ** -7)], samples=1, u_limit=1)
    assert outcome.iterations[0].metrics[1] == fp.FP_ONE | (1 << 10)
    assert outcome.order == [1] == order

    # an exact tie of three goes to the lowest index among the active ones
    h = hadamard8()
    tied = [[np.stack([h[c]])] for c in (2, 5, 6)]
    outcome, (order, _, _) = run_both([[np.stack([0.5 * h[0]])]] + tied, samples=1, u_limit=2)
    assert outcome.order == [1, 2] == order


def test_residual_below_the_floor():
    rng = np.random.default_rng(7)
    r = random_rows(rng, 2, 2)
    h = hadamard8()
    orthogonal = np.stack([h[1], h[2]])

    # the chosen candidate's second stream repeats its first
    outcome, (order, _, _) = run_both([[4 * r[0], 4 * r[0]], [orthogonal], [r[1]]], u_limit=3)
    step = outcome.iterations[0]
    assert step.chosen == 0 and [p.floored for p in step.projections] == [[], [0, 1]]
    assert [p.rows for p in step.projections] == [3, 2]
    assert outcome.order == order

    # the residual is rounding noise, not an exact zero
    rows, _ = pack_rows([[4 * r[0], 4 * r[0]]], 2)
    q, floored, _ = sel.normalized((rows[0][0, 0], rows[1][0, 0]))
    residual, _ = sel.project((rows[0][0, 1][None], rows[1][0, 1][None]), q)
    norms, _ = sel.row_norms((residual[0][0], residual[1][0]))
    assert not floored.any()
    assert all(0 < fp.to_float(n) < FLOOR for n in norms)

    # the floored pass leaves the other rows exactly as the first pass left them
    alone, _ = run_both([[4 * r[0]], [orthogonal], [r[1]]], u_limit=3)
    assert alone.iterations[0].m_after == step.m_after

    # a residual just above the floor is normalized and projected
    tilt = np.zeros((2, 8), dtype=complex)
    tilt[:, 7] = 2 ** -9
    twisted = [4 * r[0], fp.to_complex(fp.from_complex(4 * r[0] + tilt))]
    outcome, _ = run_both([twisted, [orthogonal], [r[1]]], u_limit=3)
    assert [p.floored for p in outcome.iterations[0].projections] == [[], []]


def test_stop_conditions():
    h = hadamard8()
    ortho = [[np.stack([h[c], h[c]])] for c in range(4)]

    # no candidate fits K_LIMIT at the first argmax
    wide = [[np.stack([h[c], h[c]]) for c in range(3)]]
    outcome = sel.select_rows(*pack_rows(wide, 2), unit_weights(1), 8, 2, HALF, 0)
    assert outcome.stop == sel.STOP_NO_ACTIVE and outcome.order == [] and len(outcome.iterations) == 1

    # SEL_MIN_METRIC at and just below cut(M(c*)) = 16
    sixteen = 131 << 16
    outcome, (order, _, _) = run_both(ortho, min_metric=sixteen)
    assert outcome.stop == sel.STOP_MIN_METRIC and outcome.order == [] == order
    outcome, _ = run_both(ortho, min_metric=sixteen - 1)
    assert outcome.order == [0, 1, 2, 3] and outcome.stop == sel.STOP_NONE_LEFT

    # U_LIMIT: the last argmax stops without a projection
    outcome, (order, _, _) = run_both(ortho, u_limit=3)
    assert outcome.stop == sel.STOP_U_LIMIT and outcome.order == [0, 1, 2] == order
    assert [len(step.projections) for step in outcome.iterations] == [1, 1, 0]

    # K_LIMIT leaves no candidate after a choice
    outcome, (order, _, _) = run_both(ortho, k_limit=2)
    assert outcome.stop == sel.STOP_NONE_LEFT and outcome.order == [0, 1] == order

    # every other candidate dropped: the next argmax finds none
    twins = [[np.stack([h[1], h[1]])]] * 3
    outcome, (order, drops, _) = run_both(twins)
    assert outcome.order == [0] == order and outcome.stop == sel.STOP_NO_ACTIVE
    assert outcome.iterations[0].dropped == {1: [0], 2: [0]} == drops[0]


def test_largest_alpha2_below_one():
    job, table, layouts, _ = plain_setup(alpha2=ALPHA2_MAX)
    assert sel.check_selection(job, table, layouts) == model.JOB_OK
    table.alpha2 = fp.FP_ONE
    assert sel.check_selection(job, table, layouts) == model.JOB_BAD_MODE

    # a candidate losing 16/17 of its metric is dropped at 0.5 and kept at 1 - 2^-17
    h = hadamard8()
    mixed = np.stack([0.25 * h[0] + h[1], 0.25 * h[0] + h[1]])
    streams_of = [[np.stack([2 * h[1], 2 * h[1]])], [mixed]]
    outcome, (order, drops, _) = run_both(streams_of, alpha2=HALF)
    assert outcome.iterations[0].dropped == {1: [0]} == drops[0]
    outcome, (order, drops, _) = run_both(streams_of, alpha2=ALPHA2_MAX)
    assert outcome.iterations[0].dropped == {} == drops[0] and outcome.order == [0, 1] == order


def test_overflow_of_the_rule():
    h = hadamard8()
    small = [[np.stack([h[c]])] for c in range(2)]
    outcome, _ = run_both(small, samples=1)
    assert not outcome.overflow
    huge = [[np.stack([2.0 ** 100 * h[0]])], [np.stack([h[1]])]]
    outcome = sel.select_rows(*pack_rows(huge, 1), unit_weights(2), 8, 8, HALF, 0)
    assert outcome.overflow


# REPORTS IN MEMORY

HEADER_BITS = 48
SNR_POS = 8


def layout_regs(nt, nc, snr_mode=ch.SNR_STREAM):
    layout = ch.make_layout(nt, nc, (7, 9), header_bits=HEADER_BITS, snr_pos=SNR_POS, snr_mode=snr_mode)
    return layout, model.LayoutRegs(layout.entries(), layout.header_bits, layout.group_bits, layout.snr_pos,
                                    layout.snr_mode)


def report_setup(rng, nt, vs, samples, codes=None, snr_modes=None, **options):
    """Job, table, layouts and memory for candidates whose V (groups, nt, nc) are given.

    Layout l serves the candidates of l + 1 streams (l < 4), and layouts 4 to 7 the same with one SNR code
    for the user.
    """
    layouts = []
    for mode in (ch.SNR_STREAM, ch.SNR_USER):
        layouts += [layout_regs(nt, nc, mode)[1] for nc in range(1, 5)]
    memory = model.Memory()
    cands = []
    for c, v in enumerate(vs):
        nc = v.shape[2]
        mode = ch.SNR_STREAM if snr_modes is None else snr_modes[c]
        layout, _ = layout_regs(nt, nc, mode)
        phi_code, psi_code = ch.quantise(*ch.decompose(v), (7, 9))
        stream_codes = None if codes is None else codes[c]
        data = ch.pack_report(rng, layout, phi_code, psi_code, snr_codes=stream_codes)
        address = 0x4000 * (c + 1) + 7 * c
        memory.write(address, data)
        cands.append(sel.SelCandidate(address, len(data), nc - 1 + (4 if mode == ch.SNR_USER else 0), nc))
    table = sel.SelTable(cands, list(samples))
    options.setdefault("k_limit", min(nt, 8))
    job = sel.SelJob(5, (1 << nt) - 1, len(vs), len(samples), **options)
    return job, table, layouts, memory


def plain_setup(**table_options):
    layouts = [layout_regs(8, nc)[1] for nc in range(1, 5)] * 2
    cands = [sel.SelCandidate(0x1000 * c, 4096, 0, 1) for c in range(4)]
    table = sel.SelTable(cands, [0, 9, 40], **table_options)
    return sel.SelJob(1, 0xFF, 4, 3), table, layouts, None


def test_rows_from_reports():
    rng = np.random.default_rng(11)
    nt = 6
    samples = [1, 4, 5, 12]
    vs = [ch.steering(ch.rayleigh(rng, 13, nc, nt), nc) for nc in (1, 3, 2)]
    job, table, layouts, memory = report_setup(rng, nt, vs, samples)
    rows, codes, overflow, complete = sel.candidate_rows(job, table, layouts, memory)
    assert complete and not overflow and codes is None
    values = fp.to_complex(rows)
    for c, v in enumerate(vs):
        nc = v.shape[2]
        phi_code, psi_code = ch.quantise(*ch.decompose(v), (7, 9))
        rebuilt = ch.rebuild(*ch.dequantise(phi_code, psi_code, (7, 9)), nt, nc)
        for s, group in enumerate(samples):
            # row j is the conjugate of column j, with +0 past Nt and past Nc
            assert np.abs(values[c, :nc, s, :nt] - np.conj(rebuilt[group].T)).max() < 2 ** -12
        assert not rows[0][c, nc:].any() and not rows[1][c, nc:].any()
        assert not rows[0][c, :, :, nt:].any() and not rows[1][c, :, :, nt:].any()


def test_snr_weights_reverse_the_choice():
    rng = np.random.default_rng(12)
    nt = 4
    basis = ch.random_unitary(rng, 6, nt, nt)
    vs = [basis[:, :, 0:1], basis[:, :, 1:3]]
    samples = [0, 3, 5]
    for codes, modes in (([[60], [0, 0]], None), ([[60], [0]], [ch.SNR_STREAM, ch.SNR_USER])):
        job, table, layouts, memory = report_setup(rng, nt, vs, samples, codes=codes, snr_modes=modes,
                                                   u_limit=1)
        plain = sel.run_selection(job, table, layouts, memory)
        job.snr = True
        weighted = sel.run_selection(job, table, layouts, memory)
        assert weighted.codes == [[60], [0, 0]]
        assert list(weighted.weights[1, :2]) == [int(sel.snr_pow(0))] * 2
        assert weighted.weights[0, 0] == sel.snr_pow(60)
        # unit weights favour the two-stream candidate, and candidate 0 has 15 dB more SNR
        assert plain.order == [1] and weighted.order == [0]
        for result in (plain, weighted):
            order, _, margin = float_sus(fp.to_complex(result.rows), [1, 2], fp.to_float(result.weights), 1, 8, 0.5,
                                         0.0)
            assert order == result.order and min(margin) > 0.01
    # one stream at 24 dB weighs less than two at 22 dB
    job, table, layouts, memory = report_setup(rng, nt, vs, samples, codes=[[8], [0, 0]], snr=True,
                                               u_limit=1)
    assert sel.run_selection(job, table, layouts, memory).order == [1]


def test_against_float64_on_reports():
    # Unit-norm streams all start with nearly equal metrics, which the cut ties, so the candidates get
    # SNR codes at least 1 dB apart to give the first argmax a margin.
    rng = np.random.default_rng(13)
    compared = 0
    agreed = 0
    for trial in range(12):
        nt = 8
        ncs = [int(n) for n in rng.integers(1, 3, size=10)]
        vs = [ch.steering(ch.correlated(rng, 8, nc, nt, 0.3 + 0.05 * trial), nc) for nc in ncs]
        levels = rng.permutation(10) * 4
        codes = [[int(levels[c])] * nc for c, nc in enumerate(ncs)]
        job, table, layouts, memory = report_setup(rng, nt, vs, [0, 2, 7], codes=codes, u_limit=6, snr=True)
        result = sel.run_selection(job, table, layouts, memory)
        order, drops, margin = float_sus(fp.to_complex(result.rows), ncs, fp.to_float(result.weights), 6, 8, 0.5,
                                         0.0)
        if margin[0] > 2 ** -6 and margin[1] > 1e-4:
            compared += 1
            agreed += int(order == result.order and drops == [step.dropped for step in result.iterations
                                                            if step.projections])
    assert compared >= 6 and agreed == compared


# CHECKS


def check_setup(ncs=(1, 1, 1, 1), nt=8, samples=(0, 9, 40), **options):
    layouts = [layout_regs(nt, nc)[1] for nc in range(1, 5)] * 2
    cands = [sel.SelCandidate(0x1000 * c, 4096, nc - 1, nc) for c, nc in enumerate(ncs)]
    table = sel.SelTable(cands, list(samples))
    job = sel.SelJob(1, (1 << nt) - 1, len(ncs), len(samples), **options)
    return job, table, layouts


def test_bad_mode(monkeypatch):
    # while the package's SOUND_ANT_MAX is 8
    monkeypatch.setattr(model, "SOUND_ANT_MAX", 8)
    job, table, layouts = check_setup()
    assert sel.check_selection(job, table, layouts) == model.JOB_OK

    def status(job=job, table=table):
        return sel.check_selection(job, table, layouts)

    job.su = True
    assert status() == model.JOB_BAD_MODE
    job.su = False
    job.ant_mask = 0
    assert status() == model.JOB_BAD_MODE
    job.ant_mask = 0x0F
    job.k_limit = 5
    assert status() == model.JOB_BAD_MODE
    job.k_limit = 4
    assert status() == model.JOB_OK

    # any eight of the 16 antennas, and no more
    for mask, expect in ((0xFF00, model.JOB_OK), (0x8421, model.JOB_OK), (0xF00F, model.JOB_OK),
                         (0x01FF, model.JOB_BAD_MODE), (0xFFFF, model.JOB_BAD_MODE),
                         (0x5557, model.JOB_BAD_MODE)):
        job.ant_mask = mask
        assert status() == expect, hex(mask)
    job.ant_mask = 0x0F00
    assert job.mode_word & 0xFF == 0 and job.ant_hi_word == 0x0F
    job.ant_mask = 0x0F

    # Nc above Nt, and only for candidates below C
    job, table, layouts = check_setup((1, 3, 1), nt=2, k_limit=2)
    assert status(job, table) == model.JOB_BAD_MODE
    job.c = 1
    assert status(job, table) == model.JOB_OK

    # N above 32
    job, table, layouts = check_setup([4] * 8 + [1])
    assert status(job, table) == model.JOB_BAD_MODE
    job.c = 8
    assert status(job, table) == model.JOB_OK

    # samples strictly increasing, and only the first S
    job, table, layouts = check_setup(samples=(3, 3))
    assert status(job, table) == model.JOB_BAD_MODE
    job, table, layouts = check_setup(samples=(3, 2))
    assert status(job, table) == model.JOB_BAD_MODE
    job, table, layouts = check_setup(samples=(3, 4, 1))
    assert status(job, table) == model.JOB_BAD_MODE
    job.s = 2
    assert status(job, table) == model.JOB_OK

    # SEL_ALPHA2 positive and below 1.0
    job, table, layouts = check_setup()
    for value, expect in ((HALF, model.JOB_OK), (ALPHA2_MAX, model.JOB_OK), (1 << 16, model.JOB_OK),
                          (fp.FP_ONE, model.JOB_BAD_MODE), (fp.FP_MAX, model.JOB_BAD_MODE),
                          (0, model.JOB_BAD_MODE), (0xFFFF, model.JOB_BAD_MODE),
                          (fp.SIGN_BIT | HALF, model.JOB_BAD_MODE)):
        table.alpha2 = value
        assert status(job, table) == expect, hex(value)
    table.alpha2 = HALF

    # SEL_MIN_METRIC not negative; a zero with the sign set is zero
    for value, expect in ((0, model.JOB_OK), (fp.SIGN_BIT, model.JOB_OK), (fp.SIGN_BIT | 0xFFFF, model.JOB_OK),
                          (fp.FP_MAX, model.JOB_OK), (fp.SIGN_BIT | (1 << 16), model.JOB_BAD_MODE)):
        table.min_metric = value
        assert status(job, table) == expect, hex(value)

    # the ignored fields of JOB_MODE and the job registers
    job, table, layouts = check_setup(users=8, frobenius=True, mmse=True, limit=True, slot=3, nfft_code=7,
                                      ng_code=7, ngroups=0)
    assert status(job, table) == model.JOB_OK
    assert job.mode_word == 0xFF | (7 << 8) | (7 << 13) | (3 << 16) | (1 << 18) | (7 << 20) | (7 << 24)


def test_bad_layout():
    job, table, layouts = check_setup((1, 2))

    def status(snr=False):
        job.snr = snr
        return sel.check_selection(job, table, layouts)

    good = layouts[0]
    for bad in (model.LayoutRegs([], 48, 100), model.LayoutRegs([0] * 14, 48, 0),
                model.LayoutRegs([0] * 14, 48, 13), model.LayoutRegs([0] * 14, 1025, 100),
                model.LayoutRegs([0] * 65, 48, 100), model.LayoutRegs([0] * 14, 48, 1025)):
        layouts[0] = bad
        assert status() == model.JOB_BAD_LAYOUT

    # 64 fields and 1,024 header bits are the most a layout holds
    wide, wide_table, wide_layouts = check_setup((4, 4))
    wide_layouts[3] = model.LayoutRegs([0] * 64, 1024, 64)
    assert sel.check_selection(wide, wide_table, wide_layouts) == model.JOB_OK
    wide_layouts[3] = model.LayoutRegs([0] * 65, 1024, 65)
    assert sel.check_selection(wide, wide_table, wide_layouts) == model.JOB_BAD_LAYOUT
    layouts[0] = good

    # the SNR rule only with SNR weighting
    layouts[0] = model.LayoutRegs(good.entries, 48, good.group_bits, 0, model.SNR_NONE)
    assert status() == model.JOB_OK and status(snr=True) == model.JOB_BAD_LAYOUT
    layouts[0] = model.LayoutRegs(good.entries, 48, good.group_bits, 0, model.SNR_INVALID)
    assert status(snr=True) == model.JOB_BAD_LAYOUT
    layouts[0] = model.LayoutRegs(good.entries, 48, good.group_bits, 40, model.SNR_STREAM)
    assert status(snr=True) == model.JOB_OK
    layouts[1] = model.LayoutRegs(layouts[1].entries, 48, layouts[1].group_bits, 33, model.SNR_STREAM)
    assert status() == model.JOB_OK and status(snr=True) == model.JOB_BAD_LAYOUT
    layouts[1] = model.LayoutRegs(layouts[1].entries, 48, layouts[1].group_bits, 40, model.SNR_USER)
    assert status(snr=True) == model.JOB_OK

    # fields of each pass within its own period: eight one-stream candidates of 16 fields fill P = 64
    sixteen = model.LayoutRegs([0] * 16, 0, 16)
    job, table, layouts = check_setup([1] * 16)
    layouts[0] = sixteen
    assert sel.check_selection(job, table, layouts) == model.JOB_OK
    layouts[0] = model.LayoutRegs([0] * 17, 0, 17)
    assert sel.check_selection(job, table, layouts) == model.JOB_BAD_LAYOUT
    # a candidate alone in its pass has P = 8
    job, table, layouts = check_setup([4, 4, 1])
    layouts[0] = model.LayoutRegs([0] * 17, 0, 17)
    assert sel.check_selection(job, table, layouts) == model.JOB_BAD_LAYOUT
    layouts[0] = sixteen
    assert sel.check_selection(job, table, layouts) == model.JOB_OK


def test_short_report_and_stale():
    job, table, layouts = check_setup((1, 2), samples=(2, 30))
    need = [-(-(HEADER_BITS + 31 * layouts[nc - 1].group_bits) // 8) for nc in (1, 2)]
    table.candidates[0].length = need[0]
    table.candidates[1].length = need[1]
    assert sel.check_selection(job, table, layouts) == model.JOB_OK
    table.candidates[1].length = need[1] - 1
    assert sel.check_selection(job, table, layouts) == model.JOB_SHORT_REPORT
    # only groups up to the last sample group count
    job.s = 1
    assert sel.check_selection(job, table, layouts) == model.JOB_OK
    job.s = 2

    table.candidates[1].length = need[1]
    job.tsf = 1000
    assert sel.check_selection(job, table, layouts, tsf=1100, csi_max_age=100) == model.JOB_OK
    assert sel.check_selection(job, table, layouts, tsf=1101, csi_max_age=100) == model.JOB_STALE
    job.tsf = (1 << 64) - 10
    assert sel.check_selection(job, table, layouts, tsf=5, csi_max_age=15) == model.JOB_OK
    assert sel.check_selection(job, table, layouts, tsf=6, csi_max_age=15) == model.JOB_STALE


def test_refusal_priority_and_result():
    job, table, layouts = check_setup((1, 2), samples=(2, 30))
    table.candidates[1].length = 1
    job.tsf = 1000
    assert sel.check_selection(job, table, layouts, tsf=2000, csi_max_age=0) == model.JOB_SHORT_REPORT
    layouts[1] = model.LayoutRegs([], 48, 100)
    assert sel.check_selection(job, table, layouts, tsf=2000, csi_max_age=0) == model.JOB_BAD_LAYOUT
    table.alpha2 = 0
    assert sel.check_selection(job, table, layouts, tsf=2000, csi_max_age=0) == model.JOB_BAD_MODE

    result = sel.run_selection(job, table, layouts, model.Memory(), tsf=2000, csi_max_age=0)
    assert result.status == model.JOB_BAD_MODE and result.order == [] and result.users == 0
    assert result.result_sel == 0 and result.order_words == (0, 0)
    assert result.cycles_doorbell == 11 + 2 and result.cycles_dispatch == 0
    assert result.info_word(job) == 1 | (model.JOB_BAD_MODE << 8) | (1 << 13)


# PASSES


def pass_list(ncs):
    job, table, _ = check_setup(ncs, samples=(0,))
    return [(p.candidates, p.first_stream, p.k, p.period) for p in sel.passes(job, table)]


def test_pass_packing():
    assert pass_list([1] * 32) == [(list(range(8 * i, 8 * i + 8)), 8 * i, 8, 64) for i in range(4)]
    assert pass_list([1] * 9) == [(list(range(8)), 0, 8, 64), ([8], 8, 1, 8)]
    assert pass_list([2, 3, 4, 1, 1, 1, 1, 1, 1, 1, 1, 2]) == [
        ([0, 1], 0, 5, 40), ([2, 3, 4, 5, 6], 5, 8, 64), ([7, 8, 9, 10, 11], 13, 6, 48)]
    assert pass_list([4, 4, 4, 4]) == [([0, 1], 0, 8, 64), ([2, 3], 8, 8, 64)]
    assert pass_list([3]) == [([0], 0, 3, 24)]
    # five streams a pass, each closed by a four-stream candidate
    assert pass_list([4, 1] * 6 + [2]) == [([2 * i, 2 * i + 1], 5 * i, 5, 40) for i in range(5)] + [
        ([10, 11, 12], 25, 7, 56)]
    assert pass_list([4, 1] * 5 + [4]) == [([2 * i, 2 * i + 1], 5 * i, 5, 40) for i in range(5)] + [
        ([10], 25, 4, 32)]


def most_passes():
    """Largest pass count of any candidate list within 32 candidates and 32 streams, by exhaustive search
    over (streams, candidates, streams and candidates of the open pass), and a list that reaches it."""
    best = []
    frontier = {(nc, 1, nc, 1): (1, [nc]) for nc in range(1, 5)}
    while frontier:
        following = {}
        best += frontier.values()
        for (total, count, k, members), (done, example) in frontier.items():
            for nc in range(1, 5):
                if total + nc > 32 or count == 32:
                    continue
                if members == 8 or k + nc > 8:
                    key, value = (total + nc, count + 1, nc, 1), (done + 1, example + [nc])
                else:
                    key, value = (total + nc, count + 1, k + nc, members + 1), (done, example + [nc])
                if following.get(key, (0,))[0] < value[0]:
                    following[key] = value
        frontier = following
    return max(best, key=lambda item: item[0])


def test_most_passes():
    # The specification allows up to seven passes. Within 32 streams six is the most: every pass but the
    # last needs at least nine streams with the first candidate of the next, so seven need 34.
    count, example = most_passes()
    assert count == 6
    assert len(pass_list(example)) == 6 <= sel.MAX_PASSES


# TIME


def test_time_by_hand():
    rng = np.random.default_rng(14)
    basis = ch.random_unitary(rng, 6, 4, 4)
    vs = [basis[:, :, c:c + 1] for c in range(3)]
    job, table, layouts, memory = report_setup(rng, 4, vs, [0, 5])
    result = sel.run_selection(job, table, layouts, memory)
    assert result.status == model.JOB_OK and sorted(result.order) == [0, 1, 2]
    assert result.stop == sel.STOP_NONE_LEFT
    assert [[p.rows for p in step.projections] for step in result.iterations] == [[2], [1], []]
    # one pass of K = 3, P = 24, to group 5: 640 + 5 * 24 + 104 + 48 = 912
    # metric pass 2 * 3 + 64 = 70, three argmaxes of 3 + 8
    # projections (2 + 64) + (2 * 2 + 64) = 134 and (2 + 64) + (2 * 1 + 64) = 132
    expect = 1 + 11 + 912 + 70 + 33 + 134 + 132 + 2
    assert result.cycles_doorbell == expect == 1295
    assert result.cycles_dispatch == expect - 12
    assert sel.run_selection(job, table, layouts, memory, skipped=[2]).cycles_doorbell == expect + 2 * 24
    assert result.result_sel == 3 | (3 << 8)
    assert result.order_words == (result.order[0] | (result.order[1] << 8) | (result.order[2] << 16), 0)
    assert result.info_word(job) == 5 | (1 << 13)


def test_time_of_the_largest_job():
    passes = sum(sel.pass_time(64, 1023) for _ in range(4))
    assert passes == 4 * 66344 and abs(passes - 265000) < 1000
    # eight argmaxes and seven projections against 31 down to 25 rows
    rows = list(range(31, 24, -1))
    total = sel.sel_time(32, 16, 32, [64] * 4, 1023, 8, rows)
    iterations = total - passes - (1 + 8 + 32) - 2
    assert iterations == 576 + 8 * 40 + 7 * 80 + sum(16 * r + 64 for r in rows) <= 6000
    assert sel.sel_time(32, 16, 32, [64] * 4, 1023, 8, rows, [0, 1, 0, 3]) == total + 4 * 64
    assert sel.refused_time(32) == 43


def test_order_words():
    result = sel.SelResult(model.JOB_OK, users=6, streams=8, order=[31, 0, 7, 8, 16, 3])
    assert result.result_sel == 6 | (8 << 8)
    assert result.order_words == (0x0807001F, 0x0310)


def test_table_register_writes():
    table = sel.SelTable([sel.SelCandidate(0xAB_1234_5678, 0x12345, 5, 3)], [7, 1023], 0x7E8000, 0x800000)
    assert table.register_writes() == [(0x400, 0x12345678), (0x404, 0xAB), (0x408, 0x12345), (0x40C, 0x25),
                                       (0x600, 7), (0x604, 1023), (0x640, 0x7E8000), (0x644, 0x800000)]
    job = sel.SelJob(3, 0xF0, 32, 16, u_limit=4, k_limit=6, snr=True)
    assert job.sel_word == 31 | (15 << 8) | (3 << 16) | (5 << 20) | (1 << 24)


# SNR_POW


def decimal_snr_pow(code):
    with localcontext() as context:
        context.prec = 60
        value = Fraction(Decimal(10) ** ((Decimal(22) + Decimal(code) / 4) / 10))
    exponent = math.floor(math.log2(value))
    scaled = value / Fraction(2) ** (exponent - 16)
    gap = abs(scaled - math.floor(scaled) - Fraction(1, 2)) / scaled
    whole = math.floor(scaled) + (scaled - math.floor(scaled) > Fraction(1, 2))
    if whole == 1 << 17:
        whole >>= 1
        exponent += 1
    return ((exponent + 127) << 16) | (whole & 0xFFFF), gap


def test_snr_pow_against_decimal():
    for code in range(-128, 128):
        expect, gap = decimal_snr_pow(code)
        assert gap > Fraction(1, 10 ** 40), code
        assert int(sel.snr_pow(code)) == expect, code
    assert (np.diff(fp.to_float(sel.SNR_POW)) > 0).all()


def test_snr_pow_spot_values():
    assert int(sel.snr_pow(-88)) == fp.FP_ONE
    assert int(sel.snr_pow(-48)) == (130 << 16) | 0x4000  # 10
    assert int(sel.snr_pow(112)) == (143 << 16) | 0x86A0  # 100,000
    assert int(sel.snr_pow(-128)) == (123 << 16) | 0x999A  # 0.1
    assert fp.to_float(sel.snr_pow(127)) == 237138.0  # 237,137.37
    assert fp.to_float(sel.snr_pow(0)) == 158.490234375  # 158.4893
    assert list(sel.snr_pow([-88, -48])) == [fp.FP_ONE, (130 << 16) | 0x4000]
    # each entry is the reciprocal of SNR_LIN within the two roundings
    ratio = fp.to_float(sel.SNR_POW) * fp.to_float(model.SNR_LIN)
    assert np.abs(ratio - 1).max() < 2 ** -16


def test_snr_pow_table_of_the_rtl():
    for code, value in rtl_snr_table("czf_snr_pow_rom").items():
        assert value == int(sel.snr_pow(code)), code


# SIXTEEN ANTENNAS


def exact_norm(ops, row, nt):
    return ops.antenna_sum([ops.add(ops.mul(re, re), ops.mul(im, im)) for re, im in row], nt)


def exact_project(ops, x, q, nt):
    """x - d q with d the sum over antennas of x[a] conj(q[a]), one row of encodings."""
    d = ops.cantenna_sum([ops.cmul(x[a], q[a], conj_y=True) for a in range(len(x))], nt)
    result = []
    for a in range(len(x)):
        p = ops.cmul(d, q[a])
        result.append((ops.add(x[a][0], ops.neg(p[0])), ops.add(x[a][1], ops.neg(p[1]))))
    return result


@pytest.mark.parametrize("nt", [9, 13, 16])
def test_rule_sums_at_sixteen_against_scalar(nt):
    rng = np.random.default_rng(30 + nt)
    values = random_rows(rng, 6, 3, width=16)
    values[..., nt:] = 0
    rows = fp.from_complex(values)
    ops = Exact()
    norms, overflow = sel.row_norms(rows)
    assert not overflow.any()
    q, floored, _ = sel.normalized((rows[0][0], rows[1][0]))
    assert not floored.any()
    projected, _ = sel.project((rows[0][1:], rows[1][1:]), q)
    for s in range(3):
        for c in range(6):
            row = list(zip(rows[0][c, s].tolist(), rows[1][c, s].tolist()))
            assert int(norms[c, s]) == exact_norm(ops, row, nt), (c, s)
        qs = list(zip(q[0][s].tolist(), q[1][s].tolist()))
        root = int(fp.rsqrt(exact_norm(ops, list(zip(rows[0][0, s].tolist(), rows[1][0, s].tolist())), nt))[0])
        assert qs == [(ops.mul(re, root), ops.mul(im, root)) for re, im in zip(rows[0][0, s].tolist(),
                                                                              rows[1][0, s].tolist())]
        for c in range(1, 6):
            row = list(zip(rows[0][c, s].tolist(), rows[1][c, s].tolist()))
            got = list(zip(projected[0][c - 1, s].tolist(), projected[1][c - 1, s].tolist()))
            assert got == exact_project(ops, row, qs, nt), (c, s)
            # entries at and above Nt stay +0
            assert not any(re or im for re, im in got[nt:])


def test_rows_of_eight_antennas_unchanged_by_a_zero_beat():
    rng = np.random.default_rng(41)
    for trial in range(6):
        count = 10
        nc = [int(n) for n in rng.integers(1, 4, count)]
        values = random_rows(rng, count * 4, 3, width=8).reshape(count, 4, 3, 8)
        values[:, :, :, 6:] *= 2.0 ** -rng.integers(0, 30)
        rows = fp.from_complex(values)
        wide = tuple(np.pad(part, [(0, 0)] * 3 + [(0, 8)]) for part in rows)
        weights = sel.snr_pow(rng.integers(-40, 40, (count, 4)))
        narrow = sel.select_rows(rows, nc, weights, 8, 8, HALF, 0)
        for frame in (None, 16):
            padded = sel.select_rows(wide, nc, weights, 8, 8, HALF, 0, frame=frame)
            assert padded.order == narrow.order and padded.stop == narrow.stop
            assert np.array_equal(padded.e0, narrow.e0) and padded.overflow == narrow.overflow
            for a, b in zip(padded.iterations, narrow.iterations):
                assert (a.metrics, a.dropped, a.m_after) == (b.metrics, b.dropped, b.m_after)
                assert [(p.rows, p.floored) for p in a.projections] == [(p.rows, p.floored) for p in b.projections]


def hadamard16():
    h = hadamard8()
    return np.block([[h, h], [h, -h]])


def test_orthogonal_set_at_sixteen_drops_nothing():
    h = hadamard16()
    scales = [0.5, 2, 1, 0.25, 1.5, 0.75, 1.25, 0.125, 3, 0.625, 1.75, 0.375, 2.5, 0.875, 1.125, 0.0625]
    streams_of = [[np.stack([scales[c] * h[c], scales[c] * 1j * h[(c + 5) % 16]])] for c in range(16)]
    outcome, (order, drops, _) = run_both(streams_of, width=16)
    expect = sorted(range(16), key=lambda c: -scales[c])[:8]
    assert outcome.order == expect == order
    assert outcome.stop == sel.STOP_U_LIMIT and drops == [{}] * 7
    assert all(not step.dropped for step in outcome.iterations)
    # a row that only beat 1 tells apart from a chosen one
    upper = h[0].copy()
    upper[8:] *= -1  # h[8]
    twin = [[np.stack([2 * h[0]])], [np.stack([h[8]])], [np.stack([h[0]])]]
    outcome, (order, drops, _) = run_both(twin, samples=1, width=16, u_limit=3)
    assert np.array_equal(upper, h[8])
    assert outcome.order == [0, 1] == order and outcome.iterations[0].dropped == {2: [0]} == drops[0]


def report_rows_at_sixteen(rng, nt, trials):
    compared = agreed = 0
    for trial in range(trials):
        ncs = [int(n) for n in rng.integers(1, 3, size=10)]
        vs = [ch.steering(ch.correlated(rng, 8, nc, nt, 0.4 + 0.05 * trial), nc) for nc in ncs]
        levels = rng.permutation(10) * 4
        codes = [[int(levels[c])] * nc for c, nc in enumerate(ncs)]
        job, table, layouts, memory = report_setup(rng, nt, vs, [0, 3, 7], codes=codes, u_limit=6, snr=True)
        result = sel.run_selection(job, table, layouts, memory)
        assert result.status == model.JOB_OK and result.complete
        assert result.rows[0].shape == (10, 4, 3, 16) and not result.rows[0][..., nt:].any()
        assert [p.period for p in result.passes] == [16 * p.k for p in result.passes]
        order, drops, margin = float_sus(fp.to_complex(result.rows), ncs, fp.to_float(result.weights), 6, 8, 0.5,
                                         0.0)
        if margin[0] > 2 ** -6 and margin[1] > 1e-4:
            compared += 1
            agreed += int(order == result.order and drops == [step.dropped for step in result.iterations
                                                            if step.projections])
    return compared, agreed


def test_against_float64_on_reports_at_sixteen(monkeypatch):
    monkeypatch.setattr(model, "SOUND_ANT_MAX", 16)
    rng = np.random.default_rng(42)
    compared = agreed = 0
    for nt in (16, 11):
        c, a = report_rows_at_sixteen(rng, nt, 6)
        compared += c
        agreed += a
    assert compared >= 6 and agreed == compared


def test_rows_from_reports_at_sixteen(monkeypatch):
    monkeypatch.setattr(model, "SOUND_ANT_MAX", 16)
    rng = np.random.default_rng(43)
    nt = 16
    samples = [0, 2, 9]
    vs = [ch.steering(ch.rayleigh(rng, 10, nc, nt), nc) for nc in (4, 1, 3)]
    job, table, layouts, memory = report_setup(rng, nt, vs, samples)
    assert sel.check_selection(job, table, layouts) == model.JOB_OK
    rows, codes, overflow, complete = sel.candidate_rows(job, table, layouts, memory)
    assert complete and not overflow and rows[0].shape == (3, 4, 3, 16)
    values = fp.to_complex(rows)
    for c, v in enumerate(vs):
        nc = v.shape[2]
        rebuilt = ch.rebuild(*ch.dequantise(*ch.quantise(*ch.decompose(v), (7, 9)), (7, 9)), nt, nc)
        for s, group in enumerate(samples):
            assert np.abs(values[c, :nc, s] - np.conj(rebuilt[group].T)).max() < 2 ** -12


def test_checks_and_passes_at_sixteen(monkeypatch):
    job, table, layouts = check_setup((1, 2, 4, 1), nt=12, k_limit=8)
    expect = model.JOB_OK if model.SOUND_ANT_MAX == 16 else model.JOB_BAD_MODE
    assert sel.check_selection(job, table, layouts) == expect
    monkeypatch.setattr(model, "SOUND_ANT_MAX", 16)
    assert sel.check_selection(job, table, layouts) == model.JOB_OK
    assert [(p.candidates, p.k, p.period) for p in sel.passes(job, table)] == [([0, 1, 2, 3], 8, 128)]
    # a pass's fields must fit its own P = 16K
    job, table, layouts = check_setup((1,), nt=16, k_limit=1)
    layouts[0] = model.LayoutRegs([0] * 32, 48, 100)
    assert sel.check_selection(job, table, layouts) == model.JOB_OK
    layouts[0] = model.LayoutRegs([0] * 33, 48, 100)
    assert sel.check_selection(job, table, layouts) == model.JOB_BAD_LAYOUT
    # K_LIMIT up to 8 and Nc up to 4 at Nt = 9
    job, table, layouts = check_setup((4, 4, 4), nt=9, k_limit=8)
    assert sel.check_selection(job, table, layouts) == model.JOB_OK


def test_time_at_sixteen():
    # F = 8 unchanged, with the frame given
    rows = list(range(31, 24, -1))
    assert sel.sel_time(32, 16, 32, [64] * 4, 1023, 8, rows, frame=8) == sel.sel_time(32, 16, 32, [64] * 4, 1023, 8,
                                                                                      rows)
    assert sel.pass_time(64, 1023, frame=8) == 66344
    if sel.time_known(16):
        # T0 of F = 16, P = 128 and two cycles a row
        assert sel.pass_time(128, 1023, frame=16) == 896 + 1023 * 128 + sel.STEP_BASES[16]["store"] + 256
        assert abs(4 * sel.pass_time(128, 1023, frame=16) - 530000) < 2000
    else:
        assert sel.pass_time(128, 1023, frame=16) is None
        assert sel.sel_time(32, 16, 32, [128] * 4, 1023, 8, rows, frame=16) is None
