// =============================================================================
// chv_permute_pkg.sv : permutation unit step types and helpers
// =============================================================================

package chv_permute_pkg;

  import chv_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned LANES = 4;
  localparam int unsigned STEP_W = 5;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned ELEM_W = ELEM_IDX_W + 1;
  localparam int unsigned OFFSET_W = 10;
  localparam int unsigned COUNT_W = 8;

  // ===========================================================================
  // Instruction kinds and sequencer phases
  // ===========================================================================

  typedef enum logic [3:0] {
    PK_NONE     = 4'd0,
    PK_SCALAR   = 4'd1,
    PK_MOVE     = 4'd2,
    PK_ID       = 4'd3,
    PK_IOTA     = 4'd4,
    PK_SCAN     = 4'd5,
    PK_SLIDE    = 4'd6,
    PK_GATHER_X = 4'd7,
    PK_GATHER_V = 4'd8,
    PK_COMPRESS = 4'd9
  } perm_kind_e;

  typedef enum logic [2:0] {
    PH_MAIN   = 3'd0,
    PH_PRIME  = 3'd1,
    PH_INDEX0 = 3'd2,
    PH_INDEX1 = 3'd3,
    PH_WAIT   = 3'd4,
    PH_ELEM   = 3'd5
  } perm_phase_e;

  // ===========================================================================
  // Instruction held by the read sequencer
  // ===========================================================================

  typedef struct packed {
    logic [WIN_IDX_W-1:0]       entry;
    perm_op_e                   op;
    perm_kind_e                 kind;
    logic [1:0]                 sew_lg;
    logic                       vm;
    logic                       src_vec;
    logic                       read_vs2;
    logic                       merge;
    logic                       fp_box;
    logic                       ei16;
    logic                       restart;
    logic                       no_read;
    logic [EG_W-1:0]            sword;
    logic [VSTART_W-1:0]        vstart;
    logic [VL_W-1:0]            vl;
    logic [VL_W-1:0]            vlmax;
    logic [EG_ADDR_W-1:0]       vs1_lo;
    logic [EG_ADDR_W-1:0]       vs2_lo;
    logic [EG_ADDR_W-1:0]       dst_lo;
    logic [STEP_W-1:0]          last;
    logic [STEP_W-1:0]          src_last;
    logic [OFFSET_W-1:0]        offset;
    logic signed [OFFSET_W-1:0] base;
    logic                       rem_zero;
    logic [2:0]                 shift;
    logic                       gather_ok;
    logic [EG_ADDR_W-1:0]       gather_eg;
    logic [EG_W-1:0]            none_result;
  } perm_instr_t;

  // ===========================================================================
  // Step control, carried from read issue to the result stage
  // ===========================================================================

  typedef struct packed {
    logic [WIN_IDX_W-1:0] entry;
    perm_op_e             op;
    perm_kind_e           kind;
    logic [1:0]           sew_lg;
    logic                 first;
    logic                 last;
    logic                 wr;
    logic                 rd0;
    logic                 rd1;
    logic                 index;
    logic                 index_half;
    logic                 fp_box;
    logic [EG_ADDR_W-1:0] addr;
    logic [EG_W-1:0]      bit_en;
    logic [LANES-1:0]     lanes;
    logic [LANES-1:0]     pick;
    logic [LANES-1:0]     zero;
    logic [LANES-1:0]     scalar_lane;
    logic [2:0]           shift;
    logic [1:0]           lane;
    logic [ELEM_W-1:0]    elem_base;
    logic [STEP_W-1:0]    dst_last;
    logic [EG_W-1:0]      sword;
  } perm_step_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Lane enables to bit enables
  function automatic logic [EG_W-1:0] lane_bits(logic [LANES-1:0] lanes, logic [1:0] sew_lg);
    logic [EG_W-1:0] bits;
    bits = '0;
    for (int unsigned b = 0; b < EG_W; b++) begin
      case (sew_lg)
        2'd0:    bits[b] = lanes[b/8];
        2'd1:    bits[b] = lanes[b/16];
        default: bits[b] = lanes[0];
      endcase
    end
    return bits;
  endfunction

  // Lane j of a word, zero-extended
  function automatic logic [EG_W-1:0] lane_value(logic [EG_W-1:0] word, logic [1:0] lane,
                                                 logic [1:0] sew_lg);
    case (sew_lg)
      2'd0:    return EG_W'(word[{lane, 3'd0}+:8]);
      2'd1:    return EG_W'(word[{lane[0], 4'd0}+:16]);
      default: return word;
    endcase
  endfunction

  function automatic logic [5:0] popcount(logic [EG_W-1:0] bits);
    logic [5:0] count;
    count = '0;
    for (int unsigned b = 0; b < EG_W; b++) begin
      count = count + 6'(bits[b]);
    end
    return count;
  endfunction

  // Index of the lowest set bit, 0 when none is set
  function automatic logic [4:0] lowest_set(logic [EG_W-1:0] bits);
    logic [4:0] index;
    index = '0;
    for (int unsigned b = EG_W; b > 0; b--) begin
      if (bits[b-1]) index = 5'(b - 1);
    end
    return index;
  endfunction

  function automatic logic [2:0] elems_log2(logic [1:0] sew_lg);
    return 3'd2 - {1'b0, sew_lg};
  endfunction

endpackage
