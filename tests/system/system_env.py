"""System bench: the three instruments, each on its own clock with its own pin and register-port
drivers and its whole-block reference model in lockstep, and the clock-edge monitors of the
cross-trigger links. The instrument benches' agents and models are reused as they are: each
sees the system harness through a view that maps its pin names onto one instrument's pins."""

import random

from cocotb.handle import Immediate
from cocotb.triggers import RisingEdge, Timer
from cocotb.utils import get_sim_time

from ddr3_model.decode import Slot, encode
from ddr3_model.defs import FAULT_NAMES, MRS, default_config as ddr3_default
from ddr3_model.legal_ctrl import LegalController
from ddr3_model import top as DT
import ddr3_top_env
from ddr3_top_env import TopEnv as Ddr3Env
from axi4_model import defs as AD
from axi4_model.checker import idle_pins
from axi4_model.traffic import LegalBus
import axi4_top_env
from axi4_top_env import TopEnv as Axi4Env
from sp_model import defs as SD
from sp_model.config import Config as SpConfig, StageCfg
from top_bench import TopBench

# The two benches name some of their cover points alike (one coverage database holds both in
# one simulation), and their cover points are theirs: the system bench samples none.
def _no_sample(*_args):
    pass


for _module in (ddr3_top_env, axi4_top_env):
    for _name in dir(_module):
        if _name.startswith("sample_"):
            setattr(_module, _name, _no_sample)

# Instrument ports of the matrix, in port order.
PORT_NAMES = ("survey_probe", "ddr3", "axi4")
SP, DD, AX = range(3)


class SystemMismatch(AssertionError):
    pass


class _Const:
    """A parameter read through a view: only .value."""

    def __init__(self, value):
        self.value = value


class _Sink:
    """A pin the system drives itself (trig_i comes from the matrix): writes are dropped."""

    def __init__(self):
        self.value = 0


class PinView:
    """One instrument's pins of the system harness under the names its own bench uses."""

    def __init__(self, dut, prefix, consts=None, sinks=()):
        self._dut = dut
        self._prefix = prefix
        self._consts = {name: _Const(value) for name, value in (consts or {}).items()}
        self._sinks = {name: _Sink() for name in sinks}
        self._log = dut._log

    def __getattr__(self, name):
        if name.startswith("_"):
            raise AttributeError(name)
        if name in self._consts:
            return self._consts[name]
        if name in self._sinks:
            return self._sinks[name]
        return getattr(self._dut, self._prefix + name)


def now_ps():
    return get_sim_time(unit="ps")


class EdgeLog:
    """Times (ps) of the rising edges of one clock at which a flop output was high: a pulse
    leaves its flop just after an edge, so its value change gives that edge's time."""

    def __init__(self, signal, clock_ps):
        self.signal = signal
        self.clock_ps = clock_ps
        self.rises = []

    async def watch(self):
        while True:
            await RisingEdge(self.signal)
            self.rises.append(now_ps())

    def rises_after(self, time_ps):
        return [rise for rise in self.rises if rise >= time_ps]

    def first_after(self, time_ps):
        for rise in self.rises:
            if rise >= time_ps:
                return rise
        return None


# ---------------------------------------------------------------------------------------------
# survey_probe
# ---------------------------------------------------------------------------------------------
class SpBench(TopBench):
    """survey_probe's top bench with trig_i taken from the matrix: each cycle's trig_i is the
    matrix's output flop as it stands at the falling edge, which the next rising edge samples."""

    def __init__(self, view, trig_sense, *args, **kwargs):
        super().__init__(view, *args, **kwargs)
        self.trig_sense = trig_sense
        self.trig_in_cycles = []

    def _drive(self, port, slv):
        port.trig_in = int(self.trig_sense.value) if self.rst_n else 0
        if port.trig_in:
            self.trig_in_cycles.append(self.cycle)
        super()._drive(port, slv)


def sp_receiver_config(depth, pre):
    """Trigger on trig_i alone (a one-stage match on the trig_i control bit)."""
    cfg = SpConfig.default(trace_depth=depth)
    cfg.stages[0] = StageCfg(ctrl_mask=1 << SD.CTRL_TRIG_IN, ctrl_value=1 << SD.CTRL_TRIG_IN,
                             repeat_count=1)
    cfg.pre_count = pre
    return cfg


