// =============================================================================
// chv_seq_formal.sv : formal harness of the sequencer
// =============================================================================

// Inputs named pick_* are free choices of the solver. Assumptions restrict
// them to what a legal issue unit, register file and execution units do.
module chv_seq_formal
  import chv_pkg::*;
#(
  parameter int unsigned SPAN_W      = 3,
  parameter int unsigned MODEL_UNITS = 2
) (
  input logic                                          i_clk,

  // Issue unit
  input logic                                          pick_alloc,
  input logic                                          pick_mul,
  input logic [NUM_SRC:0]                              pick_valid,
  input logic [NUM_SRC-1:0]                            pick_whole,
  input logic [NUM_SRC:0][SPAN_W-1:0]                  pick_lo,
  input logic [NUM_SRC:0][SPAN_W-1:0]                  pick_hi,
  input logic                                          pick_scalar_dst,
  input logic                                          pick_trap_free,
  input logic                                          pick_resolve,
  input logic                                          pick_commit,
  input logic                                          pick_flush,
  input logic [WIN_PTR_W-1:0]                          pick_flush_ptr,
  input logic                                          pick_take,
  input logic                                          pick_take_late,

  // Execution units
  input logic [MODEL_UNITS-1:0]                        pick_ready,
  input logic [MODEL_UNITS-1:0]                        pick_read,
  input logic [MODEL_UNITS-1:0][WIN_IDX_W-1:0]         pick_read_entry,
  input logic [MODEL_UNITS-1:0][RD_SLOTS-1:0]          pick_slot,
  input logic [MODEL_UNITS-1:0][RD_SLOTS-1:0][SPAN_W-1:0] pick_read_addr,
  input logic [MODEL_UNITS-1:0]                        pick_mask_read,
  input logic [MODEL_UNITS-1:0][WIN_IDX_W-1:0]         pick_mask_entry,
  input logic [MODEL_UNITS-1:0][SPAN_W-1:0]            pick_mask_addr,
  input logic [MODEL_UNITS-1:0]                        pick_write,
  input logic [MODEL_UNITS-1:0][WIN_IDX_W-1:0]         pick_write_entry,
  input logic [MODEL_UNITS-1:0][SPAN_W-1:0]            pick_write_addr,
  input logic [MODEL_UNITS-1:0]                        pick_done,
  input logic [MODEL_UNITS-1:0][WIN_IDX_W-1:0]         pick_done_entry,
  input logic [MODEL_UNITS-1:0]                        pick_trap_free_evt,
  input logic [MODEL_UNITS-1:0][WIN_IDX_W-1:0]         pick_trap_free_entry,
  input logic [MODEL_UNITS-1:0]                        pick_trap,
  input logic [MODEL_UNITS-1:0][WIN_IDX_W-1:0]         pick_trap_entry,
  input logic [MODEL_UNITS-1:0]                        pick_halted
);

  localparam int unsigned W      = WIN_DEPTH;
  localparam logic [6:0]  GROUPS = 7'(`CHV_SEQ_GROUPS);

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic                                              rst_n_r = 1'b0;
  logic                                              alloc_valid;
  uop_t                                              alloc_uop;
  logic                                              alloc_ready;
  logic [WIN_PTR_W-1:0]                              alloc_ptr;
  logic                                              resolve_ok;
  logic [WIN_IDX_W-1:0]                              resolve_entry;
  logic                                              commit;
  logic [WIN_IDX_W-1:0]                              commit_entry;
  logic                                              flush;
  logic [WIN_PTR_W-1:0]                              flush_ptr;
  logic                                              halt_req;
  logic [WIN_IDX_W-1:0]                              halt_req_entry;
  logic                                              halt;
  logic [WIN_IDX_W-1:0]                              halt_entry;
  logic                                              halted;
  logic                                              halted_wrote;
  logic [VSTART_W-1:0]                               halted_vstart;
  logic                                              halted_done;
  logic [W-1:0]                                      commit_ok;
  logic [W-1:0]                                      trapped;
  cause_e [W-1:0]                                    trap_cause;
  logic [W-1:0][XLEN-1:0]                            trap_tval;
  logic [W-1:0][VSTART_W-1:0]                        trap_vstart;
  logic [W-1:0][XLEN-1:0]                            result;
  logic                                              ff_vl_valid;
  logic [WIN_IDX_W-1:0]                              ff_vl_entry;
  logic [VL_W-1:0]                                   ff_vl_value;
  logic                                              empty;
  logic                                              store_pending;
  logic                                              access_pending;
  logic [NUM_UNITS-1:0]                              disp_valid;
  logic [NUM_UNITS-1:0][WIN_IDX_W-1:0]               disp_entry;
  uop_t [NUM_UNITS-1:0]                              disp_uop;
  logic [NUM_UNITS-1:0]                              disp_ready;
  unit_evt_t [NUM_UNITS-1:0]                         unit_evt;
  vrf_rd_req_t [NUM_UNITS-1:0]                       rd_evt;
  vrf_wr_req_t [NUM_UNITS-1:0]                       wr_evt;
  logic [WIN_IDX_W-1:0]                              head;
  logic [W-1:0][NUM_SRC-1:0][EG_LIMIT_W-1:0]         rd_limit;
  logic [W-1:0][EG_LIMIT_W-1:0]                      wr_limit;
  logic [W-1:0]                                      may_write;
  logic [W-1:0]                                      may_read;
  logic [W-1:0]                                      flush_mask;

  always_ff @(posedge i_clk) rst_n_r <= 1'b1;

  chv_sequencer u_seq (
    .i_clk            (i_clk),
    .i_rst_n          (rst_n_r),
    .i_alloc_valid    (alloc_valid),
    .i_alloc_uop      (alloc_uop),
    .o_alloc_ready    (alloc_ready),
    .o_alloc_ptr      (alloc_ptr),
    .i_resolve_ok     (resolve_ok),
    .i_resolve_entry  (resolve_entry),
    .i_commit         (commit),
    .i_commit_entry   (commit_entry),
    .i_flush          (flush),
    .i_flush_ptr      (flush_ptr),
    .i_halt_req       (halt_req),
    .i_halt_entry     (halt_req_entry),
    .o_halt           (halt),
    .o_halt_entry     (halt_entry),
    .o_halted         (halted),
    .o_halted_wrote   (halted_wrote),
    .o_halted_vstart  (halted_vstart),
    .o_halted_done    (halted_done),
    .o_commit_ok      (commit_ok),
    .o_trapped        (trapped),
    .o_trap_cause     (trap_cause),
    .o_trap_tval      (trap_tval),
    .o_trap_vstart    (trap_vstart),
    .o_result         (result),
    .o_ff_vl_valid    (ff_vl_valid),
    .o_ff_vl_entry    (ff_vl_entry),
    .o_ff_vl_value    (ff_vl_value),
    .o_empty          (empty),
    .o_store_pending  (store_pending),
    .o_access_pending (access_pending),
    .o_disp_valid     (disp_valid),
    .o_disp_entry     (disp_entry),
    .o_disp_uop       (disp_uop),
    .i_disp_ready     (disp_ready),
    .i_unit_evt       (unit_evt),
    .i_rd_evt         (rd_evt),
    .i_wr_evt         (wr_evt),
    .o_head           (head),
    .o_rd_limit       (rd_limit),
    .o_wr_limit       (wr_limit),
    .o_may_write      (may_write),
    .o_may_read       (may_read),
    .o_flush_mask     (flush_mask)
  );

  // ===========================================================================
  // Window model of the checker
  // ===========================================================================

  logic [WIN_PTR_W-1:0]                              model_head;
  logic [WIN_PTR_W-1:0]                              model_count;
  logic [W-1:0][WIN_IDX_W-1:0]                       age;
  logic [W-1:0]                                      live;
  logic [W-1:0][W-1:0]                               ahead;
  logic [W-1:0]                                      resolved;
  logic [W-1:0]                                      committed;
  logic [W-1:0]                                      dispatched;
  logic [W-1:0]                                      done;
  logic [W-1:0][EG_LIMIT_W-1:0]                      wr_mark;
  logic [W-1:0][RD_SLOTS-1:0][EG_LIMIT_W-1:0]        rd_mark;
  uop_t [W-1:0]                                      uop;

  assign model_head  = u_seq.u_props.model_head_r;
  assign model_count = u_seq.u_props.model_count;
  assign age         = u_seq.u_props.age;
  assign live        = u_seq.u_props.model_live;
  assign ahead       = u_seq.u_props.ahead;
  assign resolved    = u_seq.u_props.model_resolved_r;
  assign committed   = u_seq.u_props.model_committed_r;
  assign dispatched  = u_seq.u_props.model_dispatched_r;
  assign done        = u_seq.u_props.model_done_r;
  assign wr_mark     = u_seq.u_props.wr_mark_r;
  assign rd_mark     = u_seq.u_props.rd_mark_r;
  assign uop         = u_seq.uop_r;

  function automatic logic holds(eg_range_t range, logic [EG_ADDR_W-1:0] addr);
    return range.valid && (addr >= range.lo) && (addr <= range.hi);
  endfunction

  // ===========================================================================
  // Oldest unresolved and oldest uncommitted entries
  // ===========================================================================

  logic                                              unresolved_found;
  logic [WIN_IDX_W-1:0]                              unresolved_entry;
  logic                                              uncommitted_found;
  logic [WIN_IDX_W-1:0]                              uncommitted_entry;
  logic [WIN_PTR_W-1:0]                              uncommitted_ptr;

  always_comb begin
    unresolved_found  = 1'b0;
    unresolved_entry  = '0;
    uncommitted_found = 1'b0;
    uncommitted_entry = '0;
    uncommitted_ptr   = '0;
    for (int unsigned pos = 0; pos < W; pos++) begin
      logic [WIN_IDX_W-1:0] e;
      e = model_head[WIN_IDX_W-1:0] + WIN_IDX_W'(pos);
      if (!unresolved_found && live[e] && !resolved[e]) begin
        unresolved_found = 1'b1;
        unresolved_entry = e;
      end
      if (!uncommitted_found && live[e] && !committed[e]) begin
        uncommitted_found = 1'b1;
        uncommitted_entry = e;
        uncommitted_ptr   = model_head + WIN_PTR_W'(pos);
      end
    end
  end

  // ===========================================================================
  // Interrupt stop
  // ===========================================================================

  // The stop is taken with a flush of everything younger than the oldest
  // uncommitted entry O, in the take cycle or in the first cycle of the halt
  // request. The halt is requested for O until it is answered or O is
  // killed, and an unfinished O is removed afterwards.
  typedef enum logic [1:0] {
    STOP_IDLE   = 2'd0,
    STOP_HALT   = 2'd1,
    STOP_REMOVE = 2'd2
  } stop_e;

  stop_e                                             stop_r;
  stop_e                                             stop_nxt;
  logic [WIN_PTR_W-1:0]                              stop_ptr_r;
  logic                                              take;
  logic                                              take_flush;
  logic                                              late_r;
  logic                                              kill_target;

