// =============================================================================
// chv_tb_top.sv : top-level testbench of the vector unit
// =============================================================================

module chv_tb_top;

  import chv_tb_pkg::*;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  chv_tb_if tb_if (.clk(clk));

  // ===========================================================================
  // Device under test
  // ===========================================================================

  chv_top dut (
    .i_clk             (clk),
    .i_rst_n           (tb_if.rst_n),
    .i_hart_id         (tb_if.hart_id),
    .i_half_req        (tb_if.half_req),
    .o_half_active     (tb_if.half_active),
    .i_issue_valid     (tb_if.issue_valid),
    .o_issue_ready     (tb_if.issue_ready),
    .i_issue_tag       (tb_if.issue_tag),
    .i_issue_instr     (tb_if.issue_instr),
    .i_issue_rs1       (tb_if.issue_rs1),
    .i_issue_rs2       (tb_if.issue_rs2),
    .i_issue_frs1      (tb_if.issue_frs1),
    .i_resolve_valid   (tb_if.resolve_valid),
    .i_resolve_tag     (tb_if.resolve_tag),
    .i_resolve_kill    (tb_if.resolve_kill),
    .o_report_valid    (tb_if.report_valid),
    .o_report_tag      (tb_if.report_tag),
    .o_report_trap     (tb_if.report_trap),
    .o_report_cause    (tb_if.report_cause),
    .o_report_tval     (tb_if.report_tval),
    .o_report_vstart   (tb_if.report_vstart),
    .o_report_result   (tb_if.report_result),
    .i_stop_req        (tb_if.stop_req),
    .o_stop_done       (tb_if.stop_done),
    .o_stop_restart    (tb_if.stop_restart),
    .o_stop_tag        (tb_if.stop_tag),
    .o_stop_vstart     (tb_if.stop_vstart),
    .o_frm             (tb_if.frm),
    .i_fflags_valid    (tb_if.fflags_valid),
    .i_fflags          (tb_if.fflags),
    .o_idle            (tb_if.idle),
    .o_vstore_pending  (tb_if.vstore_pending),
    .o_vaccess_pending (tb_if.vaccess_pending),
    .o_bus_err         (tb_if.bus_err),
    .o_bus_err_addr    (tb_if.bus_err_addr),
    .o_mem_req         (tb_if.mem_req),
    .i_mem_gnt         (tb_if.mem_gnt),
    .o_mem_addr        (tb_if.mem_addr),
    .o_mem_we          (tb_if.mem_we),
    .o_mem_be          (tb_if.mem_be),
    .o_mem_wdata       (tb_if.mem_wdata),
    .i_mem_rvalid      (tb_if.mem_rvalid),
    .i_mem_rdata       (tb_if.mem_rdata),
    .i_mem_err         (tb_if.mem_err),
    .o_pmp_valid       (tb_if.pmp_valid),
    .o_pmp_addr        (tb_if.pmp_addr),
    .o_pmp_len         (tb_if.pmp_len),
    .o_pmp_write       (tb_if.pmp_write),
    .i_pmp_allow       (tb_if.pmp_allow)
  );

  // ===========================================================================
  // Program load and run
  // ===========================================================================

`ifdef CHV_COMMIT_LOG
  class chv_tb_commit_adapter extends chv_tb_retire_hook;
    chv_gen_pkg::chv_commit_log log;

    virtual function void scalar(int unsigned pc, bit [31:0] instr, int unsigned rd,
                                 bit [31:0] value);
      log.scalar(pc, instr, rd, value);
    endfunction

    virtual function void scalar_store(int unsigned pc, bit [31:0] instr, int unsigned addr,
                                       int unsigned size, bit [31:0] data);
      log.scalar_store(pc, instr, addr, size, data);
    endfunction

    virtual function void vector(int unsigned pc, bit [31:0] instr,
                                 chv_ref_pkg::chv_ref_model model,
                                 chv_ref_pkg::chv_ref_outcome_t outcome);
      log.vector(pc, instr, model, outcome);
    endfunction
  endclass
`endif

  logic [7:0] program_image[65536];
  chv_tb_env  env;

  function automatic bit load_program();
    int file;

`ifdef CHV_COMMIT_LOG
    int unsigned               seed;
    chv_gen_pkg::chv_rand_prog generator;
    if ($value$plusargs("GEN_SEED=%d", seed)) begin
      generator = new();
      generator.build(env.dut_image, seed);
      $display("tb: random program of seed %0d, %0d instructions", seed, generator.instructions);
      return 1;
    end
`endif

    foreach (program_image[i]) program_image[i] = 8'h00;
    file = $fopen(env.cfg.program_path, "r");
    if (file == 0) begin
      $error("tb: cannot open program '%s' (+PROG=)", env.cfg.program_path);
      return 0;
    end
    $fclose(file);
    $readmemh(env.cfg.program_path, program_image);
    foreach (program_image[i]) env.load_byte(i, program_image[i]);
    return 1;
  endfunction

  initial begin
    env = new(tb_if);
    if (!load_program()) begin
      $display("TEST FAILED");
      $finish;
    end
    env.build();

