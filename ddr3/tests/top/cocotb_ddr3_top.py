"""Top-level bench of ddr3_timing_checker: every rule through the whole pipeline with its
first-violation record, legal traffic, history freeze and readout, register errors, COMMIT,
external trigger, time base, reset in operation, cover points."""

import os
import random

import cocotb

from ddr3_model.decode import Slot, encode
from ddr3_model.defs import F, FAULT_NAMES, MRS, NUM_FAULTS, RSVD, WR, default_config
from ddr3_model.legal_ctrl import LegalController
from ddr3_model.scenarios import (COVER_BURST, COVER_REFRESH, burst_cases, burst_cover_bins,
                                  hist_set_cases, refresh_cases, refresh_cover_bins, rule_cases,
                                  state_cases, trtw_chop_cases)
from ddr3_model import top as T
from ddr3_top_env import CASE_COVER, Mismatch, TopEnv, export_coverage, sample_slot_pair

SEED = 5


class ScheduleSource:
    """Traffic source replaying a built schedule, then the DRAM held in reset (CKE low), so
    that nothing of a case (a running refresh gap) reaches into the next."""

    def __init__(self, env: TopEnv, cycles):
        self.env = env
        self.cycles = list(cycles)
        self.index = 0

    def __call__(self):
        if self.index < len(self.cycles):
            slots, reset_n, _ = self.cycles[self.index]
            self.index += 1
            return slots, reset_n, 0
        return [Slot(cke=0, cs_n=self.env.all_ranks)] * self.env.phases, 0, 0

    def done(self) -> bool:
        return self.index >= len(self.cycles)


class LegalSource:
    def __init__(self, ctrl: LegalController):
        self.ctrl = ctrl

    def __call__(self):
        return self.ctrl.next_cycle(), 1, 0


async def write_cfg(env: TopEnv, cfg):
    for offset, word in T.cfg_words(cfg).items():
        await env.write(T.CFG_STAGED + offset, word)


async def commit(env: TopEnv, cfg):
    await write_cfg(env, cfg)
    await env.write(T.REG_COMMAND, T.CMD_COMMIT)


async def read_record(env: TopEnv):
    for addr in (T.REG_FV_INFO, T.REG_FV_ADDR, T.REG_FV_SHORTFALL, T.REG_FV_TIME,
                 T.REG_FV_TIME_HI, T.REG_FAULT_STICKY, T.REG_STATUS):
        await env.read(addr)


async def start(dut) -> TopEnv:
    env = TopEnv(dut)
    env.idle_cke = env.all_ranks
    await env.start()
    await env.idle(2)
    return env


def _cover_pair(case, record):
    """Slot pair of a violating rule case: the earlier event's slot and the violation's."""
    if case.code is not None and case.slot_q is not None and record is not None:
        sample_slot_pair(record.code, case.slot_q, record.slot)


@cocotb.test()
async def identification(dut):
    """Magic, version, parameters, history base, code counts; the reset configuration."""
    env = await start(dut)
    for addr in (T.REG_MAGIC, T.REG_VERSION, T.REG_PARAM, T.REG_PARAM_DEPTH,
                 T.REG_PARAM_HIST_BASE, T.REG_PARAM_CODES, T.REG_STATUS, T.REG_COMMIT_STATUS):
        await env.read(addr)
    for offset in T.cfg_words(default_config()):
        await env.read(T.CFG_STAGED + offset)
        await env.read(T.CFG_ACTIVE + offset)
    await env.idle(6)
    env.check("identification")


