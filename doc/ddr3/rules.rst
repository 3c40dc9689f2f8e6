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
elapsed-time counter C (12 bits, the refresh gap 20 bits) holding the nCK from the latest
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
limit.

Who a command applies to
------------------------

A bus command (not NOP, not reserved) **executes** on every rank of ``rank_mask`` whose CKE
is high in the previous slot and, except for REF (which then is SRE), in this slot. One
that does not is a ``CKE_LOW`` fault and changes nothing. A reserved command changes
nothing and is checked only as ``RESERVED``. A command that violates a rule still executes:
state updates never depend on checks. CKE changes are per rank and always update the CKE
state. A cycle with ``dram_rst`` (``dfi_reset_n`` low) checks nothing and leaves every bank
IDLE, every counter saturated, the refresh gap disarmed and the ZQ initialisation pending.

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
ZQCS); CKE change with its kind (fall, PDX, SRX); refresh gap (REF or SRX, and the first ACT
while the gap is disarmed). The burst term of a RD or WR is ``short_burst`` of the mode unit
(:doc:`decode`), decoded in D: 2 when the rank's MR0 selects BC4 fixed, else 4.

Rules
-----

"Bus command" is an executed bus command; PDE is a CKE fall without REF to the rank. BL/2, the
burst term of the turnaround and recovery rules, is 2 only when the rank's MR0 selects BC4
fixed; it is 4 for BL8 and for on-the-fly bursts whether A12 chops them or not, because the
standard times an on-the-fly BC4 as a BL8 (section 4.13 "READ to WRITE" and section 4.14
"WRITE to READ" and "WRITE to PRECHARGE": the BC4 (OTF) rows share the BL8 values; only BC4
set by MRS uses the shorter ones). Limits are the configuration's, in nCK;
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
``TRTW`` (15)             WR                                           d(RD, rank) < RL + BL/2 + 2 - WL  4.13, "READ to WRITE"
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
``REFRESH_OWED`` (23)     the slot whose distance to the rank's last   armed, not in self-refresh        4.15: at most 8 REF postponed, 9 x
                          REF or SRX, or to the ACT that armed the                                       tREFI between surrounding REFs
                          gap, is 9 x tREFI + 1
========================= ============================================ ================================= ==========================================

Notes:

* tRCD - AL and the other limits are floored at 0. AL + max(tRTP, 4): the 8n prefetch makes
  the burst term 4 nCK for BL8 and BC4 alike (section 4.13, "READ to PRECHARGE").
* The latest event of a class dominates: with tCCD of 4 nCK met, an earlier write's burst
  ends no later than the latest one's, so only the latest event's burst term is kept.
* A burst chopped on the fly (A12 low) still counts 4 nCK in every turnaround and recovery
  rule; ``bc4`` in the decoded command and the history says what the controller asked for.
  The latest event of a class keeps its burst term (2 or 4) with it.
* The tRAS lockout of an auto-precharge (the internal precharge waits for tRAS) is covered
  by tRC at the next ACT.
* tZQinit applies to the first ZQCL after a DRAM reset seen by the checker; after ``rst_ni``
  alone a ZQCL counts as tZQoper.
* The refresh gap is armed by the first REF, SRX or ACT to the rank after a reset (``rst_ni``
  or a DRAM reset), so a controller that opens rows and never refreshes is flagged. An ACT
  arms it only when it is disarmed and counts as the gap's start; it is no refresh. Before
  the first ACT the DRAM holds no data the checker knows of (initialisation, or an unknown
  state after ``rst_ni`` alone), so nothing is armed then and nothing false is raised. The
  gap is held in self-refresh, and faults once per gap, in the slot where the gap first exceeds 9 x tREFI (a REF in that slot
  is already late). A commit that lowers tREFI below a running gap raises nothing for it.
* Not checked: power-down entry timings (tACTPDEN, tRDPDEN, tWRPDEN and the like), tXPDLL,
  tXPR and the initialisation sequence, write leveling, MPR and DLL-off rules, rank-to-rank
  turnaround (not a limit of the standard).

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
compare to ``viol_o``: 1.60 ns; the refresh gap's update (arming ACT included): 1.00 ns. The D
stage (decode and mode tracking, ``short_burst`` included, same settings) needs 1.19 ns. The
layout flow has not been run on the block.

Test points
-----------

Every rule at L and L - 1 nCK with the earlier event in an earlier cycle and in an earlier slot
of the same cycle, for every slot pair; every rule with each of BL8, BC4 fixed and BC4 by A12
(timed as BL8: at the BL8 limit and one below it), AL 0, CL-1 and CL-2 where the limit uses
them; the burst term of a write or read kept across an MRS that changes MR0's BL; PREA with one
violating bank among several; a command to one rank while another is in power-down or
self-refresh; CKE changes at slot 0; the refresh gap at 9 x tREFI and 9 x tREFI + 1, armed by a
REF, by an SRX and by the first ACT after ``rst_ni`` and after a DRAM reset (ACTs in an armed
gap restart nothing, a REF in the same cycle after the arming ACT does); reset in operation; a
COMMIT between two commands of one rule.
