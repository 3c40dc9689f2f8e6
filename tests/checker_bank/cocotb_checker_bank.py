"""Checker-bank unit tests: every corner case of the checker specification, each enable, the
window-scoped history, status clearing and saturation, reset in operation, and random traffic
with injected faults, all compared with the reference model every cycle."""

import os
import random
import sys
from collections import Counter

_HERE = os.path.dirname(os.path.abspath(__file__))
for _path in (_HERE, os.path.dirname(_HERE)):
    if _path not in sys.path:
        sys.path.insert(0, _path)

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles  # noqa: E402

from bank_env import BankEnv, cover_goals, fault_names  # noqa: E402
from port_agent import KINDS, PortAgent  # noqa: E402
from sp_model.config import Config  # noqa: E402
from sp_model.defs import (DATA_W, FAULT_ALL, GNT_TIMEOUT, ID_REUSE, ID_W,  # noqa: E402
                           MAX_GNT_LAT, ORPHAN_RSP, OUTSTANDING_OVF, RAW_MISMATCH,
                           REQ_UNSTABLE, TS_MASK, PortCycle)
from cocotb_coverage.coverage import coverage_db  # noqa: E402

UNST = 1 << REQ_UNSTABLE
ORPH = 1 << ORPHAN_RSP
REUSE = 1 << ID_REUSE
TMO = 1 << GNT_TIMEOUT
RAW = 1 << RAW_MISMATCH
OVF = 1 << OUTSTANDING_OVF
NONE = 0
TIMEOUT_MS = 50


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


