// =============================================================================
// chv_top.sv : Chimayo-VPU top level
// =============================================================================

module chv_top
  import chv_pkg::*;
(
  input logic                 i_clk,
  input logic                 i_rst_n,
  input logic [HART_ID_W-1:0] i_hart_id,

  // Width sideband
  input  logic i_half_req,
  output logic o_half_active,

  // Issue
  input  logic             i_issue_valid,
  output logic             o_issue_ready,
  input  logic [TAG_W-1:0] i_issue_tag,
  input  logic [     31:0] i_issue_instr,
  input  logic [ XLEN-1:0] i_issue_rs1,
  input  logic [ XLEN-1:0] i_issue_rs2,
  input  logic [ XLEN-1:0] i_issue_frs1,

  // Resolve
  input logic             i_resolve_valid,
  input logic [TAG_W-1:0] i_resolve_tag,
  input logic             i_resolve_kill,

  // Report
  output logic                o_report_valid,
  output logic [   TAG_W-1:0] o_report_tag,
  output logic                o_report_trap,
  output logic [ CAUSE_W-1:0] o_report_cause,
  output logic [    XLEN-1:0] o_report_tval,
  output logic [VSTART_W-1:0] o_report_vstart,
  output logic [    XLEN-1:0] o_report_result,

  // Stop
  input  logic                i_stop_req,
  output logic                o_stop_done,
  output logic                o_stop_restart,
  output logic [   TAG_W-1:0] o_stop_tag,
  output logic [VSTART_W-1:0] o_stop_vstart,

  // Floating-point state
  output logic [2:0] o_frm,
  input  logic       i_fflags_valid,
  input  logic [4:0] i_fflags,

  // Status
  output logic              o_idle,
  output logic              o_vstore_pending,
  output logic              o_vaccess_pending,
  output logic              o_bus_err,
  output logic [ADDR_W-1:0] o_bus_err_addr,

  // Memory
  output logic              o_mem_req,
  input  logic              i_mem_gnt,
  output logic [ADDR_W-1:0] o_mem_addr,
  output logic              o_mem_we,
  output logic [       3:0] o_mem_be,
  output logic [      31:0] o_mem_wdata,
  input  logic              i_mem_rvalid,
  input  logic [      31:0] i_mem_rdata,
  input  logic              i_mem_err,

  // PMP
  output logic              o_pmp_valid,
  output logic [ADDR_W-1:0] o_pmp_addr,
  output logic [ADDR_W-1:0] o_pmp_len,
  output logic              o_pmp_write,
  input  logic              i_pmp_allow
);

  // ===========================================================================
  // Width request
  // ===========================================================================

  logic half_sync;
  logic half_r;

  chv_sync u_half_sync (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_async(i_half_req),
    .o_sync (half_sync)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_r <= 1'b0;
    end else begin
      half_r <= half_sync;
    end
  end

  assign o_half_active = half_r;

  // ===========================================================================
  // Issue and sequencer wiring
  // ===========================================================================

  logic                                 alloc_valid;
  uop_t                                 alloc_uop;
  logic                                 alloc_ready;
  logic   [WIN_PTR_W-1:0]               alloc_ptr;
  logic                                 resolve_ok;
  logic   [WIN_IDX_W-1:0]               resolve_entry;
  logic                                 commit;
  logic   [WIN_IDX_W-1:0]               commit_entry;
  logic                                 flush;
  logic   [WIN_PTR_W-1:0]               flush_ptr;
  logic   [WIN_DEPTH-1:0]               commit_ok;
  logic   [WIN_DEPTH-1:0]               trapped;
  cause_e [WIN_DEPTH-1:0]               trap_cause;
  logic   [WIN_DEPTH-1:0][    XLEN-1:0] trap_tval;
  logic   [WIN_DEPTH-1:0][VSTART_W-1:0] trap_vstart;
  logic   [WIN_DEPTH-1:0][    XLEN-1:0] entry_result;
  logic                                 ff_vl_valid;
  logic   [WIN_IDX_W-1:0]               ff_vl_entry;
  logic   [     VL_W-1:0]               ff_vl_value;
  logic                                 seq_empty;
  logic                                 seq_store_pending;
  logic                                 seq_access_pending;
  logic                                 issue_empty;
  logic                                 report_valid;
  logic                                 issue_store_pending;
  logic                                 issue_access_pending;

  // Sequencer to units
  logic [WIN_IDX_W-1:0]                                 head;
  logic [WIN_DEPTH-1:0][   NUM_SRC-1:0][EG_LIMIT_W-1:0] rd_limit;
  logic [WIN_DEPTH-1:0][EG_LIMIT_W-1:0]                 wr_limit;
  logic [WIN_DEPTH-1:0]                                 may_write;
  logic [WIN_DEPTH-1:0]                                 may_read;
  logic [WIN_DEPTH-1:0]                                 flush_mask;
  logic                                                 halt;
  logic [WIN_IDX_W-1:0]                                 halt_entry;
  logic                                                 halt_req;
  logic [WIN_IDX_W-1:0]                                 halt_req_entry;
  logic                                                 halted;
  logic                                                 halted_wrote;
  logic [ VSTART_W-1:0]                                 halted_vstart;
  logic                                                 halted_done;

  logic      [NUM_UNITS-1:0]                disp_valid;
  logic      [NUM_UNITS-1:0][WIN_IDX_W-1:0] disp_entry;
  uop_t      [NUM_UNITS-1:0]                disp_uop;
  logic      [NUM_UNITS-1:0]                disp_ready;
  unit_evt_t [NUM_UNITS-1:0]                unit_evt;

  // Register file requests
  vrf_rd_req_t [NUM_UNITS-1:0]                         rd_req;
  logic        [NUM_UNITS-1:0]                         rd_gnt;
  // Read slots that a unit does not use are left open
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [NUM_UNITS-1:0][RD_SLOTS-1:0][EG_W-1:0] rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  vrf_wr_req_t [NUM_UNITS-1:0]                         wr_req;
  logic        [NUM_UNITS-1:0]                         wr_gnt;
  vrf_rd_req_t [NUM_UNITS-1:0]                         rd_evt;
  vrf_wr_req_t [NUM_UNITS-1:0]                         wr_evt;
  logic        [     VLEN-1:0]                         v0;
  logic                                                vxsat_set;
  logic        [          4:0]                         fflags_set;

  logic lsu_busy;
  logic lsu_mem_req;
  logic lsu_pmp_valid;

  // ===========================================================================
  // Issue and CSR
  // ===========================================================================

  chv_issue u_issue (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_hart_id       (i_hart_id),
    .i_half_active   (half_r),
    .i_issue_valid   (i_issue_valid),
    .o_issue_ready   (o_issue_ready),
    .i_issue_tag     (i_issue_tag),
    .i_issue_instr   (i_issue_instr),
    .i_issue_rs1     (i_issue_rs1),
    .i_issue_rs2     (i_issue_rs2),
    .i_issue_frs1    (i_issue_frs1),
    .i_resolve_valid (i_resolve_valid),
    .i_resolve_tag   (i_resolve_tag),
    .i_resolve_kill  (i_resolve_kill),
    .o_report_valid  (report_valid),
    .o_report_tag    (o_report_tag),
    .o_report_trap   (o_report_trap),
    .o_report_cause  (o_report_cause),
    .o_report_tval   (o_report_tval),
    .o_report_vstart (o_report_vstart),
    .o_report_result (o_report_result),
    .o_frm           (o_frm),
    .i_fflags_valid  (i_fflags_valid),
    .i_fflags        (i_fflags),
    .i_vxsat_set     (vxsat_set),
    .i_fflags_set    (fflags_set),
    .o_alloc_valid   (alloc_valid),
    .o_alloc_uop     (alloc_uop),
    .i_alloc_ready   (alloc_ready),
    .i_alloc_ptr     (alloc_ptr),
    .o_resolve_ok    (resolve_ok),
    .o_resolve_entry (resolve_entry),
    .o_commit        (commit),
    .o_commit_entry  (commit_entry),
    .o_flush         (flush),
    .o_flush_ptr     (flush_ptr),
    .i_commit_ok     (commit_ok),
    .i_trapped       (trapped),
    .i_trap_cause    (trap_cause),
    .i_trap_tval     (trap_tval),
    .i_trap_vstart   (trap_vstart),
    .i_result        (entry_result),
    .i_ff_vl_valid   (ff_vl_valid),
    .i_ff_vl_entry   (ff_vl_entry),
    .i_ff_vl_value   (ff_vl_value),
    .i_seq_empty     (seq_empty),
    .i_stop_req      (i_stop_req),
    .o_stop_done     (o_stop_done),
    .o_stop_restart  (o_stop_restart),
    .o_stop_tag      (o_stop_tag),
    .o_stop_vstart   (o_stop_vstart),
    .o_halt_req      (halt_req),
    .o_halt_entry    (halt_req_entry),
    .i_halted        (halted),
    .i_halted_wrote  (halted_wrote),
    .i_halted_vstart (halted_vstart),
    .i_halted_done   (halted_done),
    .o_empty         (issue_empty),
    .o_store_pending (issue_store_pending),
    .o_access_pending(issue_access_pending)
  );

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  chv_sequencer u_sequencer (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_alloc_valid   (alloc_valid),
    .i_alloc_uop     (alloc_uop),
    .o_alloc_ready   (alloc_ready),
    .o_alloc_ptr     (alloc_ptr),
    .i_resolve_ok    (resolve_ok),
    .i_resolve_entry (resolve_entry),
    .i_commit        (commit),
    .i_commit_entry  (commit_entry),
    .i_flush         (flush),
    .i_flush_ptr     (flush_ptr),
    .i_halt_req      (halt_req),
    .i_halt_entry    (halt_req_entry),
    .o_halt          (halt),
    .o_halt_entry    (halt_entry),
    .o_halted        (halted),
    .o_halted_wrote  (halted_wrote),
    .o_halted_vstart (halted_vstart),
    .o_halted_done   (halted_done),
    .o_commit_ok     (commit_ok),
    .o_trapped       (trapped),
    .o_trap_cause    (trap_cause),
    .o_trap_tval     (trap_tval),
    .o_trap_vstart   (trap_vstart),
    .o_result        (entry_result),
    .o_ff_vl_valid   (ff_vl_valid),
    .o_ff_vl_entry   (ff_vl_entry),
    .o_ff_vl_value   (ff_vl_value),
    .o_empty         (seq_empty),
    .o_store_pending (seq_store_pending),
    .o_access_pending(seq_access_pending),
    .o_disp_valid    (disp_valid),
    .o_disp_entry    (disp_entry),
    .o_disp_uop      (disp_uop),
    .i_disp_ready    (disp_ready),
    .i_unit_evt      (unit_evt),
    .i_rd_evt        (rd_evt),
    .i_wr_evt        (wr_evt),
    .o_head          (head),
    .o_rd_limit      (rd_limit),
    .o_wr_limit      (wr_limit),
    .o_may_write     (may_write),
    .o_may_read      (may_read),
    .o_flush_mask    (flush_mask)
  );

  // ===========================================================================
  // Register file
  // ===========================================================================

  chv_vrf u_vrf (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_head      (head),
    .i_rd_req    (rd_req),
    .o_rd_gnt    (rd_gnt),
    .o_rd_data   (rd_data),
    .i_wr_req    (wr_req),
    .o_wr_gnt    (wr_gnt),
    .o_v0        (v0),
    .o_vxsat_set (vxsat_set),
    .o_fflags_set(fflags_set)
  );

  always_comb begin
    for (int unsigned unit = 0; unit < NUM_UNITS; unit++) begin
      rd_evt[unit]       = rd_req[unit];
      rd_evt[unit].valid = rd_req[unit].valid & rd_gnt[unit];
      wr_evt[unit]       = wr_req[unit];
      wr_evt[unit].valid = wr_req[unit].valid & wr_gnt[unit];
    end
  end

  // ===========================================================================
  // Integer and fixed-point unit
  // ===========================================================================

  chv_alu u_alu (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_half      (half_r),
    .i_disp_valid(disp_valid[UNIT_ALU]),
    .i_disp_entry(disp_entry[UNIT_ALU]),
    .i_disp_uop  (disp_uop[UNIT_ALU]),
    .o_disp_ready(disp_ready[UNIT_ALU]),
    .i_rd_limit  (rd_limit),
    .i_wr_limit  (wr_limit),
    .i_may_write (may_write),
    .i_flush_mask(flush_mask),
    .i_halt      (halt),
    .i_halt_entry(halt_entry),
    .o_rd_req    (rd_req[UNIT_ALU]),
    .i_rd_gnt    (rd_gnt[UNIT_ALU]),
    .i_rd_data   (rd_data[UNIT_ALU]),
    .o_wr_req    (wr_req[UNIT_ALU]),
    .i_wr_gnt    (wr_gnt[UNIT_ALU]),
    .i_v0        (v0),
    .o_evt       (unit_evt[UNIT_ALU])
  );

  // ===========================================================================
  // Multiplier and divider
  // ===========================================================================

  chv_mul u_mul (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_half      (half_r),
    .i_disp_valid(disp_valid[UNIT_MUL]),
    .i_disp_entry(disp_entry[UNIT_MUL]),
    .i_disp_uop  (disp_uop[UNIT_MUL]),
    .o_disp_ready(disp_ready[UNIT_MUL]),
    .i_rd_limit  (rd_limit),
    .i_wr_limit  (wr_limit),
    .i_may_write (may_write),
    .i_flush_mask(flush_mask),
    .i_halt      (halt),
    .i_halt_entry(halt_entry),
    .o_rd_req    (rd_req[UNIT_MUL]),
    .i_rd_gnt    (rd_gnt[UNIT_MUL]),
    .i_rd_data   (rd_data[UNIT_MUL]),
    .o_wr_req    (wr_req[UNIT_MUL]),
    .i_wr_gnt    (wr_gnt[UNIT_MUL]),
    .i_v0        (v0),
    .o_evt       (unit_evt[UNIT_MUL])
  );

  // ===========================================================================
  // FP16 unit
  // ===========================================================================

  chv_fpu u_fpu (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_half      (half_r),
    .i_disp_valid(disp_valid[UNIT_FPU]),
    .i_disp_entry(disp_entry[UNIT_FPU]),
    .i_disp_uop  (disp_uop[UNIT_FPU]),
    .o_disp_ready(disp_ready[UNIT_FPU]),
    .i_rd_limit  (rd_limit),
    .i_wr_limit  (wr_limit),
    .i_may_write (may_write),
    .i_flush_mask(flush_mask),
    .i_halt      (halt),
    .i_halt_entry(halt_entry),
    .o_rd_req    (rd_req[UNIT_FPU]),
    .i_rd_gnt    (rd_gnt[UNIT_FPU]),
    .i_rd_data   (rd_data[UNIT_FPU]),
    .o_wr_req    (wr_req[UNIT_FPU]),
    .i_wr_gnt    (wr_gnt[UNIT_FPU]),
    .i_v0        (v0),
    .o_evt       (unit_evt[UNIT_FPU])
  );

  // ===========================================================================
  // Permutation unit
  // ===========================================================================

  chv_permute u_permute (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_disp_valid(disp_valid[UNIT_PERM]),
    .i_disp_entry(disp_entry[UNIT_PERM]),
    .i_disp_uop  (disp_uop[UNIT_PERM]),
    .o_disp_ready(disp_ready[UNIT_PERM]),
    .i_rd_limit  (rd_limit),
    .i_wr_limit  (wr_limit),
    .i_may_write (may_write),
    .i_flush_mask(flush_mask),
    .i_halt      (halt),
    .i_halt_entry(halt_entry),
    .o_rd_req    (rd_req[UNIT_PERM]),
    .i_rd_gnt    (rd_gnt[UNIT_PERM]),
    .i_rd_data   (rd_data[UNIT_PERM]),
    .o_wr_req    (wr_req[UNIT_PERM]),
    .i_wr_gnt    (wr_gnt[UNIT_PERM]),
    .i_v0        (v0),
    .o_evt       (unit_evt[UNIT_PERM])
  );

  // ===========================================================================
  // Load-store unit
  // ===========================================================================

  chv_lsu u_lsu (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_disp_valid  (disp_valid[UNIT_LSU]),
    .i_disp_entry  (disp_entry[UNIT_LSU]),
    .i_disp_uop    (disp_uop[UNIT_LSU]),
    .o_disp_ready  (disp_ready[UNIT_LSU]),
    .i_rd_limit    (rd_limit),
    .i_wr_limit    (wr_limit),
    .i_may_write   (may_write),
    .i_may_read    (may_read),
    .i_flush_mask  (flush_mask),
    .i_halt        (halt),
    .i_halt_entry  (halt_entry),
    .o_rd_req      (rd_req[UNIT_LSU]),
    .i_rd_gnt      (rd_gnt[UNIT_LSU]),
    .i_rd_data     (rd_data[UNIT_LSU]),
    .o_wr_req      (wr_req[UNIT_LSU]),
    .i_wr_gnt      (wr_gnt[UNIT_LSU]),
    .i_v0          (v0),
    .o_evt         (unit_evt[UNIT_LSU]),
    .o_busy        (lsu_busy),
    .o_bus_err     (o_bus_err),
    .o_bus_err_addr(o_bus_err_addr),
    .o_mem_req     (lsu_mem_req),
    .i_mem_gnt     (i_mem_gnt),
    .o_mem_addr    (o_mem_addr),
    .o_mem_we      (o_mem_we),
    .o_mem_be      (o_mem_be),
    .o_mem_wdata   (o_mem_wdata),
    .i_mem_rvalid  (i_mem_rvalid),
    .i_mem_rdata   (i_mem_rdata),
    .i_mem_err     (i_mem_err),
    .o_pmp_valid   (lsu_pmp_valid),
    .o_pmp_addr    (o_pmp_addr),
    .o_pmp_len     (o_pmp_len),
    .o_pmp_write   (o_pmp_write),
    .i_pmp_allow   (i_pmp_allow)
  );

  // ===========================================================================
  // Status
  // ===========================================================================

  // Requests are held off in reset, before the first clock edge has reset
  // the state behind them. The PMP check is left ungated to keep its output
  // budget, because a check has no effect outside the block.
  assign o_mem_req      = lsu_mem_req & i_rst_n;
  assign o_report_valid = report_valid & i_rst_n;
  assign o_pmp_valid    = lsu_pmp_valid;

  assign o_vstore_pending  = issue_store_pending | seq_store_pending;
  assign o_vaccess_pending = issue_access_pending | seq_access_pending | lsu_busy;
  assign o_idle            = issue_empty & seq_empty & !lsu_busy;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Simulation checks, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  chv_report_known : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(o_report_valid));

  chv_mem_req_known : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(o_mem_req));

  chv_issue_ready_known : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(o_issue_ready));

  chv_no_accept_in_reset : assert property (@(posedge i_clk)
    !i_rst_n |-> !o_issue_ready && !o_mem_req && !o_report_valid);

  chv_no_pmp_check_in_reset : assert property (@(posedge i_clk)
    !i_rst_n |=> !o_pmp_valid);
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
