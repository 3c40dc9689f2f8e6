The controller (``snap_ctrl``)
==============================

The whole block but the segments: sequencer, deserializer, snapshot memory, configuration,
status, time base and slave. Its parameters are the expected chain (``SEGMENTS``,
``CHAIN_W``, ``SEG_W_TAB``, ``SEG_ID_TAB``) and ``SNAP_WORDS``, ``slv_req_t``,
``slv_rsp_t``, with the checks of :doc:`index`.

=================== ==== =================== ==================================================
port                dir  type                meaning
=================== ==== =================== ==================================================
``clk_i``           in   logic               clock
``rst_ni``          in   logic               active-low asynchronous reset
``trig_i``          in   logic               external trigger (into a flop, no logic)
``slv_req_i``       in   slv_req_t           register port request
``slv_gnt_o``       out  logic               F register port grant
``slv_rsp_o``       out  slv_rsp_t           F register port response
``trig_o``          out  logic               F trigger pulse (:doc:`registers`)
``fault_o``         out  logic               F an enabled sticky fault bit is set
``irq_o``           out  logic               F an enabled interrupt cause is pending
``chain_ctl_o``     out  snap_ctl_t          F token to the first segment
``chain_head_o``    out  [CHAIN_W-1:0]       F head beat to the first segment
``chain_ctl_i``     in   snap_ctl_t          token back from the last segment (into a flop)
``chain_tail_i``    in   [CHAIN_W-1:0]       beat from the last segment (into a flop)
=================== ==== =================== ==================================================

Sequencer states
----------------

::

              accept                      N cycles            B tokens sent
     IDLE ─────────────► CAPTURE (cap token) ─────────► DUMP ─────────────► DRAIN ──┐
      ▲  │ landing, new mask                                   snapshot done (E+3)  │
      │  └──────────────► SELECT (N tokens, wait for N back) ──────────────────────┤
      │  test start                                                                  │
      │  └──────────────► TEST (2 tokens, wait for 2 back or t + 80) ───────────────┤
      └──────────────────────────────────────────────────────────────────────────────┘

The controller is *idle* in IDLE only. An idle cycle serves, in this order: a commit
landing (a valid COMMIT in its S1 cycle or a pending one) and a queued REARM, both in the
same cycle if both wait; then a chain-length test start, in a cycle without a landing;
then a trigger, only in a cycle with none of these. So no trigger source, the periodic
timer included, can keep a commit, a REARM or a test waiting: each is served in the first
idle cycle. A landing with a new mask starts the select pass and empties the memory.

Triggers
--------

