"""Top-level bench of trace_comp: the record stream and the register port driven in lockstep
with the block model; every capture read back over the register slave, decoded with the
specification's decoder and compared with the records driven, bit for bit."""

import json
import os
import random

import cocotb

from tcomp_model import regs as R
from tcomp_model.bits import mask
from tcomp_model.coding import field_code
from tcomp_model.fields import DEFAULT_FIELDS, WIDE_FIELDS, Table, survey_record
from tcomp_model.harness import Harness, Mismatch
from tcomp_model.stream import PortStream, StreamParams

SEED = int(os.environ.get("TCOMP_SEED", "21"))  # fixed; the variable serves exploration runs
FIGURES = {}
TARGETS = {"random_10": 4.0, "random_50": 1.5}


def save_figure(case: str, line: str, passed: bool = True, **extra):
    FIGURES[case] = {"line": line, "pass": passed, **extra}
    path = os.environ.get("TCOMP_FIGURES")
    if path:
        with open(path, "w") as handle:
            json.dump(FIGURES, handle)


HARNESSES = {}


def checked(case: str):
    """Decorator: after the case, its decoded-record count goes to the figures."""
    def wrap(func):
        async def run(dut):
            await func(dut)
            harness = HARNESSES.pop("current", None)
            if harness is not None and case not in FIGURES:
                save_figure(case, f"{harness.records_checked} records decoded bit for bit, "
                            f"{harness.total_cycles} cycles",
                            records_checked=harness.records_checked)
            elif harness is not None:
                FIGURES[case]["line"] += f"; {harness.records_checked} records checked"
                FIGURES[case]["records_checked"] = harness.records_checked
                save_figure(case, FIGURES[case]["line"], FIGURES[case]["pass"],
                            **{k: v for k, v in FIGURES[case].items()
                               if k not in ("line", "pass")})
        run.__name__ = func.__name__
        run.__qualname__ = func.__qualname__
        run.__doc__ = func.__doc__
        return run
    return wrap


async def make(dut, watchdog: int = 400_000) -> Harness:
    ring_words = int(dut.RING_WORDS.value)
    auto_arm = bool(int(dut.AUTO_ARM.value))
    fields = WIDE_FIELDS if os.environ.get("TCOMP_FIELDS") == "wide" else DEFAULT_FIELDS
    harness = Harness(Table(fields, ring_words), dut, auto_arm, watchdog)
    HARNESSES["current"] = harness
    await harness.start()
    return harness


def stream_source(activity: float, seed: int, trig_at=(), **overrides):
    """The default stream (tcomp_model.stream) on the default table; on another table, the
    same activity with each active cycle changing every field with p 0.5, a delta field by
    a short delta with p 0.5."""
    fields = os.environ.get("TCOMP_FIELDS")
    gen = PortStream(StreamParams(activity=activity, **overrides), seed)
    state = {"n": 0, "values": None}
    trig_set = set(trig_at)
    table = Table(WIDE_FIELDS) if fields == "wide" else None
    rng = random.Random(seed)

    def source():
        item = gen.next()
        state["n"] += 1
        trig = int(state["n"] in trig_set)
        if table is None:
            return item.valid, survey_record(item.record), trig
        if state["values"] is None:
            state["values"] = [rng.getrandbits(f.width) for f in table.fields]
        if item.active:
            values = state["values"]
            for index, f in enumerate(table.fields):
                if rng.random() < 0.5:
                    if f.delta and rng.random() < 0.5:
                        half = 1 << (f.dwidth - 1)
                        values[index] = (values[index] + rng.randrange(-half, half)) \
                            & mask(f.width)
                    else:
                        values[index] = rng.getrandbits(f.width)
        return item.valid, table.join(state["values"]), trig

    return source


def worst_values(table: Table, rng: random.Random, previous):
    """Field values that all differ from `previous`, each delta field by a delta that is
    not short: the longest record token."""
    values = []
    for f, old in zip(table.fields, previous):
        if f.delta:
            low = 1 << (f.dwidth - 1)
            magnitude = rng.randrange(low + 1, 1 << (f.width - 1))
            delta = magnitude if rng.random() < 0.5 else -magnitude
            values.append((old + delta) & mask(f.width))
        else:
            values.append((old + rng.randrange(1, 1 << f.width)) & mask(f.width))
    return values


def worst_source(table: Table, seed: int, trig_every: bool = False):
    rng = random.Random(seed)
    state = {"values": [0] * table.nf}

    def source():
        state["values"] = worst_values(table, rng, state["values"])
        return 1, table.join(state["values"]), int(trig_every)

    return source


async def arm(harness: Harness):
    await harness.command(R.CMD_ARM)


async def disarm(harness: Harness):
    await harness.write(R.REG_DISARM, 1)


def check_packer_bound(harness: Harness, what: str):
    table = harness.table
    if harness.model.packer.max_occ > table.stage_max:
        raise Mismatch(f"{what}: the model's packer held {harness.model.packer.max_occ} "
                       f"bits, above STAGE_MAX {table.stage_max}: the bound does not hold")


