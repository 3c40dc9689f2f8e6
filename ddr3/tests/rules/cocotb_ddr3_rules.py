"""Rules unit bench (tap, decode, mode, rules): directed limit cases, legal and random traffic."""

import random

import cocotb

from ddr3_model.decode import Slot
from ddr3_model.defs import BL_OTF, FAULT_NAMES, default_config
from ddr3_model.legal_ctrl import LegalController
from ddr3_model.scenarios import (RULE_MAKERS, burst_cases, refresh_cases, rule_cases,
                                  state_cases, trtw_chop_cases)
from ddr3_rules_env import Mismatch, RulesEnv

SEED = 11


async def run_cases(env: RulesEnv, cases, what: str):
    """Run each case after its DRAM reset (or after rst_ni alone); check the case's intent
    against the model too."""
    intent_errors = []
    for case in cases:
        if case.schedule.rst_only:
            # Compare the last cycles of the previous case, then reset the checker alone.
            await env.flush()
            await env.reset_in_operation()
        seen = []
        for slots, reset_n, cfg in case.schedule.build():
            await env.cycle_step(slots, reset_n, cfg)
            fault, viol, _ = env.expected[-1]
            if fault:
                seen.append((fault, viol))
        codes = 0
        for fault, _ in seen:
            codes |= fault
        if case.code is None:
            if codes:
                intent_errors.append(f"{case.name}: legal case, model gives {codes:#x}")
        elif codes != 1 << case.code:
            intent_errors.append(f"{case.name}: model gives {codes:#x}, intent "
                                 f"{FAULT_NAMES[case.code]}")
        elif case.shortfall and seen[0][1].shortfall != case.shortfall:
            intent_errors.append(f"{case.name}: model shortfall {seen[0][1].shortfall}")
    await env.flush()
    if intent_errors:
        raise Mismatch(f"{what}: case intent: {intent_errors[:3]}")
    env.check(what)


def _make_rule_test(maker):
    name = maker.__name__.replace("make_", "rule_")

    async def rule_test(dut):
        env = RulesEnv(dut)
        await env.start()
        family = maker.__name__.replace("make_", "")
        cases = [c for c in rule_cases(env.phases, env.ranks) if c.family == family]
        assert cases, f"no cases for {name}"
        await run_cases(env, cases, name)

    rule_test.__name__ = name
    rule_test.__qualname__ = name
    return cocotb.test(name=name)(rule_test)


for _maker in RULE_MAKERS:
    globals()[_maker.__name__.replace("make_", "rule_")] = _make_rule_test(_maker)


@cocotb.test()
async def state_and_mode_cases(dut):
    """Bank-state, reserved-encoding, CKE-low, power-down, self-refresh and MRS mode cases."""
    env = RulesEnv(dut)
    await env.start()
    await run_cases(env, state_cases(env.phases, env.ranks), "state_and_mode_cases")


@cocotb.test()
async def burst_term_cases(dut):
    """tWR (PRE, PREA), tRP after a WRA (ACT, REF), tWTR and read-to-write turnaround at
    L - 1 and L with on-the-fly bursts chopped by A12 (timed as BL8) and with BC4 fixed,
    across DFI cycles and within one; the burst term kept across an MRS that changes MR0's
    burst length."""
    env = RulesEnv(dut)
    await env.start()
    await run_cases(env, burst_cases(env.phases, env.ranks), "burst_term_cases")


@cocotb.test()
async def trtw_chop_cases_all_slots(dut):
    """An MRS to MR0 (on the fly, or BC4 fixed), ACT, RD with A12 low or high, then a WR at the
    READ-to-WRITE limit and one nCK short: burst term 2 for a RD chopped on the fly or by BC4
    fixed, 4 with A12 high; CL 11 to 14 and the RD in every slot give every slot pair."""
    env = RulesEnv(dut)
    await env.start()
    cases = trtw_chop_cases(env.phases, env.ranks)
    pairs = {(case.slot_q, (max(case.schedule.commands) + case.schedule.offset()) % env.phases)
             for case in cases}
    if len(pairs) != env.phases ** 2:
        raise Mismatch(f"trtw_chop cases cover slot pairs {sorted(pairs)} only")
    await run_cases(env, cases, "trtw_chop_cases_all_slots")