Sources, each seen in its cycle ``X``: ``trig_i`` (its flop, so ``X`` is the cycle after
the pin's), taken when ``trig_in_en`` is set; a SW_TRIGGER command (its S1 cycle), always;
the periodic timer's fire cycle, when ``periodic_en`` is set. Several in one cycle make one
trigger whose source is the first of TRIG_IN (0), SOFTWARE (1), PERIODIC (2).

========= ===========================================================================
outcome   a trigger in cycle X when
========= ===========================================================================
accepted  the controller is idle, no landing, REARM or test start takes X, and not
          (stop mode and memory full): ``A = X``, capture at ``A + N`` (:doc:`chain`)
missed    the controller is not idle (capture, dump, select pass, test), or idle with a
          landing, REARM or test start in X: fault TRIG_MISSED; nothing is captured,
          nothing of the running pass changes
refused   idle, none of those in X, stop mode and memory full: fault TRIG_FULL
========= ===========================================================================

The busy window of an accepted trigger is cycles ``A + 1`` to the snapshot's done cycle
``A + 2N + B + 5``; a trigger in any of them is missed, one in ``A + 2N + B + 6`` or later
is taken. A trigger is never half-captured: the capture token is sent only in an accept.

Periodic timer
--------------

A 32-bit down counter. At every landing it loads ``period - 1`` of the landing copy, at
every applied REARM ``period - 1`` of the active copy; in a cycle where it is 0 it fires
(a trigger source when ``periodic_en``) and reloads ``period - 1`` of the active copy;
otherwise it counts down. A landing and a REARM in the same cycle load the landing copy's
value. So with a landing in cycle ``L`` it fires in cycles
``L + period``, ``L + 2 * period``, ... (``period`` 1 fires every cycle; a fire while busy
is a missed trigger). ``period = 0`` with ``periodic_en`` is rejected at COMMIT.

Deserializer
------------

The tail beat and the returned token land in flops; the token is delayed once more so that
it frames the beat of the same cycle. A beat is taken when that token has ``shift`` set;
its mode routes it:

* DUMP: the word packer ``W <= {beat[lanes-1:0], W[31:lanes]}``; after ``32 / lanes``
  beats ``W`` holds payload word ``w`` (the first beat in bits ``[lanes-1:0]``). The word is
  checked and put in the line buffer in the next cycle.
* SELECT: readback bit ``k`` (beat ``k``, lane 0) into ``REG_SEL_READBACK``, which is
  cleared at the pass's start.
* TEST: the length count and the pattern check of :doc:`chain`.

Chain integrity check
---------------------

The controller walks the expected records of the active mask in segment order: the current
record is the lowest selected segment not yet passed. Payload word ``w`` is the header word
of a record when the words before it fill whole records; it must equal the expected header
of that record's segment ``i``:

::

   expected header(i) = 0x5A << 24 | SEG_W_TAB[i] << 8 | SEG_ID_TAB[i]

A header word that differs is the fault CHAIN_BROKEN, with its position: the expected
segment ``i`` and the word offset ``w`` in the payload, and the word seen (first-violation
record, :doc:`registers`). The dump goes on (it keeps its length, from the expected table),
every later header is checked at its expected place too (each mismatch counts), and the
snapshot's header line has BAD set. So a chain with segment ``i`` missing fails at the
header of segment ``i`` (or of the next selected segment after it, when ``i`` is not
selected and its absence shifts nothing but the latency, which the length test sees); two
swapped segments with different ids or widths fail at the first of them; a resized
segment fails at its own header (its ``SEG_W`` field) and, when its record length changed,
at every header after it.

If the payload has not all come back by cycle ``t + B + 80`` (``t`` the first DUMP token),
the dump is abandoned: CHAIN_BROKEN with the expected segment and the word count received,
the header line is written with BAD, and payload words not received are undefined. A word
that completes in the abandon cycle belongs to the abandoned dump and is not written, and the
header line's write waits for the RAM port if a line write holds it, so the controller always
returns to idle. (A chain of ``snap_seg`` always returns every token; this guards against
broken token wires.)

Snapshot memory
---------------

``DEPTH = SNAP_WORDS / 4`` lines of 128 bits, word ``k`` of a line in bits ``[32k+31:32k]``;
one port (``cmn_hist_ram``) behind input flops, so a write or a read reaches the RAM in the
cycle after its request. The dump writes, the slave reads; reads are refused while a dump
runs (the slave's decode, ``RD_HIST_RUNNING``) and the dump's first write comes many cycles
after its accept, so the two never meet on the port (an assertion checks it).

A snapshot takes one *slot* of ``Z`` lines:

::

   P = sum over selected i of RW(i)          payload words
   Z = 1 + ceil(P / 4)                       lines: the header line, then the payload

At the defaults (all 16 selected) ``P = 48``, ``Z = 13``: 19 slots in 256 lines.

======================= =====================================================================
line ``s`` (slot start) snapshot header
======================= =====================================================================
word 0                  time base in the capture cycle, bits [31:0]
word 1                  bits [63:32]
word 2                  select mask of the snapshot (bits ``SEGMENTS`` and up 0)
word 3                  [11:0] ``P``, [13:12] source (0 TRIG_IN, 1 SOFTWARE, 2 PERIODIC),
                        [14] BAD (a CHAIN_BROKEN in this dump), [15] 0, [31:16] sequence
                        number (snapshots completed since reset before this one, wrapping)
======================= =====================================================================

Payload word ``w`` is at line ``s + 1 + floor(w / 4)``, word ``w mod 4``: the records in
segment order, each its header word and data words (data bit ``b`` of segment ``i`` in bit
``b mod 32`` of its record's data word ``floor(b / 32)``, bits above ``SEG_W`` zero). The
words of the last line past ``P`` are 0.

Write timing: payload word ``w`` is complete in ``W`` at the end of the cycle its last
beat is in the tail flop; in the next cycle it enters the line buffer, and a line is sent
to the RAM's input flops at the end of the cycle its word 3, or payload word ``P - 1``,
enters. The header line follows in the cycle after the last payload line, so with ``E``
the cycle of the last beat the last payload line is written at the end of ``E + 2`` and the
header line at the end of ``E + 3``: the *done* cycle, in which the bookkeeping below
updates (at its end) and the interrupt cause SNAP_DONE is raised.

Slots, ring and stop
--------------------

Bookkeeping (all in lines; reset and *empty* set each to 0): ``next`` (where the next slot
starts), ``nofit`` (a slot at ``next`` would pass the end), ``wrapped`` (a ring dump has
started again at line 0), ``held`` (snapshots held), ``valid`` (lines written, the read
range), ``last`` (start of the newest snapshot).

* At an accept the slot start is ``s = 0`` in ring mode when ``nofit`` (the dump wraps),
  else ``s = next``.
* At the done cycle: ``next = s + Z``; ``nofit = (s + 2Z > DEPTH)``; ``wrapped`` set when
  this dump wrapped; ``held`` counts up unless ``wrapped`` (a wrapped ring overwrites its
  oldest slot, so ``held`` stays at the number of slots that fit, ``floor(DEPTH / Z)``);
  ``valid = max(valid, s + Z)``; ``last = s``; the sequence number counts up.
* Ring mode (``stop_when_full`` = 0): never full; slots at 0, Z, 2Z, ... then again from 0.
* Stop mode: *full* when ``nofit`` or ``wrapped`` (a held ring is never overwritten after a
  switch to stop); a trigger while full is refused and counted (TRIG_FULL). The interrupt
  cause MEM_FULL is raised in the done cycle that makes the memory full in stop mode.
* *Empty*: an applied REARM, and a landing that changes the select mask (the slot size
  changes). The sequence number is kept.

Software finds the newest snapshot at ``last``, the others at multiples of ``Z`` below
``valid``; the sequence numbers order them.

Commit landing
--------------

The configuration is ``cmn_cfg_shadow`` with ``land_en`` = idle: a COMMIT lands in its S1
cycle when the controller is idle, else it is pending and lands in the first idle cycle
(never during a dump, a select pass or a test); a trigger in the landing cycle is missed,
under the copy active in that cycle, the one before the landing: its ``trig_in_en`` and
``periodic_en`` choose the sources, its ``fault_en`` gates TRIG_MISSED. A landing that
changes the mask starts the select pass in the next cycle (:doc:`chain`); its triggers are
missed until the pass ends. The geometry of the active selection (``P``, ``Z``, ``B``,
``lanes_log2``) is registered from the active copy; it is first used at least
``SEGMENTS + 1`` cycles after a landing.
