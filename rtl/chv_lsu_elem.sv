// =============================================================================
// chv_lsu_elem.sv : strided and indexed element walker
// =============================================================================

module chv_lsu_elem
  import chv_pkg::*;
  import chv_lsu_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Streaming access
  input logic                 i_stream_valid,
  input logic                 i_stream_elem,
  input logic [WIN_IDX_W-1:0] i_stream_entry,
  input logic                 i_stream_store,
  input logic                 i_stream_indexed,
  input logic                 i_stream_masked,
  input logic [          1:0] i_stream_eew,
  input logic [          1:0] i_stream_index_eew,
  input logic [          4:0] i_stream_vd,
  input logic [          4:0] i_stream_vs2,
  input logic [     XLEN-1:0] i_stream_base,
  input logic [     XLEN-1:0] i_stream_stride,
  input logic [   ADDR_W-1:0] i_stream_first_addr,
  input logic [ VSTART_W-1:0] i_stream_vstart,
  input logic [     VL_W-1:0] i_stream_vl,
  input logic                 i_stream_check_each,
  input logic                 i_stream_trap_free_due,

  // Next strided or indexed access, checked and waiting
  input logic         i_next_valid,
  input elem_access_t i_next,

  // Sequencer state
  input logic [WIN_DEPTH-1:0][NUM_SRC-1:0][EG_LIMIT_W-1:0] i_rd_limit,
  input logic [WIN_DEPTH-1:0]                              i_may_write,
  input logic [WIN_DEPTH-1:0]                              i_may_read,
  input logic [WIN_DEPTH-1:0]                              i_flush_mask,
  input logic [     VLEN-1:0]                              i_v0,
  input logic                                              i_halt,
  input logic [WIN_IDX_W-1:0]                              i_halt_entry,

  // Token queue state
  input logic i_credit,
  input logic i_credit_token_req,
  input logic i_credit_token_noreq,
  input logic i_credit_idle,
  input logic i_close_wait,

  // Register file reads (slot 1 index, slot 2 store data)
  output vrf_rd_req_t            o_rd_req,
  input  logic                   i_rd_gnt,
  input  logic        [EG_W-1:0] i_index_data,

  // Element PMP checks
  output logic              o_pmp_req,
  output logic [ADDR_W-1:0] o_pmp_addr,
  output logic [       1:0] o_pmp_eew,
  output logic              o_pmp_write,
  input  logic              i_pmp_allow,

  // Token out
  output logic                   o_advance,
  output logic                   o_tail,
  output logic                   o_tail_trap,
  output logic                   o_tail_halt,
  output logic                   o_requested,
  output logic   [   ADDR_W-3:0] o_word_addr,
  output logic   [          3:0] o_be,
  output logic   [EG_ADDR_W-1:0] o_eg_addr,
  output logic   [          1:0] o_eg_lane,
  output logic   [          1:0] o_mem_lane,
  output logic                   o_read,
  output logic                   o_release,
  output cause_e                 o_cause,
  output logic   [     XLEN-1:0] o_tval,
  output logic   [ VSTART_W-1:0] o_vstart,
  output logic                   o_wrote,

  // Events
  output logic o_trap_free
);

  localparam int unsigned ELEM_BYTE_W = VL_W + 2;

  // ===========================================================================
  // Walker state
  // ===========================================================================

  logic                 init_r;
  logic [     VL_W-1:0] elem_r;
  logic                 store_valid_r;
  logic [EG_ADDR_W-1:0] store_eg_r;
  logic                 wrote_r;
  logic                 stepped_r;
  logic                 store_req_r;
  logic [EG_ADDR_W-1:0] store_addr_r;

  logic                            run;
  logic                            clear;
  logic                            halting;
  logic                            may_close;
  logic                            go;
  logic                            at_end;
  elem_check_t                     head;
  // Only the flags of the next element are looked at
  /* verilator lint_off UNUSEDSIGNAL */
  elem_check_t                     next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [CHECK_COUNT_W-1:0] check_count;
  logic                            head_valid;
  logic                            head_bad;
  logic                            next_bad;
  logic                            pop;
  logic        [  ELEM_BYTE_W-1:0] data_byte;
  logic        [    EG_ADDR_W-1:0] data_eg;
  logic                            needs_read;
  logic                            read_ready;
  logic                            store_read;
  logic        [              3:0] elem_mask;

  always_comb begin
    run = i_stream_valid && i_stream_elem && !i_flush_mask[i_stream_entry];

    // A resolved load steps its checked elements before it may write, but
    // closes only with the permission
    may_close = i_may_write[i_stream_entry];
    go        = run && init_r && !i_close_wait && i_credit
                && (i_may_write[i_stream_entry] || (!i_stream_store && i_may_read[i_stream_entry]));
    at_end = (elem_r >= i_stream_vl);

    // Once every element is stepped the access completes instead of halting
    halting = run && init_r && !at_end && i_halt && (i_halt_entry == i_stream_entry);

    head_valid = (check_count != '0);
    head_bad   = head.misaligned || !head.allowed;
    next_bad   = next.misaligned || !next.allowed;
    elem_mask  = 4'((5'd1 << (5'd1 << i_stream_eew)) - 5'd1);

    // Data EG of the element, read once for the run of elements it holds
    data_byte  = ELEM_BYTE_W'(elem_r) << i_stream_eew;
    data_eg    = {i_stream_vd, 2'b00} + EG_ADDR_W'(data_byte >> 2);
    needs_read = i_stream_store && !(store_valid_r && (store_eg_r == data_eg));
    read_ready = (i_rd_limit[i_stream_entry][OPND_VS3] > {1'b0, data_eg});
  end

  // ===========================================================================
  // Address and check pipeline
  // ===========================================================================

  logic                 index_req;
  logic                 checked;
  logic                 keep;
  logic                 trap_free_sent_r;
  logic [EG_ADDR_W-1:0] index_addr;

  assign clear = !run || o_release;
  assign pop   = o_advance && !o_tail;

  elem_access_t                 current;
  logic                         store_nxt;
  logic         [WIN_IDX_W-1:0] index_entry;

  always_comb begin
    current.entry      = i_stream_entry;
    current.store      = i_stream_store;
    current.indexed    = i_stream_indexed;
    current.masked     = i_stream_masked;
    current.eew        = i_stream_eew;
    current.index_eew  = i_stream_index_eew;
    current.vs2        = i_stream_vs2;
    current.base       = i_stream_base;
    current.stride     = i_stream_stride;
    current.first_addr = i_stream_first_addr;
    current.vstart     = i_stream_vstart;
    current.vl         = i_stream_vl;
    current.check_each = i_stream_check_each;
  end

  chv_lsu_check u_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_clear      (clear),
    .i_release    (o_release),
    .i_start      (run && !init_r),
    .i_run        (run),
    .i_current    (current),
    .i_next_valid (i_next_valid),
    .i_next       (i_next),
    .i_store_read (store_nxt),
    .i_rd_limit   (i_rd_limit),
    .i_v0         (i_v0),
    .o_index_req  (index_req),
    .o_index_entry(index_entry),
    .o_index_addr (index_addr),
    .i_rd_gnt     (i_rd_gnt),
    .i_index_data (i_index_data),
    .o_pmp_req    (o_pmp_req),
    .o_pmp_addr   (o_pmp_addr),
    .o_pmp_eew    (o_pmp_eew),
    .o_pmp_write  (o_pmp_write),
    .i_pmp_allow  (i_pmp_allow),
    .i_pop        (pop),
    .o_head       (head),
    .o_next       (next),
    .o_count      (check_count),
    .o_checked    (checked),
    .o_keep       (keep)
  );


  // ===========================================================================
  // Step decision
  // ===========================================================================

  always_comb begin
    o_advance   = 1'b0;
    o_tail      = 1'b0;
    o_tail_trap = 1'b0;
    o_tail_halt = 1'b0;
    o_requested = 1'b0;
    o_read      = 1'b0;
    store_read  = 1'b0;

    if (halting) begin
      if (!i_close_wait && i_credit && (i_may_write[i_stream_entry] || !wrote_r)) begin
        o_advance   = 1'b1;
        o_tail      = 1'b1;
        o_tail_halt = 1'b1;
      end
    end else if (at_end) begin
      if (go && may_close) begin
        o_advance = 1'b1;
        o_tail    = 1'b1;
      end
    end else if (run && init_r && head_valid) begin
      if (!head.active) begin
        o_advance = go;
      end else if (head_bad) begin
        o_advance   = go && may_close;
        o_tail      = 1'b1;
        o_tail_trap = 1'b1;
      end else if (!needs_read) begin
        o_advance   = go;
        o_requested = go;
      end else begin
        store_read  = store_req_r;
        o_advance   = store_req_r && i_rd_gnt;
        o_requested = 1'b1;
        o_read      = 1'b1;
      end
    end
  end

  // An access checked element by element is trap-free once every element has
  // passed, which is before the walker steps the last ones
  assign o_trap_free = run && init_r && i_stream_trap_free_due && checked && !trap_free_sent_r;

  assign o_release = o_advance && o_tail;

  // ===========================================================================
  // Store data reads
  // ===========================================================================

  // Requests leave flip-flops. Each cycle the request of the present element
  // and that of the next one are worked out, and the grant and step choose.
  // Both elements come from the checked queue, so they are known to pass.
  logic [1:0]                ahead_base;
  logic [1:0]                ahead_limit;
  logic [1:0][EG_ADDR_W-1:0] ahead_data_eg;
  logic                      now_needs;
  logic                      next_needs_after_read;
  logic                      next_needs_after_step;
  logic                      store_now;
  logic                      store_after_read;
  logic                      store_after_step;
  logic                      request_stop;

  always_comb begin
    for (int unsigned ahead = 0; ahead < 2; ahead++) begin
      logic [       VL_W-1:0] ahead_elem;
      logic [ELEM_BYTE_W-1:0] ahead_data_byte;

      ahead_elem           = elem_r + VL_W'(ahead);
      ahead_data_byte      = ELEM_BYTE_W'(ahead_elem) << i_stream_eew;
      ahead_data_eg[ahead] = {i_stream_vd, 2'b00} + EG_ADDR_W'(ahead_data_byte >> 2);
      ahead_limit[ahead]   = (i_rd_limit[i_stream_entry][OPND_VS3] > {1'b0, ahead_data_eg[ahead]});
    end
    // The queue may hold elements of the next access behind the last one
    ahead_base[0] = !at_end && head_valid && head.active && !head_bad;
    ahead_base[1] = (elem_r + VL_W'(32'd1) < i_stream_vl) && (32'(check_count) > 1) && next.active
                    && !next_bad;

    now_needs             = i_stream_store && !(store_valid_r && (store_eg_r == ahead_data_eg[0]));
    next_needs_after_read = i_stream_store && (data_eg != ahead_data_eg[1]);
    next_needs_after_step = i_stream_store && !(store_valid_r && (store_eg_r == ahead_data_eg[1]));

    store_now = ahead_base[0] && now_needs && ahead_limit[0] && i_credit_idle;
    store_after_read = ahead_base[1] && next_needs_after_read && ahead_limit[1]
                       && i_credit_token_req;
    store_after_step = ahead_base[1] && next_needs_after_step && ahead_limit[1]
                       && (o_requested ? i_credit_token_req : i_credit_token_noreq);

    request_stop = !run || !init_r || o_release || i_close_wait || !i_may_write[i_stream_entry]
                   || (i_halt && (i_halt_entry == i_stream_entry));
    if (request_stop) begin
      store_nxt = 1'b0;
    end else if (store_read && o_advance) begin
      store_nxt = store_after_read;
    end else if (o_advance) begin
      store_nxt = store_after_step;
    end else begin
      store_nxt = store_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_req_r <= 1'b0;
    end else begin
      store_req_r <= store_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    store_addr_r <= o_advance ? ahead_data_eg[1] : ahead_data_eg[0];
  end

  always_comb begin
    o_rd_req               = '0;
    o_rd_req.valid         = index_req || store_req_r;
    o_rd_req.entry         = index_req ? index_entry : i_stream_entry;
    o_rd_req.slot_valid[1] = index_req;
    o_rd_req.slot_valid[2] = store_req_r;
    o_rd_req.addr[1]       = index_addr;
    o_rd_req.addr[2]       = store_addr_r;
  end

  // ===========================================================================
  // Walker registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      init_r           <= i_rst_n && keep;
      store_valid_r    <= 1'b0;
      wrote_r          <= 1'b0;
      stepped_r        <= 1'b0;
      trap_free_sent_r <= 1'b0;
    end else begin
      init_r <= 1'b1;
      if (o_trap_free) begin
        trap_free_sent_r <= 1'b1;
      end
      if (store_read && i_rd_gnt) begin
        store_valid_r <= 1'b1;
      end
      // Masked-off elements count as done once the access may write, also
      // those a load stepped ahead of the permission, so that a halt
      // restarts past them
      if (pop) begin
        stepped_r <= 1'b1;
      end
      if ((pop && head.active) || ((pop || stepped_r) && i_may_write[i_stream_entry])) begin
        wrote_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (keep) begin
      elem_r <= VL_W'(i_next.vstart);
    end else if (run && !init_r) begin
      elem_r <= VL_W'(i_stream_vstart);
    end else if (pop) begin
      elem_r <= elem_r + VL_W'(32'd1);
    end
    if (store_read && i_rd_gnt) begin
      store_eg_r <= data_eg;
    end
  end

  // ===========================================================================
  // Token fields
  // ===========================================================================

  always_comb begin
    o_word_addr = head.addr[ADDR_W-1:2];
    o_be        = o_requested ? (elem_mask << head.addr[1:0]) : 4'b0000;
    o_eg_addr   = data_eg;
    o_eg_lane   = data_byte[1:0];
    o_mem_lane  = head.addr[1:0];
    o_tval      = head.addr;
    o_vstart    = elem_r[VSTART_W-1:0];
    o_wrote     = wrote_r;
    if (head.misaligned) begin
      o_cause = i_stream_store ? CAUSE_STORE_MISALIGN : CAUSE_LOAD_MISALIGN;
    end else begin
      o_cause = i_stream_store ? CAUSE_STORE_FAULT : CAUSE_LOAD_FAULT;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Assertions are not design logic
  // verilator coverage_off
`ifndef SYNTHESIS
  chv_lsu_elem_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (run && init_r) |-> (elem_r <= i_stream_vl) || (elem_r == VL_W'(i_stream_vstart)));

  chv_lsu_elem_one_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (index_req && store_req_r) |-> (index_entry == i_stream_entry));

  chv_lsu_elem_step_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> head_valid);

  chv_lsu_elem_request_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_advance && o_requested) |-> head.active && !head.misaligned && (o_be != 4'b0000));

  chv_lsu_elem_close_may_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_advance && (o_tail || i_stream_store)) |-> i_may_write[i_stream_entry] || o_tail_halt);

  chv_lsu_elem_request_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_advance && o_requested) |-> head.allowed);

  chv_lsu_elem_read_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (store_req_r && run && !halting) |->
      init_r && !at_end && head_valid && head.active && !head_bad && needs_read && read_ready
      && !i_close_wait && i_credit && i_may_write[i_stream_entry]
      && (o_rd_req.addr[2] == data_eg));
`endif
  // verilator coverage_on

endmodule
