import ast
import os
from pathlib import Path

import pytest

from common.runner import REPO, build_cocotb, coverage_on, run_cocotb, top_simulator

HERE = Path(__file__).resolve().parent

# the four-slot build carries the bulk of the tests and the full build a
# representative set; each file list holds its build's parameters
FILELISTS = {"slots4": "rtl/cs_switch_slots4.f", "full": "rtl/cs_switch.f"}
# PERST_CYCLES is cut from the 100 ms of the shipped default, so that a test
# that powers a slot does not wait for it
FULL_PARAMETERS = {"NUM_SLOTS": 8, "SB_CELLS_PER_BANK": 128, "PERST_CYCLES": 512}

# a representative set for the full build, run in the long regression only;
# every other test runs on the four-slot build only
FULL_TESTS = ["main_path", "idle_latency", "mixed_dma", "upstream_busy_mix", "failover_acceptance_seed1",
              "slot_error_message_ahead_of_posted", "failover_reads_moved_twice_up0_returns",
              "failover_reads_moved_twice_up1_returns", "failover_survivor_dies_sweep",
              "failover_survivor_dies_holding_copies", "failover_returned_dies_in_copies_seed1",
              "failover_returned_dies_in_copies_seed2", "failover_returned_dies_in_copies_seed3",
              "reflected_split_slow_return", "reflected_split_dead_port",
              "failover_returned_dies_before_sending_same_returns",
              "failover_returned_dies_before_sending_survivor_dies"]
# tests repeated on further seeds with CS_LONG=1
LONG_SEEDS = [1, 2, 3, 4]
LONG_REPEATS = ["mixed_dma", "failover_under_dma", "reflected_split_slow_return_seeded"]
LONG = os.environ.get("CS_LONG") == "1"

# the failover acceptance runs on seeds 1 to 6 by name in every run; CS_SEED
# (one seed or a comma list) picks any seeds, and CS_LONG=1 adds seeds 7 to 30
ACCEPTANCE = "failover_acceptance_seeded"
ACCEPTANCE_LONG_SEEDS = list(range(7, 31))
# every failover case file of the test cases runs as its own case through
# one cocotb test, which reads the file that CS_CASE names
CASE_RUNNER = "failover_case_file"
CASE_FILES = sorted(path.stem for path in (REPO / "dv" / "tests" / "cases").glob("failover_*.yaml"))
# the hot reset from the host runs on seeds 1 and 2 by name in every run,
# on the CS_SEED seeds through its seeded test, and on seeds 3 to 8 with
# CS_LONG=1
HOT_RESET = "hot_reset_from_host_seeded"
HOT_RESET_LONG_SEEDS = list(range(3, 9))
SELECTED_ONLY = {ACCEPTANCE, CASE_RUNNER, HOT_RESET}

