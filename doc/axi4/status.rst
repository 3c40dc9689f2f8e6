Status, history and configuration
=================================

The W-stage units and the configuration, each on a common piece (:doc:`../common/index`).
The E stage hands over, in flops (the E/W registers): the raw fault vector (50 bits), one
context per source (ID, address, beat) and the capacity events. ``time`` is the
``cmn_timebase`` count of ``clk_i`` cycles (:doc:`../timebase`); an event's time is the one of
its E cycle (the handshake was on the pins one cycle earlier).

Status (``axi4_status``)
------------------------

Faults: ``cmn_status_bank`` with 50 codes and the enables ``fault_en``: sticky bits (W1C),
16-bit saturating counters, counted per cycle. Capacity events: a second bank with 3 codes,
always enabled, with its own sticky bits and counters (no record).

First-violation record ``axi4_viol_t``, captured at the first cycle with an enabled fault
since reset or CLEAR, held until CLEAR; the cycle's lowest enabled code gives it:

========= ==========================================================================
field     content
========= ==========================================================================
code      fault code (6 bits)
channel   0 AW, 1 W, 2 B, 3 AR, 4 R: the code's channel (``WR_HANG`` AW, ``RD_HANG``
          AR, 40-41 W, 42-44 B, 45-47 R)
id        AW, AR codes: AWID / ARID of the cycle; B, R codes: BID / RID; W codes: the ID
          of the write the beat belongs to (0 when no write is known); hang codes: the
          ID of the lowest flagged entry
addr      the address of that transaction (AW/AR payload, the matched or flagged entry's,
          the known write's), 0 when none; for ``B_BEFORE_LAST``, the oldest
          outstanding write of BID
beat      W and R codes: the beat index within the burst (for early beats checked at
          their address, the lowest index failing that code); 0 otherwise
time      ``time`` of the E cycle (64 bits)
========= ==========================================================================

The handshake codes of a channel take the channel's payload of cycle N. For W they take the
write in progress, with or without a W beat in the cycle: the oldest tracked write waiting
for data at the start of N, its ID, address and next beat index (0 when none waits); id,
address and beat 0 in a cycle with the tapped ARESETn low. For B
and R they take the entry the beat was matched to in its first VALID cycle (:doc:`trackers`);
when the beat was matched to no entry, address 0 (for R also beat 0), while the id is still
the cycle's BID / RID.
Unplaced beats: one more 16-bit saturating counter (REG_UNPLACED), of the W, B and R
handshakes in E cycles while the trackers are unsynchronised after the block's reset
(:doc:`trackers`, last section), up to 3 a cycle. It is in W like the fault counters: the E
cycle's count of such handshakes is registered with the fault vector and added at the end
of W; CLEAR restarts it at that W cycle's count. Only ``rst_ni`` resets it. It sets no
sticky bit, raises no interrupt and does not pulse ``trig_o``.

Outputs, all flops:

* ``trig_o``: high in the W cycle after every E cycle with an enabled fault, and in the
  cycle after a SW_TRIGGER command's S1 cycle (back-to-back violating cycles give a level).
* ``fault_o``: an enabled sticky bit is set; after a COMMIT landing at the end of cycle X
  that disables the only set sticky code, ``fault_o`` falls in X+3.
* Interrupt causes FAULT and CAPACITY, raised in the W cycle of the fault or event.

History (``axi4_hist``)
-----------------------

One entry per E cycle with a handshake on any channel or an enabled fault; the entry is
registered once and written by ``cmn_hist_ring`` with no loss. ``ENTRY_WORDS`` = 8 words of
32 bits (256 bits; at ``HIST_DEPTH`` 64 one ``fakeram7_64x256``). A field is 0 when its
handshake bit is 0. No data is kept.

====== ===========================================================================
word   content
====== ===========================================================================
0      ``time[31:0]`` of the E cycle
1      ``time[63:32]``
2      flags: [0] AW handshake, [1] W handshake, [2] B handshake, [3] AR handshake,
       [4] R handshake, [5] ARESETn, [6] enabled fault this cycle, [7] tapped
       ``trig_i``, [8] WLAST, [9] W beat early (no write known), [10] WSTRB any lane,
       [12:11] BRESP, [14:13] RRESP, [15] RLAST, [22:16] lowest set WSTRB lane,
       [30:24] highest set WSTRB lane
3      AW: [7:0] AWID, [15:8] AWLEN, [18:16] AWSIZE, [21:20] AWBURST, [24] AWLOCK,
       [31:28] AWCACHE
4      AWADDR
5      AR: the layout of word 3
6      ARADDR
7      [7:0] BID, [15:8] RID, [23:16] W beat index (known write), [31:24] R beat index
       (matched read)
====== ===========================================================================

Trigger of the ring: an E cycle with an enabled fault, the tapped ``trig_i`` when
``trig_in_en`` (in its E cycle), or SW_TRIGGER (its S1 cycle, which is then the trigger
cycle: the trigger entry is that cycle's entry, as for a fault). ``freeze_count`` more entries
are written, the count of the trigger's E cycle (the set that cycle was checked under), then
the ring is FROZEN (interrupt HIST_FROZEN). Reads of the window while RECORDING or POST
return ``err`` (``RD_HIST_RUNNING``), of an entry at or beyond the valid count ``err``
(``RD_HIST_RANGE``). REARM empties the ring and records again.

Configuration (``axi4_cfg``)
----------------------------

``axi4_cfg_t``, staged and active, both reset to ``axi4_cfg_default(HIST_DEPTH)``:

================= ====== ===================== ====================================
field             bits   reset                 use
================= ====== ===================== ====================================
``fault_en``      50     all ones              per-code enable
``trig_in_en``    1      1                     ``trig_i`` freezes the history
``freeze_count``  16     ``HIST_DEPTH`` / 2    entries written after the trigger
``ready_limit``   16     65,535                READY wait limit (cycles)
``wr_limit``      16     65,535                write liveness limit (cycles)
``rd_limit``      16     65,535                read liveness limit (cycles)
================= ====== ===================== ====================================

A valid COMMIT lands in its command cycle (``land_en`` tied high): the E cycle after the
COMMIT's S1 cycle is the first under the new set. Validation, lowest failing code reported;
a rejected COMMIT keeps the old set:

====== ====================== ===================================
code   reason                 rule
====== ====================== ===================================
1      ``FREEZE_ABOVE_DEPTH`` ``freeze_count`` > ``HIST_DEPTH`` − 1
2      ``READY_LIMIT_ZERO``   ``ready_limit`` = 0
3      ``WR_LIMIT_ZERO``      ``wr_limit`` = 0
4      ``RD_LIMIT_ZERO``      ``rd_limit`` = 0
====== ====================== ===================================

Interrupt causes
----------------

====== ================= =============================================
bit    cause             set in the cycle of
====== ================= =============================================
0      FAULT             the W cycle of an enabled fault
1      HIST_FROZEN       the ring's entry into FROZEN
2      COMMIT_LANDED     a landing
3      COMMIT_REJECTED   a rejected COMMIT
4      SLAVE_ERROR       a logged slave error
5      CAPACITY          the W cycle of a capacity event
====== ================= =============================================
