#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import select
import shlex
import shutil
import signal
import stat
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.dont_write_bytecode = True
import draw  # noqa: E402

# TESTBENCHES
# Binaries are built by the project's own make rules inside each copy, with BUILD=build.
BENCHES = {
    "top": "build/tb/verilator/czf_tb",
    "arith": "build/arith/verilator/czf_arith_tb",
    "givens": "build/givens/verilator/czf_givens_tb",
    "gj": "build/gj/verilator/czf_gj_tb",
    "wprod": "build/wprod/verilator/czf_wprod_tb",
    "sel": "build/sel/verilator/czf_sel_tb",
}
# The top-level copies keep module boundaries (-fno-inline) and leave out the DFG pass (-fno-dfg),
# whose temporaries are numbered across the whole model. Otherwise a fault in one module renumbers
# members of other modules' classes, every generated file includes their headers through the
# precompiled header, and the whole testbench is compiled again. The unmutated copy is built with
# the same flags, so its objects no longer come from the repository's own build.
BENCH_FLAGS = {
    "top": "-fno-inline -fno-dfg",
}
VECTOR_TARGETS = {
    "arith": "build/arith/vectors/fadd.txt",
    "givens": "build/givens/vectors/givens.txt",
    "gj": "build/gj/vectors/gj.txt",
    "wprod": "build/wprod/vectors/wprod.txt",
    "sel": "build/sel/vectors/sel.txt",
}

SUMMARY_RE = re.compile(r"^(\d+) passed, (\d+) failed$", re.MULTILINE)
REPORT_RE = re.compile(r"Assertion failed|%Fatal|%Error: \S+\.sv:\d+: Verilog \$stop|^FAIL|^ERROR",
                       re.MULTILINE)
WATCHDOG_RE = re.compile(r"watchdog|FAIL: timeout")
SIMULATOR_RE = re.compile(r"didn't converge|didn't DC converge|%Error: Internal")


def log(message):
    print(message, flush=True)


# COPIES
def make_copy(directory):
    """A tree that builds like the repository: its own rtl/, links to everything else."""
    if directory.exists():
        shutil.rmtree(directory)
    directory.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", directory / "rtl")
    for entry in ROOT.iterdir():
        if entry.name in ("rtl", "build") or entry.name.startswith("."):
            continue
        (directory / entry.name).symlink_to(entry)
    (directory / "build").mkdir()


def apply_row(directory, row):
    """Puts the mutant line into the copy; returns the line it went to, or None if gone."""
    path = directory / row["file"]
    lines = path.read_text(encoding="utf-8").splitlines(keepends=True)
    number = draw.locate(lines, row)
    if number is None:
        return None
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    ending = "\n" if text.endswith("\n") else ""
    lines[number - 1] = indent + row["new"] + ending
    path.write_text("".join(lines), encoding="utf-8")
    return number


# A make above this script must not pass its own variables into the copies.
CLEAN_ENVIRONMENT = {key: value for key, value in os.environ.items()
                     if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}


