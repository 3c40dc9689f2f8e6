Verification
============

The matrix and its crossing pieces are verified against a Python reference model written
from this chapter and from the common pieces' chapter (synchronizer, handshake crossing),
not from the RTL. ``make test-xtrig`` runs ``python -m pytest -q common/tests/cdc
xtrig/tests``: the model's own tests, the unit benches of ``cmn_sync`` and ``cmn_hs_cross``,
the port front-end bench and the top-level bench on three builds.

Method
------

::

   timeline of edges ──┬──► clk_i, port_clk_i[k] pins ──► design (Verilator) ──► outputs
   (fixed and drifting │                                                            │
    clocks, one-off    └──► model, edge by edge ──► expected outputs ──► compared ◄─┘
    input changes)          (every domain's flops)                    at every edge
   event trains, register accesses ──► pins at the falling edge of their own clock

* One coroutine applies every clock edge of a merged timeline (``common/tests/cdc/
  cdc_clocks.py``): fixed clocks of unrelated periods and drifting clocks whose half-period
  wanders by a few ps every few half-periods, bounded, and one-off events (an external input
  change, a reset assertion) at arbitrary times. No two items share a time: an item that
  would fall on the previous one's time moves 1 ps later, so every edge has a defined order
  against every other. The one exception is the cdc bench's ``coincident_edges`` case, whose
  clocks have edges at the same time on purpose; its model steps both sides from the values
  of before that time.
* At a rising edge the bench first compares the outputs of that clock's domain with the model
  (they are the values of the cycle that edge ends), then steps the model's flops of that
  domain from the values every signal had just before the edge, as the specification's "an
  edge that coincides with an edge of the other clock sees the value from before it" reads.
  Inputs of a domain change at its falling edges; asynchronous inputs (``ext_i``, resets) at
  any time.
* The model (``xtrig/tests/xtrig_model/``, with ``cmn_sync`` and ``cmn_hs_cross`` in
  ``common/tests/cdc/cdc_model.py``) is therefore edge-exact: it decides for every event the
  bench generates whether it is delivered or merged, from the handshake's ``ready`` as the
  clock edge times give it, and the bench compares every output pulse, every log entry word
  and every counter with it.
* Assertions on (``--assert``), random initial state (``--x-initial unique --x-assign
  unique``, ``+verilator+rand+reset+2``), fixed seeds, a watchdog on the number of edges of
  every simulation and of every wait. Resets are high at time 0 and fall 500 ps later, so the
  random initial state is reset by a real edge before the first clock edge. Flops behind a
  synchronized reset (``prst_n``) whose synchronizer starts low from the random state see no
  falling edge and take their reset values at their first clock edge; the benches compare
  a port domain's outputs from its second edge on.

Reference model
---------------

========================== =====================================================================
file                       content
========================== =====================================================================
``cdc_model.py`` (common)  ``Sync`` (two flops, reset value), ``HsCross`` (source request,
                           payload and token, acknowledge synchronizer reset 1; destination
                           request synchronizer reset 1, acknowledge reset 1; ``ready`` low in a
                           clear cycle; ``valid`` and ``data`` of the destination)
``xtrig_model/defs.py``    parameters, configuration struct and its register words, COMMIT
                           validation (lowest reason), register offsets and fields
``xtrig_model/port.py``    an async port's domain: in flops, edge detect, the merge with the
                           accounting rule (an event of a kind already pending is merged, else it
                           is delivered by the next launch), the two crossing ends, the
                           ``port_trig_o`` flop, the port-domain reset synchronizer (D = the
                           release flag); the clk_i port-up synchronizers and the release flag
                           ``rel`` (reset by ``rst_ni`` AND the first port-up synchronizer, set
                           at a ``clk_i`` edge that finds ``port_up`` low); ``Event``,
                           ``Transfer`` and ``Pulse``
                           records that follow each event to its map stage and each output to
                           its pulse
``xtrig_model/matrix.py``  the clk_i domain: same-clock front ends, the matrix ends of the
                           crossings with ``clr``, external input synchronizer and filter,
                           software pulses, map stage, the output rules 1 to 5 with timer,
                           ``spent``, the output stage and the out crossing's pending bit, the
                           event log, status bank, counters, first-event times, interrupts,
                           configuration shadow, time base, register map and read responses;
                           resets of the matrix and of each port
``xtrig_model/units.py``   the port front-end bench's model, built from the same pieces
========================== =====================================================================

Benches and builds
------------------

============== ========================================== ======================================
bench          top                                        builds
============== ========================================== ======================================
model          plain pytest, no simulator                 (PORTS, PORT_ASYNC) = (4, 0x000C)
cdc            ``cdc_tb``: two ``cmn_sync`` (reset values DATA_W 8
               0 and 1) and one ``cmn_hs_cross``
port           ``xtrig_port_tb``: ``xtrig_port_rst``, and one async port and one same-clock
               ``xtrig_port_in`` and ``xtrig_out`` of an  port
               async and of a same-clock port
top            ``xtrig_top_tb``: ``xtrig_matrix``, one    ``default`` (4, 4, 1, 1, 0x000C, 32);
               scalar clock pin per port                  ``p2c8`` (2, 8, 0, 2, 0x0001, 8);
                                                          ``p16c1`` (16, 1, 4, 4, 0x5A5A, 16)
============== ========================================== ======================================

Top builds are (PORTS, CHANNELS, EXT_IN, EXT_OUT, PORT_ASYNC, LOG_DEPTH). The top bench
compares at every ``clk_i`` edge ``port_trig_o`` of the same-clock ports, ``ext_o``,
``fault_o``, ``irq_o``, ``slv_gnt_o`` and every response word (``rvalid``, ``rdata``,
``id``, ``err``), and at every edge of a port clock that port's ``port_trig_o``.

Clock sets
----------

``clk_i`` is 2000 ps in every bench. Port clocks (f(port):f(clk_i)):

=========== ======================================================================================
set         async port clocks
=========== ======================================================================================
ends        alternately 8002 ps (1:4) and 502 ps (4:1)
between     alternately random in 1:1.3 to 1:3.2 and 1.3:1 to 3.3:1 (seeded)
drift       half-period from 1000 ps (+400 ps per port), moving 3 ps every 6 half-periods,
            reflected between 250 and 4000 ps (4:1 to 1:4), reversing at random
=========== ======================================================================================

The cdc bench uses sources at 1:4, about 1:2, about 1:1, about 2:1 and 4:1 against a 2000 ps
destination, the same periods as destinations against a 2000 ps source, and both clocks
drifting (source half-period 250 to 4000 ps, destination 500 to 2000 ps). The port bench uses
1:4, 4:1, a random slower and faster clock, a drifting one, and 128:1 for the saturation case.

Event generators
----------------

One train per input, one level per cycle of the input's clock (``cdc_bench.EventTrain``):

================ ==============================================================================
input            statistics
================ ==============================================================================
``port_trig_i``  pulse train: after a rise, the high phase is 1 cycle (90 %) or 2 to 4 cycles
                 (10 %, still one event); the low phase is 1 to 2 cycles with probability 0.25
                 (back-to-back events, the next rise 2 to 3 cycles after the last: the fastest
                 an edge detector sees) and else geometric with mean 14 cycles. About 12 cycles
                 per event, 0.082 events per port cycle. COMMIT under traffic uses mean 3 and
                 burst probability 0.5 (about 0.29 events per cycle)
``port_fault_i`` level train: low phases geometric with mean 60 cycles, high phases mean 25:
                 about 0.012 events per port cycle
``ext_i``        a change after a uniform gap of 5 to 40 ns; with probability 0.3 a glitch back
                 after 0.1 to 5 ns (shorter than most filters); directed widths of 1, F, F+1,
                 F+3, 0.3 and F+2 cycles (+700 ps) at filters 0, 2 and 9
register port    one access per cycle at most, in order; reads compared with the model's
                 response four cycles after the handshake
================ ==============================================================================

At the async ports the bursts and the crossing's round trip (about 2 source plus 2 to 3
``clk_i`` cycles, 40 port cycles at most at 4:1) make merges frequent: the totals below
show their share.