@cocotb.test()
async def rule_violations(dut):
    """Every rule at L - 1 (one fault) and L (none), in every slot pair, through the whole
    pipeline: trig_o within 3 cycles, fault_o, sticky bit, counter and the first-violation
    record with its shortfall and nCK time read back, then CLEAR. The burst-term cases and the
    refresh-arming cases (some after rst_ni alone) go the same way."""
    env = await start(dut)
    await env.write(T.REG_IRQ_ENABLE, 0x1F)
    cases = (rule_cases(env.phases, env.ranks, env.depth, legal=True)
             + state_cases(env.phases, env.ranks, env.depth)
             + burst_cases(env.phases, env.ranks, env.depth)
             + refresh_cases(env.phases, env.ranks, env.depth))
    # A set the COMMIT validation rejects cannot be made active over the register port: those
    # cases run in the rules bench, which takes the configuration as a port.
    cases = [case for case in cases if T.validate(case.schedule.cfg, env.depth) == 0]
    if os.environ.get("DDR3_QUICK"):
        cases = cases[::7]
    for case in cases:
        # A rule case's configuration goes in before its DRAM reset cycle.
        env.source = None
        if case.schedule.rst_only:
            # The checker alone is reset: registers and configuration back to reset values.
            await env.reset_in_operation()
            await env.write(T.REG_IRQ_ENABLE, 0x1F)
        if case.schedule.cfg != env.model.active:
            await commit(env, case.schedule.cfg)
            await env.write(T.REG_COMMAND, T.CMD_CLEAR)
        source = ScheduleSource(env, case.schedule.build())
        env.source = source
        while not source.done():
            await env.cycle()
        await env.idle(4)
        await read_record(env)
        if case.code is not None:
            await env.read(T.REG_FAULT_COUNT0 + case.code)
        want = env.model.record
        _cover_pair(case, want)
        if case.code is None and want is not None:
            raise Mismatch(f"{case.name}: legal case, model record {want}")
        if case.code is not None and (want is None or want.code != case.code):
            raise Mismatch(f"{case.name}: model record {want}, intent {FAULT_NAMES[case.code]}")
        if case.code is not None and case.shortfall and want.shortfall != case.shortfall:
            raise Mismatch(f"{case.name}: model shortfall {want.shortfall}, intent "
                           f"{case.shortfall}")
        if case.cover is not None:
            point, bin_ = case.cover
            CASE_COVER[point](bin_)
        await env.write(T.REG_COMMAND, T.CMD_CLEAR)
        await env.write(T.REG_IRQ_PENDING, 0x1F)
        await env.idle(2)
        if env.errors:
            raise Mismatch(f"{case.name}: {env.errors[0]}")
    env.source = None
    await env.idle(4)
    env.check("rule_violations")
    dut._log.info("trig_o latencies: max %s over %d violations",
                  max(env.latencies) if env.latencies else None, len(env.latencies))
    if not env.latencies:
        raise Mismatch("no trig_o latency measured")


@cocotb.test()
async def legal_traffic_and_history(dut):
    """Long legal traffic from the controller model (all commands, power-down, self-refresh,
    MRS, postponed refreshes): no fault, no trig_o; then SW_TRIGGER freezes the history and
    every entry is read back."""
    env = await start(dut)
    cfg = default_config(env.depth).copy(t_refi=400, t_rfc=120, t_xs=130)
    await commit(env, cfg)
    ctrl = LegalController(env.phases, env.ranks, cfg, seed=SEED, row_w=env.row_w)
    # A DRAM reset first, as the controller starts from one.
    await env.cycle([Slot(cke=0, cs_n=env.all_ranks)] * env.phases, 0, 0)
    ctrl.dram_reset()
    env.source = LegalSource(ctrl)
    cycles = {1: 16000, 2: 10000, 4: 6000}[env.phases]
    if os.environ.get("DDR3_QUICK"):
        cycles //= 4
    await env.idle(cycles)
    if env.model.sticky:
        raise Mismatch(f"legal traffic: model sticky {env.model.sticky:#x}")
    if env.latencies or env.model.record is not None:
        raise Mismatch("legal traffic raised a fault")
    await env.write(T.REG_COMMAND, T.CMD_SW_TRIGGER)
    await env.idle(env.depth + 8)
    await env.read(T.REG_STATUS)
    await env.read(T.REG_HIST_VALID)
    await env.read(T.REG_HIST_TRIG)
    env.source = None
    # Read back every entry while frozen; the model gives each word.
    for index in range(env.model.hist_valid()):
        for word in range(env.model.words):
            await env.read(env.model.base + index * env.model.words + word)
    dut._log.info("controller: %s, boundary hits %d", sorted(ctrl.issued.items()),
                  ctrl.boundary_hits)
    env.check("legal_traffic_and_history")


