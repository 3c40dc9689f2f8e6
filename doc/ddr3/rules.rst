Rules (``ddr3_rules``)
======================

Stage E checks every slot of the DFI cycle against the bank and rank state of the ranks it
addresses, all slots in parallel, and updates that state. It is built from one module per
kind of state: ``ddr3_bank_state`` (per rank and bank: bank state, counters, and the checks
that PREA or a REF-class command makes on every bank: tRP, tRAS, tRTP, tWR, ACT_OPEN,
CMD_CLOSED), ``ddr3_rank_state`` (per rank: counters and rank checks) and ``ddr3_rules``
(what each rank executes, tRCD and tRC on the addressed bank's ACT counter, fault vector,
first violation). Standard cited: JEDEC DDR3 SDRAM Standard.

Distances
---------

Slot p of DFI cycle n is nCK ``n * PHASES + p``. Every event class has a saturating
elapsed-time counter C (12 bits) holding the nCK from the latest
such event to slot 0 of the current cycle; all counters reset saturated (no event yet). The
distance of slot p to the latest earlier event of its class is

* ``p - q`` when the event is in slot q < p of the same cycle (the latest such q);
* otherwise ``C + p``.

A rule with limit L is violated when that distance is **below** L (L - 1 nCK is a violation,
L is not); the shortfall is ``L - distance``. The mode unit gives ``L_s = max(L - s, 0)`` for
every slot s as D flops, so both cases are one compare and one subtract: ``C < L_p`` with
shortfall ``L_p - C``, or, for an event in slot q of the cycle, ``0 < L_(p-q)`` with shortfall
``L_(p-q)``. At the end of the cycle C becomes ``PHASES - q``
for the latest event at slot q, else ``min(C + PHASES, max)``. Counters never depend on a
limit; the one exception is the refresh debt's tREFI clock (`Refresh debt`_), which reloads
tREFI at each tick, so that a new tREFI applies from the next interval on.

Who a command applies to
------------------------

A bus command (not NOP, not reserved) **executes** on every rank of ``rank_mask`` whose CKE
is high in the previous slot and, except for REF (which then is SRE), in this slot. One
that does not is a ``CKE_LOW`` fault and changes nothing. A reserved command changes
nothing and is checked only as ``RESERVED``. A command that violates a rule still executes:
state updates never depend on checks. CKE changes are per rank and always update the CKE
state. A cycle with ``dram_rst`` (``dfi_reset_n`` low) checks nothing and leaves every bank
IDLE, every counter saturated, the refresh debt disarmed and the ZQ initialisation pending.

Bank state (per rank and bank)
------------------------------

======== ================================================= ===================================
state    meaning                                           entered by
======== ================================================= ===================================
UNKNOWN  after ``rst_ni`` with no DRAM reset seen: not     ``rst_ni``
         checked (a reset in operation raises no alarm)
IDLE     precharged                                        PRE/PREA of an OPEN or UNKNOWN bank,
                                                           REF, SRE, MRS, ZQCL, ZQCS to the
                                                           rank, DRAM reset
OPEN     a row is open                                     ACT; RD/WR to an UNKNOWN bank
AUTO     closing by an auto-precharge, of a RD or a WR     RDA or WRA
======== ================================================= ===================================

