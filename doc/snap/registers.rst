Registers, configuration, status and errors
===========================================

Word addresses on the register port (``cmn_reg_front``, :doc:`../common/index`): 16-bit
word address, 32-bit data, 4-bit id, read latency 4, the survey_probe conventions.
Reserved bits read 0 and are ignored on write. Access: RO, RW, W1C, WO (reads return 0
without error). Any other address is unmapped: a read returns ``err`` (``RD_UNMAPPED``),
a write is dropped (``WR_UNMAPPED``). A register's value is taken in the read's S1 cycle.
Field positions are named in ``snap_reg_pkg`` (``<REGISTER>_<FIELD>_LSB`` and ``_W``),
those of the frame in ``cmn_reg_pkg``.

Identification, parameters, commands
------------------------------------

======= ===================== ==== =========================================================
addr    name                  acc  content
======= ===================== ==== =========================================================
0x000   REG_MAGIC             RO   0x534E_4150
0x001   REG_VERSION           RO   0x0001_0000
0x002   REG_PARAM             RO   [5:0] SEGMENTS, [13:8] CHAIN_W, [23:16] CAP_LAT
0x003   REG_PARAM_WORDS       RO   SNAP_WORDS
0x004   REG_PARAM_MEM_BASE    RO   first word address of the memory window
0x005   REG_PARAM_CODES       RO   [7:0] fault codes (4), [15:8] counter width (16),
                                   [23:16] reason codes (4, NONE included)
0x010   REG_COMMAND           WO   [3:0] 1 COMMIT, 2 CANCEL, 3 CLEAR, 4 REARM,
                                   5 SW_TRIGGER; codes 0 and 6-15 are dropped and logged
                                   (``WR_BAD_COMMAND``)
0x011   REG_IRQ_ENABLE        RW   [6:0] enables (reset 0)
0x012   REG_IRQ_PENDING       W1C  [6:0] pending causes
0x013   REG_CHAIN_TEST        WO   any write starts a chain-length test (or queues it,
                                   :doc:`chain`); a second write while one is queued or
                                   running changes nothing
0x060+i REG_SEG_TABLE         RO   expected segment i (i below SEGMENTS): [7:0]
                                   ``SEG_ID_TAB[i]``, [17:8] ``SEG_W_TAB[i]``; 0x060+i for i
                                   at or above SEGMENTS is unmapped
======= ===================== ==== =========================================================

A command acts in its S1 cycle. CLEAR clears the sticky bits, fault counters,
first-violation record, landed-commit counter, reject error and slave error log; not the
memory, the results registers, the interrupt pending bits or the configuration. REARM
empties the snapshot memory (applied in the first idle cycle, at once when idle; a
trigger in that cycle is missed) and restarts the periodic timer. SW_TRIGGER is a trigger source and pulses
``trig_o``.

Status
------

======= ===================== ==== =========================================================
addr    name                  acc  content
======= ===================== ==== =========================================================
0x020   REG_STATUS            RO   [1:0] memory state in the frame's encoding: 0 a dump
                                   is writing (window reads ``err``), 2 readable;
                                   [8] ``fault_o``, [9] first-violation record valid,
                                   [10] a snapshot is held; [16] capture or dump running,
                                   [17] select pass running, [18] chain test running,
                                   [19] full (stop mode), [20] wrapped, [21] REARM queued,
                                   [22] chain test queued
0x021   REG_HIST_VALID        RO   ``valid``: lines written, the read range
0x022   REG_HIST_WPTR         RO   ``next``: start line of the next slot (before a wrap)
0x023   REG_HIST_TRIG         RO   [15:0] ``last``: start line of the newest snapshot,
                                   [31] a snapshot is held
0x024   REG_TIMESTAMP         RO   time, low word; the read latches the high word
0x025   REG_TIMESTAMP_HI      RO   latched high word
0x026   REG_TIME_LOAD_LO      RW   low word of the next time-base load
0x027   REG_TIME_LOAD_HI      WO   loads {written word, REG_TIME_LOAD_LO}
0x028   REG_COMMIT_STATUS     RO   [2:0] 0 NONE, 1 PENDING, 2 LANDED, 3 REJECTED,
                                   4 CANCELLED; [10:8] reason; [16] reject error (sticky)
