"""Unit benches of trace_comp: the packer (bundles in, words out) and the compare and encode
stages (records in, bundles out), each bit-exact against the model in every cycle."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from tcomp_model.bits import mask
from tcomp_model.coding import (MARKER_VALUE, Bundle, field_code, run_token, sync_head)
from tcomp_model.fields import (MARK_LEN, RUN_LONG, SYNC_HEAD, Table,
                                survey_record)
from tcomp_model.stream import activity_stream
from tcomp_model.units import EncodeTimed, PackerTimed

SEG_W = 69
SEG_LEN_W = 7
SEED = int(os.environ.get("TCOMP_SEED", "31"))  # fixed; the variable serves exploration runs
TABLE = Table()


class Mismatch(AssertionError):
    pass


def value_of(handle, name=None) -> int:
    value = handle.value
    if not value.is_resolvable:
        raise Mismatch(f"{name or handle._name} is unknown: {value}")
    return int(value)


def pack_segments(segments):
    values = 0
    lengths = 0
    for index, (value, length) in enumerate(segments):
        values |= value << (SEG_W * index)
        lengths |= length << (SEG_LEN_W * index)
    return values, lengths


def unpack_segments(values: int, lengths: int, count: int):
    return [((values >> (SEG_W * k)) & mask(SEG_W), (lengths >> (SEG_LEN_W * k)) & mask(7))
            for k in range(count)]


class UnitsEnv:
    def __init__(self, dut, watchdog: int = 300_000):
        self.dut = dut
        self.table = TABLE
        self.pw = int(dut.PW.value)
        self.packer = PackerTimed(self.table)
        self.encode = EncodeTimed(self.table, self.pw)
        self.watchdog = watchdog
        self.cycles = 0
        self.errors = []
        self.expect_pack = (0, 0, 0, 0, 0)
        self.expect_bundle = None
        self.words = []  # (word, bits) written by the packer
        self.max_occ = 0
        self.time = 0

    def error(self, message):
        if len(self.errors) < 10:
            self.dut._log.error(message)
        self.errors.append(message)

    def check(self, what):
        if self.errors:
            first, count = self.errors[0], len(self.errors)
            self.errors = []
            raise Mismatch(f"{what}: {count} mismatches, first: {first}")

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk_i, 2, unit="ns").start())
        await self.reset(3)

    def _idle(self):
        dut = self.dut
        for name in ("pk_clear_i", "pk_valid_i", "pk_end_i", "pk_val_i", "pk_len_i",
                     "pk_total_i", "cm_valid_i", "cm_rec_i", "cm_trig_i", "cm_time_i",
                     "en_clear_i", "en_cap_i", "en_stop_i", "en_trig_i"):
            getattr(dut, name).value = 0
        dut.en_sync_words_i.value = 64

    async def reset(self, cycles=1):
        self.dut.rst_ni.value = 0
        self._idle()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.packer.reset()
        self.encode.reset()
        self.expect_pack = (0, 0, 0, 0, 0)
        self.expect_bundle = None
        self.rst_cycle = 0

    # ------------------------------------------------------------------------------------
    async def cycle(self, bundle=None, pk_clear=False, record=None, valid=0, trig=0,
                    en_clear=False, cap=False, stop=False, trig_e=False, sync_words=64):
        """One cycle of both chains: compare, drive, step the models."""
        self.cycles += 1
        if self.cycles > self.watchdog:
            raise Mismatch(f"cycle watchdog: past {self.watchdog} cycles")
        dut = self.dut
        # ---- packer outputs of this cycle
        got = (value_of(dut.pk_wr_o), value_of(dut.pk_word_o), value_of(dut.pk_word_bits_o),
               value_of(dut.pk_done_o), value_of(dut.pk_occ_o))
        want = self.expect_pack
        if got[0] != want[0] or got[3:] != want[3:] or (want[0] and got[1:3] != want[1:3]):
            self.error(f"cycle {self.cycles}: packer wr/word/bits/done/occ "
                       f"{got[0]}/{got[1]:#x}/{got[2]}/{got[3]}/{got[4]}, expected "
                       f"{want[0]}/{want[1]:#x}/{want[2]}/{want[3]}/{want[4]}")
        if got[0]:
            self.words.append((got[1], got[2]))
        if value_of(dut.pk_ovf_o):
            self.error(f"cycle {self.cycles}: ovf_o high")
        # ---- encoder bundle outputs of this cycle (from the previous E cycle)
        self._compare_bundle()
        # ---- drive
        dut.pk_clear_i.value = int(pk_clear)
        if bundle is not None:
            values, lengths = pack_segments(bundle.segments)
            dut.pk_valid_i.value = 1
            dut.pk_end_i.value = int(bundle.end)
            dut.pk_val_i.value = values
            dut.pk_len_i.value = lengths
            dut.pk_total_i.value = bundle.total
        else:
            dut.pk_valid_i.value = 0
            dut.pk_end_i.value = 0
        record = record if record is not None else 0
        dut.cm_valid_i.value = int(valid)
        dut.cm_rec_i.value = record
        dut.cm_trig_i.value = int(trig)
        dut.cm_time_i.value = self.time
        dut.en_clear_i.value = int(en_clear)
        dut.en_cap_i.value = int(cap)
        dut.en_stop_i.value = int(stop)
        dut.en_trig_i.value = int(trig_e)
        dut.en_sync_words_i.value = sync_words
        stage, sync, pos, out_bundle = self.encode.step(int(valid), record, int(trig),
                                                        self.time, en_clear, cap, stop,
                                                        trig_e, sync_words)
        self._compare_e(stage, sync, pos, cap)
        if cap and not en_clear and not stop:
            # sync_o is combinational on this cycle's cap_i: read it half way to the edge
            await Timer(500, unit="ps")
            got_sync = value_of(dut.en_sync_o)
            if got_sync != int(sync):
                self.error(f"cycle {self.cycles}: sync_o {got_sync} expected {int(sync)}")
        self.expect_bundle = out_bundle
        self.expect_pack = self.packer.step(bundle, pk_clear)
        self.max_occ = max(self.max_occ, self.packer.packer.occ)
        self.time = (self.time + 1) & mask(64)
        await FallingEdge(dut.clk_i)

    def _compare_e(self, stage, sync, pos, cap):
        dut = self.dut
        # pos_o is a flop: the position of this cycle's bundle.
        got_pos = value_of(dut.en_pos_o)
        if got_pos != pos:
            self.error(f"cycle {self.cycles}: pos_o {got_pos} expected {pos}")
        if stage is None:
            return
        table = self.table
        got = {"valid": value_of(dut.l_valid_o), "same": value_of(dut.l_same_o),
               "trig": value_of(dut.l_trig_o), "time": value_of(dut.l_time_o),
               "changed": value_of(dut.l_changed_o), "rec_len": value_of(dut.l_rec_len_o)}
        want = {"valid": int(stage.valid), "same": int(stage.same), "trig": int(stage.trig),
                "time": stage.time, "changed": stage.changed, "rec_len": stage.rec_len}
        if got != want:
            self.error(f"cycle {self.cycles}: L stage {got} expected {want}")
            return
        if value_of(dut.l_full_o) != stage.full:
            self.error(f"cycle {self.cycles}: l_full_o {value_of(dut.l_full_o):#x} expected "
                       f"{stage.full:#x}")
        codes_value = (value_of(dut.l_code_o) if stage.changed or self.cycles % 16 == 0
                       else 0)
        codes = unpack_segments(codes_value, value_of(dut.l_len_o), table.nf)
        if codes != [tuple(code) for code in stage.codes]:
            self.error(f"cycle {self.cycles}: field codes {codes} expected {stage.codes}")

    def _compare_bundle(self):
        dut = self.dut
        want = self.expect_bundle
        valid = value_of(dut.bnd_valid_o)
        if want is None:
            if valid:
                self.error(f"cycle {self.cycles}: bnd_valid_o high, no bundle expected")
            return
        if not valid:
            self.error(f"cycle {self.cycles}: no bundle, expected {want.kinds}")
            return
        nseg = 3 + self.table.nf
        total = value_of(dut.bnd_total_o)
        # The segment values are read when there are bits (and every 16th cycle): a value
        # with no length is also checked at the top level, where it would reach the ring.
        values = (value_of(dut.bnd_val_o) if total or want.total or self.cycles % 16 == 0
                  else 0)
        segments = unpack_segments(values, value_of(dut.bnd_len_o), nseg)
        got = {"end": value_of(dut.bnd_end_o), "total": total,
               "sync": value_of(dut.bnd_sync_o), "trig": value_of(dut.bnd_trig_o)}
        expect = {"end": int(want.end), "total": want.total, "sync": int(want.sync),
                  "trig": int(want.trig)}
        if got != expect or segments != [tuple(s) for s in want.segments]:
            self.error(f"cycle {self.cycles}: bundle {got} {segments} expected {expect} "
                       f"{want.segments} ({want.kinds})")
            return
        if want.sync or want.trig:
            tok_pos = value_of(dut.bnd_tok_pos_o)
            if tok_pos != want.tok_pos & mask(self.pw):
                self.error(f"cycle {self.cycles}: bnd_tok_pos_o {tok_pos} expected "
                           f"{want.tok_pos & mask(self.pw)}")

    async def flush(self, cycles=8):
        for _ in range(cycles):
            await self.cycle()


# =========================================================================================
# Packer
# =========================================================================================
def seg_max(table: Table, index: int) -> int:
    if index == 0:
        return RUN_LONG
    if index == 1:
        return MARK_LEN
    if index == 2:
        return SYNC_HEAD
    return table.fields[index - 3].code_max()


def random_bundle(rng, table: Table, budget: int, kind=None) -> Bundle:
    """A bundle of one of the encoder's shapes, at most `budget` bits long."""
    nseg = 3 + table.nf
    for _ in range(50):
        shape = kind or rng.choice(["empty", "run", "marker_run", "record", "record",
                                    "marker_record", "sync", "run_sync", "free"])
        segments = [(0, 0)] * nseg
        if shape in ("run", "marker_run", "run_sync") or (shape == "record"
                                                          and rng.random() < 0.3):
            kind_bit, count = rng.randrange(2), rng.choice([1, 8, 9, 4096, rng.randrange(
                1, 4097)])
            segments[0] = run_token(kind_bit, count)
        if shape in ("marker_run", "marker_record"):
            segments[1] = (MARKER_VALUE, MARK_LEN)
        if shape in ("record", "marker_record"):
            changed = rng.randrange(1, 1 << table.nf)
            segments[2] = (changed << 1, 1 + table.nf)
            for index, f in enumerate(table.fields):
                if changed >> index & 1:
                    if f.delta and rng.random() < 0.5:
                        length = 1 + f.dwidth
                        segments[3 + index] = (rng.getrandbits(f.dwidth) << 1, length)
                    elif f.delta:
                        segments[3 + index] = (1 | rng.getrandbits(f.width) << 1,
                                               1 + f.width)
                    else:
                        segments[3 + index] = (rng.getrandbits(f.width), f.width)
        if shape in ("sync", "run_sync"):
            segments[2] = sync_head(rng.randrange(2), rng.randrange(2), rng.getrandbits(64))
            for index, f in enumerate(table.fields):
                segments[3 + index] = (rng.getrandbits(f.width), f.width)
        if shape == "free":  # any length up to each segment's maximum
            for index in range(nseg):
                length = rng.randrange(0, seg_max(table, index) + 1)
                segments[index] = (rng.getrandbits(length) if length else 0, length)
        bundle = Bundle(segments, 0)
        if bundle.total <= budget:
            return bundle
    return Bundle([(0, 0)] * nseg, 0)