PRE to an IDLE, AUTO or UNKNOWN bank is a NOP for the DRAM (section 4.12 "PRECHARGE
Command"): no check, and no precharge event (an UNKNOWN bank still becomes IDLE). PREA acts
as a PRE on every bank of the rank.

Events per bank: ACT; precharge (PRE or PREA of an OPEN bank); RD or RDA; WR or WRA, with its
burst term. Events per rank: the last four ACTs; RD with its burst term; WR with its burst
term; REF (not SRE); MRS; ZQ with its kind (ZQCL while the initialisation is pending, ZQCL,
ZQCS); CKE change with its kind (fall, PDX, SRX); the refresh debt and its tREFI clock
(`Refresh debt`_). The burst term of a RD or WR is ``short_burst`` of the mode unit
(:doc:`decode`), decoded in D: 2 for a RD chopped by MR0 (BC4 fixed) or on the fly (A12 low)
and for a WR while the rank's MR0 selects BC4 fixed, else 4.

Rules
-----

"Bus command" is an executed bus command; PDE is a CKE fall without REF to the rank. BL/2 is
the burst term of the earlier command. The TRTW term of a RD is 2 when the RD is chopped, by
MR0 (BC4 fixed) or on the fly with A12 low, and 4 otherwise (JEDEC DDR3 SDRAM Standard,
section 4.13 "READ Operation", figure "READ (BC4) to WRITE (BC4) OTF": RL + tCCD/2 + 2tCK - WL
for a chopped RD, RL + tCCD + 2tCK - WL for a BL8, tCCD being 4 nCK). The term of a WR, in
TWTR, TWR and the tRP after a WRA, is 2 only when the rank's MR0 selects BC4 fixed; it is 4
for BL8 and for on-the-fly bursts whether A12 chops them or not, because the standard times a
write chopped on the fly as a BL8 (section 4.14 "WRITE to READ" and "WRITE to PRECHARGE": the
BC4 (OTF) rows share the BL8 values). Limits are the configuration's, in nCK;
AL, CL, CWL, WL, RL and nWR the rank's tracked mode (:doc:`decode`).

========================= ============================================ ================================= ==========================================
fault                     checked at                                   violated when                     DDR3 SDRAM Standard
========================= ============================================ ================================= ==========================================
``ACT_OPEN`` (0)          ACT                                          bank OPEN                         3.1 "Simplified State Diagram", 4.11
                                                                                                         "ACTIVE Command"
``CMD_CLOSED`` (1)        RD, WR (with or without AP)                  bank IDLE or AUTO                 4.13 "READ Operation", 4.14 "WRITE
                                                                                                         Operation"
``NOT_IDLE`` (2)          REF, SRE, MRS, ZQCL, ZQCS                    a bank of the rank OPEN           4.15 "Refresh Command", 3.4 "Mode
                                                                                                         Register", 4.18 "ZQ Calibration"
``RESERVED`` (3)          a reserved encoding (:doc:`decode`)          always                            3.4 "Mode Register"
``CKE_LOW`` (4)           bus command to a rank in ``rank_mask``       CKE low in the previous slot, or  4.2 "CKE Truth Table"
                          (reserved included)                          CKE falls and it is not REF
``TRCD`` (5)              RD, WR                                       d(ACT, bank) < tRCD - AL          3.4.3 "MR1", posted CAS; 13.3
                                                                                                         "Timing Parameters by Speed Bin"
``TRP`` (6)               ACT to an IDLE bank                          d(precharge, bank) < tRP          4.12 "PRECHARGE Command"
                          ACT to an AUTO bank closed by RDA            d(RD, bank) < AL + max(tRTP, 4)   4.13, "Burst Read with Auto Precharge"
                                                                       + tRP
                          ACT to an AUTO bank closed by WRA            d(WR, bank) < WL + BL/2 + nWR     4.14, "Burst Write with Auto
                                                                       + tRP (tDAL = nWR + tRP)          Precharge"
                          REF, SRE, MRS, ZQCL, ZQCS                    each IDLE or AUTO bank of the     4.15 "Refresh Command": all banks
                                                                       rank as for an ACT                idle, tRP satisfied
``TRAS`` (7)              PRE to an OPEN bank; PREA per OPEN bank      d(ACT, bank) < tRAS               4.12; 13.3
``TRC`` (8)               ACT                                          d(ACT, bank) < tRC                4.11; 13.3
``TRTP`` (9)              PRE to an OPEN bank; PREA per OPEN bank      d(RD, bank) < AL + max(tRTP, 4)   4.13, "READ to PRECHARGE"
``TWR`` (10)              PRE to an OPEN bank; PREA per OPEN bank      d(WR, bank) < WL + BL/2 + tWR     4.14, "WRITE to PRECHARGE"
``TRRD`` (11)             ACT                                          d(ACT, rank) < tRRD               4.11; 13.3
``TFAW`` (12)             ACT                                          distance to the fourth ACT of     4.11, four activate window
                                                                       the rank before it < tFAW
``TCCD`` (13)             RD; WR                                       d(RD, rank) < tCCD;               4.13, 4.14; 13.3
                                                                       d(WR, rank) < tCCD
``TWTR`` (14)             RD                                           d(WR, rank) < WL + BL/2 + tWTR    4.14, "WRITE to READ"
``TRTW`` (15)             WR                                           d(RD, rank) < RL + BL/2 + 2 - WL  4.13 "READ Operation", figure
                                                                       (BL/2 the RD's: 2 when chopped)   "READ (BC4) to WRITE (BC4) OTF"
``TRFC`` (16)             bus command                                  d(REF, rank) < tRFC               4.15 "Refresh Command"
``TMRD`` (17)             MRS                                          d(MRS, rank) < tMRD               3.4.1 "Mode Register Set"
``TMOD`` (18)             bus command other than MRS; PDE              d(MRS, rank) < tMOD               3.4.1; 4.17 (tMRSPDEN = tMOD)
``TZQ`` (19)              bus command; PDE                             d(ZQ, rank) < tZQinit, tZQoper    4.18 "ZQ Calibration Commands"
                                                                       or tZQCS by the ZQ's kind
``TXP`` (20)              bus command, last CKE change a PDX           d(CKE, rank) < tXP                4.17 "Power-Down Modes"
``TXS`` (21)              bus command, last CKE change an SRX          RD: d(CKE, rank) < tXSDLL;        4.16 "Self-Refresh Operation"
                                                                       other: d(CKE, rank) < tXS
``TCKE`` (22)             CKE fall (PDE, SRE)                          d(CKE, rank) < tCKE               4.17; 4.16
                          CKE rise: PDX; SRX                           d(CKE, rank) < tCKE; < tCKESR
``REFRESH_OWED`` (23)     a tREFI tick of the rank (`Refresh debt`_)   no REF in the tick's slot and the 4.15: at most 8 REF postponed, at
                                                                       debt 8 before it (the ninth       most 8 pulled in; 4.16: the count
                                                                       postponed refresh)                holds through self-refresh
========================= ============================================ ================================= ==========================================

Notes:

* tRCD - AL and the other limits are floored at 0. AL + max(tRTP, 4): the 8n prefetch makes
  the burst term 4 nCK for BL8 and BC4 alike (section 4.13, "READ to PRECHARGE").
* The latest event of a class dominates: with tCCD of 4 nCK met, an earlier read's or
  write's burst ends no later than the latest one's, so only the latest event's burst term is
  kept.
* A RD chopped on the fly (A12 low) counts 2 nCK in READ to WRITE, as under BC4 fixed; a WR
  chopped on the fly still counts 4 nCK in WRITE to READ, WRITE to PRECHARGE and the tRP after
  a WRA, and READ to PRECHARGE counts 4 for every RD. ``bc4`` in the decoded command and the
  history is the chop on ``rank``; each rank of a command takes the chop of its own MR0. The
  latest event of a class keeps its burst term (2 or 4) with it, also across an MRS that
  changes MR0.
* The tRAS lockout of an auto-precharge (the internal precharge waits for tRAS) is covered
  by tRC at the next ACT.
* tZQinit applies to the first ZQCL after a DRAM reset seen by the checker; after ``rst_ni``
  alone a ZQCL counts as tZQoper.
* Not checked: power-down entry timings (tACTPDEN, tRDPDEN, tWRPDEN and the like), tXPDLL,
  tXPR and the initialisation sequence, write leveling, MPR and DLL-off rules, rank-to-rank
  turnaround (not a limit of the standard), the extra REF the standard asks for between an
  SRX and the next SRE (section 4.16).

Refresh debt
------------

The standard lets a controller postpone up to 8 REF commands and pull in up to 8 (section
4.15 "Refresh Command"), and keeps the number of postponed or pulled-in refreshes unchanged
through self-refresh (section 4.16 "Self-Refresh Operation"). Each rank counts exactly that:

::

   counted nCK ──► tREFI clock R ──tick──┐        REF (executed, CKE high) ──┐
   (armed, not in    (counted nCK to     │                                   │
    self-refresh)     the next tick)     ▼                                   ▼
                                  debt D: +1 per tick, -1 per REF, kept in -8 .. 9
                                         │
                                         └─► tick with no REF in its slot while D = 8:
                                             REFRESH_OWED, D becomes 9

State per rank: ``armed``, the debt D (-8 to 9) and the tREFI clock R, the counted nCK still
to go to the next tick (16 bits).

================= ===========================================================================
item              rule
================= ===========================================================================
start             ``rst_ni`` and every ``dram_rst`` cycle disarm the rank: D = 0, no tick, no
                  fault. The first executed REF, SRX or ACT to the rank after that arms it in
                  its slot a: D = 0 and R = tREFI from a, so tick k falls in the slot whose
                  counted distance to a is k x tREFI (k x tREFI nCK after a when no
                  self-refresh lies between). The arming REF starts the schedule and leaves
                  D at 0; it is no pulled-in refresh. An ACT arms only a disarmed rank and is
                  no refresh: it never changes D or R.
counted nCK       a slot counts when the rank is armed and was not in self-refresh before the
                  slot (``self_ref`` of :doc:`decode`): the SRE slot counts, the slots after it
                  up to and including the SRX slot do not. R pauses in self-refresh and goes
                  on after the SRX from where it stood (the part of the interval before the
                  SRE is kept); D holds. SRE and SRX are no refreshes.
tick              in the counted slot in which R reaches 0: the slot where tREFI counted nCK
                  have passed since the previous tick or the arming. R then restarts at tREFI
                  from that slot. tREFI is at least 4 (validation), so a DFI cycle holds at
                  most one tick per rank.
REF               every executed REF with CKE high lowers D by 1; at D = -8 it leaves D at -8
                  (a ninth pulled-in refresh is lost credit, no fault). An SRE, or a REF that
                  does not execute (``CKE_LOW``), changes nothing.
same slot         a tick and a REF in one slot cancel: the REF pays its slot's tick, D stays
                  (also at -8 and at 9). Inside a DFI cycle the slots update D in nCK order,
                  so a tick and a REF in different slots of one cycle count in their order.
fault             ``REFRESH_OWED`` in the slot of a tick with no REF in that slot while D = 8:
                  the ninth postponed refresh, at the nCK of its tick. D becomes 9 and stays
                  there: further ticks without a REF raise nothing more. A REF takes D from 9
                  back to 8 and clears the condition; the next tick without a REF in its slot
                  faults again. The fault fires once per step of D from 8 to 9.
COMMIT            a commit changes neither D nor R: the interval in progress ends at the tick
                  it was loaded for, and the interval a tick starts uses the tREFI of that
                  tick's E cycle, registered in D like every limit (a commit lands between
                  cycles, so the first interval started under the new set uses the new
                  tREFI). A commit never raises or clears a
                  fault by itself.
record            shortfall 0 (the rule counts refreshes, not nCK); slot and nCK time of the
                  tick; rank of the rank; ``cmd``, ``bank`` and ``addr`` of the slot's decoded
                  command (a NOP when nothing is in the slot).
================= ===========================================================================

So, after an arming REF and no REF since, the REF 9 x tREFI after it is the last legal one
(its slot's tick is paid, D = 8); one nCK later the fault is in the tick's slot, before that
REF. Debt builds over gaps each shorter than 9 x tREFI: with an arming REF and then a REF
every 5 x tREFI, D is 4 after the first gap and 8 after the second, and the first tick of
the third gap (11 x tREFI after the arming REF) faults. After an arming REF and 8 more REFs
inside its first interval (D = -8), ticks 1 to 16 with no REF bring D to 8 (no fault) and
tick 17 faults. The standard also names 9 x tREFI as the longest interval between surrounding REFs;
the checker checks the count only, so a longer interval after pulled-in refreshes is not
flagged (a missed violation, never a false one).

Slot timing: R and the flags ``R = k`` for k = 1 to PHASES are flops, the flags computed from
the next value of R in the cycle before, so slot p ticks when it is counted and the counted
slots 0 to p of the cycle number k with flag k set: no wide compare in stage E. D keeps the
flags ``D = 8`` and ``D = 9`` in flops the same way; the fault of slot p is its tick, no REF in
p, and D = 8 after the REFs of the slots before p (``D = 8`` with none, ``D = 9`` with one).

Outputs
-------

* ``fault_o``: the raw faults of every slot and rank, ANDed with the enables of the cycle
  (registered with the limits in D), ORed per code.
* ``viol_o``: the first enabled violation, lowest slot, then lowest rank, then lowest code:
  ``code``, ``rank``, ``slot``; ``cmd``, ``bank`` and ``addr`` of the slot's decoded command;
  ``shortfall``, the required minus the actual distance in nCK, 0 for the state rules,
  ``RESERVED``, ``CKE_LOW`` and ``REFRESH_OWED``. For a rule checked on several banks (PREA,
  the tRP of REF-class commands) the shortfall is the lowest violating bank's.

Timing
------

Stage E is compare and OR: every compare is between a counter flop (or 0) and a D-stage
limit flop, the bank state a slot sees is its flop updated by the few earlier slots of the
cycle, and the first-violation select is a one-hot priority over slots x ranks, and over
codes inside each, followed by an AND-OR of the shortfall, which the compare's own subtract
gives in parallel. What each rank executes in each slot is decoded in D (:doc:`decode`), and a
choice that depends on bank state (which of the three tRP sources applies) selects compare
results, not compare operands.

Measured for ``ddr3_rules`` alone at PHASES 4 and RANKS 2 (Yosys with ABC on the ASAP7
slow-corner libraries, OpenSTA before placement: inputs 80 ps after the clock, 150 ps kept for
the receiving unit, wires not modelled, the reset net excluded as the layout flow buffers it):
worst path 1.63 ns of the 2.00 ns cycle, from an executed-command flop of D (a WR) through a
distance check's event select, the fault ORs and the first-violation select to ``viol_o.code``;
about 80,000 cells. From the burst-term flops of a bank through the limit select and the tWR
compare to ``viol_o``: 1.60 ns. (These figures are of the release with the earlier refresh
rule.) With the refresh debt, ``make synth-ddr3`` (the stock flow's synthesis and floorplan,
the whole block at PHASES 2 and RANKS 1, before placement, ideal clock, no wires) gives 32,222
cells and a worst setup slack of +632 ps (the time base's incrementer); the worst stage-E path,
from a D-stage flop through the rules to the first-violation record's capture, has +692 ps,
and the refresh debt's worst path (into the ``R = k`` flags) +1,040 ps. The D
stage (decode and mode tracking, ``short_burst`` included, same settings) needs 1.19 ns. The
layout flow has not been run on the block.

Test points
-----------

Every rule at L and L - 1 nCK with the earlier event in an earlier cycle and in an earlier slot
of the same cycle, for every slot pair; every rule with each of BL8, BC4 fixed and BC4 by A12
(a RD chopped by A12 at the chopped limit of read to write, a WR chopped by A12 at the BL8
limit, and one below each), AL 0, CL-1 and CL-2 where the limit uses
them; the burst term of a write or read kept across an MRS that changes MR0's BL; PREA with one
violating bank among several; a command to one rank while another is in power-down or
self-refresh; CKE changes at slot 0; reset in operation; a COMMIT between two commands of one
rule. Refresh debt: 8 postponed then caught up (no fault); the ninth postponed, its REF in the
tick's slot (none) and one nCK later (fault in the tick's slot), the tick in every slot and the
REF in a later and an earlier slot of the tick's cycle; debt built over several gaps each
shorter than 9 x tREFI; 8 pulled in (and a ninth, lost), then 16 tREFI without a REF (none)
and 17 (fault); the fault once per step from 8 to 9 (a REF after it, then the next tick
without one); debt carried across a self-refresh, with the part of the interval before the SRE
kept; arming by a REF, an SRX and the first ACT after ``rst_ni`` and after a DRAM reset (ACTs
of an armed rank change nothing), no arming during an initialisation longer than 9 x tREFI; a
COMMIT that raises and one that lowers tREFI while an interval runs.