@cocotb.test()
async def refresh_arm_cases(dut):
    """The refresh gap armed by the first ACT after rst_ni alone (fault at 9 x tREFI + 1, none
    for a REF at 9 x tREFI), not by an initialisation longer than 9 x tREFI after a DRAM reset
    or rst_ni; ACTs in a gap armed by a REF or an SRX restart nothing; one rank of two."""
    env = RulesEnv(dut)
    await env.start()
    await run_cases(env, refresh_cases(env.phases, env.ranks), "refresh_arm_cases")


def _config_variants(rng: random.Random):
    base = default_config()
    yield base.copy(t_refi=400, t_rfc=120, t_xs=130)
    yield base.copy(t_refi=300, t_rfc=60, t_xs=70, t_rcd=7, t_rp=6, t_ras=15, t_rc=21,
                    t_faw=14, t_rrd=3, t_wtr=3, t_ccd=4, al_mode=1)
    yield base.copy(t_refi=350, t_rfc=90, t_xs=100, cl=6, cwl=5, nwr=16, t_wr=14,
                    bl_mode=1)


@cocotb.test()
async def legal_traffic(dut):
    """Random legal traffic of every command; every rule met, often at its boundary: no fault."""
    env = RulesEnv(dut)
    await env.start()
    rng = random.Random(SEED)
    cycles = {1: 12000, 2: 8000, 4: 5000}[env.phases]
    for variant, cfg in enumerate(_config_variants(rng)):
        ctrl = LegalController(env.phases, env.ranks, cfg, seed=SEED + variant,
                               row_w=env.row_w)
        # A DRAM reset first, as the controller starts from one.
        await env.cycle_step([Slot(cke=0, cs_n=(1 << env.ranks) - 1)] * env.phases, 0, cfg)
        ctrl.dram_reset()
        for _ in range(cycles):
            slots = ctrl.next_cycle()
            await env.cycle_step(slots, 1, cfg)
            if env.expected[-1][0]:
                raise Mismatch(f"legal traffic faults in the model: {env.expected[-1][1]} "
                               f"at cycle {env.cycle}")
        dut._log.info("variant %d: %s, boundary hits %d", variant, sorted(ctrl.issued.items()),
                      ctrl.boundary_hits)
    await env.flush()
    env.check("legal_traffic")


@cocotb.test()
async def legal_traffic_chopped_reads(dut):
    """Random legal traffic on the fly (no MRS, so the mode stays), RDs chopped by A12 low
    followed by WRs as early as the read-to-write term 2 allows: no fault."""
    env = RulesEnv(dut)
    await env.start()
    cfg = default_config().copy(t_refi=400, t_rfc=120, t_xs=130, bl_mode=BL_OTF)
    ctrl = LegalController(env.phases, env.ranks, cfg, seed=SEED + 17, row_w=env.row_w,
                           features={"ap", "prea", "bc4", "nop", "zq", "pd", "sr"},
                           chopped_rd=True)
    await env.cycle_step([Slot(cke=0, cs_n=(1 << env.ranks) - 1)] * env.phases, 0, cfg)
    ctrl.dram_reset()
    for _ in range({1: 6000, 2: 4000, 4: 3000}[env.phases]):
        await env.cycle_step(ctrl.next_cycle(), 1, cfg)
        if env.expected[-1][0]:
            raise Mismatch(f"legal traffic faults in the model: {env.expected[-1][1]} "
                           f"at cycle {env.cycle}")
    await env.flush()
    if not ctrl.chopped_rd_to_wr:
        raise Mismatch("no WR at the read-to-write limit of a chopped RD")
    dut._log.info("WRs at the read-to-write limit of a chopped RD: %d", ctrl.chopped_rd_to_wr)
    env.check("legal_traffic_chopped_reads")


@cocotb.test()
async def commit_under_traffic(dut):
    """Limits change between two commands of one rule while legal traffic runs: the new set
    applies from the next D cycle, at one edge."""
    env = RulesEnv(dut)
    await env.start()
    cfg = default_config().copy(t_refi=400, t_rfc=120, t_xs=130)
    ctrl = LegalController(env.phases, env.ranks, cfg, seed=SEED + 7, row_w=env.row_w)
    await env.cycle_step([Slot(cke=0, cs_n=(1 << env.ranks) - 1)] * env.phases, 0, cfg)
    ctrl.dram_reset()
    rng = random.Random(SEED + 7)
    stricter = cfg.copy(t_rcd=13, t_rp=13, t_ras=30, t_rc=43, t_rrd=6, t_faw=27, t_wtr=7)
    looser = cfg.copy(t_rcd=9, t_rp=9, t_ras=24, t_rc=33, t_rrd=4, t_faw=20, t_wtr=5)
    current = cfg
    for cycle in range(4000):
        if cycle % 500 == 250:
            current = rng.choice([stricter, looser, cfg])
        await env.cycle_step(ctrl.next_cycle(), 1, current)
    await env.flush()
    env.check("commit_under_traffic")


