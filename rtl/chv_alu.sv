// =============================================================================
// chv_alu.sv : integer and fixed-point unit
// =============================================================================

module chv_alu
  import chv_pkg::*;
  import chv_unit_pkg::*;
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
  input logic                                                 i_halt,
  input logic [WIN_IDX_W-1:0]                                 i_halt_entry,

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

    op       = alu_op_e'(i_disp_uop.op);
    sew_lg   = i_disp_uop.vtype.vsew[1:0];
    ow       = (i_disp_uop.wide_dst | i_disp_uop.wide_src2) ? sew_lg + 2'd1 : sew_lg;
    none     = i_disp_uop.vl <= VL_W'(i_disp_uop.vstart);
    vl_minus = i_disp_uop.vl - VL_W'(1'b1);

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

  alu_instr_t              cur_r;
  logic                    cur_valid_r;
  logic       [STEP_W-1:0] step_r;
  logic       [       1:0] phase_r;

  logic                 p1_valid;
  logic [WIN_IDX_W-1:0] p1_entry;
  logic                 p2_valid;
  logic [WIN_IDX_W-1:0] p2_entry;
  logic [  OUT_CNT_W:0] queued;

  logic      [ ELEM_IDX_W:0] elem_base;
  logic                      read_step;
  logic                      rd_vs1;
  logic      [EG_ADDR_W-1:0] vs1_addr;
  logic      [EG_ADDR_W-1:0] vs2_addr;
  logic      [EG_ADDR_W-1:0] dst_addr;
  logic                      use_v0;
  logic                      limits_ok;
  logic      [  OUT_CNT_W:0] occupancy;
  logic                      credit_ok;
  logic                      split_next;
  logic                      halting;
  logic                      halt_release;
  logic      [WIN_DEPTH-1:0] abandon_mask;
  logic                      load;
  logic                      issue;
  logic                      last_step;
  logic                      final_step;
  logic                      final_load;
  alu_step_t                 step;

  // Request register
  logic                      req_valid_r;
  logic                      req_read_r;
  alu_step_t                 req_step_r;
  logic                      req_vs1_r;
  logic      [EG_ADDR_W-1:0] req_vs1_addr_r;
  logic      [EG_ADDR_W-1:0] req_vs2_addr_r;
  logic                      req_stop;
  logic                      req_free;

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

  // Issue slots: a step holds one from the request register until it
  // leaves the write-back queue
  always_comb begin
    occupancy = (OUT_CNT_W + 1)'(p1_valid) + (OUT_CNT_W + 1)'(p2_valid) + queued;
  end

  assign credit_ok = (occupancy + (OUT_CNT_W + 1)'(req_valid_r)) < (OUT_CNT_W + 1)'(OUT_DEPTH);
  assign last_step = step_r == cur_r.last;

  always_comb begin
    if (cur_r.kind == KIND_NONE) begin
      final_step = 1'b1;
    end else if (cur_r.kind == KIND_RED) begin
      final_step = phase_r == 2'd3;
    end else begin
      final_step = last_step;
    end
  end

  // A halt drops the steps of its entry that have not issued. A narrowing or
  // mask destination EG that holds only part of its steps is never written,
  // and the halted run resumes at its first element.
  assign halting      = cur_valid_r && i_halt && (i_halt_entry == cur_r.entry);
  assign halt_release = halting;
  assign req_stop     = req_valid_r && abandon_mask[req_step_r.entry];

  assign issue    = req_valid_r && (!req_read_r || i_rd_gnt) && !req_stop;
  assign req_free = !req_valid_r || issue;

  // A step split at half width holds stage 1 for a second beat, so the next
  // step is loaded a cycle later and is never granted during that beat.
  assign split_next = issue && req_step_r.two_beats && i_half;

  assign load = cur_valid_r && req_free && credit_ok && !split_next && !halting &&
                (!read_step || limits_ok) && !i_flush_mask[cur_r.entry];
  assign final_load = load && final_step;

  assign o_disp_ready = !cur_valid_r || final_load || halt_release;

  // Read bundle
  always_comb begin
    o_rd_req               = '0;
    o_rd_req.valid         = req_read_r;
    o_rd_req.entry         = req_step_r.entry;
    o_rd_req.slot_valid[0] = req_vs1_r;
    o_rd_req.slot_valid[1] = req_read_r;
    o_rd_req.addr[0]       = req_vs1_addr_r;
    o_rd_req.addr[1]       = req_vs2_addr_r;
  end

  // Step control
  always_comb begin
    logic [   LANES-1:0] mask_bit;
    logic [ELEM_IDX_W:0] elem;

    mask_bit      = '0;
    elem          = '0;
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

    // A step that reads takes two beats at half width, and so does the last
    // fold of a reduction into a 32-bit lane
    step.two_beats = read_step || (cur_r.kind == KIND_RED && phase_r == 2'd3 && cur_r.ow == 2'd2);

    // Active elements and carries
    if (cur_r.kind == KIND_MLOGIC) begin
      for (int unsigned j = 0; j < EG_W; j++) begin
        step.active[j] = ((elem_base + (ELEM_IDX_W + 1)'(j)) >= (ELEM_IDX_W + 1)'(cur_r.vstart)) &&
                         ((elem_base + (ELEM_IDX_W + 1)'(j)) < cur_r.vl);
      end
    end else begin
      for (int unsigned j = 0; j < LANES; j++) begin
        elem = elem_base + (ELEM_IDX_W + 1)'(j);
        mask_bit[j] = i_v0[elem[ELEM_IDX_W-1:0]];
        step.active[j] = (j < (LANES >> cur_r.ow)) &&
                         (elem >= (ELEM_IDX_W + 1)'(cur_r.vstart)) &&
                         (elem < cur_r.vl) &&
                         (cur_r.vm || mask_bit[j]);
        if (cur_r.op == ALU_ADC) begin
          step.cin[j] = mask_bit[j];
        end else if (cur_r.op == ALU_SBC) begin
          step.cin[j] = !mask_bit[j];
        end else if (cur_r.op == ALU_MADC) begin
          step.cin[j] = cur_r.carry_in && mask_bit[j];
        end else if (cur_r.op == ALU_MSBC) begin
          step.cin[j] = !(cur_r.carry_in && mask_bit[j]);
        end else begin
          step.cin[j] = alu_ctl(cur_r.op).inv_y;
        end
      end
    end

    // Destination groups
    if (cur_r.kind == KIND_NARROW) begin
      step.grp_first = !step_r[0] || (step_r == cur_r.first);
      step.grp_last  = step_r[0] || last_step;
    end else if (cur_r.kind == KIND_MASK) begin
      step.grp_first = ((step_r & group_mask_wide(cur_r.dst_shift)) == '0) ||
          (step_r == cur_r.first);
      step.grp_last = ((step_r & group_mask_wide(cur_r.dst_shift)) ==
                       group_mask_wide(cur_r.dst_shift)) || last_step;
    end else if (cur_r.kind == KIND_RED) begin
      step.grp_first = (phase_r == 2'd0) && (step_r == cur_r.first);
      step.grp_last  = phase_r == 2'd3;
    end else begin
      step.grp_first = 1'b1;
      step.grp_last  = 1'b1;
    end
    step.red_phase = phase_r;
    step.done      = final_step;
  end

  function automatic logic [STEP_W-1:0] group_mask_wide(logic [2:0] shift);
    return STEP_W'((8'd1 << shift) - 8'd1);
  endfunction

  // Request register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r    <= 1'b0;
      req_read_r     <= 1'b0;
      req_step_r     <= '0;
      req_vs1_r      <= 1'b0;
      req_vs1_addr_r <= '0;
      req_vs2_addr_r <= '0;
    end else begin
      if (issue || req_stop || (req_valid_r && i_flush_mask[req_step_r.entry])) begin
        req_valid_r <= 1'b0;
        req_read_r  <= 1'b0;
        req_vs1_r   <= 1'b0;
      end
      if (load) begin
        req_valid_r    <= 1'b1;
        req_read_r     <= read_step;
        req_step_r     <= step;
        req_vs1_r      <= rd_vs1;
        req_vs1_addr_r <= vs1_addr;
        req_vs2_addr_r <= vs2_addr;
      end
    end
  end

  // Instruction and step registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
      cur_r       <= '0;
      step_r      <= '0;
      phase_r     <= '0;
    end else begin
      if (load && !final_load) begin
        if (cur_r.kind == KIND_RED && (last_step || phase_r != 2'd0)) begin
          phase_r <= phase_r + 2'd1;
        end else begin
          step_r <= step_r + STEP_W'(1'b1);
        end
      end

      if (cur_valid_r && (final_load || halt_release || i_flush_mask[cur_r.entry])) begin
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
  // Operand and result stages
  // ===========================================================================

  unit_out_t result;

  chv_alu_exec u_exec (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_half      (i_half),
    .i_issue     (issue),
    .i_step      (req_step_r),
    .i_flush_mask(i_flush_mask | abandon_mask),
    .i_rd_data   (i_rd_data[1:0]),
    .o_p1_valid  (p1_valid),
    .o_p1_entry  (p1_entry),
    .o_p2_valid  (p2_valid),
    .o_p2_entry  (p2_entry),
    .o_result    (result)
  );

  // ===========================================================================
  // Write-back queue
  // ===========================================================================

  logic                 pop;
  logic                 done_r;
  logic [WIN_IDX_W-1:0] done_entry_r;
  logic                 head_done;
  logic [WIN_DEPTH-1:0] queue_holds;

  chv_write_queue #(
    .DEPTH  (OUT_DEPTH),
    .COUNT_W(OUT_CNT_W + 1)
  ) u_queue (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_drop_mask   (i_flush_mask),
    .i_abandon_mask(abandon_mask),
    .i_push        (result),
    .i_wr_limit    (i_wr_limit),
    .i_may_write   (i_may_write),
    .o_wr_req      (o_wr_req),
    .i_wr_gnt      (i_wr_gnt),
    .o_pop         (pop),
    .o_head_done   (head_done),
    .o_count       (queued),
    .o_holds       (queue_holds)
  );

  // Completion
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r       <= 1'b0;
      done_entry_r <= '0;
    end else begin
      done_r       <= pop && head_done && !i_flush_mask[o_wr_req.entry];
      done_entry_r <= o_wr_req.entry;
    end
  end

  // ===========================================================================
  // Halt and events
  // ===========================================================================

  logic                halt_present;
  logic                halt_wrote;
  logic [VSTART_W-1:0] halt_resume;

  always_comb begin
    abandon_mask = '0;
    if (i_halt) begin
      abandon_mask[i_halt_entry] = 1'b1;
    end
  end

  // Work of the halted entry still in the unit
  always_comb begin
    halt_present = (cur_valid_r && (cur_r.entry == i_halt_entry)) ||
                   (req_valid_r && (req_step_r.entry == i_halt_entry)) ||
                   (p1_valid && (p1_entry == i_halt_entry)) ||
                   (p2_valid && (p2_entry == i_halt_entry)) || queue_holds[i_halt_entry];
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
    .CHECK_VSTART(1'b1),
    .FLUSH_EXEMPT(1'b1),
    .READS_SLOT2 (1'b0)
  ) u_events (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_disp_restart(disp_instr.kind == KIND_RED),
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
  chv_alu_halt_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_halt |=> !(o_rd_req.valid && (o_rd_req.entry == $past(i_halt_entry))));

  chv_alu_halt_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_evt.halted |-> !(p1_valid && (p1_entry == o_evt.halted_entry)) &&
                     !(p2_valid && (p2_entry == o_evt.halted_entry)) &&
                     !(o_wr_req.valid && (o_wr_req.entry == o_evt.halted_entry)));

  chv_alu_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    occupancy <= (OUT_CNT_W + 1)'(OUT_DEPTH));
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
