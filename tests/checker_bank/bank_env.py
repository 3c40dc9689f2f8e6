"""Checker-bank bench environment: drives tap_i, cfg_i, ts_i (the 64-bit time), clear_i and
sticky_clr_i one E cycle at a time, steps the reference model and compares fault_o, status_o
and fault_pin_o with it every cycle. Cover points are sampled from the model."""

import os

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb_coverage.coverage import CoverPoint, coverage_db

from sp_model.checkers import CheckerBankModel, FirstFault
from sp_model.config import Config, pack_cfg
from sp_model.defs import (ADDR_W, DATA_W, EVT_W, FAULT_NAMES, ID_REUSE, ID_W, NUM_FAULTS,
                           OUTSTANDING_OVF, TIME_MASK, TIME_W, PortCycle, layout_width, mask,
                           pack_tap, unpack_fields)
from sp_model.tap import TapModel

CLK_PERIOD_NS = 10
# The history age field of the first-fault record (WR_TRACK <= 256).
AGE_W = 8
# first_fault_t, most significant field first (the checker-bank chapter's field table).
FIRST_LAYOUT = [("valid", 1), ("fault", NUM_FAULTS), ("ts", TIME_W), ("req_id", ID_W),
                ("rsp_id", ID_W), ("addr", ADDR_W), ("rsp_valid", 1), ("rsp_hit", 1),
                ("rsp_exp", 1), ("rd_addr", ADDR_W), ("rdata", DATA_W), ("exp_data", DATA_W),
                ("age", AGE_W)]
FIRST_W = layout_width(FIRST_LAYOUT)
STATUS_W = NUM_FAULTS + NUM_FAULTS * EVT_W + FIRST_W


def bench_params():
    """OUTSTANDING, WR_TRACK, MAX_GNT_LAT of the build under test (the pytest side exports
    them; a missing one is an error, not a default)."""
    return tuple(int(os.environ[f"SP_BANK_{name}"])
                 for name in ("OUTSTANDING", "WR_TRACK", "MAX_GNT_LAT"))


def unpack_status(word):
    """bank_status_t: sticky, count[5..0], first (FIRST_LAYOUT)."""
    first = FirstFault(**unpack_fields(FIRST_LAYOUT, word & mask(FIRST_W)))
    word >>= FIRST_W
    counts = [(word >> (EVT_W * bit)) & mask(EVT_W) for bit in range(NUM_FAULTS)]
    sticky = word >> (EVT_W * NUM_FAULTS) & mask(NUM_FAULTS)
    return sticky, counts, first


def fault_names(vector):
    names = [FAULT_NAMES[bit] for bit in range(NUM_FAULTS) if vector >> bit & 1]
    return "|".join(names) if names else "none"


# ------------------------------------------------------------------------------------------------
# Cover points of the random traffic (sampled from the model, so they say what the traffic
# exercised; the directed cases do not count towards them)
# ------------------------------------------------------------------------------------------------
_OUTSTANDING, _WR_TRACK, _ = bench_params()


@CoverPoint("bank.fault.kind", xf=lambda kind, alone: (kind, alone),
            bins=[(kind, alone) for kind in range(NUM_FAULTS) for alone in (True, False)])
def sample_fault(kind, alone):
    pass


@CoverPoint("bank.history.hit_age", vname="age", bins=list(range(-1, _WR_TRACK)))
def sample_hit_age(age):
    pass


@CoverPoint("bank.reuse.when", vname="when", bins=["response_cycle", "cycle_after"])
def sample_reuse(when):
    pass


@CoverPoint("bank.order.response", vname="outcome", bins=["match", "mismatch", "unchecked"])
def sample_response(outcome):
    pass


# How a granted write meets the history filter: raw_win_only off, in the window, let in by an
# entry of its address only, or left out.
@CoverPoint("bank.history.write_entry", vname="how",
            bins=["unfiltered", "window", "hit", "left_out"])
def sample_write_entry(how):
    pass


# The first-fault record of a RAW_MISMATCH names the age of the write that set the expectation.
@CoverPoint("bank.first.raw_age", vname="age", bins=list(range(_WR_TRACK)))
def sample_first_age(age):
    pass


# What the first-fault record holds of the response channel.
@CoverPoint("bank.first.rsp", vname="kind", bins=["none", "orphan", "unchecked", "expected"])
def sample_first_rsp(kind):
    pass


def unreachable_bins():
    """Fault bins the specification rules out for this build's parameters."""
    bins = set()
    if _OUTSTANDING >= (1 << ID_W):
        # A full table holds every id, so a read granted then always reuses one.
        bins.add(("bank.fault.kind", (OUTSTANDING_OVF, True)))
    if _OUTSTANDING == 1:
        # The reused entry is the only one and it stays: a reuse always fills the table.
        bins.add(("bank.fault.kind", (ID_REUSE, True)))
    return bins


# The random runs must hit these (the directed first-fault cases sample the first-fault points
# as well: a record is set once per CLEAR, too rarely for random traffic alone).
COVER_GOALS = ("bank.fault.kind", "bank.history.hit_age", "bank.reuse.when",
               "bank.order.response", "bank.first.raw_age", "bank.first.rsp",
               "bank.history.write_entry")


