Tap (``sp_tap``)
================

The tap registers the whole watched port and ``trig_i`` at every edge, with no logic in
front of the flops. Control flops (``req``, ``gnt``, ``rvalid``, ``trig_i``) reset to 0; data
flops (``we``, ``addr``, ``wdata``, ``id``, ``rdata``, response ``id``) are not reset, and
``we`` is only meaningful with ``req``.

Address window
--------------

One inclusive window ``[win_lo, win_hi]`` from the active configuration:

* ``win_req`` = ``win_lo <= addr && addr <= win_hi`` on the tapped address (whether or not
  ``req`` is high). ``win_lo > win_hi`` is an empty window; ``0 .. 2**ADDR_W-1`` is the full
  range (the reset value).
* The tap keeps one in-window bit per id (``2**ID_W`` bits, reset to 0). At a read's grant
  (tapped ``req && gnt && !we``) the bit of the read's ``id`` is written with that cycle's
  ``win_req``. The write lands at the end of the E cycle, so a response in the next cycle
  already sees it.
* ``win_rsp`` = the in-window bit of the tapped response ``id``, as it stood at the start of
  the cycle. A response therefore inherits its read's window bit even when the responses are
  out of order and even if a commit changed the window in between. A response in its own
  read's grant cycle sees the older bit.
* ``win`` = ``(req && win_req) || (rvalid && win_rsp)``: the cycle has in-window activity.

``win_req`` and ``win_rsp`` are formed every cycle, but mean something only with ``req`` and
``rvalid``; ``win`` is gated by both, so it never depends on an unreset data flop while its
qualifier is low.

A response's window bit is the bit of its id, whatever the checkers make of the response;
every read's grant writes the bit, tracked by the checkers or not (``OUTSTANDING_OVF``):

============================================= ==============================================
response                                      ``win_rsp``
============================================= ==============================================
to a read granted in an earlier cycle         that read's ``win_req`` at its grant
after ``ID_REUSE`` of its id                  the newer read's ``win_req`` (one bit per id)
in its own read's grant cycle                 the bit before that grant
orphan, id granted before                     the bit of the last read granted with that id
orphan, id never granted since reset          0
after a reset in operation                    0 until a read with that id is granted again
============================================= ==============================================

The tap record ``tap_t`` carries the registered port fields, ``ext_trig`` (the registered
``trig_i``) and the three window bits to every E-stage unit.
