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

The tap record ``tap_t`` carries the registered port fields, ``ext_trig`` (the registered
``trig_i``) and the three window bits to every E-stage unit.
