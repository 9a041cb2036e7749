#!/usr/bin/env python3
import argparse
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
sys.dont_write_bytecode = True
import draw  # noqa: E402
from draw import locate, squeeze  # noqa: E402

# UNITS
# Harnesses of each unit, each with its sources in read order. A row is proved through the
# harness that reads its file. RAM wrappers are the abstract ones here.
UNITS = {
    "jobctl": [("czf_jobctl_eq", [
        "rtl/czf_pkg.sv", "rtl/if/czf_jobq_if.sv", "rtl/if/czf_jobcfg_if.sv", "rtl/if/czf_rd_if.sv",
        "rtl/if/czf_bank_if.sv", "rtl/if/czf_desc_if.sv", "rtl/if/czf_wwrite_if.sv",
        "rtl/if/czf_seltab_if.sv", "rtl/if/czf_sel_if.sv", "rtl/czf_jobctl_sel.sv",
        "rtl/czf_jobctl.sv", "dv/mutants/equiv/czf_jobctl_eq.sv"])],
    "regs": [("czf_regs_eq", [
        "rtl/czf_pkg.sv", "rtl/ram/czf_ram_pkg.sv", "rtl/if/czf_jobq_if.sv",
        "rtl/if/czf_desc_if.sv", "rtl/if/czf_tmap_if.sv", "rtl/if/czf_seqctl_if.sv",
        "rtl/if/czf_seltab_if.sv", "dv/mutants/equiv/czf_ram_1p_eq.sv",
        "dv/mutants/equiv/czf_ram_1r1w_eq.sv", "rtl/czf_regs_tables.sv", "rtl/czf_regs_sel.sv",
        "rtl/czf_regs_jobs.sv", "rtl/czf_regs.sv",
        "dv/mutants/equiv/czf_regs_eq.sv"])],
    "wprod": [("czf_wprod_out_eq", [
        "rtl/czf_pkg.sv", "rtl/ram/czf_ram_pkg.sv", "rtl/arith/czf_fp_pkg.sv",
        "dv/mutants/equiv/czf_ram_1r1w_eq.sv", "rtl/arith/czf_fmul.sv", "rtl/arith/czf_cscale.sv",
        "rtl/czf_wprod_out.sv", "dv/mutants/equiv/czf_wprod_out_eq.sv"]),
        # czf_wprod_ctl with czf_wprod_limit, which takes its antenna mask
        ("czf_wprod_ctl_eq", [
        "rtl/czf_pkg.sv", "rtl/arith/czf_fp_pkg.sv", "rtl/arith/czf_frecip_seed.sv",
        "rtl/arith/czf_frsqrt_seed.sv", "rtl/arith/czf_arith_delay.sv", "rtl/arith/czf_fadd.sv",
        "rtl/arith/czf_fmul.sv", "rtl/arith/czf_frecip.sv", "rtl/arith/czf_frsqrt.sv",
        "rtl/arith/czf_fsum8.sv", "rtl/czf_wprod_limit.sv", "rtl/czf_wprod_ctl.sv",
        "dv/mutants/equiv/czf_wprod_ctl_eq.sv"])],
}

# QUALIFIED OUTPUTS
# A data output is compared only in the cycles where the interface makes it valid: result fields
# with their push, read data two cycles after a request made and served out of reset, and APB read
# data in the last access cycle of a transfer that had a setup cycle and kept its request. A tone-map read counts only for a slot that slot_ref holds, because
# APB may take the port of any other slot in that cycle and its data are then never used. The
# user addresses of the queue head count only for a job with a nonzero antenna mask. The interface
# specification (Sounding jobs, Flow) fails a zero mask with BAD_MODE, and a job that fails its
# checks issues no read, so its addresses are never used. A mask that is not zero does not make the
# job pass, so this compares more jobs than that rule needs. The bank and address of a weight
# half-word write count only with its valid. Every other output is compared in every cycle.
RESULT_FIELDS = ["jobq_result_id", "jobq_result_status", "jobq_result_bank",
                 "jobq_result_overflow", "jobq_result_singular", "jobq_result_weight_sat",
                 "jobq_result_cycles_doorbell", "jobq_result_cycles_dispatch",
                 "jobq_result_slot_delay", "jobq_result_limited", "jobq_result_sel_users",
                 "jobq_result_sel_streams", "jobq_result_sel_order"]
