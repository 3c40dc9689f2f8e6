Common pieces (``common/``)
===========================

Pieces that several instruments of the project use in the same form live once in
``common/rtl/`` (prefix ``cmn_``, listed in ``common/rtl/common.f``). Each block's file list
includes them by relative path; no block reads another block's folder. Each piece is generic:
widths, depths and the record or configuration struct are parameters, so the DDR3 checker and
the AXI4 checker bank use the same files. The conventions are survey_probe's
(:doc:`../protocols`, :doc:`../registers`, :doc:`../errors`, :doc:`../shadow`,
:doc:`../timebase`).

====================== ======================= ==============================================
file                   module                  does
====================== ======================= ==============================================
``cmn_pkg.sv``         package ``cmn_pkg``     register port structs, slave error causes,
                                               commit and history states
``cmn_timebase.sv``    ``cmn_timebase``        64-bit time base (:doc:`../timebase`)
``cmn_lowest_onehot``  ``cmn_lowest_onehot``   the lowest set bit as a one-hot, a log-depth
``.sv``                                        prefix (free and hung entries of the AXI4
                                               trackers, first violation of the DDR3 rules)
``cmn_reg_front.sv``   ``cmn_reg_front``       register port front end: grant, request
                                               flops, S1 hand-off, read pipeline, error log,
                                               interrupts
``cmn_reg_pkg.sv``     package ``cmn_reg_pkg`` the register frame: offsets and fields of
                                               the fixed registers every map shares
``cmn_reg_decode.sv``  ``cmn_reg_decode``      S1 region decode, read and write error
                                               causes, commands
``cmn_time_regs.sv``   ``cmn_time_regs``       time-base load register, high-word latches
                                               of the 64-bit values
``cmn_status_bank.sv`` ``cmn_status_bank``     per-code enables, sticky bits, counters,
                                               first-violation record, fault pin
``cmn_cfg_shadow.sv``  ``cmn_cfg_shadow``      staged and active configuration, COMMIT
``cmn_hist_ring.sv``   ``cmn_hist_ring``       history ring: record, freeze, read out, re-arm
``cmn_hist_ram.sv``    ``cmn_hist_ram``        RAM wrapper of the ring: flops or ASAP7 macro
``cmn_sync.sv``        ``cmn_sync``            two-flop synchronizer, the only place a
                                               crossing flop is written
``cmn_hs_cross.sv``    ``cmn_hs_cross``        four-phase handshake crossing with a bundled
                                               payload
====================== ======================= ==============================================

All pieces but the two crossing pieces have one clock ``clk_i`` and the active-low
asynchronous reset ``rst_ni``; the integrator deasserts it synchronously to ``clk_i`` and
holds it low across at least one rising edge of ``clk_i``. Every control flop is reset, data
flops are not. Each ends with its assertions (``ifndef
SYNTHESIS``). "F" in a table marks an output driven straight by a flop.

Package ``cmn_pkg``
-------------------

* ``cmn_slv_req_t`` (``req``, ``we``, ``addr[15:0]``, ``wdata[31:0]``, ``id[3:0]``) and
  ``cmn_slv_rsp_t`` (``rvalid``, ``rdata[31:0]``, ``id[3:0]``, ``err``): the default register
  port structs. A block may pass its own with the same field names.
* ``cmn_serr_e`` slave error causes: 0 NONE, 1 ``RD_UNMAPPED``, 2 ``RD_HIST_RUNNING``,
  3 ``RD_HIST_RANGE``, 4 ``WR_UNMAPPED``, 5 ``WR_READ_ONLY``, 6 ``WR_STAGED_LOCKED``,
  7 ``WR_BAD_COMMAND``.
* ``cmn_commit_e``: 0 NONE, 1 PENDING, 2 LANDED, 3 REJECTED, 4 CANCELLED.
* ``cmn_hist_e``: 0 RECORDING, 1 POST (triggered, writing the entries after it), 2 FROZEN.

Register front end (``cmn_reg_front``)
--------------------------------------