@cocotb.test()
async def history_freeze_and_errors(dut):
    """A violation freezes the history after freeze_count entries; reads while recording,
    beyond the valid entries, of unmapped addresses, and bad writes: each error response and
    log entry; REARM records again."""
    env = await start(dut)
    cfg = default_config(env.depth).copy(freeze_count=5)
    await commit(env, cfg)
    base = env.model.base
    # History read while recording.
    await env.read(base)
    # A violation (RD to a closed bank) after some commands.
    case = [c for c in state_cases(env.phases, env.ranks, env.depth)
            if c.name == "rd_closed"][0]
    env.source = ScheduleSource(env, case.schedule.build())
    await env.idle(30)
    # A few more command cycles: ACTs and PREs on other banks, to fill the post-trigger part.
    sched = rule_cases(env.phases, env.ranks, env.depth)[0].schedule
    env.source = ScheduleSource(env, sched.build()[1:])
    await env.idle(60)
    env.source = None
    for addr in (T.REG_STATUS, T.REG_HIST_VALID, T.REG_HIST_WPTR, T.REG_HIST_TRIG):
        await env.read(addr)
    valid = env.model.hist_valid()
    for index in range(valid + 1):
        for word in range(env.model.words):
            await env.read(base + index * env.model.words + word)
    # Unmapped reads.
    for addr in (0x006, 0x013, 0x02A, 0x036, 0x058, 0x0FF, 0x103, 0x126, 0x2FF, 0x300,
                 base + env.depth * env.model.words, 0xFFFF):
        await env.read(addr)
    # Bad writes: unmapped, read-only, active copy, history window, bad command codes.
    for addr, data in ((0x007, 1), (0x000, 5), (0x021, 1), (T.CFG_ACTIVE, 0), (base, 1),
                       (T.REG_COMMAND, 0), (T.REG_COMMAND, 9), (0x126 + 0x100, 3)):
        await env.write(addr, data)
    for addr in (T.REG_SERR_INFO, T.REG_SERR_ADDR, T.REG_SERR_TIME, T.REG_SERR_TIME_HI,
                 T.REG_IRQ_PENDING):
        await env.read(addr)
    # CANCEL finds no pending commit (a valid COMMIT lands at once): no change, no error.
    await env.write(T.REG_COMMAND, T.CMD_CANCEL)
    await env.read(T.REG_COMMIT_STATUS)
    await env.read(T.REG_SERR_INFO)
    await env.write(T.REG_COMMAND, T.CMD_REARM)
    await env.idle(3)
    await env.read(T.REG_STATUS)
    await env.read(base)
    await env.write(T.REG_COMMAND, T.CMD_CLEAR)
    await env.read(T.REG_SERR_INFO)
    await env.idle(6)
    env.check("history_freeze_and_errors")


@cocotb.test()
async def commit_validation_and_under_traffic(dut):
    """Rejected COMMITs (each reason), the active copy unchanged; valid COMMITs of new limits
    while legal traffic runs, landing at one edge."""
    env = await start(dut)
    good = default_config(env.depth)
    bad_cases = [good.copy(freeze_count=env.depth), good.copy(bl_mode=3), good.copy(cl=4),
                 good.copy(cl=17), good.copy(cwl=13), good.copy(al_mode=3), good.copy(nwr=9),
                 good.copy(t_rcd=0), good.copy(t_refi=0), good.copy(t_ckesr=0),
                 good.copy(t_refi=208), good.copy(freeze_count=env.depth - 1),
                 good.copy(t_rcd=0, bl_mode=3, cl=31)]
    bad_cases += [good.copy(**{name: 0}) for name in T.LIMIT_NAMES]
    for bad in bad_cases:
        await commit(env, bad)
        for addr in (T.REG_COMMIT_STATUS, T.REG_COMMIT_COUNT, T.CFG_ACTIVE + T.CFG_MODE,
                     T.CFG_ACTIVE + T.CFG_CTRL, T.CFG_ACTIVE + T.CFG_LIMIT0,
                     T.CFG_STAGED + T.CFG_MODE, T.REG_IRQ_PENDING):
            await env.read(addr)
        await env.write(T.REG_IRQ_PENDING, 0x1F)
        await write_cfg(env, good)
    await env.write(T.REG_COMMAND, T.CMD_CLEAR)
    await env.read(T.REG_COMMIT_STATUS)
    cfg = good.copy(t_refi=400, t_rfc=120, t_xs=130)
    await commit(env, cfg)
    ctrl = LegalController(env.phases, env.ranks, cfg, seed=SEED + 1, row_w=env.row_w)
    await env.cycle([Slot(cke=0, cs_n=env.all_ranks)] * env.phases, 0, 0)
    ctrl.dram_reset()
    env.source = LegalSource(ctrl)
    rng = random.Random(SEED)
    looser = cfg.copy(t_rcd=9, t_rp=9, t_ras=24, t_rc=33, t_rrd=4, t_faw=20, t_wtr=5)
    stricter = cfg.copy(t_rcd=13, t_rp=13, t_ras=30, t_rc=43, t_rrd=6, t_faw=27, t_wtr=7)
    for round_index in range(6):
        await env.idle(300)
        choice = rng.choice([looser, stricter, cfg])
        await commit(env, choice)
        await env.read(T.REG_COMMIT_STATUS)
    await env.idle(200)
    env.source = None
    await env.read(T.REG_COMMIT_COUNT)
    await read_record(env)
    env.check("commit_validation_and_under_traffic")


