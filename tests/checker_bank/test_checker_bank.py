"""Checker-bank unit bench: the default parameters and a small table and history
(OUTSTANDING=4 < 2**ID_W, so overflow without id reuse is reachable; WR_TRACK=4)."""

import pytest

from sp_runner import RTL, run_bench

SOURCES = [RTL / name for name in ("survey_probe_pkg.sv", "sp_chk_req_stable.sv",
                                   "sp_chk_gnt_lat.sv", "sp_chk_order.sv",
                                   "sp_checker_bank.sv")]

BUILDS = {
    "default": ({}, 8, 8, 1),
    "small": ({"OUTSTANDING": 4, "WR_TRACK": 4}, 4, 4, 2),
}


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_checker_bank(build, monkeypatch):
    parameters, outstanding, wr_track, seed = BUILDS[build]
    # The cocotb side sizes its model and cover points from these.
    monkeypatch.setenv("SP_BANK_OUTSTANDING", str(outstanding))
    monkeypatch.setenv("SP_BANK_WR_TRACK", str(wr_track))
    run_bench("checker_bank", "sp_checker_bank", "cocotb_checker_bank",
              parameters=parameters, seed=seed, sources=SOURCES,
              build_name=f"checker_bank_{build}")
