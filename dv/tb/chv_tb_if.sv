// =============================================================================
// chv_tb_if.sv : top-level testbench signal bundle
// =============================================================================

interface chv_tb_if (
  input logic clk
);

  localparam int unsigned PMP_REGIONS = 2;

  // ===========================================================================
  // Clock, reset and straps
  // ===========================================================================

  logic        rst_n;
  logic [7:0]  hart_id;
  logic        half_req;
  logic        half_active;

  // ===========================================================================
  // Issue, resolve and report
  // ===========================================================================

  logic        issue_valid;
  logic        issue_ready;
  logic [4:0]  issue_tag;
  logic [31:0] issue_instr;
  logic [31:0] issue_rs1;
  logic [31:0] issue_rs2;
  logic [31:0] issue_frs1;

  logic        resolve_valid;
  logic [4:0]  resolve_tag;
  logic        resolve_kill;

  logic        report_valid;
  logic [4:0]  report_tag;
  logic        report_trap;
  logic [3:0]  report_cause;
  logic [31:0] report_tval;
  logic [6:0]  report_vstart;
  logic [31:0] report_result;

  // ===========================================================================
  // Stop, floating-point state and status
  // ===========================================================================

  logic        stop_req;
  logic        stop_done;
  logic        stop_restart;
  logic [4:0]  stop_tag;
  logic [6:0]  stop_vstart;
  logic [2:0]  frm;
  logic        fflags_valid;
  logic [4:0]  fflags;

  logic        idle;
  logic        vstore_pending;
  logic        vaccess_pending;
  logic        bus_err;
  logic [31:0] bus_err_addr;

  // ===========================================================================
  // Memory and PMP
  // ===========================================================================

  logic        mem_req;
  logic        mem_gnt;
  logic [31:0] mem_addr;
  logic        mem_we;
  logic [3:0]  mem_be;
  logic [31:0] mem_wdata;
  logic        mem_rvalid;
  logic [31:0] mem_rdata;
  logic        mem_err;

  logic        pmp_valid;
  logic [31:0] pmp_addr;
  logic [31:0] pmp_len;
  logic        pmp_write;
  logic        pmp_allow;

  // Deny regions, set by the PMP model
  logic        pmp_deny_en [PMP_REGIONS];
  logic [31:0] pmp_deny_lo [PMP_REGIONS];
  logic [31:0] pmp_deny_hi [PMP_REGIONS];

  // ===========================================================================
  // Same-cycle PMP answer
  // ===========================================================================

  logic [32:0] pmp_last;

  assign pmp_last = {1'b0, pmp_addr} + {1'b0, pmp_len} - 33'd1;

  always_comb begin
    pmp_allow = 1'b1;
    for (int r = 0; r < PMP_REGIONS; r++) begin
      if (pmp_valid && pmp_deny_en[r] &&
          !(pmp_last < {1'b0, pmp_deny_lo[r]} || {1'b0, pmp_addr} > {1'b0, pmp_deny_hi[r]})) begin
        pmp_allow = 1'b0;
      end
    end
  end

endinterface