# -----------------------------------------------------------------------------------------
@cocotb.test()
@checked("identification")
async def identification(dut):
    """Identification, parameter and field-table words, configuration reset values and the
    status after reset, every read compared with the model."""
    h = await make(dut)
    addrs = ([R.REG_MAGIC, R.REG_VERSION, R.REG_PARAM, R.REG_PARAM_RING,
              R.REG_PARAM_HIST_BASE, R.REG_PARAM_SYNC, R.REG_PARAM_POST, R.REG_COMMAND,
              R.REG_DISARM, R.REG_IRQ_ENABLE, R.REG_IRQ_PENDING]
             + list(range(R.REG_FIELD0, R.REG_FIELD0 + 16))
             + [R.CFG_STAGED + k for k in range(3)] + [R.CFG_ACTIVE + k for k in range(3)]
             + [R.REG_STATUS, R.REG_COMMIT_STATUS, R.REG_COMMIT_COUNT, R.REG_FAULT_STICKY,
                R.REG_FV_INFO, R.REG_SERR_INFO, R.REG_FAULT_COUNT0, R.REG_FAULT_COUNT0 + 1,
                R.REG_TIME_LOAD_LO, R.REG_TIME_LOAD_HI])
    values = await h.read_many(addrs)
    magic, _ = values[0]
    if magic != R.MAGIC:
        raise Mismatch(f"REG_MAGIC {magic:#x}")
    if not h.model.auto_arm:
        # IDLE: the window is empty (a read is out of range, not running)
        await h.read(h.table.hist_base)
    await h.run(8)
    h.check("identification")


