"""Cycle models of single units for the unit benches: the packer with its O, S, P timing, and
the compare and encode stages with theirs (units chapter of the specification)."""

from collections import deque

from .bits import mask
from .coding import Compare, Encoder, Packer
from .fields import Table

PACK_LATENCY = 2  # a bundle given in cycle t is in P in t + 2, its word on word_o in t + 3
COMPARE_LATENCY = 2  # compare inputs in cycle k are seen by the encoder in k + 2


class PackerTimed:
    """Packer unit: step() takes the inputs of one cycle and returns the outputs expected in
    the next cycle: (wr, word, word_bits, done, occ)."""

    def __init__(self, table: Table):
        self.table = table
        self.packer = Packer(table)
        self.reset()

    def reset(self):
        self.packer.clear()
        self.pipe = deque([None] * PACK_LATENCY)
        self.done_sent = False
        self.outputs = (0, 0, 0, 0, 0)

    def step(self, bundle, clear: bool):
        packer = self.packer
        if clear:
            self.pipe = deque([None] * PACK_LATENCY)
            packer.clear()
            self.done_sent = False
            self.outputs = (0, 0, 0, 0, 0)
            return self.outputs
        at_p = self.pipe.popleft()
        self.pipe.append(bundle)
        if at_p is not None and at_p.end:
            self.done_sent = False
        # Every cycle is a P cycle: with no bundle it still writes a word it holds.
        out = packer.add(at_p)
        done = 0
        if packer.draining and packer.drained() and not self.done_sent:
            done = 1
            self.done_sent = True
        if out is None:
            self.outputs = (0, 0, 0, done, packer.occ)
        else:
            self.outputs = (1, out[0], out[1], done, packer.occ)
        return self.outputs


class EncodeTimed:
    """Compare and encode: step() takes the compare inputs of cycle k and the encoder controls
    of cycle k (for the record that entered compare in k - 2). It returns the expected
    E-stage outputs of cycle k (sync, pos, the L stage) and the bundle outputs of k + 1."""

    def __init__(self, table: Table, pw: int):
        self.table = table
        self.pw = pw
        self.compare = Compare(table)
        self.encoder = Encoder(table)
        self.reset()

    def reset(self):
        self.compare.reset()
        self.encoder.clear()
        self.pipe = deque([None] * COMPARE_LATENCY)
        self.stopped = False

    def step(self, valid, record, trig, time, clear, cap, stop, trig_e, sync_words):
        """Returns (l_stage or None, sync, pos, bundle or None)."""
        # The compare unit's reference moves in its C stage, one cycle after its input.
        stage_in = self.pipe.popleft()
        self.pipe.append((valid, record, trig, time))
        stage = None
        if stage_in is not None:
            stage = self.compare.step(*stage_in)
        pos = self.encoder.pos & mask(self.pw)
        bundle = None
        sync = None
        if clear:
            self.encoder.clear()
        elif stop:
            bundle = self.encoder.stop()
        elif cap:
            assert stage is not None
            bundle = self.encoder.cycle(stage, trig_e, sync_words)
            sync = bundle.sync
        else:
            self.encoder.not_coded()
        return stage, sync, pos, bundle

