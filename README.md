# survey-probe

On-chip assertion and trace instruments in synthesizable SystemVerilog for a mixed-signal
chip, on ASAP7 at 500 MHz. Each block watches one interface without touching it, flags
protocol and timing faults in hardware, and keeps the history that led up to them for
readout over its own request/grant register port.

| block | folder | what it does | state |
|---|---|---|---|
| `survey_probe` | `rtl/`, `tests/`, `flow/`, `formal/`, `mutants/` | watches the request/grant port of the shared sample SRAM: protocol and read-after-write ordering faults, a multi-stage trigger, an SRAM trace ring of the cycles around it | release 1.0 |
| `ddr3_timing_checker` | `ddr3/` | watches the command side of a DDR3 controller's DFI interface: the timing and bank-state rules of the DDR3 standard, per bank and per rank, exact to the nCK, and the refresh debt | built and tested; not yet signed off |
| `axi4_checker` | `axi4/` | watches one AXI4 interface, all five channels: the AXI4 protocol rules, write and read trackers, liveness, no false alarm after its own reset | built and tested; not yet signed off |
| `xtrig_matrix` | `xtrig/` | links the instruments' `trig_o`, `fault_o` and `trig_i` across clock domains: maps, channels, delays and one-shots, an event log of who fired first and when | built and tested; not yet signed off |
| `trace_comp` | `tcomp/` | a trace ring that stores one record per clock, compressed losslessly, in the same four macros | built and tested; not yet signed off |
| `snap_chain` | `snap/` | at a trigger, captures selected registers of the design under debug in one cycle and dumps them over a narrow chain into a snapshot memory | built and tested; not yet signed off |
| common pieces | `common/` | used by the blocks: 64-bit time base, register port front end and register frame, status bank, configuration shadow, history ring and its RAM wrapper, two-flop synchronizer, handshake crossing | |
| system bench | `tests/system/` | `survey_probe`, `ddr3_timing_checker` and `axi4_checker`, each on its own clock, linked through `xtrig_matrix` | |

The specification is in `doc/` (reStructuredText, start at `doc/index.rst`): survey_probe's
chapters at the top, then `doc/common/`, `doc/ddr3/`, `doc/axi4/`, `doc/xtrig/`,
`doc/tcomp/` and `doc/snap/`. Each block is usable alone: its file list
(`rtl/survey_probe.f`, `ddr3/rtl/ddr3_timing_checker.f`, `axi4/rtl/axi4_checker.f`,
`xtrig/rtl/xtrig_matrix.f`, `tcomp/rtl/trace_comp.f`, `snap/rtl/snap_chain.f`) names its own
files and the common files it uses, and nothing of another block. Only the system bench reads
several blocks. Each block's register slave drops its reads in flight at a reset, so `rst_ni`
is asserted only while the slave's master is reset with it or has no read outstanding to the
slave.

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
| `make test` | all, and the system bench (`make test-system`) | every cocotb bench through pytest: assertions on, random initial state, fixed seeds, bad input, reset in operation, a cycle watchdog in each bench, expected values from each block's Python reference model |
| `make elab` | all | Yosys `read_slang` of each block at several parameter sets: no latch, combinational loop, undriven or multiply driven net |
| `make coverage` | survey_probe | every bench again with Verilator line and user coverage, merged: lines and branch arms per RTL file and for the block against 90 %, and every cover point of the test plan |
| `make formal` | survey_probe, xtrig, tcomp | SymbiYosys, unbounded (k-induction or `abc pdr`), the key control properties; a task passes only on sby's PASS marker |
| `make mutants` | survey_probe | the 30 deliberate one-line RTL faults of `mutants/mutants.tsv`, each on its own copy of the RTL against the test its row names |
| `make pnr` | survey_probe | the stock OpenROAD flow to a routed layout, the report reader, then the two netlist runs (`make netlist-survey_probe` reruns those alone) |
| `make synth` | ddr3, axi4, xtrig, tcomp, snap | the stock flow's synthesis and floorplan with the timing report reader (`make synth-<block>`) |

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
| clock | 500 MHz (2000 ps) at the slow and fast corners, delays on all ports | routed, 0 DRC violations; worst setup slack +366.9 ps (the reset input's recovery at WC) and worst hold slack +10.6 ps (BC) over WC and BC, all paths (fmax 612 MHz); on the port paths, with minimum delays of 0 on the inputs and -50 ps on the outputs, worst hold +103.9 ps into the tap and +157.5 ps at the outputs (BC), worst setup +366.9 ps and +701.5 ps (WC); 27,048 standard cells and 4 macros, 9,002.7 um2 | `make pnr` |
| trigger latency | within 2 cycles of the event, the event's cycle in the ring | at most 2 cycles over 76 fires in `random_lockstep` (and 8 in `target_trigger_latency`) | `make test` (top bench) |
| commit | applies within 1 cycle of the sequencer's next stage-0 cycle | 0 cycles at most over 37 commits in `random_lockstep` (and 8 in `target_commit_latency`) | `make test` (top bench) |

The top bench prints these as `[make test] top bench, <case>: ...` lines and fails on a miss.

| sign-off check | required | measured | by |
|---|---|---|---|
| line coverage | 90 % | 806 of 808 lines (99.8 %); the two misses are unreachable `default` arms of the slave's stage-word decode | `make coverage` |
| branch coverage | 90 % | 299 of 301 branch arms (99.3 %), every arm of an `if`, `?:` and `case` counted | `make coverage` |
| cover points | every one hit | 34 of 34 points, every bin hit | `make coverage` |
| formal | key control properties proved unbounded | 11 proof tasks (safe reconfiguration on the shadow and the sequencer together; ordering checker against a per-id reference and against the newest granted write to a watched address, for any order of writes, reads and filter changes, at three sizes; grant latency at three limits; trace buffer port separation and bookkeeping at three depths; slave response order and latency) and 5 cover tasks pass | `make formal` |
| mutants | 30 faults, at most 2 waived | 27 caught by their tests, 3 proved equivalent with eqy, none waived | `make mutants` |
| netlist | the synthesized netlist passes one top-level test; started from X it leaves reset with every control output known | on the present RTL's synthesized netlist (ASAP7 cell models, the project's macro model): `target_capture_no_loss` passes, 3,072 of 3,072 cycles in the ring, trigger latency at most 2; in Icarus from X, `slv_gnt_o`, `slv_rsp_o`'s `rvalid` and `err`, `trig_o`, `fault_o` and `irq_o` are known in reset and in the 200 cycles after it | `make pnr` (`make netlist-survey_probe`) |