The survey_probe slave protocol (:doc:`../protocols`): the request registered at every edge,
``gnt`` from a flop (low in reset and in the first cycle after it, then always high), one
request per cycle, posted writes acting in S1, one response per read in request order with
the request's ``id``, ``rvalid`` in the fourth cycle after the handshake, ``err`` with zero
``rdata`` on a bad read, every response field zero while ``rvalid`` is low. A reset drops
reads in flight, so ``rst_ni`` is asserted only while the slave's master is reset with it or
has no read outstanding to the slave.

::

   cycle     R          R+1 (S1)              R+2 (S2)          R+3 (S3)        R+4
   front     req flops  s1_* to the block;    value select      word select     rsp flops
             gnt flop   block returns values  (a or b)          (RAM or value)  rvalid
                        and causes (comb.)
   RAM path             block: ring read req  RAM input flops   macro data      
                        from s1_addr          -> macro edge     ram_rdata_i

The block decodes S1 itself and hands the results back in the same cycle: the read value in
two halves (``rd_value_a_i``, ``rd_value_b_i``, ``rd_sel_b_i``: S2 picks one, so a wide read
multiplexer is split over two stages), the read's error cause, whether the read is a RAM read
and which word of the RAM line it takes, and the write's error cause. A read with a cause is
answered ``err`` with zero data; a write with a cause is dropped by the block (it performs
no action) and both are logged here.

Slave error log: cause, address and 64-bit ``time_i`` of the first error since reset or
``clear_i``, and a 16-bit saturating count of every error. An error in the cycle of
``clear_i`` is counted after the clear (count 1, and it is the first).

Interrupts: ``NUM_IRQ`` pending bits and enables. ``irq_event_i`` sets pending bits in the
cycle of the event; bit ``IRQ_SLAVE_ERROR`` is also set by this unit's own logged errors. A
write decoded by the block as the enable register (``irq_enable_we_i``) loads the enables
from ``s1_wdata_o``; a write decoded as the pending register (``irq_pending_we_i``) clears the
bits written 1, and an event in the same cycle keeps its bit set. ``irq_o`` is a flop of
``|(pending & enable)`` after the cycle's update.

======================= ==== ====================== ==========================================
port                    dir  type                   meaning
======================= ==== ====================== ==========================================
``slv_req_i``           in   slv_req_t              register port request
``slv_gnt_o``           out  logic                  F grant
``slv_rsp_o``           out  slv_rsp_t              F response
``s1_read_o``           out  logic                  F a read is in S1
``s1_write_o``          out  logic                  F a write is in S1
``s1_addr_o``           out  [ADDR_W-1:0]           F its address
``s1_wdata_o``          out  [DATA_W-1:0]           F its write data
``rd_value_a_i``        in   [DATA_W-1:0]           S1 read value, half a
``rd_value_b_i``        in   [DATA_W-1:0]           S1 read value, half b
``rd_sel_b_i``          in   logic                  S1 the value is half b
``rd_cause_i``          in   cmn_serr_e             S1 read error cause (NONE: good)
``rd_ram_i``            in   logic                  S1 the read's data comes from the RAM
``rd_word_i``           in   [WORD_W-1:0]           S1 word of the RAM line
``ram_rdata_i``         in   [RAM_WORDS*DATA_W-1:0] S3 the RAM line (word k at bits 32k up)
``wr_cause_i``          in   cmn_serr_e             S1 write error cause (NONE: good)
``time_i``              in   [63:0]                 time of this cycle
``clear_i``             in   logic                  S1 CLEAR: empties the error log
``irq_event_i``         in   [NUM_IRQ-1:0]          interrupt events of this cycle
``irq_enable_we_i``     in   logic                  S1 write of the enables
``irq_pending_we_i``    in   logic                  S1 write-one-to-clear of the pending bits
``serr_event_o``        out  logic                  S1 this cycle logs an error
``serr_cause_o``        out  cmn_serr_e             F first cause
``serr_addr_o``         out  [ADDR_W-1:0]           F first address
``serr_time_o``         out  [63:0]                 F first time (S1 cycle)
``serr_count_o``        out  [15:0]                 F error count, saturating
``irq_enable_o``        out  [NUM_IRQ-1:0]          F enables (reset 0)
``irq_pending_o``       out  [NUM_IRQ-1:0]          F pending (reset 0)
``irq_o``               out  logic                  F enabled cause pending
======================= ==== ====================== ==========================================