@cocotb.test()
async def commit_boundary(dut):
    """A COMMIT raising tRCD lands between an ACT and its RD: the RD is checked under the
    set active in its D cycle, for COMMITs two cycles before to two cycles after it."""
    from ddr3_model.decode import encode
    from ddr3_model.defs import ACT, RD
    env = await start(dut)
    base_cfg = default_config(env.depth)
    cke = env.all_ranks
    idle = [Slot(cke=cke, cs_n=env.all_ranks)] * env.phases
    gap_cycles = (base_cfg.t_rcd + env.phases - 1) // env.phases + 1  # legal under 11
    new_rcd = gap_cycles * env.phases + 3  # the same distance violates the new limit
    outcomes = []
    for offset in (-2, -1, 0, 1, 2):
        await commit(env, base_cfg)
        await env.write(T.CFG_STAGED + T.CFG_LIMIT0, new_rcd)
        await env.write(T.REG_COMMAND, T.CMD_CLEAR)
        await env.cycle([Slot(cke=0, cs_n=env.all_ranks)] * env.phases, 0, 0)
        for _ in range(12):
            await env.cycle(idle, 1, 0)
        act_cycle = env.model.cycle
        rd_cycle = act_cycle + gap_cycles
        s1_cycle = rd_cycle + offset
        while env.model.cycle <= rd_cycle + 3:
            cycle = env.model.cycle
            if cycle == s1_cycle - 1:
                env._queue(True, T.REG_COMMAND, T.CMD_COMMIT)
            if cycle == act_cycle:
                slots = [encode(ACT, 1, cke, env.ranks, bank=1, addr=0x77)] + idle[1:]
            elif cycle == rd_cycle:
                slots = [encode(RD, 1, cke, env.ranks, bank=1, addr=0x8)] + idle[1:]
            else:
                slots = idle
            await env.cycle(slots, 1, 0)
        await env.idle(4)
        await read_record(env)
        outcomes.append((offset, env.model.record is not None))
    env.check("commit_boundary")
    dut._log.info("COMMIT S1 offset from the RD's cycle -> tRCD fault: %s", outcomes)
    # The RD is checked under the new limit exactly when the COMMIT's S1 is at or before
    # the RD's pins cycle (the RD's D cycle is the next one).
    want = [(offset, offset <= 0) for offset in (-2, -1, 0, 1, 2)]
    if outcomes != want:
        raise Mismatch(f"commit boundary {outcomes}, the specification gives {want}")


@cocotb.test()
async def trig_in_and_time_base(dut):
    """trig_i freezes the history when enabled (not when disabled); the time base loads and
    reads atomically; SW_TRIGGER pulses trig_o."""
    env = await start(dut)
    await commit(env, default_config(env.depth).copy(freeze_count=2, trig_in_en=0))
    cke = env.all_ranks
    await env.cycle([Slot(cke=0, cs_n=env.all_ranks)] * env.phases, 0, 0)
    for index in range(20):
        await env.cycle([Slot(cke=cke, cs_n=env.all_ranks)] * env.phases, 1, int(index == 10))
    await env.read(T.REG_STATUS)
    await commit(env, default_config(env.depth).copy(freeze_count=2, trig_in_en=1))
    for index in range(20):
        await env.cycle([Slot(cke=cke if index % 2 else 0, cs_n=env.all_ranks)]
                        * env.phases, 1, int(index == 5))
    await env.read(T.REG_STATUS)
    await env.read(T.REG_HIST_VALID)
    await env.read(T.REG_HIST_TRIG)
    await env.write(T.REG_TIME_LOAD_LO, 0xFFFF_FFF0)
    await env.write(T.REG_TIME_LOAD_HI, 0x0000_0012)
    for _ in range(12):
        await env.read(T.REG_TIMESTAMP)
        await env.read(T.REG_TIMESTAMP_HI)
    await env.write(T.REG_COMMAND, T.CMD_SW_TRIGGER)
    await env.idle(6)
    env.check("trig_in_and_time_base")


@cocotb.test()
async def reset_in_operation(dut):
    """rst_ni while legal traffic runs: every control flop back to reset (configuration,
    status, history), the slave grant low for a cycle; design = model throughout."""
    env = await start(dut)
    cfg = default_config(env.depth).copy(t_refi=400, t_rfc=120, t_xs=130)
    ctrl = LegalController(env.phases, env.ranks, cfg, seed=SEED + 2, row_w=env.row_w,
                           features={"ap", "prea", "bc4"})
    await commit(env, cfg)
    await env.cycle([Slot(cke=0, cs_n=env.all_ranks)] * env.phases, 0, 0)
    ctrl.dram_reset()
    env.source = LegalSource(ctrl)
    await env.idle(600)
    await env.read(T.REG_COMMIT_COUNT)
    await env.reset_in_operation()
    await env.idle(2)
    for addr in (T.REG_COMMIT_COUNT, T.REG_STATUS, T.REG_HIST_VALID, T.CFG_ACTIVE + T.CFG_LIMIT0,
                 T.CFG_STAGED + T.CFG_CTRL, T.REG_FAULT_STICKY, T.REG_IRQ_ENABLE):
        await env.read(addr)
    await commit(env, cfg)
    await env.idle(800)
    env.source = None
    await read_record(env)
    await env.read(T.REG_COMMIT_COUNT)
    await env.idle(4)
    env.check("reset_in_operation")


