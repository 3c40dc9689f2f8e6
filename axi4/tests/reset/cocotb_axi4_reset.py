"""Checker-reset bench of axi4_checker: its own reset (rst_ni) while the watched interface is
busy. The trackers are unsynchronised afterwards: beats they cannot place are counted, never
faulted, until a watched reset or a SYNC command; the handshake and address rules check from
the first cycle. Every output and every register read is compared with the model; the
directed cases also check the model against their hand-worked outcome."""

import cocotb
from cocotb.triggers import FallingEdge

from axi4_model import defs as D
from axi4_model.checker import Checker, idle_pins
from axi4_model.defs import CODE, EXOKAY, OKAY
from axi4_model.scenarios import ARp, AWp, Bp, Rp, Wp, ax, cyc
from axi4_model.traffic import LegalBus
from axi4_top_env import Mismatch, TopEnv
from cocotb_axi4_top import fresh, read_ring, run_cycles, start
from reset_cases import busy_point, channel_rule_cases, in_flight, valid_reset_cases, waiting

SEED = 23
# Cycle budget of a phase that waits for the traffic to reach a state.
PHASE_LIMIT = 20000
# Cycles of traffic after the checker's reset, before the interface is reset or synchronised.
UNSYNC_CYCLES = 800
# Cycles of traffic once synchronised again.
SYNC_CYCLES = 800
STATUS_REGS = (D.REG_STATUS, D.REG_TRACK, D.REG_UNPLACED, D.REG_FAULT_STICKY_LO,
               D.REG_FAULT_STICKY_HI, D.REG_CAP_STICKY, D.REG_FV_INFO, D.REG_FV_ID,
               D.REG_FV_ADDR, D.REG_FV_BEAT, D.REG_FV_TIME, D.REG_FV_TIME_HI, D.REG_IRQ_PENDING,
               D.REG_SERR_INFO)
TRACKER_COUNTS = tuple(D.REG_FAULT_COUNT0 + code for code in range(CODE["WLAST"], D.NUM_FAULTS))
CAP_COUNTS = tuple(D.REG_CAP_COUNT0 + k for k in range(D.NUM_CAPS))


# -- the checker's own reset ------------------------------------------------------------------
async def checker_reset(env: TopEnv, reset_pins: list):
    """rst_ni low for one cycle per entry of `reset_pins`, the watched interface driven with
    them (it goes on, ARESETn as they give it); the model restarts at the release with the
    tap's ARESETn flop holding the pin of the last reset cycle."""
    dut = env.dut
    dut.rst_ni.value = 0
    env.queue = []
    for pins in reset_pins:
        env._drive(pins, None)
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    env.model.reset(reset_pins[-1]["aresetn"])
    env.fault_cycles = []
    env.waits = [0] * 5


async def traffic(env: TopEnv, bus: LegalBus, cycles: int, feed: bool = True, peak=None):
    """`cycles` cycles of the bus; `peak` (a list of writes, reads, early beats) keeps the most
    in flight on the interface."""
    for _ in range(cycles):
        await env.cycle(bus.next_pins(feed))
        if peak is not None:
            man = bus.manager
            peak[:] = [max(peak[0], man.wr_open), max(peak[1], man.rd_open),
                       max(peak[2], man.early_beats())]


async def drain(env: TopEnv, bus: LegalBus):
    cycles = 0
    while not bus.idle():
        await env.cycle(bus.next_pins(feed=False))
        cycles += 1
        if cycles > PHASE_LIMIT:
            raise Mismatch("the traffic did not drain")


async def reset_at_busy_point(env: TopEnv, bus: LegalBus, min_cycles: int, need_waiting: int,
                              reset_cycles: int):
    """Traffic up to a cycle with writes, write data and reads in flight and `need_waiting`
    VALIDs waiting; then rst_ni for `reset_cycles` cycles with the traffic going on and those
    VALIDs kept waiting (READY low) through the reset and the first two cycles after it."""
    cycles = 0
    while True:
        pins = bus.next_pins()
        await env.cycle(pins)
        cycles += 1
        if cycles >= min_cycles and busy_point(bus, pins, need_waiting):
            break
        if cycles > PHASE_LIMIT:
            raise Mismatch("no busy point in the traffic")
    held = waiting(pins)
    env.dut._log.info(f"checker reset after pins cycle {env.model.cycle - 1}: waiting "
                      f"{sorted(held)}, in flight {in_flight(bus)}")
    bus.hold_ready = set(held)
    await checker_reset(env, [bus.next_pins() for _ in range(reset_cycles)])
    await traffic(env, bus, 2)
    bus.hold_ready = set()
    return held


