// =============================================================================
// chv_mul_queue.sv : multiplier write-back queue
// =============================================================================

module chv_mul_queue
  import chv_pkg::*;
  import chv_unit_pkg::*;
  import chv_mul_pkg::*;
(
  input logic                 i_clk,
  input logic                 i_rst_n,
  input logic [WIN_DEPTH-1:0] i_flush_mask,
  input logic [WIN_DEPTH-1:0] i_abandon_mask,

  // Results, oldest first
  input unit_out_t i_div,
  input unit_out_t i_lo,
  input unit_out_t i_hi,

  // Register file write
  input  logic        [WIN_DEPTH-1:0][EG_LIMIT_W-1:0] i_wr_limit,
  input  logic        [WIN_DEPTH-1:0]                 i_may_write,
  output vrf_wr_req_t                                 o_wr_req,
  input  logic                                        i_wr_gnt,

  // State
  output unit_out_t                 o_head,
  output logic                      o_retire,
  output logic      [  OUT_CNT_W:0] o_used,
  output logic      [WIN_DEPTH-1:0] o_holds
);

  unit_out_t [OUT_DEPTH-1:0] out_r;
  logic      [OUT_PTR_W-1:0] rd_ptr_r;
  logic      [OUT_PTR_W-1:0] wr_ptr_r;
  logic      [  OUT_CNT_W:0] used_r;
  unit_out_t                 head;
  logic                      pop;
  unit_out_t                 push_first;
  logic                      push_second;
  logic      [  OUT_CNT_W:0] push_count;
  logic                      held_r;

  function automatic logic [OUT_PTR_W-1:0] advance(logic [OUT_PTR_W-1:0] ptr, logic [1:0] count);
    logic [OUT_PTR_W:0] sum;
    sum = {1'b0, ptr} + (OUT_PTR_W + 1)'(count);
    return (sum >= (OUT_PTR_W + 1)'(OUT_DEPTH)) ? OUT_PTR_W'(sum - (OUT_PTR_W + 1)'(OUT_DEPTH)) :
                                                  OUT_PTR_W'(sum);
  endfunction

  // ===========================================================================
  // Head and write request
  // ===========================================================================

  // Head read by compare, because the pointer can address two places past the ring
  always_comb begin
    head = '0;
    for (int unsigned i = 0; i < OUT_DEPTH; i++) begin
      if (rd_ptr_r == OUT_PTR_W'(i)) begin
        head = out_r[i];
      end
    end
  end

  // A head of an abandoned entry writes only if its request was already out
  // in the cycle before, so no new write is formed once the entry is halted.
  always_comb begin
    o_wr_req = '0;
    o_wr_req.valid  = head.valid && head.wr && i_may_write[head.entry] &&
                      ({1'b0, head.addr} < i_wr_limit[head.entry]) &&
                      (held_r || !i_abandon_mask[head.entry]);
    o_wr_req.entry = head.entry;
    o_wr_req.addr = head.addr;
    o_wr_req.data = head.data;
    o_wr_req.bit_en = head.bit_en;
    o_wr_req.vxsat = head.vxsat;
  end

  // Places of flushed results stay in the ring and leave it one a cycle
  assign pop      = (used_r != '0) && (!head.valid || !head.wr || (o_wr_req.valid && i_wr_gnt));
  assign o_retire = pop && head.valid;
  assign o_head   = head;
  assign o_used   = used_r;

  // ===========================================================================
  // Ring
  // ===========================================================================

  // The divider and the multiplier stages never push in the same cycle
  always_comb begin
    push_first  = i_div.valid ? i_div : (i_lo.valid ? i_lo : i_hi);
    push_second = i_lo.valid && i_hi.valid;
    push_count  = (OUT_CNT_W + 1)'(push_first.valid) + (OUT_CNT_W + 1)'(push_second);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r    <= '0;
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      used_r   <= '0;
      held_r   <= 1'b0;
    end else begin
      held_r <= o_wr_req.valid && !i_wr_gnt;
      for (int unsigned i = 0; i < OUT_DEPTH; i++) begin
        if (i_flush_mask[out_r[i].entry] ||
            (i_abandon_mask[out_r[i].entry] &&
             !((rd_ptr_r == OUT_PTR_W'(i)) && o_wr_req.valid && !i_wr_gnt))) begin
          out_r[i].valid <= 1'b0;
        end
      end
      if (pop) begin
        out_r[rd_ptr_r].valid <= 1'b0;
        rd_ptr_r              <= advance(rd_ptr_r, 2'd1);
      end
      if (push_first.valid) begin
        out_r[wr_ptr_r]       <= push_first;
        out_r[wr_ptr_r].valid <= !i_abandon_mask[push_first.entry];
      end
      if (push_second) begin
        out_r[advance(wr_ptr_r, 2'd1)]       <= i_hi;
        out_r[advance(wr_ptr_r, 2'd1)].valid <= !i_abandon_mask[i_hi.entry];
      end
      wr_ptr_r <= advance(wr_ptr_r, 2'(push_count));
      used_r   <= used_r + push_count - (OUT_CNT_W + 1)'(pop);
    end
  end

  always_comb begin
    o_holds = '0;
    for (int unsigned i = 0; i < OUT_DEPTH; i++) begin
      if (out_r[i].valid) begin
        o_holds[out_r[i].entry] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Assertions only, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  chv_mul_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    used_r + push_count - (OUT_CNT_W + 1)'(pop) <= (OUT_CNT_W + 1)'(OUT_DEPTH));

  chv_mul_queue_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_div.valid |-> !i_lo.valid && !i_hi.valid);
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
