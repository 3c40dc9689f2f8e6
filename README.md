# survey-probe

On-chip assertion and trace instruments in synthesizable SystemVerilog for a mixed-signal
chip, on ASAP7 at 500 MHz. Each block watches one interface without touching it, flags
protocol and timing faults in hardware, and keeps the history that led up to them for
readout over its own request/grant register port.

| block | folder | what it watches | state |
|---|---|---|---|
| `survey_probe` | `rtl/`, `tests/`, `flow/`, `formal/`, `mutants/` | the request/grant port of the shared sample SRAM: protocol and read-after-write ordering faults, a multi-stage trigger, an SRAM trace ring of the cycles around it | release 1.0 |
| `ddr3_timing_checker` | `ddr3/` | the command side of a DDR3 controller's DFI interface: every timing and bank-state rule of the DDR3 standard, per bank and per rank, exact to the nCK | built and tested; not yet signed off |
| `axi4_checker` | `axi4/` | one AXI4 interface, all five channels: the AXI4 protocol rules, write and read trackers, liveness | built and tested; not yet signed off |
| common pieces | `common/` | used by every block: 64-bit time base, register port front end and register frame, status bank, configuration shadow, history ring and its RAM wrapper | |

The specification is in `doc/` (reStructuredText, start at `doc/index.rst`): survey_probe's
chapters at the top, then `doc/common/`, `doc/ddr3/` and `doc/axi4/`. Each block is usable
alone: its file list (`rtl/survey_probe.f`, `ddr3/rtl/ddr3_timing_checker.f`,
`axi4/rtl/axi4_checker.f`) names its own files and the common files it uses, and nothing
of another block.

## survey_probe 1.0

| unit | file | what it does |
|---|---|---|
| tap | `rtl/sp_tap.sv` | registers the watched port, address-window hit per request and per response |
| checker bank | `rtl/sp_checker_bank.sv`, `rtl/sp_chk_*.sv` | REQ_UNSTABLE, ORPHAN_RSP, ID_REUSE, GNT_TIMEOUT, RAW_MISMATCH, OUTSTANDING_OVF; sticky bits, counters, a first-fault record that names the stale read (its address, id, expected and returned data, the history age of the write behind the expectation) |
| trigger sequencer | `rtl/sp_trig_seq.sv`, `rtl/sp_trig_cmp.sv` | TRIG_STAGES stages, each a comparator with repeat count, consecutive bit, timeout, invert |
| trace buffer | `rtl/sp_trace_buf.sv`, `rtl/sp_trace_ram.sv` | capture states, pre-trigger count, three capture modes; the ring on `fakeram_256x128` macros (one for depths 64 and 128, depth/256 from 256 up) or on flops up to 4,096 bits |
| configuration shadow | `rtl/sp_cfg_shadow.sv` | staged and active copies of the one configuration struct, validated commit that lands only at the sequencer's idle point |
| slave | `rtl/sp_slave.sv` | register map (every field placed by its package name) and trace window, fixed read latency 4, 64-bit times read atomically |
| time base | `common/rtl/cmn_timebase.sv` | 64-bit free-running, loadable by software; records keep its low 28 bits |
| top | `rtl/survey_probe.sv` | the units wired, port structs as type parameters, `trig_o`, `fault_o`, `irq_o` from flops |

The macro simulation models are the project's own, in `common/tests/models/` (listed for
survey_probe by `tests/models/models.f`), kept out of the synthesis file lists. Bound property modules in `formal/` carry the proved
properties into every bench.

## Build and test

Tools from PATH: Verilator 5.052, slang, Verible, Yosys with `read_slang`, SymbiYosys with
Bitwuzla, eqy, Icarus Verilog (netlist check only), the OpenROAD flow scripts in
`$FLOW_HOME` with the ASAP7 platform (layout and synthesis only). Python 3.11 packages:
cocotb 2.1, cocotb-coverage 2.0, pytest 9.2, PyYAML 6.0.

| target | blocks | what it does |
|---|---|---|
| `make lint` | all | Verilator `--lint-only -Wall` and slang on each block's file list, Verible format check; every waiver has its reason |
| `make test` | all | every cocotb bench through pytest: assertions on, random initial state, fixed seeds, bad input, reset in operation, a cycle watchdog in each bench, expected values from each block's Python reference model |
| `make elab` | all | Yosys `read_slang` of each block at several parameter sets: no latch, combinational loop, undriven or multiply driven net |
| `make coverage` | survey_probe | every bench again with Verilator line and user coverage, merged: lines and branch arms per RTL file and for the block against 90 %, and every cover point of the test plan |
| `make formal` | survey_probe | SymbiYosys, unbounded (k-induction), the key control properties |
| `make mutants` | survey_probe | the 30 deliberate one-line RTL faults of `mutants/mutants.tsv`, each on its own copy of the RTL against the test its row names |
| `make pnr` | survey_probe | the stock OpenROAD flow to a routed layout, the report reader, then the two netlist runs (`make netlist-survey_probe` reruns those alone) |
| `make synth` | ddr3, axi4 | the stock flow's synthesis and floorplan with the timing report reader |

