"""pytest entry of the configuration shadow + trigger sequencer bench (fixed seeds)."""

import os
from pathlib import Path

from sp_runner import RTL, run_bench

HERE = Path(__file__).resolve().parent
SOURCES = [RTL / "survey_probe_pkg.sv", RTL / "sp_trig_cmp.sv", RTL / "sp_trig_seq.sv",
           RTL / "sp_cfg_shadow.sv", HERE / "tb_cfg_seq.sv"]


def test_cfg_seq():
    """Every directed case, random traffic and the cover-point closure, seed 1."""
    run_bench("cfg_seq", "tb_cfg_seq", "cocotb_cfg_seq", seed=1, sources=SOURCES,
              build_name="cfg_seq")


def test_cfg_seq_random_seed2():
    """The random configurations-and-commits test on a second seed."""
    os.environ["SP_RANDOM_CYCLES"] = "12000"
    try:
        run_bench("cfg_seq", "tb_cfg_seq", "cocotb_cfg_seq", seed=2, sources=SOURCES,
                  testcase="random_configs_and_commits", build_name="cfg_seq")
    finally:
        os.environ.pop("SP_RANDOM_CYCLES", None)


def test_cfg_seq_small_params():
    """Validation limits at other parameter values (TRACE_DEPTH 64, MAX_GNT_LAT 16)."""
    os.environ["SP_TRACE_DEPTH"] = "64"
    os.environ["SP_MAX_GNT_LAT"] = "16"
    os.environ["SP_BUILD"] = "cfg_seq_small"
    os.environ["SP_RANDOM_CYCLES"] = "10000"
    try:
        run_bench("cfg_seq", "tb_cfg_seq", "cocotb_cfg_seq", seed=3, sources=SOURCES,
                  parameters={"TRACE_DEPTH": 64, "MAX_GNT_LAT": 16},
                  testcase="reset_values_and_default_trigger,rejections,reject_pre_above_depth,"
                           "reject_gnt_limit_above_max,random_configs_and_commits",
                  build_name="cfg_seq_small")
    finally:
        for name in ("SP_TRACE_DEPTH", "SP_MAX_GNT_LAT", "SP_BUILD", "SP_RANDOM_CYCLES"):
            os.environ.pop(name, None)
