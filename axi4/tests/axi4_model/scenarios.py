"""Directed cases: for every rule an injected violation and the nearest legal case, with the
fault code and first-violation context worked out by hand from the rules, not by the model."""

from dataclasses import dataclass

from .checker import idle_ax, idle_pins
from .defs import (AW, AR, B, CODE, EXOKAY, FIXED, INCR, OKAY, R, SLVERR, W, WRAP,
                   CAP_EARLY, CAP_RD, CAP_WR, Config, default_config)


def ax(ident=1, addr=0x100, length=0, size=2, burst=INCR, lock=0, cache=0b0011, **more):
    fields = idle_ax()
    fields.update(id=ident, addr=addr, len=length, size=size, burst=burst, lock=lock,
                  cache=cache, **more)
    return fields


def cyc(*parts, aresetn=1, trig=0):
    """One cycle of pins: idle, with each part (a dict of pin values) merged in."""
    pins = idle_pins(aresetn)
    pins["trig"] = trig
    for part in parts:
        for key, value in part.items():
            pins[key] = dict(value) if isinstance(value, dict) else value
    return pins


def AWp(payload, ready=1):
    return {"aw": payload, "awvalid": 1, "awready": ready}


def ARp(payload, ready=1):
    return {"ar": payload, "arvalid": 1, "arready": ready}


def Wp(strb=0xF, last=1, data=0x1234, ready=1):
    return {"w": {"data": data, "strb": strb, "last": last, "user": 0}, "wvalid": 1,
            "wready": ready}


def Bp(ident=1, resp=OKAY, ready=1):
    return {"b": {"id": ident, "resp": resp, "user": 0}, "bvalid": 1, "bready": ready}


def Rp(ident=1, last=1, resp=OKAY, data=0x55, ready=1):
    return {"r": {"id": ident, "data": data, "resp": resp, "last": last, "user": 0},
            "rvalid": 1, "rready": ready}



@dataclass
class Case:
    name: str
    cycles: list
    code: int = None  # the one fault code raised, None for a legal case
    ctx: tuple = None  # (id, addr, beat) of the first violation
    count: int = 1  # E cycles with the fault
    cfg: Config = None  # configuration committed before the case
    caps: int = 0  # capacity events expected (bit mask)
    rule: str = ""  # the rule the case belongs to (cover point)


def _write(ident=1, addr=0x100, strb=0xF, resp=OKAY, payload=None):
    """A complete single-beat legal write: AW, W, then B."""
    payload = payload or ax(ident, addr)
    return [cyc(AWp(payload)), cyc(Wp(strb)), cyc(Bp(payload["id"], resp))]


def _read(payload=None, resp=OKAY):
    payload = payload or ax(1, 0x200)
    beats = [cyc(Rp(payload["id"], int(k == payload["len"]), resp))
             for k in range(payload["len"] + 1)]
    return [cyc(ARp(payload))] + beats


def _write_burst(payload, strbs=None, lasts=None, resp=OKAY, early=False):
    beats = payload["len"] + 1
    strbs = strbs or [0] * beats
    lasts = lasts or [int(k == beats - 1) for k in range(beats)]
    data = [cyc(Wp(strbs[k], lasts[k])) for k in range(beats)]
    if early:
        return data + [cyc(AWp(payload)), cyc(Bp(payload["id"], resp))]
    return [cyc(AWp(payload))] + data + [cyc(Bp(payload["id"], resp))]


