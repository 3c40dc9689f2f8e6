"""Plain pytest of the reference model against cases worked by hand from the DDR3 standard
(JEDEC DDR3 SDRAM Standard) at DDR3-1600K (11-11-11), and of the legal controller."""

import pytest

from ddr3_model.decode import Slot, decode_slot, encode, mrs_reserved
from ddr3_model.defs import (ACT, BL_BC4, BL_BL8, BL_OTF, CMD_NAMES, F, MRS, PDE, PDX,
                             PRE, PREA, RD, REF, RSVD, SRE, SRX, WR, ZQCL, ZQCS,
                             default_config, mr0_cl, mr0_nwr, mr0_opcode, mr2_cwl,
                             mr2_opcode)
from ddr3_model.legal_ctrl import LegalController
from ddr3_model.rules import RulesModel, first_violation
from ddr3_model.scenarios import (burst_cases, hist_set_cases, refresh_cases, rule_cases,
                                  state_cases, trtw_chop_cases)
from ddr3_model import top as T
from ddr3_model.top import Access, CheckerModel, validate


def run_times(phases, commands, cfg=None, ranks=1, tail=4, dram_reset=True):
    """Commands {nCK: (cmd, kwargs)} after a DRAM reset cycle and CKE high from nCK 0; returns
    the violations as (nCK, code, shortfall). dram_reset=False: after rst_ni alone, CKE high
    throughout."""
    cfg = cfg or default_config()
    model = RulesModel(phases, ranks)
    all_ranks = (1 << ranks) - 1
    idle = [Slot(cke=0 if dram_reset else all_ranks, cs_n=all_ranks)] * phases
    model.step(idle, 0 if dram_reset else 1, cfg)
    # CKE rises at nCK -8 relative to the commands (a power-down exit, tXP long past).
    model.step([Slot(cke=all_ranks, cs_n=all_ranks)] * phases, 1, cfg)
    for _ in range(8):
        model.step([Slot(cke=all_ranks, cs_n=all_ranks)] * phases, 1, cfg)
    end = max(commands) + tail
    out = []
    for cycle in range((end + phases - 1) // phases + 1):
        slots = []
        for slot in range(phases):
            entry = commands.get(cycle * phases + slot)
            if entry is None:
                slots.append(Slot(cke=all_ranks, cs_n=all_ranks))
            else:
                cmd, kwargs = entry[0], dict(entry[1])
                cke = kwargs.pop("cke", all_ranks)
                slots.append(encode(cmd, kwargs.pop("mask", 1), cke, ranks, **kwargs))
        _, _, viols = model.step(slots, 1, cfg)
        for viol in viols:
            out.append((cycle * phases + viol.slot, viol.code, viol.shortfall))
    return out


def codes(result):
    return sorted({code for _, code, _ in result})


# ---------------------------------------------------------------------------------------------
# Decode (DDR3 SDRAM Standard section 4.1 command truth table; section 3.4 mode registers)
# ---------------------------------------------------------------------------------------------
@pytest.mark.parametrize("cmd,kwargs,want", [
    (ACT, {}, ACT), (RD, {}, RD), (WR, {}, WR), (PRE, {}, PRE), (PREA, {}, PREA),
    (REF, {}, REF), (MRS, {"bank": 1}, MRS), (ZQCL, {}, ZQCL), (ZQCS, {}, ZQCS),
    (RD, {"ap": 1}, RD), (WR, {"ap": 1}, WR)])
def test_truth_table(cmd, kwargs, want):
    slot = encode(cmd, 1, 1, 1, **kwargs)
    dec = decode_slot(slot, 1, 1, 0, lambda r: BL_BL8)
    assert dec.cmd == want, CMD_NAMES[dec.cmd]
    assert dec.ap == kwargs.get("ap", 0)


def test_burst_chop_by_mode():
    rd_a12_low = encode(RD, 1, 1, 1, bc4_a12=0)
    rd_a12_high = encode(RD, 1, 1, 1, bc4_a12=1)
    assert decode_slot(rd_a12_low, 1, 1, 0, lambda r: BL_OTF).bc4 == 1
    assert decode_slot(rd_a12_high, 1, 1, 0, lambda r: BL_OTF).bc4 == 0
    assert decode_slot(rd_a12_high, 1, 1, 0, lambda r: BL_BC4).bc4 == 1
    assert decode_slot(rd_a12_low, 1, 1, 0, lambda r: BL_BL8).bc4 == 0


def test_cke_events():
    des = Slot(cke=0, cs_n=1)
    assert decode_slot(des, 1, 1, 0, lambda r: 0).cmd == PDE
    assert decode_slot(Slot(cke=1, cs_n=1), 1, 0, 0, lambda r: 0).cmd == PDX
    assert decode_slot(Slot(cke=1, cs_n=1), 1, 0, 1, lambda r: 0).cmd == SRX
    sre = encode(REF, 1, 0, 1)
    assert decode_slot(sre, 1, 1, 0, lambda r: 0).cmd == SRE
    # A command to rank 0 and a CKE fall of rank 1 in one slot: the command is decoded.
    two = encode(ACT, 1, 0b01, 2)
    dec = decode_slot(two, 2, 0b11, 0, lambda r: 0)
    assert dec.cmd == ACT and dec.cke == 0b01 and dec.cke_prev == 0b11


def test_mode_register_fields():
    # MR0 CAS latency: A2 = 0 gives 4 + A6:A4, A2 = 1 gives 12 + A6:A4.
    assert mr0_cl(0b001 << 4) == 5 and mr0_cl(0b111 << 4) == 11
    assert mr0_cl((0b000 << 4) | 4) == 12 and mr0_cl((0b100 << 4) | 4) == 16
    assert [mr0_nwr(code << 9) for code in range(8)] == [16, 5, 6, 7, 8, 10, 12, 14]
    assert mr2_cwl(0b011 << 3) == 8
    for cl in range(5, 17):
        assert mr0_cl(mr0_opcode(BL_BL8, cl, 12)) == cl


@pytest.mark.parametrize("bank,opcode,reserved", [
    (4, 0, True), (0, 0b11, True), (0, 0, True), (0, (1 << 2) | (5 << 4), True),
    (1, 3 << 3, True), (3, 1, True), (0, (1 << 2) | (4 << 4), False), (0, 1 << 4, False),
    (1, 2 << 3, False), (3, 0, False), (2, 7 << 3, False)])
def test_reserved_mrs(bank, opcode, reserved):
    assert mrs_reserved(bank, opcode) == reserved


# ---------------------------------------------------------------------------------------------
# Timing rules worked by hand at DDR3-1600K: tRCD 11, tRP 11, tRAS 28, tRC 39, tRTP 6, tWR 12,
# tRRD 5, tFAW 24, tCCD 4, tWTR 6, CL 11, CWL 8, AL 0, nWR 12
# ---------------------------------------------------------------------------------------------
@pytest.mark.parametrize("phases", [1, 2, 4])
def test_trcd_hand(phases):
    # ACT to RD: tRCD = 11 nCK; RD at 10 is one short.
    assert codes(run_times(phases, {0: (ACT, {}), 11: (RD, {})})) == []
    result = run_times(phases, {0: (ACT, {}), 10: (RD, {})})
    assert [(code, short) for _, code, short in result] == [(F["TRCD"], 1)]
    # Posted CAS, AL = CL - 1 = 10: RD may follow ACT by tRCD - AL = 1 nCK.
    cfg = default_config().copy(al_mode=1)
    assert codes(run_times(phases, {0: (ACT, {}), 1: (RD, {})}, cfg)) == []


def test_auto_precharge_hand():
    # RDA at 11: internal precharge at AL + max(tRTP, 4) = 6, ACT after tRP 11: 11 + 17 = 28.
    cfg = default_config().copy(t_rc=1)
    ok = run_times(2, {0: (ACT, {}), 11: (RD, {"ap": 1}), 28: (ACT, {})}, cfg)
    assert codes(ok) == []
    short = run_times(2, {0: (ACT, {}), 11: (RD, {"ap": 1}), 27: (ACT, {})}, cfg)
    assert [(c, s) for _, c, s in short] == [(F["TRP"], 1)]
    # WRA at 11: WL + BL/2 + nWR + tRP = 8 + 4 + 12 + 11 = 35 (tDAL = nWR + tRP).
    ok = run_times(2, {0: (ACT, {}), 11: (WR, {"ap": 1}), 46: (ACT, {})}, cfg)
    assert codes(ok) == []
    short = run_times(2, {0: (ACT, {}), 11: (WR, {"ap": 1}), 45: (ACT, {})}, cfg)
    assert [(c, s) for _, c, s in short] == [(F["TRP"], 1)]
    # With tRC 39 the RDA case also needs ACT to ACT 39 nCK apart.
    both = run_times(2, {0: (ACT, {}), 11: (RD, {"ap": 1}), 28: (ACT, {})})
    assert codes(both) == [F["TRC"]]


def test_write_read_turnarounds_hand():
    # WR to RD: WL + BL/2 + tWTR = 8 + 4 + 6 = 18 nCK; BC4 fixed: 8 + 2 + 6 = 16.
    base = {0: (ACT, {}), 20: (WR, {})}
    assert codes(run_times(2, {**base, 38: (RD, {})})) == []
    assert codes(run_times(2, {**base, 37: (RD, {})})) == [F["TWTR"]]
    bc4 = default_config().copy(bl_mode=BL_BC4)
    assert codes(run_times(2, {**base, 36: (RD, {})}, bc4)) == []
    assert codes(run_times(2, {**base, 35: (RD, {})}, bc4)) == [F["TWTR"]]
    # RD to WR: RL + BL/2 + 2 - WL = 11 + 4 + 2 - 8 = 9 nCK.
    base = {0: (ACT, {}), 20: (RD, {})}
    assert codes(run_times(2, {**base, 29: (WR, {})})) == []
    assert codes(run_times(2, {**base, 28: (WR, {})})) == [F["TRTW"]]
    # WR to PRE: WL + BL/2 + tWR = 24 nCK after the WR.
    base = {0: (ACT, {}), 20: (WR, {})}
    assert codes(run_times(2, {**base, 44: (PRE, {})})) == []
    assert codes(run_times(2, {**base, 43: (PRE, {})})) == [F["TWR"]]


def test_four_activate_window_hand():
    acts = {0: (ACT, {"bank": 0}), 5: (ACT, {"bank": 1}), 10: (ACT, {"bank": 2}),
            15: (ACT, {"bank": 3})}
    assert codes(run_times(4, {**acts, 24: (ACT, {"bank": 4})})) == []
    result = run_times(4, {**acts, 23: (ACT, {"bank": 4})})
    assert [(c, s) for _, c, s in result] == [(F["TFAW"], 1)]


def test_refresh_postponed_hand():
    # tREFI 6240: eight REFs postponed leave 9 x tREFI = 56160 nCK between two REFs.
    assert codes(run_times(2, {0: (REF, {}), 56160: (REF, {})})) == []
    # One nCK later the ninth postponed refresh faults in its tick's slot, before the REF.
    late = run_times(2, {0: (REF, {}), 56161: (REF, {})})
    assert [(t, c) for t, c, _ in late] == [(56160, F["REFRESH_OWED"])]
    # No REF at all: one fault, at tick 9, and none at the ticks after it (the debt stays 9).
    alone = run_times(2, {0: (REF, {}), 70000: (MRS, {"bank": 3})})
    assert [(t, c) for t, c, _ in alone] == [(56160, F["REFRESH_OWED"])]


def test_burst_term_hand():
    # The write-side BL/2 is 2 only under BC4 fixed: a WR chopped on the fly (A12 low) times as
    # a BL8. The READ-to-WRITE term of a RD is 2 whenever it is chopped (section 4.13, READ
    # (BC4) to WRITE (BC4) OTF: RL + tCCD/2 + 2tCK - WL).
    otf = default_config().copy(bl_mode=BL_OTF)
    bc4 = default_config().copy(bl_mode=BL_BC4)
    chop = {"bc4_a12": 0}
    # WR to RD: 8 + 4 + 6 = 18 on the fly (chopped or not), 8 + 2 + 6 = 16 under BC4 fixed.
    for cfg, a12, limit in ((otf, 0, 18), (otf, 1, 18), (bc4, 0, 16), (bc4, 1, 16)):
        base = {0: (ACT, {}), 20: (WR, {"bc4_a12": a12})}
        assert codes(run_times(2, {**base, 20 + limit: (RD, {})}, cfg)) == []
        result = run_times(2, {**base, 19 + limit: (RD, {})}, cfg)
        assert [(c, s) for _, c, s in result] == [(F["TWTR"], 1)], (cfg.bl_mode, a12)
    # RD to WR: 11 + 2 + 2 - 8 = 7 chopped on the fly (A12 low) and under BC4 fixed (A12 low
    # or high); 11 + 4 + 2 - 8 = 9 on the fly with A12 high.
    for cfg, a12, limit in ((otf, 0, 7), (otf, 1, 9), (bc4, 0, 7), (bc4, 1, 7)):
        base = {0: (ACT, {}), 20: (RD, {"bc4_a12": a12})}
        assert codes(run_times(2, {**base, 20 + limit: (WR, {})}, cfg)) == []
        result = run_times(2, {**base, 19 + limit: (WR, {})}, cfg)
        assert [(c, s) for _, c, s in result] == [(F["TRTW"], 1)]
    # WR to PRE: 8 + 4 + 12 = 24 on the fly, 22 under BC4 fixed.
    for cfg, limit in ((otf, 24), (bc4, 22)):
        base = {0: (ACT, {}), 20: (WR, chop)}
        assert codes(run_times(2, {**base, 20 + limit: (PRE, {})}, cfg)) == []
        result = run_times(2, {**base, 19 + limit: (PRE, {})}, cfg)
        assert [(c, s) for _, c, s in result] == [(F["TWR"], 1)]
    # WRA to ACT: 8 + 4 + 12 + 11 = 35 on the fly, 33 under BC4 fixed (tDAL = nWR + tRP).
    for cfg, limit in ((otf.copy(t_rc=1), 35), (bc4.copy(t_rc=1), 33)):
        base = {0: (ACT, {}), 11: (WR, {"ap": 1, "bc4_a12": 0})}
        assert codes(run_times(2, {**base, 11 + limit: (ACT, {})}, cfg)) == []
        result = run_times(2, {**base, 10 + limit: (ACT, {})}, cfg)
        assert [(c, s) for _, c, s in result] == [(F["TRP"], 1)]
    # The decoded command still says the controller asked for a chop.
    rd = encode(RD, 1, 1, 1, bc4_a12=0)
    assert decode_slot(rd, 1, 1, 0, lambda r: BL_OTF).bc4 == 1


@pytest.mark.parametrize("phases", [1, 2, 4])
def test_trtw_chopped_on_the_fly_hand(phases):
    # A DRAM reset; MRS to MR0 with A[1:0] = 01 (on the fly), CL 11, WR 12; ACT to bank 0 20 nCK
    # later; RD to bank 0 20 nCK after it. CWL 8, AL 0: a RD chopped by A12 low allows the WR
    # RL + 2 + 2 - WL = 7 nCK after it; at 6 one TRTW, shortfall 1, in the WR's nCK. With A12
    # high the RD is a BL8: 9 (none) and 8 (shortfall 1). BC4 fixed (A[1:0] = 10): 7 and 6.
    for bl_mode, a12, limit in ((BL_OTF, 0, 7), (BL_OTF, 1, 9), (BL_BC4, 1, 7)):
        for rd_at in range(40, 40 + phases):
            base = {rd_at - 40: (MRS, {"bank": 0, "addr": mr0_opcode(bl_mode, 11, 12)}),
                    rd_at - 20: (ACT, {}), rd_at: (RD, {"bc4_a12": a12})}
            ok = run_times(phases, {**base, rd_at + limit: (WR, {"bc4_a12": 0})})
            assert ok == [], (bl_mode, a12)
            short = run_times(phases, {**base, rd_at + limit - 1: (WR, {"bc4_a12": 0})})
            assert short == [(rd_at + limit - 1, F["TRTW"], 1)], (bl_mode, a12, short)


def test_burst_term_kept_across_mrs_hand():
    # WRA under BC4 fixed at 11 (burst term 2), MRS to BL8 at 45, ACT of bank 1 at 57: the RD
    # is checked against WL + 2 + tWTR = 70 (tWTR 60), the WR's own burst term.
    cfg = default_config().copy(bl_mode=BL_BC4, t_wtr=60)
    base = {0: (ACT, {}), 11: (WR, {"ap": 1}),
            45: (MRS, {"bank": 0, "addr": mr0_opcode(BL_BL8, 11, 12)}),
            57: (ACT, {"bank": 1})}
    assert codes(run_times(2, {**base, 81: (RD, {"bank": 1})}, cfg)) == []
    result = run_times(2, {**base, 80: (RD, {"bank": 1})}, cfg)
    assert [(c, s) for _, c, s in result] == [(F["TWTR"], 1)]


@pytest.mark.parametrize("dram_reset", [True, False])
def test_refresh_armed_by_act_hand(dram_reset):
    # The first ACT after a reset arms the refresh gap: 9 x tREFI = 56160 nCK after it a REF
    # is still legal; with none, one fault at tick 9, 56160. A second ACT changes nothing.
    acts = {0: (ACT, {}), 5: (ACT, {"bank": 1}), 40: (PREA, {}), 30000: (ACT, {"bank": 2}),
            30100: (PREA, {})}
    assert codes(run_times(2, {**acts, 56160: (REF, {})}, dram_reset=dram_reset)) == []
    never = run_times(2, {**acts, 70000: (MRS, {"bank": 3})}, dram_reset=dram_reset)
    assert [(t, c) for t, c, _ in never] == [(56160, F["REFRESH_OWED"])]
    # Initialisation only (MRS, ZQCL) for longer than 9 x tREFI: nothing armed, no fault; an
    # ACT then arms the gap from its own nCK.
    init = {0: (MRS, {"bank": 2, "addr": mr2_opcode(8)}), 4: (MRS, {"bank": 3}),
            16: (ZQCL, {}), 60000: (ACT, {})}
    assert codes(run_times(2, {**init, 60100: (PRE, {})}, dram_reset=dram_reset)) == []
    late = run_times(2, {**init, 60100: (PRE, {}), 60000 + 56170: (REF, {})},
                     dram_reset=dram_reset)
    assert [(t, c) for t, c, _ in late] == [(60000 + 56160, F["REFRESH_OWED"])]


def test_first_violation_order():
    cfg = default_config()
    model = RulesModel(2, 2)
    model.step([Slot(cke=0, cs_n=3)] * 2, 0, cfg)
    for _ in range(8):
        model.step([Slot(cke=3, cs_n=3)] * 2, 1, cfg)
    # Slot 0: RD to closed banks of both ranks (CMD_CLOSED on ranks 0 and 1); slot 1: ACT.
    _, vec, viols = model.step([encode(RD, 0b11, 3, 2, bank=1), encode(ACT, 0b10, 3, 2)], 1,
                               cfg)
    first = first_violation(viols, cfg.fault_en)
    assert (first.slot, first.rank, first.code) == (0, 0, F["CMD_CLOSED"])
    assert vec == 1 << F["CMD_CLOSED"]
    assert first_violation(viols, 0) is None


# ---------------------------------------------------------------------------------------------
# Directed schedules and the legal controller
# ---------------------------------------------------------------------------------------------
@pytest.mark.parametrize("phases", [1, 2, 4])
def test_directed_cases_hit_their_rule(phases):
    for ranks in (1, 2):
        cases = (rule_cases(phases, ranks) + state_cases(phases, ranks)
                 + burst_cases(phases, ranks) + refresh_cases(phases, ranks)
                 + trtw_chop_cases(phases, ranks))
        for case in cases:
            _check_case(phases, ranks, case)


def _check_case(phases, ranks, case):
    """The model gives exactly the case's intended rule (or none), with its shortfall; an
    overdue refresh falls in the slot of tick 9, 9 x tREFI after the arming ACT."""
    model = RulesModel(phases, ranks)
    got = []
    for slots, reset_n, cfg in case.schedule.build():
        _, _, viols = model.step(slots, reset_n, cfg)
        got += [(viol, (model.cycle - 1) * phases + viol.slot - case.schedule.offset())
                for viol in viols]
    found = sorted({viol.code for viol, _ in got})
    if case.code is None:
        assert found == [], case.name
        return
    assert found == [case.code], case.name
    if case.shortfall:
        assert got[0][0].shortfall == case.shortfall, case.name
    if case.name.startswith("refresh_rst_act") or case.family == "refresh_act":
        first_act = min(t for t, entry in case.schedule.commands.items() if entry[0] == ACT)
        assert got[0][1] == first_act + 9 * case.schedule.cfg.t_refi, case.name


@pytest.mark.parametrize("phases,ranks", [(1, 1), (2, 2), (4, 1), (4, 2)])
def test_legal_controller_raises_no_fault(phases, ranks):
    cfg = default_config().copy(t_refi=400, t_rfc=120, t_xs=130)
    ctrl = LegalController(phases, ranks, cfg, seed=phases * 10 + ranks)
    model = RulesModel(phases, ranks)
    for _ in range(6000):
        _, vec, viols = model.step(ctrl.next_cycle(), 1, cfg)
        assert vec == 0, viols
    for name in ("ACT", "RD", "WR", "PRE", "REF", "MRS0", "ZQCS", "PDE", "PDX", "SRE", "SRX"):
        assert ctrl.issued.get(name, 0) > 0, name
    assert ctrl.boundary_hits > 100


@pytest.mark.parametrize("phases,ranks", [(2, 1), (4, 2)])
def test_legal_controller_burst_modes(phases, ranks):
    # On-the-fly bursts, chopped or not, spaced as BL8 and BC4 fixed as BC4, from a DRAM
    # reset, with a short tREFI so that the first ACT's refresh gap ends many times.
    for bl_mode in (BL_OTF, BL_BC4):
        cfg = default_config().copy(t_refi=150, t_rfc=60, t_xs=70, bl_mode=bl_mode)
        ctrl = LegalController(phases, ranks, cfg, seed=phases + 5 * bl_mode)
        model = RulesModel(phases, ranks)
        model.step([Slot(cke=0, cs_n=(1 << ranks) - 1)] * phases, 0, cfg)
        ctrl.dram_reset()
        chopped = 0
        for _ in range(5000):
            decoded, vec, viols = model.step(ctrl.next_cycle(), 1, cfg)
            assert vec == 0, viols
            chopped += sum(1 for dec in decoded if dec.cmd in (RD, WR) and dec.bc4)
        assert chopped > 50, bl_mode
        assert ctrl.issued.get("REF", 0) > 5


@pytest.mark.parametrize("phases,ranks", [(1, 1), (2, 2), (4, 1)])
def test_legal_controller_chopped_reads(phases, ranks):
    # With chopped_rd a WR may follow a RD chopped on the fly by RL + 2 + 2 - WL: still no
    # fault, and some WRs come exactly at that limit.
    cfg = default_config().copy(t_refi=150, t_rfc=60, t_xs=70, bl_mode=BL_OTF)
    ctrl = LegalController(phases, ranks, cfg, seed=phases + 5, chopped_rd=True)
    model = RulesModel(phases, ranks)
    model.step([Slot(cke=0, cs_n=(1 << ranks) - 1)] * phases, 0, cfg)
    ctrl.dram_reset()
    for _ in range(3000):
        _, vec, viols = model.step(ctrl.next_cycle(), 1, cfg)
        assert vec == 0, viols
    assert ctrl.chopped_rd_to_wr > 0


# ---------------------------------------------------------------------------------------------
# Configuration, status and history
# ---------------------------------------------------------------------------------------------
def test_validation_reasons():
    good = default_config()
    assert validate(good, 64) == 0
    assert validate(good.copy(freeze_count=64), 64) == 1
    assert validate(good.copy(freeze_count=63), 64) == 0
    assert validate(good.copy(bl_mode=3), 64) == 2
    assert validate(good.copy(cl=4), 64) == 3
    assert validate(good.copy(cwl=13), 64) == 4
    assert validate(good.copy(al_mode=3), 64) == 5
    assert validate(good.copy(nwr=9), 64) == 6
    assert validate(good.copy(t_rcd=0), 64) == 7
    assert validate(good.copy(t_refi=0), 64) == 28
    assert validate(good.copy(t_refi=208), 64) == 29
    assert validate(good.copy(t_rcd=0, bl_mode=3), 64) == 2


def test_history_freeze_and_record():
    model = CheckerModel(2, 1, 16, 8)
    model.active = model.active.copy(freeze_count=2)
    cke = Slot(cke=1, cs_n=1)
    model.step([Slot(cke=0, cs_n=1)] * 2, 0, 0, None)
    for _ in range(6):
        model.step([cke, cke], 1, 0, None)
    # RD to a closed bank in cycle N: trig_o in N + 3, the record at E = N + 2.
    rd_cycle = model.cycle
    outs = [model.step([encode(RD, 1, 1, 1, bank=3, addr=0x48), cke], 1, 0, None)]
    for index in range(8):
        act = encode(ACT, 1, 1, 1, bank=index % 8) if index < 4 else cke
        outs.append(model.step([act, cke], 1, 0, None))
    assert [o[0] for o in outs].index(1) == 2  # step N+2 returns the outputs of N+3
    rec = model.record
    assert (rec.code, rec.bank, rec.cmd, rec.slot, rec.addr) == (F["CMD_CLOSED"], 3, RD, 0,
                                                                 0x1048)
    assert rec.time == (rd_cycle + 2) * 2
    # The trigger entry and two more are written, then the ring is frozen.
    assert model.hist_state == 2 and model.hist_valid() >= 3
    assert model.hist_trig_index() == model.hist_valid() - 3
    # A read while frozen returns the entry; beyond the valid count an error.
    model.step([cke, cke], 1, 0, Access(False, model.base + 2))
    assert model.responses[-1].err == 0
    model.step([cke, cke], 1, 0, Access(False, model.base + 8 * model.hist_valid()))
    assert model.responses[-1].err == 1


RSVD_PINS = 20  # pins cycle P of the reserved MRS in the COMMIT cases below


def _commit_around_reserved_mrs(phases, slot, offset, disabling, early_fault=False):
    """The whole-checker model from reset: the staged copy is the reset configuration with
    fault_en[RESERVED] cleared (disabling) or, after a COMMIT of that set, the reset
    configuration (enabling); an MRS with BA = 4 in `slot` of pins cycle P; the COMMIT's S1
    cycle is P + offset. early_fault: a reserved MRS 10 cycles before as well, under the reset
    set. Returns the model and {cycle: (trig_o, fault_o, irq_o)} as the design shows them."""
    model = CheckerModel(phases, 1, 16, 64)
    idle = [Slot(cke=1, cs_n=1)] * phases
    no_rsvd = default_config().fault_en & ~(1 << F["RESERVED"])
    staged_fault_en = T.CFG_STAGED + T.CFG_FAULT_EN
    accesses = {}  # S1 cycle -> access
    if disabling:
        accesses[1] = Access(True, staged_fault_en, no_rsvd)
    else:
        accesses[1] = Access(True, staged_fault_en, no_rsvd)
        accesses[2] = Access(True, T.REG_COMMAND, T.CMD_COMMIT)
        accesses[3] = Access(True, staged_fault_en, default_config().fault_en)
    accesses[RSVD_PINS + offset] = Access(True, T.REG_COMMAND, T.CMD_COMMIT)
    rsvd = list(idle)
    rsvd[slot] = encode(MRS, 1, 1, 1, bank=4, addr=0x35)
    shown = {}
    for cycle in range(RSVD_PINS + 12):
        pins = rsvd if cycle == RSVD_PINS or (early_fault and cycle == RSVD_PINS - 10) \
            else idle
        shown[cycle + 1] = model.step(pins, 1, 0, accesses.get(cycle))
    return model, shown


@pytest.mark.parametrize("phases", [1, 2, 4])
@pytest.mark.parametrize("disabling", [True, False])
def test_commit_around_reserved_mrs_hand(phases, disabling):
    # The commands of pins cycle P have their D cycle in P + 1 and are checked against the set
    # active in it: a COMMIT with S1 cycle X lands at the end of X, so P + 1 is under the new
    # set exactly when X <= P. One RESERVED fault (E cycle P + 2) or none; trig_o in P + 3;
    # counter, sticky bit, first-violation record (nCK time (P + 2) * PHASES + slot) and the
    # history trigger with it. fault_o in cycle c + 1 is the sticky bits after E cycle c ANDed
    # with the enables active in c.
    pins = RSVD_PINS
    for slot in range(phases):
        for offset in range(-3, 4):
            model, shown = _commit_around_reserved_mrs(phases, slot, offset, disabling)
            s1 = pins + offset
            fault = offset >= 1 if disabling else offset <= 0
            trig = [c for c, out in shown.items() if out[0]]
            assert trig == ([pins + 3] if fault else []), (slot, offset, trig)
            assert model.counts[F["RESERVED"]] == int(fault)
            assert sum(model.counts) == int(fault)
            assert model.sticky == (int(fault) << F["RESERVED"])
            assert (model.trig_seq is not None) == fault
            if fault:
                rec = model.record
                assert (rec.code, rec.rank, rec.bank, rec.cmd, rec.slot, rec.addr,
                        rec.shortfall, rec.time) == (F["RESERVED"], 0, 4, RSVD, slot, 0x35, 0,
                                                     (pins + 2) * phases + slot)
            else:
                assert model.record is None
            high = [c for c, out in shown.items() if out[1]]
            if not fault:
                want_high = []
            elif disabling:
                want_high = list(range(pins + 3, s1 + 2))
            else:
                want_high = list(range(pins + 3, pins + 13))
            assert high == want_high, (slot, offset, high)


@pytest.mark.parametrize("phases", [1, 2, 4])
def test_fault_pin_falls_after_disabling_commit_hand(phases):
    # A RESERVED fault at pins cycle P - 10 under the reset set: fault_o high from P - 7. A
    # COMMIT that disables RESERVED, the only sticky code, lands at the end of its S1 cycle X:
    # fault_o is still high in X + 1 and low from X + 2. The reserved MRS of pins cycle P is
    # checked under the set of its D cycle P + 1.
    pins = RSVD_PINS
    for offset in range(-3, 4):
        model, shown = _commit_around_reserved_mrs(phases, 0, offset, True, early_fault=True)
        s1 = pins + offset
        high = [c for c, out in shown.items() if out[1]]
        assert high == list(range(pins - 7, s1 + 2)), (offset, high)
        fault = offset >= 1
        assert model.counts[F["RESERVED"]] == 1 + int(fault)
        trig = [c for c, out in shown.items() if out[0]]
        assert trig == [pins - 7] + ([pins + 3] if fault else [])


def test_fault_pin_rises_after_enabling_commit_hand():
    # RESERVED disabled while its sticky bit is set (the fault counted under the old set of its
    # D cycle, S1 at P + 1): fault_o stays low. A COMMIT that enables RESERVED again, landing
    # at the end of X, raises fault_o in X + 2.
    model, shown = _commit_around_reserved_mrs(2, 0, 1, True)
    assert model.sticky == 1 << F["RESERVED"] and not any(out[1] for out in shown.values())
    idle = [Slot(cke=1, cs_n=1)] * 2
    land = model.cycle + 3
    accesses = {model.cycle: Access(True, T.CFG_STAGED + T.CFG_FAULT_EN,
                                    default_config().fault_en),
                land: Access(True, T.REG_COMMAND, T.CMD_COMMIT)}
    high = []
    while model.cycle < land + 6:
        cycle = model.cycle
        if model.step(idle, 1, 0, accesses.get(cycle))[1]:
            high.append(cycle + 1)
    assert high == list(range(land + 2, land + 7))


HIST_V = 40  # pins cycle V of the trigger entry in the history-set cases below


def _run_hist_set(phases, ranks, depth, case):
    """The whole-checker model from reset, CKE high: the case's old CFG_CTRL committed and its
    new one staged, then its pins with V = HIST_V, its COMMIT (S1 cycle X) and, for a "sw"
    case, the SW_TRIGGER. Returns the model and the cycles in which trig_o is high."""
    model = CheckerModel(phases, ranks, 16, depth)
    all_ranks = (1 << ranks) - 1
    idle = [Slot(cke=all_ranks, cs_n=all_ranks)] * phases
    ctrl = T.CFG_STAGED + T.CFG_CTRL
    accesses = {2: Access(True, ctrl, T.cfg_words(case.old)[T.CFG_CTRL]),
                3: Access(True, T.REG_COMMAND, T.CMD_COMMIT),
                4: Access(True, ctrl, T.cfg_words(case.new)[T.CFG_CTRL]),
                case.commit_s1(HIST_V): Access(True, T.REG_COMMAND, T.CMD_COMMIT)}
    if case.kind == "sw":
        accesses[HIST_V + 2] = Access(True, T.REG_COMMAND, T.CMD_SW_TRIGGER)
    pins = case.pins(phases, ranks)
    trig_high = []
    for cycle in range(HIST_V + max(pins) + 6):
        trig = int(case.kind == "trig_i" and cycle == HIST_V)
        if model.step(pins.get(cycle - HIST_V, idle), 1, trig, accesses.get(cycle))[0]:
            trig_high.append(cycle + 1)
    return model, trig_high


@pytest.mark.parametrize("phases,ranks,depth", [(1, 2, 16), (2, 1, 64), (4, 1, 64)])
def test_history_set_of_the_trigger_entry(phases, ranks, depth):
    # The commands of pins cycle V are checked under the set active in their D cycle V + 1;
    # the history takes trig_in_en and freeze_count from that set for a fault, for the tapped
    # trig_i of V (taken in E cycle V + 2, like a command) and for a SW_TRIGGER whose S1
    # cycle V + 2 has V's entry. The COMMIT lands at the end of X: V + 1 is under the old set
    # exactly when V <= X - 1.
    for case in hist_set_cases(depth):
        model, trig_high = _run_hist_set(phases, ranks, depth, case)
        assert model.commit_state == T.C_LANDED and model.land_count == 2, case.name
        assert model.active == case.new, case.name
        if case.taken:
            assert model.hist_state == T.FROZEN, case.name
            assert model.hist_valid() == case.pre + 1 + case.freeze, case.name
            assert model.hist_trig_index() == case.pre, case.name
        else:
            assert model.hist_state == T.RECORDING and model.trig_seq is None, case.name
            assert model.hist_valid() == min(depth, case.pre + 1 + case.post), case.name
        if case.kind == "fault":
            rec = model.record
            assert (rec.code, rec.cmd, rec.slot, rec.shortfall, rec.time) == \
                (F["TCCD"], RD, 0, 1, (HIST_V + 2) * phases), case.name
        assert sum(model.counts) == int(case.kind == "fault"), case.name
        assert trig_high == ([] if case.kind == "trig_i" else [HIST_V + 3]), case.name


def test_history_set_of_the_trigger_entry_hand():
    # PHASES 2, HIST_DEPTH 64: an ACT and four RDs before the trigger entry, so the frozen
    # ring holds 5 + 1 + freeze_count entries. freeze_count staged 32 -> 2: a TCCD fault on
    # the pins of X - 1 (D cycle X, old set) freezes with 38 entries, on X with 8; the other
    # way round 8 and 38. trig_in_en staged 1 -> 0: trig_i on X - 1 is taken (freeze 32),
    # on X not; 0 -> 1 the other way round. A SW_TRIGGER in X + 1 has the entry of pins
    # X - 1 (old set), in X + 2 that of X (new set).
    got = {}
    for case in hist_set_cases(64):
        model, _ = _run_hist_set(2, 1, 64, case)
        got[case.name] = (model.hist_state, model.hist_valid(), model.hist_trig_index())
    frozen, recording = T.FROZEN, T.RECORDING
    assert [got[f"fault_freeze_32_to_2_pins_X{o:+d}"] for o in (-2, -1, 0, 1)] == \
        [(frozen, 38, 5), (frozen, 38, 5), (frozen, 8, 5), (frozen, 8, 5)]
    assert [got[f"fault_freeze_2_to_32_pins_X{o:+d}"] for o in (-1, 0)] == \
        [(frozen, 8, 5), (frozen, 38, 5)]
    assert [got[f"trig_i_en_1_to_0_freeze_32_to_2_pins_X{o:+d}"] for o in (-1, 0)] == \
        [(frozen, 38, 5), (recording, 42, 42)]
    assert [got[f"trig_i_en_0_to_1_freeze_32_to_2_pins_X{o:+d}"] for o in (-1, 0)] == \
        [(recording, 42, 42), (frozen, 8, 5)]
    assert [got[f"sw_trigger_freeze_32_to_2_s1_X{o:+d}"] for o in (-1, 1, 2)] == \
        [(frozen, 38, 5), (frozen, 38, 5), (frozen, 8, 5)]


def test_reset_in_operation_shows_no_cke_edge():
    # After rst_ni the first cycle's slot 0 takes its own CKE as the previous one: a command
    # to a rank with CKE high raises neither CKE_LOW nor tXP, and banks are not yet known.
    cfg = default_config()
    model = RulesModel(2, 1)
    _, vec, _ = model.step([encode(RD, 1, 1, 1, bank=2), Slot(cke=1, cs_n=1)], 1, cfg)
    assert vec == 0
    _, vec, _ = model.step([encode(WR, 1, 1, 1, bank=5), Slot(cke=1, cs_n=1)], 1, cfg)
    assert vec == 1 << F["TRTW"]  # rank timing is known from the first command on
    for _ in range(4):
        model.step([Slot(cke=1, cs_n=1)] * 2, 1, cfg)
    _, vec, _ = model.step([encode(PRE, 1, 1, 1, bank=2), Slot(cke=1, cs_n=1)], 1, cfg)
    assert vec == 0
