# Handshake crossing (cmn_hs_cross): one transfer in flight, delivered once at its latency,
# the payload read equals the payload launched. Two free clocks; "clean" keeps the resets and
# clears low after the start, "resets" leaves them free (payload property only).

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
clean: read_slang -D FORMAL -D SYNTHESIS -f hs.f --top xtrig_hs_ftop
resets: read_slang -D FORMAL -D SYNTHESIS -G FREE_RESETS=1 -f hs.f --top xtrig_hs_ftop
cover: read_slang -D FORMAL -D SYNTHESIS -f hs.f --top xtrig_hs_ftop
prep -top xtrig_hs_ftop

[files]
../../common/rtl/cmn_sync.sv
../../common/rtl/cmn_hs_cross.sv
xtrig_hs_props.sv
xtrig_hs_ftop.sv
hs.f
