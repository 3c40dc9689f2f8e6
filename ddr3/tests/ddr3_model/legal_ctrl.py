"""Legal DDR3 controller model: random legal command traffic on the DFI command slots.

It keeps its own earliest-issue times per bank and rank, set from the standard's command-to-
command delays when each command is issued, and issues a command the moment it becomes legal
often enough that every rule is met exactly at its boundary in some cycles, in every slot.
"""

import random
from dataclasses import dataclass, field

from .decode import Slot, encode
from .defs import (ACT, BANKS, BL_BC4, BL_BL8, BL_OTF, MRS, PRE, PREA, RD, REF, SRE, WR,
                   ZQCL, ZQCS, Config, mr0_opcode, mr1_opcode, mr2_opcode)

ACTIVE, POWER_DOWN, SELF_REFRESH = range(3)
NWR_VALUES = [5, 6, 7, 8, 10, 12, 14, 16]


@dataclass
class CtrlBank:
    open: bool = False
    row: int = 0
    act_ok: int = 0  # earliest ACT (tRP, tRC, auto-precharge)
    rdwr_ok: int = 0  # earliest RD/WR (tRCD - AL)
    pre_ok: int = 0  # earliest PRE (tRAS, tRTP, tWR)
    t_act: int = -(1 << 30)


@dataclass
class CtrlRank:
    banks: list = field(default_factory=lambda: [CtrlBank() for _ in range(BANKS)])
    acts: list = field(default_factory=list)
    act_ok: int = 0  # tRRD, tFAW
    rd_ok: int = 0  # tCCD, tWTR
    wr_ok: int = 0  # tCCD, read to write
    rd_chop_wr_at: int | None = None  # read-to-write limit of the latest RD if it was chopped
    any_ok: int = 0  # tRFC, tZQ, tXP, tXS
    rd_any_ok: int = 0  # tXSDLL
    nonmrs_ok: int = 0  # tMOD
    mrs_ok: int = 0  # tMRD
    idle_ok: int = 0  # tRP of every bank (REF, SRE, MRS, ZQ)
    pde_ok: int = 0  # power-down entry: tMOD, tZQ, tRDPDEN, tWRPDEN
    cke_ok: int = 0  # next CKE change: tCKE, tCKESR
    cke: int = 0
    power: int = POWER_DOWN
    power_until: int = 0
    mrs_cycle: int = -1  # DFI cycle of the latest MRS: later commands wait for the next one
    # Refresh debt as the checker counts it: armed by the first REF, SRX or ACT, +1 per tREFI
    # tick (counted nCK outside self-refresh), -1 per REF, a tick and a REF in one slot cancel.
    armed: bool = False
    debt: int = 0
    refi_left: int = 0
    tick_now: bool = False  # this slot is a tick not yet paid by a REF
    ref_target: int = 0
    goal: str | None = None
    ref_hold: bool = False  # issue the REF exactly at its target
    mrs_queue: list = field(default_factory=list)
    zq_init_pending: bool = True
    mode: dict = field(default_factory=dict)


