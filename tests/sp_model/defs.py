"""Shared constants, cycle records and the bit layouts of tap_t and rec_t (reference model)."""

from dataclasses import dataclass, fields

# ------------------------------------------------------------------------------------------------
# Parameters at the defaults (survey_probe_pkg)
# ------------------------------------------------------------------------------------------------
ADDR_W = 16
DATA_W = 32
ID_W = 3
OUTSTANDING = 8
WR_TRACK = 8
TRACE_DEPTH = 1024
TRIG_STAGES = 4
MAX_GNT_LAT = 64
CNT_W = 16
AUTO_ARM = 1

NUM_FAULTS = 6
NUM_CTRL = 7
EVT_W = 16
EVT_MAX = (1 << EVT_W) - 1
POS_W = 16
REG_W = 32


def stage_width(trig_stages=TRIG_STAGES):
    """STAGE_W = max(clog2(TRIG_STAGES), 1)."""
    return max((trig_stages - 1).bit_length(), 1) if trig_stages > 1 else 1


STAGE_W = stage_width(TRIG_STAGES)
REC_FIXED_W = 4 + ADDR_W + 2 * DATA_W + 2 * ID_W + NUM_FAULTS + 1 + STAGE_W + 1
REC_MIN_TS_W = 16
_RECORD_WORDS_RAW = (REC_FIXED_W + REC_MIN_TS_W + DATA_W - 1) // DATA_W
RECORD_WORDS = 1 << (_RECORD_WORDS_RAW - 1).bit_length()
REC_W = RECORD_WORDS * DATA_W
TS_W = REC_W - REC_FIXED_W
TS_MASK = (1 << TS_W) - 1

# ------------------------------------------------------------------------------------------------
# Codes
# ------------------------------------------------------------------------------------------------
REQ_UNSTABLE = 0
ORPHAN_RSP = 1
ID_REUSE = 2
GNT_TIMEOUT = 3
RAW_MISMATCH = 4
OUTSTANDING_OVF = 5
FAULT_NAMES = ["REQ_UNSTABLE", "ORPHAN_RSP", "ID_REUSE", "GNT_TIMEOUT", "RAW_MISMATCH",
               "OUTSTANDING_OVF"]
FAULT_ALL = (1 << NUM_FAULTS) - 1

CTRL_REQ = 0
CTRL_WE = 1
CTRL_GNT = 2
CTRL_RVALID = 3
CTRL_HANDSHAKE = 4
CTRL_WIN = 5
CTRL_TRIG_IN = 6

CAP_IDLE = 0
CAP_PRE = 1
CAP_POST = 2
CAP_DONE = 3
CAP_NAMES = ["IDLE", "PRE", "POST", "DONE"]

CAPMODE_ALL = 0
CAPMODE_ACTIVE = 1
CAPMODE_WINDOW = 2
CAPMODE_RSVD = 3

COMMIT_NONE = 0
COMMIT_PENDING = 1
COMMIT_LANDED = 2
COMMIT_REJECTED = 3
COMMIT_CANCELLED = 4

REASON_NONE = 0
REASON_PRE_ABOVE_DEPTH = 1
REASON_STAGES_ZERO = 2
REASON_STAGES_ABOVE_MAX = 3
REASON_GNT_LIMIT_ZERO = 4
REASON_GNT_LIMIT_ABOVE_MAX = 5
REASON_CAPTURE_MODE_BAD = 6

CMD_ARM = 1
CMD_DISARM = 2
CMD_COMMIT = 3
CMD_CANCEL = 4
CMD_SW_TRIGGER = 5
CMD_CLEAR = 6

NUM_IRQ = 6
IRQ_FAULT = 0
IRQ_TRIGGER = 1
IRQ_CAPTURE_DONE = 2
IRQ_COMMIT_LANDED = 3
IRQ_COMMIT_REJECTED = 4
IRQ_SLAVE_ERROR = 5

SERR_NONE = 0
SERR_RD_UNMAPPED = 1
SERR_RD_TRACE_RUNNING = 2
SERR_RD_TRACE_RANGE = 3
SERR_WR_UNMAPPED = 4
SERR_WR_READ_ONLY = 5
SERR_WR_STAGED_LOCKED = 6
SERR_WR_BAD_COMMAND = 7