@cocotb.test()
async def reset_in_operation_no_alarm(dut):
    """A bank is open and CKE high when rst_ni pulses; the first command after it is a legal
    RD to that bank. The rules promise no alarm after a reset in operation."""
    env = await start(dut)
    s_cfg = default_config(env.depth)
    await commit(env, s_cfg)
    cke = env.all_ranks
    idle = [Slot(cke=cke, cs_n=env.all_ranks)] * env.phases
    await env.cycle([Slot(cke=0, cs_n=env.all_ranks)] * env.phases, 0, 0)
    for _ in range(10):
        await env.cycle(idle, 1, 0)
    from ddr3_model.decode import encode
    from ddr3_model.defs import ACT, RD
    await env.cycle([encode(ACT, 1, cke, env.ranks, bank=2, addr=0x55)] + idle[1:], 1, 0)
    for _ in range(40):
        await env.cycle(idle, 1, 0)
    env.source = lambda: (idle, 1, 0)
    await env.reset_in_operation()
    env.source = None
    await env.cycle([encode(RD, 1, cke, env.ranks, bank=2, addr=0x10)] + idle[1:], 1, 0)
    for _ in range(8):
        await env.cycle(idle, 1, 0)
    await read_record(env)
    env.check("reset_in_operation_no_alarm")
    if env.model.record is not None or env.latencies:
        raise Mismatch(f"a reset in operation raised an alarm: {env.model.record}")


@cocotb.test()
async def perturbed_traffic(dut):
    """Legal traffic with commands one nCK early now and then: every violation's trig_o,
    counters, sticky bits and record; the history frozen by the first one, read back whole;
    REARM and CLEAR between rounds."""
    env = await start(dut)
    cfg = default_config(env.depth).copy(t_refi=400, t_rfc=120, t_xs=130)
    await commit(env, cfg)
    await env.write(T.REG_IRQ_ENABLE, 0x1F)
    ctrl = LegalController(env.phases, env.ranks, cfg, seed=SEED + 3, row_w=env.row_w,
                           p_violate=0.03)
    await env.cycle([Slot(cke=0, cs_n=env.all_ranks)] * env.phases, 0, 0)
    ctrl.dram_reset()
    for round_index in range(3):
        env.source = LegalSource(ctrl)
        await env.idle({1: 2500, 2: 1500, 4: 1000}[env.phases])
        # Reads go on while traffic runs; the history is read once frozen.
        await read_record(env)
        for code in range(NUM_FAULTS):
            await env.read(T.REG_FAULT_COUNT0 + code)
        await env.read(T.REG_HIST_VALID)
        await env.read(T.REG_HIST_TRIG)
        if env.model.hist_state == T.FROZEN:
            for index in range(env.model.hist_valid()):
                for word in range(env.model.words):
                    await env.read(env.model.base + index * env.model.words + word)
        await env.write(T.REG_COMMAND, T.CMD_REARM)
        await env.write(T.REG_COMMAND, T.CMD_CLEAR)
        await env.write(T.REG_FAULT_STICKY, 0xFFFFFF)
        await env.read(T.REG_IRQ_PENDING)
    env.source = None
    await env.idle(6)
    if len(env.latencies) < 10:
        raise Mismatch(f"perturbed traffic: only {len(env.latencies)} violations")
    env.check("perturbed_traffic")


async def _pins_cycles(env: TopEnv, last: int, pins_of, queue_at=None):
    """Cycles up to and including `last`: the slots of each cycle from pins_of(cycle), a
    COMMIT written so that it is handshaken in cycle queue_at (its S1 cycle queue_at + 1).
    Returns the cycles in which the design shows trig_o and fault_o high."""
    trig_seen, fault_seen = [], []
    while env.model.cycle <= last:
        cycle = env.model.cycle
        if int(env.dut.trig_o.value):
            trig_seen.append(cycle)
        if int(env.dut.fault_o.value):
            fault_seen.append(cycle)
        if cycle == queue_at:
            env._queue(True, T.REG_COMMAND, T.CMD_COMMIT)
        await env.cycle(pins_of(cycle), 1, 0)
    return trig_seen, fault_seen