# ------------------------------------------------------------------------------------------------
# Outstanding-read table: reuse, orphans, overflow
# ------------------------------------------------------------------------------------------------
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def reuse_response_cycle_and_after(dut):
    """An id reused in its response's cycle or the cycle after is legal; while outstanding it
    is ID_REUSE and the new read's expectation replaces the old one."""
    env = await make_env(dut, "reuse", 200)
    await expect(env, wr(0x10, 0x1111), NONE, "write A")
    await expect(env, wr(0x11, 0x2222), NONE, "write B")
    await expect(env, rd(0x10, 1), NONE, "read A id 1")
    await expect(env, with_rsp(rd(0x10, 1), 1, 0x1111), NONE, "reuse id 1 in its response cycle")
    await expect(env, rsp(1, 0x1111), NONE, "response of the reused read checked, matches")
    await expect(env, rd(0x10, 1), NONE, "reuse id 1 the cycle after its response")
    await expect(env, rsp(1, 0x1112), RAW, "that read is tracked and checked")
    await env.idle(1)
    # Reuse in the response cycle, where the response itself is a mismatch.
    await expect(env, rd(0x10, 4), NONE, "read A id 4")
    await expect(env, with_rsp(rd(0x11, 4), 4, 0x9999), RAW,
                 "response compared with the old read's expectation, id freed first")
    await expect(env, rsp(4, 0x2222), NONE, "new read of B checked against B")
    # Reuse while outstanding.
    await expect(env, rd(0x10, 2), NONE, "read A id 2")
    await expect(env, rd(0x11, 2), REUSE, "id 2 reused while outstanding")
    await expect(env, rsp(2, 0x2222), NONE, "expectation replaced by the new read's (B)")
    await expect(env, rsp(2, 0x2222), ORPH, "one entry only: second response is an orphan")
    # Reuse while another id retires in the same cycle is still a reuse.
    await expect(env, rd(0x10, 3), NONE, "read A id 3")
    await expect(env, rd(0x10, 5), NONE, "read A id 5")
    await expect(env, with_rsp(rd(0x11, 3), 5, 0x1111), REUSE, "id 3 reused, id 5 retires")
    await expect(env, rsp(3, 0x2222), NONE, "id 3 now expects B")
    # Reuse to an address without a history hit clears the expectation.
    await expect(env, rd(0x10, 6), NONE, "read A id 6")
    await expect(env, rd(0x77, 6), REUSE, "reuse with a history miss")
    await expect(env, rsp(6, 0xDEAD), NONE, "no expectation any more: not checked")
    await env.idle(2)
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def response_in_grant_cycle(dut):
    """A response in its own read's grant cycle is ORPHAN_RSP; the read becomes outstanding
    and its later response is checked normally."""
    env = await make_env(dut, "rsp_in_grant", 200)
    await expect(env, wr(0x20, 0xAAAA5555), NONE, "write")
    await expect(env, with_rsp(rd(0x20, 3), 3, 0xAAAA5555), ORPH, "response in grant cycle")
    await expect(env, rsp(3, 0xAAAA5555), NONE, "later response checked, matches")
    await expect(env, with_rsp(rd(0x20, 3), 3, 0x0), ORPH, "again, with other data")
    await expect(env, rsp(3, 0xAAAA5554), RAW, "later response checked, mismatch")
    await expect(env, rsp(3, 0xAAAA5555), ORPH, "retired: orphan")
    await expect(env, rsp(7, 0), ORPH, "never granted id")
    await expect(env, PortCycle(rvalid=0, rsp_id=7, rdata=1), NONE, "rvalid low: nothing")
    await expect(env, PortCycle(req=0, gnt=1, id=7), NONE, "gnt without req: nothing")
    await expect(env, PortCycle(req=1, gnt=0, id=7), NONE, "ungranted read: not outstanding")
    await expect(env, PortCycle(req=1, gnt=0, id=7, rvalid=1, rsp_id=7), ORPH,
                 "a waiting read is not outstanding")
    await expect(env, PortCycle(req=1, gnt=1, id=7), NONE, "granted")
    await expect(env, rsp(7, 0x1), NONE, "its response (no expectation)")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def overflow(dut):
    """OUTSTANDING_OVF: a read granted while OUTSTANDING reads stay outstanding."""
    env = await make_env(dut, "overflow", 400)
    slots = env.outstanding
    num_ids = 1 << ID_W
    await expect(env, wr(0x30, 0x30303030), NONE, "write")
    for rid in range(slots):
        await expect(env, rd(0x30, rid), NONE, f"fill id {rid}")
    await expect(env, rd(0x31, 0), REUSE | OVF, "reuse with a full table")
    await expect(env, with_rsp(rd(0x31, 0), 1, 0x30303030), REUSE,
                 "reuse while another retires: the table does not stay full")
    await expect(env, rd(0x30, 1), NONE, "id 1 was freed the cycle before")
    await expect(env, with_rsp(rd(0x30, 1), 1, 0x30303030), NONE,
                 "full table, the id retires in this cycle")
    if slots < num_ids:
        await expect(env, rd(0x30, slots), OVF, "new id, table full: not tracked")
        await expect(env, rsp(slots, 0x0), ORPH, "the untracked read's response")
        await expect(env, with_rsp(rd(0x30, slots), 2, 0x30303030), NONE,
                     "new id while another retires: takes the freed entry")
        await expect(env, rsp(slots, 0x30303031), RAW, "tracked and checked")
    for rid in range(slots):
        await env.cycle(rsp(rid, 0x30303030))
    await expect(env, rsp(0, 0), ORPH, "table empty")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def faults_in_one_cycle(dut):
    """Several checkers fault in the same cycle; each is reported, counted and recorded."""
    env = await make_env(dut, "together", 300)
    slots = env.outstanding
    num_ids = 1 << ID_W
    commit_cfg(env, gnt_limit=2)
    await env.idle(1)
    await expect(env, wr(0x60, 0x6), NONE, "write")
    await expect(env, rd(0x60, 0, gnt=0), NONE, "read pending")
    await expect(env, with_rsp(rd(0x61, 0, gnt=0), 1, 0), UNST | TMO | ORPH,
                 "changed, L-th ungranted cycle, orphan response")
    await expect(env, rd(0x61, 0), NONE, "granted")
    for rid in range(1, slots):
        await expect(env, rd(0x60, rid), NONE, f"fill {rid}")
    await expect(env, rd(0x62, 1, gnt=0), NONE, "read pending, id outstanding")
    extra = PortCycle(rvalid=1, rsp_id=slots, rdata=0) if slots < num_ids else PortCycle()
    await expect(env, with_rsp(rd(0x63, 1), extra.rsp_id, 0) if extra.rvalid else rd(0x63, 1),
                 UNST | REUSE | OVF | (ORPH if extra.rvalid else NONE),
                 "changed, reuse with a full table (and an orphan)")
    await expect(env, wr(0x64, 0x1, gnt=0), NONE, "write pending")
    await expect(env, with_rsp(wr(0x65, 0x1), 2, 0x7), UNST | RAW,
                 "changed write, mismatching response")
    await expect(env, wr(0x65, 0x1, gnt=0), NONE, "write pending")
    await expect(env, with_rsp(wr(0x65, 0x1, gnt=0), 3, 0x5), TMO | RAW,
                 "L-th ungranted cycle, mismatching response")
    await expect(env, wr(0x65, 0x1), NONE, "granted")
    env.finish()


