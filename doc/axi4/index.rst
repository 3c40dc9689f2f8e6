AXI4 protocol checker bank (``axi4_checker``)
=============================================

A companion block of survey-probe, usable alone. It watches one AXI4 interface, all five
channels (AW, W, B, AR, R), and checks the protocol rules of the AMBA AXI protocol
specification ("AMBA AXI and ACE Protocol Specification", the AXI4 chapters of
Part A), each rule its own fault code. It shares with survey_probe only the common pieces
(:doc:`../common/index`).

.. toctree::
   :maxdepth: 2

   rules
   trackers
   status
   registers
   verification

Block diagram
-------------

::

   aw/w/b/ar/r ──┐                ┌─► HANDSHAKE x5 ──────────────┐ fault
   *valid/*ready ┼─► TAP (T) ─────┼─► ADDRESS AW, AR ────────────┤ vector,  ┌──────────┐
   aresetn_i ────┤   flops only   ├─► WRITE TRACKER (AW, W, B) ──┼─ context ┤ E/W regs ├─► trig_o
   trig_i ───────┘                └─► READ TRACKER (AR, R) ──────┘ (E)      └────┬─────┘
                                         │ handshakes, strobe summary            │ (W)
                                         ▼                              STATUS (sticky, counters,
                                   HISTORY RING (W) ◄── freeze          first violation) ─► fault_o
   slv_req_i ─► SLAVE (common register front end) ◄──► CONFIG (staged + active, validated COMMIT)
   slv_gnt_o ◄─ slv_rsp_o                          ◄── status, history readout, time base ─► irq_o

One clock ``clk_i``, the watched interface's ACLK, 500 MHz on ASAP7 at WC and BC. The block's
own reset ``rst_ni`` is active low and asynchronous; the watched interface's reset ARESETn is
an observed input (``aresetn_i``), tapped like every other watched signal. Every watched
input lands in a tap flop with no logic in front of it; every output leaves a flop; the block
only observes the interface and can never stall or alter it.

Top-level ports
---------------

================ ==== ========== ========================================================
port             dir  type       meaning
================ ==== ========== ========================================================
``clk_i``        in   logic      ACLK of the watched interface
``rst_ni``       in   logic      the block's active-low asynchronous reset
``aresetn_i``    in   logic      watched ARESETn (observed, active low)
``aw_i``         in   aw_chan_t  AW payload: ``id``, ``addr``, ``len``, ``size``, ``burst``,
                                 ``lock``, ``cache``, ``prot``, ``qos``, ``region``, ``user``
``awvalid_i``    in   logic      AWVALID
``awready_i``    in   logic      AWREADY
``w_i``          in   w_chan_t   W payload: ``data``, ``strb``, ``last``, ``user``
``wvalid_i``     in   logic      WVALID
``wready_i``     in   logic      WREADY
``b_i``          in   b_chan_t   B payload: ``id``, ``resp``, ``user``
``bvalid_i``     in   logic      BVALID
``bready_i``     in   logic      BREADY
``ar_i``         in   ar_chan_t  AR payload, the fields of AW
``arvalid_i``    in   logic      ARVALID
``arready_i``    in   logic      ARREADY
``r_i``          in   r_chan_t   R payload: ``id``, ``data``, ``resp``, ``last``, ``user``
``rvalid_i``     in   logic      RVALID
``rready_i``     in   logic      RREADY
``trig_i``       in   logic      external trigger: freezes the history (when enabled)
``slv_req_i``    in   slv_req_t  register port request (common front end)
``slv_gnt_o``    out  logic      register port grant
``slv_rsp_o``    out  slv_rsp_t  register port response
``trig_o``       out  logic      one-cycle pulse per E cycle with an enabled violation, and
                                 at a software trigger
``fault_o``      out  logic      level: an enabled sticky fault bit is set
``irq_o``        out  logic      level: an enabled interrupt cause is pending
================ ==== ========== ========================================================

Parameters
----------

============== ======= ==================================================================
parameter      default range and meaning
============== ======= ==================================================================
``ID_W``       4       1 to 8: AWID, BID, ARID, RID width
``ADDR_W``     32      12 to 32: AWADDR, ARADDR width
``DATA_W``     64      32, 64, 128, 256, 512 or 1024: WDATA, RDATA width; WSTRB is
                       ``DATA_W / 8``; ``BUS_SIZE`` = log2(``DATA_W / 8``), 2 to 7
``USER_W``     0       0 to 32; 0 = no user signals: the structs keep a 1-bit ``user``
                       field that the block ignores
``MAX_WR``     16      1 to 32: writes the write tracker holds (address to response)
``MAX_RD``     16      1 to 32: reads the read tracker holds (address to last beat)
``EARLY_W``    8       1 to 16: write beats held ahead of their address
``HIST_DEPTH`` 64      power of two, 2 to 16 (flops) or 64 to 4096 (multiples of 64, on
                       ``fakeram7_64x256`` macros): history entries
============== ======= ==================================================================

Type parameters ``aw_chan_t``, ``w_chan_t``, ``b_chan_t``, ``ar_chan_t``, ``r_chan_t``
(defaults ``axi4_pkg::axi4_aw_t`` and so on, at the default widths), ``slv_req_t`` and
``slv_rsp_t`` (the common register port structs). Elaboration stops with a message when a
parameter is out of range or a struct field's width does not match its parameter (``id``
``ID_W``, ``addr`` ``ADDR_W``, ``data`` ``DATA_W``, ``strb`` ``DATA_W / 8``, ``len`` 8,
``size`` 3, ``burst`` 2, ``lock`` 1, ``cache`` 4, ``prot`` 3, ``qos`` 4, ``region`` 4,
``resp`` 2, ``user`` the larger of ``USER_W`` and 1), or when the register port structs do
not have a 16-bit address, 32-bit data and a 4-bit id.

The package ``axi4_pkg`` holds the defaults, the channel structs, the fault codes, the
configuration struct ``axi4_cfg_t`` with its reset value, the violation record
``axi4_viol_t``, the history entry layout and the register map constants.

Pipeline
--------

Cycle N is the cycle in which a handshake (VALID and READY high at the edge ending N) is on
the pins.

===== ======== ===========================================================================
stage cycle    work
===== ======== ===========================================================================
T     edge ↑ N every channel's payload, VALID and READY, ``aresetn_i`` and ``trig_i`` into
               the tap flops; nothing else
E     N+1      every rule of every channel in parallel (:doc:`rules`), the trackers' checks
               and updates (:doc:`trackers`), the raw fault vector and each channel's
               context (ID, address, beat), registered at the end of E
W     N+2      ``trig_o`` high (the enabled fault vector of the E cycle); status bank,
               first-violation record and history write take the E/W registers
===== ======== ===========================================================================

``trig_o`` is high in N+2 for a violation whose handshake (or, for a rule on a VALID, whose
VALID cycle) is cycle N: within 2 cycles. Sticky bits, counters and the record are visible
to software from N+3, ``fault_o`` in N+3. One beat on every channel in every cycle is taken
with no loss; nothing in the block back-pressures.

Stage E at 2000 ps (slow corner) is kept short by construction:

* WSTRB is reduced in E to a *strobe summary* (any lane set, lowest and highest set lane:
  two priority encoders of ``DATA_W / 8`` bits); the allowed lanes of a beat are a contiguous
  range [lo, hi] known from flops before the beat (the burst in progress keeps the next
  beat's lo in a flop), so the check is two ``BUS_SIZE``-bit compares. Early beats are stored
  as summaries and checked in parallel when their address arrives.
* A response beat is matched to the oldest outstanding entry of its ID with a one-hot age
  matrix (entry i older than entry j), not by a search over positions; each read entry
  keeps a flop "the next beat is the last" so RLAST is one compare.
* Liveness counters compare against the limit from flops; the first-violation record and
  its priority select are in W, after the E/W registers.

Units
-----

=============== ================================ =============================================
unit            file                             does
=============== ================================ =============================================
tap             ``axi4/rtl/axi4_tap.sv``         registers every watched signal
handshake       ``axi4/rtl/axi4_hs_chk.sv``      one per channel: VALID held, payload stable,
                                                 VALID in reset, READY wait limit
address         ``axi4/rtl/axi4_addr_chk.sv``    one each for AW and AR: burst, WRAP, FIXED,
                                                 4 KB, size, exclusive, cache rules
write tracker   ``axi4/rtl/axi4_wr_track.sv``    write table, data order queue, burst in
                                                 progress, early beats; WLAST, WSTRB, B rules,
                                                 write liveness, write capacity
read tracker    ``axi4/rtl/axi4_rd_track.sv``    read table; RID, RLAST, RRESP rules, read
                                                 liveness, read capacity
strobe summary  ``axi4/rtl/axi4_strb_sum.sv``    any / lowest / highest set WSTRB lane
status          ``axi4/rtl/axi4_status.sv``      E/W registers, ``trig_o``, common status bank
                                                 for faults and one for capacity events
history         ``axi4/rtl/axi4_hist.sv``        common history ring of handshake cycles
synchronisation ``axi4/rtl/axi4_sync.sv``        unsynchronised state after the block's
                                                 reset, unplaced-beat counter
configuration   ``axi4/rtl/axi4_cfg.sv``         common shadow, validated COMMIT
slave           ``axi4/rtl/axi4_slave.sv``       register map on the common front end,
                                                 decode and time registers
top             ``axi4/rtl/axi4_checker.sv``     wiring, parameter checks
=============== ================================ =============================================

Interfaces between units (all in E unless marked):

================ ================= =============================================================
from → to        signal            meaning
================ ================= =============================================================
tap → all        ``tap_*``         T flops: payloads, VALID, READY, ``aresetn``, ``trig``
hs → trackers    ``first_o``       this channel's VALID cycle is the first of its beat (VALID
                                   high, and the previous cycle had no waiting beat)
hs → trackers    ``hs_o``          handshake this cycle, outside the watched reset
addr(AW) → wr    ``lanes_ok_o``    the burst's lanes are defined (no reserved burst, no bad
                                   WRAP, size within the bus): its WSTRB is checked
units → status   ``fault_o``       raw fault bits of the unit's codes
units → status   ``ctx_*_o``       ID, address and beat of the unit's violation
                                   (``axi4_ctx_t``, one per source: AW, W, B, AR, R, write
                                   hang, read hang)
strb → wr, hist  ``sum_o``         the W beat's strobe summary (``axi4_strb_sum_t``)
wr → history     ``w_early_o``,    the W beat is early; its beat index in a known write
                 ``w_beat_o``
rd → history     ``r_beat_o``      the R beat's index in its matched read
trackers →       ``cap_*_o``       capacity events ``CAP_WR``, ``CAP_EARLY``, ``CAP_RD``
status
status → history ``any_e_o``       an enabled fault in this E cycle (entry flag, ring
                                   trigger one cycle later)
sync → trackers  ``unsync_o``      the trackers are unsynchronised (F): they take nothing
                                   and raise nothing
cfg → all        ``cfg_active``    the active configuration (F)
================ ================= =============================================================

A COMMIT lands at once (the shadow's ``land_en`` is tied high): counters and trackers never
depend on the limits, so every check of an E cycle uses one configuration, the active copy
of that cycle.

Watched reset
-------------

While the tapped ``aresetn`` is low, every tracker is empty and takes nothing, handshakes
are not tracked, and only the rules on VALID in reset are evaluated
(:doc:`rules`); the handshake units' waiting state and wait counters are cleared. The block's
own status, configuration and history are not touched by ARESETn.

Reset of the block
------------------

``rst_ni`` returns every control flop to its reset value at once: trackers empty and
unsynchronised, lost mode off, status, configuration, history (RECORDING, empty), register
port. The one control flop it does not reset is the tap's ARESETn flop, which takes the pin
at every edge, so the first cycle after ``rst_ni`` knows the ARESETn of the cycle before:
``VALID_RESET`` checks from that cycle (:doc:`rules`, After the block's reset). The
integrator releases ``rst_ni`` synchronously to ``clk_i``, so at least one clock edge falls
while it is low and that flop holds the pin, never its power-up value, when the block leaves
reset.
``rst_ni`` may be applied while the watched interface is busy. The transactions in flight
are unknown afterwards, so the trackers stay unsynchronised, count the W, B and R beats they
cannot place and raise no tracker fault, until the first tapped ARESETn low or a SYNC
command from software that declares the interface idle (:doc:`trackers`, Synchronisation
after the block's reset). The handshake and address rules check from the first cycle. A
reset applied with the watched interface in reset ends synchronised at once.
