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

  virtual chv_tb_if vif;
  chv_tb_cfg        cfg;
  chv_tb_meter      meter;
  chv_mem_image     image;

  response_t   responses[$];
  bit [31:0]   bus_errors[$];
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
        bus_errors.push_back({vif.mem_addr[31:2], 2'b00});
      end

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

    // Imprecise bus errors, in request order
    if (vif.bus_err === 1'b1) begin
      if (bus_errors.size() == 0) begin
        $error("memory: bus error for %h without an error response", vif.bus_err_addr);
        errors++;
      end else begin
        word = bus_errors.pop_front();
        if (vif.bus_err_addr != word) begin
          $error("memory: bus error address %h, expected %h", vif.bus_err_addr, word);
          errors++;
        end
      end
    end
  endfunction

endclass
