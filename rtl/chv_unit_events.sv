// =============================================================================
// chv_unit_events.sv : unit event bundle and register-file access checks
// =============================================================================

module chv_unit_events
  import chv_pkg::*;
#(
  // Check that writes start at the destination EG of vstart
  parameter bit CHECK_VSTART = 1'b0,
  // Writes of flushed entries are exempt from the may-write and limit checks
  parameter bit FLUSH_EXEMPT = 1'b1,
  // The unit reads a third operand in slot 2
  parameter bit READS_SLOT2  = 1'b0
) (
  input logic i_clk,
  input logic i_rst_n,

  // Completion and halt
  input  logic                      i_done,
  input  logic      [WIN_IDX_W-1:0] i_done_entry,
  input  logic      [     XLEN-1:0] i_done_result,
  input  logic                      i_halted,
  input  logic      [WIN_IDX_W-1:0] i_halted_entry,
  input  logic                      i_halted_wrote,
  input  logic      [ VSTART_W-1:0] i_halted_vstart,
  output unit_evt_t                 o_evt,

  // Observed traffic of the unit, for the checks only
  /* verilator lint_off UNUSEDSIGNAL */
  input logic                                                        i_disp_valid,
  input logic                                                        i_disp_ready,
  input logic        [WIN_IDX_W-1:0]                                 i_disp_entry,
  input uop_t                                                        i_disp_uop,
  input logic        [WIN_DEPTH-1:0][   NUM_SRC-1:0][EG_LIMIT_W-1:0] i_rd_limit,
  input logic        [WIN_DEPTH-1:0][EG_LIMIT_W-1:0]                 i_wr_limit,
  input logic        [WIN_DEPTH-1:0]                                 i_may_write,
  input logic        [WIN_DEPTH-1:0]                                 i_flush_mask,
  input logic        [WIN_DEPTH-1:0]                                 i_drop_mask,
  input vrf_rd_req_t                                                 i_rd_req,
  input logic                                                        i_rd_gnt,
  input vrf_wr_req_t                                                 i_wr_req,
  input logic                                                        i_wr_gnt
  /* verilator lint_on UNUSEDSIGNAL */
);

  always_comb begin
    o_evt               = '0;
    o_evt.done          = i_done;
    o_evt.done_entry    = i_done_entry;
    o_evt.done_result   = i_done_result;
    o_evt.halted        = i_halted;
    o_evt.halted_entry  = i_halted_entry;
    o_evt.halted_wrote  = i_halted_wrote;
    o_evt.halted_vstart = i_halted_vstart;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Assertions only, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  logic [WIN_DEPTH-1:0][EG_ADDR_W-1:0] chk_lo;
  logic [WIN_DEPTH-1:0][EG_ADDR_W-1:0] chk_hi;
  logic [WIN_DEPTH-1:0][     EG_W-1:0] chk_written;
  // The first EG and the upper offset bits serve the vstart check alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WIN_DEPTH-1:0][EG_ADDR_W-1:0] chk_first;
  logic [EG_ADDR_W-1:0]                wr_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                wr_live;
  logic                                disp_accept;

  assign wr_offset   = i_wr_req.addr - chk_lo[i_wr_req.entry];
  assign disp_accept = i_disp_valid && i_disp_ready;
  assign wr_live     = i_wr_req.valid && !(FLUSH_EXEMPT && i_flush_mask[i_wr_req.entry]);

  // Destination range and EGs written of every dispatched instruction
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_lo      <= '0;
      chk_hi      <= '0;
      chk_first   <= '0;
      chk_written <= '0;
    end else begin
      if (i_wr_req.valid && i_wr_gnt) begin
        chk_written[i_wr_req.entry][5'(wr_offset)] <= 1'b1;
      end
      if (disp_accept) begin
        chk_lo[i_disp_entry]      <= i_disp_uop.dst.lo;
        chk_hi[i_disp_entry]      <= i_disp_uop.dst.hi;
        chk_written[i_disp_entry] <= '0;
        if (i_disp_uop.mask_dst) begin
          chk_first[i_disp_entry] <= i_disp_uop.vstart >> 5;
        end else begin
          chk_first[i_disp_entry] <= i_disp_uop.vstart >>
                                     (2'd2 - (i_disp_uop.vtype.vsew[1:0] + 2'(i_disp_uop.wide_dst)));
        end
      end
    end
  end

  chv_unit_wr_may_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_live |-> i_may_write[i_wr_req.entry]);

  chv_unit_wr_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_live |-> ({1'b0, i_wr_req.addr} < i_wr_limit[i_wr_req.entry]));

  chv_unit_wr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_req.valid |-> (i_wr_req.addr >= chk_lo[i_wr_req.entry]) &&
                       (i_wr_req.addr <= chk_hi[i_wr_req.entry]));

  chv_unit_wr_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_req.valid |-> !chk_written[i_wr_req.entry][5'(wr_offset)]);

  if (CHECK_VSTART) begin : g_vstart
    chv_unit_wr_vstart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_req.valid |-> wr_offset >= chk_first[i_wr_req.entry]);
  end

  // A write request waits unchanged for its grant
  chv_unit_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_req.valid && !i_wr_gnt && !i_drop_mask[i_wr_req.entry] |=>
      !i_wr_req.valid || $stable(i_wr_req));

  // Reads below the hazard limits, slot s reading operand s
  for (genvar slot = 0; slot < RD_SLOTS; slot++) begin : g_rd
    chv_unit_rd_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_req.valid && i_rd_req.slot_valid[slot] && !i_flush_mask[i_rd_req.entry] |->
        ({1'b0, i_rd_req.addr[slot]} < i_rd_limit[i_rd_req.entry][slot]));
  end

  if (!READS_SLOT2) begin : g_slot2
    chv_unit_rd_slot2_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_req.valid |-> !i_rd_req.slot_valid[2]);
  end

  chv_unit_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_req.valid && !i_rd_gnt && !i_flush_mask[i_rd_req.entry] |=>
      !i_rd_req.valid || $stable(i_rd_req));

  chv_unit_halt_not_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_done && i_halted && (i_done_entry == i_halted_entry)));

  chv_unit_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(i_disp_ready) && !$isunknown(i_rd_req.valid) && !$isunknown(i_wr_req.valid) &&
    !$isunknown(o_evt.done) && !$isunknown(o_evt.halted));
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
