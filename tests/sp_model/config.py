"""Configuration model: cfg_t fields, reset value, cfg_t bit order and the register-map view."""

import copy as _copy
from dataclasses import dataclass, field, fields

from . import defs
from .defs import (ADDR_W, CNT_W, DATA_W, ID_W, NUM_CTRL, NUM_FAULTS, TRIG_STAGES, mask,
                   pack_fields, unpack_fields, layout_width)


@dataclass
class StageCfg:
    ctrl_mask: int = 0
    ctrl_value: int = 0
    addr_mask: int = 0
    addr_value: int = 0
    data_mask: int = 0
    data_value: int = 0
    id_mask: int = 0
    id_value: int = 0
    rsp_sel: int = 0
    fault_mask: int = 0
    invert: int = 0
    consecutive: int = 0
    repeat_count: int = 1
    timeout: int = 0


STAGE_LAYOUT = [("ctrl_mask", NUM_CTRL), ("ctrl_value", NUM_CTRL), ("addr_mask", ADDR_W),
                ("addr_value", ADDR_W), ("data_mask", DATA_W), ("data_value", DATA_W),
                ("id_mask", ID_W), ("id_value", ID_W), ("rsp_sel", 1),
                ("fault_mask", NUM_FAULTS), ("invert", 1), ("consecutive", 1),
                ("repeat_count", CNT_W), ("timeout", CNT_W)]
STAGE_CFG_W = layout_width(STAGE_LAYOUT)

# cfg_t after the stage array, most significant first.
CFG_TAIL_LAYOUT = [("stage_count", 4), ("pre_count", 16), ("gnt_limit", 16),
                   ("win_lo", ADDR_W), ("win_hi", ADDR_W), ("fault_en", NUM_FAULTS),
                   ("raw_win_only", 1), ("capture_mode", 2)]
CFG_TAIL_W = layout_width(CFG_TAIL_LAYOUT)
# The package's cfg_t always holds SP_TRIG_STAGES stage blocks.
CFG_W = TRIG_STAGES * STAGE_CFG_W + CFG_TAIL_W


