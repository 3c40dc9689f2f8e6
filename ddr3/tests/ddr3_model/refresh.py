"""Directed REF schedules of the refresh debt, and the COMMIT-validation cases of the limits.

Refresh cases (rules.rst, "Refresh debt"): each states its intent as the nCK of every
REFRESH_OWED it expects, from the tick times and REF times worked out by hand: tick k of a rank
armed in slot a is k x tREFI counted nCK after a (counted: not in self-refresh), a tick and a REF
in one slot cancel, the fault is the tick that takes the debt from 8 to 9. The bench checks the
model agrees, then compares the design with the model in every cycle.

COMMIT cases (status.rst, validation of the staged copy): (name, configuration, intended reason
code, fields changed), each limit at its floor and one below, each relation at its boundary both
ways, every CL/CWL pair of the speed bins and the ones around them.
"""

import random

from .defs import ACT, F, PRE, REF, SRE, Config, default_config
from .scenarios import START, Case, Schedule, _place
from .top import CL_OF_CWL, LIMIT_FLOORS, LIMIT_NAMES, cfg_offset, cfg_words

OWED = F["REFRESH_OWED"]
T_RFC = 20  # short tREFI and tRFC, so that a case of 17 x tREFI stays short
T_XS = 30


def refresh_cfg(hist_depth: int, t_refi: int) -> Config:
    return default_config(hist_depth).copy(t_refi=t_refi, t_rfc=T_RFC, t_xs=T_XS)


def expected_faults(ticks, refs) -> list:
    """nCK of every REFRESH_OWED for tick and REF times of one armed rank (the arming REF not
    among refs): events in time order, a tick and a REF at one nCK cancel, D from -8 to 9."""
    debt = 0
    faults = []
    refs = set(refs)
    ticks = set(ticks)
    for time in sorted(ticks | refs):
        if time in ticks and time in refs:
            continue
        if time in ticks:
            if debt == 8:
                faults.append(time)
            debt = min(debt + 1, 9)
        else:
            debt = max(debt - 1, -8)
    return faults


