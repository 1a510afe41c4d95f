// =============================================================================
// chv_unit_halt.sv : unit halt answer and events
// =============================================================================

module chv_unit_halt
  import chv_pkg::*;
#(
  // Check the cycles from a halt to its answer here, for a unit whose
  // event checks do not
  parameter bit          CHECK_PROMPT = 1'b0,
  // Cycles from a halt to its answer while no write of the entry is out
  parameter int unsigned HALT_LIMIT   = 6
) (
  input logic i_clk,
  input logic i_rst_n,

  // Halt request
  input logic                 i_halt,
  input logic [WIN_IDX_W-1:0] i_halt_entry,
  input logic [WIN_DEPTH-1:0] i_flush_mask,

  // Work of the halted entry still in the unit
  input logic i_present,

  // Completion
  input logic                 i_done,
  input logic [WIN_IDX_W-1:0] i_done_entry,
  input logic [     XLEN-1:0] i_done_result,

  // Written prefix of the halted entry
  input logic                i_wrote,
  input logic [VSTART_W-1:0] i_resume,

  // Write request, read only by the halt age check
  /* verilator lint_off UNUSEDSIGNAL */
  input logic                 i_wr_valid,
  input logic [WIN_IDX_W-1:0] i_wr_entry,
  /* verilator lint_on UNUSEDSIGNAL */

  // Events
  output unit_evt_t o_evt
);

  // ===========================================================================
  // Halt answer
  // ===========================================================================

  logic                 halt_held_r;
  logic                 halt_done_r;
  logic                 halt_answer;
  logic                 halted_r;
  logic [WIN_IDX_W-1:0] halted_entry_r;
  logic                 halted_wrote_r;
  logic [ VSTART_W-1:0] halted_vstart_r;

  // The answer comes once nothing of the entry is left, unless its last
  // write was already requested and it completed.
  assign halt_answer = i_halt && halt_held_r && !i_present && !halt_done_r && !halted_r &&
                       !(i_done && (i_done_entry == i_halt_entry)) && !i_flush_mask[i_halt_entry];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      halt_held_r     <= 1'b0;
      halt_done_r     <= 1'b0;
      halted_r        <= 1'b0;
      halted_entry_r  <= '0;
      halted_wrote_r  <= 1'b0;
      halted_vstart_r <= '0;
    end else begin
      if (!i_halt) begin
        halt_held_r <= 1'b0;
        halt_done_r <= 1'b0;
      end else begin
        if (i_present) begin
          halt_held_r <= 1'b1;
        end
        if (i_done && (i_done_entry == i_halt_entry)) begin
          halt_done_r <= 1'b1;
        end
      end

      halted_r        <= halt_answer;
      halted_entry_r  <= i_halt_entry;
      halted_wrote_r  <= i_wrote;
      halted_vstart_r <= i_resume;
    end
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  always_comb begin
    o_evt               = '0;
    o_evt.done          = i_done;
    o_evt.done_entry    = i_done_entry;
    o_evt.done_result   = i_done_result;
    o_evt.halted        = halted_r;
    o_evt.halted_entry  = halted_entry_r;
    o_evt.halted_wrote  = halted_wrote_r;
    o_evt.halted_vstart = halted_vstart_r;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Simulation checks, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  if (CHECK_PROMPT) begin : g_prompt
    int unsigned chk_halt_age;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_halt || !(halt_held_r || i_present) || halted_r || halt_done_r) begin
        chk_halt_age <= 0;
      end else if (!(i_wr_valid && (i_wr_entry == i_halt_entry))) begin
        chk_halt_age <= chk_halt_age + 1;
      end
    end

    chv_unit_halt_age :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_halt_age <= HALT_LIMIT);
  end
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
