// =============================================================================
// chv_alu_slice.sv : 8-bit add, logic and compare slice
// =============================================================================

module chv_alu_slice
  import chv_pkg::*;
(
  input  logic               i_start,
  input  logic               i_cin_start,
  input  logic               i_cin,
  input  logic               i_eq,
  input  logic [SLICE_W-1:0] i_x,
  input  logic [SLICE_W-1:0] i_y,
  input  logic               i_inv_y,
  input  logic               i_fn_and,
  input  logic               i_fn_or,
  input  logic               i_fn_xor,
  input  logic               i_inv_out,
  output logic [SLICE_W-1:0] o_res,
  output logic               o_cout,
  output logic               o_eq
);

  logic [SLICE_W-1:0] y_eff;
  logic               carry_in;
  logic [SLICE_W-1:0] sum;
  logic [SLICE_W-1:0] logic_res;

  // Adder with chained carry
  assign y_eff         = i_y ^ {SLICE_W{i_inv_y}};
  assign carry_in      = i_start ? i_cin_start : i_cin;
  assign {o_cout, sum} = {1'b0, i_x} + {1'b0, y_eff} + {{SLICE_W{1'b0}}, carry_in};

  // Equality chained from the lower slice of the element
  assign o_eq = (i_x == i_y) & (i_start | i_eq);

  // Bitwise functions
  always_comb begin
    if (i_fn_and) begin
      logic_res = i_x & y_eff;
    end else if (i_fn_or) begin
      logic_res = i_x | y_eff;
    end else begin
      logic_res = i_x ^ y_eff;
    end
  end

  assign o_res = (i_fn_and | i_fn_or | i_fn_xor) ? (logic_res ^ {SLICE_W{i_inv_out}}) : sum;

endmodule
