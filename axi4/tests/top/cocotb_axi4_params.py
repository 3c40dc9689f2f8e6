"""Top-level bench of axi4_checker at the further parameter sets: a short legal run that fills
both trackers and reads the whole history back, perturbed traffic, traffic over capacity, and
a start without reset from time 0."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, Timer

from axi4_model import defs as D
from axi4_model.checker import idle_pins
from axi4_model.scenarios import Bp, cyc
from axi4_model.traffic import LegalBus
from axi4_top_env import Mismatch, TopEnv
from cocotb_axi4_top import RECORD_REGS, fresh, read_ring, run_cycles, start

SEED = 13
# Cycles of random state with rst_ni high before the first reset.
NO_RESET_CYCLES = 40
# Cycle budget of a phase that waits for the model to reach a state.
PHASE_LIMIT = 20000
# Length of a legal or perturbed run: a few hundred W and R beats at every width.
RUN_CYCLES = 1500


async def drain(env: TopEnv, bus: LegalBus):
    while not bus.idle():
        await env.cycle(bus.next_pins(feed=False))


async def fill_trackers(env: TopEnv, bus: LegalBus) -> tuple:
    """B and R held back until the model holds MAX_WR writes and MAX_RD reads; REG_TRACK read
    at the peak; then the responses flow again. Returns the peak (writes, reads)."""
    chk = env.model.checker
    bus.hold = {"b", "r"}
    cycles = 0
    while len(chk.wr_table) < env.p.MAX_WR or len(chk.rd_table) < env.p.MAX_RD:
        await env.cycle(bus.next_pins())
        cycles += 1
        if cycles > PHASE_LIMIT:
            break
    peak = (len(chk.wr_table), len(chk.rd_table))
    # The traffic goes on (still held back) while the registers are read.
    env.source = bus.next_pins
    await env.read_many([D.REG_TRACK, D.REG_STATUS, D.REG_CAP_STICKY])
    env.source = None
    bus.hold = set()
    env.dut._log.info("trackers filled to %s writes and %s reads in %d cycles", peak[0], peak[1],
                      cycles)
    return peak


@cocotb.test()
async def param_legal_run(dut):
    """Identification words; legal random traffic that fills the write and read trackers to
    MAX_WR and MAX_RD (B and R held back for a while), then a short free run: no fault, no
    capacity event; SW_TRIGGER under traffic freezes the ring, read back whole."""
    env = await start(dut)
    await env.read_many([D.REG_MAGIC, D.REG_VERSION, D.REG_PARAM_WIDTHS, D.REG_PARAM_DATA_W,
                         D.REG_PARAM_COUNTS, D.REG_PARAM_DEPTH, D.REG_PARAM_HIST_BASE])
    await fresh(env)
    bus = LegalBus(env.p, SEED)
    peak = await fill_trackers(env, bus)
    if peak != (env.p.MAX_WR, env.p.MAX_RD):
        raise Mismatch(f"trackers reached {peak}, not ({env.p.MAX_WR}, {env.p.MAX_RD})")
    beats = [0] * 5
    for _ in range(RUN_CYCLES):
        pins = bus.next_pins()
        for chan, key in enumerate(("aw", "w", "b", "ar", "r")):
            beats[chan] += pins[key + "valid"] and pins[key + "ready"]
        await env.cycle(pins)
    await drain(env, bus)
    await env.idle(4)
    await env.read_many([D.REG_FAULT_STICKY_LO, D.REG_FAULT_STICKY_HI, D.REG_CAP_STICKY,
                         D.REG_STATUS, D.REG_TRACK, D.REG_HIST_VALID, D.REG_HIST_WPTR])
    if env.model.sticky or env.model.cap_sticky:
        raise Mismatch(f"legal traffic raised {env.model.sticky:#x} / {env.model.cap_sticky}, "
                       f"model record {env.model.record}")
    # SW_TRIGGER with traffic going on, which writes the post-trigger entries.
    bus = LegalBus(env.p, SEED + 1)
    env.source = bus.next_pins
    await env.command(D.CMD_SW_TRIGGER)
    cycles = 0
    while env.model.ring.state != D.HIST_FROZEN and cycles < PHASE_LIMIT:
        await env.cycle()
        cycles += 1
    env.source = None
    await drain(env, bus)
    await env.idle(4)
    await env.read_many([D.REG_STATUS, D.REG_HIST_VALID, D.REG_HIST_WPTR, D.REG_HIST_TRIG])
    ring = env.model.ring
    if ring.state != D.HIST_FROZEN or ring.valid != env.p.HIST_DEPTH:
        raise Mismatch(f"ring not frozen full: state {ring.state}, {ring.valid} entries")
    await read_ring(env)
    await env.read_many([env.p.hist_base + env.p.HIST_DEPTH * D.ENTRY_WORDS])  # beyond: error
    if env.model.sticky or env.model.cap_sticky:
        raise Mismatch(f"legal traffic raised {env.model.sticky:#x} / {env.model.cap_sticky}, "
                       f"model record {env.model.record}")
    dut._log.info("handshakes AW W B AR R: %s", beats)
    env.check("param_legal_run")


@cocotb.test()
async def param_perturbed_run(dut):
    """Random traffic with a fault on the pins now and then: every output, counter and record
    as the model's, cycle by cycle; three rounds with a CLEAR after each."""
    env = await start(dut)
    await fresh(env)
    await env.write(D.REG_IRQ_ENABLE, 0x3F)
    raised = set()
    for seed in range(3):
        await run_cycles(env, [idle_pins(0)] * 2 + [idle_pins()] * 2)
        bus = LegalBus(env.p, SEED + 10 + seed)
        bus.perturb = 0.02
        for _ in range(RUN_CYCLES):
            await env.cycle(bus.next_pins())
        # Reads go on while the traffic runs.
        env.source = bus.next_pins
        await env.read_many([D.REG_FAULT_STICKY_LO, D.REG_FAULT_STICKY_HI, D.REG_FV_INFO,
                             D.REG_FV_ID, D.REG_FV_ADDR, D.REG_FV_BEAT, D.REG_FV_TIME,
                             D.REG_CAP_STICKY, D.REG_STATUS, D.REG_TRACK, D.REG_IRQ_PENDING]
                            + [D.REG_FAULT_COUNT0 + k for k in range(D.NUM_FAULTS)])
        raised |= {k for k in range(D.NUM_FAULTS) if env.model.counts[k]}
        await env.command(D.CMD_CLEAR)
        env.source = None
    if len(raised) < 5:
        raise Mismatch(f"the perturbations raised only {sorted(raised)}")
    dut._log.info("perturbed: codes %s", [D.FAULT_NAMES[k] for k in sorted(raised)])
    env.check("param_perturbed_run")


