// =============================================================================
// chv_alu_shift.sv : one lane shifter with fixed-point rounding
// =============================================================================

module chv_alu_shift
  import chv_pkg::*;
  import chv_unit_pkg::*;
  import chv_alu_pkg::*;
#(
  parameter int unsigned WIDTH   = 8,
  parameter int unsigned SHAMT_W = $clog2(WIDTH)
) (
  input  logic  [  WIDTH-1:0] i_value,
  input  logic  [SHAMT_W-1:0] i_amount,
  input  logic                i_left,
  input  logic                i_arith,
  input  vxrm_e               i_vxrm,
  output logic  [  WIDTH-1:0] o_result,
  output logic                o_round
);

  logic [  WIDTH-1:0] right;
  logic [2*WIDTH-1:0] spill;
  logic               lsb;
  logic               half;
  logic               sticky;

  // Shift
  assign right    = i_arith ? $unsigned($signed(i_value) >>> i_amount) : (i_value >> i_amount);
  assign o_result = i_left ? (i_value << i_amount) : right;

  // Bits shifted out, top aligned
  assign spill  = {i_value, {WIDTH{1'b0}}} >> i_amount;
  assign lsb    = right[0];
  assign half   = spill[WIDTH-1];
  assign sticky = |spill[WIDTH-2:0];

  // Rounding increment
  assign o_round = round_increment(i_vxrm, lsb, half, sticky);

endmodule
