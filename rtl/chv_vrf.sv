// =============================================================================
// chv_vrf.sv : banked vector register file with age arbitration
// =============================================================================

module chv_vrf
  import chv_pkg::*;
(
  input logic                 i_clk,
  input logic                 i_rst_n,
  input logic [WIN_IDX_W-1:0] i_head,

  // Read bundles, one per unit
  input  vrf_rd_req_t [NUM_UNITS-1:0]                         i_rd_req,
  output logic        [NUM_UNITS-1:0]                         o_rd_gnt,
  output logic        [NUM_UNITS-1:0][RD_SLOTS-1:0][EG_W-1:0] o_rd_data,

  // Writes, one per unit
  input  vrf_wr_req_t [NUM_UNITS-1:0] i_wr_req,
  output logic        [NUM_UNITS-1:0] o_wr_gnt,

  // Mask shadow and flag accrual
  output logic [VLEN-1:0] o_v0,
  output logic            o_vxsat_set,
  output logic [     4:0] o_fflags_set
);

  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned PORTS = 2;
  localparam int unsigned UNIT_IW = $clog2(NUM_UNITS);

  typedef logic [WIN_IDX_W-1:0] age_t;
  typedef logic [1:0] count_t;

  // ===========================================================================
  // Request ages
  // ===========================================================================

  age_t [NUM_UNITS-1:0] rd_age;
  age_t [NUM_UNITS-1:0] wr_age;

  always_comb begin
    for (int unsigned unit = 0; unit < NUM_UNITS; unit++) begin
      rd_age[unit] = i_rd_req[unit].entry - i_head;
      wr_age[unit] = i_wr_req[unit].entry - i_head;
    end
  end

  // ===========================================================================
  // Read arbitration
  // ===========================================================================

  // Bundles are taken oldest first and granted whole. A bundle that does not
  // fit in the ports left over does not block younger bundles that do fit.
  // Every live entry belongs to one unit, so each age names at most one
  // bundle, and the grant is a four-step chain over ages, not over units.
  count_t [NUM_UNITS-1:0][NUM_BANKS-1:0] rd_need;
  logic   [NUM_UNITS-1:0]                rd_gnt;
  logic   [WIN_DEPTH-1:0][NUM_UNITS-1:0] age_sel;
  logic   [WIN_DEPTH-1:0]                age_valid;
  count_t [WIN_DEPTH-1:0][NUM_BANKS-1:0] age_need;
  logic   [WIN_DEPTH-1:0]                age_gnt;

  always_comb begin
    for (int unsigned unit = 0; unit < NUM_UNITS; unit++) begin
      rd_need[unit] = '0;
      for (int unsigned slot = 0; slot < RD_SLOTS; slot++) begin
        if (i_rd_req[unit].slot_valid[slot]) begin
          rd_need[unit][i_rd_req[unit].addr[slot][BANK_W-1:0]] += 2'd1;
        end
      end
    end
  end

  // Bundle of each age
  always_comb begin
    for (int unsigned age = 0; age < WIN_DEPTH; age++) begin
      age_sel[age]   = '0;
      age_valid[age] = 1'b0;
      age_need[age]  = '0;
      for (int unit = NUM_UNITS - 1; unit >= 0; unit--) begin
        if (i_rd_req[unit].valid && rd_age[unit] == age_t'(age)) begin
          age_sel[age]       = '0;
          age_sel[age][unit] = 1'b1;
          age_valid[age]     = 1'b1;
          age_need[age]      = rd_need[unit];
        end
      end
    end
  end

  // Grant chain over ages
  always_comb begin
    logic [NUM_BANKS-1:0][2:0] used;
    logic                      fits;

    used    = '0;
    age_gnt = '0;
    for (int unsigned age = 0; age < WIN_DEPTH; age++) begin
      fits = age_valid[age];
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (used[bank] + {1'b0, age_need[age][bank]} > 3'(PORTS)) begin
          fits = 1'b0;
        end
      end
      age_gnt[age] = fits;
      if (fits) begin
        for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
          used[bank] = used[bank] + {1'b0, age_need[age][bank]};
        end
      end
    end
  end

  always_comb begin
    rd_gnt = '0;
    for (int unsigned age = 0; age < WIN_DEPTH; age++) begin
      if (age_gnt[age]) begin
        rd_gnt = rd_gnt | age_sel[age];
      end
    end
  end

  assign o_rd_gnt = rd_gnt;

  // ===========================================================================
  // Read port assignment
  // ===========================================================================

  logic [NUM_BANKS-1:0][   PORTS-1:0]             bank_rd_en;
  logic [NUM_BANKS-1:0][   PORTS-1:0][       4:0] bank_rd_reg;
  logic [NUM_UNITS-1:0][RD_SLOTS-1:0][BANK_W-1:0] route_bank;
  logic [NUM_UNITS-1:0][RD_SLOTS-1:0]             route_port;

  always_comb begin
    logic [BANK_W-1:0] bank;

    bank_rd_en  = '0;
    bank_rd_reg = '0;
    route_bank  = '0;
    route_port  = '0;
    for (int unsigned unit = 0; unit < NUM_UNITS; unit++) begin
      for (int unsigned slot = 0; slot < RD_SLOTS; slot++) begin
        bank = i_rd_req[unit].addr[slot][BANK_W-1:0];
        if (rd_gnt[unit] && i_rd_req[unit].slot_valid[slot]) begin
          route_bank[unit][slot] = bank;
          if (!bank_rd_en[bank][0]) begin
            bank_rd_en[bank][0]    = 1'b1;
            bank_rd_reg[bank][0]   = i_rd_req[unit].addr[slot][EG_ADDR_W-1:BANK_W];
            route_port[unit][slot] = 1'b0;
          end else begin
            bank_rd_en[bank][1]    = 1'b1;
            bank_rd_reg[bank][1]   = i_rd_req[unit].addr[slot][EG_ADDR_W-1:BANK_W];
            route_port[unit][slot] = 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Write arbitration
  // ===========================================================================

  logic [NUM_UNITS-1:0]           wr_gnt;
  logic [NUM_BANKS-1:0]           bank_wr_en;
  logic [NUM_BANKS-1:0][     4:0] bank_wr_reg;
  logic [NUM_BANKS-1:0][EG_W-1:0] bank_wr_data;
  logic [NUM_BANKS-1:0][EG_W-1:0] bank_wr_bit_en;

  always_comb begin
    logic [BANK_W-1:0] bank;

    wr_gnt         = '0;
    bank_wr_en     = '0;
    bank_wr_reg    = '0;
    bank_wr_data   = '0;
    bank_wr_bit_en = '0;
    for (int unsigned age = 0; age < WIN_DEPTH; age++) begin
      for (int unsigned unit = 0; unit < NUM_UNITS; unit++) begin
        bank = i_wr_req[unit].addr[BANK_W-1:0];
        if (i_wr_req[unit].valid && wr_age[unit] == age_t'(age) && !bank_wr_en[bank]) begin
          wr_gnt[unit]         = 1'b1;
          bank_wr_en[bank]     = 1'b1;
          bank_wr_reg[bank]    = i_wr_req[unit].addr[EG_ADDR_W-1:BANK_W];
          bank_wr_data[bank]   = i_wr_req[unit].data;
          bank_wr_bit_en[bank] = i_wr_req[unit].bit_en;
        end
      end
    end
  end

  assign o_wr_gnt = wr_gnt;

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic [NUM_BANKS-1:0][PORTS-1:0][EG_W-1:0] bank_rd_data;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    chv_vrf_bank u_bank (
      .i_clk      (i_clk),
      .i_rd_en    (bank_rd_en[bank]),
      .i_rd_reg   (bank_rd_reg[bank]),
      .o_rd_data  (bank_rd_data[bank]),
      .i_wr_en    (bank_wr_en[bank]),
      .i_wr_reg   (bank_wr_reg[bank]),
      .i_wr_data  (bank_wr_data[bank]),
      .i_wr_bit_en(bank_wr_bit_en[bank])
    );
  end

  // ===========================================================================
  // Read data return
  // ===========================================================================

  logic [NUM_UNITS-1:0][RD_SLOTS-1:0][BANK_W-1:0] route_bank_r;
  logic [NUM_UNITS-1:0][RD_SLOTS-1:0]             route_port_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      route_bank_r <= '0;
      route_port_r <= '0;
    end else begin
      route_bank_r <= route_bank;
      route_port_r <= route_port;
    end
  end

  always_comb begin
    for (int unsigned unit = 0; unit < NUM_UNITS; unit++) begin
      for (int unsigned slot = 0; slot < RD_SLOTS; slot++) begin
        o_rd_data[unit][slot] = bank_rd_data[route_bank_r[unit][slot]][route_port_r[unit][slot]];
      end
    end
  end

  // ===========================================================================
  // Mask shadow
  // ===========================================================================

  // Mirrors v0 so that mask bits need no bank port. Like the banks it holds
  // data only and is not reset.
  logic [VLEN-1:0] v0_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      if (bank_wr_en[bank] && bank_wr_reg[bank] == 5'd0) begin
        v0_r[bank*EG_W+:EG_W] <= (v0_r[bank*EG_W+:EG_W] & ~bank_wr_bit_en[bank])
                               | (bank_wr_data[bank] & bank_wr_bit_en[bank]);
      end
    end
  end

  assign o_v0 = v0_r;

  // ===========================================================================
  // Flag accrual
  // ===========================================================================

  always_comb begin
    o_vxsat_set  = 1'b0;
    o_fflags_set = '0;
    for (int unsigned unit = 0; unit < NUM_UNITS; unit++) begin
      if (wr_gnt[unit]) begin
        o_vxsat_set  = o_vxsat_set | i_wr_req[unit].vxsat;
        o_fflags_set = o_fflags_set | i_wr_req[unit].fflags;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Simulation checks, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  logic [NUM_UNITS-1:0] rd_req_valid;
  logic [NUM_UNITS-1:0] wr_req_valid;
  logic                 oldest_rd_valid;
  logic [UNIT_IW-1:0]   oldest_rd_unit;
  logic                 wr_bank_conflict;

  chv_vrf_grant_needs_request : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((o_rd_gnt & ~rd_req_valid) == '0) && ((o_wr_gnt & ~wr_req_valid) == '0));

  chv_vrf_oldest_read_granted : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    oldest_rd_valid |-> o_rd_gnt[oldest_rd_unit]);

  chv_vrf_one_write_per_bank : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_bank_conflict == 1'b0);

  chv_vrf_grants_known : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(o_rd_gnt) && !$isunknown(o_wr_gnt));

  always_comb begin
    oldest_rd_valid  = 1'b0;
    oldest_rd_unit   = '0;
    wr_bank_conflict = 1'b0;
    for (int unit = NUM_UNITS - 1; unit >= 0; unit--) begin
      rd_req_valid[unit] = i_rd_req[unit].valid;
      wr_req_valid[unit] = i_wr_req[unit].valid;
    end
    for (int age = WIN_DEPTH - 1; age >= 0; age--) begin
      for (int unit = NUM_UNITS - 1; unit >= 0; unit--) begin
        if (i_rd_req[unit].valid && rd_age[unit] == age_t'(age)) begin
          oldest_rd_valid = 1'b1;
          oldest_rd_unit  = UNIT_IW'($unsigned(unit));
        end
      end
    end
    for (int unsigned first = 0; first < NUM_UNITS; first++) begin
      for (int unsigned second = first + 1; second < NUM_UNITS; second++) begin
        if (wr_gnt[first] && wr_gnt[second]
            && i_wr_req[first].addr[BANK_W-1:0] == i_wr_req[second].addr[BANK_W-1:0]) begin
          wr_bank_conflict = 1'b1;
        end
      end
    end
  end
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