def handshake_cases(params, depth):
    cases = []
    lim = 5
    wait_cfg = default_config(depth).with_(ready_limit=lim)
    a1 = ax(1, 0x100)
    a2 = ax(1, 0x140)
    for chan, key in ((AW, "AW"), (W, "W"), (B, "B"), (AR, "AR"), (R, "R")):
        base = 4 * chan
        # The transaction around the channel's beat, split so that the beat can be replaced.
        if chan == AW:
            def around(beats, tail=True):
                return beats + ([cyc(Wp()), cyc(Bp(1))] if tail else [])
            good = lambda ready: AWp(a1, ready)
            changed = AWp(a2, 0)
            ctx = (1, 0x100, 0)
        elif chan == W:
            def around(beats, tail=True):
                return [cyc(AWp(a1))] + beats + ([cyc(Bp(1))] if tail else [])
            good = lambda ready: Wp(0xF, 1, 0x1234, ready)
            changed = Wp(0xF, 1, 0x4321, 0)
            ctx = (1, 0x100, 0)
        elif chan == B:
            def around(beats, tail=True):
                return [cyc(AWp(a1)), cyc(Wp())] + beats
            good = lambda ready: Bp(1, OKAY, ready)
            changed = Bp(1, SLVERR, 0)
            ctx = (1, 0x100, 0)
        elif chan == AR:
            def around(beats, tail=True):
                return beats + ([cyc(Rp(1))] if tail else [])
            good = lambda ready: ARp(a1, ready)
            changed = ARp(a2, 0)
            ctx = (1, 0x100, 0)
        else:
            def around(beats, tail=True):
                return [cyc(ARp(a1))] + beats
            good = lambda ready: Rp(1, 1, OKAY, 0x55, ready)
            changed = Rp(1, 1, OKAY, 0x66, 0)
            ctx = (1, 0x100, 0)
        # VALID dropped after a waiting cycle (payload still on the pins), then the beat again
        dropped = {**good(0), f"{key.lower()}valid": 0}
        cases.append(Case(f"{key}_VALID_DROP", around([cyc(good(0)), cyc(dropped), cyc(good(1))]),
                          base + 0, ctx, rule=f"{key}_VALID_DROP"))
        cases.append(Case(f"{key}_VALID_DROP_legal", around([cyc(good(0)), cyc(good(1))]),
                          rule=f"{key}_VALID_DROP"))
        # Payload changed while waiting: the changed payload is the one handshaken
        ctx_u = (1, 0x140, 0) if chan in (AW, AR) else ctx
        unstable = [cyc(good(0)), cyc({**changed, f"{key.lower()}ready": 1})]
        cases.append(Case(f"{key}_UNSTABLE", around(unstable), base + 1, ctx_u,
                          rule=f"{key}_UNSTABLE"))
        cases.append(Case(f"{key}_UNSTABLE_legal", around([cyc(good(0)), cyc(good(1))]),
                          rule=f"{key}_UNSTABLE"))
        # VALID in the first cycle after the watched reset; legal one cycle later
        if chan in (AW, AR):
            pre = [cyc(aresetn=0), cyc(aresetn=0)]
            cases.append(Case(f"{key}_VALID_RESET", pre + around([cyc(good(1))]),
                              base + 2, (1, 0x100, 0), rule=f"{key}_VALID_RESET"))
            cases.append(Case(f"{key}_VALID_RESET_in", [cyc(aresetn=0),
                                                        cyc(good(0), aresetn=0), cyc(), cyc()],
                              base + 2, (1, 0x100, 0), rule=f"{key}_VALID_RESET"))
            cases.append(Case(f"{key}_VALID_RESET_legal", pre + [cyc()] + around([cyc(good(1))]),
                              rule=f"{key}_VALID_RESET"))
        else:
            cases.append(Case(f"{key}_VALID_RESET", [cyc(aresetn=0), cyc(good(0), aresetn=0),
                                                     cyc(), cyc()],
                              base + 2, (0 if chan == W else 1, 0, 0),
                              rule=f"{key}_VALID_RESET"))
        # READY wait limit: fires in the lim-th waiting cycle
        waits = [cyc(good(0)) for _ in range(lim)]
        cases.append(Case(f"{key}_READY_WAIT", around(waits + [cyc(good(1))]), base + 3, ctx,
                          cfg=wait_cfg, rule=f"{key}_READY_WAIT"))
        cases.append(Case(f"{key}_READY_WAIT_legal", around(waits[1:] + [cyc(good(1))]),
                          cfg=wait_cfg, rule=f"{key}_READY_WAIT"))
    return cases


