// =============================================================================
// chv_permute_seen.sv : permutation unit as the sequencer reads its events
// =============================================================================

module chv_permute_seen
  import chv_pkg::*;
(
  input  logic                                                     i_clk,
  input  logic                                                     i_rst_n,
  input  logic                                                     i_disp_valid,
  input  logic        [WIN_IDX_W-1:0]                              i_disp_entry,
  input  uop_t                                                     i_disp_uop,
  output logic                                                     o_disp_ready,
  input  logic        [WIN_DEPTH-1:0][NUM_SRC-1:0][EG_LIMIT_W-1:0] i_rd_limit,
  input  logic        [WIN_DEPTH-1:0][EG_LIMIT_W-1:0]              i_wr_limit,
  input  logic        [WIN_DEPTH-1:0]                              i_may_write,
  input  logic        [WIN_DEPTH-1:0]                              i_flush_mask,
  input  logic                                                     i_halt,
  input  logic        [WIN_IDX_W-1:0]                              i_halt_entry,
  output vrf_rd_req_t                                              o_rd_req,
  input  logic                                                     i_rd_gnt,
  input  logic        [RD_SLOTS-1:0][EG_W-1:0]                     i_rd_data,
  output vrf_wr_req_t                                              o_wr_req,
  input  logic                                                     i_wr_gnt,
  input  logic        [VLEN-1:0]                                   i_v0,
  output unit_evt_t                                                o_evt
);

  unit_evt_t evt;

  chv_permute u_permute (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_disp_valid (i_disp_valid),
    .i_disp_entry (i_disp_entry),
    .i_disp_uop   (i_disp_uop),
    .o_disp_ready (o_disp_ready),
    .i_rd_limit   (i_rd_limit),
    .i_wr_limit   (i_wr_limit),
    .i_may_write  (i_may_write),
    .i_flush_mask (i_flush_mask),
    .i_halt       (i_halt),
    .i_halt_entry (i_halt_entry),
    .o_rd_req     (o_rd_req),
    .i_rd_gnt     (i_rd_gnt),
    .i_rd_data    (i_rd_data),
    .o_wr_req     (o_wr_req),
    .i_wr_gnt     (i_wr_gnt),
    .i_v0         (i_v0),
    .o_evt        (evt)
  );

  // The sequencer reads done_result only with done
  always_comb begin
    o_evt = evt;
    if (!evt.done) o_evt.done_result = '0;
  end

endmodule
