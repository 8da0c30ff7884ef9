#!/usr/bin/env python3
"""Prove a mutant of dv/mutants/mutants.tsv equivalent to the original RTL.

With the miter method both copies of the mutated module are instantiated
side by side on shared inputs. The reset is held in the first cycle, which
stands in for the reset sequence, because an unreset start state differs
between the copies by construction. SymbiYosys then proves every output
equal in every later cycle (abc pdr, unbounded), or gives the trace where
one differs.

The shadow method is for a mutant that changes one register of a unit too
wide for the miter, and that is equivalent only under the unit's interface
contracts. A harness of formal/mutants/ keeps the mutant's value of that
register beside the original's in the whole unit, assumes the contracts, and
proves with abc pdr that the two agree in every cycle that reads the
register. The rest of the mutant's state then equals the original's in every
cycle, and so do its outputs.

The structural method is for modules too wide for the miter. Yosys pairs
the outputs and the registers of both copies by name (equiv_make), proves
each pair by simulation and SAT (equiv_simple) and the rest by induction
over the paired registers (equiv_induct). Both copies reset to the same
values, so paired registers start equal. A module with submodules is
flattened, with its memories as registers, and reads past the end of a
vector give zero in both copies. A register that the mutant leaves
different in cycles where nothing reads it is paired only through an
observed value (OBSERVE), which holds it where it is read.

A register that differs only while its valid bit is low can reach the
module's outputs, so for such a row the unit's top is proved instead
(PARENT_OPTIONS). The register and the wires that copy it are left
unpaired, and the induction runs over enough cycles to reach the first
read after a reset.

    python3 formal/mutants/equiv.py ROW [--method miter|structural|shadow]
                                        [--param NAME=VALUE]
"""

import argparse
import csv
import json
import re
import shutil
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]

# rows whose module is too wide for the miter, with the method and the
# smaller size at which they are proved
ROW_OPTIONS = {
    25: ("structural", ["NUM_SLOTS=1"]),
    28: ("structural", ["NUM_SLOTS=8", "PORT=10"]),
    53: ("shadow", []),
    113: ("structural", ["NUM_SLOTS=1", "ENTRIES=8"]),
}

# rows whose mutated register reaches the module's outputs but is read in the
# parent only with a valid bit, so the parent is proved: its top, the names
# left unpaired (the register and the wires that only copy or offset it) and
# the induction depth that reaches from a reset to the first use
PARENT_OPTIONS = {
    28: ("cs_egr", ["tx_done_slot", "tx_hdr_slot", "g_cfg.u_cfg.tx_done_slot", "u_ord.tx_done_slot",
                    "u_ord.tx_hdr_slot", "u_ord.tx_offset"], 2),
}

# the unit top and the harness of each row proved by the shadow method
SHADOWS = {
    53: ("cs_fover", "fover_keep_shadow.sv"),
}
# per row: the file given an observed value in both copies, the text added
# before its endmodule, the register paired only through that value, and the
# wires that carry the mutant's difference to that register only
OBSERVE = {
    113: ("rtl/voq/cs_voq_bcast.v", """
  // back_rec_p1 is read only in the cycle after a rollback (back_p1)
  (* keep *) wire [NUM_TGT*DEPTH-1:0] back_rec_seen;
  generate
    for (t = 0; t < NUM_TGT; t = t + 1) begin : g_back_seen
      assign back_rec_seen[t*DEPTH+:DEPTH] = back_p1[t] ? back_rec_p1[t*DEPTH+:DEPTH] : {DEPTH{1'b0}};
    end
  endgenerate
""", ["u_bcast.back_rec_p1", "u_bcast.back_rec_d", "u_bcast.bc_back_stamp", "bc_back_stamp"]
        + [f"u_bcast.g_tgt[{t}].{name}" for t in range(3)
           for name in ("back_stamp", "younger", "returned", "back_rec", "back_aged")]),
}
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
INCLUDE = REPO / "rtl" / "include"


def read_row(row_id):
    with open(TABLE, newline="") as handle:
        for row in csv.DictReader(handle, delimiter="\t"):
            if row["id"] == str(row_id):
                return row
    sys.exit(f"equiv: row {row_id} is not in the mutant table")


def unit_sources(unit):
    sources = []
    for line in (REPO / "rtl" / unit / f"{unit}.f").read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith(("+", "-")):
            sources.append(REPO / line)
    return sources