# JOB SLOTS
class Slots:
    """Job slots shared with the make that runs this script: the slot it was started in, and one
    more from make's job server for each further job. Without a job server, at most LIMIT jobs
    run at once."""

    def __init__(self, limit):
        self.limit = threading.Semaphore(max(1, limit))
        self.lock = threading.Lock()
        self.own_free = True
        self.read_fd = self.write_fd = None
        self.fifo = None
        flags = os.environ.get("MAKEFLAGS", "")
        match = re.search(r"--jobserver-auth=(?:fifo:(\S+)|(\d+),(\d+))", flags)
        if match and match.group(1):
            self.fifo = match.group(1)
            self.read_fd = self.write_fd = os.open(self.fifo, os.O_RDWR | os.O_NONBLOCK)
        elif match:
            # The pipe of an older make is open here only when the recipe is marked recursive.
            read_fd, write_fd = int(match.group(2)), int(match.group(3))
            try:
                if stat.S_ISFIFO(os.fstat(read_fd).st_mode) and \
                        stat.S_ISFIFO(os.fstat(write_fd).st_mode):
                    self.read_fd, self.write_fd = self.private_reader(read_fd), write_fd
            except OSError:
                pass
        # A waiting job watches this pipe besides the job server, so that the own slot, when it
        # is released, reaches a job that is already waiting for a token.
        self.wake_read, self.wake_write = os.pipe()
        os.set_blocking(self.wake_read, False)
        os.set_blocking(self.wake_write, False)

    @staticmethod
    def private_reader(read_fd):
        """A non-blocking reader of make's pipe of its own. A read from the shared descriptor
        would block when make takes the token between select and read."""
        try:
            return os.open(f"/proc/self/fd/{read_fd}", os.O_RDONLY | os.O_NONBLOCK)
        except OSError:
            return read_fd

    def shared(self):
        return self.read_fd is not None

    def take_own(self):
        with self.lock:
            if self.own_free:
                self.own_free = False
                return True
        return False

    def acquire(self):
        """Waits for a slot, the own one or a token, whichever comes first; returns what release()
        must be given back."""
        self.limit.acquire()
        if self.take_own():
            return None
        if self.read_fd is None:
            return b""
        while True:
            ready, _, _ = select.select([self.read_fd, self.wake_read], [], [])
            if self.wake_read in ready:
                try:
                    os.read(self.wake_read, 64)
                except BlockingIOError:
                    pass
            if self.take_own():
                return None
            if self.read_fd in ready:
                try:
                    token = os.read(self.read_fd, 1)
                except BlockingIOError:
                    continue
                if token:
                    return token

    def release(self, token):
        if token is None:
            with self.lock:
                self.own_free = True
            try:
                os.write(self.wake_write, b"!")
            except BlockingIOError:
                pass
        elif token:
            os.write(self.write_fd, token)
        self.limit.release()

    def run(self, function, *arguments):
        token = self.acquire()
        try:
            return function(*arguments)
        finally:
            self.release(token)

    def environment(self):
        """The environment of a copy's make: under a job server it joins it through the fifo, so
        that a build may take slots that are free."""
        if self.fifo is None:
            return CLEAN_ENVIRONMENT
        return dict(CLEAN_ENVIRONMENT, MAKEFLAGS=f" -j --jobserver-auth=fifo:{self.fifo}")


SLOTS = None


def run(command, cwd, log_path, timeout, grace=0, environment=None):
    """Runs a command into a log; returns (exit status, seconds) or (None, seconds) on time-out.
    With a grace period the command is sent SIGTERM first, so that it can end children that run
    in process groups of their own."""
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as handle:
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   env=environment or CLEAN_ENVIRONMENT, start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            if grace:
                os.killpg(process.pid, signal.SIGTERM)
                try:
                    process.wait(timeout=grace)
                except subprocess.TimeoutExpired:
                    pass
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
            process.wait()
            status = None
    return status, time.monotonic() - start


def build(directory, bench, jobs, timeout, verilator, reuse_from=None):
    """Builds a testbench in a copy by the repository's own make rules, so that every generated
    file that the mutant leaves alone comes from the compiler cache."""
    binary = directory / BENCHES[bench]
    binary.parent.mkdir(parents=True, exist_ok=True)
    if reuse_from is not None:
        # Verilator's own runtime objects do not depend on the design. They do depend on the
        # generated makefile, which Verilator writes afresh, so the copies are dated an hour
        # ahead to keep make from compiling them again (make warns of clock skew).
        ahead = time.time() + 3600
        for source in (reuse_from / BENCHES[bench]).parent.glob("verilated*.[od]"):
            copy = binary.parent / source.name
            shutil.copy(source, copy)
            os.utime(copy, (ahead, ahead))
    command = ["make", "-C", str(directory), "--no-print-directory", "BUILD=build",
               f"JOBS={jobs}", f"VERILATOR={verilator}", BENCHES[bench]]
    status, seconds = run(command, directory, directory / f"build_{bench}.log", timeout,
                          environment=SLOTS.environment() if SLOTS else None)
    if status is None:
        return "build-timeout", seconds
    if status != 0 or not binary.exists():
        return "build-error", seconds
    return "built", seconds