@cocotb.test()
async def commit_fault_enable_boundary(dut):
    """An MRS with BA = 4 (RESERVED) in each slot of pins cycle P, and a COMMIT that clears
    fault_en[RESERVED] (or sets it again) with its S1 cycle from P - 3 to P + 3: the MRS is
    checked under the set active in its D cycle P + 1, so it faults exactly when that set
    enables RESERVED. trig_o in P + 3 or never, fault_o in every cycle, the counter, sticky
    bit, first-violation record and history trigger read back. Then fault_o after a disabling
    COMMIT while RESERVED is the only sticky code: high in the cycle after the landing, low
    from the one after that; and after a COMMIT that enables it again: high from the second
    cycle after the landing."""
    env = await start(dut)
    cke = env.all_ranks
    idle = [Slot(cke=cke, cs_n=env.all_ranks)] * env.phases
    full = default_config(env.depth).fault_en
    no_rsvd = full & ~(1 << F["RESERVED"])
    opcode = 0x35

    def reserved_at(pins, slot):
        rsvd = list(idle)
        rsvd[slot] = encode(MRS, 1, cke, env.ranks, bank=4, addr=opcode)
        return lambda cycle: rsvd if cycle == pins else idle

    async def sets(active, staged):
        # CLEAR and REARM first, so that nothing of one run reaches into the next.
        await env.write(T.REG_COMMAND, T.CMD_CLEAR)
        await env.write(T.REG_COMMAND, T.CMD_REARM)
        await env.write(T.CFG_STAGED + T.CFG_FAULT_EN, active)
        await env.write(T.REG_COMMAND, T.CMD_COMMIT)
        await env.write(T.CFG_STAGED + T.CFG_FAULT_EN, staged)
        await env.idle(2)

    outcomes = []
    failures = []
    for disabling in (True, False):
        for slot in range(env.phases):
            for offset in range(-3, 4):
                await sets(full if disabling else no_rsvd, no_rsvd if disabling else full)
                pins = env.model.cycle + 5
                s1 = pins + offset
                trig_seen, fault_seen = await _pins_cycles(env, pins + 6,
                                                           reserved_at(pins, slot), s1 - 1)
                count, _ = await env.read(T.REG_FAULT_COUNT0 + F["RESERVED"])
                sticky, _ = await env.read(T.REG_FAULT_STICKY)
                info, _ = await env.read(T.REG_FV_INFO)
                await read_record(env)
                hist_trig, _ = await env.read(T.REG_HIST_TRIG)
                fault = offset >= 1 if disabling else offset <= 0
                if disabling:
                    want_high = list(range(pins + 3, s1 + 2)) if fault else []
                else:
                    want_high = list(range(pins + 3, pins + 7)) if fault else []
                want_info = (F["RESERVED"] | (4 << 12) | (RSVD << 16) | (slot << 20)
                             | (1 << 31)) if fault else 0
                got = (trig_seen, fault_seen, count, sticky, info, hist_trig >> 31)
                want = ([pins + 3] if fault else [], want_high, int(fault),
                        int(fault) << F["RESERVED"], want_info, int(fault))
                rec = env.model.record
                model_ok = (env.model.counts[F["RESERVED"]] == int(fault)
                            and (rec is not None) == fault
                            and (not fault or (rec.addr, rec.shortfall, rec.time)
                                 == (opcode, 0, (pins + 2) * env.phases + slot)))
                outcomes.append((disabling, slot, offset, fault))
                if got != want or not model_ok or env.errors:
                    failures.append(f"{'disabling' if disabling else 'enabling'} COMMIT, slot "
                                    f"{slot}, S1 at P{offset:+d}: trig_o, fault_o cycles, "
                                    f"counter, sticky, record info, history trigger {got}, "
                                    f"expected {want} (model agrees: {model_ok}; "
                                    f"{len(env.errors)} mismatches with the model"
                                    f"{', first: ' + env.errors[0] if env.errors else ''})")
                    env.errors = []
    # fault_o after a COMMIT that disables the only sticky code, landing at the end of X.
    for gap in (5, 6):
        await sets(full, no_rsvd)
        pins = env.model.cycle + 2
        land = pins + gap
        _, fault_seen = await _pins_cycles(env, land + 4, reserved_at(pins, 0), land - 1)
        if fault_seen != list(range(pins + 3, land + 2)) or env.errors:
            failures.append(f"fault_o high in {fault_seen} for a fault in pins cycle {pins} "
                            f"and a disabling COMMIT landing at the end of {land}: expected "
                            f"high from {pins + 3} to {land + 1}, low from {land + 2} "
                            f"({len(env.errors)} mismatches with the model)")
            env.errors = []
        # The sticky bit stays set: a COMMIT that enables RESERVED again, landing at the end
        # of X, raises fault_o in X + 2.
        await env.write(T.CFG_STAGED + T.CFG_FAULT_EN, full)
        land = env.model.cycle + 2
        _, fault_seen = await _pins_cycles(env, land + 4, lambda cycle: idle, land - 1)
        if fault_seen != list(range(land + 2, land + 5)) or env.errors:
            failures.append(f"fault_o high in {fault_seen} after an enabling COMMIT landing "
                            f"at the end of {land} with the sticky bit set: expected high "
                            f"from {land + 2} ({len(env.errors)} mismatches with the model)")
            env.errors = []
    if failures:
        raise Mismatch(f"{len(failures)} of {len(outcomes) + 4} runs: " + "; ".join(failures))
    env.check("commit_fault_enable_boundary")
    dut._log.info("(disabling, slot, S1 offset, RESERVED fault): %s", outcomes)


