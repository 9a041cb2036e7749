from dataclasses import dataclass, field

import numpy as np

import czf_model as model
from cases_recovery import commit, finish_case, setup
from make_case import (
    ALPHA_KINDS, CTRL_CANCEL_COMMIT, DRAIN, REG_CTRL, REG_STATUS, Case, standard_map, with_alpha,
    with_reserved_junk)

CTRL_RELEASE = (1 << 3, 1 << 4)
TXV_LEAD = 64  # the MAC sends a TX vector at least this many cycles before the first tone


@dataclass
class Ppdu:
    plan: object  # None for a PPDU sent with no TX vector
    txv: model.TxVector = None
    symbols: list = field(default_factory=list)
    refused: list = field(default_factory=list)  # (txv, code) sent before this PPDU's own vector

    @property
    def length(self):
        return sum(len(index) for index, _ in self.symbols)


def train(case, ppdus, lead, gaps):
    """PPDUs back to back after a lead gap, with every TX vector planned on the cycle grid.

    gaps[k] is the idle gap before PPDU k (k >= 1). A vector is sent at least TXV_LEAD cycles before
    its PPDU, after the previous vector, and after the start of the PPDU two before its own, so the
    pending queue never holds more than two. Returns the configurations the PPDUs committed.
    """
    rng = case.rng
    starts = []
    issues = []
    gaps = [lead] + list(gaps)
    cursor = 0
    last_issue = -2
    after_muted = 0
    for k, ppdu in enumerate(ppdus):
        start = cursor + gaps[k]
        # a vector answered before a muted PPDU starts would serve it
        low = max(last_issue + 2, starts[k - 2] + 1 if k >= 2 else 0, after_muted)
        count = len(ppdu.refused) + (ppdu.txv is not None)
        if count:
            high = start - TXV_LEAD - 2 * (count - 1)
            if high < low:
                gaps[k] += low - high
                start += low - high
                high = low
            first = int(rng.integers(low, high + 1))
            issues.append([first + 2 * n for n in range(count)])
            last_issue = issues[-1][-1]
        else:
            issues.append([])
        if ppdu.txv is None:
            after_muted = start + 1
        starts.append(start)
        cursor = start + ppdu.length

    # place each vector in the gap or the PPDU that holds its cycle
    gap_events = [dict() for _ in ppdus]
    ppdu_events = [dict() for _ in ppdus]
    for k, ppdu in enumerate(ppdus):
        vectors = [(v, code) for v, code in ppdu.refused]
        if ppdu.txv is not None:
            vectors.append((ppdu.txv, model.TXV_OK))
        for cycle, (vector, code) in zip(issues[k], vectors):
            action = (lambda v, c: lambda: case.txv(v, c))(vector, code)
            holder = max(j for j in range(len(ppdus)) if starts[j] - gaps[j] <= cycle)
            if cycle < starts[holder]:
                offset = cycle - (starts[holder] - gaps[holder])
                gap_events[holder].setdefault(offset, []).append(action)
            else:
                position = cycle - starts[holder]
                for number, (index, _) in enumerate(ppdus[holder].symbols):
                    if position < len(index):
                        ppdu_events[holder].setdefault((number, position), []).append(action)
                        break
                    position -= len(index)
    return starts, gaps, gap_events, ppdu_events


def emit_gap(case, length, events):
    position = 0
    for offset in sorted(events):
        case.idle(offset - position)
        for action in events[offset]:
            action()
        position = offset
    case.idle(length - position)


def run_train(case, ppdus, lead, gaps, extra_events=None):
    starts, gaps, gap_events, ppdu_events = train(case, ppdus, lead, gaps)
    for key, actions in (extra_events or {}).items():
        k, position = key
        ppdu_events[k].setdefault(position, []).extend(actions)
    configs = []
    for k, ppdu in enumerate(ppdus):
        emit_gap(case, gaps[k], gap_events[k])
        cfg = case.ppdu(ppdu.symbols, events=ppdu_events[k])
        if ppdu.txv is None:
            assert cfg.muted
        else:
            assert not cfg.muted and cfg.bank == ppdu.txv.bank, (case.name, k, cfg, ppdu.txv)
        configs.append(cfg)
    return configs


