Register map
============

Word addresses on the slave port. Registers are 32 bits, zero-extended to ``DATA_W``.
Reserved bits read 0 and are ignored on write. Access: RO read-only, RW read-write,
W1C write one to clear, WO write-only (reads return 0 without error). Any address not in
this map is unmapped: a read returns an error response (``RD_UNMAPPED``), a write is
dropped (``WR_UNMAPPED``). Among them are 0x007-0x00F, 0x013-0x01F, 0x02E-0x02F and
0x044-0x0FF. A register's value is taken in the read's decode cycle S1 (see
:doc:`protocols`).

Every field of every register has a named position and width in the package
(``<REGISTER>_<FIELD>_LSB`` and ``_W``, for example the stage block's fault mask at
``STG_CTRL_FAULT_MASK_LSB``); the slave's read and merge functions and the model use those
names, and the tables below give the same positions (the names are listed under *Field
names* at the end of this chapter). ``<REGISTER>`` is the register's name
without ``REG_`` (the six fault counters share ``FAULT_COUNT``; the configuration and stage
words keep their ``CFG_`` and ``STG_`` names). A register with one field calls it ``VALUE``.
``_W`` is the width of the field in the register; a value narrower than its field (a stage
index, an id) is zero-extended into it.

Identification and parameters
-----------------------------

======= ==================== ==== ===================================================
addr    name                 acc  content
======= ==================== ==== ===================================================
0x000   REG_MAGIC            RO   0x5350_5242
0x001   REG_VERSION          RO   0x0001_0000 (major 1, minor 0)
0x002   REG_PARAM_WIDTHS     RO   [7:0] ADDR_W, [15:8] DATA_W, [23:16] ID_W, [31:24] CNT_W
0x003   REG_PARAM_COUNTS     RO   [7:0] OUTSTANDING, [15:8] WR_TRACK, [23:16] TRIG_STAGES,
                                  [31:24] RECORD_WORDS (each field the low 8 bits of
                                  the value, so 256 reads as 0)
0x004   REG_PARAM_DEPTH      RO   TRACE_DEPTH (full value)
0x005   REG_PARAM_GNT        RO   [15:0] MAX_GNT_LAT, [16] AUTO_ARM, [31:24] TS_W
0x006   REG_PARAM_TRACE_BASE RO   first word address of the trace window
======= ==================== ==== ===================================================

Commands and interrupts
-----------------------

======= ==================== ==== ===================================================
addr    name                 acc  content
======= ==================== ==== ===================================================
0x010   REG_COMMAND          WO   [3:0] command code: 1 ARM, 2 DISARM, 3 COMMIT,
                                  4 CANCEL, 5 SW_TRIGGER, 6 CLEAR. Codes 0 and 7-15
                                  are dropped and logged (``WR_BAD_COMMAND``)
0x011   REG_IRQ_ENABLE       RW   [5:0] interrupt enables, reset 0
0x012   REG_IRQ_PENDING      W1C  [5:0] pending causes, reset 0
======= ==================== ==== ===================================================

A command acts in its S1 cycle; the slave takes one request per cycle, so at most one
command acts in a cycle. CLEAR clears the fault sticky bits, fault counters and
first-fault record, the trigger counter, the landed-commit counter, the reject error and the
slave error log. It does not touch interrupt pending bits or the configuration.

Interrupt causes (bit: cause, set in the cycle of the event): 0 FAULT (a cycle with any
enabled fault: the OR of the E-stage fault vector, whose bits are already gated by
``fault_en``), 1 TRIGGER (a fire), 2 CAPTURE_DONE (entry into DONE), 3 COMMIT_LANDED,
4 COMMIT_REJECTED, 5 SLAVE_ERROR (an error logged). A pending bit is cleared by writing 1;
an event in the same cycle as the clear keeps it set. ``irq_o`` is a flop of
``|(pending & enable)`` after this cycle's update.

Status
------

======= ==================== ==== ===================================================
addr    name                 acc  content
======= ==================== ==== ===================================================
0x020   REG_CAPTURE          RO   [1:0] capture state (0 IDLE, 1 PRE, 2 POST, 3 DONE),
                                  [11:8] current sequencer stage, [16] trigger placed
0x021   REG_TRACE_VALID      RO   valid record count
0x022   REG_TRACE_OLDEST     RO   position of the oldest valid record
0x023   REG_TRACE_TRIG       RO   [15:0] trigger record index (0 while no trigger is
                                  placed), [31] trigger placed