class BoundSource:
    """Bundles that keep the specification's window bound: the leaky bucket of the bits
    given less WORD_W per cycle never exceeds EXCESS."""

    def __init__(self, table: Table):
        self.table = table
        self.bucket = 0

    def budget(self) -> int:
        return self.table.excess + self.table.word_w - self.bucket

    def take(self, bundle):
        total = bundle.total if bundle is not None else 0
        self.bucket = max(0, self.bucket + total - self.table.word_w)
        assert self.bucket <= self.table.excess


def empty_bundle(table: Table) -> Bundle:
    """The bundle of a captured cycle inside a run: valid, no bits."""
    return Bundle([(0, 0)] * (3 + table.nf), 0)


async def pack_run(env: UnitsEnv, bundles, tail: int = 8, gaps: bool = False):
    """Give the bundles, one a cycle, then let the packer drain. A None is a cycle with no
    bits: an empty bundle, as a run cycle gives, or with `gaps` no bundle at all."""
    for bundle in bundles:
        if bundle is None and not gaps:
            bundle = empty_bundle(env.table)
        await env.cycle(bundle=bundle)
    await env.flush(tail)


def legal(bundles, table: Table) -> bool:
    source = BoundSource(table)
    for bundle in bundles:
        total = bundle.total if bundle is not None else 0
        if source.bucket + total - table.word_w > table.excess:
            return False
        source.take(bundle)
    return True


