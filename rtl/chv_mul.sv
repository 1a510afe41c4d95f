// =============================================================================
// chv_mul.sv : integer multiply, multiply-add and divide unit
// =============================================================================

module chv_mul
  import chv_pkg::*;
  import chv_unit_pkg::*;
  import chv_mul_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_half,

  // Dispatch
  input  logic                 i_disp_valid,
  input  logic [WIN_IDX_W-1:0] i_disp_entry,
  // The uop carries fields of other units.
  /* verilator lint_off UNUSEDSIGNAL */
  input  uop_t                 i_disp_uop,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                 o_disp_ready,

  // Sequencer state
  input logic [WIN_DEPTH-1:0][   NUM_SRC-1:0][EG_LIMIT_W-1:0] i_rd_limit,
  input logic [WIN_DEPTH-1:0][EG_LIMIT_W-1:0]                 i_wr_limit,
  input logic [WIN_DEPTH-1:0]                                 i_may_write,
  input logic [WIN_DEPTH-1:0]                                 i_flush_mask,
  input logic                                                 i_halt,
  input logic [WIN_IDX_W-1:0]                                 i_halt_entry,

  // Register file
  output vrf_rd_req_t                          o_rd_req,
  input  logic                                 i_rd_gnt,
  input  logic        [RD_SLOTS-1:0][EG_W-1:0] i_rd_data,
  output vrf_wr_req_t                          o_wr_req,
  input  logic                                 i_wr_gnt,
  input  logic        [    VLEN-1:0]           i_v0,

  // Events
  output unit_evt_t o_evt
);

  // Shared between sections
  logic                 halt_release;
  logic                 div_busy;
  logic [WIN_DEPTH-1:0] abandon_mask;
  logic [WIN_DEPTH-1:0] pipe_flush;

  // A halt drops every step of its entry from the pipeline and the divider,
  // as a flush does. Only a write that is already requested goes ahead.
  always_comb begin
    abandon_mask = '0;
    if (i_halt) begin
      abandon_mask[i_halt_entry] = 1'b1;
    end
  end

  assign pipe_flush = i_flush_mask | abandon_mask;

  // ===========================================================================
  // Dispatch decode
  // ===========================================================================

  mul_instr_t disp_instr;

  always_comb begin
    mul_op_e            op;
    logic    [     1:0] sew_lg;
    logic    [VL_W-1:0] vl_minus;
    logic    [     1:0] elem_shift;

    op       = mul_op_e'(i_disp_uop.op);
    sew_lg   = i_disp_uop.vtype.vsew[1:0];
    vl_minus = i_disp_uop.vl - VL_W'(1'b1);

    disp_instr = '0;
    disp_instr.entry = i_disp_entry;
    disp_instr.sew_lg = sew_lg;
    disp_instr.three      = op inside {MUL_MACC, MUL_NMSAC, MUL_MADD, MUL_NMSUB,
                                       MUL_WMACC, MUL_WMACCU, MUL_WMACCSU, MUL_WMACCUS};
    disp_instr.vd_mult = op inside {MUL_MADD, MUL_NMSUB};
    disp_instr.sub = op inside {MUL_NMSAC, MUL_NMSUB};
    disp_instr.high = op inside {MUL_MULH, MUL_MULHU, MUL_MULHSU};
    disp_instr.smul = op == MUL_SMUL;
    disp_instr.a_signed = !(op inside {MUL_MULHU, MUL_WMULU, MUL_WMACCU, MUL_WMACCSU});
    disp_instr.b_signed   = !(op inside {MUL_MULHU, MUL_MULHSU, MUL_WMULU, MUL_WMULSU,
                                         MUL_WMACCU, MUL_WMACCUS});
    disp_instr.div_signed = op inside {MUL_DIV, MUL_REM};
    disp_instr.rem = op inside {MUL_REMU, MUL_REM};
    disp_instr.src1_vec = i_disp_uop.src1_kind == SRC_VEC;
    disp_instr.vm = i_disp_uop.vm;
    disp_instr.vxrm = i_disp_uop.vxrm;
    disp_instr.sword = replicate(i_disp_uop.scalar, sew_lg);
    disp_instr.vstart = i_disp_uop.vstart;
    disp_instr.vl = i_disp_uop.vl;
    disp_instr.vs1_lo = i_disp_uop.src[OPND_VS1].lo;
    disp_instr.vs2_lo = i_disp_uop.src[OPND_VS2].lo;
    disp_instr.dst_lo = i_disp_uop.dst.lo;

    if (i_disp_uop.vl <= VL_W'(i_disp_uop.vstart)) begin
      disp_instr.kind = MKIND_NONE;
    end else if (op inside {MUL_DIVU, MUL_DIV, MUL_REMU, MUL_REM}) begin
      disp_instr.kind = MKIND_DIV;
    end else if (i_disp_uop.wide_dst) begin
      disp_instr.kind = MKIND_WIDE;
    end else begin
      disp_instr.kind = MKIND_MUL;
    end

    // Destination EG range
    elem_shift       = i_disp_uop.wide_dst ? 2'd1 - sew_lg : 2'd2 - sew_lg;
    disp_instr.first = STEP_W'(i_disp_uop.vstart >> elem_shift);
    disp_instr.last  = STEP_W'(vl_minus >> elem_shift);
  end

  // ===========================================================================
  // Read walk
  // ===========================================================================

  mul_instr_t              cur_r;
  logic                    cur_valid_r;
  logic                    pro_r;
  logic       [STEP_W-1:0] walk_r;

  logic      [  STEP_W-1:0]                src_step;
  logic                                    walk_even;
  logic                                    walk_first;
  logic                                    walk_last;
  logic      [RD_SLOTS-1:0]                slots;
  logic      [RD_SLOTS-1:0][EG_ADDR_W-1:0] slot_addr;
  logic                                    step_start;
  logic      [  ELEM_W-1:0]                elem_base;
  logic                                    use_v0;
  logic                                    limits_ok;
  logic                                    credit_ok;
  logic                                    pipe_ok;
  logic                                    halting;
  logic                                    can_go;
  logic                                    advance;
  logic                                    load;
  logic                                    granted;
  logic                                    req_free;
  logic                                    final_issue;
  logic                                    none_go;
  logic                                    div_final;
  logic                                    unit_empty;
  logic                                    mul_pipe_empty;
  logic                                    div_free;
  logic                                    beat_block_next;
  logic      [ OUT_CNT_W:0]                occupancy;
  logic      [ OUT_CNT_W:0]                step_cost;
  mul_step_t                               step;

  assign src_step   = (cur_r.kind == MKIND_WIDE) ? (walk_r >> 1) : walk_r;
  assign walk_even  = !walk_r[0];
  assign walk_first = walk_r == cur_r.first;
  assign walk_last  = walk_r == cur_r.last;
  assign use_v0     = !cur_r.vm;

  // Bundle of the walk position. The accumulator is read one EG ahead of
  // vs1 and vs2, and widening multiply-adds split vs1 and vs2 over the even
  // and odd destination EGs, so that no bundle needs three reads of a bank.
  always_comb begin
    slots        = '0;
    slot_addr[0] = cur_r.vs1_lo + EG_ADDR_W'(src_step);
    slot_addr[1] = cur_r.vs2_lo + EG_ADDR_W'(src_step);
    slot_addr[2] = cur_r.dst_lo + EG_ADDR_W'(walk_r) + (pro_r ? '0 : EG_ADDR_W'(1));
    step_start   = 1'b0;
    if (pro_r) begin
      slots[2] = 1'b1;
      slots[0] = (cur_r.kind == MKIND_WIDE) && cur_r.src1_vec && walk_r[0];
    end else if (cur_r.kind == MKIND_WIDE) begin
      slots[0]   = cur_r.src1_vec && (walk_even || (!cur_r.three && walk_first));
      slots[1]   = !walk_even || walk_last;
      slots[2]   = cur_r.three && !walk_last;
      step_start = !walk_even || walk_last;
    end else if (cur_r.kind != MKIND_NONE) begin
      slots[0]   = cur_r.src1_vec;
      slots[1]   = 1'b1;
      slots[2]   = cur_r.three && !walk_last;
      step_start = 1'b1;
    end
  end

  // First element of the source EG
  assign elem_base = (cur_r.kind == MKIND_WIDE) ?
                     (ELEM_W'(src_step) << (2'd2 - cur_r.sew_lg)) :
                     (ELEM_W'(walk_r) << (2'd2 - cur_r.sew_lg));

  // Hazard limits
  always_comb begin
    limits_ok = 1'b1;
    if (slots[0] && ({1'b0, slot_addr[0]} >= i_rd_limit[cur_r.entry][OPND_VS1])) begin
      limits_ok = 1'b0;
    end
    if (slots[1] && ({1'b0, slot_addr[1]} >= i_rd_limit[cur_r.entry][OPND_VS2])) begin
      limits_ok = 1'b0;
    end
    if (slots[2] && ({1'b0, slot_addr[2]} >= i_rd_limit[cur_r.entry][OPND_VS3])) begin
      limits_ok = 1'b0;
    end
    if (step_start && use_v0 && ((elem_base >> 5) >= i_rd_limit[cur_r.entry][OPND_VM])) begin
      limits_ok = 1'b0;
    end
  end

  // Registered read request
  logic                                       req_valid_r;
  logic         [RD_SLOTS-1:0]                req_slots_r;
  logic         [RD_SLOTS-1:0][EG_ADDR_W-1:0] req_addr_r;
  mul_arrival_t                               req_arr_r;
  logic                                       req_start;
  logic                                       req_div;
  logic         [ OUT_CNT_W:0]                req_cost;

  assign req_start = req_valid_r && req_arr_r.start;
  assign req_div = req_valid_r && req_arr_r.div;
  assign req_cost  = !req_start ? '0 :
                     req_arr_r.step.wide ? (OUT_CNT_W + 1)'(2) : (OUT_CNT_W + 1)'(1);

  // Room for the step's writes and a free multiplier or divider. The bundle
  // is checked one cycle before it can be granted, so the step waiting in the
  // request register counts as issued, and the beat stage is judged for the
  // next cycle.
  assign step_cost = (cur_r.kind == MKIND_WIDE) ? (OUT_CNT_W + 1)'(2'd2) : (OUT_CNT_W + 1)'(1'b1);
  assign credit_ok = (occupancy + req_cost + step_cost) <= (OUT_CNT_W + 1)'(OUT_DEPTH);
  assign pipe_ok   = (cur_r.kind == MKIND_DIV) ? (div_free && !req_div) : !beat_block_next;

  assign halting = cur_valid_r && i_halt && (i_halt_entry == cur_r.entry);
  assign can_go  = cur_valid_r && !halting && !i_flush_mask[cur_r.entry] &&
                   (cur_r.kind != MKIND_NONE) && limits_ok &&
                   (!step_start || (credit_ok && pipe_ok));
  assign granted = req_valid_r && i_rd_gnt;
  assign req_free = !req_valid_r || i_rd_gnt;
  assign load = can_go && (slots != '0) && req_free;
  assign advance = can_go && ((slots == '0) || req_free);

  assign final_issue = advance && !pro_r && walk_last && (cur_r.kind != MKIND_DIV);
  assign none_go     = cur_valid_r && (cur_r.kind == MKIND_NONE) && unit_empty && !halting &&
                       !i_flush_mask[cur_r.entry];

  assign o_disp_ready = !cur_valid_r || final_issue || none_go || div_final;

  always_comb begin
    o_rd_req            = '0;
    o_rd_req.valid      = req_valid_r;
    o_rd_req.entry      = req_arr_r.step.entry;
    o_rd_req.slot_valid = req_slots_r;
    o_rd_req.addr       = req_addr_r;
  end

  // Step record
  always_comb begin
    logic [ELEM_W-1:0] elem;
    step           = '0;
    step.entry     = cur_r.entry;
    step.sew_lg    = cur_r.sew_lg;
    step.wide      = cur_r.kind == MKIND_WIDE;
    step.high      = cur_r.high;
    step.smul      = cur_r.smul;
    step.sub       = cur_r.sub;
    step.a_signed  = cur_r.a_signed;
    step.b_signed  = cur_r.b_signed;
    step.vxrm      = cur_r.vxrm;
    step.elem_base = elem_base;
    step.vl        = cur_r.vl;
    step.last      = walk_last;
    for (int unsigned i = 0; i < 4; i++) begin
      elem = elem_base + ELEM_W'(i);
      step.active[i] = (i < (4 >> cur_r.sew_lg)) &&
                       (elem >= ELEM_W'(cur_r.vstart)) &&
                       (elem < cur_r.vl) &&
                       (cur_r.vm || i_v0[elem[ELEM_IDX_W-1:0]]);
    end
    if (cur_r.kind == MKIND_WIDE) begin
      step.addr  = cur_r.dst_lo + EG_ADDR_W'({src_step, 1'b0});
      step.wr_lo = walk_even || !walk_first;
      step.wr_hi = !walk_even;
    end else begin
      step.addr  = cur_r.dst_lo + EG_ADDR_W'(walk_r);
      step.wr_lo = 1'b1;
      step.wr_hi = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
      cur_r       <= '0;
      pro_r       <= 1'b0;
      walk_r      <= '0;
    end else begin
      if (advance) begin
        if (pro_r) begin
          pro_r <= 1'b0;
        end else if (!walk_last) begin
          walk_r <= walk_r + STEP_W'(1'b1);
        end
      end

      if (cur_valid_r && (final_issue || none_go || div_final || halt_release ||
                          i_flush_mask[cur_r.entry])) begin
        cur_valid_r <= 1'b0;
      end

      if (i_disp_valid && o_disp_ready && !i_flush_mask[i_disp_entry]) begin
        cur_valid_r <= 1'b1;
        cur_r       <= disp_instr;
        pro_r       <= disp_instr.three && (disp_instr.kind != MKIND_NONE);
        walk_r      <= disp_instr.first;
      end
    end
  end

  // ===========================================================================
  // Operand arrival
  // ===========================================================================

  mul_arrival_t            arr_r;
  logic                    arr_ok;
  logic                    arr_div;
  logic                    vdq_clear;
  logic         [EG_W-1:0] word_b;

  // A flushed request is dropped unless it is granted in that cycle. A
  // granted request of a flushed entry brings no arrival.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      req_slots_r <= '0;
      req_addr_r  <= '0;
      req_arr_r   <= '0;
    end else begin
      if (granted || (req_valid_r && pipe_flush[req_arr_r.step.entry])) begin
        req_valid_r <= 1'b0;
      end
      if (load) begin
        req_valid_r          <= 1'b1;
        req_slots_r          <= slots;
        req_addr_r           <= slot_addr;
        req_arr_r            <= '0;
        req_arr_r.valid      <= 1'b1;
        req_arr_r.start      <= step_start;
        req_arr_r.slots      <= slots;
        req_arr_r.div        <= cur_r.kind == MKIND_DIV;
        req_arr_r.vd_mult    <= cur_r.vd_mult;
        req_arr_r.three      <= cur_r.three;
        req_arr_r.src1_vec   <= cur_r.src1_vec;
        req_arr_r.div_signed <= cur_r.div_signed;
        req_arr_r.rem        <= cur_r.rem;
        req_arr_r.sword      <= cur_r.sword;
        req_arr_r.step       <= step;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arr_r <= '0;
    end else begin
      arr_r       <= req_arr_r;
      arr_r.valid <= granted && !pipe_flush[req_arr_r.step.entry];
    end
  end

  assign arr_ok  = arr_r.valid && !pipe_flush[arr_r.step.entry];
  assign arr_div = arr_ok && arr_r.start && arr_r.div;

  // Accumulator words belong to the instruction of the latest granted bundle.
  // A flush of the waiting request or of an arrival clears them, because the
  // last step that would pop them never arrives. They are kept while an older
  // instruction's last bundle still waits in the request register.
  logic older_waits;

  assign older_waits = req_valid_r && (req_arr_r.step.entry != cur_r.entry) &&
                       !pipe_flush[req_arr_r.step.entry];
  assign vdq_clear   = (arr_r.valid && pipe_flush[arr_r.step.entry]) ||
                       (req_valid_r && pipe_flush[req_arr_r.step.entry]) ||
                       (cur_valid_r && (i_flush_mask[cur_r.entry] || halt_release) &&
                        !older_waits);

  // ===========================================================================
  // Beats and slices
  // ===========================================================================

  logic                                   pbusy_r;
  // Only the entry and width of the step in the beat stage are used here
  /* verilator lint_off UNUSEDSIGNAL */
  mul_step_t                              pstep_r;
  mul_beat_t                              sbeat_r;
  mul_beat_t                              pbeat_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [NUM_SLICES-1:0][PROD_W-1:0] product;

  chv_mul_beat u_beat (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_half       (i_half),
    .i_flush_mask (pipe_flush),
    .i_arrival    (arr_r),
    .i_rd_data    (i_rd_data),
    .i_vdq_clear  (vdq_clear),
    .o_divisor    (word_b),
    .i_next_start (req_start && !req_arr_r.div),
    .i_next_sew   (req_arr_r.step.sew_lg),
    .o_block_next (beat_block_next),
    .o_busy       (pbusy_r),
    .o_step       (pstep_r),
    .o_select_beat(sbeat_r),
    .o_beat       (pbeat_r),
    .o_product    (product)
  );

  // ===========================================================================
  // Combine, accumulate and round
  // ===========================================================================

  // The control uses only part of the beat records of the last stages
  /* verilator lint_off UNUSEDSIGNAL */
  mul_beat_t             cbeat_r;
  mul_beat_t             abeat_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [ACC_W-1:0] acc_r;
  unit_out_t             r_lo;
  unit_out_t             r_hi;

  chv_mul_acc u_acc (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_flush_mask  (pipe_flush),
    .i_beat        (pbeat_r),
    .i_product     (product),
    .o_combine_beat(cbeat_r),
    .o_beat        (abeat_r),
    .o_acc         (acc_r)
  );

  chv_mul_round u_round (
    .i_flush_mask(pipe_flush),
    .i_beat      (abeat_r),
    .i_acc       (acc_r),
    .o_lo        (r_lo),
    .o_hi        (r_hi)
  );


  // ===========================================================================
  // Divider
  // ===========================================================================

  // The divider uses only part of the step record
  /* verilator lint_off UNUSEDSIGNAL */
  mul_step_t            dstep_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 div_done;
  logic      [EG_W-1:0] div_result;
  logic                 div_abort;
  logic                 div_push;
  unit_out_t            r_div;

  // A halted divide is aborted with its group, because a partial group
  // written after the halt would wait on the write limits.
  assign div_abort = div_busy && pipe_flush[dstep_r.entry];
  assign div_free  = !div_busy && !(arr_r.valid && arr_r.div);

  chv_div u_div (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_start   (arr_div),
    .i_sew_lg  (arr_r.step.sew_lg),
    .i_signed  (arr_r.div_signed),
    .i_rem     (arr_r.rem),
    .i_active  (arr_r.step.active),
    .i_dividend(i_rd_data[1]),
    .i_divisor (word_b),
    .i_abort   (div_abort),
    .i_ack     (div_push),
    .o_busy    (div_busy),
    .o_done    (div_done),
    .o_result  (div_result)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dstep_r <= '0;
    end else if (arr_div) begin
      dstep_r <= arr_r.step;
    end
  end

  // A group leaves the divider whole, because a halt aborts it
  always_comb begin
    r_div        = '0;
    r_div.valid  = 1'b1;
    r_div.wr     = 1'b1;
    r_div.done   = dstep_r.last;
    r_div.entry  = dstep_r.entry;
    r_div.addr   = dstep_r.addr;
    r_div.data   = div_result;
    r_div.bit_en = EG_W'(expand(dstep_r.active, dstep_r.sew_lg));
  end

  // Divider results wait for the multiplier pipeline to drain, to keep the
  // writes of the unit in program order.
  assign mul_pipe_empty = !(arr_r.valid && !arr_r.div) && !pbusy_r && !sbeat_r.valid &&
                          !pbeat_r.valid &&
                          !cbeat_r.valid && !abeat_r.valid;
  assign div_push = div_done && mul_pipe_empty && !pipe_flush[dstep_r.entry];
  assign div_final = div_push && dstep_r.last && cur_valid_r && (cur_r.entry == dstep_r.entry);

  // ===========================================================================
  // Write-back queue
  // ===========================================================================

  // Completion takes the entry, end and done flag of the head
  /* verilator lint_off UNUSEDSIGNAL */
  unit_out_t                 head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      retire;
  logic      [  OUT_CNT_W:0] queued;
  logic      [WIN_DEPTH-1:0] queue_holds;
  logic      [  OUT_CNT_W:0] in_flight;

  chv_mul_queue u_queue (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_flush_mask  (i_flush_mask),
    .i_abandon_mask(abandon_mask),
    .i_div         (div_push ? r_div : unit_out_t'('0)),
    .i_lo          (r_lo),
    .i_hi          (r_hi),
    .i_wr_limit    (i_wr_limit),
    .i_may_write   (i_may_write),
    .o_wr_req      (o_wr_req),
    .i_wr_gnt      (i_wr_gnt),
    .o_head        (head),
    .o_retire      (retire),
    .o_used        (queued),
    .o_holds       (queue_holds)
  );

  function automatic logic [OUT_CNT_W:0] cost(logic present, logic wide);
    return present ? (wide ? (OUT_CNT_W + 1)'(2) : (OUT_CNT_W + 1)'(1)) : '0;
  endfunction

  // Widening steps hold two places
  always_comb begin
    in_flight = cost(arr_r.valid && arr_r.start, arr_r.step.wide) + cost(pbusy_r, pstep_r.wide) +
        cost(sbeat_r.valid && sbeat_r.last, sbeat_r.step.wide) +
        cost(pbeat_r.valid && pbeat_r.last, pbeat_r.step.wide) +
        cost(cbeat_r.valid && cbeat_r.last, cbeat_r.step.wide) +
        cost(abeat_r.valid && abeat_r.last, abeat_r.step.wide) + cost(div_busy, 1'b0);
    occupancy = queued + in_flight;
  end

  // ===========================================================================
  // Completion and halt
  // ===========================================================================

  logic                 done_r;
  logic [WIN_IDX_W-1:0] done_entry_r;
  logic                 halt_present;
  logic                 halt_wrote;
  logic [ VSTART_W-1:0] halt_resume;

  assign unit_empty = mul_pipe_empty && !div_busy && !(arr_r.valid && arr_r.div) &&
                      (queued == '0) && !done_r && !req_valid_r;

  assign halt_release = halting;

  // Work of the halted entry still in the unit
  always_comb begin
    logic [WIN_IDX_W-1:0] entry;
    entry = i_halt_entry;
    halt_present = (cur_valid_r && (cur_r.entry == entry)) ||
                   (req_valid_r && (req_arr_r.step.entry == entry)) ||
                   (arr_r.valid && (arr_r.step.entry == entry)) ||
                   (pbusy_r && (pstep_r.entry == entry)) ||
                   (sbeat_r.valid && (sbeat_r.step.entry == entry)) ||
                   (pbeat_r.valid && (pbeat_r.step.entry == entry)) ||
                   (cbeat_r.valid && (cbeat_r.step.entry == entry)) ||
                   (abeat_r.valid && (abeat_r.step.entry == entry)) ||
                   (div_busy && (dstep_r.entry == entry)) || queue_holds[entry];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r       <= 1'b0;
      done_entry_r <= '0;
    end else begin
      done_r       <= (retire && head.done && !i_flush_mask[head.entry]) || none_go;
      done_entry_r <= none_go ? cur_r.entry : head.entry;
    end
  end

  chv_unit_halt u_halt (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_halt       (i_halt),
    .i_halt_entry (i_halt_entry),
    .i_flush_mask (i_flush_mask),
    .i_present    (halt_present),
    .i_done       (done_r),
    .i_done_entry (done_entry_r),
    .i_done_result('0),
    .i_wrote      (halt_wrote),
    .i_resume     (halt_resume),
    .i_wr_valid   (o_wr_req.valid),
    .i_wr_entry   (o_wr_req.entry),
    .o_evt        (o_evt)
  );

  chv_unit_events #(
    .CHECK_VSTART(1'b0),
    .FLUSH_EXEMPT(1'b0),
    .READS_SLOT2 (1'b1)
  ) u_events (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_disp_restart(1'b0),
    .i_halt        (i_halt),
    .i_halt_entry  (i_halt_entry),
    .o_halt_wrote  (halt_wrote),
    .o_halt_resume (halt_resume),
    .i_evt         (o_evt),
    .i_disp_valid  (i_disp_valid),
    .i_disp_ready  (o_disp_ready),
    .i_disp_entry  (i_disp_entry),
    .i_disp_uop    (i_disp_uop),
    .i_rd_limit    (i_rd_limit),
    .i_wr_limit    (i_wr_limit),
    .i_may_write   (i_may_write),
    .i_flush_mask  (i_flush_mask),
    .i_drop_mask   (i_flush_mask),
    .i_rd_req      (o_rd_req),
    .i_rd_gnt      (i_rd_gnt),
    .i_wr_req      (o_wr_req),
    .i_wr_gnt      (i_wr_gnt)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Assertions only, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  // No bundle reads one bank three times
  chv_mul_rd_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req.valid && (o_rd_req.slot_valid == 3'b111) |->
      !((o_rd_req.addr[0][1:0] == o_rd_req.addr[1][1:0]) &&
        (o_rd_req.addr[1][1:0] == o_rd_req.addr[2][1:0])));
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
