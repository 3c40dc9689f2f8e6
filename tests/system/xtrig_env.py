"""Matrix side of the system bench: xtrig_matrix's register-port driver, its configuration for
the system (channel k carries port k's TRIG events to the two other ports, one-shot, no
delay), the log readout, and the cross-trigger checks with expected times worked out from the
clock edges and the matrix specification's pipeline (never read from the design)."""

from collections import deque

from cocotb.triggers import FallingEdge

from system_env import PORT_NAMES, SystemMismatch, now_ps

REQ_LAYOUT = [("req", 1), ("we", 1), ("addr", 16), ("wdata", 32), ("id", 4)]
RSP_LAYOUT = [("rvalid", 1), ("rdata", 32), ("id", 4), ("err", 1)]
READ_LATENCY = 4

# Register map of the matrix (its specification's register chapter).
MAGIC = 0x5854_5247
REG_MAGIC, REG_PARAM, REG_PARAM_ASYNC = 0x000, 0x002, 0x003
REG_COMMAND, REG_SW_PULSE = 0x010, 0x013
REG_STATUS, REG_HIST_VALID = 0x020, 0x021
REG_COMMIT_STATUS = 0x028
REG_ONESHOT_SPENT, REG_FIRST_VALID, REG_FIRST_TIME_HI = 0x02E, 0x02F, 0x030
REG_IN_MERGED, REG_FIRST_TIME_LO, REG_IN_COUNT, REG_OUT_COUNT = 0x044, 0x050, 0x060, 0x070
CMD_COMMIT, CMD_CLEAR, CMD_REARM = 1, 3, 4
CFG_STAGED = 0x100
CFG_CTRL, CFG_IN_MAP, CFG_OUT_CFG = 0x00, 0x10, 0x30
LOG_BASE, ENTRY_WORDS = 0x1000, 8
LOG_FROZEN = 2
COMMIT_LANDED = 2
PORTS = 3
LOG_FREEZE = 7
# Channel 3 is routed to no output: the bench's software pulses fill the log with it.
FILL_CHANNEL = 3
# Async port pipeline (the specification's latency table): the pin is sampled at the edge
# ending cycle N, edge-detected in N+1 and launched at the edge ending N+1; the map stage is
# the clk_i cycle that begins at the second clk_i edge after the launch edge. An output of map
# stage m launches at the edge ending m and port_trig_o is high from the third port edge
# after it.
MAP_EDGES_AFTER_LAUNCH = 2
OUT_EDGES_AFTER_LAUNCH = 3


def pack(layout, values):
    word = 0
    for name, width in layout:
        word = (word << width) | (int(values.get(name, 0)) & ((1 << width) - 1))
    return word


def unpack(layout, word):
    out = {}
    for name, width in reversed(layout):
        out[name] = word & ((1 << width) - 1)
        word >>= width
    return out


class Edges:
    """Rising edges of a clock started low after `phase` ps with period `period` ps: the first
    rises half a period after the start."""

    def __init__(self, phase, period):
        self.first = phase + period // 2
        self.period = period

    def after(self, time_ps, count=1):
        """The count-th rising edge strictly after time_ps."""
        if time_ps < self.first:
            index = 0
        else:
            index = (time_ps - self.first) // self.period + 1
        return self.first + (index + count - 1) * self.period

    def is_edge(self, time_ps):
        return time_ps >= self.first and (time_ps - self.first) % self.period == 0