class LegalController:
    """Issues legal traffic slot by slot. next_cycle() returns the Slot list of one DFI cycle.

    Options (keyword arguments): p_issue (chance to issue an eligible command at once, so
    boundaries are hit), p_idle (chance of an idle slot), features (set of 'pd', 'sr', 'mrs',
    'zq', 'bc4', 'ap', 'prea', 'pre_idle', 'nop'), ref_slack (0..1: REF gaps of up to ref_slack x
    9 x tREFI, never past the nCK at which the refresh debt would exceed 8; some REFs go at that
    last legal nCK, some are pulled in), p_violate (chance
    per slot that commands are eligible one nCK early: injected violations), chopped_rd (a WR
    may follow a chopped RD, BC4 fixed or on the fly with A12 low, at the read-to-write term 2;
    off: a RD chopped on the fly is spaced from a WR as a BL8, legal but 2 nCK more than it
    needs).
    """

    def __init__(self, phases: int, ranks: int, cfg: Config, seed: int, row_w: int = 16,
                 p_issue: float = 0.7, p_idle: float = 0.2, features=None,
                 ref_slack: float = 0.5, start_cke_low: bool = True,
                 p_violate: float = 0.0, chopped_rd: bool = False):
        self.phases = phases
        self.ranks = ranks
        self.cfg = cfg
        self.row_w = row_w
        self.rng = random.Random(seed)
        self.p_issue = p_issue
        self.p_idle = p_idle
        self.features = set(features if features is not None else
                            {"pd", "sr", "mrs", "zq", "bc4", "ap", "prea", "pre_idle", "nop"})
        self.ref_slack = ref_slack
        # Chance per slot that commands become eligible one nCK early: a violation of one
        # nCK in the middle of legal traffic (the model decides which rule, if any).
        self.p_violate = p_violate
        self.chopped_rd = chopped_rd
        self.chopped_rd_to_wr = 0  # WRs issued at the read-to-write limit of a chopped RD
        self.slack = 0
        self.now = 0  # nCK of the next slot
        self.rank = [CtrlRank() for _ in range(ranks)]
        for rank in self.rank:
            rank.mode = self._cfg_mode()
            rank.cke = 0 if start_cke_low else 1
            rank.power = POWER_DOWN if start_cke_low else ACTIVE
            rank.power_until = 0
            rank.ref_target = self._first_ref_target()
        self.issued = {}  # command name -> count
        self.boundary_hits = 0

    # ---------------------------------------------------------------------------------------
    def _cfg_mode(self) -> dict:
        cfg = self.cfg
        return {"bl_mode": cfg.bl_mode, "cl": cfg.cl, "cwl": cfg.cwl, "al_mode": cfg.al_mode,
                "nwr": cfg.nwr}

    @staticmethod
    def _latencies(mode: dict) -> tuple[int, int, int]:
        al = {1: mode["cl"] - 1, 2: mode["cl"] - 2}.get(mode["al_mode"], 0)
        return al, al + mode["cl"], al + mode["cwl"]

    def _first_ref_target(self) -> int:
        return self.now + self.rng.randint(self.cfg.t_refi // 2, self.cfg.t_refi)

    def _new_ref_target(self, rank: CtrlRank) -> int:
        """The next REF's target after a REF or an SRX: at the last legal nCK now and then
        (the debt reaches 8), a pulled-in one, quick ones while the debt is high, else a gap of
        up to ref_slack x 9 x tREFI, never past the deadline."""
        cfg, now = self.cfg, self.now
        deadline = self._deadline(rank)
        roll = self.rng.random()
        if roll < 0.15:
            return deadline
        if roll < 0.25 and rank.debt > -8:
            return min(deadline, now + self.rng.randint(cfg.t_rfc + 1,
                                                        cfg.t_rfc + 1 + cfg.t_refi // 4))
        if rank.debt >= 4:
            return min(deadline, now + self.rng.randint(cfg.t_rfc + 1,
                                                        max(cfg.t_rfc + 1, cfg.t_refi // 2)))
        low = max(cfg.t_rfc + 1, cfg.t_refi // 2)
        high = max(low, int(9 * cfg.t_refi * self.ref_slack))
        return min(deadline, now + self.rng.randint(low, high))

    def _arm(self, rank: CtrlRank):
        rank.armed = True
        rank.debt = 0
        rank.refi_left = self.cfg.t_refi
        rank.tick_now = False

    def _debt_begin(self):
        """Start of a slot: the tREFI clock of every armed rank not in self-refresh."""
        for rank in self.rank:
            rank.tick_now = False
            if rank.armed and rank.power != SELF_REFRESH:
                rank.refi_left -= 1
                if rank.refi_left <= 0:
                    rank.tick_now = True
                    rank.refi_left = self.cfg.t_refi

    def _debt_ref(self, rank: CtrlRank):
        """A REF to the rank in this slot: it arms, pays this slot's tick or lowers the debt."""
        if not rank.armed:
            self._arm(rank)
        elif rank.tick_now:
            rank.tick_now = False
        else:
            rank.debt = max(rank.debt - 1, -8)

    def _debt_end(self):
        for rank in self.rank:
            if rank.tick_now:
                rank.debt = min(rank.debt + 1, 9)
                rank.tick_now = False

    def _deadline(self, rank: CtrlRank) -> int:
        """Last nCK at which a REF keeps the debt at 8 or below: the tick that would take it
        from 8 to 9 (a REF in that tick's slot pays it)."""
        if not rank.armed:
            return 1 << 30
        if rank.tick_now and rank.debt >= 8:
            return self.now
        debt = rank.debt + int(rank.tick_now)
        return self.now + rank.refi_left + (8 - debt) * self.cfg.t_refi

    def set_config(self, cfg: Config):
        """New limits (a COMMIT): later commands are timed with them."""
        self.cfg = cfg

    def dram_reset(self):
        """The DRAM was reset: every bank closed, the configured mode, CKE low."""
        for index in range(self.ranks):
            rank = CtrlRank()
            rank.mode = self._cfg_mode()
            rank.cke = 0
            rank.power = POWER_DOWN
            rank.power_until = self.now + 4
            rank.ref_target = self._first_ref_target()
            self.rank[index] = rank

    # ---------------------------------------------------------------------------------------
    def next_cycle(self) -> list:
        slots = []
        for _ in range(self.phases):
            slots.append(self._next_slot())
            self.now += 1
        return slots

    def _count(self, name: str):
        self.issued[name] = self.issued.get(name, 0) + 1

    def _ready(self, when: int) -> bool:
        """Eligible in this slot (one nCK early when this slot injects a violation)."""
        return when <= self.now + self.slack

    def _next_slot(self) -> Slot:
        self._debt_begin()
        slot = self._choose_slot()
        self._debt_end()
        return slot

    def _choose_slot(self) -> Slot:
        now = self.now
        self.slack = 1 if self.p_violate and self.rng.random() < self.p_violate else 0
        cke_word = 0
        cke_changes = {}
        # CKE events first: each rank on its own, so one may change CKE while another rank gets
        # a command in the same slot.
        for index, rank in enumerate(self.rank):
            event = self._cke_event(index, rank)
            if event:
                cke_changes[index] = event
        for index, rank in enumerate(self.rank):
            cke_word |= rank.cke << index
        candidates = []
        for index, rank in enumerate(self.rank):
            if index in cke_changes and cke_changes[index] != "SRE":
                continue
            for cand in self._candidates(index, rank):
                candidates.append((index,) + cand)
        # A REF at its deadline goes first, to every rank due (one REF to several ranks).
        urgent = [c for c in candidates if c[1] == REF and
                  (c[-1] == now and self.rank[c[0]].ref_hold or self._refresh_margin(
                      self.rank[c[0]]) < 40)]
        if urgent:
            mask = 0
            for cand in urgent:
                mask |= 1 << cand[0]
            return self._issue_ref(mask, cke_word)
        # SRE is a REF with CKE falling: it is a bus command of its rank.
        sre = [c for c in candidates if c[1] == SRE]
        if sre:
            choice = sre[0]
        elif candidates and self.rng.random() >= self.p_idle:
            eligible_now = [c for c in candidates if c[-1] == now]
            if eligible_now and self.rng.random() < self.p_issue:
                choice = self.rng.choice(eligible_now)
                self.boundary_hits += 1
            elif self.rng.random() < self.p_issue:
                choice = self.rng.choice(candidates)
            else:
                choice = None
        else:
            choice = None
        if choice is None:
            return self._idle_slot(cke_word)
        index, cmd, bank, extra, _ = choice
        return self._issue(index, cmd, bank, extra, cke_word)

    def _idle_slot(self, cke_word: int) -> Slot:
        all_ranks = (1 << self.ranks) - 1
        garbage = self.rng.getrandbits(self.row_w)
        bank = self.rng.getrandbits(3)
        if "nop" in self.features and self.rng.random() < 0.2:
            # A NOP with a chip select low to an active rank, not a DES.
            active = [i for i, r in enumerate(self.rank) if r.cke and (cke_word >> i) & 1]
            if active:
                mask = 1 << self.rng.choice(active)
                return Slot(cke=cke_word, cs_n=all_ranks & ~mask, bank=bank, address=garbage)
        return Slot(cke=cke_word, cs_n=all_ranks, ras_n=self.rng.getrandbits(1),
                    cas_n=self.rng.getrandbits(1), we_n=self.rng.getrandbits(1), bank=bank,
                    address=garbage)

    # ---------------------------------------------------------------------------------------
    def _cke_event(self, index: int, rank: CtrlRank) -> str | None:
        """Power-down entry and exit, self-refresh exit (SRE comes with its REF)."""
        now, cfg = self.now, self.cfg
        if rank.power == POWER_DOWN and now >= rank.power_until and now >= rank.cke_ok:
            rank.cke = 1
            rank.power = ACTIVE
            rank.cke_ok = now + cfg.t_cke
            rank.any_ok = max(rank.any_ok, now + cfg.t_xp)
            self._count("PDX")
            return "PDX"
        if rank.power == SELF_REFRESH and now >= rank.power_until and now >= rank.cke_ok:
            rank.cke = 1
            rank.power = ACTIVE
            rank.cke_ok = now + cfg.t_cke
            rank.any_ok = max(rank.any_ok, now + cfg.t_xs)
            rank.rd_any_ok = max(rank.rd_any_ok, now + cfg.t_xsdll)
            if not rank.armed:
                self._arm(rank)
            rank.ref_target = self._new_ref_target(rank)
            self._count("SRX")
            return "SRX"
        if (rank.power == ACTIVE and rank.goal is None and "pd" in self.features
                and now >= rank.cke_ok and now >= rank.pde_ok
                and self._refresh_margin(rank) > 400 and self.rng.random() < 0.002):
            rank.cke = 0
            rank.power = POWER_DOWN
            rank.cke_ok = now + cfg.t_cke
            rank.power_until = now + self.rng.choice([cfg.t_cke, cfg.t_cke + 1,
                                                      self.rng.randint(cfg.t_cke, 120)])
            self._count("PDE")
            return "PDE"
        return None

    def _refresh_margin(self, rank: CtrlRank) -> int:
        return self._deadline(rank) - self.now

    def _candidates(self, index: int, rank: CtrlRank):
        """Commands this rank may issue now: (cmd, bank, extra, earliest time)."""
        now, cfg = self.now, self.cfg
        if rank.power != ACTIVE or not rank.cke:
            return []
        if rank.mrs_cycle == now // self.phases:
            only_mrs = True
        else:
            only_mrs = False
        out = []
        base = max(rank.any_ok, rank.nonmrs_ok)
        # Goals that need every bank idle.
        if rank.goal is None:
            margin = self._refresh_margin(rank)
            if now >= rank.ref_target - 300:
                rank.goal = "ref"
                rank.ref_hold = self.rng.random() < 0.5
            elif self.rng.random() < 0.004 and margin > 1500:
                options = ["ref"]
                if "mrs" in self.features:
                    options.append("mrs")
                if "zq" in self.features:
                    options.append("zq")
                if "sr" in self.features and margin > 2500:
                    options.append("sre")
                rank.goal = self.rng.choice(options)
                rank.ref_hold = False
                if rank.goal == "mrs":
                    rank.mrs_queue = self._mrs_sequence(rank)
        open_banks = [b for b in range(BANKS) if rank.banks[b].open]
        if rank.goal is not None:
            if open_banks:
                for b in open_banks:
                    when = max(base, rank.banks[b].pre_ok)
                    if not only_mrs and self._ready(when):
                        out.append((PRE, b, None, when))
                if "prea" in self.features:
                    when = max([base] + [rank.banks[b].pre_ok for b in open_banks])
                    if not only_mrs and self._ready(when):
                        out.append((PREA, 0, None, when))
                return out
            goal = rank.goal
            if goal == "mrs":
                when = max(rank.any_ok, rank.mrs_ok, rank.idle_ok)
                if self._ready(when):
                    out.append((MRS, rank.mrs_queue[0][0], rank.mrs_queue[0][1], when))
                return out
            when = max(base, rank.idle_ok)
            if only_mrs:
                return out
            if goal == "ref":
                if rank.ref_hold:
                    when = max(when, rank.ref_target)
                if self._ready(when):
                    out.append((REF, 0, None, when))
            elif goal == "zq":
                kind = ZQCL if rank.zq_init_pending or self.rng.random() < 0.5 else ZQCS
                if self._ready(when):
                    out.append((kind, 0, None, when))
            elif goal == "sre":
                if self._ready(max(when, rank.cke_ok)):
                    out.append((SRE, 0, None, max(when, rank.cke_ok)))
            return out
        if only_mrs:
            return out
        # Traffic.
        closed = [b for b in range(BANKS) if not rank.banks[b].open]
        for b in closed:
            when = max(base, rank.banks[b].act_ok, rank.act_ok)
            if self._ready(when):
                out.append((ACT, b, None, when))
        for b in open_banks:
            bank = rank.banks[b]
            when_rd = max(base, bank.rdwr_ok, rank.rd_ok, rank.rd_any_ok)
            if self._ready(when_rd):
                out.append((RD, b, None, when_rd))
            when_wr = max(base, bank.rdwr_ok, rank.wr_ok)
            if self._ready(when_wr):
                out.append((WR, b, None, when_wr))
            when_pre = max(base, bank.pre_ok)
            if self._ready(when_pre) and self.rng.random() < 0.3:
                out.append((PRE, b, None, when_pre))
        if "pre_idle" in self.features and closed and self.rng.random() < 0.02:
            b = self.rng.choice(closed)
            if self._ready(base):
                out.append((PRE, b, None, base))
        return out

    def _issue_ref(self, mask: int, cke_word: int) -> Slot:
        now = self.now
        for index in range(self.ranks):
            if (mask >> index) & 1:
                rank = self.rank[index]
                rank.any_ok = max(rank.any_ok, now + self.cfg.t_rfc)
                rank.pde_ok = max(rank.pde_ok, now + 1)
                self._debt_ref(rank)
                rank.ref_target = self._new_ref_target(rank)
                rank.goal = None
        self._count("REF" if mask & (mask - 1) == 0 else "REF_MULTI")
        return encode(REF, mask, cke_word, self.ranks, bank=self.rng.getrandbits(3))

    def _mrs_sequence(self, rank: CtrlRank) -> list:
        """A random new mode, as MR2, MR1, MR0 writes (bank, opcode, new mode)."""
        mode = dict(rank.mode)
        mode["cl"] = self.rng.randint(5, 16)
        mode["cwl"] = self.rng.randint(5, 12)
        mode["al_mode"] = self.rng.choice([0, 0, 1, 2])
        mode["nwr"] = self.rng.choice(NWR_VALUES)
        mode["bl_mode"] = self.rng.choice([BL_BL8, BL_OTF, BL_BC4] if "bc4" in self.features
                                          else [BL_BL8])
        sequence = [(2, mr2_opcode(mode["cwl"])), (3, 0), (1, mr1_opcode(mode["al_mode"])),
                    (0, mr0_opcode(mode["bl_mode"], mode["cl"], mode["nwr"]))]
        self.rng.shuffle(sequence)
        return [(bank, opcode, mode) for bank, opcode in sequence]

    # ---------------------------------------------------------------------------------------
    def _issue(self, index: int, cmd: int, bank: int, extra, cke_word: int) -> Slot:
        now, cfg = self.now, self.cfg
        rank = self.rank[index]
        al, rl, wl = self._latencies(rank.mode)
        mask = 1 << index
        names = {ACT: "ACT", RD: "RD", WR: "WR", PRE: "PRE", PREA: "PREA", REF: "REF",
                 SRE: "SRE", MRS: "MRS", ZQCL: "ZQCL", ZQCS: "ZQCS"}
        name = names[cmd]
        if cmd == ACT:
            bk = rank.banks[bank]
            bk.open = True
            bk.row = self.rng.getrandbits(self.row_w)
            bk.t_act = now
            bk.rdwr_ok = now + max(cfg.t_rcd - al, 1)
            bk.pre_ok = max(bk.pre_ok, now + cfg.t_ras)
            bk.act_ok = now + cfg.t_rc
            rank.acts = (rank.acts + [now])[-4:]
            rank.act_ok = now + cfg.t_rrd
            if len(rank.acts) == 4:
                rank.act_ok = max(rank.act_ok, rank.acts[0] + cfg.t_faw)
            rank.pde_ok = max(rank.pde_ok, now + 1)
            if not rank.armed:
                # The first ACT after a reset arms the refresh debt: the first REF is due
                # within 9 x tREFI of it.
                self._arm(rank)
                rank.ref_target = min(rank.ref_target, self._deadline(rank))
            slot = encode(ACT, mask, cke_word, self.ranks, bank=bank, addr=bk.row)
        elif cmd in (RD, WR):
            bk = rank.banks[bank]
            bl_mode = rank.mode["bl_mode"]
            if bl_mode == BL_OTF:
                chop = "bc4" in self.features and self.rng.random() < 0.5
            else:
                chop = bl_mode == BL_BC4
            a12 = 0 if chop else 1
            if bl_mode != BL_OTF:
                a12 = self.rng.getrandbits(1)  # ignored by the DRAM outside on-the-fly mode
            # BL/2 of a WR is 2 only under BC4 fixed: a write chopped on the fly times as a
            # BL8. The read-to-write term of a RD is 2 when the RD is chopped, BC4 fixed or on
            # the fly with A12 low (with chopped_rd; else the BL8 spacing).
            half = 2 if bl_mode == BL_BC4 else 4
            rd_half = 2 if chop and self.chopped_rd else half
            ap = int("ap" in self.features and self.rng.random() < 0.2)
            column = self.rng.getrandbits(10) & ~0x7
            if cmd == RD:
                name = "RDA" if ap else "RD"
                rank.rd_ok = max(rank.rd_ok, now + cfg.t_ccd)
                rank.wr_ok = max(rank.wr_ok, now + max(rl + rd_half + 2 - wl, 1))
                rank.rd_chop_wr_at = now + max(rl + 2 + 2 - wl, 1) if chop else None
                pre_at = now + al + max(cfg.t_rtp, 4)
                bk.pre_ok = max(bk.pre_ok, pre_at)
                rank.pde_ok = max(rank.pde_ok, now + rl + 4 + 1)
                auto_at = pre_at
            else:
                name = "WRA" if ap else "WR"
                if rank.rd_chop_wr_at == now:
                    self.chopped_rd_to_wr += 1
                rank.wr_ok = max(rank.wr_ok, now + cfg.t_ccd)
                rank.rd_ok = max(rank.rd_ok, now + wl + half + cfg.t_wtr)
                bk.pre_ok = max(bk.pre_ok, now + wl + half + cfg.t_wr)
                rank.pde_ok = max(rank.pde_ok,
                                  now + wl + 4 + max(cfg.t_wr, rank.mode["nwr"]) + 1)
                auto_at = now + wl + half + rank.mode["nwr"]
            if ap:
                # The internal precharge waits for tRAS (tRAS lockout), then tRP.
                start = max(auto_at, bk.t_act + cfg.t_ras)
                bk.open = False
                bk.act_ok = max(bk.act_ok, start + cfg.t_rp)
                rank.idle_ok = max(rank.idle_ok, start + cfg.t_rp)
            slot = encode(cmd, mask, cke_word, self.ranks, bank=bank, addr=column, ap=ap,
                          bc4_a12=a12)
        elif cmd in (PRE, PREA):
            targets = [bank] if cmd == PRE else list(range(BANKS))
            for b in targets:
                bk = rank.banks[b]
                if bk.open:
                    bk.open = False
                    bk.act_ok = max(bk.act_ok, now + cfg.t_rp)
                    rank.idle_ok = max(rank.idle_ok, now + cfg.t_rp)
            rank.pde_ok = max(rank.pde_ok, now + 1)
            slot = encode(cmd, mask, cke_word, self.ranks, bank=bank,
                          addr=self.rng.getrandbits(self.row_w))
        elif cmd == REF:
            return self._issue_ref(mask, cke_word)
        elif cmd == SRE:
            rank.cke = 0
            rank.power = SELF_REFRESH
            rank.cke_ok = now + cfg.t_ckesr
            rank.power_until = now + self.rng.choice([cfg.t_ckesr, cfg.t_ckesr + 1,
                                                      self.rng.randint(cfg.t_ckesr, 300)])
            rank.goal = None
            cke_word &= ~mask
            slot = encode(REF, mask, cke_word, self.ranks)
        elif cmd == MRS:
            mr_bank, opcode, new_mode = rank.mrs_queue.pop(0)
            rank.mrs_ok = now + cfg.t_mrd
            rank.nonmrs_ok = max(rank.nonmrs_ok, now + cfg.t_mod)
            rank.pde_ok = max(rank.pde_ok, now + cfg.t_mod)
            rank.mrs_cycle = now // self.phases
            for key in {0: ("bl_mode", "cl", "nwr"), 1: ("al_mode",), 2: ("cwl",)}.get(
                    mr_bank, ()):
                rank.mode[key] = new_mode[key]
            if not rank.mrs_queue:
                rank.goal = None
            slot = encode(MRS, mask, cke_word, self.ranks, bank=mr_bank, addr=opcode)
            name = f"MRS{mr_bank}"
        else:
            if cmd == ZQCL and rank.zq_init_pending:
                limit = cfg.t_zqinit
                rank.zq_init_pending = False
                name = "ZQINIT"
            else:
                limit = cfg.t_zqoper if cmd == ZQCL else cfg.t_zqcs
            rank.any_ok = max(rank.any_ok, now + limit)
            rank.pde_ok = max(rank.pde_ok, now + limit)
            rank.goal = None
            slot = encode(cmd, mask, cke_word, self.ranks)
        self._count(name)
        return slot