The test command, which `.ci/run` runs after installing the Python packages into a virtual
environment:

```
make -j3 --output-sync=target lint test elab
make coverage formal mutants
```

`make pnr` and `make synth` run outside it.

## Figures

Each figure names the make target that measured it.

### survey_probe

| target | required | measured | by |
|---|---|---|---|
| capture | one record per clock, no loss, at 500 MHz on ASAP7 | 3,072 of 3,072 evaluated cycles in the ring in `target_capture_no_loss`; 12,342 of 12,342 over 16 captures in `random_lockstep`; 0 lost | `make test` (top bench) |
| clock | 500 MHz (2000 ps) at the slow and fast corners, delays on all ports | routed, 0 DRC violations; worst setup slack +484.5 ps and worst hold slack +13.3 ps over WC and BC (fmax 660 MHz); 23,853 standard cells and 4 macros, 8,758 um2 | `make pnr` |
| trigger latency | within 2 cycles of the event, the event's cycle in the ring | at most 2 cycles over 76 fires in `random_lockstep` (and 8 in `target_trigger_latency`) | `make test` (top bench) |
| commit | applies within 1 cycle of the sequencer's next stage-0 cycle | 0 cycles at most over 37 commits in `random_lockstep` (and 8 in `target_commit_latency`) | `make test` (top bench) |

The top bench prints these as `[make test] top bench, <case>: ...` lines and fails on a miss.

| sign-off check | required | measured | by |
|---|---|---|---|
| line coverage | 90 % | 806 of 808 lines (99.8 %); the two misses are unreachable `default` arms of the slave's stage-word decode | `make coverage` |
| branch coverage | 90 % | 299 of 301 branch arms (99.3 %), every arm of an `if`, `?:` and `case` counted | `make coverage` |
| cover points | every one hit | 32 of 32 points, every bin hit | `make coverage` |
| formal | key control properties proved unbounded | 11 proof tasks (safe reconfiguration on the shadow and the sequencer together; ordering checker against a per-id reference at three sizes; grant latency at three limits; trace buffer port separation and bookkeeping at three depths; slave response order and latency) and 5 cover tasks pass | `make formal` |
| mutants | 30 faults, at most 2 waived | 27 caught by their tests, 3 proved equivalent with eqy, none waived | `make mutants` |
| netlist | the synthesized netlist passes one top-level test; started from X it leaves reset with every control output known | on the release RTL's synthesized netlist (ASAP7 cell models, the project's macro model): `target_capture_no_loss` passes, 3,072 of 3,072 cycles in the ring, trigger latency at most 2; in Icarus from X, `slv_gnt_o`, `slv_rsp_o`'s `rvalid` and `err`, `trig_o`, `fault_o` and `irq_o` are known in reset and in the 200 cycles after it | `make pnr` (`make netlist-survey_probe`) |

### ddr3_timing_checker

| target | required | measured | by |
|---|---|---|---|
| rules | every injected violation of every rule caught at limit - 1 nCK in every slot pair, none at the limit; no fault on long legal traffic | 196 cases pass: 49 of the model, 114 in the rules bench at (PHASES, RANKS, ROW_W) = (1, 1, 16), (2, 2, 14), (4, 1, 16), 33 in the top bench at PHASES 2, 1 and 4; every timing rule at limit - 1 nCK (one fault, its record and shortfall) and at the limit (none), in every slot pair, within one DFI cycle where the limit is short enough and across cycles; legal-controller traffic with every rule at its boundary raises no fault | `make test` (`ddr3/tests`) |
| `trig_o` | within 3 DFI cycles of the violating command's cycle | 3 cycles on every violation | `make test` (top bench) |
| clock | 500 MHz on ASAP7 | before placement (ideal clock, no wires): 33,402 standard cells and one `fakeram7_64x256`, worst setup slack +654 ps, the time base's incrementer the worst register path | `make synth-ddr3` |

### axi4_checker

| target | required | measured | by |
|---|---|---|---|
| rules | every rule's injected violation caught, none on its nearest legal case; no fault on long legal random traffic | 1,173 cases pass: 575 of the model, the rest in the top bench at (DATA_W, ID_W) = (64, 4), (32, 4), (128, 4), (64, 8): each rule's directed violation with its record, and its nearest legal case; legal random traffic of every burst type, length and size with back-pressure on all five channels raises no fault | `make test` (`axi4/tests`) |
| `trig_o` | within 2 cycles of the violating handshake | 2 cycles on every violation | `make test` (top bench) |
| clock | 500 MHz on ASAP7 | before placement (ideal clock, no wires): 39,279 standard cells and one `fakeram7_64x256`, worst setup slack +873 ps, the time base's incrementer the worst register path | `make synth-axi4` |