### ddr3_timing_checker

| target | required | measured | by |
|---|---|---|---|
| rules | every injected violation of every rule caught at limit - 1 nCK in every slot pair, none at the limit; no fault on long legal traffic | 309 cases pass: 69 of the model, 120 in the rules bench at (PHASES, RANKS, ROW_W) = (1, 1, 16), (2, 2, 14), (4, 1, 16), 42 in the top bench at PHASES 2, 1 and 4, 20 at the parameter builds, 58 in the refresh bench; every timing rule at limit - 1 nCK (one fault, its record and shortfall) and at the limit (none), in every slot pair, within one DFI cycle where the limit is short enough and across cycles (at the top level under sets the COMMIT accepts); legal-controller traffic with every rule at its boundary raises no fault; a RD chopped on the fly before a WR at the standard's READ-to-WRITE spacing and one nCK short; a COMMIT that clears or sets an enable, its S1 cycle from three cycles before to three after the violation, counted under the set of the violation's D cycle; a COMMIT that changes `freeze_count` or `trig_in_en`, a fault or `trig_i` on the pins of each cycle from three before to three after its S1 cycle and a SW_TRIGGER beside it, the history frozen after the count of the set that checked the trigger cycle's commands | `make test` (`ddr3/tests`) |
| refresh debt | a ninth postponed refresh is REFRESH_OWED at the exact nCK; 8 postponed or pulled in is no fault; the debt holds through self-refresh | 8 postponed then caught up: no fault; the ninth postponed with the tREFI tick in every slot at PHASES 2 and 4: a REF in the tick's slot or earlier gives none, one nCK later the fault in the tick's slot with its record; once per step from 8 to 9; debt over gaps each shorter than 9 x tREFI; 8 pulled in then a fault at tick 17; debt carried across self-refresh; a COMMIT of tREFI inside an interval; 120 random schedules per PHASES against a separate count in the model; COMMIT validation: every limit at the standard's floor and one below, each relation at its boundary both ways, every CL/CWL pair | `make test` (`ddr3/tests/refresh`) |
| parameter range | RANKS 1 to 4, PHASES 1, 2 and 4, HIST_DEPTH up to 256 (the history on the macros) | builds p2r3 (PHASES 2, RANKS 3, ROW_W 13, depth 256 on four `fakeram7_64x256`), p4r4 (4, 4, 16, 128 on two), p1r4 (1, 4, 15, 256 on one `fakeram_256x128`): legal run with the full frozen ring read back, perturbed run, the directed timing cases on the highest rank; a start without reset from time 0 at p2r1 and p2r3 | `make test` (top bench) |
| `trig_o` | within 3 DFI cycles of the violating command's cycle | 3 cycles on every violation | `make test` (top bench) |
| clock | 500 MHz on ASAP7 | before placement (ideal clock, no wires): 34,770 standard cells and one `fakeram7_64x256`, worst setup slack +741.8 ps, the time base's incrementer the worst register path; worst hold -42.8 ps (the reset's removal check, unbuffered before placement) | `make synth-ddr3` |

