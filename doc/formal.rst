Formal verification
===================

``make formal`` proves the key control properties of the block with SymbiYosys. Every proof
is unbounded: k-induction (``smtbmc`` with Bitwuzla) closes each one, and a task counts as
passed only when sby reports PASS for it. A failed, undecided or bounded-only result, a task
that does not run, or a missing ``sby``, ``yosys``, ``yosys-smtbmc`` or ``bitwuzla`` fails
the target.

How the properties are written
------------------------------

Each property lives once, in a property module under ``formal/``, and is written in two
forms side by side:

* for the proof, an immediate assertion in a formal-only block (under the ``FORMAL`` macro;
  Yosys proves immediate assertions only, without implications or sequences);
* for simulation, the same property as a concurrent assertion (``|->``, ``|=>``, ``##N``,
  ``$past``, ``$stable``) with ``disable iff (!rst_ni)``.

The property modules take a unit's ports and, where the induction needs them, its state
flops. ``formal/sp_binds.sv`` binds them into the units; the same binds serve both flows.
``formal/bind.f`` lists the property modules and the binds, and every Verilator bench
compiles it, so the concurrent forms run in every bench that contains the unit. The proofs
read the RTL unchanged, with the same binds.

Each property module keeps a **reference**: a small, independent model of what the unit
must do, written from this specification (a per-id outstanding table, a plain wait count, a
reference shadow, the records written since ARM, the reads in flight on the slave port).
The unit's outputs are compared with it, and the unit's state with the reference's, which
is what makes the properties inductive.

Proof set-up
------------

* The proof starts in reset (``rst_ni`` is assumed low in the first step); from then on
  ``rst_ni`` is a free input, so reset in operation is covered. ``async2sync`` turns the
  asynchronous resets into their clocked equivalent: a reset is seen at the clock edges and
  on the outputs in the cycles it is asserted.
* Every other input of the unit under proof is free in every cycle: the proofs cover every
  input sequence, also those the rest of the block never produces, except for the one
  contract below.
* A history flop per property replaces ``$past`` in the immediate forms.
* The trace ring's macro is replaced by a stand-in with the macro's pins and read data tied
  to zero (``formal/sp_fakeram_stub.sv``): no property depends on the ring's contents, only
  on the accesses at its port.

One assume-guarantee pair: the trace-buffer proof assumes that no trace read arrives while
capture runs (PRE or POST); the slave proof proves that the slave never sends one.

Proofs
------

============ ================================================ ==================== =====
sby job      unit(s) and parameters (task)                    properties           depth
============ ================================================ ==================== =====
sp_cfg_seq   ``sp_cfg_shadow`` and ``sp_trig_seq`` wired as   safe reconfiguration 2
             in the top level, defaults
sp_order     ``sp_chk_order``, OUTSTANDING/WR_TRACK 8/8       ordering checker     2
             (o8_w8, the defaults), 4/8 (o4_w8), 1/1 (o1_w1)
sp_gnt_lat   ``sp_chk_gnt_lat``, MAX_GNT_LAT 64 (max64, the   grant latency        2
             default), 1 (max1), 65535 (max65535)
sp_trace_buf ``sp_trace_buf``, TRACE_DEPTH 16 with AUTO_ARM 0 trace buffer         3
             (d16, behavioural array), 1024 with AUTO_ARM 1
             (d1024, the defaults, four macro banks), 32768
             with AUTO_ARM 1 (d32768)
sp_slave     ``sp_slave``, defaults                           slave port           6
============ ================================================ ==================== =====

The depth is the k of the k-induction that closes the proof.

A sixth job, ``sp_cover`` (one task per proof, at the default or the smallest parameters),
runs every cover statement of the property modules in cover mode and passes only when each
one is reached: a commit that lands on the sequencer's return from stage 2, a fire by the
last stage, a landing after a wait, a staged write refused by the lock; each ordering fault,
a response in its own read's grant cycle, an expectation from the oldest history entry, an
overflow without reuse, a read of the watched address expecting a write that the filter left
out, a checked response returning the newest write's data; a grant-latency fault and a
faulted wait going on; a window completed in a full ring, a post-trigger write into a full
ring, a read of the stopped ring; a slave response and a trace read. So no proof holds
because its reset or its contract leaves nothing to check. Covers are bounded by nature; the
proofs are not.

Safe reconfiguration (``sp_cfg_props``, ``sp_seq_props``)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Proved on the shadow and the sequencer together, the sequencer's ``idle_next`` feeding the
shadow as in ``survey_probe``:

* the active copy changes only at the end of a cycle whose ``idle_next`` is high, and only by
  a landing, which takes the staged copy of that cycle;
* the first cycle under a changed active copy is the idle state (stage 0, no partial count,
  no running timer), and ``idle_next`` is exactly "the next state is idle";
* a pending commit lands at the first ``idle_next`` (the end of that cycle); a landing
  needs ``idle_next``. With the previous rule this is the commit target: the new settings
  apply in the sequencer's next idle cycle itself (latency 0);
* the staged copy is locked while a commit is pending and in the COMMIT cycle;
* only a validated copy becomes active: the active copy always satisfies every commit rule
  of :doc:`shadow`, and so does a pending staged copy;
* pending flag, landing, staged and active copy equal those of the reference shadow, which
  follows the commands alone.

The sequencer's state invariants (one-hot and binary stage agree, the stage is in use, the
running flag, the count below the repeat count, the leave flag) are proved with them.

