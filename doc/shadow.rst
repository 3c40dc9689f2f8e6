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
cycle, else the active copy. Units that precompute flags use it.

Lock and cancel
---------------

While a commit is pending the staged copy is locked: staged writes are dropped (the slave
logs them as ``WR_STAGED_LOCKED``). A COMMIT while pending changes nothing. CANCEL drops a
pending commit (state CANCELLED); in its cycle the pending commit does not land. CANCEL
without a pending commit changes nothing.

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

The reason code holds the reason of the last rejection until the next COMMIT.

Timing of a commit while stage 2 is matched
-------------------------------------------

::

   cycle          C      C+1    ...   F      F+1
   sequencer      s=2    s=2          s=2    s=0 (idle)
   COMMIT         █                                         command cycle, valid: pending
   idle_next      0      0            1                     fire or timeout in F
   active         old    old          old    new            lands at the end of F
