"""snap_ctrl unit bench: the controller alone, the chain played by the bench with flop-level
segment models. Besides the block model's outputs and responses, every cycle's chain_ctl_o
and chain_head_o are checked against the passes' token schedule (capture token in A + 1
with cnt SEGMENTS - 1, DUMP, SELECT and TEST tokens, head beats); the bench also breaks the
chain's token wire and corrupts beats, which a chain of snap_seg cannot do."""

import json
import os
import random

import cocotb

from snap_env.env import Env
from snap_model import defs as D
from snap_model.bits import mask
from snap_model.block import ABANDON_WINDOW, abandon_outcome
from snap_model.chain import Chain, SegChain, Token

WIDTHS = [12, 40, 3, 64]
_SPEC = json.loads(os.environ.get("SNAP_PARAMS", "null")) or {
    "SEGMENTS": 4, "CHAIN_W": 4, "SEG_W_TAB": WIDTHS, "SNAP_WORDS": 64}
P = D.Params.make(segments=_SPEC["SEGMENTS"], chain_w=_SPEC["CHAIN_W"],
                  widths=_SPEC["SEG_W_TAB"], ids=[0x71 + i for i in range(_SPEC["SEGMENTS"])],
                  snap_words=_SPEC["SNAP_WORDS"])


class CtrlEnv(Env):
    def __init__(self, dut, seed: int, segs=None):
        """segs: the chain the bench plays, tail first (default: the expected one)."""
        segs = segs or [(P.SEG_W_TAB[i], P.SEG_ID_TAB[i]) for i in range(P.SEGMENTS)]
        super().__init__(dut, P, Chain(segs, P.CHAIN_W), seed=seed)
        self.flops = SegChain(list(reversed(segs)), P.CHAIN_W)  # first (head side) to last
        self.cur_data = [0] * P.SEGMENTS
        self.break_tokens = False  # the returned token wire stuck at idle
        self.corrupt_test = False  # TEST beats come back inverted on lane 0
        self.corrupt_beats = {}  # DUMP beat index of a snapshot -> bits inverted on the tail
        self._dump_beat = 0
        self._prev_back = Token()
        self.token_errors = 0
        self.token_checks = 0
        self.cap_tokens = []
        self.return_pipe = []  # flops after the last segment: (token, beat), chain side first

    def set_return(self, stages: int):
        """A return path of `stages` flops after the last segment (on the token and the
        tail); set only while nothing is in flight on it."""
        self.return_pipe = [(Token(), 0)] * stages
        self.model.chain.return_stages = stages

    def drive_data(self, values):
        self.cur_data = list(values)

    def drive_idle(self):
        self.dut.trig_i.value = 0
        self.dut.slv_req_i.value = 0
        self.dut.chain_ctl_i.value = 0
        self.dut.chain_tail_i.value = 0

    def on_reset(self):
        super().on_reset()
        self.flops.reset()
        self.return_pipe = [(Token(), 0)] * len(self.return_pipe)

    def sample_outputs(self):
        super().sample_outputs()
        if not self.lockstep:
            return
        c = self.cycle_no
        tok = Token.unpack(int(self.dut.chain_ctl_o.value))
        head = int(self.dut.chain_head_o.value)
        plan = self.model.chain_plan.pop(c, {"shift": 0, "cap": 0})
        self.token_checks += 1
        for name, want in plan.items():
            if getattr(tok, name) != want:
                self.token_errors += 1
                self.error(f"cycle {c}: chain_ctl_o {tok}, expected {plan}")
                break
        if tok.cap:
            self.cap_tokens.append((c, tok.cnt))
        want_head = self.model.head_plan.pop(c, None)
        if want_head is not None and head != want_head:
            self.error(f"cycle {c}: chain_head_o {head:#x}, expected {want_head:#x}")

    def drive_inputs(self, reset: bool):
        super().drive_inputs(reset)
        ctl_back, beat, _ = self.flops.outputs()
        chain_out = (ctl_back, beat)
        if self.return_pipe:
            ctl_back, beat = self.return_pipe[-1]
        if self.break_tokens:
            ctl_back = Token()
        tail = beat
        if self.corrupt_test and self._test_beat_next:
            tail ^= 1
        # the beat on the tail now belongs to the token that came back in the cycle before
        if ctl_back.cap:
            self._dump_beat = 0
        if self._prev_back.shift and self._prev_back.mode == D.MODE_DUMP:
            tail ^= self.corrupt_beats.get(self._dump_beat, 0)
            self._dump_beat += 1
        self._prev_back = ctl_back
        self._test_beat_next = ctl_back.shift and ctl_back.mode == D.MODE_TEST
        self.dut.chain_ctl_i.value = ctl_back.pack()
        self.dut.chain_tail_i.value = tail & mask(P.CHAIN_W)
        if reset:
            return
        ctl_out = Token.unpack(int(self.dut.chain_ctl_o.value))
        head = int(self.dut.chain_head_o.value)
        self.flops.step(list(reversed(self.cur_data)), ctl_out, head)
        if self.return_pipe:
            self.return_pipe = [chain_out] + self.return_pipe[:-1]

    _test_beat_next = False