Latency
-------

For every output pulse the model tags the events of its map-stage cycle. The latency of an
event is measured from the start of its port cycle N (the cycle at whose end the pin is first
sampled high) to the start of the first ``port_trig_o`` cycle of the pulse it caused, from
the edge times of the simulation. It is checked for every event that took the idle path (its
transfer launched in cycle N+1, delay 0, the output launched into its crossing in its map
stage: the targets are stated for idle crossings) against

* the target: same-clock to same-clock 3 Tc; any path through an async port 3 Ts + 3 Tc + 3 Td
  (Ts = Tc for a same-clock source, Td = Tc for a same-clock destination);
* the specification's own bound: 2 Tc; 2 Ts + 3 Tc + 3 Td; 2 Tc + 3 Td; 2 Ts + 3 Tc,

with each period the longest the clock had between the two times (drifting clocks). A miss of
either fails the case. The figures are printed by the pytest entry as ``[make test] xtrig top
bench, <build> <case>: ...`` lines.

Accounting
----------

After each random case the trains stop and the bench waits until every crossing, delay and
pending output is idle, then reads every port's IN_TRIG, IN_FAULT and IN_MERGED. Every event
the model saw must have exactly one fate (delivered or merged; the model flags an event given
a second fate and a transfer taken twice), and for every port the design's IN_TRIG + IN_FAULT
+ IN_MERGED must equal the number of events. With port resets, the events the reset table
discards are excluded and the rest must match; after the last reset every new event must be
delivered or merged (no hang).

