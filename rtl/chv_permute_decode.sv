// =============================================================================
// chv_permute_decode.sv : permutation unit dispatch decode
// =============================================================================

module chv_permute_decode
  import chv_pkg::*;
  import chv_unit_pkg::*;
  import chv_permute_pkg::*;
(
  input logic [WIN_IDX_W-1:0] i_entry,
  // The uop carries fields of other units
  /* verilator lint_off UNUSEDSIGNAL */
  input uop_t                 i_uop,
  /* verilator lint_on UNUSEDSIGNAL */

  output perm_instr_t              o_instr,
  output logic        [STEP_W-1:0] o_first,
  output perm_phase_e              o_first_phase
);

  always_comb begin
    perm_op_e                   op;
    logic        [         1:0] sew_lg;
    logic        [         2:0] sh;
    logic        [    VL_W-1:0] vl;
    logic        [    VL_W-1:0] vmax;
    logic        [ EG_ADDR_W:0] dst_egs;
    logic        [    XLEN-1:0] offset_raw;
    logic        [OFFSET_W-1:0] offset;
    logic signed [OFFSET_W-1:0] delta;
    logic        [         1:0] rem;
    logic                       up;
    logic                       none;
    logic signed [OFFSET_W-1:0] lo_eg;
    logic        [VSTART_W-1:0] vstart;

    op = perm_op_e'(i_uop.op);
    sew_lg = i_uop.eew[1:0];
    sh = elems_log2(sew_lg);
    vmax = vlmax(i_uop.vtype);
    dst_egs = (EG_ADDR_W + 1)'(i_uop.dst.hi) - (EG_ADDR_W + 1)'(i_uop.dst.lo) + (EG_ADDR_W + 1)'(1'b1);

    // Element count. A scalar move writes element 0 whenever vstart is below
    // vl, even though element 0 is then below vstart.
    vstart = (op == PERM_MV_S_X) ? '0 : i_uop.vstart;
    if (op == PERM_MVNR) begin
      vl = dst_egs << sh;
    end else if (op == PERM_MV_S_X) begin
      vl = (i_uop.vl > VL_W'(i_uop.vstart)) ? VL_W'(1'b1) : '0;
    end else begin
      vl = i_uop.vl;
    end
    none = vl <= VL_W'(vstart);

    o_instr = '0;
    o_instr.entry = i_entry;
    o_instr.op = op;
    o_instr.sew_lg = sew_lg;
    o_instr.vm = i_uop.vm;
    o_instr.src_vec = i_uop.src1_kind == SRC_VEC;
    o_instr.read_vs2 = op inside {PERM_MERGE, PERM_MVNR};
    o_instr.merge = op == PERM_MERGE;
    o_instr.fp_box = i_uop.instr[14:12] == 3'b001;
    o_instr.ei16 = op == PERM_RGATHEREI16;
    o_instr.restart  = op inside {PERM_COMPRESS, PERM_IOTA, PERM_MSBF, PERM_MSIF, PERM_MSOF,
                                     PERM_CPOP, PERM_FIRST};
    o_instr.sword = replicate(i_uop.scalar, sew_lg);
    o_instr.vstart = i_uop.vstart;
    o_instr.vl = vl;
    o_instr.vlmax = vmax;
    o_instr.vs1_lo = i_uop.src[OPND_VS1].lo;
    o_instr.vs2_lo = i_uop.src[OPND_VS2].lo;
    o_instr.dst_lo = i_uop.dst.lo;
    o_first = STEP_W'(vstart >> sh);
    o_instr.last = STEP_W'((vl - VL_W'(1'b1)) >> sh);
    o_instr.src_last = STEP_W'((vmax - VL_W'(1'b1)) >> sh);

    // Kind
    if (op inside {PERM_SLIDEUP, PERM_SLIDEDOWN, PERM_SLIDE1UP, PERM_SLIDE1DOWN}) begin
      o_instr.kind = PK_SLIDE;
    end else if (op inside {PERM_RGATHER, PERM_RGATHEREI16}) begin
      o_instr.kind = (i_uop.src1_kind == SRC_VEC) ? PK_GATHER_V : PK_GATHER_X;
    end else if (op == PERM_COMPRESS) begin
      o_instr.kind = PK_COMPRESS;
    end else if (op inside {PERM_MERGE, PERM_MV, PERM_MV_S_X, PERM_MVNR}) begin
      o_instr.kind = PK_MOVE;
    end else if (op == PERM_MV_X_S) begin
      o_instr.kind = PK_SCALAR;
    end else if (op inside {PERM_CPOP, PERM_FIRST, PERM_MSBF, PERM_MSIF, PERM_MSOF}) begin
      o_instr.kind = PK_SCAN;
    end else if (op == PERM_IOTA) begin
      o_instr.kind = PK_IOTA;
    end else begin
      o_instr.kind = PK_ID;
    end
    if (none && (op != PERM_MV_X_S)) begin
      o_instr.kind = PK_NONE;
    end
    o_instr.none_result = (op == PERM_FIRST) ? '1 : '0;

    // Mask scans step over mask words
    if (o_instr.kind == PK_SCAN) begin
      o_first      = '0;
      o_instr.last = STEP_W'((vl - VL_W'(1'b1)) >> 5);
    end
    if (o_instr.kind inside {PK_NONE, PK_SCALAR}) begin
      o_first      = '0;
      o_instr.last = '0;
    end

    // Slide offset, clamped above every VLMAX
    up = op inside {PERM_SLIDEUP, PERM_SLIDE1UP};
    offset_raw = (op inside {PERM_SLIDE1UP, PERM_SLIDE1DOWN}) ? XLEN'(1'b1) : i_uop.scalar;
    offset = (offset_raw > XLEN'(8'd255)) ? OFFSET_W'(255) : OFFSET_W'(offset_raw);
    delta = up ? -$signed(offset) : $signed(offset);
    rem = delta[1:0] & 2'((3'd1 << sh) - 3'd1);
    o_instr.offset = offset;
    o_instr.base = delta >>> sh;
    o_instr.rem_zero = rem == 2'd0;
    o_instr.shift = (rem == 2'd0) ? 3'd4 : ({1'b0, rem} << sew_lg);
    o_instr.no_read  = up ? ({{(OFFSET_W - VL_W) {1'b0}}, vl} <= offset) :
                               ({{(OFFSET_W - VL_W) {1'b0}}, vmax} <= offset);

    // vrgather.vx and .vi read one element for the whole group
    o_instr.gather_ok = i_uop.scalar < XLEN'(vmax);
    o_instr.gather_eg = i_uop.src[OPND_VS2].lo + (i_uop.scalar[ELEM_IDX_W-1:0] >> sh);
    if (o_instr.kind == PK_GATHER_X) begin
      o_instr.shift = {1'b0, i_uop.scalar[1:0] & 2'((3'd1 << sh) - 3'd1)} << sew_lg;
    end

    // First phase
    lo_eg         = $signed(OFFSET_W'(o_first)) + o_instr.base;
    o_first_phase = PH_MAIN;
    if (o_instr.kind == PK_SLIDE) begin
      if (!o_instr.rem_zero && !o_instr.no_read && (lo_eg >= 0) && (lo_eg <= $signed(
              OFFSET_W'(o_instr.src_last)
          ))) begin
        o_first_phase = PH_PRIME;
      end
    end else if (o_instr.kind == PK_GATHER_X) begin
      if (o_instr.gather_ok) o_first_phase = PH_PRIME;
    end else if (o_instr.kind == PK_GATHER_V) begin
      o_first_phase = PH_INDEX0;
    end
  end

endmodule
