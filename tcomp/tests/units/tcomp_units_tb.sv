// tcomp_units_tb: unit bench harness of trace_comp's packer and of its compare and encode
// stages, two independent chains at the default field table; the bound properties of the
// packer are bound into it.

module tcomp_units_tb
  import tcomp_pkg::*;
#(
    parameter int unsigned PW = 19
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // packer, driven by the bench
    input  logic                                          pk_clear_i,
    input  logic                                          pk_valid_i,
    input  logic                                          pk_end_i,
    input  logic [    (3+TC_DEF_NUM_FIELDS)*TC_SEG_W-1:0] pk_val_i,
    input  logic [(3+TC_DEF_NUM_FIELDS)*TC_SEG_LEN_W-1:0] pk_len_i,
    input  logic [                          TC_LEN_W-1:0] pk_total_i,
    output logic                                          pk_wr_o,
    output logic [                                 127:0] pk_word_o,
    output logic [                                   8:0] pk_word_bits_o,
    output logic                                          pk_done_o,
    output logic [                                   8:0] pk_occ_o,
    output logic                                          pk_ovf_o,
    // compare and encode, driven by the bench
    input  logic                                          cm_valid_i,
    input  logic [                   TC_DEF_RECORD_W-1:0] cm_rec_i,
    input  logic                                          cm_trig_i,
    input  logic [                         TC_TIME_W-1:0] cm_time_i,
    input  logic                                          en_clear_i,
    input  logic                                          en_cap_i,
    input  logic                                          en_stop_i,
    input  logic                                          en_trig_i,
    input  logic [                                  15:0] en_sync_words_i,
    output logic                                          l_valid_o,
    output logic                                          l_same_o,
    output logic                                          l_trig_o,
    output logic [                         TC_TIME_W-1:0] l_time_o,
    output logic [                   TC_DEF_RECORD_W-1:0] l_full_o,
    output logic [                 TC_DEF_NUM_FIELDS-1:0] l_changed_o,
    output logic [        TC_DEF_NUM_FIELDS*TC_SEG_W-1:0] l_code_o,
    output logic [    TC_DEF_NUM_FIELDS*TC_SEG_LEN_W-1:0] l_len_o,
    output logic [                          TC_LEN_W-1:0] l_rec_len_o,
    output logic                                          en_sync_o,
    output logic [                                PW-1:0] en_pos_o,
    output logic                                          bnd_valid_o,
    output logic                                          bnd_end_o,
    output logic [    (3+TC_DEF_NUM_FIELDS)*TC_SEG_W-1:0] bnd_val_o,
    output logic [(3+TC_DEF_NUM_FIELDS)*TC_SEG_LEN_W-1:0] bnd_len_o,
    output logic [                          TC_LEN_W-1:0] bnd_total_o,
    output logic                                          bnd_sync_o,
    output logic                                          bnd_trig_o,
    output logic [                                PW-1:0] bnd_tok_pos_o
);

  localparam int unsigned NumSeg = 3 + TC_DEF_NUM_FIELDS;

  tcomp_pack #(
      .WORD_W(128)
  ) u_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (pk_clear_i),
      .bnd_valid_i(pk_valid_i),
      .bnd_end_i  (pk_end_i),
      .bnd_val_i  (pk_val_i),
      .bnd_len_i  (pk_len_i),
      .bnd_total_i(pk_total_i),
      .wr_o       (pk_wr_o),
      .word_o     (pk_word_o),
      .word_bits_o(pk_word_bits_o),
      .done_o     (pk_done_o),
      .occ_o      (pk_occ_o),
      .ovf_o      (pk_ovf_o)
  );

  logic [TC_DEF_NUM_FIELDS-1:0][TC_SEG_W-1:0] l_code;
  logic [TC_DEF_NUM_FIELDS-1:0][TC_SEG_LEN_W-1:0] l_len;
  logic [NumSeg-1:0][TC_SEG_W-1:0] bnd_val;
  logic [NumSeg-1:0][TC_SEG_LEN_W-1:0] bnd_len;

  tcomp_compare u_compare (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (cm_valid_i),
      .rec_i      (cm_rec_i),
      .trig_i     (cm_trig_i),
      .time_i     (cm_time_i),
      .l_valid_o  (l_valid_o),
      .l_same_o   (l_same_o),
      .l_trig_o   (l_trig_o),
      .l_time_o   (l_time_o),
      .l_full_o   (l_full_o),
      .l_changed_o(l_changed_o),
      .l_code_o   (l_code),
      .l_len_o    (l_len),
      .l_rec_len_o(l_rec_len_o)
  );

  tcomp_encode #(
      .WORD_W(128),
      .PW    (PW)
  ) u_encode (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (en_clear_i),
      .cap_i        (en_cap_i),
      .stop_i       (en_stop_i),
      .trig_i       (en_trig_i),
      .sync_words_i (en_sync_words_i),
      .l_valid_i    (l_valid_o),
      .l_same_i     (l_same_o),
      .l_time_i     (l_time_o),
      .l_full_i     (l_full_o),
      .l_changed_i  (l_changed_o),
      .l_code_i     (l_code),
      .l_len_i      (l_len),
      .l_rec_len_i  (l_rec_len_o),
      .sync_o       (en_sync_o),
      .pos_o        (en_pos_o),
      .bnd_valid_o  (bnd_valid_o),
      .bnd_end_o    (bnd_end_o),
      .bnd_val_o    (bnd_val),
      .bnd_len_o    (bnd_len),
      .bnd_total_o  (bnd_total_o),
      .bnd_sync_o   (bnd_sync_o),
      .bnd_trig_o   (bnd_trig_o),
      .bnd_tok_pos_o(bnd_tok_pos_o)
  );

  assign l_code_o  = l_code;
  assign l_len_o   = l_len;
  assign bnd_val_o = bnd_val;
  assign bnd_len_o = bnd_len;

endmodule
