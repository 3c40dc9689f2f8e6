"""Checker-bank unit tests: every corner case of the checker specification as its own case,
each enable, the window-scoped history, status clearing and saturation, reset in operation, and
random traffic with injected faults, all compared with the reference model every cycle. The
cases are written for any OUTSTANDING >= 1, WR_TRACK >= 1 and MAX_GNT_LAT >= 1."""

import os
import random
import sys
from collections import Counter

_HERE = os.path.dirname(os.path.abspath(__file__))
for _path in (_HERE, os.path.dirname(_HERE)):
    if _path not in sys.path:
        sys.path.insert(0, _path)

import cocotb  # noqa: E402
from cocotb.triggers import RisingEdge  # noqa: E402
from cocotb_coverage.coverage import coverage_db  # noqa: E402

from bank_env import BankEnv, bench_params, cover_goals, fault_names  # noqa: E402
from port_agent import KINDS, REQ_KINDS, RSP_KINDS, PortAgent  # noqa: E402
from sp_model.defs import (DATA_W, EVT_MAX, FAULT_ALL, FAULT_NAMES, GNT_TIMEOUT,  # noqa: E402
                           ID_REUSE, ID_W, NUM_FAULTS, ORPHAN_RSP, OUTSTANDING_OVF, RAW_MISMATCH,
                           REQ_UNSTABLE, TIME_MASK, PortCycle, pack_tap)

UNST = 1 << REQ_UNSTABLE
ORPH = 1 << ORPHAN_RSP
REUSE = 1 << ID_REUSE
TMO = 1 << GNT_TIMEOUT
RAW = 1 << RAW_MISMATCH
OVF = 1 << OUTSTANDING_OVF
NONE = 0
NUM_IDS = 1 << ID_W
TIMEOUT_MS = 50
SATURATE = EVT_MAX + 8  # cycles of one fault that take a counter past its maximum


def rd(addr, rid, gnt=1, **kw):
    return PortCycle(req=1, we=0, addr=addr, id=rid, gnt=gnt, **kw)


def wr(addr, data, gnt=1, wid=0, **kw):
    return PortCycle(req=1, we=1, addr=addr, wdata=data, id=wid, gnt=gnt, **kw)


def rsp(rid, data, **kw):
    return PortCycle(rvalid=1, rsp_id=rid, rdata=data, **kw)


def with_rsp(port, rid, data):
    port.rvalid = 1
    port.rsp_id = rid
    port.rdata = data
    return port


async def expect(env, port, faults, what, **kw):
    """One cycle whose fault vector the specification fixes: the model must agree (a model
    error fails at once), and the scoreboard compares the design with the model."""
    got = await env.cycle(port, **kw)
    if got != faults:
        raise AssertionError(f"[{env.name}] MODEL disagrees with the specification at cycle "
                             f"{env.cycle_count - 1}, {what}: spec {fault_names(faults)}, "
                             f"model {fault_names(got)}")
    return got


def model_check(env, condition, text):
    if not condition:
        raise AssertionError(f"[{env.name}] MODEL disagrees with the specification: {text}")


async def make_env(dut, name, budget, ts=0):
    env = BankEnv(dut, name, budget)
    await env.start(ts=ts)
    return env


def commit_cfg(env, **fields):
    cfg = env.cfg.copy()
    for key, value in fields.items():
        setattr(cfg, key, value)
    env.commit(cfg)
    return cfg


async def set_cfg(env, **fields):
    """Commit and let it land in an idle cycle."""
    commit_cfg(env, **fields)
    await env.idle(1)


def legal_limits(env, wanted):
    """The grant limits of `wanted` that this build allows (at least one)."""
    limits = sorted({limit for limit in wanted if limit <= env.max_gnt_lat})
    if not limits:
        raise AssertionError(f"no limit of {wanted} is legal with MAX_GNT_LAT "
                             f"{env.max_gnt_lat}")
    return limits


def first_wait(env):
    """GNT_TIMEOUT of a request's first ungranted cycle: only when the limit is 1."""
    return TMO if env.cfg.gnt_limit == 1 else NONE


def full_if(env, staying):
    """OUTSTANDING_OVF for a read grant when `staying` entries stay through the cycle."""
    return OVF if staying >= env.outstanding else NONE


# ------------------------------------------------------------------------------------------------
# Outstanding-read table: reuse, orphans, overflow
# ------------------------------------------------------------------------------------------------
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def reuse_in_response_cycle(dut):
    """An id reused in its response's own cycle is legal: the response frees it first, the
    response is checked against the old read, the new read is tracked."""
    env = await make_env(dut, "reuse_same_cycle", 100)
    await expect(env, wr(0x10, 0x1111), NONE, "write A")
    await expect(env, rd(0x10, 1), NONE, "read A id 1")
    await expect(env, with_rsp(rd(0x10, 1), 1, 0x1111), NONE, "reuse id 1 in its response cycle")
    await expect(env, rsp(1, 0x1112), RAW, "the new read is tracked and checked")
    await expect(env, wr(0x11, 0x2222), NONE, "write B")
    await expect(env, rd(0x11, 4), NONE, "read B id 4")
    await expect(env, with_rsp(rd(0x11, 4), 4, 0x9999), RAW,
                 "reuse in the response cycle, the old read's data is wrong")
    await expect(env, rsp(4, 0x2222), NONE, "the new read checked against B, matches")
    await expect(env, rsp(4, 0x2222), ORPH, "both retired")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def reuse_cycle_after_response(dut):
    """An id reused the cycle after its response is legal and the new read is tracked."""
    env = await make_env(dut, "reuse_cycle_after", 100)
    await expect(env, wr(0x12, 0x3333), NONE, "write")
    await expect(env, rd(0x12, 2), NONE, "read id 2")
    await expect(env, rsp(2, 0x3333), NONE, "response")
    await expect(env, rd(0x12, 2), NONE, "id 2 reused the cycle after its response")
    await expect(env, rsp(2, 0x3334), RAW, "the new read is tracked and checked")
    await expect(env, rd(0x12, 2), NONE, "id 2 reused the cycle after a mismatching response")
    await expect(env, rsp(2, 0x3333), NONE, "matches")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def reuse_while_outstanding(dut):
    """A read granted with an id that stays outstanding is ID_REUSE; it overwrites the entry
    (its expectation replaces the old one); a response of another id does not free it."""
    env = await make_env(dut, "reuse_outstanding", 200)
    await expect(env, wr(0x10, 0x1111), NONE, "write A")
    await expect(env, rd(0x10, 2), NONE, "read A id 2")
    await expect(env, wr(0x11, 0x2222), NONE, "write B")
    await expect(env, rd(0x11, 2), REUSE | full_if(env, 1), "id 2 reused while outstanding")
    await expect(env, rsp(2, 0x2222), NONE, "expectation replaced by the new read's (B)")
    await expect(env, rsp(2, 0x2222), ORPH, "one entry only: a second response is an orphan")
    # Reuse while another id answers in the same cycle.
    await expect(env, wr(0x10, 0x1111), NONE, "write A")
    await expect(env, rd(0x10, 3), NONE, "read A id 3")
    if env.outstanding >= 2:
        await expect(env, rd(0x10, 5), NONE, "read A id 5")
        both = REUSE
    else:
        both = REUSE | ORPH | OVF  # id 5 is not outstanding; id 3 fills the only entry
    await expect(env, wr(0x11, 0x2222), NONE, "write B")
    await expect(env, with_rsp(rd(0x11, 3), 5, 0x1111), both, "id 3 reused, id 5 answers")
    await expect(env, rsp(3, 0x2222), NONE, "id 3 now expects B")
    # Reuse with a history miss clears the expectation.
    await expect(env, wr(0x10, 0x1111), NONE, "write A")
    await expect(env, rd(0x10, 6), NONE, "read A id 6")
    await expect(env, rd(0x77, 6), REUSE | full_if(env, 1), "reuse with a history miss")
    await expect(env, rsp(6, 0xDEAD), NONE, "no expectation any more: not checked")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def response_in_grant_cycle(dut):
    """A response in its own read's grant cycle is ORPHAN_RSP; the read becomes outstanding
    and its later response is checked normally."""
    env = await make_env(dut, "rsp_in_grant", 100)
    await expect(env, wr(0x20, 0xAAAA5555), NONE, "write")
    await expect(env, with_rsp(rd(0x20, 3), 3, 0xAAAA5555), ORPH, "response in grant cycle")
    await expect(env, rsp(3, 0xAAAA5555), NONE, "later response checked, matches")
    await expect(env, with_rsp(rd(0x20, 3), 3, 0x0), ORPH, "again, with other data")
    await expect(env, rsp(3, 0xAAAA5554), RAW, "later response checked, mismatch")
    await expect(env, rsp(3, 0xAAAA5555), ORPH, "retired: orphan")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def orphan_responses(dut):
    """Responses without an outstanding id; what is not a response or not a grant."""
    env = await make_env(dut, "orphans", 100)
    await expect(env, rsp(7, 0), ORPH, "never granted id")
    await expect(env, PortCycle(rvalid=0, rsp_id=7, rdata=1), NONE, "rvalid low: nothing")
    await expect(env, PortCycle(req=0, gnt=1, id=7), NONE, "gnt without req: nothing")
    await expect(env, rsp(7, 0), ORPH, "gnt without req granted nothing")
    await expect(env, PortCycle(req=1, gnt=0, id=7), first_wait(env), "ungranted read")
    await expect(env, PortCycle(req=1, gnt=0, id=7, rvalid=1, rsp_id=7), ORPH,
                 "a waiting read is not outstanding")
    await expect(env, PortCycle(req=1, gnt=1, id=7), NONE, "granted")
    await expect(env, wr(0x20, 1, wid=7), NONE, "a write with the same id is no read")
    await expect(env, rsp(7, 0x1), NONE, "the read's response (no expectation)")
    await expect(env, with_rsp(wr(0x20, 1, wid=7), 7, 0), ORPH, "a write is never outstanding")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def overflow_with_reuse(dut):
    """A read granted with a full table and an id that stays: ID_REUSE and OUTSTANDING_OVF."""
    env = await make_env(dut, "overflow_reuse", 200)
    slots = env.outstanding
    await expect(env, wr(0x30, 0x30303030), NONE, "write")
    for rid in range(slots):
        await expect(env, rd(0x30, rid), NONE, f"fill id {rid}")
    await expect(env, rd(0x31, 0), REUSE | OVF, "reuse with a full table")
    if slots >= 2:
        await expect(env, with_rsp(rd(0x31, 0), 1, 0x30303030), REUSE,
                     "reuse while another retires: the table does not stay full")
        await expect(env, rd(0x30, 1), NONE, "id 1 was freed the cycle before")
    await expect(env, with_rsp(rd(0x30, slots - 1), slots - 1, 0x30303030), NONE,
                 "full table, the id retires in this cycle")
    await expect(env, rsp(slots - 1, 0x30303031), RAW, "the new read is tracked")
    for rid in range(slots - 1):
        await expect(env, rsp(rid, 0x30303030), NONE, f"drain id {rid}")
    await expect(env, rsp(0, 0), ORPH, "table empty")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def overflow_without_reuse(dut):
    """A read with a free id granted while OUTSTANDING reads stay: OUTSTANDING_OVF alone, the
    read is not tracked. With OUTSTANDING = 2**ID_W a full table holds every id, so such a read
    does not exist: every read then granted is a reuse as well."""
    env = await make_env(dut, "overflow_alone", 200)
    slots = env.outstanding
    await expect(env, wr(0x30, 0x30303030), NONE, "write")
    for rid in range(slots):
        await expect(env, rd(0x30, rid), NONE, f"fill id {rid}")
    if slots < NUM_IDS:
        await expect(env, rd(0x30, slots), OVF, "free id, full table: not tracked")
        await expect(env, rsp(slots, 0x0), ORPH, "the untracked read's response")
        await expect(env, with_rsp(rd(0x30, slots), 0, 0x30303030), NONE,
                     "free id while another retires: takes the freed entry")
        await expect(env, rsp(slots, 0x30303031), RAW, "tracked and checked")
        await expect(env, rd(0x30, slots), NONE, "the answered entries are free again")
    else:
        for rid in range(NUM_IDS):
            await expect(env, rd(0x30, rid), REUSE | OVF, f"full table, id {rid}")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def faults_in_one_cycle(dut):
    """Several checkers fault in the same cycle; each is reported, counted and recorded."""
    env = await make_env(dut, "together", 300)
    slots = env.outstanding
    limit = legal_limits(env, (1, 2))[-1]
    await set_cfg(env, gnt_limit=limit)
    # REQ_UNSTABLE, GNT_TIMEOUT (at limit 2) and ORPHAN_RSP.
    await expect(env, wr(0x60, 0x6), NONE, "write")
    await expect(env, rd(0x60, 0, gnt=0), TMO if limit == 1 else NONE, "read pending")
    await expect(env, with_rsp(rd(0x61, 0, gnt=0), 1, 0),
                 UNST | ORPH | (TMO if limit == 2 else NONE),
                 "changed in its second ungranted cycle, orphan response")
    await expect(env, rd(0x61, 0), NONE, "granted")
    await expect(env, rsp(0, 0x5), NONE, "no expectation")
    # REQ_UNSTABLE, ID_REUSE, OUTSTANDING_OVF (and ORPHAN_RSP where a free id exists).
    for rid in range(slots):
        await expect(env, rd(0x60, rid), NONE, f"fill {rid}")
    await expect(env, rd(0x62, 0, gnt=0), TMO if limit == 1 else NONE, "read pending, id 0")
    orphan = slots < NUM_IDS
    port = rd(0x63, 0)
    if orphan:
        with_rsp(port, slots, 0)
    await expect(env, port, UNST | REUSE | OVF | (ORPH if orphan else NONE),
                 "changed, reuse with a full table")
    await expect(env, rsp(0, 0x1), NONE, "id 0 has no expectation (0x63)")
    for rid in range(1, slots):
        await expect(env, rsp(rid, 0x6), NONE, f"drain {rid}")
    # REQ_UNSTABLE and RAW_MISMATCH.
    await expect(env, wr(0x60, 0x6), NONE, "write")
    await expect(env, rd(0x60, 1), NONE, "read")
    await expect(env, wr(0x64, 0x1, gnt=0), TMO if limit == 1 else NONE, "write pending")
    await expect(env, with_rsp(wr(0x65, 0x1), 1, 0x7), UNST | RAW,
                 "changed write granted, mismatching response")
    # GNT_TIMEOUT and RAW_MISMATCH.
    await expect(env, wr(0x60, 0x6), NONE, "write")
    await expect(env, rd(0x60, 2), NONE, "read")
    for wait in range(1, limit):
        await expect(env, wr(0x66, 0x1, gnt=0), NONE, f"write pending {wait}")
    await expect(env, with_rsp(wr(0x66, 0x1, gnt=0), 2, 0x5), TMO | RAW,
                 "L-th ungranted cycle, mismatching response")
    await expect(env, wr(0x66, 0x1), NONE, "granted")
    env.finish()