0x024   REG_TRACE_WPTR       RO   write pointer (next position written)
0x025   REG_TIMESTAMP        RO   time base, low 32 bits (``time[31:0]``); the read
                                  latches ``time[63:32]`` into REG_TIMESTAMP_HI
0x026   REG_TRIG_COUNT       RO   fires since ARM or CLEAR (saturating)
0x027   REG_TRIG_TS          RO   time of the last fire, low 32 bits; the read latches the
                                  high 32 bits into REG_TRIG_TS_HI
0x028   REG_COMMIT_STATUS    RO   [2:0] commit state (0 NONE, 1 PENDING, 2 LANDED,
                                  3 REJECTED, 4 CANCELLED), [11:8] reason code,
                                  [16] reject error (sticky)
0x029   REG_COMMIT_COUNT     RO   landed commits (saturating)
0x02A   REG_TIMESTAMP_HI     RO   ``time[63:32]`` latched by the last REG_TIMESTAMP read
0x02B   REG_TIME_LOAD_LO     RW   low word of the next time-base load (reset 0)
0x02C   REG_TIME_LOAD_HI     WO   a write loads {written word, REG_TIME_LOAD_LO} into the
                                  time base (see :doc:`timebase`)
0x02D   REG_TRIG_TS_HI       RO   high word latched by the last REG_TRIG_TS read
0x030   REG_FAULT_STICKY     W1C  [5:0] sticky fault bits
0x031   REG_FF_INFO          RO   [5:0] first-fault vector, [31] valid
0x032   REG_FF_TS            RO   first-fault time, low 32 bits; the read latches the
                                  high 32 bits into REG_FF_TS_HI
0x033   REG_FF_ID            RO   [7:0] request id, [15:8] response id
0x034   REG_FF_ADDR          RO   tapped request address of the first-fault cycle
0x035   REG_FF_TS_HI         RO   high word latched by the last REG_FF_TS read
0x036   REG_FF_RSP_INFO      RO   [0] a response was tapped in the first-fault cycle,
                                  [1] it answered a tracked read, [2] that read had an
                                  expectation, [15:8] the history age of the write that
                                  set the expectation (0 = newest)
0x037   REG_FF_RD_ADDR       RO   address of the read the response answered (0 unless
                                  bit 1 of REG_FF_RSP_INFO)
0x038+k REG_FAULT_COUNTk     RO   event counter of fault code k (k = 0..5)
0x03E   REG_FF_RDATA         RO   the response's data (0 unless bit 0 of
                                  REG_FF_RSP_INFO)
0x03F   REG_FF_EXP_DATA      RO   the data the read was expected to return (0 unless
                                  bit 2 of REG_FF_RSP_INFO)
0x040   REG_SERR_INFO        RO   [2:0] cause of the first logged error, [31:16] count
                                  of logged errors (saturating)
0x041   REG_SERR_ADDR        RO   address of the first logged error
0x042   REG_SERR_TS          RO   time of the first logged error (its S1 cycle), low 32
                                  bits; the read latches the high 32 bits into
                                  REG_SERR_TS_HI
0x043   REG_SERR_TS_HI       RO   high word latched by the last REG_SERR_TS read
======= ==================== ==== ===================================================

**64-bit values.** The time base and the three times captured from it (trigger, first
fault, first slave error) are 64 bits wide and read as two words, low word first. Reading a
low word (in its S1 cycle) copies the high word of the same value, as it stands in that
cycle, into that value's own high-word latch, and the high-word register reads the latch: a
low read followed by a high read gives one consistent 64-bit value, also when the low word
carries into the high word between the two reads. Each latch is reset to 0, is written only
by its low word's read, and is not touched by CLEAR. An empty first-fault record or
slave error log (after reset or CLEAR) reads 0 in every field, its time included.

Slave error causes: 1 ``RD_UNMAPPED``, 2 ``RD_TRACE_RUNNING``, 3 ``RD_TRACE_RANGE``,
4 ``WR_UNMAPPED``, 5 ``WR_READ_ONLY``, 6 ``WR_STAGED_LOCKED``, 7 ``WR_BAD_COMMAND``.
Writes to RO registers (0x000-0x006, 0x020-0x02A, 0x02D, 0x031-0x03F,
0x040-0x043), to mapped offsets of the active configuration and to the trace window are
``WR_READ_ONLY``. The causes are decided in this order: a read-only or writable register
first, then the staged region, then the active region and the trace window, else unmapped.

