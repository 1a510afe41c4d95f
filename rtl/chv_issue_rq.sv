// =============================================================================
// chv_issue_rq.sv : report queue pointers and slots
// =============================================================================

module chv_issue_rq
  import chv_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Pointer updates
  input  logic                i_accept,
  input  logic                i_report,
  input  logic                i_trap,
  input  logic                i_stop_done,
  input  logic                i_stop_trim,
  input  logic                i_kill,
  input  logic                i_resolve_pass,
  output logic [RQ_PTR_W-1:0] o_head,
  output logic [RQ_PTR_W-1:0] o_tail,
  output logic [RQ_PTR_W-1:0] o_resolve,
  output logic                o_room_next,

  // Slot writes
  input logic                     i_tag_write,
  input logic     [    TAG_W-1:0] i_tag,
  input logic                     i_leave,
  input logic     [ RQ_IDX_W-1:0] i_leave_slot,
  input rq_kind_e                 i_leave_kind,
  input logic     [WIN_PTR_W-1:0] i_leave_seq_ptr,
  input logic                     i_leave_has_result,
  input logic     [     XLEN-1:0] i_leave_payload,

  // Oldest slot
  output rq_kind_e                 o_head_kind,
  output logic     [    TAG_W-1:0] o_head_tag,
  output logic     [WIN_PTR_W-1:0] o_head_seq_ptr,
  output logic                     o_head_has_result,
  output logic     [     XLEN-1:0] o_head_payload,

  // Oldest unresolved slot
  output rq_kind_e                 o_resolve_kind,
  output logic     [    TAG_W-1:0] o_resolve_tag,
  output logic     [WIN_PTR_W-1:0] o_resolve_seq_ptr
);

  typedef logic [RQ_PTR_W-1:0] rq_ptr_t;
  typedef logic [RQ_IDX_W-1:0] rq_idx_t;

  rq_ptr_t head_r;
  rq_ptr_t tail_r;
  rq_ptr_t resolve_r;
  rq_ptr_t head_nxt;
  rq_ptr_t tail_nxt;
  rq_ptr_t resolve_nxt;

  rq_kind_e                 slot_kind_r      [RQ_DEPTH];
  logic     [    TAG_W-1:0] slot_tag_r       [RQ_DEPTH];
  logic     [WIN_PTR_W-1:0] slot_seq_ptr_r   [RQ_DEPTH];
  logic                     slot_has_result_r[RQ_DEPTH];
  logic     [     XLEN-1:0] slot_payload_r   [RQ_DEPTH];

  rq_idx_t head_slot;
  rq_idx_t resolve_slot;

  // ===========================================================================
  // Pointers
  // ===========================================================================

  always_comb begin
    head_nxt    = head_r;
    tail_nxt    = tail_r;
    resolve_nxt = resolve_r;
    if (i_trap) begin
      head_nxt    = head_r + rq_ptr_t'(1);
      tail_nxt    = head_r + rq_ptr_t'(1);
      resolve_nxt = head_r + rq_ptr_t'(1);
    end else if (i_stop_done) begin
      head_nxt    = tail_r;
      resolve_nxt = tail_r;
    end else begin
      if (i_report) begin
        head_nxt = head_r + rq_ptr_t'(1);
      end
      if (i_kill) begin
        tail_nxt = resolve_r;
      end else if (i_stop_trim) begin
        tail_nxt = head_r + rq_ptr_t'(1);
      end else if (i_accept) begin
        tail_nxt = tail_r + rq_ptr_t'(1);
      end
      if (i_stop_trim && (resolve_r != head_r || i_resolve_pass)) begin
        resolve_nxt = head_r + rq_ptr_t'(1);
      end else if (i_resolve_pass) begin
        resolve_nxt = resolve_r + rq_ptr_t'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r    <= '0;
      tail_r    <= '0;
      resolve_r <= '0;
    end else begin
      head_r    <= head_nxt;
      tail_r    <= tail_nxt;
      resolve_r <= resolve_nxt;
    end
  end

  assign o_head      = head_r;
  assign o_tail      = tail_r;
  assign o_resolve   = resolve_r;
  assign o_room_next = (tail_nxt - head_nxt) < rq_ptr_t'(RQ_DEPTH);

  // ===========================================================================
  // Slots
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned slot = 0; slot < RQ_DEPTH; slot++) begin
        slot_kind_r[slot] <= RQ_SCALAR;
      end
    end else if (i_leave) begin
      slot_kind_r[i_leave_slot] <= i_leave_kind;
    end
  end

  // Tag at accept, the rest when leaving D
  always_ff @(posedge i_clk) begin
    if (i_tag_write) begin
      slot_tag_r[tail_r[RQ_IDX_W-1:0]] <= i_tag;
    end
    if (i_leave) begin
      slot_seq_ptr_r[i_leave_slot]    <= i_leave_seq_ptr;
      slot_has_result_r[i_leave_slot] <= i_leave_has_result;
      slot_payload_r[i_leave_slot]    <= i_leave_payload;
    end
  end

  assign head_slot    = head_r[RQ_IDX_W-1:0];
  assign resolve_slot = resolve_r[RQ_IDX_W-1:0];

  assign o_head_kind       = slot_kind_r[head_slot];
  assign o_head_tag        = slot_tag_r[head_slot];
  assign o_head_seq_ptr    = slot_seq_ptr_r[head_slot];
  assign o_head_has_result = slot_has_result_r[head_slot];
  assign o_head_payload    = slot_payload_r[head_slot];
  assign o_resolve_kind    = slot_kind_r[resolve_slot];
  assign o_resolve_tag     = slot_tag_r[resolve_slot];
  assign o_resolve_seq_ptr = slot_seq_ptr_r[resolve_slot];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Simulation checks, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  // Order of acceptance, for the report order check
  localparam int unsigned ORDER_W = 16;

  logic [ORDER_W-1:0]     accept_order_r;
  logic [ORDER_W-1:0]     slot_order_r [RQ_DEPTH];
  logic [ORDER_W-1:0]     last_report_r;
  logic                   reported_r;
  logic [ORDER_W-1:0]     report_distance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_order_r <= '0;
      reported_r     <= 1'b0;
    end else begin
      if (i_accept) begin
        accept_order_r                     <= accept_order_r + 1'b1;
        slot_order_r[tail_r[RQ_IDX_W-1:0]] <= accept_order_r;
      end
      if (i_report) begin
        last_report_r <= slot_order_r[head_slot];
        reported_r    <= 1'b1;
      end
    end
  end

  assign report_distance = slot_order_r[head_slot] - last_report_r;

  rq_ptr_t                count;

  assign count = tail_r - head_r;

  chv_issue_rq_overflow : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_accept |-> count < rq_ptr_t'(RQ_DEPTH));

  chv_issue_rq_underflow : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_report |-> head_r != tail_r);

  chv_issue_rq_count : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count <= rq_ptr_t'(RQ_DEPTH) && (resolve_r - head_r) <= count);

  chv_issue_report_in_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_report && reported_r |-> report_distance != '0 && !report_distance[ORDER_W-1]);
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
