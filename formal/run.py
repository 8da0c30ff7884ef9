#!/usr/bin/env python3
"""Run every proof of formal/ and the equivalence of the waived mutants.

Usage: run.py [--jobs N] [--mutants "ROW ..."] [NAME ...]

Each formal/<unit>/<name>.sby runs in build/formal/<name>/. A proof passes
only when SymbiYosys reports PASS; a bounded run states its depth, and an
undecided or failed run fails the target. The results of the run, one line
a proof, go to build/formal/results.txt.
"""
import argparse
import os
import re
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
HERE = Path(__file__).resolve().parent
BUILD = REPO / "build" / "formal"
TIEOFF_ROWS = ("119", "121", "124")


def settings(sby):
    text = sby.read_text()
    mode = re.search(r"^mode\s+(\w+)", text, re.MULTILINE).group(1)
    depth = re.search(r"^depth\s+(\d+)", text, re.MULTILINE)
    engine = re.search(r"^\[engines\]\s*\n(.+)$", text, re.MULTILINE).group(1).strip()
    return mode, int(depth.group(1)) if depth else None, engine


def prove(sby, timeout):
    work = BUILD / sby.stem
    start = time.monotonic()
    # sby runs in a process group of its own, so that a time-out also ends
    # the solvers it started
    process = subprocess.Popen(["sby", "-f", "-d", str(work), str(sby)], cwd=sby.parent,
                               stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT,
                               start_new_session=True)
    try:
        process.wait(timeout=timeout)
        status_file = work / "status"
        status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        status = "TIMEOUT"
    return status, time.monotonic() - start


def equivalence(row, timeout):
    start = time.monotonic()
    # a tie-off of the top level is proved on the unit that it feeds
    script = "tieoff.py" if row in TIEOFF_ROWS else "equiv.py"
    try:
        extra = [] if row in TIEOFF_ROWS else ["--timeout", str(timeout)]
        result = subprocess.run([sys.executable, str(HERE / "mutants" / script), str(row), *extra],
                                timeout=timeout, stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
        status = "PASS" if result.returncode == 0 else "FAIL"
    except subprocess.TimeoutExpired:
        status = "TIMEOUT"
    return status, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("names", nargs="*")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--mutants", default="")
    parser.add_argument("--timeout", type=int, default=1200)
    arguments = parser.parse_args()

    proofs = sorted(HERE.glob("*/*.sby"))
    if arguments.names:
        proofs = [sby for sby in proofs if sby.stem in arguments.names]
    if not proofs:
        print("formal: no proof found")
        return 1
    BUILD.mkdir(parents=True, exist_ok=True)
    results = BUILD / "results.txt"
    results.unlink(missing_ok=True)

    jobs = []
    with ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        for sby in proofs:
            mode, depth, engine = settings(sby)
            if mode != "prove":
                kind = f"bounded, depth {depth}"
            elif engine.startswith("abc"):
                kind = "unbounded (pdr)"
            else:
                kind = f"unbounded (induction, {depth})"
            jobs.append((sby.stem, kind, pool.submit(prove, sby, arguments.timeout)))
        for row in arguments.mutants.split():
            jobs.append((f"mutant {row}", "equivalence",
                         pool.submit(equivalence, row, arguments.timeout)))

    failed = False
    lines = []
    print(f"{'proof':24s} {'kind':26s} {'result':8s} {'time':>7s}")
    for name, kind, future in jobs:
        status, seconds = future.result()
        print(f"{name:24s} {kind:26s} {status:8s} {seconds:6.0f}s")
        lines.append(f"{name}\t{status}\t{seconds:.0f}\n")
        failed = failed or status != "PASS"

    # the mutant runner reads the equivalence results back from this file
    results.write_text("".join(lines))
    print("formal: FAIL" if failed else "formal: PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
