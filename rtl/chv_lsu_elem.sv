// =============================================================================
// chv_lsu_elem.sv : strided and indexed element walker
// =============================================================================

module chv_lsu_elem
  import chv_pkg::*;
(
  input  logic                                              i_clk,
  input  logic                                              i_rst_n,

  // Streaming access
  input  logic                                              i_stream_valid,
  input  logic                                              i_stream_elem,
  input  logic [WIN_IDX_W-1:0]                              i_stream_entry,
  input  logic                                              i_stream_store,
  input  logic                                              i_stream_indexed,
  input  logic                                              i_stream_masked,
  input  logic [1:0]                                        i_stream_eew,
  input  logic [1:0]                                        i_stream_index_eew,
  input  logic [4:0]                                        i_stream_vd,
  input  logic [4:0]                                        i_stream_vs2,
  input  logic [XLEN-1:0]                                   i_stream_base,
  input  logic [XLEN-1:0]                                   i_stream_stride,
  input  logic [ADDR_W-1:0]                                 i_stream_first_addr,
  input  logic [VSTART_W-1:0]                               i_stream_vstart,
  input  logic [VL_W-1:0]                                   i_stream_vl,
  input  logic                                              i_stream_check_each,
  input  logic                                              i_stream_trap_free_due,

  // Sequencer state
  input  logic [WIN_DEPTH-1:0][NUM_SRC-1:0][EG_LIMIT_W-1:0] i_rd_limit,
  input  logic [WIN_DEPTH-1:0]                              i_may_write,
  input  logic [WIN_DEPTH-1:0]                              i_flush_mask,
  input  logic [VLEN-1:0]                                   i_v0,
  input  logic                                              i_halt,
  input  logic [WIN_IDX_W-1:0]                              i_halt_entry,

  // Token queue state
  input  logic                                              i_credit,
  input  logic                                              i_credit_token_req,
  input  logic                                              i_credit_token_noreq,
  input  logic                                              i_credit_idle,
  input  logic                                              i_close_wait,

  // Register file reads (slot 1 index, slot 2 store data)
  output vrf_rd_req_t                                       o_rd_req,
  input  logic                                              i_rd_gnt,
  input  logic [EG_W-1:0]                                   i_index_data,

  // Element PMP checks
  output logic                                              o_pmp_req,
  output logic [ADDR_W-1:0]                                 o_pmp_addr,
  input  logic                                              i_pmp_allow,

  // Token out
  output logic                                              o_advance,
  output logic                                              o_tail,
  output logic                                              o_tail_trap,
  output logic                                              o_tail_halt,
  output logic                                              o_requested,
  output logic [ADDR_W-3:0]                                 o_word_addr,
  output logic [3:0]                                        o_be,
  output logic [EG_ADDR_W-1:0]                              o_eg_addr,
  output logic [1:0]                                        o_eg_lane,
  output logic [1:0]                                        o_mem_lane,
  output logic                                              o_read,
  output logic                                              o_release,
  output cause_e                                            o_cause,
  output logic [XLEN-1:0]                                   o_tval,
  output logic [VSTART_W-1:0]                               o_vstart,
  output logic                                              o_wrote,

  // Events
  output logic                                              o_trap_free
);

  localparam int unsigned ELEM_BYTE_W = VL_W + 2;

  // ===========================================================================
  // Walker state
  // ===========================================================================

  logic                   init_r;
  logic [VL_W-1:0]        elem_r;
  logic [ADDR_W-1:0]      addr_r;
  logic                   sent_r;
  logic                   answer_r;
  logic                   checked_r;
  logic                   denied_r;
  logic                   index_valid_r;
  logic                   index_pend_r;
  logic [EG_ADDR_W-1:0]   index_eg_r;
  logic [EG_W-1:0]        index_data_r;
  logic                   store_valid_r;
  logic [EG_ADDR_W-1:0]   store_eg_r;
  logic                   wrote_r;
  logic                   index_req_r;
  logic                   store_req_r;
  logic [EG_ADDR_W-1:0]   index_addr_r;
  logic [EG_ADDR_W-1:0]   store_addr_r;

  logic                   run;
  logic                   halting;
  logic                   go;
  logic                   at_end;
  logic                   mask_known;
  logic                   active;
  logic [ELEM_BYTE_W-1:0] index_byte;
  logic [EG_ADDR_W-1:0]   index_eg;
  logic                   index_ready;
  logic [EG_W-1:0]        index_word;
  logic [XLEN-1:0]        index_value;
  logic [ADDR_W-1:0]      addr;
  logic                   misaligned;
  logic [ELEM_BYTE_W-1:0] data_byte;
  logic [EG_ADDR_W-1:0]   data_eg;
  logic                   needs_read;
  logic                   read_ready;
  logic                   passed;
  logic                   denied;
  logic                   index_read;
  logic                   store_read;
  logic [3:0]             elem_mask;

  always_comb begin
    run     = i_stream_valid && i_stream_elem && !i_flush_mask[i_stream_entry];
    go      = run && init_r && !i_close_wait && i_credit && i_may_write[i_stream_entry];
    at_end  = (elem_r >= i_stream_vl);

    // Once every element is stepped the access completes instead of halting
    halting = run && init_r && !at_end && i_halt && (i_halt_entry == i_stream_entry);

    mask_known = !i_stream_masked
                 || (i_rd_limit[i_stream_entry][OPND_VM] > (elem_r >> 5));
    active     = !i_stream_masked || i_v0[elem_r[ELEM_IDX_W-1:0]];

    // Index EG and the zero-extended index value
    index_byte  = ELEM_BYTE_W'(elem_r) << i_stream_index_eew;
    index_eg    = {i_stream_vs2, 2'b00} + EG_ADDR_W'(index_byte >> 2);
    index_ready = index_valid_r && (index_eg_r == index_eg);
    index_word  = index_data_r >> (8 * int'(index_byte[1:0]));
    case (i_stream_index_eew)
      2'd0:    index_value = XLEN'(index_word[7:0]);
      2'd1:    index_value = XLEN'(index_word[15:0]);
      default: index_value = index_word;
    endcase

    addr = i_stream_indexed ? (i_stream_base + index_value) : addr_r;
    case (i_stream_eew)
      2'd1:    misaligned = addr[0];
      2'd2:    misaligned = |addr[1:0];
      default: misaligned = 1'b0;
    endcase
    elem_mask = 4'((5'd1 << (5'd1 << i_stream_eew)) - 5'd1);

    // Data EG of the element, read once for the run of elements it holds
    data_byte  = ELEM_BYTE_W'(elem_r) << i_stream_eew;
    data_eg    = {i_stream_vd, 2'b00} + EG_ADDR_W'(data_byte >> 2);
    needs_read = i_stream_store && !(store_valid_r && (store_eg_r == data_eg));
    read_ready = (i_rd_limit[i_stream_entry][OPND_VS3] > {1'b0, data_eg});

    // The PMP answer is used in the cycle it arrives
    passed = !i_stream_check_each || checked_r || (answer_r && i_pmp_allow);
    denied = denied_r || (answer_r && !i_pmp_allow);
  end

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
    o_pmp_req   = 1'b0;
    index_read  = 1'b0;
    store_read  = 1'b0;
    o_trap_free = 1'b0;

    if (halting) begin
      if (!i_close_wait && i_credit && (i_may_write[i_stream_entry] || !wrote_r)) begin
        o_advance   = 1'b1;
        o_tail      = 1'b1;
        o_tail_halt = 1'b1;
      end
    end else if (at_end) begin
      if (go) begin
        o_advance   = 1'b1;
        o_tail      = 1'b1;
        o_trap_free = i_stream_trap_free_due;
      end
    end else if (run && init_r && mask_known) begin
      if (!active) begin
        o_advance = go;
      end else if (i_stream_indexed && !index_ready) begin
        index_read = index_req_r;
      end else if (misaligned || denied) begin
        o_advance   = go;
        o_tail      = 1'b1;
        o_tail_trap = 1'b1;
      end else if (!passed) begin
        o_pmp_req = !sent_r && !answer_r;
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

  assign o_release = o_advance && o_tail;

  // ===========================================================================
  // Read requests
  // ===========================================================================

  // Requests leave flip-flops. Each cycle the request of the present element
  // and that of the next one are worked out, and the grant and step choose.
  // A store read after a PMP check is raised in the answer cycle, so a denied
  // element lets its granted read go unused and traps.
  logic [1:0]                      ahead_base;
  logic [1:0]                      ahead_index_ready;
  logic [1:0]                      ahead_index;
  logic [1:0]                      ahead_limit;
  logic [1:0]                      ahead_misaligned;
  logic [1:0][EG_ADDR_W-1:0]       ahead_index_eg;
  logic [1:0][EG_ADDR_W-1:0]       ahead_data_eg;
  logic                            now_passed;
  logic                            now_needs;
  logic                            next_needs_after_read;
  logic                            next_needs_after_step;
  logic                            store_now;
  logic                            store_after_read;
  logic                            store_after_step;
  logic                            request_stop;
  logic                            index_nxt;
  logic                            store_nxt;
  logic                            ahead_pick;

  always_comb begin
    for (int ahead = 0; ahead < 2; ahead++) begin
      logic [VL_W-1:0]        ahead_elem;
      logic [ELEM_BYTE_W-1:0] ahead_index_byte;
      logic [ELEM_BYTE_W-1:0] ahead_data_byte;
      logic                   ahead_known;
      logic                   ahead_active;
      logic                   ahead_valid;

      ahead_elem       = elem_r + VL_W'(ahead);
      ahead_known      = !i_stream_masked
                         || (i_rd_limit[i_stream_entry][OPND_VM] > EG_LIMIT_W'(ahead_elem >> 5));
      ahead_active     = !i_stream_masked || i_v0[ahead_elem[ELEM_IDX_W-1:0]];
      ahead_base[ahead] = (ahead_elem < i_stream_vl) && ahead_known && ahead_active;

      ahead_index_byte = ELEM_BYTE_W'(ahead_elem) << i_stream_index_eew;
      ahead_index_eg[ahead] = {i_stream_vs2, 2'b00} + EG_ADDR_W'(ahead_index_byte >> 2);
      ahead_valid      = index_valid_r || ((ahead == 0) && index_pend_r);
      ahead_index_ready[ahead] = !i_stream_indexed
                                 || (ahead_valid && (index_eg_r == ahead_index_eg[ahead]));
      ahead_index[ahead] = i_stream_indexed && !ahead_index_ready[ahead]
                           && (i_rd_limit[i_stream_entry][OPND_VS2]
                               > {1'b0, ahead_index_eg[ahead]});

      ahead_data_byte  = ELEM_BYTE_W'(ahead_elem) << i_stream_eew;
      ahead_data_eg[ahead] = {i_stream_vd, 2'b00} + EG_ADDR_W'(ahead_data_byte >> 2);
      ahead_limit[ahead] = (i_rd_limit[i_stream_entry][OPND_VS3] > {1'b0, ahead_data_eg[ahead]});
    end

    // Only strided accesses without element checks read right after a step
    ahead_misaligned[0] = misaligned;
    case (i_stream_eew)
      2'd1:    ahead_misaligned[1] = addr_r[0] ^ i_stream_stride[0];
      2'd2:    ahead_misaligned[1] = |(addr_r[1:0] + i_stream_stride[1:0]);
      default: ahead_misaligned[1] = 1'b0;
    endcase

    // The present element may pass with the answer due next cycle
    now_passed = !i_stream_check_each || checked_r || (answer_r && i_pmp_allow) || sent_r;
    now_needs  = i_stream_store && !(store_valid_r && (store_eg_r == ahead_data_eg[0]));
    next_needs_after_read = i_stream_store && (data_eg != ahead_data_eg[1]);
    next_needs_after_step = i_stream_store
                            && !(store_valid_r && (store_eg_r == ahead_data_eg[1]));

    store_now        = ahead_base[0] && ahead_index_ready[0] && !ahead_misaligned[0] && !denied
                       && now_passed && now_needs && ahead_limit[0] && i_credit_idle;
    store_after_read = ahead_base[1] && ahead_index_ready[1] && !ahead_misaligned[1]
                       && !i_stream_check_each && next_needs_after_read && ahead_limit[1]
                       && i_credit_token_req;
    store_after_step = ahead_base[1] && ahead_index_ready[1] && !ahead_misaligned[1]
                       && !i_stream_check_each && next_needs_after_step && ahead_limit[1]
                       && (o_requested ? i_credit_token_req : i_credit_token_noreq);

    request_stop = !run || !init_r || o_release || i_close_wait || !i_may_write[i_stream_entry]
                   || (i_halt && (i_halt_entry == i_stream_entry));
    ahead_pick   = o_advance;
    index_nxt    = 1'b0;
    store_nxt    = 1'b0;
    if (request_stop || (index_req_r && i_rd_gnt)) begin
      index_nxt = 1'b0;
      store_nxt = 1'b0;
    end else if (store_read && o_advance) begin
      index_nxt = ahead_base[1] && ahead_index[1];
      store_nxt = store_after_read;
    end else if (o_advance) begin
      index_nxt = ahead_base[1] && ahead_index[1];
      store_nxt = store_after_step;
    end else begin
      index_nxt = ahead_base[0] && ahead_index[0];
      store_nxt = store_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_req_r <= 1'b0;
      store_req_r <= 1'b0;
    end else begin
      index_req_r <= index_nxt;
      store_req_r <= store_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    index_addr_r <= ahead_pick ? ahead_index_eg[1] : ahead_index_eg[0];
    store_addr_r <= ahead_pick ? ahead_data_eg[1] : ahead_data_eg[0];
  end

  always_comb begin
    o_rd_req               = '0;
    o_rd_req.valid         = index_req_r || store_req_r;
    o_rd_req.entry         = i_stream_entry;
    o_rd_req.slot_valid[1] = index_req_r;
    o_rd_req.slot_valid[2] = store_req_r;
    o_rd_req.addr[1]       = index_addr_r;
    o_rd_req.addr[2]       = store_addr_r;
  end

  // ===========================================================================
  // Walker registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r        <= 1'b0;
      sent_r        <= 1'b0;
      answer_r      <= 1'b0;
      checked_r     <= 1'b0;
      denied_r      <= 1'b0;
      index_valid_r <= 1'b0;
      index_pend_r  <= 1'b0;
      store_valid_r <= 1'b0;
      wrote_r       <= 1'b0;
    end else if (!run || o_release) begin
      init_r        <= 1'b0;
      sent_r        <= 1'b0;
      answer_r      <= 1'b0;
      checked_r     <= 1'b0;
      denied_r      <= 1'b0;
      index_valid_r <= 1'b0;
      index_pend_r  <= 1'b0;
      store_valid_r <= 1'b0;
      wrote_r       <= 1'b0;
    end else begin
      init_r   <= 1'b1;
      sent_r   <= o_pmp_req;
      answer_r <= sent_r;
      if (o_advance) begin
        checked_r <= 1'b0;
      end else if (answer_r && i_pmp_allow) begin
        checked_r <= 1'b1;
      end
      if (answer_r && !i_pmp_allow) begin
        denied_r <= 1'b1;
      end
      if (index_read && i_rd_gnt) begin
        index_valid_r <= 1'b0;
        index_pend_r  <= 1'b1;
      end else if (index_pend_r) begin
        index_valid_r <= 1'b1;
        index_pend_r  <= 1'b0;
      end
      if (store_read && i_rd_gnt) begin
        store_valid_r <= 1'b1;
      end
      if (o_advance && o_requested) begin
        wrote_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (run && !init_r) begin
      elem_r <= VL_W'(i_stream_vstart);
      addr_r <= i_stream_first_addr;
    end else if (o_advance && !o_tail) begin
      elem_r <= elem_r + VL_W'(32'd1);
      addr_r <= addr_r + i_stream_stride;
    end
    if (index_read && i_rd_gnt) begin
      index_eg_r <= index_eg;
    end
    if (index_pend_r) begin
      index_data_r <= i_index_data;
    end
    if (store_read && i_rd_gnt) begin
      store_eg_r <= data_eg;
    end
  end

  // ===========================================================================
  // Token fields
  // ===========================================================================

  always_comb begin
    o_word_addr = addr[ADDR_W-1:2];
    o_be        = o_requested ? (elem_mask << addr[1:0]) : 4'b0000;
    o_eg_addr   = data_eg;
    o_eg_lane   = data_byte[1:0];
    o_mem_lane  = addr[1:0];
    o_tval      = addr;
    o_vstart    = elem_r[VSTART_W-1:0];
    o_wrote     = wrote_r;
    if (misaligned) begin
      o_cause = i_stream_store ? CAUSE_STORE_MISALIGN : CAUSE_LOAD_MISALIGN;
    end else begin
      o_cause = i_stream_store ? CAUSE_STORE_FAULT : CAUSE_LOAD_FAULT;
    end
  end

  assign o_pmp_addr        = addr;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  chv_lsu_elem_in_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (run && init_r) |-> (elem_r <= i_stream_vl) || (elem_r == VL_W'(i_stream_vstart)));

  chv_lsu_elem_request_aligned : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_advance && o_requested) |-> !misaligned && (o_be != 4'b0000));

  chv_lsu_elem_request_checked : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_advance && o_requested) |-> passed);

  chv_lsu_elem_read_ready : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (store_req_r && run && !halting) |->
      init_r && !at_end && mask_known && active && (!i_stream_indexed || index_ready)
      && !misaligned && needs_read && read_ready && !i_close_wait && i_credit
      && i_may_write[i_stream_entry] && (o_rd_req.addr[2] == data_eg));

  chv_lsu_elem_index_ready : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (index_req_r && run && !halting) |->
      init_r && !at_end && mask_known && active && i_stream_indexed && !index_ready
      && !index_pend_r && (o_rd_req.addr[1] == index_eg)
      && (i_rd_limit[i_stream_entry][OPND_VS2] > {1'b0, index_eg}));

  chv_lsu_elem_one_check : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pmp_req |-> !sent_r && !answer_r);
`endif

endmodule
