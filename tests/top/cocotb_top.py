"""cocotb tests of survey_probe: register map, slave errors, the whole block in lockstep with
the model, the three targets, the requirements' corner cases, AUTO_ARM, reset, the time base,
and the cases of the TRACE_DEPTH 64 build (one macro)."""

import random

import cocotb
from cocotb_coverage.coverage import CoverPoint, coverage_db

from sp_model import defs
from sp_model.config import Config, StageCfg, cfg_read, mapped_offsets
from sp_model.defs import (CTRL_GNT, CTRL_HANDSHAKE, CTRL_REQ, CTRL_RVALID, CTRL_TRIG_IN,
                           CTRL_WE, CTRL_WIN, RECORD_WORDS, TRACE_DEPTH, PortCycle,
                           unpack_record)
from top_agents import FAULT_KINDS, MonAgent
from top_bench import TRACE_BASE, TopBench, WatchdogError

# ------------------------------------------------------------------------------------ constants
# Reset values straight from the register map (independent of the model).
RESET_IDENT = {
    defs.REG_MAGIC: 0x5350_5242,
    defs.REG_VERSION: 0x0001_0000,
    defs.REG_PARAM_WIDTHS: 16 | (32 << 8) | (3 << 16) | (16 << 24),
    defs.REG_PARAM_COUNTS: 8 | (8 << 8) | (4 << 16) | (4 << 24),
    defs.REG_PARAM_DEPTH: 1024,
    defs.REG_PARAM_GNT: 64 | (1 << 16) | (28 << 24),
    defs.REG_PARAM_TRACE_BASE: 0x1000,
}
# The high-word registers come first: their latches read 0 before any low-word read.
RESET_ZERO = [defs.REG_TIMESTAMP_HI, defs.REG_TRIG_TS_HI, defs.REG_FF_TS_HI,
              defs.REG_SERR_TS_HI, defs.REG_COMMAND, defs.REG_IRQ_ENABLE, defs.REG_IRQ_PENDING,
              defs.REG_TRACE_OLDEST, defs.REG_TRACE_TRIG, defs.REG_TRIG_COUNT,
              defs.REG_TRIG_TS, defs.REG_COMMIT_STATUS, defs.REG_COMMIT_COUNT,
              defs.REG_TIME_LOAD_LO, defs.REG_TIME_LOAD_HI,
              defs.REG_FAULT_STICKY, defs.REG_FF_INFO, defs.REG_FF_TS, defs.REG_FF_ID,
              defs.REG_FF_ADDR, defs.REG_FF_RSP_INFO, defs.REG_FF_RD_ADDR, defs.REG_FF_RDATA,
              defs.REG_FF_EXP_DATA, defs.REG_SERR_INFO, defs.REG_SERR_ADDR, defs.REG_SERR_TS,
              defs.REG_TRIG_TS_HI, defs.REG_FF_TS_HI, defs.REG_SERR_TS_HI] + \
    [defs.REG_FAULT_COUNT0 + k for k in range(6)]


def reset_cfg_words():
    """Configuration region at reset, offset -> value, from the register map."""
    words = {0x00: (0x3F << 8) | (1 << 16), 0x01: 512, 0x02: 64, 0x03: 0, 0x04: 0xFFFF}
    for k in range(4):
        base = 0x10 + 0x10 * k
        for w in range(8):
            words[base + w] = 0
        words[base + 1] = 1
    words[0x10] = 0x3F << 16
    return words


# The register map's unmapped ranges 0x007-0x00F, 0x013-0x01F, 0x02E-0x02F and 0x044-0x0FF
# (both ends of each), and unmapped offsets of the configuration regions and beyond.
UNMAPPED_READS = [0x007, 0x008, 0x00F, 0x013, 0x01F, 0x02E, 0x02F, 0x044, 0x045, 0x07F, 0x080,
                  0x0FF, 0x105, 0x10F, 0x118, 0x14F, 0x150, 0x1FF, 0x205, 0x2FF, 0x300, 0x0FFF,
                  0x2000, 0xFFFF]
# Every read-only register of the map (0x000-0x006, 0x020-0x02A, 0x02D, 0x031-0x03F,
# 0x040-0x043), the active copy and the trace window.
RO_REGISTER_MAP = (list(range(0x000, 0x007)) + list(range(0x020, 0x02B)) + [0x02D]
                   + list(range(0x031, 0x040)) + list(range(0x040, 0x044)))
RO_WRITES = RO_REGISTER_MAP + [defs.REG_CFG_ACTIVE_BASE, defs.REG_CFG_ACTIVE_BASE + 0x17,
                               TRACE_BASE, TRACE_BASE + 0xFFF]

HS_READ = (1 << CTRL_REQ) | (1 << CTRL_GNT) | (1 << CTRL_HANDSHAKE)
HS_MASK = HS_READ | (1 << CTRL_WE)
HS_WRITE = HS_READ | (1 << CTRL_WE)

SERR_NAMES = {1: "RD_UNMAPPED", 2: "RD_TRACE_RUNNING", 3: "RD_TRACE_RANGE", 4: "WR_UNMAPPED",
              5: "WR_READ_ONLY", 6: "WR_STAGED_LOCKED", 7: "WR_BAD_COMMAND"}


@CoverPoint("top.slave_error", xf=lambda cause: cause, bins=list(range(1, 8)))
def cover_slave_error(cause):
    pass


@CoverPoint("top.reject_reason", xf=lambda reason: reason, bins=list(range(1, 7)))
def cover_reject(reason):
    pass


@CoverPoint("top.fault_kind_fired", xf=lambda kind: kind, bins=list(FAULT_KINDS))
def cover_fault_fire(kind):
    pass


def require_coverage(name):
    item = coverage_db[name]
    if item.coverage != item.size:
        missing = [b for b, hits in item.detailed_coverage.items() if not hits]
        raise AssertionError(f"cover point {name}: bins not hit: {missing}")


# ------------------------------------------------------------------------------------ configs
def stage_write_to(addr):
    return StageCfg(ctrl_mask=HS_MASK, ctrl_value=HS_WRITE, addr_mask=0xFFFF, addr_value=addr,
                    repeat_count=1)


def stage_read_id(addr, ident):
    return StageCfg(ctrl_mask=HS_MASK, ctrl_value=HS_READ, addr_mask=0xFFFF, addr_value=addr,
                    id_mask=7, id_value=ident, repeat_count=1)


def stage_always():
    return StageCfg(repeat_count=1)


def stage_never():
    return StageCfg(invert=1, repeat_count=1)


def make_cfg(stages, pre_count=512, capture_mode=0, gnt_limit=64):
    cfg = Config.default()
    for k, stage in enumerate(stages):
        cfg.stages[k] = stage
    cfg.stage_count = len(stages)
    cfg.pre_count = pre_count
    cfg.capture_mode = capture_mode
    cfg.gnt_limit = gnt_limit
    return cfg


def write_port(addr, data=0x1234_5678, ident=0):
    return PortCycle(req=1, we=1, addr=addr, wdata=data, id=ident, gnt=1)


def read_port(addr, ident):
    return PortCycle(req=1, we=0, addr=addr, wdata=0, id=ident, gnt=1)


def response_port(ident, data):
    return PortCycle(rvalid=1, rsp_id=ident, rdata=data)


def idle_port():
    return PortCycle()


async def new_bench(dut, name, seed, budget, auto_arm=1, trace_depth=TRACE_DEPTH):
    bench = TopBench(dut, name, seed, budget, auto_arm=auto_arm, trace_depth=trace_depth)
    await bench.start()
    return bench


async def expect_error(bench, op_or_addr, cause, write_data=None):
    """One bad access: error response for a read, the cause in the log (count + 1)."""
    info_before = await bench.read_value(defs.REG_SERR_INFO)
    if write_data is None:
        op = await bench.read(op_or_addr)
        if not op.err or op.rdata != 0:
            bench.fail(f"read of {op_or_addr:#x}: expected an error response with rdata 0, got "
                       f"err {op.err} rdata {op.rdata:#x}")
    else:
        await bench.write(op_or_addr, write_data)
    info = await bench.read_value(defs.REG_SERR_INFO)
    count_before = info_before >> 16
    if (info >> 16) != min(count_before + 1, 0xFFFF):
        bench.fail(f"{SERR_NAMES[cause]} at {op_or_addr:#x}: error count {info >> 16}, "
                   f"expected {count_before + 1}")
    if count_before == 0:
        if info & 7 != cause:
            bench.fail(f"first logged cause {info & 7}, expected {cause} ({SERR_NAMES[cause]})")
        addr = await bench.read_value(defs.REG_SERR_ADDR)
        if addr != op_or_addr:
            bench.fail(f"first logged address {addr:#x}, expected {op_or_addr:#x}")
    cover_slave_error(cause)


async def clear_log(bench):
    await bench.command(defs.CMD_CLEAR)
    await bench.settle()


async def quiesce(bench):
    """Stop the watched-port traffic and let outstanding reads drain."""
    bench.mon.enabled = False
    bench.mon.pending.clear()
    await bench.run_until(lambda: not bench.mon.outstanding and bench.mon.cur is None
                          and not bench.mon.script, 2000, "watched port drained")
    await bench.run(4)


# ------------------------------------------------------------------------------------ tests
@cocotb.test()
async def reset_values(dut):
    """Every register read at reset: identification, zeros, capture status, both configuration
    copies; a trace read while AUTO_ARM capture runs is refused."""
    bench = await new_bench(dut, "reset_values", 11, 4000)
    for addr, value in RESET_IDENT.items():
        got = await bench.read_value(addr)
        if got != value:
            bench.fail(f"register {addr:#x} at reset: {got:#x}, expected {value:#x}")
    for addr in RESET_ZERO:
        got = await bench.read_value(addr)
        if got != 0:
            bench.fail(f"register {addr:#x} at reset: {got:#x}, expected 0")
    # Capture runs from reset (AUTO_ARM): PRE, one record per cycle, timestamp from 0.
    for addr in (defs.REG_CAPTURE, defs.REG_TRACE_VALID, defs.REG_TRACE_WPTR,
                 defs.REG_TIMESTAMP):
        op = await bench.read(addr)
        elapsed = op.s1 - bench.release_cycle
        expected = {defs.REG_CAPTURE: defs.CAP_PRE, defs.REG_TRACE_VALID: elapsed,
                    defs.REG_TRACE_WPTR: elapsed, defs.REG_TIMESTAMP: elapsed}[addr]
        if op.err or op.rdata != expected:
            bench.fail(f"register {addr:#x} read in S1 cycle {op.s1}: {op.rdata:#x} err "
                       f"{op.err}, expected {expected:#x}")
    words = reset_cfg_words()
    for base in (defs.REG_CFG_STAGED_BASE, defs.REG_CFG_ACTIVE_BASE):
        ops = await bench.read_many([base + off for off in sorted(words)])
        for op, off in zip(ops, sorted(words)):
            if op.err or op.rdata != words[off]:
                bench.fail(f"configuration word {base + off:#x} at reset: {op.rdata:#x} err "
                           f"{op.err}, expected {words[off]:#x}")
    op = await bench.read(TRACE_BASE)
    if not op.err:
        bench.fail("trace read in PRE after reset returned data, expected an error response")
    if dut.irq_o.value != 0 or dut.fault_o.value != 0 or dut.trig_o.value != 0:
        bench.fail("an output is high after reset with nothing enabled")


@cocotb.test()
async def register_access(dut):
    """RW, RO, W1C and WO access kinds; staged configuration read-back with reserved bits."""
    bench = await new_bench(dut, "register_access", 12, 20000)
    rng = bench.rng
    # RW: interrupt enables, 6 bits.
    for value, expected in ((0xFFFF_FFFF, 0x3F), (0x15, 0x15), (0, 0)):
        await bench.write(defs.REG_IRQ_ENABLE, value)
        got = await bench.read_value(defs.REG_IRQ_ENABLE)
        if got != expected:
            bench.fail(f"IRQ_ENABLE wrote {value:#x} read {got:#x}, expected {expected:#x}")
    # WO: the command register and the time-load high word read 0 without error.
    for addr in (defs.REG_COMMAND, defs.REG_TIME_LOAD_HI):
        op = await bench.read(addr)
        if op.err or op.rdata != 0:
            bench.fail(f"write-only {addr:#x} read: {op.rdata:#x} err {op.err}, expected 0 "
                       "without error")
    # RW: the time-load low word, all 32 bits; writing it loads nothing.
    for value in (0xFFFF_FFFF, 0x8000_0001, 0):
        await bench.write(defs.REG_TIME_LOAD_LO, value)
        got = await bench.read_value(defs.REG_TIME_LOAD_LO)
        if got != value:
            bench.fail(f"TIME_LOAD_LO wrote {value:#x} read {got:#x}")
    op = await bench.read(defs.REG_TIMESTAMP)
    if op.rdata != bench.time_of(op.s1) & 0xFFFF_FFFF:
        bench.fail(f"TIMESTAMP {op.rdata:#x} after TIME_LOAD_LO writes: the time base moved")
    # RW staged copy, all ones: reserved bits read 0 (values from the register map).
    all_ones = {0x00: 0x000F_3F13, 0x01: 0xFFFF, 0x02: 0xFFFF, 0x03: 0xFFFF, 0x04: 0xFFFF}
    for k in range(4):
        base = 0x10 + 0x10 * k
        all_ones.update({base: 0x073F_7F7F, base + 1: 0xFFFF, base + 2: 0xFFFF,
                         base + 3: 0xFFFF, base + 4: 0xFFFF, base + 5: 0xFFFF_FFFF,
                         base + 6: 0xFFFF_FFFF, base + 7: 0x0707})
    for off in sorted(all_ones):
        bench.post_write(defs.REG_CFG_STAGED_BASE + off, 0xFFFF_FFFF)
    await bench.settle()
    ops = await bench.read_many([defs.REG_CFG_STAGED_BASE + off for off in sorted(all_ones)])
    for op, off in zip(ops, sorted(all_ones)):
        if op.err or op.rdata != all_ones[off]:
            bench.fail(f"staged word {off:#x} after writing all ones: {op.rdata:#x}, expected "
                       f"{all_ones[off]:#x}")
    # Random values on every staged word, read back against the model; active unchanged.
    for off in mapped_offsets():
        bench.post_write(defs.REG_CFG_STAGED_BASE + off, rng.getrandbits(32))
    await bench.settle()
    await bench.read_many([defs.REG_CFG_STAGED_BASE + off for off in mapped_offsets()])
    ops = await bench.read_many([defs.REG_CFG_ACTIVE_BASE + off for off in mapped_offsets()])
    words = reset_cfg_words()
    for op, off in zip(ops, mapped_offsets()):
        if op.rdata != words[off]:
            bench.fail(f"active word {off:#x} changed by staged writes: {op.rdata:#x}")
    await bench.write_staged(Config.default())
    # RO: writes dropped (value unchanged) and logged. The registers that hold still (not the
    # time, not the error log that the write itself fills).
    for addr in (defs.REG_MAGIC, defs.REG_PARAM_DEPTH, defs.REG_CFG_ACTIVE_BASE + 1,
                 defs.REG_TIMESTAMP_HI, defs.REG_TRIG_TS_HI, defs.REG_FF_TS_HI,
                 defs.REG_FF_RSP_INFO, defs.REG_FF_RD_ADDR, defs.REG_FF_RDATA,
                 defs.REG_FF_EXP_DATA, defs.REG_TRIG_TS, defs.REG_FF_TS):
        before = await bench.read_value(addr)
        await bench.write(addr, ~before & 0xFFFF_FFFF)
        after = await bench.read_value(addr)
        if after != before:
            bench.fail(f"read-only {addr:#x} changed by a write: {before:#x} -> {after:#x}")
    # W1C: fault sticky bits and interrupt pending bits.
    bench.mon.enabled = True
    bench.mon.inject("ORPHAN_RSP")
    bench.mon.inject("ID_REUSE")
    await bench.run_until(lambda: not bench.mon.pending, 500, "fault injections")
    await quiesce(bench)
    sticky = await bench.read_value(defs.REG_FAULT_STICKY)
    want = (1 << defs.ORPHAN_RSP) | (1 << defs.ID_REUSE)
    if sticky & want != want:
        bench.fail(f"sticky bits {sticky:#x} after ORPHAN_RSP and ID_REUSE")
    await bench.write(defs.REG_FAULT_STICKY, 1 << defs.ORPHAN_RSP)
    sticky2 = await bench.read_value(defs.REG_FAULT_STICKY)
    if sticky2 != sticky & ~(1 << defs.ORPHAN_RSP):
        bench.fail(f"W1C of ORPHAN_RSP: sticky {sticky:#x} -> {sticky2:#x}")
    pending = await bench.read_value(defs.REG_IRQ_PENDING)
    want = (1 << defs.IRQ_FAULT) | (1 << defs.IRQ_TRIGGER) | (1 << defs.IRQ_SLAVE_ERROR)
    if pending & want != want:
        bench.fail(f"pending causes {pending:#x}, expected at least {want:#x}")
    await bench.write(defs.REG_IRQ_ENABLE, 1 << defs.IRQ_TRIGGER)
    await bench.run(3)
    if int(dut.irq_o.value) != 1:
        bench.fail("irq_o low with TRIGGER pending and enabled")
    await bench.write(defs.REG_IRQ_PENDING, 0)
    await bench.run(3)
    if int(dut.irq_o.value) != 1:
        bench.fail("irq_o fell after writing 0 to IRQ_PENDING")
    await bench.write(defs.REG_IRQ_PENDING, 1 << defs.IRQ_TRIGGER)
    await bench.run(3)
    if int(dut.irq_o.value) != 0:
        bench.fail("irq_o high after W1C of the only enabled pending cause")
    got = await bench.read_value(defs.REG_IRQ_PENDING)
    if got != pending & ~(1 << defs.IRQ_TRIGGER):
        bench.fail(f"IRQ_PENDING after W1C: {got:#x}")
    # CLEAR: sticky, counters, first fault, trigger count, error log; not pending bits.
    await bench.command(defs.CMD_CLEAR)
    await bench.settle()
    for addr in (defs.REG_FAULT_STICKY, defs.REG_FF_INFO, defs.REG_FAULT_COUNT0 + 1,
                 defs.REG_TRIG_COUNT, defs.REG_SERR_INFO, defs.REG_COMMIT_COUNT):
        got = await bench.read_value(addr)
        if got != 0:
            bench.fail(f"register {addr:#x} after CLEAR: {got:#x}, expected 0")
    got = await bench.read_value(defs.REG_IRQ_PENDING)
    if got == 0:
        bench.fail("CLEAR cleared the interrupt pending bits")


