"""cocotb tests of sp_trace_buf: capture states, pre-trigger window, modes, readout, reset."""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

from sp_model.config import Config, pack_cfg
from sp_model.defs import (ADDR_W, CAP_DONE, CAP_IDLE, CAP_NAMES, CAP_POST, CAP_PRE,
                           CAPMODE_ACTIVE, CAPMODE_ALL, CAPMODE_WINDOW, DATA_W, FAULT_ALL,
                           ID_W, POS_W, STAGE_W, TIME_MASK, TIME_W, TS_MASK, TS_W, TapRecord,
                           mask, pack_tap, unpack_fields, unpack_record)
from sp_model.trace import TraceModel

CLK_NS = 2
DEPTH = int(os.environ.get("SP_TB_DEPTH", "16"))
AUTO_ARM = int(os.environ.get("SP_TB_AUTO_ARM", "1"))
STATUS_LAYOUT = [("state", 2), ("valid_count", POS_W), ("oldest", POS_W), ("wptr", POS_W),
                 ("trig_index", POS_W), ("triggered", 1)]
REC_FIELDS = ["req", "we", "gnt", "rvalid", "addr", "wdata", "id", "rdata", "rsp_id", "fault",
              "trig", "stage", "win", "ts"]
# The RAM wrapper maps a 128-bit ring above 4096 bits onto fakeram_256x128: one macro with the
# upper address bits tied to 0 for TRACE_DEPTH 64 and 128, DEPTH / 256 banks from 256 on
# (doc: trace buffer, RAM wrapper); up to 4096 bits it is an array of flops.
MACRO_WORDS = 256
ARRAY_MAX_BITS = 4096
USES_MACRO = DEPTH * 128 > ARRAY_MAX_BITS
MACRO_BANKS = max(DEPTH // MACRO_WORDS, 1)


# ------------------------------------------------------------------------------------------------
# Cover points (doc: verification plan, capture cover points)
# ------------------------------------------------------------------------------------------------
def p_class(pre_count, depth):
    if pre_count == 0:
        return "P0"
    if pre_count == 1:
        return "P1"
    if pre_count == depth:
        return "Pdepth"
    if pre_count == depth // 2:
        return "Phalf"
    return "Pother"


# IDLE is reachable only with AUTO_ARM = 0 (reset is the only way into it).
STATE_BINS = [CAP_PRE, CAP_POST, CAP_DONE] if AUTO_ARM else [CAP_IDLE, CAP_PRE, CAP_POST,
                                                              CAP_DONE]


@CoverPoint("trace.cycle.state", vname="state", bins=STATE_BINS,
            bins_labels=[CAP_NAMES[b] for b in STATE_BINS])
def sample_state(state):
    pass


# Sampled in evaluated cycles only: the mode a capture actually ran under.
@CoverPoint("trace.cycle.mode", vname="mode", bins=[CAPMODE_ALL, CAPMODE_ACTIVE, CAPMODE_WINDOW])
def sample_mode(mode):
    pass


@CoverPoint("trace.trigger.p_class", xf=lambda pc, early, first, mode: pc,
            bins=["P0", "P1", "Phalf", "Pdepth", "Pother"])
@CoverPoint("trace.trigger.early", xf=lambda pc, early, first, mode: early, bins=[True, False])
@CoverPoint("trace.trigger.first_armed_cycle", xf=lambda pc, early, first, mode: first,
            bins=[True])
@CoverPoint("trace.trigger.mode", xf=lambda pc, early, first, mode: mode,
            bins=[CAPMODE_ALL, CAPMODE_ACTIVE, CAPMODE_WINDOW])
@CoverCross("trace.trigger.p_class_x_early",
            items=["trace.trigger.p_class", "trace.trigger.early"],
            ign_bins=[("P0", True), ("P1", True)])
def sample_trigger(pc, early, first, mode):
    pass


@CoverPoint("trace.done.wrap", xf=lambda wrap, how: wrap, bins=[True, False])
@CoverPoint("trace.done.how", xf=lambda wrap, how: how,
            bins=["post_full", "trigger_full", "disarm_pre", "disarm_post"])
def sample_done(wrap, how):
    pass


@CoverPoint("trace.post.fire_in_post", vname="fired", bins=[True])
def sample_post_fire(fired):
    pass


# Cycles from the last readout read to ARM: 1 is the closest the slave allows.
@CoverPoint("trace.readout.arm_after_read", vname="gap", bins=[1, 2])
def sample_arm_after_read(gap):
    pass


COVER_GOALS = ("trace.cycle.state", "trace.cycle.mode", "trace.trigger.p_class",
               "trace.trigger.early", "trace.trigger.first_armed_cycle", "trace.trigger.mode",
               "trace.trigger.p_class_x_early", "trace.done.wrap", "trace.done.how",
               "trace.post.fire_in_post", "trace.readout.arm_after_read")


# ------------------------------------------------------------------------------------------------
class WatchdogError(Exception):
    pass


class Stim:
    """Inputs of one cycle."""

    def __init__(self, tap=None, fault=0, fire=0, stage=0, arm=0, disarm=0, rd=None):
        self.tap = tap if tap is not None else TapRecord()
        self.fault = fault
        self.fire = fire
        self.stage = stage
        self.arm = arm
        self.disarm = disarm
        self.rd = rd


class MacroPins:
    """The pins of the fakeram_256x128 banks, watched in every cycle of a macro build.

    The specification times both uses of the single port at the macro: a record captured in
    E cycle c, and a readout read sent in S1 cycle c, both clock the macro at the end of c+1.
    So in cycle c+1 exactly the addressed bank is enabled, with the write enable, the word
    address and (for a write) the record on its pins; in a cycle with no access none is.
    """

    def __init__(self, dut, depth):
        self.banks = []
        try:
            scope = dut.u_dut.u_ram.gen_macro
            for bank in range(MACRO_BANKS):
                self.banks.append(scope.gen_bank[bank].u_macro)
        except (AttributeError, IndexError, KeyError) as exc:
            raise AssertionError(
                f"TRACE_DEPTH {depth} must build {MACRO_BANKS} fakeram_256x128 banks "
                f"(u_ram.gen_macro.gen_bank[k].u_macro): {exc}") from exc
        self.accesses = {"w": [0] * len(self.banks), "r": [0] * len(self.banks)}

    def check(self, where, expected):
        """`expected` is None, ('w', position, record) or ('r', position)."""
        ce = [int(bank.ce_in.value) for bank in self.banks]
        if expected is None:
            if any(ce):
                raise AssertionError(f"{where}: macro bank enabled {ce} with no access due")
            return
        kind, pos = expected[0], expected[1]
        bank_idx, word = divmod(pos, MACRO_WORDS)
        want = [1 if b == bank_idx else 0 for b in range(len(self.banks))]
        if ce != want:
            raise AssertionError(f"{where}: {kind} of position {pos}: bank enables {ce}, "
                                 f"expected {want}")
        bank = self.banks[bank_idx]
        we = int(bank.we_in.value)
        addr = bank.addr_in.value.to_unsigned()
        if we != (1 if kind == "w" else 0) or addr != word:
            raise AssertionError(f"{where}: {kind} of position {pos}: macro we_in {we} addr_in "
                                 f"{addr}, expected we_in {int(kind == 'w')} addr_in {word}")
        if kind == "w":
            got = bank.wd_in.value.to_unsigned()
            if got != expected[2]:
                exp_r, got_r = unpack_record(expected[2]), unpack_record(got)
                diffs = [f"{n}: expected {getattr(exp_r, n):#x} got {getattr(got_r, n):#x}"
                         for n in REC_FIELDS if getattr(exp_r, n) != getattr(got_r, n)]
                raise AssertionError(f"{where}: record written at {pos}: " + "; ".join(diffs))
        self.accesses[kind][bank_idx] += 1

    def check_idle(self, where):
        self.check(where, None)


class TraceBench:
    """Drives sp_trace_buf directly; checks status_o, eval_o, done_o, readout every cycle."""

    def __init__(self, dut, name, budget, seed=1):
        self.dut = dut
        self.name = name
        self.budget = budget
        self.depth = DEPTH
        self.rng = random.Random(seed)
        self.model = TraceModel(depth=DEPTH, auto_arm=bool(AUTO_ARM))
        self.cfg = Config.default(trace_depth=DEPTH)
        self.cycle = 0
        self.reads = deque()       # (data cycle, index, expected record or None)
        # The last read's record while rd_data_o must hold it (doc: RAM wrapper, "holds until
        # the next read"); None before the first checked read and after a reset.
        self.held = None
        self.hold_checks = 0
        self.reads_checked = 0
        self.eval_cycles = 0
        self.last_read_cycle = None
        self.arm_cycle = None
        self.port_due = {}         # cycle -> the macro access the spec puts in that cycle
        self.pins = MacroPins(dut, DEPTH) if USES_MACRO else None
        self.done_cycles = []      # cycles whose done_o was high
        # The time driven on ts_i in the next E cycle: the block's time base counts from 0 at
        # reset, one per cycle; load_time() stands for a software load.
        self.time = 0

    # ------------------------------------------------------------ setup
    async def start(self, reset_stim=None):
        """rst_ni low and the clock low from time 0; the clock starts after a few ns."""
        self.dut.clk_i.value = 0
        self.dut.rst_ni.value = 0
        self.drive(Stim())
        await Timer(CLK_NS / 8, unit="ns")
        self.dut.bench_ready.value = 1
        await Timer(CLK_NS / 2, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk_i, CLK_NS, unit="ns").start(start_high=False))
        await RisingEdge(self.dut.clk_i)
        await self.hold_reset(cycles=2, stim_fn=reset_stim)

    def drive(self, stim):
        self.dut.tap_i.value = pack_tap(stim.tap)
        self.dut.fault_i.value = stim.fault & FAULT_ALL
        self.dut.fire_i.value = 1 if stim.fire else 0
        self.dut.stage_i.value = stim.stage & mask(STAGE_W)
        self.dut.ts_i.value = self.time
        self.dut.cfg_i.value = pack_cfg(self.cfg)
        self.dut.arm_i.value = 1 if stim.arm else 0
        self.dut.disarm_i.value = 1 if stim.disarm else 0
        self.dut.rd_req_i.value = 0 if stim.rd is None else 1
        self.dut.rd_index_i.value = 0 if stim.rd is None else stim.rd

    def status(self):
        return unpack_fields(STATUS_LAYOUT, self.dut.status_o.value.to_unsigned())

    def where(self):
        return f"{self.name} cycle {self.cycle} (D={self.depth}, AUTO_ARM={AUTO_ARM})"

    def check_status(self, expected):
        got = self.status()
        if got != expected:
            diffs = [f"{k}: expected {expected[k]} got {got[k]}" for k in expected
                     if expected[k] != got[k]]
            raise AssertionError(f"{self.where()}: status_o mismatch: " + "; ".join(diffs)
                                 + f" (model state {CAP_NAMES[expected['state']]})")

    def tick(self):
        self.cycle += 1
        if self.cycle > self.budget:
            raise WatchdogError(f"{self.name}: cycle budget {self.budget} exceeded")

    def due(self, cycle, access):
        """Book the macro access of `cycle`; two in one cycle would be a bench error."""
        if cycle in self.port_due:
            raise AssertionError(f"{self.where()}: bench drives two uses of the single port "
                                 f"for cycle {cycle}: {self.port_due[cycle][:2]} and "
                                 f"{access[:2]}")
        self.port_due[cycle] = access

    def check_pins(self):
        due = self.port_due.pop(self.cycle, None)
        if self.pins is not None:
            self.pins.check(self.where(), due)

    # ------------------------------------------------------------ one cycle
    async def step(self, stim, release_reset=False):
        model = self.model
        if stim.rd is not None:
            assert model.state in (CAP_IDLE, CAP_DONE), "bench bug: trace read while capturing"
            expected = model.read(stim.rd) if stim.rd < model.valid_count else None
            self.reads.append((self.cycle + 2, stim.rd, expected))
            self.last_read_cycle = self.cycle
            self.due(self.cycle + 1, ("r", (model.oldest + stim.rd) % self.depth))
        self.drive(stim)
        await FallingEdge(self.dut.clk_i)
        sample_state(model.state)
        self.check_status(model.status())
        self.check_pins()
        exp_eval = model.eval_(stim.arm, stim.disarm)
        got_eval = int(self.dut.eval_o.value)
        if got_eval != int(exp_eval):
            raise AssertionError(f"{self.where()}: eval_o expected {int(exp_eval)} got "
                                 f"{got_eval} (state {CAP_NAMES[model.state]}, arm "
                                 f"{stim.arm}, disarm {stim.disarm})")
        if exp_eval:
            self.eval_cycles += 1
            sample_mode(self.cfg.capture_mode)
        self.check_read_data()
        state_before = model.state
        written_before = model.written
        wptr_before = model.wptr
        if stim.arm:
            if self.last_read_cycle is not None and self.cycle - self.last_read_cycle <= 2:
                sample_arm_after_read(self.cycle - self.last_read_cycle)
            self.arm_cycle = self.cycle
        if state_before == CAP_POST and stim.fire and exp_eval:
            sample_post_fire(True)
        written = model.step(stim.tap, stim.fault, stim.fire, stim.stage, self.cfg, stim.arm,
                             stim.disarm, ts=self.time)
        if written is not None:
            self.due(self.cycle + 1, ("w", wptr_before, model.ring[wptr_before]))
        if model.first_fire:
            p_count = max(self.cfg.pre_count, 1)
            sample_trigger(p_class(self.cfg.pre_count, self.depth),
                           model.pre_written < p_count,
                           self.arm_cycle is not None and self.cycle == self.arm_cycle + 1
                           and written_before == 0,
                           self.cfg.capture_mode)
        got_done = int(self.dut.done_o.value)
        if got_done != int(model.done_event):
            raise AssertionError(f"{self.where()}: done_o expected {int(model.done_event)} "
                                 f"got {got_done} (state {CAP_NAMES[state_before]}, fire "
                                 f"{stim.fire}, disarm {stim.disarm}, remaining "
                                 f"{model.remaining})")
        if model.done_event:
            self.done_cycles.append(self.cycle)
            if stim.disarm:
                how = "disarm_pre" if state_before == CAP_PRE else "disarm_post"
            else:
                how = "trigger_full" if state_before == CAP_PRE else "post_full"
            sample_done(model.wrapped, how)
        if release_reset:
            await Timer(CLK_NS / 4, unit="ns")
            self.dut.rst_ni.value = 1
        await RisingEdge(self.dut.clk_i)
        self.time = (self.time + 1) & TIME_MASK
        self.tick()

    def load_time(self, value):
        """The next E cycle's time is `value` (a time-base load), counting on from it."""
        self.time = value & TIME_MASK

    def check_read_data(self):
        if not self.reads or self.reads[0][0] != self.cycle:
            # No read data due: rd_data_o still holds the last read's record, through idle
            # cycles, capture writes, ARM and DISARM alike.
            if self.held is not None:
                got = self.dut.rd_data_o.value.to_unsigned()
                if got != self.held[1]:
                    exp_r, got_r = unpack_record(self.held[1]), unpack_record(got)
                    diffs = [f"{n}: expected {getattr(exp_r, n):#x} got {getattr(got_r, n):#x}"
                             for n in REC_FIELDS if getattr(exp_r, n) != getattr(got_r, n)]
                    raise AssertionError(f"{self.where()}: rd_data_o did not hold record "
                                         f"{self.held[0]} until the next read: "
                                         + "; ".join(diffs))
                self.hold_checks += 1
            return
        while self.reads and self.reads[0][0] == self.cycle:
            _, index, expected = self.reads.popleft()
            # A record the model does not know (never written) sets no hold expectation.
            self.held = None if expected is None else (index, expected)
            if expected is None:
                continue
            got = self.dut.rd_data_o.value.to_unsigned()
            if got != expected:
                exp_r, got_r = unpack_record(expected), unpack_record(got)
                diffs = [f"{n}: expected {getattr(exp_r, n):#x} got {getattr(got_r, n):#x}"
                         for n in REC_FIELDS if getattr(exp_r, n) != getattr(got_r, n)]
                raise AssertionError(f"{self.where()}: rd_data_o of record {index}: "
                                     + "; ".join(diffs))
            self.reads_checked += 1
        assert not self.reads or self.reads[0][0] > self.cycle

    async def finish(self):
        """Two quiet cycles so that every read and RAM access due has been checked."""
        for _ in range(2):
            await self.step(self.quiet_stim())
        assert not self.reads, f"{self.where()}: reads never checked: {list(self.reads)}"
        # The last cycle's own capture write is due in the next cycle, not yet checked.
        stale = {c: a[:2] for c, a in self.port_due.items() if c < self.cycle}
        assert not stale, f"{self.where()}: accesses never checked: {stale}"

    # ------------------------------------------------------------ reset
    async def hold_reset(self, cycles, stim_fn=None, release_stim=None):
        """rst_ni is low: check the reset status each cycle (the inputs, `stim_fn()` if given,
        must not matter); rst_ni rises in the second half of the last cycle, which is
        therefore the first E cycle (timestamp 0), driven with `release_stim`."""
        self.model.reset()
        self.time = 0
        self.reads.clear()
        self.held = None
        self.port_due.clear()
        self.arm_cycle = None
        self.last_read_cycle = None
        for _ in range(cycles - 1):
            self.drive(stim_fn() if stim_fn else Stim())
            await FallingEdge(self.dut.clk_i)
            self.check_status(self.model.status())
            self.check_pins()
            await RisingEdge(self.dut.clk_i)
            self.tick()
        await self.step(release_stim or self.rand_stim(), release_reset=True)

    async def reset(self, cycles=2, stim_fn=None, release_stim=None):
        """Assert rst_ni asynchronously in the middle of a cycle."""
        await Timer(CLK_NS / 4, unit="ns")
        self.dut.rst_ni.value = 0
        await Timer(CLK_NS / 8, unit="ns")
        self.model.reset()
        self.port_due.clear()
        self.check_status(self.model.status())
        self.check_pins()
        await RisingEdge(self.dut.clk_i)
        self.tick()
        await self.hold_reset(cycles, stim_fn, release_stim)

    # ------------------------------------------------------------ stimulus helpers
    def rand_tap(self, p_req=0.5, p_rvalid=0.3, p_win=0.4):
        rng = self.rng
        req = 1 if rng.random() < p_req else 0
        rvalid = 1 if rng.random() < p_rvalid else 0
        win_req = 1 if rng.random() < p_win else 0
        win_rsp = 1 if rng.random() < p_win else 0
        # A consistent tap record: win = (req && win_req) || (rvalid && win_rsp).
        win = 1 if (req and win_req) or (rvalid and win_rsp) else 0
        return TapRecord(req=req, we=rng.getrandbits(1), gnt=rng.getrandbits(1), rvalid=rvalid,
                         addr=rng.getrandbits(ADDR_W), wdata=rng.getrandbits(DATA_W),
                         id=rng.getrandbits(ID_W), rdata=rng.getrandbits(DATA_W),
                         rsp_id=rng.getrandbits(ID_W), ext_trig=rng.getrandbits(1),
                         win_req=win_req, win_rsp=win_rsp, win=win)

    def rand_stim(self, p_fault=0.05, p_fire=0.0, **tap_kw):
        rng = self.rng
        fault = rng.getrandbits(6) if rng.random() < p_fault else 0
        return Stim(tap=self.rand_tap(**tap_kw), fault=fault,
                    fire=1 if rng.random() < p_fire else 0, stage=rng.getrandbits(STAGE_W))

    def quiet_stim(self):
        """A cycle that qualifies in no mode but ALL: random data, no activity, no fault."""
        stim = self.rand_stim(p_fault=0.0, p_req=0.0, p_rvalid=0.0)
        return stim

    def garbage_stim(self):
        """Any input at all, commands and reads included (for cycles held in reset)."""
        rng = self.rng
        stim = self.rand_stim(p_fault=0.5, p_fire=0.5)
        stim.arm = rng.getrandbits(1)
        stim.disarm = rng.getrandbits(1)
        stim.rd = rng.randrange(1 << POS_W) if rng.random() < 0.5 else None
        return stim

    async def run(self, cycles, **kw):
        for _ in range(cycles):
            await self.step(self.rand_stim(**kw))

    async def arm(self, fire=0):
        """ARM; a fire in its command cycle is not evaluated (doc: capture states)."""
        await self.step(Stim(arm=1, fire=fire, tap=self.rand_tap(), fault=FAULT_ALL * fire))

    async def disarm(self, fire=0):
        await self.step(Stim(disarm=1, fire=fire, tap=self.rand_tap(), fault=FAULT_ALL * fire))

    async def fire(self, **kw):
        stim = self.rand_stim(**kw)
        stim.fire = 1
        await self.step(stim)

    async def run_until_done(self, limit=None, **kw):
        limit = limit if limit is not None else 4 * self.depth + 10
        for _ in range(limit):
            if self.model.state == CAP_DONE:
                return
            await self.step(self.rand_stim(**kw))
        raise AssertionError(f"{self.where()}: model did not reach DONE in {limit} cycles")

    async def readout(self, indices=None, then_arm=False, arm_gap=1, shuffle=False):
        """Read every valid record (or `indices`) back-to-back and check each one. With
        `then_arm`, ARM follows `arm_gap` cycles after the last read, its data in flight."""
        assert self.model.state in (CAP_IDLE, CAP_DONE)
        if indices is None:
            indices = list(range(self.model.valid_count))
            if shuffle:
                self.rng.shuffle(indices)
        for index in indices:
            await self.step(Stim(tap=self.rand_tap(), fault=self.rng.getrandbits(6),
                                 fire=self.rng.getrandbits(1), rd=index))
        if then_arm:
            for _ in range(arm_gap - 1):
                await self.step(self.rand_stim(p_fire=0.5))
            await self.arm()
        for _ in range(2):
            await self.step(self.rand_stim())

    def set_cfg(self, pre_count=None, mode=None):
        cfg = self.cfg.copy()
        if pre_count is not None:
            cfg.pre_count = pre_count
        if mode is not None:
            cfg.capture_mode = mode
        self.cfg = cfg

    def check_window(self, exp_valid, exp_trig, triggered=1, exp_oldest=None):
        """The spec's arithmetic for the window, independent of the model's bookkeeping."""
        st = self.model.status()
        assert self.model.state == CAP_DONE, f"{self.where()}: model not in DONE: {st}"
        assert st["valid_count"] == exp_valid, f"{self.where()}: valid {exp_valid}: {st}"
        assert st["triggered"] == triggered, f"{self.where()}: triggered {triggered}: {st}"
        if exp_oldest is not None:
            assert st["oldest"] == exp_oldest, f"{self.where()}: oldest {exp_oldest}: {st}"
        if triggered:
            assert st["trig_index"] == exp_trig, f"{self.where()}: trig {exp_trig}: {st}"
            rec = unpack_record(self.model.read(exp_trig))
            assert rec.trig == 1, f"{self.where()}: trigger record unmarked"

    def records(self):
        """The model's valid records, oldest first, unpacked."""
        return [unpack_record(self.model.read(r)) for r in range(self.model.valid_count)]

    async def leave_reset_armed(self):
        """Bring the buffer to PRE whatever AUTO_ARM is."""
        if self.model.state != CAP_PRE:
            await self.arm()


