// =============================================================================
// chv_ram_2r1w_seen.sv : register-file RAM as its write port is seen
// =============================================================================

// Stands in for chv_ram_2r1w in equivalence proofs. The storage becomes a
// black box, and the write address, data and bit enables reach it only with
// the write enable, because the RAM ignores them without it.
module chv_ram_2r1w #(
  parameter int unsigned DEPTH  = 32,
  parameter int unsigned WIDTH  = 32,
  parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic                   i_clk,
  input  logic [1:0]             i_rd_en,
  input  logic [1:0][ADDR_W-1:0] i_rd_addr,
  output logic [1:0][ WIDTH-1:0] o_rd_data,
  input  logic                   i_wr_en,
  input  logic [ADDR_W-1:0]      i_wr_addr,
  input  logic [ WIDTH-1:0]      i_wr_data,
  input  logic [ WIDTH-1:0]      i_wr_bit_en
);

  chv_ram_2r1w_store #(
    .W(1 + ADDR_W + 2 * WIDTH),
    .WIDTH(WIDTH),
    .ADDR_W(ADDR_W)
  ) u_store (
    .i_clk    (i_clk),
    .i_rd_en  (i_rd_en),
    .i_rd_addr(i_rd_addr),
    .o_rd_data(o_rd_data),
    .i_write  (i_wr_en ? {i_wr_en, i_wr_addr, i_wr_data, i_wr_bit_en} : '0)
  );

endmodule

(* blackbox *)
module chv_ram_2r1w_store #(
  parameter int unsigned W      = 70,
  parameter int unsigned WIDTH  = 32,
  parameter int unsigned ADDR_W = 5
) (
  input  logic                   i_clk,
  input  logic [1:0]             i_rd_en,
  input  logic [1:0][ADDR_W-1:0] i_rd_addr,
  output logic [1:0][ WIDTH-1:0] o_rd_data,
  input  logic [W-1:0]           i_write
);
endmodule
