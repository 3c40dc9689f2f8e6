"""Shadow + sequencer bench: every output checked every cycle against the reference model,
commit latency measured on every commit, old/new configuration checked around every landing."""

import os
import random
import zlib
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer, with_timeout
from cocotb_coverage.coverage import CoverPoint, coverage_db

from sp_model import defs
from sp_model.config import Config, StageCfg, cfg_read, cfg_write, mapped_offsets, pack_cfg
from sp_model.defs import TapRecord
from sp_model.seq import SeqModel, comparator_match
from sp_model.shadow import ShadowModel, validate

CLK_NS = 2
TRACE_DEPTH = int(os.environ.get("SP_TRACE_DEPTH", defs.TRACE_DEPTH))
MAX_GNT_LAT = int(os.environ.get("SP_MAX_GNT_LAT", defs.MAX_GNT_LAT))
NUM_STAGES = defs.TRIG_STAGES
CNT_MAX = defs.mask(defs.CNT_W)
BUILD_ROOT = Path(os.environ.get("SP_BUILD_ROOT",
                                 str(Path(__file__).resolve().parents[2] / "build")))
BUILD_DIR = BUILD_ROOT / os.environ.get("SP_BUILD", "cfg_seq")

SPEC_SEQ = "sequencer: 'Sequencer state and cycle update' (the per-cycle pseudo-code)"
SPEC_FIRE = "sequencer: 'Fire' (trig_o is a flop of the fire; counter 16 bits saturating, " \
            "cleared by ARM and CLEAR; timestamp of its E cycle)"
SPEC_SHADOW = "shadow: 'Commit' / 'Lock and cancel' / 'Commit status'"
SPEC_NEXT = "shadow: 'cfg_next is the configuration active in the next cycle: the staged " \
            "copy in a landing cycle, else the active copy'"
SPEC_TARGET = "targets: 'a committed configuration applies within 1 cycle of the " \
              "sequencer's next stage-0 cycle'"
SPEC_MIX = "requirements / shadow: 'All fields of the active copy change at that one edge ... " \
           "No trigger is ever evaluated against a mix'"


# ------------------------------------------------------------------------------------------------
# Cover points (sampled by the bench, closed by the last test)
# ------------------------------------------------------------------------------------------------
@CoverPoint("cfg_seq.seq.stage_reached", vname="stage", bins=list(range(NUM_STAGES)))
def cover_stage(stage):
    pass


@CoverPoint("cfg_seq.seq.fire_by", vname="kind",
            bins=["last_stage_S1", "last_stage_S2", "last_stage_S3", "last_stage_S4",
                  "software", "first_armed_cycle"])
def cover_fire(kind):
    pass


@CoverPoint("cfg_seq.seq.timeout_in", vname="stage", bins=list(range(NUM_STAGES)))
def cover_timeout(stage):
    pass


@CoverPoint("cfg_seq.seq.consecutive_restart", vname="stage", bins=list(range(NUM_STAGES)))
def cover_restart(stage):
    pass


@CoverPoint("cfg_seq.shadow.reject_reason", vname="reason", bins=list(range(1, 7)))
def cover_reject(reason):
    pass


@CoverPoint("cfg_seq.shadow.commit_while", vname="where",
            bins=["idle", "stage0_partial", "stage1", "stage2", "stage3", "disarmed"])
def cover_commit_while(where):
    pass


@CoverPoint("cfg_seq.shadow.event", vname="what",
            bins=["cancel", "cancel_in_idle_cycle", "staged_write_pending",
                  "staged_write_in_commit_cycle", "staged_write_in_rejected_commit",
                  "staged_write_in_landing_cycle",
                  "commit_pending", "commit_and_cancel", "commit_and_cancel_pending",
                  "land_at_once", "land_later", "land_in_fire_cycle", "land_in_timeout_cycle",
                  "mix_distinguishing_landing", "clear_with_landing", "reset_with_pending"])
def cover_shadow_event(what):
    pass


# ------------------------------------------------------------------------------------------------
# Random configurations and tap records
# ------------------------------------------------------------------------------------------------
def sparse_mask(rng, width, zero_prob=0.5):
    if rng.random() < zero_prob:
        return 0
    value = 0
    for _ in range(rng.choice([1, 1, 2, 3])):
        value |= 1 << rng.randrange(width)
    return value


def random_stage(rng, wide=False):
    stage = StageCfg()
    stage.ctrl_mask = sparse_mask(rng, defs.NUM_CTRL, 0.4)
    stage.ctrl_value = rng.getrandbits(defs.NUM_CTRL)
    stage.addr_mask = sparse_mask(rng, defs.ADDR_W, 0.5)
    stage.addr_value = rng.getrandbits(defs.ADDR_W)
    stage.data_mask = sparse_mask(rng, defs.DATA_W, 0.7)
    stage.data_value = rng.getrandbits(defs.DATA_W)
    stage.id_mask = sparse_mask(rng, defs.ID_W, 0.6)
    stage.id_value = rng.getrandbits(defs.ID_W)
    stage.rsp_sel = rng.getrandbits(1)
    stage.fault_mask = 0 if rng.random() < 0.7 else rng.randrange(1, 64)
    stage.invert = 1 if rng.random() < 0.12 else 0
    stage.consecutive = 1 if rng.random() < 0.3 else 0
    stage.repeat_count = rng.choice([0, 1, 1, 2, 2, 3, 4, 6] + ([9, 17] if wide else []))
    stage.timeout = 0 if rng.random() < 0.35 else rng.choice([1, 2, 3, 4, 5, 7, 9, 12])
    return stage


def random_config(rng, valid=True):
    cfg = Config.default(MAX_GNT_LAT, TRACE_DEPTH)
    cfg.stages = [random_stage(rng) for _ in range(NUM_STAGES)]
    cfg.stage_count = rng.randint(1, NUM_STAGES)
    cfg.pre_count = rng.randint(0, TRACE_DEPTH)
    cfg.gnt_limit = rng.randint(1, MAX_GNT_LAT)
    cfg.win_lo = rng.getrandbits(defs.ADDR_W)
    cfg.win_hi = rng.getrandbits(defs.ADDR_W)
    cfg.fault_en = rng.getrandbits(defs.NUM_FAULTS)
    cfg.raw_win_only = rng.getrandbits(1)
    cfg.capture_mode = rng.randint(0, 2)
    if not valid:
        breakers = [
            lambda c: setattr(c, "pre_count", rng.randint(TRACE_DEPTH + 1, 0xFFFF)),
            lambda c: setattr(c, "stage_count", 0),
            lambda c: setattr(c, "stage_count", rng.randint(NUM_STAGES + 1, 15)),
            lambda c: setattr(c, "gnt_limit", 0),
            lambda c: setattr(c, "gnt_limit", rng.randint(MAX_GNT_LAT + 1, 0xFFFF)),
            lambda c: setattr(c, "capture_mode", 3),
        ]
        for breaker in rng.sample(breakers, rng.choice([1, 1, 2])):
            breaker(cfg)
    return cfg


def aimed_record(rng, stage):
    """A tap record that satisfies most terms of `stage`, with some noise."""
    rec = TapRecord(req=rng.getrandbits(1), we=rng.getrandbits(1), gnt=rng.getrandbits(1),
                    rvalid=rng.getrandbits(1), addr=rng.getrandbits(defs.ADDR_W),
                    wdata=rng.getrandbits(defs.DATA_W), id=rng.getrandbits(defs.ID_W),
                    rdata=rng.getrandbits(defs.DATA_W), rsp_id=rng.getrandbits(defs.ID_W),
                    ext_trig=rng.getrandbits(1), win_req=rng.getrandbits(1),
                    win_rsp=rng.getrandbits(1), win=rng.getrandbits(1))
    if stage is None:
        return rec
    for bit, name in ((defs.CTRL_REQ, "req"), (defs.CTRL_WE, "we"), (defs.CTRL_GNT, "gnt"),
                      (defs.CTRL_RVALID, "rvalid"), (defs.CTRL_WIN, "win"),
                      (defs.CTRL_TRIG_IN, "ext_trig")):
        if (stage.ctrl_mask >> bit) & 1:
            setattr(rec, name, (stage.ctrl_value >> bit) & 1)
    if (stage.ctrl_mask >> defs.CTRL_HANDSHAKE) & 1:
        if (stage.ctrl_value >> defs.CTRL_HANDSHAKE) & 1:
            rec.req, rec.gnt = 1, 1
        elif rec.req and rec.gnt:
            rec.gnt = 0
    rec.addr = (stage.addr_value & stage.addr_mask) | (rec.addr & ~stage.addr_mask & 0xFFFF)
    dmask = defs.mask(defs.DATA_W)
    if stage.rsp_sel:
        rec.rdata = (stage.data_value & stage.data_mask) | (rec.rdata & ~stage.data_mask & dmask)
        rec.rsp_id = (stage.id_value & stage.id_mask) | (rec.rsp_id & ~stage.id_mask & 7)
    else:
        rec.wdata = (stage.data_value & stage.data_mask) | (rec.wdata & ~stage.data_mask & dmask)
        rec.id = (stage.id_value & stage.id_mask) | (rec.id & ~stage.id_mask & 7)
    if rng.random() < 0.15:
        field, width = rng.choice([("addr", 16), ("wdata", 32), ("rdata", 32), ("id", 3),
                                   ("rsp_id", 3), ("req", 1), ("gnt", 1), ("win", 1),
                                   ("ext_trig", 1)])
        setattr(rec, field, getattr(rec, field) ^ (1 << rng.randrange(width)))
    return rec


def config_writes(base, target):
    """Staged register writes (offset, value) that turn `base` into `target`."""
    writes = []
    for off in mapped_offsets(NUM_STAGES):
        want = cfg_read(target, off)[1]
        if cfg_read(base, off)[1] != want:
            writes.append((off, want))
    return writes


def stage_of(cfg, index, **fields):
    stage = StageCfg()
    for name, value in fields.items():
        setattr(stage, name, value)
    cfg.stages[index] = stage
    return cfg


def base_config(stage_count=1):
    """A valid configuration whose stages match nothing unless the test programs them."""
    cfg = Config.default(MAX_GNT_LAT, TRACE_DEPTH)
    for idx in range(NUM_STAGES):
        # an address compare on every bit: matches address 0xA000 + idx only
        cfg.stages[idx] = StageCfg(addr_mask=0xFFFF, addr_value=0xA000 + idx, repeat_count=1)
    cfg.stage_count = stage_count
    return cfg


