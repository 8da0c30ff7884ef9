"""Build and run one cocotb testbench on Verilator or the team simulator.

Every unit and top-level pytest file calls run_cocotb(); it builds into
build/<name>/ below the repository root and fails the pytest case when a
cocotb test fails or the simulator exits abnormally. A build is made once:
concurrent pytest workers wait on a lock, and a stamp of the sources and
options lets later cases reuse the simulator.

CS_SIM=team (or the simulator argument) runs the testbench in the team
simulator instead, whose commands stand in tools/team_sim.py. It compiles
with every run, so it keeps no build, and it measures no line coverage.

With CS_COVERAGE=1 in the environment (``make test`` sets it) every
simulator is built with Verilator's line coverage, which also counts each
arm of an if and case, and each run writes its counts below build/coverage/,
where ``make coverage`` merges them.
"""

import fcntl
import hashlib
import importlib.util
import os
import re
import resource
import shutil
import subprocess
import sys
import tempfile
import xml.etree.ElementTree as ElementTree
import zlib
from pathlib import Path

from cocotb_tools.runner import Verilator

REPO = Path(__file__).resolve().parents[2]
RTL_INCLUDE = REPO / "rtl" / "include"
COVERAGE_DIR = REPO / "build" / "coverage"


SIMULATORS = ("verilator", "team")


def coverage_on():
    return os.environ.get("CS_COVERAGE", "0") == "1"


def simulator_choice(simulator=None):
    """The simulator named by the caller, else by CS_SIM, else Verilator."""
    choice = simulator or os.environ.get("CS_SIM", "").strip() or "verilator"
    assert choice in SIMULATORS, f"unknown simulator {choice!r}, give one of {SIMULATORS}"
    return choice


def top_simulator():
    """Simulator of the switch-level testbenches: the team simulator, or the
    one that CS_TOP_SIM names."""
    return simulator_choice(os.environ.get("CS_TOP_SIM", "").strip() or "team")


def team_simulator():
    """The hook that holds the team simulator's commands."""
    spec = importlib.util.spec_from_file_location("team_sim", REPO / "tools" / "team_sim.py")
    hook = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(hook)
    assert hook.available(), "the team simulator is not installed"
    return hook


def _coverage_file(name, test_module, testcase, seed, run_dir):
    """A file name of its own for every run, so parallel runs never share one."""
    case = os.environ.get("PYTEST_CURRENT_TEST", "").split(" ")[0]
    key = "|".join(str(part) for part in (case, name, test_module, testcase, seed, run_dir))
    label = re.sub(r"[^A-Za-z0-9_.-]+", "_", f"{name}-{testcase or test_module}")[:80]
    digest = hashlib.sha256(key.encode()).hexdigest()[:12]
    return COVERAGE_DIR / f"{label}-{digest}.dat"


