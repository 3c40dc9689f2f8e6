Overview
========

Block diagram
-------------

::

   mon_req_i ─┐                                     ┌─────────────────────┐
   mon_gnt_i ─┼─► TAP ─── tap record (T) ─────────┬─►│ CHECKER BANK        │── fault vector ──┐
   mon_rsp_i ─┤   flops only, window bits         │  │ stable, orphan,     │                  │
   trig_i ────┘                                   │  │ reuse, overflow,    │                  │
                                                  │  │ grant latency, RAW  │                  │
                                                  │  └─────────────────────┘                  │
                                                  ▼                                           ▼
                                    ┌─────────────────────────┐  fire, stage  ┌───────────────────────┐
                                    │ TRIGGER SEQUENCER       │──────────────►│ TRACE BUFFER          │
                                    │ TRIG_STAGES comparators │◄── eval ──────│ IDLE/PRE/POST/DONE    │
                                    │ repeat, timeout         │               │ ring: 4 x fakeram     │
                                    └─────────────────────────┘               │ 256 x 128             │
                                             │ idle_next                      └───────────────────────┘
                                             ▼                                           ▲ readout
   slv_req_i ─► ┌───────────┐ staged writes ┌────────────────────┐                       │
   slv_gnt_o ◄─ │ SLAVE     │──────────────►│ CONFIG SHADOW      │── active ────────► all units
   slv_rsp_o ◄─ │ registers │◄── status ────│ staged + active    │
                │ readout   │◄──────────────┴────────────────────┴───────────────────────┘
                └───────────┘
   trig_o, fault_o, irq_o ◄── flops

One clock, ``clk_i``, shared with the watched port: 500 MHz on ASAP7 (2000 ps), no clock
domain crossing. One reset, ``rst_ni``, active low, asserted asynchronously; the integrator
deasserts it synchronously to ``clk_i`` and holds it low across at least one rising edge of
``clk_i``. Every watched-port input and ``trig_i`` lands in a
flop with no logic in front of it, and every output is driven by a flop, so there is no
combinational path from an input port to an output port. The instrument only observes the
watched port: all its signals are inputs, so nothing it does can stall or alter the port.

Beside the units sits the 64-bit time base ``cmn_timebase`` (:doc:`timebase`), a common piece
of the project: every time the block reports (record timestamps, trigger time, first-fault
time, slave error time, ``REG_TIMESTAMP``) is read from it.

Top-level ports
---------------

============== ==== ============= =======================================================
port           dir  type          meaning
============== ==== ============= =======================================================
``clk_i``      in   logic         clock
``rst_ni``     in   logic         active-low asynchronous reset
``mon_req_i``  in   mon_req_t     watched request: ``req``, ``we``, ``addr``, ``wdata``, ``id``
``mon_gnt_i``  in   logic         watched grant
``mon_rsp_i``  in   mon_rsp_t     watched response: ``rvalid``, ``rdata``, ``id``
``slv_req_i``  in   slv_req_t     slave request: ``req``, ``we``, ``addr``, ``wdata``, ``id``
``slv_gnt_o``  out  logic         slave grant
``slv_rsp_o``  out  slv_rsp_t     slave response: ``rvalid``, ``rdata``, ``id``, ``err``
``trig_i``     in   logic         external trigger, synchronous to ``clk_i``, a comparator term
``trig_o``     out  logic         one-cycle pulse at every trigger fire
``fault_o``    out  logic         level: an enabled checker's sticky fault bit is set
``irq_o``      out  logic         level: an enabled interrupt cause is pending
============== ==== ============= =======================================================

Parameters
----------

=============== ======= =============================================================
parameter       default meaning
=============== ======= =============================================================
``ADDR_W``      16      address bits of both ports
``DATA_W``      32      data bits of both ports
``ID_W``        3       id bits of both ports
``OUTSTANDING`` 8       reads the checkers track at once
``WR_TRACK``    8       granted writes kept in the ordering checker's history
``TRACE_DEPTH`` 1024    records in the trace ring
``TRIG_STAGES`` 4       trigger sequencer stages
``MAX_GNT_LAT`` 64      largest grant-latency limit software may set
``CNT_W``       16      repeat and timeout counter width
``AUTO_ARM``    1       leave reset armed with the reset configuration
``mon_req_t``   pkg     watched request struct (type parameter)
``mon_rsp_t``   pkg     watched response struct (type parameter)
``slv_req_t``   pkg     slave request struct (type parameter)
``slv_rsp_t``   pkg     slave response struct (type parameter)
=============== ======= =============================================================

The package ``survey_probe_pkg`` holds the defaults (``SP_ADDR_W`` and so on), the port
structs at the default widths, the one configuration struct ``cfg_t``, the fault codes, the
trace record ``rec_t``, the status bundles that pass between units and the register map.

Legality, checked at elaboration (a failed check stops elaboration with a message):

* ``TRACE_DEPTH`` is a power of two, 16 to 32768, and the trace window fits the slave's
  address space (below): with the default ``ADDR_W = 16`` that caps it at 8192.
* ``1 <= OUTSTANDING <= 2**ID_W``, ``1 <= WR_TRACK <= 256``, ``1 <= MAX_GNT_LAT <= 65535``.
* ``ADDR_W``, ``DATA_W``, ``ID_W``, ``TRIG_STAGES`` and ``CNT_W`` equal the package's
  ``SP_`` values, because they size ``cfg_t`` and ``rec_t``. An instance with other widths
  edits those package constants; the package then satisfies the remaining rules:
  ``1 <= TRIG_STAGES <= 15``, ``ID_W <= 8``, ``DATA_W >= 32``, ``ADDR_W <= 32``, and the
  trace window fits the slave's address space (``2 * trace base <= 2**ADDR_W``).
* Each port struct type has the fields named above with the widths of the parameters
  (``$bits`` of each field is compared with ``ADDR_W``, ``DATA_W`` and ``ID_W``).

Non-default ``OUTSTANDING``, ``WR_TRACK``, ``TRACE_DEPTH``, ``MAX_GNT_LAT`` and ``AUTO_ARM``
need no package change. The unit benches use small values of ``TRACE_DEPTH`` this way.

What the package's fixed ``cfg_t`` and ``rec_t`` imply for other parameter sets:

* ``pre_count``, ``gnt_limit`` and the status positions are 16-bit fields, so TRACE_DEPTH and
  MAX_GNT_LAT stay within the limits above whatever ``ADDR_W`` is.
* ``stage_count`` is a 4-bit field, hence ``TRIG_STAGES <= 15``.
* The record is 128 bits only at the default widths. With another width the ring is a
  behavioural array (there is no macro of that width), and elaboration stops when it would
  exceed the 4096 bits the layout flow accepts. At the default widths every legal
  TRACE_DEPTH maps (see :doc:`trace`).
* ``WR_TRACK <= 256``: the first-fault record's history age is an 8-bit register field.
* The parameter registers report ``OUTSTANDING``, ``WR_TRACK``, ``TRIG_STAGES`` and
  ``RECORD_WORDS`` in 8-bit fields, truncated (``OUTSTANDING = 256`` with ``ID_W = 8`` reads
  0).
