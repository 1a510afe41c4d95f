// =============================================================================
// chv_ref_arith.svh : integer, fixed-point and multiply semantics
// =============================================================================

// ===========================================================================
// Legality
// ===========================================================================

function bit chv_ref_model::legal_arith();
  int  lmul       = lmul_log2;
  bit  vector_one = (dec.src == SRC_VECTOR) && !dec.unary;
  bit  narrow_ok  = (sew * 2 <= int'(REF_ELEN)) && (lmul <= 2);

  if (dec.shape == SHAPE_PERM) return legal_perm();
  if (!vtype_ok()) return 1'b0;
  if (dec.floating && !legal_float()) return 1'b0;

  case (dec.shape)
    SHAPE_SINGLE, SHAPE_CARRY: begin
      if (!aligned(vd, lmul) || !aligned(vs2, lmul)) return 1'b0;
      if (vector_one && !aligned(vs1, lmul)) return 1'b0;
      if (!vm && vd == 0) return 1'b0;
    end

    // A mask destination may share only the first register of a source group
    SHAPE_MASK_OUT: begin
      if (!aligned(vs2, lmul)) return 1'b0;
      if (overlap_narrow(vd, 0, vs2, lmul)) return 1'b0;
      if (vector_one && (!aligned(vs1, lmul) || overlap_narrow(vd, 0, vs1, lmul))) return 1'b0;
    end

    SHAPE_WIDE, SHAPE_WIDE_W: begin
      if (!narrow_ok) return 1'b0;
      if (!aligned(vd, lmul + 1)) return 1'b0;
      if (dec.shape == SHAPE_WIDE) begin
        if (!aligned(vs2, lmul) || overlap_widen(vd, lmul + 1, vs2, lmul)) return 1'b0;
      end else begin
        if (!aligned(vs2, lmul + 1)) return 1'b0;
      end
      if (vector_one && (!aligned(vs1, lmul) || overlap_widen(vd, lmul + 1, vs1, lmul))) return 1'b0;
      if (!vm && vd == 0) return 1'b0;
    end

    SHAPE_NARROW: begin
      if (!narrow_ok) return 1'b0;
      if (!aligned(vd, lmul) || !aligned(vs2, lmul + 1)) return 1'b0;
      if (overlap_narrow(vd, lmul, vs2, lmul + 1)) return 1'b0;
      if (vector_one && !aligned(vs1, lmul)) return 1'b0;
      if (!vm && vd == 0) return 1'b0;
    end

    SHAPE_EXTEND: begin
      int source_log2 = lmul - log2_of(int'(dec.extend_factor));
      if (sew / int'(dec.extend_factor) < 8) return 1'b0;
      if (!aligned(vd, lmul) || !aligned(vs2, source_log2)) return 1'b0;
      if (overlap_widen(vd, lmul, vs2, source_log2)) return 1'b0;
      if (!vm && vd == 0) return 1'b0;
    end

    SHAPE_MASK_LOGIC: ;

    SHAPE_REDUCE, SHAPE_REDUCE_WIDE: begin
      if (dec.shape == SHAPE_REDUCE_WIDE && sew * 2 > int'(REF_ELEN)) return 1'b0;
      if (!aligned(vs2, lmul)) return 1'b0;
      if (vstart != 0) return 1'b0;
    end

    default: return 1'b0;
  endcase
  return 1'b1;
endfunction

// ===========================================================================
// Dispatch
// ===========================================================================

function void chv_ref_model::run_arith();
  snapshot = vreg;
  if (dec.shape == SHAPE_PERM) begin
    run_perm();
    return;
  end
  if (dec.group == GROUP_FPU) begin
    run_float();
    return;
  end
  case (dec.shape)
    SHAPE_SINGLE, SHAPE_CARRY:         run_single();
    SHAPE_MASK_OUT:                    run_mask_out();
    SHAPE_WIDE, SHAPE_WIDE_W:          run_wide();
    SHAPE_NARROW:                      run_narrow();
    SHAPE_EXTEND:                      run_extend();
    SHAPE_MASK_LOGIC:                  run_mask_logic();
    SHAPE_REDUCE, SHAPE_REDUCE_WIDE:   run_reduce();
    default: ;
  endcase
endfunction

// ===========================================================================
// Operand helpers
// ===========================================================================

function bit [31:0] chv_ref_model::scalar_operand();
  case (dec.src)
    SRC_SCALAR: return rs1_value;
    SRC_SIMM:   return {{27{instruction[19]}}, instruction[19:15]};
    SRC_UIMM:   return 32'(instruction[19:15]);
    SRC_FLOAT:  return (frs1_value[31:16] == 16'hFFFF) ? 32'(frs1_value[15:0]) : 32'(chv_ref_fp16::CANONICAL_NAN);
    default:    return '0;
  endcase
endfunction

function bit [31:0] chv_ref_model::operand_one(int index, int width);
  if (dec.src == SRC_VECTOR) return source_element(vs1, index, width);
  return scalar_operand();
endfunction

function bit [31:0] chv_ref_model::source_element(int base, int index, int eew);
  int per_register = REF_VLEN / eew;
  int reg_number     = (base + index / per_register) % 32;
  int offset       = (index % per_register) * eew;
  bit [31:0] value = '0;
  for (int b = 0; b < eew; b++) value[b] = snapshot[reg_number][offset+b];
  return value;
endfunction

function bit chv_ref_model::source_active(int index);
  return vm || snapshot[0][index];
endfunction

function longint chv_ref_model::signed_of(bit [31:0] value, int width);
  longint result = longint'(value) & ((64'sd1 <<< width) - 1);
  if (value[width-1]) result = result - (64'sd1 <<< width);
  return result;
endfunction

function longint chv_ref_model::unsigned_of(bit [31:0] value, int width);
  return longint'(value) & ((64'sd1 <<< width) - 1);
endfunction

// Shift right with the increment selected by vxrm
function longint chv_ref_model::round_shift(longint value, int shift);
  bit     increment;
  longint below;
  if (shift <= 0) return value;
  below = value & ((64'sd1 <<< shift) - 1);
  case (vxrm[1:0])
    2'd0: increment = value[shift-1];
    2'd1: increment = value[shift-1] && ((shift > 1 && (value & ((64'sd1 <<< (shift - 1)) - 1)) != 0) || value[shift]);
    2'd2: increment = 1'b0;
    default: increment = !value[shift] && (below != 0);
  endcase
  return (value >>> shift) + longint'(increment);
