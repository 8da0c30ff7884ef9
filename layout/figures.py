#!/usr/bin/env python3
"""Print the figures of the layout runs as a table.

usage: figures.py [BUILD_DIR] [RUN...]

BUILD_DIR is the folder that holds pnr/<run>/ and gate/ (build by default). A
run whose reports are missing or do not parse is printed as such, never as a
figure. A run without a verdict gives the last step its flow began.
"""

import re
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
COLUMNS = ["run", "RTL", "cells", "macros", "area um2", "util", "setup WC", "hold WC",
           "setup BC", "hold BC", "recovery", "removal", "clears", "router", "equivalence", "min", "peak GB", "result",
           "reset from X"]


def runs_of_units():
    names = []
    for line in (REPO / "layout" / "units.txt").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            names.append(line.split()[0])
    return names


def read(path):
    return path.read_text() if path.is_file() else None


def reset_from_unknown(build, run):
    results = read(build / "gate" / f"reset_{run}" / "results.xml")
    if results is None:
        return "not run"
    if "<testcase" not in results:
        return "no result"
    return "fail" if re.search(r"<failure|<error", results) else "pass"


def stage_reached(logs):
    steps = sorted(path.name.split(".")[0] for path in logs.glob("[0-9]_*.log"))
    return f"stopped in {steps[-1]}" if steps else "not run"


def figures(build, run):
    row = dict.fromkeys(COLUMNS, "-")
    row["run"] = run
    out = build / "pnr" / run
    logs = out / "flow" / "logs" / "asap7" / run / "base"
    row["reset from X"] = reset_from_unknown(build, run)
    result = read(out / "result.txt")
    if result is None:
        row["result"] = stage_reached(logs)
        return row
    verdict = result.splitlines()[0]
    commit = re.search(r"^commit (\S+)", result, re.M)
    row["RTL"] = commit.group(1) if commit else "?"
    row["result"] = "pass" if verdict.startswith("ok") else "fail"
    values = dict(line.split(" ", 1) for line in result.splitlines()[1:] if " " in line)
    row["equivalence"] = values.get("equivalence", "-")
    seconds = [values.get("synthesis_s"), values.get("equivalence_s")]
    peaks = [values.get("synthesis_mb"), values.get("equivalence_mb")]

    reports = out / "flow" / "reports" / "asap7" / run / "base"
    drc = read(reports / "5_route_drc.rpt")
    row["router"] = str(drc.count("violation type")) if drc is not None else (
        "0" if (reports / "5_route_drc.rpt").exists() else "-")

    signoff = read(out / "signoff.txt")
    if signoff:
        for corner in ("WC", "BC"):
            for kind in ("setup", "hold"):
                found = re.search(rf"^{kind}_slack {corner} (\S+)", signoff, re.M)
                row[f"{kind} {corner}"] = found.group(1) if found else "?"
        for kind in ("recovery", "removal"):
            found = re.findall(rf"^{kind}_slack \S+ (\S+)", signoff, re.M)
            slacks = [float(value) for value in found if value != "none"]
            row[kind] = f"{min(slacks):.2f}" if found and len(slacks) == len(found) else "none"
        checked = re.search(r"^checked_resets (\d+)", signoff, re.M)
        row["clears"] = f"{int(checked.group(1)):,}" if checked else "?"
        unrouted = re.search(r"^unrouted_nets (\d+)", signoff, re.M)
        if unrouted and unrouted.group(1) != "0":
            row["result"] += f", {unrouted.group(1)} unrouted"

    usage = read(logs / "6_report.log")
    if usage:
        area = re.findall(r"Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization", usage)
        if area:
            row["area um2"] = f"{float(area[-1][0]):,.0f}"
            row["util"] = f"{float(area[-1][1]):.0f}%"
        counts = dict(re.findall(r"^\s+([A-Za-z][A-Za-z -]+?)\s+(\d+)\s+[0-9.]+\s*$", usage, re.M))
        if "Total" in counts:
            physical = sum(int(counts.get(name, 0)) for name in ("Fill cell", "Tap cell", "Macro"))
            row["cells"] = f"{int(counts['Total']) - physical:,}"
            row["macros"] = counts.get("Macro", "0")

    # run time and peak memory of synthesis, layout and equivalence check
    flow = read(out / "flow.log")
    total = re.search(r"^Total\s+(\d+)\s+\d+\s*$", flow or "", re.M)
    seconds.append(total.group(1) if total else None)
    peaks += re.findall(r"^\d_\d_\w+\s+\d+\s+(\d+)\s", flow or "", re.M)
    if all(value not in (None, "unknown") for value in seconds):
        row["min"] = f"{sum(float(value) for value in seconds) / 60:.1f}"
    peaks = [float(value) for value in peaks if value not in (None, "unknown")]
    if peaks:
        row["peak GB"] = f"{max(peaks) / 1024:.1f}"
    return row


def main(argv):
    build = Path(argv[0]) if argv and Path(argv[0]).is_dir() else REPO / "build"
    names = [name for name in argv if not Path(name).is_dir()] or runs_of_units()
    rows = [figures(build, name) for name in names]
    widths = [max(len(column), *(len(row[column]) for row in rows)) for column in COLUMNS]
    print("  ".join(column.ljust(width) for column, width in zip(COLUMNS, widths)))
    for row in rows:
        print("  ".join(row[column].ljust(width) for column, width in zip(COLUMNS, widths)))


if __name__ == "__main__":
    main(sys.argv[1:])
