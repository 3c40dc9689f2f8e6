Registers, configuration and status
===================================

Word addresses on the register port (``cmn_reg_front``, :doc:`../common/index`): 16-bit
word address, 32-bit data, 4-bit id, read latency 4, the survey_probe conventions
(:doc:`../registers`, :doc:`../errors`) on the common frame (``cmn_reg_pkg``). Reserved
bits read 0 and are ignored on write. Access: RO, RW, W1C, WO (reads return 0 without
error). Any other address is unmapped: a read returns ``err`` (``RD_UNMAPPED``), a write is
dropped (``WR_UNMAPPED``). A register's value is taken in the read's S1 cycle. Field
positions are named in ``tcomp_reg_pkg`` (``<REGISTER>_<FIELD>_LSB`` and ``_W``).

Identification, parameters, commands
------------------------------------

======= ===================== ==== =========================================================
addr    name                  acc  content
======= ===================== ==== =========================================================
0x000   REG_MAGIC             RO   0x5443_4D50
0x001   REG_VERSION           RO   0x0001_0000
0x002   REG_PARAM             RO   [15:0] RECORD_W, [23:16] NUM_FIELDS, [31:24] WORD_W / 32
0x003   REG_PARAM_RING        RO   RING_WORDS
0x004   REG_PARAM_HIST_BASE   RO   first word address of the trace window
0x005   REG_PARAM_SYNC        RO   [15:0] SYNC_MIN, [31:16] SYNC_MAX
0x006   REG_PARAM_POST        RO   POST_MAX (2^24 - 1)
0x010   REG_COMMAND           WO   [3:0] 1 COMMIT, 2 CANCEL, 3 CLEAR, 4 REARM (ARM),
                                   5 SW_TRIGGER; other codes dropped and logged
                                   (``WR_BAD_COMMAND``)
0x011   REG_IRQ_ENABLE        RW   [5:0] enables (reset 0)
0x012   REG_IRQ_PENDING       W1C  [5:0] pending causes
0x013   REG_DISARM            WO   [0] = 1: DISARM; a write with [0] = 0 does nothing
0x060+f REG_FIELDf            RO   field ``f`` of the table, f = 0..15: [6:0] ``W_f``,
                                   [8] delta-coded, [20:16] ``D_f``; 0 for ``f`` at or
                                   above NUM_FIELDS
======= ===================== ==== =========================================================

A command acts in its S1 cycle. CLEAR clears the sticky bits, the event counters, the
first-event record, the landed-commit counter, the reject error and the slave error log;
not the capture, the ring, the interrupt pending bits or the configuration. SW_TRIGGER makes
the next E cycle a trigger cycle and pulses ``trig_o``.

Status
------

======= ===================== ==== =========================================================
addr    name                  acc  content
======= ===================== ==== =========================================================
0x020   REG_STATUS            RO   [1:0] capture state (0 IDLE, 1 PRE, 2 POST, 3 DONE),
                                   [8] ``fault_o``, [9] first-event record valid,
                                   [10] trigger placed, [11] a sync point is held,
                                   [13:12] stop cause (0 none since ARM, 1 post count done,
                                   2 room stop, 3 DISARM), [14] the ring has wrapped
                                   (more than RING_WORDS words written since ARM),
                                   [15] draining
0x021   REG_HIST_VALID        RO   valid ring words (0..RING_WORDS)
0x022   REG_HIST_WPTR         RO   next ring position written
0x023   REG_HIST_TRIG         RO   [15:0] ring word index (0 = oldest) of the trigger
                                   marker, [23:16] its bit in the word, [31] placed
0x024   REG_TIMESTAMP         RO   ``time[31:0]``; the read latches ``time[63:32]``
0x025   REG_TIMESTAMP_HI      RO   high word latched by the last REG_TIMESTAMP read
0x026   REG_TIME_LOAD_LO      RW   low word of the next time-base load (reset 0)
0x027   REG_TIME_LOAD_HI      WO   a write loads {written word, REG_TIME_LOAD_LO} at the
                                   end of its S1 cycle
0x028   REG_COMMIT_STATUS     RO   [2:0] commit state (0 NONE, 2 LANDED, 3 REJECTED; a
                                   valid COMMIT lands at once), [11:8] reason,
                                   [16] reject error (sticky)
0x029   REG_COMMIT_COUNT      RO   [15:0] landed commits (saturating)
0x02A   REG_SYNC_OLDEST       RO   [15:0] ring word index of the oldest sync point,
                                   [23:16] its bit in the word, [31] held; [15:0] and
                                   [23:16] valid while [31] is set
0x02B   REG_TAIL_BITS         RO   [8:0] bits of the newest ring word in the stream
0x02C   REG_RECORDS_IN        RO   captured valid records since ARM (saturating)
0x02D   REG_CYCLES_IN         RO   captured cycles since ARM (saturating)
0x02E   REG_WORDS_WRITTEN     RO   stream words written since ARM (saturating)
0x02F   REG_POST_LEFT         RO   [23:0] cycles still to capture in POST
0x030   REG_FAULT_STICKY      W1C  [1:0] sticky bit per status event
0x031   REG_FV_INFO           RO   first event: [1:0] events of its cycle, [31] valid
0x032   REG_FV_WORDS          RO   REG_WORDS_WRITTEN as read in the first event's cycle
                                   (a word written in that cycle not counted)
