Lossless trace compressor (``trace_comp``)
==========================================

A companion block of survey-probe, usable alone behind any instrument's record stream. It
takes one record per clock, codes each record against the previous one into variable-length
tokens, packs the tokens bit-exactly into 128-bit words and keeps them in a ring of SRAM
macros, so the four macros that hold 1,024 uncompressed survey_probe records hold several
times more cycles. Nothing is ever stalled, dropped or lost: the worst-case token stream
fits one word per cycle by construction (:doc:`format`, worst-case bound), and elaboration
stops a field table that breaks the bound. Software reads the ring over the common register
slave when capture has stopped and decodes it from the oldest sync point. The block shares
with survey_probe only the common pieces (:doc:`../common/index`).

.. toctree::
   :maxdepth: 2

   format
   ring
   registers
   units
   verification

Block diagram
-------------

::

  rec_i ──────┐                                                    time (cmn_timebase)
  rec_valid_i ┼─► I ──► COMPARE ──────────► ENCODE ──────► PACK ─────────────► RING
  trig_i ─────┘  flops  C: equal, delta     E: runs,       O: segment offsets   W: RAM input
                        L: short/literal,   record token,  S: scatter into      flops, 4 x
                        field codes,        marker, sync,  the bundle           fakeram_256x128
                        record length       bundle length  P: bit packer,       (cmn_hist_ram),
                            ▲               stream pos.    one word per cycle   sync table,
                            │ reference        ▲  │                             trigger word
                            └─ last valid      │  ▼                                 │ readout
                               record       CAPTURE: IDLE/PRE/POST/DONE,            │
                                            trigger, post count, room stop          │
  slv_req_i ─► SLAVE (cmn_reg_front, cmn_reg_decode, cmn_time_regs) ◄───────────────┘
  slv_gnt_o ◄─      ◄──► CONFIG (cmn_cfg_shadow: staged + active, COMMIT)
  slv_rsp_o ◄─      ◄─── STATUS (cmn_status_bank: sticky, counters, first event)
  trig_o, fault_o, irq_o ◄── flops

One clock ``clk_i`` (the clock of the record stream), 500 MHz on ASAP7 at WC and BC.
Active-low asynchronous reset ``rst_ni``. Every input lands in a flop with no logic in
front of it; every output leaves a flop. The block only observes its record stream.

Top-level ports
---------------

================= ==== ============= ==========================================================
port              dir  type          meaning
================= ==== ============= ==========================================================
``clk_i``         in   logic         clock
``rst_ni``        in   logic         active-low asynchronous reset
``rec_i``         in   rec_t         the record of this cycle (valid with ``rec_valid_i``)
``rec_valid_i``   in   logic         this cycle carries a record
``trig_i``        in   logic         trigger: marks this cycle; the first one in PRE places
                                     the post-trigger window (enabled by ``trig_in_en``)
``slv_req_i``     in   slv_req_t     register port request (common front end)
``slv_gnt_o``     out  logic         register port grant
``slv_rsp_o``     out  slv_rsp_t     register port response
``trig_o``        out  logic         one-cycle pulse at every cycle with an enabled status
                                     event and after a SW_TRIGGER command
``fault_o``       out  logic         level: an enabled sticky bit is set
``irq_o``         out  logic         level: an enabled interrupt cause is pending
================= ==== ============= ==========================================================

Parameters
----------

=============== =================================== ===========================================
parameter       default                             meaning
=============== =================================== ===========================================
``rec_t``       ``tcomp_pkg::tc_rec_t`` (100 bits)  record type; its width is ``RECORD_W``
``RECORD_W``    100                                 record width; must equal ``$bits(rec_t)``
``NUM_FIELDS``  8 (``TC_DEF_NUM_FIELDS``)           fields of the table in use, 1 to 16
``FIELDS``      ``TC_DEF_FIELDS``                   the field table (:doc:`format`)
``RING_WORDS``  1024                                ring words (a power of two)
``AUTO_ARM``    1                                   leave reset in PRE
``slv_req_t``,  ``cmn_slv_req_t``,                  register port structs
``slv_rsp_t``   ``cmn_slv_rsp_t``
=============== =================================== ===========================================