@cocotb.test()
async def trtw_chopped_on_the_fly(dut):
    """MRS to MR0 (on the fly or BC4 fixed, CL 11 and more), ACT, RD with A12 low or high, a WR
    at the READ-to-WRITE limit (none) and one nCK short (one TRTW, shortfall 1): a RD chopped
    on the fly (A12 low) or by BC4 fixed has the burst term 2, one with A12 high 4. The RD in
    every slot, the CAS latencies putting the WR in every slot; trig_o in the WR's pins cycle
    + 3, the record, sticky bit and counter read back."""
    env = await start(dut)
    await env.write(T.REG_IRQ_ENABLE, 0x1F)
    cases = trtw_chop_cases(env.phases, env.ranks, env.depth, cls=(11, 12, 13, 14)[:env.phases])
    failures = []
    for case in cases:
        sched = case.schedule
        if sched.cfg != env.model.active:
            raise Mismatch(f"{case.name}: the case runs under the reset configuration")
        t_wr = max(t for t, entry in sched.commands.items() if entry[0] == WR)
        cycles = sched.build()
        first = env.model.cycle
        wr_pins = first + (t_wr + sched.offset()) // env.phases
        wr_slot = (t_wr + sched.offset()) % env.phases
        idle = [Slot(cke=0, cs_n=env.all_ranks)] * env.phases

        def pins_of(cycle):
            index = cycle - first
            return cycles[index][0] if index < len(cycles) else idle

        def reset_n_of(cycle):
            return cycles[cycle - first][1] if cycle - first < len(cycles) else 0

        trig_seen = []
        while env.model.cycle < first + len(cycles) + 4:
            cycle = env.model.cycle
            if int(dut.trig_o.value):
                trig_seen.append(cycle)
            await env.cycle(pins_of(cycle), reset_n_of(cycle), 0)
        count, _ = await env.read(T.REG_FAULT_COUNT0 + F["TRTW"])
        info, _ = await env.read(T.REG_FV_INFO)
        shortfall, _ = await env.read(T.REG_FV_SHORTFALL)
        await read_record(env)
        rec = env.model.record
        if case.code is None:
            want = ([], 0, 0, 0)
            model_ok = rec is None
        else:
            want = ([wr_pins + 3], 1, F["TRTW"] | (WR << 16) | (wr_slot << 20) | (1 << 31), 1)
            model_ok = (rec is not None and (rec.code, rec.cmd, rec.slot, rec.addr,
                                             rec.shortfall)
                        == (F["TRTW"], WR, wr_slot, 0x88, 1))
        got = (trig_seen, count, info, shortfall)
        await env.write(T.REG_COMMAND, T.CMD_CLEAR)
        await env.write(T.REG_IRQ_PENDING, 0x1F)
        await env.idle(2)
        if got != want or not model_ok or env.errors:
            failures.append(f"{case.name}: trig_o cycles, counter, record info, shortfall "
                            f"{got}, expected {want} (model agrees: {model_ok}; "
                            f"{len(env.errors)} mismatches with the model"
                            f"{', first: ' + env.errors[0] if env.errors else ''})")
            env.errors = []
    if failures:
        raise Mismatch(f"{len(failures)} of {len(cases)} cases: " + "; ".join(failures))
    env.check("trtw_chopped_on_the_fly")


async def read_many(env: TopEnv, addrs) -> list:
    """Reads of `addrs` one per cycle; the design's (rdata, err) of each, compared."""
    tags = [env._queue(False, addr) for addr in addrs]
    while not all(tag in env.read_results for tag in tags):
        await env.cycle()
    return [env.read_results.pop(tag) for tag in tags]