def _last(s: Schedule) -> int:
    """First nCK after the DFI cycles that Schedule.build gives (its tail is 8 nCK)."""
    total = s.offset() + s.end + 8
    return ((total + s.phases - 1) // s.phases) * s.phases - s.offset()


def _intent(case: Case, faults) -> Case:
    """Set the case's intent from its REFRESH_OWED list [(nCK, rank)]: the first one (lowest
    rank at that nCK) is the first-violation record, the count is of DFI cycles."""
    s = case.schedule
    faults = sorted(faults)
    case.code = OWED if faults else None
    case.faults = faults
    case.fault_at = faults[0][0] if faults else None
    case.fault_rank = faults[0][1] if faults else None
    case.count = len({(s.offset() + time) // s.phases for time, _ in faults})
    case.other_codes = set()
    return case


def _case(name, phases, ranks, cfg, t_arm, refs, ticks, end, sr=None, q=None) -> Case:
    """Rank 0: arming REF at t_arm, REFs at refs, optional self-refresh (SRE nCK, SRX nCK);
    the schedule runs to `end`. The intent comes from expected_faults over the ticks that fall
    inside the schedule."""
    s = Schedule(phases, ranks, cfg)
    s.at(t_arm, REF)
    for time in refs:
        s.at(time, REF)
    if sr is not None:
        t_sre, t_srx = sr
        s.at(t_sre, SRE)
        s.set_cke(t_sre, 0, 0)
        s.set_cke(t_srx, 0, 1)
    s.end = max(s.end, end)
    faults = expected_faults([t for t in ticks if t < _last(s)], refs)
    case = Case(name, s, None, 0, slot_q=q, family="refresh_debt")
    return _intent(case, [(time, 0) for time in faults])


def _ticks(t_arm, refi, count, sr=None):
    """Times of ticks 1..count: k x tREFI counted nCK after t_arm; slots after the SRE up to and
    including the SRX do not count."""
    out = []
    for k in range(1, count + 1):
        time = t_arm + k * refi
        if sr is not None and time > sr[0]:
            time = sr[1] + k * refi - (sr[0] - t_arm)
        out.append(time)
    return out


def _refs(start, count, spacing=T_RFC):
    return [start + index * spacing for index in range(count)]


# ---------------------------------------------------------------------------------------------
def postponed_caught_up(phases, ranks, depth) -> list:
    """8 postponed (the debt at 8 after tick 8), then caught up: 8 REFs inside the next interval
    (D = 0), or the first at tick 9's slot (the last legal nCK) and 8 more; then 8 ticks again
    (D = 8) and a REF at tick 18's slot, the last legal nCK again. No fault."""
    refi = 200
    cfg = refresh_cfg(depth, refi)
    cases = []
    for q in range(phases):
        t0 = _place(phases, q, START)
        ticks = _ticks(t0, refi, 20)
        refs = _refs(ticks[7] + 1, 8)
        cases.append(_case(f"caught_up_after_tick8_q{q}", phases, ranks, cfg, t0, refs, ticks,
                           ticks[8] + 4, q=q))
        refs = _refs(ticks[8], 9) + [ticks[17]]
        cases.append(_case(f"caught_up_from_tick9_slot_q{q}", phases, ranks, cfg, t0, refs,
                           ticks, ticks[17] + 4, q=q))
    return cases


def ninth_postponed(phases, ranks, depth) -> list:
    """No REF after the arming one: the REF of tick 9's slot (the last legal nCK), or one in an
    earlier slot of its cycle or one nCK before it (none); one nCK later, or in a later slot of
    the cycle (the fault in tick 9's slot, before the REF). The tick in every slot of the DFI
    cycle. Then once per step from 8 to 9: a fault, two ticks more with nothing, a REF (back to
    8), the next tick faults again."""
    refi = 40
    cfg = refresh_cfg(depth, refi)
    cases = []
    for q in range(phases):
        t0 = _place(phases, q, START)
        ticks = _ticks(t0, refi, 12)
        t9 = ticks[8]
        offsets = sorted(set(range(-q, phases - q)) | {-1, 1})
        for offset in offsets:
            kind = f"m{-offset}" if offset < 0 else f"p{offset}"
            cases.append(_case(f"ninth_ref_{kind}_tick_q{q}", phases, ranks, cfg, t0,
                               [t9 + offset], ticks, t9 + max(offset, 0) + 4, q=q))
        cases.append(_case(f"ninth_never_q{q}", phases, ranks, cfg, t0, [], ticks, t9 + 4, q=q))
        # Once per step: fault at tick 9, nothing at ticks 10 and 11, REF after tick 11 (D back
        # to 8), fault at tick 12.
        cases.append(_case(f"once_per_step_q{q}", phases, ranks, cfg, t0, [ticks[10] + 5], ticks,
                           ticks[11] + 4, q=q))
    return cases


def same_cycle_refs(phases, ranks, depth) -> list:
    """Several REFs in the DFI cycle of a tick (tRFC 1 lets them go in consecutive slots): with
    the debt at 8, every slot before the tick's holds a REF (none); with the debt at 9 after a
    fault, one REF before the tick (back to 8: the tick faults again) or two (none); REFs in
    the slots after the tick's change nothing for it. The tick in every slot from 1 (PHASES 2
    and 4 only)."""
    if phases < 2:
        return []
    refi = 40
    cfg = refresh_cfg(depth, refi).copy(t_rfc=1, t_xs=5)
    cases = []
    for p in range(1, phases):
        t0 = _place(phases, p, START)
        ticks = _ticks(t0, refi, 12)
        t9, t10 = ticks[8], ticks[9]
        before = [t9 - k for k in range(1, p + 1)]
        after = [t9 + k for k in range(1, phases - p)]
        cases.append(_case(f"debt8_refs_before_p{p}", phases, ranks, cfg, t0, before, ticks,
                           t9 + 4, q=p))
        cases.append(_case(f"debt8_refs_after_p{p}", phases, ranks, cfg, t0, after, ticks,
                           t9 + 4, q=p))
        for count in range(1, min(p, 2) + 1):
            refs = [t10 - k for k in range(1, count + 1)]
            cases.append(_case(f"debt9_{count}_refs_before_p{p}", phases, ranks, cfg, t0, refs,
                               ticks, t10 + 4, q=p))
    return cases


def default_refi(phases, ranks, depth) -> list:
    """The default tREFI (6,240 nCK, a tREFI clock above 12 bits): the ninth postponed REF
    one nCK late faults in tick 9's slot, 56,160 nCK after the arming REF (PHASES 2 and 4)."""
    if phases < 2:
        return []
    cfg = default_config(depth)
    t0 = _place(phases, phases - 1, START)
    ticks = _ticks(t0, cfg.t_refi, 10)
    return [_case("default_refi_ninth_one_late", phases, ranks, cfg, t0, [ticks[8] + 1], ticks,
                  ticks[8] + 5, q=phases - 1)]


def random_schedule(phases, ranks, depth, rng: random.Random, name: str) -> Case:
    """A random REF schedule on rank 0: a short tREFI (4 to 16 nCK, tRFC 1 so that REFs may go
    in any slots), REF rates that change every 10 x tREFI (below and above one per tREFI, so
    that the debt walks to 9 and to -8), at most one self-refresh; the intent from
    expected_faults, an event-ordered count written apart from the model."""
    refi = rng.choice([4, 5, 6, 7, 8, 11, 13, 16])
    cfg = refresh_cfg(depth, refi).copy(t_rfc=1, t_xs=5)
    t0 = START + rng.randrange(phases)
    end = t0 + 40 * refi
    sr = None
    if rng.random() < 0.6:
        t_sre = t0 + rng.randrange(5 * refi, 25 * refi)
        sr = (t_sre, t_sre + rng.randint(cfg.t_ckesr, 6 * refi))
    refs = []
    rate = 1.0
    for time in range(t0 + 1, end):
        if (time - t0) % (10 * refi) == 1:
            rate = rng.choice([0.0, 0.3, 0.8, 1.0, 1.3, 3.0])
        if sr is not None and sr[0] - 1 <= time < sr[1] + cfg.t_xs:
            continue
        if rng.random() < rate / refi:
            refs.append(time)
    return _case(name, phases, ranks, cfg, t0, refs, _ticks(t0, refi, 60, sr), end, sr=sr)


def random_cases(phases, ranks, depth, count=12, seed=21) -> list:
    rng = random.Random(seed * 10 + phases)
    return [random_schedule(phases, ranks, depth, rng, f"random_{index}")
            for index in range(count)]


def debt_short_gaps(phases, ranks, depth) -> list:
    """Debt built over several gaps, each shorter than 9 x tREFI: REFs every 5 x tREFI (the
    first tick of the third gap faults, 11 x tREFI after the arming REF), every 8 x tREFI, every
    3 x tREFI, and gaps that end between ticks; the fault tick in every slot for the first."""
    refi = 40
    cfg = refresh_cfg(depth, refi)
    cases = []
    for q in range(phases):
        t0 = _place(phases, q, START)
        ticks = _ticks(t0, refi, 14)
        refs = [t0 + 5 * refi, t0 + 10 * refi]
        case = _case(f"gaps_5refi_q{q}", phases, ranks, cfg, t0, refs, ticks,
                     t0 + 11 * refi + 4, q=q)
        assert case.fault_at == t0 + 11 * refi
        cases.append(case)
    t0 = _place(phases, 0, START)
    ticks = _ticks(t0, refi, 16)
    for name, refs in (("gaps_8refi", [t0 + 8 * refi]),
                       ("gaps_3refi", [t0 + 3 * refi * k for k in range(1, 5)]),
                       ("gaps_between_ticks", [t0 + 4 * refi + 17, t0 + 8 * refi + 29,
                                               t0 + 12 * refi + 3])):
        cases.append(_case(name, phases, ranks, cfg, t0, refs, ticks, t0 + 15 * refi + 4))
    return cases


def pulled_in_then_postponed(phases, ranks, depth) -> list:
    """8 REFs inside the first interval after the arming one (D = -8), with or without a ninth
    pulled in (lost credit, no fault), then no REF: ticks 1 to 16 raise nothing and tick 17
    faults; or a REF in tick 17's slot (none)."""
    refi = 200
    cfg = refresh_cfg(depth, refi)
    cases = []
    for q in range(phases):
        t0 = _place(phases, q, START)
        ticks = _ticks(t0, refi, 18)
        pulled = _refs(t0 + T_RFC, 8)
        assert pulled[-1] < ticks[0]
        cases.append(_case(f"pulled8_never_q{q}", phases, ranks, cfg, t0, pulled, ticks,
                           ticks[16] + 4, q=q))
        cases.append(_case(f"pulled8_ref_tick17_q{q}", phases, ranks, cfg, t0,
                           pulled + [ticks[16]], ticks, ticks[16] + 4, q=q))
    t0 = _place(phases, 0, START)
    ticks = _ticks(t0, refi, 18)
    pulled = _refs(t0 + T_RFC, 9)
    assert pulled[-1] < ticks[0]
    case = _case("pulled9_lost_never", phases, ranks, cfg, t0, pulled, ticks, ticks[16] + 4)
    assert case.fault_at == ticks[16]
    cases.append(case)
    return cases


def across_self_refresh(phases, ranks, depth) -> list:
    """Debt carried across a self-refresh: 5 ticks postponed, SRE part way into the sixth
    interval, a self-refresh longer than 5 x tREFI, SRX: the clock goes on from where it
    stood, so tick 9 (the fault) is 9 x tREFI counted nCK after the arming REF; a REF in that
    tick's slot (none). The SRE in a tick's own slot counts that tick; a self-refresh entered
    with 8 postponed."""
    refi = 40
    cfg = refresh_cfg(depth, refi)
    cases = []
    for q in range(phases):
        t0 = _place(phases, q, START)
        t_sre = t0 + 5 * refi + 13
        t_srx = t_sre + 6 * refi + 7
        sr = (t_sre, t_srx)
        ticks = _ticks(t0, refi, 12, sr)
        assert ticks[8] > t_srx + T_XS
        cases.append(_case(f"sr_carried_never_q{q}", phases, ranks, cfg, t0, [], ticks,
                           ticks[8] + 4, sr=sr, q=q))
        cases.append(_case(f"sr_carried_ref_tick9_q{q}", phases, ranks, cfg, t0, [ticks[8]],
                           ticks, ticks[8] + 4, sr=sr, q=q))
    t0 = _place(phases, 0, START)
    for name, t_sre in (("sr_entered_in_tick_slot", t0 + 5 * refi),
                        ("sr_entered_with_8_postponed", t0 + 8 * refi + 5)):
        sr = (t_sre, t_sre + 4 * refi + 3)
        ticks = _ticks(t0, refi, 12, sr)
        cases.append(_case(name, phases, ranks, cfg, t0, [], ticks, ticks[8] + 4, sr=sr))
        cases.append(_case(name + "_ref_tick9", phases, ranks, cfg, t0, [ticks[8]], ticks,
                           ticks[8] + 4, sr=sr))
    return cases


def commit_refi(phases, ranks, depth) -> list:
    """A COMMIT of a new tREFI while the debt runs: the interval in progress ends at the tick it
    was loaded for, the next ones take the new tREFI; it raises nothing by itself, also when
    it lowers tREFI while the debt is 8. The COMMIT's S1 cycle well inside an interval, at the
    pins cycle of a tick and one cycle after it (the tick's D cycle: it still reloads the old
    tREFI)."""
    refi = 40
    cfg = refresh_cfg(depth, refi)
    cases = []
    t0 = _place(phases, 0, START)
    old_ticks = _ticks(t0, refi, 4)
    for new_refi in (60, 24):
        new_cfg = cfg.copy(t_refi=new_refi)
        # S1 inside the fourth interval: ticks 1..4 on the old tREFI, then the new one.
        ticks = old_ticks + [old_ticks[-1] + k * new_refi for k in range(1, 10)]
        case = _case(f"refi_{refi}_to_{new_refi}_inside", phases, ranks, cfg, t0, [], ticks,
                     ticks[8] + 4)
        case.schedule.cfg_changes.append((old_ticks[2] + 17, new_cfg))
        cases.append(case)
        tick4 = old_ticks[3]
        cycle_start = tick4 - (tick4 + Schedule(phases, ranks, cfg).offset()) % phases
        for name, s1_nck, reload_new in (("at_tick", cycle_start, True),
                                         ("after_tick", cycle_start + phases, False)):
            if reload_new:
                ticks = old_ticks + [tick4 + k * new_refi for k in range(1, 10)]
            else:
                tick5 = tick4 + refi
                ticks = old_ticks + [tick5] + [tick5 + k * new_refi for k in range(1, 9)]
            case = _case(f"refi_{refi}_to_{new_refi}_s1_{name}", phases, ranks, cfg, t0, [],
                         ticks, ticks[8] + 4)
            case.schedule.cfg_changes.append((s1_nck, new_cfg))
            cases.append(case)
    # Lowered while the debt is 8: the COMMIT raises nothing; tick 9 on the new tREFI faults.
    t0 = _place(phases, 0, START)
    ticks = _ticks(t0, refi, 8)
    new_cfg = cfg.copy(t_refi=24)
    ticks += [ticks[-1] + refi] + [ticks[-1] + refi + k * 24 for k in range(1, 4)]
    case = _case("refi_lowered_at_debt_8", phases, ranks, cfg, t0, [ticks[8] - 3], ticks,
                 ticks[9] + 4)
    s1 = ticks[7] + 9
    case.schedule.cfg_changes.append((s1 - (s1 + case.schedule.offset()) % phases, new_cfg))
    cases.append(case)
    return cases


def ref_not_executed(phases, ranks, depth) -> list:
    """A REF to the rank in power-down (CKE low: CKE_LOW, it does not execute) pays nothing:
    tick 9 still faults; the same REF with CKE high pays it."""
    refi = 40
    cfg = refresh_cfg(depth, refi)
    cases = []
    for q in range(phases):
        t0 = _place(phases, q, START)
        ticks = _ticks(t0, refi, 10)
        t9 = ticks[8]
        case = _case(f"ref_cke_low_q{q}", phases, ranks, cfg, t0, [], ticks, t9 + 12, q=q)
        case.schedule.set_cke(t9 - 10, 0, 0)
        case.schedule.at(t9 - 3, REF)
        case.schedule.set_cke(t9 + 6, 0, 1)
        case = _intent(case, [(t9, 0)])
        case.other_codes = {F["CKE_LOW"]}
        cases.append(case)
    return cases


def _multi(name, phases, ranks, cfg, arms, refs, ticks, end, extra=None) -> Case:
    """Two ranks: arms {rank: nCK of its arming event}, refs {nCK: rank mask} (arming REFs
    among them), ticks {rank: tick times}; extra(schedule) adds other commands. The intent:
    expected_faults per rank over its REFs after its arming."""
    s = Schedule(phases, ranks, cfg)
    for time, mask in refs.items():
        s.at(time, REF, mask=mask)
    if extra is not None:
        extra(s)
    s.end = max(s.end, end)
    faults = []
    for rank, rank_ticks in ticks.items():
        rank_refs = [time for time, mask in refs.items() if mask >> rank & 1
                     and time > arms[rank]]
        faults += [(time, rank) for time in
                   expected_faults([t for t in rank_ticks if t < _last(s)], rank_refs)]
    return _intent(Case(name, s, None, 0, family="refresh_debt"), faults)


def two_ranks(phases, ranks, depth) -> list:
    """Per-rank debt: rank 0 refreshed every 2 x tREFI and rank 1 not (the fault on rank 1
    alone); neither (both in one cycle, the record on rank 0); one REF to both ranks in tick
    9's slot (none); rank 1 armed by its own first ACT 7 nCK after rank 0's REF (two faults,
    7 nCK apart); rank 1 in self-refresh while rank 0 runs on (rank 1's clock paused)."""
    if ranks < 2:
        return []
    refi = 40
    cfg = refresh_cfg(depth, refi)
    cases = []
    t0 = _place(phases, 0, START)
    ticks = _ticks(t0, refi, 16)
    t9 = ticks[8]
    both = {0: t0, 1: t0}
    rank0 = {t0 + 2 * refi * k: 0b01 for k in range(1, 8)}
    cases.append(_multi("two_ranks_rank1_owes", phases, ranks, cfg, both, {t0: 0b11, **rank0},
                        {0: ticks, 1: ticks}, t9 + 4))
    cases.append(_multi("two_ranks_both_owe", phases, ranks, cfg, both, {t0: 0b11},
                        {0: ticks, 1: ticks}, t9 + 4))
    cases.append(_multi("two_ranks_one_ref_pays_both", phases, ranks, cfg, both,
                        {t0: 0b11, t9: 0b11}, {0: ticks, 1: ticks}, t9 + 4))
    t_act = t0 + 7

    def act_rank1(sched):
        sched.at(t_act, ACT, rank=1, bank=2, addr=0x155)
        sched.at(t_act + cfg.t_ras, PRE, rank=1, bank=2)

    cases.append(_multi("two_ranks_rank1_armed_by_act", phases, ranks, cfg, {0: t0, 1: t_act},
                        {t0: 0b01}, {0: ticks, 1: _ticks(t_act, refi, 12)},
                        t_act + 9 * refi + 4, extra=act_rank1))
    t_sre = t0 + 2 * refi + 5
    t_srx = t_sre + 6 * refi
    sr = (t_sre, t_srx)

    def sr_rank1(sched):
        sched.at(t_sre, SRE, rank=1)
        sched.set_cke(t_sre, 1, 0)
        sched.set_cke(t_srx, 1, 1)

    ticks1 = _ticks(t0, refi, 12, sr)
    rank0 = {t0 + 2 * refi * k: 0b01 for k in range(1, (ticks1[8] - t0) // (2 * refi) + 1)}
    cases.append(_multi("two_ranks_rank1_in_self_refresh", phases, ranks, cfg, both,
                        {t0: 0b11, **rank0}, {0: _ticks(t0, refi, 30), 1: ticks1},
                        ticks1[8] + 4, extra=sr_rank1))
    return cases


TOP_CASES = {
    "refresh_postponed_caught_up": (postponed_caught_up, postponed_caught_up.__doc__),
    "refresh_ninth_postponed": (ninth_postponed, ninth_postponed.__doc__),
    "refresh_debt_short_gaps": (debt_short_gaps, debt_short_gaps.__doc__),
    "refresh_pulled_in_then_postponed": (pulled_in_then_postponed,
                                         pulled_in_then_postponed.__doc__),
    "refresh_debt_across_self_refresh": (across_self_refresh, across_self_refresh.__doc__),
    "refresh_commit_refi": (commit_refi, commit_refi.__doc__),
    "refresh_ref_not_executed": (ref_not_executed, ref_not_executed.__doc__),
    "refresh_same_cycle_refs": (same_cycle_refs, same_cycle_refs.__doc__),
    "refresh_default_refi": (default_refi, default_refi.__doc__),
    "refresh_two_ranks": (two_ranks, two_ranks.__doc__),
    "refresh_random_schedules": (random_cases, random_schedule.__doc__),
}


def all_refresh_cases(phases, ranks, depth=64) -> list:
    cases = []
    for maker, _ in TOP_CASES.values():
        cases += maker(phases, ranks, depth)
    return cases


# ---------------------------------------------------------------------------------------------
# COMMIT validation
# ---------------------------------------------------------------------------------------------
def valid_base(depth: int) -> Config:
    return default_config(depth)


# Lowest accepted value of each limit with the changes it needs in the other fields (so that no
# relation fails), and the reason of one below: a floor of the standard (codes 30 to 44), a
# relation (46, 48), or zero (7 + limit index) for a limit given in ns only.
def _floor_table():
    floors = dict(LIMIT_FLOORS)
    codes = {name: 30 + index for index, (name, _) in enumerate(LIMIT_FLOORS)}
    table = []
    for index, name in enumerate(LIMIT_NAMES):
        others = {}
        if name in floors:
            floor, code = floors[name], codes[name]
        else:
            floor, code = 1, 7 + index
        if name == "t_rc":
            floor, code, others = 2, 46, {"t_ras": 1, "t_rp": 1}
        elif name == "t_faw":
            floor, code, others = 4, 48, {"t_rrd": 4}
        elif name == "t_xs":
            others = {"t_rfc": 4}
        elif name == "t_refi":
            others = {"t_rfc": 2}
        table.append((name, floor, code, others))
    return table


LIMIT_FLOOR_TABLE = _floor_table()


def floor_cases(depth: int) -> list:
    """Every limit at its lowest accepted value (accepted) and one below (rejected with its
    reason); the other fields the relations need are set in the same case."""
    base = valid_base(depth)
    cases = []
    for name, floor, code, others in LIMIT_FLOOR_TABLE:
        fields = (name,) + tuple(others)
        cases.append((f"{name}_at_floor_{floor}", base.copy(**{name: floor}, **others), 0,
                      fields))
        cases.append((f"{name}_below_floor_{floor - 1}", base.copy(**{name: floor - 1},
                                                                   **others), code, fields))
    return cases


def relation_cases(depth: int) -> list:
    """tRC >= tRAS + tRP, tREFI > tRFC, tXS > tRFC, tFAW >= tRRD, each at its boundary both
    ways and at other values; several failing rules at once report the lowest code."""
    base = valid_base(depth)
    cases = []
    for ras, rp in ((28, 11), (30, 13), (1, 1), (500, 400)):
        fields = ("t_rc", "t_ras", "t_rp")
        cases.append((f"trc_eq_ras{ras}_rp{rp}", base.copy(t_ras=ras, t_rp=rp, t_rc=ras + rp),
                      0, fields))
        cases.append((f"trc_below_ras{ras}_rp{rp}",
                      base.copy(t_ras=ras, t_rp=rp, t_rc=ras + rp - 1), 46, fields))
    for rfc in (208, 3, 1000):
        fields = ("t_refi", "t_rfc", "t_xs")
        xs = rfc + 8
        cases.append((f"trefi_above_rfc{rfc}", base.copy(t_rfc=rfc, t_xs=xs, t_refi=rfc + 1),
                      0, fields))
        cases.append((f"trefi_eq_rfc{rfc}", base.copy(t_rfc=rfc, t_xs=xs, t_refi=rfc), 29,
                      fields))
    for rfc in (208, 10, 1000):
        fields = ("t_xs", "t_rfc")
        cases.append((f"txs_above_rfc{rfc}", base.copy(t_rfc=rfc, t_xs=rfc + 1), 0, fields))
        cases.append((f"txs_eq_rfc{rfc}", base.copy(t_rfc=rfc, t_xs=rfc), 47, fields))
    for rrd in (5, 4, 40):
        fields = ("t_faw", "t_rrd")
        cases.append((f"tfaw_eq_rrd{rrd}", base.copy(t_rrd=rrd, t_faw=rrd), 0, fields))
        cases.append((f"tfaw_below_rrd{rrd}", base.copy(t_rrd=rrd, t_faw=rrd - 1), 48, fields))
    several = (("rc_and_faw", base.copy(t_rc=30, t_faw=3), 46),
               ("xs_and_faw", base.copy(t_xs=100, t_faw=4), 47),
               ("pair_and_rc", base.copy(cl=14, t_rc=30), 45),
               ("rtp_and_pair", base.copy(t_rtp=3, cl=14), 30),
               ("refi_rfc_and_floor", base.copy(t_refi=200, t_rfc=200, t_mod=11), 29),
               ("zero_and_floor", base.copy(t_ccd=0, t_wtr=3), 7 + LIMIT_NAMES.index("t_ccd")))
    for name, cfg, code in several:
        cases.append((f"several_{name}", cfg, code,
                      ("t_rc", "t_faw", "t_xs", "t_rtp", "t_refi", "t_mod", "t_ccd", "cl")))
    return cases


def cl_cwl_cases(depth: int) -> list:
    """Every CL/CWL pair of the speed bins (accepted); for every CWL the CL just below and
    just above its range, CWL 11 and 12 with any CL, CL 15 and 16 (rejected: CL_CWL_PAIR_BAD)."""
    base = valid_base(depth)
    cases = []
    for cwl in range(5, 13):
        allowed = CL_OF_CWL.get(cwl, ())
        for cl in allowed:
            cases.append((f"cl{cl}_cwl{cwl}", base.copy(cl=cl, cwl=cwl), 0, ("cl",)))
        if allowed:
            around = {min(allowed) - 1, max(allowed) + 1}
        else:
            around = {5, 11, 14, 16}
        for cl in sorted(around):
            if 5 <= cl <= 16:
                cases.append((f"cl{cl}_cwl{cwl}_bad", base.copy(cl=cl, cwl=cwl), 45, ("cl",)))
    for cl in (15, 16):
        cases.append((f"cl{cl}_cwl10_bad", base.copy(cl=cl, cwl=10), 45, ("cl",)))
    return cases


def write_commit_steps(depth: int) -> list:
    """(name, [(staged offset, word)], intended reason) steps from the base set: the writes of
    a step and its COMMIT go in consecutive cycles, so each COMMIT's S1 cycle is the one right
    after its last staged write and must see it. Validity flips by writes to different words
    (the relation of tRC to tRAS and tRP, CL to CWL, tXS to tRFC, tFAW to tRRD), by a write
    that is dropped (unmapped offset: the code stays), and by two writes in a row."""
    staged = valid_base(depth)
    steps = []

    def step(name, reason, **changes):
        nonlocal staged
        writes = []
        for field, value in changes.items():
            staged = staged.copy(**{field: value})
            offset = cfg_offset(field)
            writes.append((offset, cfg_words(staged)[offset]))
        steps.append((name, writes, reason))

    step("ras_up_rc_short", 46, t_ras=29)
    step("rc_up_valid", 0, t_rc=40)
    step("cl12_cwl8", 45, cl=12)
    step("cwl9_valid", 0, cwl=9)
    step("rfc_eq_xs", 47, t_rfc=216)
    step("xs_up_valid", 0, t_xs=217)
    step("rrd_above_faw", 48, t_rrd=25)
    step("faw_up_valid", 0, t_faw=25)
    step("mod_below_floor", 35, t_mod=11)
    steps.append(("unmapped_write_keeps_code", [(0x03, 0x1234)], 35))
    step("mod_at_floor", 0, t_mod=12)
    step("two_writes_valid", 0, t_ras=100, t_rc=111)
    step("two_writes_rp_breaks_rc", 46, t_rp=12, t_cke=3)
    step("rp_back_valid", 0, t_rp=11)
    step("refi_at_floor_rfc_2", 0, t_rfc=2, t_xs=5, t_refi=4)
    step("refi_below_floor", 44, t_refi=3)
    step("back_to_default", 0, **{name: getattr(valid_base(depth), name)
                                  for name in ("t_refi", "t_rfc", "t_xs", "t_ras", "t_rc",
                                               "t_rrd", "t_faw", "cl", "cwl")})
    return steps


COMMIT_CASES = {
    "commit_limit_floors": (floor_cases, floor_cases.__doc__),
    "commit_relations": (relation_cases, relation_cases.__doc__),
    "commit_cl_cwl_pairs": (cl_cwl_cases, cl_cwl_cases.__doc__),
}
