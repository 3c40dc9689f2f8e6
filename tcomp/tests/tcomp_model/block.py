"""Cycle model of the whole trace_comp block: input pipeline, capture states on the E stage,
encoder, packer, ring with its sync table, configuration, status events, interrupts and the
register map, stepped once per clock in lockstep with a bench.

Timing, from the specification: record N (on rec_i in cycle N) is in E in cycle N + 3; its
bundle reaches the packer's P stage in N + 6, and a word it completes is on the packer's
output in N + 7 and in the RAM input flops at the end of N + 7. A register access presented
in cycle R has its S1 cycle in R + 1 (commands act there) and its response in R + 4.
"""

from collections import deque
from dataclasses import dataclass

from . import regs as R
from .bits import mask
from .coding import Compare, Encoder, Packer
from .fields import POST_MAX, Table

E_DELAY = 3  # rec_i in cycle N is in E in N + 3
P_DELAY = 3  # E cycle t's bundle is in P in t + 3
RSP_DELAY = 3  # a read's S1 cycle to its response


@dataclass
class Read:
    value: int
    err: int
    care: int = 0xFFFF_FFFF  # bits that are compared (the others move during a capture)


class Ring:
    """The ring of stream words with its counters and the sync table."""

    def __init__(self, table: Table):
        self.table = table
        self.clear()

    def clear(self):
        self.words = {}  # stream word -> value, the last RING_WORDS of them
        self.count = 0  # stream words written
        self.tail = 0
        self.syncs = []  # (stream word, bit) of the sync tokens held, oldest first
        self.trig = None  # (stream word, bit) of the placed trigger's token

    def write(self, word: int, bits: int):
        ring_words = self.table.ring_words
        self.words[self.count] = word
        self.words.pop(self.count - ring_words, None)
        overwritten = self.count - ring_words
        while self.syncs and self.syncs[0][0] <= overwritten:
            self.syncs.pop(0)
        self.count += 1
        self.tail = bits

    def push_sync(self, pos: int):
        word_w = self.table.word_w
        self.syncs.append((pos // word_w, pos % word_w))

    def valid(self) -> int:
        return min(self.count, self.table.ring_words)

    def oldest(self) -> int:
        """Stream word of ring word index 0."""
        return self.count - self.valid()

    def index_word(self, index: int) -> int:
        return self.words[self.oldest() + index]

    def wptr(self) -> int:
        return self.count % self.table.ring_words


class TraceComp:
    def __init__(self, table: Table, auto_arm: bool = True):
        self.table = table
        self.auto_arm = auto_arm
        self.compare = Compare(table)
        self.encoder = Encoder(table)
        self.packer = Packer(table)
        self.ring = Ring(table)
        self.irq_enable = 0
        self.reset()

    # ------------------------------------------------------------------------------------
    def default_cfg(self):
        return {"sync_words": self.table.sync_min, "post_count": 2 * self.table.ring_words,
                "trig_in_en": 1, "fault_en": 3}

    def reset(self):
        table = self.table
        self.cycle = 0
        self.time = 0
        self.time_load = None
        self.compare.reset()
        self.encoder.clear()
        self.packer.clear()
        self.ring.clear()
        # E cycles 0 to 2 after reset hold no record taken after the reset: not captured.
        self.fill = E_DELAY
        self.i_pipe = deque((False, 0, False, (k - E_DELAY) & mask(64)) for k in range(E_DELAY))
        self.s1 = None
        self.responses = {}  # cycle -> (id, Read)
        self.p_queue = {}  # P cycle -> ("bundle", Bundle) or ("clear",)
        self.word_out = {}  # cycle of word_o -> (word, bits)
        self.sync_push = {}  # cycle -> [positions]
        self.state = R.PRE if self.auto_arm else R.IDLE
        self.stopped = False
        self.stop_cycle = None
        self.done_cycle = None  # cycle whose end enters DONE
        self.placed = False
        self.post_left = 0
        self.limit = None
        self.stop_cause = R.STOP_NONE
        self.records = 0
        self.cycles_in = 0
        self.last_sync_pos = None
        self.prev_bundle_pos = None
        self.sw_trig_next = False
        self.staged = self.default_cfg()
        self.active = self.default_cfg()
        self.active_next = None
        self.commit_state = R.COMMIT_NONE
        self.commit_reason = 0
        self.reject_err = 0
        self.commit_count = 0
        self.sticky = 0
        self.counters = [0] * R.NUM_EVENTS
        self.fv = None  # (events, words, time)
        self.serr = None  # (cause, addr, time)
        self.serr_count = 0
        self.irq_enable = 0
        self.irq_pending = 0
        self.load_lo = 0
        self.ts_hi = 0
        self.fv_hi = 0
        self.serr_hi = 0
        self.trig_o = 0
        self.fault_o = 0
        self.irq_o = 0
        self.gnt = 0
        self.stats = {"bundles": 0, "tokens": {}}
        self.capture_log = []  # (E cycle, time, valid, record, trig) of every captured cycle
        self.trigger_cycles = []
        self.stop_info = None

    # ------------------------------------------------------------------------------------
    def outputs(self):
        """(gnt, trig_o, fault_o, irq_o) during the current cycle."""
        return self.gnt, self.trig_o, self.fault_o, self.irq_o

    def response(self):
        """The response due in the current cycle: (id, Read) or None."""
        return self.responses.pop(self.cycle, None)

    def draining(self) -> bool:
        return self.stopped and self.state in (R.PRE, R.POST)

    # ------------------------------------------------------------------------------------
    def step(self, valid: int, record: int, trig_i: int, access=None):
        """Advance the model by one cycle: `valid`, `record`, `trig_i` and the register
        `access` (an object with write, addr, wdata, id; or None) are this cycle's inputs."""
        table = self.table
        c = self.cycle
        words_before = self.ring.count
        events = 0
        irq_events = 0
        trig_pulse = False
        # ---- S1: the access presented in the previous cycle
        arm = disarm = sw_trig = clear = commit = False
        access_s1 = self.s1
        if access_s1 is not None:
            if access_s1.write:
                arm, disarm, sw_trig, clear, commit, err_cause = self._write(access_s1)
            else:
                read = self._read(access_s1.addr)
                err_cause = read.pop("cause")
                self.responses[c + RSP_DELAY] = (access_s1.id, Read(**read))
            if err_cause:
                irq_events |= 1 << R.IRQ_SLAVE_ERROR
        # ---- E stage
        e_valid, e_rec, e_trig_i, e_time = self.i_pipe.popleft()
        stage = self.compare.step(e_valid, e_rec, e_trig_i, e_time)
        trig_in_en = self.active["trig_in_en"]
        next_state = self.state
        bundle = None
        if arm:
            self._clear(c)
            next_state = R.PRE
        elif self.state in (R.PRE, R.POST) and not self.stopped and (disarm or self.fill == 0):
            # DISARM in PRE or POST stops the capture whatever the cycle: also in E cycles 0
            # to 2 after reset, which are not captured (an empty capture).
            stop_cause = None
            if disarm:
                stop_cause = R.STOP_DISARM
            elif self.state == R.POST and self.post_left == 0:
                stop_cause = R.STOP_POST
            elif self.state == R.POST and not self._room():
                stop_cause = R.STOP_ROOM
                if self.active["fault_en"] & (1 << R.EVENT_ROOM_STOP):
                    events |= 1 << R.EVENT_ROOM_STOP
            if stop_cause is not None:
                bundle = self.encoder.stop()
                self.stopped = True
                self.stop_cycle = c
                self.stop_cause = stop_cause
                self.stop_info = (c, e_time)
            else:
                trig = bool((e_trig_i and trig_in_en) or self.sw_trig_next)
                bundle = self.encoder.cycle(stage, trig, self.active["sync_words"])
                if bundle.sync:
                    self.last_sync_pos = bundle.pos
                if self.state == R.POST:
                    self.post_left -= 1
                elif trig:
                    next_state = R.POST
                    self.placed = True
                    self.post_left = self.active["post_count"] & POST_MAX
                    self.ring.trig = (bundle.tok_pos // table.word_w,
                                      bundle.tok_pos % table.word_w)
                    base = self.last_sync_pos // table.word_w
                    self.limit = (base + table.ring_words) * table.word_w
                    irq_events |= 1 << R.IRQ_TRIGGER
                if trig:
                    self.trigger_cycles.append(c)
                self.prev_bundle_pos = bundle.pos
                self.cycles_in = min(self.cycles_in + 1, mask(32))
                if e_valid:
                    self.records = min(self.records + 1, mask(32))
                self.capture_log.append((c, e_time, bool(e_valid), e_rec, trig))
        else:
            self.encoder.not_coded()
        if bundle is not None:
            self.stats["bundles"] += 1
            for kind in bundle.kinds:
                self.stats["tokens"][kind] = self.stats["tokens"].get(kind, 0) + 1
            self.p_queue[c + P_DELAY] = bundle
            if bundle.sync:
                self.sync_push.setdefault(c + 1, []).append(bundle.tok_pos)
        # ---- ring: sync table pushes (bundle outputs) and words into the RAM flops
        for pos in self.sync_push.pop(c, []):
            self.ring.push_sync(pos)
        word = self.word_out.pop(c, None)
        if word is not None:
            self.ring.write(*word)
        # ---- P stage
        # Every cycle is a P cycle: with no bundle it still writes a word held in full.
        out = self.packer.add(self.p_queue.pop(c, None))
        if out is not None:
            self.word_out[c + 1] = out
        if self.packer.drained() and self.stopped and self.done_cycle is None:
            self.done_cycle = c + 1
        if self.packer.overflow and self.active["fault_en"] & 2:
            events |= 1 << R.EVENT_PACK_OVERFLOW
        if self.done_cycle == c and self.state in (R.PRE, R.POST):
            next_state = R.DONE
            irq_events |= 1 << R.IRQ_HIST_FROZEN
        # ---- status bank, interrupts, pins
        if clear:
            self.sticky = 0
            self.counters = [0] * R.NUM_EVENTS
            self.fv = None
        if events:
            self.sticky |= events
            for k in range(R.NUM_EVENTS):
                if events >> k & 1:
                    self.counters[k] = min(self.counters[k] + 1, mask(16))
            if self.fv is None:
                self.fv = (events, min(words_before, mask(32)), self.time)
            irq_events |= 1 << R.IRQ_FAULT
            trig_pulse = True
        if sw_trig:
            trig_pulse = True
        if commit:
            irq_events |= 1 << (R.IRQ_COMMIT_LANDED if self.commit_state == R.COMMIT_LANDED
                                else R.IRQ_COMMIT_REJECTED)
        self.irq_pending |= irq_events
        # ---- end of the cycle: flops
        self.fill = max(self.fill - 1, 0)
        self.sw_trig_next = sw_trig
        self.state = next_state
        self.trig_o = int(trig_pulse)
        self.fault_o = int(bool(self.sticky & self.active["fault_en"]))
        self.irq_o = int(bool(self.irq_pending & self.irq_enable))
        if self.active_next is not None:
            self.active = self.active_next
            self.active_next = None
        self.gnt = 1
        self.i_pipe.append((bool(valid), record, bool(trig_i), self.time))
        self.s1 = access
        if self.time_load is not None:
            self.time = self.time_load
            self.time_load = None
        else:
            self.time = (self.time + 1) & mask(64)
        self.cycle += 1

    # ------------------------------------------------------------------------------------
    def _room(self) -> bool:
        table = self.table
        return ((self.limit - self.prev_bundle_pos) % (1 << table.pw)) >= table.room_margin

    def _clear(self, c: int):
        self.encoder.clear()
        self.packer.clear()
        self.ring.clear()
        self.p_queue = {}
        self.word_out = {}
        self.sync_push = {}
        self.stopped = False
        self.stop_cycle = None
        self.done_cycle = None
        self.placed = False
        self.post_left = 0
        self.limit = None
        self.stop_cause = R.STOP_NONE
        self.records = 0
        self.cycles_in = 0
        self.last_sync_pos = None
        self.prev_bundle_pos = None
        self.capture_log = []
        self.trigger_cycles = []
        self.stop_info = None

    def _validate(self, cfg) -> int:
        table = self.table
        if cfg["sync_words"] < table.sync_min:
            return R.REASON_SYNC_BELOW_MIN
        if cfg["sync_words"] > table.sync_max:
            return R.REASON_SYNC_ABOVE_MAX
        if cfg["post_count"] > POST_MAX:
            return R.REASON_POST_ABOVE_MAX
        return R.REASON_NONE

    def _log_serr(self, cause: int, addr: int):
        if self.serr is None:
            self.serr = (cause, addr, self.time)
        self.serr_count = min(self.serr_count + 1, mask(16))

    def _write(self, access):
        """A write in its S1 cycle: (arm, disarm, sw_trig, clear, commit, error cause)."""
        addr, data = access.addr, access.wdata
        arm = disarm = sw_trig = clear = commit = False
        cause = 0
        if addr in R.FIXED_WRITE:
            if addr == R.REG_COMMAND:
                code = data & 0xF
                if code == R.CMD_COMMIT:
                    commit = True
                    reason = self._validate(self.staged)
                    if reason == R.REASON_NONE:
                        # lands at the end of the command's cycle: the E stage of that cycle
                        # still works under the old copy
                        self.active_next = dict(self.staged)
                        self.commit_state = R.COMMIT_LANDED
                        self.commit_count = min(self.commit_count + 1, mask(16))
                    else:
                        self.commit_state = R.COMMIT_REJECTED
                        self.reject_err = 1
                    self.commit_reason = reason
                elif code == R.CMD_CANCEL:
                    pass  # nothing is ever pending
                elif code == R.CMD_CLEAR:
                    clear = True
                elif code == R.CMD_ARM:
                    arm = True
                elif code == R.CMD_SW_TRIGGER:
                    sw_trig = True
                else:
                    cause = R.SERR_WR_BAD_COMMAND
            elif addr == R.REG_IRQ_ENABLE:
                self.irq_enable = data & mask(R.NUM_IRQ)
            elif addr == R.REG_IRQ_PENDING:
                self.irq_pending &= ~data & mask(R.NUM_IRQ)
            elif addr == R.REG_DISARM:
                disarm = bool(data & 1)
            elif addr == R.REG_TIME_LOAD_LO:
                self.load_lo = data
            elif addr == R.REG_TIME_LOAD_HI:
                self.time_load = (data << 32) | self.load_lo
            elif addr == R.REG_FAULT_STICKY:
                self.sticky &= ~data & mask(R.NUM_EVENTS)
        elif addr in R.FIXED_READ or R.CFG_ACTIVE <= addr < R.CFG_ACTIVE + 0x100 and (
                addr - R.CFG_ACTIVE) in R.CFG_OFFSETS or self._in_window(addr):
            cause = R.SERR_WR_READ_ONLY
        elif R.CFG_STAGED <= addr < R.CFG_STAGED + 0x100 and (addr - R.CFG_STAGED) in \
                R.CFG_OFFSETS:
            offset = addr - R.CFG_STAGED
            if offset == R.CFG_SYNC_WORDS:
                self.staged["sync_words"] = data & 0xFFFF
            elif offset == R.CFG_POST_COUNT:
                self.staged["post_count"] = data
            else:
                self.staged["trig_in_en"] = data & 1
                self.staged["fault_en"] = (data >> 8) & 3
        else:
            cause = R.SERR_WR_UNMAPPED
        if clear:
            self.serr = None
            self.serr_count = 0
            self.commit_count = 0
            self.reject_err = 0
        if cause:
            self._log_serr(cause, addr)
        return arm, disarm, sw_trig, clear, commit, cause

    def _in_window(self, addr: int) -> bool:
        table = self.table
        return table.hist_base <= addr < table.hist_base + table.ring_words * table.reg_words

    def _cfg_word(self, cfg, offset: int) -> int:
        if offset == R.CFG_SYNC_WORDS:
            return cfg["sync_words"] & 0xFFFF
        if offset == R.CFG_POST_COUNT:
            return cfg["post_count"] & mask(32)
        return cfg["trig_in_en"] | (cfg["fault_en"] << 8)

    def status_word(self) -> int:
        ring = self.ring
        return (self.state | (self.fault_o << 8) | (int(self.fv is not None) << 9)
                | (int(self.placed) << 10) | (int(bool(ring.syncs)) << 11)
                | (self.stop_cause << 12) | (int(ring.count > self.table.ring_words) << 14)
                | (int(self.draining()) << 15))

    def _read(self, addr: int) -> dict:
        """A read in its S1 cycle: value, err, care mask and error cause."""
        table = self.table
        ring = self.ring
        capturing = self.state in (R.PRE, R.POST)
        moving = 0 if capturing else 0xFFFF_FFFF
        value, care, cause = 0, 0xFFFF_FFFF, 0
        if self._in_window(addr):
            offset = addr - table.hist_base
            index, word = divmod(offset, table.reg_words)
            if capturing:
                cause = R.SERR_RD_HIST_RUNNING
            elif index >= ring.valid():
                cause = R.SERR_RD_HIST_RANGE
            else:
                value = (ring.index_word(index) >> (32 * word)) & mask(32)
        elif R.CFG_STAGED <= addr < R.CFG_STAGED + 0x100 and (addr - R.CFG_STAGED) in \
                R.CFG_OFFSETS:
            value = self._cfg_word(self.staged, addr - R.CFG_STAGED)
        elif R.CFG_ACTIVE <= addr < R.CFG_ACTIVE + 0x100 and (addr - R.CFG_ACTIVE) in \
                R.CFG_OFFSETS:
            value = self._cfg_word(self.active, addr - R.CFG_ACTIVE)
        elif addr in R.FIXED_READ:
            if addr == R.REG_MAGIC:
                value = R.MAGIC
            elif addr == R.REG_VERSION:
                value = R.VERSION
            elif addr == R.REG_PARAM:
                value = table.record_w | (table.nf << 16) | ((table.word_w // 32) << 24)
            elif addr == R.REG_PARAM_RING:
                value = table.ring_words
            elif addr == R.REG_PARAM_HIST_BASE:
                value = table.hist_base
            elif addr == R.REG_PARAM_SYNC:
                value = table.sync_min | (table.sync_max << 16)
            elif addr == R.REG_PARAM_POST:
                value = POST_MAX
            elif addr == R.REG_IRQ_ENABLE:
                value = self.irq_enable
            elif addr == R.REG_IRQ_PENDING:
                value = self.irq_pending
            elif addr == R.REG_STATUS:
                value = self.status_word()
                # state, fault_o, first event, placed and the stop cause are exact; the
                # ring's bits move while capturing
                care = 0xB7FF if capturing else 0xFFFF_FFFF
            elif addr == R.REG_HIST_VALID:
                value, care = ring.valid(), moving
            elif addr == R.REG_HIST_WPTR:
                value, care = ring.wptr(), moving
            elif addr == R.REG_HIST_TRIG:
                if self.placed and ring.trig is not None:
                    value = ((ring.trig[0] - ring.oldest()) | (ring.trig[1] << 16)
                             | (1 << 31))
                    care = moving
                else:
                    care = 1 << 31
            elif addr == R.REG_TIMESTAMP:
                value = self.time & mask(32)
                self.ts_hi = self.time >> 32
            elif addr == R.REG_TIMESTAMP_HI:
                value = self.ts_hi
            elif addr == R.REG_TIME_LOAD_LO:
                value = self.load_lo
            elif addr == R.REG_COMMIT_STATUS:
                value = self.commit_state | (self.commit_reason << 8) | (self.reject_err << 16)
            elif addr == R.REG_COMMIT_COUNT:
                value = self.commit_count
            elif addr == R.REG_SYNC_OLDEST:
                if ring.syncs:
                    word, bit = ring.syncs[0]
                    value = (word - ring.oldest()) | (bit << 16) | (1 << 31)
                    care = moving
                else:
                    # No sync point held: only [31] = 0 is fixed; the index and bit fields
                    # are valid only while [31] is set (after an empty capture from reset
                    # they show the sync table's unreset entry).
                    care = (1 << 31) & moving
            elif addr == R.REG_TAIL_BITS:
                value, care = ring.tail, moving
            elif addr == R.REG_RECORDS_IN:
                value, care = self.records, moving
            elif addr == R.REG_CYCLES_IN:
                value, care = self.cycles_in, moving
            elif addr == R.REG_WORDS_WRITTEN:
                value, care = min(ring.count, mask(32)), moving
            elif addr == R.REG_POST_LEFT:
                value, care = self.post_left, moving
            elif addr == R.REG_FAULT_STICKY:
                value = self.sticky
            elif addr == R.REG_FV_INFO:
                value = (self.fv[0] | (1 << 31)) if self.fv else 0
            elif addr == R.REG_FV_WORDS:
                value = self.fv[1] if self.fv else 0
            elif addr == R.REG_FV_TIME:
                fv_time = self.fv[2] if self.fv else 0
                value = fv_time & mask(32)
                self.fv_hi = fv_time >> 32
            elif addr == R.REG_FV_TIME_HI:
                value = self.fv_hi
            elif addr == R.REG_SERR_INFO:
                value = ((self.serr[0] if self.serr else 0) | (self.serr_count << 16))
            elif addr == R.REG_SERR_ADDR:
                value = self.serr[1] if self.serr else 0
            elif addr == R.REG_SERR_TIME:
                serr_time = self.serr[2] if self.serr else 0
                value = serr_time & mask(32)
                self.serr_hi = serr_time >> 32
            elif addr == R.REG_SERR_TIME_HI:
                value = self.serr_hi
            elif addr in (R.REG_FAULT_COUNT0, R.REG_FAULT_COUNT0 + 1):
                value = self.counters[addr - R.REG_FAULT_COUNT0]
            elif R.REG_FIELD0 <= addr < R.REG_FIELD0 + 16:
                value = table.field_reg(addr - R.REG_FIELD0)
            else:
                value = 0  # write-only registers read 0
        else:
            cause = R.SERR_RD_UNMAPPED
        if cause:
            self._log_serr(cause, addr)
            return {"value": 0, "err": 1, "care": 0xFFFF_FFFF, "cause": cause}
        return {"value": value, "err": 0, "care": care, "cause": 0}
