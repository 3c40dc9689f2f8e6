"""Unit tests of the reference model on hand-worked cases (plain pytest, no simulator)."""

import pytest

from axi4_model import defs as D
from axi4_model import rules
from axi4_model.block import Access, Block
from axi4_model.checker import idle_pins
from axi4_model.defs import CODE, FIXED, INCR, WRAP, Params
from axi4_model.scenarios import AWp, Bp, Rp, ARp, Wp, all_cases, ax, commit_runs, cyc
from axi4_model.traffic import LegalBus, transfer_lanes

BUILDS = [Params(), Params(DATA_W=32), Params(DATA_W=128), Params(ID_W=8)]


def run_cycles(block, cycles):
    for pins in cycles:
        block.step(pins)


def run_case(params, case):
    block = Block(params)
    if case.cfg is not None:
        block.active = block.staged = case.cfg
    run_cycles(block, [idle_pins(0), idle_pins(0), idle_pins()] + case.cycles
               + [idle_pins()] * 3)
    return block


# -- byte lanes and address rules --------------------------------------------------------------
@pytest.mark.parametrize("dbb", [4, 8, 16])
def test_lanes_match_transfer_equations(dbb):
    """The checker's lane formula against the transfer equations, every small burst."""
    for burst in (FIXED, INCR, WRAP):
        for size in range(dbb.bit_length()):
            for length in (1, 2, 3, 4, 8, 16):
                if burst == WRAP and length not in (2, 4, 8, 16):
                    continue
                for addr in range(0, 64):
                    if burst == WRAP and addr % (1 << size):
                        continue
                    payload = ax(0, addr, length - 1, size, burst)
                    want = transfer_lanes(addr, size, length, burst, dbb)
                    got = [rules.beat_lanes(payload, k, dbb) for k in range(length)]
                    assert got == want, (burst, size, length, addr)


def test_lanes_hand_worked():
    # 32-bit bus, 2-byte INCR from 0x1: lanes 1..1, then 2..3, then 0..1
    assert [rules.beat_lanes(ax(0, 1, 2, 1, INCR), k, 4) for k in range(3)] == [(1, 1), (2, 3),
                                                                              (0, 1)]
    # 64-bit bus, WRAP of 4 x 4 bytes from 0xC: lanes 4-7, 0-3, 4-7, 0-3
    assert [rules.beat_lanes(ax(0, 0xC, 3, 2, WRAP), k, 8) for k in range(4)] == [
        (4, 7), (0, 3), (4, 7), (0, 3)]
    # 128-bit bus, WRAP of 16 x 4 bytes from 0x38 (64-byte window): 8-11, 12-15, 0-3, ...
    assert [rules.beat_lanes(ax(0, 0x38, 15, 2, WRAP), k, 16)[0] for k in range(4)] == [
        8, 12, 0, 4]
    assert rules.strobe_summary(0b0110_0000, 8) == (1, 5, 6)
    assert rules.strobe_summary(0, 8) == (0, 0, 0)


def names(payload, bus_size=3):
    return {D.ADDR_RULES[i] for i in rules.addr_faults(payload, bus_size)}


