"""cocotb tests of sp_tap: window edges, per-id response window bits, random traffic, reset."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from sp_model.config import Config, pack_cfg
from sp_model.defs import (ADDR_W, DATA_W, ID_W, PortCycle, TAP_LAYOUT, mask, pack_fields,
                           unpack_tap)
from sp_model.tap import TapModel

CLK_NS = 2
ADDR_MAX = mask(ADDR_W)
MON_REQ_LAYOUT = [("req", 1), ("we", 1), ("addr", ADDR_W), ("wdata", DATA_W), ("id", ID_W)]
MON_RSP_LAYOUT = [("rvalid", 1), ("rdata", DATA_W), ("rsp_id", ID_W)]
# Fields of tap_t that the tap resets (control) and that a reset record must show.
RESET_ZERO_FIELDS = ("req", "gnt", "rvalid", "ext_trig", "win_rsp", "win")
TAP_FIELDS = [name for name, _ in TAP_LAYOUT]


# SP_TB_CASES (comma-separated) limits a run to some cases; the others report as skipped.
SELECTED = {name for name in os.environ.get("SP_TB_CASES", "").split(",") if name}


def bench_test(timeout):
    """cocotb.test with a simulated-time limit in ns, skipped when not selected."""
    def wrap(func):
        return cocotb.test(timeout_time=timeout, timeout_unit="ns",
                           skip=bool(SELECTED) and func.__name__ not in SELECTED)(func)
    return wrap


class WatchdogError(Exception):
    pass


class TapBench:
    """Drives the watched pins and cfg_i each cycle and checks tap_o against the model."""

    def __init__(self, dut, name, budget):
        self.dut = dut
        self.name = name
        self.budget = budget
        self.model = TapModel()
        self.cfg = Config.default()
        self.cycle = 0
        self.prev_port = None      # port registered at the last edge (None: in reset)
        self.in_reset = True
        self.checks = 0

    async def start(self):
        # Random initial state: the flops start from random contents. Reset before the first
        # clock edge; rst_ni goes high first so that its fall is an event for the flops.
        self.dut.rst_ni.value = 1
        self.dut.clk_i.value = 0
        self.drive(PortCycle(), self.cfg)
        await Timer(CLK_NS / 4, unit="ns")
        self.dut.rst_ni.value = 0
        await Timer(CLK_NS / 4, unit="ns")
        self.check_reset_record(self.got())
        cocotb.start_soon(Clock(self.dut.clk_i, CLK_NS, unit="ns").start(start_high=False))
        await RisingEdge(self.dut.clk_i)
        await self.reset(cycles=2)

    def drive(self, port, cfg):
        self.dut.mon_req_i.value = pack_fields(MON_REQ_LAYOUT, port)
        self.dut.mon_gnt_i.value = port.gnt & 1
        self.dut.mon_rsp_i.value = pack_fields(MON_RSP_LAYOUT, port)
        self.dut.trig_i.value = port.trig_in & 1
        self.dut.cfg_i.value = pack_cfg(cfg)

    def got(self):
        return unpack_tap(self.dut.tap_o.value.to_unsigned())

    def fail(self, what, expected, got):
        diffs = [f"{n}: expected {getattr(expected, n):#x} got {getattr(got, n):#x}"
                 for n in TAP_FIELDS if getattr(expected, n) != getattr(got, n)]
        raise AssertionError(f"{self.name} cycle {self.cycle}: {what}: " + "; ".join(diffs))

    def tick_watchdog(self):
        self.cycle += 1
        if self.cycle > self.budget:
            raise WatchdogError(f"{self.name}: cycle budget {self.budget} exceeded")

    async def cycle_step(self, port, cfg=None):
        """One clock cycle: drive `port` and `cfg`, check tap_o, return the record seen."""
        if cfg is not None:
            self.cfg = cfg
        self.drive(port, self.cfg)
        await FallingEdge(self.dut.clk_i)
        got = self.got()
        if self.prev_port is None:
            self.check_reset_record(got)
            expected = None
        else:
            expected = self.model.step(self.prev_port, self.cfg)
            if got != expected:
                self.fail("tap_o", expected, got)
            self.checks += 1
        self.prev_port = port
        await RisingEdge(self.dut.clk_i)
        self.tick_watchdog()
        return expected

    def check_reset_record(self, got):
        for field in RESET_ZERO_FIELDS:
            if getattr(got, field) != 0:
                raise AssertionError(
                    f"{self.name} cycle {self.cycle}: in reset tap_o.{field} = "
                    f"{getattr(got, field)}, expected 0 (control flops and per-id bits reset)")

    async def reset(self, cycles=2, port_fn=None):
        """Assert rst_ni mid-cycle (asynchronously), hold, release after a falling edge."""
        await FallingEdge(self.dut.clk_i)
        await Timer(CLK_NS / 4, unit="ns")
        self.dut.rst_ni.value = 0
        await Timer(CLK_NS / 8, unit="ns")
        self.model.reset()
        self.prev_port = None
        self.check_reset_record(self.got())
        await RisingEdge(self.dut.clk_i)
        for idx in range(cycles):
            port = port_fn() if port_fn else PortCycle()
            self.drive(port, self.cfg)
            await FallingEdge(self.dut.clk_i)
            self.check_reset_record(self.got())
            if idx == cycles - 1:
                self.dut.rst_ni.value = 1
                # The edge that ends this cycle is the first to register the pins.
                self.prev_port = port
            await RisingEdge(self.dut.clk_i)
            self.tick_watchdog()


def window_cfg(lo, hi):
    cfg = Config.default()
    cfg.win_lo = lo & ADDR_MAX
    cfg.win_hi = hi & ADDR_MAX
    return cfg


def check_response(bench, rec, rid, win_bit):
    """A directed expectation for the E view of a response cycle (no request in it)."""
    assert rec.rvalid == 1 and rec.rsp_id == rid, f"cycle {bench.cycle}: not response {rid}"
    assert rec.win_rsp == win_bit and rec.win == win_bit, (
        f"cycle {bench.cycle}: response id {rid}: expected win_rsp {win_bit}, got "
        f"{rec.win_rsp} (win {rec.win})")


def edge_addrs(lo, hi):
    cands = {0, ADDR_MAX, lo, hi, lo - 1, lo + 1, hi - 1, hi + 1, (lo + hi) // 2}
    return sorted(a for a in cands if 0 <= a <= ADDR_MAX)


# ------------------------------------------------------------------------------------------------
# First in the list, so that in a run of the whole list it meets the simulator's random state.
@bench_test(10000)
async def random_initial_state(dut):
    """From random flop contents: after reset every per-id bit reads 0 and control is 0."""
    bench = TapBench(dut, "random_initial_state", budget=2000)
    await bench.start()
    cfg = window_cfg(0, ADDR_MAX)
    for rid in range(8):
        await bench.cycle_step(PortCycle(rvalid=1, rsp_id=rid), cfg)
        rec = await bench.cycle_step(PortCycle())
        assert rec.win_rsp == 0 and rec.win == 0, \
            f"cycle {bench.cycle}: per-id bit {rid} not reset"
    stats = await run_random(bench, random.Random(31), 500, "wild")
    dut._log.info("random_initial_state: %d cycles checked, %s", bench.checks, stats)


# ------------------------------------------------------------------------------------------------
@bench_test(20000)
async def window_edges(dut):
    """win_req at and around win_lo/win_hi, lo = hi, empty window, full range; req on and off."""
    bench = TapBench(dut, "window_edges", budget=5000)
    await bench.start()
    cases = [(0x1000, 0x2000), (0x0000, 0x00FF), (0xFF00, 0xFFFF), (0x1234, 0x1234),
             (0x2001, 0x2000), (0xFFFF, 0x0000), (0x0000, 0xFFFF), (0x0000, 0x0000),
             (0xFFFF, 0xFFFF), (0x8000, 0x7FFF)]
    seen = {"in": 0, "out": 0}
    for lo, hi in cases:
        cfg = window_cfg(lo, hi)
        await bench.cycle_step(PortCycle(), cfg)
        for addr in edge_addrs(lo, hi):
            for req in (1, 0):
                for we in (0, 1):
                    port = PortCycle(req=req, we=we, addr=addr, wdata=addr * 3, id=addr & 7)
                    await bench.cycle_step(port)
                    rec = await bench.cycle_step(PortCycle(addr=addr ^ 1))
                    # Independent of the model: the inclusive-window formula itself.
                    hit = 1 if lo <= addr <= hi else 0
                    assert rec.win_req == hit, (
                        f"cycle {bench.cycle}: win [{lo:#x},{hi:#x}] addr {addr:#x}: "
                        f"expected win_req {hit}, got {rec.win_req}")
                    assert rec.win == (hit & req)
                    seen["in" if hit else "out"] += 1
    assert seen["in"] > 0 and seen["out"] > 0
    # Full range: every address in; empty window: none.
    for lo, hi, hit in ((0, ADDR_MAX, 1), (1, 0, 0)):
        cfg = window_cfg(lo, hi)
        for addr in range(0, ADDR_MAX + 1, 0x0FFF):
            await bench.cycle_step(PortCycle(req=1, addr=addr), cfg)
            rec = await bench.cycle_step(PortCycle())
            assert rec.win_req == hit and rec.win == hit
    dut._log.info("window_edges: %d cycles checked", bench.checks)


@bench_test(20000)
async def response_window_bits(dut):
    """Responses inherit their read's window bit: out of order, same-cycle, window changes."""
    bench = TapBench(dut, "response_window_bits", budget=5000)
    await bench.start()
    cfg = window_cfg(0x100, 0x1FF)
    await bench.cycle_step(PortCycle(), cfg)

    async def grant_read(rid, addr, **extra):
        return await bench.cycle_step(PortCycle(req=1, gnt=1, we=0, addr=addr, id=rid, **extra))

    async def respond(rid, expect_win):
        await bench.cycle_step(PortCycle(rvalid=1, rsp_id=rid, rdata=0xA0 + rid))
        rec = await bench.cycle_step(PortCycle())
        # The record registered in the previous cycle is checked in this one; look it up.
        return rec

    # Reads 0..7, alternating in and out of the window.
    inside = {}
    for rid in range(8):
        addr = 0x150 if rid % 2 == 0 else 0x250
        inside[rid] = 1 if rid % 2 == 0 else 0
        await grant_read(rid, addr)
    await bench.cycle_step(PortCycle())
    # Out-of-order responses: reverse order, a shuffled order, back to back and spaced; the
    # expectation is the read's own grant-time bit, typed here, not taken from the model.
    for order, spaced in ((list(reversed(range(8))), True), ([3, 0, 6, 5, 1, 7, 2, 4], True),
                          ([5, 2, 7, 0, 4, 1, 6, 3], False), (list(range(8)), False)):
        pending = None                   # id whose response cycle the next record shows
        for rid in order:
            rec = await bench.cycle_step(PortCycle(rvalid=1, rsp_id=rid, rdata=rid))
            if pending is not None:
                check_response(bench, rec, pending, inside[pending])
            pending = rid
            if spaced:
                rec = await bench.cycle_step(PortCycle())
                check_response(bench, rec, rid, inside[rid])
                pending = None
        if pending is not None:
            rec = await bench.cycle_step(PortCycle())
            check_response(bench, rec, pending, inside[pending])
    # Window change between grant and response: the response keeps the grant-time bit.
    await grant_read(2, 0x180)           # in window at grant
    await grant_read(3, 0x480)           # out of window at grant
    await bench.cycle_step(PortCycle())  # E cycle of the grant of id 3, still under cfg
    cfg2 = window_cfg(0x400, 0x4FF)      # now 0x180 is out, 0x480 is in
    await bench.cycle_step(PortCycle(), cfg2)
    await bench.cycle_step(PortCycle(rvalid=1, rsp_id=3))
    rec3 = await bench.cycle_step(PortCycle(rvalid=1, rsp_id=2))
    rec2 = await bench.cycle_step(PortCycle())
    assert rec3.win_rsp == 0 and rec3.win == 0, f"cycle {bench.cycle}: id 3 {rec3}"
    assert rec2.win_rsp == 1 and rec2.win == 1, f"cycle {bench.cycle}: id 2 {rec2}"
    # A response in its own read's grant cycle sees the older bit: id 5 last granted out of
    # window (0x250 under cfg), now granted in window with its response in the same cycle.
    await bench.cycle_step(PortCycle(), cfg2)
    await grant_read(5, 0x300)           # out of cfg2: bit 5 = 0
    await grant_read(5, 0x410, rvalid=1, rsp_id=5)   # grant in window, response same cycle
    rec_same = await bench.cycle_step(PortCycle(rvalid=1, rsp_id=5))  # E of the grant cycle
    rec_next = await bench.cycle_step(PortCycle())                     # E of the next response
    assert rec_same.win_rsp == 0, f"cycle {bench.cycle}: same-cycle response saw new bit"
    assert rec_same.win == 1  # the request side is in the window
    assert rec_next.win_rsp == 1 and rec_next.win == 1, \
        f"cycle {bench.cycle}: response after grant did not see the new bit"
    # The reverse: bit 1, then granted out of window with a same-cycle response.
    await grant_read(6, 0x420)           # bit 6 = 1
    await grant_read(6, 0x010, rvalid=1, rsp_id=6)
    rec_same = await bench.cycle_step(PortCycle(rvalid=1, rsp_id=6))
    rec_next = await bench.cycle_step(PortCycle())
    assert rec_same.win_rsp == 1 and rec_same.win == 1
    assert rec_next.win_rsp == 0 and rec_next.win == 0
    # A write grant and an ungranted read do not touch the bits.
    await grant_read(4, 0x430)           # bit 4 = 1
    await bench.cycle_step(PortCycle(req=1, gnt=1, we=1, addr=0x010, id=4))
    await bench.cycle_step(PortCycle(req=1, gnt=0, we=0, addr=0x010, id=4))
    await bench.cycle_step(PortCycle(rvalid=1, rsp_id=4))
    rec4 = await bench.cycle_step(PortCycle())
    assert rec4.win_rsp == 1, f"cycle {bench.cycle}: write or ungranted read moved bit 4"
    # The response's window bit is gated by rvalid, and win_rsp follows rsp_id without rvalid.
    await bench.cycle_step(PortCycle(rvalid=0, rsp_id=4))
    rec_nv = await bench.cycle_step(PortCycle())
    assert rec_nv.win_rsp == 1 and rec_nv.win == 0
    dut._log.info("response_window_bits: %d cycles checked", bench.checks)


