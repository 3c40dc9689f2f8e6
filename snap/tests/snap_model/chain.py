"""The chain in two forms: a stream-level model of a chain of segments as built (the block
model uses it), and a flop-level model of one snap_seg (the segment bench and the
controller bench use it; the model tests check that a chain of them gives the stream)."""

from dataclasses import dataclass

from . import defs as D
from .bits import mask, to_words

# -- token -----------------------------------------------------------------------------------


@dataclass(frozen=True)
class Token:
    mode: int = 0
    shift: int = 0
    cap: int = 0
    cnt: int = 0
    lanes_log2: int = 0

    def pack(self) -> int:
        return ((self.mode & 3) << 10 | (self.shift & 1) << 9 | (self.cap & 1) << 8
                | (self.cnt & 0x1F) << 3 | (self.lanes_log2 & 7))

    @staticmethod
    def unpack(word: int) -> "Token":
        return Token(word >> 10 & 3, word >> 9 & 1, word >> 8 & 1, word >> 3 & 0x1F, word & 7)


IDLE_TOKEN = Token()


def record(seg_w: int, seg_id: int, data: int) -> list:
    """A segment's record as words: its header word, then its data from bit 0."""
    return [D.header_word(seg_w, seg_id)] + to_words(data & mask(seg_w), seg_w)


# -- stream-level chain ----------------------------------------------------------------------


class Chain:
    """Segments as built, listed from the last (nearest the controller's tail, chain
    position SEGMENTS - 1 in a correct chain) to the first; each (SEG_W, SEG_ID)."""

    def __init__(self, segments, chain_w: int, return_stages: int = 0):
        """return_stages: flops between the last segment and the controller's inputs, on the
        returned token and the tail alike (a slow return path; the bench can set it)."""
        self.segments = list(segments)
        self.chain_w = chain_w
        self.return_stages = return_stages
        self.reset()

    @staticmethod
    def correct(p: D.Params) -> "Chain":
        return Chain([(p.SEG_W_TAB[i], p.SEG_ID_TAB[i]) for i in range(p.SEGMENTS)],
                     p.CHAIN_W)

    def reset(self):
        self.sel = [1] * len(self.segments)

    @property
    def stages(self) -> int:
        """Flop stages from the controller's chain outputs back to its inputs."""
        return len(self.segments) + self.return_stages

    def capture_offsets(self, segments: int) -> list:
        """Per segment (tail first), its capture cycle after the specified one: 0 up to the
        SEGMENTS-th place from the head, then one more per place."""
        stages = len(self.segments)
        return [max(0, (stages - 1 - index) - segments + 1) for index in range(stages)]

    def select_pass(self, head_bits) -> list:
        """Shift len(head_bits) SELECT beats in; return the readback beats (lane 0)."""
        shifts = len(head_bits)
        stream = list(self.sel) + list(head_bits)
        readback = stream[:shifts]
        new = []
        for index in range(self.stages):
            incoming = self.sel[index + 1:] + list(head_bits)
            new.append(incoming[shifts - 1] if shifts else self.sel[index])
        self.sel = new
        return readback

    def dump_words(self, data, payload_words: int) -> list:
        """The first `payload_words` words of the stream: the records of the selected
        segments in chain order from the tail, then the head's zeros. data[index] is the
        value each segment captured (listed as self.segments)."""
        words = []
        for index, (seg_w, seg_id) in enumerate(self.segments):
            if self.sel[index]:
                words += record(seg_w, seg_id, data[index])
        words += [0] * max(0, payload_words - len(words))
        return words[:payload_words]


# -- flop-level segment ------------------------------------------------------------------------


