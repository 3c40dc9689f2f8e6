"""Mode tracking and every timing and bank-state rule of the DDR3 checker, exact in nCK.

The model keeps absolute nCK times of the latest events (not the design's saturating
counters): a distance is the difference of two times, and "no event yet" never violates.
"""

from dataclasses import dataclass, field

from .decode import Decoded, decode_slot
from .defs import (ACT, BANKS, BL_BC4, BL_BL8, BL_OTF, BL_RSVD, F, MRS, NOP, PRE, PREA, RD,
                   REF, RSVD, SRE, WR, ZQCL, ZQCS, Config, mr0_cl, mr0_nwr, mr1_al_mode,
                   mr2_cwl)

UNKNOWN, IDLE, OPEN, AUTO = range(4)
# CKE change kinds and ZQ kinds.
CKE_FALL, CKE_PDX, CKE_SRX = range(3)
ZQ_INIT, ZQ_LONG, ZQ_SHORT = range(3)


@dataclass
class Violation:
    slot: int
    rank: int
    code: int
    shortfall: int


@dataclass
class RankMode:
    """MR0, MR1, MR2 values of a rank; None: no MRS to that register yet (configured value)."""
    bl_mode: int | None = None
    cl: int | None = None
    nwr: int | None = None
    al_mode: int | None = None
    cwl: int | None = None

    def resolve(self, cfg: Config) -> dict:
        bl_mode = cfg.bl_mode if self.bl_mode is None else self.bl_mode
        cl = cfg.cl if self.cl is None else self.cl
        nwr = cfg.nwr if self.nwr is None else self.nwr
        al_mode = cfg.al_mode if self.al_mode is None else self.al_mode
        cwl = cfg.cwl if self.cwl is None else self.cwl
        if bl_mode == BL_RSVD:
            bl_mode = BL_BL8
        al = {1: cl - 1, 2: cl - 2}.get(al_mode, 0)
        return {"bl_mode": bl_mode, "cl": cl, "nwr": nwr, "al": al, "cwl": cwl,
                "rl": al + cl, "wl": al + cwl}


@dataclass
class BankState:
    state: int = UNKNOWN
    auto_by_wr: bool = False
    t_act: int | None = None
    t_pre: int | None = None
    t_rd: int | None = None
    t_wr: int | None = None
    wr_half: int = 4  # burst term BL/2 of the latest WR or WRA


@dataclass
class RankState:
    banks: list = field(default_factory=lambda: [BankState() for _ in range(BANKS)])
    acts: list = field(default_factory=list)  # times of the latest four ACTs
    t_rd: int | None = None
    rd_half: int = 4  # READ-to-WRITE burst term of the latest RD: 2 when it was chopped
    t_wr: int | None = None
    wr_half: int = 4  # burst term BL/2 of the latest WR
    t_ref: int | None = None
    t_mrs: int | None = None
    t_zq: int | None = None
    zq_kind: int = ZQ_LONG
    zq_init_pending: bool = False
    t_cke: int | None = None
    cke_kind: int = CKE_FALL
    # Refresh debt: armed by the first REF, SRX or ACT after a reset; the debt D (-8 .. 9)
    # and the counted nCK still to go to the next tREFI tick.
    armed: bool = False
    debt: int = 0
    refi_left: int = 0
    mode: RankMode = field(default_factory=RankMode)


def floor0(value: int) -> int:
    return max(value, 0)


def dist(now: int, then: int | None) -> int | None:
    return None if then is None else now - then


