// =============================================================================
// chv_sequencer.sv : instruction window, chaining limits and dispatch
// =============================================================================

module chv_sequencer
  import chv_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Allocation
  input  logic                 i_alloc_valid,
  input  uop_t                 i_alloc_uop,
  output logic                 o_alloc_ready,
  output logic [WIN_PTR_W-1:0] o_alloc_ptr,

  // Resolve, commit and flush
  input logic                 i_resolve_ok,
  input logic [WIN_IDX_W-1:0] i_resolve_entry,
  input logic                 i_commit,
  input logic [WIN_IDX_W-1:0] i_commit_entry,
  input logic                 i_flush,
  input logic [WIN_PTR_W-1:0] i_flush_ptr,

  // Interrupt stop
  input  logic                 i_halt_req,
  input  logic [WIN_IDX_W-1:0] i_halt_entry,
  output logic                 o_halt,
  output logic [WIN_IDX_W-1:0] o_halt_entry,
  output logic                 o_halted,
  output logic                 o_halted_wrote,
  output logic [ VSTART_W-1:0] o_halted_vstart,
  output logic                 o_halted_done,

  // Entry status
  output logic   [WIN_DEPTH-1:0]               o_commit_ok,
  output logic   [WIN_DEPTH-1:0]               o_trapped,
  output cause_e [WIN_DEPTH-1:0]               o_trap_cause,
  output logic   [WIN_DEPTH-1:0][    XLEN-1:0] o_trap_tval,
  output logic   [WIN_DEPTH-1:0][VSTART_W-1:0] o_trap_vstart,
  output logic   [WIN_DEPTH-1:0][    XLEN-1:0] o_result,
  output logic                                 o_ff_vl_valid,
  output logic   [WIN_IDX_W-1:0]               o_ff_vl_entry,
  output logic   [     VL_W-1:0]               o_ff_vl_value,
  output logic                                 o_empty,
  output logic                                 o_store_pending,
  output logic                                 o_access_pending,

  // Dispatch and unit events
  output logic        [NUM_UNITS-1:0]                o_disp_valid,
  output logic        [NUM_UNITS-1:0][WIN_IDX_W-1:0] o_disp_entry,
  output uop_t        [NUM_UNITS-1:0]                o_disp_uop,
  input  logic        [NUM_UNITS-1:0]                i_disp_ready,
  input  unit_evt_t   [NUM_UNITS-1:0]                i_unit_evt,
  input  vrf_rd_req_t [NUM_UNITS-1:0]                i_rd_evt,
  input  vrf_wr_req_t [NUM_UNITS-1:0]                i_wr_evt,

  // Chaining
  output logic [WIN_IDX_W-1:0]                                 o_head,
  output logic [WIN_DEPTH-1:0][   NUM_SRC-1:0][EG_LIMIT_W-1:0] o_rd_limit,
  output logic [WIN_DEPTH-1:0][EG_LIMIT_W-1:0]                 o_wr_limit,
  output logic [WIN_DEPTH-1:0]                                 o_may_write,
  output logic [WIN_DEPTH-1:0]                                 o_may_read,
  output logic [WIN_DEPTH-1:0]                                 o_flush_mask
);

  // ===========================================================================
  // Window pointers
  // ===========================================================================

  logic [WIN_PTR_W-1:0] head_ptr_r, head_ptr_nxt;
  logic [WIN_PTR_W-1:0] tail_ptr_r, tail_ptr_nxt;
  logic [WIN_PTR_W-1:0] count, count_nxt;
  logic [WIN_PTR_W-1:0] flush_depth;
  logic [WIN_IDX_W-1:0] head_idx, head_idx_nxt;
  logic [WIN_IDX_W-1:0] tail_idx;
  logic                 alloc_fire;
  logic                 free_head;

  logic [WIN_DEPTH-1:0] live, live_nxt;
  logic [WIN_DEPTH-1:0][WIN_DEPTH-1:0] older, older_nxt;

  // ===========================================================================
  // Entry state
  // ===========================================================================

  uop_t [WIN_DEPTH-1:0] uop_r, uop_nxt;
  logic [WIN_DEPTH-1:0] resolved_r, resolved_nxt;
  logic [WIN_DEPTH-1:0] committed_r, committed_nxt;
  logic [WIN_DEPTH-1:0] dispatched_r, dispatched_nxt;
  logic [WIN_DEPTH-1:0] done_r, done_nxt;
  logic [WIN_DEPTH-1:0] trap_free_r, trap_free_nxt;
  logic [WIN_DEPTH-1:0] trapped_r, trapped_nxt;
  cause_e [WIN_DEPTH-1:0] cause_r, cause_nxt;
  logic [WIN_DEPTH-1:0][XLEN-1:0] tval_r, tval_nxt;
  logic [WIN_DEPTH-1:0][VSTART_W-1:0] trap_vstart_r, trap_vstart_nxt;
  logic [WIN_DEPTH-1:0][XLEN-1:0] result_r, result_nxt;
  logic [WIN_DEPTH-1:0][NUM_SRC-1:0][EG_LIMIT_W-1:0] rd_ptr_r, rd_ptr_nxt;
  logic [WIN_DEPTH-1:0][EG_LIMIT_W-1:0] wr_ptr_r, wr_ptr_nxt;

  // Events routed to entries
  logic   [WIN_DEPTH-1:0]                               evt_done;
  logic   [WIN_DEPTH-1:0][     XLEN-1:0]                evt_result;
  logic   [WIN_DEPTH-1:0]                               evt_trap_free;
  logic   [WIN_DEPTH-1:0]                               evt_trap;
  cause_e [WIN_DEPTH-1:0]                               evt_cause;
  logic   [WIN_DEPTH-1:0][     XLEN-1:0]                evt_tval;
  logic   [WIN_DEPTH-1:0][ VSTART_W-1:0]                evt_vstart;
  logic   [WIN_DEPTH-1:0][ RD_SLOTS-1:0]                evt_rd;
  logic   [WIN_DEPTH-1:0][ RD_SLOTS-1:0][EG_ADDR_W-1:0] evt_rd_addr;
  logic   [WIN_DEPTH-1:0]                               evt_wr;
  logic   [WIN_DEPTH-1:0][EG_ADDR_W-1:0]                evt_wr_addr;
  logic   [WIN_DEPTH-1:0]                               disp_fire;
  logic   [WIN_DEPTH-1:0]                               evt_halted;
  logic   [WIN_DEPTH-1:0]                               evt_halted_wrote;
  logic   [WIN_DEPTH-1:0][ VSTART_W-1:0]                evt_halted_vstart;

  // Commit state
  logic [WIN_DEPTH-1:0] may_write_r, may_write_nxt;
  logic [WIN_DEPTH-1:0] may_read_r, may_read_nxt;
  logic [WIN_DEPTH-1:0][WIN_DEPTH-1:0] overlap;
  logic [WIN_DEPTH-1:0]                bound_ready;

  logic ff_vl_valid_r, ff_vl_valid_nxt;
  logic [WIN_IDX_W-1:0] ff_vl_entry_r, ff_vl_entry_nxt;
  logic [VL_W-1:0] ff_vl_value_r, ff_vl_value_nxt;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Overlap ignores the whole flag, which only stops pointer updates.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic ranges_meet(eg_range_t a, eg_range_t b);
    return a.valid && b.valid && (a.lo <= b.hi) && (b.lo <= a.hi);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Entries from the head up to the count are live
  function automatic logic [WIN_DEPTH-1:0] live_mask(logic [WIN_IDX_W-1:0] head,
                                                     logic [WIN_PTR_W-1:0] fill);
    for (int unsigned e = 0; e < WIN_DEPTH; e++) begin
      logic [WIN_IDX_W-1:0] age;
      age          = WIN_IDX_W'(e) - head;
      live_mask[e] = {1'b0, age} < fill;
    end
  endfunction

  // Bit [e][o] is set when live entry o is older than live entry e
  function automatic logic [WIN_DEPTH-1:0][WIN_DEPTH-1:0] age_order(logic [WIN_IDX_W-1:0] head,
                                                                    logic [WIN_DEPTH-1:0] valid);
    for (int unsigned e = 0; e < WIN_DEPTH; e++) begin
      for (int unsigned o = 0; o < WIN_DEPTH; o++) begin
        age_order[e][o] = valid[e] && valid[o] && ((WIN_IDX_W'(o) - head) < (WIN_IDX_W'(e) - head));
      end
    end
  endfunction

  function automatic logic [EG_LIMIT_W-1:0] eg_next(logic [EG_ADDR_W-1:0] addr);
    return {1'b0, addr} + EG_LIMIT_W'(1'b1);
  endfunction

  // ===========================================================================
  // Window occupancy
  // ===========================================================================

  assign head_idx    = head_ptr_r[WIN_IDX_W-1:0];
  assign tail_idx    = tail_ptr_r[WIN_IDX_W-1:0];
  assign count       = tail_ptr_r - head_ptr_r;
  assign flush_depth = i_flush_ptr - head_ptr_r;

  // Flush mask kept apart from the entry state, which must not depend on the
  // flush inputs
  always_comb begin
    for (int unsigned e = 0; e < WIN_DEPTH; e++) begin
      logic [WIN_IDX_W-1:0] age;
      age             = WIN_IDX_W'(e) - head_idx;
      o_flush_mask[e] = i_flush && live[e] && ({1'b0, age} >= flush_depth);
    end
  end

  assign live  = live_mask(head_idx, count);
  assign older = age_order(head_idx, live);

  assign free_head  = live[head_idx] && done_r[head_idx] && committed_r[head_idx];
  assign alloc_fire = i_alloc_valid && o_alloc_ready && !i_flush;

  // A flush pulls the tail back to the flush pointer and drops any allocation
  // offered in the same cycle, because that instruction is younger still.
  assign tail_ptr_nxt = i_flush ? i_flush_ptr : tail_ptr_r + WIN_PTR_W'(alloc_fire);
  assign head_ptr_nxt = head_ptr_r + WIN_PTR_W'(free_head);
  assign count_nxt    = tail_ptr_nxt - head_ptr_nxt;
  assign head_idx_nxt = head_ptr_nxt[WIN_IDX_W-1:0];

  assign live_nxt  = live_mask(head_idx_nxt, count_nxt);
  assign older_nxt = age_order(head_idx_nxt, live_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_ptr_r <= '0;
      tail_ptr_r <= '0;
    end else begin
      head_ptr_r <= head_ptr_nxt;
      tail_ptr_r <= tail_ptr_nxt;
    end
  end

  // Held low through reset so that no allocation is taken while the window clears
  assign o_alloc_ready = i_rst_n && (count < WIN_PTR_W'(WIN_DEPTH));
  assign o_alloc_ptr   = tail_ptr_r;
  assign o_head        = head_idx;
  assign o_empty       = (count == '0);

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  always_comb begin
    for (int unsigned u = 0; u < NUM_UNITS; u++) begin
      o_disp_valid[u] = 1'b0;
      o_disp_entry[u] = '0;

      // Oldest first
      for (int unsigned pos = 0; pos < WIN_DEPTH; pos++) begin
        logic [WIN_IDX_W-1:0] e;
        e = head_idx + WIN_IDX_W'(pos);
        if (!o_disp_valid[u] && live[e] && !dispatched_r[e] && !o_flush_mask[e]
            && !(i_halt_req && (i_halt_entry == e))
            && (uop_r[e].unit == unit_e'(UNIT_W'(u)))) begin
          o_disp_valid[u] = 1'b1;
          o_disp_entry[u] = e;
        end
      end

      o_disp_uop[u] = uop_r[o_disp_entry[u]];
    end

    disp_fire = '0;
    for (int unsigned u = 0; u < NUM_UNITS; u++) begin
      if (o_disp_valid[u] && i_disp_ready[u]) begin
        disp_fire[o_disp_entry[u]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Event routing
  // ===========================================================================

  // An event counts only if it names a live entry owned by the sending unit.
  always_comb begin
    for (int unsigned e = 0; e < WIN_DEPTH; e++) begin
      evt_done[e]          = 1'b0;
      evt_result[e]        = '0;
      evt_trap_free[e]     = 1'b0;
      evt_trap[e]          = 1'b0;
      evt_cause[e]         = CAUSE_ILLEGAL_INSTR;
      evt_tval[e]          = '0;
      evt_vstart[e]        = '0;
      evt_rd[e]            = '0;
      evt_rd_addr[e]       = '0;
      evt_wr[e]            = 1'b0;
      evt_wr_addr[e]       = '0;
      evt_halted[e]        = 1'b0;
      evt_halted_wrote[e]  = 1'b0;
      evt_halted_vstart[e] = '0;

      for (int unsigned u = 0; u < NUM_UNITS; u++) begin
        logic owner;
        owner = live[e] && (uop_r[e].unit == unit_e'(UNIT_W'(u)));

        if (owner && i_unit_evt[u].done && (i_unit_evt[u].done_entry == WIN_IDX_W'(e))) begin
          evt_done[e]   = 1'b1;
          evt_result[e] = i_unit_evt[u].done_result;
        end

        if (owner && i_unit_evt[u].trap_free
            && (i_unit_evt[u].trap_free_entry == WIN_IDX_W'(e))) begin
          evt_trap_free[e] = 1'b1;
        end

        if (owner && i_unit_evt[u].trap && (i_unit_evt[u].trap_entry == WIN_IDX_W'(e))) begin
          evt_trap[e]   = 1'b1;
          evt_cause[e]  = i_unit_evt[u].trap_cause;
          evt_tval[e]   = i_unit_evt[u].trap_tval;
          evt_vstart[e] = i_unit_evt[u].trap_vstart;
        end

        if (owner && i_rd_evt[u].valid && (i_rd_evt[u].entry == WIN_IDX_W'(e))) begin
          evt_rd[e]      = i_rd_evt[u].slot_valid;
          evt_rd_addr[e] = i_rd_evt[u].addr;
        end

        if (owner && i_wr_evt[u].valid && (i_wr_evt[u].entry == WIN_IDX_W'(e))) begin
          evt_wr[e]      = 1'b1;
          evt_wr_addr[e] = i_wr_evt[u].addr;
        end

        if (owner && i_unit_evt[u].halted && (i_unit_evt[u].halted_entry == WIN_IDX_W'(e))) begin
          evt_halted[e]        = 1'b1;
          evt_halted_wrote[e]  = i_unit_evt[u].halted_wrote;
          evt_halted_vstart[e] = i_unit_evt[u].halted_vstart;
        end
      end
    end
  end

  // ===========================================================================
  // Entry update
  // ===========================================================================

  always_comb begin
    uop_nxt         = uop_r;
    resolved_nxt    = resolved_r;
    committed_nxt   = committed_r;
    dispatched_nxt  = dispatched_r | disp_fire;
    done_nxt        = done_r;
    trap_free_nxt   = trap_free_r;
    trapped_nxt     = trapped_r;
    cause_nxt       = cause_r;
    tval_nxt        = tval_r;
    trap_vstart_nxt = trap_vstart_r;
    result_nxt      = result_r;
    rd_ptr_nxt      = rd_ptr_r;
    wr_ptr_nxt      = wr_ptr_r;

    for (int unsigned e = 0; e < WIN_DEPTH; e++) begin

      // Unit events
      if (evt_done[e]) begin
        done_nxt[e]      = 1'b1;
        trap_free_nxt[e] = 1'b1;
        result_nxt[e]    = evt_result[e];
      end

      if (evt_trap_free[e]) begin
        trap_free_nxt[e] = 1'b1;
      end

      if (evt_trap[e]) begin
        trapped_nxt[e]     = 1'b1;
        cause_nxt[e]       = evt_cause[e];
        tval_nxt[e]        = evt_tval[e];
        trap_vstart_nxt[e] = evt_vstart[e];
      end

      // Progress pointers
      for (int unsigned k = 0; k < RD_SLOTS; k++) begin
        if (evt_rd[e][k] && !uop_r[e].src[k].whole && (eg_next(
                evt_rd_addr[e][k]
            ) > rd_ptr_r[e][k])) begin
          rd_ptr_nxt[e][k] = eg_next(evt_rd_addr[e][k]);
        end
      end

      if (evt_wr[e] && (eg_next(evt_wr_addr[e]) > wr_ptr_r[e])) begin
        wr_ptr_nxt[e] = eg_next(evt_wr_addr[e]);
      end

      // Issue strobes
      if (i_commit && (i_commit_entry == WIN_IDX_W'(e)) && live[e]) begin
        committed_nxt[e] = 1'b1;
      end

      // New entry
      if (alloc_fire && (tail_idx == WIN_IDX_W'(e))) begin
        uop_nxt[e]         = i_alloc_uop;
        resolved_nxt[e]    = 1'b0;
        committed_nxt[e]   = 1'b0;
        dispatched_nxt[e]  = 1'b0;
        done_nxt[e]        = 1'b0;
        trap_free_nxt[e]   = i_alloc_uop.trap_free;
        trapped_nxt[e]     = 1'b0;
        cause_nxt[e]       = CAUSE_ILLEGAL_INSTR;
        tval_nxt[e]        = '0;
        trap_vstart_nxt[e] = '0;
        result_nxt[e]      = '0;
        wr_ptr_nxt[e]      = {1'b0, i_alloc_uop.dst.lo};
        for (int unsigned k = 0; k < NUM_SRC; k++) begin
          rd_ptr_nxt[e][k] = {1'b0, i_alloc_uop.src[k].lo};
        end
      end

      // The issue unit may forward a resolve in the cycle the entry is allocated.
      if (i_resolve_ok && (i_resolve_entry == WIN_IDX_W'(e))) begin
        resolved_nxt[e] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      uop_r         <= '0;
      resolved_r    <= '0;
      committed_r   <= '0;
      dispatched_r  <= '0;
      done_r        <= '0;
      trap_free_r   <= '0;
      trapped_r     <= '0;
      cause_r       <= '{default: CAUSE_ILLEGAL_INSTR};
      tval_r        <= '0;
      trap_vstart_r <= '0;
      result_r      <= '0;
      rd_ptr_r      <= '0;
      wr_ptr_r      <= '0;
    end else begin
      uop_r         <= uop_nxt;
      resolved_r    <= resolved_nxt;
      committed_r   <= committed_nxt;
      dispatched_r  <= dispatched_nxt;
      done_r        <= done_nxt;
      trap_free_r   <= trap_free_nxt;
      trapped_r     <= trapped_nxt;
      cause_r       <= cause_nxt;
      tval_r        <= tval_nxt;
      trap_vstart_r <= trap_vstart_nxt;
      result_r      <= result_nxt;
      rd_ptr_r      <= rd_ptr_nxt;
      wr_ptr_r      <= wr_ptr_nxt;
    end
  end

  // ===========================================================================
  // Chaining limits
  // ===========================================================================

  chv_seq_limits u_limits (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_live      (live),
    .i_older     (older),
    .i_flush_mask(o_flush_mask),
    .i_free_head (free_head),
    .i_head      (head_idx),
    .i_uop       (uop_r),
    .i_done      (done_r),
    .i_rd_ptr    (rd_ptr_r),
    .i_wr_ptr    (wr_ptr_r),
    .o_rd_limit  (o_rd_limit),
    .o_wr_limit  (o_wr_limit)
  );

  // ===========================================================================
  // Write permission
  // ===========================================================================

  // A resolved entry can no longer be killed, so its loads may read. An older
  // trap or a stop can still remove it.
  assign may_read_nxt = live_nxt & resolved_nxt;

  always_comb begin
    for (int unsigned e = 0; e < WIN_DEPTH; e++) begin
      may_write_nxt[e] = live_nxt[e] && resolved_nxt[e];
      for (int unsigned o = 0; o < WIN_DEPTH; o++) begin
        if (older_nxt[e][o] && !committed_nxt[o]) begin
          may_write_nxt[e] = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Work bound
  // ===========================================================================

  // Any range of an older entry o that meets a range of entry e it must not
  // pass: RAW, WAR and WAW alike
  always_comb begin
    for (int unsigned e = 0; e < WIN_DEPTH; e++) begin
      for (int unsigned o = 0; o < WIN_DEPTH; o++) begin
        overlap[e][o] = ranges_meet(uop_r[o].dst, uop_r[e].dst);
        for (int unsigned k = 0; k < NUM_SRC; k++) begin
          overlap[e][o] = overlap[e][o] || ranges_meet(uop_r[o].dst, uop_r[e].src[k]) ||
              ranges_meet(uop_r[o].src[k], uop_r[e].dst);
        end
      end
    end
  end

  chv_seq_work u_work (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_live     (live),
    .i_older    (older),
    .i_overlap  (overlap),
    .i_uop      (uop_r),
    .i_done     (done_r),
    .i_trap_free(trap_free_r),
    .i_may_write(may_write_r),
    .i_rd_ptr   (rd_ptr_r),
    .i_wr_ptr   (wr_ptr_r),
    .o_ready    (bound_ready)
  );

  // ===========================================================================
  // First-fault vl
  // ===========================================================================

  always_comb begin
    ff_vl_valid_nxt = 1'b0;
    ff_vl_entry_nxt = ff_vl_entry_r;
    ff_vl_value_nxt = ff_vl_value_r;
    for (int unsigned u = 0; u < NUM_UNITS; u++) begin
      logic [WIN_IDX_W-1:0] e;
      e = i_unit_evt[u].ff_vl_entry;
      if (i_unit_evt[u].ff_vl && live[e] && !o_flush_mask[e]
          && (uop_r[e].unit == unit_e'(UNIT_W'(u)))) begin
        ff_vl_valid_nxt = 1'b1;
        ff_vl_entry_nxt = e;
        ff_vl_value_nxt = i_unit_evt[u].ff_vl_value;
      end
    end
  end

  // ===========================================================================
  // Derived registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      may_write_r   <= '0;
      may_read_r    <= '0;
      ff_vl_valid_r <= 1'b0;
      ff_vl_entry_r <= '0;
      ff_vl_value_r <= '0;
    end else begin
      may_write_r   <= may_write_nxt;
      may_read_r    <= may_read_nxt;
      ff_vl_valid_r <= ff_vl_valid_nxt;
      ff_vl_entry_r <= ff_vl_entry_nxt;
      ff_vl_value_r <= ff_vl_value_nxt;
    end
  end

  // ===========================================================================
  // Halt
  // ===========================================================================

  chv_seq_halt u_halt (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_halt_req         (i_halt_req),
    .i_halt_entry       (i_halt_entry),
    .i_live             (live),
    .i_uop              (uop_r),
    .i_resolved         (resolved_r),
    .i_dispatched       (dispatched_r),
    .i_done             (done_r),
    .i_trapped          (trapped_r),
    .i_trap_vstart      (trap_vstart_r),
    .i_evt_halted       (evt_halted),
    .i_evt_halted_wrote (evt_halted_wrote),
    .i_evt_halted_vstart(evt_halted_vstart),
    .o_halt             (o_halt),
    .o_halted           (o_halted),
    .o_halted_wrote     (o_halted_wrote),
    .o_halted_vstart    (o_halted_vstart),
    .o_halted_done      (o_halted_done)
  );

  assign o_halt_entry = i_halt_entry;

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    o_store_pending  = 1'b0;
    o_access_pending = 1'b0;
    for (int unsigned e = 0; e < WIN_DEPTH; e++) begin
      o_commit_ok[e] = live[e] && resolved_r[e] && trap_free_r[e] && !trapped_r[e]
                    && bound_ready[e]
                    && (!uop_r[e].scalar_dst || done_r[e]);

      if (live[e] && !done_r[e] && (uop_r[e].unit == UNIT_LSU)) begin
        o_access_pending = 1'b1;
        o_store_pending  = o_store_pending | uop_r[e].mem_store;
      end
    end
  end

  assign o_trapped     = trapped_r & live;
  assign o_trap_cause  = cause_r;
  assign o_trap_tval   = tval_r;
  assign o_trap_vstart = trap_vstart_r;
  assign o_result      = result_r;
  assign o_ff_vl_valid = ff_vl_valid_r;
  assign o_ff_vl_entry = ff_vl_entry_r;
  assign o_ff_vl_value = ff_vl_value_r;
  assign o_may_write   = may_write_r;
  assign o_may_read    = may_read_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Assertions are checked in simulation, not counted as design coverage
  // verilator coverage_off
`ifndef SYNTHESIS
  chv_seq_no_alloc_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_ready |-> (count < WIN_PTR_W'(WIN_DEPTH)));

  chv_seq_no_alloc_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flush |-> !(i_alloc_valid && o_alloc_ready));

  chv_seq_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count <= WIN_PTR_W'(WIN_DEPTH));

  chv_seq_flush_ptr_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> (flush_depth <= count));

  chv_seq_flush_keeps_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flush |-> ((o_flush_mask & committed_r) == '0));

  chv_seq_read_before_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (may_write_r & ~may_read_r) == '0);

  chv_seq_commit_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit |-> o_commit_ok[i_commit_entry]);

  chv_seq_resolve_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_resolve_ok |-> (live[i_resolve_entry] || (alloc_fire && (i_resolve_entry == tail_idx))));

  chv_seq_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      may_write_r & ~committed_r & live
  ));

  chv_seq_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        o_alloc_ready,
        o_disp_valid,
        o_commit_ok,
        o_trapped,
        o_may_write,
        o_may_read,
        o_flush_mask,
        o_ff_vl_valid,
        o_empty
      }
  ));

  // Entries whose unit has reported a halt
  logic [WIN_DEPTH-1:0] halted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      halted_r <= '0;
    end else begin
      for (int unsigned e = 0; e < WIN_DEPTH; e++) begin
        if (alloc_fire && (tail_idx == WIN_IDX_W'(e))) begin
          halted_r[e] <= 1'b0;
        end else if (evt_halted[e]) begin
          halted_r[e] <= 1'b1;
        end
      end
    end
  end

  chv_seq_halt_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_halt |-> live[o_halt_entry] && resolved_r[o_halt_entry] && dispatched_r[o_halt_entry]);

  chv_seq_halt_uncommitted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_halt_req |-> !committed_r[i_halt_entry] && !(i_commit && (i_commit_entry == i_halt_entry)));

  chv_seq_halt_no_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_halt_req |-> !alloc_fire);

  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit_checks
    chv_seq_disp_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_disp_valid[u] |-> (live[o_disp_entry[u]] && !dispatched_r[o_disp_entry[u]]));

    chv_seq_no_write_after_halt :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_evt[u].valid |-> !halted_r[i_wr_evt[u].entry]);

    chv_seq_write_permitted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_evt[u].valid |-> o_may_write[i_wr_evt[u].entry]);

    chv_seq_write_in_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_evt[u].valid |-> ({1'b0, i_wr_evt[u].addr} < o_wr_limit[i_wr_evt[u].entry]));

    for (genvar k = 0; k < RD_SLOTS; k++) begin : g_slot
      chv_seq_read_in_limit :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_rd_evt[u].valid && i_rd_evt[u].slot_valid[k])
        |-> ({1'b0, i_rd_evt[u].addr[k]} < o_rd_limit[i_rd_evt[u].entry][k]));
    end
  end

  // Shadow copies for the monotonic checks. Verilator samples a combinational
  // antecedent after the edge, so the checks compare registers only.
  logic [WIN_DEPTH-1:0]                                 stayed_r;
  logic [WIN_DEPTH-1:0]                                 committed_prev_r;
  logic [WIN_DEPTH-1:0][EG_LIMIT_W-1:0]                 wr_ptr_prev_r;
  logic [WIN_DEPTH-1:0][   NUM_SRC-1:0][EG_LIMIT_W-1:0] rd_ptr_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stayed_r         <= '0;
      committed_prev_r <= '0;
      wr_ptr_prev_r    <= '0;
      rd_ptr_prev_r    <= '0;
    end else begin
      for (int unsigned e = 0; e < WIN_DEPTH; e++) begin
        stayed_r[e] <= live[e] && !o_flush_mask[e] && !(free_head && (head_idx == WIN_IDX_W'(e)));
      end
      committed_prev_r <= committed_r;
      wr_ptr_prev_r    <= wr_ptr_r;
      rd_ptr_prev_r    <= rd_ptr_r;
    end
  end

  for (genvar e = 0; e < WIN_DEPTH; e++) begin : g_entry_checks
    chv_seq_committed_monotonic :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (stayed_r[e] && committed_prev_r[e]) |-> committed_r[e]);

    chv_seq_commit_needs_resolve :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (live[e] && committed_r[e]) |-> resolved_r[e]);

    chv_seq_wr_ptr_monotonic :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stayed_r[e] |-> (wr_ptr_r[e] >= wr_ptr_prev_r[e]));

    chv_seq_wr_ptr_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (live[e] && uop_r[e].dst.valid)
      |-> ((wr_ptr_r[e] >= {1'b0, uop_r[e].dst.lo}) && (wr_ptr_r[e] <= eg_next(
        uop_r[e].dst.hi
    ))));

    for (genvar k = 0; k < NUM_SRC; k++) begin : g_operand
      chv_seq_rd_ptr_monotonic :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stayed_r[e] |-> (rd_ptr_r[e][k] >= rd_ptr_prev_r[e][k]));

      chv_seq_rd_ptr_in_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (live[e] && uop_r[e].src[k].valid)
        |-> ((rd_ptr_r[e][k] >= {1'b0, uop_r[e].src[k].lo})
             && (rd_ptr_r[e][k] <= eg_next(
          uop_r[e].src[k].hi
      ))));
    end
  end
`endif
  // verilator coverage_on

endmodule
