Tap, decode and mode tracking
=============================

Three units form stages T and D. All three are flops and small logic; the per-slot limits of
:doc:`rules` are computed here, in D, so that stage E only compares.

::

   pins ──► TAP (T) ──slot_t[PHASES]──► DECODE ──ddr3_cmd_t[PHASES]──► D flops ──► RULES (E)
            flops only   reset_n, trig      │  ▲                                   ▲
                                            │  │ mode at cycle start               │
                                            ▼  │                                   │
                                          MODE (MR0/1/2 per rank) ──limits──► D flops ┘
                                            ▲
                                  active configuration

Tap (``ddr3_tap``)
------------------

Every slot of the DFI cycle, ``dfi_reset_n_i`` and ``trig_i`` go into flops with nothing in
front of them. Control bits are reset: ``cs_n``, ``ras_n``, ``cas_n``, ``we_n`` to ones (a
deselect), ``cke`` to 0, ``trig`` to 0, and ``dfi_reset_n`` to 1, because a reset of the
checker alone is no DRAM reset and must not force a running controller's banks idle.
``bank`` and ``address`` are not reset (they mean nothing while every ``cs_n`` is high).

Decode (``ddr3_decode``)
------------------------

Command truth table (JEDEC DDR3 SDRAM Standard, section 4.1 "Command Truth
Table"), for the ranks whose ``cs_n`` is low (``rank_mask``; ``rank`` is the lowest):

=========== ======= ======= ======= ============================================
command     ras_n   cas_n   we_n    further bits
=========== ======= ======= ======= ============================================
MRS         0       0       0       ``bank`` = mode register, ``address`` = opcode
REF / SRE   0       0       1       SRE when CKE falls on ``rank`` in this slot
PRE / PREA  0       1       0       A10 = 1: PREA (all banks)
ACT         0       1       1       ``address`` = row
WR / WRA    1       0       0       A10 = 1: auto-precharge; A12: burst chop (below)
RD / RDA    1       0       1       A10 = 1: auto-precharge; A12: burst chop (below)
ZQCL / ZQCS 1       1       0       A10 = 1: ZQCL, A10 = 0: ZQCS
NOP         1       1       1       no command
=========== ======= ======= ======= ============================================

Burst chop of a RD or WR (``bc4``), from the MR0 burst length of ``rank`` as tracked at the
start of the DFI cycle (section 3.4.2 "Mode Register MR0"): BC4 fixed gives ``bc4 = 1``, BL8
fixed gives 0, on-the-fly gives ``bc4 = !A12``. A reserved BL value counts as BL8.
``bc4`` says what the controller asked for, and the history records it. The burst term BL/2
of :doc:`rules` (``short_burst`` below) follows the chop for a RD only. The TRTW term of a RD
is 2 when the RD is chopped, by MR0 (BC4 fixed) or on the fly with A12 low, and 4 otherwise:
READ to WRITE is RL + tCCD/2 + 2tCK - WL for a chopped RD and RL + tCCD + 2tCK - WL for a BL8
(JEDEC DDR3 SDRAM Standard, section 4.13 "READ Operation", figure "READ (BC4) to WRITE (BC4)
OTF"; tCCD is 4 nCK). The term of a WR is 2 only when the rank's MR0 selects BC4 fixed, because
the standard times WRITE to READ and WRITE to PRECHARGE of a burst chopped on the fly as a BL8
(section 4.14 "WRITE to READ" and "WRITE to PRECHARGE": the BC4 (OTF) rows share the BL8
values); READ to PRECHARGE counts 4 for every RD.

**Reserved encodings** (``DCMD_RSVD``): the standard gives every ``ras_n/cas_n/we_n``
combination a meaning, so the reserved cases are MRS opcodes the standard marks reserved or
"must be programmed to 0", which a controller never sends legally:

===================================== ==============================================================
MRS case                              why reserved (DDR3 SDRAM Standard, section 3.4 "Mode Register")
===================================== ==============================================================
BA2 = 1                               BA2 is reserved for future use and must be 0 in an MRS
MR0 (BA = 0), A1:A0 = 11              BL encoding 11 is reserved
MR0, CL code reserved                 {A6:A4, A2} = 0000, or A2 = 1 with A6:A4 above 100 (CL above 16)
MR1 (BA = 1), A4:A3 = 11              additive latency encoding 11 is reserved
MR3 (BA = 3), A1:A0 other than 00     MPR locations other than the predefined pattern are reserved
===================================== ==============================================================

CKE per rank. ``cke_prev`` of slot p is ``cke`` of slot p-1, and of slot 0 the last slot of
the previous DFI cycle (a flop), so transitions across the cycle boundary are seen. After
``rst_ni`` the checker has not seen the CKE of a running controller: in the first DFI cycle
taken from the pins after the reset, slot 0's ``cke_prev`` is its own ``cke``, so a reset in
operation shows no CKE edge (and raises no CKE_LOW, tXP or tCKE alarm).
``self_ref`` per rank: set after an SRE on that rank, cleared after CKE rises on it; reset 0
and 0 in every slot of a cycle with ``dfi_reset_n`` low. A rising CKE with ``self_ref`` set is a
self-refresh exit (SRX), otherwise a power-down exit (PDX); a falling CKE without a REF to
that rank is a power-down entry (PDE) (section 4.2 "CKE Truth Table").

Decoded slot ``ddr3_cmd_t``:

============== ==================================================================================
field          value
============== ==================================================================================
``cmd``        the bus command above when ``rank_mask`` is not zero and it is not NOP (REF becomes
               SRE when CKE falls on ``rank``); otherwise the CKE event of the lowest rank whose
               CKE changes (PDE, PDX or SRX); otherwise NOP
``valid``      ``cmd != NOP``: the slot carries a command or a CKE change of the lowest changing
               rank (the history skips cycles where no slot is valid)
``rank_mask``  ranks with ``cs_n`` low (zero-extended to 4)
``rank``       lowest rank of ``rank_mask`` for a bus command; for a CKE event, that rank; else 0
``bank``       ``bank``
``addr``       ``address`` zero-extended to 16 bits (row, column or opcode)
``ap``         A10 of a RD or WR; 0 otherwise
``bc4``        burst chop of a RD or WR as above; 0 otherwise
``cke_prev``   CKE of every rank in the previous slot
``cke``        CKE of every rank in this slot
``self_ref``   self-refresh state of every rank before this slot
============== ==================================================================================

The rules read the per-rank CKE fields, not ``cmd``, for CKE events: one slot may carry a
command to one rank and a CKE change of another.

Decoded-command codes (``dcmd_e``, 4 bits), as ``cmd`` carries them in the history entry's
slot words ([30:27]) and in REG_FV_INFO ([19:16]):

====== ========= =====================================================================
code   ``cmd``   decoded command
====== ========= =====================================================================
0      NOP       NOP or DES with CKE unchanged (the slot is not valid)
1      ACT       activate
2      RD        RD or RDA (``ap``), chopped or not (``bc4``)
3      WR        WR or WRA (``ap``), chopped or not (``bc4``)
4      PRE       precharge of one bank (A10 = 0)
5      PREA      precharge of all banks (A10 = 1)
6      REF       refresh
7      SRE       REF with CKE falling on ``rank``: self-refresh entry
8      MRS       mode register set, opcode not reserved
9      ZQCL      ZQ calibration long (A10 = 1)
10     ZQCS      ZQ calibration short (A10 = 0)
11     PDE       no bus command, CKE falling: power-down entry
12     PDX       no bus command, CKE rising with ``self_ref`` clear: power-down exit
13     SRX       no bus command, CKE rising with ``self_ref`` set: self-refresh exit
14     RSVD      MRS with a reserved opcode (reserved encodings above)
15     -         not used
====== ========= =====================================================================

Mode tracking (``ddr3_mode``)
-----------------------------

Per rank, MR0, MR1 and MR2 are tracked from the MRS commands the rank executes (``rank_mask``
bit set, CKE high in the previous and this slot, not reserved). Before the first such MRS to
a register after reset or while ``dfi_reset_n`` is low, that register's values come from the
active configuration (``bl_mode``, ``cl``, ``nwr``; ``al_mode``; ``cwl``).

========= ================= ===================================================================
register  field             decoding (DDR3 SDRAM Standard, sections 3.4.2 to 3.4.4)
========= ================= ===================================================================
MR0       BL, A1:A0         00 BL8, 01 on the fly, 10 BC4
MR0       CL, A6:A4 and A2  A2 = 0: CL = 4 + A6:A4 (5 to 11); A2 = 1: CL = 12 + A6:A4 (12 to 16)
MR0       WR, A11:A9        000 16, 001 5, 010 6, 011 7, 100 8, 101 10, 110 12, 111 14 (nCK)
MR1       AL, A4:A3         00 0, 01 CL - 1, 10 CL - 2
MR2       CWL, A5:A3        CWL = 5 + A5:A3 (5 to 12)
========= ================= ===================================================================

Derived: AL in nCK from the AL setting and the rank's CL; RL = AL + CL, WL = AL + CWL
(section 3.4.3 "Mode Register MR1", additive latency). A configured ``al_mode`` of 3 counts
as 0.

The mode that checks a DFI cycle's commands is the mode at the start of that cycle; an MRS
in the cycle takes effect from the next cycle. A command after an MRS inside one cycle is
closer than tMOD (at least 12 nCK, more than a cycle at PHASES 4), so it is a tMOD violation
whichever mode it is checked with.

From the mode and the active configuration the unit computes, in D, every limit of
:doc:`rules` and, per slot p, the limit minus p floored at 0 (``ddr3_mode_t``, D flops, the
``mode_i`` of the rules unit). It also registers the fault enables, ``dram_rst``
(``dfi_reset_n`` low) and what each rank executes in each slot (``ddr3_exec_t``: the
executed command per rank by the rule of :doc:`rules`, CKE falls and rises, PDE, SRX, CKE-low
and reserved commands, the one-hot bank and which earlier slots address the same bank), so
that every compare of stage E starts from flops. Among them, per rank and slot,
``short_burst``, the burst term 2: a RD the rank executes chopped by its MR0 (at the start of
the cycle), BC4 fixed or on the fly with A12 low, or a WR it executes while its MR0 selects BC4
fixed. A RD of BL8 (BL8 fixed, or on the fly with A12 high) and a WR under BL8 or on the fly,
A12 high or low, have the burst term 4. It follows each rank's own MR0, so one RD or WR to
several ranks may have a different burst term on each (``bc4`` is the chop on ``rank``).
The whole configuration a cycle's commands are checked against is
thus the one active in their D cycle: one set per cycle, and a COMMIT applies from the
commands of the next D cycle.

Test points
-----------

* every encoding of the command table, with and without A10/A12, on every slot;
* each reserved MRS case and its neighbours that are legal;
* CKE transitions at slot 0 against the last slot of the previous cycle, SRE/SRX and
  PDE/PDX on one rank while another rank gets a command in the same slot;
* MRS to MR0, MR1, MR2 changing CL, CWL, AL, BL and nWR, on one rank of two; the first MRS
  replacing the configured value; configured values back after ``dfi_reset_n`` low.
* ``short_burst`` for RD and WR under BL8, BC4 fixed and on the fly with A12 low and high
  (for a RD set with ``bc4``, for a WR only under BC4 fixed), and for one command to two ranks
  whose MR0 differ.
