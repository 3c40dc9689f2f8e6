"""Top-level bench of ddr3_timing_checker: DFI driver, register-port driver, monitor,
scoreboard against the whole-checker model, trig_o latency and cover points."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge
from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

from ddr3_model.decode import Slot, pack_slots
from ddr3_model.defs import CMD_NAMES, NUM_FAULTS
from ddr3_model.layout import pack, unpack
from ddr3_model.scenarios import (COVER_BURST, COVER_REFRESH, burst_cover_bins,
                                  refresh_cover_bins)
from ddr3_model.top import Access, CheckerModel

REQ_LAYOUT = [("req", 1), ("we", 1), ("addr", 16), ("wdata", 32), ("id", 4)]
RSP_LAYOUT = [("rvalid", 1), ("rdata", 32), ("id", 4), ("err", 1)]
TRIG_LATENCY_MAX = 3  # DFI cycles from the violating command's cycle to trig_o


class Mismatch(AssertionError):
    pass


# Cover points: every rule, every slot of a violation, every command in every slot, and the
# slot pairs (earlier event, checked command) of the directed cases.
@CoverPoint("top.rule", xf=lambda code, slot, phases: code, bins=list(range(NUM_FAULTS)))
@CoverPoint("top.rule_slot", xf=lambda code, slot, phases: (code, slot),
            bins=[(c, s) for c in range(NUM_FAULTS) for s in range(4)])
def sample_violation(code, slot, phases):
    pass


@CoverPoint("top.command", xf=lambda cmd, slot: cmd, bins=list(range(1, len(CMD_NAMES))))
@CoverPoint("top.command_slot", xf=lambda cmd, slot: slot, bins=list(range(4)))
@CoverCross("top.command_x_slot", items=["top.command", "top.command_slot"])
def sample_command(cmd, slot):
    pass


TIMING_CODES = list(range(5, NUM_FAULTS))


@CoverPoint("top.rule_pair", xf=lambda code, q, p: (code, q, p),
            bins=[(c, q, p) for c in TIMING_CODES for q in range(4) for p in range(4)])
def sample_slot_pair(code, q, p):
    pass


# Cover points of the burst-term and refresh-arming cases: each case names its bin (rule,
# burst mode, where the pair sits, short or at; arming event, reset, outcome).
@CoverPoint(COVER_BURST, xf=lambda bin_: bin_, bins=burst_cover_bins(4, 2))
def sample_burst_term(bin_):
    pass


@CoverPoint(COVER_REFRESH, xf=lambda bin_: bin_, bins=refresh_cover_bins(2))
def sample_refresh_arm(bin_):
    pass


CASE_COVER = {COVER_BURST: sample_burst_term, COVER_REFRESH: sample_refresh_arm}


class TopEnv:
    """One DFI cycle per clock. A traffic source gives each cycle's slots; register accesses
    queue up and go one per cycle; every output is compared with the model every cycle."""

    def __init__(self, dut, watchdog_cycles: int = 400_000):
        self.dut = dut
        self.phases = int(dut.PHASES.value)
        self.ranks = int(dut.RANKS.value)
        self.row_w = int(dut.ROW_W.value)
        self.depth = int(dut.HIST_DEPTH.value)
        self.model = CheckerModel(self.phases, self.ranks, self.row_w, self.depth)
        self.watchdog_cycles = watchdog_cycles
        self.total_cycles = 0
        self.errors = []
        self.source = None
        self.queue = []  # accesses waiting to be presented
        self.in_s1 = None  # access handshaken in the previous cycle
        self.expect_out = (0, 0, 0)
        self.fault_cycles = []  # pins cycles with an enabled fault, awaiting trig_o
        self.latencies = []
        self.read_results = {}  # tag -> (rdata, err) from the design
        self.pending_reads = []  # (response cycle, tag)
        self.tag = 0
        self.all_ranks = (1 << self.ranks) - 1
        self.idle_cke = 0
        self.trig_in = 0

    # ---------------------------------------------------------------------------------------
    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk_i, 2, unit="ns").start())
        await self._hold_reset(3)

    async def _hold_reset(self, cycles: int):
        dut = self.dut
        dut.rst_ni.value = 0
        self._drive(self._idle_slots(), 1, 0, None)
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.model.reset()
        self.in_s1 = None
        self.expect_out = (0, 0, 0)
        self.fault_cycles = []
        self.pending_reads = []

    async def reset_in_operation(self):
        """rst_ni low for one cycle, while the DFI traffic goes on (its cycle is not seen)."""
        self.queue = []
        await FallingEdge(self.dut.clk_i)
        if self.source is not None:
            slots, reset_n, _ = self.source()
            self._drive(slots, reset_n, 0, None)
        self.dut.rst_ni.value = 0
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.model.reset()
        self.in_s1 = None
        self.expect_out = (0, 0, 0)
        self.fault_cycles = []
        self.pending_reads = []

    def _idle_slots(self):
        return [Slot(cke=self.idle_cke, cs_n=self.all_ranks)] * self.phases

    def _drive(self, slots, reset_n, trig_i, request):
        dut = self.dut
        dut.dfi_slot_i.value = pack_slots(slots, self.ranks, self.row_w)
        dut.dfi_reset_n_i.value = reset_n
        dut.trig_i.value = trig_i
        if request is None:
            dut.slv_req_i.value = 0
        else:
            dut.slv_req_i.value = pack(REQ_LAYOUT, {"req": 1, "we": int(request.write),
                                                    "addr": request.addr,
                                                    "wdata": request.wdata, "id": request.id})

    # ---------------------------------------------------------------------------------------
    async def cycle(self, slots=None, reset_n=1, trig_i=0):
        """One cycle: compare what the design shows now, drive this cycle's pins."""
        if self.total_cycles > self.watchdog_cycles:
            raise Mismatch("cycle watchdog: the bench ran past its cycle budget")
        self.total_cycles += 1
        dut = self.dut
        model = self.model
        if slots is None:
            if self.source is not None:
                slots, reset_n, trig_i = self.source()
            else:
                slots = self._idle_slots()
        cycle = model.cycle
        self._compare(cycle)
        gnt = int(dut.slv_gnt_o.value)
        want_gnt = int(cycle >= 1)
        if gnt != want_gnt:
            self._error(f"cycle {cycle}: slv_gnt_o {gnt} expected {want_gnt}")
        request = None
        if self.queue and gnt:
            request = self.queue.pop(0)
        self._drive(slots, reset_n, trig_i, request)
        responses_before = len(model.responses)
        self.expect_out = model.step(slots, reset_n, trig_i, self.in_s1)
        if len(model.responses) > responses_before and self.in_s1 is not None:
            self.pending_reads.append((model.responses[-1].cycle, self.in_s1.tag,
                                       model.responses[-1]))
        self.in_s1 = request
        e_item = model.last_e
        if e_item is not None:
            decoded, enabled, viol, _ = e_item
            for slot, dec in enumerate(decoded):
                if dec.valid:
                    sample_command(dec.cmd, slot)
            if enabled:
                sample_violation(viol.code, viol.slot, self.phases)
                self.fault_cycles.append(cycle - 2)
        await FallingEdge(dut.clk_i)

    def _compare(self, cycle: int):
        dut = self.dut
        got = (int(dut.trig_o.value), int(dut.fault_o.value), int(dut.irq_o.value))
        if got != self.expect_out:
            self._error(f"cycle {cycle}: trig_o/fault_o/irq_o {got} expected {self.expect_out}")
        if got[0]:
            while self.fault_cycles and self.fault_cycles[0] <= cycle:
                self.latencies.append(cycle - self.fault_cycles.pop(0))
        while self.fault_cycles and cycle - self.fault_cycles[0] > TRIG_LATENCY_MAX:
            self._error(f"cycle {cycle}: no trig_o within {TRIG_LATENCY_MAX} cycles of the "
                        f"violation in cycle {self.fault_cycles.pop(0)}")
        rsp = unpack(RSP_LAYOUT, int(dut.slv_rsp_o.value))
        want = None
        if self.pending_reads and self.pending_reads[0][0] == cycle:
            _, tag, want = self.pending_reads.pop(0)
            self.read_results[tag] = (rsp["rdata"], rsp["err"])
        if want is None:
            if rsp != {"rvalid": 0, "rdata": 0, "id": 0, "err": 0}:
                self._error(f"cycle {cycle}: unexpected response {rsp}")
        else:
            expect = {"rvalid": 1, "rdata": want.rdata, "id": want.id, "err": want.err}
            if rsp != expect:
                self._error(f"cycle {cycle}: response {rsp} expected {expect}")

    def _error(self, message: str):
        if len(self.errors) < 20:
            self.dut._log.error(message)
        self.errors.append(message)

    def check(self, what: str):
        if self.errors:
            raise Mismatch(f"{what}: {len(self.errors)} mismatches, first: {self.errors[0]}")
        late = [lat for lat in self.latencies if lat > TRIG_LATENCY_MAX]
        if late:
            raise Mismatch(f"{what}: trig_o latencies above {TRIG_LATENCY_MAX}: {late[:5]}")

    # ---------------------------------------------------------------------------------------
    def _queue(self, write: bool, addr: int, wdata: int = 0) -> int:
        self.tag += 1
        access = Access(write, addr, wdata, self.tag & 0xF)
        access.tag = self.tag
        self.queue.append(access)
        return self.tag

    async def write(self, addr: int, wdata: int):
        self._queue(True, addr, wdata)
        while self.queue:
            await self.cycle()
        await self.cycle()

    async def read(self, addr: int):
        """Read a register; returns the design's (rdata, err), already compared."""
        tag = self._queue(False, addr)
        while tag not in self.read_results:
            await self.cycle()
        return self.read_results.pop(tag)

    async def idle(self, cycles: int):
        for _ in range(cycles):
            await self.cycle()


def export_coverage(path: str):
    coverage_db.export_to_yaml(path)