QUALIFIERS = {
    "czf_jobctl_eq": ([], {field: "\\gold.jobq_result_push " for field in RESULT_FIELDS}),
    "czf_regs_eq": ([
        "  reg desc_asked = 1'b0;",
        "  reg desc_due = 1'b0;",
        "  reg tmap_asked = 1'b0;",
        "  reg tmap_due = 1'b0;",
        "  always @(posedge clk) begin",
        "    desc_asked <= desc_rd_en && rst_n;",
        "    desc_due <= desc_asked && rst_n;",
        "    tmap_asked <= tmap_rd_en && rst_n && tmap_slot_ref[tmap_rd_slot];",
        "    tmap_due <= tmap_asked && rst_n;",
        "  end",
        "  reg apb_open = 1'b0;",
        "  reg [APB_ADDR_W-1:0] apb_addr;",
        "  reg apb_write;",
        "  reg [31:0] apb_wdata;",
        "  wire apb_same = paddr == apb_addr && pwrite == apb_write && pwdata == apb_wdata;",
        "  wire apb_done = apb_open && rst_n && psel && penable && apb_same && \\gold.pready ;",
        "  always @(posedge clk) begin",
        "    if (psel && !penable) begin",
        "      apb_open <= rst_n;",
        "      apb_addr <= paddr;",
        "      apb_write <= pwrite;",
        "      apb_wdata <= pwdata;",
        "    end else if (!(rst_n && psel && penable && apb_same) || \\gold.pready ) begin",
        "      apb_open <= 1'b0;",
        "    end",
        "  end",
    ], {"desc_rd_data": "desc_due", "tmap_rd_data": "tmap_due", "prdata": "apb_done",
        "pslverr": "apb_done", "jobq_head_addr": "\\gold.jobq_head_ant_mask  != '0"}),
    # czf_wprod_out has no valid of its own for the word or the saturation count, so both are
    # compared in every cycle.
    "czf_wprod_out_eq": ([], {}),
    # The bank and address of a half-word write count only with its valid, as czf_wmem and
    # czf_jobctl read them.
    "czf_wprod_ctl_eq": ([], {field: "\\gold.word_valid " for field in
                              ("word_bank", "word_half", "word_grp")}),
}

RAM_PORT = re.compile(r"^(.*)\.equiv_(read|raddr|write|waddr|wdata|value)$")

# STRENGTHENING INVARIANTS
# A mutant whose register differs for a while needs more than the port comparison to be proved by
# induction. Each of its rows in invariants.tsv names a register and the condition, over registers
# of the RTL written in braces, under which the two copies may differ. A fault that moves down a
# pipeline has a row for every stage. Every other register is then asserted equal in every cycle,
# and each named one whenever its condition is false. These are assertions like the others, so
# they make the proof inductive without assuming anything. They
# hold in the first cycle through the equal start, so they carry no guard and the induction
# hypothesis is a plain equality, which the word-level solver substitutes before it bit-blasts.
INVARIANTS = HERE / "invariants.tsv"
REGISTER_REF = re.compile(r"\{([^}]+)\}")
REGISTER_PART = re.compile(r"^([^\[]+)(?:\[(\d+):(\d+)\])?$")


def read_invariant(mutant_id):
    """The registers that the mutant may change, each with the condition that allows it."""
    if not INVARIANTS.exists():
        return None
    allowed = {}
    for line in INVARIANTS.read_text(encoding="utf-8").splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3:
            raise SystemExit(f"{INVARIANTS}: expected three tab-separated fields: {line}")
        if fields[0] == mutant_id:
            register = fields[1].strip()
            if register in allowed:
                raise SystemExit(f"{INVARIANTS}: {register} has two rows for {mutant_id}")
            allowed[register] = fields[2].strip()
    return allowed or None


def log(message):
    print(message, flush=True)


# MUTANT COPY
def apply_mutant(row, directory):
    """Copies rtl/ and puts the new line in place of the old one, matched as run.py does."""
    if directory.exists():
        shutil.rmtree(directory)
    shutil.copytree(ROOT / "rtl", directory / "rtl")
    path = directory / row["file"]
    lines = path.read_text(encoding="utf-8").splitlines(keepends=True)
    number = locate(lines, row)
    if number is None:
        raise SystemExit(f"{row['id']}: old line not found in {row['file']}")
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines), encoding="utf-8")
    return number