class RulesModel:
    """Decode, mode tracking and rules of the checker, one DFI cycle per step()."""

    def __init__(self, phases: int, ranks: int):
        self.phases = phases
        self.ranks = ranks
        self.cycle = 0  # DFI cycle of the next step, counted from the model's start
        self.reset()

    def reset(self):
        """rst_ni: every bank UNKNOWN, every counter saturated, the configured mode."""
        self.rank = [RankState() for _ in range(self.ranks)]
        # The CKE of a running controller is unknown after rst_ni: in the first cycle taken
        # from the pins, slot 0's previous CKE is its own, so a reset shows no CKE edge.
        self.cke_prev = None
        self.self_ref = 0

    def dram_reset(self):
        """DRAM reset: every bank IDLE, counters saturated, debt disarmed, ZQ init pending."""
        for index in range(self.ranks):
            rank = RankState(banks=[BankState(state=IDLE) for _ in range(BANKS)])
            rank.zq_init_pending = True
            self.rank[index] = rank
        self.self_ref = 0

    # ---------------------------------------------------------------------------------------
    def step(self, slots, reset_n: int, cfg: Config):
        """Check one DFI cycle; return (decoded slots, raw fault vector, violations).

        slots: the cycle's Slot objects; reset_n: the dfi_reset_n pin of the cycle; cfg: the
        configuration the cycle's commands are checked against. Violations are every raw
        (slot, rank, code, shortfall), unfiltered by the enables.
        """
        time0 = self.cycle * self.phases
        self.cycle += 1
        modes = [rank.mode.resolve(cfg) for rank in self.rank]
        dram_rst = not reset_n
        if self.cke_prev is None:
            self.cke_prev = slots[0].cke & ((1 << self.ranks) - 1)
        decoded = []
        violations = []
        for index, slot in enumerate(slots):
            self_ref_before = 0 if dram_rst else self.self_ref
            dec = decode_slot(slot, self.ranks, self.cke_prev, self_ref_before,
                              lambda r: modes[r]["bl_mode"])
            decoded.append(dec)
            if not dram_rst:
                self._slot(index, time0 + index, dec, modes, cfg, violations)
            self.cke_prev = dec.cke
        if dram_rst:
            self.dram_reset()
        fault_vec = 0
        for viol in violations:
            fault_vec |= 1 << viol.code
        return decoded, fault_vec, violations

    # ---------------------------------------------------------------------------------------
    def _slot(self, slot: int, now: int, dec: Decoded, modes, cfg: Config, out: list):
        def fault(rank, code, shortfall=0):
            out.append(Violation(slot, rank, code, shortfall))

        def check(rank, code, distance, limit):
            """Record a violation when distance < limit (no earlier event never violates)."""
            if distance is not None and distance < limit:
                fault(rank, code, limit - distance)
                return True
            return False

        updates = []  # state updates after every check of the slot
        for r in range(self.ranks):
            rs = self.rank[r]
            mode = modes[r]
            cke_prev = (dec.cke_prev >> r) & 1
            cke_now = (dec.cke >> r) & 1
            in_sr = (dec.self_ref >> r) & 1
            selected = (dec.rank_mask >> r) & 1 and dec.bus != NOP

            # Refresh debt: a slot counts when the rank is armed and was not in self-refresh
            # before it; the counted slot in which the tREFI clock runs out is a tick.
            tick = False
            if rs.armed and not in_sr:
                rs.refi_left -= 1
                if rs.refi_left == 0:
                    tick = True
                    rs.refi_left = cfg.t_refi
            armed_before = rs.armed

            executes = False
            cmd = NOP
            if selected:
                bus_is_ref = dec.bus == REF
                if not cke_prev or (not cke_now and not bus_is_ref):
                    fault(r, F["CKE_LOW"])
                if dec.cmd == RSVD:
                    fault(r, F["RESERVED"])
                elif cke_prev and (cke_now or bus_is_ref):
                    executes = True
                    cmd = dec.cmd
                    if bus_is_ref:
                        cmd = REF if cke_now else SRE

            # CKE change of this rank in this slot.
            cke_event = None
            if cke_prev != cke_now:
                if not cke_now:
                    cke_event = CKE_FALL
                    check(r, F["TCKE"], dist(now, rs.t_cke), cfg.t_cke)
                    if not (executes and cmd == SRE):
                        # Power-down entry: tMOD and ZQ also bound it.
                        check(r, F["TMOD"], dist(now, rs.t_mrs), cfg.t_mod)
                        check(r, F["TZQ"], dist(now, rs.t_zq), self._zq_limit(rs, cfg))
                elif in_sr:
                    cke_event = CKE_SRX
                    check(r, F["TCKE"], dist(now, rs.t_cke), cfg.t_ckesr)
                else:
                    cke_event = CKE_PDX
                    check(r, F["TCKE"], dist(now, rs.t_cke), cfg.t_cke)

            if executes:
                self._bus_command(r, rs, mode, cmd, dec, now, cfg, check, fault)
            if cke_event is not None:
                updates.append((r, cke_event))
            ref = executes and cmd == REF
            if armed_before:
                if tick and not ref:
                    if rs.debt == 8:
                        # The ninth postponed refresh, at the nCK of its tick.
                        fault(r, F["REFRESH_OWED"])
                    rs.debt = min(rs.debt + 1, 9)
                elif ref and not tick:
                    rs.debt = max(rs.debt - 1, -8)
            elif ref or (executes and cmd == ACT) or cke_event == CKE_SRX:
                self._arm(rs, cfg)

        for r, kind in updates:
            rs = self.rank[r]
            rs.t_cke = now
            rs.cke_kind = kind
            if kind == CKE_SRX:
                self.self_ref &= ~(1 << r)
            elif kind == CKE_PDX:
                self.self_ref &= ~(1 << r)

    @staticmethod
    def _arm(rs: RankState, cfg: Config):
        """Arming slot: the debt starts at 0 and the first tick is tREFI counted nCK later."""
        rs.armed = True
        rs.debt = 0
        rs.refi_left = cfg.t_refi

    def _zq_limit(self, rs: RankState, cfg: Config) -> int:
        return {ZQ_INIT: cfg.t_zqinit, ZQ_LONG: cfg.t_zqoper, ZQ_SHORT: cfg.t_zqcs}[rs.zq_kind]

    def _bus_command(self, r, rs, mode, cmd, dec, now, cfg, check, fault):
        bank = rs.banks[dec.bank]
        # Rank-wide timing of every executed bus command.
        check(r, F["TRFC"], dist(now, rs.t_ref), cfg.t_rfc)
        if cmd != MRS:
            check(r, F["TMOD"], dist(now, rs.t_mrs), cfg.t_mod)
        check(r, F["TZQ"], dist(now, rs.t_zq), self._zq_limit(rs, cfg))
        if rs.t_cke is not None and rs.cke_kind == CKE_PDX:
            check(r, F["TXP"], dist(now, rs.t_cke), cfg.t_xp)
        if rs.t_cke is not None and rs.cke_kind == CKE_SRX:
            check(r, F["TXS"], dist(now, rs.t_cke), cfg.t_xsdll if cmd == RD else cfg.t_xs)

        def trp_of(bk: BankState) -> tuple[int | None, int]:
            """Distance and limit of tRP for an ACT (or an all-bank command) to bank bk."""
            if bk.state == IDLE:
                return dist(now, bk.t_pre), cfg.t_rp
            if bk.state == AUTO and not bk.auto_by_wr:
                return dist(now, bk.t_rd), mode["al"] + max(cfg.t_rtp, 4) + cfg.t_rp
            if bk.state == AUTO:
                return dist(now, bk.t_wr), mode["wl"] + bk.wr_half + mode["nwr"] + cfg.t_rp
            return None, 0

        if cmd == ACT:
            if bank.state == OPEN:
                fault(r, F["ACT_OPEN"])
            distance, limit = trp_of(bank)
            check(r, F["TRP"], distance, limit)
            check(r, F["TRC"], dist(now, bank.t_act), cfg.t_rc)
            check(r, F["TRRD"], dist(now, rs.acts[-1] if rs.acts else None), cfg.t_rrd)
            if len(rs.acts) >= 4:
                check(r, F["TFAW"], dist(now, rs.acts[-4]), cfg.t_faw)
            bank.state = OPEN
            bank.t_act = now
            rs.acts = (rs.acts + [now])[-4:]
        elif cmd in (RD, WR):
            if bank.state in (IDLE, AUTO):
                fault(r, F["CMD_CLOSED"])
            check(r, F["TRCD"], dist(now, bank.t_act), floor0(cfg.t_rcd - mode["al"]))
            if cmd == RD:
                check(r, F["TCCD"], dist(now, rs.t_rd), cfg.t_ccd)
                check(r, F["TWTR"], dist(now, rs.t_wr),
                      floor0(mode["wl"] + rs.wr_half + cfg.t_wtr))
            else:
                check(r, F["TCCD"], dist(now, rs.t_wr), cfg.t_ccd)
                check(r, F["TRTW"], dist(now, rs.t_rd),
                      floor0(mode["rl"] + rs.rd_half + 2 - mode["wl"]))
            if bank.state == UNKNOWN:
                bank.state = OPEN
            # The write-side terms (tWTR, tWR, WRA to ACT) count BL/2 as 2 only under BC4
            # fixed in the rank's MR0: a WR chopped on the fly (A12 low) is timed as a BL8.
            # The READ-to-WRITE term of a RD is 2 whenever the RD is chopped, by MR0 or on the
            # fly with A12 low (JEDEC DDR3 SDRAM Standard, section 4.13 "READ Operation",
            # READ (BC4) to WRITE (BC4) OTF: RL + tCCD/2 + 2tCK - WL). The event keeps its
            # burst term.
            half = 2 if mode["bl_mode"] == BL_BC4 else 4
            a12 = (dec.addr >> 12) & 1
            chopped = mode["bl_mode"] == BL_BC4 or (mode["bl_mode"] == BL_OTF and not a12)
            if cmd == RD:
                bank.t_rd = now
                rs.t_rd = now
                rs.rd_half = 2 if chopped else 4
            else:
                bank.t_wr = now
                bank.wr_half = half
                rs.t_wr = now
                rs.wr_half = half
            if dec.ap:
                bank.state = AUTO
                bank.auto_by_wr = cmd == WR
        elif cmd in (PRE, PREA):
            targets = [dec.bank] if cmd == PRE else list(range(BANKS))
            worst = {}
            for index in targets:
                bk = rs.banks[index]
                if bk.state == OPEN:
                    half = bk.wr_half
                    for code, distance, limit in (
                            ("TRAS", dist(now, bk.t_act), cfg.t_ras),
                            ("TRTP", dist(now, bk.t_rd), mode["al"] + max(cfg.t_rtp, 4)),
                            ("TWR", dist(now, bk.t_wr), mode["wl"] + half + cfg.t_wr)):
                        if distance is not None and distance < limit and code not in worst:
                            worst[code] = limit - distance  # lowest violating bank's
                    bk.state = IDLE
                    bk.t_pre = now
                elif bk.state == UNKNOWN:
                    bk.state = IDLE
            for code in ("TRAS", "TRTP", "TWR"):
                if code in worst:
                    fault(r, F[code], worst[code])
        elif cmd in (REF, SRE, MRS, ZQCL, ZQCS):
            if any(bk.state == OPEN for bk in rs.banks):
                fault(r, F["NOT_IDLE"])
            for bk in rs.banks:
                distance, limit = trp_of(bk) if bk.state in (IDLE, AUTO) else (None, 0)
                if distance is not None and distance < limit:
                    fault(r, F["TRP"], limit - distance)
                    break
            if cmd == MRS:
                check(r, F["TMRD"], dist(now, rs.t_mrs), cfg.t_mrd)
            for bk in rs.banks:
                bk.state = IDLE
            if cmd == REF:
                rs.t_ref = now
            elif cmd == SRE:
                self.self_ref |= 1 << r
            elif cmd == MRS:
                rs.t_mrs = now
                self._mrs(rs, dec.bank, dec.addr)
            else:
                rs.t_zq = now
                if cmd == ZQCS:
                    rs.zq_kind = ZQ_SHORT
                elif rs.zq_init_pending:
                    rs.zq_kind = ZQ_INIT
                    rs.zq_init_pending = False
                else:
                    rs.zq_kind = ZQ_LONG

    def _mrs(self, rs: RankState, bank: int, opcode: int):
        """Mode update of an executed, non-reserved MRS; it takes effect from the next cycle."""
        if bank == 0:
            rs.mode.bl_mode = opcode & 0x3
            rs.mode.cl = mr0_cl(opcode)
            rs.mode.nwr = mr0_nwr(opcode)
        elif bank == 1:
            rs.mode.al_mode = mr1_al_mode(opcode)
        elif bank == 2:
            rs.mode.cwl = mr2_cwl(opcode)


def first_violation(violations, fault_en: int):
    """The cycle's first enabled violation: lowest slot, then rank, then code."""
    enabled = [v for v in violations if (fault_en >> v.code) & 1]
    if not enabled:
        return None
    return min(enabled, key=lambda v: (v.slot, v.rank, v.code))


