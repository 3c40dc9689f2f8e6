"""Unit tests of the reference model: the stream-level chain against a chain of flop-level
segments driven by the specification's token schedule, the formulas, the memory layout."""

import random

import pytest

from snap_model import defs as D
from snap_model.block import Access, Block
from snap_model.chain import Chain, SegChain, Token

BUILDS = {
    "default": D.Params.make(),
    "mixed_w1": D.Params.make(segments=5, chain_w=1, widths=[1, 33, 64, 7, 100]),
    "mixed_w32": D.Params.make(segments=6, chain_w=32, widths=[512, 5, 32, 31, 96, 1]),
}


class TokenSchedule:
    """The controller's side of one capture and dump as the specification times it: the
    capture token in A + 1, B DUMP tokens from A + N + 1, head zeros; beats framed by the
    returned token delayed twice, the tail beat once."""

    def __init__(self, p: D.Params, chain: SegChain, accept: int, mask: int, lanes: int):
        self.p = p
        self.chain = chain
        self.accept = accept
        self.beats = p.beats(mask, lanes)
        self.lanes = lanes
        self.first = accept + p.SEGMENTS + 1

    def token(self, cycle: int) -> Token:
        p = self.p
        log2 = D.log2(self.lanes)
        if cycle == self.accept + 1:
            return Token(mode=D.MODE_DUMP, cap=1, cnt=p.SEGMENTS - 1, lanes_log2=log2)
        if self.first <= cycle < self.first + self.beats:
            return Token(mode=D.MODE_DUMP, shift=1, lanes_log2=log2)
        return Token()

    def run(self, data_of, cycles: int):
        taken = []
        ctl_back_q = Token()
        ctl_back_qq = Token()
        tail_q = (0, 0)
        captures = []
        for cycle in range(cycles):
            if ctl_back_qq.shift:
                taken.append((cycle, tail_q))
            ctl_out, beat, known = self.chain.outputs()
            for seg in self.chain.segs:
                if seg.cap_now() and seg.sel_q:
                    captures.append(cycle)
            ctl_back_qq, ctl_back_q, tail_q = ctl_back_q, ctl_out, (beat, known)
            self.chain.step(data_of(cycle), self.token(cycle), 0)
        return taken, captures


@pytest.mark.parametrize("build", list(BUILDS))
@pytest.mark.parametrize("kind", ["all", "one", "random"])
def test_flop_chain_matches_stream(build, kind):
    p = BUILDS[build]
    rng = random.Random(hash((build, kind)) & 0xFFFF)
    if kind == "all":
        mask = p.all_mask
    elif kind == "one":
        mask = 1 << rng.randrange(p.SEGMENTS)
    else:
        mask = rng.randrange(1, 1 << p.SEGMENTS)
    lanes_options = [1 << k for k in range(D.log2(p.CHAIN_W) + 1)]
    lanes = rng.choice(lanes_options)
    order = list(range(p.SEGMENTS - 1, -1, -1))  # first (head side) to last
    chain = SegChain([(p.SEG_W_TAB[i], p.SEG_ID_TAB[i]) for i in order], p.CHAIN_W)
    for seg, i in zip(chain.segs, order):
        seg.sel_q = (mask >> i) & 1
    history = {}

    def data_of(cycle):
        values = [rng.getrandbits(p.SEG_W_TAB[i]) for i in order]
        history[cycle] = values
        return values

    accept = 3
    sched = TokenSchedule(p, chain, accept, mask, lanes)
    cycles = sched.first + sched.beats + p.SEGMENTS + 10
    taken, captures = sched.run(data_of, cycles)
    # every selected segment captures data_i of A + N in the cycle A + N + 1
    assert set(captures) == {accept + p.SEGMENTS + 1}
    assert len(captures) == bin(mask).count("1")
    # beats: B of them, no bubble, the last in the tail flop at t + B + N + 1
    assert len(taken) == sched.beats
    assert [c for c, _ in taken] == list(range(sched.first + p.SEGMENTS + 2,
                                               sched.first + p.SEGMENTS + 2 + sched.beats))
    assert taken[-1][0] - sched.first + 1 == p.dump_cycles(mask, lanes)
    stream = 0
    for index, (_, (beat, known)) in enumerate(taken):
        assert known & ((1 << lanes) - 1) == (1 << lanes) - 1
        stream |= (beat & ((1 << lanes) - 1)) << (index * lanes)
    words = [(stream >> (32 * w)) & D.MASK32 for w in range(p.payload_words(mask))]
    stream_chain = Chain.correct(p)
    stream_chain.sel = [(mask >> i) & 1 for i in range(p.SEGMENTS)]
    captured = history[accept + p.SEGMENTS]
    data_tail_first = list(reversed(captured))
    assert words == stream_chain.dump_words(data_tail_first, p.payload_words(mask))


