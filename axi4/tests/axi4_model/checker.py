"""E-stage model of axi4_checker: handshake rules, address rules, write and read trackers,
liveness and capacity, for one cycle N on the pins (evaluated from the tap in N + 1)."""

from dataclasses import dataclass, field

from . import rules
from .defs import (AW, AR, B, CAP_EARLY, CAP_RD, CAP_WR, CODE, EXOKAY, R, W,
                   addr_code, hs_code)

CHAN_KEYS = ("aw", "w", "b", "ar", "r")
PAYLOAD_FIELDS = {
    "aw": ("id", "addr", "len", "size", "burst", "lock", "cache", "prot", "qos", "region"),
    "w": ("data", "strb", "last"),
    "b": ("id", "resp"),
    "ar": ("id", "addr", "len", "size", "burst", "lock", "cache", "prot", "qos", "region"),
    "r": ("id", "data", "resp", "last"),
}
WAIT_MAX = 65535
UNTRACKED_MAX = 15
OPEN_MAX = 1023
LEAD_MIN, LEAD_MAX = -512, 511


def idle_ax() -> dict:
    return {"id": 0, "addr": 0, "len": 0, "size": 0, "burst": 1, "lock": 0, "cache": 0,
            "prot": 0, "qos": 0, "region": 0, "user": 0}


def idle_pins(aresetn: int = 1) -> dict:
    """Every VALID and READY low, payloads zero."""
    return {
        "aresetn": aresetn, "trig": 0,
        "aw": idle_ax(), "awvalid": 0, "awready": 0,
        "w": {"data": 0, "strb": 0, "last": 0, "user": 0}, "wvalid": 0, "wready": 0,
        "b": {"id": 0, "resp": 0, "user": 0}, "bvalid": 0, "bready": 0,
        "ar": idle_ax(), "arvalid": 0, "arready": 0,
        "r": {"id": 0, "data": 0, "resp": 0, "last": 0, "user": 0}, "rvalid": 0, "rready": 0,
    }


def copy_pins(pins: dict) -> dict:
    return {key: (dict(value) if isinstance(value, dict) else value)
            for key, value in pins.items()}


@dataclass
class WrEntry:
    slot: int
    ax: dict
    start: int  # pins cycle of the address handshake
    lanes_ok: bool
    data_done: bool = False
    flagged: bool = False

    @property
    def id(self):
        return self.ax["id"]

    @property
    def addr(self):
        return self.ax["addr"]

    @property
    def len(self):
        return self.ax["len"]


@dataclass
class RdEntry:
    slot: int
    ax: dict
    start: int
    beat: int = 0
    flagged: bool = False

    @property
    def id(self):
        return self.ax["id"]

    @property
    def addr(self):
        return self.ax["addr"]

    @property
    def len(self):
        return self.ax["len"]


@dataclass
class EResult:
    """What one E cycle hands to the W stage."""
    faults: dict = field(default_factory=dict)  # code -> (id, addr, beat)
    caps: int = 0
    hs: tuple = (0, 0, 0, 0, 0)
    w_early: int = 0
    w_beat: int = 0
    r_beat: int = 0
    strobe: tuple = (0, 0, 0)
    unplaced: int = 0  # W, B and R handshakes not placed: the trackers were unsynchronised

    def vector(self) -> int:
        vec = 0
        for code in self.faults:
            vec |= 1 << code
        return vec


def _wait(start: int, now: int) -> int:
    return min(now - start, WAIT_MAX)


