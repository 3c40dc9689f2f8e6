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
  and the trigger counter, and enters PRE at the end of its command cycle. It does not clear
  the timestamp. Should ARM and DISARM meet in one cycle, ARM wins (the slave issues one
  command per cycle, so only a unit bench can drive both).
* DISARM in PRE or POST enters DONE and raises CAPTURE_DONE; in IDLE or DONE it changes
  nothing and signals nothing (no ``done``, no CAPTURE_DONE).
* In POST the buffer enters DONE by itself after its last post-trigger record.
* ``eval`` = state is PRE or POST, and no ARM or DISARM acts in this cycle. The command
  cycle of ARM or DISARM is neither captured nor evaluated; capture starts with the E cycle
  after ARM. A fire outside ``eval`` (IDLE, DONE, a command cycle) is ignored: nothing is
  written and no trigger is placed (the sequencer does not fire then anyway).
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
3     reserved           rejected at commit, so never active; the buffer would treat it
                         like mode 0 (nothing lost)
===== ================== ==============================================================

The mode is read from the active configuration in every E cycle, so a commit that lands
changes it from the next E cycle on, also in POST.

There is no back-pressure: a record is assembled and captured into the RAM input flops in
its E cycle and written in the next, every cycle if need be. The write pointer wraps at
TRACE_DEPTH. The record's timestamp is ``time[TS_W-1:0]`` of its E cycle, the low bits of
the block's 64-bit time base (:doc:`timebase`), which ARM does not clear, so the records of
successive captures stay comparable; software rebuilds each record's full time from the
trigger time as :doc:`timebase` describes.

Pre-trigger count
-----------------

``P = max(pre_count, 1)``, with ``pre_count`` read from the active configuration in the
cycle of the first fire (``pre_count`` up to TRACE_DEPTH; more is rejected at commit). A
commit that lands after the fire does not move the window. The ring keeps P records up to and including the trigger record and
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
DISARM in PRE leaves a window with no trigger; DISARM in POST keeps the trigger and the
post-trigger records written so far.

Example, TRACE_DEPTH = 1024, P = 512, fire after 2000 records in PRE (the ring is full): the
trigger record is index 1023 when it is written, 512 more records follow, each moving the
oldest by one, and the buffer stops with 1024 valid records, the trigger at index 511 and
the oldest at the write pointer.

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

``sp_trace_ram`` has one synchronous port (enable, write enable, address, write data) with a
one-cycle read latency: an access presented in a cycle reaches the array at the end of that
cycle, and read data is valid in the next cycle and **holds until the next read** (writes and
idle cycles do not change it). The trace buffer drives the port from its RAM input flops, so
the macro's pins are flops, or for the chip enables a two-level decode of flops. For
``WIDTH = 128`` and TRACE_DEPTH a multiple of 256 the wrapper instantiates
``TRACE_DEPTH / 256`` banks of the ASAP7 macro ``fakeram_256x128`` (256 x 128, one port, no
write mask), enables only the addressed bank, and selects the read bank with a registered
bank index. The macro's read data is only defined in the cycle after a read (its Liberty
times ``rd_out`` from every clock edge, with no condition on ``ce_in``), so the wrapper keeps
the last read word in a holding register. The wrapper maps every parameter set it accepts onto something the layout flow builds:

======================================= ==================================================
parameter set                           ring
======================================= ==================================================
``WIDTH * DEPTH <= 4096``               a behavioural array of flops (TRACE_DEPTH 16 and 32
                                        at 128 bits, the small unit-test builds)
``WIDTH = 128``, ``DEPTH`` below 256    one ``fakeram_256x128`` (TRACE_DEPTH 64 and 128);
(and above 4096 bits)                   the address's upper bits are tied to 0, so words
                                        DEPTH..255 are never used
``WIDTH = 128``, ``DEPTH >= 256``       ``DEPTH / 256`` macro banks
anything else                           elaboration stops with a message: no macro of that
                                        width exists and the flow refuses an array over
                                        4096 bits
======================================= ==================================================

So every legal TRACE_DEPTH at the default widths builds through the flow; ``make elab``
checks the design at the default depth (four banks) and at TRACE_DEPTH 64 (one macro). The
macro's simulation model is the project's own and lives with the testbench sources; its read
data is unknown after a write or a cycle without ``ce_in``, so nothing may rely on the macro
holding it.

Readout and the single port
---------------------------

The slave reads record ``r`` word ``w``: it sends the read in its S1 cycle, the RAM
input flops are loaded at the end of S1, the macro is clocked at the end of S1+1, and the
record is on ``rd_data_o`` in S1+2, where the slave's S3 takes the word. Records are written
only in PRE and POST and read only in IDLE and DONE. The slave refuses a trace read whose S1
cycle sees PRE or POST, and ARM acts in its own S1 cycle, so a read accepted before ARM has
its macro cycle at the latest at the end of ARM's command cycle and its data in the cycle
after, while the first capture write reaches the macro at the end of the second cycle after
ARM: a read and a capture write never share the port, and an ARM never drops or corrupts a
read response. Should a trace read reach the buffer in PRE or POST all the same, the buffer
drops it (capture loses nothing) and an assertion reports it.

::

   cycle           A-1        A            A+1          A+2
   slave           read S1    read S2,     read S3      read response
                              ARM S1
   RAM in flops    read       -            write rec 0  write rec 1   (loaded at the end of)
   macro edge      -          read         -            write rec 0
   rd_data_o       -          -            record       record (held)
   capture state   DONE       DONE         PRE          PRE
