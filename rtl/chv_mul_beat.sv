// =============================================================================
// chv_mul_beat.sv : multiplier operands, beat sequencing and slices
// =============================================================================

module chv_mul_beat
  import chv_pkg::*;
  import chv_mul_pkg::*;
(
  input logic                 i_clk,
  input logic                 i_rst_n,
  input logic                 i_half,
  input logic [WIN_DEPTH-1:0] i_flush_mask,

  // Read bundle of the previous cycle, whose divide fields are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  input  mul_arrival_t                          i_arrival,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic         [RD_SLOTS-1:0][EG_W-1:0] i_rd_data,
  input  logic                                  i_vdq_clear,
  output logic         [    EG_W-1:0]           o_divisor,

  // Beat state
  input  logic            i_next_start,
  input  logic      [1:0] i_next_sew,
  output logic            o_block_next,
  output logic            o_busy,
  output mul_step_t       o_step,
  output mul_beat_t       o_select_beat,

  // Products of a beat
  output mul_beat_t                              o_beat,
  output logic      [NUM_SLICES-1:0][PROD_W-1:0] o_product
);

  logic arr_ok;
  logic arr_mul;

  assign arr_ok  = i_arrival.valid && !i_flush_mask[i_arrival.step.entry];
  assign arr_mul = arr_ok && i_arrival.start && !i_arrival.div;

  // ===========================================================================
  // Operand words
  // ===========================================================================

  logic [     EG_W-1:0]           vs1_hold_r;
  logic [VDQ_DEPTH-1:0][EG_W-1:0] vdq_r;
  logic [          1:0]           vdq_cnt_r;
  logic [          1:0]           vdq_pop;
  logic [     EG_W-1:0]           word_a;
  logic [     EG_W-1:0]           word_b;
  logic [    ACC_W-1:0]           addend;

  always_comb begin
    word_b = i_arrival.sword;
    if (i_arrival.src1_vec) begin
      word_b = i_arrival.slots[0] ? i_rd_data[0] : vs1_hold_r;
    end
    word_a = i_arrival.vd_mult ? vdq_r[0] : i_rd_data[1];

    addend  = '0;
    vdq_pop = '0;
    if (i_arrival.three) begin
      if (i_arrival.step.wide) begin
        case ({
          i_arrival.step.wr_hi, i_arrival.step.wr_lo
        })
          2'b11:   addend = {vdq_r[1], vdq_r[0]};
          2'b10:   addend = {vdq_r[0], {EG_W{1'b0}}};
          default: addend = {{EG_W{1'b0}}, vdq_r[0]};
        endcase
        vdq_pop = 2'(i_arrival.step.wr_hi) + 2'(i_arrival.step.wr_lo);
      end else begin
        addend  = place_addend(i_arrival.vd_mult ? i_rd_data[1] : vdq_r[0], i_arrival.step.sew_lg);
        vdq_pop = 2'd1;
      end
    end
  end

  assign o_divisor = word_b;

  // Addend element e goes to the low bits of product lane e
  function automatic logic [ACC_W-1:0] place_addend(logic [EG_W-1:0] word, logic [1:0] sew_lg);
    logic [ACC_W-1:0] lanes;
    lanes = '0;
    case (sew_lg)
      2'd0: begin
        for (int unsigned e = 0; e < 4; e++) begin
          lanes[e*16+:8] = word[e*8+:8];
        end
      end
      2'd1: begin
        lanes[15:0]  = word[15:0];
        lanes[47:32] = word[31:16];
      end
      default: lanes[31:0] = word;
    endcase
    return lanes;
  endfunction

  // Scalar hold and accumulator queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vs1_hold_r <= '0;
      vdq_r      <= '0;
      vdq_cnt_r  <= '0;
    end else begin
      logic [VDQ_DEPTH-1:0][EG_W-1:0] queue;
      logic [          1:0]           count;
      if (arr_ok && i_arrival.slots[0] && !i_arrival.start) begin
        vs1_hold_r <= i_rd_data[0];
      end
      queue = vdq_r;
      count = vdq_cnt_r;
      if (arr_mul) begin
        for (int unsigned n = 0; n < 2; n++) begin
          if (n < vdq_pop) begin
            queue = queue >> EG_W;
            count = count - 2'd1;
          end
        end
      end
      if (arr_ok && i_arrival.slots[2]) begin
        queue[count] = i_rd_data[2];
        count        = count + 2'd1;
      end
      if (i_vdq_clear) begin
        count = '0;
      end
      vdq_r     <= queue;
      vdq_cnt_r <= count;
    end
  end

  // ===========================================================================
  // Beat sequencing
  // ===========================================================================

  mul_step_t                               pstep_r;
  logic                                    pbusy_r;
  logic      [           3:0]              t_r;
  logic      [      EG_W-1:0]              hold_a_r;
  logic      [      EG_W-1:0]              hold_b_r;
  logic                                    half_r;
  logic                                    beat_valid;
  logic      [           3:0]              beat_t;
  logic                                    beat_half;
  logic      [           4:0]              beat_end;
  logic      [           4:0]              beat_total;
  logic                                    beat_last;
  mul_step_t                               beat_step;
  logic      [      EG_W-1:0]              beat_a;
  logic      [      EG_W-1:0]              beat_b;
  mul_beat_t                               sbeat_r;
  mul_beat_t                               pbeat_r;
  logic      [NUM_SLICES-1:0]              slice_en;
  logic      [NUM_SLICES-1:0][SLICE_W-1:0] slice_a;
  logic      [NUM_SLICES-1:0][SLICE_W-1:0] slice_b;
  logic      [NUM_SLICES-1:0]              slice_a_signed;
  logic      [NUM_SLICES-1:0]              slice_b_signed;

  assign beat_valid = (pbusy_r && !i_flush_mask[pstep_r.entry]) || arr_mul;
  assign beat_t     = pbusy_r ? t_r : 4'd0;
  assign beat_step  = pbusy_r ? pstep_r : i_arrival.step;
  assign beat_a     = pbusy_r ? hold_a_r : word_a;
  assign beat_b     = pbusy_r ? hold_b_r : word_b;

  // A full-width beat starts only on a pass boundary, so a switch to full
  // width in mid-pass finishes the pass at half width.
  assign beat_half  = half_r || beat_t[1];
  assign beat_end   = {1'b0, beat_t} + (beat_half ? 5'd2 : 5'd4);
  assign beat_total = 5'd4 << beat_step.sew_lg;
  assign beat_last  = (beat_end == beat_total);

  // Block of the next cycle, for a step that arrives then. The width is
  // registered here so that it is already known one cycle ahead.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_r <= 1'b0;
    end else begin
      half_r <= i_half;
    end
  end

  always_comb begin
    logic       go_on;
    logic [3:0] next_t;
    logic [1:0] next_sew;
    logic [4:0] next_end;
    go_on        = beat_valid && !beat_last;
    next_t       = go_on ? beat_end[3:0] : 4'd0;
    next_sew     = go_on ? beat_step.sew_lg : i_next_sew;
    next_end     = {1'b0, next_t} + ((i_half || next_t[1]) ? 5'd2 : 5'd4);
    o_block_next = (go_on || i_next_start) && (next_end != (5'd4 << next_sew));
  end
  assign o_busy = pbusy_r;
  assign o_step = pstep_r;

  // Slot q of pass p to slice operands
  always_comb begin
    logic [1:0] pass;
    pass           = beat_t[3:2];
    slice_en       = '0;
    slice_a        = '0;
    slice_b        = '0;
    slice_a_signed = '0;
    slice_b_signed = '0;
    for (int unsigned k = 0; k < NUM_SLICES; k++) begin
      logic [1:0] slot;
      logic [1:0] a_byte;
      logic [1:0] b_byte;
      logic       a_top;
      logic       b_top;
      slot = beat_t[1:0] + 2'(k);
      case (beat_step.sew_lg)
        2'd0: begin
          a_byte = slot;
          b_byte = slot;
          a_top  = 1'b1;
          b_top  = 1'b1;
        end
        2'd1: begin
          a_byte = {pass[0], slot[0]};
          b_byte = {pass[0], slot[1]};
          a_top  = slot[0];
          b_top  = slot[1];
        end
        default: begin
          a_byte = {pass[0], slot[0]};
          b_byte = {pass[1], slot[1]};
          a_top  = pass[0] & slot[0];
          b_top  = pass[1] & slot[1];
        end
      endcase
      if (beat_valid && (!beat_half || k < 2)) begin
        slice_en[k]       = 1'b1;
        slice_a[k]        = beat_a[{a_byte, 3'd0}+:8];
        slice_b[k]        = beat_b[{b_byte, 3'd0}+:8];
        slice_a_signed[k] = beat_step.a_signed & a_top;
        slice_b_signed[k] = beat_step.b_signed & b_top;
      end
    end
  end

  // ===========================================================================
  // Slices
  // ===========================================================================

  // The slices register their operands and then their products, so that the
  // read data of the register file never feeds a multiplier directly.
  for (genvar k = 0; k < NUM_SLICES; k++) begin : g_slice
    chv_mul_slice u_slice (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_enable  (slice_en[k]),
      .i_a       (slice_a[k]),
      .i_a_signed(slice_a_signed[k]),
      .i_b       (slice_b[k]),
      .i_b_signed(slice_b_signed[k]),
      .o_product (o_product[k])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pbusy_r  <= 1'b0;
      pstep_r  <= '0;
      t_r      <= '0;
      hold_a_r <= '0;
      hold_b_r <= '0;
      sbeat_r  <= '0;
      pbeat_r  <= '0;
    end else begin
      pbusy_r <= beat_valid && !beat_last;
      t_r     <= beat_end[3:0];
      if (!pbusy_r && arr_mul) begin
        pstep_r  <= i_arrival.step;
        hold_a_r <= word_a;
        hold_b_r <= word_b;
      end

      sbeat_r        <= '0;
      sbeat_r.valid  <= beat_valid;
      sbeat_r.first  <= beat_t == 4'd0;
      sbeat_r.last   <= beat_last;
      sbeat_r.pass   <= beat_t[3:2];
      sbeat_r.slots  <= beat_half ? (4'b0011 << beat_t[1:0]) : 4'b1111;
      sbeat_r.addend <= addend;
      sbeat_r.step   <= beat_step;

      pbeat_r       <= sbeat_r;
      pbeat_r.valid <= sbeat_r.valid && !i_flush_mask[sbeat_r.step.entry];
    end
  end

  assign o_select_beat = sbeat_r;
  assign o_beat        = pbeat_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Assertions only, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  localparam int unsigned UPPER_SLICE = NUM_SLICES / 2;

  // Slices 2 and 3 are not enabled from the first beat after a switch to
  // half width, and their operand and product registers hold. Neither check
  // looks back across a reset, which may last a single cycle.
  chv_mul_half_upper_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && $past(i_half) |-> (slice_en[NUM_SLICES-1:UPPER_SLICE] == '0));

  chv_mul_half_upper_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && $past(i_rst_n, 2) && $past(i_rst_n, 3) && $past(i_half, 3) |->
      $stable(o_product[NUM_SLICES-1:UPPER_SLICE]));

  chv_mul_vdq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vdq_cnt_r != 2'd3);

  chv_mul_vdq_addend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    arr_mul && i_arrival.three |-> vdq_cnt_r >= vdq_pop);

  chv_mul_beat_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pbusy_r |-> !t_r[0]);
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
