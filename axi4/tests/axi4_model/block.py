"""Cycle model of the whole axi4_checker: tap, E stage, status banks, history ring,
configuration shadow, register port and time base, with every output per cycle."""

from dataclasses import dataclass, field

from . import defs as D
from .checker import Checker, EResult, idle_pins, copy_pins

MASK32 = 0xFFFF_FFFF
COUNT_MAX = 0xFFFF


@dataclass
class Access:
    write: bool
    addr: int
    wdata: int = 0
    id: int = 0
    tag: int = 0


@dataclass
class Response:
    cycle: int
    rdata: int
    id: int
    err: int
    tag: int = 0


@dataclass
class Record:
    code: int
    channel: int
    id: int
    addr: int
    beat: int
    time: int


@dataclass
class EW:
    """The E/W registers of one E cycle."""
    res: EResult = field(default_factory=EResult)
    enabled: int = 0
    entry: list = None  # history entry words, None when the cycle writes none
    ring_trig: bool = False
    sw_trig: bool = False
    time: int = 0
    fault_en: int = 0  # the E cycle's enables: the W stage works under the E cycle's set
    freeze_count: int = 0  # the E cycle's count: a trigger of this cycle freezes after it


class Ring:
    """cmn_hist_ring in entry-sequence terms."""

    def __init__(self, depth: int):
        self.depth = depth
        self.rearm()

    def rearm(self):
        self.state = D.HIST_RECORDING
        self.entries = {}  # sequence number -> words
        self.seq = 0
        self.remaining = 0
        self.trig_placed = False
        self.trig_seq = 0

    @property
    def valid(self) -> int:
        return min(self.seq, self.depth)

    @property
    def wptr(self) -> int:
        return self.seq % self.depth

    @property
    def trig_index(self) -> int:
        if not self.trig_placed:
            return self.valid
        return self.trig_seq - (self.seq - self.valid)

    def entry(self, index: int) -> list:
        return self.entries[self.seq - self.valid + index]

    def cycle(self, write, words, trig, rearm, freeze_count) -> bool:
        """One ring cycle; returns True in the cycle of entry into FROZEN."""
        if rearm:
            self.rearm()
            return False
        seq_before = self.seq
        if write and self.state != D.HIST_FROZEN:
            self.entries[self.seq] = words
            self.entries.pop(self.seq - self.depth, None)
            self.seq += 1
        if self.state == D.HIST_RECORDING:
            if trig:
                self.trig_placed = True
                self.trig_seq = seq_before
                if freeze_count == 0:
                    self.state = D.HIST_FROZEN
                    return True
                self.state = D.HIST_POST
                self.remaining = freeze_count
        elif self.state == D.HIST_POST and write:
            self.remaining -= 1
            if self.remaining == 0:
                self.state = D.HIST_FROZEN
                return True
        return False