@bench_test(20000)
async def grant_timing(dut):
    """The per-id bit takes the window of the grant's own E cycle (a window change landing in
    that cycle counts), a grant and another id's response in one cycle, every id reused."""
    bench = TapBench(dut, "grant_timing", budget=5000)
    await bench.start()
    cfg_a = window_cfg(0x0200, 0x02FF)
    cfg_b = window_cfg(0x0300, 0x03FF)
    await bench.cycle_step(PortCycle(), cfg_a)
    # Grant of id 1 at 0x300 on the pins under cfg_a; its E cycle already runs under cfg_b,
    # so the bit is 1. Grant of id 2 at 0x200 likewise gets 0.
    await bench.cycle_step(PortCycle(req=1, gnt=1, addr=0x0300, id=1))
    rec = await bench.cycle_step(PortCycle(req=1, gnt=1, addr=0x0200, id=2), cfg_b)
    assert rec.win_req == 1 and rec.win == 1, f"cycle {bench.cycle}: E-cycle window not used"
    rec = await bench.cycle_step(PortCycle(), cfg_b)
    assert rec.win_req == 0 and rec.win == 0
    # The responses come back under cfg_a again: they keep the grant-time bits.
    await bench.cycle_step(PortCycle(rvalid=1, rsp_id=2), cfg_a)
    rec = await bench.cycle_step(PortCycle(rvalid=1, rsp_id=1))
    check_response(bench, rec, 2, 0)
    rec = await bench.cycle_step(PortCycle())
    check_response(bench, rec, 1, 1)
    # A read grant of id 4 (in window) and a response of id 5 (out) in one cycle.
    await bench.cycle_step(PortCycle(req=1, gnt=1, addr=0x0210, id=5))
    rec = await bench.cycle_step(PortCycle(req=1, gnt=1, addr=0x0100, id=5))
    await bench.cycle_step(PortCycle(req=1, gnt=1, addr=0x0220, id=4, rvalid=1, rsp_id=5))
    rec = await bench.cycle_step(PortCycle(rvalid=1, rsp_id=4))
    assert rec.win_req == 1 and rec.win_rsp == 0 and rec.win == 1
    rec = await bench.cycle_step(PortCycle())
    check_response(bench, rec, 4, 1)
    # Every id granted twice, the second grant flipping its bit; responses in a new order.
    expect = {}
    for rnd in range(2):
        for rid in range(8):
            inside = (rid + rnd) % 2
            await bench.cycle_step(PortCycle(req=1, gnt=1, addr=0x0250 if inside else 0x0350,
                                             id=rid))
            expect[rid] = inside
        await bench.cycle_step(PortCycle())
        for rid in (6, 1, 3, 0, 7, 2, 5, 4):
            await bench.cycle_step(PortCycle(rvalid=1, rsp_id=rid))
            rec = await bench.cycle_step(PortCycle())
            check_response(bench, rec, rid, expect[rid])
    # An ungranted read, a granted write and a read that waits for its grant.
    await bench.cycle_step(PortCycle(req=1, gnt=0, addr=0x0350, id=0))      # bit 0 is 1
    await bench.cycle_step(PortCycle(req=1, gnt=1, we=1, addr=0x0350, id=0))
    await bench.cycle_step(PortCycle(rvalid=1, rsp_id=0))
    rec = await bench.cycle_step(PortCycle(req=1, gnt=0, addr=0x0351, id=0))
    check_response(bench, rec, 0, 1)
    await bench.cycle_step(PortCycle(req=1, gnt=1, addr=0x0351, id=0))      # now 0
    await bench.cycle_step(PortCycle(rvalid=1, rsp_id=0))
    rec = await bench.cycle_step(PortCycle())
    check_response(bench, rec, 0, 0)
    dut._log.info("grant_timing: %d cycles checked", bench.checks)


