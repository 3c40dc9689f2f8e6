Registers, configuration and commit
===================================

The map is built on the common register frame (:doc:`../common/index`: ``cmn_reg_pkg``) and
the common front end: word addresses, 32-bit data, read latency 4, ``err`` with zero data on
a bad read, bad writes dropped and logged in the slave error log. Package ``xtrig_reg_pkg``
names every offset and field below. "RO" read-only (a write is WR_READ_ONLY), "W1C" write one
to clear, "WO" write-only (reads 0).

Fixed page
----------

======= ================== ==== ==============================================================
offset  register           acc  fields
======= ================== ==== ==============================================================
0x000   MAGIC              RO   0x5854_5247 ("XTRG")
0x001   VERSION            RO   0x0001_0000
0x002   PARAM              RO   [4:0] PORTS, [11:8] CHANNELS, [18:16] EXT_IN, [26:24] EXT_OUT
0x003   PARAM_ASYNC        RO   [15:0] PORT_ASYNC
0x004   PARAM_LOG          RO   [15:0] LOG_DEPTH, [23:16] ENTRY_WORDS (8), [27:24] number of
                                fault codes (4)
0x005   PARAM_LOG_BASE     RO   LOG_BASE (0x1000)
0x010   COMMAND            WO   [3:0] code: 1 COMMIT, 2 CANCEL, 3 CLEAR, 4 REARM, 5 SW_TRIGGER;
                                other codes WR_BAD_COMMAND
0x011   IRQ_ENABLE         RW   [5:0] enables (reset 0)
0x012   IRQ_PENDING        W1C  [5:0] 0 FAULT, 1 HIST_FROZEN, 2 COMMIT_LANDED,
                                3 COMMIT_REJECTED, 4 SLAVE_ERROR, 5 FIRST_EVENT
0x013   SW_PULSE           WO   [7:0] channels to pulse in the next cycle (bits at or above
                                CHANNELS ignored); reads 0
0x020   STATUS             RO   [1:0] LOG_STATE (0 RECORDING, 1 POST, 2 FROZEN), 8 FAULT
                                (``fault_o``), 9 FV_VALID, 10 TRIG_PLACED (the log holds entry
                                0), 11 LOG_LOST (an event cycle was not logged since REARM),
                                [31:16] PORT_UP (bit 16+k: port k's ``port_up``; 1 for a
                                same-clock port out of reset; 0 above PORTS)
0x021   HIST_VALID         RO   entries held
0x022   HIST_WPTR          RO   next entry written (equal to HIST_VALID: the log is linear)
0x023   HIST_TRIG          RO   [15:0] INDEX (0), 31 PLACED (the log holds entry 0)
0x024   TIMESTAMP          RO   time, low word (latches the high word)
0x025   TIMESTAMP_HI       RO   latched high word
0x026   TIME_LOAD_LO       RW   load register, low word
0x027   TIME_LOAD_HI       WO   loads the time base with {written, TIME_LOAD_LO}
0x028   COMMIT_STATUS      RO   [2:0] STATE (common encoding), [11:8] REASON, 16 REJECT_ERR
0x029   COMMIT_COUNT       RO   [15:0] landed commits
0x02A   FAULT_STICKY       W1C  [3:0] sticky bits of the four codes
0x02B   FV_INFO            RO   [3:0] enabled faults of the first-violation cycle, 31 valid
0x02C   FV_TIME            RO   its time, low word (latches the high word)
0x02D   FV_TIME_HI         RO   latched high word
0x02E   ONESHOT_SPENT      RO   [15:0] ports, [19:16] external outputs: ``spent``
0x02F   FIRST_VALID        RO   [15:0] bit k: port k has a first-event time
0x030   FIRST_TIME_HI      RO   high word latched by the last FIRST_TIME_LO read
0x038   SERR_INFO to       RO   slave error log (common frame): SERR_INFO, SERR_ADDR,
        SERR_TIME_HI            SERR_TIME, SERR_TIME_HI at 0x038 to 0x03B
0x03C   OUT_COUNT_EXT[e]   RO   external output e at 0x03C + e: [15:0] OUT_FIRED,
                                [31:16] OUT_MERGED