# ------------------------------------------------------------------------------------------------
# Write history and the ordering check
# ------------------------------------------------------------------------------------------------
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def newest_write_wins(dut):
    """Several matching writes in the history: the newest one's data is expected."""
    env = await make_env(dut, "newest", 200)
    depth = env.wr_track
    await expect(env, wr(0x40, 1), NONE, "A=1")
    await expect(env, wr(0x41, 7), NONE, "B=7")
    await expect(env, wr(0x40, 2), NONE, "A=2")
    await expect(env, wr(0x40, 3), NONE, "A=3 (newest, age 0)")
    batch = min(env.outstanding, 3)
    cases = [(2, RAW, "older A data"), (3, NONE, "newest A data"), (1, RAW, "oldest A data")]
    for start in range(0, len(cases), batch):
        chunk = cases[start:start + batch]
        for rid in range(len(chunk)):
            await expect(env, rd(0x40, rid), NONE, "read A")
        for rid, (data, faults, what) in enumerate(chunk):
            await expect(env, rsp(rid, data), faults, what)
    await expect(env, rd(0x41, 3), NONE, "read B (age 2)")
    await expect(env, rsp(3, 6), RAW if depth > 2 else NONE, "B checked while in the history")
    # The newest write is older than a non-matching one: still selected over older matches.
    await expect(env, wr(0x42, 0x10), NONE, "C=0x10")
    await expect(env, wr(0x42, 0x11), NONE, "C=0x11")
    await expect(env, wr(0x43, 0x12), NONE, "D")
    await expect(env, rd(0x42, 4), NONE, "read C (newest at age 1)")
    await expect(env, rsp(4, 0x10), RAW if depth > 1 else NONE, "older C data")
    await expect(env, rd(0x42, 4), NONE, "read C")
    await expect(env, rsp(4, 0x11), NONE, "newest C data")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def history_every_age(dut):
    """A read whose matching write is at any age 0 .. WR_TRACK-1 is checked."""
    env = await make_env(dut, "history_ages", 200 + 8 * bench_params()[1] ** 2)
    depth = env.wr_track
    for age in range(depth):
        data = 0x5000 + age
        await expect(env, wr(0x50, data), NONE, "target write")
        for other in range(age):
            await expect(env, wr(0x60 + other, other), NONE, "other write")
        await expect(env, rd(0x50, 1), NONE, f"read at age {age}")
        model_check(env, env.model.order.hit_age == age,
                    f"hit age {env.model.order.hit_age}, spec {age}")
        await expect(env, rsp(1, data ^ 0x80), RAW, f"wrong data at age {age}")
        await expect(env, rd(0x50, 2), NONE, "read again")
        await expect(env, rsp(2, data), NONE, "right data")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def history_push_out(dut):
    """A read whose matching write has been pushed out of the history: no expectation, no
    check; writes to the same address also age the history."""
    env = await make_env(dut, "history_push_out", 200 + 8 * bench_params()[1])
    depth = env.wr_track
    for age in (depth, depth + 1):
        await expect(env, wr(0x50, 0x77), NONE, "target write")
        for other in range(age):
            await expect(env, wr(0x60 + other, other), NONE, "other write")
        await expect(env, rd(0x50, 1), NONE, f"read at age {age}")
        model_check(env, env.model.order.hit_age == -1, "pushed-out write still found")
        await expect(env, rsp(1, 0x78), NONE, "wrong data, not checked")
    await expect(env, wr(0x51, 0x1), NONE, "A=1")
    for _ in range(depth):
        await expect(env, wr(0x52, 0x2), NONE, "B=2")
    await expect(env, rd(0x51, 3), NONE, "read A, pushed out by B writes")
    await expect(env, rsp(3, 0x7), NONE, "not checked")
    await expect(env, rd(0x52, 3), NONE, "read B")
    await expect(env, rsp(3, 0x7), RAW, "B is checked")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def write_after_read_old_data(dut):
    """A newer write to the read's address granted before its response does not change the
    expectation: the memory returning the old data is no fault."""
    env = await make_env(dut, "war_old", 100)
    await expect(env, wr(0x70, 0x01), NONE, "A=old")
    await expect(env, rd(0x70, 5), NONE, "read A")
    await expect(env, wr(0x70, 0x02), NONE, "A=new, after the read's grant")
    await expect(env, rsp(5, 0x01), NONE, "old data passes")
    await expect(env, rd(0x70, 6), NONE, "read A (expects new)")
    await expect(env, with_rsp(wr(0x70, 0x03), 6, 0x02), NONE,
                 "write granted in the response cycle: old data passes")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def write_after_read_new_data(dut):
    """A newer write to the read's address granted before its response: the memory returning
    the new data is RAW_MISMATCH (the reordering defect)."""
    env = await make_env(dut, "war_new", 100)
    await expect(env, wr(0x70, 0x01), NONE, "A=old")
    await expect(env, rd(0x70, 5), NONE, "read A")
    await expect(env, wr(0x70, 0x02), NONE, "A=new, after the read's grant")
    await expect(env, rsp(5, 0x02), RAW, "new data is a mismatch")
    await expect(env, rd(0x70, 6), NONE, "read A (expects 2)")
    await expect(env, with_rsp(wr(0x70, 0x03), 6, 0x03), RAW,
                 "response carries the same-cycle write's data: mismatch")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def read_cycle_after_write(dut):
    """A read granted the cycle after its write already sees that write."""
    env = await make_env(dut, "read_after_write", 100)
    await expect(env, wr(0x80, 0x1234), NONE, "write")
    await expect(env, rd(0x80, 0), NONE, "read the next cycle")
    await expect(env, rsp(0, 0x1234), NONE, "checked, matches")
    await expect(env, wr(0x80, 0x5678), NONE, "write")
    await expect(env, rd(0x80, 0), NONE, "read the next cycle")
    await expect(env, rsp(0, 0x1234), RAW, "checked: the previous value is stale")
    await expect(env, wr(0x82, 0xCAFE), NONE, "write")
    await env.idle(20)
    await expect(env, rd(0x82, 2), NONE, "read after idle cycles")
    await expect(env, rsp(2, 0xCAFF), RAW, "checked: idle cycles do not age the history")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def ungranted_write_not_in_history(dut):
    """Only a granted write enters the history: a waiting write enters once, at its grant,
    however long it waits, and a write withdrawn before its grant never enters."""
    env = await make_env(dut, "ungranted_write", 100 + 2 * bench_params()[1])
    await expect(env, wr(0x91, 0x5), NONE, "target write")
    for wait in range(env.wr_track):
        await expect(env, wr(0x92, 0x6, gnt=0), first_wait(env) if wait == 0 else NONE,
                     f"write waiting, cycle {wait + 1}")
    await expect(env, wr(0x92, 0x6), NONE, "granted: one entry")
    await expect(env, rd(0x91, 1), NONE, "read of the target write (age 1)")
    await expect(env, rsp(1, 0x5 ^ 1), RAW if env.wr_track >= 2 else NONE,
                 "the waiting cycles did not push it out")
    await expect(env, rd(0x92, 2), NONE, "read of the waited write")
    await expect(env, rsp(2, 0x6 ^ 1), RAW, "checked")
    await expect(env, wr(0x94, 0x8, gnt=0), first_wait(env), "write waiting")
    await expect(env, PortCycle(), UNST, "withdrawn before its grant")
    await expect(env, rd(0x94, 3), NONE, "read of the withdrawn write's address")
    await expect(env, rsp(3, 0x9), NONE, "no expectation: not checked")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def window_scoped_history(dut):
    """With raw_win_only a write without win_req and without an entry of its address stays
    out of the history; the read side is not filtered; the window of the write's own E cycle
    decides."""
    env = await make_env(dut, "window", 300)
    depth = env.wr_track
    await set_cfg(env, win_lo=0x10, win_hi=0x1F, raw_win_only=0)
    await expect(env, wr(0x05, 0x1), NONE, "out-of-window write, raw_win_only off")
    await expect(env, rd(0x05, 0), NONE, "read")
    await expect(env, rsp(0, 0x2), RAW, "checked")
    await set_cfg(env, raw_win_only=1)
    await expect(env, wr(0x06, 0x1), NONE, "out-of-window write, raw_win_only on")
    await expect(env, rd(0x06, 0), NONE, "read")
    await expect(env, rsp(0, 0x2), NONE, "not in the history: not checked")
    await expect(env, rd(0x05, 0), NONE, "read of the earlier tracked write")
    await expect(env, rsp(0, 0x2), RAW, "entries from before the switch stay")
    await expect(env, wr(0x10, 0xA), NONE, "window edge low")
    await expect(env, wr(0x1F, 0xB), NONE, "window edge high")
    for step in range(depth + 1):
        await expect(env, wr(0x20 + step, step), NONE, "out-of-window write")
        await expect(env, wr(0x0F - step, step), NONE, "out-of-window write below")
    await expect(env, rd(0x10, 1), NONE, "read low edge")
    await expect(env, rsp(1, 0xB), RAW if depth >= 2 else NONE,
                 "out-of-window writes did not push it out")
    await expect(env, rd(0x1F, 1), NONE, "read high edge")
    await expect(env, rsp(1, 0xA), RAW, "checked")
    # The window at the write's grant decides; a later window change does not.
    await expect(env, wr(0x18, 0xC), NONE, "in-window write")
    commit_cfg(env, win_lo=0x30, win_hi=0x3F)
    await expect(env, wr(0x35, 0xD), NONE, "landing cycle: old window, 0x35 out")
    await expect(env, wr(0x36, 0xE), NONE, "new window, 0x36 in")
    await expect(env, rd(0x18, 2), NONE, "read of a now out-of-window address")
    await expect(env, rsp(2, 0x0), RAW if depth >= 2 else NONE, "lookup is not filtered")
    await expect(env, rd(0x35, 2), NONE, "read")
    await expect(env, rsp(2, 0x0), NONE, "was out at its grant: not checked")
    await expect(env, rd(0x36, 2), NONE, "read")
    await expect(env, rsp(2, 0x0), RAW, "was in at its grant: checked")
    # Empty window: nothing enters; raw_win_only off again: everything enters.
    await set_cfg(env, win_lo=0x40, win_hi=0x3F)
    await expect(env, wr(0x40, 0x1), NONE, "empty window")
    await expect(env, rd(0x40, 3), NONE, "read")
    await expect(env, rsp(3, 0x2), NONE, "not checked")
    await set_cfg(env, raw_win_only=0)
    await expect(env, wr(0x40, 0x1), NONE, "empty window, raw_win_only off")
    await expect(env, rd(0x40, 3), NONE, "read")
    await expect(env, rsp(3, 0x2), RAW, "checked")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def window_bit_of_the_write(dut):
    """With raw_win_only the write's own window bit (win_req) decides, not the cycle's (win):
    an out-of-window write granted while an in-window read answers does not enter the
    history, and an in-window write granted while an out-of-window read answers does. A
    granted write always has req high, so win_req high makes win high: the write with
    win_req set and win clear does not exist."""
    env = await make_env(dut, "window_bit", 200)
    await set_cfg(env, win_lo=0x10, win_hi=0x1F, raw_win_only=1)
    await expect(env, wr(0x15, 0xA), NONE, "in-window write")
    await expect(env, rd(0x15, 1), NONE, "in-window read id 1 (expects 0xA)")
    await expect(env, with_rsp(wr(0x05, 0xB), 1, 0xA), NONE,
                 "out-of-window write, in-window response in the same cycle")
    rec = env.tap.last
    model_check(env, rec.win == 1 and rec.win_req == 0,
                f"the cycle must be in the window and the write out of it: {rec}")
    await expect(env, rd(0x05, 2), NONE, "read of the out-of-window write")
    await expect(env, rsp(2, 0xC), NONE, "the write did not enter: not checked")
    await expect(env, rd(0x15, 3), NONE, "read of the in-window write")
    await expect(env, rsp(3, 0xB), RAW, "the out-of-window write did not push it out")
    await expect(env, rd(0x07, 4), NONE, "out-of-window read id 4 (no expectation)")
    await expect(env, with_rsp(wr(0x16, 0xD), 4, 0x1234), NONE,
                 "in-window write, out-of-window response in the same cycle")
    rec = env.tap.last
    model_check(env, rec.win == 1 and rec.win_req == 1 and rec.win_rsp == 0,
                f"the write must be in the window and the response out of it: {rec}")
    await expect(env, rd(0x16, 5), NONE, "read of the in-window write")
    await expect(env, rsp(5, 0xE), RAW, "it entered: checked")
    await expect(env, rd(0x15, 6), NONE, "read of the older in-window write")
    await expect(env, rsp(6, 0xA ^ 1), RAW if env.wr_track >= 2 else NONE,
                 "checked while in the history")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def filter_change_keeps_newest(dut):
    """A commit that turns raw_win_only on, or moves the window, keeps the history's entries;
    a granted write the new filter leaves out still enters when its address has an entry, so
    a read of that address expects the newest write's data: that data passes, the older data
    is RAW_MISMATCH with the newest write as the expectation. A filtered write to an address
    with no entry still stays out."""
    env = await make_env(dut, "filter_change", 300 + 4 * bench_params()[1])
    depth = env.wr_track
    # raw_win_only switched on by a commit, the window moved off the written address.
    await expect(env, wr(0x0800, 0x1111), NONE, "write A, raw_win_only off: enters")
    await set_cfg(env, raw_win_only=1, win_lo=0x1000, win_hi=0x1FFF)
    await expect(env, wr(0x0800, 0x2222), NONE, "write A outside the new window")
    model_check(env, env.model.order.write_entry == "hit",
                f"write entry {env.model.order.write_entry}, spec: let in by A's entry")
    await expect(env, rd(0x0800, 3), NONE, "read A id 3")
    model_check(env, env.model.order.hit_age == 0,
                f"hit age {env.model.order.hit_age}, spec 0 (the newest write)")
    await expect(env, rsp(3, 0x2222), NONE, "the newest write's data passes")
    await expect(env, rd(0x0800, 4), NONE, "read A id 4")
    await expect(env, rsp(4, 0x1111), RAW, "the overwritten data is stale")
    first = env.model.first
    model_check(env, first.valid and first.exp_data == 0x2222 and first.rdata == 0x1111
                and first.rd_addr == 0x0800 and first.age == 0,
                f"first-fault record {first}, spec: expected 0x2222, returned 0x1111, age 0")
    # An address with no entry: the filter keeps its write out and its read is not checked.
    await expect(env, wr(0x0900, 0x5), NONE, "write B outside the window, no entry")
    model_check(env, env.model.order.write_entry == "left_out",
                f"write entry {env.model.order.write_entry}, spec: left out")
    await expect(env, rd(0x0900, 5), NONE, "read B")
    await expect(env, rsp(5, 0x6), NONE, "no expectation: not checked")
    await expect(env, rd(0x0800, 6), NONE, "read A")
    await expect(env, rsp(6, 0x2222), NONE, "B did not push A's newest entry out")
    # raw_win_only stays on; a commit moves the window away from an address with an entry.
    await set_cfg(env, win_lo=0x0800, win_hi=0x08FF)
    await expect(env, wr(0x0810, 0xA), NONE, "write C inside the window")
    model_check(env, env.model.order.write_entry == "window",
                f"write entry {env.model.order.write_entry}, spec: in the window")
    await set_cfg(env, win_lo=0x1000, win_hi=0x1FFF)
    await expect(env, wr(0x0810, 0xB), NONE, "write C after the window moved away")
    await expect(env, rd(0x0810, 1), NONE, "read C")
    await expect(env, rsp(1, 0xB), NONE, "the newest write's data passes")
    await expect(env, rd(0x0810, 2), NONE, "read C")
    await expect(env, rsp(2, 0xA), RAW, "the older data is stale")
    # The only entry of the address is the oldest one: the write still enters (and pushes
    # that entry out), so its data is expected.
    await set_cfg(env, raw_win_only=0, win_lo=0, win_hi=0xFFFF)
    await expect(env, wr(0x0820, 0xC1), NONE, "write D, raw_win_only off")
    for other in range(depth - 1):
        await expect(env, wr(0x1000 + other, other), NONE, "other write")
    await set_cfg(env, raw_win_only=1, win_lo=0x1000, win_hi=0x1FFF)
    await expect(env, wr(0x0820, 0xC2), NONE, "write D outside the window, entry the oldest")
    model_check(env, env.model.order.write_entry == "hit",
                f"write entry {env.model.order.write_entry}, spec: let in by D's entry")
    await expect(env, rd(0x0820, 7), NONE, "read D")
    await expect(env, rsp(7, 0xC2), NONE, "the newest write's data passes")
    await expect(env, rd(0x0820, 7), NONE, "read D")
    await expect(env, rsp(7, 0xC1), RAW, "the older data is stale")
    # raw_win_only off again: every write enters, as before.
    await set_cfg(env, raw_win_only=0)
    await expect(env, wr(0x0830, 0xE), NONE, "write E, raw_win_only off")
    await expect(env, rd(0x0830, 0), NONE, "read E")
    await expect(env, rsp(0, 0xF), RAW, "checked")
    env.finish()


