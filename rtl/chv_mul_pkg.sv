// =============================================================================
// chv_mul_pkg.sv : multiplier unit types and helpers
// =============================================================================

package chv_mul_pkg;

  import chv_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned STEP_W = 5;
  localparam int unsigned OUT_DEPTH = 6;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int unsigned ACC_W = 2 * EG_W;
  localparam int unsigned PROD_W = 2 * SLICE_W + 1;
  localparam int unsigned VDQ_DEPTH = 3;
  localparam int unsigned ELEM_W = ELEM_IDX_W + 1;

  // ===========================================================================
  // Instruction, step, beat and write records
  // ===========================================================================

  typedef enum logic [1:0] {
    MKIND_NONE = 2'd0,
    MKIND_MUL  = 2'd1,
    MKIND_WIDE = 2'd2,
    MKIND_DIV  = 2'd3
  } mul_kind_e;

  typedef struct packed {
    logic [WIN_IDX_W-1:0] entry;
    mul_kind_e            kind;
    logic [1:0]           sew_lg;
    logic                 three;
    logic                 vd_mult;
    logic                 sub;
    logic                 high;
    logic                 smul;
    logic                 a_signed;
    logic                 b_signed;
    logic                 div_signed;
    logic                 rem;
    logic                 src1_vec;
    logic                 vm;
    vxrm_e                vxrm;
    logic [EG_W-1:0]      sword;
    logic [VSTART_W-1:0]  vstart;
    logic [VL_W-1:0]      vl;
    logic [EG_ADDR_W-1:0] vs1_lo;
    logic [EG_ADDR_W-1:0] vs2_lo;
    logic [EG_ADDR_W-1:0] dst_lo;
    logic [STEP_W-1:0]    first;
    logic [STEP_W-1:0]    last;
  } mul_instr_t;

  // One source EG worth of work
  typedef struct packed {
    logic [WIN_IDX_W-1:0] entry;
    logic [1:0]           sew_lg;
    logic                 wide;
    logic                 high;
    logic                 smul;
    logic                 sub;
    logic                 a_signed;
    logic                 b_signed;
    vxrm_e                vxrm;
    logic [3:0]           active;
    logic                 wr_lo;
    logic                 wr_hi;
    logic [EG_ADDR_W-1:0] addr;
    logic [ELEM_W-1:0]    elem_base;
    logic [VL_W-1:0]      vl;
    logic                 last;
  } mul_step_t;

  // Read bundle one cycle after its grant
  typedef struct packed {
    logic                valid;
    logic                start;
    logic [RD_SLOTS-1:0] slots;
    logic                div;
    logic                vd_mult;
    logic                three;
    logic                src1_vec;
    logic                div_signed;
    logic                rem;
    logic [EG_W-1:0]     sword;
    mul_step_t           step;
  } mul_arrival_t;

  typedef struct packed {
    logic             valid;
    logic             first;
    logic             last;
    logic [1:0]       pass;
    logic [3:0]       slots;
    logic [ACC_W-1:0] addend;
    mul_step_t        step;
  } mul_beat_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Per-element enables spread over lanes of 8 << lane_lg bits
  function automatic logic [ACC_W-1:0] expand(logic [3:0] active, logic [1:0] lane_lg);
    logic [ACC_W-1:0] bits;
    for (int unsigned k = 0; k < ACC_W; k++) begin
      int unsigned lane;
      lane    = k >> (3 + lane_lg);
      bits[k] = (lane < 4) ? active[lane] : 1'b0;
    end
    return bits;
  endfunction

endpackage
