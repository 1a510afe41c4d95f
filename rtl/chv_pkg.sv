// =============================================================================
// chv_pkg.sv : shared parameters, types and opcodes
// =============================================================================

package chv_pkg;

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam int unsigned VLEN = 128;
  localparam int unsigned ELEN = 32;
  localparam int unsigned VLENB = VLEN / 8;
  localparam int unsigned NUM_VREGS = 32;
  localparam int unsigned EG_W = 32;
  localparam int unsigned EG_BYTES = EG_W / 8;
  localparam int unsigned EGS_PER_REG = VLEN / EG_W;
  localparam int unsigned NUM_EGS = NUM_VREGS * EGS_PER_REG;
  localparam int unsigned EG_ADDR_W = $clog2(NUM_EGS);
  localparam int unsigned EG_LIMIT_W = EG_ADDR_W + 1;
  localparam int unsigned NUM_BANKS = EGS_PER_REG;
  localparam int unsigned BANK_DEPTH = NUM_VREGS;
  localparam int unsigned NUM_SLICES = 4;
  localparam int unsigned SLICE_W = EG_W / NUM_SLICES;

  localparam int unsigned VL_W = $clog2(VLEN) + 1;
  localparam int unsigned VSTART_W = $clog2(VLEN);
  localparam int unsigned ELEM_IDX_W = $clog2(VLEN);

  // ===========================================================================
  // Window, report queue and tags
  // ===========================================================================

  localparam int unsigned WIN_DEPTH = 4;
  localparam int unsigned WIN_IDX_W = $clog2(WIN_DEPTH);
  localparam int unsigned WIN_PTR_W = WIN_IDX_W + 1;
  localparam int unsigned RQ_DEPTH = 8;
  localparam int unsigned RQ_IDX_W = $clog2(RQ_DEPTH);
  localparam int unsigned TAG_W = 5;
  localparam int unsigned HART_ID_W = 8;
  localparam int unsigned COMMIT_BOUND = 16;
  localparam int unsigned BOUND_W = 8;
  localparam int unsigned RQ_PTR_W = RQ_IDX_W + 1;

  // Report queue slot kinds
  typedef enum logic [1:0] {
    RQ_VEC     = 2'd0,
    RQ_SCALAR  = 2'd1,
    RQ_SERIAL  = 2'd2,
    RQ_ILLEGAL = 2'd3
  } rq_kind_e;

  // ===========================================================================
  // Memory and PMP
  // ===========================================================================

  localparam int unsigned ADDR_W = 32;
  localparam int unsigned XLEN = 32;
  localparam int unsigned MEM_OUTSTANDING = 2;
  localparam int unsigned MEM_RESP_DEPTH = 3;

  // ===========================================================================
  // CSR addresses
  // ===========================================================================

  localparam logic [11:0] CSR_FFLAGS = 12'h001;
  localparam logic [11:0] CSR_FRM = 12'h002;
  localparam logic [11:0] CSR_FCSR = 12'h003;
  localparam logic [11:0] CSR_VSTART = 12'h008;
  localparam logic [11:0] CSR_VXSAT = 12'h009;
  localparam logic [11:0] CSR_VXRM = 12'h00A;
  localparam logic [11:0] CSR_VCSR = 12'h00F;
  localparam logic [11:0] CSR_VL = 12'hC20;
  localparam logic [11:0] CSR_VTYPE = 12'hC21;
  localparam logic [11:0] CSR_VLENB = 12'hC22;
  localparam logic [11:0] CSR_VIMPL = 12'hFC0;

  // ===========================================================================
  // Major opcodes and trap causes
  // ===========================================================================

  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPC_STORE_FP = 7'b0100111;
  localparam logic [6:0] OPC_OP_V = 7'b1010111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;

  localparam int unsigned CAUSE_W = 4;

  typedef enum logic [CAUSE_W-1:0] {
    CAUSE_ILLEGAL_INSTR  = 4'd2,
    CAUSE_LOAD_MISALIGN  = 4'd4,
    CAUSE_LOAD_FAULT     = 4'd5,
    CAUSE_STORE_MISALIGN = 4'd6,
    CAUSE_STORE_FAULT    = 4'd7
  } cause_e;

  // ===========================================================================
  // vtype
  // ===========================================================================

  typedef enum logic [2:0] {
    SEW_8    = 3'd0,
    SEW_16   = 3'd1,
    SEW_32   = 3'd2,
    SEW_64   = 3'd3,
    SEW_RSV4 = 3'd4,
    SEW_RSV5 = 3'd5,
    SEW_RSV6 = 3'd6,
    SEW_RSV7 = 3'd7
  } sew_e;

  typedef enum logic [2:0] {
    LMUL_1   = 3'd0,
    LMUL_2   = 3'd1,
    LMUL_4   = 3'd2,
    LMUL_8   = 3'd3,
    LMUL_RSV = 3'd4,
    LMUL_F8  = 3'd5,
    LMUL_F4  = 3'd6,
    LMUL_F2  = 3'd7
  } lmul_e;

  typedef struct packed {
    logic  vill;
    logic  vma;
    logic  vta;
    sew_e  vsew;
    lmul_e vlmul;
  } vtype_t;

  localparam vtype_t VTYPE_ILL = '{
      vill: 1'b1,
      vma: 1'b0,
      vta: 1'b0,
      vsew: SEW_8,
      vlmul: LMUL_1
  };

  typedef enum logic [1:0] {
    VXRM_RNU = 2'd0,
    VXRM_RNE = 2'd1,
    VXRM_RDN = 2'd2,
    VXRM_ROD = 2'd3
  } vxrm_e;

  typedef enum logic [2:0] {
    FRM_RNE  = 3'd0,
    FRM_RTZ  = 3'd1,
    FRM_RDN  = 3'd2,
    FRM_RUP  = 3'd3,
    FRM_RMM  = 3'd4,
    FRM_RSV5 = 3'd5,
    FRM_RSV6 = 3'd6,
    FRM_DYN  = 3'd7
  } frm_e;

  // fflags bit positions
  localparam int unsigned FFLAG_NX = 0;
  localparam int unsigned FFLAG_UF = 1;
  localparam int unsigned FFLAG_OF = 2;
  localparam int unsigned FFLAG_DZ = 3;
  localparam int unsigned FFLAG_NV = 4;

  // ===========================================================================
  // Execution units
  // ===========================================================================

  localparam int unsigned NUM_UNITS = 5;
  localparam int unsigned UNIT_W = 3;

  typedef enum logic [UNIT_W-1:0] {
    UNIT_ALU  = 3'd0,
    UNIT_MUL  = 3'd1,
    UNIT_FPU  = 3'd2,
    UNIT_LSU  = 3'd3,
    UNIT_PERM = 3'd4,
    UNIT_NONE = 3'd7
  } unit_e;

  // Units whose RTL is in the build; the decoder reports the others' instructions as illegal
  localparam logic [NUM_UNITS-1:0] UNITS_BUILT = 5'b11111;

  localparam int unsigned OP_W = 7;

  // Integer and fixed-point unit
  typedef enum logic [OP_W-1:0] {
    ALU_ADD,
    ALU_SUB,
    ALU_RSUB,
    ALU_ADC,
    ALU_SBC,
    ALU_MADC,
    ALU_MSBC,
    ALU_AND,
    ALU_OR,
    ALU_XOR,
    ALU_SLL,
    ALU_SRL,
    ALU_SRA,
    ALU_NSRL,
    ALU_NSRA,
    ALU_MSEQ,
    ALU_MSNE,
    ALU_MSLTU,
    ALU_MSLT,
    ALU_MSLEU,
    ALU_MSLE,
    ALU_MSGTU,
    ALU_MSGT,
    ALU_MINU,
    ALU_MIN,
    ALU_MAXU,
    ALU_MAX,
    ALU_SADDU,
    ALU_SADD,
    ALU_SSUBU,
    ALU_SSUB,
    ALU_AADDU,
    ALU_AADD,
    ALU_ASUBU,
    ALU_ASUB,
    ALU_SSRL,
    ALU_SSRA,
    ALU_NCLIPU,
    ALU_NCLIP,
    ALU_WADDU,
    ALU_WADD,
    ALU_WSUBU,
    ALU_WSUB,
    ALU_ZEXT,
    ALU_SEXT,
    ALU_MAND,
    ALU_MNAND,
    ALU_MANDN,
    ALU_MXOR,
    ALU_MOR,
    ALU_MNOR,
    ALU_MORN,
    ALU_MXNOR,
    ALU_REDSUM,
    ALU_REDAND,
    ALU_REDOR,
    ALU_REDXOR,
    ALU_REDMINU,
    ALU_REDMIN,
    ALU_REDMAXU,
    ALU_REDMAX,
    ALU_WREDSUMU,
    ALU_WREDSUM
  } alu_op_e;

  // Multiplier and divider
  typedef enum logic [OP_W-1:0] {
    MUL_MUL,
    MUL_MULH,
    MUL_MULHU,
    MUL_MULHSU,
    MUL_MACC,
    MUL_NMSAC,
    MUL_MADD,
    MUL_NMSUB,
    MUL_WMUL,
    MUL_WMULU,
    MUL_WMULSU,
    MUL_WMACC,
    MUL_WMACCU,
    MUL_WMACCSU,
    MUL_WMACCUS,
    MUL_SMUL,
    MUL_DIVU,
    MUL_DIV,
    MUL_REMU,
    MUL_REM
  } mul_op_e;

  // FP16 unit
  typedef enum logic [OP_W-1:0] {
    FPU_ADD,
    FPU_SUB,
    FPU_RSUB,
    FPU_MUL,
    FPU_MACC,
    FPU_NMACC,
    FPU_MSAC,
    FPU_NMSAC,
    FPU_MADD,
    FPU_NMADD,
    FPU_MSUB,
    FPU_NMSUB,
    FPU_MIN,
    FPU_MAX,
    FPU_SGNJ,
    FPU_SGNJN,
    FPU_SGNJX,
    FPU_MFEQ,
    FPU_MFNE,
    FPU_MFLT,
    FPU_MFLE,
    FPU_MFGT,
    FPU_MFGE,
    FPU_CLASS,
    FPU_REDOSUM,
    FPU_REDUSUM,
    FPU_REDMIN,
    FPU_REDMAX,
    FPU_CVT_XU_F,
    FPU_CVT_X_F,
    FPU_CVT_F_XU,
    FPU_CVT_F_X,
    FPU_CVT_RTZ_XU_F,
    FPU_CVT_RTZ_X_F,
    FPU_WCVT_F_F,
    FPU_WCVT_XU_F,
    FPU_WCVT_X_F,
    FPU_WCVT_F_XU,
    FPU_WCVT_F_X,
    FPU_WCVT_RTZ_XU_F,
    FPU_WCVT_RTZ_X_F,
    FPU_NCVT_F_F,
    FPU_NCVT_ROD_F_F,
    FPU_NCVT_XU_F,
    FPU_NCVT_X_F,
    FPU_NCVT_F_XU,
    FPU_NCVT_F_X,
    FPU_NCVT_RTZ_XU_F,
    FPU_NCVT_RTZ_X_F
  } fpu_op_e;

  // Load-store unit
  typedef enum logic [OP_W-1:0] {
    LSU_UNIT,
    LSU_UNIT_FF,
    LSU_STRIDED,
    LSU_INDEXED_UNORD,
    LSU_INDEXED_ORD,
    LSU_WHOLE,
    LSU_MASK
  } lsu_op_e;

  // Load-store addressing modes in the build
  localparam logic [6:0] LSU_MODES_BUILT = 7'b1111111;

  // Permutation unit
  typedef enum logic [OP_W-1:0] {
    PERM_SLIDEUP,
    PERM_SLIDEDOWN,
    PERM_SLIDE1UP,
    PERM_SLIDE1DOWN,
    PERM_RGATHER,
    PERM_RGATHEREI16,
    PERM_COMPRESS,
    PERM_MERGE,
    PERM_MV,
    PERM_MV_X_S,
    PERM_MV_S_X,
    PERM_MVNR,
    PERM_CPOP,
    PERM_FIRST,
    PERM_MSBF,
    PERM_MSIF,
    PERM_MSOF,
    PERM_IOTA,
    PERM_ID
  } perm_op_e;

  typedef enum logic [1:0] {
    CLASS_VEC   = 2'd0,
    CLASS_SETVL = 2'd1,
    CLASS_CSR   = 2'd2
  } instr_class_e;

  // ===========================================================================
  // Operands and hazard ranges
  // ===========================================================================

  typedef enum logic [1:0] {
    SRC_VEC = 2'd0,
    SRC_X   = 2'd1,
    SRC_IMM = 2'd2,
    SRC_F   = 2'd3
  } src_kind_e;

  localparam int unsigned NUM_SRC = 4;

  typedef enum logic [1:0] {
    OPND_VS1 = 2'd0,
    OPND_VS2 = 2'd1,
    OPND_VS3 = 2'd2,
    OPND_VM  = 2'd3
  } opnd_e;

  typedef struct packed {
    logic                 valid;
    logic                 whole;
    logic [EG_ADDR_W-1:0] lo;
    logic [EG_ADDR_W-1:0] hi;
  } eg_range_t;

  // ===========================================================================
  // Decoded instruction
  // ===========================================================================

  typedef struct packed {
    unit_e                   unit;
    logic [OP_W-1:0]         op;
    logic                    vm;
    logic [4:0]              vd;
    logic [4:0]              vs1;
    logic [4:0]              vs2;
    src_kind_e               src1_kind;
    logic [XLEN-1:0]         scalar;
    logic [XLEN-1:0]         scalar2;
    vtype_t                  vtype;
    logic [VL_W-1:0]         vl;
    logic [VSTART_W-1:0]     vstart;
    vxrm_e                   vxrm;
    frm_e                    frm;
    sew_e                    eew;
    logic                    wide_dst;
    logic                    wide_src2;
    logic [1:0]              ext_factor;
    logic                    mask_dst;
    logic                    scalar_dst;
    logic                    carry_in;
    logic                    mem_store;
    logic [3:0]              mem_nregs;
    logic                    trap_free;
    eg_range_t [NUM_SRC-1:0] src;
    eg_range_t               dst;
    logic [31:0]             instr;
    logic [TAG_W-1:0]        tag;
  } uop_t;

  // ===========================================================================
  // Register file requests
  // ===========================================================================

  localparam int unsigned RD_SLOTS = 3;

  typedef struct packed {
    logic                               valid;
    logic [WIN_IDX_W-1:0]               entry;
    logic [RD_SLOTS-1:0]                slot_valid;
    logic [RD_SLOTS-1:0][EG_ADDR_W-1:0] addr;
  } vrf_rd_req_t;

  typedef struct packed {
    logic                 valid;
    logic [WIN_IDX_W-1:0] entry;
    logic [EG_ADDR_W-1:0] addr;
    logic [EG_W-1:0]      data;
    logic [EG_W-1:0]      bit_en;
    logic                 vxsat;
    logic [4:0]           fflags;
  } vrf_wr_req_t;

  // ===========================================================================
  // Unit events to the sequencer
  // ===========================================================================

  typedef struct packed {
    logic                 done;
    logic [WIN_IDX_W-1:0] done_entry;
    logic [XLEN-1:0]      done_result;
    logic                 trap_free;
    logic [WIN_IDX_W-1:0] trap_free_entry;
    logic                 trap;
    logic [WIN_IDX_W-1:0] trap_entry;
    cause_e               trap_cause;
    logic [XLEN-1:0]      trap_tval;
    logic [VSTART_W-1:0]  trap_vstart;
    logic                 ff_vl;
    logic [WIN_IDX_W-1:0] ff_vl_entry;
    logic [VL_W-1:0]      ff_vl_value;
    logic                 halted;
    logic [WIN_IDX_W-1:0] halted_entry;
    logic                 halted_wrote;
    logic [VSTART_W-1:0]  halted_vstart;
  } unit_evt_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [2:0] sew_bytes_log2(sew_e sew);
    return {1'b0, sew[1:0]};
  endfunction

  // Elements held by one element group
  function automatic logic [2:0] elems_per_eg(sew_e sew);
    case (sew)
      SEW_8:   return 3'd4;
      SEW_16:  return 3'd2;
      default: return 3'd1;
    endcase
  endfunction

  // Registers in a group, at least one
  function automatic logic [3:0] lmul_regs(lmul_e lmul);
    case (lmul)
      LMUL_2:  return 4'd2;
      LMUL_4:  return 4'd4;
      LMUL_8:  return 4'd8;
      default: return 4'd1;
    endcase
  endfunction

  function automatic logic [VL_W-1:0] vlmax(vtype_t vtype);
    logic [VL_W+3:0] elems;
    elems = (VL_W + 4)'(VLENB >> vtype.vsew[1:0]);
    case (vtype.vlmul)
      LMUL_1:  vlmax = elems[VL_W-1:0];
      LMUL_2:  vlmax = VL_W'(elems << 1);
      LMUL_4:  vlmax = VL_W'(elems << 2);
      LMUL_8:  vlmax = VL_W'(elems << 3);
      LMUL_F2: vlmax = VL_W'(elems >> 1);
      LMUL_F4: vlmax = VL_W'(elems >> 2);
      LMUL_F8: vlmax = VL_W'(elems >> 3);
      default: vlmax = '0;
    endcase
  endfunction

endpackage
