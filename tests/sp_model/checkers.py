"""Checker bank model: the five checkers, the outstanding-read table and the bank's status.

Cycle-based, one step() per E cycle, from the specification (Checker bank; Port protocols).
"""

from dataclasses import dataclass

from .defs import (ADDR_W, DATA_W, EVT_MAX, FAULT_ALL, GNT_TIMEOUT, ID_REUSE, ID_W,
                   MAX_GNT_LAT, NUM_FAULTS, ORPHAN_RSP, OUTSTANDING, OUTSTANDING_OVF,
                   RAW_MISMATCH, REQ_UNSTABLE, TIME_MASK, WR_TRACK, mask)

ADDR_MASK = mask(ADDR_W)
DATA_MASK = mask(DATA_W)
ID_MASK = mask(ID_W)


@dataclass
class FirstFault:
    """First-fault record: both channels' context of the first cycle with any enabled fault
    since reset or CLEAR (doc/checkers.rst, first-fault record). `ts` is the 64-bit time."""
    valid: int = 0
    fault: int = 0
    ts: int = 0
    req_id: int = 0
    rsp_id: int = 0
    addr: int = 0
    rsp_valid: int = 0
    rsp_hit: int = 0
    rsp_exp: int = 0
    rd_addr: int = 0
    rdata: int = 0
    exp_data: int = 0
    age: int = 0

    def copy(self):
        return FirstFault(**vars(self))


@dataclass
class ReadEntry:
    """One valid entry of the outstanding-read table (the id is its key)."""
    addr: int
    expected: object          # the expected word, or None: no expectation, not checked
    age: int = 0              # history age of the write that set the expectation (0 without)