0x040   FAULT_COUNT[c]     RO   counter of code c at 0x040 + c (c = 0 to 3)
0x044   IN_MERGED[k]       RO   port k at 0x044 + k/2, bits [15:0] for even k, [31:16] odd
0x050   FIRST_TIME_LO[k]   RO   port k at 0x050 + k: first-event time, low word; the read
                                latches its high word into FIRST_TIME_HI
0x060   IN_COUNT[k]        RO   port k at 0x060 + k: [15:0] IN_TRIG, [31:16] IN_FAULT
0x070   OUT_COUNT[j]       RO   port j at 0x070 + j: [15:0] OUT_FIRED, [31:16] OUT_MERGED
======= ================== ==== ==============================================================

Per-port and per-output words exist only for ports below PORTS and external outputs below
EXT_OUT (IN_MERGED words below 0x044 + ceil(PORTS/2)); any other offset of the page is
unmapped (RD_UNMAPPED, WR_UNMAPPED). A 64-bit value is read low word first: the low word's
read latches the high word of that same cycle.

Commands (S1 cycle t): COMMIT (below); CANCEL has nothing to cancel (a valid commit lands in
its own cycle) and is accepted with no effect; CLEAR clears the sticky bits, every counter,
the first-violation record, the first-event times, the slave error log, the reject error and
the landed-commit count (each restarts with cycle t's increment); REARM empties the log,
clears LOG_LOST and every ``spent`` (cycle t's event becomes entry 0); SW_TRIGGER pulses
every channel in cycle t+1.

Log window
----------

Entry r word w at 0x1000 + 8 r + w (r below LOG_DEPTH); layout in :doc:`log`. Read only
while FROZEN (else RD_HIST_RUNNING) and r below HIST_VALID (else RD_HIST_RANGE); writes
WR_READ_ONLY.

Configuration regions
---------------------

Staged copy at 0x100 + offset (read-write), active copy at 0x200 + offset (read-only), one
layout. Reserved bits are ignored on write and read 0. Only the listed offsets are mapped.

======= ================== ===================================================================
offset  word (exists)      fields (reset value)
======= ================== ===================================================================
0x00    CTRL               [3:0] FAULT_EN (0xF), [15:8] GATE: bit 8+c set blocks channel c
                           (0), [23:16] LOG_FREEZE (LOG_DEPTH - 1)
0x01    EXT_FILTER         [7:0] F, stable cycles minus 1 of every external input (0)
0x10+k  IN_MAP[k] (k <     [7:0] IN_TRIG: channels of kind TRIG of port k (0), [15:8] IN_FAULT
        PORTS)             (0)
0x20+e  EXT_CFG[e] (e <    [7:0] EXT_MAP (0), 16 EXT_RISE (1), 17 EXT_FALL (0)
        EXT_IN)
0x30+j  OUT_CFG[j] (j <    [8:0] DELAY in ``clk_i`` cycles (0), 12 ONESHOT (0), [23:16]
        PORTS)             OUT_MAP: channels driving the output (0)
0x40+e  OUT_CFG[16+e] (e   the same fields for external output e
        < EXT_OUT)
======= ================== ===================================================================

At reset nothing is routed: the matrix delivers, logs and counts events but drives no output
until software maps one.

COMMIT validation
-----------------

COMMIT validates the staged copy in its S1 cycle. Valid: the whole staged copy becomes the
active copy at the edge ending that cycle (LANDED, COMMIT_LANDED interrupt, landed-commit
count). Invalid: REJECTED with the lowest failing reason, REJECT_ERR, COMMIT_REJECTED
interrupt; the active copy is unchanged and the staged copy stays as written.

====== ================== =====================================================================
reason name               rule broken
====== ================== =====================================================================
1      DELAY_RANGE        an existing output's DELAY is above 255
2      CHANNEL_RANGE      a bit for a channel at or above CHANNELS is set in GATE, in an
                          existing IN_TRIG, IN_FAULT, EXT_MAP or OUT_MAP
3      LOG_FREEZE_RANGE   LOG_FREEZE is at or above LOG_DEPTH
====== ================== =====================================================================

A channel routed nowhere, an output driven by no channel and a gated channel are legal.