# RANDOM MODES


# Counts of 9 to 16 antennas join the draws only once the sounding path takes them, so that the
# random cases keep their jobs until then.
WIDE_ANTENNA_COUNTS = [9, 10, 11, 12, 13, 14, 15, 16, 16]


def antenna_counts(narrow):
    """The counts a random case draws Nt from: its own up to 8, and 9 to 16 when jobs may use them."""
    if model.SOUND_ANT_MAX <= model.NLANE:
        return narrow
    return narrow + [n for n in WIDE_ANTENNA_COUNTS if n <= model.SOUND_ANT_MAX]


def random_mode(rng, su=False):
    """Antenna mask, streams of each user, and the job options."""
    nt = int(rng.choice(antenna_counts([1, 2, 3, 4, 4, 5, 6, 7, 8, 8, 8])))
    mask = 0
    # any nt of the 16 chains
    for antenna in rng.permutation(model.NANT)[:nt]:
        mask |= 1 << int(antenna)
    if su:
        ncs = [int(rng.integers(1, min(4, nt) + 1))]
    else:
        k = int(rng.integers(1, min(8, nt) + 1))
        ncs = []
        while k > 0:
            nc = int(rng.integers(1, min(4, k) + 1))
            ncs.append(nc)
            k -= nc
    options = dict(
        channel=str(rng.choice(["iid", "correlated", "unitary"])),
        lam=float(rng.choice([0.0, 2.0 ** -8, 2.0 ** -5])),
        frobenius=bool(rng.integers(0, 2)),
        gain=float(rng.choice([1.0, 1.25])),
        ant_mask=mask,
        su=su,
    )
    return ncs, options


def random_ppdu(case, plan, rng):
    """A PPDU that serves a random, shuffled subset of the job's users."""
    job = plan.job
    nfft = model.nfft_tones(job.nfft_code)
    count = int(rng.integers(1, len(job.users) + 1))
    users = [int(u) for u in rng.permutation(len(job.users))[:count]]
    txv = model.TxVector(plan.bank, job.nfft_code, job.ant_mask, users, [job.users[u].nc for u in users])
    symbols = 2 if nfft <= 512 and rng.integers(0, 4) == 0 else 1
    extra = [nfft + int(rng.integers(0, 4096 - nfft))] if nfft < 4096 and rng.integers(0, 10) == 0 else []
    amplitude = int(rng.choice([2048, 8192, 16384, 32767]))
    refused = []
    if rng.integers(0, 12) == 0:
        wrong = list(txv.nss)
        wrong[0] = wrong[0] % 4 + 1
        mismatched = model.TxVector(plan.bank, job.nfft_code, job.ant_mask, users, wrong)
        # A stream sum past 8 is malformed, which the check finds before the mode.
        refused.append((mismatched, model.TXV_MALFORMED if sum(wrong) > 8 else model.TXV_MODE))
    if rng.integers(0, 25) == 0:
        malformed = model.TxVector(plan.bank, 5, job.ant_mask, users, list(txv.nss))
        refused.append((malformed, model.TXV_MALFORMED))
    return Ppdu(plan, txv, case.random_symbols(nfft, symbols, amplitude, extra), refused)


def random_gaps(rng, count):
    return [0 if rng.integers(0, 2) == 0 else int(rng.integers(1, 120)) for _ in range(count)]