def hit(idx, **extra):
    """A tap record that the base configuration's stage idx matches."""
    return TapRecord(addr=0xA000 + idx, **extra)


MISS = TapRecord(addr=0x5555)


# ------------------------------------------------------------------------------------------------
# The bench
# ------------------------------------------------------------------------------------------------
class BenchError(AssertionError):
    pass


class Bench:
    def __init__(self, dut, name, seed_offset=0):
        self.dut = dut
        self.name = name
        self.rng = random.Random((cocotb.RANDOM_SEED or 1) * 1000 + seed_offset)
        self.seq = SeqModel(NUM_STAGES)
        self.shd = ShadowModel(TRACE_DEPTH, NUM_STAGES, MAX_GNT_LAT)
        self.cycle = 0
        self.ts = self.rng.getrandbits(defs.TS_W)
        self.armed = True
        self.prev_fire = False
        self.open_commits = []          # commit-target measurements in flight
        self.latencies = []             # first new cycle minus first idle cycle, per commit
        self.mix_window = []            # (cycle, old) pending alternative checks
        self.distinguishing = 0
        self.landings = 0
        self.fires = 0
        self.first_armed = False
        self.dropped_writes = []        # (cycle, pending_o seen) of every dropped staged write
        self._pack_cache = []

    # -- reset ---------------------------------------------------------------------------
    def drive_idle(self):
        dut = self.dut
        dut.stg_we_i.value = 0
        dut.stg_cfg_i.value = 0
        dut.commit_i.value = 0
        dut.cancel_i.value = 0
        dut.clear_i.value = 0
        dut.tap_i.value = 0
        dut.fault_i.value = 0
        dut.eval_i.value = 0
        dut.sw_trig_i.value = 0
        dut.arm_i.value = 0
        dut.ts_i.value = 0

    async def start(self):
        """Reset low and the clock low first, then the clock: no edge meets random state with
        reset released."""
        self.drive_idle()
        self.dut.rst_ni.value = 0
        self.dut.clk_i.value = 0
        await Timer(3, unit="ns")
        Clock(self.dut.clk_i, CLK_NS, unit="ns").start(start_high=False)
        await self.reset()

    async def reset(self, cycles=2):
        """Assert rst_ni after an edge (asynchronously), check the reset values at once."""
        dut = self.dut
        self.drive_idle()
        if self.shd.pending:
            cover_shadow_event("reset_with_pending")
        dut.rst_ni.value = 0
        await ReadOnly()
        self.seq.reset()
        self.shd.reset()
        self.prev_fire = False
        self.open_commits = []
        self.mix_window = []
        self.check_state("reset asserted (asynchronous)")
        for _ in range(cycles):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.armed = True  # AUTO_ARM leaves reset in PRE
        self.first_armed = True

    # -- checks --------------------------------------------------------------------------
    def fail(self, what, expected, got, spec):
        raise BenchError(f"[{self.name}] cycle {self.cycle}: {what}: expected {expected}, "
                         f"got {got} (spec {spec})")

    def get(self, name):
        value = getattr(self.dut, name).value
        try:
            return int(value)  # via the value string: fast, and fails on X or Z
        except ValueError:
            self.fail(name, "a known value", str(value), "errors: 'Reset in operation'")

    def check(self, name, expected, spec, fmt=str):
        got = self.get(name)
        if got != int(expected):
            self.fail(name, fmt(int(expected)), fmt(got), spec)
        return got

    def check_cfg(self, name, cfg, spec=SPEC_SHADOW):
        got = self.get(name)
        want = self.packed(cfg)
        if got != want:
            diff = got ^ want
            self.fail(name, f"{want:#x}", f"{got:#x} (differing bits {diff:#x})", spec)

    def packed(self, cfg):
        """pack_cfg with a small cache (the model replaces, never mutates, its copies)."""
        for obj, word in self._pack_cache:
            if obj is cfg:
                return word
        word = pack_cfg(cfg)
        self._pack_cache = [(cfg, word)] + self._pack_cache[:3]
        return word

    def check_state(self, when):
        """Flop outputs against the model state at the start of this cycle."""
        seq, shd = self.seq, self.shd
        self.check("seq_stage_o", seq.stage, f"{SPEC_SEQ} [{when}]")
        self.check("trig_count_o", seq.trig_count, f"{SPEC_FIRE} [{when}]")
        self.check("trig_ts_o", seq.trig_ts, f"{SPEC_FIRE} [{when}]", hex)
        self.check("trig_o", self.prev_fire, f"{SPEC_FIRE} [{when}]")
        self.check_cfg("active_o", shd.active)
        self.check_cfg("staged_o", shd.staged)
        self.check("commit_state_o", shd.state, f"{SPEC_SHADOW} [{when}]")
        self.check("reason_o", shd.reason, f"{SPEC_SHADOW} [{when}]")
        self.check("reject_err_o", shd.reject_err, f"{SPEC_SHADOW} [{when}]")
        self.check("pending_o", shd.pending, f"{SPEC_SHADOW} [{when}]")
        self.check("land_count_o", shd.land_count, f"{SPEC_SHADOW} [{when}]")

    # -- one cycle -----------------------------------------------------------------------
    async def step(self, rec=None, fault=0, eval_=None, sw_trig=False, arm=False, disarm=False,
                   clear=False, commit=False, cancel=False, stage_write=None, stage_cfg=None,
                   expect=None):
        """Drive one E cycle, check every output against the model, advance to the next edge.

        `stage_write` is (offset, value) of a staged register write; `stage_cfg` a whole new
        staged copy. `eval_` defaults to the bench's armed state (no eval in ARM/DISARM
        cycles). Returns a dict of what the model says of this cycle (the DUT agreed)."""
        dut = self.dut
        rec = rec if rec is not None else MISS
        if eval_ is None:
            eval_ = self.armed and not arm and not disarm
        new_staged = None
        if stage_write is not None:
            mapped, new_staged = cfg_write(self.shd.staged, *stage_write)
            assert mapped, f"bench error: unmapped staged offset {stage_write[0]:#x}"
        elif stage_cfg is not None:
            new_staged = stage_cfg
        dut.tap_i.value = defs.pack_tap(rec)
        dut.fault_i.value = fault & defs.FAULT_ALL
        dut.eval_i.value = int(bool(eval_))
        dut.sw_trig_i.value = int(bool(sw_trig))
        dut.arm_i.value = int(bool(arm))
        dut.clear_i.value = int(bool(clear))
        dut.commit_i.value = int(bool(commit))
        dut.cancel_i.value = int(bool(cancel))
        dut.ts_i.value = self.ts
        dut.stg_we_i.value = int(new_staged is not None)
        dut.stg_cfg_i.value = self.packed(new_staged) if new_staged is not None else 0
        await ReadOnly()
        # the commit target first: a late or early landing is reported as the target it misses
        self.measure_commits()
        self.check_state("flop outputs")

        # the model, in the order of the top level: sequencer, then shadow; the sequencer
        # evaluates this cycle under the one active configuration and records which
        seq, shd = self.seq, self.shd
        cfg = shd.active
        cfg_id = shd.active_id
        start_state = seq.state()
        was_pending = shd.pending
        was_idle = seq.idle
        if eval_ and not was_idle:
            cover_stage(seq.stage)
        fire, idle_next = seq.step(rec, fault, cfg, eval_, sw_trig, arm, clear, self.ts,
                                   cfg_id=cfg_id)
        event = seq.last_event
        exp_next = shd.next_active(idle_next, commit, cancel)
        accepted_write = None
        if new_staged is not None:
            accepted_write = shd.stage_cfg(new_staged, commit)
            if not accepted_write:
                self.dropped_writes.append((self.cycle, self.get("pending_o")))
                cover_shadow_event("staged_write_pending" if was_pending
                                   else "staged_write_in_commit_cycle")
                if commit and not was_pending and not shd.staged_valid():
                    cover_shadow_event("staged_write_in_rejected_commit")
        committed_copy = shd.staged
        landed, rejected = shd.step(commit, cancel, clear, idle_next)

        # combinational outputs; around a landing the cycle is also evaluated under the
        # other configuration, so that a mismatch says which settings the DUT used
        got_fire = self.get("fire_o")
        got_idle_next = self.get("idle_next_o")
        alt_cfg, alt_name = self.alternative_cfg(landed)
        alt = None
        if alt_cfg is not None:
            alt = self.alternative(alt_cfg, rec, fault, eval_, sw_trig, start_state)
            if alt != (int(fire), int(idle_next)):
                self.distinguishing += 1
                cover_shadow_event("mix_distinguishing_landing")
        if got_fire != int(fire) or got_idle_next != int(idle_next):
            self.fail_seq(rec, fault, cfg, cfg_id, eval_, sw_trig, start_state, fire,
                          idle_next, got_fire, got_idle_next, alt, alt_name)
        self.check("landed_o", landed, SPEC_SHADOW)
        self.check("rejected_o", rejected, SPEC_SHADOW)
        self.check_cfg("next_o", exp_next, SPEC_NEXT)

        # cover data
        if eval_ and seq.stage > 0:
            cover_stage(seq.stage)
        if fire:
            self.fires += 1
            if event == "fire_sw":
                cover_fire("software")
            else:
                cover_fire(f"last_stage_S{cfg.stage_count}")
            if self.first_armed:
                cover_fire("first_armed_cycle")
        if event == "timeout":
            cover_timeout(start_state[0])
        if seq.last_restart:
            cover_restart(start_state[0])
        if rejected:
            cover_reject(shd.reason)
        if commit and cancel:
            cover_shadow_event("commit_and_cancel_pending" if was_pending
                               else "commit_and_cancel")
        if commit and was_pending:
            cover_shadow_event("commit_pending")
        accepted_commit = commit and not was_pending and not rejected
        if accepted_commit:
            if not eval_:
                cover_commit_while("disarmed")
            elif was_idle:
                cover_commit_while("idle")
            elif start_state[0] == 0:
                cover_commit_while("stage0_partial")
            else:
                cover_commit_while(f"stage{start_state[0]}")
        if cancel and was_pending:
            cover_shadow_event("cancel")
            if idle_next:
                cover_shadow_event("cancel_in_idle_cycle")
        if landed:
            self.landings += 1
            cover_shadow_event("land_at_once" if commit else "land_later")
            if fire:
                cover_shadow_event("land_in_fire_cycle")
            if event == "timeout":
                cover_shadow_event("land_in_timeout_cycle")
            if clear:
                cover_shadow_event("clear_with_landing")
            if new_staged is not None:
                cover_shadow_event("staged_write_in_landing_cycle")

        # commit target: a new measurement per accepted commit, dropped by a cancel
        if accepted_commit:
            self.open_commits.append({"cycle": self.cycle, "cfg": committed_copy,
                                      "id": cfg_id + 1, "idle": None})
        if cancel and was_pending:
            self.open_commits = []
        if expect is not None:
            for key, want in expect.items():
                got = {"fire": got_fire, "idle_next": got_idle_next, "landed": landed,
                       "rejected": rejected, "write_accepted": accepted_write}[key]
                if int(bool(got)) != int(want):
                    self.fail(f"directed expectation '{key}' (model state before the cycle "
                              f"s,c,t={start_state}, after {seq.state()}, event {event})",
                              want, got, "the test's own reading of the spec")

        # advance
        self.prev_fire = fire
        if arm:
            self.armed = True
            self.first_armed = True
        elif disarm:
            self.armed = False
        elif eval_:
            self.first_armed = False
        await RisingEdge(dut.clk_i)
        self.cycle += 1
        self.ts = (self.ts + 1) & defs.TS_MASK
        return {"fire": fire, "idle_next": idle_next, "landed": landed, "rejected": rejected,
                "event": event, "cfg_id": cfg_id}

    def fail_seq(self, rec, fault, cfg, cfg_id, eval_, sw_trig, state, fire, idle_next,
                 got_fire, got_idle_next, alt, alt_name):
        stg = cfg.stages[state[0]]
        match = comparator_match(stg, rec, fault)
        spec = SPEC_SEQ
        note = ""
        if alt is not None:
            spec = SPEC_MIX
            if alt == (got_fire, got_idle_next):
                note = f"; the DUT matches the model under the {alt_name} configuration"
            else:
                note = ("; the DUT matches neither the old nor the new configuration "
                        "(mixed settings?)")
        self.fail("fire_o/idle_next_o",
                  f"fire={int(fire)} idle_next={int(idle_next)} under configuration #{cfg_id}",
                  f"fire={got_fire} idle_next={got_idle_next} [model state s,c,t={state}, "
                  f"eval={int(bool(eval_))} sw_trig={int(bool(sw_trig))} match={int(match)} "
                  f"S={cfg.stage_count} R={stg.repeat_count} T={stg.timeout} "
                  f"consecutive={stg.consecutive} rec={rec} fault={fault:#x}]{note}", spec)

    # -- commit target -------------------------------------------------------------------
    def measure_commits(self):
        """At the start of cycle X, for every accepted commit (command cycle C < X) not yet
        applied: the reference is the sequencer's first idle (stage-0, no partial count)
        cycle after C, from the model, with the DUT's stage checked to be 0 there; the
        measured point is the first cycle whose DUT flops show the commit applied (commit
        state LANDED, active copy equal to the committed copy). That cycle must be at or
        after the reference and at most one cycle later."""
        if not self.open_commits:
            return
        still_open = []
        for item in self.open_commits:
            cycle = self.cycle
            if item["idle"] is None and self.seq.idle:
                item["idle"] = cycle
                self.check("seq_stage_o", 0, f"{SPEC_TARGET} [reference stage-0 cycle]")
            applied = self.get("commit_state_o") == defs.COMMIT_LANDED
            idle = item["idle"]
            where = f"commit target (commit in cycle {item['cycle']})"
            if applied:
                self.check_cfg("active_o", item["cfg"], SPEC_TARGET)
                if idle is None:
                    self.fail(where, "no new settings before the sequencer is idle",
                              f"applied in cycle {cycle} with the sequencer still busy",
                              SPEC_TARGET)
                delta = cycle - idle
                self.latencies.append(delta)
                if delta > 1:
                    self.fail(where, f"applied by cycle {idle + 1} (stage-0 cycle {idle})",
                              f"applied in cycle {cycle}", SPEC_TARGET)
            elif idle is not None and cycle > idle + 1:
                self.fail(where, f"applied by cycle {idle + 1} (stage-0 cycle {idle})",
                          f"not applied in cycle {cycle}", SPEC_TARGET)
            else:
                still_open.append(item)
        self.open_commits = still_open

    # -- old/new configuration around landings -------------------------------------------
    def alternative_cfg(self, landed):
        """The other configuration of this cycle: the new one in a landing cycle, the old one
        in the two cycles after a landing; else None."""
        if landed:
            old, new = self.seq.last_cfg, self.shd.active
            self.mix_window = [(self.cycle + 1, old), (self.cycle + 2, old)]
            return new, "new (landing one cycle early)"
        for cycle, old in self.mix_window:
            if cycle == self.cycle:
                return old, "old (landing late, or old settings kept)"
        return None, None

    def alternative(self, other_cfg, rec, fault, eval_, sw_trig, state):
        probe = SeqModel(NUM_STAGES)
        probe.set_state(state)
        fire, nxt, _ = probe.next_state(rec, fault, other_cfg, eval_, sw_trig)
        return int(fire), int(nxt == (0, 0, 0))

    # -- helpers for directed tests ------------------------------------------------------
    async def run(self, cycles, **kwargs):
        results = []
        for _ in range(cycles):
            results.append(await self.step(**kwargs))
        return results

    async def write_staged(self, cfg):
        """Stage `cfg` by register writes (nothing pending: every write is accepted)."""
        for off, value in config_writes(self.shd.staged, cfg):
            await self.step(stage_write=(off, value), expect={"write_accepted": 1})
        assert self.shd.staged == cfg, "bench error: staged copy not as written"

    async def load(self, cfg):
        """Stage `cfg` by register writes and commit it; wait until it lands."""
        await self.write_staged(cfg)
        await self.step(commit=True)
        for _ in range(200):
            if not self.shd.pending:
                break
            await self.step()
        assert self.shd.active == cfg, "bench error: configuration did not land"

    async def rearm(self):
        """DISARM then ARM: the sequencer returns to idle and the trigger counter clears."""
        await self.step(disarm=True)
        await self.step(arm=True)

    async def fast(self, cycles, rec, fault=0, eval_=True):
        """`cycles` E cycles of constant input without per-cycle checks (long counts); the
        state and counters are checked at the next step."""
        assert not self.shd.pending, "bench error: fast() skips the commit measurement"
        if self.open_commits:
            # a landing of the last step is measured in a checked cycle first
            await self.step(rec=rec, fault=fault, eval_=eval_)
            cycles -= 1
        dut = self.dut
        dut.tap_i.value = defs.pack_tap(rec)
        dut.fault_i.value = fault
        dut.eval_i.value = int(eval_)
        for name in ("sw_trig_i", "arm_i", "clear_i", "commit_i", "cancel_i", "stg_we_i"):
            getattr(dut, name).value = 0
        dut.ts_i.value = self.ts
        for _ in range(cycles):
            fire, idle_next = self.seq.step(rec, fault, self.shd.active, eval_, ts=self.ts,
                                            cfg_id=self.shd.active_id)
            self.shd.step(idle_next=idle_next)
            self.prev_fire = fire
            self.fires += int(fire)
        await ClockCycles(dut.clk_i, cycles)
        self.cycle += cycles
        self.first_armed = False

    async def fast_commits(self, cycles):
        """`cycles` disarmed cycles with COMMIT held and a valid staged copy, without
        per-cycle checks: each commit lands at once (long counts); checked at the next step."""
        assert not self.armed and not self.shd.pending and not self.open_commits, \
            "bench error: fast_commits() needs a disarmed, settled bench"
        dut = self.dut
        dut.tap_i.value = defs.pack_tap(MISS)
        dut.fault_i.value = 0
        dut.eval_i.value = 0
        for name in ("sw_trig_i", "arm_i", "clear_i", "cancel_i", "stg_we_i"):
            getattr(dut, name).value = 0
        dut.commit_i.value = 1
        dut.ts_i.value = self.ts
        for _ in range(cycles):
            _, idle_next = self.seq.step(MISS, 0, self.shd.active, False, ts=self.ts,
                                         cfg_id=self.shd.active_id)
            landed, _ = self.shd.step(commit=True, idle_next=idle_next)
            self.landings += int(landed)
        await ClockCycles(dut.clk_i, cycles)
        self.cycle += cycles

    def report(self):
        self.dut._log.info(
            f"[{self.name}] cycles={self.cycle} fires={self.fires} landings={self.landings} "
            f"commit latencies (first new cycle - stage-0 cycle) {sorted(set(self.latencies))} "
            f"over {len(self.latencies)} commits; distinguishing landing cycles "
            f"{self.distinguishing}")


