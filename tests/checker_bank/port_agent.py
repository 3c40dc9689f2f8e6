"""Watched-port agent: legal random request/grant traffic with a memory model, and each fault
kind injected on demand. One call of next_cycle() gives the port of one cycle."""

from dataclasses import dataclass, field

from sp_model.defs import ADDR_W, DATA_W, ID_W, PortCycle, mask

KINDS = ("unstable", "orphan", "reuse", "timeout", "stale", "overflow")


@dataclass
class Request:
    we: int
    addr: int
    wdata: int
    id: int
    delay: int                 # ungranted cycles before the grant
    waited: int = 0
    reuse_of: object = None    # outstanding read whose id this read takes over legally
    forced_reuse: bool = False  # injected ID_REUSE: granted while the id stays outstanding
    mutate_at: int = -1        # injected REQ_UNSTABLE: change a field at this wait count
    hold_rsp: bool = False     # no response in the grant cycle (overflow injection)


@dataclass
class Read:
    id: int
    addr: int
    data: int
    stale: list = field(default_factory=list)
    grant_cycle: int = 0


class PortAgent:
    def __init__(self, rng, outstanding=8, addr_set=None, p_req=0.6, p_write=0.45,
                 p_rsp=0.45, max_delay=6):
        self.rng = rng
        self.outstanding_limit = outstanding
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
        self.pending_kinds = []
        self.injected = []     # (cycle, kind) actually injected, for the self-check
        self.last_freed = None
        self.fill_mode = False
        self.limit = 64

    # --------------------------------------------------------------------------------------
    def inject(self, kind):
        assert kind in KINDS, kind
        self.pending_kinds.append(kind)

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

    # --------------------------------------------------------------------------------------
    def new_request(self):
        """A legal new request, or None when the agent idles this cycle."""
        kind_now = self.pending_kinds[0] if self.pending_kinds else None
        if kind_now == "timeout":
            self.pending_kinds.pop(0)
            self.injected.append((self.cycle, "timeout"))
            extra = self.rng.choice([0, 0, 1, 3, self.limit])
            free = self.free_ids()
            is_read = free and len(self.reads) < self.outstanding_limit and \
                self.rng.random() < 0.5
            return Request(we=0 if is_read else 1, addr=self.pick_addr(),
                           wdata=self.rng.getrandbits(DATA_W),
                           id=self.rng.choice(free) if is_read else self.rng.getrandbits(ID_W),
                           delay=self.limit + extra)
        if kind_now == "unstable":
            self.pending_kinds.pop(0)
            req = Request(we=self.rng.getrandbits(1), addr=self.pick_addr(),
                          wdata=self.rng.getrandbits(DATA_W), id=self.rng.getrandbits(ID_W),
                          delay=self.rng.randint(2, max(2, min(5, self.limit - 1))))
            if not req.we and (not self.free_ids()
                               or len(self.reads) >= self.outstanding_limit):
                req.we = 1
            if not req.we:
                req.id = self.rng.choice(self.free_ids())
            req.mutate_at = self.rng.randint(1, req.delay)
            return req
        if kind_now == "reuse" and self.reads:
            self.pending_kinds.pop(0)
            self.injected.append((self.cycle, "reuse"))
            victim = self.rng.choice(self.reads)
            return Request(we=0, addr=self.pick_addr(), wdata=self.rng.getrandbits(DATA_W),
                           id=victim.id, delay=0, forced_reuse=True)
        if kind_now == "overflow":
            return self.overflow_request()
        if self.rng.random() >= self.p_req:
            return None
        if self.rng.random() < self.p_write:
            return Request(we=1, addr=self.pick_addr(), wdata=self.rng.getrandbits(DATA_W),
                           id=self.rng.getrandbits(ID_W), delay=self.pick_delay())
        return self.new_read()

    def new_read(self):
        delay = self.pick_delay()
        candidates = [read for read in self.reads if read.grant_cycle < self.cycle]
        if candidates and self.rng.random() < 0.12:
            # Legal reuse: granted in the cycle of the old read's response (forced then).
            victim = self.rng.choice(candidates)
            return Request(we=0, addr=self.pick_addr(), wdata=self.rng.getrandbits(DATA_W),
                           id=victim.id, delay=delay, reuse_of=victim)
        free = self.free_ids()
        if not free or len(self.reads) >= self.outstanding_limit:
            return Request(we=1, addr=self.pick_addr(), wdata=self.rng.getrandbits(DATA_W),
                           id=self.rng.getrandbits(ID_W), delay=delay)
        if self.last_freed in free and self.rng.random() < 0.5:
            read_id = self.last_freed
        else:
            read_id = self.rng.choice(free)
        return Request(we=0, addr=self.pick_addr(), wdata=self.rng.getrandbits(DATA_W),
                       id=read_id, delay=delay)

    def overflow_request(self):
        """Fill the table with reads of distinct ids, then one read too many."""
        self.fill_mode = True
        free = self.free_ids()
        full = len(self.reads) >= self.outstanding_limit
        if not full and free:
            return Request(we=0, addr=self.pick_addr(), wdata=0, id=self.rng.choice(free),
                           delay=0)
        self.pending_kinds.pop(0)
        self.fill_mode = False
        self.injected.append((self.cycle, "overflow"))
        read_id = self.rng.choice(free) if free else self.rng.choice(self.reads).id
        return Request(we=0, addr=self.pick_addr(), wdata=0, id=read_id, delay=0,
                       forced_reuse=not free, hold_rsp=True)

    def mutate(self, req):
        """An injected change of a pending request (REQ_UNSTABLE in this cycle)."""
        choices = ["drop", "we", "addr", "id"] + (["wdata"] if req.we else [])
        what = self.rng.choice(choices)
        self.injected.append((self.cycle, "unstable"))
        if what == "drop":
            return None
        if what == "we":
            req.we ^= 1
            if not req.we:
                free = self.free_ids()
                if not free:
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
    def next_cycle(self, limit):
        """The watched port of this cycle."""
        self.limit = max(limit, 1)
        rng = self.rng
        port = PortCycle(we=rng.getrandbits(1), addr=rng.getrandbits(ADDR_W),
                         wdata=rng.getrandbits(DATA_W), id=rng.getrandbits(ID_W),
                         rdata=rng.getrandbits(DATA_W), rsp_id=rng.getrandbits(ID_W))
        if self.req is None:
            self.req = self.new_request()
        elif self.req.mutate_at == self.req.waited:
            self.req = self.mutate(self.req)
        req = self.req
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
        else:
            port.gnt = 1 if rng.random() < 0.15 else 0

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
                del self.mem[req.addr][:-4]
            else:
                data, stale = self.memory_word(req.addr)
                self.reads.append(Read(id=req.id, addr=req.addr, data=data, stale=stale,
                                       grant_cycle=self.cycle))
            self.req = None
        elif req is not None:
            req.waited += 1
        self.cycle += 1
        return port

    def pick_response(self, granting):
        """(read, data) answered this cycle, or None; an orphan uses a stand-in Read."""
        rng = self.rng
        if granting is not None and not granting.we and granting.reuse_of is not None:
            victim = granting.reuse_of
            if victim in self.reads:
                return victim, victim.data
        if granting is not None and granting.hold_rsp:
            return None
        protected = granting.id if (granting is not None and granting.forced_reuse) else None
        ready = [read for read in self.reads
                 if read.grant_cycle < self.cycle and read.id != protected]
        kind_now = self.pending_kinds[0] if self.pending_kinds else None
        if kind_now == "orphan" and protected is None:
            busy = self.outstanding_ids()
            free = [idx for idx in range(self.num_ids) if idx not in busy]
            if free:
                self.pending_kinds.pop(0)
                self.injected.append((self.cycle, "orphan"))
                return Read(id=rng.choice(free), addr=0, data=rng.getrandbits(DATA_W)), \
                    rng.getrandbits(DATA_W)
        if kind_now == "stale" and ready:
            self.pending_kinds.pop(0)
            read = rng.choice(ready)
            self.injected.append((self.cycle, "stale"))
            if read.stale and rng.random() < 0.7:
                data = read.stale[-1]
                if data == read.data:
                    data ^= 1
            else:
                data = read.data ^ (1 << rng.randrange(DATA_W))
            return read, data
        if self.fill_mode or not ready or rng.random() >= self.p_rsp:
            return None
        read = rng.choice(ready)
        return read, read.data