@cocotb.test()
async def commit_history_set_boundary(dut):
    """The history's trig_in_en and freeze_count come from the set its trigger entry's
    commands were checked under (their D cycle's). freeze_count staged HIST_DEPTH / 2 -> 2 and
    back, a TCCD fault (one RD three nCK after the previous) on the pins of each cycle from
    X - 3 to X + 3, X the COMMIT's S1 cycle; trig_i pulses at the same offsets with trig_in_en
    staged 1 -> 0, 0 -> 1 and kept 1; a SW_TRIGGER with its S1 cycle two and one cycle before
    and after X. Each run starts with a DRAM reset and REARM, then legal RDs every tCCD until
    the ring freezes; the history state, valid count, trigger index and every entry read
    back, irq_o (HIST_FROZEN alone enabled: the freeze cycle) and trig_o compared every
    cycle."""
    env = await start(dut)
    # irq_o shows the cycle in which the ring freezes.
    await env.write(T.REG_IRQ_ENABLE, 1 << T.IRQ_HIST_FROZEN)
    idle = [Slot(cke=env.all_ranks, cs_n=env.all_ranks)] * env.phases
    ctrl = T.CFG_STAGED + T.CFG_CTRL
    cases = hist_set_cases(env.depth)
    failures = []
    for case in cases:
        await env.cycle([Slot(cke=0, cs_n=env.all_ranks)] * env.phases, 0, 0)
        await env.idle(8)
        await env.write(ctrl, T.cfg_words(case.old)[T.CFG_CTRL])
        await env.write(T.REG_COMMAND, T.CMD_COMMIT)
        await env.write(ctrl, T.cfg_words(case.new)[T.CFG_CTRL])
        await env.write(T.REG_COMMAND, T.CMD_CLEAR)
        await env.write(T.REG_COMMAND, T.CMD_REARM)
        pins = case.pins(env.phases, env.ranks)
        v = env.model.cycle + 2 - min(pins)
        commit_s1 = case.commit_s1(v)
        sw_s1 = v + 2 if case.kind == "sw" else None
        while env.model.cycle <= v + max(pins) + 4:
            cycle = env.model.cycle
            if cycle == commit_s1 - 1:
                env._queue(True, T.REG_COMMAND, T.CMD_COMMIT)
            if sw_s1 is not None and cycle == sw_s1 - 1:
                env._queue(True, T.REG_COMMAND, T.CMD_SW_TRIGGER)
            await env.cycle(pins.get(cycle - v, idle), 1,
                            int(case.kind == "trig_i" and cycle == v))
        (status, _), (valid, _), (trig, _), _, _ = await read_many(
            env, [T.REG_STATUS, T.REG_HIST_VALID, T.REG_HIST_TRIG, T.REG_COMMIT_STATUS,
                  T.CFG_ACTIVE + T.CFG_CTRL])
        if env.model.hist_state == T.FROZEN:
            await read_many(env, [env.model.base + index * env.model.words + word
                                  for index in range(env.model.hist_valid())
                                  for word in range(env.model.words)])
        # HIST_FROZEN cleared within the run, so that a run's outcome stays its own.
        await env.write(T.REG_IRQ_PENDING, 0x1F)
        model = env.model
        got = (status & 3, (trig >> 31) & 1, valid, trig & 0xFFFF)
        if case.taken:
            want = (T.FROZEN, 1, case.pre + 1 + case.freeze, case.pre)
        else:
            held = min(env.depth, case.pre + 1 + case.post)
            want = (T.RECORDING, 0, held, held)
        model_got = (model.hist_state, int(model.trig_seq is not None), model.hist_valid(),
                     model.hist_trig_index())
        if got != want or model_got != want or env.errors:
            failures.append(f"{case.name}: history state, trigger placed, valid, trigger index "
                            f"{got}, expected {want} (model {model_got}; {len(env.errors)} "
                            f"mismatches with the model"
                            f"{', first: ' + env.errors[0] if env.errors else ''})")
            env.errors = []
    if failures:
        raise Mismatch(f"{len(failures)} of {len(cases)} runs: " + "; ".join(failures))
    env.check("commit_history_set_boundary")


@cocotb.test()
async def cover_points(dut):
    """Every rule, every command in every slot, and every slot pair of the directed cases was
    hit (the cover database of this simulation's earlier tests)."""
    from cocotb_coverage.coverage import coverage_db
    phases = int(dut.PHASES.value)
    path = os.environ.get("DDR3_COVER_DB")
    if path:
        export_coverage(path)
    missing = []
    rule_bins = coverage_db["top.rule"].detailed_coverage
    missing += [f"rule {FAULT_NAMES[c]}" for c, hits in rule_bins.items() if hits == 0]
    cmd_slot = coverage_db["top.command_x_slot"].detailed_coverage
    for (cmd, slot), hits in cmd_slot.items():
        # CKE events PDE/PDX/SRX and SRE count as commands in every slot.
        if slot < phases and hits == 0:
            missing.append(f"command {cmd} slot {slot}")
    ranks = int(dut.RANKS.value)
    for point, wanted in ((COVER_BURST, burst_cover_bins(phases, ranks, legal=True)),
                          (COVER_REFRESH, refresh_cover_bins(ranks))):
        bins = coverage_db[point].detailed_coverage
        missing += [f"{point} {bin_}" for bin_ in wanted if bins.get(bin_, 0) == 0]
    pairs = coverage_db["top.rule_pair"].detailed_coverage
    missing += [f"{FAULT_NAMES[code]} slots {q}->{p}" for (code, q, p), hits in pairs.items()
                if q < phases and p < phases and hits == 0]
    if missing:
        raise Mismatch(f"cover points not hit: {missing[:12]} ({len(missing)} in all)")
