"""Cycle model of the whole checker: rules, status, history, configuration, register map.

Cycle k is the k-th DFI clock after rst_ni is released (the release cycle is 0). Pins cycle N
is checked in E cycle N + 2; trig_o and fault_o show E cycle E's outcome in E + 1. A register
access handshaken in cycle R acts in S1 = R + 1 and a read is answered in R + 4.

The history's trigger of E cycle N + 2 (an enabled fault, the tapped trig_i of pins cycle N, or
a SW_TRIGGER whose S1 cycle is N + 2) takes trig_in_en and freeze_count from the set the
commands of pins cycle N were checked under: the copy active in their D cycle N + 1.
"""

from dataclasses import dataclass

from .defs import NUM_FAULTS, Config, default_config
from .rules import RulesModel, first_violation

MASK32 = 0xFFFF_FFFF
MAGIC = 0x4444_5233
VERSION = 0x0001_0000
RECORDING, POST, FROZEN = range(3)
C_NONE, C_PENDING, C_LANDED, C_REJECTED, C_CANCELLED = range(5)
RD_UNMAPPED, RD_HIST_RUNNING, RD_HIST_RANGE, WR_UNMAPPED, WR_READ_ONLY, WR_STAGED_LOCKED, \
    WR_BAD_COMMAND = range(1, 8)
CMD_COMMIT, CMD_CANCEL, CMD_CLEAR, CMD_REARM, CMD_SW_TRIGGER = range(1, 6)
IRQ_FAULT, IRQ_HIST_FROZEN, IRQ_COMMIT_LANDED, IRQ_COMMIT_REJECTED, IRQ_SLAVE_ERROR = range(5)

REG_MAGIC, REG_VERSION, REG_PARAM, REG_PARAM_DEPTH, REG_PARAM_HIST_BASE, REG_PARAM_CODES = \
    range(6)
REG_COMMAND, REG_IRQ_ENABLE, REG_IRQ_PENDING = 0x10, 0x11, 0x12
REG_STATUS, REG_HIST_VALID, REG_HIST_WPTR, REG_HIST_TRIG = 0x20, 0x21, 0x22, 0x23
REG_TIMESTAMP, REG_TIMESTAMP_HI, REG_TIME_LOAD_LO, REG_TIME_LOAD_HI = 0x24, 0x25, 0x26, 0x27
REG_COMMIT_STATUS, REG_COMMIT_COUNT = 0x28, 0x29
REG_FAULT_STICKY, REG_FV_INFO, REG_FV_ADDR, REG_FV_SHORTFALL = 0x30, 0x31, 0x32, 0x33
REG_FV_TIME, REG_FV_TIME_HI = 0x34, 0x35
REG_SERR_INFO, REG_SERR_ADDR, REG_SERR_TIME, REG_SERR_TIME_HI = 0x38, 0x39, 0x3A, 0x3B
REG_FAULT_COUNT0 = 0x40
CFG_STAGED, CFG_ACTIVE = 0x100, 0x200
CFG_FAULT_EN, CFG_CTRL, CFG_MODE, CFG_LIMIT0 = 0x00, 0x01, 0x02, 0x10
LIMIT_NAMES = Config().limit_names()
NWR_VALUES = (5, 6, 7, 8, 10, 12, 14, 16)
# nCK floors of the DDR3 SDRAM Standard, section 13.3 (tREFI's is the checker's own), in the
# order of their reason codes 30 to 44.
LIMIT_FLOORS = (("t_rtp", 4), ("t_rrd", 4), ("t_ccd", 4), ("t_wtr", 4), ("t_mrd", 4),
                ("t_mod", 12), ("t_zqinit", 512), ("t_zqoper", 256), ("t_zqcs", 64),
                ("t_xp", 3), ("t_xs", 5), ("t_xsdll", 512), ("t_cke", 3), ("t_ckesr", 4),
                ("t_refi", 4))
# CAS latencies of the speed bins at each CAS write latency (section 13.2); CWL 11 and 12 have
# none.
CL_OF_CWL = {5: (5, 6), 6: (6, 7, 8), 7: (7, 8, 9, 10), 8: (8, 9, 10, 11), 9: (10, 11, 12, 13),
             10: (11, 12, 13, 14)}
REASON_CODES = 48


def entry_words(phases: int) -> int:
    return 4 if phases == 1 else 8


def hist_base(depth: int, phases: int) -> int:
    return max(0x1000, depth * entry_words(phases))


