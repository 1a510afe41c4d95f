// =============================================================================
// chv_vrf_tb.sv : register-file arbitration and data test
// =============================================================================

module chv_vrf_tb;
  import chv_pkg::*;

  localparam int unsigned CYCLES = 20000;

  logic                                          clk;
  logic                                          rst_n;
  logic [WIN_IDX_W-1:0]                          head;
  vrf_rd_req_t [NUM_UNITS-1:0]                   rd_req;
  logic [NUM_UNITS-1:0]                          rd_gnt;
  logic [NUM_UNITS-1:0][RD_SLOTS-1:0][EG_W-1:0]  rd_data;
  vrf_wr_req_t [NUM_UNITS-1:0]                   wr_req;
  logic [NUM_UNITS-1:0]                          wr_gnt;
  logic [VLEN-1:0]                               v0;
  logic                                          vxsat_set;
  logic [4:0]                                    fflags_set;

  chv_vrf u_dut (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_head       (head),
    .i_rd_req     (rd_req),
    .o_rd_gnt     (rd_gnt),
    .o_rd_data    (rd_data),
    .i_wr_req     (wr_req),
    .o_wr_gnt     (wr_gnt),
    .o_v0         (v0),
    .o_vxsat_set  (vxsat_set),
    .o_fflags_set (fflags_set)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Expected state
  // ===========================================================================

  logic [EG_W-1:0] shadow [NUM_EGS];
  logic [NUM_UNITS-1:0][RD_SLOTS-1:0][EG_W-1:0] expect_data;
  logic [NUM_UNITS-1:0][RD_SLOTS-1:0]           expect_valid;
  int errors;
  int reads_granted;
  int writes_granted;

  function automatic int age_of(logic [WIN_IDX_W-1:0] entry);
    return int'(WIN_IDX_W'(entry - head));
  endfunction

  // Oldest first, whole bundles, two reads per bank
  function automatic logic [NUM_UNITS-1:0] model_rd_grant();
    int used [NUM_BANKS];
    int need [NUM_BANKS];
    logic [NUM_UNITS-1:0] grant;
    bit fits;
    grant = '0;
    foreach (used[bank]) used[bank] = 0;
    for (int age = 0; age < WIN_DEPTH; age++) begin
      for (int unit = 0; unit < NUM_UNITS; unit++) begin
        if (rd_req[unit].valid && age_of(rd_req[unit].entry) == age) begin
          foreach (need[bank]) need[bank] = 0;
          for (int slot = 0; slot < RD_SLOTS; slot++) begin
            if (rd_req[unit].slot_valid[slot]) need[rd_req[unit].addr[slot] % NUM_BANKS]++;
          end
          fits = 1'b1;
          foreach (need[bank]) if (used[bank] + need[bank] > 2) fits = 1'b0;
          if (fits) begin
            grant[unit] = 1'b1;
            foreach (need[bank]) used[bank] += need[bank];
          end
        end
      end
    end
    return grant;
  endfunction

  function automatic logic [NUM_UNITS-1:0] model_wr_grant();
    bit taken [NUM_BANKS];
    logic [NUM_UNITS-1:0] grant;
    grant = '0;
    foreach (taken[bank]) taken[bank] = 1'b0;
    for (int age = 0; age < WIN_DEPTH; age++) begin
      for (int unit = 0; unit < NUM_UNITS; unit++) begin
        if (wr_req[unit].valid && age_of(wr_req[unit].entry) == age
            && !taken[wr_req[unit].addr % NUM_BANKS]) begin
          taken[wr_req[unit].addr % NUM_BANKS] = 1'b1;
          grant[unit] = 1'b1;
        end
      end
    end
    return grant;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic drive_random();
    logic [WIN_IDX_W-1:0] entries [NUM_UNITS];
    int                   order [NUM_UNITS];
    int                   idle_unit;

    head = WIN_IDX_W'($urandom);

    // Distinct entries per unit, as the sequencer guarantees. One unit of
    // five has no entry, because the window holds four.
    foreach (order[unit]) order[unit] = unit;
    order.shuffle();
    idle_unit = order[NUM_UNITS-1];
    for (int unit = 0; unit < NUM_UNITS; unit++) entries[order[unit]] = WIN_IDX_W'(unit);
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      rd_req[unit]       = '0;
      wr_req[unit]       = '0;
      rd_req[unit].valid = (unit != idle_unit) && (($urandom % 3) != 0);
      rd_req[unit].entry = entries[unit];
      for (int slot = 0; slot < RD_SLOTS; slot++) begin
        rd_req[unit].slot_valid[slot] = ($urandom % 2) != 0;
        rd_req[unit].addr[slot]       = EG_ADDR_W'($urandom);
      end
      // At most two reads of one bundle in one bank
      if (rd_req[unit].addr[2][1:0] == rd_req[unit].addr[0][1:0]
          && rd_req[unit].addr[2][1:0] == rd_req[unit].addr[1][1:0]) begin
        rd_req[unit].addr[2][1:0] = rd_req[unit].addr[2][1:0] + 2'd1;
      end
      wr_req[unit].valid  = (unit != idle_unit) && (($urandom % 2) != 0);
      wr_req[unit].entry  = entries[unit];
      wr_req[unit].addr   = EG_ADDR_W'($urandom);
      wr_req[unit].data   = $urandom;
      wr_req[unit].bit_en = ($urandom % 2) ? '1 : $urandom;
      wr_req[unit].vxsat  = ($urandom % 8) == 0;
      wr_req[unit].fflags = 5'($urandom);
    end
  endtask

  initial begin
    errors         = 0;
    reads_granted  = 0;
    writes_granted = 0;
    rst_n          = 1'b0;
    rd_req         = '0;
    wr_req         = '0;
    head           = '0;
    expect_valid   = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Known contents first
    for (int addr = 0; addr < NUM_EGS; addr++) begin
      @(negedge clk);
      rd_req           = '0;
      wr_req           = '0;
      wr_req[0].valid  = 1'b1;
      wr_req[0].addr   = EG_ADDR_W'(addr);
      wr_req[0].data   = $urandom;
      wr_req[0].bit_en = '1;
      shadow[addr]     = wr_req[0].data;
    end

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      drive_random();
      #1;
      if (rd_gnt !== model_rd_grant()) begin
        $error("read grant %b, expected %b", rd_gnt, model_rd_grant());
        errors++;
      end
      if (wr_gnt !== model_wr_grant()) begin
        $error("write grant %b, expected %b", wr_gnt, model_wr_grant());
        errors++;
      end
      @(posedge clk);
      #1;
      for (int unit = 0; unit < NUM_UNITS; unit++) begin
        for (int slot = 0; slot < RD_SLOTS; slot++) begin
          if (expect_valid[unit][slot] && rd_data[unit][slot] !== expect_data[unit][slot]) begin
            $error("unit %0d slot %0d read %h, expected %h", unit, slot,
                   rd_data[unit][slot], expect_data[unit][slot]);
            errors++;
          end
        end
      end
    end

    @(negedge clk);
    rd_req = '0;
    wr_req = '0;
    @(posedge clk);
    #1;
    if (v0 !== {shadow[3], shadow[2], shadow[1], shadow[0]}) begin
      $error("v0 shadow %h, expected %h", v0, {shadow[3], shadow[2], shadow[1], shadow[0]});
      errors++;
    end
    $display("reads granted %0d, writes granted %0d", reads_granted, writes_granted);
    if (errors == 0 && reads_granted > CYCLES && writes_granted > CYCLES) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Reads see the contents before this cycle's writes
  always @(posedge clk) begin
    if (rst_n) begin
      expect_valid <= '0;
      for (int unit = 0; unit < NUM_UNITS; unit++) begin
        if (rd_gnt[unit]) begin
          reads_granted++;
          for (int slot = 0; slot < RD_SLOTS; slot++) begin
            if (rd_req[unit].slot_valid[slot]) begin
              expect_valid[unit][slot] <= 1'b1;
              expect_data[unit][slot]  <= shadow[rd_req[unit].addr[slot]];
            end
          end
        end
      end
      for (int unit = 0; unit < NUM_UNITS; unit++) begin
        if (wr_gnt[unit]) begin
          writes_granted++;
          shadow[wr_req[unit].addr] = (shadow[wr_req[unit].addr] & ~wr_req[unit].bit_en)
                                    | (wr_req[unit].data & wr_req[unit].bit_en);
        end
      end
    end
  end

endmodule
