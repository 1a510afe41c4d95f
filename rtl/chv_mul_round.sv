// =============================================================================
// chv_mul_round.sv : multiplier rounding, saturation and write placement
// =============================================================================

module chv_mul_round
  import chv_pkg::*;
  import chv_unit_pkg::*;
  import chv_mul_pkg::*;
(
  input  logic      [WIN_DEPTH-1:0] i_flush_mask,
  // Only the step record of the beat is used here
  /* verilator lint_off UNUSEDSIGNAL */
  input  mul_beat_t                 i_beat,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic      [    ACC_W-1:0] i_acc,
  output unit_out_t                 o_lo,
  output unit_out_t                 o_hi
);

  // Round and place
  // ===========================================================================

  // Operand signs and the subtract flag are not needed after the accumulator
  /* verilator lint_off UNUSEDSIGNAL */
  mul_step_t             rstep;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  r_valid;
  logic      [ EG_W-1:0] narrow;
  logic      [      3:0] sat;
  logic      [ EG_W-1:0] narrow_en;
  logic      [ACC_W-1:0] wide_en;

  assign rstep   = i_beat.step;
  assign r_valid = i_beat.valid && i_beat.last && !i_flush_mask[rstep.entry];

  always_comb begin
    narrow = '0;
    sat    = '0;
    case (rstep.sew_lg)
      2'd0: begin
        for (int unsigned e = 0; e < 4; e++) begin
          logic [15:0] lane;
          lane = i_acc[e*16+:16];
          if (rstep.smul) begin
            sat[e] = !lane[15] && lane[14];
            narrow[e*8+:8] = sat[e] ? 8'h7F :
                lane[14:7] + 8'(round_increment(rstep.vxrm, lane[7], lane[6], |lane[5:0]));
          end else begin
            narrow[e*8+:8] = rstep.high ? lane[15:8] : lane[7:0];
          end
        end
      end
      2'd1: begin
        for (int unsigned e = 0; e < 2; e++) begin
          logic [31:0] lane;
          lane = i_acc[e*32+:32];
          if (rstep.smul) begin
            sat[e] = !lane[31] && lane[30];
            narrow[e*16+:16] = sat[e] ? 16'h7FFF :
                lane[30:15] + 16'(round_increment(rstep.vxrm, lane[15], lane[14], |lane[13:0]));
          end else begin
            narrow[e*16+:16] = rstep.high ? lane[31:16] : lane[15:0];
          end
        end
      end
      default: begin
        if (rstep.smul) begin
          sat[0] = !i_acc[63] && i_acc[62];
          narrow = sat[0] ? 32'h7FFF_FFFF :
              i_acc[62:31] + 32'(round_increment(rstep.vxrm, i_acc[31], i_acc[30], |i_acc[29:0]));
        end else begin
          narrow = rstep.high ? i_acc[63:32] : i_acc[31:0];
        end
      end
    endcase
    narrow_en = EG_W'(expand(rstep.active, rstep.sew_lg));
    wide_en   = expand(rstep.active, rstep.sew_lg + 2'd1);
  end

  // Writes of the step

  always_comb begin
    o_lo        = '0;
    o_lo.entry  = rstep.entry;
    o_lo.wr     = 1'b1;
    o_lo.addr   = rstep.addr;
    o_hi        = '0;
    o_hi.entry  = rstep.entry;
    o_hi.wr     = 1'b1;
    o_hi.addr   = rstep.addr + EG_ADDR_W'(1'b1);
    o_hi.data   = i_acc[ACC_W-1:EG_W];
    o_hi.bit_en = wide_en[ACC_W-1:EG_W];
    o_hi.done   = rstep.last;
    o_hi.valid  = r_valid && rstep.wide && rstep.wr_hi;
    if (rstep.wide) begin
      o_lo.data   = i_acc[EG_W-1:0];
      o_lo.bit_en = wide_en[EG_W-1:0];
      o_lo.done   = rstep.last && !rstep.wr_hi;
      o_lo.valid  = r_valid && rstep.wr_lo;
    end else begin
      o_lo.data   = narrow;
      o_lo.bit_en = narrow_en;
      o_lo.vxsat  = |(sat & rstep.active);
      o_lo.done   = rstep.last;
      o_lo.valid  = r_valid;
    end
  end

endmodule
