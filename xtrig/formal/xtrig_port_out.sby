# Asynchronous port output (xtrig_port_rst, xtrig_out with its pending bit, out crossing and
# pulse flop): the one-shot and delay as specified, each launch into the crossing delivered
# once at its latency (the crossing's properties bound in), with the resets and clears the
# matrix drives. Two free clocks; "clean" keeps the resets released after the start, "resets"
# leaves the port reset free.

[tasks]
clean
resets
cover

[options]
clean: mode prove
resets: mode prove
cover: mode cover
cover: depth 40
multiclock on

[engines]
clean: abc pdr
resets: abc pdr
cover: smtbmc bitwuzla

[script]
clean: read_slang -D FORMAL -D SYNTHESIS -f port_out.f --top xtrig_port_out_ftop
resets: read_slang -D FORMAL -D SYNTHESIS -G FREE_RESETS=1 -f port_out.f --top xtrig_port_out_ftop
cover: read_slang -D FORMAL -D SYNTHESIS -f port_out.f --top xtrig_port_out_ftop
prep -top xtrig_port_out_ftop

[files]
../rtl/xtrig_pkg.sv
../../common/rtl/cmn_sync.sv
../../common/rtl/cmn_hs_cross.sv
../rtl/xtrig_port_rst.sv
../rtl/xtrig_out.sv
xtrig_hs_props.sv
xtrig_out_props.sv
xtrig_port_out_ftop.sv
port_out.f
