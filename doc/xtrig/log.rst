Event log, first-event times and status
=======================================

Event log
---------

One entry per map-stage cycle with any event (any ``trig_ev``, ``fault_ev``, ``ext_ev`` or
``sw`` bit set, routed or not), LOG_DEPTH entries in flops. The log is linear: entry 0 is the
first event cycle since reset or REARM, and it never wraps.

::

            event cycle                    LOG_FREEZE more entries written
   RECORDING ──────────► POST ───────────────────────────────────────────► FROZEN
   (empty)   (LOG_FREEZE = 0: straight to FROZEN)                              │
       ▲                                                                      │
       └──────────────────────────────── REARM ◄──────────────────────────────┘

In cycle n, ``st`` = RECORDING and ``cnt`` = 0 if REARM is in cycle n, else the state and
the valid count. An event cycle with ``st`` not FROZEN writes entry ``cnt`` at the end of n
and the valid count becomes ``cnt + 1``; if ``cnt >= LOG_FREEZE`` the log becomes FROZEN,
else POST. An event cycle with ``st`` FROZEN writes nothing and raises fault LOG_FULL; STATUS
``LOG_LOST`` is then set until the next REARM. So the log holds the first event cycle and the
LOG_FREEZE event cycles after it (at most LOG_DEPTH: LOG_FREEZE above LOG_DEPTH - 1 is
rejected at COMMIT). REARM with an event in its cycle: that event is entry 0 of the new log.
Reads of the window are answered only while FROZEN; entries at or above the valid count are
``err``.

Entry layout: ENTRY_WORDS = 8 words of 32 bits at ``LOG_BASE + 8 * r + w`` (r = 0 oldest).
Bits not listed read 0.

========= =============== ==========================================================
word      bits            field
========= =============== ==========================================================
0         31:0            TIME_LO: time base value in the map-stage cycle, low word
1         31:0            TIME_HI: high word
2         15:0            TRIG: bit k = kind TRIG of port k delivered in this cycle
2         31:16           FAULT: bit 16+k = kind FAULT of port k delivered
3         3:0             EXT: bit e = external input e's event
3         15:8            SW: bit 8+c = software pulse of channel c
3         23:16           CHAN: bit 16+c = ``chan[c]`` of this cycle (after the gate)
4 + k/4   8*(k%4)+7 :     MERGED: the merged count carried by port k's transfer of
          8*(k%4)         this cycle (0 without one, and always 0 for a same-clock port)
========= =============== ==========================================================

Words 4 to 7 hold ports 0-3, 4-7, 8-11, 12-15.

First-event times
-----------------

Per port k: FIRST_VALID[k] and FIRST_TIME[k] (64 bits), the time of the first map-stage cycle
since reset or CLEAR that delivers an event of port k (either kind). CLEAR in S1 cycle t
empties them; an event delivered in cycle t itself is recorded after the clear. Software
learns the order in which the instruments fired by comparing them (all in ``clk_i`` time: an
async port's time includes its crossing latency).

Status bank
-----------

The common status bank (:doc:`../common/index`) with four codes; ``fault_i`` in map stage n:

==== ============ ===========================================================================
code name         fault of the cycle
==== ============ ===========================================================================
0    LOG_FULL     an event cycle found the log FROZEN
1    IN_MERGED    a transfer delivered in this cycle carries a nonzero merged count
2    OUT_MERGED   an output request or arrival was merged in this cycle (OUT_MERGED of any o)
3    MERGE_SAT    a transfer delivered in this cycle carries a merged count of 255
==== ============ ===========================================================================

Each code has its enable (FAULT_EN), sticky bit, 16-bit counter (cycles with the fault), and
the first-violation record: the enabled fault vector of the first cycle and its time.
``fault_o`` is the status bank's pin: an enabled sticky bit is set.

Per port and per output counters (16-bit, saturating at 0xFFFF; CLEAR in cycle t restarts
each at the increment of cycle t):

================ =========================================================================
counter          increment in cycle n
================ =========================================================================
IN_TRIG[k]       1 if kind TRIG of port k is delivered in n
IN_FAULT[k]      1 if kind FAULT of port k is delivered in n
IN_MERGED[k]     the merged count of port k's transfer in n
OUT_FIRED[o]     1 if output o fires (same-clock) or launches into its crossing (async) in n
OUT_MERGED[o]    number of merges of output o in n (delay busy, pending absorbed: 0 to 2)
================ =========================================================================

Interrupts
----------

``NUM_IRQ`` = 6: the common causes (0 FAULT: an enabled fault this cycle, 1 HIST_FROZEN: the
log became FROZEN, 2 COMMIT_LANDED, 3 COMMIT_REJECTED, 4 SLAVE_ERROR) and 5 FIRST_EVENT: the
log wrote its entry 0.
