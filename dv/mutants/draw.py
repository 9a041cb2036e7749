#!/usr/bin/env python3
import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

# SOURCES
SOURCE_GLOBS = ["rtl/*.sv", "rtl/arith/*.sv"]
UNIT_TESTS = {"arith": "unit:arith", "givens": "unit:givens", "gj": "unit:gj", "sel": "unit:sel"}

# Top-level case for a unit without a testbench of its own, used when no coverage survey names a
# passing case that runs the line.
TOP_DEFAULT = {
    "jobctl": "jobs_back_to_back",
    "rdma": "job_u8s1_g1024",
    "regs": "jobs_back_to_back",
    "seq": "ppdu_random_alpha_200",
    "tone": "ppdu_random_alpha_200",
    "top": "ppdu_random_200",
    "unpack": "job_u2s4_g1024",
    "gram": "job_u4s2_g1024",
    "wprod": "job_u4s2_g1024",
    "wmem": "ppdu_random_alpha_200",
    "winterp": "ppdu_random_alpha_200",
}

HEADER = """\
# Mutant table of Cleat-ZFBF.
# Every row is a deliberate test bug. The runner applies it to a copy of the RTL under
# build/mutants/ID and never to the RTL itself. draw.py only appends rows. A row is removed only
# when it does not build or its line is gone from the RTL.
# Columns: id, unit, file, line, class, operator, old line, new line (both without indentation),
# and the test that must fail (unit:NAME for a unit testbench, top:CASE for a top-level case).
"""
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]

# CLASSIFICATION
CONTROL_WORDS = {
    "abort", "ack", "active", "addr", "bank", "beat", "busy", "cancel", "commit", "count",
    "counter", "credit", "done", "empty", "en", "enable", "error", "fail", "finish", "first",
    "flush", "full", "grant", "group", "grp", "head", "hold", "idle", "irq", "issue", "last",
    "lock", "outstanding", "pend", "pending", "phase", "pointer", "pop", "ptr", "push", "ready",
    "release", "req", "request", "sel", "skip", "slot", "stale", "stall", "start", "state",
    "status", "step", "swap", "tail", "take", "timer", "token", "valid", "wait", "write",
    "read", "penable", "psel", "pready", "tvalid", "tlast", "arvalid", "arready", "rvalid",
    "rready", "rlast", "doorbell", "queue", "occupancy", "level", "tag", "id", "kind", "stop",
    "ctl", "control", "pick", "drop", "rst",
}
BOOLEAN_OPERATORS = {"&&", "||", "!", "==", "!="}

DECLARATION_WORDS = {
    "module", "endmodule", "input", "output", "inout", "logic", "wire", "reg", "bit", "int",
    "integer", "localparam", "parameter", "typedef", "genvar", "import", "function",
    "endfunction", "task", "endtask", "interface", "endinterface", "modport", "struct", "enum",
    "package", "endpackage", "automatic", "byte", "shortint", "longint",
}
KEYWORDS = DECLARATION_WORDS | {
    "if", "else", "begin", "end", "case", "casez", "casex", "endcase", "unique", "priority",
    "default", "for", "assign", "always_ff", "always_comb", "always", "posedge", "negedge",
    "return", "generate", "endgenerate", "or", "and", "not",
}

# A condition that tests the reset is left alone: the reset sequence has tests of its own.
RESET_NAMES = ("rst_n", "rst")

# TOKENS
TOKEN_RE = re.compile(
    r"""
    (?P<space>\s+)
  | (?P<literal>\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+ | '[01xXzZ](?![\w']))
  | (?P<number>\d[\d_]*(?:\.\d+)?)
  | (?P<ident>\$?[A-Za-z_][A-Za-z0-9_$]*)
  | (?P<string>"(?:[^"\\]|\\.)*")
  | (?P<op><<<=|>>>=|===|!==|==\?|!=\?|<<<|>>>|\|->|\|=>|<->|->|<<=|>>=|==|!=|<=|>=|&&|\|\|
          |\*\*|<<|>>|\+:|-:|\+\+|--|\+=|-=|\*=|&=|\|=|\^=|~&|~\||~\^|\^~|::
          |[-+*/%&|^~!<>=?:;,.()\[\]{}@\#'])
  | (?P<other>.)
    """,
    re.VERBOSE,
)


