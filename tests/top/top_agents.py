"""Cycle-accurate agents of the top bench: the watched-port agent and the slave master.

Both are plain objects called once per cycle by the bench: drive() returns the pins of the
cycle, observe() takes the block's outputs of the cycle.
"""

from collections import deque

from sp_model.defs import (ADDR_W, DATA_W, ID_W, OUTSTANDING, WR_TRACK, PortCycle, mask)

ADDR_MASK = mask(ADDR_W)
DATA_MASK = mask(DATA_W)
NUM_IDS = 1 << ID_W
SLAVE_READ_LATENCY = 4

FAULT_KINDS = ("REQ_UNSTABLE", "ORPHAN_RSP", "ID_REUSE", "GNT_TIMEOUT", "RAW_MISMATCH",
               "OUTSTANDING_OVF")


class MonAgent:
    """Watched-port agent: a requester, an arbiter and a memory in one.

    Legal random traffic (requests held until granted, random grant delays under the grant
    limit, reads answered once each, out of order, with the memory's data) unless a fault is
    injected with inject(kind). A script (a list of PortCycle) overrides the random traffic
    cycle by cycle."""

    def __init__(self, rng, addrs=None):
        self.rng = rng
        self.addrs = list(addrs or [0x0100, 0x0104, 0x0108, 0x010C, 0x0110, 0x0114, 0x8000,
                                    0xFFFF])
        self.mem = {a: rng.getrandbits(DATA_W) for a in self.addrs}
        self.enabled = False
        self.p_req = 0.6
        self.p_we = 0.4
        self.max_gnt_delay = 3
        self.p_rsp = 0.6
        self.rsp_delay = (1, 6)
        self.p_idle_gnt = 0.2
        self.p_trig = 0.0
        self.p_reuse_recent = 0.5
        self.gnt_limit = 64
        self.cur = None                 # the request on the pins, until granted
        self.outstanding = {}           # id -> dict(data, ready, expect, addr)
        self.last_freed = deque(maxlen=4)
        self.wr_hist = deque(maxlen=WR_TRACK)
        self.pending = []               # injections asked for, in order
        self.injected = []              # (cycle, kind) of every injection made
        self.script = deque()
        self.hold_rsp = False
        self.granted_reads = 0
        self.granted_writes = 0
        self.responses = 0
        # Share of injected stale answers that carry an older write's data to the address
        # (the rest flip a bit); 0 keeps no older values.
        self.p_stale_old = 0.0
        self.older = {}                 # addr -> values of its older writes, oldest first
        # (cycle, id, addr, data of the newest write at the grant, data returned) of every
        # answer, when a list is set here.
        self.rsp_log = None

    # ------------------------------------------------------------------ control
    def inject(self, kind):
        assert kind in FAULT_KINDS, kind
        self.pending.append(kind)

    def run_script(self, cycles):
        self.script.extend(cycles)

    def busy(self):
        return bool(self.script) or bool(self.pending)

    def forget_all(self):
        """Drop every outstanding read without answering it (used to quiesce)."""
        self.outstanding.clear()
        self.cur = None

    # ------------------------------------------------------------------ one cycle
    def _junk_req(self, port):
        port.we = self.rng.getrandbits(1)
        port.addr = self.rng.getrandbits(ADDR_W)
        port.wdata = self.rng.getrandbits(DATA_W)
        port.id = self.rng.getrandbits(ID_W)

    def _junk_rsp(self, port):
        port.rdata = self.rng.getrandbits(DATA_W)
        port.rsp_id = self.rng.getrandbits(ID_W)

    def drive(self, cycle):
        if self.script:
            return self.script.popleft()
        port = PortCycle()
        if not self.enabled and not self.outstanding and self.cur is None:
            self._junk_req(port)
            self._junk_rsp(port)
            return port
        rng = self.rng
        kind = self.pending[0] if self.pending else None
        # --- response channel
        retired = None
        ready = [i for i, r in self.outstanding.items() if r["ready"] <= cycle]
        if kind == "ORPHAN_RSP":
            free = [i for i in range(NUM_IDS) if i not in self.outstanding]
            if free:
                port.rvalid = 1
                port.rsp_id = rng.choice(free)
                port.rdata = rng.getrandbits(DATA_W)
                self._done(cycle, kind)
        elif ready and not self.hold_rsp and (rng.random() < self.p_rsp or
                                               len(self.outstanding) == NUM_IDS):
            rid = None
            corrupt = False
            if kind == "RAW_MISMATCH":
                expecting = [i for i in ready if self.outstanding[i]["expect"]]
                if expecting:
                    rid = rng.choice(expecting)
                    corrupt = True
            if rid is None:
                rid = rng.choice(ready)
            entry = self.outstanding.pop(rid)
            port.rvalid = 1
            port.rsp_id = rid
            port.rdata = entry["data"]
            if corrupt:
                older = [value for value in entry.get("older", ()) if value != entry["data"]]
                if older and self.p_stale_old and rng.random() < self.p_stale_old:
                    port.rdata = older[-1]
                else:
                    port.rdata ^= 1 << rng.randrange(DATA_W)
                self._done(cycle, kind)
            if self.rsp_log is not None:
                self.rsp_log.append((cycle, rid, entry["addr"], entry["data"], port.rdata))
            retired = rid
            self.last_freed.append(rid)
            self.responses += 1
        if not port.rvalid:
            self._junk_rsp(port)
        # --- request channel
        if self.cur is None and self.enabled:
            self._new_request(cycle, kind, retired)
        cur = self.cur
        if cur is not None:
            if cur.get("mutate") and cur["wait"] == 1:
                others = [a for a in self.addrs if a != cur["addr"]]
                cur["addr"] = rng.choice(others)
                cur["mutate"] = False
                self._done(cycle, "REQ_UNSTABLE")
            port.req = 1
            port.we = cur["we"]
            port.addr = cur["addr"]
            port.id = cur["id"]
            port.wdata = cur["wdata"] if cur["we"] else rng.getrandbits(DATA_W)
            port.gnt = 1 if cur["wait"] >= cur["delay"] else 0
            if cur.get("timeout") and cur["wait"] == self.gnt_limit - 1:
                self._done(cycle, "GNT_TIMEOUT")
            if port.gnt:
                self._grant(cycle, cur)
                self.cur = None
            else:
                cur["wait"] += 1
        else:
            self._junk_req(port)
            port.gnt = 1 if rng.random() < self.p_idle_gnt else 0
        port.trig_in = 1 if rng.random() < self.p_trig else 0
        return port

    def _done(self, cycle, kind):
        self.injected.append((cycle, kind))
        if self.pending and self.pending[0] == kind:
            self.pending.pop(0)

    def _new_request(self, cycle, kind, retired):
        rng = self.rng
        if kind == "OUTSTANDING_OVF":
            self.hold_rsp = True
            if len(self.outstanding) < OUTSTANDING:
                we = 0
            else:
                we = 0
        elif rng.random() >= self.p_req:
            return
        elif kind == "ID_REUSE":
            we = 0
        else:
            we = 1 if rng.random() < self.p_we else 0
        free = [i for i in range(NUM_IDS) if i not in self.outstanding]
        req = {"we": we, "addr": rng.choice(self.addrs), "wdata": rng.getrandbits(DATA_W),
               "id": rng.getrandbits(ID_W), "wait": 0,
               "delay": rng.randint(0, max(0, min(self.max_gnt_delay, self.gnt_limit - 1)))}
        if kind == "RAW_MISMATCH" and self.wr_hist and not any(
                r["expect"] for r in self.outstanding.values()):
            req["we"] = 0
            req["addr"] = rng.choice(list(self.wr_hist))[0]
        if req["we"] == 0:
            reuse = kind == "ID_REUSE" or (kind == "OUTSTANDING_OVF"
                                           and len(self.outstanding) >= OUTSTANDING)
            busy = [i for i in self.outstanding if i != retired]
            if reuse and busy:
                req["id"] = rng.choice(busy)
                req["delay"] = 0
                req["reuse"] = kind
            elif free:
                recent = [i for i in self.last_freed if i in free]
                if recent and rng.random() < self.p_reuse_recent:
                    req["id"] = recent[-1]
                else:
                    req["id"] = rng.choice(free)
            else:
                req["we"] = 1
        if kind == "REQ_UNSTABLE":
            req["delay"] = max(req["delay"], 2)
            req["mutate"] = True
        elif kind == "GNT_TIMEOUT" and self.gnt_limit >= 1:
            req["delay"] = self.gnt_limit + rng.randint(0, 2)
            req["timeout"] = True
        self.cur = req

    def _grant(self, cycle, cur):
        if cur["we"]:
            if self.p_stale_old:
                kept = self.older.setdefault(cur["addr"], [])
                kept.append(self.mem[cur["addr"]])
                del kept[:-3]
            self.mem[cur["addr"]] = cur["wdata"]
            self.wr_hist.append((cur["addr"], cur["wdata"]))
            self.granted_writes += 1
            return
        hist_addrs = [a for a, _ in self.wr_hist]
        self.outstanding[cur["id"]] = {
            "data": self.mem[cur["addr"]], "addr": cur["addr"],
            "ready": cycle + self.rng.randint(*self.rsp_delay),
            "expect": cur["addr"] in hist_addrs,
            "older": list(self.older.get(cur["addr"], ()))}
        self.granted_reads += 1
        if cur.get("reuse"):
            self._done(cycle, cur["reuse"])
            if cur["reuse"] == "OUTSTANDING_OVF":
                self.hold_rsp = False


