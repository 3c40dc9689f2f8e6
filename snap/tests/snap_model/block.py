"""Cycle model of snap_chain: controller (sequencer, deserializer timing, snapshot memory,
configuration, status, time base, register port) around a stream-level chain.

Cycle 0 is the cycle in which rst_ni is released; the time base reads c in cycle c until a
load. step() takes the inputs of one cycle; the outputs of a cycle (trig_o, fault_o, irq_o,
gnt, the response) are read before its step."""

from dataclasses import dataclass

from . import defs as D
from .chain import Chain

MASK64 = (1 << 64) - 1
# The done cycle of an abandoned dump is not fixed by the specification (the header line
# waits for the RAM port); the model puts it this many cycles after the abandon cycle and
# the benches compare nothing cycle by cycle in between.
ABANDON_DONE = 2
ABANDON_WINDOW = 12


@dataclass
class Access:
    write: bool
    addr: int
    wdata: int = 0
    id: int = 0
    tag: int = 0


@dataclass
class Response:
    cycle: int
    rdata: int
    id: int
    err: int
    tag: int
    exact: bool = True  # False: the value is not fixed by the specification in this cycle


@dataclass
class Snapshot:
    accept: int
    source: int
    mask: int
    lanes: int
    slot: int
    wraps: bool
    payload: int  # P
    lines: int  # Z
    beats: int  # B
    first_token: int = 0
    last_beat: int = 0
    done: int = 0
    time: int = 0
    words: list = None
    bad: bool = False
    abandon: int = None  # abandon cycle, None for a dump whose payload all came back
    received: int = 0  # payload words received before the abandon cycle