async def run_with_watchdog(body, cycles):
    """A test that does not finish in its cycle budget fails."""
    await with_timeout(body, cycles * CLK_NS, "ns")


def bench_test(budget, name=None, expect_fail=False):
    """Decorator: a cocotb test with a fresh bench, a reset and a cycle watchdog."""
    def wrap(func):
        test_name = name or func.__name__

        async def test(dut):
            bench = Bench(dut, test_name, seed_offset=zlib.crc32(test_name.encode()) & 0xFFFF)

            async def body():
                await bench.start()
                await func(bench)
                bench.report()
            await run_with_watchdog(body(), budget)
        test.__name__ = test_name
        test.__qualname__ = test_name
        test.__doc__ = func.__doc__
        return cocotb.test(expect_fail=expect_fail)(test)
    return wrap


# ------------------------------------------------------------------------------------------------
# Directed tests: reset and commit timing
# ------------------------------------------------------------------------------------------------
@bench_test(budget=400)
async def reset_values_and_default_trigger(bench):
    """Reset copies and status; the reset configuration fires on any fault."""
    await bench.run(3)
    for bit in range(defs.NUM_FAULTS):
        await bench.step(fault=1 << bit, expect={"fire": 1})
        await bench.step(expect={"fire": 0})
    await bench.step(fault=defs.FAULT_ALL, expect={"fire": 1})
    assert bench.seq.trig_count == defs.NUM_FAULTS + 1


