// =============================================================================
// chv_alu_shift.sv : one lane shifter with fixed-point rounding
// =============================================================================

module chv_alu_shift
  import chv_pkg::*;
  import chv_unit_pkg::*;
  import chv_alu_pkg::*;
#(
  parameter int unsigned WIDTH   = 8,
  parameter int unsigned PART_W  = WIDTH,
  parameter int unsigned SHAMT_W = $clog2(WIDTH),
  parameter int unsigned PARTS   = WIDTH / PART_W,
  parameter int unsigned PART_SW = (PARTS > 1) ? $clog2(PARTS) : 1
) (
  input  logic  [  WIDTH-1:0] i_value,
  input  logic  [SHAMT_W-1:0] i_amount,
  input  logic  [PART_SW-1:0] i_part,
  input  logic                i_left,
  input  logic                i_arith,
  input  vxrm_e               i_vxrm,
  output logic  [ PART_W-1:0] o_result,
  output logic                o_round
);

  // A lane narrower than the element gives one part of the result, so a
  // 32-bit shift can be made by a 16-bit output in two beats. The rounding
  // increment is valid with part 0 only.

  logic               fill;
  logic [2*WIDTH-1:0] right_window;
  logic [  WIDTH-1:0] left_window;
  // Only one part of each full shift is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*WIDTH-1:0] right_full;
  logic [  WIDTH-1:0] left_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ PART_W-1:0] right;
  logic [2*WIDTH-1:0] spill;
  logic               lsb;
  logic               half;
  logic               sticky;

  // Part windows
  assign fill         = i_arith & i_value[WIDTH-1];
  assign right_window = {{WIDTH{fill}}, i_value} >> (i_part * PART_W);
  assign left_window  = i_value << ((PARTS - 1 - i_part) * PART_W);

  // Shift
  assign right_full = right_window >> i_amount;
  assign left_full  = left_window << i_amount;
  assign right      = right_full[PART_W-1:0];
  assign o_result   = i_left ? left_full[WIDTH-1-:PART_W] : right;

  // Bits shifted out, top aligned
  assign spill  = {i_value, {WIDTH{1'b0}}} >> i_amount;
  assign lsb    = right[0];
  assign half   = spill[WIDTH-1];
  assign sticky = |spill[WIDTH-2:0];

  // Rounding increment
  assign o_round = round_increment(i_vxrm, lsb, half, sticky);

endmodule
