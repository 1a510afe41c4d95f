// =============================================================================
// chv_gls_reset_tb.sv : control outputs known after reset from X
// =============================================================================

module chv_gls_reset_tb;

  import chv_pkg::*;

  localparam int unsigned RESET_CYCLES_DEFAULT = 4;
  localparam int unsigned CHECK_CYCLES         = 16;

  // ===========================================================================
  // Ports
  // ===========================================================================

  logic                 clk = 1'b0;
  logic                 rst_n;
  logic                 half_active;
  logic                 issue_ready;
  logic [TAG_W-1:0]     report_tag;
  logic                 report_valid;
  logic                 report_trap;
  logic [CAUSE_W-1:0]   report_cause;
  logic [XLEN-1:0]      report_tval;
  logic [VSTART_W-1:0]  report_vstart;
  logic [XLEN-1:0]      report_result;
  logic                 stop_done;
  logic                 stop_restart;
  logic [TAG_W-1:0]     stop_tag;
  logic [VSTART_W-1:0]  stop_vstart;
  logic [2:0]           frm;
  logic                 idle;
  logic                 vstore_pending;
  logic                 vaccess_pending;
  logic                 bus_err;
  logic [ADDR_W-1:0]    bus_err_addr;
  logic                 mem_req;
  logic [ADDR_W-1:0]    mem_addr;
  logic                 mem_we;
  logic [3:0]           mem_be;
  logic [31:0]          mem_wdata;
  logic                 pmp_valid;
  logic [ADDR_W-1:0]    pmp_addr;
  logic [ADDR_W-1:0]    pmp_len;
  logic                 pmp_write;

  always #5 clk = ~clk;

  // Idle inputs, so that only reset can make the outputs known
  chv_top dut (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_hart_id         ('0),
    .i_half_req        (1'b0),
    .o_half_active     (half_active),
    .i_issue_valid     (1'b0),
    .o_issue_ready     (issue_ready),
    .i_issue_tag       ('0),
    .i_issue_instr     ('0),
    .i_issue_rs1       ('0),
    .i_issue_rs2       ('0),
    .i_issue_frs1      ('0),
    .i_resolve_valid   (1'b0),
    .i_resolve_tag     ('0),
    .i_resolve_kill    (1'b0),
    .o_report_valid    (report_valid),
    .o_report_tag      (report_tag),
    .o_report_trap     (report_trap),
    .o_report_cause    (report_cause),
    .o_report_tval     (report_tval),
    .o_report_vstart   (report_vstart),
    .o_report_result   (report_result),
    .i_stop_req        (1'b0),
    .o_stop_done       (stop_done),
    .o_stop_restart    (stop_restart),
    .o_stop_tag        (stop_tag),
    .o_stop_vstart     (stop_vstart),
    .o_frm             (frm),
    .i_fflags_valid    (1'b0),
    .i_fflags          ('0),
    .o_idle            (idle),
    .o_vstore_pending  (vstore_pending),
    .o_vaccess_pending (vaccess_pending),
    .o_bus_err         (bus_err),
    .o_bus_err_addr    (bus_err_addr),
    .o_mem_req         (mem_req),
    .i_mem_gnt         (1'b0),
    .o_mem_addr        (mem_addr),
    .o_mem_we          (mem_we),
    .o_mem_be          (mem_be),
    .o_mem_wdata       (mem_wdata),
    .i_mem_rvalid      (1'b0),
    .i_mem_rdata       ('0),
    .i_mem_err         (1'b0),
    .o_pmp_valid       (pmp_valid),
    .o_pmp_addr        (pmp_addr),
    .o_pmp_len         (pmp_len),
    .o_pmp_write       (pmp_write),
    .i_pmp_allow       (1'b0)
  );

  // ===========================================================================
  // Check
  // ===========================================================================

  // Strobes, handshakes, status and the rounding mode. Data outputs are
  // qualified by these and may stay unknown.
  logic [13:0] control;

  assign control = {half_active, issue_ready, report_valid, stop_done, stop_restart, frm, idle,
                    vstore_pending, vaccess_pending, bus_err, mem_req, pmp_valid};

  int unsigned reset_cycles;
  int unsigned errors;

  initial begin
    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = RESET_CYCLES_DEFAULT;
    errors = 0;
    rst_n  = 1'b0;

    // The first reset edge sets the registers, so outputs count from the second
    for (int cycle = 0; cycle < reset_cycles; cycle++) begin
      @(posedge clk);
      #1;
      if (cycle > 0 && $isunknown(control)) begin
        $error("control output unknown in reset cycle %0d: %b", cycle, control);
        errors++;
      end
    end

    rst_n = 1'b1;
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      if ($isunknown(control)) begin
        $error("control output unknown %0d cycles after reset: %b", cycle + 1, control);
        errors++;
      end
    end

    if (errors == 0) $display("RESET CHECK PASSED");
    $finish;
  end

endmodule
