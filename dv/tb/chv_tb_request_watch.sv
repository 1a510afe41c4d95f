// =============================================================================
// chv_tb_request_watch.sv : request and bus-error checks of directed tests
// =============================================================================

module chv_tb_request_watch (
  chv_tb_if tb
);

  // ===========================================================================
  // Settings
  // ===========================================================================

  // Tests place in a quiet region only words that no request may touch: those
  // of killed instructions, masked-off elements and elements past a fault
  bit        quiet_enable;
  bit [31:0] quiet_lo;
  bit [31:0] quiet_hi;
  bit        denied_check;
  bit        trace;
  int        trap_quiet_cycles;
  int        since_removal;
  bit        presented;
  bit        strobe_count_enable;
  int        strobes_expected;
  int        strobes_seen;
  int        requests_seen;
  int        cycle;
  int        faults;

  initial begin
    quiet_enable        = $value$plusargs("QUIET_LO=%h", quiet_lo) &&
                          $value$plusargs("QUIET_HI=%h", quiet_hi);
    strobe_count_enable = $value$plusargs("BUS_ERR_EXPECT=%d", strobes_expected);
    denied_check        = $test$plusargs("CHECK_DENIED");
    trace               = $test$plusargs("REQUEST_TRACE");
    since_removal       = -1;
    if (!$value$plusargs("TRAP_QUIET=%d", trap_quiet_cycles)) trap_quiet_cycles = 0;
    if (quiet_enable) $display("tb: no request may touch %h..%h", quiet_lo, quiet_hi);
    if (denied_check) $display("tb: no request may touch a byte that the PMP denies");
    if (strobe_count_enable) $display("tb: exactly %0d bus-error strobes expected", strobes_expected);
    if (trap_quiet_cycles > 0) begin
      $display("tb: no request may start in the %0d cycles after a trap report or stop done", trap_quiet_cycles);
    end
  end

  // ===========================================================================
  // Granted requests
  // ===========================================================================

  function automatic bit word_in_quiet(bit [31:0] word);
    return quiet_enable && !(word + 32'd3 < quiet_lo || word > quiet_hi);
  endfunction

  function automatic bit byte_denied(bit [31:0] address);
    for (int region = 0; region < tb.PMP_REGIONS; region++) begin
      if (tb.pmp_deny_en[region] === 1'b1 && address >= tb.pmp_deny_lo[region] &&
          address <= tb.pmp_deny_hi[region]) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Counted as the environment counts its cycles, so traces line up
  always @(posedge tb.clk) cycle++;

  always @(negedge tb.clk) begin
    if (tb.rst_n === 1'b1 && tb.mem_req === 1'b1 && tb.mem_gnt === 1'b1) begin
      requests_seen++;
      if (trace) $display("watch: cycle %0d %s %h", cycle, tb.mem_we ? "write" : "read", tb.mem_addr);
      if (word_in_quiet(tb.mem_addr)) begin
        faults++;
        $error("watch: %s request at %h inside the quiet region %h..%h",
               tb.mem_we ? "write" : "read", tb.mem_addr, quiet_lo, quiet_hi);
      end
      if (denied_check) begin
        for (int lane = 0; lane < 4; lane++) begin
          if (tb.mem_be[lane] && byte_denied(tb.mem_addr + 32'(lane))) begin
            faults++;
            $error("watch: %s request at %h enables byte %0d, which the PMP denies",
                   tb.mem_we ? "write" : "read", tb.mem_addr, lane);
            break;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Requests after a trap report or stop done
  // ===========================================================================

  // A trap report removes every younger instruction, a stop is done only once
  // nothing but discarded reads is left, and an instruction accepted after
  // either needs several cycles to reach the port. A request that starts right
  // after them belongs to a removed load. Tests enable this only where no older
  // store is still streaming at a trap.
  always @(negedge tb.clk) begin
    if (tb.rst_n !== 1'b1) begin
      since_removal = -1;
      presented     = 0;
    end else begin
      if (since_removal >= 0) since_removal++;
      if (trap_quiet_cycles > 0 && since_removal > 0 && since_removal <= trap_quiet_cycles &&
          tb.mem_req === 1'b1 && !presented) begin
        faults++;
        $error("watch: %s request at %h starts %0d cycles after a trap report or stop done",
               tb.mem_we ? "write" : "read", tb.mem_addr, since_removal);
      end
      if ((tb.report_valid === 1'b1 && tb.report_trap === 1'b1) || tb.stop_done === 1'b1) since_removal = 0;
      presented = tb.mem_req === 1'b1 && tb.mem_gnt !== 1'b1;
    end
  end

  // ===========================================================================
  // Bus-error strobes
  // ===========================================================================

  // The count is set by the program, one strobe per error word of every load
  // that completes, so a removed load that left a strobe shows up in it
  always @(negedge tb.clk) begin
    if (tb.rst_n === 1'b1 && tb.bus_err === 1'b1) strobes_seen++;
  end

  final begin
    if (strobe_count_enable && strobes_seen != strobes_expected) begin
      $error("watch: %0d bus-error strobes, expected %0d", strobes_seen, strobes_expected);
    end
    if (quiet_enable || denied_check || strobe_count_enable || trap_quiet_cycles > 0) begin
      $display("tb: request watch saw %0d granted requests, %0d faults, %0d bus-error strobes",
               requests_seen, faults, strobes_seen);
    end
  end

endmodule

bind chv_tb_top chv_tb_request_watch u_request_watch (.tb(tb_if));