# DISK
# A top-level build leaves about 270 MB beside its binary, most of it precompiled headers, and
# 55 copies of it filled the disk of a CI machine. Only the binary and Verilator's runtime objects
# (which mutant builds copy from the unmutated one) are kept once a build is done.
def prune(directory, bench, keep_runtime=False):
    binary = directory / BENCHES[bench]
    for path in binary.parent.iterdir():
        if path == binary or (keep_runtime and path.name.startswith("verilated")
                              and path.suffix in (".o", ".d")):
            continue
        if path.is_dir():
            shutil.rmtree(path, ignore_errors=True)
        else:
            path.unlink(missing_ok=True)


# TESTS
def parse_test(test):
    kind, _, name = test.partition(":")
    if kind == "unit" and name in VECTOR_TARGETS:
        return name, None
    if kind == "top" and name:
        return "top", name
    raise ValueError(f"unknown test {test}")


def test_command(binary, test, inputs, seed, max_cycles):
    bench, case = parse_test(test)
    if bench == "top":
        return [str(binary), f"+case={inputs / 'cases' / case}", f"+seed={seed}",
                f"+max_cycles={max_cycles}"]
    vectors = inputs / VECTOR_TARGETS[bench]
    if bench == "arith":
        return [str(binary), f"+VECTORS={vectors.parent}"]
    if bench == "givens":
        return [str(binary), f"+VECTORS={vectors}", f"+SEED={seed}"]
    return [str(binary), f"+vectors={vectors}", f"+seed={seed}"]


def judge(status, text):
    """Outcome of one test run from its exit status and log."""
    if status is None:
        return "timeout", "wall-clock limit, no kill"
    summaries = SUMMARY_RE.findall(text)
    failed = int(summaries[-1][1]) if summaries else 0
    if WATCHDOG_RE.search(text):
        return "killed", first_failure(text)
    if SIMULATOR_RE.search(text):
        return "sim-error", first_failure(text)
    if failed > 0 or (status != 0 and REPORT_RE.search(text)):
        return "killed", first_failure(text)
    if status < 0:
        return "crashed", f"signal {-status}"
    if status != 0:
        return "no-report", f"exit {status} without a failure report"
    if not summaries:
        return "no-report", "no summary line"
    return "survived", summaries[-1][0] + " passed, 0 failed"


def first_failure(text):
    for line in text.splitlines():
        if REPORT_RE.search(line) or WATCHDOG_RE.search(line) or SIMULATOR_RE.search(line):
            return line.strip()[:160]
    summaries = SUMMARY_RE.findall(text)
    return f"{summaries[-1][0]} passed, {summaries[-1][1]} failed" if summaries else ""


def run_test(binary, test, inputs, seed, max_cycles, log_path, timeout):
    command = test_command(binary, test, inputs, seed, max_cycles)
    status, seconds = run(command, ROOT, log_path, timeout)
    text = Path(log_path).read_text(encoding="utf-8", errors="replace")
    outcome, detail = judge(status, text)
    return outcome, detail, seconds


# INPUTS
def prepare_inputs(base, tests, seed, jobs, timeout, cases_from=None, inputs_from=None):
    """Generates the case folders and unit vectors once, in the unmutated copy. Those that the
    repository's own build already holds, from the same generators and seeds, are linked from
    there instead."""
    problems = {}
    vector_targets = sorted({VECTOR_TARGETS[parse_test(t)[0]] for t in tests
                             if parse_test(t)[0] != "top"})
    if inputs_from is not None:
        for target in list(vector_targets):
            folder = Path(target).parent
            built = inputs_from / folder.relative_to("build")
            if (built / Path(target).name).exists():
                (base / folder).parent.mkdir(parents=True, exist_ok=True)
                (base / folder).symlink_to(built.resolve())
                vector_targets.remove(target)
    if vector_targets:
        command = ["make", "-C", str(base), "--no-print-directory", "BUILD=build"] + vector_targets
        status, _ = run(command, base, base / "vectors.log", timeout)
        if status != 0:
            for test in tests:
                if parse_test(test)[0] != "top":
                    problems[test] = f"vectors not generated, see {base / 'vectors.log'}"

    cases = sorted({parse_test(t)[1] for t in tests if parse_test(t)[0] == "top"})
    (base / "cases").mkdir(exist_ok=True)
    if cases_from is not None:
        for case in list(cases):
            if (cases_from / case / "case.txt").exists():
                (base / "cases" / case).symlink_to((cases_from / case).resolve())
                cases.remove(case)

    def generate(case):
        command = [sys.executable, "dv/model/make_case.py", case, "--out",
                   str(base / "cases" / case), "--seed", str(seed)]
        status, _ = run(command, base, base / "cases" / f"{case}.log", timeout)
        return case, status

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for case, status in pool.map(lambda case: SLOTS.run(generate, case), cases):
            if status != 0:
                problems[f"top:{case}"] = f"case not generated, see {base / 'cases' / case}.log"
    return problems