@cocotb.test()
async def param_capacity_run(dut):
    """Legal traffic with more writes, reads and early beats in flight than the trackers hold:
    every capacity event, no fault; after a quiet interface a B with no write is caught."""
    env = await start(dut)
    await fresh(env)
    p = env.p
    bus = LegalBus(p, SEED + 20, max_wr=p.MAX_WR + 4, max_rd=p.MAX_RD + 4, early=p.EARLY_W + 4)
    # B and R held back: writes and reads pile up; then, after a quiet interface, AW held
    # back: write data runs ahead of its address.
    for hold, caps in (({"b", "r"}, (D.CAP_WR, D.CAP_RD)), ({"aw"}, (D.CAP_EARLY,))):
        bus.hold = hold
        cycles = 0
        while not all(env.model.cap_sticky >> cap & 1 for cap in caps) \
                and cycles < PHASE_LIMIT:
            await env.cycle(bus.next_pins())
            cycles += 1
        bus.hold = set()
        await drain(env, bus)
        await env.idle(3)
    await env.idle(3)
    await env.read_many([D.REG_CAP_STICKY, D.REG_CAP_COUNT0, D.REG_CAP_COUNT0 + 1,
                         D.REG_CAP_COUNT0 + 2, D.REG_FAULT_STICKY_LO, D.REG_FAULT_STICKY_HI,
                         D.REG_STATUS, D.REG_TRACK])
    if env.model.sticky:
        raise Mismatch(f"legal traffic over capacity raised faults {env.model.sticky:#x}")
    if env.model.cap_sticky != (1 << D.NUM_CAPS) - 1:
        raise Mismatch(f"capacity events {env.model.cap_sticky:#x}, not all three")
    await run_cycles(env, [cyc(Bp(1))] + [idle_pins()] * 4)
    if not env.model.sticky >> D.CODE["B_NO_ADDR"] & 1:
        raise Mismatch("B_NO_ADDR not raised after the quiet interface")
    await env.read_many(list(RECORD_REGS))
    env.check("param_capacity_run")


@cocotb.test()
async def no_reset_start(dut):
    """No reset from time 0: random initial state with rst_ni high and the clock running for
    some cycles with random pins, then rst_ni and a short legal run compared with the model."""
    dut.rst_ni.value = Immediate(1)
    env = TopEnv(dut)
    rng = random.Random(SEED)
    inputs = [handle for handle in (dut.aw_i, dut.w_i, dut.b_i, dut.ar_i, dut.r_i, dut.awvalid_i,
                                    dut.awready_i, dut.wvalid_i, dut.wready_i, dut.bvalid_i,
                                    dut.bready_i, dut.arvalid_i, dut.arready_i, dut.rvalid_i,
                                    dut.rready_i, dut.aresetn_i, dut.trig_i, dut.slv_req_i)]
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    for _ in range(NO_RESET_CYCLES):
        for handle in inputs:
            handle.value = rng.getrandbits(len(handle))
        await FallingEdge(dut.clk_i)
    await env.hold_reset(3)
    await env.idle(3)
    await env.read_many([D.REG_MAGIC, D.REG_STATUS, D.REG_TRACK, D.REG_HIST_VALID,
                         D.REG_FAULT_STICKY_LO, D.REG_FAULT_STICKY_HI])
    await run_cycles(env, [idle_pins(0)] * 2 + [idle_pins()] * 2)
    bus = LegalBus(env.p, SEED + 30)
    for _ in range(600):
        await env.cycle(bus.next_pins())
    await drain(env, bus)
    await env.idle(4)
    await env.read_many([D.REG_FAULT_STICKY_LO, D.REG_FAULT_STICKY_HI, D.REG_CAP_STICKY,
                         D.REG_STATUS, D.REG_TRACK])
    if env.model.sticky or env.model.cap_sticky:
        raise Mismatch(f"legal traffic after the first reset raised {env.model.sticky:#x}")
    env.check("no_reset_start")
