from pathlib import Path

import pytest

from common.runner import read_filelist, run_cocotb

HERE = Path(__file__).resolve().parent
SOURCES = read_filelist("rtl/ort/ort.f") + read_filelist("dv/checkers/ort_chk.f")

TESTS = [
    "reserve_commit_free",
    "slot_outstanding_count",
    "split_back_to_back",
    "split_line_rate",
    "split_bad_part_voids_later_parts",
    "hold_queue_full",
    "lock_and_bad_close",
    "stale_completions",
    "redirected_peer_reads",
    "completion_races_synthesized",
    "quarantine_write_off",
    "quarantine_reissue",
    "quarantine_key_reused",
    "quarantine_timeout",
    "walk_and_rewrite",
    "walk_after_both_paths_down",
    "write_off_never_walked_again",
    "region_short_after_rewrite",
    "walk_from_reset",
    "random_seed_1",
    "random_seed_2",
    "reset_in_traffic",
    "row_check_slot_walk",
    "row_check_failover_walk",
    "stale_part_of_live_key",
    "mark_meets_stale_last_part",
    "split_parts_on_both_ingresses",
    "count_retire_meets_rewrite",
    "count_rollback_meets_rewrite",
    "count_reserve_meets_rewrite",
    "stale_key_superseded",
    "slot_key_twice_in_order",
    "slot_key_checked_in_ring",
    "slot_key_checked_at_commit",
    "key_check_after_rollback",
    "upstream_key_on_both_egresses",
    "reissue_beside_new_request",
    "peer_later_part_waits",
    "peer_parts_split_one_and_two",
    "host_later_part_stale",
    "peer_later_part_waits_long",
    "peer_wait_across_walk_and_write_off",
    "peer_part_other_status",
    "peer_part_of_reissue_waits",
    "peer_later_part_parks",
    "peer_part_given_up",
    "reuse_keys_shown",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_ort(testcase):
    run_cocotb(name="ort", toplevel="cs_ort", sources=SOURCES, test_module="tb_ort",
               testcase=testcase, test_dir=HERE)