class SlaveOp:
    __slots__ = ("we", "addr", "wdata", "id", "accept", "rsp_cycle", "rdata", "err", "done",
                 "dropped")

    def __init__(self, we, addr, wdata=0):
        self.we = we
        self.addr = addr & ADDR_MASK
        self.wdata = wdata & DATA_MASK
        self.id = 0
        self.accept = None       # handshake cycle
        self.rsp_cycle = None
        self.rdata = None
        self.err = None
        self.done = False
        self.dropped = False

    @property
    def s1(self):
        return None if self.accept is None else self.accept + 1


class SlaveMaster:
    """Slave-port master: one request per cycle while gnt is high, responses in order."""

    def __init__(self, rng):
        self.rng = rng
        self.queue = deque()
        self.inflight = deque()
        self.next_id = 0
        self.errors = []
        # A request (we, addr, wdata, id) to present next cycle whatever the grant: one that
        # meets a low grant must not be accepted (no response, no side effect).
        self.force = None

    def post(self, op):
        self.queue.append(op)
        return op

    def idle(self):
        return not self.queue and not self.inflight

    def drop_inflight(self):
        """Reset: reads in flight get no response."""
        for op in self.inflight:
            op.dropped = True
            op.done = True
        self.inflight.clear()

    def observe(self, cycle, rvalid, rdata, rid, err):
        if not rvalid:
            return
        if not self.inflight:
            self.errors.append(f"cycle {cycle}: slave response with no read in flight")
            return
        op = self.inflight.popleft()
        op.rsp_cycle = cycle
        op.rdata = rdata
        op.err = err
        op.done = True
        if rid != op.id:
            self.errors.append(f"cycle {cycle}: response id {rid} for read id {op.id}")
        if cycle - op.accept != SLAVE_READ_LATENCY:
            self.errors.append(f"cycle {cycle}: read of {op.addr:#x} accepted in {op.accept} "
                               f"answered after {cycle - op.accept} cycles, expected "
                               f"{SLAVE_READ_LATENCY}")

    def drive(self, cycle, gnt):
        """(req, we, addr, wdata, id) for this cycle."""
        rng = self.rng
        if self.force is not None:
            we, addr, wdata, ident = self.force
            self.force = None
            if gnt:
                self.errors.append(f"cycle {cycle}: a request meant for a low grant met a "
                                   "high one")
            return (1, we, addr, wdata, ident)
        if gnt and self.queue:
            op = self.queue.popleft()
            op.id = self.next_id
            self.next_id = (self.next_id + 1) % NUM_IDS
            op.accept = cycle
            if op.we:
                op.done = True
            else:
                self.inflight.append(op)
            wdata = op.wdata if op.we else rng.getrandbits(DATA_W)
            return (1, op.we, op.addr, wdata, op.id)
        return (0, rng.getrandbits(1), rng.getrandbits(ADDR_W), rng.getrandbits(DATA_W),
                rng.getrandbits(ID_W))