Reset table check (``xtrig/tests/reset_table.py``, port and top benches). At each
``port_rst_ni`` assertion the bench notes from the model the events pending in the front end
(row: discarded) and a transfer in flight with whether a ``clk_i`` edge lay between its
launch edge and the reset (rows: delivered once, or never). After the run every event of
the port must have the fate of its row, and every event in no row must be delivered or
merged. For a pin held high across a reset, the first event of that kind after the release
(the edge from the in flop's reset value) must be delivered.

Test list
---------

========================================= =========================================================
bench / case                              what
========================================= =========================================================
model                                     synchronizer timing and reset values; the port
                                          domain leaving a short reset at the second port edge
                                          after the third clk_i edge after its release, a pin
                                          held across it delivered (port clocks 500 to 8000 ps); a transfer valid at
                                          the second destination edge, one valid cycle, ready
                                          low in a clear cycle; the merge rule and its
                                          saturation; same-clock latency N+2; async latency
                                          within 2 Ts + 3 Tc + 3 Td at three ratios; the reset
                                          table's transfer in flight (delivered with a clk_i edge
                                          between launch and reset, else not); delay, merge,
                                          one-shot and REARM; the filter (F + 1 cycles); the log
                                          freezing after LOG_FREEZE + 1 entries and LOG_FULL; the
                                          validation reasons and their order
cdc: random_ratios                        random offers at 1:4 to 4:1 both ways: every output at
                                          every edge, each item delivered once and in order, the
                                          valid cycle at the second destination edge
cdc: drifting_clocks                      both clocks drifting
cdc: coincident_edges                     source 1000 ps and destination 2000 ps in phase, then
                                          3000 and 2000 ps, then 2000 and 2000 ps: an edge at the
                                          time of the other clock's edge sees the value from
                                          before it
cdc: reset_source / destination / both    resets of either or both sides at random times during
                                          traffic: lockstep, no duplicate, no hang
cdc: clear_source_in_reset_of_destination the clears as the matrix uses them (the other side in
cdc: clear_destination_in_reset_of_source reset): lockstep, no duplicate, no hang
port: random_ratios                       both input sides with random trains, both output sides
                                          with random requests, delays (0 to 7, 255), one-shot
                                          and REARM changing at random, at five port clocks
port: merge_saturation                    a 128:1 port clock with both kinds pulsing: the merged
                                          count reaches 255 and stays there
port: resets_in_operation                 port_rst_ni pulses of 1 to 12 port cycles and rst_ni
                                          pulses during traffic: prst_no, port_up_o, every output;
                                          the reset table check
port: reset_held_pin                      a pin (trig and fault in turn) held high across a
                                          port_rst_ni pulse of 100, 1000, 3000 and 4000 ps at
                                          1, 650, 1300 and 1950 ps after a clk_i edge, port
                                          clocks 500, 1000, 4000 and 8000 ps (64 resets): the
                                          event when the domain leaves reset is delivered
                                          exactly once (model and design), prst_no and
                                          port_up_o in lockstep