# ------------------------------------------------------------------------------------------------
# Write history and the ordering check
# ------------------------------------------------------------------------------------------------
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def newest_write_wins(dut):
    """Several matching writes in the history: the newest one's data is expected."""
    env = await make_env(dut, "newest", 200)
    await expect(env, wr(0x40, 1), NONE, "A=1")
    await expect(env, wr(0x41, 7), NONE, "B=7")
    await expect(env, wr(0x40, 2), NONE, "A=2")
    await expect(env, wr(0x40, 3), NONE, "A=3")
    await expect(env, wr(0x42, 8), NONE, "C=8")
    await expect(env, rd(0x40, 0), NONE, "read A")
    await expect(env, rd(0x40, 1), NONE, "read A")
    await expect(env, rd(0x40, 2), NONE, "read A")
    await expect(env, rd(0x41, 3), NONE, "read B")
    await expect(env, rsp(1, 2), RAW, "older A data")
    await expect(env, rsp(0, 3), NONE, "newest A data")
    await expect(env, rsp(2, 1), RAW, "oldest A data")
    await expect(env, rsp(3, 7), NONE, "B")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def history_ages_and_push_out(dut):
    """A hit at every age 0 .. WR_TRACK-1 is checked; a write pushed out of the history gives
    no expectation (no check)."""
    env = await make_env(dut, "history", 2000)
    depth = env.wr_track
    for age in range(depth + 2):
        data = 0x5000 + age
        await expect(env, wr(0x50, data), NONE, "target write")
        for other in range(age):
            await expect(env, wr(0x60 + other, other), NONE, "other write")
        in_history = age < depth
        await expect(env, rd(0x50, 1), NONE, f"read at age {age}")
        if env.model.order.hit_age != (age if in_history else -1):
            raise AssertionError(f"MODEL hit age {env.model.order.hit_age}, spec {age}")
        await expect(env, rsp(1, data ^ 0x80), RAW if in_history else NONE,
                     f"wrong data at age {age} ({'in' if in_history else 'out of'} history)")
        await expect(env, rd(0x50, 2), NONE, "read again")
        await expect(env, rsp(2, data), NONE, "right data")
    # Writes to the same address also age the history.
    await expect(env, wr(0x51, 0x1), NONE, "A=1")
    for _ in range(depth):
        await expect(env, wr(0x52, 0x2), NONE, "B=2")
    await expect(env, rd(0x51, 3), NONE, "read A, pushed out by B writes")
    await expect(env, rsp(3, 0x7), NONE, "not checked")
    await expect(env, rd(0x52, 3), NONE, "read B")
    await expect(env, rsp(3, 0x7), RAW, "B is checked")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def write_after_read(dut):
    """A write to the read's address granted after the read and before its response does not
    change the expectation: old data passes, new data is RAW_MISMATCH."""
    env = await make_env(dut, "write_after_read", 200)
    await expect(env, wr(0x70, 0x01), NONE, "A=old")
    await expect(env, rd(0x70, 5), NONE, "read A")
    await expect(env, wr(0x70, 0x02), NONE, "A=new, after the read's grant")
    await expect(env, rsp(5, 0x01), NONE, "old data passes")
    await expect(env, rd(0x70, 5), NONE, "read A (expects new)")
    await expect(env, wr(0x70, 0x03), NONE, "A=newer")
    await expect(env, rsp(5, 0x03), RAW, "data of the later write is a mismatch")
    await expect(env, rd(0x70, 6), NONE, "read A (expects 3)")
    await expect(env, with_rsp(wr(0x70, 0x04), 6, 0x03), NONE,
                 "write granted in the response cycle: expectation unchanged")
    await expect(env, rd(0x70, 6), NONE, "read A")
    await expect(env, with_rsp(wr(0x70, 0x05), 6, 0x05), RAW,
                 "response carries the same-cycle write's data: mismatch")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def read_cycle_after_write(dut):
    """A read granted the cycle after its write sees that write."""
    env = await make_env(dut, "read_after_write", 200)
    await expect(env, wr(0x80, 0x1234), NONE, "write")
    await expect(env, rd(0x80, 0), NONE, "read the next cycle")
    await expect(env, rsp(0, 0x1234), NONE, "checked, matches")
    await expect(env, wr(0x80, 0x5678), NONE, "write")
    await expect(env, rd(0x80, 0), NONE, "read the next cycle")
    await expect(env, rsp(0, 0x1234), RAW, "checked: the previous value is stale")
    await expect(env, wr(0x81, 0x1), NONE, "write")
    await expect(env, rd(0x81, 1, rvalid=0), NONE, "read")
    await expect(env, rsp(1, 0xFFFFFFFF), RAW, "checked")
    # The write after a gap of idle cycles is still there.
    await expect(env, wr(0x82, 0xCAFE), NONE, "write")
    await env.idle(20)
    await expect(env, rd(0x82, 2), NONE, "read")
    await expect(env, rsp(2, 0xCAFF), RAW, "checked")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def window_scoped_history(dut):
    """With raw_win_only only in-window writes enter the history; the read side is not
    filtered; the window of the write's own E cycle decides."""
    env = await make_env(dut, "window", 600)
    depth = env.wr_track
    # raw_win_only off: out-of-window writes are tracked.
    commit_cfg(env, win_lo=0x10, win_hi=0x1F, raw_win_only=0)
    await env.idle(1)
    await expect(env, wr(0x05, 0x1), NONE, "out-of-window write, raw_win_only off")
    await expect(env, rd(0x05, 0), NONE, "read")
    await expect(env, rsp(0, 0x2), RAW, "checked")
    commit_cfg(env, raw_win_only=1)
    await env.idle(1)
    await expect(env, wr(0x06, 0x1), NONE, "out-of-window write, raw_win_only on")
    await expect(env, rd(0x06, 0), NONE, "read")
    await expect(env, rsp(0, 0x2), NONE, "not in the history: not checked")
    await expect(env, rd(0x05, 0), NONE, "read of the earlier tracked write")
    await expect(env, rsp(0, 0x2), RAW, "entries from before the switch stay")
    await expect(env, wr(0x10, 0xA), NONE, "window edge low")
    await expect(env, wr(0x1F, 0xB), NONE, "window edge high")
    for step in range(depth + 1):
        await expect(env, wr(0x20 + step, step), NONE, "out-of-window write")
    await expect(env, rd(0x10, 1), NONE, "read low edge")
    await expect(env, rsp(1, 0xB), RAW, "still in the history, checked")
    await expect(env, rd(0x1F, 1), NONE, "read high edge")
    await expect(env, rsp(1, 0xB), NONE, "checked, matches")
    # The window at the write's grant decides; a later window change does not.
    await expect(env, wr(0x18, 0xC), NONE, "in-window write")
    commit_cfg(env, win_lo=0x30, win_hi=0x3F)
    await expect(env, wr(0x35, 0xD), NONE, "landing cycle: old window, 0x35 out")
    await expect(env, wr(0x36, 0xE), NONE, "new window, 0x36 in")
    await expect(env, rd(0x18, 2), NONE, "read of a now out-of-window address")
    await expect(env, rsp(2, 0x0), RAW, "history lookup is not filtered")
    await expect(env, rd(0x35, 2), NONE, "read")
    await expect(env, rsp(2, 0x0), NONE, "was out at its grant: not checked")
    await expect(env, rd(0x36, 2), NONE, "read")
    await expect(env, rsp(2, 0x0), RAW, "was in at its grant: checked")
    # Empty window: nothing enters.
    commit_cfg(env, win_lo=0x40, win_hi=0x3F)
    await env.idle(1)
    await expect(env, wr(0x40, 0x1), NONE, "empty window")
    await expect(env, rd(0x40, 3), NONE, "read")
    await expect(env, rsp(3, 0x2), NONE, "not checked")
    env.finish()