@cocotb.test()
async def slave_errors(dut):
    """Every slave error case, the error log (first cause and address, count) and the
    SLAVE_ERROR interrupt."""
    bench = await new_bench(dut, "slave_errors", 13, 30000)
    await bench.write(defs.REG_IRQ_ENABLE, 1 << defs.IRQ_SLAVE_ERROR)
    for addr in UNMAPPED_READS:
        await expect_error(bench, addr, defs.SERR_RD_UNMAPPED)
        if addr == UNMAPPED_READS[0]:
            await bench.run(2)
            if int(dut.irq_o.value) != 1:
                bench.fail("irq_o low after a logged error with SLAVE_ERROR enabled")
    await clear_log(bench)
    # Trace read while capture runs (AUTO_ARM: PRE).
    await expect_error(bench, TRACE_BASE + 5, defs.SERR_RD_TRACE_RUNNING)
    await clear_log(bench)
    # Trace read at and beyond the valid count, after DISARM.
    await bench.command(defs.CMD_DISARM)
    await bench.settle()
    valid = await bench.read_value(defs.REG_TRACE_VALID)
    await expect_error(bench, TRACE_BASE + valid * RECORD_WORDS, defs.SERR_RD_TRACE_RANGE)
    await expect_error(bench, TRACE_BASE + valid * RECORD_WORDS + 3, defs.SERR_RD_TRACE_RANGE)
    await expect_error(bench, TRACE_BASE + TRACE_DEPTH * RECORD_WORDS - 1,
                       defs.SERR_RD_TRACE_RANGE)
    op = await bench.read(TRACE_BASE + (valid - 1) * RECORD_WORDS)
    if op.err:
        bench.fail("read of the newest valid record returned an error")
    await clear_log(bench)
    # Unmapped writes.
    for addr in (0x007, 0x00F, 0x013, 0x01F, 0x02E, 0x02F, 0x044, 0x080, 0x0FF, 0x105, 0x118,
                 0x158, 0x300, 0x2000, 0xFFFF):
        await expect_error(bench, addr, defs.SERR_WR_UNMAPPED, write_data=0xFFFF_FFFF)
    await clear_log(bench)
    # Read-only writes.
    for addr in RO_WRITES:
        await expect_error(bench, addr, defs.SERR_WR_READ_ONLY, write_data=0x5A5A_5A5A)
    await clear_log(bench)
    # Bad command codes, also those whose low three bits are a good code (9 to 14): they act
    # on nothing (the lockstep compare sees any command acting, the status reads below too).
    for code in (0, 7, 8, 9, 10, 11, 12, 13, 14, 15, 0xFFF0, 0x19):
        await expect_error(bench, defs.REG_COMMAND, defs.SERR_WR_BAD_COMMAND, write_data=code)
    for addr in (defs.REG_CAPTURE, defs.REG_TRACE_VALID, defs.REG_TRIG_COUNT,
                 defs.REG_COMMIT_STATUS):
        await bench.read_value(addr)
    await clear_log(bench)
    # Staged write while a commit is pending: hold the sequencer in stage 1.
    cfg = make_cfg([stage_write_to(0x0100), stage_never()])
    await bench.commit(cfg)
    await bench.arm()
    await bench.settle()
    bench.mon.run_script([write_port(0x0100)])
    await bench.run(4)
    pending_cfg = cfg.copy()
    pending_cfg.pre_count = 100
    await bench.commit(pending_cfg)
    await bench.settle()
    status = await bench.read_value(defs.REG_COMMIT_STATUS)
    if status & 7 != defs.COMMIT_PENDING:
        bench.fail(f"commit status {status:#x}, expected PENDING while in stage 1")
    await expect_error(bench, defs.REG_CFG_STAGED_BASE + defs.CFG_WIN_LO,
                       defs.SERR_WR_STAGED_LOCKED, write_data=0x1234)
    await expect_error(bench, defs.REG_CFG_STAGED_BASE + 0x10, defs.SERR_WR_STAGED_LOCKED,
                       write_data=0x1234)
    got = await bench.read_value(defs.REG_CFG_STAGED_BASE + defs.CFG_WIN_LO)
    if got != 0:
        bench.fail(f"locked staged write changed WIN_LO to {got:#x}")
    await bench.command(defs.CMD_CANCEL)
    await bench.settle()
    status = await bench.read_value(defs.REG_COMMIT_STATUS)
    if status & 7 != defs.COMMIT_CANCELLED:
        bench.fail(f"commit status {status:#x} after CANCEL, expected CANCELLED")
    await bench.write(defs.REG_CFG_STAGED_BASE + defs.CFG_WIN_LO, 0x1234)
    got = await bench.read_value(defs.REG_CFG_STAGED_BASE + defs.CFG_WIN_LO)
    if got != 0x1234:
        bench.fail(f"staged write after CANCEL not taken: {got:#x}")
    # Error count: several errors, first cause kept, count saturation not reached.
    await clear_log(bench)
    for addr in (0x007, 0x008, 0x009):
        bench.post_read(addr)
    bench.post_write(0x000, 1)
    await bench.settle()
    info = await bench.read_value(defs.REG_SERR_INFO)
    if info != (defs.SERR_RD_UNMAPPED | (4 << 16)):
        bench.fail(f"SERR_INFO after 4 errors: {info:#x}")
    addr = await bench.read_value(defs.REG_SERR_ADDR)
    if addr != 0x007:
        bench.fail(f"SERR_ADDR {addr:#x}, expected the first bad address 0x7")
    pending = await bench.read_value(defs.REG_IRQ_PENDING)
    if not pending >> defs.IRQ_SLAVE_ERROR & 1:
        bench.fail("SLAVE_ERROR cause not pending")
    await bench.write(defs.REG_IRQ_PENDING, 1 << defs.IRQ_SLAVE_ERROR)
    await bench.run(3)
    if int(dut.irq_o.value) != 0:
        bench.fail("irq_o still high after W1C of SLAVE_ERROR")
    require_coverage("top.slave_error")


async def capture_and_check(bench, mode0=True):
    status, records = await bench.readout()
    recs = bench.check_capture(status, records, mode0=mode0)
    return status, recs


@cocotb.test()
async def target_capture_no_loss(dut):
    """Target: in capture mode 0 every cycle of long random traffic is in the ring, none
    lost, bit-exact; three captures (a wrapped ring stopped by DISARM, a software trigger,
    a fault trigger with P = 0)."""
    bench = await new_bench(dut, "target_capture", 21, 60000)
    bench.mon.enabled = True
    bench.mon.p_trig = 0.05
    await bench.run(50)
    # (a) never fires; 1500 cycles wrap the ring; DISARM stops it.
    await bench.commit(make_cfg([stage_never()], pre_count=512))
    await bench.settle()
    arm = await bench.arm()
    await bench.run(1500)
    disarm = await bench.command(defs.CMD_DISARM)
    status, recs = await capture_and_check(bench)
    if len(recs) != TRACE_DEPTH:
        bench.fail(f"{len(recs)} records after 1500 armed cycles, expected {TRACE_DEPTH}")
    last_port = bench.port_cycle_of(recs[-1].ts)
    if last_port != disarm.s1 - 2:
        bench.fail(f"newest record holds port cycle {last_port}, expected {disarm.s1 - 2} "
                   "(the last E cycle before DISARM's command cycle)")
    if status["oldest"] != status["wptr"] or status["trig"] != 0:
        bench.fail(f"wrapped ring status {status}")
    # (b) software trigger with P = 300.
    await bench.commit(make_cfg([stage_never()], pre_count=300))
    await bench.arm()
    await bench.run(700)
    sw = await bench.command(defs.CMD_SW_TRIGGER)
    await bench.run_until(lambda: bench.model.trace.state == defs.CAP_DONE, 1000, "DONE")
    status, recs = await capture_and_check(bench)
    trig_index = status["trig"] & 0xFFFF
    if trig_index != 299 or not status["trig"] >> 31:
        bench.fail(f"software trigger with P=300: trigger index {status['trig']:#x}")
    if bench.port_cycle_of(recs[trig_index].ts) != sw.s1 - 1 or not recs[trig_index].trig:
        bench.fail("software-trigger record is not the command cycle's E cycle")
    # (c) a fault fires with P = 0: the trigger record is the oldest.
    await bench.commit(make_cfg([StageCfg(fault_mask=0x3F)], pre_count=0))
    await bench.arm()
    await bench.run(400)
    bench.mon.inject("ORPHAN_RSP")
    await bench.run_until(lambda: bench.model.trace.state == defs.CAP_DONE, 1500, "DONE")
    status, recs = await capture_and_check(bench)
    if status["trig"] != (1 << 31) or not recs[0].trig:
        bench.fail(f"P=0: trigger index {status['trig']:#x}, expected 0 (the oldest)")
    inj_cycle = [c for c, k in bench.mon.injected if k == "ORPHAN_RSP"][-1]
    if bench.port_cycle_of(recs[0].ts) != inj_cycle:
        bench.fail("P=0: the trigger record is not the injected fault's cycle")
    dut._log.info("capture target: %d captures checked, %d cycles", bench.captures_checked,
                  bench.cycle)
    bench.write_figures()


@cocotb.test()
async def target_trigger_latency(dut):
    """Target: every fire's trig_o within 2 cycles of its event's port cycle, the event's
    record in the ring with the trigger mark: each fault kind, trig_i, an address match."""
    bench = await new_bench(dut, "target_trigger", 22, 60000)
    bench.mon.enabled = True
    await bench.commit(make_cfg([StageCfg(fault_mask=0x3F)], pre_count=1024))
    for kind in FAULT_KINDS:
        bench.clear_logs()
        await bench.arm()
        await bench.run(20)
        bench.mon.inject(kind)
        await bench.run_until(lambda: not bench.mon.pending, 2000, f"injection of {kind}")
        inj = bench.mon.injected[-1][0]
        await bench.run(6)
        pulse = [c for c in bench.trig_pulses if c > inj]
        if not pulse or not 0 < pulse[0] - inj <= 2:
            bench.fail(f"{kind} injected in port cycle {inj}: trig_o pulses {pulse[:3]}, "
                       "expected one within 2 cycles")
        await bench.run_until(lambda: bench.model.trace.state == defs.CAP_DONE, 10, "DONE")
        status, recs = await capture_and_check(bench)
        newest = recs[-1]
        bit = FAULT_KINDS.index(kind)
        if bench.port_cycle_of(newest.ts) != inj or not newest.trig or not newest.fault >> bit & 1:
            bench.fail(f"{kind}: the newest record (P = depth) is port cycle "
                       f"{bench.port_cycle_of(newest.ts)} trig {newest.trig} fault "
                       f"{newest.fault:#x}, expected port cycle {inj} with the mark")
        cover_fault_fire(kind)
    await quiesce(bench)
    # trig_i as a comparator term, and an address match on a write.
    await bench.commit(make_cfg([StageCfg(ctrl_mask=1 << CTRL_TRIG_IN,
                                          ctrl_value=1 << CTRL_TRIG_IN)], pre_count=1024))
    for script, what in (([PortCycle(trig_in=1)], "trig_i"),):
        await bench.arm()
        await bench.run(10)
        start = bench.cycle
        bench.mon.run_script(script)
        await bench.run(5)
        pulse = [c for c in bench.trig_pulses if c >= start]
        if pulse != [start + 2]:
            bench.fail(f"{what} in port cycle {start}: trig_o pulses {pulse}, expected "
                       f"[{start + 2}]")
        await capture_and_check(bench)
    await bench.commit(make_cfg([stage_write_to(0x0108), stage_write_to(0x010C)],
                                pre_count=1024))
    await bench.arm()
    await bench.run(10)
    start = bench.cycle
    bench.mon.run_script([write_port(0x0108), idle_port(), write_port(0x010C)])
    await bench.run(6)
    pulse = [c for c in bench.trig_pulses if c >= start]
    if pulse != [start + 4]:
        bench.fail(f"two-stage fire on port cycle {start + 2}: trig_o pulses {pulse}")
    await capture_and_check(bench)
    require_coverage("top.fault_kind_fired")
    dut._log.info("fire latencies measured: %s", sorted(set(bench.fire_latencies)))
    bench.write_figures()


async def hold_stage(bench, stage_index, addrs):
    """Drive the writes that advance the sequencer from stage 0 to `stage_index`."""
    bench.mon.run_script([write_port(a) for a in addrs[:stage_index]])
    await bench.run(stage_index + 3)
    if bench.model.seq.stage != stage_index:
        bench.fail(f"sequencer in stage {bench.model.seq.stage}, expected {stage_index}")


@cocotb.test()
async def target_commit_latency(dut):
    """Target: a commit applies within 1 cycle of the sequencer's next stage-0 cycle, while
    idle, disarmed, and in every stage k (return by timeout and by fire)."""
    bench = await new_bench(dut, "target_commit", 23, 60000)
    addrs = [0x0100, 0x0104, 0x0108, 0x010C]
    results = []
    # Disarmed.
    await bench.command(defs.CMD_DISARM)
    latency = await bench.measure_commit(make_cfg([stage_never()], pre_count=10))
    results.append(("disarmed", latency))
    # Armed and idle.
    await bench.arm()
    latency = await bench.measure_commit(make_cfg([stage_never()], pre_count=11))
    results.append(("idle", latency))
    for stage_index in (1, 2, 3):
        for exit_by in ("timeout", "fire"):
            timeout = 60
            stages = [stage_write_to(a) for a in addrs]
            stages[stage_index].timeout = timeout if exit_by == "timeout" else 0
            if exit_by == "timeout":
                stages[stage_index] = StageCfg(invert=1, timeout=timeout)
            old = make_cfg(stages, pre_count=1024)
            await bench.commit(old)
            await bench.arm()
            await bench.settle()
            await hold_stage(bench, stage_index, addrs)
            new = make_cfg([stage_always()], pre_count=1000 + stage_index)
            if exit_by == "fire":
                # The rest of the sequence arrives while the commit is pending.
                bench.mon.run_script([idle_port()] * 40 +
                                     [write_port(a) for a in addrs[stage_index:]])
            latency = await bench.measure_commit(new)
            results.append((f"stage {stage_index} by {exit_by}", latency))
            await bench.command(defs.CMD_DISARM)
            await bench.settle()
    dut._log.info("commit latencies: %s", results)
    bench.write_figures()


@cocotb.test()
async def corner_commit_stage2(dut):
    """Corner: a commit while stage 2 is matched lands within one cycle of the return to
    stage 0 (by fire), and no cycle is evaluated under a mix: the old sequence fires, the
    new configuration's first cycle fires too."""
    bench = await new_bench(dut, "corner_commit_stage2", 31, 20000)
    addrs = [0x0100, 0x0104, 0x0108]
    old = make_cfg([stage_write_to(a) for a in addrs], pre_count=1)
    await bench.commit(old)
    await bench.arm()
    await bench.settle()
    await hold_stage(bench, 2, addrs)
    new = make_cfg([stage_always()], pre_count=512)
    op = await bench.commit(new)
    command = op.s1
    await bench.run(10)
    if bench.model.seq.stage != 2 or bench.trig_pulses and bench.trig_pulses[-1] > command:
        bench.fail("commit did not wait in stage 2")
    status = await bench.read_value(defs.REG_COMMIT_STATUS)
    stage = (await bench.read_value(defs.REG_CAPTURE) >> 8) & 0xF
    if status & 7 != defs.COMMIT_PENDING or stage != 2:
        bench.fail(f"while stage 2 is matched: commit status {status:#x}, stage {stage}")
    fire_port = bench.cycle
    bench.mon.run_script([write_port(addrs[2])])
    await bench.run(8)
    pulses = [c for c in bench.trig_pulses if c > command]
    # Old configuration fires on port cycle F (trig_o F+2); sequencer idle from F+2; the
    # new configuration (every cycle fires) is evaluated from F+2: trig_o F+3 onwards.
    expected = [fire_port + 2 + k for k in range(6)]
    if pulses[:6] != expected:
        bench.fail(f"fire in port cycle {fire_port}: trig_o pulses {pulses[:8]}, expected "
                   f"{expected} (old fire, then the new configuration from the stage-0 cycle)")
    status = await bench.read_value(defs.REG_COMMIT_STATUS)
    if status & 7 != defs.COMMIT_LANDED:
        bench.fail(f"commit status {status:#x} after the return to stage 0")
    # By timeout, measured on the active copy.
    await bench.command(defs.CMD_DISARM)
    await bench.settle()
    old2 = make_cfg([stage_write_to(addrs[0]), stage_write_to(addrs[1]),
                     StageCfg(invert=1, timeout=30)], pre_count=1024)
    await bench.commit(old2)
    await bench.arm()
    await bench.settle()
    await hold_stage(bench, 2, addrs)
    latency = await bench.measure_commit(make_cfg([stage_never()], pre_count=7))
    dut._log.info("commit while stage 2 matched, return by timeout: latency %s", latency)


