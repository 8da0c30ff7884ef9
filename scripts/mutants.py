#!/usr/bin/env python3
"""One-line RTL faults, drawn once and run against the test that catches each.

usage: mutants.py draw --units "U ..."   top up each unit's share of rows
       mutants.py prune                  drop rows whose line is gone
       mutants.py run --all | --units "U ..." | --rows "ID ..."
                      [--simulator team|verilator] [--jobs N]
                      [--proved "ID ..."] [--timeout SECONDS]

The table is dv/mutants/mutants.tsv. Every row is a deliberate test bug,
applied to a copy of the tree and never to the product. Lines are drawn with
shuf from a random source made from the seed in the row's draw column, half
from control lines, and most of a unit's rows from its focus lines (FOCUS).
Each line's fault is chosen from OPERATORS. A row leaves the table only when
its mutant does not build or its line is gone; a later draw only adds rows.

run copies the tree below build/mutants/<id>/ for each row, applies the row
and runs the row's test there with pytest, on as many rows at a time as
--jobs gives (one per core by default). --simulator sets CS_SIM for the
pytest run, so the cocotb runner takes the team simulator, which compiles
and runs a unit testbench in seconds, or Verilator. A row is killed only when
a cocotb test fails (an assertion, a scoreboard, a bound checker or the
cycle watchdog). A build error, a test that does not run or is skipped, a
line that is gone and a row that outlasts --timeout are failures of the run,
never kills. The rows given with --proved are not run: each counts as proved
when the last make formal left a passing result for it in
build/formal/results.txt, newer than the table and the RTL, and fails
otherwise. A surviving row with a waiver counts as waived, and so does a
row whose waiver opens with "Not run in the team simulator:" (NOT_RUN), which
is not run there because its test never ends. The run prints a
line per row and then the counts, writes both to build/mutants.txt, and
fails on any row that is neither killed, proved nor waived, or on more than
MAX_WAIVED waived rows.
"""

import argparse
import concurrent.futures
import csv
import hashlib
import importlib.util
import math
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
WORK = REPO / "build" / "mutants"
RESULTS = REPO / "build" / "mutants.txt"
FORMAL_RESULTS = REPO / "build" / "formal" / "results.txt"
STATUSES = ["killed", "proved", "waived", "survived", "unproved", "no build", "no run"]

# the opening of a waiver that keeps a row from running in one simulator
NOT_RUN = {"team": "Not run in the team simulator:", "verilator": "Not run in Verilator:"}
MAX_WAIVED = 2
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new",
          "test", "waiver", "draw"]

# rows per unit and how many of them are control lines; the first table
# had 30 rows, the second draw raised every unit to at least six
SHARES = {
    "common": (6, 3), "ort": (10, 5), "cont": (8, 4), "fover": (10, 5),
    "cfg": (6, 3), "apb": (6, 3), "err": (6, 3), "hp": (6, 3),
    "ing": (7, 4), "egr": (9, 5), "credit": (7, 4), "dll": (12, 6),
    "sbuf": (7, 4), "voq": (9, 5), "xbar": (6, 3), "switch": (6, 3),
}

# lines where a fault costs a drawer, matched against "file:text"; two thirds
# of a unit's new rows come from these
FOCUS = {
    "common": r"cs_secded64",
    "ort": r"lk|lock|match|hit|retire|ret_|release",
    "fover": r"cs_fover_(xfer|walk)\.v|wo_|write_off",
    "dll": r"cs_dll_(rply|rxchk|dllprx)\.v|seq|ack|nak|timer",
    "credit": r"cs_credit_link\.v|lim|avail|take",
    "voq": r"ord|roll|rb_|commit|issue|stamp|older",
    "egr": r"cs_egr_tx\.v|cs_egr_ord\.v|null|resend",
    "sbuf": r"secded|sbe|dbe|syn|ecc|corr",
    "cont": r"contain|synth|cont_",
}

# the test a new row of a unit names until a faster one is found
DEFAULT_TEST = {
    "switch": "dv/top/test_top.py::test_slots4[main_path]",
    "common": "dv/unit/common",
}

# fault operators, tried on a line in a seeded order
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("bitand-to-bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor-to-bitand", r"(?<=\s)\|(?=\s)", "&"),
    ("lt-to-le", r"(?<=\s)<(?=\s)", "<="),
    ("gt-to-ge", r"(?<=\s)>(?=\s)", ">="),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|req|gnt|grant|commit|"
                     r"rollback|last|done|busy|full|empty)\b|_valid|_ready|"
                     r"_q\s*<=|_state")
SKIP = re.compile(r"^\s*(//|`|localparam|parameter|input|output|wire\s*\[|"
                  r"reg\s|module|endmodule|function|end|begin|genvar|"
                  r"assert|cover)")