`ifdef CHV_COMMIT_LOG
    begin
      string                path;
      chv_tb_commit_adapter adapter;
      if ($value$plusargs("COMMIT_LOG=%s", path)) begin
        adapter     = new();
        adapter.log = new(path, env.initial_image);
        env.core.add_hook(adapter);
      end
      env.run();
      if (adapter != null) adapter.log.close();
    end
`else
    env.run();
`endif
    $finish;
  end

  // The netlist has no inner names, so these probes are left out of its runs
`ifndef CHV_NETLIST

  // ===========================================================================
  // Register-file grants for the chain figure
  // ===========================================================================

  // The chain figure is taken inside the block, because the commit rule holds
  // the consumer's acknowledge until the producer is close to done.
  bit vrf_trace = $test$plusargs("VRF_TRACE");

  always @(negedge clk) begin
    if (env != null && tb_if.rst_n === 1'b1) begin
      if (vrf_trace) trace_vrf();
      if (dut.rd_evt[chv_pkg::UNIT_ALU].valid === 1'b1) begin
        for (int slot = 0; slot < chv_pkg::RD_SLOTS; slot++) begin
          if (dut.rd_evt[chv_pkg::UNIT_ALU].slot_valid[slot] === 1'b1) begin
            env.meter.on_alu_read(env.cycle, 32'(dut.rd_evt[chv_pkg::UNIT_ALU].addr[slot]));
          end
        end
      end
      if (dut.wr_evt[chv_pkg::UNIT_LSU].valid === 1'b1) begin
        env.meter.on_lsu_write(env.cycle, 32'(dut.wr_evt[chv_pkg::UNIT_LSU].addr));
      end
    end
  end

  // Register-file traffic of every unit, for debugging with +VRF_TRACE
  function automatic void trace_vrf();
    for (int unit = 0; unit < chv_pkg::NUM_UNITS; unit++) begin
      if (dut.rd_evt[unit].valid === 1'b1) begin
        for (int slot = 0; slot < chv_pkg::RD_SLOTS; slot++) begin
          if (dut.rd_evt[unit].slot_valid[slot] === 1'b1) begin
            $display("vrf: cycle %0d unit %0d entry %0d reads EG %0d", env.cycle, unit,
                     dut.rd_evt[unit].entry, dut.rd_evt[unit].addr[slot]);
          end
        end
      end
      if (dut.wr_evt[unit].valid === 1'b1) begin
        $display("vrf: cycle %0d unit %0d entry %0d writes EG %0d data %h enable %h", env.cycle, unit,
                 dut.wr_evt[unit].entry, dut.wr_evt[unit].addr, dut.wr_evt[unit].data,
                 dut.wr_evt[unit].bit_en);
      end
    end
  endfunction

`endif

  // ===========================================================================
  // Port protocol assertions
  // ===========================================================================

`ifndef SYNTHESIS

  chv_tb_mem_hold :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    tb_if.mem_req && !tb_if.mem_gnt |=> tb_if.mem_req && $stable(tb_if.mem_addr) &&
      $stable(tb_if.mem_we) && $stable(tb_if.mem_be) && $stable(tb_if.mem_wdata))
  else $error("memory request dropped or changed before its grant");

  chv_tb_store_is_access :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    tb_if.vstore_pending |-> tb_if.vaccess_pending)
  else $error("vector store pending without vector access pending");

  chv_tb_idle_no_access :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    tb_if.idle |-> !tb_if.vaccess_pending)
  else $error("idle with a vector access pending");

  chv_tb_trap_not_ready :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    tb_if.report_valid && tb_if.report_trap |-> !tb_if.issue_ready)
  else $error("issue ready in a trap-report cycle");

  chv_tb_stop_not_ready :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    tb_if.stop_done |-> !tb_if.issue_ready)
  else $error("issue ready in a stop-done cycle");

  chv_tb_pmp_length :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    tb_if.pmp_valid |-> tb_if.pmp_len != 0)
  else $error("PMP check of an empty range");

  chv_tb_outputs_known :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    !$isunknown({tb_if.issue_ready, tb_if.report_valid, tb_if.mem_req, tb_if.pmp_valid,
                 tb_if.idle, tb_if.vstore_pending, tb_if.vaccess_pending, tb_if.bus_err,
                 tb_if.stop_done, tb_if.half_active}))
  else $error("control output unknown after reset");

  // A synchronous reset quiets the ports from the second reset cycle on
  chv_tb_reset_quiet :
  assert property (@(posedge clk)
    !tb_if.rst_n && $past(!tb_if.rst_n) |->
      !tb_if.issue_ready && !tb_if.report_valid && !tb_if.mem_req && !tb_if.pmp_valid)
  else $error("port active during reset");

`endif

endmodule