def check_copy(row, copy, sources):
    """The line of the copy that holds the mutant. Every other line of the sources must be as in
    the RTL, so that a copy without the fault, or with more than one, is never proved."""
    if row["file"] not in sources:
        raise SystemExit(f"{row['id']}: {row['file']} is not read by the {row['unit']} harness")
    changed = []
    for relative in sources:
        if not relative.startswith("rtl/"):
            continue
        if not (copy / relative).exists():
            raise SystemExit(f"{row['id']}: {copy / relative} is missing")
        gold = (ROOT / relative).read_text(encoding="utf-8").splitlines()
        gate = (copy / relative).read_text(encoding="utf-8").splitlines()
        if len(gold) != len(gate):
            raise SystemExit(f"{row['id']}: {relative} has a different line count in the copy")
        changed += [(relative, n, b) for n, (a, b) in enumerate(zip(gold, gate), start=1)
                    if a != b]
    if len(changed) != 1:
        raise SystemExit(f"{row['id']}: the copy differs from the RTL on {len(changed)} lines, "
                         f"not on the one line of the mutant")
    relative, number, text = changed[0]
    if relative != row["file"] or squeeze(text) != squeeze(row["new"]):
        raise SystemExit(f"{row['id']}: the changed line {relative}:{number} is not the mutant")
    return number


# ONE DESIGN
def flatten(name, top, sources, work, deadline):
    """Flattens one design and exposes its registers and RAM ports; returns its port list. Arrays
    without a reset become flops first, so that they too start alike and are compared. Every flop
    is kept, even an unread one, and a read address register is not merged into its array, so that
    no exposed bit is undriven and no register is left out of the equal start."""
    script = "\n".join([
        f"read_slang --top {top} {' '.join(str(s) for s in sources)}",
        f"hierarchy -top {top}",
        "proc",
        "setattr -set keep 1 t:$dff t:$adff t:$dffsr t:$aldff",
        "memory -nordff",
        "flatten",
        "opt_clean",
        "expose -input w:*.equiv_value",
        "expose w:*.equiv_read w:*.equiv_raddr w:*.equiv_write w:*.equiv_waddr w:*.equiv_wdata",
        "expose -dff",
        f"rename {top} {top}_{name}",
        f"write_rtlil {work / (name + '.il')}",
        f"write_json {work / (name + '.json')}",
    ]) + "\n"
    (work / f"{name}.ys").write_text(script, encoding="utf-8")
    try:
        status = subprocess.run(["yosys", "-q", "-l", str(work / f"{name}.log"), "-s",
                                 str(work / f"{name}.ys")], capture_output=True, text=True,
                                timeout=max(1.0, deadline - time.monotonic()))
    except subprocess.TimeoutExpired:
        return None
    if status.returncode != 0:
        raise SystemExit(f"yosys failed on the {name} design, see {work / (name + '.log')}")
    design = json.loads((work / f"{name}.json").read_text(encoding="utf-8"))
    ports = design["modules"][f"{top}_{name}"]["ports"]
    return {port: (info["direction"], len(info["bits"])) for port, info in ports.items()}


# MITER
def escaped(name):
    return "\\" + name + " "