@cocotb.test()
async def corner_first_cycle_after_arm(dut):
    """Corner: a trigger on the first cycle after arming fires; the ARM command cycle itself
    is neither evaluated nor captured."""
    bench = await new_bench(dut, "corner_first_cycle", 32, 20000)
    await bench.commit(make_cfg([stage_write_to(0x0100)], pre_count=512))
    await bench.settle()
    for offset, should_fire in ((0, True), (-1, False)):
        await bench.command(defs.CMD_DISARM)
        await bench.settle()
        bench.clear_logs()
        op = bench.post_write(defs.REG_COMMAND, defs.CMD_ARM)
        if offset == -1:
            # The write on the port in the ARM handshake cycle: its E cycle is the ARM
            # command cycle, which is not evaluated.
            bench.mon.run_script([write_port(0x0100)])
        await bench.run(1)
        if not op.done:
            bench.fail("ARM not accepted at once")
        arm_cycle = op.s1
        if offset == 0:
            bench.mon.run_script([write_port(0x0100)])
        event = arm_cycle + offset
        await bench.run(6)
        pulses = [c for c in bench.trig_pulses if c > arm_cycle]
        if should_fire and pulses != [event + 2]:
            bench.fail(f"write in port cycle {event} (ARM command cycle {arm_cycle}): trig_o "
                       f"{pulses}, expected [{event + 2}]")
        if not should_fire and pulses:
            bench.fail(f"write in the ARM command cycle's E cycle fired: {pulses}")
        await bench.command(defs.CMD_DISARM)
        status, recs = await capture_and_check(bench)
        first = recs[0]
        if bench.port_cycle_of(first.ts) != arm_cycle:
            bench.fail(f"first record holds port cycle {bench.port_cycle_of(first.ts)}, "
                       f"expected {arm_cycle} (the first E cycle after ARM)")
        if should_fire and (not first.trig or status["trig"] != 1 << 31):
            bench.fail(f"first-cycle trigger: mark {first.trig} index {status['trig']:#x}")
    # Software trigger in the cycle right after ARM.
    bench.clear_logs()
    arm = bench.post_write(defs.REG_COMMAND, defs.CMD_ARM)
    sw = bench.post_write(defs.REG_COMMAND, defs.CMD_SW_TRIGGER)
    await bench.settle(6)
    pulses = [c for c in bench.trig_pulses if c > arm.s1]
    if pulses != [sw.s1 + 1]:
        bench.fail(f"SW_TRIGGER right after ARM: trig_o {pulses}, expected [{sw.s1 + 1}]")
    await bench.command(defs.CMD_DISARM)
    await capture_and_check(bench)


@cocotb.test()
async def corner_pre_equals_depth_wrap(dut):
    """Corner: pre-trigger count equal to the depth, across a wrap: DONE at the trigger, the
    trigger record the newest, all TRACE_DEPTH records before it, contiguous."""
    bench = await new_bench(dut, "corner_pre_depth", 33, 30000)
    bench.mon.enabled = True
    await bench.commit(make_cfg([stage_read_id(0x8000, 5)], pre_count=TRACE_DEPTH))
    bench.mon.addrs = [a for a in bench.mon.addrs if a != 0x8000]
    await bench.arm()
    await bench.run(1700)
    await quiesce(bench)
    start = bench.cycle
    bench.mon.run_script([read_port(0x8000, 5), idle_port(), response_port(5, 0)])
    await bench.run(5)
    if bench.model.trace.state != defs.CAP_DONE:
        bench.fail("P = depth: not DONE after the trigger")
    status, recs = await capture_and_check(bench)
    if len(recs) != TRACE_DEPTH or status["trig"] != (1 << 31) | (TRACE_DEPTH - 1):
        bench.fail(f"P = depth: {len(recs)} records, trigger {status['trig']:#x}")
    if bench.port_cycle_of(recs[-1].ts) != start or not recs[-1].trig:
        bench.fail("P = depth: the newest record is not the trigger record")
    if status["oldest"] != status["wptr"]:
        bench.fail(f"P = depth across a wrap: oldest {status['oldest']} wptr {status['wptr']}")


@cocotb.test()
async def corner_id_reuse_trigger_readout(dut):
    """Corner: an id reused the cycle after its response, alongside a trigger in the same
    cycle as a readout request (register reads and trace reads at every alignment)."""
    bench = await new_bench(dut, "corner_id_reuse", 34, 40000)
    await bench.commit(make_cfg([stage_read_id(0x0110, 3)], pre_count=TRACE_DEPTH))
    await bench.settle()
    variants = [(k, reg) for k in (-1, 0, 1, 2, 3)
                for reg in (defs.REG_TRIG_COUNT, defs.REG_CAPTURE, None)]
    for offset, reg in variants:
        await bench.arm()
        await bench.settle(4)
        start = bench.cycle
        data_a = bench.rng.getrandbits(32)
        # Read id 3 in start, answered in start+3; id 3 reused in start+4 (the cycle after
        # its response) by the read that the trigger matches; answered in start+6.
        bench.mon.run_script([read_port(0x0104, 3), idle_port(), idle_port(),
                              response_port(3, data_a), read_port(0x0110, 3), idle_port(),
                              response_port(3, 0x0BAD_F00D)])
        event = start + 4
        await bench.run(event + offset - bench.cycle)
        valid_at_fire = event + 1 - bench.arm_cycles[-1]
        addr = reg if reg is not None else TRACE_BASE + (valid_at_fire - 1) * RECORD_WORDS
        op = bench.post_read(addr)
        await bench.run(10)
        if not op.done:
            bench.fail("readout request not answered")
        pulses = [c for c in bench.trig_pulses if c >= start]
        if pulses != [event + 2]:
            bench.fail(f"reuse read in port cycle {event}: trig_o {pulses}, expected "
                       f"[{event + 2}]")
        fire_e = event + 1
        if reg == defs.REG_TRIG_COUNT and op.rdata != (1 if op.s1 > fire_e else 0):
            bench.fail(f"TRIG_COUNT read in S1 {op.s1} (fire E cycle {fire_e}): {op.rdata}")
        if reg is None:
            if op.s1 <= fire_e:
                if not op.err:
                    bench.fail(f"trace read in S1 {op.s1}, capture running: no error")
            else:
                word0 = op.rdata
                if op.err or word0 & 0x7 != 0x5 or (word0 >> 4) & 0xFFFF != 0x0110:
                    bench.fail(f"trace read of the trigger record in S1 {op.s1}: "
                               f"{word0:#x} err {op.err}")
        sticky = await bench.read_value(defs.REG_FAULT_STICKY)
        if sticky:
            bench.fail(f"legal id reuse the cycle after its response raised faults {sticky:#x}")


@cocotb.test()
async def rejected_commits(dut):
    """Every rejection reason: commit status and reason, sticky reject error, interrupt,
    active copy unchanged and still working, staged copy kept."""
    bench = await new_bench(dut, "rejected_commits", 41, 30000)
    good = make_cfg([stage_write_to(0x0100)], pre_count=TRACE_DEPTH, gnt_limit=40)
    await bench.commit(good)
    await bench.settle()
    await bench.write(defs.REG_IRQ_ENABLE, 1 << defs.IRQ_COMMIT_REJECTED)
    cases = []
    for reason, field, value in ((1, "pre_count", TRACE_DEPTH + 1),
                                 (1, "pre_count", 0xFFFF),
                                 (2, "stage_count", 0), (3, "stage_count", 5),
                                 (3, "stage_count", 15), (4, "gnt_limit", 0),
                                 (5, "gnt_limit", 65), (6, "capture_mode", 3)):
        bad = good.copy()
        setattr(bad, field, value)
        cases.append((reason, bad))
    both = good.copy()
    both.pre_count = TRACE_DEPTH + 1
    both.stage_count = 0
    cases.append((1, both))
    for reason, bad in cases:
        await bench.commit(bad)
        await bench.settle()
        status = await bench.read_value(defs.REG_COMMIT_STATUS)
        want = defs.COMMIT_REJECTED | (reason << 8) | (1 << 16)
        if status != want:
            bench.fail(f"rejected commit: status {status:#x}, expected {want:#x}")
        if int(dut.irq_o.value) != 1:
            bench.fail("irq_o low after a rejected commit with COMMIT_REJECTED enabled")
        for off in (defs.CFG_CTRL, defs.CFG_PRE_COUNT, defs.CFG_GNT_LIMIT):
            active = await bench.read_value(defs.REG_CFG_ACTIVE_BASE + off)
            staged = await bench.read_value(defs.REG_CFG_STAGED_BASE + off)
            if active != cfg_read(good, off)[1] or staged != cfg_read(bad, off)[1]:
                bench.fail(f"after a rejected commit, word {off:#x}: active {active:#x} "
                           f"staged {staged:#x}")
        # The old configuration still triggers.
        await bench.arm()
        start = bench.cycle
        bench.mon.run_script([write_port(0x0100)])
        await bench.run(4)
        if [c for c in bench.trig_pulses if c >= start] != [start + 2]:
            bench.fail("the old configuration did not fire after a rejected commit")
        await bench.write(defs.REG_IRQ_PENDING, 0x3F)
        cover_reject(reason)
    count = await bench.read_value(defs.REG_COMMIT_COUNT)
    good2 = good.copy()
    good2.pre_count = 5
    await bench.commit(good2)
    await bench.settle()
    status = await bench.read_value(defs.REG_COMMIT_STATUS)
    if status & 7 != defs.COMMIT_LANDED or not status >> 16 & 1:
        bench.fail(f"valid commit after rejections: status {status:#x} (reject error stays)")
    if await bench.read_value(defs.REG_COMMIT_COUNT) != count + 1:
        bench.fail("landed-commit counter did not count")
    await bench.command(defs.CMD_CLEAR)
    await bench.settle()
    status = await bench.read_value(defs.REG_COMMIT_STATUS)
    if status >> 16 & 1:
        bench.fail("CLEAR left the reject error set")
    require_coverage("top.reject_reason")


@cocotb.test()
async def auto_arm_first_fault(dut):
    """AUTO_ARM: nobody configures anything; the first fault after reset fires and is
    captured with the trigger mark; the buffer ends in DONE by itself."""
    bench = await new_bench(dut, "auto_arm", 42, 20000)
    await bench.run(200)
    event = bench.cycle
    bench.mon.run_script([response_port(5, 0x1111_2222)])
    await bench.run(4)
    if [c for c in bench.trig_pulses] != [event + 2]:
        bench.fail(f"orphan response in port cycle {event}: trig_o {bench.trig_pulses}, "
                   f"expected [{event + 2}]")
    if int(dut.fault_o.value) != 1:
        bench.fail("fault_o low after the first fault")
    await bench.run_until(lambda: bench.model.trace.state == defs.CAP_DONE, 700, "DONE")
    status, recs = await capture_and_check(bench)
    index = status["trig"] & 0xFFFF
    rec = recs[index]
    if bench.port_cycle_of(rec.ts) != event or rec.fault != 1 << defs.ORPHAN_RSP or \
            not rec.trig:
        bench.fail(f"trigger record {index}: port cycle {bench.port_cycle_of(rec.ts)} fault "
                   f"{rec.fault:#x} mark {rec.trig}")
    if len(recs) - 1 - index != TRACE_DEPTH - 512:
        bench.fail(f"{len(recs) - 1 - index} records after the trigger, expected "
                   f"{TRACE_DEPTH - 512} (pre-trigger count 512 at reset)")


@cocotb.test()
async def reset_in_operation(dut):
    """Reset asserted with port reads outstanding, slave reads in flight, a changed
    configuration and pending state: everything returns to reset, in-flight slave reads get
    no response, responses of old reads are ORPHAN_RSP; capture restarts (AUTO_ARM)."""
    bench = await new_bench(dut, "reset_in_operation", 43, 40000)
    bench.mon.enabled = True
    bench.mon.p_rsp = 0.2
    await bench.commit(make_cfg([stage_never()], pre_count=100, capture_mode=1))
    await bench.write(defs.REG_IRQ_ENABLE, 0x3F)
    bench.post_write(0x0FFF, 0)
    await bench.run(200)
    bench.mon.hold_rsp = True
    for addr in (defs.REG_CAPTURE, defs.REG_TIMESTAMP, defs.REG_CFG_ACTIVE_BASE):
        bench.post_read(addr)
    await bench.run(2)
    inflight = list(bench.master.inflight)
    outstanding = dict(bench.mon.outstanding)
    if not inflight or not outstanding:
        bench.fail("reset test set-up: nothing in flight")
    await bench.reset(3)
    if any(not op.dropped for op in inflight):
        bench.fail("a slave read in flight at reset was answered")
    for addr, value in ((defs.REG_CFG_ACTIVE_BASE, 0x13F00), (defs.REG_CFG_STAGED_BASE + 1, 512),
                        (defs.REG_IRQ_ENABLE, 0), (defs.REG_SERR_INFO, 0),
                        (defs.REG_COMMIT_STATUS, 0), (defs.REG_CAPTURE, defs.CAP_PRE)):
        got = await bench.read_value(addr)
        if got != value:
            bench.fail(f"register {addr:#x} after reset in operation: {got:#x}, expected "
                       f"{value:#x}")
    bench.mon.p_rsp = 0.6
    bench.mon.hold_rsp = False
    await bench.run_until(lambda: not any(i in bench.mon.outstanding and
                                          bench.mon.outstanding[i] is outstanding[i]
                                          for i in outstanding), 500, "old reads answered")
    await bench.run(4)
    sticky = await bench.read_value(defs.REG_FAULT_STICKY)
    if not sticky >> defs.ORPHAN_RSP & 1:
        bench.fail(f"responses of reads from before the reset: sticky {sticky:#x}, expected "
                   "ORPHAN_RSP")
    await bench.run_until(lambda: bench.model.trace.state == defs.CAP_DONE, 1200, "DONE")
    await capture_and_check(bench)


def random_stage(rng, index, addrs):
    stg = StageCfg()
    kind = rng.random()
    if kind < 0.45:
        stg.ctrl_mask = HS_MASK
        stg.ctrl_value = rng.choice((HS_READ, HS_WRITE))
        if rng.random() < 0.7:
            stg.addr_mask = 0xFFFF
            stg.addr_value = rng.choice(addrs)
        if rng.random() < 0.3:
            stg.id_mask = rng.choice((1, 3, 7))
            stg.id_value = rng.getrandbits(3)
    elif kind < 0.6:
        stg.ctrl_mask = 1 << CTRL_RVALID | 1 << CTRL_WIN
        stg.ctrl_value = stg.ctrl_mask if rng.random() < 0.7 else 1 << CTRL_RVALID
        stg.rsp_sel = 1
        if rng.random() < 0.5:
            stg.id_mask = 7
            stg.id_value = rng.getrandbits(3)
    elif kind < 0.75:
        stg.fault_mask = rng.getrandbits(6) or 0x3F
    elif kind < 0.85:
        stg.ctrl_mask = 1 << CTRL_TRIG_IN
        stg.ctrl_value = 1 << CTRL_TRIG_IN
    else:
        stg.ctrl_mask = rng.getrandbits(7)
        stg.ctrl_value = rng.getrandbits(7)
        stg.data_mask = rng.choice((0, 0x1, 0x3, 0xF))
        stg.data_value = rng.getrandbits(4)
    stg.invert = 1 if rng.random() < 0.08 else 0
    stg.consecutive = rng.getrandbits(1)
    stg.repeat_count = rng.choice((0, 1, 1, 1, 2, 3, 5))
    if index > 0 or stg.repeat_count > 1:
        stg.timeout = rng.randint(4, 50)
    else:
        stg.timeout = rng.choice((0, 0, rng.randint(4, 50)))
    return stg


def random_cfg(rng, addrs):
    cfg = Config.default()
    cfg.stage_count = rng.randint(1, 4)
    for k in range(4):
        cfg.stages[k] = random_stage(rng, k, addrs)
    cfg.pre_count = rng.choice((0, 1, 2, 512, 1023, 1024, rng.randint(0, 1024)))
    cfg.gnt_limit = rng.choice((64, 40, 10, rng.randint(5, 64)))
    cfg.capture_mode = rng.choice((0, 0, 0, 1, 2))
    lo = rng.choice(addrs)
    cfg.win_lo, cfg.win_hi = lo, rng.choice([a for a in addrs if a >= lo] + [0xFFFF])
    cfg.fault_en = rng.choice((0x3F, 0x3F, rng.getrandbits(6)))
    cfg.raw_win_only = 1 if rng.random() < 0.2 else 0
    return cfg


MAPPED_READS = (list(RESET_IDENT) + [defs.REG_COMMAND, defs.REG_IRQ_ENABLE,
                                      defs.REG_IRQ_PENDING]
                + list(range(defs.REG_CAPTURE, defs.REG_TRIG_TS_HI + 1))
                + list(range(defs.REG_FAULT_STICKY, defs.REG_FF_EXP_DATA + 1))
                + list(range(defs.REG_SERR_INFO, defs.REG_SERR_TS_HI + 1)))


def random_slave_op(bench, rng):
    roll = rng.random()
    if roll < 0.55:
        bench.post_read(rng.choice(MAPPED_READS))
    elif roll < 0.7:
        base = rng.choice((defs.REG_CFG_STAGED_BASE, defs.REG_CFG_ACTIVE_BASE))
        bench.post_read(base + rng.choice(mapped_offsets()))
    elif roll < 0.78:
        bench.post_read(rng.choice(UNMAPPED_READS + [TRACE_BASE + rng.getrandbits(12)]))
    elif roll < 0.84:
        bench.post_write(defs.REG_FAULT_STICKY, rng.getrandbits(6))
    elif roll < 0.88:
        bench.post_write(defs.REG_IRQ_PENDING, rng.getrandbits(6))
    elif roll < 0.92:
        bench.post_write(defs.REG_IRQ_ENABLE, rng.getrandbits(6))
    elif roll < 0.94:
        bench.post_write(defs.REG_COMMAND, defs.CMD_SW_TRIGGER)
    elif roll < 0.95:
        bench.post_write(defs.REG_COMMAND, defs.CMD_CLEAR)
    elif roll < 0.97:
        bench.post_write(rng.choice(RO_WRITES + [0x007, 0x300]), rng.getrandbits(32))
    else:
        bench.post_write(defs.REG_CFG_STAGED_BASE + rng.choice(mapped_offsets()),
                         rng.getrandbits(32))


