// =============================================================================
// chv_fpu.sv : FP16 unit with two FMA pipes
// =============================================================================

module chv_fpu
  import chv_pkg::*;
  import chv_fpu_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_half,

  // Dispatch
  input  logic                 i_disp_valid,
  input  logic [WIN_IDX_W-1:0] i_disp_entry,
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
  output vrf_wr_req_t                          o_wr_req,
  input  logic                                 i_wr_gnt,
  input  logic        [    VLEN-1:0]           i_v0,

  // Events
  output unit_evt_t o_evt
);

  // ===========================================================================
  // Dispatch decode
  // ===========================================================================

  fpu_instr_t disp_instr;

  assign disp_instr = fpu_decode(i_disp_uop, i_disp_entry);

  // ===========================================================================
  // Read sequencer
  // ===========================================================================

  fpu_instr_t              cur_r;
  logic                    cur_valid_r;
  logic       [STEP_W-1:0] step_r;
  logic                    steps_done_r;
  logic                    preload_done_r;

  logic      d_valid_r;
  // Past the operand stage only a few fields of the step record are used
  /* verilator lint_off UNUSEDSIGNAL */
  fpu_step_t d_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      d_live_r;
  logic      d_finish;

  logic [SLOT_W-1:0] wb_tail;
  logic              wb_empty;

  logic                 pipe1_busy;
  logic                 done;
  logic [WIN_IDX_W-1:0] done_entry;
  logic                 halting;
  logic [WIN_DEPTH-1:0] abandon_mask;
  logic [WIN_DEPTH-1:0] pipe_flush;
  logic                 red_result_valid;
  logic                 red_push;

  logic      [ ELEM_IDX_W:0] elem_base;
  logic                      preload;
  logic                      last_step;
  logic                      rd_vd_next;
  logic      [EG_ADDR_W-1:0] dst_addr;
  logic                      grp_first;
  logic                      grp_last;
  logic                      slot_free;
  logic                      issue;
  logic      [    LANES-1:0] lane_enter;
  logic                      fresh_valid;
  logic                      final_issue;
  logic                      none_push;
  logic      [    LANES-1:0] active;
  logic      [   PEND_W-1:0] active_count;
  fpu_step_t                 step;

  assign halting = i_halt && cur_valid_r && (cur_r.entry == i_halt_entry);

  // A halt drops every step of its entry from the operand stage and the
  // lanes, as a flush does. Only a write that is already requested goes ahead.
  always_comb begin
    abandon_mask = '0;
    if (i_halt) begin
      abandon_mask[i_halt_entry] = 1'b1;
    end
  end

  assign pipe_flush = i_flush_mask | abandon_mask;

  assign elem_base  = (ELEM_IDX_W + 1)'(step_r) << cur_r.elem_lg;
  assign preload    = (cur_r.kind == KIND_MACC) && cur_r.src1_vec && !preload_done_r;
  assign last_step  = step_r == cur_r.last;
  assign rd_vd_next = (cur_r.kind == KIND_MACC) && (preload || !last_step);

  assign dst_addr = (cur_r.kind == KIND_RED) ? cur_r.dst_lo :
                    cur_r.dst_lo + EG_ADDR_W'(step_r >> cur_r.dst_shift);

  // Active lanes of the step
  always_comb begin
    active       = '0;
    active_count = '0;
    for (int unsigned j = 0; j < LANES; j++) begin
      logic [ELEM_IDX_W:0] elem;
      elem = elem_base + (ELEM_IDX_W + 1)'(j);
      active[j] = ((j == 0) || cur_r.elem_lg) &&
                  (elem >= (ELEM_IDX_W + 1)'(cur_r.vstart)) &&
                  (elem < (ELEM_IDX_W + 1)'(cur_r.vl)) &&
                  (cur_r.vm || i_v0[elem[ELEM_IDX_W-1:0]]);
      active_count = active_count + PEND_W'(active[j]);
    end
  end

  // Destination groups
  always_comb begin
    case (cur_r.kind)
      KIND_NARROW: begin
        grp_first = !step_r[0] || (step_r == cur_r.first);
        grp_last  = step_r[0] || last_step;
      end
      KIND_MASK: begin
        grp_first = (step_r[3:0] == 4'd0) || (step_r == cur_r.first);
        grp_last  = (step_r[3:0] == 4'd15) || last_step;
      end
      default: begin
        grp_first = 1'b1;
        grp_last  = 1'b1;
      end
    endcase
  end

  // ===========================================================================
  // Read request
  // ===========================================================================

  vrf_rd_req_t              req_r;
  vrf_rd_req_t              req_nxt;
  vrf_rd_req_t              cand_req;
  vrf_rd_req_t              disp_req;
  logic        [STEP_W-1:0] cand_step;
  logic                     cand_preload;
  logic                     cand_done;
  logic                     cand_opens;
  logic                     cand_ok;
  logic                     disp_take;
  logic                     disp_preload;
  logic                     disp_ok;
  logic                     step_single;
  logic                     stage_free;
  logic                     slot_room;
  logic                     width_ok;
  logic                     req_hold;

  // The request is granted only when the operand stage and a write-back slot
  // are free in that cycle, so both are checked a cycle ahead. A reduction
  // element may wait in the operand stage, so a reduction step is requested
  // only once the one before it has left. The next beat of a two-beat step
  // waits while pipe 1 drains at half width, and the width may change before
  // that beat, so the step is only counted as leaving when pipe 1 is empty.
  assign step_single = (step.kind != KIND_RED) &&
                       !(step.half && (step.src_size != SIZE_32) && (step.dst_size != SIZE_32));

  assign stage_free = issue ? step_single :
                      (!d_valid_r || d_finish ||
                       ((d_r.kind != KIND_RED) && (d_r.preload || !pipe1_busy)));

  // At half width nothing new starts while pipe 1 still drains full-width work.
  // A request loaded just before a switch to half width may still be granted,
  // and that step then takes pipe 0 alone for its two beats.
  assign width_ok = !i_half || (!pipe1_busy && !lane_enter[1]);

  // Step that is current in the next cycle if nothing is dispatched
  assign cand_step    = (req_r.valid && !preload && !last_step) ? step_r + STEP_W'(1'b1) : step_r;
  assign cand_preload = preload && !req_r.valid;
  assign cand_done    = steps_done_r || (req_r.valid && !preload && last_step);

  assign cand_opens = opens_group(cur_r, cand_step);

  assign cand_ok = cur_valid_r && !cand_done && (cur_r.kind != KIND_NONE) && !halting &&
                   !i_flush_mask[cur_r.entry] && stage_free && width_ok &&
                   (cand_preload || (cur_r.kind == KIND_RED) || !cand_opens || slot_room);

  // First step of a newly dispatched instruction
  assign disp_take    = i_disp_valid && o_disp_ready && !i_flush_mask[i_disp_entry];
  assign disp_preload = (disp_instr.kind == KIND_MACC) && disp_instr.src1_vec;

  assign disp_ok      = (disp_instr.kind != KIND_NONE) && stage_free && width_ok &&
                        (disp_preload || (disp_instr.kind == KIND_RED) || slot_room);

  always_comb begin
    cand_req = step_read(cur_r, cand_step, cand_preload, i_rd_limit[cur_r.entry]);
    cand_req.valid = cand_req.valid && cand_ok;
    disp_req = step_read(disp_instr, disp_instr.first, disp_preload, i_rd_limit[i_disp_entry]);
    disp_req.valid = disp_req.valid && disp_ok;
  end

  // A request that is not granted stays unchanged, and a halt or flush of
  // its entry drops it
  assign req_hold = req_r.valid && !issue && !halting && !i_flush_mask[cur_r.entry];

  always_comb begin
    if (disp_take) begin
      req_nxt = disp_req;
    end else if (req_hold) begin
      req_nxt = req_r;
    end else begin
      req_nxt = cand_req;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r <= '0;
    end else begin
      req_r <= req_nxt;
    end
  end

  assign o_rd_req = req_r;

  assign issue = req_r.valid && i_rd_gnt && !halting;

  assign none_push = cur_valid_r && (cur_r.kind == KIND_NONE) && slot_free && !halting;

  assign final_issue = (issue && !preload && last_step && (cur_r.kind != KIND_RED)) || none_push ||
                       red_push;

  assign o_disp_ready = !cur_valid_r || final_issue;

  // Step record for the operand stage
  always_comb begin
    step           = '0;
    step.entry     = cur_r.entry;
    step.op        = cur_r.op;
    step.kind      = cur_r.kind;
    step.path      = cur_r.path;
    step.rm        = cur_r.rm;
    step.src1_vec  = cur_r.src1_vec;
    step.scalar    = cur_r.scalar;
    step.half      = i_half || (cur_r.kind == KIND_RED);
    step.preload   = preload;
    step.vd_first  = macc_scalar(cur_r) && (step_r == cur_r.first);
    step.vd_next   = rd_vd_next;
    step.red_first = (cur_r.kind == KIND_RED) && (step_r == cur_r.first);
    step.red_last  = (cur_r.kind == KIND_RED) && last_step;
    step.active    = preload ? '0 : active;
    step.src_size  = cur_r.src_size;
    step.dst_size  = cur_r.dst_size;
    step.slot      = grp_first ? wb_tail : wb_tail - SLOT_W'(1'b1);
    for (int unsigned j = 0; j < LANES; j++) begin
      logic [2:0] sub;
      step.elem[j]     = ELEM_IDX_W'(elem_base + (ELEM_IDX_W + 1)'(j));
      sub              = {1'b0, (step_r[0] & cur_r.vs2_shift), 1'b0} >> !cur_r.elem_lg;
      sub              = sub | 3'(j);
      step.src_byte[j] = 2'(sub << cur_r.src_size);
      if (cur_r.kind == KIND_MASK) begin
        step.dst_pos[j] = step.elem[j][4:0];
      end else if (cur_r.kind == KIND_NARROW) begin
        sub             = ({1'b0, step_r[0], 1'b0} >> !cur_r.elem_lg) | 3'(j);
        step.dst_pos[j] = 5'(sub << (3'd3 + 3'(cur_r.dst_size)));
      end else begin
        step.dst_pos[j] = 5'(j << (3'd3 + 3'(cur_r.dst_size)));
      end
    end
  end

  // Instruction and step registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r    <= 1'b0;
      cur_r          <= '0;
      step_r         <= '0;
      steps_done_r   <= 1'b0;
      preload_done_r <= 1'b0;
    end else begin
      if (issue) begin
        if (preload) begin
          preload_done_r <= 1'b1;
        end else begin
          if (last_step) begin
            steps_done_r <= 1'b1;
          end else begin
            step_r <= step_r + STEP_W'(1'b1);
          end
        end
      end

      if (cur_valid_r && (final_issue || halting || i_flush_mask[cur_r.entry])) begin
        cur_valid_r <= 1'b0;
      end

      if (i_disp_valid && o_disp_ready && !i_flush_mask[i_disp_entry]) begin
        cur_valid_r    <= 1'b1;
        cur_r          <= disp_instr;
        step_r         <= disp_instr.first;
        steps_done_r   <= 1'b0;
        preload_done_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Operand stage
  // ===========================================================================

  logic                       two_beats;
  logic                       beat_lane;
  logic                       beat_go;
  logic                       beat_wants;
  logic                       pair_enter;
  logic                       red_elem_ready;
  logic     [      1:0]       adv;
  logic     [     15:0]       red_scalar;
  logic     [LANES-1:0][15:0] opnd_a;
  logic     [LANES-1:0][15:0] opnd_b;
  logic     [LANES-1:0][15:0] opnd_c;
  logic     [LANES-1:0][31:0] opnd_src;
  fpu_tag_t [LANES-1:0]       lane_tag;

  chv_fpu_opnd u_opnd (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_flush_mask    (pipe_flush),
    .i_load          (issue && !i_flush_mask[cur_r.entry]),
    .i_step          (step),
    .i_rd_data       (i_rd_data),
    .i_adv           (adv[0]),
    .i_red_elem_ready(red_elem_ready),
    .o_valid         (d_valid_r),
    .o_step          (d_r),
    .o_live          (d_live_r),
    .o_finish        (d_finish),
    .o_two_beats     (two_beats),
    .o_beat_lane     (beat_lane),
    .o_beat_go       (beat_go),
    .o_pair_enter    (pair_enter),
    .o_beat_wants    (beat_wants),
    .o_red_scalar    (red_scalar),
    .o_opnd_a        (opnd_a),
    .o_opnd_b        (opnd_b),
    .o_opnd_c        (opnd_c),
    .o_opnd_src      (opnd_src),
    .o_lane_tag      (lane_tag)
  );

  // ===========================================================================
  // Pipes
  // ===========================================================================

  logic                                    red_fma_req;
  logic     [         15:0]                red_fma_a;
  logic     [         15:0]                red_fma_b;
  logic     [RED_IDX_W-1:0]                red_fma_dst;
  logic     [    LANES-1:0]                lane_src;
  logic     [    LANES-1:0]                fma_valid_in;
  fma_in_t  [    LANES-1:0]                fma_in;
  fpu_tag_t [    LANES-1:0]                fma_tag_in;
  logic     [    LANES-1:0][WIN_IDX_W-1:0] in_entry;

  // After a switch to half width pipe 1 drains alone, and pipe 0 and the
  // beats in the operand stage wait, so that the switch costs no more cycles
  // than pipe 1 is deep. Reduction additions keep pipe 0, because their
  // requests count on it advancing.
  always_comb begin
    if (!i_half || !pipe1_busy || pair_enter) begin
      adv = 2'b11;
    end else if (red_fma_req) begin
      adv = 2'b01;
    end else begin
      adv = 2'b10;
    end
  end

  // Lane p of the pipes takes lane p of a full-width step, or the current beat
  always_comb begin
    lane_enter = '0;
    lane_src   = '0;
    if (d_valid_r && !d_r.preload && (d_r.kind != KIND_RED)) begin
      if (two_beats) begin
        lane_enter[0] = beat_go && d_r.active[beat_lane];
        lane_src[0]   = beat_lane;
      end else begin
        lane_enter = d_r.active;
        lane_src   = 2'b10;
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < LANES; p++) begin
      fma_in[p]       = fma_operands(d_r.op, opnd_a[p], opnd_b[p], opnd_c[p]);
      fma_tag_in[p]   = lane_tag[lane_src[p]];
      fma_valid_in[p] = lane_enter[p] && (d_r.path == PATH_FMA);
      in_entry[p]     = d_r.entry;
    end
    if (red_fma_req) begin
      fma_in[0]             = fma_operands(FPU_ADD, red_fma_a, red_fma_b, 16'h0000);
      fma_tag_in[0]         = '0;
      fma_tag_in[0].to_red  = 1'b1;
      fma_tag_in[0].red_dst = red_fma_dst;
      fma_valid_in[0]       = 1'b1;
      in_entry[0]           = cur_r.entry;
    end
  end

  logic     [LANES-1:0]       fma_out_valid;
  fpu_tag_t [LANES-1:0]       fma_out_tag;
  logic     [LANES-1:0][15:0] fma_out_result;
  logic     [LANES-1:0][ 4:0] fma_out_fflags;
  logic     [LANES-1:0]       fma_busy;
  logic     [LANES-1:0]       fma_held;
  logic     [LANES-1:0]       cmp_out_valid;
  fpu_tag_t [LANES-1:0]       cmp_out_tag;
  logic     [LANES-1:0][15:0] cmp_out_result;
  logic     [LANES-1:0][ 4:0] cmp_out_fflags;
  logic     [LANES-1:0]       cmp_busy;
  logic     [LANES-1:0]       cvt_out_valid;
  fpu_tag_t [LANES-1:0]       cvt_out_tag;
  logic     [LANES-1:0][31:0] cvt_out_result;
  logic     [LANES-1:0][ 4:0] cvt_out_fflags;
  logic     [LANES-1:0]       cvt_busy;

  for (genvar p = 0; p < LANES; p++) begin : g_pipe
    chv_fma16 u_fma (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_adv       (adv[p]),
      .i_flush_mask(pipe_flush),
      .i_valid     (fma_valid_in[p]),
      .i_entry     (in_entry[p]),
      .i_tag       (fma_tag_in[p]),
      .i_x         (fma_in[p].x),
      .i_y         (fma_in[p].y),
      .i_z         (fma_in[p].z),
      .i_neg_prod  (fma_in[p].neg_prod),
      .i_neg_add   (fma_in[p].neg_add),
      .i_mul_only  (fma_in[p].mul_only),
      .i_rm        (d_r.rm),
      .o_valid     (fma_out_valid[p]),
      .o_tag       (fma_out_tag[p]),
      .o_result    (fma_out_result[p]),
      .o_fflags    (fma_out_fflags[p]),
      .o_held      (fma_held[p]),
      .o_busy      (fma_busy[p])
    );

    chv_fpu_cmp u_cmp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_adv       (adv[p]),
      .i_flush_mask(pipe_flush),
      .i_valid     (lane_enter[p] && (d_r.path == PATH_CMP)),
      .i_entry     (d_r.entry),
      .i_tag       (lane_tag[lane_src[p]]),
      .i_op        (d_r.op),
      .i_a         (opnd_a[p]),
      .i_b         (opnd_b[p]),
      .o_valid     (cmp_out_valid[p]),
      .o_tag       (cmp_out_tag[p]),
      .o_result    (cmp_out_result[p]),
      .o_fflags    (cmp_out_fflags[p]),
      .o_busy      (cmp_busy[p])
    );

    chv_fpu_cvt u_cvt (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_adv       (adv[p]),
      .i_flush_mask(pipe_flush),
      .i_valid     (lane_enter[p] && (d_r.path == PATH_CVT)),
      .i_entry     (d_r.entry),
      .i_tag       (lane_tag[lane_src[p]]),
      .i_op        (d_r.op),
      .i_rm        (d_r.rm),
      .i_src       (opnd_src[p]),
      .o_valid     (cvt_out_valid[p]),
      .o_tag       (cvt_out_tag[p]),
      .o_result    (cvt_out_result[p]),
      .o_fflags    (cvt_out_fflags[p]),
      .o_busy      (cvt_busy[p])
    );
  end

  assign pipe1_busy = fma_busy[1] | cmp_busy[1] | cvt_busy[1];

  // ===========================================================================
  // Reductions
  // ===========================================================================

  logic        red_elem_valid;
  logic        red_elem_active;
  logic [15:0] red_result;
  logic [ 4:0] red_fflags;
  logic        red_busy;
  logic        red_res_valid;

  assign red_elem_valid  = d_valid_r && (d_r.kind == KIND_RED);
  assign red_elem_active = d_r.active[beat_lane];
  assign red_res_valid   = fma_out_valid[0] && fma_out_tag[0].to_red;

  assign red_push        = cur_valid_r && (cur_r.kind == KIND_RED) && red_result_valid &&
                           slot_free && !halting;

  chv_fpu_red u_red (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(i_disp_valid && o_disp_ready && (disp_instr.kind == KIND_RED)),
    .i_clear(cur_valid_r && (cur_r.kind == KIND_RED) && (i_flush_mask[cur_r.entry] || halting)),
    .i_op(cur_r.op),
    .i_scalar_valid(red_elem_valid && d_live_r && d_r.red_first),
    .i_scalar(red_scalar),
    .i_elem_valid(red_elem_valid),
    .i_elem_active(red_elem_active),
    .i_elem_index(d_r.elem[beat_lane][2:0]),
    .i_elem(opnd_a[0]),
    .o_elem_ready(red_elem_ready),
    .i_finish(red_elem_valid && d_finish && d_r.red_last),
    .o_fma_req(red_fma_req),
    .i_adv(adv[0]),
    .o_fma_a(red_fma_a),
    .o_fma_b(red_fma_b),
    .o_fma_dst(red_fma_dst),
    .i_res_held(fma_held[0] && fma_out_tag[0].to_red),
    .i_res_valid(red_res_valid),
    .i_res_dst(fma_out_tag[0].red_dst),
    .i_res_value(fma_out_result[0]),
    .i_res_fflags(fma_out_fflags[0]),
    .o_result_valid(red_result_valid),
    .o_result(red_result),
    .o_fflags(red_fflags),
    .i_result_taken(red_push),
    .o_busy(red_busy)
  );

  // ===========================================================================
  // Halt and events
  // ===========================================================================

  logic                wb_holds_halted;
  logic                halt_present;
  logic                halt_wrote;
  logic [VSTART_W-1:0] halt_resume;

  // Work of the halted entry still in the unit. Its lane work is flushed
  // at the edge after the halt, before the answer can be formed.
  assign halt_present = (cur_valid_r && (cur_r.entry == i_halt_entry)) ||
                        (req_r.valid && (req_r.entry == i_halt_entry)) ||
                        (d_valid_r && (d_r.entry == i_halt_entry)) || wb_holds_halted;

  chv_unit_halt #(
    .CHECK_PROMPT(1'b1)
  ) u_halt (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_halt       (i_halt),
    .i_halt_entry (i_halt_entry),
    .i_flush_mask (i_flush_mask),
    .i_present    (halt_present),
    .i_done       (done),
    .i_done_entry (done_entry),
    .i_done_result('0),
    .i_wrote      (halt_wrote),
    .i_resume     (halt_resume),
    .i_wr_valid   (o_wr_req.valid),
    .i_wr_entry   (o_wr_req.entry),
    .o_evt        (o_evt)
  );

  // ===========================================================================
  // Write-back queue
  // ===========================================================================

  localparam int unsigned PORTS = 2 * LANES;

  logic      [PORTS-1:0]       port_valid;
  fpu_tag_t  [PORTS-1:0]       port_tag;
  logic      [PORTS-1:0][31:0] port_value;
  logic      [PORTS-1:0][ 4:0] port_fflags;
  fpu_slot_t                   fresh;

  // Pipe results on ports 0-1, side path on ports 2-3
  always_comb begin
    for (int unsigned p = 0; p < LANES; p++) begin
      port_valid[p]        = fma_out_valid[p] && !fma_out_tag[p].to_red;
      port_tag[p]          = fma_out_tag[p];
      port_value[p]        = {16'd0, fma_out_result[p]};
      port_fflags[p]       = fma_out_fflags[p];
      port_valid[LANES+p]  = cmp_out_valid[p] || cvt_out_valid[p];
      port_tag[LANES+p]    = cmp_out_valid[p] ? cmp_out_tag[p] : cvt_out_tag[p];
      port_value[LANES+p]  = cmp_out_valid[p] ? {16'd0, cmp_out_result[p]} : cvt_out_result[p];
      port_fflags[LANES+p] = cmp_out_valid[p] ? cmp_out_fflags[p] : cvt_out_fflags[p];
    end
  end

  // New slot for a step opening a group, an empty instruction or a reduction result
  assign fresh_valid = (issue && !preload && (cur_r.kind != KIND_RED) && grp_first) ||
                       none_push || red_push;

  always_comb begin
    fresh         = '0;
    fresh.valid   = !i_flush_mask[cur_r.entry];
    fresh.wr      = !none_push;
    fresh.done    = none_push || red_push || last_step;
    fresh.closed  = none_push || red_push || grp_last;
    fresh.pending = (none_push || red_push) ? '0 : active_count;
    fresh.entry   = cur_r.entry;
    fresh.addr    = dst_addr;
    if (red_push) begin
      fresh.data   = {16'd0, red_result};
      fresh.bit_en = 32'h0000_FFFF;
      fresh.fflags = red_fflags;
    end
  end

  chv_fpu_wb #(
    .PORTS(PORTS)
  ) u_wb (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_wr_limit    (i_wr_limit),
    .i_may_write   (i_may_write),
    .i_flush_mask  (i_flush_mask),
    .i_abandon_mask(abandon_mask),
    .i_push        (fresh),
    .i_push_valid  (fresh_valid),
    .i_join_valid  (issue && !preload && (cur_r.kind != KIND_RED) && !grp_first),
    .i_join_count  (active_count),
    .i_join_closed (grp_last),
    .i_join_done   (last_step),
    .o_tail        (wb_tail),
    .o_slot_free   (slot_free),
    .o_free_next   (slot_room),
    .o_empty       (wb_empty),
    .i_port_valid  (port_valid),
    .i_port_tag    (port_tag),
    .i_port_value  (port_value),
    .i_port_fflags (port_fflags),
    .i_query_entry (i_halt_entry),
    .o_query_hit   (wb_holds_halted),
    .o_wr_req      (o_wr_req),
    .i_wr_gnt      (i_wr_gnt),
    .o_done        (done),
    .o_done_entry  (done_entry),
    .i_disp_take   (disp_take),
    .i_disp_entry  (i_disp_entry),
    .i_disp_uop    (i_disp_uop),
    .i_disp_restart(disp_instr.kind == KIND_RED),
    .i_halt_entry  (i_halt_entry),
    .o_halt_wrote  (halt_wrote),
    .o_halt_resume (halt_resume)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Simulation checks, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  // Slot 0 carries the first accumulator EG of a scalar multiply-add
  chv_fpu_rd_vs1_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req.valid && o_rd_req.slot_valid[0] |->
      ({1'b0, o_rd_req.addr[0]} <
       i_rd_limit[o_rd_req.entry][macc_scalar(cur_r) ? OPND_VS3 : OPND_VS1]));

  // A halted reduction leaves no addition of its own behind
  chv_fpu_halt_red_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evt.halted |-> !red_busy);

  // The request always belongs to the current step
  chv_fpu_req_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req.valid |-> cur_valid_r && !steps_done_r && (o_rd_req.entry == cur_r.entry) &&
      (o_rd_req.addr == step_read(cur_r, step_r, preload, i_rd_limit[cur_r.entry]).addr));

  // A granted step must find the operand stage and a write-back slot free
  chv_fpu_req_stage_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req.valid |-> !d_valid_r || d_finish);

  chv_fpu_req_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req.valid && !preload && (cur_r.kind != KIND_RED) && grp_first |-> slot_free);

  chv_fpu_rd_vs2_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req.valid && o_rd_req.slot_valid[1] |->
      ({1'b0, o_rd_req.addr[1]} < i_rd_limit[o_rd_req.entry][OPND_VS2]));

  chv_fpu_rd_vs3_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req.valid && o_rd_req.slot_valid[2] |->
      ({1'b0, o_rd_req.addr[2]} < i_rd_limit[o_rd_req.entry][OPND_VS3]));

  // vs1 and vs2 share a bank, the accumulator one EG ahead uses the next bank
  chv_fpu_rd_two_per_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req.valid && (o_rd_req.slot_valid == 3'b111) |->
      (o_rd_req.addr[2][1:0] != o_rd_req.addr[1][1:0]) &&
      (o_rd_req.addr[2][1:0] != o_rd_req.addr[0][1:0]));

  chv_fpu_half_one_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_half && !pair_enter && pipe1_busy |-> !(adv[0] && adv[1]));

  // A beat waits only while pipe 1 drains after a switch, when no request
  // can be presented
  chv_fpu_beat_waits_for_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_wants && !adv[0] |-> i_half && pipe1_busy && !o_rd_req.valid);

  // Reductions use pipe 0 only
  chv_fpu_pipe1_no_red :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fma_held[1] |-> !fma_out_tag[1].to_red);

  // Every lane element belongs to a slot or to the current reduction
  chv_fpu_pipe0_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fma_busy[0] || cmp_busy[0] || cvt_busy[0]) |-> !wb_empty || cur_valid_r);

  chv_fpu_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(o_disp_ready) && !$isunknown(o_rd_req.valid) && !$isunknown(o_wr_req.valid));
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
