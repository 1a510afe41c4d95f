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

    // Slot allocation and the open group
    input  fpu_slot_t              i_push,
    input  logic                   i_push_valid,
    input  logic                   i_join_valid,
    input  logic      [PEND_W-1:0] i_join_count,
    input  logic                   i_join_closed,
    input  logic                   i_join_done,
    input  logic                   i_close_open,
    output logic      [SLOT_W-1:0] o_tail,
    output logic                   o_slot_free,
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
    output logic        [WIN_IDX_W-1:0] o_done_entry
);

  // ===========================================================================
  // Queue state
  // ===========================================================================

  fpu_slot_t [SLOTS-1:0] slots_r;
  logic      [ SLOT_W:0] head_r;
  logic      [ SLOT_W:0] tail_r;
  logic      [ SLOT_W:0] count;
  fpu_slot_t             head;
  logic                  head_complete;
  logic                  pop;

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

  always_comb begin
    o_wr_req = '0;
    o_wr_req.valid  = !o_empty && head_complete && head.wr && i_may_write[head.entry] &&
                      ({1'b0, head.addr} < i_wr_limit[head.entry]);
    o_wr_req.entry = head.entry;
    o_wr_req.addr = head.addr;
    o_wr_req.data = head.data;
    o_wr_req.bit_en = head.bit_en;
    o_wr_req.fflags = head.fflags;
  end

  assign pop = !o_empty &&
               (!head.valid || (head_complete && (!head.wr || (o_wr_req.valid && i_wr_gnt))));

  // ===========================================================================
  // Slot update
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slots_r <= '0;
      head_r  <= '0;
      tail_r  <= '0;
    end else begin
      fpu_slot_t [ SLOTS-1:0] next;
      logic      [SLOT_W-1:0] open;
      next = slots_r;
      open = tail_r[SLOT_W-1:0] - SLOT_W'(1);

      // Lane results, with one subtraction of the hits on each slot
      for (int unsigned i = 0; i < SLOTS; i++) begin
        logic [PEND_W-1:0] hits;
        hits = '0;
        for (int unsigned p = 0; p < PORTS; p++) begin
          if (i_port_valid[p] && (i_port_tag[p].slot == SLOT_W'(i))) begin
            next[i].data = next[i].data |
                ((i_port_value[p] & size_mask(i_port_tag[p].size)) << i_port_tag[p].pos);
            next[i].bit_en = next[i].bit_en | (size_mask(i_port_tag[p].size) << i_port_tag[p].pos);
            next[i].fflags = next[i].fflags | i_port_fflags[p];
            hits = hits + PEND_W'(1);
          end
        end
        next[i].pending = next[i].pending - hits;
      end

      // Steps joining the open group
      if (i_join_valid) begin
        next[open].pending = next[open].pending + i_join_count;
        next[open].closed  = i_join_closed;
        next[open].done    = i_join_done;
      end

      // A halt closes the open group so that its started elements are written
      if (i_close_open) begin
        next[open].closed = 1'b1;
      end

      for (int unsigned i = 0; i < SLOTS; i++) begin
        if (i_flush_mask[next[i].entry]) begin
          next[i].valid = 1'b0;
        end
      end

      if (pop) begin
        next[head_r[SLOT_W-1:0]].valid = 1'b0;
        head_r <= head_r + (SLOT_W + 1)'(1);
      end

      if (i_push_valid) begin
        next[tail_r[SLOT_W-1:0]] = i_push;
        tail_r <= tail_r + (SLOT_W + 1)'(1);
      end

      slots_r <= next;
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
  // Assertions
  // ===========================================================================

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
      !o_wr_req.valid || $stable(
      o_wr_req
  ));
`endif

endmodule
