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

  logic                     enable_r;
  logic signed [ SLICE_W:0] a_r;
  logic signed [ SLICE_W:0] b_r;
  logic signed [PROD_W-1:0] product;
  logic        [PROD_W-1:0] product_r;

  // Operand register
  // Nine-bit operands cover both signed and unsigned bytes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      a_r      <= '0;
      b_r      <= '0;
    end else begin
      enable_r <= i_enable;
      if (i_enable) begin
        a_r <= $signed({i_a_signed & i_a[SLICE_W-1], i_a});
        b_r <= $signed({i_b_signed & i_b[SLICE_W-1], i_b});
      end
    end
  end

  // Product register
  assign product = PROD_W'(a_r * b_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      product_r <= '0;
    end else if (enable_r) begin
      product_r <= $unsigned(product);
    end
  end

  assign o_product = product_r;

endmodule
