"""Constants of axi4_checker: channels, fault codes, capacity events, configuration, registers."""

from dataclasses import dataclass, replace

AW, W, B, AR, R = 0, 1, 2, 3, 4
CHANNELS = ("AW", "W", "B", "AR", "R")

FIXED, INCR, WRAP, BURST_RSVD_TYPE = 0, 1, 2, 3
OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3

HS_RULES = ("VALID_DROP", "UNSTABLE", "VALID_RESET", "READY_WAIT")
ADDR_RULES = ("BURST_RSVD", "WRAP_LEN", "WRAP_ALIGN", "FIXED_LEN", "CROSS_4K", "SIZE_WIDE",
              "EXCL_LEN", "EXCL_BYTES", "EXCL_ALIGN", "CACHE_RSVD")

FAULT_NAMES = []
for _chan in CHANNELS:
    FAULT_NAMES += [f"{_chan}_{rule}" for rule in HS_RULES]
FAULT_NAMES += [f"AW_{rule}" for rule in ADDR_RULES]
FAULT_NAMES += [f"AR_{rule}" for rule in ADDR_RULES]
FAULT_NAMES += ["WLAST", "WSTRB", "B_NO_ADDR", "B_BEFORE_LAST", "B_EXOKAY",
                "R_NO_READ", "RLAST", "R_EXOKAY", "WR_HANG", "RD_HANG"]
NUM_FAULTS = len(FAULT_NAMES)
assert NUM_FAULTS == 50
CODE = {name: code for code, name in enumerate(FAULT_NAMES)}


def hs_code(chan: int, rule: int) -> int:
    return 4 * chan + rule


def addr_code(chan: int, rule: int) -> int:
    return (20 if chan == AW else 30) + rule


def code_channel(code: int) -> int:
    if code < 20:
        return code // 4
    if code < 30 or code == CODE["WR_HANG"]:
        return AW
    if code < 40 or code == CODE["RD_HANG"]:
        return AR
    if code <= CODE["WSTRB"]:
        return W
    if code <= CODE["B_EXOKAY"]:
        return B
    return R


CAP_NAMES = ("CAP_WR", "CAP_RD", "CAP_EARLY")
CAP_WR, CAP_RD, CAP_EARLY = 0, 1, 2
NUM_CAPS = 3

# Interrupt causes
IRQ_FAULT, IRQ_HIST_FROZEN, IRQ_COMMIT_LANDED, IRQ_COMMIT_REJECTED = 0, 1, 2, 3
IRQ_SLAVE_ERROR, IRQ_CAPACITY = 4, 5
NUM_IRQ = 6

# History ring states, commit states, slave error causes (common pieces)
HIST_RECORDING, HIST_POST, HIST_FROZEN = 0, 1, 2
COMMIT_NONE, COMMIT_PENDING, COMMIT_LANDED, COMMIT_REJECTED, COMMIT_CANCELLED = range(5)
SERR_NONE, RD_UNMAPPED, RD_HIST_RUNNING, RD_HIST_RANGE = 0, 1, 2, 3
WR_UNMAPPED, WR_READ_ONLY, WR_STAGED_LOCKED, WR_BAD_COMMAND = 4, 5, 6, 7

# Commit reject reasons
FREEZE_ABOVE_DEPTH, READY_LIMIT_ZERO, WR_LIMIT_ZERO, RD_LIMIT_ZERO = 1, 2, 3, 4

ALL_FAULTS = (1 << NUM_FAULTS) - 1


@dataclass(frozen=True)
class Config:
    fault_en: int = ALL_FAULTS
    trig_in_en: int = 1
    freeze_count: int = 32
    ready_limit: int = 65535
    wr_limit: int = 65535
    rd_limit: int = 65535

    def with_(self, **changes) -> "Config":
        return replace(self, **changes)


