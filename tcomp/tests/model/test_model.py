"""The reference model on its own: the specification's default figures, token values, the
decoder's round trip, the worst-case bound, and a whole capture through the block model."""

import asyncio
import random

import pytest

from tcomp_model import regs as R
from tcomp_model.bits import mask
from tcomp_model.coding import (MARKER_VALUE, Compare, Encoder, encode_stream, field_code,
                                run_token, sync_head)
from tcomp_model.decoder import DecodeError, decode
from tcomp_model.fields import WIDE_FIELDS, Table, survey_record
from tcomp_model.harness import Harness
from tcomp_model.stream import PortStream, StreamParams, activity_stream


def test_default_figures():
    """The table of default figures in the token format chapter."""
    table = Table()
    figures = (table.rec_max, table.sync_len, table.charge_max, table.word_w, table.slack,
               table.bundle_max, table.sync_excess, table.excess, table.stage_max,
               table.sync_proof_min, table.sync_min, table.sync_max, table.room_margin,
               table.pw, table.record_w, table.hist_base)
    assert figures == (112, 169, 116, 128, 12, 185, 41, 57, 184, 5, 64, 512, 386, 19, 100,
                       0x1000)


def test_token_values():
    """Prefixes read from T[0] up: record 0, run 1 0, sync 1 1 0, marker 1 1 1 0."""
    assert MARKER_VALUE & 0xF == 0b0111
    value, length = run_token(0, 8)
    assert (value & 3, length, value >> 4) == (0b01, 7, 7)
    value, length = run_token(1, 9)
    assert (value & 0xF, length, value >> 4) == (0b1101, 16, 8)
    value, length = sync_head(True, True, 0x0123_4567_89AB_CDEF)
    assert (value & 0x1F, length, value >> 5) == (0b11011, 69, 0x0123_4567_89AB_CDEF)
    table = Table()
    # addr: D = 6, short for -32..31
    assert field_code(table, 1, 31, 0) == (31 << 1, 7, True)
    assert field_code(table, 1, 0xFFE0, 0) == ((0x20) << 1, 7, True)
    assert field_code(table, 1, 32, 0) == (1 | 32 << 1, 17, False)
    assert field_code(table, 1, 0xFFDF, 0) == (1 | 0xFFDF << 1, 17, False)
    assert field_code(table, 1, 0, 0xFFFF) == (1 << 1, 7, True)  # +1 across the wrap


@pytest.mark.parametrize("fields", ["default", "wide"])
@pytest.mark.parametrize("activity", [0.1, 0.5, 1.0])
def test_round_trip(fields, activity):
    """Encode, pack and decode give every cycle back, with triggers, from the first sync."""
    table = Table(WIDE_FIELDS) if fields == "wide" else Table()
    rng = random.Random(7)
    if fields == "wide":
        cycles = [(rng.random() < 0.9, rng.getrandbits(table.record_w) if rng.random()
                   < activity else 0) for _ in range(5000)]
    else:
        cycles = [(c.valid, survey_record(c.record))
                  for c in activity_stream(activity, 5000, 3)]
    triggers = set(rng.sample(range(5000), 20))
    _, words, packer = encode_stream(table, cycles, table.sync_min, triggers)
    decoded = decode(table, [w for w, _ in words], words[-1][1], 0, 0)
    assert len(decoded) == len(cycles)
    for index, (got, (valid, record)) in enumerate(zip(decoded, cycles)):
        assert got.time == index and got.valid == bool(valid)
        assert not valid or got.record == record
        assert got.trig == (index in triggers)
    assert packer.max_occ <= table.stage_max


def test_worst_case_bound():
    """Every field changing by a delta that is not short and a trigger in every cycle, with
    syncs at SYNC_PROOF_MIN: the packer never holds more than STAGE_MAX bits."""
    table = Table()
    rng = random.Random(1)
    values = [0] * table.nf
    cycles = []
    for _ in range(20_000):
        for index, f in enumerate(table.fields):
            if f.delta:
                step = rng.randrange((1 << (f.dwidth - 1)) + 1, 1 << (f.width - 1))
                values[index] = (values[index] + rng.choice([step, -step])) & mask(f.width)
            else:
                values[index] = (values[index] + rng.randrange(1, 1 << f.width)) \
                    & mask(f.width)
        cycles.append((1, table.join(values)))
    _, words, packer = encode_stream(table, cycles, table.sync_proof_min,
                                     range(len(cycles)))
    assert packer.max_occ <= table.stage_max
    assert len(words) <= len(cycles) + 2


def test_decoder_rejects_reserved_token():
    table = Table()
    compare, encoder = Compare(table), Encoder(table)
    bundle = encoder.cycle(compare.step(True, 5, False, 0), False, 64)
    stream = bundle.value | (0b1111 << bundle.total)
    with pytest.raises(DecodeError):
        decode(table, [stream], bundle.total + 4, 0, 0)


@pytest.mark.parametrize("activity", [0.1, 0.5, 1.0])
def test_block_capture(activity):
    """The block model alone: ARM, a stream through wraps, a trigger, the post count; the
    ring read through the model's register map decodes to the records driven."""
    async def run():
        harness = Harness(Table(ring_words=32), auto_arm=False)
        await harness.start()
        gen = PortStream(StreamParams(activity=activity), 11)
        count = {"n": 0}

        def source():
            item = gen.next()
            count["n"] += 1
            return item.valid, survey_record(item.record), int(count["n"] == 1500)

        harness.source = source
        await harness.configure(post_count=200)
        await harness.command(R.CMD_ARM)
        result = await harness.check_capture("model capture")
        assert result["wrapped"] and result["decoded_records"] > 0
        return result

    asyncio.run(run())


@pytest.mark.parametrize("s1", [2, 3, 4])
def test_block_disarm_after_reset(s1):
    """The block model alone, AUTO_ARM: a DISARM whose S1 cycle is E cycle 2, 3 or 4 after
    reset stops the capture there. E cycles 0 to 2 and the DISARM's cycle are not captured;
    with no word to write, DONE at the end of the stop's W cycle (E cycle + 4), HIST_FROZEN."""
    async def run():
        harness = Harness(Table(ring_words=32), auto_arm=True)
        await harness.start()
        harness.source = lambda: (1, 0x5A5A, 0)
        model = harness.model
        await harness.run(s1 - 1)
        await harness.write(R.REG_DISARM, 1)
        assert model.stop_cycle == s1 and model.stop_cause == R.STOP_DISARM
        assert len(model.capture_log) == max(s1 - 3, 0)
        while model.cycle <= s1 + 4:
            assert model.state == R.PRE
            await harness.cycle()
        if s1 < 4:
            # nothing coded, no word: DONE at the end of the stop bundle's W cycle
            assert model.done_cycle == s1 + 4 and model.state == R.DONE
            assert model.ring.count == 0 and not model.ring.syncs
        await harness.wait_done(budget=40)
        assert model.irq_pending >> R.IRQ_HIST_FROZEN & 1
        value, err = await harness.read(R.REG_SYNC_OLDEST)
        assert not err and value >> 31 == int(s1 >= 4)
        # readout allowed in DONE: an empty ring's window read is out of range, not running
        _, err = await harness.read(harness.table.hist_base)
        assert err == int(s1 < 4)
        assert s1 >= 4 or model.serr[0] == R.SERR_RD_HIST_RANGE

    asyncio.run(run())
