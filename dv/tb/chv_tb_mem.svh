// =============================================================================
// chv_tb_mem.svh : memory responder on the vector memory port
// =============================================================================

class chv_tb_mem;

  typedef struct {
    int          due;
    bit [31:0]   addr;
    bit          write;
    bit [31:0]   rdata;
    bit          error;
  } response_t;

  typedef struct {
    int          serial;
    bit [31:0]   addr;
    bit          write;
  } grant_t;

  localparam int GRANT_HISTORY = 32;

  // A committed load may still strobe an error this long after a removal, while
  // the rerun of a removed load comes only after the state check
  localparam int EXCUSE_CYCLES = 24;

  virtual chv_tb_if vif;
  chv_tb_cfg        cfg;
  chv_tb_meter      meter;
  chv_mem_image     image;

  response_t   responses[$];
  bit [31:0]   bus_errors[$];
  int          bus_error_serials[$];
  int          bus_error_deadlines[$];
  grant_t      grants[$];
  int          grant_serial;
  bit          excuse_pending;
  bit [31:0]   excuse_addr;
  bit          request_seen;
  int unsigned grant_delay;
  int unsigned waited;
  int          last_due;
  int unsigned outstanding;
  bit          answering;
  int          errors;

  function new(virtual chv_tb_if vif, chv_tb_cfg cfg, chv_tb_meter meter, chv_mem_image image);
    this.vif   = vif;
    this.cfg   = cfg;
    this.meter = meter;
    this.image = image;
    reset();
  endfunction

  function void reset();
    responses.delete();
    bus_errors.delete();
    bus_error_serials.delete();
    bus_error_deadlines.delete();
    grants.delete();
    excuse_pending = 0;
    request_seen   = 0;
    waited         = 0;
    last_due       = 0;
    outstanding    = 0;
    answering      = 0;
    vif.mem_gnt    = 0;
    vif.mem_rvalid = 0;
    vif.mem_rdata  = 0;
    vif.mem_err    = 0;
  endfunction

  function bit in_error_region(bit [31:0] addr);
    if (cfg.fault_error_en && addr >= cfg.fault_error_lo && addr <= cfg.fault_error_hi) return 1;
    return cfg.error_enable && addr >= cfg.error_lo && addr <= cfg.error_hi;
  endfunction

  // ===========================================================================
  // Drive, after the clock edge
  // ===========================================================================

  function void drive(int cycle);
    response_t head;

    // Response
    answering      = 0;
    vif.mem_rvalid = 0;
    vif.mem_err    = 0;
    vif.mem_rdata  = $urandom;
    if (responses.size() > 0 && responses[0].due <= cycle) begin
      head           = responses.pop_front();
      answering      = 1;
      vif.mem_rvalid = 1;
      vif.mem_err    = head.error;
      vif.mem_rdata  = head.write ? $urandom : head.rdata;
      meter.on_response(cycle, head.addr, head.write, head.error);
    end

    // Grant
    vif.mem_gnt = 0;
    if (vif.mem_req === 1'b1) begin
      if (!request_seen) begin
        request_seen = 1;
        waited       = 0;
        grant_delay  = ($urandom_range(99) < cfg.grant_zero) ? 0 : $urandom_range(cfg.grant_max);
        meter.on_request(cycle, vif.mem_addr, vif.mem_we);
      end
      vif.mem_gnt = (waited >= grant_delay);
    end
  endfunction

  // ===========================================================================
  // Sample, before the next clock edge
  // ===========================================================================

  function void sample(int cycle);
    response_t entry;
    bit [31:0] word;

    if (answering) outstanding--;

    if (vif.mem_req === 1'b1 && vif.mem_gnt) begin
      entry.addr  = vif.mem_addr;
      entry.write = vif.mem_we;
      entry.error = in_error_region(vif.mem_addr);
      if (vif.mem_addr[1:0] != 2'b00) begin
        $error("memory: request address %h is not word aligned", vif.mem_addr);
        errors++;
      end
      if (vif.mem_addr > 32'h0000_ffff) begin
        $error("memory: request address %h is outside the 64 KiB memory", vif.mem_addr);
        errors++;
      end
      if (!entry.error) begin
        if (vif.mem_we) begin
          for (int b = 0; b < 4; b++) begin
            if (vif.mem_be[b]) image.write8(vif.mem_addr + b, vif.mem_wdata[8*b+:8]);
          end
        end else begin
          entry.rdata = image.read32(vif.mem_addr);
        end
      end else begin
        entry.rdata = $urandom;
        if (!(excuse_pending && !vif.mem_we && vif.mem_addr == excuse_addr)) begin
          bus_errors.push_back({vif.mem_addr[31:2], 2'b00});
          bus_error_serials.push_back(grant_serial);
          bus_error_deadlines.push_back(-1);
        end
      end
      excuse_pending = 0;
      grants.push_back('{serial: grant_serial, addr: {vif.mem_addr[31:2], 2'b00}, write: vif.mem_we});
      if (grants.size() > GRANT_HISTORY) void'(grants.pop_front());
      grant_serial++;

      // In-order responses, at least one cycle after the grant
      entry.due = cycle + $urandom_range(cfg.latency_max, cfg.latency_min);
      if (entry.due <= last_due) entry.due = last_due + 1;
      last_due = entry.due;
      responses.push_back(entry);

      outstanding++;
      meter.on_grant(cycle, vif.mem_addr, vif.mem_we, grant_delay, outstanding);
      if (outstanding > 2) begin
        $error("memory: %0d requests outstanding", outstanding);
        errors++;
      end
      request_seen = 0;
    end else if (vif.mem_req === 1'b1) begin
      waited++;
    end else begin
      request_seen = 0;
    end
    meter.outstanding = outstanding;

    // Imprecise bus errors, in request order. An excused error that the strobe
    // does not name got no strobe of its own.
    for (int i = bus_errors.size() - 1; i >= 0; i--) begin
      if (bus_error_deadlines[i] >= 0 && cycle > bus_error_deadlines[i]) drop_bus_error(i);
    end
    if (vif.bus_err === 1'b1) begin
      while (bus_errors.size() > 0 && bus_error_deadlines[0] >= 0 && bus_errors[0] != vif.bus_err_addr) begin
        drop_bus_error(0);
      end
      if (bus_errors.size() == 0) begin
        $error("memory: bus error for %h without an error response", vif.bus_err_addr);
        errors++;
      end else begin
        word = bus_errors[0];
        drop_bus_error(0);
        if (vif.bus_err_addr != word) begin
          $error("memory: bus error address %h, expected %h", vif.bus_err_addr, word);
          errors++;
        end
      end
    end
  endfunction

  function void drop_bus_error(int index);
    bus_errors.delete(index);
    bus_error_serials.delete(index);
    bus_error_deadlines.delete(index);
  endfunction

  // ===========================================================================
  // Loads removed by a trap or stop
  // ===========================================================================

  // A resolved load may read before it may write, and a trap or stop that
  // removes it drops its responses without a strobe. The port serves accesses
  // in program order, so its requests are the newest reads. Those whose words
  // lie in the footprint that the core model gives for the removed loads are
  // excused from their strobe, and so is a read presented at the removal and
  // granted later. An excused error that a surviving access still strobes
  // within a few cycles is matched as usual.
  function void removal(int cycle, const ref bit words[bit [31:0]]);
    int first = grant_serial;

    for (int i = grants.size() - 1; i >= 0; i--) begin
      if (grants[i].write || !words.exists(grants[i].addr)) break;
      first = grants[i].serial;
    end
    foreach (bus_errors[i]) begin
      if (bus_error_serials[i] >= first) bus_error_deadlines[i] = cycle + EXCUSE_CYCLES;
    end
    excuse_pending = vif.mem_req === 1'b1 && vif.mem_gnt !== 1'b1 && vif.mem_we === 1'b0 &&
                     words.exists({vif.mem_addr[31:2], 2'b00});
    excuse_addr    = vif.mem_addr;
  endfunction

endclass