class Token:
    def __init__(self, kind, text, start):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = start + len(text)
        self.depth = 0
        self.bracket = None  # innermost open bracket on this line
        self.masked = False


def strip_comments(line):
    line = re.sub(r"/\*.*?\*/", lambda m: " " * len(m.group(0)), line)
    position = line.find("//")
    return line if position < 0 else line[:position]


def tokenize(code):
    tokens = []
    for match in TOKEN_RE.finditer(code):
        if match.lastgroup != "space":
            tokens.append(Token(match.lastgroup, match.group(0), match.start()))
    depth = 0
    stack = []
    for token in tokens:
        if token.text in ")]}":
            depth -= 1
            if stack:
                stack.pop()
        token.depth = depth
        token.bracket = stack[-1] if stack else None
        if token.text in "([{":
            depth += 1
            stack.append(token.text)
    return tokens


def matching(tokens, index):
    """Index of the bracket that closes tokens[index] on this line, or None."""
    pairs = {"(": ")", "[": "]", "{": "}"}
    opening = tokens[index].text
    level = 0
    for position in range(index, len(tokens)):
        if tokens[position].text == opening:
            level += 1
        elif tokens[position].text == pairs[opening]:
            level -= 1
            if level == 0:
                return position
    return None


def constant(token):
    """A number, a literal or an upper-case name, all of which fold at elaboration."""
    if token.kind in ("number", "literal"):
        return True
    return token.kind == "ident" and re.fullmatch(r"[A-Z][A-Z0-9_]*", token.text) is not None


def folds(tokens, index):
    """True for an operator between two constants, which changes an elaborated width or bound."""
    return (0 < index < len(tokens) - 1 and constant(tokens[index - 1])
            and constant(tokens[index + 1]))


def folds_constant(tokens, index):
    """True for a number joined to a constant by arithmetic, part of an elaborated width."""
    arithmetic = ("+", "-", "*", "/", "**", "<<", ">>")
    before = index >= 2 and tokens[index - 1].text in arithmetic and constant(tokens[index - 2])
    after = (index + 2 < len(tokens) and tokens[index + 1].text in arithmetic
             and constant(tokens[index + 2]))
    return before or after


def operand_end(token):
    if token.kind in ("number", "literal"):
        return True
    if token.kind == "ident":
        return token.text not in KEYWORDS
    return token.text in (")", "]", "}")


# OPERATORS
# Each returns a list of sites (start, end, replacement) in the code of one line.
def op_invert_condition(tokens, context):
    sites = []
    for index, token in enumerate(tokens):
        if token.text != "if" or token.masked:
            continue
        if index + 1 >= len(tokens) or tokens[index + 1].text != "(":
            continue
        close = matching(tokens, index + 1)
        if close is None:
            continue
        # A condition on constants only is a generate branch, chosen at elaboration.
        if all(constant(t) or t.kind == "op" for t in tokens[index + 2:close]):
            continue
        start = tokens[index + 1].start
        end = tokens[close].end
        inner = context["code"][start + 1:end - 1]
        sites.append((start, end, f"(!({inner}))"))
    return sites


def op_swap_equality(tokens, context):
    swap = {"==": "!=", "!=": "=="}
    return [(t.start, t.end, swap[t.text]) for index, t in enumerate(tokens)
            if t.text in swap and not t.masked and not folds(tokens, index)]


def nonblocking_indices(tokens):
    """Indices of <= tokens that are assignments rather than comparisons."""
    indices = set()
    assigned = False
    for index, token in enumerate(tokens):
        if token.masked or token.depth != 0:
            continue
        if token.text == "=":
            assigned = True
        elif token.text == "<=":
            if not assigned:
                indices.add(index)
            assigned = True
        elif token.text == ";":
            assigned = False
    return indices


def op_swap_comparison(tokens, context):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    assignments = nonblocking_indices(tokens)
    sites = []
    for index, token in enumerate(tokens):
        if token.text in swap and not token.masked and index not in assignments:
            if index > 0 and operand_end(tokens[index - 1]) and not folds(tokens, index):
                sites.append((token.start, token.end, swap[token.text]))
    return sites


def binary_sites(tokens, swap):
    sites = []
    for index, token in enumerate(tokens):
        if token.text in swap and not token.masked and index > 0:
            if operand_end(tokens[index - 1]) and not folds(tokens, index):
                sites.append((token.start, token.end, swap[token.text]))
    return sites


