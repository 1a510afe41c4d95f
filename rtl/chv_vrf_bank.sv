// =============================================================================
// chv_vrf_bank.sv : one register-file bank, one EG per register
// =============================================================================

module chv_vrf_bank
  import chv_pkg::*;
(
  input logic i_clk,

  input  logic [1:0]           i_rd_en,
  input  logic [1:0][     4:0] i_rd_reg,
  output logic [1:0][EG_W-1:0] o_rd_data,

  input logic            i_wr_en,
  input logic [     4:0] i_wr_reg,
  input logic [EG_W-1:0] i_wr_data,
  input logic [EG_W-1:0] i_wr_bit_en
);

  chv_ram_2r1w #(
    .DEPTH(BANK_DEPTH),
    .WIDTH(EG_W)
  ) u_ram (
    .i_clk      (i_clk),
    .i_rd_en    (i_rd_en),
    .i_rd_addr  (i_rd_reg),
    .o_rd_data  (o_rd_data),
    .i_wr_en    (i_wr_en),
    .i_wr_addr  (i_wr_reg),
    .i_wr_data  (i_wr_data),
    .i_wr_bit_en(i_wr_bit_en)
  );

endmodule
