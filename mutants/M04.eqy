# M04 is equivalent: the stage-word case of cfg_merge has an item for each of the 8 values of its
# 3-bit word, so its default arm is never taken
# make mutants fills in @GOLD@ (the repository) and @GATE@ (the mutant's copy of the RTL).
[gold]
read_slang -D SYNTHESIS --top sp_slave @GOLD@/rtl/survey_probe_pkg.sv @GOLD@/rtl/sp_slave.sv
prep -top sp_slave

[gate]
read_slang -D SYNTHESIS --top sp_slave @GATE@/rtl/survey_probe_pkg.sv @GATE@/rtl/sp_slave.sv
prep -top sp_slave

[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
