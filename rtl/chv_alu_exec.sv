// =============================================================================
// chv_alu_exec.sv : integer unit operand and result stages
// =============================================================================

module chv_alu_exec
  import chv_pkg::*;
  import chv_unit_pkg::*;
  import chv_alu_pkg::*;
(
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  logic                                i_half,
  input  logic                                i_issue,
  input  alu_step_t                           i_step,
  input  logic      [WIN_DEPTH-1:0]           i_flush_mask,
  input  logic      [          1:0][EG_W-1:0] i_rd_data,
  output logic                                o_p1_valid,
  output logic      [WIN_IDX_W-1:0]           o_p1_entry,
  output logic                                o_p2_valid,
  output logic      [WIN_IDX_W-1:0]           o_p2_entry,
  output unit_out_t                           o_result
);

  // ===========================================================================
  // Stage 1: operands, slices and shifters
  // ===========================================================================

  logic                 p1_valid_r;
  logic                 p1_beat_r;
  logic                 p1_half_r;
  alu_step_t            p1_r;
  logic                 split;
  logic                 beat_block;
  logic      [EG_W-1:0] hold1_r;
  logic      [EG_W-1:0] hold2_r;
  logic                 beat_hi;
  logic                 last_beat;
  logic      [EG_W-1:0] raw1;
  logic      [EG_W-1:0] raw2;
  logic      [EG_W-1:0] opnd_a;
  logic      [EG_W-1:0] opnd_b;
  logic      [EG_W-1:0] opnd_x;
  logic      [EG_W-1:0] opnd_y;
  alu_ctl_t             ctl1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
      p1_beat_r  <= 1'b0;
      p1_half_r  <= 1'b0;
      p1_r       <= '0;
    end else if (i_issue) begin
      p1_valid_r <= !i_flush_mask[i_step.entry];
      p1_beat_r  <= 1'b0;
      p1_half_r  <= i_half;
      p1_r       <= i_step;
    end else if (beat_block) begin
      p1_valid_r <= !i_flush_mask[p1_r.entry];
      p1_beat_r  <= 1'b1;
    end else begin
      p1_valid_r <= 1'b0;
      p1_beat_r  <= 1'b0;
    end
  end

  // Each step takes the width from i_half when it is issued, so a switch
  // applies from the next step on. The read sequencer loads the following
  // step only after seeing the same value.
  assign split      = p1_r.two_beats && p1_half_r;
  assign beat_block = p1_valid_r && split && !p1_beat_r;
  assign beat_hi    = p1_beat_r;
  assign last_beat  = !split || p1_beat_r;
  assign raw1       = beat_hi ? hold1_r : i_rd_data[0];
  assign raw2       = beat_hi ? hold2_r : i_rd_data[1];
  assign ctl1       = alu_ctl(p1_r.op);

  // The register file returns data only in the cycle after the grant, so the
  // second beat at half width works from a copy.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold1_r <= '0;
      hold2_r <= '0;
    end else if (beat_block) begin
      hold1_r <= i_rd_data[0];
      hold2_r <= i_rd_data[1];
    end
  end

  // Operand A from vs2
  always_comb begin
    logic [15:0] half_word;
    logic [ 7:0] byte_word;
    half_word = p1_r.part[0] ? raw2[31:16] : raw2[15:0];
    byte_word = raw2[{p1_r.part, 3'b000}+:8];
    if (p1_r.a_half || p1_r.ext == 2'd1) begin
      opnd_a = widen_half(half_word, p1_r.src_lg, p1_r.sext);
    end else if (p1_r.ext == 2'd2) begin
      opnd_a = {{24{p1_r.sext & byte_word[7]}}, byte_word};
    end else begin
      opnd_a = raw2;
    end
  end

  // Operand B from vs1 or the scalar
  always_comb begin
    logic [15:0] half_word;
    half_word = p1_r.part[0] ? raw1[31:16] : raw1[15:0];
    if (p1_r.ext != 2'd0) begin
      opnd_b = '0;
    end else if (p1_r.kind == KIND_RED) begin
      opnd_b = raw1;
    end else if (p1_r.src1_vec) begin
      opnd_b = p1_r.b_half ? widen_half(half_word, p1_r.src_lg, p1_r.sext) : raw1;
    end else begin
      opnd_b = p1_r.sword;
    end
  end

  assign opnd_x = ctl1.swap ? opnd_b : opnd_a;
  assign opnd_y = ctl1.swap ? opnd_a : opnd_b;

  // Slices. A split step takes bits 15:0 through slices 0 and 1 on the first
  // beat and bits 31:16 on the second. Every input of slices 2 and 3, the
  // chained carry and the controls included, is held constant on a step
  // issued at half width, and at half width while stage 1 holds no step.
  localparam int unsigned UPPER_SLICE = EG_BYTES / 2;

  logic                             upper_off;
  logic                             carry_hold_r;
  logic                             eq_hold_r;
  logic [        15:0]              lo_res_r;
  logic [         1:0]              lo_cout_r;
  logic [         1:0]              lo_eq_r;
  logic [EG_BYTES-1:0]              sl_start;
  logic [EG_BYTES-1:0]              sl_cin_start;
  logic [EG_BYTES-1:0]              sl_cin;
  logic [EG_BYTES-1:0]              sl_eq_in;
  logic [EG_BYTES-1:0]              sl_inv_y;
  logic [EG_BYTES-1:0]              sl_fn_and;
  logic [EG_BYTES-1:0]              sl_fn_or;
  logic [EG_BYTES-1:0]              sl_fn_xor;
  logic [EG_BYTES-1:0]              sl_inv_out;
  logic [EG_BYTES-1:0]              sl_cout;
  logic [EG_BYTES-1:0]              sl_eq;
  logic [EG_BYTES-1:0][SLICE_W-1:0] sl_x;
  logic [EG_BYTES-1:0][SLICE_W-1:0] sl_y;
  logic [EG_BYTES-1:0][SLICE_W-1:0] sl_res;

  assign upper_off = p1_valid_r ? p1_half_r : i_half;

  always_comb begin
    for (int unsigned s = 0; s < EG_BYTES; s++) begin
      logic [1:0] pos;
      pos = 2'(s) + ((split && p1_beat_r) ? 2'd2 : 2'd0);
      if (upper_off && s >= UPPER_SLICE) begin
        sl_x[s]         = '0;
        sl_y[s]         = '0;
        sl_start[s]     = 1'b1;
        sl_cin_start[s] = 1'b0;
        sl_inv_y[s]     = 1'b0;
        sl_fn_and[s]    = 1'b0;
        sl_fn_or[s]     = 1'b0;
        sl_fn_xor[s]    = 1'b0;
        sl_inv_out[s]   = 1'b0;
      end else begin
        sl_x[s]         = opnd_x[{pos, 3'd0}+:SLICE_W];
        sl_y[s]         = opnd_y[{pos, 3'd0}+:SLICE_W];
        sl_start[s]     = (pos & elem_low_mask(p1_r.ow)) == 2'd0;
        sl_cin_start[s] = p1_r.cin[pos>>p1_r.ow];
        sl_inv_y[s]     = ctl1.inv_y;
        sl_fn_and[s]    = ctl1.fn_and;
        sl_fn_or[s]     = ctl1.fn_or;
        sl_fn_xor[s]    = ctl1.fn_xor;
        sl_inv_out[s]   = ctl1.inv_out;
      end
    end
  end

  for (genvar s = 0; s < EG_BYTES; s++) begin : g_slice
    if (s == 0) begin : g_first
      assign sl_cin[s]   = carry_hold_r;
      assign sl_eq_in[s] = eq_hold_r;
    end else if (s >= UPPER_SLICE) begin : g_upper
      assign sl_cin[s]   = sl_cout[s-1] && !upper_off;
      assign sl_eq_in[s] = sl_eq[s-1] && !upper_off;
    end else begin : g_next
      assign sl_cin[s]   = sl_cout[s-1];
      assign sl_eq_in[s] = sl_eq[s-1];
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
      .i_inv_out  (sl_inv_out[s]),
      .o_res      (sl_res[s]),
      .o_cout     (sl_cout[s]),
      .o_eq       (sl_eq[s])
    );
  end

  // First-beat results and the carries between beats
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carry_hold_r <= 1'b0;
      eq_hold_r    <= 1'b1;
      lo_res_r     <= '0;
      lo_cout_r    <= '0;
      lo_eq_r      <= '0;
    end else if (beat_block) begin
      carry_hold_r <= sl_cout[1];
      eq_hold_r    <= sl_eq[1];
      lo_res_r     <= {sl_res[1], sl_res[0]};
      lo_cout_r    <= sl_cout[1:0];
      lo_eq_r      <= sl_eq[1:0];
    end
  end

  // Shifters. The lower set (byte lanes 0 and 1, halfword lane 0 and the low
  // part of the word) gives bits 15:0 of the result and the upper set bits
  // 31:16. A split step runs the lower set on bits 15:0 and then on bits
  // 31:16, with every input of the upper set held. The shifted value of every
  // shift is vs2 as read.
  localparam int unsigned HALF_W = EG_W / 2;

  logic               sh_hi_part;
  logic  [HALF_W-1:0] sh_lo_value;
  logic  [  EG_W-1:0] sh_hi_value;
  logic  [       4:0] sh_hi_word_amount;
  // Each lane takes the low bits of its own amount
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [HALF_W-1:0] sh_lo_amount;
  logic  [HALF_W-1:0] sh_hi_amount;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               sh_hi_left;
  logic               sh_hi_arith;
  vxrm_e              sh_hi_vxrm;
  logic  [HALF_W-1:0] sh8_lo_res;
  logic  [       1:0] sh8_lo_rnd;
  logic  [HALF_W-1:0] sh8_hi_res;
  logic  [       1:0] sh8_hi_rnd;
  logic  [HALF_W-1:0] sh16_lo_res;
  logic               sh16_lo_rnd;
  logic  [HALF_W-1:0] sh16_hi_res;
  logic               sh16_hi_rnd;
  logic  [HALF_W-1:0] sh32_lo_res;
  logic               sh32_lo_rnd;
  logic  [HALF_W-1:0] sh32_hi_res;
  logic  [HALF_W-1:0] sh_lo_res;
  logic  [       1:0] sh_lo_rnd;
  logic  [HALF_W-1:0] sh_hi_res;
  logic  [       1:0] sh_hi_rnd;

  assign sh_hi_part        = split && p1_beat_r;
  assign sh_lo_value       = sh_hi_part ? raw2[EG_W-1:HALF_W] : raw2[HALF_W-1:0];
  assign sh_lo_amount      = sh_hi_part ? opnd_b[EG_W-1:HALF_W] : opnd_b[HALF_W-1:0];
  assign sh_hi_value       = upper_off ? '0 : raw2;
  assign sh_hi_amount      = upper_off ? '0 : opnd_b[EG_W-1:HALF_W];
  assign sh_hi_word_amount = upper_off ? '0 : opnd_b[4:0];
  assign sh_hi_left        = ctl1.left && !upper_off;
  assign sh_hi_arith       = ctl1.arith && !upper_off;
  assign sh_hi_vxrm        = upper_off ? VXRM_RNU : p1_r.vxrm;

  // Lower set
  for (genvar lane = 0; lane < 2; lane++) begin : g_sh8_lo
    chv_alu_shift #(
      .WIDTH(8)
    ) u_shift (
      .i_value (sh_lo_value[lane*8+:8]),
      .i_amount(sh_lo_amount[lane*8+:3]),
      .i_part  (1'b0),
      .i_left  (ctl1.left),
      .i_arith (ctl1.arith),
      .i_vxrm  (p1_r.vxrm),
      .o_result(sh8_lo_res[lane*8+:8]),
      .o_round (sh8_lo_rnd[lane])
    );
  end

  chv_alu_shift #(
    .WIDTH(16)
  ) u_sh16_lo (
    .i_value (sh_lo_value),
    .i_amount(sh_lo_amount[3:0]),
    .i_part  (1'b0),
    .i_left  (ctl1.left),
    .i_arith (ctl1.arith),
    .i_vxrm  (p1_r.vxrm),
    .o_result(sh16_lo_res),
    .o_round (sh16_lo_rnd)
  );

  chv_alu_shift #(
    .WIDTH (32),
    .PART_W(HALF_W)
  ) u_sh32_lo (
    .i_value (raw2),
    .i_amount(opnd_b[4:0]),
    .i_part  (sh_hi_part),
    .i_left  (ctl1.left),
    .i_arith (ctl1.arith),
    .i_vxrm  (p1_r.vxrm),
    .o_result(sh32_lo_res),
    .o_round (sh32_lo_rnd)
  );

  // Upper set
  for (genvar lane = 0; lane < 2; lane++) begin : g_sh8_hi
    chv_alu_shift #(
      .WIDTH(8)
    ) u_shift (
      .i_value (sh_hi_value[HALF_W+lane*8+:8]),
      .i_amount(sh_hi_amount[lane*8+:3]),
      .i_part  (1'b0),
      .i_left  (sh_hi_left),
      .i_arith (sh_hi_arith),
      .i_vxrm  (sh_hi_vxrm),
      .o_result(sh8_hi_res[lane*8+:8]),
      .o_round (sh8_hi_rnd[lane])
    );
  end

  chv_alu_shift #(
    .WIDTH(16)
  ) u_sh16_hi (
    .i_value (sh_hi_value[EG_W-1:HALF_W]),
    .i_amount(sh_hi_amount[3:0]),
    .i_part  (1'b0),
    .i_left  (sh_hi_left),
    .i_arith (sh_hi_arith),
    .i_vxrm  (sh_hi_vxrm),
    .o_result(sh16_hi_res),
    .o_round (sh16_hi_rnd)
  );

  // The rounding increment of a word comes from the low part
  /* verilator lint_off UNUSEDSIGNAL */
  logic sh32_hi_rnd;
  /* verilator lint_on UNUSEDSIGNAL */

  chv_alu_shift #(
    .WIDTH (32),
    .PART_W(HALF_W)
  ) u_sh32_hi (
    .i_value (sh_hi_value),
    .i_amount(sh_hi_word_amount),
    .i_part  (1'b1),
    .i_left  (sh_hi_left),
    .i_arith (sh_hi_arith),
    .i_vxrm  (sh_hi_vxrm),
    .o_result(sh32_hi_res),
    .o_round (sh32_hi_rnd)
  );

  // Results by element width. The rounding increments sit at the lowest
  // byte of their element.
  always_comb begin
    case (p1_r.ow)
      2'd0: begin
        sh_lo_res = sh8_lo_res;
        sh_lo_rnd = sh8_lo_rnd;
        sh_hi_res = sh8_hi_res;
        sh_hi_rnd = sh8_hi_rnd;
      end
      2'd1: begin
        sh_lo_res = sh16_lo_res;
        sh_lo_rnd = {1'b0, sh16_lo_rnd};
        sh_hi_res = sh16_hi_res;
        sh_hi_rnd = {1'b0, sh16_hi_rnd};
      end
      default: begin
        sh_lo_res = sh32_lo_res;
        sh_lo_rnd = {1'b0, sh32_lo_rnd};
        sh_hi_res = sh32_hi_res;
        sh_hi_rnd = 2'b00;
      end
    endcase
  end

  // ===========================================================================
  // Stage 2 registers
  // ===========================================================================

  // Stage 2 uses only part of the step control
  /* verilator lint_off UNUSEDSIGNAL */
  alu_step_t                p2_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     p2_valid_r;
  logic                     p2_half_r;
  logic                     p2_beat_r;
  logic                     p2_last_r;
  logic                     p2_load;
  logic                     red_first_beat;
  logic      [    EG_W-1:0] p2_res_r;
  logic      [EG_BYTES-1:0] p2_cout_r;
  logic      [EG_BYTES-1:0] p2_eq_r;
  logic      [    EG_W-1:0] p2_x_r;
  logic      [    EG_W-1:0] p2_y_r;
  logic      [    EG_W-1:0] p2_sh_r;
  logic      [EG_BYTES-1:0] p2_rnd_r;

  // The reduction accumulator takes a split step in both beats, so stage 2
  // holds the step from the first beat on. Only the last beat leaves the
  // stage, and only it counts as held there.
  assign red_first_beat = split && !p1_beat_r && (p1_r.kind == KIND_RED);
  assign p2_load        = p1_valid_r && (last_beat || red_first_beat);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r <= 1'b0;
      p2_half_r  <= 1'b0;
      p2_beat_r  <= 1'b0;
      p2_last_r  <= 1'b1;
      p2_r       <= '0;
      p2_res_r   <= '0;
      p2_cout_r  <= '0;
      p2_eq_r    <= '0;
      p2_x_r     <= '0;
      p2_y_r     <= '0;
      p2_sh_r    <= '0;
      p2_rnd_r   <= '0;
    end else begin
      p2_valid_r <= p2_load && !i_flush_mask[p1_r.entry];
      if (p1_valid_r && !p1_beat_r) begin
        p2_sh_r[HALF_W-1:0] <= sh_lo_res;
        p2_rnd_r[1:0]       <= sh_lo_rnd;
      end
      if (p2_load) begin
        p2_half_r <= p1_half_r;
        p2_beat_r <= p1_beat_r;
        p2_last_r <= last_beat;
        p2_r      <= p1_r;
        p2_x_r    <= opnd_x;
        p2_y_r    <= opnd_y;
        if (p1_beat_r) begin
          p2_sh_r[EG_W-1:HALF_W] <= sh_lo_res;
          p2_rnd_r[3:2]          <= sh_lo_rnd;
        end else begin
          p2_sh_r[EG_W-1:HALF_W] <= sh_hi_res;
          p2_rnd_r[3:2]          <= sh_hi_rnd;
        end
        if (p1_beat_r) begin
          p2_res_r  <= {sl_res[1], sl_res[0], lo_res_r};
          p2_cout_r <= {sl_cout[1:0], lo_cout_r};
          p2_eq_r   <= {sl_eq[1:0], lo_eq_r};
        end else begin
          p2_res_r  <= {sl_res[3], sl_res[2], sl_res[1], sl_res[0]};
          p2_cout_r <= sl_cout;
          p2_eq_r   <= sl_eq;
        end
      end
    end
  end

  // ===========================================================================
  // Stage 2: lane results
  // ===========================================================================

  logic                inv_y2;
  logic [   LANES-1:0] lane_cout;
  logic [   LANES-1:0] lane_eq;
  logic [   LANES-1:0] lane_ltu;
  logic [   LANES-1:0] lane_lts;
  logic [   LANES-1:0] lane_ovf;
  logic [   LANES-1:0] lane_xmsb;
  logic [   LANES-1:0] lane_flag;
  logic [   LANES-1:0] lane_take_y;
  logic [   LANES-1:0] lane_sat;
  logic [   LANES-1:0] avg_top;
  logic [   LANES-1:0] avg_rnd;
  logic [EG_BYTES-1:0] byte_top;
  logic [EG_BYTES-1:0] byte_start;
  logic                is_signed_op;

  assign inv_y2       = alu_ctl(p2_r.op).inv_y;
  assign is_signed_op = p2_r.op inside {ALU_SADD, ALU_SSUB, ALU_AADD, ALU_ASUB};

  always_comb begin
    for (int unsigned p = 0; p < EG_BYTES; p++) begin
      byte_start[p] = (p & ((1 << p2_r.ow) - 1)) == 0;
      byte_top[p]   = (p & ((1 << p2_r.ow) - 1)) == ((1 << p2_r.ow) - 1);
    end
  end

  // Per lane flags from the top byte of each element
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [1:0] top;
      logic [1:0] low;
      logic       x_msb;
      logic       y_msb;
      logic       s_msb;
      top   = lane_top_byte(2'(lane), p2_r.ow);
      low   = lane_low_byte(2'(lane), p2_r.ow);
      x_msb = p2_x_r[{top, 3'd7}];
      y_msb = p2_y_r[{top, 3'd7}] ^ inv_y2;
      s_msb = p2_res_r[{top, 3'd7}];

      lane_cout[lane] = p2_cout_r[top];
      lane_eq[lane]   = p2_eq_r[top];
      lane_xmsb[lane] = x_msb;
      lane_ovf[lane]  = (x_msb == y_msb) && (s_msb != x_msb);
      lane_ltu[lane]  = !p2_cout_r[top];
      lane_lts[lane]  = s_msb ^ lane_ovf[lane];

      // Averaging keeps the carry as bit SEW of the sum
      avg_top[lane] = (is_signed_op & x_msb) ^ (is_signed_op ? y_msb : inv_y2) ^ p2_cout_r[top];
      // The sum is one bit right of the average, so its bit 0 is the first
      // bit shifted out
      avg_rnd[lane] =
          round_increment(p2_r.vxrm, p2_res_r[{low, 3'd1}], p2_res_r[{low, 3'd0}], 1'b0);

      // Mask results
      if (p2_r.op == ALU_MSEQ) begin
        lane_flag[lane] = lane_eq[lane];
      end else if (p2_r.op == ALU_MSNE) begin
        lane_flag[lane] = !lane_eq[lane];
      end else if (p2_r.op == ALU_MSLTU) begin
        lane_flag[lane] = lane_ltu[lane];
      end else if (p2_r.op == ALU_MSLT) begin
        lane_flag[lane] = lane_lts[lane];
      end else if (p2_r.op == ALU_MSLEU) begin
        lane_flag[lane] = lane_ltu[lane] | lane_eq[lane];
      end else if (p2_r.op == ALU_MSLE) begin
        lane_flag[lane] = lane_lts[lane] | lane_eq[lane];
      end else if (p2_r.op == ALU_MSGTU) begin
        lane_flag[lane] = !(lane_ltu[lane] | lane_eq[lane]);
      end else if (p2_r.op == ALU_MSGT) begin
        lane_flag[lane] = !(lane_lts[lane] | lane_eq[lane]);
      end else if (p2_r.op == ALU_MSBC) begin
        lane_flag[lane] = !lane_cout[lane];
      end else begin
        lane_flag[lane] = lane_cout[lane];
      end

      // Min and max
      if (p2_r.op == ALU_MINU) begin
        lane_take_y[lane] = !lane_ltu[lane];
      end else if (p2_r.op == ALU_MIN) begin
        lane_take_y[lane] = !lane_lts[lane];
      end else if (p2_r.op == ALU_MAXU) begin
        lane_take_y[lane] = lane_ltu[lane];
      end else begin
        lane_take_y[lane] = (p2_r.op == ALU_MAX) && lane_lts[lane];
      end

      // Saturation
      if (p2_r.op == ALU_SADDU) begin
        lane_sat[lane] = lane_cout[lane];
      end else if (p2_r.op == ALU_SSUBU) begin
        lane_sat[lane] = !lane_cout[lane];
      end else begin
        lane_sat[lane] = (p2_r.op inside {ALU_SADD, ALU_SSUB}) && lane_ovf[lane];
      end
    end
  end

  // Averaged sum, one bit right
  logic [EG_W-1:0] avg_word;

  always_comb begin
    for (int unsigned p = 0; p < EG_BYTES; p++) begin
      logic next_bit;
      next_bit         = byte_top[p] ? avg_top[p>>p2_r.ow] : p2_res_r[((p+1)%EG_BYTES)*8];
      avg_word[p*8+:8] = {next_bit, p2_res_r[p*8+1+:7]};
    end
  end

  // Rounding increment, chained per byte within an element
  logic            inc_avg;
  logic [EG_W-1:0] inc_in;
  logic [EG_W-1:0] inc_word;

  assign inc_avg = p2_r.op inside {ALU_AADDU, ALU_AADD, ALU_ASUBU, ALU_ASUB};
  assign inc_in  = inc_avg ? avg_word : p2_sh_r;

  // Shift increments sit at the lowest byte of their element
  always_comb begin
    logic carry;
    carry = 1'b0;
    for (int unsigned p = 0; p < EG_BYTES; p++) begin
      logic cin;
      logic rnd;
      rnd                       = inc_avg ? avg_rnd[p>>p2_r.ow] : p2_rnd_r[p];
      cin                       = byte_start[p] ? rnd : carry;
      {carry, inc_word[p*8+:8]} = {1'b0, inc_in[p*8+:8]} + {8'd0, cin};
    end
  end

  // Element results
  logic [EG_W-1:0] elem_word;

  always_comb begin
    for (int unsigned p = 0; p < EG_BYTES; p++) begin
      logic [7:0] sat_byte;
      logic [1:0] lane;
      lane = 2'(p >> p2_r.ow);
      if (p2_r.op inside {ALU_SADD, ALU_SSUB}) begin
        sat_byte = byte_top[p] ? {lane_xmsb[lane], {7{!lane_xmsb[lane]}}} : {8{!lane_xmsb[lane]}};
      end else if (p2_r.op == ALU_SSUBU) begin
        sat_byte = 8'h00;
      end else begin
        sat_byte = 8'hFF;
      end

      if (p2_r.op inside {ALU_MINU, ALU_MIN, ALU_MAXU, ALU_MAX}) begin
        elem_word[p*8+:8] = lane_take_y[lane] ? p2_y_r[p*8+:8] : p2_x_r[p*8+:8];
      end else if (p2_r.op inside {ALU_SADDU, ALU_SADD, ALU_SSUBU, ALU_SSUB}) begin
        elem_word[p*8+:8] = lane_sat[lane] ? sat_byte : p2_res_r[p*8+:8];
      end else if (p2_r.op inside {ALU_AADDU, ALU_AADD, ALU_ASUBU, ALU_ASUB, ALU_SSRL, ALU_SSRA}) begin
        elem_word[p*8+:8] = inc_word[p*8+:8];
      end else if (p2_r.op inside {ALU_SLL, ALU_SRL, ALU_SRA}) begin
        elem_word[p*8+:8] = p2_sh_r[p*8+:8];
      end else begin
        elem_word[p*8+:8] = p2_res_r[p*8+:8];
      end
    end
  end

  // Narrowing clip to SEW
  logic             clip;
  logic             clip_signed;
  logic [ EG_W-1:0] wide_word;
  logic [     15:0] narrow_word;
  logic [LANES-1:0] narrow_sat;
  logic [     15:0] clip_in;

  assign clip        = p2_r.op inside {ALU_NCLIPU, ALU_NCLIP};
  assign clip_signed = p2_r.op == ALU_NCLIP;
  assign wide_word   = clip ? inc_word : p2_sh_r;

  always_comb begin
    narrow_sat  = '0;
    narrow_word = '0;
    clip_in     = '0;
    if (p2_r.ow == 2'd1) begin
      for (int unsigned lane = 0; lane < 2; lane++) begin
        clip_in = wide_word[lane*16+:16];
        if (clip_signed) begin
          narrow_sat[lane] = (clip_in[15:7] != '0) && (clip_in[15:7] != '1);
          narrow_word[lane*8+:8] = narrow_sat[lane] ? {clip_in[15], {7{!clip_in[15]}}} : clip_in[7:0];
        end else begin
          narrow_sat[lane]       = clip && (clip_in[15:8] != '0);
          narrow_word[lane*8+:8] = narrow_sat[lane] ? 8'hFF : clip_in[7:0];
        end
      end
    end else begin
      if (clip_signed) begin
        narrow_sat[0] = (wide_word[31:15] != '0) && (wide_word[31:15] != '1);
        narrow_word   = narrow_sat[0] ? {wide_word[31], {15{!wide_word[31]}}} : wide_word[15:0];
      end else begin
        narrow_sat[0] = clip && (wide_word[31:16] != '0);
        narrow_word   = narrow_sat[0] ? 16'hFFFF : wide_word[15:0];
      end
    end
  end

  // Reductions
  logic [EG_W-1:0] red_word;

  chv_alu_red u_red (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_half     (i_half),
    .i_valid    (p2_valid_r && p2_r.kind == KIND_RED),
    .i_step_half(p2_half_r),
    .i_beat     (p2_beat_r),
    .i_first    (p2_r.grp_first),
    .i_phase    (p2_r.red_phase),
    .i_op       (p2_r.op),
    .i_ow       (p2_r.ow),
    .i_active   (p2_r.active[LANES-1:0]),
    .i_elem     (p2_x_r),
    .i_scalar   (p2_y_r),
    .o_result   (red_word)
  );

  // ===========================================================================
  // Stage 2: write data and bit enables
  // ===========================================================================

  logic [EG_W-1:0] gather_data_r;
  logic [EG_W-1:0] gather_en_r;
  logic            gather_sat_r;
  logic [EG_W-1:0] place_data;
  logic [EG_W-1:0] place_en;
  logic            place_sat;
  logic            gather;
  logic [EG_W-1:0] merge_data;
  logic [EG_W-1:0] merge_en;
  logic            merge_sat;

  always_comb begin
    logic [LANES-1:0] lanes_on;
    logic [     15:0] half_en;
    lanes_on   = p2_r.active[LANES-1:0];
    half_en    = '0;
    place_data = '0;
    place_en   = '0;
    place_sat  = 1'b0;
    if (p2_r.kind == KIND_NARROW) begin
      half_en    = (p2_r.ow == 2'd1) ? {{8{lanes_on[1]}}, {8{lanes_on[0]}}} : {16{lanes_on[0]}};
      place_en   = p2_r.part[0] ? {half_en, 16'h0000} : {16'h0000, half_en};
      place_data = (p2_r.part[0] ? {narrow_word, 16'h0000} : {16'h0000, narrow_word}) & place_en;
      place_sat  = |(narrow_sat & lanes_on);
    end else if (p2_r.kind == KIND_MASK) begin
      place_en   = EG_W'(lanes_on) << p2_r.bitpos;
      place_data = EG_W'(lane_flag & lanes_on) << p2_r.bitpos;
    end else if (p2_r.kind == KIND_MLOGIC) begin
      place_en   = p2_r.active;
      place_data = p2_res_r;
    end else if (p2_r.kind == KIND_RED) begin
      place_en   = lane_mask(p2_r.ow);
      place_data = red_word;
    end else begin
      place_en   = expand_lanes(lanes_on, p2_r.ow);
      place_data = elem_word;
      place_sat  = |(lane_sat & lanes_on);
    end
  end

  assign gather     = (p2_r.kind inside {KIND_NARROW, KIND_MASK}) && !p2_r.grp_first;
  assign merge_data = gather ? (gather_data_r | place_data) : place_data;
  assign merge_en   = gather ? (gather_en_r | place_en) : place_en;
  assign merge_sat  = gather ? (gather_sat_r | place_sat) : place_sat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gather_data_r <= '0;
      gather_en_r   <= '0;
      gather_sat_r  <= 1'b0;
    end else if (p2_valid_r && p2_r.kind inside {KIND_NARROW, KIND_MASK}) begin
      gather_data_r <= merge_data;
      gather_en_r   <= merge_en;
      gather_sat_r  <= merge_sat;
    end
  end

  always_comb begin
    o_result        = '0;
    o_result.valid  = p2_valid_r && p2_last_r && (p2_r.kind == KIND_NONE || p2_r.grp_last);
    o_result.wr     = p2_r.kind != KIND_NONE;
    o_result.done   = p2_r.done;
    o_result.entry  = p2_r.entry;
    o_result.addr   = p2_r.addr;
    o_result.data   = merge_data;
    o_result.bit_en = merge_en;
    o_result.vxsat  = merge_sat;
  end

  assign o_p1_valid = p1_valid_r;
  assign o_p1_entry = p1_r.entry;
  assign o_p2_valid = p2_valid_r && p2_last_r;
  assign o_p2_entry = p2_r.entry;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Assertions only, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  localparam int unsigned UPPER_N = EG_BYTES - UPPER_SLICE;

  logic                                half_settled;
  logic [UPPER_N-1:0][2*SLICE_W+9-1:0] upper_inputs;

  assign half_settled = i_half && !(p1_valid_r && !p1_half_r);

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
        sl_fn_xor[UPPER_SLICE+u],
        sl_inv_out[UPPER_SLICE+u]
      };
    end
  end

  // Slices 2 and 3 do not switch once half width has reached stage 1. The
  // check does not look back across a reset, which may last a single cycle.
  chv_alu_half_upper_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && half_settled && $past(half_settled) |-> $stable(upper_inputs));

  // Every input of the upper shifters
  logic [EG_W+HALF_W+5+4-1:0] upper_shift_inputs;

  assign upper_shift_inputs = {
    sh_hi_value, sh_hi_amount, sh_hi_word_amount, sh_hi_left, sh_hi_arith, sh_hi_vxrm
  };

  chv_alu_half_upper_shift_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && half_settled && $past(half_settled) |-> $stable(upper_shift_inputs));
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
