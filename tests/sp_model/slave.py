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
VALID_COMMANDS = (CMD_ARM, CMD_DISARM, CMD_COMMIT, CMD_CANCEL, CMD_SW_TRIGGER, CMD_CLEAR)

# Read-only registers outside the configuration regions and the trace window.
RO_REGISTERS = (list(range(defs.REG_MAGIC, defs.REG_PARAM_TRACE_BASE + 1))
                + list(range(defs.REG_CAPTURE, defs.REG_TIMESTAMP_HI + 1))
                + [defs.REG_TRIG_TS_HI]
                + list(range(defs.REG_FF_INFO, defs.REG_FF_EXP_DATA + 1))
                + list(range(defs.REG_SERR_INFO, defs.REG_SERR_TS_HI + 1)))
# Written registers that are not read-only.
WRITABLE_REGISTERS = (defs.REG_COMMAND, defs.REG_IRQ_ENABLE, defs.REG_IRQ_PENDING,
                      defs.REG_FAULT_STICKY, defs.REG_TIME_LOAD_LO, defs.REG_TIME_LOAD_HI)
# 64-bit values read as two words: low-word register -> its high-word register.
HIGH_OF_LOW = {defs.REG_TIMESTAMP: defs.REG_TIMESTAMP_HI, defs.REG_TRIG_TS: defs.REG_TRIG_TS_HI,
               defs.REG_FF_TS: defs.REG_FF_TS_HI, defs.REG_SERR_TS: defs.REG_SERR_TS_HI}