# the second draw leaves out loop bounds, which only reach past a vector's
# end, system tasks and the simulator's RAM error injection, which only
# report or stand in for a test, and reset branches, whose faults either
# hold the design in reset or vanish in the first cycles
SKIP_LATER = re.compile(r"^\s*for\s*\(|\$[a-z]|sim_inj")
RESET_BRANCH = re.compile(r"\bif\s*\(\s*!\s*\w*(rst|reset)\w*\s*\)")
SKIP_FILES = re.compile(r"rtl/common/cs_ram_")


def filelist(unit):
    if unit == "switch":
        return ["rtl/cs_switch.v"]
    if unit == "common":
        path = REPO / "rtl" / "common" / "common.f"
        return [line.split("//")[0].strip() for line in path.read_text().splitlines()
                if line.split("//")[0].strip().startswith("rtl/common/cs_")]
    path = REPO / "rtl" / unit / f"{unit}.f"
    if not path.exists():
        raise SystemExit(f"mutants: {path.relative_to(REPO)} is missing")
    files = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and line.startswith("rtl/") and not line.startswith("rtl/common"):
            files.append(line)
    return files


# the count of a replication, {(A - B){...}}, only widens or narrows a run
# of zeros or ones that is truncated anyway, so the second draw never mutates it
REPLICATION_COUNT = re.compile(r"\{\s*(\([^{}]*\))\s*\{")


def fault_site(pattern, text, later):
    """The first match of an operator's pattern, outside replication counts
    for the rows of the second draw."""
    counts = [match.span(1) for match in REPLICATION_COUNT.finditer(text)] if later else []
    for match in re.finditer(pattern, text):
        if not any(start <= match.start() < end for start, end in counts):
            return match
    return None


def line_text(pick):
    name, number = pick.rsplit(":", 1)
    return (REPO / name).read_text().splitlines()[int(number) - 1]


def candidates(unit):
    result = {"control": [], "data": []}
    for name in filelist(unit):
        if SKIP_FILES.match(name):
            continue
        reset_indent = None
        for number, text in enumerate((REPO / name).read_text().splitlines(), 1):
            indent = len(text) - len(text.lstrip())
            if reset_indent is not None and text.strip() and indent <= reset_indent:
                reset_indent = None
            if RESET_BRANCH.search(text):
                reset_indent = indent
                continue
            if reset_indent is not None:
                continue
            if SKIP.match(text) or SKIP_LATER.search(text) or not text.strip():
                continue
            if not any(fault_site(pattern, text, True) for _, pattern, _ in OPERATORS):
                continue
            kind = "control" if CONTROL.search(text) else "data"
            result[kind].append(f"{name}:{number}")
    return result


def random_source(seed):
    handle = tempfile.NamedTemporaryFile(delete=False)
    block = seed.encode()
    for _ in range(4096):
        block = hashlib.sha256(block).digest()
        handle.write(block)
    handle.close()
    return handle.name


def shuf(lines, count, seed):
    if not lines or count == 0:
        return []
    source = random_source(seed)
    proc = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                          input="\n".join(lines) + "\n", capture_output=True,
                          text=True, check=True)
    Path(source).unlink()
    return proc.stdout.split()


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t",
                                lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def line_present(row):
    path = REPO / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines()
    index = int(row["line"]) - 1
    return index < len(lines) and lines[index].strip() == row["old"]


def prune():
    rows = read_table()
    kept = [row for row in rows if line_present(row)]
    for row in rows:
        if row not in kept:
            print(f"mutants: row {row['id']} leaves the table, its line is gone")
    write_table(kept)


