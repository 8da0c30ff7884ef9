#!/usr/bin/env python3
"""Merge the Verilator coverage of every test run and check it.

Usage: check.py [--build DIR] [--lines PCT] [--branches PCT]

The per-run files below build/coverage/ are merged with verilator_coverage
into merged.dat, with an annotated copy of the sources beside it. Line and
branch figures are taken over the RTL after the exclusions of
exclusions.txt. A line counts as hit when the innermost block or branch arm
that holds it ran in any instance, and a branch arm counts as hit when it
ran. Only runs on Verilator leave line and branch counts; the report says
how many runs of each kind it counts.

Every source under rtl/ must have points, or be named in the exclusions,
and so must every always block, function and conditional continuous
assignment of a file that has points: a file, generate branch or function
that no measured build compiled has no points and would otherwise drop out
of the figures unseen. A file listed as holding no point must hold none of
these. The cover
bins of the top-level tests are merged by dv/top/cover_merge.py, and every
unhit bin must be listed in the exclusions. The check fails below either figure, on an unmeasured source or
block, on an unlisted bin, or when there is no data to check.
"""
import argparse
import bisect
import fnmatch
import re
import subprocess
import sys
from collections import Counter, defaultdict
from pathlib import Path

import yaml

REPO = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(REPO / "dv"))

from top import cover_merge  # noqa: E402


KINDS = ("file", "empty", "part", "bin")


def read_exclusions(path):
    """Reasons keyed by kind and item."""
    listed = {kind: {} for kind in KINDS}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 2)
        if len(parts) < 3 or parts[0] not in KINDS:
            sys.exit(f"{path.name}:{number}: want '{'|'.join(KINDS)} ITEM REASON'")
        listed[parts[0]][parts[1]] = parts[2]
    return listed


def relative(name):
    path = Path(name)
    try:
        return str(path.resolve().relative_to(REPO))
    except ValueError:
        # a run in a copy of the tree: keep the part from rtl/ or dv/ on
        for anchor in ("rtl", "dv"):
            if anchor in path.parts:
                return str(Path(*path.parts[path.parts.index(anchor):]))
        return name


def read_points(merged):
    """Counts keyed by source point, summed over instances and builds."""
    points = defaultdict(int)
    for line in merged.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        key, count = line[3:].rsplit("' ", 1)
        fields = dict(item.split("\002", 1) for item in key.split("\001")[1:] if "\002" in item)
        if fields.get("t") not in ("line", "branch"):
            continue
        numbers = []
        for span in (fields.get("S") or fields["l"]).split(","):
            first, _, last = span.partition("-")
            numbers += range(int(first), int(last or first) + 1)
        identity = (relative(fields["f"]), int(fields["l"]), fields.get("n", ""), fields["t"],
                    fields.get("o", ""), tuple(numbers))
        points[identity] += int(count)
    return points


def file_figures(points):
    """Lines and branch arms found and hit, per file, and the source lines
    that hold points."""
    spans = defaultdict(list)
    branches = defaultdict(lambda: [0, 0])
    lines = defaultdict(set)
    for (name, _, _, kind, _, numbers), count in points.items():
        spans[name].append((len(numbers), numbers, count > 0))
        lines[name].update(numbers)
        if kind == "branch":
            branches[name][0] += 1
            branches[name][1] += count > 0
    figures = {}
    for name, items in spans.items():
        innermost = {}
        for _, numbers, hit in sorted(items, key=lambda item: -item[0]):
            for number in numbers:
                innermost[number] = hit
        found = len(innermost)
        hit = sum(innermost.values())
        figures[name] = (found, hit, branches[name][0], branches[name][1])
    return figures, lines


# comments and strings are blanked with their line breaks kept
BLANK = re.compile(r"//[^\n]*|/\*.*?\*/|\"(?:\\.|[^\"\\])*\"", re.S)
TOKEN = re.compile(r"\b(begin)\b(?:\s*:\s*(\w+))?|\b(end|endfunction|function|always\w*|assign)\b|;")
FUNCTION = re.compile(r"function\s+(?:automatic\s+)?(?:(?:signed|integer|reg)\s+)?(?:\[[^\]]*\]\s*)?(\w+)")