def random_case(seed, total=200, alpha=False):
    if alpha:
        case = Case("ppdu_random_alpha_%d" % total, seed, "the PPDUs of ppdu_random_%d with each job's tone "
                    "map drawn plain, with alpha from the tone positions, with random alpha on every tone or "
                    "on about half of them, and with junk in the reserved bits of a quarter of the entries "
                    "of half the maps: every tone is exact at its input cycle plus L, and alpha is forced to "
                    "0 on the last group of every bank" % total, [4, 21, 24], use_cases=[1])
    else:
        case = Case("ppdu_random_%d" % total, seed, "%d PPDUs of random FFT size, users, streams and antenna "
                    "masks, from banks written by eight jobs while PPDUs run, with random TX-vector timing, "
                    "vectors up to two PPDUs ahead, minimum gaps and refused vectors: every tone is exact at "
                    "its input cycle plus L" % total, [4], use_cases=[1])
    rng = case.rng
    sizes = [256, 512, 1024, 256, 4096, 512, 256, 1024]
    # The maps draw from a generator of their own, so the traffic is that of the plain case.
    map_rng = np.random.default_rng([seed, 1])
    kinds = [str(k) for k in map_rng.permutation(ALPHA_KINDS * 2)] if alpha else ["plain"] * len(sizes)
    junk = [bool(j) for j in map_rng.permutation([True, False] * 4)] if alpha else [False] * len(sizes)
    su_job = int(rng.integers(0, len(sizes)))
    plans = []
    for n, nfft in enumerate(sizes):
        ncs, options = random_mode(rng, su=n == su_job)
        channel = options.pop("channel")
        # each job brings its own layouts, programmed just before its doorbell
        case.layouts = [None] * model.NLAYOUT
        case.layout_keys = {}
        ngroups = int(rng.integers(6, 33))
        plan = case.add_job(n + 1, ncs, ngroups, nfft, 16, 0, channel, **options)
        plan.layouts = list(case.layouts)
        plans.append(plan)
    case.preamble()

    # PPDUs per train: the first train serves the first job alone, then each job adds a train
    rounds = len(plans)
    singles = 3
    per_round = (total - singles * (rounds - 1)) // rounds
    counts = [per_round] * rounds
    counts[-1] += total - singles * (rounds - 1) - sum(counts)
    sent = 0

    def program(plan, slot):
        job = plan.job
        job.slot = slot
        nfft = model.nfft_tones(job.nfft_code)
        case.program_layouts(plan.layouts)
        entries = standard_map(case, nfft, job.ngroups)
        number = plans.index(plan)
        if alpha:
            entries = with_alpha(entries, nfft, job.ngroups, map_rng, kinds[number])
        if junk[number]:
            entries = with_reserved_junk(entries, nfft, map_rng)
        case.program_tone_map(slot, entries, nfft)

    def pick(banks):
        # shorter PPDUs are picked more often to keep the run short
        weights = np.array([1 / np.sqrt(model.nfft_tones(case.table.meta[b].nfft_code)) for b in banks])
        return banks[int(rng.choice(len(banks), p=weights / weights.sum()))]

    # first job
    program(plans[0], 0)
    case.stage(plans[0])
    case.fw("doorbell")
    case.grant(plans[0])
    case.wait_job(plans[0])
    case.signal("done0", "fw")
    case.wait("done0", "tones")

    for n in range(1, rounds + 1):
        final = n == rounds
        banks = [b for b in (0, 1) if case.table.state[b] in (model.BANK_READY, model.BANK_USED)]

        # PPDUs on either complete bank, then the bank kept for the next job's run
        keep = pick(banks)
        sequence = [pick(banks) for _ in range(counts[n - 1])]
        if not final:
            sequence[-2:] = [keep, keep]
        ppdus = []
        for bank in sequence:
            plan = next(p for p in plans if p.bank == bank and case.table.meta[bank].tag == p.job.tag)
            ppdus.append(random_ppdu(case, plan, rng))
        if rng.integers(0, 3) == 0:
            ppdus[int(rng.integers(0, len(ppdus) - 2))] = Ppdu(None, symbols=case.random_symbols(256, 1))
        extra = {}
        if not final:
            plan = next(p for p in plans if p.bank == keep and case.table.meta[keep].tag == p.job.tag)
            single = [random_ppdu(case, plan, rng) for _ in range(singles)]
            for ppdu in single:
                ppdu.refused = []

            def free(name="free%d" % n, bank=keep):
                names = [t.bank for t in case.table.pending] + [v[2].bank for v in case.in_flight]
                assert all(b == bank for b in names), (case.name, name, names)
                case.tone_line("signal %s" % name)

            extra[(len(ppdus), (0, 32))] = [free]
            ppdus += single
        run_train(case, ppdus, TXV_LEAD + int(rng.integers(0, 40)), random_gaps(rng, len(ppdus) - 1), extra)
        sent += len(ppdus)
        case.idle(DRAIN)
        if final:
            case.signal("tones_done", "tones")
            break
        case.signal("idle%d" % n, "tones")

        # the next job runs on the other bank while the kept bank serves the single PPDUs
        plan = plans[n]
        other = 1 - keep
        case.wait("free%d" % n, "fw")
        if case.table.state[other] == model.BANK_READY:
            case.write(REG_CTRL, CTRL_RELEASE[other])
            case.table.release(other)
        locked = model.locked_slots(case.table)
        slot = int(rng.choice([s for s in range(model.NSLOT) if s not in locked]))
        program(plan, slot)
        case.stage(plan)
        case.fw("doorbell")
        case.grant(plan)
        assert plan.bank == other
        case.wait_job(plan)
        case.wait("idle%d" % n, "fw")
        shift = int(rng.choice([9, 10, 11, 12]))
        case.set_tone_shift(shift)
        case.signal("done%d" % n, "fw")
        case.wait("done%d" % n, "tones")

    assert sent == total, (sent, total)
    finish_case(case, "tones_done")
    return case


