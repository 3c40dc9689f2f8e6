"""Top-level bench of axi4_checker: AXI4 pin driver, register-port driver, monitor and
scoreboard against the whole-block model, trig_o latency, watchdog and cover points."""

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, Timer
from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

from axi4_model import defs as D
from axi4_model.block import Access, Block
from axi4_model.checker import idle_pins

REQ_LAYOUT = [("req", 1), ("we", 1), ("addr", 16), ("wdata", 32), ("id", 4)]
RSP_LAYOUT = [("rvalid", 1), ("rdata", 32), ("id", 4), ("err", 1)]
TRIG_LATENCY_MAX = 2  # cycles from the violating handshake's cycle to trig_o
STALL_BINS = ["none", "one", "short", "long"]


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


def layouts(p: D.Params) -> dict:
    uw = max(p.USER_W, 1)
    ax = [("id", p.ID_W), ("addr", p.ADDR_W), ("len", 8), ("size", 3), ("burst", 2),
          ("lock", 1), ("cache", 4), ("prot", 3), ("qos", 4), ("region", 4), ("user", uw)]
    return {"aw": ax, "ar": ax,
            "w": [("data", p.DATA_W), ("strb", p.DATA_W // 8), ("last", 1), ("user", uw)],
            "b": [("id", p.ID_W), ("resp", 2), ("user", uw)],
            "r": [("id", p.ID_W), ("data", p.DATA_W), ("resp", 2), ("last", 1), ("user", uw)]}


# -- cover points ---------------------------------------------------------------------------------
@CoverPoint("top.rule", xf=lambda code: code, bins=list(range(D.NUM_FAULTS)))
def sample_rule(code):
    pass


@CoverPoint("top.capacity", xf=lambda cap: cap, bins=list(range(D.NUM_CAPS)))
def sample_capacity(cap):
    pass


@CoverPoint("top.burst", xf=lambda chan, burst, size, beats: burst, bins=[0, 1, 2, 3])
@CoverPoint("top.size", xf=lambda chan, burst, size, beats: size, bins=list(range(8)))
@CoverPoint("top.addr_chan", xf=lambda chan, burst, size, beats: chan, bins=["AW", "AR"])
@CoverPoint("top.length", xf=lambda chan, burst, size, beats: (
    "1" if beats == 1 else "2-16" if beats <= 16 else "17-255" if beats < 256 else "256"),
    bins=["1", "2-16", "17-255", "256"])
@CoverCross("top.burst_x_chan", items=["top.burst", "top.addr_chan"])
def sample_address(chan, burst, size, beats):
    pass


@CoverPoint("top.stall", xf=lambda chan, wait: (chan, wait),
            bins=[(c, s) for c in D.CHANNELS for s in STALL_BINS])
def sample_stall(chan, wait):
    pass


def stall_bin(cycles: int) -> str:
    return "none" if cycles == 0 else "one" if cycles == 1 else "short" if cycles < 4 else "long"


class TopEnv:
    """One watched-interface cycle per clock; register accesses queue up and go one per
    cycle; every output is compared with the model in every cycle."""

    def __init__(self, dut, watchdog_cycles: int = 300_000):
        self.dut = dut
        self.p = D.Params(ID_W=int(dut.ID_W.value), ADDR_W=int(dut.ADDR_W.value),
                          DATA_W=int(dut.DATA_W.value), USER_W=int(dut.USER_W.value),
                          MAX_WR=int(dut.MAX_WR.value), MAX_RD=int(dut.MAX_RD.value),
                          EARLY_W=int(dut.EARLY_W.value),
                          HIST_DEPTH=int(dut.HIST_DEPTH.value))
        self.layouts = layouts(self.p)
        self.model = Block(self.p)
        self.watchdog_cycles = watchdog_cycles
        self.total_cycles = 0
        self.errors = []
        self.source = None
        self.queue = []
        self.fault_cycles = []
        self.latencies = []
        self.read_results = {}
        self.read_addr = {}
        self.tag = 0
        self.waits = [0] * 5

    async def start(self):
        # Reset low before the first clock edge, so that no assertion sees random state. The
        # writes are immediate: a deferred write at time 0 lets the simulator evaluate one edge
        # with the random initial clk_i and rst_ni (high) first.
        self.dut.clk_i.value = Immediate(0)
        self.dut.rst_ni.value = Immediate(0)
        self._drive(idle_pins(0), None)
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk_i, 2, unit="ns").start())
        await self.hold_reset(3)

    async def hold_reset(self, cycles: int, pins=None):
        """rst_ni low for `cycles` cycles (the watched pins go on); the model restarts."""
        dut = self.dut
        dut.rst_ni.value = 0
        self.queue = []
        for _ in range(cycles):
            self._drive(pins or idle_pins(0), None)
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.model.reset()
        self.fault_cycles = []
        self.waits = [0] * 5

    def _drive(self, pins: dict, request):
        dut = self.dut
        for key in ("aw", "w", "b", "ar", "r"):
            getattr(dut, key + "_i").value = pack(self.layouts[key], pins[key])
            getattr(dut, key + "valid_i").value = pins[key + "valid"]
            getattr(dut, key + "ready_i").value = pins[key + "ready"]
        dut.aresetn_i.value = pins["aresetn"]
        dut.trig_i.value = pins["trig"]
        if request is None:
            dut.slv_req_i.value = 0
        else:
            dut.slv_req_i.value = pack(REQ_LAYOUT, {"req": 1, "we": int(request.write),
                                                    "addr": request.addr,
                                                    "wdata": request.wdata, "id": request.id})

    # -----------------------------------------------------------------------------------------
    async def cycle(self, pins=None):
        if self.total_cycles > self.watchdog_cycles:
            raise Mismatch("cycle watchdog: the bench ran past its cycle budget")
        self.total_cycles += 1
        model = self.model
        if pins is None:
            pins = self.source() if self.source is not None else idle_pins()
        self._compare()
        request = None
        if self.queue and model.gnt():
            request = self.queue.pop(0)
        self._drive(pins, request)
        model.step(pins, request)
        self._sample(pins)
        await FallingEdge(self.dut.clk_i)

    def _sample(self, pins):
        pins_cycle, res, enabled = self.model.last_e
        if enabled:
            self.fault_cycles.append(pins_cycle)
            for bit in range(D.NUM_FAULTS):
                if (enabled >> bit) & 1:
                    sample_rule(bit)
        for cap in range(D.NUM_CAPS):
            if (res.caps >> cap) & 1:
                sample_capacity(cap)
        for chan, key in enumerate(("aw", "w", "b", "ar", "r")):
            if pins[key + "valid"] and pins["aresetn"]:
                if pins[key + "ready"]:
                    sample_stall(D.CHANNELS[chan], stall_bin(self.waits[chan]))
                    self.waits[chan] = 0
                    if key in ("aw", "ar"):
                        ax = pins[key]
                        sample_address(key.upper(), ax["burst"], ax["size"], ax["len"] + 1)
                else:
                    self.waits[chan] += 1
            else:
                self.waits[chan] = 0

    def _compare(self):
        dut = self.dut
        model = self.model
        cycle = model.cycle
        got = (int(dut.trig_o.value), int(dut.fault_o.value), int(dut.irq_o.value))
        want = model.pins_out()
        if got != want:
            last = model.last_e
            names = [D.FAULT_NAMES[k] for k in range(D.NUM_FAULTS) if last and last[2] >> k & 1]
            self.error(f"cycle {cycle}: trig_o/fault_o/irq_o {got} expected {want} "
                       f"(model faults of pins cycle {last[0] if last else None}: {names})")
        gnt = int(dut.slv_gnt_o.value)
        if gnt != model.gnt():
            self.error(f"cycle {cycle}: slv_gnt_o {gnt} expected {model.gnt()}")
        if got[0]:
            while self.fault_cycles and self.fault_cycles[0] <= cycle:
                self.latencies.append(cycle - self.fault_cycles.pop(0))
        while self.fault_cycles and cycle - self.fault_cycles[0] > TRIG_LATENCY_MAX:
            self.error(f"cycle {cycle}: no trig_o within {TRIG_LATENCY_MAX} cycles of the "
                       f"violation in cycle {self.fault_cycles.pop(0)}")
        rsp = unpack(RSP_LAYOUT, int(dut.slv_rsp_o.value))
        exp = model.response_now()
        if exp is None:
            if rsp != {"rvalid": 0, "rdata": 0, "id": 0, "err": 0}:
                self.error(f"cycle {cycle}: unexpected response {rsp}")
        else:
            self.read_results[exp.tag] = (rsp["rdata"], rsp["err"])
            want_rsp = {"rvalid": 1, "rdata": exp.rdata, "id": exp.id, "err": exp.err}
            if rsp != want_rsp:
                addr = self.read_addr.get(exp.tag, 0)
                note = f" (model record {model.record})" if 0x32 <= addr <= 0x37 else ""
                self.error(f"cycle {cycle}: read of {addr:#x}: "
                           f"response {rsp} expected {want_rsp}{note}")

    def error(self, message: str):
        if len(self.errors) < 20:
            self.dut._log.error(message)
        self.errors.append(message)

    def check(self, what: str):
        if self.errors:
            raise Mismatch(f"{what}: {len(self.errors)} mismatches, first: {self.errors[0]}")
        if self.latencies:
            self.dut._log.info(f"{what}: trig_o latency {min(self.latencies)} to "
                               f"{max(self.latencies)} cycles over {len(self.latencies)} "
                               f"violating cycles")
        late = [lat for lat in self.latencies if lat > TRIG_LATENCY_MAX]
        if late:
            raise Mismatch(f"{what}: trig_o latencies above {TRIG_LATENCY_MAX}: {late[:5]}")

    # -- register port ------------------------------------------------------------------------
    def queue_access(self, write: bool, addr: int, wdata: int = 0) -> int:
        self.tag += 1
        self.read_addr[self.tag] = addr
        self.queue.append(Access(write, addr, wdata, self.tag & 0xF, self.tag))
        return self.tag

    async def write(self, addr: int, wdata: int):
        self.queue_access(True, addr, wdata)
        while self.queue:
            await self.cycle()
        await self.cycle()

    async def read(self, addr: int):
        """Read a register; returns the design's (rdata, err), already compared."""
        tag = self.queue_access(False, addr)
        while self.read_results.get(tag) is None:
            await self.cycle()
        return self.read_results.pop(tag)

    async def read_many(self, addrs):
        tags = [self.queue_access(False, addr) for addr in addrs]
        while any(self.read_results.get(tag) is None for tag in tags):
            await self.cycle()
        return [self.read_results.pop(tag) for tag in tags]

    async def command(self, cmd: int):
        await self.write(D.REG_COMMAND, cmd)

    async def commit(self, cfg):
        for offset, word in D.cfg_words(cfg).items():
            await self.write(D.CFG_STAGED + offset, word)
        await self.command(D.CMD_COMMIT)

    async def idle(self, cycles: int):
        for _ in range(cycles):
            await self.cycle()


def export_coverage(path: str):
    coverage_db.export_to_yaml(path)
