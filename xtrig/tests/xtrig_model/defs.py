"""Parameters, configuration, validation and register map of the cross-trigger matrix, from
its specification (registers and log chapters)."""

import copy
from dataclasses import dataclass, field

MASK32 = 0xFFFF_FFFF
MASK64 = (1 << 64) - 1
MAGIC = 0x5854_5247
VERSION = 0x0001_0000
ENTRY_WORDS = 8
LOG_BASE = 0x1000
NUM_CODES = 4
EXT_OUT_BASE = 16  # output slot of external output 0
KIND_TRIG, KIND_FAULT = 0, 1
F_LOG_FULL, F_IN_MERGED, F_OUT_MERGED, F_MERGE_SAT = range(4)
FAULT_NAMES = ("LOG_FULL", "IN_MERGED", "OUT_MERGED", "MERGE_SAT")
RECORDING, POST, FROZEN = range(3)
C_NONE, C_PENDING, C_LANDED, C_REJECTED, C_CANCELLED = range(5)
R_NONE, R_DELAY_RANGE, R_CHANNEL_RANGE, R_LOG_FREEZE_RANGE = range(4)
RD_UNMAPPED, RD_HIST_RUNNING, RD_HIST_RANGE, WR_UNMAPPED, WR_READ_ONLY, WR_STAGED_LOCKED, \
    WR_BAD_COMMAND = range(1, 8)
CMD_COMMIT, CMD_CANCEL, CMD_CLEAR, CMD_REARM, CMD_SW_TRIGGER = range(1, 6)
IRQ_FAULT, IRQ_HIST_FROZEN, IRQ_COMMIT_LANDED, IRQ_COMMIT_REJECTED, IRQ_SLAVE_ERROR, \
    IRQ_FIRST_EVENT = range(6)
NUM_IRQ = 6

# Fixed page.
REG_MAGIC, REG_VERSION, REG_PARAM, REG_PARAM_ASYNC, REG_PARAM_LOG, REG_PARAM_LOG_BASE = \
    range(6)
REG_COMMAND, REG_IRQ_ENABLE, REG_IRQ_PENDING, REG_SW_PULSE = 0x10, 0x11, 0x12, 0x13
REG_STATUS, REG_HIST_VALID, REG_HIST_WPTR, REG_HIST_TRIG = 0x20, 0x21, 0x22, 0x23
REG_TIMESTAMP, REG_TIMESTAMP_HI, REG_TIME_LOAD_LO, REG_TIME_LOAD_HI = 0x24, 0x25, 0x26, 0x27
REG_COMMIT_STATUS, REG_COMMIT_COUNT, REG_FAULT_STICKY, REG_FV_INFO = 0x28, 0x29, 0x2A, 0x2B
REG_FV_TIME, REG_FV_TIME_HI, REG_ONESHOT_SPENT, REG_FIRST_VALID = 0x2C, 0x2D, 0x2E, 0x2F
REG_FIRST_TIME_HI = 0x30
REG_SERR_INFO, REG_SERR_ADDR, REG_SERR_TIME, REG_SERR_TIME_HI = 0x38, 0x39, 0x3A, 0x3B
REG_OUT_COUNT_EXT0 = 0x3C
REG_FAULT_COUNT0 = 0x40
REG_IN_MERGED0 = 0x44
REG_FIRST_TIME_LO0 = 0x50
REG_IN_COUNT0 = 0x60
REG_OUT_COUNT0 = 0x70
CFG_STAGED, CFG_ACTIVE = 0x100, 0x200
# Configuration region offsets.
CFG_CTRL, CFG_EXT_FILTER, CFG_IN_MAP0, CFG_EXT_CFG0, CFG_OUT_CFG0, CFG_OUT_CFG_EXT0 = \
    0x00, 0x01, 0x10, 0x20, 0x30, 0x40


