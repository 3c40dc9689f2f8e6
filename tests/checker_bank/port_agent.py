"""Watched-port agent: legal random request/grant traffic with a memory model, and each fault
kind injected on demand, alone or paired with a response-side fault in the same cycle. One call
of next_cycle() gives the port of one cycle. The agent's own reading of the protocol says in
which cycles an injected fault must be raised (expected_now)."""

from dataclasses import dataclass, field

from sp_model.defs import ADDR_W, DATA_W, ID_W, PortCycle, mask

REQ_KINDS = ("unstable", "reuse", "timeout", "overflow")
RSP_KINDS = ("orphan", "stale")
KINDS = REQ_KINDS + RSP_KINDS
# Values a write keeps per address in the memory model (older ones are stale read data).
MEM_KEEP = 4


@dataclass
class Request:
    we: int
    addr: int
    wdata: int
    id: int
    delay: int                 # ungranted cycles before the grant
    kind: str = ""             # injected fault this request carries, if any
    waited: int = 0
    limit: int = 0             # grant limit when the wait started (timeout injection)
    limit_steady: bool = True  # the limit did not change during the wait
    reuse_of: object = None    # outstanding read whose id this read takes over legally
    forced_reuse: bool = False  # granted while its id stays outstanding (ID_REUSE)
    mutate_at: int = -1        # injected REQ_UNSTABLE: change a field at this wait count
    hold_rsp: bool = False     # no retiring response in the grant cycle (overflow)


@dataclass
class Read:
    id: int
    addr: int
    data: int
    stale: list = field(default_factory=list)
    grant_cycle: int = 0
    fresh: bool = False        # its address had an entry in the write history at its grant


