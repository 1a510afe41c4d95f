// =============================================================================
// chv_div.sv : radix-2 restoring divide and remainder
// =============================================================================

module chv_div
  import chv_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Element group
  input logic            i_start,
  input logic [     1:0] i_sew_lg,
  input logic            i_signed,
  input logic            i_rem,
  input logic [     3:0] i_active,
  input logic [EG_W-1:0] i_dividend,
  input logic [EG_W-1:0] i_divisor,

  // Control
  input logic i_abort,
  input logic i_ack,

  // Result
  output logic            o_busy,
  output logic            o_done,
  output logic [EG_W-1:0] o_result
);

  typedef enum logic [2:0] {
    DIV_IDLE = 3'd0,
    DIV_PREP = 3'd1,
    DIV_LOOP = 3'd2,
    DIV_FIX  = 3'd3,
    DIV_DONE = 3'd4
  } div_state_e;

  div_state_e            state_r;
  logic       [     1:0] sew_lg_r;
  logic                  signed_r;
  logic                  rem_r;
  logic       [     3:0] active_r;
  logic       [EG_W-1:0] dividend_r;
  logic       [EG_W-1:0] divisor_word_r;
  logic       [     1:0] elem_r;
  logic       [     5:0] count_r;
  logic       [EG_W-1:0] quot_r;
  logic       [EG_W-1:0] part_r;
  logic       [EG_W-1:0] divisor_r;
  logic                  neg_quot_r;
  logic                  neg_rem_r;
  logic                  zero_r;
  logic       [EG_W-1:0] result_r;

  // ===========================================================================
  // Element operands
  // ===========================================================================

  logic [     5:0] width;
  logic [     1:0] last_elem;
  logic [EG_W-1:0] elem_a;
  logic [EG_W-1:0] elem_b;
  logic            a_neg;
  logic            b_neg;
  logic [EG_W-1:0] abs_a;
  logic [EG_W-1:0] abs_b;

  assign width     = 6'd8 << sew_lg_r;
  assign last_elem = 2'(3'd4 >> sew_lg_r) - 2'd1;

  always_comb begin
    case (sew_lg_r)
      2'd0: begin
        elem_a = {{24{signed_r & dividend_r[{elem_r, 3'd7}]}}, dividend_r[{elem_r, 3'd0}+:8]};
        elem_b = {
          {24{signed_r & divisor_word_r[{elem_r, 3'd7}]}}, divisor_word_r[{elem_r, 3'd0}+:8]
        };
      end
      2'd1: begin
        elem_a = {
          {16{signed_r & dividend_r[{elem_r[0], 4'd15}]}}, dividend_r[{elem_r[0], 4'd0}+:16]
        };
        elem_b = {
          {16{signed_r & divisor_word_r[{elem_r[0], 4'd15}]}}, divisor_word_r[{elem_r[0], 4'd0}+:16]
        };
      end
      default: begin
        elem_a = dividend_r;
        elem_b = divisor_word_r;
      end
    endcase
  end

  assign a_neg = signed_r & elem_a[EG_W-1];
  assign b_neg = signed_r & elem_b[EG_W-1];
  assign abs_a = a_neg ? -elem_a : elem_a;
  assign abs_b = b_neg ? -elem_b : elem_b;

  // ===========================================================================
  // Iteration
  // ===========================================================================

  localparam int unsigned LOW_W = EG_W / 2;
  localparam int unsigned HIGH_W = EG_W + 1 - LOW_W;

  logic [  EG_W:0] shifted;
  logic [EG_W-1:0] trial;
  logic            fits;
  logic [ LOW_W:0] low_diff;
  (* keep *)
  logic [HIGH_W:0] high_diff_borrow;
  (* keep *)
  logic [HIGH_W:0] high_diff_clear;

  assign shifted = {part_r, quot_r[EG_W-1]};

  // Carry select on the trial subtraction, because it closes the loop from
  // the partial remainder back to itself within one cycle. The upper half is
  // formed for both borrows and kept apart, so that synthesis does not fold
  // the choice back into one long carry chain.
  assign low_diff = {1'b0, shifted[LOW_W-1:0]} - {1'b0, divisor_r[LOW_W-1:0]};
  assign high_diff_clear = {1'b0, shifted[EG_W:LOW_W]} - {1'b0, (HIGH_W)'(divisor_r[EG_W-1:LOW_W])};
  assign high_diff_borrow = {1'b0, shifted[EG_W:LOW_W]} -
                            {1'b0, (HIGH_W)'(divisor_r[EG_W-1:LOW_W])} - (HIGH_W + 1)'(1'b1);

  always_comb begin
    logic [HIGH_W:0] high_diff;
    high_diff = low_diff[LOW_W] ? high_diff_borrow : high_diff_clear;
    trial     = {high_diff[HIGH_W-2:0], low_diff[LOW_W-1:0]};
    fits      = !high_diff[HIGH_W];
  end

  // ===========================================================================
  // Fix-up
  // ===========================================================================

  logic [EG_W-1:0] quot_mask;
  logic [EG_W-1:0] quot_fixed;
  logic [EG_W-1:0] rem_fixed;
  logic [EG_W-1:0] elem_result;
  logic [EG_W-1:0] placed;
  logic [EG_W-1:0] place_mask;

  assign quot_mask = (width == 6'd32) ? '1 : ((EG_W'(1'b1) << width) - EG_W'(1'b1));

  always_comb begin
    quot_fixed = neg_quot_r ? -quot_r : quot_r;
    if (zero_r) begin
      quot_fixed = '1;
    end
    rem_fixed   = neg_rem_r ? -part_r : part_r;
    elem_result = (rem_r ? rem_fixed : quot_fixed) & quot_mask;
    case (sew_lg_r)
      2'd0:    place_mask = EG_W'(8'hFF) << {elem_r, 3'd0};
      2'd1:    place_mask = EG_W'(16'hFFFF) << {elem_r[0], 4'd0};
      default: place_mask = '1;
    endcase
    case (sew_lg_r)
      2'd0:    placed = elem_result << {elem_r, 3'd0};
      2'd1:    placed = elem_result << {elem_r[0], 4'd0};
      default: placed = elem_result;
    endcase
  end

  // ===========================================================================
  // State machine
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= DIV_IDLE;
      sew_lg_r       <= '0;
      signed_r       <= 1'b0;
      rem_r          <= 1'b0;
      active_r       <= '0;
      dividend_r     <= '0;
      divisor_word_r <= '0;
      elem_r         <= '0;
      count_r        <= '0;
      quot_r         <= '0;
      part_r         <= '0;
      divisor_r      <= '0;
      neg_quot_r     <= 1'b0;
      neg_rem_r      <= 1'b0;
      zero_r         <= 1'b0;
      result_r       <= '0;
    end else if (i_abort) begin
      state_r <= DIV_IDLE;
    end else begin
      case (state_r)
        DIV_IDLE: begin
          if (i_start) begin
            state_r        <= DIV_PREP;
            sew_lg_r       <= i_sew_lg;
            signed_r       <= i_signed;
            rem_r          <= i_rem;
            active_r       <= i_active;
            dividend_r     <= i_dividend;
            divisor_word_r <= i_divisor;
            elem_r         <= '0;
            result_r       <= '0;
          end
        end
        DIV_PREP: begin
          if (!active_r[elem_r]) begin
            elem_r  <= elem_r + 2'd1;
            state_r <= (elem_r == last_elem) ? DIV_DONE : DIV_PREP;
          end else begin
            // Left-align the dividend so that its top bit enters first
            quot_r     <= abs_a << (6'd32 - width);
            part_r     <= '0;
            divisor_r  <= abs_b;
            count_r    <= width;
            neg_quot_r <= a_neg ^ b_neg;
            neg_rem_r  <= a_neg;
            zero_r     <= elem_b == '0;
            state_r    <= DIV_LOOP;
          end
        end
        DIV_LOOP: begin
          quot_r  <= {quot_r[EG_W-2:0], fits};
          part_r  <= fits ? trial[EG_W-1:0] : shifted[EG_W-1:0];
          count_r <= count_r - 6'd1;
          if (count_r == 6'd1) begin
            state_r <= DIV_FIX;
          end
        end
        DIV_FIX: begin
          result_r <= (result_r & ~place_mask) | placed;
          elem_r   <= elem_r + 2'd1;
          state_r  <= (elem_r == last_elem) ? DIV_DONE : DIV_PREP;
        end
        DIV_DONE: begin
          if (i_ack) begin
            state_r <= DIV_IDLE;
          end
        end
        // Unused encodings, because the state register is only loaded with the five named states
        // verilator coverage_off
        default: state_r <= DIV_IDLE;
        // verilator coverage_on
      endcase
    end
  end

  assign o_busy   = state_r != DIV_IDLE;
  assign o_done   = state_r == DIV_DONE;
  assign o_result = result_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Assertions only, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  chv_div_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> state_r == DIV_IDLE || i_abort);

  chv_div_ack_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ack |-> state_r == DIV_DONE);

  chv_div_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == DIV_LOOP |-> count_r != 6'd0 && count_r <= 6'd32);
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
