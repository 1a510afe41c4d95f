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

// ===========================================================================
// Footprint and PMP checks at issue
// ===========================================================================

// Elements from vstart to the end of the body, with the PMP checks of the
// access. Left invalid for anything but a legal load or store.
function chv_ref_access chv_ref_model::access_of(bit [31:0] instr, bit [31:0] rs1, bit [31:0] rs2);
  chv_ref_access access = new();
  bit            masked;
  int unsigned   evl;
  bit [32:0]     lowest;
  bit [32:0]     highest;
  bit            element_checks;

  instruction = instr;
  rs1_value   = rs1;
  rs2_value   = rs2;
  dec         = decode(instr);
  vd          = int'(instr[11:7]);
  vs1         = int'(instr[19:15]);
  vs2         = int'(instr[24:20]);
  vm          = instr[25];
  sew         = 8 << vtype[5:3];
  lmul_log2   = lmul_field_log2(vtype[2:0]);
  snapshot    = vreg;

  if (!supported(instr) || dec.group != GROUP_LSU || !legal_memory()) return access;

  access.valid       = 1'b1;
  access.write       = dec.op == OP_STORE;
  access.fault_first = dec.mode == MODE_UNIT_FF;
  masked             = !vm && (dec.mode inside {MODE_UNIT, MODE_UNIT_FF, MODE_STRIDED, MODE_INDEXED});

  case (dec.mode)
    MODE_WHOLE: begin
      access.width = access.write ? 1 : dec.eew / 8;
      evl          = dec.fields * REF_VLENB / access.width;
    end
    MODE_MASK: begin
      access.width = 1;
      evl          = (vl + 7) / 8;
    end
    MODE_INDEXED: begin
      access.width = sew / 8;
      evl          = vl;
    end
    default: begin
      access.width = dec.eew / 8;
      evl          = vl;
    end
  endcase

  for (int unsigned i = vstart; i < evl; i++) begin
    bit [31:0] address;
    case (dec.mode)
      MODE_STRIDED: address = rs1_value + i * rs2_value;
      MODE_INDEXED: address = rs1_value + source_element(vs2, int'(i), int'(dec.eew));
      default:      address = rs1_value + i * access.width;
    endcase
    access.index.push_back(i);
    access.address.push_back(address);
    access.active.push_back(!masked || snapshot[0][i]);
  end
  if (access.index.size() == 0) return access;

  // A unit-stride access at a misaligned base makes no check at all. Its first
  // active element traps or trims vl, and with none active nothing is accessed.
  if (dec.mode inside {MODE_UNIT, MODE_UNIT_FF} && rs1_value % access.width != 0) return access;

  // One range check over the body, masked-off elements included, from the
  // lower of the first and last element address
  element_checks = 1'b1;
  if (dec.mode != MODE_INDEXED) begin
    bit [31:0] first = access.address[0];
    bit [31:0] last  = access.address[access.address.size() - 1];
    if (dec.mode == MODE_STRIDED && $signed(rs2_value) < 0) begin
      lowest  = {1'b0, last};
      highest = {1'b0, first} + access.width;
    end else begin
      lowest  = {1'b0, first};
      highest = {1'b0, last} + access.width;
    end
    access.has_range = 1'b1;
    access.check_addr.push_back(lowest[31:0]);
    access.check_len.push_back(32'(highest - lowest));
    element_checks = highest > 33'h1_0000_0000 || in_deny(lowest[31:0], 32'(highest - lowest));
  end

  // Element checks up to the first failing element. The active elements after
  // it may be checked as well, and their answers are ignored.
  if (element_checks) begin
    bit failed = 1'b0;
    foreach (access.address[k]) begin
      if (!access.active[k]) continue;
      if (failed) begin
        access.extra_addr.push_back(access.address[k]);
        continue;
      end
      access.check_addr.push_back(access.address[k]);
      access.check_len.push_back(access.width);
      failed = access.address[k] % access.width != 0 || in_deny(access.address[k], access.width);
    end
  end

  // An access that ends at a misaligned element may trap before any check
  foreach (access.address[k]) begin
    if (!access.active[k]) continue;
    if (access.address[k] % access.width != 0) begin
      access.checks_optional = 1'b1;
      break;
    end
    if (in_deny(access.address[k], access.width)) break;
  end
  return access;
endfunction