class Checker:
    """Handshake units, address checkers and both trackers, cycle by cycle."""

    def __init__(self, params):
        self.p = params
        self.reset()

    # -- the block's own reset -----------------------------------------------------------------
    def reset(self, aresetn: int = 0):
        """rst_ni: no channel waiting, no wait running, trackers empty and unsynchronised.
        `aresetn` is the pin's ARESETn in the last cycle of the reset, which the tap's ARESETn
        flop (the one tap control flop without a reset) holds at the release."""
        self.prev = idle_pins(aresetn)
        self.waiting = [False] * 5
        self.run = [0] * 5
        self.flagged = [False] * 5
        self.unsync = True
        self._reset_trackers()

    def sync(self):
        """SYNC at the end of its S1 cycle's E cycle: the interface is declared idle. With the
        trackers synchronised it does nothing."""
        self.unsync = False

    def _reset_trackers(self):
        self.wr_table = []  # by age, oldest first
        self.order = []  # writes waiting for data, address order; head = burst in progress
        self.burst_beat = 0
        self.early = []  # held early beats: (summary, last)
        self.lost = False
        self.counts_saturated = False
        self.wr_open = 0
        self.w_lead = 0
        self.w_mid = False
        self.b_match = None
        self.rd_table = []
        self.untracked = [0] * (1 << self.p.ID_W)
        self.r_match = None

    # -- status views --------------------------------------------------------------------------
    def track_word(self) -> int:
        return len(self.wr_table) | (len(self.rd_table) << 8) | (len(self.early) << 16)

    def rd_untracked(self) -> bool:
        return any(self.untracked)

    def rd_stuck(self) -> bool:
        return any(count >= UNTRACKED_MAX for count in self.untracked)

    def track_state(self) -> dict:
        """Every tracker structure, for comparing with the reset values."""
        return {"wr_table": len(self.wr_table), "order": len(self.order),
                "burst_beat": self.burst_beat, "early": len(self.early), "lost": self.lost,
                "saturated": self.counts_saturated, "wr_open": self.wr_open,
                "w_lead": self.w_lead, "w_mid": self.w_mid, "b_match": self.b_match,
                "rd_table": len(self.rd_table), "untracked": sum(self.untracked),
                "r_match": self.r_match}

    # -- one E cycle ---------------------------------------------------------------------------
    def step(self, tap: dict, cfg, now: int) -> EResult:
        """Evaluate pins cycle `now` (`tap`) against the state at its start, then update."""
        p = self.p
        prev = self.prev
        res = EResult()
        faults = res.faults
        in_reset = not tap["aresetn"]
        live = tap["aresetn"] and prev["aresetn"]
        hs = [False] * 5
        first = [False] * 5
        for chan, key in enumerate(CHAN_KEYS):
            valid = bool(tap[key + "valid"])
            ready = bool(tap[key + "ready"])
            waiting = valid and not ready and not in_reset
            hs[chan] = valid and ready and not in_reset
            first[chan] = valid and not in_reset and not self.waiting[chan]
            if live and self.waiting[chan]:
                if not valid:
                    faults[hs_code(chan, 0)] = None
                elif self._payload(key, tap) != self._payload(key, prev):
                    faults[hs_code(chan, 1)] = None
            if valid and (in_reset or not prev["aresetn"]):
                faults[hs_code(chan, 2)] = None
            run = min(self.run[chan] + 1, WAIT_MAX) if waiting else 0
            if waiting and run >= cfg.ready_limit and not self.flagged[chan]:
                faults[hs_code(chan, 3)] = None
                self.flagged[chan] = True
            if not waiting:
                self.flagged[chan] = False
            self.run[chan] = run
            self.waiting[chan] = waiting
        res.hs = tuple(int(h) for h in hs)
        self.prev = copy_pins(tap)

        # Address rules, on the handshake's payload
        for chan in (AW, AR):
            ax = tap[CHAN_KEYS[chan]]
            if hs[chan]:
                for rule in rules.addr_faults(ax, p.bus_size):
                    faults[addr_code(chan, rule)] = (ax["id"], ax["addr"], 0)

        if in_reset:
            self._reset_trackers()
            self.unsync = False  # a watched reset seen: nothing can be in flight across it
            return self._contexts(res, tap, None, None)

        if self.unsync:
            # No beat can be tied to a transaction: nothing taken, matched or faulted; every
            # W, B and R handshake is counted as unplaced; the trackers stay empty.
            res.unplaced = int(hs[W]) + int(hs[B]) + int(hs[R])
            if hs[W]:
                res.strobe = rules.strobe_summary(tap["w"]["strb"], p.dbb)
                res.w_early = 1
            if first[B] or hs[B]:
                self.b_match = None
            if first[R] or hs[R]:
                self.r_match = None
            return self._contexts(res, tap, (0, 0, 0), (0, (0, 0)))

        w_pay = tap["w"]
        res.strobe = rules.strobe_summary(w_pay["strb"], p.dbb) if hs[W] else (0, 0, 0)
        head_ctx = (self.order[0].id, self.order[0].addr, self.burst_beat) if self.order \
            else (0, 0, 0)

        # ---- write tracker -------------------------------------------------------------------
        for entry in sorted(self.wr_table, key=lambda e: e.slot):
            if not entry.flagged and _wait(entry.start, now) > cfg.wr_limit:
                entry.flagged = True
                faults.setdefault(CODE["WR_HANG"], (entry.id, entry.addr, 0))
        b_pay = tap["b"]
        if first[B]:
            cands = [e for e in self.wr_table if e.id == b_pay["id"]]
            done = [e for e in cands if e.data_done]
            self.b_match = done[0] if done else None
            if not cands:
                if not self.lost:
                    faults[CODE["B_NO_ADDR"]] = (b_pay["id"], 0, 0)
            elif not done:
                faults[CODE["B_BEFORE_LAST"]] = (b_pay["id"], cands[0].addr, 0)
            elif b_pay["resp"] == EXOKAY and not self.b_match.ax["lock"]:
                faults[CODE["B_EXOKAY"]] = (b_pay["id"], self.b_match.addr, 0)
        b_ctx_match = self.b_match

        waiting_at_start = bool(self.order)
        retire_w = None
        new_order = list(self.order)
        new_beat = self.burst_beat
        w_summary = res.strobe
        if hs[W] and waiting_at_start:
            entry = self.order[0]
            self._check_beat(entry, self.burst_beat, w_pay["last"], w_summary, faults)
            res.w_beat = self.burst_beat
            new_beat = self.burst_beat + 1
            if new_beat == entry.len + 1:
                entry.data_done = True
                new_order.pop(0)
                new_beat = 0
        elif hs[W]:
            res.w_early = 1

        aw_pay = tap["aw"]
        lose = False
        new_early = list(self.early)
        beat_to_stream = hs[W] and not waiting_at_start
        aw_taken = False
        if hs[AW]:
            if len(self.wr_table) >= p.MAX_WR:
                res.caps |= 1 << CAP_WR
                lose = True
            if not self.lost and len(self.wr_table) < p.MAX_WR:
                aw_taken = True
                used = {e.slot for e in self.wr_table}
                slot = min(s for s in range(p.MAX_WR) if s not in used)
                entry = WrEntry(slot, dict(aw_pay), now, rules.lanes_defined(aw_pay, p.bus_size))
                self.wr_table.append(entry)
                if waiting_at_start:
                    new_order.append(entry)
                else:
                    stream = list(self.early)
                    if beat_to_stream:
                        stream.append((w_summary, w_pay["last"]))
                    take = min(entry.len + 1, len(stream))
                    for beat in range(take):
                        summary, last = stream[beat]
                        self._check_beat(entry, beat, last, summary, faults)
                    new_early = stream[take:]
                    if take < entry.len + 1:
                        new_order = [entry]
                        new_beat = take
                    else:
                        entry.data_done = True
        if beat_to_stream and not aw_taken and not self.lost:
            if len(self.early) >= p.EARLY_W:
                res.caps |= 1 << CAP_EARLY
                lose = True
            else:
                new_early.append((w_summary, w_pay["last"]))

        if hs[B] and b_ctx_match is not None:
            retire_w = b_ctx_match
        if hs[B]:
            self.b_match = None

        # Write-side counters over every write, tracked or not
        quiet = (self.wr_open == 0 and self.w_lead == 0 and not self.w_mid
                 and not (hs[AW] or hs[W] or hs[B]))
        wr_open = max(0, self.wr_open + int(hs[AW]) - int(hs[B]))
        w_lead = self.w_lead + int(hs[W] and bool(w_pay["last"])) - int(hs[AW])
        if wr_open > OPEN_MAX or w_lead > LEAD_MAX or w_lead < LEAD_MIN:
            self.counts_saturated = True
        self.wr_open = min(wr_open, OPEN_MAX)
        self.w_lead = max(LEAD_MIN, min(LEAD_MAX, w_lead))
        if hs[W]:
            self.w_mid = not w_pay["last"]

        self.order = new_order
        self.burst_beat = new_beat
        self.early = new_early
        if retire_w is not None and retire_w in self.wr_table:
            self.wr_table.remove(retire_w)
        if self.lost and quiet and not self.counts_saturated:
            self.lost = False
            self.wr_table, self.order, self.early, self.burst_beat = [], [], [], 0
            self.b_match = None
        if lose:
            self.lost = True
        if self.lost:
            self.early = []

        # ---- read tracker --------------------------------------------------------------------
        for entry in sorted(self.rd_table, key=lambda e: e.slot):
            if not entry.flagged and _wait(entry.start, now) > cfg.rd_limit:
                entry.flagged = True
                faults.setdefault(CODE["RD_HANG"], (entry.id, entry.addr, 0))
        r_pay = tap["r"]
        if first[R]:
            cands = [e for e in self.rd_table if e.id == r_pay["id"]]
            self.r_match = cands[0] if cands else None
            if cands:
                match = cands[0]
                if bool(r_pay["last"]) != (match.beat == match.len):
                    faults[CODE["RLAST"]] = (r_pay["id"], match.addr, match.beat)
                if r_pay["resp"] == EXOKAY and not match.ax["lock"]:
                    faults[CODE["R_EXOKAY"]] = (r_pay["id"], match.addr, match.beat)
            elif self.untracked[r_pay["id"]] == 0:
                faults[CODE["R_NO_READ"]] = (r_pay["id"], 0, 0)
        r_ctx = (self.r_match.addr, self.r_match.beat) if self.r_match is not None else (0, 0)
        untracked_start = list(self.untracked)
        retire_r = None
        if hs[R]:
            match = self.r_match
            if match is not None:
                res.r_beat = match.beat
                if match.beat == match.len:
                    retire_r = match
                match.beat += 1
            elif r_pay["last"] and 0 < self.untracked[r_pay["id"]] < UNTRACKED_MAX:
                self.untracked[r_pay["id"]] -= 1
            self.r_match = None
        ar_pay = tap["ar"]
        if hs[AR]:
            if len(self.rd_table) < p.MAX_RD and untracked_start[ar_pay["id"]] == 0:
                used = {e.slot for e in self.rd_table}
                slot = min(s for s in range(p.MAX_RD) if s not in used)
                self.rd_table.append(RdEntry(slot, dict(ar_pay), now))
            else:
                res.caps |= 1 << CAP_RD
                self.untracked[ar_pay["id"]] = min(UNTRACKED_MAX,
                                                   self.untracked[ar_pay["id"]] + 1)
        if retire_r is not None:
            self.rd_table.remove(retire_r)

        b_addr = b_ctx_match.addr if b_ctx_match is not None else 0
        return self._contexts(res, tap, head_ctx, (b_addr, r_ctx))

    # -------------------------------------------------------------------------------------------
    def _payload(self, key: str, pins: dict) -> tuple:
        names = PAYLOAD_FIELDS[key] + (("user",) if self.p.USER_W > 0 else ())
        return tuple(pins[key][name] for name in names)

    def _check_beat(self, entry: WrEntry, beat: int, last: int, summary: tuple, faults: dict):
        if bool(last) != (beat == entry.len):
            faults.setdefault(CODE["WLAST"], (entry.id, entry.addr, beat))
        if entry.lanes_ok:
            lanes = rules.beat_lanes(entry.ax, beat, self.p.dbb)
            if rules.strobe_bad(summary, lanes):
                faults.setdefault(CODE["WSTRB"], (entry.id, entry.addr, beat))

    def _contexts(self, res: EResult, tap: dict, head_ctx, matches) -> EResult:
        """Fill in the context of the handshake codes (the channel's payload of the cycle)."""
        b_addr, (r_addr, r_beat) = matches if matches else (0, (0, 0))
        for code in list(res.faults):
            if res.faults[code] is not None:
                continue
            chan = code // 4
            if chan in (AW, AR):
                ax = tap[CHAN_KEYS[chan]]
                res.faults[code] = (ax["id"], ax["addr"], 0)
            elif chan == W:
                res.faults[code] = head_ctx or (0, 0, 0)
            elif chan == B:
                res.faults[code] = (tap["b"]["id"], b_addr, 0)
            else:
                res.faults[code] = (tap["r"]["id"], r_addr, r_beat)
        return res
