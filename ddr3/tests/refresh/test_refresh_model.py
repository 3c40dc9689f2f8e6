"""Plain pytest of the reference model against the refresh-debt and COMMIT-validation cases of
this bench, worked by hand from the specification (no simulator): every REF schedule gives
exactly its intended REFRESH_OWED slots, every COMMIT case its intended reason, and the legal
controller's own debt count matches the model's while it never lets the debt pass 8."""

import pytest

from ddr3_model import refresh as R
from ddr3_model.decode import Slot
from ddr3_model.defs import default_config
from ddr3_model.legal_ctrl import LegalController
from ddr3_model.rules import RulesModel
from ddr3_model.top import validate


@pytest.mark.parametrize("phases,ranks", [(1, 1), (1, 2), (2, 1), (2, 2), (4, 1), (4, 2)])
def test_refresh_cases_hit_their_slots(phases, ranks):
    cases = R.all_refresh_cases(phases, ranks)
    assert cases
    for case in cases:
        sched = case.schedule
        model = RulesModel(phases, ranks)
        owed, other = [], set()
        for slots, reset_n, cfg in sched.build():
            _, _, violations = model.step(slots, reset_n, cfg)
            for viol in violations:
                time = (model.cycle - 1) * phases + viol.slot - sched.offset()
                if viol.code == R.OWED:
                    owed.append((time, viol.rank))
                else:
                    other.add(viol.code)
        assert sorted(owed) == case.faults, case.name
        assert other == case.other_codes, case.name
        assert validate(sched.cfg, 64) == 0, case.name
        for _, new_cfg in sched.cfg_changes:
            assert validate(new_cfg, 64) == 0, case.name


def test_refresh_worked_examples():
    # The specification's examples at tREFI 40: REFs every 5 x tREFI fault at 11 x tREFI; 8
    # pulled in, then tick 17 faults; the REF in tick 9's slot is the last legal one.
    ticks = [40 * k for k in range(1, 20)]
    assert R.expected_faults(ticks, [200, 400]) == [440]
    assert R.expected_faults(ticks, [4 * k for k in range(1, 9)]) == [680]
    assert R.expected_faults(ticks[:9], [360]) == []
    assert R.expected_faults(ticks[:10], [361]) == [360, 400]


@pytest.mark.parametrize("maker", [R.floor_cases, R.relation_cases, R.cl_cwl_cases])
def test_commit_cases_reasons(maker):
    cases = maker(64)
    assert any(reason == 0 for _, _, reason, _ in cases)
    assert any(reason != 0 for _, _, reason, _ in cases)
    for name, cfg, reason, _ in cases:
        assert validate(cfg, 64) == reason, name


def test_commit_floor_reason_codes():
    # Each floor of the table one below: its own code 30 to 44, in the table's order.
    base = default_config()
    for index, (name, floor) in enumerate(R.LIMIT_FLOORS):
        others = {"t_rfc": 2} if name in ("t_refi", "t_xs") else {}
        assert validate(base.copy(**{name: floor}, **others), 64) == 0, name
        assert validate(base.copy(**{name: floor - 1}, **others), 64) == 30 + index, name


@pytest.mark.parametrize("phases,ranks,refi,rfc", [(1, 1, 400, 120), (2, 2, 150, 60),
                                                  (4, 2, 400, 120)])
def test_legal_controller_debt(phases, ranks, refi, rfc):
    cfg = default_config().copy(t_refi=refi, t_rfc=rfc, t_xs=rfc + 10)
    ctrl = LegalController(phases, ranks, cfg, seed=phases + ranks)
    model = RulesModel(phases, ranks)
    model.step([Slot(cke=0, cs_n=(1 << ranks) - 1)] * phases, 0, cfg)
    ctrl.dram_reset()
    seen = set()
    for _ in range(8000):
        _, vector, violations = model.step(ctrl.next_cycle(), 1, cfg)
        assert vector == 0, violations
        for mine, theirs in zip(model.rank, ctrl.rank):
            assert (mine.armed, mine.debt) == (theirs.armed, theirs.debt)
            seen.add(mine.debt)
    # The controller postpones to the last legal nCK (debt 8) and pulls refreshes in.
    assert 8 in seen and min(seen) < 0


@pytest.mark.parametrize("phases", [1, 2, 4])
def test_random_schedules_against_event_count(phases):
    # The slot-by-slot model against the event-ordered count of expected_faults, on random
    # REF schedules with and without a self-refresh.
    cases = R.random_cases(phases, 1, 64, count=120, seed=99)
    assert sum(1 for case in cases if case.faults) > 10
    for case in cases:
        model = RulesModel(phases, 1)
        owed = []
        for slots, reset_n, cfg in case.schedule.build():
            _, _, violations = model.step(slots, reset_n, cfg)
            owed += [((model.cycle - 1) * phases + viol.slot - case.schedule.offset(), viol.rank)
                     for viol in violations if viol.code == R.OWED]
        assert owed == case.faults, case.name
