"""System bench cases: legal traffic on all three instruments, a violation injected at one
(each in turn), two close together at two, each case at its own set of clock periods."""

import json
import os

import cocotb
from cocotb.triggers import Timer

from system_env import (AX, DD, PORT_NAMES, SP, AxDomain, DdDomain, EdgeLog, SpDomain,
                        SystemMismatch, axi4_params, now_ps, start_clocks)
from xtrig_env import MatrixDomain

SEED = int(os.environ.get("SYSTEM_SEED", "3"))
SP_DEPTH = 64
DD_PARAMS = (2, 1, 16, 16)
AX_PARAMS = axi4_params(depth=16)
# Wall-clock guard of one case, in simulated time.
CASE_LIMIT_PS = 40_000_000


def _periods(sp, dd, ax, xt):
    return {"sp": sp, "dd": dd, "ax": ax, "xt": xt}


async def run_case(dut, name, periods, injections, seed, reset_port=None):
    """injections: (port, delay in ps) per injected violation, the first's delay counted from
    the end of the lead-in, each further one's from the previous injector's trig_o."""
    case_start = now_ps()
    phases = await start_clocks(dut, periods, seed)
    doms = [SpDomain(dut, periods["sp"], seed + 1, SP_DEPTH),
            DdDomain(dut, periods["dd"], seed + 2, DD_PARAMS),
            AxDomain(dut, periods["ax"], seed + 3, AX_PARAMS)]
    matrix = MatrixDomain(dut, periods, phases, seed + 4)
    injectors = [port for port, _ in injections]
    clocks = {SP: periods["sp"], DD: periods["dd"], AX: periods["ax"]}
    trig_o = {SP: EdgeLog(dut.sp_trig_o, clocks[SP]), DD: EdgeLog(dut.dd_trig_o, clocks[DD]),
              AX: EdgeLog(dut.ax_trig_o, clocks[AX])}
    trig_i = {SP: EdgeLog(dut.sp_trig_i_o, clocks[SP]), DD: EdgeLog(dut.dd_trig_i_o, clocks[DD]),
              AX: EdgeLog(dut.ax_trig_i_o, clocks[AX])}
    fault_o = {SP: EdgeLog(dut.sp_fault_o, clocks[SP]), DD: EdgeLog(dut.dd_fault_o, clocks[DD]),
               AX: EdgeLog(dut.ax_fault_o, clocks[AX])}
    for log in list(trig_o.values()) + list(trig_i.values()) + list(fault_o.values()):
        cocotb.start_soon(log.watch())
    state = {"ready": set(), "readout": False, "done": False}
    results = {}
    moments = {}

    async def life(dom):
        await dom.start(receiver=dom.port not in injectors)
        state["ready"].add(dom.port)
        while not state["readout"]:
            if dom.port == state.get("restart"):
                await dom.restart()
                state["restart"] = None
            await dom.tick()
        await dom.quiesce()
        moment = dom.moment(dom.port in injectors)
        if moment is None:
            raise SystemMismatch(f"{name}: {dom.name}: no moment (no violation injected and no "
                               "trig_i seen)")
        moments[dom.port] = moment
        results[dom.port] = await dom.readout(moment)
        # Legal traffic again until the matrix has been read: every cycle stays compared with
        # the model, and an idle interface raises no fault of its own (a DRAM owed refreshes).
        dom.resume()
        while not state["done"]:
            await dom.tick()

    tasks = [cocotb.start_soon(life(dom)) for dom in doms]
    matrix_task = cocotb.start_soon(matrix.start())
    while len(state["ready"]) < 3 or not matrix_task.done():
        await Timer(20, unit="ns")
        if now_ps() > case_start + CASE_LIMIT_PS:
            raise SystemMismatch(f"{name}: start-up not done within {CASE_LIMIT_PS} ps")
    await matrix_task
    # Lead-in: the legal traffic runs on every instrument for a while.
    await Timer(1500, unit="ns")
    for dom in doms:
        if dom.frozen():
            raise SystemMismatch(f"{name}: {dom.name} froze on legal traffic")
        if any(rise < now_ps() for rise in trig_o[dom.port].rises):
            raise SystemMismatch(f"{name}: {dom.name} raised trig_o on legal traffic")
    if reset_port is not None:
        # One instrument reset in operation and configured again while the others run; then a
        # second lead-in.
        state["restart"] = reset_port
        while state["restart"] is not None:
            await Timer(20, unit="ns")
        await Timer(1000, unit="ns")
    start = now_ps()
    # The first violation at once; each further one `delay` ps after the previous injector's
    # trig_o has risen, so that the order of the violations is the order of the list.
    previous = None
    for port, delay in injections:
        if previous is None:
            doms[port].inject_at_ps = start + delay
        else:
            while trig_o[previous].first_after(start) is None:
                await Timer(1, unit="ns")
                if now_ps() > start + CASE_LIMIT_PS:
                    raise SystemMismatch(f"{name}: no trig_o from {doms[previous].name}")
            doms[port].inject_at_ps = trig_o[previous].first_after(start) + delay
        previous = port
    while not all(dom.frozen() for dom in doms):
        await Timer(20, unit="ns")
        if now_ps() > start + CASE_LIMIT_PS:
            raise SystemMismatch(f"{name}: not frozen within {CASE_LIMIT_PS} ps: " + ", ".join(
                f"{dom.name} {'frozen' if dom.frozen() else 'recording'}" for dom in doms))
    await Timer(200, unit="ns")
    state["readout"] = True
    while len(results) < 3:
        await Timer(20, unit="ns")
        if now_ps() > start + 2 * CASE_LIMIT_PS:
            raise SystemMismatch(f"{name}: instrument readouts not done")
    log = await matrix.readout()
    state["done"] = True
    for task in tasks:
        await task
    figures = check_system(name, periods, injectors, doms, trig_o, trig_i, fault_o, results,
                           matrix, log)
    write_figures(name, figures)