@dataclass(frozen=True)
class Params:
    PORTS: int = 4
    CHANNELS: int = 4
    EXT_IN: int = 1
    EXT_OUT: int = 1
    PORT_ASYNC: int = 0x000C
    LOG_DEPTH: int = 32

    def is_async(self, port: int) -> bool:
        return bool((self.PORT_ASYNC >> port) & 1)

    def outputs(self) -> list:
        """Existing output slots: ports 0..PORTS-1, then 16 + e."""
        return list(range(self.PORTS)) + [EXT_OUT_BASE + e for e in range(self.EXT_OUT)]

    def chan_mask(self) -> int:
        return (1 << self.CHANNELS) - 1

    def as_env(self) -> str:
        return ",".join(str(v) for v in (self.PORTS, self.CHANNELS, self.EXT_IN, self.EXT_OUT,
                                         self.PORT_ASYNC, self.LOG_DEPTH))

    @staticmethod
    def from_env(text: str) -> "Params":
        ports, chans, ext_in, ext_out, port_async, depth = (int(v) for v in text.split(","))
        return Params(ports, chans, ext_in, ext_out, port_async, depth)


@dataclass
class Config:
    """The configuration struct's fields as stored (staged fields keep what was written)."""
    fault_en: int = 0xF
    gate: int = 0
    log_freeze: int = 31
    ext_filter: int = 0
    in_trig: list = field(default_factory=lambda: [0] * 16)
    in_fault: list = field(default_factory=lambda: [0] * 16)
    ext_map: list = field(default_factory=lambda: [0] * 4)
    ext_rise: list = field(default_factory=lambda: [1] * 4)
    ext_fall: list = field(default_factory=lambda: [0] * 4)
    out_delay: dict = field(default_factory=lambda: {o: 0 for o in range(20)})
    out_oneshot: dict = field(default_factory=lambda: {o: 0 for o in range(20)})
    out_map: dict = field(default_factory=lambda: {o: 0 for o in range(20)})

    def copy(self) -> "Config":
        return copy.deepcopy(self)


def reset_config(p: Params) -> Config:
    return Config(log_freeze=p.LOG_DEPTH - 1)


def cfg_mapped(p: Params, offset: int) -> bool:
    if offset in (CFG_CTRL, CFG_EXT_FILTER):
        return True
    if CFG_IN_MAP0 <= offset < CFG_IN_MAP0 + p.PORTS:
        return True
    if CFG_EXT_CFG0 <= offset < CFG_EXT_CFG0 + p.EXT_IN:
        return True
    if CFG_OUT_CFG0 <= offset < CFG_OUT_CFG0 + p.PORTS:
        return True
    return CFG_OUT_CFG_EXT0 <= offset < CFG_OUT_CFG_EXT0 + p.EXT_OUT


def _out_slot(offset: int) -> int:
    if offset >= CFG_OUT_CFG_EXT0:
        return EXT_OUT_BASE + offset - CFG_OUT_CFG_EXT0
    return offset - CFG_OUT_CFG0


def cfg_word(cfg: Config, offset: int) -> int:
    """The word read at a mapped offset (reserved bits 0)."""
    if offset == CFG_CTRL:
        return cfg.fault_en | (cfg.gate << 8) | (cfg.log_freeze << 16)
    if offset == CFG_EXT_FILTER:
        return cfg.ext_filter
    if CFG_IN_MAP0 <= offset < CFG_IN_MAP0 + 16:
        k = offset - CFG_IN_MAP0
        return cfg.in_trig[k] | (cfg.in_fault[k] << 8)
    if CFG_EXT_CFG0 <= offset < CFG_EXT_CFG0 + 4:
        e = offset - CFG_EXT_CFG0
        return cfg.ext_map[e] | (cfg.ext_rise[e] << 16) | (cfg.ext_fall[e] << 17)
    o = _out_slot(offset)
    return cfg.out_delay[o] | (cfg.out_oneshot[o] << 12) | (cfg.out_map[o] << 16)