@cocotb.test()
async def random_commands(dut):
    """Unconstrained random slots (every encoding, CKE toggles, DRAM resets): design = model."""
    env = RulesEnv(dut)
    await env.start()
    rng = random.Random(SEED + 3)
    all_ranks = (1 << env.ranks) - 1
    cfg = default_config().copy(t_rcd=3, t_rp=3, t_ras=5, t_rc=7, t_rfc=9, t_mod=4, t_mrd=2,
                                t_zqinit=9, t_zqoper=7, t_zqcs=5, t_xs=6, t_xsdll=8,
                                t_refi=12, t_faw=9, t_rrd=2)
    cke = all_ranks
    for cycle in range(6000):
        slots = []
        for _ in range(env.phases):
            if rng.random() < 0.05:
                cke ^= 1 << rng.randrange(env.ranks)
            if rng.random() < 0.5:
                slots.append(Slot(cke=cke, cs_n=all_ranks))
                continue
            address = rng.getrandbits(env.row_w)
            bank = rng.getrandbits(3)
            if rng.random() < 0.5:
                bank &= 3
                address &= 0x1E7F if rng.random() < 0.5 else 0xFFFF
            slots.append(Slot(cke=cke, cs_n=all_ranks & ~rng.randrange(1, all_ranks + 1),
                              ras_n=rng.getrandbits(1), cas_n=rng.getrandbits(1),
                              we_n=rng.getrandbits(1), bank=bank, address=address))
        reset_n = 0 if rng.random() < 0.002 else 1
        if cycle % 1500 == 700:
            cfg = cfg.copy(fault_en=rng.getrandbits(len(FAULT_NAMES)),
                           bl_mode=rng.randrange(3), al_mode=rng.randrange(3))
        await env.cycle_step(slots, reset_n, cfg)
    await env.flush()
    env.check("random_commands")


@cocotb.test()
async def reset_in_operation(dut):
    """rst_ni pulses while legal traffic runs: the checker restarts from UNKNOWN banks and
    saturated counters and raises no false alarm."""
    env = RulesEnv(dut)
    await env.start()
    cfg = default_config().copy(t_refi=400, t_rfc=120, t_xs=130)
    ctrl = LegalController(env.phases, env.ranks, cfg, seed=SEED + 9, row_w=env.row_w,
                           features={"ap", "prea", "bc4"})
    await env.cycle_step([Slot(cke=0, cs_n=(1 << env.ranks) - 1)] * env.phases, 0, cfg)
    ctrl.dram_reset()
    for cycle in range(3000):
        if cycle in (900, 2100):
            await env.reset_in_operation()
        await env.cycle_step(ctrl.next_cycle(), 1, cfg)
    await env.flush()
    env.check("reset_in_operation")


@cocotb.test()
async def perturbed_traffic(dut):
    """Legal traffic with commands one nCK early now and then: violations of one nCK of many
    rules in the middle of realistic traffic, design = model in every cycle."""
    env = RulesEnv(dut)
    await env.start()
    cfg = default_config().copy(t_refi=400, t_rfc=120, t_xs=130)
    ctrl = LegalController(env.phases, env.ranks, cfg, seed=SEED + 13, row_w=env.row_w,
                           p_violate=0.05)
    await env.cycle_step([Slot(cke=0, cs_n=(1 << env.ranks) - 1)] * env.phases, 0, cfg)
    ctrl.dram_reset()
    for _ in range({1: 8000, 2: 6000, 4: 4000}[env.phases]):
        await env.cycle_step(ctrl.next_cycle(), 1, cfg)
    await env.flush()
    if len(env.faults_seen) < 5:
        raise Mismatch(f"perturbed traffic hit only {sorted(env.faults_seen)}")
    env.check("perturbed_traffic")