# ------------------------------------------------------------------------------------------------
# Register map (word addresses on the slave port)
# ------------------------------------------------------------------------------------------------
SP_MAGIC = 0x5350_5242
SP_VERSION = 0x0001_0000

REG_MAGIC = 0x000
REG_VERSION = 0x001
REG_PARAM_WIDTHS = 0x002
REG_PARAM_COUNTS = 0x003
REG_PARAM_DEPTH = 0x004
REG_PARAM_GNT = 0x005
REG_PARAM_TRACE_BASE = 0x006

REG_COMMAND = 0x010
REG_IRQ_ENABLE = 0x011
REG_IRQ_PENDING = 0x012

REG_CAPTURE = 0x020
REG_TRACE_VALID = 0x021
REG_TRACE_OLDEST = 0x022
REG_TRACE_TRIG = 0x023
REG_TRACE_WPTR = 0x024
REG_TIMESTAMP = 0x025
REG_TRIG_COUNT = 0x026
REG_TRIG_TS = 0x027
REG_COMMIT_STATUS = 0x028
REG_COMMIT_COUNT = 0x029

REG_TIMESTAMP_HI = 0x02A
REG_TIME_LOAD_LO = 0x02B
REG_TIME_LOAD_HI = 0x02C
REG_TRIG_TS_HI = 0x02D

REG_FAULT_STICKY = 0x030
REG_FF_INFO = 0x031
REG_FF_TS = 0x032
REG_FF_ID = 0x033
REG_FF_ADDR = 0x034
REG_FF_TS_HI = 0x035
REG_FF_RSP_INFO = 0x036
REG_FF_RD_ADDR = 0x037
REG_FAULT_COUNT0 = 0x038
REG_FF_RDATA = 0x03E
REG_FF_EXP_DATA = 0x03F

REG_SERR_INFO = 0x040
REG_SERR_ADDR = 0x041
REG_SERR_TS = 0x042
REG_SERR_TS_HI = 0x043

REG_CFG_STAGED_BASE = 0x100
REG_CFG_ACTIVE_BASE = 0x200
REG_CFG_REGION_WORDS = 0x100

# Offsets inside a configuration region.
CFG_CTRL = 0x00
CFG_PRE_COUNT = 0x01
CFG_GNT_LIMIT = 0x02
CFG_WIN_LO = 0x03
CFG_WIN_HI = 0x04
CFG_STAGE_BASE = 0x10
CFG_STAGE_STRIDE = 0x10
# Offsets inside one stage's block.
STG_CTRL = 0x0
STG_REPEAT = 0x1
STG_TIMEOUT = 0x2
STG_ADDR_MASK = 0x3
STG_ADDR_VALUE = 0x4
STG_DATA_MASK = 0x5
STG_DATA_VALUE = 0x6
STG_ID = 0x7
STG_WORDS = 8


