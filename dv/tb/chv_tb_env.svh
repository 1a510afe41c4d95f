// =============================================================================
// chv_tb_env.svh : testbench assembly, cycle loop and end of test
// =============================================================================

class chv_tb_env;

  localparam bit [31:0] INIT_LO = 32'h0000_e000;
  localparam bit [31:0] INIT_HI = 32'h0000_e1ff;
  localparam int        RESET_CYCLES = 5;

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
  int half_toggle_cycle;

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
    half_toggle_cycle = -1;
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

  function void start_reset();
    meter.count_resets++;
    reset_hold = cfg.reset_length;
    core.restart();
    mem.reset();
    restore_memory();
    model.reset();
    $display("tb: reset asserted at cycle %0d for %0d cycles", cycle, reset_hold);
  endfunction

  function int errors();
    return core.errors + scoreboard.errors + mem.errors;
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
        start_reset();
      end
      if (core.reset_request) begin
        core.reset_request = 0;
        reset_countdown    = (cfg.reset_delay > 0) ? cfg.reset_delay : $urandom_range(40, 5);
      end

      if (reset_hold > 0) begin
        reset_hold--;
        vif.rst_n = 0;
        was_reset = 1;
        core.idle_outputs();
        mem.reset();
      end else begin
        vif.rst_n = 1;
        mem.drive(cycle);
        core.drive(cycle, was_reset);
        was_reset = 0;
        drive_half();
      end

      @(negedge vif.clk);
      cov.sample(cycle);
      if (vif.rst_n) begin
        mem.sample(cycle);
        pmp.sample();
        core.sample(cycle);
      end
      if (vif.half_active !== last_half) begin
        meter.count_half_changes++;
        if (half_toggle_cycle >= 0) meter.on_width_change(cycle - half_toggle_cycle);
        half_toggle_cycle = -1;
        last_half = vif.half_active;
      end

      if (core.done()) begin
        finish();
        return;
      end
      if (cycle >= cfg.max_cycles) begin
        $error("watchdog: %0d cycles reached at pc %h, %0d instructions in flight, phase %s",
               cycle, core.pc, core.window.size(), core.phase.name());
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

  function void drive_half();
    if (cfg.half_mode != 2) return;
    if (half_countdown > 0) begin
      half_countdown--;
    end else begin
      vif.half_req      = !vif.half_req;
      half_countdown    = $urandom_range(300, 20);
      half_toggle_cycle = cycle;
    end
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
    failures += meter.check_width();
    if (cfg.image_path != "") write_image(cfg.image_path);
    meter.report(cycle);
    $display("tb: %0d instructions compared, %0d cycles", scoreboard.checked, cycle);

    if (core.done() && errors() == 0 && failures == 0 && cycle < cfg.max_cycles) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
  endfunction

endclass