def op_swap_add_sub(tokens, context):
    return binary_sites(tokens, {"+": "-", "-": "+"})


def op_swap_and_or(tokens, context):
    return binary_sites(tokens, {"&": "|", "|": "&", "&&": "||", "||": "&&"})


def operand_span(tokens, index):
    """Last token index of the operand starting at tokens[index] on this line, or None."""
    if index >= len(tokens):
        return None
    token = tokens[index]
    if token.text in ("~", "!", "-"):
        return operand_span(tokens, index + 1)
    if token.text in ("(", "{"):
        return matching(tokens, index)
    if token.kind not in ("ident", "number", "literal") or token.text in KEYWORDS:
        return None
    last = index
    while last + 1 < len(tokens):
        following = tokens[last + 1]
        if following.text == "[" or (following.text == "(" and tokens[last].kind == "ident"):
            close = matching(tokens, last + 1)
            if close is None:
                return None
            last = close
        elif following.text == "'" and last + 2 < len(tokens) and tokens[last + 2].text == "(":
            close = matching(tokens, last + 2)
            if close is None:
                return None
            last = close
        elif following.text == "." and last + 2 < len(tokens) and tokens[last + 2].kind == "ident":
            last += 2
        else:
            break
    return last


def op_drop_or_term(tokens, context):
    sites = []
    for index, token in enumerate(tokens):
        if token.text not in ("|", "||") or token.masked or index == 0:
            continue
        if not operand_end(tokens[index - 1]):
            continue
        last = operand_span(tokens, index + 1)
        if last is None:
            continue
        if last + 1 < len(tokens) and tokens[last + 1].text not in ("|", "||", ")", ";", ",", "?",
                                                                      ":", "}"):
            continue
        start = tokens[index - 1].end
        sites.append((start, tokens[last].end, ""))
    return sites


ONE_BIT_FLIP = {"1'b1": "1'b0", "1'b0": "1'b1", "'1": "'0", "'0": "'1"}


def op_flip_constant(tokens, context):
    sites = []
    for index, token in enumerate(tokens):
        if token.masked:
            continue
        if token.text in ONE_BIT_FLIP:
            sites.append((token.start, token.end, ONE_BIT_FLIP[token.text]))
        elif token.kind == "literal" and re.fullmatch(r"\d+'[dDhHbB]0*1", token.text):
            sites.append((token.start, token.end, token.text[:-1] + "0"))
        elif token.kind == "number" and token.text == "1":
            after = tokens[index + 1].text if index + 1 < len(tokens) else ""
            if after == "'" or token.bracket == "[" or folds_constant(tokens, index):
                continue
            sites.append((token.start, token.end, "0"))
    return sites


def op_shift_index(tokens, context):
    sites = []
    code = context["code"]
    for index, token in enumerate(tokens):
        if token.text != "[" or token.masked or index == 0 or not operand_end(tokens[index - 1]):
            continue
        close = matching(tokens, index)
        if close is None or close == index + 1:
            continue
        inner_tokens = tokens[index + 1:close]
        if any(t.depth == token.depth + 1 and t.text in (":", "+:", "-:") for t in inner_tokens):
            continue
        inner = code[token.end:tokens[close].start]
        if re.fullmatch(r"\d+", inner.strip()):
            value = int(inner)
            replacement = str(value - 1 if value > 0 else 1)
        elif all(constant(t) or t.kind == "op" for t in inner_tokens):
            replacement = f"{inner} - 1"
        else:
            replacement = f"{inner} + 1"
        sites.append((token.end, tokens[close].start, replacement))
    return sites


def op_invert_reset_value(tokens, context):
    if not context["reset"]:
        return []
    sites = []
    assignments = nonblocking_indices(tokens)
    for index in sorted(assignments):
        value = tokens[index + 1:]
        if len(value) != 2 or value[1].text != ";":
            continue
        literal = value[0]
        if literal.kind not in ("literal", "number"):
            continue
        digits = re.sub(r"^\d*'[sS]?[bBoOdDhH]?", "", literal.text).replace("_", "")
        zero = re.fullmatch(r"0+", digits) is not None
        sites.append((literal.start, literal.end, "'1" if zero else "'0"))
    return sites


def op_drop_negation(tokens, context):
    sites = []
    for index, token in enumerate(tokens):
        if token.text not in ("!", "~") or token.masked:
            continue
        if index > 0 and operand_end(tokens[index - 1]):
            continue
        if operand_span(tokens, index + 1) is None:
            continue
        sites.append((token.start, token.end, ""))
    return sites