def module_of(path):
    match = re.search(r"^\s*module\s+(\w+)", path.read_text(), re.MULTILINE)
    return match.group(1)


def mutate(row, work):
    """The mutated file, with its module renamed so both copies elaborate."""
    path = REPO / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if lines[index].strip() != row["old"].strip():
        sys.exit(f"equiv: line {row['line']} of {row['file']} is not the row's old text")
    lines[index] = lines[index].replace(row["old"].strip(), row["new"].strip())
    module = module_of(path)
    text = re.sub(rf"\bmodule\s+{module}\b", f"module {module}_mutant", "".join(lines), count=1)
    mutant = work / f"{module}_mutant.v"
    mutant.write_text(text)
    return module, mutant


def ports(top, sources, work, parameters):
    """Name, direction and width of each port of `top`, read back from Yosys."""
    netlist = work / "ports.json"
    files = " ".join(str(s) for s in sources)
    overrides = " ".join(f"-G {item}" for item in parameters)
    script = (f"read_slang -I {INCLUDE} {overrides} --top {top} {files}; hierarchy -top {top}; "
              f"proc; write_json {netlist}")
    subprocess.run(["yosys", "-q", "-p", script], check=True, cwd=work)
    module = json.loads(netlist.read_text())["modules"][top]
    return [(name, port["direction"], len(port["bits"])) for name, port in module["ports"].items()]


def wrapper(module, port_list, reset, parameters):
    """Miter of the original and the mutant, with the reset held first."""
    lines = ["module equiv_miter (", "    input logic clk,"]
    inputs = [(name, width) for name, direction, width in port_list
              if direction == "input" and name != "clk"]
    outputs = [(name, width) for name, direction, width in port_list if direction == "output"]
    lines.append(",\n".join(f"    input logic [{width - 1}:0] {name}" for name, width in inputs))
    lines.append(");")
    lines.append("")
    for name, width in outputs:
        lines.append(f"  logic [{width - 1}:0] gold_{name};")
        lines.append(f"  logic [{width - 1}:0] mutant_{name};")
    lines.append("")
    for suffix, prefix in (("", "gold"), ("_mutant", "mutant")):
        connections = [".clk(clk)"] + [f".{name}({name})" for name, _ in inputs]
        connections += [f".{name}({prefix}_{name})" for name, _ in outputs]
        settings = ", ".join(f".{name}({value})" for name, value in
                             (item.split("=", 1) for item in parameters))
        lines.append(f"  {module}{suffix} #({settings}) u_{prefix} (" if settings
                     else f"  {module}{suffix} u_{prefix} (")
        lines.append(",\n".join(f"      {c}" for c in connections))
        lines.append("  );")
        lines.append("")
    lines.append("  logic started = 1'b0;")
    lines.append("  always_ff @(posedge clk) started <= 1'b1;")
    lines.append("")
    lines.append("  always_comb begin")
    lines.append(f"    if (!started) assume ({reset} == 1'b0);")
    for name, _ in outputs:
        lines.append(f"    if (started) assert (gold_{name} == mutant_{name});")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def observed(row_id, row, sources, mutant, work):
    """Sources of both copies, with the observed value added where the row
    has one, and the blacklist of names that equiv_make must not pair."""
    gold = [s for s in sources if s.name != Path(row["file"]).name and s.name != mutant.name]
    revised = list(gold) + [mutant]
    gold.append(REPO / row["file"])
    if row_id not in OBSERVE:
        return gold, revised, None
    name, text, unpaired = OBSERVE[row_id]
    copy = work / Path(name).name
    original = (REPO / name).read_text()
    index = original.rindex("endmodule")
    copy.write_text(original[:index] + text.lstrip("\n") + "\n" + original[index:])
    gold = [copy if s == REPO / name else s for s in gold]
    revised = [copy if s == REPO / name else s for s in revised]
    blacklist = work / "blacklist.txt"
    blacklist.write_text("".join(f"{item}\n" for item in unpaired))
    return gold, revised, blacklist


