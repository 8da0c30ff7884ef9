from pathlib import Path

from common.runner import read_filelist, run_cocotb

HERE = Path(__file__).resolve().parent
SOURCES = read_filelist("rtl/voq/voq.f") + read_filelist("dv/checkers/voq_chk.f")
PARAMETERS = {"NUM_SLOTS": 8, "ENTRIES": 32, "NUM_FREE": 2}


def test_voq():
    # one build for every test: the runner elaborates again on every call
    run_cocotb(
        name="voq",
        toplevel="cs_voq",
        sources=SOURCES,
        test_module="tb_voq",
        parameters=PARAMETERS,
        test_dir=HERE,
    )


def test_voq_one_free_port():
    # the slot build frees one cell a cycle, so its drop records emit slowest
    run_cocotb(
        name="voq_free1",
        toplevel="cs_voq",
        sources=SOURCES,
        test_module="tb_voq",
        parameters=dict(PARAMETERS, NUM_FREE=1),
        testcase=["drops", "drops_back_to_back", "cut_through"],
        test_dir=HERE,
    )
