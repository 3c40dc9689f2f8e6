"""Top-level bench of snap_chain: random register traffic on every segment's data_i, every
snapshot read over the slave and compared bit for bit with the model's capture of the same
cycle, dump lengths against the specification's formula, every trigger and memory mode."""

import random

import cocotb

from snap_env.bench import Mismatch
from snap_env.env import Env, params_from_env
from snap_model import defs as D


class TopEnv(Env):
    def __init__(self, dut, seed=1, **kwargs):
        super().__init__(dut, params_from_env(), seed=seed, **kwargs)
        self.irq_rises = []
        self.handshakes = {}
        self._irq_prev = 0
        self.pins = {}  # cycle -> (trig_o, fault_o) of the design, since the last reset

    def on_reset(self):
        super().on_reset()
        self.pins = {}

    def sample_outputs(self):
        super().sample_outputs()
        self.pins[self.cycle_no] = (int(self.dut.trig_o.value), int(self.dut.fault_o.value))
        irq = int(self.dut.irq_o.value)
        if irq and not self._irq_prev:
            self.irq_rises.append(self.cycle_no)
        self._irq_prev = irq

    def drive_inputs(self, reset):
        if not reset and self.queue and self.model.gnt():
            self.handshakes[self.queue[0].tag] = self.cycle_no
        super().drive_inputs(reset)

    async def sw_trigger(self) -> int:
        """SW_TRIGGER; returns its S1 cycle, after which the bench returns."""
        tag = self.post(True, D.REG_COMMAND, D.CMD_SW_TRIGGER)
        while self.queue:
            await self.cycle()
        await self.cycle()
        return self.handshakes[tag] + 1


async def setup(dut, case: str, seed=1, irq=0) -> TopEnv:
    env = TopEnv(dut, seed=seed)
    env.case = case
    await env.start()
    await env.cycles(2)
    if irq:
        await env.write(D.REG_IRQ_ENABLE, irq)
    return env


async def one_snapshot(env: TopEnv, how: str = "pin", what: str = "snapshot",
                       report: bool = False):
    """Trigger (trig_i pin or SW_TRIGGER), wait for the snapshot, read it back; returns the
    model's snapshot. Measures from the design: the captured cycle (from the words read),
    the dump length (REG_DUMP_CYCLES) and the done cycle (irq_o of SNAP_DONE)."""
    p = env.p
    await env.write(D.REG_IRQ_PENDING, 0x7F)
    await env.cycles(2)
    env.irq_rises = []
    before = len(env.model.snapshots)
    if how == "pin":
        trig = await env.trigger_pin()
    else:
        trig = await env.sw_trigger()
    await env.wait_idle()
    if len(env.model.snapshots) != before + 1:
        raise Mismatch(f"{what}: the model took {len(env.model.snapshots) - before} snapshots")
    snap = env.model.snapshots[-1]
    seen = await env.check_snapshot(snap, what)
    dump, _ = await env.read(D.REG_DUMP_CYCLES)
    env.last_dump = dump
    want_dump = p.dump_cycles(snap.mask, snap.lanes, env.chain.stages)
    if dump != want_dump:
        env.error(f"{what}: REG_DUMP_CYCLES {dump}, specified {want_dump}")
    if report:
        latency = [c - trig for c in seen] if seen else None
        spec_lat = p.CAP_LAT if how == "pin" else p.SEGMENTS
        done = [r - 1 - trig for r in env.irq_rises[:1]]
        spec_done = (p.done_after_trig_in(snap.mask, snap.lanes) if how == "pin"
                     else p.done_after_trig_in(snap.mask, snap.lanes) - 1)
        source = "trig_i" if how == "pin" else "SW_TRIGGER S1"
        env.figure(f"capture cycle {latency} after the {source} cycle (specified "
                   f"{spec_lat}); dump {dump} cycles (specified B + SEGMENTS"
                   f" + 2 = {want_dump}, B = {snap.beats}); done {done} cycles after it "
                   f"(specified {spec_done})")
        if latency != [spec_lat]:
            env.error(f"{what}: capture latency {latency}, specified {spec_lat}")
        if env.model.irq_enable >> D.IRQ_SNAP_DONE & 1 and done != [spec_done]:
            env.error(f"{what}: done {done} cycles after the trigger, specified {spec_done}")
    return snap


# -- cases ---------------------------------------------------------------------------------------