# variants of tests that CI already runs (another port, seed or size of the
# same check) run only in the long regression, to keep CI within its time
# on a machine with two cores
LONG_ONLY = {
    "acknak_nak_oldest_across_wrap_up0", "acknak_replay_num_rollover_up0",
    "acknak_duplicate_and_lost_dllps_ds3", "link_errors_heavy_dllp_loss", "link_errors_dllp_loss_exact",
    "failover_tail_seed1", "failover_tail_seed5", "one_posted_credit_at_slot",
    "credit_allowance_completions", "bench_speed",
    "enumerate_up1", "free_record_upstream_double_bit", "hot_reset_from_host_seed2",
    "replay_rollover_random_faults",
}
# further tests left to the long regression for the same reason: CI keeps the
# acceptance test of every use case, the tests behind the README figures and
# a top-level test of every design review row, and runs nothing listed here
LONG_ONLY_FURTHER = {
    "cut_through_slow_slot", "failover_both_return_holding", "failover_return_dies_again",
    "failover_nak_during_held_read", "config_payload_size_and_errors", "config_link_control",
    "config_link_status_trained", "config_slot_control", "config_aer_messages", "config_slot_error_forwarding",
    "config_apb_same_register", "containment_peer_write_in_flight", "containment_cut_through_target",
    "containment_cut_through_source", "containment_completion_race", "containment_malformed_under_load",
    "cut_through_start", "failover_directed", "failover_kill_return_kill_mixed",
    "failover_mid_cut_through", "failover_completion_races_abort", "failover_write_progress",
    "failover_survivor_replay_full", "failover_survivor_nak_replay", "failover_return_dies_in_staging",
    "failover_damaged_header_aborted", "failover_stuck_ingress_discarded",
    "failover_resume_drops_in_training", "failover_reissue_withdrawn", "failover_bind_held",
    "move_bind_held", "descriptor_double_bit_nonposted", "containment_cut_through_nullified",
    "ecrc_cut_through_digest", "ecrc_failure_unexpected_completion", "free_record_single_bit",
    "free_record_double_bit", "cell_parity_internal_error", "start_table_single_bit",
    "start_table_double_bit", "tracker_row_single_bit", "tracker_row_double_bit",
    "contained_damaged_address", "contained_damaged_requester", "receive_fifo_flip",
    "tracker_row_failover", "header_parity_nonposted_address", "header_parity_nonposted_requester",
    "replay_ram_single_bit", "replay_ram_double_bit", "credits_infinite", "replay_on_nak",
    "acknak_nak_oldest_across_wrap_ds0", "acknak_duplicate_and_lost_dllps_up1",
    "acknak_replay_num_rollover_ds2", "enumerate_up0", "active_active_affinity", "config_every_bridge",
    "memory_sizes", "apb_reset_alone", "secondary_bus_reset", "id_routed_messages", "link_down_unsupported",
    "atomic_ops", "contained_completer_abort", "direct_peer",
    "max_payload_sizes", "cut_through_per_port", "cut_through_widths", "acs_source_validation",
    "mixed_dma", "reset_under_traffic", "failover_under_dma", "containment_on_link_loss",
    "broadcast_under_posted", "cut_through_errors", "failover_survivor_without_credits", "slot_reinsert",
    "redirected_peer_reads", "ack_latency_after_write_bursts_ds1", "nak_after_cut_short_tlp_up0",
    "ack_latency_under_full_size_transmit_mps512", "failover_split_completion_order_1024",
    "completions_behind_bad_lcrc_dropped", "redirected_peer_reads_across_failover",
    # sixteen points took 3 min 14 s on a loaded machine; the stall sweep
    # keeps early second DL-downs in CI
    "failover_sweep_early_standby",
    # the full build runs this one in CI
    "failover_reads_moved_twice_up0_returns",
    # over three minutes on the four-slot build
    "failover_survivor_dies_sweep",
    # the full build runs these; the four-slot build has the variants of
    # top_failover_return_dies.py
    "failover_returned_dies_in_copies_seed1", "failover_returned_dies_in_copies_seed2",
    "failover_returned_dies_in_copies_seed3",
    # the same wait as the active/standby move, on the other upstream ingress
    # and with cut-through
    "reflected_split_across_move_active", "reflected_split_across_move_cut_through",
    # the discard of a stuck dead ingress and the re-issue after it run in
    # CI through failover_stuck_ingress_discarded
    "reflected_split_park_dl_down",
    # CI keeps three of the returned-path variants (UP1 first, its own held
    # TLPs, active/active) and the split peer reads that tell the mend apart
    "failover_returned_dies_in_copies_up0_first", "failover_returned_dies_in_copies_same_returns",
    "failover_returned_dies_in_own_held_same_returns", "failover_survivor_returns_dies_in_own_copies",
    "failover_survivor_returns_dies_in_first_held", "failover_returned_dies_in_own_held_active_active",
    "reflected_split_part_after_reissue", "reflected_split_host_completion_stale",
    "reflected_split_earlier_part_lost",
    # CI keeps the unseeded runs of the returned path that dies before
    # sending, of the slow return of a peer read's first part and of both
    # paths split, to stay within its time on two cores
    "failover_returned_dies_before_sending_seed1", "failover_returned_dies_before_sending_seed2",
    "failover_returned_dies_before_sending_seed3", "failover_returned_dies_before_sending_seed4",
    "failover_returned_dies_before_sending_seed5", "failover_returned_dies_before_sending_seed6",
    "reflected_split_slow_return_seeded", "failover_both_split_survivor_returns",
    # the mirror of reflected_reissue_meets_held_read and three of the
    # failover sweeps, the slowest older tests that no figure or review row
    # names
    "reflected_reissue_meets_held_read_mirror", "failover_sweep_late_standby",
    "failover_sweep_active_active", "failover_sweep_slot_stall",
}
# on Verilator the full build's simulator takes about 26 minutes of one core
# to build, more than CI can spend on two cores, so there it is built and
# tested only in the long regression; the team simulator compiles it in
# seconds, so CI runs four of its tests there
FULL_IN_CI = {"main_path", "failover_acceptance_seed1", "slot_error_message_ahead_of_posted",
              "failover_reads_moved_twice_up0_returns"}
if top_simulator() == "team":
    LONG_ONLY_FULL = set(FULL_TESTS) - FULL_IN_CI
else:
    LONG_ONLY_FULL = set(FULL_TESTS)


