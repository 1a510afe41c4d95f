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

  logic                     s1_valid_r;
  logic     [WIN_IDX_W-1:0] s1_entry_r;
  fpu_tag_t                 s1_tag_r;
  logic     [         15:0] s1_result_r;
  logic     [          4:0] s1_flags_r;
  logic                     s2_valid_r;
  logic     [WIN_IDX_W-1:0] s2_entry_r;
  fpu_tag_t                 s2_tag_r;
  logic     [         15:0] s2_result_r;
  logic     [          4:0] s2_flags_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_entry_r <= '0;
      s2_valid_r <= 1'b0;
      s2_entry_r <= '0;
    end else if (i_adv) begin
      s1_valid_r <= i_valid && !i_flush_mask[i_entry];
      s1_entry_r <= i_entry;
      s2_valid_r <= s1_valid_r && !i_flush_mask[s1_entry_r];
      s2_entry_r <= s1_entry_r;
    end else begin
      s1_valid_r <= s1_valid_r && !i_flush_mask[s1_entry_r];
      s2_valid_r <= s2_valid_r && !i_flush_mask[s2_entry_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      s1_tag_r    <= i_tag;
      s1_result_r <= result;
      s1_flags_r  <= flags;
      s2_tag_r    <= s1_tag_r;
      s2_result_r <= s1_result_r;
      s2_flags_r  <= s1_flags_r;
    end
  end

  assign o_valid  = s2_valid_r && i_adv;
  assign o_tag    = s2_tag_r;
  assign o_result = s2_result_r;
  assign o_fflags = s2_flags_r;
  assign o_busy   = s1_valid_r | s2_valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Simulation checks, which synthesis drops
  // verilator coverage_off
`ifndef SYNTHESIS
  chv_fpu_cmp_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      o_valid
  ) && !$isunknown(
      o_busy
  ));
`endif
  // verilator coverage_on

endmodule
