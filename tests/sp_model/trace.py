"""Trace-buffer model: capture states, pre-trigger window, ring positions. The time of each E
cycle comes from the block's time base (ts_i); a record keeps its low TS_W bits."""

from .defs import (CAP_DONE, CAP_IDLE, CAP_POST, CAP_PRE, CAPMODE_ACTIVE, CAPMODE_ALL,
                   CAPMODE_WINDOW, pack_record, record_from_tap)


def qualifies(mode, rec, fault):
    """Whether the capture mode writes this cycle (fire cycles are written regardless)."""
    if mode == CAPMODE_ALL:
        return True
    if mode == CAPMODE_ACTIVE:
        return bool(rec.req or rec.rvalid or fault)
    if mode == CAPMODE_WINDOW:
        return bool(rec.win or fault)
    # Reserved: rejected at commit, so it is never the active mode; the specification gives
    # it no capture behaviour to predict.
    raise ValueError(f"capture mode {mode} is reserved and cannot be active")


class TraceModel:
    """One eval_() then one step() per E cycle. Positions are ring addresses 0..depth-1."""

    def __init__(self, depth=1024, auto_arm=True):
        self.depth = depth
        self.auto_arm = bool(auto_arm)
        self.ring = [None] * depth
        self.reset()

    # ---------------------------------------------------------------- control
    def reset(self):
        """Reset: state, pointers, counts. The ring's contents are kept."""
        self.state = CAP_PRE if self.auto_arm else CAP_IDLE
        self._clear_pointers()
        self.done_event = False
        self.last_written = None

    def _clear_pointers(self):
        self.wptr = 0
        self.written = 0          # records written since ARM (or reset)
        self.triggered = 0
        self.trig_pos = 0
        self.remaining = 0        # post-trigger records to go
        self.pre_p = 0            # P of the last placed trigger
        self.pre_written = 0      # records written up to and including the trigger

    # ---------------------------------------------------------------- status
    @property
    def valid_count(self):
        return min(self.written, self.depth)

    @property
    def oldest(self):
        return 0 if self.written < self.depth else self.wptr

    @property
    def trig_index(self):
        if not self.triggered:
            return 0
        return (self.trig_pos - self.oldest) % self.depth

    @property
    def wrapped(self):
        return self.written > self.depth

    def eval_(self, arm=False, disarm=False):
        return self.state in (CAP_PRE, CAP_POST) and not arm and not disarm

    def read(self, index):
        """Record `index` (0 = oldest valid) as it stands in the ring, or None if unknown."""
        return self.ring[(self.oldest + index) % self.depth]

    def status(self):
        return dict(state=self.state, valid_count=self.valid_count, oldest=self.oldest,
                    wptr=self.wptr, trig_index=self.trig_index, triggered=self.triggered)

    # ---------------------------------------------------------------- one E cycle
    def step(self, rec, fault, fire, stage, cfg, arm=False, disarm=False, ts=0):
        """One E cycle whose time (the 64-bit time base, ts_i) is `ts`."""
        self.done_event = False
        self.last_written = None
        self.first_fire = False
        written = None
        if arm:
            self._clear_pointers()
            self.state = CAP_PRE
        elif disarm:
            if self.state in (CAP_PRE, CAP_POST):
                self.state = CAP_DONE
                self.done_event = True
        elif self.state in (CAP_PRE, CAP_POST):
            if fire or qualifies(cfg.capture_mode, rec, fault):
                written = record_from_tap(rec, fault, fire, stage, ts)
                pos = self.wptr
                self.ring[pos] = pack_record(written)
                self.wptr = (pos + 1) % self.depth
                self.written += 1
                if self.state == CAP_PRE:
                    if fire:
                        self.first_fire = True
                        # A pre-trigger count above the depth is rejected at commit.
                        if cfg.pre_count > self.depth:
                            raise ValueError(f"pre_count {cfg.pre_count} above TRACE_DEPTH "
                                             f"{self.depth} cannot be active")
                        p_count = max(cfg.pre_count, 1)
                        self.pre_p = cfg.pre_count
                        self.pre_written = self.written
                        self.triggered = 1
                        self.trig_pos = pos
                        self.remaining = self.depth - p_count
                        if self.remaining == 0:
                            self.state = CAP_DONE
                            self.done_event = True
                        else:
                            self.state = CAP_POST
                else:
                    self.remaining -= 1
                    if self.remaining == 0:
                        self.state = CAP_DONE
                        self.done_event = True
        self.last_written = written
        return written
