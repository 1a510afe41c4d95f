// =============================================================================
// chv_mul_tb.sv : multiplier unit testbench with element model
// =============================================================================

module chv_mul_tb;

  import chv_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned NUM_INSTR              = 3000;
  localparam int unsigned MAX_CYCLES             = 400000;
  localparam int unsigned HALT_PCT               = 2;
  localparam int unsigned ERROR_LIMIT            = 0;     // no early stop
  localparam bit          AIM_AT_READS           = 1'b1;
  localparam bit          HALT_WAITS_FOR_WRITERS = 1'b0;

`define CHV_UNIT_OP mul_op_e
  `include "chv_unit_harness.svh"

  logic half;

  // ===========================================================================
  // Reference model
  // ===========================================================================

  logic [VLEN-1:0] model_prev [NUM_VREGS];

  // Element of the register state before the instruction
  function automatic longint unsigned get_elem(int reg_base, int idx, int eew);
    return elem_of(model_prev, reg_base, idx, eew);
  endfunction

  function automatic void model_exec(uop_t uop, output bit vxsat, output logic [31:0] result,
                                     output int writes);
    mul_op_e op;
    int sew;
    int wsew;
    int deew;
    int vl;
    int vstart;
    longint unsigned s1;
    longint unsigned s2;
    longint unsigned acc;
    longint sa;
    longint sb;
    longint smin;
    longint smax;
    op     = mul_op_e'(uop.op);
    sew    = 8 << uop.vtype.vsew;
    wsew   = 2 * sew;
    deew   = uop.wide_dst ? wsew : sew;
    vl     = uop.vl;
    vstart = uop.vstart;
    vxsat  = 1'b0;
    result = '0;
    smax   = (64'sd1 <<< (sew - 1)) - 1;
    smin   = -(64'sd1 <<< (sew - 1));
    model_prev = model_vreg;

    // Every destination EG from vstart to vl - 1 is written once
    writes = 0;
    if (vl > vstart) begin
      writes = (vl - 1) / (32 / deew) - vstart / (32 / deew) + 1;
    end

    for (int i = vstart; i < vl; i++) begin
      longint unsigned res;
      if (!(uop.vm || model_prev[0][i])) continue;
      s2  = get_elem(uop.vs2, i, sew);
      s1  = (uop.src1_kind == SRC_VEC) ? get_elem(uop.vs1, i, sew) : trunc(uop.scalar, sew);
      acc = get_elem(uop.vd, i, deew);
      sa  = sext_val(s2, sew);
      sb  = sext_val(s1, sew);
      case (op)
        MUL_MUL:     res = s2 * s1;
        MUL_MULH:    res = longint'(sa * sb) >>> sew;
        MUL_MULHU:   res = (s2 * s1) >> sew;
        MUL_MULHSU:  res = longint'(sa * longint'(s1)) >>> sew;
        MUL_MACC:    res = s1 * s2 + acc;
        MUL_NMSAC:   res = acc - s1 * s2;
        MUL_MADD:    res = s1 * acc + s2;
        MUL_NMSUB:   res = s2 - s1 * acc;
        MUL_WMUL:    res = sa * sb;
        MUL_WMULU:   res = s2 * s1;
        MUL_WMULSU:  res = sa * longint'(s1);
        MUL_WMACC:   res = acc + sb * sa;
        MUL_WMACCU:  res = acc + s1 * s2;
        MUL_WMACCSU: res = acc + sb * longint'(s2);
        MUL_WMACCUS: res = acc + longint'(s1) * sa;
        MUL_SMUL: begin
          longint product;
          longint shifted;
          product = sa * sb;
          shifted = (product >>> (sew - 1)) + longint'(round_inc(product, sew - 1, uop.vxrm));
          if (shifted > smax) begin
            shifted = smax;
            vxsat   = 1'b1;
          end
          res = shifted;
        end
        MUL_DIVU: res = (s1 == 0) ? '1 : s2 / s1;
        MUL_REMU: res = (s1 == 0) ? s2 : s2 % s1;
        MUL_DIV: begin
          if (sb == 0) res = '1;
          else if (sa == smin && sb == -1) res = smin;
          else res = sa / sb;
        end
        MUL_REM: begin
          if (sb == 0) res = sa;
          else if (sa == smin && sb == -1) res = 0;
          else res = sa % sb;
        end
        default: begin
          res = 0;
          $error("model: op %s not handled", op.name());
        end
      endcase
      set_elem(uop.vd, i, deew, trunc(res, deew));
    end
  endfunction


  // No multiply or divide starts again after a halt
  function automatic bit restarts(uop_t uop);
    return 1'b0;
  endfunction

  // ===========================================================================
  // Random instructions
  // ===========================================================================

  function automatic uop_t random_uop();
    uop_t    uop;
    mul_op_e op;
    int      sew_lg;
    int      lmul_lg;
    int      vlmax;
    int      d_regs;
    int      s_regs;
    bit      wide;
    bit      three;
    bit      src1_vec;
    bit      legal;

    forever begin
      uop    = '0;
      op     = mul_op_e'($urandom_range(0, MUL_REM));
      wide   = op inside {MUL_WMUL, MUL_WMULU, MUL_WMULSU, MUL_WMACC, MUL_WMACCU, MUL_WMACCSU,
                          MUL_WMACCUS};
      three  = op inside {MUL_MACC, MUL_NMSAC, MUL_MADD, MUL_NMSUB, MUL_WMACC, MUL_WMACCU,
                          MUL_WMACCSU, MUL_WMACCUS};
      sew_lg  = wide ? $urandom_range(0, 1) : $urandom_range(0, 2);
      lmul_lg = wide ? $urandom_range(0, 2) : $urandom_range(0, 3);
      vlmax   = (VLEN << lmul_lg) / (8 << sew_lg);

      uop.unit      = UNIT_MUL;
      uop.op        = OP_W'(op);
      uop.vtype     = '{vill: 1'b0, vma: 1'b0, vta: 1'b0, vsew: sew_e'(sew_lg),
                        vlmul: lmul_e'(lmul_lg)};
      uop.eew       = sew_e'(sew_lg);
      uop.wide_dst  = wide;
      uop.vxrm      = vxrm_e'($urandom_range(0, 3));
      uop.trap_free = 1'b1;

      random_vl(uop, vlmax, 3, 1'b1);

      src1_vec = (op != MUL_WMACCUS) && ($urandom_range(0, 2) != 0);
      if (src1_vec) begin
        uop.src1_kind = SRC_VEC;
      end else begin
        uop.src1_kind = SRC_X;
        case ($urandom_range(0, 5))
          0:       uop.scalar = 32'h0000_0000;
          1:       uop.scalar = 32'hFFFF_FFFF;
          2:       uop.scalar = 32'h8000_0000 >> (24 - 8 * sew_lg);
          default: uop.scalar = $urandom();
        endcase
      end
      uop.vm = $urandom_range(0, 1);

      // Register groups and their legal overlaps
      d_regs  = (1 << lmul_lg) << wide;
      s_regs  = 1 << lmul_lg;
      uop.vd  = 5'(pick_reg(d_regs));
      uop.vs2 = 5'(pick_reg(s_regs));
      uop.vs1 = 5'(pick_reg(s_regs));
      if ($urandom_range(0, 3) == 0) begin
        if (wide) uop.vs2 = 5'(uop.vd + s_regs);
        else uop.vs2 = uop.vd;
      end
      if ($urandom_range(0, 5) == 0) begin
        if (wide) uop.vs1 = 5'(uop.vd + s_regs);
        else uop.vs1 = uop.vd;
      end

      legal = 1'b1;
      if (overlap(uop.vd, d_regs, uop.vs2, s_regs) &&
          !(wide ? (uop.vs2 == uop.vd + s_regs) : (uop.vs2 == uop.vd))) begin
        legal = 1'b0;
      end
      if (src1_vec && overlap(uop.vd, d_regs, uop.vs1, s_regs) &&
          !(wide ? (uop.vs1 == uop.vd + s_regs) : (uop.vs1 == uop.vd))) begin
        legal = 1'b0;
      end
      if (!uop.vm && uop.vd == 0) legal = 1'b0;
      if (int'(uop.vd) + d_regs > 32) legal = 1'b0;
      if (legal) break;
    end

    uop.src[OPND_VS2] = make_range(uop.vs2, s_regs, 1'b0);
    if (src1_vec) uop.src[OPND_VS1] = make_range(uop.vs1, s_regs, 1'b0);
    if (three) uop.src[OPND_VS3] = make_range(uop.vd, d_regs, 1'b0);
    if (!uop.vm) uop.src[OPND_VM] = make_range(0, 1, 1'b0);
    uop.dst = make_range(uop.vd, d_regs, 1'b0);
    return uop;
  endfunction

  // ===========================================================================
  // Device under test
  // ===========================================================================

  chv_mul u_dut (
    .i_half       (half),
    `CHV_UNIT_PORTS
  );

  // Width changes at random times, and often in the cycle a halt starts
  logic halt_q;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      half   <= 1'b0;
      halt_q <= 1'b0;
    end else begin
      halt_q <= halt;
      if ($urandom_range(0, 15) == 0 || (halt && !halt_q && $urandom_range(0, 1) == 0)) begin
        half <= !half;
      end
    end
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  function automatic logic [31:0] start_word(int reg_num);
    return $urandom();
  endfunction

  initial begin
    run_program();
    report();
  end

endmodule
