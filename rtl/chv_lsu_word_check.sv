// =============================================================================
// chv_lsu_word_check.sv : element checker of word accesses
// =============================================================================

module chv_lsu_word_check
  import chv_pkg::*;
  import chv_lsu_pkg::*;
#(
  localparam int unsigned BYTE_W = 10,
  localparam int unsigned ELEM_W = VL_W
) (
  input logic i_clk,
  input logic i_rst_n,

  // Access handed over to the streaming slot
  input logic                       i_hand_over,
  input check_mode_e                i_hand_mode,
  input logic        [VSTART_W-1:0] i_hand_vstart,
  input logic        [  ADDR_W-1:0] i_hand_addr,
  input logic        [  BYTE_W-1:0] i_hand_start_byte,
  input logic        [  BYTE_W-1:0] i_hand_end_byte,

  // Streaming access
  input logic                 i_stream_valid,
  input logic                 i_stream_flush,
  input logic                 i_stream_elem,
  input logic [WIN_IDX_W-1:0] i_stream_entry,
  input logic                 i_stream_store,
  input logic                 i_stream_masked,
  input logic                 i_stream_ff,
  input logic [          1:0] i_stream_eew,
  input logic [     VL_W-1:0] i_stream_vl,
  input logic [   BYTE_W-1:0] i_stream_end_byte,

  // Sequencer state
  input logic [WIN_DEPTH-1:0][NUM_SRC-1:0][EG_LIMIT_W-1:0] i_rd_limit,
  input logic [     VLEN-1:0]                              i_v0,

  // PMP
  output logic              o_pmp_issue,
  output logic [ADDR_W-1:0] o_pmp_addr,
  input  logic              i_allow,

  // Check progress
  output logic   [  BYTE_W-1:0] o_check_byte,
  output logic                  o_check_final,
  output logic                  o_check_fault,
  output cause_e                o_fault_cause,
  output logic   [    XLEN-1:0] o_fault_tval,
  output logic   [VSTART_W-1:0] o_fault_vstart,

  // Events
  output logic            o_trap_free,
  output logic            o_ff_vl,
  output logic [VL_W-1:0] o_ff_vl_value
);

  // ===========================================================================
  // Checker state
  // ===========================================================================

  // Checks the active elements of a word access in order after a failed range
  // check, or finds the first active element of a misaligned access. Masked-off
  // elements pass without a check because they are never accessed. One element
  // is issued a cycle and its answer is registered two cycles later, so the
  // issue position runs up to two elements ahead of the checked bound.
  check_mode_e              c_mode_r;
  logic                     c_fault_r;
  logic                     c_trim_r;
  logic                     c_fault_misalign_r;
  logic                     c_trap_free_sent_r;
  logic                     c_ff_vl_sent_r;
  logic        [ELEM_W-1:0] c_elem_r;
  logic        [ADDR_W-1:0] c_addr_r;
  logic        [BYTE_W-1:0] c_byte_r;
  logic        [ELEM_W-1:0] c_issue_elem_r;
  logic        [ADDR_W-1:0] c_issue_addr_r;
  logic        [BYTE_W-1:0] c_issue_byte_r;
  logic        [       1:0] c_flight_r;
  logic        [       1:0] c_flight_active_r;

  logic                  c_live;
  logic                  c_walking;
  logic                  c_finished;
  logic                  c_issue_finished;
  logic                  c_mask_known;
  logic                  c_active;
  logic                  c_issue;
  logic                  c_advance;
  logic                  c_fault;
  logic                  c_trap_free;
  logic                  c_ff_vl;
  logic [EG_LIMIT_W-1:0] c_mask_word;

  // ===========================================================================
  // Issue and answer
  // ===========================================================================

  // Fault-only-first: a fault on element 0 traps, a fault on a later element
  // trims vl to that element
  always_comb begin
    c_live = i_stream_valid && !i_stream_flush && !i_stream_elem && (c_mode_r != CHECK_CLEAN)
             && !c_fault_r;
    c_walking = c_live && !c_trim_r;
    c_finished = (c_byte_r >= i_stream_end_byte);
    c_issue_finished = (c_issue_byte_r >= i_stream_end_byte);
    c_mask_word = c_issue_elem_r >> 5;
    c_mask_known = !i_stream_masked || (i_rd_limit[i_stream_entry][OPND_VM] > c_mask_word);
    c_active = !i_stream_masked || i_v0[c_issue_elem_r[ELEM_IDX_W-1:0]];

    // Issue
    c_issue     = c_walking && !c_issue_finished && c_mask_known;
    o_pmp_issue = c_issue && c_active && (c_mode_r == CHECK_ELEMENT);

    // Answer
    c_advance = 1'b0;
    c_fault   = 1'b0;
    if (c_walking && c_flight_r[1]) begin
      if (!c_flight_active_r[1] || ((c_mode_r == CHECK_ELEMENT) && i_allow)) begin
        c_advance = 1'b1;
      end else begin
        c_fault = 1'b1;
      end
    end

    // A fault-only-first load past element 0 can no longer trap, but it is
    // reported trap-free only once its checks are over or have trimmed vl,
    // because the work bound does not count the element checks still to come
    c_trap_free = c_live && !c_trap_free_sent_r && (c_finished || c_trim_r);
    c_ff_vl     = c_live && i_stream_ff && !c_ff_vl_sent_r && (c_finished || c_trim_r);
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_hand_over || i_stream_flush) begin
      c_mode_r           <= (i_rst_n && i_hand_over) ? i_hand_mode : CHECK_CLEAN;
      c_flight_r         <= '0;
      c_fault_r          <= 1'b0;
      c_trim_r           <= 1'b0;
      c_trap_free_sent_r <= 1'b0;
      c_ff_vl_sent_r     <= 1'b0;
    end else begin
      c_flight_r <= {c_flight_r[0], c_issue};
      if (c_fault && i_stream_ff && (c_elem_r != '0)) begin
        c_trim_r <= 1'b1;
      end else if (c_fault) begin
        c_fault_r <= 1'b1;
      end
      if (c_trap_free) begin
        c_trap_free_sent_r <= 1'b1;
      end
      if (c_ff_vl) begin
        c_ff_vl_sent_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    c_flight_active_r <= {c_flight_active_r[0], c_active};
    if (i_hand_over) begin
      c_elem_r       <= ELEM_W'(i_hand_vstart);
      c_addr_r       <= i_hand_addr;
      c_byte_r       <= (i_hand_mode == CHECK_CLEAN) ? i_hand_end_byte : i_hand_start_byte;
      c_issue_elem_r <= ELEM_W'(i_hand_vstart);
      c_issue_addr_r <= i_hand_addr;
      c_issue_byte_r <= (i_hand_mode == CHECK_CLEAN) ? i_hand_end_byte : i_hand_start_byte;
    end else begin
      if (c_advance) begin
        c_elem_r <= c_elem_r + ELEM_W'(32'd1);
        c_addr_r <= c_addr_r + (32'd1 << i_stream_eew);
        c_byte_r <= c_byte_r + (BYTE_W'(32'd1) << i_stream_eew);
      end
      if (c_issue) begin
        c_issue_elem_r <= c_issue_elem_r + ELEM_W'(32'd1);
        c_issue_addr_r <= c_issue_addr_r + (32'd1 << i_stream_eew);
        c_issue_byte_r <= c_issue_byte_r + (BYTE_W'(32'd1) << i_stream_eew);
      end
    end
    if (c_fault) begin
      c_fault_misalign_r <= (c_mode_r == CHECK_MISALIGN);
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    if (c_fault_misalign_r) begin
      o_fault_cause = i_stream_store ? CAUSE_STORE_MISALIGN : CAUSE_LOAD_MISALIGN;
    end else begin
      o_fault_cause = i_stream_store ? CAUSE_STORE_FAULT : CAUSE_LOAD_FAULT;
    end
  end

  assign o_pmp_addr     = c_issue_addr_r;
  assign o_check_byte   = c_byte_r;
  assign o_check_fault  = c_fault_r;
  assign o_check_final  = c_fault_r || c_trim_r || c_finished;
  assign o_fault_tval   = c_addr_r;
  assign o_fault_vstart = c_elem_r[VSTART_W-1:0];
  assign o_trap_free    = c_trap_free;
  assign o_ff_vl        = c_ff_vl;
  assign o_ff_vl_value  = c_trim_r ? c_elem_r : i_stream_vl;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Assertions are not design logic
  // verilator coverage_off
`ifndef SYNTHESIS
  chv_lsu_check_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_stream_valid && !i_stream_elem) |->
      (c_byte_r <= c_issue_byte_r) && (c_issue_byte_r <= i_stream_end_byte));

  chv_lsu_check_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c_walking |-> (c_issue_elem_r == c_elem_r + ELEM_W'(c_flight_r[0]) + ELEM_W'(c_flight_r[1])));
`endif
  // verilator coverage_on

endmodule
