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
saturating; cleared by ARM and by CLEAR), latches the timestamp of its E cycle into the
trigger timestamp, sets the record's trigger mark, and goes to the trace buffer. After a
fire the sequencer is idle and keeps evaluating while armed: later fires are marked and
counted, and the first fire after ARM places the capture window.

* **First cycle after arming.** The first E cycle with ``eval`` high is evaluated in full;
  a match there fires.
* **Software trigger.** The SW_TRIGGER command fires in its command cycle (the slave's S1
  cycle for that write) when ``eval`` is high, and returns the sequencer to stage 0. While
  disarmed it does nothing.
* **Disarmed.** A disarmed sequencer is idle and never fires.

Terminal flags
--------------

The repeat and timeout compares sit off the E-stage path: flops hold "the next match
leaves the stage" (``c == R-1`` for the next state) and "the next running cycle times out"
(``t == T-1`` and ``T != 0`` for the next state). They are computed from the next state and
``cfg_next``, the configuration that is active in the next cycle. The fire is
``eval && m && leave_flag && s == S-1`` or the software trigger.

Outputs for status and the record: the current stage ``s`` (a flop), the trigger count, the
trigger timestamp.