@cocotb.test()
@checked("worst_case_full_rate")
async def worst_case_full_rate(dut):
    """Every field changes every cycle by a delta that is not short, at full rate, through
    several wraps: every record back from the oldest sync point, no stall, no overflow."""
    h = await make(dut)
    table = h.table
    h.source = worst_source(table, SEED)
    await h.configure(post_count=100_000)
    await arm(h)
    await h.run(3 * table.ring_words * table.word_w // table.rec_max)
    await disarm(h)
    result = await h.check_capture("worst_case_full_rate")
    check_packer_bound(h, "worst_case_full_rate")
    value, _ = await h.read(R.REG_FAULT_STICKY)
    if value:
        raise Mismatch(f"worst case: sticky events {value:#x} (PACK_OVERFLOW must never set)")
    save_figure("worst_case_full_rate",
                f"{result['decoded_records']} records decoded bit for bit from the oldest "
                f"sync point after {result['words_written']} words written "
                f"(model packer peak {h.model.packer.max_occ} of STAGE_MAX "
                f"{table.stage_max} bits)")


@cocotb.test()
@checked("worst_case_trigger_every_cycle")
async def worst_case_trigger_every_cycle(dut):
    """The worst stream with trig_i high in every cycle: a marker in every cycle, the first
    trigger placed at the first captured cycle (a sync), the capture ends by its room stop."""
    h = await make(dut)
    h.source = worst_source(h.table, SEED + 1, trig_every=True)
    await h.configure(post_count=100_000)
    await arm(h)
    await h.run(200)
    await h.check_capture("worst_case_trigger_every_cycle")
    check_packer_bound(h, "worst_case_trigger_every_cycle")
    if h.model.stop_cause != R.STOP_ROOM:
        raise Mismatch(f"intent: the model stopped by cause {h.model.stop_cause}, not room")


@cocotb.test()
@checked("long_runs")
async def long_runs(dut):
    """Empty and repeat runs across the short/long boundary (8, 9 cycles), at the counter's
    saturation (4,096 and 4,097 cycles) and beyond it (8,193 cycles)."""
    h = await make(dut)
    table = h.table
    rng = random.Random(SEED)
    await h.configure(post_count=100_000)
    await arm(h)

    def new_record():
        return rng.getrandbits(table.record_w)

    record = new_record()
    for length in (1, 8, 9, 4096, 4097, 8193):
        await h.cycle(1, record)
        for _ in range(length):  # repeat run
            await h.cycle(1, record)
        record = new_record()
        await h.cycle(1, record)
        for _ in range(length):  # empty run
            await h.cycle(0, rng.getrandbits(table.record_w))
        record = new_record()
    await disarm(h)
    await h.check_capture("long_runs")
    tokens = h.model.stats["tokens"]
    if tokens.get("run_repeat", 0) < 9 or tokens.get("run_empty", 0) < 9:
        raise Mismatch(f"intent: tokens {tokens}")


@cocotb.test()
@checked("delta_limits")
async def delta_limits(dut):
    """Each delta field at the limits of the short form and one past them, across the wrap
    of the field's width, alone and with every field changing by a short delta."""
    h = await make(dut)
    table = h.table
    await h.configure(post_count=100_000)
    await arm(h)
    values = [0] * table.nf
    kinds = {"short": 0, "literal": 0}

    async def emit(new_values):
        nonlocal values
        for index, f in enumerate(table.fields):
            if f.delta and new_values[index] != values[index]:
                _, _, short = field_code(table, index, new_values[index], values[index])
                kinds["short" if short else "literal"] += 1
        values = list(new_values)
        await h.cycle(1, table.join(values))

    for index, f in enumerate(table.fields):
        if not f.delta:
            continue
        half = 1 << (f.dwidth - 1)
        for start in (0, 1 << (f.width - 1), mask(f.width), 12345 & mask(f.width)):
            for delta in (half - 1, -half, half, -half - 1, 1, -1):
                base = list(values)
                base[index] = start
                await emit(base)
                step = list(base)
                step[index] = (start + delta) & mask(f.width)
                await emit(step)
    # every field changing by a short delta (delta fields) every cycle
    rng = random.Random(SEED)
    for _ in range(300):
        step = list(values)
        for index, f in enumerate(table.fields):
            if f.delta:
                half = 1 << (f.dwidth - 1)
                step[index] = (values[index] + rng.choice([-half, half - 1, 1, -1])) \
                    & mask(f.width)
            else:
                step[index] = (values[index] + 1) & mask(f.width)
        await emit(step)
    await disarm(h)
    await h.check_capture("delta_limits")
    if kinds["short"] < 100 or kinds["literal"] < 20:
        raise Mismatch(f"intent: field codes {kinds}")


@cocotb.test()
@checked("trigger_in_run")
async def trigger_in_run(dut):
    """A trigger inside a repeat run, inside an empty run, by SW_TRIGGER inside a run, and on
    the first captured cycle after ARM (the sync token carries the mark)."""
    h = await make(dut)
    table = h.table
    rng = random.Random(SEED)
    record = rng.getrandbits(table.record_w)
    # 1: trig_i inside a repeat run
    await h.configure(post_count=40)
    await arm(h)
    for k in range(60):
        await h.cycle(1, record, int(k == 25))
    await h.check_capture("trigger in a repeat run")
    # 2: trig_i on an empty cycle inside an empty run
    await arm(h)
    for k in range(60):
        await h.cycle(0, rng.getrandbits(table.record_w), int(k == 30))
    await h.check_capture("trigger in an empty run")
    # 3: SW_TRIGGER inside a repeat run
    await arm(h)
    h.source = lambda: (1, record, 0)
    await h.run(20)
    await h.command(R.CMD_SW_TRIGGER)
    await h.run(60)
    await h.check_capture("software trigger in a run")
    # 4: trig_i on the records around ARM: the first captured cycle is a trigger sync
    h.source = lambda: (1, record, 1)
    await h.run(3)
    await arm(h)
    h.source = lambda: (1, record, 0)
    await h.run(60)
    await h.check_capture("trigger on the sync cycle")
    if not h.model.trigger_cycles or h.model.capture_log[0][0] != h.model.trigger_cycles[0]:
        raise Mismatch("intent: the first captured cycle is not the trigger cycle")
    h.source = None


@cocotb.test()
@checked("post_count_and_disarm")
async def post_count_and_disarm(dut):
    """Post counts 0 and 1 (the trigger cycle is the last or next to last), DISARM in PRE
    (no trigger) and in POST, ARM in POST (the capture starts again)."""
    h = await make(dut)
    h.source = stream_source(0.5, SEED)
    for post in (0, 1, 7):
        await h.configure(post_count=post)
        await arm(h)
        await h.run(50)
        h.source = stream_source(0.5, SEED + post, trig_at=[3])
        await h.check_capture(f"post count {post}")
    await h.configure(post_count=5000)
    await arm(h)
    await h.run(500)
    await disarm(h)
    # REG_STATUS in every cycle of the drain: draining, then DONE in the specified cycle
    await h.read_many([R.REG_STATUS] * 12)
    await h.check_capture("DISARM in PRE")
    await arm(h)
    h.source = stream_source(0.5, SEED + 9, trig_at=[100])
    await h.run(400)
    await disarm(h)
    await h.check_capture("DISARM in POST")
    await arm(h)
    h.source = stream_source(0.5, SEED + 10, trig_at=[50])
    await h.run(200)
    await arm(h)  # ARM in POST
    await h.run(300)
    await disarm(h)
    await h.check_capture("ARM in POST")


async def random_case(dut, case: str, activity: float, cycles: int, post: int,
                      seed: int):
    h = await make(dut)
    table = h.table
    h.source = stream_source(activity, seed)
    await h.configure(post_count=post)
    await arm(h)
    h.source = stream_source(activity, seed + 1, trig_at=[cycles])
    result = await h.check_capture(case)
    check_packer_bound(h, case)
    ratio = result["ratio_total"]
    # The targets are the specification's for the default record.
    target = TARGETS.get(case) if table.fields == DEFAULT_FIELDS else None
    line = (f"{activity:.0%} activity, {result['records_in']} records in "
            f"{result['words_written']} words written: {ratio:.2f} records per word"
            + (f" (target {target}:1)" if target else " (no target)")
            + f"; from the oldest sync point {result['decoded_records']} records in "
            f"{result['words'] - result['sync_index']} ring words "
            f"({result['ratio_ring']:.2f} per word), decoded bit for bit; stop cause "
            f"{result['stop_cause']}, wrapped {result['wrapped']}")
    passed = target is None or ratio >= target
    save_figure(case, line, passed, ratio=ratio, records=result["decoded_records"],
                ring_words=table.ring_words)
    if not passed:
        raise Mismatch(f"{case}: compression {ratio:.2f} below {target}")


@cocotb.test()
@checked("random_10")
async def random_10(dut):
    """A long random stream at 10 % activity through wraps, a trigger, the post count."""
    ring = int(dut.RING_WORDS.value)
    await random_case(dut, "random_10", 0.1, 45 * ring, 3 * ring, SEED + 10)


@cocotb.test()
@checked("random_50")
async def random_50(dut):
    ring = int(dut.RING_WORDS.value)
    await random_case(dut, "random_50", 0.5, 14 * ring, 2 * ring, SEED + 50)


@cocotb.test()
@checked("random_100")
async def random_100(dut):
    ring = int(dut.RING_WORDS.value)
    await random_case(dut, "random_100", 1.0, 8 * ring, ring, SEED + 100)


@cocotb.test()
@checked("reset_in_operation")
async def reset_in_operation(dut):
    """rst_ni low for one cycle in the middle of a capture, the stream going on; then a new
    capture (ARM) is decoded and compared."""
    h = await make(dut)
    h.source = stream_source(0.5, SEED)
    await h.configure(post_count=100_000, sync_words=h.table.sync_min + 3)
    await arm(h)
    await h.run(700)
    h.submit(False, h.table.hist_base)  # a read in flight is dropped by the reset
    await h.run(2)
    await h.reset(1, drive_source=True)
    await h.run(300)
    await h.read_many([R.REG_STATUS, R.CFG_ACTIVE + R.CFG_SYNC_WORDS, R.REG_RECORDS_IN])
    await arm(h)
    await h.run(900)
    await disarm(h)
    await h.check_capture("capture after a reset in operation")
    h.check("reset_in_operation")


@cocotb.test()
@checked("capture_from_reset")
async def capture_from_reset(dut):
    """With AUTO_ARM the block leaves reset in PRE: the capture that starts there, from its
    first sync, is decoded and compared (times included)."""
    h = await make(dut)
    h.source = stream_source(0.5, SEED + 3)
    await h.reset(4)
    await h.run(1500)
    await disarm(h)
    await h.check_capture("capture from reset")


@cocotb.test()
@checked("bad_reads")
async def bad_reads(dut):
    """Trace reads while capturing (err), unmapped reads, reads beyond the valid words,
    writes to read-only and unmapped addresses, bad command codes; the slave error log."""
    h = await make(dut)
    table = h.table
    base = table.hist_base
    h.source = stream_source(0.5, SEED)
    await arm(h)
    await h.run(100)
    bad = [base, base + 3, base + table.ring_words * table.reg_words - 1,
           0x007, 0x00F, 0x014, 0x033, 0x036, 0x042, 0x05F, 0x070, 0x0FF, 0x103, 0x1FF,
           0x203, 0x300, 0x0FFF, base + table.ring_words * table.reg_words, 0xFFFF]
    results = await h.read_many(bad)
    for addr, (_, err) in zip(bad, results):
        if not err:
            raise Mismatch(f"read of {addr:#06x} while capturing: no err")
    for addr in (R.REG_MAGIC, R.REG_STATUS, R.REG_RECORDS_IN, R.CFG_ACTIVE, base, 0x0070,
                 0x0103):
        await h.write(addr, 0xFFFF_FFFF)
    for code in (0, 6, 15):
        await h.command(code)
    await h.read_many([R.REG_SERR_INFO, R.REG_SERR_ADDR, R.REG_SERR_TIME,
                       R.REG_SERR_TIME_HI, R.REG_IRQ_PENDING])
    await disarm(h)
    await h.check_capture("capture with bad accesses")
    valid = h.model.ring.valid()
    beyond = [base + valid * table.reg_words + k for k in (0, 1, 3)] if valid < \
        table.ring_words else []
    await h.read_many(beyond + [base + (valid - 1) * table.reg_words])
    await h.command(R.CMD_CLEAR)
    await h.read_many([R.REG_SERR_INFO, R.REG_SERR_ADDR, R.REG_COMMIT_STATUS])
    h.check("bad_reads")


@cocotb.test()
@checked("commit_rejections")
async def commit_rejections(dut):
    """COMMIT with sync_words below SYNC_MIN, above SYNC_MAX, post_count above POST_MAX and
    both: rejected with the lowest reason, the active copy unchanged; then valid commits and
    a capture under a non-default sync_words."""
    h = await make(dut)
    table = h.table
    status_regs = [R.REG_COMMIT_STATUS, R.REG_COMMIT_COUNT] + [R.CFG_ACTIVE + k
                                                               for k in range(3)]
    cases = [(table.sync_min - 1, 10), (table.sync_max + 1, 10), (table.sync_min, 1 << 24),
             (0, (1 << 32) - 1), (table.sync_max, (1 << 24) - 1), (table.sync_min, 0)]
    for sync_words, post_count in cases:
        await h.configure(sync_words=sync_words, post_count=post_count)
        await h.read_many(status_regs + [R.CFG_STAGED, R.CFG_STAGED + 1])
    await h.command(R.CMD_CLEAR)
    await h.read_many(status_regs)
    await h.configure(sync_words=table.sync_min + 7, post_count=100_000, trig_in_en=0,
                      fault_en=2)
    await h.read_many(status_regs)
    h.source = stream_source(1.0, SEED, trig_at=[100])  # trig_i disabled: no trigger
    await arm(h)
    await h.run(6 * table.ring_words)
    await disarm(h)
    await h.check_capture("capture under sync_words SYNC_MIN + 7")
    if h.model.placed:
        raise Mismatch("intent: trig_in_en 0 and the trigger was placed")


@cocotb.test()
@checked("interrupts")
async def interrupts(dut):
    """Every interrupt cause enabled: commit landed and rejected, slave error, trigger
    placed, DONE entered and the room stop event; irq_o compared in every cycle, the pending
    bits read and cleared."""
    h = await make(dut)
    table = h.table
    await h.write(R.REG_IRQ_ENABLE, mask(R.NUM_IRQ))
    await h.configure(post_count=100_000)
    await h.configure(sync_words=0)
    await h.read(0x0007)
    await h.read(R.REG_IRQ_PENDING)
    await h.write(R.REG_IRQ_PENDING, mask(R.NUM_IRQ))
    await h.read(R.REG_IRQ_PENDING)
    h.source = worst_source(table, SEED, trig_every=False)
    await arm(h)
    await h.run(50)
    h.source = worst_source(table, SEED + 1, trig_every=True)
    await h.check_capture("room stop with interrupts")
    await h.read_many([R.REG_IRQ_PENDING, R.REG_FAULT_STICKY, R.REG_FV_INFO, R.REG_FV_WORDS,
                       R.REG_FV_TIME, R.REG_FV_TIME_HI, R.REG_FAULT_COUNT0])
    await h.write(R.REG_FAULT_STICKY, 1)
    await h.write(R.REG_IRQ_PENDING, mask(R.NUM_IRQ))
    await h.read_many([R.REG_IRQ_PENDING, R.REG_FAULT_STICKY, R.REG_STATUS])
    await h.run(10)
    h.check("interrupts")


@cocotb.test()
@checked("time_load")
async def time_load(dut):
    """A time-base load before ARM, near a 32-bit carry: the decoded times are the loaded
    time base's, across the carry."""
    h = await make(dut)
    await h.write(R.REG_TIME_LOAD_LO, 0xFFFF_FF00)
    await h.write(R.REG_TIME_LOAD_HI, 0x0000_0012)
    await h.read_many([R.REG_TIMESTAMP, R.REG_TIMESTAMP_HI])
    h.source = stream_source(0.5, SEED + 7)
    await arm(h)
    await h.run(2000)
    await disarm(h)
    await h.check_capture("capture after a time load")
    # the 64-bit wrap of the time base inside a capture
    await h.write(R.REG_TIME_LOAD_LO, 0xFFFF_FC00)
    await h.write(R.REG_TIME_LOAD_HI, 0xFFFF_FFFF)
    # the load lands before the first captured record (a load inside a capture is not coded)
    await h.read_many([R.REG_TIME_LOAD_LO, R.REG_TIMESTAMP, R.REG_TIMESTAMP_HI])
    await arm(h)
    await h.run(2000)
    await disarm(h)
    await h.check_capture("capture across the 64-bit wrap of the time base")


@cocotb.test()
@checked("wrap_cuts_token")
async def wrap_cuts_token(dut):
    """Many wraps of a small ring at full activity: the oldest word starts inside a token,
    and the decoding from the oldest sync point still gives back every record."""
    h = await make(dut)
    h.source = stream_source(1.0, SEED + 4)
    await h.configure(post_count=100_000)
    await arm(h)
    await h.run(40 * h.table.ring_words)
    await disarm(h)
    result = await h.check_capture("wrap_cuts_token")
    syncs = h.model.ring.syncs
    if not result["wrapped"] or (syncs and syncs[0][0] == h.model.ring.oldest()
                                 and syncs[0][1] == 0):
        raise Mismatch("intent: the ring's oldest word is not cut")


@cocotb.test()
@checked("room_stop")
async def room_stop(dut):
    """An early trigger with a long post count: the room rule stops the capture before the
    stream reaches the sync before the trigger; event, sticky bit, counter, first event."""
    h = await make(dut)
    h.source = stream_source(1.0, SEED + 5)
    await h.configure(post_count=100_000)
    await arm(h)
    h.source = stream_source(1.0, SEED + 6, trig_at=[30])
    await h.check_capture("room_stop")
    if h.model.stop_cause != R.STOP_ROOM:
        raise Mismatch(f"intent: stop cause {h.model.stop_cause}")
    await h.read_many([R.REG_FAULT_STICKY, R.REG_FV_INFO, R.REG_FV_WORDS, R.REG_FV_TIME,
                       R.REG_FAULT_COUNT0, R.REG_HIST_TRIG])
    h.check("room_stop")


@cocotb.test()
@checked("arm_edge_cases")
async def arm_edge_cases(dut):
    """ARM in PRE, ARM in the cycle after DISARM (the drain cut short), ARM in DONE at once,
    SW_TRIGGER with trig_in_en 0 placing the trigger, a capture at SYNC_MAX."""
    h = await make(dut)
    table = h.table
    h.source = stream_source(1.0, SEED + 20)
    await disarm(h)  # in IDLE (AUTO_ARM 0) or in the capture from reset
    await h.run(20)
    await disarm(h)  # in IDLE or DONE: nothing
    await h.read_many([R.REG_STATUS, R.REG_IRQ_PENDING])
    await h.configure(post_count=300)
    await arm(h)
    await h.run(200)
    await arm(h)  # in PRE
    await h.run(300)
    await disarm(h)
    await arm(h)  # during the drain
    await h.run(400)
    await disarm(h)
    await h.check_capture("ARM during the drain")
    await arm(h)  # in DONE, at once
    await h.run(100)
    await h.configure(trig_in_en=0, sync_words=table.sync_max)
    h.source = stream_source(1.0, SEED + 21, trig_at=range(1, 10_000))
    await h.command(R.CMD_SW_TRIGGER)
    await h.check_capture("SW_TRIGGER with trig_in_en 0, SYNC_MAX")
    await disarm(h)  # in DONE: nothing
    await h.read_many([R.REG_STATUS, R.REG_IRQ_PENDING, R.REG_HIST_VALID])
    if not h.model.placed:
        raise Mismatch("intent: the software trigger was not placed")


def random_access(h: Harness, rng: random.Random):
    """One random register access: reads of every mapped register and of the window,
    unmapped reads, staged writes, commits (valid or not), software triggers, clears,
    interrupt enables and W1C writes."""
    table = h.table
    kind = rng.random()
    if kind < 0.45:
        addr = rng.choice([R.REG_STATUS, R.REG_HIST_VALID, R.REG_HIST_WPTR, R.REG_HIST_TRIG,
                           R.REG_SYNC_OLDEST, R.REG_TAIL_BITS, R.REG_RECORDS_IN,
                           R.REG_CYCLES_IN, R.REG_WORDS_WRITTEN, R.REG_POST_LEFT,
                           R.REG_FAULT_STICKY, R.REG_FV_INFO, R.REG_FV_WORDS, R.REG_FV_TIME,
                           R.REG_FV_TIME_HI, R.REG_SERR_INFO, R.REG_SERR_ADDR,
                           R.REG_SERR_TIME, R.REG_SERR_TIME_HI, R.REG_FAULT_COUNT0,
                           R.REG_FAULT_COUNT0 + 1, R.REG_COMMIT_STATUS, R.REG_COMMIT_COUNT,
                           R.REG_IRQ_PENDING, R.REG_IRQ_ENABLE, R.REG_TIMESTAMP,
                           R.REG_TIMESTAMP_HI, R.CFG_STAGED, R.CFG_STAGED + 1,
                           R.CFG_STAGED + 2, R.CFG_ACTIVE, R.CFG_ACTIVE + 1, R.CFG_ACTIVE + 2])
        h.submit(False, addr)
    elif kind < 0.55:
        h.submit(False, rng.choice([table.hist_base + rng.randrange(table.ring_words
                                                                    * table.reg_words),
                                    0x0007, 0x0033, 0x0203, 0x0400]))
    elif kind < 0.75:
        offset = rng.randrange(3)
        if offset == R.CFG_SYNC_WORDS:
            value = rng.choice([table.sync_min, table.sync_max, table.sync_min - 1,
                                rng.randrange(table.sync_min, table.sync_max + 1)])
        elif offset == R.CFG_POST_COUNT:
            value = rng.choice([0, 5, 200, 5000, 1 << 24])
        else:
            value = rng.randrange(2) | (rng.randrange(4) << 8)
        h.submit(True, R.CFG_STAGED + offset, value)
    elif kind < 0.85:
        h.submit(True, R.REG_COMMAND, R.CMD_COMMIT)
    elif kind < 0.9:
        h.submit(True, R.REG_COMMAND, rng.choice([R.CMD_SW_TRIGGER, R.CMD_CLEAR,
                                                   R.CMD_CANCEL, 9]))
    elif kind < 0.95:
        h.submit(True, R.REG_IRQ_ENABLE, rng.getrandbits(R.NUM_IRQ))
    else:
        h.submit(True, rng.choice([R.REG_IRQ_PENDING, R.REG_FAULT_STICKY]),
                 rng.getrandbits(8))


@cocotb.test()
@checked("random_registers")
async def random_registers(dut):
    """Captures at 50 % activity with random register traffic in one cycle in ten: reads of
    every register while capturing and stopped, configuration writes and commits landing
    mid-capture, software triggers, clears, interrupt enables; each capture decoded."""
    h = await make(dut)
    rng = random.Random(SEED + 30)
    for round_ in range(4):
        h.source = stream_source(0.5, SEED + 30 + round_,
                                 trig_at=[rng.randrange(200, 3000)])
        await arm(h)
        for _ in range(rng.randrange(1000, 4000)):
            if rng.random() < 0.1 and len(h.queue) < 2:
                random_access(h, rng)
            await h.cycle()
            if h.model.state == R.DONE:
                break
        while h.queue:
            await h.cycle()
        if h.model.state != R.DONE and not h.model.stopped:
            await disarm(h)
        await h.check_capture(f"random registers, round {round_}")
        await h.read_many([R.REG_STATUS, R.REG_COMMIT_STATUS, R.REG_SERR_INFO,
                           R.REG_IRQ_PENDING, R.CFG_ACTIVE, R.CFG_ACTIVE + 1,
                           R.CFG_ACTIVE + 2])


@cocotb.test()
@checked("trigger_index_wrap")
async def trigger_index_wrap(dut):
    """The trigger placed in the first words after a multiple of 4 x RING_WORDS stream words
    (where the ring's positions modulo 4 x RING_WORDS wrap) and the oldest word before that
    boundary: REG_HIST_TRIG and REG_SYNC_OLDEST give ring word indices all the same."""
    h = await make(dut)
    table = h.table
    period = 4 * table.ring_words
    base = stream_source(1.0, SEED + 40)
    state = {"fired": False}

    def source():
        valid, record, _ = base()
        word = h.model.encoder.pos // table.word_w
        fire = (not state["fired"] and word >= 2 * period and word % period == 0
                and h.model.state == R.PRE)
        state["fired"] |= fire
        return valid, record, int(fire)

    await h.configure(post_count=5)
    h.source = source
    await arm(h)
    await h.check_capture("trigger_index_wrap")
    if not h.model.placed or h.model.ring.trig[0] // period == h.model.ring.oldest() // period:
        raise Mismatch("intent: the oldest word and the trigger's are not across a "
                       f"boundary of {period} words")


@cocotb.test()
@checked("sync_index_wrap")
async def sync_index_wrap(dut):
    """The capture stopped while a boundary of 4 x RING_WORDS stream words lies between the
    oldest word and the oldest sync point (the sync table's word numbers wrap there):
    REG_SYNC_OLDEST as a ring word index, and the decoding from it."""
    h = await make(dut)
    table = h.table
    period = 4 * table.ring_words
    ring = h.model.ring
    h.source = stream_source(1.0, SEED + 50)
    await h.configure(post_count=100_000, sync_words=table.sync_max)
    await arm(h)
    for _ in range(40 * period):
        oldest = ring.oldest()
        # the boundary between the oldest word and the oldest sync, at least 4 words ahead
        # of the oldest word so that it is still there when DISARM acts
        if (ring.count > 2 * period and ring.syncs
                and oldest % period > ring.syncs[0][0] % period
                and period - oldest % period >= 4):
            break
        await h.cycle()
    else:
        raise Mismatch("intent: no stop point with the boundary between the oldest word "
                       "and the oldest sync")
    await disarm(h)
    await h.check_capture("sync_index_wrap")
    oldest = ring.oldest()
    if not oldest % period > ring.syncs[0][0] % period:
        raise Mismatch("intent: the boundary moved out before the stop")


def random_records(table: Table, seed: int, trig: bool = True):
    """Random records (valid with p 0.7, the previous record again with p 0.3) and, with
    `trig`, trig_i high with p 0.5 in every cycle."""
    rng = random.Random(seed)
    state = {"record": 0}

    def source():
        if rng.random() >= 0.3:
            state["record"] = rng.getrandbits(table.record_w)
        return (int(rng.random() < 0.7), state["record"],
                int(trig and rng.random() < 0.5))

    return source


async def disarm_at(h: Harness, s1: int, what: str) -> dict:
    """From a reset just released: a DISARM whose S1 cycle is cycle `s1` (cycle 0 the first
    with rst_ni high; the grant is high from cycle 1, so `s1` is at least 2), then the
    stopped capture checked against the model and against what the specification fixes."""
    table = h.table
    await h.run(s1 - 1)
    await disarm(h)
    presented = h.recent[-1][0]
    if presented + 1 != s1:
        raise Mismatch(f"{what}: intent: the DISARM's S1 cycle is {presented + 1}, not {s1}")
    errors = []
    try:
        await h.wait_done(budget=60)
    except Mismatch as exc:
        errors.append(str(exc))
    captured = list(h.model.capture_log)
    result = None
    if not errors:
        try:
            result = await h.check_capture(what, allow_empty=True)
        except Mismatch as exc:
            errors.append(str(exc).removeprefix(f"{what}: "))
    regs = [R.REG_STATUS, R.REG_CYCLES_IN, R.REG_RECORDS_IN, R.REG_WORDS_WRITTEN,
            R.REG_HIST_VALID, R.REG_TAIL_BITS, R.REG_SYNC_OLDEST, R.REG_FAULT_STICKY,
            R.REG_IRQ_PENDING]
    values = {addr: value for addr, (value, _) in zip(regs, await h.read_many(regs))}
    window, window_err = await h.read(table.hist_base)
    serr, _ = await h.read(R.REG_SERR_INFO)
    await h.write(R.REG_IRQ_ENABLE, 1 << R.IRQ_HIST_FROZEN)
    await h.run(3)  # irq_o compared with the model in every cycle
    # What the specification fixes, from the driven inputs alone: E cycles 0 to 2 after
    # reset and the DISARM's S1 cycle are not captured, every E cycle between is (the
    # default post count outlasts them), and rec_i in cycle N is in E in cycle N + 3.
    status = values[R.REG_STATUS]
    expect_cycles = max(s1 - 3, 0)
    expect_records = sum(h.inputs[n][0] for n in range(expect_cycles))
    empty = expect_cycles == 0
    if status & 3 != R.DONE or (status >> 12) & 3 != R.STOP_DISARM or status >> 15 & 1:
        errors.append(f"REG_STATUS {status:#06x}: state {R.STATE_NAMES[status & 3]}, stop "
                      f"cause {(status >> 12) & 3}, draining {status >> 15 & 1}; expected "
                      f"DONE, stop cause {R.STOP_DISARM} (DISARM), not draining")
    if values[R.REG_FAULT_STICKY] & (1 << R.EVENT_ROOM_STOP):
        errors.append("ROOM_STOP sticky bit set")
    if not values[R.REG_IRQ_PENDING] >> R.IRQ_HIST_FROZEN & 1:
        errors.append(f"REG_IRQ_PENDING {values[R.REG_IRQ_PENDING]:#x}: no HIST_FROZEN")
    if values[R.REG_CYCLES_IN] != expect_cycles or values[R.REG_RECORDS_IN] != \
            expect_records:
        errors.append(f"REG_CYCLES_IN {values[R.REG_CYCLES_IN]}, REG_RECORDS_IN "
                      f"{values[R.REG_RECORDS_IN]}; expected {expect_cycles} and "
                      f"{expect_records}")
    if len(captured) != expect_cycles:
        errors.append(f"the model captured {len(captured)} cycles, not {expect_cycles}")
    if empty:
        # nothing coded: no word, no tail, no sync point; the index and bit fields of
        # REG_SYNC_OLDEST are left open by the specification then and are not compared
        if (values[R.REG_WORDS_WRITTEN], values[R.REG_HIST_VALID],
                values[R.REG_TAIL_BITS], values[R.REG_SYNC_OLDEST] >> 31) != (0, 0, 0, 0):
            errors.append(f"an empty capture: REG_WORDS_WRITTEN "
                          f"{values[R.REG_WORDS_WRITTEN]}, REG_HIST_VALID "
                          f"{values[R.REG_HIST_VALID]}, REG_TAIL_BITS "
                          f"{values[R.REG_TAIL_BITS]}, REG_SYNC_OLDEST[31] "
                          f"{values[R.REG_SYNC_OLDEST] >> 31}")
        # readout is allowed in DONE: the window read is out of range, not running
        if not window_err or serr & 7 != R.SERR_RD_HIST_RANGE:
            errors.append(f"window read of an empty ring: err {window_err}, logged cause "
                          f"{serr & 7}, expected {R.SERR_RD_HIST_RANGE} (RD_HIST_RANGE)")
    elif window_err or not values[R.REG_SYNC_OLDEST] >> 31:
        errors.append(f"window read err {window_err}, REG_SYNC_OLDEST "
                      f"{values[R.REG_SYNC_OLDEST]:#010x}")
    try:
        h.check("lockstep")
    except Mismatch as exc:
        errors.append(str(exc))
    if errors:
        raise Mismatch(f"{what}: " + "; ".join(errors))
    return {"placed": h.model.placed, "cycles": expect_cycles, "result": result}


@cocotb.test()
@checked("disarm_after_reset")
async def disarm_after_reset(dut):
    """AUTO_ARM: a DISARM whose S1 cycle is E cycle 2 after reset (the first granted write),
    3 (the first live cycle), 4 and later, each after its own reset, with random records and
    trig_i; twice after a reset in operation. Each stops the capture: DONE, stop cause
    DISARM, HIST_FROZEN, the captured cycles and records counted from the inputs, an empty
    capture readable (no RD_HIST_RUNNING), a non-empty one decoded."""
    h = await make(dut, watchdog=100_000)
    table = h.table
    if not h.model.auto_arm:
        raise Mismatch("disarm_after_reset needs a build with AUTO_ARM 1")
    failures = []
    outcomes = []
    points = [("reset", s1) for s1 in (2, 3, 4, 5, 6, 9, 17)]
    # reset in operation: in the capture from reset (S1 cycle 2), in one after ARM (4)
    points += [("reset in operation", 2), ("reset in operation", 4)]
    for index, (kind, s1) in enumerate(points):
        what = f"DISARM in S1 cycle {s1} after {kind}"
        source = random_records(table, SEED + 60 + index)
        await h.reset(2)
        if kind != "reset":
            # a capture running (the one from reset, or one after ARM) for 300 cycles with
            # trig_i low, so that it is still in PRE; a read in flight, then one cycle of
            # reset with the stream going on
            h.source = random_records(table, SEED + 80 + index, trig=False)
            if s1 != 2:
                await arm(h)
            await h.run(300)
            h.submit(False, R.REG_STATUS)
            await h.run(2)
            if h.model.state != R.PRE or h.model.stopped:
                raise Mismatch(f"{what}: intent: the capture is not running at the reset")
            await h.reset(1, drive_source=True)
        h.source = source
        try:
            point = await disarm_at(h, s1, what)
            outcomes.append((s1, point))
            dut._log.info(f"{what}: {point['cycles']} cycles captured, trigger placed "
                          f"{point['placed']}, {h.model.ring.count} words")
        except Mismatch as exc:
            failures.append(str(exc))
            dut._log.error(str(exc))
            h.errors = []
    h.source = None
    if failures:
        raise Mismatch(f"{len(failures)} of {len(points)} points failed: "
                       + " | ".join(failures))
    later = [outcome for s1, outcome in outcomes if s1 >= 4]
    if not any(o["placed"] for o in later) or all(o["placed"] for o in later):
        raise Mismatch("intent: the captures with cycles were not both with and without "
                       "a placed trigger")
