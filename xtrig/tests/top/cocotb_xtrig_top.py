"""Top-level bench of xtrig_matrix: random event trains on every port and external input at
clock ratios from 1:4 to 4:1 and with drifting clocks, the model deciding delivered or merged
for every event, latencies against the targets; COMMIT under traffic; delays and one-shot;
the event log; COMMIT validation; register errors; port and matrix resets in operation."""

import os
import random

import cocotb

from cdc_bench import Mismatch, write_figures
from xtrig_cover import Cover
from xtrig_model import defs as D
from xtrig_top_env import CLK_PERIOD, TopEnv

PARAMS = D.Params.from_env(os.environ["XTRIG_PARAMS"])
FIGURES = os.environ.get("XTRIG_FIGURES")
COVER = Cover(PARAMS)
SYNC_PORTS = [k for k in range(PARAMS.PORTS) if not PARAMS.is_async(k)]
ASYNC_PORTS = [k for k in range(PARAMS.PORTS) if PARAMS.is_async(k)]
_started = []
# Added to every seed of the cases (0 in make test; other values for longer runs by hand).
SEED_OFFSET = int(os.environ.get("XTRIG_SEED_OFFSET", "0"))
# Log rounds of a random case: about 160 event cycles whatever LOG_DEPTH is.
ROUNDS = max(5, 160 // PARAMS.LOG_DEPTH)


def clock_sets(p: D.Params) -> dict:
    """Named clock assignments of the async ports: fixed ratios at the ends of 1:4 to 4:1,
    random ratios between, near 1:1, and drifting clocks that sweep the whole range."""
    rng = random.Random(seed_of(17))
    ports = [k for k in range(p.PORTS) if p.is_async(k)]
    sets = {"ends": {}, "between": {}, "drift": {}, "saturate": {}}
    for index, k in enumerate(ports):
        sets["saturate"][k] = ("fixed", 16)
        sets["ends"][k] = ("fixed", (8002, 502)[index % 2])
        lo, hi = ((1.3, 3.2), (0.3, 0.75))[index % 2]
        sets["between"][k] = ("fixed", int(CLK_PERIOD * rng.uniform(lo, hi)) // 2 * 2)
        sets["drift"][k] = ("drift", 1000 + 400 * index, 250, 4000)
    return sets


def seed_of(seed: int) -> int:
    return seed + 1000 * SEED_OFFSET


async def start(dut, clocks: dict, seed: int) -> TopEnv:
    env = TopEnv(dut, PARAMS, clocks, seed_of(seed))
    env.model.cover = COVER.sample
    await env.start(first=not _started)
    _started.append(1)
    return env


def sample_fates(env: TopEnv, set_name: str = None):
    for ev in env.model.all_events():
        side = "async" if ev.port in env.port_clock else "same"
        COVER.sample("fate", (side, ev.fate or "discarded"))
    if set_name is not None:
        for (cls, _, _) in env.latencies.rows:
            COVER.sample("path", (cls, set_name))


def random_config(p: D.Params, rng: random.Random, delays: bool = False,
                  oneshot: bool = False, gate: bool = False) -> D.Config:
    cfg = D.reset_config(p)
    mask = p.chan_mask()
    for k in range(p.PORTS):
        cfg.in_trig[k] = rng.getrandbits(8) & mask
        cfg.in_fault[k] = rng.getrandbits(8) & mask if rng.random() < 0.6 else 0
    for e in range(p.EXT_IN):
        cfg.ext_map[e] = rng.getrandbits(8) & mask
        cfg.ext_rise[e] = int(rng.random() < 0.8)
        cfg.ext_fall[e] = int(rng.random() < 0.5)
    for o in p.outputs():
        cfg.out_map[o] = rng.getrandbits(8) & mask
        cfg.out_delay[o] = rng.choice((0, 0, 1, 2, 5, 17)) if delays else 0
        cfg.out_oneshot[o] = int(oneshot and rng.random() < 0.3)
    cfg.gate = rng.getrandbits(8) & mask if gate and rng.random() < 0.5 else 0
    cfg.ext_filter = rng.choice((0, 1, 3))
    return cfg


def accounting(env: TopEnv, counters: dict, what: str) -> dict:
    """Every event the model saw is exactly one of delivered and merged (after drain, with no
    reset in between); the design's counters of each port add up to the events."""
    model = env.model
    totals = {"events": 0, "delivered": 0, "merged": 0}
    for k in range(env.p.PORTS):
        events = [ev for ev in model.all_events() if ev.port == k]
        fates = {}
        for ev in events:
            fates[ev.fate] = fates.get(ev.fate, 0) + 1
        if set(fates) - {"delivered", "merged"}:
            raise Mismatch(f"{what}: port {k} events neither delivered nor merged: {fates}")
        rtl = counters["in_trig"][k] + counters["in_fault"][k] + counters["in_merged"][k]
        if rtl != len(events):
            raise Mismatch(f"{what}: port {k}: {len(events)} events, the design counts "
                           f"{counters['in_trig'][k]} TRIG + {counters['in_fault'][k]} FAULT "
                           f"+ {counters['in_merged'][k]} merged = {rtl}")
        totals["events"] += len(events)
        totals["delivered"] += fates.get("delivered", 0)
        totals["merged"] += fates.get("merged", 0)
    return totals


def figures(name: str, env: TopEnv, extra: dict):
    fig = {"latency": env.latencies.by_class(), "pulses": env.pulses_seen}
    fig.update(extra)
    if FIGURES:
        write_figures(FIGURES, {name: fig})


async def random_traffic(dut, set_name: str, seed: int, rounds: int):
    p = PARAMS
    rng = random.Random(seed_of(seed))
    env = await start(dut, clock_sets(p)[set_name], seed)
    await env.write(D.REG_IRQ_ENABLE, 0x3F)
    cfg = random_config(p, rng, gate=set_name == "between")
    # Channel 0 joins every port to every port output, so that each path class is measured.
    for k in range(p.PORTS):
        cfg.in_trig[k] |= 1
        cfg.out_map[k] |= 1
    await env.commit(cfg)
    await env.write(D.REG_COMMAND, D.CMD_CLEAR)
    env.traffic(True)
    env.schedule_ext(rounds * 1_200_000)
    for round_index in range(rounds):
        await env.write(D.REG_COMMAND, D.CMD_REARM)
        await env.bench.run_until(lambda: env.model.log_state == D.FROZEN, limit_edges=100_000)
        await env.read(D.REG_STATUS)
        await env.read(D.REG_HIST_VALID)
        await env.read_log()
        if round_index % 2:
            await env.write(D.REG_SW_PULSE, rng.getrandbits(8))
        await env.read(D.REG_IRQ_PENDING)
        await env.write(D.REG_IRQ_PENDING, 0x3F)
    await env.drain()
    counters = await env.read_counters()
    env.check(set_name)
    totals = accounting(env, counters, set_name)
    sample_fates(env, set_name)
    dut._log.info("%s: %s; latency %s", set_name, totals, env.latencies.by_class())
    figures(f"random_{set_name}", env, totals)


@cocotb.test()
async def random_ends(dut):
    """Async ports at 1:4 and 4:1 (8002 ps and 502 ps against clk_i's 2000 ps)."""
    await random_traffic(dut, "ends", 101, ROUNDS)


@cocotb.test()
async def random_between(dut):
    """Async ports at random ratios between 1:1.3 and 1:3.2, and 1.3:1 and 3.3:1."""
    await random_traffic(dut, "between", 102, ROUNDS)


@cocotb.test()
async def random_drift(dut):
    """Async ports whose half-periods drift between 250 and 4000 ps (4:1 to 1:4)."""
    await random_traffic(dut, "drift", 103, ROUNDS)


# -- directed cases -------------------------------------------------------------------------------
def route(cfg: D.Config, src_port: int, chan: int, outputs, kind: int = D.KIND_TRIG):
    if kind == D.KIND_TRIG:
        cfg.in_trig[src_port] |= 1 << chan
    else:
        cfg.in_fault[src_port] |= 1 << chan
    for o in outputs:
        cfg.out_map[o] |= 1 << chan


async def pulse_at(env: TopEnv, port: int, cycles_apart=(), hold: int = 1):
    """Scripted TRIG pulses of a same-clock port: one now, then one after each gap."""
    script = [(1, 0)] * hold + [(0, 0)]
    for gap in cycles_apart:
        script += [(0, 0)] * max(gap - hold - 1, 0) + [(1, 0)] * hold + [(0, 0)]
    env.script[port] += script
    await env.bench.run_until(lambda: not env.script[port], limit_edges=200_000)


@cocotb.test()
async def identification_and_registers(dut):
    """Identification and parameter words, the reset configuration in both copies, every
    offset of the fixed page and of both configuration regions (unmapped ones return err),
    the log window while recording, bad writes of every kind, the slave error log, CANCEL,
    CLEAR, the time base load and the atomic 64-bit reads."""
    p = PARAMS
    env = await start(dut, clock_sets(p)["between"], 201)
    await env.write(D.REG_IRQ_ENABLE, 0x3F)
    for addr in range(0x80):
        await env.read(addr)
    for base in (D.CFG_STAGED, D.CFG_ACTIVE):
        for offset in range(0x100):
            await env.read(base + offset)
    for addr in (D.LOG_BASE, D.LOG_BASE + 8 * p.LOG_DEPTH - 1, D.LOG_BASE + 8 * p.LOG_DEPTH,
                 0x300, 0x0FFF, 0xFFFF):
        await env.read(addr)
    bad_writes = [(D.REG_MAGIC, 1), (D.REG_STATUS, 1), (0x07, 1), (0x7F, 1),
                  (D.CFG_ACTIVE + D.CFG_CTRL, 0), (D.CFG_ACTIVE + 0x0F, 0),
                  (D.CFG_STAGED + 0x0F, 0), (D.CFG_STAGED + D.CFG_IN_MAP0 + p.PORTS, 0),
                  (D.LOG_BASE, 0), (0x3000, 0), (D.REG_COMMAND, 0), (D.REG_COMMAND, 6),
                  (D.REG_COMMAND, 15), (D.REG_IN_COUNT0, 0)]
    for index, (addr, data) in enumerate(bad_writes):
        await env.write(addr, data)
        if index in (0, 5):
            for reg in (D.REG_SERR_INFO, D.REG_SERR_ADDR, D.REG_SERR_TIME, D.REG_SERR_TIME_HI,
                        D.REG_IRQ_PENDING):
                await env.read(reg)
    await env.write(D.REG_COMMAND, D.CMD_CANCEL)
    await env.read(D.REG_COMMIT_STATUS)
    await env.write(D.REG_COMMAND, D.CMD_CLEAR)
    await env.read(D.REG_SERR_INFO)
    await env.write(D.REG_IRQ_PENDING, 0x3F)
    await env.read(D.REG_IRQ_PENDING)
    # Time base: load, then atomic reads of the low and high words.
    await env.write(D.REG_TIME_LOAD_LO, 0xFFFF_FFF0)
    await env.write(D.REG_TIME_LOAD_HI, 0x0000_0012)
    for _ in range(3):
        await env.read(D.REG_TIMESTAMP)
        await env.cycles(5)
        await env.read(D.REG_TIMESTAMP_HI)
    await env.read(D.REG_TIME_LOAD_LO)
    # Writable words read back.
    await env.write(D.REG_IRQ_ENABLE, 0x15)
    await env.read(D.REG_IRQ_ENABLE)
    await env.write(D.REG_SW_PULSE, 0)
    await env.write(D.REG_FAULT_STICKY, 0xF)
    await env.cycles(4)
    env.check("identification_and_registers")


@cocotb.test()
async def sw_pulses_and_ext_inputs(dut):
    """SW_PULSE (bits at and above CHANNELS ignored) and SW_TRIGGER through the gate to an
    output; external inputs with filters 0, 2 and 9: glitches shorter than the filter are
    ignored, rising and falling edges by their enables."""
    p = PARAMS
    env = await start(dut, clock_sets(p)["between"], 202)
    cfg = D.reset_config(p)
    outs = p.outputs()
    for index, o in enumerate(outs):
        cfg.out_map[o] = 1 << (index % p.CHANNELS)
    await env.commit(cfg)
    for value in (0x01, 0xFF, 1 << (p.CHANNELS - 1), 0):
        await env.write(D.REG_SW_PULSE, value)
        await env.cycles(3)
    await env.write(D.REG_COMMAND, D.CMD_SW_TRIGGER)
    await env.cycles(3)
    cfg.gate = 0x1
    await env.commit(cfg)
    await env.write(D.REG_SW_PULSE, 0xFF)
    await env.write(D.REG_COMMAND, D.CMD_SW_TRIGGER)
    await env.cycles(3)
    for e in range(p.EXT_IN):
        for filt, rise, fall in ((0, 1, 0), (2, 1, 1), (9, 0, 1), (0, 1, 1)):
            cfg = D.reset_config(p)
            cfg.ext_filter = filt
            cfg.ext_map[e] = 1 << (e % p.CHANNELS)
            cfg.ext_rise[e] = rise
            cfg.ext_fall[e] = fall
            cfg.out_map[outs[0]] = cfg.ext_map[e]
            await env.commit(cfg)
            now = env.bench.now
            # Widths around the filter's (F + 1) cycles, in ps: below, at and above.
            level = env.ext[e]
            time = now + 3000
            for width_cycles in (1, filt, filt + 1, filt + 3, 0.3, filt + 2):
                width = int(width_cycles * CLK_PERIOD) + 700
                level ^= 1
                env.timeline.add_event(time, "ext", (e, level))
                time += width
                level ^= 1
                env.timeline.add_event(time, "ext", (e, level))
                time += (filt + 6) * CLK_PERIOD
            await env.bench.run_until(lambda: env.bench.now > time + 10 * CLK_PERIOD,
                                      limit_edges=200_000)
        await env.read(D.REG_STATUS)
    await env.cycles(6)
    env.check("sw_pulses_and_ext_inputs")


@cocotb.test()
async def commit_under_traffic(dut):
    """COMMIT after COMMIT during dense events on every port, alternating two configurations
    A and B whose mixes would drive no output (A: every TRIG to channel 0, channel 0 to output
    a; B: every TRIG to channel 1, channel 1 to output b, channel 0 nowhere): every output is
    compared with the model, which applies one configuration per cycle."""
    p = PARAMS
    rng = random.Random(seed_of(203))
    env = await start(dut, clock_sets(p)["between"], 203)
    outs = p.outputs()
    out_a, out_b = outs[0], outs[-1]
    cfgs = []
    for chan, out in ((0, out_a), (1 % p.CHANNELS, out_b)):
        cfg = D.reset_config(p)
        for k in range(p.PORTS):
            cfg.in_trig[k] = 1 << chan
        cfg.out_map[out] = 1 << chan
        cfgs.append(cfg)
    await env.commit(cfgs[0])
    for k in range(p.PORTS):
        env.trains[k][0].mean_gap = 3
        env.trains[k][0].burst = 0.5
    env.traffic(True)
    offsets = [D.CFG_IN_MAP0 + k for k in range(p.PORTS)] + [D.out_cfg_offset(out_a),
                                                             D.out_cfg_offset(out_b)]
    for index in range(40):
        await env.commit(cfgs[(index + 1) % 2], offsets)
        await env.cycles(rng.randint(0, 6))
    await env.drain()
    await env.read_counters()
    env.check("commit_under_traffic")
    if env.pulses_seen < 10:
        raise Mismatch(f"commit_under_traffic: only {env.pulses_seen} output pulses")
    # A mix would show in the last cycle under the old set or the first under the new one:
    # count the landings with a port event in one of them.
    event_cycles = {n for n, _ in env.model.map_events}
    tested = sum(1 for t in env.model.landings[1:] if t in event_cycles or t + 1 in event_cycles)
    dut._log.info("commit_under_traffic: %d of %d landings with an event at the edge",
                  tested, len(env.model.landings) - 1)
    figures("commit_under_traffic", env, {"landings": len(env.model.landings) - 1,
                                          "landings_with_event": tested})
    if tested < 10:
        raise Mismatch(f"commit_under_traffic: only {tested} landings met an event")


@cocotb.test()
async def delays_and_oneshot(dut):
    """Delays 0, 1, 2, 7 and 255 on a same-clock output and on the others: a second request
    in the delay (its arrival cycle included) merged, the next one launched; a COMMIT of a new
    DELAY while one runs (it completes as launched); ONESHOT blocking until REARM, REARM in
    the cycle of a request; an async output's pending arrival absorbing the next one."""
    p = PARAMS
    env = await start(dut, clock_sets(p)["between"], 204)
    src = SYNC_PORTS[0]
    outs = p.outputs()
    for delay in (0, 1, 2, 7, 255):
        cfg = D.reset_config(p)
        route(cfg, src, 0, outs)
        for o in outs:
            cfg.out_delay[o] = delay
        await env.commit(cfg)
        await pulse_at(env, src, (delay, 2, max(delay, 2) + 1, 2))
        await env.cycles(delay + 30)
        for j in range(p.PORTS):
            await env.read(D.REG_OUT_COUNT0 + j)
    # A COMMIT of a shorter delay while a long one runs.
    cfg = D.reset_config(p)
    route(cfg, src, 0, outs)
    for o in outs:
        cfg.out_delay[o] = 50
    await env.commit(cfg)
    await pulse_at(env, src)
    await env.cycles(5)
    for o in outs:
        cfg.out_delay[o] = 2
    await env.commit(cfg)
    await env.cycles(60)
    await pulse_at(env, src, (4,))
    await env.cycles(30)
    # ONESHOT on every output: the first request launches, later ones are blocked.
    cfg = D.reset_config(p)
    route(cfg, src, 0, outs)
    for o in outs:
        cfg.out_oneshot[o] = 1
        cfg.out_delay[o] = 3 if o == outs[-1] else 0
    await env.commit(cfg)
    await pulse_at(env, src, (3, 10))
    await env.cycles(30)
    await env.read(D.REG_ONESHOT_SPENT)
    # REARM in the S1 cycle that is also the map stage of a request: rule 2 does not block it.
    env.script[src] += [(1, 0), (0, 0)]
    env.present_next(True, D.REG_COMMAND, D.CMD_REARM)
    await env.cycles(30)
    await env.read(D.REG_ONESHOT_SPENT)
    await pulse_at(env, src)
    await env.cycles(30)
    await env.write(D.REG_COMMAND, D.CMD_REARM)
    await env.read(D.REG_ONESHOT_SPENT)
    # Dense requests with delay 0 into async outputs: arrivals wait in the pending bit and
    # absorb the next ones.
    cfg = D.reset_config(p)
    route(cfg, src, 0, outs)
    await env.commit(cfg)
    await pulse_at(env, src, (2, 2, 2, 2, 3, 2, 2, 5, 2, 2, 2))
    await env.cycles(80)
    await env.read_counters()
    env.check("delays_and_oneshot")


@cocotb.test()
async def log_freeze_and_full(dut):
    """LOG_FREEZE 0, 3 and LOG_DEPTH - 1: reads of the window while RECORDING and POST are
    err, the log freezes after the programmed count, entries read back, a read at the valid
    count is err, event cycles while FROZEN raise LOG_FULL and LOG_LOST; first-event times
    per port after CLEAR; REARM with an event in its cycle (entry 0 of the new log)."""
    p = PARAMS
    rng = random.Random(seed_of(205))
    env = await start(dut, clock_sets(p)["between"], 205)
    await env.write(D.REG_IRQ_ENABLE, 0x3F)
    cfg = random_config(p, rng)
    for freeze in (0, 3, p.LOG_DEPTH - 1):
        cfg.log_freeze = freeze
        await env.commit(cfg)
        await env.write(D.REG_COMMAND, D.CMD_CLEAR)
        await env.write(D.REG_COMMAND, D.CMD_REARM)
        await env.read(D.LOG_BASE)
        for k in range(p.PORTS):
            await env.read(D.REG_FIRST_TIME_LO0 + k)
        await env.read(D.REG_FIRST_VALID)
        env.traffic(True)
        await env.bench.run_until(lambda: env.model.log_state != D.RECORDING,
                                  limit_edges=100_000)
        await env.read(D.LOG_BASE + 1)
        await env.bench.run_until(lambda: env.model.log_state == D.FROZEN, limit_edges=100_000)
        for reg in (D.REG_STATUS, D.REG_HIST_VALID, D.REG_HIST_WPTR, D.REG_HIST_TRIG,
                    D.REG_IRQ_PENDING):
            await env.read(reg)
        await env.read_log()
        await env.read(D.LOG_BASE + D.ENTRY_WORDS * len(env.model.log))
        await env.cycles(30)
        for reg in (D.REG_STATUS, D.REG_FAULT_STICKY, D.REG_FV_INFO, D.REG_FV_TIME,
                    D.REG_FV_TIME_HI, D.REG_FAULT_COUNT0, D.REG_FIRST_VALID):
            await env.read(reg)
        for k in range(p.PORTS):
            await env.read(D.REG_FIRST_TIME_LO0 + k)
            await env.read(D.REG_FIRST_TIME_HI)
        await env.write(D.REG_FAULT_STICKY, 0x1)
        await env.read(D.REG_FAULT_STICKY)
        await env.drain()
        await env.write(D.REG_IRQ_PENDING, 0x3F)
    # REARM in the map stage of an event: that event is entry 0 of the new log.
    cfg.log_freeze = 2
    await env.commit(cfg)
    src = SYNC_PORTS[0]
    env.script[src] += [(1, 0), (0, 0)]
    env.present_next(True, D.REG_COMMAND, D.CMD_REARM)
    await env.cycles(10)
    await pulse_at(env, src, (4, 4))
    await env.cycles(10)
    await env.read(D.REG_HIST_VALID)
    await env.read_log()
    # CLEAR in the map stage of an event: the event's first-event time is kept.
    env.script[src] += [(1, 0), (0, 0)]
    env.present_next(True, D.REG_COMMAND, D.CMD_CLEAR)
    await env.cycles(6)
    await env.read(D.REG_FIRST_VALID)
    await env.read(D.REG_FIRST_TIME_LO0 + src)
    await env.read(D.REG_FIRST_TIME_HI)
    await env.read(D.REG_IN_COUNT0 + src)
    env.check("log_freeze_and_full")


@cocotb.test()
async def commit_validation(dut):
    """Each rejection reason, several at once (the lowest reported): REJECTED, the staged
    word as written, the active copy unchanged and still routing events; CLEAR of the reject
    error; then a valid COMMIT lands."""
    p = PARAMS
    env = await start(dut, clock_sets(p)["between"], 206)
    await env.write(D.REG_IRQ_ENABLE, 0x3F)
    src = SYNC_PORTS[0]
    outs = p.outputs()
    good = D.reset_config(p)
    route(good, src, 0, outs)
    await env.commit(good)
    high = 1 << p.CHANNELS if p.CHANNELS < 8 else 0
    variants = []
    for o in (outs[0], outs[-1]):
        variants.append([(D.out_cfg_offset(o), D.cfg_word(good, D.out_cfg_offset(o)) | 256)])
        variants.append([(D.out_cfg_offset(o), D.cfg_word(good, D.out_cfg_offset(o)) | 511)])
    if high:
        variants.append([(D.CFG_CTRL, D.cfg_word(good, D.CFG_CTRL) | (high << 8))])
        variants.append([(D.CFG_IN_MAP0 + src, high)])
        variants.append([(D.CFG_IN_MAP0 + p.PORTS - 1, high << 8)])
        for e in range(p.EXT_IN):
            variants.append([(D.CFG_EXT_CFG0 + e, high | (1 << 16))])
        variants.append([(D.out_cfg_offset(outs[-1]), high << 16)])
    ctrl = D.cfg_word(good, D.CFG_CTRL) & ~(0xFF << 16)
    variants.append([(D.CFG_CTRL, ctrl | (p.LOG_DEPTH << 16))])
    variants.append([(D.CFG_CTRL, ctrl | (0xFF << 16))])
    several = [(D.CFG_CTRL, ctrl | (p.LOG_DEPTH << 16) | (high << 8)),
               (D.out_cfg_offset(outs[0]), 300)]
    variants.append(several)
    variants.append(several[:1])
    for variant in variants:
        for offset, word in variant:
            await env.write(D.CFG_STAGED + offset, word)
        await env.write(D.REG_COMMAND, D.CMD_COMMIT)
        await env.read(D.REG_COMMIT_STATUS)
        for offset, _ in variant:
            await env.read(D.CFG_STAGED + offset)
            await env.read(D.CFG_ACTIVE + offset)
        await pulse_at(env, src)
        await env.cycles(6)
        # Back to the valid staged copy.
        for offset, _ in variant:
            await env.write(D.CFG_STAGED + offset, D.cfg_word(good, offset))
    await env.read(D.REG_IRQ_PENDING)
    await env.write(D.REG_COMMAND, D.CMD_CLEAR)
    await env.read(D.REG_COMMIT_STATUS)
    await env.write(D.REG_COMMAND, D.CMD_COMMIT)
    await env.read(D.REG_COMMIT_STATUS)
    await env.read(D.REG_COMMIT_COUNT)
    await pulse_at(env, src)
    await env.cycles(6)
    env.check("commit_validation")


async def port_resets(dut, seed: int, short: bool):
    """port_rst_ni of one async port at random times (not on an edge) while the others run:
    no hang, no duplicate, every event delivered, merged or discarded as the reset table of
    the specification gives; PORT_UP in STATUS; afterwards every new event arrives. `short`:
    pulses of 1 to 5 port cycles, some shorter than a clk_i period; else at least 3 clk_i
    periods long."""
    p = PARAMS
    if not ASYNC_PORTS:
        return
    rng = random.Random(seed_of(seed))
    env = await start(dut, clock_sets(p)["between"], seed)
    cfg = random_config(p, rng)
    for o in p.outputs():
        cfg.out_map[o] |= 1
    for k in range(p.PORTS):
        cfg.in_trig[k] |= 1
    await env.commit(cfg)
    env.traffic(True)
    for index in range(48):
        if index == 24:
            # Second half: delays on every output, so that resets meet running delays.
            for o in p.outputs():
                cfg.out_delay[o] = rng.choice((1, 3, 6))
            await env.commit(cfg)
        k = ASYNC_PORTS[index % len(ASYNC_PORTS)]
        period = env.timeline.clocks[f"p{k}"].nominal_period()
        # Every other reset aims at a state of the reset table: events pending in the front
        # end, a transfer in flight, an output waiting in its pending bit or delay.
        port = env.model.ports[k]
        # A transfer just launched (no clk_i edge before the reset: discarded) or already
        # seen by the first synchronizer flop (delivered).
        aims = [lambda: port.pend, lambda: port.cross_in.req and not port.cross_in.ack,
                lambda: (port.cross_in.req and port.cross_in.req_s.first
                         and not port.cross_in.req_s.q),
                lambda: env.model.outs[k].opend, lambda: env.model.outs[k].timer,
                lambda: port.trig_o]
        aim = aims[(index // 2) % len(aims)] if index % 2 else None
        if aim is not None:
            await env.bench.run_until(aim, limit_edges=20_000, must=False)
        when = env.bench.now + (1 if aim is not None else rng.randint(1, 3 * period))
        if short:
            cycles = rng.randint(1, 5)
        else:
            cycles = -(-3 * CLK_PERIOD // period) + rng.randint(0, 3)
        env.timeline.add_event(when, "port_rst", (k, cycles))
        await env.cycles(rng.randint(2, 8))
        await env.read(D.REG_STATUS)
        await env.cycles(rng.randint(10, 60))
        await env.read(D.REG_STATUS)
    await env.drain()
    counters = await env.read_counters()
    env.check("port_reset_in_operation")
    model = env.model
    for k in range(p.PORTS):
        events = [ev for ev in model.all_events() if ev.port == k]
        counted = sum(1 for ev in events if ev.fate in ("delivered", "merged"))
        rtl = counters["in_trig"][k] + counters["in_fault"][k] + counters["in_merged"][k]
        if rtl != counted:
            raise Mismatch(f"port reset: port {k}: {counted} events delivered or merged, the "
                           f"design counts {rtl}")
        if k not in env.port_clock and counted != len(events):
            raise Mismatch(f"port reset: same-clock port {k} lost events")
    for k in ASYNC_PORTS:
        env.tables[k].check(f"port reset: port {k}")
    sample_fates(env)
    fates = {}
    for ev in model.all_events():
        fates[ev.fate or "discarded"] = fates.get(ev.fate or "discarded", 0) + 1
    figures("port_reset_short_pulse" if short else "port_reset_in_operation", env,
            {"fates": fates, "resets": 48})
    # No hang: after the last reset every event arrives.
    before = {id(ev) for ev in model.all_events()}
    env.traffic(True)
    await env.cycles(400)
    await env.drain()
    await env.read_counters()
    env.check("port_reset_in_operation, after")
    late = [ev for ev in model.all_events() if id(ev) not in before]
    if not late or any(ev.fate not in ("delivered", "merged") for ev in late):
        raise Mismatch("port reset: events after the last reset not all delivered or merged")


@cocotb.test()
async def port_reset_in_operation(dut):
    await port_resets(dut, 207, short=False)


@cocotb.test()
async def port_reset_short_pulse(dut):
    await port_resets(dut, 207, short=True)


# -- a pin held high across a short port reset ----------------------------------------------------
HELD_PERIODS = (500, 1000, 4000, 8000)  # 4:1, 2:1, 1:2, 1:4 against clk_i's 2000 ps
HELD_WIDTHS = (100, 1000, 3000, 4000)  # ps
HELD_PHASES = (1, 650, 1300, 1950)  # ps after a clk_i rising edge


async def port_pulse(env: TopEnv, k: int, width: int, phase: int, held=None):
    """port_rst_ni[k] low for `width` ps from `phase` ps after the next clk_i rising edge;
    returns when port k is up again and its domain out of reset."""
    count = env.bench.rise_count["clk"]
    await env.bench.run_until(lambda: env.bench.rise_count["clk"] > count, limit_edges=200)
    rise = env.timeline.clocks["clk"].rises[-1]
    env.timeline.add_event(rise + phase, "port_pulse", (k, width, held))
    await env.bench.run_until(lambda: env.bench.now > rise + phase + width, limit_edges=5000)
    port = env.model.ports[k]
    if not await env.bench.run_until(lambda: port.prst.q and env.model.up(k),
                                     limit_edges=5000, must=False):
        raise Mismatch(f"port {k} not up again after a {width} ps reset")


def in_count(model, k: int) -> int:
    return model.in_trig[k] + model.in_fault[k] + model.in_merged[k]


async def held_pin_top(env: TopEnv, k: int, kind: int, width: int, phase: int, case: str):
    """The pin high, its event delivered and the crossings idle; a pulse; exactly one event
    after it, delivered once: the model's IN_COUNT grows by one and the design's IN_COUNT
    read equals the model's."""
    model = env.model
    port = model.ports[k]
    rise = len(port.events)
    env.hold[k][kind] = 1
    if not await env.bench.run_until(lambda: len(port.events) > rise and port.events[-1].fate
                                     and env.idle_crossings(), limit_edges=50_000, must=False):
        raise Mismatch(f"{case}: the pin's event before the reset not delivered")
    before = len(port.events)
    counted = in_count(model, k)
    await port_pulse(env, k, width, phase, (kind, case))
    if not await env.bench.run_until(lambda: len(port.events) > before and port.events[-1].fate
                                     and env.idle_crossings(), limit_edges=50_000, must=False):
        raise Mismatch(f"{case}: no event delivered after the reset: "
                       f"{[(ev.kind, ev.fate) for ev in port.events[before:]]}")
    await env.cycles(4)
    new = port.events[before:]
    if len(new) != 1 or new[0].kind != kind or new[0].fate != "delivered":
        raise Mismatch(f"{case}: model events after the reset "
                       f"{[(ev.kind, ev.fate) for ev in new]}, one delivered expected")
    if in_count(model, k) != counted + 1:
        raise Mismatch(f"{case}: the model counts {in_count(model, k) - counted} events")
    word, _ = await env.read(D.REG_IN_COUNT0 + k)
    want = model.in_trig[k] | (model.in_fault[k] << 16)
    if word != want:
        raise Mismatch(f"{case}: IN_COUNT {word:#x}, model {want:#x}")
    env.hold[k][kind] = 0
    await env.cycles(3)
    if env.errors:
        raise Mismatch(f"{case}: {len(env.errors)} mismatches, first: {env.errors[0]}")


def held_config(p: D.Params) -> D.Config:
    """Both kinds of every async port to channel 0, and channel 0 to every output."""
    cfg = D.reset_config(p)
    for k in ASYNC_PORTS:
        route(cfg, k, 0, [], D.KIND_TRIG)
        route(cfg, k, 0, [], D.KIND_FAULT)
    for o in p.outputs():
        cfg.out_map[o] |= 1
    return cfg


@cocotb.test()
async def port_reset_held_pin(dut):
    """A pin of an async port held high across a short port reset: port clocks 500, 1000,
    4000 and 8000 ps, pulses of 100, 1000, 3000 and 4000 ps at several phases against clk_i;
    the event when the domain leaves reset is delivered exactly once (model, IN_COUNT and
    every output in lockstep); then random pulses (50 ps to 20 ns, random phase) during
    traffic at 1:4 and 4:1, half of them with a pin held high: every event has the fate its
    row of the reset table gives, and the design's counters add up."""
    p = PARAMS
    if not ASYNC_PORTS:
        return
    resets = 0
    fates = {}
    for set_index in range(len(HELD_PERIODS)):
        clocks = {k: ("fixed", HELD_PERIODS[(set_index + i) % len(HELD_PERIODS)])
                  for i, k in enumerate(ASYNC_PORTS)}
        env = await start(dut, clocks, 220 + set_index)
        await env.commit(held_config(p))
        env.hold = {k: [0, 0] for k in ASYNC_PORTS}
        await env.cycles(8)
        await env.bench.run_until(env.idle_crossings, limit_edges=50_000)
        for w_index, width in enumerate(HELD_WIDTHS):
            for i, k in enumerate(ASYNC_PORTS):
                kind = (w_index + i + set_index) % 2
                phase = HELD_PHASES[(w_index + i + set_index) % len(HELD_PHASES)]
                case = (f"port {k} at {clocks[k][1]} ps, pulse {width} ps at +{phase} ps, "
                        f"{('trig', 'fault')[kind]} held")
                await held_pin_top(env, k, kind, width, phase, case)
                resets += 1
        env.check("port_reset_held_pin")
        for k in ASYNC_PORTS:
            for fate, count in env.tables[k].check(f"port_reset_held_pin port {k}").items():
                fates[fate] = fates.get(fate, 0) + count
    # Random sweep at 4:1 and 1:4.
    sweeps = 2 if len(ASYNC_PORTS) == 1 else 1
    for sweep in range(sweeps):
        rng = random.Random(seed_of(230 + sweep))
        clocks = {k: ("fixed", (500, 8000)[(i + sweep) % 2]) for i, k in enumerate(ASYNC_PORTS)}
        env = await start(dut, clocks, 230 + sweep)
        await env.commit(random_config(p, rng))
        env.traffic(True)
        env.hold = {k: [None, None] for k in ASYNC_PORTS}
        for step in range(24):
            await env.cycles(rng.randint(3, 30))
            k = rng.choice(ASYNC_PORTS)
            width = int(50 * 400 ** rng.random())
            phase = rng.randint(1, CLK_PERIOD - 1)
            kind = rng.randint(0, 1) if step % 2 else None
            case = f"sweep port {k} at {clocks[k][1]} ps, {width} ps at +{phase} ps"
            if kind is not None:
                env.hold[k][kind] = 1
                await env.bench.run_for(f"p{k}", rng.randint(0, 6))
            await port_pulse(env, k, width, phase, None if kind is None else (kind, case))
            if kind is not None:
                port = env.model.ports[k]
                since = env.tables[k].held[-1][1]

                def held_event_fated():
                    after = [ev for ev in port.events[since:] if ev.kind == kind]
                    return bool(after) and after[0].fate is not None

                if not await env.bench.run_until(held_event_fated, limit_edges=50_000,
                                                 must=False):
                    raise Mismatch(f"{case}: the held pin's event never delivered")
                await env.bench.run_for(f"p{k}", rng.randint(0, 6))
                env.hold[k][kind] = None
            resets += 1
        await env.drain()
        counters = await env.read_counters()
        env.check("port_reset_held_pin, sweep")
        for k in range(p.PORTS):
            events = [ev for ev in env.model.all_events() if ev.port == k]
            counted = sum(1 for ev in events if ev.fate in ("delivered", "merged"))
            rtl = counters["in_trig"][k] + counters["in_fault"][k] + counters["in_merged"][k]
            if rtl != counted:
                raise Mismatch(f"sweep: port {k}: {counted} events delivered or merged, the "
                               f"design counts {rtl}")
            if k in env.tables:
                for fate, count in env.tables[k].check(f"sweep port {k}").items():
                    fates[fate] = fates.get(fate, 0) + count
            elif counted != len(events):
                raise Mismatch(f"sweep: same-clock port {k} lost events")
    figures("port_reset_held_pin", env, {"fates": fates, "resets": resets})


@cocotb.test()
async def matrix_reset_in_operation(dut):
    """rst_ni at random times during traffic (pins high at the release are events): the
    whole matrix restarts, accounting starts again, and traffic runs on."""
    p = PARAMS
    rng = random.Random(seed_of(208))
    env = await start(dut, clock_sets(p)["drift"], 208)
    for round_index in range(3):
        cfg = random_config(p, rng, delays=True, oneshot=True)
        await env.commit(cfg)
        env.traffic(True)
        env.schedule_ext(300_000)
        await env.cycles(rng.randint(50, 150))
        when = env.bench.now + rng.randint(1, CLK_PERIOD - 1)
        env.timeline.add_event(when, "rst", rng.randint(1, 4))
        await env.bench.run_until(lambda: env.rst_release_at is None and env.model.rst,
                                  limit_edges=100_000)
        await env.cycles(rng.randint(3, 30))
    await env.drain()
    await env.commit(random_config(p, rng))
    await env.write(D.REG_COMMAND, D.CMD_CLEAR)
    env.model.sc_events = []
    for port in env.model.ports.values():
        port.events = []
    env.traffic(True)
    await env.cycles(300)
    await env.drain()
    counters = await env.read_counters()
    env.check("matrix_reset_in_operation")
    accounting(env, counters, "matrix reset")


@cocotb.test()
async def merge_saturation(dut):
    """Async ports at 128 times clk_i's frequency (16 ps, far beyond the targeted ratios) with
    both kinds pulsing every other cycle: merged counts reach 255, MERGE_SAT and IN_MERGED
    raise their sticky bits, counters and first-violation record, in lockstep with the model
    (the accounting of a saturated port is no longer exact, as specified)."""
    p = PARAMS
    if not ASYNC_PORTS:
        return
    env = await start(dut, clock_sets(p)["saturate"], 210)
    await env.write(D.REG_IRQ_ENABLE, 0x3F)
    for k in ASYNC_PORTS:
        for train in env.trains[k]:
            train.kind = "pulse"
            train.mean_gap = 1
            train.burst = 1.0
            train.long_high = 0.0
    env.traffic(True, ASYNC_PORTS)
    target = env.bench.rise_count["clk"] + 30
    await env.bench.run_until(lambda: env.bench.rise_count["clk"] >= target,
                              limit_edges=200_000)
    env.traffic(False)
    await env.bench.run_until(env.idle_crossings, limit_edges=400_000)
    for reg in (D.REG_FAULT_STICKY, D.REG_FV_INFO, D.REG_STATUS, D.REG_IRQ_PENDING,
                D.REG_FAULT_COUNT0 + D.F_MERGE_SAT, D.REG_FAULT_COUNT0 + D.F_IN_MERGED):
        await env.read(reg)
    for k in range(0, p.PORTS, 2):
        await env.read(D.REG_IN_MERGED0 + k // 2)
    env.check("merge_saturation")
    if not env.model.fault_counts[D.F_MERGE_SAT]:
        raise Mismatch("merge_saturation: no transfer with a saturated count")


@cocotb.test()
async def cover_points(dut):
    """Every cover point bin of this build was hit by the cases before."""
    missing = COVER.missing()
    dut._log.info("cover points: %s", COVER.summary())
    if FIGURES:
        write_figures(FIGURES, {"cover": COVER.summary(), "cover_missing": [str(m) for m in
                                                                            missing]})
    if missing:
        raise Mismatch(f"{len(missing)} empty cover bins: {missing[:8]}")
