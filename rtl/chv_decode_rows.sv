// =============================================================================
// chv_decode_rows.sv : vector opcode tables
// =============================================================================

module chv_decode_rows
  import chv_pkg::*;
  import chv_decode_pkg::*;
(
  // The vd field plays no part in the tables
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic        [    31:0] i_instr,
  /* verilator lint_on UNUSEDSIGNAL */
  output unit_e                  o_unit,
  output logic        [OP_W-1:0] o_op,
  output kind_e                  o_kind,
  output logic                   o_known,
  output logic                   o_is_vv,
  output logic                   o_is_opf,
  output logic                   o_is_mem,
  output logic                   o_is_store,
  output logic                   o_mem_whole,
  output logic signed [     3:0] o_mem_eew_log2,
  output logic        [     1:0] o_mem_nregs_log2
);

  // ===========================================================================
  // Instruction fields
  // ===========================================================================

  logic [6:0] opcode;
  logic [2:0] funct3;
  logic [5:0] funct6;
  logic       vm_bit;
  logic [4:0] vs1_field;
  logic [4:0] vs2_field;
  logic [2:0] mem_nf;
  logic       mem_mew;
  logic [1:0] mem_mop;
  logic [2:0] mem_width;

  assign opcode    = i_instr[6:0];
  assign funct3    = i_instr[14:12];
  assign vs1_field = i_instr[19:15];
  assign vs2_field = i_instr[24:20];
  assign vm_bit    = i_instr[25];
  assign funct6    = i_instr[31:26];
  assign mem_nf    = i_instr[31:29];
  assign mem_mew   = i_instr[28];
  assign mem_mop   = i_instr[27:26];
  assign mem_width = i_instr[14:12];

  // ===========================================================================
  // Major groups
  // ===========================================================================

  logic       is_opi;
  logic       is_opm;
  logic       is_opf;
  logic       is_ivi;
  logic       is_vv;
  logic       is_mem;
  logic       is_store;
  logic [2:0] form_bits;

  assign is_opi   = (opcode == OPC_OP_V) && (funct3 inside {3'b000, 3'b011, 3'b100});
  assign is_opm   = (opcode == OPC_OP_V) && (funct3 inside {3'b010, 3'b110});
  assign is_opf   = (opcode == OPC_OP_V) && (funct3 inside {3'b001, 3'b101});
  assign is_ivi   = funct3 == 3'b011;
  assign is_vv    = funct3 inside {3'b000, 3'b001, 3'b010};
  assign is_store = opcode == OPC_STORE_FP;

  assign is_mem    = ((opcode == OPC_LOAD_FP) || is_store) &&
                     (mem_width inside {3'b000, 3'b101, 3'b110, 3'b111});

  assign form_bits = is_ivi ? FORMS_I : (is_vv ? FORMS_V : FORMS_X);

  // ===========================================================================
  // OPIVV, OPIVX, OPIVI
  // ===========================================================================

  row_t opi_row;

  always_comb begin : opi_table
    opi_row = ROW_NONE;
    case (funct6)
      6'b000000: opi_row = make_row(FORMS_VXI, UNIT_ALU, ALU_ADD, KIND_VVV);
      6'b000010: opi_row = make_row(FORMS_VX, UNIT_ALU, ALU_SUB, KIND_VVV);
      6'b000011: opi_row = make_row(FORMS_XI, UNIT_ALU, ALU_RSUB, KIND_VVV);
      6'b000100: opi_row = make_row(FORMS_VX, UNIT_ALU, ALU_MINU, KIND_VVV);
      6'b000101: opi_row = make_row(FORMS_VX, UNIT_ALU, ALU_MIN, KIND_VVV);
      6'b000110: opi_row = make_row(FORMS_VX, UNIT_ALU, ALU_MAXU, KIND_VVV);
      6'b000111: opi_row = make_row(FORMS_VX, UNIT_ALU, ALU_MAX, KIND_VVV);
      6'b001001: opi_row = make_row(FORMS_VXI, UNIT_ALU, ALU_AND, KIND_VVV);
      6'b001010: opi_row = make_row(FORMS_VXI, UNIT_ALU, ALU_OR, KIND_VVV);
      6'b001011: opi_row = make_row(FORMS_VXI, UNIT_ALU, ALU_XOR, KIND_VVV);
      6'b001100: opi_row = make_row(FORMS_VXI, UNIT_PERM, PERM_RGATHER, KIND_GATHER);
      6'b001110: begin
        if (is_vv) opi_row = make_row(FORMS_V, UNIT_PERM, PERM_RGATHEREI16, KIND_GATHER16);
        else opi_row = make_row(FORMS_XI, UNIT_PERM, PERM_SLIDEUP, KIND_SLIDEUP);
      end
      6'b001111: opi_row = make_row(FORMS_XI, UNIT_PERM, PERM_SLIDEDOWN, KIND_SLIDEDN);
      6'b010000: opi_row = make_row(FORMS_VXI, UNIT_ALU, ALU_ADC, KIND_CARRY);
      6'b010001: opi_row = make_row(FORMS_VXI, UNIT_ALU, ALU_MADC, KIND_MCARRY);
      6'b010010: opi_row = make_row(FORMS_VX, UNIT_ALU, ALU_SBC, KIND_CARRY);
      6'b010011: opi_row = make_row(FORMS_VX, UNIT_ALU, ALU_MSBC, KIND_MCARRY);
      6'b010111: begin
        if (vm_bit) opi_row = make_row(FORMS_VXI, UNIT_PERM, PERM_MV, KIND_MERGE);
        else opi_row = make_row(FORMS_VXI, UNIT_PERM, PERM_MERGE, KIND_MERGE);
      end
      6'b011000: opi_row = make_row(FORMS_VXI, UNIT_ALU, ALU_MSEQ, KIND_CMP);
      6'b011001: opi_row = make_row(FORMS_VXI, UNIT_ALU, ALU_MSNE, KIND_CMP);
      6'b011010: opi_row = make_row(FORMS_VX, UNIT_ALU, ALU_MSLTU, KIND_CMP);
      6'b011011: opi_row = make_row(FORMS_VX, UNIT_ALU, ALU_MSLT, KIND_CMP);
      6'b011100: opi_row = make_row(FORMS_VXI, UNIT_ALU, ALU_MSLEU, KIND_CMP);
      6'b011101: opi_row = make_row(FORMS_VXI, UNIT_ALU, ALU_MSLE, KIND_CMP);
      6'b011110: opi_row = make_row(FORMS_XI, UNIT_ALU, ALU_MSGTU, KIND_CMP);
      6'b011111: opi_row = make_row(FORMS_XI, UNIT_ALU, ALU_MSGT, KIND_CMP);
      6'b100000: opi_row = make_row(FORMS_VXI, UNIT_ALU, ALU_SADDU, KIND_VVV);
      6'b100001: opi_row = make_row(FORMS_VXI, UNIT_ALU, ALU_SADD, KIND_VVV);
      6'b100010: opi_row = make_row(FORMS_VX, UNIT_ALU, ALU_SSUBU, KIND_VVV);
      6'b100011: opi_row = make_row(FORMS_VX, UNIT_ALU, ALU_SSUB, KIND_VVV);
      6'b100101: opi_row = make_row(FORMS_VXI, UNIT_ALU, ALU_SLL, KIND_VVV);
      6'b100111: begin
        if (is_ivi) opi_row = make_row(FORMS_I, UNIT_PERM, PERM_MVNR, KIND_MVNR);
        else opi_row = make_row(FORMS_VX, UNIT_MUL, MUL_SMUL, KIND_VVV);
      end
      6'b101000: opi_row = make_row(FORMS_VXI, UNIT_ALU, ALU_SRL, KIND_VVV);
      6'b101001: opi_row = make_row(FORMS_VXI, UNIT_ALU, ALU_SRA, KIND_VVV);
      6'b101010: opi_row = make_row(FORMS_VXI, UNIT_ALU, ALU_SSRL, KIND_VVV);
      6'b101011: opi_row = make_row(FORMS_VXI, UNIT_ALU, ALU_SSRA, KIND_VVV);
      6'b101100: opi_row = make_row(FORMS_VXI, UNIT_ALU, ALU_NSRL, KIND_NARROW);
      6'b101101: opi_row = make_row(FORMS_VXI, UNIT_ALU, ALU_NSRA, KIND_NARROW);
      6'b101110: opi_row = make_row(FORMS_VXI, UNIT_ALU, ALU_NCLIPU, KIND_NARROW);
      6'b101111: opi_row = make_row(FORMS_VXI, UNIT_ALU, ALU_NCLIP, KIND_NARROW);
      6'b110000: opi_row = make_row(FORMS_V, UNIT_ALU, ALU_WREDSUMU, KIND_WRED);
      6'b110001: opi_row = make_row(FORMS_V, UNIT_ALU, ALU_WREDSUM, KIND_WRED);
      default:   opi_row = ROW_NONE;
    endcase
  end

  // ===========================================================================
  // OPMVV, OPMVX
  // ===========================================================================

  row_t opm_row;
  row_t wxunary_row;
  row_t xunary_row;
  row_t munary_row;

  // Unary groups selected by the vs1 field
  always_comb begin : opm_unary_tables
    case (vs1_field)
      5'b00000: wxunary_row = make_row(FORMS_V, UNIT_PERM, PERM_MV_X_S, KIND_MV_X_S);
      5'b10000: wxunary_row = make_row(FORMS_V, UNIT_PERM, PERM_CPOP, KIND_CPOP);
      5'b10001: wxunary_row = make_row(FORMS_V, UNIT_PERM, PERM_FIRST, KIND_CPOP);
      default:  wxunary_row = ROW_NONE;
    endcase

    case (vs1_field)
      5'b00100: xunary_row = make_row(FORMS_V, UNIT_ALU, ALU_ZEXT, KIND_EXT4);
      5'b00101: xunary_row = make_row(FORMS_V, UNIT_ALU, ALU_SEXT, KIND_EXT4);
      5'b00110: xunary_row = make_row(FORMS_V, UNIT_ALU, ALU_ZEXT, KIND_EXT2);
      5'b00111: xunary_row = make_row(FORMS_V, UNIT_ALU, ALU_SEXT, KIND_EXT2);
      default:  xunary_row = ROW_NONE;
    endcase

    case (vs1_field)
      5'b00001: munary_row = make_row(FORMS_V, UNIT_PERM, PERM_MSBF, KIND_MSBF);
      5'b00010: munary_row = make_row(FORMS_V, UNIT_PERM, PERM_MSOF, KIND_MSBF);
      5'b00011: munary_row = make_row(FORMS_V, UNIT_PERM, PERM_MSIF, KIND_MSBF);
      5'b10000: munary_row = make_row(FORMS_V, UNIT_PERM, PERM_IOTA, KIND_IOTA);
      5'b10001: munary_row = make_row(FORMS_V, UNIT_PERM, PERM_ID, KIND_ID);
      default:  munary_row = ROW_NONE;
    endcase
  end

  always_comb begin : opm_table
    opm_row = ROW_NONE;
    case (funct6)
      6'b000000: opm_row = make_row(FORMS_V, UNIT_ALU, ALU_REDSUM, KIND_RED);
      6'b000001: opm_row = make_row(FORMS_V, UNIT_ALU, ALU_REDAND, KIND_RED);
      6'b000010: opm_row = make_row(FORMS_V, UNIT_ALU, ALU_REDOR, KIND_RED);
      6'b000011: opm_row = make_row(FORMS_V, UNIT_ALU, ALU_REDXOR, KIND_RED);
      6'b000100: opm_row = make_row(FORMS_V, UNIT_ALU, ALU_REDMINU, KIND_RED);
      6'b000101: opm_row = make_row(FORMS_V, UNIT_ALU, ALU_REDMIN, KIND_RED);
      6'b000110: opm_row = make_row(FORMS_V, UNIT_ALU, ALU_REDMAXU, KIND_RED);
      6'b000111: opm_row = make_row(FORMS_V, UNIT_ALU, ALU_REDMAX, KIND_RED);
      6'b001000: opm_row = make_row(FORMS_VX, UNIT_ALU, ALU_AADDU, KIND_VVV);
      6'b001001: opm_row = make_row(FORMS_VX, UNIT_ALU, ALU_AADD, KIND_VVV);
      6'b001010: opm_row = make_row(FORMS_VX, UNIT_ALU, ALU_ASUBU, KIND_VVV);
      6'b001011: opm_row = make_row(FORMS_VX, UNIT_ALU, ALU_ASUB, KIND_VVV);
      6'b001110: opm_row = make_row(FORMS_X, UNIT_PERM, PERM_SLIDE1UP, KIND_SLIDEUP);
      6'b001111: opm_row = make_row(FORMS_X, UNIT_PERM, PERM_SLIDE1DOWN, KIND_SLIDEDN);
      6'b010000: begin
        if (is_vv) opm_row = wxunary_row;
        else opm_row = make_row(FORMS_X, UNIT_PERM, PERM_MV_S_X, KIND_MV_S_X);
      end
      6'b010010: opm_row = xunary_row;
      6'b010100: opm_row = munary_row;
      6'b010111: opm_row = make_row(FORMS_V, UNIT_PERM, PERM_COMPRESS, KIND_COMPRESS);
      6'b011000: opm_row = make_row(FORMS_V, UNIT_ALU, ALU_MANDN, KIND_MLOGIC);
      6'b011001: opm_row = make_row(FORMS_V, UNIT_ALU, ALU_MAND, KIND_MLOGIC);
      6'b011010: opm_row = make_row(FORMS_V, UNIT_ALU, ALU_MOR, KIND_MLOGIC);
      6'b011011: opm_row = make_row(FORMS_V, UNIT_ALU, ALU_MXOR, KIND_MLOGIC);
      6'b011100: opm_row = make_row(FORMS_V, UNIT_ALU, ALU_MORN, KIND_MLOGIC);
      6'b011101: opm_row = make_row(FORMS_V, UNIT_ALU, ALU_MNAND, KIND_MLOGIC);
      6'b011110: opm_row = make_row(FORMS_V, UNIT_ALU, ALU_MNOR, KIND_MLOGIC);
      6'b011111: opm_row = make_row(FORMS_V, UNIT_ALU, ALU_MXNOR, KIND_MLOGIC);
      6'b100000: opm_row = make_row(FORMS_VX, UNIT_MUL, MUL_DIVU, KIND_VVV);
      6'b100001: opm_row = make_row(FORMS_VX, UNIT_MUL, MUL_DIV, KIND_VVV);
      6'b100010: opm_row = make_row(FORMS_VX, UNIT_MUL, MUL_REMU, KIND_VVV);
      6'b100011: opm_row = make_row(FORMS_VX, UNIT_MUL, MUL_REM, KIND_VVV);
      6'b100100: opm_row = make_row(FORMS_VX, UNIT_MUL, MUL_MULHU, KIND_VVV);
      6'b100101: opm_row = make_row(FORMS_VX, UNIT_MUL, MUL_MUL, KIND_VVV);
      6'b100110: opm_row = make_row(FORMS_VX, UNIT_MUL, MUL_MULHSU, KIND_VVV);
      6'b100111: opm_row = make_row(FORMS_VX, UNIT_MUL, MUL_MULH, KIND_VVV);
      6'b101001: opm_row = make_row(FORMS_VX, UNIT_MUL, MUL_MADD, KIND_MACC);
      6'b101011: opm_row = make_row(FORMS_VX, UNIT_MUL, MUL_NMSUB, KIND_MACC);
      6'b101101: opm_row = make_row(FORMS_VX, UNIT_MUL, MUL_MACC, KIND_MACC);
      6'b101111: opm_row = make_row(FORMS_VX, UNIT_MUL, MUL_NMSAC, KIND_MACC);
      6'b110000: opm_row = make_row(FORMS_VX, UNIT_ALU, ALU_WADDU, KIND_WIDE);
      6'b110001: opm_row = make_row(FORMS_VX, UNIT_ALU, ALU_WADD, KIND_WIDE);
      6'b110010: opm_row = make_row(FORMS_VX, UNIT_ALU, ALU_WSUBU, KIND_WIDE);
      6'b110011: opm_row = make_row(FORMS_VX, UNIT_ALU, ALU_WSUB, KIND_WIDE);
      6'b110100: opm_row = make_row(FORMS_VX, UNIT_ALU, ALU_WADDU, KIND_WIDEW);
      6'b110101: opm_row = make_row(FORMS_VX, UNIT_ALU, ALU_WADD, KIND_WIDEW);
      6'b110110: opm_row = make_row(FORMS_VX, UNIT_ALU, ALU_WSUBU, KIND_WIDEW);
      6'b110111: opm_row = make_row(FORMS_VX, UNIT_ALU, ALU_WSUB, KIND_WIDEW);
      6'b111000: opm_row = make_row(FORMS_VX, UNIT_MUL, MUL_WMULU, KIND_WIDE);
      6'b111010: opm_row = make_row(FORMS_VX, UNIT_MUL, MUL_WMULSU, KIND_WIDE);
      6'b111011: opm_row = make_row(FORMS_VX, UNIT_MUL, MUL_WMUL, KIND_WIDE);
      6'b111100: opm_row = make_row(FORMS_VX, UNIT_MUL, MUL_WMACCU, KIND_WMACC);
      6'b111101: opm_row = make_row(FORMS_VX, UNIT_MUL, MUL_WMACC, KIND_WMACC);
      6'b111110: opm_row = make_row(FORMS_X, UNIT_MUL, MUL_WMACCUS, KIND_WMACC);
      6'b111111: opm_row = make_row(FORMS_VX, UNIT_MUL, MUL_WMACCSU, KIND_WMACC);
      default:   opm_row = ROW_NONE;
    endcase
  end

  // ===========================================================================
  // OPFVV, OPFVF
  // ===========================================================================

  row_t opf_row;
  row_t funary0_row;

  // Conversions selected by the vs1 field
  always_comb begin : opf_convert_table
    case (vs1_field)
      5'b00000: funary0_row = make_row(FORMS_V, UNIT_FPU, FPU_CVT_XU_F, KIND_UNARY);
      5'b00001: funary0_row = make_row(FORMS_V, UNIT_FPU, FPU_CVT_X_F, KIND_UNARY);
      5'b00010: funary0_row = make_row(FORMS_V, UNIT_FPU, FPU_CVT_F_XU, KIND_UNARY);
      5'b00011: funary0_row = make_row(FORMS_V, UNIT_FPU, FPU_CVT_F_X, KIND_UNARY);
      5'b00110: funary0_row = make_row(FORMS_V, UNIT_FPU, FPU_CVT_RTZ_XU_F, KIND_UNARY);
      5'b00111: funary0_row = make_row(FORMS_V, UNIT_FPU, FPU_CVT_RTZ_X_F, KIND_UNARY);
      5'b01000: funary0_row = make_row(FORMS_V, UNIT_FPU, FPU_WCVT_XU_F, KIND_WUNARY);
      5'b01001: funary0_row = make_row(FORMS_V, UNIT_FPU, FPU_WCVT_X_F, KIND_WUNARY);
      5'b01010: funary0_row = make_row(FORMS_V, UNIT_FPU, FPU_WCVT_F_XU, KIND_WUNARY);
      5'b01011: funary0_row = make_row(FORMS_V, UNIT_FPU, FPU_WCVT_F_X, KIND_WUNARY);
      5'b01100: funary0_row = make_row(FORMS_V, UNIT_FPU, FPU_WCVT_F_F, KIND_WUNARY);
      5'b01110: funary0_row = make_row(FORMS_V, UNIT_FPU, FPU_WCVT_RTZ_XU_F, KIND_WUNARY);
      5'b01111: funary0_row = make_row(FORMS_V, UNIT_FPU, FPU_WCVT_RTZ_X_F, KIND_WUNARY);
      5'b10000: funary0_row = make_row(FORMS_V, UNIT_FPU, FPU_NCVT_XU_F, KIND_NUNARY);
      5'b10001: funary0_row = make_row(FORMS_V, UNIT_FPU, FPU_NCVT_X_F, KIND_NUNARY);
      5'b10010: funary0_row = make_row(FORMS_V, UNIT_FPU, FPU_NCVT_F_XU, KIND_NUNARY);
      5'b10011: funary0_row = make_row(FORMS_V, UNIT_FPU, FPU_NCVT_F_X, KIND_NUNARY);
      5'b10100: funary0_row = make_row(FORMS_V, UNIT_FPU, FPU_NCVT_F_F, KIND_NUNARY);
      5'b10101: funary0_row = make_row(FORMS_V, UNIT_FPU, FPU_NCVT_ROD_F_F, KIND_NUNARY);
      5'b10110: funary0_row = make_row(FORMS_V, UNIT_FPU, FPU_NCVT_RTZ_XU_F, KIND_NUNARY);
      5'b10111: funary0_row = make_row(FORMS_V, UNIT_FPU, FPU_NCVT_RTZ_X_F, KIND_NUNARY);
      default:  funary0_row = ROW_NONE;
    endcase
  end

  always_comb begin : opf_table
    opf_row = ROW_NONE;
    case (funct6)
      6'b000000: opf_row = make_row(FORMS_VX, UNIT_FPU, FPU_ADD, KIND_VVV);
      6'b000001: opf_row = make_row(FORMS_V, UNIT_FPU, FPU_REDUSUM, KIND_RED);
      6'b000010: opf_row = make_row(FORMS_VX, UNIT_FPU, FPU_SUB, KIND_VVV);
      6'b000011: opf_row = make_row(FORMS_V, UNIT_FPU, FPU_REDOSUM, KIND_RED);
      6'b000100: opf_row = make_row(FORMS_VX, UNIT_FPU, FPU_MIN, KIND_VVV);
      6'b000101: opf_row = make_row(FORMS_V, UNIT_FPU, FPU_REDMIN, KIND_RED);
      6'b000110: opf_row = make_row(FORMS_VX, UNIT_FPU, FPU_MAX, KIND_VVV);
      6'b000111: opf_row = make_row(FORMS_V, UNIT_FPU, FPU_REDMAX, KIND_RED);
      6'b001000: opf_row = make_row(FORMS_VX, UNIT_FPU, FPU_SGNJ, KIND_VVV);
      6'b001001: opf_row = make_row(FORMS_VX, UNIT_FPU, FPU_SGNJN, KIND_VVV);
      6'b001010: opf_row = make_row(FORMS_VX, UNIT_FPU, FPU_SGNJX, KIND_VVV);
      6'b001110: opf_row = make_row(FORMS_X, UNIT_PERM, PERM_SLIDE1UP, KIND_SLIDEUP);
      6'b001111: opf_row = make_row(FORMS_X, UNIT_PERM, PERM_SLIDE1DOWN, KIND_SLIDEDN);
      6'b010000: begin
        if (!is_vv) opf_row = make_row(FORMS_X, UNIT_PERM, PERM_MV_S_X, KIND_MV_S_X);
        else if (vs1_field == 5'b00000)
          opf_row = make_row(FORMS_V, UNIT_PERM, PERM_MV_X_S, KIND_MV_X_S);
      end
      6'b010010: opf_row = funary0_row;
      6'b010011: begin
        if (vs1_field == 5'b10000) opf_row = make_row(FORMS_V, UNIT_FPU, FPU_CLASS, KIND_UNARY);
      end
      6'b010111: begin
        if (vm_bit) opf_row = make_row(FORMS_X, UNIT_PERM, PERM_MV, KIND_MERGE);
        else opf_row = make_row(FORMS_X, UNIT_PERM, PERM_MERGE, KIND_MERGE);
      end
      6'b011000: opf_row = make_row(FORMS_VX, UNIT_FPU, FPU_MFEQ, KIND_CMP);
      6'b011001: opf_row = make_row(FORMS_VX, UNIT_FPU, FPU_MFLE, KIND_CMP);
      6'b011011: opf_row = make_row(FORMS_VX, UNIT_FPU, FPU_MFLT, KIND_CMP);
      6'b011100: opf_row = make_row(FORMS_VX, UNIT_FPU, FPU_MFNE, KIND_CMP);
      6'b011101: opf_row = make_row(FORMS_X, UNIT_FPU, FPU_MFGT, KIND_CMP);
      6'b011111: opf_row = make_row(FORMS_X, UNIT_FPU, FPU_MFGE, KIND_CMP);
      6'b100100: opf_row = make_row(FORMS_VX, UNIT_FPU, FPU_MUL, KIND_VVV);
      6'b100111: opf_row = make_row(FORMS_X, UNIT_FPU, FPU_RSUB, KIND_VVV);
      6'b101000: opf_row = make_row(FORMS_VX, UNIT_FPU, FPU_MADD, KIND_MACC);
      6'b101001: opf_row = make_row(FORMS_VX, UNIT_FPU, FPU_NMADD, KIND_MACC);
      6'b101010: opf_row = make_row(FORMS_VX, UNIT_FPU, FPU_MSUB, KIND_MACC);
      6'b101011: opf_row = make_row(FORMS_VX, UNIT_FPU, FPU_NMSUB, KIND_MACC);
      6'b101100: opf_row = make_row(FORMS_VX, UNIT_FPU, FPU_MACC, KIND_MACC);
      6'b101101: opf_row = make_row(FORMS_VX, UNIT_FPU, FPU_NMACC, KIND_MACC);
      6'b101110: opf_row = make_row(FORMS_VX, UNIT_FPU, FPU_MSAC, KIND_MACC);
      6'b101111: opf_row = make_row(FORMS_VX, UNIT_FPU, FPU_NMSAC, KIND_MACC);
      default:   opf_row = ROW_NONE;
    endcase
  end

  // ===========================================================================
  // Loads and stores
  // ===========================================================================

  row_t              mem_row;
  logic              mem_fields_ok;
  logic              mem_whole;
  logic              mem_eew8_only;
  logic signed [3:0] mem_eew_log2;
  logic        [1:0] mem_nregs_log2;

  always_comb begin : mem_table
    mem_row = ROW_NONE;
    case (mem_mop)
      2'b00: begin
        case (vs2_field)
          5'b00000: begin
            if (is_store) mem_row = make_row(FORMS_VXI, UNIT_LSU, LSU_UNIT, KIND_STORE);
            else mem_row = make_row(FORMS_VXI, UNIT_LSU, LSU_UNIT, KIND_LOAD);
          end
          5'b01000: begin
            if (is_store) mem_row = make_row(FORMS_VXI, UNIT_LSU, LSU_WHOLE, KIND_STORE_WHOLE);
            else mem_row = make_row(FORMS_VXI, UNIT_LSU, LSU_WHOLE, KIND_LOAD_WHOLE);
          end
          5'b01011: begin
            if (is_store) mem_row = make_row(FORMS_VXI, UNIT_LSU, LSU_MASK, KIND_STORE_MASK);
            else mem_row = make_row(FORMS_VXI, UNIT_LSU, LSU_MASK, KIND_LOAD_MASK);
          end
          5'b10000: begin
            if (!is_store) mem_row = make_row(FORMS_VXI, UNIT_LSU, LSU_UNIT_FF, KIND_LOAD);
          end
          default: mem_row = ROW_NONE;
        endcase
      end
      2'b01: begin
        if (is_store) mem_row = make_row(FORMS_VXI, UNIT_LSU, LSU_INDEXED_UNORD, KIND_STORE_IDX);
        else mem_row = make_row(FORMS_VXI, UNIT_LSU, LSU_INDEXED_UNORD, KIND_LOAD_IDX);
      end
      2'b10: begin
        if (is_store) mem_row = make_row(FORMS_VXI, UNIT_LSU, LSU_STRIDED, KIND_STORE);
        else mem_row = make_row(FORMS_VXI, UNIT_LSU, LSU_STRIDED, KIND_LOAD);
      end
      default: begin
        if (is_store) mem_row = make_row(FORMS_VXI, UNIT_LSU, LSU_INDEXED_ORD, KIND_STORE_IDX);
        else mem_row = make_row(FORMS_VXI, UNIT_LSU, LSU_INDEXED_ORD, KIND_LOAD_IDX);
      end
    endcase
  end

  always_comb begin : mem_width_decode
    case (mem_width)
      3'b000:  mem_eew_log2 = 4'sd0;
      3'b101:  mem_eew_log2 = 4'sd1;
      3'b110:  mem_eew_log2 = 4'sd2;
      default: mem_eew_log2 = 4'sd3;
    endcase

    case (mem_nf)
      3'b001:  mem_nregs_log2 = 2'd1;
      3'b011:  mem_nregs_log2 = 2'd2;
      3'b111:  mem_nregs_log2 = 2'd3;
      default: mem_nregs_log2 = 2'd0;
    endcase
  end

  // Segment accesses and the mew bit are rejected here. Whole-register
  // stores and mask accesses exist only with the EEW 8 width code.
  assign mem_whole     = mem_row.kind inside {KIND_LOAD_WHOLE, KIND_STORE_WHOLE};
  assign mem_eew8_only = mem_row.kind inside {KIND_STORE_WHOLE, KIND_LOAD_MASK, KIND_STORE_MASK};

  assign mem_fields_ok = !mem_mew &&
                         (mem_whole ? (mem_nf inside {3'd0, 3'd1, 3'd3, 3'd7}) : (mem_nf == 3'd0)) &&
                         (!mem_eew8_only || (mem_width == 3'b000));

  // ===========================================================================
  // Selected row
  // ===========================================================================

  row_t  row;
  kind_e kind;
  logic  known;

  always_comb begin : row_select
    row = ROW_NONE;
    if (is_opi) row = opi_row;
    else if (is_opm) row = opm_row;
    else if (is_opf) row = opf_row;
    else if (is_mem) row = mem_row;
  end

  assign kind = row.kind;

  assign known = is_mem ? ((kind != KIND_NONE) && mem_fields_ok) :
                          ((row.forms & form_bits) != 3'b000);

  assign o_unit           = row.unit;
  assign o_op             = row.op;
  assign o_kind           = kind;
  assign o_known          = known;
  assign o_is_vv          = is_vv;
  assign o_is_opf         = is_opf;
  assign o_is_mem         = is_mem;
  assign o_is_store       = is_store;
  assign o_mem_whole      = mem_whole;
  assign o_mem_eew_log2   = mem_eew_log2;
  assign o_mem_nregs_log2 = mem_nregs_log2;

endmodule
