// Binds the packer's property module into tcomp_pack, for every Verilator bench that lists it.

bind tcomp_pack tcomp_pack_props #(
    .RECORD_W  (RECORD_W),
    .NUM_FIELDS(NUM_FIELDS),
    .FIELDS    (FIELDS),
    .WORD_W    (WORD_W)
) u_pack_props (.*);
