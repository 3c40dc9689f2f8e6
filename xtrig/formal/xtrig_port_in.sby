# Asynchronous port front end (xtrig_port_rst, xtrig_port_in with its merge and in crossing):
# the map stage gets exactly the payload launched, once, at its latency (the crossing's
# properties bound in), with the resets and clears the matrix drives. Two free clocks;
# "clean" keeps the resets released after the start, "resets" leaves the port reset free.

[tasks]
clean
resets
cover

[options]
clean: mode prove
resets: mode prove
cover: mode cover
cover: depth 60
multiclock on

[engines]
clean: abc pdr
resets: abc pdr
cover: smtbmc bitwuzla

[script]
clean: read_slang -D FORMAL -D SYNTHESIS -f port_in.f --top xtrig_port_in_ftop
resets: read_slang -D FORMAL -D SYNTHESIS -G FREE_RESETS=1 -f port_in.f --top xtrig_port_in_ftop
cover: read_slang -D FORMAL -D SYNTHESIS -f port_in.f --top xtrig_port_in_ftop
prep -top xtrig_port_in_ftop

[files]
../rtl/xtrig_pkg.sv
../../common/rtl/cmn_sync.sv
../../common/rtl/cmn_hs_cross.sv
../rtl/xtrig_evt_merge.sv
../rtl/xtrig_port_rst.sv
../rtl/xtrig_port_in.sv
xtrig_hs_props.sv
xtrig_port_in_props.sv
xtrig_port_in_ftop.sv
port_in.f
