// ddr3_rules_tb: bench harness of the rules unit: tap, decode and mode in front of the rules,
// with the slot struct built from RANKS and ROW_W and the configuration as a plain port.

module ddr3_rules_tb
  import ddr3_pkg::*;
#(
    parameter int unsigned PHASES = 2,
    parameter int unsigned RANKS  = 1,
    parameter int unsigned ROW_W  = 16
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic [PHASES*(2*RANKS+6+ROW_W)-1:0] dfi_slot_i,
    input  logic                                dfi_reset_n_i,
    input  logic [       $bits(ddr3_cfg_t)-1:0] cfg_i,
    output logic [           DT_NUM_FAULTS-1:0] fault_o,
    output logic [      $bits(ddr3_viol_t)-1:0] viol_o,
    output logic [PHASES*$bits(ddr3_cmd_t)-1:0] cmd_o
);

  typedef struct packed {
    logic [RANKS-1:0] cke;
    logic [RANKS-1:0] cs_n;
    logic             ras_n;
    logic             cas_n;
    logic             we_n;
    logic [2:0]       bank;
    logic [ROW_W-1:0] address;
  } tb_slot_t;

  tb_slot_t   [PHASES-1:0] tap_slot;
  logic                    tap_reset_n;
  logic                    tap_trig;
  ddr3_cmd_t  [PHASES-1:0] cmd_d;
  ddr3_cmd_t  [PHASES-1:0] cmd_e;
  bl_mode_e   [ RANKS-1:0] bl_mode;
  ddr3_mode_t              mode_e;
  ddr3_viol_t              viol;

  ddr3_tap #(
      .PHASES(PHASES),
      .slot_t(tb_slot_t)
  ) u_tap (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dfi_slot_i   (dfi_slot_i),
      .dfi_reset_n_i(dfi_reset_n_i),
      .trig_i       (1'b0),
      .slot_o       (tap_slot),
      .dfi_reset_n_o(tap_reset_n),
      .trig_o       (tap_trig)
  );

  ddr3_decode #(
      .PHASES(PHASES),
      .RANKS (RANKS),
      .slot_t(tb_slot_t)
  ) u_decode (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .slot_i    (tap_slot),
      .dram_rst_i(!tap_reset_n),
      .bl_mode_i (bl_mode),
      .cmd_d_o   (cmd_d),
      .cmd_o     (cmd_e)
  );

  ddr3_mode #(
      .PHASES(PHASES),
      .RANKS (RANKS)
  ) u_mode (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .cmd_d_i   (cmd_d),
      .dram_rst_i(!tap_reset_n),
      .cfg_i     (ddr3_cfg_t'(cfg_i)),
      .bl_mode_o (bl_mode),
      .mode_o    (mode_e)
  );

  ddr3_rules #(
      .PHASES(PHASES),
      .RANKS (RANKS)
  ) u_rules (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .cmd_i  (cmd_e),
      .mode_i (mode_e),
      .fault_o(fault_o),
      .viol_o (viol)
  );

  assign viol_o = viol;
  assign cmd_o  = cmd_e;

endmodule
