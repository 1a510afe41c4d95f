// =============================================================================
// chv_tb_cov.svh : functional cover points of the test plan
// =============================================================================

class chv_tb_cov;

  // ===========================================================================
  // Encodings
  // ===========================================================================

  localparam bit [6:0] OPC_LOAD_FP  = 7'b0000111;
  localparam bit [6:0] OPC_STORE_FP = 7'b0100111;
  localparam bit [6:0] OPC_OP_V     = 7'b1010111;
  localparam bit [6:0] OPC_SYSTEM   = 7'b1110011;

  localparam bit [2:0] F3_OPIVV     = 3'd0;
  localparam bit [2:0] F3_OPFVV     = 3'd1;
  localparam bit [2:0] F3_OPMVV     = 3'd2;
  localparam bit [2:0] F3_OPIVI     = 3'd3;
  localparam bit [2:0] F3_OPIVX     = 3'd4;
  localparam bit [2:0] F3_OPFVF     = 3'd5;
  localparam bit [2:0] F3_OPMVX     = 3'd6;
  localparam bit [2:0] F3_OPCFG     = 3'd7;

  localparam bit [4:0] LUMOP_WHOLE  = 5'b01000;
  localparam bit [4:0] LUMOP_MASK   = 5'b01011;
  localparam bit [4:0] LUMOP_FOF    = 5'b10000;

  // Instruction classes, after the unit that executes them
  localparam int CLASS_ALU    = 0;
  localparam int CLASS_MUL    = 1;
  localparam int CLASS_FP     = 2;
  localparam int CLASS_PERM   = 3;
  localparam int CLASS_LOAD   = 4;
  localparam int CLASS_STORE  = 5;
  localparam int CLASS_CONFIG = 6;
  localparam int CLASS_CSR    = 7;
  localparam int CLASS_OTHER  = 8;

  // Access modes
  localparam int MODE_UNIT    = 0;
  localparam int MODE_STRIDED = 1;
  localparam int MODE_INDEXED = 2;
  localparam int MODE_WHOLE   = 3;
  localparam int MODE_MASK    = 4;
  localparam int MODE_FOF     = 5;

  // Shapes, vsew times 8 plus vlmul
  localparam int SHAPE_E8     = 0;
  localparam int SHAPE_E16    = 8;
  localparam int SHAPE_E32    = 16;
  localparam int LMUL_M1      = 0;
  localparam int LMUL_M2      = 1;
  localparam int LMUL_M4      = 2;
  localparam int LMUL_M8      = 3;
  localparam int LMUL_MF4     = 6;
  localparam int LMUL_MF2     = 7;

  // Access traps, cause times 100 plus mode times 10 plus position
  localparam int LOAD_MISALIGNED  = 400;
  localparam int LOAD_FAULT       = 500;
  localparam int STORE_MISALIGNED = 600;
  localparam int STORE_FAULT      = 700;
  localparam int POSITION_FIRST   = 0;
  localparam int POSITION_LATER   = 1;

  // Busy units and traffic states
  localparam int BUSY_NONE    = 0;
  localparam int BUSY_ALU     = 1;
  localparam int BUSY_MUL     = 2;
  localparam int BUSY_FP      = 3;
  localparam int BUSY_PERM    = 4;
  localparam int BUSY_LSU     = 5;

  localparam int STORE_NONE    = 0;
  localparam int STORE_PENDING = 1;
  localparam int STORE_REQUEST = 2;

  localparam int TRAFFIC_IDLE    = 0;
  localparam int TRAFFIC_ARITH   = 1;
  localparam int TRAFFIC_LOAD    = 2;
  localparam int TRAFFIC_STORE   = 3;
  localparam int TRAFFIC_REQUEST = 4;

  // Meter events, each a counter of the meter
  localparam int EVENT_ZERO_RESOLVE    = 0;
  localparam int EVENT_RESOLVE_ACK     = 1;
  localparam int EVENT_FIRST_ISSUE     = 2;
  localparam int EVENT_ZERO_GRANT      = 3;
  localparam int EVENT_TWO_OUTSTANDING = 4;
  localparam int EVENT_ERROR_RESPONSE  = 5;
  localparam int EVENT_PMP_CHECK       = 6;
  localparam int EVENT_PMP_DENIED      = 7;
  localparam int EVENT_LOAD_HELD       = 8;
  localparam int EVENT_STORE_HELD      = 9;
  localparam int EVENT_STOP_IDLE       = 10;
  localparam int EVENT_STOP_FINISHED   = 11;
  localparam int EVENT_STOP_DISCARDED  = 12;
  localparam int EVENT_STOP_PARTIAL    = 13;
  localparam int EVENT_RESTART_VSTART  = 14;
  localparam int EVENT_STATE_CHECK     = 15;
  localparam int EVENT_REMOVED_RESOLVE = 16;
  localparam int EVENT_FLAG_STROBE     = 17;
  localparam int EVENT_STROBE_ON_WRITE = 18;
  localparam int EVENTS                = 19;

  // ===========================================================================
  // Sampled values
  // ===========================================================================

  int instr_class;
  int shape;
  int fp_lmul;
  bit masked;
  bit vstart_nonzero;
  int illegal_class;
  int access_trap;
  int stop_unit;
  int width_unit;
  int kill_store;
  int reset_traffic;
  int meter_event;

  // ===========================================================================
  // Cover groups
  // ===========================================================================

  // Executed instructions by SEW and LMUL, FP16 on its own at SEW 16
  covergroup cg_shape;
    cp_class : coverpoint instr_class {
      bins alu   = {CLASS_ALU};
      bins mul   = {CLASS_MUL};
      bins perm  = {CLASS_PERM};
      bins load  = {CLASS_LOAD};
      bins store = {CLASS_STORE};
    }
    cp_shape : coverpoint shape {
      bins e8_mf4  = {SHAPE_E8 + LMUL_MF4};
      bins e8_mf2  = {SHAPE_E8 + LMUL_MF2};
      bins e8_m1   = {SHAPE_E8 + LMUL_M1};
      bins e8_m2   = {SHAPE_E8 + LMUL_M2};
      bins e8_m4   = {SHAPE_E8 + LMUL_M4};
      bins e8_m8   = {SHAPE_E8 + LMUL_M8};
      bins e16_mf2 = {SHAPE_E16 + LMUL_MF2};
      bins e16_m1  = {SHAPE_E16 + LMUL_M1};
      bins e16_m2  = {SHAPE_E16 + LMUL_M2};
      bins e16_m4  = {SHAPE_E16 + LMUL_M4};
      bins e16_m8  = {SHAPE_E16 + LMUL_M8};
      bins e32_m1  = {SHAPE_E32 + LMUL_M1};
      bins e32_m2  = {SHAPE_E32 + LMUL_M2};
      bins e32_m4  = {SHAPE_E32 + LMUL_M4};
      bins e32_m8  = {SHAPE_E32 + LMUL_M8};
    }
    x_class_shape : cross cp_class, cp_shape;
  endgroup

  covergroup cg_fp_shape;
    cp_fp_lmul : coverpoint fp_lmul {
      bins e16_mf2 = {LMUL_MF2};
      bins e16_m1  = {LMUL_M1};
      bins e16_m2  = {LMUL_M2};
      bins e16_m4  = {LMUL_M4};
      bins e16_m8  = {LMUL_M8};
    }
  endgroup

  // Masked and nonzero-vstart execution
  covergroup cg_exec;
    cp_class : coverpoint instr_class {
      bins alu   = {CLASS_ALU};
      bins mul   = {CLASS_MUL};
      bins fp    = {CLASS_FP};
      bins perm  = {CLASS_PERM};
      bins load  = {CLASS_LOAD};
      bins store = {CLASS_STORE};
    }
    cp_masked : coverpoint masked {
      bins unmasked = {1'b0};
      bins masked   = {1'b1};
    }
    cp_vstart : coverpoint vstart_nonzero {
      bins zero    = {1'b0};
      bins nonzero = {1'b1};
    }
    x_class_masked : cross cp_class, cp_masked;
    x_class_vstart : cross cp_class, cp_vstart;
  endgroup

  // Illegal-instruction traps by class
  covergroup cg_illegal;
    cp_illegal : coverpoint illegal_class {
      bins arith  = {CLASS_ALU, CLASS_MUL, CLASS_FP, CLASS_PERM};
      bins load   = {CLASS_LOAD};
      bins store  = {CLASS_STORE};
      bins csr    = {CLASS_CSR};
    }
  endgroup

  // Access traps by cause, access mode and element. Misaligned traps of a
  // unit-stride or whole-register access always come at the first element,
  // because every element shares the alignment of the base. Masks and
  // whole-register stores move bytes (EEW 8) and are never misaligned.
  covergroup cg_access_trap;
    cp_access_trap : coverpoint access_trap {
      bins load_misaligned_unit_first     = {LOAD_MISALIGNED + MODE_UNIT * 10 + POSITION_FIRST};
      bins load_misaligned_strided_first  = {LOAD_MISALIGNED + MODE_STRIDED * 10 + POSITION_FIRST};
      bins load_misaligned_strided_later  = {LOAD_MISALIGNED + MODE_STRIDED * 10 + POSITION_LATER};
      bins load_misaligned_indexed_first  = {LOAD_MISALIGNED + MODE_INDEXED * 10 + POSITION_FIRST};
      bins load_misaligned_indexed_later  = {LOAD_MISALIGNED + MODE_INDEXED * 10 + POSITION_LATER};
      bins load_misaligned_whole_first    = {LOAD_MISALIGNED + MODE_WHOLE * 10 + POSITION_FIRST};
      bins load_misaligned_fof_first      = {LOAD_MISALIGNED + MODE_FOF * 10 + POSITION_FIRST};
      bins load_fault_unit_first          = {LOAD_FAULT + MODE_UNIT * 10 + POSITION_FIRST};
      bins load_fault_unit_later          = {LOAD_FAULT + MODE_UNIT * 10 + POSITION_LATER};
      bins load_fault_strided_first       = {LOAD_FAULT + MODE_STRIDED * 10 + POSITION_FIRST};
      bins load_fault_strided_later       = {LOAD_FAULT + MODE_STRIDED * 10 + POSITION_LATER};
      bins load_fault_indexed_first       = {LOAD_FAULT + MODE_INDEXED * 10 + POSITION_FIRST};
      bins load_fault_indexed_later       = {LOAD_FAULT + MODE_INDEXED * 10 + POSITION_LATER};
      bins load_fault_whole_first         = {LOAD_FAULT + MODE_WHOLE * 10 + POSITION_FIRST};
      bins load_fault_whole_later         = {LOAD_FAULT + MODE_WHOLE * 10 + POSITION_LATER};
      bins load_fault_mask_first          = {LOAD_FAULT + MODE_MASK * 10 + POSITION_FIRST};
      bins load_fault_mask_later          = {LOAD_FAULT + MODE_MASK * 10 + POSITION_LATER};
      bins load_fault_fof_first           = {LOAD_FAULT + MODE_FOF * 10 + POSITION_FIRST};
      bins store_misaligned_unit_first    = {STORE_MISALIGNED + MODE_UNIT * 10 + POSITION_FIRST};
      bins store_misaligned_strided_first = {STORE_MISALIGNED + MODE_STRIDED * 10 + POSITION_FIRST};
      bins store_misaligned_strided_later = {STORE_MISALIGNED + MODE_STRIDED * 10 + POSITION_LATER};
      bins store_misaligned_indexed_first = {STORE_MISALIGNED + MODE_INDEXED * 10 + POSITION_FIRST};
      bins store_misaligned_indexed_later = {STORE_MISALIGNED + MODE_INDEXED * 10 + POSITION_LATER};
      bins store_fault_unit_first         = {STORE_FAULT + MODE_UNIT * 10 + POSITION_FIRST};
      bins store_fault_unit_later         = {STORE_FAULT + MODE_UNIT * 10 + POSITION_LATER};
      bins store_fault_strided_first      = {STORE_FAULT + MODE_STRIDED * 10 + POSITION_FIRST};
      bins store_fault_strided_later      = {STORE_FAULT + MODE_STRIDED * 10 + POSITION_LATER};
      bins store_fault_indexed_first      = {STORE_FAULT + MODE_INDEXED * 10 + POSITION_FIRST};
      bins store_fault_indexed_later      = {STORE_FAULT + MODE_INDEXED * 10 + POSITION_LATER};
      bins store_fault_whole_first        = {STORE_FAULT + MODE_WHOLE * 10 + POSITION_FIRST};
      bins store_fault_whole_later        = {STORE_FAULT + MODE_WHOLE * 10 + POSITION_LATER};
      bins store_fault_mask_first         = {STORE_FAULT + MODE_MASK * 10 + POSITION_FIRST};
      bins store_fault_mask_later         = {STORE_FAULT + MODE_MASK * 10 + POSITION_LATER};
    }
  endgroup

  // Stops and width switches, once per busy unit
  covergroup cg_stop;
    cp_stop_unit : coverpoint stop_unit {
      bins none = {BUSY_NONE};
      bins alu  = {BUSY_ALU};
      bins mul  = {BUSY_MUL};
      bins fp   = {BUSY_FP};
      bins perm = {BUSY_PERM};
      bins lsu  = {BUSY_LSU};
    }
  endgroup

  covergroup cg_width;
    cp_width_unit : coverpoint width_unit {
      bins none = {BUSY_NONE};
      bins alu  = {BUSY_ALU};
      bins mul  = {BUSY_MUL};
      bins fp   = {BUSY_FP};
      bins perm = {BUSY_PERM};
      bins lsu  = {BUSY_LSU};
    }
  endgroup

  covergroup cg_kill;
    cp_kill_store : coverpoint kill_store {
      bins no_store      = {STORE_NONE};
      bins store_pending = {STORE_PENDING};
      bins store_request = {STORE_REQUEST};
    }
  endgroup

  // Resets, once per traffic state of the cycle before
  covergroup cg_reset;
    cp_reset_traffic : coverpoint reset_traffic {
      bins idle    = {TRAFFIC_IDLE};
      bins arith   = {TRAFFIC_ARITH};
      bins load    = {TRAFFIC_LOAD};
      bins store   = {TRAFFIC_STORE};
      bins request = {TRAFFIC_REQUEST};
    }
  endgroup

  // Events that the meter counts, once per cycle in which its counter moves
  covergroup cg_meter;
    cp_meter_event : coverpoint meter_event {
      bins zero_delay_resolve     = {EVENT_ZERO_RESOLVE};
      bins resolve_and_ack        = {EVENT_RESOLVE_ACK};
      bins first_cycle_issue      = {EVENT_FIRST_ISSUE};
      bins zero_delay_grant       = {EVENT_ZERO_GRANT};
      bins two_outstanding        = {EVENT_TWO_OUTSTANDING};
      bins error_response         = {EVENT_ERROR_RESPONSE};
      bins pmp_check              = {EVENT_PMP_CHECK};
      bins pmp_denied             = {EVENT_PMP_DENIED};
      bins scalar_load_held       = {EVENT_LOAD_HELD};
      bins scalar_store_held      = {EVENT_STORE_HELD};
      bins stop_idle              = {EVENT_STOP_IDLE};
      bins stop_finished          = {EVENT_STOP_FINISHED};
      bins stop_discarded         = {EVENT_STOP_DISCARDED};
      bins stop_partial           = {EVENT_STOP_PARTIAL};
      bins restart_vstart_nonzero = {EVENT_RESTART_VSTART};
      bins state_check            = {EVENT_STATE_CHECK};
      bins resolve_of_removed     = {EVENT_REMOVED_RESOLVE};
      bins flag_strobe            = {EVENT_FLAG_STROBE};
      bins strobe_on_write        = {EVENT_STROBE_ON_WRITE};
    }
  endgroup

  // ===========================================================================
  // State
  // ===========================================================================

  virtual chv_tb_if vif;
  chv_tb_core       core;
  chv_tb_meter      meter;
  chv_ref_model     model;

  int unsigned outstanding;
  bit          last_rst_n;
  bit          last_stop_req;
  bit          last_half;
  bit          half_known;

  // Traffic of the previous cycle, for the reset that clears it
  bit          last_idle;
  bit          last_vaccess;
  bit          last_vstore;
  int unsigned last_outstanding;
  bit          last_busy[BUSY_LSU + 1];
  int unsigned last_counts[EVENTS];

  function new(virtual chv_tb_if vif, chv_tb_core core, chv_ref_model model);
    this.vif   = vif;
    this.core  = core;
    this.meter = core.meter;
    this.model = model;
    cg_shape       = new();
    cg_fp_shape    = new();
    cg_exec        = new();
    cg_illegal     = new();
    cg_access_trap = new();
    cg_stop        = new();
    cg_width       = new();
    cg_kill        = new();
    cg_reset       = new();
    cg_meter       = new();
  endfunction

  // ===========================================================================
  // Decode
  // ===========================================================================

  static function int class_of(bit [31:0] instr);
    bit [5:0] funct6 = instr[31:26];
    bit [2:0] funct3 = instr[14:12];

    case (instr[6:0])
      OPC_LOAD_FP:  return CLASS_LOAD;
      OPC_STORE_FP: return CLASS_STORE;
      OPC_SYSTEM:   return CLASS_CSR;
      OPC_OP_V:     ;
      default:      return CLASS_OTHER;
    endcase

    case (funct3)
      F3_OPCFG: return CLASS_CONFIG;

      F3_OPIVV, F3_OPIVX, F3_OPIVI: begin
        if (funct6 inside {6'b001100, 6'b001110, 6'b001111, 6'b010111}) return CLASS_PERM;
        if (funct6 == 6'b100111) return (funct3 == F3_OPIVI) ? CLASS_PERM : CLASS_MUL;
        return CLASS_ALU;
      end

      F3_OPMVV, F3_OPMVX: begin
        if (funct6[5:4] == 2'b10 || funct6[5:3] == 3'b111) return CLASS_MUL;
        if (funct6 inside {6'b001110, 6'b001111, 6'b010000, 6'b010100, 6'b010111}) return CLASS_PERM;
        return CLASS_ALU;
      end

      default: begin
        if (funct6 inside {6'b001110, 6'b001111, 6'b010000, 6'b010111}) return CLASS_PERM;
        return CLASS_FP;
      end
    endcase
  endfunction

  static function int mode_of(bit [31:0] instr);
    case (instr[27:26])
      2'b00: begin
        case (instr[24:20])
          LUMOP_WHOLE: return MODE_WHOLE;
          LUMOP_MASK:  return MODE_MASK;
          LUMOP_FOF:   return MODE_FOF;
          default:     return MODE_UNIT;
        endcase
      end
      2'b10:   return MODE_STRIDED;
      default: return MODE_INDEXED;
    endcase
  endfunction

  static function int busy_of(int of_class);
    case (of_class)
      CLASS_ALU:               return BUSY_ALU;
      CLASS_MUL:               return BUSY_MUL;
      CLASS_FP:                return BUSY_FP;
      CLASS_PERM:              return BUSY_PERM;
      CLASS_LOAD, CLASS_STORE: return BUSY_LSU;
      default:                 return BUSY_NONE;
    endcase
  endfunction

  // Units with an unacknowledged instruction of their class, and the
  // load-store unit also while a vector access is pending
  function void busy_units(output bit busy[BUSY_LSU + 1]);
    foreach (busy[unit]) busy[unit] = 0;
    foreach (core.window[i]) busy[busy_of(class_of(core.window[i].instr))] = 1;
    if (vif.vaccess_pending === 1'b1) busy[BUSY_LSU] = 1;
    busy[BUSY_NONE] = 0;
  endfunction

  // ===========================================================================
  // Sampling, each cycle before the core model takes its outputs
  // ===========================================================================

  function void sample(int cycle);
    bit busy[BUSY_LSU + 1];

    sample_meter();
    if (vif.rst_n !== 1'b1) begin
      if (last_rst_n) sample_reset();
      last_rst_n    = 0;
      outstanding   = 0;
      last_stop_req = 0;
      half_known    = 0;
      return;
    end
    last_rst_n = 1;

    if (vif.report_valid === 1'b1 && core.window.size() != 0 && !core.window[0].synthetic &&
        core.window[0].tag == vif.report_tag) begin
      if (vif.report_trap === 1'b1) sample_trap(core.window[0].instr);
      else sample_execution(core.window[0].instr);
    end

    busy_units(busy);
    if (vif.stop_req === 1'b1 && !last_stop_req) begin
      stop_unit = BUSY_NONE;
      foreach (busy[unit]) begin
        if (busy[unit]) begin
          stop_unit = unit;
          cg_stop.sample();
        end
      end
      if (stop_unit == BUSY_NONE) cg_stop.sample();
    end
    last_stop_req = vif.stop_req === 1'b1;

    if (half_known && vif.half_active !== last_half) begin
      width_unit = BUSY_NONE;
      foreach (busy[unit]) begin
        if (busy[unit]) begin
          width_unit = unit;
          cg_width.sample();
        end
      end
      if (width_unit == BUSY_NONE) cg_width.sample();
    end
    last_half  = vif.half_active === 1'b1;
    half_known = 1;

    // A kill in a trap-report or stop-done cycle names a removed instruction
    if (vif.resolve_valid === 1'b1 && vif.resolve_kill === 1'b1 &&
        !(vif.report_valid === 1'b1 && vif.report_trap === 1'b1) && vif.stop_done !== 1'b1) begin
      kill_store = (vif.vstore_pending !== 1'b1) ? STORE_NONE :
                   (outstanding > 0) ? STORE_REQUEST : STORE_PENDING;
      cg_kill.sample();
    end

    if (vif.mem_req === 1'b1 && vif.mem_gnt === 1'b1) outstanding++;
    if (vif.mem_rvalid === 1'b1 && outstanding > 0) outstanding--;

    last_idle        = vif.idle === 1'b1;
    last_vaccess     = vif.vaccess_pending === 1'b1;
    last_vstore      = vif.vstore_pending === 1'b1;
    last_outstanding = outstanding;
    last_busy        = busy;
  endfunction

  // The model has executed every older instruction, so it holds the vtype and
  // vstart in effect for the one being reported
  function void sample_execution(bit [31:0] instr);
    instr_class = class_of(instr);
    if (!(instr_class inside {CLASS_ALU, CLASS_MUL, CLASS_FP, CLASS_PERM, CLASS_LOAD, CLASS_STORE})) return;
    if (model.vtype[31]) return;

    shape = int'(model.vtype[5:3]) * 8 + int'(model.vtype[2:0]);
    if (instr_class == CLASS_FP) begin
      if (shape - int'(model.vtype[2:0]) == SHAPE_E16) begin
        fp_lmul = int'(model.vtype[2:0]);
        cg_fp_shape.sample();
      end
    end else begin
      cg_shape.sample();
    end

    masked         = !instr[25];
    vstart_nonzero = model.vstart != 0;
    cg_exec.sample();
  endfunction

  function void sample_trap(bit [31:0] instr);
    int of_class = class_of(instr);
    int position = (vif.report_vstart == 7'(model.vstart)) ? POSITION_FIRST : POSITION_LATER;

    case (vif.report_cause)
      4'd2: begin
        illegal_class = of_class;
        cg_illegal.sample();
      end
      4'd4: access_trap = LOAD_MISALIGNED;
      4'd5: access_trap = LOAD_FAULT;
      4'd6: access_trap = STORE_MISALIGNED;
      4'd7: access_trap = STORE_FAULT;
      default: ;
    endcase
    if (vif.report_cause inside {4'd4, 4'd5, 4'd6, 4'd7} && of_class inside {CLASS_LOAD, CLASS_STORE}) begin
      access_trap += mode_of(instr) * 10 + position;
      cg_access_trap.sample();
    end
  endfunction

  // The traffic that the reset meets is that of the last cycle before it
  function void sample_reset();
    sample_traffic(last_idle, TRAFFIC_IDLE);
    sample_traffic(last_busy[BUSY_ALU] || last_busy[BUSY_MUL] || last_busy[BUSY_FP] ||
                      last_busy[BUSY_PERM], TRAFFIC_ARITH);
    sample_traffic(last_vaccess && !last_vstore, TRAFFIC_LOAD);
    sample_traffic(last_vstore, TRAFFIC_STORE);
    sample_traffic(last_outstanding > 0, TRAFFIC_REQUEST);
  endfunction

  function void sample_traffic(bit present, int state);
    if (!present) return;
    reset_traffic = state;
    cg_reset.sample();
  endfunction

  // ===========================================================================
  // Meter events
  // ===========================================================================

  function void meter_counts(output int unsigned counts[EVENTS]);
    counts[EVENT_ZERO_RESOLVE]    = meter.count_zero_resolve;
    counts[EVENT_RESOLVE_ACK]     = meter.count_resolve_ack;
    counts[EVENT_FIRST_ISSUE]     = meter.count_first_issue;
    counts[EVENT_ZERO_GRANT]      = meter.count_zero_grant;
    counts[EVENT_TWO_OUTSTANDING] = meter.count_two_out;
    counts[EVENT_ERROR_RESPONSE]  = meter.count_errors;
    counts[EVENT_PMP_CHECK]       = meter.count_pmp_checks;
    counts[EVENT_PMP_DENIED]      = meter.count_pmp_denied;
    counts[EVENT_LOAD_HELD]       = meter.count_load_held;
    counts[EVENT_STORE_HELD]      = meter.count_store_held;
    counts[EVENT_STOP_IDLE]       = meter.count_stop_idle;
    counts[EVENT_STOP_FINISHED]   = meter.count_stop_finished;
    counts[EVENT_STOP_DISCARDED]  = meter.count_stop_discard;
    counts[EVENT_STOP_PARTIAL]    = meter.count_stop_partial;
    counts[EVENT_RESTART_VSTART]  = meter.count_stop_vstart;
    counts[EVENT_STATE_CHECK]     = meter.count_stop_checks;
    counts[EVENT_REMOVED_RESOLVE] = meter.count_removed;
    counts[EVENT_FLAG_STROBE]     = meter.count_strobes;
    counts[EVENT_STROBE_ON_WRITE] = meter.count_strobe_write;
  endfunction

  function void sample_meter();
    int unsigned counts[EVENTS];
    meter_counts(counts);
    foreach (counts[index]) begin
      if (counts[index] != last_counts[index]) begin
        meter_event = index;
        cg_meter.sample();
      end
    end
    last_counts = counts;
  endfunction

endclass
