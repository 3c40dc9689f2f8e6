# survey-probe

An on-chip assertion and trace instrument in synthesizable SystemVerilog for one
request/grant memory port (the shared sample SRAM port of a mixed-signal chip). It watches the
port without touching it, flags protocol and read-after-write ordering faults in hardware,
fires a trigger on a programmed sequence of events, and keeps the cycles before and after the
trigger in an SRAM ring on ASAP7, read out over its own request/grant slave port.

The specification is in `doc/` (reStructuredText, start at `doc/index.rst`).

## What is in the block

| unit | file | what it does |
|---|---|---|
| tap | `rtl/sp_tap.sv` | registers the watched port, address-window hit per request and per response |
| checker bank | `rtl/sp_checker_bank.sv`, `rtl/sp_chk_*.sv` | REQ_UNSTABLE, ORPHAN_RSP, ID_REUSE, GNT_TIMEOUT, RAW_MISMATCH, OUTSTANDING_OVF; sticky bits, counters, first-fault record |
| trigger sequencer | `rtl/sp_trig_seq.sv`, `rtl/sp_trig_cmp.sv` | TRIG_STAGES stages, each a comparator with repeat count, consecutive bit, timeout, invert |
| trace buffer | `rtl/sp_trace_buf.sv`, `rtl/sp_trace_ram.sv` | capture states, pre-trigger count, three capture modes, ring on 4 x `fakeram_256x128` |
| configuration shadow | `rtl/sp_cfg_shadow.sv` | staged and active copies of the one configuration struct, validated commit that lands only at the sequencer's idle point |
| slave | `rtl/sp_slave.sv` | register map and trace window on a request/grant slave port, fixed read latency 4 |
| top | `rtl/survey_probe.sv` | the six units wired, port structs as type parameters, `trig_o`, `fault_o`, `irq_o` from flops |

`rtl/survey_probe.f` is the synthesis file list. The macro's simulation model is the
project's own, `tests/models/fakeram_256x128.sv`, listed in `tests/models/models.f` and kept
out of the synthesis list.

## Build and test

Tools: Verilator 5.052, slang, Verible, Yosys with `read_slang`, Python 3.11 with cocotb 2.1,
cocotb-coverage 2.0 and pytest.

```
make lint    # Verilator --lint-only -Wall and slang -Wextra on all RTL, Verible format check
make test    # every cocotb bench through pytest (python -m pytest -q tests)
make elab    # Yosys read_slang of the whole design: no latch, loop, undriven or multi-driven net
```

The test command is `make lint test elab`; `.ci/run` installs the Python packages into a
virtual environment and runs it. Each target fails if its tool is missing.

The benches (`tests/<bench>/`) run on Verilator with assertions on, from random initial
state, on fixed seeds, with bad input and reset in operation; expected values come from the
Python reference model in `tests/sp_model/`, written from the specification.

| bench | unit under test |
|---|---|
| `tests/tap` | `sp_tap` |
| `tests/checker_bank` | `sp_checker_bank` and its checkers |
| `tests/cfg_seq` | `sp_cfg_shadow` with `sp_trig_seq` and `sp_trig_cmp` |
| `tests/trace_buf` | `sp_trace_buf` with `sp_trace_ram` |
| `tests/top` | `survey_probe`, against the whole-block model |

## Targets

| target | figure required | measured | by |
|---|---|---|---|
| capture | one record per clock, no loss, at 500 MHz on ASAP7 | 3,072 of 3,072 evaluated cycles in the ring in `target_capture_no_loss`; 9,827 of 9,827 over 14 captures in `random_lockstep`; 0 lost | `make test` (top bench) |
| clock | 500 MHz (2000 ps) at the slow and fast corners | routed with 0 DRC violations; worst setup slack +495 ps and worst hold slack +4 ps over the WC and BC corners (fmax 664 MHz); 20,349 standard cells and 4 macros, 8,300 um2 of instances | `make pnr` |
| trigger latency | within 2 cycles of the event, the event's cycle in the ring | at most 2 cycles over 168 fires in `random_lockstep` (and 8 in `target_trigger_latency`) | `make test` (top bench) |
| commit | applies within 1 cycle of the sequencer's next stage-0 cycle | 0 cycles at most over 41 commits in `random_lockstep` (and 8 in `target_commit_latency`) | `make test` (top bench) |

The top bench prints these figures as `[make test] top bench, <case>: ...` lines and fails on
a miss.

`make pnr` runs the stock OpenROAD flow (`flow/config.mk`, `flow/constraint.sdc`: one
2000 ps clock, 40 % of the period as delay on every port) and `flow/pnr_report.py`, which
fails on a routing violation or on negative setup or hold slack at either corner. It takes
about an hour and is not part of `.ci/run`.

## Known issues

| item | reason |
|---|---|
| the synthesized netlist's top-level test and its start-from-X run in Icarus are not built | they belong with `make pnr` for a release; `make pnr` itself runs the flow and judges routing and slack only |
| `coverage`, `formal` and `mutants` targets are not built | not yet part of the per-landing checks; the RTL's concurrent assertions run in every bench, but no property is proved |
| TRACE_DEPTH 64 and 128 build the ring as a behavioural array over 4,096 bits | the layout flow refuses such an array; the specification says so (trace buffer, RAM wrapper), elaboration does not stop it |
| the fault, trigger and landed-commit counters' saturation at 0xFFFF is tested in the unit benches, not at the top (the slave error count's is) | each needs about 65,000 events on the watched port or in the sequencer, beyond the top bench's time budget |
| the timestamp's wrap at 2**28 is not tested | out of reach in simulation; the counter has no load path to start it near the wrap |
| the trace buffer's rule that a read arriving in PRE or POST is dropped is not tested | the slave never sends one (it refuses trace reads while capture runs, from the same state flop); at the unit, the buffer's own assertion stops any bench that drives one |
| some faults are caught by one directed case only: DISARM in DONE signalling done; the reset value of the tap's `trig_i` flop; the first-fault record and the counter restart in a CLEAR-with-fault cycle; the once-per-wait guard of the grant-latency checker; counter saturation (default build only) | found by planting one-line faults with the RTL's assertions compiled out; no second case covers them |
| the benches' wall-time budgets were taken on a loaded machine | the total is measured by `.ci/run` |
