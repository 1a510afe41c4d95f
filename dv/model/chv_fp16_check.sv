// =============================================================================
// chv_fp16_check.sv : binary16 model functions against SoftFloat vectors
// =============================================================================

module chv_fp16_check;
  import chv_ref_pkg::chv_ref_fp16;

  // ===========================================================================
  // Operation codes of gen_vectors.py
  // ===========================================================================

  localparam int OP_ADD   = 0;
  localparam int OP_SUB   = 1;
  localparam int OP_MUL   = 2;
  localparam int OP_FMA   = 3;
  localparam int OP_MIN   = 4;
  localparam int OP_MAX   = 5;
  localparam int OP_SGNJ  = 6;
  localparam int OP_SGNJN = 7;
  localparam int OP_SGNJX = 8;
  localparam int OP_FEQ   = 9;
  localparam int OP_FLT   = 10;
  localparam int OP_FLE   = 11;
  localparam int OP_CLASS = 12;
  localparam int OP_F2I16 = 13;
  localparam int OP_F2U16 = 14;
  localparam int OP_I162F = 15;
  localparam int OP_U162F = 16;
  localparam int OP_F2I32 = 17;
  localparam int OP_F2U32 = 18;
  localparam int OP_I82F  = 19;
  localparam int OP_U82F  = 20;
  localparam int OP_F2F32 = 21;
  localparam int OP_F322F = 22;
  localparam int OP_F2I8  = 23;
  localparam int OP_F2U8  = 24;
  localparam int OP_I322F = 25;
  localparam int OP_U322F = 26;

  function automatic bit [31:0] evaluate(int op, int rm, bit [31:0] a, bit [15:0] b, bit [15:0] c,
                                         inout bit [4:0] flags);
    case (op)
      OP_ADD:   return 32'(chv_ref_fp16::add(a[15:0], b, rm, flags));
      OP_SUB:   return 32'(chv_ref_fp16::sub(a[15:0], b, rm, flags));
      OP_MUL:   return 32'(chv_ref_fp16::mul(a[15:0], b, rm, flags));
      OP_FMA:   return 32'(chv_ref_fp16::fma(a[15:0], b, c, rm, flags));
      OP_MIN:   return 32'(chv_ref_fp16::min(a[15:0], b, flags));
      OP_MAX:   return 32'(chv_ref_fp16::max(a[15:0], b, flags));
      OP_SGNJ:  return 32'(chv_ref_fp16::sign_inject(a[15:0], b, 0));
      OP_SGNJN: return 32'(chv_ref_fp16::sign_inject(a[15:0], b, 1));
      OP_SGNJX: return 32'(chv_ref_fp16::sign_inject(a[15:0], b, 2));
      OP_FEQ:   return 32'(chv_ref_fp16::equal(a[15:0], b, flags));
      OP_FLT:   return 32'(chv_ref_fp16::less(a[15:0], b, flags));
      OP_FLE:   return 32'(chv_ref_fp16::less_equal(a[15:0], b, flags));
      OP_CLASS: return 32'(chv_ref_fp16::classify(a[15:0]));
      OP_F2I16: return chv_ref_fp16::to_integer(a[15:0], 16, 1'b1, rm, flags);
      OP_F2U16: return chv_ref_fp16::to_integer(a[15:0], 16, 1'b0, rm, flags);
      OP_F2I32: return chv_ref_fp16::to_integer(a[15:0], 32, 1'b1, rm, flags);
      OP_F2U32: return chv_ref_fp16::to_integer(a[15:0], 32, 1'b0, rm, flags);
      OP_F2I8:  return chv_ref_fp16::to_integer(a[15:0], 8, 1'b1, rm, flags);
      OP_F2U8:  return chv_ref_fp16::to_integer(a[15:0], 8, 1'b0, rm, flags);
      OP_I162F: return 32'(chv_ref_fp16::from_integer(a, 16, 1'b1, rm, flags));
      OP_U162F: return 32'(chv_ref_fp16::from_integer(a, 16, 1'b0, rm, flags));
      OP_I322F: return 32'(chv_ref_fp16::from_integer(a, 32, 1'b1, rm, flags));
      OP_U322F: return 32'(chv_ref_fp16::from_integer(a, 32, 1'b0, rm, flags));
      OP_I82F:  return 32'(chv_ref_fp16::from_integer(a, 8, 1'b1, rm, flags));
      OP_U82F:  return 32'(chv_ref_fp16::from_integer(a, 8, 1'b0, rm, flags));
      OP_F2F32: return chv_ref_fp16::to_single(a[15:0], flags);
      OP_F322F: return 32'(chv_ref_fp16::from_single(a, rm, flags));
      default:  return '0;
    endcase
  endfunction

  // ===========================================================================
  // Vector file loop
  // ===========================================================================

  initial begin
    string     path;
    int        fd;
    int        fields;
    int        op;
    int        rm;
    bit [31:0] a;
    bit [31:0] b;
    bit [31:0] c;
    bit [31:0] expected;
    bit [31:0] expected_flags;
    bit [31:0] result;
    bit [4:0]  flags;
    automatic int checked = 0;
    automatic int failed  = 0;

    if (!$value$plusargs("VECTORS=%s", path)) path = "fp16.vec";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("cannot open %s", path);
      $finish;
    end

    while (!$feof(fd)) begin
      fields = $fscanf(fd, "%h %h %h %h %h %h %h\n", op, rm, a, b, c, expected, expected_flags);
      if (fields != 7) break;
      flags  = '0;
      result = evaluate(op, rm, a, b[15:0], c[15:0], flags);
      checked++;
      if (result != expected || 32'(flags) != expected_flags) begin
        failed++;
        if (failed <= 20) begin
          $display("MISMATCH op %0d rm %0d a %h b %h c %h: got %h flags %h, expected %h flags %h",
                   op, rm, a, b, c, result, flags, expected, expected_flags);
        end
      end
    end
    $fclose(fd);

    $display("fp16 vectors: %0d checked, %0d failed", checked, failed);
    if (failed != 0 || checked == 0) $error("fp16 vector check failed");
    $finish;
  end

endmodule