WORD = defs.WORD_MASK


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
    time: int = 0                       # the time base in this S1 cycle
    latch: tuple = None                 # (high-word register, value) of a low-word read
    load_lo_we: bool = False            # REG_TIME_LOAD_LO written
    load_lo: int = 0
    time_load: bool = False             # REG_TIME_LOAD_HI written: load the time base
    time_value: int = 0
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
        self.serr_ts = 0
        self.time_load_lo = 0
        # High-word latches of the 64-bit values, by high-word register (reset 0, not CLEAR).
        self.latches = {high: 0 for high in HIGH_OF_LOW.values()}

    def release(self):
        """The first edge with rst_ni high: the grant flop rises."""

    # ------------------------------------------------------------------------------ map
    def param_value(self, addr):
        if addr == defs.REG_MAGIC:
            return defs.SP_MAGIC
        if addr == defs.REG_VERSION:
            return defs.SP_VERSION
        if addr == defs.REG_PARAM_WIDTHS:
            return defs.fields_put("PARAM_WIDTHS", ADDR_W=self.addr_w, DATA_W=self.data_w,
                                   ID_W=self.id_w, CNT_W=self.cnt_w)
        if addr == defs.REG_PARAM_COUNTS:
            return defs.fields_put("PARAM_COUNTS", OUTSTANDING=self.outstanding,
                                   WR_TRACK=self.wr_track, TRIG_STAGES=self.trig_stages,
                                   RECORD_WORDS=self.record_words)
        if addr == defs.REG_PARAM_DEPTH:
            return self.trace_depth
        if addr == defs.REG_PARAM_GNT:
            return defs.fields_put("PARAM_GNT", MAX_GNT_LAT=self.max_gnt_lat,
                                   AUTO_ARM=self.auto_arm, TS_W=self.ts_w)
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
        if addr == defs.REG_TIME_LOAD_HI:
            return "time_load"
        if addr in (defs.REG_IRQ_ENABLE, defs.REG_TIME_LOAD_LO):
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
        if addr in (defs.REG_COMMAND, defs.REG_TIME_LOAD_HI):
            return True, 0
        if addr == defs.REG_IRQ_ENABLE:
            return True, defs.fields_put("IRQ_ENABLE", VALUE=self.irq_enable)
        if addr == defs.REG_IRQ_PENDING:
            return True, defs.fields_put("IRQ_PENDING", VALUE=self.irq_pending)
        if addr == defs.REG_TIME_LOAD_LO:
            return True, self.time_load_lo
        if addr in self.latches:
            return True, self.latches[addr]
        full = self.full_value(addr, top)
        if full is not None:
            return True, full & WORD
        trace = top.trace
        seq = top.seq
        shadow = top.shadow
        bank = top.bank
        put = defs.fields_put
        if addr == defs.REG_CAPTURE:
            return True, put("CAPTURE", STATE=trace.state, STAGE=seq.stage,
                             TRIGGERED=1 if trace.triggered else 0)
        if addr == defs.REG_TRACE_VALID:
            return True, trace.valid_count
        if addr == defs.REG_TRACE_OLDEST:
            return True, trace.oldest
        if addr == defs.REG_TRACE_TRIG:
            return True, put("TRACE_TRIG", INDEX=trace.trig_index,
                             PLACED=1 if trace.triggered else 0)
        if addr == defs.REG_TRACE_WPTR:
            return True, trace.wptr
        if addr == defs.REG_TRIG_COUNT:
            return True, seq.trig_count
        if addr == defs.REG_COMMIT_STATUS:
            return True, put("COMMIT_STATUS", STATE=shadow.state, REASON=shadow.reason,
                             REJECT_ERR=1 if shadow.reject_err else 0)
        if addr == defs.REG_COMMIT_COUNT:
            return True, shadow.land_count
        if addr == defs.REG_FAULT_STICKY:
            return True, put("FAULT_STICKY", VALUE=bank.sticky)
        first = bank.first
        if addr == defs.REG_FF_INFO:
            return True, put("FF_INFO", FAULT=first.fault, VALID=1 if first.valid else 0)
        if addr == defs.REG_FF_ID:
            return True, put("FF_ID", REQ_ID=first.req_id, RSP_ID=first.rsp_id)
        if addr == defs.REG_FF_ADDR:
            return True, first.addr
        if addr == defs.REG_FF_RSP_INFO:
            return True, put("FF_RSP_INFO", VALID=first.rsp_valid, HIT=first.rsp_hit,
                             EXP=first.rsp_exp, AGE=first.age)
        if addr == defs.REG_FF_RD_ADDR:
            return True, first.rd_addr
        if addr == defs.REG_FF_RDATA:
            return True, first.rdata & WORD
        if addr == defs.REG_FF_EXP_DATA:
            return True, first.exp_data & WORD
        if defs.REG_FAULT_COUNT0 <= addr < defs.REG_FAULT_COUNT0 + NUM_FAULTS:
            return True, bank.counts[addr - defs.REG_FAULT_COUNT0]
        if addr == defs.REG_SERR_INFO:
            return True, put("SERR_INFO", CAUSE=self.serr_cause, COUNT=self.serr_count)
        if addr == defs.REG_SERR_ADDR:
            return True, self.serr_addr
        base = addr & ~(defs.REG_CFG_REGION_WORDS - 1)
        if base == defs.REG_CFG_STAGED_BASE:
            return cfg_read(shadow.staged, addr - base)
        if base == defs.REG_CFG_ACTIVE_BASE:
            return cfg_read(shadow.active, addr - base)
        return False, 0

    def full_value(self, addr, top):
        """The 64-bit value behind a low-word register, as it stands in this S1 cycle."""
        if addr == defs.REG_TIMESTAMP:
            return top.timebase.time
        if addr == defs.REG_TRIG_TS:
            return top.seq.trig_ts
        if addr == defs.REG_FF_TS:
            return top.bank.first.ts
        if addr == defs.REG_SERR_TS:
            return self.serr_ts
        return None

    # ------------------------------------------------------------------------------ S1
    def decode(self, top):
        """S1 of this cycle: decode the request accepted last cycle against the state at the
        start of this cycle. Staged writes go to the shadow here (before its step)."""
        act = SlaveActions()
        act.time = top.timebase.time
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
                    if addr in HIGH_OF_LOW:
                        act.latch = (HIGH_OF_LOW[addr],
                                     (self.full_value(addr, top) >> defs.REG_W) & WORD)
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
            code = defs.field_get(value, "COMMAND", "VALUE")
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
        elif kind == "time_load":
            act.time_load = True
            act.time_value = (value << defs.REG_W) | self.time_load_lo
        elif kind == "rw" and addr == defs.REG_TIME_LOAD_LO:
            act.load_lo_we = True
            act.load_lo = value
        elif kind == "rw":
            act.irq_enable_we = True
            act.irq_enable = defs.field_get(value, "IRQ_ENABLE", "VALUE")
        elif kind == "w1c":
            if addr == defs.REG_IRQ_PENDING:
                act.irq_pending_clr = defs.field_get(value, "IRQ_PENDING", "VALUE")
            else:
                act.sticky_clr = defs.field_get(value, "FAULT_STICKY", "VALUE")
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
            self.serr_ts = 0
        if act.error != SERR_NONE:
            if self.serr_cause == SERR_NONE:
                self.serr_cause = act.error
                self.serr_addr = act.error_addr
                self.serr_ts = act.time
            self.serr_count = min(self.serr_count + 1, EVT_MAX)
            events |= 1 << IRQ_SLAVE_ERROR
        self.irq_pending = (self.irq_pending & ~act.irq_pending_clr & IRQ_MASK) | \
            (events & IRQ_MASK)
        if act.irq_enable_we:
            self.irq_enable = act.irq_enable
        if act.load_lo_we:
            self.time_load_lo = act.load_lo & WORD
        if act.latch is not None:
            self.latches[act.latch[0]] = act.latch[1]
        self.irq_pin = 1 if (self.irq_pending & self.irq_enable) else 0
        # Read pipeline: S1 -> S2 -> S3 -> response flops.
        self.out = self.s3 if self.s3 is not None else SlaveResponse()
        self.s3 = self.s2
        self.s2 = act.response
        self.s1 = accepted
        self.gnt = 1


    def skip_errors(self, cycles, cause, addr, time=0):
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
            self.serr_ts = time
        self.serr_count = min(self.serr_count + cycles, EVT_MAX)
        self.irq_pending |= 1 << IRQ_SLAVE_ERROR
        self.irq_pin = 1 if (self.irq_pending & self.irq_enable) else 0


def irq_events(fault, fire, done, landed, rejected):
    """Interrupt causes raised by the units in one E cycle."""
    return ((1 if fault else 0) << IRQ_FAULT) | ((1 if fire else 0) << IRQ_TRIGGER) | \
        ((1 if done else 0) << IRQ_CAPTURE_DONE) | ((1 if landed else 0) << IRQ_COMMIT_LANDED) | \
        ((1 if rejected else 0) << IRQ_COMMIT_REJECTED)
