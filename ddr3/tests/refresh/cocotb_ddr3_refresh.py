"""Refresh-debt and COMMIT-validation bench of ddr3_timing_checker, through the top-level
harness: REF schedules postponed, pulled in, across self-refresh and across a COMMIT of tREFI,
each ninth postponed refresh in every slot of the DFI cycle, several REFs in a tick's cycle,
two ranks, random schedules; every limit's floor, every relation and every CL/CWL pair of the
COMMIT validation, and a COMMIT right after a staged write, read back over the register port.
Expected values come from the model; each case's intent, worked by hand, is checked against
the model first."""

import cocotb

from cocotb_ddr3_top import ScheduleSource, read_record, start
from ddr3_model import top as T
from ddr3_model.defs import FAULT_NAMES
from ddr3_model import refresh as R
from ddr3_model.rules import RulesModel
from ddr3_top_env import Mismatch, TopEnv


async def write_staged(env: TopEnv, cfg):
    """Write the staged words of `cfg` that differ from the staged copy."""
    current = T.cfg_words(env.model.staged)
    for offset, word in T.cfg_words(cfg).items():
        if current[offset] != word:
            await env.write(T.CFG_STAGED + offset, word)


async def commit_accepted(env: TopEnv, cfg, what: str):
    await write_staged(env, cfg)
    await env.write(T.REG_COMMAND, T.CMD_COMMIT)
    if env.model.active != cfg:
        raise Mismatch(f"{what}: the model rejected the case's configuration "
                       f"(reason {env.model.reason})")


def check_intent(env: TopEnv, case):
    """The rules model alone over the case's schedule must give the case's REFRESH_OWED list
    [(nCK, rank)] and no other code than the ones the case names."""
    sched = case.schedule
    model = RulesModel(env.phases, env.ranks)
    owed = []
    other = set()
    for slots, reset_n, cfg in sched.build():
        _, _, violations = model.step(slots, reset_n, cfg)
        for viol in violations:
            time = (model.cycle - 1) * env.phases + viol.slot - sched.offset()
            if viol.code == R.OWED:
                owed.append((time, viol.rank))
            else:
                other.add(viol.code)
    if sorted(owed) != case.faults or other != case.other_codes:
        raise Mismatch(f"{case.name}: model REFRESH_OWED at {sorted(owed)} and codes "
                       f"{sorted(other)}, intent {case.faults} and {sorted(case.other_codes)}")


