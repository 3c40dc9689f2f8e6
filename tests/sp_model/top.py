"""Whole-block model of survey-probe: the units composed in the order of one E cycle.

step() takes the pins of one cycle and returns the outputs of the next cycle, the way the
block's flops present them (Pipeline and latencies; Port protocols).
"""

from dataclasses import dataclass

from . import defs
from .checkers import CheckerBankModel
from .defs import PortCycle
from .seq import SeqModel
from .shadow import ShadowModel
from .slave import SlaveModel, SlaveRequest, SlaveResponse, irq_events
from .tap import TapModel
from .timebase import TimeBaseModel
from .trace import TraceModel


@dataclass
class TopOutputs:
    trig: int = 0
    fault: int = 0
    irq: int = 0
    gnt: int = 0
    rsp: SlaveResponse = None

    def as_tuple(self):
        rsp = self.rsp or SlaveResponse()
        return (self.trig, self.fault, self.irq, self.gnt, rsp.rvalid, rsp.rdata, rsp.id,
                rsp.err)


@dataclass
class CycleLog:
    """What one E cycle did (for the bench's target measurements and cover points)."""
    eval_: bool = False
    fault: int = 0
    fire: bool = False
    stage: int = 0
    idle_before: bool = True
    idle_next: bool = True
    written: object = None
    landed: bool = False
    rejected: bool = False
    done: bool = False
    slave_kind: str = ""
    slave_error: int = 0
    ts: int = 0


class SurveyProbeModel:
    """The whole block at the default widths; non-default depth, stages, limits and AUTO_ARM
    are taken as parameters."""

    def __init__(self, outstanding=defs.OUTSTANDING, wr_track=defs.WR_TRACK,
                 trace_depth=defs.TRACE_DEPTH, trig_stages=defs.TRIG_STAGES,
                 max_gnt_lat=defs.MAX_GNT_LAT, auto_arm=defs.AUTO_ARM):
        self.trace_depth = trace_depth
        self.trig_stages = trig_stages
        self.max_gnt_lat = max_gnt_lat
        self.auto_arm = auto_arm
        self.timebase = TimeBaseModel()
        self.tap = TapModel()
        self.bank = CheckerBankModel(outstanding, wr_track, max_gnt_lat)
        self.seq = SeqModel(trig_stages)
        self.trace = TraceModel(trace_depth, auto_arm)
        self.shadow = ShadowModel(trace_depth, trig_stages, max_gnt_lat)
        self.slave = SlaveModel(outstanding=outstanding, wr_track=wr_track,
                                trace_depth=trace_depth, trig_stages=trig_stages,
                                max_gnt_lat=max_gnt_lat, auto_arm=auto_arm)
        self.reset()

    def reset(self):
        """rst_ni low: every control flop to its reset value; outputs low."""
        self.timebase.reset()
        self.tap.reset()
        self.bank.reset()
        self.seq.reset()
        self.trace.reset()
        self.shadow.reset()
        self.slave.reset()
        self.port_prev = PortCycle()
        self.trig_pin = 0
        self.last = CycleLog()

    def hold_reset(self, port):
        """A cycle with rst_ni low at its closing edge: the tap's data flops still load, its
        control flops (req, gnt, rvalid, trig_i) stay 0."""
        self.reset()
        self.port_prev = PortCycle(req=0, we=port.we, addr=port.addr, wdata=port.wdata,
                                   id=port.id, gnt=0, rvalid=0, rdata=port.rdata,
                                   rsp_id=port.rsp_id, trig_in=0)

    def outputs(self):
        """The outputs in the current cycle."""
        return TopOutputs(trig=self.trig_pin, fault=1 if self.bank.fault_pin else 0,
                          irq=self.slave.irq_pin, gnt=self.slave.gnt, rsp=self.slave.out)

    def step(self, port, slv_req=None):
        """One cycle with rst_ni high at its closing edge.

        port: PortCycle of the watched pins in this cycle (trig_in = trig_i).
        slv_req: (req, we, addr, wdata, id) on the slave pins in this cycle, or None.
        Returns the CycleLog of the E cycle evaluated in this cycle."""
        log = CycleLog()
        act = self.slave.decode(self)
        cfg = self.shadow.active
        time = self.timebase.time
        log.ts = time
        eval_ = self.trace.eval_(act.arm, act.disarm)
        rec = self.tap.step(self.port_prev, cfg)
        fault = self.bank.step(rec, cfg, time, act.clear, act.sticky_clr)
        stage = self.seq.stage
        log.idle_before = self.seq.idle
        fire, idle_next = self.seq.step(rec, fault, cfg, eval_, act.sw_trig, act.arm,
                                        act.clear, time, cfg_id=self.shadow.active_id)
        written = self.trace.step(rec, fault, fire, stage, cfg, act.arm, act.disarm, ts=time)
        done = self.trace.done_event
        landed, rejected = self.shadow.step(act.commit, act.cancel, act.clear, idle_next)
        accepted = None
        if slv_req is not None and slv_req[0] and self.slave.gnt:
            accepted = SlaveRequest(we=slv_req[1], addr=slv_req[2], wdata=slv_req[3],
                                    id=slv_req[4])
        self.slave.finish(act, irq_events(fault, fire, done, landed, rejected), accepted)
        self.timebase.step(act.time_load, act.time_value)
        self.trig_pin = 1 if fire else 0
        self.port_prev = port
        log.eval_ = eval_
        log.fault = fault
        log.fire = fire
        log.stage = stage
        log.idle_next = idle_next
        log.written = written
        log.landed = landed
        log.rejected = rejected
        log.done = done
        log.slave_kind = act.kind
        log.slave_error = act.error
        self.last = log
        return log

    def skip_quiet(self, cycles, port, slv_req):
        """`cycles` cycles with the same pins, most of them skipped: the watched port idle (no
        request, grant, response or trig_i), capture stopped (IDLE or DONE), the sequencer
        idle, no commit pending, and on the slave the same posted write every cycle, one
        that is only an error (unmapped, read-only or a bad command code). By the
        specification only the time base, the slave error log and the SLAVE_ERROR cause
        change in such cycles. The first two and the last two cycles are stepped in full,
        and a block that is not quiet after the first two raises. Returns the logs of the
        four."""
        if cycles < 4:
            raise ValueError("skip_quiet needs at least 4 cycles")
        if port.req or port.gnt or port.rvalid or port.trig_in:
            raise ValueError("skip_quiet: the watched port is not idle")
        logs = [self.step(port, slv_req), self.step(port, slv_req)]
        last = logs[-1]
        quiet = (self.trace.state in (defs.CAP_IDLE, defs.CAP_DONE) and self.seq.idle
                 and self.shadow.state != defs.COMMIT_PENDING and not last.eval_
                 and not last.fault and not last.fire and last.slave_error != defs.SERR_NONE
                 and slv_req[0] and slv_req[1] and last.slave_kind.startswith("write_"))
        if not quiet:
            raise ValueError("skip_quiet: the block is not quiet: " + repr(last))
        middle = cycles - 4
        self.slave.skip_errors(middle, last.slave_error, slv_req[2] & defs.mask(defs.ADDR_W),
                               self.timebase.time)
        self.timebase.time = (self.timebase.time + middle) & defs.TIME_MASK
        logs += [self.step(port, slv_req), self.step(port, slv_req)]
        return logs
