"""pytest entry of the survey_probe top-level bench (one simulator run per case, fixed seeds)."""

import json
import os
import re

from sp_runner import BUILD, RTL, run_bench


def _run(testcase, seed, parameters=None, build_name="top"):
    run_bench("top", "survey_probe", "cocotb_top", parameters=parameters, seed=seed,
              testcase=testcase, build_name=build_name)


def _run_with_figures(testcase, seed, capsys, targets):
    """Run a case that measures targets, then print its figures for `targets` (some of
    "capture", "trigger", "commit"). A run that writes no figures fails: a measurement that
    cannot run is a failure."""
    path = BUILD / "top" / f"figures_{testcase}.json"
    path.unlink(missing_ok=True)
    os.environ["SP_TOP_FIGURES"] = str(path)
    try:
        _run(testcase, seed)
    finally:
        del os.environ["SP_TOP_FIGURES"]
    assert path.exists(), f"{testcase} wrote no target figures"
    fig = json.loads(path.read_text())
    parts = []
    if "capture" in targets:
        parts.append(f"capture {fig['captured']} of {fig['capture_cycles']} evaluated cycles "
                     f"in the ring, {fig['lost']} lost ({fig['captures_mode0']} mode-0 "
                     "captures)")
    if "trigger" in targets:
        parts.append(f"trigger latency max {fig['max_fire_latency']} cycles over "
                     f"{fig['fires']} fires (target 2)")
    if "commit" in targets:
        parts.append(f"commit latency max {fig['max_commit_latency']} cycles over "
                     f"{fig['commits']} commits (target 1)")
    with capsys.disabled():
        print(f"\n[make test] top bench, {testcase}: " + "; ".join(parts))
    return fig


def test_reset_values():
    _run("reset_values", 1)


def test_random_initial_state():
    # The same reset checks from another random initial state of every flop and the ring.
    _run("reset_values", 977)


def test_register_access():
    _run("register_access", 2)


def test_slave_errors():
    _run("slave_errors", 3)


def test_target_capture_no_loss(capsys):
    fig = _run_with_figures("target_capture_no_loss", 4, capsys, ("capture", "trigger"))
    assert fig["capture_cycles"] >= 3 * 1024 and fig["lost"] == 0
    assert fig["captured"] == fig["capture_cycles"]


def test_target_trigger_latency(capsys):
    fig = _run_with_figures("target_trigger_latency", 5, capsys, ("trigger",))
    assert fig["fires"] >= 8 and fig["max_fire_latency"] <= 2


def test_target_commit_latency(capsys):
    fig = _run_with_figures("target_commit_latency", 6, capsys, ("commit",))
    assert fig["commits"] >= 8 and fig["max_commit_latency"] <= 1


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


def test_random_lockstep(capsys):
    fig = _run_with_figures("random_lockstep", 14, capsys,
                            ("capture", "trigger", "commit"))
    assert fig["lost"] == 0 and fig["captured"] == fig["capture_cycles"] > 0
    assert fig["max_fire_latency"] <= 2 and fig["max_commit_latency"] <= 1


def test_watchdog():
    _run("watchdog", 15)


def test_idle_without_auto_arm():
    _run("idle_without_auto_arm", 16, parameters={"AUTO_ARM": 0}, build_name="top_noarm")


def test_readout_bit_exact():
    _run("readout_bit_exact", 17)


def test_trace_read_running():
    _run("trace_read_running", 18)


def test_interrupts():
    _run("interrupts", 19)


def test_sticky_w1c():
    _run("sticky_w1c", 20)


def test_fault_pin():
    _run("fault_pin", 21)


def test_first_fault_record():
    _run("first_fault_record", 22)


def test_commit_landing_cycle():
    _run("commit_landing_cycle", 23)


def test_good_commands_no_error():
    _run("good_commands_no_error", 24)


def test_grant_low_after_reset():
    _run("grant_low_after_reset", 25)


def test_slave_error_count_saturation():
    _run("slave_error_count_saturation", 26)


def test_capture_mode_window_faults():
    _run("capture_mode_window_faults", 27)


def test_stale_read_first_fault():
    _run("stale_read_first_fault", 28)


def test_stale_read_pushed_out():
    _run("stale_read_pushed_out", 29)


def test_raw_filter_commit_newest_data():
    _run("raw_filter_commit_newest_data", 39)


def test_raw_filter_commit_stale_data():
    _run("raw_filter_commit_stale_data", 40)


def test_raw_window_move_keeps_newest():
    _run("raw_window_move_keeps_newest", 41)


def test_raw_filter_random():
    _run("raw_filter_random", 42)


def test_orphan_first_fault_fields():
    _run("orphan_first_fault_fields", 30)


def test_time_base_loads():
    _run("time_base_loads", 31)


def test_time_atomic_read_carry():
    _run("time_atomic_read_carry", 32)


def test_times_in_full():
    _run("times_in_full", 33)


def test_record_times_rebuilt():
    _run("record_times_rebuilt", 34)


def test_time_load_lo_register():
    _run("time_load_lo_register", 35)


def test_time_load_during_capture():
    _run("time_load_during_capture", 36)


def test_depth64_capture_readout():
    _run("depth64_capture_readout", 37, parameters={"TRACE_DEPTH": 64}, build_name="top_d64")


def test_depth64_pre_equals_depth_wrap():
    _run("depth64_pre_equals_depth_wrap", 38, parameters={"TRACE_DEPTH": 64},
         build_name="top_d64")


def _package_constants():
    """Integer localparams of survey_probe_pkg, by name (expressions of other constants
    evaluated; one that cannot be evaluated fails the check)."""
    text = (RTL / "survey_probe_pkg.sv").read_text()
    exprs = dict(re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*([^;]+);", text))
    values = {}

    def value(name, depth=0):
        if name in values:
            return values[name]
        expr = exprs[name].strip()
        if depth > 8:
            raise AssertionError(f"package constant {name}: {expr} does not resolve")
        expr = re.sub(r"'h([0-9A-Fa-f_]+)", lambda m: str(int(m.group(1).replace("_", ""), 16)),
                      expr)
        expr = re.sub(r"[A-Za-z_]\w*", lambda m: str(value(m.group(0), depth + 1)), expr)
        if not re.fullmatch(r"[0-9+\-*/() ]+", expr):
            raise AssertionError(f"package constant {name}: cannot evaluate {exprs[name]}")
        values[name] = int(eval(expr))  # digits and arithmetic only, checked above
        return values[name]

    return exprs, value


def test_register_fields_match_package():
    """Every register field of the map (the model's table, typed from the specification) has
    the same _LSB and _W in the package, and the package names no field the map lacks."""
    from sp_model import defs
    exprs, value = _package_constants()
    package_fields = {name[:-4] for name in exprs if name.endswith("_LSB")}
    model_fields = {f"{reg}_{field}": pos for reg, fields in defs.REG_FIELDS.items()
                    for field, pos in fields.items()}
    bad = sorted(package_fields ^ set(model_fields))
    assert not bad, f"register fields named in only one of package and register map: {bad}"
    for name, (lsb, width) in sorted(model_fields.items()):
        got = (value(name + "_LSB"), value(name + "_W"))
        assert got == (lsb, width), f"{name}: package (LSB, W) {got}, register map {(lsb, width)}"
