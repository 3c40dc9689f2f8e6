"""snap_chain parameters, derived values, codes, register map and configuration, as the
specification states them (doc/snap/)."""

from dataclasses import dataclass, replace

from .bits import ceil_div

MASK32 = 0xFFFF_FFFF
COUNT_MAX = 0xFFFF
READ_LATENCY = 4
HEADER_MARKER = 0x5A
TEST_TIMEOUT = 80  # a chain test ends at t + 80 when fewer than two beats come back
DUMP_TIMEOUT = 80  # a dump whose payload is not all back by t + B + 80 is abandoned then

# Fault codes
CHAIN_BROKEN = 0
CHAIN_LENGTH = 1
TRIG_MISSED = 2
TRIG_FULL = 3
NUM_FAULTS = 4
FAULT_NAMES = ["CHAIN_BROKEN", "CHAIN_LENGTH", "TRIG_MISSED", "TRIG_FULL"]

# Trigger sources (header field and the order of precedence)
SRC_TRIG_IN = 0
SRC_SOFTWARE = 1
SRC_PERIODIC = 2

# COMMIT reasons
REASON_NONE = 0
REASON_SELECT_EMPTY = 1
REASON_CHAIN_W_BAD = 2
REASON_PERIOD_ZERO = 3
NUM_REASONS = 4

# Commit states
COMMIT_NONE = 0
COMMIT_PENDING = 1
COMMIT_LANDED = 2
COMMIT_REJECTED = 3
COMMIT_CANCELLED = 4

# Interrupt causes
IRQ_FAULT = 0
IRQ_SNAP_DONE = 1
IRQ_COMMIT_LANDED = 2
IRQ_COMMIT_REJECTED = 3
IRQ_SLAVE_ERROR = 4
IRQ_TEST_DONE = 5
IRQ_MEM_FULL = 6
NUM_IRQ = 7

# Slave error causes (cmn_pkg)
SERR_NONE = 0
SERR_RD_UNMAPPED = 1
SERR_RD_HIST_RUNNING = 2
SERR_RD_HIST_RANGE = 3
SERR_WR_UNMAPPED = 4
SERR_WR_READ_ONLY = 5
SERR_WR_STAGED_LOCKED = 6
SERR_WR_BAD_COMMAND = 7

# Commands (REG_COMMAND [3:0])
CMD_COMMIT = 1
CMD_CANCEL = 2
CMD_CLEAR = 3
CMD_REARM = 4
CMD_SW_TRIGGER = 5

# Token modes
MODE_SELECT = 0
MODE_DUMP = 1
MODE_TEST = 2
MODE_NONE = 3

# Register map (word addresses)
REG_MAGIC = 0x000
REG_VERSION = 0x001
REG_PARAM = 0x002
REG_PARAM_WORDS = 0x003
REG_PARAM_MEM_BASE = 0x004
REG_PARAM_CODES = 0x005
REG_COMMAND = 0x010
REG_IRQ_ENABLE = 0x011
REG_IRQ_PENDING = 0x012
REG_CHAIN_TEST = 0x013
REG_STATUS = 0x020
REG_HIST_VALID = 0x021
REG_HIST_WPTR = 0x022
REG_HIST_TRIG = 0x023
REG_TIMESTAMP = 0x024
REG_TIMESTAMP_HI = 0x025
REG_TIME_LOAD_LO = 0x026
REG_TIME_LOAD_HI = 0x027
REG_COMMIT_STATUS = 0x028
REG_COMMIT_COUNT = 0x029
REG_FAULT_STICKY = 0x030
REG_FV_INFO = 0x031
REG_FV_POS = 0x032
REG_FV_SEEN = 0x033
REG_FV_TIME = 0x034
REG_FV_TIME_HI = 0x035
REG_SERR_INFO = 0x038
REG_SERR_ADDR = 0x039
REG_SERR_TIME = 0x03A
REG_SERR_TIME_HI = 0x03B
REG_FAULT_COUNT0 = 0x040
REG_SNAP_HELD = 0x048
REG_SNAP_GEOM = 0x049
REG_DUMP_BEATS = 0x04A
REG_DUMP_CYCLES = 0x04B
REG_CHAIN_LEN = 0x04C
REG_SEL_READBACK = 0x04D
REG_SEG_TABLE = 0x060
CFG_STAGED = 0x100
CFG_ACTIVE = 0x200
CFG_FAULT_EN = 0x00
CFG_CTRL = 0x01
CFG_SELECT = 0x02
CFG_PERIOD = 0x03
CFG_WORDS = 4

MAGIC = 0x534E_4150
VERSION = 0x0001_0000

# REG_STATUS bits
ST_FAULT = 8
ST_FV_VALID = 9
ST_HELD = 10
ST_SNAP_RUN = 16
ST_SELECT_RUN = 17
ST_TEST_RUN = 18
ST_FULL = 19
ST_WRAPPED = 20
ST_REARM_QUEUED = 21
ST_TEST_QUEUED = 22