@cocotb.test()
async def random_lockstep(dut):
    """The whole block against the whole-block model, every cycle, with random legal traffic,
    injected faults, random configurations, commits (while armed and partially matched),
    random slave traffic and a full readout of every capture."""
    budget = int(cocotb.plusargs.get("top_random_cycles", "90000"))
    bench = await new_bench(dut, "random_lockstep", 51, budget + 20000)
    rng = bench.rng
    bench.mon.enabled = True
    bench.mon.p_trig = 0.02
    addrs = bench.mon.addrs
    phases = 0
    while bench.cycle < budget:
        phases += 1
        bench.clear_logs()
        cfg = random_cfg(rng, addrs)
        if rng.random() < 0.2:
            bad = cfg.copy()
            bad.stage_count = rng.choice((0, 5))
            await bench.commit(bad)
            await bench.settle()
        if rng.random() < 0.5:
            await bench.arm()
            await bench.run(rng.randint(0, 60))
        if bench.model.trace.state in (defs.CAP_DONE,) and rng.random() < 0.5:
            await bench.command(defs.CMD_DISARM)
        if cfg_read(cfg, 0x01) == cfg_read(bench.model.shadow.active, 0x01):
            cfg.pre_count = (cfg.pre_count + 1) % (TRACE_DEPTH + 1)
        await bench.measure_commit(cfg)
        mode_stable = cfg.capture_mode == 0
        await bench.arm()
        length = rng.randint(300, 2500)
        end = bench.cycle + length
        while bench.cycle < end and bench.model.trace.state != defs.CAP_DONE:
            if rng.random() < 0.02 and not bench.mon.pending:
                bench.mon.inject(rng.choice(FAULT_KINDS))
            if rng.random() < 0.3:
                random_slave_op(bench, rng)
            if rng.random() < 0.004:
                await bench.settle(0)
                mid = random_cfg(rng, addrs)
                mid.capture_mode = bench.model.shadow.active.capture_mode
                if cfg_read(mid, 0x01) == cfg_read(bench.model.shadow.active, 0x01):
                    mid.pre_count = (mid.pre_count + 1) % (TRACE_DEPTH + 1)
                await bench.measure_commit(mid)
            await bench.run(rng.randint(1, 12))
        if bench.model.trace.state != defs.CAP_DONE:
            await bench.command(defs.CMD_DISARM)
        await bench.settle()
        status, records = await bench.readout()
        bench.check_capture(status, records, mode0=mode_stable)
    dut._log.info("random lockstep: %d phases, %d cycles, %d output checks, %d captures, "
                  "commit latencies %s, fire latencies %s, faults injected %d",
                  phases, bench.cycle, bench.checks, bench.captures_checked,
                  {v: bench.commit_latencies.count(v) for v in set(bench.commit_latencies)},
                  {v: bench.fire_latencies.count(v) for v in set(bench.fire_latencies)},
                  len(bench.mon.injected))
    bench.write_figures()


@cocotb.test()
async def watchdog(dut):
    """The cycle watchdog fails a run that exceeds its budget."""
    bench = await new_bench(dut, "watchdog", 61, 60)
    try:
        await bench.run(100)
    except WatchdogError:
        return
    raise AssertionError("the cycle watchdog did not fire")


@cocotb.test()
async def idle_without_auto_arm(dut):
    """AUTO_ARM = 0 build: IDLE after reset, nothing captured or fired until ARM; a trace
    read in IDLE is out of range."""
    bench = await new_bench(dut, "idle_without_auto_arm", 71, 20000, auto_arm=0)
    got = await bench.read_value(defs.REG_PARAM_GNT)
    if got >> 16 & 1:
        bench.fail(f"PARAM_GNT {got:#x} reports AUTO_ARM")
    bench.mon.run_script([response_port(2, 0)])
    await bench.run(20)
    if bench.trig_pulses:
        bench.fail("fired while IDLE")
    capture = await bench.read_value(defs.REG_CAPTURE)
    valid = await bench.read_value(defs.REG_TRACE_VALID)
    if capture & 3 != defs.CAP_IDLE or valid != 0:
        bench.fail(f"IDLE expected: capture {capture:#x}, valid {valid}")
    await expect_error(bench, TRACE_BASE, defs.SERR_RD_TRACE_RANGE)
    await bench.arm()
    start = bench.cycle
    bench.mon.run_script([response_port(2, 0)])
    await bench.run_until(lambda: bench.model.trace.state == defs.CAP_DONE, 700, "DONE")
    if bench.trig_pulses[:1] != [start + 2]:
        bench.fail(f"orphan after ARM in port cycle {start}: trig_o {bench.trig_pulses[:2]}")
    await capture_and_check(bench)


# ------------------------------------------------------------------------------------ more tests
@CoverPoint("top.trace_read_running", xf=lambda state: state, bins=[defs.CAP_PRE, defs.CAP_POST])
def cover_trace_running(state):
    pass


@CoverPoint("top.irq_cause", xf=lambda cause: cause, bins=list(range(defs.NUM_IRQ)))
def cover_irq(cause):
    pass


def check_qualified(bench, recs, must_hold, may_hold, what):
    """Qualified capture modes, from the pin log: every port cycle between the oldest and the
    newest record that must qualify is in the ring, and every record qualifies, carries a
    fault or carries the trigger mark."""
    if not recs:
        bench.fail(f"{what}: no records")
    held = {bench.port_cycle_of(rec.ts) for rec in recs}
    first = bench.port_cycle_of(recs[0].ts)
    last = bench.port_cycle_of(recs[-1].ts)
    for pcyc in range(first, last + 1):
        if must_hold(bench.pins[pcyc]) and pcyc not in held:
            bench.fail(f"{what}: port cycle {pcyc} qualifies and is not in the ring")
    for r, rec in enumerate(recs):
        port = bench.pins[bench.port_cycle_of(rec.ts)]
        if not (may_hold(port) or rec.fault or rec.trig):
            bench.fail(f"{what}: record {r} (port cycle {bench.port_cycle_of(rec.ts)}) does "
                       "not qualify")


@cocotb.test()
async def readout_bit_exact(dut):
    """Readout of captures of every kind, every word of every valid record read over the
    slave port and compared bit-exact with the model's ring: capture mode 1 with P = 1,
    mode 2 with a window, an early trigger, fires in POST, DISARM in POST and in PRE."""
    bench = await new_bench(dut, "readout_bit_exact", 81, 60000)
    bench.mon.enabled = True
    # (a) Mode 1 (active cycles), P = 1: the trigger record is the oldest.
    bench.clear_logs()
    await bench.commit(make_cfg([stage_write_to(0x0108)], pre_count=1, capture_mode=1))
    await bench.settle()
    await bench.arm()
    await bench.run_until(lambda: bench.model.trace.state == defs.CAP_DONE, 4000, "DONE (a)")
    status, records = await bench.readout()
    recs = bench.check_capture(status, records)
    if len(recs) != TRACE_DEPTH or status["trig"] != 1 << 31 or not recs[0].trig:
        bench.fail(f"mode 1, P = 1: {len(recs)} records, trigger {status['trig']:#x}")
    check_qualified(bench, recs, lambda port: port.req or port.rvalid,
                    lambda port: port.req or port.rvalid, "mode 1")
    # (b) Mode 2 (in-window cycles), window 0x0100..0x010C, fault trigger, P = 300.
    bench.clear_logs()
    cfg = make_cfg([StageCfg(fault_mask=0x3F)], pre_count=300, capture_mode=2)
    cfg.win_lo, cfg.win_hi = 0x0100, 0x010C
    await bench.commit(cfg)
    await bench.settle()
    await bench.arm()
    await bench.run(900)
    bench.mon.inject("ORPHAN_RSP")
    await bench.run_until(lambda: bench.model.trace.state == defs.CAP_DONE, 6000, "DONE (b)")
    status, records = await bench.readout()
    recs = bench.check_capture(status, records)
    if status["trig"] != (1 << 31) | 299 or len(recs) != TRACE_DEPTH:
        bench.fail(f"mode 2, P = 300: {len(recs)} records, trigger {status['trig']:#x}")
    check_qualified(bench, recs, lambda port: port.req and 0x0100 <= port.addr <= 0x010C,
                    lambda port: (port.req and 0x0100 <= port.addr <= 0x010C) or port.rvalid,
                    "mode 2")
    # (c) Mode 0, early software trigger with P = 1000: the window is shorter.
    bench.clear_logs()
    await bench.commit(make_cfg([stage_never()], pre_count=1000))
    await bench.settle()
    arm = await bench.arm()
    await bench.run(3)
    sw = await bench.command(defs.CMD_SW_TRIGGER)
    await bench.run_until(lambda: bench.model.trace.state == defs.CAP_DONE, 100, "DONE (c)")
    status, records = await bench.readout()
    recs = bench.check_capture(status, records, mode0=True)
    before = sw.s1 - arm.s1 - 1
    if status["trig"] != (1 << 31) | before or len(recs) != before + 1 + TRACE_DEPTH - 1000:
        bench.fail(f"early trigger after {before} records, P = 1000: {len(recs)} records, "
                   f"trigger {status['trig']:#x}")
    # (d) Mode 0, trig_i stage with P = 100: many fires in POST, each marked and counted.
    bench.clear_logs()
    bench.mon.p_trig = 0.03
    await bench.commit(make_cfg([StageCfg(ctrl_mask=1 << CTRL_TRIG_IN,
                                          ctrl_value=1 << CTRL_TRIG_IN)], pre_count=100))
    await bench.settle()
    await bench.arm()
    await bench.run_until(lambda: bench.model.trace.state == defs.CAP_DONE, 6000, "DONE (d)")
    bench.mon.p_trig = 0.0
    status, records = await bench.readout()
    recs = bench.check_capture(status, records, mode0=True)
    marks = sum(rec.trig for rec in recs)
    count = await bench.read_value(defs.REG_TRIG_COUNT)
    if marks < 10 or count != marks:
        bench.fail(f"fires in POST: {marks} marked records, trigger count {count}")
    # (e) Mode 0, DISARM in POST, P = 10.
    bench.clear_logs()
    await bench.commit(make_cfg([stage_write_to(0x0108)], pre_count=10))
    await bench.settle()
    await bench.arm()
    await bench.run_until(lambda: bench.model.trace.state == defs.CAP_POST, 3000, "POST (e)")
    await bench.run(150)
    await bench.command(defs.CMD_DISARM)
    status, records = await bench.readout()
    recs = bench.check_capture(status, records, mode0=True)
    if status["capture"] & 3 != defs.CAP_DONE or not status["trig"] >> 31:
        bench.fail(f"DISARM in POST: status {status}")
    # (f) Mode 0, DISARM in PRE: a window without a trigger.
    bench.clear_logs()
    await bench.commit(make_cfg([stage_never()], pre_count=512))
    await bench.settle()
    await bench.arm()
    await bench.run(120)
    await bench.command(defs.CMD_DISARM)
    status, records = await bench.readout()
    recs = bench.check_capture(status, records, mode0=True)
    if status["trig"] != 0 or status["capture"] >> 16 & 1 or any(rec.trig for rec in recs):
        bench.fail(f"DISARM in PRE: status {status}")
    dut._log.info("readout: %d captures read out bit-exact", bench.captures_checked)


@cocotb.test()
async def trace_read_running(dut):
    """A trace read while capture runs is refused (error response, RD_TRACE_RUNNING) in PRE
    and in POST, for every word of a valid record; around the entry into DONE the read
    whose S1 cycle is the last POST cycle is refused and the next one is answered."""
    bench = await new_bench(dut, "trace_read_running", 82, 30000)
    await bench.commit(make_cfg([stage_write_to(0x0100)], pre_count=8))
    await bench.settle()
    await bench.arm()
    await bench.run(20)
    await clear_log(bench)
    if bench.model.trace.state != defs.CAP_PRE:
        bench.fail("set-up: capture is not in PRE")
    for word in range(RECORD_WORDS):
        await expect_error(bench, TRACE_BASE + word, defs.SERR_RD_TRACE_RUNNING)
    cover_trace_running(defs.CAP_PRE)
    bench.mon.run_script([write_port(0x0100)])
    await bench.run(4)
    capture = await bench.read_value(defs.REG_CAPTURE)
    if capture & 3 != defs.CAP_POST:
        bench.fail(f"capture register {capture:#x} after the trigger, expected POST")
    await clear_log(bench)
    trig = await bench.read_value(defs.REG_TRACE_TRIG)
    for word in range(RECORD_WORDS):
        await expect_error(bench, TRACE_BASE + word, defs.SERR_RD_TRACE_RUNNING)
        await expect_error(bench, TRACE_BASE + (trig & 0xFFFF) * RECORD_WORDS + word,
                           defs.SERR_RD_TRACE_RUNNING)
    cover_trace_running(defs.CAP_POST)
    await bench.command(defs.CMD_DISARM)
    await bench.settle()
    op = await bench.read(TRACE_BASE)
    if op.err:
        bench.fail("trace read in DONE refused")
    # Entry into DONE: P = TRACE_DEPTH - 6 keeps 6 records after the trigger.
    await bench.commit(make_cfg([stage_write_to(0x0100)], pre_count=TRACE_DEPTH - 6))
    await bench.settle()
    await bench.arm()
    await bench.run(30)
    start = bench.cycle
    bench.mon.run_script([write_port(0x0100)])
    ops = [bench.post_read(TRACE_BASE + k % RECORD_WORDS) for k in range(12)]
    await bench.settle()
    # Fire in E cycle start+1, post-trigger records in start+2 .. start+7, DONE from start+8.
    done_from = start + 8
    for op in ops:
        refused = op.s1 < done_from
        if bool(op.err) != refused:
            bench.fail(f"trace read with S1 cycle {op.s1} (DONE from {done_from}): err "
                       f"{op.err}")
    require_coverage("top.trace_read_running")


@cocotb.test()
async def interrupts(dut):
    """Every interrupt cause on its own: its event sets its pending bit, irq_o is high only
    while an enabled cause is pending and follows enable writes, W1C clears only the bits
    written, an event in the cycle of its W1C keeps the bit set."""
    bench = await new_bench(dut, "interrupts", 83, 30000)
    await bench.command(defs.CMD_DISARM)
    await bench.settle()
    landed_pre = [100]

    async def provoke(cause):
        if cause == defs.IRQ_FAULT:
            bench.mon.run_script([response_port(4, 0)])
        elif cause == defs.IRQ_TRIGGER:
            await bench.arm()
            await bench.command(defs.CMD_SW_TRIGGER)
            await bench.command(defs.CMD_DISARM)
        elif cause == defs.IRQ_CAPTURE_DONE:
            await bench.arm()
            await bench.command(defs.CMD_DISARM)
        elif cause == defs.IRQ_COMMIT_LANDED:
            landed_pre[0] += 1
            await bench.commit(make_cfg([stage_never()], pre_count=landed_pre[0]))
        elif cause == defs.IRQ_COMMIT_REJECTED:
            bad = make_cfg([stage_never()], pre_count=5)
            bad.stage_count = 0
            await bench.commit(bad)
        else:
            bench.post_read(0x0007)
        await bench.settle(4)

    async def irq_after(what, expected):
        await bench.settle(2)
        if int(dut.irq_o.value) != expected:
            bench.fail(f"{what}: irq_o {int(dut.irq_o.value)}, expected {expected}")

    for cause in range(defs.NUM_IRQ):
        bit = 1 << cause
        await bench.write(defs.REG_IRQ_ENABLE, 0)
        await bench.write(defs.REG_IRQ_PENDING, 0x3F)
        if await bench.read_value(defs.REG_IRQ_PENDING) != 0:
            bench.fail("pending bits left after W1C of all")
        await provoke(cause)
        pending = await bench.read_value(defs.REG_IRQ_PENDING)
        if not pending & bit:
            bench.fail(f"cause {cause}: pending {pending:#x}, bit not set by its event")
        await irq_after(f"cause {cause} pending, nothing enabled", 0)
        await bench.write(defs.REG_IRQ_PENDING, 0x3F & ~bit)
        pending = await bench.read_value(defs.REG_IRQ_PENDING)
        if pending != bit:
            bench.fail(f"cause {cause}: W1C of the other bits left pending {pending:#x}")
        await bench.write(defs.REG_IRQ_ENABLE, 0x3F & ~bit)
        await irq_after(f"cause {cause} pending, every other cause enabled", 0)
        await bench.write(defs.REG_IRQ_ENABLE, bit)
        await irq_after(f"cause {cause} pending and enabled", 1)
        await bench.write(defs.REG_IRQ_PENDING, 0)
        await irq_after(f"cause {cause}: W1C of nothing", 1)
        await bench.write(defs.REG_IRQ_PENDING, bit)
        await irq_after(f"cause {cause}: W1C of its bit", 0)
        if await bench.read_value(defs.REG_IRQ_PENDING) != 0:
            bench.fail(f"cause {cause}: pending after W1C")
        await provoke(cause)
        await irq_after(f"cause {cause} raised again while enabled", 1)
        cover_irq(cause)
    # An event in the cycle of the W1C of its bit keeps it (the fault's E cycle is the
    # write's S1 cycle).
    await bench.write(defs.REG_IRQ_PENDING, 0x3F)
    await bench.write(defs.REG_IRQ_ENABLE, 1 << defs.IRQ_FAULT)
    await provoke(defs.IRQ_FAULT)
    op = bench.post_write(defs.REG_IRQ_PENDING, 1 << defs.IRQ_FAULT)
    bench.mon.run_script([response_port(6, 0)])
    await bench.settle()
    if not bench.pins[op.accept].rvalid:
        bench.fail("set-up: the W1C and the fault are not in the same cycle")
    pending = await bench.read_value(defs.REG_IRQ_PENDING)
    if pending != 1 << defs.IRQ_FAULT:
        bench.fail(f"FAULT event in the cycle of its W1C: pending {pending:#x}")
    await irq_after("FAULT kept by an event in the W1C cycle", 1)
    # FAULT is the OR of the whole fault vector: REQ_UNSTABLE alone (a pending write whose
    # address changes before its grant) raises it too.
    await bench.write(defs.REG_FAULT_STICKY, 0x3F)
    await bench.write(defs.REG_IRQ_PENDING, 0x3F)
    bench.mon.run_script([PortCycle(req=1, we=1, addr=0x0100, wdata=1, id=0, gnt=0),
                          PortCycle(req=1, we=1, addr=0x0104, wdata=1, id=0, gnt=1)])
    await bench.settle(4)
    if await bench.read_value(defs.REG_FAULT_STICKY) != 1 << defs.REQ_UNSTABLE:
        bench.fail("set-up: REQ_UNSTABLE alone expected")
    pending = await bench.read_value(defs.REG_IRQ_PENDING)
    if pending != 1 << defs.IRQ_FAULT:
        bench.fail(f"REQ_UNSTABLE alone: pending {pending:#x}, expected FAULT only")
    await irq_after("FAULT raised by REQ_UNSTABLE", 1)
    require_coverage("top.irq_cause")