def test_address_rules_hand_worked():
    assert names(ax(0, 0xFF0, 3, 2, INCR)) == set()  # ends exactly at 4 KB
    assert names(ax(0, 0xFF0, 4, 2, INCR)) == {"CROSS_4K"}
    assert names(ax(0, 0xFF3, 3, 2, INCR)) == set()  # unaligned start, same end
    assert names(ax(0, 0x0, 255, 4, INCR), 4) == set()  # 4096 bytes from 0: up to 4 KB
    assert names(ax(0, 0x10, 255, 4, INCR), 4) == {"CROSS_4K"}
    assert names(ax(0, 0x0, 255, 3, INCR)) == set()  # 2048 bytes
    assert names(ax(0, 0xFF0, 15, 2, FIXED)) == set()  # FIXED never crosses
    assert names(ax(0, 0x100, 16, 2, FIXED)) == {"FIXED_LEN"}
    assert names(ax(0, 0x100, 15, 2, WRAP)) == set()
    assert names(ax(0, 0x100, 5, 2, WRAP)) == {"WRAP_LEN"}
    assert names(ax(0, 0x101, 1, 1, WRAP)) == {"WRAP_ALIGN"}
    assert names(ax(0, 0x100, 0, 3, 3)) == {"BURST_RSVD"}
    assert names(ax(0, 0x100, 0, 4, INCR)) == {"SIZE_WIDE"}
    assert names(ax(0, 0x100, 0, 3, INCR), 3) == set()
    assert names(ax(0, 0x80, 15, 3, INCR, 1)) == set()  # 128-byte exclusive
    assert names(ax(0, 0x80, 15, 4, INCR, 1), 4) == {"EXCL_BYTES"}  # 256 bytes
    assert names(ax(0, 0x80, 2, 0, INCR, 1)) == {"EXCL_BYTES"}  # 3 beats
    assert names(ax(0, 0x40, 31, 0, INCR, 1)) == {"EXCL_LEN"}
    assert names(ax(0, 0x44, 3, 3, INCR, 1)) == {"EXCL_ALIGN"}
    for cache in range(16):
        want = {"CACHE_RSVD"} if cache in (0b0100, 0b0101, 0b1000, 0b1001, 0b1100, 0b1101) \
            else set()
        assert names(ax(0, 0x100, 0, 2, INCR, cache=cache)) == want


# -- every directed case, at every build ---------------------------------------------------------
def _case_params():
    for params in BUILDS:
        for case in all_cases(params, params.HIST_DEPTH):
            yield pytest.param(params, case, id=f"d{params.DATA_W}i{params.ID_W}-{case.name}")


@pytest.mark.parametrize("params,case", list(_case_params()))
def test_directed_case(params, case):
    block = run_case(params, case)
    raised = {code: block.counts[code] for code in range(D.NUM_FAULTS) if block.counts[code]}
    if case.code is None:
        assert raised == {}, [D.FAULT_NAMES[c] for c in raised]
        assert block.record is None
    else:
        assert raised == {case.code: case.count}, [D.FAULT_NAMES[c] for c in raised]
        rec = block.record
        assert (rec.code, rec.channel) == (case.code, D.code_channel(case.code))
        assert (rec.id, rec.addr, rec.beat) == case.ctx
    assert block.cap_sticky == case.caps


# -- timing of the status, trig_o, the record ------------------------------------------------------
def test_trig_within_two_cycles_and_status_timing():
    block = Block(Params())
    run_cycles(block, [idle_pins(0), idle_pins()])
    n = block.cycle
    block.step(cyc(Bp(3)))  # B_NO_ADDR in cycle n
    seen = []
    for _ in range(4):
        seen.append((block.cycle, block.trig_o, block.fault_o, block.sticky))
        block.step(idle_pins())
    assert seen[0][0] == n + 1 and seen[0][1:] == (0, 0, 0)
    assert seen[1][0] == n + 2 and seen[1][1] == 1 and seen[1][2] == 0  # trig_o in N + 2
    assert seen[2][0] == n + 3 and seen[2][1] == 0 and seen[2][2] == 1  # fault_o in N + 3
    assert seen[2][3] == 1 << CODE["B_NO_ADDR"]
    assert block.record.time == n + 1  # the E cycle's time
    assert block.record.channel == D.B and block.record.id == 3


def test_disabled_code_is_ignored():
    block = Block(Params())
    block.active = block.active.with_(fault_en=D.ALL_FAULTS & ~(1 << CODE["B_NO_ADDR"]))
    run_cycles(block, [idle_pins(0), idle_pins(), cyc(Bp(3))] + [idle_pins()] * 4)
    assert block.sticky == 0 and block.record is None and block.fault_o == 0