# ------------------------------------------------------------------------------------------------
# Request-stable and grant-latency checkers
# ------------------------------------------------------------------------------------------------
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def wdata_under_ungranted_read(dut):
    """wdata is not part of a read: it may change while the read waits."""
    env = await make_env(dut, "wdata_read", 100)
    for wait, data in enumerate((1, 2, 0xFFFFFFFF, 0)):
        await expect(env, rd(0x10, 2, gnt=0, wdata=data), NONE, f"read pending {wait + 1}")
    await expect(env, rd(0x10, 2, gnt=1, wdata=3), NONE, "granted, wdata changed again")
    await expect(env, rsp(2, 0), NONE, "response (no expectation)")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def wdata_under_ungranted_write(dut):
    """wdata changing under an ungranted write is REQ_UNSTABLE, also in the grant cycle."""
    env = await make_env(dut, "wdata_write", 100)
    await expect(env, wr(0x10, 1, gnt=0), NONE, "write pending")
    await expect(env, wr(0x10, 2, gnt=0), UNST, "wdata changes under a write")
    await expect(env, wr(0x10, 2, gnt=0), NONE, "the changed write is the new pending one")
    await expect(env, wr(0x10, 3, gnt=1), UNST, "changed in its grant cycle")
    await expect(env, wr(0x10, 4, gnt=1), NONE, "a granted request is not pending")
    await expect(env, wr(0x10, 5, gnt=0), NONE, "write pending")
    await expect(env, wr(0x10, 5 ^ (1 << (DATA_W - 1)), gnt=1), UNST, "top wdata bit")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def request_stable_fields(dut):
    """Any change of req, we, addr or id of a pending request is REQ_UNSTABLE, whether or not
    the changed request is granted."""
    env = await make_env(dut, "req_fields", 300)
    # Address 0x30 and 0x32 are never written: reads there have no expectation.
    cases = [
        ("req dropped", PortCycle(req=0, we=1, addr=0x30, wdata=5, id=1)),
        ("we changed", rd(0x30, 1, wdata=5)),
        ("addr changed", wr(0x31, 5, wid=1)),
        ("addr top bit changed", wr(0x8030, 5, wid=1)),
        ("id changed", wr(0x30, 5, wid=0)),
        ("id top bit changed", wr(0x30, 5, wid=1 ^ (1 << (ID_W - 1)))),
    ]
    for gnt in (1, 0):
        for what, changed in cases:
            changed = PortCycle(**vars(changed))
            changed.gnt = gnt if changed.req else 0
            await expect(env, wr(0x30, 5, gnt=0, wid=1), NONE, "write pending")
            await expect(env, changed, UNST, f"{what}, gnt={gnt}")
            if changed.req and not changed.gnt:
                changed.gnt = 1
                await expect(env, changed, NONE, "the changed request granted unchanged")
            if changed.req and not changed.we:
                # Every write to 0x30 here carries 5: a read there expects 5 or nothing.
                await expect(env, rsp(changed.id, 5), NONE, "response of the changed read")
            await expect(env, PortCycle(gnt=1), NONE, "idle")
    for what, changed in [("read: req dropped", PortCycle(req=0, id=1, addr=0x32)),
                          ("read: addr changed", rd(0x33, 1)),
                          ("read: id changed", rd(0x32, 3)),
                          ("read: we changed", wr(0x32, 0, wid=1))]:
        await expect(env, rd(0x32, 1, gnt=0), NONE, "read pending")
        await expect(env, changed, UNST, what)
        if changed.req and not changed.we:
            await expect(env, rsp(changed.id, 9), NONE, "response of the changed read")
        await expect(env, PortCycle(), NONE, "idle")
    await expect(env, wr(0x10, 1), NONE, "granted write")
    await expect(env, rd(0x99, 7, gnt=0), NONE, "a different request after a grant is new")
    await expect(env, rd(0x99, 7, gnt=1), NONE, "granted")
    await expect(env, rsp(7, 0), NONE, "its response")
    env.finish()


