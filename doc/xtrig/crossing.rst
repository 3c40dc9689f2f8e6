Crossings, accounting and reset
===============================

Every crossing between ``clk_i`` and a port clock is one ``cmn_hs_cross``
(:doc:`../common/index`): a four-phase request/acknowledge handshake whose payload is held
stable in source flops while the request is up and is read by the destination only in the
cycle of its synchronized request. Every synchronizer flop is inside ``cmn_sync``. An
asynchronous port k has two crossings: *in* (port k to ``clk_i``, payload: event kinds and
merged count) and *out* (``clk_i`` to port k, one output per transfer). A same-clock port has
none.

Handshake
---------

Source side (request flop ``req``, payload flops, acknowledge synchronizer ``ack_s``):

* ``ready`` = ``req`` low and ``ack_s`` low and not ``clr`` (flops and a synchronous clear,
  so ``ready`` is known at the start of the cycle);
* a cycle with ``valid`` and ``ready`` launches: the payload flops take the data and ``req``
  rises at the edge ending that cycle (the launch edge);
* with ``req`` high, the first cycle with ``ack_s`` high lowers ``req`` at its end;
* with ``req`` low and ``ack_s`` high, the source waits; it is ready again once ``ack_s``
  is low. The payload flops change only at a launch, so they are stable from one launch edge
  until the destination has dropped its acknowledge.

Destination side (request synchronizer ``req_s``, acknowledge flop ``ack``):

* ``valid`` = ``req_s`` and not ``ack`` and not ``clr`` (all flops or synchronous);
* ``ack`` takes ``req_s`` at every edge (1 while ``clr``);
* ``data`` = payload AND ``valid``: zero outside the valid cycle, so a payload flop that is
  changing can never reach a destination flop.

A synchronizer output in cycle c is the input's value just before the edge that began cycle
c-1 (two edges). An edge of one clock that coincides with an edge of the other is taken as
seeing the value from before it.

::

   src clk   _|‾|_|‾|_|‾|_|‾|_|‾|_|‾|_|‾|_|‾|_|‾|_|‾|_|‾|_|‾|_|‾|_|‾|_
   valid     __/‾‾‾\________________________________________________
   req       ______/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\_______________________   launch edge L
   payload   ==X===A=========================================X=====   stable from L
   dst clk   __|‾‾|__|‾‾|__|‾‾|__|‾‾|__|‾‾|__|‾‾|__|‾‾|__|‾‾|__|‾‾|_
   req_s     ____________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\___________   2nd dst edge after L
   valid(d)  ____________________/‾‾‾‾‾\____________________________   one dst cycle: A read
   ack       __________________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\_____
   ack_s     ______________________________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\   2 src edges
   ready     ‾‾‾‾‾‾\_______________________________________________/‾   after ack_s low

Reset values: source ``req`` 0 and ``ack_s`` 1; destination ``req_s`` 1 and ``ack`` 1. Each
side assumes the other is mid-handshake, so after a reset of either side the source waits
until the destination has seen ``req`` low and dropped ``ack`` before it launches, and the
destination does not take a request that was up before its reset. A synchronous ``clr``
input on each side does the same as a reset of that side's protocol state (source: ``req``
low; destination: ``ack`` high, ``valid`` low), leaving its synchronizers running.

Port front end and merge (in crossing)
--------------------------------------

In port k's domain, cycle n (same-clock ports: ``clk_i``):

* in flops ``trig_q``, ``fault_q`` take the pins at every edge; ``trig_prev_q``,
  ``fault_prev_q`` take the in flops. All four reset to 0.
* ``evt[TRIG]`` = ``trig_q`` and not ``trig_prev_q``; likewise ``evt[FAULT]``. A pin high
  when the domain leaves reset is therefore an event (an edge from the reset value 0). A pin
  high in several consecutive cycles is one event: an instrument's ``trig_o`` pulses in two
  back-to-back cycles count once.

Same-clock port: ``evt`` is delivered in map stage n with merged count 0. Nothing merges.

Asynchronous port: two pending kind bits ``pend`` and an 8-bit merged count ``merged``
(both reset 0):

::

   kinds  = pend | evt
   dup    = pend & evt                      // an event of a kind already pending
   count  = min(255, merged + popcount(dup))
   if ready and kinds != 0:  launch {kinds, count};  pend <= 0;  merged <= 0
   else:                     pend <= kinds;          merged <= count

Accounting rule. An event of kind X of port k in port cycle n is *merged* if ``pend[X]`` is
set at the start of cycle n, and *delivered* otherwise. A delivered event travels as the X bit
of the transfer launched in the first cycle m >= n with ``ready``; a merged event is one unit
of that transfer's count. In the map stage of the transfer, bit X set delivers one event of
kind X of port k (to the in map, the log, the IN_TRIG / IN_FAULT counter and the first-event
time); the count is added to port k's IN_MERGED counter and written to the log entry. So for
every port, while no reset intervenes and no count saturates:

   events of kind TRIG + events of kind FAULT = delivered TRIG + delivered FAULT + sum of counts

and every event is exactly one of delivered and merged. A model decides it from ``ready``,
which follows from the handshake above and the clock edge times. A count of 255 means "255 or
more": the map stage raises fault MERGE_SAT and the port's accounting is no longer exact. At
the targeted clock ratios (1:4 to 4:1) one transfer round trip is below 40 port cycles, far
from the bound.