class ReqStableModel:
    """REQ_UNSTABLE: a pending request must come back unchanged in the next cycle."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.pending = False
        self.we = 0
        self.addr = 0
        self.wdata = 0
        self.id = 0

    def step(self, rec):
        fault = False
        if self.pending:
            fault = (not rec.req or rec.we != self.we or rec.addr != self.addr
                     or rec.id != self.id or (self.we and rec.wdata != self.wdata))
        self.pending = bool(rec.req and not rec.gnt)
        self.we = rec.we
        self.addr = rec.addr
        self.wdata = rec.wdata
        self.id = rec.id
        return fault


class GntLatModel:
    """GNT_TIMEOUT: raised once per wait, in the ungranted cycle where the wait count W
    reaches the limit L of that cycle's configuration.

    W counts consecutive cycles with req high and gnt low, this one included; it restarts in a
    cycle without req and after a grant, and stops counting above every legal limit. The
    specification's flag is computed a cycle early from cfg_next, which is the configuration of
    the next cycle, so comparing W with the limit of the cycle's own configuration is the same
    rule stated without the pipelining. "Once": a wait that has faulted does not fault again,
    even when a later commit raises L above W (the specification's "once" read literally).
    """

    def __init__(self, max_gnt_lat=MAX_GNT_LAT):
        self.cap = max_gnt_lat + 1
        self.reset()

    def reset(self):
        self.wait = 0
        self.faulted = False

    def step(self, rec, limit):
        if rec.req and not rec.gnt:
            self.wait = min(self.wait + 1, self.cap)
            fault = self.wait == limit and not self.faulted
            self.faulted = self.faulted or fault
            return fault
        self.wait = 0
        self.faulted = False
        return False


class OrderModel:
    """Outstanding-read table (ORPHAN_RSP, ID_REUSE, OUTSTANDING_OVF) and RAW ordering check."""

    def __init__(self, outstanding=OUTSTANDING, wr_track=WR_TRACK):
        self.outstanding = outstanding
        self.wr_track = wr_track
        self.reset()

    def reset(self):
        # id -> ReadEntry of an outstanding read.
        self.table = {}
        # Granted writes, newest first: (addr, wdata).
        self.history = []
        self.prev_retired = None
        self.rsp_entry = None
        self.clear_cover()

    def clear_cover(self):
        self.hit_age = None          # None: no read granted; -1: history miss; else the age
        self.reuse_same_cycle = False
        self.reuse_next_cycle = False
        self.retired = None
        self.checked = False
        # A granted write: "unfiltered" (raw_win_only off), "window" (win_req), "hit" (let in
        # by its address's entry only) or "left_out"; None without a granted write.
        self.write_entry = None

    def lookup(self, addr):
        for age, (hist_addr, hist_data) in enumerate(self.history):
            if hist_addr == addr:
                return age, hist_data
        return -1, None

    def step(self, rec, raw_win_only):
        """Return (orphan, reuse, ovf, mismatch) of this cycle and update the state. With
        raw_win_only a granted write enters the history when its tap record has win_req or
        when its address already has an entry there, so the newest entry of an address is
        always the newest granted write to it, whatever commits changed the filter."""
        self.clear_cover()
        orphan = reuse = ovf = mismatch = False
        retiring = None
        # The entry the response hits, as it stood at the start of the cycle.
        self.rsp_entry = None
        if rec.rvalid:
            if rec.rsp_id in self.table:
                retiring = rec.rsp_id
                entry = self.table[retiring]
                self.rsp_entry = ReadEntry(entry.addr, entry.expected, entry.age)
                if entry.expected is not None:
                    self.checked = True
                    mismatch = rec.rdata != entry.expected
            else:
                orphan = True
        if rec.req and rec.gnt and not rec.we:
            age, expected = self.lookup(rec.addr)
            self.hit_age = age
            entry = ReadEntry(rec.addr, expected, age if expected is not None else 0)
            self.reuse_same_cycle = retiring is not None and rec.id == retiring
            self.reuse_next_cycle = self.prev_retired is not None and rec.id == self.prev_retired
            staying = len(self.table) - (1 if retiring is not None else 0)
            if rec.id in self.table and rec.id != retiring:
                reuse = True
                ovf = staying >= self.outstanding
                self.table[rec.id] = entry
            else:
                if retiring is not None:
                    del self.table[retiring]
                    retiring = None
                if staying >= self.outstanding:
                    ovf = True
                else:
                    self.table[rec.id] = entry
        if retiring is not None:
            del self.table[retiring]
        self.retired = rec.rsp_id if (rec.rvalid and not orphan) else None
        self.prev_retired = self.retired
        # The history as it stood at the start of the cycle decides whether a write the
        # filter leaves out still enters.
        if rec.req and rec.gnt and rec.we:
            if not raw_win_only:
                self.write_entry = "unfiltered"
            elif rec.win_req:
                self.write_entry = "window"
            elif self.lookup(rec.addr)[0] >= 0:
                self.write_entry = "hit"
            else:
                self.write_entry = "left_out"
            if self.write_entry != "left_out":
                self.history.insert(0, (rec.addr, rec.wdata))
                del self.history[self.wr_track:]
        return orphan, reuse, ovf, mismatch


class CheckerBankModel:
    """sp_checker_bank: raw and enabled fault vectors, sticky bits, counters, first fault."""

    def __init__(self, outstanding=OUTSTANDING, wr_track=WR_TRACK, max_gnt_lat=MAX_GNT_LAT):
        self.outstanding = outstanding
        self.wr_track = wr_track
        self.req_stable = ReqStableModel()
        self.gnt_lat = GntLatModel(max_gnt_lat)
        self.order = OrderModel(outstanding, wr_track)
        self.reset()

    def reset(self):
        self.req_stable.reset()
        self.gnt_lat.reset()
        self.order.reset()
        self.sticky = 0
        self.counts = [0] * NUM_FAULTS
        self.first = FirstFault()
        self.fault_pin = False
        self.raw = 0
        self.fault = 0

    def first_record(self, rec, fault, ts):
        """The first-fault record of this cycle (after the order model's step)."""
        entry = self.order.rsp_entry if rec.rvalid else None
        hit = entry is not None
        exp = hit and entry.expected is not None
        return FirstFault(valid=1, fault=fault, ts=ts & TIME_MASK, req_id=rec.id & ID_MASK,
                          rsp_id=rec.rsp_id & ID_MASK, addr=rec.addr & ADDR_MASK,
                          rsp_valid=1 if rec.rvalid else 0, rsp_hit=1 if hit else 0,
                          rsp_exp=1 if exp else 0,
                          rd_addr=entry.addr & ADDR_MASK if hit else 0,
                          rdata=rec.rdata & DATA_MASK if rec.rvalid else 0,
                          exp_data=entry.expected & DATA_MASK if exp else 0,
                          age=entry.age if exp else 0)

    def step(self, rec, cfg, ts, clear=False, sticky_clr=0):
        """One E cycle: returns the enabled fault vector; the status is updated to the values
        the bank's flops hold at the start of the next cycle."""
        raw = 0
        if self.req_stable.step(rec):
            raw |= 1 << REQ_UNSTABLE
        if self.gnt_lat.step(rec, cfg.gnt_limit):
            raw |= 1 << GNT_TIMEOUT
        orphan, reuse, ovf, mismatch = self.order.step(rec, cfg.raw_win_only)
        raw |= (orphan << ORPHAN_RSP) | (reuse << ID_REUSE) | (ovf << OUTSTANDING_OVF)
        raw |= mismatch << RAW_MISMATCH
        fault = raw & cfg.fault_en & FAULT_ALL
        self.raw = raw
        self.fault = fault

        keep = FAULT_ALL & ~(sticky_clr & FAULT_ALL)
        if clear:
            keep = 0
        self.sticky = (self.sticky & keep) | fault
        for bit in range(NUM_FAULTS):
            if clear:
                self.counts[bit] = 0
            if fault >> bit & 1:
                self.counts[bit] = min(self.counts[bit] + 1, EVT_MAX)
        if clear:
            self.first = FirstFault()
        if fault and not self.first.valid:
            self.first = self.first_record(rec, fault, ts)
        self.fault_pin = bool(self.sticky & cfg.fault_en)
        return fault


def _self_test():
    from .config import Config
    from .defs import TapRecord
    cfg = Config.default()
    bank = CheckerBankModel()

    def step(**kw):
        return bank.step(TapRecord(**kw), cfg, 0)

    # A response in its own read's grant cycle is an orphan; the read is then outstanding.
    assert step(req=1, gnt=1, we=1, addr=4, wdata=11) == 0
    assert step(req=1, gnt=1, addr=4, id=2, rvalid=1, rsp_id=2) == 1 << ORPHAN_RSP
    assert bank.order.hit_age == 0
    assert step(rvalid=1, rsp_id=2, rdata=12) == 1 << RAW_MISMATCH
    # Reuse in the response cycle and the cycle after is legal.
    assert step(req=1, gnt=1, addr=4, id=3) == 0
    assert step(req=1, gnt=1, addr=4, id=3, rvalid=1, rsp_id=3, rdata=11) == 0
    assert step(rvalid=1, rsp_id=3, rdata=11) == 0
    assert step(req=1, gnt=1, addr=4, id=3) == 0
    assert step(req=1, gnt=1, addr=4, id=3) == 1 << ID_REUSE
    # Grant limit: one fault at the L-th ungranted cycle.
    cfg.gnt_limit = 3
    faults = [step(req=1, addr=9) for _ in range(6)]
    assert faults == [0, 0, 1 << GNT_TIMEOUT, 0, 0, 0]
    assert bank.counts[GNT_TIMEOUT] == 1 and bank.first.fault == 1 << ORPHAN_RSP
    # The stale read: two writes to A, a read after both, the older data returned.
    bank = CheckerBankModel()
    bank.step(TapRecord(req=1, gnt=1, we=1, addr=0x40, wdata=0x11), cfg, 5)
    bank.step(TapRecord(req=1, gnt=1, we=1, addr=0x41, wdata=0x99), cfg, 6)
    bank.step(TapRecord(req=1, gnt=1, we=1, addr=0x40, wdata=0x22), cfg, 7)
    bank.step(TapRecord(req=1, gnt=1, we=1, addr=0x42, wdata=0x33), cfg, 8)
    assert bank.step(TapRecord(req=1, gnt=1, addr=0x40, id=6), cfg, 9) == 0
    assert bank.order.hit_age == 1
    assert bank.step(TapRecord(addr=0x77, id=2, rvalid=1, rsp_id=6, rdata=0x11), cfg,
                     1 << 40) == 1 << RAW_MISMATCH
    assert bank.first == FirstFault(valid=1, fault=1 << RAW_MISMATCH, ts=1 << 40, req_id=2,
                                    rsp_id=6, addr=0x77, rsp_valid=1, rsp_hit=1, rsp_exp=1,
                                    rd_addr=0x40, rdata=0x11, exp_data=0x22, age=1)
    # A commit that narrows the filter keeps the entries; a filtered-out write to an address
    # that has one still enters, so the newest write's data is expected.
    bank = CheckerBankModel()
    bank.step(TapRecord(req=1, gnt=1, we=1, addr=0x0800, wdata=0x1111, win_req=1), cfg, 0)
    cfg.raw_win_only = 1
    bank.step(TapRecord(req=1, gnt=1, we=1, addr=0x0800, wdata=0x2222, win_req=0), cfg, 1)
    bank.step(TapRecord(req=1, gnt=1, we=1, addr=0x0801, wdata=0x3333, win_req=0), cfg, 2)
    assert bank.order.write_entry == "left_out"
    assert bank.order.history == [(0x0800, 0x2222), (0x0800, 0x1111)]
    assert bank.step(TapRecord(req=1, gnt=1, addr=0x0800, id=3), cfg, 3) == 0
    assert bank.step(TapRecord(rvalid=1, rsp_id=3, rdata=0x2222), cfg, 4) == 0
    assert bank.step(TapRecord(req=1, gnt=1, addr=0x0800, id=3), cfg, 5) == 0
    assert bank.step(TapRecord(rvalid=1, rsp_id=3, rdata=0x1111), cfg, 6) == 1 << RAW_MISMATCH
    assert bank.first.exp_data == 0x2222 and bank.first.age == 0
    cfg.raw_win_only = 0
    # An orphan: no hit, no entry fields.
    bank.step(TapRecord(), cfg, 0, clear=True)
    bank.step(TapRecord(rvalid=1, rsp_id=6, rdata=0x5), cfg, 3)
    assert bank.first == FirstFault(valid=1, fault=1 << ORPHAN_RSP, ts=3, rsp_id=6,
                                    rsp_valid=1, rdata=0x5)


_self_test()