def structural(module, mutant, sources, work, parameters, timeout, row_id=None, row=None):
    """Equivalence by register pairing; returns PASS, FAIL or TIMEOUT."""
    overrides = " ".join(f"-G {item}" for item in parameters)
    files = " ".join(str(s) for s in sources)
    if len(sources) == 1:
        reads = [f"read_slang -I {INCLUDE} {overrides} --top {module} {files}",
                 f"rename {module} gold",
                 "design -stash gold",
                 f"read_slang -I {INCLUDE} {overrides} --top {module}_mutant {mutant}",
                 f"rename {module}_mutant revised",
                 "design -stash revised"]
        flat = ["setundef -undriven -anyseq"]
        blacklist = None
    else:
        gold, revised, blacklist = observed(row_id, row, sources, mutant, work)
        reads = [f"read_slang -I {INCLUDE} {overrides} --top {module} " + " ".join(str(s) for s in gold),
                 f"hierarchy -top {module}", "proc", "flatten", "memory_map",
                 f"rename {module} gold",
                 "design -stash gold",
                 f"read_slang -I {INCLUDE} {overrides} --top {module}_mutant "
                 + " ".join(str(s) for s in revised),
                 f"hierarchy -top {module}_mutant", "proc", "flatten", "memory_map",
                 f"rename {module}_mutant revised",
                 "design -stash revised"]
        # both copies must read the same value past the end of a vector, so
        # it is fixed rather than left free in each
        flat = ["setundef -undriven -zero", "setundef -zero"]
    make = "equiv_make gold revised equiv"
    if blacklist:
        make = f"equiv_make -blacklist {blacklist} gold revised equiv"
    script = "\n".join([
        *reads,
        "design -copy-from gold -as gold gold",
        "design -copy-from revised -as revised revised",
        "proc",
        "opt_clean",
        "async2sync",
        *flat,
        # the last pass of a loop leaves its temporaries with values that no
        # output reads, and pairing them by name would fail the proof
        "opt_clean -purge",
        make,
        "hierarchy -top equiv",
        "equiv_simple -seq 2",
        "equiv_induct -seq 1",
        "equiv_status -assert",
        "",
    ])
    (work / "equiv.ys").write_text(script)
    try:
        result = subprocess.run(["yosys", "-q", "-l", str(work / "equiv.log"), str(work / "equiv.ys")],
                                cwd=work, timeout=timeout, stdout=subprocess.DEVNULL,
                                stderr=subprocess.DEVNULL)
    except subprocess.TimeoutExpired:
        return "TIMEOUT"
    return "PASS" if result.returncode == 0 else "FAIL"


def structural_parent(module, mutant, sources, work, parameters, timeout, parent=None):
    """Equivalence by register pairing in the parent of the mutated module;
    returns PASS, FAIL or TIMEOUT."""
    overrides = " ".join(f"-G {item}" for item in parameters)
    files = " ".join(str(s) for s in sources)
    top, unpaired, depth = module, [], 1
    revised = f"read_slang -I {INCLUDE} {overrides} --top {module}_mutant {mutant}"
    if parent:
        top, unpaired, depth = parent
        # the parent instantiates the module by its own name
        copy = work / "parent" / f"{module}.v"
        copy.parent.mkdir(exist_ok=True)
        copy.write_text(mutant.read_text().replace(f"module {module}_mutant", f"module {module}", 1))
        mutated = " ".join(str(copy) if s.name == copy.name else str(s) for s in sources)
        revised = f"read_slang -I {INCLUDE} {overrides} --top {top} {mutated}"
    (work / "unpaired.txt").write_text("".join(f"{name}\n" for name in unpaired))
    script = "\n".join([
        f"read_slang -I {INCLUDE} {overrides} --top {top} {files}",
        *(["flatten"] if parent else []),
        f"rename {top} gold",
        "design -stash gold",
        revised,
        *(["flatten"] if parent else []),
        f"rename {top if parent else module + '_mutant'} revised",
        "design -stash revised",
        "design -copy-from gold -as gold gold",
        "design -copy-from revised -as revised revised",
        "proc",
        # the parent's arrays become registers, paired word by word
        *(["memory"] if parent else []),
        "opt_clean",
        "async2sync",
        # In the parent, a read past the end of a vector and a value that no
        # branch assigns are zero in both copies. Free values would differ
        # between the copies, and the pairs cannot show that the arbiter's
        # class index never leaves its range.
        *(["techmap t:$shiftx t:$bmux t:$demux", "setundef -undriven -zero", "setundef -zero"]
          if parent else ["setundef -undriven -anyseq"]),
        # the last pass of a loop leaves its temporaries with values that no
        # output reads, and pairing them by name would fail the proof
        "opt_clean -purge",
        *(["setundef -undriven -zero"] if parent else []),
        f"equiv_make -blacklist {work / 'unpaired.txt'} gold revised equiv" if parent
        else "equiv_make gold revised equiv",
        "hierarchy -top equiv",
        "equiv_simple -seq 2",
        f"equiv_induct -seq {depth}",
        "equiv_status -assert",
        "",
    ])
    (work / "equiv.ys").write_text(script)
    try:
        result = subprocess.run(["yosys", "-q", "-l", str(work / "equiv.log"), str(work / "equiv.ys")],
                                cwd=work, timeout=timeout, stdout=subprocess.DEVNULL,
                                stderr=subprocess.DEVNULL)
    except subprocess.TimeoutExpired:
        return "TIMEOUT"
    return "PASS" if result.returncode == 0 else "FAIL"


