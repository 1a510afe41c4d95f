// =============================================================================
// chv_fpu_cmp.sv : FP16 compare, min/max, sign injection, classify
// =============================================================================

module chv_fpu_cmp
  import chv_pkg::*;
  import chv_fpu_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Lane control
  input logic                 i_adv,
  input logic [WIN_DEPTH-1:0] i_flush_mask,

  // Operands, a from vs2 and b from vs1 or the scalar
  input logic                     i_valid,
  input logic     [WIN_IDX_W-1:0] i_entry,
  input fpu_tag_t                 i_tag,
  input fpu_op_e                  i_op,
  input logic     [         15:0] i_a,
  input logic     [         15:0] i_b,

  // Result
  output logic            o_valid,
  output fpu_tag_t        o_tag,
  output logic     [15:0] o_result,
  output logic     [ 4:0] o_fflags,
  output logic            o_busy
);

  // ===========================================================================
  // Stage 1: compare and select
  // ===========================================================================

  logic        a_nan;
  logic        b_nan;
  logic        any_snan;
  logic        both_zero;
  logic        equal;
  logic        less;
  logic [15:0] a_key;
  logic [15:0] b_key;
  logic        a_first;
  logic [15:0] result;
  logic [ 4:0] flags;

  // Ordering keys for non-NaN values, with -0 below +0
  function automatic logic [15:0] order_key(logic [15:0] value);
    return value[15] ? ~value : {1'b1, value[14:0]};
  endfunction

  function automatic logic [9:0] classify(logic [15:0] value);
    logic [9:0] cls;
    logic       exp_max;
    logic       exp_zero;
    logic       frac_zero;
    exp_max   = value[14:10] == 5'h1F;
    exp_zero  = value[14:10] == 5'h00;
    frac_zero = value[9:0] == '0;
    cls       = '0;
    if (exp_max && !frac_zero) begin
      cls[value[9]?9 : 8] = 1'b1;
    end else if (exp_max) begin
      cls[value[15]?0 : 7] = 1'b1;
    end else if (exp_zero && frac_zero) begin
      cls[value[15]?3 : 4] = 1'b1;
    end else if (exp_zero) begin
      cls[value[15]?2 : 5] = 1'b1;
    end else begin
      cls[value[15]?1 : 6] = 1'b1;
    end
    return cls;
  endfunction

  assign a_nan     = is_nan16(i_a[14:0]);
  assign b_nan     = is_nan16(i_b[14:0]);
  assign any_snan  = is_snan16(i_a[14:0]) | is_snan16(i_b[14:0]);
  assign both_zero = (i_a[14:0] == '0) && (i_b[14:0] == '0);
  assign a_key     = order_key(i_a);
  assign b_key     = order_key(i_b);
  assign equal     = !a_nan && !b_nan && ((i_a == i_b) || both_zero);
  assign less      = !a_nan && !b_nan && !both_zero && (a_key < b_key);
  assign a_first   = a_key < b_key;

  always_comb begin
    result = '0;
    flags  = '0;
    case (i_op)
      FPU_MIN, FPU_MAX: begin
        flags[FFLAG_NV] = any_snan;
        if (a_nan && b_nan) begin
          result = F16_QNAN;
        end else if (a_nan) begin
          result = i_b;
        end else if (b_nan) begin
          result = i_a;
        end else if (i_op == FPU_MIN) begin
          result = a_first ? i_a : i_b;
        end else begin
          result = a_first ? i_b : i_a;
        end
      end
      FPU_SGNJ:  result = {i_b[15], i_a[14:0]};
      FPU_SGNJN: result = {!i_b[15], i_a[14:0]};
      FPU_SGNJX: result = {i_a[15] ^ i_b[15], i_a[14:0]};
      FPU_MFEQ: begin
        result[0]       = equal;
        flags[FFLAG_NV] = any_snan;
      end
      FPU_MFNE: begin
        result[0]       = !equal;
        flags[FFLAG_NV] = any_snan;
      end
      FPU_MFLT: begin
        result[0]       = less;
        flags[FFLAG_NV] = a_nan | b_nan;
      end
      FPU_MFLE: begin
        result[0]       = less | equal;
        flags[FFLAG_NV] = a_nan | b_nan;
      end
      FPU_MFGT: begin
        result[0]       = !less && !equal && !a_nan && !b_nan;
        flags[FFLAG_NV] = a_nan | b_nan;
      end
      FPU_MFGE: begin
        result[0]       = !less && !a_nan && !b_nan;
        flags[FFLAG_NV] = a_nan | b_nan;
      end
      default:   result = {6'd0, classify(i_a)};
    endcase
  end

  // ===========================================================================
  // Stages 1 and 2: registers
  // ===========================================================================

  logic                     s1_valid;
  logic     [WIN_IDX_W-1:0] s1_entry;
  fpu_tag_t                 s1_tag;
  logic     [         15:0] s1_result;
  logic     [          4:0] s1_flags;
  logic                     s2_valid;

  chv_fpu_out #(
    .WIDTH(16)
  ) u_stage1 (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_adv       (i_adv),
    .i_flush_mask(i_flush_mask),
    .i_valid     (i_valid),
    .i_entry     (i_entry),
    .i_tag       (i_tag),
    .i_result    (result),
    .i_fflags    (flags),
    .o_valid     (),
    .o_held      (s1_valid),
    .o_entry     (s1_entry),
    .o_tag       (s1_tag),
    .o_result    (s1_result),
    .o_fflags    (s1_flags)
  );

  chv_fpu_out #(
    .WIDTH(16)
  ) u_stage2 (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_adv       (i_adv),
    .i_flush_mask(i_flush_mask),
    .i_valid     (s1_valid),
    .i_entry     (s1_entry),
    .i_tag       (s1_tag),
    .i_result    (s1_result),
    .i_fflags    (s1_flags),
    .o_valid     (o_valid),
    .o_held      (s2_valid),
    .o_entry     (),
    .o_tag       (o_tag),
    .o_result    (o_result),
    .o_fflags    (o_fflags)
  );

  assign o_busy = s1_valid | s2_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Simulation checks, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  chv_fpu_cmp_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(o_valid) && !$isunknown(o_busy));
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
