"""Trigger sequencer reference model: stage comparators and the per-cycle state update."""

from .defs import (CNT_W, CTRL_GNT, CTRL_HANDSHAKE, CTRL_REQ, CTRL_RVALID, CTRL_TRIG_IN,
                   CTRL_WE, CTRL_WIN, EVT_MAX, FAULT_ALL, TIME_MASK, TRIG_STAGES, mask)

CNT_MASK = mask(CNT_W)


def ctrl_bits(rec):
    """The seven comparator control bits of a tap record, bit k at position k."""
    handshake = 1 if (rec.req and rec.gnt) else 0
    return (((rec.req & 1) << CTRL_REQ) | ((rec.we & 1) << CTRL_WE)
            | ((rec.gnt & 1) << CTRL_GNT) | ((rec.rvalid & 1) << CTRL_RVALID)
            | (handshake << CTRL_HANDSHAKE) | ((rec.win & 1) << CTRL_WIN)
            | ((rec.ext_trig & 1) << CTRL_TRIG_IN))


def comparator_terms(stage, rec, fault):
    """Each comparator term of one stage, by name (before the invert bit)."""
    data = rec.rdata if stage.rsp_sel else rec.wdata
    ident = rec.rsp_id if stage.rsp_sel else rec.id
    fault &= FAULT_ALL
    return {
        "ctrl": ((ctrl_bits(rec) ^ stage.ctrl_value) & stage.ctrl_mask) == 0,
        "addr": ((rec.addr ^ stage.addr_value) & stage.addr_mask) == 0,
        "data": ((data ^ stage.data_value) & stage.data_mask) == 0,
        "id": ((ident ^ stage.id_value) & stage.id_mask) == 0,
        "fault": stage.fault_mask == 0 or (fault & stage.fault_mask) != 0,
    }


def comparator_match(stage, rec, fault):
    """match = (all terms hold) xor invert."""
    terms = all(comparator_terms(stage, rec, fault).values())
    return bool(terms) != bool(stage.invert)


class SeqModel:
    """One call of step() per E cycle; the state attributes are those of the next cycle."""

    def __init__(self, trig_stages=TRIG_STAGES):
        self.trig_stages = trig_stages
        self.reset()

    def reset(self):
        self.stage = 0
        self.count = 0
        self.timer = 0
        self.trig_count = 0
        self.trig_ts = 0
        # Cover data of the last step: what happened in that cycle.
        self.last_event = None      # 'fire_last', 'fire_sw', 'advance', 'timeout', None
        self.last_stage = 0         # stage at the start of the last step
        self.last_restart = False   # a consecutive stage restarted its count
        self.last_cfg = None        # the configuration the last cycle was evaluated under
        self.last_cfg_id = None     # and its id (the shadow model's active_id)

    @property
    def idle(self):
        return self.stage == 0 and self.count == 0

    @property
    def running(self):
        return self.stage > 0 or self.count > 0

    def state(self):
        return (self.stage, self.count, self.timer)

    def set_state(self, state):
        self.stage, self.count, self.timer = state

    def next_state(self, rec, fault, cfg, eval_, sw_trig=False):
        """(fire, next (s, c, t), event) of one cycle, without changing the model."""
        s, c, t = self.stage, self.count, self.timer
        if not eval_:
            return False, (0, 0, 0), None
        if sw_trig:
            return True, (0, 0, 0), "fire_sw"
        stg = cfg.stages[s]
        last = max(cfg.stage_count, 1) - 1
        reps = max(stg.repeat_count, 1)
        tmo = stg.timeout
        running = s > 0 or c > 0
        match = comparator_match(stg, rec, fault)
        if match and c == reps - 1:
            if s == last:
                return True, (0, 0, 0), "fire_last"
            return False, (s + 1, 0, 0), "advance"
        if running and tmo != 0 and t == tmo - 1:
            return False, (0, 0, 0), "timeout"
        if match:
            count = c + 1
        elif stg.consecutive:
            count = 0
        else:
            count = c
        timer = (t + 1) & CNT_MASK if running else 0
        event = "restart" if (not match and stg.consecutive and c > 0) else None
        if s == 0 and count == 0:
            return False, (0, 0, 0), event
        return False, (s, count, timer), event

    def step(self, rec, fault, cfg, eval_, sw_trig=False, arm=False, clear=False, ts=0,
             cfg_id=None):
        """Evaluate one E cycle under the one configuration `cfg` (whose id, if given, is
        recorded); return (fire, idle_next)."""
        self.last_stage = self.stage
        fire, nxt, event = self.next_state(rec, fault, cfg, eval_, sw_trig)
        self.last_event = None if event == "restart" else event
        self.last_restart = event == "restart"
        self.last_cfg = cfg
        self.last_cfg_id = cfg_id
        self.set_state(nxt)
        # ARM and CLEAR clear the trigger counter; a fire in the same cycle still counts
        # (an event is never lost, as for the fault counters' clear).
        if arm or clear:
            self.trig_count = 0
        if fire:
            self.trig_count = min(self.trig_count + 1, EVT_MAX)
            self.trig_ts = ts & TIME_MASK
        return fire, self.idle