### axi4_checker

| target | required | measured | by |
|---|---|---|---|
| rules | every rule's injected violation caught, none on its nearest legal case; no fault on long legal random traffic | 1,604 cases pass: 656 of the model; the top bench at (DATA_W, ID_W) = (64, 4), (32, 4), (128, 4), (64, 8) and the parameter builds d64u8 (USER_W 8, MAX_WR and MAX_RD 32, HIST_DEPTH 256 on four macros), d256i1 (DATA_W 256, ID_W 1, MAX_WR, MAX_RD and EARLY_W 1) and d1024i8 (DATA_W 1024, ID_W 8, USER_W 32): each rule's directed violation with its record and its nearest legal case, legal runs with the trackers full and the frozen ring read back, perturbed runs, the capacity events, a start without reset, a COMMIT that changes `freeze_count` or `trig_in_en` with its S1 cycle from three cycles before to three after a trigger's E cycle (the ring frozen after the count of that E cycle); 58 in the reset bench | `make test` (`axi4/tests`) |
| own reset | a reset of the checker alone during traffic raises no false alarm; checking back after ARESETn or SYNC | the checker's reset at five points of random traffic per build with beats in flight and VALIDs waiting across it: no fault, the unplaced count as the model's; an orphan B, an R with no read and a missing WLAST caught after ARESETn and after SYNC; UNSTABLE, VALID_DROP and address rules from the first cycle; VALID_RESET in the first cycle | `make test` (`axi4/tests/reset`) |
| `trig_o` | within 2 cycles of the violating handshake | 2 cycles on every violation | `make test` (top bench) |
| clock | 500 MHz on ASAP7 | before placement (ideal clock, no wires): 40,585 standard cells and one `fakeram7_64x256`, worst setup slack +887.0 ps, the time base's incrementer the worst register path; worst hold -42.8 ps (the reset's removal check, unbuffered before placement) | `make synth-axi4` |

### xtrig_matrix

