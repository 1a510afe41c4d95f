// =============================================================================
// chv_decode_pkg.sv : opcode table rows and instruction kinds
// =============================================================================

package chv_decode_pkg;

  import chv_pkg::*;

  // Operand layout of an instruction
  typedef enum logic [5:0] {
    KIND_NONE,
    KIND_VVV,
    KIND_MACC,
    KIND_CMP,
    KIND_CARRY,
    KIND_MCARRY,
    KIND_WIDE,
    KIND_WIDEW,
    KIND_WMACC,
    KIND_NARROW,
    KIND_RED,
    KIND_WRED,
    KIND_MLOGIC,
    KIND_EXT2,
    KIND_EXT4,
    KIND_MV_X_S,
    KIND_MV_S_X,
    KIND_CPOP,
    KIND_MSBF,
    KIND_IOTA,
    KIND_ID,
    KIND_SLIDEUP,
    KIND_SLIDEDN,
    KIND_GATHER,
    KIND_GATHER16,
    KIND_COMPRESS,
    KIND_MERGE,
    KIND_MVNR,
    KIND_UNARY,
    KIND_WUNARY,
    KIND_NUNARY,
    KIND_LOAD,
    KIND_STORE,
    KIND_LOAD_IDX,
    KIND_STORE_IDX,
    KIND_LOAD_WHOLE,
    KIND_STORE_WHOLE,
    KIND_LOAD_MASK,
    KIND_STORE_MASK
  } kind_e;

  // Operand forms, one bit each for .vv, .vx/.vf and .vi
  localparam logic [2:0] FORMS_V = 3'b001;
  localparam logic [2:0] FORMS_X = 3'b010;
  localparam logic [2:0] FORMS_I = 3'b100;
  localparam logic [2:0] FORMS_VX = 3'b011;
  localparam logic [2:0] FORMS_XI = 3'b110;
  localparam logic [2:0] FORMS_VXI = 3'b111;

  typedef struct packed {
    logic [2:0]      forms;
    unit_e           unit;
    logic [OP_W-1:0] op;
    kind_e           kind;
  } row_t;

  localparam row_t ROW_NONE = '{forms: 3'b000, unit: UNIT_NONE, op: '0, kind: KIND_NONE};

  function automatic row_t make_row(logic [2:0] forms, unit_e unit, logic [OP_W-1:0] op,
                                    kind_e kind);
    return '{forms: forms, unit: unit, op: op, kind: kind};
  endfunction

endpackage