def address_cases(params):
    bus = params.bus_size
    wide = min(3, bus)
    pairs = [
        # rule, faulting payload, nearest legal payload
        ("BURST_RSVD", ax(2, 0x100, 0, 2, 3), ax(2, 0x100, 0, 2, INCR)),
        ("WRAP_LEN", ax(2, 0x100, 2, 2, WRAP), ax(2, 0x100, 15, 2, WRAP)),
        ("WRAP_ALIGN", ax(2, 0x102, 3, 2, WRAP), ax(2, 0x104, 3, 2, WRAP)),
        ("FIXED_LEN", ax(2, 0x100, 16, 2, FIXED), ax(2, 0x100, 15, 2, FIXED)),
        ("CROSS_4K", ax(2, 0xFF0, 4, 2, INCR), ax(2, 0xFF0, 3, 2, INCR)),
        ("CROSS_4K", ax(2, 0x1FF5, 3, 2, INCR), ax(2, 0x1FF3, 3, 2, INCR)),
        ("CROSS_4K", ax(2, 0x2F01, 255, 0, INCR), ax(2, 0x2F00, 255, 0, INCR)),
        ("SIZE_WIDE", ax(2, 0x100, 0, bus + 1, INCR), ax(2, 0x100, 0, bus, INCR)),
        ("EXCL_LEN", ax(2, 0x100, 31, 0, INCR, 1), ax(2, 0x100, 15, 0, INCR, 1)),
        ("EXCL_BYTES", ax(2, 0x100, 2, 0, INCR, 1), ax(2, 0x100, 15, wide, INCR, 1)),
        ("EXCL_ALIGN", ax(2, 0x108, 3, 2, INCR, 1), ax(2, 0x110, 3, 2, INCR, 1)),
        ("CACHE_RSVD", ax(2, 0x100, 0, 2, INCR, cache=0b0100),
         ax(2, 0x100, 0, 2, INCR, cache=0b0110)),
    ]
    cases = []
    for chan, key in ((AW, "AW"), (AR, "AR")):
        for index, (rule, bad, good) in enumerate(pairs):
            code = CODE[f"{key}_{rule}"]
            if rule == "SIZE_WIDE" and bus == 7:
                continue
            for payload, want in ((bad, code), (good, None)):
                if chan == AW:
                    cycles = _write_burst(payload)
                else:
                    cycles = _read(payload)
                suffix = "" if want is not None else "_legal"
                cases.append(Case(f"{key}_{rule}{index}{suffix}", cycles, want,
                                  (2, payload["addr"], 0) if want is not None else None,
                                  rule=f"{key}_{rule}"))
    return cases