@bench_test(budget=1500)
async def commit_while_idle(bench):
    """A commit while idle lands in its command cycle: the next cycle is under the new
    settings. A commit in an idle cycle that starts a partial count waits for idle."""
    new = base_config(2)
    await bench.write_staged(new)
    await bench.step(commit=True, expect={"landed": 1})
    await bench.step(rec=hit(0), expect={"fire": 0})
    await bench.step(rec=hit(1), expect={"fire": 1})
    # idle at the start of the command cycle, but its match starts a partial count
    cfg = base_config(1)
    cfg.stages[0].repeat_count = 3
    cfg.stages[0].timeout = 6
    await bench.load(cfg)
    await bench.write_staged(base_config(2))
    await bench.step(commit=True, rec=hit(0), expect={"landed": 0, "idle_next": 0})
    await bench.run(5, rec=MISS, expect={"landed": 0, "idle_next": 0})
    await bench.step(rec=MISS, expect={"landed": 1, "idle_next": 1})  # stage-0 timeout
    await bench.step(rec=hit(0), expect={"fire": 0})
    await bench.step(rec=hit(1), expect={"fire": 1})
    assert bench.latencies and set(bench.latencies) == {0}, bench.latencies


@bench_test(budget=1500)
async def commit_while_disarmed(bench):
    """A disarmed sequencer is idle: a commit lands in its command cycle, even with the
    comparator matching, and nothing fires while disarmed."""
    cfg = base_config(1)
    cfg.stages[0].repeat_count = 3
    await bench.load(cfg)
    await bench.step(rec=hit(0))
    await bench.step(rec=hit(0), expect={"idle_next": 0})
    await bench.write_staged(base_config(1))
    await bench.step(commit=True, expect={"landed": 0})
    await bench.step(rec=MISS, expect={"landed": 0})
    # DISARM: not evaluated, idle next, the pending commit lands there
    await bench.step(disarm=True, rec=hit(0), expect={"landed": 1, "fire": 0})
    # while disarmed: a commit lands at once and no record fires
    new = base_config(1)
    new.stages[0].addr_value = 0xB000
    await bench.write_staged(new)
    await bench.step(commit=True, rec=TapRecord(addr=0xB000), expect={"landed": 1, "fire": 0})
    await bench.run(3, rec=TapRecord(addr=0xB000), expect={"fire": 0})
    await bench.step(arm=True, rec=TapRecord(addr=0xB000), expect={"fire": 0})
    await bench.step(rec=TapRecord(addr=0xB000), expect={"fire": 1})


@bench_test(budget=1500)
async def commit_while_stage0_partial(bench):
    """A partial count in stage 0 is not idle: the commit waits for a consecutive restart."""
    cfg = base_config(1)
    cfg.stages[0].repeat_count = 4
    cfg.stages[0].consecutive = 1
    await bench.load(cfg)
    await bench.write_staged(base_config(2))
    await bench.step(rec=hit(0))
    await bench.step(rec=hit(0))
    await bench.step(commit=True, rec=hit(0), expect={"landed": 0, "idle_next": 0})
    assert bench.seq.state() == (0, 3, 2)
    await bench.step(rec=MISS, expect={"landed": 1, "idle_next": 1, "fire": 0})
    await bench.step(rec=hit(0))
    await bench.step(rec=hit(1), expect={"fire": 1})


async def enter_stage2(bench, stage2_repeat=3, stage2_timeout=0):
    cfg = base_config(3)
    cfg.stages[2].repeat_count = stage2_repeat
    cfg.stages[2].timeout = stage2_timeout
    await bench.load(cfg)
    await bench.step(rec=hit(0))
    await bench.step(rec=hit(1))
    first_cycle = bench.cycle
    assert bench.seq.stage == 2
    # the configuration to land: stage 0 matches only 0xB000
    new = base_config(1)
    new.stages[0].addr_value = 0xB000
    for off, value in config_writes(bench.shd.staged, new):
        await bench.step(stage_write=(off, value))
    return new, first_cycle


@bench_test(budget=2000)
async def commit_in_stage2_lands_at_fire(bench):
    """Commit while stage 2 is matched: pending until the fire; lands in the fire cycle."""
    await enter_stage2(bench, stage2_repeat=3)
    await bench.step(rec=hit(2), expect={"idle_next": 0})
    await bench.step(commit=True, expect={"landed": 0, "idle_next": 0})
    assert bench.shd.pending
    await bench.run(6, rec=MISS, expect={"landed": 0, "idle_next": 0})
    await bench.step(rec=hit(2), expect={"landed": 0})
    # the fire of the old configuration and the landing share the cycle
    await bench.step(rec=hit(2), expect={"fire": 1, "idle_next": 1, "landed": 1})
    await bench.step(rec=hit(2), expect={"fire": 0})
    assert bench.latencies and set(bench.latencies) == {0}, bench.latencies
    await bench.step(rec=TapRecord(addr=0xB000), expect={"fire": 1})


@bench_test(budget=2000)
async def commit_in_stage2_lands_at_timeout(bench):
    """Commit while stage 2 is matched: lands at the end of the stage's timeout cycle."""
    _, first_cycle = await enter_stage2(bench, stage2_repeat=5, stage2_timeout=40)
    await bench.step(rec=hit(2))
    await bench.step(commit=True)
    # stage 2 entered at the end of x = first_cycle - 1 spends x+1 .. x+40
    timeout_cycle = first_cycle + 39
    while bench.cycle < timeout_cycle:
        await bench.step(rec=hit(2) if bench.cycle % 17 == 0 else MISS,
                         expect={"landed": 0, "idle_next": 0})
    last = await bench.step(rec=hit(2), expect={"landed": 1, "idle_next": 1, "fire": 0})
    assert last["event"] == "timeout"
    await bench.step(rec=TapRecord(addr=0xB000), expect={"fire": 1})
    assert bench.latencies and set(bench.latencies) == {0}, bench.latencies


@bench_test(budget=2000)
async def landing_cycle_old_configuration_fires(bench):
    """Commit in the cycle the old configuration fires from idle: fire under the old
    settings, land at its end; the new settings from the next cycle."""
    await bench.load(base_config(1))
    new = base_config(1)
    new.stages[0].addr_value = 0xB000
    await bench.write_staged(new)
    res = await bench.step(commit=True, rec=hit(0), expect={"fire": 1, "landed": 1})
    old_id = res["cfg_id"]
    res = await bench.step(rec=hit(0), expect={"fire": 0})
    assert res["cfg_id"] == old_id + 1
    await bench.step(rec=TapRecord(addr=0xB000), expect={"fire": 1})
    # and from a later stage: the old last stage fires while a commit is pending
    await bench.load(base_config(2))
    await bench.step(rec=hit(0))
    await bench.write_staged(new)
    await bench.step(commit=True, rec=MISS, expect={"landed": 0})
    # with a CLEAR in the landing cycle: the fire and the landing count after the clear
    await bench.step(rec=hit(1), clear=True, expect={"fire": 1, "landed": 1})
    assert bench.seq.trig_count == 1 and bench.shd.land_count == 1
    await bench.step(rec=hit(1), expect={"fire": 0})
    await bench.step(rec=TapRecord(addr=0xB000), expect={"fire": 1})


@bench_test(budget=3000)
async def landing_flags_not_mixed(bench):
    """The first cycle after a landing uses the new repeat, stage count and timeout, also in
    the flags computed a cycle early."""
    old = base_config(1)
    await bench.load(old)
    pairs = [(1, 2), (2, 1), (1, 3), (3, 1), (0, 2)]
    for old_rep, new_rep in pairs:
        first = base_config(1)
        first.stages[0].repeat_count = old_rep
        first.stages[0].consecutive = 1
        await bench.load(first)
        new = base_config(1)
        new.stages[0].repeat_count = new_rep
        new.stages[0].consecutive = 1
        await bench.write_staged(new)
        await bench.step(commit=True, rec=MISS, expect={"landed": 1})
        await bench.step(rec=hit(0), expect={"fire": int(max(new_rep, 1) == 1)})
        await bench.run(4, rec=MISS)
    # stage count: old S=1, new S=2 (stage 0 leaves into stage 1 instead of firing)
    await bench.load(base_config(1))
    await bench.write_staged(base_config(2))
    await bench.step(commit=True, expect={"landed": 1})
    await bench.step(rec=hit(0), expect={"fire": 0})
    await bench.step(rec=hit(1), expect={"fire": 1})
    # and the other way: old S=2, new S=1, the landing cycle matches stage 0
    await bench.write_staged(base_config(1))
    await bench.step(commit=True, rec=hit(0), expect={"landed": 0, "fire": 0})
    await bench.step(rec=hit(1), expect={"landed": 1, "fire": 1})
    await bench.step(rec=hit(0), expect={"fire": 1})
    # timeout: old stage-0 timeout 1, new 3, partial count started on the first new cycle
    first = base_config(1)
    first.stages[0].repeat_count = 4
    first.stages[0].timeout = 1
    await bench.load(first)
    new = first.copy()
    new.stages[0].timeout = 3
    await bench.write_staged(new)
    await bench.step(commit=True, expect={"landed": 1})
    await bench.step(rec=hit(0), expect={"idle_next": 0})
    await bench.step(rec=MISS, expect={"idle_next": 0})
    await bench.step(rec=MISS, expect={"idle_next": 0})
    await bench.step(rec=MISS, expect={"idle_next": 1})
    # and the other way round: old 3, new 1
    new2 = first.copy()
    new2.stages[0].timeout = 1
    new2.stages[0].addr_mask = 0xFFFF
    await bench.write_staged(new2)
    await bench.step(commit=True, expect={"landed": 1})
    await bench.step(rec=hit(0), expect={"idle_next": 0})
    await bench.step(rec=MISS, expect={"idle_next": 1})


# ------------------------------------------------------------------------------------------------
# Directed tests: rejections, lock, cancel
# ------------------------------------------------------------------------------------------------
REJECT_CASES = {
    "pre_above_depth": ([("pre_count", lambda: TRACE_DEPTH + 1)], defs.REASON_PRE_ABOVE_DEPTH),
    "stages_zero": ([("stage_count", lambda: 0)], defs.REASON_STAGES_ZERO),
    "stages_above_max": ([("stage_count", lambda: NUM_STAGES + 1)],
                         defs.REASON_STAGES_ABOVE_MAX),
    "gnt_limit_zero": ([("gnt_limit", lambda: 0)], defs.REASON_GNT_LIMIT_ZERO),
    "gnt_limit_above_max": ([("gnt_limit", lambda: MAX_GNT_LAT + 1)],
                            defs.REASON_GNT_LIMIT_ABOVE_MAX),
    "capture_mode_bad": ([("capture_mode", lambda: 3)], defs.REASON_CAPTURE_MODE_BAD),
}