Parameters: ``ADDR_W`` (up to 32), ``DATA_W`` (32), ``ID_W``, ``NUM_IRQ``,
``IRQ_SLAVE_ERROR``, ``RAM_WORDS`` (a power of two; ``WORD_W`` is its log2, at least 1),
``slv_req_t``, ``slv_rsp_t``; field widths are checked against the types at elaboration.

Register frame (``cmn_reg_pkg``)
--------------------------------

The fixed registers that have one offset and one meaning in every instrument's map, so the
decode below and each block's map share one definition. A block's own package
(``ddr3_reg_pkg``, ``axi4_reg_pkg``) adds its parameter words, sticky and counter
registers, first-violation record, configuration layout and history window.

======= ===================== ================================================================
offset  register              fields named in the package
======= ===================== ================================================================
0x000   REG_MAGIC             block's magic word
0x001   REG_VERSION           block's version
0x010   REG_COMMAND           ``COMMAND_CODE`` [3:0]: 1 COMMIT, 2 CANCEL, 3 CLEAR, 4 REARM,
                              5 SW_TRIGGER; other codes are ``WR_BAD_COMMAND``
0x011   REG_IRQ_ENABLE        enables of the causes of REG_IRQ_PENDING
0x012   REG_IRQ_PENDING       causes from bit 0: FAULT, HIST_FROZEN, COMMIT_LANDED,
                              COMMIT_REJECTED, SLAVE_ERROR; a block adds its own above
0x020   REG_STATUS            ``HIST_STATE`` [1:0], ``FAULT`` 8, ``FV_VALID`` 9,
                              ``TRIG_PLACED`` 10; a block adds its own bits above