def test_ready_wait_commit_lowers_limit_mid_wait():
    block = Block(Params())
    run_cycles(block, [idle_pins(0), idle_pins()] + [cyc(AWp(ax(), 0))] * 10)
    assert block.sticky == 0
    block.active = block.active.with_(ready_limit=4)
    fired = []
    for _ in range(4):
        block.step(cyc(AWp(ax(), 0)))
        fired.append(block.trig_o)
    assert fired == [1, 0, 0, 0]  # the first E cycle under the new limit, once per wait


def test_first_record_lowest_code():
    block = Block(Params())
    # one cycle with an AW address fault (AW, code 20) and B_NO_ADDR (42): the record is 20
    run_cycles(block, [idle_pins(0), idle_pins(), cyc(AWp(ax(2, 0x100, 0, 2, 3)), Bp(9))]
               + [idle_pins()] * 3)
    assert block.record.code == CODE["AW_BURST_RSVD"]
    assert block.sticky == (1 << CODE["AW_BURST_RSVD"]) | (1 << CODE["B_NO_ADDR"])


def test_counter_and_wait_saturation():
    """Hand-worked: 65,540 cycles of R beats with no read saturate the counter at 65,535; an
    AW wait fires once at the reset READY limit; a write open for 65,541 cycles is no hang
    at the reset limit, since the wait saturates at 65,535."""
    block = Block(Params())
    held = cyc(AWp(ax(3, 0x700), 0), Rp(9))
    cycles = ([idle_pins(0), idle_pins(), cyc(AWp(ax(2, 0x600)))] + [held] * 65540
              + [cyc(AWp(ax(3, 0x700)), Wp()), cyc(Wp()), cyc(Bp(2)), cyc(Bp(3))]
              + [idle_pins()] * 4)
    run_cycles(block, cycles)
    assert block.counts[CODE["R_NO_READ"]] == 65535
    assert block.counts[CODE["AW_READY_WAIT"]] == 1
    assert block.counts[CODE["WR_HANG"]] == 0
    assert block.sticky == (1 << CODE["R_NO_READ"]) | (1 << CODE["AW_READY_WAIT"])


# -- history ring ----------------------------------------------------------------------------------
def test_history_freeze_after_count():
    params = Params(HIST_DEPTH=16)
    block = Block(params)
    block.active = block.staged = block.active.with_(freeze_count=3)
    cycles = [idle_pins(0), idle_pins()]
    for k in range(20):  # one AR handshake per cycle, then R beats
        cycles.append(cyc(ARp(ax(1, 0x40 * k))))
    cycles.append(cyc(Bp(5)))  # violation: the trigger entry
    cycles += [cyc(Rp(1))] * 6
    run_cycles(block, cycles + [idle_pins()] * 4)
    ring = block.ring
    assert ring.state == D.HIST_FROZEN
    assert ring.valid == 16
    # the trigger entry has the B handshake and the fault flag; three entries follow it
    trig = ring.entry(ring.trig_index)
    assert trig[2] & (1 << 2) and trig[2] & (1 << 6)
    assert ring.valid - 1 - ring.trig_index == 3
    assert block.irq_pending & (1 << D.IRQ_HIST_FROZEN)


def run_commit(params, run):
    """A CommitRun on the model: a watched reset under the old set, CFG_CTRL staged, then the
    run's pins with the COMMIT and SW_TRIGGER handshakes in their cycles."""
    block = Block(params)
    block.active = block.staged = run.old
    block.step(idle_pins(0))
    block.step(idle_pins(0), Access(True, D.CFG_STAGED + D.CFG_CTRL,
                                    D.cfg_words(run.new)[D.CFG_CTRL]))
    block.step(idle_pins())
    for index, pins in enumerate(run.cycles):
        access = None
        if index == run.commit_at:
            access = Access(True, D.REG_COMMAND, D.CMD_COMMIT)
        elif index == run.sw_at:
            access = Access(True, D.REG_COMMAND, D.CMD_SW_TRIGGER)
        block.step(pins, access)
    return block