async def wait_then_grant(env, addr, ungranted, limit, what, we=1):
    """A request with `ungranted` cycles before its grant; the fault is where the spec says:
    in the L-th ungranted cycle, and only there."""
    for cycle in range(ungranted):
        expected = TMO if cycle + 1 == limit else NONE
        port = wr(addr, 0x77, gnt=0) if we else rd(addr, 4, gnt=0)
        await expect(env, port, expected, f"{what}: ungranted cycle {cycle + 1} (L={limit})")
    await expect(env, wr(addr, 0x77) if we else rd(addr, 4), NONE, f"{what}: granted")
    if not we:
        await expect(env, rsp(4, 0), NONE, "its response")


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def grant_at_limit_minus_one(dut):
    """A grant after L-1 ungranted cycles raises no GNT_TIMEOUT."""
    env = await make_env(dut, "gnt_l_minus_1", 1000)
    for limit in legal_limits(env, (1, 2, 3, 7, env.max_gnt_lat)):
        await set_cfg(env, gnt_limit=limit)
        await wait_then_grant(env, 0x100, limit - 1, limit, "write, L-1 ungranted")
        await wait_then_grant(env, 0x101, limit - 1, limit, "read, L-1 ungranted", we=0)
        await wait_then_grant(env, 0x103, 0, limit, "granted at once")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def grant_at_limit(dut):
    """A grant after L ungranted cycles or later: one GNT_TIMEOUT, in the L-th ungranted cycle,
    not one per cycle after it however long the request waits."""
    env = await make_env(dut, "gnt_limit", 2000)
    for limit in legal_limits(env, (1, 2, 3, 7, env.max_gnt_lat)):
        await set_cfg(env, gnt_limit=limit)
        await wait_then_grant(env, 0x101, limit, limit, "L ungranted")
        await wait_then_grant(env, 0x102, 3 * limit + 2, limit, "long wait", we=0)
    model_check(env, env.model.counts[GNT_TIMEOUT] == 2 * len(legal_limits(
        env, (1, 2, 3, 7, env.max_gnt_lat))), "one GNT_TIMEOUT per request")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def grant_latency_restarts(dut):
    """The wait count restarts after a grant and in a cycle without req; a request that
    changes while it waits keeps counting (not this checker's business)."""
    env = await make_env(dut, "gnt_restart", 300)
    limit = legal_limits(env, (1, 2, 3))[-1]
    await set_cfg(env, gnt_limit=limit)
    await wait_then_grant(env, 0x104, limit - 1, limit, "first")
    await wait_then_grant(env, 0x105, limit - 1, limit, "back to back")
    await wait_then_grant(env, 0x105, limit, limit, "back to back, to the limit")
    for wait in range(1, limit):
        await expect(env, wr(0x106, 1, gnt=0), NONE, f"wait {wait}")
    await expect(env, PortCycle(req=0, gnt=0), UNST if limit > 1 else NONE, "req dropped")
    await wait_then_grant(env, 0x106, limit, limit, "after the dropped cycle")
    for wait in range(1, max(limit, 2) + 1):
        faults = (UNST if wait == 2 else NONE) | (TMO if wait == limit else NONE)
        await expect(env, wr(0x107 + (wait >= 2), 1, gnt=0), faults,
                     f"wait {wait}, address changed in wait 2")
    await expect(env, wr(0x108, 1, gnt=1), NONE, "granted")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def grant_limit_from_reset(dut):
    """Straight after reset the limit is the reset configuration's (MAX_GNT_LAT); a request
    waiting from the first cycle faults in its MAX_GNT_LAT-th ungranted cycle."""
    env = await make_env(dut, "gnt_reset_limit", 400)
    limit = env.max_gnt_lat
    for _ in range(2):
        await wait_then_grant(env, 0x109, limit + 2, limit, "from the first cycle")
        await env.reset_in_operation(cycles=1)
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def grant_limit_change_while_waiting(dut):
    """A commit of a new grant limit lands while a request waits."""
    env = await make_env(dut, "gnt_limit_change", 800)

    async def run(old, land_at, new, total, fault_at, what):
        await set_cfg(env, gnt_limit=old)
        for cycle in range(total):
            if cycle == land_at:
                commit_cfg(env, gnt_limit=new)
            expected = TMO if cycle in fault_at else NONE
            await expect(env, wr(0x200, 9, gnt=0), expected,
                         f"{what}: ungranted cycle {cycle + 1}")
        await expect(env, wr(0x200, 9), NONE, f"{what}: granted")

    # Cycle index k is the (k+1)-th ungranted cycle, W = k + 1 there; a commit in index k
    # lands at its end, so index k+1 is the first under the new limit.
    cases = [(10, 5, 4, 20, (), "new L below W"),
             (10, 4, 5, 20, (), "new L equal to W of the landing cycle"),
             (10, 4, 6, 20, (5,), "new L = W + 1: faults in the first cycle under it"),
             (10, 0, 3, 12, (2,), "lowered early"),
             (4, 1, 8, 12, (7,), "raised before the old limit"),
             (6, 3, 6, 12, (5,), "same limit committed"),
             (3, 0, 1, 8, (), "lowered to 1 in the first ungranted cycle"),
             (2, 0, 1, 6, (), "lowered to 1 with W = 1"),
             (1, 3, 5, 8, (0,), "L=1 faults at once, raised above W later: once per request"),
             (3, 2, 6, 9, (2,), "faulted in the landing cycle, raised: once per request"),
             (1, 2, 1, 5, (0,), "L=1, the same limit committed")]
    ran = 0
    for old, land_at, new, total, fault_at, what in cases:
        if max(old, new) <= env.max_gnt_lat:
            await run(old, land_at, new, total, fault_at, what)
            ran += 1
    model_check(env, ran > 0, "no case ran")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def grant_wait_past_lowered_limit(dut):
    """A wait that passed a lowered limit without a fault stays quiet however long it lasts:
    W stops counting at MAX_GNT_LAT + 1, so it never comes round to the limit again. The
    wait runs four times MAX_GNT_LAT + 2 cycles, past any wrap of a count of that range."""
    env = await make_env(dut, "gnt_lowered_long", 600 + 8 * bench_params()[2])
    top = env.max_gnt_lat
    land_at = top // 2
    new = max(1, land_at)
    total = land_at + 4 * (top + 2)
    for cycle in range(total):
        if cycle == land_at:
            commit_cfg(env, gnt_limit=new)
        expected = TMO if cycle + 1 == top and cycle <= land_at else NONE
        await expect(env, wr(0x210, 3, gnt=0), expected, f"ungranted cycle {cycle + 1}")
    await expect(env, wr(0x210, 3), NONE, "granted")
    await wait_then_grant(env, 0x211, new + 1, new, "the lowered limit applies to a new wait")
    env.finish()