@cocotb.test()
async def identification(dut):
    """Identification, parameter and table words; unmapped reads and bad writes."""
    env = await setup(dut, "identification")
    p = env.p
    addrs = [D.REG_MAGIC, D.REG_VERSION, D.REG_PARAM, D.REG_PARAM_WORDS,
             D.REG_PARAM_MEM_BASE, D.REG_PARAM_CODES, D.REG_STATUS, D.REG_COMMIT_STATUS,
             D.REG_SNAP_GEOM, D.REG_DUMP_BEATS, D.REG_DUMP_CYCLES, D.REG_CHAIN_LEN,
             D.REG_SNAP_HELD, D.REG_IRQ_ENABLE, D.REG_COMMAND, D.REG_CHAIN_TEST,
             D.REG_TIME_LOAD_HI]
    addrs += [D.REG_SEG_TABLE + i for i in range(p.SEGMENTS)]
    addrs += [D.CFG_STAGED + k for k in range(4)] + [D.CFG_ACTIVE + k for k in range(4)]
    await env.read_many(addrs)
    unmapped = [0x006, 0x00F, 0x014, 0x02A, 0x036, 0x044, 0x047, 0x04E, 0x05F,
                D.REG_SEG_TABLE + p.SEGMENTS, 0x07F, 0x080, 0x0FF, 0x104, 0x1FF, 0x204,
                0x2FF, 0x300, p.MEM_BASE - 1, p.MEM_BASE + p.SNAP_WORDS, 0xFFFF]
    results = await env.read_many(unmapped)
    if not all(err for _, err in results):
        env.error(f"unmapped reads without err: {results}")
    # the memory window before any snapshot: RD_HIST_RANGE
    await env.read_many([p.MEM_BASE, p.MEM_BASE + p.SNAP_WORDS - 1])
    # bad writes: read-only, unmapped, active copy, window, bad commands
    for addr, data in [(D.REG_MAGIC, 1), (D.REG_STATUS, 1), (0x006, 1), (0x204, 1),
                       (D.CFG_ACTIVE + 2, 1), (p.MEM_BASE, 1), (D.REG_COMMAND, 0),
                       (D.REG_COMMAND, 6), (D.REG_COMMAND, 15), (D.REG_SEG_TABLE, 3)]:
        await env.write(addr, data)
    await env.read_many([D.REG_SERR_INFO, D.REG_SERR_ADDR, D.REG_SERR_TIME,
                         D.REG_SERR_TIME_HI, D.REG_IRQ_PENDING, D.REG_MAGIC])
    await env.command(D.CMD_CLEAR)
    await env.read_many([D.REG_SERR_INFO, D.REG_SERR_ADDR])
    await env.cycles(8)
    env.finish("identification")


@cocotb.test()
async def capture_trig_in(dut):
    """Reset configuration (every segment, trig_i): capture latency, dump length, done."""
    env = await setup(dut, "capture_trig_in", irq=1 << D.IRQ_SNAP_DONE)
    for n in range(3):
        await one_snapshot(env, "pin", "capture_trig_in", report=(n == 0))
        await env.cycles(random.Random(n).randrange(1, 9))
    await env.read_many([D.REG_HIST_VALID, D.REG_HIST_WPTR, D.REG_HIST_TRIG, D.REG_SNAP_HELD,
                         D.REG_STATUS])
    env.finish("capture_trig_in")


@cocotb.test()
async def capture_sw_trigger(dut):
    """SW_TRIGGER: capture SEGMENTS cycles after its S1 cycle; trig_o pulses."""
    env = await setup(dut, "capture_sw_trigger", irq=1 << D.IRQ_SNAP_DONE)
    await one_snapshot(env, "sw", "capture_sw_trigger", report=True)
    await one_snapshot(env, "sw", "capture_sw_trigger")
    env.finish("capture_sw_trigger")


@cocotb.test()
async def select_masks(dut):
    """Every select-mask class: one segment (first, last, random), all, random masks; an
    empty mask rejected with SELECT_EMPTY and the old mask kept."""
    env = await setup(dut, "select_masks")
    p = env.p
    rng = random.Random(3)
    masks = [1, 1 << (p.SEGMENTS - 1), 1 << rng.randrange(p.SEGMENTS), p.all_mask]
    masks += [rng.randrange(1, 1 << p.SEGMENTS) for _ in range(4)]
    for mask in masks:
        await env.commit(D.make_config(p, select=mask))
        await env.read_many([D.REG_SEL_READBACK, D.REG_SNAP_GEOM, D.REG_DUMP_BEATS,
                             D.CFG_ACTIVE + D.CFG_SELECT])
        snap = await one_snapshot(env, rng.choice(["pin", "sw"]), f"select_mask_{mask:#x}")
        env.figure(f"mask {mask:#x}: dump {env.last_dump} cycles (specified "
                   f"{p.dump_cycles(mask, snap.lanes)}), payload {snap.payload} words")
    await env.commit(D.make_config(p, select=0))
    await env.read_many([D.REG_COMMIT_STATUS, D.CFG_ACTIVE + D.CFG_SELECT,
                         D.CFG_STAGED + D.CFG_SELECT])
    await one_snapshot(env, "pin", "select_after_reject")
    env.finish("select_masks")


@cocotb.test()
async def chain_w_lanes(dut):
    """chain_w below CHAIN_W dumps on fewer lanes (more beats); a chain_w the chain cannot
    use (0, not a power of two, above CHAIN_W) is rejected at COMMIT."""
    env = await setup(dut, "chain_w_lanes")
    p = env.p
    lanes = p.CHAIN_W
    while lanes >= 1:
        await env.commit(D.make_config(p, chain_w=lanes))
        snap = await one_snapshot(env, "pin", f"lanes_{lanes}")
        env.figure(f"chain_w {lanes}: dump {env.last_dump} cycles (specified "
                   f"{p.dump_cycles(snap.mask, lanes)})")
        lanes //= 2
    bad_lanes = [0, 3, 5, 63] + ([p.CHAIN_W * 2] if p.CHAIN_W < 32 else [])
    for bad in bad_lanes:
        await env.commit(D.make_config(p, chain_w=bad))
        await env.read_many([D.REG_COMMIT_STATUS, D.CFG_ACTIVE + D.CFG_CTRL])
    await one_snapshot(env, "pin", "lanes_after_reject")
    env.finish("chain_w_lanes")