def miter(top, ports, work, qualified, invariant):
    """Both designs on shared inputs, started in one state with reset low in the first cycle."""
    inputs = [p for p, (d, _) in ports.items() if d == "input"]
    outputs = [p for p, (d, _) in ports.items() if d == "output"]
    unit_outputs = [p for p in outputs if "." not in p]
    state = [p for p in outputs if "." in p and not RAM_PORT.match(p)]
    rams = sorted({RAM_PORT.match(p).group(1) for p in ports if RAM_PORT.match(p)})
    for ram in rams:
        fields = {RAM_PORT.match(p).group(2): ports[p][0] for p in ports
                  if RAM_PORT.match(p) and RAM_PORT.match(p).group(1) == ram}
        expected = {"read": "output", "raddr": "output", "write": "output", "waddr": "output",
                    "wdata": "output", "value": "input"}
        if fields != expected:
            raise SystemExit(f"RAM {ram} is not fully exposed: {fields}")

    text = ["`default_nettype none", "module czf_equiv_miter ("]
    text.append(",\n".join(f"  input [{ports[p][1] - 1}:0] {escaped(p)}" for p in inputs))
    text.append(");")
    for side in ("gold", "gate"):
        for port in outputs:
            text.append(f"  wire [{ports[port][1] - 1}:0] {escaped(side + '.' + port)};")
    for side in ("gold", "gate"):
        connections = [f"    .{escaped(p)}({escaped(p)})" for p in inputs]
        connections += [f"    .{escaped(p)}({escaped(side + '.' + p)})" for p in outputs]
        text.append(f"  {top}_{side} {side} (\n" + ",\n".join(connections) + "\n  );")

    text.append("  reg started = 1'b0;")
    text.append("  always @(posedge clk) started <= 1'b1;")
    text.append("  always @* if (!started) assume (!rst_n);")
    for port in state:
        text.append(f"  always @* if (!started) assume ({escaped('gold.' + port)} == "
                    f"{escaped('gate.' + port)});")

    # Each RAM is abstract, so both designs must write it alike and read one address together.
    for ram in rams:
        def pair(field):
            return escaped(f"gold.{ram}.equiv_{field}"), escaped(f"gate.{ram}.equiv_{field}")
        gold_write, gate_write = pair("write")
        text.append(f"  always @* assert ({gold_write} == {gate_write});  // {ram} write")
        for field in ("waddr", "wdata"):
            gold, gate = pair(field)
            text.append(f"  always @* if ({gold_write}) assert ({gold} == {gate});"
                        f"  // {ram} {field}")
        gold_read, gate_read = pair("read")
        gold, gate = pair("raddr")
        text.append(f"  always @* if ({gold_read} && {gate_read}) assert ({gold} == {gate});"
                    f"  // {ram} raddr")

    # A row may name bits msb:lsb of a register, such as one stage of a flattened pipeline array.
    # Bits that no row names are asserted equal in every cycle.
    if invariant:
        guarded = {}
        for register, condition in invariant.items():
            part = REGISTER_PART.match(register)
            name = part.group(1) if part else register
            if name not in state:
                raise SystemExit(f"the invariant names {register}, which is not a register of "
                                 f"{top}")
            width = ports[name][1]
            msb, lsb = (int(part.group(2)), int(part.group(3))) if part.group(2) else (width - 1, 0)
            if not width > msb >= lsb:
                raise SystemExit(f"the invariant names bits {msb}:{lsb} of {name}, which has "
                                 f"{width}")
            for name_ref in REGISTER_REF.findall(condition):
                if name_ref not in state:
                    raise SystemExit(f"the invariant condition names {name_ref}, which is not a "
                                     f"register")
            allowed = REGISTER_REF.sub(lambda match: escaped("gold." + match.group(1)), condition)
            guarded.setdefault(name, []).append((msb, lsb, allowed))
        for port in state:
            gold, gate = escaped("gold." + port), escaped("gate." + port)
            width = ports[port][1]
            free = [True] * width
            for msb, lsb, allowed in guarded.get(port, []):
                for bit in range(lsb, msb + 1):
                    if not free[bit]:
                        raise SystemExit(f"the invariant names bit {bit} of {port} twice")
                    free[bit] = False
                text.append(f"  always @* if (!({allowed})) assert ({gold}[{msb}:{lsb}] == "
                            f"{gate}[{msb}:{lsb}]);  // register {port}[{msb}:{lsb}]")
            if all(free):
                text.append(f"  always @* assert ({gold} == {gate});  // register {port}")
            elif any(free):
                mask = "".join("1" if free[bit] else "0" for bit in reversed(range(width)))
                text.append(f"  always @* assert ((({gold} ^ {gate}) & {width}'b{mask}) == "
                            f"{width}'d0);  // register {port}, other bits")

    helpers, conditions = QUALIFIERS[top] if qualified else ([], {})
    text += [line.replace("APB_ADDR_W", str(ports.get("paddr", ("", 1))[1])) for line in helpers]
    for port in unit_outputs:
        condition = " && " + conditions[port] if port in conditions else ""
        text.append(f"  always @* if (started{condition}) assert ({escaped('gold.' + port)} == "
                    f"{escaped('gate.' + port)});  // {port}")
    text.append("endmodule")
    (work / "miter.v").write_text("\n".join(text) + "\n", encoding="utf-8")
    return len(unit_outputs), len(state), len(rams)


def sby_file(work, depth):
    """Without an invariant, abc pdr and smtbmc yices race. With one, the invariant is inductive
    at the given depth, and smtbmc bitwuzla proves it by k-induction."""
    if depth:
        options = ["[options]", "mode prove", f"depth {depth}", "", "[engines]", "smtbmc bitwuzla"]
    else:
        options = ["[options]", "mode prove", "", "[engines]", "abc pdr", "smtbmc yices"]
    text = "\n".join(options + ["", "[script]",
        "read_rtlil gold.il", "read_rtlil gate.il", "read_verilog -formal miter.v",
        "prep -top czf_equiv_miter", "", "[files]",
        str(work / "gold.il"), str(work / "gate.il"), str(work / "miter.v"), ""])
    (work / "equiv.sby").write_text(text, encoding="utf-8")


# SOLVERS
# The solvers run in a process group of their own, so that a time-out ends all of them. The
# mutant runner stops this script with SIGTERM, which must end that group as well.
SOLVERS = []