class PortAgent:
    def __init__(self, rng, outstanding=8, wr_track=8, addr_set=None, p_req=0.6,
                 p_write=0.45, p_rsp=0.45, max_delay=6):
        self.rng = rng
        self.outstanding_limit = outstanding
        self.wr_track = wr_track
        # Addresses of the write history (the last WR_TRACK granted writes the filter let in),
        # newest last.
        self.recent_writes = []
        self.num_ids = 1 << ID_W
        self.addr_set = addr_set or [0x0010, 0x0011, 0x0012, 0x0013, 0x0020, 0x8000]
        self.p_req = p_req
        self.p_write = p_write
        self.p_rsp = p_rsp
        self.max_delay = max_delay
        self.cycle = 0
        self.mem = {}          # addr -> list of values written, oldest first
        self.req = None
        self.reads = []        # granted reads not yet answered, in grant order
        self.zombies = []      # reads granted before a reset: their responses are orphans
        self.req_kinds = []    # request-side injections waiting for a request
        self.rsp_kinds = []    # (kind, sync): sync waits for a request-side injected fault
        self.injected = []     # (cycle, kind) actually injected
        self.expected_now = []  # kinds that the agent says must be raised in this cycle
        self.req_fault_now = False
        self.mutated_now = False
        self.last_freed = None
        self.fill_mode = False
        self.limit = 64
        self.cfg = None

    # --------------------------------------------------------------------------------------
    def inject(self, kind, pair=None):
        """Queue one injection; `pair` (a response-side kind) is raised in the same cycle as
        the request-side fault `kind`."""
        assert kind in KINDS, kind
        if kind in REQ_KINDS:
            self.req_kinds.append(kind)
            if pair is not None:
                assert pair in RSP_KINDS, pair
                self.rsp_kinds.append((pair, True))
        else:
            assert pair is None
            self.rsp_kinds.append((kind, False))

    def on_reset(self):
        """A reset of the checkers: reads in flight become unknown, the request is dropped,
        the history is empty."""
        self.recent_writes = []
        self.zombies.extend(self.reads)
        self.reads = []
        self.req = None
        self.fill_mode = False
        self.last_freed = None

    def outstanding_ids(self):
        return {read.id for read in self.reads}

    def free_ids(self):
        busy = self.outstanding_ids()
        return [idx for idx in range(self.num_ids) if idx not in busy]

    def pick_addr(self):
        if self.rng.random() < 0.85:
            return self.rng.choice(self.addr_set)
        return self.rng.getrandbits(ADDR_W)

    def pick_delay(self):
        legal_max = max(self.limit - 1, 0)
        roll = self.rng.random()
        if roll < 0.45:
            delay = 0
        elif roll < 0.9:
            delay = self.rng.randint(1, 3)
        elif roll < 0.98:
            delay = self.rng.randint(1, self.max_delay)
        else:
            delay = legal_max
        return min(delay, legal_max)

    def memory_word(self, addr):
        values = self.mem.get(addr)
        if values:
            return values[-1], values[:-1]
        return self.rng.getrandbits(DATA_W), []

    def can_read(self):
        return bool(self.free_ids()) and len(self.reads) < self.outstanding_limit

    # --------------------------------------------------------------------------------------
    def new_request(self):
        """A new request (legal unless it carries an injection), or None to idle."""
        rng = self.rng
        kind_now = self.req_kinds[0] if self.req_kinds else None
        if kind_now == "timeout":
            self.req_kinds.pop(0)
            self.injected.append((self.cycle, "timeout"))
            extra = rng.choice([0, 0, 1, 3, self.limit])
            is_read = self.can_read() and rng.random() < 0.5
            return Request(we=0 if is_read else 1, addr=self.pick_addr(),
                           wdata=rng.getrandbits(DATA_W),
                           id=rng.choice(self.free_ids()) if is_read else rng.getrandbits(ID_W),
                           delay=self.limit + extra, kind="timeout", limit=self.limit)
        if kind_now == "unstable":
            self.req_kinds.pop(0)
            req = Request(we=rng.getrandbits(1), addr=self.pick_addr(),
                          wdata=rng.getrandbits(DATA_W), id=rng.getrandbits(ID_W),
                          delay=rng.randint(2, max(2, min(5, self.limit - 1))),
                          kind="unstable", limit=self.limit)
            if not req.we and not self.can_read():
                req.we = 1
            if not req.we:
                req.id = rng.choice(self.free_ids())
            req.mutate_at = rng.randint(1, req.delay)
            return req
        if kind_now == "reuse" and self.reads:
            self.req_kinds.pop(0)
            self.injected.append((self.cycle, "reuse"))
            victim = rng.choice(self.reads)
            return Request(we=0, addr=self.pick_addr(), wdata=rng.getrandbits(DATA_W),
                           id=victim.id, delay=0, kind="reuse", forced_reuse=True)
        if kind_now == "overflow":
            return self.overflow_request()
        if rng.random() >= self.p_req:
            return None
        if rng.random() < self.p_write:
            return Request(we=1, addr=self.pick_addr(), wdata=rng.getrandbits(DATA_W),
                           id=rng.getrandbits(ID_W), delay=self.pick_delay())
        return self.new_read()

    def new_read(self):
        rng = self.rng
        delay = self.pick_delay()
        candidates = [read for read in self.reads if read.grant_cycle < self.cycle]
        if candidates and rng.random() < 0.12:
            # Legal reuse: granted in the cycle of the old read's response (forced then).
            victim = rng.choice(candidates)
            return Request(we=0, addr=self.pick_addr(), wdata=rng.getrandbits(DATA_W),
                           id=victim.id, delay=delay, reuse_of=victim)
        if not self.can_read():
            return Request(we=1, addr=self.pick_addr(), wdata=rng.getrandbits(DATA_W),
                           id=rng.getrandbits(ID_W), delay=delay)
        free = self.free_ids()
        if self.last_freed in free and rng.random() < 0.5:
            read_id = self.last_freed
        else:
            read_id = rng.choice(free)
        return Request(we=0, addr=self.pick_addr(), wdata=rng.getrandbits(DATA_W),
                       id=read_id, delay=delay)

    def overflow_request(self):
        """Fill the table with reads of distinct ids, then one read too many."""
        self.fill_mode = True
        free = self.free_ids()
        if len(self.reads) < self.outstanding_limit and free:
            return Request(we=0, addr=self.pick_addr(), wdata=0, id=self.rng.choice(free),
                           delay=0)
        self.req_kinds.pop(0)
        self.fill_mode = False
        self.injected.append((self.cycle, "overflow"))
        read_id = self.rng.choice(free) if free else self.rng.choice(self.reads).id
        return Request(we=0, addr=self.pick_addr(), wdata=0, id=read_id, delay=0,
                       kind="overflow", forced_reuse=not free, hold_rsp=True)

    def mutate(self, req):
        """An injected change of a pending request (REQ_UNSTABLE in this cycle)."""
        choices = ["drop", "we", "addr", "id"] + (["wdata"] if req.we else [])
        what = self.rng.choice(choices)
        self.injected.append((self.cycle, "unstable"))
        self.mutated_now = True
        if what == "drop":
            return None
        if what == "we":
            req.we ^= 1
            if not req.we:
                free = self.free_ids()
                if not free or len(self.reads) >= self.outstanding_limit:
                    req.we = 1
                    req.addr ^= 1
                else:
                    req.id = self.rng.choice(free)
        elif what == "addr":
            req.addr ^= 1 << self.rng.randrange(ADDR_W)
        elif what == "id":
            if req.we:
                req.id ^= 1 << self.rng.randrange(ID_W)
            else:
                others = [idx for idx in self.free_ids() if idx != req.id]
                if others:
                    req.id = self.rng.choice(others)
                else:
                    req.addr ^= 1
        else:
            req.wdata ^= 1 << self.rng.randrange(DATA_W)
        req.mutate_at = -1
        req.delay = req.waited + self.rng.randint(0, 2)
        return req

    # --------------------------------------------------------------------------------------
    def enters_history(self, addr, cfg):
        """The agent's reading of the history filter: with raw_win_only a granted write enters
        when it is inside the window or its address already has an entry."""
        if cfg is None or not cfg.raw_win_only:
            return True
        return cfg.win_lo <= addr <= cfg.win_hi or addr in self.recent_writes

    def next_cycle(self, limit, cfg=None):
        """The watched port of this cycle; `limit` is the grant limit active in it and `cfg`
        the active configuration (its history filter; None: every write enters)."""
        self.limit = max(limit, 1)
        self.cfg = cfg
        rng = self.rng
        self.expected_now = []
        self.req_fault_now = False
        self.mutated_now = False
        port = PortCycle(we=rng.getrandbits(1), addr=rng.getrandbits(ADDR_W),
                         wdata=rng.getrandbits(DATA_W), id=rng.getrandbits(ID_W),
                         rdata=rng.getrandbits(DATA_W), rsp_id=rng.getrandbits(ID_W))
        if self.req is None:
            self.req = self.new_request()
        elif self.req.mutate_at == self.req.waited:
            self.req = self.mutate(self.req)
        req = self.req
        if self.mutated_now:
            self.expected_now.append("unstable")
        granted = False
        if req is not None:
            port.req = 1
            port.we = req.we
            port.addr = req.addr & mask(ADDR_W)
            port.id = req.id & mask(ID_W)
            # A read's wdata is not part of the request: it may change while it waits.
            port.wdata = req.wdata if req.we else rng.getrandbits(DATA_W)
            granted = req.waited >= req.delay
            port.gnt = 1 if granted else 0
            if self.limit != req.limit:
                req.limit_steady = False
            if not granted and req.kind == "timeout" and req.limit_steady and \
                    req.waited + 1 == self.limit:
                self.expected_now.append("timeout")
            if granted and req.forced_reuse:
                self.expected_now.append("reuse")
            if granted and req.kind == "overflow":
                self.expected_now.append("overflow")
        else:
            port.gnt = 1 if rng.random() < 0.15 else 0
        self.req_fault_now = bool(self.expected_now)

        # Response side: at most one per cycle, out of order, never in the grant cycle.
        answered = self.pick_response(req if granted else None)
        if answered is not None:
            read, data = answered
            port.rvalid = 1
            port.rsp_id = read.id
            port.rdata = data
            if read in self.reads:
                self.reads.remove(read)
                self.last_freed = read.id

        if granted:
            if req.we:
                self.mem.setdefault(req.addr, []).append(req.wdata)
                del self.mem[req.addr][:-MEM_KEEP]
                if self.enters_history(req.addr, self.cfg):
                    self.recent_writes = (self.recent_writes + [req.addr])[-self.wr_track:]
            else:
                data, stale = self.memory_word(req.addr)
                if req.forced_reuse:
                    # The old read with this id is taken over: one table entry, one answer.
                    self.reads = [read for read in self.reads if read.id != req.id]
                read = Read(id=req.id, addr=req.addr, data=data, stale=stale,
                            grant_cycle=self.cycle, fresh=req.addr in self.recent_writes)
                if req.kind == "overflow" and not req.forced_reuse:
                    # Not tracked by a full table: its response will be an orphan.
                    self.zombies.append(read)
                else:
                    self.reads.append(read)
            self.req = None
        elif req is not None:
            req.waited += 1
        self.cycle += 1
        return port

    def take_rsp_kind(self, allowed):
        """The head response-side injection if it may fire in this cycle."""
        if not self.rsp_kinds:
            return None
        kind, sync = self.rsp_kinds[0]
        if kind not in allowed or (sync and not self.req_fault_now):
            return None
        return kind

    def pick_response(self, granting):
        """(read, data) answered this cycle, or None; an orphan uses a stand-in Read."""
        rng = self.rng
        if granting is not None and not granting.we and granting.reuse_of is not None:
            victim = granting.reuse_of
            if victim in self.reads:
                return victim, victim.data
        hold = granting is not None and granting.hold_rsp
        protected = granting.id if (granting is not None and granting.forced_reuse) else None
        ready = [read for read in self.reads
                 if read.grant_cycle < self.cycle and read.id != protected]
        # Orphans retire nothing, so they may share the cycle of an overflow.
        kind = self.take_rsp_kind(("orphan",) if hold else ("orphan", "stale"))
        if kind == "orphan":
            busy = self.outstanding_ids() | {z.id for z in self.zombies}
            free = [idx for idx in range(self.num_ids) if idx not in busy]
            if free:
                self.rsp_kinds.pop(0)
                self.injected.append((self.cycle, "orphan"))
                self.expected_now.append("orphan")
                return Read(id=rng.choice(free), addr=0, data=rng.getrandbits(DATA_W)), \
                    rng.getrandbits(DATA_W)
        # A stale answer waits for a read with an expectation (a history hit at its grant, by
        # the agent's reading of the filter), so that it is checked.
        fresh = [read for read in ready if read.fresh]
        if kind == "stale" and fresh:
            self.rsp_kinds.pop(0)
            read = rng.choice(fresh)
            self.injected.append((self.cycle, "stale"))
            # Its expectation is the newest granted write's data, which this answer is not.
            self.expected_now.append("stale")
            if read.stale and rng.random() < 0.7:
                data = read.stale[-1]
                if data == read.data:
                    data ^= 1
            else:
                data = read.data ^ (1 << rng.randrange(DATA_W))
            return read, data
        if hold:
            return None
        # A read from before a reset: its id is unknown to the checkers, an orphan.
        busy = self.outstanding_ids() | ({granting.id} if granting is not None else set())
        self.zombies = [z for z in self.zombies if z.id not in busy]
        if self.zombies and rng.random() < 0.3:
            zombie = self.zombies.pop(0)
            self.expected_now.append("orphan")
            return zombie, zombie.data
        if self.rsp_kinds and self.rsp_kinds[0][0] == "stale":
            # A stale answer waits (for its paired request fault, or for a read to answer):
            # the reads it can answer stay outstanding until then.
            ready = [read for read in ready if not read.fresh]
        if self.fill_mode or not ready or rng.random() >= self.p_rsp:
            return None
        read = rng.choice(ready)
        return read, read.data