# the team simulator records no line coverage, so when it runs the switch
# these tests also run on Verilator with coverage, to measure cs_switch.v
# itself, whose logic no unit testbench holds
LINE_COVERAGE_TESTS = ["main_path", "hot_reset_from_host"]
LINE_COVERAGE_RUN = coverage_on() and top_simulator() == "team"


def acceptance_seeds():
    seeds = [int(item) for item in os.environ.get("CS_SEED", "").split(",") if item.strip()]
    if LONG:
        seeds += [seed for seed in ACCEPTANCE_LONG_SEEDS if seed not in seeds]
    return seeds


def hot_reset_seeds():
    seeds = [int(item) for item in os.environ.get("CS_SEED", "").split(",") if item.strip()]
    if LONG:
        seeds += [seed for seed in HOT_RESET_LONG_SEEDS if seed not in seeds]
    return seeds


def discover():
    """Every cocotb test of the dv/top/top_*.py modules, as (module, name,
    long only)."""
    found = []
    for path in sorted(HERE.glob("top_*.py")):
        for node in ast.parse(path.read_text()).body:
            if not isinstance(node, ast.AsyncFunctionDef):
                continue
            for decorator in node.decorator_list:
                call = decorator.func if isinstance(decorator, ast.Call) else decorator
                if ast.unparse(call) == "cocotb.test":
                    long_only = "not LONG" in ast.unparse(decorator)
                    found.append((path.stem, node.name, long_only))
    return found


TESTS = discover()

# a misspelt name would keep its test in CI unnoticed
unknown = (LONG_ONLY | LONG_ONLY_FURTHER | LONG_ONLY_FULL | set(LINE_COVERAGE_TESTS)) - {name for _, name, _ in TESTS}
assert not unknown, f"not a top-level test: {sorted(unknown)}"

# tests that fail on the current RTL stay in the suite as expected failures,
# by name or by (build, name); doc/known_issues.rst gives the reasons
KNOWN_FAILING = {}


def expand(path):
    """Sources of a file list, following nested -f lists."""
    files = []
    for line in (REPO / path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.startswith("-f "):
            files.extend(expand(line[3:].strip()))
        elif line and not line.startswith(("+", "-")):
            files.append(REPO / line)
    return files


def parameters(config):
    """The full build's parameters with the -G settings of a build's file
    list applied."""
    settings = dict(FULL_PARAMETERS)
    for line in (REPO / FILELISTS[config]).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.startswith("-G"):
            name, value = line[2:].split("=", 1)
            settings[name] = int(value)
    return settings


def sources(config):
    filelist = FILELISTS[config]
    if not (REPO / filelist).exists():
        pytest.fail(f"{filelist} is missing, so the top level cannot be built")
    files = expand(filelist)
    for checkers in sorted((REPO / "dv" / "checkers").glob("*.f")):
        files.extend(expand(checkers.relative_to(REPO)))
    return list(dict.fromkeys(files))


# large functions are split so that the compiler's time per file stays
# short, and the model is compiled at -O1, which builds in a fraction of
# the time of -O2 and simulates nearly as fast
SPLIT_ARGS = ["--output-split", "5000", "--output-split-cfuncs", "500"]
MAKE_VARS = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]


def build_name(config, simulator):
    # a build in the other simulator keeps a folder of its own
    return f"top_{config}" if simulator == top_simulator() else f"top_{config}_{simulator}"


def build(config, simulator=None):
    simulator = simulator or top_simulator()
    return build_cocotb(build_name(config, simulator), "cs_switch", sources(config), parameters=parameters(config),
                        extra_args=SPLIT_ARGS, public_all=False, make_vars=MAKE_VARS, simulator=simulator)


def run(config, module, testcase, seed=1, long=False, case=None, simulator=None):
    simulator = simulator or top_simulator()
    name = build_name(config, simulator)
    run_dir = f"{testcase}_seed{seed}" if long else case or testcase
    trace_dir = REPO / "build" / name / (run_dir if long else "")
    settings = parameters(config)
    # every FIGURE line of a run is also kept in build/figures, one file a run
    label = name.removeprefix("top_")
    figures = REPO / "build" / "figures" / f"{label}_{run_dir}{'' if long else f'_seed{seed}'}.txt"
    figures.parent.mkdir(parents=True, exist_ok=True)
    figures.unlink(missing_ok=True)
    extra_env = {"CS_TRACE_DIR": str(trace_dir), "CS_NUM_SLOTS": str(settings["NUM_SLOTS"]),
                 "CS_PERST_CYCLES": str(settings["PERST_CYCLES"]),
                 "CS_SEED": str(seed), "CS_LONG": "1" if long else "0", "CS_FIGURE_FILE": str(figures)}
    if case is not None:
        extra_env["CS_CASE"] = case
    # the simulator's environment is this process's laid over extra_env, so a
    # CS_SEED or CS_LONG given to pytest would win; each run sets its own
    os.environ.pop("CS_CASE", None)
    os.environ.update(extra_env)
    run_cocotb(name, "cs_switch", sources(config), f"top.{module}", parameters=settings,
               testcase=f"{module}.{testcase}", seed=seed, test_dir=HERE, public_all=False,
               extra_args=SPLIT_ARGS, make_vars=MAKE_VARS, run_dir=run_dir, extra_env=extra_env,
               simulator=simulator)


