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
  input  logic                i_valid,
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

  logic [EG_BYTES-1:0]              start;
  logic [EG_BYTES-1:0]              cout;
  logic [EG_BYTES-1:0]              eq;
  logic [EG_BYTES-1:0][SLICE_W-1:0] res;

  for (genvar s = 0; s < EG_BYTES; s++) begin : g_slice
    assign start[s] = (s & ((1 << i_ow) - 1)) == 0;

    chv_alu_slice u_slice (
      .i_start    (start[s]),
      .i_cin_start(is_cmp),
      .i_cin      (s == 0 ? 1'b0 : cout[(s+EG_BYTES-1)%EG_BYTES]),
      .i_eq       (s == 0 ? 1'b1 : eq[(s+EG_BYTES-1)%EG_BYTES]),
      .i_x        (opnd_x[s*SLICE_W+:SLICE_W]),
      .i_y        (opnd_y[s*SLICE_W+:SLICE_W]),
      .i_inv_y    (is_cmp),
      .i_fn_and   (is_and),
      .i_fn_or    (is_or),
      .i_fn_xor   (is_xor),
      .i_inv_out  (1'b0),
      .o_res      (res[s]),
      .o_cout     (cout[s]),
      .o_eq       (eq[s])
    );
  end

  // ===========================================================================
  // Lane select
  // ===========================================================================

  logic [LANES-1:0] less;
  logic [LANES-1:0] take_y;
  logic [ EG_W-1:0] folded;
  logic [LANES-1:0] update;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [1:0] top;
      logic       x_msb;
      logic       y_msb;
      logic       s_msb;
      top          = lane_top_byte(2'(lane), i_ow);
      x_msb        = opnd_x[{top, 3'd7}];
      y_msb        = opnd_y[{top, 3'd7}];
      s_msb        = res[top][SLICE_W-1];
      less[lane]   = is_signed ? (s_msb ^ ((x_msb ^ y_msb) & (x_msb ^ s_msb))) : !cout[top];
      take_y[lane] = is_cmp & (take_max ? less[lane] : !less[lane]);
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < EG_BYTES; p++) begin
      if (!is_cmp) begin
        folded[p*SLICE_W+:SLICE_W] = res[p];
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

  assign o_result = folded;

  // ===========================================================================
  // Accumulator
  // ===========================================================================

  logic [EG_W-1:0] base;
  logic [EG_W-1:0] keep;

  assign base = (i_phase == 2'd0 && i_first) ? identity : acc_r;
  assign keep = expand_lanes(update, i_ow);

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

endmodule
