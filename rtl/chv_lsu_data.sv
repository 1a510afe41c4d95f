// =============================================================================
// chv_lsu_data.sv : load-store word stream and realignment
// =============================================================================

module chv_lsu_data
  import chv_pkg::*;
#(
  localparam int unsigned BYTE_W = 10
) (
  input  logic                                              i_clk,
  input  logic                                              i_rst_n,

  // Streaming access
  input  logic                                              i_stream_valid,
  input  logic [WIN_IDX_W-1:0]                              i_stream_entry,
  input  logic                                              i_stream_store,
  input  logic [4:0]                                        i_stream_vd,
  input  logic                                              i_stream_masked,
  input  logic [1:0]                                        i_stream_eew,
  input  logic [1:0]                                        i_stream_rot,
  input  logic [ADDR_W-3:0]                                 i_stream_word_base,
  input  logic [BYTE_W-1:0]                                 i_stream_start_byte,
  input  logic [BYTE_W-1:0]                                 i_stream_end_byte,
  input  logic [BYTE_W-1:0]                                 i_check_byte,
  input  logic                                              i_check_final,
  input  logic                                              i_check_fault,
  input  cause_e                                            i_fault_cause,
  input  logic [XLEN-1:0]                                   i_fault_tval,
  input  logic [VSTART_W-1:0]                               i_fault_vstart,
  output logic                                              o_release,

  // Sequencer state
  input  logic [WIN_DEPTH-1:0][NUM_SRC-1:0][EG_LIMIT_W-1:0] i_rd_limit,
  input  logic [WIN_DEPTH-1:0][EG_LIMIT_W-1:0]              i_wr_limit,
  input  logic [WIN_DEPTH-1:0]                              i_may_write,
  input  logic [WIN_DEPTH-1:0]                              i_flush_mask,
  input  logic [VLEN-1:0]                                   i_v0,

  // Register file
  output vrf_rd_req_t                                       o_rd_req,
  input  logic                                              i_rd_gnt,
  // Store data comes on slot 2 only
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [RD_SLOTS-1:0][EG_W-1:0]                     i_rd_data,
  /* verilator lint_on UNUSEDSIGNAL */
  output vrf_wr_req_t                                       o_wr_req,
  input  logic                                              i_wr_gnt,

  // Memory
  output logic                                              o_mem_req,
  input  logic                                              i_mem_gnt,
  output logic [ADDR_W-1:0]                                 o_mem_addr,
  output logic                                              o_mem_we,
  output logic [3:0]                                        o_mem_be,
  output logic [31:0]                                       o_mem_wdata,
  input  logic                                              i_mem_rvalid,
  input  logic [31:0]                                       i_mem_rdata,
  input  logic                                              i_mem_err,

  // Events and status
  output logic                                              o_done,
  output logic [WIN_IDX_W-1:0]                              o_done_entry,
  output logic                                              o_trap,
  output logic [WIN_IDX_W-1:0]                              o_trap_entry,
  output cause_e                                            o_trap_cause,
  output logic [XLEN-1:0]                                   o_trap_tval,
  output logic [VSTART_W-1:0]                               o_trap_vstart,
  output logic                                              o_bus_err,
  output logic [ADDR_W-1:0]                                 o_bus_err_addr,
  output logic                                              o_busy
);

  // ===========================================================================
  // Parameters and types
  // ===========================================================================

  localparam int unsigned STEP_W     = 6;
  localparam int unsigned REQ_DEPTH  = MEM_RESP_DEPTH;
  localparam int unsigned STEP_DEPTH = 8;
  localparam int unsigned WORD_W     = ADDR_W - 2;
  localparam int unsigned OUTST_W    = $clog2(MEM_OUTSTANDING + 1);

  typedef enum logic [1:0] {
    TOKEN_WORD,
    TOKEN_END,
    TOKEN_TRAP
  } token_kind_e;

  // One token per word step, in order, plus one closing token for accesses
  // that end without a last word
  typedef struct packed {
    token_kind_e          kind;
    logic [WIN_IDX_W-1:0] entry;
    logic                 store;
    logic                 requested;
    logic                 first;
    logic                 last;
    logic [1:0]           rot;
    logic [3:0]           be;
    logic [EG_ADDR_W-1:0] eg_addr;
    logic [WORD_W-1:0]    word_addr;
  } step_token_t;

  typedef struct packed {
    logic [WIN_IDX_W-1:0] entry;
    logic [WORD_W-1:0]    word_addr;
    logic                 we;
    logic [3:0]           be;
    logic [31:0]          wdata;
  } mem_req_t;

  typedef struct packed {
    logic        err;
    logic [31:0] rdata;
  } mem_resp_t;

  localparam int unsigned REQ_COUNT_W  = $clog2(REQ_DEPTH + 1);
  localparam int unsigned STEP_COUNT_W = $clog2(STEP_DEPTH + 1);
  localparam int unsigned RESP_COUNT_W = $clog2(MEM_RESP_DEPTH + 1);

  // ===========================================================================
  // Word walker
  // ===========================================================================

  logic [STEP_W-1:0]        step_count_r;
  logic                     trap_wait_r;

  logic                     p_valid_r;
  step_token_t              p_token_r;
  logic                     p_read_r;

  logic [REQ_COUNT_W-1:0]   req_count;
  logic [STEP_COUNT_W-1:0]  step_fifo_count;

  logic                     rot_nonzero;
  logic [STEP_W-1:0]        step;
  logic [BYTE_W-1:0]        step_byte;
  logic [BYTE_W-1:0]        step_top;
  logic [BYTE_W-1:0]        last_step;
  logic                     tail;
  logic                     covered;
  logic                     is_last;
  logic [3:0]               lane_en;
  logic [BYTE_W-1:0]        high_byte;
  logic [BYTE_W-1:0]        high_elem;
  logic                     mask_ready;
  logic                     needs_read;
  logic [EG_ADDR_W-1:0]     read_addr;
  logic                     read_ready;
  logic                     credit;
  logic                     go;
  logic                     word_ready;
  logic                     advance;

  always_comb begin
    rot_nonzero = (i_stream_rot != 2'd0);
    step        = STEP_W'(i_stream_start_byte >> 2) + step_count_r;
    step_byte   = BYTE_W'(step) << 2;
    step_top    = step_byte + BYTE_W'(32'd4) - BYTE_W'(i_stream_rot);
    last_step   = ((i_check_byte - BYTE_W'(32'd1)) >> 2) + BYTE_W'(rot_nonzero);

    // Word steps run until the checked bound; a fault bound adds a trap token
    tail    = i_check_final
              && ((i_check_byte <= i_stream_start_byte) || (BYTE_W'(step) > last_step));
    covered = i_check_final
              || (i_check_byte >= ((step_top < i_stream_end_byte) ? step_top : i_stream_end_byte));
    is_last = i_check_final && !i_check_fault && (BYTE_W'(step) == last_step);

    // Byte enables: inside [start, checked bound) and mask bit set
    for (int lane = 0; lane < 4; lane++) begin
      logic [BYTE_W:0] lane_byte;
      logic [ELEM_IDX_W-1:0] lane_elem;
      lane_byte     = {1'b0, step_byte} + (BYTE_W + 1)'(unsigned'(lane)) - (BYTE_W + 1)'(i_stream_rot);
      lane_elem     = ELEM_IDX_W'(lane_byte >> i_stream_eew);
      lane_en[lane] = !lane_byte[BYTE_W]
                      && (lane_byte[BYTE_W-1:0] >= i_stream_start_byte)
                      && (lane_byte[BYTE_W-1:0] < i_check_byte)
                      && (!i_stream_masked || i_v0[lane_elem]);
    end

    // Mask word of the highest byte the step can enable
    high_byte  = step_top - BYTE_W'(32'd1);
    if (high_byte >= i_check_byte) begin
      high_byte = i_check_byte - BYTE_W'(32'd1);
    end
    high_elem  = high_byte >> i_stream_eew;
    mask_ready = !i_stream_masked
                 || (i_rd_limit[i_stream_entry][OPND_VM] > EG_LIMIT_W'(high_elem >> 5));

    // Stores read the group's EG at the step index, the previous one is held
    needs_read = i_stream_store && (step_byte < i_stream_end_byte);
    read_addr  = {i_stream_vd, 2'b00} + EG_ADDR_W'(step);
    read_ready = (i_rd_limit[i_stream_entry][OPND_VS3] > {1'b0, read_addr});

    credit = (32'(req_count) + 32'(p_valid_r && p_token_r.requested) < REQ_DEPTH)
             && (32'(step_fifo_count) + 32'(p_valid_r) < STEP_DEPTH);

    go         = i_stream_valid && !trap_wait_r && i_may_write[i_stream_entry]
                 && !i_flush_mask[i_stream_entry] && credit;
    word_ready = go && !tail && covered && mask_ready && (!needs_read || read_ready);
  end

  // Kept apart from the request logic above, which must not depend on the grant
  assign advance = (go && tail) || (word_ready && (!needs_read || i_rd_gnt));

  assign o_release = advance && (tail || is_last);

  always_comb begin
    o_rd_req                = '0;
    o_rd_req.valid          = word_ready && needs_read;
    o_rd_req.entry          = i_stream_entry;
    o_rd_req.slot_valid[2]  = 1'b1;
    o_rd_req.addr[2]        = read_addr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_count_r <= '0;
    end else if (o_release || (i_stream_valid && i_flush_mask[i_stream_entry])) begin
      step_count_r <= '0;
    end else if (advance) begin
      step_count_r <= step_count_r + STEP_W'(32'd1);
    end
  end

  // ===========================================================================
  // Token stage
  // ===========================================================================

  logic                     trap_pop;
  cause_e                   trap_cause_r;
  logic [XLEN-1:0]          trap_tval_r;
  logic [VSTART_W-1:0]      trap_vstart_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_valid_r   <= 1'b0;
      trap_wait_r <= 1'b0;
    end else begin
      p_valid_r <= advance;
      if (advance && tail && i_check_fault) begin
        trap_wait_r <= 1'b1;
      end else if (trap_pop) begin
        trap_wait_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      p_token_r.kind      <= !tail ? TOKEN_WORD : (i_check_fault ? TOKEN_TRAP : TOKEN_END);
      p_token_r.entry     <= i_stream_entry;
      p_token_r.store     <= i_stream_store;
      p_token_r.requested <= !tail && (lane_en != 4'b0000);
      p_token_r.first     <= (step_count_r == '0);
      p_token_r.last      <= is_last;
      p_token_r.rot       <= i_stream_rot;
      p_token_r.be        <= tail ? 4'b0000 : lane_en;
      p_token_r.eg_addr   <= {i_stream_vd, 2'b00} + EG_ADDR_W'(step) - EG_ADDR_W'(rot_nonzero);
      p_token_r.word_addr <= i_stream_word_base + WORD_W'(step);
      p_read_r            <= !tail && needs_read;
    end
    if (advance && tail) begin
      trap_cause_r  <= i_fault_cause;
      trap_tval_r   <= i_fault_tval;
      trap_vstart_r <= i_fault_vstart;
    end
  end

  // Store word from the EG read last cycle and the one before it
  logic [EG_W-1:0]          store_prev_r;
  logic [EG_W-1:0]          store_eg;
  logic [2*EG_W-1:0]        store_pair;
  logic [31:0]              store_word;

  always_comb begin
    store_eg   = p_read_r ? i_rd_data[2] : '0;
    store_pair = {store_eg, store_prev_r};
    store_word = 32'(store_pair >> (8 * (4 - int'(p_token_r.rot))));
  end

  always_ff @(posedge i_clk) begin
    if (p_valid_r && p_read_r) begin
      store_prev_r <= i_rd_data[2];
    end
  end

  // ===========================================================================
  // Request queue and memory port
  // ===========================================================================

  mem_req_t                 req_push_data;
  mem_req_t                 req_head;
  logic                     req_push;
  logic                     req_pop;
  logic                     req_empty;
  logic                     req_full;
  logic [OUTST_W-1:0]       outstanding_r;
  logic [RESP_COUNT_W-1:0]  resp_count;

  assign req_push                = p_valid_r && p_token_r.requested;
  assign req_push_data.entry     = p_token_r.entry;
  assign req_push_data.word_addr = p_token_r.word_addr;
  assign req_push_data.we        = p_token_r.store;
  assign req_push_data.be        = p_token_r.be;
  assign req_push_data.wdata     = store_word;

  chv_fifo #(
    .WIDTH ($bits(mem_req_t)),
    .DEPTH (REQ_DEPTH)
  ) u_req_fifo (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push      (req_push),
    .i_push_data (req_push_data),
    .i_pop       (req_pop),
    .o_pop_data  (req_head),
    .o_empty     (req_empty),
    .o_full      (req_full),
    .o_count     (req_count)
  );

  // Every granted request has a response place reserved, so responses are never refused
  assign o_mem_req   = !req_empty && i_may_write[req_head.entry]
                       && (32'(outstanding_r) < MEM_OUTSTANDING)
                       && (32'(outstanding_r) + 32'(resp_count) < MEM_RESP_DEPTH);
  assign o_mem_addr  = {req_head.word_addr, 2'b00};
  assign o_mem_we    = req_head.we;
  assign o_mem_be    = req_head.be;
  assign o_mem_wdata = req_head.wdata;
  assign req_pop     = o_mem_req && i_mem_gnt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      case ({req_pop, i_mem_rvalid})
        2'b10:   outstanding_r <= outstanding_r + OUTST_W'(32'd1);
        2'b01:   outstanding_r <= outstanding_r - OUTST_W'(32'd1);
        default: outstanding_r <= outstanding_r;
      endcase
    end
  end

  // ===========================================================================
  // Response buffer and step queue
  // ===========================================================================

  mem_resp_t                resp_push_data;
  mem_resp_t                resp_head;
  logic                     resp_pop;
  logic                     resp_empty;
  logic                     resp_full;

  assign resp_push_data.err   = i_mem_err;
  assign resp_push_data.rdata = i_mem_rdata;

  chv_fifo #(
    .WIDTH ($bits(mem_resp_t)),
    .DEPTH (MEM_RESP_DEPTH)
  ) u_resp_fifo (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push      (i_mem_rvalid),
    .i_push_data (resp_push_data),
    .i_pop       (resp_pop),
    .o_pop_data  (resp_head),
    .o_empty     (resp_empty),
    .o_full      (resp_full),
    .o_count     (resp_count)
  );

  step_token_t              token;
  logic                     step_pop;
  logic                     step_empty;
  logic                     step_full;

  chv_fifo #(
    .WIDTH ($bits(step_token_t)),
    .DEPTH (STEP_DEPTH)
  ) u_step_fifo (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push      (p_valid_r),
    .i_push_data (p_token_r),
    .i_pop       (step_pop),
    .o_pop_data  (token),
    .o_empty     (step_empty),
    .o_full      (step_full),
    .o_count     (step_fifo_count)
  );

  // ===========================================================================
  // Register writer
  // ===========================================================================

  logic                     wr_valid_r;
  logic [WIN_IDX_W-1:0]     wr_entry_r;
  logic [EG_ADDR_W-1:0]     wr_addr_r;
  logic [EG_W-1:0]          wr_data_r;
  logic [EG_W-1:0]          wr_bit_en_r;
  logic                     wr_last_r;

  logic [31:0]              window_data_r;
  logic [3:0]               window_en_r;

  logic                     wr_leaving;
  logic                     wr_free;
  logic                     resp_ok;
  logic                     makes_write;
  logic [31:0]              cur_data;
  logic [3:0]               cur_en;
  logic [2:0]               shift;
  logic [63:0]              pair_data;
  logic [7:0]               pair_en;
  logic [31:0]              eg_data;
  logic [3:0]               eg_en;

  always_comb begin
    o_wr_req        = '0;
    o_wr_req.valid  = wr_valid_r && i_may_write[wr_entry_r]
                      && ({1'b0, wr_addr_r} < i_wr_limit[wr_entry_r]);
    o_wr_req.entry  = wr_entry_r;
    o_wr_req.addr   = wr_addr_r;
    o_wr_req.data   = wr_data_r;
    o_wr_req.bit_en = wr_bit_en_r;
  end

  always_comb begin
    wr_leaving  = o_wr_req.valid && i_wr_gnt;
    wr_free     = !wr_valid_r || wr_leaving;
    resp_ok     = !token.requested || !resp_empty;
    makes_write = (token.kind == TOKEN_WORD) && !token.store
                  && !(token.first && (token.rot != 2'd0));

    step_pop = 1'b0;
    if (!step_empty) begin
      case (token.kind)
        TOKEN_WORD: begin
          if (token.store) begin
            step_pop = resp_ok && (!token.last || !wr_valid_r);
          end else begin
            step_pop = resp_ok && (!makes_write || wr_free);
          end
        end
        TOKEN_END, TOKEN_TRAP: step_pop = !wr_valid_r;
        default:               step_pop = 1'b0;
      endcase
    end
    resp_pop = step_pop && token.requested;
    trap_pop = step_pop && (token.kind == TOKEN_TRAP);

    // Error responses leave the load bytes of the word unwritten
    cur_data = resp_head.rdata;
    cur_en   = (token.requested && !resp_head.err) ? token.be : 4'b0000;

    // Realign: EG bytes start at byte rot of the older word, or at the newer word when aligned
    shift     = (token.rot == 2'd0) ? 3'd4 : {1'b0, token.rot};
    pair_data = {cur_data, window_data_r};
    pair_en   = {cur_en, window_en_r};
    eg_data   = 32'(pair_data >> (8 * int'(shift)));
    eg_en     = 4'(pair_en >> shift);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else if (step_pop && makes_write) begin
      wr_valid_r <= 1'b1;
    end else if (wr_leaving) begin
      wr_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_pop && makes_write) begin
      wr_entry_r <= token.entry;
      wr_addr_r  <= token.eg_addr;
      wr_data_r  <= eg_data;
      for (int unsigned lane = 0; lane < EG_BYTES; lane++) begin
        wr_bit_en_r[8*lane+:8] <= {8{eg_en[lane]}};
      end
      wr_last_r <= token.last;
    end
    if (step_pop && (token.kind == TOKEN_WORD) && !token.store) begin
      window_data_r <= cur_data;
      window_en_r   <= cur_en;
    end
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  always_comb begin
    o_done       = 1'b0;
    o_done_entry = wr_entry_r;
    if (wr_leaving && wr_last_r) begin
      o_done = 1'b1;
    end else if (step_pop && ((token.kind == TOKEN_END) || (token.store && token.last))) begin
      o_done       = 1'b1;
      o_done_entry = token.entry;
    end
  end

  assign o_trap         = trap_pop;
  assign o_trap_entry   = token.entry;
  assign o_trap_cause   = trap_cause_r;
  assign o_trap_tval    = trap_tval_r;
  assign o_trap_vstart  = trap_vstart_r;

  assign o_bus_err      = resp_pop && resp_head.err;
  assign o_bus_err_addr = {token.word_addr, 2'b00};

  assign o_busy = p_valid_r || !req_empty || !step_empty || !resp_empty
                  || (outstanding_r != '0) || wr_valid_r || trap_wait_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  chv_lsu_req_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_mem_req && !i_mem_gnt) |=>
      o_mem_req && $stable(o_mem_addr) && $stable(o_mem_we) && $stable(o_mem_be)
      && $stable(o_mem_wdata));

  chv_lsu_outstanding_max : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(outstanding_r) <= MEM_OUTSTANDING);

  chv_lsu_req_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_push |-> !req_full);

  chv_lsu_resp_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mem_rvalid |-> !resp_full);

  chv_lsu_resp_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mem_rvalid |-> (outstanding_r != '0));

  chv_lsu_req_may_write : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_req |-> i_may_write[req_head.entry]);

  chv_lsu_write_may_write : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req.valid |-> i_may_write[o_wr_req.entry]);

  chv_lsu_token_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p_valid_r |-> !step_full);

  chv_lsu_trap_drained : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_trap |-> !wr_valid_r && (outstanding_r == '0) && req_empty);

  chv_lsu_no_flush_in_flight : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !req_empty |-> !i_flush_mask[req_head.entry]);

  // One write per EG and instruction
  logic [WIN_DEPTH-1:0][NUM_EGS-1:0] written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else begin
      if (wr_leaving) begin
        written_r[wr_entry_r][wr_addr_r] <= 1'b1;
      end
      for (int unsigned entry = 0; entry < WIN_DEPTH; entry++) begin
        if (i_flush_mask[entry] || (o_done && (32'(o_done_entry) == entry))
            || (o_trap && (32'(o_trap_entry) == entry))) begin
          written_r[entry] <= '0;
        end
      end
    end
  end

  chv_lsu_one_write_per_eg : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_leaving |-> !written_r[wr_entry_r][wr_addr_r]);
`endif

endmodule