0x029   REG_COMMIT_COUNT      RO   [15:0] landed commits (saturating)
0x030   REG_FAULT_STICKY      W1C  [3:0] sticky bit per fault code
0x031   REG_FV_INFO           RO   first violation: [1:0] code, [12:8] segment, [31] valid
0x032   REG_FV_POS            RO   [15:0] position (below)
0x033   REG_FV_SEEN           RO   [31:0] word seen (below)
0x034   REG_FV_TIME           RO   its time, low word; the read latches the high word
0x035   REG_FV_TIME_HI        RO   latched high word
0x038   REG_SERR_INFO         RO   [2:0] cause of the first logged error, [31:16] count
0x039   REG_SERR_ADDR         RO   [15:0] its address
0x03A   REG_SERR_TIME         RO   its time, low word; latches the high word
0x03B   REG_SERR_TIME_HI      RO   latched high word
0x040+k REG_FAULT_COUNTk      RO   [15:0] counter of fault code k, k = 0..3
0x048   REG_SNAP_HELD         RO   [15:0] ``held``, [31:16] sequence number of the next
                                   snapshot
0x049   REG_SNAP_GEOM         RO   [11:0] ``P`` payload words, [23:16] ``Z`` lines per slot
                                   (active selection)
0x04A   REG_DUMP_BEATS        RO   [15:0] ``B`` of the active selection and lanes
0x04B   REG_DUMP_CYCLES       RO   [15:0] the last completed dump's cycles from its first
                                   DUMP token to its last beat (``B + SEGMENTS + 2`` on a
                                   correct chain; 0 before the first; saturating)
0x04C   REG_CHAIN_LEN         RO   last ended chain-length test (from the cycle after its
                                   end cycle): [6:0] length found ``F``,
                                   [8] returned, [9] pattern good, [31] a test has ended
0x04D   REG_SEL_READBACK      RO   select bits read back by the last select pass (bit i
                                   the old bit of segment i)
======= ===================== ==== =========================================================

Writes: RO registers and the active region are ``WR_READ_ONLY``, as are writes to the
memory window.

Fault codes, the first-violation record and ``trig_o``
------------------------------------------------------

Four codes, each with its enable in ``fault_en``, a sticky bit and a 16-bit saturating
counter (``cmn_status_bank``). Each fault is handed to the status bank in the cycle after
the cycle that decides it; the record's time is the time base of that cycle. A fault is
gated, counted and recorded (sticky bit, counter, record, ``trig_o``, interrupt cause
FAULT) under the ``fault_en`` of the copy active in the cycle that decides it, registered
with the fault, so a COMMIT landing at the end of that cycle does not change whether it is
kept; ``fault_o`` masks the sticky bits with the active copy. In a cycle with several
enabled faults, the record takes the lowest code.

===== ================ ======================================= ===========================
code  name             raised                                  record: segment, pos, seen
===== ================ ======================================= ===========================
0     CHAIN_BROKEN     a header word differs from its expected expected segment, payload
                       value (decided in the cycle after its   word offset, the word seen
                       last beat), or a dump abandoned         (abandoned: words received,
                                                               seen 0)
1     CHAIN_LENGTH     a test ends not returned, with a bad    0, ``F``, [0] returned
                       pattern or with ``F`` other than        [1] pattern good (select
                       SEGMENTS (decided in its end cycle);    watchdog: 0, 0, 0)
                       a select pass ends at its watchdog
2     TRIG_MISSED      a trigger while not idle                0, 0, [2:0] the sources of
                                                               the cycle that count
                                                               (``trig_i`` only with
                                                               ``trig_in_en``, the timer
                                                               only with ``periodic_en``;
                                                               bit 0 TRIG_IN, 1 SOFTWARE,
                                                               2 PERIODIC)
3     TRIG_FULL        a trigger refused, memory full in       0, 0, as for TRIG_MISSED
                       stop mode
===== ================ ======================================= ===========================

``trig_o`` is a flop: high in the cycle after each cycle with an enabled fault handed to
the status bank, and in the cycle after a SW_TRIGGER's S1 cycle. ``fault_o`` is the status
bank's pin.

Interrupts
----------

Pending bits (W1C) and enables, ``irq_o`` a flop of their AND (``cmn_reg_front``):