def tracker_cases(params, depth):
    dbb = params.dbb
    full = (1 << dbb) - 1
    cases = []
    # WLAST: missing on the last beat, early on a middle beat, held-early beats
    two = ax(3, 0x200, 1, 2)
    cases.append(Case("WLAST_missing", _write_burst(two, None, [0, 0]),
                      CODE["WLAST"], (3, 0x200, 1), rule="WLAST"))
    cases.append(Case("WLAST_early", _write_burst(ax(3, 0x200, 2, 2), None, [0, 1, 1]),
                      CODE["WLAST"], (3, 0x200, 1), count=1, rule="WLAST"))
    cases.append(Case("WLAST_held_early", _write_burst(ax(3, 0x200, 2, 2), None, [1, 0, 1],
                                                       early=True),
                      CODE["WLAST"], (3, 0x200, 0), rule="WLAST"))
    four = ax(3, 0x200, 3, 2)
    split = [cyc(Wp(0, 0)), cyc(Wp(0, 0)), cyc(AWp(four)), cyc(Wp(0, 0)), cyc(Wp(0, 0)),
             cyc(Bp(3))]  # two beats ahead of the address, two after it
    cases.append(Case("WLAST_after_early", list(split), CODE["WLAST"], (3, 0x200, 3),
                      rule="WLAST"))
    split[4] = cyc(Wp(0, 1))
    cases.append(Case("WLAST_after_early_legal", split, rule="WLAST"))
    cases.append(Case("WLAST_legal", _write_burst(two), rule="WLAST"))
    cases.append(Case("WLAST_legal_early", _write_burst(ax(3, 0x200, 2, 2), early=True),
                      rule="WLAST"))
    # WSTRB: narrow INCR (2-byte lanes), unaligned first beat, WRAP, FIXED
    narrow = ax(4, 0x102, 1, 1)  # beats at lanes 2-3 then 4-5 (mod the bus)
    lane = lambda lo, n: ((1 << n) - 1) << (lo % dbb)
    cases.append(Case("WSTRB_narrow", _write_burst(narrow, [lane(4, 2), lane(4, 2)]),
                      CODE["WSTRB"], (4, 0x102, 0), rule="WSTRB"))
    cases.append(Case("WSTRB_narrow_legal", _write_burst(narrow, [lane(2, 2), lane(4, 2)]),
                      rule="WSTRB"))
    unal = ax(4, 0x105, 1, 2)  # beat 0: lanes 5-7, beat 1: lanes 8-11 (mod the bus)
    cases.append(Case("WSTRB_unaligned", _write_burst(unal, [lane(4, 4), lane(8, 4)]),
                      CODE["WSTRB"], (4, 0x105, 0), rule="WSTRB"))
    cases.append(Case("WSTRB_unaligned_legal", _write_burst(unal, [lane(5, 3), lane(8, 4)]),
                      rule="WSTRB"))
    wrap = ax(4, 0x106, 3, 1, WRAP)  # 0x106, 0x100, 0x102, 0x104
    wl = [lane(6, 2), lane(0, 2), lane(2, 2), lane(4, 2)]
    bad = list(wl)
    bad[1] = lane(2, 2)
    cases.append(Case("WSTRB_wrap", _write_burst(wrap, bad), CODE["WSTRB"], (4, 0x106, 1),
                      rule="WSTRB"))
    cases.append(Case("WSTRB_wrap_legal", _write_burst(wrap, wl), rule="WSTRB"))
    cases.append(Case("WSTRB_wrap_early", _write_burst(wrap, bad, early=True), CODE["WSTRB"],
                      (4, 0x106, 1), rule="WSTRB"))
    cases.append(Case("WSTRB_wrap_early_legal", _write_burst(wrap, wl, early=True),
                      rule="WSTRB"))
    fixed = ax(4, 0x101, 2, 0, FIXED)
    cases.append(Case("WSTRB_fixed", _write_burst(fixed, [lane(1, 1), lane(1, 1), lane(2, 1)]),
                      CODE["WSTRB"], (4, 0x101, 2), rule="WSTRB"))
    cases.append(Case("WSTRB_fixed_legal", _write_burst(fixed, [lane(1, 1), 0, lane(1, 1)]),
                      rule="WSTRB"))
    cases.append(Case("WSTRB_undefined_lanes", _write_burst(ax(4, 0x100, 0, 2, 3), [full]),
                      CODE["AW_BURST_RSVD"], (4, 0x100, 0), rule="WSTRB"))
    # B rules
    w5 = ax(5, 0x300)
    cases.append(Case("B_NO_ADDR", [cyc(Bp(5))], CODE["B_NO_ADDR"], (5, 0, 0), rule="B_NO_ADDR"))
    cases.append(Case("B_NO_ADDR_same_cycle", [cyc(AWp(w5), Wp(), Bp(5)), cyc(Bp(5))],
                      CODE["B_NO_ADDR"], (5, 0, 0), rule="B_NO_ADDR"))
    cases.append(Case("B_NO_ADDR_other_id", [cyc(AWp(w5)), cyc(Wp()), cyc(Bp(6)), cyc(Bp(5))],
                      CODE["B_NO_ADDR"], (6, 0, 0), rule="B_NO_ADDR"))
    cases.append(Case("B_NO_ADDR_legal", [cyc(AWp(w5), Wp()), cyc(Bp(5))], rule="B_NO_ADDR"))
    cases.append(Case("B_BEFORE_LAST", [cyc(AWp(w5)), cyc(Wp(), Bp(5)), cyc(Bp(5))],
                      CODE["B_BEFORE_LAST"], (5, 0x300, 0), rule="B_BEFORE_LAST"))
    cases.append(Case("B_BEFORE_LAST_legal", [cyc(AWp(w5)), cyc(Wp()), cyc(Bp(5))],
                      rule="B_BEFORE_LAST"))
    cases.append(Case("B_EXOKAY", _write(5, 0x300, resp=EXOKAY), CODE["B_EXOKAY"],
                      (5, 0x300, 0), rule="B_EXOKAY"))
    excl = ax(5, 0x300, 0, 2, INCR, 1)
    cases.append(Case("B_EXOKAY_legal", _write(payload=excl, resp=EXOKAY), rule="B_EXOKAY"))
    # B order per ID: two writes of one ID, the second's data first done... in order
    cases.append(Case("B_same_id_order_legal",
                      [cyc(AWp(w5)), cyc(AWp(ax(5, 0x340, 0, 2, INCR, 1)), Wp()), cyc(Wp()),
                       cyc(Bp(5)), cyc(Bp(5, EXOKAY))], rule="B_EXOKAY"))
    cases.append(Case("B_same_id_order",
                      [cyc(AWp(ax(5, 0x340, 0, 2, INCR, 1))), cyc(AWp(w5), Wp()), cyc(Wp()),
                       cyc(Bp(5)), cyc(Bp(5, EXOKAY))], CODE["B_EXOKAY"], (5, 0x300, 0),
                      rule="B_EXOKAY"))
    # A B beat is matched in its first VALID cycle: a BID changed while it waits (UNSTABLE)
    # keeps that match, for the record and for the entry retired at the handshake
    w6 = ax(6, 0x340)
    cases.append(Case("B_UNSTABLE_keeps_match",
                      [cyc(AWp(w5)), cyc(AWp(w6), Wp()), cyc(Wp()), cyc(Bp(5, OKAY, 0)),
                       cyc(Bp(6)), cyc(Bp(6))], CODE["B_UNSTABLE"], (6, 0x300, 0),
                      rule="B_UNSTABLE"))
    # R rules
    r6 = ax(6, 0x400, 1)
    cases.append(Case("R_NO_READ", [cyc(Rp(6))], CODE["R_NO_READ"], (6, 0, 0), rule="R_NO_READ"))
    cases.append(Case("R_NO_READ_same_cycle", [cyc(ARp(ax(6, 0x400)), Rp(6)), cyc(Rp(6))],
                      CODE["R_NO_READ"], (6, 0, 0), rule="R_NO_READ"))
    cases.append(Case("R_NO_READ_legal", [cyc(ARp(ax(6, 0x400))), cyc(Rp(6))], rule="R_NO_READ"))
    cases.append(Case("RLAST_early", [cyc(ARp(r6)), cyc(Rp(6, 1)), cyc(Rp(6, 1)), cyc()],
                      CODE["RLAST"], (6, 0x400, 0), rule="RLAST"))
    cases.append(Case("RLAST_missing", [cyc(ARp(r6)), cyc(Rp(6, 0)), cyc(Rp(6, 0))],
                      CODE["RLAST"], (6, 0x400, 1), rule="RLAST"))
    cases.append(Case("RLAST_legal", [cyc(ARp(r6)), cyc(Rp(6, 0)), cyc(Rp(6, 1))], rule="RLAST"))
    r7 = ax(7, 0x480, 1)
    cases.append(Case("RLAST_interleaved_legal",
                      [cyc(ARp(r6)), cyc(ARp(r7)), cyc(Rp(7, 0)), cyc(Rp(6, 0)),
                       cyc(Rp(6, 1)), cyc(Rp(7, 1))], rule="RLAST"))
    cases.append(Case("RLAST_same_id_order",
                      [cyc(ARp(ax(6, 0x400, 0))), cyc(ARp(r6)), cyc(Rp(6, 1)), cyc(Rp(6, 1)),
                       cyc(Rp(6, 1))], CODE["RLAST"], (6, 0x400, 0), rule="RLAST"))
    cases.append(Case("R_UNSTABLE_keeps_match",
                      [cyc(ARp(ax(6, 0x400))), cyc(ARp(ax(7, 0x480))), cyc(Rp(6, 1, OKAY, 0x55, 0)),
                       cyc(Rp(7)), cyc(Rp(7))], CODE["R_UNSTABLE"], (7, 0x400, 0),
                      rule="R_UNSTABLE"))
    cases.append(Case("R_EXOKAY", _read(ax(6, 0x400), EXOKAY), CODE["R_EXOKAY"], (6, 0x400, 0),
                      rule="R_EXOKAY"))
    cases.append(Case("R_EXOKAY_legal", _read(ax(6, 0x400, 0, 2, INCR, 1), EXOKAY),
                      rule="R_EXOKAY"))
    # Liveness at its limit: the response in cycle A + limit is in time, A + limit + 1 not
    lim = 6
    hang_cfg = default_config(depth).with_(wr_limit=lim, rd_limit=lim)
    w8 = ax(8, 0x500)
    for late, name in ((1, "WR_HANG"), (0, "WR_HANG_legal")):
        cycles = [cyc(AWp(w8)), cyc(Wp())] + [cyc() for _ in range(lim - 2 + late)] + [cyc(Bp(8))]
        cases.append(Case(name, cycles, CODE["WR_HANG"] if late else None,
                          (8, 0x500, 0) if late else None, cfg=hang_cfg, rule="WR_HANG"))
    r8 = ax(8, 0x600)
    for late, name in ((1, "RD_HANG"), (0, "RD_HANG_legal")):
        cycles = [cyc(ARp(r8))] + [cyc() for _ in range(lim - 1 + late)] + [cyc(Rp(8))]
        cases.append(Case(name, cycles, CODE["RD_HANG"] if late else None,
                          (8, 0x600, 0) if late else None, cfg=hang_cfg, rule="RD_HANG"))
    return cases