async def setup(dut, case: str, seed: int = 1, irq: int = 0x7F, segs=None) -> CtrlEnv:
    env = CtrlEnv(dut, seed, segs)
    env.case = case
    await env.start()
    await env.cycles(2)
    if irq:
        await env.write(D.REG_IRQ_ENABLE, irq)
    return env


async def snapshot(env: CtrlEnv, how: str = "sw"):
    if how == "sw":
        env.post(True, D.REG_COMMAND, D.CMD_SW_TRIGGER)
    else:
        await env.trigger_pin()
    await env.wait_idle()
    snap = env.model.snapshots[-1]
    await env.check_snapshot(snap, env.case)
    return snap


@cocotb.test()
async def capture_strobe_and_dump(dut):
    """The capture token leaves in A + 1 with cnt SEGMENTS - 1 (every segment captures at
    A + SEGMENTS, data_i of T + CAP_LAT); B DUMP tokens from A + SEGMENTS + 1 with head zeros;
    the deserializer's words in memory bit-exact."""
    env = await setup(dut, "capture_strobe_and_dump")
    for how in ("pin", "sw", "pin"):
        await snapshot(env, how)
    accepts = [c for c, _, o in env.model.triggers if o == "accepted"]
    caps = [(c - a, cnt) for (c, cnt), a in zip(env.cap_tokens, accepts)]
    env.figure(f"capture token at A + {sorted({d for d, _ in caps})} with cnt "
               f"{sorted({n for _, n in caps})} (specified A + 1, SEGMENTS - 1 = "
               f"{P.SEGMENTS - 1}); {env.token_checks} cycles of chain_ctl_o checked",
               bench="[make test] snap_chain ctrl bench")
    env.finish("capture_strobe_and_dump")


@cocotb.test()
async def integrity_check(dut):
    """The bench plays a chain unlike the expected one: segment 1 at 72 bits (4 record words
    instead of 3) and segment 3 with id 0x7F. Expected records 2, 3, 2, 3 words at 0, 2, 5,
    7: with every segment selected the header of segment 1 (word 2) is the first mismatch,
    then 5 and 7 (shifted by the longer record); with segments 0 and 3 only, the header of
    segment 3 at word 2 (its id); with 1 and 2, words 0 and 3; with 0 and 2, none."""
    segs = [(12, 0x71), (72, 0x72), (3, 0x73), (64, 0x7F)]
    env = await setup(dut, "integrity_check", segs=segs)
    cases = []
    for mask_value, want in ((0xF, (1, 2, 3)), (0x9, (3, 2, 1)), (0x6, (1, 0, 2)), (0x5, None),
                             (0x1, None)):
        await env.commit(D.make_config(P, select=mask_value))
        await env.command(D.CMD_CLEAR)
        await snapshot_words(env)
        fv = env.model.fv
        got = None if fv is None else (fv[1], fv[2], env.model.counts[D.CHAIN_BROKEN])
        cases.append((mask_value, got))
        if got != want:
            env.error(f"mask {mask_value:#x}: model (segment, word, count) {got}, worked "
                      f"out {want}")
        await env.read_many([D.REG_FV_INFO, D.REG_FV_POS, D.REG_FV_SEEN,
                             D.REG_FAULT_COUNT0 + D.CHAIN_BROKEN])
    env.figure(f"CHAIN_BROKEN (mask, (segment, word, count)): {cases}",
               bench="[make test] snap_chain ctrl bench")
    env.finish("integrity_check")


