"""Top-level bench of ddr3_timing_checker at the further parameter sets: a short legal run with
the whole history read back, perturbed traffic, the rules on the highest rank, and a start
without reset from time 0."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge

from cocotb_ddr3_top import LegalSource, ScheduleSource, commit, read_record, start
from ddr3_model import top as T
from ddr3_model.decode import Slot
from ddr3_model.defs import FAULT_NAMES, NUM_FAULTS, default_config
from ddr3_model.legal_ctrl import LegalController
from ddr3_model.scenarios import rule_cases
from ddr3_top_env import Mismatch, TopEnv

SEED = 9
# Cycles of random state with rst_ni high before the first reset.
NO_RESET_CYCLES = 40
# Cycle budget for the post-trigger entries of a SW_TRIGGER.
FREEZE_WAIT = 20000


def traffic_config(env: TopEnv):
    return default_config(env.depth).copy(t_refi=400, t_rfc=120, t_xs=130)


async def legal_start(env: TopEnv, seed: int, p_violate: float = 0.0) -> LegalController:
    """Commit the traffic limits, a DRAM reset cycle, then the controller drives every cycle."""
    cfg = traffic_config(env)
    await commit(env, cfg)
    ctrl = LegalController(env.phases, env.ranks, cfg, seed=seed, row_w=env.row_w,
                           p_violate=p_violate)
    await env.cycle([Slot(cke=0, cs_n=env.all_ranks)] * env.phases, 0, 0)
    ctrl.dram_reset()
    env.source = LegalSource(ctrl)
    return ctrl


async def run_traffic(env: TopEnv, cycles: int, seen: dict):
    """`cycles` cycles of the current source; the ranks and codes of the model's violations
    and the ranks that got a command are collected in `seen`."""
    for _ in range(cycles):
        await env.cycle()
        e_item = env.model.last_e
        if e_item is None:
            continue
        decoded, enabled, viol, _ = e_item
        for dec in decoded:
            if dec.valid:
                seen.setdefault("cmd_ranks", set()).update(
                    rank for rank in range(env.ranks) if dec.rank_mask >> rank & 1)
        if enabled:
            seen.setdefault("viol_ranks", set()).add(viol.rank)
            seen.setdefault("codes", set()).update(
                code for code in range(NUM_FAULTS) if enabled >> code & 1)


async def read_history(env: TopEnv):
    for index in range(env.model.hist_valid()):
        for word in range(env.model.words):
            await env.read(env.model.base + index * env.model.words + word)


@cocotb.test()
async def param_legal_run(dut):
    """Identification words, then legal traffic to every rank long enough to wrap the history
    several times: no fault; SW_TRIGGER, and every entry of the full ring read back."""
    env = await start(dut)
    for addr in (T.REG_MAGIC, T.REG_VERSION, T.REG_PARAM, T.REG_PARAM_DEPTH,
                 T.REG_PARAM_HIST_BASE, T.REG_PARAM_CODES):
        await env.read(addr)
    ctrl = await legal_start(env, SEED)
    seen = {}
    await run_traffic(env, {1: 3000, 2: 2000, 4: 1200}[env.phases], seen)
    if env.model.sticky or env.latencies or env.model.record is not None:
        raise Mismatch(f"legal traffic raised a fault: {env.model.record}")
    if seen.get("cmd_ranks", set()) != set(range(env.ranks)):
        raise Mismatch(f"commands reached ranks {sorted(seen.get('cmd_ranks', ()))} only")
    if env.model.written < 2 * env.depth:
        raise Mismatch(f"only {env.model.written} history entries, the ring holds {env.depth}")
    await env.write(T.REG_COMMAND, T.CMD_SW_TRIGGER)
    # The traffic writes the post-trigger entries: on until the ring freezes.
    for _ in range(FREEZE_WAIT):
        if env.model.hist_state == T.FROZEN:
            break
        await run_traffic(env, 1, seen)
    await run_traffic(env, 8, seen)
    env.source = None
    for addr in (T.REG_STATUS, T.REG_HIST_VALID, T.REG_HIST_WPTR, T.REG_HIST_TRIG):
        await env.read(addr)
    if env.model.hist_state != T.FROZEN or env.model.hist_valid() != env.depth:
        raise Mismatch(f"history not frozen full: state {env.model.hist_state}, "
                       f"{env.model.hist_valid()} of {env.depth}")
    await read_history(env)
    await env.read(env.model.base + env.depth * env.model.words)  # beyond the ring: error
    dut._log.info("controller: %s, boundary hits %d", sorted(ctrl.issued.items()),
                  ctrl.boundary_hits)
    env.check("param_legal_run")


@cocotb.test()
async def param_perturbed_run(dut):
    """Legal traffic with commands one nCK early now and then: every violation's trig_o,
    record, counters and sticky bits as the model's; the frozen history read back; REARM
    and CLEAR between two rounds; violations on more than one rank."""
    env = await start(dut)
    await env.write(T.REG_IRQ_ENABLE, 0x1F)
    await legal_start(env, SEED + 1, p_violate=0.03)
    seen = {}
    frozen_reads = 0
    for _ in range(2):
        # Reads go on while traffic runs; the history is read once frozen.
        await run_traffic(env, {1: 1500, 2: 1000, 4: 700}[env.phases], seen)
        await read_record(env)
        for code in range(NUM_FAULTS):
            await env.read(T.REG_FAULT_COUNT0 + code)
        await env.read(T.REG_HIST_VALID)
        await env.read(T.REG_HIST_TRIG)
        if env.model.hist_state == T.FROZEN:
            frozen_reads += 1
            await read_history(env)
        await env.write(T.REG_COMMAND, T.CMD_REARM)
        await env.write(T.REG_COMMAND, T.CMD_CLEAR)
        await env.write(T.REG_FAULT_STICKY, 0xFFFFFF)
        await env.read(T.REG_IRQ_PENDING)
    env.source = None
    await env.idle(6)
    if len(env.latencies) < 10:
        raise Mismatch(f"perturbed traffic: only {len(env.latencies)} violations")
    if not frozen_reads:
        raise Mismatch("perturbed traffic: the history never froze before its readout")
    if len(seen.get("viol_ranks", ())) < 2:
        raise Mismatch(f"violations on ranks {sorted(seen.get('viol_ranks', ()))} only")
    dut._log.info("violations: %d, ranks %s, codes %s", len(env.latencies),
                  sorted(seen["viol_ranks"]), [FAULT_NAMES[c] for c in sorted(seen["codes"])])
    env.check("param_perturbed_run")


def _swap_rank(mask: int, top: int) -> int:
    """Rank 0 and rank `top` exchanged in a rank mask."""
    low, high = mask & 1, (mask >> top) & 1
    return (mask & ~(1 | (1 << top))) | high | (low << top)


def top_rank_cases(phases: int, ranks: int, depth: int) -> list:
    """The directed timing cases of the default limits with the earlier event in slot 0 and of
    the small limits with it in every slot, with rank 0 and the highest rank exchanged. A case
    whose limits the COMMIT validation rejects cannot run through the register port: left
    out."""
    top = ranks - 1
    cases = []
    for case in rule_cases(phases, ranks, depth):
        if not (case.name.endswith(("_dflt0_q0_short", "_dflt0_q0_at"))
                or "_small0_" in case.name):
            continue
        if T.validate(case.schedule.cfg, depth):
            continue
        sched = case.schedule
        sched.commands = {time: (cmd, _swap_rank(mask, top), bank, addr, ap, a12)
                          for time, (cmd, mask, bank, addr, ap, a12) in sched.commands.items()}
        cke = {}
        for rank, events in sched.cke.items():
            cke[top if rank == 0 else 0 if rank == top else rank] = events
        sched.cke = cke
        cases.append(case)
    return cases


@cocotb.test()
async def param_top_rank_rules(dut):
    """The timing rules on the highest rank: each directed case of the default limits (earlier
    event in slot 0) and of the small limits (earlier event in every slot, pairs inside one
    DFI cycle where the limit allows) at L - 1 (one fault, its record on the highest rank, its
    shortfall) and at L (none)."""
    env = await start(dut)
    top = env.ranks - 1
    cases = top_rank_cases(env.phases, env.ranks, env.depth)
    if not cases:
        raise Mismatch("no directed case with limits the COMMIT validation accepts")
    for case in cases:
        env.source = None
        if case.schedule.rst_only:
            await env.reset_in_operation()
        if case.schedule.cfg != env.model.active:
            await commit(env, case.schedule.cfg)
            await env.write(T.REG_COMMAND, T.CMD_CLEAR)
        source = ScheduleSource(env, case.schedule.build())
        env.source = source
        while not source.done():
            await env.cycle()
        await env.idle(4)
        await read_record(env)
        want = env.model.record
        if case.code is None and want is not None:
            raise Mismatch(f"{case.name}: legal case, model record {want}")
        if case.code is not None:
            if want is None or want.code != case.code:
                raise Mismatch(f"{case.name}: model record {want}, intent "
                               f"{FAULT_NAMES[case.code]}")
            if case.shortfall and want.shortfall != case.shortfall:
                raise Mismatch(f"{case.name}: model shortfall {want.shortfall}, intent "
                               f"{case.shortfall}")
            if want.rank != top:
                raise Mismatch(f"{case.name}: model record on rank {want.rank}, not {top}")
            await env.read(T.REG_FAULT_COUNT0 + case.code)
        await env.write(T.REG_COMMAND, T.CMD_CLEAR)
        await env.idle(2)
        if env.errors:
            raise Mismatch(f"{case.name}: {env.errors[0]}")
    env.source = None
    await env.idle(4)
    dut._log.info("%d cases on rank %d, %d violations", len(cases), top, len(env.latencies))
    env.check("param_top_rank_rules")


@cocotb.test()
async def no_reset_start(dut):
    """No reset from time 0: random initial state with rst_ni high and the clock running for
    some cycles, then rst_ni and a short legal run compared with the model."""
    dut.rst_ni.value = Immediate(1)
    env = TopEnv(dut)
    env.idle_cke = env.all_ranks
    rng = random.Random(SEED)
    slot_bits = len(dut.dfi_slot_i)
    req_bits = len(dut.slv_req_i)
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    # Random pins on every port while the block runs from its random state.
    for _ in range(NO_RESET_CYCLES):
        dut.dfi_slot_i.value = rng.getrandbits(slot_bits)
        dut.dfi_reset_n_i.value = rng.getrandbits(1)
        dut.trig_i.value = rng.getrandbits(1)
        dut.slv_req_i.value = rng.getrandbits(req_bits)
        await FallingEdge(dut.clk_i)
    await env._hold_reset(3)
    await env.idle(2)
    for addr in (T.REG_MAGIC, T.REG_STATUS, T.REG_HIST_VALID, T.REG_FAULT_STICKY):
        await env.read(addr)
    await legal_start(env, SEED + 2)
    await run_traffic(env, 600, {})
    env.source = None
    await read_record(env)
    if env.model.sticky or env.latencies:
        raise Mismatch(f"legal traffic after the first reset raised a fault: {env.model.record}")
    env.check("no_reset_start")
