"""Configuration shadow reference model: staged and active copies, commit, lock and cancel."""

from .config import Config, cfg_write
from .defs import (CAPMODE_RSVD, COMMIT_CANCELLED, COMMIT_LANDED, COMMIT_NONE, COMMIT_PENDING,
                   COMMIT_REJECTED, EVT_MAX, MAX_GNT_LAT, REASON_CAPTURE_MODE_BAD,
                   REASON_GNT_LIMIT_ABOVE_MAX, REASON_GNT_LIMIT_ZERO, REASON_NONE,
                   REASON_PRE_ABOVE_DEPTH, REASON_STAGES_ABOVE_MAX, REASON_STAGES_ZERO,
                   TRACE_DEPTH, TRIG_STAGES)


def validate(cfg, trace_depth=TRACE_DEPTH, trig_stages=TRIG_STAGES, max_gnt_lat=MAX_GNT_LAT):
    """Reason code of a staged copy: the lowest failing check, REASON_NONE if valid."""
    if cfg.pre_count > trace_depth:
        return REASON_PRE_ABOVE_DEPTH
    if cfg.stage_count == 0:
        return REASON_STAGES_ZERO
    if cfg.stage_count > trig_stages:
        return REASON_STAGES_ABOVE_MAX
    if cfg.gnt_limit == 0:
        return REASON_GNT_LIMIT_ZERO
    if cfg.gnt_limit > max_gnt_lat:
        return REASON_GNT_LIMIT_ABOVE_MAX
    if cfg.capture_mode == CAPMODE_RSVD:
        return REASON_CAPTURE_MODE_BAD
    return REASON_NONE


class ShadowModel:
    """Called last in a cycle: step() returns (landed, rejected); a landing replaces .active
    for the next cycle. stage_write() / stage_cfg() act in the same cycle, before step()."""

    def __init__(self, trace_depth=TRACE_DEPTH, trig_stages=TRIG_STAGES,
                 max_gnt_lat=MAX_GNT_LAT):
        self.trace_depth = trace_depth
        self.trig_stages = trig_stages
        self.max_gnt_lat = max_gnt_lat
        self.reset()

    def reset(self):
        self.staged = Config.default(self.max_gnt_lat, self.trace_depth, self.trig_stages)
        self.active = self.staged.copy()
        self.pending = False
        self.state = COMMIT_NONE
        self.reason = REASON_NONE
        self.reject_err = False
        self.land_count = 0
        # Which configuration is active: 0 after reset, one more at every landing. The
        # sequencer model records the id of the configuration each cycle was evaluated under.
        self.active_id = 0
        self._next_staged = None

    def stage_write(self, offset, value, commit=False):
        """A staged register write of this cycle; False (dropped) while locked or unmapped."""
        mapped, new = cfg_write(self.staged, offset, value)
        if not mapped:
            return False
        return self.stage_cfg(new, commit)

    def staged_valid(self):
        return validate(self.staged, self.trace_depth, self.trig_stages,
                        self.max_gnt_lat) == REASON_NONE

    def stage_cfg(self, new_cfg, commit=False):
        """A staged write of the whole new staged copy (the shadow's stg_we_i/stg_cfg_i).

        Locked while a commit is pending and in the cycle of a COMMIT, whatever its outcome:
        a valid commit is pending from its command cycle on (it may land in that cycle), so
        the copy that lands is the copy validated (the slave never issues both in one
        cycle)."""
        if commit or self.pending:
            return False
        self._next_staged = new_cfg.copy()
        return True

    def next_active(self, idle_next, commit=False, cancel=False):
        """cfg_next: the configuration active in the next cycle (no state change)."""
        will_pend = self.pending or (commit and self.staged_valid())
        if will_pend and idle_next and not (cancel and self.pending):
            return self.staged
        return self.active

    def step(self, commit=False, cancel=False, clear=False, idle_next=True):
        landed = False
        rejected = False
        if clear:
            self.reject_err = False
            self.land_count = 0
        if cancel and self.pending:
            self.pending = False
            self.state = COMMIT_CANCELLED
        elif commit and not self.pending:
            reason = validate(self.staged, self.trace_depth, self.trig_stages, self.max_gnt_lat)
            self.reason = reason
            if reason != REASON_NONE:
                rejected = True
                self.state = COMMIT_REJECTED
                self.reject_err = True
            else:
                self.pending = True
                self.state = COMMIT_PENDING
        if self.pending and idle_next:
            landed = True
            self.active = self.staged.copy()
            self.active_id += 1
            self.pending = False
            self.state = COMMIT_LANDED
            # A landing in the cycle of a CLEAR still counts (an event is never lost).
            self.land_count = min(self.land_count + 1, EVT_MAX)
        if self._next_staged is not None:
            self.staged = self._next_staged
            self._next_staged = None
        return landed, rejected
