"""Lockstep environment of the snap_chain benches that have a register port: the block model
steps with the design; trig_o, fault_o, irq_o, slv_gnt_o and every response are compared in
every cycle; register accesses queue up and go one per cycle."""

import json
import os

from snap_model import defs as D
from snap_model.block import Access, Block
from snap_model.chain import Chain

from .bench import RSP_LAYOUT, REQ_LAYOUT, Bench, SegData, pack, unpack

FIGURE = "[make test] snap_chain top bench"


def params_from_env() -> D.Params:
    spec = json.loads(os.environ["SNAP_PARAMS"])
    return D.Params.make(segments=spec["SEGMENTS"], chain_w=spec["CHAIN_W"],
                         widths=spec["SEG_W_TAB"], ids=spec["SEG_ID_TAB"],
                         snap_words=spec["SNAP_WORDS"])


class Env(Bench):
    """chain: the chain as built, tail first, each (SEG_W, SEG_ID); data_slices: for each
    physical segment, the segment index whose data_i it watches (its own width)."""

    def __init__(self, dut, p: D.Params, chain: Chain = None, seed: int = 1,
                 watchdog_cycles: int = 400_000):
        super().__init__(dut, watchdog_cycles)
        self.p = p
        self.chain = chain or Chain.correct(p)
        self.data = SegData([w for w, _ in self.chain.segments], seed)
        self.model = Block(p, self.chain, data_at=self.data.at)
        self.queue = []
        self.results = {}
        self.read_addr = {}
        self.tag = 0
        self.trig_pins = set()
        self.in_flight = []  # tags of reads handshaken, answered in order
        self.lockstep = True  # False: the model is not compared (cases the spec leaves open)
        self.figures = []
        self.inexact_reads = 0
        self.case = "?"
        self.snapshots_read = 0
        self.ambiguous_captures = 0  # narrow selections whose data fit several cycles

    # -- hooks ------------------------------------------------------------------------------------
    def drive_data(self, values):
        """Put this cycle's values of the physical segments on the design's inputs."""
        word = 0
        offset = 0
        for value, (width, _) in zip(values, self.chain.segments):
            word |= value << offset
            offset += width
        self.dut.data_i.value = word

    def drive_idle(self):
        self.dut.trig_i.value = 0
        self.dut.slv_req_i.value = 0
        self.drive_data([0] * len(self.chain.segments))

    async def start(self):
        await self.start_clock(self.drive_idle)
        await self.hold_reset(3)

    def on_reset(self):
        self.queue = []
        self.trig_pins = set()
        self.in_flight = []

    async def reset_in_operation(self, cycles: int = 2):
        await self.hold_reset(cycles)
        self.model.reset()

    async def hold_reset(self, cycles: int):
        await super().hold_reset(cycles)
        self.model.reset()

    def drive_inputs(self, reset: bool):
        c = self.cycle_no
        values = self.data.draw(c if not reset else -1 - self.total_cycles)
        self.drive_data(values)
        if reset:
            self.dut.trig_i.value = 0
            self.dut.slv_req_i.value = 0
            return
        trig = int(c in self.trig_pins)
        self.dut.trig_i.value = trig
        request = None
        if self.queue and self.model.gnt():
            request = self.queue.pop(0)
            if not request.write:
                self.in_flight.append(request.tag)
        if request is None:
            self.dut.slv_req_i.value = 0
        else:
            self.dut.slv_req_i.value = pack(REQ_LAYOUT, {"req": 1, "we": int(request.write),
                                                         "addr": request.addr,
                                                         "wdata": request.wdata,
                                                         "id": request.id})
        self.model.step(trig, request)

    def sample_outputs(self):
        dut = self.dut
        model = self.model
        c = self.cycle_no
        if not self.lockstep:
            rsp = unpack(RSP_LAYOUT, int(dut.slv_rsp_o.value))
            if rsp["rvalid"] and self.in_flight:
                self.results[self.in_flight.pop(0)] = (rsp["rdata"], rsp["err"])
            return
        got = (int(dut.trig_o.value), int(dut.fault_o.value), int(dut.irq_o.value))
        want = model.pins_out()
        if got != want:
            self.error(f"cycle {c}: trig_o/fault_o/irq_o {got} expected {want}")
        gnt = int(dut.slv_gnt_o.value)
        if gnt != model.gnt():
            self.error(f"cycle {c}: slv_gnt_o {gnt} expected {model.gnt()}")
        rsp = unpack(RSP_LAYOUT, int(dut.slv_rsp_o.value))
        exp = model.response_now()
        if exp is None:
            if rsp != {"rvalid": 0, "rdata": 0, "id": 0, "err": 0}:
                self.error(f"cycle {c}: unexpected response {rsp}")
            return
        self.results[exp.tag] = (rsp["rdata"], rsp["err"])
        if self.in_flight and self.in_flight[0] == exp.tag:
            self.in_flight.pop(0)
        want_rsp = {"rvalid": 1, "rdata": exp.rdata, "id": exp.id, "err": exp.err}
        if not exp.exact:
            self.inexact_reads += 1
            want_rsp["rdata"] = rsp["rdata"]
        if rsp != want_rsp:
            addr = self.read_addr.get(exp.tag, 0)
            self.error(f"cycle {c}: read of {addr:#x}: response {rsp} expected {want_rsp}")

    # -- register port --------------------------------------------------------------------------
    def post(self, write: bool, addr: int, wdata: int = 0) -> int:
        self.tag += 1
        self.read_addr[self.tag] = addr
        self.queue.append(Access(write, addr, wdata, self.tag & 0xF, self.tag))
        return self.tag

    async def write(self, addr: int, wdata: int):
        self.post(True, addr, wdata)
        while self.queue:
            await self.cycle()

    async def read(self, addr: int):
        tag = self.post(False, addr)
        while tag not in self.results:
            await self.cycle()
        return self.results.pop(tag)

    async def read_many(self, addrs):
        tags = [self.post(False, addr) for addr in addrs]
        while any(tag not in self.results for tag in tags):
            await self.cycle()
        return [self.results.pop(tag) for tag in tags]

    async def command(self, code: int):
        await self.write(D.REG_COMMAND, code)

    async def stage(self, cfg: D.Config):
        for offset, word in cfg.words().items():
            await self.write(D.CFG_STAGED + offset, word)

    async def commit(self, cfg: D.Config, wait_idle: bool = True):
        await self.stage(cfg)
        await self.command(D.CMD_COMMIT)
        if wait_idle:
            await self.wait_idle()

    async def wait_idle(self, limit: int = 20_000):
        """Cycles until the model's controller is idle with no commit pending and no
        access queued."""
        for _ in range(limit):
            m = self.model
            if (m.idle and m.commit_state != D.COMMIT_PENDING and not self.queue
                    and not m.rearm_queued and not m.test_queued and m.s1 is None
                    and not m.responses):
                return
            await self.cycle()
        raise AssertionError("the model never became idle")

    def pulse_trig(self, cycle: int):
        self.trig_pins.add(cycle)

    async def trigger_pin(self) -> int:
        """trig_i high in the next cycle driven; returns that cycle, after which the bench
        returns (its accept cycle done)."""
        cycle = self.cycle_no
        self.pulse_trig(cycle)
        await self.cycles(2)
        return cycle

    # -- snapshot readback ------------------------------------------------------------------------
    async def read_slot(self, line: int, lines: int):
        base = self.p.MEM_BASE + 4 * line
        results = await self.read_many(range(base, base + 4 * lines))
        return [r[0] for r in results], [r[1] for r in results]

    async def check_snapshot(self, snap, what: str, allow_err: bool = False):
        """Read the snapshot's slot over the slave (compared with the model word by word)
        and find, from the design's words, which cycle's data_i each segment took. With
        allow_err, a read refused because a new dump started (the model agreeing) skips the
        capture check and returns None."""
        words, errs = await self.read_slot(snap.slot, snap.lines)
        if any(errs):
            if not allow_err:
                self.error(f"{what}: slot read returned err")
            return None
        self.snapshots_read += 1
        candidates = None
        pos = 4
        for seg in self.p.selected(snap.mask):
            rw = self.p.rw(seg)
            value = 0
            for index, word in enumerate(words[pos + 1:pos + rw]):
                value |= word << (32 * index)
            phys = self.physical_index(seg)
            if phys is not None:
                matches = set(self.data.cycles_matching(phys, value))
                candidates = matches if candidates is None else candidates & matches
            pos += rw
        capture = snap.accept + self.p.SEGMENTS
        if candidates is None or capture not in candidates:
            self.error(f"{what}: the words read match data_i of cycles "
                       f"{sorted(candidates or [])[:8]}, specified {capture}")
            return []
        if len(candidates) > 1:
            self.ambiguous_captures += 1
            return []
        return [capture]

    def physical_index(self, seg: int):
        """The chain position (tail first) of expected segment seg, in a correct chain."""
        if self.chain.segments[seg:seg + 1] == [(self.p.SEG_W_TAB[seg], self.p.SEG_ID_TAB[seg])]:
            return seg
        return None

    def figure(self, text: str, bench: str = FIGURE):
        """A measured figure, written for the pytest side to print (SNAP_FIGURES)."""
        line = f"{bench}, {os.environ.get('SNAP_BUILD', '?')} {self.case}: {text}"
        self.figures.append(line)
        self.dut._log.info(line)
        path = os.environ.get("SNAP_FIGURES")
        if path:
            with open(path, "a") as out:
                out.write(f"{self.case}\t{line}\n")

    def finish(self, what: str):
        self.check(what)
