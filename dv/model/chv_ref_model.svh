// =============================================================================
// chv_ref_model.svh : architectural state, CSRs and dispatch
// =============================================================================

// Body elements of a load or store at issue, and the PMP checks that the
// interface specification defines for it
class chv_ref_access;
  bit          valid;
  bit          write;
  bit          fault_first;
  int unsigned width;
  int unsigned index[$];
  bit [31:0]   address[$];
  bit          active[$];

  // Checks in order: the range check, if any, then element checks up to the
  // first failing element
  bit [31:0]   check_addr[$];
  bit [31:0]   check_len[$];
  bit          checks_optional;

  // Later active elements, which may be checked after a failing one
  bit [31:0]   extra_addr[$];
  bit          has_range;

  function int first_active();
    foreach (active[k]) begin
      if (active[k]) return k;
    end
    return -1;
  endfunction
endclass

class chv_ref_model;

  // ===========================================================================
  // Architectural state
  // ===========================================================================

  bit [127:0]   vreg[32];
  bit [31:0]    vl, vtype, vstart, vxrm, vxsat, frm, fflags;
  chv_mem_image mem;
  bit [7:0]     hart_id;

  int           last_vregs[$];
  int unsigned  last_mem_addr[$];
  byte unsigned last_mem_data[$];

  // Units and load-store modes in the release
  bit           alu_built        = 1'b1;
  bit           mul_built        = 1'b1;
  bit           fpu_built        = 1'b1;
  bit           perm_built       = 1'b1;
  bit           unit_built       = 1'b1;
  bit           unit_ff_built    = 1'b1;
  bit           strided_built    = 1'b1;
  bit           indexed_built    = 1'b1;
  bit           whole_built      = 1'b1;
  bit           mask_built       = 1'b1;

  // Memory regions, inclusive byte bounds
  int unsigned  deny_lo[$],  deny_hi[$];
  int unsigned  error_lo[$], error_hi[$];

  // ===========================================================================
  // Current instruction
  // ===========================================================================

  protected bit [31:0]    instruction;
  protected bit [31:0]    rs1_value;
  protected bit [31:0]    rs2_value;
  protected bit [31:0]    frs1_value;
  protected ref_decoded_t dec;
  protected int           vd, vs1, vs2;
  protected bit           vm;
  protected int           sew;
  protected int           lmul_log2;
  protected bit [127:0]   snapshot[32];
  protected bit [31:0]    scalar_result;
  protected bit           has_scalar;
  protected int unsigned  element_stop = 32'hFFFF_FFFF;

  // Argument names follow the testbench contract and shadow the members on purpose
  /* verilator lint_off VARHIDDEN */
  function new(chv_mem_image mem, bit [7:0] hart_id);
    this.mem     = mem;
    this.hart_id = hart_id;
    foreach (vreg[r]) vreg[r] = '0;
    reset();
  endfunction
  /* verilator lint_on VARHIDDEN */

  function void reset();
    vl     = 0;
    vtype  = 32'h8000_0000;
    vstart = 0;
    vxrm   = 0;
    vxsat  = 0;
    frm    = 0;
    fflags = 0;
  endfunction

  function void set_pmp_deny(int unsigned lo, int unsigned hi);
    deny_lo.push_back(lo);
    deny_hi.push_back(hi);
  endfunction

  function void set_error_region(int unsigned lo, int unsigned hi);
    error_lo.push_back(lo);
    error_hi.push_back(hi);
  endfunction

  function void clear_pmp_deny(int unsigned lo, int unsigned hi);
    foreach (deny_lo[k]) begin
      if (deny_lo[k] == lo && deny_hi[k] == hi) begin
        deny_lo.delete(k);
        deny_hi.delete(k);
        return;
      end
    end
  endfunction

  function void clear_error_region(int unsigned lo, int unsigned hi);
    foreach (error_lo[k]) begin
      if (error_lo[k] == lo && error_hi[k] == hi) begin
        error_lo.delete(k);
        error_hi.delete(k);
        return;
      end
    end
  endfunction

  function void accrue_fflags(bit [4:0] flags);
    fflags = fflags | 32'(flags);
  endfunction

  // ===========================================================================
  // Method prototypes
  // ===========================================================================

  extern function ref_decoded_t decode(bit [31:0] word);
  extern protected function bit  legal_arith();
  extern protected function void run_arith();
  extern protected function void run_single();
  extern protected function void run_mask_out();
  extern protected function void run_wide();
  extern protected function void run_narrow();
  extern protected function void run_extend();
  extern protected function void run_mask_logic();
  extern protected function void run_reduce();
  extern protected function bit [31:0] scalar_operand();
  extern protected function bit [31:0] operand_one(int index, int width);
  extern protected function bit [31:0] source_element(int base, int index, int eew);
  extern protected function bit  source_active(int index);
  extern protected function longint round_shift(longint value, int shift);
  extern static function longint signed_of(bit [31:0] value, int width);
  extern static function longint unsigned_of(bit [31:0] value, int width);
  extern static function longint clamp_signed(longint value, int width, inout bit saturated);
  extern static function longint clamp_unsigned(longint value, int width, inout bit saturated);
  extern protected function bit [31:0] single_op(bit [31:0] a, bit [31:0] b, bit [31:0] d,
                                                 bit carry, inout bit saturated);
  extern protected function bit  legal_memory();
  extern protected function bit  in_deny(int unsigned address, int unsigned size);
  extern protected function bit  in_error(int unsigned address);
  extern protected function chv_ref_outcome_t run_memory();
  extern function chv_ref_access access_of(bit [31:0] instr, bit [31:0] rs1, bit [31:0] rs2);
  extern protected function bit  legal_float();
  extern protected function int  float_rounding();
  extern protected function void run_float();
  extern protected function bit [31:0] float_single(bit [31:0] a, bit [31:0] b, bit [31:0] d,
                                                    inout bit [4:0] flags);
  extern protected function bit  float_compare(bit [15:0] a, bit [15:0] b, inout bit [4:0] flags);
  extern protected function void run_float_reduce(inout bit [4:0] flags);
  extern protected function bit  legal_perm();
  extern protected function void run_perm();

  // ===========================================================================
  // Top level
  // ===========================================================================

  function bit supported(bit [31:0] word);
    ref_decoded_t d = decode(word);
    if (!d.known) return 1'b0;
    case (d.group)
      GROUP_CONFIG, GROUP_CSR: return 1'b1;
      GROUP_ALU:  return alu_built;
      GROUP_MUL:  return mul_built;
      GROUP_FPU:  return fpu_built;
      GROUP_PERM: return perm_built;
      GROUP_LSU: begin
        case (d.mode)
          MODE_UNIT:    return unit_built;
          MODE_UNIT_FF: return unit_ff_built;
          MODE_STRIDED: return strided_built;
          MODE_INDEXED: return indexed_built;
          MODE_WHOLE:   return whole_built;
          MODE_MASK:    return mask_built;
          default:      return 1'b0;
        endcase
      end
      default: return 1'b0;
    endcase
  endfunction

  function chv_ref_outcome_t execute(bit [31:0] instr, bit [31:0] rs1, bit [31:0] rs2, bit [31:0] frs1,
                                     bit half_active);
    chv_ref_outcome_t outcome;

    last_vregs.delete();
    last_mem_addr.delete();
    last_mem_data.delete();

    instruction = instr;
    rs1_value   = rs1;
    rs2_value   = rs2;
    frs1_value  = frs1;
    dec         = decode(instr);
    vd          = int'(instr[11:7]);
    vs1         = int'(instr[19:15]);
    vs2         = int'(instr[24:20]);
    vm          = instr[25];
    sew         = 8 << vtype[5:3];
    lmul_log2   = lmul_field_log2(vtype[2:0]);

    has_scalar    = 1'b0;
    scalar_result = '0;

    if (!supported(instr)) return illegal();

    case (dec.group)
      GROUP_CONFIG: outcome = run_setvl();
      GROUP_CSR:    outcome = run_csr(half_active);
      GROUP_LSU:    outcome = run_memory();
      default: begin
        if (!legal_arith()) return illegal();
        run_arith();
        vstart  = 0;
        outcome = has_scalar ? with_result(scalar_result) : no_trap();
      end
    endcase
    return outcome;
  endfunction

  // ===========================================================================
  // Interrupt stop
  // ===========================================================================

  // Instructions that the block restarts from element zero
  function bit restarts_whole(ref_decoded_t d);
    if (d.shape == SHAPE_REDUCE || d.shape == SHAPE_REDUCE_WIDE) return 1'b1;
    return d.op inside {OP_COMPRESS, OP_CPOP, OP_FIRST, OP_MSBF, OP_MSIF, OP_MSOF, OP_IOTA};
  endfunction

  // Upper element bound of a loop over count elements
  protected function int unsigned body_end(int unsigned count);
    return (count < element_stop) ? count : element_stop;
  endfunction

  // Elements from vstart up to stop_vstart - 1 take effect, and vstart is left at stop_vstart.
  // An instruction that restarts from element zero takes effect only when it had finished.
  function chv_ref_outcome_t execute_partial(bit [31:0] instr, bit [31:0] rs1, bit [31:0] rs2,
                                             bit [31:0] frs1, bit half_active, int unsigned stop_vstart);
    chv_ref_outcome_t outcome;
    ref_decoded_t     d = decode(instr);

    if (d.known && restarts_whole(d) && stop_vstart < vl) begin
      last_vregs.delete();
      last_mem_addr.delete();
      last_mem_data.delete();
      vstart = stop_vstart;
      return no_trap();
    end

    element_stop = stop_vstart;
    outcome      = execute(instr, rs1, rs2, frs1, half_active);
    element_stop = 32'hFFFF_FFFF;
    if (!outcome.trap) vstart = stop_vstart;
    return outcome;
  endfunction

  // ===========================================================================
  // Outcomes
  // ===========================================================================

  protected function chv_ref_outcome_t no_trap();
    chv_ref_outcome_t outcome;
    outcome.trap       = 1'b0;
    outcome.cause      = 0;
    outcome.tval       = '0;
    outcome.vstart     = 0;
    outcome.result     = '0;
    outcome.has_result = 1'b0;
    return outcome;
  endfunction

  protected function chv_ref_outcome_t trap(int unsigned cause, bit [31:0] value);
    chv_ref_outcome_t outcome = no_trap();
    outcome.trap   = 1'b1;
    outcome.cause  = cause;
    outcome.tval   = value;
    outcome.vstart = vstart;
    return outcome;
  endfunction

  // The vstart CSR is left as it was, and the report carries it
  protected function chv_ref_outcome_t illegal();
    return trap(CAUSE_ILLEGAL, instruction);
  endfunction

  protected function chv_ref_outcome_t with_result(bit [31:0] value);
    chv_ref_outcome_t outcome = no_trap();
    outcome.result     = value;
    outcome.has_result = 1'b1;
    return outcome;
  endfunction

  // ===========================================================================
  // vtype helpers
  // ===========================================================================

  static function int lmul_field_log2(bit [2:0] field);
    return (field[2]) ? int'(field) - 8 : int'(field);
  endfunction

  static function int log2_of(int value);
    int result = 0;
    while ((1 << (result + 1)) <= value) result++;
    return result;
  endfunction

  static function bit vtype_illegal(bit [31:0] value);
    int sew_log2;
    int lmul;
    if (value[31:8] != 0) return 1'b1;
    if (value[5:3] > 3'd2) return 1'b1;
    if (value[2:0] == 3'd4) return 1'b1;
    sew_log2 = 3 + int'(value[5:3]);
    lmul     = lmul_field_log2(value[2:0]);
    return lmul < sew_log2 - log2_of(REF_ELEN);
  endfunction

  static function int unsigned vlmax_of(bit [31:0] value);
    int shift;
    if (value[31]) return 0;
    shift = log2_of(REF_VLEN) - (3 + int'(value[5:3])) + lmul_field_log2(value[2:0]);
    return (shift < 0) ? 0 : (1 << shift);
  endfunction

  protected function bit vtype_ok();
    return !vtype[31];
  endfunction

  // ===========================================================================
  // vsetvl family
  // ===========================================================================

  protected function chv_ref_outcome_t run_setvl();
    bit [31:0]   new_vtype;
    int unsigned avl;
    int unsigned vlmax;
    bit          keep_vl = 1'b0;
    int          rd      = int'(instruction[11:7]);
    int          rs1     = int'(instruction[19:15]);

    if (instruction[31:30] == 2'b11) begin
      new_vtype = 32'(instruction[29:20]);
      avl       = 32'(instruction[19:15]);
    end else begin
      new_vtype = instruction[31] ? rs2_value : 32'(instruction[30:20]);
      if (rs1 != 0) avl = rs1_value;
      else if (rd != 0) avl = 32'hFFFF_FFFF;
      else keep_vl = 1'b1;
    end

    vlmax = vlmax_of(new_vtype);
    if (vtype_illegal(new_vtype) || (keep_vl && vlmax != vlmax_of(vtype))) begin
      vtype = 32'h8000_0000;
      vl    = 0;
    end else begin
      vtype = new_vtype;
      if (!keep_vl) vl = (avl < vlmax) ? avl : vlmax;
    end

    vstart = 0;
    return with_result(vl);
  endfunction

  // ===========================================================================
  // CSR access
  // ===========================================================================

  protected function bit csr_read(bit [11:0] address, bit half_active, output bit [31:0] value);
    case (address)
      12'h001: value = fflags & 32'h1F;
      12'h002: value = frm & 32'h7;
      12'h003: value = ((frm & 32'h7) << 5) | (fflags & 32'h1F);
      12'h008: value = vstart;
      12'h009: value = vxsat & 32'h1;
      12'h00A: value = vxrm & 32'h3;
      12'h00F: value = ((vxrm & 32'h3) << 1) | (vxsat & 32'h1);
      12'hC20: value = vl;
      12'hC21: value = vtype;
      12'hC22: value = REF_VLENB;
      12'hFC0: value = {7'b0, half_active, 6'b0, 1'b1, 1'b1, 8'(REF_VLENB), hart_id};
      default: begin
        value = '0;
        return 1'b0;
      end
    endcase
    return 1'b1;
  endfunction

  protected function void csr_write(bit [11:0] address, bit [31:0] value);
    case (address)
      12'h001: fflags = value & 32'h1F;
      12'h002: frm = value & 32'h7;
      12'h003: begin
        fflags = value & 32'h1F;
        frm    = (value >> 5) & 32'h7;
      end
      12'h008: vstart = value & REF_VSTART_MAX;
      12'h009: vxsat = value & 32'h1;
      12'h00A: vxrm = value & 32'h3;
      12'h00F: begin
        vxsat = value & 32'h1;
        vxrm  = (value >> 1) & 32'h3;
      end
      default: ;
    endcase
  endfunction

  protected function chv_ref_outcome_t run_csr(bit half_active);
    bit [11:0] address   = instruction[31:20];
    bit [2:0]  funct3    = instruction[14:12];
    bit [31:0] operand   = funct3[2] ? 32'(instruction[19:15]) : rs1_value;
    bit        writes    = (funct3[1:0] == 2'b01) || (instruction[19:15] != 0);
    bit        read_only = (address[11:10] == 2'b11);
    bit [31:0] old_value;
    bit [31:0] new_value;

    if (!csr_read(address, half_active, old_value)) return illegal();
    if (writes && read_only) return illegal();

    case (funct3[1:0])
      2'b01:   new_value = operand;
      2'b10:   new_value = old_value | operand;
      default: new_value = old_value & ~operand;
    endcase
    if (writes) csr_write(address, new_value);
    return with_result(old_value);
  endfunction

  // ===========================================================================
  // Register access
  // ===========================================================================

  protected function void note_write(int reg_number);
    foreach (last_vregs[k]) begin
      if (last_vregs[k] == reg_number) return;
    end
    last_vregs.push_back(reg_number);
  endfunction

  // Element index of a group at any EEW, from base reg_number upwards
  function bit [31:0] get_element(int base, int index, int eew);
    int per_register = REF_VLEN / eew;
    int reg_number     = base + index / per_register;
    int offset       = (index % per_register) * eew;
    bit [31:0] value = '0;
    for (int b = 0; b < eew; b++) value[b] = vreg[reg_number % 32][offset+b];
    return value;
  endfunction

  function void set_element(int base, int index, int eew, bit [31:0] value);
    int per_register = REF_VLEN / eew;
    int reg_number     = (base + index / per_register) % 32;
    int offset       = (index % per_register) * eew;
    for (int b = 0; b < eew; b++) vreg[reg_number][offset+b] = value[b];
    note_write(reg_number);
  endfunction

  function bit get_mask(int reg_number, int index);
    return vreg[reg_number][index];
  endfunction

  protected function void set_mask(int reg_number, int index, bit value);
    vreg[reg_number][index] = value;
    note_write(reg_number);
  endfunction

  protected function bit active(int index);
    return vm || vreg[0][index];
  endfunction

  // ===========================================================================
  // Register-group legality
  // ===========================================================================

  static function int group_size(int emul_log2);
    return (emul_log2 <= 0) ? 1 : (1 << emul_log2);
  endfunction

  static function bit aligned(int reg_number, int emul_log2);
    return (reg_number % group_size(emul_log2)) == 0;
  endfunction

  static function bit overlap(int a, int a_log2, int b, int b_log2);
    int a_end = a + group_size(a_log2);
    int b_end = b + group_size(b_log2);
    return (a < b_end) && (b < a_end);
  endfunction

  // Wider destination may hold a narrower source only in its top part, and only for source EMUL >= 1
  static function bit overlap_widen(int dest, int dest_log2, int narrow, int source_log2);
    if (!overlap(dest, dest_log2, narrow, source_log2)) return 1'b0;
    if (source_log2 < 0) return 1'b1;
    return (narrow + group_size(source_log2)) != (dest + group_size(dest_log2)) ||
           (narrow == dest);
  endfunction

  // Narrower destination may sit only at the bottom of a wider source
  static function bit overlap_narrow(int dest, int dest_log2, int wide, int source_log2);
    if (!overlap(dest, dest_log2, wide, source_log2)) return 1'b0;
    return dest != wide;
  endfunction

endclass