class Block:
    def __init__(self, p: D.Params, chain: Chain = None, data_at=None):
        """chain: the chain as built (default: the correct one); data_at(cycle) -> list of
        data_i values per segment of the chain, in the chain's order."""
        self.p = p
        self.chain = chain or Chain.correct(p)
        self.data_at = data_at
        self.reset()

    # -----------------------------------------------------------------------------------------
    def reset(self):
        p = self.p
        self.chain.reset()
        self.cycle = 0
        self.time = 0
        self.trig_q = 0
        self.s1 = None
        self.responses = []
        self.trig_o = 0
        self.fault_o = 0
        self.irq_o = 0
        self.staged = D.reset_config(p)
        self.active = self.staged
        self.commit_state = D.COMMIT_NONE
        self.reason = 0
        self.reject_err = 0
        self.land_count = 0
        self.last_landing = -1000
        self.irq_enable = 0
        self.irq_pending = 0
        self.serr = None
        self.serr_count = 0
        self.load_lo = 0
        self.latch_ts = 0
        self.latch_fv = 0
        self.latch_serr = 0
        self.sticky = 0
        self.counts = [0] * D.NUM_FAULTS
        self.fv = None  # (code, segment, pos, seen, time)
        self.faults_at = {}  # hand-over cycle -> [(code, segment, pos, seen)]
        # fault_en of the copy active in the previous cycle: the copy under which the faults
        # handed over in this cycle were decided (the status bank's event gate)
        self.decided_en = self.staged.fault_en
        self.busy_kind = None
        self.busy_until = -1
        self.snap = None
        self.test = None
        self.select = None
        self.rearm_queued = False
        self.test_queued = False
        self.timer = None  # unknown until its first load
        self.dump_cycles = 0
        self.dump_cycles_known = True  # False after an abandoned dump (no measurement)
        self.chain_len = 0
        self.sel_readback = 0
        self.seq_no = 0
        self.test_no_return = False  # the bench breaks the token wire during tests
        self.test_bad_pattern = False  # the bench corrupts the beats of tests
        self.select_no_return = False  # the bench breaks the token wire during select passes
        self.dump_xor = {}  # payload word -> bits the bench inverts on the tail
        self.readback_known = True
        self.chain_plan = {}  # cycle -> token fields chain_ctl_o must carry
        self.head_plan = {}  # cycle -> chain_head_o value
        self.mem = {}
        self.empty_memory()
        # bench-visible log
        self.snapshots = []
        self.triggers = []  # (cycle, sources, outcome)
        self.tests = []
        self.selects = []
        self.rearms = []

    def empty_memory(self):
        self.empties = getattr(self, "empties", 0) + 1
        self.next = 0
        self.nofit = False
        self.wrapped = False
        self.held = 0
        self.valid = 0
        self.last = 0

    # -- what the design shows in the current cycle -------------------------------------------
    def gnt(self) -> int:
        return int(self.cycle >= 1)

    def pins_out(self) -> tuple:
        return self.trig_o, self.fault_o, self.irq_o

    def response_now(self):
        if self.responses and self.responses[0].cycle == self.cycle:
            return self.responses[0]
        return None

    @property
    def idle(self) -> bool:
        return self.busy_until < self.cycle

    def full(self) -> bool:
        return bool(self.active.stop_when_full and (self.nofit or self.wrapped))

    def dump_running(self) -> bool:
        return self.busy_kind == "snap" and not self.idle

    # -- one cycle ----------------------------------------------------------------------------
    def step(self, trig_pin: int, request: Access = None):
        p = self.p
        c = self.cycle
        now = self.time
        rsp = self.response_now()
        if rsp is not None:
            self.responses.pop(0)
        idle = self.idle
        active = self.active

        # S1 of the access handshaken in the previous cycle
        access = self.s1
        cmd = 0
        serr = None
        irq_ev = 0
        staged_write = None
        time_load = None
        pending_w1c = None
        enable_write = None
        sticky_w1c = 0
        chain_test_write = False
        if access is not None and not access.write:
            value, cause, exact = self.read_value(access.addr, now)
            if cause:
                serr = (cause, access.addr)
                value = 0
            self.responses.append(Response(c + D.READ_LATENCY - 1, value, access.id,
                                           int(bool(cause)), access.tag, exact))
        elif access is not None:
            cause, action = self.decode_write(access.addr, access.wdata)
            if cause:
                serr = (cause, access.addr)
            elif action[0] == "cmd":
                cmd = action[1]
            elif action[0] == "staged":
                staged_write = action[1]
            elif action[0] == "time_lo":
                self.load_lo = access.wdata
            elif action[0] == "time_hi":
                time_load = (access.wdata << 32) | self.load_lo
            elif action[0] == "irq_enable":
                enable_write = access.wdata & ((1 << D.NUM_IRQ) - 1)
            elif action[0] == "irq_pending":
                pending_w1c = access.wdata & ((1 << D.NUM_IRQ) - 1)
            elif action[0] == "sticky":
                sticky_w1c = access.wdata & 0xF
            elif action[0] == "chain_test":
                chain_test_write = True
        clear = cmd == D.CMD_CLEAR

        # Trigger sources of this cycle
        sources = 0
        if self.trig_q and active.trig_in_en:
            sources |= 1 << D.SRC_TRIG_IN
        if cmd == D.CMD_SW_TRIGGER:
            sources |= 1 << D.SRC_SOFTWARE
        timer_fire = self.timer == 0
        if timer_fire and active.periodic_en:
            sources |= 1 << D.SRC_PERIODIC

        # Commit (cmn_cfg_shadow with land_en = idle): an idle cycle serves a landing and a
        # queued REARM first, then a chain-test start, then a trigger
        land_en = idle
        pending = self.commit_state == D.COMMIT_PENDING
        commit_act = cmd == D.CMD_COMMIT and not pending
        cancel_act = cmd == D.CMD_CANCEL and pending
        reason = D.validate(self.staged, p) if commit_act else 0
        reject = commit_act and reason != 0
        land_ready = (pending and cmd != D.CMD_CANCEL) or (commit_act and not reject)
        land = land_ready and land_en
        landing_cfg = self.staged
        if reject:
            self.commit_state, self.reason = D.COMMIT_REJECTED, reason
            irq_ev |= 1 << D.IRQ_COMMIT_REJECTED
        elif land:
            self.commit_state, self.reason = D.COMMIT_LANDED, 0
        elif commit_act:
            self.commit_state, self.reason = D.COMMIT_PENDING, 0
        elif cancel_act:
            self.commit_state = D.COMMIT_CANCELLED
        self.reject_err = int((self.reject_err and not clear) or reject)
        if clear:
            self.land_count = int(land)
        elif land:
            self.land_count = min(self.land_count + 1, D.COUNT_MAX)
        if staged_write is not None and not pending and cmd != D.CMD_COMMIT:
            self.staged = staged_write
        if land:
            irq_ev |= 1 << D.IRQ_COMMIT_LANDED
            self.last_landing = c

        # REARM and chain test
        if cmd == D.CMD_REARM:
            self.rearm_queued = True
        rearm_now = self.rearm_queued and idle
        if chain_test_write and not self.test_queued and not (
                self.busy_kind == "test" and not idle):
            self.test_queued = True
        test_start = self.test_queued and idle and not land

        accept = False
        if sources:
            if not idle or land or rearm_now or test_start:
                self.add_fault(c + 1, D.TRIG_MISSED, 0, 0, sources)
                self.triggers.append((c, sources, "missed"))
            elif self.full():
                self.add_fault(c + 1, D.TRIG_FULL, 0, 0, sources)
                self.triggers.append((c, sources, "refused"))
            else:
                accept = True
                self.triggers.append((c, sources, "accepted"))

        # Timer
        if land:
            self.timer = (landing_cfg.period - 1) & D.MASK32
        elif rearm_now:
            self.timer = (active.period - 1) & D.MASK32
        elif self.timer is not None:
            self.timer = ((active.period - 1) & D.MASK32) if timer_fire else self.timer - 1

        # Passes started in this cycle
        if accept:
            self.start_snapshot(c, sources)
        elif land:
            new_mask = landing_cfg.select
            if new_mask != active.select:
                self.empty_memory()
                self.start_select(c, new_mask)
            self.active = landing_cfg
        elif test_start:
            self.test_queued = False
            self.start_test(c)
        if rearm_now:
            self.rearm_queued = False
            self.empty_memory()
            self.rearms.append(c)

        # Events of passes running
        irq_ev |= self.pass_events(c)

        # Status bank: faults handed over in this cycle, gated by the copy active in the cycle
        # that decided them (a landing in that cycle takes effect only after it); the pin is
        # masked by the copy active in this cycle
        handed = self.faults_at.pop(c, [])
        enabled = [f for f in handed if (self.decided_en >> f[0]) & 1]
        self.decided_en = active.fault_en
        vector = 0
        for f in enabled:
            vector |= 1 << f[0]
        sticky_clear = 0xF if clear else sticky_w1c
        self.sticky = (self.sticky & ~sticky_clear) | vector
        for code in range(D.NUM_FAULTS):
            hits = sum(1 for f in enabled if f[0] == code)
            hit = 1 if hits else 0
            if clear:
                self.counts[code] = hit
            elif hit:
                self.counts[code] = min(self.counts[code] + 1, D.COUNT_MAX)
        if enabled and (clear or self.fv is None):
            first = min(enabled, key=lambda f: f[0])
            self.fv = (first[0], first[1], first[2], first[3], now)
        elif clear:
            self.fv = None
        if enabled:
            irq_ev |= 1 << D.IRQ_FAULT

        # Slave error log
        if serr is not None:
            irq_ev |= 1 << D.IRQ_SLAVE_ERROR
            if clear or self.serr is None:
                self.serr = (serr[0], serr[1], now)
            self.serr_count = 1 if clear else min(self.serr_count + 1, D.COUNT_MAX)
        if clear and serr is None:
            self.serr = None
            self.serr_count = 0

        # Interrupts
        if enable_write is not None:
            self.irq_enable = enable_write
        if pending_w1c is not None:
            self.irq_pending &= ~pending_w1c
        self.irq_pending |= irq_ev

        # Output flops of the next cycle
        self.trig_o = int(bool(enabled) or cmd == D.CMD_SW_TRIGGER)
        self.fault_o = int(bool(self.sticky & active.fault_en))
        self.irq_o = int(bool(self.irq_pending & self.irq_enable))

        # Time base, register port, trigger flop
        self.time = time_load if time_load is not None else (now + 1) & MASK64
        self.s1 = request
        self.trig_q = trig_pin
        self.cycle += 1

    def add_fault(self, cycle, code, segment, pos, seen):
        self.faults_at.setdefault(cycle, []).append((code, segment, pos, seen))

    # -- passes ---------------------------------------------------------------------------------
    def start_snapshot(self, accept: int, sources: int):
        p = self.p
        cfg = self.active
        source = min(s for s in range(3) if (sources >> s) & 1)
        payload = p.payload_words(cfg.select)
        lines = p.slot_lines(cfg.select)
        beats = p.beats(cfg.select, cfg.chain_w)
        wraps = (not cfg.stop_when_full) and self.nofit
        snap = Snapshot(accept, source, cfg.select, cfg.chain_w, 0 if wraps else self.next,
                        wraps, payload, lines, beats)
        m = self.chain.stages
        snap.first_token = accept + p.SEGMENTS + 1
        snap.last_beat = snap.first_token + beats + m + 1
        snap.done = snap.last_beat + 3
        # A payload not all back by t + B + 80 is abandoned in that cycle.
        limit = snap.first_token + beats + D.DUMP_TIMEOUT
        if snap.last_beat > limit:
            snap.abandon = limit
            snap.received, segment = abandon_outcome(p, snap, m, limit)
            snap.done = limit + ABANDON_DONE
            self.add_fault(limit + 1, D.CHAIN_BROKEN, segment, snap.received, 0)
        self.chain_plan[accept + 1] = {"cap": 1, "cnt": p.SEGMENTS - 1, "shift": 0}
        for beat in range(beats):
            self.chain_plan[snap.first_token + beat] = {
                "mode": 1, "shift": 1, "cap": 0, "lanes_log2": cfg.chain_w.bit_length() - 1}
            self.head_plan[snap.first_token + beat + 1] = 0
        self.snap = snap
        self.busy_kind = "snap"
        self.busy_until = snap.done

    def start_select(self, landing: int, new_mask: int):
        p = self.p
        head = [(new_mask >> k) & 1 for k in range(p.SEGMENTS)]
        first_token = landing + 1
        end = first_token + self.chain.stages + 2 + p.SEGMENTS - 1
        if self.select_no_return:
            end = landing + 2 * p.SEGMENTS + D.TEST_TIMEOUT
        for k in range(p.SEGMENTS):
            self.chain_plan[first_token + k] = {"mode": 0, "shift": 1, "cap": 0}
            self.head_plan[first_token + k + 1] = head[k]
        self.select = (landing, head, end)
        self.busy_kind = "select"
        self.busy_until = end
        self.sel_readback = 0

    def start_test(self, start: int):
        first_token = start + 1
        stages = self.chain.stages
        if stages + 3 <= D.TEST_TIMEOUT and not self.test_no_return:
            end = first_token + stages + 3
        else:
            end = first_token + D.TEST_TIMEOUT
        marker = int("10" * 16, 2) & ((1 << self.p.CHAIN_W) - 1)
        for k in range(2):
            self.chain_plan[first_token + k] = {"mode": 2, "shift": 1, "cap": 0}
        self.head_plan[first_token + 1] = ~marker & ((1 << self.p.CHAIN_W) - 1)
        self.head_plan[first_token + 2] = marker
        self.test = (start, end)
        self.busy_kind = "test"
        self.busy_until = end

    def pass_events(self, c: int) -> int:
        """Events of the running pass in cycle c; returns interrupt events."""
        p = self.p
        irq = 0
        snap = self.snap
        if snap is not None and self.busy_kind == "snap":
            offsets = self.chain.capture_offsets(p.SEGMENTS)
            if c == snap.accept + p.SEGMENTS:
                snap.time = self.time
                snap.captured_cycle = c
            if c == snap.accept + p.SEGMENTS + max(offsets):
                # a segment past the SEGMENTS-th place captures one cycle later per place
                base = snap.accept + p.SEGMENTS
                if self.data_at:
                    data = [self.data_at(base + off)[j] for j, off in enumerate(offsets)]
                else:
                    data = [0] * len(self.chain.segments)
                snap.words = self.chain.dump_words(data, snap.payload)
                for word, bits in self.dump_xor.items():
                    snap.words[word] ^= bits
                self.check_headers(snap)
                if snap.abandon is not None:
                    # words not received (and the zeros past P) are undefined
                    snap.words = snap.words[:snap.received]
            if c == snap.done:
                irq |= self.finish_snapshot(snap)
                self.snap = None
        if self.select is not None and c == self.select[2]:
            landing, head, _ = self.select
            readback = self.chain.select_pass(head)
            self.sel_readback = sum(bit << k for k, bit in enumerate(readback))
            self.readback_known = not self.select_no_return
            if self.select_no_return:
                self.add_fault(c + 1, D.CHAIN_LENGTH, 0, 0, 0)
            self.selects.append((landing, c))
            self.select = None
        if self.test is not None and c == self.test[1]:
            start, end = self.test
            stages = self.chain.stages
            returned = stages + 3 <= D.TEST_TIMEOUT and not self.test_no_return
            found = stages if returned else 0
            good = returned and not self.test_bad_pattern
            self.chain_len = found | int(returned) << 8 | int(good) << 9 | 1 << 31
            if not (returned and good and found == p.SEGMENTS):
                self.add_fault(c + 1, D.CHAIN_LENGTH, 0, found, int(returned) | int(good) << 1)
            irq |= 1 << D.IRQ_TEST_DONE
            self.tests.append((start, end, found))
            self.test = None
        return irq

    def check_headers(self, snap: Snapshot):
        p = self.p
        lanes = snap.lanes
        pos = 0
        m = self.chain.stages
        for seg in p.selected(snap.mask):
            if snap.abandon is not None and pos >= snap.received:
                break
            want = p.header(seg)
            seen = snap.words[pos]
            if seen != want:
                snap.bad = True
                last_beat = (pos + 1) * 32 // lanes - 1
                in_tail = snap.first_token + m + 2 + last_beat
                self.add_fault(in_tail + 2, D.CHAIN_BROKEN, seg, pos, seen)
            pos += p.rw(seg)

    def finish_snapshot(self, snap: Snapshot) -> int:
        p = self.p
        irq = 1 << D.IRQ_SNAP_DONE
        was_full = self.full()
        s = snap.slot
        if snap.abandon is not None:
            snap.bad = True
        header = [snap.time & D.MASK32, snap.time >> 32 & D.MASK32, snap.mask,
                  (snap.payload & 0xFFF) | snap.source << 12 | int(snap.bad) << 14
                  | (self.seq_no & 0xFFFF) << 16]
        self.mem[s] = header
        fill = 0 if snap.abandon is None else None
        words = snap.words + [fill] * (4 * (snap.lines - 1) - len(snap.words))
        for line in range(snap.lines - 1):
            self.mem[s + 1 + line] = words[4 * line:4 * line + 4]
        self.next = s + snap.lines
        self.nofit = s + 2 * snap.lines > p.DEPTH
        if snap.wraps:
            self.wrapped = True
        if not self.wrapped:
            self.held += 1
        self.valid = max(self.valid, s + snap.lines)
        self.last = s
        snap.seq = self.seq_no
        snap.epoch = self.empties
        self.seq_no = (self.seq_no + 1) & 0xFFFF
        if snap.abandon is None:
            self.dump_cycles = min(snap.last_beat - snap.first_token + 1, D.COUNT_MAX)
            self.dump_cycles_known = True
        else:
            self.dump_cycles_known = False  # the text gives no measurement of an abandon
        if self.full() and not was_full:
            irq |= 1 << D.IRQ_MEM_FULL
        self.snapshots.append(snap)
        return irq

    # -- register reads -------------------------------------------------------------------------
    def status_word(self) -> int:
        busy = not self.idle
        word = (0 if self.dump_running() else 2)
        word |= self.fault_o << D.ST_FAULT
        word |= int(self.fv is not None) << D.ST_FV_VALID
        word |= int(self.held > 0) << D.ST_HELD
        word |= int(busy and self.busy_kind == "snap") << D.ST_SNAP_RUN
        word |= int(busy and self.busy_kind == "select") << D.ST_SELECT_RUN
        word |= int(busy and self.busy_kind == "test") << D.ST_TEST_RUN
        word |= int(self.full()) << D.ST_FULL
        word |= int(self.wrapped) << D.ST_WRAPPED
        word |= int(self.rearm_queued) << D.ST_REARM_QUEUED
        word |= int(self.test_queued) << D.ST_TEST_QUEUED
        return word

    def read_value(self, addr: int, now: int):
        """(value, error cause, exact) of a read in its S1 cycle."""
        p = self.p
        c = self.cycle
        if p.MEM_BASE <= addr < p.MEM_BASE + p.SNAP_WORDS:
            line, word = (addr - p.MEM_BASE) >> 2, (addr - p.MEM_BASE) & 3
            if self.dump_running():
                return 0, D.SERR_RD_HIST_RUNNING, True
            if line >= self.valid:
                return 0, D.SERR_RD_HIST_RANGE, True
            value = self.mem[line][word]
            return (0, 0, False) if value is None else (value, 0, True)
        for base in (D.CFG_STAGED, D.CFG_ACTIVE):
            if base <= addr < base + D.CFG_WORDS:
                cfg = self.staged if base == D.CFG_STAGED else self.active
                return cfg.words()[addr - base], 0, True
        if D.REG_SEG_TABLE <= addr < D.REG_SEG_TABLE + p.SEGMENTS:
            return p.SEG_ID_TAB[addr - D.REG_SEG_TABLE] | p.SEG_W_TAB[
                addr - D.REG_SEG_TABLE] << 8, 0, True
        settled = c - self.last_landing > p.SEGMENTS + 1
        fv = self.fv
        values = {
            D.REG_MAGIC: D.MAGIC,
            D.REG_VERSION: D.VERSION,
            D.REG_PARAM: p.SEGMENTS | p.CHAIN_W << 8 | p.CAP_LAT << 16,
            D.REG_PARAM_WORDS: p.SNAP_WORDS,
            D.REG_PARAM_MEM_BASE: p.MEM_BASE,
            D.REG_PARAM_CODES: D.NUM_FAULTS | 16 << 8 | D.NUM_REASONS << 16,
            D.REG_COMMAND: 0,
            D.REG_IRQ_ENABLE: self.irq_enable,
            D.REG_IRQ_PENDING: self.irq_pending,
            D.REG_CHAIN_TEST: 0,
            D.REG_STATUS: self.status_word(),
            D.REG_HIST_VALID: self.valid,
            D.REG_HIST_WPTR: self.next,
            D.REG_HIST_TRIG: self.last | int(self.held > 0) << 31,
            D.REG_TIMESTAMP: now & D.MASK32,
            D.REG_TIMESTAMP_HI: self.latch_ts,
            D.REG_TIME_LOAD_LO: self.load_lo,
            D.REG_TIME_LOAD_HI: 0,
            D.REG_COMMIT_STATUS: self.commit_state | self.reason << 8 | self.reject_err << 16,
            D.REG_COMMIT_COUNT: self.land_count,
            D.REG_FAULT_STICKY: self.sticky,
            D.REG_FV_INFO: 0 if fv is None else fv[0] | fv[1] << 8 | 1 << 31,
            D.REG_FV_POS: 0 if fv is None else fv[2] & 0xFFFF,
            D.REG_FV_SEEN: 0 if fv is None else fv[3] & D.MASK32,
            D.REG_FV_TIME: 0 if fv is None else fv[4] & D.MASK32,
            D.REG_FV_TIME_HI: self.latch_fv,
            D.REG_SERR_INFO: 0 if self.serr is None else self.serr[0] | self.serr_count << 16,
            D.REG_SERR_ADDR: 0 if self.serr is None else self.serr[1],
            D.REG_SERR_TIME: 0 if self.serr is None else self.serr[2] & D.MASK32,
            D.REG_SERR_TIME_HI: self.latch_serr,
            D.REG_SNAP_HELD: self.held | self.seq_no << 16,
            D.REG_SNAP_GEOM: p.payload_words(self.active.select)
            | p.slot_lines(self.active.select) << 16,
            D.REG_DUMP_BEATS: p.beats(self.active.select, self.active.chain_w),
            D.REG_DUMP_CYCLES: self.dump_cycles,
            D.REG_CHAIN_LEN: self.chain_len,
            D.REG_SEL_READBACK: self.sel_readback,
        }
        for code in range(D.NUM_FAULTS):
            values[D.REG_FAULT_COUNT0 + code] = self.counts[code]
        if addr not in values:
            return 0, D.SERR_RD_UNMAPPED, True
        exact = True
        if addr in (D.REG_SNAP_GEOM, D.REG_DUMP_BEATS) and not settled:
            exact = False
        if addr == D.REG_SEL_READBACK and (self.busy_kind == "select" and not self.idle
                                           or not self.readback_known):
            exact = False
        if addr == D.REG_DUMP_CYCLES and (self.dump_running() or not self.dump_cycles_known):
            exact = False
        if addr == D.REG_TIMESTAMP:
            self.latch_ts = now >> 32 & D.MASK32
        if addr == D.REG_FV_TIME:
            self.latch_fv = 0 if fv is None else fv[4] >> 32 & D.MASK32
        if addr == D.REG_SERR_TIME:
            self.latch_serr = 0 if self.serr is None else self.serr[2] >> 32 & D.MASK32
        return values[addr] & D.MASK32, 0, exact

    # -- register writes ------------------------------------------------------------------------
    def decode_write(self, addr: int, wdata: int):
        p = self.p
        if D.CFG_STAGED <= addr < D.CFG_STAGED + D.CFG_WORDS:
            if self.commit_state == D.COMMIT_PENDING:
                return D.SERR_WR_STAGED_LOCKED, None
            return 0, ("staged", self.staged.with_word(addr - D.CFG_STAGED, wdata, p))
        if D.CFG_ACTIVE <= addr < D.CFG_ACTIVE + D.CFG_WORDS:
            return D.SERR_WR_READ_ONLY, None
        if p.MEM_BASE <= addr < p.MEM_BASE + p.SNAP_WORDS:
            return D.SERR_WR_READ_ONLY, None
        if addr == D.REG_COMMAND:
            code = wdata & 0xF
            if 1 <= code <= 5:
                return 0, ("cmd", code)
            return D.SERR_WR_BAD_COMMAND, None
        writable = {D.REG_IRQ_ENABLE: "irq_enable", D.REG_IRQ_PENDING: "irq_pending",
                    D.REG_CHAIN_TEST: "chain_test", D.REG_TIME_LOAD_LO: "time_lo",
                    D.REG_TIME_LOAD_HI: "time_hi", D.REG_FAULT_STICKY: "sticky"}
        if addr in writable:
            return 0, (writable[addr], wdata)
        if self.read_only(addr):
            return D.SERR_WR_READ_ONLY, None
        return D.SERR_WR_UNMAPPED, None

    def read_only(self, addr: int) -> bool:
        p = self.p
        fixed = {D.REG_MAGIC, D.REG_VERSION, D.REG_PARAM, D.REG_PARAM_WORDS,
                 D.REG_PARAM_MEM_BASE, D.REG_PARAM_CODES, D.REG_STATUS, D.REG_HIST_VALID,
                 D.REG_HIST_WPTR, D.REG_HIST_TRIG, D.REG_TIMESTAMP, D.REG_TIMESTAMP_HI,
                 D.REG_COMMIT_STATUS, D.REG_COMMIT_COUNT, D.REG_FV_INFO, D.REG_FV_POS,
                 D.REG_FV_SEEN, D.REG_FV_TIME, D.REG_FV_TIME_HI, D.REG_SERR_INFO,
                 D.REG_SERR_ADDR, D.REG_SERR_TIME, D.REG_SERR_TIME_HI, D.REG_SNAP_HELD,
                 D.REG_SNAP_GEOM, D.REG_DUMP_BEATS, D.REG_DUMP_CYCLES, D.REG_CHAIN_LEN,
                 D.REG_SEL_READBACK}
        fixed |= {D.REG_FAULT_COUNT0 + k for k in range(D.NUM_FAULTS)}
        fixed |= {D.REG_SEG_TABLE + i for i in range(p.SEGMENTS)}
        return addr in fixed


def abandon_outcome(p: D.Params, snap: Snapshot, stages: int, abandon: int) -> tuple:
    """(payload words received before the abandon cycle, expected segment) of a dump
    abandoned in cycle `abandon`: word w is complete in the cycle its last beat is in the
    tail flop; a word that completes in the abandon cycle is not received. The expected
    segment is the one whose record holds the first word not received."""
    per_word = 32 // snap.lanes
    received = 0
    for word in range(snap.payload):
        last = snap.first_token + stages + 2 + (word + 1) * per_word - 1
        if last < abandon:
            received = word + 1
    pos = 0
    for seg in p.selected(snap.mask):
        if received < pos + p.rw(seg):
            return received, seg
        pos += p.rw(seg)
    return received, None
