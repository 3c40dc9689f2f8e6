"""pytest entry of the netlist top test (make netlist-survey_probe): the layout flow's
synthesized netlist of survey_probe, with the ASAP7 standard cells' Verilog models and the
macro's simulation model, through the top bench's capture-and-readout case, expected values
from the model.

Not collected by make test (no test_ prefix): the make target names this file. The
packed-struct ports are flat vectors of the same names and widths in the netlist; the top
bench drives and samples them as whole words already, so it runs on the netlist unchanged."""

import json
import os
from pathlib import Path

from sp_runner import BUILD, MODELS, read_file_list, run_bench

CASE = "target_capture_no_loss"
SEED = 4  # the seed of the same case in the RTL's top bench
BUILD_NAME = "netlist_top"


def netlist_sources() -> list[Path]:
    """Standard-cell models, the macro model and the netlist; each must exist."""
    netlist = Path(os.environ.get("SP_NETLIST", ""))
    assert netlist.is_file(), f"synthesized netlist not found: SP_NETLIST={netlist}"
    cells = [Path(p) for p in os.environ.get("SP_CELL_MODELS", "").split()]
    assert cells, "no standard-cell Verilog models given (SP_CELL_MODELS)"
    for cell in cells:
        assert cell.is_file(), f"standard-cell model not found: {cell}"
    return cells + read_file_list(MODELS / "models.f") + [netlist.resolve()]


def test_netlist_capture_no_loss(capsys):
    sources = netlist_sources()
    figures = BUILD / BUILD_NAME / f"figures_{CASE}.json"
    figures.parent.mkdir(parents=True, exist_ok=True)
    figures.unlink(missing_ok=True)
    os.environ["SP_TOP_FIGURES"] = str(figures)
    try:
        run_bench("top", "survey_probe", "cocotb_top", seed=SEED, sources=sources,
                  testcase=CASE, build_name=BUILD_NAME)
    finally:
        del os.environ["SP_TOP_FIGURES"]
    assert figures.exists(), f"{CASE} on the netlist wrote no target figures"
    fig = json.loads(figures.read_text())
    with capsys.disabled():
        print(f"\n[make netlist] netlist {CASE}: capture {fig['captured']} of "
              f"{fig['capture_cycles']} evaluated cycles in the ring, {fig['lost']} lost; "
              f"trigger latency max {fig['max_fire_latency']} cycles over {fig['fires']} fires")
    assert fig["capture_cycles"] >= 3 * 1024 and fig["lost"] == 0
    assert fig["captured"] == fig["capture_cycles"]
