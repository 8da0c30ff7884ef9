import os
from pathlib import Path

import pytest

from common.runner import REPO, run_cocotb, top_simulator
from top.cover_merge import merge, summary

HERE = Path(__file__).resolve().parent
# the runs against the reference switch check the tests and the model, not
# the RTL, so they are left to the long regression
LONG = os.environ.get("CS_LONG", "0") == "1"

TOP_MODULES = ["top_tests", "top_main", "top_routing", "top_flow", "top_switching", "top_reset", "top_perf"]


def test_loopback():
    run_cocotb("top_loopback", "tb_loopback", [HERE / "tb_loopback.v"], "top.loopback_tests", test_dir=HERE,
               simulator=top_simulator())


def test_harness_against_reference_switch():
    run_cocotb("top_port_loop", "tb_port_loop", [HERE / "tb_port_loop.v"], "top.port_loop_tests", test_dir=HERE,
               parameters={"NUM_SLOTS": 3}, extra_env={"CS_NUM_SLOTS": "3"}, simulator=top_simulator())


@pytest.mark.skipif(not LONG, reason="long regression, run with CS_LONG=1")
@pytest.mark.parametrize("module", TOP_MODULES)
def test_top_tests_against_reference_switch(module):
    name = f"top_reference_{module}"
    run_cocotb(name, "tb_port_loop", [HERE / "tb_port_loop.v"], f"top.{module}", test_dir=HERE,
               parameters={"NUM_SLOTS": 4},
               extra_env={"CS_NUM_SLOTS": "4", "CS_REFERENCE": "1", "CS_TRACE_DIR": str(REPO / "build" / name)},
               simulator=top_simulator())


def test_reference_coverage_merges():
    """The per-test coverage files of the reference runs merge into one
    report (run after the reference tests, or alone once they have run)."""
    files = sorted((REPO / "build").glob("top_reference_*/coverage_*.yml"))
    if not files:
        pytest.skip("no reference coverage files yet")
    out = REPO / "build" / "coverage_reference.yml"
    merge([str(path) for path in files], out)
    lines, _ = summary(out)
    assert any(line.startswith("top.tlp.role_dir_cls") for line in lines), lines
