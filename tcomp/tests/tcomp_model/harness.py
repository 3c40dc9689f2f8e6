"""Lockstep harness of the top-level bench: drives the record stream and the register port,
steps the block model with the same inputs and, with a design attached, compares every
output in every cycle. Without a design it runs the model alone (the model's own tests), the
reads then answered by the model.

After a capture, `check_capture` reads the ring over the register port, decodes it with the
specification's decoder and compares every decoded cycle with the records the harness drove.
"""

from dataclasses import dataclass

from . import regs as R
from .block import TraceComp
from .decoder import DecodeError, decode
from .fields import Table

REQ_LAYOUT = [("req", 1), ("we", 1), ("addr", 16), ("wdata", 32), ("id", 4)]
RSP_LAYOUT = [("rvalid", 1), ("rdata", 32), ("id", 4), ("err", 1)]


class Mismatch(AssertionError):
    pass


def pack(layout, values: dict) -> int:
    word = 0
    for name, width in layout:
        value = int(values.get(name, 0))
        assert 0 <= value < (1 << width), f"{name}={value:#x} does not fit {width} bits"
        word = (word << width) | value
    return word


def unpack(layout, word: int) -> dict:
    values = {}
    for name, width in reversed(layout):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


@dataclass
class Access:
    tag: int
    write: bool
    addr: int
    wdata: int = 0

    @property
    def id(self) -> int:
        return self.tag & 0xF


