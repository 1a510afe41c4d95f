// =============================================================================
// chv_fpu_wb.sv : FP16 unit write-back queue
// =============================================================================

module chv_fpu_wb
  import chv_pkg::*;
  import chv_fpu_pkg::*;
#(
  parameter int unsigned PORTS = 2 * LANES
) (
  input logic i_clk,
  input logic i_rst_n,

  // Sequencer state
  input logic [WIN_DEPTH-1:0][EG_LIMIT_W-1:0] i_wr_limit,
  input logic [WIN_DEPTH-1:0]                 i_may_write,
  input logic [WIN_DEPTH-1:0]                 i_flush_mask,
  input logic [WIN_DEPTH-1:0]                 i_abandon_mask,

  // Slot allocation and the open group
  input  fpu_slot_t              i_push,
  input  logic                   i_push_valid,
  input  logic                   i_join_valid,
  input  logic      [PEND_W-1:0] i_join_count,
  input  logic                   i_join_closed,
  input  logic                   i_join_done,
  output logic      [SLOT_W-1:0] o_tail,
  output logic                   o_slot_free,
  output logic                   o_free_next,
  output logic                   o_empty,

  // Lane results
  input logic     [PORTS-1:0]       i_port_valid,
  input fpu_tag_t [PORTS-1:0]       i_port_tag,
  input logic     [PORTS-1:0][31:0] i_port_value,
  input logic     [PORTS-1:0][ 4:0] i_port_fflags,

  // Slots held for one entry
  input  logic [WIN_IDX_W-1:0] i_query_entry,
  output logic                 o_query_hit,

  // Register write and completion
  output vrf_wr_req_t                 o_wr_req,
  input  logic                        i_wr_gnt,
  output logic                        o_done,
  output logic        [WIN_IDX_W-1:0] o_done_entry,

  // Destination of a dispatched instruction, and the written prefix of the
  // halted entry. An instruction that restarts from its own vstart reports
  // nothing written.
  input  logic                 i_disp_take,
  input  logic [WIN_IDX_W-1:0] i_disp_entry,
  input  uop_t                 i_disp_uop,
  input  logic                 i_disp_restart,
  input  logic [WIN_IDX_W-1:0] i_halt_entry,
  output logic                 o_halt_wrote,
  output logic [ VSTART_W-1:0] o_halt_resume
);

  // ===========================================================================
  // Queue state
  // ===========================================================================

  fpu_slot_t   [SLOTS-1:0] slots_r;
  logic        [ SLOT_W:0] head_r;
  logic        [ SLOT_W:0] tail_r;
  logic        [ SLOT_W:0] count;
  // The write request carries the head's data, so only its state bits are read here
  /* verilator lint_off UNUSEDSIGNAL */
  fpu_slot_t               head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    head_complete;
  logic                    pop;
  logic                    head_kept;
  vrf_wr_req_t             wr_req_r;

  assign count         = tail_r - head_r;
  assign o_slot_free   = count < (SLOT_W + 1)'(SLOTS);
  assign o_empty       = count == '0;
  assign o_tail        = tail_r[SLOT_W-1:0];
  assign head          = slots_r[head_r[SLOT_W-1:0]];
  assign head_complete = head.valid && head.closed && (head.pending == '0);

  always_comb begin
    o_query_hit = 1'b0;
    for (int unsigned i = 0; i < SLOTS; i++) begin
      if (slots_r[i].valid && (slots_r[i].entry == i_query_entry)) begin
        o_query_hit = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Register write
  // ===========================================================================

  // Write request for a slot of the next state, checked against this
  // cycle's limits. The completion bit of the slot is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic vrf_wr_req_t slot_write(fpu_slot_t slot, logic present,
                                             logic [WIN_DEPTH-1:0][EG_LIMIT_W-1:0] wr_limit,
                                             logic [WIN_DEPTH-1:0] abandon, logic kept);
    vrf_wr_req_t req;
    req = '0;
    req.valid  = present && slot.valid && slot.closed && (slot.pending == '0) && slot.wr &&
                 ({1'b0, slot.addr} < wr_limit[slot.entry]) && (kept || !abandon[slot.entry]);
    req.entry = slot.entry;
    req.addr = slot.addr;
    req.data = slot.data;
    req.bit_en = slot.bit_en;
    req.fflags = slot.fflags;
    return req;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // may_write is taken in the request cycle, straight from the sequencer's
  // register. Waiting a cycle for it delays every chained accumulate.
  always_comb begin
    o_wr_req       = wr_req_r;
    o_wr_req.valid = wr_req_r.valid && i_may_write[wr_req_r.entry];
  end

  assign head_kept = wr_req_r.valid && !o_empty;

  assign pop = !o_empty &&
               (!head.valid || (head_complete && (!head.wr || (o_wr_req.valid && i_wr_gnt))));

  // ===========================================================================
  // Slot update
  // ===========================================================================

  fpu_slot_t [ SLOTS-1:0] slots_kept;
  fpu_slot_t [ SLOTS-1:0] slots_upd;
  logic      [SLOT_W-1:0] open;

  assign open = tail_r[SLOT_W-1:0] - SLOT_W'(1'b1);

  always_comb begin
    slots_kept = slots_r;

    // Lane results, with one subtraction of the hits on each slot
    for (int unsigned i = 0; i < SLOTS; i++) begin
      logic [PEND_W-1:0] hits;
      hits = '0;
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (i_port_valid[p] && (i_port_tag[p].slot == SLOT_W'(i))) begin
          slots_kept[i].data = slots_kept[i].data |
              ((i_port_value[p] & size_mask(i_port_tag[p].size)) << i_port_tag[p].pos);
          slots_kept[i].bit_en = slots_kept[i].bit_en |
              (size_mask(i_port_tag[p].size) << i_port_tag[p].pos);
          slots_kept[i].fflags = slots_kept[i].fflags | i_port_fflags[p];
          hits = hits + PEND_W'(1'b1);
        end
      end
      slots_kept[i].pending = slots_kept[i].pending - hits;
    end

    // Slots of an abandoned entry leave at once, except a head whose write
    // request is already out
    for (int unsigned i = 0; i < SLOTS; i++) begin
      if (i_flush_mask[slots_kept[i].entry] ||
          (i_abandon_mask[slots_kept[i].entry] &&
           !(head_kept && (head_r[SLOT_W-1:0] == SLOT_W'(i))))) begin
        slots_kept[i].valid = 1'b0;
      end
    end
  end

  always_comb begin
    slots_upd = slots_kept;

    // Steps joining the open group
    if (i_join_valid) begin
      slots_upd[open].pending = slots_kept[open].pending + i_join_count;
      slots_upd[open].closed  = i_join_closed;
      slots_upd[open].done    = i_join_done;
    end

    // A new slot replaces the one at the tail
    if (i_push_valid) begin
      slots_upd[tail_r[SLOT_W-1:0]] = i_push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slots_r <= '0;
      head_r  <= '0;
      tail_r  <= '0;
    end else begin
      slots_r <= slots_upd;
      if (pop) begin
        slots_r[head_r[SLOT_W-1:0]].valid <= 1'b0;
        head_r                            <= head_r + (SLOT_W + 1)'(1'b1);
      end
      if (i_push_valid) begin
        tail_r <= tail_r + (SLOT_W + 1)'(1'b1);
      end
    end
  end

  // Write request of the next cycle. Steps that issue in this cycle depend
  // on the read grant, so the request is formed without them and only the
  // new slot and the pop are chosen late. A step joining a group leaves it
  // incomplete unless every lane is inactive, and such a write waits a cycle.
  logic        [SLOT_W:0] after;
  vrf_wr_req_t            push_req;
  vrf_wr_req_t            stay_req;
  vrf_wr_req_t            next_req;

  assign after = head_r + (SLOT_W + 1)'(1'b1);

  assign o_free_next = (tail_r + (SLOT_W + 1)'(i_push_valid) - head_r - (SLOT_W + 1)'(pop))
                       < (SLOT_W + 1)'(SLOTS);

  always_comb begin
    push_req = slot_write(i_push, i_push_valid, i_wr_limit, i_abandon_mask, 1'b0);
    stay_req = (tail_r != head_r) ? slot_write(slots_kept[head_r[SLOT_W-1:0]], 1'b1, i_wr_limit,
                                               i_abandon_mask, head_kept) : push_req;
    next_req = (tail_r != after) ? slot_write(slots_kept[after[SLOT_W-1:0]], 1'b1, i_wr_limit,
                                              i_abandon_mask, 1'b0) : push_req;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_req_r <= '0;
    end else begin
      wr_req_r <= pop ? next_req : stay_req;
    end
  end

  // ===========================================================================
  // Completion
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done       <= 1'b0;
      o_done_entry <= '0;
    end else begin
      o_done       <= pop && head.valid && head.done && !i_flush_mask[head.entry];
      o_done_entry <= head.entry;
    end
  end

  // ===========================================================================
  // Written prefix
  // ===========================================================================

  chv_unit_prefix u_prefix (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_disp_take   (i_disp_take),
    .i_disp_entry  (i_disp_entry),
    .i_disp_uop    (i_disp_uop),
    .i_disp_restart(i_disp_restart),
    .i_wr_take     (o_wr_req.valid && i_wr_gnt),
    .i_wr_entry    (o_wr_req.entry),
    .i_wr_addr     (o_wr_req.addr),
    .i_halt_entry  (i_halt_entry),
    .o_halt_wrote  (o_halt_wrote),
    .o_halt_resume (o_halt_resume)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Simulation checks, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  chv_fpu_wb_may_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req.valid |-> i_may_write[o_wr_req.entry]);

  chv_fpu_wb_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req.valid |-> ({1'b0, o_wr_req.addr} < i_wr_limit[o_wr_req.entry]));

  chv_fpu_wb_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count <= (SLOT_W + 1)'(SLOTS));

  chv_fpu_wb_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> o_slot_free);

  chv_fpu_wb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req.valid && !i_wr_gnt && !i_flush_mask[o_wr_req.entry] |=>
      !o_wr_req.valid || $stable(o_wr_req));
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