async def read_under(env: TopEnv, bus: LegalBus, addrs):
    """Register reads while the traffic goes on."""
    env.source = bus.next_pins
    await env.read_many(list(addrs))
    env.source = None


def model_faults(env: TopEnv) -> dict:
    return {D.FAULT_NAMES[code]: env.model.counts[code] for code in range(D.NUM_FAULTS)
            if env.model.counts[code]}


def expect(env: TopEnv, name: str, faults: dict, record=None, unplaced=None, unsync=None,
           caps=0):
    """The model against the hand-worked outcome of a directed case."""
    model = env.model
    got = model_faults(env)
    if got != faults:
        raise Mismatch(f"{name}: model raised {got}, hand-worked {faults}")
    if record is not None:
        rec = model.record
        seen = None if rec is None else (D.FAULT_NAMES[rec.code], rec.id, rec.addr, rec.beat)
        if seen != record[:4] or (len(record) > 4 and rec.time != record[4]):
            raise Mismatch(f"{name}: model record {rec}, hand-worked {record}")
    if unplaced is not None and model.unplaced != unplaced:
        raise Mismatch(f"{name}: model unplaced {model.unplaced}, hand-worked {unplaced}")
    if unsync is not None and model.checker.unsync != unsync:
        raise Mismatch(f"{name}: model UNSYNC {model.checker.unsync}, hand-worked {unsync}")
    if model.cap_sticky != caps:
        raise Mismatch(f"{name}: model capacity events {model.cap_sticky}, hand-worked {caps}")


async def read_outcome(env: TopEnv):
    """Every status register and the counter of every raised code, compared with the model."""
    await env.idle(4)
    raised = [D.REG_FAULT_COUNT0 + code for code in range(D.NUM_FAULTS) if env.model.counts[code]]
    await env.read_many(list(STATUS_REGS) + raised)


def check_quiet(env: TopEnv, what: str):
    """Legal traffic: no fault and no capacity event in the model (the design is compared with
    it in every cycle); while unsynchronised every tracker structure at its reset value."""
    if env.model.sticky or env.model.cap_sticky:
        raise Mismatch(f"{what}: model raised {model_faults(env)}, capacity "
                       f"{env.model.cap_sticky:#x}")
    chk = env.model.checker
    if chk.unsync and chk.track_state() != Checker(env.p).track_state():
        raise Mismatch(f"{what}: model trackers not at reset while unsynchronised: "
                       f"{chk.track_state()}")


async def sync(env: TopEnv):
    await env.command(D.CMD_SYNC)


# -- random traffic with the checker's reset in the middle -------------------------------------
# (traffic seed, cycles before the reset point, VALIDs waiting at it, cycles of rst_ni)
ARESETN_ROUNDS = ((SEED + 1, 200, 2, 3), (SEED + 2, 600, 3, 1), (SEED + 3, 350, 1, 5))
SYNC_ROUNDS = ((SEED + 11, 250, 3, 2), (SEED + 12, 500, 2, 4))


