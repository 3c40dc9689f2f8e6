Verification
============

Method
------

* Benches are cocotb 2.1 on Verilator 5.052, run through pytest (``pytest tcomp/tests``, the
  block's part of ``make test``). Every bench is built with assertions on and random initial
  state (``--x-initial unique --x-assign unique``, run with ``+verilator+rand+reset+2`` and a
  fixed seed) by the common build-and-run script ``common/tests/cmn_runner.py``.
* Expected values come from the Python reference model in ``tcomp/tests/tcomp_model``,
  written from this specification, not from the RTL: the encoder (each record against the
  previous one, to tokens and their lengths), the packer (tokens to the ring's words), the
  ring with its capture states, the register map, and the decoder, which turns the ring's
  words back into records from the oldest sync point on.
* The decoder is the software of this chapter's lossless claim: a bench reads the ring over
  the register slave, decodes it with the model's decoder and compares every record it gives
  back, bit for bit, with the records the bench drove, from the oldest sync point to the
  stop. It does not use the model's encoder, so a fault shared by the model's encoder and
  the design cannot hide there; the ring's words are also compared with the model's packer,
  word by word.
* Every bench has a cycle watchdog (a bench that runs past its cycle budget fails), drives
  reset in operation and bad input, and starts from random initial state.
* The stimulus seeds are fixed. ``TCOMP_SEED`` in the environment changes them for an
  exploration run outside ``make test``; the top and unit benches have been run so with
  other seeds by hand (16 on ``r32`` and ``wide16``, 3 on ``r1024``, 3 on the units), all
  passing.
* The top bench runs the block model in lockstep with the design: in every cycle it
  compares ``slv_gnt_o``, ``trig_o``, ``fault_o``, ``irq_o`` and every register response
  (``rvalid``, ``id``, ``err``, ``rdata``). Status registers that move while capturing
  (the ring's counters and positions) are compared on reads in IDLE and DONE; on reads
  while capturing only their fixed bits (state, placed, stop cause, draining, first event)
  are.

Reference model
---------------

``tcomp/tests/tcomp_model``:

=============== ==============================================================================
file            what
=============== ==============================================================================
``fields.py``   field table, the default record (survey_probe's bit positions), every derived
                figure (``REC_MAX`` 112, ``SYNC_LEN`` 169, ``BUNDLE_MAX`` 185, ``STAGE_MAX``
                184, ``SYNC_MIN`` 64, ``ROOM_MARGIN`` 386, ``PW`` 19 at the default)
``coding.py``   compare (reference, changed fields, field codes), encoder (runs, markers,
                syncs, the bundle's segments, positions), packer (stream words)
``decoder.py``  the decoder of :doc:`format`, line by line, with a check of every token's
                end against the stream's end
``block.py``    the whole block, one clock at a time: input pipeline, capture states, post
                count and room stop, encoder, packer, ring and sync table, configuration and
                COMMIT, status events, interrupts, slave error log, register map
``units.py``    the packer with its O, S, P timing; compare and encode with theirs
``harness.py``  the lockstep harness of the top bench: drives, compares, reads the ring,
                decodes and compares the decoded cycles with the records driven
``stream.py``   the record-stream generator and its statistics (below)
=============== ==============================================================================

Record streams
--------------

The benches feed the compressor with the records a watched SRAM request/grant port gives
survey_probe's capture: one record per clock with the fields of the capture record without
its timestamp (``req``, ``we``, ``gnt``, ``rvalid``, ``addr``, ``wdata``, ``id``,
``rdata``, ``rsp_id``, fault vector, trigger mark, stage, ``win``), valid in every cycle as
in survey_probe's every-cycle capture mode. The generator (``tcomp_model/stream.py``) models
a master, the arbiter and the memory on that port:

::

   Markov chain: active run (mean 4 cycles) <-> idle run (mean set by the activity)

   active cycle:  request pending?  -> present it again (held stable until gnt)
                  else p 0.7        -> new request: write p 0.5, address +1 p 0.6,
                                       same p 0.1, jump p 0.3; write data previous
                                       + delta (|delta| < 64) p 0.5, else random
                  gnt p 0.85
                  read due?  p 0.5  -> response (oldest p 0.75, else any outstanding):
                                       the address's last written data, else random
                  neither           -> new request
   idle cycle:    req, gnt, rvalid low; addr, wdata, we, id, rdata, rsp_id hold
   every cycle:   one random fault bit with p 0.001; win when active and addr < 0x8000

=============== =================================================================
item            statistics (checked by ``tcomp/tests/model/test_stream.py``)
=============== =================================================================
activity        share of cycles with ``req`` or ``rvalid``: the target (10 %, 50 %,
                100 %) within 2 points plus 5 % of the target, on 40,000 cycles
addresses       of new requests: step 0.60, same 0.10, jump 0.30 (within 0.05)
writes          half of the granted requests (0.45 to 0.55)
ids             rotate: a new request takes the next id not outstanding; at least
                60 % of new requests take the previous one's id + 1; at most 8 reads
                outstanding, never an outstanding id reused
port rules      a request not granted is presented again unchanged; every response
                answers an outstanding read
faults          at most 2 cycles in 1,000 carry a fault bit
=============== =================================================================

Idle cycles repeat the previous record once ``req``, ``gnt`` and ``rvalid`` have fallen, so
an idle stretch is one changed record and then a run; an active cycle changes four fields
on average (``req``, ``gnt``, the address, the data or the response fields). The trigger
mark is set only where a bench places a trigger. The statistics above are measured in
``make test`` and printed by the model tests.

Benches and builds
------------------

=============== ===================================== ==========================================
bench           top                                   builds
=============== ===================================== ==========================================
model           plain pytest                          the stream generator's statistics and
                                                      port rules
units           ``tcomp_units_tb``: ``tcomp_pack``    default table, ``WORD_W`` 128, ``PW`` 19;
                fed by the bench; ``tcomp_compare``   the packer's properties bound in
                and ``tcomp_encode`` fed by the       (``tcomp/formal/bind.f``)
                bench
top             ``tcomp_top_tb``: ``trace_comp``,     ``r1024``: RING_WORDS 1024 on four
                default record and table              ``fakeram_256x128``, AUTO_ARM 1;
                                                      ``r32``: 32 words in flops, AUTO_ARM 0
top (wide)      ``tcomp_wide_tb``: ``trace_comp``     ``wide16``: five fields (2, 24 delta
                with a second table                   D 4, 64, 32 delta D 12, 1), 123-bit
                                                      record, ``WORD_W`` 256, RING_WORDS 16
=============== ===================================== ==========================================

Every build of the top bench also binds the packer's properties, so the window bound is
checked on the encoder's real bundles in every cycle of every capture.

Test list
---------

================================== ==============================================================
bench / case                       what
================================== ==============================================================
model: stream                      activity, address moves, writes, id rotation and faults within
                                   the table above at 10, 50 and 100 %; requests held until
                                   granted, responses only to outstanding reads
model: model                       the default figures and token values of the specification,
                                   encode- pack-decode round trips on both tables at 10, 50 and
                                   100 % with triggers, the worst stream with a trigger in every
                                   cycle and syncs at SYNC_PROOF_MIN within STAGE_MAX, the
                                   reserved token refused, a whole capture through the block
                                   model, DISARM in E cycles 2 to 4 after reset (AUTO_ARM)
                                   through the block model
units: pack_length_classes         6 rounds of 800 random bundles of every shape (empty, run
                                   close, marker, record, sync, run close + sync, any segment
                                   lengths up to each maximum) under the window bound, then the
                                   stop with and without a run close; words and ``word_bits_o``,
                                   ``done_o``, ``occ_o`` against the model every cycle, and the
                                   words' bits against the bundles' bits
units: pack_idle_cycles            20 % of the cycles with no bundle at all: a word held in full
                                   is still written
units: pack_word_boundaries        fills of 0, 1, 127, 128, 129, 255, 256, 257 bits, then a sync,
                                   a bundle up to the next boundary and a sync starting at a word
                                   boundary; stops leaving 0, 16 and 128 bits
units: pack_back_to_back_max       marker plus the longest record (116 bits) in every cycle and a
                                   run close plus a sync (185 bits) whenever the bound allows:
                                   the occupancy peaks within 20 bits of ``STAGE_MAX``
units: pack_from_encoder           the model encoder's bundles of 3,000-cycle streams at 10, 50
                                   and 100 % with ``sync_words`` at the proof's minimum
units: pack_clear_and_reset        a clear with bundles in flight (one given in the clear's
                                   cycle) and a reset in operation; the stream after each from
                                   bit 0
units: encode_token_kinds          record tokens, repeat and empty runs of 8 and 9 cycles (short
                                   and long form), syncs with and without a record and with the
                                   trigger bit, markers, the stop with and without an open run
units: encode_delta_limits         every delta field at -2^(D-1), 2^(D-1) - 1 (short) and one
                                   past them, +1 and -1, from 0, the all-ones value, the sign
                                   boundary and below it (the wrap of the field); repeat fields
                                   alone
units: encode_run_saturation       runs of 4,096, 4,097 and 8,193 cycles of both kinds
units: encode_trigger_in_run       trigger cycles inside repeat and empty runs, two and three in
                                   a row, on the first captured cycle (a sync) and on a run's
                                   first cycle
units: encode_sync_placement,      ``sync_words`` 1 to 6 changing every cycle (the value of the
                                   sync
encode_uncoded_cycles              cycle holds); with cycles not captured between captured ones
units: encode_random               random streams at 10, 50, 100 and 50 % with triggers, stops,
                                   clears and idle cycles, a reset in operation; every L-stage
                                   output, ``pos_o``, ``sync_o`` and every bundle output every
                                   cycle
top: identification                magic, version, parameter and field-table words, configuration
                                   reset values, status after reset
top: worst_case_full_rate          every field changing every cycle by a delta that is not short,
                                   about three ring fills, DISARM: decoded, no PACK_OVERFLOW
top:                               the same with ``trig_i`` in every cycle: a marker in every
                                   cycle, the
worst_case_trigger_every_cycle     trigger on the first captured cycle (its sync), the room stop
top: long_runs                     repeat and empty runs of 1, 8, 9, 4,096, 4,097 and 8,193
                                   cycles
top: delta_limits                  each delta field at and one past the short-form limits from
                                   four starting values, then 300 cycles of every field changing
                                   by a short delta
top: trigger_in_run                ``trig_i`` inside a repeat run and on an empty cycle of an
                                   empty run, SW_TRIGGER inside a run, ``trig_i`` on the first
                                   captured cycle
top: post_count_and_disarm         post counts 0, 1, 7; DISARM in PRE (``REG_STATUS`` read in
                                   every cycle of the drain) and in POST; ARM in POST
top: random_10/50/100              long streams: 45, 14 and 8 ring sizes of cycles before the
                                   trigger, then 3, 2 and 1 ring sizes of post count; compression
                                   figures (below)
top: reset_in_operation            one cycle of reset in a capture with a read in flight, the
                                   stream going on; a capture after it
top: capture_from_reset            AUTO_ARM: the capture that starts at reset, from its first
                                   sync
top: bad_reads                     trace reads while capturing, 16 unmapped addresses, writes to
                                   read- only and unmapped addresses, bad command codes, reads
                                   beyond the valid words, the slave error log and CLEAR
top: commit_rejections             ``sync_words`` below SYNC_MIN and above SYNC_MAX,
                                   ``post_count`` above POST_MAX, both (the lowest reason),
                                   limits accepted, CLEAR of the reject error, a capture under
                                   ``sync_words`` SYNC_MIN + 7 and ``trig_in_en`` 0
top: interrupts                    every cause enabled: commits landed and rejected, slave error,
                                   trigger placed, DONE entered, ROOM_STOP; ``irq_o`` every
                                   cycle, pending bits read and cleared
top: time_load                     a time-base load before ARM near a 32-bit carry, another near
                                   the 64-bit wrap of the time base: decoded times across the
                                   carry and the wrap
top: wrap_cuts_token               40 fills of a 32-word ring at full activity: the oldest word
                                   starts inside a token; decoded from the oldest sync point
top: room_stop                     a trigger at cycle 30 with a long post count: ROOM_STOP, its
                                   sticky bit, counter, first-event record and the trigger's word
top: arm_edge_cases                DISARM in IDLE or in the capture from reset and in DONE
                                   (nothing), ARM in PRE, ARM in the cycle after DISARM (in the
                                   drain), ARM in DONE, SW_TRIGGER placing the trigger with
                                   trig_in_en 0, a capture at SYNC_MAX
top: random_registers              four captures at 50 % with random register traffic in one
                                   cycle in ten: every register read while capturing and stopped,
                                   window and unmapped reads, staged writes and commits (valid
                                   and not) landing mid- capture, SW_TRIGGER, CLEAR, CANCEL, a
                                   bad command, interrupt enables and W1C writes
top: trigger_index_wrap            the trigger placed in the first word after 2 x 4 x RING_WORDS
                                   stream words, the oldest word before that boundary:
                                   REG_HIST_TRIG and REG_SYNC_OLDEST as ring word indices
top: sync_index_wrap               sync_words at SYNC_MAX, the capture stopped while a boundary
                                   of 4 x RING_WORDS stream words lies between the oldest word
                                   and the oldest sync point: REG_SYNC_OLDEST and the decoding
                                   from it
top: disarm_after_reset            AUTO_ARM: a DISARM whose S1 cycle is E cycle 2 after reset
                                   (the first granted write), 3, 4, 5, 6, 9 or 17, each after
                                   its own reset, and 2 and 4 after a reset in operation, with
                                   random records and ``trig_i``: DONE, stop cause DISARM,
                                   HIST_FROZEN, the captured cycles and records counted from
                                   the inputs; an empty capture holds no word and no sync
                                   point and is readable (``RD_HIST_RANGE``, not
                                   ``RD_HIST_RUNNING``), a non-empty one is decoded
================================== ==============================================================

The ``r32`` build runs identification, the worst case, wrap_cuts_token, room_stop,
random_50, reset_in_operation, bad_reads, arm_edge_cases, random_registers,
trigger_index_wrap and sync_index_wrap; ``wide16`` runs identification, both worst cases,
long_runs, delta_limits, trigger_in_run, wrap_cuts_token, room_stop, random_50,
random_100, capture_from_reset, commit_rejections, trigger_index_wrap, random_registers,
time_load, sync_index_wrap and disarm_after_reset;
``r1024`` runs every top case but wrap_cuts_token and room_stop (its random cases wrap and
stop by their post counts). Each build ends with a line giving the records decoded bit for
bit over its passing cases. Cases that fail against this specification stay in the suite as
strict expected failures, with their reasons, in the benches' pytest files.

Compression figures
-------------------

Measured by ``make test`` on the default record and table (``r1024``), in records per
stream word over the whole capture (REG_RECORDS_IN / REG_WORDS_WRITTEN), and over the ring
from the oldest sync point to the stop (records decoded / ring words they take). Every
cycle carries a valid record (every-cycle capture mode), so records equal cycles.

=========== ======= ===================== =============== ========
activity    target  whole capture         ring from sync  bench
=========== ======= ===================== =============== ========
10 %        4:1     26.30 (49,155 records 26.54           random_10
                    in 1,869 words)
50 %        1.5:1   5.40 (16,387 in       5.37            random_50
                    3,037 words)
100 %       none    3.00 (9,219 in        3.04            random_100
                    3,069 words)
=========== ======= ===================== =============== ========

The bench prints each as a ``[make test] trace_comp top bench`` line and fails on a figure
below its target. The figures depend on the stream's statistics above; they are not a
figure of merit for other traffic.

Formal
------

``make formal`` (``formal-tcomp``, ``mk/tcomp_formal.mk``, ``tcomp/formal/tc_pack.sby``)
proves on ``tcomp_pack`` at the default table, for every bundle sequence that meets the
window bound (the leaky bucket of the bits given less WORD_W per cycle never above
``EXCESS``; segment lengths within their maxima, the total their sum, the stop bundle a run
close at most, nothing after the stop until a clear, resets anywhere):

* the occupancy never exceeds ``STAGE_MAX`` and ``ovf_o`` never rises;
* a cycle that writes no word holds less than a word (one word per cycle keeps up);
* a word carries 1 to ``WORD_W`` bits;
* no bit is lost or made: the bits held after a cycle are those before it plus the bits
  taken in less the bits written.

It is unbounded, by k-induction (smtbmc with yices, depth 8), with strengthening
invariants that tie the harness's bookkeeping to the unit's pipeline and drain flops by
their names in ``tcomp_pack``. The target passes only on the PASS marker of the task's
folder. The segment values are zero in the proof: it counts bits, and the benches check the
bits themselves.
The same properties are concurrent assertions in ``tcomp_pack_props``, bound into the unit
and top benches, with two more checked in simulation only: a word of fewer than
``WORD_W`` bits is the stop's last, and bits past the end of the stream are zero. A
loosened input bound (``EXCESS`` + 8) makes the occupancy property fail in 5 cycles: the
proof is not vacuous.

What is not covered
-------------------

* Field tables other than the default and the ``wide16`` one, and the elaboration stops on
  a table that breaks the bound, are not run.
* A time-base load during a capture (not coded, :doc:`index`) is not run.
* The ring's moving status bits are compared only in IDLE and DONE.
* The formal proof covers the packer alone and counts bits; the encoder's bound is checked
  in simulation (the window-bound property on the real bundles), not proved.
* No coverage figures are collected yet.
