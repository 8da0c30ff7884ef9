#!/usr/bin/env python3
"""Prove a mutant of a tie-off in cs_switch equivalent to the original RTL.

Such a row changes the constant that cs_switch gives one input of a unit
instance. Yosys reads the unit at the parameters of every instance that the
row reaches, in both shipped builds, flattens it, propagates constants,
removes what no output reads and asserts that no cell is left that reads the
input. A constant on an input that nothing reads cannot change an output, so
the mutant equals the original. The check fails when any cell reads it.

    python3 formal/mutants/tieoff.py ROW
"""

import csv
import re
import subprocess
import sys
import tempfile
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
INCLUDE = REPO / "rtl" / "include"

# NUM_SLOTS of the full and the four-slot build
BUILDS = (8, 4)


def constant(name):
    text = (INCLUDE / "cs_params.vh").read_text()
    return int(re.search(rf"localparam integer {name} = (\d+);", text).group(1))


def checks(row_id):
    """Unit, file list, input, the parameter sets of the instances the row
    reaches, and whether the unit is flattened because the input passes into
    a submodule. Unflattened, a submodule that takes the input counts as a
    reader."""
    first_slot = constant("CS_PORT_DS0")
    if row_id == 119:
        # every egress but the management port's
        return ("cs_egr", "rtl/egr/egr.f", "cfg_egr_ready",
                [{"NUM_SLOTS": slots, "PORT": port} for slots in BUILDS for port in range(slots + 2)], False)
    if row_id == 121:
        # the management port's ingress, PORT = NUM_SLOTS + 2
        return ("cs_ing", "rtl/ing/ing.f", "cred_ing_lim_valid",
                [{"NUM_SLOTS": slots, "PORT": slots + 2} for slots in BUILDS], True)
    if row_id == 124:
        # the data link layer of every slot, all at the same parameters
        assert first_slot == 2
        return ("cs_dll", "rtl/dll/dll.f", "fo_dll_resume",
                [{"W": constant("CS_DS_DW"), "IS_UP": 0, "RB_DW": constant("CS_RPLY_DS_DW")}], False)
    sys.exit(f"tieoff: row {row_id} is not a tie-off row")


def read_row(row_id):
    with open(TABLE, newline="") as handle:
        for row in csv.DictReader(handle, delimiter="\t"):
            if row["id"] == str(row_id):
                return row
    sys.exit(f"tieoff: row {row_id} is not in the mutant table")


def sources(filelist):
    files = []
    for line in (REPO / filelist).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.startswith("-f "):
            files += sources(line[3:].strip())
        elif line and not line.startswith(("+", "-")):
            files.append(str(REPO / line))
    return files


def unread(module, files, port, parameters, flatten, work):
    overrides = " ".join(f"-G {name}={value}" for name, value in parameters.items())
    script = "\n".join([
        f"read_slang -I {INCLUDE} {overrides} --top {module} {' '.join(files)}",
        f"hierarchy -top {module}",
        "proc",
        "flatten" if flatten else "",
        "opt -full",
        "opt_clean -purge",
        f"select -assert-none w:{port} %co1 c:* %i",
        "",
    ])
    (work / "tieoff.ys").write_text(script)
    result = subprocess.run(["yosys", "-q", "-l", str(work / "tieoff.log"), str(work / "tieoff.ys")],
                            cwd=work, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    return result.returncode == 0


def main():
    row_id = int(sys.argv[1])
    row = read_row(row_id)
    lines = (REPO / row["file"]).read_text().splitlines()
    if row["file"] != "rtl/cs_switch.v" or lines[int(row["line"]) - 1].strip() != row["old"]:
        sys.exit(f"tieoff: line {row['line']} of {row['file']} is not the row's old text")
    module, filelist, port, parameter_sets, flatten = checks(row_id)
    files = sources("rtl/common/common.f") + sources(filelist)
    work = REPO / "build" / "formal" / f"mutant{row_id}"
    work.mkdir(parents=True, exist_ok=True)
    failed = 0
    for parameters in parameter_sets:
        with tempfile.TemporaryDirectory(dir=work) as folder:
            passed = unread(module, files, port, parameters, flatten, Path(folder))
        label = " ".join(f"{name}={value}" for name, value in parameters.items())
        print(f"row {row_id}: {module} {label}: {port} {'unread' if passed else 'READ'}")
        failed += not passed
    print(f"row {row_id}: {'PASS' if not failed else 'FAIL'}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
