// =============================================================================
// chv_decode_table.sv : vector opcode tables and operand layouts
// =============================================================================

module chv_decode_table
  import chv_pkg::*;
  import chv_decode_pkg::*;
(
  // The vd field plays no part in the tables
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic        [    31:0] i_instr,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                   o_known,
  output unit_e                  o_unit,
  output logic        [OP_W-1:0] o_op,
  output logic                   o_vd_used,
  output logic                   o_vd_single,
  output logic                   o_vd_fixed,
  output logic                   o_vd_mask,
  output logic                   o_vd_relative,
  output logic signed [     3:0] o_vd_eew_log2,
  output logic                   o_vd_whole,
  output logic                   o_vs1_used,
  output logic                   o_vs1_single,
  output logic                   o_vs1_fixed,
  output logic                   o_vs1_mask,
  output logic                   o_vs1_relative,
  output logic signed [     3:0] o_vs1_eew_log2,
  output logic                   o_vs1_whole,
  output logic                   o_vs2_used,
  output logic                   o_vs2_single,
  output logic                   o_vs2_fixed,
  output logic                   o_vs2_mask,
  output logic                   o_vs2_relative,
  output logic signed [     3:0] o_vs2_eew_log2,
  output logic                   o_vs2_whole,
  output logic        [     1:0] o_nregs_log2,
  output logic                   o_vd_written,
  output logic                   o_vd_read,
  output logic                   o_mask_dst,
  output logic                   o_scalar_dst,
  output logic                   o_wide_dst,
  output logic                   o_wide_src2,
  output logic        [     1:0] o_ext_factor,
  output logic                   o_carry,
  output logic                   o_carry_in,
  output logic                   o_reduction,
  output logic                   o_vm_whole,
  output logic                   o_needs_vstart0,
  output logic                   o_no_overlap,
  output logic                   o_v0_strict,
  output logic                   o_vm_must_set,
  output logic                   o_vm_must_clear,
  output logic                   o_vtype_free,
  output logic                   o_move_whole,
  output logic                   o_uimm,
  output logic                   o_fp,
  output logic                   o_fp_sew8,
  output logic                   o_fp_frm,
  output logic                   o_mem,
  output logic                   o_store,
  output logic                   o_fault_first,
  output logic        [     3:0] o_mem_nregs,
  output sew_e                   o_mem_eew
);

  // ===========================================================================
  // Shape helpers
  // ===========================================================================

  // One operand register group. A relative EEW is an offset from SEW.
  typedef struct packed {
    logic              used;
    logic              single;
    logic              fixed;
    logic              mask;
    logic              relative;
    logic signed [3:0] eew_log2;
    logic              whole;
  } shape_t;

  localparam shape_t SHAPE_NONE = '0;

  function automatic shape_t sew_shape(logic signed [3:0] offset);
    shape_t shape;
    shape          = SHAPE_NONE;
    shape.used     = 1'b1;
    shape.relative = 1'b1;
    shape.eew_log2 = offset;
    return shape;
  endfunction

  function automatic shape_t eew_shape(logic signed [3:0] eew_log2);
    shape_t shape;
    shape          = SHAPE_NONE;
    shape.used     = 1'b1;
    shape.eew_log2 = eew_log2;
    return shape;
  endfunction

  function automatic shape_t elem_shape(logic signed [3:0] offset);
    shape_t shape;
    shape        = sew_shape(offset);
    shape.single = 1'b1;
    return shape;
  endfunction

  function automatic shape_t mask_shape();
    shape_t shape;
    shape        = SHAPE_NONE;
    shape.used   = 1'b1;
    shape.single = 1'b1;
    shape.mask   = 1'b1;
    return shape;
  endfunction

  function automatic shape_t nregs_shape(logic signed [3:0] eew_log2);
    shape_t shape;
    shape       = eew_shape(eew_log2);
    shape.fixed = 1'b1;
    return shape;
  endfunction

  function automatic shape_t set_whole(shape_t shape);
    shape_t result;
    result       = shape;
    result.whole = 1'b1;
    return result;
  endfunction

  // ===========================================================================
  // Opcode tables
  // ===========================================================================

  unit_e                  unit;
  logic        [OP_W-1:0] op;
  kind_e                  kind;
  logic                   known;
  logic                   is_vv;
  logic                   is_opf;
  logic                   is_mem;
  logic                   is_store;
  logic                   mem_whole;
  logic signed [     3:0] mem_eew_log2;
  logic        [     1:0] mem_nregs_log2;

  chv_decode_rows u_rows (
    .i_instr         (i_instr),
    .o_unit          (unit),
    .o_op            (op),
    .o_kind          (kind),
    .o_known         (known),
    .o_is_vv         (is_vv),
    .o_is_opf        (is_opf),
    .o_is_mem        (is_mem),
    .o_is_store      (is_store),
    .o_mem_whole     (mem_whole),
    .o_mem_eew_log2  (mem_eew_log2),
    .o_mem_nregs_log2(mem_nregs_log2)
  );

  // ===========================================================================
  // Instruction fields
  // ===========================================================================

  logic [5:0] funct6;
  logic       vm_bit;
  logic [4:0] vs1_field;
  logic [4:0] vs2_field;

  assign vs1_field = i_instr[19:15];
  assign vs2_field = i_instr[24:20];
  assign vm_bit    = i_instr[25];
  assign funct6    = i_instr[31:26];

  // ===========================================================================
  // Operand shapes
  // ===========================================================================

  shape_t vd_shape;
  shape_t vs1_shape;
  shape_t vs2_shape;

  always_comb begin : shape_table
    vd_shape  = sew_shape(4'sd0);
    vs2_shape = sew_shape(4'sd0);
    vs1_shape = is_vv ? sew_shape(4'sd0) : SHAPE_NONE;
    case (kind)
      KIND_NONE: begin
        vd_shape  = SHAPE_NONE;
        vs2_shape = SHAPE_NONE;
        vs1_shape = SHAPE_NONE;
      end
      KIND_CMP, KIND_MCARRY:      vd_shape = mask_shape();
      KIND_WIDE, KIND_WMACC:      vd_shape = sew_shape(4'sd1);
      KIND_WIDEW: begin
        vd_shape  = sew_shape(4'sd1);
        vs2_shape = sew_shape(4'sd1);
      end
      KIND_NARROW:                vs2_shape = sew_shape(4'sd1);
      KIND_RED: begin
        vd_shape  = elem_shape(4'sd0);
        vs1_shape = set_whole(elem_shape(4'sd0));
      end
      KIND_WRED: begin
        vd_shape  = elem_shape(4'sd1);
        vs1_shape = set_whole(elem_shape(4'sd1));
      end
      KIND_MLOGIC: begin
        vd_shape  = mask_shape();
        vs2_shape = mask_shape();
        vs1_shape = mask_shape();
      end
      KIND_EXT2, KIND_EXT4: begin
        vs2_shape = sew_shape((kind == KIND_EXT2) ? -4'sd1 : -4'sd2);
        vs1_shape = SHAPE_NONE;
      end
      KIND_MV_X_S: begin
        vd_shape  = SHAPE_NONE;
        vs2_shape = elem_shape(4'sd0);
        vs1_shape = SHAPE_NONE;
      end
      KIND_MV_S_X: begin
        vd_shape  = elem_shape(4'sd0);
        vs2_shape = SHAPE_NONE;
      end
      KIND_CPOP: begin
        vd_shape  = SHAPE_NONE;
        vs2_shape = set_whole(mask_shape());
        vs1_shape = SHAPE_NONE;
      end
      KIND_MSBF: begin
        vd_shape  = mask_shape();
        vs2_shape = set_whole(mask_shape());
        vs1_shape = SHAPE_NONE;
      end
      KIND_IOTA: begin
        vs2_shape = set_whole(mask_shape());
        vs1_shape = SHAPE_NONE;
      end
      KIND_ID: begin
        vs2_shape = SHAPE_NONE;
        vs1_shape = SHAPE_NONE;
      end
      KIND_SLIDEUP, KIND_SLIDEDN: vs2_shape = set_whole(sew_shape(4'sd0));
      KIND_GATHER: begin
        vs2_shape = set_whole(sew_shape(4'sd0));
        vs1_shape = is_vv ? set_whole(sew_shape(4'sd0)) : SHAPE_NONE;
      end
      KIND_GATHER16: begin
        vs2_shape = set_whole(sew_shape(4'sd0));
        vs1_shape = set_whole(eew_shape(4'sd1));
      end
      KIND_COMPRESS:              vs1_shape = set_whole(mask_shape());
      KIND_MERGE: begin
        if (vm_bit) vs2_shape = SHAPE_NONE;
      end
      KIND_MVNR: begin
        vd_shape  = nregs_shape(4'sd0);
        vs2_shape = nregs_shape(4'sd0);
        vs1_shape = SHAPE_NONE;
      end
      KIND_UNARY:                 vs1_shape = SHAPE_NONE;
      KIND_WUNARY: begin
        vd_shape  = sew_shape(4'sd1);
        vs1_shape = SHAPE_NONE;
      end
      KIND_NUNARY: begin
        vs2_shape = sew_shape(4'sd1);
        vs1_shape = SHAPE_NONE;
      end
      KIND_LOAD, KIND_STORE: begin
        vd_shape  = eew_shape(mem_eew_log2);
        vs2_shape = SHAPE_NONE;
        vs1_shape = SHAPE_NONE;
      end
      KIND_LOAD_IDX, KIND_STORE_IDX: begin
        vs2_shape = eew_shape(mem_eew_log2);
        vs1_shape = SHAPE_NONE;
      end
      KIND_LOAD_WHOLE, KIND_STORE_WHOLE: begin
        vd_shape  = nregs_shape(mem_eew_log2);
        vs2_shape = SHAPE_NONE;
        vs1_shape = SHAPE_NONE;
      end
      KIND_LOAD_MASK, KIND_STORE_MASK: begin
        vd_shape  = mask_shape();
        vs2_shape = SHAPE_NONE;
        vs1_shape = SHAPE_NONE;
      end
      default:                    ;
    endcase
  end

  // ===========================================================================
  // Kind attributes
  // ===========================================================================

  logic       vs2_must_zero;
  logic       nregs_ok;
  logic [1:0] nregs_log2;

  // vmv<nr>r takes its register count from the simm5 field
  always_comb begin : nregs_decode
    nregs_log2 = mem_nregs_log2;
    nregs_ok   = 1'b1;
    if (kind == KIND_MVNR) begin
      case (vs1_field)
        5'd0:    nregs_log2 = 2'd0;
        5'd1:    nregs_log2 = 2'd1;
        5'd3:    nregs_log2 = 2'd2;
        5'd7:    nregs_log2 = 2'd3;
        default: nregs_ok = 1'b0;
      endcase
    end
  end

  assign vs2_must_zero = (kind inside {KIND_MV_S_X, KIND_ID}) || ((kind == KIND_MERGE) && vm_bit);

  assign o_known      = known && nregs_ok && !(vs2_must_zero && (vs2_field != 5'd0));
  assign o_unit       = unit;
  assign o_op         = op;
  assign o_nregs_log2 = nregs_log2;
  assign o_vd_written = vd_shape.used && !is_store;

  assign o_vd_read       = kind inside {KIND_MACC, KIND_WMACC, KIND_STORE, KIND_STORE_IDX,
                                        KIND_STORE_WHOLE, KIND_STORE_MASK};

  assign o_mask_dst   = kind inside {KIND_CMP, KIND_MCARRY, KIND_MLOGIC, KIND_MSBF, KIND_LOAD_MASK};
  assign o_scalar_dst = kind inside {KIND_CPOP, KIND_MV_X_S};
  assign o_wide_dst   = kind inside {KIND_WIDE, KIND_WIDEW, KIND_WMACC, KIND_WRED, KIND_WUNARY};
  assign o_wide_src2  = kind inside {KIND_WIDEW, KIND_NARROW, KIND_NUNARY};
  assign o_ext_factor = (kind == KIND_EXT2) ? 2'd1 : ((kind == KIND_EXT4) ? 2'd2 : 2'd0);
  assign o_carry      = kind inside {KIND_CARRY, KIND_MCARRY};
  assign o_carry_in   = (kind == KIND_CARRY) || ((kind == KIND_MCARRY) && !vm_bit);
  assign o_reduction  = kind inside {KIND_RED, KIND_WRED};
  assign o_vm_whole   = kind inside {KIND_RED, KIND_WRED, KIND_COMPRESS};

  assign o_needs_vstart0 = kind inside {KIND_RED, KIND_WRED, KIND_COMPRESS, KIND_CPOP, KIND_MSBF,
                                        KIND_IOTA};

  assign o_no_overlap    = kind inside {KIND_SLIDEUP, KIND_GATHER, KIND_GATHER16, KIND_COMPRESS,
                                        KIND_MSBF, KIND_IOTA};

  assign o_v0_strict = kind inside {KIND_MSBF, KIND_IOTA};

  assign o_vm_must_set   = kind inside {KIND_MLOGIC, KIND_MV_X_S, KIND_MV_S_X, KIND_COMPRESS,
                                        KIND_MVNR, KIND_LOAD_WHOLE, KIND_STORE_WHOLE,
                                        KIND_LOAD_MASK, KIND_STORE_MASK};

  assign o_vm_must_clear = kind == KIND_CARRY;
  assign o_vtype_free    = kind inside {KIND_MVNR, KIND_LOAD_WHOLE, KIND_STORE_WHOLE};
  assign o_move_whole    = kind == KIND_MVNR;

  // Shift amounts, slide offsets, vrgather.vi indices and vmv<nr>r are unsigned
  assign o_uimm = (funct6 inside {6'b001100, 6'b001110, 6'b001111, 6'b100101, 6'b100111}) ||
                  (funct6[5:3] == 3'b101);

  // vfmv.f.s and vfmv.s.f do not round, so they ignore frm
  assign o_fp = is_opf;

  assign o_fp_sew8 = (unit == UNIT_FPU) &&
                     (fpu_op_e'(op) inside {FPU_WCVT_F_XU, FPU_WCVT_F_X, FPU_NCVT_XU_F, FPU_NCVT_X_F,
                                     FPU_NCVT_RTZ_XU_F, FPU_NCVT_RTZ_X_F});

  assign o_fp_frm = is_opf && !(kind inside {KIND_MV_X_S, KIND_MV_S_X});

  assign o_mem         = is_mem;
  assign o_store       = is_mem && is_store;
  assign o_fault_first = is_mem && (op == LSU_UNIT_FF);
  assign o_mem_nregs   = (is_mem && mem_whole) ? 4'(1'b1) << mem_nregs_log2 : 4'd0;
  assign o_mem_eew     = sew_e'(mem_eew_log2[2:0]);

  // ===========================================================================
  // Operand outputs
  // ===========================================================================

  assign o_vd_used      = vd_shape.used;
  assign o_vd_single    = vd_shape.single;
  assign o_vd_fixed     = vd_shape.fixed;
  assign o_vd_mask      = vd_shape.mask;
  assign o_vd_relative  = vd_shape.relative;
  assign o_vd_eew_log2  = vd_shape.eew_log2;
  assign o_vd_whole     = vd_shape.whole;
  assign o_vs1_used     = vs1_shape.used;
  assign o_vs1_single   = vs1_shape.single;
  assign o_vs1_fixed    = vs1_shape.fixed;
  assign o_vs1_mask     = vs1_shape.mask;
  assign o_vs1_relative = vs1_shape.relative;
  assign o_vs1_eew_log2 = vs1_shape.eew_log2;
  assign o_vs1_whole    = vs1_shape.whole;
  assign o_vs2_used     = vs2_shape.used;
  assign o_vs2_single   = vs2_shape.single;
  assign o_vs2_fixed    = vs2_shape.fixed;
  assign o_vs2_mask     = vs2_shape.mask;
  assign o_vs2_relative = vs2_shape.relative;
  assign o_vs2_eew_log2 = vs2_shape.eew_log2;
  assign o_vs2_whole    = vs2_shape.whole;

endmodule
