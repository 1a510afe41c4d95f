// =============================================================================
// chv_tb_meter.svh : port-level measurements and cover counters
// =============================================================================

class chv_tb_meter;

  localparam bit [31:0] DATA_LO = 32'h0000_8000;
  localparam bit [31:0] DATA_HI = 32'h0000_dfff;

  // Data-area traffic
  int          last_load_response   = -1;
  int          first_load_grant     = -1;
  int          first_store_request  = -1;
  int          last_read_grant      = -1;
  int unsigned read_grants          = 0;
  int unsigned run_length           = 0;
  int unsigned longest_run          = 0;

  // Marked instruction
  int          marked_accept        = -1;
  int          marked_ack           = -1;

  // Register-file grants on the chained group (v8 to v15)
  localparam int unsigned CHAIN_EG_LO = 32;
  localparam int unsigned CHAIN_EG_HI = 63;

  int          consumer_first_read  = -1;
  int          producer_last_write  = -1;

  // Cover counters
  int unsigned count_accepts        = 0;
  int unsigned count_acks           = 0;
  int unsigned count_program_acks   = 0;
  int unsigned count_traps[16];
  int unsigned count_kills          = 0;
  int unsigned count_kills_store    = 0;
  int unsigned count_zero_resolve   = 0;
  int unsigned count_resolve_ack    = 0;
  int unsigned count_zero_grant     = 0;
  int unsigned count_grants         = 0;
  int unsigned count_two_out        = 0;
  int unsigned count_errors         = 0;
  int unsigned count_pmp_checks     = 0;
  int unsigned count_pmp_denied     = 0;
  int unsigned count_resets         = 0;
  int unsigned count_first_issue    = 0;
  int unsigned count_load_held      = 0;
  int unsigned count_store_held     = 0;
  int unsigned count_half_changes   = 0;

  // Width switch, from the request edge to the width in effect
  localparam int WIDTH_LATENCY_MAX  = 4;

  int unsigned width_switches       = 0;
  int          width_worst          = 0;
  int unsigned width_unsettled      = 0;
  int unsigned count_half_patterns  = 0;
  int unsigned count_removed        = 0;
  int unsigned count_strobes        = 0;
  int unsigned count_strobe_write   = 0;
  int unsigned count_kills_request  = 0;
  int unsigned outstanding          = 0;

  // Interrupt stops
  localparam int STOP_LATENCY_MAX   = 24;

  int unsigned count_stops          = 0;
  int unsigned count_stop_idle      = 0;
  int unsigned count_stop_discard   = 0;
  int unsigned count_stop_partial   = 0;
  int unsigned count_stop_vstart    = 0;
  int unsigned count_stop_checks    = 0;
  int unsigned count_stop_finished  = 0;
  int unsigned count_stop_switches  = 0;
  int unsigned count_stop_over      = 0;
  int          worst_stop_latency   = -1;

  // Restarts from the vstart that the instruction was issued with
  int unsigned count_stop_stalled   = 0;
  int unsigned stall_run            = 0;
  int unsigned worst_stall_run      = 0;
  bit [31:0]   stall_pc             = 0;
  bit [31:0]   stall_instr          = 0;
  bit [31:0]   worst_stall_pc       = 0;

  // Restarts of a masked access that advanced over masked-off elements alone,
  // by load or store times unit-stride, strided and indexed
  localparam int PROGRESS_KINDS     = 6;
  int unsigned count_masked_progress[PROGRESS_KINDS];

  // Measured kernel span
  int          span_begin           = -1;
  int          span_end             = -1;
  longint      span_fmas            = 0;

  // Element requests in the span, one word each
  int unsigned span_grants          = 0;
  int          span_first_grant     = -1;
  int          span_last_grant      = -1;

  // Resets, by the traffic they hit
  int unsigned count_reset_traffic  = 0;
  int unsigned count_reset_idle     = 0;
  int unsigned count_reset_store    = 0;
  int unsigned count_reset_load     = 0;
  int unsigned count_reset_stop     = 0;
  int unsigned count_reset_width    = 0;
  int unsigned count_reset_trim     = 0;
  int unsigned count_reset_checks   = 0;
  int unsigned count_first_accept   = 0;

  static function bit in_data(bit [31:0] addr);
    return addr >= DATA_LO && addr <= DATA_HI;
  endfunction

  function void on_request(int cycle, bit [31:0] addr, bit write);
    if (write && in_data(addr) && first_store_request < 0) first_store_request = cycle;
  endfunction

  function void on_grant(int cycle, bit [31:0] addr, bit write, int unsigned delay,
                         int unsigned outstanding);
    count_grants++;
    if (delay == 0) count_zero_grant++;
    if (outstanding == 2) count_two_out++;
    if (in_span(cycle) && in_data(addr)) begin
      span_grants++;
      if (span_first_grant < 0) span_first_grant = cycle;
      span_last_grant = cycle;
    end
    if (write || !in_data(addr)) return;

    if (first_load_grant < 0) first_load_grant = cycle;
    read_grants++;
    if (last_read_grant == cycle - 1) begin
      run_length++;
    end else begin
      run_length = 1;
    end
    if (run_length > longest_run) longest_run = run_length;
    last_read_grant = cycle;
  endfunction

  function void on_response(int cycle, bit [31:0] addr, bit write, bit error);
    if (error) count_errors++;
    if (!write && in_data(addr)) last_load_response = cycle;
  endfunction

  // Only reads from the marked instruction on count as the consumer's
  function void on_alu_read(int cycle, int unsigned eg);
    if (eg < CHAIN_EG_LO || eg > CHAIN_EG_HI) return;
    if (marked_accept < 0 || cycle <= marked_accept) return;
    if (consumer_first_read < 0) consumer_first_read = cycle;
  endfunction

  function void on_lsu_write(int cycle, int unsigned eg);
    if (eg >= CHAIN_EG_LO && eg <= CHAIN_EG_HI) producer_last_write = cycle;
  endfunction

  function void on_stop(int latency, bit restart, bit partial, int unsigned vstart);
    count_stops++;
    if (!restart) count_stop_idle++;
    else if (partial) count_stop_partial++;
    else count_stop_discard++;
    if (restart && vstart != 0) count_stop_vstart++;
    if (latency > worst_stop_latency) worst_stop_latency = latency;
    if (latency > STOP_LATENCY_MAX) count_stop_over++;
  endfunction

  // Runs of restarts of one instruction that did not advance its vstart
  function void on_restart(bit [31:0] pc, bit [31:0] instr, bit advanced);
    if (advanced) begin
      stall_run = 0;
      return;
    end
    count_stop_stalled++;
    stall_run = (stall_run > 0 && pc == stall_pc) ? stall_run + 1 : 1;
    stall_pc    = pc;
    stall_instr = instr;
    if (stall_run > worst_stall_run) begin
      worst_stall_run = stall_run;
      worst_stall_pc  = pc;
    end
  endfunction

  function void report_progress();
    $display("FIGURE progress: %0d stops, %0d partial, %0d restarts without progress, longest run %0d at pc %h",
             count_stops, count_stop_partial, count_stop_stalled, worst_stall_run, worst_stall_pc);
  endfunction

  // A reset that finds nothing in flight is idle, any other is in traffic
  function void on_reset(bit idle, bit store, bit load, bit stop, bit width, bit trim);
    count_resets++;
    if (idle) begin
      count_reset_idle++;
      return;
    end
    count_reset_traffic++;
    if (store) count_reset_store++;
    if (load) count_reset_load++;
    if (stop) count_reset_stop++;
    if (width) count_reset_width++;
    if (trim) count_reset_trim++;
  endfunction

  function bit in_span(int cycle);
    return span_begin >= 0 && span_end < 0 && cycle >= span_begin;
  endfunction

  // ===========================================================================
  // Figures and checks
  // ===========================================================================

  function int check_chain();
    int lead;

    // Port-level timing, for information
    if (marked_ack >= 0 && last_load_response >= 0) begin
      $display("FIGURE chain port: consumer acknowledged at cycle %0d, producer last load response at %0d",
               marked_ack, last_load_response);
    end
    if (first_store_request >= 0 && last_load_response >= 0) begin
      $display("FIGURE chain port: first store request %0d cycles after the last load response",
               first_store_request - last_load_response);
    end

    if (consumer_first_read < 0 || producer_last_write < 0) begin
      $error("chain: no consumer read or no producer write of v8 to v15 seen");
      return 1;
    end
    lead = producer_last_write - consumer_first_read;
    $display("FIGURE chain: first consumer read at cycle %0d, last producer write at %0d, lead %0d cycles",
             consumer_first_read, producer_last_write, lead);
    if (lead <= 0) begin
      $error("chain: first consumer read came %0d cycles after the last producer write", -lead);
      return 1;
    end
    return 0;
  endfunction

  function void on_width_change(int latency);
    width_switches++;
    if (latency > width_worst) width_worst = latency;
  endfunction

  function int check_width();
    if (width_switches == 0 && width_unsettled == 0) return 0;
    $display("FIGURE width: %0d switches, worst %0d cycles from the request to the width in effect",
             width_switches, width_worst);
    if (width_worst > WIDTH_LATENCY_MAX) begin
      $error("width: a switch took %0d cycles, above %0d", width_worst, WIDTH_LATENCY_MAX);
      return 1;
    end
    if (width_unsettled > 0) begin
      $error("width: %0d cycles in which the width in effect differed from a request held for %0d cycles",
             width_unsettled, WIDTH_LATENCY_MAX);
      return 1;
    end
    return 0;
  endfunction

  // Every width pattern of the program's hints ran in full
  function int check_half_patterns(int unsigned expected);
    $display("FIGURE width: %0d of %0d hinted patterns run", count_half_patterns, expected);
    if (count_half_patterns == expected) return 0;
    $error("width: %0d hinted patterns run, expected %0d", count_half_patterns, expected);
    return 1;
  endfunction

  function int check_stream(int unsigned minimum_run);
    real rate;
    int  span;
    span = last_read_grant - first_load_grant + 1;
    rate = (span > 0) ? real'(read_grants) / real'(span) : 0.0;
    $display("FIGURE stream: %0d read grants in %0d cycles (%0.3f words per cycle), longest back-to-back run %0d",
             read_grants, span, rate, longest_run);
    if (longest_run < minimum_run) begin
      $error("stream: longest run of one word per cycle is %0d, below %0d", longest_run, minimum_run);
      return 1;
    end
    return 0;
  endfunction

  function int check_stops(bit one_cycle_grant);
    if (count_stops == 0) return 0;
    $display("FIGURE stop: %0d stops, worst latency %0d cycles%s", count_stops, worst_stop_latency,
             one_cycle_grant ? " with one-cycle grants" : "");
    if (one_cycle_grant && worst_stop_latency > STOP_LATENCY_MAX) begin
      $error("stop: latency %0d cycles with one-cycle grants, above %0d", worst_stop_latency,
             STOP_LATENCY_MAX);
      return 1;
    end
    return 0;
  endfunction

  // Every stop of the program is taken and checked, and with switches on,
  // every stop saw one
  function int check_stop_count(int unsigned expected, bit switches);
    bit counts_match;
    $display("FIGURE stop: %0d of %0d stops above %0d cycles, %0d state checks, %0d width switches",
             count_stop_over, count_stops, STOP_LATENCY_MAX, count_stop_checks, count_stop_switches);
    counts_match = count_stops == expected && count_stop_checks == expected &&
                   count_stop_switches == (switches ? expected : 0);
    if (counts_match) return 0;
    $error("stop: %0d stops, %0d state checks and %0d width switches, expected %0d stops%s", count_stops,
           count_stop_checks, count_stop_switches, expected, switches ? " with a switch each" : "");
    return 1;
  endfunction

  // Acknowledge of the marked load to the first store request after it
  function int check_work(int unsigned limit);
    int gap;
    if (marked_ack < 0 || first_store_request < 0) begin
      $error("work: no marked acknowledge or no store request seen");
      return 1;
    end
    gap = first_store_request - marked_ack;
    $display("FIGURE work: first store request %0d cycles after the acknowledge of the marked load", gap);
    if (gap > int'(limit)) begin
      $error("work: %0d cycles from the acknowledge to the first store request, above %0d", gap, limit);
      return 1;
    end
    return 0;
  endfunction

  // Limit in hundredths of an FMA per cycle
  function int check_fma(int unsigned limit);
    int  span;
    real rate;
    if (span_begin < 0 || span_end < 0 || span_fmas == 0) begin
      $error("fma: no measured span or no FMA in it");
      return 1;
    end
    span = span_end - span_begin;
    rate = real'(span_fmas) / real'(span);
    $display("FIGURE fma: %0d FMAs in %0d cycles, %0.3f per cycle", span_fmas, span, rate);
    if (rate * 100.0 < real'(limit)) begin
      $error("fma: %0.3f FMAs per cycle, below %0.2f", rate, real'(limit) / 100.0);
      return 1;
    end
    return 0;
  endfunction

  // Element requests per cycle between the span hints, limit in hundredths
  function int check_elements(int unsigned limit);
    int  span;
    real rate;
    if (span_begin < 0 || span_end < 0 || span_grants == 0) begin
      $error("elements: no measured span or no data request in it");
      return 1;
    end
    span = span_last_grant - span_first_grant + 1;
    rate = real'(span_grants) / real'(span);
    $display("FIGURE elements: %0d element requests in %0d cycles, %0.3f per cycle", span_grants, span,
             rate);
    if (rate * 100.0 < real'(limit)) begin
      $error("elements: %0.3f element requests per cycle, below %0.2f", rate, real'(limit) / 100.0);
      return 1;
    end
    return 0;
  endfunction

  function void report_resets();
    if (count_resets == 0) return;
    $display("FIGURE reset: %0d resets, %0d in traffic, %0d idle, %0d first-cycle accepts, %0d state checks",
             count_resets, count_reset_traffic, count_reset_idle, count_first_accept,
             count_reset_checks);
    $display("cover: reset-store-outstanding %0d reset-load-outstanding %0d reset-stop %0d reset-width-switch %0d reset-fof-trim %0d",
             count_reset_store, count_reset_load, count_reset_stop, count_reset_width, count_reset_trim);
  endfunction

  function void report(int cycles);
    $display("cover: cycles %0d accepts %0d acks %0d kills %0d kills-with-store %0d", cycles,
             count_accepts, count_acks, count_kills, count_kills_store);
    $display("cover: zero-delay resolves %0d resolve-and-ack %0d first-cycle issues %0d resets %0d",
             count_zero_resolve, count_resolve_ack, count_first_issue, count_resets);
    $display("cover: grants %0d zero-delay %0d two-outstanding %0d error responses %0d",
             count_grants, count_zero_grant, count_two_out, count_errors);
    $display("cover: PMP checks %0d denied %0d scalar loads held %0d scalar stores held %0d width changes %0d",
             count_pmp_checks, count_pmp_denied, count_load_held, count_store_held, count_half_changes);
    $display("cover: traps illegal %0d load-misaligned %0d load-fault %0d store-misaligned %0d store-fault %0d",
             count_traps[2], count_traps[4], count_traps[5], count_traps[6], count_traps[7]);
    $display("cover: stops %0d idle %0d finished %0d discarded %0d partial %0d restart-vstart-nonzero %0d state checks %0d",
             count_stops, count_stop_idle, count_stop_finished, count_stop_discard, count_stop_partial,
             count_stop_vstart, count_stop_checks);
    $display("cover: resolves-of-removed %0d flag strobes %0d strobe-on-write %0d kills-with-request %0d",
             count_removed, count_strobes, count_strobe_write, count_kills_request);
    $display("cover: masked-progress load-unit %0d load-strided %0d load-indexed %0d store-unit %0d store-strided %0d store-indexed %0d",
             count_masked_progress[0], count_masked_progress[1], count_masked_progress[2],
             count_masked_progress[3], count_masked_progress[4], count_masked_progress[5]);
  endfunction

endclass
