Status, history and configuration
=================================

The W-stage units of the block and its configuration, each on a common piece
(:doc:`../common/index`). They take the rules unit's E-stage outputs (``fault_o``,
``viol_o``) and the decoded slots ``cmd_i`` of the same E cycle, and register them.

Time
----

``time`` is the ``cmn_timebase`` count of DFI cycles (:doc:`../timebase`). An event's
``time`` is the one of its E cycle, as in survey_probe; the command itself was on the DFI
pins two cycles earlier (the T cycle). The first-violation record carries the **nCK time**
``time * PHASES + slot`` (64 bits, wrapping), the DRAM clock of the violating slot counted in
the E cycle's time base.

Status (``ddr3_status``, on ``cmn_status_bank``)
------------------------------------------------

24 fault codes (``DF_*`` of ``ddr3_pkg``, table in :doc:`rules`), each with its enable
``fault_en[code]``, a sticky bit (W1C), a 16-bit saturating counter, all counted per E
cycle: several slots or ranks with the same code in one cycle count once.

A fault is enabled by the ``fault_en`` of its commands' D cycle, registered there with the
limits (:doc:`decode`). The rules gate the fault vector with that copy, and the status bank
takes the same copy as its event gate, so the sticky bit, the counter, the first-violation
record, ``trig_o``, the interrupt cause FAULT and the history trigger all follow the set
active in that D cycle, also in the E cycle right after a COMMIT. Only ``fault_o`` uses the
active copy of the current cycle (below).

First-violation record, captured at the first E cycle with an enabled fault since reset or
CLEAR, held until CLEAR:

============ ================================================================================
field        content
============ ================================================================================
code         fault code of ``viol_o`` (the cycle's first violation: lowest slot, then rank,
             then code)
rank, bank   rank and bank of the violating slot's command (also for a rank-wide rule)
cmd          decoded command (``dcmd_e``)
slot         slot 0 to PHASES-1
addr         row (ACT), column (RD/WR), opcode (MRS), else the address bits
shortfall    required minus actual nCK; 0 for the bank-state and command rules
time         nCK time ``time * PHASES + slot`` of the E cycle
============ ================================================================================

Outputs (all flops):

* ``trig_o``: high in the cycle after every E cycle with an enabled fault, and in the cycle
  after a SW_TRIGGER command's S1 cycle: a one-cycle pulse per such cycle (W stage, N+3 for a
  command in DFI cycle N: within 3 DFI cycles). Back-to-back violating cycles give a high
  level of that many cycles.
* ``fault_o``: a sticky bit is set whose code is enabled in the active configuration: a
  flop of the sticky bits after the cycle's update, masked with the copy active in that
  cycle. A COMMIT landing at the end of cycle X (its S1 cycle) that disables the only set
  sticky code leaves ``fault_o`` high in X+1 and low from X+2 (X+1 is the first cycle under
  the new set); one that enables a code whose sticky bit is set raises it in X+2. A fault of
  the E cycle X+1 (commands of pins cycle X-1, D cycle X, old set) sets its sticky bit,
  counts and pulses ``trig_o``, but does not raise ``fault_o`` if the new set disables it.
* interrupt cause FAULT: any enabled fault in the E cycle.

History (``ddr3_hist``, on ``cmn_hist_ring``)
---------------------------------------------

One entry per E cycle in which any slot of ``cmd_i`` is valid (not NOP/DES with CKE
unchanged); cycles of NOP/DES only are skipped, and the entry's time shows the gap.
``HIST_DEPTH`` entries (a power of two, 2 to 4096).

Entry layout, 32-bit words (``ENTRY_WORDS`` = 4 at PHASES 1, 8 at PHASES 2 and 4; words
past the CKE word read 0):

============ ===============================================================================
word         content
============ ===============================================================================
0            ``time[31:0]`` of the entry's E cycle
1            ``time[63:32]``
2 + p        slot p's bus fields of ``ddr3_cmd_t``: [31] valid, [30:27] cmd,
             [26:23] rank_mask, [22:21] rank, [20:18] bank, [17:2] addr, [1] ap, [0] bc4
2 + PHASES   CKE word: ``cke`` of every rank in slot p at bits [4p+3:4p]
============ ===============================================================================

The entry is ``32 * (3 + PHASES)`` bits: at the defaults (PHASES 2, HIST_DEPTH 64) 160 x 64 =
10,240 bits, on one ``fakeram7_64x256`` macro (PHASES 4: 224 bits, the same macro); 16
entries at PHASES 1 (2,048 bits) stay in flops (table of ``cmn_hist_ram`` in
:doc:`../common/index`).

