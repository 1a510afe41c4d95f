// =============================================================================
// chv_fifo.sv : synchronous flip-flop FIFO
// =============================================================================

module chv_fifo #(
  parameter  int unsigned WIDTH   = 8,
  parameter  int unsigned DEPTH   = 2,
  localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic               i_push,
  input  logic [  WIDTH-1:0] i_push_data,
  input  logic               i_pop,
  output logic [  WIDTH-1:0] o_pop_data,
  output logic               o_empty,
  output logic               o_full,
  output logic [COUNT_W-1:0] o_count
);

  logic [  DEPTH-1:0][WIDTH-1:0] store_r;
  logic [  PTR_W-1:0]            rd_ptr_r;
  logic [  PTR_W-1:0]            wr_ptr_r;
  logic [COUNT_W-1:0]            count_r;
  logic [        1:0]            push_pop;

  // ===========================================================================
  // Pointers
  // ===========================================================================

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    if (32'(ptr) == DEPTH - 1) begin
      return '0;
    end
    return ptr + PTR_W'(32'd1);
  endfunction

  assign push_pop = {i_push, i_pop};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= next_ptr(wr_ptr_r);
      end
      if (i_pop) begin
        rd_ptr_r <= next_ptr(rd_ptr_r);
      end
      case (push_pop)
        2'b10:   count_r <= count_r + COUNT_W'(32'd1);
        2'b01:   count_r <= count_r - COUNT_W'(32'd1);
        default: count_r <= count_r;
      endcase
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      store_r[wr_ptr_r] <= i_push_data;
    end
  end

  // Read by compare, so that a depth other than a power of two never reads past the array
  always_comb begin
    o_pop_data = '0;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (32'(rd_ptr_r) == slot) begin
        o_pop_data = store_r[slot];
      end
    end
  end
  assign o_empty = (count_r == '0);
  assign o_full  = (32'(count_r) == DEPTH);
  assign o_count = count_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Simulation checks, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  chv_fifo_no_overflow : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> !o_full);

  chv_fifo_no_underflow : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pop |-> !o_empty);

  chv_fifo_count_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(count_r) <= DEPTH);
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