# ------------------------------------------------------------------------------------------------
# Register fields by name: <REGISTER>_<FIELD>_LSB and _W, the positions of the register map's
# tables (doc/registers.rst), named as the package names them (the register without REG_, a
# register of one field calls it VALUE). The model's register functions read and merge through
# these; the top bench compares them with the package's constants.
# ------------------------------------------------------------------------------------------------
REG_FIELDS = {
    # Identification and parameters
    "MAGIC": {"VALUE": (0, 32)},
    "VERSION": {"VALUE": (0, 32)},
    "PARAM_WIDTHS": {"ADDR_W": (0, 8), "DATA_W": (8, 8), "ID_W": (16, 8), "CNT_W": (24, 8)},
    "PARAM_COUNTS": {"OUTSTANDING": (0, 8), "WR_TRACK": (8, 8), "TRIG_STAGES": (16, 8),
                     "RECORD_WORDS": (24, 8)},
    "PARAM_DEPTH": {"VALUE": (0, 32)},
    "PARAM_GNT": {"MAX_GNT_LAT": (0, 16), "AUTO_ARM": (16, 1), "TS_W": (24, 8)},
    "PARAM_TRACE_BASE": {"VALUE": (0, 32)},
    # Commands and interrupts
    "COMMAND": {"VALUE": (0, 4)},
    "IRQ_ENABLE": {"VALUE": (0, NUM_IRQ)},
    "IRQ_PENDING": {"VALUE": (0, NUM_IRQ)},
    # Status
    "CAPTURE": {"STATE": (0, 2), "STAGE": (8, 4), "TRIGGERED": (16, 1)},
    "TRACE_VALID": {"VALUE": (0, POS_W)},
    "TRACE_OLDEST": {"VALUE": (0, POS_W)},
    "TRACE_TRIG": {"INDEX": (0, POS_W), "PLACED": (31, 1)},
    "TRACE_WPTR": {"VALUE": (0, POS_W)},
    "TIMESTAMP": {"VALUE": (0, 32)},
    "TRIG_COUNT": {"VALUE": (0, EVT_W)},
    "TRIG_TS": {"VALUE": (0, 32)},
    "COMMIT_STATUS": {"STATE": (0, 3), "REASON": (8, 4), "REJECT_ERR": (16, 1)},
    "COMMIT_COUNT": {"VALUE": (0, EVT_W)},
    "TIMESTAMP_HI": {"VALUE": (0, 32)},
    "TIME_LOAD_LO": {"VALUE": (0, 32)},
    "TIME_LOAD_HI": {"VALUE": (0, 32)},
    "TRIG_TS_HI": {"VALUE": (0, 32)},
    "FAULT_STICKY": {"VALUE": (0, NUM_FAULTS)},
    "FF_INFO": {"FAULT": (0, NUM_FAULTS), "VALID": (31, 1)},
    "FF_TS": {"VALUE": (0, 32)},
    "FF_ID": {"REQ_ID": (0, 8), "RSP_ID": (8, 8)},
    "FF_ADDR": {"VALUE": (0, ADDR_W)},
    "FF_TS_HI": {"VALUE": (0, 32)},
    "FF_RSP_INFO": {"VALID": (0, 1), "HIT": (1, 1), "EXP": (2, 1), "AGE": (8, 8)},
    "FF_RD_ADDR": {"VALUE": (0, ADDR_W)},
    "FAULT_COUNT": {"VALUE": (0, EVT_W)},
    "FF_RDATA": {"VALUE": (0, DATA_W)},
    "FF_EXP_DATA": {"VALUE": (0, DATA_W)},
    "SERR_INFO": {"CAUSE": (0, 3), "COUNT": (16, EVT_W)},
    "SERR_ADDR": {"VALUE": (0, ADDR_W)},
    "SERR_TS": {"VALUE": (0, 32)},
    "SERR_TS_HI": {"VALUE": (0, 32)},
    # Configuration region
    "CFG_CTRL": {"CAPTURE_MODE": (0, 2), "RAW_WIN_ONLY": (4, 1), "FAULT_EN": (8, NUM_FAULTS),
                 "STAGE_COUNT": (16, 4)},
    "CFG_PRE_COUNT": {"VALUE": (0, 16)},
    "CFG_GNT_LIMIT": {"VALUE": (0, 16)},
    "CFG_WIN_LO": {"VALUE": (0, ADDR_W)},
    "CFG_WIN_HI": {"VALUE": (0, ADDR_W)},
    # Stage block
    "STG_CTRL": {"CTRL_MASK": (0, NUM_CTRL), "CTRL_VALUE": (8, NUM_CTRL),
                 "FAULT_MASK": (16, NUM_FAULTS), "RSP_SEL": (24, 1), "INVERT": (25, 1),
                 "CONSECUTIVE": (26, 1)},
    "STG_REPEAT": {"VALUE": (0, CNT_W)},
    "STG_TIMEOUT": {"VALUE": (0, CNT_W)},
    "STG_ADDR_MASK": {"VALUE": (0, ADDR_W)},
    "STG_ADDR_VALUE": {"VALUE": (0, ADDR_W)},
    "STG_DATA_MASK": {"VALUE": (0, DATA_W)},
    "STG_DATA_VALUE": {"VALUE": (0, DATA_W)},
    "STG_ID": {"ID_MASK": (0, ID_W), "ID_VALUE": (8, ID_W)},
}
for _reg, _fields in REG_FIELDS.items():
    for _field, (_lsb, _width) in _fields.items():
        globals()[f"{_reg}_{_field}_LSB"] = _lsb
        globals()[f"{_reg}_{_field}_W"] = _width


