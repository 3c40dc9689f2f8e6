"""Top-level bench of axi4_checker: every rule through the whole pipeline with its
first-violation record, the nearest legal cases, capacity and liveness at their limits,
random legal traffic, history freeze and readout, register errors, COMMIT, external and
software trigger, time base, reset in operation, cover points."""

import os
import random

import cocotb
from cocotb.clock import Clock

from axi4_model import defs as D
from axi4_model.checker import idle_pins
from axi4_model.scenarios import ARp, AWp, Bp, Rp, Wp, all_cases, ax, commit_runs, cyc
from axi4_model.traffic import LegalBus
from axi4_top_env import Mismatch, TopEnv, export_coverage

SEED = 5
RECORD_REGS = (D.REG_FV_INFO, D.REG_FV_ID, D.REG_FV_ADDR, D.REG_FV_BEAT, D.REG_FV_TIME,
               D.REG_FV_TIME_HI, D.REG_FAULT_STICKY_LO, D.REG_FAULT_STICKY_HI,
               D.REG_CAP_STICKY, D.REG_STATUS, D.REG_TRACK)
_env = {}


async def start(dut) -> TopEnv:
    """One environment per simulation: later tests go on from the earlier ones' state."""
    if "env" not in _env:
        env = TopEnv(dut)
        await env.start()
        await env.idle(3)
        _env["env"] = env
    else:
        # the clock task ends with its test: go on with a new one, in phase with the old
        env = _env["env"]
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
    env = _env["env"]
    env.errors = []
    env.source = None
    # a watched reset between tests: no tracker state reaches from one test into the next
    await run_cycles(env, [idle_pins(0)] * 2 + [idle_pins()] * 2)
    return env


async def run_cycles(env: TopEnv, cycles):
    for pins in cycles:
        await env.cycle(pins)


def default_cfg(env):
    return D.default_config(env.p.HIST_DEPTH)


async def fresh(env: TopEnv, cfg=None):
    """Wanted configuration, a CLEAR and a re-armed history before a case."""
    cfg = cfg or default_cfg(env)
    if env.model.active != cfg:
        await env.commit(cfg)
    await env.command(D.CMD_CLEAR)
    await env.command(D.CMD_REARM)


@cocotb.test()
async def identification(dut):
    """Magic, version, parameter words, code counts, the reset configuration, both copies."""
    env = await start(dut)
    addrs = [D.REG_MAGIC, D.REG_VERSION, D.REG_PARAM_WIDTHS, D.REG_PARAM_DATA_W,
             D.REG_PARAM_COUNTS, D.REG_PARAM_DEPTH, D.REG_PARAM_HIST_BASE, D.REG_PARAM_CODES,
             D.REG_STATUS, D.REG_COMMIT_STATUS, D.REG_COMMIT_COUNT, D.REG_TRACK,
             D.REG_HIST_VALID, D.REG_HIST_WPTR, D.REG_HIST_TRIG, D.REG_IRQ_ENABLE,
             D.REG_IRQ_PENDING, D.REG_COMMAND, D.REG_TIME_LOAD_HI]
    addrs += [D.CFG_STAGED + k for k in range(D.CFG_WORDS)]
    addrs += [D.CFG_ACTIVE + k for k in range(D.CFG_WORDS)]
    values = await env.read_many(addrs)
    if values[0] != (D.MAGIC, 0):
        raise Mismatch(f"magic {values[0]}")
    await env.idle(6)
    env.check("identification")


def build_params() -> D.Params:
    """The build's parameters, handed over by the pytest entry (the cases depend on them)."""
    values = [int(v) for v in os.environ.get("AXI4_PARAMS", "64,4,0,16,16,8,64").split(",")]
    data_w, id_w, user_w, max_wr, max_rd, early_w, depth = values
    return D.Params(ID_W=id_w, DATA_W=data_w, USER_W=user_w, MAX_WR=max_wr, MAX_RD=max_rd,
                    EARLY_W=early_w, HIST_DEPTH=depth)


