// =============================================================================
// chv_lsu_queue.sv : shifting queue with clear, cut and two visible entries
// =============================================================================

module chv_lsu_queue #(
  parameter  int unsigned WIDTH   = 8,
  parameter  int unsigned DEPTH   = 2,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_clear,
  input  logic [  DEPTH-1:0]            i_cut,
  input  logic                          i_push,
  input  logic [  WIDTH-1:0]            i_push_data,
  input  logic                          i_pop,
  output logic [  WIDTH-1:0]            o_head,
  output logic [  WIDTH-1:0]            o_next,
  output logic [  DEPTH-1:0][WIDTH-1:0] o_slots,
  output logic [COUNT_W-1:0]            o_count
);

  logic [  DEPTH-1:0][WIDTH-1:0] slot_r;
  logic [  DEPTH-1:0][WIDTH-1:0] shifted;
  logic [COUNT_W-1:0]            count_r;
  logic [COUNT_W-1:0]            kept;
  logic [COUNT_W-1:0]            fill;

  // A cut drops the entries from the lowest cut slot up, which the caller
  // only asks for a tail of the queue. Entries move down on a pop, and a push
  // lands above the last kept entry.
  always_comb begin
    kept = count_r;
    for (int slot = DEPTH - 1; slot >= 0; slot--) begin
      if (i_cut[slot] && (COUNT_W'(unsigned'(slot)) < kept)) begin
        kept = COUNT_W'(unsigned'(slot));
      end
    end
    shifted = i_pop ? (slot_r >> WIDTH) : slot_r;
    fill    = kept - COUNT_W'(i_pop && (kept != '0));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      count_r <= '0;
    end else begin
      count_r <= fill + COUNT_W'(i_push);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (i_push && (32'(fill) == slot)) begin
        slot_r[slot] <= i_push_data;
      end else begin
        slot_r[slot] <= shifted[slot];
      end
    end
  end

  assign o_head  = slot_r[0];
  assign o_next  = slot_r[1];
  assign o_slots = slot_r;
  assign o_count = count_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Assertions are not design logic
  // verilator coverage_off
`ifndef SYNTHESIS
  chv_lsu_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_push |-> (32'(fill) < DEPTH));

  chv_lsu_queue_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_pop |-> (count_r != '0));

  for (genvar slot = 0; slot + 1 < int'(DEPTH); slot++) begin : g_cut_tail
    chv_lsu_queue_cut_tail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      (i_cut[slot] && (int'(count_r) > slot + 1)) |-> i_cut[slot+1]);
  end
`endif
  // verilator coverage_on

endmodule