Trigger of the ring (its ``trig_i``): an E cycle with an enabled fault, the tapped
``trig_i`` pin when ``trig_in_en`` is set (taken in the E cycle of its T cycle, like a
command), or a SW_TRIGGER command (in its S1 cycle). ``trig_in_en`` and ``freeze_count`` are
those of the set that checks the trigger cycle's commands, registered in their D cycle with
the fault enables (so a SW_TRIGGER whose S1 cycle is the one after a COMMIT's takes the old
set's count). ``freeze_count`` entries after the trigger cycle are written, then the
ring is FROZEN (interrupt cause HIST_FROZEN). While RECORDING or POST a history read returns
``err`` (``RD_HIST_RUNNING``); in FROZEN a read of entry ``r >= valid`` returns ``err``
(``RD_HIST_RANGE``). REARM empties the ring and records again. Reset: RECORDING, empty.

Configuration (``ddr3_cfg``, on ``cmn_cfg_shadow``)
---------------------------------------------------

``ddr3_cfg_t`` staged and active. Both reset to ``ddr3_cfg_default()`` (DDR3-1600K,
every code enabled, ``trig_in_en`` set) with ``freeze_count = HIST_DEPTH / 2``. The rules
use limits only as
thresholds on elapsed-time counters (the tREFI clock of the refresh debt takes a new tREFI at
its next tick, :doc:`rules`), so a valid COMMIT lands in its command cycle
(``land_en`` tied high): the state goes straight to LANDED at the end of the COMMIT's S1
cycle. The limits and the fault enables are taken into D flops (:doc:`decode`), so the
commands that were on the DFI pins in that S1 cycle are the first ones checked under the new
set; those of the cycle before, whose D cycle is the S1 cycle, are checked, gated and counted
under the old one. CANCEL therefore never finds a
pending commit. A staged write is accepted whenever it does not share the cycle of a COMMIT
(one request per cycle guarantees that).

Default set (``ddr3_cfg_default()``): the DDR3-1600K bin (CL-tRCD-tRP 11-11-11, tCK 1.25 ns)
of a 4 Gb x8 device (1 KB page), from the JEDEC DDR3 SDRAM Standard, section 13.2 "Speed
Bins" and section 13.3 "Timing Parameters by Speed Bin", each time in ns rounded up to whole
nCK:

========================= ========== ========================= ==========
limit                     nCK        limit                     nCK
========================= ========== ========================= ==========
CL, CWL, AL               11, 8, 0   tWTR (7.5 ns)             6
burst mode, nWR           BL8, 12    tRFC (260 ns)             208
tRCD, tRP                 11, 11     tMRD, tMOD (15 ns)        4, 12
tRAS (35 ns)              28         tZQinit, tZQoper, tZQCS   512, 256, 64
tRC (48.75 ns)            39         tXP (6 ns)                5
tRTP (7.5 ns)             6          tXS (tRFC + 10 ns)        216
tWR (15 ns)               12         tXSDLL                    512
tRRD (6 ns)               5          tCKE (5 ns), tCKESR       4, 5
tFAW (30 ns)              24         tREFI (7.8 us)            6240
tCCD                      4
========================= ========== ========================= ==========

Validation of the staged copy, lowest failing code reported; a rejected COMMIT keeps the
old active set. The limits are checked against the nCK floors and the relations of the JEDEC
DDR3 SDRAM Standard, section 13.3 "Timing Parameters by Speed Bin" (a limit given there as
``max(n nCK, t ns)`` has the floor n nCK; one given in ns only has no floor in nCK beyond
being nonzero, since the checker does not know tCK), and the CL and CWL pair against the
speed bins of section 13.2 "Speed Bins":

====== =================== =======================================================================
code   reason              rule (a mode value outside the encodings of the DDR3 SDRAM standard,
                           section "Mode Register MR0", "MR1", "MR2", is out of range)
====== =================== =======================================================================
1      FREEZE_ABOVE_DEPTH  ``freeze_count > HIST_DEPTH - 1`` (the trigger entry must stay)
2      BL_MODE_BAD         ``bl_mode`` = 3 (MR0 BL reserved)
3      CL_BAD              ``cl`` outside 5..16 (MR0 CAS latency)
4      CWL_BAD             ``cwl`` outside 5..12 (MR2 CAS write latency)
5      AL_BAD              ``al_mode`` = 3 (MR1 additive latency reserved)
6      NWR_BAD             ``nwr`` not one of 5, 6, 7, 8, 10, 12, 14, 16 (MR0 write recovery)
7+i    T_<LIMIT>_ZERO      limit i of the struct is zero, i = 0 ``t_rcd``, 1 ``t_rp``,
                           2 ``t_ras``, 3 ``t_rc``, 4 ``t_rtp``, 5 ``t_wr``, 6 ``t_rrd``,
                           7 ``t_faw``, 8 ``t_ccd``, 9 ``t_wtr``, 10 ``t_rfc``, 11 ``t_mrd``,
                           12 ``t_mod``, 13 ``t_zqinit``, 14 ``t_zqoper``, 15 ``t_zqcs``,
                           16 ``t_xp``, 17 ``t_xs``, 18 ``t_xsdll``, 19 ``t_cke``,
                           20 ``t_ckesr``, 21 ``t_refi`` (codes 7 to 28)
29     REFI_BELOW_RFC      ``t_refi <= t_rfc`` (no refresh could complete inside its interval)
30     T_RTP_BELOW_MIN     ``t_rtp < 4`` (tRTP = max(4 nCK, 7.5 ns))
31     T_RRD_BELOW_MIN     ``t_rrd < 4`` (tRRD = max(4 nCK, ...) in every bin and page size)
32     T_CCD_BELOW_MIN     ``t_ccd < 4`` (tCCD = 4 nCK)
33     T_WTR_BELOW_MIN     ``t_wtr < 4`` (tWTR = max(4 nCK, 7.5 ns))
34     T_MRD_BELOW_MIN     ``t_mrd < 4`` (tMRD = 4 nCK)
35     T_MOD_BELOW_MIN     ``t_mod < 12`` (tMOD = max(12 nCK, 15 ns))
36     T_ZQINIT_BELOW_MIN  ``t_zqinit < 512`` (tZQinit = 512 nCK)
37     T_ZQOPER_BELOW_MIN  ``t_zqoper < 256`` (tZQoper = 256 nCK)
38     T_ZQCS_BELOW_MIN    ``t_zqcs < 64`` (tZQCS = 64 nCK)
39     T_XP_BELOW_MIN      ``t_xp < 3`` (tXP = max(3 nCK, ...))
40     T_XS_BELOW_MIN      ``t_xs < 5`` (tXS = max(5 nCK, tRFC + 10 ns))
41     T_XSDLL_BELOW_MIN   ``t_xsdll < 512`` (tXSDLL = tDLLK = 512 nCK)
42     T_CKE_BELOW_MIN     ``t_cke < 3`` (tCKE = max(3 nCK, ...))
43     T_CKESR_BELOW_MIN   ``t_ckesr < 4`` (tCKESR = tCKE(min) + 1 nCK)
44     T_REFI_BELOW_MIN    ``t_refi < 4``: the checker's own floor (at most one tREFI tick per
                           DFI cycle, :doc:`rules`); the standard's 7.8 us is thousands of nCK