def capacity_cases(params):
    """Capacity at its limits: no fault, the capacity event, checking resumes after."""
    cases = []
    max_wr, max_rd, early = params.MAX_WR, params.MAX_RD, params.EARLY_W
    ids = 1 << params.ID_W
    for extra, name in ((0, "CAP_WR_at_limit"), (1, "CAP_WR_over")):
        n = max_wr + extra
        cycles = [cyc(AWp(ax(k % ids, 0x1000 + 64 * k))) for k in range(n)]
        cycles += [cyc(Wp()) for _ in range(n)]
        cycles += [cyc(Bp(k % ids)) for k in range(n)]
        cycles += [cyc(), cyc()]
        cases.append(Case(name, cycles, caps=(1 << CAP_WR) if extra else 0, rule="CAP_WR"))
    for extra, name in ((0, "CAP_RD_at_limit"), (1, "CAP_RD_over")):
        n = max_rd + extra
        cycles = [cyc(ARp(ax(k % ids, 0x1000 + 64 * k))) for k in range(n)]
        cycles += [cyc(Rp(k % ids)) for k in range(n)]
        cases.append(Case(name, cycles, caps=(1 << CAP_RD) if extra else 0, rule="CAP_RD"))
    for extra, name in ((0, "CAP_EARLY_at_limit"), (1, "CAP_EARLY_over")):
        n = early + extra
        cycles = [cyc(Wp(0xF, 1)) for _ in range(n)]
        cycles += [cyc(AWp(ax(1, 0x1000 + 64 * k))) for k in range(n)]
        cycles += [cyc(Bp(1)) for _ in range(n)]
        cycles += [cyc(), cyc()]
        cases.append(Case(name, cycles, caps=(1 << CAP_EARLY) if extra else 0, rule="CAP_EARLY"))
    # Untracked reads of one ID up to the count's saturation: that ID stays untracked
    n = max_rd + 15
    cycles = [cyc(ARp(ax(1, 0x1000 + 64 * k))) for k in range(n)]
    cycles += [cyc(Rp(1)) for _ in range(n)] + [cyc(Rp(1))]
    cases.append(Case("CAP_RD_stuck", cycles, caps=1 << CAP_RD, rule="CAP_RD"))
    # After lost mode and a quiet cycle, a violation is caught again
    n = max_wr + 1
    cycles = [cyc(AWp(ax(1, 0x1000 + 64 * k))) for k in range(n)]
    cycles += [cyc(Wp()) for _ in range(n)] + [cyc(Bp(1)) for _ in range(n)] + [cyc(), cyc()]
    cycles += [cyc(Bp(1))]
    cases.append(Case("CAP_WR_then_B_NO_ADDR", cycles, CODE["B_NO_ADDR"], (1, 0, 0),
                      caps=1 << CAP_WR, rule="CAP_WR"))
    return cases