# MODE SWITCH


def mode_switch_case(seed, interpolated=False):
    if interpolated:
        case = Case("ppdu_mode_switch_alpha", seed, "the PPDUs of ppdu_mode_switch at the minimum gap, "
                    "the 4,096-tone eight-user PPDU on a map with random alpha on every tone, the 256-tone "
                    "single-user PPDU on a plain map and the four-user PPDU back on the interpolated map: "
                    "every tone is exact at its input cycle plus L across both switches", [21],
                    use_cases=[4])
    else:
        case = Case("ppdu_mode_switch", seed, "a 4,096-tone PPDU for eight users, a 256-tone single-user "
                    "PPDU and a four-user PPDU, each at the minimum gap: every tone is exact at its input "
                    "cycle plus L", [], use_cases=[4])
    single = case.add_job(0x41, [2], 8, 256, 16, 0, "iid", ant_mask=0x3C, su=True, gain=1.25)
    eight = case.add_job(0x42, [1] * 8, 64, 4096, 16, 1, "correlated")
    if interpolated:
        case.preamble()
        case.program_layouts()
        case.program_tone_map(0, standard_map(case, 256, 8), 256)
        alpha_map = with_alpha(standard_map(case, 4096, 64), 4096, 64, case.rng, "random")
        case.program_tone_map(1, alpha_map, 4096)
    else:
        setup(case, [single, eight])
    case.run_job(single)
    case.signal("single_done", "fw")
    commit(case, single, "single_done", "single_used", case.random_symbols(256, 1))
    case.wait("single_used", "fw")
    case.run_job(eight)
    case.signal("eight_done", "fw")

    # both first vectors pending before the 4,096-tone PPDU, the third sent during it
    case.wait("eight_done", "tones")
    four = model.TxVector(eight.bank, eight.job.nfft_code, 0xFF, [6, 1, 3, 4], [1, 1, 1, 1])
    ppdus = [Ppdu(eight, case.full_txv(eight), case.random_symbols(4096, 1, 16384)),
             Ppdu(single, case.full_txv(single), case.random_symbols(256, 1, 16384)),
             Ppdu(eight, four, case.random_symbols(4096, 1, 16384))]
    configs = run_train(case, ppdus, TXV_LEAD + 10, [0, 0])
    assert [c.bank for c in configs] == [eight.bank, single.bank, eight.bank]
    if interpolated:
        assert [c.slot for c in configs] == [1, 0, 1]
    case.idle(DRAIN)
    case.signal("tones_done", "tones")
    finish_case(case, "tones_done")
    return case


# VECTORS ANSWERED IN THE PPDU-START CYCLE


