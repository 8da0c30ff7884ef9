"""Command lines of Poppy for the cocotb runner in dv/common/runner.py.

Poppy compiles and runs in one command, so a run is a single call and there
is no separate build. It loads cocotb through cocotb's VPI library for
Icarus.
"""

import shutil
import sys

import cocotb_tools.config
import find_libpython

EXECUTABLE = "poppy"


def available():
    return shutil.which(EXECUTABLE) is not None


def _design_args(toplevel, sources, includes, defines, parameters, timescale):
    args = ["--top", toplevel, "--timescale", "/".join(timescale)]
    for include in includes:
        args += ["-I", str(include)]
    for name, value in defines.items():
        args += ["-D", f"{name}={value}"]
    for name, value in parameters.items():
        args += ["-G", f"{name}={value}"]
    return args + [str(source) for source in sources]


def check_command(toplevel, sources, includes=(), defines=None, parameters=None, timescale=("1ns", "1ps")):
    """Elaboration of the design alone, without a run."""
    return [EXECUTABLE, "sim", "--lint-only"] + _design_args(
        toplevel, sources, includes, defines or {}, parameters or {}, timescale)


def run_command(toplevel, sources, state_seed, includes=(), defines=None, parameters=None,
                timescale=("1ns", "1ps"), waves_file=None):
    """Compile and run with cocotb attached.

    The toplevel and everything below it start from a random two-state value
    drawn from state_seed, so no register reads X before its reset. The
    first error, a failed assertion among them, ends the run, as it does in
    Verilator.
    """
    args = [EXECUTABLE, "sim",
            f"--two-state=random:{state_seed}", "--two-state-module", toplevel,
            "--seed", str(state_seed),
            "--stop-after-errors", "1",
            "-vpi", str(cocotb_tools.config.lib_name_path("vpi", "icarus"))]
    if waves_file:
        args += ["-vcd", str(waves_file)]
    return args + _design_args(toplevel, sources, includes, defines or {}, parameters or {}, timescale)


def environment():
    """Variables that let the simulator's VPI load cocotb's Python."""
    return {
        "PYGPI_PYTHON_BIN": sys.executable,
        "GPI_USERS": f"{find_libpython.find_libpython()};{cocotb_tools.config.pygpi_entry_point()}",
    }
