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
]


@pytest.mark.parametrize("testcase", TESTS)
def test_fover_spec(testcase):
    run_cocotb(name="fover_spec", toplevel="cs_fover", sources=SOURCES, test_module="tb_fover_spec",
               testcase=testcase, test_dir=HERE)
