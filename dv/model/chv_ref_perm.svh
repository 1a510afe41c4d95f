// =============================================================================
// chv_ref_perm.svh : slides, gathers, moves and mask scans
// =============================================================================

// ===========================================================================
// Legality
// ===========================================================================

function bit chv_ref_model::legal_perm();
  int lmul       = lmul_log2;
  bit vector_one = (dec.src == SRC_VECTOR);
  bit v0_clash   = !vm && (vd == 0);

  if (dec.op == OP_MVNR) begin
    int count_log2 = log2_of(int'(instruction[17:15]) + 1);
    return aligned(vd, count_log2) && aligned(vs2, count_log2);
  end

  if (!vtype_ok()) return 1'b0;
  if (dec.floating && !legal_float()) return 1'b0;

  case (dec.op)
    OP_SLIDEUP, OP_SLIDE1UP: begin
      if (!aligned(vd, lmul) || !aligned(vs2, lmul)) return 1'b0;
      if (overlap(vd, lmul, vs2, lmul) || v0_clash) return 1'b0;
    end
    OP_SLIDEDOWN, OP_SLIDE1DOWN, OP_ID: begin
      if (!aligned(vd, lmul) || !aligned(vs2, lmul) || v0_clash) return 1'b0;
    end
    OP_RGATHER: begin
      if (!aligned(vd, lmul) || !aligned(vs2, lmul)) return 1'b0;
      if (overlap(vd, lmul, vs2, lmul) || v0_clash) return 1'b0;
      if (vector_one && (!aligned(vs1, lmul) || overlap(vd, lmul, vs1, lmul))) return 1'b0;
    end
    OP_RGATHEREI16: begin
      int index_log2 = 4 - log2_of(sew) + lmul;
      if (index_log2 < -3 || index_log2 > 3) return 1'b0;
      if (!aligned(vd, lmul) || !aligned(vs2, lmul) || !aligned(vs1, index_log2)) return 1'b0;
      if (overlap(vd, lmul, vs2, lmul) || overlap(vd, lmul, vs1, index_log2) || v0_clash) return 1'b0;
    end
    OP_COMPRESS: begin
      if (vstart != 0) return 1'b0;
      if (!aligned(vd, lmul) || !aligned(vs2, lmul)) return 1'b0;
      if (overlap(vd, lmul, vs2, lmul) || overlap(vd, lmul, vs1, 0)) return 1'b0;
    end
    OP_CPOP, OP_FIRST: begin
      if (vstart != 0) return 1'b0;
    end
    OP_MSBF, OP_MSIF, OP_MSOF: begin
      if (vstart != 0 || vd == vs2 || v0_clash) return 1'b0;
    end
    OP_IOTA: begin
      if (vstart != 0 || !aligned(vd, lmul)) return 1'b0;
      if (overlap(vd, lmul, vs2, 0) || v0_clash) return 1'b0;
    end
    OP_MV_X_S, OP_MV_S_X: ;
    default: return 1'b0;
  endcase
  return 1'b1;
endfunction

// ===========================================================================
// Element loops
// ===========================================================================

function void chv_ref_model::run_perm();
  longint unsigned vlmax  = longint'(vlmax_of(vtype));
  longint unsigned offset = longint'(unsigned_of(scalar_operand(), 32));
  bit [31:0]       scalar = scalar_operand();
  int              last   = int'(body_end(vl));
  int              count  = 0;
  bit              found  = 1'b0;

  case (dec.op)
    OP_SLIDEUP: begin
      for (int i = int'(vstart); i < last; i++) begin
        if (longint'(i) < offset || !source_active(i)) continue;
        set_element(vd, i, sew, source_element(vs2, i - int'(offset), sew));
      end
    end

    OP_SLIDEDOWN: begin
      for (int i = int'(vstart); i < last; i++) begin
        longint unsigned index = longint'(i) + offset;
        if (!source_active(i)) continue;
        set_element(vd, i, sew, (index < vlmax) ? source_element(vs2, int'(index), sew) : '0);
      end
    end

    OP_SLIDE1UP: begin
      for (int i = int'(vstart); i < last; i++) begin
        if (!source_active(i)) continue;
        set_element(vd, i, sew, (i == 0) ? scalar : source_element(vs2, i - 1, sew));
      end
    end

    OP_SLIDE1DOWN: begin
      for (int i = int'(vstart); i < last; i++) begin
        if (!source_active(i)) continue;
        set_element(vd, i, sew, (i == int'(vl) - 1) ? scalar : source_element(vs2, i + 1, sew));
      end
    end

    OP_RGATHER, OP_RGATHEREI16: begin
      for (int i = int'(vstart); i < last; i++) begin
        longint unsigned index;
        if (!source_active(i)) continue;
        if (dec.op == OP_RGATHEREI16) index = longint'(source_element(vs1, i, 16));
        else if (dec.src == SRC_VECTOR) index = longint'(source_element(vs1, i, sew));
        else index = offset;
        set_element(vd, i, sew, (index < vlmax) ? source_element(vs2, int'(index), sew) : '0);
      end
    end

    OP_COMPRESS: begin
      for (int i = 0; i < int'(vl); i++) begin
        if (!snapshot[vs1][i]) continue;
        set_element(vd, count, sew, source_element(vs2, i, sew));
        count++;
      end
    end

    // Scalar moves ignore vl, and the FP form returns the element NaN-boxed
    OP_MV_X_S: begin
      bit [31:0] element = source_element(vs2, 0, sew);
      has_scalar    = 1'b1;
      scalar_result = dec.floating ? {16'hFFFF, element[15:0]} : 32'(signed_of(element, sew));
    end

    OP_MV_S_X: begin
      if (vstart < vl && last > 0) set_element(vd, 0, sew, scalar);
    end

    OP_MVNR: begin
      int registers = int'(instruction[17:15]) + 1;
      int total     = registers * int'(REF_VLEN) / sew;
      for (int i = int'(vstart); i < int'(body_end(total)); i++) begin
        set_element(vd, i, sew, source_element(vs2, i, sew));
      end
    end

    OP_CPOP, OP_FIRST: begin
      int first = -1;
      for (int i = 0; i < int'(vl); i++) begin
        if (!source_active(i) || !snapshot[vs2][i]) continue;
        if (first < 0) first = i;
        count++;
      end
      has_scalar    = 1'b1;
      scalar_result = (dec.op == OP_CPOP) ? 32'(count) : 32'(first);
    end

    OP_MSBF, OP_MSIF, OP_MSOF: begin
      for (int i = 0; i < int'(vl); i++) begin
        bit source;
        bit value;
        if (!source_active(i)) continue;
        source = snapshot[vs2][i];
        case (dec.op)
          OP_MSBF: value = !found && !source;
          OP_MSIF: value = !found;
          default: value = !found && source;
        endcase
        if (source) found = 1'b1;
        set_mask(vd, i, value);
      end
    end

    OP_IOTA: begin
      for (int i = 0; i < int'(vl); i++) begin
        if (!source_active(i)) continue;
        set_element(vd, i, sew, 32'(count));
        if (snapshot[vs2][i]) count++;
      end
    end

    OP_ID: begin
      for (int i = int'(vstart); i < last; i++) begin
        if (source_active(i)) set_element(vd, i, sew, 32'(i));
      end
    end

    default: ;
  endcase
endfunction