def conditional(assignment):
    """Whether the right side is a conditional operator at its top level,
    the only one that Verilator gives branch points."""
    depth = 0
    right = False
    for char in assignment:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "=":
            right = True
        elif depth == 0 and right and char == "?":
            return True
    return False


def code_units(path):
    """Every always block, function and conditional continuous assignment of
    a source, as (name, first line, last line); all but a function are named
    by their innermost generate label, else by their first line."""
    text = BLANK.sub(lambda match: re.sub(r"[^\n]", " ", match.group()), path.read_text(errors="replace"))
    starts = [0] + [index + 1 for index, char in enumerate(text) if char == "\n"]
    tokens = []
    for match in TOKEN.finditer(text):
        word = match.group(1) or match.group(3) or ";"
        tokens.append((word, bisect.bisect_right(starts, match.start()), match.group(2), match.start()))

    def closing(index, opener, closer):
        depth = 0
        for word, line, _, _ in tokens[index:]:
            depth += (word == opener) - (word == closer)
            if depth == 0:
                return line
        return tokens[-1][1]

    units = []
    labels = []
    for index, (word, line, label, start) in enumerate(tokens):
        if word == "begin":
            labels.append(label)
        elif word == "end" and labels:
            labels.pop()
        elif word.startswith("always") and index + 1 < len(tokens):
            body = tokens[index + 1]
            last = closing(index + 1, "begin", "end") if body[0] == "begin" else body[1]
            names = [item for item in labels if item]
            units.append((names[-1] if names else str(line), line, last))
        elif word == "assign" and index + 1 < len(tokens) and conditional(text[start:tokens[index + 1][3]]):
            names = [item for item in labels if item]
            units.append((names[-1] if names else str(line), line, tokens[index + 1][1]))
        elif word == "function":
            name = FUNCTION.match(text, start)
            units.append((name.group(1) if name else str(line), line, closing(index, "function", "endfunction")))
    return units


def unmeasured_units(name, lines, excluded):
    """Blocks of a measured source that hold no point, and the exclusions
    that name them."""
    missing, used = [], set()
    for unit, first, last in code_units(REPO / name):
        if any(first <= number <= last for number in lines):
            continue
        key = f"{name}:{unit}"
        if key in excluded:
            used.add(key)
        else:
            missing.append(f"{name}:{unit} (lines {first} to {last})")
    return missing, used


def percent(hit, found):
    return 100.0 * hit / found if found else 100.0


