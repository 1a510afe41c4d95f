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
  input logic i_release,
  input logic i_start,
  input logic i_run,

  // Streaming access and the next one
  input elem_access_t i_current,
  input logic         i_next_valid,
  input elem_access_t i_next,
  input logic         i_store_read,

  // Sequencer state
  input logic [WIN_DEPTH-1:0][NUM_SRC-1:0][EG_LIMIT_W-1:0] i_rd_limit,
  input logic [     VLEN-1:0]                              i_v0,

  // Index reads on slot 1
  output logic                 o_index_req,
  output logic [WIN_IDX_W-1:0] o_index_entry,
  output logic [EG_ADDR_W-1:0] o_index_addr,
  input  logic                 i_rd_gnt,
  input  logic [     EG_W-1:0] i_index_data,

  // PMP
  output logic              o_pmp_req,
  output logic [ADDR_W-1:0] o_pmp_addr,
  output logic [       1:0] o_pmp_eew,
  output logic              o_pmp_write,
  input  logic              i_pmp_allow,

  // Checked elements in order
  input  logic                            i_pop,
  output elem_check_t                     o_head,
  output elem_check_t                     o_next,
  output logic        [CHECK_COUNT_W-1:0] o_count,
  output logic                            o_checked,
  output logic                            o_keep
);

  localparam int unsigned ELEM_BYTE_W = VL_W + 2;
  localparam int unsigned INDEX_DEPTH = 3;
  localparam int unsigned INDEX_COUNT_W = $clog2(INDEX_DEPTH + 1);

  // ===========================================================================
  // Access in the pipeline
  // ===========================================================================

  // Once every element of the streaming access is issued, the pipeline goes on
  // with the next strided or indexed access while the walker drains. That
  // access is handed to the streaming slot when the walker releases, and its
  // elements then follow in the queue. If it leaves the address stage in any
  // other way, the pipeline holds what it has prepared as junk behind the last
  // element of the streaming access, until the release clears it.
  logic         started_r;
  logic         ahead_r;
  logic         junk_r;
  // The start address is taken from the access when it starts
  /* verilator lint_off UNUSEDSIGNAL */
  elem_access_t access;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         keep;
  logic         clear_all;

  // The index reader moves on to the next indexed access once the last index
  // EG of the streaming one is read, so that its first indices are on hand
  // when the last element of the streaming one is issued
  logic                         read_next_r;
  logic                         read_junk_r;
  logic         [WIN_IDX_W-1:0] read_next_entry_r;
  logic                         read_next_ok;
  // The reader takes the index fields of its access only
  /* verilator lint_off UNUSEDSIGNAL */
  elem_access_t                 reader;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    access       = ahead_r ? i_next : i_current;
    reader       = (ahead_r || read_next_r) ? i_next : i_current;
    keep         = i_release && ahead_r && !junk_r && i_next_valid;
    clear_all    = i_clear && !keep;
    read_next_ok = i_next_valid && (i_next.entry == read_next_entry_r);
  end

  // ===========================================================================
  // Index reader
  // ===========================================================================

  // Reads the index EGs in order from the one of the first element, up to
  // three ahead of the element address stage
  logic [  ELEM_BYTE_W-1:0] read_byte_r;
  logic                     index_req_r;
  logic                     index_pend_r;
  logic [    WIN_IDX_W-1:0] index_entry_r;
  logic [    EG_ADDR_W-1:0] index_addr_r;
  logic [         EG_W-1:0] index_head;
  // The element address stage takes its indices from the head EG alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic [         EG_W-1:0] index_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [INDEX_COUNT_W-1:0] index_count;
  logic                     index_pop;

  logic                   live;
  logic                   start;
  logic                   start_next;
  logic                   read_switch;
  logic                   read_done;
  logic                   index_granted;
  logic [ELEM_BYTE_W-1:0] read_next_byte;
  logic [ELEM_BYTE_W-1:0] read_end_byte;
  logic [  EG_ADDR_W-1:0] read_next_eg;
  logic                   read_room;
  logic                   index_nxt;

  // A read for the next access waits while the walker reads store data, so
  // that one read bundle never holds two entries
  always_comb begin
    live = i_run && started_r && !junk_r && (!ahead_r || i_next_valid);
    index_granted = index_req_r && i_rd_gnt;
    read_next_byte = read_byte_r + (index_granted ? ELEM_BYTE_W'(32'd4) : '0);
    read_end_byte = ELEM_BYTE_W'(reader.vl) << reader.index_eew;
    read_next_eg = {reader.vs2, 2'b00} + EG_ADDR_W'(read_next_byte >> 2);
    read_room      = 32'(index_count) + 32'(index_pend_r) + 32'(index_granted)
                     < INDEX_DEPTH + 32'(index_pop);
    read_done      = !reader.indexed || (VL_W'(reader.vstart) >= reader.vl)
                     || (read_next_byte >= read_end_byte);
    read_switch    = live && !ahead_r && !read_next_r && !read_junk_r && read_done
                     && !index_granted && i_next_valid && i_next.indexed;
    index_nxt      = live && !(start_next && !read_next_r) && !read_switch && !read_junk_r
                     && reader.indexed && read_room && (!read_next_r || ahead_r || read_next_ok)
                     && (VL_W'(reader.vstart) < reader.vl)
                     && (read_next_byte < read_end_byte)
                     && (i_rd_limit[reader.entry][OPND_VS2] > {1'b0, read_next_eg})
                     && !((ahead_r || read_next_r) && i_store_read);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_all) begin
      index_req_r  <= 1'b0;
      index_pend_r <= 1'b0;
    end else begin
      index_req_r  <= index_nxt;
      index_pend_r <= index_granted;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      read_byte_r <= (ELEM_BYTE_W'(i_current.vstart) << i_current.index_eew) & ~ELEM_BYTE_W'(32'd3);
    end else if (read_switch || (start_next && !read_next_r)) begin
      read_byte_r <= (ELEM_BYTE_W'(i_next.vstart) << i_next.index_eew) & ~ELEM_BYTE_W'(32'd3);
    end else begin
      read_byte_r <= read_next_byte;
    end
    if (read_switch) begin
      read_next_entry_r <= i_next.entry;
    end
    index_entry_r <= reader.entry;
    index_addr_r  <= read_next_eg;
  end

  // The indices read for a next access that leaves the address stage in any
  // other way are junk, and hold off the start of any other next access
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_all) begin
      read_next_r <= 1'b0;
      read_junk_r <= 1'b0;
    end else begin
      if (keep) begin
        read_next_r <= 1'b0;
      end else if (read_switch) begin
        read_next_r <= 1'b1;
      end
      if (read_next_r && !ahead_r && !read_next_ok) begin
        read_junk_r <= 1'b1;
      end
    end
  end

  // Nothing is cut, and only the head is read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [INDEX_DEPTH-1:0][EG_W-1:0] index_slots;
  /* verilator lint_on UNUSEDSIGNAL */

  chv_lsu_queue #(
    .WIDTH(EG_W),
    .DEPTH(INDEX_DEPTH)
  ) u_index_queue (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (clear_all),
    .i_cut      ('0),
    .i_push     (index_pend_r),
    .i_push_data(i_index_data),
    .i_pop      (index_pop),
    .o_head     (index_head),
    .o_next     (index_next),
    .o_slots    (index_slots),
    .o_count    (index_count)
  );

  assign o_index_req   = index_req_r;
  assign o_index_entry = index_entry_r;
  assign o_index_addr  = index_addr_r;

  // ===========================================================================
  // Element address stage
  // ===========================================================================

  // One element a cycle, active or not, while the checked queue has room for
  // it behind the two elements whose answers are on the way. Issue stops at an
  // active element that is misaligned or denied, because the walker traps there.
  // The next access starts once the last element of the streaming one is
  // issued, so the faults of the two accesses are kept apart.
  typedef struct packed {
    logic        valid;
    logic        ahead;
    elem_check_t elem;
  } flight_t;

  logic    [         VL_W-1:0] elem_r;
  logic    [       ADDR_W-1:0] addr_r;
  flight_t                     sent_r;
  flight_t                     answer_r;
  logic    [CHECK_COUNT_W-1:0] check_count;
  logic                        fault_r;
  logic                        ahead_fault_r;
  logic                        bad_issue;
  logic                        bad_answer;
  logic                        pending;

  logic                     issued_all;
  logic                     next_ready;
  logic                     all_checked;
  logic                     known;
  logic                     active;
  logic                     index_ready;
  logic        [       1:0] index_lane;
  logic                     index_last;
  logic        [  EG_W-1:0] index_word;
  logic        [  XLEN-1:0] index_value;
  logic        [ADDR_W-1:0] addr;
  logic                     misaligned;
  logic                     room;
  logic                     issue;
  elem_check_t              checked;

  always_comb begin
    start       = i_start && !started_r;
    issued_all  = (elem_r >= access.vl);
    pending     = (sent_r.valid && !sent_r.ahead) || (answer_r.valid && !answer_r.ahead);
    next_ready  = i_next_valid && !read_junk_r && (!read_next_r || read_next_ok);
    all_checked = live && (ahead_r || issued_all) && !fault_r && !pending;
    start_next  = live && !ahead_r && issued_all && !fault_r && next_ready;
    known       = !access.masked || (i_rd_limit[access.entry][OPND_VM] > (elem_r >> 5));
    active      = !access.masked || i_v0[elem_r[ELEM_IDX_W-1:0]];
    index_ready = !access.indexed || (index_count != '0);

    // Index of the element in the head EG, zero-extended. The head EG is
    // dropped after its last index or after the last element of the access.
    index_lane = 2'(elem_r << access.index_eew);
    index_last  = (({1'b0, index_lane} + (3'd1 << access.index_eew)) == 3'd4)
                  || (elem_r + VL_W'(32'd1) >= access.vl);
    index_word = index_head >> (8 * int'(index_lane));
    case (access.index_eew)
      2'd0:    index_value = XLEN'(index_word[7:0]);
      2'd1:    index_value = XLEN'(index_word[15:0]);
      default: index_value = index_word;
    endcase

    addr = access.indexed ? (access.base + index_value) : addr_r;
    case (access.eew)
      2'd1:    misaligned = addr[0];
      2'd2:    misaligned = |addr[1:0];
      default: misaligned = 1'b0;
    endcase

    room = 32'(check_count) + 32'(sent_r.valid) + 32'(answer_r.valid) < CHECK_DEPTH + 32'(i_pop);
    issue = live && !(ahead_r ? ahead_fault_r : fault_r) && !issued_all && known && index_ready
            && room;
    o_pmp_req = issue && active && !misaligned && access.check_each;
    index_pop = issue && access.indexed && index_last;
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      elem_r <= VL_W'(i_current.vstart);
      addr_r <= i_current.first_addr;
    end else if (start_next) begin
      elem_r <= VL_W'(i_next.vstart);
      addr_r <= i_next.first_addr;
    end else if (issue) begin
      elem_r <= elem_r + VL_W'(32'd1);
      addr_r <= addr_r + access.stride;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_all) begin
      started_r <= 1'b0;
      ahead_r   <= 1'b0;
      junk_r    <= 1'b0;
    end else begin
      if (start) begin
        started_r <= 1'b1;
      end
      if (keep) begin
        ahead_r <= 1'b0;
      end else if (start_next) begin
        ahead_r <= 1'b1;
      end
      if (ahead_r && !i_next_valid && !keep) begin
        junk_r <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Check stages and checked queue
  // ===========================================================================

  // The PMP request leaves a flip-flop of the address stage and its answer is
  // registered there, so the answer meets its element two cycles after issue
  always_comb begin
    bad_issue  = issue && active && misaligned;
    bad_answer = answer_r.valid && answer_r.elem.active && !checked.allowed;
  end

  // Elements on the way belong to the streaming access from the hand-over on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_all) begin
      sent_r.valid   <= 1'b0;
      answer_r.valid <= 1'b0;
      fault_r        <= 1'b0;
      ahead_fault_r  <= 1'b0;
    end else begin
      sent_r.valid   <= issue;
      answer_r.valid <= sent_r.valid;
      if (keep) begin
        fault_r       <= ahead_fault_r || (bad_issue && ahead_r) || (bad_answer && answer_r.ahead);
        ahead_fault_r <= 1'b0;
      end else begin
        if ((bad_issue && !ahead_r) || (bad_answer && !answer_r.ahead)) begin
          fault_r <= 1'b1;
        end
        if ((bad_issue && ahead_r) || (bad_answer && answer_r.ahead)) begin
          ahead_fault_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    sent_r.ahead           <= ahead_r && !keep;
    answer_r.ahead         <= sent_r.ahead && !keep;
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

  // The walker reads the head and the next element only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CHECK_DEPTH-1:0][$bits(elem_check_t)-1:0] check_slots;
  /* verilator lint_on UNUSEDSIGNAL */

  chv_lsu_queue #(
    .WIDTH($bits(elem_check_t)),
    .DEPTH(CHECK_DEPTH)
  ) u_check_queue (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (clear_all),
    .i_cut      ('0),
    .i_push     (answer_r.valid),
    .i_push_data(checked),
    .i_pop      (i_pop),
    .o_head     (o_head),
    .o_next     (o_next),
    .o_slots    (check_slots),
    .o_count    (check_count)
  );

  assign o_pmp_addr  = addr;
  assign o_pmp_eew   = access.eew;
  assign o_pmp_write = access.store;
  assign o_count     = check_count;
  assign o_checked   = all_checked;
  assign o_keep      = keep;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Assertions are not design logic
  // verilator coverage_off
`ifndef SYNTHESIS
  chv_lsu_check_elem_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    live |-> (elem_r <= access.vl) || (elem_r == VL_W'(access.vstart)));

  chv_lsu_check_index_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_all)
    index_req_r |-> (i_rd_limit[index_entry_r][OPND_VS2] > {1'b0, index_addr_r}));

  chv_lsu_check_index_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_all)
    index_pend_r |-> (32'(index_count) - 32'(index_pop) < INDEX_DEPTH));

  chv_lsu_check_answer_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear_all)
    (answer_r.valid && !answer_r.elem.allowed) |-> $past(
      o_pmp_req, 2
  ));

  chv_lsu_check_ahead_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (start_next && !read_next_r) |-> (index_count == '0) && !index_req_r && !index_pend_r);
`endif
  // verilator coverage_on

endmodule
