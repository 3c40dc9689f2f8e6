"""The model's unsynchronised state after the block's reset, without a simulator: the directed
first-cycle cases against their hand-worked outcome, and random traffic with the reset in
the middle at every build of the model's unit tests."""

import pytest

from axi4_model import defs as D
from axi4_model.block import Access, Block
from axi4_model.checker import Checker, idle_pins
from axi4_model.defs import Params
from axi4_model.scenarios import AWp, Bp, Rp, Wp, ax, cyc
from axi4_model.traffic import LegalBus
from reset_cases import busy_point, channel_rule_cases, valid_reset_cases, waiting

BUILDS = [Params(), Params(DATA_W=32), Params(DATA_W=128), Params(ID_W=8),
          Params(MAX_WR=2, MAX_RD=2, EARLY_W=1)]


def raised(block) -> dict:
    return {D.FAULT_NAMES[code]: block.counts[code] for code in range(D.NUM_FAULTS)
            if block.counts[code]}


def record(block):
    rec = block.record
    return None if rec is None else (D.FAULT_NAMES[rec.code], rec.id, rec.addr, rec.beat,
                                     rec.time)


def run(block, cycles):
    for pins in cycles:
        block.step(pins)


def fresh_block(params, aresetn_r):
    """A block just out of rst_ni, the pin's ARESETn in the last reset cycle `aresetn_r`."""
    block = Block(params)
    run(block, [idle_pins(0)] * 2 + [idle_pins()] * 2)
    block.reset(aresetn_r)
    return block


@pytest.mark.parametrize("case", channel_rule_cases(), ids=lambda case: case[0])
def test_channel_rule_case(case):
    name, reset_pins, pins, faults, rec = case
    block = fresh_block(Params(), reset_pins[-1]["aresetn"])
    run(block, pins + [idle_pins()] * 4)
    assert raised(block) == faults
    assert record(block) == rec
    assert block.checker.unsync


@pytest.mark.parametrize("case", valid_reset_cases(), ids=lambda case: case[0])
def test_valid_reset_case(case):
    name, aresetn_r, pins, faults, rec = case
    block = fresh_block(Params(), aresetn_r)
    run(block, pins + [idle_pins()] * 4)
    assert raised(block) == faults
    assert record(block) == rec
    assert block.checker.unsync == bool(aresetn_r)


def test_unplaced_timing_and_clear():
    """A beat on the pins in N is counted at the end of N + 2, seen by a read whose S1 is
    N + 3; CLEAR restarts the count at its W cycle's beats; SYNC keeps the count."""
    block = fresh_block(Params(), 1)
    run(block, [idle_pins(), cyc(Wp(), Bp(1), Rp(1))])  # beats in pins cycle 1
    seen = []
    for _ in range(3):
        seen.append(block.unplaced)
        block.step(idle_pins())
    assert seen == [0, 0, 3]  # end of step 3 = end of N + 2
    beat = cyc(Wp(), Bp(1))
    run(block, [beat] * 3)
    block.step(beat, Access(True, D.REG_COMMAND, D.CMD_CLEAR))  # handshake
    block.step(beat)  # S1: W takes the E cycle of the handshake cycle's pins - 1
    assert block.unplaced == 2
    block.step(idle_pins(), Access(True, D.REG_COMMAND, D.CMD_SYNC))
    block.step(idle_pins())
    run(block, [idle_pins()] * 4)
    # counted after the restart: the pins of the CLEAR's handshake and S1 cycles
    assert not block.checker.unsync and block.unplaced == 2 + 2 + 2


@pytest.mark.parametrize("params", BUILDS, ids=lambda p: f"d{p.DATA_W}i{p.ID_W}w{p.MAX_WR}")
def test_reset_in_traffic_raises_nothing(params):
    """Legal traffic, the block's reset at a busy point (ARESETn high): no fault and no capacity
    event while unsynchronised, every tracker at its reset value; after ARESETn legal traffic
    raises nothing and an orphan B is caught."""
    for seed in range(3):
        block = fresh_block(params, 0)
        block.step(idle_pins())  # no VALID in the first cycle after the watched reset
        bus = LegalBus(params, 40 + seed, max_wr=2 * params.MAX_WR, max_rd=2 * params.MAX_RD)
        for count in range(20000):
            pins = bus.next_pins()
            block.step(pins)
            if count > 200 + 100 * seed and busy_point(bus, pins, 2):
                break
        bus.hold_ready = waiting(pins)
        reset_pins = [bus.next_pins() for _ in range(1 + seed)]
        block.reset(reset_pins[-1]["aresetn"])
        run(block, [bus.next_pins() for _ in range(2)])
        bus.hold_ready = set()
        run(block, [bus.next_pins() for _ in range(3000)])
        assert raised(block) == {} and block.cap_sticky == 0
        assert block.checker.unsync and block.unplaced > 0
        assert block.checker.track_state() == Checker(params).track_state()
        run(block, [idle_pins(0)] * 2 + [idle_pins()])
        unplaced = block.unplaced  # the beats before ARESETn, all counted by now
        bus = LegalBus(params, 50 + seed)
        run(block, [bus.next_pins() for _ in range(3000)])
        while not bus.idle():
            block.step(bus.next_pins(feed=False))
        run(block, [idle_pins()] * 4 + [cyc(Bp(1))] + [idle_pins()] * 4)
        assert raised(block) == {"B_NO_ADDR": 1}
        assert block.unplaced == unplaced and not block.checker.unsync


def test_sync_while_synchronised_keeps_a_tracked_write():
    block = fresh_block(Params(), 0)
    run(block, [idle_pins(), cyc(AWp(ax(5, 0x300))), cyc(Wp())])
    block.step(idle_pins(), Access(True, D.REG_COMMAND, D.CMD_SYNC))
    run(block, [idle_pins()] * 3)
    assert block.checker.track_word() == 1 and block.serr_count == 0
    run(block, [cyc(Bp(5))] + [idle_pins()] * 4)
    assert raised(block) == {} and block.checker.track_word() == 0
