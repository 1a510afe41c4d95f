// =============================================================================
// chv_unit_events.sv : unit written prefix and register-file access checks
// =============================================================================

module chv_unit_events
  import chv_pkg::*;
#(
  // Check that writes start at the destination EG of vstart
  parameter bit          CHECK_VSTART = 1'b0,
  // Writes of flushed entries are exempt from the may-write and limit checks
  parameter bit          FLUSH_EXEMPT = 1'b1,
  // The unit reads a third operand in slot 2
  parameter bit          READS_SLOT2  = 1'b0,
  // Cycles from a halt to its answer while no write of the entry is out
  parameter int unsigned HALT_LIMIT   = 6
) (
  input logic i_clk,
  input logic i_rst_n,

  // Halt request and the written prefix of the halted entry. An
  // instruction that restarts from its own vstart reports nothing written.
  input  logic                 i_disp_restart,
  input  logic                 i_halt,
  input  logic [WIN_IDX_W-1:0] i_halt_entry,
  output logic                 o_halt_wrote,
  output logic [ VSTART_W-1:0] o_halt_resume,

  // Events and traffic of the unit. The events and most of the traffic
  // serve the checks alone.
  /* verilator lint_off UNUSEDSIGNAL */
  input unit_evt_t                                                   i_evt,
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

  // ===========================================================================
  // Written prefix
  // ===========================================================================

  chv_unit_prefix u_prefix (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_disp_take   (i_disp_valid && i_disp_ready),
    .i_disp_entry  (i_disp_entry),
    .i_disp_uop    (i_disp_uop),
    .i_disp_restart(i_disp_restart),
    .i_wr_take     (i_wr_req.valid && i_wr_gnt),
    .i_wr_entry    (i_wr_req.entry),
    .i_wr_addr     (i_wr_req.addr),
    .i_halt_entry  (i_halt_entry),
    .o_halt_wrote  (o_halt_wrote),
    .o_halt_resume (o_halt_resume)
  );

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
  logic [EG_ADDR_W-1:0]                chk_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                wr_live;
  logic                                disp_accept;

  assign chk_offset  = i_wr_req.addr - chk_lo[i_wr_req.entry];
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
        chk_written[i_wr_req.entry][5'(chk_offset)] <= 1'b1;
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
    i_wr_req.valid |-> !chk_written[i_wr_req.entry][5'(chk_offset)]);

  if (CHECK_VSTART) begin : g_vstart
    chv_unit_wr_vstart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_req.valid |-> chk_offset >= chk_first[i_wr_req.entry]);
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
    !(i_evt.done && i_evt.halted && (i_evt.done_entry == i_evt.halted_entry)));

  // Entries dispatched here and not yet done, halted or flushed
  logic [WIN_DEPTH-1:0] chk_owned;
  int unsigned          chk_halt_age;
  logic                 chk_halt_out;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_owned <= '0;
    end else begin
      for (int unsigned e = 0; e < WIN_DEPTH; e++) begin
        if (i_flush_mask[e] || (i_evt.done && (i_evt.done_entry == WIN_IDX_W'(e))) ||
            (i_evt.halted && (i_evt.halted_entry == WIN_IDX_W'(e)))) begin
          chk_owned[e] <= 1'b0;
        end
      end
      if (disp_accept && !i_flush_mask[i_disp_entry]) begin
        chk_owned[i_disp_entry] <= 1'b1;
      end
    end
  end

  // Cycles of a halt, not counting those in which a write of the entry is out
  assign chk_halt_out = i_wr_req.valid && (i_wr_req.entry == i_halt_entry);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_halt || !chk_owned[i_halt_entry] ||
        (i_evt.done && (i_evt.done_entry == i_halt_entry))) begin
      chk_halt_age <= 0;
    end else if (!chk_halt_out) begin
      chk_halt_age <= chk_halt_age + 1;
    end
  end

  chv_unit_halt_prompt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_halt_age <= HALT_LIMIT);

  chv_unit_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(i_disp_ready) && !$isunknown(i_rd_req.valid) && !$isunknown(i_wr_req.valid) &&
    !$isunknown(i_evt.done) && !$isunknown(i_evt.halted));
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
