"""Record streams of a watched SRAM request/grant port, as the benches feed the compressor.

A stream is one (valid, record) pair per clock. The record carries the fields of
survey_probe's capture record without its timestamp (req, we, gnt, rvalid, addr, wdata, id,
rdata, rsp_id, fault, trig, stage, win); the compressor's field table picks the fields and
their widths. The generator and its statistics are described in the verification chapter of
the specification ("Record streams").
"""

import random
from dataclasses import dataclass, field

# Default widths of the watched port (survey_probe's defaults).
ADDR_W = 16
DATA_W = 32
ID_W = 3
NUM_FAULTS = 6
STAGE_W = 2

HOLD_EXTRA = 0.35

FIELD_ORDER = ["req", "we", "gnt", "rvalid", "addr", "wdata", "id", "rdata", "rsp_id",
               "fault", "trig", "stage", "win"]


@dataclass
class StreamParams:
    """Knobs of the generator; the defaults are the chapter's."""
    activity: float = 0.5           # share of cycles with req or rvalid (target)
    burst_mean: float = 4.0         # mean active cycles in a row (below 100 % activity)
    p_request: float = 0.7          # an active cycle with no request pending starts one
    p_write: float = 0.5            # a request is a write
    p_addr_step: float = 0.6        # next address = previous + 1
    p_addr_same: float = 0.1        # next address = previous (read after write, polling)
    # else a jump to a uniform random address
    p_data_sample: float = 0.5      # write data = previous + small signed delta (ADC samples)
    sample_delta: int = 64          # |delta| below this for sample-like data
    p_gnt: float = 0.85             # a presented request is granted this cycle
    p_rsp: float = 0.5              # an active cycle returns a response when one is due
    p_rsp_oldest: float = 0.75      # the response is the oldest outstanding read's
    outstanding: int = 8            # reads in flight at most (survey_probe's OUTSTANDING)
    p_fault: float = 0.001          # a cycle carries one random fault bit
    window: tuple = (0x0000, 0x7FFF)  # inclusive address window of the win bit
    valid_idle: bool = True         # idle cycles carry a valid record (capture-all mode)
    addr_w: int = ADDR_W
    data_w: int = DATA_W
    id_w: int = ID_W


@dataclass
class Cycle:
    valid: int
    record: dict
    active: bool = False
    kind: str = "idle"  # idle, read, write, rsp, read+rsp, write+rsp, wait
    addr_move: str = ""  # step, same, jump for a new request


class PortStream:
    """Cycle-by-cycle model of a master, an arbiter and a memory on one request/grant port.

    Active and idle stretches alternate as a two-state Markov chain whose stationary share of
    active cycles is the target activity (mean active stretch `burst_mean`). In an active
    cycle a pending request is presented again (held stable until granted), or a new one
    starts with p_request, and a due read returns its response with p_rsp; an active cycle
    with neither gets a request. A request not yet granted keeps its cycle active. Buses hold
    their last values while idle, as registered master and memory outputs do.
    """

    def __init__(self, params: StreamParams, seed: int):
        self.p = params
        self.rng = random.Random(seed)
        p = params
        self.addr_mask = (1 << p.addr_w) - 1
        self.data_mask = (1 << p.data_w) - 1
        self.id_count = 1 << p.id_w
        if p.activity >= 1.0:
            self.p_end, self.p_start = 0.0, 1.0
        elif p.activity <= 0.0:
            self.p_end, self.p_start = 1.0, 0.0
        else:
            # A request still waiting for its grant stretches an active run by about
            # HOLD_EXTRA cycles on average; the idle mean allows for it.
            self.p_end = 1.0 / p.burst_mean
            idle_mean = (p.burst_mean + HOLD_EXTRA) * (1.0 - p.activity) / p.activity
            self.p_start = 1.0 / max(idle_mean, 1.0)
        self.active = self.rng.random() < p.activity
        self.bus = {"we": 0, "addr": self.rng.getrandbits(p.addr_w),
                    "wdata": self.rng.getrandbits(p.data_w), "id": 0}
        self.rsp_bus = {"rdata": self.rng.getrandbits(p.data_w), "rsp_id": 0}
        self.pending = None      # request presented and not yet granted
        self.outstanding = []    # (id, addr) of granted reads, oldest first
        self.memory = {}
        self.next_id = 0
        self.last_wdata = self.bus["wdata"]
        self.cycle = 0

    # -------------------------------------------------------------------------------------
    def _free_id(self):
        busy = {entry[0] for entry in self.outstanding}
        for step in range(self.id_count):
            candidate = (self.next_id + step) % self.id_count
            if candidate not in busy:
                self.next_id = (candidate + 1) % self.id_count
                return candidate
        return None

    def _new_request(self):
        p, rng = self.p, self.rng
        write = rng.random() < p.p_write
        if not write and len(self.outstanding) >= p.outstanding:
            write = True
        ident = self._free_id() if not write else self.next_id
        if write:
            self.next_id = (self.next_id + 1) % self.id_count
        if ident is None:
            write, ident = True, self.next_id
        roll = rng.random()
        if roll < p.p_addr_step:
            addr, move = (self.bus["addr"] + 1) & self.addr_mask, "step"
        elif roll < p.p_addr_step + p.p_addr_same:
            addr, move = self.bus["addr"], "same"
        else:
            addr, move = rng.getrandbits(p.addr_w), "jump"
        if write:
            if rng.random() < p.p_data_sample:
                delta = rng.randrange(-p.sample_delta + 1, p.sample_delta)
                wdata = (self.last_wdata + delta) & self.data_mask
            else:
                wdata = rng.getrandbits(p.data_w)
            self.last_wdata = wdata
        else:
            wdata = self.bus["wdata"]  # a read leaves the write-data bus as it was
        return {"we": int(write), "addr": addr, "wdata": wdata, "id": ident}, move

    def next(self) -> Cycle:
        p, rng = self.p, self.rng
        # Markov chain of active and idle stretches.
        if self.active:
            if rng.random() < self.p_end:
                self.active = False
        elif rng.random() < self.p_start:
            self.active = True
        active = self.active or self.pending is not None
        req = gnt = rvalid = 0
        move = ""
        request = None
        if active:
            if self.pending is not None:
                request = self.pending
            elif rng.random() < p.p_request:
                request, move = self._new_request()
            respond = bool(self.outstanding) and (rng.random() < p.p_rsp or request is None)
            if request is None and not respond:
                request, move = self._new_request()
            if request is not None:
                req = 1
                self.bus = dict(request)
                gnt = int(rng.random() < p.p_gnt)
                self.pending = None if gnt else request
            if respond:
                if rng.random() < p.p_rsp_oldest or len(self.outstanding) == 1:
                    index = 0
                else:
                    index = rng.randrange(1, len(self.outstanding))
                ident, addr = self.outstanding.pop(index)
                rvalid = 1
                data = self.memory.get(addr)
                self.rsp_bus = {"rdata": data if data is not None
                                else rng.getrandbits(p.data_w), "rsp_id": ident}
            if req and gnt:
                if request["we"]:
                    self.memory[request["addr"]] = request["wdata"]
                else:
                    self.outstanding.append((request["id"], request["addr"]))
        fault = 0
        if rng.random() < p.p_fault:
            fault = 1 << rng.randrange(NUM_FAULTS)
        low, high = p.window
        win = int(active and low <= self.bus["addr"] <= high)
        record = {"req": req, "we": self.bus["we"], "gnt": gnt, "rvalid": rvalid,
                  "addr": self.bus["addr"], "wdata": self.bus["wdata"], "id": self.bus["id"],
                  "rdata": self.rsp_bus["rdata"], "rsp_id": self.rsp_bus["rsp_id"],
                  "fault": fault, "trig": 0, "stage": 0, "win": win}
        is_active = bool(req or rvalid)
        if not is_active:
            kind = "idle"
        elif req and not gnt:
            kind = "wait"
        else:
            kind = ("write" if record["we"] else "read") if req else ""
            if rvalid:
                kind = (kind + "+rsp") if kind else "rsp"
        self.cycle += 1
        valid = 1 if (is_active or fault or p.valid_idle) else 0
        return Cycle(valid, record, is_active, kind, move)

    def take(self, count: int) -> list:
        return [self.next() for _ in range(count)]