def stop_bundle(rng, table: Table, with_run=True) -> Bundle:
    segments = [(0, 0)] * (3 + table.nf)
    if with_run:
        segments[0] = run_token(rng.randrange(2), rng.randrange(1, 4097))
    return Bundle(segments, 0, True)


def check_stream(env: UnitsEnv, bundles, what: str):
    """The words written carry the bundles' bits in order, bits past the end zero."""
    stream, length = 0, 0
    for bundle in bundles:
        if bundle is not None:
            stream |= bundle.value << length
            length += bundle.total
    got, got_len = 0, 0
    for word, bits in env.words:
        if word >> bits:
            raise Mismatch(f"{what}: a word has bits set above its {bits} bits")
        got |= word << got_len
        got_len += 128
    if got != stream:
        raise Mismatch(f"{what}: the words do not carry the bundles' bits")


@cocotb.test()
async def pack_length_classes(dut):
    """Random bundles of every shape (empty, run, marker, record, sync, with run closes,
    free segment lengths) under the window bound, with idle cycles, then the stop."""
    env = UnitsEnv(dut)
    await env.start()
    rng = random.Random(SEED)
    for round_ in range(6):
        source = BoundSource(env.table)
        bundles = []
        for _ in range(800):
            if rng.random() < 0.1:
                bundle = None
            else:
                bundle = random_bundle(rng, env.table, source.budget())
            source.take(bundle)
            bundles.append(bundle)
        bundles.append(stop_bundle(rng, env.table, with_run=round_ % 2 == 0))
        env.words = []
        await pack_run(env, bundles)
        check_stream(env, bundles, f"round {round_}")
        await env.cycle(pk_clear=True)
        await env.flush(3)
    env.check("pack_length_classes")


