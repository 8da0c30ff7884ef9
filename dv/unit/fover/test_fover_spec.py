from pathlib import Path

import pytest

from common.runner import read_filelist, run_cocotb

HERE = Path(__file__).resolve().parent
SOURCES = read_filelist("rtl/fover/fover.f") + read_filelist("dv/checkers/fover_chk.f")

TESTS = [
    "spec_standby_failover",
    "spec_standby_failover_up1",
    "spec_active_active",
    "spec_survivor_dies_destination_returns",
    "spec_survivor_dies_source_returns",
    "spec_return_dies_again",
    "spec_resumed_dies_in_own_run",
    "spec_backpressure",
    "spec_random_seed1",
    "spec_random_seed2",
    "spec_random_seed3",
    "spec_random_seed4",
    "spec_reset_mid_failover",
    "spec_directed_failover",
    "spec_directed_move",
    "spec_stuck_ingress",
    "spec_split_resumed_other_empty",
    "spec_split_held_after_other",
    "spec_split_other_returns_dies",
    "spec_both_split",
    "spec_split_resumed_dies_in_last_link",
]

# tests that fail on the current RTL stay in the suite as expected failures;
# doc/known_issues.rst gives the reasons
KNOWN_FAILING = {}


def marked(name):
    reason = KNOWN_FAILING.get(name)
    marks = [pytest.mark.xfail(reason=reason, strict=False)] if reason else []
    return pytest.param(name, marks=marks, id=name)


@pytest.mark.parametrize("testcase", [marked(name) for name in TESTS])
def test_fover_spec(testcase):
    run_cocotb(name="fover_spec", toplevel="cs_fover", sources=SOURCES, test_module="tb_fover_spec",
               testcase=testcase, test_dir=HERE)
