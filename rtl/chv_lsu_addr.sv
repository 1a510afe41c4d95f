// =============================================================================
// chv_lsu_addr.sv : load-store address and PMP stage
// =============================================================================

module chv_lsu_addr
  import chv_pkg::*;
  import chv_lsu_pkg::*;
#(
  localparam int unsigned BYTE_W = 10
) (
  input logic i_clk,
  input logic i_rst_n,

  // Dispatch
  input  logic                 i_disp_valid,
  input  logic [WIN_IDX_W-1:0] i_disp_entry,
  // Only the memory fields of the shared uop are used here
  /* verilator lint_off UNUSEDSIGNAL */
  input  uop_t                 i_disp_uop,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                 o_disp_ready,

  // Sequencer state
  input logic [WIN_DEPTH-1:0][NUM_SRC-1:0][EG_LIMIT_W-1:0] i_rd_limit,
  input logic [WIN_DEPTH-1:0]                              i_flush_mask,
  input logic                                              i_halt,
  input logic [WIN_IDX_W-1:0]                              i_halt_entry,
  input logic [     VLEN-1:0]                              i_v0,

  // PMP
  output logic              o_pmp_valid,
  output logic [ADDR_W-1:0] o_pmp_addr,
  output logic [ADDR_W-1:0] o_pmp_len,
  output logic              o_pmp_write,
  input  logic              i_pmp_allow,

  // Element checks of the element walker
  input  logic              i_elem_pmp_req,
  input  logic [ADDR_W-1:0] i_elem_pmp_addr,
  input  logic [       1:0] i_elem_pmp_eew,
  input  logic              i_elem_pmp_write,
  output logic              o_pmp_allow,

  // Streaming access
  input  logic                 i_release,
  output logic                 o_stream_valid,
  output logic [WIN_IDX_W-1:0] o_stream_entry,
  output logic                 o_stream_store,
  output logic [          4:0] o_stream_vd,
  output logic                 o_stream_masked,
  output logic [          1:0] o_stream_eew,
  output logic [          1:0] o_stream_rot,
  output logic [   ADDR_W-3:0] o_stream_word_base,
  output logic [   BYTE_W-1:0] o_stream_start_byte,
  output logic [   BYTE_W-1:0] o_stream_end_byte,
  output logic                 o_stream_elem,
  output logic                 o_stream_indexed,
  output logic [          1:0] o_stream_index_eew,
  output logic [          4:0] o_stream_vs2,
  output logic [     XLEN-1:0] o_stream_base,
  output logic [     XLEN-1:0] o_stream_stride,
  output logic [   ADDR_W-1:0] o_stream_first_addr,
  output logic [ VSTART_W-1:0] o_stream_vstart,
  output logic [     VL_W-1:0] o_stream_vl,
  output logic                 o_stream_check_each,
  output logic                 o_stream_trap_free_due,

  // Next strided or indexed access, checked and waiting
  output logic         o_next_valid,
  output elem_access_t o_next,

  // Check progress of the streaming access
  output logic   [  BYTE_W-1:0] o_check_byte,
  output logic                  o_check_final,
  output logic                  o_check_fault,
  output cause_e                o_fault_cause,
  output logic   [    XLEN-1:0] o_fault_tval,
  output logic   [VSTART_W-1:0] o_fault_vstart,

  // Events and status
  output logic                 o_trap_free,
  output logic [WIN_IDX_W-1:0] o_trap_free_entry,
  output logic                 o_ff_vl,
  output logic [WIN_IDX_W-1:0] o_ff_vl_entry,
  output logic [     VL_W-1:0] o_ff_vl_value,
  output logic                 o_check_trap_free,
  output logic                 o_check_ff_vl,
  output logic [     VL_W-1:0] o_check_ff_vl_value,
  output logic                 o_halted,
  output logic [WIN_IDX_W-1:0] o_halted_entry,
  output logic [ VSTART_W-1:0] o_halted_vstart,
  output logic                 o_busy
);

  // ===========================================================================
  // Types
  // ===========================================================================

  localparam int unsigned SPAN_W = ADDR_W + 9;
  localparam int unsigned DIGIT_W = 4;
  localparam int unsigned PARTIAL_W = XLEN + DIGIT_W + 1;

  typedef enum logic [3:0] {
    A_EMPTY,
    A_GEOM,
    A_SPAN,
    A_LIMIT,
    A_WIDTH,
    A_RANGE,
    A_PEND,
    A_ANSWER,
    A_READY
  } addr_state_e;

  // ===========================================================================
  // Shared state
  // ===========================================================================

  logic              pmp_valid_r;
  logic [ADDR_W-1:0] pmp_addr_r;
  logic [ADDR_W-1:0] pmp_len_r;
  logic              pmp_write_r;
  logic              allow_r;

  logic                 s_valid_r;
  logic [WIN_IDX_W-1:0] s_entry_r;
  logic                 s_store_r;
  logic                 s_elem_r;
  logic [          1:0] s_eew_r;

  logic              c_pmp_issue;
  logic [ADDR_W-1:0] c_pmp_addr;

  // ===========================================================================
  // Next-access slot
  // ===========================================================================

  addr_state_e                 a_state_r;
  logic        [WIN_IDX_W-1:0] a_entry_r;
  lsu_op_e                     a_op_r;
  logic                        a_store_r;
  logic        [          4:0] a_vd_r;
  logic        [          4:0] a_vs2_r;
  logic                        a_vm_r;
  logic        [          1:0] a_eew_r;
  logic        [          1:0] a_index_eew_r;
  logic        [     XLEN-1:0] a_base_r;
  logic        [     XLEN-1:0] a_stride_r;
  logic        [ VSTART_W-1:0] a_vstart_r;
  logic        [     VL_W-1:0] a_vl_r;
  logic        [          3:0] a_nregs_r;
  check_mode_e                 a_mode_r;
  logic                        a_masked_r;
  logic                        a_check_each_r;
  logic                        a_trap_free_due_r;
  logic        [   BYTE_W-1:0] a_start_byte_r;
  logic        [   BYTE_W-1:0] a_end_byte_r;
  logic        [   ADDR_W-1:0] a_range_addr_r;
  logic        [   ADDR_W-1:0] a_range_len_r;

  logic        a_elem;
  logic        a_flush;
  logic        a_halt;
  logic        a_take;
  logic        a_hand_over;
  logic        a_pmp_issue;
  logic        a_trap_free;
  logic        a_ff_vl;
  addr_state_e a_state_nxt;
  logic        s_valid_nxt;
  logic        disp_ready_r;

  assign a_elem       = (a_op_r == LSU_STRIDED) || (a_op_r == LSU_INDEXED_UNORD)
                        || (a_op_r == LSU_INDEXED_ORD);
  assign a_flush = (a_state_r != A_EMPTY) && i_flush_mask[a_entry_r];
  assign a_halt = (a_state_r != A_EMPTY) && !a_flush && i_halt && (i_halt_entry == a_entry_r);
  assign a_hand_over = (a_state_r == A_READY) && !a_flush && !a_halt && (!s_valid_r || i_release);
  assign o_disp_ready = disp_ready_r;
  assign a_take = i_disp_valid && disp_ready_r && !i_flush_mask[i_disp_entry];

  // Geometry
  logic [       1:0] g_eew;
  logic [  VL_W-1:0] g_evl;
  logic [BYTE_W-1:0] g_start_byte;
  logic [BYTE_W-1:0] g_end_byte;
  logic              g_empty;
  logic              g_misaligned;
  logic [  ADDR_W:0] g_first_addr;
  logic [  ADDR_W:0] g_last_addr;
  logic              g_wrap;

  always_comb begin
    g_eew = (a_op_r == LSU_MASK) ? 2'd0 : a_eew_r;

    if (a_op_r == LSU_WHOLE) begin
      g_evl = {a_nregs_r, 4'b0000} >> g_eew;
    end else if (a_op_r == LSU_MASK) begin
      g_evl = VL_W'(({1'b0, a_vl_r} + (VL_W + 1)'(32'd7)) >> 3);
    end else begin
      g_evl = a_vl_r;
    end

    g_start_byte = BYTE_W'(a_vstart_r) << g_eew;
    g_end_byte   = BYTE_W'(g_evl) << g_eew;
    g_empty      = ({1'b0, a_vstart_r} >= g_evl);

    // Strided: either the base or the stride can misalign an element
    case (g_eew)
      2'd1:    g_misaligned = a_base_r[0] || ((a_op_r == LSU_STRIDED) && a_stride_r[0]);
      2'd2:    g_misaligned = |a_base_r[1:0] || ((a_op_r == LSU_STRIDED) && |a_stride_r[1:0]);
      default: g_misaligned = 1'b0;
    endcase

    // A range that crosses the top of the address space cannot be given as one check
    g_first_addr = {1'b0, a_base_r} + (ADDR_W + 1)'(g_start_byte);
    g_last_addr  = {1'b0, a_base_r} + (ADDR_W + 1)'(g_end_byte) - (ADDR_W + 1)'(32'd1);
    g_wrap       = (g_first_addr[ADDR_W] != g_last_addr[ADDR_W]);
  end

  // ===========================================================================
  // Strided span
  // ===========================================================================

  // Offsets of the first and last body elements, as two partial products of
  // the stride by the low and high digits of the element index
  logic        [ VSTART_W-1:0] last_elem_r;
  logic signed [PARTIAL_W-1:0] first_low_r;
  logic signed [PARTIAL_W-1:0] first_high_r;
  logic signed [PARTIAL_W-1:0] last_low_r;
  logic signed [PARTIAL_W-1:0] last_high_r;
  logic        [   SPAN_W-1:0] offset_first_r;
  logic        [   SPAN_W-1:0] offset_last_r;
  logic        [   SPAN_W-1:0] offset_first_end_r;
  logic        [   SPAN_W-1:0] offset_last_end_r;
  logic        [   SPAN_W-1:0] span_first_r;
  logic        [   SPAN_W-1:0] span_last_r;
  logic        [   SPAN_W-1:0] span_first_end_r;
  logic        [   SPAN_W-1:0] span_last_end_r;
  logic        [   SPAN_W-1:0] span_lo;
  logic        [   SPAN_W-1:0] span_hi;
  logic                        span_wrap;
  logic        [   ADDR_W-1:0] span_len_r;
  logic                        span_wrap_r;
  logic        [   SPAN_W-1:0] eew_bytes;

  function automatic logic signed [PARTIAL_W-1:0] partial(logic [XLEN-1:0] stride,
                                                          logic [DIGIT_W-1:0] digit);
    return PARTIAL_W'($signed(stride)) * PARTIAL_W'($signed({1'b0, digit}));
  endfunction

  function automatic logic [SPAN_W-1:0] offset(logic signed [PARTIAL_W-1:0] low,
                                               logic signed [PARTIAL_W-1:0] high);
    return $unsigned(SPAN_W'(low) + (SPAN_W'(high) << DIGIT_W));
  endfunction

  // The stride sign picks the low and high ends only after the sums, so that
  // no stage puts a select in front of its 41-bit carry chain
  always_comb begin
    eew_bytes = SPAN_W'(32'd1) << a_eew_r;
    span_lo   = a_stride_r[XLEN-1] ? span_last_r : span_first_r;
    span_hi   = a_stride_r[XLEN-1] ? span_first_end_r : span_last_end_r;

    // The high end is above the low end, so the length needs no check of its
    // own. It reaches 2^32 only when the span is exactly the address space.
    span_wrap = (span_lo[SPAN_W-1:ADDR_W] != '0)
                || (span_hi[SPAN_W-1:ADDR_W] > (SPAN_W - ADDR_W)'(32'd1))
                || ((span_hi[SPAN_W-1:ADDR_W] == (SPAN_W - ADDR_W)'(32'd1))
                    && ((span_hi[ADDR_W-1:0] != '0) || (span_lo[ADDR_W-1:0] == '0)));
  end

  always_ff @(posedge i_clk) begin
    if (a_state_r == A_GEOM) begin
      first_low_r  <= partial(a_stride_r, a_vstart_r[DIGIT_W-1:0]);
      first_high_r <= partial(a_stride_r, DIGIT_W'(a_vstart_r[VSTART_W-1:DIGIT_W]));
      last_low_r   <= partial(a_stride_r, last_elem_r[DIGIT_W-1:0]);
      last_high_r  <= partial(a_stride_r, DIGIT_W'(last_elem_r[VSTART_W-1:DIGIT_W]));
    end

    // The element width joins the partial sums, whose low digit has one operand
    // only. The base is added alone a cycle later, because the base and both
    // partial products in one sum missed the clock.
    if (a_state_r == A_SPAN) begin
      offset_first_r     <= offset(first_low_r, first_high_r);
      offset_last_r      <= offset(last_low_r, last_high_r);
      offset_first_end_r <= offset(first_low_r, first_high_r) + eew_bytes;
      offset_last_end_r  <= offset(last_low_r, last_high_r) + eew_bytes;
    end

    if (a_state_r == A_LIMIT) begin
      span_first_r     <= SPAN_W'(a_base_r) + offset_first_r;
      span_last_r      <= SPAN_W'(a_base_r) + offset_last_r;
      span_first_end_r <= SPAN_W'(a_base_r) + offset_first_end_r;
      span_last_end_r  <= SPAN_W'(a_base_r) + offset_last_end_r;
    end

    if (a_state_r == A_WIDTH) begin
      span_len_r  <= span_hi[ADDR_W-1:0] - span_lo[ADDR_W-1:0];
      span_wrap_r <= span_wrap;
    end
  end

  // ===========================================================================
  // Slot sequence
  // ===========================================================================

  // PMP port owner: element checks of the streaming access win over the range check
  assign a_pmp_issue = (a_state_r == A_RANGE) && !a_flush && !a_halt && !c_pmp_issue
                       && !i_elem_pmp_req && !((a_op_r == LSU_STRIDED) && span_wrap_r);

  always_comb begin
    a_state_nxt = a_state_r;
    if (a_take) begin
      a_state_nxt = A_GEOM;
    end else if (a_flush || a_halt || a_hand_over) begin
      a_state_nxt = A_EMPTY;
    end else begin
      case (a_state_r)
        A_GEOM: begin
          if (g_empty || (a_elem && (a_op_r != LSU_STRIDED))) begin
            a_state_nxt = A_READY;
          end else if (a_op_r == LSU_STRIDED) begin
            a_state_nxt = A_SPAN;
          end else if (g_misaligned || g_wrap) begin
            a_state_nxt = A_READY;
          end else begin
            a_state_nxt = A_RANGE;
          end
        end
        A_SPAN:           a_state_nxt = A_LIMIT;
        A_LIMIT:          a_state_nxt = A_WIDTH;
        A_WIDTH:          a_state_nxt = A_RANGE;
        A_RANGE: begin
          if ((a_op_r == LSU_STRIDED) && span_wrap_r) begin
            a_state_nxt = A_READY;
          end else if (a_pmp_issue) begin
            a_state_nxt = A_PEND;
          end
        end
        A_PEND:           a_state_nxt = A_ANSWER;
        A_ANSWER:         a_state_nxt = A_READY;
        A_EMPTY, A_READY: a_state_nxt = a_state_r;
        // Unused encodings of the state register
        // verilator coverage_off
        default:          a_state_nxt = A_EMPTY;
        // verilator coverage_on
      endcase
    end
  end

  // Dispatch ready for the next cycle
  // Registered so that it does not wait on the stream release. A ready slot
  // is offered early only when the streaming slot will be empty, because the
  // hand-over in that cycle is then certain.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_state_r    <= A_EMPTY;
      disp_ready_r <= 1'b0;
    end else begin
      a_state_r    <= a_state_nxt;
      disp_ready_r <= (a_state_nxt == A_EMPTY) || ((a_state_nxt == A_READY) && !s_valid_nxt);
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_take) begin
      a_entry_r     <= i_disp_entry;
      a_op_r        <= lsu_op_e'(i_disp_uop.op);
      a_store_r     <= i_disp_uop.mem_store;
      a_vd_r        <= i_disp_uop.vd;
      a_vs2_r       <= i_disp_uop.vs2;
      a_vm_r        <= i_disp_uop.vm;
      a_base_r      <= i_disp_uop.scalar;
      a_stride_r    <= i_disp_uop.scalar2;
      a_vstart_r    <= i_disp_uop.vstart;
      a_vl_r        <= i_disp_uop.vl;
      last_elem_r   <= VSTART_W'(i_disp_uop.vl - VL_W'(32'd1));
      a_nregs_r     <= i_disp_uop.mem_nregs;
      a_index_eew_r <= i_disp_uop.eew[1:0];
      if ((lsu_op_e'(i_disp_uop.op) == LSU_INDEXED_UNORD)
          || (lsu_op_e'(i_disp_uop.op) == LSU_INDEXED_ORD)) begin
        a_eew_r <= i_disp_uop.vtype.vsew[1:0];
      end else begin
        a_eew_r <= i_disp_uop.eew[1:0];
      end
    end

    // Element accesses check every element unless a range check clears them,
    // and report trap-free at their end unless it is known sooner
    if (a_state_r == A_GEOM) begin
      a_eew_r           <= g_eew;
      a_masked_r        <= !a_vm_r && (a_op_r != LSU_WHOLE) && (a_op_r != LSU_MASK);
      a_start_byte_r    <= g_start_byte;
      a_end_byte_r      <= g_end_byte;
      a_range_addr_r    <= g_first_addr[ADDR_W-1:0];
      a_range_len_r     <= ADDR_W'(g_end_byte - g_start_byte);
      a_check_each_r    <= !g_empty;
      a_trap_free_due_r <= !g_empty;
      if (g_empty) begin
        a_mode_r <= CHECK_CLEAN;
      end else if (a_elem) begin
        a_mode_r <= CHECK_CLEAN;
      end else if (g_misaligned) begin
        a_mode_r <= CHECK_MISALIGN;
      end else begin
        a_mode_r <= CHECK_ELEMENT;
      end
    end

    if (a_state_r == A_WIDTH) begin
      a_range_addr_r <= span_lo[ADDR_W-1:0];
    end

    if ((a_state_r == A_ANSWER) && allow_r) begin
      a_mode_r          <= CHECK_CLEAN;
      a_check_each_r    <= 1'b0;
      a_trap_free_due_r <= g_misaligned;
    end
  end

  // ===========================================================================
  // PMP port
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pmp_valid_r <= 1'b0;
      allow_r     <= 1'b0;
    end else begin
      pmp_valid_r <= c_pmp_issue || i_elem_pmp_req || a_pmp_issue;
      allow_r     <= pmp_valid_r && i_pmp_allow;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_pmp_issue) begin
      pmp_addr_r  <= c_pmp_addr;
      pmp_len_r   <= 32'd1 << s_eew_r;
      pmp_write_r <= s_store_r;
    end else if (i_elem_pmp_req) begin
      pmp_addr_r  <= i_elem_pmp_addr;
      pmp_len_r   <= 32'd1 << i_elem_pmp_eew;
      pmp_write_r <= i_elem_pmp_write;
    end else if (a_pmp_issue) begin
      pmp_addr_r  <= a_range_addr_r;
      pmp_len_r   <= (a_op_r == LSU_STRIDED) ? span_len_r : a_range_len_r;
      pmp_write_r <= a_store_r;
    end
  end

  assign o_pmp_valid = pmp_valid_r;
  assign o_pmp_addr  = pmp_addr_r;
  assign o_pmp_len   = pmp_len_r;
  assign o_pmp_write = pmp_write_r;
  assign o_pmp_allow = allow_r;

  // ===========================================================================
  // Streaming slot
  // ===========================================================================

  logic [         4:0] s_vd_r;
  logic [         4:0] s_vs2_r;
  logic                s_masked_r;
  logic                s_ff_r;
  logic                s_indexed_r;
  logic [         1:0] s_index_eew_r;
  logic [    XLEN-1:0] s_base_r;
  logic [    XLEN-1:0] s_stride_r;
  logic [  ADDR_W-1:0] s_first_addr_r;
  logic [VSTART_W-1:0] s_vstart_r;
  logic [    VL_W-1:0] s_vl_r;
  logic                s_check_each_r;
  logic                s_trap_free_due_r;
  logic [  BYTE_W-1:0] s_start_byte_r;
  logic [  BYTE_W-1:0] s_end_byte_r;
  logic                s_flush;

  assign s_flush = s_valid_r && i_flush_mask[s_entry_r];

  always_comb begin
    if (a_hand_over) begin
      s_valid_nxt = 1'b1;
    end else if (s_flush || i_release) begin
      s_valid_nxt = 1'b0;
    end else begin
      s_valid_nxt = s_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_valid_r <= 1'b0;
    end else begin
      s_valid_r <= s_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_hand_over) begin
      s_entry_r         <= a_entry_r;
      s_store_r         <= a_store_r;
      s_elem_r          <= a_elem;
      s_indexed_r       <= a_elem && (a_op_r != LSU_STRIDED);
      s_ff_r            <= (a_op_r == LSU_UNIT_FF);
      s_vd_r            <= a_vd_r;
      s_vs2_r           <= a_vs2_r;
      s_masked_r        <= a_masked_r;
      s_eew_r           <= a_eew_r;
      s_index_eew_r     <= a_index_eew_r;
      s_base_r          <= a_base_r;
      s_stride_r        <= a_stride_r;
      s_first_addr_r    <= span_first_r[ADDR_W-1:0];
      s_vstart_r        <= a_vstart_r;
      s_vl_r            <= a_vl_r;
      s_check_each_r    <= a_check_each_r;
      s_trap_free_due_r <= a_trap_free_due_r;
      s_start_byte_r    <= a_start_byte_r;
      s_end_byte_r      <= a_end_byte_r;
    end
  end

  assign o_stream_valid         = s_valid_r;
  assign o_stream_entry         = s_entry_r;
  assign o_stream_store         = s_store_r;
  assign o_stream_vd            = s_vd_r;
  assign o_stream_masked        = s_masked_r;
  assign o_stream_eew           = s_eew_r;
  assign o_stream_rot           = s_base_r[1:0];
  assign o_stream_word_base     = s_base_r[ADDR_W-1:2];
  assign o_stream_start_byte    = s_start_byte_r;
  assign o_stream_end_byte      = s_end_byte_r;
  assign o_stream_elem          = s_elem_r;
  assign o_stream_indexed       = s_indexed_r;
  assign o_stream_index_eew     = s_index_eew_r;
  assign o_stream_vs2           = s_vs2_r;
  assign o_stream_base          = s_base_r;
  assign o_stream_stride        = s_stride_r;
  assign o_stream_first_addr    = s_first_addr_r;
  assign o_stream_vstart        = s_vstart_r;
  assign o_stream_vl            = s_vl_r;
  assign o_stream_check_each    = s_check_each_r;
  assign o_stream_trap_free_due = s_trap_free_due_r;

  // ===========================================================================
  // Next element access
  // ===========================================================================

  always_comb begin
    o_next_valid      = (a_state_r == A_READY) && a_elem && !a_flush && !a_halt;
    o_next.entry      = a_entry_r;
    o_next.store      = a_store_r;
    o_next.indexed    = a_elem && (a_op_r != LSU_STRIDED);
    o_next.masked     = a_masked_r;
    o_next.eew        = a_eew_r;
    o_next.index_eew  = a_index_eew_r;
    o_next.vs2        = a_vs2_r;
    o_next.base       = a_base_r;
    o_next.stride     = a_stride_r;
    o_next.first_addr = span_first_r[ADDR_W-1:0];
    o_next.vstart     = a_vstart_r;
    o_next.vl         = a_vl_r;
    o_next.check_each = a_check_each_r;
  end

  // ===========================================================================
  // Element checker
  // ===========================================================================

  chv_lsu_word_check u_word_check (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_hand_over      (a_hand_over),
    .i_hand_mode      (a_mode_r),
    .i_hand_vstart    (a_vstart_r),
    .i_hand_addr      (a_range_addr_r),
    .i_hand_start_byte(a_start_byte_r),
    .i_hand_end_byte  (a_end_byte_r),
    .i_stream_valid   (s_valid_r),
    .i_stream_flush   (s_flush),
    .i_stream_elem    (s_elem_r),
    .i_stream_entry   (s_entry_r),
    .i_stream_store   (s_store_r),
    .i_stream_masked  (s_masked_r),
    .i_stream_ff      (s_ff_r),
    .i_stream_eew     (s_eew_r),
    .i_stream_vl      (s_vl_r),
    .i_stream_end_byte(s_end_byte_r),
    .i_rd_limit       (i_rd_limit),
    .i_v0             (i_v0),
    .o_pmp_issue      (c_pmp_issue),
    .o_pmp_addr       (c_pmp_addr),
    .i_allow          (allow_r),
    .o_check_byte     (o_check_byte),
    .o_check_final    (o_check_final),
    .o_check_fault    (o_check_fault),
    .o_fault_cause    (o_fault_cause),
    .o_fault_tval     (o_fault_tval),
    .o_fault_vstart   (o_fault_vstart),
    .o_trap_free      (o_check_trap_free),
    .o_ff_vl          (o_check_ff_vl),
    .o_ff_vl_value    (o_check_ff_vl_value)
  );

  // ===========================================================================
  // Events
  // ===========================================================================

  // Empty accesses and passed range checks are trap-free at once
  always_comb begin
    a_trap_free = 1'b0;
    a_ff_vl     = 1'b0;
    if (!a_flush && !a_halt) begin
      if (a_state_r == A_GEOM) begin
        a_trap_free = g_empty;
      end else if (a_state_r == A_ANSWER) begin
        a_trap_free = allow_r && !g_misaligned;
      end
      a_ff_vl = a_trap_free && (a_op_r == LSU_UNIT_FF);
    end
  end

  assign o_trap_free       = a_trap_free;
  assign o_trap_free_entry = a_entry_r;
  assign o_ff_vl           = a_ff_vl;
  assign o_ff_vl_entry     = a_entry_r;
  assign o_ff_vl_value     = a_vl_r;
  assign o_halted          = a_halt;
  assign o_halted_entry    = a_entry_r;
  assign o_halted_vstart   = a_vstart_r;
  assign o_busy            = (a_state_r != A_EMPTY) || s_valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Assertions are not design logic
  // verilator coverage_off
`ifndef SYNTHESIS
  chv_lsu_pmp_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {c_pmp_issue, i_elem_pmp_req, a_pmp_issue}
  ));

  chv_lsu_pmp_len_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pmp_valid |-> (o_pmp_len != '0));

  chv_lsu_element_walkers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(c_pmp_issue && i_elem_pmp_req));

  chv_lsu_ready_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_disp_ready |-> (a_state_r == A_EMPTY) || ((a_state_r == A_READY) && !s_valid_r));

  chv_lsu_dispatch_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_disp_valid && o_disp_ready) |-> (i_disp_uop.unit == UNIT_LSU));
`endif
  // verilator coverage_on

endmodule
