"""Directed command schedules: every rule at its limit and one nCK short, in every slot pair.

A schedule lists commands at nCK times after a DRAM reset; build() turns it into DFI cycles
(slots, dfi_reset_n, configuration). The expected outcome of a case comes from the model; the
case also states its intent (the rule it violates, or none), which the model must agree with.
"""

from dataclasses import dataclass, field

from .decode import Slot, encode
from .defs import (ACT, BL_BC4, BL_BL8, BL_OTF, F, MRS, PRE, PREA, RD, REF, SRE, WR, ZQCL,
                   ZQCS, Config, default_config, mr0_opcode, mr1_opcode, mr2_opcode)

RESET_CYCLES = 1  # DRAM reset cycles at the start of a schedule
CKE_ON = 8  # nCK after the DRAM reset at which CKE rises (a power-down exit for the checker)
START = 40  # nCK after the DRAM reset at which the commands of a case may start


@dataclass
class Schedule:
    phases: int
    ranks: int
    cfg: Config
    commands: dict = field(default_factory=dict)  # nCK -> (cmd, mask, bank, addr, ap, a12)
    cke: dict = field(default_factory=dict)  # rank -> list of (nCK, level)
    cfg_changes: list = field(default_factory=list)  # (nCK of first checked cycle, Config)
    end: int = 0
    # True: the case starts after a reset of the checker alone (rst_ni), with no DRAM reset
    # and CKE high throughout its first cycles; the bench pulses rst_ni before it.
    rst_only: bool = False

    def at(self, time: int, cmd: int, rank: int = 0, bank: int = 0, addr: int = 0, ap: int = 0,
           a12: int = 1, mask: int | None = None):
        assert time not in self.commands, f"two commands at nCK {time}"
        self.commands[time] = (cmd, (1 << rank) if mask is None else mask, bank, addr, ap, a12)
        self.end = max(self.end, time + 1)

    def set_cke(self, time: int, rank: int, level: int):
        self.cke.setdefault(rank, []).append((time, level))
        self.end = max(self.end, time + 1)

    def offset(self) -> int:
        """nCK of schedule time 0: the slot after the DRAM reset cycles."""
        return RESET_CYCLES * self.phases

    def build(self, tail: int = 8) -> list:
        """DFI cycles [(slots, reset_n, cfg)] from the DRAM reset to `tail` nCK after the end."""
        total = self.offset() + self.end + tail
        cycles = (total + self.phases - 1) // self.phases
        out = []
        cfg = self.cfg
        changes = sorted(self.cfg_changes, key=lambda c: c[0])
        all_ranks = (1 << self.ranks) - 1
        for cycle in range(cycles):
            slots = []
            for slot in range(self.phases):
                nck = cycle * self.phases + slot - self.offset()
                cke = 0
                for rank in range(self.ranks):
                    level = 1 if nck >= CKE_ON or self.rst_only else 0
                    for when, value in sorted(self.cke.get(rank, [])):
                        if nck >= when:
                            level = value
                    cke |= level << rank
                entry = self.commands.get(nck)
                if entry is None or nck < 0:
                    slots.append(Slot(cke=cke, cs_n=all_ranks))
                else:
                    cmd, mask, bank, addr, ap, a12 = entry
                    if cmd == SRE:
                        cke &= ~mask
                    slots.append(encode(cmd, mask, cke, self.ranks, bank=bank, addr=addr, ap=ap,
                                        bc4_a12=a12))
            first = cycle * self.phases - self.offset()
            for when, new_cfg in changes:
                if first >= when:
                    cfg = new_cfg
            dram_reset = cycle < RESET_CYCLES and not self.rst_only
            out.append((slots, 0 if dram_reset else 1, cfg))
        return out


@dataclass
class Case:
    name: str
    schedule: Schedule
    code: int | None  # the rule the case violates, None for a legal case
    shortfall: int = 0
    slot_q: int | None = None  # slot of the earlier event of a rule case
    family: str = ""  # the rule maker of a rule case
    cover: tuple | None = None  # (cover point, bin) the case hits, for the top bench


def _sched(phases, ranks, cfg):
    return Schedule(phases, ranks, cfg)


def _place(phases: int, slot_q: int, earliest: int) -> int:
    """The first nCK >= earliest in slot slot_q of its cycle."""
    offset = RESET_CYCLES * phases
    time = earliest
    while (time + offset) % phases != slot_q:
        time += 1
    return time


def _shifted(cfg: Config, shift: int) -> Config:
    """Every limit `shift` nCK longer, so that a case's two commands move to other slots."""
    if shift == 0:
        return cfg
    return cfg.copy(**{name: getattr(cfg, name) + shift for name in cfg.limit_names()
                       if name != "t_refi"}, t_refi=cfg.t_refi + shift,
                    cl=min(cfg.cl + shift, 16))


# CL/CWL pairs of the speed bins for the committable variants, by shift: CL - CWL (the
# read-to-write term) 3, 4, 1, 2 for the default set and 0, 1, 2, 3 for the small one, so that
# this limit too takes every residue modulo 4 over the shifts.
DFLT_PAIRS = [(11, 8), (13, 9), (9, 8), (10, 8)]
SMALL_PAIRS = [(5, 5), (6, 5), (8, 6), (10, 7)]


