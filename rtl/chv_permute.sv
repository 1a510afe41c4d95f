// =============================================================================
// chv_permute.sv : permutation, move and mask-scan unit
// =============================================================================

module chv_permute
  import chv_pkg::*;
  import chv_unit_pkg::*;
  import chv_permute_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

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

  perm_instr_t              disp_instr;
  perm_phase_e              disp_first_phase;
  logic        [STEP_W-1:0] disp_first;

  chv_permute_decode u_decode (
    .i_entry      (i_disp_entry),
    .i_uop        (i_disp_uop),
    .o_instr      (disp_instr),
    .o_first      (disp_first),
    .o_first_phase(disp_first_phase)
  );

  // ===========================================================================
  // Read sequencer
  // ===========================================================================

  // The restart flag is taken from the dispatch record
  /* verilator lint_off UNUSEDSIGNAL */
  perm_instr_t              cur_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     cur_valid_r;
  logic                     first_r;
  logic        [STEP_W-1:0] step_r;
  perm_phase_e              phase_r;
  logic        [       1:0] lane_r;
  logic        [      63:0] index_r;

  logic       [          2:0] sh;
  logic       [   ELEM_W-1:0] elem_base;
  logic       [          1:0] lane_count;
  logic                       rd0;
  logic                       rd1;
  logic       [EG_ADDR_W-1:0] addr0;
  logic       [EG_ADDR_W-1:0] addr1;
  logic                       use_v0;
  logic       [          1:0] v0_word;
  logic                       limits_ok;
  logic                       final_step;
  logic                       pass;
  logic                       credit_ok;
  logic                       exec_block;
  logic                       block_next;
  logic                       halting;
  logic                       halt_release;
  logic       [WIN_DEPTH-1:0] abandon_mask;
  logic                       load;
  logic                       final_load;
  logic                       issue;
  logic       [  OUT_CNT_W:0] occupancy;
  logic       [  OUT_CNT_W:0] reserved;
  perm_step_t                 step;
  logic       [  OUT_CNT_W:0] queued;
  logic                       p1_valid;
  logic                       drain_busy;
  logic       [WIN_DEPTH-1:0] drop_mask;
  logic       [         63:0] index_view;

  // Request register
  logic                       req_valid_r;
  logic                       req_read_r;
  perm_step_t                 req_step_r;
  logic       [EG_ADDR_W-1:0] req_addr0_r;
  logic       [EG_ADDR_W-1:0] req_addr1_r;
  logic                       req_pass_r;
  logic                       req_stop;
  logic                       req_free;

  assign sh         = elems_log2(cur_r.sew_lg);
  assign elem_base  = ELEM_W'(step_r) << sh;
  assign lane_count = 2'((3'd1 << sh) - 3'd1);
  assign use_v0     = !cur_r.vm;
  assign v0_word    = (cur_r.kind == PK_SCAN) ? step_r[1:0] : elem_base[6:5];

  // Step contents
  always_comb begin
    logic signed [OFFSET_W-1:0] hi_eg;
    logic signed [OFFSET_W-1:0] lo_eg;
    logic                       hi_ok;
    logic                       lo_ok;
    logic        [   LANES-1:0] body;
    logic        [   LANES-1:0] mask;
    logic        [    EG_W-1:0] index;
    logic        [  ELEM_W-1:0] elem;
    logic        [  ELEM_W-1:0] bit_elem;
    logic        [OFFSET_W-1:0] elem_wide;
    logic                       in_range;

    bit_elem   = '0;
    elem_wide  = '0;
    in_range   = 1'b0;
    rd0        = 1'b0;
    rd1        = 1'b0;
    addr0      = cur_r.vs1_lo + EG_ADDR_W'(step_r);
    addr1      = cur_r.vs2_lo + EG_ADDR_W'(step_r);
    final_step = step_r == cur_r.last;
    pass       = 1'b1;

    step           = '0;
    step.entry     = cur_r.entry;
    step.op        = cur_r.op;
    step.kind      = cur_r.kind;
    step.sew_lg    = cur_r.sew_lg;
    step.first     = first_r;
    step.fp_box    = cur_r.fp_box;
    step.addr      = cur_r.dst_lo + EG_ADDR_W'(step_r);
    step.shift     = cur_r.shift;
    step.elem_base = elem_base;
    step.dst_last  = cur_r.last;
    step.sword     = (cur_r.kind == PK_NONE) ? cur_r.none_result : cur_r.sword;
    step.wr        = 1'b1;

    // Element lanes of the step
    for (int unsigned j = 0; j < LANES; j++) begin
      elem = elem_base + ELEM_W'(j);
      body[j] = (j <= 32'(lane_count)) &&
                ((elem >= ELEM_W'(cur_r.vstart)) || (cur_r.op == PERM_MV_S_X)) &&
                (elem < cur_r.vl);
      mask[j] = cur_r.vm || i_v0[elem[ELEM_IDX_W-1:0]];
    end

    // Source groups of a slide step
    lo_eg = $signed(OFFSET_W'(step_r)) + cur_r.base;
    hi_eg = lo_eg + $signed({{(OFFSET_W - 1) {1'b0}}, !cur_r.rem_zero});
    hi_ok = !cur_r.no_read && (hi_eg >= 0) && (hi_eg <= $signed(OFFSET_W'(cur_r.src_last)));
    lo_ok = !cur_r.no_read && (lo_eg >= 0) && (lo_eg <= $signed(OFFSET_W'(cur_r.src_last)));

    // Gather index of the current lane
    if (!cur_r.ei16) begin
      index = lane_value(index_view[31:0], lane_r, cur_r.sew_lg);
    end else if (cur_r.sew_lg == 2'd2) begin
      index = EG_W'(index_view[{1'b0, step_r[0], 4'd0}+:16]);
    end else begin
      index = EG_W'(index_view[{lane_r, 4'd0}+:16]);
    end

    case (cur_r.kind)
      PK_NONE: begin
        step.wr    = 1'b0;
        final_step = 1'b1;
      end

      PK_SCALAR: begin
        rd1        = 1'b1;
        addr1      = cur_r.vs2_lo;
        step.wr    = 1'b0;
        final_step = 1'b1;
      end

      PK_MOVE: begin
        rd0        = cur_r.src_vec;
        rd1        = cur_r.read_vs2;
        step.lanes = body;
        step.pick  = cur_r.merge ? mask : {LANES{!cur_r.read_vs2}};
      end

      PK_ID: step.lanes = body & mask;

      PK_IOTA: begin
        rd1        = 1'b1;
        addr1      = cur_r.vs2_lo + EG_ADDR_W'(elem_base[6:5]);
        step.lanes = body & mask;
      end

      PK_SCAN: begin
        rd1            = 1'b1;
        step.elem_base = {1'b0, step_r[1:0], 5'd0};
        for (int unsigned b = 0; b < EG_W; b++) begin
          bit_elem       = {1'b0, step_r[1:0], 5'(b)};
          step.bit_en[b] = (bit_elem < cur_r.vl) && (cur_r.vm || i_v0[bit_elem[ELEM_IDX_W-1:0]]);
        end
        step.wr = cur_r.op inside {PERM_MSBF, PERM_MSIF, PERM_MSOF};
      end

      PK_SLIDE: begin
        if (phase_r == PH_PRIME) begin
          rd1        = lo_ok;
          addr1      = cur_r.vs2_lo + lo_eg[EG_ADDR_W-1:0];
          step.wr    = 1'b0;
          final_step = 1'b0;
        end else begin
          rd1   = hi_ok;
          addr1 = cur_r.vs2_lo + hi_eg[EG_ADDR_W-1:0];
          for (int unsigned j = 0; j < LANES; j++) begin
            elem_wide     = OFFSET_W'(elem_base) + OFFSET_W'(j);
            step.lanes[j] = body[j] && mask[j];
            if (cur_r.op == PERM_SLIDEUP) begin
              step.lanes[j] = step.lanes[j] && (elem_wide >= cur_r.offset);
            end else if (cur_r.op == PERM_SLIDEDOWN) begin
              step.zero[j] = (elem_wide + cur_r.offset) >= OFFSET_W'(cur_r.vlmax);
            end else if (cur_r.op == PERM_SLIDE1UP) begin
              step.scalar_lane[j] = elem_wide == '0;
            end else begin
              step.scalar_lane[j] = elem_wide == OFFSET_W'(cur_r.vl - VL_W'(1'b1));
            end
          end
        end
      end

      PK_GATHER_X: begin
        if (phase_r == PH_PRIME) begin
          rd1        = 1'b1;
          addr1      = cur_r.gather_eg;
          step.wr    = 1'b0;
          final_step = 1'b0;
        end else begin
          step.lanes = body & mask;
          step.zero  = cur_r.gather_ok ? '0 : '1;
        end
      end

      PK_GATHER_V: begin
        in_range = index < EG_W'(cur_r.vlmax);
        if (phase_r inside {PH_INDEX0, PH_INDEX1}) begin
          rd0             = 1'b1;
          step.index      = 1'b1;
          step.index_half = phase_r == PH_INDEX1;
          step.wr         = 1'b0;
          final_step      = 1'b0;
          if (cur_r.ei16 && (cur_r.sew_lg == 2'd0)) begin
            addr0 = cur_r.vs1_lo + EG_ADDR_W'({step_r, phase_r == PH_INDEX1});
          end else if (cur_r.ei16 && (cur_r.sew_lg == 2'd2)) begin
            addr0 = cur_r.vs1_lo + EG_ADDR_W'(step_r >> 1);
          end
        end else if (phase_r == PH_WAIT) begin
          pass       = 1'b0;
          final_step = 1'b0;
        end else begin
          step.lanes[lane_r] = body[lane_r] && mask[lane_r];
          step.zero[lane_r]  = !in_range;
          step.lane          = lane_r;
          step.shift         = {1'b0, index[1:0] & lane_count} << cur_r.sew_lg;
          step.wr            = lane_r == lane_count;
          rd1                = body[lane_r] && mask[lane_r] && in_range;
          addr1              = cur_r.vs2_lo + (index[ELEM_IDX_W-1:0] >> sh);
          final_step         = final_step && (lane_r == lane_count);
        end
      end

      PK_COMPRESS: begin
        rd0        = 1'b1;
        rd1        = 1'b1;
        addr0      = cur_r.vs1_lo + EG_ADDR_W'(elem_base[6:5]);
        step.addr  = cur_r.dst_lo;
        step.lanes = body;
        step.wr    = 1'b0;
      end

      // Unused encodings, because the kind register is only loaded with named kinds
      // verilator coverage_off
      default: ;
      // verilator coverage_on
    endcase

    if (cur_r.kind != PK_SCAN) begin
      step.bit_en = lane_bits(step.lanes, cur_r.sew_lg);
    end
    step.rd0  = rd0;
    step.rd1  = rd1;
    step.last = final_step;
  end

  // Hazard limits
  always_comb begin
    limits_ok = 1'b1;
    if (rd0 && ({1'b0, addr0} >= i_rd_limit[cur_r.entry][OPND_VS1])) begin
      limits_ok = 1'b0;
    end
    if (rd1 && ({1'b0, addr1} >= i_rd_limit[cur_r.entry][OPND_VS2])) begin
      limits_ok = 1'b0;
    end
    if (use_v0 && pass && (EG_LIMIT_W'(v0_word) >= i_rd_limit[cur_r.entry][OPND_VM])) begin
      limits_ok = 1'b0;
    end
  end

  // A halt stops the walk at once. Steps of the halted entry in the request
  // register and the pipeline are dropped, and only a write already
  // requested goes ahead.
  assign halting      = cur_valid_r && i_halt && (i_halt_entry == cur_r.entry);
  assign halt_release = halting;
  assign req_stop     = req_valid_r && abandon_mask[req_step_r.entry];

  always_comb begin
    occupancy = (OUT_CNT_W + 1)'(p1_valid) + queued;
  end

  // The step in the request register holds a queue entry, so a granted
  // request always finds room.
  assign reserved  = occupancy + (OUT_CNT_W + 1)'(req_valid_r) + (OUT_CNT_W + 1)'(drain_busy);
  assign credit_ok = reserved < (OUT_CNT_W + 1)'(OUT_DEPTH);

  assign issue    = req_valid_r && (!req_read_r || i_rd_gnt) && !req_stop;
  assign req_free = !req_valid_r || issue;

  // A compress that ends with a drain blocks the result stage, so no step is
  // loaded that could be granted while it is blocked.
  assign load = cur_valid_r && req_free && credit_ok && !block_next && !halting && limits_ok &&
                !(issue && req_pass_r && (req_step_r.kind == PK_COMPRESS) && req_step_r.last);
  assign final_load = load && final_step;

  always_comb begin
    o_rd_req               = '0;
    o_rd_req.valid         = req_read_r;
    o_rd_req.entry         = req_step_r.entry;
    o_rd_req.slot_valid[0] = req_step_r.rd0;
    o_rd_req.slot_valid[1] = req_step_r.rd1;
    o_rd_req.addr[0]       = req_addr0_r;
    o_rd_req.addr[1]       = req_addr1_r;
  end

  // Request register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      req_read_r  <= 1'b0;
      req_step_r  <= '0;
      req_addr0_r <= '0;
      req_addr1_r <= '0;
      req_pass_r  <= 1'b0;
    end else begin
      if (issue || req_stop || (req_valid_r && i_flush_mask[req_step_r.entry])) begin
        req_valid_r <= 1'b0;
        req_read_r  <= 1'b0;
      end
      if (load && !i_flush_mask[cur_r.entry]) begin
        req_valid_r <= 1'b1;
        req_read_r  <= rd0 || rd1;
        req_step_r  <= step;
        req_addr0_r <= addr0;
        req_addr1_r <= addr1;
        req_pass_r  <= pass;
      end
    end
  end

  // Instruction and step registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
      cur_r       <= '0;
      first_r     <= 1'b0;
      step_r      <= '0;
      phase_r     <= PH_MAIN;
      lane_r      <= '0;
    end else begin
      if (load && pass) begin
        first_r <= 1'b0;
      end

      if (load && !final_load) begin
        if (phase_r == PH_PRIME) begin
          phase_r <= PH_MAIN;
        end else if (phase_r == PH_INDEX0) begin
          phase_r <= (cur_r.ei16 && (cur_r.sew_lg == 2'd0)) ? PH_INDEX1 : PH_WAIT;
        end else if (phase_r == PH_INDEX1) begin
          phase_r <= PH_WAIT;
        end else if (phase_r == PH_WAIT) begin
          phase_r <= PH_ELEM;
          lane_r  <= '0;
        end else if (phase_r == PH_ELEM) begin
          lane_r <= lane_r + 2'd1;
          if (lane_r == lane_count) begin
            phase_r <= PH_INDEX0;
            step_r  <= step_r + STEP_W'(1'b1);
          end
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
        first_r     <= 1'b1;
        step_r      <= disp_first;
        phase_r     <= disp_first_phase;
        lane_r      <= '0;
      end
    end
  end

  // ===========================================================================
  // Result stage
  // ===========================================================================

  unit_out_t                 result;
  logic                      drain_room;
  logic                      index_valid;
  logic                      index_half;
  logic      [     EG_W-1:0] index_data;
  logic      [WIN_IDX_W-1:0] p1_entry;
  logic      [WIN_IDX_W-1:0] drain_entry;

  chv_permute_exec u_exec (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_issue      (issue && req_pass_r),
    .i_step       (req_step_r),
    .i_drop_mask  (drop_mask),
    .i_rd_data    (i_rd_data[1:0]),
    .i_drain_room (drain_room),
    .o_block      (exec_block),
    .o_block_next (block_next),
    .o_p1_valid   (p1_valid),
    .o_p1_entry   (p1_entry),
    .o_drain_busy (drain_busy),
    .o_drain_entry(drain_entry),
    .o_index_valid(index_valid),
    .o_index_half (index_half),
    .o_index_data (index_data),
    .o_result     (result)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r <= '0;
    end else if (index_valid) begin
      if (index_half) index_r[63:32] <= index_data;
      else index_r[31:0] <= index_data;
    end
  end

  // The first element step of a gather is formed in the cycle the index
  // data arrives, so the index is taken from the read data then.
  always_comb begin
    index_view = index_r;
    if (index_valid) begin
      if (index_half) index_view[63:32] = index_data;
      else index_view[31:0] = index_data;
    end
  end

  // ===========================================================================
  // Write-back queue
  // ===========================================================================

  logic                 pop;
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

  assign drain_room = queued < (OUT_CNT_W + 1)'(OUT_DEPTH);

  // ===========================================================================
  // Completion and halt
  // ===========================================================================

  logic                 done_r;
  logic [WIN_IDX_W-1:0] done_entry_r;
  logic [     XLEN-1:0] done_result_r;
  logic                 halt_present;
  logic                 halt_wrote;
  logic [ VSTART_W-1:0] halt_resume;

  always_comb begin
    abandon_mask = '0;
    if (i_halt) begin
      abandon_mask[i_halt_entry] = 1'b1;
    end
  end

  assign drop_mask = i_flush_mask | abandon_mask;

  // Work of the halted entry still in the unit
  always_comb begin
    halt_present = (cur_valid_r && (cur_r.entry == i_halt_entry)) ||
                   (req_valid_r && (req_step_r.entry == i_halt_entry)) ||
                   (p1_valid && (p1_entry == i_halt_entry)) ||
                   (drain_busy && (drain_entry == i_halt_entry)) || queue_holds[i_halt_entry];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r        <= 1'b0;
      done_entry_r  <= '0;
      done_result_r <= '0;
    end else begin
      done_r        <= pop && head_done && !i_flush_mask[o_wr_req.entry];
      done_entry_r  <= o_wr_req.entry;
      done_result_r <= o_wr_req.data;
    end
  end

  assign o_disp_ready = !cur_valid_r || final_load || halt_release;

  chv_unit_halt u_halt (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_halt       (i_halt),
    .i_halt_entry (i_halt_entry),
    .i_flush_mask (i_flush_mask),
    .i_present    (halt_present),
    .i_done       (done_r),
    .i_done_entry (done_entry_r),
    .i_done_result(done_result_r),
    .i_wrote      (halt_wrote),
    .i_resume     (halt_resume),
    .i_wr_valid   (o_wr_req.valid),
    .i_wr_entry   (o_wr_req.entry),
    .o_evt        (o_evt)
  );

  chv_unit_events #(
    .CHECK_VSTART(1'b0),
    .FLUSH_EXEMPT(1'b1),
    .READS_SLOT2 (1'b0)
  ) u_events (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_disp_restart(disp_instr.restart),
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
    .i_drop_mask   (drop_mask),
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
  chv_permute_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    occupancy <= (OUT_CNT_W + 1)'(OUT_DEPTH));

  chv_permute_halt_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_halt |=> !(o_rd_req.valid && (o_rd_req.entry == $past(i_halt_entry))));

  chv_permute_req_unblocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_valid_r |-> !exec_block);

  chv_permute_halt_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_evt.halted |-> !(o_wr_req.valid && (o_wr_req.entry == o_evt.halted_entry)));
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
