# Merge of an in crossing (xtrig_evt_merge at the matrix's widths): each event is delivered as
# its kind's bit or counted once in the merged count, never both, never neither; an offered
# transfer launches at the first ready cycle. One clock (the port's); k-induction.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 300

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -f merge.f --top xtrig_merge_ftop
prep -top xtrig_merge_ftop
async2sync

[files]
../rtl/xtrig_pkg.sv
../rtl/xtrig_evt_merge.sv
xtrig_merge_props.sv
xtrig_merge_ftop.sv
merge.f