Ordering checker (``sp_order_props``)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The reference keeps, per id, an outstanding flag, an expectation flag and the expected word,
and a plain write history, newest first: a granted write enters it when ``raw_win_only`` is
clear, when the write has ``win_req``, or when its address already has an entry there. It
also keeps each read's address and the history age of the write behind its expectation.
Proved in every cycle: ``ORPHAN_RSP``, ``ID_REUSE``, ``OUTSTANDING_OVF`` and
``RAW_MISMATCH`` equal the reference's, computed by the rules of :doc:`checkers`; the
response's context for the first-fault record (tracked read hit, expectation, read address,
expected word, age) equals the reference's; the valid entries' tags are unique; the entries
hold exactly the outstanding ids, each with its id's address, expectation and age; the
history equals the reference history.

That reference follows the checker's own history rule, so a second set of properties is
stated against the requirement alone, with no history, filter or depth: the newest granted
write to an address since reset. The proof watches one address, a free value held for the
whole run (the tapped address of the reset step); it keeps whether a write to that address
has been granted since reset and the newest one's data, and per id whether its read was of
that address and that newest write at the read's grant. ``raw_win_only_i`` and ``win_req``
are free in every cycle, so every order of writes, reads and filter or window changes is
covered. Proved in every cycle:

* a read of the watched address granted with an expectation expects the newest write's data;
* the newest history entry of the watched address holds the newest write's data;
* every outstanding read of the watched address expects the newest write's data at its
  grant;
* a response to such a read that returns that data (any data, when no write to the address
  preceded the read) raises no ``RAW_MISMATCH``.

The four are inductive by themselves; they need none of the reference's properties. In the
benches the same four watch every address: the property module keeps the newest write of
each of the 65,536 addresses (ADDR_W 16). Each of the three tasks (o8_w8, o4_w8, o1_w1)
proves both sets at its table and history sizes.

Grant-latency checker (``sp_gnt_lat_props``)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The reference counts W, the consecutive cycles with ``req`` high and ``gnt`` low, stopping
at MAX_GNT_LAT + 1. Proved: the fault equals "waiting, W equals this cycle's limit, and this
wait has not faulted", so there is exactly one fault per wait that reaches the limit, in the
cycle it reaches it, and none in a wait that does not. The limit is a free input in every
cycle (it covers a commit changing it under a running wait, and every 16-bit value).

Trace buffer (``sp_trace_buf_props``)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The reference decides which E cycles are written from the capture-mode table of
:doc:`trace` and counts the records written since ARM, the P of the first fire and the
post-trigger records written since. Proved:

* a capture write and a readout read never meet on the RAM port: no read request in a cycle
  that writes a record; the RAM port after each cycle is exactly a write of that cycle's
  record at the write pointer, a read at the requested record's position, or no access;
* reset leaves the buffer in PRE with ``AUTO_ARM``, else in IDLE; ``eval`` is PRE or POST
  without an ARM or DISARM;
* valid count, write pointer and oldest position follow the records written since ARM;
* the trigger is placed by the first fire since ARM, never before it (IDLE, PRE);
* the trigger index stays below the valid count, and equals the newest index less the
  post-trigger records written;
* the pre- and post-trigger bookkeeping fits the ring: in POST, the post-trigger records
  written plus those still to go plus P make TRACE_DEPTH, with at least one to go; the
  trigger record is never overwritten.

Slave (``sp_slave_props``)
^^^^^^^^^^^^^^^^^^^^^^^^^^

The reference holds the accepted reads of the last four cycles. Proved: a response exactly
four cycles after each accepted read, with its id, so one per read and in order, and none
without a read; none while in reset; the grant low in reset and in the first cycle after it
and high from then on; a trace read is never sent while capture runs and never beyond the
valid count (the contract the trace-buffer proof assumes).

Parameters and why they cover the defaults
------------------------------------------

No width is reduced. ``ADDR_W``, ``DATA_W``, ``ID_W``, ``TRIG_STAGES`` and ``CNT_W`` size the
package's structs, so every proof runs at their default values (16, 32, 3, 4, 16): the
ordering checker is proved with all eight ids and 32-bit data, the sequencer with its four
stages and 16-bit counters.

The parameters a unit takes are proved at the default and at the ends of their range:
OUTSTANDING and WR_TRACK at 8/8, at 4/8 (a table smaller than the id space, where
``OUTSTANDING_OVF`` without ``ID_REUSE`` is reachable) and at 1/1; MAX_GNT_LAT at 1, 64 and
65535; TRACE_DEPTH at 16 (behavioural array), 1024 (the four macro banks) and 32768 with both
values of ``AUTO_ARM``. The shadow's limits enter only its commit rules, checked by the
reference at the default TRACE_DEPTH and MAX_GNT_LAT.

Run times
---------

Wall times of each task as sby reports them, with ``sby -j 2`` (two processes), over several
runs on a machine shared with other jobs: survey_probe's part of ``make formal`` took 78 s in
its last two runs (27 s to 70 s before the ordering checker's newest-write properties).

=============== ==================================================
job             wall time per task
=============== ==================================================
sp_cfg_seq      4 s to 8 s
sp_order        o8_w8 30 s to 37 s, o4_w8 22 s to 24 s, o1_w1 2 s to 5 s
sp_gnt_lat      1 s or less each
sp_trace_buf    d16 2 s or less, d1024 1 s to 2 s, d32768 2 s to 6 s
sp_slave        1 s to 2 s
sp_cover        cfg_seq 7 s to 20 s, order 2 s to 5 s, gnt_lat 1 s to 3 s,
                trace_buf 5 s to 15 s, slave 6 s to 13 s
=============== ==================================================

What the proofs do not cover
----------------------------

The record contents and the RAM's data, the comparators' match logic, the tap, the
request-stable checker, the status counters and registers and the top-level wiring other
than the shadow-sequencer pair are left to the benches (:doc:`verification`), where the
concurrent forms of all the properties above also run.