@cocotb.test()
async def header_corruption(dut):
    """Single beats of a dump inverted on the tail (lanes 4, 8 beats a word): the marker
    nibble of segment 0's header, a data nibble, the SEG_W field of segment 1's header, the
    id of segment 3's: CHAIN_BROKEN at the header hit only, the data word stored as it came."""
    env = await setup(dut, "header_corruption")
    # (beat, bits) -> worked-out (segment, word) of the first violation or None
    plans = [((7, 0x1), (0, 0)), ((10, 0x4), None), ((18, 0x2), (1, 2)), ((56, 0x8), (3, 7)),
             ((6, 0x2), (0, 0))]
    found = []
    for (beat, bits), want in plans:
        await env.command(D.CMD_CLEAR)
        env.corrupt_beats = {beat: bits}
        word, shift = divmod(beat * P.CHAIN_W, 32)
        env.model.dump_xor = {word: bits << shift}
        await snapshot_words(env)
        env.corrupt_beats = {}
        env.model.dump_xor = {}
        fv = env.model.fv
        got = None if fv is None else (fv[1], fv[2])
        found.append((beat, got))
        if got != want:
            env.error(f"beat {beat} inverted by {bits:#x}: model first violation {got}, "
                      f"worked out {want}")
        await env.read_many([D.REG_FV_INFO, D.REG_FV_POS, D.REG_FV_SEEN,
                             D.REG_FAULT_COUNT0 + D.CHAIN_BROKEN])
    env.figure(f"CHAIN_BROKEN (beat inverted, (segment, word)): {found}",
               bench="[make test] snap_chain ctrl bench")
    env.finish("header_corruption")


async def snapshot_words(env: CtrlEnv):
    """A snapshot read back whole (compared with the model), no capture-cycle search."""
    env.post(True, D.REG_COMMAND, D.CMD_SW_TRIGGER)
    await env.wait_idle()
    snap = env.model.snapshots[-1]
    await env.read_slot(snap.slot, snap.lines)
    return snap


@cocotb.test()
async def select_and_lanes(dut):
    """Select passes (SELECT tokens L + 1 to L + N, mask bit k on head beat k), readback;
    every lane count; masks of one, all, random segments."""
    env = await setup(dut, "select_and_lanes")
    rng = random.Random(2)
    for mask_value in [1, 8, 0xF, 6, rng.randrange(1, 16), 0]:
        for lanes in (4, 2, 1):
            await env.commit(D.make_config(P, select=mask_value, chain_w=lanes))
            await env.read_many([D.REG_SEL_READBACK, D.REG_COMMIT_STATUS, D.REG_DUMP_BEATS,
                                 D.REG_SNAP_GEOM])
            if mask_value:
                await snapshot(env, rng.choice(["sw", "pin"]))
    env.finish("select_and_lanes")


@cocotb.test()
async def chain_test_tokens(dut):
    """TEST tokens in Y + 1 and Y + 2, head ~marker then marker; result F = SEGMENTS."""
    env = await setup(dut, "chain_test_tokens")
    for _ in range(2):
        await env.write(D.REG_CHAIN_TEST, 1)
        await env.wait_idle()
        await env.read_many([D.REG_CHAIN_LEN, D.REG_FAULT_STICKY, D.REG_IRQ_PENDING])
    env.finish("chain_test_tokens")


