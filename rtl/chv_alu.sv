// =============================================================================
// chv_alu.sv : integer and fixed-point unit
// =============================================================================

module chv_alu
  import chv_pkg::*;
  import chv_alu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_half,

    // Dispatch
    input  logic                 i_disp_valid,
    input  logic [WIN_IDX_W-1:0] i_disp_entry,
    // The uop carries fields of other units, and slot 2 is not used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  uop_t                 i_disp_uop,
    output logic                 o_disp_ready,

    // Sequencer state
    input logic [WIN_DEPTH-1:0][   NUM_SRC-1:0][EG_LIMIT_W-1:0] i_rd_limit,
    input logic [WIN_DEPTH-1:0][EG_LIMIT_W-1:0]                 i_wr_limit,
    input logic [WIN_DEPTH-1:0]                                 i_may_write,
    input logic [WIN_DEPTH-1:0]                                 i_flush_mask,

    // Register file
    output vrf_rd_req_t                          o_rd_req,
    input  logic                                 i_rd_gnt,
    input  logic        [RD_SLOTS-1:0][EG_W-1:0] i_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output vrf_wr_req_t                          o_wr_req,
    input  logic                                 i_wr_gnt,
    input  logic        [    VLEN-1:0]           i_v0,

    // Events
    output unit_evt_t o_evt
);

  // ===========================================================================
  // Dispatch decode
  // ===========================================================================

  alu_instr_t disp_instr;

  always_comb begin
    alu_op_e            op;
    logic    [     1:0] sew_lg;
    logic    [     1:0] ow;
    logic               none;
    logic    [VL_W-1:0] vl_minus;
    logic    [EG_W-1:0] scalar;
    logic    [     1:0] elem_shift;

    op                  = alu_op_e'(i_disp_uop.op);
    sew_lg              = i_disp_uop.vtype.vsew[1:0];
    ow                  = (i_disp_uop.wide_dst | i_disp_uop.wide_src2) ? sew_lg + 2'd1 : sew_lg;
    none                = i_disp_uop.vl <= VL_W'(i_disp_uop.vstart);
    vl_minus            = i_disp_uop.vl - VL_W'(1'b1);

    disp_instr          = '0;
    disp_instr.entry    = i_disp_entry;
    disp_instr.op       = op;
    disp_instr.ow       = ow;
    disp_instr.vxrm     = i_disp_uop.vxrm;
    disp_instr.vm       = i_disp_uop.vm;
    disp_instr.carry_in = i_disp_uop.carry_in;
    disp_instr.src1_vec = i_disp_uop.src[OPND_VS1].valid;
    disp_instr.sext     = is_signed_ext(op);
    disp_instr.vstart   = i_disp_uop.vstart;
    disp_instr.vl       = i_disp_uop.vl;
    disp_instr.vs1_lo   = i_disp_uop.src[OPND_VS1].lo;
    disp_instr.vs2_lo   = i_disp_uop.src[OPND_VS2].lo;
    disp_instr.dst_lo   = i_disp_uop.dst.lo;

    // Step kind
    if (none) begin
      disp_instr.kind = KIND_NONE;
    end else if (is_reduction(op)) begin
      disp_instr.kind = KIND_RED;
    end else if (is_mask_logic(op)) begin
      disp_instr.kind = KIND_MLOGIC;
    end else if (is_narrowing(op)) begin
      disp_instr.kind = KIND_NARROW;
    end else if (i_disp_uop.mask_dst) begin
      disp_instr.kind = KIND_MASK;
    end else begin
      disp_instr.kind = KIND_ELEM;
    end

    // Operand layout
    disp_instr.ext = (op inside {ALU_ZEXT, ALU_SEXT}) ? i_disp_uop.ext_factor : 2'd0;
    disp_instr.src_lg = (disp_instr.ext != 2'd0) ? i_disp_uop.eew[1:0] : sew_lg;
    disp_instr.a_half = i_disp_uop.wide_dst & !i_disp_uop.wide_src2;
    disp_instr.b_half = disp_instr.src1_vec & (i_disp_uop.wide_dst | i_disp_uop.wide_src2) &
                        !is_reduction(op);

    scalar = i_disp_uop.scalar & lane_mask(sew_lg);
    if (disp_instr.sext && (i_disp_uop.scalar & (lane_mask(
            sew_lg
        ) ^ (lane_mask(
            sew_lg
        ) >> 1))) != '0) begin
      scalar = scalar | ~lane_mask(sew_lg);
    end
    disp_instr.sword = replicate(scalar, ow);

    // Address rates
    disp_instr.vs2_shift = disp_instr.a_half ? 2'd1 : disp_instr.ext;
    disp_instr.vs1_shift = disp_instr.b_half ? 2'd1 : 2'd0;
    if (disp_instr.kind == KIND_NARROW) begin
      disp_instr.dst_shift = 3'd1;
    end else if (disp_instr.kind == KIND_MASK) begin
      disp_instr.dst_shift = 3'd3 + {1'b0, sew_lg};
    end else begin
      disp_instr.dst_shift = 3'd0;
    end

    // Step range
    elem_shift = 2'd2 - ow;
    if (is_mask_logic(op)) begin
      disp_instr.first = i_disp_uop.vstart >> 5;
      disp_instr.last  = STEP_W'(vl_minus >> 5);
    end else if (is_reduction(op)) begin
      disp_instr.first = '0;
      disp_instr.last  = STEP_W'(vl_minus >> elem_shift);
    end else begin
      disp_instr.first = i_disp_uop.vstart >> elem_shift;
      disp_instr.last  = STEP_W'(vl_minus >> elem_shift);
    end
  end

  // ===========================================================================
  // Read sequencer
  // ===========================================================================

  alu_instr_t                 cur_r;
  logic                       cur_valid_r;
  logic       [   STEP_W-1:0] step_r;
  logic       [          1:0] phase_r;

  logic                       p1_valid_r;
  logic                       p1_beat_r;
  alu_step_t                  p1_r;
  logic                       p2_valid_r;
  alu_out_t   [OUT_DEPTH-1:0] out_r;

  logic       [ ELEM_IDX_W:0] elem_base;
  logic                       read_step;
  logic                       rd_vs1;
  logic       [EG_ADDR_W-1:0] vs1_addr;
  logic       [EG_ADDR_W-1:0] vs2_addr;
  logic       [EG_ADDR_W-1:0] dst_addr;
  logic                       use_v0;
  logic                       limits_ok;
  logic       [  OUT_CNT_W:0] occupancy;
  logic                       credit_ok;
  logic                       beat_block;
  logic                       can_go;
  logic                       issue;
  logic                       last_step;
  logic                       final_issue;
  alu_step_t                  step;

  // Element positions of the step
  assign elem_base = (cur_r.kind == KIND_MLOGIC) ? ((ELEM_IDX_W + 1)'(step_r) << 5) :
                     ((ELEM_IDX_W + 1)'(step_r) << (2'd2 - cur_r.ow));

  assign read_step = (cur_r.kind != KIND_NONE) && (phase_r == 2'd0);
  assign rd_vs1    = read_step && cur_r.src1_vec &&
                     ((cur_r.kind != KIND_RED) || (step_r == cur_r.first));
  assign use_v0 = !cur_r.vm || cur_r.carry_in;

  assign vs2_addr = cur_r.vs2_lo + (step_r >> cur_r.vs2_shift);
  assign vs1_addr = (cur_r.kind == KIND_RED) ? cur_r.vs1_lo :
                    cur_r.vs1_lo + (step_r >> cur_r.vs1_shift);
  assign dst_addr = (cur_r.kind == KIND_RED) ? cur_r.dst_lo :
                    cur_r.dst_lo + (step_r >> cur_r.dst_shift);

  // Hazard limits
  always_comb begin
    limits_ok = read_step;
    if ({1'b0, vs2_addr} >= i_rd_limit[cur_r.entry][OPND_VS2]) begin
      limits_ok = 1'b0;
    end
    if (rd_vs1 && ({1'b0, vs1_addr} >= i_rd_limit[cur_r.entry][OPND_VS1])) begin
      limits_ok = 1'b0;
    end
    if (use_v0 && ((elem_base >> 5) >= i_rd_limit[cur_r.entry][OPND_VM])) begin
      limits_ok = 1'b0;
    end
  end

  // Issue slots: a step holds one until it leaves the write-back queue
  always_comb begin
    occupancy = (OUT_CNT_W + 1)'(p1_valid_r) + (OUT_CNT_W + 1)'(p2_valid_r);
    for (int unsigned i = 0; i < OUT_DEPTH; i++) begin
      occupancy = occupancy + (OUT_CNT_W + 1)'(out_r[i].valid);
    end
  end

  assign credit_ok  = occupancy < (OUT_CNT_W + 1)'(OUT_DEPTH);
  assign beat_block = p1_valid_r && p1_r.half && !p1_beat_r;
  assign can_go     = cur_valid_r && credit_ok && !beat_block;
  assign issue      = can_go && (!read_step || (limits_ok && i_rd_gnt));
  assign last_step  = step_r == cur_r.last;

  always_comb begin
    case (cur_r.kind)
      KIND_NONE: final_issue = issue;
      KIND_RED:  final_issue = issue && (phase_r == 2'd3);
      default:   final_issue = issue && last_step;
    endcase
  end

  assign o_disp_ready = !cur_valid_r || final_issue;

  // Read bundle
  always_comb begin
    o_rd_req               = '0;
    o_rd_req.valid         = can_go && read_step && limits_ok;
    o_rd_req.entry         = cur_r.entry;
    o_rd_req.slot_valid[0] = rd_vs1;
    o_rd_req.slot_valid[1] = read_step;
    o_rd_req.addr[0]       = vs1_addr;
    o_rd_req.addr[1]       = vs2_addr;
  end

  // Step control
  always_comb begin
    logic [LANES-1:0] mask_bit;

    mask_bit      = '0;
    step          = '0;
    step.entry    = cur_r.entry;
    step.op       = cur_r.op;
    step.kind     = cur_r.kind;
    step.ow       = cur_r.ow;
    step.src_lg   = cur_r.src_lg;
    step.vxrm     = cur_r.vxrm;
    step.part     = step_r[1:0];
    step.sword    = cur_r.sword;
    step.src1_vec = cur_r.src1_vec;
    step.a_half   = cur_r.a_half;
    step.b_half   = cur_r.b_half;
    step.sext     = cur_r.sext;
    step.ext      = cur_r.ext;
    step.addr     = dst_addr;
    step.bitpos   = elem_base[4:0];
    step.half     = i_half && read_step;

    // Active elements and carries
    if (cur_r.kind == KIND_MLOGIC) begin
      for (int unsigned j = 0; j < EG_W; j++) begin
        step.active[j] = ((elem_base + (ELEM_IDX_W + 1)'(j)) >= (ELEM_IDX_W + 1)'(cur_r.vstart)) &&
                         ((elem_base + (ELEM_IDX_W + 1)'(j)) < cur_r.vl);
      end
    end else begin
      for (int unsigned j = 0; j < LANES; j++) begin
        logic [ELEM_IDX_W:0] elem;
        elem = elem_base + (ELEM_IDX_W + 1)'(j);
        mask_bit[j] = i_v0[elem[ELEM_IDX_W-1:0]];
        step.active[j] = (j < (LANES >> cur_r.ow)) &&
                         (elem >= (ELEM_IDX_W + 1)'(cur_r.vstart)) &&
                         (elem < cur_r.vl) &&
                         (cur_r.vm || mask_bit[j]);
        case (cur_r.op)
          ALU_ADC:  step.cin[j] = mask_bit[j];
          ALU_SBC:  step.cin[j] = !mask_bit[j];
          ALU_MADC: step.cin[j] = cur_r.carry_in && mask_bit[j];
          ALU_MSBC: step.cin[j] = !(cur_r.carry_in && mask_bit[j]);
          default:  step.cin[j] = alu_ctl(cur_r.op).inv_y;
        endcase
      end
    end

    // Destination groups
    case (cur_r.kind)
      KIND_NARROW: begin
        step.grp_first = !step_r[0] || (step_r == cur_r.first);
        step.grp_last  = step_r[0] || last_step;
      end
      KIND_MASK: begin
        step.grp_first = ((step_r & group_mask_wide(cur_r.dst_shift)) == '0) ||
            (step_r == cur_r.first);
        step.grp_last = ((step_r & group_mask_wide(cur_r.dst_shift)) ==
                         group_mask_wide(cur_r.dst_shift)) || last_step;
      end
      KIND_RED: begin
        step.grp_first = (phase_r == 2'd0) && (step_r == cur_r.first);
        step.grp_last  = phase_r == 2'd3;
      end
      default: begin
        step.grp_first = 1'b1;
        step.grp_last  = 1'b1;
      end
    endcase
    step.red_phase = phase_r;
    step.done      = final_issue;
  end

  function automatic logic [STEP_W-1:0] group_mask_wide(logic [2:0] shift);
    return STEP_W'((8'd1 << shift) - 8'd1);
  endfunction

  // Instruction and step registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
      cur_r       <= '0;
      step_r      <= '0;
      phase_r     <= '0;
    end else begin
      if (issue && !final_issue) begin
        if (cur_r.kind == KIND_RED && (last_step || phase_r != 2'd0)) begin
          phase_r <= phase_r + 2'd1;
        end else begin
          step_r <= step_r + STEP_W'(1'b1);
        end
      end

      if (cur_valid_r && (final_issue || i_flush_mask[cur_r.entry])) begin
        cur_valid_r <= 1'b0;
      end

      if (i_disp_valid && o_disp_ready && !i_flush_mask[i_disp_entry]) begin
        cur_valid_r <= 1'b1;
        cur_r       <= disp_instr;
        step_r      <= disp_instr.first;
        phase_r     <= '0;
      end
    end
  end

  // ===========================================================================
  // Stage 1: operands, slices and shifters
  // ===========================================================================

  logic     [EG_W-1:0] hold1_r;
  logic     [EG_W-1:0] hold2_r;
  logic                beat_hi;
  logic                last_beat;
  logic     [EG_W-1:0] raw1;
  logic     [EG_W-1:0] raw2;
  logic     [EG_W-1:0] opnd_a;
  logic     [EG_W-1:0] opnd_b;
  logic     [EG_W-1:0] opnd_x;
  logic     [EG_W-1:0] opnd_y;
  alu_ctl_t            ctl1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
      p1_beat_r  <= 1'b0;
      p1_r       <= '0;
    end else if (issue) begin
      p1_valid_r <= !i_flush_mask[cur_r.entry];
      p1_beat_r  <= 1'b0;
      p1_r       <= step;
    end else if (beat_block) begin
      p1_valid_r <= !i_flush_mask[p1_r.entry];
      p1_beat_r  <= 1'b1;
    end else begin
      p1_valid_r <= 1'b0;
      p1_beat_r  <= 1'b0;
    end
  end

  assign beat_hi   = p1_r.half && p1_beat_r;
  assign last_beat = !p1_r.half || p1_beat_r;
  assign raw1      = beat_hi ? hold1_r : i_rd_data[0];
  assign raw2      = beat_hi ? hold2_r : i_rd_data[1];
  assign ctl1      = alu_ctl(p1_r.op);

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

  // Slices. At half width slices 0 and 1 take the low half on the first beat
  // and the high half on the second, and slices 2 and 3 see constant inputs.
  logic                             carry_hold_r;
  logic                             eq_hold_r;
  logic [        15:0]              lo_res_r;
  logic [         1:0]              lo_cout_r;
  logic [         1:0]              lo_eq_r;
  logic [EG_BYTES-1:0]              sl_start;
  logic [EG_BYTES-1:0]              sl_cin_start;
  logic [EG_BYTES-1:0]              sl_cout;
  logic [EG_BYTES-1:0]              sl_eq;
  logic [EG_BYTES-1:0][SLICE_W-1:0] sl_x;
  logic [EG_BYTES-1:0][SLICE_W-1:0] sl_y;
  logic [EG_BYTES-1:0][SLICE_W-1:0] sl_res;

  always_comb begin
    for (int unsigned s = 0; s < EG_BYTES; s++) begin
      int unsigned pos;
      pos = p1_r.half ? (p1_beat_r ? s + 2 : s) : s;
      if (p1_r.half && s >= 2) begin
        sl_x[s]         = '0;
        sl_y[s]         = '0;
        sl_start[s]     = 1'b1;
        sl_cin_start[s] = 1'b0;
      end else begin
        sl_x[s]         = opnd_x[pos*SLICE_W+:SLICE_W];
        sl_y[s]         = opnd_y[pos*SLICE_W+:SLICE_W];
        sl_start[s]     = (pos & ((1 << p1_r.ow) - 1)) == 0;
        sl_cin_start[s] = p1_r.cin[pos>>p1_r.ow];
      end
    end
  end

  for (genvar s = 0; s < EG_BYTES; s++) begin : g_slice
    logic cin_chain;
    logic eq_chain;

    if (s == 0) begin : g_first
      assign cin_chain = carry_hold_r;
      assign eq_chain  = eq_hold_r;
    end else begin : g_next
      assign cin_chain = sl_cout[s-1];
      assign eq_chain  = sl_eq[s-1];
    end

    chv_alu_slice u_slice (
        .i_start    (sl_start[s]),
        .i_cin_start(sl_cin_start[s]),
        .i_cin      (cin_chain),
        .i_eq       (eq_chain),
        .i_x        (sl_x[s]),
        .i_y        (sl_y[s]),
        .i_inv_y    (ctl1.inv_y),
        .i_fn_and   (ctl1.fn_and),
        .i_fn_or    (ctl1.fn_or),
        .i_fn_xor   (ctl1.fn_xor),
        .i_inv_out  (ctl1.inv_out),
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

  // Shifters, one set per element width
  logic [ EG_W-1:0] sh8_res;
  logic [      3:0] sh8_rnd;
  logic [ EG_W-1:0] sh16_res;
  logic [      1:0] sh16_rnd;
  logic [     31:0] sh32_res;
  logic             sh32_rnd;
  logic [ EG_W-1:0] sh_res;
  logic [LANES-1:0] sh_rnd;

  for (genvar lane = 0; lane < 4; lane++) begin : g_sh8
    chv_alu_shift #(
        .WIDTH(8)
    ) u_shift (
        .i_value (opnd_a[lane*8+:8]),
        .i_amount(opnd_b[lane*8+:3]),
        .i_left  (ctl1.left),
        .i_arith (ctl1.arith),
        .i_vxrm  (p1_r.vxrm),
        .o_result(sh8_res[lane*8+:8]),
        .o_round (sh8_rnd[lane])
    );
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_sh16
    chv_alu_shift #(
        .WIDTH(16)
    ) u_shift (
        .i_value (opnd_a[lane*16+:16]),
        .i_amount(opnd_b[lane*16+:4]),
        .i_left  (ctl1.left),
        .i_arith (ctl1.arith),
        .i_vxrm  (p1_r.vxrm),
        .o_result(sh16_res[lane*16+:16]),
        .o_round (sh16_rnd[lane])
    );
  end

  chv_alu_shift #(
      .WIDTH(32)
  ) u_sh32 (
      .i_value (opnd_a),
      .i_amount(opnd_b[4:0]),
      .i_left  (ctl1.left),
      .i_arith (ctl1.arith),
      .i_vxrm  (p1_r.vxrm),
      .o_result(sh32_res),
      .o_round (sh32_rnd)
  );

  always_comb begin
    case (p1_r.ow)
      2'd0: begin
        sh_res = sh8_res;
        sh_rnd = sh8_rnd;
      end
      2'd1: begin
        sh_res = sh16_res;
        sh_rnd = {2'b00, sh16_rnd};
      end
      default: begin
        sh_res = sh32_res;
        sh_rnd = {3'b000, sh32_rnd};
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
  logic      [    EG_W-1:0] p2_res_r;
  logic      [EG_BYTES-1:0] p2_cout_r;
  logic      [EG_BYTES-1:0] p2_eq_r;
  logic      [    EG_W-1:0] p2_x_r;
  logic      [    EG_W-1:0] p2_y_r;
  logic      [    EG_W-1:0] p2_sh_r;
  logic      [   LANES-1:0] p2_rnd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r <= 1'b0;
      p2_r       <= '0;
      p2_res_r   <= '0;
      p2_cout_r  <= '0;
      p2_eq_r    <= '0;
      p2_x_r     <= '0;
      p2_y_r     <= '0;
      p2_sh_r    <= '0;
      p2_rnd_r   <= '0;
    end else begin
      p2_valid_r <= p1_valid_r && last_beat && !i_flush_mask[p1_r.entry];
      if (p1_valid_r && last_beat) begin
        p2_r     <= p1_r;
        p2_x_r   <= opnd_x;
        p2_y_r   <= opnd_y;
        p2_sh_r  <= sh_res;
        p2_rnd_r <= sh_rnd;
        if (p1_r.half) begin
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
      int unsigned top;
      int unsigned low;
      logic x_msb;
      logic y_msb;
      logic s_msb;
      top = ((lane + 1) << p2_r.ow) - 1;
      low = lane << p2_r.ow;
      if (top > EG_BYTES - 1) begin
        top = EG_BYTES - 1;
      end
      if (low > EG_BYTES - 1) begin
        low = EG_BYTES - 1;
      end
      x_msb = p2_x_r[top*8+7];
      y_msb = p2_y_r[top*8+7] ^ inv_y2;
      s_msb = p2_res_r[top*8+7];

      lane_cout[lane] = p2_cout_r[top];
      lane_eq[lane] = p2_eq_r[top];
      lane_xmsb[lane] = x_msb;
      lane_ovf[lane] = (x_msb == y_msb) && (s_msb != x_msb);
      lane_ltu[lane] = !p2_cout_r[top];
      lane_lts[lane] = s_msb ^ lane_ovf[lane];

      // Averaging keeps the carry as bit SEW of the sum
      avg_top[lane] = (is_signed_op & x_msb) ^ (is_signed_op ? y_msb : inv_y2) ^ p2_cout_r[top];
      case (p2_r.vxrm)
        VXRM_RNU: avg_rnd[lane] = p2_res_r[low*8];
        VXRM_RNE: avg_rnd[lane] = p2_res_r[low*8] & p2_res_r[low*8+1];
        VXRM_RDN: avg_rnd[lane] = 1'b0;
        default:  avg_rnd[lane] = p2_res_r[low*8] & !p2_res_r[low*8+1];
      endcase

      case (p2_r.op)
        ALU_MSEQ:  lane_flag[lane] = lane_eq[lane];
        ALU_MSNE:  lane_flag[lane] = !lane_eq[lane];
        ALU_MSLTU: lane_flag[lane] = lane_ltu[lane];
        ALU_MSLT:  lane_flag[lane] = lane_lts[lane];
        ALU_MSLEU: lane_flag[lane] = lane_ltu[lane] | lane_eq[lane];
        ALU_MSLE:  lane_flag[lane] = lane_lts[lane] | lane_eq[lane];
        ALU_MSGTU: lane_flag[lane] = !(lane_ltu[lane] | lane_eq[lane]);
        ALU_MSGT:  lane_flag[lane] = !(lane_lts[lane] | lane_eq[lane]);
        ALU_MSBC:  lane_flag[lane] = !lane_cout[lane];
        default:   lane_flag[lane] = lane_cout[lane];
      endcase

      case (p2_r.op)
        ALU_MINU: lane_take_y[lane] = !lane_ltu[lane];
        ALU_MIN:  lane_take_y[lane] = !lane_lts[lane];
        ALU_MAXU: lane_take_y[lane] = lane_ltu[lane];
        ALU_MAX:  lane_take_y[lane] = lane_lts[lane];
        default:  lane_take_y[lane] = 1'b0;
      endcase

      case (p2_r.op)
        ALU_SADDU:          lane_sat[lane] = lane_cout[lane];
        ALU_SSUBU:          lane_sat[lane] = !lane_cout[lane];
        ALU_SADD, ALU_SSUB: lane_sat[lane] = lane_ovf[lane];
        default:            lane_sat[lane] = 1'b0;
      endcase
    end
  end

  // Averaged sum, one bit right
  logic [EG_W-1:0] avg_word;

  always_comb begin
    for (int unsigned p = 0; p < EG_BYTES; p++) begin
      logic next_bit;
      next_bit = byte_top[p] ? avg_top[p>>p2_r.ow] : p2_res_r[((p+1)%EG_BYTES)*8];
      avg_word[p*8+:8] = {next_bit, p2_res_r[p*8+1+:7]};
    end
  end

  // Rounding increment, chained per byte within an element
  logic             inc_avg;
  logic [ EG_W-1:0] inc_in;
  logic [LANES-1:0] inc_rnd;
  logic [ EG_W-1:0] inc_word;

  assign inc_avg = p2_r.op inside {ALU_AADDU, ALU_AADD, ALU_ASUBU, ALU_ASUB};
  assign inc_in  = inc_avg ? avg_word : p2_sh_r;
  assign inc_rnd = inc_avg ? avg_rnd : p2_rnd_r;

  always_comb begin
    logic carry;
    carry = 1'b0;
    for (int unsigned p = 0; p < EG_BYTES; p++) begin
      logic cin;
      cin = byte_start[p] ? inc_rnd[p>>p2_r.ow] : carry;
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

      case (p2_r.op)
        ALU_MINU, ALU_MIN, ALU_MAXU, ALU_MAX:
        elem_word[p*8+:8] = lane_take_y[lane] ? p2_y_r[p*8+:8] : p2_x_r[p*8+:8];
        ALU_SADDU, ALU_SADD, ALU_SSUBU, ALU_SSUB:
        elem_word[p*8+:8] = lane_sat[lane] ? sat_byte : p2_res_r[p*8+:8];
        ALU_AADDU, ALU_AADD, ALU_ASUBU, ALU_ASUB, ALU_SSRL, ALU_SSRA:
        elem_word[p*8+:8] = inc_word[p*8+:8];
        ALU_SLL, ALU_SRL, ALU_SRA: elem_word[p*8+:8] = p2_sh_r[p*8+:8];
        default: elem_word[p*8+:8] = p2_res_r[p*8+:8];
      endcase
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
          narrow_sat[lane] = clip && (clip_in[15:8] != '0);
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
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (p2_valid_r && p2_r.kind == KIND_RED),
      .i_first (p2_r.grp_first),
      .i_phase (p2_r.red_phase),
      .i_op    (p2_r.op),
      .i_ow    (p2_r.ow),
      .i_active(p2_r.active[LANES-1:0]),
      .i_elem  (p2_x_r),
      .i_scalar(p2_y_r),
      .o_result(red_word)
  );

  // ===========================================================================
  // Stage 2: write data and bit enables
  // ===========================================================================

  logic     [EG_W-1:0] gather_data_r;
  logic     [EG_W-1:0] gather_en_r;
  logic                gather_sat_r;
  logic     [EG_W-1:0] place_data;
  logic     [EG_W-1:0] place_en;
  logic                place_sat;
  logic                gather;
  logic     [EG_W-1:0] merge_data;
  logic     [EG_W-1:0] merge_en;
  logic                merge_sat;
  alu_out_t            result;

  always_comb begin
    logic [LANES-1:0] lanes_on;
    logic [     15:0] half_en;
    lanes_on   = p2_r.active[LANES-1:0];
    half_en    = '0;
    place_data = '0;
    place_en   = '0;
    place_sat  = 1'b0;
    case (p2_r.kind)
      KIND_NARROW: begin
        half_en = (p2_r.ow == 2'd1) ? {{8{lanes_on[1]}}, {8{lanes_on[0]}}} : {16{lanes_on[0]}};
        place_en = p2_r.part[0] ? {half_en, 16'h0000} : {16'h0000, half_en};
        place_data = (p2_r.part[0] ? {narrow_word, 16'h0000} : {16'h0000, narrow_word}) & place_en;
        place_sat = |(narrow_sat & lanes_on);
      end
      KIND_MASK: begin
        place_en   = EG_W'(lanes_on) << p2_r.bitpos;
        place_data = EG_W'(lane_flag & lanes_on) << p2_r.bitpos;
      end
      KIND_MLOGIC: begin
        place_en   = p2_r.active;
        place_data = p2_res_r;
      end
      KIND_RED: begin
        place_en   = lane_mask(p2_r.ow);
        place_data = red_word;
      end
      default: begin
        place_en   = expand_lanes(lanes_on, p2_r.ow);
        place_data = elem_word;
        place_sat  = |(lane_sat & lanes_on);
      end
    endcase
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
    result        = '0;
    result.valid  = p2_valid_r && (p2_r.kind == KIND_NONE || p2_r.grp_last);
    result.wr     = p2_r.kind != KIND_NONE;
    result.done   = p2_r.done;
    result.entry  = p2_r.entry;
    result.addr   = p2_r.addr;
    result.data   = merge_data;
    result.bit_en = merge_en;
    result.vxsat  = merge_sat;
  end

  // ===========================================================================
  // Write-back queue
  // ===========================================================================

  alu_out_t                 head;
  logic                     pop;
  logic                     done_r;
  logic     [WIN_IDX_W-1:0] done_entry_r;

  assign head = out_r[0];

  always_comb begin
    o_wr_req = '0;
    o_wr_req.valid  = head.valid && head.wr && i_may_write[head.entry] &&
                      ({1'b0, head.addr} < i_wr_limit[head.entry]);
    o_wr_req.entry = head.entry;
    o_wr_req.addr = head.addr;
    o_wr_req.data = head.data;
    o_wr_req.bit_en = head.bit_en;
    o_wr_req.vxsat = head.vxsat;
  end

  assign pop = head.valid && (!head.wr || (o_wr_req.valid && i_wr_gnt));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r <= '0;
    end else begin
      alu_out_t [OUT_DEPTH-1:0] queue;
      logic                     placed;
      queue = out_r;
      for (int unsigned i = 0; i < OUT_DEPTH; i++) begin
        if (i_flush_mask[queue[i].entry]) begin
          queue[i].valid = 1'b0;
        end
      end
      if (pop) begin
        for (int unsigned i = 0; i < OUT_DEPTH - 1; i++) begin
          queue[i] = queue[i+1];
        end
        queue[OUT_DEPTH-1] = '0;
      end
      placed = !result.valid || i_flush_mask[result.entry];
      for (int unsigned i = 0; i < OUT_DEPTH; i++) begin
        if (!placed && !queue[i].valid) begin
          queue[i] = result;
          placed   = 1'b1;
        end
      end
      out_r <= queue;
    end
  end

  // Completion
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r       <= 1'b0;
      done_entry_r <= '0;
    end else begin
      done_r       <= pop && head.done && !i_flush_mask[head.entry];
      done_entry_r <= head.entry;
    end
  end

  always_comb begin
    o_evt            = '0;
    o_evt.done       = done_r;
    o_evt.done_entry = done_entry_r;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [WIN_DEPTH-1:0][EG_ADDR_W-1:0] chk_lo;
  logic [WIN_DEPTH-1:0][EG_ADDR_W-1:0] chk_hi;
  logic [WIN_DEPTH-1:0][EG_ADDR_W-1:0] chk_first;
  logic [WIN_DEPTH-1:0][     EG_W-1:0] chk_written;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_lo      <= '0;
      chk_hi      <= '0;
      chk_first   <= '0;
      chk_written <= '0;
    end else begin
      if (o_wr_req.valid && i_wr_gnt) begin
        chk_written[o_wr_req.entry][5'(o_wr_req.addr-chk_lo[o_wr_req.entry])] <= 1'b1;
      end
      if (i_disp_valid && o_disp_ready) begin
        chk_lo[i_disp_entry]      <= i_disp_uop.dst.lo;
        chk_hi[i_disp_entry]      <= i_disp_uop.dst.hi;
        chk_written[i_disp_entry] <= '0;
        if (i_disp_uop.mask_dst) begin
          chk_first[i_disp_entry] <= i_disp_uop.vstart >> 5;
        end else begin
          chk_first[i_disp_entry] <= i_disp_uop.vstart >>
                                     (2'd2 - (i_disp_uop.vtype.vsew[1:0] + 2'(i_disp_uop.wide_dst)));
        end
      end
    end
  end

  chv_alu_wr_may_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req.valid |-> i_may_write[o_wr_req.entry]);

  chv_alu_wr_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req.valid |-> ({1'b0, o_wr_req.addr} < i_wr_limit[o_wr_req.entry]));

  chv_alu_wr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req.valid |-> (o_wr_req.addr >= chk_lo[o_wr_req.entry]) &&
                       (o_wr_req.addr <= chk_hi[o_wr_req.entry]));

  chv_alu_wr_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req.valid |-> !chk_written[o_wr_req.entry][5'(o_wr_req.addr-chk_lo[o_wr_req.entry])]);

  chv_alu_wr_vstart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req.valid |-> (o_wr_req.addr - chk_lo[o_wr_req.entry]) >= chk_first[o_wr_req.entry]);

  chv_alu_rd_vs1_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req.valid && o_rd_req.slot_valid[0] |->
      ({1'b0, o_rd_req.addr[0]} < i_rd_limit[o_rd_req.entry][OPND_VS1]));

  chv_alu_rd_vs2_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req.valid && o_rd_req.slot_valid[1] |->
      ({1'b0, o_rd_req.addr[1]} < i_rd_limit[o_rd_req.entry][OPND_VS2]));

  chv_alu_rd_slot2_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req.valid |-> !o_rd_req.slot_valid[2]);

  chv_alu_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req.valid && !i_rd_gnt && !i_flush_mask[o_rd_req.entry] |=>
      !o_rd_req.valid || $stable(
      o_rd_req
  ));

  chv_alu_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req.valid && !i_wr_gnt && !i_flush_mask[o_wr_req.entry] |=>
      !o_wr_req.valid || $stable(
      o_wr_req
  ));

  chv_alu_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    occupancy <= (OUT_CNT_W + 1)'(OUT_DEPTH));

  chv_alu_ready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      o_disp_ready
  ) && !$isunknown(
      o_rd_req.valid
  ) && !$isunknown(
      o_wr_req.valid
  ));
`endif

endmodule
