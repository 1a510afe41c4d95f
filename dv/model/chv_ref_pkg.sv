// =============================================================================
// chv_ref_pkg.sv : transaction-level vector unit reference model
// =============================================================================

// Element values are held in wide integers and truncated on write, and the
// binary16 helpers take whole encodings of which they read only some fields.
/* verilator lint_off UNUSEDSIGNAL */
package chv_ref_pkg;

  // ===========================================================================
  // Architecture constants
  // ===========================================================================

  localparam int unsigned REF_VLEN       = 128;
  localparam int unsigned REF_VLENB      = REF_VLEN / 8;
  localparam int unsigned REF_ELEN       = 32;
  localparam int unsigned REF_VSTART_MAX = REF_VLEN - 1;

  localparam int unsigned CAUSE_ILLEGAL        = 2;
  localparam int unsigned CAUSE_LOAD_MISALIGN  = 4;
  localparam int unsigned CAUSE_LOAD_FAULT     = 5;
  localparam int unsigned CAUSE_STORE_MISALIGN = 6;
  localparam int unsigned CAUSE_STORE_FAULT    = 7;

  localparam bit [6:0] OPCODE_LOAD_FP  = 7'b0000111;
  localparam bit [6:0] OPCODE_STORE_FP = 7'b0100111;
  localparam bit [6:0] OPCODE_OP_V     = 7'b1010111;
  localparam bit [6:0] OPCODE_SYSTEM   = 7'b1110011;

  // ===========================================================================
  // Outcome of one instruction
  // ===========================================================================

  typedef struct {
    bit          trap;
    int unsigned cause;
    bit [31:0]   tval;
    int unsigned vstart;
    bit [31:0]   result;
    bit          has_result;
  } chv_ref_outcome_t;

  // ===========================================================================
  // Decoded operation
  // ===========================================================================

  typedef enum int {
    GROUP_NONE,
    GROUP_CONFIG,
    GROUP_CSR,
    GROUP_ALU,
    GROUP_MUL,
    GROUP_FPU,
    GROUP_PERM,
    GROUP_LSU
  } ref_group_e;

  typedef enum int {
    OP_NONE,
    OP_ADD, OP_SUB, OP_RSUB,
    OP_ADC, OP_SBC, OP_MADC, OP_MSBC,
    OP_AND, OP_OR, OP_XOR,
    OP_SLL, OP_SRL, OP_SRA,
    OP_NSRL, OP_NSRA,
    OP_MSEQ, OP_MSNE, OP_MSLTU, OP_MSLT, OP_MSLEU, OP_MSLE, OP_MSGTU, OP_MSGT,
    OP_MINU, OP_MIN, OP_MAXU, OP_MAX,
    OP_SADDU, OP_SADD, OP_SSUBU, OP_SSUB,
    OP_AADDU, OP_AADD, OP_ASUBU, OP_ASUB,
    OP_SSRL, OP_SSRA,
    OP_NCLIPU, OP_NCLIP,
    OP_WADDU, OP_WADD, OP_WSUBU, OP_WSUB,
    OP_WADDU_W, OP_WADD_W, OP_WSUBU_W, OP_WSUB_W,
    OP_ZEXT, OP_SEXT,
    OP_MAND, OP_MNAND, OP_MANDN, OP_MXOR, OP_MOR, OP_MNOR, OP_MORN, OP_MXNOR,
    OP_REDSUM, OP_REDAND, OP_REDOR, OP_REDXOR,
    OP_REDMINU, OP_REDMIN, OP_REDMAXU, OP_REDMAX,
    OP_WREDSUMU, OP_WREDSUM,
    OP_MUL, OP_MULH, OP_MULHU, OP_MULHSU,
    OP_MACC, OP_NMSAC, OP_MADD, OP_NMSUB,
    OP_WMUL, OP_WMULU, OP_WMULSU,
    OP_WMACC, OP_WMACCU, OP_WMACCSU, OP_WMACCUS,
    OP_SMUL,
    OP_DIVU, OP_DIV, OP_REMU, OP_REM,
    OP_SLIDEUP, OP_SLIDEDOWN, OP_SLIDE1UP, OP_SLIDE1DOWN,
    OP_RGATHER, OP_RGATHEREI16, OP_COMPRESS,
    OP_MERGE, OP_MV, OP_MV_X_S, OP_MV_S_X, OP_MVNR,
    OP_CPOP, OP_FIRST, OP_MSBF, OP_MSIF, OP_MSOF, OP_IOTA, OP_ID,
    OP_FADD, OP_FSUB, OP_FRSUB, OP_FMUL,
    OP_FMACC, OP_FNMACC, OP_FMSAC, OP_FNMSAC,
    OP_FMADD, OP_FNMADD, OP_FMSUB, OP_FNMSUB,
    OP_FMIN, OP_FMAX, OP_FSGNJ, OP_FSGNJN, OP_FSGNJX,
    OP_MFEQ, OP_MFNE, OP_MFLT, OP_MFLE, OP_MFGT, OP_MFGE,
    OP_FCLASS,
    OP_FREDOSUM, OP_FREDUSUM, OP_FREDMIN, OP_FREDMAX,
    OP_FCVT_XU_F, OP_FCVT_X_F, OP_FCVT_F_XU, OP_FCVT_F_X,
    OP_FCVT_RTZ_XU_F, OP_FCVT_RTZ_X_F,
    OP_FWCVT_F_F, OP_FWCVT_XU_F, OP_FWCVT_X_F, OP_FWCVT_F_XU, OP_FWCVT_F_X,
    OP_FWCVT_RTZ_XU_F, OP_FWCVT_RTZ_X_F,
    OP_FNCVT_F_F, OP_FNCVT_ROD_F_F, OP_FNCVT_XU_F, OP_FNCVT_X_F,
    OP_FNCVT_F_XU, OP_FNCVT_F_X, OP_FNCVT_RTZ_XU_F, OP_FNCVT_RTZ_X_F,
    OP_SETVL,
    OP_CSR,
    OP_LOAD, OP_STORE
  } ref_op_e;

  // Register-group shape, which selects the legality checks and element loop
  typedef enum int {
    SHAPE_NONE,
    SHAPE_SINGLE,
    SHAPE_CARRY,
    SHAPE_MASK_OUT,
    SHAPE_WIDE,
    SHAPE_WIDE_W,
    SHAPE_NARROW,
    SHAPE_EXTEND,
    SHAPE_MASK_LOGIC,
    SHAPE_REDUCE,
    SHAPE_REDUCE_WIDE,
    SHAPE_PERM
  } ref_shape_e;

  typedef enum int {
    SRC_VECTOR,
    SRC_SCALAR,
    SRC_SIMM,
    SRC_UIMM,
    SRC_FLOAT
  } ref_src_e;

  typedef enum int {
    MODE_UNIT,
    MODE_UNIT_FF,
    MODE_STRIDED,
    MODE_INDEXED,
    MODE_WHOLE,
    MODE_MASK
  } ref_mode_e;

  typedef struct {
    bit          known;
    ref_group_e  group;
    ref_op_e     op;
    ref_shape_e  shape;
    ref_src_e    src;
    int unsigned extend_factor;
    ref_mode_e   mode;
    int unsigned eew;
    int unsigned fields;
    bit          unary;
    bit          floating;
    bit          frm_free;
    int          float_sew;
  } ref_decoded_t;

  `include "chv_mem_image.svh"
  `include "chv_ref_fp16.svh"
  `include "chv_ref_model.svh"
  `include "chv_ref_decode.svh"
  `include "chv_ref_arith.svh"
  `include "chv_ref_lsu.svh"
  `include "chv_ref_fpu.svh"
  `include "chv_ref_perm.svh"

endpackage
/* verilator lint_on UNUSEDSIGNAL */
