// =============================================================================
// chv_seq_halt.sv : halt request and answer of the window
// =============================================================================

module chv_seq_halt
  import chv_pkg::*;
(
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,

  // Request from the stop sequence
  input  logic                                 i_halt_req,
  input  logic [WIN_IDX_W-1:0]                 i_halt_entry,

  // Entry state
  input  logic [WIN_DEPTH-1:0]                 i_live,
  input  uop_t [WIN_DEPTH-1:0]                 i_uop,
  input  logic [WIN_DEPTH-1:0]                 i_resolved,
  input  logic [WIN_DEPTH-1:0]                 i_dispatched,
  input  logic [WIN_DEPTH-1:0]                 i_done,
  input  logic [WIN_DEPTH-1:0]                 i_trapped,
  input  logic [WIN_DEPTH-1:0][VSTART_W-1:0]   i_trap_vstart,

  // Halt reports of the units
  input  logic [WIN_DEPTH-1:0]                 i_evt_halted,
  input  logic [WIN_DEPTH-1:0]                 i_evt_halted_wrote,
  input  logic [WIN_DEPTH-1:0][VSTART_W-1:0]   i_evt_halted_vstart,

  // Answer
  output logic                                 o_halt,
  output logic                                 o_halted,
  output logic                                 o_halted_wrote,
  output logic [VSTART_W-1:0]                  o_halted_vstart,
  output logic                                 o_halted_done
);

  logic                   halt_ack_r;
  logic                   halt_wrote_r;
  logic [VSTART_W-1:0]    halt_vstart_r;
  logic                   halt_done_r;
  logic                   halt_done_nxt;
  logic                   halt_answer;
  logic                   halt_wrote_nxt;
  logic [VSTART_W-1:0]    halt_vstart_nxt;
  logic                   halt_in_unit;
  unit_e                  halt_unit;
  logic [OP_W-1:0]        halt_op;
  logic [VL_W-1:0]        halt_vl;
  logic [VSTART_W-1:0]    halt_issue_vstart;
  logic [3:0]             halt_nregs;
  logic [1:0]             halt_eew_log2;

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

  assign halt_unit         = i_uop[i_halt_entry].unit;
  assign halt_op           = i_uop[i_halt_entry].op;
  assign halt_vl           = i_uop[i_halt_entry].vl;
  assign halt_issue_vstart = i_uop[i_halt_entry].vstart;
  assign halt_nregs        = i_uop[i_halt_entry].mem_nregs;
  assign halt_eew_log2     = i_uop[i_halt_entry].eew[1:0];
  assign halt_in_unit = i_live[i_halt_entry] && i_resolved[i_halt_entry]
                     && i_dispatched[i_halt_entry] && !i_done[i_halt_entry]
                     && !i_trapped[i_halt_entry];

  // The sequencer answers for an entry that no unit can have written: not
  // live, unresolved or not dispatched. A finished or trapped entry answers
  // from its own state. Otherwise the owning unit reports.
  always_comb begin
    halt_answer     = 1'b0;
    halt_wrote_nxt  = 1'b0;
    halt_done_nxt   = 1'b0;
    halt_vstart_nxt = halt_issue_vstart;
    if (i_halt_req && !halt_ack_r) begin
      if (!i_live[i_halt_entry] || !i_resolved[i_halt_entry] || !i_dispatched[i_halt_entry]) begin
        halt_answer = 1'b1;
      end else if (i_evt_halted[i_halt_entry]) begin
        halt_answer     = 1'b1;
        halt_wrote_nxt  = i_evt_halted_wrote[i_halt_entry];
        halt_vstart_nxt = i_evt_halted_vstart[i_halt_entry];
      end else if (i_trapped[i_halt_entry]) begin
        halt_answer     = 1'b1;
        halt_wrote_nxt  = 1'b1;
        halt_vstart_nxt = i_trap_vstart[i_halt_entry];
      end else if (i_done[i_halt_entry]) begin
        halt_answer   = 1'b1;
        halt_done_nxt = 1'b1;
        if (!restarts_from_zero(halt_unit, halt_op)) begin
          halt_wrote_nxt  = 1'b1;
          halt_vstart_nxt = finished_vstart(halt_unit, halt_vl, halt_issue_vstart, halt_nregs,
                                            halt_eew_log2);
        end
      end
    end
  end

  // Level answer, held until the request drops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_halt_req) begin
      halt_ack_r    <= 1'b0;
      halt_wrote_r  <= 1'b0;
      halt_vstart_r <= '0;
      halt_done_r   <= 1'b0;
    end else if (halt_answer) begin
      halt_ack_r    <= 1'b1;
      halt_wrote_r  <= halt_wrote_nxt;
      halt_vstart_r <= halt_vstart_nxt;
      halt_done_r   <= halt_done_nxt;
    end
  end

  assign o_halt          = i_halt_req && !halt_ack_r && halt_in_unit;
  assign o_halted        = halt_ack_r;
  assign o_halted_wrote  = halt_wrote_r;
  assign o_halted_vstart = halt_vstart_r;
  assign o_halted_done   = halt_done_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Assertions are checked in simulation, not counted as design coverage
  // verilator coverage_off
`ifndef SYNTHESIS
  chv_seq_halted_vstart : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_halt_req && i_evt_halted[i_halt_entry] && i_evt_halted_wrote[i_halt_entry])
    |-> (i_evt_halted_vstart[i_halt_entry] >= halt_issue_vstart));

  chv_seq_halted_known : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown({o_halt, o_halted}));
`endif
  // verilator coverage_on

endmodule