def field_get(word, register, field):
    """Field `field` of register `register` in `word`."""
    lsb, width = REG_FIELDS[register][field]
    return (word >> lsb) & ((1 << width) - 1)


def field_put(register, field, value):
    """`value` placed in field `field` of register `register` (other bits 0)."""
    lsb, width = REG_FIELDS[register][field]
    return (int(value) & ((1 << width) - 1)) << lsb


def fields_put(register, **values):
    """A register word from field values by name."""
    word = 0
    for field, value in values.items():
        word |= field_put(register, field, value)
    return word


# The 64-bit time base (doc/timebase.rst).
TIME_W = 64
TIME_MASK = (1 << TIME_W) - 1
WORD_MASK = (1 << REG_W) - 1


def trace_base(trace_depth=TRACE_DEPTH, record_words=RECORD_WORDS):
    """First word address of the trace window: max(0x1000, TRACE_DEPTH * RECORD_WORDS)."""
    window_words = trace_depth * record_words
    return window_words if window_words > 0x1000 else 0x1000


def mask(width):
    return (1 << width) - 1


# ------------------------------------------------------------------------------------------------
# Generic packing: a field list is [(name, width)], first entry = most significant
# ------------------------------------------------------------------------------------------------
def pack_fields(layout, values):
    """Pack `values` (an object with the layout's attribute names) MSB-first."""
    word = 0
    for name, width in layout:
        word = (word << width) | (int(getattr(values, name)) & mask(width))
    return word


def unpack_fields(layout, word):
    """Return {name: value} for a word packed MSB-first by `layout`."""
    out = {}
    for name, width in reversed(layout):
        out[name] = word & mask(width)
        word >>= width
    return out


def layout_width(layout):
    return sum(width for _, width in layout)


# ------------------------------------------------------------------------------------------------
# Cycle records
# ------------------------------------------------------------------------------------------------
@dataclass
class PortCycle:
    """What is on the watched pins in one cycle."""
    req: int = 0
    we: int = 0
    addr: int = 0
    wdata: int = 0
    id: int = 0
    gnt: int = 0
    rvalid: int = 0
    rdata: int = 0
    rsp_id: int = 0
    trig_in: int = 0


@dataclass
class TapRecord:
    """tap_t: the registered watched port of one cycle plus its window bits."""
    req: int = 0
    we: int = 0
    gnt: int = 0
    rvalid: int = 0
    addr: int = 0
    wdata: int = 0
    id: int = 0
    rdata: int = 0
    rsp_id: int = 0
    ext_trig: int = 0
    win_req: int = 0
    win_rsp: int = 0
    win: int = 0

    def copy(self):
        return TapRecord(**{f.name: getattr(self, f.name) for f in fields(self)})


def tap_layout(addr_w=ADDR_W, data_w=DATA_W, id_w=ID_W):
    """tap_t fields, most significant first (package declaration order)."""
    return [("req", 1), ("we", 1), ("gnt", 1), ("rvalid", 1), ("addr", addr_w),
            ("wdata", data_w), ("id", id_w), ("rdata", data_w), ("rsp_id", id_w),
            ("ext_trig", 1), ("win_req", 1), ("win_rsp", 1), ("win", 1)]


TAP_LAYOUT = tap_layout()
TAP_W = layout_width(TAP_LAYOUT)


def pack_tap(rec):
    return pack_fields(TAP_LAYOUT, rec)


def unpack_tap(word):
    return TapRecord(**unpack_fields(TAP_LAYOUT, word))


@dataclass
class TraceRecord:
    """rec_t: one trace record (doc/trace.rst, record layout)."""
    req: int = 0
    we: int = 0
    gnt: int = 0
    rvalid: int = 0
    addr: int = 0
    wdata: int = 0
    id: int = 0
    rdata: int = 0
    rsp_id: int = 0
    fault: int = 0
    trig: int = 0
    stage: int = 0
    win: int = 0
    ts: int = 0