# COVERAGE SURVEY
# Line and toggle coverage of every top-level case on the unmutated RTL, which draw.py reads to
# give each row a case that runs its line.
def coverage_fields(line):
    match = re.match(r"C '(.*)' (\d+)$", line)
    if not match:
        return None, 0
    fields = {}
    for item in match.group(1).split("\x01"):
        key, _, value = item.partition("\x02")
        fields[key] = value
    return fields, int(match.group(2))


def reduce_coverage(source, destination):
    lines = {}
    toggles = {}
    with open(source, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            fields, count = coverage_fields(text.rstrip("\n"))
            if not fields or not fields.get("f", "").startswith("rtl/"):
                continue
            if fields.get("t") in ("line", "branch"):
                numbers = set()
                for span in (fields.get("S") or fields.get("l", "")).split(","):
                    low, _, high = span.partition("-")
                    if low.isdigit():
                        numbers.update(range(int(low), int(high or low) + 1))
                for number in numbers:
                    key = (fields["f"], number)
                    lines[key] = max(lines.get(key, 0), count)
            elif fields.get("t") == "toggle":
                name = re.sub(r"\[\d+\]", "", fields.get("o", "").split(":")[0])
                key = (fields["f"], name)
                toggles[key] = toggles.get(key, 0) + count
    destination.mkdir(parents=True, exist_ok=True)
    (destination / "lines.tsv").write_text(
        "".join(f"{f}\t{n}\t{c}\n" for (f, n), c in sorted(lines.items())), encoding="utf-8")
    (destination / "toggles.tsv").write_text(
        "".join(f"{f}\t{n}\t{c}\n" for (f, n), c in sorted(toggles.items())), encoding="utf-8")


def survey(args, out):
    directory = out / "survey"
    make_copy(directory)
    verilator = f"{args.verilator} -Wno-fatal --coverage-line --coverage-toggle"
    log("coverage build of the top-level testbench")
    state, _ = build(directory, "top", args.make_jobs, args.build_timeout, verilator)
    if state != "built":
        log(f"coverage build: {state}, see {directory / 'build_top.log'}")
        return 1
    listing = subprocess.run([sys.executable, "dv/model/make_case.py", "--list"], cwd=ROOT,
                             capture_output=True, text=True)
    cases = listing.stdout.split()
    if listing.returncode != 0 or not cases:
        log("no top-level case listed")
        return 1
    problems = prepare_inputs(directory, [f"top:{case}" for case in cases], args.seed,
                              args.make_jobs, args.test_timeout)

    def one(case):
        if f"top:{case}" in problems:
            return case, "not-run"
        folder = directory / "cases" / case
        command = test_command(directory / BENCHES["top"], f"top:{case}", directory, args.seed,
                               args.max_cycles)
        command.append(f"+verilator+coverage+file+{folder / 'coverage.dat'}")
        status, _ = run(command, ROOT, folder / "run.log", args.test_timeout * 4)
        outcome, _ = judge(status, (folder / "run.log").read_text(errors="replace"))
        if outcome == "survived":
            reduce_coverage(folder / "coverage.dat", directory / "coverage" / case)
            (folder / "coverage.dat").unlink()
        return case, outcome

    passing = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.make_jobs) as pool:
        for case, outcome in pool.map(one, cases):
            log(f"  {case}: {'passes' if outcome == 'survived' else outcome}")
            if outcome == "survived":
                passing.append(case)
    (directory / "passing.txt").write_text("".join(f"{c}\n" for c in passing), encoding="utf-8")
    log(f"{len(passing)} of {len(cases)} cases pass, survey in {directory}")
    return 0


