// =============================================================================
// chv_mul_acc.sv : multiplier combine and accumulate stages
// =============================================================================

module chv_mul_acc
  import chv_pkg::*;
  import chv_mul_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [WIN_DEPTH-1:0] i_flush_mask,

    // Slice products of a beat
    input mul_beat_t                             i_beat,
    input logic      [NUM_SLICES-1:0][PROD_W-1:0] i_product,

    // Stages
    output mul_beat_t             o_combine_beat,
    // The round stage uses only part of the beat record
    /* verilator lint_off UNUSEDSIGNAL */
    output mul_beat_t             o_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [ACC_W-1:0] o_acc
);

  // ===========================================================================
  // Combine
  // ===========================================================================

  logic      [ACC_W-1:0]   cvec_r;
  logic      [ACC_W-1:0]   combined;
  logic [NUM_SLICES-1:0][PROD_W-1:0] slot_product;

  // Slots 2 and 3 of a half-width beat come from slices 0 and 1
  always_comb begin
    slot_product = i_product;
    if (!i_beat.slots[0]) begin
      slot_product[2] = i_product[0];
      slot_product[3] = i_product[1];
    end
  end

  always_comb begin
    logic signed [PROD_W+16:0] pass_sum;
    logic        [ACC_W-1:0]  wide_sum;
    pass_sum = '0;
    for (int unsigned q = 0; q < NUM_SLICES; q++) begin
      if (i_beat.slots[q]) begin
        pass_sum = pass_sum + ((PROD_W + 17)'($signed(slot_product[q])) <<< (8 * ((q & 1) + (q >> 1))));
      end
    end
    wide_sum = ACC_W'(pass_sum);
    combined = '0;
    unique case (i_beat.step.sew_lg)
      2'd0: begin
        for (int unsigned q = 0; q < NUM_SLICES; q++) begin
          combined[q*16+:16] = i_beat.slots[q] ? slot_product[q][15:0] : 16'h0000;
        end
      end
      2'd1: begin
        combined = i_beat.pass[0] ? {wide_sum[31:0], 32'h0} : {32'h0, wide_sum[31:0]};
      end
      default: begin
        combined = wide_sum << (16 * (int'(i_beat.pass[0]) + int'(i_beat.pass[1])));
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_combine_beat <= '0;
      cvec_r  <= '0;
    end else begin
      o_combine_beat       <= i_beat;
      o_combine_beat.valid <= i_beat.valid && !i_flush_mask[i_beat.step.entry];
      cvec_r        <= combined;
    end
  end

  // ===========================================================================
  // Accumulate
  // ===========================================================================

  logic      [ACC_W-1:0] acc_r;
  logic      [ACC_W-1:0] acc_nxt;

  // Lanes of 16, 32 or 64 bits, carries stopped at lane edges
  always_comb begin
    logic [ACC_W-1:0] base;
    logic [ACC_W-1:0] term;
    logic             carry;
    base  = o_combine_beat.first ? o_combine_beat.addend : acc_r;
    term  = o_combine_beat.step.sub ? ~cvec_r : cvec_r;
    carry = 1'b0;
    for (int unsigned k = 0; k < 4; k++) begin
      logic lane_start;
      lane_start = (k & ((1 << o_combine_beat.step.sew_lg) - 1)) == 0;
      if (lane_start) begin
        carry = o_combine_beat.step.sub;
      end
      {carry, acc_nxt[k*16+:16]} = {1'b0, base[k*16+:16]} + {1'b0, term[k*16+:16]} + 17'(carry);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_beat <= '0;
      acc_r   <= '0;
    end else begin
      o_beat       <= o_combine_beat;
      o_beat.valid <= o_combine_beat.valid && !i_flush_mask[o_combine_beat.step.entry];
      if (o_combine_beat.valid) begin
        acc_r <= acc_nxt;
      end
    end
  end


  assign o_acc = acc_r;

endmodule
