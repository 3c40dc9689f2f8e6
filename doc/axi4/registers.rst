Register map
============

Word addresses on the register port (``cmn_reg_front``): 16-bit word address, 32-bit data,
4-bit id, read latency 4, the survey_probe conventions (:doc:`../registers`,
:doc:`../errors`). Reserved bits read 0 and are ignored on write. Access RO, RW, W1C, WO
(reads return 0 without error). Any other address is unmapped: a read returns ``err``
(``RD_UNMAPPED``), a write is dropped (``WR_UNMAPPED``). A value is taken in the read's S1
cycle. Field positions are named in ``axi4_reg_pkg`` (``<REGISTER>_<FIELD>_LSB`` and ``_W``,
addresses ``REG_*``, configuration offsets ``CFG_*``), those of the frame every instrument
shares in ``cmn_reg_pkg`` (:doc:`../common/index`).

======= ==================== ==== ===========================================================
addr    name                 acc  content
======= ==================== ==== ===========================================================
0x000   REG_MAGIC            RO   0x4158_4934
0x001   REG_VERSION          RO   0x0001_0000
0x002   REG_PARAM_WIDTHS     RO   [7:0] ID_W, [15:8] ADDR_W, [23:16] USER_W, [26:24] BUS_SIZE
0x003   REG_PARAM_DATA_W     RO   [10:0] DATA_W
0x004   REG_PARAM_COUNTS     RO   [7:0] MAX_WR, [15:8] MAX_RD, [23:16] EARLY_W,
                                  [31:24] ENTRY_WORDS (8)
0x005   REG_PARAM_DEPTH      RO   HIST_DEPTH
0x006   REG_PARAM_HIST_BASE  RO   first word address of the history window
0x007   REG_PARAM_CODES      RO   [7:0] fault codes (50), [15:8] counter width (16),
                                  [23:16] reason codes (4), [31:24] capacity events (3)
0x010   REG_COMMAND          WO   [3:0] 1 COMMIT, 2 CANCEL, 3 CLEAR, 4 REARM, 5 SW_TRIGGER
                                  (the frame's), 8 SYNC (this block's); 0, 6, 7 and 9-15
                                  dropped, ``WR_BAD_COMMAND``
