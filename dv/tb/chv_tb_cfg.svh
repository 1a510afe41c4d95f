// =============================================================================
// chv_tb_cfg.svh : run settings read from plusargs
// =============================================================================

class chv_tb_cfg;

  string       program_path   = "";
  int unsigned max_cycles     = 200000;
  int unsigned max_errors     = 10;
  bit [7:0]    hart_id        = 8'h5a;

  // Core model
  int unsigned resolve_min    = 0;
  int unsigned resolve_max    = 4;
  int unsigned kill_percent   = 0;
  int unsigned bubble_percent = 0;
  int unsigned window_max     = 12;
  int unsigned half_mode      = 0;

  // Width patterns of TB_HALF hints: the gaps between the changes, and the
  // number of patterns that the program must run
  int unsigned half_gaps[$]   = '{1, 1};
  int unsigned half_count     = 0;

  // Memory responder
  int unsigned grant_max      = 3;
  int unsigned grant_zero     = 50;
  int unsigned latency_min    = 1;
  int unsigned latency_max    = 4;
  bit          error_enable   = 0;
  bit [31:0]   error_lo       = 0;
  bit [31:0]   error_hi       = 0;

  // PMP deny regions
  bit          deny_enable[2] = '{0, 0};
  bit [31:0]   deny_lo[2]     = '{0, 0};
  bit [31:0]   deny_hi[2]     = '{0, 0};

  // Reset in mid-traffic
  int unsigned reset_delay    = 0;
  int unsigned reset_length   = 3;
  int unsigned reset_count    = 0;
  int unsigned reset_gap      = 400;
  bit          reset_noise    = 1;

  // Interrupt stops
  int unsigned stop_percent   = 0;
  int unsigned stop_delay_max = 8;
  bit          stop_check     = 1;
  int          stop_half      = -1;
  int unsigned stop_count     = 0;
  int unsigned stop_every     = 0;

  // Resolve of a removed instruction in a trap-report cycle (1 plain, 2 kill)
  int unsigned resolve_removed = 0;

  // Measurement checks
  bit          check_chain    = 0;
  int unsigned check_stream   = 0;
  int unsigned check_work     = 0;
  int unsigned check_fma      = 0;
  int unsigned check_elements = 0;

  // Final memory image, for comparing runs of one program
  string       image_path     = "";

  // Memory faults of random programs and the core model's trap handler
  int unsigned fault_percent   = 0;
  int unsigned trim_percent    = 0;
  int unsigned bus_err_percent = 0;
  bit          faults_off      = 0;
  bit          tb_handler      = 0;
  bit          stop_kill       = 1;

  // Deny and error regions that the fault hints set
  bit          fault_error_en  = 0;
  bit [31:0]   fault_error_lo  = 0;
  bit [31:0]   fault_error_hi  = 0;

  function void read_plusargs();
    string text;

    void'($value$plusargs("PROG=%s", program_path));
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    void'($value$plusargs("MAX_ERRORS=%d", max_errors));
    void'($value$plusargs("HART_ID=%h", hart_id));
    void'($value$plusargs("RESOLVE_MIN=%d", resolve_min));
    void'($value$plusargs("RESOLVE_MAX=%d", resolve_max));
    void'($value$plusargs("KILL_PCT=%d", kill_percent));
    void'($value$plusargs("BUBBLE_PCT=%d", bubble_percent));
    void'($value$plusargs("WINDOW=%d", window_max));
    void'($value$plusargs("HALF=%d", half_mode));
    void'($value$plusargs("HALF_COUNT=%d", half_count));
    if ($value$plusargs("HALF_GAPS=%s", text)) read_half_gaps(text);
    void'($value$plusargs("GNT_MAX=%d", grant_max));
    void'($value$plusargs("GNT_ZERO_PCT=%d", grant_zero));
    void'($value$plusargs("LAT_MIN=%d", latency_min));
    void'($value$plusargs("LAT_MAX=%d", latency_max));
    if ($value$plusargs("ERR_LO=%h", error_lo) && $value$plusargs("ERR_HI=%h", error_hi)) begin
      error_enable = 1;
    end
    if ($value$plusargs("PMP_DENY0_LO=%h", deny_lo[0]) &&
        $value$plusargs("PMP_DENY0_HI=%h", deny_hi[0])) begin
      deny_enable[0] = 1;
    end
    if ($value$plusargs("PMP_DENY1_LO=%h", deny_lo[1]) &&
        $value$plusargs("PMP_DENY1_HI=%h", deny_hi[1])) begin
      deny_enable[1] = 1;
    end
    void'($value$plusargs("RESET_DELAY=%d", reset_delay));
    void'($value$plusargs("RESET_LENGTH=%d", reset_length));
    void'($value$plusargs("RESETS=%d", reset_count));
    void'($value$plusargs("RESET_GAP=%d", reset_gap));
    void'($value$plusargs("RESET_NOISE=%d", reset_noise));
    void'($value$plusargs("STOP_PCT=%d", stop_percent));
    void'($value$plusargs("STOP_DELAY=%d", stop_delay_max));
    void'($value$plusargs("STOP_CHECK=%d", stop_check));
    void'($value$plusargs("STOP_HALF=%d", stop_half));
    void'($value$plusargs("STOP_COUNT=%d", stop_count));
    void'($value$plusargs("STOP_EVERY=%d", stop_every));
    void'($value$plusargs("RESOLVE_REMOVED=%d", resolve_removed));
    check_chain = $test$plusargs("CHECK_CHAIN");
    void'($value$plusargs("CHECK_STREAM=%d", check_stream));
    void'($value$plusargs("CHECK_WORK=%d", check_work));
    void'($value$plusargs("CHECK_FMA=%d", check_fma));
    void'($value$plusargs("CHECK_ELEMENTS=%d", check_elements));
    void'($value$plusargs("IMAGE_OUT=%s", image_path));

    // Latency below one cycle would answer in the grant cycle
    if (latency_min == 0) latency_min = 1;
    if (latency_max < latency_min) latency_max = latency_min;
    if (resolve_max < resolve_min) resolve_max = resolve_min;
    if (window_max > 24) window_max = 24;
    if (reset_length == 0) reset_length = 1;
    if (reset_gap < 20) reset_gap = 20;

    // Memory faults
    void'($value$plusargs("GEN_FAULTS=%d", fault_percent));
    void'($value$plusargs("GEN_TRIMS=%d", trim_percent));
    void'($value$plusargs("GEN_BUS_ERR=%d", bus_err_percent));
    faults_off = $test$plusargs("FAULTS_OFF");
    void'($value$plusargs("STOP_KILL=%d", stop_kill));
    tb_handler = $test$plusargs("TB_HANDLER") || fault_percent > 0 || trim_percent > 0 || bus_err_percent > 0;
  endfunction

  // Gaps in cycles, separated by commas, each at least 1
  function void read_half_gaps(string text);
    int unsigned gap = 0;
    half_gaps.delete();
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (gap == 0) $fatal(1, "tb: +HALF_GAPS=%s needs gaps of at least one cycle", text);
        half_gaps.push_back(gap);
        gap = 0;
      end else if (text[i] >= "0" && text[i] <= "9") begin
        gap = gap * 10 + int'(text[i]) - int'("0");
      end else begin
        $fatal(1, "tb: +HALF_GAPS=%s is not a list of numbers", text);
      end
    end
  endfunction

  // Every request is granted in its request cycle
  function bit one_cycle_grant();
    return grant_max == 0;
  endfunction

  function void print();
    if (program_path != "") $display("tb: program %s", program_path);
    $display("tb: resolve delay %0d..%0d, kill %0d%%, issue bubbles %0d%%, window %0d, half mode %0d",
             resolve_min, resolve_max, kill_percent, bubble_percent, window_max, half_mode);
    $display("tb: grant delay 0..%0d (%0d%% zero), latency %0d..%0d", grant_max, grant_zero,
             latency_min, latency_max);
    if (error_enable) $display("tb: error region %h..%h", error_lo, error_hi);
    if (stop_percent > 0) $display("tb: stops after %0d%% of accepts, delay 0..%0d", stop_percent,
                                   stop_delay_max);
    if (stop_every > 0) $display("tb: stop %0d cycles after every resume", stop_every);
    if (stop_half >= 0) $display("tb: width switch %0d cycles into every stop", stop_half);
    if (half_count > 0) begin
      string gaps = "";
      foreach (half_gaps[i]) gaps = $sformatf("%s%s%0d", gaps, i == 0 ? "" : ",", half_gaps[i]);
      $display("tb: %0d width patterns with gaps %s", half_count, gaps);
    end
    if (half_mode == 3) $display("tb: width bursts of 2 to 4 changes, 1 to 3 cycles apart");
    if (reset_count > 0) $display("tb: %0d resets of 1..%0d cycles, 20..%0d cycles apart", reset_count,
                                  reset_length, reset_gap);
    for (int r = 0; r < 2; r++) begin
      if (deny_enable[r]) $display("tb: PMP deny region %h..%h", deny_lo[r], deny_hi[r]);
    end
  endfunction

endclass
