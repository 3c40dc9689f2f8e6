"""Constants of the DDR3 checker: commands, fault codes, mode-register fields, defaults."""

from dataclasses import dataclass, fields, replace

BANKS = 8
MAX_RANKS = 4
MAX_PHASES = 4
LIM_W = 10
REFI_W = 16
EVT_W = 16
SHORT_W = 16

# Decoded commands (the package's dcmd_e).
NOP, ACT, RD, WR, PRE, PREA, REF, SRE, MRS, ZQCL, ZQCS, PDE, PDX, SRX, RSVD = range(15)
CMD_NAMES = ["NOP", "ACT", "RD", "WR", "PRE", "PREA", "REF", "SRE", "MRS", "ZQCL", "ZQCS",
             "PDE", "PDX", "SRX", "RSVD"]

# Fault codes: bit positions of the fault vector.
FAULT_NAMES = ["ACT_OPEN", "CMD_CLOSED", "NOT_IDLE", "RESERVED", "CKE_LOW", "TRCD", "TRP",
               "TRAS", "TRC", "TRTP", "TWR", "TRRD", "TFAW", "TCCD", "TWTR", "TRTW", "TRFC",
               "TMRD", "TMOD", "TZQ", "TXP", "TXS", "TCKE", "REFRESH_OWED"]
NUM_FAULTS = len(FAULT_NAMES)
F = {name: code for code, name in enumerate(FAULT_NAMES)}

# MR0 burst length field.
BL_BL8, BL_OTF, BL_BC4, BL_RSVD = range(4)


def mr0_cl(opcode: int) -> int:
    """CAS latency of an MR0 opcode: A[6:4] and A2 (DDR3 SDRAM Standard, mode register MR0)."""
    return 4 + ((opcode >> 4) & 0x7) + 8 * ((opcode >> 2) & 1)


def mr0_nwr(opcode: int) -> int:
    """Write recovery for auto-precharge of an MR0 opcode, A[11:9], in nCK."""
    return [16, 5, 6, 7, 8, 10, 12, 14][(opcode >> 9) & 0x7]


def mr0_opcode(bl_mode: int, cl: int, nwr: int) -> int:
    """MR0 opcode of a burst mode, CAS latency (5..16) and write recovery."""
    low = cl - 4
    a2, a64 = (1, low - 8) if low >= 8 else (0, low)
    wr_code = {16: 0, 5: 1, 6: 2, 7: 3, 8: 4, 10: 5, 12: 6, 14: 7}[nwr]
    return bl_mode | (a2 << 2) | (a64 << 4) | (wr_code << 9)


def mr1_al_mode(opcode: int) -> int:
    return (opcode >> 3) & 0x3


def mr1_opcode(al_mode: int) -> int:
    return al_mode << 3


def mr2_cwl(opcode: int) -> int:
    return 5 + ((opcode >> 3) & 0x7)


def mr2_opcode(cwl: int) -> int:
    return (cwl - 5) << 3


@dataclass
class Config:
    """The configuration struct ddr3_cfg_t, field for field, with its reset values."""
    fault_en: int = (1 << NUM_FAULTS) - 1
    trig_in_en: int = 1
    freeze_count: int = 32
    bl_mode: int = BL_BL8
    cl: int = 11
    cwl: int = 8
    al_mode: int = 0
    nwr: int = 12
    t_rcd: int = 11
    t_rp: int = 11
    t_ras: int = 28
    t_rc: int = 39
    t_rtp: int = 6
    t_wr: int = 12
    t_rrd: int = 5
    t_faw: int = 24
    t_ccd: int = 4
    t_wtr: int = 6
    t_rfc: int = 208
    t_mrd: int = 4
    t_mod: int = 12
    t_zqinit: int = 512
    t_zqoper: int = 256
    t_zqcs: int = 64
    t_xp: int = 5
    t_xs: int = 216
    t_xsdll: int = 512
    t_cke: int = 4
    t_ckesr: int = 5
    t_refi: int = 6240

    def copy(self, **changes) -> "Config":
        return replace(self, **changes)

    def limit_names(self) -> list[str]:
        return [f.name for f in fields(self) if f.name.startswith("t_")]


def default_config(hist_depth: int = 64) -> Config:
    return Config(freeze_count=hist_depth // 2)
