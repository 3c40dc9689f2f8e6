Port protocols
==============

Watched port, as the checkers see it
------------------------------------

The watched port is a request/grant port with posted writes and out-of-order read responses.
All terms below are per rising edge of ``clk_i``; "cycle N" is the cycle in which values are
on the pins.

* **Request.** ``req`` high presents a request made of ``we``, ``addr``, ``wdata`` and ``id``.
* **Grant.** The request is granted in a cycle with ``req && gnt`` (the handshake). ``gnt``
  without ``req`` is legal and means nothing.
* **Pending.** A request presented and not granted is pending; it must come back in the next
  cycle unchanged (``REQ_UNSTABLE``). ``wdata`` of a read is not part of the request.
* **Writes are posted.** A write completes at its grant and gets no response.
* **Reads.** Each granted read gets exactly one response: a cycle with ``rvalid`` high and
  the read's ``id`` on the response ``id``. Responses come back in any order, at the earliest
  in the cycle after the grant.
* **Outstanding.** A read is outstanding from the end of its grant cycle to the end of its
  response cycle. "Outstanding at the start of cycle N" means granted in a cycle before N and
  not yet answered in a cycle before N. A response in its own read's grant cycle answers
  nothing (``ORPHAN_RSP``), because that read was not outstanding at the start of the cycle.
* One request channel, so at most one grant per cycle; one response channel, so at most one
  response per cycle. A request and a response may share a cycle.

::

   cycle      0     1     2     3     4     5     6
   clk      _/‾\_/‾\_/‾\_/‾\_/‾\_/‾\_/‾\_/‾\_
   req      __/‾‾‾‾‾‾‾‾‾‾‾\_____/‾‾‾‾‾\_________   read A (id 2) waits in 1, granted in 2;
   we       ______________________/‾‾‾‾‾\_______   write B granted in 4
   gnt      ________/‾‾‾‾‾\_____/‾‾‾‾‾\_________
   rvalid   ____________________________/‾‾\____   response to A in 5 (id 2)
            │ A pending │ A granted │ B granted │ A answered

Slave port
----------

The slave uses the same request/grant protocol, word-addressed: ``addr`` selects a 32-bit
register or a trace word (``DATA_W`` bits, registers zero-extended).

* ``slv_gnt_o`` comes from a flop. It is low in reset and in the first cycle after reset
  (the cycle in which ``rst_ni`` is released, up to the first clock edge with ``rst_ni``
  high), and high from the next cycle on: the slave takes one request per cycle and never
  back-pressures. A request presented while the grant is low is not accepted.
* The slave registers ``slv_req_i`` at every edge; a request is accepted in a cycle with
  ``req && gnt``.
* Writes are posted: no response. Their side effects take place at the end of the cycle
  after the handshake (the slave's decode cycle S1).
* Every read gets exactly one response, in request order, with the request's ``id``, with
  ``rvalid`` high in the **fourth cycle after the handshake cycle** (read latency 4). An
  error response has ``err`` set and ``rdata`` zero. All other response fields are zero
  when ``rvalid`` is low. The response flops are reset, so the response is zero from reset.
* A reset drops reads in flight: they get no response, so ``rst_ni`` is asserted only while
  the slave's master is reset with it or has no read outstanding to the slave. A trace read
  accepted before an ARM is answered as if there were no ARM (its S1 cycle comes before the
  ARM's); one accepted in the ARM's S1 cycle sees PRE in its own S1 cycle and gets
  ``RD_TRACE_RUNNING``, as does any later one whose S1 cycle sees PRE or POST (see
  :doc:`trace`).

::

   cycle        R     R+1    R+2     R+3   R+4
   req/gnt    ‾‾‾‾‾‾\_________________________   read accepted in R
   stage       S0 in  S1     S2      S3    out
               flops  decode select  word  rvalid, rdata, id, err from flops
                     (trace: RAM input flops loaded at the end of R+1,
                      the macro is clocked at the end of R+2, its data is used in R+3)

Register reads follow the same pipeline, so every read has the same latency and responses
stay in order. The value is taken in S1: the fixed register and the configuration word are
each selected and registered there, and S2 picks one of the two, so the read multiplexer is
split over two stages.
