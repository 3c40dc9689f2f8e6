"""Compare, encode and pack as the specification's "Record coding and token format" chapter
gives them: the reference record, every token bit for bit, the cycle's bundle of segments,
sync placement and the bit packer into stream words."""

from dataclasses import dataclass, field

from .bits import fits_signed, mask, to_signed
from .fields import (MARK_LEN, RUN_LONG, RUN_MAX, RUN_SHORT, RUN_SHORT_MAX, SYNC_HEAD,
                     Table)

REPEAT, EMPTY = 0, 1

# Token values, T[0] at bit 0.
MARKER_VALUE = 0b0111  # T[3:0] = 4'b0111: T[0] = T[1] = T[2] = 1, T[3] = 0


def run_token(kind: int, count: int):
    """(value, length) of a run of `count` cycles (1 to 4,096) of `kind`."""
    assert 1 <= count <= RUN_MAX
    long = count > RUN_SHORT_MAX
    value = 0b01 | (kind << 2) | (int(long) << 3) | ((count - 1) << 4)
    return value, RUN_LONG if long else RUN_SHORT


def sync_head(valid: bool, trig: bool, time: int):
    """(value, length) of the sync token's T[68:0]."""
    return 0b011 | (int(valid) << 3) | (int(trig) << 4) | ((time & mask(64)) << 5), SYNC_HEAD


def field_code(table: Table, index: int, cur: int, ref: int):
    """(value, length) of field `index`'s code in a record token, and whether it is short."""
    f = table.fields[index]
    if not f.delta:
        return cur, f.width, False
    delta = to_signed(cur - ref, f.width)
    if fits_signed(delta, f.dwidth):
        return (delta & mask(f.dwidth)) << 1, 1 + f.dwidth, True
    return 1 | (cur << 1), 1 + f.width, False


@dataclass
class LStage:
    """What the compare unit gives the encoder for one cycle (its L-stage flops)."""
    valid: bool
    same: bool
    trig: bool
    time: int
    full: int  # the record if valid, else the reference
    changed: int  # bitmap, 0 when not valid
    codes: list  # per field (value, length), length 0 when not changed
    rec_len: int


class Compare:
    """Stages C and L: the reference (the last valid record, reset to 0) and the codes."""

    def __init__(self, table: Table):
        self.table = table
        self.reference = 0

    def reset(self):
        self.reference = 0

    def step(self, valid: bool, record: int, trig: bool, time: int) -> LStage:
        table = self.table
        ref_fields = table.split(self.reference)
        changed = 0
        codes = []
        if valid:
            cur_fields = table.split(record)
            for index, (cur, ref) in enumerate(zip(cur_fields, ref_fields)):
                if cur != ref:
                    changed |= 1 << index
                    value, length, _ = field_code(table, index, cur, ref)
                    codes.append((value, length))
                else:
                    codes.append((0, 0))
            full = record
            self.reference = record
        else:
            codes = [(0, 0)] * table.nf
            full = self.reference
        rec_len = 1 + table.nf + sum(length for _, length in codes)
        return LStage(bool(valid), bool(valid) and changed == 0, bool(trig), time, full,
                      changed, codes, rec_len)


@dataclass
class Bundle:
    segments: list  # [(value, length)] * (3 + NF): run close, marker, head, field codes
    pos: int  # P_t, stream position where the bundle starts
    end: bool = False
    sync: bool = False
    trig: bool = False
    tok_pos: int = 0  # position of the marker or the sync token
    kinds: list = field(default_factory=list)  # token names, for the benches' statistics

    @property
    def total(self) -> int:
        return sum(length for _, length in self.segments)

    @property
    def value(self) -> int:
        value, offset = 0, 0
        for seg_value, length in self.segments:
            assert seg_value < (1 << length) or length == 0 and seg_value == 0
            value |= seg_value << offset
            offset += length
        return value