# The fixed operator list, in the order the draw shuffles from.
OPERATORS = [
    ("invert-condition", op_invert_condition),
    ("swap-equality", op_swap_equality),
    ("swap-comparison", op_swap_comparison),
    ("swap-add-sub", op_swap_add_sub),
    ("swap-and-or", op_swap_and_or),
    ("drop-or-term", op_drop_or_term),
    ("flip-constant", op_flip_constant),
    ("shift-index", op_shift_index),
    ("invert-reset-value", op_invert_reset_value),
    ("drop-negation", op_drop_negation),
]


# LINE ANALYSIS
def is_generated(path):
    with open(path, encoding="utf-8") as handle:
        first = handle.readline().lower()
    return "generated" in first


def unit_of(relative):
    if relative.startswith("rtl/arith/"):
        return "arith"
    return Path(relative).stem.split("_")[1]


def words(tokens):
    found = set()
    for token in tokens:
        if token.kind == "ident" and token.text not in KEYWORDS:
            found.update(part.lower() for part in token.text.split("_") if part)
    return found


def control_word(word):
    return word in CONTROL_WORDS or word.endswith("addr")


def counter(tokens):
    """x <= x + 1 and the like: a counter or pointer whatever its name."""
    assignments = [i for i, t in enumerate(tokens) if t.depth == 0 and t.text in ("=", "<=")]
    if not assignments or assignments[0] != 1 or tokens[0].kind != "ident":
        return False
    rest = tokens[assignments[0] + 1:]
    for index in range(len(rest) - 1):
        if rest[index].text == tokens[0].text and rest[index + 1].text in ("+", "-"):
            return True
    return False


def mask_structure(tokens, in_case):
    """Mask loop headers and case item labels, which no operator may touch."""
    for index, token in enumerate(tokens):
        if token.text == "for" and index + 1 < len(tokens) and tokens[index + 1].text == "(":
            close = matching(tokens, index + 1)
            last = close if close is not None else len(tokens) - 1
            for position in range(index, last + 1):
                tokens[position].masked = True
    if in_case:
        for index, token in enumerate(tokens):
            if token.depth != 0:
                continue
            if token.text in ("?", "=", "<=", "begin", "if"):
                break
            if token.text == ":":
                for position in range(index + 1):
                    tokens[position].masked = True
                break


def condition_span(tokens, index):
    """Token range inside the parentheses after if or case at tokens[index], or None."""
    if index + 1 >= len(tokens) or tokens[index + 1].text != "(":
        return None
    close = matching(tokens, index + 1)
    return None if close is None else (index + 2, close)


def scan(lines):
    """Tokens and context of every line: reset branch, case body and assigned signal."""
    scanned = []
    case_depth = 0
    reset_depth = 0  # begin/end nesting of the reset branch being scanned
    reset_next = False  # the next statement is the reset branch
    carried = []  # assigned signal of a statement that spans lines
    for number, text in enumerate(lines, start=1):
        code = strip_comments(text)
        tokens = tokenize(code)
        if not tokens:
            continue
        first = tokens[0].text

        # Reset branch: the statement or begin-end block under a test of the reset
        in_reset = reset_next or reset_depth > 0
        if reset_next:
            reset_next = False
            if first == "begin":
                reset_depth = 1
        elif reset_depth > 0:
            for token in tokens:
                if token.text == "begin":
                    reset_depth += 1
                elif token.text == "end":
                    reset_depth -= 1
                    if reset_depth == 0:
                        in_reset = token is not tokens[0]
                        break
        for index, token in enumerate(tokens):
            span = condition_span(tokens, index) if token.text == "if" else None
            if span is None or not any(t.text in RESET_NAMES for t in tokens[span[0]:span[1]]):
                continue
            for position in range(index, span[1] + 1):
                tokens[position].masked = True
            rest = tokens[span[1] + 1:]
            if not rest:
                reset_next = True
            elif rest[0].text == "begin":
                reset_depth = 1
            else:
                in_reset = True

        if first == "endcase":
            case_depth = max(case_depth - 1, 0)
        in_case = case_depth > 0
        if any(t.text in ("case", "casez", "casex") for t in tokens):
            case_depth += 1

        # Assigned signal, carried over the continuation lines of one statement
        assignments = [i for i, t in enumerate(tokens)
                       if t.depth == 0 and t.text in ("=", "<=") and not t.masked]
        if assignments:
            target = [t for t in tokens[:assignments[0]] if not t.masked]
            while target and target[0].text in KEYWORDS | {"(", ")", ":"}:
                target = target[1:]
        else:
            target = carried
        carried = [] if code.rstrip().endswith((";", "begin", "end")) else target

        tested = []
        for index, token in enumerate(tokens):
            span = condition_span(tokens, index) if token.text in ("if", "case") else None
            if span is not None:
                tested += tokens[span[0]:span[1]]

        scanned.append({
            "number": number, "text": text, "code": code, "tokens": tokens,
            "reset": in_reset, "case": in_case, "target": target, "tested": tested,
            "assignments": assignments,
        })
    return scanned