def read_filelist(path):
    """Return the source files of a .f list, paths relative to the repository."""
    sources = []
    for line in Path(REPO / path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.startswith("-f "):
            for source in read_filelist(line[3:].strip()):
                if source not in sources:
                    sources.append(source)
        elif line and not line.startswith("+") and not line.startswith("-"):
            if REPO / line not in sources:
                sources.append(REPO / line)
    return sources


class PortsOnlyVerilator(Verilator):
    """Verilator runner that compiles the C++ on every core and, for large
    toplevels, makes only the toplevel's own signals and the signals marked
    public in the sources visible to cocotb, so Verilator can optimize the
    rest."""

    public_all = True
    jobs = len(os.sched_getaffinity(0))
    make_vars = ()

    def _build_command(self):
        commands = super()._build_command()
        verilate, make = commands[0], commands[1]
        if not self.public_all:
            control = Path(self.build_dir) / "public_top.vlt"
            control.parent.mkdir(parents=True, exist_ok=True)
            control.write_text("`verilator_config\n"
                               f'public_flat_rw -module "{self.hdl_toplevel}" -var "*"\n')
            verilate = [arg for arg in verilate if arg != "--public-flat-rw"]
            verilate.insert(-len(self._sources + self._verilog_sources), str(control))
        if "-j" in make:
            index = make.index("-j")
            make[index:index + 2] = [f"-j{self.jobs}"]
        make.extend(self.make_vars)
        return [verilate, make]


def _failures(results_xml):
    tree = ElementTree.parse(results_xml)
    failed = []
    total = 0
    for case in tree.iter("testcase"):
        total += 1
        if case.find("failure") is not None or case.find("error") is not None:
            failed.append(case.get("name"))
    return total, failed


def random_state_seed(key):
    """Seed of the simulator's random initial state for the run named `key`.

    Every run gets its own fixed seed, a checksum of its name, and
    CS_RAND_SEED replaces it for all runs so that a failing state can be
    replayed. The checksum is kept nonzero because the simulator picks a
    seed from the clock when given zero.
    """
    override = os.environ.get("CS_RAND_SEED", "").strip()
    if override:
        return int(override)
    return zlib.crc32(key.encode()) % 0x7FFFFFFF + 1


def _stamp(sources, options):
    """Digest of everything a build depends on."""
    digest = hashlib.sha256(repr(options).encode())
    digest.update(os.environ.get("MAKEFLAGS", "").encode())
    for path in list(sources) + sorted(RTL_INCLUDE.glob("*.vh")):
        digest.update(str(path).encode())
        digest.update(Path(path).read_bytes())
    return digest.hexdigest()


def build_cocotb(name, toplevel, sources, parameters=None, defines=None,
                 extra_args=None, waves=False, public_all=True, make_vars=(), simulator=None):
    """Build `toplevel` into build/<name>/ unless an identical build exists.

    Returns the runner, ready for test(). The lock serializes pytest workers
    that need the same simulator, and the stamp is written only after a
    build succeeded. The team simulator builds with every run, so here it
    only elaborates the design and returns None.
    """
    build_dir = REPO / "build" / name
    if simulator_choice(simulator) == "team":
        _check_team(name, toplevel, sources, parameters, defines)
        return None
    if shutil.which("ccache"):
        # paths are rewritten relative to the tree, so copies of the tree made
        # for mutants share the compiled objects
        os.environ.setdefault("OBJCACHE", "ccache")
        os.environ.setdefault("CCACHE_DIR", str(Path(tempfile.gettempdir()) / "cistern-ccache"))
        os.environ["CCACHE_BASEDIR"] = str(REPO)
        os.environ["CCACHE_NOHASHDIR"] = "1"
    runner = PortsOnlyVerilator()
    runner.public_all = public_all
    runner.jobs = int(os.environ.get("CS_BUILD_JOBS", len(os.sched_getaffinity(0))))
    runner.make_vars = tuple(make_vars)
    build_args = [
        "--assert",
        "-Wno-fatal",
        "-Wno-WIDTHTRUNC",
        "-Wno-WIDTHEXPAND",
        "-Wno-UNUSEDSIGNAL",
        "-Wno-UNUSEDPARAM",
        "--x-assign", "unique",
        "--x-initial", "unique",
        "-O2",
    ]
    if coverage_on():
        build_args.append("--coverage-line")
    if extra_args:
        build_args.extend(extra_args)
    sources = [str(s) for s in sources]
    stamp = _stamp(sources, (toplevel, parameters, defines, build_args, waves, public_all,
                             runner.make_vars))
    stamp_file = build_dir / "build.stamp"
    build_dir.mkdir(parents=True, exist_ok=True)
    with open(build_dir.parent / f"{name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        built = (stamp_file.exists() and stamp_file.read_text() == stamp
                 and (build_dir / toplevel).exists())
        if not built:
            stamp_file.unlink(missing_ok=True)
            runner.build(
                sources=sources,
                includes=[str(RTL_INCLUDE)],
                defines=defines or {},
                parameters=parameters or {},
                build_args=build_args,
                hdl_toplevel=toplevel,
                build_dir=str(build_dir),
                timescale=("1ns", "1ps"),
                waves=waves,
            )
            stamp_file.write_text(stamp)
        else:
            # test() needs what build() would have recorded
            runner.build_dir = build_dir
            runner.parameters = dict(parameters or {})
            runner._set_sources(sources)
            runner._set_verilog_sources([])
            runner._set_vhdl_sources([])
    return runner


def run_cocotb(name, toplevel, sources, test_module, parameters=None,
               defines=None, testcase=None, seed=1, extra_args=None,
               test_dir=None, extra_env=None, waves=False, public_all=True,
               make_vars=(), run_dir=None, simulator=None):
    """Build `toplevel` from `sources` and run the cocotb module `test_module`.

    `name` names the build folder. `test_dir` is the folder holding the
    cocotb module (defaults to the caller's folder via PYTHONPATH). With
    `public_all` false only the toplevel's signals and the probes marked
    public in the sources are visible to the test. `run_dir` names a folder
    below the build folder for this run's results, so several pytest cases
    can share one simulator at once. `simulator` is "verilator" or "team"
    (see simulator_choice); `extra_args`, `public_all` and `make_vars` apply
    to Verilator only.
    """
    build_dir = REPO / "build" / name
    if simulator_choice(simulator) == "team":
        _run_team(name, toplevel, sources, test_module, parameters, defines, testcase, seed,
                  test_dir, extra_env, waves, run_dir)
        return
    runner = build_cocotb(name, toplevel, sources, parameters=parameters, defines=defines,
                          extra_args=extra_args, waves=waves, public_all=public_all,
                          make_vars=make_vars)
    env = {"PYTHONPATH": os.pathsep.join(
        [str(REPO / "dv"), str(test_dir or Path.cwd())]
        + [p for p in os.environ.get("PYTHONPATH", "").split(os.pathsep) if p])}
    if extra_env:
        env.update(extra_env)
    rand_seed = random_state_seed(f"{name}/{run_dir or ''}/{testcase or test_module}/{seed}")
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{rand_seed}"]
    if coverage_on():
        COVERAGE_DIR.mkdir(parents=True, exist_ok=True)
        data = _coverage_file(name, test_module, testcase, seed, run_dir)
        data.unlink(missing_ok=True)
        plusargs.append(f"+verilator+coverage+file+{data}")
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        testcase=testcase,
        seed=seed,
        build_dir=str(build_dir),
        test_dir=str(build_dir / run_dir if run_dir else build_dir),
        extra_env=env,
        plusargs=plusargs,
        waves=waves,
    )
    total, failed = _failures(results)
    assert total > 0, f"{name}: no cocotb test ran (CS_RAND_SEED={rand_seed})"
    assert not failed, f"{name}: failed {failed} (CS_RAND_SEED={rand_seed})"


