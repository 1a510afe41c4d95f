// =============================================================================
// chv_decode.sv : vector instruction decode and legality
// =============================================================================

module chv_decode
  import chv_pkg::*;
(
  input  logic         [        31:0] i_instr,
  input  logic         [    XLEN-1:0] i_rs1,
  input  logic         [    XLEN-1:0] i_rs2,
  input  logic         [    XLEN-1:0] i_frs1,
  input  vtype_t                      i_vtype,
  input  logic         [    VL_W-1:0] i_vl,
  input  logic         [VSTART_W-1:0] i_vstart,
  input  vxrm_e                       i_vxrm,
  input  frm_e                        i_frm,
  output uop_t                        o_uop,
  output instr_class_e                o_class,
  output logic                        o_illegal,
  output logic                        o_fault_first,
  output logic                        o_mem,
  output logic                        o_store,
  output logic                        o_csr_serial
);

  // ===========================================================================
  // Constants and helpers
  // ===========================================================================

  localparam logic signed [3:0] EEW_MIN_LOG2 = 4'sd0;
  localparam logic signed [3:0] EEW_MAX_LOG2 = 4'sd2;
  localparam logic signed [3:0] EMUL_MIN_LOG2 = -4'sd3;
  localparam logic signed [3:0] EMUL_MAX_LOG2 = 4'sd3;
  localparam logic signed [3:0] MASK_EEW_LOG2 = -4'sd3;
  localparam logic [15:0] FP16_QNAN = 16'h7E00;

  // Build masks widened to every encoding of their index
  localparam logic [2**UNIT_W-1:0] UNIT_BUILT_MAP = (2 ** UNIT_W)'(UNITS_BUILT);
  localparam logic [7:0] LSU_MODE_BUILT_MAP = 8'(LSU_MODES_BUILT);

  // Register group of one operand, at least one register
  typedef struct packed {
    eg_range_t range;
    logic      legal;
  } group_t;

  function automatic group_t make_group(logic used, logic [4:0] register, logic whole,
                                        logic signed [3:0] eew_log2, logic signed [3:0] emul_log2);
    group_t       group;
    logic   [1:0] regs_log2;
    logic   [4:0] reg_mask;
    regs_log2 = (emul_log2 < 4'sd0) ? 2'd0 : emul_log2[1:0];
    reg_mask = 5'((6'd1 << regs_log2) - 6'd1);
    group.legal            = !used || ((eew_log2 >= EEW_MIN_LOG2) && (eew_log2 <= EEW_MAX_LOG2) &&
                                       (emul_log2 >= EMUL_MIN_LOG2) &&
                                       (emul_log2 <= EMUL_MAX_LOG2) &&
                                       ((register & reg_mask) == 5'd0));
    group.range.valid = used;
    group.range.whole = used && whole;
    group.range.lo = used ? EG_ADDR_W'({register, 2'b00}) : '0;
    group.range.hi = used ? EG_ADDR_W'({register | reg_mask, 2'b11}) : '0;
    return group;
  endfunction

  // A destination may overlap a source of another EEW only in the lowest part
  // of the source (narrower destination) or in the highest part of itself
  // (wider destination, source EMUL at least 1). Masks count as EEW 1.
  function automatic logic overlap_legal(
      logic [EG_ADDR_W-1:0] dst_lo, logic [EG_ADDR_W-1:0] dst_hi, logic signed [3:0] dst_eew,
      logic src_valid, logic [EG_ADDR_W-1:0] src_lo, logic [EG_ADDR_W-1:0] src_hi,
      logic signed [3:0] src_eew, logic src_fractional, logic forbid);
    logic overlap;
    overlap = src_valid && (dst_lo <= src_hi) && (src_lo <= dst_hi);
    if (!overlap) return 1'b1;
    if (forbid) return 1'b0;
    if (dst_eew == src_eew) return 1'b1;
    if (dst_eew < src_eew) return dst_lo == src_lo;
    return !src_fractional && (dst_hi == src_hi);
  endfunction

  // ===========================================================================
  // Instruction fields
  // ===========================================================================

  logic [ 2:0] funct3;
  logic        vm_bit;
  logic [ 4:0] vd_field;
  logic [ 4:0] vs1_field;
  logic [ 4:0] vs2_field;
  logic [11:0] csr_addr;
  logic        is_cfg;
  logic        is_csr;

  assign vd_field  = i_instr[11:7];
  assign funct3    = i_instr[14:12];
  assign vs1_field = i_instr[19:15];
  assign vs2_field = i_instr[24:20];
  assign vm_bit    = i_instr[25];
  assign csr_addr  = i_instr[31:20];
  assign is_cfg    = (i_instr[6:0] == OPC_OP_V) && (funct3 == 3'b111);
  assign is_csr    = (i_instr[6:0] == OPC_SYSTEM) && (funct3[1:0] != 2'b00);

  // ===========================================================================
  // Opcode tables
  // ===========================================================================

  logic                   known;
  unit_e                  unit;
  logic        [OP_W-1:0] op;
  logic                   vd_used;
  logic                   vd_single;
  logic                   vd_fixed;
  logic                   vd_mask;
  logic                   vd_relative;
  logic signed [     3:0] vd_eew_code;
  logic                   vd_whole;
  logic                   vs1_used;
  logic                   vs1_single;
  logic                   vs1_fixed;
  logic                   vs1_mask;
  logic                   vs1_relative;
  logic signed [     3:0] vs1_eew_code;
  logic                   vs1_whole;
  logic                   vs2_used;
  logic                   vs2_single;
  logic                   vs2_fixed;
  logic                   vs2_mask;
  logic                   vs2_relative;
  logic signed [     3:0] vs2_eew_code;
  logic                   vs2_whole;
  logic        [     1:0] nregs_log2;
  logic                   vd_written;
  logic                   vd_read;
  logic                   mask_dst;
  logic                   scalar_dst;
  logic                   wide_dst;
  logic                   wide_src2;
  logic        [     1:0] ext_factor;
  logic                   carry;
  logic                   carry_in;
  logic                   reduction;
  logic                   vm_whole;
  logic                   needs_vstart0;
  logic                   no_overlap;
  logic                   v0_strict;
  logic                   vm_must_set;
  logic                   vm_must_clear;
  logic                   vtype_free;
  logic                   move_whole;
  logic                   uimm;
  logic                   fp;
  logic                   fp_sew8;
  logic                   fp_frm;
  logic                   is_mem;
  logic                   is_store;
  logic                   fault_first;
  logic        [     3:0] mem_nregs;
  sew_e                   mem_eew;

  chv_decode_table u_table (
    .i_instr        (i_instr),
    .o_known        (known),
    .o_unit         (unit),
    .o_op           (op),
    .o_vd_used      (vd_used),
    .o_vd_single    (vd_single),
    .o_vd_fixed     (vd_fixed),
    .o_vd_mask      (vd_mask),
    .o_vd_relative  (vd_relative),
    .o_vd_eew_log2  (vd_eew_code),
    .o_vd_whole     (vd_whole),
    .o_vs1_used     (vs1_used),
    .o_vs1_single   (vs1_single),
    .o_vs1_fixed    (vs1_fixed),
    .o_vs1_mask     (vs1_mask),
    .o_vs1_relative (vs1_relative),
    .o_vs1_eew_log2 (vs1_eew_code),
    .o_vs1_whole    (vs1_whole),
    .o_vs2_used     (vs2_used),
    .o_vs2_single   (vs2_single),
    .o_vs2_fixed    (vs2_fixed),
    .o_vs2_mask     (vs2_mask),
    .o_vs2_relative (vs2_relative),
    .o_vs2_eew_log2 (vs2_eew_code),
    .o_vs2_whole    (vs2_whole),
    .o_nregs_log2   (nregs_log2),
    .o_vd_written   (vd_written),
    .o_vd_read      (vd_read),
    .o_mask_dst     (mask_dst),
    .o_scalar_dst   (scalar_dst),
    .o_wide_dst     (wide_dst),
    .o_wide_src2    (wide_src2),
    .o_ext_factor   (ext_factor),
    .o_carry        (carry),
    .o_carry_in     (carry_in),
    .o_reduction    (reduction),
    .o_vm_whole     (vm_whole),
    .o_needs_vstart0(needs_vstart0),
    .o_no_overlap   (no_overlap),
    .o_v0_strict    (v0_strict),
    .o_vm_must_set  (vm_must_set),
    .o_vm_must_clear(vm_must_clear),
    .o_vtype_free   (vtype_free),
    .o_move_whole   (move_whole),
    .o_uimm         (uimm),
    .o_fp           (fp),
    .o_fp_sew8      (fp_sew8),
    .o_fp_frm       (fp_frm),
    .o_mem          (is_mem),
    .o_store        (is_store),
    .o_fault_first  (fault_first),
    .o_mem_nregs    (mem_nregs),
    .o_mem_eew      (mem_eew)
  );

  // ===========================================================================
  // vtype
  // ===========================================================================

  logic signed [3:0] sew_log2;
  logic signed [3:0] lmul_log2;
  logic              vtype_ok;

  // Fractional LMUL must hold at least one SEW element within ELEN
  assign sew_log2  = $signed({1'b0, i_vtype.vsew});
  assign lmul_log2 = $signed({i_vtype.vlmul[2], i_vtype.vlmul});

  assign vtype_ok  = !i_vtype.vill && (i_vtype.vsew inside {SEW_8, SEW_16, SEW_32}) &&
                     (i_vtype.vlmul != LMUL_RSV) && (lmul_log2 >= sew_log2 - 4'sd2);

  // ===========================================================================
  // Register groups
  // ===========================================================================

  logic signed [3:0] vd_eew_log2;
  logic signed [3:0] vs1_eew_log2;
  logic signed [3:0] vs2_eew_log2;
  logic signed [3:0] vd_emul_log2;
  logic signed [3:0] vs1_emul_log2;
  logic signed [3:0] vs2_emul_log2;
  group_t            vd_group;
  group_t            vs1_group;
  group_t            vs2_group;

  assign vd_eew_log2  = vd_relative ? (sew_log2 + vd_eew_code) : vd_eew_code;
  assign vs1_eew_log2 = vs1_relative ? (sew_log2 + vs1_eew_code) : vs1_eew_code;
  assign vs2_eew_log2 = vs2_relative ? (sew_log2 + vs2_eew_code) : vs2_eew_code;

  // EMUL = EEW / SEW * LMUL, or the whole-register count
  always_comb begin : emul_select
    vd_emul_log2  = lmul_log2 + vd_eew_log2 - sew_log2;
    vs1_emul_log2 = lmul_log2 + vs1_eew_log2 - sew_log2;
    vs2_emul_log2 = lmul_log2 + vs2_eew_log2 - sew_log2;
    if (vd_fixed) vd_emul_log2 = $signed({2'b00, nregs_log2});
    else if (vd_single) vd_emul_log2 = 4'sd0;
    if (vs1_fixed) vs1_emul_log2 = $signed({2'b00, nregs_log2});
    else if (vs1_single) vs1_emul_log2 = 4'sd0;
    if (vs2_fixed) vs2_emul_log2 = $signed({2'b00, nregs_log2});
    else if (vs2_single) vs2_emul_log2 = 4'sd0;
  end

  assign vd_group  = make_group(vd_used, vd_field, vd_whole, vd_eew_log2, vd_emul_log2);
  assign vs1_group = make_group(vs1_used, vs1_field, vs1_whole, vs1_eew_log2, vs1_emul_log2);
  assign vs2_group = make_group(vs2_used, vs2_field, vs2_whole, vs2_eew_log2, vs2_emul_log2);

  // ===========================================================================
  // Overlaps
  // ===========================================================================

  eg_range_t         dst_range;
  eg_range_t         vm_range;
  logic signed [3:0] vd_overlap_eew;
  logic signed [3:0] vs1_overlap_eew;
  logic signed [3:0] vs2_overlap_eew;
  logic              overlap_ok;
  logic              v0_ok;

  assign dst_range       = vd_written ? vd_group.range : '0;
  assign vd_overlap_eew  = vd_mask ? MASK_EEW_LOG2 : vd_eew_log2;
  assign vs1_overlap_eew = vs1_mask ? MASK_EEW_LOG2 : vs1_eew_log2;
  assign vs2_overlap_eew = vs2_mask ? MASK_EEW_LOG2 : vs2_eew_log2;

  logic vs1_overlap_ok;
  logic vs2_overlap_ok;

  assign vs1_overlap_ok = overlap_legal(
      dst_range.lo,
      dst_range.hi,
      vd_overlap_eew,
      vs1_group.range.valid,
      vs1_group.range.lo,
      vs1_group.range.hi,
      vs1_overlap_eew,
      vs1_emul_log2 < 4'sd0,
      no_overlap
  );

  assign vs2_overlap_ok = overlap_legal(
      dst_range.lo,
      dst_range.hi,
      vd_overlap_eew,
      vs2_group.range.valid,
      vs2_group.range.lo,
      vs2_group.range.hi,
      vs2_overlap_eew,
      vs2_emul_log2 < 4'sd0,
      no_overlap
  );

  // Reductions write a scalar and may overlap any source
  assign overlap_ok = reduction || !dst_range.valid || (vs1_overlap_ok && vs2_overlap_ok);

  // v0 is read whenever vm is clear, as a mask, a carry or a merge selector
  always_comb begin
    vm_range       = '0;
    vm_range.valid = !vm_bit;
    vm_range.whole = !vm_bit && vm_whole;
    vm_range.hi    = vm_bit ? '0 : EG_ADDR_W'(EGS_PER_REG - 1);
  end

  assign v0_ok    = vm_bit || !dst_range.valid || (dst_range.lo >= EG_ADDR_W'(EGS_PER_REG)) ||
                    reduction || (mask_dst && !v0_strict);

  // ===========================================================================
  // Legality
  // ===========================================================================

  logic illegal_opcode;
  logic illegal_vtype;
  logic illegal_fp;
  logic illegal_vstart;
  logic illegal_vm;
  logic illegal_group;
  logic illegal_overlap;
  logic illegal_unbuilt;
  logic vec_illegal;
  logic cfg_ok;
  logic csr_known;
  logic csr_read_only;
  logic csr_writes;
  logic csr_illegal;

  assign illegal_opcode = !known;
  assign illegal_vtype  = !vtype_free && !vtype_ok;

  assign illegal_fp      = fp && ((i_vtype.vsew != (fp_sew8 ? SEW_8 : SEW_16)) ||
                                  (fp_frm && (i_frm inside {FRM_RSV5, FRM_RSV6, FRM_DYN})));

  assign illegal_vstart  = needs_vstart0 && (i_vstart != '0);
  assign illegal_vm      = (vm_must_set && !vm_bit) || (vm_must_clear && vm_bit);
  assign illegal_group   = !(vd_group.legal && vs1_group.legal && vs2_group.legal);
  assign illegal_overlap = !overlap_ok || !v0_ok;

  assign illegal_unbuilt = !UNIT_BUILT_MAP[unit] ||
                           ((unit == UNIT_LSU) && !LSU_MODE_BUILT_MAP[op[2:0]]);

  assign vec_illegal     = illegal_opcode || illegal_vtype || illegal_fp || illegal_vstart ||
                           illegal_vm || illegal_group || illegal_overlap || illegal_unbuilt;

  // vsetvl with nonzero bits 29:25 is a reserved encoding
  assign cfg_ok = !i_instr[31] || i_instr[30] || (i_instr[29:25] == 5'd0);

  assign csr_known     = csr_addr inside {CSR_FFLAGS, CSR_FRM, CSR_FCSR, CSR_VSTART, CSR_VXSAT,
                                          CSR_VXRM, CSR_VCSR, CSR_VL, CSR_VTYPE, CSR_VLENB,
                                          CSR_VIMPL};

  assign csr_read_only = csr_addr inside {CSR_VL, CSR_VTYPE, CSR_VLENB, CSR_VIMPL};
  assign csr_writes    = (funct3[1:0] == 2'b01) || (vs1_field != 5'd0);
  assign csr_illegal   = !csr_known || (csr_read_only && csr_writes);

  always_comb begin : class_select
    o_class   = CLASS_VEC;
    o_illegal = vec_illegal;
    if (is_cfg && cfg_ok) begin
      o_class   = CLASS_SETVL;
      o_illegal = 1'b0;
    end else if (is_csr) begin
      o_class   = CLASS_CSR;
      o_illegal = csr_illegal;
    end
  end

  assign o_mem         = (o_class == CLASS_VEC) && is_mem && !o_illegal;
  assign o_store       = o_mem && is_store;
  assign o_fault_first = o_mem && fault_first;

  assign o_csr_serial  = (o_class == CLASS_CSR) && !o_illegal &&
                         (csr_addr inside {CSR_VXSAT, CSR_FFLAGS, CSR_VCSR, CSR_FCSR});

  // ===========================================================================
  // Scalar operands
  // ===========================================================================

  src_kind_e            src1_kind;
  logic      [XLEN-1:0] scalar;
  logic      [XLEN-1:0] scalar2;
  logic      [XLEN-1:0] fp_value;

  // A binary16 operand that is not NaN-boxed reads as the canonical NaN
  assign fp_value = (i_frs1[31:16] == 16'hFFFF) ? {16'h0000, i_frs1[15:0]} : {16'h0000, FP16_QNAN};

  always_comb begin : scalar_select
    src1_kind = SRC_VEC;
    scalar    = '0;
    scalar2   = '0;
    if ((o_class != CLASS_VEC) || is_mem) begin
      src1_kind = SRC_X;
      scalar    = i_rs1;
      scalar2   = i_rs2;
    end else begin
      case (funct3)
        3'b011: begin
          src1_kind = SRC_IMM;
          scalar    = uimm ? {27'd0, vs1_field} : {{27{vs1_field[4]}}, vs1_field};
        end
        3'b100, 3'b110: begin
          src1_kind = SRC_X;
          scalar    = i_rs1;
        end
        3'b101: begin
          src1_kind = SRC_F;
          scalar    = fp_value;
        end
        default: src1_kind = SRC_VEC;
      endcase
    end
  end

  // ===========================================================================
  // Micro-operation
  // ===========================================================================

  sew_e eew;

  always_comb begin : eew_select
    eew = i_vtype.vsew;
    if (is_mem) eew = mem_eew;
    else if (ext_factor != 2'd0) eew = sew_e'(3'(i_vtype.vsew) - {1'b0, ext_factor});
    else if (move_whole && i_vtype.vill) eew = SEW_8;
  end

  always_comb begin : uop_build
    o_uop               = '0;
    o_uop.unit          = unit;
    o_uop.op            = op;
    o_uop.vm            = vm_bit || carry;
    o_uop.vd            = vd_field;
    o_uop.vs1           = vs1_field;
    o_uop.vs2           = vs2_field;
    o_uop.src1_kind     = src1_kind;
    o_uop.scalar        = scalar;
    o_uop.scalar2       = scalar2;
    o_uop.vtype         = i_vtype;
    o_uop.vl            = i_vl;
    o_uop.vstart        = i_vstart;
    o_uop.vxrm          = i_vxrm;
    o_uop.frm           = i_frm;
    o_uop.eew           = eew;
    o_uop.wide_dst      = wide_dst;
    o_uop.wide_src2     = wide_src2;
    o_uop.ext_factor    = ext_factor;
    o_uop.mask_dst      = mask_dst;
    o_uop.scalar_dst    = scalar_dst;
    o_uop.carry_in      = carry_in;
    o_uop.mem_store     = is_store;
    o_uop.mem_nregs     = mem_nregs;
    o_uop.trap_free     = !is_mem;
    o_uop.src[OPND_VS1] = vs1_group.range;
    o_uop.src[OPND_VS2] = vs2_group.range;
    o_uop.src[OPND_VS3] = vd_read ? vd_group.range : '0;
    o_uop.src[OPND_VM]  = vm_range;
    o_uop.dst           = dst_range;
    o_uop.instr         = i_instr;
    o_uop.tag           = '0;
    if (o_class != CLASS_VEC) begin
      o_uop.unit      = UNIT_NONE;
      o_uop.op        = '0;
      o_uop.vm        = 1'b1;
      o_uop.eew       = i_vtype.vsew;
      o_uop.src       = '0;
      o_uop.dst       = '0;
      o_uop.trap_free = 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Simulation checks, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  logic legal_vec;

  assign legal_vec = (o_class == CLASS_VEC) && !o_illegal;

  // The decode register holds no instruction before reset, so checks are
  // made only on a known instruction and snapshot.
  logic inputs_known;

  assign inputs_known = !$isunknown({i_instr, i_vtype, i_vl, i_vstart, i_frm});

  always_comb begin
    if (inputs_known) begin
      chv_decode_legal_unit :
      assert final (!legal_vec || (o_uop.unit != UNIT_NONE));
      chv_decode_setvl_legal :
      assert final ((o_class != CLASS_SETVL) || !o_illegal);
      chv_decode_dst_order :
      assert final (!o_uop.dst.valid || (o_uop.dst.lo <= o_uop.dst.hi));
      chv_decode_mem_lsu :
      assert final (!o_mem || (o_uop.unit == UNIT_LSU));
      chv_decode_store_is_mem :
      assert final (!o_store || o_mem);
      chv_decode_ff_is_load :
      assert final (!o_fault_first || (o_mem && !o_store));
      chv_decode_trap_free :
      assert final (!legal_vec || (o_uop.trap_free == !o_mem));
      chv_decode_mask_dst_one_reg :
      assert final (!legal_vec || !o_uop.mask_dst ||
                    (o_uop.dst.hi == o_uop.dst.lo + EG_ADDR_W'(EGS_PER_REG - 1)));
      chv_decode_dst_kind :
      assert final (!legal_vec || !(o_uop.mask_dst && o_uop.scalar_dst));
      chv_decode_dst_aligned :
      assert final (!legal_vec || !o_uop.dst.valid ||
                    ((o_uop.dst.lo & (o_uop.dst.hi - o_uop.dst.lo)) == '0));
      chv_decode_tag_zero :
      assert final (o_uop.tag == '0);
    end
  end

  for (genvar k = 0; k < NUM_SRC; k++) begin : gen_src_checks
    always_comb begin
      if (inputs_known) begin
        chv_decode_src_order :
        assert final (!o_uop.src[k].valid || (o_uop.src[k].lo <= o_uop.src[k].hi));
        chv_decode_src_whole_valid :
        assert final (!o_uop.src[k].whole || o_uop.src[k].valid);
      end
    end
  end
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