def all_cases(params, depth):
    cases = (handshake_cases(params, depth) + address_cases(params)
             + tracker_cases(params, depth) + capacity_cases(params))
    # Each case starts from a watched reset: the write side's quiet detector (AW, WLAST and B
    # counts) never recovers from a violation that leaves them unbalanced (a missing WLAST).
    for case in cases:
        case.cycles = ([cyc(aresetn=0)] * 2 + [cyc()] * 2 + case.cycles
                       + [cyc() for _ in range(3)])
    return cases


# -- a COMMIT of a new freeze count next to the ring's trigger ----------------------------------
@dataclass
class CommitRun:
    """Pins from a re-armed ring under `old`, with CFG_CTRL staged to the word of `new`: the
    COMMIT's register handshake in cycle `commit_at` (its S1 cycle one later), a SW_TRIGGER's
    in cycle `sw_at`. The ring's state, valid count and trigger index are hand-worked from the
    History and Configuration sections of the status chapter."""
    name: str
    old: Config
    new: Config
    cycles: list
    commit_at: int
    sw_at: int = None
    placed: bool = True
    valid: int = 0
    trig_index: int = 0


# Entries before the trigger entry; legal entries after it (more than any freeze count used).
COMMIT_LEAD = 6
COMMIT_TAIL = 20
# COMMIT S1 cycle minus the trigger's E cycle.
COMMIT_OFFSETS = range(-3, 4)