class SegModel:
    """One snap_seg, flop by flop. Values not loaded since reset are None (data flops are not
    reset); a register R of L bits is kept as (value, known-bit mask)."""

    def __init__(self, seg_w: int, seg_id: int, chain_w: int):
        self.seg_w = seg_w
        self.seg_id = seg_id
        self.chain_w = chain_w
        self.length = 32 * D.record_words(seg_w)
        self.data_q = None
        self.r_val = 0
        self.r_known = 0
        self.o_val = 0
        self.o_known = 0
        self.reset()

    def reset(self):
        self.ctl_q = IDLE_TOKEN
        self.sel_q = 1
        self.wait_q = 0
        self.wait_armed = 0
        self.captures = 0

    # outputs of the current cycle
    def ctl_o(self) -> Token:
        tok = self.ctl_q
        if tok.cap and tok.cnt != 0:
            return Token(tok.mode, tok.shift, tok.cap, tok.cnt - 1, tok.lanes_log2)
        return tok

    def chain_o(self):
        """(value, known mask) of the output stage."""
        return self.o_val, self.o_known

    def cap_now(self) -> bool:
        tok = self.ctl_q
        if tok.cap and tok.cnt == 0:
            return True
        return bool(self.wait_armed and self.wait_q == 0)

    def step(self, data_i: int, ctl_i: Token, chain_i: int, chain_known: int = None):
        """The edge at the end of the cycle."""
        chain_known = mask(self.chain_w) if chain_known is None else chain_known
        tok = self.ctl_q
        full = mask(self.chain_w)
        # capture countdown
        capture = self.cap_now()
        if tok.cap and tok.cnt != 0:
            self.wait_q = tok.cnt - 1
            self.wait_armed = 1
        elif self.wait_armed:
            if self.wait_q == 0:
                self.wait_armed = 0
            else:
                self.wait_q -= 1
        if capture and self.sel_q:
            self.captures += 1
            if self.data_q is None:
                self.r_val, self.r_known = 0, 0
            else:
                words = record(self.seg_w, self.seg_id, self.data_q)
                value = 0
                for index, word in enumerate(words):
                    value |= word << (32 * index)
                self.r_val, self.r_known = value, mask(self.length)
        if tok.shift:
            if tok.mode == D.MODE_SELECT:
                new_sel = chain_i & 1 if chain_known & 1 else None
                self.o_val, self.o_known = self.sel_q if self.sel_q is not None else 0, (
                    full if self.sel_q is not None else full & ~1)
                self.sel_q = new_sel
            elif tok.mode == D.MODE_DUMP and self.sel_q:
                lanes = 1 << tok.lanes_log2
                self.o_val = self.r_val & full
                self.o_known = self.r_known & full
                top = self.length - lanes
                self.r_val = (self.r_val >> lanes) | ((chain_i & mask(lanes)) << top)
                self.r_known = (self.r_known >> lanes) | ((chain_known & mask(lanes)) << top)
            elif tok.mode in (D.MODE_DUMP, D.MODE_TEST):
                self.o_val, self.o_known = chain_i & full, chain_known & full
        self.data_q = data_i & mask(self.seg_w)
        self.ctl_q = ctl_i


class SegChain:
    """Flop-level segments linked as in the specification's wiring (listed from the first,
    fed by the controller's head, to the last, feeding its tail)."""

    def __init__(self, segments_first_to_last, chain_w: int):
        self.segs = [SegModel(w, i, chain_w) for w, i in segments_first_to_last]
        self.chain_w = chain_w

    def reset(self):
        for seg in self.segs:
            seg.reset()

    def outputs(self):
        """(ctl_o, chain_o value, chain_o known) of the last segment in this cycle."""
        last = self.segs[-1]
        value, known = last.chain_o()
        return last.ctl_o(), value, known

    def step(self, data_first_to_last, ctl_in: Token, head: int):
        ins = []
        ctl, beat, known = ctl_in, head, mask(self.chain_w)
        for seg in self.segs:
            ins.append((ctl, beat, known))
            ctl = seg.ctl_o()
            beat, known = seg.chain_o()
        for seg, data, (ctl, beat, known) in zip(self.segs, data_first_to_last, ins):
            seg.step(data, ctl, beat, known)
