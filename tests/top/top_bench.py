"""Top bench of survey-probe: clocking, pins, the whole-block model in lockstep, scoreboard.

One coroutine drives everything: each falling edge samples the outputs of the cycle, checks
them against the model, lets the agents choose the pins of the cycle, drives them and steps
the model. Tests run the bench cycle by cycle through run() and run_until().
"""

import json
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from sp_model import defs
from sp_model.config import Config, cfg_read, mapped_offsets
from sp_model.defs import (ADDR_W, DATA_W, ID_W, RECORD_WORDS, TRACE_DEPTH, PortCycle, mask,
                           unpack_record)
from sp_model.top import SurveyProbeModel
from top_agents import MonAgent, SlaveMaster, SlaveOp

CLK_NS = 2
TRACE_BASE = defs.trace_base()


class WatchdogError(AssertionError):
    pass


class MismatchError(AssertionError):
    pass


REQ_POS = 1 + ADDR_W + DATA_W + ID_W
WE_POS = ADDR_W + DATA_W + ID_W


def pack_req(req, we, addr, wdata, ident):
    """mon_req_t and slv_req_t: req, we, addr, wdata, id (first field most significant)."""
    return ((req & 1) << REQ_POS) | ((we & 1) << WE_POS) | \
        ((addr & mask(ADDR_W)) << (DATA_W + ID_W)) | ((wdata & mask(DATA_W)) << ID_W) | \
        (ident & mask(ID_W))


def pack_mon_rsp(rvalid, rdata, ident):
    return ((rvalid & 1) << (DATA_W + ID_W)) | ((rdata & mask(DATA_W)) << ID_W) | \
        (ident & mask(ID_W))


def unpack_slv_rsp(word):
    """slv_rsp_t: rvalid, rdata, id, err (first declared field most significant)."""
    err = word & 1
    ident = (word >> 1) & mask(ID_W)
    rdata = (word >> (1 + ID_W)) & mask(DATA_W)
    rvalid = (word >> (1 + ID_W + DATA_W)) & 1
    return rvalid, rdata, ident, err


OUT_NAMES = ("trig_o", "fault_o", "irq_o", "slv_gnt_o", "slv_rsp_o.rvalid", "slv_rsp_o.rdata",
             "slv_rsp_o.id", "slv_rsp_o.err")