def cfg_words(cfg: Config) -> dict:
    """Configuration region offset -> word."""
    words = {CFG_FAULT_EN: cfg.fault_en,
             CFG_CTRL: cfg.trig_in_en | (cfg.freeze_count << 16),
             CFG_MODE: (cfg.bl_mode | (cfg.al_mode << 4) | (cfg.cl << 8) | (cfg.cwl << 16)
                        | (cfg.nwr << 24))}
    for index, name in enumerate(LIMIT_NAMES):
        words[CFG_LIMIT0 + index] = getattr(cfg, name)
    return words


def cfg_write(cfg: Config, offset: int, word: int) -> Config:
    """The staged copy after a write of `word` at a mapped offset (fields stored as written)."""
    if offset == CFG_FAULT_EN:
        return cfg.copy(fault_en=word & ((1 << NUM_FAULTS) - 1))
    if offset == CFG_CTRL:
        return cfg.copy(trig_in_en=word & 1, freeze_count=(word >> 16) & 0xFFFF)
    if offset == CFG_MODE:
        return cfg.copy(bl_mode=word & 3, al_mode=(word >> 4) & 3, cl=(word >> 8) & 0x1F,
                        cwl=(word >> 16) & 0x1F, nwr=(word >> 24) & 0x1F)
    index = offset - CFG_LIMIT0
    name = LIMIT_NAMES[index]
    bits = 16 if name == "t_refi" else 10
    return cfg.copy(**{name: word & ((1 << bits) - 1)})


def cfg_mapped(offset: int) -> bool:
    return offset in (CFG_FAULT_EN, CFG_CTRL, CFG_MODE) or \
        CFG_LIMIT0 <= offset < CFG_LIMIT0 + len(LIMIT_NAMES)


def validate(cfg: Config, hist_depth: int) -> int:
    """Lowest failing reason code, 0 when valid (status.rst, validation of the staged copy)."""
    if cfg.freeze_count > hist_depth - 1:
        return 1
    if cfg.bl_mode == 3:
        return 2
    if not 5 <= cfg.cl <= 16:
        return 3
    if not 5 <= cfg.cwl <= 12:
        return 4
    if cfg.al_mode == 3:
        return 5
    if cfg.nwr not in NWR_VALUES:
        return 6
    for index, name in enumerate(LIMIT_NAMES):
        if getattr(cfg, name) == 0:
            return 7 + index
    if cfg.t_refi <= cfg.t_rfc:
        return 29
    for index, (name, floor) in enumerate(LIMIT_FLOORS):
        if getattr(cfg, name) < floor:
            return 30 + index
    if cfg.cl not in CL_OF_CWL.get(cfg.cwl, ()):
        return 45
    if cfg.t_rc < cfg.t_ras + cfg.t_rp:
        return 46
    if cfg.t_xs <= cfg.t_rfc:
        return 47
    if cfg.t_faw < cfg.t_rrd:
        return 48
    return 0


def cfg_offset(name: str) -> int:
    """Configuration region offset of the word holding field `name`."""
    if name == "fault_en":
        return CFG_FAULT_EN
    if name in ("trig_in_en", "freeze_count"):
        return CFG_CTRL
    if name in ("bl_mode", "al_mode", "cl", "cwl", "nwr"):
        return CFG_MODE
    return CFG_LIMIT0 + LIMIT_NAMES.index(name)


@dataclass
class Record:
    code: int
    rank: int
    bank: int
    cmd: int
    slot: int
    addr: int
    shortfall: int
    time: int


@dataclass
class Access:
    """A register access handshaken in some cycle; acts in its S1 cycle."""
    write: bool
    addr: int
    wdata: int = 0
    id: int = 0


@dataclass
class Response:
    cycle: int  # cycle with rvalid high
    rdata: int
    id: int
    err: int