@cocotb.test()
async def sticky_w1c(dut):
    """Fault sticky bits: every kind sets its bit; W1C clears exactly the bits written (one,
    several, none, reserved bits only); a fault in the cycle of its W1C keeps the bit; a
    fault the cycle before it is cleared; the counters are not touched."""
    bench = await new_bench(dut, "sticky_w1c", 84, 40000)
    await bench.command(defs.CMD_DISARM)
    bench.mon.enabled = True
    for kind in FAULT_KINDS:
        bench.mon.inject(kind)
    await bench.run_until(lambda: not bench.mon.pending, 8000, "fault injections")
    await quiesce(bench)
    expected = 0x3F
    sticky = await bench.read_value(defs.REG_FAULT_STICKY)
    if sticky != expected:
        bench.fail(f"sticky {sticky:#x} after one fault of each kind, expected 0x3f")
    counts = [await bench.read_value(defs.REG_FAULT_COUNT0 + k) for k in range(6)]
    for value in (0, 0xFFFF_FFC0, 1 << 3, 1 << 0, 1 << 5, 0x12):
        await bench.write(defs.REG_FAULT_STICKY, value)
        expected &= ~value & 0x3F
        sticky = await bench.read_value(defs.REG_FAULT_STICKY)
        if sticky != expected:
            bench.fail(f"W1C of {value:#x}: sticky {sticky:#x}, expected {expected:#x}")
    if expected != 1 << defs.ID_REUSE:
        bench.fail("set-up: W1C sequence")
    after = [await bench.read_value(defs.REG_FAULT_COUNT0 + k) for k in range(6)]
    if after != counts:
        bench.fail(f"W1C changed the fault counters: {counts} -> {after}")
    # A fault in the S1 cycle of the W1C of its bit: the bit stays set.
    op = bench.post_write(defs.REG_FAULT_STICKY, 1 << defs.ID_REUSE | 1 << defs.ORPHAN_RSP)
    bench.mon.run_script([response_port(3, 0)])
    await bench.settle()
    if not bench.pins[op.accept].rvalid:
        bench.fail("set-up: the W1C and the fault are not in the same cycle")
    sticky = await bench.read_value(defs.REG_FAULT_STICKY)
    if sticky != 1 << defs.ORPHAN_RSP:
        bench.fail(f"ORPHAN_RSP in the cycle of its W1C: sticky {sticky:#x}, expected 0x2")
    # A fault one cycle before the W1C's S1 cycle: cleared.
    bench.mon.run_script([response_port(3, 0)])
    await bench.run(1)
    bench.post_write(defs.REG_FAULT_STICKY, 1 << defs.ORPHAN_RSP)
    await bench.settle()
    sticky = await bench.read_value(defs.REG_FAULT_STICKY)
    if sticky != 0:
        bench.fail(f"ORPHAN_RSP the cycle before its W1C: sticky {sticky:#x}, expected 0")
    count = await bench.read_value(defs.REG_FAULT_COUNT0 + defs.ORPHAN_RSP)
    if count != counts[defs.ORPHAN_RSP] + 2:
        bench.fail(f"ORPHAN_RSP counter {count}, expected {counts[defs.ORPHAN_RSP] + 2}")


@cocotb.test()
async def fault_pin(dut):
    """fault_o: low after reset; high from the second cycle after an enabled fault; low while
    the fault's enable is cleared (the sticky bit stays), high again when it is re-enabled;
    low after W1C and after CLEAR; a disabled checker sets nothing."""
    bench = await new_bench(dut, "fault_pin", 85, 20000)
    await bench.command(defs.CMD_DISARM)
    await bench.settle(4)
    if int(dut.fault_o.value) != 0:
        bench.fail("fault_o high with no fault")
    event = bench.cycle
    bench.mon.run_script([response_port(1, 0)])
    await bench.run(4)
    if bench.output_at(event + 1, 1) != 0 or bench.output_at(event + 2, 1) != 1:
        bench.fail(f"orphan in port cycle {event}: fault_o {bench.output_at(event + 1, 1)} in "
                   f"{event + 1}, {bench.output_at(event + 2, 1)} in {event + 2}, expected 0, 1")
    no_orphan = make_cfg([stage_never()])
    no_orphan.fault_en = 0x3F & ~(1 << defs.ORPHAN_RSP)
    await bench.commit(no_orphan)
    await bench.settle(4)
    if int(dut.fault_o.value) != 0:
        bench.fail("fault_o high with the only sticky fault disabled")
    if await bench.read_value(defs.REG_FAULT_STICKY) != 1 << defs.ORPHAN_RSP:
        bench.fail("disabling a fault changed its sticky bit")
    count = await bench.read_value(defs.REG_FAULT_COUNT0 + defs.ORPHAN_RSP)
    bench.mon.run_script([response_port(2, 0)])
    await bench.settle()
    if await bench.read_value(defs.REG_FAULT_COUNT0 + defs.ORPHAN_RSP) != count:
        bench.fail("a disabled checker counted")
    await bench.write(defs.REG_FAULT_STICKY, 1 << defs.ORPHAN_RSP)
    if await bench.read_value(defs.REG_FAULT_STICKY) != 0:
        bench.fail("W1C of ORPHAN_RSP did not clear it")
    bench.mon.run_script([response_port(2, 0)])
    await bench.settle(4)
    if await bench.read_value(defs.REG_FAULT_STICKY) != 0 or int(dut.fault_o.value):
        bench.fail("a disabled checker set its sticky bit or fault_o")
    await bench.commit(make_cfg([stage_never()]))
    bench.mon.run_script([response_port(2, 0)])
    await bench.settle(4)
    if int(dut.fault_o.value) != 1:
        bench.fail("fault_o low after a re-enabled fault")
    await bench.write(defs.REG_FAULT_STICKY, 1 << defs.ORPHAN_RSP)
    await bench.settle(4)
    if int(dut.fault_o.value) != 0:
        bench.fail("fault_o high after W1C of the only sticky bit")
    bench.mon.run_script([response_port(2, 0)])
    await bench.settle(4)
    if int(dut.fault_o.value) != 1:
        bench.fail("fault_o low after a fault")
    await bench.command(defs.CMD_CLEAR)
    await bench.settle(4)
    if int(dut.fault_o.value) != 0:
        bench.fail("fault_o high after CLEAR")


@cocotb.test()
async def first_fault_record(dut):
    """First-fault record: the fault vector, timestamp, request id, response id and address
    of the first faulting cycle; a later fault leaves it; a CLEAR in the cycle of a fault
    makes that fault the new first."""
    bench = await new_bench(dut, "first_fault_record", 86, 20000)
    await bench.command(defs.CMD_DISARM)
    await clear_log(bench)
    if await bench.read_value(defs.REG_FF_INFO) != 0:
        bench.fail("first-fault record valid after CLEAR")

    async def expect_first(port_cycle, fault, req_id, rsp_id, addr, what):
        want = {defs.REG_FF_INFO: fault | 1 << 31,
                defs.REG_FF_TS: bench.ts_of_port_cycle(port_cycle) & 0xFFFF_FFFF,
                defs.REG_FF_ID: req_id | rsp_id << 8, defs.REG_FF_ADDR: addr}
        for reg, value in want.items():
            got = await bench.read_value(reg)
            if got != value:
                bench.fail(f"{what}: register {reg:#x} {got:#x}, expected {value:#x}")

    event = bench.cycle
    bench.mon.run_script([PortCycle(req=1, we=1, addr=0x1234, wdata=0xCAFE, id=2, gnt=1,
                                    rvalid=1, rsp_id=5, rdata=0)])
    await bench.run(3)
    bench.mon.run_script([PortCycle(req=1, we=1, addr=0x0777, id=6, gnt=1, rvalid=1, rsp_id=1)])
    await bench.settle()
    await expect_first(event, 1 << defs.ORPHAN_RSP, 2, 5, 0x1234, "first of two faults")
    # CLEAR acting in the E cycle of a fault: that fault is the new first.
    op = bench.post_write(defs.REG_COMMAND, defs.CMD_CLEAR)
    bench.mon.run_script([PortCycle(req=1, we=1, addr=0x0ABC, id=7, gnt=1, rvalid=1, rsp_id=3)])
    await bench.settle()
    if bench.pins[op.accept].addr != 0x0ABC:
        bench.fail("set-up: the CLEAR and the fault are not in the same cycle")
    await expect_first(op.accept, 1 << defs.ORPHAN_RSP, 7, 3, 0x0ABC, "fault in the CLEAR cycle")


@cocotb.test()
async def commit_landing_cycle(dut):
    """No mix at a landing: the cycle in which a commit lands is evaluated wholly under the
    old configuration (window bit, comparators, record) and the next one wholly under the new,
    with writes to one address on the port in every cycle around the landing."""
    bench = await new_bench(dut, "commit_landing_cycle", 87, 20000)
    # Stage 0 fires on an in-window write to 0x0100 under the old configuration only.
    old = make_cfg([StageCfg(ctrl_mask=HS_MASK | 1 << CTRL_WIN,
                             ctrl_value=HS_WRITE | 1 << CTRL_WIN, addr_mask=0xFFFF,
                             addr_value=0x0104)], pre_count=512)
    await bench.commit(old)
    await bench.settle()
    await bench.arm()
    await bench.settle()
    new = make_cfg([stage_never()], pre_count=TRACE_DEPTH - 1)
    new.win_lo, new.win_hi = 0x0200, 0x0200
    await bench.write_staged(new)
    await bench.settle()
    op = bench.post_write(defs.REG_COMMAND, defs.CMD_COMMIT)
    bench.mon.run_script([write_port(0x0100)] * 6)
    await bench.settle(4)
    landing = op.s1
    if not bench.model.last.eval_ or bench.model.shadow.state != defs.COMMIT_LANDED:
        bench.fail("set-up: the commit did not land while armed")
    await bench.command(defs.CMD_DISARM)
    status, records = await bench.readout()
    recs = bench.check_capture(status, records, mode0=True)
    by_port = {bench.port_cycle_of(rec.ts): rec for rec in recs}
    # Port cycle op.accept is evaluated in the landing cycle (old window: in), the next one
    # in the first cycle under the new configuration (window 0x0200 only: out).
    for pcyc, want in ((op.accept, 1), (op.accept + 1, 0), (op.accept + 2, 0)):
        rec = by_port[pcyc]
        if rec.win != want or rec.addr != 0x0100 or not rec.req:
            bench.fail(f"landing in E cycle {landing}: record of port cycle {pcyc} win "
                       f"{rec.win}, expected {want}")
    # A landing cycle that fires under the old settings: the fire counts, the next cycle is
    # evaluated under the new configuration and does not fire.
    await bench.commit(old)
    await bench.settle()
    await bench.arm()
    await bench.settle()
    await bench.write_staged(new)
    await bench.settle()
    start = len(bench.trig_pulses)
    op = bench.post_write(defs.REG_COMMAND, defs.CMD_COMMIT)
    bench.mon.run_script([write_port(0x0104)] * 4)
    await bench.settle(4)
    pulses = bench.trig_pulses[start:]
    if pulses != [op.s1 + 1]:
        bench.fail(f"write to 0x0104 in every cycle, commit landing in {op.s1}: trig_o "
                   f"{pulses}, expected only [{op.s1 + 1}] (the landing cycle's fire)")


@cocotb.test()
async def good_commands_no_error(dut):
    """A command with a good code never logs an error nor raises SLAVE_ERROR, also when it
    changes nothing: each of the six codes, with reserved bits set above the code, in the
    states where it acts and where it does nothing."""
    bench = await new_bench(dut, "good_commands_no_error", 88, 20000)
    await bench.write(defs.REG_IRQ_ENABLE, 1 << defs.IRQ_SLAVE_ERROR)
    sequence = [defs.CMD_CLEAR, defs.CMD_CANCEL, defs.CMD_DISARM, defs.CMD_DISARM,
                defs.CMD_SW_TRIGGER, defs.CMD_COMMIT, defs.CMD_COMMIT, defs.CMD_ARM,
                defs.CMD_SW_TRIGGER, defs.CMD_ARM, defs.CMD_CANCEL, defs.CMD_DISARM,
                defs.CMD_CLEAR, defs.CMD_CLEAR]
    for step, code in enumerate(sequence):
        await bench.write(defs.REG_IRQ_PENDING, 0x3F)
        await bench.settle()
        value = code | (0xFFFF_FFF0 if step % 2 else 0)
        await bench.write(defs.REG_COMMAND, value)
        await bench.settle(3)
        pending = await bench.read_value(defs.REG_IRQ_PENDING)
        info = await bench.read_value(defs.REG_SERR_INFO)
        if pending >> defs.IRQ_SLAVE_ERROR & 1 or info != 0 or int(dut.irq_o.value):
            bench.fail(f"command {value:#x} (step {step}): pending {pending:#x}, error log "
                       f"{info:#x}, irq_o {int(dut.irq_o.value)}; a good code logs nothing")


@cocotb.test()
async def grant_low_after_reset(dut):
    """A request presented in the cycle in which rst_ni is released meets a low grant and is
    not accepted: a write there has no effect, a read gets no response, a command does not
    act; the first request after it is taken as usual."""
    bench = await new_bench(dut, "grant_low_after_reset", 89, 10000)
    await bench.settle()
    for we, addr, wdata in ((1, defs.REG_IRQ_ENABLE, 0x3F), (0, defs.REG_MAGIC, 0),
                            (1, defs.REG_COMMAND, defs.CMD_SW_TRIGGER),
                            (1, defs.REG_COMMAND, defs.CMD_DISARM)):
        bench.rst_n = 0
        await bench.run(3)
        bench.rst_n = 1
        bench.master.force = (we, addr, wdata, 5)
        await bench.run(1)
        release = bench.cycle - 1
        if bench.output_at(release, 3) != 0:
            bench.fail(f"slv_gnt_o high in the cycle of the reset release {release}")
        await bench.run(8)
        if bench.trig_pulses:
            bench.fail(f"a command presented with the grant low acted: trig_o {bench.trig_pulses}")
        for reg, value in ((defs.REG_IRQ_ENABLE, 0), (defs.REG_CAPTURE, defs.CAP_PRE),
                           (defs.REG_SERR_INFO, 0), (defs.REG_TRIG_COUNT, 0)):
            got = await bench.read_value(reg)
            if got != value:
                bench.fail(f"request presented with the grant low: register {reg:#x} reads "
                           f"{got:#x}, expected {value:#x}")


@cocotb.test()
async def slave_error_count_saturation(dut):
    """The slave error count saturates at 0xFFFF: 1,000, then 65,540 unmapped writes back to
    back (the simulator runs them without bench code each cycle; the model skips the same
    quiet cycles), the first cause and address kept; one more error keeps the count at
    0xFFFF; CLEAR empties the log."""
    bench = await new_bench(dut, "slave_error_count_saturation", 90, 90000)
    await bench.command(defs.CMD_DISARM)
    await clear_log(bench)
    # A short stretch first: the count is exact and the timestamp agrees with the model.
    await bench.fast_forward(1000, idle_port(), (1, 1, 0x0044, 0xFFFF_FFFF, 0))
    await bench.settle()
    if await bench.read_value(defs.REG_SERR_INFO) != defs.SERR_WR_UNMAPPED | 1000 << 16:
        bench.fail("1000 unmapped writes back to back: the error count is not 1000")
    await bench.read_value(defs.REG_TIMESTAMP)
    burst = defs.EVT_MAX + 5
    await bench.fast_forward(burst, idle_port(), (1, 1, 0x0045, 0xFFFF_FFFF, 0))
    await bench.settle()
    await bench.read_value(defs.REG_TIMESTAMP)
    info = await bench.read_value(defs.REG_SERR_INFO)
    if info != defs.SERR_WR_UNMAPPED | defs.EVT_MAX << 16:
        bench.fail(f"after {burst} unmapped writes: SERR_INFO {info:#x}, expected "
                   f"{defs.SERR_WR_UNMAPPED | defs.EVT_MAX << 16:#x}")
    addr = await bench.read_value(defs.REG_SERR_ADDR)
    if addr != 0x0044:
        bench.fail(f"SERR_ADDR {addr:#x} after the burst, expected 0x44")
    await expect_error(bench, 0x0007, defs.SERR_RD_UNMAPPED)
    await clear_log(bench)
    if await bench.read_value(defs.REG_SERR_INFO) != 0:
        bench.fail("CLEAR left the saturated error count")


@cocotb.test()
async def capture_mode_window_faults(dut):
    """Capture mode 2 writes in-window cycles and every fault cycle, also one outside the
    window: on a quiet port an orphan response and an out-of-window write come before an
    in-window write that fires with P = TRACE_DEPTH; the ring holds the fault cycle and the
    trigger cycle only."""
    bench = await new_bench(dut, "capture_mode_window_faults", 91, 10000)
    cfg = make_cfg([stage_write_to(0x0108)], pre_count=TRACE_DEPTH, capture_mode=2)
    cfg.win_lo, cfg.win_hi = 0x0100, 0x010C
    await bench.commit(cfg)
    await bench.settle()
    await bench.arm()
    await bench.settle()
    start = bench.cycle
    bench.mon.run_script([response_port(4, 0x1234), idle_port(), write_port(0x0200),
                          idle_port(), write_port(0x0108)])
    await bench.run(8)
    if bench.model.trace.state != defs.CAP_DONE:
        bench.fail("set-up: the in-window write did not fire")
    status, records = await bench.readout()
    recs = bench.check_capture(status, records)
    held = [bench.port_cycle_of(rec.ts) for rec in recs]
    if held != [start, start + 4]:
        bench.fail(f"mode 2: records of port cycles {held}, expected [{start}, {start + 4}] "
                   "(the orphan response outside the window, then the trigger)")
    if not recs[0].fault >> defs.ORPHAN_RSP & 1 or recs[0].win or not recs[1].trig:
        bench.fail(f"mode 2: fault record {recs[0]}, trigger record {recs[1]}")


# ------------------------------------------------------------------------------------ first fault
@CoverPoint("top.ff_age", xf=lambda age: age, bins=list(range(defs.WR_TRACK)))
def cover_ff_age(age):
    pass


@CoverPoint("top.time_load", xf=lambda where: where,
            bins=["field_wrap", "word_carry", "time_wrap"])
def cover_time_load(where):
    pass


FF_REGS = ("FF_INFO", "FF_ID", "FF_ADDR", "FF_RSP_INFO", "FF_RD_ADDR", "FF_RDATA",
           "FF_EXP_DATA")


def ff_words(fault, req_id=0, rsp_id=0, addr=0, rsp_valid=0, rsp_hit=0, rsp_exp=0, age=0,
             rd_addr=0, rdata=0, exp_data=0):
    """First-fault registers of a record, by the register map's field positions."""
    put = defs.fields_put
    return {"FF_INFO": put("FF_INFO", FAULT=fault, VALID=1 if fault else 0),
            "FF_ID": put("FF_ID", REQ_ID=req_id, RSP_ID=rsp_id),
            "FF_ADDR": addr,
            "FF_RSP_INFO": put("FF_RSP_INFO", VALID=rsp_valid, HIT=rsp_hit, EXP=rsp_exp,
                               AGE=age),
            "FF_RD_ADDR": rd_addr, "FF_RDATA": rdata, "FF_EXP_DATA": exp_data}


