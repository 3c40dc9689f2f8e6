Time base (``cmn_timebase``)
============================

A 64-bit free-running counter of ``clk_i`` cycles, reset to 0, counting every cycle and
wrapping at ``2**64`` (at 500 MHz that is 1,170 years; the 28-bit record field alone wraps
every 0.54 s). It is one of the common pieces that every instrument of the project uses, so
that instruments on one chip can be aligned and their times compared; the module lives in
the common folder (``common/rtl/cmn_timebase.sv``), not in this block's.

``time`` of cycle C is the counter's flop output during C. Every time the block reports is
the ``time`` of the cycle the event is evaluated in:

=========================== =================================================================
value                       cycle whose ``time`` it holds
=========================== =================================================================
record timestamp            the record's E cycle; the record keeps ``time[SP_TS_W-1:0]``
trigger time                the E cycle of the last fire (0 before the first one after reset;
                            ARM and CLEAR keep it)
first-fault time            the E cycle of the first fault
slave error time            the S1 cycle of the first logged error
REG_TIMESTAMP read          the read's S1 cycle
=========================== =================================================================

Load. Software loads the time base with two writes: REG_TIME_LOAD_LO holds the low word
(a plain read-write register); a write to REG_TIME_LOAD_HI with S1 cycle C loads
``{wdata, REG_TIME_LOAD_LO}`` at the end of C, so ``time`` of cycle C+1 is the loaded value,
and counting goes on from it. The load takes effect at once, so several instruments written
in a known cycle order can be aligned to one time. A load changes no captured time and no
record already written; a capture running across a load keeps going with no loss, and its
records from cycle C+1 on carry the loaded time's low bits, so the rebuilding rule below
holds on each side of the load but not across it (align instruments before arming).

Atomic read. See :doc:`registers`: the read of a low word latches the high word of the same
cycle. REG_TIMESTAMP then REG_TIMESTAMP_HI give ``time`` of the first read's S1 cycle.

Rebuilding record times. A record keeps only ``time[SP_TS_W-1:0]``. Software rebuilds the
full time of every record from one anchor whose full time it knows: the newest record with
the trigger mark, whose time is REG_TRIG_TS (the last fire is always in the ring, see
:doc:`trace`), or, without a trigger, REG_TIMESTAMP read in DONE, which is later than every
record. Walking away from the anchor record by record, each record's time is the one nearest
to its neighbour's (earlier for older records) with the same low ``SP_TS_W`` bits. The rule
is exact while no two neighbouring records are ``2**SP_TS_W`` cycles or more apart, which
always holds in capture mode 0 (neighbours are one cycle apart) and holds in modes 1 and 2
unless the port is quiet for 0.54 s at 500 MHz.

``cmn_timebase`` ports (``clk_i``, ``rst_ni`` and):

================ ==== ============== ======================================================
port             dir  type           meaning
================ ==== ============== ======================================================
``load_i``       in   logic          load ``load_value_i`` at the end of this cycle
``load_value_i`` in   logic [63:0]   value of the next cycle when ``load_i``
``time_o``       out  logic [63:0]   F the time of this cycle
================ ==== ============== ======================================================

The counter is one 64-bit incrementer behind a flop; the load holding register and the
high-word latches belong to the register front end of each block (here ``sp_slave``).
