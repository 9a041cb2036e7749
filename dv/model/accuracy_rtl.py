#!/usr/bin/env python3
import argparse
import os
import subprocess
import sys
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np

import accuracy
import czf_channel as ch
import czf_float as fp
import czf_model as model
import make_case as mc

# Eight one-stream users on antennas 0 to 7, and on all 16 chains at F = 16. The 16-antenna sets take
# the channels of accuracy.py's run over 16 antennas.
ANT_MASKS = {8: 0x00FF, accuracy.WIDE_NT: 0xFFFF}
SEED_OFFSETS = {8: 0, accuracy.WIDE_NT: accuracy.WIDE_SEED_OFFSET}
TAG_BASES = {8: (0x80, 0xA0), accuracy.WIDE_NT: (0xC0, 0xE0)}  # lambda 0 and MMSE jobs
STREAMS = [1] * 8
K = sum(STREAMS)
CODEBOOK = (7, 9)
NFFT = 4096
NG = 4
SLOT = 0
JOB_GROUPS = model.MAX_GROUPS

# Tone t of probe symbol s carries 2^TONE_SHIFT on stream COLUMNS_PER_SYMBOL * s + t // JOB_GROUPS, and
# the tone map sends it to group t % JOB_GROUPS. With TONE_SHIFT 11 the tone arithmetic gives
# (2^11 w + 2^10) >>> 11 = w, so every output tone is one 12-bit weight column, unsaturated.
TONE_SHIFT = 11
COLUMNS_PER_SYMBOL = NFFT // JOB_GROUPS
PROBE_SYMBOLS = K // COLUMNS_PER_SYMBOL

# MMSE jobs: each user's report carries one code for the job, drawn over the range of accuracy.py. Even
# users hold it in mode 1 at the start of an 8-bit header, odd users in mode 2 at bit 5 of a 16-bit one.
MMSE_LAYOUTS = ((8, 0, ch.SNR_USER), (16, 5, ch.SNR_STREAM))
MMSE_SEED_OFFSET = 2000


# PROBE PPDU


def probe_map():
    tones = np.arange(model.NTONE)
    return (1 << 11) | (tones % JOB_GROUPS)