def check_bins(build, listed):
    """Unhit cover bins not listed, and listed bins that are now hit."""
    files = cover_merge.coverage_files([build])
    if not files:
        return None, [], []
    out = build / "coverage_top.yml"
    cover_merge.merge([build], out)
    data = yaml.safe_load(out.read_text()) or {}
    missed = []
    for point, item in sorted(data.items()):
        if isinstance(item, dict) and "bins:_hits" in item:
            missed += [f"{point}/{key}" for key, count in item["bins:_hits"].items() if not count]
    unlisted = [name for name in missed if name not in listed]
    now_hit = [name for name in listed if name not in missed]
    return len(files), unlisted, now_hit


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default=str(REPO / "build"))
    parser.add_argument("--lines", type=float, default=90.0)
    parser.add_argument("--branches", type=float, default=90.0)
    parser.add_argument("--worst", type=int, default=20)
    arguments = parser.parse_args()
    build = Path(arguments.build)
    folder = build / "coverage"
    runs = sorted(path for path in folder.glob("*.dat") if path.name != "merged.dat")
    if not runs:
        print(f"coverage: no coverage data in {folder}; run make test first")
        return 1

    merged = folder / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, runs)], check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", str(folder / "annotated"), str(merged)],
                   check=True, stdout=subprocess.DEVNULL)

    listed = read_exclusions(HERE / "exclusions.txt")
    figures, point_lines = file_figures(read_points(merged))
    counted = {}
    used = set()
    for name, values in figures.items():
        matches = [pattern for pattern in listed["file"] if fnmatch.fnmatch(name, pattern)]
        used.update(matches)
        if not matches and name.startswith("rtl/"):
            counted[name] = values

    # sources and blocks that no measured build compiled
    sources = sorted(str(path.relative_to(REPO)) for suffix in ("*.v", "*.vh")
                     for path in (REPO / "rtl").rglob(suffix))
    unmeasured = []
    for name in sources:
        without = [pattern for pattern in listed["empty"] if fnmatch.fnmatch(name, pattern)]
        skipped = [pattern for pattern in listed["file"] if fnmatch.fnmatch(name, pattern)]
        used.update(without + skipped)
        if name not in figures and not without and not skipped:
            unmeasured.append(name)
    # a source listed as holding no point must have no points and no blocks
    not_empty = sorted(name for name in sources for pattern in listed["empty"]
                       if fnmatch.fnmatch(name, pattern) and (name in figures or code_units(REPO / name)))
    partial = []
    for name in sorted(counted):
        missing, named = unmeasured_units(name, point_lines[name], listed["part"])
        partial += missing
        used.update(named)

    lines_found = sum(v[0] for v in counted.values())
    lines_hit = sum(v[1] for v in counted.values())
    branches_found = sum(v[2] for v in counted.values())
    branches_hit = sum(v[3] for v in counted.values())
    line_pct = percent(lines_hit, lines_found)
    branch_pct = percent(branches_hit, branches_found)

    # a run's file name starts with its build's name, and the builds of
    # dv/top are named top_*
    builds = Counter(path.name.split("-", 1)[0] for path in runs)
    switch_runs = sum(count for name, count in builds.items() if name.startswith("top_"))
    unit_runs = len(runs) - switch_runs
    print(f"coverage of {len(runs)} Verilator runs over {len(counted)} RTL files: "
          f"{unit_runs} of unit testbenches, {switch_runs} of the switch-level testbenches")
    print(f"lines     {lines_hit:6d} / {lines_found:6d}  {line_pct:5.1f}%  (target {arguments.lines:.0f}%)")
    print(f"branches  {branches_hit:6d} / {branches_found:6d}  {branch_pct:5.1f}%  (target {arguments.branches:.0f}%)")
    print()
    print(f"{'file':44s} {'lines':>15s} {'branches':>15s}")
    ranked = sorted(counted.items(),
                    key=lambda item: percent(item[1][1] + item[1][3], item[1][0] + item[1][2]))
    for name, (lf, lh, bf, bh) in ranked[:arguments.worst]:
        print(f"{name:44s} {lh:5d}/{lf:5d} {percent(lh, lf):5.1f}% {bh:5d}/{bf:5d} {percent(bh, bf):5.1f}%")
    for kind in ("file", "empty", "part"):
        for item in listed[kind]:
            if item not in used:
                print(f"note: exclusion {kind} {item} matches nothing")
    for name in unmeasured:
        print(f"coverage: {name} has no points and is not excluded")
    for name in not_empty:
        print(f"coverage: {name} is listed as holding no point but has points or blocks")
    for item in partial:
        print(f"coverage: {item} has no points and is not excluded")

    (folder / "summary.txt").write_text(
        f"lines {lines_hit} {lines_found} {line_pct:.2f}\n"
        f"branches {branches_hit} {branches_found} {branch_pct:.2f}\n"
        f"runs {unit_runs} unit {switch_runs} switch\n"
        f"unmeasured {len(unmeasured) + len(partial)}\n")

    failed = False
    if line_pct < arguments.lines or branch_pct < arguments.branches:
        print("coverage: below target")
        failed = True
    if unmeasured or not_empty or partial:
        print(f"coverage: {len(unmeasured)} sources and {len(partial)} blocks unmeasured, "
              f"{len(not_empty)} listed as holding no point that hold some")
        failed = True

    print()
    files, unlisted, now_hit = check_bins(build, listed["bin"])
    if files is None:
        print("cover points: no coverage_*.yml from a top-level test")
        failed = True
    else:
        print(f"cover points: {files} files merged into coverage_top.yml")
        for name in unlisted:
            print(f"cover points: bin {name} never hit and not listed")
        for name in now_hit:
            print(f"note: listed bin {name} is hit now and can leave the exclusions")
        failed = failed or bool(unlisted)
    print("coverage: FAIL" if failed else "coverage: PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
