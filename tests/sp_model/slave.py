"""Slave model: register map, the four-cycle read pipeline, error log and interrupts.

Cycle-based, from the specification (Register map; Port protocols, slave port; Errors).
decode() is the S1 stage of a cycle, taken from the state at the start of the cycle;
finish() is the end of the same cycle, after the units have stepped.
"""

from dataclasses import dataclass, field

from . import defs
from .config import cfg_read
from .defs import (CMD_ARM, CMD_CANCEL, CMD_CLEAR, CMD_COMMIT, CMD_DISARM, CMD_SW_TRIGGER,
                   EVT_MAX, IRQ_CAPTURE_DONE, IRQ_COMMIT_LANDED, IRQ_COMMIT_REJECTED,
                   IRQ_FAULT, IRQ_SLAVE_ERROR, IRQ_TRIGGER, NUM_FAULTS, NUM_IRQ, SERR_NONE,
                   SERR_RD_TRACE_RANGE, SERR_RD_TRACE_RUNNING, SERR_RD_UNMAPPED,
                   SERR_WR_BAD_COMMAND, SERR_WR_READ_ONLY, SERR_WR_STAGED_LOCKED,
                   SERR_WR_UNMAPPED, mask)

IRQ_MASK = mask(NUM_IRQ)
FAULT_MASK = mask(NUM_FAULTS)
VALID_COMMANDS = (CMD_ARM, CMD_DISARM, CMD_COMMIT, CMD_CANCEL, CMD_SW_TRIGGER, CMD_CLEAR)

# Read-only registers outside the configuration regions and the trace window.
RO_REGISTERS = (list(range(defs.REG_MAGIC, defs.REG_PARAM_TRACE_BASE + 1))
                + list(range(defs.REG_CAPTURE, defs.REG_COMMIT_COUNT + 1))
                + list(range(defs.REG_FF_INFO, defs.REG_FF_ADDR + 1))
                + list(range(defs.REG_FAULT_COUNT0, defs.REG_FAULT_COUNT0 + NUM_FAULTS))
                + [defs.REG_SERR_INFO, defs.REG_SERR_ADDR])
# Written registers that are not read-only.
WRITABLE_REGISTERS = (defs.REG_COMMAND, defs.REG_IRQ_ENABLE, defs.REG_IRQ_PENDING,
                      defs.REG_FAULT_STICKY)


@dataclass
class SlaveRequest:
    """A request accepted in its handshake cycle (stage S0), decoded in S1."""
    we: int
    addr: int
    wdata: int
    id: int


@dataclass
class SlaveResponse:
    rvalid: int = 0
    rdata: int = 0
    id: int = 0
    err: int = 0


@dataclass
class SlaveActions:
    """What the S1 stage of one cycle does."""
    arm: bool = False
    disarm: bool = False
    commit: bool = False
    cancel: bool = False
    sw_trig: bool = False
    clear: bool = False
    sticky_clr: int = 0
    irq_pending_clr: int = 0
    irq_enable_we: bool = False
    irq_enable: int = 0
    error: int = SERR_NONE
    error_addr: int = 0
    response: SlaveResponse = None      # a read decoded this cycle
    trace_read: bool = False
    trace_index: int = 0
    kind: str = ""                      # cover: what was decoded
    extra: dict = field(default_factory=dict)


