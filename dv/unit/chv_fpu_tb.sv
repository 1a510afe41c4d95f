// =============================================================================
// chv_fpu_tb.sv : FP16 unit testbench against SoftFloat vectors
// =============================================================================

module chv_fpu_tb;

  import chv_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned INSTR_CYCLES = 20000;
  localparam int unsigned HALT_PCT     = 15;
  localparam int unsigned STALL_PCT    = 20;
  localparam int unsigned SWITCH_PCT   = 2;
  localparam int unsigned BURST_PCT    = 5;
  localparam int unsigned MAX_GAP      = 3;

  localparam int unsigned VS1_REG = 2;
  localparam int unsigned VS2_REG = 4;
  localparam int unsigned VD_REG  = 8;

  string vector_file;

  logic i_clk;
  logic i_rst_n;

  initial i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                                                 half;
  logic                                                 disp_valid;
  logic [WIN_IDX_W-1:0]                                 disp_entry;
  uop_t                                                 disp_uop;
  logic                                                 disp_ready;
  logic [WIN_DEPTH-1:0][NUM_SRC-1:0][EG_LIMIT_W-1:0]    rd_limit;
  logic [WIN_DEPTH-1:0][EG_LIMIT_W-1:0]                 wr_limit;
  logic [WIN_DEPTH-1:0]                                 may_write;
  logic [WIN_DEPTH-1:0]                                 flush_mask;
  logic                                                 halt;
  logic [WIN_IDX_W-1:0]                                 halt_entry;
  vrf_rd_req_t                                          rd_req;
  logic                                                 rd_gnt;
  logic [RD_SLOTS-1:0][EG_W-1:0]                        rd_data;
  vrf_wr_req_t                                          wr_req;
  logic                                                 wr_gnt;
  logic [VLEN-1:0]                                      v0;
  unit_evt_t                                            evt;

  chv_fpu u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_half      (half),
      .i_disp_valid(disp_valid),
      .i_disp_entry(disp_entry),
      .i_disp_uop  (disp_uop),
      .o_disp_ready(disp_ready),
      .i_rd_limit  (rd_limit),
      .i_wr_limit  (wr_limit),
      .i_may_write (may_write),
      .i_flush_mask(flush_mask),
      .i_halt      (halt),
      .i_halt_entry(halt_entry),
      .o_rd_req    (rd_req),
      .i_rd_gnt    (rd_gnt),
      .i_rd_data   (rd_data),
      .o_wr_req    (wr_req),
      .i_wr_gnt    (wr_gnt),
      .i_v0        (v0),
      .o_evt       (evt)
  );

  // ===========================================================================
  // Register file
  // ===========================================================================

  logic [VLEN-1:0] vreg[NUM_VREGS];
  logic [4:0]      flags_seen;

  assign v0 = vreg[0];

  function automatic logic [EG_W-1:0] read_eg(logic [EG_ADDR_W-1:0] addr);
    return vreg[addr[EG_ADDR_W-1:2]][addr[1:0]*32+:32];
  endfunction

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < RD_SLOTS; k++) begin
      rd_data[k] <= (rd_req.valid && rd_gnt && rd_req.slot_valid[k]) ? read_eg(rd_req.addr[k]) :
                    'x;
    end
    if (wr_req.valid && wr_gnt) begin
      for (int b = 0; b < EG_W; b++) begin
        if (wr_req.bit_en[b]) begin
          vreg[wr_req.addr[EG_ADDR_W-1:2]][wr_req.addr[1:0]*32+b] <= wr_req.data[b];
        end
      end
      flags_seen <= flags_seen | wr_req.fflags;
    end
  end

  // Random stalls from the sequencer and the register file. As in the
  // sequencer, limits and may_write of the live entry only grow, and every
  // other entry has none.
  logic                 live;
  logic [WIN_IDX_W-1:0] live_entry;

  function automatic logic [EG_LIMIT_W-1:0] grow(logic [EG_LIMIT_W-1:0] limit);
    int unsigned next;
    next = int'(limit) + $urandom_range(16);
    return EG_LIMIT_W'((next > NUM_EGS) ? NUM_EGS : next);
  endfunction

  always_ff @(posedge i_clk) begin
    rd_gnt <= ($urandom_range(99) >= STALL_PCT);
    wr_gnt <= ($urandom_range(99) >= STALL_PCT);
    for (int e = 0; e < WIN_DEPTH; e++) begin
      if (!live || (live_entry != WIN_IDX_W'(e))) begin
        may_write[e] <= 1'b0;
        wr_limit[e]  <= '0;
        rd_limit[e]  <= '0;
      end else if ($urandom_range(99) >= STALL_PCT) begin
        may_write[e] <= 1'b1;
        wr_limit[e]  <= grow(wr_limit[e]);
        for (int k = 0; k < NUM_SRC; k++) begin
          rd_limit[e][k] <= grow(rd_limit[e][k]);
        end
      end
    end
  end

  // ===========================================================================
  // Width switching
  // ===========================================================================

  // Every pass of the vectors switches the width in its own pattern. A burst
  // is three switches with gaps of 1 to MAX_GAP cycles between them.
  typedef enum int {
    WIDTH_RARE,
    WIDTH_BURST,
    WIDTH_TOGGLE
  } width_mode_e;

  width_mode_e width_mode;
  int unsigned burst_left;
  int unsigned burst_wait;
  int unsigned burst_gap  [2];
  int unsigned burst_seen [MAX_GAP][MAX_GAP];

  always @(posedge i_clk) begin
    case (width_mode)
      WIDTH_RARE: begin
        if ($urandom_range(99) < SWITCH_PCT) begin
          half <= !half;
        end
      end
      WIDTH_TOGGLE: begin
        if ($urandom_range(1) == 1) begin
          half <= !half;
        end
      end
      default: begin
        if (burst_left == 0) begin
          if ($urandom_range(99) < BURST_PCT) begin
            burst_gap[0] = $urandom_range(1, MAX_GAP);
            burst_gap[1] = $urandom_range(1, MAX_GAP);
            half       <= !half;
            burst_left <= 2;
            burst_wait <= burst_gap[0] - 1;
          end
        end else if (burst_wait == 0) begin
          half       <= !half;
          burst_left <= burst_left - 1;
          burst_wait <= burst_gap[1] - 1;
          if (burst_left == 1) begin
            burst_seen[burst_gap[0]-1][burst_gap[1]-1]++;
          end
        end else begin
          burst_wait <= burst_wait - 1;
        end
      end
    endcase
  end

  // ===========================================================================
  // Vector record
  // ===========================================================================

  typedef struct {
    int              op;
    int              rm;
    int              sew;
    int              lmul;
    int              vl;
    int              vstart;
    int              vm;
    int              src1_vec;
    logic [15:0]     scalar;
    logic [127:0]    v0;
    logic [511:0]    vs1;
    logic [511:0]    vs2;
    logic [511:0]    vd;
    logic [511:0]    expect_vd;
    logic [4:0]      expect_flags;
  } vector_t;

  function automatic eg_range_t group(int reg_num, int regs, bit whole);
    eg_range_t r;
    r.valid = 1'b1;
    r.whole = whole;
    r.lo    = EG_ADDR_W'(reg_num * 4);
    r.hi    = EG_ADDR_W'(reg_num * 4 + regs * 4 - 1);
    return r;
  endfunction

  function automatic uop_t make_uop(vector_t v, int vstart);
    uop_t    u;
    fpu_op_e op;
    int      src_regs;
    int      dst_regs;
    bit      red;
    bit      macc;
    bit      cmp;
    op   = fpu_op_e'(v.op);
    red  = op inside {FPU_REDOSUM, FPU_REDUSUM, FPU_REDMIN, FPU_REDMAX};
    macc = op inside {FPU_MACC, FPU_NMACC, FPU_MSAC, FPU_NMSAC, FPU_MADD, FPU_NMADD, FPU_MSUB,
                      FPU_NMSUB};
    cmp  = op inside {FPU_MFEQ, FPU_MFNE, FPU_MFLT, FPU_MFLE, FPU_MFGT, FPU_MFGE};
    u = '0;
    u.unit        = UNIT_FPU;
    u.op          = OP_W'(v.op);
    u.vm          = 1'(v.vm);
    u.vd          = 5'(VD_REG);
    u.vs1         = 5'(VS1_REG);
    u.vs2         = 5'(VS2_REG);
    u.src1_kind   = v.src1_vec ? SRC_VEC : SRC_F;
    u.scalar      = {16'hFFFF, v.scalar};
    u.vtype.vsew  = (v.sew == 8) ? SEW_8 : SEW_16;
    u.vtype.vlmul = (v.lmul == 2) ? LMUL_2 : LMUL_1;
    u.vl          = VL_W'(v.vl);
    u.vstart      = VSTART_W'(vstart);
    u.frm         = frm_e'(v.rm);
    u.eew         = u.vtype.vsew;
    u.wide_dst    = op inside {FPU_WCVT_F_F, FPU_WCVT_XU_F, FPU_WCVT_X_F, FPU_WCVT_F_XU,
                               FPU_WCVT_F_X, FPU_WCVT_RTZ_XU_F, FPU_WCVT_RTZ_X_F};
    u.wide_src2   = op inside {FPU_NCVT_F_F, FPU_NCVT_ROD_F_F, FPU_NCVT_XU_F, FPU_NCVT_X_F,
                               FPU_NCVT_F_XU, FPU_NCVT_F_X, FPU_NCVT_RTZ_XU_F, FPU_NCVT_RTZ_X_F};
    u.mask_dst    = cmp;
    u.trap_free   = 1'b1;
    src_regs      = u.wide_src2 ? 2 * v.lmul : v.lmul;
    dst_regs      = cmp || red ? 1 : (u.wide_dst ? 2 * v.lmul : v.lmul);
    if (v.src1_vec || red) begin
      u.src[OPND_VS1] = group(VS1_REG, red ? 1 : v.lmul, red);
    end
    u.src[OPND_VS2] = group(VS2_REG, src_regs, 1'b0);
    if (macc) begin
      u.src[OPND_VS3] = group(VD_REG, dst_regs, 1'b0);
    end
    if (!v.vm) begin
      u.src[OPND_VM] = group(0, 1, red);
    end
    u.dst = group(VD_REG, dst_regs, 1'b0);
    return u;
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int unsigned errors;
  int unsigned tests;
  int unsigned halts;
  logic [WIN_IDX_W-1:0] entry_next;

  task automatic run_one(vector_t v, input int vstart, output bit halted, output int next_vstart,
                         output bit wrote);
    uop_t u;
    int   halt_at;
    bit   finished;
    u = make_uop(v, vstart);
    @(negedge i_clk);
    live       = 1'b1;
    live_entry = entry_next;
    @(negedge i_clk);
    disp_valid = 1'b1;
    disp_entry = entry_next;
    disp_uop   = u;
    while (!disp_ready) @(negedge i_clk);
    @(negedge i_clk);
    disp_valid = 1'b0;
    halt_at    = ($urandom_range(99) < HALT_PCT) ? $urandom_range(40) : -1;
    halted     = 1'b0;
    finished   = 1'b0;
    for (int c = 0; !finished; c++) begin
      if (c == halt_at) begin
        halt       = 1'b1;
        halt_entry = entry_next;
      end
      @(posedge i_clk);
      #1;
      if (evt.done && evt.done_entry == entry_next) begin
        finished = 1'b1;
      end
      if (evt.halted && evt.halted_entry == entry_next) begin
        finished    = 1'b1;
        halted      = 1'b1;
        wrote       = evt.halted_wrote;
        next_vstart = evt.halted_vstart;
      end
      if (c > INSTR_CYCLES) begin
        $error("%s: entry %0d op %0d not finished after %0d cycles", width_mode.name(),
               entry_next, v.op, INSTR_CYCLES);
        $display("FAIL");
        $finish;
      end
    end
    @(negedge i_clk);
    halt       = 1'b0;
    live       = 1'b0;
    entry_next = entry_next + 1'b1;
  endtask

  vector_t vectors[$];

  task automatic run_vector(int t, vector_t v);
    bit halted;
    int next_vstart;
    bit wrote;
    int vstart;

    @(negedge i_clk);
    vreg[0] = v.v0;
    for (int r = 0; r < 4; r++) begin
      vreg[VS1_REG+r] = (r < 2) ? v.vs1[r*128+:128] : vreg[VS1_REG+r];
      vreg[VS2_REG+r] = v.vs2[r*128+:128];
      vreg[VD_REG+r]  = v.vd[r*128+:128];
    end
    flags_seen = '0;

    vstart = v.vstart;
    do begin
      run_one(v, vstart, halted, next_vstart, wrote);
      if (halted) begin
        halts++;
        vstart = wrote ? next_vstart : vstart;
      end
    end while (halted);

    tests++;
    for (int r = 0; r < 4; r++) begin
      if (vreg[VD_REG+r] !== v.expect_vd[r*128+:128]) begin
        errors++;
        $error("%s test %0d op %0d rm %0d vl %0d vstart %0d vm %0d: v%0d = %h, expected %h",
               width_mode.name(), t, v.op, v.rm, v.vl, v.vstart, v.vm, VD_REG + r,
               vreg[VD_REG+r], v.expect_vd[r*128+:128]);
        break;
      end
    end
    if (flags_seen !== v.expect_flags) begin
      errors++;
      $error("%s test %0d op %0d rm %0d: fflags %b, expected %b", width_mode.name(), t, v.op,
             v.rm, flags_seen, v.expect_flags);
    end
  endtask

  initial begin
    int      fd;
    int      count;
    vector_t v;

    if (!$value$plusargs("VECTORS=%s", vector_file)) begin
      vector_file = "fp16_vectors.txt";
    end
    fd = $fopen(vector_file, "r");
    if (fd == 0) begin
      $error("cannot open %s", vector_file);
      $display("FAIL");
      $finish;
    end
    void'($fscanf(fd, "%d\n", count));
    for (int t = 0; t < count; t++) begin
      void'($fscanf(fd, "%d %d %d %d %d %d %d %d %h %h %h %h %h %h %h\n", v.op, v.rm, v.sew,
                    v.lmul, v.vl, v.vstart, v.vm, v.src1_vec, v.scalar, v.v0, v.vs1, v.vs2, v.vd,
                    v.expect_vd, v.expect_flags));
      vectors.push_back(v);
    end
    $fclose(fd);

    errors     = 0;
    tests      = 0;
    halts      = 0;
    entry_next = '0;
    half       = 1'b0;
    width_mode = WIDTH_RARE;
    burst_left = 0;
    burst_wait = 0;
    burst_seen = '{default: 0};
    disp_valid = 1'b0;
    disp_entry = '0;
    disp_uop   = '0;
    flush_mask = '0;
    live       = 1'b0;
    live_entry = '0;
    halt       = 1'b0;
    halt_entry = '0;
    flags_seen = '0;
    i_rst_n    = 1'b0;
    repeat (3) @(posedge i_clk);
    i_rst_n = 1'b1;

    // One pass of the vectors for each pattern of width switches
    for (int m = WIDTH_RARE; m <= WIDTH_TOGGLE; m++) begin
      @(negedge i_clk);
      width_mode = width_mode_e'(m);
      $display("pass %s from %0t", width_mode.name(), $time);
      for (int t = 0; t < vectors.size(); t++) begin
        run_vector(t, vectors[t]);
        if (errors > 400) break;
      end
    end

    // Every pair of burst gaps must have occurred
    for (int g = 0; g < MAX_GAP; g++) begin
      for (int k = 0; k < MAX_GAP; k++) begin
        if (burst_seen[g][k] == 0) begin
          errors++;
          $error("no burst of width switches with gaps %0d and %0d", g + 1, k + 1);
        end
      end
    end

    $display("chv_fpu_tb: %0d tests, %0d halts, %0d errors", tests, halts, errors);
    if (errors != 0) begin
      $error("FAIL");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
