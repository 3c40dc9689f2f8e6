Configuration shadow (``sp_cfg_shadow``)
========================================

``sp_cfg_shadow`` holds the one configuration struct ``cfg_t`` twice: the **staged** copy,
written by software through the slave, and the **active** copy, which every unit reads. Both
reset to ``sp_cfg_default(MAX_GNT_LAT, TRACE_DEPTH)`` (see :doc:`registers`). Nothing else in
the block carries settings.

Commit
------

The COMMIT command validates the staged copy in its command cycle. The checks, in reason
code order (the lowest failing code is reported):

====== ============================== ===============================================
code   reason                         rule
====== ============================== ===============================================
1      ``PRE_ABOVE_DEPTH``            ``pre_count > TRACE_DEPTH``
2      ``STAGES_ZERO``                ``stage_count == 0``
3      ``STAGES_ABOVE_MAX``           ``stage_count > TRIG_STAGES``
4      ``GNT_LIMIT_ZERO``             ``gnt_limit == 0``
5      ``GNT_LIMIT_ABOVE_MAX``        ``gnt_limit > MAX_GNT_LAT``
6      ``CAPTURE_MODE_BAD``           ``capture_mode == 3``
====== ============================== ===============================================

* **Invalid:** rejected. The commit state becomes REJECTED with the reason code, the sticky
  reject error is set (cleared by CLEAR), the COMMIT_REJECTED interrupt cause is raised. The
  active copy is unchanged; the staged copy keeps what software wrote.
* **Valid:** the commit is pending. It **lands** at the end of the first cycle whose
  ``idle_next`` is high, the command cycle itself included. All fields of the active copy
  change at that one edge, so the next E cycle is the first under the new settings, and it
  starts from the idle state. The commit state becomes LANDED, the landed-commit counter
  (16 bits, saturating, cleared by CLEAR) counts, the COMMIT_LANDED cause is raised.

A disarmed sequencer is idle, so a commit while disarmed lands in its command cycle.

``cfg_next`` is the configuration active in the next cycle: the staged copy in a landing
cycle, else the active copy. No unit's logic reads it and no other unit has a port for it:
the assertions that check the landing rule against it sit where both copies are visible, in
the shadow and at the top.

``idle_next`` is the latest signal of the E stage (it follows the fault vector through the
comparators), while whether a commit is ready to land is known from flops and commands
early in the cycle. So the shadow first forms the copy that would be active after an
``idle_next`` cycle (the staged copy when a commit is ready, else the active copy), and
``idle_next`` only selects it, into the active copy's flops and into ``cfg_next``. The
active copy therefore changes, by construction, only at the end of an ``idle_next`` cycle.

Lock and cancel
---------------

While a commit is pending the staged copy is locked: staged writes are dropped (the slave
logs them as ``WR_STAGED_LOCKED``). A COMMIT while pending changes nothing. CANCEL drops a
pending commit (state CANCELLED); in its cycle the pending commit does not land. CANCEL
without a pending commit changes nothing.

Commands in the same cycle
--------------------------

Each command acts on the state at the start of its cycle. The slave issues at most one
command or staged write per cycle; the table also fixes the combinations the unit allows.

=============================== ==========================================================
case                            outcome
=============================== ==========================================================
COMMIT while pending            nothing: the pending commit stays, the reason stays NONE
COMMIT with CANCEL, not pending the COMMIT acts (validated; lands, pends or is rejected);
                                the CANCEL finds nothing to cancel
COMMIT with CANCEL, pending     the CANCEL acts (CANCELLED, no landing); the COMMIT is
                                ignored as a COMMIT while pending
staged write with COMMIT        dropped, whatever the outcome of the COMMIT: the lock
                                starts with the COMMIT cycle, so the copy that lands is
                                the copy validated
staged write with CANCEL        dropped (the commit is pending at the start of the cycle)
staged write in a landing cycle dropped (the lock holds to the landing edge)
CLEAR with a landing            the landed-commit counter restarts at 1
CLEAR with a rejection          the reject error stays set
valid COMMIT, ``idle_next``     lands at the end of its command cycle: state LANDED,
                                reason NONE, no cycle in PENDING
=============================== ==========================================================

Commit status
-------------

========== ================================================
state      meaning
========== ================================================
NONE       no commit since reset
PENDING    valid, waiting for the sequencer's idle point
LANDED     the last commit landed
REJECTED   the last commit was rejected; the reason code says why
CANCELLED  the last pending commit was cancelled
========== ================================================

The reason code holds the reason of the last rejection until the next COMMIT: it is
nonzero exactly while the state is REJECTED. CLEAR clears the reject error and the
landed-commit counter, not the state or the reason.

Parameters
----------

The shadow's limits are the instance's ``TRACE_DEPTH`` (1..65535, the range of the 16-bit
``pre_count``), ``TRIG_STAGES`` (1..15, the range of the 4-bit ``stage_count``; it must
also equal the package's ``SP_TRIG_STAGES``, which sizes ``cfg_t``) and ``MAX_GNT_LAT``
(1..65535, the range of the 16-bit ``gnt_limit``). Elaboration stops outside them. The
reset configuration is valid under every legal parameter set.

Timing of a commit while stage 2 is matched
-------------------------------------------

::

   cycle          C      C+1    ...   F      F+1
   sequencer      s=2    s=2          s=2    s=0 (idle)
   COMMIT         █                                         command cycle, valid: pending
   idle_next      0      0            1                     fire or timeout in F
   active         old    old          old    new            lands at the end of F