0x011   REG_IRQ_ENABLE       RW   [5:0] enables (reset 0)
0x012   REG_IRQ_PENDING      W1C  [5:0] pending causes (:doc:`status`)
0x020   REG_STATUS           RO   [1:0] history state (0 RECORDING, 1 POST, 2 FROZEN),
                                  [8] ``fault_o``, [9] record valid, [10] history trigger
                                  placed, [12] WR_LOST, [13] RD_UNTRACKED, [14] RD_STUCK,
                                  [15] tapped ARESETn, [16] UNSYNC (trackers
                                  unsynchronised after the block's reset)
0x021   REG_HIST_VALID       RO   valid entries
0x022   REG_HIST_WPTR        RO   next position written
0x023   REG_HIST_TRIG        RO   [15:0] index of the first entry in or after the trigger
                                  cycle (the valid count when no trigger was placed since
                                  the re-arm), [31] trigger placed
0x024   REG_TIMESTAMP        RO   ``time[31:0]``; the read latches ``time[63:32]``
0x025   REG_TIMESTAMP_HI     RO   high word latched by the last REG_TIMESTAMP read
0x026   REG_TIME_LOAD_LO     RW   low word of the next time-base load (reset 0)
0x027   REG_TIME_LOAD_HI     WO   loads {written word, REG_TIME_LOAD_LO} at the end of S1
0x028   REG_COMMIT_STATUS    RO   [2:0] commit state (0 NONE, 2 LANDED, 3 REJECTED),
                                  [11:8] reason, [16] reject error (sticky)
0x029   REG_COMMIT_COUNT     RO   [15:0] landed commits (saturating)
0x02A   REG_TRACK            RO   [5:0] tracked writes, [13:8] tracked reads, [20:16] held
                                  early beats
0x02C   REG_UNPLACED         RO   [15:0] W, B and R beats not placed while unsynchronised
                                  (saturating)
0x030   REG_FAULT_STICKY_LO  W1C  [31:0] sticky bits of codes 0-31
0x031   REG_FAULT_STICKY_HI  W1C  [17:0] sticky bits of codes 32-49
0x032   REG_FV_INFO          RO   [5:0] code, [10:8] channel, [31] valid
0x033   REG_FV_ID            RO   [7:0] ID
0x034   REG_FV_ADDR          RO   [ADDR_W-1:0] address
0x035   REG_FV_BEAT          RO   [7:0] beat
0x036   REG_FV_TIME          RO   time, low word; the read latches the high word
0x037   REG_FV_TIME_HI       RO   high word latched by the last REG_FV_TIME read
0x038   REG_SERR_INFO        RO   [2:0] cause of the first logged error, [31:16] count
0x039   REG_SERR_ADDR        RO   [15:0] its address
0x03A   REG_SERR_TIME        RO   its time (S1 cycle), low word; latches the high word
0x03B   REG_SERR_TIME_HI     RO   high word latched by the last REG_SERR_TIME read
0x03C   REG_CAP_STICKY       W1C  [2:0] sticky capacity events
0x03D+k REG_CAP_COUNTk       RO   [15:0] counter of capacity event k, k = 0..2
0x040+k REG_FAULT_COUNTk     RO   [15:0] counter of fault code k, k = 0..49 (0x040-0x071)
======= ==================== ==== ===========================================================

CLEAR clears sticky bits and counters of faults and capacity events, the unplaced counter,
the record, the landed-commit counter, the reject error and the slave error log; not the
history, the interrupt pending bits, the trackers (nor their UNSYNC state) or the
configuration. Record and error-log times are 0 while empty; the high-word latches follow
:doc:`../registers`.

SYNC (code 8) tells the trackers, while UNSYNC is set, that the watched interface is idle:
UNSYNC clears at the end of its S1 cycle and the handshakes on the pins from that cycle on
are tracked (:doc:`trackers`). With UNSYNC clear it does nothing. It is a code of this
block, above the frame's 1 to 5; the frame's decode takes it for a bad code, and the
block's slave accepts it in its place (no error is logged).

Writes to RO registers, the active region and the history window are ``WR_READ_ONLY``,
decided in this order: a fixed register, the staged region, the active region and the
history window, else unmapped.

Configuration
-------------

Staged copy at 0x100 (RW), active copy at 0x200 (RO), same layout; stored as written,
checked at COMMIT (:doc:`status`).

====== ==================== ===============================================
off    name                 content
====== ==================== ===============================================
0x00   CFG_FAULT_EN_LO      [31:0] ``fault_en`` of codes 0-31
0x01   CFG_FAULT_EN_HI      [17:0] ``fault_en`` of codes 32-49
0x02   CFG_CTRL             [0] ``trig_in_en``, [31:16] ``freeze_count``
0x03   CFG_READY_LIMIT      [15:0] ``ready_limit``
0x04   CFG_WR_LIMIT         [15:0] ``wr_limit``
0x05   CFG_RD_LIMIT         [15:0] ``rd_limit``
====== ==================== ===============================================

Offsets 0x06-0xFF of a region are unmapped.

History window
--------------

Entry ``r`` (0 = oldest valid), word ``w`` at ``HIST_BASE + r * 8 + w`` (layout in
:doc:`status`). ``HIST_BASE`` is the larger of 0x1000 and ``HIST_DEPTH * 8`` (0x1000 at the
defaults: 0x1000-0x11FF); every other address above 0x0FFF is unmapped. A window read
returns ``err`` in RECORDING or POST (``RD_HIST_RUNNING``, checked first), else when ``r``
is not below the valid count (``RD_HIST_RANGE``).

Errors
------

As survey_probe (:doc:`../errors`), with the history in place of the trace:

================================================= ===========================================
case                                              response
================================================= ===========================================
any violation on the watched interface            an event: fault bit, sticky bit, counter,
                                                  record, ``trig_o``, ``fault_o``, interrupt
                                                  cause, history freeze. Never a stall
a capacity event                                  capacity sticky bit and counter, interrupt
                                                  cause; checking degrades as in
                                                  :doc:`trackers`, never a false fault
read of an unmapped address                       ``err``, zero data, logged ``RD_UNMAPPED``
read of the history window in RECORDING or POST   ``err``, logged ``RD_HIST_RUNNING``
read of an entry at or beyond the valid count     ``err``, logged ``RD_HIST_RANGE``
write to an unmapped address                      dropped, logged ``WR_UNMAPPED``
write to a read-only address                      dropped, logged ``WR_READ_ONLY``
staged write while a commit is pending            dropped, logged ``WR_STAGED_LOCKED`` (never
                                                  occurs: a valid COMMIT lands at once)
command write with an unknown code                dropped, logged ``WR_BAD_COMMAND``
COMMIT of an invalid staged configuration         rejected with its reason; active copy kept
================================================= ===========================================

Logged errors keep the first cause, address and time since reset or CLEAR and count every
error (16 bits, saturating); each raises the SLAVE_ERROR interrupt cause.