@cocotb.test()
async def pack_idle_cycles(dut):
    """Cycles with no bundle at all (bnd_valid_i low) between bundles: the packer still
    writes a word it holds, every cycle being a P cycle of the bound's proof."""
    env = UnitsEnv(dut)
    await env.start()
    rng = random.Random(SEED + 9)
    source = BoundSource(env.table)
    bundles = []
    for _ in range(600):
        bundle = None if rng.random() < 0.2 else random_bundle(rng, env.table,
                                                              source.budget())
        source.take(bundle)
        bundles.append(bundle)
    bundles.append(stop_bundle(rng, env.table))
    env.words = []
    await pack_run(env, bundles, gaps=True)
    check_stream(env, bundles, "idle cycles")
    env.check("pack_idle_cycles")


@cocotb.test()
async def pack_word_boundaries(dut):
    """Bundles that end exactly at a word boundary, one bit before and one bit after it, a
    sync bundle starting at a boundary, and stops that leave 0, 1, 127, 128 and 129 bits."""
    env = UnitsEnv(dut)
    await env.start()
    rng = random.Random(SEED + 1)
    table = env.table
    nseg = 3 + table.nf

    def free(length):
        segments = [(0, 0)] * nseg
        left = length
        for index in range(nseg):
            take = min(left, seg_max(table, index))
            segments[index] = (rng.getrandbits(take) if take else 0, take)
            left -= take
        assert left == 0
        return Bundle(segments, 0)

    sync = random_bundle(rng, table, 999, "sync")
    for fill in (0, 1, 127, 128, 129, 255, 256, 257):
        for stop_run in (False, True):
            bundles = []
            left = fill
            while left:
                take = min(left, 100)
                bundles.append(free(take))
                left -= take
            bundles.append(sync)
            bundles.append(free(128 - sync.total % 128))
            bundles.append(sync)  # a sync at a word boundary
            bundles.append(stop_bundle(rng, table, stop_run))
            assert legal(bundles, table)
            env.words = []
            await pack_run(env, bundles)
            check_stream(env, bundles, f"fill {fill}")
            await env.cycle(pk_clear=True)
    # stops leaving exactly 0 and exactly one word
    for fill in (0, 128, 16):
        bundles = [free(fill)] if fill else []
        bundles.append(Bundle([(0, 0)] * nseg, 0, True))
        env.words = []
        await pack_run(env, bundles)
        check_stream(env, bundles, f"stop at {fill}")
        await env.cycle(pk_clear=True)
    env.check("pack_word_boundaries")