def shadow(row_id, sources, work, timeout):
    """The harness's proof on the whole unit; returns PASS, FAIL or TIMEOUT."""
    top, harness = SHADOWS[row_id]
    files = [str(s) for s in sources] + [str(Path(__file__).resolve().parent / harness)]
    sby = "\n".join([
        "[options]",
        "mode prove",
        f"timeout {timeout}",
        "",
        "[engines]",
        "abc pdr",
        "",
        "[script]",
        f"read_slang -I {INCLUDE} --top {top} " + " ".join(Path(f).name for f in files),
        f"prep -flatten -top {top}",
        "",
        "[files]",
        *files,
        "",
    ])
    (work / "shadow.sby").write_text(sby)
    subprocess.run(["sby", "-f", "shadow.sby"], cwd=work)
    status_file = work / "shadow" / "status"
    return status_file.read_text().split()[0] if status_file.exists() else "ERROR"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("row", type=int)
    parser.add_argument("--engine", default="abc pdr")
    parser.add_argument("--reset", default="rst_n")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--param", action="append", default=[],
                        help="NAME=VALUE of the mutated module, for a smaller copy")
    parser.add_argument("--method", choices=("miter", "structural", "shadow"))
    args = parser.parse_args()
    method, parameters = ROW_OPTIONS.get(args.row, ("miter", []))
    args.method = args.method or method
    args.param = args.param or parameters

    row = read_row(args.row)
    work = REPO / "build" / "formal" / f"mutant{args.row}"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    module, mutant = mutate(row, work)
    sources = unit_sources(row["unit"])
    if args.method == "shadow":
        status = shadow(args.row, sources, work, args.timeout)
        print(f"row {args.row}: {module} {status}")
        sys.exit(0 if status == "PASS" else 1)
    if args.method == "structural":
        if args.row in PARENT_OPTIONS:
            status = structural_parent(module, mutant, sources, work, args.param, args.timeout,
                                       PARENT_OPTIONS[args.row])
        else:
            status = structural(module, mutant, sources, work, args.param, args.timeout,
                                args.row, row)
        print(f"row {args.row}: {module} {status}")
        sys.exit(0 if status == "PASS" else 1)
    port_list = ports(module, sources, work, args.param)
    (work / "equiv_miter.sv").write_text(wrapper(module, port_list, args.reset, args.param))

    files = [str(s) for s in sources] + [str(mutant), str(work / "equiv_miter.sv")]
    sby = "\n".join([
        "[options]",
        "mode prove",
        f"timeout {args.timeout}",
        "",
        "[engines]",
        args.engine,
        "",
        "[script]",
        f"read_slang -I {INCLUDE} --top equiv_miter " + " ".join(Path(f).name for f in files),
        "prep -top equiv_miter",
        # a read past the end of a vector is undefined; it may take any value
        # in every cycle, so a proof holds whatever synthesis makes of it
        "setundef -undriven -anyseq",
        "",
        "[files]",
        *files,
        "",
    ])
    (work / "equiv.sby").write_text(sby)
    result = subprocess.run(["sby", "-f", "equiv.sby"], cwd=work)
    status = (work / "equiv" / "status").read_text().split()[0] if (work / "equiv" / "status").exists() else "ERROR"
    print(f"row {args.row}: {module} {status}")
    sys.exit(0 if status == "PASS" else 1)


if __name__ == "__main__":
    main()
