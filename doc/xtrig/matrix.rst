Map stage, inputs and outputs
=============================

Everything in this chapter runs on ``clk_i`` and uses the active configuration of the cycle
(:doc:`registers`). A COMMIT lands at the end of its S1 cycle t, so map stage t is evaluated
wholly under the old set and map stage t+1 wholly under the new one.

Map stage
---------

In map stage cycle n the delivered events are: ``trig_ev[k]``, ``fault_ev[k]`` (port k, from
its front end or in crossing), ``ext_ev[e]`` (external input e), ``sw[c]`` (software pulse of
channel c). Then, for channel c and output o:

::

   raw[c]  = OR over k of (trig_ev[k] & IN_TRIG[k][c]) | (fault_ev[k] & IN_FAULT[k][c])
           | OR over e of (ext_ev[e] & EXT_MAP[e][c])
           | sw[c]
   chan[c] = raw[c] & ~GATE[c]
   req[o]  = OR over c of (chan[c] & OUT_MAP[o][c])

A channel routed nowhere, an event routed to no channel and a gated channel are legal; the
event is still logged and counted. Outputs are numbered o = j for port j (0 to PORTS-1) and
o = 16 + e for external output e.

External inputs
---------------

``ext_i[e]`` goes through a ``cmn_sync`` (reset value 0); ``s`` is its output. A filter holds
the filtered level ``lvl`` and a counter ``cnt`` (both reset 0; 8 bits); F is EXT_FILTER:

::

   diff = (s != lvl)
   flip = diff & (cnt >= F)
   if flip:       lvl <= s;  cnt <= 0
   else if diff:  cnt <= cnt + 1
   else:          cnt <= 0
   ext_ev[e] (next cycle) <= flip & (s ? EXT_RISE[e] : EXT_FALL[e])

So a new level must be seen in F+1 consecutive cycles; shorter pulses are ignored. A pin high
when ``rst_ni`` is released gives a rising edge after the filter time. ``ext_ev`` is a flop:
its map stage is the cycle after the flip.

Software pulses
---------------

A write of SW_PULSE in S1 cycle t pulses the channels of its bits [CHANNELS-1:0] (higher bits
are ignored) in map stage t+1; the SW_TRIGGER command pulses every channel in map stage t+1.
Both pass the gate like any event, and a nonzero ``sw`` is an event of the log.

Outputs: one-shot, delay, output stage
--------------------------------------

Per output o, state: ``spent`` (one-shot used; reset 0), ``timer`` (8 bits; reset 0). In
cycle n, with ``busy`` = ``timer != 0`` and ``rearm`` the REARM command's S1 cycle:

=== ========================================================= ==================================
#   condition on ``req[o]`` in cycle n (first that holds)     outcome
=== ========================================================= ==================================
1   output of an async port whose ``port_up`` is low          discarded (counted nowhere)
2   ONESHOT[o] and ``spent`` and not ``rearm``                blocked (counted nowhere)
3   ``busy``                                                  merged: OUT_MERGED[o] += 1
4   DELAY[o] = 0                                              arrival in cycle n
5   otherwise                                                 ``timer <= DELAY[o]``: arrival in
                                                              cycle n + DELAY[o]
=== ========================================================= ==================================

In cases 4 and 5 the request is *launched*: with ONESHOT[o] set, ``spent`` is set at the end
of cycle n. The timer counts down by one each cycle; the cycle with ``timer = 1`` is the
arrival. So a second request while a delay runs (its arrival cycle included) is merged and
counted, never queued or restarted. A delay launched under one configuration completes as
launched even if a COMMIT changes DELAY or the maps meanwhile. REARM clears every ``spent``
at the end of its cycle and acts from its own cycle (rule 2); a launch with ONESHOT in the
REARM cycle wins: ``spent`` is 1 after it. The timer of an async port's
output is cleared while its ``port_up`` is low.

Output stage in the arrival cycle m:

* same-clock port j or external output: the output flop takes 1; ``port_trig_o[j]`` or
  ``ext_o[e]`` is high in cycle m+1; OUT_FIRED[o] += 1. Arrivals in consecutive cycles give a
  high level of that many cycles.
* async port j: the out crossing's pending logic (:doc:`crossing`); OUT_FIRED counts
  launches into the crossing, OUT_MERGED an arrival absorbed by the pending one.

For every output, while no reset intervenes: requests = blocked + discarded + OUT_FIRED +
OUT_MERGED + (launched and not yet arrived) + (pending). Counters saturate at 0xFFFF.

Configuration per cycle
-----------------------

The map stage, the one-shot, delay and output stage, the filters and the log read only the
active copy, which changes at one edge. A merged or blocked decision, a delay load and a
channel computation of one cycle therefore all use one set: the active copy is stable in
every cycle but at the edge ending a landing COMMIT's S1 cycle.
