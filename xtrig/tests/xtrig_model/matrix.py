"""Edge-by-edge model of the whole cross-trigger matrix: the clk_i domain (front ends, the
matrix ends of the crossings, external inputs, map stage, outputs, log, status, counters,
configuration, register map, time base) and every async port's domain (port.py). Cycle n of
clk_i is the n-th after rst_ni's release (time 0); `clk_edge()` runs at the edge ending the
cycle, from flops, pins and the other domains' flops just before that edge."""

from dataclasses import dataclass

from cdc_model import Sync

from . import defs as D
from .port import Event, PortDomain, PortUp, Pulse


@dataclass
class Access:
    write: bool
    addr: int
    wdata: int = 0
    id: int = 0
    tag: int = 0


@dataclass
class Response:
    cycle: int  # cycle with rvalid high
    rdata: int
    id: int
    err: int
    tag: int = 0


@dataclass
class LogEntry:
    time: int
    trig: int
    fault: int
    ext: int
    sw: int
    chan: int
    merged: list  # per port

    def words(self) -> list:
        out = [self.time & D.MASK32, (self.time >> 32) & D.MASK32,
               self.trig | (self.fault << 16), self.ext | (self.sw << 8) | (self.chan << 16)]
        for group in range(4):
            word = 0
            for index in range(4):
                port = 4 * group + index
                if port < len(self.merged):
                    word |= (self.merged[port] & 0xFF) << (8 * index)
            out.append(word)
        return out


class OutState:
    def __init__(self, slot: int, is_async: bool):
        self.slot = slot
        self.is_async = is_async
        self.spent = 0
        self.timer = 0
        self.timer_pulse = None
        self.opend = 0
        self.opend_pulse = None
        self.pin = 0  # same-clock output flop
        self.pin_token = None