async def read64(bench, low, high):
    """A 64-bit value read low word first, back to back; returns (value, low word's op)."""
    ops = await bench.read_many([low, high])
    for op in ops:
        if op.err:
            bench.fail(f"read of {op.addr:#x} returned an error")
    return ops[0].rdata | ops[1].rdata << 32, ops[0]


async def expect_ff(bench, what, want, time=None):
    """Read every first-fault register; `want` from ff_words(), `time` the 64-bit time of the
    fault's E cycle (0 for an empty record)."""
    for name in FF_REGS:
        got = await bench.read_value(getattr(defs, "REG_" + name))
        if got != want[name]:
            bench.fail(f"{what}: REG_{name} {got:#x}, expected {want[name]:#x}")
    if time is not None:
        got, _ = await read64(bench, defs.REG_FF_TS, defs.REG_FF_TS_HI)
        if got != time:
            bench.fail(f"{what}: first-fault time {got:#x}, expected {time:#x}")


async def load_time(bench, value):
    """Load the time base with `value` (low word, then the high word that loads it); returns
    the first cycle whose time is `value`."""
    bench.post_write(defs.REG_TIME_LOAD_LO, value & 0xFFFF_FFFF)
    op = await bench.write(defs.REG_TIME_LOAD_HI, value >> 32)
    await bench.run(2)
    if bench.time_of(op.s1 + 1) != value:
        bench.fail("set-up: the bench's time account missed the load")
    return op.s1 + 1


def stale_script(addr, old, new, others, rid):
    """Two writes to `addr` (old, then new), `others` writes to other addresses, a read of
    `addr` granted after all of them, and its response carrying the older write's data.
    Returns (script, index of the response cycle in it)."""
    script = [write_port(addr, old, 1), idle_port(), write_port(addr, new, 2)]
    script += [write_port(0x0200 + k, 0x0BAD_0000 + k, 3) for k in range(others)]
    script += [read_port(addr, rid), idle_port(), idle_port(), response_port(rid, old)]
    return script, len(script) - 1


@cocotb.test()
async def stale_read_first_fault(dut):
    """The stale read: two writes to one address, a read granted after both, the memory
    returning the older write's data. RAW_MISMATCH fires; the trigger record is in the ring
    (read out); the first-fault registers give the read's address and id, the newest write's
    data as expected, the older data as returned, the age of the newest write, and the
    time. Then the first-fault record at every history age 0 .. WR_TRACK-1."""
    bench = await new_bench(dut, "stale_read_first_fault", 92, 30000)
    addr, old, new, rid, others = 0x0104, 0x1111_0001, 0x2222_0002, 5, 2
    await load_time(bench, (0x0000_0003 << 32) | 0xFFFF_F000)
    cfg = make_cfg([StageCfg(fault_mask=1 << defs.RAW_MISMATCH)], pre_count=TRACE_DEPTH - 8)
    await bench.commit(cfg)
    await bench.settle()
    await clear_log(bench)
    await bench.arm()
    await bench.settle()
    script, rsp_at = stale_script(addr, old, new, others, rid)
    start = bench.cycle
    bench.mon.run_script(script)
    await bench.run(len(script) + 4)
    event = start + rsp_at
    pulses = [c for c in bench.trig_pulses if c >= start]
    if pulses != [event + 2]:
        bench.fail(f"stale response in port cycle {event}: trig_o {pulses}, expected "
                   f"[{event + 2}]")
    await bench.run_until(lambda: bench.model.trace.state == defs.CAP_DONE, 40, "DONE")
    status, recs = await capture_and_check(bench)
    marked = [r for r, rec in enumerate(recs) if rec.trig]
    if not marked:
        bench.fail("no trigger record in the ring")
    trig = recs[marked[-1]]
    if bench.port_cycle_of(trig.ts) != event or not trig.rvalid or trig.rsp_id != rid or \
            trig.rdata != old or not trig.fault >> defs.RAW_MISMATCH & 1:
        bench.fail(f"trigger record {trig}: expected the response of port cycle {event}, id "
                   f"{rid}, data {old:#x}, RAW_MISMATCH")
    by_port = {bench.port_cycle_of(rec.ts): rec for rec in recs}
    read_rec = by_port.get(start + rsp_at - 3)
    if read_rec is None or not (read_rec.req and read_rec.gnt and not read_rec.we
                                and read_rec.addr == addr and read_rec.id == rid):
        bench.fail(f"the stale read's grant is not in the ring: {read_rec}")
    want = ff_words(1 << defs.RAW_MISMATCH, req_id=0, rsp_id=rid, addr=0, rsp_valid=1,
                    rsp_hit=1, rsp_exp=1, age=others, rd_addr=addr, rdata=old, exp_data=new)
    await expect_ff(bench, "stale read", want, time=bench.ts_of_port_cycle(event))
    cover_ff_age(others)
    # The first-fault record at every age of the newest matching write.
    await bench.command(defs.CMD_DISARM)
    for age in range(defs.WR_TRACK):
        await clear_log(bench)
        script, rsp_at = stale_script(addr + 4, old ^ age, new ^ age, age, 3)
        start = bench.cycle
        bench.mon.run_script(script)
        await bench.settle(len(script) + 4)
        want = ff_words(1 << defs.RAW_MISMATCH, rsp_id=3, rsp_valid=1, rsp_hit=1, rsp_exp=1,
                        age=age, rd_addr=addr + 4, rdata=old ^ age, exp_data=new ^ age)
        await expect_ff(bench, f"stale read at age {age}", want,
                        time=bench.ts_of_port_cycle(start + rsp_at))
        cover_ff_age(age)
    require_coverage("top.ff_age")


@cocotb.test()
async def stale_read_pushed_out(dut):
    """A read whose matching write was pushed out of the history (WR_TRACK later writes) has
    no expectation: wrong data raises nothing, no fire, an empty first-fault record; with one
    write fewer the same read is checked and fires."""
    bench = await new_bench(dut, "stale_read_pushed_out", 93, 20000)
    await bench.command(defs.CMD_DISARM)
    await clear_log(bench)
    await bench.commit(make_cfg([StageCfg(fault_mask=0x3F)], pre_count=TRACE_DEPTH))
    for others, fires in ((defs.WR_TRACK - 1, True), (defs.WR_TRACK, False),
                          (defs.WR_TRACK + 3, False)):
        await clear_log(bench)
        await bench.arm()
        await bench.settle()
        script = [write_port(0x0108, 0x5555_0000, 1)]
        script += [write_port(0x0300 + k, k, 2) for k in range(others)]
        script += [read_port(0x0108, 6), idle_port(), response_port(6, 0x5555_0001)]
        start = bench.cycle
        bench.mon.run_script(script)
        await bench.settle(len(script) + 4)
        pulses = [c for c in bench.trig_pulses if c >= start]
        sticky = await bench.read_value(defs.REG_FAULT_STICKY)
        info = await bench.read_value(defs.REG_FF_INFO)
        if fires:
            if pulses != [start + len(script) + 1] or sticky != 1 << defs.RAW_MISMATCH:
                bench.fail(f"matching write {others} writes back: trig_o {pulses}, sticky "
                           f"{sticky:#x}, expected a RAW_MISMATCH fire")
        elif pulses or sticky or info:
            bench.fail(f"matching write pushed out by {others} writes: trig_o {pulses}, sticky "
                       f"{sticky:#x}, FF_INFO {info:#x}: expected no fault")
        await bench.command(defs.CMD_DISARM)
        await bench.settle()


@cocotb.test()
async def orphan_first_fault_fields(dut):
    """An orphan response's first-fault record: rsp_hit 0, read address, expectation and age
    0, the response's id and data, and the request channel's granted write of the same cycle;
    a tracked read with an expectation outstanding meanwhile leaks nothing into it. CLEAR
    then empties every first-fault register, the time included."""
    bench = await new_bench(dut, "orphan_first_fault_fields", 94, 20000)
    await bench.command(defs.CMD_DISARM)
    await load_time(bench, 0x0123_4567_89AB_0000)
    await clear_log(bench)
    start = bench.cycle
    bench.mon.run_script([write_port(0x0110, 0x7777_7777, 1), read_port(0x0110, 2),
                          PortCycle(req=1, we=1, addr=0x0123, wdata=0x4444, id=4, gnt=1,
                                    rvalid=1, rsp_id=6, rdata=0xC0FF_EE00),
                          response_port(2, 0x7777_7777)])
    await bench.settle(8)
    want = ff_words(1 << defs.ORPHAN_RSP, req_id=4, rsp_id=6, addr=0x0123, rsp_valid=1,
                    rdata=0xC0FF_EE00)
    await expect_ff(bench, "orphan", want, time=bench.ts_of_port_cycle(start + 2))
    if await bench.read_value(defs.REG_FAULT_STICKY) != 1 << defs.ORPHAN_RSP:
        bench.fail("the tracked read's matching response raised a fault")
    await clear_log(bench)
    await expect_ff(bench, "after CLEAR", ff_words(0), time=0)


# ------------------------------------------------------------------------------ history filter
@CoverPoint("top.history.write_entry", xf=lambda how: how,
            bins=["unfiltered", "window", "hit", "left_out"])
def cover_write_entry(how):
    pass


RAW_BIT = 1 << defs.RAW_MISMATCH


def filter_cfg(raw_win_only, win_lo, win_hi):
    """The reset configuration with the history filter and the window changed."""
    cfg = Config.default()
    cfg.raw_win_only, cfg.win_lo, cfg.win_hi = raw_win_only, win_lo, win_hi
    return cfg


async def commit_landed(bench, cfg, what):
    """Stage `cfg`, COMMIT and settle; the commit must have landed with the filter and the
    window in the active copy (words from the register map)."""
    await bench.commit(cfg)
    await bench.settle()
    status = await bench.read_value(defs.REG_COMMIT_STATUS)
    if status & 7 != defs.COMMIT_LANDED:
        bench.fail(f"{what}: commit state {status & 7}, expected LANDED")
    words = reset_cfg_words()
    words[0x00] |= cfg.raw_win_only << 4
    words[0x03], words[0x04] = cfg.win_lo, cfg.win_hi
    for off in (0x00, 0x03, 0x04):
        got = await bench.read_value(defs.REG_CFG_ACTIVE_BASE + off)
        if got != words[off]:
            bench.fail(f"{what}: active word {off:#x} {got:#x}, expected {words[off]:#x}")


async def expect_no_fault(bench, since, what):
    """No fault since port cycle `since`: no trig_o pulse (reset trigger set: any fault
    fires), every counter 0, no sticky bit, fault_o low, an empty first-fault record."""
    await bench.settle(4)
    pulses = [c for c in bench.trig_pulses if c >= since]
    if pulses:
        bench.fail(f"{what}: trig_o in cycles {pulses}, expected none")
    for code in range(6):
        count = await bench.read_value(defs.REG_FAULT_COUNT0 + code)
        if count:
            bench.fail(f"{what}: REG_FAULT_COUNT{code} {count}, expected 0")
    for reg, name in ((defs.REG_FAULT_STICKY, "REG_FAULT_STICKY"),
                      (defs.REG_TRIG_COUNT, "REG_TRIG_COUNT")):
        value = await bench.read_value(reg)
        if value:
            bench.fail(f"{what}: {name} {value:#x}, expected 0")
    if int(bench.dut.fault_o.value):
        bench.fail(f"{what}: fault_o high")
    await expect_ff(bench, what, ff_words(0), time=0)


async def expect_stale(bench, event, rid, addr, returned, expected, what, count=1):
    """The response of port cycle `event` is the first RAW_MISMATCH: trig_o two cycles later,
    the counter, the sticky bit, fault_o, and the first-fault record with the newest write's
    data as the expectation."""
    await bench.settle(4)
    pulses = [c for c in bench.trig_pulses if c >= event]
    if pulses[:1] != [event + 2]:
        bench.fail(f"{what}: stale response in port cycle {event}: trig_o {pulses}, expected "
                   f"[{event + 2}]")
    got = await bench.read_value(defs.REG_FAULT_COUNT0 + defs.RAW_MISMATCH)
    if got != count:
        bench.fail(f"{what}: REG_FAULT_COUNT4 {got}, expected {count}")
    sticky = await bench.read_value(defs.REG_FAULT_STICKY)
    if sticky != RAW_BIT or not int(bench.dut.fault_o.value):
        bench.fail(f"{what}: sticky {sticky:#x} fault_o {int(bench.dut.fault_o.value)}, "
                   "expected RAW_MISMATCH and fault_o high")
    want = ff_words(RAW_BIT, rsp_id=rid, rsp_valid=1, rsp_hit=1, rsp_exp=1, age=0,
                    rd_addr=addr, rdata=returned, exp_data=expected)
    await expect_ff(bench, what, want, time=bench.ts_of_port_cycle(event))


async def filter_commit_case(dut, name, seed, answer):
    """From reset: a write to 0x0800 enters the history; a commit turns raw_win_only on with
    the window at 0x1000-0x1FFF; a second write to 0x0800 (outside the window) and, the cycle
    after, a read of 0x0800 with id 3, answered with `answer` three cycles later. Returns the
    bench and the answer's port cycle."""
    bench = await new_bench(dut, name, seed, 20000)
    start = bench.cycle
    bench.mon.run_script([write_port(0x0800, 0x1111, 1)])
    await bench.run(3)
    await commit_landed(bench, filter_cfg(1, 0x1000, 0x1FFF), "raw_win_only on")
    if bench.model.seq.stage or bench.model.trace.state != defs.CAP_PRE:
        bench.fail("set-up: the reset trigger set is no longer idle and armed")
    window = bench.cycle
    bench.mon.run_script([write_port(0x0800, 0x2222, 2), read_port(0x0800, 3), idle_port(),
                          idle_port(), response_port(3, answer)])
    await bench.run(5)
    return bench, start, window + 4


@cocotb.test()
async def raw_filter_commit_newest_data(dut):
    """A commit that turns raw_win_only on keeps the history; the write outside the new window
    to an address with an entry still enters, so the read that returns its data (the newest
    write's) raises nothing: no RAW_MISMATCH, counter 0, no sticky bit, no trig_o pulse under
    the reset trigger set, no first-fault record."""
    bench, start, _ = await filter_commit_case(dut, "raw_filter_commit_newest_data", 101,
                                               0x2222)
    await expect_no_fault(bench, start, "newest data after the filter change")


@cocotb.test()
async def raw_filter_commit_stale_data(dut):
    """The same sequence with the memory returning the overwritten data 0x1111: RAW_MISMATCH,
    with 0x2222 (the newest write, age 0) as the expectation in the first-fault record."""
    bench, _, event = await filter_commit_case(dut, "raw_filter_commit_stale_data", 102,
                                               0x1111)
    await expect_stale(bench, event, 3, 0x0800, 0x1111, 0x2222, "stale data after the filter "
                       "change")


@cocotb.test()
async def raw_window_move_keeps_newest(dut):
    """raw_win_only on throughout; a write inside the window enters, a commit moves the window
    away from its address, and a later write to it still enters: its data passes and the
    older data is RAW_MISMATCH with the newest write as the expectation. A write outside the
    window to an address without an entry stays out (its read is not checked)."""
    bench = await new_bench(dut, "raw_window_move_keeps_newest", 103, 20000)
    start = bench.cycle
    await commit_landed(bench, filter_cfg(1, 0x0800, 0x0FFF), "window at 0x0800")
    bench.mon.run_script([write_port(0x0800, 0xAAAA_0001, 1)])
    await bench.run(3)
    await commit_landed(bench, filter_cfg(1, 0x1000, 0x1FFF), "window moved to 0x1000")
    bench.mon.run_script([write_port(0x0800, 0xBBBB_0002, 2), idle_port(),
                          write_port(0x0900, 0xCCCC_0003, 3), read_port(0x0800, 2),
                          read_port(0x0900, 5), response_port(5, 0xDEAD_0000), idle_port(),
                          response_port(2, 0xBBBB_0002)])
    await bench.run(9)
    await expect_no_fault(bench, start, "newest data after the window moved")
    await bench.command(defs.CMD_CLEAR)
    event = bench.cycle
    bench.mon.run_script([read_port(0x0800, 4), idle_port(), response_port(4, 0xAAAA_0001)])
    await bench.run(3)
    await expect_stale(bench, event + 2, 4, 0x0800, 0xAAAA_0001, 0xBBBB_0002,
                       "older data after the window moved")


# Addresses of the random run inside and outside its windows, and the windows: around, below
# and above them, one address, empty and the full range.
FILTER_ADDRS = [0x0800, 0x0801, 0x0802, 0x0900, 0x1000, 0x1001, 0x1FFF, 0x2000, 0x8000]
FILTER_WINDOWS = ((0x1000, 0x1FFF), (0x0800, 0x0FFF), (0x0800, 0x0801), (0x0802, 0x1000),
                  (0x1001, 0x1001), (0x1000, 0x0FFF), (0x0000, 0xFFFF))


