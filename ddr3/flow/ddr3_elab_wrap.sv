// ddr3_elab_wrap: the DDR3 checker with the slot struct of one RANKS and ROW_W set, for the
// elaboration check of several parameter sets (the top's slot_t must match its parameters).

module ddr3_elab_wrap
  import ddr3_pkg::*;
#(
    parameter int unsigned PHASES = DT_PHASES,
    parameter int unsigned RANKS = DT_RANKS,
    parameter int unsigned ROW_W = DT_ROW_W,
    parameter int unsigned HIST_DEPTH = DT_HIST_DEPTH
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                  [PHASES-1:0][    RANKS-1:0] cke_i,
    input  logic                  [PHASES-1:0][    RANKS-1:0] cs_n_i,
    input  logic                  [PHASES-1:0]                ras_n_i,
    input  logic                  [PHASES-1:0]                cas_n_i,
    input  logic                  [PHASES-1:0]                we_n_i,
    input  logic                  [PHASES-1:0][DT_BANK_W-1:0] bank_i,
    input  logic                  [PHASES-1:0][    ROW_W-1:0] address_i,
    input  logic                                              dfi_reset_n_i,
    input  logic                                              trig_i,
    input  cmn_pkg::cmn_slv_req_t                             slv_req_i,
    output logic                                              slv_gnt_o,
    output cmn_pkg::cmn_slv_rsp_t                             slv_rsp_o,
    output logic                                              trig_o,
    output logic                                              fault_o,
    output logic                                              irq_o
);

  typedef struct packed {
    logic [RANKS-1:0]     cke;
    logic [RANKS-1:0]     cs_n;
    logic                 ras_n;
    logic                 cas_n;
    logic                 we_n;
    logic [DT_BANK_W-1:0] bank;
    logic [ROW_W-1:0]     address;
  } slot_t;

  slot_t [PHASES-1:0] slots;

  always_comb begin
    for (int slot = 0; slot < PHASES; slot++) begin
      slots[slot].cke     = cke_i[slot];
      slots[slot].cs_n    = cs_n_i[slot];
      slots[slot].ras_n   = ras_n_i[slot];
      slots[slot].cas_n   = cas_n_i[slot];
      slots[slot].we_n    = we_n_i[slot];
      slots[slot].bank    = bank_i[slot];
      slots[slot].address = address_i[slot];
    end
  end

  ddr3_timing_checker #(
      .PHASES    (PHASES),
      .RANKS     (RANKS),
      .ROW_W     (ROW_W),
      .HIST_DEPTH(HIST_DEPTH),
      .slot_t    (slot_t)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dfi_slot_i   (slots),
      .dfi_reset_n_i(dfi_reset_n_i),
      .trig_i       (trig_i),
      .slv_req_i    (slv_req_i),
      .slv_gnt_o    (slv_gnt_o),
      .slv_rsp_o    (slv_rsp_o),
      .trig_o       (trig_o),
      .fault_o      (fault_o),
      .irq_o        (irq_o)
  );

endmodule
