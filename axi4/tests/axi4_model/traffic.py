"""The bench's own AXI4 manager and subordinate: random legal traffic on all five channels,
with every burst type, lengths 1 to 256, every size, narrow and unaligned transfers, write
data ahead of its address, read data interleaved across IDs, exclusive pairs and random
back-pressure. Byte lanes follow the transfer equations of the AXI4 specification (section
A3.4.1) directly, independently of the checker model."""

import random

from .checker import idle_ax, idle_pins
from .defs import DECERR, EXOKAY, FIXED, INCR, OKAY, SLVERR, WRAP

LEGAL_CACHE = (0b0000, 0b0001, 0b0010, 0b0011, 0b0110, 0b0111, 0b1010, 0b1011, 0b1110, 0b1111)


def transfer_lanes(start: int, size: int, length: int, burst: int, dbb: int) -> list:
    """(lower, upper) byte lane of every transfer N = 1..length of a burst (A3.4.1)."""
    nbytes = 1 << size
    aligned = (start // nbytes) * nbytes
    total = nbytes * length
    wrap_boundary = (start // total) * total
    lanes = []
    for n in range(1, length + 1):
        if n == 1 or burst == FIXED:
            lower = start - (start // dbb) * dbb
            upper = aligned + (nbytes - 1) - (start // dbb) * dbb
        else:
            address = aligned + (n - 1) * nbytes
            if burst == WRAP:
                address = wrap_boundary + ((aligned + (n - 1) * nbytes) - wrap_boundary) % total
            lower = address - (address // dbb) * dbb
            upper = lower + nbytes - 1
        lanes.append((lower, upper))
    return lanes


class Knobs:
    """Probabilities of the random traffic: VALID presentation and READY per channel."""

    def __init__(self, rng: random.Random, stall_mix: bool = True):
        self.rng = rng
        pick = (lambda: rng.choice((0.15, 0.5, 0.9, 1.0))) if stall_mix else (lambda: 1.0)
        self.valid = {key: pick() for key in ("aw", "w", "ar", "b", "r")}
        self.ready = {key: pick() for key in ("aw", "w", "ar", "b", "r")}

    def reshuffle(self):
        self.__init__(self.rng)


class Burst:
    def __init__(self, ax: dict, beats: list):
        self.ax = ax
        self.beats = beats  # (data, strb) per beat


class Manager:
    """AW, W and AR sources and B, R sinks of a legal manager."""

    def __init__(self, params, rng: random.Random, knobs: Knobs, excl: float = 0.1,
                 max_wr=None, max_rd=None, early=None):
        self.p = params
        self.rng = rng
        self.knobs = knobs
        self.excl = excl
        self.max_wr = params.MAX_WR if max_wr is None else max_wr
        self.max_rd = params.MAX_RD if max_rd is None else max_rd
        self.early_limit = params.EARLY_W if early is None else early
        self.writes = []  # bursts created, AW not all handshaken or W not all sent
        self.aw_next = 0  # index in writes of the next AW
        self.w_burst = 0  # index in writes of the burst being sent on W
        self.w_beat = 0
        self.wr_open = 0  # AW handshaken, B not yet
        self.rd_open = 0
        self.pending_ar = []
        self.aw_shown = None
        self.w_shown = None
        self.ar_shown = None
        self.bursts_done = 0
        self.reads_done = 0

    # -- random legal bursts ---------------------------------------------------------------------
    def random_ax(self, exclusive=False) -> dict:
        rng, p = self.rng, self.p
        ax = idle_ax()
        ax["id"] = rng.randrange(1 << p.ID_W)
        ax["cache"] = rng.choice(LEGAL_CACHE)
        ax["prot"] = rng.randrange(8)
        ax["qos"] = rng.randrange(16)
        ax["region"] = rng.randrange(16)
        ax["user"] = rng.randrange(1 << p.USER_W) if p.USER_W else 0
        amask = (1 << p.ADDR_W) - 1
        if exclusive:
            size = rng.randrange(min(p.bus_size, 7) + 1)
            beats = rng.choice([b for b in (1, 2, 4, 8, 16) if (b << size) <= 128])
            total = beats << size
            ax.update(size=size, len=beats - 1, lock=1,
                      burst=rng.choice((INCR, WRAP) if beats > 1 else (INCR, FIXED)),
                      addr=(rng.randrange(1 << p.ADDR_W) & amask) // total * total)
            if ax["burst"] == WRAP and beats == 1:
                ax["burst"] = INCR
            return ax
        size = rng.randrange(p.bus_size + 1)
        nbytes = 1 << size
        burst = rng.choice((FIXED, INCR, INCR, WRAP))
        if burst == FIXED:
            beats = rng.randint(1, 16)
            addr = rng.randrange(1 << p.ADDR_W)
        elif burst == WRAP:
            beats = rng.choice((2, 4, 8, 16))
            addr = rng.randrange(1 << p.ADDR_W) // nbytes * nbytes
        else:
            beats = rng.choice((1, 2, rng.randint(1, 16), rng.randint(1, 256), 256))
            addr = rng.randrange(1 << p.ADDR_W)
            if rng.random() < 0.2:  # end exactly at a 4 KB boundary
                addr = (addr & ~0xFFF) + 4096 - beats * nbytes
            limit = 4096 - (addr % 4096) // nbytes * nbytes
            beats = max(1, min(beats, limit // nbytes))
            addr &= amask
        ax.update(size=size, len=beats - 1, burst=burst, addr=addr & amask)
        return ax

    def make_write(self, ax: dict) -> Burst:
        lanes = transfer_lanes(ax["addr"], ax["size"], ax["len"] + 1, ax["burst"], self.p.dbb)
        beats = []
        for lower, upper in lanes:
            allowed = ((1 << (upper - lower + 1)) - 1) << lower
            some = self.rng.getrandbits(self.p.dbb) & allowed
            strb = self.rng.choice((allowed, allowed, some, 0))
            beats.append((self.rng.getrandbits(self.p.DATA_W), strb))
        return Burst(ax, beats)

    def queue_write(self, ax=None):
        self.writes.append(self.make_write(ax or self.random_ax()))

    def queue_read(self, ax=None):
        self.pending_ar.append(ax or self.random_ax())

    def queue_exclusive_pair(self):
        ax = self.random_ax(exclusive=True)
        self.queue_read(dict(ax))
        self.queue_write(dict(ax))

    # -- per cycle -------------------------------------------------------------------------------
    def early_beats(self) -> int:
        """W beats handshaken for writes whose AW has not been handshaken."""
        held = 0
        for index in range(self.aw_next, self.w_burst):
            held += len(self.writes[index].beats)
        if self.w_burst >= self.aw_next:
            held += self.w_beat
        return held

    def drive(self, pins: dict):
        rng, knobs = self.rng, self.knobs
        if self.aw_shown is None and self.aw_next < len(self.writes) \
                and self.wr_open < self.max_wr and rng.random() < knobs.valid["aw"]:
            self.aw_shown = self.writes[self.aw_next].ax
        if self.w_shown is None and self.w_burst < len(self.writes) \
                and rng.random() < knobs.valid["w"]:
            early = self.w_burst >= self.aw_next
            if not early or self.early_beats() < self.early_limit:
                burst = self.writes[self.w_burst]
                data, strb = burst.beats[self.w_beat]
                self.w_shown = {"data": data, "strb": strb,
                                "last": int(self.w_beat == len(burst.beats) - 1),
                                "user": rng.randrange(1 << self.p.USER_W) if self.p.USER_W else 0}
        if self.ar_shown is None and self.pending_ar and self.rd_open < self.max_rd \
                and rng.random() < knobs.valid["ar"]:
            self.ar_shown = self.pending_ar[0]
        if self.aw_shown is not None:
            pins["aw"], pins["awvalid"] = dict(self.aw_shown), 1
        if self.w_shown is not None:
            pins["w"], pins["wvalid"] = dict(self.w_shown), 1
        if self.ar_shown is not None:
            pins["ar"], pins["arvalid"] = dict(self.ar_shown), 1
        pins["bready"] = int(rng.random() < knobs.ready["b"])
        pins["rready"] = int(rng.random() < knobs.ready["r"])

    def commit(self, pins: dict):
        if pins["awvalid"] and pins["awready"]:
            self.aw_shown = None
            self.aw_next += 1
            self.wr_open += 1
        if pins["wvalid"] and pins["wready"]:
            self.w_shown = None
            self.w_beat += 1
            if self.w_beat == len(self.writes[self.w_burst].beats):
                self.w_burst += 1
                self.w_beat = 0
        if pins["arvalid"] and pins["arready"]:
            self.ar_shown = None
            self.pending_ar.pop(0)
            self.rd_open += 1
        if pins["bvalid"] and pins["bready"]:
            self.wr_open -= 1
            self.bursts_done += 1
        if pins["rvalid"] and pins["rready"] and pins["r"]["last"]:
            self.rd_open -= 1
            self.reads_done += 1

    def idle(self) -> bool:
        return (self.aw_next == len(self.writes) and self.w_burst == len(self.writes)
                and not self.pending_ar and self.wr_open == 0 and self.rd_open == 0)


class Subordinate:
    """AW, W and AR sinks and B, R sources of a legal subordinate."""

    def __init__(self, params, rng: random.Random, knobs: Knobs):
        self.p = params
        self.rng = rng
        self.knobs = knobs
        self.aws = []  # (ax, cycle) of handshaken write addresses, in order
        self.lasts = []  # cycles of WLAST handshakes, in order
        self.b_issued = 0  # index: writes whose B has been queued
        self.b_queue = {}  # id -> list of (ax) ready for B, in order
        self.reads = {}  # id -> list of [ax, beats sent, accept cycle]
        self.b_shown = None
        self.r_shown = None
        self.r_read = None

    def _resp(self, ax) -> int:
        if ax["lock"] and self.rng.random() < 0.7:
            return EXOKAY
        return self.rng.choice((OKAY, OKAY, OKAY, SLVERR, DECERR))

    def drive(self, pins: dict, cycle: int):
        rng, knobs = self.rng, self.knobs
        pins["awready"] = int(rng.random() < knobs.ready["aw"])
        pins["wready"] = int(rng.random() < knobs.ready["w"])
        pins["arready"] = int(rng.random() < knobs.ready["ar"])
        # writes whose address and last beat were both handshaken before this cycle
        while self.b_issued < min(len(self.aws), len(self.lasts)):
            ax, aw_cycle = self.aws[self.b_issued]
            if max(aw_cycle, self.lasts[self.b_issued]) >= cycle:
                break
            self.b_queue.setdefault(ax["id"], []).append(ax)
            self.b_issued += 1
        if self.b_shown is None and rng.random() < knobs.valid["b"]:
            ids = [ident for ident, queue in self.b_queue.items() if queue]
            if ids:
                ident = rng.choice(ids)
                ax = self.b_queue[ident].pop(0)
                self.b_shown = {"id": ident, "resp": self._resp(ax),
                                "user": rng.randrange(1 << self.p.USER_W) if self.p.USER_W else 0}
        if self.r_shown is None and rng.random() < knobs.valid["r"]:
            ids = [ident for ident, queue in self.reads.items()
                   if queue and queue[0][2] < cycle]
            if ids:
                ident = rng.choice(ids)
                read = self.reads[ident][0]
                ax = read[0]
                self.r_read = read
                self.r_shown = {"id": ident, "data": rng.getrandbits(self.p.DATA_W),
                                "resp": self._resp(ax), "last": int(read[1] == ax["len"]),
                                "user": rng.randrange(1 << self.p.USER_W) if self.p.USER_W else 0}
        if self.b_shown is not None:
            pins["b"], pins["bvalid"] = dict(self.b_shown), 1
        if self.r_shown is not None:
            pins["r"], pins["rvalid"] = dict(self.r_shown), 1

    def commit(self, pins: dict, cycle: int):
        if pins["awvalid"] and pins["awready"]:
            self.aws.append((dict(pins["aw"]), cycle))
        if pins["wvalid"] and pins["wready"] and pins["w"]["last"]:
            self.lasts.append(cycle)
        if pins["arvalid"] and pins["arready"]:
            self.reads.setdefault(pins["ar"]["id"], []).append([dict(pins["ar"]), 0, cycle])
        if pins["bvalid"] and pins["bready"]:
            self.b_shown = None
        if pins["rvalid"] and pins["rready"]:
            self.r_shown = None
            read = self.r_read
            read[1] += 1
            if read[1] > read[0]["len"]:
                self.reads[pins["r"]["id"]].pop(0)


class LegalBus:
    """A manager and a subordinate on one interface; one pins dict per cycle."""

    def __init__(self, params, seed: int, stall_mix: bool = True, excl: float = 0.1, **limits):
        self.rng = random.Random(seed)
        self.knobs = Knobs(self.rng, stall_mix)
        self.manager = Manager(params, self.rng, self.knobs, excl=excl, **limits)
        self.sub = Subordinate(params, self.rng, self.knobs)
        self.cycle = 0
        self.perturb = 0.0  # probability per cycle of one protocol fault on the pins
        self.perturb_w_hs_only = False  # W payload faults only on a W handshake cycle
        self.perturb_kinds = tuple(range(9))
        self.wr_rate = 0.3
        self.rd_rate = 0.3
        # Channels whose VALID is held low for now (a subordinate that holds back its B or R
        # beats lets the writes or reads in flight pile up); the random draws stay the same.
        self.hold = set()
        # Channels whose READY is held low for now (a VALID kept waiting, across a reset of the
        # checker for instance); the random draws stay the same.
        self.hold_ready = set()

    def feed(self):
        rng, man = self.rng, self.manager
        if len(man.writes) - man.w_burst < 4 and rng.random() < self.wr_rate:
            if rng.random() < man.excl:
                man.queue_exclusive_pair()
            else:
                man.queue_write()
        if len(man.pending_ar) < 4 and rng.random() < self.rd_rate:
            man.queue_read()

    def next_pins(self, feed: bool = True) -> dict:
        if feed:
            self.feed()
        if self.rng.random() < 0.002:
            self.knobs.reshuffle()
        pins = idle_pins()
        saved = {key: self.knobs.valid[key] for key in self.hold}
        self.knobs.valid.update({key: 0.0 for key in self.hold})
        self.manager.drive(pins)
        self.sub.drive(pins, self.cycle)
        self.knobs.valid.update(saved)
        for key in self.hold_ready:
            pins[key + "ready"] = 0
        if self.perturb and self.rng.random() < self.perturb:
            self._perturb(pins)
        self.manager.commit(pins)
        self.sub.commit(pins, self.cycle)
        self.cycle += 1
        return pins

    def idle(self) -> bool:
        return self.manager.idle() and self.sub.b_shown is None and self.sub.r_shown is None

    def _perturb(self, pins: dict):
        """One fault in this cycle's pins, in a field the two sides do not track by."""
        rng, p = self.rng, self.manager.p
        kind = rng.choice(self.perturb_kinds)
        w_ok = pins["wvalid"] and (pins["wready"] or not self.perturb_w_hs_only)
        if kind == 0 and w_ok:
            pins["w"]["strb"] ^= 1 << rng.randrange(p.dbb)
        elif kind == 1 and pins["bvalid"]:
            pins["b"]["resp"] = EXOKAY
        elif kind == 2 and pins["rvalid"]:
            pins["r"]["resp"] = EXOKAY
        elif kind == 3 and pins["awvalid"]:
            pins["aw"]["cache"] = 0b0100
        elif kind == 4 and pins["arvalid"]:
            pins["ar"]["burst"] = 3
        elif kind == 5 and pins["bvalid"]:
            pins["b"]["id"] ^= 1
        elif kind == 6 and pins["rvalid"]:
            pins["r"]["last"] ^= 1
        elif kind == 7 and w_ok:
            pins["w"]["data"] ^= 1
        elif kind == 8 and pins["awvalid"]:
            pins["aw"]["addr"] ^= 0x40
