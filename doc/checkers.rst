Checker bank (``sp_checker_bank``)
==================================

The bank instantiates one module per checker. Every checker is evaluated every E cycle on
the tap record; each reports a raw fault bit, and the bank ANDs it with its enable bit
``fault_en`` of the active configuration. The gated vector is the **fault vector** of the
cycle: it goes, in the same E cycle, to the trigger comparators and the trace record.
A disabled checker keeps tracking state (so enabling it later does not cause false faults),
it only stops reporting.

======= ===================== ===============================================================
bit     fault                 rule
======= ===================== ===============================================================
0       ``REQ_UNSTABLE``      a request pending in cycle N-1 is not presented in N with
                              ``req`` high and ``we``, ``addr``, ``id`` unchanged, and
                              ``wdata`` unchanged if it is a write
1       ``ORPHAN_RSP``        a response whose id is not outstanding at the start of the cycle
2       ``ID_REUSE``          a read granted with an id that stays outstanding through the
                              cycle (a response retiring the id in the same cycle frees it
                              first)
3       ``GNT_TIMEOUT``       a request still ungranted when its wait reaches the
                              grant-latency limit L
4       ``RAW_MISMATCH``      a read's response data differs from the data it was expected
                              to return
5       ``OUTSTANDING_OVF``   a read granted while OUTSTANDING reads stay outstanding through
                              the cycle
======= ===================== ===============================================================

Request-stable checker (``sp_chk_req_stable``)
----------------------------------------------

It keeps the last pending request (``req && !gnt``): a pending flag (reset 0) and ``we``,
``addr``, ``wdata``, ``id`` (not reset). In cycle N with the flag set, the fault is
``!req || we != we_prev || addr != addr_prev || id != id_prev || (we_prev && wdata !=
wdata_prev)``. After the check the flag and fields follow cycle N: a changed request that is
again ungranted becomes the new pending request. Write data changing under an ungranted read
is legal; under an ungranted write it is a fault.

Grant-latency checker (``sp_chk_gnt_lat``)
------------------------------------------

The wait count W is the number of consecutive cycles up to and including the current one
with ``req`` high and ``gnt`` low. It returns to 0 in a cycle without ``req`` and after a
grant. The checker does not look at the request's fields: a request that changes while
waiting is the request-stable checker's business.

The fault is raised in the cycle where ``req && !gnt`` and W reaches L, **once** per wait:
W equals L exactly then, and a wait that has faulted raises nothing more until it ends (a
grant or a cycle without ``req``). W stops counting at MAX_GNT_LAT + 1, above every legal L.
L is the ``gnt_limit`` of the cycle's own (active) configuration. Consequences, with the
request first presented in cycle 0:

* granted in cycle L-1 (L-1 ungranted cycles): no fault;
* granted in cycle L or later: one fault, in cycle L-1 (the L-th ungranted cycle);
* L = 1: any request not granted in its first cycle faults in that cycle.

A commit landing at the end of cycle X applies its L from cycle X+1, to a wait already
running as to a new one:

================================================= ==========================================
new L against the wait count W of cycle X+1       outcome for the running wait
================================================= ==========================================
W < L                                             faults when W reaches the new L
W = L                                             faults in X+1
W > L                                             no fault for this wait
the wait has already faulted                      no second fault, whatever the new L
================================================= ==========================================

Implementation. A flop holds the count the cycle would have if it waits (the previous W plus
one, from 1 after a grant or an idle cycle), so the E-stage fault is ``req && !gnt &&
!faulted && count == L``: an equality of two flops, evaluated in parallel with the other
checkers and shorter than the request-stable compare that feeds the same fault vector. It
reads neither ``cfg_next`` nor anything else that follows the cycle's commit decision, so it
is off the E stage's longest chain (fault vector, comparators, ``idle_next``, landing), and
it does not depend on the configuration at reset.

Outstanding-read table and ordering checker (``sp_chk_order``)
--------------------------------------------------------------

One table of OUTSTANDING entries, tagged by id, serves ``ORPHAN_RSP``, ``ID_REUSE``,
``OUTSTANDING_OVF`` and ``RAW_MISMATCH``. An entry holds: valid (reset 0), id tag, the read's
address (the tapped ``addr`` of its grant), "has expectation", the expected data word and the
**age** of the write that set the expectation (its position in the write history at the
read's grant: 0 is the newest granted write, WR_TRACK-1 the oldest kept; 0 when the read has
no expectation). No two valid entries have the same tag. The address and the age cost
OUTSTANDING x (ADDR_W + clog2(WR_TRACK)) flops; they feed only the first-fault record.

Write history. The address and data of the last WR_TRACK granted writes, in age order (valid
bits reset to 0). A granted write enters the history at the end of its E cycle, pushing out
the oldest. With ``raw_win_only`` set a write enters when it has ``win_req`` or when its
address already has an entry in the history; so the newest entry of an address is always the
newest granted write to it, whatever commits changed the filter since that entry came in. A
read granted in the cycle right after a write's grant already sees that write.

Per E cycle, for the tapped response (if ``rvalid``) and the tapped granted read (if
``req && gnt && !we``), with the table as it stood at the start of the cycle:

1. **Response.** The response id is compared with every valid entry's tag (one-hot hit).
   No hit: ``ORPHAN_RSP``. Hit: the entry retires at the end of the cycle; if it has an
   expectation, ``RAW_MISMATCH`` is raised when the tapped ``rdata`` differs from it. The
   data is compared with every entry's expectation in parallel and the one-hot hit selects
   the result.
