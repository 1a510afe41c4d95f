// =============================================================================
// chv_ref_fpu.svh : binary16 vector instructions and reductions
// =============================================================================

// ===========================================================================
// Legality and rounding
// ===========================================================================

function bit chv_ref_model::legal_float();
  if (sew != dec.float_sew) return 1'b0;
  if (!dec.frm_free && frm[2:0] > 3'd4) return 1'b0;
  return 1'b1;
endfunction

function int chv_ref_model::float_rounding();
  case (dec.op)
    OP_FCVT_RTZ_XU_F, OP_FCVT_RTZ_X_F, OP_FWCVT_RTZ_XU_F, OP_FWCVT_RTZ_X_F,
    OP_FNCVT_RTZ_XU_F, OP_FNCVT_RTZ_X_F:
      return chv_ref_fp16::RM_RTZ;
    OP_FNCVT_ROD_F_F:
      return chv_ref_fp16::RM_ROD;
    default:
      return int'(frm[2:0]);
  endcase
endfunction

// ===========================================================================
// Element operations
// ===========================================================================

// a is vs2, b is vs1 or the scalar, d is the old destination
function bit [31:0] chv_ref_model::float_single(bit [31:0] a, bit [31:0] b, bit [31:0] d,
                                                inout bit [4:0] flags);
  int        rm       = float_rounding();
  bit [15:0] x        = a[15:0];
  bit [15:0] y        = b[15:0];
  bit [15:0] z        = d[15:0];
  bit [15:0] y_negated = {~y[15], y[14:0]};

  case (dec.op)
    OP_FADD:          return 32'(chv_ref_fp16::add(x, y, rm, flags));
    OP_FSUB:          return 32'(chv_ref_fp16::sub(x, y, rm, flags));
    OP_FRSUB:         return 32'(chv_ref_fp16::sub(y, x, rm, flags));
    OP_FMUL:          return 32'(chv_ref_fp16::mul(x, y, rm, flags));
    OP_FMACC:         return 32'(chv_ref_fp16::fma(y, x, z, rm, flags));
    OP_FNMACC:        return 32'(chv_ref_fp16::fma(y_negated, x, {~z[15], z[14:0]}, rm, flags));
    OP_FMSAC:         return 32'(chv_ref_fp16::fma(y, x, {~z[15], z[14:0]}, rm, flags));
    OP_FNMSAC:        return 32'(chv_ref_fp16::fma(y_negated, x, z, rm, flags));
    OP_FMADD:         return 32'(chv_ref_fp16::fma(y, z, x, rm, flags));
    OP_FNMADD:        return 32'(chv_ref_fp16::fma(y_negated, z, {~x[15], x[14:0]}, rm, flags));
    OP_FMSUB:         return 32'(chv_ref_fp16::fma(y, z, {~x[15], x[14:0]}, rm, flags));
    OP_FNMSUB:        return 32'(chv_ref_fp16::fma(y_negated, z, x, rm, flags));
    OP_FMIN:          return 32'(chv_ref_fp16::min(x, y, flags));
    OP_FMAX:          return 32'(chv_ref_fp16::max(x, y, flags));
    OP_FSGNJ:         return 32'(chv_ref_fp16::sign_inject(x, y, 0));
    OP_FSGNJN:        return 32'(chv_ref_fp16::sign_inject(x, y, 1));
    OP_FSGNJX:        return 32'(chv_ref_fp16::sign_inject(x, y, 2));
    OP_FCLASS:        return 32'(chv_ref_fp16::classify(x));
    OP_FCVT_XU_F,
    OP_FCVT_RTZ_XU_F: return chv_ref_fp16::to_integer(x, 16, 1'b0, rm, flags);
    OP_FCVT_X_F,
    OP_FCVT_RTZ_X_F:  return chv_ref_fp16::to_integer(x, 16, 1'b1, rm, flags);
    OP_FCVT_F_XU:     return 32'(chv_ref_fp16::from_integer(a, 16, 1'b0, rm, flags));
    OP_FCVT_F_X:      return 32'(chv_ref_fp16::from_integer(a, 16, 1'b1, rm, flags));

    // Widening, a has SEW bits
    OP_FWCVT_F_F:     return chv_ref_fp16::to_single(x, flags);
    OP_FWCVT_XU_F,
    OP_FWCVT_RTZ_XU_F: return chv_ref_fp16::to_integer(x, 32, 1'b0, rm, flags);
    OP_FWCVT_X_F,
    OP_FWCVT_RTZ_X_F: return chv_ref_fp16::to_integer(x, 32, 1'b1, rm, flags);
    OP_FWCVT_F_XU:    return 32'(chv_ref_fp16::from_integer(a, 8, 1'b0, rm, flags));
    OP_FWCVT_F_X:     return 32'(chv_ref_fp16::from_integer(a, 8, 1'b1, rm, flags));

    // Narrowing, a has 2 x SEW bits
    OP_FNCVT_F_F,
    OP_FNCVT_ROD_F_F: return 32'(chv_ref_fp16::from_single(a, rm, flags));
    OP_FNCVT_XU_F,
    OP_FNCVT_RTZ_XU_F: return chv_ref_fp16::to_integer(x, 8, 1'b0, rm, flags);
    OP_FNCVT_X_F,
    OP_FNCVT_RTZ_X_F: return chv_ref_fp16::to_integer(x, 8, 1'b1, rm, flags);
    OP_FNCVT_F_XU:    return 32'(chv_ref_fp16::from_integer(a, 32, 1'b0, rm, flags));
    OP_FNCVT_F_X:     return 32'(chv_ref_fp16::from_integer(a, 32, 1'b1, rm, flags));
    default:          return '0;
  endcase