@cocotb.test()
async def reset_traffic_then_aresetn(dut):
    """Random legal traffic, rst_ni at a point with writes, write data and reads in flight and
    VALIDs waiting across it (three seeds and points): no fault at all, the beats the trackers
    cannot place counted as the model's, UNSYNC and the tracker fill read under traffic; then
    ARESETn in the middle of the traffic synchronises: new legal traffic raises nothing, an
    orphan B (B_NO_ADDR) and a missing WLAST (WLAST) are caught."""
    env = await start(dut)
    for seed, before, need, reset_cycles in ARESETN_ROUNDS:
        bus = LegalBus(env.p, seed)
        await reset_at_busy_point(env, bus, before, need, reset_cycles)
        await traffic(env, bus, UNSYNC_CYCLES // 2)
        await read_under(env, bus, STATUS_REGS + CAP_COUNTS)
        await traffic(env, bus, UNSYNC_CYCLES // 2)
        await read_under(env, bus, STATUS_REGS + TRACKER_COUNTS)
        check_quiet(env, f"seed {seed} unsynchronised")
        if not env.model.checker.unsync or env.model.unplaced == 0:
            raise Mismatch(f"seed {seed}: model not unsynchronised or nothing unplaced")
        # ARESETn in the middle of the traffic: every VALID drops, the interface starts anew
        await run_cycles(env, [idle_pins(0)] * 2 + [idle_pins()])
        unplaced = env.model.unplaced
        bus = LegalBus(env.p, seed + 100)
        await traffic(env, bus, SYNC_CYCLES)
        await drain(env, bus)
        await read_outcome(env)
        check_quiet(env, f"seed {seed} after ARESETn")
        expect(env, f"seed {seed} after ARESETn", {}, unplaced=unplaced, unsync=False)
        # checking is back: an orphan B, then a burst of two beats with no WLAST
        await run_cycles(env, [cyc(Bp(5))] + [idle_pins()] * 2
                         + [cyc(AWp(ax(3, 0x200, 1, 2))), cyc(Wp(0, 0)), cyc(Wp(0, 0)),
                            cyc(Bp(3))])
        await read_outcome(env)
        expect(env, f"seed {seed} injected", {"B_NO_ADDR": 1, "WLAST": 1},
               record=("B_NO_ADDR", 5, 0, 0), unplaced=unplaced, unsync=False)
    env.check("reset_traffic_then_aresetn")


@cocotb.test()
async def reset_traffic_then_sync(dut):
    """Random legal traffic with rst_ni in the middle (two seeds and points), over the
    trackers' capacity while unsynchronised (no capacity event then); the traffic drains, SYNC
    at the quiet point: UNSYNC clears, new legal traffic is tracked and raises nothing; an
    orphan B, an R with no read and a missing WLAST are caught."""
    env = await start(dut)
    p = env.p
    peak = [0, 0, 0]
    for seed, before, need, reset_cycles in SYNC_ROUNDS:
        bus = LegalBus(p, seed, max_wr=2 * p.MAX_WR, max_rd=2 * p.MAX_RD, early=2 * p.EARLY_W)
        await reset_at_busy_point(env, bus, before, need, reset_cycles)
        await traffic(env, bus, UNSYNC_CYCLES, peak=peak)
        await read_under(env, bus, STATUS_REGS + CAP_COUNTS)
        await drain(env, bus)
        await env.idle(3)
        check_quiet(env, f"seed {seed} unsynchronised")
        await sync(env)
        await env.read_many([D.REG_STATUS, D.REG_TRACK, D.REG_SERR_INFO])
        unplaced = env.model.unplaced
        expect(env, f"seed {seed} at SYNC", {}, unplaced=unplaced, unsync=False)
        # tracked from here: legal traffic within the capacity raises nothing
        bus.manager.max_wr, bus.manager.max_rd = p.MAX_WR, p.MAX_RD
        bus.manager.early_limit = p.EARLY_W
        await traffic(env, bus, SYNC_CYCLES // 2)
        await read_under(env, bus, [D.REG_STATUS, D.REG_TRACK, D.REG_UNPLACED])
        await traffic(env, bus, SYNC_CYCLES // 2)
        await drain(env, bus)
        await read_outcome(env)
        check_quiet(env, f"seed {seed} after SYNC")
        await run_cycles(env, [cyc(Bp(6))] + [idle_pins()] * 2 + [cyc(Rp(7))] + [idle_pins()] * 2
                         + [cyc(AWp(ax(3, 0x200, 1, 2))), cyc(Wp(0, 0)), cyc(Wp(0, 0)),
                            cyc(Bp(3))])
        await read_outcome(env)
        expect(env, f"seed {seed} injected", {"B_NO_ADDR": 1, "R_NO_READ": 1, "WLAST": 1},
               record=("B_NO_ADDR", 6, 0, 0), unplaced=unplaced, unsync=False)
    dut._log.info(f"most in flight while unsynchronised: {peak[0]} writes, {peak[1]} reads, "
                  f"{peak[2]} early beats (trackers: {p.MAX_WR}, {p.MAX_RD}, {p.EARLY_W})")
    if peak[0] <= p.MAX_WR and peak[1] <= p.MAX_RD and peak[2] <= p.EARLY_W:
        raise Mismatch(f"the traffic stayed within the trackers' capacity: {peak}")
    env.check("reset_traffic_then_sync")


@cocotb.test()
async def reset_perturbed_traffic(dut):
    """Random traffic with faults on the pins (strobes, EXOKAY, reserved cache and burst, BID,
    RLAST, data and address changed for a cycle) after rst_ni at a busy point: the handshake
    and address codes are raised as the model's, cycle by cycle, no tracker code and no
    capacity event while unsynchronised; every counter read back."""
    env = await start(dut)
    bus = LegalBus(env.p, SEED + 40)
    await reset_at_busy_point(env, bus, 300, 2, 2)
    env.source = bus.next_pins
    await env.write(D.REG_IRQ_ENABLE, 0x3F)
    env.source = None
    bus.perturb = 0.02
    await traffic(env, bus, 3000)
    bus.perturb = 0.0
    await drain(env, bus)
    await env.idle(4)
    await env.read_many(list(STATUS_REGS) + [D.REG_FAULT_COUNT0 + k for k in range(D.NUM_FAULTS)]
                        + list(CAP_COUNTS))
    raised = {code for code in range(D.NUM_FAULTS) if env.model.counts[code]}
    if len(raised) < 3 or max(raised) >= CODE["WLAST"] or env.model.cap_sticky:
        raise Mismatch(f"unsynchronised perturbed traffic raised {sorted(raised)} in the model, "
                       f"capacity {env.model.cap_sticky}")
    if not env.model.checker.unsync:
        raise Mismatch("model synchronised without a watched reset or SYNC")
    dut._log.info(f"raised while unsynchronised: {[D.FAULT_NAMES[c] for c in sorted(raised)]}")
    env.check("reset_perturbed_traffic")


# -- the handshake and address rules from the first cycle ---------------------------------------
@cocotb.test()
async def channel_rules_first_cycle(dut):
    """rst_ni with ARESETn high and a VALID waiting across it: N0 is a first VALID cycle
    (a payload changed in N0 is legal); VALID_DROP and UNSTABLE check from N0 + 1; the address
    rules check the handshakes of N0; the record times are the hand-worked ones."""
    env = await start(dut)
    for name, reset_pins, pins, faults, record in channel_rule_cases():
        await checker_reset(env, reset_pins)
        await run_cycles(env, pins + [idle_pins()] * 3)
        await read_outcome(env)
        expect(env, name, faults, record=record, unsync=True)
        dut._log.info(f"{name}: {faults or 'no fault'}")
    env.check("channel_rules_first_cycle")


@cocotb.test()
async def ready_wait_from_n0(dut):
    """An AR waiting from before rst_ni and across it: its wait counts from N0, so with
    ready_limit 40 committed after the reset AR_READY_WAIT fires for pins cycle N0 + 39
    (E cycle time 40), not earlier for the 20 cycles it waited before."""
    env = await start(dut)
    waiting_ar = cyc(ARp(ax(2, 0x300), 0))
    await run_cycles(env, [waiting_ar] * 16)
    await checker_reset(env, [waiting_ar] * 4)
    env.source = lambda: waiting_ar
    await env.commit(D.default_config(env.p.HIST_DEPTH).with_(ready_limit=40))
    landed = env.model.cycle
    while env.model.cycle < 44:
        await env.cycle()
    env.source = None
    await run_cycles(env, [cyc(ARp(ax(2, 0x300)))] + [idle_pins()] * 3)
    await read_outcome(env)
    if landed > 40:
        raise Mismatch(f"the COMMIT landed too late ({landed}) for the case")
    expect(env, "ready_wait_from_n0", {"AR_READY_WAIT": 1},
           record=("AR_READY_WAIT", 2, 0x300, 0, 40), unsync=True)
    env.check("ready_wait_from_n0")


# -- VALID_RESET in the first cycle after the checker's reset -----------------------------------
@cocotb.test()
async def valid_reset_first_cycle(dut):
    """VALID_RESET from the first cycle after rst_ni, per channel: a VALID in N0 with ARESETn
    low in N0, or low in the last reset cycle (the tap's ARESETn flop takes the pin while
    rst_ni is low) and high in N0, is caught; with ARESETn high in both it is not."""
    env = await start(dut)
    for name, aresetn_r, pins, faults, record in valid_reset_cases():
        await checker_reset(env, [idle_pins(aresetn_r)] * 2)
        await run_cycles(env, pins + [idle_pins()] * 3)
        await read_outcome(env)
        expect(env, name, faults, record=record, unsync=bool(aresetn_r))
    env.check("valid_reset_first_cycle")


# -- synchronisation: directed ------------------------------------------------------------------
@cocotb.test()
async def synchronised_at_once(dut):
    """rst_ni with ARESETn low in its last cycle ends synchronised: an orphan B in N0 + 1 is
    B_NO_ADDR. rst_ni with ARESETn high, then ARESETn low in a later cycle A: the beats before A
    are counted (3), none faulted; an orphan B after A is caught."""
    env = await start(dut)
    await checker_reset(env, [idle_pins(1), idle_pins(0)])
    await run_cycles(env, [idle_pins(), cyc(Bp(1))] + [idle_pins()] * 3)
    await read_outcome(env)
    expect(env, "aresetn_low_in_r", {"B_NO_ADDR": 1}, record=("B_NO_ADDR", 1, 0, 0, 2),
           unplaced=0, unsync=False)
    await checker_reset(env, [idle_pins(0), idle_pins(1)])
    await run_cycles(env, [idle_pins(), cyc(Bp(1)), cyc(Rp(1)), cyc(Wp(0xF, 0)),
                           cyc(AWp(ax(1, 0x100)), Wp(0xF, 1)), idle_pins()])
    await env.read_many([D.REG_STATUS, D.REG_TRACK, D.REG_UNPLACED])
    # a B in the cycle before ARESETn is still counted; tracked from the cycle after it
    await run_cycles(env, [cyc(Bp(2)), idle_pins(0), idle_pins(), cyc(Bp(1))]
                     + [idle_pins()] * 3)
    await read_outcome(env)
    expect(env, "aresetn_low_later", {"B_NO_ADDR": 1}, record=("B_NO_ADDR", 1, 0, 0),
           unplaced=5, unsync=False)
    # SYNC in a cycle with ARESETn low: the same as either alone
    await checker_reset(env, [idle_pins(1)])
    await run_cycles(env, [cyc(Bp(1)), idle_pins()])
    env.source = lambda: idle_pins(0)
    await sync(env)
    env.source = None
    await run_cycles(env, [idle_pins(), idle_pins(), cyc(Bp(1))] + [idle_pins()] * 3)
    await read_outcome(env)
    expect(env, "sync_with_aresetn_low", {"B_NO_ADDR": 1}, record=("B_NO_ADDR", 1, 0, 0),
           unplaced=1, unsync=False)
    env.check("synchronised_at_once")


@cocotb.test()
async def sync_write_in_flight(dut):
    """SYNC while a write is in flight (address and first beat before it): its last beat is
    held early and taken by the next address (WLAST at that burst's beat 0), its B finds no
    tracked write (B_NO_ADDR); the next write's B is matched."""
    env = await start(dut)
    await checker_reset(env, [idle_pins()] * 2)
    await run_cycles(env, [cyc(AWp(ax(1, 0x100, 1, 2))), cyc(Wp(0, 0))] + [idle_pins()] * 3)
    await sync(env)
    await run_cycles(env, [cyc(Wp(0, 1)), cyc(AWp(ax(3, 0x200, 1, 2))), cyc(Wp(0, 1)),
                           cyc(Bp(1)), cyc(Bp(3))] + [idle_pins()] * 3)
    await read_outcome(env)
    expect(env, "sync_write_in_flight", {"WLAST": 1, "B_NO_ADDR": 1},
           record=("WLAST", 3, 0x200, 0), unplaced=1, unsync=False)
    env.check("sync_write_in_flight")


@cocotb.test()
async def sync_b_matched_to_later_write(dut):
    """SYNC while a write waits for its B; a write of the same ID tracked after the SYNC: the
    old B before that write's last beat is B_BEFORE_LAST; with its data done, an old EXOKAY B
    is matched to it (B_EXOKAY) and retires it, so that write's own B is B_NO_ADDR."""
    env = await start(dut)
    await checker_reset(env, [idle_pins()] * 2)
    await run_cycles(env, [cyc(AWp(ax(6, 0x700))), cyc(Wp()), cyc(AWp(ax(7, 0x780))),
                           cyc(Wp())] + [idle_pins()] * 3)
    await sync(env)
    await run_cycles(env, [cyc(AWp(ax(6, 0x740))), cyc(Bp(6)), cyc(Wp()), cyc(Bp(6))]
                     + [idle_pins()] * 2
                     + [cyc(AWp(ax(7, 0x7C0))), cyc(Wp()), cyc(Bp(7, EXOKAY)), cyc(Bp(7))]
                     + [idle_pins()] * 3)
    await read_outcome(env)
    expect(env, "sync_b_matched_to_later_write",
           {"B_BEFORE_LAST": 1, "B_EXOKAY": 1, "B_NO_ADDR": 1},
           record=("B_BEFORE_LAST", 6, 0x740, 0), unplaced=2, unsync=False)
    env.check("sync_b_matched_to_later_write")


@cocotb.test()
async def sync_read_in_flight(dut):
    """SYNC while a read of two beats has returned one: a read of the same ID tracked after the
    SYNC takes the old last beat as its beat 0 (RLAST), its own first beat as beat 1 (RLAST),
    and its last beat finds no read (R_NO_READ)."""
    env = await start(dut)
    await checker_reset(env, [idle_pins()] * 2)
    await run_cycles(env, [cyc(ARp(ax(2, 0x300, 1))), cyc(Rp(2, 0))] + [idle_pins()] * 3)
    await sync(env)
    await run_cycles(env, [cyc(ARp(ax(2, 0x400, 1))), cyc(Rp(2, 1)), cyc(Rp(2, 0)),
                           cyc(Rp(2, 1))] + [idle_pins()] * 3)
    await read_outcome(env)
    expect(env, "sync_read_in_flight", {"RLAST": 2, "R_NO_READ": 1},
           record=("RLAST", 2, 0x400, 0), unplaced=1, unsync=False)
    env.check("sync_read_in_flight")


@cocotb.test()
async def sync_beats_waiting(dut):
    """A B and an R beat waiting (first VALID cycle before the SYNC) while SYNC lands and while
    a write and a read of their IDs are tracked: neither is matched nor counted at its
    handshake, so the tracked write and read are matched by their own beats; one more B and R
    of those IDs are orphans."""
    env = await start(dut)
    await checker_reset(env, [idle_pins()] * 2)
    await run_cycles(env, [cyc(AWp(ax(4, 0x500))), cyc(Wp(), ARp(ax(5, 0x600)))])
    held = cyc(Bp(4, OKAY, 0), Rp(5, 1, OKAY, 0x55, 0))
    await run_cycles(env, [held] * 3)
    env.source = lambda: held
    await sync(env)
    env.source = None
    await run_cycles(env, [held,
                           cyc(AWp(ax(4, 0x540)), Bp(4, OKAY, 0), Rp(5, 1, OKAY, 0x55, 0)),
                           cyc(Wp(), ARp(ax(5, 0x640)), Bp(4, OKAY, 0), Rp(5, 1, OKAY, 0x55, 0)),
                           cyc(Bp(4, OKAY, 0), Rp(5, 1, OKAY, 0x55, 0)),
                           cyc(Bp(4), Rp(5)),
                           idle_pins(), cyc(Bp(4), Rp(5)), idle_pins(), cyc(Bp(4), Rp(5))]
                     + [idle_pins()] * 3)
    await read_outcome(env)
    expect(env, "sync_beats_waiting", {"B_NO_ADDR": 1, "R_NO_READ": 1},
           record=("B_NO_ADDR", 4, 0, 0), unplaced=1, unsync=False)
    env.check("sync_beats_waiting")


@cocotb.test()
async def sync_boundary(dut):
    """SYNC with its S1 in cycle C: the pins of C - 1 are the last unsynchronised (a B counted,
    an AR not taken), those of C are tracked (an AR taken); a W beat waiting across the SYNC
    and accepted after it is held early and taken by the next address. So the R of the AR of
    C - 1 is R_NO_READ and nothing else faults."""
    env = await start(dut)
    await checker_reset(env, [idle_pins()] * 2)
    w_wait = Wp(0xF, 1, 0xABCD, 0)
    await run_cycles(env, [idle_pins()] * 3 + [cyc(w_wait)])
    env.queue_access(True, D.REG_COMMAND, D.CMD_SYNC)
    await env.cycle(cyc(w_wait, ARp(ax(1, 0x100)), Bp(6)))  # the SYNC's handshake: C - 1
    s1_cycle = env.model.cycle
    await env.cycle(cyc(w_wait, ARp(ax(3, 0x300))))  # its S1 cycle C
    if env.model.checker.unsync:
        raise Mismatch("model still unsynchronised after the S1 cycle")
    await run_cycles(env, [cyc(Wp(0xF, 1, 0xABCD)), cyc(AWp(ax(2, 0x200))), cyc(Bp(2), Rp(3)),
                           cyc(Rp(1))] + [idle_pins()] * 3)
    await read_outcome(env)
    expect(env, "sync_boundary", {"R_NO_READ": 1}, record=("R_NO_READ", 1, 0, 0, s1_cycle + 5),
           unplaced=1, unsync=False)
    env.check("sync_boundary")


@cocotb.test()
async def sync_keeps_lost_mode(dut):
    """SYNC while synchronised does nothing: with the write tracker in lost mode (MAX_WR + 1
    writes) and an untracked read (MAX_RD + 1 reads of one ID), WR_LOST and RD_UNTRACKED stay
    set and the tracked counts stay; the writes and reads complete legally, lost mode ends at
    the quiet interface, and an orphan B is caught."""
    env = await start(dut)
    await fresh(env)
    p = env.p
    ids = 1 << p.ID_W
    writes = p.MAX_WR + 1
    reads = p.MAX_RD + 1
    await run_cycles(env, [cyc(AWp(ax(k % ids, 0x1000 + 64 * k))) for k in range(writes)]
                     + [cyc(ARp(ax(1, 0x2000 + 64 * k))) for k in range(reads)]
                     + [idle_pins()] * 2)
    await env.read_many([D.REG_STATUS, D.REG_TRACK])
    await sync(env)
    await env.read_many([D.REG_STATUS, D.REG_TRACK, D.REG_SERR_INFO])
    chk = env.model.checker
    if not (chk.lost and chk.rd_untracked()) or chk.track_word() != p.MAX_WR | p.MAX_RD << 8:
        raise Mismatch(f"model after SYNC: lost {chk.lost}, track {chk.track_word():#x}")
    await run_cycles(env, [cyc(Wp()) for _ in range(writes)]
                     + [cyc(Bp(k % ids)) for k in range(writes)]
                     + [cyc(Rp(1)) for _ in range(reads)] + [idle_pins()] * 2)
    await env.read_many([D.REG_STATUS, D.REG_TRACK])
    await run_cycles(env, [cyc(Bp(1))] + [idle_pins()] * 3)
    await read_outcome(env)
    expect(env, "sync_keeps_lost_mode", {"B_NO_ADDR": 1}, record=("B_NO_ADDR", 1, 0, 0),
           unsync=False, caps=(1 << D.CAP_WR) | (1 << D.CAP_RD))
    env.check("sync_keeps_lost_mode")


# -- registers and history while unsynchronised --------------------------------------------------
@cocotb.test()
async def unsync_registers(dut):
    """Reads while unsynchronised: UNSYNC, the tracked counts 0, the unplaced counter under
    traffic (read in every few cycles, W-stage timing), CLEAR restarting it; the history of
    unsynchronised traffic frozen and read back (early W beats, beat indices 0); REG_UNPLACED
    is read-only; bad command codes 6, 7 and 9 are still errors; SYNC at a quiet point clears
    UNSYNC, SYNC again does nothing and logs nothing, and a write in flight stays tracked."""
    env = await start(dut)
    await checker_reset(env, [idle_pins()] * 3)
    await env.read_many(list(STATUS_REGS) + [D.REG_HIST_VALID, D.REG_COMMIT_STATUS])
    bus = LegalBus(env.p, SEED + 30)
    await traffic(env, bus, 100)
    env.source = bus.next_pins
    for _ in range(12):
        env.queue_access(False, D.REG_UNPLACED)
        await env.idle(5)
        await env.read_many([D.REG_UNPLACED, D.REG_STATUS, D.REG_TRACK])
    await env.command(D.CMD_CLEAR)
    await env.read_many([D.REG_UNPLACED] * 4 + [D.REG_FAULT_STICKY_LO])
    await env.command(D.CMD_SW_TRIGGER)
    await env.idle(3 * env.p.HIST_DEPTH)
    env.source = None
    await drain(env, bus)
    await env.read_many([D.REG_STATUS, D.REG_HIST_VALID, D.REG_HIST_TRIG])
    if env.model.ring.state != D.HIST_FROZEN:
        raise Mismatch("model ring not frozen")
    await read_ring(env)
    await env.write(D.REG_UNPLACED, 0)
    for code in (6, 7, 9):
        await env.command(code)
    await env.read_many([D.REG_SERR_INFO, D.REG_SERR_ADDR, D.REG_UNPLACED, D.REG_STATUS])
    check_quiet(env, "unsynchronised traffic")
    await env.idle(3)
    await sync(env)
    await env.read_many([D.REG_STATUS, D.REG_SERR_INFO])
    # synchronised: a write accepted, SYNC again, then its B is matched
    await run_cycles(env, [cyc(AWp(ax(5, 0x300))), cyc(Wp())])
    await sync(env)
    await env.read_many([D.REG_STATUS, D.REG_TRACK, D.REG_SERR_INFO])
    await run_cycles(env, [cyc(Bp(5))] + [idle_pins()] * 3)
    await read_outcome(env)
    expect(env, "unsync_registers", {}, unsync=False)
    if (env.model.serr_count, env.model.checker.track_word()) != (4, 0):
        raise Mismatch(f"model error count {env.model.serr_count}, hand-worked 4")
    env.check("unsync_registers")


@cocotb.test()
async def unplaced_saturation(dut):
    """A W, a B and an R handshake in every cycle while unsynchronised: the unplaced counter
    adds 3 a cycle and stops at 65,535 (21,846 cycles: 65,538 beats); no fault."""
    env = await start(dut)
    await checker_reset(env, [idle_pins()] * 2)
    beat = cyc(Wp(0xF, 1), Bp(1), Rp(1))
    await run_cycles(env, [beat] * 21844)
    await env.idle(3)
    await env.read_many([D.REG_UNPLACED])
    await run_cycles(env, [beat] * 2)
    await env.idle(3)
    await env.read_many([D.REG_UNPLACED, D.REG_STATUS] + list(STATUS_REGS))
    expect(env, "unplaced_saturation", {}, unplaced=65535, unsync=True)
    # CLEAR with 3 beats in every cycle restarts the count at its W cycle's 3
    await run_cycles(env, [beat] * 3)
    env.source = lambda: beat
    await env.command(D.CMD_CLEAR)
    after_clear = env.model.unplaced
    await env.read_many([D.REG_UNPLACED] * 3)
    env.source = None
    if after_clear != 3:
        raise Mismatch(f"model unplaced {after_clear} at the end of CLEAR's S1, hand-worked 3")
    env.check("unplaced_saturation")