def default_config(hist_depth: int) -> Config:
    return Config(freeze_count=hist_depth // 2)


def validate(cfg: Config, hist_depth: int) -> int:
    """Lowest failing reason code, 0 when the configuration is valid."""
    if cfg.freeze_count > hist_depth - 1:
        return FREEZE_ABOVE_DEPTH
    if cfg.ready_limit == 0:
        return READY_LIMIT_ZERO
    if cfg.wr_limit == 0:
        return WR_LIMIT_ZERO
    if cfg.rd_limit == 0:
        return RD_LIMIT_ZERO
    return 0


# Configuration words, offsets within the staged (0x100) and active (0x200) regions
CFG_FAULT_EN_LO, CFG_FAULT_EN_HI, CFG_CTRL = 0x00, 0x01, 0x02
CFG_READY_LIMIT, CFG_WR_LIMIT, CFG_RD_LIMIT = 0x03, 0x04, 0x05
CFG_WORDS = 6
CFG_STAGED, CFG_ACTIVE = 0x100, 0x200


def cfg_words(cfg: Config) -> dict:
    return {
        CFG_FAULT_EN_LO: cfg.fault_en & 0xFFFF_FFFF,
        CFG_FAULT_EN_HI: (cfg.fault_en >> 32) & 0x3FFFF,
        CFG_CTRL: (cfg.trig_in_en & 1) | ((cfg.freeze_count & 0xFFFF) << 16),
        CFG_READY_LIMIT: cfg.ready_limit & 0xFFFF,
        CFG_WR_LIMIT: cfg.wr_limit & 0xFFFF,
        CFG_RD_LIMIT: cfg.rd_limit & 0xFFFF,
    }


def cfg_write(cfg: Config, offset: int, word: int) -> Config:
    """The staged copy with one word written (reserved bits ignored)."""
    if offset == CFG_FAULT_EN_LO:
        return cfg.with_(fault_en=(cfg.fault_en & ~0xFFFF_FFFF) | (word & 0xFFFF_FFFF))
    if offset == CFG_FAULT_EN_HI:
        return cfg.with_(fault_en=(cfg.fault_en & 0xFFFF_FFFF) | ((word & 0x3FFFF) << 32))
    if offset == CFG_CTRL:
        return cfg.with_(trig_in_en=word & 1, freeze_count=(word >> 16) & 0xFFFF)
    if offset == CFG_READY_LIMIT:
        return cfg.with_(ready_limit=word & 0xFFFF)
    if offset == CFG_WR_LIMIT:
        return cfg.with_(wr_limit=word & 0xFFFF)
    return cfg.with_(rd_limit=word & 0xFFFF)


# Register map (word addresses)
REG_MAGIC, REG_VERSION, REG_PARAM_WIDTHS, REG_PARAM_DATA_W = 0x000, 0x001, 0x002, 0x003
REG_PARAM_COUNTS, REG_PARAM_DEPTH, REG_PARAM_HIST_BASE, REG_PARAM_CODES = 0x004, 0x005, 0x006, 0x007
REG_COMMAND, REG_IRQ_ENABLE, REG_IRQ_PENDING = 0x010, 0x011, 0x012
REG_STATUS, REG_HIST_VALID, REG_HIST_WPTR, REG_HIST_TRIG = 0x020, 0x021, 0x022, 0x023
REG_TIMESTAMP, REG_TIMESTAMP_HI, REG_TIME_LOAD_LO, REG_TIME_LOAD_HI = 0x024, 0x025, 0x026, 0x027
REG_COMMIT_STATUS, REG_COMMIT_COUNT, REG_TRACK = 0x028, 0x029, 0x02A
REG_UNPLACED = 0x02C
REG_FAULT_STICKY_LO, REG_FAULT_STICKY_HI = 0x030, 0x031
REG_FV_INFO, REG_FV_ID, REG_FV_ADDR, REG_FV_BEAT = 0x032, 0x033, 0x034, 0x035
REG_FV_TIME, REG_FV_TIME_HI = 0x036, 0x037
REG_SERR_INFO, REG_SERR_ADDR, REG_SERR_TIME, REG_SERR_TIME_HI = 0x038, 0x039, 0x03A, 0x03B
REG_CAP_STICKY, REG_CAP_COUNT0, REG_FAULT_COUNT0 = 0x03C, 0x03D, 0x040

MAGIC = 0x4158_4934
VERSION = 0x0001_0000
ENTRY_WORDS = 8

CMD_COMMIT, CMD_CANCEL, CMD_CLEAR, CMD_REARM, CMD_SW_TRIGGER = 1, 2, 3, 4, 5
CMD_SYNC = 8  # this block's own code: the watched interface is idle, synchronise

# REG_STATUS bits of the trackers
STATUS_WR_LOST, STATUS_RD_UNTRACKED, STATUS_RD_STUCK, STATUS_ARESETN = 12, 13, 14, 15
STATUS_UNSYNC = 16

READ_LATENCY = 4


@dataclass(frozen=True)
class Params:
    ID_W: int = 4
    ADDR_W: int = 32
    DATA_W: int = 64
    USER_W: int = 0
    MAX_WR: int = 16
    MAX_RD: int = 16
    EARLY_W: int = 8
    HIST_DEPTH: int = 64

    @property
    def dbb(self) -> int:
        return self.DATA_W // 8

    @property
    def bus_size(self) -> int:
        return self.dbb.bit_length() - 1

    @property
    def hist_base(self) -> int:
        return max(0x1000, self.HIST_DEPTH * ENTRY_WORDS)
