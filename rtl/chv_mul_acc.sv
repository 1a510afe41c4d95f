// =============================================================================
// chv_mul_acc.sv : multiplier combine and accumulate stages
// =============================================================================

module chv_mul_acc
  import chv_pkg::*;
  import chv_mul_pkg::*;
(
  input logic                 i_clk,
  input logic                 i_rst_n,
  input logic [WIN_DEPTH-1:0] i_flush_mask,

  // Slice products of a beat
  input mul_beat_t                              i_beat,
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

  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned NUM_CHUNKS = ACC_W / CHUNK_W;

  logic [     ACC_W-1:0]             term_r;
  logic [NUM_CHUNKS-1:0]             chain_r;
  logic [NUM_CHUNKS-1:0]             carry_in_r;
  logic [     ACC_W-1:0]             combined;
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
    logic        [  ACC_W-1:0] wide_sum;
    pass_sum = '0;
    for (int unsigned q = 0; q < NUM_SLICES; q++) begin
      if (i_beat.slots[q]) begin
        pass_sum = pass_sum +
            ((PROD_W + 17)'($signed(slot_product[q])) <<< (8 * ((q & 1) + (q >> 1))));
      end
    end
    wide_sum = {{(ACC_W - PROD_W - 17) {pass_sum[PROD_W+16]}}, pass_sum};
    combined = '0;
    case (i_beat.step.sew_lg)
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

  // Subtraction is folded into the combine register as the inverted term
  // and the carry into each lane, so the accumulate loop sees no decode.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_combine_beat <= '0;
      term_r         <= '0;
      chain_r        <= '0;
      carry_in_r     <= '0;
    end else begin
      o_combine_beat       <= i_beat;
      o_combine_beat.valid <= i_beat.valid && !i_flush_mask[i_beat.step.entry];
      term_r               <= i_beat.step.sub ? ~combined : combined;
      for (int unsigned k = 0; k < NUM_CHUNKS; k++) begin
        logic lane_start;
        lane_start = (k & ((1 << i_beat.step.sew_lg) - 1)) == 0;
        chain_r[k]    <= !lane_start;
        carry_in_r[k] <= lane_start && i_beat.step.sub;
      end
    end
  end

  // ===========================================================================
  // Accumulate
  // ===========================================================================

  logic [ACC_W-1:0] acc_r;
  logic [ACC_W-1:0] acc_nxt;

  // Carry select over 16-bit chunks, carries stopped at the lane edges of 16,
  // 32 or 64 bits
  always_comb begin
    logic [ACC_W-1:0] base;
    logic             carry;
    base  = o_combine_beat.first ? o_combine_beat.addend : acc_r;
    carry = 1'b0;
    for (int unsigned k = 0; k < NUM_CHUNKS; k++) begin
      logic [CHUNK_W:0] sum_zero;
      logic [CHUNK_W:0] sum_one;
      logic             carry_in;
      sum_zero = {1'b0, base[k*CHUNK_W+:CHUNK_W]} + {1'b0, term_r[k*CHUNK_W+:CHUNK_W]};
      sum_one  = {1'b0, base[k*CHUNK_W+:CHUNK_W]} + {1'b0, term_r[k*CHUNK_W+:CHUNK_W]} +
                 {{CHUNK_W{1'b0}}, 1'b1};
      carry_in = chain_r[k] ? carry : carry_in_r[k];
      {carry, acc_nxt[k*CHUNK_W+:CHUNK_W]} = carry_in ? sum_one : sum_zero;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_beat <= '0;
      acc_r  <= '0;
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