@cocotb.test()
async def pack_back_to_back_max(dut):
    """The longest bundles the bound allows in every cycle: marker plus the longest record
    (116 bits) back to back, a run close and a sync (185 bits) whenever the bucket allows,
    so the occupancy reaches its maximum."""
    env = UnitsEnv(dut)
    await env.start()
    rng = random.Random(SEED + 2)
    table = env.table
    nseg = 3 + table.nf
    longest = [(0, 0)] * nseg
    longest[1] = (MARKER_VALUE, MARK_LEN)
    longest[2] = (mask(table.nf) << 1, 1 + table.nf)
    for index, f in enumerate(table.fields):
        longest[3 + index] = ((1 | rng.getrandbits(f.width) << 1, 1 + f.width) if f.delta
                              else (rng.getrandbits(f.width), f.width))
    record = Bundle(longest, 0)
    assert record.total == table.charge_max
    sync = random_bundle(rng, table, 999, "run_sync")
    while sync.segments[0][1] != RUN_LONG:
        sync = random_bundle(rng, table, 999, "run_sync")
    source = BoundSource(table)
    bundles = []
    for _ in range(4000):
        bundle = sync if source.budget() >= sync.total else record
        if source.budget() < bundle.total:
            bundle = None
        source.take(bundle)
        bundles.append(bundle)
    bundles.append(stop_bundle(rng, table))
    env.words = []
    env.max_occ = 0
    await pack_run(env, bundles)
    check_stream(env, bundles, "back to back")
    if env.max_occ < table.stage_max - 20:
        raise Mismatch(f"intent: occupancy peak {env.max_occ}, STAGE_MAX {table.stage_max}")
    dut._log.info(f"pack_back_to_back_max: occupancy peak {env.max_occ} of {table.stage_max}")
    env.check("pack_back_to_back_max")


@cocotb.test()
async def pack_from_encoder(dut):
    """Bundles the encoder model makes of random record streams at 10, 50 and 100 % activity
    with sync_words at the proof's minimum and triggers."""
    env = UnitsEnv(dut)
    await env.start()
    table = env.table
    rng = random.Random(SEED + 3)
    from tcomp_model.coding import Compare, Encoder
    for round_, activity in enumerate((0.1, 0.5, 1.0)):
        compare, encoder = Compare(table), Encoder(table)
        bundles = []
        for index, item in enumerate(activity_stream(activity, 3000, SEED + round_)):
            stage = compare.step(item.valid, survey_record(item.record), False, index)
            bundles.append(encoder.cycle(stage, rng.random() < 0.02, table.sync_proof_min))
        bundles.append(encoder.stop())
        env.words = []
        await pack_run(env, bundles)
        check_stream(env, bundles, f"activity {activity}")
        await env.cycle(pk_clear=True)
    env.check("pack_from_encoder")


