// =============================================================================
// chv_permute_tb.sv : permutation unit testbench with element model
// =============================================================================

module chv_permute_tb;

  import chv_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned NUM_INSTR              = 3000;
  localparam int unsigned MAX_CYCLES             = 600000;
  localparam int unsigned HALT_PCT               = 3;
  localparam int unsigned ERROR_LIMIT            = 20;
  localparam bit          AIM_AT_READS           = 1'b0;
  localparam bit          HALT_WAITS_FOR_WRITERS = 1'b1;

`define CHV_UNIT_OP perm_op_e
`define CHV_UNIT_OWN_HALT_CHECK
  `include "chv_unit_harness.svh"

  // ===========================================================================
  // Reference model
  // ===========================================================================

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
  // result and the number of destination writes the unit must make. No
  // permutation saturates, so vxsat stays clear.
  function automatic void model_exec(uop_t uop, output bit vxsat, output logic [31:0] result,
                                     output int writes);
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
    vxsat  = 1'b0;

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


  // These operations start again after a halt, and their earlier writes do not count
  function automatic bit restarts(uop_t uop);
    return perm_op_e'(uop.op) inside {PERM_COMPRESS, PERM_IOTA, PERM_MSBF, PERM_MSIF, PERM_MSOF,
                                      PERM_CPOP, PERM_FIRST};
  endfunction

  // ===========================================================================
  // Random instructions
  // ===========================================================================

  function automatic longint unsigned random_offset(int vlmax);
    case ($urandom_range(0, 7))
      0:       return $urandom();
      1:       return vlmax + $urandom_range(0, 3);
      2:       return 0;
      default: return $urandom_range(0, vlmax);
    endcase
  endfunction

  // An SEW 16 scalar operand is an FP16 value in half of the draws
  function automatic void fp_scalar(ref uop_t uop, ref bit fp);
    if ($urandom_range(0, 1)) begin
      fp            = 1'b1;
      uop.src1_kind = SRC_F;
      uop.scalar    = {16'h0000, 16'($urandom())};
    end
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

      random_vl(uop, vlmax, 2, 1'b1);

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
          if (sew_lg == 1) fp_scalar(uop, fp);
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
              if (sew_lg == 1) fp_scalar(uop, fp);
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
          if (sew_lg == 1) fp_scalar(uop, fp);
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

  chv_permute u_dut (
    `CHV_UNIT_PORTS
  );

  // ===========================================================================
  // Halt checks
  // ===========================================================================

  // A restarted instruction may have written some groups; each must hold
  // either its old contents or its final value.
  function automatic void accept_restart(int slot, uop_t uop);
    logic [VLEN-1:0] old_regs[NUM_VREGS];
    logic [31:0] result;
    bit vxsat;
    int writes;
    old_regs = model_vreg;
    model_exec(uop, vxsat, result, writes);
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
    bit vxsat;
    int writes;
    int sew;
    old_regs = model_vreg;
    model_exec(uop, vxsat, result, writes);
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

  function automatic void check_halt(int slot, uop_t uop, int resume);
    if (restarts(uop)) begin
      accept_restart(slot, uop);
    end else begin
      accept_halt(uop, resume);
      compare_regs(window[slot].index, uop);
    end
  endfunction

  // ===========================================================================
  // Run
  // ===========================================================================

  // Small values in some registers, so that gather indices often fall inside the group
  function automatic logic [31:0] start_word(int reg_num);
    return (reg_num % 3 == 1) ? ($urandom() & 32'h1F1F1F1F) : $urandom();
  endfunction

  initial begin
    run_program();
    for (int op = 0; op <= PERM_ID; op++) begin
      if (op_count[op] == 0) begin
        $error("op %s never retired", op_name(OP_W'(op)));
        errors++;
      end
    end
    report();
  end

endmodule