def signal_key(target):
    """Name of an assigned signal with its member path and without selects."""
    parts = []
    level = 0
    for token in target:
        if token.text in "([{":
            level += 1
        elif token.text in ")]}":
            level -= 1
        elif level == 0 and (token.kind == "ident" or token.text == "."):
            parts.append(token.text)
    return "".join(parts)


def analyse(relative):
    """Candidate lines of one file: (line number, text, class, {operator: sites})."""
    lines = (ROOT / relative).read_text(encoding="utf-8").splitlines()
    scanned = scan(lines)

    # Control state is reset in this design, so a signal assigned under a reset is control.
    reset_signals = {signal_key(line["target"]) for line in scanned
                     if line["reset"] and line["assignments"]}
    reset_signals.discard("")

    lines_with_sites = []
    for line in scanned:
        tokens = line["tokens"]
        first = tokens[0].text
        declaration = first in DECLARATION_WORDS or first.startswith("`") or (
            tokens[0].kind == "ident" and re.search(r"_[te]$", first) is not None
            and not line["assignments"])
        # Parameter overrides change elaborated widths, not logic.
        parameter = first == "." and len(tokens) > 1 and constant(tokens[1])
        if declaration or parameter:
            continue
        mask_structure(tokens, line["case"])
        context = {"code": line["code"], "reset": line["reset"]}
        line["sites"] = {}
        for name, operator in OPERATORS:
            found = operator(tokens, context)
            if found:
                line["sites"][name] = found

        named = list(line["target"]) + list(line["tested"])
        assignments = line["assignments"]
        if first == "." or (assignments and any(
                t.text in BOOLEAN_OPERATORS for t in tokens[assignments[0] + 1:])):
            named += tokens
        line["identifiers"] = {t.text for t in named if t.kind == "ident"}
        line["key"] = signal_key(line["target"]) if assignments else ""
        line["named_control"] = (line["reset"] or counter(tokens)
                                 or any(control_word(word) for word in words(named)))
        lines_with_sites.append(line)

    # A signal formed on a control line is control wherever it is used.
    control_signals = set(reset_signals)
    for _ in range(20):
        grown = set(control_signals)
        for line in lines_with_sites:
            line["control"] = line["named_control"] or bool(
                (line["identifiers"] | {line["key"]}) & control_signals)
            if line["control"] and line["key"]:
                grown.add(line["key"])
        if grown == control_signals:
            break
        control_signals = grown

    return [(line["number"], line["text"], "control" if line["control"] else "datapath",
             line["sites"], line["key"]) for line in lines_with_sites if line["sites"]]


def sources():
    files = []
    for pattern in SOURCE_GLOBS:
        for path in sorted(ROOT.glob(pattern)):
            relative = path.relative_to(ROOT).as_posix()
            if relative.endswith("_pkg.sv") or is_generated(path):
                continue
            files.append(relative)
    return files


def changed_lines(relative, revision):
    """Line numbers that differ from the revision, or every line of a file that it lacks."""
    known = subprocess.run(["git", "cat-file", "-e", f"{revision}:{relative}"], cwd=ROOT,
                           capture_output=True).returncode == 0
    if not known:
        count = len((ROOT / relative).read_text(encoding="utf-8").splitlines())
        return set(range(1, count + 1))
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", relative], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    lines = set()
    for start, length in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first = int(start)
        lines.update(range(first, first + (1 if length == "" else int(length))))
    return lines