@pytest.mark.parametrize("build", list(BUILDS))
def test_flop_select_pass(build):
    """SELECT tokens from L + 1, head bit k in L + 1 + k + 1: every segment ends with its mask
    bit, the old bits come back segment 0 first, as the stream model says."""
    p = BUILDS[build]
    rng = random.Random(5)
    order = list(range(p.SEGMENTS - 1, -1, -1))
    chain = SegChain([(p.SEG_W_TAB[i], p.SEG_ID_TAB[i]) for i in order], p.CHAIN_W)
    old = rng.randrange(1 << p.SEGMENTS)
    new = rng.randrange(1, 1 << p.SEGMENTS)
    for seg, i in zip(chain.segs, order):
        seg.sel_q = (old >> i) & 1
    landing = 2
    back = []
    ctl_q = Token()
    ctl_qq = Token()
    tail_q = 0
    for cycle in range(landing + 3 * p.SEGMENTS + 8):
        if ctl_qq.shift:
            back.append((cycle, tail_q & 1))
        ctl_out, beat, _ = chain.outputs()
        ctl_qq, ctl_q, tail_q = ctl_q, ctl_out, beat
        shift = landing + 1 <= cycle <= landing + p.SEGMENTS
        tok = Token(mode=D.MODE_SELECT, shift=1) if shift else Token()
        head_k = cycle - landing - 2
        head = (new >> head_k) & 1 if 0 <= head_k < p.SEGMENTS else 0
        chain.step([0] * p.SEGMENTS, tok, head)
    assert [seg.sel_q for seg in chain.segs] == [(new >> i) & 1 for i in order]
    assert [bit for _, bit in back] == [(old >> k) & 1 for k in range(p.SEGMENTS)]
    assert back[-1][0] == landing + 2 * p.SEGMENTS + 2
    stream = Chain.correct(p)
    stream.sel = [(old >> i) & 1 for i in range(p.SEGMENTS)]
    assert stream.select_pass([(new >> k) & 1 for k in range(p.SEGMENTS)]) == [
        (old >> k) & 1 for k in range(p.SEGMENTS)]
    assert stream.sel == [(new >> i) & 1 for i in range(p.SEGMENTS)]


def test_formulas_at_defaults():
    p = BUILDS["default"]
    assert p.CAP_LAT == 17
    assert p.beats(p.all_mask, 8) == 192
    assert p.dump_cycles(p.all_mask, 8) == 210
    assert p.done_after_trig_in(p.all_mask, 8) == 230
    assert p.payload_words(p.all_mask) == 48
    assert p.slot_lines(p.all_mask) == 13
    assert p.DEPTH // p.slot_lines(p.all_mask) == 19
    assert p.header(3) == 0x5A00_4003


def test_validation_reasons():
    p = BUILDS["default"]
    cfg = D.reset_config(p)
    assert D.validate(cfg, p) == 0
    assert D.validate(D.make_config(p, select=0), p) == D.REASON_SELECT_EMPTY
    for bad in (0, 3, 16, 63):
        assert D.validate(D.make_config(p, chain_w=bad), p) == D.REASON_CHAIN_W_BAD
    assert D.validate(D.make_config(p, periodic_en=1, period=0), p) == D.REASON_PERIOD_ZERO
    assert D.validate(D.make_config(p, select=0, chain_w=0), p) == D.REASON_SELECT_EMPTY