def same_cycle_case(seed):
    case = Case("txv_commit_same_cycle", seed, "TX vectors answered in the PPDU-start cycle with zero, one "
                "and two vectors pending, a refusal with two pending, and CANCEL_COMMIT in the PPDU-start "
                "cycle: the PPDU takes the head as it stood, refused vectors leave the queue unchanged, and "
                "every PPDU is exact", [], use_cases=[1])
    first = case.add_job(0x61, [1, 2], 4, 256, 16, 0, "iid", ant_mask=0x0F)
    second = case.add_job(0x62, [2, 2], 5, 256, 16, 1, "unitary")
    setup(case, [first, second])
    case.run_job(first)
    case.signal("first_done", "fw")
    commit(case, first, "first_done", "first_used", case.random_symbols(256, 1))
    case.wait("first_used", "fw")
    case.run_job(second)
    case.signal("second_done", "fw")

    one = case.full_txv(first)
    two = case.full_txv(second)
    bad = model.TxVector(second.bank, second.job.nfft_code, second.job.ant_mask, [0, 1], [2, 1])
    steps = []  # firmware steps, in the order the tone thread asks for them

    def symbols():
        return case.random_symbols(256, 1)

    def pause(name):
        case.idle(DRAIN)
        case.signal(name, "tones")
        case.wait(name + "_read", "tones")
        steps.append(("status", name, case.status_value(queue=0, results=0)))

    def cancel(name):
        case.signal(name, "tones")
        case.idle(1)
        steps.append(("cancel", name, None))

    def answered_at_start(vector, code):
        case.txv(vector, code)
        case.idle(model.TXV_LAT)

    def two_pending():
        case.txv(one, model.TXV_OK)
        case.idle(6)
        case.txv(two, model.TXV_OK)
        case.idle(70)

    case.wait("second_done", "tones")
    # none pending: the PPDU is muted and the vector serves the next one
    answered_at_start(one, model.TXV_OK)
    assert case.ppdu(symbols()).muted
    pause("empty")
    case.idle(70)
    # one pending: the PPDU takes it and the new vector queues behind
    answered_at_start(two, model.TXV_OK)
    assert case.ppdu(symbols()).bank == first.bank
    assert case.ppdu(symbols()).bank == second.bank
    pause("one")
    # two pending: FULL, and the queue keeps the second
    two_pending()
    answered_at_start(one, model.TXV_FULL)
    assert case.ppdu(symbols()).bank == first.bank
    assert case.ppdu(symbols()).bank == second.bank
    assert case.ppdu(symbols()).muted
    pause("full")
    # two pending and a vector refused for its mode
    two_pending()
    answered_at_start(bad, model.TXV_MODE)
    assert case.ppdu(symbols()).bank == first.bank
    pause("mode")
    assert case.ppdu(symbols()).bank == second.bank
    case.idle(70)
    # CANCEL_COMMIT written in the PPDU-start cycle acts in the next cycle, so it also drops a
    # vector answered in the start cycle
    case.txv(one, model.TXV_OK)
    case.idle(6)
    case.txv(two, model.TXV_OK)
    case.idle(model.TXV_LAT - 1)
    cancel("cancel_answered")
    taken = case.ppdu(symbols())
    case.table.cancel()
    assert taken.bank == first.bank
    assert case.ppdu(symbols()).muted
    pause("after_cancel_answered")
    # CANCEL_COMMIT written in the PPDU-start cycle with two pending: the second is dropped
    two_pending()
    cancel("cancel_pending")
    taken = case.ppdu(symbols())
    case.table.cancel()
    assert taken.bank == first.bank
    assert case.ppdu(symbols()).muted
    pause("after_cancel_pending")
    case.signal("tones_done", "tones")

    # the firmware writes CANCEL_COMMIT with its access in the PPDU-start cycle
    for kind, name, value in steps:
        case.wait(name, "fw")
        if kind == "cancel":
            case.write(REG_CTRL, CTRL_CANCEL_COMMIT)
        else:
            case.read(REG_STATUS, *value)
            case.signal(name + "_read", "fw")
    finish_case(case, "tones_done")
    return case


def cases():
    return {
        "ppdu_random_200": random_case,
        "ppdu_random_alpha_200": lambda seed: random_case(seed, alpha=True),
        "ppdu_mode_switch": mode_switch_case,
        "ppdu_mode_switch_alpha": lambda seed: mode_switch_case(seed, interpolated=True),
        "txv_commit_same_cycle": same_cycle_case,
    }
