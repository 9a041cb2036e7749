#!/usr/bin/env python3

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
TIMING = [f"{check} {corner}" for corner in CORNERS for check in ("setup", "hold")]

# LINE FORMS
# Each form gives the section name, its value and whether the check is met. A check line ends in
# the verdict that its writer gave, and the reader's own verdict must agree with it.
SLACK = re.compile(r"^(setup|hold) (WC|BC)\s+(-?\d+(?:\.\d+)?) ps (\S+) -> (\S+) (PASS|FAIL)$")
FORMS = [
    (re.compile(r"^time (synthesis|layout|proof)\s+(\d+) s$"),
     lambda m: (f"time {m[1]}", int(m[2]), None)),
    (re.compile(r"^flow\s+finished (PASS)$"),
     lambda m: ("flow", "finished", True)),
    (re.compile(r"^flow\s+stopped at (\S*) \(exit (\d+)\) (FAIL)$"),
     lambda m: ("flow", f"stopped at {m[1] or 'start'} (exit {m[2]})", False)),
    (re.compile(r"^design\s+(\d+) cells (\d+(?:\.\d+)?) um2$"),
     lambda m: ("design", (int(m[1]), float(m[2])), None)),
    (re.compile(r"^design\s+not run$"),
     lambda m: ("design", None, None)),
    (re.compile(r"^routed nets\s+(\d+) of (\d+) (PASS|FAIL)$"),
     lambda m: ("routed nets", (int(m[1]), int(m[2])), int(m[2]) > 0 and m[1] == m[2])),
    (re.compile(r"^router DRC\s+(\d+) (PASS|FAIL)$"),
     lambda m: ("router DRC", int(m[1]), int(m[1]) == 0)),
    (SLACK,
     lambda m: (f"{m[1]} {m[2]}", (float(m[3]), m[4], m[5]), float(m[3]) >= 0)),
    (re.compile(r"^(routed nets|router DRC|setup WC|hold WC|setup BC|hold BC)\s+not run (FAIL)$"),
     lambda m: (m[1], None, False)),
    (re.compile(r"^equivalence\s+exit (\d+) (PASS|FAIL)$"),
     lambda m: ("equivalence", int(m[1]), m[1] == "0")),
]
SECTIONS = ["time synthesis", "flow", "time layout", "design", "routed nets", "router DRC",
            *TIMING, "equivalence", "time proof"]


def read_unit(folder):
    """Return the sections of one report and the reasons that it fails."""
    path = folder / "pnr.rpt"
    if not path.is_file():
        return {}, [f"no report {path}"]
    sections = {}
    problems = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for form, take in FORMS:
            match = form.match(line.rstrip())
            if match:
                break
        else:
            problems.append(f"line {number} not parsed: {line!r}")
            continue
        name, value, met = take(match)
        if name in sections:
            problems.append(f"line {number} repeats {name}")
        sections[name] = value
        written = line.rstrip().rsplit(" ", 1)[-1]
        if met is not None and written in ("PASS", "FAIL") and (written == "PASS") != met:
            problems.append(f"line {number} says {written} but the figure says otherwise")
        if met is False:
            if value is None:
                problems.append(f"{name} not run")
            elif name == "flow":
                problems.append(f"flow {value}")
            elif name == "equivalence":
                problems.append(f"equivalence exit {value}")
            else:
                problems.append(f"{name} not met")
    for name in SECTIONS:
        if name not in sections:
            problems.append(f"no {name} section")
    return sections, problems


def cell(sections, name, form):
    value = sections.get(name)
    return "-" if value is None else form(value)


def main(folders):
    header = (f"{'unit':<16} {'cells':>7} {'area um2':>9} {'WNS WC':>8} {'hold WC':>8} "
              f"{'WNS BC':>8} {'hold BC':>8} {'DRC':>5} {'equiv':>6} {'time s':>6}  result")
    print(header)
    failed = 0
    for folder in map(Path, folders):
        sections, problems = read_unit(folder)
        design = sections.get("design")
        total = sum(sections.get(f"time {step}") or 0 for step in ("synthesis", "layout", "proof"))
        columns = [
            f"{folder.name:<16}",
            f"{design[0] if design else '-':>7}",
            f"{design[1] if design else '-':>9}",
            *(f"{cell(sections, name, lambda v: f'{v[0]:.1f}'):>8}" for name in TIMING),
            f"{cell(sections, 'router DRC', str):>5}",
            f"{cell(sections, 'equivalence', lambda v: f'exit {v}'):>6}",
            f"{total:>6}",
        ]
        verdict = "PASS" if not problems else "FAIL: " + "; ".join(problems)
        print(" ".join(columns) + "  " + verdict)
        for name in TIMING:
            value = sections.get(name)
            if value is not None and value[0] < 0:
                print(f"  {name} worst path {value[1]} -> {value[2]}, slack {value[0]:.1f} ps")
        failed += bool(problems)
    print(f"{len(folders) - failed} of {len(folders)} units pass")
    return 1 if failed or not folders else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
