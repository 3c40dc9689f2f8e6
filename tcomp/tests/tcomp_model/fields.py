"""Field table, default record and the figures derived from them (the specification's
"Record coding and token format" and "Capture and ring" chapters)."""

from dataclasses import dataclass
from math import ceil

from .bits import mask

MARK_LEN = 4
RUN_SHORT = 7
RUN_LONG = 16
RUN_SHORT_MAX = 8
RUN_MAX = 4096
SYNC_HEAD = 69  # T[68:0]: prefix, V, T, 64-bit time
TIME_W = 64
SYNC_SLOTS = 32
POST_MAX = (1 << 24) - 1


@dataclass(frozen=True)
class Field:
    name: str
    width: int
    delta: bool = False
    dwidth: int = 0

    def encoding(self) -> int:
        """The entry as tc_field_t: width [12:6], delta [5], dwidth [4:0]."""
        return (self.width << 6) | (int(self.delta) << 5) | self.dwidth

    def code_max(self) -> int:
        """Longest code of the field in a record token."""
        return 1 + self.width if self.delta else self.width


# Default table on tc_rec_t: survey_probe's capture record without its timestamp.
DEFAULT_FIELDS = (
    Field("ctrl", 4),
    Field("addr", 16, True, 6),
    Field("wdata", 32, True, 8),
    Field("id", 3),
    Field("rdata", 32, True, 8),
    Field("rsp_id", 3),
    Field("event", 7),
    Field("stage_win", 3),
)

# A second table for the benches: a 64-bit repeat field and a longest record token of 131
# bits, so the words are 256 bits wide and a sync (192 bits) fits one word.
WIDE_FIELDS = (
    Field("ctrl", 2),
    Field("addr", 24, True, 4),
    Field("data", 64),
    Field("sample", 32, True, 12),
    Field("tag", 1),
)

# Bit positions of survey_probe's record fields in tc_rec_t (lsb, width).
SURVEY_BITS = {"req": (0, 1), "we": (1, 1), "gnt": (2, 1), "rvalid": (3, 1), "addr": (4, 16),
               "wdata": (20, 32), "id": (52, 3), "rdata": (55, 32), "rsp_id": (87, 3),
               "fault": (90, 6), "trig": (96, 1), "stage": (97, 2), "win": (99, 1)}


def survey_record(values: dict) -> int:
    """The 100-bit tc_rec_t of a dict of survey_probe record fields."""
    word = 0
    for name, (lsb, width) in SURVEY_BITS.items():
        value = int(values.get(name, 0))
        assert 0 <= value < (1 << width), f"{name}={value:#x}"
        word |= value << lsb
    return word


def clog2(value: int) -> int:
    return (value - 1).bit_length() if value > 1 else 0


class Table:
    """A field table with every derived figure of the specification."""

    def __init__(self, fields=DEFAULT_FIELDS, ring_words: int = 1024):
        self.fields = tuple(fields)
        self.nf = len(self.fields)
        self.ring_words = ring_words
        assert 1 <= self.nf <= 16
        for f in self.fields:
            assert 1 <= f.width <= 64
            if f.delta:
                assert f.width <= 32 and 1 <= f.dwidth <= f.width - 1
        self.offsets = []
        offset = 0
        for f in self.fields:
            self.offsets.append(offset)
            offset += f.width
        self.record_w = offset
        self.rec_max = 1 + self.nf + sum(f.code_max() for f in self.fields)
        self.sync_len = SYNC_HEAD + self.record_w
        self.charge_max = MARK_LEN + self.rec_max
        assert self.charge_max < 256, "no word width fits the table"
        self.word_w = 128 if self.charge_max < 128 else 256
        self.slack = self.word_w - self.charge_max
        self.bundle_max = max(RUN_LONG + MARK_LEN + self.rec_max, RUN_LONG + self.sync_len)
        self.sync_excess = max(self.sync_len - self.word_w, 0)
        self.excess = self.sync_excess + RUN_LONG
        self.stage_max = self.word_w + self.excess - 1
        if self.sync_excess == 0:
            self.sync_proof_min = 1
        else:
            m = ceil(self.sync_excess / self.slack)
            self.sync_proof_min = (m - 1) * self.bundle_max // self.word_w + 1
        self.sync_min = max(self.sync_proof_min, ring_words // 16, 2)
        self.sync_max = ring_words // 2
        self.room_margin = 2 * self.bundle_max + RUN_LONG
        self.pw = clog2(ring_words * self.word_w) + 2
        self.reg_words = self.word_w // 32
        self.hist_base = max(0x1000, ring_words * self.word_w // 32)

    # -------------------------------------------------------------------------------------
    def split(self, record: int) -> list:
        return [(record >> off) & mask(f.width) for off, f in zip(self.offsets, self.fields)]

    def join(self, values) -> int:
        record = 0
        for off, f, value in zip(self.offsets, self.fields, values):
            assert 0 <= value < (1 << f.width)
            record |= value << off
        return record

    def field_reg(self, index: int) -> int:
        """REG_FIELDf: [6:0] W_f, [8] delta, [20:16] D_f; 0 above NUM_FIELDS."""
        if index >= self.nf:
            return 0
        f = self.fields[index]
        return f.width | (int(f.delta) << 8) | (f.dwidth << 16)