=== ================= =============================================================
bit cause             set in the cycle of
=== ================= =============================================================
0   FAULT             an enabled fault handed to the status bank
1   SNAP_DONE         a snapshot's done cycle (header line written)
2   COMMIT_LANDED     a landing
3   COMMIT_REJECTED   a rejected COMMIT
4   SLAVE_ERROR       a logged slave error
5   TEST_DONE         a chain-length test's end cycle
6   MEM_FULL          the done cycle that makes the memory full in stop mode
=== ================= =============================================================

Configuration
-------------

Staged copy at 0x100 (RW), active copy at 0x200 (RO), same layout. Staged fields are
stored as written (the mask's bits at and above ``SEGMENTS`` are dropped); nothing is
checked until COMMIT.

===== ================ ========================================================= ==============
off   name             fields                                                    reset
===== ================ ========================================================= ==============
0x00  CFG_FAULT_EN     [3:0] ``fault_en``                                        0xF
0x01  CFG_CTRL         [0] ``trig_in_en``, [1] ``periodic_en``,                  1, 0, 0,
                       [2] ``stop_when_full`` (0 ring, 1 stop),                  CHAIN_W
                       [13:8] ``chain_w``: lanes used in a dump
0x02  CFG_SELECT       [SEGMENTS-1:0] select mask                                all ones
0x03  CFG_PERIOD       [31:0] timer period in cycles                             0x0001_0000
===== ================ ========================================================= ==============

Other offsets of a region are unmapped. ``chain_w`` below ``CHAIN_W`` uses lanes 0 to
``chain_w - 1`` of the chain: a dump then takes ``CHAIN_W / chain_w`` times the beats;
select passes and tests use the wires as in :doc:`chain` whatever its value.

COMMIT validation
-----------------

The staged copy is checked in the COMMIT's S1 cycle; the lowest failing reason is
reported, the active copy is unchanged and the staged copy stays as written:

====== ================ ======================================================================
reason name             staged copy
====== ================ ======================================================================
0      NONE             valid
1      SELECT_EMPTY     the mask selects no segment
2      CHAIN_W_BAD      ``chain_w`` is 0, not a power of two, or above ``CHAIN_W``: a lane
                        count the chain and the segment widths cannot use
3      PERIOD_ZERO      ``periodic_en`` with ``period`` 0
4      (reserved)       never reported: a snapshot too big for the memory cannot be staged,
                        because elaboration stops any build in which a snapshot of all
                        segments does not fit (:doc:`index`), so the slot of every mask fits
====== ================ ======================================================================

A valid COMMIT lands in its S1 cycle when the controller is idle, else it is PENDING and
lands in the first idle cycle, which it takes from any trigger (:doc:`ctrl`); while
pending, staged writes are dropped and logged (``WR_STAGED_LOCKED``) and CANCEL drops it.

Memory window
-------------

Line ``r``, word ``k`` is at ``MEM_BASE + 4 * r + k`` with ``MEM_BASE`` the larger of
0x1000 and ``SNAP_WORDS`` (0x1000 at the defaults: 0x1000-0x13FF). A window read returns
``err`` while a dump is writing (``RD_HIST_RUNNING``: from the cycle after an accept to the
done cycle; checked first), else when ``r`` is not below ``valid`` (``RD_HIST_RANGE``).
Reads during a select pass or a test are served.

Error cases
-----------

===================== =====================================================================
case                  response
===================== =====================================================================
trigger while busy    during a capture, dump, select pass or test, or in an idle cycle
                      taken by a landing, REARM or test start: missed (TRIG_MISSED),
                      nothing captured, the running pass unchanged
broken chain          a header not as expected at its place: CHAIN_BROKEN with segment and
                      word offset, the snapshot's BAD bit; the dump completes
memory full           in stop mode: the trigger is refused (TRIG_FULL)
read during a dump    ``err`` (``RD_HIST_RUNNING``)
read beyond valid     ``err`` (``RD_HIST_RANGE``)
unmapped read         ``err`` (``RD_UNMAPPED``)
bad write             unmapped, read-only, while a commit is pending, or a bad command
                      code: dropped and logged; SLAVE_ERROR
bad COMMIT            a mask selecting nothing, a bad ``chain_w`` or a zero period:
                      rejected with its reason; the active copy is kept
reset in operation    every control flop to reset: segments selected, a dump in progress
                      lost, the memory empty (its contents undefined)
===================== =====================================================================
