"""pytest entry of the survey_probe top-level bench (one simulator run per case, fixed seeds)."""

from sp_runner import run_bench


def _run(testcase, seed, parameters=None, build_name="top"):
    run_bench("top", "survey_probe", "cocotb_top", parameters=parameters, seed=seed,
              testcase=testcase, build_name=build_name)


def test_reset_values():
    _run("reset_values", 1)


def test_random_initial_state():
    # The same reset checks from another random initial state of every flop and the ring.
    _run("reset_values", 977)


def test_register_access():
    _run("register_access", 2)


def test_slave_errors():
    _run("slave_errors", 3)


def test_target_capture_no_loss():
    _run("target_capture_no_loss", 4)


def test_target_trigger_latency():
    _run("target_trigger_latency", 5)


def test_target_commit_latency():
    _run("target_commit_latency", 6)


def test_corner_commit_stage2():
    _run("corner_commit_stage2", 7)


def test_corner_first_cycle_after_arm():
    _run("corner_first_cycle_after_arm", 8)


def test_corner_pre_equals_depth_wrap():
    _run("corner_pre_equals_depth_wrap", 9)


def test_corner_id_reuse_trigger_readout():
    _run("corner_id_reuse_trigger_readout", 10)


def test_rejected_commits():
    _run("rejected_commits", 11)


def test_auto_arm_first_fault():
    _run("auto_arm_first_fault", 12)


def test_reset_in_operation():
    _run("reset_in_operation", 13)


def test_random_lockstep():
    _run("random_lockstep", 14)


def test_watchdog():
    _run("watchdog", 15)


def test_idle_without_auto_arm():
    _run("idle_without_auto_arm", 16, parameters={"AUTO_ARM": 0}, build_name="top_noarm")