Configuration
-------------

The staged copy is at 0x100 (RW), the active copy at 0x200 (RO), same layout. Offsets in a
region:

====== ============= =====================================================================
off    name          content (reset value)
====== ============= =====================================================================
0x00   CFG_CTRL      [1:0] capture mode (0), [4] ``raw_win_only`` (0),
                     [13:8] ``fault_en`` (0x3F), [19:16] ``stage_count`` (1)
0x01   CFG_PRE_COUNT [15:0] ``pre_count`` (TRACE_DEPTH / 2)
0x02   CFG_GNT_LIMIT [15:0] ``gnt_limit`` (MAX_GNT_LAT)
0x03   CFG_WIN_LO    [ADDR_W-1:0] ``win_lo`` (0)
0x04   CFG_WIN_HI    [ADDR_W-1:0] ``win_hi`` (all ones)
0x10k  stage k       block of 8 words at ``0x10 + 0x10 * k``, k < TRIG_STAGES
====== ============= =====================================================================

Stage block (reset: stage 0 has ``fault_mask`` 0x3F, every stage ``repeat_count`` 1, all
else 0):

====== ================ ==================================================================
off    name             content
====== ================ ==================================================================
+0     STG_CTRL         [6:0] ``ctrl_mask``, [14:8] ``ctrl_value``, [21:16] ``fault_mask``,
                        [24] ``rsp_sel``, [25] ``invert``, [26] ``consecutive``
+1     STG_REPEAT       [CNT_W-1:0] ``repeat_count``
+2     STG_TIMEOUT      [CNT_W-1:0] ``timeout``
+3     STG_ADDR_MASK    [ADDR_W-1:0]
+4     STG_ADDR_VALUE   [ADDR_W-1:0]
+5     STG_DATA_MASK    [DATA_W-1:0]
+6     STG_DATA_VALUE   [DATA_W-1:0]
+7     STG_ID           [ID_W-1:0] ``id_mask``, [ID_W+7:8] ``id_value``
====== ================ ==================================================================

Offsets not listed in a configuration region are unmapped (also stage blocks
``k >= TRIG_STAGES`` and words +8 to +15 of a block). A write to a mapped staged offset
while a commit is pending is dropped and logged ``WR_STAGED_LOCKED``; a write to an unmapped
staged offset is ``WR_UNMAPPED`` whether or not a commit is pending.

Staged fields are stored as written, bit for bit within their fields: nothing is checked
until COMMIT, so a capture mode of 3 or a ``stage_count`` above TRIG_STAGES reads back as
written and is rejected only at commit (see :doc:`shadow`).

Trace window
------------

Record ``r`` (0 = oldest valid), word ``w`` is at ``TRACE_BASE + r * RECORD_WORDS + w``
(``TRACE_BASE`` = 0x1000 at the defaults: 0x1000-0x1FFF). ``TRACE_BASE`` is the larger of
0x1000 and ``TRACE_DEPTH * RECORD_WORDS``, so the window is aligned to its own size. Only
``[TRACE_BASE, TRACE_BASE + TRACE_DEPTH * RECORD_WORDS)`` is the trace window; with a
smaller depth the rest of 0x1000-0x1FFF, and every address above the window, is unmapped.

A read in the window returns an error response when the capture state is PRE or POST
(``RD_TRACE_RUNNING``, checked first), else when ``r`` is not below the valid count
(``RD_TRACE_RANGE``; in IDLE the valid count is 0). Writes in the window are dropped and
logged ``WR_READ_ONLY``.

The window must fit the slave's address space (``2 * TRACE_BASE <= 2**ADDR_W``): with
``ADDR_W = 16`` TRACE_DEPTH is at most 8192 at four words a record.

Field names
-----------

In register order; ``<REGISTER>_<FIELD>_LSB`` is the lowest bit of each range.

==================== ============================================================================
register             fields
==================== ============================================================================
``MAGIC``            ``VALUE`` [31:0]
``VERSION``          ``VALUE`` [31:0]
``PARAM_WIDTHS``     ``ADDR_W`` [7:0], ``DATA_W`` [15:8], ``ID_W`` [23:16], ``CNT_W`` [31:24]
``PARAM_COUNTS``     ``OUTSTANDING`` [7:0], ``WR_TRACK`` [15:8], ``TRIG_STAGES`` [23:16],
                     ``RECORD_WORDS`` [31:24]