def sp_injector_config(depth, pre):
    """The reset trigger: any fault."""
    cfg = SpConfig.default(trace_depth=depth)
    cfg.pre_count = pre
    return cfg


class SpDomain:
    name = "survey_probe"
    port = SP

    def __init__(self, dut, period_ps, seed, depth):
        self.period_ps = period_ps
        self.depth = depth
        view = PinView(dut, "sp_", sinks=("trig_i",))
        self.bench = SpBench(view, dut.sp_trig_i_o, "system/survey_probe", seed, 200_000,
                             trace_depth=depth)
        self.clk = dut.sp_clk_i
        self.rst = dut.sp_rst_ni
        self.inject_at_ps = None
        self.inject_kind = "ORPHAN_RSP"
        self.injected_cycle = None
        self.release_ps = None
        self.receiver = True

    async def start(self, receiver):
        bench = self.bench
        bench.rst_n = 0
        await RisingEdge(self.clk)
        await bench.reset(3)
        bench.compare = True
        await self._configure(receiver)

    async def restart(self):
        """Reset in operation (the other instruments and the matrix run on): the watched port
        drained first, so that no read answered after the reset is an orphan; then the same
        configuration again."""
        await self.quiesce()
        await self.bench.reset(3)
        await self._configure(self.receiver)

    async def _configure(self, receiver):
        bench = self.bench
        self.receiver = receiver
        pre = self.depth // 2
        cfg = sp_receiver_config(self.depth, pre) if receiver else \
            sp_injector_config(self.depth, pre)
        await bench.commit(cfg)
        await bench.settle()
        status = await bench.read_value(SD.REG_COMMIT_STATUS)
        if status & 7 != SD.COMMIT_LANDED:
            raise SystemMismatch(f"survey_probe: COMMIT not landed, COMMIT_STATUS {status:#x}")
        await bench.arm()
        bench.mon.enabled = True

    def frozen(self):
        return self.bench.model.trace.state == SD.CAP_DONE

    def sticky(self):
        """The model's sticky fault bits: none may be set at an instrument that injected
        nothing."""
        return self.bench.model.bank.sticky

    async def tick(self):
        bench = self.bench
        if self.inject_at_ps is not None and now_ps() >= self.inject_at_ps:
            bench.mon.inject(self.inject_kind)
            self.inject_at_ps = None
            self.injected_cycle = bench.cycle
        await bench.run(1)

    def violation_cycle(self):
        """Bench cycle whose pins carry the injected fault."""
        for cycle, kind in self.bench.mon.injected:
            if kind == self.inject_kind and self.injected_cycle is not None and \
                    cycle >= self.injected_cycle:
                return cycle
        return None

    def moment(self, injector):
        """Port cycle of the record that places the capture: the injected fault when this
        instrument injects (its trigger is any fault), else the first trig_i cycle."""
        if injector:
            return self.violation_cycle()
        return self.bench.trig_in_cycles[0] if self.bench.trig_in_cycles else None

    async def quiesce(self):
        bench = self.bench
        bench.mon.enabled = False
        await bench.run_until(lambda: not bench.mon.outstanding and bench.mon.cur is None, 200,
                              "watched port quiet")

    def resume(self):
        self.bench.mon.enabled = True

    async def readout(self, moment_cycle):
        """Read the frozen trace over the slave (bit-exact against the model), then check the
        records against the bench's own pin log: the trigger record is the port cycle of the
        moment, with records before and after it."""
        bench = self.bench
        status, records = await bench.readout()
        recs = bench.check_capture(status, records, mode0=True)
        marked = [i for i, rec in enumerate(recs) if rec.trig]
        if not marked:
            raise SystemMismatch("survey_probe: no record carries the trigger mark")
        first = marked[0]
        pcyc = bench.port_cycle_of(recs[first].ts)
        if pcyc != moment_cycle:
            raise SystemMismatch(f"survey_probe: trigger record holds port cycle {pcyc}, the "
                               f"moment is port cycle {moment_cycle}")
        before, after = first, len(recs) - 1 - first
        if before < 1 or after < 1:
            raise SystemMismatch(f"survey_probe: {before} records before and {after} after the "
                               "trigger record")
        return dict(records=len(recs), before=before, after=after, port_cycle=pcyc)