def make_reject_test(label, changes, reason):
    async def body(bench):
        """One rejection reason: rejected in the command cycle, also while the sequencer is
        busy; the active copy unchanged and working; the staged copy kept as written;
        reject error sticky; reason held until the next COMMIT."""
        good = base_config(2)
        await bench.load(good)
        bad = good.copy()
        for name, value in changes:
            setattr(bad, name, value())
        assert validate(bad, TRACE_DEPTH, NUM_STAGES, MAX_GNT_LAT) == reason
        await bench.write_staged(bad)
        await bench.step(rec=hit(0))  # stage 1: a rejection does not wait for the idle point
        await bench.step(commit=True, rec=MISS, expect={"rejected": 1, "landed": 0})
        assert bench.shd.reason == reason and bench.shd.state == defs.COMMIT_REJECTED
        assert bench.shd.active == good and bench.shd.staged == bad
        assert bench.shd.reject_err
        await bench.run(3, rec=MISS, expect={"landed": 0})
        await bench.step(rec=hit(1), expect={"fire": 1})  # the old settings still work
        await bench.step(rec=hit(0), expect={"fire": 0})
        # again while idle
        await bench.step(rec=hit(1), expect={"fire": 1})
        await bench.step(commit=True, expect={"rejected": 1, "landed": 0})
        assert bench.shd.staged == bad and bench.shd.active == good
        # the staged copy is still writable; fix it and commit
        await bench.write_staged(good)
        assert bench.shd.reason == reason and bench.shd.reject_err
        await bench.step(commit=True, expect={"landed": 1, "rejected": 0})
        assert bench.shd.reason == defs.REASON_NONE and bench.shd.reject_err
        await bench.step(clear=True)
        assert not bench.shd.reject_err
        await bench.run(2)
    body.__doc__ = f"Rejection {label}: " + body.__doc__
    return bench_test(budget=2000, name=f"reject_{label}")(body)


for _label, (_changes, _reason) in REJECT_CASES.items():
    globals()[f"reject_{_label}"] = make_reject_test(_label, _changes, _reason)


BOUNDARY_REJECTS = [
    ("pre_count", lambda: 0xFFFF, defs.REASON_PRE_ABOVE_DEPTH),
    ("stage_count", lambda: 15, defs.REASON_STAGES_ABOVE_MAX),
    ("gnt_limit", lambda: 0xFFFF, defs.REASON_GNT_LIMIT_ABOVE_MAX),
]


async def stage_field(bench, name, value):
    cfg = bench.shd.staged.copy()
    setattr(cfg, name, value)
    await bench.write_staged(cfg)


@bench_test(budget=4000)
async def rejections(bench):
    """Reason boundaries and the lowest-code rule; active unchanged, staged kept, reject
    error sticky until CLEAR (also with a rejection in the CLEAR cycle)."""
    good = base_config(2)
    await bench.load(good)
    for name, value, reason in BOUNDARY_REJECTS:
        await stage_field(bench, name, value())
        await bench.step(commit=True, rec=MISS, expect={"rejected": 1, "landed": 0})
        assert bench.shd.reason == reason and bench.shd.active == good
        await bench.run(2, rec=MISS)
        await stage_field(bench, name, getattr(good, name))
    # boundaries that are valid
    for name, value in (("pre_count", TRACE_DEPTH), ("pre_count", 0),
                        ("stage_count", NUM_STAGES), ("stage_count", 1),
                        ("gnt_limit", MAX_GNT_LAT), ("gnt_limit", 1), ("capture_mode", 2)):
        await stage_field(bench, name, value)
        await bench.step(commit=True, expect={"rejected": 0, "landed": 1})
        assert bench.shd.reason == defs.REASON_NONE
    # several failures: the lowest code is reported
    cfg = bench.shd.staged.copy()
    cfg.gnt_limit = 0
    cfg.capture_mode = 3
    cfg.stage_count = 0
    await bench.write_staged(cfg)
    await bench.step(commit=True, expect={"rejected": 1})
    assert bench.shd.reason == defs.REASON_STAGES_ZERO
    cfg.pre_count = TRACE_DEPTH + 7
    await bench.write_staged(cfg)
    await bench.step(commit=True, expect={"rejected": 1})
    assert bench.shd.reason == defs.REASON_PRE_ABOVE_DEPTH
    # CLEAR clears the reject error, not the state or the reason
    await bench.step(clear=True)
    assert bench.shd.state == defs.COMMIT_REJECTED and not bench.shd.reject_err
    await bench.run(2)
    # a rejection in the CLEAR cycle sets it again
    await bench.step(clear=True, commit=True, expect={"rejected": 1})
    assert bench.shd.reject_err
    # a valid commit after a rejection
    await stage_field(bench, "pre_count", 3)
    await stage_field(bench, "gnt_limit", 5)
    await stage_field(bench, "capture_mode", 1)
    await stage_field(bench, "stage_count", 3)
    await bench.step(commit=True, expect={"landed": 1})
    await bench.run(2)


@bench_test(budget=2000)
async def staged_writes_while_pending(bench):
    """Staged writes while a commit is pending are dropped, each in a cycle whose commit
    status shows pending (what the slave logs them by); the copy that lands is the one
    validated; after the landing the staged copy is writable again."""
    await bench.load(base_config(2))
    await bench.step(rec=hit(0))                        # stage 1: not idle
    await bench.step(stage_write=(defs.CFG_PRE_COUNT, 11))
    await bench.step(commit=True, expect={"landed": 0})
    staged = bench.shd.staged.copy()
    bench.dropped_writes = []
    writes = [(defs.CFG_PRE_COUNT, 12), (0x11, 5), (0x14, 0x1234), (defs.CFG_CTRL, 0),
              (defs.CFG_GNT_LIMIT, 0), (0x32, 7)]
    for off, value in writes:
        await bench.step(stage_write=(off, value), expect={"write_accepted": 0, "landed": 0})
    assert bench.shd.staged == staged
    assert [seen for _, seen in bench.dropped_writes] == [1] * len(writes), \
        "a dropped staged write must fall in a cycle with the commit status pending"
    # a staged write in the landing cycle is dropped too (the lock holds to the edge)
    await bench.step(stage_write=(defs.CFG_PRE_COUNT, 99), rec=hit(1),
                     expect={"fire": 1, "landed": 1, "write_accepted": 0})
    assert bench.shd.active == staged and bench.shd.staged == staged
    # unlocked and kept
    await bench.step(stage_write=(defs.CFG_PRE_COUNT, 13), expect={"write_accepted": 1})
    assert bench.shd.staged.pre_count == 13
    await bench.step(commit=True, expect={"landed": 1})
    await bench.run(2)


@bench_test(budget=2000)
async def staged_write_in_commit_cycle(bench):
    """A valid commit is pending from its command cycle on: a staged write in that cycle is
    dropped, whether the commit lands at once or waits; the validated copy lands."""
    await bench.load(base_config(2))
    await bench.write_staged(base_config(1))
    validated = bench.shd.staged.copy()
    # lands at once: the write in the command cycle is dropped
    await bench.step(commit=True, stage_write=(defs.CFG_PRE_COUNT, 21),
                     expect={"landed": 1, "write_accepted": 0})
    await bench.step()
    assert bench.shd.active == validated and bench.shd.staged == validated
    # waits: the write in the command cycle is dropped and the validated copy lands later;
    # a write that would make the copy invalid cannot slip in
    await bench.load(base_config(2))
    await bench.write_staged(validated)
    await bench.step(rec=hit(0))
    await bench.step(commit=True, stage_write=(defs.CFG_CTRL, 0),
                     expect={"landed": 0, "write_accepted": 0})
    await bench.run(3, rec=MISS)
    await bench.step(rec=hit(1), expect={"fire": 1, "landed": 1})
    await bench.step()
    assert bench.shd.active == validated and bench.shd.staged == validated
    await bench.step(rec=hit(0), expect={"fire": 1})


@bench_test(budget=2000)
async def staged_write_in_rejected_commit_cycle(bench):
    """A staged write in the cycle of a COMMIT that is rejected is dropped too: the lock
    starts with the COMMIT cycle whatever its outcome. A write that would repair the copy
    does not slip in, so the next COMMIT is rejected again; the cycle after is unlocked."""
    good = base_config(2)
    await bench.load(good)
    bad = good.copy()
    bad.pre_count = TRACE_DEPTH + 1
    await bench.write_staged(bad)
    for busy in (False, True):
        if busy:
            await bench.step(rec=hit(0))             # stage 1: the sequencer is not idle
        # the repairing write in the rejected COMMIT's cycle is dropped
        await bench.step(commit=True, stage_write=(defs.CFG_PRE_COUNT, 5), rec=MISS,
                         expect={"rejected": 1, "landed": 0, "write_accepted": 0})
        assert bench.shd.reason == defs.REASON_PRE_ABOVE_DEPTH
        assert bench.shd.staged == bad and bench.shd.active == good
        # the copy is still the rejected one
        await bench.step(commit=True, rec=MISS, expect={"rejected": 1, "landed": 0})
        assert bench.shd.staged == bad and bench.shd.active == good
        await bench.step(rec=hit(1), expect={"fire": 1 if busy else 0})
    # a write with another rejection reason, in the cycle of a rejection, is dropped as well
    await bench.step(commit=True, stage_write=(defs.CFG_GNT_LIMIT, 0),
                     expect={"rejected": 1, "write_accepted": 0})
    assert bench.shd.staged == bad and bench.shd.reason == defs.REASON_PRE_ABOVE_DEPTH
    # no commit is pending after a rejection: the next cycle's write is accepted and lands
    await bench.step(stage_write=(defs.CFG_PRE_COUNT, 5), expect={"write_accepted": 1})
    await bench.step(commit=True, expect={"landed": 1, "rejected": 0})
    assert bench.shd.active.pre_count == 5 and bench.shd.reason == defs.REASON_NONE
    await bench.step(rec=hit(0))
    await bench.step(rec=hit(1), expect={"fire": 1})


@bench_test(budget=2000)
async def cancel(bench):
    """CANCEL drops a pending commit (also in a cycle whose idle_next is high: no landing);
    CANCEL without a pending commit changes nothing; the staged copy unlocks."""
    await bench.load(base_config(2))
    await bench.step(cancel=True)                       # nothing pending: no change
    assert bench.shd.state == defs.COMMIT_LANDED
    await bench.step(rec=hit(0))
    await bench.write_staged(base_config(1))
    await bench.step(commit=True, expect={"landed": 0})
    await bench.step(cancel=True, expect={"landed": 0})
    assert bench.shd.state == defs.COMMIT_CANCELLED and not bench.shd.pending
    await bench.step(rec=hit(1), expect={"fire": 1, "landed": 0})
    await bench.run(2, expect={"landed": 0})
    await bench.step(cancel=True)                       # again: nothing pending
    assert bench.shd.state == defs.COMMIT_CANCELLED
    # pending again; the cancel falls in the cycle that returns to idle
    await bench.step(rec=hit(0))
    await bench.step(commit=True)
    await bench.step(cancel=True, rec=hit(1), expect={"fire": 1, "idle_next": 1, "landed": 0})
    await bench.run(2, expect={"landed": 0})
    assert bench.shd.active == base_config(2)
    # unlocked: a write is accepted
    await bench.step(stage_write=(defs.CFG_PRE_COUNT, 5), expect={"write_accepted": 1})
    await bench.step(commit=True, expect={"landed": 1})


