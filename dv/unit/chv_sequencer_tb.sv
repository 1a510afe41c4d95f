// =============================================================================
// chv_sequencer_tb.sv : window, chaining and commit checks for the sequencer
// =============================================================================

module chv_sequencer_tb;

  import chv_pkg::*;

  localparam int unsigned CYCLES   = 20000;
  localparam int unsigned W        = WIN_DEPTH;
  localparam int unsigned BMAX     = 255;

  // ===========================================================================
  // Clock, reset and ports
  // ===========================================================================

  logic                                      clk;
  logic                                      rst_n;
  logic                                      alloc_valid;
  uop_t                                      alloc_uop;
  logic                                      alloc_ready;
  logic [WIN_PTR_W-1:0]                      alloc_ptr;
  logic                                      resolve_ok;
  logic [WIN_IDX_W-1:0]                      resolve_entry;
  logic                                      commit;
  logic [WIN_IDX_W-1:0]                      commit_entry;
  logic                                      flush;
  logic [WIN_PTR_W-1:0]                      flush_ptr;
  logic [W-1:0]                              commit_ok;
  logic [W-1:0]                              trapped;
  cause_e [W-1:0]                            trap_cause;
  logic [W-1:0][XLEN-1:0]                    trap_tval;
  logic [W-1:0][VSTART_W-1:0]                trap_vstart;
  logic [W-1:0][XLEN-1:0]                    result;
  logic                                      ff_vl_valid;
  logic [WIN_IDX_W-1:0]                      ff_vl_entry;
  logic [VL_W-1:0]                           ff_vl_value;
  logic                                      empty;
  logic                                      store_pending;
  logic                                      access_pending;
  logic [NUM_UNITS-1:0]                      disp_valid;
  logic [NUM_UNITS-1:0][WIN_IDX_W-1:0]       disp_entry;
  uop_t [NUM_UNITS-1:0]                      disp_uop;
  logic [NUM_UNITS-1:0]                      disp_ready;
  unit_evt_t [NUM_UNITS-1:0]                 unit_evt;
  vrf_rd_req_t [NUM_UNITS-1:0]               rd_evt;
  vrf_wr_req_t [NUM_UNITS-1:0]               wr_evt;
  logic [WIN_IDX_W-1:0]                      head;
  logic [W-1:0][NUM_SRC-1:0][EG_LIMIT_W-1:0] rd_limit;
  logic [W-1:0][EG_LIMIT_W-1:0]              wr_limit;
  logic [W-1:0]                              may_write;
  logic [W-1:0]                              may_read;
  logic [W-1:0]                              flush_mask;
  logic                                      halt_req;
  logic [WIN_IDX_W-1:0]                      halt_req_entry;
  logic                                      halt;
  logic [WIN_IDX_W-1:0]                      halt_entry;
  logic                                      halted;
  logic                                      halted_wrote;
  logic [VSTART_W-1:0]                       halted_vstart;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  chv_sequencer dut (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_alloc_valid    (alloc_valid),
    .i_alloc_uop      (alloc_uop),
    .o_alloc_ready    (alloc_ready),
    .o_alloc_ptr      (alloc_ptr),
    .i_resolve_ok     (resolve_ok),
    .i_resolve_entry  (resolve_entry),
    .i_commit         (commit),
    .i_commit_entry   (commit_entry),
    .i_flush          (flush),
    .i_flush_ptr      (flush_ptr),
    .i_halt_req       (halt_req),
    .i_halt_entry     (halt_req_entry),
    .o_halt           (halt),
    .o_halt_entry     (halt_entry),
    .o_halted         (halted),
    .o_halted_wrote   (halted_wrote),
    .o_halted_vstart  (halted_vstart),
    .o_commit_ok      (commit_ok),
    .o_trapped        (trapped),
    .o_trap_cause     (trap_cause),
    .o_trap_tval      (trap_tval),
    .o_trap_vstart    (trap_vstart),
    .o_result         (result),
    .o_ff_vl_valid    (ff_vl_valid),
    .o_ff_vl_entry    (ff_vl_entry),
    .o_ff_vl_value    (ff_vl_value),
    .o_empty          (empty),
    .o_store_pending  (store_pending),
    .o_access_pending (access_pending),
    .o_disp_valid     (disp_valid),
    .o_disp_entry     (disp_entry),
    .o_disp_uop       (disp_uop),
    .i_disp_ready     (disp_ready),
    .i_unit_evt       (unit_evt),
    .i_rd_evt         (rd_evt),
    .i_wr_evt         (wr_evt),
    .o_head           (head),
    .o_rd_limit       (rd_limit),
    .o_wr_limit       (wr_limit),
    .o_may_write      (may_write),
    .o_may_read       (may_read),
    .o_flush_mask     (flush_mask)
  );

  // ===========================================================================
  // Reference model of the window
  // ===========================================================================

  int   m_head;
  int   m_tail;
  bit   m_live       [W];
  uop_t m_uop        [W];
  bit   m_resolved   [W];
  bit   m_committed  [W];
  bit   m_dispatched [W];
  bit   m_done       [W];
  bit   m_trap_free  [W];
  bit   m_trapped    [W];
  int   m_cause      [W];
  int   m_tval       [W];
  int   m_tvstart    [W];
  int   m_result     [W];
  int   m_rd_ptr     [W][NUM_SRC];
  int   m_wr_ptr     [W];
  int   m_own        [W];
  int   m_bound      [W];
  bit   m_mw_prev    [W];
  bit   m_mw_prev2   [W];
  int   m_rd_limit   [W][NUM_SRC];
  int   m_wr_limit   [W];
  bit   m_ff_valid;
  int   m_ff_entry;
  int   m_ff_value;

  // Stop episode: 0 none, 1 halt requested, 2 answer seen, O removed
  int   st_phase;
  int   st_o;
  int   st_o_ptr;
  bit   st_start;
  bit   m_ack;
  bit   m_ack_wrote;
  int   m_ack_vstart;
  int   n_stop;
  int   n_halt_unit;
  int   n_halt_discard;
  int   n_halt_done;
  int   n_halt_trap;

  int   errors;
  int   checks;
  int   n_alloc;
  int   n_commit;
  int   n_flush;
  int   n_done;
  int   n_trap;
  int   n_rd;
  int   n_wr;
  int   n_chain_wait;

  function automatic int age_of(int e);
    return (e - m_head) & (W - 1);
  endfunction

  function automatic int count_of();
    return (m_tail - m_head) & (2 * W - 1);
  endfunction

  function automatic bit is_older(int o, int e);
    return m_live[o] && m_live[e] && (age_of(o) < age_of(e));
  endfunction

  function automatic bit meet(eg_range_t a, eg_range_t b);
    if (!a.valid || !b.valid) return 0;
    return !((int'(a.hi) < int'(b.lo)) || (int'(b.hi) < int'(a.lo)));
  endfunction

  function automatic int min_int(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int max_int(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Read-after-write limit of operand k of entry e
  function automatic int exp_rd_limit(int e, int k);
    int lim = NUM_EGS;
    for (int o = 0; o < W; o++) begin
      if (is_older(o, e) && !m_done[o] && meet(m_uop[o].dst, m_uop[e].src[k]))
        lim = min_int(lim, m_wr_ptr[o]);
    end
    return lim;
  endfunction

  // Write-after-write and write-after-read limit of entry e
  function automatic int exp_wr_limit(int e);
    int lim = NUM_EGS;
    for (int o = 0; o < W; o++) begin
      if (is_older(o, e) && !m_done[o]) begin
        if (meet(m_uop[o].dst, m_uop[e].dst)) lim = min_int(lim, m_wr_ptr[o]);
        for (int k = 0; k < NUM_SRC; k++) begin
          if (meet(m_uop[o].src[k], m_uop[e].dst)) begin
            // Whole and mask operands never advance before completion
            lim = min_int(lim, (m_uop[o].src[k].whole || k == OPND_VM)
                               ? int'(m_uop[o].src[k].lo) : m_rd_ptr[o][k]);
          end
        end
      end
    end
    return lim;
  endfunction

  function automatic bit exp_may_write(int e);
    if (!m_live[e] || !m_resolved[e]) return 0;
    for (int o = 0; o < W; o++) begin
      if (is_older(o, e) && !m_committed[o]) return 0;
    end
    return 1;
  endfunction

  // Half-width cycles per EG and fixed cost, as the commit rule states them
  function automatic int beats(uop_t u);
    case (u.unit)
      UNIT_MUL: return (u.vtype.vsew == SEW_8) ? 2 : (u.vtype.vsew == SEW_16) ? 4 : 8;
      UNIT_FPU: return (u.op == OP_W'(FPU_REDOSUM)) ? 6 : 2;
      UNIT_LSU: begin
        // Indexed: one element a cycle, so the elements of an EG at SEW
        if (u.op inside {OP_W'(LSU_INDEXED_UNORD), OP_W'(LSU_INDEXED_ORD)}) begin
          return (u.vtype.vsew == SEW_8) ? 4 : (u.vtype.vsew == SEW_16) ? 2 : 1;
        end
        return (u.op == OP_W'(LSU_STRIDED)) ? 4 : 1;
      end
      UNIT_PERM: return (u.op inside {OP_W'(PERM_RGATHER), OP_W'(PERM_RGATHEREI16)}) ? 7 : 2;
      default:  return 2;
    endcase
  endfunction

  function automatic int fixed_cost(uop_t u);
    case (u.unit)
      UNIT_MUL:  return 7;
      UNIT_FPU:  return (u.op inside {OP_W'(FPU_REDUSUM), OP_W'(FPU_REDMIN), OP_W'(FPU_REDMAX)}) ? 21 : 5;
      UNIT_LSU:  return (u.op inside {OP_W'(LSU_INDEXED_UNORD), OP_W'(LSU_INDEXED_ORD)}) ? 8 : 4;
      UNIT_PERM: return 5;
      default:   return (u.op inside {[OP_W'(ALU_REDSUM) : OP_W'(ALU_WREDSUM)]}) ? 10 : 5;
    endcase
  endfunction

  // The first EG of the destination has been written
  function automatic bit started(int e);
    return m_uop[e].dst.valid && (m_wr_ptr[e] != int'(m_uop[e].dst.lo));
  endfunction

  function automatic int exp_own(int e);
    int left = 0;
    if (!m_live[e]) return BMAX;
    if (m_uop[e].unit == UNIT_MUL && m_uop[e].op inside {OP_W'(MUL_DIVU), OP_W'(MUL_DIV),
                                                          OP_W'(MUL_REMU), OP_W'(MUL_REM)})
      return BMAX;
    if (m_done[e]) return 0;
    if (m_uop[e].dst.valid) left = int'(m_uop[e].dst.hi) + 1 - m_wr_ptr[e];
    for (int k = 0; k < RD_SLOTS; k++) begin
      if (m_uop[e].src[k].valid) left = max_int(left, int'(m_uop[e].src[k].hi) + 1 - m_rd_ptr[e][k]);
    end
    // A unit-stride load that is trap-free and streaming: latency and the
    // extra word of a misaligned base paid, one cycle to report done
    if (m_uop[e].unit == UNIT_LSU && m_uop[e].op == OP_W'(LSU_UNIT) && !m_uop[e].mem_store
        && m_trap_free[e] && started(e))
      return min_int(BMAX, left + 1);
    return min_int(BMAX, left * beats(m_uop[e]) + fixed_cost(m_uop[e]));
  endfunction

  function automatic int exp_bound(int e);
    int dep = 0;
    if (!m_live[e]) return BMAX;
    if (m_done[e]) return 0;
    for (int o = 0; o < W; o++) begin
      bit linked;
      linked = (m_uop[o].unit == m_uop[e].unit) || meet(m_uop[o].dst, m_uop[e].dst);
      for (int k = 0; k < NUM_SRC; k++) begin
        linked |= meet(m_uop[o].dst, m_uop[e].src[k]) || meet(m_uop[o].src[k], m_uop[e].dst);
      end
      if (is_older(o, e) && !m_done[o] && linked) dep = max_int(dep, m_bound[o]);
    end
    return min_int(BMAX, m_own[e] + dep + 3);
  endfunction

  // Two cycles of write permission behind the bound's pointers allow two
  // cycles over the limit
  function automatic bit exp_commit_ok(int e);
    int limit = (m_mw_prev[e] && m_mw_prev2[e]) ? COMMIT_BOUND + 2 : COMMIT_BOUND;
    return m_live[e] && m_resolved[e] && m_trap_free[e] && !m_trapped[e]
        && (m_bound[e] <= limit) && (!m_uop[e].scalar_dst || m_done[e]);
  endfunction

  function automatic bit exp_halt();
    int e = st_o;
    return st_phase == 1 && !m_ack && m_live[e] && m_resolved[e] && m_dispatched[e] && !m_done[e]
        && !m_trapped[e];
  endfunction

  // Reductions, scans and compress restart from element zero
  function automatic bit from_zero(uop_t u);
    return (u.unit == UNIT_ALU && u.op inside {[OP_W'(ALU_REDSUM) : OP_W'(ALU_WREDSUM)]})
        || (u.unit == UNIT_FPU && u.op inside {[OP_W'(FPU_REDOSUM) : OP_W'(FPU_REDMAX)]})
        || (u.unit == UNIT_PERM && u.op inside {OP_W'(PERM_COMPRESS), OP_W'(PERM_IOTA),
                                                 OP_W'(PERM_MSBF), OP_W'(PERM_MSIF),
                                                 OP_W'(PERM_MSOF), OP_W'(PERM_CPOP),
                                                 OP_W'(PERM_FIRST)});
  endfunction

  function automatic int finished_length(uop_t u);
    int n = int'(u.vl);
    if (u.unit == UNIT_LSU && u.mem_nregs != 0) n = int'(u.mem_nregs) * VLENB / (1 << u.eew[1:0]);
    if (n < int'(u.vstart)) n = int'(u.vstart);
    return (n > VLEN - 1) ? VLEN - 1 : n;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic eg_range_t rand_range(bit allow_whole);
    eg_range_t r;
    int        reg_num;
    int        regs;
    regs    = 1 << $urandom_range(0, 2);
    reg_num = $urandom_range(0, 11 / regs) * regs;
    r.valid = 1'b1;
    r.whole = allow_whole && ($urandom_range(0, 5) == 0);
    r.lo    = EG_ADDR_W'(reg_num * EGS_PER_REG);
    r.hi    = EG_ADDR_W'(reg_num * EGS_PER_REG + regs * EGS_PER_REG - 1);
    return r;
  endfunction

  function automatic uop_t rand_uop();
    uop_t u;
    int   kind;
    u            = '0;
    u.unit       = unit_e'(UNIT_W'($urandom_range(0, NUM_UNITS - 1)));
    u.vtype.vsew = sew_e'(3'($urandom_range(0, 2)));
    u.op         = OP_W'($urandom_range(0, 3));
    u.trap_free  = 1'b1;
    u.instr      = $urandom();
    u.tag        = TAG_W'($urandom());
    u.vl         = VL_W'($urandom_range(1, VLEN));
    u.vstart     = ($urandom_range(0, 3) == 0) ? VSTART_W'($urandom_range(0, VLEN - 1)) : '0;
    kind         = $urandom_range(0, 9);
    if (u.unit == UNIT_ALU && kind == 2) u.op = OP_W'(ALU_REDSUM);
    if (u.unit == UNIT_PERM && kind == 2) u.op = OP_W'(PERM_IOTA);
    if (u.unit == UNIT_MUL && kind == 0) u.op = OP_W'(MUL_DIV);
    if (u.unit == UNIT_FPU && kind == 1) u.op = OP_W'(FPU_REDOSUM);
    if (u.unit == UNIT_LSU) begin
      u.op        = (kind < 3) ? OP_W'(LSU_UNIT_FF) : (kind < 5) ? OP_W'(LSU_STRIDED)
                  : (kind == 5) ? OP_W'(LSU_INDEXED_UNORD) : OP_W'(LSU_UNIT);
      if (kind == 8) begin
        u.op        = OP_W'(LSU_WHOLE);
        u.mem_nregs = 4'(1 << $urandom_range(0, 3));
        u.eew       = sew_e'(3'($urandom_range(0, 2)));
      end
      u.trap_free = 1'b0;
      u.mem_store = ($urandom_range(0, 2) == 0);
      if (u.mem_store) begin
        u.src[OPND_VS3] = rand_range(0);
      end else begin
        u.dst = rand_range(0);
      end
    end else begin
      u.src[OPND_VS1] = ($urandom_range(0, 3) != 0) ? rand_range(1) : '0;
      u.src[OPND_VS2] = rand_range(1);
      u.src[OPND_VS3] = ($urandom_range(0, 4) == 0) ? rand_range(0) : '0;
      if (kind == 9) begin
        u.scalar_dst = 1'b1;
      end else begin
        u.dst = rand_range(0);
      end
    end
    if ($urandom_range(0, 3) == 0) begin
      u.src[OPND_VM] = '{valid: 1'b1, whole: 1'b0, lo: '0, hi: EG_ADDR_W'(3)};
    end
    return u;
  endfunction

  // Fake units, one instruction each
  bit f_busy      [NUM_UNITS];
  bit f_halted    [NUM_UNITS];
  bit f_tf_sent   [NUM_UNITS];
  bit f_ff_sent   [NUM_UNITS];
  int f_entry     [NUM_UNITS];
  int f_rd_next   [NUM_UNITS][RD_SLOTS];
  int f_rd_end    [NUM_UNITS][RD_SLOTS];
  int f_wr_next   [NUM_UNITS];
  int f_wr_end    [NUM_UNITS];
  int f_halt_wait [NUM_UNITS];

  // Driven events, kept for the model update
  bit s_alloc;
  bit s_resolve;
  bit s_commit;
  bit s_flush;
  int s_flush_ptr;

  function automatic int first_uncommitted();
    for (int a = 0; a < count_of(); a++) begin
      int e = (m_head + a) & (W - 1);
      if (!m_committed[e]) return e;
    end
    return -1;
  endfunction

  task automatic drive();
    int  oldest;
    bit  want_flush;
    alloc_valid   = 1'b0;
    alloc_uop     = '0;
    resolve_ok    = 1'b0;
    resolve_entry = '0;
    commit        = 1'b0;
    commit_entry  = '0;
    flush         = 1'b0;
    flush_ptr     = '0;
    disp_ready    = '0;
    unit_evt      = '0;
    rd_evt        = '0;
    wr_evt        = '0;
    s_flush       = 0;
    s_commit      = 0;
    s_resolve     = 0;
    s_alloc       = 0;
    halt_req      = 1'b0;
    halt_req_entry = '0;
    st_start      = 0;

    // Stop episodes, as the trap control runs them: trim, halt, remove
    if (st_phase == 0 && first_uncommitted() >= 0 && $urandom_range(0, 60) == 0) begin
      st_start = 1;
      st_o     = first_uncommitted();
      st_o_ptr = (m_head + age_of(st_o)) & (2 * W - 1);
    end

    // Issue side: resolve in order, commit in order, flush on a trap or a kill
    for (int a = 0; a < count_of() && st_phase == 0 && !st_start; a++) begin
      int e = (m_head + a) & (W - 1);
      if (!m_resolved[e]) begin
        if ($urandom_range(0, 2) == 0) begin
          resolve_ok    = 1'b1;
          resolve_entry = WIN_IDX_W'(e);
          s_resolve     = 1;
        end
        break;
      end
    end

    oldest     = first_uncommitted();
    want_flush = 0;
    if (st_start) begin
      want_flush  = 1;
      s_flush_ptr = (st_o_ptr + 1) & (2 * W - 1);
    end else if (st_phase == 1) begin
      halt_req       = 1'b1;
      halt_req_entry = WIN_IDX_W'(st_o);
    end else if (st_phase == 2) begin
      want_flush  = 1;
      s_flush_ptr = st_o_ptr;
    end else if (oldest >= 0 && m_trapped[oldest] && $urandom_range(0, 1) == 0) begin
      want_flush  = 1;
      s_flush_ptr = (m_head + age_of(oldest)) & (2 * W - 1);
    end else if (oldest >= 0 && $urandom_range(0, 60) == 0) begin
      want_flush  = 1;
      s_flush_ptr = (m_head + age_of(oldest) + $urandom_range(0, count_of() - age_of(oldest)))
                  & (2 * W - 1);
    end else if (oldest >= 0 && exp_commit_ok(oldest) && $urandom_range(0, 2) != 0) begin
      commit       = 1'b1;
      commit_entry = WIN_IDX_W'(oldest);
      s_commit     = 1;
    end

    if (want_flush) begin
      flush     = 1'b1;
      flush_ptr = WIN_PTR_W'(s_flush_ptr);
      s_flush   = 1;
    end else if (st_phase != 0) begin
      alloc_valid = 1'b0;
    end else if (count_of() < W && $urandom_range(0, 1) == 0) begin
      alloc_valid = 1'b1;
      alloc_uop   = rand_uop();
      s_alloc     = 1;
    end else if ($urandom_range(0, 5) == 0) begin
      alloc_valid = 1'b1;
      alloc_uop   = rand_uop();
      s_alloc     = (count_of() < W);
    end

    // Units
    for (int u = 0; u < NUM_UNITS; u++) begin
      disp_ready[u] = !f_busy[u] && ($urandom_range(0, 2) != 0);

      if (f_busy[u] && !f_halted[u]) begin
        int   e = f_entry[u];
        uop_t x = m_uop[e];
        bit   reads_left = 0;

        // Halt after a few cycles of draining, reporting a made-up boundary
        if (exp_halt() && e == st_o) begin
          if (f_halt_wait[u] < 0) f_halt_wait[u] = $urandom_range(0, 5);
          if (f_halt_wait[u] == 0) begin
            int below = $urandom_range(0, 2);
            unit_evt[u].halted        = 1'b1;
            unit_evt[u].halted_entry  = WIN_IDX_W'(e);
            unit_evt[u].halted_wrote  = (below != 0) && !from_zero(x);
            unit_evt[u].halted_vstart = unit_evt[u].halted_wrote
                ? VSTART_W'($urandom_range(int'(x.vstart), VLEN - 1)) : x.vstart;
            continue;
          end
        end

        for (int k = 0; k < RD_SLOTS; k++) begin
          if (x.src[k].valid && f_rd_next[u][k] <= f_rd_end[u][k]) begin
            int addr = f_rd_next[u][k];
            reads_left = 1;
            if (x.src[k].whole) addr = $urandom_range(int'(x.src[k].lo), int'(x.src[k].hi));
            if (addr < m_rd_limit[e][k] && $urandom_range(0, 3) != 0) begin
              rd_evt[u].valid         = 1'b1;
              rd_evt[u].entry         = WIN_IDX_W'(e);
              rd_evt[u].slot_valid[k] = 1'b1;
              rd_evt[u].addr[k]       = EG_ADDR_W'(addr);
            end else if (addr >= m_rd_limit[e][k]) begin
              n_chain_wait++;
            end
          end
        end

        if (x.dst.valid && f_wr_next[u] <= f_wr_end[u] && f_wr_next[u] < m_wr_limit[e]
            && may_write[e] && $urandom_range(0, 2) != 0) begin
          wr_evt[u].valid = 1'b1;
          wr_evt[u].entry = WIN_IDX_W'(e);
          wr_evt[u].addr  = EG_ADDR_W'(f_wr_next[u]);
        end

        if (u == UNIT_LSU && !m_trap_free[e] && !f_tf_sent[u]) begin
          if ($urandom_range(0, 40) == 0) begin
            unit_evt[u].trap        = 1'b1;
            unit_evt[u].trap_entry  = WIN_IDX_W'(e);
            unit_evt[u].trap_cause  = CAUSE_LOAD_FAULT;
            unit_evt[u].trap_tval   = $urandom();
            unit_evt[u].trap_vstart = VSTART_W'($urandom());
          end else if ($urandom_range(0, 4) == 0) begin
            unit_evt[u].trap_free       = 1'b1;
            unit_evt[u].trap_free_entry = WIN_IDX_W'(e);
          end
        end

        if (u == UNIT_LSU && x.op == OP_W'(LSU_UNIT_FF) && f_tf_sent[u] && !f_ff_sent[u]) begin
          unit_evt[u].ff_vl       = 1'b1;
          unit_evt[u].ff_vl_entry = WIN_IDX_W'(e);
          unit_evt[u].ff_vl_value = VL_W'($urandom());
        end

        if (!reads_left && !rd_evt[u].valid && !(x.dst.valid && f_wr_next[u] <= f_wr_end[u])
            && (m_trap_free[e] || f_tf_sent[u]) && !unit_evt[u].trap && !wr_evt[u].valid
            && $urandom_range(0, 1) == 0) begin
          unit_evt[u].done        = 1'b1;
          unit_evt[u].done_entry  = WIN_IDX_W'(e);
          unit_evt[u].done_result = $urandom();
        end
      end
    end
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  task automatic expect_eq(string what, int got, int want);
    checks++;
    if (got !== want) begin
      errors++;
      if (errors < 20) $error("%0t %s: got %0d, want %0d", $time, what, got, want);
    end
  endtask

  task automatic check();
    int fdepth;
    fdepth = (s_flush_ptr - m_head) & (2 * W - 1);
    expect_eq("alloc_ready", alloc_ready, count_of() < W);
    expect_eq("alloc_ptr", alloc_ptr, m_tail);
    expect_eq("head", head, m_head & (W - 1));
    expect_eq("empty", empty, count_of() == 0);

    for (int e = 0; e < W; e++) begin
      bit st = 0;
      bit ac = 0;
      expect_eq($sformatf("flush_mask[%0d]", e), flush_mask[e],
                s_flush && m_live[e] && age_of(e) >= fdepth);
      expect_eq($sformatf("may_write[%0d]", e), may_write[e], exp_may_write(e));
      expect_eq($sformatf("may_read[%0d]", e), may_read[e], m_live[e] && m_resolved[e]);
      expect_eq($sformatf("commit_ok[%0d]", e), commit_ok[e], exp_commit_ok(e));
      expect_eq($sformatf("bound[%0d]", e), dut.u_work.bound_r[e], m_bound[e]);
      expect_eq($sformatf("trapped[%0d]", e), trapped[e], m_live[e] && m_trapped[e]);
      expect_eq($sformatf("wr_limit[%0d]", e), wr_limit[e], m_wr_limit[e]);
      for (int k = 0; k < NUM_SRC; k++) begin
        expect_eq($sformatf("rd_limit[%0d][%0d]", e, k), rd_limit[e][k], m_rd_limit[e][k]);
      end
      if (m_live[e] && m_trapped[e]) begin
        expect_eq("trap_tval", trap_tval[e], m_tval[e]);
        expect_eq("trap_vstart", trap_vstart[e], m_tvstart[e]);
        expect_eq("trap_cause", trap_cause[e], m_cause[e]);
      end
      if (m_live[e] && m_done[e]) expect_eq("result", result[e], m_result[e]);
    end

    begin
      bit st = 0;
      bit ac = 0;
      for (int e = 0; e < W; e++) begin
        if (m_live[e] && !m_done[e] && m_uop[e].unit == UNIT_LSU) begin
          ac = 1;
          st |= m_uop[e].mem_store;
        end
      end
      expect_eq("store_pending", store_pending, st);
      expect_eq("access_pending", access_pending, ac);
    end

    expect_eq("halt", halt, exp_halt());
    if (exp_halt()) expect_eq("halt_entry", halt_entry, st_o);
    expect_eq("halted", halted, m_ack);
    if (m_ack) begin
      expect_eq("halted_wrote", halted_wrote, m_ack_wrote);
      expect_eq("halted_vstart", halted_vstart, m_ack_vstart);
    end

    expect_eq("ff_vl_valid", ff_vl_valid, m_ff_valid);
    if (m_ff_valid) begin
      expect_eq("ff_vl_entry", ff_vl_entry, m_ff_entry);
      expect_eq("ff_vl_value", ff_vl_value, m_ff_value);
    end

    // Oldest undispatched entry per unit, skipping entries flushed now
    for (int u = 0; u < NUM_UNITS; u++) begin
      int want = -1;
      for (int a = count_of() - 1; a >= 0; a--) begin
        int e = (m_head + a) & (W - 1);
        if (!m_dispatched[e] && m_uop[e].unit == unit_e'(UNIT_W'(u))
            && !(s_flush && a >= fdepth) && !(st_phase == 1 && e == st_o))
          want = e;
      end
      expect_eq($sformatf("disp_valid[%0d]", u), disp_valid[u], want >= 0);
      if (want >= 0) begin
        expect_eq($sformatf("disp_entry[%0d]", u), disp_entry[u], want);
        expect_eq($sformatf("disp_tag[%0d]", u), disp_uop[u].tag, m_uop[want].tag);
      end
    end
  endtask

  // ===========================================================================
  // Model update at the clock edge
  // ===========================================================================

  task automatic update();
    int   fdepth;
    int   nxt_own   [W];
    int   nxt_bound [W];
    bit   nxt_mw    [W];
    int   nxt_rd    [W][NUM_SRC];
    int   nxt_wr    [W];
    bit   gone      [W];
    int   fl_e;
    bit   free_now;

    bit   answer;
    bit   answer_wrote;
    int   answer_vstart;
    int   phase_nxt;

    fdepth   = (s_flush_ptr - m_head) & (2 * W - 1);
    free_now = count_of() > 0 && m_done[m_head & (W - 1)] && m_committed[m_head & (W - 1)];

    // Halt answer: the sequencer's own for entries no unit can have written,
    // else the unit's report, a trap or completion
    answer        = 0;
    answer_wrote  = 0;
    answer_vstart = 0;
    if (st_phase == 1 && !m_ack) begin
      int   e = st_o;
      uop_t x = m_uop[e];
      bit   unit_halted = 0;
      for (int u = 0; u < NUM_UNITS; u++) begin
        if (f_busy[u] && f_entry[u] == e && unit_evt[u].halted) begin
          unit_halted   = 1;
          answer_wrote  = unit_evt[u].halted_wrote;
          answer_vstart = unit_evt[u].halted_vstart;
        end
      end
      answer = 1;
      if (!m_live[e] || !m_resolved[e] || !m_dispatched[e]) begin
        answer_wrote  = 0;
        answer_vstart = x.vstart;
        n_halt_discard++;
      end else if (unit_halted) begin
        if (!answer_wrote) answer_vstart = x.vstart;
        n_halt_unit++;
      end else if (m_trapped[e]) begin
        answer_wrote  = 1;
        answer_vstart = m_tvstart[e];
        n_halt_trap++;
      end else if (m_done[e]) begin
        answer_wrote  = !from_zero(x);
        answer_vstart = from_zero(x) ? int'(x.vstart) : finished_length(x);
        n_halt_done++;
      end else begin
        answer = 0;
      end
    end

    phase_nxt = st_phase;
    if (st_start) begin
      phase_nxt = 1;
      n_stop++;
    end else if (st_phase == 1 && m_ack) begin
      phase_nxt = 2;
    end else if (st_phase == 2) begin
      phase_nxt = 0;
    end

    for (int u = 0; u < NUM_UNITS; u++) begin
      if (f_busy[u] && exp_halt() && f_entry[u] == st_o && f_halt_wait[u] > 0) f_halt_wait[u]--;
      if (f_busy[u] && unit_evt[u].halted) f_halted[u] = 1;
    end

    // Registered values, from the state before the edge
    for (int e = 0; e < W; e++) begin
      nxt_own[e]   = exp_own(e);
      nxt_bound[e] = exp_bound(e);
      nxt_mw[e]    = exp_may_write(e);
      gone[e]      = !m_live[e] || (s_flush && age_of(e) >= fdepth)
                  || (e == (m_head & (W - 1)) && m_done[e] && m_committed[e]);
      nxt_wr[e]    = gone[e] ? 0 : exp_wr_limit(e);
      for (int k = 0; k < NUM_SRC; k++) nxt_rd[e][k] = gone[e] ? 0 : exp_rd_limit(e, k);
    end

    m_ff_valid = 0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (unit_evt[u].ff_vl) begin
        fl_e = unit_evt[u].ff_vl_entry;
        if (!(s_flush && age_of(fl_e) >= fdepth)) begin
          m_ff_valid = 1;
          m_ff_entry = fl_e;
          m_ff_value = unit_evt[u].ff_vl_value;
        end
      end
    end

    // Unit events
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (f_busy[u]) begin
        int e = f_entry[u];
        if (rd_evt[u].valid) begin
          n_rd++;
          for (int k = 0; k < RD_SLOTS; k++) begin
            if (rd_evt[u].slot_valid[k]) begin
              if (!m_uop[e].src[k].whole)
                m_rd_ptr[e][k] = max_int(m_rd_ptr[e][k], int'(rd_evt[u].addr[k]) + 1);
              f_rd_next[u][k]++;
            end
          end
        end
        if (wr_evt[u].valid) begin
          n_wr++;
          m_wr_ptr[e] = max_int(m_wr_ptr[e], int'(wr_evt[u].addr) + 1);
          f_wr_next[u]++;
        end
        if (unit_evt[u].trap_free) begin
          m_trap_free[e] = 1;
          f_tf_sent[u]   = 1;
        end
        if (unit_evt[u].ff_vl) f_ff_sent[u] = 1;
        if (unit_evt[u].trap) begin
          n_trap++;
          m_trapped[e] = 1;
          m_cause[e]   = unit_evt[u].trap_cause;
          m_tval[e]    = unit_evt[u].trap_tval;
          m_tvstart[e] = unit_evt[u].trap_vstart;
          f_halted[u]  = 1;
        end
        if (unit_evt[u].done) begin
          n_done++;
          m_done[e]      = 1;
          m_trap_free[e] = 1;
          m_result[e]    = unit_evt[u].done_result;
          f_busy[u]      = 0;
        end
      end
    end

    if (s_resolve) m_resolved[resolve_entry] = 1;
    if (s_commit) begin
      m_committed[commit_entry] = 1;
      n_commit++;
    end

    // Dispatch
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (disp_valid[u] && disp_ready[u]) begin
        int   e = disp_entry[u];
        uop_t x = m_uop[e];
        m_dispatched[e] = 1;
        f_busy[u]       = 1;
        f_halted[u]     = 0;
        f_halt_wait[u]  = -1;
        f_tf_sent[u]    = 0;
        f_ff_sent[u]    = 0;
        f_entry[u]      = e;
        for (int k = 0; k < RD_SLOTS; k++) begin
          // Skip a prestart EG or stop short for a tail now and then
          f_rd_next[u][k] = int'(x.src[k].lo) + (($urandom_range(0, 7) == 0) ? 1 : 0);
          f_rd_end[u][k]  = int'(x.src[k].hi) - (($urandom_range(0, 7) == 0) ? 1 : 0);
        end
        f_wr_next[u] = int'(x.dst.lo) + (($urandom_range(0, 7) == 0) ? 1 : 0);
        f_wr_end[u]  = int'(x.dst.hi) - (($urandom_range(0, 7) == 0) ? 1 : 0);
      end
    end

    // Flush, free, allocate
    if (s_flush) begin
      n_flush++;
      for (int e = 0; e < W; e++) begin
        if (m_live[e] && age_of(e) >= fdepth) begin
          m_live[e] = 0;
          for (int u = 0; u < NUM_UNITS; u++) begin
            if (f_busy[u] && f_entry[u] == e) f_busy[u] = 0;
          end
        end
      end
      m_tail = s_flush_ptr;
    end

    if (free_now) begin
      m_live[m_head & (W - 1)] = 0;
      m_head = (m_head + 1) & (2 * W - 1);
    end

    if (s_alloc) begin
      int e = m_tail & (W - 1);
      n_alloc++;
      m_live[e]       = 1;
      m_uop[e]        = alloc_uop;
      m_resolved[e]   = 0;
      m_committed[e]  = 0;
      m_dispatched[e] = 0;
      m_done[e]       = 0;
      m_trap_free[e]  = alloc_uop.trap_free;
      m_trapped[e]    = 0;
      m_wr_ptr[e]     = int'(alloc_uop.dst.lo);
      for (int k = 0; k < NUM_SRC; k++) m_rd_ptr[e][k] = int'(alloc_uop.src[k].lo);
      m_tail = (m_tail + 1) & (2 * W - 1);
    end

    if (!halt_req) begin
      m_ack = 0;
    end else if (answer) begin
      m_ack        = 1;
      m_ack_wrote  = answer_wrote;
      m_ack_vstart = answer_vstart;
    end
    st_phase = phase_nxt;

    for (int e = 0; e < W; e++) begin
      m_own[e]      = nxt_own[e];
      m_bound[e]    = nxt_bound[e];
      m_mw_prev2[e] = m_mw_prev[e];
      m_mw_prev[e]  = nxt_mw[e];
      m_wr_limit[e] = nxt_wr[e];
      for (int k = 0; k < NUM_SRC; k++) m_rd_limit[e][k] = nxt_rd[e][k];
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  task automatic model_reset();
    m_head     = 0;
    m_tail     = 0;
    m_ff_valid = 0;
    s_flush    = 0;
    st_phase   = 0;
    st_start   = 0;
    m_ack      = 0;
    for (int e = 0; e < W; e++) begin
      m_live[e]     = 0;
      m_own[e]      = BMAX;
      m_bound[e]    = BMAX;
      m_mw_prev[e]  = 0;
      m_mw_prev2[e] = 0;
      m_wr_limit[e] = 0;
      for (int k = 0; k < NUM_SRC; k++) m_rd_limit[e][k] = 0;
    end
    for (int u = 0; u < NUM_UNITS; u++) f_busy[u] = 0;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    rst_n  = 1'b0;
    model_reset();
    drive();
    alloc_valid = 1'b0;
    flush       = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    expect_eq("alloc_ready in reset", alloc_ready, 0);
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Reset in mid-traffic once
      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        @(posedge clk);
        model_reset();
        @(negedge clk);
        rst_n = 1'b1;
      end
      drive();
      #1;
      check();
      @(posedge clk);
      update();
      @(negedge clk);
    end

    $display("chv_sequencer_tb: %0d allocs, %0d commits, %0d flushes, %0d done, %0d traps",
             n_alloc, n_commit, n_flush, n_done, n_trap);
    $display("chv_sequencer_tb: %0d read and %0d write events, %0d limit waits",
             n_rd, n_wr, n_chain_wait);
    $display("chv_sequencer_tb: %0d stops, halts %0d by unit, %0d discarded, %0d done, %0d trapped",
             n_stop, n_halt_unit, n_halt_discard, n_halt_done, n_halt_trap);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $error("chv_sequencer_tb: FAIL");
    else $display("chv_sequencer_tb: PASS");
    $finish;
  end

endmodule