## What was run and what was not

- survey_probe: lint, test, elab, coverage, formal and mutants run in `.ci/run`. The layout
  flow of `make pnr` ran once on the release RTL, outside CI; the report reader and the two
  netlist runs (`make netlist-survey_probe`) ran on that run's work folder. Both
  netlist runs are zero-delay functional simulations; timing is the report reader's. The
  flow's metrics give each slack as the worst over WC and BC, not per corner.
- The DDR3 and AXI4 checkers: lint, test and elab run in `.ci/run`; `make synth` ran once
  on each, outside CI. Neither has coverage, formal, mutants or a layout run yet: those come
  with each block's release.

## Known issues

| item | reason |
|---|---|
| survey_probe: the fault, trigger and landed-commit counters' saturation at 0xFFFF is tested in the unit benches, not at the top (the slave error count's is) | each needs about 65,000 events on the watched port or in the sequencer, beyond the top bench's time budget |
| survey_probe: the trace buffer's rule that a read arriving in PRE or POST is dropped is not tested | the slave never sends one (`make formal` proves it); at the unit, the buffer's own assertion stops any bench that drives one |
| survey_probe: some faults are caught by one directed case only (DISARM in DONE signalling done; the reset value of the tap's `trig_i` flop; the first-fault record and the counter restart in a CLEAR-with-fault cycle; the once-per-wait guard of the grant-latency checker; counter saturation, default build only) | found by planting one-line faults with the RTL's assertions compiled out; no second case covers them |
| survey_probe: the proofs do not cover the comparator match logic, the tap, the request-stable checker, the status counters or the register contents; the RAM macro is a stand-in with zero read data in the proofs | those are checked by the benches against the model; the ring contents by the trace-buffer and top benches |
| survey_probe: a time-base load during a capture breaks the rule that rebuilds record times across the load; records do not show where a load happened | specified (the rule holds on each side of the load); software aligns instruments before arming |
| survey_probe: `sp_slave`, `sp_cfg_shadow` and `sp_trace_ram` repeat parts of the common register front end, configuration shadow and RAM wrapper, which came later | the released block keeps its verified units; moving it onto the common pieces is a change for a later release |
| DDR3: refreshes owed are a gap rule (a REF overdue beyond 9 x tREFI between surrounding REFs or SRX); refresh debt built up over several gaps each under 9 x tREFI, and refreshes postponed before a self-refresh, are not counted | the rule as the block's architecture defines it; a refresh-debt counter is a change of that definition |
| DDR3: not checked: power-down entry timings, tXPDLL, tXPR and the initialisation sequence, write leveling, MPR, DLL-off, rank-to-rank turnaround; tXSDLL applies to RD only; the tRAS lockout of auto-precharge only through tRC | stated in `doc/ddr3/rules.rst`; each is a missed violation, never a false one |
| DDR3: after a reset of the checker alone, banks are unknown (not checked until closed or opened), the mode falls back to the configuration (a DRAM programmed otherwise can raise false faults until its next MRS) and a rank in self-refresh is taken as power-down | the checker cannot see the state from before its reset |
| DDR3: COMMIT validation rejects only zero limits and tREFI not above tRFC, not the standard's nCK minimums or relations such as tRC >= tRAS + tRP | a limit set below the standard's only misses violations |
| DDR3: RANKS 3 and 4 and HIST_DEPTH above 64 (the 256 x 128 macro path of the history) are not built in the benches | the benches build PHASES 1, 2, 4 and RANKS 1, 2 at depths 16 and 64 |
| AXI4: after a capacity event or an unbalanced write (a missing WLAST, data with no address) the write side stops checking until a write-quiet point, which continuous write traffic may never reach; only the WR_LOST status bit shows it | a resynchronisation that never raises a false alarm needs per-ID counts of untracked writes and a data-order queue; not built |
| AXI4: a per-ID count of untracked reads that reaches 15 leaves that ID unchecked until the next ARESETn | capacity bound of the read tracker; never a false alarm |
| AXI4: a reset of the checker alone during traffic (ARESETn high) raises false faults for transactions in flight; VALID_RESET is not checked in the first cycle after the checker's own reset | the checker cannot see transactions from before its reset; the specification makes a quiet interface at the checker's reset the integrator's obligation |
| AXI4: the RTL's assertions are not guarded against the state before the first reset | a bench must hold reset from time 0, as every bench here does |
| AXI4: DATA_W 256 to 1024 and HIST_DEPTH above 64 are built by `make elab` but not simulated; USER_W above 0 only at DATA_W 32 | the benches build DATA_W 32, 64, 128 and ID_W 8 |
| DDR3 and AXI4: the two slaves, configuration units and tops still repeat their wiring of the common pieces, and `axi4_checker.sv` repeats its per-channel wiring (the `duplicates` tool lists them) | the logic that is the same lives in `common/rtl/`; what is left is hook-up code that differs per block in names and fields |