@dataclass
class Config:
    stages: list = field(default_factory=lambda: [StageCfg() for _ in range(TRIG_STAGES)])
    stage_count: int = 1
    pre_count: int = 0
    gnt_limit: int = 0
    win_lo: int = 0
    win_hi: int = mask(ADDR_W)
    fault_en: int = mask(NUM_FAULTS)
    raw_win_only: int = 0
    capture_mode: int = 0

    @classmethod
    def default(cls, max_gnt_lat=defs.MAX_GNT_LAT, trace_depth=defs.TRACE_DEPTH,
                trig_stages=TRIG_STAGES):
        """Reset value of both configuration copies (doc/registers.rst)."""
        stages = [StageCfg(repeat_count=1) for _ in range(trig_stages)]
        stages[0].fault_mask = mask(NUM_FAULTS)
        return cls(stages=stages, stage_count=1, pre_count=(trace_depth // 2) & 0xFFFF,
                   gnt_limit=max_gnt_lat & 0xFFFF, win_lo=0, win_hi=mask(ADDR_W),
                   fault_en=mask(NUM_FAULTS), raw_win_only=0, capture_mode=defs.CAPMODE_ALL)

    def copy(self):
        return _copy.deepcopy(self)


def pack_stage(stage):
    return pack_fields(STAGE_LAYOUT, stage)


def unpack_stage(word):
    return StageCfg(**unpack_fields(STAGE_LAYOUT, word))


def pack_cfg(cfg):
    """cfg_t as an int: stage[TRIG_STAGES-1] at the top ... stage[0], then the tail fields."""
    word = 0
    for idx in reversed(range(TRIG_STAGES)):
        stage = cfg.stages[idx] if idx < len(cfg.stages) else StageCfg()
        word = (word << STAGE_CFG_W) | pack_stage(stage)
    return (word << CFG_TAIL_W) | pack_fields(CFG_TAIL_LAYOUT, cfg)


def unpack_cfg(word, trig_stages=TRIG_STAGES):
    tail = unpack_fields(CFG_TAIL_LAYOUT, word & mask(CFG_TAIL_W))
    word >>= CFG_TAIL_W
    stages = []
    for _ in range(TRIG_STAGES):
        stages.append(unpack_stage(word & mask(STAGE_CFG_W)))
        word >>= STAGE_CFG_W
    return Config(stages=stages[:trig_stages], **tail)


# ------------------------------------------------------------------------------------------------
# Register view of one configuration region (offset 0x00 .. 0xFF)
# ------------------------------------------------------------------------------------------------
def _stage_slot(cfg, offset):
    """(stage index, word in block) for a mapped stage offset, else None."""
    if offset < defs.CFG_STAGE_BASE:
        return None
    rel = offset - defs.CFG_STAGE_BASE
    idx, word = divmod(rel, defs.CFG_STAGE_STRIDE)
    if idx >= len(cfg.stages) or word >= defs.STG_WORDS:
        return None
    return idx, word


# Each mapped word of a region: its register name in the map and (field, cfg_t member) pairs.
TOP_WORDS = {
    defs.CFG_CTRL: ("CFG_CTRL", (("CAPTURE_MODE", "capture_mode"),
                                 ("RAW_WIN_ONLY", "raw_win_only"), ("FAULT_EN", "fault_en"),
                                 ("STAGE_COUNT", "stage_count"))),
    defs.CFG_PRE_COUNT: ("CFG_PRE_COUNT", (("VALUE", "pre_count"),)),
    defs.CFG_GNT_LIMIT: ("CFG_GNT_LIMIT", (("VALUE", "gnt_limit"),)),
    defs.CFG_WIN_LO: ("CFG_WIN_LO", (("VALUE", "win_lo"),)),
    defs.CFG_WIN_HI: ("CFG_WIN_HI", (("VALUE", "win_hi"),)),
}
STAGE_WORDS = {
    defs.STG_CTRL: ("STG_CTRL", (("CTRL_MASK", "ctrl_mask"), ("CTRL_VALUE", "ctrl_value"),
                                 ("FAULT_MASK", "fault_mask"), ("RSP_SEL", "rsp_sel"),
                                 ("INVERT", "invert"), ("CONSECUTIVE", "consecutive"))),
    defs.STG_REPEAT: ("STG_REPEAT", (("VALUE", "repeat_count"),)),
    defs.STG_TIMEOUT: ("STG_TIMEOUT", (("VALUE", "timeout"),)),
    defs.STG_ADDR_MASK: ("STG_ADDR_MASK", (("VALUE", "addr_mask"),)),
    defs.STG_ADDR_VALUE: ("STG_ADDR_VALUE", (("VALUE", "addr_value"),)),
    defs.STG_DATA_MASK: ("STG_DATA_MASK", (("VALUE", "data_mask"),)),
    defs.STG_DATA_VALUE: ("STG_DATA_VALUE", (("VALUE", "data_value"),)),
    defs.STG_ID: ("STG_ID", (("ID_MASK", "id_mask"), ("ID_VALUE", "id_value"))),
}


def _word_of(cfg, offset):
    """(object holding the members, register name, fields) of a mapped offset, else None."""
    if offset in TOP_WORDS:
        register, members = TOP_WORDS[offset]
        return cfg, register, members
    slot = _stage_slot(cfg, offset)
    if slot is None:
        return None
    idx, word = slot
    register, members = STAGE_WORDS[word]
    return cfg.stages[idx], register, members


def cfg_read(cfg, offset):
    """(mapped, value) of the configuration word at `offset`; reserved bits read 0."""
    slot = _word_of(cfg, offset)
    if slot is None:
        return False, 0
    obj, register, members = slot
    value = 0
    for field, member in members:
        value |= defs.field_put(register, field, getattr(obj, member))
    return True, value


def cfg_write(cfg, offset, value):
    """(mapped, new_cfg): `cfg` with the word at `offset` written; reserved bits ignored."""
    new = cfg.copy()
    slot = _word_of(new, offset)
    if slot is None:
        return False, cfg
    obj, register, members = slot
    for field, member in members:
        setattr(obj, member, defs.field_get(value, register, field))
    return True, new


def mapped_offsets(trig_stages=TRIG_STAGES):
    """Every mapped offset of a configuration region."""
    offs = [defs.CFG_CTRL, defs.CFG_PRE_COUNT, defs.CFG_GNT_LIMIT, defs.CFG_WIN_LO,
            defs.CFG_WIN_HI]
    for k in range(trig_stages):
        base = defs.CFG_STAGE_BASE + defs.CFG_STAGE_STRIDE * k
        offs.extend(base + w for w in range(defs.STG_WORDS))
    return offs


def _self_test():
    assert STAGE_CFG_W == 157 and CFG_TAIL_W == 77 and CFG_W == 705
    dflt = Config.default()
    assert dflt.pre_count == 512 and dflt.gnt_limit == 64 and dflt.win_hi == 0xFFFF
    assert dflt.stages[0].fault_mask == 0x3F and dflt.stages[1].fault_mask == 0
    assert all(s.repeat_count == 1 for s in dflt.stages)
    assert unpack_cfg(pack_cfg(dflt)) == dflt
    word = pack_cfg(dflt)
    assert word & 0x3 == 0 and (word >> 2) & 1 == 0 and (word >> 3) & 0x3F == 0x3F
    assert (word >> 9) & 0xFFFF == 0xFFFF and (word >> 25) & 0xFFFF == 0
    assert (word >> 41) & 0xFFFF == 64 and (word >> 57) & 0xFFFF == 512
    assert (word >> 73) & 0xF == 1
    # stage 0 sits right above the tail; its timeout is its least significant field
    assert (word >> (CFG_TAIL_W + 16)) & 0xFFFF == 1
    assert (word >> (CFG_TAIL_W + 32 + 2)) & 0x3F == 0x3F
    assert (word >> (CFG_TAIL_W + 3 * STAGE_CFG_W + 16)) & 0xFFFF == 1
    assert cfg_read(dflt, defs.CFG_CTRL) == (True, 0x13F00)
    assert cfg_read(dflt, defs.CFG_PRE_COUNT) == (True, 512)
    assert cfg_read(dflt, 0x10) == (True, 0x3F << 16)
    assert cfg_read(dflt, 0x11) == (True, 1)
    assert cfg_read(dflt, 0x18) == (False, 0)
    assert cfg_read(dflt, 0x05) == (False, 0)
    assert cfg_read(dflt, 0x50) == (False, 0)
    ok, new = cfg_write(dflt, 0x27, 0xFFFF_FFFF)
    assert ok and new.stages[1].id_mask == 7 and new.stages[1].id_value == 7
    assert cfg_read(new, 0x27) == (True, 0x707)
    assert dflt.stages[1].id_mask == 0
    ok, new2 = cfg_write(dflt, 0xFF, 1)
    assert not ok and new2 == dflt
    for off in mapped_offsets():
        ok, new = cfg_write(dflt, off, 0xFFFF_FFFF)
        assert ok
        ok, val = cfg_read(new, off)
        ok2, new_b = cfg_write(dflt, off, val)
        assert new_b == new
        assert unpack_cfg(pack_cfg(new)) == new


_self_test()