# RANDOM DRAW
def random_source(label, directory):
    """A file of bytes fixed by label, for shuf --random-source."""
    path = Path(directory) / (hashlib.sha1(label.encode()).hexdigest() + ".bin")
    path.write_bytes(hashlib.shake_256(label.encode()).digest(1 << 20))
    return path


def shuffle(items, label, directory):
    if not items:
        return []
    source = random_source(label, directory)
    result = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="".join(f"{item}\n" for item in items),
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.splitlines()


def allocate(total, weights):
    """Largest-remainder split of total over the weights, ties to the earlier name."""
    whole = sum(weights.values())
    if whole == 0 or total == 0:
        return {name: 0 for name in weights}
    exact = {name: total * weight / whole for name, weight in weights.items()}
    share = {name: int(value) for name, value in exact.items()}
    order = sorted(weights, key=lambda name: (-(exact[name] - share[name]), name))
    for name in order[:total - sum(share.values())]:
        share[name] += 1
    return share


# TABLE
def read_table(path):
    rows = []
    if not path.exists():
        return rows
    for line in path.read_text(encoding="utf-8").splitlines():
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def squeeze(text):
    """A line with its runs of white space folded, so that alignment by the formatter is no edit."""
    return " ".join(text.split())


def locate(lines, row):
    """The recorded line if it still holds the old text, else its one new place. The text is
    compared as written first, then with white space folded."""
    number = int(row["line"])
    for form in (str.strip, squeeze):
        old = form(row["old"])
        if 0 < number <= len(lines) and form(lines[number - 1]) == old:
            return number
        places = [n for n, text in enumerate(lines, start=1) if form(text) == old]
        if len(places) == 1:
            return places[0]
    return None


def place_of(row):
    """File and line that a row applies to now, or its recorded place if its line is not found."""
    path = ROOT / row["file"]
    if path.exists():
        number = locate(path.read_text(encoding="utf-8").splitlines(), row)
        if number is not None:
            return row["file"], number
    return row["file"], int(row["line"])


def syntax_ok(relative, number, new_line):
    lines = (ROOT / relative).read_text(encoding="utf-8").splitlines(keepends=True)
    lines[number - 1] = new_line + "\n"
    with tempfile.NamedTemporaryFile("w", suffix=".sv", delete=False) as handle:
        handle.writelines(lines)
        name = handle.name
    try:
        result = subprocess.run(["verible-verilog-syntax", name], capture_output=True)
        return result.returncode == 0
    finally:
        os.unlink(name)


def load_survey(directory):
    directory = Path(directory)
    passing = (directory / "passing.txt").read_text(encoding="utf-8").split()
    survey = {"lines": {}, "toggles": {}}
    for case in passing:
        for kind in ("lines", "toggles"):
            table = {}
            path = directory / "coverage" / case / f"{kind}.tsv"
            for line in path.read_text(encoding="utf-8").splitlines():
                relative, name, count = line.split("\t")
                table[(relative, int(name) if kind == "lines" else name)] = int(count)
            survey[kind][case] = table
    return survey


def busiest(tables, key):
    """Case whose table counts key most often, ties to the first name."""
    best = None
    for case in sorted(tables):
        count = tables[case].get(key, 0)
        if count > 0 and (best is None or count > best[0]):
            best = (count, case)
    return None if best is None else best[1]


def choose_test(unit, relative, number, key, survey):
    """Unit testbench where the unit has one, else the top-level case most active on the line.

    Activity is the toggle count of the assigned signal, because a clocked block runs in every
    cycle whatever its data. A line that assigns nothing takes its line or branch count.
    """
    if unit in UNIT_TESTS:
        return UNIT_TESTS[unit]
    case = None
    if survey is not None:
        if key:
            case = busiest(survey["toggles"], (relative, key))
        if case is None:
            case = busiest(survey["lines"], (relative, number))
    return f"top:{case or TOP_DEFAULT[unit]}"