Output crossing (out)
---------------------

The output stage of an asynchronous port (:doc:`matrix`) runs in ``clk_i`` with one pending
bit ``opend`` (reset 0). In cycle m with an arrival ``arr`` (0 or 1):

::

   k   = opend | arr
   if ready and k:  launch;   OUT_FIRED += 1;  opend <= 0
   else:            opend <= k
   if opend and arr: OUT_MERGED += 1        // the pending output absorbs this one

The port end raises ``port_trig_o`` for the one port cycle after the transfer's valid cycle.

Reset
-----

Resets of a port k with PORT_ASYNC[k] set:

* Port domain reset ``prst_n[k]``: a ``cmn_sync`` in port k's clock, reset by ``rst_ni``
  AND ``port_rst_ni[k]``, whose D is the release flag ``rel`` below: it asserts at once with
  either reset and releases at the second port edge after ``rel`` is seen high. It resets
  every port-k flop: in flops, edge detect, pending kinds and count, the in crossing's source
  side, the out crossing's destination side, ``port_trig_o``.
* Release flag ``rel[k]``: a ``clk_i`` flop, reset by ``rst_ni`` AND the first synchronizer
  of the port-up chain below (so its reset asserts with the port reset and releases on
  ``clk_i``), set at the first ``clk_i`` edge that finds ``port_up[k]`` low. So the port
  domain leaves reset only once ``clr`` is in force at the ``clk_i`` end of both crossings,
  whatever the ratio of the clocks and the width of the reset pulse: the port side can never
  launch a transfer that the clear then takes as acknowledged unseen. The port domain leaves
  reset at the earliest at the second port edge after the third ``clk_i`` edge after
  ``port_rst_ni[k]`` rises.
* Port up in ``clk_i``: ``cmn_sync`` (D = 1, reset by ``port_rst_ni[k]``) then a second
  ``cmn_sync`` (reset by ``rst_ni``) give ``port_up[k]``, a synchronous level that goes low
  at the second ``clk_i`` edge after ``port_rst_ni[k]`` falls, stays low at least two
  cycles, and rises at the fourth ``clk_i`` edge after it rises (a reset pulse of any width
  is seen). ``clr`` = not ``port_up``: it clears the ``clk_i`` end of both crossings (in:
  destination ``clr``; out: source ``clr`` and ``opend``), discards port k's output requests
  and arrivals while it is high (:doc:`matrix`), and is STATUS ``PORT_UP``. The two flops of
  the first synchronizer and ``rel`` are the only ``clk_i`` flops a port reset resets
  asynchronously; no ``clk_i`` logic reads them but the second synchronizer and the port's
  reset synchronizer.

Exactly what happens to an event in flight when ``port_rst_ni[k]`` falls at time t (not on a
clock edge) while ``clk_i`` and the other ports run:

==================================================== ========================================
state at t                                           outcome
==================================================== ========================================
events pending in the front end (``pend``, merged    discarded: neither delivered nor merged,
count), not launched                                 counted nowhere
transfer launched at edge L < t, a ``clk_i`` edge    delivered once, in its normal map stage
in (L, t)                                            (which ends by the second ``clk_i`` edge
                                                     after t, before ``clr``)
transfer launched at L < t, no ``clk_i`` edge in     discarded
(L, t)
output whose ``port_trig_o`` rose at an edge before  delivered (the pulse may be cut by t)
t
output launched into the out crossing (counted in    discarded
OUT_FIRED) whose ``port_trig_o`` had not risen by t;
output pending in ``opend``; requests and arrivals
of port k while ``clr``
output launched into the out crossing after t and    discarded (counted in OUT_FIRED)
before ``clr`` rises
delay timer of port k's output                       cleared while ``clr``
events of port k after its domain leaves reset       as without a reset: the first launch
                                                     waits until the in crossing's
                                                     acknowledge is seen low, after ``clr``
==================================================== ========================================

The rows that turn on whether a ``clk_i`` edge falls between two instants are exact in
simulation, where an edge that coincides with another clock's edge sees the value from before
it. In silicon an instant within a synchronizer's capture window may go either way, so
software must not rely on the outcome of an event within a few tens of picoseconds of a
clock edge at a port reset; either outcome is one of the rows above, never both.

No crossing hangs: after the reset the source of each crossing waits for the destination's
acknowledge to fall, which it does as soon as the destination has seen the request low; no
transfer is taken twice, because a destination leaves reset (or ``clr``) with ``ack`` high
and takes a request only after seeing it low. The other ports, the map stage, the log and the
counters run on; port k's counters and first-event time keep their values.

A matrix reset (``rst_ni``) resets the whole ``clk_i`` domain and, through ``prst_n``, every
port domain: everything in flight is discarded, and accounting starts again after it.
A same-clock port has no reset of its own: ``rst_ni`` resets it.

Timing constraints
------------------

Each clock is its own clock, asynchronous to the others (``set_clock_groups -asynchronous
-allow_paths``: the paths stay in the timing graph so that their bounds apply). The crossing
paths are the request and acknowledge into the first synchronizer flop, the payload flops
through the AND with ``valid`` into the map stage, and a port reset into its bridge; each is
bounded by ``set_max_delay`` of one period of the destination clock, and their hold checks
are false paths (flow files).