| target | required | measured | by |
|---|---|---|---|
| delivery | every event delivered or counted as merged, never both, never neither, at clock ratios 1:4 to 4:1 and drifting | 0 both and 0 neither in every random case, e.g. 1,197 events (848 delivered, 349 merged) at the default build, 3,860 (3,635, 225) at PORTS 16 with drifting clocks; with 48 port resets per case, the only events not counted are those the reset table discards; a pin held across port resets of 100 ps to 4 ns at port clocks of 500 ps to 8 ns gives one delivered event after each reset | `make test` (`xtrig/tests`) |
| latency, same-clock ports | input event to output pulse within 3 `clk_i` cycles | 2 cycles | `make test` (top bench) |
| latency, asynchronous ports | within 3 source + 3 `clk_i` + 3 destination cycles | at most 0.89 of the bound (8,032 of 9,012 ps at 4:1 to 4:1) over every path class and ratio, idle paths, delay 0 | `make test` (top bench) |
| COMMIT | one configuration per cycle | 40 COMMITs under traffic per build, 29 to 40 of them next to a port event, no output from a mix; proved unbounded through the map, one-shot and delay | `make test`, `make formal` |
| crossing | the handshake's delivery-or-count property, proved unbounded | 13 proof tasks pass: the crossing alone (one transfer in flight, each launch delivered once at the second destination edge, payload read as launched), the merge (each event its kind's bit or one unit of the count), the port input and output as the matrix wires them with the port reset free | `make formal` (`formal-xtrig`) |
| clock | 500 MHz on ASAP7 on `clk_i` and every port clock | before placement (ideal clocks, no wires), defaults: 28,315 standard cells, worst setup slack +1,082.5 ps (an output path of `port_trig_o` with its 40 % output delay), worst hold -42.8 ps (the reset's removal check, unbuffered before placement) | `make synth-xtrig` |

63 cases pass (with the synchronizer and handshake benches in `common/tests/cdc/`) at three
builds: the defaults (4 ports, ports 2 and 3 asynchronous), PORTS 2 with CHANNELS 8 and EXT_IN
0, PORTS 16 with CHANNELS 1 and EXT_IN/EXT_OUT 4.

### trace_comp

| target | required | measured | by |
|---|---|---|---|
| lossless | every input record back, bit for bit, from the oldest sync point to the stop | 93,221 records decoded from the ring read over the slave and compared, on the worst case (every field changing every cycle), long runs, runs at saturation, deltas at the short-form limit, a trigger inside a run, a wrap that cuts a token, random streams at 10, 50 and 100 % activity, reset in operation, a DISARM in the first granted cycle after reset and after it; three builds (1,024-word ring on four macros, 32 words in flops, a 123-bit record on 256-bit words) | `make test` (`tcomp/tests`) |
| compression | at least 4:1 records per word at 10 % activity, 1.5:1 at 50 % | 26.30:1 at 10 % (49,155 records in 1,869 words), 5.40:1 at 50 %, 3.00:1 at 100 %; the stream statistics are in `doc/tcomp/verification.rst` | `make test` (top bench) |
| one word per cycle | the worst case never needs more than one word per cycle; the packer never overflows | bound of 184 staged bits at the default record (proof in `doc/tcomp/format.rst`); model peak 167 on the worst stream; proved unbounded on the packer | `make formal` (`formal-tcomp`), `make test` |
| clock | 500 MHz on ASAP7 | before placement (ideal clock, no wires): 23,223 standard cells and four `fakeram_256x128`, worst setup slack +939.7 ps (from the slave's S1 address flop, through the command decode, into the encoder's stream position), worst hold -42.8 ps (the reset's removal check, unbuffered before placement) | `make synth-tcomp` |

### snap_chain

| target | required | measured | by |
|---|---|---|---|
| capture | every selected segment captures the same cycle at the specified latency, bit-exact | capture of `data_i` of cycle T + 17 for `trig_i` in T at the defaults (CAP_LAT = SEGMENTS + 1), T + 6 and T + 7 at the 5- and 6-segment builds; every snapshot read over the slave equal to the model's capture | `make test` (`snap/tests`) |
| dump length | total selected bits / CHAIN_W plus the stages, no bubbles | B + SEGMENTS + 2 cycles (B beats, headers included): 210 at the defaults, 402 / 786 / 1,554 at 4 / 2 / 1 lanes, one value per select mask, each equal to the formula; trigger to done 2 x SEGMENTS + B + 6 = 230 | `make test` |
| chain integrity | a chain built wrongly reported broken at the right position | a segment missing, two swapped, one resized (within and beyond its record length): CHAIN_BROKEN at the first wrong segment, the dump marked BAD; the chain-length test finds 4, 5, 5 and 6 segments on the wrong chains | `make test` (top bench) |
| clock | 500 MHz on ASAP7 at 16 x 64 bits, CHAIN_W 8 | before placement (ideal clock, no wires): 25,096 standard cells and one `fakeram_256x128`, worst setup slack +659.2 ps (the time base's incrementer); worst hold -42.8 ps (the reset's removal check, unbuffered), before clock tree and hold repair | `make synth-snap` |

90 cases at four builds (16 x 64 bits at CHAIN_W 8, 5 mixed segments at CHAIN_W 1, 6 at
CHAIN_W 32, and the controller bench at two more), 3 of them known failures (below).

### System bench

| target | required | measured | by |
|---|---|---|---|
| cross-trigger | a violation at one instrument freezes the others' histories; the matrix log shows who fired first with the right times; each history holds the cycles around the moment | 8 cases at clock sets from 1:3.9 to 3.9:1 (each instrument injecting in turn, two violations 12 and 27 ns apart, the matrix slow and fast, a survey_probe reset in operation): the log's first entry, the first-event times and every `trig_i` edge at their predicted times; the worst `trig_i` latency 90 % of the 3 + 3 + 3 cycle bound; each frozen history read over its own slave equal to its model and bracketing the moment | `make test` (`make test-system`) |

## What was run and what was not

- survey_probe: lint, test, elab, coverage, formal and mutants run in `.ci/run`. `make pnr`
  ran once, outside CI, on the present RTL and constraints (the ordering checker's history
  rule and the SDC's minimum port delays included): the layout flow, the report reader and the
  two netlist runs (`make netlist-survey_probe`). The port timing step was added to `make pnr`
  after that run; it and the new report reader then ran on the same work folder, and the
  figures above are theirs. Both netlist runs are zero-delay functional simulations; timing
  is the report reader's. The flow's metrics give each slack as the worst over WC and BC; the
  port timing step gives the port paths per corner.
- The DDR3 and AXI4 checkers, the cross-trigger matrix, the trace compressor and the snapshot
  chain: lint, test and elab run in `.ci/run`, and the formal jobs of the matrix and the
  compressor with `make formal`. `make synth` ran once on each block's present RTL and
  constraints, outside CI. None has coverage, mutants or a layout run yet: those come with
  each block's release.
- A design review read the RTL of the matrix and of the snapshot chain against their
  specifications: in full `cmn_sync`, `cmn_hs_cross` and the matrix's reset bridge, port
  input, merge, output stage, external inputs, core, log, configuration, package and top, and
  the chain's segment, deserializer, sequencer, memory, configuration, controller, package and
  top; in part the two status units and the matrix's slave; not the chain's slave or the
  register packages. It found a lost event after a short port reset and a hang after an
  abandoned dump, both fixed with tests that fail on the earlier RTL, and the matrix and chain
  items of the known issues below.

## Known issues

| item | reason |
|---|---|
| survey_probe: the fault, trigger and landed-commit counters' saturation at 0xFFFF is tested in the unit benches, not at the top (the slave error count's is) | each needs about 65,000 events on the watched port or in the sequencer, beyond the top bench's time budget |
| survey_probe: the trace buffer's rule that a read arriving in PRE or POST is dropped is not tested | the slave never sends one (`make formal` proves it); at the unit, the buffer's own assertion stops any bench that drives one |
| survey_probe: some faults are caught by one directed case only (DISARM in DONE signalling done; the reset value of the tap's `trig_i` flop; the first-fault record and the counter restart in a CLEAR-with-fault cycle; the once-per-wait guard of the grant-latency checker; counter saturation, default build only) | found by planting one-line faults with the RTL's assertions compiled out; no second case covers them |
| survey_probe: the proofs do not cover the comparator match logic, the tap, the request-stable checker, the status counters or the register contents; the RAM macro is a stand-in with zero read data in the proofs | those are checked by the benches against the model; the ring contents by the trace-buffer and top benches |
| survey_probe: a time-base load during a capture breaks the rule that rebuilds record times across the load; records do not show where a load happened | specified (the rule holds on each side of the load); software aligns instruments before arming |
| survey_probe: in the minimum checker-bank build (WR_TRACK 1) the random filter-change case lets a filtered-out write in by its address's entry only about 5 times | the directed filter-change case covers that rule in every build; the test-time budget |
| survey_probe: `sp_slave`, `sp_cfg_shadow` and `sp_trace_ram` repeat parts of the common register front end, configuration shadow and RAM wrapper, which came later | the released block keeps its verified units; moving it onto the common pieces is a change for a later release |
| DDR3: not checked: power-down entry timings, tXPDLL, tXPR and the initialisation sequence, write leveling, MPR, DLL-off, rank-to-rank turnaround, the DFI data path (write- and read-data enables); tXSDLL applies to RD only; the tRAS lockout of auto-precharge only through tRC | not built yet; stated in `doc/ddr3/rules.rst`; each is a missed violation, never a false one |
| DDR3: after a reset of the checker alone, banks are unknown (not checked until closed or opened), the mode falls back to the configuration (a DRAM programmed otherwise can raise false faults until its next MRS) and a rank in self-refresh is taken as power-down | the checker cannot see the state from before its reset |
| DDR3: some rule cases run only in the rules bench, not at the top: same-cycle slot pairs of rules whose standard floor is at least PHASES, read-to-write within one DFI cycle (but a chopped RD's, BC4 fixed or on the fly, at PHASES 4), read-to-write across an MRS (needs CL 16 with CWL 5), the small tFAW case | their limit sets are below the DDR3 standard's floors, so the COMMIT now rejects them over the register port; the rules bench takes the configuration as a port |
| DDR3: not checked by the refresh rule: the standard's longest interval of 9 x tREFI between REFs after pulled-in refreshes, and the extra REF between a self-refresh exit and the next entry; tREFI above 6,240 nCK is not tested; two-rank refresh cases are directed at PHASES 1 only | the debt counter as specified in `doc/ddr3/rules.rst`; each is a missed violation, never a false one |
| DDR3: the debt stops at 9, so refreshes owed beyond the ninth are not counted and a later step from 8 to 9 after a long stall may not fault again; after `rst_ni` alone the debt restarts at 0 | one fault per step from 8 to 9 as specified; never a false one |
| DDR3: limits given by the standard in ns only (tRCD, tRP, tRAS, tRC, tWR, tFAW, tRFC, tREFI) have no floor at COMMIT beyond nonzero and the relations; tCKESR against tCKE + 1 and nWR against tWR are not checked; tREFI below 4 nCK is rejected by the checker's own floor | the checker does not know tCK; one tREFI tick per DFI cycle at most |
| DDR3: REG_VERSION still reads 0x0001_0000 after the refresh rule and the COMMIT reasons changed; the rules unit's stage-E figures in `doc/ddr3/rules.rst` are from before the change | a version change of the register map is a release decision; `make synth-ddr3` gives the block's figure |
| DDR3: the rules bench is not built at RANKS 3 or 4; the directed cases on the highest rank are a subset (default limits with the earlier event in slot 0, small limits at shift 0; no state, burst or refresh cases); ROW_W 13 only at one build | the parameter builds run the top bench's legal, perturbed and directed timing cases only, within the test-time budget |
| DDR3: a start without reset from time 0 runs at two builds, one seed, 40 cycles | the shortest case that shows the assertions hold off until the first reset |
| DDR3: READ to WRITE is timed from the latest RD only, so a BL8 RD followed within tCCD by a chopped RD (itself a TCCD fault) can hide a TRTW violation of the BL8 RD by up to 2 nCK | only the latest event of a class keeps its burst term; a missed violation, never a false one |
| DDR3: random legal traffic spaces a chopped RD and the next WR by the BL8 term, except in the rules bench's `legal_traffic_chopped_reads`, which reaches the short limit 1 to 2 times per build | the directed cases check that limit and one below it in every slot pair |
| DDR3: the history's set across a COMMIT is simulated with a command in every trigger cycle; a `trig_i` or SW_TRIGGER in a cycle with no command on the pins is not run across a COMMIT | the specification's rule names the set that checks the trigger cycle's commands, which is that cycle's D-cycle copy with or without a command; test-time budget |
| DDR3: no coverage, formal, mutants or layout run; `make synth-ddr3` at the default parameters only | the block's sign-off comes with its release |
| AXI4: after a capacity event or an unbalanced write (a missing WLAST, data with no address) the write side stops checking until a write-quiet point, which continuous write traffic may never reach; only the WR_LOST status bit shows it | the data-order queue and the per-ID counts of untracked writes are not built yet |
| AXI4: a per-ID count of untracked reads that reaches 15 leaves that ID unchecked until the next ARESETn | capacity bound of the read tracker; never a false alarm |
| AXI4: the full rule list (exclusive pairing of read and write, AxLEN limits per burst type, AxCACHE/AxLOCK combinations, AxPROT/AxQOS/AxREGION and user-signal stability, read data before its address, X on VALID and READY) is not yet gone through, and the rules not checked are not yet listed | not built yet |
| AXI4: after a reset of the checker alone with no later ARESETn assertion or SYNC command, the tracker rules stay off; only UNSYNC and REG_UNPLACED show it | beats from before the reset cannot be placed from the traffic alone |
| AXI4: a SYNC given while a transaction is in fact in flight raises faults for it (B_NO_ADDR, R_NO_READ, WLAST, WSTRB); a B or R beat already waiting at the SYNC is neither checked nor counted | SYNC is software's word that the interface is quiet (specified); a waiting beat's rules are decided in its first VALID cycle |
| AXI4: in the first cycle after the checker's reset a VALID drop or a payload change against the cycle before is missed, and READY_WAIT counts from that cycle | the waiting state from before the reset is not kept |
| AXI4: the tap's ARESETn flop has no reset and needs a clock edge while `rst_ni` is low | it must hold the pin's value in reset so that VALID_RESET checks from the first cycle; a synchronous release of `rst_ni` gives the edge |
| AXI4: the checker's reset during traffic is simulated at two builds (d64i4, d32i4), with at most three VALIDs waiting across it and no early write data in the random part | the other builds run it in the model only, within the test-time budget |
| AXI4: the directed rule cases run at ID_W 4 and up only, and eight of them (4-byte writes with strobe 0xF at addresses such as 0x140) not at DATA_W 1024; DATA_W 512 and ADDR_W other than 32 are not simulated; user signals are not perturbed | the cases' IDs and strobes are hand-worked for narrower buses; the parameter builds cover 256 and 1024 |
| AXI4: the existing `legal_traffic` case reads the history while the ring is still in POST, so every read returns `err` and no entry is compared there | the case is kept as it passed; the parameter builds' legal runs freeze the ring and compare every entry |
| AXI4: REG_VERSION still reads 0x0001_0000 after REG_UNPLACED and SYNC were added | a version change of the register map is a release decision |
| AXI4: no coverage, formal, mutants or layout run | the block's sign-off comes with its release |
| DDR3, AXI4, xtrig, trace_comp, snap_chain: each block's slave repeats the decode of the common frame's fixed registers (identification, command, interrupts, status, time words, slave error log) and each top repeats its wiring of the common pieces; `axi4_checker.sv` repeats its per-channel wiring (the `duplicates` tool lists them) | the logic that is the same lives in `common/rtl/`; what is left differs per block in names and fields; a common fixed-page decode with the block's words as inputs would serve all five |
| xtrig: "exactly once" across a port reset is not proved; delivery-or-count is proved in pieces (the merge, the crossing, the port wiring), not as one end-to-end count; a single event-counter proof did not finish in 15 minutes | the benches check the reset table for every event; the pieces compose by construction |
| xtrig: the configuration proof leaves out the log's freeze count, the external-input filter and the fault enables, and runs at one parameter set (3 ports, 4 channels) | the benches check those against the model |
| DDR3, AXI4, xtrig, trace_comp, snap_chain: with the SDC's minimum port delays, hold before placement is negative (-42.8 ps in `make synth-<block>`, the reset's removal check with the reset not yet buffered; the paths from inputs straight into tap flops and from output flops against the 50 ps receiver hold are negative there too); hold at their ports is not shown until each block's layout run | hold is repaired after clock-tree synthesis in the layout flow, which has run for survey_probe only |
| xtrig: the incoming payload is read through an AND with the synchronized request straight into the map logic, with no capture flop; the AND is ordinary logic, so synthesis may merge it into complex cells, and a CDC tool will flag logic after the qualifier | a capture flop costs one `clk_i` cycle of the 3-cycle budget; the paths are bounded by `set_max_delay` in the SDC |
| xtrig: a port's reset is the AND of `rst_ni` and `port_rst_ni[k]` in plain logic, and the generated port resets have no test-mode bypass | harmless unless both resets change at once; no DFT in scope |
| xtrig: `xtrig/flow/constraint.sdc` names the default ports (4 ports, ports 2 and 3 asynchronous); another PORTS or PORT_ASYNC needs its clock and port lists edited | one SDC per layout build |
| xtrig: `make synth-xtrig` reports the worst slack over all clocks only, not per port clock or per crossing | the report reader reads the flow's summary metrics |
| xtrig: the first-event times are taken at delivery in `clk_i`: an asynchronous port's time includes its crossing latency (up to about 3 + 3 cycles) and, behind a busy crossing, a handshake round trip; the order of two ports is exact only beyond that margin | the times are the matrix's own; the specification states the latency per path |
| xtrig: an event in flight at a port reset can be discarded (the reset table of `doc/xtrig/crossing.rst`); the outcome of an event within a synchronizer's capture window is exact only in simulation | a reset ends the port's accounting for what it held; in silicon either listed outcome can occur, never both |
| xtrig: a merged count of 255 means 255 or more (MERGE_SAT), and back-to-back `trig_o` pulses of an instrument are one event | 8-bit count per transfer, far from the bound at 1:4 to 4:1; events are rising edges |
| xtrig: `cmn_hs_cross`'s clear inputs are safe only when the other side was reset at or before the clear | how the matrix uses them; a clear while the other side runs can deliver a payload being reloaded (found by `make formal`), so that use is unsupported |
| xtrig: the latency bound is checked on idle paths only (crossings free, delay 0); the PORTS 16 build runs 8 of 14 top cases without cover points; LOG_DEPTH 64 and counter saturation are not simulated | the targets are stated for idle paths; test-time budget |
| xtrig: no live level of each `port_trig_i`/`port_fault_i` in the registers, no level (set/clear) channels, and REARM re-arms the log and the one-shots together | not in the block's architecture |
| xtrig: no coverage, mutants or layout run | the block's sign-off comes with its release |
| trace_comp: a time-base load during a capture is not coded: decoded times run on from the last sync point until the next sync token | specified; software aligns instruments before arming |
| trace_comp: words before the oldest sync point (up to SYNC_WORDS words and one bundle) cannot be decoded after a wrap, and the room stop can end a capture before its post-trigger count so that the trigger stays decodable | specified (stop cause 2, ROOM_STOP) |
| trace_comp: the packer proof counts bits with the segment values held at zero and names internal flops of `tcomp_pack`; the encoder keeping within the window bound is checked in simulation only | the bits are checked bit-exact in the benches; the bound property is bound into every top build |
| trace_comp: two field tables are simulated (the default and a 123-bit record on 256-bit words in flops); the elaboration stops on a bad table and 256-bit words on the 64 x 256 macros are not run; while capturing, the ring's counters are compared only in IDLE and DONE | test-time budget; `make elab` builds four sets |
| trace_comp: the compression figures rest on the bench's stream generator (statistics in `doc/tcomp/verification.rst`), with a valid record every cycle | the target's stream is defined there |
| trace_comp: no coverage, mutants or layout run | the block's sign-off comes with its release |
| snap_chain: a dump abandoned by its watchdog is abandoned in cycle t + B + 79 where the specification says a payload not all back by t + B + 80; a record that ends in the cycle before the abandon makes the CHAIN_BROKEN record name the segment before the expected one (strict known failures `abandon_cycle` at two builds, `abandon_record_end`) | the watchdog only guards against broken token wires; not yet settled between text and RTL |
| snap_chain: the header write and done cycle of an abandoned dump, its first-violation time and REG_DUMP_CYCLES after it are not fixed by the specification, and the abandon window is not compared cycle by cycle | the specification leaves them open |
| snap_chain: `trig_o` pulses on TRIG_MISSED, which is enabled at reset: linked through the matrix so that its own pulse returns to its `trig_i`, it takes a spurious snapshot after every real one | integration rule: do not route the chain's port to a channel that feeds its own input, or disable TRIG_MISSED |
| snap_chain: capture latency is SEGMENTS + 1 cycles (17 at the defaults, 33 at 32 segments); triggers are missed for 2 x SEGMENTS + B + 5 cycles after an accepted one (229 at the defaults) | fixed from the parameters as the architecture gives; the capture register is the shift register (no double buffer) |
| snap_chain: `ctl_o` leaves each segment through a 5-bit decrement, and no pipeline stage can be added between distant segments (an extra stage shifts the capture and reads as a chain-length error) | no path crosses more than one segment; long wires are the integrator's placement |
| snap_chain: a select pass runs only at a COMMIT that changes the mask: the same mask cannot be sent again (after a select watchdog, say) without committing another one first | no re-select command |
| snap_chain: a landing COMMIT, a REARM or a chain-test start takes its idle cycle from every trigger source, so a `trig_i` or software trigger in that one cycle is counted as missed | so that a held `trig_i` or a periodic timer can never lock the configuration |
| snap_chain: that a trigger in a landing cycle takes its sources from the copy before the landing (its `trig_in_en` and `periodic_en`) is specified but not simulated across a COMMIT that changes either; the landing cases keep both unchanged | the landing cases pin the fault gate's cycle; the sources are gated in the deciding cycle by construction |
| snap_chain: CHAIN_W is a power of two from 1 to 32 and SEGMENTS at most 32; the lanes in use are a configuration field checked at COMMIT | the select mask fits one word; the shifter takes powers of two |
| snap_chain: not simulated: 32 segments, snapshot memories above 1,024 words, CHAIN_W 2 and 16 at the top, more than one extra segment, slow return paths at the top level; counter saturation tested for TRIG_FULL only | test-time budget; `make elab` builds ten sets |
| snap_chain: no coverage, formal, mutants or layout run | the block's sign-off comes with its release |
| system bench: fixed parameter sets (survey_probe TRACE_DEPTH 64, DDR3 PHASES 2 RANKS 1 depth 16, AXI4 DATA_W 32 depth 16, the matrix with no same-clock port, delay 0 and one-shot outputs), only survey_probe is reset in operation, and each instrument injects one kind of fault (an orphan response, an MRS to a reserved register, the traffic generator's AXI4 faults) | the shortest set that shows the cross-trigger path; each block's own benches cover its range |
| system bench: it imports the survey_probe, DDR3 and AXI4 top benches and replaces their cover-point functions with no-ops (both of the latter name a cover point `top.rule`) | the instruments' own benches are reused unchanged |