def make_rule_test(case):
    async def rule_case(dut):
        env = await start(dut)
        if env.model.irq_enable != 0x3F:
            await env.write(D.REG_IRQ_ENABLE, 0x3F)
        await fresh(env, case.cfg)
        await run_cycles(env, case.cycles)
        await env.idle(4)
        regs = list(RECORD_REGS)
        if case.code is not None:
            regs.append(D.REG_FAULT_COUNT0 + case.code)
        await env.read_many(regs)
        # The hand-worked expectation of the case (the design's reads are compared with the
        # model cycle by cycle; this checks the model against the case).
        model = env.model
        raised = [c for c in range(D.NUM_FAULTS) if model.counts[c]]
        if case.code is None and raised:
            raise Mismatch(f"{case.name}: legal case raised {raised} in the model")
        if case.code is not None:
            rec = model.record
            if raised != [case.code] or rec is None or (rec.id, rec.addr, rec.beat) != case.ctx:
                raise Mismatch(f"{case.name}: model raised {raised} record {rec}")
        if model.cap_sticky != case.caps:
            raise Mismatch(f"{case.name}: capacity events {model.cap_sticky} in the model")
        env.check(case.name)

    rule_case.__name__ = rule_case.__qualname__ = "rule_" + case.name
    rule_case.__doc__ = (f"Directed case {case.name}: "
                         + ("the nearest legal case, no fault" if case.code is None else
                            f"exactly {D.FAULT_NAMES[case.code]} with its record"))
    return cocotb.test()(rule_case)


for _case in all_cases(build_params(), build_params().HIST_DEPTH):
    globals()["rule_" + _case.name] = make_rule_test(_case)


@cocotb.test()
async def capacity_limits(dut):
    """Legal traffic with more transactions in flight than the trackers hold: capacity
    events, no fault, and checking resumes after a quiet interface."""
    env = await start(dut)
    await fresh(env)
    await run_cycles(env, [idle_pins(0)] * 2 + [idle_pins()] * 2)
    p = env.p
    bus = LegalBus(p, SEED + 1, max_wr=p.MAX_WR + 4, max_rd=p.MAX_RD + 4, early=p.EARLY_W + 4)
    for _ in range(4):
        for _ in range(1000):
            await env.cycle(bus.next_pins())
        while not bus.idle():
            await env.cycle(bus.next_pins(feed=False))
        await env.idle(3)
    await env.read_many([D.REG_CAP_STICKY, D.REG_CAP_COUNT0, D.REG_CAP_COUNT0 + 1,
                         D.REG_CAP_COUNT0 + 2, D.REG_FAULT_STICKY_LO, D.REG_FAULT_STICKY_HI,
                         D.REG_STATUS, D.REG_TRACK])
    if env.model.sticky:
        raise Mismatch(f"legal traffic over capacity raised faults {env.model.sticky:#x}")
    if env.model.cap_sticky == 0:
        raise Mismatch("no capacity event")
    # checking resumed: a violation is caught again
    await run_cycles(env, [cyc(Bp(1))] + [idle_pins()] * 4)
    if not env.model.sticky >> D.CODE["B_NO_ADDR"] & 1:
        raise Mismatch("B_NO_ADDR not raised after the quiet interface")
    env.check("capacity_limits")