0x034   REG_FV_TIME           RO   its time, low word; the read latches the high word
0x035   REG_FV_TIME_HI        RO   high word latched by the last REG_FV_TIME read
0x038   REG_SERR_INFO         RO   [2:0] cause of the first logged error, [31:16] count
0x039   REG_SERR_ADDR         RO   [15:0] address of the first logged error
0x03A   REG_SERR_TIME         RO   its time, low word; latches the high word
0x03B   REG_SERR_TIME_HI      RO   high word latched by the last REG_SERR_TIME read
0x040+k REG_FAULT_COUNTk      RO   [15:0] counter of status event k, k = 0, 1
======= ===================== ==== =========================================================

The ring's status registers are meaningful in DONE; while capturing they move.

Configuration
-------------

Staged copy at 0x100 (RW), active copy at 0x200 (RO), same layout. Staged fields are stored
as written; nothing is checked until COMMIT. The encoding does not depend on the settings
being stable, so a valid COMMIT lands in its command cycle (the shadow's ``land_en`` is
tied high): ``sync_words`` is read at each sync cycle, ``post_count`` at the trigger cycle,
``trig_in_en`` and ``fault_en`` every cycle.

====== ================== ===================== ================================================
off    name               reset                 content
====== ================== ===================== ================================================
0x00   CFG_SYNC_WORDS     ``SYNC_MIN`` (64)     [15:0] ``sync_words``
0x01   CFG_POST_COUNT     ``2 * RING_WORDS``    [31:0] ``post_count``, cycles after the
                          (2048)                trigger cycle
0x02   CFG_CTRL           ``trig_in_en`` 1,     [0] ``trig_in_en``, [9:8] ``fault_en``
                          ``fault_en`` 3
====== ================== ===================== ================================================

Other offsets of a region are unmapped.

COMMIT validation, lowest failing reason reported (REG_COMMIT_STATUS[11:8]); the active
copy is unchanged:

====== ======================= ==================================================
code   name                    rule
====== ======================= ==================================================
0      REASON_NONE             valid
1      REASON_SYNC_BELOW_MIN   ``sync_words < SYNC_MIN``
2      REASON_SYNC_ABOVE_MAX   ``sync_words > SYNC_MAX``
3      REASON_POST_ABOVE_MAX   ``post_count > POST_MAX`` (2^24 - 1, the post
                               counter's width)
====== ======================= ==================================================

Trace window
------------

Ring word index ``r`` (0 = oldest valid), register word ``i`` (bits ``[32 i + 31 : 32 i]``)
at ``HIST_BASE + r * (WORD_W / 32) + i``. ``HIST_BASE`` is the larger of 0x1000 and
``RING_WORDS * WORD_W / 32`` (0x1000 at the default: 0x1000-0x1FFF). A window read returns
``err`` in PRE or POST (``RD_HIST_RUNNING``, checked first), else when ``r`` is not below
REG_HIST_VALID (``RD_HIST_RANGE``). Writes to the window are ``WR_READ_ONLY``.

Status events, interrupts, pins
-------------------------------

Two status events (``cmn_status_bank``), each with its enable ``fault_en[k]``, a sticky bit,
a 16-bit counter and the first-event record (events, REG_WORDS_WRITTEN, 64-bit time):

==== ================= =======================================================================
k    event             when
==== ================= =======================================================================
0    ``ROOM_STOP``     the room rule ended a capture before its post count
1    ``PACK_OVERFLOW`` the packer would hold more than ``STAGE_MAX`` bits: never, by the bound
                       of :doc:`format`; a self-check that would flag lost bits
==== ================= =======================================================================

Interrupt causes (REG_IRQ_PENDING): 0 FAULT (an enabled event), 1 HIST_FROZEN (DONE
entered), 2 COMMIT_LANDED, 3 COMMIT_REJECTED, 4 SLAVE_ERROR, 5 TRIGGER (the trigger
placed). ``trig_o`` is high in the cycle after every cycle with an enabled event and after
a SW_TRIGGER command's S1 cycle. ``fault_o`` is high while an enabled sticky bit is set.

Error cases
-----------

=================================================== ==============================================
case                                                response
=================================================== ==============================================
trace read in PRE or POST                           ``err`` (``RD_HIST_RUNNING``), logged
trace read at or beyond the valid words             ``err`` (``RD_HIST_RANGE``), logged
read of an unmapped address                         ``err`` (``RD_UNMAPPED``), logged
write to an unmapped or read-only address, a bad    dropped, logged (slave error log, interrupt
command code, a staged write while pending          cause SLAVE_ERROR)
COMMIT with ``sync_words`` or ``post_count`` out    rejected with its reason; the active copy
of range                                            stays
every field changing every cycle at full rate       coded without loss (the worst case of the
                                                    bound); no stall, no drop
reset in operation                                  every control flop to reset; the ring's
                                                    contents are lost to software (valid 0)
=================================================== ==============================================