@cocotb.test()
async def raw_filter_random(dut):
    """Random writes, reads and out-of-order answers on a few addresses inside and outside the
    windows, with COMMITs that flip raw_win_only and move the window during the traffic and
    now and then a stale answer (an older write's data or a flipped bit). The whole block is
    compared with the model every cycle; trig_o fires on RAW_MISMATCH only (re-armed when the
    capture stops) and REG_FAULT_COUNT4 is polled back to back, so the design's RAW_MISMATCH
    of every cycle is compared; the first-fault record is read and cleared at intervals and
    must name a stale answer. An answer with the newest granted write's data is never
    RAW_MISMATCH, and no other fault is raised."""
    cycles = int(cocotb.plusargs.get("top_filter_cycles", "8000"))
    bench = await new_bench(dut, "raw_filter_random", 104, cycles + 3000)
    rng = bench.rng
    mon = MonAgent(random.Random(105), addrs=FILTER_ADDRS)
    mon.p_stale_old = 0.7
    mon.rsp_log = []
    bench.mon = mon
    cfg = filter_cfg(0, 0x0000, 0xFFFF)
    cfg.stages[0] = StageCfg(fault_mask=RAW_BIT, repeat_count=1)
    cfg.pre_count = 0
    await bench.commit(cfg)
    await bench.settle()
    await bench.arm()
    stale = {c for c, kind in mon.injected if kind == "RAW_MISMATCH"}
    entered_by = {}
    read_entry = {}
    tally = {"fresh_by": {}, "flagged": 0, "rearm": None}

    def watch(cycle):
        # The E cycle evaluated in `cycle` holds the port cycle before it.
        order = bench.model.bank.order
        rec = bench.model.tap.last
        fault = bench.model.last.fault
        stale.update(c for c, kind in mon.injected[-2:] if kind == "RAW_MISMATCH")
        if fault & ~RAW_BIT:
            bench.fail(f"legal traffic raised fault vector {fault:#x}")
        if fault & RAW_BIT:
            if cycle - 1 not in stale:
                bench.fail(f"the answer of port cycle {cycle - 1} carries the newest granted "
                           "write's data and raised RAW_MISMATCH")
            tally["flagged"] += 1
        elif order.retired is not None and order.checked:
            how = read_entry.get(rec.rsp_id)
            tally["fresh_by"][how] = tally["fresh_by"].get(how, 0) + 1
        if order.hit_age is not None and order.hit_age >= 0:
            read_entry[rec.id] = entered_by.get(rec.addr)
        if order.write_entry is not None:
            cover_write_entry(order.write_entry)
            if order.write_entry != "left_out":
                entered_by[rec.addr] = order.write_entry
        # Re-arm a stopped capture; poll the RAW_MISMATCH counter back to back.
        rearm = tally["rearm"]
        if bench.model.trace.state == defs.CAP_DONE and (
                rearm is None or (rearm.accept is not None and rearm.s1 < cycle)):
            tally["rearm"] = bench.post_write(defs.REG_COMMAND, defs.CMD_ARM)
        if not bench.master.queue:
            bench.post_read(defs.REG_FAULT_COUNT0 + defs.RAW_MISMATCH)

    bench.hooks.append(watch)
    mon.enabled = True
    checked_records = 0
    next_record = bench.cycle + 500
    end = bench.cycle + cycles
    while bench.cycle < end:
        if rng.random() < 0.03 and not mon.pending:
            mon.inject("RAW_MISMATCH")
        if rng.random() < 0.02:
            change = bench.model.shadow.active.copy()
            if rng.random() < 0.5:
                change.raw_win_only ^= 1
            change.win_lo, change.win_hi = rng.choice(FILTER_WINDOWS)
            await bench.commit(change)
        if bench.cycle >= next_record:
            checked_records += await check_stale_record(bench, mon)
            next_record = bench.cycle + 500
        await bench.run(rng.randint(1, 6))
    await quiesce(bench)
    bench.hooks.remove(watch)
    await bench.settle()
    checked_records += await check_stale_record(bench, mon)
    fresh_by = tally["fresh_by"]
    dut._log.info("raw filter random: %d cycles, %d stale answers flagged, checked answers "
                  "with the newest data by how the write entered %s, %d first-fault records "
                  "checked", bench.cycle, tally["flagged"], fresh_by, checked_records)
    if not (tally["flagged"] and fresh_by.get("hit") and checked_records):
        bench.fail(f"the run missed a case: {tally['flagged']} flagged, fresh answers "
                   f"{fresh_by}, {checked_records} first-fault records")
    require_coverage("top.history.write_entry")


async def check_stale_record(bench, mon):
    """Read the first-fault record (each register compared with the model as it is read); a
    RAW_MISMATCH record must name a stale answer of the agent: its id and read address, the
    newest write's data at the read's grant as the expectation, the other data as returned.
    CLEAR afterwards. Returns 1 when a RAW_MISMATCH record was checked."""
    info = await bench.read_value(defs.REG_FF_INFO)
    checked = 0
    if info >> 31 and info & RAW_BIT:
        ts, _ = await read64(bench, defs.REG_FF_TS, defs.REG_FF_TS_HI)
        rsp_id = (await bench.read_value(defs.REG_FF_ID)) >> 8 & 0xFF
        rd_addr = await bench.read_value(defs.REG_FF_RD_ADDR)
        rdata = await bench.read_value(defs.REG_FF_RDATA)
        exp_data = await bench.read_value(defs.REG_FF_EXP_DATA)
        answers = [entry for entry in mon.rsp_log if bench.ts_of_port_cycle(entry[0]) == ts]
        if len(answers) != 1:
            bench.fail(f"first-fault time {ts:#x} names no single answer of the agent")
        _, rid, addr, newest, returned = answers[0]
        if (rsp_id, rd_addr, exp_data, rdata) != (rid, addr, newest, returned) or \
                returned == newest:
            bench.fail(f"first-fault record: id {rsp_id} address {rd_addr:#x} expected "
                       f"{exp_data:#x} returned {rdata:#x}; the agent answered id {rid} at "
                       f"{addr:#x} with {returned:#x}, the newest write's data {newest:#x}")
        checked = 1
    await bench.command(defs.CMD_CLEAR)
    await bench.run(2)
    return checked


# ------------------------------------------------------------------------------------ time base
@cocotb.test()
async def time_base_loads(dut):
    """REG_TIME_LOAD_LO then REG_TIME_LOAD_HI loads the time base at the end of the high
    write's S1 cycle; it counts on from the value: loads near the record field's wrap
    (2**28), near a carry into the high word (2**32) and near 2**64 (wrap to 0), each read
    back as low-high pairs against the bench's own account of the time."""
    bench = await new_bench(dut, "time_base_loads", 95, 20000)
    ts_bits = 1 << defs.TS_W
    for where, value in (("field_wrap", (0x0000_0007 << 32) | (ts_bits - 12)),
                         ("word_carry", (0x1234_5678 << 32) | 0xFFFF_FFF4),
                         ("time_wrap", defs.TIME_MASK - 11)):
        first = await load_time(bench, value)
        crossed = False
        for _ in range(8):
            got, op = await read64(bench, defs.REG_TIMESTAMP, defs.REG_TIMESTAMP_HI)
            want = bench.time_of(op.s1)
            if got != want:
                bench.fail(f"{where}: time read in S1 cycle {op.s1}: {got:#x}, expected "
                           f"{want:#x} (loaded {value:#x} for cycle {first})")
            crossed = crossed or {"field_wrap": want >> defs.TS_W != value >> defs.TS_W,
                                  "word_carry": want >> 32 != value >> 32,
                                  "time_wrap": want < value}[where]
        if not crossed:
            bench.fail(f"{where}: the reads did not cross the wrap")
        cover_time_load(where)
    # Reset returns the time base to 0.
    await bench.reset(3)
    op = await bench.read(defs.REG_TIMESTAMP)
    if op.rdata != op.s1 - bench.release_cycle:
        bench.fail(f"time after reset {op.rdata:#x}, expected {op.s1 - bench.release_cycle}")
    require_coverage("top.time_load")


@cocotb.test()
async def time_atomic_read_carry(dut):
    """The atomic read across a low-word carry: REG_TIMESTAMP read just before the carry and
    REG_TIMESTAMP_HI after it give the time of the low read's S1 cycle (the high word of
    before the carry); the high word alone reads the latch, not the running time. The same
    for the trigger time: a fire between the two reads does not tear the pair."""
    bench = await new_bench(dut, "time_atomic_read_carry", 96, 20000)
    for before in (0, 1, 3):
        await load_time(bench, (0x0000_00AB << 32) | (0xFFFF_FFFF - before - 10))
        # The low read's S1 cycle is `before` cycles before the carry, the high read's after.
        await bench.run_until(lambda: bench.time_of(bench.cycle + 1) & 0xFFFF_FFFF ==
                              0xFFFF_FFFF - before, 40, "the cycle before the carry")
        op_lo = bench.post_read(defs.REG_TIMESTAMP)
        await bench.run_until(lambda: op_lo.accept is not None, 20, "low read accepted")
        await bench.run(before)
        op_hi = bench.post_read(defs.REG_TIMESTAMP_HI)
        await bench.run_until(lambda: op_hi.done, 40, "high read")
        t_lo = bench.time_of(op_lo.s1)
        if (t_lo >> 32) + 1 != bench.time_of(op_hi.s1) >> 32:
            bench.fail(f"set-up: no carry between S1 {op_lo.s1} and S1 {op_hi.s1}")
        got = op_lo.rdata | op_hi.rdata << 32
        if got != t_lo:
            bench.fail(f"pair across the carry: {got:#x}, expected {t_lo:#x}")
        again = await bench.read_value(defs.REG_TIMESTAMP_HI)
        if again != t_lo >> 32:
            bench.fail(f"high word alone {again:#x}: expected the latch {t_lo >> 32:#x}")
        got, op = await read64(bench, defs.REG_TIMESTAMP, defs.REG_TIMESTAMP_HI)
        if got != bench.time_of(op.s1):
            bench.fail(f"pair after the carry: {got:#x}, expected {bench.time_of(op.s1):#x}")
    # Trigger time: a fire at a time before a carry, its low word read, a second fire after
    # the carry, then the high word: still the first fire's.
    await bench.commit(make_cfg([stage_never()], pre_count=1))
    await load_time(bench, (0x0000_0CDE << 32) | (0xFFFF_FFFF - 40))
    await bench.arm()
    sw1 = await bench.command(defs.CMD_SW_TRIGGER)
    await bench.settle()
    op_lo = await bench.read(defs.REG_TRIG_TS)
    await bench.run_until(lambda: bench.time_of(bench.cycle) >> 32 != 0xCDE, 80, "carry")
    sw2 = await bench.command(defs.CMD_SW_TRIGGER)
    await bench.settle()
    hi = await bench.read_value(defs.REG_TRIG_TS_HI)
    first_fire = bench.time_of(sw1.s1)
    if op_lo.rdata | hi << 32 != first_fire:
        bench.fail(f"trigger time pair torn by a later fire: {op_lo.rdata | hi << 32:#x}, "
                   f"expected {first_fire:#x}")
    got, _ = await read64(bench, defs.REG_TRIG_TS, defs.REG_TRIG_TS_HI)
    if got != bench.time_of(sw2.s1):
        bench.fail(f"trigger time {got:#x}, expected the last fire's {bench.time_of(sw2.s1):#x}")


@cocotb.test()
async def times_in_full(dut):
    """Trigger, first-fault and slave-error times read in full (64 bits) against the bench's
    time account, with a nonzero high word and across a carry; the first-fault and
    slave-error times read 0 while their records are empty; CLEAR and ARM keep the trigger
    time."""
    bench = await new_bench(dut, "times_in_full", 97, 20000)
    await bench.command(defs.CMD_DISARM)
    await clear_log(bench)
    for what, low, high in (("first-fault", defs.REG_FF_TS, defs.REG_FF_TS_HI),
                            ("slave-error", defs.REG_SERR_TS, defs.REG_SERR_TS_HI)):
        got, _ = await read64(bench, low, high)
        if got:
            bench.fail(f"{what} time {got:#x} while the record is empty")
    await bench.commit(make_cfg([StageCfg(fault_mask=0x3F)], pre_count=TRACE_DEPTH))
    await load_time(bench, 0xDEAD_BEEF_FFFF_FFC0)
    await bench.arm()
    await bench.settle()
    event = bench.cycle
    bench.mon.run_script([response_port(3, 0x1234)])
    await bench.run(64)
    bad = await bench.read(0x0044)
    if not bad.err:
        bench.fail("set-up: the unmapped read was answered")
    await bench.settle()
    fire_time = bench.ts_of_port_cycle(event)
    for what, low, high, want in (
            ("trigger", defs.REG_TRIG_TS, defs.REG_TRIG_TS_HI, fire_time),
            ("first-fault", defs.REG_FF_TS, defs.REG_FF_TS_HI, fire_time),
            ("slave-error", defs.REG_SERR_TS, defs.REG_SERR_TS_HI, bench.time_of(bad.s1))):
        got, _ = await read64(bench, low, high)
        if got != want:
            bench.fail(f"{what} time {got:#x}, expected {want:#x}")
    if fire_time >> 32 == bench.time_of(bad.s1) >> 32:
        bench.fail("set-up: the slave error is not after the carry")
    # A load changes no captured time.
    await load_time(bench, 0x0000_0000_0000_0100)
    for what, low, high, want in (
            ("trigger", defs.REG_TRIG_TS, defs.REG_TRIG_TS_HI, fire_time),
            ("first-fault", defs.REG_FF_TS, defs.REG_FF_TS_HI, fire_time),
            ("slave-error", defs.REG_SERR_TS, defs.REG_SERR_TS_HI, bench.time_of(bad.s1))):
        got, _ = await read64(bench, low, high)
        if got != want:
            bench.fail(f"{what} time {got:#x} after a load, expected {want:#x} (kept)")
    await clear_log(bench)
    for what, low, high in (("first-fault", defs.REG_FF_TS, defs.REG_FF_TS_HI),
                            ("slave-error", defs.REG_SERR_TS, defs.REG_SERR_TS_HI)):
        got, _ = await read64(bench, low, high)
        if got:
            bench.fail(f"{what} time {got:#x} after CLEAR")
    # CLEAR and ARM keep the trigger time.
    for command in (None, defs.CMD_ARM):
        if command is not None:
            await bench.command(command)
            await bench.settle()
        got, _ = await read64(bench, defs.REG_TRIG_TS, defs.REG_TRIG_TS_HI)
        if got != fire_time:
            bench.fail(f"trigger time {got:#x} after {'ARM' if command else 'CLEAR'}, "
                       f"expected {fire_time:#x} (kept)")


def rebuild_times(stamps, anchor_index, anchor_time, ts_w):
    """The specification's rule: from one record whose full time is known, each neighbour's
    time is the nearest one (earlier for older records) with its own low ts_w bits."""
    period = 1 << ts_w
    times = [None] * len(stamps)
    times[anchor_index] = anchor_time
    for r in range(anchor_index - 1, -1, -1):
        step = (times[r + 1] - stamps[r]) % period or period
        times[r] = (times[r + 1] - step) & defs.TIME_MASK
    for r in range(anchor_index + 1, len(stamps)):
        step = (stamps[r] - times[r - 1]) % period or period
        times[r] = (times[r - 1] + step) & defs.TIME_MASK
    return times


@cocotb.test()
async def record_times_rebuilt(dut):
    """A capture across the record field's wrap (time[27:0] wraps inside the window): every
    record's full 64-bit time rebuilt from the trigger time by the specification's rule
    equals the bench's own time of its E cycle, bit-exact. Without a trigger (DISARM in PRE)
    the anchor is REG_TIMESTAMP read in DONE."""
    bench = await new_bench(dut, "record_times_rebuilt", 98, 30000)
    ts_bits = 1 << defs.TS_W
    await bench.command(defs.CMD_DISARM)
    await bench.commit(make_cfg([stage_never()], pre_count=512))
    await bench.settle()
    bench.mon.enabled = True
    bench.clear_logs()
    await load_time(bench, (0x0000_0042 << 32) | (ts_bits - 400))
    await bench.arm()
    await bench.run(700)
    await bench.command(defs.CMD_SW_TRIGGER)
    await bench.run_until(lambda: bench.model.trace.state == defs.CAP_DONE, 1200, "DONE")
    bench.mon.enabled = False
    status, recs = await capture_and_check(bench)
    stamps = [rec.ts for rec in recs]
    if not any(b < a for a, b in zip(stamps, stamps[1:])):
        bench.fail("set-up: the record field does not wrap inside the window")
    anchor = max(r for r, rec in enumerate(recs) if rec.trig)
    trig_time, _ = await read64(bench, defs.REG_TRIG_TS, defs.REG_TRIG_TS_HI)
    rebuilt = rebuild_times(stamps, anchor, trig_time, defs.TS_W)
    for r, rec in enumerate(recs):
        want = bench.ts_of_port_cycle(bench.port_cycle_of(rec.ts))
        if rebuilt[r] != want:
            bench.fail(f"record {r}: rebuilt time {rebuilt[r]:#x}, its E cycle's time "
                       f"{want:#x} (trigger time {trig_time:#x}, anchor record {anchor})")
    # No trigger: DISARM in PRE, the anchor is the time read in DONE.
    await quiesce(bench)
    bench.clear_logs()
    await load_time(bench, (0x0000_0043 << 32) | (ts_bits - 100))
    await bench.arm()
    bench.mon.enabled = True
    await bench.run(300)
    await bench.command(defs.CMD_DISARM)
    bench.mon.enabled = False
    status, recs = await capture_and_check(bench)
    now, _ = await read64(bench, defs.REG_TIMESTAMP, defs.REG_TIMESTAMP_HI)
    stamps = [rec.ts for rec in recs]
    newest = (now - ((now - stamps[-1]) % ts_bits or ts_bits)) & defs.TIME_MASK
    rebuilt = rebuild_times(stamps, len(stamps) - 1, newest, defs.TS_W)
    for r, rec in enumerate(recs):
        want = bench.ts_of_port_cycle(bench.port_cycle_of(rec.ts))
        if rebuilt[r] != want:
            bench.fail(f"no trigger, record {r}: rebuilt {rebuilt[r]:#x}, expected {want:#x}")
    if not any(b < a for a, b in zip(stamps, stamps[1:])):
        bench.fail("set-up: the record field does not wrap inside the second window")


# ------------------------------------------------------------------------------------ load word
async def expect_load_lo(bench, value, what):
    """REG_TIME_LOAD_LO reads `value`, the word last written to it, as the model holds it."""
    got = await bench.read_value(defs.REG_TIME_LOAD_LO)
    held = bench.model.slave.time_load_lo
    if got != value or held != value:
        bench.fail(f"{what}: REG_TIME_LOAD_LO reads {got:#x} (model {held:#x}), expected "
                   f"{value:#x}")


async def expect_time_from(bench, load_op, value, what):
    """The time base, read as a low-high pair, counts on from `value` loaded by the
    REG_TIME_LOAD_HI write `load_op` (the cycle after its S1 cycle holds `value`)."""
    got, op = await read64(bench, defs.REG_TIMESTAMP, defs.REG_TIMESTAMP_HI)
    want = (value + op.s1 - load_op.s1 - 1) & defs.TIME_MASK
    if got != want:
        bench.fail(f"{what}: time read in S1 cycle {op.s1}: {got:#x}, expected {want:#x} "
                   f"(loaded {value:#x} by the write with S1 cycle {load_op.s1})")


