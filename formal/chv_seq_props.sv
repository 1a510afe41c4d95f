// =============================================================================
// chv_seq_props.sv : sequencer hazard, commit and stop properties
// =============================================================================

// The port names match the sequencer's own ports and state, so the module is
// bound into chv_sequencer with implicit connections (chv_seq_bind.sv). Each
// property is an immediate assertion under FORMAL and a concurrent assertion
// otherwise.

// Struct fields and several window ports are read only by some properties,
// and the group selection only by the formal runs.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module chv_seq_props
  import chv_pkg::*;
#(
  // Property groups under FORMAL (bit 0 RAW, 1 WAR and WAW, 2 commit, 3 window
  // and dispatch, 4 stop, 5 model agreement, 6 progress)
  parameter logic [6:0] GROUPS = 7'b0111111
) (
  input logic                                              i_clk,
  input logic                                              i_rst_n,

  // Sequencer ports
  input logic                                              i_alloc_valid,
  input logic                                              o_alloc_ready,
  input logic [WIN_PTR_W-1:0]                              o_alloc_ptr,
  input logic                                              i_resolve_ok,
  input logic [WIN_IDX_W-1:0]                              i_resolve_entry,
  input logic                                              i_commit,
  input logic [WIN_IDX_W-1:0]                              i_commit_entry,
  input logic                                              i_flush,
  input logic [WIN_PTR_W-1:0]                              i_flush_ptr,
  input logic                                              i_halt_req,
  input logic [WIN_IDX_W-1:0]                              i_halt_entry,
  input logic                                              o_halt,
  input logic [WIN_IDX_W-1:0]                              o_halt_entry,
  input logic                                              o_halted,
  input logic [WIN_DEPTH-1:0]                              o_trapped,
  input logic                                              o_empty,
  input logic [NUM_UNITS-1:0]                              o_disp_valid,
  input logic [NUM_UNITS-1:0][WIN_IDX_W-1:0]               o_disp_entry,
  input logic [NUM_UNITS-1:0]                              i_disp_ready,
  input unit_evt_t [NUM_UNITS-1:0]                         i_unit_evt,
  input vrf_rd_req_t [NUM_UNITS-1:0]                       i_rd_evt,
  input vrf_wr_req_t [NUM_UNITS-1:0]                       i_wr_evt,
  input logic [WIN_IDX_W-1:0]                              o_head,
  input logic [WIN_DEPTH-1:0][NUM_SRC-1:0][EG_LIMIT_W-1:0] o_rd_limit,
  input logic [WIN_DEPTH-1:0][EG_LIMIT_W-1:0]              o_wr_limit,
  input logic [WIN_DEPTH-1:0]                              o_may_write,
  input logic [WIN_DEPTH-1:0]                              o_may_read,
  input logic [WIN_DEPTH-1:0]                              o_flush_mask,

  // Sequencer state
  input logic [WIN_PTR_W-1:0]                              head_ptr_r,
  input logic [WIN_PTR_W-1:0]                              tail_ptr_r,
  input logic [WIN_DEPTH-1:0]                              live,
  input uop_t [WIN_DEPTH-1:0]                              uop_r,
  input logic [WIN_DEPTH-1:0]                              resolved_r,
  input logic [WIN_DEPTH-1:0]                              committed_r,
  input logic [WIN_DEPTH-1:0]                              dispatched_r,
  input logic [WIN_DEPTH-1:0]                              done_r,
  input logic [WIN_DEPTH-1:0][NUM_SRC-1:0][EG_LIMIT_W-1:0] rd_ptr_r,
  input logic [WIN_DEPTH-1:0][EG_LIMIT_W-1:0]              wr_ptr_r
);

  localparam int unsigned W         = WIN_DEPTH;
  localparam int unsigned MASK_OPND = 32'(OPND_VM);

  function automatic logic holds(eg_range_t range, logic [EG_ADDR_W-1:0] addr);
    return range.valid && (addr >= range.lo) && (addr <= range.hi);
  endfunction

  function automatic logic ranges_meet(eg_range_t a, eg_range_t b);
    return a.valid && b.valid && (a.lo <= b.hi) && (b.lo <= a.hi);
  endfunction

  function automatic logic [EG_LIMIT_W-1:0] eg_next(logic [EG_ADDR_W-1:0] addr);
    return {1'b0, addr} + EG_LIMIT_W'(1'b1);
  endfunction

  function automatic logic [EG_LIMIT_W-1:0] at_least(logic [EG_LIMIT_W-1:0] value,
                                                     logic [EG_ADDR_W-1:0]  floor);
    return (value > {1'b0, floor}) ? value : {1'b0, floor};
  endfunction

  // ===========================================================================
  // Window model
  // ===========================================================================

  logic [WIN_PTR_W-1:0]                 model_head_r;
  logic [WIN_PTR_W-1:0]                 model_tail_r;
  logic [WIN_PTR_W-1:0]                 model_count;
  logic [WIN_PTR_W-1:0]                 flush_depth;
  logic [WIN_IDX_W-1:0]                 model_head_idx;
  logic [WIN_IDX_W-1:0]                 alloc_idx;
  logic [W-1:0][WIN_IDX_W-1:0]          age;
  logic [W-1:0]                         model_live;
  logic [W-1:0][W-1:0]                  ahead;
  logic                                 alloc_fire;
  logic                                 free_head;

  logic [W-1:0]                         model_resolved_r;
  logic [W-1:0]                         model_committed_r;
  logic [W-1:0]                         model_dispatched_r;
  logic [W-1:0]                         model_done_r;
  logic [W-1:0][EG_LIMIT_W-1:0]         wr_mark_r;
  logic [W-1:0][RD_SLOTS-1:0][EG_LIMIT_W-1:0] rd_mark_r;

  assign model_count    = model_tail_r - model_head_r;
  assign model_head_idx = model_head_r[WIN_IDX_W-1:0];
  assign alloc_idx      = model_tail_r[WIN_IDX_W-1:0];
  assign flush_depth    = i_flush_ptr - model_head_r;
  assign alloc_fire     = i_alloc_valid && o_alloc_ready && !i_flush;

  // ahead[e][o]: o is live and older than e
  always_comb begin
    for (int unsigned e = 0; e < W; e++) begin
      age[e]        = WIN_IDX_W'(e) - model_head_idx;
      model_live[e] = {1'b0, age[e]} < model_count;
    end
    for (int unsigned e = 0; e < W; e++) begin
      for (int unsigned o = 0; o < W; o++) begin
        ahead[e][o] = model_live[e] && model_live[o] && (age[o] < age[e]);
      end
    end
  end

  assign free_head = model_live[model_head_idx] && model_done_r[model_head_idx]
                  && model_committed_r[model_head_idx];

  // ===========================================================================
  // Events seen by the model
  // ===========================================================================

  logic [W-1:0]                         disp_fire;
  logic [W-1:0]                         done_seen;
  logic [W-1:0]                         halted_seen;
  logic [W-1:0]                         write_seen;
  logic [W-1:0][EG_ADDR_W-1:0]          write_addr;
  logic [W-1:0][RD_SLOTS-1:0]           read_seen;
  logic [W-1:0][RD_SLOTS-1:0][EG_ADDR_W-1:0] read_addr;

  always_comb begin
    disp_fire   = '0;
    done_seen   = '0;
    halted_seen = '0;
    write_seen  = '0;
    write_addr  = '0;
    read_seen   = '0;
    read_addr   = '0;
    for (int unsigned u = 0; u < NUM_UNITS; u++) begin
      if (o_disp_valid[u] && i_disp_ready[u]) begin
        disp_fire[o_disp_entry[u]] = 1'b1;
      end
      for (int unsigned e = 0; e < W; e++) begin
        logic owner;
        owner = model_live[e] && (uop_r[e].unit == unit_e'(UNIT_W'(u)));
        if (owner && i_unit_evt[u].done && (i_unit_evt[u].done_entry == WIN_IDX_W'(e))) begin
          done_seen[e] = 1'b1;
        end
        if (owner && i_unit_evt[u].halted && (i_unit_evt[u].halted_entry == WIN_IDX_W'(e))) begin
          halted_seen[e] = 1'b1;
        end
        if (owner && i_wr_evt[u].valid && (i_wr_evt[u].entry == WIN_IDX_W'(e))) begin
          write_seen[e] = 1'b1;
          write_addr[e] = i_wr_evt[u].addr;
        end
        if (owner && i_rd_evt[u].valid && (i_rd_evt[u].entry == WIN_IDX_W'(e))) begin
          read_seen[e] = i_rd_evt[u].slot_valid;
          read_addr[e] = i_rd_evt[u].addr;
        end
      end
    end
  end

  // ===========================================================================
  // Model state
  // ===========================================================================

  // A mark is one past the highest EG written (or read) so far, 0 before the
  // first event. Unlike the sequencer's pointers it ignores the range and the
  // whole flag.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_head_r       <= '0;
      model_tail_r       <= '0;
      model_resolved_r   <= '0;
      model_committed_r  <= '0;
      model_dispatched_r <= '0;
      model_done_r       <= '0;
      wr_mark_r          <= '0;
      rd_mark_r          <= '0;
    end else begin
      model_head_r <= model_head_r + WIN_PTR_W'(free_head);
      model_tail_r <= i_flush ? i_flush_ptr : model_tail_r + WIN_PTR_W'(alloc_fire);

      for (int unsigned e = 0; e < W; e++) begin
        if (alloc_fire && (alloc_idx == WIN_IDX_W'(e))) begin
          model_committed_r[e]  <= 1'b0;
          model_dispatched_r[e] <= 1'b0;
          model_done_r[e]       <= 1'b0;
          wr_mark_r[e]          <= '0;
          rd_mark_r[e]          <= '0;
        end else begin
          if (i_commit && (i_commit_entry == WIN_IDX_W'(e)) && model_live[e]) begin
            model_committed_r[e] <= 1'b1;
          end
          if (disp_fire[e]) begin
            model_dispatched_r[e] <= 1'b1;
          end
          if (done_seen[e]) begin
            model_done_r[e] <= 1'b1;
          end
          if (write_seen[e] && (eg_next(write_addr[e]) > wr_mark_r[e])) begin
            wr_mark_r[e] <= eg_next(write_addr[e]);
          end
          for (int unsigned k = 0; k < RD_SLOTS; k++) begin
            if (read_seen[e][k] && (eg_next(read_addr[e][k]) > rd_mark_r[e][k])) begin
              rd_mark_r[e][k] <= eg_next(read_addr[e][k]);
            end
          end
        end

        // A resolve may come with the allocation of its entry
        if (i_resolve_ok && (i_resolve_entry == WIN_IDX_W'(e))) begin
          model_resolved_r[e] <= 1'b1;
        end else if (alloc_fire && (alloc_idx == WIN_IDX_W'(e))) begin
          model_resolved_r[e] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Read after write
  // ===========================================================================

  // A granted read of EG a for entry e needs every older live writer that is
  // not done and whose destination holds a to have written a already.
  logic raw_ok;

  always_comb begin
    raw_ok = 1'b1;
    for (int unsigned u = 0; u < NUM_UNITS; u++) begin
      for (int unsigned k = 0; k < RD_SLOTS; k++) begin
        logic [WIN_IDX_W-1:0] e;
        logic [EG_ADDR_W-1:0] addr;
        e    = i_rd_evt[u].entry;
        addr = i_rd_evt[u].addr[k];
        if (i_rd_evt[u].valid && i_rd_evt[u].slot_valid[k] && model_live[e]) begin
          for (int unsigned o = 0; o < W; o++) begin
            if (ahead[e][o] && !model_done_r[o] && holds(uop_r[o].dst, addr)
                && (wr_mark_r[o] <= {1'b0, addr})) begin
              raw_ok = 1'b0;
            end
          end
        end
      end
    end
  end

  // The registered read limit never exceeds the write pointer of an older
  // overlapping writer
  logic rd_limit_ok;

  always_comb begin
    rd_limit_ok = 1'b1;
    for (int unsigned e = 0; e < W; e++) begin
      for (int unsigned k = 0; k < NUM_SRC; k++) begin
        for (int unsigned o = 0; o < W; o++) begin
          if (ahead[e][o] && !model_done_r[o] && ranges_meet(uop_r[o].dst, uop_r[e].src[k])
              && (o_rd_limit[e][k] > wr_ptr_r[o])) begin
            rd_limit_ok = 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Write after read and write after write
  // ===========================================================================

  // A granted write of EG a for entry e needs every older live entry that is
  // not done to have passed a: its writes, and the reads of each source that
  // holds a. Whole ranges and the mask operand count as never passed.
  logic war_ok;
  logic waw_ok;

  always_comb begin
    war_ok = 1'b1;
    waw_ok = 1'b1;
    for (int unsigned u = 0; u < NUM_UNITS; u++) begin
      logic [WIN_IDX_W-1:0] e;
      logic [EG_ADDR_W-1:0] addr;
      e    = i_wr_evt[u].entry;
      addr = i_wr_evt[u].addr;
      if (i_wr_evt[u].valid && model_live[e]) begin
        for (int unsigned o = 0; o < W; o++) begin
          if (ahead[e][o] && !model_done_r[o]) begin
            if (holds(uop_r[o].dst, addr) && (wr_mark_r[o] <= {1'b0, addr})) begin
              waw_ok = 1'b0;
            end
            for (int unsigned k = 0; k < NUM_SRC; k++) begin
              if (holds(uop_r[o].src[k], addr)) begin
                if ((k == MASK_OPND) || uop_r[o].src[k].whole
                    || (rd_mark_r[o][k%RD_SLOTS] <= {1'b0, addr})) begin
                  war_ok = 1'b0;
                end
              end
            end
          end
        end
      end
    end
  end

  // The same for the write limit against older writers and readers
  logic wr_limit_ok;

  always_comb begin
    wr_limit_ok = 1'b1;
    for (int unsigned e = 0; e < W; e++) begin
      for (int unsigned o = 0; o < W; o++) begin
        if (ahead[e][o] && !model_done_r[o]) begin
          if (ranges_meet(uop_r[o].dst, uop_r[e].dst) && (o_wr_limit[e] > wr_ptr_r[o])) begin
            wr_limit_ok = 1'b0;
          end
          for (int unsigned k = 0; k < NUM_SRC; k++) begin
            if (ranges_meet(uop_r[o].src[k], uop_r[e].dst) && (o_wr_limit[e] > rd_ptr_r[o][k])) begin
              wr_limit_ok = 1'b0;
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Commit rule
  // ===========================================================================

  logic [W-1:0] committed_prev_r;
  logic [W-1:0] stayed_r;
  logic         permit_ok;
  logic         read_ok;
  logic         order_ok;
  logic         one_writer_ok;
  logic         monotonic_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      committed_prev_r <= '0;
      stayed_r         <= '0;
    end else begin
      committed_prev_r <= committed_r & live;
      for (int unsigned e = 0; e < W; e++) begin
        stayed_r[e] <= model_live[e] && !o_flush_mask[e]
                    && !(free_head && (model_head_idx == WIN_IDX_W'(e)));
      end
    end
  end

  always_comb begin
    permit_ok    = 1'b1;
    read_ok      = 1'b1;
    order_ok     = 1'b1;
    monotonic_ok = 1'b1;
    for (int unsigned e = 0; e < W; e++) begin
      if (o_may_write[e] && !(model_live[e] && model_resolved_r[e])) begin
        permit_ok = 1'b0;
      end

      // Loads read ahead exactly while resolved and live
      if (o_may_read[e] != (model_live[e] && model_resolved_r[e])) begin
        read_ok = 1'b0;
      end
      for (int unsigned o = 0; o < W; o++) begin
        if (o_may_write[e] && ahead[e][o] && !model_committed_r[o]) begin
          permit_ok = 1'b0;
        end
        if (ahead[e][o] && committed_r[e] && !committed_r[o]) begin
          order_ok = 1'b0;
        end
      end
      if (stayed_r[e] && committed_prev_r[e] && !committed_r[e]) begin
        monotonic_ok = 1'b0;
      end
    end
  end

  always_comb begin
    logic [W-1:0] writers;
    writers       = o_may_write & ~model_committed_r & model_live;
    one_writer_ok = (writers & (writers - W'(1'b1))) == '0;
  end

  // ===========================================================================
  // Window and dispatch
  // ===========================================================================

  logic alloc_ok;
  logic window_ok;
  logic flush_ok;
  logic dispatch_ok;

  assign alloc_ok  = (model_count <= WIN_PTR_W'(W))
                  && (o_alloc_ready == (model_count < WIN_PTR_W'(W)));
  assign window_ok = (o_head == model_head_idx) && (o_alloc_ptr == model_tail_r)
                  && (head_ptr_r == model_head_r) && (o_empty == (model_count == '0));

  always_comb begin
    flush_ok = 1'b1;
    for (int unsigned e = 0; e < W; e++) begin
      if (o_flush_mask[e] != (i_flush && model_live[e] && ({1'b0, age[e]} >= flush_depth))) begin
        flush_ok = 1'b0;
      end
      if (o_flush_mask[e] && model_committed_r[e]) begin
        flush_ok = 1'b0;
      end
    end
  end

  // Exactly once to its own unit, oldest first, never in the cycle of its
  // allocation, flush or halt
  always_comb begin
    dispatch_ok = 1'b1;
    for (int unsigned u = 0; u < NUM_UNITS; u++) begin
      logic [WIN_IDX_W-1:0] e;
      e = o_disp_entry[u];
      if (o_disp_valid[u] && i_disp_ready[u]) begin
        if (!model_live[e] || model_dispatched_r[e] || o_flush_mask[e]
            || (uop_r[e].unit != unit_e'(UNIT_W'(u)))
            || (i_halt_req && (i_halt_entry == e))) begin
          dispatch_ok = 1'b0;
        end
        for (int unsigned o = 0; o < W; o++) begin
          if (ahead[e][o] && !model_dispatched_r[o] && (uop_r[o].unit == uop_r[e].unit)) begin
            dispatch_ok = 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stop
  // ===========================================================================

  logic halt_req_prev_r;
  logic answer_prev_r;
  logic halted_prev_r;
  logic younger_ok;
  logic halt_ok;
  logic halted_ok;
  logic quiet_ok;
  logic resolve_held_ok;

  // Conditions under which the halt answer may be given for the requested
  // entry: the sequencer answers for an entry no unit holds, a unit answers
  // for its own entry, and a finished or trapped entry answers at once.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      halt_req_prev_r <= 1'b0;
      answer_prev_r   <= 1'b0;
      halted_prev_r   <= 1'b0;
    end else begin
      halt_req_prev_r <= i_halt_req;
      answer_prev_r   <= i_halt_req
                      && (!model_live[i_halt_entry] || !model_resolved_r[i_halt_entry]
                          || !model_dispatched_r[i_halt_entry] || model_done_r[i_halt_entry]
                          || o_trapped[i_halt_entry] || halted_seen[i_halt_entry]);
      halted_prev_r   <= o_halted;
    end
  end

  // The flush of the younger entries may come in the first cycle of the
  // request, so a younger entry may be live only while it is being flushed.
  always_comb begin
    younger_ok = 1'b1;
    for (int unsigned e = 0; e < W; e++) begin
      if (i_halt_req && ahead[e][i_halt_entry] && !o_flush_mask[e]) begin
        younger_ok = 1'b0;
      end
    end
  end

  assign halt_ok   = !o_halt || (i_halt_req && (o_halt_entry == i_halt_entry)
                                 && model_live[i_halt_entry] && model_resolved_r[i_halt_entry]
                                 && model_dispatched_r[i_halt_entry]
                                 && !model_done_r[i_halt_entry]);
  assign halted_ok = !o_halted || (halt_req_prev_r && (halted_prev_r || answer_prev_r));

  // Once answered, the target writes nothing more while the request is held
  assign quiet_ok  = !(i_halt_req && o_halted && write_seen[i_halt_entry]);

  // The sequencer answers at once for an unresolved target, so quiet_ok holds
  // only because the issue unit sends no resolve while the halt is requested.
  // The formal harness is built to the same rule, and the simulations check
  // the issue unit against it.
  assign resolve_held_ok = !(i_halt_req && i_resolve_ok);

  // ===========================================================================
  // Progress
  // ===========================================================================

  // Cycles since the commit strobe of an entry that is not done. The bound
  // holds only while every unit keeps working at its rated speed, so the
  // simulator checks it only when CHV_SEQ_PROGRESS is defined.
  logic [W-1:0][BOUND_W-1:0] since_commit_r;
  logic                      progress_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_commit_r <= '0;
    end else begin
      for (int unsigned e = 0; e < W; e++) begin
        if (i_commit && (i_commit_entry == WIN_IDX_W'(e)) && model_live[e]) begin
          since_commit_r[e] <= BOUND_W'(1'b1);
        end else if (model_live[e] && model_committed_r[e] && !model_done_r[e] && !done_seen[e]
                     && (since_commit_r[e] != '1)) begin
          since_commit_r[e] <= since_commit_r[e] + BOUND_W'(1'b1);
        end
      end
    end
  end

  always_comb begin
    progress_ok = 1'b1;
    for (int unsigned e = 0; e < W; e++) begin
      if (model_live[e] && model_committed_r[e] && !model_done_r[e] && !done_seen[e]
          && (since_commit_r[e] > BOUND_W'(COMMIT_BOUND))) begin
        progress_ok = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Agreement of the model with the sequencer
  // ===========================================================================

  logic agree_ok;

  always_comb begin
    agree_ok = (live == model_live) && (head_ptr_r == model_head_r) && (tail_ptr_r == model_tail_r)
            && (model_count <= WIN_PTR_W'(W));
    for (int unsigned e = 0; e < W; e++) begin
      if (model_live[e]) begin
        if ((resolved_r[e] != model_resolved_r[e]) || (committed_r[e] != model_committed_r[e])
            || (dispatched_r[e] != model_dispatched_r[e]) || (done_r[e] != model_done_r[e])) begin
          agree_ok = 1'b0;
        end
        if (uop_r[e].dst.valid && (wr_ptr_r[e] != at_least(wr_mark_r[e], uop_r[e].dst.lo))) begin
          agree_ok = 1'b0;
        end
        for (int unsigned k = 0; k < NUM_SRC; k++) begin
          if (uop_r[e].src[k].valid
              && (rd_ptr_r[e][k] != (((k == MASK_OPND) || uop_r[e].src[k].whole)
                                     ? {1'b0, uop_r[e].src[k].lo}
                                     : at_least(rd_mark_r[e][k%RD_SLOTS], uop_r[e].src[k].lo)))) begin
            agree_ok = 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      if (GROUPS[0]) assert (raw_ok);
      if (GROUPS[0]) assert (rd_limit_ok);
      if (GROUPS[1]) assert (war_ok);
      if (GROUPS[1]) assert (waw_ok);
      if (GROUPS[1]) assert (wr_limit_ok);
      if (GROUPS[2]) assert (permit_ok);
      if (GROUPS[2]) assert (read_ok);
      if (GROUPS[2]) assert (order_ok);
      if (GROUPS[2]) assert (one_writer_ok);
      if (GROUPS[2]) assert (monotonic_ok);
      if (GROUPS[3]) assert (alloc_ok);
      if (GROUPS[3]) assert (window_ok);
      if (GROUPS[3]) assert (flush_ok);
      if (GROUPS[3]) assert (dispatch_ok);
      if (GROUPS[4]) assert (younger_ok);
      if (GROUPS[4]) assert (halt_ok);
      if (GROUPS[4]) assert (halted_ok);
      if (GROUPS[4]) assert (quiet_ok);
      if (GROUPS[4]) assert (resolve_held_ok);
      if (GROUPS[5]) assert (agree_ok);
      if (GROUPS[6]) assert (progress_ok);
    end
  end
`else
  chv_seq_raw : assert property (@(posedge i_clk) disable iff (!i_rst_n) raw_ok);
  chv_seq_war : assert property (@(posedge i_clk) disable iff (!i_rst_n) war_ok);
  chv_seq_waw : assert property (@(posedge i_clk) disable iff (!i_rst_n) waw_ok);
  chv_seq_rd_limit : assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_limit_ok);
  chv_seq_wr_limit : assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_limit_ok);

  chv_seq_permit : assert property (@(posedge i_clk) disable iff (!i_rst_n) permit_ok);
  chv_seq_read_permit : assert property (@(posedge i_clk) disable iff (!i_rst_n) read_ok);
  chv_seq_commit_order : assert property (@(posedge i_clk) disable iff (!i_rst_n) order_ok);
  chv_seq_single_writer : assert property (@(posedge i_clk) disable iff (!i_rst_n) one_writer_ok);
  chv_seq_commit_kept : assert property (@(posedge i_clk) disable iff (!i_rst_n) monotonic_ok);

  chv_seq_alloc_room : assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_ok);
  chv_seq_window : assert property (@(posedge i_clk) disable iff (!i_rst_n) window_ok);
  chv_seq_flush_mask : assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_ok);
  chv_seq_dispatch_once : assert property (@(posedge i_clk) disable iff (!i_rst_n) dispatch_ok);

  chv_seq_halt_younger : assert property (@(posedge i_clk) disable iff (!i_rst_n) younger_ok);
  chv_seq_halt_target : assert property (@(posedge i_clk) disable iff (!i_rst_n) halt_ok);
  chv_seq_halted_answer : assert property (@(posedge i_clk) disable iff (!i_rst_n) halted_ok);
  chv_seq_halted_quiet : assert property (@(posedge i_clk) disable iff (!i_rst_n) quiet_ok);
  chv_seq_resolve_held : assert property (@(posedge i_clk) disable iff (!i_rst_n) resolve_held_ok);

  chv_seq_model_agree : assert property (@(posedge i_clk) disable iff (!i_rst_n) agree_ok);

`ifdef CHV_SEQ_PROGRESS
  chv_seq_progress : assert property (@(posedge i_clk) disable iff (!i_rst_n) progress_ok);
`endif
`endif

endmodule
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