class Encoder:
    """Stage E: runs, trigger markers, syncs, the cycle's bundle and the stream position."""

    def __init__(self, table: Table):
        self.table = table
        self.clear()

    def clear(self):
        self.pos = 0
        self.run = None  # [kind, count]
        self.first = True
        self.prev_pos = None  # P_u of the last coded cycle u when it was not a sync cycle
        self.sync_pos = None  # P_s
        self.sync_words = None  # SYNC_WORDS of cycle s

    def not_coded(self):
        """An E cycle that is not captured (and not the stop): the sync decision of the last
        coded cycle is kept through it."""

    def _empty_segments(self):
        return [(0, 0)] * (3 + self.table.nf)

    def _close(self, segments, kinds):
        kind, count = self.run
        segments[0] = run_token(kind, count)
        kinds.append("run_repeat" if kind == REPEAT else "run_empty")
        self.run = None

    def cycle(self, stage: LStage, trig: bool, sync_words: int) -> Bundle:
        table = self.table
        sync = self.first or (
            self.prev_pos is not None
            and self.prev_pos - self.sync_pos >= self.sync_words * table.word_w)
        segments = self._empty_segments()
        kinds = []
        pos = self.pos
        run_kind = None
        if not sync and not trig:
            if stage.same:
                run_kind = REPEAT
            elif not stage.valid:
                run_kind = EMPTY
        if self.run is not None:
            if run_kind != self.run[0] or self.run[1] == RUN_MAX:
                self._close(segments, kinds)
        tok_pos = pos + segments[0][1]
        if trig and not sync:
            segments[1] = (MARKER_VALUE, MARK_LEN)
            kinds.append("marker")
        if sync:
            segments[2] = sync_head(stage.valid, trig, stage.time)
            for index, value in enumerate(table.split(stage.full)):
                segments[3 + index] = (value, table.fields[index].width)
            kinds.append("sync")
            self.sync_pos = pos
            self.sync_words = sync_words
            self.run = None
        elif stage.valid and not stage.same:
            segments[2] = (stage.changed << 1, 1 + table.nf)
            for index, code in enumerate(stage.codes):
                segments[3 + index] = code
            kinds.append("record")
        else:
            kind = REPEAT if stage.valid else EMPTY
            if self.run is None:
                self.run = [kind, 1]
            else:
                self.run[1] += 1
        bundle = Bundle(segments, pos, False, sync, trig, tok_pos, kinds)
        self.first = False
        self.prev_pos = None if sync else pos
        self.pos = pos + bundle.total
        return bundle

    def stop(self) -> Bundle:
        segments = self._empty_segments()
        kinds = []
        if self.run is not None:
            self._close(segments, kinds)
        bundle = Bundle(segments, self.pos, True, False, False, self.pos, kinds)
        self.pos += bundle.total
        self.prev_pos = None
        return bundle


class Packer:
    """The bit packer: bundles in, stream words out, low bit first, at most one word a call.

    `add` takes one cycle's bundle (or None) and returns the word written in that P cycle as
    (word, bits) or None; after the stop bundle, `add(None)` drains what is held."""

    def __init__(self, table: Table):
        self.table = table
        self.clear()

    def clear(self):
        self.held = 0
        self.occ = 0
        self.draining = False
        self.max_occ = 0
        self.overflow = False

    def add(self, bundle):
        word_w = self.table.word_w
        if bundle is not None:
            assert not self.draining, "a bundle after the stop"
            self.held |= bundle.value << self.occ
            self.occ += bundle.total
            if bundle.end:
                self.draining = True
        out = None
        if self.occ >= word_w:
            out = (self.held & mask(word_w), word_w)
            self.held >>= word_w
            self.occ -= word_w
        elif self.draining and self.occ > 0:
            out = (self.held, self.occ)
            self.held = 0
            self.occ = 0
        if self.occ > self.table.stage_max:
            self.overflow = True
        self.max_occ = max(self.max_occ, self.occ)
        return out

    def drained(self) -> bool:
        return self.draining and self.occ == 0


def encode_stream(table: Table, cycles, sync_words: int, trig_cycles=()):
    """Encode a list of (valid, record) cycles, all captured, then the stop. Returns the
    bundles and the stream words [(word, bits)]: the software view of one capture."""
    compare = Compare(table)
    encoder = Encoder(table)
    packer = Packer(table)
    bundles, words = [], []
    trig_set = set(trig_cycles)
    for index, (valid, record) in enumerate(cycles):
        stage = compare.step(valid, record, False, index)
        bundle = encoder.cycle(stage, index in trig_set, sync_words)
        bundles.append(bundle)
        out = packer.add(bundle)
        if out:
            words.append(out)
    bundle = encoder.stop()
    bundles.append(bundle)
    out = packer.add(bundle)
    while True:
        if out:
            words.append(out)
        if packer.drained():
            break
        out = packer.add(None)
    return bundles, words, packer
