// =============================================================================
// chv_ram_2r1w.sv : two-read one-write storage wrapper
// =============================================================================

module chv_ram_2r1w #(
  parameter int unsigned DEPTH  = 32,
  parameter int unsigned WIDTH  = 32,
  parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
  input logic i_clk,

  // Read ports, data registered
  input  logic [1:0]             i_rd_en,
  input  logic [1:0][ADDR_W-1:0] i_rd_addr,
  output logic [1:0][ WIDTH-1:0] o_rd_data,

  // Write port with bit enables
  input logic              i_wr_en,
  input logic [ADDR_W-1:0] i_wr_addr,
  input logic [ WIDTH-1:0] i_wr_data,
  input logic [ WIDTH-1:0] i_wr_bit_en
);

  // ===========================================================================
  // Storage
  // ===========================================================================

  // Flip-flop array. A read in the cycle of a write to the same word returns
  // the old contents.
  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem_r[i_wr_addr] <= (mem_r[i_wr_addr] & ~i_wr_bit_en) | (i_wr_data & i_wr_bit_en);
    end
  end

  // ===========================================================================
  // Read ports
  // ===========================================================================

  for (genvar port = 0; port < 2; port++) begin : g_read
    always_ff @(posedge i_clk) begin
      if (i_rd_en[port]) begin
        o_rd_data[port] <= mem_r[i_rd_addr[port]];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Simulation checks, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  chv_ram_wr_en_known : assert property (@(posedge i_clk)
    !$isunknown(i_wr_en));

  chv_ram_wr_addr_known : assert property (@(posedge i_clk)
    i_wr_en |-> !$isunknown(i_wr_addr));
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