@cocotb.test()
async def pack_clear_and_reset(dut):
    """A clear with bundles in flight and bits held drops them all; a reset in operation
    likewise; the stream after either is packed from bit 0."""
    env = UnitsEnv(dut)
    await env.start()
    rng = random.Random(SEED + 4)
    table = env.table
    for mode in ("clear", "reset", "clear", "reset"):
        source = BoundSource(table)
        for _ in range(rng.randrange(20, 60)):
            bundle = random_bundle(rng, table, source.budget())
            source.take(bundle)
            await env.cycle(bundle=bundle)
        if mode == "clear":
            bundle = random_bundle(rng, table, source.budget())
            await env.cycle(bundle=bundle, pk_clear=True)  # given in the clear's cycle
        else:
            await env.reset(1)
        env.words = []
        source = BoundSource(table)
        bundles = []
        for _ in range(200):
            bundle = random_bundle(rng, table, source.budget())
            source.take(bundle)
            bundles.append(bundle)
        bundles.append(stop_bundle(rng, table))
        await pack_run(env, bundles)
        check_stream(env, bundles, f"after {mode}")
        await env.cycle(pk_clear=True)
    env.check("pack_clear_and_reset")


# =========================================================================================
# Compare and encode
# =========================================================================================
class EncodeDriver:
    """Drives records into compare and, two cycles later, the encoder's controls for them."""

    def __init__(self, env: UnitsEnv):
        self.env = env
        self.controls = []  # controls queued for the E cycle of each driven record

    async def feed(self, items):
        """items: (valid, record, trig, control) with control a dict of the E cycle's
        clear/cap/stop/trig_e/sync_words, applied two cycles after the record."""
        pending = [None, None]
        for valid, record, trig, control in list(items) + [(0, 0, 0, None)] * 2:
            pending.append(control)
            ctrl = pending.pop(0) or {}
            await self.env.cycle(record=record, valid=valid, trig=trig, **ctrl)


def captured(trig_e=False, sync_words=64):
    return {"cap": True, "trig_e": trig_e, "sync_words": sync_words}


def arm_sequence(records, sync_words=64, triggers=()):
    """The records, each captured, after a clear; the stop after the last."""
    items = [(0, 0, 0, {"en_clear": True})]
    for index, (valid, record) in enumerate(records):
        items.append((valid, record, 0, captured(index in triggers, sync_words)))
    items.append((0, 0, 0, {"stop": True}))
    return items


@cocotb.test()
async def encode_token_kinds(dut):
    """Every token: record tokens, repeat and empty runs in short and long form, syncs with
    and without a record and with the trigger bit, markers, the stop with and without an
    open run."""
    env = UnitsEnv(dut)
    await env.start()
    drive = EncodeDriver(env)
    rng = random.Random(SEED)
    table = env.table
    a, b = rng.getrandbits(table.record_w), rng.getrandbits(table.record_w)
    records = ([(1, a)] + [(1, a)] * 8 + [(1, b)] + [(0, 0)] * 8 + [(1, b)] * 9 + [(0, 0)] * 9
               + [(1, a)] * 30 + [(1, b)])
    await drive.feed(arm_sequence(records, sync_words=2, triggers=(0, 5, 20, 40)))
    # the first captured cycle invalid: a sync without a record
    await drive.feed(arm_sequence([(0, 0)] * 5 + [(1, a)] * 3, triggers=(0,)))
    # the stop with no open run
    await drive.feed(arm_sequence([(1, a), (1, b)]))
    await env.flush()
    env.check("encode_token_kinds")


@cocotb.test()
async def encode_delta_limits(dut):
    """Every delta field at the limits of the short form (-2^(D-1), 2^(D-1) - 1) and one past
    them, across the wrap of the field, and repeat fields changing alone."""
    env = UnitsEnv(dut)
    await env.start()
    drive = EncodeDriver(env)
    table = env.table
    values = [0] * table.nf
    records = [(1, table.join(values))]
    kinds = {"short": 0, "literal": 0}
    for index, f in enumerate(table.fields):
        if f.delta:
            half = 1 << (f.dwidth - 1)
            for start in (0, mask(f.width), 1 << (f.width - 1), (1 << (f.width - 1)) - 1):
                for delta in (half - 1, -half, half, -half - 1, 1, -1, 0x5A5A):
                    values[index] = start
                    records.append((1, table.join(values)))
                    old = values[index]
                    values[index] = (start + delta) & mask(f.width)
                    _, _, short = field_code(table, index, values[index], old)
                    kinds["short" if short else "literal"] += 1
                    records.append((1, table.join(values)))
        else:
            for value in (1, mask(f.width), 0):
                values[index] = value
                records.append((1, table.join(values)))
    await drive.feed(arm_sequence(records))
    await env.flush()
    if kinds["short"] < 20 or kinds["literal"] < 20:
        raise Mismatch(f"intent: {kinds}")
    env.check("encode_delta_limits")