class SlaveModel:
    """sp_slave as seen on the pins: gnt, responses, register file, error log, irq_o."""

    def __init__(self, addr_w=defs.ADDR_W, data_w=defs.DATA_W, id_w=defs.ID_W,
                 outstanding=defs.OUTSTANDING, wr_track=defs.WR_TRACK,
                 trace_depth=defs.TRACE_DEPTH, trig_stages=defs.TRIG_STAGES,
                 max_gnt_lat=defs.MAX_GNT_LAT, cnt_w=defs.CNT_W, auto_arm=defs.AUTO_ARM,
                 record_words=defs.RECORD_WORDS, ts_w=defs.TS_W):
        self.addr_w = addr_w
        self.data_w = data_w
        self.id_w = id_w
        self.outstanding = outstanding
        self.wr_track = wr_track
        self.trace_depth = trace_depth
        self.trig_stages = trig_stages
        self.max_gnt_lat = max_gnt_lat
        self.cnt_w = cnt_w
        self.auto_arm = 1 if auto_arm else 0
        self.record_words = record_words
        self.ts_w = ts_w
        self.trace_base = defs.trace_base(trace_depth, record_words)
        self.trace_words = trace_depth * record_words
        self.reset()

    # ------------------------------------------------------------------------------ state
    def reset(self):
        self.gnt = 0
        self.s1 = None                   # request accepted last cycle, decoded this cycle
        self.s2 = None                   # response in S2
        self.s3 = None                   # response in S3
        self.out = SlaveResponse()       # response flops on the pins
        self.irq_enable = 0
        self.irq_pending = 0
        self.irq_pin = 0
        self.serr_cause = SERR_NONE
        self.serr_addr = 0
        self.serr_count = 0

    def release(self):
        """The first edge with rst_ni high: the grant flop rises."""

    # ------------------------------------------------------------------------------ map
    def param_value(self, addr):
        if addr == defs.REG_MAGIC:
            return defs.SP_MAGIC
        if addr == defs.REG_VERSION:
            return defs.SP_VERSION
        if addr == defs.REG_PARAM_WIDTHS:
            return (self.addr_w & 0xFF) | ((self.data_w & 0xFF) << 8) | \
                ((self.id_w & 0xFF) << 16) | ((self.cnt_w & 0xFF) << 24)
        if addr == defs.REG_PARAM_COUNTS:
            return (self.outstanding & 0xFF) | ((self.wr_track & 0xFF) << 8) | \
                ((self.trig_stages & 0xFF) << 16) | ((self.record_words & 0xFF) << 24)
        if addr == defs.REG_PARAM_DEPTH:
            return self.trace_depth
        if addr == defs.REG_PARAM_GNT:
            return (self.max_gnt_lat & 0xFFFF) | (self.auto_arm << 16) | \
                ((self.ts_w & 0xFF) << 24)
        if addr == defs.REG_PARAM_TRACE_BASE:
            return self.trace_base
        raise KeyError(addr)

    def in_trace(self, addr):
        return self.trace_base <= addr < self.trace_base + self.trace_words

    def classify(self, addr, cfg):
        """'ro', 'rw', 'wo', 'w1c', 'staged', 'active', 'trace' or 'unmapped'."""
        if addr in RO_REGISTERS:
            return "ro"
        if addr == defs.REG_COMMAND:
            return "wo"
        if addr == defs.REG_IRQ_ENABLE:
            return "rw"
        if addr in (defs.REG_IRQ_PENDING, defs.REG_FAULT_STICKY):
            return "w1c"
        base = addr & ~(defs.REG_CFG_REGION_WORDS - 1)
        if base in (defs.REG_CFG_STAGED_BASE, defs.REG_CFG_ACTIVE_BASE):
            mapped, _ = cfg_read(cfg, addr - base)
            if mapped:
                return "staged" if base == defs.REG_CFG_STAGED_BASE else "active"
            return "unmapped"
        if self.in_trace(addr):
            return "trace"
        return "unmapped"

    def register_value(self, addr, top):
        """(mapped, value) of a register read in S1 (not the trace window)."""
        if defs.REG_MAGIC <= addr <= defs.REG_PARAM_TRACE_BASE:
            return True, self.param_value(addr)
        if addr == defs.REG_COMMAND:
            return True, 0
        if addr == defs.REG_IRQ_ENABLE:
            return True, self.irq_enable
        if addr == defs.REG_IRQ_PENDING:
            return True, self.irq_pending
        trace = top.trace
        seq = top.seq
        shadow = top.shadow
        bank = top.bank
        if addr == defs.REG_CAPTURE:
            return True, (trace.state & 3) | ((seq.stage & 0xF) << 8) | \
                ((1 if trace.triggered else 0) << 16)
        if addr == defs.REG_TRACE_VALID:
            return True, trace.valid_count
        if addr == defs.REG_TRACE_OLDEST:
            return True, trace.oldest
        if addr == defs.REG_TRACE_TRIG:
            return True, (trace.trig_index & 0xFFFF) | ((1 if trace.triggered else 0) << 31)
        if addr == defs.REG_TRACE_WPTR:
            return True, trace.wptr
        if addr == defs.REG_TIMESTAMP:
            return True, trace.ts & mask(self.ts_w)
        if addr == defs.REG_TRIG_COUNT:
            return True, seq.trig_count
        if addr == defs.REG_TRIG_TS:
            return True, seq.trig_ts
        if addr == defs.REG_COMMIT_STATUS:
            return True, (shadow.state & 7) | ((shadow.reason & 0xF) << 8) | \
                ((1 if shadow.reject_err else 0) << 16)
        if addr == defs.REG_COMMIT_COUNT:
            return True, shadow.land_count
        if addr == defs.REG_FAULT_STICKY:
            return True, bank.sticky & FAULT_MASK
        first = bank.first
        if addr == defs.REG_FF_INFO:
            return True, (first.fault & FAULT_MASK) | ((1 if first.valid else 0) << 31)
        if addr == defs.REG_FF_TS:
            return True, first.ts
        if addr == defs.REG_FF_ID:
            return True, (first.req_id & 0xFF) | ((first.rsp_id & 0xFF) << 8)
        if addr == defs.REG_FF_ADDR:
            return True, first.addr
        if defs.REG_FAULT_COUNT0 <= addr < defs.REG_FAULT_COUNT0 + NUM_FAULTS:
            return True, bank.counts[addr - defs.REG_FAULT_COUNT0]
        if addr == defs.REG_SERR_INFO:
            return True, (self.serr_cause & 7) | ((self.serr_count & 0xFFFF) << 16)
        if addr == defs.REG_SERR_ADDR:
            return True, self.serr_addr
        base = addr & ~(defs.REG_CFG_REGION_WORDS - 1)
        if base == defs.REG_CFG_STAGED_BASE:
            return cfg_read(shadow.staged, addr - base)
        if base == defs.REG_CFG_ACTIVE_BASE:
            return cfg_read(shadow.active, addr - base)
        return False, 0

    # ------------------------------------------------------------------------------ S1
    def decode(self, top):
        """S1 of this cycle: decode the request accepted last cycle against the state at the
        start of this cycle. Staged writes go to the shadow here (before its step)."""
        act = SlaveActions()
        req = self.s1
        if req is None:
            return act
        addr = req.addr & mask(self.addr_w)
        if not req.we:
            act.kind = "read"
            rsp = SlaveResponse(rvalid=1, rdata=0, id=req.id, err=0)
            if self.in_trace(addr):
                act.kind = "trace_read"
                rel = addr - self.trace_base
                index, word = divmod(rel, self.record_words)
                if top.trace.state in (defs.CAP_PRE, defs.CAP_POST):
                    act.error = SERR_RD_TRACE_RUNNING
                elif index >= top.trace.valid_count:
                    act.error = SERR_RD_TRACE_RANGE
                else:
                    act.trace_read = True
                    act.trace_index = index
                    record = top.trace.read(index)
                    if record is None:
                        raise AssertionError(f"model: trace record {index} never written")
                    rsp.rdata = defs.record_words(record)[word]
            else:
                mapped, value = self.register_value(addr, top)
                if mapped:
                    rsp.rdata = value & mask(self.data_w)
                else:
                    act.error = SERR_RD_UNMAPPED
            if act.error != SERR_NONE:
                rsp.rdata = 0
                rsp.err = 1
                act.error_addr = addr
            act.response = rsp
            return act
        # Write: posted, acts in this cycle.
        value = req.wdata & mask(32)
        kind = self.classify(addr, top.shadow.staged)
        act.kind = "write_" + kind
        if kind == "wo":
            code = value & 0xF
            if code not in VALID_COMMANDS:
                act.error = SERR_WR_BAD_COMMAND
            else:
                act.arm = code == CMD_ARM
                act.disarm = code == CMD_DISARM
                act.commit = code == CMD_COMMIT
                act.cancel = code == CMD_CANCEL
                act.sw_trig = code == CMD_SW_TRIGGER
                act.clear = code == CMD_CLEAR
                act.kind = "cmd_%d" % code
        elif kind == "rw":
            act.irq_enable_we = True
            act.irq_enable = value & IRQ_MASK
        elif kind == "w1c":
            if addr == defs.REG_IRQ_PENDING:
                act.irq_pending_clr = value & IRQ_MASK
            else:
                act.sticky_clr = value & FAULT_MASK
        elif kind == "staged":
            if not top.shadow.stage_write(addr - defs.REG_CFG_STAGED_BASE, value):
                act.error = SERR_WR_STAGED_LOCKED
        elif kind in ("ro", "active", "trace"):
            act.error = SERR_WR_READ_ONLY
        else:
            act.error = SERR_WR_UNMAPPED
        if act.error != SERR_NONE:
            act.error_addr = addr
        return act

    # ------------------------------------------------------------------------------ end of cycle
    def finish(self, act, events, accepted):
        """End of the cycle: pipeline advance, error log, interrupt state, irq_o.

        events: bit vector of interrupt causes raised by the units this cycle.
        accepted: the SlaveRequest accepted in this cycle (handshake), or None."""
        if act.clear:
            self.serr_cause = SERR_NONE
            self.serr_addr = 0
            self.serr_count = 0
        if act.error != SERR_NONE:
            if self.serr_cause == SERR_NONE:
                self.serr_cause = act.error
                self.serr_addr = act.error_addr
            self.serr_count = min(self.serr_count + 1, EVT_MAX)
            events |= 1 << IRQ_SLAVE_ERROR
        self.irq_pending = (self.irq_pending & ~act.irq_pending_clr & IRQ_MASK) | \
            (events & IRQ_MASK)
        if act.irq_enable_we:
            self.irq_enable = act.irq_enable
        self.irq_pin = 1 if (self.irq_pending & self.irq_enable) else 0
        # Read pipeline: S1 -> S2 -> S3 -> response flops.
        self.out = self.s3 if self.s3 is not None else SlaveResponse()
        self.s3 = self.s2
        self.s2 = act.response
        self.s1 = accepted
        self.gnt = 1


    def skip_errors(self, cycles, cause, addr):
        """`cycles` cycles whose S1 stage decodes the same erroneous posted write, with no read
        in the pipeline: each logs the error (first cause and address kept, count saturating)
        and raises SLAVE_ERROR; nothing else of the slave changes."""
        if self.s2 is not None or self.s3 is not None or self.out.rvalid:
            raise ValueError("skip_errors: a read is in the slave pipeline")
        if cycles <= 0:
            return
        if self.serr_cause == SERR_NONE:
            self.serr_cause = cause
            self.serr_addr = addr
        self.serr_count = min(self.serr_count + cycles, EVT_MAX)
        self.irq_pending |= 1 << IRQ_SLAVE_ERROR
        self.irq_pin = 1 if (self.irq_pending & self.irq_enable) else 0


def irq_events(fault, fire, done, landed, rejected):
    """Interrupt causes raised by the units in one E cycle."""
    return ((1 if fault else 0) << IRQ_FAULT) | ((1 if fire else 0) << IRQ_TRIGGER) | \
        ((1 if done else 0) << IRQ_CAPTURE_DONE) | ((1 if landed else 0) << IRQ_COMMIT_LANDED) | \
        ((1 if rejected else 0) << IRQ_COMMIT_REJECTED)