def is_pow2(value: int) -> bool:
    return value > 0 and value & (value - 1) == 0


def log2(value: int) -> int:
    return value.bit_length() - 1


@dataclass(frozen=True)
class Params:
    SEGMENTS: int = 16
    CHAIN_W: int = 8
    SEG_W_TAB: tuple = (64,) * 16
    SEG_ID_TAB: tuple = tuple(range(16))
    SNAP_WORDS: int = 1024

    @staticmethod
    def make(segments=16, chain_w=8, seg_w=64, widths=None, ids=None, snap_words=1024):
        widths = tuple(widths) if widths is not None else (seg_w,) * segments
        ids = tuple(ids) if ids is not None else tuple(range(segments))
        return Params(segments, chain_w, widths, ids, snap_words)

    @property
    def CAP_LAT(self) -> int:
        return self.SEGMENTS + 1

    @property
    def DEPTH(self) -> int:
        return self.SNAP_WORDS // 4

    @property
    def MEM_BASE(self) -> int:
        return max(0x1000, self.SNAP_WORDS)

    @property
    def TOTAL_W(self) -> int:
        return sum(self.SEG_W_TAB[: self.SEGMENTS])

    def rw(self, seg: int) -> int:
        return record_words(self.SEG_W_TAB[seg])

    def header(self, seg: int) -> int:
        return header_word(self.SEG_W_TAB[seg], self.SEG_ID_TAB[seg])

    def selected(self, mask: int) -> list:
        return [i for i in range(self.SEGMENTS) if (mask >> i) & 1]

    def payload_words(self, mask: int) -> int:
        return sum(self.rw(i) for i in self.selected(mask))

    def slot_lines(self, mask: int) -> int:
        return 1 + ceil_div(self.payload_words(mask), 4)

    def beats(self, mask: int, lanes: int) -> int:
        return sum(32 * self.rw(i) // lanes for i in self.selected(mask))

    def dump_cycles(self, mask: int, lanes: int, stages=None) -> int:
        """The specification's DUMP_CYCLES = B + SEGMENTS + 2 (stages: segments in the
        chain actually built)."""
        stages = self.SEGMENTS if stages is None else stages
        return self.beats(mask, lanes) + stages + 2

    def done_after_trig_in(self, mask: int, lanes: int) -> int:
        """done cycle - T for trig_i high in cycle T: 2 * SEGMENTS + B + 6."""
        return 2 * self.SEGMENTS + self.beats(mask, lanes) + 6

    @property
    def all_mask(self) -> int:
        return (1 << self.SEGMENTS) - 1


def record_words(seg_w: int) -> int:
    return 1 + ceil_div(seg_w, 32)


def header_word(seg_w: int, seg_id: int) -> int:
    return (HEADER_MARKER << 24) | ((seg_w & 0x3FF) << 8) | (seg_id & 0xFF)


@dataclass(frozen=True)
class Config:
    fault_en: int = 0xF
    trig_in_en: int = 1
    periodic_en: int = 0
    stop_when_full: int = 0
    chain_w: int = 8
    select: int = 0xFFFF
    period: int = 0x0001_0000

    def words(self) -> dict:
        return {CFG_FAULT_EN: self.fault_en & 0xF,
                CFG_CTRL: (self.trig_in_en & 1) | (self.periodic_en & 1) << 1
                | (self.stop_when_full & 1) << 2 | (self.chain_w & 0x3F) << 8,
                CFG_SELECT: self.select,
                CFG_PERIOD: self.period & MASK32}

    def with_word(self, offset: int, word: int, p: Params) -> "Config":
        if offset == CFG_FAULT_EN:
            return replace(self, fault_en=word & 0xF)
        if offset == CFG_CTRL:
            return replace(self, trig_in_en=word & 1, periodic_en=word >> 1 & 1,
                           stop_when_full=word >> 2 & 1, chain_w=word >> 8 & 0x3F)
        if offset == CFG_SELECT:
            return replace(self, select=word & p.all_mask)
        if offset == CFG_PERIOD:
            return replace(self, period=word & MASK32)
        raise ValueError(offset)


def reset_config(p: Params) -> Config:
    return Config(chain_w=p.CHAIN_W, select=p.all_mask)


def make_config(p: Params, **fields) -> Config:
    return replace(reset_config(p), **fields)


def validate(cfg: Config, p: Params) -> int:
    """The lowest failing COMMIT reason, 0 when valid."""
    if cfg.select & p.all_mask == 0:
        return REASON_SELECT_EMPTY
    if cfg.chain_w == 0 or not is_pow2(cfg.chain_w) or cfg.chain_w > p.CHAIN_W:
        return REASON_CHAIN_W_BAD
    if cfg.periodic_en and cfg.period == 0:
        return REASON_PERIOD_ZERO
    return REASON_NONE
