// =============================================================================
// chv_write_queue.sv : in-order write-back queue of a unit
// =============================================================================

module chv_write_queue
  import chv_pkg::*;
  import chv_unit_pkg::*;
#(
  parameter int unsigned DEPTH   = 4,
  parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input logic                 i_clk,
  input logic                 i_rst_n,
  input logic [WIN_DEPTH-1:0] i_drop_mask,
  input logic [WIN_DEPTH-1:0] i_abandon_mask,

  // Result of the pipeline
  input unit_out_t i_push,

  // Register file write of the head
  input  logic        [WIN_DEPTH-1:0][EG_LIMIT_W-1:0] i_wr_limit,
  input  logic        [WIN_DEPTH-1:0]                 i_may_write,
  output vrf_wr_req_t                                 o_wr_req,
  input  logic                                        i_wr_gnt,

  // Head and fill
  output logic                 o_pop,
  output logic                 o_head_done,
  output logic [  COUNT_W-1:0] o_count,
  output logic [WIN_DEPTH-1:0] o_holds
);

  unit_out_t [DEPTH-1:0] queue_r;
  unit_out_t [DEPTH-1:0] queue_nxt;
  unit_out_t             head;
  logic                  wr_valid_r;
  logic                  pop;
  logic                  push_placed;
  logic                  head_kept;

  assign head = queue_r[0];

  // ===========================================================================
  // Shift, drop and place
  // ===========================================================================

  assign pop = head.valid && (!head.wr || (wr_valid_r && i_wr_gnt));

  // Places of an abandoned entry leave at once, except a head whose write
  // request is already out. That write was decided with the limits of the
  // cycle before and goes ahead.
  assign head_kept = wr_valid_r && !pop;

  always_comb begin
    queue_nxt = queue_r;
    if (pop) begin
      for (int unsigned i = 0; i < DEPTH - 1; i++) begin
        queue_nxt[i] = queue_nxt[i+1];
      end
      queue_nxt[DEPTH-1] = '0;
    end
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (i_drop_mask[queue_nxt[i].entry] ||
          (i_abandon_mask[queue_nxt[i].entry] && !((i == 0) && head_kept))) begin
        queue_nxt[i].valid = 1'b0;
      end
    end
    push_placed = !i_push.valid || i_drop_mask[i_push.entry] || i_abandon_mask[i_push.entry];
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (!push_placed && !queue_nxt[i].valid) begin
        queue_nxt[i] = i_push;
        push_placed  = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Write request
  // ===========================================================================

  // The write request of the next head is registered. Each place that can
  // become the head is checked against this cycle's limits, which only grow
  // for a live entry, and the grant then only picks one of the answers.
  function automatic logic may_go(logic valid, logic wr, logic [WIN_IDX_W-1:0] entry,
                                  logic [EG_ADDR_W-1:0] addr, logic kept);
    return valid && wr && !i_drop_mask[entry] && (kept || !i_abandon_mask[entry]) &&
        i_may_write[entry] && ({1'b0, addr} < i_wr_limit[entry]);
  endfunction

  logic live_first;
  logic live_second;
  logic go_first;
  logic go_second;
  logic go_push;
  logic wr_valid_nxt;

  always_comb begin
    live_first = head.valid && !i_drop_mask[head.entry] &&
        (head_kept || !i_abandon_mask[head.entry]);
    live_second = queue_r[1].valid && !i_drop_mask[queue_r[1].entry] &&
        !i_abandon_mask[queue_r[1].entry];
    go_first = may_go(head.valid, head.wr, head.entry, head.addr, head_kept);
    go_second = may_go(queue_r[1].valid, queue_r[1].wr, queue_r[1].entry, queue_r[1].addr, 1'b0);
    go_push = may_go(i_push.valid, i_push.wr, i_push.entry, i_push.addr, 1'b0);
  end

  always_comb begin
    if (pop) begin
      wr_valid_nxt = live_second ? go_second : go_push;
    end else begin
      wr_valid_nxt = live_first ? go_first : go_push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_r    <= '0;
      wr_valid_r <= 1'b0;
    end else begin
      queue_r    <= queue_nxt;
      wr_valid_r <= wr_valid_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    o_count = '0;
    o_holds = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      o_count = o_count + COUNT_W'(queue_r[i].valid);
      if (queue_r[i].valid) begin
        o_holds[queue_r[i].entry] = 1'b1;
      end
    end
  end

  always_comb begin
    o_wr_req        = '0;
    o_wr_req.valid  = wr_valid_r;
    o_wr_req.entry  = head.entry;
    o_wr_req.addr   = head.addr;
    o_wr_req.data   = head.data;
    o_wr_req.bit_en = head.bit_en;
    o_wr_req.vxsat  = head.vxsat;
  end

  assign o_pop       = pop;
  assign o_head_done = head.done;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Assertions only, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  // The registered request belongs to the head it was formed for
  chv_write_queue_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_valid_r |-> head.valid && head.wr);

  // An abandoned entry forms no new write request
  chv_write_queue_abandon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !wr_valid_r && i_abandon_mask[head.entry] |=> !(wr_valid_r && $past(head.entry) == head.entry));

  // A live result always finds a free place
  chv_write_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_placed);

  // Live places stay packed towards the head, so results leave in order
  for (genvar i = 1; i < DEPTH; i++) begin : g_packed
    chv_write_queue_packed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_r[i].valid |-> queue_r[i-1].valid);
  end
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