async def start_bench(dut, name, budget, seed, reset_stim=None):
    bench = TraceBench(dut, name, budget, seed)
    await bench.start(reset_stim=reset_stim)
    return bench


def timeout_ns(cycles):
    return cycles * CLK_NS + 100


# SP_TB_CASES (comma-separated) limits a run to some cases; the others report as skipped.
SELECTED = {name for name in os.environ.get("SP_TB_CASES", "").split(",") if name}


def bench_test(timeout=None):
    """cocotb.test with a simulated-time limit in ns, skipped when not selected."""
    def wrap(func):
        kwargs = {"skip": bool(SELECTED) and func.__name__ not in SELECTED}
        if timeout is not None:
            kwargs.update(timeout_time=timeout, timeout_unit="ns")
        return cocotb.test(**kwargs)(func)
    return wrap


# ------------------------------------------------------------------------------------------------
# Random initial state. First in the list, so that in a run of the whole list it meets the
# simulator's random flop and RAM contents at time 0.
# ------------------------------------------------------------------------------------------------
@bench_test(timeout_ns(12 * DEPTH + 2000))
async def random_initial_state(dut):
    """From random contents, with any input held during reset: the reset status, then the
    first capture and its readout against the model (unwritten records are never expected)."""
    depth = DEPTH
    bench = TraceBench(dut, "random_initial_state", 12 * depth + 1000, 11)
    await bench.start(reset_stim=bench.garbage_stim)
    expected = CAP_PRE if AUTO_ARM else CAP_IDLE
    assert bench.status()["state"] == expected
    # A few reset cycles more with every input toggling: nothing of them may stick.
    await bench.reset(cycles=4, stim_fn=bench.garbage_stim)
    await bench.leave_reset_armed()
    bench.set_cfg(pre_count=depth // 2)
    await bench.run(depth // 4)
    await bench.fire()
    await bench.run_until_done()
    bench.check_window(depth // 4 + (1 if AUTO_ARM else 0) + 1 + depth - depth // 2,
                       depth // 4 + (1 if AUTO_ARM else 0), exp_oldest=0)
    await bench.readout()
    await bench.finish()


# ------------------------------------------------------------------------------------------------
# Pre-trigger count, one case each (a wrapped ring before the fire, every record read back)
# ------------------------------------------------------------------------------------------------
async def pre_count_case(dut, name, pre, seed, history=None):
    depth = DEPTH
    bench = await start_bench(dut, name, 8 * depth + 1000, seed)
    history = depth + 5 if history is None else history
    bench.set_cfg(pre_count=pre, mode=CAPMODE_ALL)
    await bench.arm()
    await bench.run(history)                         # the ring has wrapped before the trigger
    fire_ts = bench.time
    await bench.fire()
    await bench.run_until_done()
    p_count = max(pre, 1)
    bench.check_window(depth, p_count - 1, exp_oldest=bench.model.wptr)
    # Independent of the model's ring: the window is the D cycles from P-1 before the fire.
    stamps = [rec.ts for rec in bench.records()]
    assert stamps == [(fire_ts - (p_count - 1) + k) & TS_MASK for k in range(depth)], \
        f"{bench.where()}: window timestamps {stamps[:4]}..., fire at {fire_ts}"
    await bench.readout()
    await bench.finish()
    return bench


@bench_test(timeout_ns(8 * DEPTH + 2000))
async def pre_count_0(dut):
    """P = 0 behaves like P = 1: the trigger record is the oldest of a full ring."""
    await pre_count_case(dut, "pre_count_0", 0, 21)


@bench_test(timeout_ns(8 * DEPTH + 2000))
async def pre_count_1(dut):
    """P = 1: the trigger record is the oldest, TRACE_DEPTH - 1 records follow it."""
    await pre_count_case(dut, "pre_count_1", 1, 22)


@bench_test(timeout_ns(8 * DEPTH + 2000))
async def pre_count_half(dut):
    """P = TRACE_DEPTH / 2 (the reset value)."""
    await pre_count_case(dut, "pre_count_half", DEPTH // 2, 23)


@bench_test(timeout_ns(8 * DEPTH + 2000))
async def pre_count_depth(dut):
    """P = TRACE_DEPTH with exactly TRACE_DEPTH - 1 records before the fire: the ring is full
    at the trigger, which is the newest record, and capture stops at once."""
    bench = await pre_count_case(dut, "pre_count_depth", DEPTH, 24, history=DEPTH - 1)
    assert bench.model.oldest == 0 and bench.model.wptr == 0


@bench_test(timeout_ns(8 * DEPTH + 2000))
async def pre_count_other(dut):
    """P between the classes, off the 256-word bank boundaries of the macro build."""
    await pre_count_case(dut, "pre_count_other", DEPTH // 2 + DEPTH // 4 + 3, 25,
                         history=2 * DEPTH + 9)


@bench_test(timeout_ns(30 * DEPTH + 2000))
async def pre_depth_across_wrap(dut):
    """P = TRACE_DEPTH after several wraps: capture stops with the trigger as the newest."""
    depth = DEPTH
    bench = await start_bench(dut, "pre_depth_across_wrap", 30 * depth + 1000, 2)
    bench.set_cfg(pre_count=depth)
    for extra in (3 * depth + 7, depth, depth + 1, 2 * depth - 1):
        await bench.arm()
        await bench.run(extra)
        fire_ts = bench.time
        await bench.fire()
        assert bench.model.state == CAP_DONE
        bench.check_window(depth, depth - 1, exp_oldest=(extra + 1) % depth)
        stamps = [rec.ts for rec in bench.records()]
        assert stamps == [(fire_ts - depth + 1 + k) & TS_MASK for k in range(depth)]
        await bench.readout(shuffle=True)
    await bench.finish()


@bench_test(timeout_ns(16 * DEPTH + 2000))
async def full_ring_trigger(dut):
    """A fire into a full ring (after wraps, and just full), and one into a ring that fills
    during POST; every record read back in a random order. At the default depth this crosses
    every bank of the macro build."""
    depth = DEPTH
    bench = await start_bench(dut, "full_ring_trigger", 16 * depth + 1000, 26)
    for pre, history in ((depth // 2 + 7, 2 * depth + 3), (depth // 4, depth - 1),
                         (depth // 2, depth // 2 + 3)):
        bench.set_cfg(pre_count=pre)
        await bench.arm()
        await bench.run(history)
        assert bench.model.valid_count == min(history, depth)
        await bench.fire()
        await bench.run_until_done()
        bench.check_window(depth, pre - 1)
        await bench.readout(shuffle=True)
    if bench.pins is not None:
        # Every bank was written and read.
        for kind in ("w", "r"):
            assert all(bench.pins.accesses[kind]), f"bank {kind} counts {bench.pins.accesses}"
    await bench.finish()


# ------------------------------------------------------------------------------------------------
# Early triggers
# ------------------------------------------------------------------------------------------------
@bench_test(timeout_ns(40 * DEPTH + 2000))
async def early_trigger(dut):
    """Fire before P records exist: the window is shorter; valid count, oldest and trigger
    index from the spec's arithmetic; every record read back."""
    depth = DEPTH
    bench = await start_bench(dut, "early_trigger", 40 * depth + 1000, 3)
    for pre, before in ((depth // 2, 3), (depth, depth - 2), (depth // 2, depth // 2 - 2),
                        (depth, 5), (3, 1)):
        bench.set_cfg(pre_count=pre, mode=CAPMODE_ALL)
        await bench.arm()
        await bench.run(before)
        await bench.fire()
        await bench.run_until_done()
        exp_valid = before + 1 + depth - max(pre, 1)
        bench.check_window(exp_valid, before, exp_oldest=0)
        assert bench.model.wptr == exp_valid % depth
        await bench.readout()
    await bench.finish()


@bench_test(timeout_ns(30 * DEPTH + 2000))
async def first_cycle_trigger(dut):
    """A fire in the first E cycle after ARM (and, with AUTO_ARM, in the first E cycle after
    reset) is honoured: the trigger record is record 0."""
    depth = DEPTH
    bench = await start_bench(dut, "first_cycle_trigger", 30 * depth + 1000, 27)
    for pre in (0, 1, depth // 2, depth, 2):
        bench.set_cfg(pre_count=pre)
        await bench.arm(fire=1)                      # not evaluated in the command cycle
        assert bench.model.written == 0
        await bench.fire()
        await bench.run_until_done()
        bench.check_window(1 + depth - max(pre, 1), 0, exp_oldest=0)
        await bench.readout()
    # Reset released with a fire in that very cycle (the first E cycle after reset).
    bench.set_cfg(pre_count=depth // 2)
    stim = bench.rand_stim()
    stim.fire = 1
    await bench.reset(cycles=1, release_stim=stim)
    if AUTO_ARM:
        assert bench.model.state == CAP_POST and bench.model.trig_index == 0
        await bench.run_until_done()
        bench.check_window(1 + depth - depth // 2, 0, exp_oldest=0)
        await bench.readout()
    else:
        assert bench.model.state == CAP_IDLE and bench.model.written == 0
    await bench.finish()


# ------------------------------------------------------------------------------------------------
# Stop, modes, DISARM, fires in POST
# ------------------------------------------------------------------------------------------------
@bench_test(timeout_ns(16 * DEPTH + 2000))
async def auto_stop(dut):
    """After TRACE_DEPTH - P post-trigger records the buffer stops by itself: done_o in the
    cycle of the last one, then nothing is evaluated or written, whatever fires."""
    depth = DEPTH
    bench = await start_bench(dut, "auto_stop", 16 * depth + 1000, 28)
    for pre in (depth // 2, depth - 1, 1):
        bench.set_cfg(pre_count=pre)
        await bench.arm()
        await bench.run(depth + 2)
        await bench.fire()
        fire_cycle = bench.cycle - 1
        bench.done_cycles.clear()
        post = depth - pre
        for _ in range(post - 1):
            await bench.step(bench.rand_stim(p_fire=0.2))
            assert bench.model.state == CAP_POST
        await bench.step(bench.rand_stim(p_fire=0.2))
        assert bench.model.state == CAP_DONE
        assert bench.done_cycles == [fire_cycle + post], \
            f"{bench.where()}: done at {bench.done_cycles}, fire at {fire_cycle}, post {post}"
        frozen = bench.model.status()
        await bench.run(depth + 3, p_fire=0.5, p_fault=0.5)
        assert bench.done_cycles == [fire_cycle + post]
        assert bench.model.status() == frozen
        bench.check_window(depth, pre - 1)
        await bench.readout()
    await bench.finish()


def mode_formula(mode, rec):
    """Which records a capture mode writes, typed from the spec's table (not the model)."""
    if mode == CAPMODE_ACTIVE:
        return bool(rec.req or rec.rvalid or rec.fault or rec.trig)
    if mode == CAPMODE_WINDOW:
        return bool(rec.win or rec.fault or rec.trig)
    return True


async def capture_mode_case(dut, name, mode, seed):
    depth = DEPTH
    bench = await start_bench(dut, name, 60 * depth + 2000, seed)
    for pre in (depth // 2, depth, 1):
        bench.set_cfg(pre_count=pre, mode=mode)
        await bench.arm()
        eval_before = bench.eval_cycles
        await bench.run(2 * depth, p_req=0.2, p_rvalid=0.1, p_win=0.2, p_fault=0.05)
        # A fire on an idle cycle with no fault: written whatever the mode.
        await bench.step(Stim(tap=TapRecord(addr=0x1234, win_req=1), fault=0, fire=1, stage=1))
        # Fires in POST on non-qualifying cycles are written too.
        for _ in range(3):
            if bench.model.state != CAP_POST:
                break
            await bench.run(2, p_req=0.0, p_rvalid=0.0, p_win=0.0, p_fault=0.0)
            if bench.model.state == CAP_POST:
                await bench.step(Stim(tap=TapRecord(), fault=0, fire=1, stage=2))
        await bench.run_until_done(limit=40 * depth, p_req=0.2, p_rvalid=0.1, p_win=0.2)
        records = bench.records()
        assert all(mode_formula(mode, rec) for rec in records), \
            f"{bench.where()}: a record outside mode {mode}"
        if mode == CAPMODE_ALL:
            assert bench.model.written == bench.eval_cycles - eval_before
        else:
            assert bench.model.written < bench.eval_cycles - eval_before
        assert records[bench.model.trig_index].addr == 0x1234
        await bench.readout()
    await bench.finish()


@bench_test(timeout_ns(60 * DEPTH + 3000))
async def capture_mode_all(dut):
    """CAPMODE_ALL on sparse traffic: every evaluated cycle is a record."""
    await capture_mode_case(dut, "capture_mode_all", CAPMODE_ALL, 51)


@bench_test(timeout_ns(60 * DEPTH + 3000))
async def capture_mode_active(dut):
    """CAPMODE_ACTIVE: req, rvalid or a fault (or a fire) is written, nothing else."""
    await capture_mode_case(dut, "capture_mode_active", CAPMODE_ACTIVE, 52)


@bench_test(timeout_ns(60 * DEPTH + 3000))
async def capture_mode_window(dut):
    """CAPMODE_WINDOW: win or a fault (or a fire) is written, nothing else."""
    await capture_mode_case(dut, "capture_mode_window", CAPMODE_WINDOW, 53)


@bench_test(timeout_ns(30 * DEPTH + 2000))
async def disarm_in_pre(dut):
    """DISARM in PRE (empty, partly filled, wrapped): DONE with no trigger; a fire in the
    DISARM cycle is not evaluated; DISARM in DONE is no change."""
    depth = DEPTH
    bench = await start_bench(dut, "disarm_in_pre", 30 * depth + 1000, 6)
    bench.set_cfg(pre_count=depth // 2, mode=CAPMODE_ALL)
    for before in (0, 5, depth + 3):
        await bench.arm()
        await bench.run(before)
        await bench.disarm(fire=1)
        bench.check_window(min(before, depth), 0, triggered=0,
                           exp_oldest=0 if before < depth else before % depth)
        await bench.disarm()                         # DONE: no change
        await bench.run(3, p_fire=1.0)               # fires in DONE: nothing written
        assert bench.model.written == before
        await bench.readout()
    await bench.finish()


@bench_test(timeout_ns(30 * DEPTH + 2000))
async def disarm_in_post(dut):
    """DISARM in POST: DONE early with the trigger placed and fewer records after it."""
    depth = DEPTH
    bench = await start_bench(dut, "disarm_in_post", 30 * depth + 1000, 60)
    for pre, history, post in ((depth // 2, depth + 1, 1), (depth // 2, depth + 1, depth // 4),
                               (depth // 4, 3, 2), (1, depth, depth - 2)):
        bench.set_cfg(pre_count=pre)
        await bench.arm()
        await bench.run(history)
        await bench.fire()
        await bench.run(post)
        assert bench.model.state == CAP_POST
        await bench.disarm(fire=1)
        written = history + 1 + post
        bench.check_window(min(written, depth), history - max(0, written - depth))
        await bench.run(3, p_fire=1.0)
        await bench.readout()
    # ARM from PRE and from POST re-arms at once.
    bench.set_cfg(pre_count=depth // 4)
    await bench.arm()
    await bench.run(4)
    await bench.arm()
    await bench.run(depth + 2)
    await bench.fire()
    await bench.run(1)
    await bench.arm()
    await bench.run(3)
    await bench.fire()
    await bench.run_until_done()
    bench.check_window(min(depth, 4 + depth - depth // 4), 3, exp_oldest=0)
    await bench.readout()
    await bench.finish()


@bench_test(timeout_ns(30 * DEPTH + 2000))
async def fires_in_post(dut):
    """Fires in POST are marked and written but do not move the window."""
    depth = DEPTH
    bench = await start_bench(dut, "fires_in_post", 30 * depth + 1000, 7)
    for pre in (depth // 2, 1):
        bench.set_cfg(pre_count=pre)
        await bench.arm()
        await bench.run(depth + 2)
        await bench.fire()
        while bench.model.state == CAP_POST:
            await bench.run(1, p_fire=0.4)
        bench.check_window(depth, max(pre, 1) - 1)
        marks = sum(rec.trig for rec in bench.records())
        assert marks >= 2, "bench: no fire in POST"
        await bench.readout()
    await bench.finish()


# ------------------------------------------------------------------------------------------------
# Readout and ARM, timestamp, no loss
# ------------------------------------------------------------------------------------------------
@bench_test(timeout_ns(30 * DEPTH + 2000))
async def arm_after_read(dut):
    """ARM one or two cycles after readout reads: the reads in flight still return the old
    records, and the first capture writes reach the RAM only after them (in the macro build
    the bank pins are checked every cycle)."""
    depth = DEPTH
    bench = await start_bench(dut, "arm_after_read", 30 * depth + 1000, 8)
    for last, gap in ((depth - 1, 1), (0, 2), (depth // 2, 1), (depth // 2 + 1, 2)):
        bench.set_cfg(pre_count=depth // 2)
        await bench.leave_reset_armed()
        if bench.model.state == CAP_DONE:
            await bench.arm()
        await bench.run(depth + 1)
        await bench.fire()
        await bench.run_until_done()
        await bench.readout(indices=[last, 1, 0, depth - 2, last], then_arm=True, arm_gap=gap)
        # Capture runs right after: its first records must not be disturbed by the reads.
        await bench.run(depth // 2)
        await bench.fire()
        await bench.run_until_done()
        await bench.readout()
    await bench.finish()


@bench_test(timeout_ns(12 * DEPTH + 2000))
async def read_data_holds(dut):
    """Read data holds until the next read: through idle cycles and DISARM in DONE, ARM, a
    whole capture that writes every bank, and the DONE after it. The bench compares the last
    read's record with rd_data_o in every cycle without read data."""
    depth = DEPTH
    bench = await start_bench(dut, "read_data_holds", 12 * depth + 1000, 31)
    bench.set_cfg(pre_count=depth // 2)
    await bench.leave_reset_armed()
    await bench.run(depth + 3)
    await bench.fire()
    await bench.run_until_done()
    for index in (depth // 2 + 5, 0):
        await bench.step(Stim(tap=bench.rand_tap(), fire=1, rd=index))
        await bench.run(2)                            # its data cycle
        assert bench.held is not None and bench.held[0] == index, f"{bench.where()}: no read"
        checks = bench.hold_checks
        await bench.run(4, p_fire=0.5)
        await bench.disarm()                          # DONE: no change, no read
        await bench.arm()
        await bench.run(depth + 3)                    # capture writes into every bank
        await bench.fire()
        await bench.run_until_done()
        await bench.run(3)
        assert bench.hold_checks - checks >= depth + 3, \
            f"{bench.where()}: only {bench.hold_checks - checks} hold checks"
    await bench.readout()
    await bench.finish()


@CoverPoint("trace.time.load", vname="where",
            bins=["field_wrap", "word_carry", "time_wrap"])
def sample_time_load(where):
    pass


COVER_GOALS = COVER_GOALS + ("trace.time.load",)


async def capture_at(bench, start_time, pre=None):
    """ARM with the time at `start_time`, P = TRACE_DEPTH, fire at the last of TRACE_DEPTH
    records: each record must carry the low TS_W bits of its own E cycle's time."""
    depth = bench.depth
    bench.set_cfg(pre_count=depth if pre is None else pre)
    await bench.arm()
    bench.load_time(start_time)
    await bench.run(depth - 1)
    fire_time = bench.time
    await bench.fire()
    await bench.run_until_done()
    bench.check_window(depth, depth - 1 if pre is None else max(pre, 1) - 1)
    stamps = [rec.ts for rec in bench.records()]
    first = fire_time - (depth - 1 if pre is None else max(pre, 1) - 1)
    want = [(first + k) & TIME_MASK & TS_MASK for k in range(depth)]
    assert stamps == want, f"{bench.where()}: record times {stamps[:3]}... expected {want[:3]}..."
    await bench.readout()


@bench_test(timeout_ns(16 * DEPTH + 4000))
async def timestamp(dut):
    """Each record carries the low TS_W bits of its E cycle's time (ts_i), which counts from
    0 at reset through ARM, DISARM and DONE (ARM does not restart it). Captures across the
    record field's wrap at 2**TS_W, across a carry into the upper word and across the wrap
    of the 64-bit time to 0 keep the low bits of each cycle's time."""
    depth = DEPTH
    bench = await start_bench(dut, "timestamp", 16 * depth + 3000, 29)
    # The first E cycle after reset is time 0 (the status is checked every cycle) and the
    # count goes on through commands and idle states.
    assert bench.time == 1
    await bench.leave_reset_armed()
    await bench.run(5)
    await bench.disarm()
    await bench.run(7)
    await bench.arm()
    bench.set_cfg(pre_count=depth)
    await bench.run(depth - 1)
    fire_ts = bench.time
    await bench.fire()
    bench.check_window(depth, depth - 1, exp_oldest=0)
    stamps = [rec.ts for rec in bench.records()]
    assert stamps == [(fire_ts - depth + 1 + k) & TS_MASK for k in range(depth)]
    # ARM does not clear the time: the capture's first record is not at 0.
    assert stamps[0] == 1 + 5 + 1 + 7 + 1 + (0 if AUTO_ARM else 1)
    await bench.readout()
    for where, start in (("field_wrap", (1 << TS_W) - depth // 2),
                         ("word_carry", (0x5 << 32) - depth // 3),
                         ("time_wrap", (1 << TIME_W) - depth // 2 - 1)):
        await capture_at(bench, start)
        sample_time_load(where)
    await bench.finish()


@bench_test(timeout_ns(40 * DEPTH + 3000))
async def no_loss(dut):
    """Mode ALL: every evaluated cycle is a record; timestamps of the ring are consecutive."""
    depth = DEPTH
    bench = await start_bench(dut, "no_loss", 40 * depth + 2000, 9)
    for pre in (depth // 2, depth, 1):
        bench.set_cfg(pre_count=pre, mode=CAPMODE_ALL)
        await bench.arm()
        bench.eval_cycles = 0
        await bench.run(3 * depth + 1, p_req=0.1, p_rvalid=0.1)
        await bench.fire()
        while bench.model.state != CAP_DONE:
            await bench.run(1, p_fire=0.1)
        assert bench.model.written == bench.eval_cycles, \
            f"{bench.where()}: {bench.model.written} records of {bench.eval_cycles} cycles"
        stamps = [rec.ts for rec in bench.records()]
        assert all(b == a + 1 for a, b in zip(stamps, stamps[1:])), "ring not gap-free"
        await bench.readout()
    await bench.finish()


# ------------------------------------------------------------------------------------------------
# Reset, AUTO_ARM
# ------------------------------------------------------------------------------------------------
@bench_test(timeout_ns(30 * DEPTH + 2000))
async def auto_arm_reset(dut):
    """Leaving reset: PRE with AUTO_ARM = 1 (the first fault is captured), IDLE with 0."""
    depth = DEPTH
    bench = await start_bench(dut, "auto_arm_reset", 30 * depth + 1000, 4)
    expected = CAP_PRE if AUTO_ARM else CAP_IDLE
    assert bench.status()["state"] == expected, f"state after reset {bench.status()}"
    if AUTO_ARM:
        # Reset configuration: half the ring before the trigger, capture every cycle.
        await bench.run(5)
        await bench.fire(p_fault=1.0)
        await bench.run_until_done()
        # The cycle in which rst_ni rises is the first E cycle: 6 records before the fire.
        bench.check_window(6 + 1 + depth - depth // 2, 6, exp_oldest=0)
        await bench.readout()
    else:
        # IDLE: nothing evaluated, fires and DISARM change nothing, reads see count 0.
        await bench.run(10, p_fire=0.5)
        await bench.disarm()
        await bench.run(3, p_fire=1.0)
        assert bench.model.state == CAP_IDLE and bench.model.valid_count == 0
        assert not bench.done_cycles
        await bench.step(Stim(rd=0))
        await bench.run(2)
        await bench.arm()
        await bench.run(4)
        await bench.fire()
        await bench.run_until_done()
        await bench.readout()
    # Reset again from DONE and from POST: back to the reset state.
    await bench.reset(cycles=2)
    assert bench.status()["state"] == expected
    await bench.leave_reset_armed()
    await bench.run(depth + 3)
    await bench.fire()
    await bench.run(2)
    await bench.reset(cycles=1)
    await bench.run(20)
    await bench.finish()


@bench_test(timeout_ns(30000))
async def reset_in_operation(dut):
    """rst_ni asserted in PRE, POST and DONE and during readout; counts and ts restart."""
    depth = DEPTH
    bench = await start_bench(dut, "reset_in_operation", 29000, 10)
    for phase in ("pre", "post", "done", "readout", "pre", "post", "readout"):
        bench.set_cfg(pre_count=bench.rng.randrange(depth + 1),
                      mode=bench.rng.choice([0, 1, 2]))
        await bench.leave_reset_armed()
        if bench.model.state == CAP_DONE:
            await bench.arm()
        await bench.run(bench.rng.randrange(1, 2 * depth))
        if phase != "pre":
            await bench.fire()
        if phase in ("done", "readout"):
            await bench.run_until_done(limit=100 * depth)
        if phase == "post" and bench.model.state == CAP_POST:
            await bench.run(1)
        if phase == "readout":
            for index in range(min(3, bench.model.valid_count)):
                await bench.step(Stim(rd=index))
        await bench.reset(cycles=bench.rng.randrange(1, 4), stim_fn=bench.garbage_stim)
        # Only the cycle in which rst_ni rose can have been written since.
        assert bench.model.written <= (1 if AUTO_ARM else 0)
        await bench.run(5)
    await bench.finish()


async def random_run(bench, cycles):
    """Random ARM/DISARM/fire/configuration with full or partial readouts in DONE."""
    rng = bench.rng
    depth = bench.depth
    while bench.cycle < cycles:
        state = bench.model.state
        if rng.random() < 0.0015:
            await bench.reset(cycles=rng.randrange(1, 3))
            continue
        if rng.random() < 0.03:
            pre = rng.choice([0, 1, depth // 2, depth, rng.randrange(depth + 1)])
            bench.set_cfg(pre_count=pre, mode=rng.choice([0, 0, 1, 2]))
        if state in (CAP_IDLE, CAP_DONE):
            roll = rng.random()
            if state == CAP_DONE and roll < 0.5 and bench.model.valid_count:
                count = bench.model.valid_count
                if rng.random() < 0.5:
                    indices = list(range(count))
                else:
                    indices = [rng.randrange(count) for _ in range(rng.randrange(1, 6))]
                await bench.readout(indices=indices, then_arm=rng.random() < 0.5,
                                    arm_gap=rng.choice([1, 2]))
            elif roll < 0.8:
                await bench.arm()
            else:
                await bench.run(rng.randrange(1, 4), p_fire=0.3)
        else:
            roll = rng.random()
            if roll < 0.003:
                await bench.disarm(fire=rng.getrandbits(1))
            elif roll < 0.005:
                await bench.arm(fire=rng.getrandbits(1))
            else:
                p_fire = rng.choice([0.0, 0.002, 0.02, 0.2])
                await bench.run(rng.randrange(1, 8), p_fire=p_fire,
                                p_req=rng.random(), p_rvalid=rng.random() * 0.5)


@bench_test(timeout_ns(30000))
async def random_long_a(dut):
    """Random long run, seed A."""
    bench = await start_bench(dut, "random_long_a", 30000, 101)
    await random_run(bench, 25000)
    await bench.finish()
    dut._log.info("random_long_a: %d reads checked", bench.reads_checked)


@bench_test(timeout_ns(30000))
async def random_long_b(dut):
    """Random long run, seed B."""
    bench = await start_bench(dut, "random_long_b", 30000, 202)
    await random_run(bench, 25000)
    await bench.finish()
    dut._log.info("random_long_b: %d reads checked", bench.reads_checked)


@bench_test(timeout_ns(200))
async def watchdog_fires(dut):
    """The cycle watchdog itself: a run past its budget must fail."""
    bench = TraceBench(dut, "watchdog_fires", 10, 0)
    try:
        await bench.start()
        await bench.run(50)
    except WatchdogError:
        return
    raise AssertionError("the cycle watchdog did not stop an over-budget run")


@bench_test()
async def coverage_closure(dut):
    """Last of the whole list in one run: every capture cover point was hit."""
    coverage_db.report_coverage(dut._log.info, bins=True)
    out = os.environ.get("SP_TB_COVERAGE_FILE")
    if out:
        coverage_db.export_to_yaml(out)
    missing = []
    for name in COVER_GOALS:
        item = coverage_db[name]
        if item.coverage < item.size:
            missing.append(f"{name}: {item.coverage}/{item.size} "
                           f"{[b for b, hits in item.detailed_coverage.items() if not hits]}")
    assert not missing, "cover points not hit: " + "; ".join(missing)
