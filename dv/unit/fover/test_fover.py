from pathlib import Path

import pytest

from common.runner import read_filelist, run_cocotb

HERE = Path(__file__).resolve().parent
SOURCES = read_filelist("rtl/fover/fover.f") + read_filelist("dv/checkers/fover_chk.f")

TESTS = [
    "bindings_by_mode",
    "directed_move",
    "move_under_traffic",
    "move_rejects",
    "failover_active_standby",
    "failover_random_seeds",
    "failover_first_replay_full_buffer",
    "failover_300_reads",
    "failover_waits_for_ingress",
    "failover_stuck_ingress_given_up",
    "failover_write_off_never_answered",
    "failover_new_np_waits_for_reissue",
    "failover_directed",
    "failover_active_active",
    "failover_reissue_keeps_credits",
    "failover_reissue_credit_kept_from_drain",
    "failover_reissue_rechecks_entry",
    "failover_bad_copy_read_again",
    "failover_survivor_dies",
    "failover_kill_return_kill",
    "failover_both_down_one_returns",
    "failover_directed_both_down",
    "reset_during_failover",
    "case_failover_replay_after_later_write",
    "case_failover_survivor_zero_credits",
    "case_failover_held_completion_deadlock",
    "case_failover_survivor_dies_during_transfer",
    "bad_rows_written_off",
    "write_offs_at_one_per_cycle",
    "survivor_dies_during_write_off",
    "survivor_dies_and_returns_first",
    "survivor_dies_as_first_copy_commits",
    "both_down_reads_reissued_once",
    "both_down_transfers_before_walks",
    "both_paths_return_together",
    "both_paths_return_one_cycle_apart",
    "return_dies_in_survivor_transfer",
    "return_dies_before_survivor_copy",
    "return_dies_in_own_transfer",
    "survivor_returns_and_dies_in_split_read",
    "split_path_resumed_alone",
    "split_path_resumed_late",
    "split_path_behind_other_copies",
    "both_paths_split",
    "split_path_dies_in_own_split_read",
    "split_path_dies_behind_other_range",
    "random_kill_and_return",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_fover(testcase):
    run_cocotb(name="fover", toplevel="cs_fover", sources=SOURCES, test_module="tb_fover",
               testcase=testcase, test_dir=HERE)
