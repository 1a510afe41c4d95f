// =============================================================================
// chv_fpu_pkg.sv : FP16 unit step types and helpers
// =============================================================================

package chv_fpu_pkg;

  import chv_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned LANES = 2;
  localparam int unsigned STEP_W = 7;
  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned PEND_W = 4;
  localparam int unsigned RED_REGS = 16;
  localparam int unsigned RED_IDX_W = $clog2(RED_REGS);

  localparam logic [15:0] F16_ONE = 16'h3C00;
  localparam logic [15:0] F16_QNAN = 16'h7E00;

  // ===========================================================================
  // Instruction kinds and paths
  // ===========================================================================

  typedef enum logic [2:0] {
    KIND_ELEM   = 3'd0,
    KIND_MACC   = 3'd1,
    KIND_MASK   = 3'd2,
    KIND_WIDEN  = 3'd3,
    KIND_NARROW = 3'd4,
    KIND_RED    = 3'd5,
    KIND_NONE   = 3'd6
  } fpu_kind_e;

  typedef enum logic [1:0] {
    PATH_FMA = 2'd0,
    PATH_CMP = 2'd1,
    PATH_CVT = 2'd2
  } fpu_path_e;

  // Element sizes as log2 of the byte count, with 3 for a mask bit
  typedef enum logic [1:0] {
    SIZE_8   = 2'd0,
    SIZE_16  = 2'd1,
    SIZE_32  = 2'd2,
    SIZE_BIT = 2'd3
  } fpu_size_e;

  // ===========================================================================
  // Instruction held by the read sequencer
  // ===========================================================================

  typedef struct packed {
    logic [WIN_IDX_W-1:0] entry;
    fpu_op_e              op;
    fpu_kind_e            kind;
    fpu_path_e            path;
    frm_e                 rm;
    logic                 vm;
    logic                 src1_vec;
    logic [15:0]          scalar;
    logic [VSTART_W-1:0]  vstart;
    logic [VL_W-1:0]      vl;
    logic [EG_ADDR_W-1:0] vs1_lo;
    logic [EG_ADDR_W-1:0] vs2_lo;
    logic [EG_ADDR_W-1:0] dst_lo;
    logic                 elem_lg;
    logic                 vs2_shift;
    logic [2:0]           dst_shift;
    fpu_size_e            src_size;
    fpu_size_e            dst_size;
    logic [STEP_W-1:0]    first;
    logic [STEP_W-1:0]    last;
  } fpu_instr_t;

  // Step in the operand stage
  typedef struct packed {
    logic [WIN_IDX_W-1:0]             entry;
    fpu_op_e                          op;
    fpu_kind_e                        kind;
    fpu_path_e                        path;
    frm_e                             rm;
    logic                             src1_vec;
    logic [15:0]                      scalar;
    logic                             half;
    logic                             preload;
    logic                             vd_first;
    logic                             vd_next;
    logic                             red_first;
    logic                             red_last;
    logic [LANES-1:0]                 active;
    logic [LANES-1:0][ELEM_IDX_W-1:0] elem;
    logic [LANES-1:0][1:0]            src_byte;
    logic [LANES-1:0][4:0]            dst_pos;
    fpu_size_e                        src_size;
    fpu_size_e                        dst_size;
    logic [SLOT_W-1:0]                slot;
  } fpu_step_t;

  // Tag carried by an element through a lane
  typedef struct packed {
    logic                 to_red;
    logic [RED_IDX_W-1:0] red_dst;
    logic [SLOT_W-1:0]    slot;
    logic [4:0]           pos;
    fpu_size_e            size;
  } fpu_tag_t;

  // Write-back slot
  typedef struct packed {
    logic                 valid;
    logic                 wr;
    logic                 done;
    logic                 closed;
    logic [PEND_W-1:0]    pending;
    logic [WIN_IDX_W-1:0] entry;
    logic [EG_ADDR_W-1:0] addr;
    logic [EG_W-1:0]      data;
    logic [EG_W-1:0]      bit_en;
    logic [4:0]           fflags;
  } fpu_slot_t;

  // ===========================================================================
  // Dispatch decode
  // ===========================================================================

  // The uop carries fields of other units.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fpu_instr_t fpu_decode(uop_t uop, logic [WIN_IDX_W-1:0] entry);
    fpu_instr_t            instr;
    fpu_op_e               op;
    logic                  none;
    logic       [VL_W-1:0] vl_minus;

    op       = fpu_op_e'(uop.op);
    none     = uop.vl <= VL_W'(uop.vstart);
    vl_minus = uop.vl - VL_W'(1'b1);

    instr          = '0;
    instr.entry    = entry;
    instr.op       = op;
    instr.rm       = uop.frm;
    instr.vm       = uop.vm;
    instr.src1_vec = (uop.src1_kind == SRC_VEC) && uop.src[OPND_VS1].valid;
    instr.scalar   = uop.scalar[15:0];
    instr.vstart   = uop.vstart;
    instr.vl       = uop.vl;
    instr.vs1_lo   = uop.src[OPND_VS1].lo;
    instr.vs2_lo   = uop.src[OPND_VS2].lo;
    instr.dst_lo   = uop.dst.lo;
    instr.elem_lg  = 1'b1;
    instr.src_size = SIZE_16;
    instr.dst_size = SIZE_16;

    // Kind and path
    if (op inside {FPU_REDOSUM, FPU_REDUSUM, FPU_REDMIN, FPU_REDMAX}) begin
      instr.kind = KIND_RED;
    end else if (op inside {FPU_MACC, FPU_NMACC, FPU_MSAC, FPU_NMSAC,
                            FPU_MADD, FPU_NMADD, FPU_MSUB, FPU_NMSUB}) begin
      instr.kind = KIND_MACC;
    end else if (uop.mask_dst) begin
      instr.kind      = KIND_MASK;
      instr.dst_size  = SIZE_BIT;
      instr.dst_shift = 3'd4;
    end else if (op inside {FPU_WCVT_F_F, FPU_WCVT_XU_F, FPU_WCVT_X_F, FPU_WCVT_RTZ_XU_F,
                            FPU_WCVT_RTZ_X_F}) begin
      instr.kind      = KIND_WIDEN;
      instr.elem_lg   = 1'b0;
      instr.vs2_shift = 1'b1;
      instr.dst_size  = SIZE_32;
    end else if (op inside {FPU_WCVT_F_XU, FPU_WCVT_F_X}) begin
      instr.kind      = KIND_WIDEN;
      instr.vs2_shift = 1'b1;
      instr.src_size  = SIZE_8;
    end else if (op inside {FPU_NCVT_F_F, FPU_NCVT_ROD_F_F, FPU_NCVT_F_XU, FPU_NCVT_F_X}) begin
      instr.kind      = KIND_NARROW;
      instr.elem_lg   = 1'b0;
      instr.dst_shift = 3'd1;
      instr.src_size  = SIZE_32;
    end else if (op inside {FPU_NCVT_XU_F, FPU_NCVT_X_F, FPU_NCVT_RTZ_XU_F, FPU_NCVT_RTZ_X_F}) begin
      instr.kind      = KIND_NARROW;
      instr.dst_shift = 3'd1;
      instr.dst_size  = SIZE_8;
    end else begin
      instr.kind = KIND_ELEM;
    end
    if (none) begin
      instr.kind = KIND_NONE;
    end

    if (op inside {FPU_ADD, FPU_SUB, FPU_RSUB, FPU_MUL, FPU_MACC, FPU_NMACC, FPU_MSAC, FPU_NMSAC,
                   FPU_MADD, FPU_NMADD, FPU_MSUB, FPU_NMSUB}) begin
      instr.path = PATH_FMA;
    end else if (op inside {FPU_MIN, FPU_MAX, FPU_SGNJ, FPU_SGNJN, FPU_SGNJX, FPU_MFEQ, FPU_MFNE,
                            FPU_MFLT, FPU_MFLE, FPU_MFGT, FPU_MFGE, FPU_CLASS}) begin
      instr.path = PATH_CMP;
    end else begin
      instr.path = PATH_CVT;
    end

    // Step range
    instr.first = (instr.kind == KIND_RED) ? '0 : STEP_W'(uop.vstart >> instr.elem_lg);
    instr.last  = STEP_W'(vl_minus >> instr.elem_lg);
    return instr;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [EG_W-1:0] size_mask(fpu_size_e size);
    case (size)
      SIZE_8:  return 32'h0000_00FF;
      SIZE_16: return 32'h0000_FFFF;
      SIZE_32: return 32'hFFFF_FFFF;
      default: return 32'h0000_0001;
    endcase
  endfunction

  function automatic logic is_nan16(logic [14:0] magnitude);
    return (magnitude[14:10] == 5'h1F) && (magnitude[9:0] != '0);
  endfunction

  function automatic logic is_snan16(logic [14:0] magnitude);
    return is_nan16(magnitude) && !magnitude[9];
  endfunction

  // Round-up decision from the kept LSB, guard, sticky and sign
  function automatic logic round_up(frm_e rm, logic sign, logic lsb, logic guard, logic sticky);
    case (rm)
      FRM_RNE: return guard & (sticky | lsb);
      FRM_RDN: return sign & (guard | sticky);
      FRM_RUP: return !sign & (guard | sticky);
      FRM_RMM: return guard;
      default: return 1'b0;
    endcase
  endfunction

  // Overflowed result: infinity or the largest finite value
  function automatic logic [15:0] overflow16(frm_e rm, logic sign);
    logic to_inf;
    case (rm)
      FRM_RNE, FRM_RMM: to_inf = 1'b1;
      FRM_RDN:          to_inf = sign;
      FRM_RUP:          to_inf = !sign;
      default:          to_inf = 1'b0;
    endcase
    return to_inf ? {sign, 15'h7C00} : {sign, 15'h7BFF};
  endfunction

  // ===========================================================================
  // Pipe operands
  // ===========================================================================

  typedef struct packed {
    logic [15:0] x;
    logic [15:0] y;
    logic [15:0] z;
    logic        neg_prod;
    logic        neg_add;
    logic        mul_only;
  } fma_in_t;

  function automatic fma_in_t fma_operands(fpu_op_e op, logic [15:0] a, logic [15:0] b,
                                           logic [15:0] c);
    fma_in_t f;
    f = '0;
    case (op)
      FPU_ADD:   f = '{x: a, y: F16_ONE, z: b, neg_prod: 1'b0, neg_add: 1'b0, mul_only: 1'b0};
      FPU_SUB:   f = '{x: a, y: F16_ONE, z: b, neg_prod: 1'b0, neg_add: 1'b1, mul_only: 1'b0};
      FPU_RSUB:  f = '{x: a, y: F16_ONE, z: b, neg_prod: 1'b1, neg_add: 1'b0, mul_only: 1'b0};
      FPU_MUL:   f = '{x: a, y: b, z: 16'h0000, neg_prod: 1'b0, neg_add: 1'b0, mul_only: 1'b1};
      FPU_MACC:  f = '{x: b, y: a, z: c, neg_prod: 1'b0, neg_add: 1'b0, mul_only: 1'b0};
      FPU_NMACC: f = '{x: b, y: a, z: c, neg_prod: 1'b1, neg_add: 1'b1, mul_only: 1'b0};
      FPU_MSAC:  f = '{x: b, y: a, z: c, neg_prod: 1'b0, neg_add: 1'b1, mul_only: 1'b0};
      FPU_NMSAC: f = '{x: b, y: a, z: c, neg_prod: 1'b1, neg_add: 1'b0, mul_only: 1'b0};
      FPU_MADD:  f = '{x: b, y: c, z: a, neg_prod: 1'b0, neg_add: 1'b0, mul_only: 1'b0};
      FPU_NMADD: f = '{x: b, y: c, z: a, neg_prod: 1'b1, neg_add: 1'b1, mul_only: 1'b0};
      FPU_MSUB:  f = '{x: b, y: c, z: a, neg_prod: 1'b0, neg_add: 1'b1, mul_only: 1'b0};
      FPU_NMSUB: f = '{x: b, y: c, z: a, neg_prod: 1'b1, neg_add: 1'b0, mul_only: 1'b0};
      default:   f = '{x: a, y: F16_ONE, z: b, neg_prod: 1'b0, neg_add: 1'b0, mul_only: 1'b0};
    endcase
    return f;
  endfunction

  // ===========================================================================
  // Read steps
  // ===========================================================================

  // The step helpers take the whole instruction record and use a few fields
  /* verilator lint_off UNUSEDSIGNAL */

  // A multiply-add with a scalar operand has no vs1 to read, so its first
  // step takes the first accumulator EG in slot 0 and needs no preload step.
  // The sequencer ignores the slot 0 pointer because the vs1 range is empty.
  function automatic logic macc_scalar(fpu_instr_t instr);
    return (instr.kind == KIND_MACC) && !instr.src1_vec;
  endfunction

  // Read bundle of one step, valid when the hazard limits allow it
  function automatic vrf_rd_req_t step_read(fpu_instr_t instr, logic [STEP_W-1:0] step,
                                            logic preload,
                                            logic [NUM_SRC-1:0][EG_LIMIT_W-1:0] limit);
    vrf_rd_req_t                req;
    logic                       vs1;
    logic                       vd_first;
    logic                       vd_next;
    logic        [ELEM_IDX_W:0] elem_base;

    elem_base = (ELEM_IDX_W + 1)'(step) << instr.elem_lg;
    vs1       = !preload && ((instr.kind == KIND_RED) ? (step == instr.first) : instr.src1_vec);
    vd_first  = macc_scalar(instr) && (step == instr.first);
    vd_next   = (instr.kind == KIND_MACC) && (preload || (step != instr.last));

    req               = '0;
    req.entry         = instr.entry;
    req.slot_valid[0] = vs1 || vd_first;
    req.slot_valid[1] = !preload;
    req.slot_valid[2] = vd_next;
    req.addr[1]       = instr.vs2_lo + EG_ADDR_W'(step >> instr.vs2_shift);
    req.addr[2]       = instr.dst_lo + EG_ADDR_W'(step) + EG_ADDR_W'(!preload);
    if (vd_first) begin
      req.addr[0] = instr.dst_lo + EG_ADDR_W'(step);
    end else if (instr.kind == KIND_RED) begin
      req.addr[0] = instr.vs1_lo;
    end else begin
      req.addr[0] = instr.vs1_lo + EG_ADDR_W'(step);
    end

    req.valid = 1'b1;
    if (!preload && ({1'b0, req.addr[1]} >= limit[OPND_VS2])) begin
      req.valid = 1'b0;
    end
    if (vs1 && ({1'b0, req.addr[0]} >= limit[OPND_VS1])) begin
      req.valid = 1'b0;
    end
    if (vd_first && ({1'b0, req.addr[0]} >= limit[OPND_VS3])) begin
      req.valid = 1'b0;
    end
    if (vd_next && ({1'b0, req.addr[2]} >= limit[OPND_VS3])) begin
      req.valid = 1'b0;
    end
    if (!preload && !instr.vm && (EG_LIMIT_W'(elem_base >> 5) >= limit[OPND_VM])) begin
      req.valid = 1'b0;
    end
    return req;
  endfunction

  // A step that starts a destination group needs a new write-back slot
  function automatic logic opens_group(fpu_instr_t instr, logic [STEP_W-1:0] step);
    case (instr.kind)
      KIND_NARROW: return !step[0] || (step == instr.first);
      KIND_MASK:   return (step[3:0] == 4'd0) || (step == instr.first);
      default:     return 1'b1;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
