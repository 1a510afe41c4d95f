// =============================================================================
// chv_fma16.sv : binary16 fused multiply-add pipe, three stages
// =============================================================================

module chv_fma16
  import chv_pkg::*;
  import chv_fpu_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Pipe control
  input logic                 i_adv,
  input logic [WIN_DEPTH-1:0] i_flush_mask,

  // Operands, x * y + z
  input logic                     i_valid,
  input logic     [WIN_IDX_W-1:0] i_entry,
  input fpu_tag_t                 i_tag,
  input logic     [         15:0] i_x,
  input logic     [         15:0] i_y,
  input logic     [         15:0] i_z,
  input logic                     i_neg_prod,
  input logic                     i_neg_add,
  input logic                     i_mul_only,
  input frm_e                     i_rm,

  // Result
  output logic            o_valid,
  output fpu_tag_t        o_tag,
  output logic     [15:0] o_result,
  output logic     [ 4:0] o_fflags,
  output logic            o_held,
  output logic            o_busy
);

  // ===========================================================================
  // Frame
  // ===========================================================================

  // The product sits at bit GUARD_BITS of the sum frame. Four bits below it
  // keep rounding exact when one factor is subnormal and the addend falls
  // below the frame into the sticky bit.
  localparam int unsigned GUARD_BITS = 4;
  localparam int unsigned FRAME_W = GUARD_BITS + 36;
  localparam int unsigned ADD_TOP = GUARD_BITS + 24;
  localparam int unsigned EXP_W = 8;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned LZC_W = 1 << SHIFT_W;

  typedef struct packed {
    logic                 valid;
    logic [WIN_IDX_W-1:0] entry;
    fpu_tag_t             tag;
    frm_e                 rm;
    logic                 special;
    logic [15:0]          special_result;
    logic [4:0]           special_flags;
    logic [EXP_W-1:0]     exp_ref;
    logic                 zero_sign;
  } stage_ctl_t;

  // ===========================================================================
  // Stage 1: unpack, multiply, align the addend
  // ===========================================================================

  logic                      x_sign;
  logic                      y_sign;
  logic                      z_sign;
  logic        [        4:0] x_exp;
  logic        [        4:0] y_exp;
  logic        [        4:0] z_exp;
  logic        [       10:0] x_sig;
  logic        [       10:0] y_sig;
  logic        [       10:0] z_sig;
  logic                      x_zero;
  logic                      y_zero;
  logic                      z_zero;
  logic                      x_inf;
  logic                      y_inf;
  logic                      z_inf;
  logic                      prod_sign;
  logic                      add_sign;
  logic                      add_none;
  logic                      prod_zero;
  logic        [       21:0] product;
  logic        [  EXP_W-1:0] prod_exp;
  logic        [  EXP_W-1:0] add_exp;
  logic signed [  EXP_W-1:0] exp_diff;
  logic                      add_top;
  logic        [FRAME_W-1:0] add_frame;
  logic        [FRAME_W-1:0] prod_frame;
  stage_ctl_t                ctl1;

  assign x_sign = i_x[15];
  assign y_sign = i_y[15];
  assign z_sign = i_z[15];
  assign x_exp  = (i_x[14:10] == '0) ? 5'd1 : i_x[14:10];
  assign y_exp  = (i_y[14:10] == '0) ? 5'd1 : i_y[14:10];
  assign z_exp  = (i_z[14:10] == '0) ? 5'd1 : i_z[14:10];
  assign x_sig  = {i_x[14:10] != '0, i_x[9:0]};
  assign y_sig  = {i_y[14:10] != '0, i_y[9:0]};
  assign z_sig  = {i_z[14:10] != '0, i_z[9:0]};
  assign x_zero = i_x[14:0] == '0;
  assign y_zero = i_y[14:0] == '0;
  assign z_zero = i_z[14:0] == '0;
  assign x_inf  = i_x[14:0] == 15'h7C00;
  assign y_inf  = i_y[14:0] == 15'h7C00;
  assign z_inf  = i_z[14:0] == 15'h7C00;

  assign prod_sign = x_sign ^ y_sign ^ i_neg_prod;
  assign add_sign  = z_sign ^ i_neg_add;
  assign add_none  = i_mul_only | z_zero;
  assign prod_zero = x_zero | y_zero;

  assign product  = x_sig * y_sig;
  assign prod_exp = EXP_W'(x_exp) + EXP_W'(y_exp);
  assign add_exp  = EXP_W'(z_exp) + EXP_W'('d15);
  assign exp_diff = $signed(add_exp - prod_exp);
  // A zero product places the addend at the top, so it is never shifted into
  // the sticky bit by a large product exponent
  assign add_top  = (exp_diff > 14) || prod_zero;

  // Addend aligned with sticky into bit 0
  always_comb begin
    logic        [FRAME_W-1:0] placed;
    logic        [FRAME_W-1:0] lost;
    logic        [SHIFT_W-1:0] right;
    logic signed [    EXP_W:0] distance;
    placed   = FRAME_W'(z_sig) << ADD_TOP;
    distance = (EXP_W + 1)'(signed'(14)) - (EXP_W + 1)'(exp_diff);
    if (add_top) begin
      right = '0;
    end else if (distance > (EXP_W + 1)'(signed'(FRAME_W))) begin
      right = SHIFT_W'(FRAME_W);
    end else begin
      right = SHIFT_W'($unsigned(distance));
    end
    lost         = placed & ~({FRAME_W{1'b1}} << right);
    add_frame    = placed >> right;
    add_frame[0] = add_frame[0] | (lost != '0);
    if (add_none) begin
      add_frame = '0;
    end
  end

  // A product far below the addend only counts as sticky
  always_comb begin
    if (add_top) begin
      prod_frame = FRAME_W'(!prod_zero);
    end else begin
      prod_frame = FRAME_W'(product) << GUARD_BITS;
    end
  end

  // Special operands
  always_comb begin
    logic any_nan;
    logic any_snan;
    logic inf_zero;
    logic prod_inf;
    any_nan  = is_nan16(i_x[14:0]) | is_nan16(i_y[14:0]) | (!i_mul_only & is_nan16(i_z[14:0]));
    any_snan = is_snan16(i_x[14:0]) | is_snan16(i_y[14:0]) | (!i_mul_only & is_snan16(i_z[14:0]));
    inf_zero = (x_inf & y_zero) | (y_inf & x_zero);
    prod_inf = x_inf | y_inf;

    ctl1 = '0;
    ctl1.valid = i_valid;
    ctl1.entry = i_entry;
    ctl1.tag = i_tag;
    ctl1.rm = i_rm;
    ctl1.exp_ref = add_top ? add_exp - EXP_W'('d14) : prod_exp;
    ctl1.zero_sign      = i_mul_only ? prod_sign :
                          (prod_sign == add_sign) ? prod_sign : (i_rm == FRM_RDN);
    ctl1.special_result = F16_QNAN;
    if (any_nan || inf_zero) begin
      ctl1.special                 = 1'b1;
      ctl1.special_flags[FFLAG_NV] = any_snan | inf_zero;
    end else if (prod_inf) begin
      ctl1.special = 1'b1;
      if (!i_mul_only && z_inf && (add_sign != prod_sign)) begin
        ctl1.special_flags[FFLAG_NV] = 1'b1;
      end else begin
        ctl1.special_result = {prod_sign, 15'h7C00};
      end
    end else if (!i_mul_only && z_inf) begin
      ctl1.special        = 1'b1;
      ctl1.special_result = {add_sign, 15'h7C00};
    end
  end

  stage_ctl_t               s1_r;
  logic       [FRAME_W-1:0] s1_prod_r;
  logic       [FRAME_W-1:0] s1_add_r;
  logic                     s1_prod_sign_r;
  logic                     s1_add_sign_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_r <= '0;
    end else if (i_adv) begin
      s1_r       <= ctl1;
      s1_r.valid <= i_valid && !i_flush_mask[i_entry];
    end else if (i_flush_mask[s1_r.entry]) begin
      s1_r.valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv && i_valid) begin
      s1_prod_r      <= prod_frame;
      s1_add_r       <= add_frame;
      s1_prod_sign_r <= prod_sign;
      s1_add_sign_r  <= add_sign;
    end
  end

  // ===========================================================================
  // Stage 2: add or subtract magnitudes
  // ===========================================================================

  logic [FRAME_W-1:0] sum;
  logic               sum_sign;
  logic [FRAME_W-1:0] limit_mark;

  always_comb begin
    logic [FRAME_W:0] diff;
    diff = '0;
    if (s1_prod_sign_r == s1_add_sign_r) begin
      sum      = s1_prod_r + s1_add_r;
      sum_sign = s1_prod_sign_r;
    end else begin
      diff = {1'b0, s1_prod_r} - {1'b0, s1_add_r};
      if (diff[FRAME_W]) begin
        sum      = s1_add_r - s1_prod_r;
        sum_sign = s1_add_sign_r;
      end else begin
        sum      = diff[FRAME_W-1:0];
        sum_sign = s1_prod_sign_r;
      end
    end
  end

  // Bit at which the leading-zero count of stage 3 must stop, so that the
  // shift never takes the exponent below the smallest normal one
  always_comb begin
    logic [EXP_W-1:0] limit;
    limit      = s1_r.exp_ref - EXP_W'(1'b1);
    limit_mark = '0;
    if (limit < EXP_W'(FRAME_W)) begin
      limit_mark[FRAME_W-1-32'(limit)] = 1'b1;
    end
  end

  stage_ctl_t               s2_r;
  logic       [FRAME_W-1:0] s2_sum_r;
  logic                     s2_sign_r;
  logic       [FRAME_W-1:0] s2_limit_mark_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_r <= '0;
    end else if (i_adv) begin
      s2_r       <= s1_r;
      s2_r.valid <= s1_r.valid && !i_flush_mask[s1_r.entry];
    end else if (i_flush_mask[s2_r.entry]) begin
      s2_r.valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv && s1_r.valid) begin
      s2_sum_r        <= sum;
      s2_sign_r       <= sum_sign;
      s2_limit_mark_r <= limit_mark;
    end
  end

  // ===========================================================================
  // Stage 3: normalize and round
  // ===========================================================================

  logic [SHIFT_W-1:0] norm_shift;
  logic [FRAME_W-1:0] norm;
  logic [       15:0] rounded;
  logic [        4:0] round_flags;

  // Leading zeros as a tree of pairs, limited by the stop bit. The frame is
  // padded to 64 bits with a one just below it, so a zero sum counts FRAME_W.
  always_comb begin
    logic [LZC_W-1:0]              found;
    logic [LZC_W-1:0][SHIFT_W-1:0] zeros;
    logic [LZC_W-1:0]              found_up;
    logic [LZC_W-1:0][SHIFT_W-1:0] zeros_up;
    found = {s2_sum_r | s2_limit_mark_r, 1'b1, (LZC_W - FRAME_W - 1)'(0)};
    zeros = '0;
    for (int unsigned level = 0; level < SHIFT_W; level++) begin
      found_up = '0;
      zeros_up = '0;
      for (int unsigned i = 0; i < (LZC_W >> (level + 1)); i++) begin
        found_up[i] = found[2*i+1] | found[2*i];
        zeros_up[i] = found[2*i+1] ? zeros[2*i+1] : (zeros[2*i] | (SHIFT_W'(1'b1) << level));
      end
      found = found_up;
      zeros = zeros_up;
    end
    norm_shift = zeros[0];
  end

  assign norm = s2_sum_r << norm_shift;

  always_comb begin
    logic [EXP_W-1:0] exp_field;
    logic [      9:0] frac;
    logic             guard;
    logic             sticky;
    logic             inc;
    logic [EXP_W+9:0] packed_sum;
    logic             tiny;
    logic             carry_at_min;

    exp_field  = norm[FRAME_W-1] ? s2_r.exp_ref - EXP_W'(norm_shift) : '0;
    frac       = norm[FRAME_W-2-:10];
    guard      = norm[FRAME_W-12];
    sticky     = norm[FRAME_W-13:0] != '0;
    inc        = round_up(s2_r.rm, s2_sign_r, frac[0], guard, sticky);
    packed_sum = {exp_field, frac} + (EXP_W + 10)'(inc);

    // Tininess after rounding, with an unbounded exponent
    carry_at_min = (norm[FRAME_W-2-:11] == '1) &&
        round_up(s2_r.rm, s2_sign_r, norm[FRAME_W-12], norm[FRAME_W-13], norm[FRAME_W-14:0] != '0);
    tiny = !norm[FRAME_W-1] && !carry_at_min;

    round_flags = '0;
    if (s2_r.special) begin
      rounded     = s2_r.special_result;
      round_flags = s2_r.special_flags;
    end else if (s2_sum_r == '0) begin
      rounded = {s2_r.zero_sign, 15'h0000};
    end else if (packed_sum[EXP_W+9:10] >= EXP_W'('d31)) begin
      rounded               = overflow16(s2_r.rm, s2_sign_r);
      round_flags[FFLAG_OF] = 1'b1;
      round_flags[FFLAG_NX] = 1'b1;
    end else begin
      rounded               = {s2_sign_r, packed_sum[14:0]};
      round_flags[FFLAG_NX] = guard | sticky;
      round_flags[FFLAG_UF] = tiny & (guard | sticky);
    end
  end


  chv_fpu_out #(
    .WIDTH(16)
  ) u_out (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_adv       (i_adv),
    .i_flush_mask(i_flush_mask),
    .i_valid     (s2_r.valid),
    .i_entry     (s2_r.entry),
    .i_tag       (s2_r.tag),
    .i_result    (rounded),
    .i_fflags    (round_flags),
    .o_valid     (o_valid),
    .o_held      (o_held),
    .o_entry     (),
    .o_tag       (o_tag),
    .o_result    (o_result),
    .o_fflags    (o_fflags)
  );

  assign o_busy = s1_r.valid | s2_r.valid | o_held;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Simulation checks, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  chv_fma16_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(o_valid) && !$isunknown(o_busy));

  chv_fma16_result_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> !$isunknown(o_result) && !$isunknown(o_fflags));
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