# EQUIVALENCE PROOFS
# A survivor listed in equivalent.tsv is proved on its own copy, the folder its test ran from.
# Only the prover's exit status and its own result line of this run decide, never the table.
PROOF_SCRIPT = "dv/mutants/equiv/equiv.py"
PROOF_GRACE = 30


def proof_command(mutant_id, recorded, directory, timeout):
    """The recorded command with the copy, a work folder and the time limit added, or a reason
    why it cannot be run."""
    try:
        words = shlex.split(recorded)
    except ValueError as error:
        return None, f"unreadable command: {error}"
    if PROOF_SCRIPT not in words:
        return None, f"the command is not a run of {PROOF_SCRIPT}"
    position = words.index(PROOF_SCRIPT)
    arguments = words[position + 1:]
    if not arguments or arguments[0] != mutant_id:
        return None, f"the command does not prove {mutant_id}"
    if any(word.split("=")[0] in ("--copy", "--out", "--timeout", "--table") for word in arguments):
        return None, "the command sets --copy, --out, --timeout or --table, which the runner gives"
    command = [sys.executable, str(ROOT / PROOF_SCRIPT)] + arguments + [
        "--copy", str(directory), "--out", str(directory / "equiv"), "--timeout", str(timeout)]
    return command, ""


def prove(row, recorded, directory, table, timeout):
    """Runs the proof on the mutant's copy; returns (proved, detail)."""
    command, problem = proof_command(row["id"], recorded, directory, timeout)
    if command is None:
        return False, f"proof not run: {problem}"
    command += ["--table", str(table)]
    log_path = directory / "proof.log"
    status, seconds = run(command, ROOT, log_path, timeout + 2 * PROOF_GRACE, grace=PROOF_GRACE)
    text = log_path.read_text(encoding="utf-8", errors="replace")
    results = re.findall(rf"^{re.escape(row['id'])}: (PASS|FAIL|UNKNOWN|TIMEOUT|ERROR) in \d+ s$",
                         text, re.MULTILINE)
    if status is None:
        return False, f"proof TIMEOUT after {seconds:.0f} s (runner limit), see {log_path}"
    result = results[-1] if results else "no result line"
    if status == 0 and result == "PASS":
        shutil.rmtree(directory / "equiv", ignore_errors=True)
        return True, f"proof PASS in {seconds:.0f} s: {recorded}"
    return False, f"proof {result} (exit {status}) in {seconds:.0f} s, see {log_path}"


# ROW TIMES
# Each run writes the wall-clock seconds of each row (copy, build, test and proof) to times.tsv in
# its folder. The committed table holds those of an earlier run, and the rows start longest first,
# so that the last slots to free hold short rows. A row that the table lacks starts first, because
# its time is unknown.
def read_times(path):
    times = {}
    if path.exists():
        for line in path.read_text(encoding="utf-8").splitlines():
            parts = line.split("\t")
            if len(parts) == 2 and not line.startswith("#"):
                times[parts[0]] = float(parts[1])
    return times


def longest_first(rows, times):
    return sorted(rows, key=lambda row: -times.get(row["id"], float("inf")))


# WAIVERS AND EQUIVALENCE RECORDS
def read_records(path, fields):
    records = {}
    if not path.exists():
        return records
    for line in path.read_text(encoding="utf-8").splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split("\t") if "\t" in line else line.split(None, fields - 1)
        records[parts[0]] = parts[1:]
    return records