port: reset_pulse_sweep                   40 pulses each at 8000 and 500 ps port clocks (1:4,
                                          4:1), widths 50 ps to 20 ns log-uniform, random phase,
                                          during traffic, every other one with a pin held high
                                          across it: the reset table check, and the design's
                                          deliveries and merges equal the model's
top: random_ends / between / drift        random maps, trains on every port, external input
                                          changes and glitches, SW_PULSE; the log re-armed, frozen
                                          and read back entry by entry five times or more; latency
                                          and accounting as above
top: identification_and_registers         every offset of the fixed page and of both configuration
                                          regions (unmapped ones ``err``), the log window while
                                          recording, bad writes of every kind and bad command
                                          codes with the slave error log, CANCEL, CLEAR, time
                                          base load and 64-bit reads
top: sw_pulses_and_ext_inputs             SW_PULSE with bits at and above CHANNELS, SW_TRIGGER,
                                          the gate; external inputs at filters 0, 2, 9 with widths
                                          below, at and above F + 1 cycles and both edge enables
top: commit_under_traffic                 40 COMMITs during dense events alternating two
                                          configurations whose mixes drive no output; at least
                                          10 landings must meet a port event in the last cycle
                                          under the old set or the first under the new (the
                                          cycles where a mix would show)
top: delays_and_oneshot                   delays 0, 1, 2, 7, 255: a request in the delay and in
                                          its arrival cycle merged; a COMMIT of a new DELAY while
                                          one runs; ONESHOT blocking until REARM; REARM in the
                                          map stage of a request; an async output's pending bit
                                          absorbing arrivals
top: log_freeze_and_full                  LOG_FREEZE 0, 3, LOG_DEPTH - 1: ``err`` while RECORDING
                                          and POST, freeze, read back, ``err`` at the valid
                                          count, LOG_FULL and LOG_LOST, sticky W1C, first-event
                                          times after CLEAR; REARM and CLEAR in the map stage of
                                          an event
top: commit_validation                    every reason (DELAY 256 and 511, a channel bit at
                                          CHANNELS in GATE, IN_TRIG, IN_FAULT, EXT_MAP, OUT_MAP,
                                          LOG_FREEZE at LOG_DEPTH and 255), several at once (the
                                          lowest): staged word as written, active copy unchanged
                                          and still routing; CLEAR of the reject error
top: port_reset_in_operation              48 resets of the async ports (3 clk_i periods or more)
                                          while the others run, half aimed at a state of the reset
                                          table: events pending, a transfer just launched, a
                                          transfer seen by the first synchronizer flop, an output
                                          pending, a delay running, a pulse high
top: port_reset_short_pulse               the same with pulses of 1 to 5 port cycles, some
                                          between two clk_i edges (a simulation of its own);
                                          both with the reset table check
top: port_reset_held_pin                  the port bench's held-pin case on the matrix: each
                                          async port at 500, 1000, 4000 and 8000 ps in turn,
                                          pulses of 100, 1000, 3000 and 4000 ps; one event
                                          delivered after each, the model's IN_COUNT one up and
                                          the design's IN_COUNT read equal to it; then 24 random
                                          pulses (50 ps to 20 ns, random phase) at 4:1 and 1:4
                                          during traffic, half with a pin held high: the reset
                                          table check and the counters (default and p2c8)
top: matrix_reset_in_operation            rst_ni at random times during traffic, pins high at
                                          the release; accounting after it
top: merge_saturation                     async ports at 16 ps (128:1, beyond the targeted
                                          ratios) with both kinds pulsing: merged counts of 255,
                                          MERGE_SAT and IN_MERGED sticky bits, counters, record
top: cover_points                         every bin below hit (default and p2c8 builds)
top: power-up, second seed                identification_and_registers from another random state
========================================= =========================================================

The p16c1 build runs random_drift, identification_and_registers, commit_under_traffic,
delays_and_oneshot, log_freeze_and_full, commit_validation, port_reset_in_operation and
matrix_reset_in_operation (eight port clocks make its simulation the slowest).

Cover points
------------

