"""Cases of the checker's own reset: reset points in random legal traffic (transactions in
flight on every channel, VALIDs waiting for READY) and the directed first-cycle cases with
their hand-worked faults and records, shared by the bench and the model's tests."""

from axi4_model.defs import INCR, OKAY
from axi4_model.scenarios import ARp, AWp, Bp, Rp, Wp, ax, cyc
from axi4_model.traffic import LegalBus

CHANNEL_KEYS = ("aw", "w", "b", "ar", "r")


def in_flight(bus: LegalBus) -> dict:
    """What the manager and subordinate have in flight after the last cycle, per channel."""
    man, sub = bus.manager, bus.sub
    return {
        "aw": man.aw_shown is not None,  # an AW presented, not yet accepted
        "w": man.w_beat > 0,  # a write burst partly sent
        "b": man.wr_open > 0,  # writes accepted and waiting for their B
        "ar": man.rd_open > 0,  # reads accepted and not complete
        "r": any(read[1] > 0 for queue in sub.reads.values() for read in queue),  # partly read
    }


def waiting(pins: dict) -> set:
    """Channels whose VALID waits for READY in `pins`."""
    return {key for key in CHANNEL_KEYS if pins[key + "valid"] and not pins[key + "ready"]}


def busy_point(bus: LegalBus, pins: dict, need_waiting: int = 1) -> bool:
    """A reset point: writes, write data and reads in flight, `need_waiting` VALIDs waiting."""
    flight = in_flight(bus)
    return (flight["w"] and flight["b"] and flight["ar"] and flight["r"]
            and len(waiting(pins)) >= need_waiting)


def channel_rule_cases() -> list:
    """(name, pins of the reset cycles, pins from N0 on, hand-worked faults, record) with ARESETn
    high throughout: the trackers are unsynchronised, the per-channel rules check."""
    aw1 = ax(1, 0x100)
    aw1b = ax(1, 0x140)
    cases = []
    # AW waiting across the reset, its payload changed in N0 + 1: AW_UNSTABLE there
    cases.append(("aw_unstable_n0_plus_1", [cyc(AWp(aw1, 0))] * 3,
                  [cyc(AWp(aw1, 0)), cyc(AWp(aw1b, 0)), cyc(AWp(aw1b))],
                  {"AW_UNSTABLE": 1}, ("AW_UNSTABLE", 1, 0x140, 0, 2)))
    # The same change in N0 itself: N0 is a first VALID cycle, nothing to compare with
    cases.append(("aw_changed_in_n0_legal", [cyc(AWp(aw1, 0))] * 3,
                  [cyc(AWp(aw1b, 0)), cyc(AWp(aw1b))], {}, None))
    # W waiting across the reset, VALID dropped in N0 + 1: W_VALID_DROP, no write known
    cases.append(("w_valid_drop_n0_plus_1", [cyc(Wp(0xF, 1, 0x1234, 0))] * 2,
                  [cyc(Wp(0xF, 1, 0x1234, 0)), cyc(), cyc(Wp(0xF, 1, 0x1234))],
                  {"W_VALID_DROP": 1}, ("W_VALID_DROP", 0, 0, 0, 2)))
    # R waiting across the reset, RDATA changed in N0 + 1: R_UNSTABLE, no read matched
    cases.append(("r_unstable_n0_plus_1", [cyc(Rp(4, 1, OKAY, 0x55, 0))] * 2,
                  [cyc(Rp(4, 1, OKAY, 0x55, 0)), cyc(Rp(4, 1, OKAY, 0x66))],
                  {"R_UNSTABLE": 1}, ("R_UNSTABLE", 4, 0, 0, 2)))
    # B waiting across the reset, dropped in N0 + 1 (the record takes the payload of N0 + 1)
    cases.append(("b_valid_drop_n0_plus_1", [cyc(Bp(2, OKAY, 0))] * 2,
                  [cyc(Bp(2, OKAY, 0)), cyc(), cyc(Bp(2))],
                  {"B_VALID_DROP": 1}, ("B_VALID_DROP", 0, 0, 0, 2)))
    # Address rules on handshakes in N0: an INCR over 4 KB on AW, a reserved burst on AR;
    # the record takes the lower code
    cases.append(("address_rules_n0", [cyc(AWp(ax(2, 0xFF0, 4, 2), 0))] * 2,
                  [cyc(AWp(ax(2, 0xFF0, 4, 2)), ARp(ax(2, 0x100, 0, 2, 3)))],
                  {"AW_CROSS_4K": 1, "AR_BURST_RSVD": 1}, ("AW_CROSS_4K", 2, 0xFF0, 0, 1)))
    # An exclusive AR of 3 beats handshaken in N0 + 1 after waiting across the reset
    cases.append(("ar_excl_n0_plus_1", [cyc(ARp(ax(3, 0x100, 2, 0, INCR, 1), 0))] * 2,
                  [cyc(ARp(ax(3, 0x100, 2, 0, INCR, 1), 0)),
                   cyc(ARp(ax(3, 0x100, 2, 0, INCR, 1)))],
                  {"AR_EXCL_BYTES": 1}, ("AR_EXCL_BYTES", 3, 0x100, 0, 2)))
    return cases


def valid_reset_cases() -> list:
    """(name, ARESETn in the last reset cycle, pins of N0 on, hand-worked faults, record)."""
    beats = {
        "AW": lambda ready: AWp(ax(1, 0x100), ready),
        "W": lambda ready: Wp(0xF, 1, 0x1234, ready),
        "B": lambda ready: Bp(2, OKAY, ready),
        "AR": lambda ready: ARp(ax(3, 0x180), ready),
        "R": lambda ready: Rp(4, 1, OKAY, 0x55, ready),
    }
    ctx = {"AW": (1, 0x100, 0), "W": (0, 0, 0), "B": (2, 0, 0), "AR": (3, 0x180, 0),
           "R": (4, 0, 0)}
    # A handshake in N0 after the watched reset is tracked (synchronised in cycle R): B and R
    # beats there are responses with no transaction
    orphan = {"B": "B_NO_ADDR", "R": "R_NO_READ"}
    cases = []
    for chan, beat in beats.items():
        code = f"{chan}_VALID_RESET"
        rec = (code,) + ctx[chan] + (1,)
        # ARESETn low in R and in N0, VALID high in N0: in reset
        cases.append((f"{chan}_in_reset_n0", 0,
                      [cyc(beat(0), aresetn=0), cyc(aresetn=0), cyc()], {code: 1}, rec))
        # ARESETn low in R, high in N0: the first cycle after the watched reset
        faults = {code: 1}
        if chan in orphan:
            faults[orphan[chan]] = 1
        cases.append((f"{chan}_after_reset_n0", 0, [cyc(beat(1))], faults, rec))
        # ARESETn high in R and N0: no reset to speak of; the beat is legal (unsynchronised)
        cases.append((f"{chan}_n0_legal", 1, [cyc(beat(1))], {}, None))
    return cases