45     CL_CWL_PAIR_BAD     ``cl`` not a CAS latency of any speed bin at that ``cwl``: CWL 5:
                           CL 5, 6; CWL 6: CL 6 to 8; CWL 7: CL 7 to 10; CWL 8: CL 8 to 11;
                           CWL 9: CL 10 to 13; CWL 10: CL 11 to 14; CWL 11 and 12: none (no
                           speed bin of the standard)
46     RC_BELOW_RAS_RP     ``t_rc < t_ras + t_rp`` (tRC = tRAS + tRP in every bin)
47     XS_NOT_ABOVE_RFC    ``t_xs <= t_rfc`` (tXS = tRFC + 10 ns at the least)
48     FAW_BELOW_RRD       ``t_faw < t_rrd`` (four activates take no less than one tRRD)
====== =================== =======================================================================

Every limit field is 10 bits (``t_refi`` 16), so no limit can exceed its field; the
rules' counters saturate above the largest limit. The standard's tXPDLL (max(10 nCK, 24 ns))
is no field of the set: the rules do not check it.

Timing of the validation: the reason code of the staged copy is kept in a flop beside it.
Every accepted staged write computes the code of the merged copy it writes (from the write
and the staged flops, in the write's S1 cycle) and registers it with the copy; the reset
value's code is 0. So a COMMIT decides from that flop, in its S1 cycle, and the wide checks
(the compares, the tRAS + tRP sum and the priority over 48 codes) stay out of the COMMIT's
landing path and far from stage E. The commit status shows the result from the cycle after the
COMMIT's S1 cycle, as before: LANDED, or REJECTED with the reason, at the same edge at which a
valid set lands. A COMMIT in the S1 cycle right after a staged write sees that write.

Top-level parameter checks
--------------------------

Elaboration stops with a message unless ``PHASES`` is 1, 2 or 4, ``RANKS`` 1 to 4, ``ROW_W``
13 to 16, ``HIST_DEPTH`` a power of two from 2 to 4096 that ``cmn_hist_ram`` maps, and
``slot_t`` has ``cke`` and ``cs_n`` of ``RANKS`` bits, ``address`` of ``ROW_W`` bits and
``bank`` of 3 bits; ``slv_req_t`` / ``slv_rsp_t`` must have a 16-bit address, 32-bit data
and a 4-bit id.

Interrupt causes
----------------

====== ================ ====================================================================
bit    cause            set in the cycle of
====== ================ ====================================================================
0      FAULT            an E cycle with an enabled fault
1      HIST_FROZEN      the ring's entry into FROZEN
2      COMMIT_LANDED    a landing
3      COMMIT_REJECTED  a rejected COMMIT
4      SLAVE_ERROR      a logged slave error
====== ================ ====================================================================