@bench_test(budget=2000)
async def commit_and_cancel_same_cycle(bench):
    """Commands act on the state at the start of the cycle: without a pending commit the
    CANCEL is a no-op and the COMMIT acts (lands at once, waits, or is rejected); with one,
    the COMMIT is a no-op and the CANCEL drops it, also in a cycle whose idle_next is high."""
    await bench.load(base_config(2))
    # nothing pending, idle: the COMMIT lands at once
    await bench.write_staged(base_config(1))
    await bench.step(commit=True, cancel=True, expect={"landed": 1})
    assert bench.shd.state == defs.COMMIT_LANDED and bench.shd.active == base_config(1)
    # nothing pending, busy sequencer: the COMMIT waits
    await bench.load(base_config(2))
    await bench.write_staged(base_config(3))
    await bench.step(rec=hit(0))
    await bench.step(commit=True, cancel=True, rec=MISS, expect={"landed": 0})
    assert bench.shd.pending
    # pending: COMMIT+CANCEL cancels, also in the cycle that fires (idle_next high)
    await bench.step(commit=True, cancel=True, rec=hit(1),
                     expect={"fire": 1, "idle_next": 1, "landed": 0})
    assert bench.shd.state == defs.COMMIT_CANCELLED
    await bench.run(2, expect={"landed": 0})
    assert bench.shd.active == base_config(2)
    # pending: COMMIT+CANCEL in a cycle without evaluation (idle_next high)
    await bench.step(rec=hit(0))
    await bench.step(commit=True, rec=MISS, expect={"landed": 0})
    assert bench.shd.pending
    await bench.step(commit=True, cancel=True, rec=MISS, eval_=False,
                     expect={"idle_next": 1, "landed": 0})
    assert bench.shd.state == defs.COMMIT_CANCELLED
    await bench.run(2, expect={"landed": 0})
    # nothing pending, invalid staged copy: rejected, CANCEL a no-op
    await stage_field(bench, "stage_count", 0)
    await bench.step(commit=True, cancel=True, expect={"rejected": 1, "landed": 0})
    assert bench.shd.state == defs.COMMIT_REJECTED
    await bench.run(2)


@bench_test(budget=2000)
async def commit_while_pending(bench):
    """A COMMIT while pending changes nothing: not a second landing, not a new validation,
    and not in the landing cycle either."""
    await bench.load(base_config(3))
    await bench.step(rec=hit(0))
    await bench.write_staged(base_config(1))
    await bench.step(commit=True, expect={"landed": 0})
    count = bench.shd.land_count
    await bench.run(3, commit=True, rec=MISS, expect={"landed": 0, "rejected": 0})
    assert bench.shd.state == defs.COMMIT_PENDING
    await bench.step(rec=hit(1))
    # COMMIT in the landing cycle of the pending commit: one landing
    await bench.step(commit=True, rec=hit(2), expect={"fire": 1, "landed": 1})
    assert bench.shd.land_count == count + 1
    await bench.step(rec=hit(0), expect={"fire": 1})


# ------------------------------------------------------------------------------------------------
# Directed tests: the sequencer
# ------------------------------------------------------------------------------------------------
@bench_test(budget=2000)
async def first_cycle_after_arm(bench):
    """The ARM cycle is not evaluated; the first cycle after it is, in full."""
    cfg = base_config(1)
    await bench.load(cfg)
    await bench.run(3, rec=hit(0))
    await bench.step(disarm=True, rec=hit(0), expect={"fire": 0})
    await bench.run(3, rec=hit(0), expect={"fire": 0})
    await bench.step(arm=True, rec=hit(0), expect={"fire": 0})
    assert bench.seq.trig_count == 0
    await bench.step(rec=hit(0), expect={"fire": 1})
    # software trigger on the first armed cycle
    await bench.step(arm=True, sw_trig=False)
    await bench.step(sw_trig=True, expect={"fire": 1})
    # ARM while partial: the ARM cycle returns the sequencer to idle
    cfg2 = base_config(3)
    await bench.load(cfg2)
    await bench.step(rec=hit(0))
    await bench.step(rec=hit(1))
    await bench.step(arm=True, rec=hit(2), expect={"fire": 0, "idle_next": 1})
    await bench.step(rec=hit(0), expect={"fire": 0})
    # eval rising with a multi-stage match pattern
    await bench.step(disarm=True)
    await bench.run(2, rec=hit(2))
    await bench.step(arm=True)
    await bench.step(rec=hit(0))
    await bench.step(rec=hit(1))
    await bench.step(rec=hit(2), expect={"fire": 1})
    # repeat 2 on stage 0: the first armed cycle's match counts
    cfg3 = base_config(1)
    cfg3.stages[0].repeat_count = 2
    await bench.load(cfg3)
    await bench.step(disarm=True)
    await bench.step(arm=True, rec=hit(0))
    await bench.step(rec=hit(0), expect={"fire": 0})
    await bench.step(rec=hit(0), expect={"fire": 1})


@bench_test(budget=3000)
async def repeat_counts_small(bench):
    """Repeat 0, 1, 2, 3, consecutive and not, in stage 0 and in a later stage."""
    for stage_idx in (0, 1):
        for reps in (0, 1, 2, 3):
            for consecutive in (0, 1):
                cfg = base_config(stage_idx + 1)
                cfg.stages[stage_idx].repeat_count = reps
                cfg.stages[stage_idx].consecutive = consecutive
                await bench.load(cfg)
                if stage_idx:
                    await bench.step(rec=hit(0))
                need = max(reps, 1)
                pattern = [hit(stage_idx), MISS] * (need + 1)
                fired = []
                for rec in pattern:
                    fired.append((await bench.step(rec=rec))["fire"])
                if consecutive and need > 1:
                    assert not any(fired), "consecutive count restarted by a miss"
                else:
                    assert fired.index(True) == 2 * (need - 1)
                # consecutive hits always fire after `need`
                await bench.rearm()
                if stage_idx:
                    await bench.step(rec=hit(0))
                fired = [(await bench.step(rec=hit(stage_idx)))["fire"] for _ in range(need)]
                assert fired == [False] * (need - 1) + [True]
                await bench.rearm()


@bench_test(budget=3000)
async def consecutive_restart_every_stage(bench):
    """In every stage, a miss restarts a consecutive count (repeat 3); without consecutive
    the count is kept."""
    for stage_idx in range(NUM_STAGES):
        for consecutive in (1, 0):
            cfg = base_config(stage_idx + 1)
            cfg.stages[stage_idx].repeat_count = 3
            cfg.stages[stage_idx].consecutive = consecutive
            await bench.load(cfg)
            for idx in range(stage_idx):
                await bench.step(rec=hit(idx))
            await bench.run(2, rec=hit(stage_idx), expect={"fire": 0})
            await bench.step(rec=MISS, expect={"idle_next": int(consecutive and not stage_idx)})
            res = await bench.step(rec=hit(stage_idx))
            assert res["fire"] == (not consecutive)
            if consecutive:
                await bench.step(rec=hit(stage_idx), expect={"fire": 0})
                await bench.step(rec=hit(stage_idx), expect={"fire": 1})
            assert bench.seq.idle


@bench_test(budget=400000)
async def repeat_max(bench):
    """Repeat count 0xFFFF (65535 matching cycles): consecutive with matches only; not
    consecutive with misses in between; consecutive restarted by a miss two matches short."""
    cfg = base_config(1)
    cfg.stages[0].repeat_count = CNT_MAX
    cfg.stages[0].consecutive = 1
    await bench.load(cfg)
    await bench.step(rec=hit(0), expect={"fire": 0})
    await bench.fast(CNT_MAX - 3, hit(0))
    await bench.step(rec=hit(0), expect={"fire": 0, "idle_next": 0})
    await bench.step(rec=hit(0), expect={"fire": 1, "idle_next": 1})
    await bench.step(rec=hit(0), expect={"fire": 0})
    assert bench.seq.trig_count == 1
    await bench.rearm()
    # consecutive, a miss two matches short of the count restarts it
    await bench.step(rec=hit(0))
    await bench.fast(CNT_MAX - 3, hit(0))
    await bench.step(rec=MISS, expect={"idle_next": 1})
    await bench.run(4, rec=hit(0), expect={"fire": 0})
    await bench.rearm()
    # non-consecutive maximum with misses in between, in stage 1
    cfg = base_config(2)
    cfg.stages[1].repeat_count = CNT_MAX
    await bench.load(cfg)
    await bench.step(rec=hit(0))
    await bench.fast(40000, hit(1))
    await bench.fast(500, MISS)
    await bench.fast(CNT_MAX - 40000 - 1, hit(1))
    await bench.step(rec=MISS, expect={"fire": 0})
    await bench.step(rec=hit(1), expect={"fire": 1})
    await bench.rearm()


@bench_test(budget=100000)
async def trigger_count_saturation(bench):
    """The trigger counter saturates at 0xFFFF; CLEAR and ARM clear it; a fire in the CLEAR
    cycle counts after the clear."""
    always = Config.default(MAX_GNT_LAT, TRACE_DEPTH)
    always.stages[0].fault_mask = 0
    await bench.load(always)
    await bench.fast(CNT_MAX + 10, MISS)
    await bench.run(3, expect={"fire": 1})
    assert bench.seq.trig_count == CNT_MAX
    await bench.step(clear=True, eval_=False)
    assert bench.seq.trig_count == 0
    await bench.run(3)
    await bench.step(clear=True, expect={"fire": 1})
    assert bench.seq.trig_count == 1
    await bench.run(2)
    await bench.step(arm=True)
    assert bench.seq.trig_count == 0
    await bench.run(2)