def end_solvers(signum, frame):
    for process in SOLVERS:
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    raise SystemExit(f"stopped by signal {signum}")


def finish(mutant_id, status, start):
    """The result line, which the mutant runner reads along with the exit status."""
    log(f"{mutant_id}: {status} in {time.monotonic() - start:.0f} s")
    return 0 if status == "PASS" else 1


def main():
    parser = argparse.ArgumentParser(description="Prove a mutant equal to the RTL at its unit ports.")
    parser.add_argument("id", help="mutant id from the table")
    parser.add_argument("--table", default=str(HERE.parent / "mutants.tsv"))
    parser.add_argument("--out", default=str(ROOT / "build/equiv"))
    parser.add_argument("--copy",
                        help="a tree whose rtl/ already holds the mutant, such as the mutant "
                             "runner's build/mutants/ID, proved instead of a copy made here")
    parser.add_argument("--timeout", type=int, default=1800,
                        help="wall-clock seconds for the whole run, flattening included")
    parser.add_argument("--strict", action="store_true",
                        help="compare every output in every cycle, valid or not")
    parser.add_argument("--invariant", action="store_true",
                        help="add the strengthening invariant of the mutant from invariants.tsv")
    parser.add_argument("--depth", type=int, default=2,
                        help="induction depth of a proof with an invariant")
    args = parser.parse_args()
    start = time.monotonic()
    deadline = start + args.timeout
    signal.signal(signal.SIGTERM, end_solvers)

    rows = [r for r in draw.read_table(Path(args.table)) if r["id"] == args.id]
    if not rows:
        raise SystemExit(f"{args.id} is not in the table")
    row = rows[0]
    harnesses = [(top, sources) for top, sources in UNITS.get(row["unit"], [])
                 if row["file"] in sources]
    if not harnesses:
        raise SystemExit(f"no equivalence harness of unit {row['unit']} reads {row['file']}")
    top, sources = harnesses[0]

    work = Path(args.out).resolve() / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    if args.copy:
        copy = Path(args.copy).resolve()
    else:
        copy = work / "mutant"
        apply_mutant(row, copy)
    number = check_copy(row, copy, sources)
    log(f"{row['id']}: {row['file']}:{number} {row['old']} => {row['new']}")
    log(f"  mutant read from {copy / 'rtl'}")

    gold_ports = flatten("gold", top, [ROOT / s for s in sources], work, deadline)
    mutant_sources = [copy / s if s.startswith("rtl/") else ROOT / s for s in sources]
    gate_ports = flatten("gate", top, mutant_sources, work, deadline)
    if gold_ports is None or gate_ports is None:
        return finish(row["id"], "TIMEOUT", start)
    if gold_ports != gate_ports:
        missing = sorted(set(gold_ports) ^ set(gate_ports))
        raise SystemExit(f"the designs expose different ports: {' '.join(missing[:8])}")
    invariant = read_invariant(row["id"]) if args.invariant else None
    if args.invariant and invariant is None:
        raise SystemExit(f"{row['id']} has no row in {INVARIANTS}")
    outputs, state, rams = miter(top, gold_ports, work, not args.strict, invariant)
    log(f"  {outputs} unit outputs compared, {state} registers started alike, {rams} RAMs")
    if invariant:
        log("  invariant: registers equal, " + ", ".join(
            f"{register} except while {condition}" for register, condition in invariant.items()))
    sby_file(work, args.depth if invariant else 0)

    process = subprocess.Popen(["sby", "-f", "-d", str(work / "proof"), str(work / "equiv.sby")],
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               start_new_session=True)
    SOLVERS.append(process)
    try:
        output, _ = process.communicate(timeout=max(1.0, deadline - time.monotonic()))
        timed_out = False
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        timed_out = True
    (work / "sby.log").write_text(output, encoding="utf-8")
    status_file = work / "proof" / "status"
    words = status_file.read_text().split() if status_file.exists() else []
    if timed_out:
        status = "TIMEOUT"
    elif not words:
        status = "ERROR"
    else:
        status = words[0]
    # A PASS counts only with the prover's own exit status of zero.
    if status == "PASS" and process.returncode != 0:
        status = "ERROR"
    for line in output.splitlines():
        if "Assert failed" in line or "failed assertion" in line:
            log("  " + line.split("summary:")[-1].strip())
            match = re.search(r"miter\.v:(\d+)", line)
            if match:
                source = (work / "miter.v").read_text().splitlines()[int(match.group(1)) - 1]
                log("  " + source.strip())
    return finish(row["id"], status, start)


if __name__ == "__main__":
    sys.exit(main())