def main():
    parser = argparse.ArgumentParser(description="Run every mutant of the table against its test.")
    parser.add_argument("--table", default=str(HERE / "mutants.tsv"))
    parser.add_argument("--out", default=str(ROOT / "build/mutants"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 4,
                        help="mutants built and run at once, each in a job slot of a make above")
    parser.add_argument("--make-jobs", type=int, default=os.cpu_count() or 4,
                        help="jobs of a build without a make above")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--units", nargs="*", help="run only the rows of these units")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--max-cycles", type=int, default=5_000_000,
                        help="cycle watchdog of the top-level testbench")
    parser.add_argument("--build-timeout", type=int, default=1200)
    parser.add_argument("--test-timeout", type=int, default=600)
    parser.add_argument("--proof-timeout", type=int, default=1800,
                        help="wall-clock limit of one equivalence proof")
    parser.add_argument("--verilator", default=os.environ.get("VERILATOR", "verilator"))
    parser.add_argument("--waivers", default=str(HERE / "waivers.txt"))
    parser.add_argument("--equivalent", default=str(HERE / "equivalent.tsv"))
    parser.add_argument("--open", default=str(HERE / "open.txt"),
                        help="survivors that are known issues, each with its reason")
    parser.add_argument("--times", default=str(HERE / "times.tsv"),
                        help="seconds of each row in an earlier run, which sets the order")
    parser.add_argument("--survey", action="store_true",
                        help="write the coverage survey for draw.py instead of running mutants")
    parser.add_argument("--cases", type=Path,
                        help="generated case folders of the same seed to link instead of making")
    parser.add_argument("--inputs", type=Path,
                        help="build folder whose unit vectors to link instead of making")
    args = parser.parse_args()

    global SLOTS
    SLOTS = Slots(args.jobs)

    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    if args.survey:
        return survey(args, out)
    rows = draw.read_table(Path(args.table))
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units]
    if not rows:
        log("no mutant selected")
        log("0 passed, 1 failed")
        return 1
    waivers = read_records(Path(args.waivers), 2)
    equivalent = read_records(Path(args.equivalent), 2)
    open_rows = read_records(Path(args.open), 2)
    def mutant_verilator(bench):
        return " ".join(filter(None, [args.verilator, "-Wno-fatal", BENCH_FLAGS.get(bench)]))

    # UNMUTATED BUILD
    # Every named test must pass on the unmutated RTL, or none of its kills would mean anything.
    base = out / "base"
    make_copy(base)
    tests = sorted({row["test"] for row in rows})
    benches = sorted({parse_test(test)[0] for test in tests})
    log(f"unmutated build of {', '.join(benches)}, {len(tests)} tests")
    problems = prepare_inputs(base, tests, args.seed, args.jobs, args.test_timeout, args.cases,
                              args.inputs)

    # Under a job server a build starts in one slot and takes more as they come free.
    build_jobs = 1 if SLOTS.shared() else args.make_jobs
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(benches)) as pool:
        built = dict(zip(benches, pool.map(
            lambda bench: SLOTS.run(build, base, bench, build_jobs, args.build_timeout,
                                    mutant_verilator(bench)),
            benches)))
    for bench, (state, _) in built.items():
        if state == "built":
            prune(base, bench, keep_runtime=True)
        else:
            for test in tests:
                if parse_test(test)[0] == bench:
                    problems.setdefault(test, f"unmutated {bench} build: {state}")

    def baseline(test):
        if test in problems:
            return test, "not-run", problems[test]
        bench, _ = parse_test(test)
        name = test.replace(":", "_")
        outcome, detail, _ = run_test(base / BENCHES[bench], test, base, args.seed,
                                      args.max_cycles, base / f"{name}.log", args.test_timeout)
        return test, outcome, detail

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, outcome, detail in pool.map(lambda test: SLOTS.run(baseline, test), tests):
            if outcome != "survived":
                problems[test] = f"fails unmutated: {outcome} {detail}"
                log(f"  {test}: FAILS UNMUTATED ({outcome}) {detail}")
            else:
                log(f"  {test}: passes unmutated ({detail})")

    # MUTANTS
    def mutant(row):
        directory = out / row["id"]
        make_copy(directory)
        number = apply_row(directory, row)
        if number is None:
            return row, "gone", "old text not found on its line or once elsewhere", 0.0
        moved = "" if number == int(row["line"]) else f"moved to line {number}, "
        if row["test"] in problems:
            return row, "not-run", moved + problems[row["test"]], 0.0
        bench, _ = parse_test(row["test"])
        state, build_seconds = build(directory, bench, 1, args.build_timeout,
                                     mutant_verilator(bench), reuse_from=base)
        if state != "built":
            return row, state, moved + f"see {directory / f'build_{bench}.log'}", build_seconds
        prune(directory, bench)
        outcome, detail, seconds = run_test(directory / BENCHES[bench], row["test"], base,
                                            args.seed, args.max_cycles, directory / "test.log",
                                            args.test_timeout)
        if outcome == "survived" and row["id"] in equivalent:
            record = equivalent[row["id"]]
            if len(record) != 1:
                problem = ", proof not run: its record must hold the id and the command only"
                return row, outcome, moved + detail + problem, build_seconds + seconds
            proved, proof_detail = prove(row, record[0], directory, Path(args.table).resolve(),
                                         args.proof_timeout)
            log(f"  {row['id']} {proof_detail}")
            if proved:
                return row, "equivalent", moved + proof_detail, build_seconds + seconds
            detail += ", " + proof_detail
        return row, outcome, moved + detail, build_seconds + seconds

    def timed(row):
        start = time.monotonic()
        try:
            result = mutant(row)
        finally:
            # The copy keeps its sources and logs; its build and a passed proof's work go.
            shutil.rmtree(out / row["id"] / "build", ignore_errors=True)
        return result, time.monotonic() - start

    results = []
    row_times = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for (row, outcome, detail, seconds), total in pool.map(
                lambda row: SLOTS.run(timed, row), longest_first(rows, read_times(Path(args.times)))):
            results.append((row, outcome, detail))
            row_times.append((row["id"], total))
            log(f"  {row['id']} {outcome} ({seconds:.0f} s, {total:.0f} s in all)")
    (out / "times.tsv").write_text("".join(f"{i}\t{t:.0f}\n" for i, t in sorted(row_times)),
                                   encoding="utf-8")
    order = {row["id"]: index for index, row in enumerate(rows)}
    results.sort(key=lambda result: order[result[0]["id"]])

    # RESULTS
    passed = failed = 0
    lines = []
    header = ("id", "unit", "class", "operator", "place", "test", "result", "detail")
    for row, outcome, detail in results:
        verdict = outcome
        if outcome == "killed" and row["id"] in open_rows:
            verdict = "killed-but-open"
            detail = "take it off the open list"
            failed += 1
        elif outcome in ("killed", "equivalent"):
            passed += 1
        elif outcome == "survived" and row["id"] in equivalent:
            # Its proof failed, timed out, was undecided or did not run.
            failed += 1
        elif outcome == "survived" and row["id"] in waivers:
            verdict = "waived"
            detail = " ".join(waivers[row["id"]])
            passed += 1
        elif outcome == "survived" and row["id"] in open_rows:
            # A known issue: neither killed nor accepted, and not counted either way.
            verdict = "open"
            detail = " ".join(open_rows[row["id"]])
        else:
            failed += 1
        lines.append((row["id"], row["unit"], row["class"], row["operator"],
                      f"{row['file']}:{row['line']}", row["test"], verdict, detail))
    if len(waivers) > 2:
        lines.append(("-", "-", "-", "-", str(args.waivers), "-", "too-many-waivers",
                      f"{len(waivers)} waivers, at most 2"))
        failed += 1

    widths = [max(len(str(line[i])) for line in lines + [header]) for i in range(len(header) - 1)]
    report = []
    for line in [header] + lines:
        report.append("  ".join(str(field).ljust(widths[i]) for i, field in
                                enumerate(line[:-1])) + "  " + str(line[-1]))
    report.append(f"{passed} passed, {failed} failed")
    (out / "results.txt").write_text("\n".join(report) + "\n", encoding="utf-8")
    print("\n".join(report))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
