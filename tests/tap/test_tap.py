"""pytest entry of the sp_tap bench."""

from sp_runner import RTL, run_bench

SOURCES = [RTL / "survey_probe_pkg.sv", RTL / "sp_tap.sv"]


def _run(testcase, seed):
    run_bench("tap", "sp_tap", "cocotb_tap", seed=seed, sources=SOURCES, testcase=testcase,
              build_name="tap")


def test_window_edges():
    _run("window_edges", 101)


def test_response_window_bits():
    _run("response_window_bits", 102)


def test_random_traffic():
    _run("random_traffic", 103)


def test_reset_in_operation():
    _run("reset_in_operation", 104)


def test_random_initial_state():
    _run("random_initial_state", 105)


def test_watchdog_fires():
    _run("watchdog_fires", 106)