@cocotb.test()
async def chain_test_not_returned(dut):
    """The returned token wire broken during a test: it ends at t + 80, not returned, F = 0,
    CHAIN_LENGTH; then a bad pattern (lane 0 of the beats inverted): returned, F =
    SEGMENTS, pattern bad, CHAIN_LENGTH."""
    env = await setup(dut, "chain_test_not_returned")
    env.break_tokens = True
    env.model.test_no_return = True
    await env.write(D.REG_CHAIN_TEST, 1)
    await env.wait_idle()
    env.break_tokens = False
    env.model.test_no_return = False
    await env.read_many([D.REG_CHAIN_LEN, D.REG_FAULT_COUNT0 + D.CHAIN_LENGTH, D.REG_FV_INFO,
                         D.REG_FV_POS, D.REG_FV_SEEN])
    env.corrupt_test = True
    env.model.test_bad_pattern = True
    await env.write(D.REG_CHAIN_TEST, 1)
    await env.wait_idle()
    env.corrupt_test = False
    env.model.test_bad_pattern = False
    await env.read_many([D.REG_CHAIN_LEN, D.REG_FAULT_COUNT0 + D.CHAIN_LENGTH])
    await snapshot(env)
    env.finish("chain_test_not_returned")


@cocotb.test()
async def select_not_returned(dut):
    """The returned token wire broken during a select pass: the pass ends at its watchdog in
    L + 2N + 80 with CHAIN_LENGTH (position 0, seen 0); the next pass and snapshot work."""
    env = await setup(dut, "select_not_returned")
    env.break_tokens = True
    env.model.select_no_return = True
    await env.commit(D.make_config(P, select=0x9))
    env.break_tokens = False
    env.model.select_no_return = False
    await env.read_many([D.REG_FAULT_COUNT0 + D.CHAIN_LENGTH, D.REG_FV_INFO, D.REG_FV_POS,
                         D.REG_FV_SEEN, D.REG_STATUS])
    await snapshot(env)
    await env.commit(D.make_config(P, select=0x6))
    await env.read_many([D.REG_SEL_READBACK])
    await snapshot(env)
    env.finish("select_not_returned")


@cocotb.test()
async def abandoned_dump(dut):
    """The returned token wire broken during a dump: the dump is abandoned by t + B + 80,
    CHAIN_BROKEN with the expected segment and the words received, the header line BAD; the
    controller takes the next trigger. The specification fixes no cycle for the abandon's
    header write, so this case checks the registers after it, not every cycle."""
    env = await setup(dut, "abandoned_dump")
    p = P
    beats = p.beats(p.all_mask, p.CHAIN_W)
    results = []
    for taken_beats in (0, 21):
        env.lockstep = False
        env.post(True, D.REG_COMMAND, D.CMD_SW_TRIGGER)
        await env.cycles(2)
        # accept A = this cycle - 1; DUMP tokens from t = A + N + 1; token k returns in t + N + k
        first_token = env.cycle_no - 1 + p.SEGMENTS + 1
        while env.cycle_no < first_token + p.SEGMENTS + taken_beats:
            await env.cycle()
        env.break_tokens = True
        await env.cycles(beats + 120)
        env.break_tokens = False
        await env.cycles(10)
        values = await env.read_many([D.REG_FV_INFO, D.REG_FV_POS, D.REG_FV_SEEN,
                                      D.REG_FAULT_COUNT0 + D.CHAIN_BROKEN, D.REG_STATUS,
                                      D.REG_HIST_TRIG, D.REG_HIST_VALID])
        fv_info, fv_pos, fv_seen, count, status, last, valid = [v for v, _ in values]
        header = await env.read_many([p.MEM_BASE + 4 * (last & 0xFFFF) + 3])
        words = taken_beats * p.CHAIN_W // 32
        pos = 0
        want_seg = 0
        for seg in range(p.SEGMENTS):
            if pos + p.rw(seg) > words:
                want_seg = seg
                break
            pos += p.rw(seg)
        results.append((fv_info & 3, fv_info >> 8 & 0x1F, fv_pos, fv_seen, status >> 16 & 1,
                         header[0][0] >> 14 & 1, header[0][1]))
        want = (D.CHAIN_BROKEN, want_seg, words, 0, 0, 1, 0)
        if results[-1] != want or count != 1:
            env.error(f"abandon after {taken_beats} beats: (code, segment, pos, seen, "
                      f"running, BAD, err) {results[-1]}, count {count}; specified {want}, 1")
        await env.command(D.CMD_CLEAR)
    env.figure(f"abandoned dumps (code, segment, pos, seen, running, BAD, err): {results}",
               bench="[make test] snap_chain ctrl bench")
    # a good snapshot after it, with the model restarted by a reset
    await env.reset_in_operation(2)
    env.lockstep = True
    await env.cycles(2)
    await snapshot(env)
    env.finish("abandoned_dump")