@bench_test(budget=(defs.EVT_MAX + 100) * 2)
async def landing_count_saturation(bench):
    """The landed-commit counter saturates at 0xFFFF and stays there; CLEAR clears it, and a
    landing in the CLEAR cycle counts after the clear."""
    await bench.step(disarm=True)
    await bench.fast_commits(defs.EVT_MAX + 10)
    assert bench.shd.land_count == defs.EVT_MAX, "bench error: the model did not saturate"
    await bench.run(3, commit=True, expect={"landed": 1})
    await bench.run(2)
    assert bench.shd.land_count == defs.EVT_MAX
    await bench.step(clear=True, commit=True, expect={"landed": 1})
    assert bench.shd.land_count == 1
    await bench.step(clear=True)
    assert bench.shd.land_count == 0
    await bench.run(2)


@bench_test(budget=2000)
async def commands_in_fire_cycle(bench):
    """ARM, DISARM and CLEAR in a cycle whose match would fire: ARM and DISARM are not
    evaluated (no fire, idle, the counter cleared by ARM); CLEAR keeps the fire and counts it
    after the clear. Likewise for a software trigger."""
    await bench.load(base_config(2))
    for _ in range(3):
        await bench.step(rec=hit(0))
        await bench.step(rec=hit(1), expect={"fire": 1})
    assert bench.seq.trig_count == 3
    await bench.step(rec=hit(0))
    await bench.step(arm=True, rec=hit(1), expect={"fire": 0, "idle_next": 1})
    assert bench.seq.trig_count == 0 and bench.seq.stage == 0
    await bench.step(rec=hit(1), expect={"fire": 0})
    await bench.step(rec=hit(0))
    await bench.step(rec=hit(1), expect={"fire": 1})
    await bench.step(rec=hit(0))
    await bench.step(disarm=True, rec=hit(1), expect={"fire": 0, "idle_next": 1})
    assert bench.seq.trig_count == 1
    await bench.step(arm=True)
    await bench.step(rec=hit(0))
    await bench.step(clear=True, rec=hit(1), expect={"fire": 1})
    assert bench.seq.trig_count == 1
    await bench.step(clear=True, sw_trig=True, expect={"fire": 1})
    assert bench.seq.trig_count == 1
    await bench.step(rec=hit(0))
    await bench.step(clear=True, rec=MISS, expect={"fire": 0})
    assert bench.seq.trig_count == 0 and bench.seq.stage == 1
    await bench.step(rec=hit(1), expect={"fire": 1})


@bench_test(budget=4000)
async def timeouts_stage0(bench):
    """Stage 0's timer starts at its first match: a partial count is dropped T cycles after
    it began (T = 1, 2, 3, 5), a match in the timeout cycle included."""
    for tmo in (1, 2, 3, 5):
        cfg = base_config(1)
        cfg.stages[0].repeat_count = 10
        cfg.stages[0].timeout = tmo
        await bench.load(cfg)
        await bench.step(rec=hit(0), expect={"idle_next": 0})
        for _ in range(tmo - 1):
            await bench.step(rec=MISS, expect={"idle_next": 0})
        res = await bench.step(rec=hit(0), expect={"idle_next": 1})
        assert res["event"] == "timeout"
    # stage 0 timeout with consecutive: a miss restarts the count and stops the timer
    cfg = base_config(1)
    cfg.stages[0].repeat_count = 4
    cfg.stages[0].timeout = 2
    cfg.stages[0].consecutive = 1
    await bench.load(cfg)
    await bench.step(rec=hit(0))
    await bench.step(rec=MISS, expect={"idle_next": 1})
    await bench.step(rec=hit(0))
    await bench.step(rec=hit(0), expect={"idle_next": 0})
    await bench.step(rec=hit(0), expect={"idle_next": 1, "fire": 0})
    await bench.run(2)


@bench_test(budget=4000)
async def timeouts_later_stages(bench):
    """A stage k > 0 entered at the end of x may spend x+1 .. x+T (T = 1, 2, 4); at the end of
    x+T it returns to stage 0, also with a match that does not leave in that cycle."""
    for stage_idx in (1, 2, 3):
        for tmo in (1, 2, 4):
            for match_last in (False, True):
                cfg = base_config(NUM_STAGES)
                cfg.stages[stage_idx].timeout = tmo
                cfg.stages[stage_idx].repeat_count = 3
                await bench.load(cfg)
                for idx in range(stage_idx):
                    await bench.step(rec=hit(idx))
                for _ in range(tmo - 1):
                    await bench.step(rec=MISS, expect={"idle_next": 0})
                last = hit(stage_idx) if match_last else MISS
                res = await bench.step(rec=last, expect={"idle_next": 1, "fire": 0})
                assert res["event"] == "timeout"
                assert bench.seq.stage == 0
                await bench.step(rec=hit(stage_idx), expect={"fire": 0})


@bench_test(budget=4000)
async def timeout_match_in_timeout_cycle(bench):
    """Leaving wins over the timeout in the same cycle (advance, and fire from the last
    stage); a match that does not leave loses to it."""
    cfg = base_config(3)
    cfg.stages[1].timeout = 3
    cfg.stages[2].timeout = 2
    cfg.stages[2].repeat_count = 2
    await bench.load(cfg)
    await bench.step(rec=hit(0))
    await bench.run(2, rec=MISS)
    res = await bench.step(rec=hit(1))
    assert res["event"] == "advance"
    await bench.step(rec=hit(2))
    await bench.step(rec=hit(2), expect={"fire": 1})
    # timeout 1: the only cycle of the stage; a match leaves, a miss times out
    cfg = base_config(2)
    cfg.stages[1].timeout = 1
    await bench.load(cfg)
    await bench.step(rec=hit(0))
    await bench.step(rec=hit(1), expect={"fire": 1})
    await bench.step(rec=hit(0))
    res = await bench.step(rec=MISS, expect={"idle_next": 1, "fire": 0})
    assert res["event"] == "timeout"
    # a match that does not leave loses to the timeout
    cfg = base_config(2)
    cfg.stages[1].timeout = 3
    cfg.stages[1].repeat_count = 4
    await bench.load(cfg)
    await bench.step(rec=hit(0))
    await bench.step(rec=hit(1))
    await bench.step(rec=hit(1))
    res = await bench.step(rec=hit(1), expect={"idle_next": 1, "fire": 0})
    assert res["event"] == "timeout"
    # stage 0 with repeat 2 and timeout 1: the second match comes in the timeout cycle
    # of the first; leaving wins
    cfg = base_config(1)
    cfg.stages[0].repeat_count = 2
    cfg.stages[0].timeout = 1
    await bench.load(cfg)
    await bench.step(rec=hit(0), expect={"idle_next": 0})
    await bench.step(rec=hit(0), expect={"fire": 1})


@bench_test(budget=12000)
async def timeout_off(bench):
    """Timeout 0 disables the timer: stage 0 partial counts and later stages wait for ever
    (here 3000 cycles each)."""
    cfg = base_config(3)
    cfg.stages[0].repeat_count = 2
    await bench.load(cfg)
    await bench.step(rec=hit(0))
    await bench.fast(3000, MISS)
    await bench.step(rec=MISS, expect={"idle_next": 0})
    await bench.step(rec=hit(0), expect={"idle_next": 0})   # stage 0 left
    assert bench.seq.stage == 1
    await bench.fast(3000, MISS)
    await bench.step(rec=hit(1), expect={"idle_next": 0})
    await bench.step(rec=MISS)
    await bench.step(rec=hit(2), expect={"fire": 1})
    # a timeout of 1 next to a stage with timeout 0: only stage 1 times out
    cfg = base_config(2)
    cfg.stages[1].timeout = 1
    cfg.stages[0].repeat_count = 2
    await bench.load(cfg)
    await bench.step(rec=hit(0))
    await bench.fast(500, MISS)
    await bench.step(rec=hit(0))
    await bench.step(rec=MISS, expect={"idle_next": 1})


@bench_test(budget=3000)
async def invert(bench):
    """An inverted stage matches when its terms do not all hold, with its repeat count;
    an inverted stage with no term matches nothing."""
    cfg = base_config(2)
    cfg.stages[1].invert = 1
    cfg.stages[1].repeat_count = 2
    await bench.load(cfg)
    await bench.step(rec=hit(0))
    await bench.step(rec=hit(1), expect={"fire": 0})  # terms hold: no match
    await bench.step(rec=MISS, expect={"fire": 0})
    await bench.step(rec=hit(1), expect={"fire": 0})
    await bench.step(rec=hit(3), expect={"fire": 1})
    cfg = base_config(1)
    cfg.stages[0].invert = 1
    cfg.stages[0].addr_mask = 0x000F
    cfg.stages[0].addr_value = 0x0005
    cfg.stages[0].fault_mask = 1 << defs.ORPHAN_RSP
    await bench.load(cfg)
    await bench.step(rec=TapRecord(addr=0x1235), fault=1 << defs.ORPHAN_RSP,
                     expect={"fire": 0})
    await bench.step(rec=TapRecord(addr=0x1235), fault=1 << defs.ID_REUSE,
                     expect={"fire": 1})
    await bench.step(rec=TapRecord(addr=0x1236), fault=1 << defs.ORPHAN_RSP,
                     expect={"fire": 1})
    cfg = Config.default(MAX_GNT_LAT, TRACE_DEPTH)
    cfg.stages[0] = StageCfg(invert=1, repeat_count=1)
    await bench.load(cfg)
    await bench.run(5, rec=aimed_record(bench.rng, None), fault=defs.FAULT_ALL,
                    expect={"fire": 0})


@bench_test(budget=3000)
async def trig_i_term(bench):
    """trig_i (registered, control bit 6) as a term: a sequence waits for it in stage 1,
    inverted in stage 2 (trig_i low), and alone fires a one-stage trigger."""
    cfg = base_config(3)
    cfg.stages[1] = StageCfg(ctrl_mask=1 << defs.CTRL_TRIG_IN,
                             ctrl_value=1 << defs.CTRL_TRIG_IN, repeat_count=1)
    cfg.stages[2] = StageCfg(ctrl_mask=1 << defs.CTRL_TRIG_IN,
                             ctrl_value=1 << defs.CTRL_TRIG_IN, invert=1, repeat_count=2)
    await bench.load(cfg)
    await bench.step(rec=hit(0))
    await bench.run(3, rec=hit(1), expect={"idle_next": 0})
    await bench.step(rec=TapRecord(ext_trig=1))
    assert bench.seq.stage == 2
    await bench.step(rec=TapRecord(ext_trig=1), expect={"fire": 0})
    await bench.step(rec=TapRecord(ext_trig=0), expect={"fire": 0})
    await bench.step(rec=TapRecord(ext_trig=0), expect={"fire": 1})
    cfg = base_config(1)
    cfg.stages[0] = StageCfg(ctrl_mask=1 << defs.CTRL_TRIG_IN,
                             ctrl_value=1 << defs.CTRL_TRIG_IN, repeat_count=1)
    await bench.load(cfg)
    await bench.run(3, rec=TapRecord(ext_trig=0, req=1, gnt=1, win=1), expect={"fire": 0})
    await bench.step(rec=TapRecord(ext_trig=1), expect={"fire": 1})
    await bench.step(rec=TapRecord(ext_trig=1), expect={"fire": 1})