# ---------------------------------------------------------------------------------------------
# DDR3
# ---------------------------------------------------------------------------------------------
class DdSource:
    """Legal-controller traffic with trig_i from the matrix, and one injected violation: an
    idle slot replaced by an MRS to a reserved mode register (RESERVED, and CKE_LOW when the
    rank's CKE is low), which changes no bank or rank state."""

    def __init__(self, domain):
        self.domain = domain
        self.ctrl = None
        self.reset_cycle = False

    def start_traffic(self, ctrl):
        self.ctrl = ctrl
        self.reset_cycle = True

    def __call__(self):
        dom = self.domain
        env = dom.env
        trig = int(dom.trig_sense.value)
        idle = [Slot(cke=env.idle_cke, cs_n=env.all_ranks)] * env.phases
        if self.ctrl is None:
            return idle, 1, trig
        if self.reset_cycle:
            self.reset_cycle = False
            self.ctrl.dram_reset()
            return [Slot(cke=0, cs_n=env.all_ranks)] * env.phases, 0, trig
        slots = self.ctrl.next_cycle()
        if dom.inject_at_ps is not None and now_ps() >= dom.inject_at_ps:
            for index, slot in enumerate(slots):
                if slot.cs_n == env.all_ranks:
                    slots = list(slots)
                    slots[index] = encode(MRS, 1, slot.cke, env.ranks, bank=4, addr=0)
                    dom.inject_at_ps = None
                    dom.injected_cycle = env.model.cycle
                    break
        return slots, 1, trig


class DdDomain:
    name = "ddr3"
    port = DD

    def __init__(self, dut, period_ps, seed, params):
        phases, ranks, row_w, depth = params
        self.period_ps = period_ps
        view = PinView(dut, "dd_", consts={"PHASES": phases, "RANKS": ranks, "ROW_W": row_w,
                                            "HIST_DEPTH": depth}, sinks=("trig_i",))
        self.env = Ddr3Env(view, watchdog_cycles=200_000)
        self.env.idle_cke = self.env.all_ranks
        self.trig_sense = dut.dd_trig_i_o
        self.clk = dut.dd_clk_i
        self.seed = seed
        self.source = DdSource(self)
        self.inject_at_ps = None
        self.injected_cycle = None
        self.violation = None
        self.trig_in_cycles = []

    async def start(self, receiver):
        env = self.env
        await env._hold_reset(3)
        env.source = self.source
        # The legal-traffic set of the DDR3 top bench: a short refresh interval.
        cfg = ddr3_default(env.depth).copy(t_refi=400, t_rfc=120, t_xs=130)
        if DT.validate(cfg, env.depth):
            raise SystemMismatch(f"ddr3: the bench's configuration is invalid (reason "
                                 f"{DT.validate(cfg, env.depth)})")
        for offset, word in DT.cfg_words(cfg).items():
            await env.write(DT.CFG_STAGED + offset, word)
        await env.write(DT.REG_COMMAND, DT.CMD_COMMIT)
        status, _ = await env.read(DT.REG_COMMIT_STATUS)
        if status & 7 != DT.C_LANDED:
            raise SystemMismatch(f"ddr3: COMMIT not landed, COMMIT_STATUS {status:#x}")
        ctrl = LegalController(env.phases, env.ranks, cfg, seed=self.seed, row_w=env.row_w,
                               features={"ap", "prea", "bc4", "mrs", "zq", "nop"})
        self.source.start_traffic(ctrl)

    def frozen(self):
        return self.env.model.hist_state == DT.FROZEN

    def sticky(self):
        return self.env.model.sticky

    async def tick(self):
        if int(self.trig_sense.value):
            self.trig_in_cycles.append(self.env.model.cycle)
        await self.env.cycle()
        # The model's E stage of this cycle checks pins cycle (cycle - 2).
        last = self.env.model.last_e
        if last is not None and last[1] and self.violation is None:
            self.violation = self.env.model.cycle - 3
            if self.injected_cycle is None:
                names = [FAULT_NAMES[code] for code in range(len(FAULT_NAMES))
                         if (last[1] >> code) & 1]
                raise SystemMismatch(f"ddr3: violation {names} in pins cycle {self.violation} "
                                     "of legal traffic")

    def violation_cycle(self):
        """Pins cycle of the first violation the model finds after the injection."""
        return self.violation

    def moment(self, injector):
        """Pins cycle that places the history's trigger: the earlier of the injected violation
        and the first trig_i (both reach the history through the same pipeline)."""
        cycles = list(self.trig_in_cycles[:1])
        if injector and self.violation is not None:
            cycles.append(self.violation)
        return min(cycles) if cycles else None

    async def quiesce(self):
        """Nothing to drain: the history is frozen, and the controller's traffic goes on
        through the readout (an idle DRAM would soon owe refreshes the controller does not
        know it skipped)."""

    def resume(self):
        pass

    async def readout(self, moment_cycle):
        """Every history entry over the slave (each response against the model), then the
        entries' own times: the moment's E cycle (its pins cycle + 2) lies inside the frozen
        window, the trigger index is the first entry at or after it."""
        env = self.env
        model = env.model
        valid, _ = await env.read(DT.REG_HIST_VALID)
        trig_word, _ = await env.read(DT.REG_HIST_TRIG)
        status, _ = await env.read(DT.REG_STATUS)
        if status & 3 != DT.FROZEN:
            raise SystemMismatch(f"ddr3: history state {status & 3}, expected FROZEN")
        times = []
        for index in range(valid):
            low, _ = await env.read(model.base + index * model.words)
            high, _ = await env.read(model.base + index * model.words + 1)
            times.append((high << 32) | low)
        env.check("ddr3 readout")
        moment = moment_cycle + 2
        trig_index = trig_word & 0xFFFF
        if not (trig_word >> 31) & 1:
            raise SystemMismatch("ddr3: no trigger placed in the history")
        expect_index = next((i for i, t in enumerate(times) if t >= moment), len(times))
        if trig_index != expect_index:
            raise SystemMismatch(f"ddr3: trigger index {trig_index}, the first entry at or after "
                               f"the moment (E cycle {moment}) is {expect_index}; times {times}")
        if not times or times[0] >= moment or times[-1] < moment:
            raise SystemMismatch(f"ddr3: entries {times} do not hold the moment {moment}")
        return dict(records=len(times), before=trig_index, after=len(times) - trig_index,
                    cycle=moment)