# ------------------------------------------------------------------------------------------------
# Enables, status, saturation, reset
# ------------------------------------------------------------------------------------------------
async def provoke(env, bit, expected_when_on):
    """Raise fault `bit` once in a cycle where nothing else faults; return after it. With the
    bit disabled the fault vector of that cycle is NONE."""
    slots = env.outstanding
    faults = expected_when_on
    if bit == REQ_UNSTABLE:
        await expect(env, wr(0x10, 1, gnt=0), NONE, "pending")
        await expect(env, wr(0x10, 2, gnt=1), faults, "changed")
        raw = env.model.raw
    elif bit == ORPHAN_RSP:
        await expect(env, rsp(3, 0), faults, "orphan")
        raw = env.model.raw
    elif bit == ID_REUSE:
        await expect(env, rd(0x11, 4), NONE, "read id 4")
        await expect(env, rd(0x11, 4), faults | full_if(env, 1), "reuse")
        raw = env.model.raw
        await expect(env, rsp(4, 0), NONE, "retire")
    elif bit == GNT_TIMEOUT:
        for wait in range(1, env.cfg.gnt_limit):
            await expect(env, wr(0x12, 1, gnt=0), NONE, f"ungranted {wait}")
        await expect(env, wr(0x12, 1, gnt=0), faults, "L-th ungranted cycle")
        raw = env.model.raw
        await expect(env, wr(0x12, 1, gnt=1), NONE, "granted")
    elif bit == RAW_MISMATCH:
        await expect(env, wr(0x13, 0x55), NONE, "write")
        await expect(env, rd(0x13, 5), NONE, "read")
        await expect(env, rsp(5, 0x56), faults, "mismatch")
        raw = env.model.raw
    else:
        base = NUM_IDS - slots  # ids base .. 7, so that a free id exists where it can
        for rid in range(slots):
            await expect(env, rd(0x14, base + rid), NONE, f"fill {base + rid}")
        if base:
            await expect(env, rd(0x14, 0), faults, "overflow, free id")
            raw = env.model.raw
            await expect(env, rsp(0, 0), ORPH, "not tracked")
        else:
            await expect(env, rd(0x14, 0), faults | REUSE, "overflow with reuse")
            raw = env.model.raw
        for rid in range(slots):
            await expect(env, rsp(base + rid, 0), NONE, f"drain {base + rid}")
    return raw


async def enable_off(dut, bit):
    """One enable off: the fault is raised (raw) but not reported, its sticky bit, counter
    and the first-fault record do not move; the checker keeps tracking, so enabling it
    later causes no false fault and its state is current."""
    env = await make_env(dut, f"enable_off_{FAULT_NAMES[bit].lower()}", 400)
    on = 1 << bit
    if bit == GNT_TIMEOUT:
        await set_cfg(env, gnt_limit=legal_limits(env, (1, 3))[-1])
    await set_cfg(env, fault_en=FAULT_ALL & ~on)
    raw = await provoke(env, bit, NONE)
    model_check(env, raw >> bit & 1, "the disabled fault must still be raised (raw)")
    first = env.model.first
    model_check(env, not env.model.sticky & on and env.model.counts[bit] == 0
                and not (first.valid and first.fault & on),
                "a disabled fault changed the status")
    # Enable in the middle of tracked state.
    if bit == ORPHAN_RSP:
        await expect(env, rd(0x10, 3), NONE, "read id 3 while disabled")
        commit_cfg(env, fault_en=FAULT_ALL)
        await expect(env, rsp(3, 2), NONE, "landing cycle: response, tracked")
        await expect(env, rsp(3, 2), ORPH, "enabled: second response is an orphan")
    elif bit == RAW_MISMATCH:
        await expect(env, wr(0x13, 0x55), NONE, "write")
        await expect(env, rd(0x13, 6), NONE, "read while disabled")
        await set_cfg(env, fault_en=FAULT_ALL)
        await expect(env, rsp(6, 0x57), RAW, "enabled: expectation stored while disabled")
    elif bit == GNT_TIMEOUT:
        for wait in range(1, env.cfg.gnt_limit + 1):
            await expect(env, wr(0x12, 1, gnt=0), NONE, f"ungranted {wait}, disabled")
        commit_cfg(env, fault_en=FAULT_ALL)
        for wait in range(3):
            await expect(env, wr(0x12, 1, gnt=0), NONE, "enabled past the limit: nothing")
        await expect(env, wr(0x12, 1, gnt=1), NONE, "granted")
        await provoke(env, bit, TMO)
    elif bit == REQ_UNSTABLE:
        await expect(env, wr(0x10, 1, gnt=0), NONE, "pending while disabled")
        commit_cfg(env, fault_en=FAULT_ALL)
        await expect(env, wr(0x10, 1, gnt=0), NONE, "landing cycle, unchanged")
        await expect(env, wr(0x10, 2, gnt=0), UNST, "enabled, changed")
        await expect(env, wr(0x10, 2, gnt=1), NONE, "granted")
    else:
        await set_cfg(env, fault_en=FAULT_ALL)
        await provoke(env, bit, on)
    model_check(env, env.model.sticky & on and env.model.counts[bit] == 1,
                "enabled fault not counted")
    env.finish()


def _enable_off_case(bit):
    async def case(dut):
        await enable_off(dut, bit)
    case.__name__ = case.__qualname__ = f"enable_off_{FAULT_NAMES[bit].lower()}"
    case.__doc__ = f"{FAULT_NAMES[bit]} disabled: raised, not reported; tracking continues."
    return cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")(case)