def mutate(text, site):
    start, end, replacement = site
    return text[:start] + replacement + text[end:]


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines and append them to the table.")
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="czf-mutants-1",
                        help="label of the random source; a later draw uses a new one")
    parser.add_argument("--class", dest="klass", choices=("control", "datapath"),
                        help="draw the whole count from this class instead of half from each")
    parser.add_argument("--survey", help="coverage survey folder written by run.py --survey")
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    parser.add_argument("--changed-since", metavar="REVISION",
                        help="draw only from lines added or changed since this git revision")
    args = parser.parse_args()

    table = Path(args.table)
    existing = read_table(table)
    if table.exists() and f"# draw {args.seed}:" in table.read_text(encoding="utf-8"):
        print(f"the table already holds the draw {args.seed}; a new draw needs a new seed label",
              file=sys.stderr)
        return 1
    # A row whose line moved keeps its line out of the draw at its new place.
    taken = {place_of(row) for row in existing}
    survey = load_survey(args.survey) if args.survey else None

    # Candidate lines by unit and class
    strata = {}
    lookup = {}
    for relative in sources():
        unit = unit_of(relative)
        changed = changed_lines(relative, args.changed_since) if args.changed_since else None
        for number, text, klass, sites, key in analyse(relative):
            if changed is not None and number not in changed:
                continue
            lookup[(relative, number)] = (unit, text, klass, sites, key)
            if (relative, number) not in taken:
                strata.setdefault((unit, klass), []).append(f"{relative}:{number}")
    if args.list:
        for (relative, number), (unit, text, klass, sites, _) in sorted(lookup.items()):
            print(f"{relative}:{number}\t{unit}\t{klass}\t{','.join(sites)}\t{text.strip()}")
        return 0

    if args.klass == "control":
        control_count = args.count
    elif args.klass == "datapath":
        control_count = 0
    else:
        control_count = args.count // 2
    shares = {}
    for klass, count in (("control", control_count), ("datapath", args.count - control_count)):
        weights = {unit: len(items) for (unit, k), items in strata.items() if k == klass}
        for unit, share in allocate(count, weights).items():
            shares[(unit, klass)] = share

    # Ids are never reused, so the draw comments count too: a row that left the table keeps its id.
    drawn = re.findall(r"^# draw .*: m(\d+) to m(\d+)", table.read_text(encoding="utf-8"), re.M) \
        if table.exists() else []
    next_id = 1 + max([int(row["id"][1:]) for row in existing] +
                      [int(last) for _, last in drawn], default=0)
    rows = []
    with tempfile.TemporaryDirectory() as scratch:
        for (unit, klass), share in sorted(shares.items()):
            if share == 0:
                continue
            picked = 0
            for item in shuffle(strata[(unit, klass)], f"{args.seed}:{unit}:{klass}", scratch):
                if picked == share:
                    break
                relative, number = item.rsplit(":", 1)
                number = int(number)
                _, text, _, sites, key = lookup[(relative, number)]
                code = strip_comments(text)
                chosen = None
                for name in shuffle(list(sites), f"{args.seed}:{item}:operator", scratch):
                    order = shuffle([str(i) for i in range(len(sites[name]))],
                                    f"{args.seed}:{item}:{name}", scratch)
                    for position in order:
                        new_code = mutate(code, sites[name][int(position)])
                        new_text = new_code + text[len(code):]
                        if new_text != text and syntax_ok(relative, number, new_text):
                            chosen = (name, new_text)
                            break
                    if chosen:
                        break
                if chosen is None:
                    continue
                name, new_text = chosen
                rows.append({
                    "unit": unit,
                    "file": relative,
                    "line": str(number),
                    "class": klass,
                    "operator": name,
                    "old": text.strip(),
                    "new": new_text.strip(),
                    "test": choose_test(unit, relative, number, key, survey),
                })
                picked += 1
            if picked < share:
                print(f"warning: {unit} {klass} gave {picked} of {share} lines", file=sys.stderr)

    rows.sort(key=lambda row: (row["file"], int(row["line"])))
    if not table.exists():
        table.parent.mkdir(parents=True, exist_ok=True)
        table.write_text(HEADER + "\t".join(COLUMNS) + "\n", encoding="utf-8")
    with table.open("a", encoding="utf-8") as handle:
        for row in rows:
            row["id"] = f"m{next_id:03d}"
            next_id += 1
        if rows:
            class_note = f" {args.klass} only" if args.klass else ""
            survey_note = " with coverage survey" if survey else ""
            if args.changed_since:
                survey_note += f" from lines changed since {args.changed_since}"
            handle.write(f"# draw {args.seed}: {rows[0]['id']} to {rows[-1]['id']}"
                         f"{class_note}{survey_note}\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
            print("\t".join(row[column] for column in COLUMNS))
    return 0


if __name__ == "__main__":
    sys.exit(main())