# ---------------------------------------------------------------------------------------------
# AXI4
# ---------------------------------------------------------------------------------------------
class AxSource:
    """The bench's legal AXI4 manager and subordinate, trig_i from the matrix, and an injected
    violation: the traffic generator's own faults (strobes, responses, reserved encodings,
    payload changes while waiting; none that the trackers match by) in every cycle from the
    injection until the model sees the first."""

    def __init__(self, domain, params, seed):
        self.domain = domain
        self.bus = LegalBus(params, seed)
        self.bus.perturb_kinds = (0, 1, 2, 3, 4, 7, 8)
        self.running = False

    def __call__(self):
        dom = self.domain
        trig = int(dom.trig_sense.value)
        if not self.running:
            pins = idle_pins()
        elif dom.stopped:
            pins = self.bus.next_pins(feed=False)
        else:
            injecting = dom.inject_at_ps is not None and now_ps() >= dom.inject_at_ps
            self.bus.perturb = 1.0 if injecting else 0.0
            pins = self.bus.next_pins()
            self.bus.perturb = 0.0
            if injecting:
                if dom.injected_cycle is None:
                    dom.injected_cycle = dom.env.model.cycle
                # Faults go on until the model has seen one (a cycle may have no channel
                # that a fault of these kinds can go on).
                if dom.violation is not None:
                    dom.inject_at_ps = None
        pins["trig"] = trig
        return pins