def _pythonpath(test_dir):
    # the same module path as the Verilator runner gives its simulator
    paths = [str(REPO / "dv"), str(test_dir or Path.cwd())]
    paths += [p for p in os.environ.get("PYTHONPATH", "").split(os.pathsep) if p]
    paths += [p for p in sys.path if p]
    return os.pathsep.join(dict.fromkeys(paths))


def _test_filter(testcase):
    # the filter that cocotb's own runner makes of a testcase name or list
    names = testcase.split(",") if isinstance(testcase, str) else list(testcase)
    names = [item.strip() for item in names if item.strip()]
    return r"\.(" + "|".join(rf".*{re.escape(item)}" for item in names) + ")$"


def _current_case():
    case = os.environ.get("PYTEST_CURRENT_TEST", "")
    case = case.rsplit(":", 1)[-1].split(" ", 1)[0] if case else "run"
    return re.sub(r"[^A-Za-z0-9_.\[\]-]+", "_", case)


def _check_team(name, toplevel, sources, parameters, defines):
    hook = team_simulator()
    build_dir = REPO / "build" / name
    build_dir.mkdir(parents=True, exist_ok=True)
    command = hook.check_command(toplevel, [str(s) for s in sources], includes=[RTL_INCLUDE],
                                 defines=defines or {}, parameters=parameters or {})
    log = build_dir / "check.log"
    completed = subprocess.run(command, cwd=build_dir, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, env={**os.environ, **hook.environment()})
    log.write_text(completed.stdout)
    sys.stdout.write(completed.stdout)
    assert completed.returncode == 0, f"{name}: the team simulator cannot elaborate the design, see {log}"


def _run_team(name, toplevel, sources, test_module, parameters, defines, testcase, seed,
              test_dir, extra_env, waves, run_dir):
    hook = team_simulator()
    work = REPO / "build" / name / (run_dir or "")
    work.mkdir(parents=True, exist_ok=True)
    case = _current_case()
    results = work / f"{case}.result.xml"
    log = work / f"{case}.log"
    results.unlink(missing_ok=True)

    rand_seed = random_state_seed(f"{name}/{run_dir or ''}/{testcase or test_module}/{seed}")
    env = dict(os.environ)
    env.update(extra_env or {})
    env.update(hook.environment())
    env.update({
        "PYTHONPATH": _pythonpath(test_dir),
        "COCOTB_TEST_MODULES": test_module,
        "COCOTB_TOPLEVEL": toplevel,
        "TOPLEVEL_LANG": "verilog",
        "COCOTB_RANDOM_SEED": str(seed),
        "COCOTB_RESULTS_FILE": str(results),
    })
    env.pop("COCOTB_TEST_FILTER", None)
    if testcase:
        env["COCOTB_TEST_FILTER"] = _test_filter(testcase)

    command = hook.run_command(toplevel, [str(s) for s in sources], rand_seed, includes=[RTL_INCLUDE],
                               defines=defines or {}, parameters=parameters or {},
                               waves_file=work / "dump.vcd" if waves else None)
    # the processor time of the run is logged, because the wall time of a
    # run on a shared machine says little about what it costs
    before = resource.getrusage(resource.RUSAGE_CHILDREN)
    completed = subprocess.run(command, cwd=work, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, errors="replace")
    after = resource.getrusage(resource.RUSAGE_CHILDREN)
    used = after.ru_utime + after.ru_stime - before.ru_utime - before.ru_stime
    log.write_text(completed.stdout + f"runner: {used:.1f} s of processor time\n")
    sys.stdout.write(completed.stdout)

    where = f"(CS_RAND_SEED={rand_seed}, see {log})"
    assert results.exists(), f"{name}: the team simulator left no results, exit {completed.returncode} {where}"
    total, failed = _failures(results)
    assert total > 0, f"{name}: no cocotb test ran {where}"
    assert not failed, f"{name}: failed {failed} {where}"
    assert completed.returncode == 0, f"{name}: the team simulator exited with {completed.returncode} {where}"