def run_block(block, cycles, trig=(), accesses=()):
    trig = set(trig)
    accesses = dict(accesses)
    for _ in range(cycles):
        c = block.cycle
        block.step(int(c in trig), accesses.get(c))


def test_block_capture_and_ring():
    """Default build: trig_i in T; capture of data_i(T + 17), done at T + 230; 19 slots, the
    20th wraps to line 0 and held stays 19."""
    p = BUILDS["default"]
    rng = random.Random(1)
    history = {}

    def data_at(cycle):
        if cycle not in history:
            history[cycle] = [rng.getrandbits(64) for _ in range(p.SEGMENTS)]
        return history[cycle]

    block = Block(p, data_at=data_at)
    run_block(block, 5)
    for n in range(20):
        t_pin = block.cycle
        run_block(block, 240, trig=[t_pin])
        snap = block.snapshots[-1]
        assert snap.captured_cycle == t_pin + p.CAP_LAT
        assert snap.done == t_pin + 230
        assert snap.words[1] == history[t_pin + 17][0] & D.MASK32
        assert snap.slot == (13 * n if n < 19 else 0)
    assert block.held == 19 and block.wrapped


def test_block_missed_and_refused():
    p = BUILDS["default"]
    block = Block(p, data_at=lambda c: [0] * p.SEGMENTS)
    run_block(block, 3)
    t_pin = block.cycle
    accept = t_pin + 1
    done = accept + 2 * p.SEGMENTS + 192 + 5
    # pins: accepted, missed at A + 1 (pin A), missed at done (pin done - 1), taken at done + 1
    run_block(block, 600, trig=[t_pin, accept, done - 1, done])
    outcomes = [(c, o) for c, _, o in block.triggers]
    assert outcomes == [(accept, "accepted"), (accept + 1, "missed"), (done, "missed"),
                        (done + 1, "accepted")]
    assert block.counts[D.TRIG_MISSED] == 2


def test_block_landing_gate():
    """A trigger missed in a COMMIT's landing cycle L is decided under the copy active in L:
    fault_en 0xF staged to 0xB counts it (trig_o in L + 2; the pin masked by 0xB from then),
    0xB staged to 0xF does not."""
    p = BUILDS["default"]
    for old_en, new_en in ((0xF, 0xB), (0xB, 0xF)):
        block = Block(p, data_at=lambda c: [0] * p.SEGMENTS)
        run_block(block, 3)
        if old_en != D.reset_config(p).fault_en:
            c = block.cycle
            run_block(block, 6, accesses={
                c: Access(True, D.CFG_STAGED + D.CFG_FAULT_EN, old_en),
                c + 1: Access(True, D.REG_COMMAND, D.CMD_COMMIT)})
        c = block.cycle
        landing = c + 3
        accesses = {c: Access(True, D.REG_COMMAND, D.CMD_CLEAR),
                    c + 1: Access(True, D.CFG_STAGED + D.CFG_FAULT_EN, new_en),
                    landing - 1: Access(True, D.REG_COMMAND, D.CMD_COMMIT)}
        pins = {}
        for _ in range(12):
            pins[block.cycle] = block.pins_out()
            block.step(int(block.cycle == landing - 1), accesses.get(block.cycle))
        counted = old_en >> D.TRIG_MISSED & 1
        assert block.last_landing == landing
        assert block.triggers == [(landing, 1 << D.SRC_TRIG_IN, "missed")]
        assert block.counts[D.TRIG_MISSED] == counted
        assert block.sticky == counted << D.TRIG_MISSED
        assert block.fv[:4] == (D.TRIG_MISSED, 0, 0, 1 << D.SRC_TRIG_IN) if counted else (
            block.fv is None)
        assert [cycle - landing for cycle, pin in pins.items() if pin[0]] == (
            [2] if counted else [])
        assert not any(pin[1] for pin in pins.values())