@cocotb.test()
async def memory_ring_and_stop(dut):
    """The 64-word memory: 4 slots of 4 lines; ring wraps; stop mode refuses; REARM."""
    env = await setup(dut, "memory_ring_and_stop")
    for _ in range(6):
        await snapshot(env)
    await env.read_many([D.REG_STATUS, D.REG_SNAP_HELD, D.REG_HIST_WPTR, D.REG_HIST_TRIG])
    await env.commit(D.make_config(P, stop_when_full=1))
    await env.read_many([D.REG_STATUS])
    await env.command(D.CMD_REARM)
    for _ in range(6):
        env.post(True, D.REG_COMMAND, D.CMD_SW_TRIGGER)
        await env.wait_idle()
    await env.read_many([D.REG_STATUS, D.REG_SNAP_HELD, D.REG_FAULT_COUNT0 + D.TRIG_FULL])
    # a smaller mask gives more slots: the landing empties the memory
    await env.commit(D.make_config(P, stop_when_full=1, select=0x4))
    for _ in range(8):
        env.post(True, D.REG_COMMAND, D.CMD_SW_TRIGGER)
        await env.wait_idle()
    await env.read_many([D.REG_STATUS, D.REG_SNAP_HELD, D.REG_FAULT_COUNT0 + D.TRIG_FULL,
                         D.REG_HIST_VALID])
    env.finish("memory_ring_and_stop")


@cocotb.test()
async def counter_saturation(dut):
    """The periodic timer at period 1 in stop mode: it fires every cycle, missed while busy,
    refused once the memory is full, until TRIG_FULL's counter saturates at 0xFFFF; CLEAR
    restarts it."""
    env = await setup(dut, "counter_saturation", irq=0)
    await env.commit(D.make_config(P, periodic_en=1, period=1, stop_when_full=1),
                     wait_idle=False)
    while env.model.counts[D.TRIG_FULL] < D.COUNT_MAX:
        await env.cycles(1000)
    await env.cycles(300)
    await env.read_many([D.REG_FAULT_COUNT0 + D.TRIG_FULL, D.REG_FAULT_COUNT0 + D.TRIG_MISSED,
                         D.REG_SNAP_HELD])
    await env.commit(D.make_config(P), wait_idle=False)
    await env.wait_idle()
    await env.command(D.CMD_CLEAR)
    await env.read_many([D.REG_FAULT_COUNT0 + D.TRIG_FULL])
    env.figure(f"TRIG_FULL counter saturated at 0xFFFF, {env.model.counts[D.TRIG_FULL]:#x} "
               f"after CLEAR ({env.cycle_no} cycles)", bench="[make test] snap_chain ctrl bench")
    env.finish("counter_saturation")


