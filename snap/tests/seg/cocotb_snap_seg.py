"""snap_seg unit bench: three builds (1 bit at CHAIN_W 1, 33 bits at 8, 512 bits at 32) driven
with token streams of every mode against the flop-level segment model; ctl_o and chain_o
compared in every cycle (chain_o where the model knows its bits)."""

import random

import cocotb

from snap_env.bench import Bench
from snap_model import defs as D
from snap_model.bits import mask
from snap_model.chain import SegModel, Token

SEGS = {"a": (1, 0xA1, 1), "b": (33, 0xB2, 8), "c": (512, 0xC3, 32)}


class Stream:
    """Token and chain-input stream of one segment, pass by pass; a shift never meets a
    capture (the controller never sends them so)."""

    def __init__(self, rng: random.Random, chain_w: int, kinds):
        self.rng = rng
        self.chain_w = chain_w
        self.kinds = kinds
        self.plan = []
        self.counts = {}

    def refill(self):
        rng = self.rng
        kind = rng.choice(self.kinds)
        self.counts[kind] = self.counts.get(kind, 0) + 1
        max_log2 = D.log2(self.chain_w)
        if kind == "select":
            for _ in range(rng.randrange(1, 4)):
                bit = int(rng.random() < 0.75)
                self.plan.append((Token(mode=D.MODE_SELECT, shift=1),
                                  bit | rng.getrandbits(self.chain_w) & ~1))
        elif kind == "capture":
            cnt = rng.choice([0, 1, 2, rng.randrange(32), 31])
            self.plan.append((Token(mode=rng.randrange(4), cap=1, cnt=cnt,
                                    lanes_log2=rng.randrange(max_log2 + 1)), 0))
            for _ in range(cnt + 1):
                self.plan.append((self.quiet(), rng.getrandbits(self.chain_w)))
        elif kind in ("dump", "dump_long"):
            log2 = rng.randrange(max_log2 + 1)
            beats = rng.randrange(1, 40) if kind == "dump" else rng.randrange(100, 600)
            for _ in range(beats):
                self.plan.append((Token(mode=D.MODE_DUMP, shift=1, lanes_log2=log2),
                                  rng.getrandbits(self.chain_w)))
                if rng.random() < 0.05:
                    self.plan.append((self.quiet(), rng.getrandbits(self.chain_w)))
        elif kind == "test":
            for _ in range(rng.randrange(1, 4)):
                self.plan.append((Token(mode=D.MODE_TEST, shift=1),
                                  rng.getrandbits(self.chain_w)))
        elif kind == "none":
            self.plan.append((Token(mode=D.MODE_NONE, shift=1,
                                    lanes_log2=rng.randrange(max_log2 + 1)),
                              rng.getrandbits(self.chain_w)))
        else:
            for _ in range(rng.randrange(1, 5)):
                self.plan.append((self.quiet(), rng.getrandbits(self.chain_w)))

    def quiet(self) -> Token:
        return Token(mode=self.rng.randrange(4), lanes_log2=self.rng.randrange(6))

    def next(self):
        if not self.plan:
            self.refill()
        return self.plan.pop(0)


