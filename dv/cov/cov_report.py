#!/usr/bin/env python3
import argparse
import collections
import os
import re
import subprocess
import sys

LIMIT = 90.0  # percent, for lines and for branches
COVER_FILE = "dv/tb/czf_tb_cover.sv"
KEY_ORDER = ("f", "l", "n", "t", "page", "o", "S", "h")


# DATA FILES
def read_points(path):
    """Yield (fields, count) for every point of a Verilator coverage data file."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, count = line.rstrip("\n").rpartition("' ")
            fields = {}
            for item in key[3:].split("\001"):
                if "\002" in item:
                    name, value = item.split("\002", 1)
                    fields[name] = value
            yield fields, int(count)


def write_points(path, points):
    with open(path, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for fields, count in points:
            key = "".join("\001%s\002%s" % (name, fields[name])
                          for name in KEY_ORDER if name in fields)
            handle.write("C '%s' %d\n" % (key, count))


def read_list(path, seen=None):
    """Source files of a .f list, following nested lists."""
    seen = set() if seen is None else seen
    files = []
    with open(path) as handle:
        for raw in handle:
            line = raw.split("#", 1)[0].split("//", 1)[0].strip()
            if line.startswith("-f "):
                nested = line[3:].strip()
                if nested not in seen:
                    seen.add(nested)
                    files += read_list(nested, seen)
            elif line and not line.startswith(("-", "+")):
                files.append(os.path.normpath(line))
    return files


def rtl_points(path, rtl_files):
    """RTL line and branch points, and the counts of the cover module's points.

    Specializations of one parameterized module are merged, so a point counts as reached when any
    instance reached it."""
    merged = collections.OrderedDict()
    cover = collections.defaultdict(int)
    for fields, count in read_points(path):
        source = os.path.normpath(fields.get("f", ""))
        kind = fields.get("t")
        if source == COVER_FILE and kind == "covergroup":
            cover[fields["h"]] += count
        elif source == COVER_FILE and kind == "user":
            cover[fields["o"]] += count
        if source not in rtl_files or kind not in ("line", "branch"):
            continue
        key = (source, int(fields["l"]), int(fields["n"]), kind, fields.get("o", ""))
        if key not in merged:
            stem = os.path.splitext(os.path.basename(source))[0]
            canonical = {"f": source, "l": fields["l"], "n": fields["n"], "t": kind,
                         "page": "v_%s/%s" % (kind, stem), "o": fields.get("o", ""), "h": stem}
            if "S" in fields:
                canonical["S"] = fields["S"]
            merged[key] = [canonical, 0]
        merged[key][1] += count
    return merged, cover


# EXCLUSIONS
def read_exclusions(path):
    """Lines of FILE | SOURCE TEXT | POINTS | REASON."""
    rules = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            parts = [part.strip() for part in line.split(" | ")]
            where = "%s:%d" % (path, number)
            if len(parts) != 4 or not all(parts):
                raise SystemExit("%s: expected FILE | SOURCE TEXT | POINTS | REASON" % where)
            rules.append({"where": where, "file": os.path.normpath(parts[0]), "text": parts[1],
                          "points": parts[2], "reason": parts[3]})
    return rules


def locate(rule):
    """Line of the rule's source text, which must occur on exactly one line of its file."""
    try:
        with open(rule["file"]) as handle:
            lines = [number for number, text in enumerate(handle, 1) if rule["text"] in text]
    except OSError:
        return None, "file not found"
    if len(lines) != 1:
        return None, "source text found on %d lines" % len(lines)
    return lines[0], None


def point_matches(points, fields):
    """POINTS is all, line, branch or one branch kind (if, else, cond_then, cond_else), and
    @COLUMN after it picks one of several points on the line."""
    kind, _, column = points.partition("@")
    if column and fields["n"] != column:
        return False
    if kind == "all":
        return True
    if kind in ("line", "branch"):
        return fields["t"] == kind
    return fields["t"] == "branch" and fields.get("o") == kind


def apply_exclusions(rules, merged):
    """Print every exclusion and return the excluded keys, and whether all of them held."""
    print("Exclusions")
    excluded = set()
    sound = True
    for rule in rules:
        line, problem = locate(rule)
        hits = []
        if line is not None:
            hits = [key for key, (fields, _) in merged.items() if key[0] == rule["file"]
                    and key[1] == line and point_matches(rule["points"], fields)]
            if not hits:
                problem = "no %s point on line %d" % (rule["points"], line)
        if problem:
            print("  ERROR %s: %s (%s)" % (rule["where"], problem, rule["text"]))
            sound = False
            continue
        excluded.update(hits)
        print("  %s:%d %s, %d point(s): %s" % (rule["file"], line, rule["points"], len(hits),
                                              rule["reason"]))
        if any(merged[key][1] > 0 for key in hits):
            print("  ERROR %s: an excluded point was reached, so the reason does not hold"
                  % rule["where"])
            sound = False
    return excluded, sound


# FIGURES
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def print_files(kept, rtl_files):
    files = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = collections.defaultdict(list)
    for fields, count in kept:
        entry = files[fields["f"]][fields["t"]]
        entry[1] += 1
        entry[0] += count > 0
        if count == 0:
            missed[fields["f"]].append(int(fields["l"]))

    print("")
    print("%-36s %16s %16s" % ("file", "lines", "branches"))
    for source in sorted(files):
        line_hit, line_total = files[source]["line"]
        branch_hit, branch_total = files[source]["branch"]
        print("%-36s %6.1f%% %4d/%-4d %6.1f%% %4d/%-4d" % (
            source, percent(line_hit, line_total), line_hit, line_total,
            percent(branch_hit, branch_total), branch_hit, branch_total))
    silent = sorted(f for f in rtl_files if f.endswith(".sv") and f not in files)
    if silent:
        print("Files with no line or branch point: %s" % ", ".join(silent))

    print("")
    print("Least covered files, points missed and their lines")
    for source in sorted(missed, key=lambda f: -len(missed[f]))[:8]:
        lines = sorted(set(missed[source]))
        print("  %-36s %3d  %s" % (source, len(missed[source]), " ".join(map(str, lines))))