`ifdef CHV_SEQ_PROGRESS
  assign take        = 1'b0;
`else
  assign take        = pick_take && (stop_r == STOP_IDLE) && uncommitted_found;
`endif
  assign kill_target = flush && (flush_ptr == stop_ptr_r);

  always_comb begin
    stop_nxt = stop_r;
    case (stop_r)
      STOP_IDLE:   if (take) stop_nxt = STOP_HALT;
      STOP_HALT:   if (kill_target) stop_nxt = STOP_IDLE;
                   else if (halted) stop_nxt = STOP_REMOVE;
      STOP_REMOVE: stop_nxt = STOP_IDLE;
      default:     stop_nxt = STOP_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      stop_r     <= STOP_IDLE;
      stop_ptr_r <= '0;
      late_r     <= 1'b0;
    end else begin
      stop_r <= stop_nxt;
      late_r <= take && pick_take_late;
      if (take) begin
        stop_ptr_r <= uncommitted_ptr;
      end
    end
  end

  assign halt_req       = stop_r == STOP_HALT;
  assign halt_req_entry = stop_ptr_r[WIN_IDX_W-1:0];

  // ===========================================================================
  // Issue unit
  // ===========================================================================

  logic                                              remove;
  logic                                              alloc_fire;
  logic [WIN_PTR_W-1:0]                              flush_depth;
  logic                                              flush_legal;

  assign remove = (stop_r == STOP_REMOVE) && live[halt_req_entry] && !done[halt_req_entry];

  // Allocation of a uop with small ranges
  always_comb begin
    alloc_uop            = '0;
    alloc_uop.unit       = pick_mul ? UNIT_MUL : UNIT_ALU;
    alloc_uop.vm         = 1'b1;
    alloc_uop.scalar_dst = pick_scalar_dst;
`ifdef CHV_SEQ_PROGRESS
    alloc_uop.trap_free  = 1'b1;