class Matrix:
    def __init__(self, p: D.Params):
        self.p = p
        self._ident = 0
        self.ports = {k: PortDomain(k, self._new_ident) for k in range(p.PORTS)
                      if p.is_async(k)}
        self.port_up = {k: PortUp() for k in self.ports}
        self.port_rst = {k: 1 for k in self.ports}
        self.rst = 0
        self.sc_pins = {k: [0, 0] for k in range(p.PORTS) if not p.is_async(k)}
        self.ext_pins = [0] * max(p.EXT_IN, 1)
        self.req_pins = None  # Access driven on the register port now, or None
        self.sc_events = []
        self.clk_rises = [0, 0, 0]
        self.map_events = []  # (cycle, events) per map-stage cycle with port events
        self.cover = None  # optional callable(point, bin) for the bench's cover points
        self.errors = []  # model-internal violations (an event given two fates)
        self.landings = []  # S1 cycles of landed COMMITs
        self.reset_clk_domain()

    def _cover(self, point: str, bin_):
        if self.cover is not None:
            self.cover(point, bin_)

    def _new_ident(self) -> int:
        self._ident += 1
        return self._ident

    # -- resets -----------------------------------------------------------------------------------
    def reset_clk_domain(self):
        p = self.p
        self.cycle = 0
        self.time = 0
        self.time_load = None
        self.staged = D.reset_config(p)
        self.active = D.reset_config(p)
        self.commit_state = D.C_NONE
        self.reason = 0
        self.reject_err = 0
        self.land_count = 0
        self.sticky = 0
        self.fault_counts = [0] * D.NUM_CODES
        self.fv = None  # (vector, time)
        self.fault_pin = 0
        self.irq_enable = 0
        self.irq_pending = 0
        self.irq_pin = 0
        self.serr = None
        self.serr_count = 0
        self.time_load_lo = 0
        self.latch = {D.REG_TIMESTAMP_HI: 0, D.REG_FV_TIME_HI: 0, D.REG_SERR_TIME_HI: 0,
                      D.REG_FIRST_TIME_HI: 0}
        self.log_state = D.RECORDING
        self.log = []
        self.log_lost = 0
        self._clear_counters()
        self.outs = {o: OutState(o, o < p.PORTS and p.is_async(o)) for o in p.outputs()}
        self.sw = 0
        self.ext_sync = [Sync(0) for _ in range(p.EXT_IN)]
        self.ext_lvl = [0] * p.EXT_IN
        self.ext_cnt = [0] * p.EXT_IN
        self.ext_ev = [0] * p.EXT_IN
        self.sc_q = {k: [0, 0] for k in self.sc_pins}
        self.sc_prev = {k: [0, 0] for k in self.sc_pins}
        self.req_reg = None
        self.gnt = 0
        self.responses = []
        for k, port in self.ports.items():
            port.cross_in.dst_reset()
            port.cross_out.src_reset()
            self.port_up[k].reset_up()

    def _clear_counters(self):
        """Per-port and per-output counters and first-event times (reset, CLEAR)."""
        p = self.p
        self.in_trig = [0] * p.PORTS
        self.in_fault = [0] * p.PORTS
        self.in_merged = [0] * p.PORTS
        self.out_fired = {o: 0 for o in p.outputs()}
        self.out_merged = {o: 0 for o in p.outputs()}
        self.first_time = [None] * p.PORTS

    def rst_assert(self):
        """rst_ni fell: the whole clk_i domain and every port domain reset; accounting starts
        again (everything in flight is discarded)."""
        self.rst = 0
        self.reset_clk_domain()
        for port in self.ports.values():
            port.reset_assert()
            port.events = []
        self.sc_events = []

    def rst_release(self):
        self.rst = 1

    def port_rst_assert(self, k: int):
        port = self.ports[k]
        if port.pend:
            self._cover("port_reset", "pending_discarded")
        if port.cross_in.req and port.cross_in.token is not None and \
                not port.cross_in.token.taken:
            port.cross_in.token.at_reset = True
            self._cover("port_reset", "transfer_in_flight")
        if port.trig_o:
            self._cover("port_reset", "pulse_cut")
        out_token = port.cross_out.token
        if port.cross_out.req and out_token is not None and not out_token.delivered:
            self._cover("port_reset", "output_in_crossing")
        if self.outs[k].opend:
            self._cover("port_reset", "output_pending")
        if self.outs[k].timer:
            self._cover("port_reset", "delay_running")
        self.port_rst[k] = 0
        self.port_up[k].reset_first()
        port.reset_assert()

    def port_rst_release(self, k: int):
        self.port_rst[k] = 1

    # -- port domains -----------------------------------------------------------------------------
    def port_edge(self, k: int, time: int):
        self.ports[k].edge(time, bool(self.rst and self.port_rst[k]), self.port_up[k].rel)

    # -- clk_i ------------------------------------------------------------------------------------
    def up(self, k: int) -> int:
        if k in self.ports:
            return self.port_up[k].up.q
        return 1

    def clk_edge(self, time: int):
        self.clk_rises = self.clk_rises[1:] + [time]
        if not self.rst:
            # The first port-up synchronizer is reset by the port reset alone.
            for k, up in self.port_up.items():
                if self.port_rst[k]:
                    up.first.edge(1)
            return
        p = self.p
        cfg = self.active
        n = self.cycle
        # Register access in S1.
        s1 = self.req_reg
        cmd = {"commit": False, "clear": False, "rearm": False, "sw_trigger": False,
               "sw_pulse": None, "sticky_clr": 0, "irq": 0, "staged": None}
        if s1 is not None:
            self._s1(s1, cmd)
        clear = cmd["clear"]
        rearm = cmd["rearm"]
        # Events delivered in this map stage.
        trig_ev = [0] * p.PORTS
        fault_ev = [0] * p.PORTS
        merged_cnt = [0] * p.PORTS
        events = []
        transfers = {}
        for k in range(p.PORTS):
            if k in self.ports:
                cross = self.ports[k].cross_in
                clr = 1 - self.up(k)
                if cross.dst_valid(clr):
                    data = cross.data
                    trig_ev[k] = data & 1
                    fault_ev[k] = (data >> 1) & 1
                    merged_cnt[k] = (data >> 2) & 0xFF
                    transfers[k] = cross.token
            else:
                q, prev = self.sc_q[k], self.sc_prev[k]
                trig_ev[k] = q[0] & ~prev[0] & 1
                fault_ev[k] = q[1] & ~prev[1] & 1
                start = self.clk_rises[0]
                for kind, bit in ((0, trig_ev[k]), (1, fault_ev[k])):
                    if bit:
                        ev = Event(self._new_ident(), k, kind, start, n)
                        ev.fate = "delivered"
                        ev.map_cycle = n
                        ev.idle = True
                        self.sc_events.append(ev)
                        events.append(ev)
        for k, token in transfers.items():
            if token is None:
                continue
            if token.taken:
                self.errors.append(f"cycle {n}: a transfer of port {k} taken twice")
            token.taken = True
            for ev in token.delivered + token.merged:
                if ev.fate is not None:
                    self.errors.append(f"cycle {n}: event {ev.ident} of port {k} already "
                                       f"{ev.fate}")
            for ev in token.delivered:
                ev.fate = "delivered"
                ev.map_cycle = n
                ev.idle = token.idle
                events.append(ev)
            for ev in token.merged:
                ev.fate = "merged"
                ev.map_cycle = n
            self._cover("transfer", ("in_flight_delivered" if token.at_reset else
                                     "merged" if token.merged else "plain"))
        ext_ev = list(self.ext_ev)
        sw = self.sw
        # Map stage.
        raw = 0
        for k in range(p.PORTS):
            if trig_ev[k]:
                raw |= cfg.in_trig[k]
            if fault_ev[k]:
                raw |= cfg.in_fault[k]
        for e in range(p.EXT_IN):
            if ext_ev[e]:
                raw |= cfg.ext_map[e]
        raw |= sw
        chan = raw & ~cfg.gate & p.chan_mask()
        any_event = any(trig_ev) or any(fault_ev) or any(ext_ev) or bool(sw)
        out_merges = 0
        fired = {}
        merges = {}
        for o in p.outputs():
            st = self.outs[o]
            req = int(bool(chan & cfg.out_map[o]))
            fired[o], merges[o] = self._output(st, req, n, events, rearm, cfg)
            if merges[o]:
                out_merges = 1
        # Log.
        full = 0
        first = 0
        frozen = 0
        state, count = (D.RECORDING, 0) if rearm else (self.log_state, len(self.log))
        if rearm:
            self.log = []
            self.log_lost = 0
        if any_event:
            if state != D.FROZEN:
                entry = LogEntry(self.time, sum(b << k for k, b in enumerate(trig_ev)),
                                 sum(b << k for k, b in enumerate(fault_ev)),
                                 sum(b << e for e, b in enumerate(ext_ev)), sw, chan,
                                 list(merged_cnt))
                self.log.append(entry)
                first = int(count == 0)
                if count >= cfg.log_freeze:
                    self._cover("log", "to_frozen_at_0" if count == 0 else "to_frozen")
                    state = D.FROZEN
                    frozen = 1
                else:
                    state = D.POST
                if rearm:
                    self._cover("log", "event_in_rearm_cycle")
            else:
                full = 1
                self.log_lost = 1
                self._cover("log", "full")
        self.log_state = state
        # Status bank.
        in_merged_f = int(any(c != 0 for c in merged_cnt))
        sat_f = int(any(c == 255 for c in merged_cnt))
        faults = full | (in_merged_f << 1) | (out_merges << 2) | (sat_f << 3)
        enabled = faults & cfg.fault_en
        if clear:
            self.sticky = 0
            self.fault_counts = [0] * D.NUM_CODES
            self.fv = None
        self.sticky &= ~cmd["sticky_clr"] & 0xF
        self.sticky |= enabled
        for code in range(D.NUM_CODES):
            if (enabled >> code) & 1:
                self.fault_counts[code] = min(self.fault_counts[code] + 1, 0xFFFF)
                self._cover("fault", D.FAULT_NAMES[code])
        if enabled and self.fv is None:
            self.fv = (enabled, self.time)
        # Counters and first-event times.
        if clear:
            self._clear_counters()
        for k in range(p.PORTS):
            self.in_trig[k] = min(self.in_trig[k] + trig_ev[k], 0xFFFF)
            self.in_fault[k] = min(self.in_fault[k] + fault_ev[k], 0xFFFF)
            self.in_merged[k] = min(self.in_merged[k] + merged_cnt[k], 0xFFFF)
            if (trig_ev[k] or fault_ev[k]) and self.first_time[k] is None:
                self.first_time[k] = self.time
        for o in p.outputs():
            self.out_fired[o] = min(self.out_fired[o] + fired[o], 0xFFFF)
            self.out_merged[o] = min(self.out_merged[o] + merges[o], 0xFFFF)
        if events:
            self.map_events.append((n, events))
        # Interrupts.
        irq = cmd["irq"]
        if enabled:
            irq |= 1 << D.IRQ_FAULT
        if frozen:
            irq |= 1 << D.IRQ_HIST_FROZEN
        if first:
            irq |= 1 << D.IRQ_FIRST_EVENT
        self.irq_pending |= irq
        self.irq_pin = int(bool(self.irq_pending & self.irq_enable))
        self.fault_pin = int(bool(self.sticky & cfg.fault_en))
        # External inputs: synchronizer, filter, event flop (active copy of this cycle).
        for e in range(p.EXT_IN):
            s = self.ext_sync[e].q
            lvl = self.ext_lvl[e]
            diff = s != lvl
            flip = diff and self.ext_cnt[e] >= cfg.ext_filter
            if flip:
                self.ext_lvl[e] = s
                self.ext_cnt[e] = 0
            elif diff:
                self.ext_cnt[e] = (self.ext_cnt[e] + 1) & 0xFF
            else:
                if self.ext_cnt[e]:
                    self._cover("ext", ("ignored", "F>0"))  # a pulse shorter than the filter
                self.ext_cnt[e] = 0
            self.ext_ev[e] = int(flip and bool(cfg.ext_rise[e] if s else cfg.ext_fall[e]))
            if self.ext_ev[e]:
                self._cover("ext", ("rise" if s else "fall",
                                    "F0" if cfg.ext_filter == 0 else "F>0"))
            self.ext_sync[e].edge(self.ext_pins[e])
        # Same-clock port in flops.
        for k in self.sc_q:
            self.sc_prev[k] = self.sc_q[k]
            self.sc_q[k] = list(self.sc_pins[k])
        # Matrix ends of the crossings and the port-up synchronizers.
        for k, port in self.ports.items():
            clr = 1 - self.up(k)
            port.cross_in.dst_edge(clr)
            self.port_up[k].edge(bool(self.port_rst[k]), True)
        # Software pulses of the next cycle.
        if cmd["sw_trigger"]:
            self.sw = p.chan_mask()
        elif cmd["sw_pulse"] is not None:
            self.sw = cmd["sw_pulse"] & p.chan_mask()
        else:
            self.sw = 0
        # Configuration landing, time base, register port.
        if cmd["commit"]:
            self.active = self.staged.copy()
        if cmd["staged"] is not None:
            self.staged = cmd["staged"]
        self.time = self.time_load if self.time_load is not None else \
            (self.time + 1) & D.MASK64
        self.time_load = None
        self.req_reg = self.req_pins if (self.req_pins is not None and self.gnt) else None
        self.gnt = 1
        self.cycle += 1

    # -- outputs ----------------------------------------------------------------------------------
    def _output(self, st: OutState, req: int, n: int, events: list, rearm: bool, cfg):
        """One cycle of output st: rules 1-5, timer, arrival, output stage. Returns
        (fired, merges) of this cycle."""
        merges = 0
        arrival = 0
        arrival_pulse = None
        down = st.is_async and not self.up(st.slot)
        busy = st.timer != 0
        if st.timer == 1:
            arrival = 1
            arrival_pulse = st.timer_pulse
        launched = False
        kind = "async" if st.is_async else ("ext" if st.slot >= D.EXT_OUT_BASE else "same")
        if req:
            if down:
                self._cover("out_rule", (kind, "discarded"))
            elif cfg.out_oneshot[st.slot] and st.spent and not rearm:
                self._cover("out_rule", (kind, "blocked"))
            elif busy:
                self._cover("out_rule", (kind, "merged"))
                merges += 1
                if st.timer_pulse is not None:
                    st.timer_pulse.merged += 1
            else:
                launched = True
                self._cover("out_rule", (kind, "now" if cfg.out_delay[st.slot] == 0
                                         else "delayed"))
                pulse = Pulse(st.slot, list(events), n, cfg.out_delay[st.slot] == 0)
                if cfg.out_delay[st.slot] == 0:
                    arrival = 1
                    arrival_pulse = pulse
        # Timer and one-shot state.
        if down:
            st.timer = 0
            st.timer_pulse = None
        elif launched and cfg.out_delay[st.slot] != 0:
            st.timer = cfg.out_delay[st.slot]
            st.timer_pulse = pulse
        elif st.timer != 0:
            st.timer -= 1
            if st.timer == 0:
                st.timer_pulse = None
        if rearm:
            st.spent = 0
        if launched and cfg.out_oneshot[st.slot]:
            st.spent = 1
        # Output stage.
        fired = 0
        if not st.is_async:
            st.pin = arrival
            st.pin_token = arrival_pulse
            fired = arrival
            return fired, merges
        port = self.ports[st.slot]
        clr = 1 - self.up(st.slot)
        if clr:
            arrival = 0
        pending = st.opend | arrival
        if st.opend and arrival:
            merges += 1
            self._cover("out_rule", (kind, "pending_absorbed"))
            if st.opend_pulse is not None:
                st.opend_pulse.merged += 1
        ready = port.cross_out.src_ready()
        token = st.opend_pulse if st.opend else arrival_pulse
        if token is not None and st.opend:
            token.idle = False
        launch = bool(ready and pending and not clr)
        port.cross_out.src_edge(int(launch), 1, token, clr)
        if launch:
            fired = 1
            st.opend = 0
            st.opend_pulse = None
        elif clr:
            st.opend = 0
            st.opend_pulse = None
        else:
            st.opend = pending
            st.opend_pulse = token
        return fired, merges

    # -- register port ----------------------------------------------------------------------------
    def _log_error(self, cause: int, addr: int) -> int:
        self._cover("serr", cause)
        if self.serr is None:
            self.serr = (cause, addr, self.time)
        self.serr_count = min(self.serr_count + 1, 0xFFFF)
        return 1 << D.IRQ_SLAVE_ERROR

    def _s1(self, access: Access, cmd: dict):
        addr = access.addr
        if access.write:
            cause = self._write_cause(addr, access.wdata)
            if cause:
                cmd["irq"] |= self._log_error(cause, addr)
                return
            word = access.wdata & D.MASK32
            if addr == D.REG_COMMAND:
                code = word & 0xF
                if code == D.CMD_COMMIT:
                    self._commit(cmd)
                elif code == D.CMD_CLEAR:
                    cmd["clear"] = True
                    self.land_count = 0
                    self.reject_err = 0
                    self.serr = None
                    self.serr_count = 0
                elif code == D.CMD_REARM:
                    cmd["rearm"] = True
                elif code == D.CMD_SW_TRIGGER:
                    cmd["sw_trigger"] = True
            elif addr == D.REG_IRQ_ENABLE:
                self.irq_enable = word & 0x3F
            elif addr == D.REG_IRQ_PENDING:
                self.irq_pending &= ~(word & 0x3F)
            elif addr == D.REG_SW_PULSE:
                cmd["sw_pulse"] = word & 0xFF
            elif addr == D.REG_TIME_LOAD_LO:
                self.time_load_lo = word
            elif addr == D.REG_TIME_LOAD_HI:
                self.time_load = (word << 32) | self.time_load_lo
            elif addr == D.REG_FAULT_STICKY:
                cmd["sticky_clr"] = word & 0xF
            elif D.CFG_STAGED <= addr < D.CFG_STAGED + 0x100:
                cmd["staged"] = D.cfg_write(self.staged, addr - D.CFG_STAGED, word)
            return
        value, cause = self._read(addr)
        if cause:
            cmd["irq"] |= self._log_error(cause, addr)
        self.responses.append(Response(self.cycle + 3, 0 if cause else value & D.MASK32,
                                       access.id, int(bool(cause)), access.tag))

    def _commit(self, cmd: dict):
        reason = D.validate(self.p, self.staged)
        self._cover("commit", reason)
        if reason:
            self.commit_state = D.C_REJECTED
            self.reason = reason
            self.reject_err = 1
            cmd["irq"] |= 1 << D.IRQ_COMMIT_REJECTED
            return
        cmd["commit"] = True
        self.landings.append(self.cycle)
        self.commit_state = D.C_LANDED
        self.reason = 0
        self.land_count = min(self.land_count + 1, 0xFFFF)
        cmd["irq"] |= 1 << D.IRQ_COMMIT_LANDED

    def _write_cause(self, addr: int, wdata: int) -> int:
        p = self.p
        if addr in D.FIXED_WRITABLE:
            if addr == D.REG_COMMAND and not 1 <= (wdata & 0xF) <= 5:
                return D.WR_BAD_COMMAND
            return 0
        if addr < 0x80:
            return D.WR_READ_ONLY if addr in D.fixed_readable(p) else D.WR_UNMAPPED
        if D.CFG_STAGED <= addr < D.CFG_STAGED + 0x100:
            return 0 if D.cfg_mapped(p, addr - D.CFG_STAGED) else D.WR_UNMAPPED
        if D.CFG_ACTIVE <= addr < D.CFG_ACTIVE + 0x100:
            return D.WR_READ_ONLY if D.cfg_mapped(p, addr - D.CFG_ACTIVE) else D.WR_UNMAPPED
        if D.LOG_BASE <= addr < D.LOG_BASE + p.LOG_DEPTH * D.ENTRY_WORDS:
            return D.WR_READ_ONLY
        return D.WR_UNMAPPED

    def status_word(self) -> int:
        p = self.p
        up = 0
        for k in range(p.PORTS):
            up |= self.up(k) << k
        return (self.log_state | (self.fault_pin << 8) | (int(self.fv is not None) << 9)
                | (int(bool(self.log)) << 10) | (self.log_lost << 11) | (up << 16))

    def _read(self, addr: int):
        """(value, error cause) of a read in its S1 cycle (state at the start of the cycle)."""
        p = self.p
        if addr < 0x80:
            if addr not in D.fixed_readable(p):
                return 0, D.RD_UNMAPPED
            return self._fixed(addr), 0
        for region, cfg in ((D.CFG_STAGED, self.staged), (D.CFG_ACTIVE, self.active)):
            if region <= addr < region + 0x100:
                offset = addr - region
                if D.cfg_mapped(p, offset):
                    return D.cfg_word(cfg, offset), 0
                return 0, D.RD_UNMAPPED
        if D.LOG_BASE <= addr < D.LOG_BASE + p.LOG_DEPTH * D.ENTRY_WORDS:
            if self.log_state != D.FROZEN:
                return 0, D.RD_HIST_RUNNING
            index, word = divmod(addr - D.LOG_BASE, D.ENTRY_WORDS)
            if index >= len(self.log):
                return 0, D.RD_HIST_RANGE
            return self.log[index].words()[word], 0
        return 0, D.RD_UNMAPPED

    def _fixed(self, addr: int) -> int:
        p = self.p
        if addr == D.REG_MAGIC:
            return D.MAGIC
        if addr == D.REG_VERSION:
            return D.VERSION
        if addr == D.REG_PARAM:
            return p.PORTS | (p.CHANNELS << 8) | (p.EXT_IN << 16) | (p.EXT_OUT << 24)
        if addr == D.REG_PARAM_ASYNC:
            return p.PORT_ASYNC
        if addr == D.REG_PARAM_LOG:
            return p.LOG_DEPTH | (D.ENTRY_WORDS << 16) | (D.NUM_CODES << 24)
        if addr == D.REG_PARAM_LOG_BASE:
            return D.LOG_BASE
        if addr in (D.REG_COMMAND, D.REG_SW_PULSE, D.REG_TIME_LOAD_HI):
            return 0
        if addr == D.REG_IRQ_ENABLE:
            return self.irq_enable
        if addr == D.REG_IRQ_PENDING:
            return self.irq_pending
        if addr == D.REG_STATUS:
            return self.status_word()
        if addr in (D.REG_HIST_VALID, D.REG_HIST_WPTR):
            return len(self.log)
        if addr == D.REG_HIST_TRIG:
            return int(bool(self.log)) << 31
        if addr == D.REG_TIMESTAMP:
            self.latch[D.REG_TIMESTAMP_HI] = self.time >> 32
            return self.time & D.MASK32
        if addr in self.latch:
            return self.latch[addr]
        if addr == D.REG_TIME_LOAD_LO:
            return self.time_load_lo
        if addr == D.REG_COMMIT_STATUS:
            return self.commit_state | (self.reason << 8) | (self.reject_err << 16)
        if addr == D.REG_COMMIT_COUNT:
            return self.land_count
        if addr == D.REG_FAULT_STICKY:
            return self.sticky
        if addr == D.REG_FV_INFO:
            return 0 if self.fv is None else self.fv[0] | (1 << 31)
        if addr == D.REG_FV_TIME:
            self.latch[D.REG_FV_TIME_HI] = 0 if self.fv is None else self.fv[1] >> 32
            return 0 if self.fv is None else self.fv[1] & D.MASK32
        if addr == D.REG_ONESHOT_SPENT:
            word = 0
            for o, st in self.outs.items():
                word |= st.spent << o
            return word
        if addr == D.REG_FIRST_VALID:
            return sum(1 << k for k in range(p.PORTS) if self.first_time[k] is not None)
        if addr == D.REG_SERR_INFO:
            return (0 if self.serr is None else self.serr[0]) | (self.serr_count << 16)
        if addr == D.REG_SERR_ADDR:
            return 0 if self.serr is None else self.serr[1]
        if addr == D.REG_SERR_TIME:
            self.latch[D.REG_SERR_TIME_HI] = 0 if self.serr is None else self.serr[2] >> 32
            return 0 if self.serr is None else self.serr[2] & D.MASK32
        if D.REG_OUT_COUNT_EXT0 <= addr < D.REG_OUT_COUNT_EXT0 + 4:
            o = D.EXT_OUT_BASE + addr - D.REG_OUT_COUNT_EXT0
            return self.out_fired[o] | (self.out_merged[o] << 16)
        if D.REG_FAULT_COUNT0 <= addr < D.REG_FAULT_COUNT0 + D.NUM_CODES:
            return self.fault_counts[addr - D.REG_FAULT_COUNT0]
        if D.REG_IN_MERGED0 <= addr < D.REG_IN_MERGED0 + 8:
            k = 2 * (addr - D.REG_IN_MERGED0)
            word = self.in_merged[k]
            if k + 1 < p.PORTS:
                word |= self.in_merged[k + 1] << 16
            return word
        if D.REG_FIRST_TIME_LO0 <= addr < D.REG_FIRST_TIME_LO0 + 16:
            t = self.first_time[addr - D.REG_FIRST_TIME_LO0]
            self.latch[D.REG_FIRST_TIME_HI] = 0 if t is None else t >> 32
            return 0 if t is None else t & D.MASK32
        if D.REG_IN_COUNT0 <= addr < D.REG_IN_COUNT0 + 16:
            k = addr - D.REG_IN_COUNT0
            return self.in_trig[k] | (self.in_fault[k] << 16)
        if D.REG_OUT_COUNT0 <= addr < D.REG_OUT_COUNT0 + 16:
            j = addr - D.REG_OUT_COUNT0
            return self.out_fired[j] | (self.out_merged[j] << 16)
        raise AssertionError(f"fixed register {addr:#x} not modelled")

    # -- outputs as the pins show them ------------------------------------------------------------
    def gnt_pin(self) -> int:
        return self.gnt if self.rst else 0

    def response(self, cycle: int):
        """The response shown in `cycle` (None: rvalid low); drops older ones."""
        while self.responses and self.responses[0].cycle < cycle:
            self.responses.pop(0)
        if self.responses and self.responses[0].cycle == cycle:
            return self.responses[0]
        return None

    def sc_trig_o(self, j: int) -> int:
        return self.outs[j].pin

    def ext_o(self, e: int) -> int:
        return self.outs[D.EXT_OUT_BASE + e].pin

    def async_trig_o(self, j: int) -> int:
        return self.ports[j].trig_o

    # -- accounting -------------------------------------------------------------------------------
    def all_events(self) -> list:
        out = list(self.sc_events)
        for port in self.ports.values():
            out += port.events
        return out