def probe_symbols():
    symbols = []
    tones = np.arange(NFFT)
    for symbol in range(PROBE_SYMBOLS):
        lanes = np.zeros((NFFT, model.NSTREAM, 2), dtype=np.int64)
        lanes[tones, COLUMNS_PER_SYMBOL * symbol + tones // JOB_GROUPS, 0] = 1 << TONE_SHIFT
        symbols.append((tones, lanes))
    return symbols


def probe_position(line):
    """Group and column carried by the probe tone on output line `line`."""
    symbol, tone = divmod(line, NFFT)
    return tone % JOB_GROUPS, COLUMNS_PER_SYMBOL * symbol + tone // JOB_GROUPS, tone


def check_probe_arithmetic(cfg, words, tone_map, ngroups):
    """Model check: every probe tone returns its weight column exactly, and nothing saturates."""
    counts = model.ToneCounts()
    for symbol, (tones, lanes) in enumerate(probe_symbols()):
        out = model.precode(cfg, words, tone_map, tones, lanes, counts)
        group, column, _ = probe_position(symbol * NFFT + tones)
        live = group < ngroups
        expected = np.where(live[:, None, None], words[np.minimum(group, ngroups - 1), :, column], 0)
        assert np.array_equal(out, expected), "a probe tone does not return its weight column"
    assert counts.saturated == 0 and counts.range_errors == 0


# CASES


def mmse_layout(nt, user):
    header_bits, snr_pos, snr_mode = MMSE_LAYOUTS[user % 2]
    return ch.make_layout(nt, 1, CODEBOOK, header_bits=header_bits, snr_pos=snr_pos, snr_mode=snr_mode)


def build_case(name, seed, tag, gain, codes, mmse=None, nt=8):
    """One sounding job of the set's groups, then a probe PPDU on its bank.

    mmse: None for a job at lambda 0, or (JOB_LAMBDA, SNR code of each user) for an MMSE job.
    """
    ngroups = len(codes[0][0])
    kind = "" if mmse is None else "MMSE "
    case = mc.Case(name, seed, "%saccuracy job of %d groups on %d antennas at JOB_GAIN %.6g: job time, result, "
                   "and a probe PPDU that returns every weight column" % (kind, ngroups, nt, fp.to_float(gain)), [],
                   use_cases=[3])
    users = []
    for user, (phi_code, psi_code) in enumerate(codes):
        if mmse is None:
            layout = ch.make_layout(nt, 1, CODEBOOK)
            data = ch.pack_report(case.rng, layout, phi_code, psi_code)
        else:
            layout = mmse_layout(nt, user)
            data = ch.pack_report(case.rng, layout, phi_code, psi_code, snr_codes=[mmse[1][user]])
        address = mc.REPORT_BASE + user * mc.REPORT_REGION
        case.memory.write(address, data)
        users.append(model.UserCfg(address, len(data), case.layout_index(layout), STREAMS[user]))
    job = model.Job(tag, ANT_MASKS[nt], users, ngroups, model.NFFT_CODES[NFFT], model.NG_CODES[NG], SLOT,
                    lam=0 if mmse is None else mmse[0], threshold=0, gain=gain, mmse=mmse is not None)
    result = model.run_job(job, case.layouts, case.memory)
    assert result.status == model.JOB_OK and result.complete
    if mmse is not None:
        assert result.codes == list(mmse[1])
    for group in range(ngroups):
        case.weight_lines.append("%02x %03x %s" % (tag, group, model.word_hex(result.words[group])))
    plan = mc.Plan(job, result)

    # firmware
    case.preamble()
    case.program_layouts()
    case.program_tone_map(SLOT, probe_map(), NFFT)
    case.set_tone_shift(TONE_SHIFT)
    case.status(muted=True, idle=True)
    case.run_job(plan)
    case.signal("job_done", "fw")

    # tones
    case.wait("job_done", "tones")
    case.txv(case.full_txv(plan), model.TXV_OK)
    case.ppdu_gap()
    cfg = case.ppdu(probe_symbols())
    assert not cfg.muted and cfg.shift == TONE_SHIFT
    check_probe_arithmetic(cfg, case.table.words[cfg.bank], case.tone_maps[SLOT], ngroups)
    case.idle(mc.DRAIN)
    case.signal("tones_done", "tones")

    case.wait("tones_done", "fw")
    case.counters()
    case.status(muted=False, idle=True)
    return case, result


def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


def read_tone_log(path, ngroups):
    """Weights (groups, antennas, columns, I/Q) returned by the RTL's probe tones."""
    q11 = np.zeros((ngroups, model.NANT, model.NSTREAM, 2), dtype=np.int64)
    seen = np.zeros((ngroups, model.NSTREAM), dtype=bool)
    line = 0
    with open(path) as log:
        for text in log:
            if text.startswith("#"):
                continue
            fields = text.split()
            if len(fields) != 4:
                raise ValueError("%s: unreadable line %r" % (path, text))
            user = int(fields[1], 16)
            data = int(fields[3], 16)
            group, column, tone = probe_position(line)
            if line >= PROBE_SYMBOLS * NFFT or (user & 0xFFF) != tone:
                raise ValueError("%s: output tone %d has tuser %04x, expected tone %d"
                                 % (path, line, user, tone))
            line += 1
            if group >= ngroups:
                continue
            for antenna in range(model.NANT):
                for part in range(2):
                    value = signed16((data >> (32 * antenna + 16 * part)) & 0xFFFF)
                    if not -2048 <= value <= 2047:
                        raise ValueError("%s: group %d column %d antenna %d returned %d, outside Q1.11"
                                         % (path, group, column, antenna, value))
                    q11[group, antenna, column, part] = value
            seen[group, column] = True
    if line != PROBE_SYMBOLS * NFFT or not seen.all():
        raise ValueError("%s: %d output tones, expected %d" % (path, line, PROBE_SYMBOLS * NFFT))
    return q11


def run_case(task):
    """Generate, simulate and read back one job. Returns the weights of the model and of the RTL."""
    name, folder, gain, tag, codes, mmse, nt, options = task
    case, result = build_case(name, options["seed"], tag, gain, codes, mmse, nt)
    case.write_files(folder)
    tone_log = os.path.join(folder, "tone_log.txt")
    if os.path.exists(tone_log):
        os.remove(tone_log)
    with open(os.path.join(folder, "run.log"), "w") as log:
        status = subprocess.run([options["binary"], "+case=" + folder, "+seed=%d" % options["tb_seed"],
                                 "+max_cycles=%d" % options["max_cycles"], "+tone_log=" + tone_log],
                                stdout=log, stderr=subprocess.STDOUT).returncode
    with open(os.path.join(folder, "run.log")) as log:
        lines = log.read().splitlines()
    summary = [x for x in lines if x.endswith(" failed") and x.split()[0].isdigit()]
    sink = [x for x in lines if x.startswith("ifft sink:")]
    passed = status == 0 and bool(summary) and summary[-1].endswith(", 0 failed")
    probes = PROBE_SYMBOLS * NFFT
    exact = bool(sink) and ("%d tones presented, %d checked, 0 wrong," % (probes, probes)) in sink[-1]
    rtl = None
    error = None
    if passed:
        try:
            rtl = read_tone_log(tone_log, result.words.shape[0])
        except (OSError, ValueError) as problem:
            error = str(problem)
    return {"name": name, "passed": passed, "exact": exact, "status": status,
            "summary": summary[-1] if summary else None, "sink": sink[-1] if sink else None,
            "model": result.words, "rtl": rtl, "error": error}


def model_leakage(task):
    """Leakage of the unlimited words. These jobs leave the limit bit clear, so the limits are the
    reset value of 1.0, and the limited words that measure also forms are not read."""
    h, gain, nt = task
    return accuracy.measure(h, nt, K, gain, False, None)[0]


def model_mmse(task):
    """The model's Q1.11 weights of every group with its job's lambdas, and their relative errors."""
    h, gain, lambdas, nt = task
    error, _, _, _, q11 = accuracy.measure_mmse(h, nt, K, lambdas, gain, False)
    return q11, error


# REPORT


def figures(name, label, h, cond, leakage_model, words_model, words_rtl, jobs, nt):
    """Compare the RTL's weights and figure with the model's. Returns (passed, failed)."""
    passed = 0
    failed = 0
    hc = accuracy.channel_matrix(h, nt, K)
    physical = model.active_antennas(ANT_MASKS[nt])

    # The case's weights come through the report path and must be the ones accuracy.py measures.
    from_cases = accuracy.leakage_db(hc, accuracy.q11_matrix(words_model[:, physical], nt, K))
    if np.array_equal(from_cases, leakage_model):
        passed += 1
    else:
        failed += 1
        print("FAIL %s %s: the weights of the cases differ from the accuracy measure's" % (name, label))

    if words_rtl is None:
        print("FAIL %s %s: no RTL figure, a job did not run" % (name, label))
        return passed, failed + 2
    equal = (words_rtl == words_model).all(axis=(1, 2, 3))
    leakage_rtl = accuracy.leakage_db(hc, accuracy.q11_matrix(words_rtl[:, physical], nt, K))
    figure_rtl = accuracy.percentile_99(leakage_rtl)
    figure_model = accuracy.percentile_99(leakage_model)
    above, worst = accuracy.misses(leakage_rtl)
    above_model, _ = accuracy.misses(leakage_model)
    for group in above:
        job, index = divmod(int(group), JOB_GROUPS)
        print("  %s %s group %5d (job %d group %4d): condition %6.1f, worst stream %6.1f dB"
              % (name, label, group, job, index, cond[group], worst[group]))

    if equal.all():
        agree = figure_rtl == figure_model and np.array_equal(above, above_model)
        if agree:
            passed += 1
        else:
            failed += 1
            print("FAIL %s %s: equal weights but figures %.6f and %.6f dB"
                  % (name, label, figure_rtl, figure_model))
    else:
        failed += 1
        print("FAIL %s %s: %d groups whose RTL weights differ from the model's"
              % (name, label, int((~equal).sum())))

    met = figure_rtl < accuracy.TARGET_DB
    passed += int(met)
    failed += int(not met)
    print("%-10s %s: %d groups in %d jobs, RTL 99th percentile leakage %.1f dB (model %.1f dB), "
          "%d groups above %.0f dB, %d of %d weight words bit-exact, target %s"
          % (name, label, len(cond), jobs, figure_rtl, figure_model, len(above), accuracy.TARGET_DB,
             int(equal.sum()), len(equal), "met" if met else "missed"))
    return passed, failed


def mmse_figures(name, label, h, gain, lambdas, direct, words_model, words_rtl, jobs, nt):
    """Compare the RTL's MMSE weights with the model's and print their relative error, which has no target.

    direct: (Q1.11 weights, relative errors) of accuracy.measure_mmse on the same groups and lambdas.
    Returns (passed, failed).
    """
    passed = 0
    failed = 0
    q11_direct, error_model = direct

    # The case's weights come through the SNR codes in the reports and must be the direct model's.
    if np.array_equal(model.to_words(q11_direct, ANT_MASKS[nt]), words_model):
        passed += 1
    else:
        failed += 1
        print("FAIL %s %s: the weights of the cases differ from the model's with the same lambdas" % (name, label))

    if words_rtl is None:
        print("FAIL %s %s: no RTL figure, a job did not run" % (name, label))
        return passed, failed + 1
    equal = (words_rtl == words_model).all(axis=(1, 2, 3))
    hc = accuracy.channel_matrix(h, nt, K)
    reference = accuracy.mmse_reference(hc, lambdas, fp.to_float(gain), False)
    physical = model.active_antennas(ANT_MASKS[nt])
    error_rtl = accuracy.relative_error(accuracy.q11_matrix(words_rtl[:, physical], nt, K), reference)
    figure_rtl = np.percentile(error_rtl, 99)
    figure_model = np.percentile(error_model, 99)
    if equal.all() and figure_rtl == figure_model:
        passed += 1
    else:
        failed += 1
        print("FAIL %s %s: %d groups whose RTL weights differ from the model's, figures %.6e and %.6e"
              % (name, label, int((~equal).sum()), figure_rtl, figure_model))
    print("%-15s %s: %d groups in %d jobs, RTL 99th percentile relative error %.2e (model %.2e), "
          "%d of %d weight words bit-exact, measured only"
          % ("mmse " + name, label, len(equal), jobs, figure_rtl, figure_model, int(equal.sum()), len(equal)))
    return passed, failed


def gain_label(gain):
    return ("%.2f" % fp.to_float(gain)).replace(".", "p")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--binary", required=True, help="testbench built with the tone log")
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--gains", default="1.0,1.25")
    parser.add_argument("--mmse-gains", default="1.25", help="gains of the MMSE jobs, none if empty")
    parser.add_argument("--mmse-scale", type=float, default=float(K), help="JOB_LAMBDA of the MMSE jobs")
    parser.add_argument("--groups", type=int, default=10000)
    parser.add_argument("--nts", default="8,%d" % accuracy.WIDE_NT, help="antenna counts, 8 on antennas 0 to 7 "
                        "and %d on all chains" % accuracy.WIDE_NT)
    parser.add_argument("--seed", type=int, default=1, help="seed of the channels")
    parser.add_argument("--case-seed", type=int, default=1)
    parser.add_argument("--tb-seed", type=int, default=1)
    parser.add_argument("--max-cycles", type=int, default=5000000)
    args = parser.parse_args()

    started = time.time()
    binary = os.path.abspath(args.binary)
    if not os.access(binary, os.X_OK):
        print("no testbench at %s" % binary)
        print("0 passed, 1 failed")
        return 1
    gains = [int(fp.from_float(float(g))) for g in args.gains.split(",")]
    mmse_gains = [int(fp.from_float(float(g))) for g in args.mmse_gains.split(",") if g.strip()]
    scale = int(fp.from_float(args.mmse_scale))
    options = {"binary": binary, "seed": args.case_seed, "tb_seed": args.tb_seed,
               "max_cycles": args.max_cycles}
    passed = 0
    failed = 0

    # A job of more than SOUND_ANT_MAX antennas is refused, so its sets cannot run and fail.
    nts = []
    for nt in (int(n) for n in args.nts.split(",")):
        assert nt in ANT_MASKS, "antenna counts are %s" % sorted(ANT_MASKS)
        if nt > model.SOUND_ANT_MAX:
            print("FAIL Nt %d: not run, the package's SOUND_ANT_MAX of %d refuses the jobs"
                  % (nt, model.SOUND_ANT_MAX))
            failed += 1
        else:
            nts.append(nt)
    sets = {nt: accuracy.channel_sets(args.seed + SEED_OFFSETS[nt], args.groups, nt, STREAMS, CODEBOOK)
            for nt in nts}
    for nt in nts:
        print("Nt %d on antennas %04x (F = %d), streams %s, per-stream normalisation, lambda 0, codebook %s, "
              "jobs of up to %d groups, TONE_SHIFT %d"
              % (nt, ANT_MASKS[nt], model.job_frame(nt), STREAMS, CODEBOOK, JOB_GROUPS, TONE_SHIFT))

    # one case a job, listed by (Nt, kind, gain, set)
    tasks = []
    members = {}
    for nt in nts:
        prefix = "" if nt == 8 else "nt%d_" % nt
        for gain in gains:
            for name, h, cond, codes in sets[nt]:
                for job, start in enumerate(range(0, len(cond), JOB_GROUPS)):
                    chunk = [(phi[start:start + JOB_GROUPS], psi[start:start + JOB_GROUPS]) for phi, psi in codes]
                    case_name = "%s%s_gain%s_job%d" % (prefix, name, gain_label(gain), job)
                    members.setdefault((nt, "plain", gain, name), []).append(case_name)
                    tasks.append((case_name, os.path.abspath(os.path.join(args.out, case_name)), gain,
                                  TAG_BASES[nt][0] + job, chunk, None, nt, options))

    # MMSE jobs: one SNR code a user and job, so the lambdas of a group are those of its job
    rng = np.random.default_rng(args.seed + MMSE_SEED_OFFSET)
    mmse_lambdas = {}
    if mmse_gains and nts:
        low, high = (int(c) for c in ch.snr_code(accuracy.MMSE_SNR_DB))
        print("MMSE jobs: JOB_LAMBDA %.6g, one SNR code a user and job, uniform over %d to %d (%.0f to %.0f dB), "
              "relative error of each stream's weight column against float64 MMSE weights, measured only"
              % (fp.to_float(scale), low, high, *accuracy.MMSE_SNR_DB))
    for nt in nts:
        prefix = "" if nt == 8 else "nt%d_" % nt
        mmse_codes = {name: [[int(c) for c in accuracy.draw_codes(rng, 1, K)[0]]
                             for _ in range(0, len(cond), JOB_GROUPS)] for name, _, cond, _ in sets[nt]}
        for name, h, cond, codes in sets[nt]:
            per_group = []
            for job, start in enumerate(range(0, len(cond), JOB_GROUPS)):
                lambdas, _ = model.snr_lambdas(scale, mmse_codes[name][job])
                per_group.append(np.tile(lambdas, (min(JOB_GROUPS, len(cond) - start), 1)))
            mmse_lambdas[(nt, name)] = np.concatenate(per_group)
            for gain in mmse_gains:
                for job, start in enumerate(range(0, len(cond), JOB_GROUPS)):
                    chunk = [(phi[start:start + JOB_GROUPS], psi[start:start + JOB_GROUPS]) for phi, psi in codes]
                    case_name = "%smmse_%s_gain%s_job%d" % (prefix, name, gain_label(gain), job)
                    members.setdefault((nt, "mmse", gain, name), []).append(case_name)
                    tasks.append((case_name, os.path.abspath(os.path.join(args.out, case_name)), gain,
                                  TAG_BASES[nt][1] + job, chunk, (scale, mmse_codes[name][job]), nt, options))

    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        runs = {task[0]: pool.submit(run_case, task) for task in tasks}
        leakages = {(nt, gain, name): pool.submit(model_leakage, (h, gain, nt))
                    for nt in nts for gain in gains for name, h, _, _ in sets[nt]}
        direct = {(nt, gain, name): pool.submit(model_mmse, (h, gain, mmse_lambdas[(nt, name)], nt))
                  for nt in nts for gain in mmse_gains for name, h, _, _ in sets[nt]}
        runs = {key: value.result() for key, value in runs.items()}
        leakages = {key: value.result() for key, value in leakages.items()}
        direct = {key: value.result() for key, value in direct.items()}

    tones_exact = True
    for run in runs.values():
        ok = run["passed"] and run["exact"] and run["error"] is None
        tones_exact &= run["exact"]
        passed += int(ok)
        failed += int(not ok)
        print("%s %s: %s, %s" % ("PASS" if ok else "FAIL", run["name"], run["summary"] or "no summary line",
                                 run["sink"] or "no sink line"))
        if run["error"] is not None:
            print("  %s" % run["error"])

    def collect(key):
        names = members[key]
        words_model = np.concatenate([runs[n]["model"] for n in names])
        pieces = [runs[n]["rtl"] for n in names]
        words_rtl = None if any(p is None for p in pieces) else np.concatenate(pieces)
        return names, words_model, words_rtl

    for nt in nts:
        for gain in gains:
            label = "Nt %d gain %.2f" % (nt, fp.to_float(gain))
            for name, h, cond, _ in sets[nt]:
                names, words_model, words_rtl = collect((nt, "plain", gain, name))
                p, f = figures(name, label, h, cond, leakages[(nt, gain, name)], words_model, words_rtl, len(names),
                               nt)
                passed += p
                failed += f

        for gain in mmse_gains:
            label = "Nt %d gain %.2f" % (nt, fp.to_float(gain))
            for name, h, cond, _ in sets[nt]:
                names, words_model, words_rtl = collect((nt, "mmse", gain, name))
                p, f = mmse_figures(name, label, h, gain, mmse_lambdas[(nt, name)], direct[(nt, gain, name)],
                                    words_model, words_rtl, len(names), nt)
                passed += p
                failed += f

    print("every probe tone checked and bit-exact in the testbench: %s" % ("yes" if tones_exact else "no"))
    print("run time %.0f s" % (time.time() - started))
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
