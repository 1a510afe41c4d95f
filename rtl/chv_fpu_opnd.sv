// =============================================================================
// chv_fpu_opnd.sv : FPU operand stage and lane operands
// =============================================================================

module chv_fpu_opnd
  import chv_pkg::*;
  import chv_fpu_pkg::*;
(
  input logic                 i_clk,
  input logic                 i_rst_n,
  input logic [WIN_DEPTH-1:0] i_flush_mask,

  // Step from the granted read
  input logic                               i_load,
  input fpu_step_t                          i_step,
  input logic      [RD_SLOTS-1:0][EG_W-1:0] i_rd_data,

  // Beat control
  input  logic      i_adv,
  input  logic      i_red_elem_ready,
  output logic      o_valid,
  output fpu_step_t o_step,
  output logic      o_live,
  output logic      o_finish,
  output logic      o_two_beats,
  output logic      o_beat_lane,
  output logic      o_beat_go,
  output logic      o_pair_enter,
  output logic      o_beat_wants,

  // Lane operands
  output logic     [     15:0]       o_red_scalar,
  output logic     [LANES-1:0][15:0] o_opnd_a,
  output logic     [LANES-1:0][15:0] o_opnd_b,
  output logic     [LANES-1:0][15:0] o_opnd_c,
  output logic     [LANES-1:0][31:0] o_opnd_src,
  output fpu_tag_t [LANES-1:0]       o_lane_tag
);

  logic      d_valid_r;
  fpu_step_t d_r;
  logic      d_live_r;
  logic      d_beat_r;
  logic      d_finish;

  // ===========================================================================
  // Operand stage
  // ===========================================================================

  logic [EG_W-1:0] hold1_r;
  logic [EG_W-1:0] hold2_r;
  logic [EG_W-1:0] hold3_r;
  logic [EG_W-1:0] vd_next_r;
  logic [EG_W-1:0] vs1_data;
  logic [EG_W-1:0] vs2_data;
  logic [EG_W-1:0] vd_data;
  logic            two_beats;
  logic            beat_lane;
  logic            beat_wants;
  logic            beat_go;
  logic            pair_enter;

  assign vs1_data  = d_live_r ? i_rd_data[0] : hold1_r;
  assign vs2_data  = d_live_r ? i_rd_data[1] : hold2_r;
  assign vd_data   = d_live_r ? vd_next_r : hold3_r;
  assign two_beats = d_r.half && (d_r.src_size != SIZE_32) && (d_r.dst_size != SIZE_32);
  assign beat_lane = two_beats && d_beat_r;

  // A full-width step enters both pipes in one cycle
  assign pair_enter = d_valid_r && !d_r.preload && !two_beats;
  assign beat_wants = d_valid_r && !d_r.preload && two_beats;

  always_comb begin
    if (!d_valid_r || d_r.preload) begin
      beat_go = 1'b1;
    end else if (d_r.kind == KIND_RED) begin
      beat_go = i_red_elem_ready;
    end else begin
      beat_go = i_adv;
    end
  end

  assign d_finish = d_valid_r && beat_go && (!two_beats || d_beat_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
      d_r       <= '0;
      d_live_r  <= 1'b0;
      d_beat_r  <= 1'b0;
    end else begin
      if (d_finish || (d_valid_r && i_flush_mask[d_r.entry])) begin
        d_valid_r <= 1'b0;
      end else if (d_valid_r && two_beats && beat_go) begin
        d_beat_r <= 1'b1;
      end
      d_live_r <= 1'b0;
      if (i_load) begin
        d_valid_r <= 1'b1;
        d_r       <= i_step;
        d_live_r  <= 1'b1;
        d_beat_r  <= 1'b0;
      end
    end
  end

  // Copies for later beats, because read data is valid for one cycle only
  always_ff @(posedge i_clk) begin
    if (d_live_r) begin
      hold1_r <= i_rd_data[0];
      hold2_r <= i_rd_data[1];
      hold3_r <= vd_next_r;
      if (d_r.vd_next) begin
        vd_next_r <= i_rd_data[2];
      end
    end
  end

  // ===========================================================================
  // Lane operands
  // ===========================================================================

  logic     [LANES-1:0][15:0] opnd_a;
  logic     [LANES-1:0][15:0] opnd_b;
  logic     [LANES-1:0][15:0] opnd_c;
  logic     [LANES-1:0][31:0] opnd_src;
  logic     [LANES-1:0]       lane_pick;
  fpu_tag_t [LANES-1:0]       lane_tag;

  // Element taken by each lane. The choice is made on the byte select rather
  // than on the operands, to keep the read data path into stage 1 short.
  assign lane_pick = {1'b1, beat_lane};

  always_comb begin
    for (int unsigned j = 0; j < LANES; j++) begin
      opnd_src[j] = (vs2_data >> {d_r.src_byte[lane_pick[j]], 3'b000}) & size_mask(d_r.src_size);
      opnd_a[j] = opnd_src[j][15:0];
      opnd_b[j] = d_r.src1_vec ? vs1_data[{lane_pick[j], 4'b0000}+:16] : d_r.scalar;
      opnd_c[j]   = d_r.vd_first ? vs1_data[{lane_pick[j], 4'b0000}+:16] : vd_data[{lane_pick[j], 4'b0000}+:16];
      lane_tag[j] = '0;
      lane_tag[j].slot = d_r.slot;
      lane_tag[j].pos = d_r.dst_pos[j];
      lane_tag[j].size = d_r.dst_size;
    end
  end

  assign o_valid      = d_valid_r;
  assign o_step       = d_r;
  assign o_live       = d_live_r;
  assign o_finish     = d_finish;
  assign o_two_beats  = two_beats;
  assign o_beat_lane  = beat_lane;
  assign o_beat_go    = beat_go;
  assign o_pair_enter = pair_enter;
  assign o_beat_wants = beat_wants;
  assign o_red_scalar = vs1_data[15:0];
  assign o_opnd_a     = opnd_a;
  assign o_opnd_b     = opnd_b;
  assign o_opnd_c     = opnd_c;
  assign o_opnd_src   = opnd_src;
  assign o_lane_tag   = lane_tag;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Simulation checks, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  // Read data is live only in the cycle after the step was loaded
  chv_fpu_opnd_live_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    d_live_r |-> d_valid_r && !d_beat_r);
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
