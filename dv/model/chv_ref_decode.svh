// =============================================================================
// chv_ref_decode.svh : instruction decode to operation and shape
// =============================================================================

function ref_decoded_t chv_ref_model::decode(bit [31:0] word);
  ref_decoded_t d;
  bit [6:0]     opcode = word[6:0];
  bit [2:0]     funct3 = word[14:12];
  bit [5:0]     funct6 = word[31:26];
  bit [4:0]     field1 = word[19:15];
  bit           masked = !word[25];
  bit           is_vv  = (funct3 == 3'b000);
  bit           is_vx  = (funct3 == 3'b100);
  bit           is_vi  = (funct3 == 3'b011);
  bit           is_mvv = (funct3 == 3'b010);
  bit           is_mvx = (funct3 == 3'b110);

  d.known         = 1'b0;
  d.group         = GROUP_NONE;
  d.op            = OP_NONE;
  d.shape         = SHAPE_NONE;
  d.src           = SRC_VECTOR;
  d.extend_factor = 1;
  d.mode          = MODE_UNIT;
  d.eew           = 8;
  d.fields        = 1;
  d.unary         = 1'b0;
  d.floating      = 1'b0;
  d.frm_free      = 1'b0;
  d.float_sew     = 16;

  // ---------------------------------------------------------------------------
  // CSR instructions
  // ---------------------------------------------------------------------------
  if (opcode == OPCODE_SYSTEM) begin
    if (funct3[1:0] != 2'b00) begin
      d.known = 1'b1;
      d.group = GROUP_CSR;
      d.op    = OP_CSR;
    end
    return d;
  end

  // ---------------------------------------------------------------------------
  // Loads and stores
  // ---------------------------------------------------------------------------
  if (opcode == OPCODE_LOAD_FP || opcode == OPCODE_STORE_FP) begin
    bit        is_load = (opcode == OPCODE_LOAD_FP);
    bit [4:0]  umop    = word[24:20];
    bit [2:0]  nf      = word[31:29];

    case (funct3)
      3'b000:  d.eew = 8;
      3'b101:  d.eew = 16;
      3'b110:  d.eew = 32;
      default: return d;
    endcase
    if (word[28]) return d;

    d.group  = GROUP_LSU;
    d.op     = is_load ? OP_LOAD : OP_STORE;
    d.fields = int'(nf) + 1;
    case (word[27:26])
      2'b00: begin
        case (umop)
          5'b00000: begin
            d.mode  = MODE_UNIT;
            d.known = (nf == 0);
          end
          5'b10000: begin
            d.mode  = MODE_UNIT_FF;
            d.known = is_load && (nf == 0);
          end
          5'b01000: begin
            d.mode  = MODE_WHOLE;
            d.known = !masked && (nf inside {3'd0, 3'd1, 3'd3, 3'd7}) && (is_load || funct3 == 3'b000);
          end
          5'b01011: begin
            d.mode  = MODE_MASK;
            d.known = !masked && (nf == 0) && (funct3 == 3'b000);
          end
          default: ;
        endcase
      end
      2'b10: begin
        d.mode  = MODE_STRIDED;
        d.known = (nf == 0);
      end
      default: begin
        d.mode  = MODE_INDEXED;
        d.known = (nf == 0);
      end
    endcase
    return d;
  end

  if (opcode != OPCODE_OP_V) return d;

  // ---------------------------------------------------------------------------
  // vsetvl family
  // ---------------------------------------------------------------------------
  if (funct3 == 3'b111) begin
    d.known = !word[31] || word[30] || (word[29:25] == 5'b0);
    d.group = GROUP_CONFIG;
    d.op    = OP_SETVL;
    return d;
  end

  // ---------------------------------------------------------------------------
  // OPFVV, OPFVF
  // ---------------------------------------------------------------------------
  if (funct3 == 3'b001 || funct3 == 3'b101) begin
    bit is_fvv = (funct3 == 3'b001);

    d.floating = 1'b1;
    d.group    = GROUP_FPU;
    d.shape    = SHAPE_SINGLE;
    d.src      = is_fvv ? SRC_VECTOR : SRC_FLOAT;

    case (funct6)
      6'b000000: begin d.op = OP_FADD;     d.known = 1'b1; end
      6'b000001: begin d.op = OP_FREDUSUM; d.known = is_fvv; d.shape = SHAPE_REDUCE; end
      6'b000010: begin d.op = OP_FSUB;     d.known = 1'b1; end
      6'b000011: begin d.op = OP_FREDOSUM; d.known = is_fvv; d.shape = SHAPE_REDUCE; end
      6'b000100: begin d.op = OP_FMIN;     d.known = 1'b1; end
      6'b000101: begin d.op = OP_FREDMIN;  d.known = is_fvv; d.shape = SHAPE_REDUCE; end
      6'b000110: begin d.op = OP_FMAX;     d.known = 1'b1; end
      6'b000111: begin d.op = OP_FREDMAX;  d.known = is_fvv; d.shape = SHAPE_REDUCE; end
      6'b001000: begin d.op = OP_FSGNJ;    d.known = 1'b1; end
      6'b001001: begin d.op = OP_FSGNJN;   d.known = 1'b1; end
      6'b001010: begin d.op = OP_FSGNJX;   d.known = 1'b1; end
      6'b001110: begin
        d.op    = OP_SLIDE1UP;
        d.group = GROUP_PERM;
        d.shape = SHAPE_PERM;
        d.known = !is_fvv;
      end
      6'b001111: begin
        d.op    = OP_SLIDE1DOWN;
        d.group = GROUP_PERM;
        d.shape = SHAPE_PERM;
        d.known = !is_fvv;
      end
      6'b010000: begin
        d.group    = GROUP_PERM;
        d.shape    = SHAPE_PERM;
        d.frm_free = 1'b1;
        if (is_fvv) begin
          d.op    = OP_MV_X_S;
          d.known = !masked && (field1 == 5'b0);
        end else begin
          d.op    = OP_MV_S_X;
          d.known = !masked && (word[24:20] == 5'b0);
        end
      end
      6'b010010: begin
        d.unary = 1'b1;
        d.known = is_fvv;
        case (field1)
          5'b00000: d.op = OP_FCVT_XU_F;
          5'b00001: d.op = OP_FCVT_X_F;
          5'b00010: d.op = OP_FCVT_F_XU;
          5'b00011: d.op = OP_FCVT_F_X;
          5'b00110: d.op = OP_FCVT_RTZ_XU_F;
          5'b00111: d.op = OP_FCVT_RTZ_X_F;
          5'b01000: begin d.op = OP_FWCVT_XU_F;     d.shape = SHAPE_WIDE; end
          5'b01001: begin d.op = OP_FWCVT_X_F;      d.shape = SHAPE_WIDE; end
          5'b01010: begin d.op = OP_FWCVT_F_XU;     d.shape = SHAPE_WIDE; d.float_sew = 8; end
          5'b01011: begin d.op = OP_FWCVT_F_X;      d.shape = SHAPE_WIDE; d.float_sew = 8; end
          5'b01100: begin d.op = OP_FWCVT_F_F;      d.shape = SHAPE_WIDE; end
          5'b01110: begin d.op = OP_FWCVT_RTZ_XU_F; d.shape = SHAPE_WIDE; end
          5'b01111: begin d.op = OP_FWCVT_RTZ_X_F;  d.shape = SHAPE_WIDE; end
          5'b10000: begin d.op = OP_FNCVT_XU_F;     d.shape = SHAPE_NARROW; d.float_sew = 8; end
          5'b10001: begin d.op = OP_FNCVT_X_F;      d.shape = SHAPE_NARROW; d.float_sew = 8; end
          5'b10010: begin d.op = OP_FNCVT_F_XU;     d.shape = SHAPE_NARROW; end
          5'b10011: begin d.op = OP_FNCVT_F_X;      d.shape = SHAPE_NARROW; end
          5'b10100: begin d.op = OP_FNCVT_F_F;      d.shape = SHAPE_NARROW; end
          5'b10101: begin d.op = OP_FNCVT_ROD_F_F;  d.shape = SHAPE_NARROW; end
          5'b10110: begin d.op = OP_FNCVT_RTZ_XU_F; d.shape = SHAPE_NARROW; d.float_sew = 8; end
          5'b10111: begin d.op = OP_FNCVT_RTZ_X_F;  d.shape = SHAPE_NARROW; d.float_sew = 8; end
          default:  d.known = 1'b0;
        endcase
      end
      6'b010011: begin
        d.op    = OP_FCLASS;
        d.unary = 1'b1;
        d.known = is_fvv && (field1 == 5'b10000);
      end
      6'b010111: begin
        d.op    = masked ? OP_MERGE : OP_MV;
        d.group = GROUP_PERM;
        d.shape = masked ? SHAPE_CARRY : SHAPE_SINGLE;
        d.known = !is_fvv && (masked || (word[24:20] == 5'b0));
      end
      6'b011000: begin d.op = OP_MFEQ; d.known = 1'b1;    d.shape = SHAPE_MASK_OUT; end
      6'b011001: begin d.op = OP_MFLE; d.known = 1'b1;    d.shape = SHAPE_MASK_OUT; end
      6'b011011: begin d.op = OP_MFLT; d.known = 1'b1;    d.shape = SHAPE_MASK_OUT; end
      6'b011100: begin d.op = OP_MFNE; d.known = 1'b1;    d.shape = SHAPE_MASK_OUT; end
      6'b011101: begin d.op = OP_MFGT; d.known = !is_fvv; d.shape = SHAPE_MASK_OUT; end
      6'b011111: begin d.op = OP_MFGE; d.known = !is_fvv; d.shape = SHAPE_MASK_OUT; end
      6'b100100: begin d.op = OP_FMUL;   d.known = 1'b1;    end
      6'b100111: begin d.op = OP_FRSUB;  d.known = !is_fvv; end
      6'b101000: begin d.op = OP_FMADD;  d.known = 1'b1;    end
      6'b101001: begin d.op = OP_FNMADD; d.known = 1'b1;    end
      6'b101010: begin d.op = OP_FMSUB;  d.known = 1'b1;    end
      6'b101011: begin d.op = OP_FNMSUB; d.known = 1'b1;    end
      6'b101100: begin d.op = OP_FMACC;  d.known = 1'b1;    end
      6'b101101: begin d.op = OP_FNMACC; d.known = 1'b1;    end
      6'b101110: begin d.op = OP_FMSAC;  d.known = 1'b1;    end
      6'b101111: begin d.op = OP_FNMSAC; d.known = 1'b1;    end
      default: ;
    endcase
    return d;
  end

  d.src   = is_vi ? SRC_SIMM : ((is_vx || is_mvx) ? SRC_SCALAR : SRC_VECTOR);
  d.group = GROUP_ALU;
  d.shape = SHAPE_SINGLE;

  // ---------------------------------------------------------------------------
  // OPIVV, OPIVX, OPIVI
  // ---------------------------------------------------------------------------
  if (is_vv || is_vx || is_vi) begin
    case (funct6)
      6'b000000: begin d.op = OP_ADD;  d.known = 1'b1;           end
      6'b000010: begin d.op = OP_SUB;  d.known = !is_vi;         end
      6'b000011: begin d.op = OP_RSUB; d.known = !is_vv;         end
      6'b000100: begin d.op = OP_MINU; d.known = !is_vi;         end
      6'b000101: begin d.op = OP_MIN;  d.known = !is_vi;         end
      6'b000110: begin d.op = OP_MAXU; d.known = !is_vi;         end
      6'b000111: begin d.op = OP_MAX;  d.known = !is_vi;         end
      6'b001001: begin d.op = OP_AND;  d.known = 1'b1;           end
      6'b001010: begin d.op = OP_OR;   d.known = 1'b1;           end
      6'b001011: begin d.op = OP_XOR;  d.known = 1'b1;           end
      6'b001100: begin
        d.op    = OP_RGATHER;
        d.group = GROUP_PERM;
        d.shape = SHAPE_PERM;
        d.known = 1'b1;
        if (is_vi) d.src = SRC_UIMM;
      end
      6'b001110: begin
        d.op    = is_vv ? OP_RGATHEREI16 : OP_SLIDEUP;
        d.group = GROUP_PERM;
        d.shape = SHAPE_PERM;
        d.known = 1'b1;
        if (is_vi) d.src = SRC_UIMM;
      end
      6'b001111: begin
        d.op    = OP_SLIDEDOWN;
        d.group = GROUP_PERM;
        d.shape = SHAPE_PERM;
        d.known = !is_vv;
        if (is_vi) d.src = SRC_UIMM;
      end
      6'b010000: begin d.op = OP_ADC;  d.shape = SHAPE_CARRY;    d.known = masked;          end
      6'b010001: begin d.op = OP_MADC; d.shape = SHAPE_MASK_OUT; d.known = 1'b1;            end
      6'b010010: begin d.op = OP_SBC;  d.shape = SHAPE_CARRY;    d.known = masked && !is_vi; end
      6'b010011: begin d.op = OP_MSBC; d.shape = SHAPE_MASK_OUT; d.known = !is_vi;          end
      6'b010111: begin
        d.op    = masked ? OP_MERGE : OP_MV;
        d.group = GROUP_PERM;
        d.shape = masked ? SHAPE_CARRY : SHAPE_SINGLE;
        d.known = masked || (word[24:20] == 5'b0);
      end
      6'b011000: begin d.op = OP_MSEQ;  d.shape = SHAPE_MASK_OUT; d.known = 1'b1;   end
      6'b011001: begin d.op = OP_MSNE;  d.shape = SHAPE_MASK_OUT; d.known = 1'b1;   end
      6'b011010: begin d.op = OP_MSLTU; d.shape = SHAPE_MASK_OUT; d.known = !is_vi; end
      6'b011011: begin d.op = OP_MSLT;  d.shape = SHAPE_MASK_OUT; d.known = !is_vi; end
      6'b011100: begin d.op = OP_MSLEU; d.shape = SHAPE_MASK_OUT; d.known = 1'b1;   end
      6'b011101: begin d.op = OP_MSLE;  d.shape = SHAPE_MASK_OUT; d.known = 1'b1;   end
      6'b011110: begin d.op = OP_MSGTU; d.shape = SHAPE_MASK_OUT; d.known = !is_vv; end
      6'b011111: begin d.op = OP_MSGT;  d.shape = SHAPE_MASK_OUT; d.known = !is_vv; end
      6'b100000: begin d.op = OP_SADDU; d.known = 1'b1;   end
      6'b100001: begin d.op = OP_SADD;  d.known = 1'b1;   end
      6'b100010: begin d.op = OP_SSUBU; d.known = !is_vi; end
      6'b100011: begin d.op = OP_SSUB;  d.known = !is_vi; end
      6'b100101: begin d.op = OP_SLL;   d.known = 1'b1;   d.src = is_vi ? SRC_UIMM : d.src; end
      6'b100111: begin
        if (is_vi) begin
          d.op    = OP_MVNR;
          d.group = GROUP_PERM;
          d.shape = SHAPE_PERM;
          d.known = !masked && (field1 inside {5'd0, 5'd1, 5'd3, 5'd7});
        end else begin
          d.op    = OP_SMUL;
          d.group = GROUP_MUL;
          d.known = 1'b1;
        end
      end
      6'b101000: begin d.op = OP_SRL;    d.known = 1'b1; d.src = is_vi ? SRC_UIMM : d.src; end
      6'b101001: begin d.op = OP_SRA;    d.known = 1'b1; d.src = is_vi ? SRC_UIMM : d.src; end
      6'b101010: begin d.op = OP_SSRL;   d.known = 1'b1; d.src = is_vi ? SRC_UIMM : d.src; end
      6'b101011: begin d.op = OP_SSRA;   d.known = 1'b1; d.src = is_vi ? SRC_UIMM : d.src; end
      6'b101100: begin d.op = OP_NSRL;   d.known = 1'b1; d.shape = SHAPE_NARROW; d.src = is_vi ? SRC_UIMM : d.src; end
      6'b101101: begin d.op = OP_NSRA;   d.known = 1'b1; d.shape = SHAPE_NARROW; d.src = is_vi ? SRC_UIMM : d.src; end
      6'b101110: begin d.op = OP_NCLIPU; d.known = 1'b1; d.shape = SHAPE_NARROW; d.src = is_vi ? SRC_UIMM : d.src; end
      6'b101111: begin d.op = OP_NCLIP;  d.known = 1'b1; d.shape = SHAPE_NARROW; d.src = is_vi ? SRC_UIMM : d.src; end
      6'b110000: begin d.op = OP_WREDSUMU; d.known = is_vv; d.shape = SHAPE_REDUCE_WIDE; end
      6'b110001: begin d.op = OP_WREDSUM;  d.known = is_vv; d.shape = SHAPE_REDUCE_WIDE; end
      default: ;
    endcase
    return d;
  end

  // ---------------------------------------------------------------------------
  // OPMVV, OPMVX
  // ---------------------------------------------------------------------------
  case (funct6)
    6'b000000: begin d.op = OP_REDSUM;  d.known = is_mvv; d.shape = SHAPE_REDUCE; end
    6'b000001: begin d.op = OP_REDAND;  d.known = is_mvv; d.shape = SHAPE_REDUCE; end
    6'b000010: begin d.op = OP_REDOR;   d.known = is_mvv; d.shape = SHAPE_REDUCE; end
    6'b000011: begin d.op = OP_REDXOR;  d.known = is_mvv; d.shape = SHAPE_REDUCE; end
    6'b000100: begin d.op = OP_REDMINU; d.known = is_mvv; d.shape = SHAPE_REDUCE; end
    6'b000101: begin d.op = OP_REDMIN;  d.known = is_mvv; d.shape = SHAPE_REDUCE; end
    6'b000110: begin d.op = OP_REDMAXU; d.known = is_mvv; d.shape = SHAPE_REDUCE; end
    6'b000111: begin d.op = OP_REDMAX;  d.known = is_mvv; d.shape = SHAPE_REDUCE; end
    6'b001000: begin d.op = OP_AADDU;   d.known = 1'b1; end
    6'b001001: begin d.op = OP_AADD;    d.known = 1'b1; end
    6'b001010: begin d.op = OP_ASUBU;   d.known = 1'b1; end
    6'b001011: begin d.op = OP_ASUB;    d.known = 1'b1; end
    6'b001110: begin
      d.op    = OP_SLIDE1UP;
      d.group = GROUP_PERM;
      d.shape = SHAPE_PERM;
      d.known = is_mvx;
    end
    6'b001111: begin
      d.op    = OP_SLIDE1DOWN;
      d.group = GROUP_PERM;
      d.shape = SHAPE_PERM;
      d.known = is_mvx;
    end
    6'b010000: begin
      d.group = GROUP_PERM;
      d.shape = SHAPE_PERM;
      if (is_mvv) begin
        case (field1)
          5'b00000: begin d.op = OP_MV_X_S; d.known = !masked; end
          5'b10000: begin d.op = OP_CPOP;   d.known = 1'b1;    end
          5'b10001: begin d.op = OP_FIRST;  d.known = 1'b1;    end
          default: ;
        endcase
      end else begin
        d.op    = OP_MV_S_X;
        d.known = !masked && (word[24:20] == 5'b0);
      end
    end
    6'b010010: begin
      d.shape = SHAPE_EXTEND;
      if (is_mvv) begin
        case (field1)
          5'b00010: begin d.op = OP_ZEXT; d.extend_factor = 8; d.known = 1'b1; end
          5'b00011: begin d.op = OP_SEXT; d.extend_factor = 8; d.known = 1'b1; end
          5'b00100: begin d.op = OP_ZEXT; d.extend_factor = 4; d.known = 1'b1; end
          5'b00101: begin d.op = OP_SEXT; d.extend_factor = 4; d.known = 1'b1; end
          5'b00110: begin d.op = OP_ZEXT; d.extend_factor = 2; d.known = 1'b1; end
          5'b00111: begin d.op = OP_SEXT; d.extend_factor = 2; d.known = 1'b1; end
          default: ;
        endcase
      end
    end
    6'b010100: begin
      d.group = GROUP_PERM;
      d.shape = SHAPE_PERM;
      if (is_mvv) begin
        case (field1)
          5'b00001: begin d.op = OP_MSBF; d.known = 1'b1; end
          5'b00010: begin d.op = OP_MSOF; d.known = 1'b1; end
          5'b00011: begin d.op = OP_MSIF; d.known = 1'b1; end
          5'b10000: begin d.op = OP_IOTA; d.known = 1'b1; end
          5'b10001: begin d.op = OP_ID;   d.known = (word[24:20] == 5'b0); end
          default: ;
        endcase
      end
    end
    6'b010111: begin
      d.op    = OP_COMPRESS;
      d.group = GROUP_PERM;
      d.shape = SHAPE_PERM;
      d.known = is_mvv && !masked;
    end
    6'b011000: begin d.op = OP_MANDN; d.shape = SHAPE_MASK_LOGIC; d.known = is_mvv && !masked; end
    6'b011001: begin d.op = OP_MAND;  d.shape = SHAPE_MASK_LOGIC; d.known = is_mvv && !masked; end
    6'b011010: begin d.op = OP_MOR;   d.shape = SHAPE_MASK_LOGIC; d.known = is_mvv && !masked; end
    6'b011011: begin d.op = OP_MXOR;  d.shape = SHAPE_MASK_LOGIC; d.known = is_mvv && !masked; end
    6'b011100: begin d.op = OP_MORN;  d.shape = SHAPE_MASK_LOGIC; d.known = is_mvv && !masked; end
    6'b011101: begin d.op = OP_MNAND; d.shape = SHAPE_MASK_LOGIC; d.known = is_mvv && !masked; end
    6'b011110: begin d.op = OP_MNOR;  d.shape = SHAPE_MASK_LOGIC; d.known = is_mvv && !masked; end
    6'b011111: begin d.op = OP_MXNOR; d.shape = SHAPE_MASK_LOGIC; d.known = is_mvv && !masked; end
    6'b100000: begin d.op = OP_DIVU;   d.group = GROUP_MUL; d.known = 1'b1; end
    6'b100001: begin d.op = OP_DIV;    d.group = GROUP_MUL; d.known = 1'b1; end
    6'b100010: begin d.op = OP_REMU;   d.group = GROUP_MUL; d.known = 1'b1; end
    6'b100011: begin d.op = OP_REM;    d.group = GROUP_MUL; d.known = 1'b1; end
    6'b100100: begin d.op = OP_MULHU;  d.group = GROUP_MUL; d.known = 1'b1; end
    6'b100101: begin d.op = OP_MUL;    d.group = GROUP_MUL; d.known = 1'b1; end
    6'b100110: begin d.op = OP_MULHSU; d.group = GROUP_MUL; d.known = 1'b1; end
    6'b100111: begin d.op = OP_MULH;   d.group = GROUP_MUL; d.known = 1'b1; end
    6'b101001: begin d.op = OP_MADD;   d.group = GROUP_MUL; d.known = 1'b1; end
    6'b101011: begin d.op = OP_NMSUB;  d.group = GROUP_MUL; d.known = 1'b1; end
    6'b101101: begin d.op = OP_MACC;   d.group = GROUP_MUL; d.known = 1'b1; end
    6'b101111: begin d.op = OP_NMSAC;  d.group = GROUP_MUL; d.known = 1'b1; end
    6'b110000: begin d.op = OP_WADDU;   d.shape = SHAPE_WIDE;   d.known = 1'b1; end
    6'b110001: begin d.op = OP_WADD;    d.shape = SHAPE_WIDE;   d.known = 1'b1; end
    6'b110010: begin d.op = OP_WSUBU;   d.shape = SHAPE_WIDE;   d.known = 1'b1; end
    6'b110011: begin d.op = OP_WSUB;    d.shape = SHAPE_WIDE;   d.known = 1'b1; end
    6'b110100: begin d.op = OP_WADDU_W; d.shape = SHAPE_WIDE_W; d.known = 1'b1; end
    6'b110101: begin d.op = OP_WADD_W;  d.shape = SHAPE_WIDE_W; d.known = 1'b1; end
    6'b110110: begin d.op = OP_WSUBU_W; d.shape = SHAPE_WIDE_W; d.known = 1'b1; end
    6'b110111: begin d.op = OP_WSUB_W;  d.shape = SHAPE_WIDE_W; d.known = 1'b1; end
    6'b111000: begin d.op = OP_WMULU;   d.group = GROUP_MUL; d.shape = SHAPE_WIDE; d.known = 1'b1;   end
    6'b111010: begin d.op = OP_WMULSU;  d.group = GROUP_MUL; d.shape = SHAPE_WIDE; d.known = 1'b1;   end
    6'b111011: begin d.op = OP_WMUL;    d.group = GROUP_MUL; d.shape = SHAPE_WIDE; d.known = 1'b1;   end
    6'b111100: begin d.op = OP_WMACCU;  d.group = GROUP_MUL; d.shape = SHAPE_WIDE; d.known = 1'b1;   end
    6'b111101: begin d.op = OP_WMACC;   d.group = GROUP_MUL; d.shape = SHAPE_WIDE; d.known = 1'b1;   end
    6'b111110: begin d.op = OP_WMACCUS; d.group = GROUP_MUL; d.shape = SHAPE_WIDE; d.known = is_mvx; end
    6'b111111: begin d.op = OP_WMACCSU; d.group = GROUP_MUL; d.shape = SHAPE_WIDE; d.known = 1'b1;   end
    default: ;
  endcase
  return d;
endfunction
