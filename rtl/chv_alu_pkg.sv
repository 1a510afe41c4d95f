// =============================================================================
// chv_alu_pkg.sv : integer unit step types and helpers
// =============================================================================

package chv_alu_pkg;

  import chv_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned LANES = 4;
  localparam int unsigned STEP_W = 7;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  // ===========================================================================
  // Step kinds
  // ===========================================================================

  typedef enum logic [2:0] {
    KIND_ELEM   = 3'd0,
    KIND_NARROW = 3'd1,
    KIND_MASK   = 3'd2,
    KIND_MLOGIC = 3'd3,
    KIND_RED    = 3'd4,
    KIND_NONE   = 3'd5
  } alu_kind_e;

  // ===========================================================================
  // Step control, carried from read issue to write-back
  // ===========================================================================

  typedef struct packed {
    logic [WIN_IDX_W-1:0] entry;
    alu_op_e              op;
    alu_kind_e            kind;
    logic [1:0]           ow;
    logic [1:0]           src_lg;
    vxrm_e                vxrm;
    logic [1:0]           part;
    logic [EG_W-1:0]      active;
    logic [LANES-1:0]     cin;
    logic [EG_W-1:0]      sword;
    logic                 src1_vec;
    logic                 a_half;
    logic                 b_half;
    logic                 sext;
    logic [1:0]           ext;
    logic [EG_ADDR_W-1:0] addr;
    logic [4:0]           bitpos;
    logic                 grp_first;
    logic                 grp_last;
    logic                 done;
    logic [1:0]           red_phase;
    logic                 two_beats;
  } alu_step_t;

  // Instruction held by the read sequencer
  typedef struct packed {
    logic [WIN_IDX_W-1:0] entry;
    alu_op_e              op;
    alu_kind_e            kind;
    logic [1:0]           ow;
    logic [1:0]           src_lg;
    vxrm_e                vxrm;
    logic                 vm;
    logic                 carry_in;
    logic                 src1_vec;
    logic                 a_half;
    logic                 b_half;
    logic                 sext;
    logic [1:0]           ext;
    logic [EG_W-1:0]      sword;
    logic [VSTART_W-1:0]  vstart;
    logic [VL_W-1:0]      vl;
    logic [EG_ADDR_W-1:0] vs1_lo;
    logic [EG_ADDR_W-1:0] vs2_lo;
    logic [EG_ADDR_W-1:0] dst_lo;
    logic [1:0]           vs1_shift;
    logic [1:0]           vs2_shift;
    logic [2:0]           dst_shift;
    logic [STEP_W-1:0]    first;
    logic [STEP_W-1:0]    last;
  } alu_instr_t;

  // Slice and shifter controls of one operation
  typedef struct packed {
    logic fn_and;
    logic fn_or;
    logic fn_xor;
    logic inv_y;
    logic inv_out;
    logic swap;
    logic left;
    logic arith;
  } alu_ctl_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Extend the elements of a half word to twice their width
  function automatic logic [EG_W-1:0] widen_half(logic [15:0] half_word, logic [1:0] src_lg,
                                                 logic sext);
    logic [EG_W-1:0] wide;
    if (src_lg == 2'd0) begin
      wide[15:0]  = {{8{sext & half_word[7]}}, half_word[7:0]};
      wide[31:16] = {{8{sext & half_word[15]}}, half_word[15:8]};
    end else begin
      wide = {{16{sext & half_word[15]}}, half_word};
    end
    return wide;
  endfunction

  // Element width mask for ow = log2 bytes
  function automatic logic [EG_W-1:0] lane_mask(logic [1:0] ow);
    case (ow)
      2'd0:    return 32'h0000_00FF;
      2'd1:    return 32'h0000_FFFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  // Expand one bit per lane to the lane's bits
  function automatic logic [EG_W-1:0] expand_lanes(logic [LANES-1:0] bits, logic [1:0] ow);
    logic [EG_W-1:0] word;
    for (int unsigned p = 0; p < EG_BYTES; p++) begin
      word[p*8+:8] = {8{bits[p>>ow]}};
    end
    return word;
  endfunction

  // Byte position bits inside an element
  function automatic logic [1:0] elem_low_mask(logic [1:0] ow);
    case (ow)
      2'd0:    return 2'b00;
      2'd1:    return 2'b01;
      default: return 2'b11;
    endcase
  endfunction

  // Lowest and highest byte of an element lane, clipped to the EG for the
  // lanes that hold no element at this width
  function automatic logic [1:0] lane_low_byte(logic [1:0] lane, logic [1:0] ow);
    logic [4:0] low;
    low = {3'd0, lane} << ow;
    return (low > 5'(EG_BYTES - 1)) ? 2'(EG_BYTES - 1) : low[1:0];
  endfunction

  function automatic logic [1:0] lane_top_byte(logic [1:0] lane, logic [1:0] ow);
    logic [4:0] top;
    top = (({3'd0, lane} + 5'd1) << ow) - 5'd1;
    return (top > 5'(EG_BYTES - 1)) ? 2'(EG_BYTES - 1) : top[1:0];
  endfunction

  function automatic logic is_narrowing(alu_op_e op);
    return op inside {ALU_NSRL, ALU_NSRA, ALU_NCLIPU, ALU_NCLIP};
  endfunction

  function automatic logic is_mask_logic(alu_op_e op);
    return op inside {ALU_MAND, ALU_MNAND, ALU_MANDN, ALU_MXOR, ALU_MOR, ALU_MNOR, ALU_MORN,
                      ALU_MXNOR};
  endfunction

  function automatic logic is_reduction(alu_op_e op);
    return op inside {ALU_REDSUM, ALU_REDAND, ALU_REDOR, ALU_REDXOR, ALU_REDMINU, ALU_REDMIN,
                      ALU_REDMAXU, ALU_REDMAX, ALU_WREDSUMU, ALU_WREDSUM};
  endfunction

  function automatic logic is_signed_ext(alu_op_e op);
    return op inside {ALU_WADD, ALU_WSUB, ALU_WREDSUM, ALU_SEXT};
  endfunction

  function automatic alu_ctl_t alu_ctl(alu_op_e op);
    alu_ctl_t ctl;
    ctl = '0;
    ctl.fn_and = op inside {ALU_AND, ALU_MAND, ALU_MNAND, ALU_MANDN};
    ctl.fn_or = op inside {ALU_OR, ALU_MOR, ALU_MNOR, ALU_MORN, ALU_ZEXT, ALU_SEXT};
    ctl.fn_xor = op inside {ALU_XOR, ALU_MXOR, ALU_MXNOR};
    ctl.inv_y   = op inside {ALU_SUB, ALU_RSUB, ALU_SBC, ALU_MSBC, ALU_MSEQ, ALU_MSNE, ALU_MSLTU,
                             ALU_MSLT, ALU_MSLEU, ALU_MSLE, ALU_MSGTU, ALU_MSGT, ALU_MINU,
                             ALU_MIN, ALU_MAXU, ALU_MAX, ALU_SSUBU, ALU_SSUB, ALU_ASUBU,
                             ALU_ASUB, ALU_WSUBU, ALU_WSUB, ALU_MANDN, ALU_MORN};
    ctl.inv_out = op inside {ALU_MNAND, ALU_MNOR, ALU_MXNOR};
    ctl.swap = op == ALU_RSUB;
    ctl.left = op == ALU_SLL;
    ctl.arith = op inside {ALU_SRA, ALU_SSRA, ALU_NSRA, ALU_NCLIP};
    return ctl;
  endfunction

endpackage
