// =============================================================================
// chv_permute_tb.sv : permutation unit testbench with element model
// =============================================================================

module chv_permute_tb;

  import chv_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned NUM_INSTR  = 3000;
  localparam int unsigned MAX_CYCLES = 600000;
  localparam int unsigned HALT_PCT   = 3;

  logic                 i_clk;
  logic                 i_rst_n;
  logic                 halt;
  logic [WIN_IDX_W-1:0] halt_entry;

  initial i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  // ===========================================================================
  // Test instruction
  // ===========================================================================

  typedef struct {
    uop_t uop;
    bit   kill;
  } instr_t;

  instr_t program_q[$];

  int op_count[perm_op_e];

  // ===========================================================================
  // Reference model
  // ===========================================================================

  logic [VLEN-1:0] model_vreg[NUM_VREGS];

  function automatic longint unsigned elem_of(logic [VLEN-1:0] regs[NUM_VREGS], int reg_base,
                                              int idx, int eew);
    int byte_off;
    int reg_num;
    longint unsigned value;
    byte_off = idx * (eew / 8);
    reg_num  = reg_base + byte_off / VLENB;
    value    = 0;
    for (int b = 0; b < eew / 8; b++) begin
      value |= longint'(regs[reg_num][((byte_off%VLENB)+b)*8+:8]) << (8 * b);
    end
    return value;
  endfunction

  function automatic void set_elem(int reg_base, int idx, int eew, longint unsigned value);
    int byte_off;
    int reg_num;
    byte_off = idx * (eew / 8);
    reg_num  = reg_base + byte_off / VLENB;
    for (int b = 0; b < eew / 8; b++) begin
      model_vreg[reg_num][((byte_off%VLENB)+b)*8+:8] = value[8*b+:8];
    end
  endfunction

  function automatic longint unsigned trunc(longint unsigned value, int width);
    return value & ((64'd1 << width) - 1);
  endfunction

  function automatic int lmul_log2(uop_t uop);
    return $signed({uop.vtype.vlmul[2], uop.vtype.vlmul});
  endfunction

  function automatic int model_vlmax(uop_t uop);
    int lg;
    lg = lmul_log2(uop) + 7 - 3 - int'(uop.vtype.vsew);
    return (lg < 0) ? 0 : (1 << lg);
  endfunction

  // Element count of an instruction and the destination element width
  function automatic int model_evl(uop_t uop);
    if (perm_op_e'(uop.op) == PERM_MVNR) begin
      return (int'(uop.dst.hi) - int'(uop.dst.lo) + 1) * 32 / (8 << uop.eew);
    end
    return uop.vl;
  endfunction

  // Runs one instruction on the model registers and returns the scalar
  // result and the number of destination writes the unit must make.
  function automatic void model_exec(uop_t uop, output logic [31:0] result, output int writes);
    logic [VLEN-1:0] src[NUM_VREGS];
    perm_op_e op;
    int sew;
    int vl;
    int vstart;
    int vlmax;
    int epeg;
    longint unsigned x;
    bit found;
    int count;

    op     = perm_op_e'(uop.op);
    sew    = 8 << uop.eew;
    vl     = model_evl(uop);
    vstart = uop.vstart;
    vlmax  = model_vlmax(uop);
    epeg   = 32 / sew;
    x      = trunc(uop.scalar, sew);
    src    = model_vreg;
    result = '0;

    // Expected writes
    writes = 0;
    case (op)
      PERM_MV_X_S, PERM_CPOP, PERM_FIRST: writes = 0;
      PERM_MSBF, PERM_MSIF, PERM_MSOF: writes = (vl > 0) ? (vl - 1) / 32 + 1 : 0;
      PERM_MV_S_X: writes = (vstart < vl) ? 1 : 0;
      default: if (vl > vstart) writes = (vl - 1) / epeg - vstart / epeg + 1;
    endcase

    case (op)
      PERM_SLIDEUP: begin
        longint unsigned offset;
        offset = uop.scalar;
        for (int i = vstart; i < vl; i++) begin
          if (longint'(i) < offset) continue;
          if (uop.vm || src[0][i]) set_elem(uop.vd, i, sew, elem_of(src, uop.vs2, i - int'(offset), sew));
        end
      end
      PERM_SLIDEDOWN: begin
        longint unsigned offset;
        offset = uop.scalar;
        for (int i = vstart; i < vl; i++) begin
          if (!(uop.vm || src[0][i])) continue;
          if (longint'(i) + offset < longint'(vlmax)) begin
            set_elem(uop.vd, i, sew, elem_of(src, uop.vs2, i + int'(offset), sew));
          end else begin
            set_elem(uop.vd, i, sew, 0);
          end
        end
      end
      PERM_SLIDE1UP: begin
        for (int i = vstart; i < vl; i++) begin
          if (!(uop.vm || src[0][i])) continue;
          set_elem(uop.vd, i, sew, (i == 0) ? x : elem_of(src, uop.vs2, i - 1, sew));
        end
      end
      PERM_SLIDE1DOWN: begin
        for (int i = vstart; i < vl; i++) begin
          if (!(uop.vm || src[0][i])) continue;
          set_elem(uop.vd, i, sew, (i == vl - 1) ? x : elem_of(src, uop.vs2, i + 1, sew));
        end
      end
      PERM_RGATHER, PERM_RGATHEREI16: begin
        for (int i = vstart; i < vl; i++) begin
          longint unsigned index;
          if (!(uop.vm || src[0][i])) continue;
          if (uop.src1_kind != SRC_VEC) index = uop.scalar;
          else if (op == PERM_RGATHEREI16) index = elem_of(src, uop.vs1, i, 16);
          else index = elem_of(src, uop.vs1, i, sew);
          set_elem(uop.vd, i, sew, (index < vlmax) ? elem_of(src, uop.vs2, int'(index), sew) : 0);
        end
      end
      PERM_COMPRESS: begin
        int j;
        j = 0;
        for (int i = 0; i < vl; i++) begin
          if (src[uop.vs1][i]) begin
            set_elem(uop.vd, j, sew, elem_of(src, uop.vs2, i, sew));
            j++;
          end
        end
      end
      PERM_MERGE, PERM_MV, PERM_MVNR: begin
        for (int i = vstart; i < vl; i++) begin
          longint unsigned a;
          a = (uop.src1_kind == SRC_VEC) ? elem_of(src, uop.vs1, i, sew) : x;
          if (op == PERM_MVNR) set_elem(uop.vd, i, sew, elem_of(src, uop.vs2, i, sew));
          else if (op == PERM_MV || src[0][i]) set_elem(uop.vd, i, sew, a);
          else set_elem(uop.vd, i, sew, elem_of(src, uop.vs2, i, sew));
        end
      end
      PERM_MV_X_S: begin
        longint unsigned e;
        e = elem_of(src, uop.vs2, 0, sew);
        if (uop.instr[14:12] == 3'b001) result = {16'hFFFF, e[15:0]};
        else result = 32'(longint'(e << (64 - sew)) >>> (64 - sew));
      end
      PERM_MV_S_X: begin
        if (vstart < vl) set_elem(uop.vd, 0, sew, x);
      end
      PERM_CPOP, PERM_FIRST, PERM_MSBF, PERM_MSIF, PERM_MSOF: begin
        found = 1'b0;
        count = 0;
        result = (op == PERM_FIRST) ? '1 : '0;
        for (int i = 0; i < vl; i++) begin
          bit b;
          if (!(uop.vm || src[0][i])) continue;
          b = src[uop.vs2][i];
          case (op)
            PERM_MSBF: model_vreg[uop.vd][i] = !found && !b;
            PERM_MSIF: model_vreg[uop.vd][i] = !found;
            PERM_MSOF: model_vreg[uop.vd][i] = !found && b;
            default: ;
          endcase
          if (b && !found && op == PERM_FIRST) result = i;
          if (b) begin
            found = 1'b1;
            count++;
          end
        end
        if (op == PERM_CPOP) result = count;
      end
      PERM_IOTA: begin
        count = 0;
        for (int i = 0; i < vl; i++) begin
          if (!(uop.vm || src[0][i])) continue;
          set_elem(uop.vd, i, sew, count);
          if (src[uop.vs2][i]) count++;
        end
      end
      PERM_ID: begin
        for (int i = vstart; i < vl; i++) begin
          if (uop.vm || src[0][i]) set_elem(uop.vd, i, sew, i);
        end
      end
      default: $error("model: op %0d not handled", uop.op);
    endcase
  endfunction

  function automatic string op_name(logic [OP_W-1:0] code);
    perm_op_e op;
    op = perm_op_e'(code);
    return op.name();
  endfunction

  function automatic bit restarts(perm_op_e op);
    return op inside {PERM_COMPRESS, PERM_IOTA, PERM_MSBF, PERM_MSIF, PERM_MSOF, PERM_CPOP,
                      PERM_FIRST};
  endfunction

  // ===========================================================================
  // Random instructions
  // ===========================================================================

  function automatic eg_range_t make_range(int reg_num, int regs, bit whole);
    eg_range_t range;
    range.valid = 1'b1;
    range.whole = whole;
    range.lo    = EG_ADDR_W'(reg_num * 4);
    range.hi    = EG_ADDR_W'(reg_num * 4 + regs * 4 - 1);
    return range;
  endfunction

  function automatic bit overlap(int a, int a_regs, int b, int b_regs);
    return (a < b + b_regs) && (b < a + a_regs);
  endfunction

  function automatic int pick_reg(int regs);
    return ($urandom_range(0, 31) / regs) * regs;
  endfunction

  function automatic longint unsigned random_offset(int vlmax);
    case ($urandom_range(0, 7))
      0:       return $urandom();
      1:       return vlmax + $urandom_range(0, 3);
      2:       return 0;
      default: return $urandom_range(0, vlmax);
    endcase
  endfunction

  function automatic uop_t random_uop();
    uop_t uop;
    perm_op_e op;
    int sew_lg;
    int lmul_lg;
    int vlmax;
    int regs;
    int d_regs;
    int s1_regs;
    int s2_regs;
    bit use_vs1;
    bit use_vs2;
    bit no_overlap;
    bit masked_ok;
    bit fp;
    bit legal;

    forever begin
      uop     = '0;
      op      = perm_op_e'($urandom_range(0, PERM_ID));
      sew_lg  = $urandom_range(0, 2);
      lmul_lg = int'($urandom_range(0, 5 - sew_lg)) + sew_lg - 2;
      if ($urandom_range(0, 2) == 0) lmul_lg = $urandom_range(0, 1);
      regs    = (lmul_lg < 0) ? 1 : (1 << lmul_lg);
      vlmax   = (lmul_lg >= 0) ? ((16 >> sew_lg) << lmul_lg) : ((16 >> sew_lg) >> -lmul_lg);
      fp      = 1'b0;

      uop.unit      = UNIT_PERM;
      uop.op        = OP_W'(op);
      uop.vtype     = '{vill: 1'b0, vma: 1'b0, vta: 1'b0, vsew: sew_e'(sew_lg),
                        vlmul: lmul_e'(lmul_lg & 7)};
      uop.eew       = sew_e'(sew_lg);
      uop.trap_free = 1'b1;
      uop.instr     = 32'h0000_2057;
      uop.vm        = $urandom_range(0, 1);

      case ($urandom_range(0, 9))
        0:       uop.vl = '0;
        1, 2:    uop.vl = VL_W'(vlmax);
        default: uop.vl = VL_W'($urandom_range(1, vlmax));
      endcase
      uop.vstart = '0;
      if ($urandom_range(0, 3) == 0) begin
        uop.vstart = VSTART_W'($urandom_range(0, (uop.vl == 0) ? 4 : int'(uop.vl)));
      end

      d_regs     = regs;
      s1_regs    = regs;
      s2_regs    = regs;
      use_vs1    = 1'b0;
      use_vs2    = 1'b1;
      no_overlap = 1'b0;
      masked_ok  = 1'b1;
      uop.src1_kind = SRC_X;
      uop.scalar    = $urandom();

      case (op)
        PERM_SLIDEUP, PERM_SLIDEDOWN: begin
          uop.src1_kind = $urandom_range(0, 1) ? SRC_X : SRC_IMM;
          uop.scalar    = (uop.src1_kind == SRC_IMM) ? $urandom_range(0, 31) :
                                                       32'(random_offset(vlmax));
          no_overlap    = op == PERM_SLIDEUP;
        end
        PERM_SLIDE1UP, PERM_SLIDE1DOWN: begin
          no_overlap = op == PERM_SLIDE1UP;
          if (sew_lg == 1 && $urandom_range(0, 1)) begin
            fp            = 1'b1;
            uop.src1_kind = SRC_F;
            uop.scalar    = {16'h0000, 16'($urandom())};
          end
        end
        PERM_RGATHER: begin
          no_overlap = 1'b1;
          case ($urandom_range(0, 2))
            0: begin
              uop.src1_kind = SRC_VEC;
              use_vs1       = 1'b1;
            end
            1: uop.scalar = 32'(random_offset(vlmax));
            default: begin
              uop.src1_kind = SRC_IMM;
              uop.scalar    = $urandom_range(0, 31);
            end
          endcase
        end
        PERM_RGATHEREI16: begin
          if (lmul_lg + 1 - sew_lg > 3) continue;
          no_overlap    = 1'b1;
          uop.src1_kind = SRC_VEC;
          use_vs1       = 1'b1;
          s1_regs       = (lmul_lg + 1 - sew_lg < 0) ? 1 : (1 << (lmul_lg + 1 - sew_lg));
        end
        PERM_COMPRESS: begin
          no_overlap    = 1'b1;
          masked_ok     = 1'b0;
          uop.src1_kind = SRC_VEC;
          use_vs1       = 1'b1;
          s1_regs       = 1;
          uop.vstart    = '0;
        end
        PERM_MERGE, PERM_MV: begin
          uop.vm  = op == PERM_MV;
          use_vs2 = op == PERM_MERGE;
          case ($urandom_range(0, 2))
            0: begin
              uop.src1_kind = SRC_VEC;
              use_vs1       = 1'b1;
            end
            1: begin
              uop.src1_kind = SRC_IMM;
              uop.scalar    = 32'($signed(5'($urandom_range(0, 31))));
            end
            default: begin
              if (sew_lg == 1 && $urandom_range(0, 1)) begin
                fp            = 1'b1;
                uop.src1_kind = SRC_F;
                uop.scalar    = {16'h0000, 16'($urandom())};
              end
            end
          endcase
        end
        PERM_MV_X_S: begin
          masked_ok   = 1'b0;
          d_regs      = 0;
          s2_regs     = 1;
          uop.src1_kind = SRC_VEC;
          if (sew_lg == 1 && $urandom_range(0, 1)) uop.instr[14:12] = 3'b001;
        end
        PERM_MV_S_X: begin
          masked_ok = 1'b0;
          d_regs    = 1;
          use_vs2   = 1'b0;
          if (sew_lg == 1 && $urandom_range(0, 1)) begin
            fp            = 1'b1;
            uop.src1_kind = SRC_F;
            uop.scalar    = {16'h0000, 16'($urandom())};
          end
        end
        PERM_MVNR: begin
          int nregs;
          masked_ok     = 1'b0;
          nregs         = 1 << $urandom_range(0, 3);
          d_regs        = nregs;
          s2_regs       = nregs;
          uop.src1_kind = SRC_IMM;
          uop.scalar    = nregs - 1;
          if ($urandom_range(0, 5) == 0) begin
            uop.vtype = VTYPE_ILL;
            uop.vl    = '0;
            uop.eew   = SEW_8;
          end
          uop.vstart = VSTART_W'($urandom_range(0, 3) == 0 ? $urandom_range(0, nregs * 16) : 0);
        end
        PERM_CPOP, PERM_FIRST: begin
          d_regs        = 0;
          s2_regs       = 1;
          uop.vstart    = '0;
          uop.src1_kind = SRC_VEC;
        end
        PERM_MSBF, PERM_MSIF, PERM_MSOF, PERM_IOTA: begin
          d_regs        = (op == PERM_IOTA) ? regs : 1;
          s2_regs       = 1;
          uop.vstart    = '0;
          no_overlap    = 1'b1;
          uop.src1_kind = SRC_VEC;
        end
        default: begin
          use_vs2       = 1'b0;
          uop.src1_kind = SRC_VEC;
        end
      endcase
      if (fp) uop.instr[14:12] = 3'b101;
      if (!masked_ok) uop.vm = 1'b1;

      uop.vd  = 5'(pick_reg(d_regs == 0 ? 1 : d_regs));
      uop.vs2 = 5'(pick_reg(s2_regs));
      uop.vs1 = 5'(pick_reg(s1_regs));
      if (!no_overlap && use_vs2 && d_regs == s2_regs && $urandom_range(0, 3) == 0) begin
        uop.vs2 = uop.vd;
      end

      // Legality of overlaps and v0
      legal = 1'b1;
      if (d_regs != 0) begin
        if (use_vs2 && overlap(uop.vd, d_regs, uop.vs2, s2_regs) &&
            (no_overlap || uop.vd != uop.vs2 || d_regs != s2_regs)) begin
          legal = 1'b0;
        end
        if (use_vs1 && overlap(uop.vd, d_regs, uop.vs1, s1_regs) &&
            (no_overlap || uop.vd != uop.vs1 || d_regs != s1_regs)) begin
          legal = 1'b0;
        end
        if (!uop.vm && uop.vd == 0) legal = 1'b0;
      end
      if (legal) break;
    end

    // Ranges as the decoder forms them
    if (use_vs2) begin
      uop.src[OPND_VS2] = make_range(uop.vs2, s2_regs,
                                     !(op inside {PERM_MERGE, PERM_MVNR, PERM_MV_X_S,
                                                  PERM_COMPRESS}));
    end
    if (use_vs1) begin
      uop.src[OPND_VS1] = make_range(uop.vs1, s1_regs,
                                     op inside {PERM_RGATHER, PERM_RGATHEREI16, PERM_COMPRESS});
    end
    if (!uop.vm) uop.src[OPND_VM] = make_range(0, 1, 1'b0);
    if (d_regs != 0) uop.dst = make_range(uop.vd, d_regs, 1'b0);
    uop.mask_dst   = op inside {PERM_MSBF, PERM_MSIF, PERM_MSOF};
    uop.scalar_dst = op inside {PERM_MV_X_S, PERM_CPOP, PERM_FIRST};
    return uop;
  endfunction

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                                              disp_valid;
  logic [WIN_IDX_W-1:0]                              disp_entry;
  uop_t                                              disp_uop;
  logic                                              disp_ready;
  logic [WIN_DEPTH-1:0][NUM_SRC-1:0][EG_LIMIT_W-1:0] rd_limit;
  logic [WIN_DEPTH-1:0][EG_LIMIT_W-1:0]              wr_limit;
  logic [WIN_DEPTH-1:0]                              may_write;
  logic [WIN_DEPTH-1:0]                              flush_mask;
  vrf_rd_req_t                                       rd_req;
  logic                                              rd_gnt;
  logic [RD_SLOTS-1:0][EG_W-1:0]                     rd_data;
  vrf_wr_req_t                                       wr_req;
  logic                                              wr_gnt;
  logic [VLEN-1:0]                                   v0;
  unit_evt_t                                         evt;

  chv_permute u_dut (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_disp_valid (disp_valid),
    .i_disp_entry (disp_entry),
    .i_disp_uop   (disp_uop),
    .o_disp_ready (disp_ready),
    .i_rd_limit   (rd_limit),
    .i_wr_limit   (wr_limit),
    .i_may_write  (may_write),
    .i_flush_mask (flush_mask),
    .i_halt       (halt),
    .i_halt_entry (halt_entry),
    .o_rd_req     (rd_req),
    .i_rd_gnt     (rd_gnt),
    .i_rd_data    (rd_data),
    .o_wr_req     (wr_req),
    .i_wr_gnt     (wr_gnt),
    .i_v0         (v0),
    .o_evt        (evt)
  );

  // ===========================================================================
  // Register file and window
  // ===========================================================================

  logic [VLEN-1:0] vrf[NUM_VREGS];

  typedef struct {
    bit live;
    bit dispatched;
    bit resolved;
    bit done;
    int index;
    int writes;
    logic [31:0] result;
  } slot_t;

  slot_t window[WIN_DEPTH];
  int    head_slot;
  int    tail_slot;
  int    live_count;
  int    next_instr;
  int    errors;
  int    retired;
  int    busy_rate;
  int    flush_pending;
  int    flush_delay;
  int    cycles;
  bit    verbose;
  bit    flushing;
  bit    halt_active;
  int    halt_slot;
  int    halt_starts;
  int    halt_partial;
  int    halt_empty;

  assign v0 = vrf[0];

  function automatic bit ranges_meet(eg_range_t a, eg_range_t b);
    return a.valid && b.valid && (a.lo <= b.hi) && (b.lo <= a.hi);
  endfunction

  // Limits: everything or nothing
  always @(negedge i_clk) begin
    rd_limit  = '0;
    wr_limit  = '0;
    may_write = '0;
    for (int e = 0; e < WIN_DEPTH; e++) begin
      if (window[e].live) begin
        uop_t mine;
        bit   older_open;
        mine       = program_q[window[e].index].uop;
        older_open = 1'b0;
        for (int k = 0; k < NUM_SRC; k++) rd_limit[e][k] = EG_LIMIT_W'(NUM_EGS);
        wr_limit[e] = EG_LIMIT_W'(NUM_EGS);
        for (int o = 0; o < WIN_DEPTH; o++) begin
          if (window[o].live && !window[o].done && window[o].index < window[e].index) begin
            uop_t other;
            other = program_q[window[o].index].uop;
            for (int k = 0; k < NUM_SRC; k++) begin
              if (ranges_meet(other.dst, mine.src[k])) rd_limit[e][k] = '0;
              if (ranges_meet(other.src[k], mine.dst)) wr_limit[e] = '0;
            end
            if (ranges_meet(other.dst, mine.dst)) wr_limit[e] = '0;
          end
          if (window[o].live && window[o].index < window[e].index && !window[o].resolved) begin
            older_open = 1'b1;
          end
        end
        may_write[e] = window[e].resolved && !older_open;
      end
    end
  end

  // Read and write ports
  always @(posedge i_clk) begin
    for (int k = 0; k < RD_SLOTS; k++) begin
      rd_data[k] <= rd_gnt && rd_req.slot_valid[k] ?
                    vrf[rd_req.addr[k]>>2][rd_req.addr[k][1:0]*32+:32] : $urandom();
    end
    if (wr_req.valid && wr_gnt) begin
      logic [31:0] word;
      word = vrf[wr_req.addr>>2][wr_req.addr[1:0]*32+:32];
      vrf[wr_req.addr>>2][wr_req.addr[1:0]*32+:32] <= (word & ~wr_req.bit_en) |
                                                      (wr_req.data & wr_req.bit_en);
    end
  end

  logic rd_free;
  logic wr_free;

  always @(negedge i_clk) begin
    rd_free <= ($urandom() % 100) >= busy_rate;
    wr_free <= ($urandom() % 100) >= busy_rate;
  end

  assign rd_gnt = rd_req.valid && rd_free;
  assign wr_gnt = wr_req.valid && wr_free;

  // A restarted instruction may have written some groups; each must hold
  // either its old contents or its final value.
  function automatic void accept_restart(int slot, uop_t uop);
    logic [VLEN-1:0] old_regs[NUM_VREGS];
    logic [31:0] result;
    int writes;
    old_regs = model_vreg;
    model_exec(uop, result, writes);
    if (!uop.dst.valid) begin
      model_vreg = old_regs;
      return;
    end
    for (int a = int'(uop.dst.lo); a <= int'(uop.dst.hi); a++) begin
      logic [31:0] now;
      now = vrf[a/4][(a%4)*32+:32];
      if (now !== old_regs[a/4][(a%4)*32+:32] && now !== model_vreg[a/4][(a%4)*32+:32]) begin
        $error("instr %0d op %s: restarted EG %0d is %h, old %h, final %h",
               window[slot].index, op_name(uop.op), a, now, old_regs[a/4][(a%4)*32+:32],
               model_vreg[a/4][(a%4)*32+:32]);
        errors++;
      end
      model_vreg[a/4][(a%4)*32+:32] = now;
    end
  endfunction

  // Elements below the halt point take the model values, the rest keep theirs
  function automatic void accept_halt(uop_t uop, int resume);
    logic [VLEN-1:0] old_regs[NUM_VREGS];
    logic [31:0] result;
    int writes;
    int sew;
    old_regs = model_vreg;
    model_exec(uop, result, writes);
    if (!uop.dst.valid) return;
    sew = 8 << uop.eew;
    // A scalar move halted before its write leaves element 0, which lies
    // below vstart, unwritten
    if (perm_op_e'(uop.op) == PERM_MV_S_X && resume <= int'(uop.vstart)) resume = 0;
    for (int i = resume; i < VLEN * 8 / sew; i++) begin
      if (uop.vd * VLEN + i * sew < (int'(uop.dst.hi) + 1) * 32) begin
        set_elem(uop.vd, i, sew, elem_of(old_regs, uop.vd, i, sew));
      end
    end
  endfunction

  // Compare registers that no younger live instruction writes
  function automatic void compare_regs(int index, uop_t uop);
    if (!uop.dst.valid) return;
    for (int r = int'(uop.dst.lo) / 4; r <= int'(uop.dst.hi) / 4; r++) begin
      bit younger;
      younger = 1'b0;
      for (int o = 0; o < WIN_DEPTH; o++) begin
        if (window[o].live && window[o].index > index &&
            ranges_meet(program_q[window[o].index].uop.dst, make_range(r, 1, 1'b0))) begin
          younger = 1'b1;
        end
      end
      if (!younger && vrf[r] !== model_vreg[r]) begin
        $error("instr %0d op %s sew %0d lmul %0d vl %0d vstart %0d vm %0b x %h: v%0d is %h, expected %h",
               index, op_name(uop.op), 8 << uop.eew, lmul_log2(uop), uop.vl, uop.vstart,
               uop.vm, uop.scalar, r, vrf[r], model_vreg[r]);
        errors++;
      end
    end
  endfunction

  function automatic void check_retire(int slot, uop_t uop);
    logic [31:0] exp_result;
    int exp_writes;
    int index;
    index = window[slot].index;
    model_exec(uop, exp_result, exp_writes);
    if (window[slot].writes != exp_writes) begin
      $error("instr %0d op %s: %0d writes, expected %0d", index, op_name(uop.op),
             window[slot].writes, exp_writes);
      errors++;
    end
    if (uop.scalar_dst && window[slot].result !== exp_result) begin
      $error("instr %0d op %s sew %0d vl %0d: result %h, expected %h", index,
             op_name(uop.op), 8 << uop.eew, uop.vl, window[slot].result, exp_result);
      errors++;
    end
    compare_regs(index, uop);
    op_count[perm_op_e'(uop.op)]++;
  endfunction

  // Dispatch, resolve, completion and flush
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      disp_valid <= 1'b0;
      flush_mask <= '0;
      halt       <= 1'b0;
      halt_entry <= '0;
    end else begin
      flush_mask <= '0;

      // Write bookkeeping
      if (wr_req.valid && wr_gnt) begin
        if (verbose) begin
          $display("%0t write e%0d eg %0d data %h en %h", $time, wr_req.entry, wr_req.addr,
                   wr_req.data, wr_req.bit_en);
        end
        window[wr_req.entry].writes++;
        if (!window[wr_req.entry].live || program_q[window[wr_req.entry].index].kill) begin
          $error("write for a dead or killed entry %0d", wr_req.entry);
          errors++;
        end
      end

      // Completion
      if (evt.done && !flush_mask[evt.done_entry]) begin
        if (!window[evt.done_entry].live || window[evt.done_entry].done) begin
          $error("done for entry %0d not in flight", evt.done_entry);
          errors++;
        end
        window[evt.done_entry].done   = 1'b1;
        window[evt.done_entry].result = evt.done_result;
        if (verbose) $display("%0t done e%0d", $time, evt.done_entry);
      end

      if (disp_valid && disp_ready) begin
        if (verbose) begin
          $display("%0t disp e%0d i%0d %s", $time, disp_entry, window[disp_entry].index,
                   op_name(disp_uop.op));
        end
        window[disp_entry].dispatched = 1'b1;
        disp_valid <= 1'b0;
      end

      // Resolve in order, never a killed one
      for (int e = 0; e < WIN_DEPTH; e++) begin
        if (window[e].live && !window[e].resolved && !program_q[window[e].index].kill &&
            $urandom_range(0, 3) == 0) begin
          window[e].resolved = 1'b1;
        end
      end

      // Retire at the head
      if (live_count > 0 && window[head_slot].done &&
          !program_q[window[head_slot].index].kill) begin
        check_retire(head_slot, program_q[window[head_slot].index].uop);
        window[head_slot].live = 1'b0;
        head_slot = (head_slot + 1) % WIN_DEPTH;
        live_count--;
        retired++;
      end

      // Halted event
      if (evt.halted) begin
        if (!halt_active || evt.halted_entry != WIN_IDX_W'(halt_slot) ||
            !window[halt_slot].live) begin
          $error("halted event for entry %0d without a halt", evt.halted_entry);
          errors++;
        end else begin
          uop_t uop;
          bit   restart;
          int   evl;
          uop     = program_q[window[halt_slot].index].uop;
          restart = restarts(perm_op_e'(uop.op));
          evl     = model_evl(uop);
          if (verbose) begin
            $display("%0t halted e%0d i%0d vstart %0d wrote %0b", $time, halt_slot,
                     window[halt_slot].index, evt.halted_vstart, evt.halted_wrote);
          end
          if (evt.halted_vstart < uop.vstart || (restart && evt.halted_vstart != 0) ||
              (evl > uop.vstart && evt.halted_vstart >= evl && !uop.scalar_dst) ||
              (evl <= uop.vstart && evt.halted_vstart != uop.vstart)) begin
            $error("instr %0d op %s vl %0d vstart %0d: halted_vstart %0d out of range",
                   window[halt_slot].index, op_name(uop.op), evl, uop.vstart,
                   evt.halted_vstart);
            errors++;
          end
          if (evt.halted_wrote != (!restart && window[halt_slot].writes != 0)) begin
            $error("instr %0d op %s: halted_wrote %0b after %0d writes", window[halt_slot].index,
                   op_name(uop.op), evt.halted_wrote, window[halt_slot].writes);
            errors++;
          end
          if (restart) begin
            accept_restart(halt_slot, uop);
          end else begin
            accept_halt(uop, evt.halted_vstart);
            compare_regs(window[halt_slot].index, uop);
          end
          if (window[halt_slot].writes != 0) halt_partial++;
          else halt_empty++;
          window[halt_slot].live = 1'b0;
          head_slot = (halt_slot + 1) % WIN_DEPTH;
          tail_slot = head_slot;
          live_count--;
          retired++;
        end
        halt_active = 1'b0;
        halt <= 1'b0;
      end else if (halt_active && !window[halt_slot].live) begin
        halt_active = 1'b0;
        halt <= 1'b0;
      end

      // Halt the oldest instruction and flush every younger one
      if (!halt_active && flush_pending < 0 && live_count > 0 &&
          $urandom_range(0, 99) < HALT_PCT) begin
        bit quiet;
        quiet = window[head_slot].live && window[head_slot].dispatched &&
                !window[head_slot].done && !program_q[window[head_slot].index].kill;
        // Younger entries may not write while the halted one is uncommitted
        for (int k = 1; k < live_count; k++) begin
          if (window[(head_slot+k)%WIN_DEPTH].writes != 0 ||
              may_write[(head_slot+k)%WIN_DEPTH]) begin
            quiet = 1'b0;
          end
        end
        if (quiet) begin
          if (verbose) $display("%0t halt e%0d i%0d", $time, head_slot, window[head_slot].index);
          halt_active = 1'b1;
          halt_slot   = head_slot;
          halt_starts++;
          halt       <= 1'b1;
          halt_entry <= WIN_IDX_W'(head_slot);
          for (int k = 1; k < live_count; k++) begin
            flush_mask[(head_slot+k)%WIN_DEPTH] <= 1'b1;
            window[(head_slot+k)%WIN_DEPTH].live = 1'b0;
            retired++;
          end
          disp_valid <= 1'b0;
          live_count = 1;
          tail_slot  = (head_slot + 1) % WIN_DEPTH;
        end
      end

      // Flush a killed instruction at the tail
      flushing = 1'b0;
      if (flush_pending >= 0) begin
        if (flush_delay > 0) begin
          flush_delay--;
        end else if (!(disp_valid && disp_entry == WIN_IDX_W'(flush_pending))) begin
          flush_mask[flush_pending] <= 1'b1;
          flushing = 1'b1;
          window[flush_pending].live = 1'b0;
          tail_slot = flush_pending;
          live_count--;
          retired++;
          flush_pending = -1;
        end
      end

      // Allocate and present the next instruction
      if (flush_pending < 0 && !flushing && !halt_active && live_count < WIN_DEPTH &&
          next_instr < NUM_INSTR && !(disp_valid && !disp_ready) &&
          $urandom_range(0, 7) != 0) begin
        int e;
        e = tail_slot;
        window[e] = '{live: 1'b1, dispatched: 1'b0, resolved: 1'b0, done: 1'b0,
                      index: next_instr, writes: 0, result: '0};
        disp_valid <= 1'b1;
        disp_entry <= WIN_IDX_W'(e);
        disp_uop   <= program_q[next_instr].uop;
        if (program_q[next_instr].kill) begin
          flush_pending = e;
          flush_delay   = $urandom_range(0, 12);
        end
        tail_slot = (tail_slot + 1) % WIN_DEPTH;
        live_count++;
        next_instr++;
      end
    end
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    int seed_regs;
    verbose       = $test$plusargs("verbose");
    errors        = 0;
    retired       = 0;
    head_slot     = 0;
    tail_slot     = 0;
    live_count    = 0;
    next_instr    = 0;
    flush_pending = -1;
    flush_delay   = 0;
    halt_active   = 1'b0;
    halt_slot     = 0;
    halt_starts   = 0;
    halt_partial  = 0;
    halt_empty    = 0;
    busy_rate     = 20;
    for (int e = 0; e < WIN_DEPTH; e++) window[e] = '{default: 0};

    // Register contents with small values in some registers, so that gather
    // indices often fall inside the group
    for (int r = 0; r < NUM_VREGS; r++) begin
      for (int w = 0; w < VLEN / 32; w++) begin
        model_vreg[r][w*32+:32] = (r % 3 == 1) ? ($urandom() & 32'h1F1F1F1F) : $urandom();
      end
      vrf[r] = model_vreg[r];
    end

    for (int n = 0; n < NUM_INSTR; n++) begin
      instr_t ins;
      ins.uop  = random_uop();
      ins.kill = ($urandom_range(0, 19) == 0);
      program_q.push_back(ins);
    end

    i_rst_n = 1'b0;
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;

    cycles = 0;
    while (retired < NUM_INSTR && cycles < MAX_CYCLES) begin
      @(posedge i_clk);
      cycles++;
      if (cycles % 5000 == 0) busy_rate = $urandom_range(0, 60);
      if (errors > 20) break;
    end

    repeat (4) @(posedge i_clk);
    for (int r = 0; r < NUM_VREGS; r++) begin
      if (vrf[r] !== model_vreg[r]) begin
        $error("final v%0d is %h, expected %h", r, vrf[r], model_vreg[r]);
        errors++;
      end
    end
    if (retired < NUM_INSTR) begin
      $error("timeout after %0d cycles, %0d of %0d retired", cycles, retired, NUM_INSTR);
      errors++;
    end
    for (int op = 0; op <= PERM_ID; op++) begin
      if (op_count[perm_op_e'(op)] == 0) begin
        $error("op %s never retired", op_name(OP_W'(op)));
        errors++;
      end
    end
    if (errors == 0) begin
      $display("PASS: %0d instructions in %0d cycles, %0d halts (%0d partly written, %0d empty)",
               NUM_INSTR, cycles, halt_starts, halt_partial, halt_empty);
    end else begin
      $error("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