class CheckerModel:
    def __init__(self, phases: int, ranks: int, row_w: int = 16, hist_depth: int = 64):
        self.phases = phases
        self.ranks = ranks
        self.row_w = row_w
        self.depth = hist_depth
        self.words = entry_words(phases)
        self.base = hist_base(hist_depth, phases)
        self.reset()

    def reset(self):
        self.rules = RulesModel(self.phases, self.ranks)
        self.cycle = 0
        self.time = 0
        self.staged = default_config(self.depth)
        self.active = default_config(self.depth)
        self.commit_state = C_NONE
        self.reason = 0
        self.reject_err = 0
        self.land_count = 0
        self.sticky = 0
        self.counts = [0] * NUM_FAULTS
        self.record = None
        self.irq_enable = 0
        self.irq_pending = 0
        self.serr = None  # (cause, addr, time)
        self.serr_count = 0
        self.time_load_lo = 0
        self.latch = {REG_TIMESTAMP_HI: 0, REG_FV_TIME_HI: 0, REG_SERR_TIME_HI: 0}
        self.hist_state = RECORDING
        self.entries = []  # (sequence, words)
        self.written = 0
        self.post_left = 0
        self.trig_seq = None
        # per pins cycle: (decoded, enabled faults, violation, trig_i, set of the D cycle)
        self.pending_e = []
        self.cfg_of_pins = []
        self.outputs = []  # per cycle: (trig_o, fault_o, irq_o) visible in that cycle
        self.responses = []
        self.fault_pin = 0
        self.trig_pin = 0
        self.irq_pin = 0
        self.prev_pins = None
        self._time_load = None
        self._hist_irq = 0
        self.last_e = None

    # ---------------------------------------------------------------------------------------
    def step(self, slots, reset_n: int, trig_i: int, access: Access | None):
        """Advance one cycle: pins of this cycle, the access handshaken in the previous cycle
        (in S1 now). Returns the (trig_o, fault_o, irq_o) the design shows in the next cycle."""
        active_now = self.active  # the active copy during this cycle
        # Stage E of pins cycle - 2 runs now (its D stage ran in the previous cycle).
        e_item = None
        if self.pending_e and self.pending_e[-1][0] == self.cycle - 2:
            e_item = self.pending_e[-1][1:]
        sw_trigger = clear = rearm = False
        sticky_clr = 0
        irq_events = 0
        if access is not None:
            sw_trigger, clear, rearm, sticky_clr, irq_events, _ = self._s1(access)
        # Stage D of the previous pins cycle runs now, under the copy active in this cycle.
        if self.prev_pins is not None:
            prev_slots, prev_reset_n, prev_trig = self.prev_pins
            decoded, raw, viols = self.rules.step(prev_slots, prev_reset_n, active_now)
            self.pending_e.append((self.cycle - 1, decoded, raw & active_now.fault_en,
                                   first_violation(viols, active_now.fault_en), prev_trig,
                                   active_now))
            self.pending_e = self.pending_e[-3:]
        self.prev_pins = (slots, reset_n, trig_i)
        fault_now = 0
        if e_item is not None:
            decoded, enabled, viol, trig_tap, checked_under = e_item
            fault_now = enabled
            self._status(enabled, viol, decoded, clear, sticky_clr)
            # trig_in_en and freeze_count of the set this E cycle's commands were checked
            # under (their D cycle's), also for a SW_TRIGGER in this S1 cycle.
            trigger = bool(enabled) or bool(trig_tap and checked_under.trig_in_en) \
                or sw_trigger
            marked = any(d.valid for d in decoded)
            self._history(decoded, marked, trigger, rearm, checked_under)
        else:
            # The first two cycles after rst_ni: no D cycle yet, the reset set active.
            self._status(0, None, None, clear, sticky_clr)
            self._history(None, False, sw_trigger, rearm, active_now)
        self.last_e = None if e_item is None else e_item[:4]
        if fault_now:
            irq_events |= 1 << IRQ_FAULT
        # Outputs of the next cycle.
        self.trig_pin = int(bool(fault_now) or sw_trigger)
        self.fault_pin = int(bool(self.sticky & active_now.fault_en))
        self.irq_pending |= irq_events | self._hist_irq
        self.irq_pin = int(bool(self.irq_pending & self.irq_enable))
        self.cycle += 1
        self.time = (self.time + 1) & ((1 << 64) - 1) if self._time_load is None \
            else self._time_load
        self._time_load = None
        return self.trig_pin, self.fault_pin, self.irq_pin

    # ---------------------------------------------------------------------------------------
    def _status(self, enabled, viol, decoded, clear, sticky_clr):
        if clear:
            self.sticky = 0
            self.counts = [0] * NUM_FAULTS
            self.record = None
        self.sticky &= ~sticky_clr
        self.sticky |= enabled
        for code in range(NUM_FAULTS):
            if (enabled >> code) & 1:
                self.counts[code] = min(self.counts[code] + 1, 0xFFFF)
        if enabled and self.record is None:
            dec = decoded[viol.slot]
            self.record = Record(viol.code, viol.rank, dec.bank, dec.cmd, viol.slot, dec.addr,
                                 viol.shortfall, (self.time * self.phases + viol.slot)
                                 & ((1 << 64) - 1))

    def _history(self, decoded, marked, trigger, rearm, trig_cfg):
        self._hist_irq = 0
        if rearm:
            self.hist_state = RECORDING
            self.entries = []
            self.written = 0
            self.trig_seq = None
            return
        write = marked and self.hist_state in (RECORDING, POST)
        if write:
            words = [self.time & MASK32, self.time >> 32]
            words += [d.pack_history() for d in decoded]
            cke_word = 0
            for slot, dec in enumerate(decoded):
                cke_word |= (dec.cke & 0xF) << (4 * slot)
            words.append(cke_word)
            words += [0] * (self.words - len(words))
            self.entries.append((self.written, words))
            self.entries = self.entries[-self.depth:]
            self.written += 1
        if self.hist_state == RECORDING and trigger:
            self.trig_seq = self.written - 1 if write else self.written
            if trig_cfg.freeze_count == 0:
                self.hist_state = FROZEN
                self._hist_irq = 1 << IRQ_HIST_FROZEN
            else:
                self.hist_state = POST
                self.post_left = trig_cfg.freeze_count
        elif self.hist_state == POST and write:
            self.post_left -= 1
            if self.post_left == 0:
                self.hist_state = FROZEN
                self._hist_irq = 1 << IRQ_HIST_FROZEN

    def hist_valid(self) -> int:
        return len(self.entries)

    def hist_trig_index(self) -> int:
        if self.trig_seq is None or not self.entries:
            return len(self.entries)
        oldest = self.entries[0][0]
        return min(max(self.trig_seq - oldest, 0), len(self.entries))

    # ---------------------------------------------------------------------------------------
    def _log_error(self, cause: int, addr: int):
        if self.serr is None:
            self.serr = (cause, addr, self.time)
        self.serr_count = min(self.serr_count + 1, 0xFFFF)
        return 1 << IRQ_SLAVE_ERROR

    def _s1(self, access: Access):
        """Decode of an access in its S1 cycle: actions, and the read's response."""
        sw_trigger = clear = rearm = False
        sticky_clr = 0
        irq = 0
        addr = access.addr
        if access.write:
            cause = self._write_cause(addr)
            if cause:
                irq |= self._log_error(cause, addr)
                return sw_trigger, clear, rearm, sticky_clr, irq, None
            word = access.wdata & MASK32
            if addr == REG_COMMAND:
                code = word & 0xF
                if code == CMD_COMMIT:
                    irq |= self._commit()
                elif code == CMD_CANCEL:
                    pass
                elif code == CMD_CLEAR:
                    clear = True
                    self.land_count = 0
                    self.reject_err = 0
                    self.serr = None
                    self.serr_count = 0
                elif code == CMD_REARM:
                    rearm = True
                elif code == CMD_SW_TRIGGER:
                    sw_trigger = True
                else:
                    irq |= self._log_error(WR_BAD_COMMAND, addr)
            elif addr == REG_IRQ_ENABLE:
                self.irq_enable = word & 0x1F
            elif addr == REG_IRQ_PENDING:
                self.irq_pending &= ~(word & 0x1F)
            elif addr == REG_TIME_LOAD_LO:
                self.time_load_lo = word
            elif addr == REG_TIME_LOAD_HI:
                self._time_load = (word << 32) | self.time_load_lo
            elif addr == REG_FAULT_STICKY:
                sticky_clr = word & ((1 << NUM_FAULTS) - 1)
            elif CFG_STAGED <= addr < CFG_STAGED + 0x100:
                self.staged = cfg_write(self.staged, addr - CFG_STAGED, word)
            return sw_trigger, clear, rearm, sticky_clr, irq, None
        value, cause = self._read(addr)
        if cause:
            irq |= self._log_error(cause, addr)
        self.responses.append(Response(self.cycle + 3, 0 if cause else value, access.id,
                                       int(bool(cause))))
        return sw_trigger, clear, rearm, sticky_clr, irq, value

    def _commit(self) -> int:
        reason = validate(self.staged, self.depth)
        if reason:
            self.commit_state = C_REJECTED
            self.reason = reason
            self.reject_err = 1
            return 1 << IRQ_COMMIT_REJECTED
        self.active = self.staged.copy()
        self.commit_state = C_LANDED
        self.reason = 0
        self.land_count = min(self.land_count + 1, 0xFFFF)
        return 1 << IRQ_COMMIT_LANDED

    def _write_cause(self, addr: int) -> int:
        fixed_rw = (REG_COMMAND, REG_IRQ_ENABLE, REG_IRQ_PENDING, REG_TIME_LOAD_LO,
                    REG_TIME_LOAD_HI, REG_FAULT_STICKY)
        if addr in fixed_rw:
            return 0
        if addr in self._fixed_readable():
            return WR_READ_ONLY
        if CFG_STAGED <= addr < CFG_STAGED + 0x100:
            return 0 if cfg_mapped(addr - CFG_STAGED) else WR_UNMAPPED
        if CFG_ACTIVE <= addr < CFG_ACTIVE + 0x100 and cfg_mapped(addr - CFG_ACTIVE):
            return WR_READ_ONLY
        if self.base <= addr < self.base + self.depth * self.words:
            return WR_READ_ONLY
        return WR_UNMAPPED

    def _fixed_readable(self):
        return set(range(0, 6)) | set(range(0x20, 0x2A)) | set(range(0x30, 0x36)) | \
            set(range(0x38, 0x3C)) | set(range(REG_FAULT_COUNT0, REG_FAULT_COUNT0 + NUM_FAULTS))

    def _read(self, addr: int):
        """(value, error cause) of a read in its S1 cycle."""
        rec = self.record
        fixed = {
            REG_MAGIC: MAGIC, REG_VERSION: VERSION,
            REG_PARAM: self.phases | (self.ranks << 8) | (self.row_w << 16) | (self.words << 24),
            REG_PARAM_DEPTH: self.depth, REG_PARAM_HIST_BASE: self.base,
            REG_PARAM_CODES: NUM_FAULTS | (16 << 8) | (REASON_CODES << 16),
            REG_COMMAND: 0, REG_IRQ_ENABLE: self.irq_enable, REG_IRQ_PENDING: self.irq_pending,
            REG_STATUS: (self.hist_state | (self.fault_pin << 8)
                         | (int(rec is not None) << 9) | (int(self.trig_seq is not None) << 10)),
            REG_HIST_VALID: self.hist_valid(), REG_HIST_WPTR: self.written % self.depth,
            REG_HIST_TRIG: self.hist_trig_index() | (int(self.trig_seq is not None) << 31),
            REG_TIMESTAMP: self.time & MASK32,
            REG_TIMESTAMP_HI: self.latch[REG_TIMESTAMP_HI],
            REG_TIME_LOAD_LO: self.time_load_lo, REG_TIME_LOAD_HI: 0,
            REG_COMMIT_STATUS: self.commit_state | (self.reason << 8) | (self.reject_err << 16),
            REG_COMMIT_COUNT: self.land_count,
            REG_FAULT_STICKY: self.sticky,
            REG_FV_INFO: 0 if rec is None else (rec.code | (rec.rank << 8) | (rec.bank << 12)
                                                | (rec.cmd << 16) | (rec.slot << 20) | (1 << 31)),
            REG_FV_ADDR: 0 if rec is None else rec.addr,
            REG_FV_SHORTFALL: 0 if rec is None else rec.shortfall,
            REG_FV_TIME: 0 if rec is None else rec.time & MASK32,
            REG_FV_TIME_HI: self.latch[REG_FV_TIME_HI],
            REG_SERR_INFO: (0 if self.serr is None else self.serr[0]) | (self.serr_count << 16),
            REG_SERR_ADDR: 0 if self.serr is None else self.serr[1],
            REG_SERR_TIME: 0 if self.serr is None else self.serr[2] & MASK32,
            REG_SERR_TIME_HI: self.latch[REG_SERR_TIME_HI],
        }
        for code in range(NUM_FAULTS):
            fixed[REG_FAULT_COUNT0 + code] = self.counts[code]
        if addr in fixed:
            value = fixed[addr]
            if addr == REG_TIMESTAMP:
                self.latch[REG_TIMESTAMP_HI] = self.time >> 32
            elif addr == REG_FV_TIME:
                self.latch[REG_FV_TIME_HI] = 0 if rec is None else rec.time >> 32
            elif addr == REG_SERR_TIME:
                self.latch[REG_SERR_TIME_HI] = 0 if self.serr is None else self.serr[2] >> 32
            return value & MASK32, 0
        for region, cfg in ((CFG_STAGED, self.staged), (CFG_ACTIVE, self.active)):
            if region <= addr < region + 0x100:
                words = cfg_words(cfg)
                offset = addr - region
                if offset in words:
                    return words[offset], 0
                return 0, RD_UNMAPPED
        if self.base <= addr < self.base + self.depth * self.words:
            if self.hist_state != FROZEN:
                return 0, RD_HIST_RUNNING
            index, word = divmod(addr - self.base, self.words)
            if index >= len(self.entries):
                return 0, RD_HIST_RANGE
            return self.entries[index][1][word], 0
        return 0, RD_UNMAPPED