def cases(config, names=None):
    marked = []
    for module, testcase, long_only in TESTS:
        if long_only or testcase in SELECTED_ONLY or (names is not None and testcase not in names):
            continue
        reason = KNOWN_FAILING.get((config, testcase)) or KNOWN_FAILING.get(testcase)
        marks = [pytest.mark.xfail(reason=reason, strict=False)] if reason else []
        long_only_here = LONG_ONLY_FULL if config == "full" else LONG_ONLY | LONG_ONLY_FURTHER
        if testcase in long_only_here and not LONG:
            marks.append(pytest.mark.skip(reason="long regression, run with CS_LONG=1"))
        marked.append(pytest.param(module, testcase, marks=marks, id=testcase))
    return marked


def builds():
    # a build that runs no test in CI is built only in the long regression
    marked = []
    for config in FILELISTS:
        unused = config == "full" and not set(FULL_TESTS) - LONG_ONLY_FULL
        skip = pytest.mark.skip(reason="long regression, run with CS_LONG=1")
        marks = [skip] if unused and not LONG else []
        marked.append(pytest.param(config, marks=marks, id=config))
    return marked


@pytest.mark.top_build
@pytest.mark.parametrize("config", builds())
def test_build(config):
    build(config)


@pytest.mark.top
@pytest.mark.parametrize("module,testcase", cases("slots4"))
def test_slots4(module, testcase):
    run("slots4", module, testcase)


@pytest.mark.top
@pytest.mark.parametrize("module,testcase", cases("full", FULL_TESTS))
def test_full(module, testcase):
    run("full", module, testcase)


@pytest.mark.top_build
@pytest.mark.skipif(not LINE_COVERAGE_RUN, reason="with coverage and the switch in the team simulator only")
def test_line_coverage_build():
    build("slots4", simulator="verilator")


@pytest.mark.top
@pytest.mark.skipif(not LINE_COVERAGE_RUN, reason="with coverage and the switch in the team simulator only")
@pytest.mark.parametrize("module,testcase", cases("slots4", LINE_COVERAGE_TESTS))
def test_line_coverage(module, testcase):
    run("slots4", module, testcase, simulator="verilator")


@pytest.mark.top
@pytest.mark.skipif(not LONG, reason="long regression, run with CS_LONG=1")
@pytest.mark.parametrize("seed", LONG_SEEDS)
@pytest.mark.parametrize("module,testcase", [(module, testcase) for module, testcase, long_only in TESTS
                                             if (long_only or testcase in LONG_REPEATS)
                                             and testcase not in SELECTED_ONLY])
def test_long(module, testcase, seed):
    run("slots4", module, testcase, seed=seed, long=True)


@pytest.mark.top
@pytest.mark.skipif(not acceptance_seeds(), reason="give CS_SEED, or CS_LONG=1 for the long seed set")
@pytest.mark.parametrize("seed", acceptance_seeds() or [0])
def test_acceptance_seed(seed):
    run("slots4", "top_failover", ACCEPTANCE, seed=seed, long=True)


@pytest.mark.top
@pytest.mark.skipif(not hot_reset_seeds(), reason="give CS_SEED, or CS_LONG=1 for the long seed set")
@pytest.mark.parametrize("seed", hot_reset_seeds() or [0])
def test_hot_reset_seed(seed):
    run("slots4", "top_reset", HOT_RESET, seed=seed, long=True)


def case_files():
    marked = []
    for case in CASE_FILES:
        reason = KNOWN_FAILING.get(case)
        marks = [pytest.mark.xfail(reason=reason, strict=False)] if reason else []
        marked.append(pytest.param(case, marks=marks, id=case))
    return marked


@pytest.mark.top
@pytest.mark.parametrize("case", case_files())
def test_case_file(case):
    run("slots4", "top_failover_cases", CASE_RUNNER, case=case)
