Trigger sequencer (``sp_trig_seq``, ``sp_trig_cmp``)
====================================================

Comparator
----------

Each stage k has one comparator (``sp_trig_cmp``, combinational) over the tap record, the
fault vector and the registered ``trig_i``. Its fields, in ``cfg.stage[k]``:

================ ========= ============================================================
field            width     meaning
================ ========= ============================================================
``ctrl_mask``    7         care mask of the control bits
``ctrl_value``   7         required value of the cared control bits
``addr_mask``    ADDR_W    care mask of the tapped request address
``addr_value``   ADDR_W    required address bits
``data_mask``    DATA_W    care mask of the data word
``data_value``   DATA_W    required data bits
``id_mask``      ID_W      care mask of the id
``id_value``     ID_W      required id bits
``rsp_sel``      1         0: data is ``wdata`` and id the request id; 1: data is ``rdata``
                           and id the response id
``fault_mask``   6         0: no fault term; else the term needs one selected fault set
``invert``       1         the stage matches when the terms do **not** all hold
``consecutive``  1         a non-matching cycle restarts the stage's repeat count
``repeat_count`` CNT_W     matching cycles needed to leave the stage; 0 counts as 1
``timeout``      CNT_W     cycles allowed in the stage; 0 disables the timeout
================ ========= ============================================================