# ------------------------------------------------------------------------------------------------
# Request-stable and grant-latency checkers
# ------------------------------------------------------------------------------------------------
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def request_stable(dut):
    """wdata may change under an ungranted read, not under an ungranted write; any change of
    req, we, addr or id of a pending request is REQ_UNSTABLE."""
    env = await make_env(dut, "req_stable", 300)
    await expect(env, rd(0x10, 2, gnt=0, wdata=1), NONE, "read pending")
    await expect(env, rd(0x10, 2, gnt=0, wdata=2), NONE, "wdata changes under a read")
    await expect(env, rd(0x10, 2, gnt=1, wdata=3), NONE, "granted, wdata changed again")
    await expect(env, wr(0x10, 1, gnt=0), NONE, "write pending")
    await expect(env, wr(0x10, 2, gnt=0), UNST, "wdata changes under a write")
    await expect(env, wr(0x10, 2, gnt=0), NONE, "the changed write is the new pending one")
    await expect(env, wr(0x10, 3, gnt=1), UNST, "changed in its grant cycle")
    await expect(env, wr(0x10, 3, gnt=1), NONE, "a granted request is not pending")
    # Each field of a pending write, changed in a cycle where it is granted (the check does
    # not depend on that cycle's grant).
    cases = [
        ("req dropped", PortCycle(req=0, we=1, addr=0x10, wdata=5, id=1)),
        ("we changed", rd(0x10, 1, wdata=5)),
        ("addr changed", wr(0x11, 5, wid=1)),
        ("addr top bit changed", wr(0x8010, 5, wid=1)),
        ("id changed", wr(0x10, 5, wid=5)),
        ("wdata top bit changed", wr(0x10, 5 | 1 << (DATA_W - 1), wid=1)),
    ]
    for what, changed in cases:
        await expect(env, wr(0x10, 5, gnt=0, wid=1), NONE, "write pending")
        await expect(env, changed, UNST, what)
        if changed.req and not changed.we:
            right = env.model.order.table.get(changed.id) or 0
            await expect(env, rsp(changed.id, right), NONE, "response of the changed read")
        await expect(env, PortCycle(gnt=1), NONE, "idle")
    # Each field of a pending read (address 0x30 is never written: no expectations).
    for what, changed in [("read: req dropped", PortCycle(req=0, id=1, addr=0x30)),
                          ("read: addr changed", rd(0x32, 1)),
                          ("read: id changed", rd(0x30, 3)),
                          ("read: we changed", wr(0x30, 0, wid=1))]:
        await expect(env, rd(0x30, 1, gnt=0), NONE, "read pending")
        await expect(env, changed, UNST, what)
        if changed.req and not changed.we:
            await expect(env, rsp(changed.id, 9), NONE, "response of the changed read")
        await expect(env, PortCycle(), NONE, "idle")
    # A granted request followed by a different one is legal.
    await expect(env, wr(0x10, 1), NONE, "granted write")
    await expect(env, rd(0x99, 7, gnt=0), NONE, "new request")
    await expect(env, rd(0x99, 7, gnt=1), NONE, "granted")
    await expect(env, rsp(7, 0), NONE, "its response")
    env.finish()


