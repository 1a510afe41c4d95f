// =============================================================================
// chv_alu_red.sv : reduction lane accumulator
// =============================================================================

module chv_alu_red
  import chv_pkg::*;
  import chv_unit_pkg::*;
  import chv_alu_pkg::*;
(
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  logic                i_half,
  input  logic                i_valid,
  input  logic                i_step_half,
  input  logic                i_beat,
  input  logic                i_first,
  input  logic    [      1:0] i_phase,
  input  alu_op_e             i_op,
  input  logic    [      1:0] i_ow,
  input  logic    [LANES-1:0] i_active,
  input  logic    [ EG_W-1:0] i_elem,
  input  logic    [ EG_W-1:0] i_scalar,
  output logic    [ EG_W-1:0] o_result
);

  // ===========================================================================
  // Operation decode
  // ===========================================================================

  logic is_and;
  logic is_or;
  logic is_xor;
  logic is_cmp;
  logic is_signed;
  logic take_max;

  assign is_and    = i_op == ALU_REDAND;
  assign is_or     = i_op == ALU_REDOR;
  assign is_xor    = i_op == ALU_REDXOR;
  assign is_cmp    = i_op inside {ALU_REDMINU, ALU_REDMIN, ALU_REDMAXU, ALU_REDMAX};
  assign is_signed = i_op inside {ALU_REDMIN, ALU_REDMAX};
  assign take_max  = i_op inside {ALU_REDMAXU, ALU_REDMAX};

  // ===========================================================================
  // Identity and operands
  // ===========================================================================

  logic [EG_W-1:0] acc_r;
  logic [EG_W-1:0] start_r;
  logic [EG_W-1:0] identity;
  logic [EG_W-1:0] opnd_x;
  logic [EG_W-1:0] opnd_y;
  logic [EG_W-1:0] sign_bits;

  assign sign_bits = replicate(lane_mask(i_ow) ^ (lane_mask(i_ow) >> 1), i_ow);

  always_comb begin
    identity = '0;
    if (is_and || i_op == ALU_REDMINU) begin
      identity = '1;
    end else if (i_op == ALU_REDMIN) begin
      identity = ~sign_bits;
    end else if (i_op == ALU_REDMAX) begin
      identity = sign_bits;
    end
  end

  // Phase 0 folds one element group into the lanes. Phases 1 and 2 fold the
  // lanes into lane 0, and phase 3 applies the scalar start value.
  always_comb begin
    case (i_phase)
      2'd0: begin
        opnd_x = i_first ? identity : acc_r;
        opnd_y = i_elem;
      end
      2'd1: begin
        opnd_x = acc_r;
        opnd_y = acc_r >> 16;
      end
      2'd2: begin
        opnd_x = acc_r;
        opnd_y = (i_ow == 2'd0) ? (acc_r >> 8) : (acc_r >> 16);
      end
      default: begin
        opnd_x = start_r;
        opnd_y = acc_r;
      end
    endcase
  end

  // ===========================================================================
  // Slices
  // ===========================================================================

  // A step taken at half width runs slices 0 and 1 on bytes 1:0 and, when
  // split, on bytes 3:2 in the next beat, with every input of slices 2 and 3
  // held. A 32-bit lane is updated only in its second beat.
  localparam int unsigned UPPER_SLICE = EG_BYTES / 2;

  logic                                upper_off;
  logic                                beat_hi;
  logic                                carry_hold_r;
  logic [UPPER_SLICE-1:0][SLICE_W-1:0] lo_res_r;
  logic [   EG_BYTES-1:0]              sl_start;
  logic [   EG_BYTES-1:0]              sl_cin_start;
  logic [   EG_BYTES-1:0]              sl_cin;
  logic [   EG_BYTES-1:0]              sl_eq_in;
  logic [   EG_BYTES-1:0]              sl_inv_y;
  logic [   EG_BYTES-1:0]              sl_fn_and;
  logic [   EG_BYTES-1:0]              sl_fn_or;
  logic [   EG_BYTES-1:0]              sl_fn_xor;
  logic [   EG_BYTES-1:0][SLICE_W-1:0] sl_x;
  logic [   EG_BYTES-1:0][SLICE_W-1:0] sl_y;
  logic [   EG_BYTES-1:0]              cout;
  // Reductions compare by the carry alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   EG_BYTES-1:0]              eq;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   EG_BYTES-1:0][SLICE_W-1:0] res;

  assign upper_off = i_valid ? i_step_half : i_half;
  assign beat_hi   = i_step_half && i_beat;

  always_comb begin
    for (int unsigned s = 0; s < EG_BYTES; s++) begin
      logic [1:0] pos;
      pos = 2'(s) + (beat_hi ? 2'd2 : 2'd0);
      if (upper_off && s >= UPPER_SLICE) begin
        sl_x[s]         = '0;
        sl_y[s]         = '0;
        sl_start[s]     = 1'b1;
        sl_cin_start[s] = 1'b0;
        sl_inv_y[s]     = 1'b0;
        sl_fn_and[s]    = 1'b0;
        sl_fn_or[s]     = 1'b0;
        sl_fn_xor[s]    = 1'b0;
      end else begin
        sl_x[s]         = opnd_x[{pos, 3'd0}+:SLICE_W];
        sl_y[s]         = opnd_y[{pos, 3'd0}+:SLICE_W];
        sl_start[s]     = (pos & elem_low_mask(i_ow)) == 2'd0;
        sl_cin_start[s] = is_cmp;
        sl_inv_y[s]     = is_cmp;
        sl_fn_and[s]    = is_and;
        sl_fn_or[s]     = is_or;
        sl_fn_xor[s]    = is_xor;
      end
    end
  end

  for (genvar s = 0; s < EG_BYTES; s++) begin : g_slice
    if (s == 0) begin : g_first
      assign sl_cin[s]   = carry_hold_r;
      assign sl_eq_in[s] = 1'b1;
    end else if (s >= UPPER_SLICE) begin : g_upper
      assign sl_cin[s]   = cout[s-1] && !upper_off;
      assign sl_eq_in[s] = eq[s-1] && !upper_off;
    end else begin : g_next
      assign sl_cin[s]   = cout[s-1];
      assign sl_eq_in[s] = eq[s-1];
    end

    chv_alu_slice u_slice (
      .i_start    (sl_start[s]),
      .i_cin_start(sl_cin_start[s]),
      .i_cin      (sl_cin[s]),
      .i_eq       (sl_eq_in[s]),
      .i_x        (sl_x[s]),
      .i_y        (sl_y[s]),
      .i_inv_y    (sl_inv_y[s]),
      .i_fn_and   (sl_fn_and[s]),
      .i_fn_or    (sl_fn_or[s]),
      .i_fn_xor   (sl_fn_xor[s]),
      .i_inv_out  (1'b0),
      .o_res      (res[s]),
      .o_cout     (cout[s]),
      .o_eq       (eq[s])
    );
  end

  // First-beat results and the carry into the second beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carry_hold_r <= 1'b0;
      lo_res_r     <= '0;
    end else if (i_valid && i_step_half && !i_beat) begin
      carry_hold_r <= cout[UPPER_SLICE-1];
      lo_res_r     <= res[UPPER_SLICE-1:0];
    end
  end

  // Results by byte position. Bytes 1:0 of a second beat are used only by a
  // 32-bit lane, whose carry out is at byte 3.
  logic [EG_BYTES-1:0][SLICE_W-1:0] pos_res;
  logic [EG_BYTES-1:0]              pos_cout;

  always_comb begin
    if (beat_hi) begin
      pos_res  = {res[UPPER_SLICE-1:0], lo_res_r};
      pos_cout = {cout[UPPER_SLICE-1:0], cout[UPPER_SLICE-1:0]};
    end else begin
      pos_res  = res;
      pos_cout = cout;
    end
  end

  // ===========================================================================
  // Lane select
  // ===========================================================================

  logic [   LANES-1:0] less;
  logic [   LANES-1:0] take_y;
  logic [    EG_W-1:0] folded;
  logic [   LANES-1:0] update;
  logic [EG_BYTES-1:0] beat_bytes;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [1:0] top;
      logic       x_msb;
      logic       y_msb;
      logic       s_msb;
      top          = lane_top_byte(2'(lane), i_ow);
      x_msb        = opnd_x[{top, 3'd7}];
      y_msb        = opnd_y[{top, 3'd7}];
      s_msb        = pos_res[top][SLICE_W-1];
      less[lane]   = is_signed ? (s_msb ^ ((x_msb ^ y_msb) & (x_msb ^ s_msb))) : !pos_cout[top];
      take_y[lane] = is_cmp & (take_max ? less[lane] : !less[lane]);
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < EG_BYTES; p++) begin
      if (!is_cmp) begin
        folded[p*SLICE_W+:SLICE_W] = pos_res[p];
      end else if (take_y[p>>i_ow]) begin
        folded[p*SLICE_W+:SLICE_W] = opnd_y[p*SLICE_W+:SLICE_W];
      end else begin
        folded[p*SLICE_W+:SLICE_W] = opnd_x[p*SLICE_W+:SLICE_W];
      end
    end
  end

  always_comb begin
    case (i_phase)
      2'd0:    update = i_active;
      2'd1:    update = (i_ow == 2'd0) ? '1 : '0;
      2'd2:    update = (i_ow != 2'd2) ? '1 : '0;
      default: update = '0;
    endcase
  end

  // Bytes whose lanes are complete in this beat
  always_comb begin
    if (!i_step_half) begin
      beat_bytes = '1;
    end else if (i_ow == 2'd2) begin
      beat_bytes = i_beat ? '1 : '0;
    end else begin
      beat_bytes = i_beat ? 4'b1100 : 4'b0011;
    end
  end

  assign o_result = folded;

  // ===========================================================================
  // Accumulator
  // ===========================================================================

  logic [EG_W-1:0] base;
  logic [EG_W-1:0] keep;

  assign base = (i_phase == 2'd0 && i_first && !beat_hi) ? identity : acc_r;
  assign keep = expand_lanes(update, i_ow) & expand_lanes(beat_bytes, 2'd0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r   <= '0;
      start_r <= '0;
    end else if (i_valid) begin
      acc_r <= (folded & keep) | (base & ~keep);
      if (i_phase == 2'd0 && i_first) begin
        start_r <= i_scalar;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Assertions only, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  localparam int unsigned UPPER_N = EG_BYTES - UPPER_SLICE;

  logic                                half_settled;
  logic [UPPER_N-1:0][2*SLICE_W+8-1:0] upper_inputs;

  assign half_settled = i_half && !(i_valid && !i_step_half);

  // Every input of slices 2 and 3
  always_comb begin
    for (int unsigned u = 0; u < UPPER_N; u++) begin
      upper_inputs[u] = {
        sl_x[UPPER_SLICE+u],
        sl_y[UPPER_SLICE+u],
        sl_start[UPPER_SLICE+u],
        sl_cin_start[UPPER_SLICE+u],
        sl_cin[UPPER_SLICE+u],
        sl_eq_in[UPPER_SLICE+u],
        sl_inv_y[UPPER_SLICE+u],
        sl_fn_and[UPPER_SLICE+u],
        sl_fn_or[UPPER_SLICE+u],
        sl_fn_xor[UPPER_SLICE+u]
      };
    end
  end

  // As for the slices of stage 1, from the first cycle after reset
  chv_alu_red_half_upper_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && half_settled && $past(half_settled) |-> $stable(upper_inputs));
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
