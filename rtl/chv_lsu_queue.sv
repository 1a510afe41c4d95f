// =============================================================================
// chv_lsu_queue.sv : shifting queue with clear and two visible entries
// =============================================================================

module chv_lsu_queue #(
  parameter  int unsigned WIDTH   = 8,
  parameter  int unsigned DEPTH   = 2,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic               i_clear,
  input  logic               i_push,
  input  logic [  WIDTH-1:0] i_push_data,
  input  logic               i_pop,
  output logic [  WIDTH-1:0] o_head,
  output logic [  WIDTH-1:0] o_next,
  output logic [COUNT_W-1:0] o_count
);

  logic [  DEPTH-1:0][WIDTH-1:0] slot_r;
  logic [  DEPTH-1:0][WIDTH-1:0] shifted;
  logic [COUNT_W-1:0]            count_r;
  logic [COUNT_W-1:0]            fill;

  // Entries move down on a pop, and a push lands above the last kept entry
  always_comb begin
    shifted = i_pop ? (slot_r >> WIDTH) : slot_r;
    fill    = count_r - COUNT_W'(i_pop);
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
`endif
  // verilator coverage_on

endmodule
