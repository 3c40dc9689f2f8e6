"""Pieces of a multi-clock cocotb bench: one coroutine applies every clock edge of a timeline
(so the bench and its model see the same order of edges), per-domain handlers run at each
edge, per-domain resets, random event trains and a cycle watchdog."""

import json
import random
from pathlib import Path

from cocotb.handle import Immediate
from cocotb.triggers import Timer

from cdc_clocks import Edge, Timeline


class Mismatch(AssertionError):
    pass


class EventTrain:
    """Levels of one input, one value per cycle of its clock.

    pulse: rising edges with gaps drawn from a mixture: with probability `burst` a short gap
    (the next rise 2 to 3 cycles after this one, the fastest an edge detector can see), else
    a geometric gap of mean `mean_gap` cycles; a high phase is 1 cycle, or 2 to 4 cycles with
    probability `long_high` (one event still).
    level: high and low phases of geometric length, means `mean_gap` (low) and `mean_high`.
    """

    def __init__(self, rng: random.Random, kind: str = "pulse", mean_gap: float = 20.0,
                 burst: float = 0.2, long_high: float = 0.1, mean_high: float = 30.0):
        self.rng = rng
        self.kind = kind
        self.mean_gap = mean_gap
        self.burst = burst
        self.long_high = long_high
        self.mean_high = mean_high
        self.level = 0
        self.left = self._low_length()
        self.rises = 0
        self.cycles = 0
        self.enabled = True

    def _geometric(self, mean: float) -> int:
        length = 1
        stop = 1.0 / max(mean, 1.0)
        while self.rng.random() >= stop:
            length += 1
        return length

    def _low_length(self) -> int:
        if self.kind == "pulse" and self.rng.random() < self.burst:
            return self.rng.randint(1, 2)
        return self._geometric(self.mean_gap)

    def _high_length(self) -> int:
        if self.kind == "level":
            return self._geometric(self.mean_high)
        if self.rng.random() < self.long_high:
            return self.rng.randint(2, 4)
        return 1

    def next(self) -> int:
        """The level of the next cycle."""
        self.cycles += 1
        self.left -= 1
        if self.left <= 0:
            if self.level:
                self.level = 0
                self.left = self._low_length()
            elif self.enabled:
                self.level = 1
                self.left = self._high_length()
                self.rises += 1
            else:
                self.left = 1
        return self.level


class MultiClockBench:
    """Applies a timeline's edges to the design's clock pins, in order, from one coroutine.

    `on_rise[name](time)` runs at the time of a rising edge of clock `name` before the edge is
    applied (the model steps that domain's flops there: every other signal still has its value
    from before the edge). `on_fall[name](time)` runs at a falling edge before it is applied:
    outputs of that domain are stable since its rising edge and are compared there, and the
    domain's inputs for its next rising edge are driven there. `on_event[tag](time, payload)`
    runs at a one-off event (an asynchronous input change, a reset assertion).
    """

    def __init__(self, dut, timeline: Timeline, pins: dict, watchdog_edges: int = 2_000_000):
        self.dut = dut
        self.timeline = timeline
        self.pins = pins  # clock name -> clock signal handle
        self.on_rise = {}
        self.on_fall = {}
        self.on_event = {}
        self.now = 0
        self.edges = 0
        self.watchdog_edges = watchdog_edges
        self.rise_count = {name: 0 for name in pins}

    def init_clocks(self):
        """Every clock low at time 0, written at once (before any edge can be evaluated)."""
        for handle in self.pins.values():
            handle.value = Immediate(0)

    async def run_until(self, done, limit_edges: int = None, must: bool = True) -> bool:
        """Apply edges until `done()` is true after an edge (checked at every edge). At the
        end of the budget: a watchdog failure, or (`must` false) False."""
        budget = limit_edges
        while not done():
            if budget is not None:
                budget -= 1
                if budget < 0:
                    if not must:
                        return False
                    raise Mismatch("cycle watchdog: the case did not finish in its edge budget")
            await self.step()
        return True

    async def run_for(self, name: str, cycles: int):
        """Apply edges until clock `name` has had `cycles` more rising edges."""
        target = self.rise_count[name] + cycles
        await self.run_until(lambda: self.rise_count[name] >= target,
                             limit_edges=cycles * 600 + 5000)

    async def step(self) -> Edge:
        edge = self.timeline.pop()
        self.edges += 1
        if self.edges > self.watchdog_edges:
            raise Mismatch("cycle watchdog: the bench ran past its edge budget")
        if edge.time > self.now:
            await Timer(edge.time - self.now, unit="ps")
            self.now = edge.time
        if edge.level == 1:
            handler = self.on_rise.get(edge.name)
            if handler is not None:
                handler(edge.time)
            self.pins[edge.name].value = 1
            self.rise_count[edge.name] += 1
        elif edge.level == 0:
            handler = self.on_fall.get(edge.name)
            if handler is not None:
                handler(edge.time)
            self.pins[edge.name].value = 0
        else:
            handler = self.on_event.get(edge.name)
            if handler is not None:
                handler(edge.time, edge.payload)
        return edge


class DomainReset:
    """Active-low reset of one clock domain: asserted at once (asynchronously, at any time),
    released at a falling edge of the domain's own clock after `cycles` rising edges, as an
    integrator's reset synchronizer would release it. `on_assert()` and `on_release()` let
    the model follow."""

    def __init__(self, bench: MultiClockBench, clock: str, handle, on_assert=None,
                 on_release=None):
        self.bench = bench
        self.clock = clock
        self.handle = handle
        self.on_assert = on_assert
        self.on_release = on_release
        self.active = False
        self.release_at = None
        self.count = 0

    def assert_now(self, cycles: int = 3):
        """Assert now (from inside an edge handler or between steps)."""
        self.handle.value = 0
        self.active = True
        self.release_at = self.bench.rise_count[self.clock] + cycles
        self.count += 1
        if self.on_assert is not None:
            self.on_assert()

    def at_fall(self):
        """Call from the domain's falling-edge handler: releases when due."""
        if self.active and self.bench.rise_count[self.clock] >= self.release_at:
            self.handle.value = 1
            self.active = False
            if self.on_release is not None:
                self.on_release()


def write_figures(path, figures: dict):
    """Merge `figures` into the JSON file at `path` (the pytest entry prints them)."""
    target = Path(path)
    old = json.loads(target.read_text()) if target.exists() else {}
    old.update(figures)
    target.write_text(json.dumps(old, indent=1, sort_keys=True))
