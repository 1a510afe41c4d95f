// =============================================================================
// chv_alu_tb.sv : integer unit testbench with element model
// =============================================================================

module chv_alu_tb;

  import chv_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned NUM_INSTR              = 3000;
  localparam int unsigned MAX_CYCLES             = 400000;
  localparam int unsigned HALT_PCT               = 2;
  localparam int unsigned ERROR_LIMIT            = 0;     // no early stop
  localparam bit          AIM_AT_READS           = 1'b0;
  localparam bit          HALT_WAITS_FOR_WRITERS = 1'b1;

`define CHV_UNIT_OP alu_op_e
  `include "chv_unit_harness.svh"

  logic half;

  // ===========================================================================
  // Reference model
  // ===========================================================================

  function automatic longint unsigned get_elem(int reg_base, int idx, int eew);
    return elem_of(model_vreg, reg_base, idx, eew);
  endfunction

  function automatic bit get_bit(int reg_num, int idx);
    return model_vreg[reg_num][idx];
  endfunction

  // Unsigned result clipped to umax, with vxsat set by a clip
  function automatic longint unsigned clip_unsigned(longint unsigned value, longint unsigned umax,
                                                    inout bit vxsat);
    if (value > umax) begin
      vxsat = 1'b1;
    end
    return (value > umax) ? umax : value;
  endfunction

  // Signed result clipped to smin and smax, with vxsat set by a clip
  function automatic longint clip_signed(longint value, longint smin, longint smax,
                                         inout bit vxsat);
    if (value > smax || value < smin) begin
      vxsat = 1'b1;
    end
    return (value > smax) ? smax : ((value < smin) ? smin : value);
  endfunction

  function automatic void model_exec(uop_t uop, output bit vxsat, output logic [31:0] result,
                                     output int writes);
    alu_op_e op;
    int sew;
    int vl;
    int vstart;
    int wsew;
    longint unsigned s1;
    longint unsigned s2;
    longint unsigned res;
    longint sres;
    longint unsigned umax;
    longint smax;
    longint smin;
    bit active;
    bit carry;
    int vd;
    int vs1;
    int vs2;
    int first_eg;
    int last_eg;
    op     = alu_op_e'(uop.op);
    sew    = 8 << uop.vtype.vsew;
    wsew   = 2 * sew;
    vl     = uop.vl;
    vstart = uop.vstart;
    vd     = uop.vd;
    vs1    = uop.vs1;
    vs2    = uop.vs2;
    vxsat  = 1'b0;
    result = '0;
    umax   = trunc(-64'sd1, sew);
    smax   = (64'sd1 <<< (sew - 1)) - 1;
    smin   = -(64'sd1 <<< (sew - 1));

    // Expected number of destination writes
    writes = 0;
    if (vl > vstart) begin
      if (op inside {ALU_REDSUM, ALU_REDAND, ALU_REDOR, ALU_REDXOR, ALU_REDMINU, ALU_REDMIN,
                     ALU_REDMAXU, ALU_REDMAX, ALU_WREDSUMU, ALU_WREDSUM}) begin
        writes = 1;
      end else if (uop.mask_dst) begin
        writes = (vl - 1) / 32 - vstart / 32 + 1;
      end else begin
        int deew;
        deew     = uop.wide_dst ? wsew : sew;
        first_eg = vstart / (32 / deew);
        last_eg  = (vl - 1) / (32 / deew);
        writes   = last_eg - first_eg + 1;
      end
    end

    // Reductions
    if (op inside {ALU_REDSUM, ALU_REDAND, ALU_REDOR, ALU_REDXOR, ALU_REDMINU, ALU_REDMIN,
                   ALU_REDMAXU, ALU_REDMAX, ALU_WREDSUMU, ALU_WREDSUM}) begin
      int aw;
      longint unsigned acc;
      if (vl == 0) return;
      aw  = (op inside {ALU_WREDSUMU, ALU_WREDSUM}) ? wsew : sew;
      acc = get_elem(vs1, 0, aw);
      for (int i = 0; i < vl; i++) begin
        if (!(uop.vm || get_bit(0, i))) continue;
        s2 = get_elem(vs2, i, sew);
        case (op)
          ALU_REDSUM:   acc = trunc(acc + s2, aw);
          ALU_WREDSUMU: acc = trunc(acc + s2, aw);
          ALU_WREDSUM:  acc = trunc(acc + longint'(sext_val(s2, sew)), aw);
          ALU_REDAND:   acc = acc & s2;
          ALU_REDOR:    acc = acc | s2;
          ALU_REDXOR:   acc = acc ^ s2;
          ALU_REDMINU:  acc = (s2 < acc) ? s2 : acc;
          ALU_REDMAXU:  acc = (s2 > acc) ? s2 : acc;
          ALU_REDMIN:   acc = (sext_val(s2, sew) < sext_val(acc, sew)) ? s2 : acc;
          default:      acc = (sext_val(s2, sew) > sext_val(acc, sew)) ? s2 : acc;
        endcase
      end
      set_elem(vd, 0, aw, acc);
      return;
    end

    // Mask logical
    if (op inside {ALU_MAND, ALU_MNAND, ALU_MANDN, ALU_MXOR, ALU_MOR, ALU_MNOR, ALU_MORN,
                   ALU_MXNOR}) begin
      for (int i = vstart; i < vl; i++) begin
        bit a;
        bit b;
        bit r;
        a = get_bit(vs2, i);
        b = get_bit(vs1, i);
        case (op)
          ALU_MAND:  r = a & b;
          ALU_MNAND: r = !(a & b);
          ALU_MANDN: r = a & !b;
          ALU_MXOR:  r = a ^ b;
          ALU_MOR:   r = a | b;
          ALU_MNOR:  r = !(a | b);
          ALU_MORN:  r = a | !b;
          default:   r = !(a ^ b);
        endcase
        model_vreg[vd][i] = r;
      end
      return;
    end

    // Element-wise, with v0 read before any write to it
    begin
      logic [VLEN-1:0] v0_copy;
      logic [VLEN-1:0] vd_mask;
      v0_copy = model_vreg[0];
      vd_mask = model_vreg[vd];
      for (int i = vstart; i < vl; i++) begin
        bit mbit;
        mbit   = v0_copy[i];
        active = uop.vm || mbit;
        carry  = uop.carry_in ? mbit : 1'b0;
        if (!active) continue;

        // Source elements
        if (op inside {ALU_NSRL, ALU_NSRA, ALU_NCLIPU, ALU_NCLIP}) begin
          s2 = get_elem(vs2, i, wsew);
        end else if (op inside {ALU_ZEXT, ALU_SEXT}) begin
          s2 = get_elem(vs2, i, sew >> uop.ext_factor);
        end else if (uop.wide_src2) begin
          s2 = get_elem(vs2, i, wsew);
        end else begin
          s2 = get_elem(vs2, i, sew);
        end
        if (uop.src1_kind == SRC_VEC) begin
          s1 = get_elem(vs1, i, sew);
        end else begin
          s1 = trunc(uop.scalar, sew);
        end

        case (op)
          ALU_ADD:  set_elem(vd, i, sew, trunc(s2 + s1, sew));
          ALU_SUB:  set_elem(vd, i, sew, trunc(s2 - s1, sew));
          ALU_RSUB: set_elem(vd, i, sew, trunc(s1 - s2, sew));
          ALU_ADC:  set_elem(vd, i, sew, trunc(s2 + s1 + carry, sew));
          ALU_SBC:  set_elem(vd, i, sew, trunc(s2 - s1 - carry, sew));
          ALU_MADC: vd_mask[i] = ((s2 + s1 + carry) >> sew) & 1;
          ALU_MSBC: vd_mask[i] = (s2 < s1 + carry);
          ALU_AND:  set_elem(vd, i, sew, s2 & s1);
          ALU_OR:   set_elem(vd, i, sew, s2 | s1);
          ALU_XOR:  set_elem(vd, i, sew, s2 ^ s1);
          ALU_SLL:  set_elem(vd, i, sew, trunc(s2 << (s1 % sew), sew));
          ALU_SRL:  set_elem(vd, i, sew, s2 >> (s1 % sew));
          ALU_SRA:  set_elem(vd, i, sew, trunc(sext_val(s2, sew) >>> (s1 % sew), sew));
          ALU_NSRL: set_elem(vd, i, sew, trunc(s2 >> (s1 % wsew), sew));
          ALU_NSRA: set_elem(vd, i, sew, trunc(sext_val(s2, wsew) >>> (s1 % wsew), sew));
          ALU_MSEQ:  vd_mask[i] = s2 == s1;
          ALU_MSNE:  vd_mask[i] = s2 != s1;
          ALU_MSLTU: vd_mask[i] = s2 < s1;
          ALU_MSLT:  vd_mask[i] = sext_val(s2, sew) < sext_val(s1, sew);
          ALU_MSLEU: vd_mask[i] = s2 <= s1;
          ALU_MSLE:  vd_mask[i] = sext_val(s2, sew) <= sext_val(s1, sew);
          ALU_MSGTU: vd_mask[i] = s2 > s1;
          ALU_MSGT:  vd_mask[i] = sext_val(s2, sew) > sext_val(s1, sew);
          ALU_MINU: set_elem(vd, i, sew, (s2 < s1) ? s2 : s1);
          ALU_MAXU: set_elem(vd, i, sew, (s2 > s1) ? s2 : s1);
          ALU_MIN:  set_elem(vd, i, sew, (sext_val(s2, sew) < sext_val(s1, sew)) ? s2 : s1);
          ALU_MAX:  set_elem(vd, i, sew, (sext_val(s2, sew) > sext_val(s1, sew)) ? s2 : s1);
          ALU_SADDU: begin
            res = s2 + s1;
            res = clip_unsigned(res, umax, vxsat);
            set_elem(vd, i, sew, res);
          end
          ALU_SSUBU: begin
            if (s2 < s1) begin
              res   = 0;
              vxsat = 1'b1;
            end else begin
              res = s2 - s1;
            end
            set_elem(vd, i, sew, res);
          end
          ALU_SADD, ALU_SSUB: begin
            sres = (op == ALU_SADD) ? sext_val(s2, sew) + sext_val(s1, sew) :
                                      sext_val(s2, sew) - sext_val(s1, sew);
            sres = clip_signed(sres, smin, smax, vxsat);
            set_elem(vd, i, sew, trunc(sres, sew));
          end
          ALU_AADDU, ALU_ASUBU: begin
            res = (op == ALU_AADDU) ? s2 + s1 : s2 - s1;
            res = (res >> 1) + round_inc(res, 1, uop.vxrm);
            set_elem(vd, i, sew, trunc(res, sew));
          end
          ALU_AADD, ALU_ASUB: begin
            sres = (op == ALU_AADD) ? sext_val(s2, sew) + sext_val(s1, sew) :
                                      sext_val(s2, sew) - sext_val(s1, sew);
            sres = (sres >>> 1) + longint'(round_inc(sres, 1, uop.vxrm));
            set_elem(vd, i, sew, trunc(sres, sew));
          end
          ALU_SSRL: begin
            int d;
            d   = s1 % sew;
            res = (s2 >> d) + round_inc(s2, d, uop.vxrm);
            set_elem(vd, i, sew, trunc(res, sew));
          end
          ALU_SSRA: begin
            int d;
            d    = s1 % sew;
            sres = (sext_val(s2, sew) >>> d) + longint'(round_inc(s2, d, uop.vxrm));
            set_elem(vd, i, sew, trunc(sres, sew));
          end
          ALU_NCLIPU: begin
            int d;
            d   = s1 % wsew;
            res = (s2 >> d) + round_inc(s2, d, uop.vxrm);
            res = clip_unsigned(res, umax, vxsat);
            set_elem(vd, i, sew, res);
          end
          ALU_NCLIP: begin
            int d;
            d    = s1 % wsew;
            sres = (sext_val(s2, wsew) >>> d) + longint'(round_inc(s2, d, uop.vxrm));
            sres = clip_signed(sres, smin, smax, vxsat);
            set_elem(vd, i, sew, trunc(sres, sew));
          end
          ALU_WADDU, ALU_WSUBU: begin
            res = (op == ALU_WADDU) ? s2 + s1 : s2 - s1;
            set_elem(vd, i, wsew, trunc(res, wsew));
          end
          ALU_WADD, ALU_WSUB: begin
            longint a;
            a    = uop.wide_src2 ? sext_val(s2, wsew) : sext_val(s2, sew);
            sres = (op == ALU_WADD) ? a + sext_val(s1, sew) : a - sext_val(s1, sew);
            set_elem(vd, i, wsew, trunc(sres, wsew));
          end
          ALU_ZEXT: set_elem(vd, i, sew, s2);
          ALU_SEXT: set_elem(vd, i, sew, trunc(sext_val(s2, sew >> uop.ext_factor), sew));
          default: $error("model: op %s not handled", op.name());
        endcase
      end
      if (uop.mask_dst) begin
        model_vreg[vd] = vd_mask;
      end
    end
  endfunction


  // A halted reduction writes nothing and starts again
  function automatic bit restarts(uop_t uop);
    return alu_op_e'(uop.op) inside {ALU_REDSUM, ALU_REDAND, ALU_REDOR, ALU_REDXOR, ALU_REDMINU,
                                     ALU_REDMIN, ALU_REDMAXU, ALU_REDMAX, ALU_WREDSUMU,
                                     ALU_WREDSUM};
  endfunction

  // ===========================================================================
  // Random instructions
  // ===========================================================================

  function automatic uop_t random_uop();
    uop_t uop;
    alu_op_e op;
    int sew_lg;
    int lmul_lg;
    int vlmax;
    int d_regs;
    int s2_regs;
    int s1_regs;
    bit wide_dst;
    bit wide_src2;
    bit red;
    bit mlog;
    bit narrow;
    bit mask_dst;
    bit ext;
    bit src1_vec;
    bit legal;

    forever begin
      uop = '0;
      op  = alu_op_e'($urandom_range(0, ALU_WREDSUM));
      red    = op inside {ALU_REDSUM, ALU_REDAND, ALU_REDOR, ALU_REDXOR, ALU_REDMINU, ALU_REDMIN,
                          ALU_REDMAXU, ALU_REDMAX, ALU_WREDSUMU, ALU_WREDSUM};
      mlog   = op inside {ALU_MAND, ALU_MNAND, ALU_MANDN, ALU_MXOR, ALU_MOR, ALU_MNOR, ALU_MORN,
                          ALU_MXNOR};
      narrow = op inside {ALU_NSRL, ALU_NSRA, ALU_NCLIPU, ALU_NCLIP};
      ext    = op inside {ALU_ZEXT, ALU_SEXT};
      mask_dst = mlog || (op inside {ALU_MADC, ALU_MSBC, ALU_MSEQ, ALU_MSNE, ALU_MSLTU, ALU_MSLT,
                                     ALU_MSLEU, ALU_MSLE, ALU_MSGTU, ALU_MSGT});
      wide_dst  = op inside {ALU_WADDU, ALU_WADD, ALU_WSUBU, ALU_WSUB, ALU_WREDSUMU, ALU_WREDSUM};
      wide_src2 = narrow || ((op inside {ALU_WADDU, ALU_WADD, ALU_WSUBU, ALU_WSUB}) &&
                             $urandom_range(0, 1));

      sew_lg  = $urandom_range(0, 2);
      lmul_lg = $urandom_range(0, 3);
      if (wide_dst || narrow) begin
        sew_lg  = $urandom_range(0, 1);
        lmul_lg = $urandom_range(0, 2);
      end
      if (ext) begin
        uop.ext_factor = 2'($urandom_range(1, 2));
        sew_lg = (uop.ext_factor == 2) ? 2 : $urandom_range(1, 2);
      end
      vlmax = (VLEN << lmul_lg) / (8 << sew_lg);

      uop.unit      = UNIT_ALU;
      uop.op        = OP_W'(op);
      uop.vtype     = '{vill: 1'b0, vma: 1'b0, vta: 1'b0, vsew: sew_e'(sew_lg),
                        vlmul: lmul_e'(lmul_lg)};
      uop.eew       = ext ? sew_e'(sew_lg - uop.ext_factor) : sew_e'(sew_lg);
      uop.wide_dst  = wide_dst;
      uop.wide_src2 = wide_src2;
      uop.mask_dst  = mask_dst;
      uop.vxrm      = vxrm_e'($urandom_range(0, 3));
      uop.trap_free = 1'b1;

      random_vl(uop, vlmax, 2, !red);

      // Source kind and carry
      src1_vec = mlog || red || ($urandom_range(0, 2) != 0);
      if (ext) src1_vec = 1'b0;
      if (src1_vec) begin
        uop.src1_kind = SRC_VEC;
      end else if ($urandom_range(0, 1)) begin
        uop.src1_kind = SRC_X;
        uop.scalar    = $urandom();
      end else begin
        uop.src1_kind = SRC_IMM;
        if (op inside {ALU_SLL, ALU_SRL, ALU_SRA, ALU_SSRL, ALU_SSRA, ALU_NSRL, ALU_NSRA,
                       ALU_NCLIPU, ALU_NCLIP}) begin
          uop.scalar = $urandom_range(0, 31);
        end else begin
          uop.scalar = 32'($signed(5'($urandom_range(0, 31))));
        end
      end
      if (ext) uop.src1_kind = SRC_VEC;
      uop.vm = (mlog || $urandom_range(0, 1)) ? 1'b1 : 1'b0;
      if (op inside {ALU_ADC, ALU_SBC}) begin
        uop.carry_in = 1'b1;
        uop.vm       = 1'b1;
      end else if (op inside {ALU_MADC, ALU_MSBC}) begin
        uop.carry_in = $urandom_range(0, 1);
        uop.vm       = 1'b1;
      end

      // Register groups
      d_regs  = mask_dst || red ? 1 : ((1 << lmul_lg) << wide_dst);
      s2_regs = mlog ? 1 : ((1 << lmul_lg) << wide_src2);
      if (ext) s2_regs = ((1 << lmul_lg) >> uop.ext_factor) < 1 ? 1 :
                         ((1 << lmul_lg) >> uop.ext_factor);
      s1_regs = (mlog || red) ? 1 : (1 << lmul_lg);
      uop.vd  = 5'(pick_reg(d_regs));
      uop.vs2 = 5'(pick_reg(s2_regs));
      uop.vs1 = 5'(pick_reg(s1_regs));
      if (!mlog && !red && !mask_dst && $urandom_range(0, 3) == 0) begin
        if (wide_dst && !wide_src2 && s2_regs >= 1) begin
          uop.vs2 = 5'(uop.vd + s2_regs);
        end else if (!wide_dst && !narrow && !ext) begin
          uop.vs2 = uop.vd;
        end
      end

      // Legality of overlaps
      legal = 1'b1;
      if (!mlog && !red) begin
        bit same2;
        same2 = (!wide_dst && !wide_src2 && !ext && !mask_dst) || (wide_dst && wide_src2);
        if (overlap(uop.vd, d_regs, uop.vs2, s2_regs) && !(same2 && uop.vd == uop.vs2) &&
            !(wide_dst && !wide_src2 && uop.vs2 == uop.vd + s2_regs)) begin
          legal = 1'b0;
        end
        if (src1_vec && overlap(uop.vd, d_regs, uop.vs1, s1_regs) &&
            !((!wide_dst && !mask_dst) && uop.vd == uop.vs1)) begin
          legal = 1'b0;
        end
        if (!mask_dst && (!uop.vm || uop.carry_in) && uop.vd == 0) begin
          legal = 1'b0;
        end
      end
      if (int'(uop.vd) + d_regs > 32 || int'(uop.vs2) + s2_regs > 32) legal = 1'b0;
      if (legal) break;
    end

    uop.src[OPND_VS2] = make_range(uop.vs2, s2_regs, 1'b0);
    if (src1_vec && !ext) begin
      uop.src[OPND_VS1] = make_range(uop.vs1, s1_regs, red);
    end
    if (!uop.vm || uop.carry_in) begin
      uop.src[OPND_VM] = make_range(0, 1, red);
    end
    uop.dst = make_range(uop.vd, d_regs, 1'b0);
    return uop;
  endfunction

  // ===========================================================================
  // Device under test
  // ===========================================================================

  chv_alu u_dut (
    .i_half       (half),
    `CHV_UNIT_PORTS
  );

  // Every read step granted at half width takes two beats
  logic step_in_beat0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_in_beat0 <= 1'b0;
    end else begin
      if (rd_gnt && step_in_beat0) begin
        $error("read granted during the first half-width beat of the previous step");
        errors++;
      end
      step_in_beat0 <= rd_gnt && half && !flush_mask[rd_req.entry];
    end
  end

  // Width changes at random times
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      half <= 1'b0;
    end else if ($urandom_range(0, 15) == 0) begin
      half <= !half;
    end
  end

  // Half-width work of shifts and reductions. The run fails if a kind of it
  // never occurs, so the results above cover it.
  int unsigned half_shift_words;
  int unsigned half_shift_parts;
  int unsigned half_red_beats;
  int unsigned half_red_word_folds;
  int unsigned red_both_widths;
  bit          red_saw_half;
  bit          red_saw_full;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      red_saw_half <= 1'b0;
      red_saw_full <= 1'b0;
    end else begin
      if (u_dut.u_exec.p1_valid_r && u_dut.u_exec.split && u_dut.u_exec.p1_beat_r &&
          u_dut.u_exec.p1_r.op inside {ALU_SLL, ALU_SRL, ALU_SRA, ALU_SSRL, ALU_SSRA, ALU_NSRL,
                                       ALU_NSRA, ALU_NCLIPU, ALU_NCLIP}) begin
        half_shift_parts++;
        if (u_dut.u_exec.p1_r.ow == 2'd2) half_shift_words++;
      end
      if (u_dut.u_exec.u_red.i_valid) begin
        if (u_dut.u_exec.u_red.beat_hi) begin
          half_red_beats++;
          if (u_dut.u_exec.p2_r.red_phase == 2'd3) half_red_word_folds++;
        end
        if (u_dut.u_exec.p2_r.red_phase == 2'd0 && u_dut.u_exec.p2_r.grp_first &&
            !u_dut.u_exec.u_red.beat_hi) begin
          red_saw_half <= u_dut.u_exec.p2_half_r;
          red_saw_full <= !u_dut.u_exec.p2_half_r;
        end else begin
          if (u_dut.u_exec.p2_half_r) red_saw_half <= 1'b1;
          else red_saw_full <= 1'b1;
          if (u_dut.u_exec.p2_r.red_phase == 2'd3 && u_dut.u_exec.p2_last_r &&
              (red_saw_half || u_dut.u_exec.p2_half_r) &&
              (red_saw_full || !u_dut.u_exec.p2_half_r)) begin
            red_both_widths++;
          end
        end
      end
    end
  end

  task automatic check_half_work();
    $display("FIGURE half width: %0d split shifts (%0d words), %0d second reduction beats (%0d final folds), %0d reductions across a switch",
             half_shift_parts, half_shift_words, half_red_beats, half_red_word_folds,
             red_both_widths);
    if (half_shift_words == 0 || half_shift_parts == half_shift_words || half_red_beats == 0 ||
        half_red_word_folds == 0 || red_both_widths == 0) begin
      $error("half-width shifts or reductions not exercised");
      errors++;
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  function automatic logic [31:0] start_word(int reg_num);
    return $urandom();
  endfunction

  initial begin
    run_program();
    check_half_work();
    report();
  end

endmodule
