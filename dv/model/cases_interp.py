import numpy as np

import czf_channel as ch
import czf_float as fp
import czf_model as model
from cases_recovery import finish_case
from make_case import (
    DRAIN, MODES, REPORT_BASE, REPORT_REGION, RESERVED_BITS, Case, Plan, set_alpha, tone_map)

Q11_MIN = -2048
Q11_MAX = 2047


# TONE MAPS


def edge_map(case, nfft, ngroups, alpha=0):
    """Groups spread over the tones with a DC hole, an edge tone and a tone past Ngroups.

    alpha is one fraction for every tone or an array of nfft, and it is written on the zeroed tones too.
    """
    guard = [nfft // 2 - 1, nfft // 2, nfft // 2 + 1]
    beyond = [nfft // 2 + 5] if ngroups < model.MAX_GROUPS else []
    entries = tone_map(nfft, ngroups, case.rng, unoccupied=[0] + guard, beyond=beyond)
    return set_alpha(entries, nfft, alpha)


def random_alpha(rng, count, zero_share=0.0):
    alpha = rng.integers(1, 256, size=count)
    return np.where(rng.random(count) < zero_share, 0, alpha)


def map_fields(case, plan):
    """(group, forced alpha, live) of every tone of the plan's FFT size in its slot."""
    job = plan.job
    nfft = model.nfft_tones(job.nfft_code)
    occupied, group, alpha = model.tmap_fields(case.tone_maps[job.slot][:nfft])
    live = occupied & (group < job.ngroups)
    return group, np.where(live, model.forced_alpha(group, alpha, job.ngroups), 0), live


# JOBS


def same_reports(case, plan, tag, slot):
    """A job on the reports of `plan` that names another tone-map slot, so it writes the same words."""
    fields = dict(plan.job.__dict__)
    fields.update(tag=tag, slot=slot)
    job = model.Job(**fields)
    result = model.run_job(job, case.layouts, case.memory)
    assert result.status == model.JOB_OK and result.complete
    assert np.array_equal(result.words, plan.result.words)
    for group in range(job.ngroups):
        case.weight_lines.append("%02x %03x %s" % (tag, group, model.word_hex(result.words[group])))
    return Plan(job, result)


def job_from_v(case, tag, vs, nfft, ng, slot, ant_mask, gain=1.0):
    """A job whose users' reports carry the given V, (groups, Nt, Nc) each, instead of a channel."""
    nt = bin(ant_mask).count("1")
    ngroups = vs[0].shape[0]
    users = []
    for u, v in enumerate(vs):
        nc = v.shape[2]
        layout = case.default_layout(nt, nc, u)
        phi, psi = ch.decompose(v)
        phi_code, psi_code = ch.quantise(phi, psi, case.layout_codebook(layout))
        data = ch.pack_report(case.rng, layout, phi_code, psi_code, int(case.rng.integers(0, 17)))
        address = REPORT_BASE + case.regions * REPORT_REGION + int(case.rng.integers(0, 4096))
        case.regions += 1
        case.memory.write(address, data)
        users.append(model.UserCfg(address, len(data), case.layout_index(layout), nc))
    job = model.Job(tag, ant_mask, users, ngroups, model.NFFT_CODES[nfft], model.NG_CODES[ng], slot,
                    threshold=int(fp.from_float(2.0 ** -20)), gain=int(fp.from_float(gain)))
    result = model.run_job(job, case.layouts, case.memory)
    assert result.status == model.JOB_OK and result.complete
    for group in range(ngroups):
        case.weight_lines.append("%02x %03x %s" % (tag, group, model.word_hex(result.words[group])))
    return Plan(job, result)


def mode_job(case, tag, mode, ngroups, nfft, slot, ng=None):
    if ng is None:
        ng = max(1, min(16, nfft // ngroups))
        ng = 1 << (ng.bit_length() - 1)
    return case.add_job(tag, mode.streams, ngroups, nfft, ng, slot, mode.channel, ant_mask=mode.ant_mask,
                        **mode.options)


# THREADS


def run(case, plan, signal):
    """Firmware: run the job, then hand its bank to the tone thread."""
    case.run_job(plan)
    case.signal(signal, "fw")


def serve(case, plan, after, signal, ppdus):
    """Tone thread: one PPDU on the plan's bank for each symbol list, each behind its own TX vector.

    Returns (configuration, symbols, expected lines) of every PPDU.
    """
    case.wait(after, "tones")
    served = []
    for symbols in ppdus:
        case.txv(case.full_txv(plan), model.TXV_OK)
        case.ppdu_gap()
        first = len(case.expect)
        cfg = case.ppdu(symbols)
        assert cfg.bank == plan.bank
        served.append((cfg, symbols, case.expect[first:]))
    case.idle(DRAIN)
    case.signal(signal, "tones")
    return served


def probe_and_random(case, plan, count=1, amplitude=8192):
    nfft = model.nfft_tones(plan.job.nfft_code)
    return [case.probe_symbols(nfft, range(plan.job.k), case.table.tone_shift),
            case.random_symbols(nfft, count, amplitude)]


# MODEL CHECKS


def outputs(cfg, words, tone_map, symbols):
    return np.concatenate([model.precode(cfg, words, tone_map, index, lanes) for index, lanes in symbols])


def plain_outputs(cfg, words, tone_map, symbols):
    """The release 1.0 tone path, in which every live tone takes the word of its own group."""
    mask = np.array([(cfg.ant_mask >> p) & 1 for p in range(model.NANT)], dtype=bool)
    blocks = []
    for index, lanes in symbols:
        index = np.asarray(index, dtype=np.int64)
        lanes = np.asarray(lanes, dtype=np.int64)
        entry = np.asarray(tone_map, dtype=np.int64)[index & (model.NTONE - 1)]
        group = entry & 0x3FF
        live = (index < model.nfft_tones(cfg.nfft_code)) & (((entry >> 11) & 1) == 1) & (group < cfg.ngroups)
        w = words[np.where(live, group, 0)]
        y = np.zeros((len(index), model.NANT, 2), dtype=np.int64)
        for lane, column in cfg.lane_column.items():
            xr = lanes[:, lane, 0][:, None]
            xi = lanes[:, lane, 1][:, None]
            y[:, :, 0] += xr * w[:, :, column, 0] - xi * w[:, :, column, 1]
            y[:, :, 1] += xr * w[:, :, column, 1] + xi * w[:, :, column, 0]
        y = np.clip(model.round_shift(y, cfg.shift), -32768, 32767)
        y[:, ~mask, :] = 0
        y[~live] = 0
        blocks.append(y)
    return np.concatenate(blocks)


def opposite_extremes(words, group):
    """Parts of the words of g and g + 1 that go from 2,047 to -2,048, and from -2,048 to 2,047."""
    w0 = words[group]
    w1 = words[group + 1]
    down = int(((w0 == Q11_MAX) & (w1 == Q11_MIN)).sum())
    up = int(((w0 == Q11_MIN) & (w1 == Q11_MAX)).sum())
    return down, up


def visible_step(plan, w0, w1):
    """Largest |w1 - w0| over the parts that the plan's probe PPDU puts on the output."""
    antennas = [p for p in range(model.NANT) if (plan.job.ant_mask >> p) & 1]
    step = np.abs(np.asarray(w1) - np.asarray(w0))[antennas][:, :plan.job.k]
    return int(step.max())


# ALPHA 0


def alpha0_case(seed):
    case = Case("interp_alpha0_plain", seed, "two jobs on the same reports, one naming a plain tone map and "
                "one a map that held random fractions and was rewritten with alpha 0 in bits 23:16 and junk in "
                "the bits that stay reserved: read-back gives the stored fields only, and the same probe and "
                "random PPDUs on both banks, separate and back to back, give identical tones equal to the "
                "release 1.0 tone path", [24], use_cases=[1])
    mode = MODES["u2s4"]
    nfft = 512
    ngroups = 12
    plain = mode_job(case, 0xA1, mode, ngroups, nfft, 0)
    explicit = same_reports(case, plain, 0xA2, 1)

    entries = edge_map(case, nfft, ngroups)
    loaded = set_alpha(entries, nfft, random_alpha(case.rng, nfft))
    junk = case.rng.integers(0, 1 << 32, size=model.NTONE, dtype=np.int64) & RESERVED_BITS
    rewritten = entries | junk
    sample = [0, 1, nfft // 2, nfft // 2 + 5, nfft - 1] + [int(t) for t in case.rng.integers(2, nfft - 1, 4)]

    case.preamble()
    case.program_layouts()
    case.program_tone_map(0, entries, nfft)
    case.program_tone_map(1, loaded, nfft)
    for tone in sample:
        case.map_read(1, tone)
    case.program_tone_map(1, rewritten, nfft)
    for tone in sample:
        case.map_read(1, tone)
    assert np.array_equal(case.tone_maps[0], case.tone_maps[1])
    run(case, plain, "plain_done")

    symbols = [case.probe_symbols(nfft, range(plain.job.k), case.table.tone_shift),
               case.random_symbols(nfft, 2, extra_tones=[nfft + 3])]
    first = serve(case, plain, "plain_done", "plain_used", symbols)
    case.wait("plain_used", "fw")
    run(case, explicit, "explicit_done")
    second = serve(case, explicit, "explicit_done", "explicit_used", symbols)

    # both banks at no gap, the third vector sent during the first PPDU
    case.wait("explicit_used", "tones")
    sent = case.random_symbols(nfft, 1)
    case.txv(case.full_txv(plain), model.TXV_OK)
    case.idle(2)
    case.txv(case.full_txv(explicit), model.TXV_OK)
    case.ppdu_gap()
    back = []
    for plan, txv_at in ((plain, (0, 8, case.full_txv(plain), model.TXV_OK)), (explicit, None), (plain, None)):
        start = len(case.expect)
        cfg = case.ppdu(sent, txv_at=txv_at)
        assert cfg.bank == plan.bank
        back.append((cfg, sent, case.expect[start:]))
    case.idle(DRAIN)
    case.signal("tones_done", "tones")

    for (_, _, lines_a), (_, _, lines_b) in zip(first + back[:1], second + back[1:2]):
        assert lines_a == lines_b
    assert back[0][2] == back[2][2]
    words = plain.result.words
    for cfg, sent, _ in first + second + back:
        assert np.array_equal(outputs(cfg, words, case.tone_maps[cfg.slot], sent),
                              plain_outputs(cfg, words, case.tone_maps[cfg.slot], sent))
    finish_case(case, "tones_done")
    return case


# ALPHA 1 AND 255


def alpha_1_255_case(seed):
    case = Case("interp_alpha_1_255", seed, "three jobs on the same reports naming maps with alpha 1, alpha 255 "
                "and alpha 0 on every tone, groups of both parities, zeroed tones and the last group carrying "
                "the same fraction: probe, random and subset PPDUs on each bank, then the alpha 255 and plain "
                "banks alternating at no gap", [], use_cases=[1])
    mode = MODES["u8s1"]
    nfft = 256
    ngroups = 10
    low = mode_job(case, 0xB1, mode, ngroups, nfft, 2)
    high = same_reports(case, low, 0xB2, 3)
    plain = same_reports(case, low, 0xB3, 0)
    entries = edge_map(case, nfft, ngroups)

    case.preamble()
    case.program_layouts()
    case.program_tone_map(2, set_alpha(entries, nfft, 1), nfft)
    case.program_tone_map(3, set_alpha(entries, nfft, 255), nfft)
    case.program_tone_map(0, entries, nfft)

    users, nss = mode.subset
    symbols = probe_and_random(case, low, 1, 16384)
    served = {}
    for plan, name, after in ((low, "low", None), (high, "high", "low_used"), (plain, "plain", "high_used")):
        if after is not None:
            case.wait(after, "fw")
        run(case, plan, name + "_done")
        served[name] = serve(case, plan, name + "_done", name + "_served", symbols)

        # a PPDU for part of the users, whose lanes take other columns
        case.wait(name + "_served", "tones")
        case.txv(model.TxVector(plan.bank, plan.job.nfft_code, plan.job.ant_mask, users, nss), model.TXV_OK)
        case.ppdu_gap()
        sent = case.random_symbols(nfft, 1, 32767)
        served[name].append((case.ppdu(sent), sent, None))
        case.idle(DRAIN)
        case.signal(name + "_used", "tones")

    # alpha 255 and plain alternate with no gap, the third vector sent during the first PPDU
    case.wait("plain_used", "tones")
    case.txv(case.full_txv(high), model.TXV_OK)
    case.idle(2)
    case.txv(case.full_txv(plain), model.TXV_OK)
    case.ppdu_gap()
    sent = case.random_symbols(nfft, 1)
    order = []
    order.append(case.ppdu(sent, txv_at=(0, 20, case.full_txv(high), model.TXV_OK)))
    order.append(case.ppdu(sent))
    order.append(case.ppdu(sent))
    assert [cfg.bank for cfg in order] == [high.bank, plain.bank, high.bank]
    case.idle(DRAIN)
    case.signal("tones_done", "tones")

    # each fraction changes some tone against the plain map, and 255 is not the next group's word
    words = low.result.words
    plain_map = case.tone_maps[0]
    occupied, group, _ = model.tmap_fields(plain_map)
    next_map = np.where(occupied & (group + 1 < ngroups), plain_map + 1, plain_map)
    for name in ("low", "high"):
        for cfg, sent, _ in served[name]:
            blended = outputs(cfg, words, case.tone_maps[cfg.slot], sent)
            assert not np.array_equal(blended, plain_outputs(cfg, words, plain_map, sent))
            assert not np.array_equal(blended, plain_outputs(cfg, words, next_map, sent))
    for cfg, sent, _ in served["plain"]:
        assert np.array_equal(outputs(cfg, words, plain_map, sent), plain_outputs(cfg, words, plain_map, sent))
    group, alpha, live = map_fields(case, low)
    assert {int(g) % 2 for g in group[live & (alpha == 1)]} == {0, 1}
    assert (live & (group == ngroups - 1)).any()
    finish_case(case, "tones_done")
    return case


# OPPOSITE EXTREMES


def extremes_case(seed):
    groups = 9
    nfft = 2048
    gain = 16.0
    case = Case("interp_extremes", seed, "a one-stream job on eight antennas whose reports turn the phase of "
                "antennas 0 to 6 by pi from each group to the next, with JOB_GAIN %g, so most parts saturate "
                "to 2,047 in one group and -2,048 in the next and back: every alpha from 0 to 255 on every pair "
                "of groups, probe and full-scale random PPDUs" % gain, [], use_cases=[1])

    # magnitudes and phases of each antenna, kept away from the axes so both parts saturate
    rng = case.rng
    magnitude = rng.uniform(0.6, 1.0, size=8)
    magnitude /= np.linalg.norm(magnitude)
    phase = np.pi / 4 + np.arange(7) * np.pi / 2 + rng.uniform(-0.3, 0.3, size=7)
    v = np.zeros((groups, 8, 1), dtype=complex)
    for g in range(groups):
        v[g, :7, 0] = magnitude[:7] * np.exp(1j * (phase + np.pi * g))
        v[g, 7, 0] = magnitude[7]
    plan = job_from_v(case, 0xC1, [v], nfft, 16, 1, 0xFF, gain=gain)

    # the extremes are reached in both orders on every pair that the map blends
    words = plan.result.words[:, :, 0, :]
    for g in range(groups - 1):
        down, up = opposite_extremes(words, g)
        assert down >= 2 and up >= 2, (g, down, up)
    assert plan.result.weight_sat > 0

    tone = np.arange(nfft)
    entries = np.zeros(model.NTONE, dtype=np.int64)
    entries[:nfft] = model.tmap_value(1, tone >> 8, tone & 0xFF)
    assert (tone >> 8).max() == groups - 2

    case.preamble()
    case.program_layouts()
    case.program_tone_map(1, entries, nfft)
    run(case, plan, "job_done")
    symbols = [case.probe_symbols(nfft, [0], case.table.tone_shift), case.random_symbols(nfft, 1, 32767)]
    serve(case, plan, "job_done", "tones_done", symbols)
    finish_case(case, "tones_done")
    return case


# LAST GROUP


def last_group_case(seed):
    case = Case("interp_last_group", seed, "nonzero alpha on the last group of a job is taken as 0: a "
                "1,024-group job with alpha on group 1,023, whose word differs from those of groups 0 and 1,022, "
                "a 1,023-group job with alpha on groups 1,021 and 1,022 and on tones of group 1,023, which give "
                "zero data, then a 6-group job on the bank of the first, where group 6 still holds the first "
                "job's word", [], use_cases=[1])
    full = case.add_job(0xD1, [1], 1024, 4096, 4, 0, "correlated", ant_mask=0x0F)
    short = case.add_job(0xD2, [1], 1023, 4096, 4, 1, "iid", ant_mask=0xF0)
    small = case.add_job(0xD3, [2], 6, 256, 16, 2, "unitary", ant_mask=0x5A)

    full_map = edge_map(case, 4096, 1024, random_alpha(case.rng, 4096))
    full_map[4092:4096] = model.tmap_value(1, 1023, np.array([1, 128, 254, 255]))
    short_map = edge_map(case, 4096, 1023, random_alpha(case.rng, 4096))
    short_map[4093] = model.tmap_value(1, 1022, 255)
    short_map[4094:4096] = model.tmap_value(1, 1023, np.array([200, 255]))
    small_map = edge_map(case, 256, 6, random_alpha(case.rng, 256))

    # a blend of group 1,023 with group 0 or 1,022, or of the small job's last group with the stale
    # word, would show on the probe
    words = full.result.words
    for other in (0, 1022):
        assert visible_step(full, words[1023], words[other]) >= 128
    assert visible_step(small, small.result.words[5], words[6]) >= 128

    case.preamble()
    case.program_layouts()
    case.program_tone_map(0, full_map, 4096)
    case.program_tone_map(1, short_map, 4096)
    case.program_tone_map(2, small_map, 256)
    steps = ((full, "full", None), (short, "short", "full_used"), (small, "small", "short_used"))
    for plan, name, after in steps:
        if after is not None:
            case.wait(after, "fw")
        run(case, plan, name + "_done")
        serve(case, plan, name + "_done", name + "_used", probe_and_random(case, plan))
        group, alpha, live = map_fields(case, plan)
        nfft = model.nfft_tones(plan.job.nfft_code)
        _, written, _ = model.tmap_fields(case.tone_maps[plan.job.slot][:nfft])
        last = plan.job.ngroups - 1
        assert (live & (group == last) & (written > 0)).any() and not alpha[group == last].any()
        assert (live & (group == last - 1) & (alpha > 0)).any()
    assert small.bank == full.bank
    finish_case(case, "small_used")
    return case


# UNWRITTEN NEXT WORD


def unwritten_case(seed):
    case = Case("interp_unwritten_next", seed, "jobs of 1, 2 and 3 groups, the first and the third on one bank "
                "and the second on the other, with nonzero alpha on every tone: the word after each job's last "
                "group was never written since reset, so it holds whatever the RAM started with, and every tone "
                "must still be exact; PPDUs on both banks, then both at no gap", [21], use_cases=[1])
    one = case.add_job(0xE1, [1, 1], 1, 256, 16, 0, "iid", ant_mask=0x0F)
    two = case.add_job(0xE2, [2], 2, 512, 16, 1, "correlated", ant_mask=0x3C)
    three = case.add_job(0xE3, [1, 2], 3, 256, 16, 2, "unitary", ant_mask=0xF0)

    case.preamble()
    case.program_layouts()
    for plan in (one, two, three):
        nfft = model.nfft_tones(plan.job.nfft_code)
        alpha = random_alpha(case.rng, nfft)
        alpha[:2] = [255, 1]
        case.program_tone_map(plan.job.slot, edge_map(case, nfft, plan.job.ngroups, alpha), nfft)
    for plan, name, after in ((one, "one", None), (two, "two", "one_used"), (three, "three", "two_used")):
        if after is not None:
            case.wait(after, "fw")
        run(case, plan, name + "_done")
        serve(case, plan, name + "_done", name + "_used", probe_and_random(case, plan))
    assert (one.bank, two.bank, three.bank) == (1, 0, 1)

    case.wait("three_used", "tones")
    case.txv(case.full_txv(two), model.TXV_OK)
    case.idle(2)
    case.txv(case.full_txv(three), model.TXV_OK)
    case.ppdu_gap()
    assert case.ppdu(case.random_symbols(512, 1)).bank == two.bank
    assert case.ppdu(case.random_symbols(256, 1)).bank == three.bank
    case.idle(DRAIN)
    case.signal("tones_done", "tones")
    finish_case(case, "tones_done")
    return case


# GROUPING 1


def ng1_case(seed):
    case = Case("interp_ng1", seed, "grouping 1, so every tone is its own group, with a nonzero alpha on every "
                "occupied tone towards the next: a 256-group job of three streams and a 512-group single-user "
                "job on a sparse mask, probe and random PPDUs on each", [], use_cases=[1])
    first = case.add_job(0xF1, [2, 1], 256, 256, 1, 0, "iid", ant_mask=0x0F)
    second = case.add_job(0xF2, [2], 512, 512, 1, 1, "correlated", ant_mask=0b10110100, su=True, gain=1.25)

    case.preamble()
    case.program_layouts()
    for plan in (first, second):
        nfft = model.nfft_tones(plan.job.nfft_code)
        case.program_tone_map(plan.job.slot, edge_map(case, nfft, plan.job.ngroups, random_alpha(case.rng, nfft)),
                              nfft)
    for plan, name, after in ((first, "first", None), (second, "second", "first_used")):
        if after is not None:
            case.wait(after, "fw")
        run(case, plan, name + "_done")
        serve(case, plan, name + "_done", name + "_used", probe_and_random(case, plan))
        group, alpha, live = map_fields(case, plan)
        assert np.array_equal(group[live], np.flatnonzero(live))
    finish_case(case, "second_used")
    return case


# EVEN AND ODD GROUPS


def even_odd_case(seed):
    case = Case("interp_groups_even_odd", seed, "maps in which a third of the tones carry alpha 0 and the rest a "
                "random fraction, on even and odd groups alike, for four modes (eight one-stream users, two "
                "four-stream users with lambda and Frobenius, four two-stream users with gain and threshold, "
                "single-user steering on a sparse mask): probe, random and subset PPDUs at another shift", [],
                use_cases=[1])
    runs = [("u8s1", 2048, 33), ("u2s4", 1024, 20), ("u4s2", 512, 12), ("su", 256, 7)]
    plans = [mode_job(case, 0x90 + n, MODES[mode], ngroups, nfft, n)
             for n, (mode, nfft, ngroups) in enumerate(runs)]

    case.preamble()
    case.program_layouts()
    for plan in plans:
        nfft = model.nfft_tones(plan.job.nfft_code)
        alpha = random_alpha(case.rng, nfft, zero_share=1 / 3)
        case.program_tone_map(plan.job.slot, edge_map(case, nfft, plan.job.ngroups, alpha), nfft)
        group, forced, live = map_fields(case, plan)
        below = live & (group + 1 < plan.job.ngroups)
        kinds = {(int(g) % 2, int(a > 0)) for g, a in zip(group[below], forced[below])}
        assert kinds == {(0, 0), (0, 1), (1, 0), (1, 1)}

    for n, ((mode, nfft, _), plan) in enumerate(zip(runs, plans)):
        name = "job%d" % n
        if n > 0:
            case.wait("job%d_used" % (n - 1), "fw")
        run(case, plan, name + "_done")
        serve(case, plan, name + "_done", name + "_served", probe_and_random(case, plan))

        # the shift changes before the subset PPDU is computed, as it does in simulated time
        case.wait(name + "_served", "fw")
        case.set_tone_shift(int(case.rng.choice([0, 7, 9, 12])))
        case.signal(name + "_shift", "fw")
        users, nss = MODES[mode].subset
        subset = model.TxVector(plan.bank, plan.job.nfft_code, plan.job.ant_mask, users, nss)
        case.wait(name + "_shift", "tones")
        case.txv(subset, model.TXV_OK)
        case.ppdu_gap()
        case.ppdu(case.random_symbols(nfft, 1, 32767))
        case.idle(DRAIN)
        case.signal(name + "_used", "tones")
    finish_case(case, "job%d_used" % (len(plans) - 1))
    return case


def cases():
    return {
        "interp_alpha0_plain": alpha0_case,
        "interp_alpha_1_255": alpha_1_255_case,
        "interp_extremes": extremes_case,
        "interp_last_group": last_group_case,
        "interp_unwritten_next": unwritten_case,
        "interp_ng1": ng1_case,
        "interp_groups_even_odd": even_odd_case,
    }
