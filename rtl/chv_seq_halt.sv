// =============================================================================
// chv_seq_halt.sv : halt request and answer of the window
// =============================================================================

module chv_seq_halt
  import chv_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Request from the stop sequence
  input logic                 i_halt_req,
  input logic [WIN_IDX_W-1:0] i_halt_entry,

  // Entry state
  input logic [WIN_DEPTH-1:0]               i_live,
  input uop_t [WIN_DEPTH-1:0]               i_uop,
  input logic [WIN_DEPTH-1:0]               i_resolved,
  input logic [WIN_DEPTH-1:0]               i_dispatched,
  input logic [WIN_DEPTH-1:0]               i_done,
  input logic [WIN_DEPTH-1:0]               i_trapped,
  input logic [WIN_DEPTH-1:0][VSTART_W-1:0] i_trap_vstart,

  // Halt reports of the units
  input logic [WIN_DEPTH-1:0]               i_evt_halted,
  input logic [WIN_DEPTH-1:0]               i_evt_halted_wrote,
  input logic [WIN_DEPTH-1:0][VSTART_W-1:0] i_evt_halted_vstart,

  // Answer
  output logic                o_halt,
  output logic                o_halted,
  output logic                o_halted_wrote,
  output logic [VSTART_W-1:0] o_halted_vstart,
  output logic                o_halted_done
);

  logic                answer;
  logic                wrote_nxt;
  logic [VSTART_W-1:0] vstart_nxt;
  logic                done_nxt;
  logic                in_unit;

  // Only the fields that set the restart point are read
  /* verilator lint_off UNUSEDSIGNAL */
  uop_t target;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Restart points
  // ===========================================================================

  // Instructions that must restart from element zero
  function automatic logic restarts_from_zero(unit_e unit, logic [OP_W-1:0] op);
    if (unit == UNIT_ALU) begin
      return alu_op_e'(op) inside {ALU_REDSUM, ALU_REDAND, ALU_REDOR, ALU_REDXOR, ALU_REDMINU,
                                       ALU_REDMIN, ALU_REDMAXU, ALU_REDMAX, ALU_WREDSUMU,
                                       ALU_WREDSUM};
    end else if (unit == UNIT_FPU) begin
      return fpu_op_e'(op) inside {FPU_REDOSUM, FPU_REDUSUM, FPU_REDMIN, FPU_REDMAX};
    end else if (unit == UNIT_PERM) begin
      return perm_op_e'(op) inside {PERM_COMPRESS, PERM_IOTA, PERM_MSBF, PERM_MSIF, PERM_MSOF,
                                        PERM_CPOP, PERM_FIRST};
    end
    return 1'b0;
  endfunction

  // Restart point of a finished instruction: its element count, or its own
  // vstart if that is higher. Whole-register accesses ignore vl. vstart holds
  // at most VLEN-1, so an instruction that finished VLEN elements reports
  // VLEN-1 and repeats its last element on restart.
  function automatic logic [VSTART_W-1:0] finished_vstart(unit_e unit, logic [VL_W-1:0] vl,
                                                          logic [VSTART_W-1:0] vstart,
                                                          logic [3:0] nregs, logic [1:0] eew_log2);
    logic [VL_W+3:0] length;
    length = (VL_W + 4)'(vl);
    if ((unit == UNIT_LSU) && (nregs != '0)) begin
      length = ((VL_W + 4)'(nregs) * (VL_W + 4)'(VLENB)) >> eew_log2;
    end
    if (length < (VL_W + 4)'(vstart)) begin
      length = (VL_W + 4)'(vstart);
    end
    return (length > (VL_W + 4)'(VLEN - 1)) ? VSTART_W'(VLEN - 1) : VSTART_W'(length);
  endfunction

  // ===========================================================================
  // Answer
  // ===========================================================================

  assign target = i_uop[i_halt_entry];
  assign in_unit = i_live[i_halt_entry] && i_resolved[i_halt_entry] && i_dispatched[i_halt_entry]
                && !i_done[i_halt_entry] && !i_trapped[i_halt_entry];

  // The sequencer answers for an entry that no unit can have written: not
  // live, unresolved or not dispatched. A finished or trapped entry answers
  // from its own state. Otherwise the owning unit reports.
  always_comb begin
    answer     = 1'b0;
    wrote_nxt  = 1'b0;
    done_nxt   = 1'b0;
    vstart_nxt = target.vstart;
    if (i_halt_req && !o_halted) begin
      if (!i_live[i_halt_entry] || !i_resolved[i_halt_entry] || !i_dispatched[i_halt_entry]) begin
        answer = 1'b1;
      end else if (i_evt_halted[i_halt_entry]) begin
        answer     = 1'b1;
        wrote_nxt  = i_evt_halted_wrote[i_halt_entry];
        vstart_nxt = i_evt_halted_vstart[i_halt_entry];
      end else if (i_trapped[i_halt_entry]) begin
        answer     = 1'b1;
        wrote_nxt  = 1'b1;
        vstart_nxt = i_trap_vstart[i_halt_entry];
      end else if (i_done[i_halt_entry]) begin
        answer   = 1'b1;
        done_nxt = 1'b1;
        if (!restarts_from_zero(target.unit, target.op)) begin
          wrote_nxt = 1'b1;
          vstart_nxt = finished_vstart(target.unit, target.vl, target.vstart, target.mem_nregs,
                                       target.eew[1:0]);
        end
      end
    end
  end

  // Level answer, held until the request drops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_halt_req) begin
      o_halted        <= 1'b0;
      o_halted_wrote  <= 1'b0;
      o_halted_vstart <= '0;
      o_halted_done   <= 1'b0;
    end else if (answer) begin
      o_halted        <= 1'b1;
      o_halted_wrote  <= wrote_nxt;
      o_halted_vstart <= vstart_nxt;
      o_halted_done   <= done_nxt;
    end
  end

  assign o_halt = i_halt_req && !o_halted && in_unit;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Assertions are checked in simulation, not counted as design coverage
  // verilator coverage_off
`ifndef SYNTHESIS
  chv_seq_halted_vstart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_halt_req && i_evt_halted[i_halt_entry] && i_evt_halted_wrote[i_halt_entry])
    |-> (i_evt_halted_vstart[i_halt_entry] >= target.vstart));

  chv_seq_halted_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_halt, o_halted}));
`endif
  // verilator coverage_on

endmodule
