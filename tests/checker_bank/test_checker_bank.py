"""Checker-bank unit bench. Builds: the default parameters; a small table and history
(OUTSTANDING=4 < 2**ID_W, so overflow without id reuse is reachable); and every size at its
minimum (OUTSTANDING=1, WR_TRACK=1, MAX_GNT_LAT=1: the reset configuration's grant limit is 1).
ID_W cannot vary: the package fixes it (it sizes cfg_t and the records)."""

import pytest

from sp_runner import RTL, run_bench

SOURCES = [RTL / name for name in ("survey_probe_pkg.sv", "sp_chk_req_stable.sv",
                                   "sp_chk_gnt_lat.sv", "sp_chk_order.sv",
                                   "sp_checker_bank.sv")]

# The event counters do not depend on the table or history sizes: the long runs that saturate
# them run in the default build only (bench wall time).
DEFAULT_ONLY = ["counter_saturation", "counter_saturation_unstable_timeout"]
# With MAX_GNT_LAT = 1 every request that waits a cycle has a GNT_TIMEOUT: the cases that
# need a request waiting without one run in the other builds.
NEEDS_WAIT = ["wdata_under_ungranted_read", "wdata_under_ungranted_write",
              "request_stable_fields", "enable_off_req_unstable"]


def filter_without(excluded):
    """A test filter (regex on the test's full name) that leaves out the `excluded` cases."""
    return "^(?!.*\\.(" + "|".join(excluded) + ")$)"


# name: (OUTSTANDING, WR_TRACK, MAX_GNT_LAT, seed, cases): cases is None for all, or a test
# filter that leaves some out.
BUILDS = {
    "default": (8, 8, 64, 1, None),
    "small": (4, 4, 64, 2, filter_without(DEFAULT_ONLY)),
    "minimum": (1, 1, 1, 3, filter_without(DEFAULT_ONLY + NEEDS_WAIT)),
}


@pytest.mark.parametrize("build", list(BUILDS))
def test_checker_bank(build, monkeypatch):
    outstanding, wr_track, max_gnt_lat, seed, cases = BUILDS[build]
    # The cocotb side sizes its model, its cases and its cover points from these.
    monkeypatch.setenv("SP_BANK_OUTSTANDING", str(outstanding))
    monkeypatch.setenv("SP_BANK_WR_TRACK", str(wr_track))
    monkeypatch.setenv("SP_BANK_MAX_GNT_LAT", str(max_gnt_lat))
    if cases is None:
        monkeypatch.delenv("COCOTB_TEST_FILTER", raising=False)
    else:
        monkeypatch.setenv("COCOTB_TEST_FILTER", cases)
    run_bench("checker_bank", "sp_checker_bank", "cocotb_checker_bank",
              parameters={"OUTSTANDING": outstanding, "WR_TRACK": wr_track,
                          "MAX_GNT_LAT": max_gnt_lat},
              seed=seed, sources=SOURCES,
              build_name=f"checker_bank_{build}")
