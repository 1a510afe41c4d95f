// =============================================================================
// chv_lsu_check.sv : element address and PMP check pipeline
// =============================================================================

module chv_lsu_check
  import chv_pkg::*;
  import chv_lsu_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Walker control
  input logic i_clear,
  input logic i_start,
  input logic i_run,

  // Streaming access
  input logic [WIN_IDX_W-1:0] i_entry,
  input logic                 i_indexed,
  input logic                 i_masked,
  input logic [          1:0] i_eew,
  input logic [          1:0] i_index_eew,
  input logic [          4:0] i_vs2,
  input logic [     XLEN-1:0] i_base,
  input logic [     XLEN-1:0] i_stride,
  input logic [   ADDR_W-1:0] i_first_addr,
  input logic [ VSTART_W-1:0] i_vstart,
  input logic [     VL_W-1:0] i_vl,
  input logic                 i_check_each,

  // Sequencer state
  input logic [WIN_DEPTH-1:0][NUM_SRC-1:0][EG_LIMIT_W-1:0] i_rd_limit,
  input logic [     VLEN-1:0]                              i_v0,

  // Index reads on slot 1
  output logic                 o_index_req,
  output logic [EG_ADDR_W-1:0] o_index_addr,
  input  logic                 i_rd_gnt,
  input  logic [     EG_W-1:0] i_index_data,

  // PMP
  output logic              o_pmp_req,
  output logic [ADDR_W-1:0] o_pmp_addr,
  input  logic              i_pmp_allow,

  // Checked elements in order
  input  logic                            i_pop,
  output elem_check_t                     o_head,
  output elem_check_t                     o_next,
  output logic        [CHECK_COUNT_W-1:0] o_count
);

  localparam int unsigned ELEM_BYTE_W = VL_W + 2;
  localparam int unsigned INDEX_DEPTH = 3;
  localparam int unsigned INDEX_COUNT_W = $clog2(INDEX_DEPTH + 1);

  // ===========================================================================
  // Index reader
  // ===========================================================================

  // Reads the index EGs in order from the one of the first element, up to
  // three ahead of the element address stage
  logic [  ELEM_BYTE_W-1:0] read_byte_r;
  logic                     index_req_r;
  logic                     index_pend_r;
  logic [    EG_ADDR_W-1:0] index_addr_r;
  logic [         EG_W-1:0] index_head;
  // The element address stage takes its indices from the head EG alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic [         EG_W-1:0] index_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [INDEX_COUNT_W-1:0] index_count;
  logic                     index_pop;

  logic                     index_granted;
  logic [  ELEM_BYTE_W-1:0] read_next_byte;
  logic [  ELEM_BYTE_W-1:0] read_end_byte;
  logic [    EG_ADDR_W-1:0] read_next_eg;
  logic                     read_room;
  logic                     index_nxt;

  always_comb begin
    index_granted = index_req_r && i_rd_gnt;
    read_next_byte = read_byte_r + (index_granted ? ELEM_BYTE_W'(32'd4) : '0);
    read_end_byte = ELEM_BYTE_W'(i_vl) << i_index_eew;
    read_next_eg = {i_vs2, 2'b00} + EG_ADDR_W'(read_next_byte >> 2);
    read_room      = 32'(index_count) + 32'(index_pend_r) + 32'(index_granted)
                     < INDEX_DEPTH + 32'(index_pop);
    index_nxt      = i_run && i_indexed && read_room && (read_next_byte < read_end_byte)
                     && (i_rd_limit[i_entry][OPND_VS2] > {1'b0, read_next_eg});
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      index_req_r  <= 1'b0;
      index_pend_r <= 1'b0;
    end else begin
      index_req_r  <= index_nxt;
      index_pend_r <= index_granted;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      read_byte_r <= (ELEM_BYTE_W'(i_vstart) << i_index_eew) & ~ELEM_BYTE_W'(32'd3);
    end else begin
      read_byte_r <= read_next_byte;
    end
    index_addr_r <= read_next_eg;
  end

  chv_lsu_queue #(
    .WIDTH(EG_W),
    .DEPTH(INDEX_DEPTH)
  ) u_index_queue (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (i_clear),
    .i_push     (index_pend_r),
    .i_push_data(i_index_data),
    .i_pop      (index_pop),
    .o_head     (index_head),
    .o_next     (index_next),
    .o_count    (index_count)
  );

  assign o_index_req  = index_req_r;
  assign o_index_addr = index_addr_r;

  // ===========================================================================
  // Element address stage
  // ===========================================================================

  // One element a cycle, active or not, while the checked queue has room for
  // it behind the two elements whose answers are on the way. Issue stops at an
  // active element that is misaligned or denied, because the walker traps there.
  typedef struct packed {
    logic        valid;
    elem_check_t elem;
  } flight_t;

  logic        [         VL_W-1:0] elem_r;
  logic        [       ADDR_W-1:0] addr_r;
  flight_t                         sent_r;
  flight_t                         answer_r;
  logic        [CHECK_COUNT_W-1:0] check_count;
  logic                            stop_r;

  logic                            known;
  logic                            active;
  logic                            index_ready;
  logic        [              1:0] index_lane;
  logic                            index_last;
  logic        [         EG_W-1:0] index_word;
  logic        [         XLEN-1:0] index_value;
  logic        [       ADDR_W-1:0] addr;
  logic                            misaligned;
  logic                            room;
  logic                            issue;
  elem_check_t                     checked;

  always_comb begin
    known       = !i_masked || (i_rd_limit[i_entry][OPND_VM] > (elem_r >> 5));
    active      = !i_masked || i_v0[elem_r[ELEM_IDX_W-1:0]];
    index_ready = !i_indexed || (index_count != '0);

    // Index of the element in the head EG, zero-extended
    index_lane  = 2'(elem_r << i_index_eew);
    index_last  = (({1'b0, index_lane} + (3'd1 << i_index_eew)) == 3'd4);
    index_word  = index_head >> (8 * int'(index_lane));
    case (i_index_eew)
      2'd0:    index_value = XLEN'(index_word[7:0]);
      2'd1:    index_value = XLEN'(index_word[15:0]);
      default: index_value = index_word;
    endcase

    addr = i_indexed ? (i_base + index_value) : addr_r;
    case (i_eew)
      2'd1:    misaligned = addr[0];
      2'd2:    misaligned = |addr[1:0];
      default: misaligned = 1'b0;
    endcase

    room = 32'(check_count) + 32'(sent_r.valid) + 32'(answer_r.valid) < CHECK_DEPTH + 32'(i_pop);
    issue = i_run && !stop_r && (elem_r < i_vl) && known && index_ready && room;
    o_pmp_req = issue && active && !misaligned && i_check_each;
    index_pop = issue && i_indexed && index_last;
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      elem_r <= VL_W'(i_vstart);
      addr_r <= i_first_addr;
    end else if (issue) begin
      elem_r <= elem_r + VL_W'(32'd1);
      addr_r <= addr_r + i_stride;
    end
  end

  // ===========================================================================
  // Check stages and checked queue
  // ===========================================================================

  // The PMP request leaves a flip-flop of the address stage and its answer is
  // registered there, so the answer meets its element two cycles after issue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sent_r.valid   <= 1'b0;
      answer_r.valid <= 1'b0;
      stop_r         <= 1'b0;
    end else begin
      sent_r.valid   <= issue;
      answer_r.valid <= sent_r.valid;
      if ((issue && active && misaligned)
          || (answer_r.valid && answer_r.elem.active && !checked.allowed)) begin
        stop_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    sent_r.elem.active     <= active;
    sent_r.elem.misaligned <= misaligned;
    sent_r.elem.allowed    <= !o_pmp_req;
    sent_r.elem.addr       <= addr;
    answer_r.elem          <= sent_r.elem;
  end

  always_comb begin
    checked         = answer_r.elem;
    checked.allowed = answer_r.elem.allowed || i_pmp_allow;
  end

  chv_lsu_queue #(
    .WIDTH($bits(elem_check_t)),
    .DEPTH(CHECK_DEPTH)
  ) u_check_queue (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (i_clear),
    .i_push     (answer_r.valid),
    .i_push_data(checked),
    .i_pop      (i_pop),
    .o_head     (o_head),
    .o_next     (o_next),
    .o_count    (check_count)
  );

  assign o_pmp_addr = addr;
  assign o_count    = check_count;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Assertions are not design logic
  // verilator coverage_off
`ifndef SYNTHESIS
  chv_lsu_check_elem_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_run |-> (elem_r <= i_vl) || (elem_r == VL_W'(i_vstart)));

  chv_lsu_check_index_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    index_req_r |-> i_indexed && (i_rd_limit[i_entry][OPND_VS2] > {1'b0, index_addr_r}));

  chv_lsu_check_index_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    index_pend_r |-> (32'(index_count) - 32'(index_pop) < INDEX_DEPTH));

  chv_lsu_check_answer_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (answer_r.valid && !answer_r.elem.allowed) |-> $past(
      o_pmp_req, 2
  ));
`endif
  // verilator coverage_on

endmodule