for _bit in range(NUM_FAULTS):
    globals()[f"enable_off_{FAULT_NAMES[_bit].lower()}"] = _enable_off_case(_bit)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def enables_all_off_and_fault_pin(dut):
    """All enables off: no fault at all; fault_o follows the enables of set sticky bits."""
    env = await make_env(dut, "enables_pin", 300)
    await set_cfg(env, fault_en=0)
    await expect(env, rsp(1, 0), NONE, "orphan, all disabled")
    await expect(env, rd(0x14, 1), NONE, "read")
    await expect(env, rd(0x14, 1), NONE, "reuse, all disabled")
    await env.idle(2)
    model_check(env, not env.model.sticky and not any(env.model.counts)
                and not env.model.first.valid, "disabled faults changed the status")
    await set_cfg(env, fault_en=FAULT_ALL)
    await expect(env, rsp(1, 0), NONE, "retire")
    await expect(env, rsp(1, 0), ORPH, "orphan: sticky set")
    await env.idle(1)
    model_check(env, env.model.fault_pin, "fault pin must be high")
    commit_cfg(env, fault_en=FAULT_ALL & ~ORPH)
    await env.idle(3)
    model_check(env, not env.model.fault_pin and env.model.sticky & ORPH,
                "fault pin must drop with the enable, the sticky bit must stay")
    await set_cfg(env, fault_en=FAULT_ALL)
    await env.idle(2)
    model_check(env, env.model.fault_pin, "fault pin must rise with the enable")
    await env.cycle(sticky_clr=ORPH)
    await env.idle(2)
    model_check(env, not env.model.fault_pin, "fault pin must drop with the sticky bit")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def sticky_w1c_same_cycle_fault(dut):
    """W1C of a sticky bit: a fault of that bit in the same cycle sets it again; other bits
    are cleared independently."""
    env = await make_env(dut, "sticky_w1c", 200)
    await expect(env, rsp(2, 0), ORPH, "orphan")
    await expect(env, rd(0x10, 1), NONE, "read")
    await expect(env, rd(0x10, 1), REUSE | full_if(env, 1), "reuse")
    await expect(env, rsp(1, 0), NONE, "retire")
    await expect(env, rsp(5, 0), ORPH, "orphan with W1C of its own bit", sticky_clr=ORPH)
    model_check(env, env.model.sticky & ORPH, "a same-cycle fault must keep the sticky bit")
    await env.cycle(sticky_clr=REUSE | OVF)
    model_check(env, env.model.sticky == ORPH, "W1C of REUSE must clear only REUSE")
    await expect(env, rsp(5, 0), ORPH, "orphan with W1C of another bit", sticky_clr=REUSE)
    await env.cycle(sticky_clr=ORPH)
    model_check(env, env.model.sticky == 0, "W1C clears")
    await expect(env, rsp(6, 0), ORPH, "orphan with W1C of every bit", sticky_clr=FAULT_ALL)
    await env.cycle(sticky_clr=FAULT_ALL)
    await env.idle(2)
    model_check(env, env.model.counts[ORPHAN_RSP] == 4, "W1C does not touch counters")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def sticky_clear_same_cycle_fault(dut):
    """CLEAR in the same cycle as a new fault: the fault's sticky bit stays set, its counter
    restarts at 1, the other counters and bits are cleared, and the fault's cycle is the new
    first-fault record."""
    env = await make_env(dut, "sticky_clear", 200)
    await expect(env, rd(0x4321, 7), NONE, "read")
    await expect(env, rd(0x4321, 7), REUSE | full_if(env, 1), "reuse")
    await expect(env, rsp(2, 0), ORPH, "orphan")
    await expect(env, rsp(3, 0, id=5, addr=0x1234), ORPH, "orphan with CLEAR", clear=True)
    first = env.model.first
    model_check(env, (first.valid, first.fault, first.rsp_id, first.req_id, first.addr,
                      env.model.counts[ORPHAN_RSP], env.model.counts[ID_REUSE],
                      env.model.sticky) == (1, ORPH, 3, 5, 0x1234, 1, 0, ORPH),
                f"CLEAR with a fault {first} {env.model.counts}")
    await expect(env, rsp(3, 0), ORPH, "orphan")
    await expect(env, with_rsp(rd(0x30, 7), 6, 0), REUSE | ORPH | full_if(env, 1),
                 "two faults in one cycle with CLEAR and W1C", clear=True, sticky_clr=REUSE)
    await expect(env, rsp(7, 0), NONE, "retire")
    await env.cycle(clear=True)
    model_check(env, not env.model.sticky and not any(env.model.counts)
                and not env.model.first.valid, "CLEAR must clear sticky, counters, record")
    await env.idle(2)
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def first_fault_record(dut):
    """The first-fault record holds vector, timestamp, request id, response id and address of
    the first faulting cycle since reset or CLEAR; later faults do not change it; a disabled
    fault does not set it; it survives a wrap of the 64-bit time."""
    env = await make_env(dut, "first_fault", 200, ts=TIME_MASK - 8)
    await env.idle(2)
    await set_cfg(env, fault_en=FAULT_ALL & ~ORPH)
    await expect(env, rsp(4, 0, addr=0x1111, id=1), NONE, "disabled orphan")
    model_check(env, not env.model.first.valid, "a disabled fault must not set the record")
    await set_cfg(env, fault_en=FAULT_ALL)
    ts_first = env.ts
    await expect(env, with_rsp(rd(0xABCD, 6, gnt=1), 2, 0), ORPH, "first fault")
    first = env.model.first
    model_check(env, (first.valid, first.fault, first.rsp_id, first.req_id, first.addr,
                      first.ts) == (1, ORPH, 2, 6, 0xABCD, ts_first),
                f"first-fault record {first}")
    await expect(env, rd(0x10, 6), REUSE | full_if(env, 1), "second fault")
    await env.idle(6)  # the timestamp wraps around here
    await expect(env, rsp(5, 0), ORPH, "later fault")
    model_check(env, env.model.first == first, "the record must not change")
    await env.cycle(clear=True)
    await env.idle(1)
    ts_second = env.ts
    await expect(env, with_rsp(rd(0x2222, 6), 3, 0), REUSE | ORPH | full_if(env, 1),
                 "first fault after CLEAR, two kinds")
    first = env.model.first
    model_check(env, (first.fault, first.rsp_id, first.req_id, first.addr, first.ts) ==
                (REUSE | ORPH | full_if(env, 1), 3, 6, 0x2222, ts_second),
                f"record after CLEAR {first}")
    await env.idle(2)
    env.finish()



def first_check(env, what, **want):
    """The model's first-fault record must hold the fields the specification gives (`want`),
    and every field that depends on a clear flag must be 0; the scoreboard compares the
    design with the model from the next cycle on."""
    first = env.model.first
    bad = {name: (getattr(first, name), value) for name, value in want.items()
           if getattr(first, name) != value}
    if not first.rsp_valid:
        bad.update({name: (getattr(first, name), 0) for name in ("rsp_hit", "rdata")
                    if getattr(first, name)})
    if not first.rsp_hit:
        bad.update({name: (getattr(first, name), 0) for name in ("rsp_exp", "rd_addr")
                    if getattr(first, name)})
    if not first.rsp_exp:
        bad.update({name: (getattr(first, name), 0) for name in ("exp_data", "age")
                    if getattr(first, name)})
    model_check(env, not bad, f"{what}: first-fault record {first}: (model, spec) {bad}")


