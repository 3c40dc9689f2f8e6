"""Chains built wrongly on purpose against one expected table (5 segments of 8, 40, 16, 24,
12 bits, ids 0x31 to 0x35, CHAIN_W 4): CHAIN_BROKEN at the right position, the snapshot
marked BAD, the chain-length test reporting the length built, all against the model."""

import random

import cocotb

from snap_env.env import Env
from snap_model import defs as D
from snap_model.chain import Chain

EXP_W = [8, 40, 16, 24, 12]
EXP_ID = [0x31 + i for i in range(5)]
P = D.Params.make(segments=5, chain_w=4, widths=EXP_W, ids=EXP_ID, snap_words=64)


def physical(variant: int) -> list:
    """The chain as built, tail first: (SEG_W, SEG_ID) per place."""
    places = {1: [0, 1, 3, 4], 2: [0, 3, 2, 1, 4]}.get(variant, [0, 1, 2, 3, 4])
    segs = [(EXP_W[i], EXP_ID[i]) for i in places]
    if variant == 3:
        segs[2] = (20, EXP_ID[2])
    if variant == 4:
        segs[2] = (48, EXP_ID[2])
    if variant == 5:
        segs.append((20, 0x3F))
    return segs


# variant -> (name, first CHAIN_BROKEN (segment, word offset) with every segment selected or
# None, headers that mismatch, chain-length test's F), worked out by hand from the
# specification's record layout: records of 2, 3, 2, 2, 2 words at offsets 0, 2, 5, 7, 9.
VARIANTS = {
    0: ("correct", None, 0, 5),
    1: ("segment 2 missing", (2, 5), 3, 4),
    2: ("segments 1 and 3 swapped", (1, 2), 3, 5),
    3: ("segment 2 resized to 20 bits", (2, 5), 1, 5),
    4: ("segment 2 resized to 48 bits", (2, 5), 3, 5),
    # the extra segment's record comes after the P words taken; segment 0, now one place
    # past SEGMENTS, captures one cycle later
    5: ("one segment more at the head", None, 0, 6),
}


class BrokenEnv(Env):
    def __init__(self, dut, variant: int, seed: int):
        super().__init__(dut, P, Chain(physical(variant), P.CHAIN_W), seed=seed)
        self.variant = variant

    def drive_idle(self):
        super().drive_idle()
        self.dut.variant_i.value = self.variant


async def run_variant(dut, variant: int):
    name, first, mismatches, length = VARIANTS[variant]
    env = BrokenEnv(dut, variant, seed=40 + variant)
    env.case = f"variant_{variant}"
    await env.start()
    await env.cycles(2)
    await env.write(D.REG_IRQ_ENABLE, 0x7F)
    # every segment selected (reset): one snapshot
    env.post(True, D.REG_COMMAND, D.CMD_SW_TRIGGER)
    await env.wait_idle()
    snap = env.model.snapshots[-1]
    words, _ = await env.read_slot(snap.slot, snap.lines)
    info = await env.read_many([D.REG_FV_INFO, D.REG_FV_POS, D.REG_FV_SEEN,
                                D.REG_FAULT_COUNT0 + D.CHAIN_BROKEN, D.REG_DUMP_CYCLES,
                                D.REG_FAULT_STICKY, D.REG_STATUS])
    fv_info, fv_pos, fv_seen, broken_count, dump_cycles = [v for v, _ in info[:5]]
    bad = words[3] >> 14 & 1
    model_first = env.model.fv
    want_first = None if first is None else (D.CHAIN_BROKEN,) + first
    got_first = None if not fv_info >> 31 & 1 else (fv_info & 3, fv_info >> 8 & 0x1F, fv_pos)
    if (model_first and model_first[:3]) != want_first or got_first != want_first:
        env.error(f"{name}: first violation {got_first} (model {model_first}), worked out "
                  f"{want_first}")
    if broken_count != mismatches or bad != int(mismatches > 0):
        env.error(f"{name}: {broken_count} header mismatches, BAD {bad}; worked out "
                  f"{mismatches}, {int(mismatches > 0)}")
    spec_dump = P.dump_cycles(P.all_mask, P.CHAIN_W, len(physical(variant)))
    where = ("none" if got_first is None else
             f"segment {got_first[1]} at payload word {got_first[2]} (seen {fv_seen:#010x})")
    env.figure(f"{name}: CHAIN_BROKEN {broken_count} times, first {where}, worked out "
               f"{'none' if first is None else f'segment {first[0]} at word {first[1]}'}; "
               f"BAD {bad}; dump {dump_cycles} cycles (B + stages + 2 = {spec_dump})")
    # the chain-length test
    await env.write(D.REG_CHAIN_TEST, 1)
    await env.wait_idle()
    results = await env.read_many([D.REG_CHAIN_LEN, D.REG_FAULT_COUNT0 + D.CHAIN_LENGTH,
                                   D.REG_FV_INFO])
    chain_len = results[0][0]
    if chain_len & 0x7F != length or not chain_len >> 31 & 1:
        env.error(f"{name}: chain test found {chain_len & 0x7F}, built {length}")
    env.figure(f"{name}: chain-length test found {chain_len & 0x7F} (built {length}, "
               f"expected {P.SEGMENTS}), returned {chain_len >> 8 & 1}, pattern "
               f"{chain_len >> 9 & 1}, CHAIN_LENGTH count {results[1][0]}")
    # a select pass with random masks and snapshots on the chain as built
    rng = random.Random(variant)
    for _ in range(3):
        mask = rng.randrange(1, 1 << P.SEGMENTS)
        await env.commit(D.make_config(P, select=mask))
        await env.read_many([D.REG_SEL_READBACK])
        await env.trigger_pin()
        await env.wait_idle()
        snap = env.model.snapshots[-1]
        await env.read_slot(snap.slot, snap.lines)
        await env.read_many([D.REG_FAULT_COUNT0 + D.CHAIN_BROKEN, D.REG_DUMP_CYCLES])
    env.finish(name)


for _variant in VARIANTS:
    def _make(variant):
        async def variant_test(dut):
            await run_variant(dut, variant)
        variant_test.__name__ = f"variant_{variant}"
        variant_test.__qualname__ = variant_test.__name__
        variant_test.__doc__ = VARIANTS[variant][0]
        return cocotb.test(name=variant_test.__name__)(variant_test)
    globals()[f"variant_{_variant}"] = _make(_variant)