def random_port(rng, cfg, outstanding, mode):
    """One cycle of watched-port traffic. mode 'legal' keeps a plausible protocol."""
    port = PortCycle()
    lo, hi = cfg.win_lo, cfg.win_hi

    def pick_addr():
        roll = rng.random()
        if roll < 0.5:
            cands = [a for a in (lo - 1, lo, lo + 1, hi - 1, hi, hi + 1) if 0 <= a <= ADDR_MAX]
            return rng.choice(cands)
        return rng.randrange(ADDR_MAX + 1)

    port.addr = pick_addr()
    port.wdata = rng.getrandbits(DATA_W)
    port.id = rng.randrange(8)
    port.rdata = rng.getrandbits(DATA_W)
    port.rsp_id = rng.randrange(8)
    port.trig_in = 1 if rng.random() < 0.1 else 0
    if mode == "wild":
        port.req = rng.getrandbits(1)
        port.we = rng.getrandbits(1)
        port.gnt = rng.getrandbits(1)
        port.rvalid = rng.getrandbits(1)
        return port
    if rng.random() < 0.6:
        port.req = 1
        port.we = 1 if rng.random() < 0.3 else 0
        port.gnt = 1 if rng.random() < 0.7 else 0
    if outstanding and rng.random() < 0.5:
        port.rvalid = 1
        port.rsp_id = rng.choice(sorted(outstanding))
    return port