# -----------------------------------------------------------------------------------------
@dataclass
class StreamStats:
    cycles: int = 0
    valid: int = 0
    active: int = 0
    requests: int = 0
    writes: int = 0
    responses: int = 0
    waits: int = 0
    faults: int = 0
    moves: dict = field(default_factory=lambda: {"step": 0, "same": 0, "jump": 0})
    equal_to_previous: int = 0   # valid records equal to the previous valid record
    fields_changed: int = 0      # over the valid records that differ from the previous one
    changed_records: int = 0
    id_rotations: int = 0        # new requests whose id is the previous new request's + 1

    @property
    def activity(self) -> float:
        return self.active / self.cycles if self.cycles else 0.0

    def summary(self) -> str:
        moves = sum(self.moves.values()) or 1
        changed = self.changed_records or 1
        return (f"{self.cycles} cycles, activity {self.activity:.3f}, "
                f"{self.requests} requests ({self.writes} writes, {self.waits} wait cycles), "
                f"{self.responses} responses, addresses step/same/jump "
                f"{self.moves['step'] / moves:.2f}/{self.moves['same'] / moves:.2f}/"
                f"{self.moves['jump'] / moves:.2f}, records equal to the previous "
                f"{self.equal_to_previous}, fields changed per changed record "
                f"{self.fields_changed / changed:.2f}, faults {self.faults}")


def stream_stats(cycles: list, fields=FIELD_ORDER) -> StreamStats:
    stats = StreamStats()
    previous = None
    last_id = None
    for item in cycles:
        stats.cycles += 1
        record = item.record
        if item.active:
            stats.active += 1
        if record["req"] and item.kind != "wait" and item.addr_move:
            stats.moves[item.addr_move] += 1
            if last_id is not None and record["id"] == (last_id + 1) % 8:
                stats.id_rotations += 1
            last_id = record["id"]
        if record["req"] and record["gnt"]:
            stats.requests += 1
            stats.writes += record["we"]
        if record["req"] and not record["gnt"]:
            stats.waits += 1
        stats.responses += record["rvalid"]
        stats.faults += int(record["fault"] != 0)
        if not item.valid:
            continue
        stats.valid += 1
        if previous is not None:
            changed = sum(1 for name in fields if record[name] != previous[name])
            if changed == 0:
                stats.equal_to_previous += 1
            else:
                stats.changed_records += 1
                stats.fields_changed += changed
        previous = record
    return stats


def activity_stream(activity: float, count: int, seed: int, **overrides) -> list:
    """`count` cycles of the default stream at the given activity."""
    return PortStream(StreamParams(activity=activity, **overrides), seed).take(count)