@cocotb.test()
async def time_load_lo_register(dut):
    """REG_TIME_LOAD_LO: every written value reads back (all ones, zero, alternating bits,
    each single bit, random words); reads of it and of every other kind of register, writes
    to every other kind of register (commands, W1C, RW, staged and active copies, RO, WO,
    unmapped, the trace window) and REG_TIME_LOAD_HI loads leave it as written; a load
    uses the word written in the cycle before it and not one written in the cycle after;
    after a reset in operation it reads 0 and a load takes 0 for the low word."""
    bench = await new_bench(dut, "time_load_lo_register", 35, 20000)
    rng = bench.rng
    lo = defs.REG_TIME_LOAD_LO
    hi = defs.REG_TIME_LOAD_HI
    values = [0xFFFF_FFFF, 0, 0xAAAA_AAAA, 0x5555_5555] + [1 << k for k in range(32)]
    values += [rng.getrandbits(32) for _ in range(8)]
    for value in values:
        await bench.write(lo, value)
        await expect_load_lo(bench, value, f"after writing {value:#x}")
    held = 0x3C5A_96E1
    await bench.write(lo, held)
    # Reads: the register itself back to back, then every other kind of register, each
    # followed by a read of the low word.
    ops = await bench.read_many([lo, lo, lo])
    if any(op.err or op.rdata != held for op in ops):
        bench.fail(f"back-to-back reads of REG_TIME_LOAD_LO: {[op.rdata for op in ops]}")
    reads = (list(RESET_IDENT) + [defs.REG_TIMESTAMP, defs.REG_TIMESTAMP_HI, defs.REG_TRIG_TS,
                                  defs.REG_TRIG_TS_HI, hi, defs.REG_COMMAND,
                                  defs.REG_IRQ_ENABLE, defs.REG_IRQ_PENDING,
                                  defs.REG_CAPTURE, defs.REG_FAULT_STICKY, defs.REG_SERR_INFO,
                                  defs.REG_CFG_STAGED_BASE, defs.REG_CFG_ACTIVE_BASE + 3,
                                  0x02E, 0x02F, 0x044, TRACE_BASE])
    for addr in reads:
        ops = await bench.read_many([addr, lo])
        if ops[1].err or ops[1].rdata != held:
            bench.fail(f"REG_TIME_LOAD_LO reads {ops[1].rdata:#x} after a read of {addr:#x}, "
                       f"expected {held:#x}")
    # Writes to every other kind of register, with the inverted word as data.
    other = ~held & 0xFFFF_FFFF
    writes = [(defs.REG_IRQ_ENABLE, other), (defs.REG_IRQ_PENDING, other),
              (defs.REG_FAULT_STICKY, other), (defs.REG_CFG_STAGED_BASE + 3, 0x0100),
              (defs.REG_CFG_ACTIVE_BASE + 3, other), (defs.REG_TIMESTAMP, other),
              (defs.REG_TIMESTAMP_HI, other), (defs.REG_TRIG_TS_HI, other), (0x02E, other),
              (0x02F, other), (defs.REG_MAGIC, other), (TRACE_BASE, other),
              (defs.REG_COMMAND, 0), (defs.REG_COMMAND, defs.CMD_COMMIT),
              (defs.REG_COMMAND, defs.CMD_CANCEL), (defs.REG_COMMAND, defs.CMD_CLEAR),
              (defs.REG_COMMAND, defs.CMD_DISARM), (defs.REG_COMMAND, defs.CMD_SW_TRIGGER),
              (defs.REG_COMMAND, defs.CMD_ARM)]
    for addr, data in writes:
        await bench.write(addr, data)
        await expect_load_lo(bench, held, f"after a write of {data:#x} to {addr:#x}")
    # Loads: the high word's write loads {high, low} and leaves the low word as written; a
    # second load without a new low word takes the same low word.
    for high in (0x0000_0001, 0xFEDC_BA98):
        load = await bench.write(hi, high)
        await expect_load_lo(bench, held, f"after a load with high word {high:#x}")
        await expect_time_from(bench, load, high << 32 | held, f"load of {high:#x}")
    # Low word then high word in consecutive cycles: the load takes the new low word.
    new_lo = 0x0BAD_F00D
    first = bench.post_write(lo, new_lo)
    load = bench.post_write(hi, 0x0000_0777)
    await bench.run_until(lambda: load.done, 64, "the load")
    if load.s1 != first.s1 + 1:
        bench.fail(f"set-up: the two writes acted in cycles {first.s1} and {load.s1}")
    await expect_time_from(bench, load, 0x0000_0777 << 32 | new_lo, "low then high")
    await expect_load_lo(bench, new_lo, "after a low write and a load back to back")
    # High word then low word in consecutive cycles: the load takes the previous low word.
    load = bench.post_write(hi, 0x0000_0888)
    second = bench.post_write(lo, held)
    await bench.run_until(lambda: second.done, 64, "the low write")
    if second.s1 != load.s1 + 1:
        bench.fail(f"set-up: the two writes acted in cycles {load.s1} and {second.s1}")
    await expect_time_from(bench, load, 0x0000_0888 << 32 | new_lo, "high then low")
    await expect_load_lo(bench, held, "after a load and a low write back to back")
    # Reset in operation: the low word reads 0 and the next load takes 0 for it.
    await bench.reset(3)
    await expect_load_lo(bench, 0, "after reset")
    load = await bench.write(hi, 0x0000_0999)
    await expect_time_from(bench, load, 0x0000_0999 << 32, "load after reset")
    await expect_load_lo(bench, 0, "after a load after reset")


# ------------------------------------------------------------------------------------ time load
@cocotb.test()
async def time_load_during_capture(dut):
    """A time-base load in the middle of a running capture in mode 0 (in POST, between two
    software fires): no record is lost, the records up to the load's S1 cycle carry the old
    time and those from the next cycle on the loaded value's low TS_W bits, the readout is
    bit-exact against the model, and the specification's rebuild of full record times holds
    on each side of the load, from each side's trigger record and the trigger time read
    while that record was the newest fire."""
    bench = await new_bench(dut, "time_load_during_capture", 36, 30000)
    ts_bits = 1 << defs.TS_W
    await bench.command(defs.CMD_DISARM)
    await bench.commit(make_cfg([stage_never()], pre_count=512))
    await bench.settle()
    bench.mon.enabled = True
    bench.clear_logs()
    await load_time(bench, (0x0000_0055 << 32) | (ts_bits >> 1))
    await bench.arm()
    await bench.run(TRACE_DEPTH + 80)
    sw1 = await bench.command(defs.CMD_SW_TRIGGER)
    await bench.run(20)
    if bench.model.trace.state != defs.CAP_POST:
        bench.fail("set-up: not in POST after the first software trigger")
    trig_time1, _ = await read64(bench, defs.REG_TRIG_TS, defs.REG_TRIG_TS_HI)
    if trig_time1 != bench.time_of(sw1.s1):
        bench.fail(f"first trigger time {trig_time1:#x}, expected {bench.time_of(sw1.s1):#x}")
    # The loaded value's low field is far from the running one (no record of one side can
    # be taken for the other) and crosses the field's wrap 150 cycles after the load.
    loaded = (0x0000_0A0B << 32) | 0xC000_0000 | (ts_bits - 150)
    bench.post_write(defs.REG_TIME_LOAD_LO, loaded & 0xFFFF_FFFF)
    load = await bench.write(defs.REG_TIME_LOAD_HI, loaded >> 32)
    await bench.run(200)
    if bench.model.trace.state != defs.CAP_POST:
        bench.fail("set-up: the capture stopped before the second software trigger")
    sw2 = await bench.command(defs.CMD_SW_TRIGGER)
    await bench.run_until(lambda: bench.model.trace.state == defs.CAP_DONE, 600, "DONE")
    bench.mon.enabled = False
    status, records = await bench.readout()
    recs = bench.check_capture(status, records)
    # No loss: the ring holds the newest TRACE_DEPTH E cycles, the old time up to the load's
    # S1 cycle, then the loaded time from the next cycle on, one per cycle.
    load_cycle = load.s1
    newer = bench.last_eval_cycle - load_cycle
    older = TRACE_DEPTH - newer
    if bench.eval_count < TRACE_DEPTH or len(recs) != TRACE_DEPTH or not 0 < newer < 512:
        bench.fail(f"set-up: {bench.eval_count} cycles evaluated, {len(recs)} records, "
                   f"{newer} after the load")
    stamps = [rec.ts for rec in recs]
    for r in range(TRACE_DEPTH):
        if r < older:
            want = bench.time_of(load_cycle - (older - 1 - r)) & defs.TS_MASK
        else:
            want = (loaded + r - older) & defs.TS_MASK
        if stamps[r] != want:
            bench.fail(f"record {r} of {TRACE_DEPTH} ({older} before the load): timestamp "
                       f"{stamps[r]:#x}, expected {want:#x}: a record lost or mis-timed")
    if stamps[older] != loaded & defs.TS_MASK:
        bench.fail("the first record after the load does not carry the loaded value")
    # The two fires: the first places the window (index P - 1), the second is the newest.
    first_index = status["trig"] & 0xFFFF
    second_index = older + sw2.s1 - load_cycle - 1
    if status["trig"] >> 31 != 1 or first_index != 511 or first_index >= older:
        bench.fail(f"trigger index {status['trig']:#x}, expected 511 before the load")
    marked = [r for r, rec in enumerate(recs) if rec.trig]
    if marked != [first_index, second_index]:
        bench.fail(f"records with the trigger mark {marked}, expected "
                   f"{[first_index, second_index]}")
    if stamps[first_index] != bench.time_of(sw1.s1) & defs.TS_MASK:
        bench.fail("the first trigger record is not the first software trigger's cycle")
    trig_time2, _ = await read64(bench, defs.REG_TRIG_TS, defs.REG_TRIG_TS_HI)
    want2 = (loaded + sw2.s1 - load_cycle - 1) & defs.TIME_MASK
    if trig_time2 != want2:
        bench.fail(f"last trigger time {trig_time2:#x}, expected {want2:#x}")
    # Rebuild on each side of the load from that side's anchor.
    before = rebuild_times(stamps[:older], first_index, trig_time1, defs.TS_W)
    after = rebuild_times(stamps[older:], second_index - older, trig_time2, defs.TS_W)
    for r, got in enumerate(before + after):
        if r < older:
            want = bench.time_of(load_cycle - (older - 1 - r))
        else:
            want = (loaded + r - older) & defs.TIME_MASK
        if got != want:
            side = "before" if r < older else "after"
            bench.fail(f"record {r} ({side} the load): rebuilt time {got:#x}, expected "
                       f"{want:#x}")
    if not any(b < a for a, b in zip(stamps[older:], stamps[older + 1:])):
        bench.fail("set-up: the record field does not wrap after the load")
    # Across the load the rule does not hold (the specification says so): the newest
    # anchor gives the records before the load other times.
    across = rebuild_times(stamps, second_index, trig_time2, defs.TS_W)
    if across[older - 1] == bench.time_of(load_cycle):
        bench.fail("set-up: the load did not move the time base")


# ------------------------------------------------------------------------------------ depth 64
DEPTH_SMALL = 64  # TRACE_DEPTH of the small top-level build: one fakeram_256x128


class MacroWatch:
    """The one fakeram_256x128 of the TRACE_DEPTH 64 build, watched every cycle: the build
    has exactly one bank, and no access reaches its words DEPTH_SMALL..255."""

    def __init__(self, bench):
        self.bench = bench
        try:
            banks = bench.dut.u_trace_buf.u_ram.gen_macro.gen_bank
            self.macro = banks[0].u_macro
            count = len(banks)
        except (AttributeError, IndexError, KeyError) as exc:
            raise AssertionError("TRACE_DEPTH 64 must build one fakeram_256x128 "
                                 f"(u_trace_buf.u_ram.gen_macro.gen_bank[0].u_macro): {exc}"
                                 ) from exc
        if count != 1:
            raise AssertionError(f"TRACE_DEPTH 64 built {count} macro banks, expected 1")
        self.written = set()
        self.read = set()
        bench.hooks.append(self.check)

    def check(self, cycle):
        if not self.bench.rst_n or not int(self.macro.ce_in.value):
            return
        addr = self.macro.addr_in.value.to_unsigned()
        if addr >= DEPTH_SMALL:
            self.bench.fail(f"macro access to word {addr} in cycle {cycle}: words "
                            f"{DEPTH_SMALL}..255 must stay unused")
        (self.written if int(self.macro.we_in.value) else self.read).add(addr)


async def small_bench(dut, name, seed, budget):
    bench = await new_bench(dut, name, seed, budget, trace_depth=DEPTH_SMALL)
    watch = MacroWatch(bench)
    for addr, value in ((defs.REG_PARAM_DEPTH, DEPTH_SMALL),
                        (defs.REG_PARAM_TRACE_BASE, 0x1000)):
        got = await bench.read_value(addr)
        if got != value:
            bench.fail(f"register {addr:#x}: {got:#x}, expected {value:#x}")
    return bench, watch


@cocotb.test()
async def depth64_capture_readout(dut):
    """TRACE_DEPTH 64 build (one fakeram_256x128, words 64..255 unused): the AUTO_ARM
    capture of the first fault across wraps (P = 32 from reset), a software trigger with
    P = 40 and a write trigger with P = 10, each read out bit-exact against the model with
    no loss; the trace window ends at record 63 (the rest of 0x1000-0x1FFF is unmapped)."""
    bench, watch = await small_bench(dut, "depth64_capture_readout", 37, 20000)
    bench.mon.enabled = True
    await bench.run(3 * DEPTH_SMALL)
    bench.mon.inject("ORPHAN_RSP")
    await bench.run_until(lambda: bench.model.trace.state == defs.CAP_DONE, 400, "DONE (a)")
    status, recs = await capture_and_check(bench)
    inj_cycle = [c for c, k in bench.mon.injected if k == "ORPHAN_RSP"][-1]
    half = DEPTH_SMALL // 2
    if len(recs) != DEPTH_SMALL or status["trig"] != (1 << 31) | (half - 1) or \
            status["oldest"] != status["wptr"]:
        bench.fail(f"reset configuration, P = {half}: {len(recs)} records, status {status}")
    if bench.port_cycle_of(recs[half - 1].ts) != inj_cycle or not recs[half - 1].trig:
        bench.fail("the trigger record is not the injected fault's cycle")
    # The window's last word is read; the next address and the rest up to 0x1FFF are not
    # the window at this depth.
    end = TRACE_BASE + DEPTH_SMALL * RECORD_WORDS
    op = await bench.read(end - 1)
    if op.err:
        bench.fail(f"read of the window's last word {end - 1:#x} returned an error")
    for addr, data, cause in ((end, None, defs.SERR_RD_UNMAPPED),
                              (0x1FFF, None, defs.SERR_RD_UNMAPPED),
                              (end, 0, defs.SERR_WR_UNMAPPED),
                              (end - 1, 0, defs.SERR_WR_READ_ONLY)):
        await clear_log(bench)
        await expect_error(bench, addr, cause, write_data=data)
    # Software trigger with P = 40 after several wraps.
    bench.clear_logs()
    await bench.commit(make_cfg([stage_never()], pre_count=40))
    await bench.settle()
    await bench.arm()
    await bench.run(2 * DEPTH_SMALL + 9)
    sw = await bench.command(defs.CMD_SW_TRIGGER)
    await bench.run_until(lambda: bench.model.trace.state == defs.CAP_DONE, 100, "DONE (b)")
    status, recs = await capture_and_check(bench)
    if status["trig"] != (1 << 31) | 39 or len(recs) != DEPTH_SMALL:
        bench.fail(f"software trigger, P = 40: {len(recs)} records, status {status}")
    if bench.port_cycle_of(recs[39].ts) != sw.s1 - 1 or not recs[39].trig:
        bench.fail("the software-trigger record is not the command cycle's E cycle")
    # A write to 0x0108 fires with P = 10.
    bench.clear_logs()
    await bench.commit(make_cfg([stage_write_to(0x0108)], pre_count=10))
    await bench.settle()
    await bench.arm()
    await bench.run_until(lambda: bench.model.trace.state == defs.CAP_DONE, 2000, "DONE (c)")
    status, recs = await capture_and_check(bench)
    index = status["trig"] & 0xFFFF
    if not status["trig"] >> 31 or not recs[index].trig or not (recs[index].we and
                                                               recs[index].addr == 0x0108):
        bench.fail(f"write trigger, P = 10: status {status}")
    if len(watch.written) != DEPTH_SMALL or not watch.read:
        bench.fail(f"macro words written {len(watch.written)}, read {len(watch.read)}: "
                   f"expected all {DEPTH_SMALL} written and read")


@cocotb.test()
async def depth64_pre_equals_depth_wrap(dut):
    """TRACE_DEPTH 64 build: the pre-trigger count equal to the depth, across wraps of the
    ring: DONE at the trigger, the trigger record the newest, all 64 records before it,
    contiguous and bit-exact against the model."""
    bench, _ = await small_bench(dut, "depth64_pre_depth", 38, 10000)
    bench.mon.enabled = True
    await bench.commit(make_cfg([stage_read_id(0x8000, 5)], pre_count=DEPTH_SMALL))
    bench.mon.addrs = [a for a in bench.mon.addrs if a != 0x8000]
    await bench.arm()
    await bench.run(3 * DEPTH_SMALL + 17)
    await quiesce(bench)
    start = bench.cycle
    bench.mon.run_script([read_port(0x8000, 5), idle_port(), response_port(5, 0)])
    await bench.run(5)
    if bench.model.trace.state != defs.CAP_DONE:
        bench.fail("P = depth: not DONE after the trigger")
    status, recs = await capture_and_check(bench)
    if len(recs) != DEPTH_SMALL or status["trig"] != (1 << 31) | (DEPTH_SMALL - 1):
        bench.fail(f"P = depth: {len(recs)} records, trigger {status['trig']:#x}")
    if bench.port_cycle_of(recs[-1].ts) != start or not recs[-1].trig:
        bench.fail("P = depth: the newest record is not the trigger record")
    if status["oldest"] != status["wptr"] or bench.eval_count <= 3 * DEPTH_SMALL:
        bench.fail(f"P = depth across a wrap: oldest {status['oldest']} wptr "
                   f"{status['wptr']}, {bench.eval_count} cycles evaluated")