async def wait_then_grant(env, addr, ungranted, limit, what, we=1):
    """A request with `ungranted` cycles before its grant; the fault is where the spec says."""
    for cycle in range(ungranted):
        expected = TMO if cycle + 1 == limit else NONE
        port = wr(addr, 0x77, gnt=0) if we else rd(addr, 4, gnt=0)
        await expect(env, port, expected, f"{what}: ungranted cycle {cycle + 1} (L={limit})")
    await expect(env, wr(addr, 0x77) if we else rd(addr, 4), NONE, f"{what}: granted")
    if not we:
        await expect(env, rsp(4, 0), NONE, "its response")


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def grant_latency(dut):
    """Grant after L-1 ungranted cycles: no fault; after L: one fault at the L-th ungranted
    cycle, and no more however long the request waits."""
    env = await make_env(dut, "gnt_lat", 3000)
    for limit in (1, 2, 3, 7, MAX_GNT_LAT):
        commit_cfg(env, gnt_limit=limit)
        await env.idle(1)
        await wait_then_grant(env, 0x100, limit - 1, limit, "L-1 ungranted")
        await wait_then_grant(env, 0x101, limit, limit, "L ungranted")
        await wait_then_grant(env, 0x102, 3 * limit + 2, limit, "long wait", we=0)
        await wait_then_grant(env, 0x103, 0, limit, "granted at once")
    # Back-to-back requests: the count restarts after a grant.
    commit_cfg(env, gnt_limit=3)
    await env.idle(1)
    await wait_then_grant(env, 0x104, 2, 3, "first")
    await wait_then_grant(env, 0x105, 2, 3, "back to back")
    # A cycle without req restarts the count (that cycle is REQ_UNSTABLE).
    await expect(env, wr(0x106, 1, gnt=0), NONE, "wait 1")
    await expect(env, wr(0x106, 1, gnt=0), NONE, "wait 2")
    await expect(env, PortCycle(req=0, gnt=0), UNST, "req dropped")
    await expect(env, wr(0x106, 1, gnt=0), NONE, "wait 1 again")
    await expect(env, wr(0x106, 1, gnt=0), NONE, "wait 2")
    await expect(env, wr(0x106, 1, gnt=0), TMO, "wait 3")
    await expect(env, wr(0x106, 1, gnt=1), NONE, "granted")
    # A request that changes while it waits keeps counting (not this checker's business).
    await expect(env, wr(0x107, 1, gnt=0), NONE, "wait 1")
    await expect(env, wr(0x108, 1, gnt=0), UNST, "wait 2, changed")
    await expect(env, wr(0x108, 1, gnt=0), TMO, "wait 3")
    await expect(env, wr(0x108, 1, gnt=1), NONE, "granted")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def grant_limit_change_while_waiting(dut):
    """A commit of a new grant limit lands while a request waits (cfg_next_i carries it)."""
    env = await make_env(dut, "gnt_limit_change", 800)

    async def run(old, land_at, new, total, fault_at, what):
        commit_cfg(env, gnt_limit=old)
        await env.idle(1)
        for cycle in range(total):
            if cycle == land_at:
                commit_cfg(env, gnt_limit=new)
            expected = TMO if cycle in fault_at else NONE
            await expect(env, wr(0x200, 9, gnt=0), expected,
                         f"{what}: ungranted cycle {cycle + 1}")
        await expect(env, wr(0x200, 9), NONE, f"{what}: granted")

    # Cycle index k is the (k+1)-th ungranted cycle, W = k + 1 there.
    await run(10, 5, 4, 20, (), "new L below W")
    await run(10, 4, 5, 20, (), "new L equal to W of the landing cycle")
    await run(10, 4, 6, 20, (5,), "new L = W + 1: faults in the first cycle under it")
    await run(10, 0, 3, 12, (2,), "lowered early")
    await run(4, 1, 8, 12, (7,), "raised before the old limit")
    await run(6, 3, 6, 12, (5,), "same limit committed")
    await run(3, 0, 1, 8, (), "lowered to 1 in the first ungranted cycle")
    await run(2, 0, 1, 6, (), "lowered to 1 with W = 1")
    await run(1, 3, 5, 8, (0,), "L=1 faults at once, raised above W later: once per request")
    await run(3, 2, 6, 9, (2,), "faulted in the landing cycle, raised: once per request")
    env.finish()