def committable(cfg: Config, phases: int, pair) -> Config:
    """`cfg` as the COMMIT validation accepts it: the CL/CWL pair given, every limit at or above
    the standard's nCK floor, tRC raised by whole DFI cycles to tRAS + tRP or more (its slot
    residue kept), tFAW at least tRRD, tXS and tREFI above tRFC."""
    from .top import LIMIT_FLOORS
    out = cfg.copy(cl=pair[0], cwl=pair[1])
    out = out.copy(**{name: max(getattr(out, name), floor) for name, floor in LIMIT_FLOORS})
    low = out.t_ras + out.t_rp
    if out.t_rc < low:
        out = out.copy(t_rc=out.t_rc + phases * -(-(low - out.t_rc) // phases))
    return out.copy(t_faw=max(out.t_faw, out.t_rrd), t_xs=max(out.t_xs, out.t_rfc + 1),
                    t_refi=max(out.t_refi, out.t_rfc + 1))


def rule_variants(phases: int, hist_depth: int = 64, legal: bool = False) -> list:
    """(name, configuration) of the directed rule cases: the default limits and small ones
    (pairs in one DFI cycle), each lengthened by 0 to PHASES - 1 nCK so that every slot pair
    occurs, and the mode variants AL = CL - 1, AL = CL - 2 with BC4 fixed, BC4 by A12.
    legal: every set as the COMMIT validation accepts it (committable()), for the top level;
    the rules unit takes its configuration as a port and keeps the sets below the floors."""
    base = default_config(hist_depth)
    small = base.copy(t_rcd=2, t_rp=2, t_ras=3, t_rc=3, t_rtp=1, t_rrd=2, t_faw=6, t_ccd=2,
                      t_rfc=2, t_mrd=2, t_mod=3, t_zqinit=3, t_zqoper=2, t_zqcs=2, t_xp=2,
                      t_xs=2, t_xsdll=3, t_cke=2, t_ckesr=3, t_refi=20, cl=5, cwl=8)
    out = []
    for shift in range(phases):
        dflt, small_set = _shifted(base, shift), _shifted(small, shift)
        if legal:
            dflt = committable(dflt, phases, DFLT_PAIRS[shift])
            # The floors lengthen the small set's self-refresh exit (tXSDLL 512): its tREFI
            # is the default one, so that no refresh falls due inside a case.
            small_set = committable(small_set, phases, SMALL_PAIRS[shift]).copy(
                t_refi=dflt.t_refi)
        out.append((f"dflt{shift}", dflt))
        out.append((f"small{shift}", small_set))
    out.append(("al1", base.copy(al_mode=1)))
    out.append(("al2bc4", base.copy(al_mode=2, bl_mode=BL_BC4)))
    out.append(("otf", base.copy(bl_mode=BL_OTF)))
    return out


def rule_cases(phases: int, ranks: int = 1, hist_depth: int = 64, legal: bool = False) -> list:
    """Every timing rule at L and L - 1 nCK, the earlier event in every slot q, under every
    variant of rule_variants() (legal: the committable ones)."""
    cases = []
    for variant, cfg in rule_variants(phases, hist_depth, legal):
        for maker in RULE_MAKERS:
            for slot_q in range(phases):
                for short in (1, 0):
                    case = maker(phases, ranks, cfg, slot_q, short)
                    if case is None:
                        continue
                    case.name = f"{case.name}_{variant}_q{slot_q}_{'short' if short else 'at'}"
                    case.slot_q = slot_q
                    case.family = maker.__name__.replace("make_", "")
                    cases.append(case)
    return cases


# ---------------------------------------------------------------------------------------------
# One maker per rule: (phases, ranks, cfg, slot of the earlier event, 1 if one nCK short).
# ---------------------------------------------------------------------------------------------
def _al(cfg):
    return {1: cfg.cl - 1, 2: cfg.cl - 2}.get(cfg.al_mode, 0)


def _a12(cfg) -> int:
    """A12 of the bursts of a case: low (BC4) in on-the-fly mode, so those cases chop."""
    return 0 if cfg.bl_mode == BL_OTF else 1


def _half(cfg) -> int:
    """BL/2 of the write bursts of a case (tWR, tWTR, WRA to ACT): 2 only under BC4 fixed; a
    write chopped on the fly (A12 low) is timed as a BL8."""
    return 2 if cfg.bl_mode == BL_BC4 else 4


def _rd_half(cfg, a12: int | None = None) -> int:
    """READ-to-WRITE burst term of the reads of a case: 2 when the RD is chopped, by BC4 fixed
    or on the fly with A12 low (JEDEC DDR3 SDRAM Standard, section 4.13 "READ Operation",
    READ (BC4) to WRITE (BC4) OTF), else 4. a12: the RD's A12, by default that of _a12()."""
    a12 = _a12(cfg) if a12 is None else a12
    return 2 if cfg.bl_mode == BL_BC4 or (cfg.bl_mode == BL_OTF and not a12) else 4


def make_trcd(phases, ranks, cfg, q, short):
    limit = max(cfg.t_rcd - _al(cfg), 0)
    if limit - short < 1:
        return None
    s = _sched(phases, ranks, cfg)
    t0 = _place(phases, q, START)
    s.at(t0, ACT, bank=1, addr=0x123)
    s.at(t0 + limit - short, RD, bank=1, addr=0x40)
    return Case("trcd", s, F["TRCD"] if short else None, short)


def make_trp(phases, ranks, cfg, q, short):
    s = _sched(phases, ranks, cfg)
    t_act = START
    t0 = _place(phases, q, t_act + max(cfg.t_ras, cfg.t_rc))
    s.at(t_act, ACT, bank=2)
    s.at(t0, PRE, bank=2)
    tc = t0 + cfg.t_rp - short
    if tc - t_act < cfg.t_rc:
        return None
    s.at(tc, ACT, bank=2)
    return Case("trp", s, F["TRP"] if short else None, short)


def make_trp_prea_ref(phases, ranks, cfg, q, short):
    s = _sched(phases, ranks, cfg)
    t_act = START
    t0 = _place(phases, q, t_act + cfg.t_ras)
    s.at(t_act, ACT, bank=5)
    s.at(t0, PREA, bank=0)
    if cfg.t_rp - short < 1:
        return None
    s.at(t0 + cfg.t_rp - short, REF)
    return Case("trp_prea_ref", s, F["TRP"] if short else None, short)


def make_trp_rda(phases, ranks, cfg, q, short):
    # tRAS 1 and tRC = tRP + 1 (tRC >= tRAS + tRP) keep tRC below the ACT-to-ACT distance.
    s = _sched(phases, ranks, cfg.copy(t_ras=1, t_rc=cfg.t_rp + 1))
    cfg = s.cfg
    t_act = START
    t0 = _place(phases, q, t_act + max(cfg.t_rcd, 1))
    s.at(t_act, ACT, bank=3)
    s.at(t0, RD, bank=3, ap=1, a12=_a12(cfg))
    limit = _al(cfg) + max(cfg.t_rtp, 4) + cfg.t_rp
    s.at(t0 + limit - short, ACT, bank=3)
    return Case("trp_rda", s, F["TRP"] if short else None, short)


def make_trp_wra(phases, ranks, cfg, q, short):
    s = _sched(phases, ranks, cfg.copy(t_ras=1, t_rc=cfg.t_rp + 1))
    cfg = s.cfg
    t_act = START
    t0 = _place(phases, q, t_act + max(cfg.t_rcd, 1))
    s.at(t_act, ACT, bank=4)
    s.at(t0, WR, bank=4, ap=1, a12=_a12(cfg))
    limit = _al(cfg) + cfg.cwl + _half(cfg) + cfg.nwr + cfg.t_rp
    s.at(t0 + limit - short, ACT, bank=4)
    return Case("trp_wra", s, F["TRP"] if short else None, short)


def make_tras(phases, ranks, cfg, q, short):
    s = _sched(phases, ranks, cfg)
    t0 = _place(phases, q, START)
    s.at(t0, ACT, bank=0)
    s.at(t0 + cfg.t_ras - short, PRE, bank=0)
    return Case("tras", s, F["TRAS"] if short else None, short)


def make_trc(phases, ranks, cfg, q, short):
    s = _sched(phases, ranks, cfg.copy(t_rp=1, t_ras=1))
    cfg = s.cfg
    t0 = _place(phases, q, START)
    if cfg.t_rc - short < 3:
        return None
    s.at(t0, ACT, bank=6)
    s.at(t0 + 1, PRE, bank=6)
    s.at(t0 + cfg.t_rc - short, ACT, bank=6)
    return Case("trc", s, F["TRC"] if short else None, short)


def make_trtp(phases, ranks, cfg, q, short):
    s = _sched(phases, ranks, cfg)
    t0 = _place(phases, q, START + 60)
    s.at(START, ACT, bank=1)
    s.at(t0, RD, bank=1, a12=_a12(cfg))
    s.at(t0 + _al(cfg) + max(cfg.t_rtp, 4) - short, PRE, bank=1)
    return Case("trtp", s, F["TRTP"] if short else None, short)


def make_twr(phases, ranks, cfg, q, short):
    s = _sched(phases, ranks, cfg)
    t0 = _place(phases, q, START + 60)
    s.at(START, ACT, bank=1)
    s.at(t0, WR, bank=1, a12=_a12(cfg))
    s.at(t0 + _al(cfg) + cfg.cwl + _half(cfg) + cfg.t_wr - short, PRE, bank=1)
    return Case("twr", s, F["TWR"] if short else None, short)


def make_trrd(phases, ranks, cfg, q, short):
    s = _sched(phases, ranks, cfg)
    t0 = _place(phases, q, START)
    s.at(t0, ACT, bank=0)
    s.at(t0 + cfg.t_rrd - short, ACT, bank=1)
    return Case("trrd", s, F["TRRD"] if short else None, short)


def make_tfaw(phases, ranks, cfg, q, short):
    gap = min(cfg.t_rrd, (cfg.t_faw - short) // 4)
    if gap < 1:
        return None
    s = _sched(phases, ranks, cfg.copy(t_rrd=gap))
    t0 = _place(phases, q, START)
    for index in range(4):
        s.at(t0 + index * gap, ACT, bank=index)
    s.at(t0 + cfg.t_faw - short, ACT, bank=4)
    return Case("tfaw", s, F["TFAW"] if short else None, short)


def make_tccd_rd(phases, ranks, cfg, q, short):
    s = _sched(phases, ranks, cfg)
    t0 = _place(phases, q, START + 30)
    s.at(START, ACT, bank=0)
    s.at(START + cfg.t_rrd, ACT, bank=1)
    s.at(t0, RD, bank=0)
    s.at(t0 + cfg.t_ccd - short, RD, bank=1)
    return Case("tccd_rd", s, F["TCCD"] if short else None, short)


def make_tccd_wr(phases, ranks, cfg, q, short):
    s = _sched(phases, ranks, cfg)
    t0 = _place(phases, q, START + 30)
    s.at(START, ACT, bank=0)
    s.at(t0, WR, bank=0)
    s.at(t0 + cfg.t_ccd - short, WR, bank=0)
    return Case("tccd_wr", s, F["TCCD"] if short else None, short)


def make_twtr(phases, ranks, cfg, q, short):
    s = _sched(phases, ranks, cfg)
    t0 = _place(phases, q, START + 30)
    s.at(START, ACT, bank=0)
    s.at(t0, WR, bank=0, a12=_a12(cfg))
    s.at(t0 + _al(cfg) + cfg.cwl + _half(cfg) + cfg.t_wtr - short, RD, bank=0)
    return Case("twtr", s, F["TWTR"] if short else None, short)


def make_trtw(phases, ranks, cfg, q, short):
    s = _sched(phases, ranks, cfg)
    t0 = _place(phases, q, START + 30)
    limit = cfg.cl + _rd_half(cfg) + 2 - cfg.cwl
    if limit - short < 1:
        return None
    s.at(START, ACT, bank=0)
    s.at(t0, RD, bank=0, a12=_a12(cfg))
    s.at(t0 + limit - short, WR, bank=0)
    return Case("trtw", s, F["TRTW"] if short else None, short)


def make_trfc(phases, ranks, cfg, q, short):
    s = _sched(phases, ranks, cfg)
    t0 = _place(phases, q, START)
    s.at(t0, REF)
    s.at(t0 + cfg.t_rfc - short, ACT, bank=0)
    return Case("trfc", s, F["TRFC"] if short else None, short)


def make_tmrd(phases, ranks, cfg, q, short):
    s = _sched(phases, ranks, cfg)
    t0 = _place(phases, q, START)
    s.at(t0, MRS, bank=2, addr=mr2_opcode(cfg.cwl))
    s.at(t0 + cfg.t_mrd - short, MRS, bank=3, addr=0)
    return Case("tmrd", s, F["TMRD"] if short else None, short)


def make_tmod(phases, ranks, cfg, q, short):
    s = _sched(phases, ranks, cfg)
    t0 = _place(phases, q, START)
    s.at(t0, MRS, bank=3, addr=0)
    s.at(t0 + cfg.t_mod - short, ACT, bank=0)
    return Case("tmod", s, F["TMOD"] if short else None, short)


def make_tmod_pde(phases, ranks, cfg, q, short):
    s = _sched(phases, ranks, cfg)
    t0 = _place(phases, q, START)
    s.at(t0, MRS, bank=3, addr=0)
    s.set_cke(t0 + cfg.t_mod - short, 0, 0)
    s.set_cke(t0 + cfg.t_mod - short + cfg.t_cke + 2, 0, 1)
    return Case("tmod_pde", s, F["TMOD"] if short else None, short)


def make_tzqinit(phases, ranks, cfg, q, short):
    s = _sched(phases, ranks, cfg)
    t0 = _place(phases, q, START)
    s.at(t0, ZQCL)
    s.at(t0 + cfg.t_zqinit - short, ACT, bank=0)
    return Case("tzqinit", s, F["TZQ"] if short else None, short)


def make_tzqoper(phases, ranks, cfg, q, short):
    s = _sched(phases, ranks, cfg)
    t0 = _place(phases, q, START + cfg.t_zqinit + 10)
    s.at(START, ZQCL)
    s.at(t0, ZQCL)
    s.at(t0 + cfg.t_zqoper - short, REF)
    return Case("tzqoper", s, F["TZQ"] if short else None, short)


def make_tzqcs(phases, ranks, cfg, q, short):
    s = _sched(phases, ranks, cfg)
    t0 = _place(phases, q, START)
    s.at(t0, ZQCS)
    s.at(t0 + cfg.t_zqcs - short, MRS, bank=3, addr=0)
    return Case("tzqcs", s, F["TZQ"] if short else None, short)


def make_txp(phases, ranks, cfg, q, short):
    s = _sched(phases, ranks, cfg)
    t0 = _place(phases, q, START + cfg.t_cke + 2)
    s.set_cke(START, 0, 0)
    s.set_cke(t0, 0, 1)
    s.at(t0 + cfg.t_xp - short, ACT, bank=0)
    return Case("txp", s, F["TXP"] if short else None, short)


def make_txs(phases, ranks, cfg, q, short):
    s = _sched(phases, ranks, cfg)
    t0 = _place(phases, q, START + cfg.t_ckesr + 2)
    s.at(START, SRE)
    s.set_cke(START, 0, 0)
    s.set_cke(t0, 0, 1)
    s.at(t0 + cfg.t_xs - short, ACT, bank=0)
    return Case("txs", s, F["TXS"] if short else None, short)


def make_txsdll(phases, ranks, cfg, q, short):
    s = _sched(phases, ranks, cfg)
    if cfg.t_xsdll - short <= cfg.t_xs + cfg.t_rcd:
        return None
    t0 = _place(phases, q, START + cfg.t_ckesr + 2)
    s.at(START, SRE)
    s.set_cke(START, 0, 0)
    s.set_cke(t0, 0, 1)
    s.at(t0 + cfg.t_xs, ACT, bank=0)
    s.at(t0 + cfg.t_xsdll - short, RD, bank=0)
    return Case("txsdll", s, F["TXS"] if short else None, short)


def make_tcke_pd(phases, ranks, cfg, q, short):
    s = _sched(phases, ranks, cfg)
    t0 = _place(phases, q, START)
    s.set_cke(t0, 0, 0)
    s.set_cke(t0 + cfg.t_cke - short, 0, 1)
    return Case("tcke_pd", s, F["TCKE"] if short else None, short)


def make_tcke_high(phases, ranks, cfg, q, short):
    s = _sched(phases, ranks, cfg)
    t0 = _place(phases, q, START + cfg.t_cke + 2)
    s.set_cke(START, 0, 0)
    s.set_cke(t0, 0, 1)
    s.set_cke(t0 + cfg.t_cke - short, 0, 0)
    s.set_cke(t0 + cfg.t_cke - short + cfg.t_cke + 1, 0, 1)
    return Case("tcke_high", s, F["TCKE"] if short else None, short)


def make_tckesr(phases, ranks, cfg, q, short):
    s = _sched(phases, ranks, cfg)
    t0 = _place(phases, q, START)
    s.at(t0, SRE)
    s.set_cke(t0, 0, 0)
    s.set_cke(t0 + cfg.t_ckesr - short, 0, 1)
    return Case("tckesr", s, F["TCKE"] if short else None, short)


def _refresh_cfg(cfg):
    """A short tREFI for the refresh cases (the default one puts tick 9 at 56,160 nCK)."""
    if cfg.t_refi > 100:
        cfg = cfg.copy(t_refi=40 + cfg.t_refi % 8, t_rfc=20)
    return cfg


def make_refresh(phases, ranks, cfg, q, short):
    """REF, then the next REF after eight postponed (9 x tREFI: legal) or one nCK later."""
    cfg = _refresh_cfg(cfg)
    s = _sched(phases, ranks, cfg)
    t0 = _place(phases, q, START)
    s.at(t0, REF)
    s.at(t0 + 9 * cfg.t_refi + short, REF)
    return Case("refresh", s, F["REFRESH_OWED"] if short else None, 0)


def make_refresh_act(phases, ranks, cfg, q, short):
    """The first ACT after the DRAM reset arms the refresh debt (a second ACT changes nothing):
    a REF 9 x tREFI after the first ACT is legal; with no REF at all, one fault in the slot
    9 x tREFI after it (tick 9)."""
    cfg = _refresh_cfg(cfg)
    s = _sched(phases, ranks, cfg)
    t0 = _place(phases, q, START)
    window = 9 * cfg.t_refi
    s.at(t0, ACT, bank=3, addr=0x2A5)
    s.at(t0 + cfg.t_rrd, ACT, bank=4, addr=0x1C)
    s.at(t0 + cfg.t_rrd + cfg.t_ras, PREA)
    if short:
        s.end = max(s.end, t0 + window + 2)
    else:
        s.at(t0 + window, REF)
    case = Case("refresh_act", s, F["REFRESH_OWED"] if short else None, 0)
    case.cover = (COVER_REFRESH, ("act", "dram_reset", "fault" if short else "none"))
    return case


RULE_MAKERS = [make_trcd, make_trp, make_trp_prea_ref, make_trp_rda, make_trp_wra, make_tras,
               make_trc, make_trtp, make_twr, make_trrd, make_tfaw, make_tccd_rd, make_tccd_wr,
               make_twtr, make_trtw, make_trfc, make_tmrd, make_tmod, make_tmod_pde,
               make_tzqinit, make_tzqoper, make_tzqcs, make_txp, make_txs, make_txsdll,
               make_tcke_pd, make_tcke_high, make_tckesr, make_refresh, make_refresh_act]


# ---------------------------------------------------------------------------------------------
# Burst term BL/2: a WR chopped on the fly by A12 is timed as BL8, BC4 fixed by MR0 is not; a
# RD chopped either way has the read-to-write term 2
# ---------------------------------------------------------------------------------------------
COVER_BURST = "top.burst_term"
COVER_REFRESH = "top.refresh_arm"
def make_trp_wra_ref(phases, ranks, cfg, q, short):
    """WRA, then a REF: the tRP of a REF-class command to a bank closing by a WRA."""
    s = _sched(phases, ranks, cfg)
    t0 = _place(phases, q, START + max(cfg.t_rcd, 1))
    s.at(START, ACT, bank=4)
    s.at(t0, WR, bank=4, ap=1, a12=_a12(cfg))
    s.at(t0 + _al(cfg) + cfg.cwl + _half(cfg) + cfg.nwr + cfg.t_rp - short, REF)
    return Case("trp_wra_ref", s, F["TRP"] if short else None, short)


def make_twr_prea(phases, ranks, cfg, q, short):
    """WR to one of two open banks, then a PREA: tWR checked per bank of the PREA."""
    s = _sched(phases, ranks, cfg)
    t0 = _place(phases, q, START + 60)
    s.at(START, ACT, bank=1)
    s.at(START + cfg.t_rrd, ACT, bank=6)
    s.at(t0, WR, bank=6, a12=_a12(cfg))
    s.at(t0 + _al(cfg) + cfg.cwl + _half(cfg) + cfg.t_wr - short, PREA)
    return Case("twr_prea", s, F["TWR"] if short else None, short)


BURST_MAKERS = [make_twr, make_twr_prea, make_trp_wra, make_trp_wra_ref, make_twtr, make_trtw]
BURST_MODES = {"otf": BL_OTF, "bc4": BL_BC4}
KEPT_MODES = {"bl8_to_bc4": (BL_BL8, BL_BC4), "bc4_to_bl8": (BL_BC4, BL_BL8)}
# One WR and one RD to two ranks at once: the rank that gets BC4 fixed by an MRS, the other
# keeping the configured on-the-fly mode.
TWO_RANK_MODES = {"r0_otf_r1_bc4": 1, "r0_bc4_r1_otf": 0}


def burst_cover_bins(phases: int, ranks: int = 1, legal: bool = False) -> list:
    """Bins of top.burst_term a build can hit: (rule, mode, where, short or at). legal: those
    a committable configuration reaches. The speed bins' CL/CWL pairs have CL - CWL at most 4
    and at least 0, so the read-to-write limit of a chopped RD (BC4 fixed, or on the fly with
    A12 low) is 4 or more: inside one DFI cycle only L - 1 = 3 nCK at PHASES 4, and the kept
    cases (CL 16 with CWL 5, for a turnaround longer than RDA, MRS and ACT) need a pair no
    speed bin has."""
    bins = [(maker.__name__.replace("make_", ""), mode, "across", kind)
            for maker in BURST_MAKERS for mode in BURST_MODES for kind in ("short", "at")]
    if phases > 1:
        bins += [("trtw", mode, "within", kind) for mode in BURST_MODES
                 for kind in ("short", "at")]
    bins += [(rule, mode, "kept", kind) for rule in ("twtr", "trtw") for mode in KEPT_MODES
             for kind in ("short", "at")]
    if ranks > 1:
        bins += [("twtr", mode, "two_ranks", kind) for mode in TWO_RANK_MODES
                 for kind in ("short", "at")]
    if legal:
        bins = [b for b in bins if not (b[0] == "trtw" and b[2] == "kept")
                and (b[2] != "within" or (phases == 4 and b[3] == "short"))]
    return bins


def _burst_case(case, rule, mode, where, q, short):
    kind = "short" if short else "at"
    case.name = f"burst_{rule}_{mode}_{where}_q{q}_{kind}"
    case.slot_q = q
    case.family = "burst"
    case.cover = (COVER_BURST, (rule, mode, where, kind))
    return case


def _make_twtr_kept(phases, ranks, cfg, q, short, before, after):
    """WRA under MR0 `before`, an MRS to MR0 `after`, then a RD to another bank: the WR keeps
    the burst term of its own mode. tWTR is long so that the MRS fits in between."""
    cfg = cfg.copy(bl_mode=before, t_wtr=60)
    s = _sched(phases, ranks, cfg)
    half = 2 if before == BL_BC4 else 4
    t0 = _place(phases, q, START + cfg.t_rcd)
    s.at(START, ACT, bank=0)
    s.at(t0, WR, bank=0, ap=1, a12=1)
    t_mrs = t0 + cfg.cwl + half + cfg.nwr + cfg.t_rp + 1
    s.at(t_mrs, MRS, bank=0, addr=mr0_opcode(after, cfg.cl, cfg.nwr))
    s.at(t_mrs + cfg.t_mod, ACT, bank=1)
    t_rd = t0 + cfg.cwl + half + cfg.t_wtr - short
    assert t_rd >= t_mrs + cfg.t_mod + cfg.t_rcd
    s.at(t_rd, RD, bank=1)
    return Case("twtr_kept", s, F["TWTR"] if short else None, short)


def _make_trtw_kept(phases, ranks, cfg, q, short, before, after):
    """RDA under MR0 `before`, an MRS to MR0 `after` (same CL), then a WR to another bank: the
    RD keeps its burst term. CL 16, CWL 5 and limits of 1 nCK make the turnaround the longest
    distance of the case."""
    cfg = cfg.copy(bl_mode=before, cl=16, cwl=5, t_rp=1, t_mod=1, t_rcd=1, t_rrd=1, t_rtp=1,
                   t_rc=1, t_ras=1)
    s = _sched(phases, ranks, cfg)
    half = 2 if before == BL_BC4 else 4
    t0 = _place(phases, q, START + 2)
    s.at(START, ACT, bank=0)
    s.at(t0, RD, bank=0, ap=1, a12=1)
    t_mrs = t0 + max(cfg.t_rtp, 4) + cfg.t_rp
    s.at(t_mrs, MRS, bank=0, addr=mr0_opcode(after, cfg.cl, cfg.nwr))
    s.at(t_mrs + cfg.t_mod, ACT, bank=1)
    t_wr = t0 + cfg.cl + half + 2 - cfg.cwl - short
    assert t_wr >= t_mrs + cfg.t_mod + cfg.t_rcd
    s.at(t_wr, WR, bank=1)
    return Case("trtw_kept", s, F["TRTW"] if short else None, short)


def _make_twtr_two_ranks(phases, ranks, cfg, q, short, bc4_rank):
    """A WR chopped on the fly and a RD, each to both ranks, with rank `bc4_rank` switched to
    BC4 fixed by an MRS: each rank times the WR with its own burst term, so the RD at the BL8
    limit - 1 violates only on the on-the-fly rank."""
    cfg = cfg.copy(bl_mode=BL_OTF)
    s = _sched(phases, ranks, cfg)
    s.at(START, MRS, rank=bc4_rank, bank=0, addr=mr0_opcode(BL_BC4, cfg.cl, cfg.nwr))
    t_act = START + cfg.t_mod
    s.at(t_act, ACT, bank=0, mask=0b11)
    t0 = _place(phases, q, t_act + cfg.t_rcd)
    s.at(t0, WR, bank=0, a12=0, mask=0b11)
    s.at(t0 + cfg.cwl + 4 + cfg.t_wtr - short, RD, bank=0, mask=0b11)
    return Case("twtr_two_ranks", s, F["TWTR"] if short else None, short)


def burst_cases(phases: int, ranks: int = 1, hist_depth: int = 64) -> list:
    """Every rule with a burst term (tWR at PRE and PREA, tRP after a WRA at ACT and REF, tWTR,
    read to write) at L - 1 and L under on-the-fly bursts chopped by A12 (the BL8 limit for a
    WR, the chopped term 2 for the RD of the read-to-write turnaround) and under BC4 fixed (the
    shorter one), the earlier burst in every slot; pairs across DFI cycles, and within one
    cycle where the limit allows it (only the read-to-write turnaround: the others are at
    least WL + 3 nCK, with WL at least 5); the burst term kept across an MRS that changes
    MR0's burst length; with two ranks, one WR and RD to both whose MR0 differ."""
    base = default_config(hist_depth)
    cases = []
    for mode, bl_mode in BURST_MODES.items():
        cfg = base.copy(bl_mode=bl_mode)
        for maker in BURST_MAKERS:
            rule = maker.__name__.replace("make_", "")
            for q in range(phases):
                for short in (1, 0):
                    cases.append(_burst_case(maker(phases, ranks, cfg, q, short), rule, mode,
                                             "across", q, short))
        for cwl in range(5, 13):
            small = base.copy(bl_mode=bl_mode, cl=5, cwl=cwl)
            limit = small.cl + _rd_half(small) + 2 - small.cwl
            for short in (1, 0):
                distance = limit - short
                if distance < 1:
                    continue
                for q in range(phases - distance):
                    case = make_trtw(phases, ranks, small, q, short)
                    cases.append(_burst_case(case, "trtw", mode, "within", q, short))
    for mode, (before, after) in KEPT_MODES.items():
        for maker, rule in ((_make_twtr_kept, "twtr"), (_make_trtw_kept, "trtw")):
            for q in range(phases):
                for short in (1, 0):
                    case = maker(phases, ranks, base, q, short, before, after)
                    cases.append(_burst_case(case, rule, mode, "kept", q, short))
    if ranks > 1:
        for mode, bc4_rank in TWO_RANK_MODES.items():
            for q in range(phases):
                for short in (1, 0):
                    case = _make_twtr_two_ranks(phases, ranks, base, q, short, bc4_rank)
                    cases.append(_burst_case(case, "twtr", mode, "two_ranks", q, short))
    return cases


# ---------------------------------------------------------------------------------------------
# READ to WRITE after a RD chopped on the fly (A12 low), not chopped (A12 high), BC4 fixed
# ---------------------------------------------------------------------------------------------
# (name, MR0 burst mode of the MRS, A12 of the RD, its read-to-write burst term)
TRTW_CHOP_MODES = (("otf_a12lo", BL_OTF, 0, 2), ("otf_a12hi", BL_OTF, 1, 4),
                   ("bc4", BL_BC4, 1, 2))


def trtw_chop_cases(phases: int, ranks: int = 1, hist_depth: int = 64,
                    cls=(11, 12, 13, 14)) -> list:
    """After a DRAM reset: an MRS to MR0 (burst mode, CAS latency cl, WR 12), an ACT to bank 0
    20 nCK later, a RD to bank 0 20 nCK after that, and a WR to bank 0 with A12 low at the
    READ-to-WRITE limit RL + BL/2 + 2 - WL (CWL 8 and AL 0 of the reset configuration: no
    fault) or one nCK short of it (one TRTW, shortfall 1). BL/2 is 2 for a RD chopped on the
    fly (A12 low) or by BC4 fixed, 4 for an on-the-fly RD with A12 high (JEDEC DDR3 SDRAM
    Standard, section 4.13 "READ Operation", READ (BC4) to WRITE (BC4) OTF): 7 and 9 nCK at
    CL 11. The RD in every slot; CL 11 to 14 put the WR in every slot after it."""
    cfg = default_config(hist_depth)
    cases = []
    for mode, bl_mode, a12, half in TRTW_CHOP_MODES:
        for cl in cls:
            limit = cl + half + 2 - cfg.cwl
            for q in range(phases):
                for short in (1, 0):
                    s = _sched(phases, ranks, cfg)
                    t_mrs = _place(phases, q, START)
                    s.at(t_mrs, MRS, bank=0, addr=mr0_opcode(bl_mode, cl, 12))
                    s.at(t_mrs + 20, ACT, bank=0, addr=0x1A5)
                    t_rd = t_mrs + 40
                    s.at(t_rd, RD, bank=0, addr=0x40, a12=a12)
                    s.at(t_rd + limit - short, WR, bank=0, addr=0x88, a12=0)
                    kind = "short" if short else "at"
                    cases.append(Case(f"trtw_chop_{mode}_cl{cl}_q{q}_{kind}", s,
                                      F["TRTW"] if short else None, short, slot_q=q,
                                      family="trtw_chop"))
    return cases


# ---------------------------------------------------------------------------------------------
# Refresh debt armed by the first ACT after a reset, and not by initialisation
# ---------------------------------------------------------------------------------------------
def refresh_cover_bins(ranks: int) -> list:
    """Bins of top.refresh_arm a build can hit: (arming event, reset, outcome)."""
    bins = [("act", "dram_reset", "fault"), ("act", "dram_reset", "none"),
            ("act", "rst_ni", "fault"), ("act", "rst_ni", "none"),
            ("init", "dram_reset", "none"), ("init", "rst_ni", "none"),
            ("ref_then_act", "dram_reset", "fault"), ("ref_then_act", "dram_reset", "none"),
            ("srx", "dram_reset", "fault"), ("srx", "dram_reset", "none")]
    if ranks > 1:
        bins.append(("act_rank1", "dram_reset", "fault"))
    return bins


def _init_sequence(s: Schedule, cfg: Config, start: int) -> int:
    """MR2, MR3, MR1, MR0 (the configured mode) and ZQCL; returns the ZQCL's nCK."""
    for index, (bank, opcode) in enumerate(((2, mr2_opcode(cfg.cwl)), (3, 0),
                                            (1, mr1_opcode(cfg.al_mode)),
                                            (0, mr0_opcode(cfg.bl_mode, cfg.cl, cfg.nwr)))):
        s.at(start + index * cfg.t_mrd, MRS, bank=bank, addr=opcode)
    t_zq = start + 3 * cfg.t_mrd + cfg.t_mod
    s.at(t_zq, ZQCL)
    return t_zq


def refresh_cases(phases: int, ranks: int = 1, hist_depth: int = 64) -> list:
    """The refresh debt after a DRAM reset and after rst_ni alone: armed by the first ACT (a
    fault in tick 9's slot, 9 x tREFI after it, when no REF comes, none for a REF at 9 x
    tREFI), not by an initialisation (MRS, ZQCL) longer than 9 x tREFI; an ACT of a rank armed
    by a REF or an SRX changes nothing."""
    cfg = default_config(hist_depth).copy(t_refi=40, t_rfc=20)
    window = 9 * cfg.t_refi
    cases = []

    def add(case, cover):
        case.cover = (COVER_REFRESH, cover)
        cases.append(case)

    for q in range(phases):
        for short in (1, 0):
            s = _sched(phases, ranks, cfg)
            s.rst_only = True
            t0 = _place(phases, q, START)
            s.at(t0, ACT, bank=6, addr=0x3F0)
            s.at(t0 + cfg.t_ras, PRE, bank=6)
            if short:
                s.end = max(s.end, t0 + window + 2)
            else:
                s.at(t0 + window, REF)
            kind = "fault" if short else "none"
            case = Case(f"refresh_rst_act_q{q}_{'never' if short else 'ref_at'}", s,
                        F["REFRESH_OWED"] if short else None, 0, slot_q=q, family="refresh")
            add(case, ("act", "rst_ni", kind))
    # A debt armed by an ACT runs into the next case's DRAM reset, which disarms it: the
    # initialisation after it raises nothing.
    s = _sched(phases, ranks, cfg)
    s.at(START, ACT, bank=0)
    s.at(START + cfg.t_ras, PRE, bank=0)
    cases.append(Case("refresh_act_then_dram_reset", s, None))
    for rst_only in (False, True):
        s = _sched(phases, ranks, cfg)
        s.rst_only = rst_only
        t_zq = _init_sequence(s, cfg, START)
        zq_time = cfg.t_zqoper if rst_only else cfg.t_zqinit
        t_act = max(t_zq + zq_time, START + window + 40)
        s.at(t_act, ACT, bank=0)
        reset = "rst_ni" if rst_only else "dram_reset"
        add(Case(f"refresh_init_{reset}_no_act", s, None), ("init", reset, "none"))
    for short in (1, 0):
        kind = "fault" if short else "none"
        s = _sched(phases, ranks, cfg)
        s.at(START, REF)
        s.at(START + cfg.t_rfc + 30, ACT, bank=2)
        s.at(START + cfg.t_rfc + 30 + cfg.t_ras, PRE, bank=2)
        s.at(START + window + short, REF)
        add(Case(f"refresh_ref_then_act_{kind}", s, F["REFRESH_OWED"] if short else None, 0),
            ("ref_then_act", "dram_reset", kind))
        s = _sched(phases, ranks, cfg)
        s.at(START, SRE)
        s.set_cke(START, 0, 0)
        t_srx = START + 100
        s.set_cke(t_srx, 0, 1)
        s.at(t_srx + cfg.t_xs, ACT, bank=1)
        s.at(t_srx + cfg.t_xs + cfg.t_ras, PRE, bank=1)
        s.at(t_srx + window + short, REF)
        add(Case(f"refresh_srx_then_act_{kind}", s, F["REFRESH_OWED"] if short else None, 0),
            ("srx", "dram_reset", kind))
    if ranks > 1:
        s = _sched(phases, ranks, cfg)
        s.at(START, ACT, rank=1, bank=5)
        s.end = max(s.end, START + window + 2)
        add(Case("refresh_act_rank1_only", s, F["REFRESH_OWED"], 0),
            ("act_rank1", "dram_reset", "fault"))
    return cases


# ---------------------------------------------------------------------------------------------
# Bank-state, command and mode cases
# ---------------------------------------------------------------------------------------------
def state_cases(phases: int, ranks: int = 1, hist_depth: int = 64) -> list:
    cfg = default_config(hist_depth)
    cases = []

    s = _sched(phases, ranks, cfg)
    s.at(START, ACT, bank=1)
    s.at(START + 60, ACT, bank=1)
    cases.append(Case("act_open", s, F["ACT_OPEN"]))

    s = _sched(phases, ranks, cfg)
    s.at(START, RD, bank=2)
    cases.append(Case("rd_closed", s, F["CMD_CLOSED"]))

    s = _sched(phases, ranks, cfg)
    s.at(START, ACT, bank=2)
    s.at(START + 20, WR, bank=2, ap=1)
    s.at(START + 60, WR, bank=2)
    cases.append(Case("wr_after_wra", s, F["CMD_CLOSED"]))

    s = _sched(phases, ranks, cfg)
    s.at(START, ACT, bank=7)
    s.at(START + 60, REF)
    cases.append(Case("ref_open", s, F["NOT_IDLE"]))

    s = _sched(phases, ranks, cfg)
    s.at(START, ACT, bank=7)
    s.at(START + 60, MRS, bank=3)
    cases.append(Case("mrs_open", s, F["NOT_IDLE"]))

    s = _sched(phases, ranks, cfg)
    s.at(START, ACT, bank=7)
    s.at(START + 60, ZQCS)
    cases.append(Case("zqcs_open", s, F["NOT_IDLE"]))

    for name, bank, opcode in (("ba2", 4, 0), ("mr0_bl", 0, mr0_opcode(0, 11, 12) | 3),
                               ("mr0_cl0", 0, 0), ("mr0_cl17", 0, (1 << 2) | (5 << 4)),
                               ("mr1_al", 1, 3 << 3), ("mr3_mpr", 3, 1)):
        for slot in range(phases):
            s = _sched(phases, ranks, cfg)
            s.at(_place(phases, slot, START), MRS, bank=bank, addr=opcode)
            cases.append(Case(f"rsvd_{name}_p{slot}", s, F["RESERVED"]))
    for name, bank, opcode in (("mr0_cl16", 0, (1 << 2) | (4 << 4)), ("mr0_cl5", 0, 1 << 4),
                               ("mr1_al2", 1, 2 << 3), ("mr3_zero", 3, 0)):
        s = _sched(phases, ranks, cfg)
        s.at(START, MRS, bank=bank, addr=opcode)
        cases.append(Case(f"mrs_legal_{name}", s, None))

    s = _sched(phases, ranks, cfg)
    s.set_cke(START, 0, 0)
    s.at(START + 2, ACT, bank=0)
    s.set_cke(START + 10, 0, 1)
    cases.append(Case("cke_low_act", s, F["CKE_LOW"]))

    s = _sched(phases, ranks, cfg)
    s.at(START, ACT, bank=0)
    s.set_cke(START, 0, 0)
    s.set_cke(START + 10, 0, 1)
    cases.append(Case("cke_fall_act", s, F["CKE_LOW"]))

    # Power-down and self-refresh entry and exit, legal.
    s = _sched(phases, ranks, cfg)
    s.at(START, ACT, bank=0)
    s.set_cke(START + 20, 0, 0)
    s.set_cke(START + 20 + cfg.t_cke, 0, 1)
    s.at(START + 20 + cfg.t_cke + cfg.t_xp, RD, bank=0)
    cases.append(Case("active_pd_legal", s, None))

    s = _sched(phases, ranks, cfg)
    s.at(START, SRE)
    s.set_cke(START, 0, 0)
    s.set_cke(START + 100, 0, 1)
    s.at(START + 100 + cfg.t_xs, ACT, bank=0)
    s.at(START + 100 + cfg.t_xsdll, RD, bank=0)
    cases.append(Case("self_refresh_legal", s, None))

    if ranks > 1:
        cases += multi_rank_cases(phases, ranks, cfg)

    # Mode changes by MRS: CL and CWL change the read-to-write limit, on the fly with the RD
    # chopped by A12 low (burst term 2) and not chopped (A12 high, burst term 4).
    for new_cl, new_cwl in ((5, 8), (14, 5)):
        for a12, suffix in ((0, ""), (1, "_a12hi")):
            t_act = START + cfg.t_mrd + cfg.t_mod
            t_rd = t_act + cfg.t_rcd
            limit = max(new_cl + (4 if a12 else 2) + 2 - new_cwl, 0)
            for short in (1, 0):
                if max(limit, 1) - short < 1:
                    continue
                s = _sched(phases, ranks, cfg)
                s.at(START, MRS, bank=0, addr=mr0_opcode(BL_OTF, new_cl, 12))
                s.at(START + cfg.t_mrd, MRS, bank=2, addr=mr2_opcode(new_cwl))
                s.at(t_act, ACT, bank=0)
                s.at(t_rd, RD, bank=0, a12=a12)
                s.at(t_rd + max(limit, 1) - short, WR, bank=0)
                kind = "short" if short else "at"
                cases.append(Case(f"mode_cl{new_cl}_cwl{new_cwl}{suffix}_{kind}", s,
                                  F["TRTW"] if short else None, short))
    return cases


def multi_rank_cases(phases: int, ranks: int, cfg: Config) -> list:
    """Rank 1 busy while rank 0 enters and leaves power-down or self-refresh in the same
    slots; per-rank limits across ranks; a REF to both ranks with a bank of rank 1 open."""
    cases = []
    s = _sched(phases, ranks, cfg)
    s.set_cke(START, 0, 0)
    s.at(START, ACT, rank=1, bank=3)
    s.set_cke(START + cfg.t_rcd, 0, 1)
    s.at(START + cfg.t_rcd, RD, rank=1, bank=3)
    s.at(START + cfg.t_rcd + cfg.t_xp, ACT, rank=0, bank=3)
    cases.append(Case("rank1_busy_rank0_pd", s, None))

    s = _sched(phases, ranks, cfg)
    s.at(START, SRE, rank=0)
    s.set_cke(START, 0, 0)
    s.at(START + 1, ACT, rank=1, bank=0)
    s.at(START + 1 + cfg.t_rrd, ACT, rank=1, bank=1)
    s.set_cke(START + 100, 0, 1)
    s.at(START + 100, PRE, rank=1, bank=0)
    s.at(START + 100 + cfg.t_xs, ACT, rank=0, bank=0)
    cases.append(Case("rank1_busy_rank0_sr", s, None))

    s = _sched(phases, ranks, cfg)
    s.at(START, ACT, rank=0, bank=0)
    s.at(START + 1, ACT, rank=1, bank=0)
    cases.append(Case("act_two_ranks_1nck", s, None))

    s = _sched(phases, ranks, cfg)
    s.at(START, ACT, rank=0, bank=0)
    s.at(START + cfg.t_rrd - 1, ACT, rank=0, bank=1)
    s.at(START + cfg.t_rrd, ACT, rank=1, bank=1)
    cases.append(Case("trrd_rank0_only", s, F["TRRD"], 1))

    s = _sched(phases, ranks, cfg)
    s.at(START, ACT, rank=1, bank=6)
    s.at(START + 60, REF, mask=0b11)
    cases.append(Case("ref_both_rank1_open", s, F["NOT_IDLE"]))

    s = _sched(phases, ranks, cfg)
    s.at(START, REF, mask=0b11)
    s.at(START + cfg.t_rfc - 1, ACT, rank=1, bank=0)
    cases.append(Case("trfc_rank1", s, F["TRFC"], 1))
    return cases


# ---------------------------------------------------------------------------------------------
# The history's trigger around a COMMIT: which set its trig_in_en and freeze_count come from
# ---------------------------------------------------------------------------------------------
HIST_ACT = -32  # nCK of the ACT, from slot 0 of the trigger entry's pins cycle V
HIST_PRE_RDS = 4  # RDs before V, every tCCD (the limit, no fault)


@dataclass
class HistSetCase:
    """The trigger entry's commands on the pins of cycle V, and a COMMIT of `new` over `old`
    (they differ in CFG_CTRL only) with its S1 cycle X. kind "fault": a RD in slot 0 of V
    three nCK after the previous RD (TCCD, shortfall 1); "trig_i": a legal RD in slot 0 of V
    and a trig_i pulse on V's pins; "sw": a legal RD in slot 0 of V and a SW_TRIGGER with its
    S1 cycle V + 2, the E cycle whose entry is V's. `offset` is V - X ("fault", "trig_i") or
    the SW_TRIGGER's S1 cycle minus X ("sw"). Before V: an ACT and HIST_PRE_RDS RDs (the last
    one three nCK before V's in "fault"), `post` RDs after it, one every tCCD.

    Intent, from the status chapter: V's commands are checked under the set active in their D
    cycle V + 1, the old one exactly when V + 1 <= X (the COMMIT lands at the end of X); the
    history takes trig_in_en and freeze_count from that set. `taken`: the history is
    triggered; `freeze`: the count it uses; `pre`: entries before the trigger entry."""
    name: str
    kind: str
    old: Config
    new: Config
    offset: int
    post: int
    taken: bool = False
    freeze: int = 0
    pre: int = HIST_PRE_RDS + 1

    def __post_init__(self):
        d_cycle_minus_x = self.offset + 1 if self.kind != "sw" else self.offset - 1
        under = self.old if d_cycle_minus_x <= 0 else self.new
        self.taken = self.kind != "trig_i" or bool(under.trig_in_en)
        self.freeze = under.freeze_count

    def commit_s1(self, v: int) -> int:
        """X for the trigger entry's pins cycle v."""
        return (v + 2 if self.kind == "sw" else v) - self.offset

    def times(self) -> dict:
        """nCK from slot 0 of V -> (cmd, addr) of every command, all to rank 0, bank 1."""
        times = {HIST_ACT: (ACT, 0x77)}
        for index in range(1, HIST_PRE_RDS + 1):
            times[-4 * index] = (RD, 8 * index)
        if self.kind == "fault":
            times[-3] = times.pop(-4)
        times[0] = (RD, 0x80)
        for index in range(1, self.post + 1):
            times[4 * index] = (RD, 0x80 + 8 * index)
        return times

    def pins(self, phases: int, ranks: int) -> dict:
        """Cycle relative to V -> slots of the cycles from the ACT to the last RD, CKE high."""
        all_ranks = (1 << ranks) - 1
        idle = Slot(cke=all_ranks, cs_n=all_ranks)
        times = self.times()
        out = {}
        for cycle in range(min(times) // phases, max(times) // phases + 1):
            slots = []
            for slot in range(phases):
                entry = times.get(cycle * phases + slot)
                slots.append(idle if entry is None else
                             encode(entry[0], 1, all_ranks, ranks, bank=1, addr=entry[1]))
            out[cycle] = slots
        return out


def hist_set_cases(hist_depth: int = 64) -> list:
    """freeze_count staged HIST_DEPTH / 2 -> 2 and back around a TCCD fault in each pins cycle
    from X - 3 to X + 3; trig_i pulses at the same offsets with trig_in_en staged 1 -> 0,
    0 -> 1 and kept 1, each with the freeze count changed; a SW_TRIGGER with its S1 cycle two
    and one cycle before and after X."""
    big, small = hist_depth // 2, 2
    dflt = default_config(hist_depth)

    def ctrl(trig_in_en, freeze):
        return dflt.copy(trig_in_en=trig_in_en, freeze_count=freeze)

    post = big + 4
    cases = []
    for old, new in ((big, small), (small, big)):
        for offset in range(-3, 4):
            cases.append(HistSetCase(f"fault_freeze_{old}_to_{new}_pins_X{offset:+d}", "fault",
                                     ctrl(1, old), ctrl(1, new), offset, post))
    for old, new in (((1, big), (0, small)), ((0, big), (1, small)), ((1, big), (1, small)),
                     ((1, small), (1, big))):
        for offset in range(-3, 4):
            cases.append(HistSetCase(f"trig_i_en_{old[0]}_to_{new[0]}_freeze_{old[1]}_to_"
                                     f"{new[1]}_pins_X{offset:+d}", "trig_i", ctrl(*old),
                                     ctrl(*new), offset, post))
    for old, new in ((big, small), (small, big)):
        for offset in (-2, -1, 1, 2):
            cases.append(HistSetCase(f"sw_trigger_freeze_{old}_to_{new}_s1_X{offset:+d}", "sw",
                                     ctrl(1, old), ctrl(1, new), offset, post))
    return cases