@cocotb.test()
async def legal_traffic(dut):
    """Long random legal traffic on every channel with random back-pressure: no fault, no
    capacity event, every history entry as the model's."""
    env = await start(dut)
    await fresh(env)
    cycles = int(os.environ.get("AXI4_TRAFFIC_CYCLES", "20000"))
    for seed in range(2):
        bus = LegalBus(env.p, SEED + 10 + seed)
        for _ in range(cycles // 2):
            await env.cycle(bus.next_pins())
        while not bus.idle():
            await env.cycle(bus.next_pins(feed=False))
    await env.idle(4)
    await env.read_many([D.REG_FAULT_STICKY_LO, D.REG_FAULT_STICKY_HI, D.REG_CAP_STICKY,
                         D.REG_STATUS, D.REG_TRACK, D.REG_HIST_VALID, D.REG_HIST_WPTR])
    if env.model.sticky or env.model.cap_sticky:
        raise Mismatch(f"legal traffic raised {env.model.sticky:#x} / {env.model.cap_sticky}")
    # freeze by software and read the whole ring back
    await env.command(D.CMD_SW_TRIGGER)
    await env.idle(env.p.HIST_DEPTH + 4)
    await read_ring(env)
    env.check("legal_traffic")


async def read_ring(env: TopEnv):
    base = env.p.hist_base
    valid = env.model.ring.valid
    addrs = [base + index * D.ENTRY_WORDS + word for index in range(valid)
             for word in range(D.ENTRY_WORDS)]
    for start in range(0, len(addrs), 64):
        await env.read_many(addrs[start:start + 64])


async def perturbed(dut, name: str, w_hs_only: bool, kinds=tuple(range(9))):
    env = await start(dut)
    await fresh(env)
    await env.write(D.REG_IRQ_ENABLE, 0x3F)
    raised = set()
    for seed in range(3):
        await run_cycles(env, [idle_pins(0)] * 2 + [idle_pins()] * 2)
        bus = LegalBus(env.p, SEED + 50 + seed)
        bus.perturb = 0.01
        bus.perturb_w_hs_only = w_hs_only
        bus.perturb_kinds = kinds
        for _ in range(3000):
            await env.cycle(bus.next_pins())
        await env.read_many([D.REG_FAULT_STICKY_LO, D.REG_FAULT_STICKY_HI, D.REG_FV_INFO,
                             D.REG_FV_ID, D.REG_FV_ADDR, D.REG_FV_BEAT, D.REG_FV_TIME,
                             D.REG_CAP_STICKY, D.REG_STATUS, D.REG_TRACK, D.REG_IRQ_PENDING]
                            + [D.REG_FAULT_COUNT0 + k for k in range(D.NUM_FAULTS)])
        raised |= {k for k in range(D.NUM_FAULTS) if env.model.counts[k]}
        await env.command(D.CMD_CLEAR)
    if len(raised) < 5:
        raise Mismatch(f"the perturbations raised only {sorted(raised)}")
    env.check(name)


@cocotb.test()
async def perturbed_traffic(dut):
    """Random traffic with occasional faults on the pins (strobes, responses, IDs, RLAST,
    payload changes while waiting, reserved encodings): every fault, counter, record and
    tracker state as the model's, cycle by cycle."""
    await perturbed(dut, "perturbed_traffic", False)


@cocotb.test()
async def perturbed_traffic_w_handshake(dut):
    """The same, with W payload faults only in W handshake cycles (no W fault recorded on
    a waiting beat)."""
    await perturbed(dut, "perturbed_traffic_w_handshake", True)


@cocotb.test()
async def perturbed_traffic_stable_bid(dut):
    """The same, with W payload faults only in W handshake cycles and no BID change."""
    await perturbed(dut, "perturbed_traffic_stable_bid", True, (0, 1, 2, 3, 4, 6, 7, 8))


@cocotb.test()
async def register_traffic(dut):
    """Random register reads, W1C writes and commands (CLEAR, REARM, SW_TRIGGER, COMMIT of a
    random valid or invalid set) while perturbed traffic runs: every output as the model's."""
    await random_registers(dut, "register_traffic", True)


@cocotb.test()
async def register_traffic_no_sw_trigger(dut):
    """The same without SW_TRIGGER and with READY limits of 100 cycles or more."""
    await random_registers(dut, "register_traffic_no_sw_trigger", False)


async def random_registers(dut, name: str, all_commands: bool):
    env = await start(dut)
    await fresh(env)
    rng = random.Random(SEED + 60)
    p = env.p
    bus = LegalBus(p, SEED + 61)
    bus.perturb = 0.004
    bus.perturb_w_hs_only = True
    bus.perturb_kinds = (0, 1, 2, 3, 4, 6, 7, 8)
    readable = ([a for a in range(0x000, 0x008)] + [0x010, 0x011, 0x012]
                + list(range(0x020, 0x02B)) + list(range(0x030, 0x040))
                + [D.REG_FAULT_COUNT0 + k for k in range(D.NUM_FAULTS)]
                + [D.CFG_STAGED + k for k in range(D.CFG_WORDS)]
                + [D.CFG_ACTIVE + k for k in range(D.CFG_WORDS)]
                + [p.hist_base + k for k in range(16)])
    for _ in range(4000):
        if not env.queue and rng.random() < 0.3:
            pick = rng.random()
            if pick < 0.7:
                addr = rng.choice(readable)
                if addr == D.REG_HIST_TRIG and not all_commands \
                        and not env.model.ring.trig_placed:
                    addr = D.REG_HIST_VALID  # the unplaced index is a known failure of its own
                env.queue_access(False, addr)
            elif pick < 0.8:
                env.queue_access(True, rng.choice((D.REG_FAULT_STICKY_LO, D.REG_FAULT_STICKY_HI,
                                                   D.REG_CAP_STICKY, D.REG_IRQ_PENDING,
                                                   D.REG_IRQ_ENABLE)),
                                 rng.getrandbits(32))
            elif pick < 0.9:
                commands = (D.CMD_CLEAR, D.CMD_REARM, D.CMD_CANCEL)
                if all_commands:
                    commands += (D.CMD_SW_TRIGGER,)
                env.queue_access(True, D.REG_COMMAND, rng.choice(commands))
            else:
                offset = rng.randrange(D.CFG_WORDS)
                word = rng.getrandbits(32) if offset < 2 else rng.choice(
                    (0, 1, 7, 20, 0xFFFF, (rng.randrange(2 * p.HIST_DEPTH) << 16) | 1))
                if offset == D.CFG_READY_LIMIT and not all_commands:
                    word = rng.choice((100, 1000, 0xFFFF))
                env.queue_access(True, D.CFG_STAGED + offset, word)
                env.queue_access(True, D.REG_COMMAND, D.CMD_COMMIT)
        await env.cycle(bus.next_pins())
    while env.queue:
        await env.cycle(bus.next_pins())
    await env.idle(8)
    await fresh(env)
    env.check(name)


@cocotb.test()
async def sw_trigger_entry(dut):
    """SW_TRIGGER with an entry in every cycle: the trigger entry is the one of the E cycle
    that is the command's S1 cycle, and freeze_count entries follow it."""
    env = await start(dut)
    await fresh(env, default_cfg(env).with_(freeze_count=3))
    entry = cyc(ARp(ax(1, 0x100)))
    env.source = lambda: entry
    await env.idle(5)
    await env.command(D.CMD_SW_TRIGGER)
    await env.idle(8)
    env.source = None
    await env.read_many([D.REG_STATUS, D.REG_HIST_VALID, D.REG_HIST_TRIG, D.REG_HIST_WPTR])
    await run_cycles(env, [idle_pins(0)] * 2 + [idle_pins()] * 2)
    await fresh(env)
    env.check("sw_trigger_entry")


def saturation_cycles(n: int):
    """A write left open, AWVALID waiting, and an R beat with no read in every cycle, for n
    cycles; then the write's data and response."""
    held = cyc(AWp(ax(3, 0x700), 0), Rp(9))
    return ([cyc(AWp(ax(2, 0x600)))] + [held] * n
            + [cyc(AWp(ax(3, 0x700)), Wp()), cyc(Wp()), cyc(Bp(2)), cyc(Bp(3))])


@cocotb.test()
async def saturation_limits(dut):
    """At the limits of the 16-bit counters: the fault counter saturates at 65,535; a READY
    wait at the reset limit of 65,535 fires in its 65,535th cycle; a write open for more than
    65,535 cycles is never a hang at the reset limit (the wait saturates)."""
    env = await start(dut)
    await fresh(env)
    await run_cycles(env, saturation_cycles(65540))
    await env.idle(4)
    await env.read_many([D.REG_FAULT_COUNT0 + D.CODE["R_NO_READ"],
                         D.REG_FAULT_COUNT0 + D.CODE["AW_READY_WAIT"],
                         D.REG_FAULT_COUNT0 + D.CODE["WR_HANG"], D.REG_FAULT_STICKY_LO,
                         D.REG_FAULT_STICKY_HI, D.REG_FV_INFO])
    counts = env.model.counts
    if (counts[D.CODE["R_NO_READ"]], counts[D.CODE["AW_READY_WAIT"]],
            counts[D.CODE["WR_HANG"]]) != (65535, 1, 0):
        raise Mismatch("model counts off the hand-worked ones")
    await fresh(env)
    env.check("saturation_limits")


@cocotb.test()
async def history_freeze_and_readout(dut):
    """A violation freezes the ring freeze_count entries later; readout while recording and
    in POST is refused, beyond the valid count too; REARM records again; freeze counts of 0
    and DEPTH - 1."""
    env = await start(dut)
    depth = env.p.HIST_DEPTH
    for freeze in (3, 0, depth - 1):
        await fresh(env, default_cfg(env).with_(freeze_count=freeze))
        bus = LegalBus(env.p, SEED + 20 + freeze)
        for _ in range(depth + 5):
            await env.cycle(bus.next_pins())
        while not bus.idle():
            await env.cycle(bus.next_pins(feed=False))
        base = env.p.hist_base
        await env.read_many([base, D.REG_STATUS])  # RECORDING: refused
        await run_cycles(env, [cyc(Rp(2))])  # R_NO_READ: the trigger
        await env.read_many([base, D.REG_STATUS, D.REG_HIST_TRIG])  # POST (or FROZEN)
        bus = LegalBus(env.p, SEED + 30 + freeze)
        for _ in range(2 * depth + 10):
            await env.cycle(bus.next_pins())
        while not bus.idle():
            await env.cycle(bus.next_pins(feed=False))
        await env.idle(3)
        await env.read_many([D.REG_STATUS, D.REG_HIST_VALID, D.REG_HIST_WPTR, D.REG_HIST_TRIG,
                             D.REG_IRQ_PENDING])
        if env.model.ring.state != D.HIST_FROZEN:
            raise Mismatch(f"freeze {freeze}: model ring not frozen")
        await read_ring(env)
        await env.read_many([base + depth * D.ENTRY_WORDS - 1, base + depth * D.ENTRY_WORDS])
    await env.command(D.CMD_REARM)
    await env.read_many([D.REG_STATUS, D.REG_HIST_VALID, env.p.hist_base])
    env.check("history_freeze_and_readout")


@cocotb.test()
async def register_errors(dut):
    """Every slave error cause, the error log with its time, the interrupt pin."""
    env = await start(dut)
    await fresh(env)
    await env.write(D.REG_IRQ_ENABLE, 1 << D.IRQ_SLAVE_ERROR)
    base = env.p.hist_base
    await env.read_many([0x008, 0x013, 0x02B, 0x072, 0x0FF, 0x106, 0x1FF, 0x206, 0x300, 0x0FFF,
                         base + env.p.HIST_DEPTH * D.ENTRY_WORDS, base])
    await env.read_many([D.REG_SERR_INFO, D.REG_SERR_ADDR, D.REG_SERR_TIME,
                         D.REG_SERR_TIME_HI, D.REG_IRQ_PENDING])
    for addr, data in ((D.REG_MAGIC, 1), (D.REG_STATUS, 1), (D.REG_FV_INFO, 0),
                       (D.REG_FAULT_COUNT0 + 7, 0), (D.CFG_ACTIVE + 2, 0), (base + 3, 0),
                       (0x0FF, 0), (0x106, 0), (0x2000, 0), (D.REG_COMMAND, 0),
                       (D.REG_COMMAND, 6), (D.REG_COMMAND, 15)):
        await env.write(addr, data)
    await env.read_many([D.REG_SERR_INFO, D.REG_SERR_ADDR, D.REG_SERR_TIME,
                         D.REG_SERR_TIME_HI, D.REG_IRQ_PENDING])
    # write-one-to-clear of the pending bit, then CLEAR of the log
    await env.write(D.REG_IRQ_PENDING, 1 << D.IRQ_SLAVE_ERROR)
    await env.command(D.CMD_CLEAR)
    await env.read_many([D.REG_SERR_INFO, D.REG_SERR_TIME, D.REG_IRQ_PENDING])
    # reads of WO registers give 0 without error; W1C sticky bits
    await run_cycles(env, [cyc(Bp(4))] + [idle_pins()] * 4)
    await env.read_many([D.REG_FAULT_STICKY_HI, D.REG_COMMAND])
    await env.write(D.REG_FAULT_STICKY_HI, 1 << (D.CODE["B_NO_ADDR"] - 32))
    await env.read_many([D.REG_FAULT_STICKY_HI, D.REG_FV_INFO, D.REG_STATUS])
    await env.idle(4)
    env.check("register_errors")


@cocotb.test()
async def commit_validation(dut):
    """Every reject reason keeps the old set; a landing applies at the next E cycle; a limit
    lowered during a running wait fires at once; enables gate faults and fault_o."""
    env = await start(dut)
    await fresh(env)
    depth = env.p.HIST_DEPTH
    base = default_cfg(env)
    for bad in (base.with_(freeze_count=depth), base.with_(ready_limit=0),
                base.with_(wr_limit=0), base.with_(rd_limit=0),
                base.with_(freeze_count=0xFFFF, rd_limit=0)):
        await env.commit(bad)
        await env.read_many([D.REG_COMMIT_STATUS, D.REG_COMMIT_COUNT, D.CFG_ACTIVE + 2,
                             D.CFG_ACTIVE + 3, D.CFG_STAGED + 2, D.REG_IRQ_PENDING])
    await env.commit(base.with_(freeze_count=depth - 1))
    await env.read_many([D.REG_COMMIT_STATUS, D.REG_COMMIT_COUNT] +
                        [D.CFG_ACTIVE + k for k in range(D.CFG_WORDS)])
    # a READY wait running when the limit is lowered below it
    waiting = [cyc(ARp(ax(1, 0x100), 0)) for _ in range(12)]
    await run_cycles(env, waiting[:6])
    env.queue_access(True, D.CFG_STAGED + D.CFG_READY_LIMIT, 3)
    env.queue_access(True, D.REG_COMMAND, D.CMD_COMMIT)
    await run_cycles(env, waiting[6:] + [cyc(ARp(ax(1, 0x100))), cyc(Rp(1))] + [idle_pins()] * 4)
    await env.read_many([D.REG_FAULT_STICKY_LO, D.REG_FV_INFO, D.REG_FV_TIME])
    # a read outstanding when the liveness limit is lowered below its wait: RD_HANG at once
    await fresh(env)
    await run_cycles(env, [cyc(ARp(ax(2, 0x180)))] + [idle_pins()] * 20)
    env.queue_access(True, D.CFG_STAGED + D.CFG_RD_LIMIT, 5)
    env.queue_access(True, D.REG_COMMAND, D.CMD_COMMIT)
    await run_cycles(env, [idle_pins()] * 6 + [cyc(Rp(2))] + [idle_pins()] * 4)
    await env.read_many([D.REG_FAULT_STICKY_HI, D.REG_FV_INFO, D.REG_FV_ID, D.REG_FV_ADDR,
                         D.REG_FV_TIME, D.REG_FAULT_COUNT0 + D.CODE["RD_HANG"]])
    if not env.model.sticky >> D.CODE["RD_HANG"] & 1:
        raise Mismatch("RD_HANG not raised after the limit was lowered")
    await fresh(env)
    # a disabled code is ignored; fault_o follows the enables of the set sticky bits
    await fresh(env, base.with_(fault_en=D.ALL_FAULTS & ~(1 << D.CODE["R_NO_READ"])))
    await run_cycles(env, [cyc(Rp(3))] + [idle_pins()] * 4)
    await env.read_many([D.REG_FAULT_STICKY_HI, D.REG_FV_INFO, D.REG_STATUS])
    await fresh(env)
    await env.idle(4)
    env.check("commit_validation")


@cocotb.test()
async def trig_in_and_time_base(dut):
    """trig_i freezes the history when enabled and not otherwise; SW_TRIGGER pulses trig_o
    and freezes it; the time base loads and reads atomically."""
    env = await start(dut)
    await fresh(env, default_cfg(env).with_(trig_in_en=0, freeze_count=2))
    await run_cycles(env, [cyc(ARp(ax(1, 0x100)), trig=1), cyc(Rp(1))] + [idle_pins()] * 4)
    await env.read_many([D.REG_STATUS, D.REG_HIST_VALID])
    await fresh(env, default_cfg(env).with_(trig_in_en=1, freeze_count=2))
    await run_cycles(env, [cyc(ARp(ax(1, 0x100)), trig=1), cyc(Rp(1))]
                     + [cyc(ARp(ax(2, 0x40 * k))) for k in range(4)]
                     + [cyc(Rp(2))] * 4 + [idle_pins()] * 4)
    await env.read_many([D.REG_STATUS, D.REG_HIST_TRIG, D.REG_HIST_VALID])
    await read_ring(env)
    await fresh(env)
    await env.command(D.CMD_SW_TRIGGER)
    await env.idle(4)
    await env.read_many([D.REG_STATUS, D.REG_HIST_TRIG])
    await env.write(D.REG_TIME_LOAD_LO, 0xFFFF_FFF0)
    await env.write(D.REG_TIME_LOAD_HI, 0x0000_0012)
    await env.read_many([D.REG_TIMESTAMP, D.REG_TIMESTAMP_HI, D.REG_TIME_LOAD_LO])
    await env.idle(20)
    await env.read_many([D.REG_TIMESTAMP, D.REG_TIMESTAMP_HI])
    await run_cycles(env, [cyc(Bp(2))] + [idle_pins()] * 4)
    await env.read_many([D.REG_FV_TIME, D.REG_FV_TIME_HI, D.REG_FV_INFO])
    env.check("trig_in_and_time_base")


@cocotb.test()
async def commit_freeze_count_boundary(dut):
    """freeze_count (and trig_in_en) changed by a COMMIT whose S1 cycle falls from three cycles
    before to three after the trigger's E cycle (a reserved AR burst, a tapped trig_i, or a
    SW_TRIGGER next to the COMMIT), then legal traffic: the ring freezes freeze_count entries
    after the trigger entry with the count of the set its E cycle was under; state, valid
    count, write position, trigger index and the frozen entries read back."""
    env = await start(dut)
    failing = []
    for run in commit_runs(env.p.HIST_DEPTH):
        errors = len(env.errors)
        await run_cycles(env, [idle_pins(0)] * 2 + [idle_pins()] * 2)
        await fresh(env, run.old)
        await env.write(D.CFG_STAGED + D.CFG_CTRL, D.cfg_words(run.new)[D.CFG_CTRL])
        for index, pins in enumerate(run.cycles):
            for at, cmd in ((run.commit_at, D.CMD_COMMIT), (run.sw_at, D.CMD_SW_TRIGGER)):
                if index == at:
                    if env.queue:
                        raise Mismatch(f"{run.name}: register queue busy in cycle {index}")
                    env.queue_access(True, D.REG_COMMAND, cmd)
            await env.cycle(pins)
        await env.idle(4)
        await env.read_many([D.REG_STATUS, D.REG_HIST_VALID, D.REG_HIST_WPTR, D.REG_HIST_TRIG,
                             D.REG_COMMIT_STATUS, D.CFG_ACTIVE + D.CFG_CTRL])
        ring = env.model.ring
        frozen = ring.state == D.HIST_FROZEN
        # The hand-worked expectation of the run (the design's reads are compared with the
        # model cycle by cycle; this checks the model against the run).
        if (frozen, ring.trig_placed, ring.valid, ring.trig_index) != (
                run.placed, run.placed, run.valid, run.trig_index):
            raise Mismatch(f"{run.name}: model ring frozen {frozen}, placed {ring.trig_placed}, "
                           f"{ring.valid} entries, trigger {ring.trig_index}")
        if frozen:
            await read_ring(env)
        else:
            await env.read_many([env.p.hist_base])  # still recording: refused
        if len(env.errors) > errors:
            failing.append(run.name)
    await run_cycles(env, [idle_pins(0)] * 2 + [idle_pins()] * 2)
    await fresh(env)
    if failing:
        raise Mismatch(f"commit_freeze_count_boundary: {len(env.errors)} mismatches in runs "
                       f"{failing}, first: {env.errors[0]}")
    env.check("commit_freeze_count_boundary")


@cocotb.test()
async def hist_trig_unplaced(dut):
    """REG_HIST_TRIG with no trigger since the re-arm: the index equals the valid count."""
    env = await start(dut)
    entry = [cyc(ARp(ax(1, 0x100))), cyc(Rp(1))]
    # a trigger at entry 5, then a re-arm: no trigger placed since
    await fresh(env, default_cfg(env).with_(trig_in_en=0, freeze_count=3))
    await run_cycles(env, entry * 2 + [cyc(ARp(ax(1, 0x100)))])
    await env.command(D.CMD_SW_TRIGGER)
    await run_cycles(env, [cyc(Rp(1))] + entry * 2 + [idle_pins()] * 4)
    await env.read_many([D.REG_HIST_VALID, D.REG_HIST_TRIG])
    await env.command(D.CMD_REARM)
    await run_cycles(env, entry + [idle_pins()] * 4)
    await env.read_many([D.REG_HIST_VALID, D.REG_HIST_WPTR, D.REG_HIST_TRIG])
    # a wrapped ring with no trigger
    await run_cycles(env, entry * (env.p.HIST_DEPTH // 2 + 5) + [idle_pins()] * 4)
    await env.read_many([D.REG_HIST_VALID, D.REG_HIST_WPTR, D.REG_HIST_TRIG])
    await fresh(env)
    env.check("hist_trig_unplaced")


@cocotb.test()
async def reset_in_operation(dut):
    """rst_ni in the middle of traffic (with the watched ARESETn), and the watched ARESETn
    alone: every control flop returns to reset, then legal traffic raises nothing."""
    env = await start(dut)
    await fresh(env)
    bus = LegalBus(env.p, SEED + 40)
    for _ in range(500):
        await env.cycle(bus.next_pins())
    await run_cycles(env, [cyc(Bp(1))])  # a violation in flight through the pipeline
    await env.hold_reset(2, idle_pins(0))
    await run_cycles(env, [idle_pins(0), idle_pins(), idle_pins()])
    await env.read_many([D.REG_STATUS, D.REG_FAULT_STICKY_HI, D.REG_FV_INFO, D.REG_HIST_VALID,
                         D.REG_TRACK, D.REG_COMMIT_COUNT])
    bus = LegalBus(env.p, SEED + 41)
    for _ in range(1500):
        await env.cycle(bus.next_pins())
    # the watched reset alone, in the middle of traffic: trackers empty, then fresh traffic
    await run_cycles(env, [idle_pins(0)] * 3 + [idle_pins()] * 2)
    bus = LegalBus(env.p, SEED + 42)
    for _ in range(1500):
        await env.cycle(bus.next_pins())
    while not bus.idle():
        await env.cycle(bus.next_pins(feed=False))
    await env.idle(4)
    await env.read_many([D.REG_FAULT_STICKY_LO, D.REG_FAULT_STICKY_HI, D.REG_STATUS,
                         D.REG_TRACK])
    if env.model.sticky:
        raise Mismatch(f"faults after reset: {env.model.sticky:#x}")
    env.check("reset_in_operation")


@cocotb.test()
async def cover_points(dut):
    """Every rule, burst type, size, length class and channel-stall pattern was seen."""
    from cocotb_coverage.coverage import coverage_db
    env = await start(dut)
    path = os.environ.get("AXI4_COVER_DB")
    if path:
        export_coverage(path)
    missing = []
    for name in ("top.rule", "top.capacity", "top.burst", "top.addr_chan", "top.length",
                 "top.stall", "top.burst_x_chan"):
        item = coverage_db[name]
        if item.coverage < item.size:
            missing.append(f"{name} {item.coverage}/{item.size}")
    size_item = coverage_db["top.size"]
    sizes_hit = {b for b, hits in size_item.detailed_coverage.items() if hits}
    if not set(range(env.p.bus_size + 1)) <= sizes_hit:
        missing.append(f"top.size {sorted(sizes_hit)}")
    if missing:
        raise Mismatch(f"cover points not hit: {missing}")
    env.check("cover_points")