# ------------------------------------------------------------------------------------------------
# Enables, status, saturation, reset
# ------------------------------------------------------------------------------------------------
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def enables_off(dut):
    """Each enable off: the fault is not reported, sticky and counter do not move, tracking
    continues (enabling later causes no false fault)."""
    env = await make_env(dut, "enables", 1500)
    slots = env.outstanding

    async def disabled(bit):
        cfg = commit_cfg(env, fault_en=FAULT_ALL & ~(1 << bit))
        await env.idle(1)
        return cfg

    async def check_raw(bit, what):
        if not env.model.raw >> bit & 1:
            raise AssertionError(f"MODEL: {what} not raised (raw {env.model.raw:#x})")

    # REQ_UNSTABLE
    await disabled(REQ_UNSTABLE)
    await expect(env, wr(0x10, 1, gnt=0), NONE, "pending")
    await expect(env, wr(0x10, 2, gnt=0), NONE, "changed, disabled")
    await check_raw(REQ_UNSTABLE, "REQ_UNSTABLE")
    commit_cfg(env, fault_en=FAULT_ALL)
    await expect(env, wr(0x10, 2, gnt=0), NONE, "landing cycle, unchanged")
    await expect(env, wr(0x10, 2, gnt=1), NONE, "granted, unchanged")
    # ORPHAN_RSP, and the table keeps tracking
    await disabled(ORPHAN_RSP)
    await expect(env, rsp(3, 0), NONE, "orphan, disabled")
    await check_raw(ORPHAN_RSP, "ORPHAN_RSP")
    await expect(env, rd(0x10, 3), NONE, "read id 3")
    commit_cfg(env, fault_en=FAULT_ALL)
    await expect(env, rsp(3, 2), NONE, "landing cycle: response, tracked")
    await expect(env, rsp(3, 2), ORPH, "enabled: second response is an orphan")
    # ID_REUSE
    await disabled(ID_REUSE)
    await expect(env, rd(0x10, 4), NONE, "read id 4")
    await expect(env, rd(0x11, 4), NONE, "reuse, disabled")
    await check_raw(ID_REUSE, "ID_REUSE")
    commit_cfg(env, fault_en=FAULT_ALL)
    await expect(env, rsp(4, 0), NONE, "response (entry overwritten, no expectation)")
    await expect(env, rsp(4, 0), ORPH, "one entry only")
    # GNT_TIMEOUT
    commit_cfg(env, gnt_limit=3, fault_en=FAULT_ALL & ~TMO)
    await env.idle(1)
    for cycle in range(3):
        await expect(env, wr(0x12, 1, gnt=0), NONE, f"ungranted {cycle + 1}, disabled")
    await check_raw(GNT_TIMEOUT, "GNT_TIMEOUT")
    commit_cfg(env, fault_en=FAULT_ALL)
    for cycle in range(4):
        await expect(env, wr(0x12, 1, gnt=0), NONE, "enabled after the limit: nothing")
    await expect(env, wr(0x12, 1, gnt=1), NONE, "granted")
    commit_cfg(env, gnt_limit=MAX_GNT_LAT)
    await env.idle(1)
    # RAW_MISMATCH: the expectation is stored while disabled
    await disabled(RAW_MISMATCH)
    await expect(env, wr(0x13, 0x55), NONE, "write")
    await expect(env, rd(0x13, 5), NONE, "read")
    await expect(env, rd(0x13, 6), NONE, "read")
    await expect(env, rsp(5, 0x56), NONE, "mismatch, disabled")
    await check_raw(RAW_MISMATCH, "RAW_MISMATCH")
    commit_cfg(env, fault_en=FAULT_ALL)
    await env.idle(1)
    await expect(env, rsp(6, 0x57), RAW, "enabled: expectation stored while disabled")
    # OUTSTANDING_OVF
    await disabled(OUTSTANDING_OVF)
    for rid in range(slots):
        await expect(env, rd(0x14, rid), NONE, f"fill {rid}")
    await expect(env, rd(0x14, 0), REUSE, "overflow disabled, reuse still reported")
    await check_raw(OUTSTANDING_OVF, "OUTSTANDING_OVF")
    for rid in range(slots):
        await expect(env, rsp(rid, 0), NONE, f"drain {rid}")
    # All off: nothing at all, fault_pin stays low after a clear
    commit_cfg(env, fault_en=0)
    await env.idle(1)
    await env.cycle(clear=True)
    await expect(env, rsp(1, 0), NONE, "orphan, all disabled")
    await expect(env, rd(0x14, 1), NONE, "read")
    await expect(env, rd(0x14, 1), NONE, "reuse, all disabled")
    await env.idle(2)
    if env.model.sticky or any(env.model.counts) or env.model.first.valid:
        raise AssertionError("MODEL: disabled faults changed the status")
    # fault_pin follows the enables of set sticky bits
    commit_cfg(env, fault_en=FAULT_ALL)
    await env.idle(1)
    await expect(env, rsp(1, 0), NONE, "retire")
    await expect(env, rsp(1, 0), ORPH, "orphan: sticky set")
    commit_cfg(env, fault_en=FAULT_ALL & ~ORPH)
    await env.idle(3)
    if env.model.fault_pin or not env.model.sticky & ORPH:
        raise AssertionError("MODEL: fault pin must drop with the enable, sticky must stay")
    commit_cfg(env, fault_en=FAULT_ALL)
    await env.idle(3)
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def sticky_clear_and_first_fault(dut):
    """W1C and CLEAR against a same-cycle fault; the first-fault record."""
    env = await make_env(dut, "sticky", 300, ts=TS_MASK - 5)
    await env.idle(2)
    await expect(env, rsp(2, 0, addr=0xABCD, id=6), ORPH, "first fault")
    first = env.model.first
    if (first.valid, first.fault, first.rsp_id, first.req_id, first.addr) != \
            (1, ORPH, 2, 6, 0xABCD) or first.ts != TS_MASK - 3:
        raise AssertionError(f"MODEL first-fault record {first}")
    await expect(env, rd(0x10, 1), NONE, "read")
    await expect(env, rd(0x10, 1), REUSE, "second fault: first record unchanged")
    await env.idle(1)  # the timestamp wraps around here
    await expect(env, rsp(5, 0), ORPH, "orphan with W1C of its own bit", sticky_clr=ORPH)
    if not env.model.sticky & ORPH:
        raise AssertionError("MODEL: a same-cycle fault must keep the sticky bit")
    await env.cycle(sticky_clr=REUSE)
    await env.cycle(sticky_clr=ORPH | REUSE)
    await env.cycle(rsp(1, 0), sticky_clr=FAULT_ALL)
    await expect(env, rsp(4, 0), ORPH, "orphan")
    await expect(env, rd(0x20, 7), NONE, "read")
    await expect(env, rd(0x21, 7), REUSE, "reuse")
    await env.cycle(sticky_clr=ORPH)
    await env.cycle(clear=True)
    if env.model.sticky or any(env.model.counts) or env.model.first.valid:
        raise AssertionError("MODEL: CLEAR must clear sticky, counters and the record")
    await env.idle(1)
    await expect(env, rd(0x4321, 7), REUSE, "reuse")
    await expect(env, rsp(3, 0, id=5, addr=0x1234), ORPH, "orphan with CLEAR", clear=True)
    first = env.model.first
    if (first.fault, first.rsp_id, first.req_id, first.addr, env.model.counts[ORPHAN_RSP],
            env.model.counts[ID_REUSE], env.model.sticky) != (ORPH, 3, 5, 0x1234, 1, 0, ORPH):
        raise AssertionError(f"MODEL: CLEAR with a fault {first} {env.model.counts}")
    await expect(env, rsp(3, 0), ORPH, "orphan")
    await expect(env, with_rsp(rd(0x30, 7), 6, 0), REUSE | ORPH, "two faults in one cycle",
                 clear=True, sticky_clr=REUSE)
    await expect(env, rsp(7, 0), NONE, "retire")
    await env.idle(3)
    env.finish()