@cocotb.test()
async def random_traffic(dut):
    """Random triggers, commits (some invalid), reads, REARM, CLEAR, tests, W1C writes."""
    env = await setup(dut, "random_traffic", seed=3)
    rng = random.Random(31)
    regs = [D.REG_STATUS, D.REG_HIST_VALID, D.REG_HIST_WPTR, D.REG_HIST_TRIG,
            D.REG_COMMIT_STATUS, D.REG_FAULT_STICKY, D.REG_SNAP_HELD, D.REG_DUMP_CYCLES,
            D.REG_IRQ_PENDING, D.REG_FV_INFO, D.REG_FV_POS, D.REG_CHAIN_LEN,
            D.REG_SEL_READBACK, D.REG_SERR_INFO, D.REG_FAULT_COUNT0 + 2]
    done_seen = 0
    while env.cycle_no < 20000:
        if len(env.model.snapshots) > done_seen:
            done_seen = len(env.model.snapshots)
            await env.check_snapshot(env.model.snapshots[-1], "random_traffic", allow_err=True)
            continue
        roll = rng.random()
        if roll < 0.03:
            env.pulse_trig(env.cycle_no + rng.randrange(1, 4))
        elif roll < 0.04:
            env.post(True, D.REG_COMMAND, D.CMD_SW_TRIGGER)
        elif roll < 0.045 and not env.queue:
            cfg = D.make_config(P, select=rng.randrange(16), chain_w=rng.choice([1, 2, 4, 8]),
                                stop_when_full=int(rng.random() < 0.3),
                                periodic_en=int(rng.random() < 0.3), trig_in_en=rng.randrange(2),
                                period=rng.choice([0, 40, 150]), fault_en=rng.randrange(16))
            for offset, word in cfg.words().items():
                env.post(True, D.CFG_STAGED + offset, word)
            env.post(True, D.REG_COMMAND, rng.choice([D.CMD_COMMIT] * 4 + [D.CMD_CANCEL]))
        elif roll < 0.12:
            env.post(False, rng.choice(regs))
        elif roll < 0.16:
            env.post(False, P.MEM_BASE + rng.randrange(4 * max(env.model.valid, 1) + 4))
        elif roll < 0.163:
            env.post(True, D.REG_COMMAND, rng.choice([D.CMD_REARM, D.CMD_CLEAR]))
        elif roll < 0.165:
            env.post(True, D.REG_CHAIN_TEST, 1)
        elif roll < 0.17:
            env.post(True, rng.choice([D.REG_IRQ_PENDING, D.REG_FAULT_STICKY]),
                     rng.randrange(0x80))
        await env.cycle()
    await env.wait_idle()
    outcomes = {}
    for _, _, o in env.model.triggers:
        outcomes[o] = outcomes.get(o, 0) + 1
    env.figure(f"{env.cycle_no} cycles, {len(env.model.snapshots)} snapshots "
               f"({env.snapshots_read} read back whole), triggers "
               f"{outcomes}, {len(env.model.tests)} tests, {len(env.model.selects)} select passes",
               bench="[make test] snap_chain ctrl bench")
    env.finish("random_traffic")


@cocotb.test()
async def reset_in_operation(dut):
    """rst_ni during a dump, a select pass and a test; all passes work after it."""
    env = await setup(dut, "reset_in_operation")
    env.post(True, D.REG_COMMAND, D.CMD_SW_TRIGGER)
    await env.cycles(30)
    await env.reset_in_operation(1)
    await snapshot(env)
    await env.commit(D.make_config(P, select=5), wait_idle=False)
    await env.cycles(6)
    await env.reset_in_operation(2)
    await env.write(D.REG_CHAIN_TEST, 1)
    await env.cycles(4)
    await env.reset_in_operation(1)
    await env.cycles(3)
    await snapshot(env, "pin")
    env.finish("reset_in_operation")


# -- dumps abandoned by the watchdog: a slow return path ---------------------------------------
# D counts the flop stages from chain_ctl_o back to the controller's inputs, the segments'
# own output stages included (D = SEGMENTS is a chain with no extra flops). With D stages the
# last beat is in the tail flop in t + B + D + 1, so every D from 80 up is abandoned.
SWEEP = list(range(80, 93))
BOUNDARY = [77, 78, 79]


def cycle_question(env: CtrlEnv, stages: int) -> bool:
    """Whether the outcome of a dump with this return path changes when the abandon comes
    one cycle before the text's t + B + 80 (the cycle the design review measured)."""
    p = env.p
    cfg = env.model.active
    beats = p.beats(cfg.select, cfg.chain_w)
    if stages + 1 in (D.DUMP_TIMEOUT - 1, D.DUMP_TIMEOUT):
        return True  # last beat in t + B + 79 or t + B + 80: complete by the text
    if stages + 1 < D.DUMP_TIMEOUT - 1:
        return False
    snap = _probe_snapshot(env, stages)
    limit = snap.first_token + beats + D.DUMP_TIMEOUT
    return (abandon_outcome(p, snap, stages, limit)
            != abandon_outcome(p, snap, stages, limit - 1))


