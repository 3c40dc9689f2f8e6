# tcomp_pack at the default field table: the staging register never holds more than
# STAGE_MAX bits, a cycle that writes no word holds less than a word, a word carries 1 to
# WORD_W bits, and no bit is lost or made, for every bundle sequence that meets the window
# bound of the specification. Unbounded, by k-induction.

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top tcomp_pack_ftop tcomp_pkg.sv tcomp_pack.sv tcomp_pack_ref.sv tcomp_pack_ftop.sv
prep -top tcomp_pack_ftop
async2sync

[files]
../rtl/tcomp_pkg.sv
../rtl/tcomp_pack.sv
tcomp_pack_ref.sv
tcomp_pack_ftop.sv