def _commit_params():
    for depth in (16, 64):
        for run in commit_runs(depth):
            yield pytest.param(depth, run, id=f"h{depth}-{run.name}")


@pytest.mark.parametrize("depth,run", list(_commit_params()))
def test_history_freeze_count_of_trigger_cycle(depth, run):
    """The trigger's E cycle is under the set active in it; freeze_count of that set follows."""
    block = run_commit(Params(HIST_DEPTH=depth), run)
    ring = block.ring
    assert block.active == run.new and block.land_count == 1
    assert (ring.state == D.HIST_FROZEN, ring.trig_placed) == (run.placed, run.placed)
    assert (ring.valid, ring.trig_index) == (run.valid, run.trig_index)
    if run.placed:
        flags = ring.entry(ring.trig_index)[2]
        if run.sw_at is None:
            assert flags & (1 << 6 | 1 << 7)  # the fault or the tapped trig_i of the entry
        assert block.irq_pending & (1 << D.IRQ_HIST_FROZEN)


def test_history_freeze_count_reported_case():
    """Hand-worked: freeze_count staged 8 -> 2 at HIST_DEPTH 16; the COMMIT accepted in the
    cycle of a reserved AR burst on the pins (the AR's E cycle is the COMMIT's S1 cycle), 20
    legal ARs: the trigger entry and 8 more. A cycle earlier: the same."""
    params = Params(HIST_DEPTH=16)
    for lead in (0, 1):
        block = Block(params)
        block.active = block.staged = block.active.with_(freeze_count=8)
        block.step(idle_pins(0))
        block.step(idle_pins(), Access(True, D.CFG_STAGED + D.CFG_CTRL, 2 << 16 | 1))
        block.step(idle_pins())
        commit = Access(True, D.REG_COMMAND, D.CMD_COMMIT)
        if lead:
            block.step(cyc(ARp(ax(2, 0x100, 0, 2, 3))))
            block.step(idle_pins(), commit)
        else:
            block.step(cyc(ARp(ax(2, 0x100, 0, 2, 3))), commit)
        for k in range(20):
            block.step(cyc(ARp(ax(1, 0x40 * k))))
        run_cycles(block, [idle_pins()] * 4)
        assert block.active.freeze_count == 2
        assert block.ring.state == D.HIST_FROZEN and block.ring.valid == 9


def test_history_entry_fields():
    block = Block(Params())
    run_cycles(block, [idle_pins(0), idle_pins()])
    payload = ax(5, 0x1234, 3, 1, WRAP, cache=0b0010)
    block.step(cyc(AWp(payload), Wp(0x30, 0)))  # early beat (no write waiting) with its AW
    block.step(idle_pins())
    entry = block.ew.entry
    assert entry[2] & 0x3FF == 0b10_0010_0011  # AW, W, ARESETn, early
    assert (entry[2] >> 16) & 0x7F == 4 and (entry[2] >> 24) & 0x7F == 5
    assert entry[3] == 5 | 3 << 8 | 1 << 16 | 2 << 20 | 0b0010 << 28
    assert entry[4] == 0x1234 and entry[7] == 0


# -- register port ---------------------------------------------------------------------------------
def reg_run(block, accesses, tail=8):
    rsps = []
    for access in accesses:
        rsp = block.step(idle_pins(), access)
        if rsp:
            rsps.append(rsp)
    for _ in range(tail):
        rsp = block.step(idle_pins())
        if rsp:
            rsps.append(rsp)
    return rsps