`else
    alloc_uop.trap_free  = pick_trap_free;
`endif
    alloc_uop.dst.valid  = pick_valid[NUM_SRC];
    alloc_uop.dst.lo     = EG_ADDR_W'(pick_lo[NUM_SRC]);
    alloc_uop.dst.hi     = EG_ADDR_W'(pick_hi[NUM_SRC]);
    for (int unsigned k = 0; k < NUM_SRC; k++) begin
      alloc_uop.src[k].valid = pick_valid[k];
      alloc_uop.src[k].whole = pick_whole[k];
      alloc_uop.src[k].lo    = EG_ADDR_W'(pick_lo[k]);
      alloc_uop.src[k].hi    = EG_ADDR_W'(pick_hi[k]);
    end
  end

  assign alloc_valid = pick_alloc && (stop_r != STOP_HALT) && !take;
  assign alloc_fire  = alloc_valid && alloc_ready && !flush;

  // Resolves in program order, the newest entry possibly in its allocation
  // cycle. None is sent while the halt is requested, because the issue unit
  // holds every resolve from the cycle after the core raises its stop request
  // until the cycle after the core drops it.
  assign resolve_ok    = pick_resolve && (unresolved_found || alloc_fire) && !halt_req;
  assign resolve_entry = unresolved_found ? unresolved_entry : alloc_ptr[WIN_IDX_W-1:0];

  // Commits in program order, only of entries that may commit
  assign commit       = pick_commit && uncommitted_found && commit_ok[uncommitted_entry]
                     && (stop_r != STOP_HALT) && !take;
  assign commit_entry = uncommitted_entry;

  // Flushes remove uncommitted entries only
  assign take_flush  = (take && !pick_take_late) || late_r;
  assign flush       = take_flush || remove || pick_flush;
  assign flush_ptr   = take ? uncommitted_ptr + WIN_PTR_W'(1'b1)
                     : late_r ? stop_ptr_r + WIN_PTR_W'(1'b1)
                     : remove ? stop_ptr_r : pick_flush_ptr;
  assign flush_depth = flush_ptr - model_head;

  always_comb begin
    flush_legal = flush_depth <= model_count;
    for (int unsigned e = 0; e < W; e++) begin
      if (live[e] && ({1'b0, age[e]} >= flush_depth)
          && (committed[e] || (commit && (commit_entry == WIN_IDX_W'(e))))) begin
        flush_legal = 1'b0;
      end
    end
    if ((stop_r == STOP_HALT) && !late_r && (flush_ptr != stop_ptr_r)) begin
      flush_legal = 1'b0;
    end
  end

  always_comb begin
    if (rst_n_r) begin
      for (int unsigned r = 0; r <= NUM_SRC; r++) begin
        assume (pick_lo[r] <= pick_hi[r]);
      end
      if (flush) begin
        assume (flush_legal);
      end
    end
  end

  // ===========================================================================
  // Execution units and register file
  // ===========================================================================

  // An entry a unit holds: dispatched to it, not done, not trapped or halted
  logic [W-1:0]                                      stopped_r;
  logic [MODEL_UNITS-1:0][W-1:0]                     held;

  always_comb begin
    for (int unsigned u = 0; u < MODEL_UNITS; u++) begin
      for (int unsigned e = 0; e < W; e++) begin
        held[u][e] = live[e] && dispatched[e] && !done[e] && !stopped_r[e]
                  && (uop[e].unit == unit_e'(UNIT_W'(u)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      stopped_r <= '0;
    end else begin
      for (int unsigned e = 0; e < W; e++) begin
        if (alloc_fire && (alloc_ptr[WIN_IDX_W-1:0] == WIN_IDX_W'(e))) begin
          stopped_r[e] <= 1'b0;
        end
        for (int unsigned u = 0; u < MODEL_UNITS; u++) begin
          if ((unit_evt[u].trap && (unit_evt[u].trap_entry == WIN_IDX_W'(e)))
              || (unit_evt[u].halted && (unit_evt[u].halted_entry == WIN_IDX_W'(e)))) begin
            stopped_r[e] <= 1'b1;
          end
        end
      end
    end
  end

`ifdef CHV_SEQ_PROGRESS
  // Each unit works on one entry at a time. Step i reads EG lo+i of every
  // source and writes EG lo+i of the destination, where the ranges reach, in
  // the first cycle the limits allow it, and done follows the last step.
  logic [W-1:0][SPAN_W:0]                            step_r;
  logic [W-1:0][SPAN_W:0]                            steps;
  logic [W-1:0]                                      step_go;
  logic [W-1:0][RD_SLOTS-1:0]                        step_read;
  logic [W-1:0][RD_SLOTS-1:0][EG_ADDR_W-1:0]         step_read_addr;
  logic [W-1:0]                                      step_write;
  logic [W-1:0][EG_ADDR_W-1:0]                       step_write_addr;

  function automatic logic [SPAN_W:0] range_steps(eg_range_t range);
    return range.valid ? (SPAN_W + 1)'(range.hi - range.lo) + (SPAN_W + 1)'(1'b1) : '0;
  endfunction

  function automatic logic reaches(eg_range_t range, logic [SPAN_W:0] step);
    return range.valid && ({1'b0, range.lo} + EG_LIMIT_W'(step) <= {1'b0, range.hi});
  endfunction

  always_comb begin
    for (int unsigned e = 0; e < W; e++) begin
      logic                 ready;
      logic [EG_ADDR_W-1:0] mask_addr;
      steps[e] = range_steps(uop[e].dst);
      for (int unsigned k = 0; k < NUM_SRC; k++) begin
        if (range_steps(uop[e].src[k]) > steps[e]) begin
          steps[e] = range_steps(uop[e].src[k]);
        end
      end

      ready = step_r[e] < steps[e];
      for (int unsigned k = 0; k < RD_SLOTS; k++) begin
        step_read[e][k]      = reaches(uop[e].src[k], step_r[e]);
        step_read_addr[e][k] = uop[e].src[k].lo + EG_ADDR_W'(step_r[e]);
        if (step_read[e][k] && ({1'b0, step_read_addr[e][k]} >= rd_limit[e][k])) begin
          ready = 1'b0;
        end
      end
      mask_addr = uop[e].src[OPND_VM].lo + EG_ADDR_W'(step_r[e]);
      if (reaches(uop[e].src[OPND_VM], step_r[e]) && ({1'b0, mask_addr} >= rd_limit[e][OPND_VM])) begin
        ready = 1'b0;
      end
      step_write[e]      = reaches(uop[e].dst, step_r[e]);
      step_write_addr[e] = uop[e].dst.lo + EG_ADDR_W'(step_r[e]);
      if (step_write[e] && (({1'b0, step_write_addr[e]} >= wr_limit[e]) || !may_write[e])) begin
        ready = 1'b0;
      end
      step_go[e] = ready && held[uop[e].unit == UNIT_MUL][e];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      step_r <= '0;
    end else begin
      for (int unsigned e = 0; e < W; e++) begin
        if (alloc_fire && (alloc_ptr[WIN_IDX_W-1:0] == WIN_IDX_W'(e))) begin
          step_r[e] <= '0;
        end else if (step_go[e]) begin
          step_r[e] <= step_r[e] + (SPAN_W + 1)'(1'b1);
        end
      end
    end
  end

  always_comb begin
    disp_ready = '0;
    unit_evt   = '0;
    rd_evt     = '0;
    wr_evt     = '0;
    for (int unsigned u = 0; u < MODEL_UNITS; u++) begin
      disp_ready[u] = held[u] == '0;
      for (int unsigned e = 0; e < W; e++) begin
        if (held[u][e]) begin
          rd_evt[u].valid        = step_go[e] && (step_read[e] != '0);
          rd_evt[u].entry        = WIN_IDX_W'(e);
          rd_evt[u].slot_valid   = step_read[e];
          rd_evt[u].addr         = step_read_addr[e];
          wr_evt[u].valid        = step_go[e] && step_write[e];
          wr_evt[u].entry        = WIN_IDX_W'(e);
          wr_evt[u].addr         = step_write_addr[e];
          wr_evt[u].bit_en       = '1;
          unit_evt[u].done       = step_r[e] == steps[e];
          unit_evt[u].done_entry = WIN_IDX_W'(e);
        end
      end
    end
  end

`else
  always_comb begin
    disp_ready = '0;
    unit_evt   = '0;
    rd_evt     = '0;
    wr_evt     = '0;
    for (int unsigned u = 0; u < MODEL_UNITS; u++) begin
      disp_ready[u] = pick_ready[u];

      rd_evt[u].valid      = pick_read[u];
      rd_evt[u].entry      = pick_read_entry[u];
      rd_evt[u].slot_valid = pick_slot[u];
      for (int unsigned k = 0; k < RD_SLOTS; k++) begin
        rd_evt[u].addr[k] = EG_ADDR_W'(pick_read_addr[u][k]);
      end

      wr_evt[u].valid  = pick_write[u];
      wr_evt[u].entry  = pick_write_entry[u];
      wr_evt[u].addr   = EG_ADDR_W'(pick_write_addr[u]);
      wr_evt[u].bit_en = '1;

      unit_evt[u].done            = pick_done[u];
      unit_evt[u].done_entry      = pick_done_entry[u];
      unit_evt[u].trap_free       = pick_trap_free_evt[u];
      unit_evt[u].trap_free_entry = pick_trap_free_entry[u];
      unit_evt[u].trap            = pick_trap[u];
      unit_evt[u].trap_entry      = pick_trap_entry[u];
      unit_evt[u].trap_cause      = CAUSE_LOAD_FAULT;
      unit_evt[u].halted          = pick_halted[u];
      unit_evt[u].halted_entry    = halt_entry;
    end
  end

  // Unit rules: events only for held entries, reads and writes in increasing
  // EG order within the operand's range and below the limits
  always_comb begin
    if (rst_n_r) begin
      for (int unsigned u = 0; u < MODEL_UNITS; u++) begin
        if (pick_read[u]) begin
          assume (held[u][pick_read_entry[u]] && (pick_slot[u] != '0));
          for (int unsigned k = 0; k < RD_SLOTS; k++) begin
            if (pick_slot[u][k]) begin
              assume (holds(uop[pick_read_entry[u]].src[k], rd_evt[u].addr[k]));
              assume ({1'b0, rd_evt[u].addr[k]} < rd_limit[pick_read_entry[u]][k]);
              assume (uop[pick_read_entry[u]].src[k].whole
                      || ({1'b0, rd_evt[u].addr[k]} >= rd_mark[pick_read_entry[u]][k]));
            end
          end
        end
        if (pick_mask_read[u]) begin
          assume (held[u][pick_mask_entry[u]]);
          assume (holds(uop[pick_mask_entry[u]].src[OPND_VM], EG_ADDR_W'(pick_mask_addr[u])));
          assume ({1'b0, EG_ADDR_W'(pick_mask_addr[u])} < rd_limit[pick_mask_entry[u]][OPND_VM]);
        end
        if (pick_write[u]) begin
          assume (held[u][pick_write_entry[u]] && may_write[pick_write_entry[u]]);
          assume (holds(uop[pick_write_entry[u]].dst, wr_evt[u].addr));
          assume ({1'b0, wr_evt[u].addr} >= wr_mark[pick_write_entry[u]]);
          assume ({1'b0, wr_evt[u].addr} < wr_limit[pick_write_entry[u]]);
        end
        if (pick_done[u]) begin
          assume (held[u][pick_done_entry[u]]);
        end
        if (pick_trap_free_evt[u]) begin
          assume (held[u][pick_trap_free_entry[u]]);
        end
        if (pick_trap[u]) begin
          assume (held[u][pick_trap_entry[u]]);
        end
        if (pick_halted[u]) begin
          assume (halt && held[u][halt_entry]);
        end
      end
    end
  end

`endif

  // ===========================================================================
  // Checks of the harness
  // ===========================================================================

  // Reads of the mask operand come from the v0 shadow and are not seen by the
  // sequencer, so their RAW check is made here.
  logic mask_raw_ok;

  always_comb begin
    mask_raw_ok = 1'b1;
    for (int unsigned u = 0; u < MODEL_UNITS; u++) begin
      for (int unsigned o = 0; o < W; o++) begin
        if (pick_mask_read[u] && ahead[pick_mask_entry[u]][o] && !done[o]
            && holds(uop[o].dst, EG_ADDR_W'(pick_mask_addr[u]))
            && (wr_mark[o] <= EG_LIMIT_W'(pick_mask_addr[u]))) begin
          mask_raw_ok = 1'b0;
        end
      end
    end
  end

  // A trapped entry is stopped in its unit. The stop proof needs this lemma
  // to be inductive.
  logic trap_stopped_ok;

  assign trap_stopped_ok = (trapped & ~stopped_r) == '0;

  always_comb begin
    if (rst_n_r) begin
      if (GROUPS[0]) assert (mask_raw_ok);
      if (GROUPS[4]) assert (trap_stopped_ok);
    end
  end

`ifdef CHV_SEQ_PROGRESS
  // Reached: a committed entry finishes behind an older entry it waits on
  logic waited_done;

  always_comb begin
    waited_done = 1'b0;
    for (int unsigned e = 0; e < W; e++) begin
      for (int unsigned o = 0; o < W; o++) begin
        if (u_seq.u_props.done_seen[e] && committed[e] && ahead[e][o]
            && uop[o].dst.valid && (uop[o].dst.lo == uop[e].src[0].lo)) begin
          waited_done = 1'b1;
        end
      end
    end
    if (rst_n_r) begin
      cover (waited_done);
    end
  end
`endif

endmodule