@cocotb.test()
async def encode_run_saturation(dut):
    """Runs of 4,095, 4,096, 4,097 and 8,193 cycles of both kinds: the full run is closed at
    4,096 and the next cycle starts a new one."""
    env = UnitsEnv(dut)
    await env.start()
    drive = EncodeDriver(env)
    rng = random.Random(SEED + 1)
    table = env.table
    records = []
    for length in (4096, 4097, 8193):
        record = rng.getrandbits(table.record_w)
        records += [(1, record)] * (length + 1)
        records += [(0, 0)] * (length if length < 8000 else 9)
    await drive.feed(arm_sequence(records, sync_words=table.sync_min))
    await env.flush()
    env.check("encode_run_saturation")


@cocotb.test()
async def encode_trigger_in_run(dut):
    """Trigger cycles inside repeat and empty runs (the run is closed, a marker, a new run),
    two trigger cycles in a row, a trigger on a sync cycle and on the first cycle of a run."""
    env = UnitsEnv(dut)
    await env.start()
    drive = EncodeDriver(env)
    rng = random.Random(SEED + 2)
    table = env.table
    a = rng.getrandbits(table.record_w)
    records = [(1, a)] * 40 + [(0, 0)] * 40 + [(1, a)] * 5
    await drive.feed(arm_sequence(records, sync_words=3,
                                  triggers=(0, 10, 11, 12, 20, 41, 50, 51, 79, 80, 81)))
    await env.flush()
    env.check("encode_trigger_in_run")


async def sync_placement(dut, gaps: bool, what: str):
    env = UnitsEnv(dut)
    await env.start()
    drive = EncodeDriver(env)
    rng = random.Random(SEED + 3)
    stream = activity_stream(1.0, 3000, SEED)
    items = [(0, 0, 0, {"en_clear": True})]
    for item in stream:
        control = captured(rng.random() < 0.01, rng.randrange(1, 7))
        if gaps and rng.random() < 0.02:
            control = {}  # not captured
        items.append((item.valid, survey_record(item.record), 0, control))
    items.append((0, 0, 0, {"stop": True}))
    await drive.feed(items)
    await env.flush()
    env.check(what)


@cocotb.test()
async def encode_sync_placement(dut):
    """Sync placement with sync_words from 1 to 6, changing in every cycle (the value of the
    sync cycle holds until the next sync)."""
    await sync_placement(dut, False, "encode_sync_placement")


@cocotb.test()
async def encode_uncoded_cycles(dut):
    """As encode_sync_placement with cycles that are not captured between captured ones: a
    cycle after one that was not coded is no sync cycle."""
    await sync_placement(dut, True, "encode_uncoded_cycles")


@cocotb.test()
async def encode_random(dut):
    """Random streams at 10, 50 and 100 % activity with random triggers, stops, clears and
    idle cycles, with a reset in operation."""
    env = UnitsEnv(dut)
    await env.start()
    drive = EncodeDriver(env)
    rng = random.Random(SEED + 4)
    for round_, activity in enumerate((0.1, 0.5, 1.0, 0.5)):
        items = [(0, 0, 0, {"en_clear": True})]
        stopped = False
        for item in activity_stream(activity, 2500, SEED + round_):
            if stopped:
                control = {"en_clear": True} if rng.random() < 0.05 else {}
                stopped = not control
            elif rng.random() < 0.002:
                control, stopped = {"stop": True}, True
            else:
                control = captured(rng.random() < 0.01, rng.choice([2, 5, 64]))
            items.append((item.valid, survey_record(item.record), rng.random() < 0.05,
                          control))
        items.append((0, 0, 0, {"stop": True}))
        await drive.feed(items)
        if round_ == 2:
            await env.reset(1)
    await env.flush()
    env.check("encode_random")