async def run_random(bench, rng, cycles, mode, window_every=40, reset_every=None):
    outstanding = set()
    cfg = bench.cfg
    stats = {"rsp_in": 0, "rsp_out": 0, "same_cycle": 0}
    for idx in range(cycles):
        if idx % window_every == 0:
            roll = rng.random()
            if roll < 0.1:
                cfg = window_cfg(0, ADDR_MAX)
            elif roll < 0.2:
                lo = rng.randrange(1, ADDR_MAX + 1)
                cfg = window_cfg(lo, rng.randrange(lo))          # empty
            elif roll < 0.3:
                lo = rng.randrange(ADDR_MAX + 1)
                cfg = window_cfg(lo, lo)
            else:
                a, b = rng.randrange(ADDR_MAX + 1), rng.randrange(ADDR_MAX + 1)
                cfg = window_cfg(min(a, b), max(a, b))
        elif rng.random() < 0.02:
            # A window change at an arbitrary cycle, e.g. between a grant and its response.
            a, b = rng.randrange(ADDR_MAX + 1), rng.randrange(ADDR_MAX + 1)
            cfg = window_cfg(min(a, b), max(a, b))
        port = random_port(rng, cfg, outstanding, mode)
        if port.rvalid and port.req and port.gnt and not port.we and port.rsp_id == port.id:
            stats["same_cycle"] += 1
        rec = await bench.cycle_step(port, cfg)
        if rec is not None and rec.rvalid:
            stats["rsp_in" if rec.win_rsp else "rsp_out"] += 1
        if port.rvalid:
            outstanding.discard(port.rsp_id)
        if port.req and port.gnt and not port.we:
            outstanding.add(port.id)
        if reset_every and rng.random() < 1.0 / reset_every:
            await bench.reset(cycles=rng.randrange(1, 4),
                              port_fn=lambda: random_port(rng, cfg, set(), "wild"))
            outstanding.clear()
    return stats