async def hold(env, port, cycles):
    """Hold one port value for many cycles: the design runs alone, the model catches up."""
    dut = env.dut
    rec = env.make_record(port)
    await env.cycle(rec=rec)
    from sp_model.defs import pack_tap
    dut.tap_i.value = pack_tap(rec)
    dut.ts_i.value = env.ts
    dut.clear_i.value = 0
    dut.sticky_clr_i.value = 0
    await ClockCycles(dut.clk_i, cycles)
    for _ in range(cycles):
        env.model.step(rec, env.cfg, env.ts)
    env.cycle_count += cycles
    env.ts = (env.ts + cycles) & TS_MASK


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def counter_saturation(dut):
    """Event counters saturate at 0xFFFF (ORPHAN_RSP, ID_REUSE, OUTSTANDING_OVF and
    RAW_MISMATCH driven every cycle for more than 65536 cycles)."""
    env = await make_env(dut, "saturation", 4 * 70000)
    over = (1 << 16) + 8
    # Orphan every cycle, and the same read id granted every cycle.
    await hold(env, rd(0x40, 3, rvalid=1, rsp_id=5), over)
    await env.idle(2)
    counts = env.model.counts
    if counts[ORPHAN_RSP] != 0xFFFF or counts[ID_REUSE] != 0xFFFF:
        raise AssertionError(f"MODEL counters {counts}")
    await env.cycle(rsp(5, 0))
    await env.cycle(clear=True)
    await env.idle(1)
    # Full table, a read reusing id 0 every cycle: ID_REUSE and OUTSTANDING_OVF.
    await env.reset_in_operation()
    for rid in range(env.outstanding):
        await env.cycle(rd(0x41, rid))
    await hold(env, rd(0x41, 0), over)
    await env.idle(2)
    if env.model.counts[OUTSTANDING_OVF] != 0xFFFF:
        raise AssertionError(f"MODEL counters {env.model.counts}")
    # The same id granted and answered every cycle with wrong data: RAW_MISMATCH.
    await env.reset_in_operation()
    await env.cycle(wr(0x42, 0x0F0F))
    await hold(env, with_rsp(rd(0x42, 2), 2, 0xF0F0), over)
    await env.idle(2)
    if env.model.counts[RAW_MISMATCH] != 0xFFFF:
        raise AssertionError(f"MODEL counters {env.model.counts}")
    await env.cycle(rsp(2, 0x0F0F), clear=True)
    await env.idle(2)
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def reset_in_operation(dut):
    """Reset clears table, history and status; responses of reads from before it are
    ORPHAN_RSP; a request pending across the reset is not checked against its old fields."""
    env = await make_env(dut, "reset", 300)
    await expect(env, wr(0x50, 0x5), NONE, "write")
    await expect(env, rd(0x50, 0), NONE, "read id 0")
    await expect(env, rd(0x50, 1), NONE, "read id 1")
    await expect(env, rsp(6, 0), ORPH, "orphan: sticky, counter, first record")
    await expect(env, wr(0x51, 0x6, gnt=0), NONE, "write pending")
    await env.reset_in_operation(cycles=3)
    await expect(env, wr(0x52, 0x7, gnt=0), NONE, "changed after reset: not checked")
    await expect(env, wr(0x52, 0x7, gnt=1), NONE, "granted")
    await expect(env, rsp(0, 0x5), ORPH, "response of a read from before the reset")
    await expect(env, rd(0x50, 2), NONE, "read of the written address")
    await expect(env, rsp(2, 0x9), NONE, "history cleared: not checked")
    await expect(env, rsp(1, 0x5), ORPH, "second pre-reset response")
    await expect(env, rd(0x52, 3), NONE, "read of the post-reset write")
    await expect(env, rsp(3, 0x8), RAW, "checked")
    # Reset while a request waits: the wait count restarts.
    commit_cfg(env, gnt_limit=4)
    await env.idle(1)
    for cycle in range(3):
        await expect(env, wr(0x53, 1, gnt=0), NONE, f"wait {cycle + 1}")
    await env.reset_in_operation(cycles=1)
    commit_cfg(env, gnt_limit=4)
    await expect(env, wr(0x53, 1, gnt=0), NONE, "wait 1 after reset (landing cycle)")
    for cycle in range(1, 4):
        await expect(env, wr(0x53, 1, gnt=0), TMO if cycle == 3 else NONE,
                     f"wait {cycle + 1} after reset")
    await expect(env, wr(0x53, 1), NONE, "granted")
    env.finish()