class Harness:
    def __init__(self, table: Table, dut=None, auto_arm: bool = True,
                 watchdog_cycles: int = 1_000_000):
        self.table = table
        self.dut = dut
        self.model = TraceComp(table, auto_arm)
        self.watchdog_cycles = watchdog_cycles
        self.total_cycles = 0
        self.errors = []
        self.source = None  # callable -> (valid, record, trig_i) for each cycle
        self.queue = []
        self.results = {}
        self.waiting = {}  # response cycle -> Access
        self.tag = 0
        self.inputs = {}  # cycle since reset -> (valid, record, trig_i)
        self.figures = {}
        self.records_checked = 0
        self.recent = []  # (cycle presented, access), for the first mismatch's message
        self._edge = None

    # ------------------------------------------------------------------------------------
    def error(self, message: str):
        if self.dut is not None and len(self.errors) < 20:
            self.dut._log.error(message)
            if not self.errors:
                recent = ", ".join(f"{c + 1}:{'W' if a.write else 'R'} {a.addr:#05x}"
                                   f"{'=' + format(a.wdata, '#x') if a.write else ''}"
                                   for c, a in self.recent[-8:])
                self.dut._log.error(f"the last accesses by S1 cycle: {recent}")
        self.errors.append(message)

    def check(self, what: str):
        if self.errors:
            first, count = self.errors[0], len(self.errors)
            self.errors = []
            raise Mismatch(f"{what}: {count} mismatches, first: {first}")

    def _value(self, handle) -> int:
        value = handle.value
        if not value.is_resolvable:
            raise Mismatch(f"cycle {self.model.cycle}: {handle._name} is unknown ({value})")
        return int(value)

    async def _falling(self):
        if self.dut is not None:
            from cocotb.triggers import FallingEdge
            await FallingEdge(self.dut.clk_i)

    # ------------------------------------------------------------------------------------
    async def start(self, reset_cycles: int = 3):
        if self.dut is not None:
            import cocotb
            from cocotb.clock import Clock
            cocotb.start_soon(Clock(self.dut.clk_i, 2, unit="ns").start())
        await self.reset(reset_cycles)

    async def reset(self, cycles: int = 1, drive_source: bool = False):
        """rst_ni low for `cycles` cycles. With drive_source the stream goes on meanwhile
        (reset in operation); its records are not seen."""
        dut = self.dut
        if dut is not None:
            dut.rst_ni.value = 0
            dut.slv_req_i.value = 0
            for _ in range(cycles):
                if drive_source and self.source is not None:
                    valid, record, trig = self.source()
                    self._drive(valid, record, trig)
                else:
                    self._drive(0, 0, 0)
                await self._falling()
                self._tick()
            dut.rst_ni.value = 1
        self.model.reset()
        self.queue = []
        self.waiting = {}
        self.inputs = {}

    def _tick(self):
        self.total_cycles += 1
        if self.total_cycles > self.watchdog_cycles:
            raise Mismatch(f"cycle watchdog: past the budget of {self.watchdog_cycles} cycles")

    def _drive(self, valid, record, trig):
        dut = self.dut
        dut.rec_i.value = record
        dut.rec_valid_i.value = valid
        dut.trig_i.value = trig

    # ------------------------------------------------------------------------------------
    async def cycle(self, valid=None, record=None, trig=0):
        """One cycle: compare the outputs, present an access, drive a record, step."""
        self._tick()
        model = self.model
        cycle = model.cycle
        gnt, trig_o, fault_o, irq_o = model.outputs()
        due = model.response()
        access_due = self.waiting.pop(cycle, None)
        if self.dut is not None:
            dut = self.dut
            got = (self._value(dut.slv_gnt_o), self._value(dut.trig_o),
                   self._value(dut.fault_o), self._value(dut.irq_o))
            if got != (gnt, trig_o, fault_o, irq_o):
                self.error(f"cycle {cycle}: gnt/trig_o/fault_o/irq_o {got} expected "
                           f"{(gnt, trig_o, fault_o, irq_o)}")
            rsp = unpack(RSP_LAYOUT, self._value(dut.slv_rsp_o))
            if due is None:
                if rsp != {"rvalid": 0, "rdata": 0, "id": 0, "err": 0}:
                    self.error(f"cycle {cycle}: unexpected response {rsp}")
            else:
                ident, read = due
                what = f"read of {access_due.addr:#06x}" if access_due else "read"
                if not rsp["rvalid"] or rsp["id"] != ident or rsp["err"] != read.err:
                    self.error(f"cycle {cycle}: {what}: response {rsp}, expected id {ident} "
                               f"err {read.err}")
                elif (rsp["rdata"] & read.care) != (read.value & read.care):
                    self.error(f"cycle {cycle}: {what}: rdata {rsp['rdata']:#010x} expected "
                               f"{read.value:#010x} (compared bits {read.care:#010x})")
                if access_due is not None:
                    self.results[access_due.tag] = (rsp["rdata"], rsp["err"])
        elif due is not None and access_due is not None:
            self.results[access_due.tag] = (due[1].value, due[1].err)
        access = None
        if self.queue and gnt:
            access = self.queue.pop(0)
            self.recent = (self.recent + [(cycle, access)])[-8:]
            if not access.write:
                self.waiting[cycle + 4] = access
        if valid is None:
            if self.source is not None:
                valid, record, trig = self.source()
            else:
                valid, record, trig = 0, 0, 0
        record = record or 0
        self.inputs[cycle] = (int(valid), record, int(trig))
        if self.dut is not None:
            dut = self.dut
            self._drive(valid, record, trig)
            if access is None:
                dut.slv_req_i.value = 0
            else:
                dut.slv_req_i.value = pack(REQ_LAYOUT, {
                    "req": 1, "we": int(access.write), "addr": access.addr,
                    "wdata": access.wdata, "id": access.id})
        model.step(valid, record, trig, access)
        await self._falling()

    async def run(self, cycles: int):
        for _ in range(cycles):
            await self.cycle()

    # ------------------------------------------------------------------------------------
    def submit(self, write: bool, addr: int, wdata: int = 0) -> Access:
        self.tag += 1
        access = Access(self.tag, write, addr, wdata)
        self.queue.append(access)
        return access

    async def write(self, addr: int, wdata: int):
        """Present a write; returns once it has passed its S1 cycle."""
        self.submit(True, addr, wdata)
        while self.queue:
            await self.cycle()
        await self.cycle()

    async def read(self, addr: int):
        access = self.submit(False, addr)
        while access.tag not in self.results:
            await self.cycle()
        return self.results.pop(access.tag)

    async def read_many(self, addrs):
        accesses = [self.submit(False, addr) for addr in addrs]
        while accesses and accesses[-1].tag not in self.results:
            await self.cycle()
        return [self.results.pop(a.tag) for a in accesses]

    async def command(self, code: int):
        await self.write(R.REG_COMMAND, code)

    async def configure(self, sync_words=None, post_count=None, trig_in_en=None,
                        fault_en=None, commit=True):
        staged = dict(self.model.staged)
        if sync_words is not None:
            await self.write(R.CFG_STAGED + R.CFG_SYNC_WORDS, sync_words)
        if post_count is not None:
            await self.write(R.CFG_STAGED + R.CFG_POST_COUNT, post_count)
        if trig_in_en is not None or fault_en is not None:
            ctrl_trig = staged["trig_in_en"] if trig_in_en is None else trig_in_en
            ctrl_fault = staged["fault_en"] if fault_en is None else fault_en
            await self.write(R.CFG_STAGED + R.CFG_CTRL, ctrl_trig | (ctrl_fault << 8))
        if commit:
            await self.command(R.CMD_COMMIT)

    async def wait_done(self, budget: int = 200_000, poll_every: int = 64):
        """Poll REG_STATUS until DONE; every poll is compared with the model."""
        spent = 0
        while True:
            value, err = await self.read(R.REG_STATUS)
            if not err and value & 3 == R.DONE:
                return
            spent += 5
            if spent > budget:
                raise Mismatch(f"no DONE within {budget} cycles (status {value:#x})")
            if poll_every and self.model.stop_cycle is None:
                await self.run(poll_every)
                spent += poll_every

    # ------------------------------------------------------------------------------------
    async def read_ring(self):
        """Read the status of a stopped ring and its words; returns a dict."""
        regs = [R.REG_STATUS, R.REG_HIST_VALID, R.REG_HIST_WPTR, R.REG_HIST_TRIG,
                R.REG_SYNC_OLDEST, R.REG_TAIL_BITS, R.REG_RECORDS_IN, R.REG_CYCLES_IN,
                R.REG_WORDS_WRITTEN, R.REG_POST_LEFT]
        values = await self.read_many(regs)
        status = {addr: value for addr, (value, _) in zip(regs, values)}
        count = status[R.REG_HIST_VALID]
        reg_words = self.table.reg_words
        base = self.table.hist_base
        count = min(count, self.table.ring_words)
        reads = await self.read_many([base + r * reg_words + i for r in range(count)
                                      for i in range(reg_words)])
        words = []
        for r in range(count):
            word = 0
            for i in range(reg_words):
                rdata, err = reads[r * reg_words + i]
                if err:
                    self.error(f"ring word {r}: read error")
                word |= rdata << (32 * i)
            words.append(word)
        return {"status": status, "words": words}

    async def check_capture(self, what: str, figure: str = None, allow_empty: bool = False):
        """Read the ring, decode it, and compare every decoded cycle with the driven inputs
        (and, with the model, the captured window, the words and the status). With
        allow_empty, a capture that the model says coded no cycle is checked as empty."""
        await self.wait_done()
        ring = await self.read_ring()
        lockstep = self.errors
        self.errors = []
        status, words = ring["status"], ring["words"]
        try:
            if allow_empty and not self.model.capture_log:
                result = self._check_empty(what, status, words)
            else:
                result = self._check_decoded(what, status, words)
        except Mismatch as exc:
            extra = (f"; and {len(lockstep)} lockstep mismatches, first: {lockstep[0]}"
                     if lockstep else "")
            raise Mismatch(f"{exc}{extra}") from exc
        if lockstep:
            raise Mismatch(f"{what}: decoded records all match, but {len(lockstep)} "
                           f"lockstep mismatches, first: {lockstep[0]}; "
                           f"{self.divergence(status, words)}")
        model = self.model
        model_words = [model.ring.index_word(r) for r in range(model.ring.valid())]
        if words != model_words:
            diff = [r for r in range(min(len(words), len(model_words)))
                    if words[r] != model_words[r]]
            raise Mismatch(f"{what}: ring words differ from the model's at indices "
                           f"{diff[:5]} ({len(diff)} words; {len(words)} read, "
                           f"{len(model_words)} expected)")
        if figure:
            self.figures[figure] = result
        return result

    def divergence(self, status: dict, words: list) -> str:
        """Where the design's stream first differs from the model's, token by token."""
        ring = self.model.ring
        try:
            mine = decode(self.table, [ring.index_word(r) for r in range(ring.valid())],
                          ring.tail, ring.syncs[0][0] - ring.oldest(), ring.syncs[0][1])
            sync = status[R.REG_SYNC_OLDEST]
            theirs = decode(self.table, words, status[R.REG_TAIL_BITS], sync & 0xFFFF,
                            (sync >> 16) & 0xFF)
        except (DecodeError, IndexError) as exc:
            return f"no token comparison ({exc})"
        base_mine = (ring.syncs[0][0] - ring.oldest()) * self.table.word_w
        base_theirs = (status[R.REG_SYNC_OLDEST] & 0xFFFF) * self.table.word_w
        for index, (a, b) in enumerate(zip(mine, theirs)):
            if (a.token, a.pos - base_mine) != (b.token, b.pos - base_theirs):
                return (f"first differing cycle {index} (time {a.time:#x}): model "
                        f"{a.token} at stream bit {a.pos}, design {b.token} at {b.pos}; "
                        f"previous: model {mine[index - 1].token if index else None}")
        return (f"same tokens over {min(len(mine), len(theirs))} cycles; model "
                f"{len(mine)} cycles, design {len(theirs)}; tails {ring.tail} and "
                f"{status[R.REG_TAIL_BITS]}")

    def model_first_time(self):
        """Time of the model's oldest sync point."""
        ring = self.model.ring
        if not ring.syncs:
            return None
        word, bit = ring.syncs[0]
        words = [ring.index_word(r) for r in range(ring.valid())]
        decoded = decode(self.table, words, ring.tail, word - ring.oldest(), bit)
        return decoded[0].time

    def _check_empty(self, what: str, status: dict, words: list) -> dict:
        """A capture stopped before its first captured cycle: no sync point, no ring word,
        nothing to decode."""
        if status[R.REG_SYNC_OLDEST] >> 31 or words or status[R.REG_CYCLES_IN]:
            raise Mismatch(f"{what}: an empty capture, but REG_SYNC_OLDEST "
                           f"{status[R.REG_SYNC_OLDEST]:#010x}, {len(words)} valid words, "
                           f"REG_CYCLES_IN {status[R.REG_CYCLES_IN]}")
        return {"decoded_cycles": 0, "decoded_records": 0, "words": 0,
                "records_in": status[R.REG_RECORDS_IN], "cycles_in": 0,
                "words_written": status[R.REG_WORDS_WRITTEN], "sync_index": 0,
                "stop_cause": (status[R.REG_STATUS] >> 12) & 3,
                "wrapped": (status[R.REG_STATUS] >> 14) & 1,
                "ratio_ring": 0.0, "ratio_total": 0.0}

    def _check_decoded(self, what: str, status: dict, words: list) -> dict:
        """Decode the design's ring words and compare every decoded cycle with the inputs
        driven, over the cycles the model says were captured from the oldest sync on."""
        model = self.model
        table = self.table
        sync = status[R.REG_SYNC_OLDEST]
        if not sync >> 31:
            raise Mismatch(f"{what}: no sync point held")
        try:
            decoded = decode(table, words, status[R.REG_TAIL_BITS], sync & 0xFFFF,
                             (sync >> 16) & 0xFF)
        except DecodeError as exc:
            raise Mismatch(f"{what}: decoder: {exc}") from exc
        log = model.capture_log
        first_time = decoded[0].time
        start = next((k for k, entry in enumerate(log) if entry[1] == first_time), None)
        if start is None:
            raise Mismatch(f"{what}: the oldest sync's time {first_time:#x} is no captured "
                           f"cycle's (the model's captured times run from "
                           f"{log[0][1]:#x} to {log[-1][1]:#x})")
        expected = log[start:]
        model_start = self.model_first_time()
        if model_start is not None and first_time != model_start:
            raise Mismatch(f"{what}: the oldest sync point decodes to time {first_time:#x} "
                           f"(captured cycle {start}), the model's to {model_start:#x}")
        records = 0
        for index, (got, want) in enumerate(zip(decoded, expected)):
            e_cycle, e_time, _, _, e_trig = want
            driven = self.inputs.get(e_cycle - 3, (0, 0, 0))
            if got.time != e_time:
                raise Mismatch(f"{what}: decoded cycle {index} ({got.token}) has time "
                               f"{got.time:#x}, expected {e_time:#x}")
            if got.valid != bool(driven[0]) or (driven[0] and got.record != driven[1]):
                rec = "none" if got.record is None else f"{got.record:#x}"
                raise Mismatch(f"{what}: decoded cycle {index} ({got.token}, time "
                               f"{got.time:#x}): valid {got.valid} record {rec}, driven "
                               f"valid {driven[0]} record {driven[1]:#x}")
            if got.trig != e_trig:
                raise Mismatch(f"{what}: decoded cycle {index} ({got.token}, time "
                               f"{got.time:#x}): trigger {got.trig}, expected {e_trig}")
            records += int(got.valid)
        if len(decoded) != len(expected):
            raise Mismatch(f"{what}: {len(decoded)} cycles decoded, {len(expected)} "
                           "captured from the oldest sync point to the stop")
        self.records_checked += records
        result = {"decoded_cycles": len(decoded), "decoded_records": records,
                  "words": len(words), "records_in": status[R.REG_RECORDS_IN],
                  "cycles_in": status[R.REG_CYCLES_IN],
                  "words_written": status[R.REG_WORDS_WRITTEN],
                  "sync_index": sync & 0xFFFF,
                  "stop_cause": (status[R.REG_STATUS] >> 12) & 3,
                  "wrapped": (status[R.REG_STATUS] >> 14) & 1}
        span_words = len(words) - (sync & 0xFFFF)
        result["ratio_ring"] = records / span_words if span_words else 0.0
        result["ratio_total"] = (status[R.REG_RECORDS_IN] / status[R.REG_WORDS_WRITTEN]
                                 if status[R.REG_WORDS_WRITTEN] else 0.0)
        return result
