"""DFI slot encoding and the command decode of the DDR3 checker (truth table, CKE events)."""

from dataclasses import dataclass

from .defs import (ACT, BL_BC4, BL_OTF, MRS, NOP, PDE, PDX, PRE, PREA, RD, REF, RSVD, SRE,
                   SRX, WR, ZQCL, ZQCS)

# ras_n, cas_n, we_n of each bus command (DDR3 SDRAM Standard section 4.1, command truth table).
BUS_CODES = {MRS: 0b000, REF: 0b001, PRE: 0b010, ACT: 0b011, WR: 0b100, RD: 0b101,
             ZQCL: 0b110, NOP: 0b111}
CODE_TO_BUS = {code: cmd for cmd, code in BUS_CODES.items()}


@dataclass
class Slot:
    """One DFI command slot as on the pins."""
    cke: int  # per rank
    cs_n: int  # per rank
    ras_n: int = 1
    cas_n: int = 1
    we_n: int = 1
    bank: int = 0
    address: int = 0

    def pack(self, ranks: int, row_w: int) -> int:
        value = self.cke & ((1 << ranks) - 1)
        value = (value << ranks) | (self.cs_n & ((1 << ranks) - 1))
        value = (value << 1) | self.ras_n
        value = (value << 1) | self.cas_n
        value = (value << 1) | self.we_n
        value = (value << 3) | (self.bank & 7)
        value = (value << row_w) | (self.address & ((1 << row_w) - 1))
        return value


def slot_width(ranks: int, row_w: int) -> int:
    return 2 * ranks + 6 + row_w


def pack_slots(slots, ranks: int, row_w: int) -> int:
    """The slot_t [PHASES-1:0] vector: slot 0 in the low bits."""
    width = slot_width(ranks, row_w)
    value = 0
    for index, slot in enumerate(slots):
        value |= slot.pack(ranks, row_w) << (index * width)
    return value


def encode(cmd: int, rank_mask: int, cke: int, ranks: int, bank: int = 0, addr: int = 0,
           ap: int = 0, bc4_a12: int = 1, zq_long: int = 1) -> Slot:
    """Slot carrying a bus command to rank_mask with CKE `cke` (per rank) in this slot.

    addr is the row (ACT), column (RD/WR) or opcode (MRS). A10 and A12 are set from ap and
    bc4_a12 for RD/WR (A12 low asks for BC4 on the fly), A10 from PREA and ZQCL.
    """
    all_ranks = (1 << ranks) - 1
    if cmd in (NOP, PDE, PDX, SRX):
        return Slot(cke=cke, cs_n=all_ranks & ~rank_mask, address=addr, bank=bank)
    bus = {PREA: PRE, SRE: REF, ZQCS: ZQCL}.get(cmd, cmd)
    code = BUS_CODES[bus]
    address = addr
    if cmd in (RD, WR):
        address = (addr & ~((1 << 10) | (1 << 12))) | (ap << 10) | (bc4_a12 << 12)
    elif cmd == PREA:
        address = addr | (1 << 10)
    elif cmd == PRE:
        address = addr & ~(1 << 10)
    elif cmd == ZQCL:
        address = addr | (1 << 10)
    elif cmd == ZQCS:
        address = addr & ~(1 << 10)
    return Slot(cke=cke, cs_n=all_ranks & ~rank_mask, ras_n=(code >> 2) & 1,
                cas_n=(code >> 1) & 1, we_n=code & 1, bank=bank, address=address)


def mrs_reserved(bank: int, opcode: int) -> bool:
    """MRS cases the standard marks reserved (DDR3 SDRAM Standard section 3.4, mode registers)."""
    if bank & 0x4:
        return True
    if bank == 0:
        if opcode & 0x3 == 0x3:
            return True
        a2 = (opcode >> 2) & 1
        a64 = (opcode >> 4) & 0x7
        if a2 == 0 and a64 == 0:
            return True
        if a2 == 1 and a64 > 4:
            return True
    if bank == 1 and (opcode >> 3) & 0x3 == 0x3:
        return True
    if bank == 3 and opcode & 0x3 != 0:
        return True
    return False


@dataclass
class Decoded:
    """ddr3_cmd_t of one slot."""
    valid: int
    cmd: int
    rank_mask: int
    rank: int
    bank: int
    addr: int
    ap: int
    bc4: int
    cke_prev: int
    cke: int
    self_ref: int
    bus: int  # the bus command of the truth table (before SRE/RSVD), NOP if none

    def pack_history(self) -> int:
        """Entry word of the history: [31] valid, [30:27] cmd, [26:23] rank_mask, [22:21]
        rank, [20:18] bank, [17:2] addr, [1] ap, [0] bc4."""
        return ((self.valid << 31) | (self.cmd << 27) | (self.rank_mask << 23)
                | (self.rank << 21) | (self.bank << 18) | (self.addr << 2) | (self.ap << 1)
                | self.bc4)


def lowest(mask: int) -> int:
    return (mask & -mask).bit_length() - 1 if mask else 0


def decode_slot(slot: Slot, ranks: int, cke_prev: int, self_ref: int, bl_mode_of) -> Decoded:
    """Decode one slot. bl_mode_of(rank) gives the rank's MR0 burst mode at cycle start."""
    all_ranks = (1 << ranks) - 1
    mask = ~slot.cs_n & all_ranks
    cke = slot.cke & all_ranks
    bus = CODE_TO_BUS[(slot.ras_n << 2) | (slot.cas_n << 1) | slot.we_n]
    a10 = (slot.address >> 10) & 1
    a12 = (slot.address >> 12) & 1
    cmd, rank, ap, bc4 = NOP, 0, 0, 0
    bus_cmd = bus if mask else NOP
    if mask and bus != NOP:
        rank = lowest(mask)
        cmd = bus
        if bus == MRS and mrs_reserved(slot.bank, slot.address):
            cmd = RSVD
        elif bus == REF and (cke_prev >> rank) & 1 and not (cke >> rank) & 1:
            cmd = SRE
        elif bus == PRE and a10:
            cmd = PREA
        elif bus == ZQCL and not a10:
            cmd = ZQCS
        elif bus in (RD, WR):
            ap = a10
            mode = bl_mode_of(rank)
            if mode == BL_BC4:
                bc4 = 1
            elif mode == BL_OTF:
                bc4 = 0 if a12 else 1
    else:
        changes = (cke ^ cke_prev) & all_ranks
        if changes:
            rank = lowest(changes)
            if not (cke >> rank) & 1:
                cmd = PDE
            elif (self_ref >> rank) & 1:
                cmd = SRX
            else:
                cmd = PDX
    return Decoded(valid=int(cmd != NOP), cmd=cmd, rank_mask=mask, rank=rank,
                   bank=slot.bank & 7, addr=slot.address & 0xFFFF, ap=ap, bc4=bc4,
                   cke_prev=cke_prev, cke=cke, self_ref=self_ref, bus=bus_cmd)