@cocotb.test()
async def trigger_during_dump(dut):
    """Triggers in the busy window (the cycle after the accept, the middle, the done cycle)
    are missed and counted, never half-captured; one in the cycle after done is taken."""
    env = await setup(dut, "trigger_during_dump")
    p = env.p
    await env.write(D.REG_IRQ_ENABLE, 1 << D.IRQ_FAULT)
    b = p.beats(p.all_mask, p.CHAIN_W)
    t_pin = env.cycle_no + 2
    accept = t_pin + 1
    done = accept + 2 * p.SEGMENTS + b + 5
    for pin in (t_pin, t_pin + 1, t_pin + (done - accept) // 3, done - 1, done):
        env.pulse_trig(pin)
    sw_at = t_pin + min(100, (done - accept) // 2)
    while env.cycle_no < sw_at:
        await env.cycle()
    await env.sw_trigger()
    while env.cycle_no <= done + 2:
        await env.cycle()
    await env.wait_idle()
    await env.read_many([D.REG_FAULT_COUNT0 + D.TRIG_MISSED, D.REG_FAULT_STICKY, D.REG_FV_INFO,
                         D.REG_FV_SEEN, D.REG_FV_TIME, D.REG_FV_TIME_HI, D.REG_SNAP_HELD])
    outcomes = [o for _, _, o in env.model.triggers]
    if outcomes != ["accepted", "missed", "missed", "missed", "missed", "accepted"]:
        env.error(f"model outcomes {outcomes}")
    for snap in env.model.snapshots:
        await env.check_snapshot(snap, "trigger_during_dump")
    env.figure(f"{env.model.counts[D.TRIG_MISSED]} triggers missed in the busy window "
               f"(cycles A + 1 to A + 2N + B + 5 = {done - accept} after the accept), the next "
               "cycle accepted")
    env.finish("trigger_during_dump")


@cocotb.test()
async def triggers_during_passes(dut):
    """Triggers during a select pass, during a chain test, in a landing cycle and in a test's
    start cycle are missed (TRIG_MISSED); trig_i held high for 300 cycles gives one snapshot
    per busy window, every other cycle missed."""
    env = await setup(dut, "triggers_during_passes")
    p = env.p
    # a COMMIT with a new mask: its S1 cycle is the landing; pins in L - 1 (seen in L), and
    # across the select pass up to its last cycle L + 2N + 2 and one after it
    env.post(True, D.CFG_STAGED + D.CFG_SELECT, 0x3 & p.all_mask or 1)
    env.post(True, D.REG_COMMAND, D.CMD_COMMIT)
    landing = env.cycle_no + 2
    for offset in (-1, 0, p.SEGMENTS, 2 * p.SEGMENTS + 1, 2 * p.SEGMENTS + 2):
        env.pulse_trig(landing + offset)
    await env.wait_idle()
    if env.model.last_landing != landing:
        env.error(f"model landing in {env.model.last_landing}, planned {landing}")
    # a chain test started in its S1 cycle Y; pins in Y - 1 and during the test
    env.post(True, D.REG_CHAIN_TEST, 1)
    start = env.cycle_no + 1
    for offset in (-1, 1, p.SEGMENTS + 3):
        env.pulse_trig(start + offset)
    await env.wait_idle()
    await env.read_many([D.REG_FAULT_COUNT0 + D.TRIG_MISSED, D.REG_FV_INFO, D.REG_FV_SEEN,
                         D.REG_SNAP_HELD])
    outcomes = [o for _, _, o in env.model.triggers]
    # trig_i held high
    held_from = env.cycle_no
    for cycle in range(held_from, held_from + 300):
        env.pulse_trig(cycle)
    await env.cycles(300)
    await env.wait_idle()
    for snap in env.model.snapshots:
        await env.check_snapshot(snap, "triggers_during_passes")
    held = [o for c, _, o in env.model.triggers if c > held_from]
    env.figure(f"select pass and test: {outcomes}; trig_i high for 300 cycles: "
               f"{held.count('accepted')} accepted, {held.count('missed')} missed")
    env.finish("triggers_during_passes")


@cocotb.test()
async def stop_when_full(dut):
    """Stop mode: the memory fills, MEM_FULL rises, later triggers are refused and counted
    (TRIG_FULL); REARM empties it and triggers are taken again."""
    env = await setup(dut, "stop_when_full", irq=(1 << D.IRQ_MEM_FULL) | (1 << D.IRQ_FAULT))
    p = env.p
    await env.commit(D.make_config(p, stop_when_full=1))
    slots = p.DEPTH // p.slot_lines(p.all_mask)
    for _ in range(slots):
        await env.trigger_pin()
        await env.wait_idle()
    await env.read_many([D.REG_STATUS, D.REG_SNAP_HELD, D.REG_IRQ_PENDING])
    for _ in range(3):
        await env.trigger_pin()
        await env.cycles(3)
    await env.sw_trigger()
    await env.wait_idle()
    await env.read_many([D.REG_FAULT_COUNT0 + D.TRIG_FULL, D.REG_STATUS, D.REG_FV_INFO])
    for snap in env.model.snapshots:
        await env.check_snapshot(snap, "stop_when_full")
    held = env.model.held
    env.figure(f"{held} snapshots held ({slots} slots of {p.slot_lines(p.all_mask)} lines in "
               f"{p.DEPTH}), {env.model.counts[D.TRIG_FULL]} triggers refused")
    await env.command(D.CMD_REARM)
    await env.read_many([D.REG_STATUS, D.REG_HIST_VALID, D.REG_SNAP_HELD])
    await one_snapshot(env, "pin", "stop_after_rearm")
    env.finish("stop_when_full")


@cocotb.test()
async def ring_mode(dut):
    """Ring mode: more snapshots than slots; the ring wraps to line 0, held stays at the
    slots that fit, every slot held reads back its newest snapshot."""
    env = await setup(dut, "ring_mode")
    p = env.p
    slots = p.DEPTH // p.slot_lines(p.all_mask)
    for n in range(slots + 3):
        await env.trigger_pin()
        await env.wait_idle()
        if n % 5 == 0:
            await env.read_many([D.REG_STATUS, D.REG_HIST_WPTR, D.REG_HIST_TRIG])
    await env.read_many([D.REG_STATUS, D.REG_HIST_VALID, D.REG_HIST_WPTR, D.REG_HIST_TRIG,
                         D.REG_SNAP_HELD])
    newest = {}
    for snap in env.model.snapshots:
        newest[snap.slot] = snap
    for slot in sorted(newest):
        await env.check_snapshot(newest[slot], "ring_mode")
    env.figure(f"{len(env.model.snapshots)} snapshots into {slots} slots: held "
               f"{env.model.held}, wrapped {int(env.model.wrapped)}")
    env.finish("ring_mode")


@cocotb.test()
async def periodic_timer(dut):
    """The periodic timer: a period longer than a snapshot fires at L + k * period, each
    accepted; a shorter one misses the fires in the busy window; period 0 is rejected."""
    env = await setup(dut, "periodic_timer")
    p = env.p
    busy = p.done_after_trig_in(p.all_mask, p.CHAIN_W)
    period = busy + 37
    await env.commit(D.make_config(p, periodic_en=1, trig_in_en=0, period=period))
    landing = env.model.last_landing
    await env.cycles(3 * period + 5)
    fires = [c for c, s, o in env.model.triggers if s >> D.SRC_PERIODIC & 1]
    want = [landing + k * period for k in range(1, len(fires) + 1)]
    if fires != want or len(fires) < 3:
        env.error(f"model periodic fires {fires}, specified {want}")
    # REARM restarts the timer: the next fire is a period after it
    await env.wait_idle()
    await env.command(D.CMD_REARM)
    await env.wait_idle()
    rearm = env.model.rearms[-1]
    await env.cycles(period + 3)
    after = [c for c, s, o in env.model.triggers if s >> D.SRC_PERIODIC & 1 and c > rearm]
    if after[:1] != [rearm + period]:
        env.error(f"model fire after the REARM in {rearm}: {after[:1]}, specified "
                  f"{rearm + period}")
    await env.commit(D.make_config(p, periodic_en=0, trig_in_en=1), wait_idle=False)
    await env.wait_idle()
    for snap in env.model.snapshots:
        if snap.accept > rearm:
            await env.check_snapshot(snap, "periodic_timer")
    await env.read_many([p.MEM_BASE + 3, D.REG_SNAP_HELD])
    env.figure(f"period {period}: fires at L + {[f - landing for f in fires]}, after a REARM "
               f"at R + {[f - rearm for f in after[:1]]}")
    short = busy // 3
    await env.commit(D.make_config(p, periodic_en=1, period=short))
    await env.cycles(2 * busy)
    await env.commit(D.make_config(p, periodic_en=0), wait_idle=False)
    await env.wait_idle()
    await env.read_many([D.REG_FAULT_COUNT0 + D.TRIG_MISSED, D.REG_SNAP_HELD])
    await env.commit(D.make_config(p, periodic_en=1, period=0))
    await env.read_many([D.REG_COMMIT_STATUS, D.CFG_ACTIVE + D.CFG_CTRL])
    env.figure(f"period {short}: {env.model.counts[D.TRIG_MISSED]} fires missed while busy")
    env.finish("periodic_timer")


@cocotb.test()
async def periodic_priority(dut):
    """Ring mode with the periodic timer at period 1 and at a period dividing 2N + B + 6 (every
    fire in the first idle cycle): a REARM, a chain test and a COMMIT that switches the timer
    off are each served in the first idle cycle; the fire of that cycle is missed."""
    env = await setup(dut, "periodic_priority")
    p = env.p
    gap = p.done_after_trig_in(p.all_mask, p.CHAIN_W)
    for period in (1, gap):
        served = {}
        for op in ("rearm", "test", "commit"):
            await env.commit(D.make_config(p, periodic_en=1, period=period, trig_in_en=0),
                             wait_idle=False)
            target = len(env.model.snapshots) + 2
            while len(env.model.snapshots) < target:
                await env.cycle()
            missed_before = env.model.counts[D.TRIG_MISSED]
            posted = env.cycle_no
            if op == "rearm":
                env.post(True, D.REG_COMMAND, D.CMD_REARM)
            elif op == "test":
                env.post(True, D.REG_CHAIN_TEST, 1)
            else:
                for offset, word in D.make_config(p, periodic_en=0).words().items():
                    env.post(True, D.CFG_STAGED + offset, word)
                env.post(True, D.REG_COMMAND, D.CMD_COMMIT)
            events = {"rearm": env.model.rearms, "test": env.model.tests}
            count = {k: len(v) for k, v in events.items()}
            landings = env.model.land_count
            for _ in range(3 * gap):
                await env.cycle()
                if op == "commit" and env.model.land_count > landings and not env.queue:
                    break
                if op != "commit" and len(events[op]) > count[op]:
                    break
            else:
                env.error(f"period {period}: {op} not served in {3 * gap} cycles")
            served[op] = env.cycle_no - posted
            await env.read_many([D.REG_COMMIT_STATUS, D.REG_STATUS, D.REG_CHAIN_LEN,
                                 D.CFG_ACTIVE + D.CFG_CTRL, D.REG_FAULT_COUNT0 + D.TRIG_MISSED])
            served[op] = (served[op], env.model.counts[D.TRIG_MISSED] - missed_before)
        snaps = len(env.model.snapshots)
        await env.wait_idle()
        await env.cycles(2 * gap)
        if len(env.model.snapshots) != snaps or env.model.active.periodic_en:
            env.error(f"period {period}: the timer not switched off by the COMMIT")
        env.figure(f"period {period} in ring mode, every fire in the first idle cycle: "
                   f"(cycles from posting to served, fires missed) REARM {served['rearm']}, "
                   f"chain test {served['test']}, COMMIT switching the timer off "
                   f"{served['commit']}; no snapshot after it")
        await env.command(D.CMD_CLEAR)
    env.finish("periodic_priority")


@cocotb.test()
async def sources_and_enables(dut):
    """trig_i ignored with trig_in_en clear; SW_TRIGGER always taken; trig_i and SW_TRIGGER
    in one cycle make one trigger of source TRIG_IN."""
    env = await setup(dut, "sources_and_enables")
    p = env.p
    await env.commit(D.make_config(p, trig_in_en=0))
    await env.trigger_pin()
    await env.cycles(40)
    await one_snapshot(env, "sw", "sw_with_trig_in_off")
    await env.commit(D.make_config(p, trig_in_en=1))
    # the SW_TRIGGER's S1 cycle is the handshake + 1; trig_i's flop cycle is the pin + 1
    env.post(True, D.REG_COMMAND, D.CMD_SW_TRIGGER)
    env.pulse_trig(env.cycle_no)
    await env.wait_idle()
    snap = env.model.snapshots[-1]
    await env.check_snapshot(snap, "both_sources")
    await env.read_many([p.MEM_BASE + 4 * snap.slot + 3])
    env.finish("sources_and_enables")


@cocotb.test()
async def reads_during_dump(dut):
    """Window reads during a dump return err (RD_HIST_RUNNING), status reads are served; a
    read beyond valid is RD_HIST_RANGE; the error log takes the first."""
    env = await setup(dut, "reads_during_dump")
    p = env.p
    await one_snapshot(env, "pin", "before")
    await env.command(D.CMD_CLEAR)
    await env.trigger_pin()
    for _ in range(40):
        env.post(False, p.MEM_BASE)
        env.post(False, D.REG_STATUS)
        await env.cycles(2)
    await env.wait_idle()
    await env.read_many([p.MEM_BASE + 4 * env.model.valid, p.MEM_BASE + p.SNAP_WORDS - 1,
                         D.REG_SERR_INFO, D.REG_SERR_ADDR, D.REG_SERR_TIME,
                         D.REG_SERR_TIME_HI])
    env.finish("reads_during_dump")


@cocotb.test()
async def commit_pending(dut):
    """A COMMIT during a dump is pending and lands in the first idle cycle; staged writes
    while pending are dropped and logged; CANCEL drops a pending commit."""
    env = await setup(dut, "commit_pending")
    p = env.p
    await env.trigger_pin()
    await env.cycles(5)
    await env.stage(D.make_config(p, select=0x5 & p.all_mask or 1))
    await env.command(D.CMD_COMMIT)
    await env.write(D.CFG_STAGED + D.CFG_SELECT, 0x3)
    await env.read_many([D.REG_COMMIT_STATUS, D.CFG_STAGED + D.CFG_SELECT, D.REG_SERR_INFO])
    await env.wait_idle()
    await env.read_many([D.REG_COMMIT_STATUS, D.REG_COMMIT_COUNT,
                         D.CFG_ACTIVE + D.CFG_SELECT])
    await one_snapshot(env, "pin", "after_pending")
    await env.trigger_pin()
    await env.cycles(5)
    await env.stage(D.make_config(p, select=p.all_mask))
    await env.command(D.CMD_COMMIT)
    await env.command(D.CMD_CANCEL)
    await env.wait_idle()
    await env.read_many([D.REG_COMMIT_STATUS, D.CFG_ACTIVE + D.CFG_SELECT])
    env.finish("commit_pending")


# -- a COMMIT landing next to a missed trigger -------------------------------------------------

# Offsets of the trigger's cycle from the landing cycle L, the gate's cycle pinned both ways.
LANDING_OFFSETS = (-2, -1, 0, 1, 2)
# Cycles around L in which trig_o and fault_o are checked against the worked-out values.
PIN_WINDOW = (-3, 9)


def landing_worked_out(variant: str, offset: int, old_en: int, new_en: int, landing: int):
    """Worked out from the specification (controller chapter, Triggers and Commit landing;
    register chapter, Fault codes; common status bank) for a trigger seen in cycle
    landing + offset, old_en active until the landing, new_en after it:
    (outcome, counted, trig_o high cycles, fault_o high cycles within the window).

    'idle': the COMMIT lands in its S1 cycle L, the mask unchanged: only L is missed (an
    earlier trigger is accepted and the COMMIT then waits; a later one is accepted after the
    landing). 'select': the same COMMIT also changes the mask, so the select pass from L + 1
    misses the later triggers too. 'pending': the COMMIT waits for a dump whose done cycle
    is L - 1: the triggers up to L are missed, the later ones accepted. A missed trigger of
    cycle X is decided in X under the copy active in X (old_en up to L), handed to the status
    bank in X + 1 and pulses trig_o in X + 2; the pin is masked by the copy active in each
    cycle, so it follows a landing at the end of L from L + 2."""
    seen = landing + offset
    missed = {"idle": offset == 0, "select": offset >= 0, "pending": offset <= 0}[variant]
    outcome = "missed" if missed else "accepted"
    decided_under = old_en if seen <= landing else new_en
    counted = missed and bool(decided_under >> D.TRIG_MISSED & 1)
    trig_high = [seen + 2] if counted else []
    fault_high = []
    if counted:
        for cycle in range(seen + 1, landing + PIN_WINDOW[1] - 1):
            pin_en = old_en if cycle <= landing else new_en
            if pin_en >> D.TRIG_MISSED & 1:
                fault_high.append(cycle + 1)
    return outcome, counted, trig_high, fault_high


def pin_cycles(env: TopEnv, landing: int, which: int) -> list:
    """Offsets from L of the window's cycles with trig_o (which 0) or fault_o (1) high."""
    low, high = PIN_WINDOW
    return [c - landing for c in range(landing + low, landing + high) if env.pins[c][which]]


async def landing_run(env: TopEnv, variant: str, offset: int, old_en: int, new_en: int) -> str:
    """From reset (old_en committed first unless it is the reset value): CLEAR, stage
    fault_en = new_en (and, for 'select', a new mask), the COMMIT with its S1 cycle L (for
    'pending' written during a dump whose done cycle is L - 1), trig_i high in
    L - 1 + offset; then the status bank's registers, trig_o and fault_o against the values
    worked out by hand. Returns a line for the figure."""
    p = env.p
    what = f"{variant} fault_en {old_en:#x} to {new_en:#x}, trigger in L{offset:+d}"
    await env.reset_in_operation(2)
    await env.cycles(2)
    if old_en != D.reset_config(p).fault_en:
        await env.write(D.CFG_STAGED + D.CFG_FAULT_EN, old_en)
        await env.command(D.CMD_COMMIT)
        await env.wait_idle()
    if variant == "pending":
        await env.trigger_pin()
        await env.cycles(5)
    await env.command(D.CMD_CLEAR)
    await env.write(D.CFG_STAGED + D.CFG_FAULT_EN, new_en)
    if variant == "select":
        await env.write(D.CFG_STAGED + D.CFG_SELECT, p.all_mask >> 1)
    if variant == "pending":
        landing = env.model.snap.done + 1
        await env.command(D.CMD_COMMIT)
        await env.cycle()
        if env.model.commit_state != D.COMMIT_PENDING:
            env.error(f"{what}: the model's COMMIT is not pending during the dump")
    else:
        landing = env.cycle_no + 3
    env.pulse_trig(landing - 1 + offset)
    if variant != "pending":
        while env.cycle_no < landing - 1:
            await env.cycle()
        env.post(True, D.REG_COMMAND, D.CMD_COMMIT)  # handshake in L - 1, S1 in L
    while env.cycle_no < landing + PIN_WINDOW[1]:
        await env.cycle()
    await env.wait_idle()
    regs = [D.REG_FAULT_COUNT0 + D.TRIG_MISSED, D.REG_FAULT_STICKY, D.REG_FV_INFO,
            D.REG_FV_SEEN, D.REG_FV_POS, D.REG_FV_TIME, D.REG_IRQ_PENDING, D.REG_STATUS,
            D.REG_COMMIT_STATUS, D.CFG_ACTIVE + D.CFG_FAULT_EN]
    values = [value for value, _ in await env.read_many(regs)]

    outcome, counted, trig_high, fault_high = landing_worked_out(variant, offset, old_en,
                                                                 new_en, landing)
    model = env.model
    seen = landing + offset
    got = [o for c, s, o in model.triggers if c == seen]
    env.expect(f"{what}: model outcome of the trigger", got, [outcome])
    if outcome == "missed" or variant == "pending":
        env.expect(f"{what}: model landing cycle", model.last_landing, landing)
    got = values[:4]
    want = [int(counted), (1 << D.TRIG_MISSED) if counted else 0,
            (D.TRIG_MISSED | 1 << 31) if counted else 0,
            (1 << D.SRC_TRIG_IN) if counted else 0]
    env.expect(f"{what}: REG_FAULT_COUNT2, REG_FAULT_STICKY, REG_FV_INFO, REG_FV_SEEN", got,
               want)
    env.expect(f"{what}: REG_CFG active fault_en", values[9], new_en)
    trig_seen = pin_cycles(env, landing, 0)
    fault_seen = pin_cycles(env, landing, 1)
    env.expect(f"{what}: trig_o high in L + these cycles", trig_seen,
               [c - landing for c in trig_high])
    env.expect(f"{what}: fault_o high in L + these cycles", fault_seen,
               [c - landing for c in fault_high])
    pulse = "".join(f" L{c:+d}" for c in trig_seen) or " none"
    return f"L{offset:+d} {outcome}: count {values[0]}, trig_o{pulse}"


async def landing_sweep(dut, case: str, variants) -> None:
    env = await setup(dut, case)
    for variant in variants:
        for old_en, new_en in ((0xF, 0xB), (0xB, 0xF)):
            lines = []
            for offset in LANDING_OFFSETS:
                lines.append(await landing_run(env, variant, offset, old_en, new_en))
            env.figure(f"{variant}, fault_en {old_en:#x} to {new_en:#x}, trigger seen in "
                       f"{'; '.join(lines)}")
    env.finish(case)


@cocotb.test()
async def landing_missed_trigger(dut):
    """A COMMIT landing in its S1 cycle L while idle, fault_en 0xF to 0xB and 0xB to 0xF
    (the mask unchanged, then also a new mask): the trigger missed in L is decided under the
    copy active in L, those missed from L + 1 under the landed one; trigger in L - 2 to
    L + 2; count, sticky bit, record, trig_o and fault_o."""
    await landing_sweep(dut, "landing_missed_trigger", ("idle", "select"))


@cocotb.test()
async def pending_missed_trigger(dut):
    """A COMMIT written during a dump, pending, landing in the first idle cycle L after it:
    the triggers missed up to L (the dump's last cycles, the landing cycle) are decided
    under the old copy; trigger in L - 2 to L + 2, both directions of fault_en."""
    await landing_sweep(dut, "pending_missed_trigger", ("pending",))


@cocotb.test()
async def fault_pin_at_landing(dut):
    """fault_o is masked by the active copy: with TRIG_MISSED's sticky bit set, a COMMIT
    landing in X that disables it leaves fault_o high in X + 1 and low from X + 2; one that
    enables it again leaves it low in X + 1 and high from X + 2."""
    env = await setup(dut, "fault_pin_at_landing")
    # a trigger accepted and one missed in its busy window: sticky bit 2, fault_o high
    trig = await env.trigger_pin()
    env.pulse_trig(trig + 5)
    await env.wait_idle()
    await env.read_many([D.REG_FAULT_STICKY, D.REG_STATUS])
    summary = []
    for fault_en, before in ((0xB, 1), (0xF, 0)):
        await env.write(D.CFG_STAGED + D.CFG_FAULT_EN, fault_en)
        landing = env.cycle_no + 1  # the COMMIT's handshake in this cycle, S1 in the next
        env.post(True, D.REG_COMMAND, D.CMD_COMMIT)
        await env.cycles(12)
        env.expect(f"fault_en {fault_en:#x}: model landing cycle", env.model.last_landing,
                   landing)
        got = [env.pins[c][1] for c in range(landing - 2, landing + 10)]
        want = [before] * 4 + [1 - before] * 8  # X - 2 .. X + 1, then X + 2 ..
        env.expect(f"fault_en {fault_en:#x}: fault_o in X - 2 .. X + 9", got, want)
        await env.read_many([D.REG_STATUS, D.REG_FAULT_STICKY])
        first = next((c - landing for c in range(landing, landing + 10)
                      if env.pins[c][1] != before), None)
        summary.append(f"COMMIT fault_en {fault_en:#x} landing in X: fault_o "
                       f"{'falls' if before else 'rises'} in X{first:+d}"
                       if first is not None else f"fault_en {fault_en:#x}: fault_o stays")
    env.figure(f"{'; '.join(summary)} (specified X+2)")
    env.finish("fault_pin_at_landing")


@cocotb.test()
async def chain_test(dut):
    """The chain-length test on the built chain: F = SEGMENTS, returned, pattern good; a
    test queued during a dump starts after it; a second write changes nothing."""
    env = await setup(dut, "chain_test", irq=1 << D.IRQ_TEST_DONE)
    p = env.p
    await env.write(D.REG_CHAIN_TEST, 1)
    await env.write(D.REG_CHAIN_TEST, 1)
    await env.wait_idle()
    value, _ = await env.read(D.REG_CHAIN_LEN)
    await env.trigger_pin()
    await env.write(D.REG_CHAIN_TEST, 1)
    await env.read_many([D.REG_STATUS])
    await env.wait_idle()
    await env.read_many([D.REG_CHAIN_LEN, D.REG_FAULT_STICKY, D.REG_STATUS])
    env.figure(f"length found {value & 0x7F} (specified SEGMENTS = {p.SEGMENTS}), returned "
               f"{value >> 8 & 1}, pattern {value >> 9 & 1}; tests {env.model.tests}")
    env.finish("chain_test")


@cocotb.test()
async def rearm_clear_time(dut):
    """REARM during a dump is queued and applied after it; CLEAR; a time-base load shows in
    the next snapshot header."""
    env = await setup(dut, "rearm_clear_time")
    p = env.p
    await env.trigger_pin()
    await env.cycles(3)
    await env.command(D.CMD_REARM)
    await env.read_many([D.REG_STATUS])
    await env.wait_idle()
    await env.read_many([D.REG_STATUS, D.REG_HIST_VALID, D.REG_SNAP_HELD])
    await env.write(D.REG_TIME_LOAD_LO, 0xFFFF_FF00)
    await env.write(D.REG_TIME_LOAD_HI, 0x1234_5678)
    await env.read_many([D.REG_TIMESTAMP, D.REG_TIMESTAMP_HI, D.REG_TIME_LOAD_LO])
    await one_snapshot(env, "pin", "after_time_load")
    await env.command(D.CMD_CLEAR)
    await env.read_many([D.REG_COMMIT_COUNT, D.REG_SERR_INFO, D.REG_FV_INFO])
    env.finish("rearm_clear_time")


@cocotb.test()
async def reset_in_operation(dut):
    """rst_ni in the middle of a dump and of a select pass: every control flop to reset,
    segments selected again, memory empty; snapshots work after it."""
    env = await setup(dut, "reset_in_operation")
    p = env.p
    await env.commit(D.make_config(p, select=1))
    await env.trigger_pin()
    await env.cycles(p.SEGMENTS + 20)
    await env.reset_in_operation(2)
    await env.cycles(2)
    await env.read_many([D.REG_STATUS, D.REG_HIST_VALID, D.CFG_ACTIVE + D.CFG_SELECT])
    await one_snapshot(env, "pin", "after_reset_1")
    env.post(True, D.CFG_STAGED + D.CFG_SELECT, 2 if p.SEGMENTS > 1 else 1)
    env.post(True, D.REG_COMMAND, D.CMD_COMMIT)
    await env.cycles(p.SEGMENTS // 2 + 3)
    await env.reset_in_operation(1)
    await env.cycles(2)
    await one_snapshot(env, "pin", "after_reset_2")
    env.finish("reset_in_operation")


@cocotb.test()
async def random_traffic(dut):
    """Long random run: triggers from every source at random times (many in busy windows),
    random commits (masks, lanes, modes, periods, some invalid), reads of every register and
    of the window at random, REARM, CLEAR, chain tests; every cycle against the model and
    every snapshot slot read back."""
    env = await setup(dut, "random_traffic", seed=9, irq=0x7F)
    p = env.p
    rng = random.Random(21)
    busy = p.done_after_trig_in(p.all_mask, p.CHAIN_W)
    regs = [D.REG_STATUS, D.REG_HIST_VALID, D.REG_HIST_WPTR, D.REG_HIST_TRIG,
            D.REG_COMMIT_STATUS, D.REG_FAULT_STICKY, D.REG_FAULT_COUNT0 + 2,
            D.REG_FAULT_COUNT0 + 3, D.REG_SNAP_HELD, D.REG_DUMP_CYCLES, D.REG_IRQ_PENDING,
            D.REG_FV_INFO, D.REG_CHAIN_LEN, D.REG_SEL_READBACK, D.REG_SERR_INFO]
    cycles = max(30 * busy, 8000)
    lanes_opts = [1 << k for k in range(D.log2(p.CHAIN_W) + 1)]
    done_seen = 0
    while env.cycle_no < cycles:
        if len(env.model.snapshots) > done_seen:
            done_seen = len(env.model.snapshots)
            # read the new snapshot at once, before the next dump can overwrite or refuse
            await env.check_snapshot(env.model.snapshots[-1], "random_traffic", allow_err=True)
            continue
        roll = rng.random()
        if roll < 0.02:
            env.pulse_trig(env.cycle_no + rng.randrange(1, 4))
        elif roll < 0.025:
            env.post(True, D.REG_COMMAND, D.CMD_SW_TRIGGER)
        elif roll < 0.028 and not env.queue:
            cfg = D.make_config(p, select=rng.randrange(0 if rng.random() < 0.1 else 1,
                                                        1 << p.SEGMENTS),
                                chain_w=rng.choice(lanes_opts + [3]),
                                stop_when_full=int(rng.random() < 0.3),
                                periodic_en=int(rng.random() < 0.3),
                                period=rng.choice([0, busy // 2, busy + 17, 2 * busy]))
            for offset, word in cfg.words().items():
                env.post(True, D.CFG_STAGED + offset, word)
            env.post(True, D.REG_COMMAND, D.CMD_COMMIT)
        elif roll < 0.10:
            env.post(False, rng.choice(regs))
        elif roll < 0.13:
            env.post(False, p.MEM_BASE + rng.randrange(4 * max(env.model.valid, 1) + 4))
        elif roll < 0.131:
            env.post(True, D.REG_COMMAND, D.CMD_REARM)
        elif roll < 0.132:
            env.post(True, D.REG_COMMAND, D.CMD_CLEAR)
        elif roll < 0.133:
            env.post(True, D.REG_CHAIN_TEST, 1)
        elif roll < 0.14:
            env.post(True, D.REG_IRQ_PENDING, rng.randrange(0x80))
        await env.cycle()
    await env.commit(D.make_config(p), wait_idle=False)
    await env.wait_idle()
    newest = {}
    for snap in env.model.snapshots:
        newest[snap.slot] = snap
    outcomes = {}
    for _, _, o in env.model.triggers:
        outcomes[o] = outcomes.get(o, 0) + 1
    env.figure(f"{env.cycle_no} cycles, {len(env.model.snapshots)} snapshots "
               f"({env.snapshots_read} read back whole, capture cycle found in "
               f"{env.snapshots_read - env.ambiguous_captures}), triggers {outcomes}, "
               f"{env.inexact_reads} reads not fixed by the specification")
    last = env.model.snapshots[-1] if env.model.snapshots else None
    if last is not None and last.epoch == env.model.empties and env.model.valid:
        await env.check_snapshot(last, "random_traffic")
    env.finish("random_traffic")
