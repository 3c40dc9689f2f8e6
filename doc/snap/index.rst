State snapshot chain (``snap_chain``)
=====================================

A companion block of survey-probe, usable alone. At a trigger it captures selected
registers of the design under debug in one cycle and dumps them over a narrow chain into a
snapshot memory that software reads over the block's register port, while the design runs
on. It shares with survey_probe only the common pieces (:doc:`../common/index`).

.. toctree::
   :maxdepth: 2

   chain
   ctrl
   units
   registers
   verification

Block diagram
-------------

::

                 ctl (token), head
   ┌──────────────────────────────────────────────────────────────────────────────┐
   │                                                                              ▼
   │  data_i[seg N-1]        data_i[seg N-2]                    data_i[seg 0]
   │        │                      │                                  │
   │        ▼                      ▼                                  ▼
   │  ┌────────────┐  ctl, chain ┌────────────┐  ctl, chain      ┌────────────┐
   │  │ snap_seg   │────────────►│ snap_seg   │──► ... ─────────►│ snap_seg   │──┐ ctl, tail
   │  │ N-1        │             │ N-2        │                  │ 0          │  │
   │  └────────────┘             └────────────┘                  └────────────┘  │
   │     (segments in the layout next to the registers they watch)               │
   │                                                                              │
   │  ┌───────────────────────────── snap_ctrl ───────────────────────────────┐   │
   └──┤ SEQUENCER: passes, tokens ◄── TRIGGER: trig_i, SW_TRIGGER, timer      │   │
      │    ▲ busy, geometry                                                   │   │
      │    │                  DESERIALIZER: beats -> words, header check  ◄───┼───┘
      │ CONFIG (staged,            │ lines, CHAIN_BROKEN                      │
      │ active, COMMIT)            ▼                                          │
      │    ▲                SNAPSHOT MEMORY (cmn_hist_ram: flops or macro)    │
      │    │                       │ slots, ring or stop                      │
      │ SLAVE (cmn_reg_front, decode, time regs) ◄── STATUS (cmn_status_bank) │
      └─────┬─────────────────────────────────────────────────────────────────┘
   slv_req_i, slv_gnt_o, slv_rsp_o     trig_o, fault_o, irq_o

One clock ``clk_i`` (the clock of the design under debug), 500 MHz on ASAP7 at WC and BC.
Active-low asynchronous reset ``rst_ni``, deasserted synchronously by the integrator. Every
watched input (``data_i`` of each segment, ``trig_i``) lands in a flop with no logic in
front of it; every output leaves a flop. The chain carries data and control only from flop
to flop: no path crosses more than one segment. Nothing the block does reaches the design
under debug: ``data_i`` is an input only.