endfunction

function longint chv_ref_model::clamp_signed(longint value, int width, inout bit saturated);
  longint high = (64'sd1 <<< (width - 1)) - 1;
  longint low  = -(64'sd1 <<< (width - 1));
  if (value > high) begin
    saturated = 1'b1;
    return high;
  end
  if (value < low) begin
    saturated = 1'b1;
    return low;
  end
  return value;
endfunction

function longint chv_ref_model::clamp_unsigned(longint value, int width, inout bit saturated);
  longint high = (64'sd1 <<< width) - 1;
  if (value > high) begin
    saturated = 1'b1;
    return high;
  end
  if (value < 0) begin
    saturated = 1'b1;
    return 0;
  end
  return value;
endfunction

// ===========================================================================
// Single-width element operation
// ===========================================================================

function bit [31:0] chv_ref_model::single_op(bit [31:0] a, bit [31:0] b, bit [31:0] d,
                                             bit carry, inout bit saturated);
  longint          sa    = signed_of(a, sew);
  longint          sb    = signed_of(b, sew);
  longint          sd    = signed_of(d, sew);
  longint          ua    = unsigned_of(a, sew);
  longint          ub    = unsigned_of(b, sew);
  longint          min_s = -(64'sd1 <<< (sew - 1));
  longint          max_u = (64'sd1 <<< sew) - 1;
  int              shift = int'(ub) & (sew - 1);
  longint          r;
  longint unsigned product_u;

  case (dec.op)
    OP_ADD:    r = ua + ub;
    OP_SUB:    r = ua - ub;
    OP_RSUB:   r = ub - ua;
    OP_ADC:    r = ua + ub + longint'(carry);
    OP_SBC:    r = ua - ub - longint'(carry);
    OP_AND:    r = ua & ub;
    OP_OR:     r = ua | ub;
    OP_XOR:    r = ua ^ ub;
    OP_SLL:    r = ua << shift;
    OP_SRL:    r = ua >> shift;
    OP_SRA:    r = sa >>> shift;
    OP_MINU:   r = (ua < ub) ? ua : ub;
    OP_MIN:    r = (sa < sb) ? sa : sb;
    OP_MAXU:   r = (ua > ub) ? ua : ub;
    OP_MAX:    r = (sa > sb) ? sa : sb;
    OP_SADDU:  r = clamp_unsigned(ua + ub, sew, saturated);
    OP_SADD:   r = clamp_signed(sa + sb, sew, saturated);
    OP_SSUBU:  r = clamp_unsigned(ua - ub, sew, saturated);
    OP_SSUB:   r = clamp_signed(sa - sb, sew, saturated);
    OP_AADDU:  r = round_shift(ua + ub, 1);
    OP_AADD:   r = round_shift(sa + sb, 1);
    OP_ASUBU:  r = round_shift(ua - ub, 1);
    OP_ASUB:   r = round_shift(sa - sb, 1);
    OP_SSRL:   r = round_shift(ua, shift);
    OP_SSRA:   r = round_shift(sa, shift);
    OP_MUL:    r = sa * sb;
    OP_MULH:   r = (sa * sb) >>> sew;
    OP_MULHU: begin
      product_u = longint'(ua) * longint'(ub);
      r         = longint'(product_u >> sew);
    end
    OP_MULHSU: r = (sa * ub) >>> sew;
    OP_MACC:   r = sb * sa + sd;
    OP_NMSAC:  r = sd - sb * sa;
    OP_MADD:   r = sb * sd + sa;
    OP_NMSUB:  r = sa - sb * sd;
    OP_SMUL:   r = clamp_signed(round_shift(sa * sb, sew - 1), sew, saturated);
    OP_DIVU:   r = (ub == 0) ? max_u : ua / ub;
    OP_DIV: begin
      if (sb == 0) r = -1;
      else if (sa == min_s && sb == -1) r = min_s;
      else r = sa / sb;
    end
    OP_REMU:   r = (ub == 0) ? ua : ua % ub;
    OP_REM: begin
      if (sb == 0) r = sa;
      else if (sa == min_s && sb == -1) r = 0;
      else r = sa % sb;
    end
    OP_MERGE:  r = carry ? ub : ua;
    OP_MV:     r = ub;
    default:   r = 0;
  endcase
  return 32'(r);
endfunction

// ===========================================================================
// Element loops
// ===========================================================================

function void chv_ref_model::run_single();
  bit saturated = 1'b0;
  bit all_lanes = (dec.shape == SHAPE_CARRY);

  for (int i = int'(vstart); i < int'(body_end(vl)); i++) begin
    bit [31:0] a;
    bit [31:0] b;
    bit [31:0] d;
    if (!all_lanes && !source_active(i)) continue;
    a = source_element(vs2, i, sew);
    b = operand_one(i, sew);
    d = source_element(vd, i, sew);
    set_element(vd, i, sew, single_op(a, b, d, all_lanes && snapshot[0][i], saturated));
  end
  if (saturated) vxsat = 1;
endfunction

function void chv_ref_model::run_mask_out();
  bit carry_ops = (dec.op == OP_MADC || dec.op == OP_MSBC);

  for (int i = int'(vstart); i < int'(body_end(vl)); i++) begin
    longint sa;
    longint sb;
    longint ua;
    longint ub;
    longint carry;
    bit     value;
    bit [31:0] b;

    if (!carry_ops && !source_active(i)) continue;
    b     = operand_one(i, sew);
    sa    = signed_of(source_element(vs2, i, sew), sew);
    ua    = unsigned_of(source_element(vs2, i, sew), sew);
    sb    = signed_of(b, sew);
    ub    = unsigned_of(b, sew);
    carry = (carry_ops && !vm) ? longint'(snapshot[0][i]) : 0;

    case (dec.op)
      OP_MADC:  value = ((ua + ub + carry) >>> sew) != 0;
      OP_MSBC:  value = (ua - ub - carry) < 0;
      OP_MSEQ:  value = (ua == ub);
      OP_MSNE:  value = (ua != ub);
      OP_MSLTU: value = (ua < ub);
      OP_MSLT:  value = (sa < sb);
      OP_MSLEU: value = (ua <= ub);
      OP_MSLE:  value = (sa <= sb);
      OP_MSGTU: value = (ua > ub);
      OP_MSGT:  value = (sa > sb);
      default:  value = 1'b0;
    endcase
    set_mask(vd, i, value);
  end
endfunction

function void chv_ref_model::run_wide();
  int wide = 2 * sew;

  for (int i = int'(vstart); i < int'(body_end(vl)); i++) begin
    bit [31:0] a;
    bit [31:0] b;
    longint    sa;
    longint    ua;
    longint    sb;
    longint    ub;
    longint    sd;
    longint    r;

    if (!source_active(i)) continue;
    a  = source_element(vs2, i, (dec.shape == SHAPE_WIDE_W) ? wide : sew);
    b  = operand_one(i, sew);
    sb = signed_of(b, sew);
    ub = unsigned_of(b, sew);
    sd = signed_of(source_element(vd, i, wide), wide);
    if (dec.shape == SHAPE_WIDE_W) begin
      sa = signed_of(a, wide);
      ua = unsigned_of(a, wide);
    end else begin
      sa = signed_of(a, sew);
      ua = unsigned_of(a, sew);
    end

    case (dec.op)
      OP_WADDU, OP_WADDU_W: r = ua + ub;
      OP_WADD, OP_WADD_W:   r = sa + sb;
      OP_WSUBU, OP_WSUBU_W: r = ua - ub;
      OP_WSUB, OP_WSUB_W:   r = sa - sb;
      OP_WMULU:             r = ua * ub;
      OP_WMUL:              r = sa * sb;
      OP_WMULSU:            r = sa * ub;
      OP_WMACCU:            r = ub * ua + sd;
      OP_WMACC:             r = sb * sa + sd;
      OP_WMACCSU:           r = sb * ua + sd;
      OP_WMACCUS:           r = ub * sa + sd;
      default:              r = 0;
    endcase
    set_element(vd, i, wide, 32'(r));
  end
endfunction

function void chv_ref_model::run_narrow();
  int wide      = 2 * sew;
  bit saturated = 1'b0;

  for (int i = int'(vstart); i < int'(body_end(vl)); i++) begin
    bit [31:0] a;
    int        shift;
    longint    r;

    if (!source_active(i)) continue;
    a     = source_element(vs2, i, wide);
    shift = int'(unsigned_of(operand_one(i, sew), sew)) & (wide - 1);

    case (dec.op)
      OP_NSRL:   r = unsigned_of(a, wide) >> shift;
      OP_NSRA:   r = signed_of(a, wide) >>> shift;
      OP_NCLIPU: r = clamp_unsigned(round_shift(unsigned_of(a, wide), shift), sew, saturated);
      OP_NCLIP:  r = clamp_signed(round_shift(signed_of(a, wide), shift), sew, saturated);
      default:   r = 0;
    endcase
    set_element(vd, i, sew, 32'(r));
  end
  if (saturated) vxsat = 1;
endfunction

function void chv_ref_model::run_extend();
  int narrow = sew / int'(dec.extend_factor);

  for (int i = int'(vstart); i < int'(body_end(vl)); i++) begin
    bit [31:0] a;
    if (!source_active(i)) continue;
    a = source_element(vs2, i, narrow);
    set_element(vd, i, sew, 32'((dec.op == OP_SEXT) ? signed_of(a, narrow) : unsigned_of(a, narrow)));
  end
endfunction

function void chv_ref_model::run_mask_logic();
  for (int i = int'(vstart); i < int'(body_end(vl)); i++) begin
    bit a = snapshot[vs2][i];
    bit b = snapshot[vs1][i];
    bit value;
    case (dec.op)
      OP_MAND:  value = a & b;
      OP_MNAND: value = !(a & b);
      OP_MANDN: value = a & !b;
      OP_MXOR:  value = a ^ b;
      OP_MOR:   value = a | b;
      OP_MNOR:  value = !(a | b);
      OP_MORN:  value = a | !b;
      default:  value = !(a ^ b);
    endcase
    set_mask(vd, i, value);
  end
endfunction

function void chv_ref_model::run_reduce();
  bit     widening = (dec.shape == SHAPE_REDUCE_WIDE);
  int     width    = widening ? 2 * sew : sew;
  longint sum;

  if (vl == 0) return;
  sum = unsigned_of(source_element(vs1, 0, width), width);

  for (int i = 0; i < int'(vl); i++) begin
    bit [31:0] a;
    longint    ua;
    longint    sa;
    if (!source_active(i)) continue;
    a  = source_element(vs2, i, sew);
    ua = unsigned_of(a, sew);
    sa = signed_of(a, sew);

    case (dec.op)
      OP_REDSUM:   sum = sum + ua;
      OP_REDAND:   sum = sum & ua;
      OP_REDOR:    sum = sum | ua;
      OP_REDXOR:   sum = sum ^ ua;
      OP_REDMINU:  sum = (ua < sum) ? ua : sum;
      OP_REDMAXU:  sum = (ua > sum) ? ua : sum;
      OP_REDMIN:   sum = (sa < signed_of(32'(sum), sew)) ? ua : sum;
      OP_REDMAX:   sum = (sa > signed_of(32'(sum), sew)) ? ua : sum;
      OP_WREDSUMU: sum = sum + ua;
      OP_WREDSUM:  sum = sum + sa;
      default: ;
    endcase
    sum = unsigned_of(32'(sum), width);
  end
  set_element(vd, 0, width, 32'(sum));
endfunction
