// =============================================================================
// chv_ref_fp16.svh : binary16 arithmetic, compares and conversions
// =============================================================================

class chv_ref_fp16;

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam bit [15:0] CANONICAL_NAN   = 16'h7E00;
  localparam bit [31:0] CANONICAL_NAN32 = 32'h7FC0_0000;

  localparam int RM_RNE = 0;
  localparam int RM_RTZ = 1;
  localparam int RM_RDN = 2;
  localparam int RM_RUP = 3;
  localparam int RM_RMM = 4;
  localparam int RM_ROD = 8;

  localparam bit [4:0] FLAG_NX = 5'b00001;
  localparam bit [4:0] FLAG_UF = 5'b00010;
  localparam bit [4:0] FLAG_OF = 5'b00100;
  localparam bit [4:0] FLAG_NV = 5'b10000;

  // Exact sums and products are held as integers in units of 2^-48
  localparam int FIXED_EXPONENT = -48;

  // ===========================================================================
  // Operand classes
  // ===========================================================================

  static function bit is_nan(bit [15:0] a);
    return (a[14:10] == 5'h1F) && (a[9:0] != 0);
  endfunction

  static function bit is_snan(bit [15:0] a);
    return is_nan(a) && !a[9];
  endfunction

  static function bit is_inf(bit [15:0] a);
    return (a[14:10] == 5'h1F) && (a[9:0] == 0);
  endfunction

  static function bit is_zero(bit [15:0] a);
    return a[14:0] == 0;
  endfunction

  static function bit is_nan32(bit [31:0] a);
    return (a[30:23] == 8'hFF) && (a[22:0] != 0);
  endfunction

  static function bit is_snan32(bit [31:0] a);
    return is_nan32(a) && !a[22];
  endfunction

  // Finite value as magnitude x 2^exponent
  static function void unpack(bit [15:0] a, output bit [127:0] magnitude, output int exponent);
    if (a[14:10] == 0) begin
      magnitude = 128'(a[9:0]);
      exponent  = -24;
    end else begin
      magnitude = 128'({1'b1, a[9:0]});
      exponent  = int'(a[14:10]) - 25;
    end
  endfunction

  static function bit [127:0] to_fixed(bit [15:0] a);
    bit [127:0] magnitude;
    int         exponent;
    unpack(a, magnitude, exponent);
    return magnitude << (exponent - FIXED_EXPONENT);
  endfunction

  static function int msb_index(bit [127:0] value);
    for (int b = 127; b >= 0; b--) begin
      if (value[b]) return b;
    end
    return -1;
  endfunction

  // ===========================================================================
  // Rounding
  // ===========================================================================

  // Rounds magnitude x 2^exponent to an integer multiple of 2^lsb. Callers keep lsb - exponent below 128
  // (at most 125, for a binary32 subnormal).
  static function bit [127:0] round_at(bit sign, bit [127:0] magnitude, int exponent, int lsb, int rm,
                                       output bit inexact);
    int         shift = lsb - exponent;
    bit [127:0] kept;
    bit [127:0] rest;
    bit [127:0] half;
    bit         increment;

    if (shift <= 0) begin
      inexact = 1'b0;
      return magnitude << (-shift);
    end
    kept = magnitude >> shift;
    rest = magnitude & ((128'd1 << shift) - 1);
    half = 128'd1 << (shift - 1);

    inexact = (rest != 0);
    case (rm)
      RM_RNE:  increment = (rest > half) || ((rest == half) && kept[0]);
      RM_RDN:  increment = sign && inexact;
      RM_RUP:  increment = !sign && inexact;
      RM_RMM:  increment = (rest >= half) && inexact;
      default: increment = 1'b0;
    endcase
    kept = kept + 128'(increment);
    if (rm == RM_ROD && inexact) kept[0] = 1'b1;
    return kept;
  endfunction

  static function bit [15:0] overflow_result(bit sign, int rm);
    bit to_infinity;
    case (rm)
      RM_RNE, RM_RMM: to_infinity = 1'b1;
      RM_RDN:         to_infinity = sign;
      RM_RUP:         to_infinity = !sign;
      default:        to_infinity = 1'b0;
    endcase
    return to_infinity ? {sign, 15'h7C00} : {sign, 15'h7BFF};
  endfunction

  // Nonzero magnitude x 2^exponent to binary16, tininess after rounding
  static function bit [15:0] round_pack(bit sign, bit [127:0] magnitude, int exponent, int rm,
                                        inout bit [4:0] flags);
    int         top  = msb_index(magnitude) + exponent;
    int         lsb  = ((top < -14) ? -14 : top) - 10;
    bit [127:0] unbounded;
    bit [127:0] kept;
    bit         inexact;
    bit         unbounded_inexact;
    int         unbounded_top;
    int         biased;

    unbounded     = round_at(sign, magnitude, exponent, top - 10, rm, unbounded_inexact);
    unbounded_top = (unbounded[11]) ? top + 1 : top;

    kept = round_at(sign, magnitude, exponent, lsb, rm, inexact);
    if (kept[11]) begin
      kept = kept >> 1;
      lsb  = lsb + 1;
    end

    if (kept[10]) biased = lsb + 25;
    else biased = 0;

    if (biased >= 31) begin
      flags = flags | FLAG_OF | FLAG_NX;
      return overflow_result(sign, rm);
    end
    if (inexact) begin
      flags = flags | FLAG_NX;
      if (unbounded_top < -14) flags = flags | FLAG_UF;
    end
    return {sign, 5'(biased), kept[9:0]};
  endfunction

  // Exact sum of two signed fixed-point terms
  static function bit [15:0] sum_terms(bit sign_x, bit [127:0] fixed_x, bit sign_y, bit [127:0] fixed_y,
                                       int rm, inout bit [4:0] flags);
    bit         sign;
    bit [127:0] magnitude;

    if (sign_x == sign_y) begin
      sign      = sign_x;
      magnitude = fixed_x + fixed_y;
    end else if (fixed_x >= fixed_y) begin
      sign      = sign_x;
      magnitude = fixed_x - fixed_y;
    end else begin
      sign      = sign_y;
      magnitude = fixed_y - fixed_x;
    end

    if (magnitude == 0) begin
      sign = (sign_x == sign_y) ? sign_x : (rm == RM_RDN);
      return {sign, 15'h0};
    end
    return round_pack(sign, magnitude, FIXED_EXPONENT, rm, flags);
  endfunction

  // ===========================================================================
  // Arithmetic
  // ===========================================================================

  static function bit [15:0] add(bit [15:0] a, bit [15:0] b, int rm, inout bit [4:0] flags);
    if (is_nan(a) || is_nan(b)) begin
      if (is_snan(a) || is_snan(b)) flags = flags | FLAG_NV;
      return CANONICAL_NAN;
    end
    if (is_inf(a) && is_inf(b) && (a[15] != b[15])) begin
      flags = flags | FLAG_NV;
      return CANONICAL_NAN;
    end
    if (is_inf(a)) return a;
    if (is_inf(b)) return b;
    return sum_terms(a[15], to_fixed(a), b[15], to_fixed(b), rm, flags);
  endfunction

  static function bit [15:0] sub(bit [15:0] a, bit [15:0] b, int rm, inout bit [4:0] flags);
    return add(a, {~b[15], b[14:0]}, rm, flags);
  endfunction

  static function bit [15:0] mul(bit [15:0] a, bit [15:0] b, int rm, inout bit [4:0] flags);
    bit         sign = a[15] ^ b[15];
    bit [127:0] magnitude_a;
    bit [127:0] magnitude_b;
    int         exponent_a;
    int         exponent_b;

    if (is_nan(a) || is_nan(b)) begin
      if (is_snan(a) || is_snan(b)) flags = flags | FLAG_NV;
      return CANONICAL_NAN;
    end
    if ((is_inf(a) && is_zero(b)) || (is_zero(a) && is_inf(b))) begin
      flags = flags | FLAG_NV;
      return CANONICAL_NAN;
    end
    if (is_inf(a) || is_inf(b)) return {sign, 15'h7C00};
    if (is_zero(a) || is_zero(b)) return {sign, 15'h0};

    unpack(a, magnitude_a, exponent_a);
    unpack(b, magnitude_b, exponent_b);
    return round_pack(sign, magnitude_a * magnitude_b, exponent_a + exponent_b, rm, flags);
  endfunction

  // a x b + c with one rounding; 0 x inf raises NV even with a quiet NaN addend
  static function bit [15:0] fma(bit [15:0] a, bit [15:0] b, bit [15:0] c, int rm, inout bit [4:0] flags);
    bit         sign = a[15] ^ b[15];
    bit [127:0] magnitude_a;
    bit [127:0] magnitude_b;
    int         exponent_a;
    int         exponent_b;
    bit [127:0] product;

    if (is_nan(a) || is_nan(b)) begin
      if (is_snan(a) || is_snan(b) || is_snan(c)) flags = flags | FLAG_NV;
      return CANONICAL_NAN;
    end
    if ((is_inf(a) && is_zero(b)) || (is_zero(a) && is_inf(b))) begin
      flags = flags | FLAG_NV;
      return CANONICAL_NAN;
    end
    if (is_nan(c)) begin
      if (is_snan(c)) flags = flags | FLAG_NV;
      return CANONICAL_NAN;
    end
    if (is_inf(a) || is_inf(b)) begin
      if (is_inf(c) && (c[15] != sign)) begin
        flags = flags | FLAG_NV;
        return CANONICAL_NAN;
      end
      return {sign, 15'h7C00};
    end
    if (is_inf(c)) return c;

    unpack(a, magnitude_a, exponent_a);
    unpack(b, magnitude_b, exponent_b);
    product = (magnitude_a * magnitude_b) << (exponent_a + exponent_b - FIXED_EXPONENT);
    return sum_terms(sign, product, c[15], to_fixed(c), rm, flags);
  endfunction

  // ===========================================================================
  // Ordering, minimum and maximum
  // ===========================================================================

  // Total order key for non-NaN values, -0 below +0
  static function int order_key(bit [15:0] a);
    return a[15] ? -int'(a[14:0]) - 1 : int'(a[14:0]);
  endfunction

  static function int value_key(bit [15:0] a);
    return a[15] ? -int'(a[14:0]) : int'(a[14:0]);
  endfunction

  static function bit [15:0] min(bit [15:0] a, bit [15:0] b, inout bit [4:0] flags);
    if (is_snan(a) || is_snan(b)) flags = flags | FLAG_NV;
    if (is_nan(a) && is_nan(b)) return CANONICAL_NAN;
    if (is_nan(a)) return b;
    if (is_nan(b)) return a;
    return (order_key(a) <= order_key(b)) ? a : b;
  endfunction

  static function bit [15:0] max(bit [15:0] a, bit [15:0] b, inout bit [4:0] flags);
    if (is_snan(a) || is_snan(b)) flags = flags | FLAG_NV;
    if (is_nan(a) && is_nan(b)) return CANONICAL_NAN;
    if (is_nan(a)) return b;
    if (is_nan(b)) return a;
    return (order_key(a) >= order_key(b)) ? a : b;
  endfunction

  // ===========================================================================
  // Compares
  // ===========================================================================

  static function bit equal(bit [15:0] a, bit [15:0] b, inout bit [4:0] flags);
    if (is_nan(a) || is_nan(b)) begin
      if (is_snan(a) || is_snan(b)) flags = flags | FLAG_NV;
      return 1'b0;
    end
    return value_key(a) == value_key(b);
  endfunction

  static function bit less(bit [15:0] a, bit [15:0] b, inout bit [4:0] flags);
    if (is_nan(a) || is_nan(b)) begin
      flags = flags | FLAG_NV;
      return 1'b0;
    end
    return value_key(a) < value_key(b);
  endfunction

  static function bit less_equal(bit [15:0] a, bit [15:0] b, inout bit [4:0] flags);
    if (is_nan(a) || is_nan(b)) begin
      flags = flags | FLAG_NV;
      return 1'b0;
    end
    return value_key(a) <= value_key(b);
  endfunction

  // ===========================================================================
  // Sign injection and classify
  // ===========================================================================

  static function bit [15:0] sign_inject(bit [15:0] a, bit [15:0] b, int kind);
    case (kind)
      0:       return {b[15], a[14:0]};
      1:       return {~b[15], a[14:0]};
      default: return {a[15] ^ b[15], a[14:0]};
    endcase
  endfunction

  static function bit [9:0] classify(bit [15:0] a);
    bit [9:0] result = '0;
    bit       subnormal = (a[14:10] == 0) && (a[9:0] != 0);
    if (is_nan(a)) result[is_snan(a) ? 8 : 9] = 1'b1;
    else if (is_inf(a)) result[a[15] ? 0 : 7] = 1'b1;
    else if (is_zero(a)) result[a[15] ? 3 : 4] = 1'b1;
    else if (subnormal) result[a[15] ? 2 : 5] = 1'b1;
    else result[a[15] ? 1 : 6] = 1'b1;
    return result;
  endfunction

  // ===========================================================================
  // Conversions
  // ===========================================================================

  // binary16 to a width-bit integer, saturating with NV and no NX when out of range
  static function bit [31:0] to_integer(bit [15:0] a, int width, bit is_signed, int rm,
                                        inout bit [4:0] flags);
    longint     max_value = is_signed ? (64'sd1 <<< (width - 1)) - 1 : (64'sd1 <<< width) - 1;
    longint     min_value = is_signed ? -(64'sd1 <<< (width - 1)) : 0;
    bit [127:0] magnitude;
    int         exponent;
    bit         inexact;
    longint     value;

    if (is_nan(a)) begin
      flags = flags | FLAG_NV;
      return 32'(max_value);
    end
    if (is_inf(a)) begin
      flags = flags | FLAG_NV;
      return a[15] ? 32'(min_value) : 32'(max_value);
    end

    unpack(a, magnitude, exponent);
    value = longint'(round_at(a[15], magnitude, exponent, 0, rm, inexact));
    if (a[15]) value = -value;
    if (value > max_value) begin
      flags = flags | FLAG_NV;
      return 32'(max_value);
    end
    if (value < min_value) begin
      flags = flags | FLAG_NV;
      return 32'(min_value);
    end
    if (inexact) flags = flags | FLAG_NX;
    return 32'(value);
  endfunction

  // width-bit integer to binary16
  static function bit [15:0] from_integer(bit [31:0] value, int width, bit is_signed, int rm,
                                          inout bit [4:0] flags);
    bit [31:0]  field = (width >= 32) ? value : (value & ((32'd1 << width) - 1));
    bit         sign  = is_signed && field[width-1];
    bit [32:0]  modulus = 33'(1) << width;
    bit [127:0] magnitude;

    if (sign) magnitude = 128'(modulus - 33'(field));
    else magnitude = 128'(field);
    if (magnitude == 0) return 16'h0000;
    return round_pack(sign, magnitude, 0, rm, flags);
  endfunction

  static function bit [31:0] to_single(bit [15:0] a, inout bit [4:0] flags);
    bit [127:0] magnitude;
    int         exponent;
    int         top;
    bit [127:0] aligned;

    if (is_nan(a)) begin
      if (is_snan(a)) flags = flags | FLAG_NV;
      return CANONICAL_NAN32;
    end
    if (is_inf(a)) return {a[15], 8'hFF, 23'h0};
    if (is_zero(a)) return {a[15], 31'h0};

    unpack(a, magnitude, exponent);
    top     = msb_index(magnitude);
    aligned = magnitude << (23 - top);
    return {a[15], 8'(top + exponent + 127), aligned[22:0]};
  endfunction

  static function bit [15:0] from_single(bit [31:0] a, int rm, inout bit [4:0] flags);
    bit [127:0] magnitude;
    int         exponent;

    if (is_nan32(a)) begin
      if (is_snan32(a)) flags = flags | FLAG_NV;
      return CANONICAL_NAN;
    end
    if (a[30:23] == 8'hFF) return {a[31], 15'h7C00};
    if (a[30:0] == 0) return {a[31], 15'h0};

    if (a[30:23] == 0) begin
      magnitude = 128'(a[22:0]);
      exponent  = -149;
    end else begin
      magnitude = 128'({1'b1, a[22:0]});
      exponent  = int'(a[30:23]) - 150;
    end
    return round_pack(a[31], magnitude, exponent, rm, flags);
  endfunction

endclass