Derived (package functions of ``tcomp_pkg``, figures for the default in :doc:`format`):
``WORD_W`` (128, or 256 for a table whose record token does not fit 128, see below),
``REC_MAX`` (longest record token), ``SYNC_LEN``, ``BUNDLE_MAX``, ``SYNC_MIN``,
``SYNC_MAX``, ``STAGE_MAX`` (the packer's bound).

Elaboration stops, with a message, when:

* ``RECORD_W`` differs from ``$bits(rec_t)`` or from the sum of the table's widths;
* ``NUM_FIELDS`` is not 1 to 16; a field is 0 or more than 64 bits wide; a delta-coded
  field is more than 32 bits wide, or its short-delta width ``D`` is not 1 to width - 1;
* the longest record token plus the trigger marker is not below 256 bits (no word width
  fits the table: the worst case would not fit one word per cycle); it is 128 when that sum
  is below 128, else 256;
* ``SYNC_MIN > SYNC_MAX`` (the ring is too small for the table's worst case);
* ``RING_WORDS`` is not a power of two of at least 16, or the ring does not map onto the
  common RAM wrapper (``WORD_W * RING_WORDS`` up to 4,096 bits in flops; 128-bit words in
  multiples of 256; 256-bit words in multiples of 64), or the trace window does not fit the
  16-bit register address space (``RING_WORDS * WORD_W / 32`` up to 32,768).

Pipeline
--------

A record on ``rec_i`` in cycle N is called record N; its time is the time base's value in
cycle N.

===== ======== =============================================================================
stage cycle    work
===== ======== =============================================================================
I     edge ↑ N ``rec_i``, ``rec_valid_i``, ``trig_i`` and the time into the input flops
C     N+1      per field: equal to the reference record; ``cur - ref`` of each delta field;
               the reference takes the record if it is valid
L     N+2      per field: short delta fits, the field's code and length; the record token's
               length (adder tree); ``same`` (valid and every field equal)
E     N+3      capture decision (:doc:`ring`), run state, trigger marker, sync decision,
               the cycle's bundle of segments and its length, the stream position
O     N+4      segment offsets: prefix sums of the segment lengths
S     N+5      scatter: every segment shifted to its offset and OR-ed into the bundle
P     N+6      packer: bundle shifted to the occupancy and OR-ed into the staging register;
               one word into the packer's output flops when it holds a word or more
W     N+7      ring: the word into the RAM input flops with its write position; the macro
               writes it at the end of N+8
===== ======== =============================================================================

The long paths are split across stages: the subtracts (C) apart from the range check and
the length sums (L); the segment offsets (O) apart from the shifts (S); the packer's own
loop (P) is one shift of at most ``STAGE_MAX`` positions, one add of lengths and one
compare with ``WORD_W``. The capture state machine works on the E stage: the cycle in which
a record is in E is the cycle in which its capture is decided.

Units
-----

=================== ================================ ============================================
unit                file                             does
=================== ================================ ============================================
packages            ``tcomp_pkg.sv``,                field table, record, tokens, bounds,
                    ``tcomp_reg_pkg.sv``             configuration; register map
compare             ``tcomp_compare.sv``             stages C and L
encode              ``tcomp_encode.sv``              stage E: tokens, runs, sync, stream position
capture             ``tcomp_capture.sv``             capture states, trigger, post count, room
pack                ``tcomp_pack.sv``                stages O, S, P
ring                ``tcomp_ring.sv``                RAM, write pointer, sync table, readout
configuration       ``tcomp_cfg.sv``                 common shadow, validation
status              ``tcomp_status.sv``              common status bank, ``trig_o``
slave               ``tcomp_slave.sv``               register map on the common front end
top                 ``trace_comp.sv``                input flops, time base, wiring
=================== ================================ ============================================

Each unit's ports are in :doc:`units`.

What is left out
----------------

* A time-base load during a capture is not coded: the decoded time of the cycles after the
  load runs on from the last sync token until the next sync token, which carries the loaded
  time.
* Records are compared only with the previous valid record (no dictionary of older
  records); data fields that change at random are coded as literals.