class RegPort:
    """Register-port driver of the common front end: one request per cycle while gnt is high,
    each read answered in order in the fourth cycle after its handshake."""

    def __init__(self, dut):
        self.dut = dut
        self.queue = deque()
        self.inflight = deque()
        self.cycle = 0
        self.errors = []
        self.tag = 0

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.xt_clk_i)
            self.cycle += 1
            rsp = unpack(RSP_LAYOUT, int(dut.xt_slv_rsp_o.value))
            if rsp["rvalid"]:
                if not self.inflight:
                    self.errors.append(f"response with no read in flight: {rsp}")
                else:
                    op = self.inflight.popleft()
                    if self.cycle - op["accept"] != READ_LATENCY or rsp["id"] != op["id"]:
                        self.errors.append(f"read of {op['addr']:#x}: response after "
                                           f"{self.cycle - op['accept']} cycles, id "
                                           f"{rsp['id']} for {op['id']}")
                    op["rdata"], op["err"], op["done"] = rsp["rdata"], rsp["err"], True
            gnt = int(dut.xt_slv_gnt_o.value)
            if gnt and self.queue and int(dut.xt_rst_ni.value):
                op = self.queue.popleft()
                op["accept"] = self.cycle
                op["id"] = self.tag & 0xF
                self.tag += 1
                dut.xt_slv_req_i.value = pack(REQ_LAYOUT, {"req": 1, "we": op["we"],
                                                           "addr": op["addr"],
                                                           "wdata": op["wdata"],
                                                           "id": op["id"]})
                if op["we"]:
                    op["done"] = True
                else:
                    self.inflight.append(op)
            else:
                dut.xt_slv_req_i.value = 0

    def post(self, we, addr, wdata=0):
        op = {"we": we, "addr": addr, "wdata": wdata, "done": False, "rdata": None,
              "err": None}
        self.queue.append(op)
        return op

    async def wait(self, ops, limit=2000):
        for _ in range(limit):
            if all(op["done"] for op in ops):
                if self.errors:
                    raise SystemMismatch("matrix register port: " + "; ".join(self.errors))
                return
            await FallingEdge(self.dut.xt_clk_i)
        raise SystemMismatch("matrix register port: accesses not done within "
                           f"{limit} cycles")

    async def write(self, addr, wdata):
        op = self.post(1, addr, wdata)
        await self.wait([op])
        # The write acts in its S1 cycle, the cycle after the handshake.
        await FallingEdge(self.dut.xt_clk_i)

    async def read_many(self, addrs):
        ops = [self.post(0, addr) for addr in addrs]
        await self.wait(ops)
        for op in ops:
            if op["err"]:
                raise SystemMismatch(f"matrix: read of {op['addr']:#x} answered with err")
        return [op["rdata"] for op in ops]

    async def read(self, addr):
        return (await self.read_many([addr]))[0]


