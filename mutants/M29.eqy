# M29 is equivalent: every field of status_o is assigned after its default, so the default's value
# never reaches the output
# make mutants fills in @GOLD@ (the repository) and @GATE@ (the mutant's copy of the RTL).
[gold]
read_slang -D SYNTHESIS --top sp_trace_buf --blackboxed-module fakeram_256x128 @GOLD@/common/tests/models/fakeram_256x128.sv @GOLD@/rtl/survey_probe_pkg.sv @GOLD@/rtl/sp_trace_ram.sv @GOLD@/rtl/sp_trace_buf.sv
prep -top sp_trace_buf

[gate]
read_slang -D SYNTHESIS --top sp_trace_buf --blackboxed-module fakeram_256x128 @GOLD@/common/tests/models/fakeram_256x128.sv @GATE@/rtl/survey_probe_pkg.sv @GATE@/rtl/sp_trace_ram.sv @GATE@/rtl/sp_trace_buf.sv
prep -top sp_trace_buf

[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