def _pair(k):
    """One legal handshake per cycle: a single-beat read of ID 1, then its R beat."""
    return cyc(ARp(ax(1, 0x40 * (k // 2 % 32)))) if k % 2 == 0 else cyc(Rp(1))


def _frozen_ring(depth, trig_seq, count):
    """(valid, trigger index) of a ring frozen `count` entries after entry `trig_seq`."""
    total = trig_seq + 1 + count
    valid = min(total, depth)
    return valid, trig_seq - (total - valid)


def commit_runs(depth: int) -> list:
    """The COMMIT's S1 cycle from three cycles before to three after the trigger's E cycle.
    The trigger's E cycle is under the set active in it: the old set when the S1 cycle is that
    E cycle or later, the new set when it is earlier; freeze_count of that set follows."""
    base = default_config(depth).with_(trig_in_en=1)
    runs = []
    lead = [_pair(k) for k in range(COMMIT_LEAD)]
    tail = [_pair(k) for k in range(COMMIT_TAIL)] + [cyc()] * 4
    triggers = (
        # kind, the trigger's pins (an entry of their own), the cycle after them, and two sets
        # (freeze_count, trig_in_en), each committed over the other
        ("fault", cyc(ARp(ax(0, 0x100, 0, 2, 3))), cyc(Rp(0)),
         ((8, 1), (2, 1))),
        ("trig_in", cyc(ARp(ax(1, 0x300)), trig=1), cyc(Rp(1)),
         ((8, 1), (2, 0))),
    )
    for kind, trigger, follower, ((count_a, en_a), (count_b, en_b)) in triggers:
        for old_set, new_set in (((count_a, en_a), (count_b, en_b)),
                                 ((count_b, en_b), (count_a, en_a))):
            old = base.with_(freeze_count=old_set[0], trig_in_en=old_set[1])
            new = base.with_(freeze_count=new_set[0], trig_in_en=new_set[1])
            for offset in COMMIT_OFFSETS:
                # the trigger's pins in cycle COMMIT_LEAD, its E cycle one later
                cycles = lead + [trigger, follower] + tail
                under = old if offset >= 0 else new
                taken = kind == "fault" or under.trig_in_en
                if taken:
                    valid, index = _frozen_ring(depth, COMMIT_LEAD, under.freeze_count)
                else:
                    valid = min(COMMIT_LEAD + 2 + COMMIT_TAIL, depth)
                    index = valid
                name = (f"{kind}_{old.trig_in_en}x{old.freeze_count}_to_"
                        f"{new.trig_in_en}x{new.freeze_count}_s1{offset:+d}")
                runs.append(CommitRun(name, old, new, cycles, COMMIT_LEAD + offset,
                                      placed=bool(taken), valid=valid, trig_index=index))
    # SW_TRIGGER next to the COMMIT, a handshake (an entry) in every cycle: the trigger entry
    # is the one of the SW_TRIGGER's S1 cycle, under the old set when that cycle is the
    # COMMIT's S1 cycle or earlier.
    commit_at = 4
    for old_count, new_count in ((8, 2), (2, 8)):
        old = base.with_(freeze_count=old_count)
        new = base.with_(freeze_count=new_count)
        for offset in (-3, -2, -1, 1, 2, 3):
            sw_at = commit_at + offset
            count = old_count if offset < 0 else new_count
            valid, index = _frozen_ring(depth, sw_at, count)
            cycles = [_pair(k) for k in range(COMMIT_TAIL + 4)] + [cyc()] * 4
            runs.append(CommitRun(f"sw_trigger_{old_count}_to_{new_count}_sw{offset:+d}",
                                  old, new, cycles, commit_at, sw_at=sw_at, valid=valid,
                                  trig_index=index))
    return runs
