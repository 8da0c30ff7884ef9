from pathlib import Path

import pytest

from common.runner import read_filelist, run_cocotb

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
CASES = HERE.parents[1] / "tests" / "cases"

BUILDS = {"x8": {"W": 16, "IS_UP": 0}, "x16": {"W": 32, "IS_UP": 1}}

TESTS = [
    "every_size_both_ways",
    "ingress_backpressure",
    "mac_throttled_random",
    "bit_flips_drops_duplicates",
    "heavy_error_rate",
    "nullified_tlps",
    "sequence_wrap_nak_oldest",
    "replay_timeout",
    "replay_num_rollover",
    "replay_ram_single_error",
    "replay_ram_double_error",
    "link_down_mid_tlp",
    "link_down_after_whole_tlp",
    "reset_mid_traffic",
    "minimum_tlp_burst",
    "dllp_burst",
    "replay_buffer_at_line_rate",
    "transmit_one_tlp_per_beat",
    "ack_latency_by_mps",
    "ack_after_bursts",
    "nak_after_good_write",
    "ack_latency_behind_full_tlps",
    "replay_timer_limit",
    "replay_waits_for_retrain",
    "replay_retrain_not_shown",
    "ack_during_replay",
    "replay_table_single_error",
    "replay_table_double_error",
    "receiver_error_cut_tlp",
    "receiver_error_after_sequence",
    "replay_ram_header_double_error",
    "replay_timer_restarts_in_replay",
    "paused_stream_latency",
    "slow_stream_latency",
    "pause_after_every_beat",
    "one_beat_in_48_cycles",
    "bad_tlps_after_pause",
    "link_loss_asks_no_link_down",
]
UP_TESTS = ["failover_read_back", "failover_resume_keeps_held", "nak_during_held_read",
            "failover_split_held", "failover_split_resume", "failover_split_dies_in_own_read",
            "failover_split_dies_after_own_read", "nak_during_split_read",
            "failover_read_table_double_error"]


def expand(filelist):
    """File list with nested -f lists expanded."""
    files = []
    for line in (REPO / filelist).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.startswith("-f "):
            files.extend(expand(line[3:].strip()))
        elif line and not line.startswith(("-", "+")):
            files.append(REPO / line)
    return files


def sources():
    return expand("rtl/dll/dll.f") + read_filelist("dv/checkers/dll_chk.f")


def run(build, testcase, extra_env=None):
    parameters = BUILDS[build]
    env = {"DLL_IS_UP": str(parameters["IS_UP"])}
    env.update(extra_env or {})
    run_cocotb(f"dll_{build}", "cs_dll", sources(), "tb_dll", parameters=parameters,
               testcase=testcase, test_dir=HERE, extra_env=env)


CASES_FOUND = sorted(path.name for path in CASES.glob("acknak_*.yaml"))


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_dll(build):
    tests = TESTS + (UP_TESTS if BUILDS[build]["IS_UP"] else [])
    if CASES_FOUND:
        tests.append("acknak_cases")
    run(build, tests)