def cover_goals():
    """Bins not hit by the random runs of this build (every bin is a goal unless the
    specification makes it unreachable at these parameters)."""
    missing = []
    skip = unreachable_bins()
    for name in COVER_GOALS:
        item = coverage_db[name]
        for bin_key, hits in item.detailed_coverage.items():
            if hits == 0 and (name, bin_key) not in skip:
                missing.append(f"{name}:{bin_key}")
    return missing


class BankMismatch(AssertionError):
    pass


class BankEnv:
    """One E cycle per cycle() call; the model runs alongside and is the reference."""

    def __init__(self, dut, name, cycle_budget, max_errors=20):
        self.dut = dut
        self.name = name
        self.log = dut._log
        self.outstanding, self.wr_track, self.max_gnt_lat = bench_params()
        self.model = CheckerBankModel(outstanding=self.outstanding, wr_track=self.wr_track,
                                      max_gnt_lat=self.max_gnt_lat)
        self.tap = TapModel()
        self.cfg = self.reset_cfg()
        self.next_cfg = None
        self._packed = pack_cfg(self.cfg)
        self.cycle_budget = cycle_budget
        self.cycle_count = 0
        self.ts = 0
        self.errors = []
        self.max_errors = max_errors
        self.in_reset = False
        self.raised = [0] * NUM_FAULTS
        self.cover = False  # random runs sample the cover points

    def reset_cfg(self):
        """The reset value of the configuration copies for this build."""
        return Config.default(max_gnt_lat=self.max_gnt_lat)

    # --------------------------------------------------------------------------------------
    async def start(self, ts=0):
        """Clock, reset from random initial state, model reset."""
        dut = self.dut
        self.ts = ts & TIME_MASK
        # Random initial state: put reset and clock low at once (before the first evaluation
        # where possible), then give rst_ni a falling edge so the asynchronous reset acts.
        dut.clk_i.value = Immediate(0)
        dut.rst_ni.value = Immediate(0)
        self.drive_idle()
        await Timer(1, "ns")
        dut.rst_ni.value = 1
        await Timer(1, "ns")
        dut.rst_ni.value = 0
        await Timer(1, "ns")
        Clock(dut.clk_i, CLK_PERIOD_NS, unit="ns").start(start_high=False)
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        await Timer(1, "ns")
        self.check_reset_status("initial reset")
        dut.rst_ni.value = 1
        self.reset_model()

    def drive_idle(self):
        dut = self.dut
        dut.tap_i.value = 0
        dut.cfg_i.value = self._packed
        dut.ts_i.value = self.ts
        dut.clear_i.value = 0
        dut.sticky_clr_i.value = 0

    def reset_model(self):
        self.model.reset()
        self.tap.reset()

    def check_reset_status(self, where):
        sticky, counts, first = unpack_status(self.dut.status_o.value.to_unsigned())
        pin = int(self.dut.fault_pin_o.value)
        if sticky or any(counts) or first.valid or pin:
            self.error(f"{where}: status not reset: sticky={sticky:#x} counts={counts} "
                       f"first.valid={first.valid} fault_pin={pin}")

    async def reset_in_operation(self, cycles=2, delay_ns=3):
        """Assert rst_ni in the middle of a cycle (asynchronous), release after an edge."""
        dut = self.dut
        await Timer(delay_ns, "ns")
        dut.rst_ni.value = 0
        await Timer(1, "ns")
        self.check_reset_status(f"reset asserted after cycle {self.cycle_count}")
        self.cfg = self.reset_cfg()
        self.next_cfg = None
        self._packed = pack_cfg(self.cfg)
        self.drive_idle()
        for _ in range(cycles):
            await RisingEdge(dut.clk_i)
            self.ts = (self.ts + 1) & TIME_MASK
        await Timer(1, "ns")
        self.check_reset_status("during reset")
        dut.rst_ni.value = 1
        # Continue in the cycle after the edge: cycle() expects to start just after an edge.
        await RisingEdge(dut.clk_i)
        self.ts = (self.ts + 1) & TIME_MASK
        self.reset_model()
        self.check_reset_status("first cycle after reset")

    # --------------------------------------------------------------------------------------
    def commit(self, cfg):
        """The next cycle() is a landing cycle: cfg is active from the cycle after it."""
        self.next_cfg = cfg.copy()

    def make_record(self, port):
        """Tap record of this E cycle from a port cycle (the tap model sets the window bits
        from the active configuration)."""
        return self.tap.step(port, self.cfg)

    def error(self, text):
        msg = f"[{self.name}] cycle {self.cycle_count}: {text}"
        self.errors.append(msg)
        if len(self.errors) <= self.max_errors:
            self.log.error(msg)

    async def cycle(self, port=None, clear=False, sticky_clr=0, rec=None):
        """Drive one E cycle (just after a rising edge), compare at the falling edge, return
        the model's enabled fault vector of this cycle."""
        if self.cycle_count >= self.cycle_budget:
            raise BankMismatch(f"[{self.name}] watchdog: cycle budget {self.cycle_budget} "
                               f"exhausted")
        dut = self.dut
        if rec is None:
            rec = self.make_record(port if port is not None else PortCycle())
        next_packed = pack_cfg(self.next_cfg) if self.next_cfg is not None else self._packed
        dut.tap_i.value = pack_tap(rec)
        dut.cfg_i.value = self._packed
        dut.ts_i.value = self.ts
        dut.clear_i.value = 1 if clear else 0
        dut.sticky_clr_i.value = sticky_clr & mask(NUM_FAULTS)
        await FallingEdge(dut.clk_i)

        # Registered outputs: the model state after the previous cycle.
        model = self.model
        got_sticky, got_counts, got_first = unpack_status(dut.status_o.value.to_unsigned())
        got_pin = int(dut.fault_pin_o.value)
        if got_sticky != model.sticky:
            self.error(f"status_o.sticky expected {model.sticky:#04x} "
                       f"({fault_names(model.sticky)}) got {got_sticky:#04x} "
                       f"({fault_names(got_sticky)})")
        if got_counts != model.counts:
            self.error(f"status_o.count expected {model.counts} got {got_counts}")
        exp_first = model.first
        if got_first.valid != exp_first.valid or (exp_first.valid and got_first != exp_first):
            self.error(f"status_o.first expected {exp_first} got {got_first}")
        if got_pin != int(model.fault_pin):
            self.error(f"fault_pin_o expected {int(model.fault_pin)} got {got_pin}")

        # Combinational fault vector of this E cycle.
        expected = model.step(rec, self.cfg, self.ts, clear=clear, sticky_clr=sticky_clr)
        got_fault = dut.fault_o.value.to_unsigned()
        if got_fault != expected:
            self.error(f"fault_o expected {expected:#04x} ({fault_names(expected)}) got "
                       f"{got_fault:#04x} ({fault_names(got_fault)}); raw model "
                       f"{model.raw:#04x}; tap {rec}")
        if self.cover:
            self.sample_cover(expected)
        if self.model.first is not exp_first:
            self.sample_first(self.model.first)

        await RisingEdge(dut.clk_i)
        self.cycle_count += 1
        self.ts = (self.ts + 1) & TIME_MASK
        if self.next_cfg is not None:
            self.cfg = self.next_cfg
            self._packed = next_packed
            self.next_cfg = None
        return expected

    def sample_cover(self, fault):
        for bit in range(NUM_FAULTS):
            if fault >> bit & 1:
                self.raised[bit] += 1
                sample_fault(bit, fault == 1 << bit)
        order = self.model.order
        if order.hit_age is not None:
            sample_hit_age(order.hit_age)
            if order.reuse_same_cycle:
                sample_reuse("response_cycle")
            elif order.reuse_next_cycle:
                sample_reuse("cycle_after")
        if order.write_entry is not None:
            sample_write_entry(order.write_entry)
        if order.retired is not None:
            if not order.checked:
                sample_response("unchecked")
            elif self.model.raw >> 4 & 1:
                sample_response("mismatch")
            else:
                sample_response("match")

    def sample_first(self, first):
        """Cover points of a first-fault record just set (directed and random cases alike)."""
        if not first.valid:
            return
        if first.fault >> 4 & 1 and first.rsp_exp:
            sample_first_age(first.age)
        if not first.rsp_valid:
            sample_first_rsp("none")
        elif not first.rsp_hit:
            sample_first_rsp("orphan")
        elif not first.rsp_exp:
            sample_first_rsp("unchecked")
        else:
            sample_first_rsp("expected")

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    async def hold(self, port, cycles):
        """One port value for 1 + `cycles` E cycles. The first cycle is compared as usual; the
        design then runs `cycles` cycles without Python in the loop while the model steps the
        same cycles, and the next cycle() compares the status that results."""
        rec = self.make_record(port)
        await self.cycle(rec=rec)
        if self.cycle_count + cycles > self.cycle_budget:
            raise BankMismatch(f"[{self.name}] watchdog: cycle budget {self.cycle_budget} "
                               f"exhausted")
        dut = self.dut
        dut.tap_i.value = pack_tap(rec)
        dut.ts_i.value = self.ts
        dut.clear_i.value = 0
        dut.sticky_clr_i.value = 0
        first = self.model.first.copy()
        for _ in range(cycles):
            self.model.step(rec, self.cfg, self.ts)
            self.ts = (self.ts + 1) & TIME_MASK
        # The timestamp input is held during these cycles, so none of them may be the first
        # fault: the first-fault record must be set before (by the compared first cycle).
        if self.model.first != first:
            raise BankMismatch(f"[{self.name}] hold: the first fault fell in the held cycles")
        await Timer(cycles * CLK_PERIOD_NS - 1, "ns")
        await RisingEdge(dut.clk_i)
        self.cycle_count += cycles

    def finish(self):
        if self.errors:
            extra = len(self.errors) - self.max_errors
            more = f" (+{extra} more)" if extra > 0 else ""
            raise BankMismatch(f"{len(self.errors)} mismatches{more}; first: {self.errors[0]}")