2. **Grant of a read.** The history is searched: WR_TRACK parallel address compares and a
   newest-first priority select. A hit gives the expected word (the data of the newest
   granted write to that address still in the history); no hit means no expectation and the
   read is not checked.

   * If the id hits a valid entry that does not retire in this cycle: ``ID_REUSE``. The new
     read overwrites that entry (its expectation replaces the old one).
   * Otherwise, if no entry is free (free = not valid, or retiring in this cycle):
     ``OUTSTANDING_OVF``; the read is not tracked.
   * Otherwise the read takes the lowest-numbered free entry.
   * ``OUTSTANDING_OVF`` is also raised together with ``ID_REUSE`` when the table holds
     OUTSTANDING entries that do not retire in this cycle.

Corner cases, cycle-exact:

====================================================== ======================================
case                                                   outcome
====================================================== ======================================
id reused in the response's own cycle                  legal: the response frees it first
id reused the cycle after the response                 legal
response in its own read's grant cycle                 ``ORPHAN_RSP``; the read becomes
                                                       outstanding and its later response is
                                                       checked normally
read with several matching writes in the history       the newest one's data is expected
read whose matching write has left the history         no expectation, no check
write to the read's address granted after the read     the expectation is not changed: old
and before its response                                data passes, new data is
                                                       ``RAW_MISMATCH``
read granted the cycle after its write                 the write is in the history and checked
``wdata`` changes under an ungranted read              legal
``wdata`` changes under an ungranted write             ``REQ_UNSTABLE``
grant after L-1 ungranted cycles                       no ``GNT_TIMEOUT``
grant after L ungranted cycles                         one ``GNT_TIMEOUT``, at the L-th
                                                       ungranted cycle
response of a read that was not tracked                ``ORPHAN_RSP`` (the table never held it)
(``OUTSTANDING_OVF`` without ``ID_REUSE``)
two responses for one id after ``ID_REUSE``            the first retires the entry and is
                                                       checked against the newer read's
                                                       expectation; the second is
                                                       ``ORPHAN_RSP``
write granted while a read of its address waits        in the history before the read's grant:
ungranted                                              its data is expected
matching write pushed out of the history after the     the expectation, fixed at the grant,
read's grant                                           still holds
``raw_win_only`` or the window changed by a commit     the history keeps its entries; new
                                                       writes are filtered by the new setting,
                                                       but one whose address has an entry
                                                       still enters, so a read of that address
                                                       expects the newest write's data
commit changes L while a request waits                 see the grant-latency table above
reset in operation                                     table, history, pending request and wait
                                                       count cleared: responses of reads from
                                                       before the reset are ``ORPHAN_RSP``; a
                                                       request waiting across the reset is
                                                       counted from its first cycle after it
                                                       and is not compared with its cycle
                                                       before it
====================================================== ======================================

Status kept by the bank
-----------------------

* **Sticky bits**, one per fault, set by an enabled fault, cleared by writing one to its bit
  of ``REG_FAULT_STICKY`` or by the CLEAR command. A fault in the same cycle as the clear
  sets the bit again (the event is never lost).
* **Event counters**, one per fault, 16 bits, saturating at 0xFFFF, counting cycles in which
  the enabled fault is raised; cleared by CLEAR. A fault in the same cycle as a CLEAR
  counts after the clear: the counter restarts at 1.
* **First-fault record**: the context of the first cycle with any enabled fault since reset
  or the last CLEAR. A CLEAR in the same cycle as a fault keeps that fault's cycle as the new
  first. The record holds both channels' context of that cycle, whatever the fault, so a
  cycle with a request fault and a response fault keeps both; the fault vector says which
  fields belong to the fault.

  ================= ============================================================================
  field             content
  ================= ============================================================================
  valid, fault      set; the fault vector of the cycle
  time              the 64-bit time of the E cycle (:doc:`timebase`)
  req_id, addr      the tapped request's ``id`` and ``addr`` (the request channel, as tapped,
                    whether or not ``req`` is high): the context of REQ_UNSTABLE, ID_REUSE,
                    GNT_TIMEOUT and OUTSTANDING_OVF
  rsp_id            the tapped response ``id``
  rsp_valid         the tapped ``rvalid``
  rsp_hit           ``rvalid`` and the id hit a valid entry at the start of the cycle (the
                    response answered a tracked read; 0 for ORPHAN_RSP)
  rsp_exp           ``rsp_hit`` and that entry has an expectation
  rd_addr           the hit entry's read address when ``rsp_hit``, else 0
  rdata             the tapped ``rdata`` when ``rsp_valid``, else 0
  exp_data          the hit entry's expected word when ``rsp_exp``, else 0
  age               the hit entry's age when ``rsp_exp``, else 0
  ================= ============================================================================

  For the stale read the instrument hunts (RAW_MISMATCH) the record names the read's
  address and id, the data of the newest write to that address granted before the read (the
  expectation), the data the memory returned, and how far back in the history that write
  was. The entry fields are selected by the one-hot id hit, an AND-OR over the entries in
  parallel with the mismatch compare, and loaded only under the first-fault enable, so they
  add no logic behind the fault vector.
* ``fault_o`` is a flop: the OR of (sticky bits after this cycle's update) AND the
  ``fault_en`` of this cycle's active configuration. After a commit landing at the end of
  cycle X that disables a checker whose sticky bit is set, ``fault_o`` falls in cycle X+2;
  the sticky bit itself stays set.