class MatrixDomain:
    present = True

    def __init__(self, dut, periods, phases, seed):
        self.dut = dut
        self.period = periods["xt"]
        self.edges = Edges(phases["xt"], periods["xt"])
        self.port_edges = [Edges(phases[n], periods[n]) for n in ("sp", "dd", "ax")]
        self.port = RegPort(dut)
        self.release_ps = None

    def time_of(self, time_ps):
        """Time base value of the clk_i cycle in progress at time_ps (a cycle begins at its
        rising edge): 0 in the release cycle, one more at every edge after the release."""
        if time_ps < self.edges.first or time_ps < self.release_ps:
            return 0
        first_edge = self.edges.after(self.release_ps)
        if time_ps < first_edge:
            return 0
        return (time_ps - first_edge) // self.period + 1

    async def start(self):
        import cocotb
        dut = self.dut
        dut.xt_slv_req_i.value = 0
        for _ in range(3):
            await FallingEdge(dut.xt_clk_i)
        dut.xt_rst_ni.value = 1
        self.release_ps = now_ps()
        cocotb.start_soon(self.port.run())
        await FallingEdge(dut.xt_clk_i)
        magic, param, param_async = await self.port.read_many([REG_MAGIC, REG_PARAM,
                                                               REG_PARAM_ASYNC])
        if magic != MAGIC or param & 0x1F != PORTS or param_async != 0x7:
            raise SystemMismatch(f"matrix identification: magic {magic:#x}, PARAM {param:#x}, "
                               f"PARAM_ASYNC {param_async:#x}")
        await self.port.write(CFG_STAGED + CFG_CTRL, 0xF | (LOG_FREEZE << 16))
        for k in range(PORTS):
            others = 0b111 & ~(1 << k)
            await self.port.write(CFG_STAGED + CFG_IN_MAP + k, 1 << k)
            await self.port.write(CFG_STAGED + CFG_OUT_CFG + k, (1 << 12) | (others << 16))
        await self.port.write(REG_COMMAND, CMD_COMMIT)
        state = await self.port.read(REG_COMMIT_STATUS)
        if state & 7 != COMMIT_LANDED:
            raise SystemMismatch(f"matrix COMMIT not landed: COMMIT_STATUS {state:#x}")
        # Start accounting from here: the instruments' reset releases are behind.
        await self.port.write(REG_COMMAND, CMD_CLEAR)
        await self.port.write(REG_COMMAND, CMD_REARM)
        self.armed_ps = now_ps()

    async def readout(self):
        """Fill the log with software pulses of an unrouted channel until it freezes, then
        read every entry, the first-event times and the per-port counters."""
        port = self.port
        for _ in range(LOG_FREEZE + 2):
            status = await port.read(REG_STATUS)
            if status & 3 == LOG_FROZEN:
                break
            await port.write(REG_SW_PULSE, 1 << FILL_CHANNEL)
        status = await port.read(REG_STATUS)
        if (status >> 16) & 0b111 != 0b111:
            raise SystemMismatch(f"matrix STATUS {status:#x}: a port is not up")
        if status & 3 != LOG_FROZEN:
            raise SystemMismatch(f"matrix log not FROZEN after the fill pulses: STATUS "
                               f"{status:#x}")
        valid = await port.read(REG_HIST_VALID)
        words = await port.read_many([LOG_BASE + ENTRY_WORDS * r + w for r in range(valid)
                                      for w in range(ENTRY_WORDS)])
        entries = []
        for r in range(valid):
            word = words[ENTRY_WORDS * r:ENTRY_WORDS * (r + 1)]
            entries.append({"time": (word[1] << 32) | word[0], "trig": word[2] & 0xFFFF,
                            "fault": word[2] >> 16, "sw": (word[3] >> 8) & 0xFF,
                            "chan": (word[3] >> 16) & 0xFF,
                            "merged": [(word[4] >> (8 * k)) & 0xFF for k in range(PORTS)]})
        first_valid = await port.read(REG_FIRST_VALID)
        first = {}
        for k in range(PORTS):
            low = await port.read(REG_FIRST_TIME_LO + k)
            high = await port.read(REG_FIRST_TIME_HI)
            if (first_valid >> k) & 1:
                first[k] = (high << 32) | low
        counts = await port.read_many([REG_IN_COUNT + k for k in range(PORTS)]
                                      + [REG_IN_MERGED, REG_IN_MERGED + 1]
                                      + [REG_OUT_COUNT + k for k in range(PORTS)]
                                      + [REG_ONESHOT_SPENT])
        in_counts = counts[:PORTS]
        merged = [counts[PORTS] & 0xFFFF, counts[PORTS] >> 16, counts[PORTS + 1] & 0xFFFF]
        out_counts = counts[PORTS + 2:PORTS + 2 + PORTS]
        spent = counts[-1]
        return {"status": status, "entries": entries, "first": first,
                "in_trig": [c & 0xFFFF for c in in_counts],
                "in_fault": [c >> 16 for c in in_counts], "in_merged": merged,
                "out_fired": [c & 0xFFFF for c in out_counts],
                "out_merged": [c >> 16 for c in out_counts], "spent": spent}

    # ------------------------------------------------------------------------------ checks
    def expected_map_time(self, port, trig_rise_ps):
        """Time of the map stage of an event whose pin rose just after the port edge
        trig_rise_ps, with the in crossing ready (idle since the last transfer)."""
        launch = self.port_edges[port].after(trig_rise_ps, 2)
        map_start = self.edges.after(launch, MAP_EDGES_AFTER_LAUNCH)
        return self.time_of(map_start), map_start

    def expected_out_rise(self, port, map_start_ps):
        """Rise of port_trig_o for an output of the map stage that begins at map_start_ps."""
        launch = self.edges.after(map_start_ps)
        return self.port_edges[port].after(launch, OUT_EDGES_AFTER_LAUNCH)

    def check(self, name, injectors, src_edge, trig_i, trig_o, fault_o, log):
        fig = {}
        periods = [e.period for e in self.port_edges]
        entries = log["entries"]
        events = [e for e in entries if e["trig"] or e["fault"]]
        if not events:
            raise SystemMismatch(f"{name}: the matrix log holds no port event")
        first_port = min(injectors, key=lambda p: src_edge[p])
        # The log's first entry: the first injector's TRIG, at its predicted map stage.
        head = entries[0]
        want_time, map_start = self.expected_map_time(first_port, src_edge[first_port])
        if head["trig"] != 1 << first_port:
            raise SystemMismatch(f"{name}: log entry 0 TRIG bits {head['trig']:#x}, expected "
                               f"port {first_port} ({PORT_NAMES[first_port]}) alone")
        if head["time"] != want_time:
            raise SystemMismatch(f"{name}: log entry 0 at time {head['time']}, the pipeline "
                               f"gives {want_time} (trig_o rose at {src_edge[first_port]} ps)")
        # Channel k carries port k's TRIG events (and no FAULT events): entry 0's channels.
        if head["chan"] != 1 << first_port or head["sw"]:
            raise SystemMismatch(f"{name}: log entry 0 channels {head['chan']:#x}, software bits "
                               f"{head['sw']:#x}; the map gives channel {first_port} alone")
        # The bench's fill pulses are the last entries: channel FILL_CHANNEL, no port event.
        for entry in entries:
            if entry["sw"] and (entry["sw"] != 1 << FILL_CHANNEL or entry["trig"]
                                or entry["fault"] or entry["chan"] != 1 << FILL_CHANNEL):
                raise SystemMismatch(f"{name}: a fill entry reads {entry}")
        fig["log_first"] = {"port": PORT_NAMES[first_port], "time": head["time"],
                            "latency_ps": int(map_start - src_edge[first_port])}
        # Every injector's first-event time, and their order.
        for port in injectors:
            want, _ = self.expected_map_time(port, src_edge[port])
            got = log["first"].get(port)
            if got != want:
                raise SystemMismatch(f"{name}: first-event time of {PORT_NAMES[port]} {got}, "
                                   f"the pipeline gives {want}")
        order = sorted(log["first"], key=lambda p: log["first"][p])
        want_order = list(injectors)
        if sorted(injectors, key=lambda p: src_edge[p]) != want_order:
            raise SystemMismatch(f"{name}: the violations' trig_o came in another order than "
                               "injected")
        if [p for p in order if p in injectors] != want_order or order[0] != first_port:
            raise SystemMismatch(f"{name}: first-event order {[PORT_NAMES[p] for p in order]}, "
                               f"the injections came {[PORT_NAMES[p] for p in want_order]}")
        fig["first_event_order"] = [PORT_NAMES[p] for p in order]
        if len(injectors) > 1:
            fig["trig_o_gap_ps"] = int(src_edge[injectors[1]] - src_edge[injectors[0]])
        fig["first_event_times"] = {PORT_NAMES[p]: log["first"][p] for p in order}
        # The first injector's output at each other port: exact rise and the target bound.
        fig["trig_i_latency_ps"] = {}
        worst = 0.0
        for port in range(PORTS):
            if port == first_port:
                continue
            rise = trig_i[port].first_after(src_edge[first_port])
            want = self.expected_out_rise(port, map_start)
            bound = 3 * periods[first_port] + 3 * self.period + 3 * periods[port]
            if rise is None:
                raise SystemMismatch(f"{name}: no trig_i pulse at {PORT_NAMES[port]}")
            latency = int(rise - src_edge[first_port])
            if rise != want:
                raise SystemMismatch(f"{name}: trig_i of {PORT_NAMES[port]} rose at {rise} ps, "
                                   f"the pipeline gives {want} ps")
            if latency > bound:
                raise SystemMismatch(f"{name}: trig_i of {PORT_NAMES[port]} {latency} ps after "
                                   f"trig_o, the bound 3 Ts + 3 Tc + 3 Td is {bound} ps")
            fig["trig_i_latency_ps"][PORT_NAMES[port]] = latency
            worst = max(worst, latency / bound)
        fig["worst_latency_of_bound"] = round(worst, 3)
        # Accounting per port: every rising edge of trig_o and fault_o is a delivered event or
        # one unit of a merged count.
        for port in range(PORTS):
            edges = len(trig_o[port].rises_after(self.armed_ps)) + \
                len(fault_o[port].rises_after(self.armed_ps))
            got = log["in_trig"][port] + log["in_fault"][port] + log["in_merged"][port]
            if edges != got:
                raise SystemMismatch(f"{name}: {PORT_NAMES[port]}: {edges} rising edges of "
                                   f"trig_o and fault_o, the matrix counts {got} (TRIG "
                                   f"{log['in_trig'][port]}, FAULT {log['in_fault'][port]}, "
                                   f"merged {log['in_merged'][port]})")
        # One-shot: each receiver's trig_i pulsed once; an output fires once per port at most.
        for port in range(PORTS):
            pulses = len(trig_i[port].rises_after(self.armed_ps))
            if pulses != log["out_fired"][port] or pulses > 1:
                raise SystemMismatch(f"{name}: {PORT_NAMES[port]}: {pulses} trig_i pulses, "
                                   f"OUT_FIRED {log['out_fired'][port]}, one-shot allows 1")
        pulsed = sum(1 << port for port in range(PORTS)
                     if trig_i[port].rises_after(self.armed_ps))
        if log["spent"] & 0xFFFF != pulsed or log["out_merged"] != [0] * PORTS:
            raise SystemMismatch(f"{name}: ONESHOT_SPENT {log['spent']:#x}, OUT_MERGED "
                               f"{log['out_merged']}; the ports that got a pulse: {pulsed:#x}")
        fig["log_entries"] = len(entries)
        fig["in_counts"] = {PORT_NAMES[p]: (log["in_trig"][p], log["in_fault"][p],
                                            log["in_merged"][p]) for p in range(PORTS)}
        return fig
