// =============================================================================
// chv_lsu_data.sv : load-store walkers, token stage and memory port
// =============================================================================

module chv_lsu_data
  import chv_pkg::*;
  import chv_lsu_pkg::*;
#(
  localparam int unsigned BYTE_W = 10
) (
  input logic i_clk,
  input logic i_rst_n,

  // Streaming access
  input  logic                         i_stream_valid,
  input  logic         [WIN_IDX_W-1:0] i_stream_entry,
  input  logic                         i_stream_store,
  input  logic         [          4:0] i_stream_vd,
  input  logic                         i_stream_masked,
  input  logic         [          1:0] i_stream_eew,
  input  logic         [          1:0] i_stream_rot,
  input  logic         [   ADDR_W-3:0] i_stream_word_base,
  input  logic         [   BYTE_W-1:0] i_stream_start_byte,
  input  logic         [   BYTE_W-1:0] i_stream_end_byte,
  input  logic                         i_stream_elem,
  input  logic                         i_stream_indexed,
  input  logic         [          1:0] i_stream_index_eew,
  input  logic         [          4:0] i_stream_vs2,
  input  logic         [     XLEN-1:0] i_stream_base,
  input  logic         [     XLEN-1:0] i_stream_stride,
  input  logic         [   ADDR_W-1:0] i_stream_first_addr,
  input  logic         [ VSTART_W-1:0] i_stream_vstart,
  input  logic         [     VL_W-1:0] i_stream_vl,
  input  logic                         i_stream_check_each,
  input  logic                         i_stream_trap_free_due,
  input  logic                         i_next_valid,
  input  elem_access_t                 i_next,
  input  logic         [   BYTE_W-1:0] i_check_byte,
  input  logic                         i_check_final,
  input  logic                         i_check_fault,
  input  cause_e                       i_fault_cause,
  input  logic         [     XLEN-1:0] i_fault_tval,
  input  logic         [ VSTART_W-1:0] i_fault_vstart,
  output logic                         o_release,

  // Sequencer state
  input logic [WIN_DEPTH-1:0][   NUM_SRC-1:0][EG_LIMIT_W-1:0] i_rd_limit,
  input logic [WIN_DEPTH-1:0][EG_LIMIT_W-1:0]                 i_wr_limit,
  input logic [WIN_DEPTH-1:0]                                 i_may_write,
  input logic [WIN_DEPTH-1:0]                                 i_may_read,
  input logic [WIN_DEPTH-1:0]                                 i_flush_mask,
  input logic                                                 i_halt,
  input logic [WIN_IDX_W-1:0]                                 i_halt_entry,
  input logic [     VLEN-1:0]                                 i_v0,

  // Element PMP checks
  output logic              o_elem_pmp_req,
  output logic [ADDR_W-1:0] o_elem_pmp_addr,
  output logic [       1:0] o_elem_pmp_eew,
  output logic              o_elem_pmp_write,
  input  logic              i_pmp_allow,

  // Register file
  output vrf_rd_req_t                          o_rd_req,
  input  logic                                 i_rd_gnt,
  // Slot 0 is never requested
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic        [RD_SLOTS-1:0][EG_W-1:0] i_rd_data,
  /* verilator lint_on UNUSEDSIGNAL */
  output vrf_wr_req_t                          o_wr_req,
  input  logic                                 i_wr_gnt,

  // Memory
  output logic              o_mem_req,
  input  logic              i_mem_gnt,
  output logic [ADDR_W-1:0] o_mem_addr,
  output logic              o_mem_we,
  output logic [       3:0] o_mem_be,
  output logic [      31:0] o_mem_wdata,
  input  logic              i_mem_rvalid,
  input  logic [      31:0] i_mem_rdata,
  input  logic              i_mem_err,

  // Events and status
  output logic                   o_done,
  output logic   [WIN_IDX_W-1:0] o_done_entry,
  output logic                   o_trap,
  output logic   [WIN_IDX_W-1:0] o_trap_entry,
  output cause_e                 o_trap_cause,
  output logic   [     XLEN-1:0] o_trap_tval,
  output logic   [ VSTART_W-1:0] o_trap_vstart,
  output logic                   o_halted,
  output logic   [WIN_IDX_W-1:0] o_halted_entry,
  output logic                   o_halted_wrote,
  output logic   [ VSTART_W-1:0] o_halted_vstart,
  output logic                   o_trap_free,
  output logic                   o_bus_err,
  output logic   [   ADDR_W-1:0] o_bus_err_addr,
  output logic                   o_busy
);

  // ===========================================================================
  // Parameters and types
  // ===========================================================================

  localparam int unsigned STEP_W = 6;
  localparam int unsigned REQ_DEPTH = MEM_RESP_DEPTH;
  localparam int unsigned STEP_DEPTH = 8;
  localparam int unsigned WORD_W = LSU_WORD_W;
  localparam int unsigned REQ_COUNT_W = $clog2(REQ_DEPTH + 1);
  localparam int unsigned STEP_COUNT_W = $clog2(STEP_DEPTH + 1);

  // ===========================================================================
  // Word walker
  // ===========================================================================

  logic [STEP_W-1:0] step_count_r;
  logic              close_wait_r;
  logic              halt_r;
  logic [BYTE_W-1:0] halt_byte_r;
  logic              word_wrote_r;
  logic              word_stepped_r;

  logic        p_valid_r;
  step_token_t p_token_r;
  logic        p_read_r;

  logic [ REQ_COUNT_W-1:0] req_count;
  logic [STEP_COUNT_W-1:0] step_fifo_count;

  logic                                word_run;
  logic                                halt_now;
  logic [   BYTE_W-1:0]                bound_byte;
  logic                                bound_final;
  logic                                bound_fault;
  logic                                rot_nonzero;
  logic [   STEP_W-1:0]                step;
  logic [   BYTE_W-1:0]                step_byte;
  logic [   BYTE_W-1:0]                step_top;
  logic [   BYTE_W-1:0]                last_step;
  logic                                tail;
  logic                                covered;
  logic                                is_last;
  logic [          3:0]                lane_en;
  logic [   BYTE_W-1:0]                high_byte;
  logic [   BYTE_W-1:0]                high_elem;
  logic                                mask_ready;
  logic                                needs_read;
  logic                                credit;
  logic                                read_ahead;
  logic                                may_close;
  logic                                go;
  logic                                word_ready;
  logic                                word_advance;
  logic                                word_release;
  logic                                advance;
  logic [     BYTE_W:0]                cover_byte;
  logic [   BYTE_W-1:0]                halt_byte;
  logic                                word_read_r;
  logic [EG_ADDR_W-1:0]                word_read_addr_r;
  logic                                read_take;
  logic                                word_read_nxt;
  logic [EG_ADDR_W-1:0]                word_read_addr_nxt;
  logic [          1:0]                ahead_ready;
  logic [          1:0][EG_ADDR_W-1:0] ahead_addr;
  logic                                credit_token_req;
  logic                                credit_token_noreq;
  logic                                credit_idle;

  always_comb begin
    word_run    = i_stream_valid && !i_stream_elem && !i_flush_mask[i_stream_entry];
    rot_nonzero = (i_stream_rot != 2'd0);
    step        = STEP_W'(i_stream_start_byte >> 2) + step_count_r;
    step_byte   = BYTE_W'(step) << 2;
    step_top    = step_byte + BYTE_W'(32'd4) - BYTE_W'(i_stream_rot);

    // A halt lowers the checked bound to the bytes already stepped over
    bound_byte  = (halt_r && (halt_byte_r < i_check_byte)) ? halt_byte_r : i_check_byte;
    bound_final = halt_r || i_check_final;
    bound_fault = i_check_fault && !halt_r;
    last_step   = ((bound_byte - BYTE_W'(32'd1)) >> 2) + BYTE_W'(rot_nonzero);

    // Word steps run until the bound; a final bound adds a closing token
    tail = bound_final && ((bound_byte <= i_stream_start_byte) || (BYTE_W'(step) > last_step));
    covered = bound_final
              || (bound_byte >= ((step_top < i_stream_end_byte) ? step_top : i_stream_end_byte));
    is_last = bound_final && !bound_fault && !halt_r && (BYTE_W'(step) == last_step);

    // Byte enables: inside [start, bound) and mask bit set
    for (int lane = 0; lane < 4; lane++) begin
      logic [      BYTE_W:0] lane_byte;
      logic [ELEM_IDX_W-1:0] lane_elem;
      lane_byte = {1'b0, step_byte} + (BYTE_W + 1)'(unsigned'(lane)) - (BYTE_W + 1)'(i_stream_rot);
      lane_elem = ELEM_IDX_W'(lane_byte >> i_stream_eew);
      lane_en[lane] = !lane_byte[BYTE_W]
                      && (lane_byte[BYTE_W-1:0] >= i_stream_start_byte)
                      && (lane_byte[BYTE_W-1:0] < bound_byte)
                      && (!i_stream_masked || i_v0[lane_elem]);
    end

    // Mask word of the highest byte the step can enable
    high_byte = step_top - BYTE_W'(32'd1);
    if (high_byte >= bound_byte) begin
      high_byte = bound_byte - BYTE_W'(32'd1);
    end
    high_elem = high_byte >> i_stream_eew;
    mask_ready = !i_stream_masked
                 || (i_rd_limit[i_stream_entry][OPND_VM] > EG_LIMIT_W'(high_elem >> 5));

    // Stores read the group's EG at the step index, the previous one is held.
    // The step after a halt point enables none of its EG's bytes, so it reads nothing.
    needs_read = i_stream_store && (step_byte < i_stream_end_byte) && !halt_r;

    credit = (32'(req_count) + 32'(p_valid_r && p_token_r.requested) < REQ_DEPTH)
             && (32'(step_fifo_count) + 32'(p_valid_r) < STEP_DEPTH);

    // A resolved load steps its checked words before it may write. A halted
    // access that has requested nothing may close without may_write.
    read_ahead = !i_stream_store && !halt_r && i_may_read[i_stream_entry];
    may_close = i_may_write[i_stream_entry] || (halt_r && !word_wrote_r);
    go         = word_run && !close_wait_r && credit
                 && (i_may_write[i_stream_entry] || (halt_r && !word_wrote_r) || read_ahead);
    word_ready = go && !tail && covered && mask_ready && !needs_read
                 && (i_may_write[i_stream_entry] || read_ahead);
  end

  // Steps that read store data advance on the grant of the registered request.
  // A fault found at the first element turns the step into the closing one,
  // and its granted read is then left unused.
  assign read_take    = word_read_r && i_rd_gnt && go && !tail;
  assign word_advance = (go && tail && may_close) || word_ready || read_take;
  assign word_release = word_advance && (tail || is_last);

  // ===========================================================================
  // Word read request
  // ===========================================================================

  // The read of each store step is decided one cycle ahead, for the step that
  // follows a granted read and for the present step, and held in flip-flops.
  // The bound of the element checker only grows, so a step found ready stays ready.
  always_comb begin
    for (int unsigned ahead = 0; ahead < 2; ahead++) begin
      logic [STEP_W-1:0] ahead_step;
      logic [BYTE_W-1:0] ahead_byte;
      logic [BYTE_W-1:0] ahead_top;
      logic [BYTE_W-1:0] ahead_high;
      logic              ahead_tail;
      logic              ahead_covered;
      logic              ahead_mask;
      logic              ahead_needs;
      logic              ahead_limit;

      ahead_step = step + STEP_W'(ahead);
      ahead_byte = BYTE_W'(ahead_step) << 2;
      ahead_top = ahead_byte + BYTE_W'(32'd4) - BYTE_W'(i_stream_rot);
      ahead_tail    = bound_final
                      && ((bound_byte <= i_stream_start_byte) || (BYTE_W'(ahead_step) > last_step));
      ahead_covered = bound_final
                      || (bound_byte
                          >= ((ahead_top < i_stream_end_byte) ? ahead_top : i_stream_end_byte));
      ahead_high = ahead_top - BYTE_W'(32'd1);
      if (ahead_high >= bound_byte) begin
        ahead_high = bound_byte - BYTE_W'(32'd1);
      end
      ahead_mask    = !i_stream_masked
                      || (i_rd_limit[i_stream_entry][OPND_VM]
                          > EG_LIMIT_W'((ahead_high >> i_stream_eew) >> 5));
      ahead_needs = i_stream_store && (ahead_byte < i_stream_end_byte);
      ahead_addr[ahead] = {i_stream_vd, 2'b00} + EG_ADDR_W'(ahead_step);
      ahead_limit = (i_rd_limit[i_stream_entry][OPND_VS3] > {1'b0, ahead_addr[ahead]});
      ahead_ready[ahead] = !ahead_tail && ahead_covered && ahead_mask && ahead_needs && ahead_limit;
    end

    word_read_addr_nxt = read_take ? ahead_addr[1] : ahead_addr[0];
    if (!word_run || halt_r || (i_halt && (i_halt_entry == i_stream_entry))
        || close_wait_r || !i_may_write[i_stream_entry]) begin
      word_read_nxt = 1'b0;
    end else if (read_take) begin
      word_read_nxt = !is_last && ahead_ready[1]
                      && ((lane_en != 4'b0000) ? credit_token_req : credit_token_noreq);
    end else if (word_advance) begin
      word_read_nxt = 1'b0;
    end else begin
      word_read_nxt = ahead_ready[0] && credit_idle;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_read_r <= 1'b0;
    end else begin
      word_read_r <= word_read_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    word_read_addr_r <= word_read_addr_nxt;
  end

  // Lowest byte of the EG that the step writes. The first step of a
  // realigned access writes none and takes the start.
  logic [  BYTE_W:0] word_eg_byte;
  logic [BYTE_W-1:0] word_first_byte;

  always_comb begin
    word_eg_byte = ((BYTE_W + 1)'(step) << 2) - ((BYTE_W + 1)'(rot_nonzero) << 2);
    if (word_eg_byte[BYTE_W] || (word_eg_byte[BYTE_W-1:0] < i_stream_start_byte)) begin
      word_first_byte = i_stream_start_byte;
    end else begin
      word_first_byte = word_eg_byte[BYTE_W-1:0];
    end
  end

  // Halt bound: bytes of every step issued up to this edge
  always_comb begin
    cover_byte = ((BYTE_W + 1)'(step) + (BYTE_W + 1)'(word_advance)) << 2;
    cover_byte = cover_byte - (BYTE_W + 1)'(i_stream_rot);
    if (cover_byte[BYTE_W] || (cover_byte[BYTE_W-1:0] < i_stream_start_byte)) begin
      halt_byte = i_stream_start_byte;
    end else begin
      halt_byte = cover_byte[BYTE_W-1:0];
    end

    // Once every byte is stepped the access completes instead of halting
    halt_now = word_run && !halt_r && i_halt && (i_halt_entry == i_stream_entry)
               && (halt_byte < i_stream_end_byte);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_count_r   <= '0;
      halt_r         <= 1'b0;
      word_wrote_r   <= 1'b0;
      word_stepped_r <= 1'b0;
    end else if (word_release || !word_run) begin
      step_count_r   <= '0;
      halt_r         <= 1'b0;
      word_wrote_r   <= 1'b0;
      word_stepped_r <= 1'b0;
    end else begin
      if (word_advance) begin
        step_count_r <= step_count_r + STEP_W'(32'd1);
      end
      if (halt_now) begin
        halt_r <= 1'b1;
      end
      // Steps that enable no byte count as done once the access may write,
      // also those a load stepped ahead of the permission
      if (word_advance && !tail) begin
        word_stepped_r <= 1'b1;
      end
      if ((word_advance && !tail && (lane_en != 4'b0000))
          || (((word_advance && !tail) || word_stepped_r) && i_may_write[i_stream_entry])) begin
        word_wrote_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (halt_now) begin
      halt_byte_r <= halt_byte;
    end
  end

  // ===========================================================================
  // Element walker
  // ===========================================================================

  vrf_rd_req_t                 elem_rd_req;
  logic                        elem_advance;
  logic                        elem_tail;
  logic                        elem_tail_trap;
  logic                        elem_tail_halt;
  logic                        elem_requested;
  logic        [   WORD_W-1:0] elem_word_addr;
  logic        [          3:0] elem_be;
  logic        [EG_ADDR_W-1:0] elem_eg_addr;
  logic        [          1:0] elem_eg_lane;
  logic        [          1:0] elem_mem_lane;
  logic                        elem_read;
  logic                        elem_release;
  cause_e                      elem_cause;
  logic        [     XLEN-1:0] elem_tval;
  logic        [ VSTART_W-1:0] elem_vstart;
  logic                        elem_wrote;

  chv_lsu_elem u_elem (
    .i_clk                 (i_clk),
    .i_rst_n               (i_rst_n),
    .i_stream_valid        (i_stream_valid),
    .i_stream_elem         (i_stream_elem),
    .i_stream_entry        (i_stream_entry),
    .i_stream_store        (i_stream_store),
    .i_stream_indexed      (i_stream_indexed),
    .i_stream_masked       (i_stream_masked),
    .i_stream_eew          (i_stream_eew),
    .i_stream_index_eew    (i_stream_index_eew),
    .i_stream_vd           (i_stream_vd),
    .i_stream_vs2          (i_stream_vs2),
    .i_stream_base         (i_stream_base),
    .i_stream_stride       (i_stream_stride),
    .i_stream_first_addr   (i_stream_first_addr),
    .i_stream_vstart       (i_stream_vstart),
    .i_stream_vl           (i_stream_vl),
    .i_stream_check_each   (i_stream_check_each),
    .i_stream_trap_free_due(i_stream_trap_free_due),
    .i_next_valid          (i_next_valid),
    .i_next                (i_next),
    .i_rd_limit            (i_rd_limit),
    .i_may_write           (i_may_write),
    .i_may_read            (i_may_read),
    .i_flush_mask          (i_flush_mask),
    .i_v0                  (i_v0),
    .i_halt                (i_halt),
    .i_halt_entry          (i_halt_entry),
    .i_credit              (credit),
    .i_credit_token_req    (credit_token_req),
    .i_credit_token_noreq  (credit_token_noreq),
    .i_credit_idle         (credit_idle),
    .i_close_wait          (close_wait_r),
    .o_rd_req              (elem_rd_req),
    .i_rd_gnt              (i_rd_gnt),
    .i_index_data          (i_rd_data[1]),
    .o_pmp_req             (o_elem_pmp_req),
    .o_pmp_addr            (o_elem_pmp_addr),
    .o_pmp_eew             (o_elem_pmp_eew),
    .o_pmp_write           (o_elem_pmp_write),
    .i_pmp_allow           (i_pmp_allow),
    .o_advance             (elem_advance),
    .o_tail                (elem_tail),
    .o_tail_trap           (elem_tail_trap),
    .o_tail_halt           (elem_tail_halt),
    .o_requested           (elem_requested),
    .o_word_addr           (elem_word_addr),
    .o_be                  (elem_be),
    .o_eg_addr             (elem_eg_addr),
    .o_eg_lane             (elem_eg_lane),
    .o_mem_lane            (elem_mem_lane),
    .o_read                (elem_read),
    .o_release             (elem_release),
    .o_cause               (elem_cause),
    .o_tval                (elem_tval),
    .o_vstart              (elem_vstart),
    .o_wrote               (elem_wrote),
    .o_trap_free           (o_trap_free)
  );

  assign advance   = word_advance || elem_advance;
  assign o_release = word_release || elem_release;

  always_comb begin
    if (i_stream_elem) begin
      o_rd_req = elem_rd_req;
    end else begin
      o_rd_req               = '0;
      o_rd_req.valid         = word_read_r;
      o_rd_req.entry         = i_stream_entry;
      o_rd_req.slot_valid[2] = 1'b1;
      o_rd_req.addr[2]       = word_read_addr_r;
    end
  end

  // ===========================================================================
  // Token stage
  // ===========================================================================

  logic                       close_pop;
  cause_e                     close_cause_r;
  logic        [    XLEN-1:0] close_tval_r;
  logic        [VSTART_W-1:0] close_vstart_r;
  logic                       close_wrote_r;
  token_kind_e                word_kind;
  token_kind_e                elem_kind;

  always_comb begin
    if (!tail) begin
      word_kind = TOKEN_WORD;
    end else if (halt_r) begin
      word_kind = TOKEN_HALT;
    end else if (bound_fault) begin
      word_kind = TOKEN_TRAP;
    end else begin
      word_kind = TOKEN_END;
    end

    if (!elem_tail) begin
      elem_kind = TOKEN_WORD;
    end else if (elem_tail_halt) begin
      elem_kind = TOKEN_HALT;
    end else if (elem_tail_trap) begin
      elem_kind = TOKEN_TRAP;
    end else begin
      elem_kind = TOKEN_END;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_valid_r    <= 1'b0;
      close_wait_r <= 1'b0;
    end else begin
      p_valid_r <= advance;
      if ((word_advance && ((word_kind == TOKEN_TRAP) || (word_kind == TOKEN_HALT)))
          || (elem_advance && (elem_tail_trap || elem_tail_halt))) begin
        close_wait_r <= 1'b1;
      end else if (close_pop) begin
        close_wait_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (elem_advance) begin
      p_token_r.kind       <= elem_kind;
      p_token_r.entry      <= i_stream_entry;
      p_token_r.store      <= i_stream_store;
      p_token_r.requested  <= elem_requested;
      p_token_r.first      <= 1'b0;
      p_token_r.last       <= 1'b0;
      p_token_r.elem       <= 1'b1;
      p_token_r.eew        <= i_stream_eew;
      p_token_r.eg_lane    <= elem_eg_lane;
      p_token_r.mem_lane   <= elem_mem_lane;
      p_token_r.rot        <= 2'd0;
      p_token_r.be         <= elem_be;
      p_token_r.eg_addr    <= elem_eg_addr;
      p_token_r.word_addr  <= elem_word_addr;
      p_token_r.first_elem <= elem_vstart;
      p_read_r             <= elem_read;
    end else if (word_advance) begin
      p_token_r.kind       <= word_kind;
      p_token_r.entry      <= i_stream_entry;
      p_token_r.store      <= i_stream_store;
      p_token_r.requested  <= !tail && (lane_en != 4'b0000);
      p_token_r.first      <= (step_count_r == '0);
      p_token_r.last       <= is_last;
      p_token_r.elem       <= 1'b0;
      p_token_r.eew        <= i_stream_eew;
      p_token_r.eg_lane    <= 2'd0;
      p_token_r.mem_lane   <= 2'd0;
      p_token_r.rot        <= i_stream_rot;
      p_token_r.be         <= tail ? 4'b0000 : lane_en;
      p_token_r.eg_addr    <= {i_stream_vd, 2'b00} + EG_ADDR_W'(step) - EG_ADDR_W'(rot_nonzero);
      p_token_r.word_addr  <= i_stream_word_base + WORD_W'(step);
      p_token_r.first_elem <= VSTART_W'(word_first_byte >> i_stream_eew);
      p_read_r             <= !tail && needs_read;
    end

    if (elem_advance && elem_tail) begin
      close_cause_r  <= elem_cause;
      close_tval_r   <= elem_tval;
      close_vstart_r <= elem_vstart;
      close_wrote_r  <= elem_wrote;
    end else if (word_advance && tail) begin
      close_cause_r <= i_fault_cause;
      close_tval_r  <= i_fault_tval;
      if (!halt_r) begin
        close_vstart_r <= i_fault_vstart;
      end else if (bound_byte <= i_stream_start_byte) begin
        close_vstart_r <= VSTART_W'(i_stream_start_byte >> i_stream_eew);
      end else begin
        close_vstart_r <= VSTART_W'(bound_byte >> i_stream_eew);
      end
      close_wrote_r <= word_wrote_r;
    end
  end

  // Store word: realigned EG pair for word steps, one placed element for element steps
  logic [  EG_W-1:0] store_prev_r;
  logic [  EG_W-1:0] store_eg;
  logic [2*EG_W-1:0] store_pair;
  logic [  EG_W-1:0] elem_src;
  logic [  EG_W-1:0] elem_bytes;
  logic [      31:0] store_word;

  always_comb begin
    store_eg   = p_read_r ? i_rd_data[2] : '0;
    store_pair = {store_eg, store_prev_r};
    elem_src   = p_read_r ? i_rd_data[2] : store_prev_r;
    elem_bytes = elem_src >> (8 * int'(p_token_r.eg_lane));
    if (p_token_r.elem) begin
      store_word = elem_bytes << (8 * int'(p_token_r.mem_lane));
    end else begin
      store_word = 32'(store_pair >> (8 * (4 - int'(p_token_r.rot))));
    end
  end

  always_ff @(posedge i_clk) begin
    if (p_valid_r && p_read_r) begin
      store_prev_r <= i_rd_data[2];
    end
  end

  // ===========================================================================
  // Queue room
  // ===========================================================================

  logic req_push;
  logic req_pop;

  assign req_push = p_valid_r && p_token_r.requested;

  // Queue room in the next cycle, for a token stepped now or for none. The
  // step queue is taken as not popped, which is safe with its eight places.
  logic [ REQ_COUNT_W:0] req_level;
  logic [STEP_COUNT_W:0] step_level;

  always_comb begin
    req_level  = (REQ_COUNT_W + 1)'(req_count) + (REQ_COUNT_W + 1)'(req_push)
                 - (REQ_COUNT_W + 1)'(req_pop);
    step_level = (STEP_COUNT_W + 1)'(step_fifo_count) + (STEP_COUNT_W + 1)'(p_valid_r);
    credit_token_req = (32'(req_level) + 1 < REQ_DEPTH) && (32'(step_level) + 1 < STEP_DEPTH);
    credit_token_noreq = (32'(req_level) < REQ_DEPTH) && (32'(step_level) + 1 < STEP_DEPTH);
    credit_idle = (32'(req_level) < REQ_DEPTH) && (32'(step_level) < STEP_DEPTH);
  end

  // ===========================================================================
  // Memory port and register writer
  // ===========================================================================

  logic write_busy;

  chv_lsu_write u_write (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_token_valid  (p_valid_r),
    .i_token        (p_token_r),
    .i_store_word   (store_word),
    .o_step_count   (step_fifo_count),
    .o_req_count    (req_count),
    .o_req_pop      (req_pop),
    .i_close_cause  (close_cause_r),
    .i_close_tval   (close_tval_r),
    .i_close_vstart (close_vstart_r),
    .i_close_wrote  (close_wrote_r),
    .o_close_pop    (close_pop),
    .i_wr_limit     (i_wr_limit),
    .i_may_write    (i_may_write),
    .i_may_read     (i_may_read),
    .i_flush_mask   (i_flush_mask),
    .i_halt         (i_halt),
    .i_halt_entry   (i_halt_entry),
    .o_mem_req      (o_mem_req),
    .i_mem_gnt      (i_mem_gnt),
    .o_mem_addr     (o_mem_addr),
    .o_mem_we       (o_mem_we),
    .o_mem_be       (o_mem_be),
    .o_mem_wdata    (o_mem_wdata),
    .i_mem_rvalid   (i_mem_rvalid),
    .i_mem_rdata    (i_mem_rdata),
    .i_mem_err      (i_mem_err),
    .o_wr_req       (o_wr_req),
    .i_wr_gnt       (i_wr_gnt),
    .o_done         (o_done),
    .o_done_entry   (o_done_entry),
    .o_trap         (o_trap),
    .o_trap_entry   (o_trap_entry),
    .o_trap_cause   (o_trap_cause),
    .o_trap_tval    (o_trap_tval),
    .o_trap_vstart  (o_trap_vstart),
    .o_halted       (o_halted),
    .o_halted_entry (o_halted_entry),
    .o_halted_wrote (o_halted_wrote),
    .o_halted_vstart(o_halted_vstart),
    .o_bus_err      (o_bus_err),
    .o_bus_err_addr (o_bus_err_addr),
    .o_busy         (write_busy)
  );

  assign o_busy = p_valid_r || close_wait_r || write_busy;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Assertions are not design logic
  // verilator coverage_off
`ifndef SYNTHESIS
  chv_lsu_word_read_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (word_read_r && word_run && !tail) |->
      go && ahead_ready[0] && i_may_write[i_stream_entry] && (o_rd_req.addr[2] == ahead_addr[0]));

  chv_lsu_one_walker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(word_advance && elem_advance));

  // Closing steps and store steps wait for the write permission
  chv_lsu_word_close_may_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (word_advance && (tail || i_stream_store)) |->
      i_may_write[i_stream_entry] || (halt_r && !word_wrote_r));
`endif
  // verilator coverage_on

endmodule
