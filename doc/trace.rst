Trace buffer (``sp_trace_buf``, ``sp_trace_ram``)
=================================================

Capture states
--------------

::

            reset, AUTO_ARM=0          reset, AUTO_ARM=1
                 │                          │
                 ▼          ARM             ▼        first fire
              ┌──────┐ ───────────────► ┌──────┐ ───────────────► ┌──────┐
              │ IDLE │                  │ PRE  │                  │ POST │
              └──────┘                  └──────┘ ◄── ARM ──────── └──────┘
                                          │  ▲                      │ last post record,
                                   DISARM │  │ ARM                  │ or DISARM
                                          ▼  │                      ▼
                                        ┌──────┐ ◄──────────────────┘
                                        │ DONE │
                                        └──────┘

* ARM (from any state) clears the write pointer, the record count, the trigger position
  and the trigger counter, and enters PRE at the end of its command cycle.
* DISARM in PRE or POST enters DONE; in IDLE or DONE it changes nothing.
* In POST the buffer enters DONE by itself after its last post-trigger record.
* ``eval`` = state is PRE or POST, and no ARM or DISARM acts in this cycle. The command
  cycle of ARM or DISARM is neither captured nor evaluated; capture starts with the E cycle
  after ARM.
* With ``AUTO_ARM = 1`` the buffer leaves reset in PRE with the reset configuration, which
  fires on any enabled fault, so the first fault after power-up is captured.

Capture
-------

One record per E cycle with ``eval`` high is written when the cycle qualifies under the
active capture mode, or when it fires:

===== ================== ==============================================================
mode  name               cycles written
===== ================== ==============================================================
0     ``CAPMODE_ALL``    every cycle (the reset value; the mode of the no-loss target)
1     ``CAPMODE_ACTIVE`` ``req || rvalid`` or any bit of the fault vector
2     ``CAPMODE_WINDOW`` ``win`` or any bit of the fault vector
3     reserved           rejected at commit
===== ================== ==============================================================

There is no back-pressure: a record is assembled and captured into the RAM input flops in
its E cycle and written in the next, every cycle if need be. The write pointer wraps at
TRACE_DEPTH. The timestamp is a free-running ``TS_W``-bit counter, reset to 0, counting
every cycle; a record carries the value of its E cycle.

Pre-trigger count
-----------------

``P = max(pre_count, 1)`` at the first fire (``pre_count`` up to TRACE_DEPTH; more is
rejected at commit). The ring keeps P records up to and including the trigger record and
``TRACE_DEPTH - P`` records after it. The trigger record is always kept, so ``P = 0``
behaves like ``P = 1``: the trigger record is the oldest. ``P = TRACE_DEPTH`` stops capture
with the trigger record as the newest.

The first fire in PRE writes its record (always, whatever the mode), records its position
and enters POST with ``TRACE_DEPTH - P`` records to go (DONE at once when that is 0). Fires
in POST mark their records and are counted; they do not move the window. A fire before P-1
records exist is honoured at once: the window is shorter.

With ``n`` records written since ARM: the valid count is ``min(n, TRACE_DEPTH)``; the oldest
record is at position 0 while ``n < TRACE_DEPTH``, else at the write pointer. Record index
``r`` (0 = oldest valid) lives at position ``(oldest + r) mod TRACE_DEPTH``. The trigger
index is the trigger record's ``r``. Status registers give the state, the valid count, the
oldest position, the write pointer, the trigger index and whether a trigger was placed.
DISARM in PRE leaves a window with no trigger.

Record layout
-------------

The record is ``rec_t``, ``RECORD_WORDS`` words of ``DATA_W`` bits; word 0 holds bits
[31:0]. At the defaults it is 128 bits:

========== ======= ==================================================
bits       width   field
========== ======= ==================================================
0          1       ``req``
1          1       ``we``
2          1       ``gnt``
3          1       ``rvalid``
19:4       16      ``addr``
51:20      32      ``wdata``
54:52      3       ``id`` (request)
86:55      32      ``rdata``
89:87      3       ``rsp_id``
95:90      6       fault vector (enabled faults, bit order of the fault codes)
96         1       trigger mark (this cycle fired)
98:97      2       sequencer stage during the evaluation
99         1       ``win``
127:100    28      timestamp
========== ======= ==================================================

With other parameters: the fixed fields take ``4 + ADDR_W + 2*DATA_W + 2*ID_W + 6 + 1 +
STAGE_W + 1`` bits in the same order (``STAGE_W = max(clog2(TRIG_STAGES), 1)``);
``RECORD_WORDS`` is the power of two at or above ``ceil((fixed + 16) / DATA_W)``; the
timestamp takes the rest.

RAM wrapper
-----------

``sp_trace_ram`` has one synchronous port (enable, write enable, address, write data) and
one-cycle read latency: read data is valid in the cycle after the read. For
``WIDTH = 128`` and TRACE_DEPTH a multiple of 256 it instantiates ``TRACE_DEPTH / 256``
banks of the ASAP7 macro ``fakeram_256x128`` (256 x 128, one port, no write mask), enables
only the addressed bank, and selects the read bank with a registered bank index. Other
parameter sets get a behavioural array (the small unit-test builds). The macro's simulation
model is the project's own and lives with the testbench sources.

Readout and the single port
---------------------------

The slave reads record ``r`` word ``w``: it sends the read in its S1 cycle, the buffer loads
the RAM input flops at the end of S1, the macro is clocked at the end of S1+1, and the
record is on ``rd_data_o`` in S1+2. Records are written only in PRE and POST and read only in
IDLE and DONE. The slave refuses a trace read whose S1 cycle sees PRE or POST, and ARM acts
in its own S1 cycle, so a read accepted before ARM has its RAM cycle at the latest in ARM's
command cycle while the first capture write reaches the macro two cycles later: a read and a
capture write never share the port. An assertion checks that they never meet.
