// =============================================================================
// chv_mul_slice.sv : 8x8 signed or unsigned multiplier slice
// =============================================================================

module chv_mul_slice
  import chv_pkg::*;
  import chv_mul_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_enable,
    input  logic [SLICE_W-1:0] i_a,
    input  logic               i_a_signed,
    input  logic [SLICE_W-1:0] i_b,
    input  logic               i_b_signed,
    output logic [ PROD_W-1:0] o_product
);

  logic signed [  SLICE_W:0] a_ext;
  logic signed [  SLICE_W:0] b_ext;
  logic signed [   PROD_W-1:0] product;
  logic        [ PROD_W-1:0] product_r;

  // Nine-bit operands cover both signed and unsigned bytes
  assign a_ext   = {i_a_signed & i_a[SLICE_W-1], i_a};
  assign b_ext   = {i_b_signed & i_b[SLICE_W-1], i_b};
  assign product = PROD_W'(a_ext * b_ext);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      product_r <= '0;
    end else if (i_enable) begin
      product_r <= product[PROD_W-1:0];
    end
  end

  assign o_product = product_r;

endmodule