class SegBench(Bench):
    def __init__(self, dut, seed: int, kinds):
        super().__init__(dut, watchdog_cycles=200_000)
        self.rng = random.Random(seed)
        self.models = {k: SegModel(w, i, cw) for k, (w, i, cw) in SEGS.items()}
        self.streams = {k: Stream(random.Random(seed * 7 + n), cw, kinds)
                        for n, (k, (_, _, cw)) in enumerate(SEGS.items())}
        self.compared_bits = 0
        self.captures_seen = {k: 0 for k in SEGS}

    def sig(self, key, name):
        return getattr(self.dut, f"{name}_{key}_{'o' if name in ('chain_o', 'ctl_o') else 'i'}")

    def reset_inputs(self):
        for key in SEGS:
            getattr(self.dut, f"ctl_{key}_i").value = 0
            getattr(self.dut, f"chain_{key}_i").value = 0
            getattr(self.dut, f"data_{key}_i").value = 0

    def on_reset(self):
        for model in self.models.values():
            model.reset()
        for stream in self.streams.values():
            stream.plan = []

    def drive_inputs(self, reset: bool):
        for key, model in self.models.items():
            width, _, chain_w = SEGS[key]
            data = self.rng.getrandbits(width)
            if reset:
                tok, beat = Token(), self.rng.getrandbits(chain_w)
            else:
                tok, beat = self.streams[key].next()
            getattr(self.dut, f"data_{key}_i").value = data
            getattr(self.dut, f"ctl_{key}_i").value = tok.pack()
            getattr(self.dut, f"chain_{key}_i").value = beat
            if not reset:
                if model.cap_now() and model.sel_q:
                    self.captures_seen[key] += 1
                model.step(data, tok, beat)
            else:
                # in reset the control flops hold their reset values; data flops still load
                model.data_q = data & mask(width)

    def sample_outputs(self):
        for key, model in self.models.items():
            _, _, chain_w = SEGS[key]
            got_ctl = int(getattr(self.dut, f"ctl_{key}_o").value)
            want_ctl = model.ctl_o().pack()
            if got_ctl != want_ctl:
                self.error(f"cycle {self.cycle_no} seg {key}: ctl_o {Token.unpack(got_ctl)} "
                           f"expected {Token.unpack(want_ctl)}")
            value, known = model.chain_o()
            got = int(getattr(self.dut, f"chain_{key}_o").value)
            if (got ^ value) & known:
                self.error(f"cycle {self.cycle_no} seg {key}: chain_o {got:#x} expected "
                           f"{value:#x} on bits {known:#x}")
            self.compared_bits += bin(known).count("1")


async def start(dut, seed, kinds) -> SegBench:
    bench = SegBench(dut, seed, kinds)
    await bench.start_clock(bench.reset_inputs)
    await bench.hold_reset(3)
    return bench


ALL = ["select", "capture", "dump", "dump", "test", "none", "quiet", "capture", "dump_long"]


@cocotb.test()
async def reset_values(dut):
    """Out of reset: idle token out, every segment selected (a DUMP of an uncaptured
    register shows nothing known, a SELECT readback shows 1)."""
    bench = await start(dut, 1, ["quiet"])
    await bench.cycles(5)
    for key in SEGS:
        if bench.models[key].sel_q != 1:
            bench.error(f"seg {key}: model select bit not 1 after reset")
    bench.check("reset_values")


@cocotb.test()
async def select_bypass_header(dut):
    """Select passes, then captures and dumps: the header word (SEG_ID, SEG_W, marker) and
    the data of the capture cycle come out first; unselected segments bypass."""
    bench = await start(dut, 2, ["select", "capture", "capture", "dump", "dump_long", "test",
                                 "quiet"])
    await bench.cycles(12000)
    bench.check("select_bypass_header")
    if min(bench.captures_seen.values()) < 3:
        bench.error(f"too few captures {bench.captures_seen}")
    bench.check("select_bypass_header")


@cocotb.test()
async def capture_countdown(dut):
    """Capture tokens with counts 0 to 31 (every mode field), each followed by a dump."""
    bench = await start(dut, 3, ["capture", "dump", "capture", "dump_long", "quiet"])
    await bench.cycles(8000)
    bench.check("capture_countdown")


@cocotb.test()
async def random_tokens(dut):
    """Every kind of token at random, lanes from 1 to CHAIN_W."""
    bench = await start(dut, 4, ALL)
    await bench.cycles(15000)
    bench.check("random_tokens")


@cocotb.test()
async def reset_in_operation(dut):
    """rst_ni in the middle of passes: control flops to reset (select bits 1, idle token,
    countdown cleared); the passes after it behave."""
    bench = await start(dut, 5, ALL)
    for _ in range(6):
        await bench.cycles(bench.rng.randrange(50, 700))
        await bench.hold_reset(bench.rng.randrange(1, 3))
    await bench.cycles(2000)
    bench.check("reset_in_operation")