def record_layout(addr_w=ADDR_W, data_w=DATA_W, id_w=ID_W, stage_w=STAGE_W, ts_w=TS_W):
    """rec_t fields, most significant first (ts at the top, req at bit 0)."""
    return [("ts", ts_w), ("win", 1), ("stage", stage_w), ("trig", 1), ("fault", NUM_FAULTS),
            ("rsp_id", id_w), ("rdata", data_w), ("id", id_w), ("wdata", data_w),
            ("addr", addr_w), ("rvalid", 1), ("gnt", 1), ("we", 1), ("req", 1)]


REC_LAYOUT = record_layout()


def pack_record(rec):
    return pack_fields(REC_LAYOUT, rec)


def unpack_record(word):
    return TraceRecord(**unpack_fields(REC_LAYOUT, word))


def record_words(word):
    """Split a record into RECORD_WORDS words of DATA_W bits; word 0 = bits [DATA_W-1:0]."""
    return [(word >> (DATA_W * w)) & mask(DATA_W) for w in range(RECORD_WORDS)]


def record_from_tap(tap, fault, trig, stage, ts):
    """The trace record of an E cycle: tapped port fields, fault vector, mark, stage, ts."""
    return TraceRecord(req=tap.req, we=tap.we, gnt=tap.gnt, rvalid=tap.rvalid, addr=tap.addr,
                       wdata=tap.wdata, id=tap.id, rdata=tap.rdata, rsp_id=tap.rsp_id,
                       fault=fault & FAULT_ALL, trig=1 if trig else 0,
                       stage=stage & mask(STAGE_W), win=tap.win, ts=ts & TS_MASK)


def _self_test():
    assert STAGE_W == 2 and REC_FIXED_W == 100 and RECORD_WORDS == 4
    assert REC_W == 128 and TS_W == 28
    assert layout_width(REC_LAYOUT) == REC_W
    assert TAP_W == 94
    t = TapRecord(req=1, we=0, gnt=1, rvalid=1, addr=0xBEEF, wdata=0x12345678, id=5,
                  rdata=0x9ABCDEF0, rsp_id=3, ext_trig=1, win_req=0, win_rsp=1, win=1)
    assert unpack_tap(pack_tap(t)) == t
    assert pack_tap(TapRecord(req=1)) == 1 << (TAP_W - 1)
    assert pack_tap(TapRecord(win=1)) == 1
    r = TraceRecord(req=1, we=1, gnt=0, rvalid=1, addr=0xA5A5, wdata=0xDEADBEEF, id=6,
                    rdata=0x01020304, rsp_id=2, fault=0x2A, trig=1, stage=3, win=1,
                    ts=0xABCDEF1)
    assert unpack_record(pack_record(r)) == r
    assert pack_record(TraceRecord(req=1)) == 1
    assert pack_record(TraceRecord(addr=0xFFFF)) == 0xFFFF << 4
    assert pack_record(TraceRecord(wdata=1)) == 1 << 20
    assert pack_record(TraceRecord(id=7)) == 7 << 52
    assert pack_record(TraceRecord(rdata=1)) == 1 << 55
    assert pack_record(TraceRecord(rsp_id=7)) == 7 << 87
    assert pack_record(TraceRecord(fault=0x3F)) == 0x3F << 90
    assert pack_record(TraceRecord(trig=1)) == 1 << 96
    assert pack_record(TraceRecord(stage=3)) == 3 << 97
    assert pack_record(TraceRecord(win=1)) == 1 << 99
    assert pack_record(TraceRecord(ts=TS_MASK)) == TS_MASK << 100
    assert record_words(pack_record(TraceRecord(req=1, ts=TS_MASK))) == \
        [1, 0, 0, 0xFFFFFFF0]
    assert trace_base(1024) == 0x1000 and trace_base(2048) == 0x2000 and trace_base(16) == 0x1000
    assert (STG_CTRL_FAULT_MASK_LSB, STG_CTRL_FAULT_MASK_W) == (16, 6)
    assert (FF_RSP_INFO_AGE_LSB, FF_RSP_INFO_AGE_W) == (8, 8)
    assert fields_put("CFG_CTRL", FAULT_EN=0x3F, STAGE_COUNT=1) == 0x13F00
    assert field_get(0x8000_0015, "FF_INFO", "VALID") == 1
    assert field_get(0x8000_0015, "FF_INFO", "FAULT") == 0x15


_self_test()