``PARAM_DEPTH``      ``VALUE`` [31:0]
``PARAM_GNT``        ``MAX_GNT_LAT`` [15:0], ``AUTO_ARM`` [16], ``TS_W`` [31:24]
``PARAM_TRACE_BASE`` ``VALUE`` [31:0]
``COMMAND``          ``VALUE`` [3:0]
``IRQ_ENABLE``       ``VALUE`` [5:0]
``IRQ_PENDING``      ``VALUE`` [5:0]
``CAPTURE``          ``STATE`` [1:0], ``STAGE`` [11:8], ``TRIGGERED`` [16]
``TRACE_VALID``      ``VALUE`` [15:0]
``TRACE_OLDEST``     ``VALUE`` [15:0]
``TRACE_TRIG``       ``INDEX`` [15:0], ``PLACED`` [31]
``TRACE_WPTR``       ``VALUE`` [15:0]
``TIMESTAMP``        ``VALUE`` [31:0]
``TRIG_COUNT``       ``VALUE`` [15:0]
``TRIG_TS``          ``VALUE`` [31:0]
``COMMIT_STATUS``    ``STATE`` [2:0], ``REASON`` [11:8], ``REJECT_ERR`` [16]
``COMMIT_COUNT``     ``VALUE`` [15:0]
``TIMESTAMP_HI``     ``VALUE`` [31:0]
``TIME_LOAD_LO``     ``VALUE`` [31:0]
``TIME_LOAD_HI``     ``VALUE`` [31:0]
``TRIG_TS_HI``       ``VALUE`` [31:0]
``FAULT_STICKY``     ``VALUE`` [5:0]
``FF_INFO``          ``FAULT`` [5:0], ``VALID`` [31]
``FF_TS``            ``VALUE`` [31:0]
``FF_ID``            ``REQ_ID`` [7:0], ``RSP_ID`` [15:8]
``FF_ADDR``          ``VALUE`` [ADDR_W-1:0]
``FF_TS_HI``         ``VALUE`` [31:0]
``FF_RSP_INFO``      ``VALID`` [0], ``HIT`` [1], ``EXP`` [2], ``AGE`` [15:8]
``FF_RD_ADDR``       ``VALUE`` [ADDR_W-1:0]
``FAULT_COUNT``      ``VALUE`` [15:0]
``FF_RDATA``         ``VALUE`` [DATA_W-1:0]
``FF_EXP_DATA``      ``VALUE`` [DATA_W-1:0]
``SERR_INFO``        ``CAUSE`` [2:0], ``COUNT`` [31:16]
``SERR_ADDR``        ``VALUE`` [ADDR_W-1:0]
``SERR_TS``          ``VALUE`` [31:0]
``SERR_TS_HI``       ``VALUE`` [31:0]
``CFG_CTRL``         ``CAPTURE_MODE`` [1:0], ``RAW_WIN_ONLY`` [4], ``FAULT_EN`` [13:8],
                     ``STAGE_COUNT`` [19:16]
``CFG_PRE_COUNT``    ``VALUE`` [15:0]
``CFG_GNT_LIMIT``    ``VALUE`` [15:0]
``CFG_WIN_LO``       ``VALUE`` [ADDR_W-1:0]
``CFG_WIN_HI``       ``VALUE`` [ADDR_W-1:0]
``STG_CTRL``         ``CTRL_MASK`` [6:0], ``CTRL_VALUE`` [14:8], ``FAULT_MASK`` [21:16],
                     ``RSP_SEL`` [24], ``INVERT`` [25], ``CONSECUTIVE`` [26]
``STG_REPEAT``       ``VALUE`` [CNT_W-1:0]
``STG_TIMEOUT``      ``VALUE`` [CNT_W-1:0]
``STG_ADDR_MASK``    ``VALUE`` [ADDR_W-1:0]
``STG_ADDR_VALUE``   ``VALUE`` [ADDR_W-1:0]
``STG_DATA_MASK``    ``VALUE`` [DATA_W-1:0]
``STG_DATA_VALUE``   ``VALUE`` [DATA_W-1:0]
``STG_ID``           ``ID_MASK`` [ID_W-1:0], ``ID_VALUE`` [ID_W+7:8]
==================== ============================================================================