def check_system(name, periods, injectors, doms, trig_o, trig_i, fault_o, results, matrix,
                 log):
    """The cross-trigger checks of one case; returns its figures and a summary line."""
    # The bench's own clock account: every flop output it logged changed at an edge of its
    # clock as the bench computes them.
    for logs in (trig_o, trig_i, fault_o):
        for port, edge_log in logs.items():
            for rise in edge_log.rises:
                if not matrix.port_edges[port].is_edge(rise):
                    raise SystemMismatch(f"{name}: a rise at {rise} ps of {PORT_NAMES[port]} is "
                                       "on no edge of its clock as the bench computes them")
    for dom in doms:
        if dom.port not in injectors and dom.sticky():
            raise SystemMismatch(f"{name}: {dom.name} injected nothing and holds sticky faults "
                               f"{dom.sticky():#x}: legal traffic raised a fault")
    src_edge = {}
    for port in injectors:
        first = trig_o[port].first_after(matrix.armed_ps)
        if first is None:
            raise SystemMismatch(f"{name}: {doms[port].name}: no trig_o after its violation")
        src_edge[port] = first
    figures = {"case": name, "periods_ps": periods,
               "injectors": [PORT_NAMES[p] for p in injectors],
               "history": {PORT_NAMES[p]: results[p] for p in sorted(results)}}
    figures.update(matrix.check(name, injectors, src_edge, trig_i, trig_o, fault_o, log))
    ratio = "/".join(f"{periods[n] / 1000:.1f}" for n in ("sp", "dd", "ax", "xt"))
    hist = ", ".join(f"{PORT_NAMES[p]} {r['before']} before + {r['after']} from the moment"
                     for p, r in sorted(results.items()))
    lat = ", ".join(f"{n} {v} ps" for n, v in figures["trig_i_latency_ps"].items())
    figures["summary"] = (
        f"clocks sp/ddr3/axi4/matrix {ratio} ns; first {figures['log_first']['port']} at "
        f"matrix time {figures['log_first']['time']} as predicted; first-event order "
        f"{' < '.join(figures['first_event_order'])}; trig_i after trig_o: {lat} "
        f"(worst {figures['worst_latency_of_bound']:.0%} of 3 Ts + 3 Tc + 3 Td); frozen "
        f"histories read over each slave: {hist}; every trig_o/fault_o edge delivered or "
        "merged")
    return figures


def write_figures(name, figures):
    path = os.environ.get("SYSTEM_FIGURES_DIR")
    cocotb.log.info("figures of %s: %s", name, figures)
    if path:
        with open(os.path.join(path, f"figures_{name}.json"), "w") as handle:
            json.dump(figures, handle)


# Each case: its clock periods (ps) and its injections. The periods are unrelated to each
# other; later cases change the ratios, with the matrix clock faster and slower than the ports.
@cocotb.test()
async def inject_survey_probe(dut):
    await run_case(dut, "inject_survey_probe", _periods(2000, 2700, 3300, 2300),
                   [(SP, 0)], SEED)


@cocotb.test()
async def inject_ddr3(dut):
    await run_case(dut, "inject_ddr3", _periods(2000, 2700, 3300, 2300), [(DD, 0)], SEED + 10)


@cocotb.test()
async def inject_axi4(dut):
    await run_case(dut, "inject_axi4", _periods(3100, 2000, 4400, 1900), [(AX, 0)], SEED + 20)


@cocotb.test()
async def two_close_ddr3_axi4(dut):
    await run_case(dut, "two_close_ddr3_axi4", _periods(2900, 2100, 3700, 2600),
                   [(DD, 0), (AX, 8_000)], SEED + 30)


@cocotb.test()
async def two_close_axi4_survey_probe(dut):
    await run_case(dut, "two_close_axi4_survey_probe", _periods(2300, 4100, 2000, 5300),
                   [(AX, 0), (SP, 6_000)], SEED + 40)


# The ends of the targeted ratio range: the matrix clock near 4 times slower than the ports,
# and near 4 times faster.
@cocotb.test()
async def inject_ddr3_slow_matrix(dut):
    await run_case(dut, "inject_ddr3_slow_matrix", _periods(2000, 2200, 2400, 7800), [(DD, 0)],
                   SEED + 50)


@cocotb.test()
async def inject_axi4_fast_matrix(dut):
    await run_case(dut, "inject_axi4_fast_matrix", _periods(7600, 6200, 7900, 2000), [(AX, 0)],
                   SEED + 60)


# survey_probe reset in operation (its matrix port with it), then a violation at the DDR3
# checker: the port comes up again and takes its trig_i like the others.
@cocotb.test()
async def reset_survey_probe_then_ddr3(dut):
    await run_case(dut, "reset_survey_probe_then_ddr3", _periods(2100, 3000, 2500, 2700),
                   [(DD, 0)], SEED + 70, reset_port=SP)
