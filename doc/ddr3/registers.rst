Register map
============

Word addresses on the register port (``cmn_reg_front``, :doc:`../common/index`): 16-bit
word address, 32-bit data, 4-bit id, read latency 4, the survey_probe conventions
(:doc:`../registers`, :doc:`../errors`). Reserved bits read 0 and are ignored on write.
Access: RO, RW, W1C, WO (reads return 0 without error). Any other address is unmapped: a
read returns ``err`` (``RD_UNMAPPED``), a write is dropped (``WR_UNMAPPED``). A register's
value is taken in the read's S1 cycle. Every field position is named in
``ddr3_reg_pkg`` (``<REGISTER>_<FIELD>_LSB`` and ``_W``; register addresses ``REG_*``,
configuration offsets ``CFG_*``), those of the frame every instrument shares in
``cmn_reg_pkg`` (:doc:`../common/index`).

Identification, parameters, commands
------------------------------------

======= ===================== ==== =========================================================
addr    name                  acc  content
======= ===================== ==== =========================================================
0x000   REG_MAGIC             RO   0x4444_5233
0x001   REG_VERSION           RO   0x0001_0000 (major 1, minor 0)
0x002   REG_PARAM             RO   [2:0] PHASES, [10:8] RANKS, [20:16] ROW_W,
                                   [27:24] ENTRY_WORDS
0x003   REG_PARAM_DEPTH       RO   HIST_DEPTH
0x004   REG_PARAM_HIST_BASE   RO   first word address of the history window
0x005   REG_PARAM_CODES       RO   [7:0] number of fault codes (24), [15:8] counter width
                                   (16), [23:16] reason codes (48)
0x010   REG_COMMAND           WO   [3:0] 1 COMMIT, 2 CANCEL, 3 CLEAR, 4 REARM,
                                   5 SW_TRIGGER; codes 0 and 6-15 are dropped and logged
                                   (``WR_BAD_COMMAND``)
0x011   REG_IRQ_ENABLE        RW   [4:0] enables (reset 0)
0x012   REG_IRQ_PENDING       W1C  [4:0] pending causes (:doc:`status`)
======= ===================== ==== =========================================================

A command acts in its S1 cycle. CLEAR clears the sticky bits, counters, first-violation
record, landed-commit counter, reject error and slave error log; not the history, the
interrupt pending bits or the configuration. REARM empties the history and records again.
SW_TRIGGER pulses ``trig_o`` and triggers the history.

Status
------

======= ===================== ==== =========================================================
addr    name                  acc  content
======= ===================== ==== =========================================================
0x020   REG_STATUS            RO   [1:0] history state (0 RECORDING, 1 POST, 2 FROZEN),
                                   [8] ``fault_o``, [9] first-violation record valid,
                                   [10] history trigger placed
0x021   REG_HIST_VALID        RO   valid entry count (0..HIST_DEPTH)
0x022   REG_HIST_WPTR         RO   next position written
0x023   REG_HIST_TRIG         RO   [15:0] index (0 = oldest) of the first entry written in
                                   or after the trigger cycle, [31] trigger placed
0x024   REG_TIMESTAMP         RO   ``time[31:0]``; the read latches ``time[63:32]``
0x025   REG_TIMESTAMP_HI      RO   high word latched by the last REG_TIMESTAMP read
0x026   REG_TIME_LOAD_LO      RW   low word of the next time-base load (reset 0)
0x027   REG_TIME_LOAD_HI      WO   a write loads {written word, REG_TIME_LOAD_LO} at the
                                   end of its S1 cycle (:doc:`../timebase`)
0x028   REG_COMMIT_STATUS     RO   [2:0] commit state (0 NONE, 2 LANDED, 3 REJECTED; a
                                   valid COMMIT lands at once, so 1 PENDING and
                                   4 CANCELLED never occur), [13:8] reason code,
                                   [16] reject error (sticky)
0x029   REG_COMMIT_COUNT      RO   [15:0] landed commits (saturating)
0x030   REG_FAULT_STICKY      W1C  [23:0] sticky bit per fault code
0x031   REG_FV_INFO           RO   first violation: [4:0] code, [9:8] rank, [14:12] bank,
                                   [19:16] cmd, [21:20] slot, [31] valid
0x032   REG_FV_ADDR           RO   [15:0] row, column or opcode
0x033   REG_FV_SHORTFALL      RO   [15:0] required minus actual nCK
0x034   REG_FV_TIME           RO   nCK time, low word; the read latches the high word
0x035   REG_FV_TIME_HI        RO   high word latched by the last REG_FV_TIME read
0x038   REG_SERR_INFO         RO   [2:0] cause of the first logged error, [31:16] count
0x039   REG_SERR_ADDR         RO   [15:0] address of the first logged error
0x03A   REG_SERR_TIME         RO   its time (S1 cycle), low word; latches the high word
0x03B   REG_SERR_TIME_HI      RO   high word latched by the last REG_SERR_TIME read
0x040+k REG_FAULT_COUNTk      RO   [15:0] counter of fault code k, k = 0..23
======= ===================== ==== =========================================================

The record and error-log times are 0 while empty. Each high-word latch is reset to 0 and
written only by its low word's read (the value's high word of that S1 cycle), so a low then
high read gives one consistent 64-bit value.

Writes: RO registers and the active region are ``WR_READ_ONLY``, as are writes to the
history window; the cause is decided in this order: a fixed register, the staged region,
the active region and the history window, else unmapped.

Configuration
-------------

Staged copy at 0x100 (RW), active copy at 0x200 (RO), same layout; reset values from
:doc:`status`. Staged fields are stored as written; nothing is checked until COMMIT.

====== ================== ==================================================================
off    name               content
====== ================== ==================================================================
0x00   CFG_FAULT_EN       [23:0] ``fault_en``
0x01   CFG_CTRL           [0] ``trig_in_en``, [31:16] ``freeze_count``
0x02   CFG_MODE           [1:0] ``bl_mode``, [5:4] ``al_mode``, [12:8] ``cl``,
                          [20:16] ``cwl``, [28:24] ``nwr``
0x10+i CFG_LIMITi         limit i in the order of :doc:`status` (``t_rcd`` at 0x10 ...
                          ``t_ckesr`` at 0x24): [9:0]; ``t_refi`` at 0x25: [15:0]
====== ================== ==================================================================

Other offsets of a region (0x03-0x0F, 0x26-0xFF) are unmapped.

History window
--------------

Entry ``r`` (0 = oldest valid), word ``w`` is at ``HIST_BASE + r * ENTRY_WORDS + w``,
layout in :doc:`status`. ``HIST_BASE`` is the larger of 0x1000 and ``HIST_DEPTH *
ENTRY_WORDS`` (0x1000 at the defaults: 0x1000-0x11FF); the window is
``[HIST_BASE, HIST_BASE + HIST_DEPTH * ENTRY_WORDS)``, every other address above 0x0FFF is
unmapped. A window read returns ``err`` in RECORDING or POST (``RD_HIST_RUNNING``, checked
first), else when ``r`` is not below the valid count (``RD_HIST_RANGE``).