def field_configs():
    """One configuration per comparator term, each with a record maker that hits it."""
    cases = []
    for bit in range(defs.NUM_CTRL):
        for value in (0, 1):
            cases.append((f"ctrl bit {bit} = {value}",
                          dict(ctrl_mask=1 << bit, ctrl_value=value << bit)))
    cases += [
        ("ctrl all", dict(ctrl_mask=0x7F, ctrl_value=0x35)),
        ("addr partial", dict(addr_mask=0x0F0F, addr_value=0x0A05)),
        ("addr full", dict(addr_mask=0xFFFF, addr_value=0x1234)),
        ("wdata", dict(data_mask=0xFF00FF00, data_value=0x12003400, rsp_sel=0)),
        ("rdata", dict(data_mask=0xFF00FF00, data_value=0x12003400, rsp_sel=1)),
        ("req id", dict(id_mask=0x5, id_value=0x4, rsp_sel=0)),
        ("rsp id", dict(id_mask=0x7, id_value=0x3, rsp_sel=1)),
        ("fault one", dict(fault_mask=1 << defs.RAW_MISMATCH)),
        ("fault any", dict(fault_mask=0x3F)),
        ("fault some", dict(fault_mask=0x21)),
        ("no term", dict()),
        ("no term inverted", dict(invert=1)),
        ("addr inverted", dict(addr_mask=0x00FF, addr_value=0x0042, invert=1)),
        ("ctrl trig_i inverted", dict(ctrl_mask=1 << defs.CTRL_TRIG_IN,
                                      ctrl_value=1 << defs.CTRL_TRIG_IN, invert=1)),
        ("every term", dict(ctrl_mask=0x11, ctrl_value=0x11, addr_mask=0xF000,
                            addr_value=0x3000, data_mask=0xF, data_value=0x9, id_mask=0x1,
                            id_value=0x1, rsp_sel=1, fault_mask=0x06)),
    ]
    return cases


@bench_test(budget=12000)
async def comparator_fields(bench):
    """Every comparator term alone, invert, trig_i and handshake; both outcomes of each."""
    rng = bench.rng
    for label, fields in field_configs():
        cfg = Config.default(MAX_GNT_LAT, TRACE_DEPTH)
        cfg.stages[0] = StageCfg(repeat_count=1, **fields)
        await bench.load(cfg)
        outcomes = set()
        for idx in range(40):
            rec = aimed_record(rng, cfg.stages[0] if idx % 2 else None)
            fault = 0
            if cfg.stages[0].fault_mask and rng.random() < 0.5:
                fault = 1 << rng.randrange(defs.NUM_FAULTS)
            elif rng.random() < 0.2:
                fault = rng.getrandbits(defs.NUM_FAULTS)
            outcomes.add((await bench.step(rec=rec, fault=fault))["fire"])
        if label not in ("no term", "no term inverted"):
            assert outcomes == {True, False}, f"{label}: outcomes {outcomes}"


@bench_test(budget=3000)
async def software_trigger_armed(bench):
    """SW_TRIGGER fires in its command cycle from any stage, with or without a match, and
    returns to stage 0 (a running timer with it)."""
    cfg = base_config(NUM_STAGES)
    cfg.stages[3].repeat_count = 2
    cfg.stages[2].timeout = 3
    await bench.load(cfg)
    for depth in range(NUM_STAGES):
        for idx in range(depth):
            await bench.step(rec=hit(idx))
        await bench.step(sw_trig=True, rec=MISS, expect={"fire": 1, "idle_next": 1})
        assert bench.seq.stage == 0
    await bench.step(sw_trig=True, rec=hit(0), expect={"fire": 1})
    await bench.step(rec=hit(1), expect={"fire": 0})
    await bench.step(rec=hit(0))
    await bench.step(sw_trig=True, rec=hit(1), expect={"fire": 1})
    await bench.step(rec=hit(1), expect={"fire": 0})
    assert bench.seq.stage == 0


@bench_test(budget=3000)
async def software_trigger_disarmed(bench):
    """SW_TRIGGER while disarmed, and in the ARM and DISARM cycles, does nothing."""
    await bench.load(base_config(2))
    await bench.step(rec=hit(0))
    await bench.step(disarm=True, sw_trig=True, expect={"fire": 0})
    await bench.run(3, sw_trig=True, expect={"fire": 0})
    await bench.step(arm=True, sw_trig=True, expect={"fire": 0})
    assert bench.seq.trig_count == 0
    await bench.step(rec=hit(0), expect={"fire": 0})
    await bench.step(rec=hit(1), expect={"fire": 1})


@bench_test(budget=3000)
async def several_fires_one_arming(bench):
    """Fires in one arming, back to back and spaced, each counted with its timestamp."""
    cfg = base_config(NUM_STAGES)
    cfg.stages[3].repeat_count = 2
    await bench.load(cfg)
    await bench.rearm()
    for _ in range(4):
        for idx in range(NUM_STAGES):
            await bench.step(rec=hit(idx))
        await bench.step(rec=MISS)
        await bench.step(rec=hit(3), expect={"fire": 1})
    assert bench.seq.trig_count == 4
    await bench.load(base_config(1))
    await bench.run(5, rec=hit(0), expect={"fire": 1})
    assert bench.seq.trig_count == 9
    await bench.run(2)


@bench_test(budget=3000)
async def reset_in_operation(bench):
    """Reset with a pending commit, a partial sequence, counters and errors set."""
    await bench.load(base_config(3))
    await bench.step(rec=hit(0))
    await bench.step(rec=hit(1))
    await bench.step(stage_write=(defs.CFG_PRE_COUNT, 0xFFFF))
    await bench.step(commit=True, expect={"rejected": 1})
    await bench.step(stage_write=(defs.CFG_PRE_COUNT, 1))
    await bench.step(commit=True)
    await bench.step(sw_trig=True)
    await bench.step(rec=hit(0))
    await bench.step(stage_write=(defs.CFG_PRE_COUNT, 2))
    assert bench.shd.land_count and bench.seq.trig_count
    await bench.step(rec=hit(1))
    await bench.step(commit=True)
    assert bench.shd.pending and bench.seq.stage == 2
    await bench.reset(cycles=3)
    await bench.run(3, fault=1, expect={"fire": 1})
    await bench.load(base_config(2))
    await bench.step(rec=hit(0))
    await bench.reset(cycles=1)
    await bench.run(3)


# ------------------------------------------------------------------------------------------------
# Random traffic on fixed seeds
# ------------------------------------------------------------------------------------------------
async def random_traffic(bench, cycles):
    rng = bench.rng
    plan = []
    while bench.cycle < cycles:
        if not plan and rng.random() < 0.05:
            target = random_config(rng, valid=rng.random() < 0.8)
            plan = config_writes(bench.shd.staged, target)
            rng.shuffle(plan)
            plan.append("commit")
        # stimulus: aim at the current stage of the active configuration most of the time
        cfg = bench.shd.active
        roll = rng.random()
        if roll < 0.55:
            stage = cfg.stages[bench.seq.stage]
        elif roll < 0.75:
            stage = rng.choice(cfg.stages + bench.shd.staged.stages)
        else:
            stage = None
        rec = aimed_record(rng, stage)
        fault = 0
        if rng.random() < 0.25:
            fault = 1 << rng.randrange(defs.NUM_FAULTS)
            if rng.random() < 0.3:
                fault |= rng.getrandbits(defs.NUM_FAULTS)
        kwargs = {}
        roll = rng.random()
        if plan and roll < 0.35:
            item = plan.pop(0)
            if item == "commit":
                kwargs["commit"] = True
            else:
                kwargs["stage_write"] = item
        elif roll < 0.37:
            off = rng.choice(mapped_offsets(NUM_STAGES))
            kwargs["stage_write"] = (off, rng.getrandbits(32))
        elif roll < 0.38:
            kwargs["commit"] = True
            if rng.random() < 0.2:
                kwargs["cancel"] = True
            elif rng.random() < 0.2 and bench.shd.staged_valid():
                off = rng.choice(mapped_offsets(NUM_STAGES))
                kwargs["stage_write"] = (off, rng.getrandbits(32))
        elif roll < 0.39:
            kwargs["cancel"] = True
        elif roll < 0.395:
            kwargs["clear"] = True
        elif roll < 0.405:
            kwargs["sw_trig"] = True
        elif roll < 0.41:
            kwargs["arm"] = True
        elif roll < 0.413:
            kwargs["disarm"] = True
        elif roll < 0.416 and bench.armed:
            bench.armed = False  # the buffer reaches DONE by itself
        elif roll < 0.4162:
            await bench.reset(cycles=rng.randint(1, 3))
            plan = []
            continue
        await bench.step(rec=rec, fault=fault, **kwargs)


@bench_test(budget=30000)
async def random_configs_and_commits(bench):
    """Random configurations, commits, cancels and commands with random traffic; every
    commit's latency measured."""
    await random_traffic(bench, int(os.environ.get("SP_RANDOM_CYCLES", 25000)))
    assert len(bench.latencies) >= 20, f"too few commits measured: {len(bench.latencies)}"
    assert bench.distinguishing > 0, "no landing cycle told the old and new settings apart"


# ------------------------------------------------------------------------------------------------
# Coverage closure (runs last)
# ------------------------------------------------------------------------------------------------
@cocotb.test()
async def coverage_closure(dut):
    """Every bin of every cover point of the plan was hit by the tests above."""
    BUILD_DIR.mkdir(parents=True, exist_ok=True)
    coverage_db.export_to_yaml(str(BUILD_DIR / "coverage_cfg_seq.yml"))
    missing = []
    for name in sorted(coverage_db):
        item = coverage_db[name]
        if isinstance(item, CoverPoint):
            for bin_name, hits in item.detailed_coverage.items():
                dut._log.info(f"cover {name} {bin_name}: {hits}")
                if hits == 0:
                    missing.append(f"{name}:{bin_name}")
    assert not missing, f"cover bins never hit: {missing}"