@bench_test(60000)
async def random_traffic(dut):
    """Random traffic on fixed seeds, protocol-like and wild, against the model every cycle."""
    bench = TapBench(dut, "random_traffic", budget=25000)
    await bench.start()
    total = {"rsp_in": 0, "rsp_out": 0, "same_cycle": 0}
    for seed, mode in ((11, "legal"), (12, "legal"), (13, "wild"), (14, "legal")):
        stats = await run_random(bench, random.Random(seed), 5000, mode)
        for key in total:
            total[key] += stats[key]
    dut._log.info("random_traffic: %d cycles checked, %s", bench.checks, total)
    assert total["rsp_in"] > 100 and total["rsp_out"] > 100 and total["same_cycle"] > 5


@bench_test(40000)
async def reset_in_operation(dut):
    """rst_ni asserted asynchronously during traffic: control flops and per-id bits clear."""
    bench = TapBench(dut, "reset_in_operation", budget=15000)
    await bench.start()
    rng = random.Random(21)
    # Set every per-id bit under a full window, then reset: responses must see 0.
    cfg = window_cfg(0, ADDR_MAX)
    for rid in range(8):
        await bench.cycle_step(PortCycle(req=1, gnt=1, addr=rid, id=rid), cfg)
    await bench.cycle_step(PortCycle(req=1, gnt=1, rvalid=1, trig_in=1, addr=5))
    await bench.reset(cycles=3, port_fn=lambda: PortCycle(req=1, gnt=1, we=1, rvalid=1,
                                                          trig_in=1, addr=7, rsp_id=3))
    for rid in range(8):
        rec = await bench.cycle_step(PortCycle(rvalid=1, rsp_id=rid))
    for rid in range(8):
        await bench.cycle_step(PortCycle(rvalid=1, rsp_id=(rid + 1) % 8))
        rec = await bench.cycle_step(PortCycle())
        assert rec.win_rsp == 0, f"cycle {bench.cycle}: per-id bit {rid} survived reset"
    stats = await run_random(bench, rng, 8000, "legal", reset_every=300)
    dut._log.info("reset_in_operation: %d cycles checked, %s", bench.checks, stats)


@bench_test(200)
async def watchdog_fires(dut):
    """The cycle watchdog itself: a run past its budget must fail."""
    bench = TapBench(dut, "watchdog_fires", budget=12)
    try:
        await bench.start()
        for _ in range(50):
            await bench.cycle_step(PortCycle())
    except WatchdogError:
        return
    raise AssertionError("the cycle watchdog did not stop an over-budget run")
