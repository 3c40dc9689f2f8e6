"""The record-stream generator meets the statistics the verification chapter gives it."""

import pytest

from tcomp_model.stream import activity_stream, stream_stats

CYCLES = 40_000


@pytest.mark.parametrize("activity", [0.1, 0.5, 1.0])
def test_stream_statistics(activity):
    stats = stream_stats(activity_stream(activity, CYCLES, seed=1))
    print(f"stream at {activity:.0%}: {stats.summary()}")
    assert abs(stats.activity - activity) <= 0.02 + 0.05 * activity
    moves = sum(stats.moves.values())
    assert 0.55 <= stats.moves["step"] / moves <= 0.65
    assert 0.07 <= stats.moves["same"] / moves <= 0.13
    assert 0.25 <= stats.moves["jump"] / moves <= 0.35
    assert 0.45 <= stats.writes / stats.requests <= 0.55
    assert stats.faults <= CYCLES * 0.002
    assert stats.responses >= 0.4 * stats.requests
    # ids rotate: most new requests take the next id
    assert stats.id_rotations >= 0.6 * moves


def test_stream_is_a_legal_port():
    """Requests hold stable until granted, reads are answered once, with their ids."""
    cycles = activity_stream(0.5, CYCLES, seed=2)
    outstanding = set()
    waiting = None
    for item in cycles:
        record = item.record
        if waiting is not None:
            assert record["req"] == 1
            assert (record["we"], record["addr"], record["id"]) == waiting[:3]
            if record["we"]:
                assert record["wdata"] == waiting[3]
        if record["rvalid"]:
            assert record["rsp_id"] in outstanding
            outstanding.discard(record["rsp_id"])
        if record["req"] and record["gnt"] and not record["we"]:
            assert record["id"] not in outstanding
            outstanding.add(record["id"])
        waiting = None
        if record["req"] and not record["gnt"]:
            waiting = (record["we"], record["addr"], record["id"], record["wdata"])
        assert len(outstanding) <= 8