async def fill_history(env, entries):
    """Grant the writes `entries` [(addr, data)], oldest first, so that the last one is the
    newest (age 0) of the history."""
    for addr, data in entries:
        await expect(env, wr(addr, data), NONE, f"write {addr:#x}={data:#x}")


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def first_fault_raw_ages(dut):
    """The stale read's first-fault record at every age 0 .. WR_TRACK-1 of the newest
    matching write, with older matching writes behind it: the read's address and id, the
    newest match's data as expected, the data returned (an older match's, or other), the
    age of the newest match, and the request channel's own fields of that cycle."""
    depth = bench_params()[1]
    env = await make_env(dut, "first_fault_raw_ages", 400 + 6 * depth * depth,
                         ts=0x1234_5678_9ABC_0000)
    target = 0x0440
    for age in range(depth):
        # The target address at ages age, age+2, age+4 ..., other addresses in between.
        entries = []
        for pos in reversed(range(depth)):
            if pos >= age and (pos - age) % 2 == 0:
                entries.append((target, 0xA000_0000 | pos << 8 | age))
            else:
                entries.append((0x0500 + pos, 0xB000_0000 | pos))
        await fill_history(env, entries)
        newest = 0xA000_0000 | age << 8 | age
        older = [data for addr, data in entries if addr == target and data != newest]
        returned = older[-1] if older else newest ^ 0x0001_0000
        rid = (age + 1) % NUM_IDS
        await expect(env, rd(target, rid), NONE, f"read of the target, newest match at {age}")
        model_check(env, env.model.order.hit_age == age,
                    f"hit age {env.model.order.hit_age}, spec {age}")
        await env.cycle(clear=True)
        ts_fault = env.ts
        # The request channel is idle (req low) with other fields: they are recorded as tapped.
        port = PortCycle(req=0, addr=0x7A5A, id=(rid + 3) % NUM_IDS, wdata=0x1111_2222,
                         rvalid=1, rsp_id=rid, rdata=returned)
        await expect(env, port, RAW, f"stale data at age {age}")
        first_check(env, f"age {age}", valid=1, fault=RAW, ts=ts_fault, req_id=port.id,
                    addr=port.addr, rsp_id=rid, rsp_valid=1, rsp_hit=1, rsp_exp=1,
                    rd_addr=target, rdata=returned, exp_data=newest, age=age)
        # A later mismatch does not replace it.
        await expect(env, rd(target, rid), NONE, "read again")
        await expect(env, rsp(rid, newest ^ 4), RAW, "a second mismatch")
        first_check(env, f"age {age}, kept", age=age, exp_data=newest, ts=ts_fault)
    await env.idle(2)
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def first_fault_orphan(dut):
    """An orphan response's first-fault record: rsp_hit 0, so no read address, expectation
    or age, but the response's data and id, and the request channel's fields (a granted
    write in the same cycle)."""
    env = await make_env(dut, "first_fault_orphan", 200, ts=(1 << 40) - 3)
    await fill_history(env, [(0x20, 0x5555)])
    await expect(env, rd(0x20, 2), NONE, "read id 2 (tracked, expectation)")
    ts_fault = env.ts
    await expect(env, with_rsp(wr(0x321, 0xFEED, wid=6), 5, 0xDEAD_BEEF), ORPH,
                 "orphan id 5 with a granted write")
    first_check(env, "orphan", valid=1, fault=ORPH, ts=ts_fault, req_id=6, addr=0x321,
                rsp_id=5, rsp_valid=1, rsp_hit=0, rsp_exp=0, rd_addr=0,
                rdata=0xDEAD_BEEF, exp_data=0, age=0)
    await expect(env, rsp(2, 0x5555), NONE, "the tracked read answers")
    # After CLEAR: a response in its own read's grant cycle is an orphan too (no hit).
    await env.cycle(clear=True)
    ts_fault = env.ts
    await expect(env, with_rsp(rd(0x20, 3), 3, 0x5555), ORPH, "response in its grant cycle")
    first_check(env, "orphan in the grant cycle", valid=1, fault=ORPH, ts=ts_fault, req_id=3,
                addr=0x20, rsp_id=3, rsp_valid=1, rsp_hit=0, rdata=0x5555)
    await expect(env, rsp(3, 0x5555), NONE, "its response, checked")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def first_fault_both_channels(dut):
    """A request fault and a response fault in one cycle: the record keeps both channels.
    Also a request fault alone (rsp_valid 0: response fields 0 whatever rdata holds), with
    a response to a tracked read without expectation (rsp_exp 0) and with a matching one
    (rsp_exp 1, no RAW_MISMATCH but the entry's fields)."""
    env = await make_env(dut, "first_fault_both", 400, ts=0xFFFF_FFFF_0000_0000)
    # A CLEAR in the fault cycle itself makes that cycle the first (whatever came before,
    # such as the GNT_TIMEOUT of a pending request in the minimum build, where L = 1).
    wait = first_wait(env)
    # ID_REUSE (request) and RAW_MISMATCH (response) in one cycle.
    await fill_history(env, [(0x31, 0x3100), (0x30, 0x3000)])
    await expect(env, rd(0x30, 1), NONE, "read A id 1 (age 0)")
    await expect(env, rd(0x31, 2), full_if(env, 1), "read B id 2")
    if env.outstanding >= 2:
        ts_fault = env.ts
        await expect(env, with_rsp(rd(0x77, 2), 1, 0x3001), REUSE | RAW | full_if(env, 1),
                     "id 2 reused while id 1 answers with stale data", clear=True)
        first_check(env, "reuse and mismatch", valid=1, fault=REUSE | RAW | full_if(env, 1),
                    ts=ts_fault, req_id=2, addr=0x77, rsp_id=1, rsp_valid=1, rsp_hit=1,
                    rsp_exp=1, rd_addr=0x30, rdata=0x3001, exp_data=0x3000, age=0)
        await expect(env, rsp(2, 0), NONE, "id 2 now has no expectation")
    else:
        # One entry: id 2 was not tracked, so no reuse can meet a tracked response.
        await expect(env, rsp(1, 0x3000), NONE, "id 1 matches")
        await expect(env, rsp(2, 0x3100), ORPH, "id 2 was not tracked")
    # REQ_UNSTABLE alone, rvalid low with junk response fields.
    await expect(env, wr(0x40, 0x1, gnt=0, wid=3), wait, "write pending")
    ts_fault = env.ts
    await expect(env, PortCycle(req=0, addr=0x41, id=4, rsp_id=6, rdata=0x6666_6666), UNST,
                 "request withdrawn, rvalid low", clear=True)
    first_check(env, "request fault alone", valid=1, fault=UNST, ts=ts_fault, req_id=4,
                addr=0x41, rsp_id=6, rsp_valid=0, rsp_hit=0, rdata=0)
    # REQ_UNSTABLE with a response to a tracked read that has no expectation.
    await expect(env, rd(0x99, 5), NONE, "read of a never-written address")
    await expect(env, wr(0x42, 0x2, gnt=0, wid=0), wait, "write pending")
    ts_fault = env.ts
    await expect(env, with_rsp(wr(0x43, 0x2, gnt=1, wid=0), 5, 0x9999), UNST,
                 "changed write granted, unchecked response", clear=True)
    first_check(env, "unchecked response", valid=1, fault=UNST, ts=ts_fault, req_id=0,
                addr=0x43, rsp_id=5, rsp_valid=1, rsp_hit=1, rsp_exp=0, rd_addr=0x99,
                rdata=0x9999)
    # REQ_UNSTABLE with a matching response: the entry's fields, no mismatch.
    await expect(env, rd(0x43, 6), NONE, "read of the write just granted (age 0)")
    await expect(env, rd(0x44, 7, gnt=0), wait, "read pending")
    ts_fault = env.ts
    await expect(env, with_rsp(rd(0x45, 7, gnt=0), 6, 0x2), UNST,
                 "changed read, matching response", clear=True)
    first_check(env, "matching response", valid=1, fault=UNST, ts=ts_fault, req_id=7,
                addr=0x45, rsp_id=6, rsp_valid=1, rsp_hit=1, rsp_exp=1, rd_addr=0x43,
                rdata=0x2, exp_data=0x2, age=0)
    await expect(env, PortCycle(), UNST, "withdrawn")
    await env.idle(2)
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def first_fault_after_reuse(dut):
    """A read that reuses an outstanding id overwrites the whole entry: the stale response's
    record names the newer read's address, expectation and age, not the older read's."""
    env = await make_env(dut, "first_fault_reuse", 200, ts=0x8000_0000_0000_0000)
    two = env.wr_track >= 2
    await fill_history(env, [(0x70, 0x7000), (0x71, 0x7100)] if two else [(0x71, 0x7100)])
    await expect(env, rd(0x71, 4), NONE, "read B id 4 (age 0)")
    if two:
        await expect(env, rd(0x70, 4), REUSE | full_if(env, 1), "id 4 reused by read A (age 1)")
        addr, data, age = 0x70, 0x7000, 1
    else:
        await expect(env, wr(0x72, 0x7200), NONE, "write C")
        await expect(env, rd(0x72, 4), REUSE | full_if(env, 1), "id 4 reused by read C")
        addr, data, age = 0x72, 0x7200, 0
    ts_fault = env.ts
    await expect(env, rsp(4, 0x7100), RAW, "the older read's data returned", clear=True)
    first_check(env, "after reuse", valid=1, fault=RAW, ts=ts_fault, rsp_id=4, rsp_valid=1,
                rsp_hit=1, rsp_exp=1, rd_addr=addr, rdata=0x7100, exp_data=data, age=age)
    await expect(env, rsp(4, data), ORPH, "one entry per id: retired")
    await env.idle(2)
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def first_fault_clear_in_fault_cycle(dut):
    """CLEAR in the cycle of a RAW_MISMATCH: the record of an earlier fault is replaced by
    this cycle's, every field from this cycle (the older record's response fields do not
    survive)."""
    env = await make_env(dut, "first_fault_clear", 200, ts=0x0000_0001_FFFF_FFFE)
    age = 1 if env.wr_track >= 2 else 0
    await fill_history(env, [(0x60, 0x6000), (0x61, 0x6100)][:age + 1])
    await expect(env, rd(0x60, 1), NONE, f"read A id 1 (age {age})")
    ts_old = env.ts
    await expect(env, with_rsp(wr(0x62, 0x6200, wid=3), 4, 0xAAAA), ORPH, "older fault")
    first_check(env, "older fault", ts=ts_old, rsp_hit=0, rdata=0xAAAA, addr=0x62)
    ts_fault = env.ts
    await expect(env, PortCycle(req=1, gnt=0, we=0, addr=0x63, id=2, rvalid=1, rsp_id=1,
                                rdata=0x6100), RAW | first_wait(env), "mismatch with CLEAR",
                 clear=True)
    first_check(env, "CLEAR in the fault cycle", valid=1, ts=ts_fault, req_id=2, addr=0x63,
                rsp_id=1, rsp_valid=1, rsp_hit=1, rsp_exp=1, rd_addr=0x60, rdata=0x6100,
                exp_data=0x6000, age=age)
    await expect(env, rd(0x63, 2), NONE, "the pending read granted")
    await expect(env, rsp(2, 0), NONE, "its response")
    await env.cycle(clear=True)
    model_check(env, env.model.first == type(env.model.first)(),
                "CLEAR without a fault empties the record")
    await env.idle(2)
    env.finish()

async def alternate(env, ports, cycles):
    """Drive the ports in turn for `cycles` cycles without comparing each (the design runs
    with Python only driving); the model steps the same cycles; the next cycle() compares."""
    dut = env.dut
    recs = [env.make_record(port) for port in ports]
    words = [pack_tap(rec) for rec in recs]
    dut.clear_i.value = 0
    dut.sticky_clr_i.value = 0
    dut.ts_i.value = env.ts
    for index in range(cycles):
        dut.tap_i.value = words[index % len(words)]
        await RisingEdge(dut.clk_i)
        env.model.step(recs[index % len(recs)], env.cfg, env.ts)
        env.ts = (env.ts + 1) & TIME_MASK
    env.cycle_count += cycles
    if env.cycle_count > env.cycle_budget:
        raise AssertionError(f"[{env.name}] watchdog: cycle budget exhausted")


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def counter_saturation(dut):
    """The ORPHAN_RSP, ID_REUSE, OUTSTANDING_OVF and RAW_MISMATCH counters saturate at 0xFFFF
    and stay there; CLEAR restarts them."""
    env = await make_env(dut, "saturation", 4 * SATURATE + 400)
    # ORPHAN_RSP and ID_REUSE every cycle: an orphan response and the same read id granted.
    await env.hold(rd(0x40, 3, rvalid=1, rsp_id=5), SATURATE)
    await env.idle(2)
    model_check(env, env.model.counts[ORPHAN_RSP] == EVT_MAX
                and env.model.counts[ID_REUSE] == EVT_MAX, f"counters {env.model.counts}")
    await env.cycle(rsp(3, 0), clear=True)
    await env.idle(1)
    # A full table and a read reusing id 0 every cycle: OUTSTANDING_OVF.
    for rid in range(env.outstanding):
        await env.cycle(rd(0x41, rid))
    await env.hold(rd(0x41, 0), SATURATE)
    await env.idle(2)
    model_check(env, env.model.counts[OUTSTANDING_OVF] == EVT_MAX, f"{env.model.counts}")
    # The same id granted and answered every cycle with wrong data: RAW_MISMATCH.
    await env.reset_in_operation()
    await env.cycle(wr(0x42, 0x0F0F))
    await env.hold(with_rsp(rd(0x42, 2), 2, 0xF0F0), SATURATE)
    await env.idle(2)
    model_check(env, env.model.counts[RAW_MISMATCH] == EVT_MAX, f"{env.model.counts}")
    await env.cycle(rsp(2, 0x0F0F), clear=True)
    await env.idle(1)
    model_check(env, env.model.counts[RAW_MISMATCH] == 0, f"{env.model.counts}")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def counter_saturation_unstable_timeout(dut):
    """The REQ_UNSTABLE and GNT_TIMEOUT counters saturate at 0xFFFF: with L = 1 a request
    that waits one cycle and is then dropped raises both, every other cycle."""
    env = await make_env(dut, "saturation_alt", 2 * SATURATE + 200)
    await set_cfg(env, gnt_limit=1)
    await expect(env, wr(0x43, 1, gnt=0), TMO, "first timeout")
    await expect(env, PortCycle(), UNST, "first drop")
    await alternate(env, [wr(0x43, 1, gnt=0), PortCycle()], 2 * SATURATE)
    await env.idle(2)
    model_check(env, env.model.counts[GNT_TIMEOUT] == EVT_MAX
                and env.model.counts[REQ_UNSTABLE] == EVT_MAX, f"{env.model.counts}")
    await expect(env, wr(0x43, 1, gnt=0), TMO, "saturated: still reported")
    await expect(env, PortCycle(), UNST, "saturated: still reported")
    await env.cycle(clear=True)
    await expect(env, wr(0x43, 1, gnt=0), TMO, "counts from 0 again")
    await env.idle(2)
    model_check(env, env.model.counts[GNT_TIMEOUT] == 1, f"{env.model.counts}")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def reset_with_reads_outstanding(dut):
    """Reset in operation clears table, history and status: responses of reads from before it
    are ORPHAN_RSP; a request pending across the reset is not checked against its old fields;
    the wait count restarts."""
    env = await make_env(dut, "reset", 300)
    reads = min(env.outstanding, 2)
    await expect(env, wr(0x50, 0x5), NONE, "write")
    for rid in range(reads):
        await expect(env, rd(0x50, rid), NONE, f"read id {rid}")
    await expect(env, rsp(6, 0), ORPH, "orphan: sticky, counter, first record")
    await expect(env, wr(0x51, 0x6, gnt=0), first_wait(env), "write pending")
    await env.reset_in_operation(cycles=3)
    await expect(env, wr(0x52, 0x7, gnt=0), first_wait(env), "changed after reset: not checked")
    await expect(env, wr(0x52, 0x7, gnt=1), NONE, "granted")
    await expect(env, rsp(0, 0x5), ORPH, "response of a read from before the reset")
    await expect(env, rd(0x50, 2), NONE, "read of the written address")
    await expect(env, rsp(2, 0x9), NONE, "history cleared: not checked")
    for rid in range(1, reads):
        await expect(env, rsp(rid, 0x5), ORPH, "another pre-reset response")
    await expect(env, rd(0x52, 3), NONE, "read of the post-reset write")
    await expect(env, rsp(3, 0x8), RAW, "checked")
    # Reset while a request waits one cycle short of the limit: the wait count restarts.
    limit = legal_limits(env, (4, env.max_gnt_lat))[0]
    await set_cfg(env, gnt_limit=limit)
    for wait in range(1, limit):
        await expect(env, wr(0x53, 1, gnt=0), NONE, f"wait {wait}")
    await env.reset_in_operation(cycles=1)
    if limit != env.max_gnt_lat:
        commit_cfg(env, gnt_limit=limit)  # lands at the end of the first cycle after reset
    for wait in range(1, limit + 2):
        await expect(env, wr(0x53, 1, gnt=0), TMO if wait == limit else NONE,
                     f"wait {wait} after reset")
    await expect(env, wr(0x53, 1), NONE, "granted")
    env.finish()