class AxDomain:
    name = "axi4"
    port = AX

    def __init__(self, dut, period_ps, seed, params):
        self.period_ps = period_ps
        consts = {"ID_W": params.ID_W, "ADDR_W": params.ADDR_W, "DATA_W": params.DATA_W,
                  "USER_W": params.USER_W, "MAX_WR": params.MAX_WR, "MAX_RD": params.MAX_RD,
                  "EARLY_W": params.EARLY_W, "HIST_DEPTH": params.HIST_DEPTH}
        view = PinView(dut, "ax_", consts=consts, sinks=("trig_i",))
        self.env = Axi4Env(view, watchdog_cycles=200_000)
        self.trig_sense = dut.ax_trig_i_o
        self.clk = dut.ax_clk_i
        self.source = AxSource(self, self.env.p, seed)
        self.inject_at_ps = None
        self.injected_cycle = None
        self.violation = None
        self.stopped = False
        self.trig_in_cycles = []

    async def start(self, receiver):
        env = self.env
        await env.hold_reset(3)
        env.source = self.source
        await env.idle(2)
        self.source.running = True

    def frozen(self):
        return self.env.model.ring.state == AD.HIST_FROZEN

    def sticky(self):
        return self.env.model.sticky

    async def tick(self):
        if int(self.trig_sense.value):
            self.trig_in_cycles.append(self.env.model.cycle)
        await self.env.cycle()
        pins_cycle, _, enabled = self.env.model.last_e
        if enabled and self.violation is None:
            self.violation = pins_cycle
            if self.injected_cycle is None:
                raise SystemMismatch(f"axi4: violation in pins cycle {pins_cycle} of legal "
                                   "traffic")

    def violation_cycle(self):
        """Pins cycle of the first violation the model finds after the injection."""
        return self.violation

    def moment(self, injector):
        """Pins cycle that places the history's trigger: the earlier of the injected violation
        and the first trig_i (both reach the history through the same pipeline)."""
        cycles = list(self.trig_in_cycles[:1])
        if injector and self.violation is not None:
            cycles.append(self.violation)
        return min(cycles) if cycles else None

    async def quiesce(self):
        self.stopped = True
        for _ in range(5000):
            if self.source.bus.idle():
                break
            await self.env.cycle()
        if not self.source.bus.idle():
            raise SystemMismatch("axi4: the traffic did not drain within 5000 cycles")
        self.source.running = False
        await self.env.idle(4)

    def resume(self):
        self.stopped = False
        self.source.running = True

    async def readout(self, moment_cycle):
        env = self.env
        model = env.model
        (valid, _), (trig_word, _), (status, _) = await env.read_many(
            [AD.REG_HIST_VALID, AD.REG_HIST_TRIG, AD.REG_STATUS])
        if status & 3 != AD.HIST_FROZEN:
            raise SystemMismatch(f"axi4: history state {status & 3}, expected FROZEN")
        base = env.p.hist_base
        addrs = []
        for index in range(valid):
            addrs += [base + index * AD.ENTRY_WORDS, base + index * AD.ENTRY_WORDS + 1]
        words = await env.read_many(addrs)
        times = [(words[2 * i + 1][0] << 32) | words[2 * i][0] for i in range(valid)]
        env.check("axi4 readout")
        # Pins cycle N is evaluated in E cycle N + 1 and its entry carries that cycle's time.
        moment = moment_cycle + 1
        trig_index = trig_word & 0xFFFF
        if not (trig_word >> 31) & 1:
            raise SystemMismatch("axi4: no trigger placed in the history")
        expect_index = next((i for i, t in enumerate(times) if t >= moment), len(times))
        if trig_index != expect_index:
            raise SystemMismatch(f"axi4: trigger index {trig_index}, the first entry at or after "
                               f"the moment (E cycle {moment}) is {expect_index}; times {times}")
        if not times or times[0] >= moment or times[-1] < moment:
            raise SystemMismatch(f"axi4: entries {times} do not hold the moment {moment}")
        return dict(records=len(times), before=trig_index, after=len(times) - trig_index,
                    cycle=moment)


def axi4_params(data_w=32, id_w=4, max_wr=4, max_rd=4, early_w=4, depth=16):
    return AD.Params(ID_W=id_w, DATA_W=data_w, USER_W=0, MAX_WR=max_wr, MAX_RD=max_rd,
                     EARLY_W=early_w, HIST_DEPTH=depth)


async def start_clocks(dut, periods_ps, seed):
    """Every clock low and every reset asserted at once, then each clock started with a random
    phase of its own: the four clocks are unrelated. Returns each clock's start time (ps)."""
    from cocotb.clock import Clock
    import cocotb
    rng = random.Random(seed)
    for name in ("sp", "dd", "ax", "xt"):
        getattr(dut, f"{name}_clk_i").value = Immediate(0)
        getattr(dut, f"{name}_rst_ni").value = Immediate(0)
    dut.ax_aresetn_i.value = Immediate(1)
    phases = {}
    start = int(now_ps())
    for name in ("sp", "dd", "ax", "xt"):
        period = periods_ps[name]
        phase = rng.randrange(1, period)
        # The time the clock starts, absolute: the edges are computed from it.
        phases[name] = start + phase

        async def run(clock=getattr(dut, f"{name}_clk_i"), period=period, phase=phase):
            await Timer(phase, unit="ps")
            await Clock(clock, period, unit="ps").start(start_high=False)

        cocotb.start_soon(run())
    return phases