class TopBench:
    """The top bench: pins, agents, model, scoreboard and the measurement logs."""

    def __init__(self, dut, name, seed, budget, auto_arm=1, trace_depth=TRACE_DEPTH):
        self.dut = dut
        self.name = name
        self.budget = budget
        self.rng = random.Random(seed)
        self.auto_arm = auto_arm
        # The build's TRACE_DEPTH: the ring size and the trace window the bench reads.
        self.trace_depth = trace_depth
        self.trace_base = defs.trace_base(trace_depth)
        self.model = SurveyProbeModel(trace_depth=trace_depth, auto_arm=auto_arm)
        self.mon = MonAgent(random.Random(seed + 1))
        self.master = SlaveMaster(random.Random(seed + 2))
        self.cycle = 0
        self.rst_n = 0
        self.release_cycle = None      # first cycle with rst_ni high at its closing edge
        # The bench's own account of the time base (doc: time base): 0 in the release cycle,
        # one per cycle, and a value loaded by each REG_TIME_LOAD_HI write the bench makes.
        # Anchors (first cycle, time of that cycle), oldest first; empty in reset.
        self.time_anchors = []
        self.time_load_lo = 0
        self.compare = False
        self.checks = 0
        self.pins = {}                 # cycle -> PortCycle, since the last clear_logs()
        self.trig_pulses = []          # cycles with trig_o high
        self.out_log = deque(maxlen=256)   # (cycle, outputs sampled in that cycle)
        self.model_logs = deque(maxlen=4096)   # (cycle, CycleLog)
        self.arm_cycles = []
        self.commit_latencies = []
        self.fire_latencies = []
        self.captures_checked = 0
        # E cycles evaluated (eval high, per the model) since the last ARM or reset release,
        # and the last of them: the no-loss check of capture mode 0 needs both.
        self.eval_count = 0
        self.last_eval_cycle = None
        # Target figures, accumulated over the test and written by write_figures().
        self.figures = dict(capture_cycles=0, captured=0, lost=0, captures_mode0=0,
                            fires=0, max_fire_latency=None, commits=0,
                            max_commit_latency=None)
        self.hooks = []
        self._fe = FallingEdge(dut.clk_i)
        self.h_mon_req = dut.mon_req_i
        self.h_mon_gnt = dut.mon_gnt_i
        self.h_mon_rsp = dut.mon_rsp_i
        self.h_trig_i = dut.trig_i
        self.h_slv_req = dut.slv_req_i
        self.h_rst = dut.rst_ni
        self.h_trig_o = dut.trig_o
        self.h_fault_o = dut.fault_o
        self.h_irq_o = dut.irq_o
        self.h_gnt_o = dut.slv_gnt_o
        self.h_rsp_o = dut.slv_rsp_o
        self.mon.gnt_limit = defs.MAX_GNT_LAT

    # ------------------------------------------------------------------ start and reset
    async def start(self, reset_cycles=3):
        """Random initial state, then reset. rst_ni is low from time 0, so that no clock edge
        is ever seen with the flops in their random state and reset released; the first
        rising edge with rst_ni low resets the control flops."""
        dut = self.dut
        # Immediate writes: a deferred write at time 0 lets the simulator evaluate one edge
        # with the random initial clk_i and rst_ni (high) first.
        dut.clk_i.value = Immediate(0)
        dut.rst_ni.value = Immediate(0)
        self._drive(PortCycle(), (0, 0, 0, 0, 0))
        await Timer(CLK_NS / 2, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, CLK_NS, unit="ns").start(start_high=False))
        await RisingEdge(dut.clk_i)
        self.rst_n = 0
        await self.reset(reset_cycles)
        self.compare = True

    async def reset(self, cycles=3):
        """Assert rst_ni for `cycles` cycles (asynchronously, mid-cycle), then release."""
        self.rst_n = 0
        await self.run(cycles)
        self.rst_n = 1
        await self.run(1)

    # ------------------------------------------------------------------ pins
    def _drive(self, port, slv):
        self.h_mon_req.value = pack_req(port.req, port.we, port.addr, port.wdata, port.id)
        self.h_mon_gnt.value = port.gnt & 1
        self.h_mon_rsp.value = pack_mon_rsp(port.rvalid, port.rdata, port.rsp_id)
        self.h_trig_i.value = port.trig_in & 1
        self.h_slv_req.value = pack_req(*slv)

    def _sample(self):
        rsp = unpack_slv_rsp(int(self.h_rsp_o.value))
        return (int(self.h_trig_o.value), int(self.h_fault_o.value), int(self.h_irq_o.value),
                int(self.h_gnt_o.value)) + rsp

    def output_at(self, cycle, index):
        """Output `index` (see OUT_NAMES) as sampled in `cycle` (within the last 256)."""
        for seen, got in self.out_log:
            if seen == cycle:
                return got[index]
        self.fail(f"no output sample kept for cycle {cycle}")

    def time_of(self, cycle):
        """The 64-bit time of `cycle`, from the bench's own account of the time base."""
        for start, value in reversed(self.time_anchors):
            if start <= cycle:
                return (value + cycle - start) & defs.TIME_MASK
        self.fail(f"no time known for cycle {cycle} (before the reset release)")

    def ts_of_port_cycle(self, port_cycle):
        """64-bit time of the E cycle that evaluates port cycle `port_cycle`."""
        return self.time_of(port_cycle + 1)

    def _note_time_write(self, cycle, slv):
        """A slave write accepted in `cycle` (S1 in cycle+1) to the time-load registers: the
        low word is held from the end of S1, a high-word write loads the time of cycle+2."""
        _, we, addr, wdata, _ = slv
        if not we:
            return
        if addr == defs.REG_TIME_LOAD_LO:
            self.time_load_lo = wdata & defs.WORD_MASK
        elif addr == defs.REG_TIME_LOAD_HI:
            value = ((wdata & defs.WORD_MASK) << 32) | self.time_load_lo
            self.time_anchors.append((cycle + 2, value))

    def fail(self, message):
        raise MismatchError(f"{self.name}: cycle {self.cycle}: {message}")

    def describe_state(self):
        model = self.model
        return (f"model: capture {defs.CAP_NAMES[model.trace.state]}, seq stage "
                f"{model.seq.stage} count {model.seq.count}, commit state "
                f"{model.shadow.state}, sticky {model.bank.sticky:#x}, time "
                f"{model.timebase.time:#x}")

    def _tick(self):
        cycle = self.cycle
        got = self._sample()
        expected = self.model.outputs().as_tuple()
        if self.compare:
            self.checks += 1
            if got != expected:
                diffs = [f"{n}: expected {e:#x} got {g:#x}"
                         for n, e, g in zip(OUT_NAMES, expected, got) if e != g]
                self.fail("outputs differ from the model: " + "; ".join(diffs) + "; "
                          + self.describe_state())
        if got[0]:
            self.trig_pulses.append(cycle)
        self.out_log.append((cycle, got))
        self.master.observe(cycle, got[4], got[5], got[6], got[7])
        if self.master.errors:
            self.fail("slave master: " + "; ".join(self.master.errors))
        # Pins of this cycle.
        rst_n = self.rst_n
        self.mon.gnt_limit = min(self.model.shadow.active.gnt_limit,
                                 self.model.shadow.staged.gnt_limit) or 1
        port = self.mon.drive(cycle)
        slv = self.master.drive(cycle, got[3] if rst_n else 0)
        if rst_n and got[3] and slv[0]:
            self._note_time_write(cycle, slv)
        self.h_rst.value = rst_n
        self._drive(port, slv)
        self.pins[cycle] = port
        if rst_n:
            log = self.model.step(port, slv)
            self.model_logs.append((cycle, log))
            if log.slave_kind == "cmd_%d" % defs.CMD_ARM:
                self.arm_cycles.append(cycle)
                self.eval_count = 0
                self.last_eval_cycle = None
            if self.release_cycle is None:
                self.release_cycle = cycle
                self.time_anchors = [(cycle, 0)]
                if self.auto_arm:
                    self.arm_cycles.append(cycle - 1)
            if log.eval_:
                self.eval_count += 1
                self.last_eval_cycle = cycle
        else:
            self.model.hold_reset(port)
            self.master.drop_inflight()
            self.release_cycle = None
            self.time_anchors = []
            self.time_load_lo = 0
            self.eval_count = 0
            self.last_eval_cycle = None
        for hook in self.hooks:
            hook(cycle)
        self.cycle = cycle + 1
        if self.cycle > self.budget:
            raise WatchdogError(f"{self.name}: cycle budget {self.budget} exceeded at cycle "
                                f"{self.cycle}")

    async def run(self, cycles):
        for _ in range(cycles):
            await self._fe
            self._tick()

    async def fast_forward(self, cycles, port, slv):
        """Hold the same pins for `cycles` cycles with no bench code in the simulator's cycles:
        the model skips the same cycles (SurveyProbeModel.skip_quiet: the watched port idle,
        capture stopped, the same erroneous slave write every cycle), and the outputs are
        compared before and after the stretch. For counts that saturate only after 65535
        events."""
        if not self.master.idle() or self.mon.busy() or self.mon.enabled or \
                self.mon.outstanding or self.mon.cur is not None or not self.rst_n:
            self.fail("fast_forward needs an idle bench")
        await self._fe
        first = self.cycle
        got = self._sample()
        if got != self.model.outputs().as_tuple() or not got[3]:
            self.fail(f"outputs before the fast-forward differ from the model or the grant is "
                      f"low: {got}")
        self._drive(port, slv)
        self.model.skip_quiet(cycles, port, slv)
        await Timer((cycles - 0.5) * CLK_NS, unit="ns")
        await self._fe
        self.cycle = first + cycles
        self._tick()

    async def run_until(self, predicate, limit, what):
        for _ in range(limit):
            if predicate():
                return
            await self._fe
            self._tick()
        if not predicate():
            self.fail(f"{what} not reached within {limit} cycles; " + self.describe_state())

    # ------------------------------------------------------------------ slave accesses
    def post_read(self, addr):
        return self.master.post(SlaveOp(0, addr))

    def post_write(self, addr, data):
        return self.master.post(SlaveOp(1, addr, data))

    async def read(self, addr):
        op = self.post_read(addr)
        await self.run_until(lambda: op.done, 64 + 2 * len(self.master.queue),
                             f"read of {addr:#x}")
        return op

    async def read_value(self, addr):
        op = await self.read(addr)
        if op.err:
            self.fail(f"read of {addr:#x} returned an error response")
        return op.rdata

    async def read_many(self, addrs):
        ops = [self.post_read(a) for a in addrs]
        await self.run_until(lambda: ops[-1].done, len(ops) + 64, "burst read")
        return ops

    async def write(self, addr, data):
        op = self.post_write(addr, data)
        await self.run_until(lambda: op.done, 64 + len(self.master.queue),
                             f"write of {addr:#x}")
        return op

    async def command(self, code):
        """Write a command; returns the op (its S1 cycle is the command cycle)."""
        return await self.write(defs.REG_COMMAND, code)

    async def settle(self, cycles=2):
        """Let posted writes act (S1) and reads return."""
        await self.run_until(self.master.idle, 256, "slave idle")
        await self.run(cycles)

    async def write_staged(self, cfg):
        """Write every staged word that differs from the staged copy (the model's view of
        what the block holds: stimulus only, the readback checks it)."""
        last = None
        for off in mapped_offsets():
            _, new = cfg_read(cfg, off)
            _, old = cfg_read(self.model.shadow.staged, off)
            if new != old:
                last = self.post_write(defs.REG_CFG_STAGED_BASE + off, new)
        if last is not None:
            await self.run_until(lambda: last.done, 256, "staged writes")
        await self.run(1)

    async def commit(self, cfg):
        """Stage `cfg` and COMMIT; returns the COMMIT write op."""
        await self.write_staged(cfg)
        op = await self.command(defs.CMD_COMMIT)
        return op

    async def arm(self):
        op = await self.command(defs.CMD_ARM)
        await self.run(1)
        return op

    # ------------------------------------------------------------------ readout
    async def readout(self):
        """Read the capture status and every valid record; returns (status dict, records)."""
        await self.settle()
        names = ("capture", "valid", "oldest", "trig", "wptr")
        regs = [defs.REG_CAPTURE, defs.REG_TRACE_VALID, defs.REG_TRACE_OLDEST,
                defs.REG_TRACE_TRIG, defs.REG_TRACE_WPTR]
        ops = await self.read_many(regs)
        for op in ops:
            if op.err:
                self.fail(f"status read of {op.addr:#x} returned an error")
        status = dict(zip(names, (op.rdata for op in ops)))
        valid = status["valid"]
        addrs = [self.trace_base + r * RECORD_WORDS + w for r in range(valid)
                 for w in range(RECORD_WORDS)]
        records = []
        if addrs:
            ops = await self.read_many(addrs)
            for r in range(valid):
                word = 0
                for w in range(RECORD_WORDS):
                    op = ops[r * RECORD_WORDS + w]
                    if op.err:
                        self.fail(f"trace read of record {r} word {w} returned an error")
                    word |= op.rdata << (DATA_W * w)
                records.append(word)
        # Bit-exact against the model's ring (the responses were also checked every cycle).
        for r, word in enumerate(records):
            ring = self.model.trace.read(r)
            if ring != word:
                self.fail(f"record {r}: read {word:#034x}, model ring {ring:#034x}")
        return status, records

    def port_cycle_of(self, ts):
        """The port cycle whose values a record with timestamp `ts` (the low TS_W bits of its
        E cycle's time) holds: the cycle of that time in the newest stretch of the bench's
        time account that has one up to now (captures never run 2**TS_W cycles)."""
        end = self.cycle + 1
        for start, value in reversed(self.time_anchors):
            ecyc = start + ((ts - value) & defs.TS_MASK)
            if ecyc < end:
                return ecyc - 1
            end = start
        self.fail(f"record timestamp {ts:#x} matches no cycle of the time account")

    def check_capture(self, status, records, mode0=False, expect_done=True, since=None):
        """Independent checks of one readout against the bench's own pin log and trig_o log:
        port fields equal the pins of their port cycle; in mode 0 the records are every
        cycle with none lost; every trig_o pulse since ARM has its record, with the trigger
        mark, in the ring, the pulse no more than 2 cycles after its port cycle."""
        if expect_done and status["capture"] & 3 != defs.CAP_DONE:
            self.fail(f"capture state {status['capture'] & 3}, expected DONE")
        if len(records) != status["valid"]:
            self.fail("record count differs from the valid count")
        arm = since if since is not None else self.arm_cycles[-1]
        recs = [unpack_record(word) for word in records]
        for r, rec in enumerate(recs):
            pcyc = self.port_cycle_of(rec.ts)
            port = self.pins.get(pcyc)
            if port is None:
                self.fail(f"record {r} ts {rec.ts}: port cycle {pcyc} not in the pin log")
            for fld, pin in (("req", port.req), ("we", port.we), ("gnt", port.gnt),
                             ("rvalid", port.rvalid), ("addr", port.addr),
                             ("wdata", port.wdata), ("id", port.id), ("rdata", port.rdata),
                             ("rsp_id", port.rsp_id)):
                if getattr(rec, fld) != pin:
                    self.fail(f"record {r} (ts {rec.ts}, port cycle {pcyc}): {fld} "
                              f"{getattr(rec, fld):#x}, the pins held {pin:#x}")
            if pcyc < arm:
                self.fail(f"record {r} holds port cycle {pcyc}, before the ARM cycle {arm}")
        if mode0:
            # Every evaluated cycle is written: the ring holds the last min(n, TRACE_DEPTH)
            # of the n E cycles evaluated since ARM, contiguous, the newest being the last.
            expected = min(self.eval_count, self.trace_depth)
            contiguous = 0
            if recs and self.last_eval_cycle is not None and \
                    self.port_cycle_of(recs[-1].ts) == self.last_eval_cycle - 1:
                contiguous = 1
                for r in range(len(recs) - 1, 0, -1):
                    if recs[r].ts != (recs[r - 1].ts + 1) & defs.TS_MASK:
                        break
                    contiguous += 1
            self.figures["capture_cycles"] += expected
            self.figures["captured"] += min(contiguous, expected)
            self.figures["lost"] += expected - min(contiguous, expected)
            self.figures["captures_mode0"] += 1
            if len(recs) != expected or contiguous != expected:
                self.fail(f"capture mode 0: {self.eval_count} cycles evaluated since ARM, "
                          f"{expected} expected in the ring, {len(recs)} read, the newest "
                          f"{contiguous} of them contiguous up to the last evaluated cycle "
                          f"{self.last_eval_cycle}: {expected - min(contiguous, expected)} "
                          "cycles lost")
        marked = [self.port_cycle_of(rec.ts) for rec in recs if rec.trig]
        pulses = [c for c in self.trig_pulses if c > arm + 1]
        if len(marked) != len(pulses):
            self.fail(f"{len(pulses)} trig_o pulses since ARM (cycles {pulses[:8]}...), "
                      f"{len(marked)} records with the trigger mark (port cycles "
                      f"{marked[:8]}...)")
        for pulse, pcyc in zip(pulses, marked):
            latency = pulse - pcyc
            self.fire_latencies.append(latency)
            self._note_max("fires", "max_fire_latency", latency)
            if not 0 < latency <= 2:
                self.fail(f"trig_o in cycle {pulse} for the event of port cycle {pcyc}: "
                          f"{latency} cycles, the target is within 2")
        self.captures_checked += 1
        return recs

    def _note_max(self, count_key, max_key, value):
        self.figures[count_key] += 1
        if self.figures[max_key] is None or value > self.figures[max_key]:
            self.figures[max_key] = value

    def write_figures(self):
        """Write the target figures for the pytest entry, which prints them (the file name
        comes from SP_TOP_FIGURES; without it the figures are only logged)."""
        self.dut._log.info("target figures: %s", self.figures)
        path = os.environ.get("SP_TOP_FIGURES")
        if path:
            with open(path, "w") as handle:
                json.dump(self.figures, handle)

    def clear_logs(self):
        """Forget the pin and trig_o logs before cycle now-8 (long runs)."""
        keep = self.cycle - 8
        self.pins = {c: p for c, p in self.pins.items() if c >= keep}
        self.trig_pulses = [c for c in self.trig_pulses if c >= keep]

    # ------------------------------------------------------------------ commit latency
    def stage0_cycle_after(self, command_cycle):
        """The sequencer's next stage-0 cycle after a COMMIT acting in `command_cycle`: the
        first later cycle that starts idle (from the model, which runs in lockstep)."""
        for cycle, log in self.model_logs:
            if cycle > command_cycle and log.idle_before:
                return cycle
        return None

    async def measure_commit(self, cfg, limit=600):
        """COMMIT `cfg` and poll an active-copy word that the commit changes, one read per
        cycle: the first read whose S1 cycle sees the new value is the first cycle under the
        new configuration. Returns (latency, command cycle, first new cycle) or None when
        the commit is rejected."""
        old = self.model.shadow.active.copy()
        diff = None
        for off in mapped_offsets():
            if cfg_read(cfg, off)[1] != cfg_read(old, off)[1]:
                diff = off
                break
        if diff is None:
            self.fail("measure_commit needs a configuration that differs from the active one")
        new_value = cfg_read(cfg, diff)[1]
        old_value = cfg_read(old, diff)[1]
        op = await self.commit(cfg)
        command_cycle = op.s1
        polls = deque()
        first_new = None
        previous_s1 = None
        for _ in range(limit):
            # One poll per cycle, back to back: the queue never runs dry.
            if first_new is None and len(self.master.queue) < 2:
                polls.append(self.post_read(defs.REG_CFG_ACTIVE_BASE + diff))
            await self.run(1)
            while polls and polls[0].done:
                poll = polls.popleft()
                if previous_s1 is None and poll.s1 > command_cycle + 1:
                    self.fail("active-copy polling started late")
                if previous_s1 is not None and poll.s1 != previous_s1 + 1:
                    self.fail("active-copy polls are not back to back")
                previous_s1 = poll.s1
                if poll.err:
                    self.fail(f"active-copy read {diff:#x} returned an error")
                if first_new is None and poll.rdata == new_value:
                    first_new = poll.s1
                elif first_new is None and poll.rdata != old_value:
                    self.fail(f"active word {diff:#x} read {poll.rdata:#x}: neither old "
                              f"{old_value:#x} nor new {new_value:#x}")
            if first_new is not None and not polls:
                break
            if first_new is None and self.model.shadow.state == defs.COMMIT_REJECTED:
                await self.settle()
                return None
        if first_new is None:
            self.fail(f"commit in cycle {command_cycle} did not apply within {limit} cycles")
        stage0 = self.stage0_cycle_after(command_cycle)
        if stage0 is None:
            self.fail("no stage-0 cycle found after the commit")
        latency = first_new - stage0
        self.commit_latencies.append(latency)
        self._note_max("commits", "max_commit_latency", latency)
        if not 0 <= latency <= 1:
            self.fail(f"commit acting in cycle {command_cycle}: sequencer's next stage-0 "
                      f"cycle {stage0}, first cycle under the new configuration "
                      f"{first_new}: {latency} cycles, the target is within 1 (and not "
                      "before)")
        return latency, command_cycle, first_new