0x021   REG_HIST_VALID        entries held
0x022   REG_HIST_WPTR         next position written
0x023   REG_HIST_TRIG         ``INDEX`` [15:0], ``PLACED`` 31
0x024   REG_TIMESTAMP         time, low word (latches the high word)
0x025   REG_TIMESTAMP_HI      latched high word
0x026   REG_TIME_LOAD_LO      load register, low word
0x027   REG_TIME_LOAD_HI      writing it loads the time base with both words
0x028   REG_COMMIT_STATUS     ``STATE`` [2:0], ``REASON`` from bit 8 (the block's width),
                              ``REJECT_ERR`` 16
0x029   REG_COMMIT_COUNT      landed commits
0x038   REG_SERR_INFO         ``CAUSE`` [2:0], ``COUNT`` [31:16]
0x039   REG_SERR_ADDR         first bad address
0x03A   REG_SERR_TIME         its time, low word (latches the high word)
0x03B   REG_SERR_TIME_HI      latched high word
0x040   REG_FAULT_COUNT0      counter of fault code k at 0x040 + k
0x100   REG_CFG_STAGED_BASE   staged configuration, 0x100 words (``REG_CFG_REGION_WORDS``)
0x200   REG_CFG_ACTIVE_BASE   active configuration, the same layout, read-only
======= ===================== ================================================================

The fixed registers are below 0x080 (``REG_FIXED_PAGE_W`` = 7).

Register decode (``cmn_reg_decode``)
------------------------------------

The S1 decode of a register map, combinational, between the front end's ``s1_*`` flops and
its ``rd_cause_i``/``wr_cause_i`` inputs. The address falls in one of four regions:

================ ============================================ ===============================
region           hit                                          mapped words
================ ============================================ ===============================
fixed            address below 0x080                          the block's ``fixed_known_i``
staged config    0x100 to 0x1FF                               the block's ``cfg_mapped_i``
active config    0x200 to 0x2FF                               the same offsets, read-only
history window   ``HIST_BASE`` to ``HIST_BASE`` +             every word; entry ``index``,
                 ``HIST_DEPTH * ENTRY_WORDS`` - 1             word ``word`` of the entry
================ ============================================ ===============================

The block decodes the fields of its own registers (``fixed_known_i``, ``fixed_wr_ok_i``,
``cfg_mapped_i`` from ``fixed_off_o`` and ``cfg_offset_o``) and reads its values itself;
the two configuration regions differ in the address bit of ``REG_CFG_ACTIVE_BASE``, and
``cfg_copy_active_o`` (that bit, a request flop) selects the copy, so one layout decode
serves both. Error causes, one per request:

* read: a mapped fixed or configuration word is good; in the history window a running
  history is ``RD_HIST_RUNNING`` before an index at or above the valid count is
  ``RD_HIST_RANGE``, else ``rd_hist_o`` (a RAM read); anything else is ``RD_UNMAPPED``.
* write: a fixed register that is not writable is ``WR_READ_ONLY``, a command code outside
  1 to 5 ``WR_BAD_COMMAND``; a staged word while a commit is pending ``WR_STAGED_LOCKED``,
  else ``wr_staged_o``; an active word or the window ``WR_READ_ONLY``; anything else
  ``WR_UNMAPPED``.

A good write of REG_COMMAND raises one of ``cmd_commit_o``, ``cmd_cancel_o``,
``cmd_clear_o``, ``cmd_rearm_o``, ``cmd_sw_trig_o`` in its S1 cycle; ``irq_enable_we_o``
and ``irq_pending_we_o`` are the address decodes of the two interrupt registers for the
front end. Parameters: ``ADDR_W``, ``HIST_DEPTH`` and ``ENTRY_WORDS`` (powers of two of
at least 2), ``HIST_BASE`` (aligned to the window; the window must fit the address space);
others stop elaboration. Each region's hit is one compare of the address bits above it. Assertions: a RAM read only while FROZEN and below the valid count, no staged
write while pending, no command from a write with an error cause.

Time registers (``cmn_time_regs``)
----------------------------------

The load register and the high-word latches of :doc:`../timebase` for the three 64-bit
values of the frame: the time base (REG_TIMESTAMP), the first-violation time (at the
block's ``FV_TIME_OFF``, its high word at the next offset) and the slave error log's time
(REG_SERR_TIME). A read of a low word in S1 copies the value's high word of that same cycle
into its latch, so a low then high read pair returns one 64-bit value; each latch is reset
to 0 and written only by its low word's read. A write of REG_TIME_LOAD_LO holds the low
word; a write of REG_TIME_LOAD_HI raises ``time_load_o`` in its S1 cycle with
``time_load_value_o`` = {written word, held low word}, and the time base takes the value at
the end of that cycle. All outputs but ``time_load_o`` and ``time_load_value_o`` are flops.

======================= ==== ============= ==================================================
port                    dir  type          meaning
======================= ==== ============= ==================================================
``s1_read_i``           in   logic         S1 a read (front end)
``s1_write_i``          in   logic         S1 a write
``low_page_i``          in   logic         S1 the address is in the fixed page
``fixed_off_i``         in   [6:0]         S1 its offset
``s1_wdata_i``          in   [31:0]        S1 write data
``time_hi_i``           in   [31:0]        high word of the time base
``fv_time_hi_i``        in   [31:0]        high word of the first-violation time
``serr_time_hi_i``      in   [31:0]        high word of the error log's time
``ts_hi_o``             out  [31:0]        F latched high words, read by the block at
``fv_hi_o``             out  [31:0]        F the high-word offsets
``serr_hi_o``           out  [31:0]        F
``load_lo_o``           out  [31:0]        F load register, low word (read back)
``time_load_o``         out  logic         S1 load the time base
``time_load_value_o``   out  [63:0]        S1 the value loaded
======================= ==== ============= ==================================================

Status bank (``cmn_status_bank``)
---------------------------------

``NUM_CODES`` fault codes. ``fault_i`` is the E-stage fault vector of the cycle. Two enable
inputs, because a block's faults may be decided under an older copy of its configuration
than the one active when they reach the bank:

* ``evt_en_i``, the event gate: the enables the faults of ``fault_i`` were decided under. A
  code disabled there is ignored everywhere (no sticky bit, count, record or ``any_o``). A
  block that gates or registers its faults before the bank gives the copy registered with
  them, never a later one: a COMMIT landing in between must not drop a fault that was
  enabled when it was decided (a second gate with a later copy would), nor keep one that
  was not.
* ``pin_en_i``, the pin mask: the enables that select which sticky bits drive
  ``fault_pin_o``: the block's active configuration, so that a COMMIT moves the pin at once,
  or a copy registered in step with the faults where the block's specification says so.

Per code: a sticky bit (set by its fault, cleared by a one in ``sticky_clr_i`` or by
``clear_i``; a fault in the clear's cycle keeps it set) and a 16-bit saturating counter
(``clear_i`` restarts it at the fault of that cycle, 0 or 1). The first-violation record (``rec_i``, type parameter ``rec_t``, with
``time_i``) is captured at the first cycle with an enabled fault since reset or
``clear_i``, and held until the next ``clear_i``; in a clear cycle with a fault the cycle's
record is captured. ``fault_pin_o`` is a flop, high while a sticky bit whose code is set in
``pin_en_i`` is set (after this cycle's update); with ``pin_en_i`` the active copy, a COMMIT
landing at the end of cycle X that disables every set sticky code makes it low from X+2.

=================== ==== ============================== ======================================
port                dir  type                           meaning
=================== ==== ============================== ======================================
``fault_i``         in   [NUM_CODES-1:0]                E faults of this cycle
``evt_en_i``        in   [NUM_CODES-1:0]                enables the faults were decided under
``pin_en_i``        in   [NUM_CODES-1:0]                enables of the pin
``rec_i``           in   rec_t                          E record of this cycle's first fault
``time_i``          in   [63:0]                         time stamped into the record
``clear_i``         in   logic                          CLEAR
``sticky_clr_i``    in   [NUM_CODES-1:0]                write-one-to-clear of sticky bits
``fault_o``         out  [NUM_CODES-1:0]                E enabled faults (``fault_i & evt_en_i``)
``any_o``           out  logic                          E an enabled fault this cycle
``sticky_o``        out  [NUM_CODES-1:0]                F sticky bits
``count_o``         out  [NUM_CODES-1:0][15:0]          F counters
``first_valid_o``   out  logic                          F the record holds a violation
``first_rec_o``     out  rec_t                          F the record (0 while empty)
``first_time_o``    out  [63:0]                         F its time (0 while empty)
``fault_pin_o``     out  logic                          F a sticky bit enabled in ``pin_en_i``
=================== ==== ============================== ======================================

Configuration shadow (``cmn_cfg_shadow``)
-----------------------------------------

Holds the block's one configuration struct (type parameter ``cfg_t``, reset value
``CFG_RESET``) twice, staged and active, and follows :doc:`../shadow` with one difference:
the block decides when a commit may land (``land_en_i``, survey_probe's ``idle_next``;
blocks whose checks use one set per cycle tie it high and a valid commit lands in its
command cycle). The block validates the staged copy itself and hands in ``staged_valid_i``
and ``staged_reason_i`` (its lowest failing reason code, 0 when valid), computed from
``staged_o``.

* COMMIT without a pending commit: invalid, REJECTED with the reason, sticky reject error,
  ``rejected_o``; valid, it lands at the end of the first cycle with ``land_en_i`` (its
  command cycle included), else PENDING. A landing copies the whole staged copy into the
  active copy at one edge, counts in the 16-bit saturating landed-commit counter and raises
  ``landed_o``. A COMMIT while pending changes nothing.
* CANCEL with a pending commit: CANCELLED, no landing in its cycle.
* Staged writes are dropped while pending and in a COMMIT cycle (the copy that lands is the
  copy validated). The block logs them as ``WR_STAGED_LOCKED`` using ``pending_o``.
* CLEAR clears the reject error and the landed-commit counter (a landing in its cycle counts
  1), not the state or the reason. The reason is nonzero exactly while the state is REJECTED.

Ports: ``stg_we_i``, ``stg_cfg_i`` (the whole staged copy with the written field merged),
``commit_i``, ``cancel_i``, ``clear_i``, ``land_en_i``, ``staged_valid_i``,
``staged_reason_i[REASON_W-1:0]``; outputs (all F but the two events) ``staged_o``,
``active_o``, ``state_o``, ``reason_o``, ``reject_err_o``, ``pending_o``,
``land_count_o[15:0]``, ``landed_o`` and ``rejected_o`` (events of this cycle).

History ring (``cmn_hist_ring``) and its RAM (``cmn_hist_ram``)
---------------------------------------------------------------

The last ``DEPTH`` entries (``WIDTH`` bits each) of the cycles the block marks with
``wr_i``, one entry per such cycle, written with no loss: the ring registers ``wr_i`` and
``entry_i`` into the RAM's input flops at the end of the cycle, and the RAM writes them at
the next edge.

::

          trig_i (and RECORDING)            freeze_count_i more entries written
   RECORDING ─────────────────────► POST ───────────────────────────────► FROZEN
       ▲      (freeze_count_i = 0: straight to FROZEN)                       │
       └───────────────────────────────── rearm_i ───────────────────────────┘

* RECORDING (reset state): every marked cycle writes an entry; the ring keeps the newest
  ``DEPTH``.
* ``trig_i`` while RECORDING is the trigger (the block drives it with the first enabled
  violation, the external trigger and the software trigger). The trigger cycle's own entry
  (if it writes one) is kept; ``freeze_count_i`` (0 to ``DEPTH - 1``, the block validates
  it; the value of the trigger cycle counts) more entries are written after it, then the
  ring is FROZEN: no more writes. With ``freeze_count_i = 0`` it is FROZEN at the end of the
  trigger cycle. ``trig_i`` in POST or FROZEN changes nothing.
* ``rearm_i`` (any state) empties the ring (valid count 0, write position 0) and returns to
  RECORDING at the end of its cycle; a marked cycle in the same cycle is not written.
  ``frozen_o`` marks the cycle of entry into FROZEN.
* Read: ``rd_req_i`` with ``rd_index_i`` (0 = oldest valid entry) loads the RAM's input
  flops at the end of the cycle; the RAM is read at the next edge, and ``rd_data_o`` holds
  the entry from the cycle after that until the next read (two cycles after the request:
  the front end's S3). The block requests only in FROZEN and for an index below the valid
  count; capture and readout never share the RAM port in one cycle, by construction.
* Status: ``state_o``, ``valid_o`` (entries held, up to ``DEPTH``), ``wptr_o`` (next
  position written), ``trig_placed_o`` (a trigger since the last re-arm) and
  ``trig_index_o``: the index (0 = oldest) of the first entry written in or after the
  trigger cycle, equal to ``valid_o`` when none was (also when no trigger was placed since
  the re-arm or reset).

``cmn_hist_ram`` is one synchronous port (``en_i``, ``we_i``, ``addr_i``, ``wdata_i``,
``rdata_o``) with a one-cycle read latency; read data holds until the next read. It maps a
parameter set as follows and stops elaboration for any other:

======================================= ==================================================
parameters                              built from
======================================= ==================================================
``WIDTH * DEPTH <= 4096``               flops (a behavioural array)
``WIDTH <= 128``, ``DEPTH % 256 == 0``  ``fakeram_256x128`` banks (256 x 128), only the
                                        addressed bank enabled
``WIDTH <= 256``, ``DEPTH % 64 == 0``   ``fakeram7_64x256`` banks (64 x 256)
======================================= ==================================================

The macros are one port (``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``,
``rd_out``), no write mask; unused data bits are written 0. Their read data is defined only
in the cycle after a read, so the wrapper holds the last read word. The macros' simulation
models are the project's own (``common/tests/models/``), never in a synthesis file list.
``DEPTH`` is a power of two of at least 2.

Synchronizer (``cmn_sync``)
---------------------------

Two flops in series on the destination clock, both reset to ``RESET_VALUE`` by
``rst_ni``: ``q_o`` in cycle c is ``d_i`` just before the edge that began cycle c-1. It is
the only module whose first flop samples a signal from another clock domain; every such
signal in the project goes through it, one bit per instance (never a multi-bit value, whose
bits could resolve in different cycles). With ``d_i`` tied to 1 and ``rst_ni`` driven by an
asynchronous reset it is a reset synchronizer: ``q_o`` falls at once with the reset and rises
at the second edge after its release.

================= ==== ======= =================================================================
port / parameter  dir  type    meaning
================= ==== ======= =================================================================
``RESET_VALUE``        bit     value of both flops in reset (0)
``clk_i``         in   logic   destination clock
``rst_ni``        in   logic   destination reset, active low, asynchronous
``d_i``           in   logic   signal from another domain (or constant 1)
``q_o``           out  logic   F synchronized signal
================= ==== ======= =================================================================

Handshake crossing (``cmn_hs_cross``)
-------------------------------------

A four-phase request/acknowledge crossing with a bundled payload of ``DATA_W`` bits (at least
1), one transfer per handshake, for events that must cross without loss or duplication. The
source holds the payload in flops from the launch edge until the destination has dropped its
acknowledge; the destination reads it only in the cycle of the synchronized request, through
an AND with that cycle's ``dst_valid_o``, so no destination flop ever samples a changing
payload. ``req`` and ``ack`` each cross through a ``cmn_sync``.

::

   source (src_clk_i)                               destination (dst_clk_i)
   src_valid_i ─► launch ─► req_q ──────────► cmn_sync (reset 1) ─► req_s ─┐
                  │         data_q ═══════════════════════════════════════╪══► AND ─► dst_data_o
   src_ready_o ◄─ req_q=0 & ack_s=0                                       ├─► dst_valid_o =
                  ack_s ◄─ cmn_sync (reset 1) ◄──────── ack_q ◄── req_s ──┘   req_s & !ack_q & !dst_clr_i

* Source: ``src_ready_o`` = request flop low and synchronized acknowledge low (both flops).
  A cycle with ``src_valid_i`` and ``src_ready_o`` loads ``src_data_i`` into the payload flops
  and raises the request at its ending edge. The request falls at the end of the first cycle
  in which it is high and the synchronized acknowledge is high; the source is ready again when
  the synchronized acknowledge is low.
* Destination: ``dst_valid_o`` is high for one cycle per request, the cycle in which the
  synchronized request is high and the acknowledge flop low; the acknowledge flop takes the
  synchronized request at every edge. ``dst_data_o`` is the payload in that cycle and zero in
  every other.
* Reset: source request 0, its acknowledge synchronizer 1; destination request synchronizer
  1, acknowledge 1. Either side may be reset alone: its first act is to wait for the other
  side to finish (source: acknowledge seen low; destination: request seen low), so a request
  raised before a reset is never taken after it and no handshake hangs.
* ``src_clr_i`` (synchronous, source domain) drops the request and holds ``src_ready_o``
  low, so nothing is launched in a clear cycle; ``dst_clr_i`` (synchronous,
  destination domain) holds the acknowledge high and ``dst_valid_o`` low. They let a block
  clear one side of the protocol from a synchronized reset of the other domain without an
  asynchronous reset of its own domain's flops. A clear is safe only when the other side has
  been reset at or before the clear's first cycle (its reset values then ignore the cut
  request); a clear while the other side runs can cut a request it has half seen and is not
  a supported use.
* Latency: the destination's valid cycle begins at the second destination edge after the
  launch edge; the source is ready again about two destination and two source edges after
  the valid cycle.

================= ==== ============== ==========================================================
port              dir  type           meaning
================= ==== ============== ==========================================================
``src_clk_i``     in   logic          source clock
``src_rst_ni``    in   logic          source reset, active low, asynchronous
``src_clr_i``     in   logic          source synchronous clear
``src_valid_i``   in   logic          a transfer is offered this cycle
``src_ready_o``   out  logic          the crossing takes a transfer this cycle (from flops and
                                      ``src_clr_i``)
``src_data_i``    in   [DATA_W-1:0]   payload, taken at the launch
``dst_clk_i``     in   logic          destination clock
``dst_rst_ni``    in   logic          destination reset, active low, asynchronous
``dst_clr_i``     in   logic          destination synchronous clear
``dst_valid_o``   out  logic          one cycle per transfer (from flops and ``dst_clr_i``)
``dst_data_o``    out  [DATA_W-1:0]   payload in the valid cycle, else zero
================= ==== ============== ==========================================================

Timing constraints: each crossing path (request and acknowledge into the synchronizers'
first flops; payload flops through the AND into the destination logic) is bounded by
``set_max_delay`` of one destination period in the block's constraints. Assertions, one
clocking per side: the payload is stable while the request is up, no launch without ready,
one valid per request, the request rises only at a launch.