async def run_refresh_case(env: TopEnv, case):
    """One REF schedule through the whole pipeline. The case's configuration is committed
    before its DRAM reset; a COMMIT inside the case is placed so that its S1 cycle is the pins
    cycle of the change's nCK (the first cycle checked under the new set). The model must give
    the case's intent: REFRESH_OWED in exactly the slots it names (and its first-violation
    record), or no fault."""
    check_intent(env, case)
    sched = case.schedule
    env.source = None
    if sched.cfg != env.model.active:
        await commit_accepted(env, sched.cfg, case.name)
    await env.write(T.REG_COMMAND, T.CMD_CLEAR)
    await env.write(T.REG_IRQ_PENDING, 0x1F)
    s1_cycles = {}
    for when, new_cfg in sched.cfg_changes:
        index = -(-(sched.offset() + when) // env.phases)
        s1_cycles[index] = new_cfg
    if len(s1_cycles) > 1:
        raise Mismatch(f"{case.name}: one COMMIT per case")
    for new_cfg in s1_cycles.values():
        await write_staged(env, new_cfg)
    cycles = sched.build()
    source = ScheduleSource(env, cycles)
    start_cycle = env.model.cycle
    env.source = source
    while not source.done():
        index = env.model.cycle - start_cycle
        if index + 1 in s1_cycles:
            env._queue(True, T.REG_COMMAND, T.CMD_COMMIT)
        await env.cycle()
    await env.idle(4)
    await read_record(env)
    await env.read(T.REG_FAULT_COUNT0 + R.OWED)
    await env.read(T.REG_IRQ_PENDING)
    for new_cfg in s1_cycles.values():
        if env.model.active != new_cfg:
            raise Mismatch(f"{case.name}: the COMMIT inside the case did not land in the model")
        await env.read(T.REG_COMMIT_STATUS)
        await env.read(T.CFG_ACTIVE + T.CFG_LIMIT0 + T.LIMIT_NAMES.index("t_refi"))
    rec = env.model.record
    if case.code is None:
        if rec is not None:
            raise Mismatch(f"{case.name}: legal case, model record {rec}")
    elif not case.other_codes:
        if rec is None or rec.code != case.code or rec.rank != case.fault_rank:
            raise Mismatch(f"{case.name}: model record {rec}, intent {FAULT_NAMES[case.code]} "
                           f"on rank {case.fault_rank}")
        # The record's nCK time is taken in the E cycle, two DFI cycles after the pins.
        pins_nck = rec.time - 2 * env.phases
        want_nck = start_cycle * env.phases + sched.offset() + case.fault_at
        if pins_nck != want_nck or rec.slot != (sched.offset() + case.fault_at) % env.phases:
            raise Mismatch(f"{case.name}: model fault at nCK {pins_nck} slot {rec.slot}, "
                           f"intent nCK {want_nck}")
        if env.model.counts[case.code] != case.count:
            raise Mismatch(f"{case.name}: model counted {env.model.counts[case.code]} "
                           f"REFRESH_OWED cycles, intent {case.count}")
    await env.write(T.REG_COMMAND, T.CMD_CLEAR)
    await env.idle(2)
    if env.errors:
        raise Mismatch(f"{case.name}: {env.errors[0]}")


async def run_refresh_cases(dut, cases, what: str):
    env = await start(dut)
    if not cases:
        raise Mismatch(f"{what}: no cases")
    for case in cases:
        await run_refresh_case(env, case)
    env.source = None
    await env.idle(4)
    env.check(what)
    faults = sum(1 for case in cases if case.code is not None)
    dut._log.info("%s: %d cases, %d with a fault, trig_o latency max %s", what, len(cases),
                  faults, max(env.latencies) if env.latencies else None)
    if faults and not env.latencies:
        raise Mismatch(f"{what}: no trig_o latency measured")


def _refresh_test(name, maker, doc):
    async def refresh_test(dut):
        phases = int(dut.PHASES.value)
        ranks = int(dut.RANKS.value)
        depth = int(dut.HIST_DEPTH.value)
        cases = maker(phases, ranks, depth)
        if not cases:
            # A family for other builds (RANKS 2, or PHASES 2 and 4): the pytest entry does not
            # ask for it here.
            dut._log.info("%s: no cases at PHASES %d, RANKS %d", name, phases, ranks)
            return
        await run_refresh_cases(dut, cases, name)

    refresh_test.__name__ = name
    refresh_test.__qualname__ = name
    refresh_test.__doc__ = doc
    return cocotb.test(name=name)(refresh_test)


for _name, (_maker, _doc) in R.TOP_CASES.items():
    globals()[_name] = _refresh_test(_name, _maker, _doc)


# ---------------------------------------------------------------------------------------------
# COMMIT validation
# ---------------------------------------------------------------------------------------------
async def commit_and_read(env: TopEnv, cfg, want_reason: int, name: str, fields=()):
    """COMMIT `cfg` (written as staged words first); the model must give `want_reason` (0:
    accepted). Reads back the commit status, the landed count, the staged and active words of
    the fields the case changes, and the interrupt causes."""
    model_reason = T.validate(cfg, env.depth)
    if model_reason != want_reason:
        raise Mismatch(f"{name}: model reason {model_reason}, intent {want_reason}")
    before = env.model.active
    await write_staged(env, cfg)
    await env.write(T.REG_COMMAND, T.CMD_COMMIT)
    if want_reason and env.model.active != before:
        raise Mismatch(f"{name}: the model changed the active set on a rejection")
    await env.read(T.REG_COMMIT_STATUS)
    await env.read(T.REG_COMMIT_COUNT)
    offsets = {T.cfg_offset(field) for field in fields} or {T.CFG_MODE}
    for offset in sorted(offsets):
        await env.read(T.CFG_STAGED + offset)
        await env.read(T.CFG_ACTIVE + offset)
    await env.read(T.REG_IRQ_PENDING)
    await env.write(T.REG_IRQ_PENDING, 0x1F)
    if env.errors:
        raise Mismatch(f"{name}: {env.errors[0]}")


async def run_commit_cases(dut, cases, what: str):
    """Each case: (name, configuration, intended reason, fields it changes). Before each, the
    base set is committed (accepted), so a rejection is seen to keep it."""
    env = await start(dut)
    await env.write(T.REG_IRQ_ENABLE, 0x1F)
    base = R.valid_base(env.depth)
    await commit_and_read(env, base, 0, "base")
    accepted = rejected = 0
    for name, cfg, reason, fields in cases:
        if env.model.active != base:
            await commit_and_read(env, base, 0, f"{name}: base")
        await commit_and_read(env, cfg, reason, name, fields)
        if reason:
            rejected += 1
        else:
            accepted += 1
    await env.write(T.REG_COMMAND, T.CMD_CLEAR)
    await env.read(T.REG_COMMIT_STATUS)
    await env.idle(4)
    env.check(what)
    dut._log.info("%s: %d accepted, %d rejected", what, accepted, rejected)


def _commit_test(name, maker, doc):
    async def commit_test(dut):
        await run_commit_cases(dut, maker(int(dut.HIST_DEPTH.value)), name)

    commit_test.__name__ = name
    commit_test.__qualname__ = name
    commit_test.__doc__ = doc
    return cocotb.test(name=name)(commit_test)


for _name, (_maker, _doc) in R.COMMIT_CASES.items():
    globals()[_name] = _commit_test(_name, _maker, _doc)


@cocotb.test()
async def commit_right_after_write(dut):
    """Staged writes and a COMMIT in consecutive cycles, so that the COMMIT's S1 cycle is the
    one right after the last write: the COMMIT decides on the copy with that write, whichever
    word it changed (tRC against tRAS and tRP, CL against CWL, tXS and tREFI against tRFC,
    tFAW against tRRD); a dropped write (unmapped offset) leaves the reason as it was."""
    env = await start(dut)
    await env.write(T.REG_IRQ_ENABLE, 0x1F)
    steps = R.write_commit_steps(env.depth)
    for name, writes, reason in steps:
        before = env.model.active
        for offset, word in writes:
            env._queue(True, T.CFG_STAGED + offset, word)
        env._queue(True, T.REG_COMMAND, T.CMD_COMMIT)
        while env.queue:
            await env.cycle()
        await env.cycle()
        got = T.validate(env.model.staged, env.depth)
        if got != reason or (env.model.reason if reason else 0) != reason:
            raise Mismatch(f"{name}: model reason {got} / {env.model.reason}, intent {reason}")
        if reason and env.model.active != before:
            raise Mismatch(f"{name}: the model changed the active set on a rejection")
        for addr in (T.REG_COMMIT_STATUS, T.REG_COMMIT_COUNT, T.REG_IRQ_PENDING):
            await env.read(addr)
        for offset in sorted({offset for offset, _ in writes if T.cfg_mapped(offset)}):
            await env.read(T.CFG_STAGED + offset)
            await env.read(T.CFG_ACTIVE + offset)
        await env.write(T.REG_IRQ_PENDING, 0x1F)
        if env.errors:
            raise Mismatch(f"{name}: {env.errors[0]}")
    await env.read(T.REG_SERR_INFO)
    await env.idle(4)
    env.check("commit_right_after_write")
    dut._log.info("commit_right_after_write: %d steps", len(steps))