def test_register_reads_and_errors():
    params = Params()
    block = Block(params)
    block.step(idle_pins(0))
    rsps = reg_run(block, [Access(False, D.REG_MAGIC, id=1), Access(False, 0x0FF, id=2),
                           Access(False, params.hist_base, id=3), Access(True, 0x0FF, 5),
                           Access(True, D.REG_MAGIC, 5), Access(True, D.REG_COMMAND, 9),
                           Access(False, D.REG_SERR_INFO, id=4)])
    assert [(r.id, r.rdata, r.err) for r in rsps] == [
        (1, D.MAGIC, 0), (2, 0, 1), (3, 0, 1), (4, D.RD_UNMAPPED | 5 << 16, 0)]
    # read latency 4 from the handshake cycle
    block = Block(params)
    block.step(idle_pins(0))
    cycles = {}
    for k in range(8):
        rsp = block.step(idle_pins(), Access(False, D.REG_VERSION, id=3) if k == 0 else None)
        if rsp:
            cycles[block.cycle - 1] = (rsp.rdata, rsp.id, rsp.err)
    assert cycles == {1 + 4: (D.VERSION, 3, 0)}  # handshake in cycle 1, rvalid in cycle 5


def test_commit_validation():
    block = Block(Params())
    block.step(idle_pins(0))
    words = D.cfg_words(block.staged)
    reg_run(block, [Access(True, D.CFG_STAGED + D.CFG_WR_LIMIT, 0),
                    Access(True, D.CFG_STAGED + D.CFG_CTRL, 64 << 16 | 1),
                    Access(True, D.REG_COMMAND, D.CMD_COMMIT)])
    assert block.commit_state == D.COMMIT_REJECTED and block.reason == D.FREEZE_ABOVE_DEPTH
    assert block.active.wr_limit == 65535
    reg_run(block, [Access(True, D.CFG_STAGED + D.CFG_CTRL, 63 << 16 | 1),
                    Access(True, D.REG_COMMAND, D.CMD_COMMIT)])
    assert block.reason == D.WR_LIMIT_ZERO
    reg_run(block, [Access(True, D.CFG_STAGED + D.CFG_WR_LIMIT, 7),
                    Access(True, D.REG_COMMAND, D.CMD_COMMIT)])
    assert block.commit_state == D.COMMIT_LANDED and block.reason == 0
    assert block.active.wr_limit == 7 and block.active.freeze_count == 63
    assert block.reject_err == 1 and block.land_count == 1
    assert words[D.CFG_FAULT_EN_HI] == 0x3FFFF


# -- random legal traffic --------------------------------------------------------------------------
@pytest.mark.parametrize("params", BUILDS, ids=lambda p: f"d{p.DATA_W}i{p.ID_W}")
def test_legal_traffic_raises_nothing(params):
    for seed in range(2):
        block = Block(params)
        bus = LegalBus(params, seed)
        early = interleaved = 0
        open_rids = set()
        for _ in range(15000):
            pins = bus.next_pins()
            block.step(pins)
            early += block.last_e[1].w_early
            if pins["rvalid"] and pins["rready"]:
                if open_rids - {pins["r"]["id"]}:
                    interleaved += 1
                if pins["r"]["last"]:
                    open_rids.discard(pins["r"]["id"])
                else:
                    open_rids.add(pins["r"]["id"])
        assert block.sticky == 0, [D.FAULT_NAMES[c] for c in range(50) if block.sticky >> c & 1]
        assert block.cap_sticky == 0
        assert early > 0 and interleaved > 0
        assert bus.manager.bursts_done > 50 and bus.manager.reads_done > 50


def test_legal_traffic_over_capacity_raises_nothing():
    params = Params(MAX_WR=2, MAX_RD=2, EARLY_W=1)
    block = Block(params)
    bus = LegalBus(params, 3, max_wr=8, max_rd=8, early=4)
    for _ in range(12):  # traffic, then a drain to a quiet interface that ends lost mode
        for _ in range(1500):
            block.step(bus.next_pins())
        while not bus.idle():
            block.step(bus.next_pins(feed=False))
        for _ in range(3):
            block.step(bus.next_pins(feed=False))
        assert not block.checker.lost and not block.checker.rd_untracked()
    assert block.sticky == 0
    assert block.cap_sticky == 0b111
