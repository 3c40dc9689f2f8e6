# M25 is equivalent: every field of tap_o is assigned after its default, so the default's value
# never reaches the output
# make mutants fills in @GOLD@ (the repository) and @GATE@ (the mutant's copy of the RTL).
[gold]
read_slang -D SYNTHESIS --top sp_tap @GOLD@/rtl/survey_probe_pkg.sv @GOLD@/rtl/sp_tap.sv
prep -top sp_tap

[gate]
read_slang -D SYNTHESIS --top sp_tap @GATE@/rtl/survey_probe_pkg.sv @GATE@/rtl/sp_tap.sv
prep -top sp_tap

[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