def draw(units):
    rows = read_table()
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    taken = {(row["file"], row["line"]) for row in rows}
    for unit in units:
        if unit not in SHARES:
            continue
        share, control = SHARES[unit]
        mine = [row for row in rows if row["unit"] == unit]
        control_need = max(0, control - sum(row["kind"] == "control" for row in mine))
        data_need = max(0, share - len(mine) - control_need)
        if control_need + data_need == 0:
            continue
        pool = candidates(unit)
        draw_round = len(mine)
        picks = []
        for kind in ("control", "data"):
            free = [pick for pick in pool[kind] if tuple(pick.rsplit(":", 1)) not in taken]
            # a unit short of control lines takes data lines in their place
            need = (min(control_need, len(free)) if kind == "control"
                    else control_need + data_need - len(picks))
            focus = FOCUS.get(unit)
            if focus:
                hot = [pick for pick in free if re.search(focus, f"{pick}:{line_text(pick)}")]
                cold = [pick for pick in free if pick not in hot]
                hot_need = min(len(hot), math.ceil(need * 2 / 3))
                groups = [(hot, hot_need, f"focus-{kind}-{unit}-{draw_round}"),
                          (cold, need - hot_need, f"{kind}-{unit}-{draw_round}")]
            else:
                groups = [(free, need, f"{kind}-{unit}-{draw_round}")]
            for group, count, seed in groups:
                for pick in shuf(group, count, seed):
                    picks.append((pick, kind, seed))
                    taken.add(tuple(pick.rsplit(":", 1)))
        rng = random.Random(f"operators-{unit}-{draw_round}")
        for pick, kind, seed in picks:
            name, number = pick.rsplit(":", 1)
            text = line_text(pick)
            usable = [op for op in OPERATORS if fault_site(op[1], text, True)]
            label, pattern, replacement = rng.choice(usable)
            match = fault_site(pattern, text, True)
            new = text[:match.start()] + replacement + text[match.end():]
            rows.append({"id": str(next_id), "unit": unit, "file": name,
                         "line": number, "kind": kind, "operator": label,
                         "old": text.strip(), "new": new.strip(),
                         "test": DEFAULT_TEST.get(unit, f"dv/unit/{unit}"),
                         "waiver": "", "draw": seed})
            next_id += 1
    write_table(rows)
    print(f"mutants: {len(rows)} rows in {TABLE.relative_to(REPO)}")


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    ignore = shutil.ignore_patterns("build", ".git", "__pycache__", "*.pyc")
    shutil.copytree(REPO, target, ignore=ignore)


# rows whose pytest runs now, ended with the run if it is stopped
RUNNING = set()


def pytest_run(command, cwd, env, timeout):
    """Run pytest in a process group of its own, so that a time-out also ends
    the simulator it started. Returns the exit code (None on a time-out) and
    the output."""
    process = subprocess.Popen(command, cwd=cwd, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    RUNNING.add(process)
    try:
        output, _ = process.communicate(timeout=timeout)
        return process.returncode, output
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        return None, output
    finally:
        RUNNING.discard(process)


def stop_running(*_):
    for process in list(RUNNING):
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    os._exit(1)


# a cocotb test that failed (an assertion of the test, a scoreboard, a bound
# checker or the cycle watchdog), from the runner's message or cocotb's
# closing summary, which Verilator's run leaves when it stops on a failure;
# any other failure of the pytest run is no kill
COCOTB_FAILED = re.compile(r": failed \[|\*\* TESTS=\d+ PASS=\d+ FAIL=[1-9]")


def run_one(row, simulator, timeout, build_jobs):
    """Apply a row to a copy of the tree and run its test there. Returns the
    status, a detail and the seconds taken."""
    start = time.monotonic()
    target = WORK / row["id"]
    copy_tree(target)
    path = target / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        shutil.rmtree(target, ignore_errors=True)
        return "no run", "line gone", time.monotonic() - start
    # a waived row whose test never ends in this simulator is not run; its
    # waiver gives the reason, and its line must still be there
    if row["waiver"].startswith(NOT_RUN[simulator]):
        shutil.rmtree(target, ignore_errors=True)
        return "waived", "not run, see its waiver", time.monotonic() - start
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))

    # a row may name a test of the long regression, which CI would skip
    env = dict(os.environ, CS_SIM=simulator, CS_COVERAGE="0", CS_LONG="1")
    env.setdefault("CS_BUILD_JOBS", str(build_jobs))
    command = [sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider",
               *row["test"].split()]
    returncode, output = pytest_run(command, target, env, timeout)
    shutil.rmtree(target, ignore_errors=True)
    (WORK / f"{row['id']}.log").write_text(output)
    seconds = time.monotonic() - start

    failed = re.findall(r"^FAILED (\S+)", output, re.MULTILINE)
    detail = failed[0] if failed else ""
    if returncode is None:
        return "no run", f"time-out after {timeout} s", seconds
    if returncode == 0 and not re.search(r"\b[1-9]\d* passed", output):
        return "no run", "no test ran", seconds
    if returncode == 0:
        return ("waived" if row["waiver"] else "survived"), detail, seconds
    if returncode == 1 and COCOTB_FAILED.search(output):
        return "killed", detail, seconds
    if re.search(r"CalledProcessError|cannot elaborate|^%Error", output, re.MULTILINE):
        return "no build", detail, seconds
    tail = [line for line in output.splitlines() if line.strip()][-1:] or ["no output"]
    return "no run", detail or tail[0][:120], seconds