Segments are numbered by their distance from the controller's chain input: segment 0 is the
last segment of the chain (it drives the controller's tail), segment ``SEGMENTS - 1`` the
first (the controller's head drives it). Records are dumped in segment order, segment 0
first.

Top-level ports (``snap_chain``)
--------------------------------

================= ==== ======================= ==============================================
port              dir  type                    meaning
================= ==== ======================= ==============================================
``clk_i``         in   logic                   clock
``rst_ni``        in   logic                   active-low asynchronous reset
``data_i``        in   [TOTAL_W-1:0]           watched registers: segment i's ``SEG_W_TAB[i]``
                                               bits at offset ``sum(SEG_W_TAB[j], j < i)``
                                               (at the defaults segment i is
                                               ``data_i[64*i +: 64]``)
``trig_i``        in   logic                   external trigger, synchronous, a capture source
``slv_req_i``     in   slv_req_t               register port request (common front end)
``slv_gnt_o``     out  logic                   register port grant
``slv_rsp_o``     out  slv_rsp_t               register port response
``trig_o``        out  logic                   one-cycle pulse after every cycle with an
                                               enabled fault, and after a SW_TRIGGER command
``fault_o``       out  logic                   level: an enabled sticky fault bit is set
``irq_o``         out  logic                   level: an enabled interrupt cause is pending
================= ==== ======================= ==============================================

``TOTAL_W`` is the sum of the widths of the ``SEGMENTS`` segments (1,024 at the defaults).

Parameters and elaboration checks
---------------------------------

============== ============================ ===================================================
parameter      default                      meaning and legal values
============== ============================ ===================================================
``SEGMENTS``   16                           number of segments, 1 to 32
``CHAIN_W``    8                            chain wires: 1, 2, 4, 8, 16 or 32
``SEG_W``      64                           width of every segment when ``SEG_W_TAB`` is
                                            left at its default, 1 to 512
``SEG_W_TAB``  every entry ``SEG_W``        ``snap_pkg::snap_w_tab_t`` (``logic [31:0][9:0]``):
                                            entry i the width of segment i, 1 to 512;
                                            entries ``SEGMENTS`` and above are ignored
``SEG_ID_TAB`` entry i = i                  ``snap_pkg::snap_id_tab_t``
                                            (``logic [31:0][7:0]``): entry i the 8-bit
                                            SEG_ID of segment i (any values; distinct ids
                                            let the check tell swapped segments apart)
``SNAP_WORDS`` 1024                         snapshot memory, 32-bit words: a power of two,
                                            8 to 16384
``slv_req_t``  ``cmn_pkg::cmn_slv_req_t``   register port request struct (the common front
                                            end checks its widths)
``slv_rsp_t``  ``cmn_pkg::cmn_slv_rsp_t``   register port response struct
============== ============================ ===================================================

Each of these stops elaboration with a message: ``SEGMENTS`` outside 1 to 32, a
``CHAIN_W`` that is not a power of two from 1 to 32, a width entry below ``SEGMENTS``
outside 1 to 512, a ``SNAP_WORDS`` that is not a power of two from 8 to 16384, and a
snapshot of all segments (the reset selection) that does not fit the memory (its slot of
``Z`` lines, :doc:`ctrl`, above ``SNAP_WORDS / 4``). The memory is held in 128-bit lines
(four words): up to 4,096 bits (``SNAP_WORDS`` up to 128) in flops, beyond that on ASAP7
macros through ``cmn_hist_ram`` (one ``fakeram_256x128`` at the default 1,024 words; the
wrapper's mapping table is in :doc:`../common/index`).

Derived values (localparams of ``snap_pkg`` functions, the same in the model):

* record words of segment i: ``RW(i) = 1 + ceil(SEG_W_TAB[i] / 32)`` (a header word and the
  data words);
* capture latency ``CAP_LAT = SEGMENTS + 1`` cycles from ``trig_i`` (17 at the defaults),
  :doc:`chain`;
* memory lines ``DEPTH = SNAP_WORDS / 4``.

The package ``snap_pkg`` holds the defaults, the chain control token ``snap_ctl_t``, the
table types and their default functions, the header word format, the configuration struct
``snap_cfg_t`` and its reset value function, the fault codes and reason codes, and the
first-violation record ``snap_viol_t``. ``snap_reg_pkg`` holds the register map.

Units
-----

===================== ================================ =========================================
unit                  file                             does
===================== ================================ =========================================
segment               ``snap/rtl/snap_seg.sv``         tap flops, select bit, capture-and-shift
                                                       register, output/bypass stage, token
                                                       stage with capture countdown
controller            ``snap/rtl/snap_ctrl.sv``        the controller's units wired, its chain
                                                       ports and the slave; the whole block but
                                                       the segments
sequencer             ``snap/rtl/snap_seq.sv``         trigger sources and accept, periodic
                                                       timer, the passes, the token and head
                                                       flops
deserializer          ``snap/rtl/snap_deser.sv``       tail flops, beat framing, word packer,
                                                       header check, line buffer, select
                                                       readback, chain-length result
snapshot memory       ``snap/rtl/snap_mem.sv``         slots, ring and stop, RAM port with
                                                       input flops, header line, ``cmn_hist_ram``
configuration         ``snap/rtl/snap_cfg.sv``         ``cmn_cfg_shadow``, COMMIT validation,
                                                       geometry of the active selection
status                ``snap/rtl/snap_status.sv``      ``cmn_status_bank``, ``trig_o``
slave                 ``snap/rtl/snap_slave.sv``       register map on ``cmn_reg_front``,
                                                       ``cmn_reg_decode``, ``cmn_time_regs``
layout top            ``snap/rtl/snap_chain.sv``       ``snap_ctrl`` and ``SEGMENTS`` segments
                                                       from the tables, ``data_i`` split
===================== ================================ =========================================

The time base is ``cmn_timebase`` inside ``snap_ctrl``.

Building a chain by hand
------------------------

``snap_ctrl`` takes the *expected* chain (``SEGMENTS``, ``CHAIN_W``, ``SEG_W_TAB``,
``SEG_ID_TAB``, ``SNAP_WORDS``); each ``snap_seg`` takes its *actual* ``SEG_W``, ``SEG_ID``
and ``CHAIN_W`` as its own parameters and knows nothing of its place. Any arrangement of
segments that links flop to flop is a legal netlist, so a bench can build a chain that
differs from the expected one (a segment left out, two swapped, one resized) and see the
controller report it. Wiring, in chain order:

::

   snap_ctrl.chain_ctl_o  -> first segment ctl_i      snap_ctrl.chain_head_o -> first chain_i
   segment k   ctl_o      -> segment k+1 ctl_i        segment k   chain_o    -> k+1 chain_i
   last segment ctl_o     -> snap_ctrl.chain_ctl_i    last segment chain_o   -> snap_ctrl.chain_tail_i

In ``snap_chain`` the first segment is segment ``SEGMENTS - 1`` and the last is segment 0,
each with ``SEG_W = SEG_W_TAB[i]`` and ``SEG_ID = SEG_ID_TAB[i]``. All segments and the
controller share ``clk_i`` and ``rst_ni`` and must have the same ``CHAIN_W``. A chain with
fewer segments than ``SEGMENTS`` still works as a pipeline: every segment it has captures
in the same cycle, at ``CAP_LAT`` (the capture countdown does not depend on the chain's
length, :doc:`chain`), its dump beats are framed by the token that comes back, and the
header check and the chain-length test report the difference (:doc:`ctrl`). In a chain
with more segments than ``SEGMENTS``, the segments past the ``SEGMENTS``-th capture one
cycle later per place beyond it.