# ------------------------------------------------------------------------------------------------
# Random traffic
# ------------------------------------------------------------------------------------------------
def random_cfg_change(rng, env):
    cfg = env.cfg.copy()
    roll = rng.random()
    if roll < 0.35:
        cfg.fault_en = FAULT_ALL if rng.random() < 0.5 else rng.getrandbits(NUM_FAULTS)
    elif roll < 0.6:
        cfg.raw_win_only = rng.getrandbits(1)
    elif roll < 0.8:
        lo = rng.choice([0x0000, 0x0010, 0x0012, 0x0020, rng.getrandbits(16)])
        hi = rng.choice([0xFFFF, 0x0011, 0x0013, 0x001F, lo, rng.getrandbits(16)])
        cfg.win_lo, cfg.win_hi = lo, hi
    else:
        top = env.max_gnt_lat
        cfg.gnt_limit = min(top, rng.choice([1, 2, 3, 4, 8, 16, top, rng.randint(1, top)]))
    env.commit(cfg)


async def random_run(dut, seed, cycles, inject_every=120, legal_only=False, pair_share=0.3):
    """Random traffic on a fixed seed. Every cycle the scoreboard compares the design with
    the model; the agent's own reading of each injection must agree with the model."""
    rng = random.Random(seed)
    # The upper half of the time is set so that every bit of ts_i reaches the record.
    env = await make_env(dut, f"random_seed{seed}", cycles + 200,
                         ts=(0x5A5A_5A5A << 32) | rng.getrandbits(28))
    env.cover = True
    agent = PortAgent(rng, outstanding=env.outstanding, wr_track=env.wr_track)
    reset_at = set() if legal_only else {rng.randint(cycles // 4, 3 * cycles // 4)
                                         for _ in range(2)}
    bit_of = {"unstable": REQ_UNSTABLE, "orphan": ORPHAN_RSP, "reuse": ID_REUSE,
              "timeout": GNT_TIMEOUT, "stale": RAW_MISMATCH, "overflow": OUTSTANDING_OVF}
    wanted = Counter()
    raised_raw = Counter()
    for cycle in range(cycles):
        if cycle in reset_at:
            await env.reset_in_operation(cycles=rng.randint(1, 3), delay_ns=rng.randint(1, 8))
            agent.on_reset()
        clear = False
        sticky_clr = 0
        if not legal_only:
            if rng.random() < 1.0 / inject_every:
                if rng.random() < pair_share:
                    kind, pair = rng.choice(REQ_KINDS), rng.choice(RSP_KINDS)
                    agent.inject(kind, pair)
                    wanted.update((kind, pair))
                else:
                    kind = rng.choice(KINDS)
                    agent.inject(kind)
                    wanted[kind] += 1
            if rng.random() < 0.01:
                random_cfg_change(rng, env)
            clear = rng.random() < 0.003
            if rng.random() < 0.02:
                sticky_clr = rng.getrandbits(NUM_FAULTS)
        port = agent.next_cycle(env.cfg.gnt_limit, env.cfg)
        await env.cycle(port, clear=clear, sticky_clr=sticky_clr)
        raw = env.model.raw
        for kind, bit in bit_of.items():
            if raw >> bit & 1:
                raised_raw[kind] += 1
        for kind in agent.expected_now:
            if not raw >> bit_of[kind] & 1:
                raise AssertionError(f"[{env.name}] cycle {env.cycle_count - 1}: the agent "
                                     f"injected {kind}, the model raised "
                                     f"{fault_names(raw)}")
        if legal_only and raw:
            raise AssertionError(f"legal traffic raised {fault_names(raw)} at cycle {cycle}")
    injected = Counter(kind for _, kind in agent.injected)
    env.log.info(f"seed {seed}: {cycles} cycles, injected {dict(injected)}, "
                 f"raw faults {dict(raised_raw)}, enabled faults {env.raised}")
    for kind in wanted:
        if not raised_raw[kind]:
            raise AssertionError(f"{kind} injected {wanted[kind]} times, never raised")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def random_legal_traffic(dut):
    """Legal random traffic raises no fault (the agent and the model agree on legality)."""
    await random_run(dut, seed=11, cycles=4000, legal_only=True)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def random_faults_seed1(dut):
    await random_run(dut, seed=1, cycles=9000)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def random_faults_seed2(dut):
    await random_run(dut, seed=2, cycles=8000, inject_every=40, pair_share=0.6)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def random_faults_seed3(dut):
    await random_run(dut, seed=3, cycles=6000, inject_every=300)


# Windows of the filter-change run: around, below and above its addresses, one address,
# empty, and the full range.
FILTER_WINDOWS = ((0x1000, 0x1FFF), (0x0800, 0x0FFF), (0x0800, 0x0801), (0x0802, 0x1000),
                  (0x1001, 0x1001), (0x1000, 0x0FFF), (0x0000, 0xFFFF))
FILTER_ADDRS = [0x0800, 0x0801, 0x0802, 0x0803, 0x1000, 0x1001, 0x1FFF, 0x2000]
# A history of one to three entries: fewer addresses, so that reads still hit it.
FILTER_ADDRS_FEW = [0x0800, 0x0801, 0x1000, 0x1001]


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def random_filter_changes(dut):
    """Legal random traffic on a few addresses inside and outside the windows, commits that
    flip raw_win_only and move the window between any two cycles, and stale answers now and
    then. Compared with the model every cycle; a response with the newest granted write's data
    at the read's grant is never RAW_MISMATCH, whatever the order of writes, reads and
    commits, and no other fault is raised."""
    cycles = 2500
    rng = random.Random(29)
    env = await make_env(dut, "random_filter", cycles + 50)
    env.cover = True
    agent = PortAgent(rng, outstanding=env.outstanding, wr_track=env.wr_track,
                      addr_set=FILTER_ADDRS if env.wr_track >= 4 else FILTER_ADDRS_FEW,
                      p_write=0.5)
    entries = Counter()
    # How the newest history entry of each address came in, the same for each tracked read
    # with an expectation (by id), and the checked answers with the newest data by that way.
    entered_by = {}
    read_entry = {}
    fresh_by = Counter()
    flagged = 0
    for _ in range(cycles):
        if rng.random() < 1.0 / 60:
            agent.inject("stale")
        if rng.random() < 0.06:
            cfg = env.cfg.copy()
            if rng.random() < 0.5:
                cfg.raw_win_only ^= 1
            cfg.win_lo, cfg.win_hi = rng.choice(FILTER_WINDOWS)
            env.commit(cfg)
        port = agent.next_cycle(env.cfg.gnt_limit, env.cfg)
        # The agent answered a read that has an expectation by its own reading of the filter
        # with other data than the newest granted write's at the read's grant.
        stale_now = "stale" in agent.expected_now
        await env.cycle(port)
        rec = env.tap.last
        order = env.model.order
        raw = env.model.raw
        where = f"[{env.name}] cycle {env.cycle_count - 1}"
        if raw & ~RAW:
            raise AssertionError(f"{where}: legal traffic raised {fault_names(raw)}")
        if raw & RAW and not stale_now:
            raise AssertionError(f"{where}: a response with the newest granted write's data "
                                 "raised RAW_MISMATCH")
        if stale_now and not raw & RAW:
            raise AssertionError(f"{where}: a stale answer to a read with an expectation "
                                 "raised nothing")
        if stale_now:
            flagged += 1
        elif order.retired is not None and order.checked:
            fresh_by[read_entry.get(rec.rsp_id)] += 1
        if order.hit_age is not None and order.hit_age >= 0:
            read_entry[rec.id] = entered_by.get(rec.addr)
        if order.write_entry is not None:
            entries[order.write_entry] += 1
            if order.write_entry != "left_out":
                entered_by[rec.addr] = order.write_entry
    env.log.info(f"filter changes: writes {dict(entries)}, stale answers flagged {flagged}, "
                 f"checked answers with the newest data by how its write entered "
                 f"{dict(fresh_by)}")
    if not (flagged and fresh_by["hit"] and entries["left_out"]):
        raise AssertionError(f"[{env.name}] the run missed a case: writes {dict(entries)}, "
                             f"flagged {flagged}, checked fresh answers {dict(fresh_by)}")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def coverage_goals(dut):
    """Runs last: every cover point of the plan was hit by the random runs of this build."""
    coverage_db.report_coverage(dut._log.info, bins=True)
    missing = cover_goals()
    if missing:
        raise AssertionError(f"cover points not hit: {missing}")