def record_end_question(env: CtrlEnv, stages: int) -> bool:
    """Whether a record's last word completes in t + B + 78 or t + B + 79, one or two cycles
    before the text's abandon cycle, with this return path: the expected segment of the
    abandon record is then the next selected one, since every word of that record came."""
    p = env.p
    cfg = env.model.active
    beats = p.beats(cfg.select, cfg.chain_w)
    per_word = 32 // cfg.chain_w
    end = 0
    for seg in p.selected(cfg.select):
        end += p.rw(seg)
        last_beat = stages + 2 + end * per_word - 1  # cycles after t
        if last_beat - beats in (D.DUMP_TIMEOUT - 2, D.DUMP_TIMEOUT - 1) and end < p.payload_words(
                cfg.select):
            return True
    return False


def _probe_snapshot(env: CtrlEnv, stages: int):
    from snap_model.block import Snapshot
    p = env.p
    cfg = env.model.active
    snap = Snapshot(0, 1, cfg.select, cfg.chain_w, 0, False, p.payload_words(cfg.select),
                    p.slot_lines(cfg.select), p.beats(cfg.select, cfg.chain_w))
    snap.first_token = p.SEGMENTS + 1
    return snap


async def slow_dump(env: CtrlEnv, stages: int, tolerant: bool):
    """One SW_TRIGGER dump over a return path of `stages` flops, then the path restored and
    a good snapshot. Compared with the model in every cycle but the window around the abandon
    (the text fixes no cycle for its header write); after it the controller must be idle with
    the model. tolerant: the CHAIN_BROKEN position and segment, and the payload words, may
    also be those of an abandon one cycle early (the open question of the abandon cycle);
    otherwise they must be the text's."""
    p = env.p
    model = env.model
    env.set_return(stages - p.SEGMENTS)
    await env.command(D.CMD_CLEAR)
    env.post(True, D.REG_COMMAND, D.CMD_SW_TRIGGER)
    while model.snap is None:
        await env.cycle()
    snap = model.snap
    result = {"D": stages, "abandon": None, "first_fault_pin": None}
    if snap.abandon is None:
        await env.wait_idle()
        words, _ = await env.read_slot(snap.slot, snap.lines)
        result["bad"] = words[3] >> 14 & 1
        result["outcome"] = "complete" if not result["bad"] else "complete by the text, BAD read"
    else:
        limit = snap.abandon
        while env.cycle_no < limit - 2:
            await env.cycle()
        env.lockstep = False
        while env.cycle_no < max(limit + ABANDON_WINDOW, snap.last_beat + 3):
            if result["first_fault_pin"] is None and int(env.dut.trig_o.value):
                # trig_o pulses two cycles after the cycle a fault is detected in
                result["first_fault_pin"] = env.cycle_no - 2 - snap.first_token - snap.beats
            await env.cycle()
        env.lockstep = True
        env.set_return(0)
        spec = abandon_outcome(p, snap, stages, limit)
        early = abandon_outcome(p, snap, stages, limit - 1)
        if tolerant:
            # the word in question is not compared
            for word in range(min(spec[0], early[0]), max(spec[0], early[0])):
                model.mem[snap.slot + 1 + word // 4][word % 4] = None
        env.lockstep = False
        values = await env.read_many([D.REG_FV_INFO, D.REG_FV_POS, D.REG_FV_SEEN,
                                      D.REG_FAULT_COUNT0 + D.CHAIN_BROKEN])
        env.lockstep = True
        fv_info, fv_pos, fv_seen, count = [v for v, _ in values]
        got = (fv_info & 0xFF, fv_info >> 8 & 0x1F, fv_pos, fv_seen, count)
        want = (D.CHAIN_BROKEN, spec[1], spec[0], 0, 1)
        want_early = (D.CHAIN_BROKEN, early[1], early[0], 0, 1)
        if got == want:
            result["outcome"] = "as text"
        elif tolerant and got == want_early:
            result["outcome"] = "as t+B+79"
        else:
            result["outcome"] = f"record {got}"
            env.error(f"D = {stages}: CHAIN_BROKEN (code, segment, pos, seen, count) {got}, "
                      f"specified {want}" + (f" (or {want_early} one cycle early)"
                                             if tolerant else ""))
        # in lockstep again: the controller idle, status, bookkeeping and the slot (header
        # line with BAD, the received words; the others undefined)
        await env.read_many([D.REG_STATUS, D.REG_HIST_TRIG, D.REG_HIST_VALID, D.REG_HIST_WPTR,
                             D.REG_SNAP_HELD, D.REG_FAULT_STICKY, D.REG_IRQ_PENDING,
                             D.REG_DUMP_CYCLES])
        words, _ = await env.read_slot(snap.slot, snap.lines)
        result["bad"] = words[3] >> 14 & 1
        if result["bad"] != 1:
            env.error(f"D = {stages}: header line without BAD: {words[:4]}")
    env.set_return(0)
    # a later trigger is accepted and completes, bit-exact
    await snapshot(env)
    return result


async def abandon_sweep(dut, case: str, stage_list, tolerant: bool):
    env = await setup(dut, case)
    results = []
    for stages in stage_list:
        results.append(await slow_dump(env, stages, tolerant))
    outcomes = {}
    for r in results:
        outcomes.setdefault(r["outcome"], []).append(r["D"])
    pins = sorted({r["first_fault_pin"] for r in results if r["first_fault_pin"] is not None})
    env.figure(f"return path D = {stage_list[0]}..{stage_list[-1]} stages "
               f"(B = {env.p.beats(env.model.active.select, env.p.CHAIN_W)}): outcomes "
               f"{outcomes}; CHAIN_BROKEN detected in t + B + {pins} (from trig_o); "
               f"{len(env.model.snapshots)} snapshots done, the later one of each D "
               f"read back whole", bench="[make test] snap_chain ctrl bench")
    env.finish(case)


@cocotb.test()
async def abandon_slow_return(dut):
    """A return path of D flops, D = 80 to 92 (the design review's collision of the abandon
    with a word completing as the fourth of a line lies in it): every dump abandoned, the
    controller idle again with the model, BAD in the header line, CHAIN_BROKEN once with the
    expected segment and the words received (or those of an abandon one cycle early: the
    abandon-cycle question is the case abandon_cycle), the received words in memory, and a
    later trigger accepted and its snapshot bit-exact; no assertion fires."""
    probe = CtrlEnv(dut, 1)
    await abandon_sweep(dut, "abandon_slow_return",
                        [d for d in SWEEP if not record_end_question(probe, d)], tolerant=True)


@cocotb.test()
async def abandon_record_end(dut):
    """As abandon_slow_return, for the return paths of 80 to 92 stages with which a record's
    last word completes one or two cycles before the abandon (t + B + 78 or t + B + 79):
    every word of that record came, so the CHAIN_BROKEN record names the next selected
    segment, with the words received."""
    probe = CtrlEnv(dut, 1)
    stage_list = [d for d in SWEEP if record_end_question(probe, d)]
    assert stage_list, "no return path of the sweep ends a record there in this build"
    await abandon_sweep(dut, "abandon_record_end", stage_list, tolerant=True)


@cocotb.test()
async def abandon_cycle(dut):
    """The abandon at the text's cycle t + B + 80: return paths whose outcome depends on that
    cycle (the last beat in t + B + 79 or t + B + 80, complete by the text; or a word whose
    last beat is in t + B + 79, received by the text), every value as the text gives it."""
    env_probe = CtrlEnv(dut, 1)
    stage_list = BOUNDARY + [d for d in SWEEP if cycle_question(env_probe, d)
                             and not record_end_question(env_probe, d)]
    await abandon_sweep(dut, "abandon_cycle", stage_list, tolerant=False)
