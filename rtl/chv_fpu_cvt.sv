// =============================================================================
// chv_fpu_cvt.sv : FP16 conversions, two stages
// =============================================================================

module chv_fpu_cvt
  import chv_pkg::*;
  import chv_fpu_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Lane control
  input logic                 i_adv,
  input logic [WIN_DEPTH-1:0] i_flush_mask,

  // Source element, zero-extended
  input logic                     i_valid,
  input logic     [WIN_IDX_W-1:0] i_entry,
  input fpu_tag_t                 i_tag,
  input fpu_op_e                  i_op,
  input frm_e                     i_rm,
  input logic     [         31:0] i_src,

  // Result
  output logic            o_valid,
  output fpu_tag_t        o_tag,
  output logic     [31:0] o_result,
  output logic     [ 4:0] o_fflags,
  output logic            o_busy
);

  // ===========================================================================
  // Operation decode
  // ===========================================================================

  typedef enum logic [1:0] {
    CONV_TO_INT = 2'd0,
    CONV_TO_F16 = 2'd1,
    CONV_DIRECT = 2'd2
  } conv_e;

  typedef struct packed {
    conv_e             conv;
    frm_e              rm;
    logic              round_odd;
    logic              int_signed;
    fpu_size_e         int_size;
    logic              sign;
    // to integer
    logic [15:0]       int_part;
    logic              int_nan;
    logic              int_inf;
    // to binary16
    logic signed [9:0] exp_b;
    logic [25:0]       sig;
    logic              sticky;
    logic              tiny;
    // direct result
    logic [31:0]       direct;
    logic [4:0]        direct_flags;
    logic              guard;
  } conv_pre_t;

  conv_pre_t pre;

  always_comb begin
    logic        [10:0] f16_sig;
    logic        [ 4:0] f16_exp;
    logic        [40:0] fixed;
    logic        [31:0] magnitude;
    logic        [ 5:0] lead;
    logic        [31:0] norm;
    logic        [ 7:0] f32_exp;
    logic        [22:0] f32_frac;
    logic signed [ 9:0] exp_orig;
    logic        [ 5:0] right;
    logic        [25:0] lost;
    logic               carry_at_min;
    logic        [ 3:0] sub_lead;

    pre          = '0;
    pre.rm       = i_rm;
    f16_exp      = (i_src[14:10] == '0) ? 5'd1 : i_src[14:10];
    f16_sig      = {i_src[14:10] != '0, i_src[9:0]};
    magnitude    = '0;
    lead         = '0;
    norm         = '0;
    f32_exp      = i_src[30:23];
    f32_frac     = i_src[22:0];
    exp_orig     = '0;
    right        = '0;
    lost         = '0;
    sub_lead     = '0;
    fixed        = '0;
    carry_at_min = 1'b0;

    case (i_op)
      FPU_CVT_RTZ_XU_F, FPU_CVT_RTZ_X_F, FPU_WCVT_RTZ_XU_F, FPU_WCVT_RTZ_X_F,
      FPU_NCVT_RTZ_XU_F, FPU_NCVT_RTZ_X_F:
      pre.rm = FRM_RTZ;
      default: pre.rm = i_rm;
    endcase

    case (i_op)
      FPU_CVT_XU_F, FPU_CVT_X_F, FPU_CVT_RTZ_XU_F, FPU_CVT_RTZ_X_F: begin
        pre.conv     = CONV_TO_INT;
        pre.int_size = SIZE_16;
      end
      FPU_WCVT_XU_F, FPU_WCVT_X_F, FPU_WCVT_RTZ_XU_F, FPU_WCVT_RTZ_X_F: begin
        pre.conv     = CONV_TO_INT;
        pre.int_size = SIZE_32;
      end
      FPU_NCVT_XU_F, FPU_NCVT_X_F, FPU_NCVT_RTZ_XU_F, FPU_NCVT_RTZ_X_F: begin
        pre.conv     = CONV_TO_INT;
        pre.int_size = SIZE_8;
      end
      FPU_CVT_F_XU, FPU_CVT_F_X: begin
        pre.conv     = CONV_TO_F16;
        pre.int_size = SIZE_16;
      end
      FPU_WCVT_F_XU, FPU_WCVT_F_X: begin
        pre.conv     = CONV_TO_F16;
        pre.int_size = SIZE_8;
      end
      FPU_NCVT_F_XU, FPU_NCVT_F_X: begin
        pre.conv     = CONV_TO_F16;
        pre.int_size = SIZE_32;
      end
      FPU_NCVT_F_F, FPU_NCVT_ROD_F_F: begin
        pre.conv      = CONV_TO_F16;
        pre.int_size  = SIZE_32;
        pre.round_odd = i_op == FPU_NCVT_ROD_F_F;
      end
      default: pre.conv = CONV_DIRECT;
    endcase

    pre.int_signed = i_op inside {FPU_CVT_X_F, FPU_CVT_RTZ_X_F, FPU_WCVT_X_F, FPU_WCVT_RTZ_X_F,
                                  FPU_NCVT_X_F, FPU_NCVT_RTZ_X_F, FPU_CVT_F_X, FPU_WCVT_F_X,
                                  FPU_NCVT_F_X};

    // binary16 to integer, fraction split at bit 25
    if (pre.conv == CONV_TO_INT) begin
      pre.sign     = i_src[15];
      pre.int_nan  = is_nan16(i_src[14:0]);
      pre.int_inf  = i_src[14:0] == 15'h7C00;
      fixed        = 41'(f16_sig) << f16_exp;
      pre.int_part = fixed[40:25];
      pre.guard    = fixed[24];
      pre.sticky   = fixed[23:0] != '0;
    end

    // Integer or binary32 to binary16, normalized with the leading one at bit 25
    if (pre.conv == CONV_TO_F16 && !(i_op inside {FPU_NCVT_F_F, FPU_NCVT_ROD_F_F})) begin
      case (pre.int_size)
        SIZE_8: magnitude = pre.int_signed ? {{24{i_src[7]}}, i_src[7:0]} : {24'd0, i_src[7:0]};
        SIZE_16: magnitude = pre.int_signed ? {{16{i_src[15]}}, i_src[15:0]} : {16'd0, i_src[15:0]};
        default: magnitude = i_src;
      endcase
      pre.sign = pre.int_signed && magnitude[31];
      if (pre.sign) begin
        magnitude = -magnitude;
      end
      lead = 6'd32;
      for (int unsigned i = 0; i < 32; i++) begin
        if (magnitude[i]) begin
          lead = 6'(31 - i);
        end
      end
      norm       = magnitude << lead[4:0];
      pre.exp_b  = 10'sd46 - $signed({4'd0, lead});
      pre.sig    = norm[31:6];
      pre.sticky = norm[5:0] != '0;
      if (magnitude == '0) begin
        pre.conv   = CONV_DIRECT;
        pre.direct = '0;
      end
    end

    if (i_op inside {FPU_NCVT_F_F, FPU_NCVT_ROD_F_F}) begin
      pre.sign = i_src[31];
      exp_orig = $signed({2'b00, (f32_exp == '0) ? 8'd1 : f32_exp}) - 10'sd112;
      pre.sig  = {f32_exp != '0, f32_frac, 2'b00};
      pre.conv = CONV_TO_F16;
      if (f32_exp == 8'hFF) begin
        pre.conv = CONV_DIRECT;
        if (f32_frac != '0) begin
          pre.direct                 = {16'd0, F16_QNAN};
          pre.direct_flags[FFLAG_NV] = !f32_frac[22];
        end else begin
          pre.direct = {16'd0, i_src[31], 15'h7C00};
        end
      end else if (i_src[30:0] == '0) begin
        pre.conv   = CONV_DIRECT;
        pre.direct = {16'd0, i_src[31], 15'h0000};
      end else begin
        // Subnormal range: shift right with sticky, and note tininess after rounding
        carry_at_min = (pre.sig[25:15] == '1) &&
            round_up(pre.round_odd ? FRM_RTZ : i_rm, pre.sign, pre.sig[15], pre.sig[14],
                     pre.sig[13:0] != '0);
        if (exp_orig < 10'sd1) begin
          pre.tiny   = !((exp_orig == 10'sd0) && carry_at_min);
          right      = (exp_orig < -10'sd26) ? 6'd27 : 6'($unsigned(10'sd1 - exp_orig));
          lost       = pre.sig & ~({26{1'b1}} << right);
          pre.sig    = pre.sig >> right;
          pre.sticky = lost != '0;
          pre.exp_b  = '0;
        end else begin
          pre.exp_b = exp_orig;
        end
      end
    end

    // binary16 to binary32, exact
    if (i_op == FPU_WCVT_F_F) begin
      if (i_src[14:10] == 5'h1F) begin
        if (i_src[9:0] != '0) begin
          pre.direct                 = 32'h7FC0_0000;
          pre.direct_flags[FFLAG_NV] = !i_src[9];
        end else begin
          pre.direct = {i_src[15], 31'h7F80_0000};
        end
      end else if (i_src[14:10] != '0) begin
        pre.direct = {i_src[15], 8'(i_src[14:10]) + 8'd112, i_src[9:0], 13'd0};
      end else if (i_src[9:0] != '0) begin
        sub_lead = 4'd10;
        for (int unsigned i = 0; i < 10; i++) begin
          if (i_src[i]) begin
            sub_lead = 4'(9 - i);
          end
        end
        pre.direct = {i_src[15], 8'd112 - 8'(sub_lead), 23'(i_src[9:0] << (sub_lead + 4'd1)) << 13};
      end else begin
        pre.direct = {i_src[15], 31'd0};
      end
    end
  end

  // ===========================================================================
  // Stage 1 registers
  // ===========================================================================

  logic                      s1_valid_r;
  logic      [WIN_IDX_W-1:0] s1_entry_r;
  fpu_tag_t                  s1_tag_r;
  conv_pre_t                 s1_r;

  // Flags of stage 1 ride in the conversion fields
  chv_fpu_out #(
    .WIDTH($bits(conv_pre_t))
  ) u_stage1 (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_adv       (i_adv),
    .i_flush_mask(i_flush_mask),
    .i_valid     (i_valid),
    .i_entry     (i_entry),
    .i_tag       (i_tag),
    .i_result    (pre),
    .i_fflags    ('0),
    .o_valid     (),
    .o_held      (s1_valid_r),
    .o_entry     (s1_entry_r),
    .o_tag       (s1_tag_r),
    .o_result    (s1_r),
    .o_fflags    ()
  );

  // ===========================================================================
  // Stage 2: round, pack and saturate
  // ===========================================================================

  logic [31:0] result;
  logic [ 4:0] flags;

  always_comb begin
    logic        inc;
    logic [16:0] magnitude;
    logic        invalid;
    logic [31:0] max_pos;
    logic [31:0] min_neg;
    logic [31:0] limit_neg;
    logic [10:0] sig;
    logic        guard;
    logic        sticky;
    logic [16:0] packed_sum;
    logic [ 5:0] exp_field;
    frm_e        rm_eff;

    result     = '0;
    flags      = '0;
    inc        = 1'b0;
    magnitude  = '0;
    invalid    = 1'b0;
    max_pos    = '0;
    min_neg    = '0;
    limit_neg  = '0;
    sig        = '0;
    guard      = 1'b0;
    sticky     = 1'b0;
    packed_sum = '0;
    exp_field  = '0;
    rm_eff     = s1_r.round_odd ? FRM_RTZ : s1_r.rm;

    case (s1_r.conv)
      CONV_TO_INT: begin
        inc       = round_up(s1_r.rm, s1_r.sign, s1_r.int_part[0], s1_r.guard, s1_r.sticky);
        magnitude = {1'b0, s1_r.int_part} + 17'(inc);
        case (s1_r.int_size)
          SIZE_8:  max_pos = s1_r.int_signed ? 32'h7F : 32'hFF;
          SIZE_16: max_pos = s1_r.int_signed ? 32'h7FFF : 32'hFFFF;
          default: max_pos = s1_r.int_signed ? 32'h7FFF_FFFF : 32'hFFFF_FFFF;
        endcase
        min_neg   = s1_r.int_signed ? ~max_pos : '0;
        limit_neg = s1_r.int_signed ? max_pos + 32'd1 : '0;
        if (s1_r.int_nan) begin
          invalid = 1'b1;
          result  = max_pos;
        end else if (s1_r.int_inf) begin
          invalid = 1'b1;
          result  = s1_r.sign ? min_neg : max_pos;
        end else if (!s1_r.sign && (32'(magnitude) > max_pos)) begin
          invalid = 1'b1;
          result  = max_pos;
        end else if (s1_r.sign && (32'(magnitude) > limit_neg)) begin
          invalid = 1'b1;
          result  = min_neg;
        end else begin
          result          = s1_r.sign ? -32'(magnitude) : 32'(magnitude);
          flags[FFLAG_NX] = s1_r.guard | s1_r.sticky;
        end
        flags[FFLAG_NV] = invalid;
        result          = result & size_mask(s1_r.int_size);
      end
      CONV_TO_F16: begin
        sig        = s1_r.sig[25:15];
        guard      = s1_r.sig[14];
        sticky     = (s1_r.sig[13:0] != '0) | s1_r.sticky;
        inc        = round_up(rm_eff, s1_r.sign, sig[0], guard, sticky);
        exp_field  = sig[10] ? 6'($unsigned(s1_r.exp_b)) : 6'd0;
        packed_sum = 17'({exp_field, sig[9:0]}) + 17'(inc);
        if ((s1_r.exp_b > 10'sd30) || (packed_sum[16:10] >= 7'd31)) begin
          result          = {16'd0, overflow16(rm_eff, s1_r.sign)};
          flags[FFLAG_OF] = 1'b1;
          flags[FFLAG_NX] = 1'b1;
        end else begin
          result          = {16'd0, s1_r.sign, packed_sum[14:0]};
          result[0]       = result[0] | (s1_r.round_odd & (guard | sticky));
          flags[FFLAG_NX] = guard | sticky;
          flags[FFLAG_UF] = s1_r.tiny & (guard | sticky);
        end
      end
      default: begin
        result = s1_r.direct;
        flags  = s1_r.direct_flags;
      end
    endcase
  end

  logic s2_valid;

  chv_fpu_out #(
    .WIDTH(32)
  ) u_out (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_adv       (i_adv),
    .i_flush_mask(i_flush_mask),
    .i_valid     (s1_valid_r),
    .i_entry     (s1_entry_r),
    .i_tag       (s1_tag_r),
    .i_result    (result),
    .i_fflags    (flags),
    .o_valid     (o_valid),
    .o_held      (s2_valid),
    .o_entry     (),
    .o_tag       (o_tag),
    .o_result    (o_result),
    .o_fflags    (o_fflags)
  );

  assign o_busy = s1_valid_r | s2_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Simulation checks, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  chv_fpu_cvt_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(o_valid) && !$isunknown(o_busy));
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