endfunction

function bit chv_ref_model::float_compare(bit [15:0] a, bit [15:0] b, inout bit [4:0] flags);
  case (dec.op)
    OP_MFEQ: return chv_ref_fp16::equal(a, b, flags);
    OP_MFNE: return !chv_ref_fp16::equal(a, b, flags);
    OP_MFLT: return chv_ref_fp16::less(a, b, flags);
    OP_MFLE: return chv_ref_fp16::less_equal(a, b, flags);
    OP_MFGT: return chv_ref_fp16::less(b, a, flags);
    OP_MFGE: return chv_ref_fp16::less_equal(b, a, flags);
    default: return 1'b0;
  endcase
endfunction

// ===========================================================================
// Element loop
// ===========================================================================

function void chv_ref_model::run_float();
  bit [4:0] flags  = '0;
  int       source = (dec.shape == SHAPE_NARROW) ? 2 * sew : sew;
  int       result = (dec.shape == SHAPE_WIDE) ? 2 * sew : sew;

  if (dec.shape == SHAPE_REDUCE) begin
    run_float_reduce(flags);
    fflags = fflags | 32'(flags);
    return;
  end

  for (int i = int'(vstart); i < int'(body_end(vl)); i++) begin
    bit [31:0] a;
    bit [31:0] b;
    if (!source_active(i)) continue;
    a = source_element(vs2, i, source);
    b = operand_one(i, sew);
    if (dec.shape == SHAPE_MASK_OUT) begin
      set_mask(vd, i, float_compare(a[15:0], b[15:0], flags));
    end else begin
      set_element(vd, i, result, float_single(a, b, source_element(vd, i, result), flags));
    end
  end
  fflags = fflags | 32'(flags);
endfunction

// ===========================================================================
// Reductions
// ===========================================================================

// The unordered sum uses eight interleaved partial sums and a fixed tree, and an
// empty partial sum passes its partner through without an addition.
function void chv_ref_model::run_float_reduce(inout bit [4:0] flags);
  int        rm = int'(frm[2:0]);
  bit [15:0] accumulator;
  bit [15:0] partial[8];
  bit        filled[8];
  int        width;

  if (vl == 0) return;
  accumulator = 16'(source_element(vs1, 0, 16));
  foreach (filled[k]) begin
    filled[k]  = 1'b0;
    partial[k] = '0;
  end

  for (int i = 0; i < int'(vl); i++) begin
    bit [15:0] element;
    if (!source_active(i)) continue;
    element = 16'(source_element(vs2, i, 16));
    case (dec.op)
      OP_FREDOSUM: accumulator = chv_ref_fp16::add(accumulator, element, rm, flags);
      OP_FREDMIN:  accumulator = chv_ref_fp16::min(accumulator, element, flags);
      OP_FREDMAX:  accumulator = chv_ref_fp16::max(accumulator, element, flags);
      default: begin
        if (filled[i % 8]) partial[i % 8] = chv_ref_fp16::add(partial[i % 8], element, rm, flags);
        else partial[i % 8] = element;
        filled[i % 8] = 1'b1;
      end
    endcase
  end

  if (dec.op == OP_FREDUSUM) begin
    for (width = 1; width < 8; width = width * 2) begin
      for (int k = 0; k < 8; k += 2 * width) begin
        if (filled[k] && filled[k+width]) partial[k] = chv_ref_fp16::add(partial[k], partial[k+width], rm, flags);
        else if (filled[k+width]) partial[k] = partial[k+width];
        filled[k] = filled[k] || filled[k+width];
      end
    end
    if (filled[0]) accumulator = chv_ref_fp16::add(accumulator, partial[0], rm, flags);
  end

  // Without an active element every reduction copies vs1[0] as it is, a NaN
  // included, and raises no flag (RVV 1.0, the floating-point reductions)
  set_element(vd, 0, 16, 32'(accumulator));
endfunction
