Errors, interrupts and reset
============================

=========================================================== ===================================
case                                                        response
=========================================================== ===================================
any fault on the watched port                               an event: fault vector bit, record,
                                                            sticky bit, counter, first-fault
                                                            record, ``fault_o``, comparator
                                                            term, interrupt cause. Never a stall
slave read of an unmapped address                           error response, logged
slave read of the trace window in PRE or POST               error response, logged
slave read of a trace record at or beyond the valid count   error response, logged
slave write to an unmapped address                          dropped, logged
slave write to a read-only address                          dropped, logged
staged write while a commit is pending                      dropped, logged
command write with an unknown code                          dropped, logged
COMMIT of an invalid staged configuration                   rejected with a reason code; the
                                                            active copy is unchanged
reset in operation                                          see below
=========================================================== ===================================

Logged: the slave error log keeps the cause and address of the first error since reset or
CLEAR and counts every error (16 bits, saturating); each logged error raises the
SLAVE_ERROR interrupt cause.

A slave read is answered with an error or with data, never both; the cause of a read is
decided in its S1 cycle from the state at the start of that cycle (a trace read sees the
capture state of its S1 cycle). A command write with a good code never logs an error, even
when it changes nothing (DISARM in IDLE or DONE, CANCEL with no pending commit).

``fault_o`` is the status pin: a flop, high while any sticky fault bit with its enable set is
set. ``irq_o`` is a flop, high while any enabled interrupt cause is pending.

Reset in operation
------------------

Asserting ``rst_ni`` at any time returns every control flop to its reset value at once:
capture state (IDLE, or PRE with ``AUTO_ARM``), pointers and counts, sequencer, both
configuration copies, commit state, sticky bits, counters, first-fault record, interrupt
state, slave pipeline, error log. Data flops and the ring's contents are not reset and are
not trusted afterwards (the valid count is 0). Reads outstanding on the watched port before
the reset are unknown to the checkers after it: their responses are flagged ``ORPHAN_RSP``.
Slave reads in flight get no response, and the slave's grant is low in the first cycle
after reset. The trace RAM's access enables are reset, so no write or read reaches the ring
after a reset by chance; an access presented in the cycle in which the reset is asserted is
lost with it.