Control bits: 0 ``req``, 1 ``we``, 2 ``gnt``, 3 ``rvalid``, 4 handshake (``req && gnt``),
5 ``win`` (the tap's combined window bit), 6 ``trig_i`` (registered).

::

   terms = ((ctrl ^ ctrl_value) & ctrl_mask) == 0
         && ((addr ^ addr_value) & addr_mask) == 0
         && ((data ^ data_value) & data_mask) == 0
         && ((id ^ id_value) & id_mask) == 0
         && (fault_mask == 0 || (fault & fault_mask) != 0)
   match = terms ^ invert

A stage with every mask zero matches every cycle (or none, inverted).

Sequencer state and cycle update
--------------------------------

State: current stage ``s`` (reset 0), repeat count ``c`` (matches counted in the stage),
timer ``t`` (cycles spent in the stage while it runs). ``S`` = ``stage_count`` (1..TRIG_STAGES,
checked at commit), ``R = max(repeat_count[s], 1)``, ``T = timeout[s]``.

The sequencer is **idle** when ``s == 0 && c == 0``; then no timer runs. The timer **runs**
when ``s > 0`` or ``c > 0``. ``eval`` is high in a cycle where capture is armed (PRE or
POST) and no ARM or DISARM command acts (see :doc:`trace`). Each E cycle::

   m = match[s]                                   # the current stage's comparator
   if not eval:                 next = idle; fire = 0
   elif sw_trigger:             next = idle; fire = 1
   elif m and c == R-1:         # the stage is left
       if s == S-1:             next = idle; fire = 1
       else:                    next = (s+1, c=0, t=0)
   elif running and T != 0 and t == T-1:
                                next = idle                  # timeout: back to stage 0
   else:
       c' = c+1 if m else (0 if consecutive[s] else c)
       t' = t+1 if running else 0
       if s == 0 and c' == 0:   next = idle
       else:                    next = (s, c', t')

``idle_next`` is "next is idle". Leaving a stage wins over its timeout in the same cycle;
a match that does not leave loses to the timeout. Stage 0's timer starts after its first
match: a stage-0 partial count is dropped T cycles after it began. A stage k > 0 entered at
the end of cycle x may spend cycles x+1 .. x+T; at the end of x+T it returns to stage 0.

Fire
----

A fire pulses ``trig_o`` (a flop, in the W cycle), adds one to the trigger counter (16 bits,
saturating; cleared by ARM and by CLEAR), latches the 64-bit time of its E cycle into the
trigger time (kept across ARM and CLEAR), sets the record's trigger mark, and goes to the trace buffer. After a
fire the sequencer is idle and keeps evaluating while armed: later fires are marked and
counted, and the first fire after ARM places the capture window.

* **First cycle after arming.** The first E cycle with ``eval`` high is evaluated in full;
  a match there fires.
* **Software trigger.** The SW_TRIGGER command fires in its command cycle (the slave's S1
  cycle for that write) when ``eval`` is high, and returns the sequencer to stage 0. While
  disarmed it does nothing.
* **Disarmed.** A disarmed sequencer is idle and never fires.

Repeat count and timeout encodings
----------------------------------

============ ============================================================================
field value  behaviour
============ ============================================================================
repeat 0, 1  ``R = 1``: the first matching cycle leaves the stage (0 is not "never")
repeat n     ``R = n``: the n-th matching cycle in the stage leaves it; up to 65535 at
             ``CNT_W = 16``. Without ``consecutive`` the matches need not be adjacent
timeout 0    no timeout: the stage waits for its matches for ever (only DISARM, ARM,
             SW_TRIGGER or reset leave it)
timeout 1    a stage k > 0 has exactly its first cycle to match; a stage-0 partial count
             has one more cycle, the one after the match that began it
timeout T    a stage k > 0 entered at the end of x has cycles x+1 .. x+T; a stage-0 count
             begun by a match in x has x+1 .. x+T; the timer counts every cycle, match
             or not
============ ============================================================================

A stage whose count cannot be reached within its timeout (``R > T``) is accepted at
commit: it simply never leaves, as programmed. Stages at and above ``stage_count`` are
ignored; their fields are kept and read back. With ``consecutive`` set, a non-matching cycle
returns the count to 0 and the timer keeps running (stage k > 0), or, in stage 0, returns
the sequencer to idle (the partial count and its timer are dropped).

Idle and ``idle_next``
----------------------

*Idle* is exactly ``s == 0 && c == 0``; the timer is 0 and does not run. Stage 0 with a
partial count is not idle. ``idle_next`` is high in an E cycle when the state after the
cycle is idle, that is in every cycle with ``eval`` low, with a fire (by the last stage or
by SW_TRIGGER), with a timeout, with a consecutive restart in stage 0, and in stage-0
cycles that leave the count at 0 (an idle cycle with no match). It is low when the cycle
advances to a stage k > 0, stays in a stage k > 0, or leaves a nonzero count in stage 0.
A pending commit lands at the end of the first cycle with ``idle_next`` high (see
:doc:`shadow`).

Commands and events in the same cycle
-------------------------------------

The slave issues at most one command per cycle; the table also fixes the combinations the
unit allows.

=============================== ==========================================================
case                            outcome
=============================== ==========================================================
SW_TRIGGER, disarmed            nothing: no fire, no count
SW_TRIGGER, armed               fires at once from any stage and count; idle after; a
                                match in the same cycle adds nothing (one fire)
SW_TRIGGER with ARM or DISARM   nothing (the command cycle is not evaluated)
ARM or DISARM mid-sequence      the cycle is not evaluated and returns to idle; a match
                                or a due fire in it is dropped
fire with CLEAR                 the counter restarts at 1: the fire counts after the clear
fire and a landing              the fire is evaluated under the old settings, the next
                                cycle under the new, from idle
several fires in one arming     each fires, pulses ``trig_o``, counts and updates the
                                trigger timestamp; the first one places the window
match and timeout, leaving      leaving wins: advance, or fire from the last stage
match and timeout, not leaving  the timeout wins: back to idle, the match is not counted
trigger counter at 0xFFFF       it holds; ``trig_o`` still pulses and the timestamp still
                                follows every fire
=============================== ==========================================================

Terminal flags
--------------

The repeat and timeout compares sit off the E-stage path: flops hold "the next match
leaves the stage" (``c == R-1``) and "the next running cycle times out" (``t == T-1`` and
``T != 0``), computed in the previous cycle from the next state and the active settings.
The flags are kept only for running states. An idle state has ``c == 0`` and no timer, so
its leave condition is ``R == 1`` of stage 0, decoded from the active copy's flops in that
cycle, and no timeout can be due. So no flag is computed from ``cfg_next``: the first cycle
after a landing is idle and reads every setting from the new active copy, and every state
after it is computed under that one copy. A running state never meets a landing, because a
landing needs ``idle_next``.

Every outcome of a cycle (fire, ``idle_next``, advance) is formed for both values of the
current stage's match from flops and commands, and the match selects, so each is one mux
behind the comparators. Inside a comparator the fault term is last: the match is formed
for "a selected fault is set" and for "none is", and the fault vector selects. So the E
stage's longest chain, fault vector → comparator → current-stage select → ``idle_next`` →
shadow landing, holds after the fault vector only an AND-OR of the fault mask, the
comparator's select, the one-hot stage select and the ``idle_next`` select.

The fire is ``eval && (sw_trigger || m && leave && s == S-1)``.

Outputs for status and the record: the current stage ``s`` (a flop), the trigger count, the
trigger timestamp.

Parameters
----------

``TRIG_STAGES`` (1..15, ``stage_count`` being a 4-bit field) and ``CNT_W`` size ``cfg_t``
through ``SP_TRIG_STAGES`` and ``SP_CNT_W`` of the package; an instance must use the
package values, and elaboration stops otherwise. With ``TRIG_STAGES = 1`` the stage field
of the record and status is one bit wide and always 0.
