// =============================================================================
// chv_ref_lsu.svh : vector loads and stores with PMP and bus errors
// =============================================================================

function bit chv_ref_model::in_deny(int unsigned address, int unsigned size);
  int unsigned last = address + size - 1;
  foreach (deny_lo[k]) begin
    if (address <= deny_hi[k] && last >= deny_lo[k]) return 1'b1;
  end
  return 1'b0;
endfunction

// Bus errors are per word, so a byte errs when its word touches an error region
function bit chv_ref_model::in_error(int unsigned address);
  int unsigned word = address & ~32'h3;
  foreach (error_lo[k]) begin
    if (word <= error_hi[k] && word + 3 >= error_lo[k]) return 1'b1;
  end
  return 1'b0;
endfunction

// ===========================================================================
// Legality
// ===========================================================================

function bit chv_ref_model::legal_memory();
  int  emul_log2;
  bit  is_load = (dec.op == OP_LOAD);

  case (dec.mode)
    MODE_UNIT, MODE_UNIT_FF, MODE_STRIDED: begin
      if (!vtype_ok()) return 1'b0;
      emul_log2 = log2_of(int'(dec.eew)) - log2_of(sew) + lmul_log2;
      if (emul_log2 < -3 || emul_log2 > 3) return 1'b0;
      if (!aligned(vd, emul_log2)) return 1'b0;
      if (is_load && !vm && vd == 0) return 1'b0;
    end

    // Data takes SEW and LMUL, the index vector the width field
    MODE_INDEXED: begin
      if (!vtype_ok()) return 1'b0;
      emul_log2 = log2_of(int'(dec.eew)) - log2_of(sew) + lmul_log2;
      if (emul_log2 < -3 || emul_log2 > 3) return 1'b0;
      if (!aligned(vd, lmul_log2) || !aligned(vs2, emul_log2)) return 1'b0;
      if (is_load) begin
        if (!vm && vd == 0) return 1'b0;
        if (sew < int'(dec.eew) && overlap_narrow(vd, lmul_log2, vs2, emul_log2)) return 1'b0;
        if (sew > int'(dec.eew) && overlap_widen(vd, lmul_log2, vs2, emul_log2)) return 1'b0;
      end
    end

    MODE_WHOLE: begin
      if (!aligned(vd, log2_of(int'(dec.fields)))) return 1'b0;
    end

    MODE_MASK: begin
      if (!vtype_ok()) return 1'b0;
    end

    default: return 1'b0;
  endcase
  return 1'b1;
endfunction

// ===========================================================================
// Element loop
// ===========================================================================

// A fault-only-first load that faults, or is misaligned, past element zero
// completes with vl cut to that element instead of trapping.
function chv_ref_outcome_t chv_ref_model::run_memory();
  bit               is_load = (dec.op == OP_LOAD);
  bit               masked  = !vm && (dec.mode inside {MODE_UNIT, MODE_UNIT_FF, MODE_STRIDED, MODE_INDEXED});
  int unsigned      width;
  int unsigned      evl;

  if (!legal_memory()) return illegal();

  case (dec.mode)
    MODE_WHOLE: begin
      width = is_load ? dec.eew / 8 : 1;
      evl   = dec.fields * REF_VLENB / width;
    end
    MODE_MASK: begin
      width = 1;
      evl   = (vl + 7) / 8;
    end
    MODE_INDEXED: begin
      width = sew / 8;
      evl   = vl;
    end
    default: begin
      width = dec.eew / 8;
      evl   = vl;
    end
  endcase

  snapshot = vreg;
  for (int unsigned i = vstart; i < body_end(evl); i++) begin
    int unsigned address;
    bit          misaligned;
    bit          denied;

    if (masked && !snapshot[0][i]) continue;

    case (dec.mode)
      MODE_STRIDED: address = rs1_value + i * rs2_value;
      MODE_INDEXED: address = rs1_value + source_element(vs2, int'(i), int'(dec.eew));
      default:      address = rs1_value + i * width;
    endcase

    misaligned = (address % width != 0);
    denied     = in_deny(address, width);
    if (misaligned || denied) begin
      if (dec.mode == MODE_UNIT_FF && i > 0) begin
        vl = i;
        break;
      end
      vstart = i;
      if (misaligned) return trap(is_load ? CAUSE_LOAD_MISALIGN : CAUSE_STORE_MISALIGN, address);
      return trap(is_load ? CAUSE_LOAD_FAULT : CAUSE_STORE_FAULT, address);
    end

    for (int unsigned k = 0; k < width; k++) begin
      int unsigned byte_index = i * width + k;
      if (in_error(address + k)) continue;
      if (is_load) begin
        set_element(vd, int'(byte_index), 8, 32'(mem.read8(address + k)));
      end else begin
        byte unsigned data = byte'(source_element(vd, int'(byte_index), 8));
        mem.write8(address + k, data);
        last_mem_addr.push_back(address + k);
        last_mem_data.push_back(data);
      end
    end
  end

  vstart = 0;
  return no_trap();
endfunction