Collected with cocotb-coverage in the top bench, from the model's decisions; the bins a build
cannot reach are left out (no async bins without async ports, no external bins at EXT_IN or
EXT_OUT 0, no channel-range rejection at CHANNELS 8):

* ``top.fate``: (same-clock or async port, delivered / merged / discarded);
* ``top.path``: path class (same->same, same->async, async->same, async->async) x clock set
  (ends, between, drift), each with a latency measured;
* ``top.out_rule``: output kind (same-clock port, async port, external) x outcome (discarded,
  blocked, merged, arrival now, delayed, pending absorbed);
* ``top.fault``: every status code raised (LOG_FULL, IN_MERGED, OUT_MERGED, MERGE_SAT);
* ``top.log``: frozen after entries, frozen at entry 0, LOG_FULL, event in a REARM cycle;
* ``top.commit``: landed and each rejection reason;
* ``top.serr``: RD_UNMAPPED, RD_HIST_RUNNING, RD_HIST_RANGE, WR_UNMAPPED, WR_READ_ONLY,
  WR_BAD_COMMAND (WR_STAGED_LOCKED cannot occur: a commit is never pending);
* ``top.port_reset``: state at a port reset: events pending, transfer in flight, pulse high,
  output in the out crossing, output pending, delay running;
* ``top.transfer``: a plain transfer, one with a merged count, one in flight at a port reset
  and delivered;
* ``top.ext``: rising and falling external events at filter 0 and above, and a pulse
  shorter than the filter ignored.

``cover_points`` fails if any bin is empty.

Known failures
--------------

A case that fails against the specification stays in the suite as ``xfail(strict=True)``
with its reason in its bench's ``KNOWN_FAILURES``. None at the last run.

Last run
--------

``python -m pytest -q common/tests/cdc xtrig/tests`` from empty build folders, two build
jobs, on a shared machine at a load of about 3 to 9: 63 passed (model 11, cdc 8, port 5, top
39: default 15 and the second-seed power-up, p2c8 15, p16c1 8), no known failure, 3 minutes
8 seconds (the five builds take most of it; 1 minute 26 seconds with the builds in place).
The held-pin and sweep cases take about 4 seconds of simulation together. In the port
bench's reset_held_pin every one of the 64 resets gave exactly one event after it, delivered;
in reset_pulse_sweep (80 pulses) the reset table rows met were 80 pending events discarded,
14 transfers in flight delivered and 4 discarded, and every other event was delivered or
merged. ``make formal-xtrig``: 13 tasks PASS (its properties were not changed for the release
flag). The new port cases were also run once against the reset bridge as it was before the
release flag (with the model of that time): reset_held_pin fails at a 500 ps port clock with
a 100 ps pulse 1 ps after a ``clk_i`` edge (the event after the reset is never delivered nor
counted), and so does the sweep.

In this run, as in the one before the release flag (58 cases), every latency of an idle
path was within the target and within the specification's own bound; the largest share of
the target was 0.89 (an event from a 4:1 port to a 4:1 port, 8,032 of 9,012 ps).
Same-clock to same-clock latency was 2 ``clk_i`` cycles on every event. Every event of every
random case was delivered or merged, and the design's counters of every port added up to the
events; in the port reset cases the events the reset table discards were the only ones not
counted. The cover points were full in the default and p2c8 builds. Of the 40 COMMITs under
traffic, 38 (default), 29 (p2c8) and 40 (p16c1) landed next to a port event.

Before the release flag, the top cases were also run, outside ``make test``, with three
other seed offsets (``XTRIG_SEED_OFFSET`` 1 to 3, default and p2c8 builds): no mismatch
with the model; at offsets 1 and 3 the bin ``top.path`` (async->async, ends) stayed empty, and at offset 1
``commit_under_traffic`` had fewer output pulses than its floor at the time (20, now 10).

Not run
-------

* MERGE_SAT within the targeted ratios: a saturated count needs a port clock far faster
  than 4:1 (run at 128:1 in the port and top benches).
* Counter saturation at 0xFFFF (about 65,000 events each).
* Coverage of the RTL's lines and branches, formal properties, mutants.
* ``clear`` of one crossing side while the other runs (the specification supports a clear
  only after a reset of the other side).