def print_missed(kept):
    """Every missed point with its kind, branch arm and source line."""
    texts = {}
    missed = sorted((fields["f"], int(fields["l"]), int(fields["n"]), fields["t"],
                     fields.get("o", "")) for fields, count in kept if count == 0)
    print("")
    print("Missed points: %d" % len(missed))
    for source, line, column, kind, arm in missed:
        if source not in texts:
            try:
                with open(source) as handle:
                    texts[source] = handle.read().splitlines()
            except OSError:
                texts[source] = []
        lines = texts[source]
        text = lines[line - 1].strip() if 0 < line <= len(lines) else "(source line not found)"
        label = kind if kind == "line" else "%s %s" % (kind, arm)
        print("  %s:%d@%d %s: %s" % (source, line, column, label, text))


def tool_summary(tool, path):
    """Line and branch figures as the coverage tool prints them for PATH."""
    result = subprocess.run([tool, path], capture_output=True, text=True, check=False)
    figures = {}
    for kind in ("line", "branch"):
        match = re.search(r"^\s*%s\s*:\s*[0-9.]+%%\s*\(\s*(\d+)/\s*(\d+)\)" % kind,
                          result.stdout, re.M)
        if match:
            figures[kind] = (int(match.group(1)), int(match.group(2)))
    return figures


# COVER POINTS
def plan_cover_points(path):
    """Cover points named in the plan as literals, cg_GROUP.POINT or c_NAME."""
    names = []
    with open(path) as handle:
        for name in re.findall(r"``(cg_\w+\.\w+|c_\w+)``", handle.read()):
            if name not in names:
                names.append(name)
    return names


def read_open_points(path):
    """Cover points known to be missed, each with its reason."""
    points = {}
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                name, reason = (part.strip() for part in line.split("|", 1))
                points[name] = reason
    return points


def check_cover(names, cover, open_points):
    results = []
    for name in sorted(set(open_points) - set(names)):
        print("FAIL open cover point %s is not in the plan" % name)
        results.append(False)
    for name in names:
        if name.startswith("cg_"):
            bins = sorted(h for h in cover if h.startswith(name + "."))
        else:
            bins = [name] if name in cover else []
        if not bins:
            print("FAIL cover point %s: not in the coverage data" % name)
            results.append(False)
            continue
        missed = [h[len(name) + 1:] for h in bins if cover[h] == 0]
        reached = len(bins) - len(missed)
        if name in open_points:
            if missed:
                print("OPEN cover point %s: not reached, a known issue: %s"
                      % (name, open_points[name]))
            else:
                print("FAIL cover point %s is reached: take it off the open list" % name)
                results.append(False)
            continue
        if not missed:
            print("PASS cover point %s: %d/%d" % (name, reached, len(bins)))
        elif name.startswith("cg_"):
            print("FAIL cover point %s: %d/%d, missed %s" % (name, reached, len(bins),
                                                            ", ".join(missed)))
        else:
            print("FAIL cover point %s: not reached" % name)
        results.append(not missed)
    unplanned = set(".".join(h.split(".")[:2]) if h.startswith("cg_") else h for h in cover)
    if unplanned - set(names):
        print("NOTE cover points not named in the plan: %s"
              % ", ".join(sorted(unplanned - set(names))))
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="merged coverage data")
    parser.add_argument("--rtl-list", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--open-points", required=True)
    parser.add_argument("--out", required=True, help="folder for the RTL data and annotation")
    parser.add_argument("--tool", default="verilator_coverage")
    args = parser.parse_args()

    rtl_files = set(f for f in read_list(args.rtl_list) if f.startswith("rtl" + os.sep))
    merged, cover = rtl_points(args.data, rtl_files)
    excluded, sound = apply_exclusions(read_exclusions(args.exclusions), merged)
    if not merged:
        print("ERROR no RTL coverage point in %s" % args.data)
        sound = False

    kept = [(fields, count) for key, (fields, count) in merged.items() if key not in excluded]
    os.makedirs(args.out, exist_ok=True)
    filtered = os.path.join(args.out, "rtl.dat")
    write_points(filtered, kept)
    subprocess.run([args.tool, "--annotate", os.path.join(args.out, "annotate"),
                    "--annotate-min", "1", filtered], capture_output=True, check=False)
    print_files(kept, rtl_files)
    print_missed(kept)

    # The totals are the coverage tool's own figures for the kept points.
    totals = tool_summary(args.tool, filtered)
    results = []
    print("")
    for kind in ("line", "branch"):
        if kind not in totals or not sound:
            print("FAIL %s coverage could not be measured" % kind)
            results.append(False)
            continue
        hit, total = totals[kind]
        ok = total > 0 and percent(hit, total) >= LIMIT
        print("%s %s coverage %.1f%% (%d/%d), limit %.0f%%" % (
            "PASS" if ok else "FAIL", kind, percent(hit, total), hit, total, LIMIT))
        results.append(ok)

    names = plan_cover_points(args.plan)
    if not names:
        print("FAIL no cover point named in %s" % args.plan)
        results.append(False)
    results += check_cover(names, cover, read_open_points(args.open_points))

    passed = sum(results)
    print("%d passed, %d failed" % (passed, len(results) - passed))
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
