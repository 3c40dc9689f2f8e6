"""Clocks of a multi-clock bench: fixed and drifting clocks and one-off stimulus times, merged
into one time-ordered list of edges that a single coroutine applies and a model follows."""

import bisect
import heapq
import random
from dataclasses import dataclass


@dataclass
class Edge:
    time: int  # ps
    name: str  # clock name, or the tag of a one-off stimulus event
    level: int  # 1 rising, 0 falling, -1 one-off event
    payload: object = None


class FixedClock:
    """Period in ps (even), first rising edge at `phase` ps."""

    def __init__(self, name: str, period: int, phase: int = 0):
        self.name = name
        self.period = period
        self.high = period // 2
        self.next_time = phase
        self.next_level = 1
        self.rises = []

    def nominal_period(self) -> int:
        return self.period

    def advance(self):
        time, level = self.next_time, self.next_level
        self.next_time += self.high if level else self.period - self.high
        self.next_level = 1 - level
        return time, level


class DriftClock:
    """A clock whose half-period wanders slowly between `low` and `high` ps: every `every`
    half-periods it moves by `step` ps up or down (a reflected random walk from `start`)."""

    def __init__(self, name: str, start: int, low: int, high: int, step: int = 1,
                 every: int = 8, seed: int = 1, phase: int = 0):
        self.name = name
        self.half = start
        self.low = low
        self.high_limit = high
        self.step = step
        self.every = every
        self.rng = random.Random(seed)
        self.direction = 1
        self.count = 0
        self.next_time = phase
        self.next_level = 1
        self.rises = []

    def nominal_period(self) -> int:
        return 2 * self.half

    def advance(self):
        time, level = self.next_time, self.next_level
        self.count += 1
        if self.count % self.every == 0:
            if self.rng.random() < 0.1:
                self.direction = -self.direction
            self.half += self.direction * self.step
            if self.half >= self.high_limit or self.half <= self.low:
                self.half = min(max(self.half, self.low), self.high_limit)
                self.direction = -self.direction
        self.next_time += self.half
        self.next_level = 1 - level
        return time, level


class Timeline:
    """All clocks and one-off events in time order. No two items share a time: an item that
    would fall on the time of the previous one moves 1 ps later, so that every flop of the
    bench and of the model sees a well-defined order of edges."""

    def __init__(self, clocks, coincident: bool = False):
        """`coincident`: edges of different clocks may share a time (else one moves 1 ps)."""
        self.coincident = coincident
        self.clocks = {clock.name: clock for clock in clocks}
        self.heap = []
        self.order = 0
        self.last_time = -1
        for clock in clocks:
            self._push_clock(clock)

    def _push_clock(self, clock):
        time, level = clock.advance()
        self.order += 1
        heapq.heappush(self.heap, (time, self.order, clock.name, level, None))

    def add_event(self, time: int, name: str, payload=None):
        self.order += 1
        heapq.heappush(self.heap, (max(time, self.last_time + 1), self.order, name, -1, payload))

    def pop(self) -> Edge:
        time, _, name, level, payload = heapq.heappop(self.heap)
        if level >= 0:
            self._push_clock(self.clocks[name])
        time = max(time, self.last_time if self.coincident else self.last_time + 1)
        self.last_time = time
        if level == 1:
            self.clocks[name].rises.append(time)
        return Edge(time, name, level, payload)

    def cycles_between(self, name: str, start: int, end: int) -> int:
        """Rising edges of clock `name` in (start, end]."""
        rises = self.clocks[name].rises
        return bisect.bisect_right(rises, end) - bisect.bisect_right(rises, start)

    def max_period(self, name: str, start: int, end: int) -> int:
        """Longest period of clock `name` among its rising edges around [start, end]."""
        rises = self.clocks[name].rises
        first = max(bisect.bisect_left(rises, start) - 1, 0)
        last = min(bisect.bisect_right(rises, end) + 1, len(rises))
        gaps = [rises[k + 1] - rises[k] for k in range(first, last - 1)]
        return max(gaps) if gaps else self.clocks[name].nominal_period()


def random_period(rng: random.Random, base: int, ratio_low: float = 0.25,
                  ratio_high: float = 4.0) -> int:
    """An even period in ps whose ratio to `base` is between the limits, drawn on a log scale
    so that slower and faster clocks are equally likely, and not a simple multiple of it."""
    while True:
        ratio = ratio_low * (ratio_high / ratio_low) ** rng.random()
        period = int(base * ratio) // 2 * 2
        if period % base and base % period:
            return period


def ratio_name(base: int, period: int) -> str:
    """The clock ratio f(clock):f(base), e.g. "1:2.6" for a slower clock."""
    if period >= base:
        return f"1:{period / base:.1f}"
    return f"{base / period:.1f}:1"