def formal_results():
    """Rows that make formal proved, read from its results file; a file older
    than the table or the RTL is out of date and proves nothing."""
    if not FORMAL_RESULTS.exists():
        return {}, f"{FORMAL_RESULTS.relative_to(REPO)} is missing"
    written = FORMAL_RESULTS.stat().st_mtime
    newest = max(path.stat().st_mtime for path in
                 [TABLE, *REPO.glob("rtl/**/*.v"), *REPO.glob("rtl/**/*.vh")])
    if newest > written:
        return {}, f"{FORMAL_RESULTS.relative_to(REPO)} is older than the table or the RTL"
    results = {}
    for line in FORMAL_RESULTS.read_text().splitlines():
        match = re.match(r"mutant (\d+)\t(\S+)", line)
        if match:
            results[match.group(1)] = match.group(2)
    return results, ""


def simulator_missing(simulator):
    if simulator != "team":
        return shutil.which("verilator") is None
    spec = importlib.util.spec_from_file_location("team_sim", REPO / "tools" / "team_sim.py")
    hook = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(hook)
    return not hook.available()


def run(rows, jobs, simulator, proved, timeout):
    if not rows:
        print("mutants: no row to run")
        return 1
    if simulator_missing(simulator):
        print(f"mutants: the {simulator} simulator is not installed")
        return 1
    results_by_row = {}
    to_run = [row for row in rows if row["id"] not in proved]
    if len(to_run) < len(rows):
        passes, problem = formal_results()
        for row in rows:
            if row["id"] in proved:
                status = passes.get(row["id"])
                detail = problem or ("no result" if status is None else f"formal {status}")
                results_by_row[row["id"]] = ("proved" if status == "PASS" else "unproved",
                                             detail, 0.0)
                print(row_line(row, *results_by_row[row["id"]]), flush=True)

    RESULTS.parent.mkdir(parents=True, exist_ok=True)
    build_jobs = max(1, len(os.sched_getaffinity(0)) // max(1, jobs))
    signal.signal(signal.SIGTERM, stop_running)
    signal.signal(signal.SIGINT, stop_running)
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_one, row, simulator, timeout, build_jobs): row
                   for row in to_run}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            results_by_row[row["id"]] = future.result()
            print(row_line(row, *results_by_row[row["id"]]), flush=True)
    wall = time.monotonic() - start

    counts = {status: 0 for status in STATUSES}
    with RESULTS.open("w") as log:
        for row in sorted(rows, key=lambda row: int(row["id"])):
            status, detail, seconds = results_by_row[row["id"]]
            counts[status] += 1
            log.write(row_line(row, status, detail, seconds) + "\n")
        summary = (f"mutants: {len(rows)} rows, "
                   + ", ".join(f"{counts[status]} {status}" for status in STATUSES)
                   + f", {wall:.0f} s on {jobs} jobs with the {simulator} simulator")
        log.write(summary + "\n")
    print(summary)

    failures = sum(counts[status] for status in STATUSES
                   if status not in ("killed", "proved", "waived"))
    if counts["waived"] > MAX_WAIVED:
        print(f"mutants: FAIL, {counts['waived']} rows waived, at most {MAX_WAIVED} may be")
        return 1
    if failures:
        print(f"mutants: FAIL, {failures} rows neither killed, proved nor waived")
        return 1
    print("mutants: PASS")
    return 0


def row_line(row, status, detail, seconds):
    line = (f"{row['id']:>3} {row['unit']:<7} {status:<9} {seconds:5.0f} s  "
            f"{row['file']}:{row['line']}")
    if detail:
        line += f"  [{detail}]"
    return line


def select(args):
    table = read_table()
    ids = args.rows.split()
    if ids:
        rows = [row for row in table if row["id"] in ids]
        missing = sorted(set(ids) - {row["id"] for row in rows}, key=int)
        if missing:
            raise SystemExit(f"mutants: rows {' '.join(missing)} are not in the table")
        rows.sort(key=lambda row: ids.index(row["id"]))
        return rows
    if args.all:
        # top-level rows take longest, so they start first
        return sorted(table, key=lambda row: (not row["test"].startswith("dv/top"), int(row["id"])))
    units = [unit for unit in args.units.split() if unit in SHARES]
    return [row for row in table if row["unit"] in units]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["draw", "run", "prune"])
    parser.add_argument("--units", default="")
    parser.add_argument("--rows", default="", help="row ids, instead of whole units")
    parser.add_argument("--all", action="store_true", help="every row of the table")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--simulator", choices=["team", "verilator"],
                        default=os.environ.get("CS_SIM") or "verilator")
    parser.add_argument("--proved", default="",
                        help="rows that count as proved when make formal passed them")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds a row may take")
    args = parser.parse_args()
    if args.action == "prune":
        prune()
        return 0
    if args.action == "draw":
        draw([unit for unit in args.units.split() if unit in SHARES])
        return 0
    return run(select(args), args.jobs, args.simulator, set(args.proved.split()), args.timeout)


if __name__ == "__main__":
    sys.exit(main())
