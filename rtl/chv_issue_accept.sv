// =============================================================================
// chv_issue_accept.sv : issue handshake, decode register and holds
// =============================================================================

module chv_issue_accept
  import chv_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Issue
  input  logic             i_issue_valid,
  output logic             o_issue_ready,
  input  logic [TAG_W-1:0] i_issue_tag,
  input  logic [     31:0] i_issue_instr,
  input  logic [ XLEN-1:0] i_issue_rs1,
  input  logic [ XLEN-1:0] i_issue_rs2,
  input  logic [ XLEN-1:0] i_issue_frs1,

  // Decode register D
  output logic             o_d_valid,
  output logic             o_s_valid,
  output logic [TAG_W-1:0] o_d_tag,
  output logic [     31:0] o_d_instr,
  output logic [ XLEN-1:0] o_d_rs1,
  output logic [ XLEN-1:0] o_d_rs2,
  output logic [ XLEN-1:0] o_d_frs1,

  // Decoded D
  input logic i_vec,
  input logic i_serial,
  input logic i_illegal,
  input logic i_fault_first,
  input logic i_mem,
  input logic i_store,

  // Report queue and removals
  input logic i_room_next,
  input logic i_head_issued,
  input logic i_trap,
  input logic i_kill,
  input logic i_kill_in_s,
  input logic i_kill_restore,
  input logic i_kill_pending,
  input logic i_serial_report,
  input logic i_stop_hold,
  input logic i_stop_trim,
  input logic i_stop_trim_restore,
  input logic i_stop_done,

  // Sequencer
  input  logic                 i_alloc_ready,
  input  logic [WIN_IDX_W-1:0] i_alloc_entry,
  input  logic                 i_trapped_any,
  input  logic                 i_seq_empty,
  input  logic                 i_ff_vl_valid,
  input  logic [WIN_IDX_W-1:0] i_ff_vl_entry,
  output logic                 o_alloc_valid,

  // Movement
  output logic o_accept,
  output logic o_leave,
  output logic o_remove,
  output logic o_ff_done,
  output logic o_store_pending,
  output logic o_access_pending
);

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic             d_valid_r;
  logic [TAG_W-1:0] d_tag_r;
  logic [     31:0] d_instr_r;
  logic [ XLEN-1:0] d_rs1_r;
  logic [ XLEN-1:0] d_rs2_r;
  logic [ XLEN-1:0] d_frs1_r;
  logic             d_access_r;
  logic             d_store_r;

  // Skid register S in front of D
  logic             s_valid_r;
  logic [TAG_W-1:0] s_tag_r;
  logic [     31:0] s_instr_r;
  logic [ XLEN-1:0] s_rs1_r;
  logic [ XLEN-1:0] s_rs2_r;
  logic [ XLEN-1:0] s_frs1_r;
  logic             s_access_r;
  logic             s_store_r;
  logic             ready_r;

  logic                 ff_wait_r;
  logic [WIN_IDX_W-1:0] ff_entry_r;
  logic                 serial_wait_r;
  logic                 illegal_wait_r;
  logic                 illegal_access_r;
  logic                 illegal_store_r;

  // ===========================================================================
  // Issue handshake and leaving D
  // ===========================================================================

  logic d_hold;
  logic d_can_leave;
  logic d_remove;
  logic s_remove;
  logic d_leave;
  logic s_to_d;
  logic accept;
  logic accept_to_d;
  logic accept_to_s;
  logic issue_access;
  logic issue_store;
  logic d_valid_nxt;
  logic s_valid_nxt;
  logic ready_nxt;
  logic accept_block;

  assign d_hold      = ff_wait_r || serial_wait_r || illegal_wait_r || (i_serial && !i_seq_empty)
                    || i_stop_hold;

  assign d_can_leave = d_valid_r && !d_hold && (!i_vec || i_alloc_ready);

  // S is never the head, so a stop removes it when taken. A kill that names
  // the instruction in S leaves D in place.
  assign s_remove = i_kill || i_trap || i_stop_done || i_stop_trim;

  assign d_remove = (i_kill && !i_kill_in_s) || i_trap || i_stop_done
                 || (i_stop_trim && i_head_issued);

  assign d_leave = i_rst_n && d_can_leave && !d_remove;
  // An instruction in S that is removed in this cycle must not move into D
  assign s_to_d  = s_valid_r && d_leave && !s_remove;

  // Ready is registered and only gated here by flip-flop state. A trap can
  // only be reported while an illegal instruction waits or an entry is
  // trapped, and a registered kill is processed in this cycle.
  assign accept_block = i_stop_hold || illegal_wait_r || i_trapped_any || i_kill_pending;

  assign o_issue_ready = i_rst_n && ready_r && !accept_block;
  assign accept        = i_issue_valid && o_issue_ready;
  assign accept_to_d   = accept && !s_valid_r && (!d_valid_r || d_leave);
  assign accept_to_s   = accept && d_valid_r && !d_leave;

  assign o_alloc_valid = i_rst_n && d_valid_r && i_vec && !d_hold && !d_remove;

  // Vector memory access from the major opcode alone
  assign issue_access = (i_issue_instr[6:0] == OPC_LOAD_FP || i_issue_instr[6:0] == OPC_STORE_FP)
                     && (i_issue_instr[14:12] == 3'b000
                         || (i_issue_instr[14] && i_issue_instr[13:12] != 2'b00));

  assign issue_store = issue_access && i_issue_instr[5];

  assign d_valid_nxt = !d_remove && ((d_valid_r && !d_leave) || s_to_d || accept_to_d);
  assign s_valid_nxt = !s_remove && ((s_valid_r && !d_leave) || accept_to_s);
  assign ready_nxt   = !s_valid_nxt && i_room_next;

  // Ready resets to its idle value, so that an instruction can be accepted in
  // the first cycle after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
      s_valid_r <= 1'b0;
      ready_r   <= 1'b1;
    end else begin
      d_valid_r <= d_valid_nxt;
      s_valid_r <= s_valid_nxt;
      ready_r   <= ready_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s_to_d) begin
      d_tag_r    <= s_tag_r;
      d_instr_r  <= s_instr_r;
      d_rs1_r    <= s_rs1_r;
      d_rs2_r    <= s_rs2_r;
      d_frs1_r   <= s_frs1_r;
      d_access_r <= s_access_r;
      d_store_r  <= s_store_r;
    end else if (accept_to_d) begin
      d_tag_r    <= i_issue_tag;
      d_instr_r  <= i_issue_instr;
      d_rs1_r    <= i_issue_rs1;
      d_rs2_r    <= i_issue_rs2;
      d_frs1_r   <= i_issue_frs1;
      d_access_r <= issue_access;
      d_store_r  <= issue_store;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept_to_s) begin
      s_tag_r    <= i_issue_tag;
      s_instr_r  <= i_issue_instr;
      s_rs1_r    <= i_issue_rs1;
      s_rs2_r    <= i_issue_rs2;
      s_frs1_r   <= i_issue_frs1;
      s_access_r <= issue_access;
      s_store_r  <= issue_store;
    end
  end

  // Accesses in D and S, and an illegal access from leaving D until its trap
  // is reported or it is removed
  assign o_store_pending = (d_valid_r && d_store_r) || (s_valid_r && s_store_r) || illegal_store_r;
  assign o_access_pending = (d_valid_r && d_access_r) || (s_valid_r && s_access_r)
                         || illegal_access_r;

  assign o_d_valid = d_valid_r;
  assign o_s_valid = s_valid_r;
  assign o_d_tag   = d_tag_r;
  assign o_d_instr = d_instr_r;
  assign o_d_rs1   = d_rs1_r;
  assign o_d_rs2   = d_rs2_r;
  assign o_d_frs1  = d_frs1_r;
  assign o_accept  = accept;
  assign o_leave   = d_leave;
  assign o_remove  = d_remove;

  // ===========================================================================
  // Holds at D
  // ===========================================================================

  logic restore;
  logic ff_done;

  assign restore = i_trap || i_kill_restore || i_stop_trim_restore || i_stop_done;
  assign ff_done = ff_wait_r && i_ff_vl_valid && i_ff_vl_entry == ff_entry_r && !restore;

  // Any restore removes the youngest slot that left D, which is the
  // fault-only-first load, the serial access or the illegal instruction while
  // its hold is up. The wait ends with the removal because the final vl of a
  // removed load can still arrive in the next cycle, ahead of the flush. An
  // illegal instruction has no sequencer entry, so nothing younger may reach
  // the sequencer, where it could write before the trap.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ff_wait_r        <= 1'b0;
      serial_wait_r    <= 1'b0;
      illegal_wait_r   <= 1'b0;
      illegal_access_r <= 1'b0;
      illegal_store_r  <= 1'b0;
    end else begin
      if (restore) begin
        illegal_wait_r   <= 1'b0;
        illegal_access_r <= 1'b0;
        illegal_store_r  <= 1'b0;
      end else if (d_leave && i_illegal) begin
        illegal_wait_r   <= 1'b1;
        illegal_access_r <= d_access_r;
        illegal_store_r  <= d_store_r;
      end
      if (restore || ff_done) begin
        ff_wait_r <= 1'b0;
      end else if (d_leave && i_vec && i_fault_first) begin
        ff_wait_r <= 1'b1;
      end
      if (restore || i_serial_report) begin
        serial_wait_r <= 1'b0;
      end else if (d_leave && i_serial) begin
        serial_wait_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (d_leave && i_vec && i_fault_first) begin
      ff_entry_r <= i_alloc_entry;
    end
  end

  assign o_ff_done = ff_done;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Simulation checks, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  chv_issue_serial_alone : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    d_leave && i_serial |-> i_seq_empty);

  chv_issue_ff_vl_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ff_done |-> !d_leave);

  chv_issue_illegal_access_counted : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    d_leave && i_illegal && d_access_r |=> o_access_pending until_with restore);

  chv_issue_illegal_store_counted : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    d_leave && i_illegal && d_store_r |=> o_store_pending until_with restore);

  chv_issue_access_predecode : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    d_valid_r |-> (!i_mem || d_access_r) && (!i_store || d_store_r));
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