def cfg_write(cfg: Config, offset: int, word: int) -> Config:
    """The staged copy after a write of `word` at a mapped offset."""
    cfg = cfg.copy()
    if offset == CFG_CTRL:
        cfg.fault_en = word & 0xF
        cfg.gate = (word >> 8) & 0xFF
        cfg.log_freeze = (word >> 16) & 0xFF
    elif offset == CFG_EXT_FILTER:
        cfg.ext_filter = word & 0xFF
    elif CFG_IN_MAP0 <= offset < CFG_IN_MAP0 + 16:
        k = offset - CFG_IN_MAP0
        cfg.in_trig[k] = word & 0xFF
        cfg.in_fault[k] = (word >> 8) & 0xFF
    elif CFG_EXT_CFG0 <= offset < CFG_EXT_CFG0 + 4:
        e = offset - CFG_EXT_CFG0
        cfg.ext_map[e] = word & 0xFF
        cfg.ext_rise[e] = (word >> 16) & 1
        cfg.ext_fall[e] = (word >> 17) & 1
    else:
        o = _out_slot(offset)
        cfg.out_delay[o] = word & 0x1FF
        cfg.out_oneshot[o] = (word >> 12) & 1
        cfg.out_map[o] = (word >> 16) & 0xFF
    return cfg


def cfg_words(p: Params, cfg: Config) -> dict:
    """Every mapped offset -> word."""
    offsets = [CFG_CTRL, CFG_EXT_FILTER]
    offsets += [CFG_IN_MAP0 + k for k in range(p.PORTS)]
    offsets += [CFG_EXT_CFG0 + e for e in range(p.EXT_IN)]
    offsets += [CFG_OUT_CFG0 + j for j in range(p.PORTS)]
    offsets += [CFG_OUT_CFG_EXT0 + e for e in range(p.EXT_OUT)]
    return {off: cfg_word(cfg, off) for off in offsets}


def out_cfg_offset(slot: int) -> int:
    if slot >= EXT_OUT_BASE:
        return CFG_OUT_CFG_EXT0 + slot - EXT_OUT_BASE
    return CFG_OUT_CFG0 + slot


def validate(p: Params, cfg: Config) -> int:
    """Lowest failing reason code of the staged copy, 0 when valid."""
    if any(cfg.out_delay[o] > 255 for o in p.outputs()):
        return R_DELAY_RANGE
    high = 0xFF & ~p.chan_mask()
    fields = [cfg.gate] + [cfg.in_trig[k] for k in range(p.PORTS)] \
        + [cfg.in_fault[k] for k in range(p.PORTS)] \
        + [cfg.ext_map[e] for e in range(p.EXT_IN)] + [cfg.out_map[o] for o in p.outputs()]
    if any(value & high for value in fields):
        return R_CHANNEL_RANGE
    if cfg.log_freeze >= p.LOG_DEPTH:
        return R_LOG_FREEZE_RANGE
    return R_NONE


def fixed_readable(p: Params) -> set:
    regs = set(range(0x00, 0x06)) | {REG_COMMAND, REG_IRQ_ENABLE, REG_IRQ_PENDING,
                                      REG_SW_PULSE}
    regs |= set(range(0x20, 0x31)) | set(range(0x38, 0x3C))
    regs |= {REG_OUT_COUNT_EXT0 + e for e in range(p.EXT_OUT)}
    regs |= set(range(REG_FAULT_COUNT0, REG_FAULT_COUNT0 + NUM_CODES))
    regs |= set(range(REG_IN_MERGED0, REG_IN_MERGED0 + (p.PORTS + 1) // 2))
    regs |= set(range(REG_FIRST_TIME_LO0, REG_FIRST_TIME_LO0 + p.PORTS))
    regs |= set(range(REG_IN_COUNT0, REG_IN_COUNT0 + p.PORTS))
    regs |= set(range(REG_OUT_COUNT0, REG_OUT_COUNT0 + p.PORTS))
    return regs


FIXED_WRITABLE = (REG_COMMAND, REG_IRQ_ENABLE, REG_IRQ_PENDING, REG_SW_PULSE,
                  REG_TIME_LOAD_LO, REG_TIME_LOAD_HI, REG_FAULT_STICKY)
