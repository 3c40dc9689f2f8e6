"""Lockstep bench core of the snap_chain benches: one call of Bench.cycle() per clock drives
the inputs of that cycle at the falling edge and samples the outputs of the cycle first.

Cycle numbering: pins cycle N is the clock period whose inputs the flops take at the edge
that ends it. Outputs sampled in cycle N were loaded at the edge that started it."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, Timer

# Register port structs of the common package (cmn_slv_req_t, cmn_slv_rsp_t), msb first.
REQ_LAYOUT = [("req", 1), ("we", 1), ("addr", 16), ("wdata", 32), ("id", 4)]
RSP_LAYOUT = [("rvalid", 1), ("rdata", 32), ("id", 4), ("err", 1)]
CLOCK_NS = 2


class Mismatch(AssertionError):
    pass


def pack(layout, values: dict) -> int:
    word = 0
    for name, width in layout:
        word = (word << width) | (int(values.get(name, 0)) & ((1 << width) - 1))
    return word


def unpack(layout, word: int) -> dict:
    out = {}
    for name, width in reversed(layout):
        out[name] = word & ((1 << width) - 1)
        word >>= width
    return out


class SegData:
    """A new random value on every segment's data_i in every cycle, kept per cycle so that
    the cycle a capture took can be found and a capture one cycle off is caught."""

    def __init__(self, widths, seed: int, keep: int = 400_000):
        self.widths = list(widths)
        self.rng = random.Random(seed)
        self.history = {}
        self.keep = keep

    def draw(self, cycle: int) -> list:
        values = [self.rng.getrandbits(w) for w in self.widths]
        self.history[cycle] = values
        self.history.pop(cycle - self.keep, None)
        return values

    def at(self, cycle: int) -> list:
        return self.history[cycle]

    def cycles_matching(self, segment: int, value: int) -> list:
        return [c for c, vals in self.history.items() if vals[segment] == value]


class Bench:
    """Clock, reset, watchdog and the per-cycle loop. Subclasses implement sample() (the
    outputs of the cycle) and drive() (the inputs of the cycle)."""

    def __init__(self, dut, watchdog_cycles: int):
        self.dut = dut
        self.watchdog_cycles = watchdog_cycles
        self.total_cycles = 0
        self.cycle_no = 0  # cycles since the last release of rst_ni
        self.errors = []
        self.in_reset = True

    async def start_clock(self, reset_sigs_low):
        """Reset and clock low before the first edge (immediate writes, so the simulator
        never evaluates an edge with the random initial clk_i and rst_ni)."""
        self.dut.clk_i.value = Immediate(0)
        self.dut.rst_ni.value = Immediate(0)
        reset_sigs_low()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk_i, CLOCK_NS, unit="ns").start())
        await FallingEdge(self.dut.clk_i)

    async def hold_reset(self, cycles: int):
        """rst_ni low for `cycles` cycles with the inputs still driven; cycle 0 is the cycle
        in which rst_ni is released."""
        self.dut.rst_ni.value = 0
        self.in_reset = True
        self.on_reset()
        for _ in range(cycles):
            self.tick()
            self.drive_inputs(reset=True)
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.in_reset = False
        self.cycle_no = 0

    def tick(self):
        self.total_cycles += 1
        if self.total_cycles > self.watchdog_cycles:
            raise Mismatch(f"cycle watchdog: the bench ran past its budget of "
                           f"{self.watchdog_cycles} cycles")

    async def cycle(self):
        self.tick()
        self.sample_outputs()
        self.drive_inputs(reset=False)
        self.cycle_no += 1
        await FallingEdge(self.dut.clk_i)

    async def cycles(self, count: int):
        for _ in range(count):
            await self.cycle()

    # -- for subclasses ------------------------------------------------------------------------
    def on_reset(self):
        pass

    def sample_outputs(self):
        pass

    def drive_inputs(self, reset: bool):
        pass

    # -- scoreboard ----------------------------------------------------------------------------
    def error(self, message: str):
        if len(self.errors) < 20:
            self.dut._log.error(message)
        self.errors.append(message)

    def check(self, what: str):
        if self.errors:
            raise Mismatch(f"{what}: {len(self.errors)} mismatches, first: {self.errors[0]}")

    def expect(self, what: str, got, want):
        if got != want:
            self.error(f"cycle {self.cycle_no}: {what}: {got!r} expected {want!r}")