class Block:
    def __init__(self, params: D.Params):
        self.p = params
        self.checker = Checker(params)
        self.ring = Ring(params.HIST_DEPTH)
        self.reset()

    # -- the block's own reset: cycle 0 is the cycle in which rst_ni is released -------------
    def reset(self, aresetn: int = 0):
        """rst_ni released. `aresetn` is the pin's ARESETn in the last cycle of the reset: the
        tap's ARESETn flop takes the pin at every edge, also while rst_ni is low; every other
        tap control flop is reset (no VALID)."""
        p = self.p
        self.checker.reset(aresetn)
        self.ring.rearm()
        self.cycle = 0
        self.time = 0
        self.tap = idle_pins(aresetn=aresetn)
        self.ew = EW()
        self.trig_o = 0
        self.fault_o = 0
        self.irq_o = 0
        self.sticky = 0
        self.counts = [0] * D.NUM_FAULTS
        self.record = None
        self.cap_sticky = 0
        self.cap_counts = [0] * D.NUM_CAPS
        self.unplaced = 0
        self.staged = D.default_config(p.HIST_DEPTH)
        self.active = self.staged
        self.commit_state = D.COMMIT_NONE
        self.reason = 0
        self.reject_err = 0
        self.land_count = 0
        self.irq_enable = 0
        self.irq_pending = 0
        self.serr = None  # (cause, addr, time)
        self.serr_count = 0
        self.load_lo = 0
        self.latch_ts = 0
        self.latch_fv = 0
        self.latch_serr = 0
        self.s1 = None
        self.responses = []  # scheduled, in order
        self.last_e = None

    # -- what the design shows in the current cycle -------------------------------------------
    def gnt(self) -> int:
        return int(self.cycle >= 1)

    def pins_out(self) -> tuple:
        return self.trig_o, self.fault_o, self.irq_o

    def response_now(self):
        if self.responses and self.responses[0].cycle == self.cycle:
            return self.responses[0]
        return None

    # -- one cycle ----------------------------------------------------------------------------
    def step(self, pins: dict, request=None):
        """Advance one cycle with `pins` on the watched interface and `request` (an Access
        presented on the register port, or None). Returns the response issued this cycle."""
        p = self.p
        now = self.time
        rsp = self.response_now()
        if rsp is not None:
            self.responses.pop(0)

        # S1 of the access handshaken in the previous cycle
        access = self.s1
        cmd = 0
        write_action = None
        serr_event = None
        if access is not None and not access.write:
            value, cause = self.read_value(access.addr, now)
            if cause:
                serr_event = (cause, access.addr)
                value = 0
            self.responses.append(Response(self.cycle + D.READ_LATENCY - 1, value, access.id,
                                           int(bool(cause)), access.tag))
        elif access is not None:
            cause, write_action = self.decode_write(access.addr, access.wdata)
            if cause:
                serr_event = (cause, access.addr)
                write_action = None
            elif write_action[0] == "cmd":
                cmd = write_action[1]

        # E stage: the tap holds the pins of the previous cycle
        res = self.checker.step(self.tap, self.active, self.cycle - 1)
        if cmd == D.CMD_SYNC:
            self.checker.sync()  # at the end of the S1 cycle's E cycle
        enabled = res.vector() & self.active.fault_en
        new_ew = EW(res=res, enabled=enabled, time=now, sw_trig=(cmd == D.CMD_SW_TRIGGER),
                    fault_en=self.active.fault_en, freeze_count=self.active.freeze_count)
        new_ew.ring_trig = bool(enabled) or bool(self.tap["trig"] and self.active.trig_in_en) \
            or new_ew.sw_trig
        if any(res.hs) or enabled:
            new_ew.entry = self.hist_entry(self.tap, res, enabled, now)
        self.last_e = (self.cycle - 1, res, enabled)

        # W stage: status banks on the E/W registers of the previous E cycle
        ew = self.ew
        clear = cmd == D.CMD_CLEAR
        sticky_clr = 0
        cap_clr = 0
        if write_action and write_action[0] == "sticky_lo":
            sticky_clr = write_action[1]
        if write_action and write_action[0] == "sticky_hi":
            sticky_clr = (write_action[1] & 0x3FFFF) << 32
        if write_action and write_action[0] == "cap_sticky":
            cap_clr = write_action[1] & 0x7
        faults = ew.enabled
        if clear:
            self.sticky = faults
            self.counts = [(faults >> code) & 1 for code in range(D.NUM_FAULTS)]
            self.record = None
        else:
            self.sticky = (self.sticky & ~sticky_clr) | faults
            for code in range(D.NUM_FAULTS):
                if (faults >> code) & 1:
                    self.counts[code] = min(COUNT_MAX, self.counts[code] + 1)
        if faults and self.record is None:
            code = (faults & -faults).bit_length() - 1
            ident, addr, beat = ew.res.faults[code]
            self.record = Record(code, D.code_channel(code), ident, addr, beat, ew.time)
        caps = ew.res.caps
        if clear:
            self.cap_sticky = caps
            self.cap_counts = [(caps >> k) & 1 for k in range(D.NUM_CAPS)]
        else:
            self.cap_sticky = (self.cap_sticky & ~cap_clr) | caps
            for k in range(D.NUM_CAPS):
                if (caps >> k) & 1:
                    self.cap_counts[k] = min(COUNT_MAX, self.cap_counts[k] + 1)
        if clear:
            self.unplaced = ew.res.unplaced
        else:
            self.unplaced = min(COUNT_MAX, self.unplaced + ew.res.unplaced)
        fault_pin = int(bool(self.sticky & ew.fault_en))

        # The ring acts one cycle after the trigger's E cycle, with that cycle's count.
        frozen = self.ring.cycle(ew.entry is not None, ew.entry, ew.ring_trig,
                                 cmd == D.CMD_REARM, ew.freeze_count)

        # Configuration shadow, at the end of the S1 cycle
        irq_events = 0
        if faults:
            irq_events |= 1 << D.IRQ_FAULT
        if caps:
            irq_events |= 1 << D.IRQ_CAPACITY
        if frozen:
            irq_events |= 1 << D.IRQ_HIST_FROZEN
        if cmd == D.CMD_COMMIT:
            reason = D.validate(self.staged, p.HIST_DEPTH)
            if reason:
                self.commit_state, self.reason, self.reject_err = D.COMMIT_REJECTED, reason, 1
                irq_events |= 1 << D.IRQ_COMMIT_REJECTED
            else:
                self.active = self.staged
                self.commit_state, self.reason = D.COMMIT_LANDED, 0
                self.land_count = min(COUNT_MAX, self.land_count + 1)
                irq_events |= 1 << D.IRQ_COMMIT_LANDED
        if clear:
            self.land_count = 0
            self.reject_err = 0
        if write_action and write_action[0] == "staged":
            self.staged = D.cfg_write(self.staged, write_action[1], write_action[2])

        # Register front end: error log, interrupts, time base
        if clear:
            self.serr = None
            self.serr_count = 0
        if serr_event is not None:
            if self.serr is None:
                self.serr = (serr_event[0], serr_event[1], now)
            self.serr_count = min(COUNT_MAX, self.serr_count + 1)
            irq_events |= 1 << D.IRQ_SLAVE_ERROR
        pending = self.irq_pending
        if write_action and write_action[0] == "irq_pending":
            pending &= ~write_action[1]
        pending |= irq_events
        self.irq_pending = pending & 0x3F
        if write_action and write_action[0] == "irq_enable":
            self.irq_enable = write_action[1] & 0x3F
        next_time = (now + 1) & ((1 << 64) - 1)
        if write_action and write_action[0] == "load_lo":
            self.load_lo = write_action[1]
        if write_action and write_action[0] == "load_hi":
            next_time = (write_action[1] << 32) | self.load_lo

        # Output flops and pipeline registers
        self.trig_o = int(bool(enabled) or new_ew.sw_trig)
        self.fault_o = fault_pin
        self.irq_o = int(bool(self.irq_pending & self.irq_enable))
        self.ew = new_ew
        self.s1 = request if (request is not None and self.gnt()) else None
        self.tap = copy_pins(pins)
        self.time = next_time
        self.cycle += 1
        return rsp

    # -- history entry ------------------------------------------------------------------------
    def hist_entry(self, tap: dict, res: EResult, enabled: int, now: int) -> list:
        aw_hs, w_hs, b_hs, ar_hs, r_hs = res.hs
        flags = aw_hs | (w_hs << 1) | (b_hs << 2) | (ar_hs << 3) | (r_hs << 4)
        flags |= (tap["aresetn"] & 1) << 5
        flags |= int(bool(enabled)) << 6
        flags |= (tap["trig"] & 1) << 7
        if w_hs:
            any_set, lo, hi = res.strobe
            flags |= (tap["w"]["last"] & 1) << 8 | res.w_early << 9 | any_set << 10
            flags |= lo << 16 | hi << 24
        if b_hs:
            flags |= tap["b"]["resp"] << 11
        if r_hs:
            flags |= tap["r"]["resp"] << 13 | (tap["r"]["last"] & 1) << 15

        def ax_word(ax):
            return (ax["id"] | ax["len"] << 8 | ax["size"] << 16 | ax["burst"] << 20
                    | ax["lock"] << 24 | ax["cache"] << 28)

        word7 = 0
        if b_hs:
            word7 |= tap["b"]["id"]
        if r_hs:
            word7 |= tap["r"]["id"] << 8 | (res.r_beat & 0xFF) << 24
        if w_hs and not res.w_early:
            word7 |= (res.w_beat & 0xFF) << 16
        return [now & MASK32, now >> 32, flags,
                ax_word(tap["aw"]) if aw_hs else 0, tap["aw"]["addr"] if aw_hs else 0,
                ax_word(tap["ar"]) if ar_hs else 0, tap["ar"]["addr"] if ar_hs else 0,
                word7]

    # -- register map -------------------------------------------------------------------------
    RO_FIXED = (set(range(0x000, 0x008)) | set(range(0x020, 0x026))
                | set(range(0x028, 0x02B)) | {D.REG_UNPLACED} | set(range(0x032, 0x03C))
                | {0x03D, 0x03E, 0x03F} | set(range(0x040, 0x040 + D.NUM_FAULTS)))

    def in_window(self, addr: int) -> bool:
        base = self.p.hist_base
        return base <= addr < base + self.p.HIST_DEPTH * D.ENTRY_WORDS

    def read_value(self, addr: int, now: int) -> tuple:
        """(value, slave error cause) of a read in its S1 cycle; latches are updated."""
        p = self.p
        chk = self.checker
        rec = self.record
        if self.in_window(addr):
            if self.ring.state != D.HIST_FROZEN:
                return 0, D.RD_HIST_RUNNING
            index, word = divmod(addr - p.hist_base, D.ENTRY_WORDS)
            if index >= self.ring.valid:
                return 0, D.RD_HIST_RANGE
            return self.ring.entry(index)[word], 0
        if D.CFG_STAGED <= addr < D.CFG_STAGED + D.CFG_WORDS:
            return D.cfg_words(self.staged)[addr - D.CFG_STAGED], 0
        if D.CFG_ACTIVE <= addr < D.CFG_ACTIVE + D.CFG_WORDS:
            return D.cfg_words(self.active)[addr - D.CFG_ACTIVE], 0
        if D.REG_FAULT_COUNT0 <= addr < D.REG_FAULT_COUNT0 + D.NUM_FAULTS:
            return self.counts[addr - D.REG_FAULT_COUNT0], 0
        if D.REG_CAP_COUNT0 <= addr < D.REG_CAP_COUNT0 + D.NUM_CAPS:
            return self.cap_counts[addr - D.REG_CAP_COUNT0], 0
        ring = self.ring
        values = {
            D.REG_MAGIC: D.MAGIC,
            D.REG_VERSION: D.VERSION,
            D.REG_PARAM_WIDTHS: p.ID_W | p.ADDR_W << 8 | p.USER_W << 16 | p.bus_size << 24,
            D.REG_PARAM_DATA_W: p.DATA_W,
            D.REG_PARAM_COUNTS: p.MAX_WR | p.MAX_RD << 8 | p.EARLY_W << 16 | D.ENTRY_WORDS << 24,
            D.REG_PARAM_DEPTH: p.HIST_DEPTH,
            D.REG_PARAM_HIST_BASE: p.hist_base,
            D.REG_PARAM_CODES: D.NUM_FAULTS | 16 << 8 | 4 << 16 | D.NUM_CAPS << 24,
            D.REG_COMMAND: 0,
            D.REG_IRQ_ENABLE: self.irq_enable,
            D.REG_IRQ_PENDING: self.irq_pending,
            D.REG_STATUS: (ring.state | self.fault_o << 8 | int(rec is not None) << 9
                           | int(ring.trig_placed) << 10 | int(chk.lost) << D.STATUS_WR_LOST
                           | int(chk.rd_untracked()) << D.STATUS_RD_UNTRACKED
                           | int(chk.rd_stuck()) << D.STATUS_RD_STUCK
                           | (self.tap["aresetn"] & 1) << D.STATUS_ARESETN
                           | int(chk.unsync) << D.STATUS_UNSYNC),
            D.REG_HIST_VALID: ring.valid,
            D.REG_HIST_WPTR: ring.wptr,
            D.REG_HIST_TRIG: (ring.trig_index & 0xFFFF) | int(ring.trig_placed) << 31,
            D.REG_TIMESTAMP: now & MASK32,
            D.REG_TIMESTAMP_HI: self.latch_ts,
            D.REG_TIME_LOAD_LO: self.load_lo,
            D.REG_TIME_LOAD_HI: 0,
            D.REG_COMMIT_STATUS: self.commit_state | self.reason << 8 | self.reject_err << 16,
            D.REG_COMMIT_COUNT: self.land_count,
            D.REG_TRACK: chk.track_word(),
            D.REG_UNPLACED: self.unplaced,
            D.REG_FAULT_STICKY_LO: self.sticky & MASK32,
            D.REG_FAULT_STICKY_HI: self.sticky >> 32,
            D.REG_FV_INFO: (rec.code | rec.channel << 8 | 1 << 31) if rec else 0,
            D.REG_FV_ID: rec.id if rec else 0,
            D.REG_FV_ADDR: rec.addr if rec else 0,
            D.REG_FV_BEAT: rec.beat if rec else 0,
            D.REG_FV_TIME: (rec.time & MASK32) if rec else 0,
            D.REG_FV_TIME_HI: self.latch_fv,
            D.REG_SERR_INFO: (self.serr[0] | self.serr_count << 16) if self.serr else 0,
            D.REG_SERR_ADDR: self.serr[1] if self.serr else 0,
            D.REG_SERR_TIME: (self.serr[2] & MASK32) if self.serr else 0,
            D.REG_SERR_TIME_HI: self.latch_serr,
            D.REG_CAP_STICKY: self.cap_sticky,
        }
        if addr not in values:
            return 0, D.RD_UNMAPPED
        if addr == D.REG_TIMESTAMP:
            self.latch_ts = now >> 32
        elif addr == D.REG_FV_TIME:
            self.latch_fv = (rec.time >> 32) if rec else 0
        elif addr == D.REG_SERR_TIME:
            self.latch_serr = (self.serr[2] >> 32) if self.serr else 0
        return values[addr], 0

    def decode_write(self, addr: int, wdata: int) -> tuple:
        """(slave error cause, action) of a write in its S1 cycle."""
        wdata &= MASK32
        if addr == D.REG_COMMAND:
            cmd = wdata & 0xF
            if cmd in (D.CMD_COMMIT, D.CMD_CANCEL, D.CMD_CLEAR, D.CMD_REARM, D.CMD_SW_TRIGGER,
                       D.CMD_SYNC):
                return 0, ("cmd", cmd)
            return D.WR_BAD_COMMAND, None
        actions = {D.REG_IRQ_ENABLE: "irq_enable", D.REG_IRQ_PENDING: "irq_pending",
                   D.REG_TIME_LOAD_LO: "load_lo", D.REG_TIME_LOAD_HI: "load_hi",
                   D.REG_FAULT_STICKY_LO: "sticky_lo", D.REG_FAULT_STICKY_HI: "sticky_hi",
                   D.REG_CAP_STICKY: "cap_sticky"}
        if addr in actions:
            return 0, (actions[addr], wdata)
        if addr in self.RO_FIXED:
            return D.WR_READ_ONLY, None
        if D.CFG_STAGED <= addr < D.CFG_STAGED + D.CFG_WORDS:
            return 0, ("staged", addr - D.CFG_STAGED, wdata)
        if D.CFG_ACTIVE <= addr < D.CFG_ACTIVE + D.CFG_WORDS or self.in_window(addr):
            return D.WR_READ_ONLY, None
        return D.WR_UNMAPPED, None
