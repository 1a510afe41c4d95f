// =============================================================================
// chv_tb_env.svh : testbench assembly, cycle loop and end of test
// =============================================================================

class chv_tb_env;

  localparam bit [31:0] INIT_LO = 32'h0000_e000;
  localparam bit [31:0] INIT_HI = 32'h0000_e1ff;
  localparam int        RESET_CYCLES = 5;

  // Random resets wait this long for their traffic state, then take any
  localparam int        RESET_WAIT_MAX = 10000;
  localparam int        TRIM_WINDOW    = 8;

  // vl8re32.v v0, (x10), the access in the first cycle after a reset
  localparam bit [31:0] RESET_LOAD = {3'b111, 1'b0, 2'b00, 1'b1, 5'b01000, 5'd10, 3'b110, 5'd0, 7'b0000111};

  typedef enum {
    TARGET_ANY,
    TARGET_STORE,
    TARGET_STOP,
    TARGET_WIDTH,
    TARGET_TRIM
  } target_e;

  virtual chv_tb_if vif;
  chv_tb_cfg        cfg;
  chv_tb_meter      meter;
  chv_tb_mem        mem;
  chv_tb_pmp        pmp;
  chv_tb_scoreboard scoreboard;
  chv_tb_core       core;
  chv_tb_cov        cov;
  chv_ref_model     model;
  chv_mem_image     dut_image;
  chv_mem_image     initial_image;

  int cycle;
  int reset_hold;
  int reset_countdown;
  int half_countdown;
  bit was_reset;
  bit last_half;
  int stop_seen;

  // Width requests not yet followed, the cycle since which the request and
  // the reset have been steady, and the changes left of a running pattern
  int half_requests[$];
  int half_settle;
  int half_next;
  int unsigned half_gaps[$];
  bit half_hinted;

  // Resets in mid-traffic
  int          resets_left;
  int          reset_armed;
  target_e     reset_target;
  int          reset_low;
  bit          mid_reset;
  int          first_cycle;
  int          last_deny_cycle;
  int unsigned accepts_since_reset;
  int unsigned accesses_since_reset;
  int          errors_env;
  int          noise_seed;

  function new(virtual chv_tb_if vif);
    this.vif  = vif;
    cfg       = new();
    meter     = new();
    dut_image = new();
    cfg.read_plusargs();
  endfunction

  function void load_byte(int unsigned addr, byte unsigned data);
    dut_image.write8(addr, data);
  endfunction

  // ===========================================================================
  // Build after the program is loaded
  // ===========================================================================

  function void build();
    for (bit [31:0] addr = INIT_LO; addr <= INIT_HI; addr++) begin
      dut_image.write8(addr, 8'($urandom));
    end
    initial_image = dut_image.clone();

    model = new(dut_image.clone(), cfg.hart_id);
    model.reset();

    mem        = new(vif, cfg, meter, dut_image);
    pmp        = new(vif, cfg, meter);
    scoreboard = new(model, dut_image);
    core       = new(vif, cfg, meter, scoreboard, dut_image);
    core.mem   = mem;
    cov        = new(vif, core, model);
    pmp.apply(model);
    if (cfg.error_enable) model.set_error_region(cfg.error_lo, cfg.error_hi);

    vif.rst_n        = 0;
    vif.hart_id      = cfg.hart_id;
    vif.half_req     = cfg.half_mode == 1;
    vif.stop_req     = 0;
    vif.fflags_valid = 0;
    vif.fflags       = 0;
    reset_hold       = RESET_CYCLES;
    reset_countdown  = -1;
    half_countdown   = $urandom_range(300, 20);
    half_settle      = -1;
    half_next        = -1;
    half_hinted      = 0;
    stop_seen        = -1;
    resets_left      = cfg.reset_count;
    reset_armed      = -1;
    last_deny_cycle  = -1000;
    arm_reset();
    cfg.print();
  endfunction

  // Memory returns to the loaded image, so the restarted program sees the
  // same inputs as the first run.
  function void restore_memory();
    for (int unsigned addr = 0; addr < 32'h1_0000; addr++) begin
      dut_image.write8(addr, initial_image.read8(addr));
      model.mem.write8(addr, initial_image.read8(addr));
    end
  endfunction

  function void start_reset(int length);
    bit store = 0;
    bit load  = 0;
    bit idle;

    foreach (mem.responses[i]) begin
      if (mem.responses[i].write) store = 1;
      else load = 1;
    end
    idle = core.window.size() == 0 && !core.presenting && vif.idle === 1'b1 && !store && !load &&
           core.stop_state != chv_tb_core::STOP_WAIT;
    meter.on_reset(idle, store, load, core.stop_state == chv_tb_core::STOP_WAIT,
                   half_requests.size() != 0, trim_in_progress());
    $display("tb: reset asserted at cycle %0d for %0d cycles, %0d in flight%s%s%s%s%s", cycle, length,
             core.window.size(), store ? ", store outstanding" : "", load ? ", load outstanding" : "",
             core.stop_state == chv_tb_core::STOP_WAIT ? ", stop requested" : "",
             half_requests.size() != 0 ? ", width switch" : "", trim_in_progress() ? ", fof trim" : "");

    if (!mid_reset) noise_seed = int'($urandom);
    reset_hold        = length;
    reset_low         = 0;
    mid_reset         = 1;
    half_requests.delete();
    half_next         = -1;
    half_hinted       = 0;
    core.restart();
    mem.reset();
    restore_memory();
    model.reset();

    // The register file is not reset, so the registers that the check does
    // not load take the block's values at the dump
    scoreboard.loose_regs = 32'hffff_ff00;
    queue_reset_check();
  endfunction

  // A whole-register load in the first cycle, the CSRs against their reset
  // values, then every register to the dump area and a memory comparison.
  // vimpl is left out, because its width bit follows the synchronizer, which
  // settles again after the reset while the read is in flight.
  function void queue_reset_check();
    chv_tb_core::entry_t entries[$];
    bit [11:0] csrs[8] = '{12'hc20, 12'hc21, 12'h008, 12'h00a, 12'h009, 12'h003, 12'h00f, 12'hc22};

    entries.push_back(core.synthetic(RESET_LOAD, INIT_LO));
    foreach (csrs[i]) entries.push_back(core.synthetic({csrs[i], 5'd0, 3'b010, 5'd10, 7'b1110011}, 0));
    for (int group = 0; group < 4; group++) begin
      entries.push_back(core.synthetic(chv_tb_core::dump_store(group),
                                       chv_tb_core::DUMP_BASE + 32'h80 * group));
    end
    core.check_after_reset(entries);
  endfunction

  // ===========================================================================
  // Random resets
  // ===========================================================================

  function void arm_reset();
    target_e choices[$];
    if (resets_left == 0) begin
      reset_armed = -1;
      return;
    end
    choices.push_back(TARGET_ANY);
    choices.push_back(TARGET_STORE);
    if (cfg.stop_percent > 0) choices.push_back(TARGET_STOP);
    if (cfg.half_mode == 2) choices.push_back(TARGET_WIDTH);
    if (cfg.deny_enable[0] || cfg.deny_enable[1] || cfg.trim_percent > 0) choices.push_back(TARGET_TRIM);
    reset_target = choices[$urandom_range(choices.size() - 1)];
    reset_armed  = cycle + $urandom_range(cfg.reset_gap, 20);
  endfunction

  function bit is_fof_load(bit [31:0] instr);
    return instr[6:0] == 7'b0000111 && chv_tb_core::is_vector(instr) && instr[27:26] == 2'b00 &&
           instr[24:20] == 5'b10000;
  endfunction

  // A fault-only-first load in flight while denied PMP checks are answered
  function bit trim_in_progress();
    if (cycle - last_deny_cycle > TRIM_WINDOW) return 0;
    foreach (core.window[i]) begin
      if (is_fof_load(core.window[i].instr)) return 1;
    end
    return 0;
  endfunction

  function bit in_traffic();
    return core.window.size() != 0 || vif.idle !== 1'b1 || mem.responses.size() != 0;
  endfunction

  function bit random_reset_due();
    bit hit;
    if (reset_armed < 0 || cycle < reset_armed || core.reset_check || core.done()) return 0;
    case (reset_target)
      TARGET_STORE: begin
        hit = 0;
        foreach (mem.responses[i]) if (mem.responses[i].write) hit = 1;
      end
      TARGET_STOP:  hit = core.stop_state == chv_tb_core::STOP_WAIT;
      TARGET_WIDTH: hit = half_requests.size() != 0 && in_traffic();
      TARGET_TRIM:  hit = trim_in_progress();
      default:      hit = in_traffic();
    endcase
    if (!hit && cycle - reset_armed > RESET_WAIT_MAX) hit = in_traffic();
    return hit;
  endfunction

  // Every input toggles at random while the block is held in reset, and the
  // block must ignore all of it. The noise has a random stream of its own,
  // seeded at the first reset, so that it leaves the stimulus stream alone.
  function void drive_noise();
    vif.issue_valid   = 1'($random(noise_seed));
    vif.issue_tag     = 5'($random(noise_seed));
    vif.issue_instr   = $random(noise_seed);
    vif.issue_rs1     = $random(noise_seed);
    vif.issue_rs2     = $random(noise_seed);
    vif.issue_frs1    = $random(noise_seed);
    vif.resolve_valid = 1'($random(noise_seed));
    vif.resolve_tag   = 5'($random(noise_seed));
    vif.resolve_kill  = 1'($random(noise_seed));
    vif.stop_req      = 1'($random(noise_seed));
    vif.fflags_valid  = 1'($random(noise_seed));
    vif.fflags        = 5'($random(noise_seed));
    vif.mem_gnt       = 1'($random(noise_seed));
    vif.mem_rvalid    = 1'($random(noise_seed));
    vif.mem_rdata     = $random(noise_seed);
    vif.mem_err       = 1'($random(noise_seed));
  endfunction

  // ===========================================================================
  // Port checks after a reset
  // ===========================================================================

  function void env_error(string message);
    errors_env++;
    $error("reset: %s", message);
  endfunction

  static function bit is_access(bit [31:0] instr);
    return (instr[6:0] == 7'b0000111 || instr[6:0] == 7'b0100111) && chv_tb_core::is_vector(instr);
  endfunction

  // Nothing from before the reset may surface: no acknowledge before an
  // accepted instruction, and no memory or PMP traffic before an accepted access
  function void sample_after_reset();
    bit accepted = vif.issue_valid === 1'b1 && vif.issue_ready === 1'b1;

    // The block leaves reset at the first clock edge that samples i_rst_n
    // high, one cycle after the rise, as it enters reset one cycle after the
    // fall, so the instruction presented with the rise is accepted by the
    // second cycle
    if (first_cycle > 0) begin
      if (vif.issue_valid !== 1'b1) begin
        if (mid_reset) env_error($sformatf("cycle %0d: nothing presented after the reset", cycle));
        first_cycle = 0;
      end else if (accepted) begin
        meter.count_first_accept++;
        first_cycle = 0;
      end else if (first_cycle == 2) begin
        env_error($sformatf("cycle %0d: ready low in the second cycle after the reset", cycle));
        first_cycle = 0;
      end else begin
        first_cycle++;
      end
    end
    if (accepts_since_reset == 0 && vif.report_valid === 1'b1) begin
      env_error($sformatf("cycle %0d: acknowledge of tag %0d with nothing accepted since the reset", cycle,
                          vif.report_tag));
    end
    if (accesses_since_reset == 0) begin
      if (vif.mem_req === 1'b1) env_error($sformatf("cycle %0d: memory request with no access accepted since the reset", cycle));
      if (vif.pmp_valid === 1'b1) env_error($sformatf("cycle %0d: PMP check with no access accepted since the reset", cycle));
      if (vif.vaccess_pending === 1'b1) begin
        env_error($sformatf("cycle %0d: access pending with no access accepted since the reset", cycle));
      end
    end
    if (vif.pmp_valid === 1'b1 && vif.pmp_allow !== 1'b1) last_deny_cycle = cycle;
    if (accepted) begin
      accepts_since_reset++;
      if (is_access(vif.issue_instr)) accesses_since_reset++;
    end
  endfunction

  function int errors();
    return core.errors + scoreboard.errors + mem.errors + errors_env;
  endfunction

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  task run();
    forever begin
      @(posedge vif.clk);
      cycle++;
      #1;

      // Reset in mid-traffic
      if (reset_countdown > 0) begin
        reset_countdown--;
      end else if (reset_countdown == 0) begin
        reset_countdown = -1;
        start_reset(cfg.reset_length);
      end
      if (core.reset_request) begin
        core.reset_request = 0;
        reset_countdown    = (cfg.reset_delay > 0) ? cfg.reset_delay : $urandom_range(40, 5);
      end
      if (reset_hold == 0 && random_reset_due()) begin
        resets_left--;
        start_reset($urandom_range(cfg.reset_length, 1));
        arm_reset();
      end

      if (reset_hold > 0) begin
        reset_hold--;
        vif.rst_n = 0;
        was_reset = 1;
        core.idle_outputs();
        mem.reset();
        if (mid_reset && reset_low > 0 && cfg.reset_noise) drive_noise();
        reset_low++;
      end else begin
        vif.rst_n = 1;
        mem.drive(cycle);
        drive_core(cycle);
        drive_half();
      end

      @(negedge vif.clk);
      cov.sample(cycle);
      if (vif.rst_n) begin
        mem.sample(cycle);
        pmp.sample();
        sample_after_reset();
        if (vif.report_valid === 1'b1 && core.window.size() != 0 && !core.window[0].synthetic) begin
          meter.count_program_acks++;
        end
        core.sample(cycle);
      end
      sample_width();

      if (core.done()) begin
        finish();
        return;
      end
      if (cycle >= cfg.max_cycles) begin
        $error("watchdog: %0d cycles reached at pc %h, %0d instructions in flight, phase %s",
               cycle, core.pc, core.window.size(), core.phase.name());
        if (meter.stall_run > 0) begin
          $display("tb: the last %0d restarts of pc %h (instr %h) did not advance its vstart", meter.stall_run,
                   meter.stall_pc, meter.stall_instr);
        end
        finish();
        return;
      end
      if (errors() >= cfg.max_errors) begin
        $display("tb: stopping after %0d errors", errors());
        finish();
        return;
      end
    end
  endtask

  // The first cycle after a mid-traffic reset always presents, and the width
  // in effect must follow a request that it does not match within the usual
  // switch time
  function void drive_core(int cycle);
    int unsigned bubbles = cfg.bubble_percent;

    if (was_reset) begin
      first_cycle          = 1;
      accepts_since_reset  = 0;
      accesses_since_reset = 0;
      if (mid_reset) cfg.bubble_percent = 0;
      half_settle = cycle;
      if (vif.half_active !== vif.half_req) half_requests.push_back(cycle);
    end
    core.drive(cycle, was_reset);
    cfg.bubble_percent = bubbles;
    was_reset          = 0;
  endfunction

  function void drive_half();
    if (cfg.stop_half >= 0) drive_half_in_stop();
    if (cfg.half_mode == 3) start_half_burst();
    drive_half_pattern();
    if (cfg.half_mode != 2) return;
    if (half_countdown > 0) begin
      half_countdown--;
    end else begin
      toggle_half();
      half_countdown    = $urandom_range(300, 20);
    end
  endfunction

  function void toggle_half();
    vif.half_req = !vif.half_req;
    half_requests.push_back(cycle);
    half_settle = cycle;
  endfunction

  // One width switch in every stop, a fixed number of cycles after the request
  function void drive_half_in_stop();
    if (core.stop_state != chv_tb_core::STOP_WAIT || core.stop_begin == stop_seen) return;
    if (cycle < core.stop_begin + cfg.stop_half) return;
    stop_seen         = core.stop_begin;
    toggle_half();
    meter.count_stop_switches++;
  endfunction

  // With +HALF=3, bursts of 2 to 4 changes 1 to 3 cycles apart, 20 to 300
  // cycles after the previous burst
  function void start_half_burst();
    if (half_next >= 0) return;
    if (half_countdown > 0) begin
      half_countdown--;
      return;
    end
    half_countdown = $urandom_range(300, 20);
    half_gaps.delete();
    repeat ($urandom_range(3, 1)) half_gaps.push_back($urandom_range(3, 1));
    half_next = cycle;
  endfunction

  // The pattern of a TB_HALF hint starts in the cycle that the core model
  // set, after a burst that is still running
  function void drive_half_pattern();
    if (half_next < 0 && core.half_due >= 0 && cycle >= core.half_due) begin
      half_gaps   = cfg.half_gaps;
      half_next   = cycle;
      half_hinted = 1;
    end
    if (half_next < 0 || cycle < half_next) return;
    toggle_half();
    if (half_gaps.size() != 0) begin
      half_next = cycle + half_gaps.pop_front();
      return;
    end
    half_next = -1;
    if (half_hinted) begin
      half_hinted   = 0;
      core.half_due = -1;
      meter.count_half_patterns++;
    end
  endfunction

  // Each change of the width in effect answers the oldest request not yet
  // followed. Once the request and the reset have been steady for the switch
  // time, the width in effect must equal the request, and a request that it
  // never showed, such as a pulse, needs no answer.
  function void sample_width();
    if (vif.half_active !== last_half) begin
      meter.count_half_changes++;
      if (half_requests.size() != 0) meter.on_width_change(cycle - half_requests.pop_front());
      last_half = vif.half_active;
    end
    if (vif.rst_n !== 1'b1 || half_settle < 0 || cycle - half_settle < chv_tb_meter::WIDTH_LATENCY_MAX) return;
    if (vif.half_active !== vif.half_req) begin
      if (meter.width_unsettled == 0) begin
        $display("tb: cycle %0d width in effect %b, request %b since cycle %0d", cycle, vif.half_active,
                 vif.half_req, half_settle);
      end
      meter.width_unsettled++;
    end
    half_requests.delete();
  endfunction

  // ===========================================================================
  // End of test
  // ===========================================================================

  // Final memory, one word per line, for comparing runs of one program
  function void write_image(string path);
    int file = $fopen(path, "w");
    if (file == 0) begin
      $error("tb: cannot write '%s' (+IMAGE_OUT=)", path);
      return;
    end
    for (int unsigned addr = 0; addr < 32'h1_0000; addr += 4) begin
      $fdisplay(file, "%h", dut_image.read32(addr));
    end
    $fclose(file);
  endfunction

  function void finish();
    int failures = 0;

    if (core.done() && errors() == 0) begin
      scoreboard.compare_memory();
      if (mem.bus_errors.size() != 0) begin
        $error("memory: %0d error responses without a bus-error strobe", mem.bus_errors.size());
        failures++;
      end
    end
    if (cfg.check_chain) failures += meter.check_chain();
    if (cfg.check_stream > 0) failures += meter.check_stream(cfg.check_stream);
    if (cfg.check_work > 0) failures += meter.check_work(cfg.check_work);
    if (cfg.check_fma > 0) failures += meter.check_fma(cfg.check_fma);
    failures += meter.check_stops(cfg.one_cycle_grant());
    if (cfg.stop_every > 0) meter.report_progress();
    if (cfg.stop_count > 0) failures += meter.check_stop_count(cfg.stop_count, cfg.stop_half >= 0);
    failures += meter.check_width();
    if (cfg.half_count > 0) failures += meter.check_half_patterns(cfg.half_count);
    if (cfg.check_elements > 0) failures += meter.check_elements(cfg.check_elements);
    if (cfg.image_path != "") write_image(cfg.image_path);
    meter.report_resets();
    meter.report(cycle);
    $display("tb: %0d instructions compared, %0d from the program, %0d cycles", scoreboard.checked,
             meter.count_program_acks, cycle);

    if (core.done() && errors() == 0 && failures == 0 && cycle < cfg.max_cycles) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
  endfunction

endclass