# ------------------------------------------------------------------------------------------------
# Random traffic
# ------------------------------------------------------------------------------------------------
def random_cfg_change(rng, env, agent):
    cfg = env.cfg.copy()
    roll = rng.random()
    if roll < 0.35:
        cfg.fault_en = FAULT_ALL if rng.random() < 0.5 else rng.getrandbits(6)
    elif roll < 0.6:
        cfg.raw_win_only = rng.getrandbits(1)
    elif roll < 0.8:
        lo = rng.choice([0x0000, 0x0010, 0x0012, 0x0020, rng.getrandbits(16)])
        hi = rng.choice([0xFFFF, 0x0011, 0x0013, 0x001F, lo, rng.getrandbits(16)])
        cfg.win_lo, cfg.win_hi = lo, hi
    else:
        cfg.gnt_limit = rng.choice([1, 2, 3, 4, 8, 16, MAX_GNT_LAT, rng.randint(1, MAX_GNT_LAT)])
    env.commit(cfg)


async def random_run(dut, seed, cycles, inject_every=120, legal_only=False):
    rng = random.Random(seed)
    env = await make_env(dut, f"random_seed{seed}", cycles + 200, ts=rng.getrandbits(28))
    agent = PortAgent(rng, outstanding=env.outstanding)
    reset_at = set() if legal_only else {rng.randint(cycles // 4, 3 * cycles // 4)
                                         for _ in range(2)}
    wanted = {kind: 0 for kind in KINDS}
    bit_of = {"unstable": REQ_UNSTABLE, "orphan": ORPHAN_RSP, "reuse": ID_REUSE,
              "timeout": GNT_TIMEOUT, "stale": RAW_MISMATCH, "overflow": OUTSTANDING_OVF}
    raised_raw = {kind: 0 for kind in KINDS}
    for cycle in range(cycles):
        if cycle in reset_at:
            await env.reset_in_operation(cycles=rng.randint(1, 3), delay_ns=rng.randint(1, 8))
        clear = False
        sticky_clr = 0
        if not legal_only:
            if rng.random() < 1.0 / inject_every:
                kind = rng.choice(KINDS)
                agent.inject(kind)
                wanted[kind] += 1
            if rng.random() < 0.01:
                random_cfg_change(rng, env, agent)
            clear = rng.random() < 0.003
            if rng.random() < 0.02:
                sticky_clr = rng.getrandbits(6)
        injected_before = len(agent.injected)
        port = agent.next_cycle(env.cfg.gnt_limit)
        await env.cycle(port, clear=clear, sticky_clr=sticky_clr)
        raw = env.model.raw
        for kind, bit in bit_of.items():
            if raw >> bit & 1:
                raised_raw[kind] += 1
        for when, kind in agent.injected[injected_before:]:
            if cycle - 1 not in reset_at and cycle not in reset_at and kind in ("unstable", "orphan") and not raw >> bit_of[kind] & 1:
                raise AssertionError(f"agent injected {kind} at cycle {cycle}, model raw "
                                     f"{fault_names(raw)}")
        if legal_only and raw:
            raise AssertionError(f"legal traffic raised {fault_names(raw)} at cycle {cycle}")
    injected = Counter(kind for _, kind in agent.injected)
    env.log.info(f"seed {seed}: {cycles} cycles, injected {dict(injected)}, "
                 f"raw faults {raised_raw}, enabled faults {env.raised}")
    if not legal_only:
        for kind in KINDS:
            if wanted[kind] and not raised_raw[kind]:
                raise AssertionError(f"{kind} injected {wanted[kind]} times, never raised")
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def random_legal_traffic(dut):
    """Legal random traffic raises no fault (the agent and the model agree on legality)."""
    await random_run(dut, seed=11, cycles=6000, legal_only=True)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def random_faults_seed1(dut):
    await random_run(dut, seed=1, cycles=12000)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def random_faults_seed2(dut):
    await random_run(dut, seed=2, cycles=12000, inject_every=40)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def random_faults_seed3(dut):
    await random_run(dut, seed=3, cycles=12000, inject_every=300)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def coverage_goals(dut):
    """Runs last: every cover point of the plan was hit by this run."""
    coverage_db.report_coverage(dut._log.info, bins=True)
    missing = cover_goals()
    if missing:
        raise AssertionError(f"cover points not hit: {missing}")
