// =============================================================================
// chv_tb_core.svh : RV32IM core model with vector issue
// =============================================================================

class chv_tb_core;

  typedef enum {
    PHASE_RUN,
    PHASE_DRAIN,
    PHASE_EPILOGUE,
    PHASE_DONE
  } phase_e;

  typedef enum {
    STOP_IDLE,
    STOP_WAIT,
    STOP_CHECK
  } stop_e;

  typedef struct {
    bit [4:0]  tag;
    bit [31:0] pc;
    bit [31:0] instr;
    bit [31:0] rs1;
    bit [31:0] rs2;
    bit [31:0] frs1;
    int        accept_cycle;
    int        resolve_due;
    int        resolve_cycle;
    bit        resolved;
    bit        wrong_path;
    bit        synthetic;
    bit        marked;
    bit        has_rd;
    bit [4:0]  rd;
    bit        has_frd;
    bit [4:0]  frd;
    bit        strobe;
    bit [4:0]  strobe_flags;
  } entry_t;

  // ===========================================================================
  // Encodings
  // ===========================================================================

  localparam bit [6:0] OPC_LOAD     = 7'b0000011;
  localparam bit [6:0] OPC_LOAD_FP  = 7'b0000111;
  localparam bit [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam bit [6:0] OPC_OP_IMM   = 7'b0010011;
  localparam bit [6:0] OPC_AUIPC    = 7'b0010111;
  localparam bit [6:0] OPC_STORE    = 7'b0100011;
  localparam bit [6:0] OPC_STORE_FP = 7'b0100111;
  localparam bit [6:0] OPC_OP       = 7'b0110011;
  localparam bit [6:0] OPC_OP_FP    = 7'b1010011;
  localparam bit [6:0] OPC_LUI      = 7'b0110111;
  localparam bit [6:0] OPC_OP_V     = 7'b1010111;
  localparam bit [6:0] OPC_BRANCH   = 7'b1100011;
  localparam bit [6:0] OPC_JALR     = 7'b1100111;
  localparam bit [6:0] OPC_JAL      = 7'b1101111;
  localparam bit [6:0] OPC_SYSTEM   = 7'b1110011;

  localparam bit [31:0] INSTR_ECALL = 32'h0000_0073;
  localparam bit [31:0] INSTR_MRET  = 32'h3020_0073;

  // Testbench hints are slti x0, x0, N
  localparam bit [19:0] HINT_LOW          = 20'h0_2013;
  localparam int        HINT_WRONG_BEGIN  = 1;
  localparam int        HINT_WRONG_END    = 2;
  localparam int        HINT_RESET        = 3;
  localparam int        HINT_MARK         = 4;
  localparam int        HINT_SPAN_BEGIN   = 5;
  localparam int        HINT_SPAN_END     = 6;
  localparam int        HINT_STOP         = 'h100;
  localparam int        HINT_FFLAGS       = 'h200;
  localparam int        HINT_FFLAGS_ACK   = 'h240;
  localparam int        HINT_FAULT        = 'h300;
  localparam int        HINT_HALF         = 'h400;

  // Fault kinds of TB_FAULT(kind, selector), selector in the low five bits
  localparam int        FAULT_DENY_ALL    = 0;
  localparam int        FAULT_DENY_INSIDE = 1;
  localparam int        FAULT_MISALIGN    = 2;
  localparam int        FAULT_TRIM        = 3;
  localparam int        FAULT_BUS_ERROR   = 4;

  localparam bit [31:0] DUMP_BASE   = 32'h0000_f000;
  localparam int        ACK_DELAY_MIN = 3;
  localparam bit [31:0] NO_PC       = 32'hffff_fff0;

  // ===========================================================================
  // State
  // ===========================================================================

  virtual chv_tb_if  vif;
  chv_tb_cfg         cfg;
  chv_tb_meter       meter;
  chv_tb_scoreboard  scoreboard;
  chv_mem_image      image;
  chv_tb_retire_hook hooks[$];
  chv_tb_pmp_checker pmp_checker;
  chv_tb_mem         mem;

  bit [31:0] x[32];
  bit [31:0] f[32];
  bit [31:0] pc;
  bit [31:0] mtvec;
  bit [31:0] mepc;
  bit [31:0] mcause;
  bit [31:0] mtval;
  bit [31:0] mscratch;

  entry_t    window[$];
  entry_t    presented;
  bit        presenting;
  entry_t    epilogue[$];
  bit [4:0]  next_tag;
  phase_e    phase;

  bit        wrong_path;
  bit        wrong_path_closed;
  bit [31:0] resume_pc;
  bit        mark_next;
  bit        reset_request;
  bit        reset_used;
  int        errors;

  // Flag strobe of a scalar FP instruction, now or at an acknowledge
  bit        strobe_now;
  bit [4:0]  strobe_now_flags;
  bit        strobe_next;
  bit [4:0]  strobe_next_flags;
  bit        strobe_driven;
  bit [4:0]  strobe_tag;

  // Interrupt stop
  stop_e     stop_state;
  int        stop_due;
  int        stop_begin;
  int        stop_acks;
  int        stop_hint_delay;
  bit [31:0] stop_hint_pc;
  bit [31:0] stop_due_pc;
  entry_t    check_queue[$];
  bit        stop_hint_used[bit [31:0]];
  bit        trace;
  bit        reset_check;

  // Width pattern of a TB_HALF hint, due in cycle half_due until the
  // environment has run it
  int        half_hint_delay;
  int        half_due;

  // Trap taken, handled once the state check is done
  bit        trap_pending;
  bit        check_at_stop;
  entry_t    trap_entry;
  bit [3:0]  trap_cause;
  bit [31:0] trap_tval;

  // Faults set by hints: a deny region in a free PMP slot, an error region and
  // a base moved off alignment for one instruction
  int        deny_slot;
  bit        deny_active;
  bit [31:0] deny_lo;
  bit [31:0] deny_hi;
  bit [31:0] misalign_pc;
  bit [31:0] misalign_delta;

  // Tally of a run
  int unsigned count_trap_checks;
  int unsigned count_repaired;
  int unsigned count_trims;
  int unsigned count_bus_errors;
  int unsigned count_fault_hints;
  int unsigned count_repaired_mode[7];
  int unsigned count_repaired_masked;
  int unsigned count_misaligned_eew[3];

  function new(virtual chv_tb_if vif, chv_tb_cfg cfg, chv_tb_meter meter,
               chv_tb_scoreboard scoreboard, chv_mem_image image);
    this.vif        = vif;
    this.cfg        = cfg;
    this.meter      = meter;
    this.scoreboard = scoreboard;
    this.image      = image;
    next_tag        = 0;
    pmp_checker     = new(vif);
    trace           = $test$plusargs("CORE_TRACE");
    deny_slot       = -1;
    for (int r = 1; r >= 0; r--) begin
      if (!cfg.deny_enable[r]) deny_slot = r;
    end
    restart();
  endfunction

  function void add_hook(chv_tb_retire_hook hook);
    hooks.push_back(hook);
  endfunction

  function void restart();
    foreach (x[i]) x[i] = 0;
    foreach (f[i]) f[i] = 0;
    pc                = 0;
    mtvec             = 0;
    mepc              = 0;
    mcause            = 0;
    mtval             = 0;
    mscratch          = 0;
    window.delete();
    epilogue.delete();
    presenting        = 0;
    phase             = PHASE_RUN;
    wrong_path        = 0;
    wrong_path_closed = 0;
    mark_next         = 0;
    reset_request     = 0;
    strobe_now        = 0;
    strobe_next       = 0;
    strobe_driven     = 0;
    stop_state        = STOP_IDLE;
    stop_due          = -1;
    stop_hint_delay   = -1;
    stop_due_pc       = NO_PC;
    half_hint_delay   = -1;
    half_due          = -1;
    check_queue.delete();
    reset_check       = 0;
    pmp_checker.reset();
    trap_pending      = 0;
    check_at_stop     = 0;
    misalign_pc       = NO_PC;
    lift_faults();
    idle_outputs();
  endfunction

  function void idle_outputs();
    vif.issue_valid   = 0;
    vif.issue_tag     = 0;
    vif.issue_instr   = 0;
    vif.issue_rs1     = 0;
    vif.issue_rs2     = 0;
    vif.issue_frs1    = 0;
    vif.resolve_valid = 0;
    vif.resolve_tag   = 0;
    vif.resolve_kill  = 0;
    vif.stop_req      = 0;
    vif.fflags_valid  = 0;
    vif.fflags        = 0;
  endfunction

  function void fail(string message);
    errors++;
    $error("core: %s", message);
  endfunction

  function bit done();
    return phase == PHASE_DONE;
  endfunction

  // ===========================================================================
  // Decode helpers
  // ===========================================================================

  static function bit is_vector_csr(bit [11:0] csr);
    case (csr)
      12'h001, 12'h002, 12'h003, 12'h008, 12'h009, 12'h00a, 12'h00f,
      12'hc20, 12'hc21, 12'hc22, 12'hfc0: return 1;
      default: return 0;
    endcase
  endfunction

  static function bit is_vector(bit [31:0] instr);
    bit [2:0] width = instr[14:12];
    case (instr[6:0])
      OPC_OP_V:                 return 1;
      OPC_LOAD_FP, OPC_STORE_FP: return width == 3'd0 || width >= 3'd5;
      OPC_SYSTEM:               return instr[13:12] != 2'b00 && is_vector_csr(instr[31:20]);
      default:                  return 0;
    endcase
  endfunction

  // x operands that the instruction reads
  static function void x_reads(bit [31:0] instr, output bit uses_rs1, output bit uses_rs2);
    uses_rs1 = 0;
    uses_rs2 = 0;
    case (instr[6:0])
      OPC_OP_V: begin
        case (instr[14:12])
          3'b100, 3'b110: uses_rs1 = 1;
          3'b111: begin
            if (instr[31] == 1'b0) begin
              uses_rs1 = 1;
            end else if (instr[30] == 1'b0) begin
              uses_rs1 = 1;
              uses_rs2 = 1;
            end
          end
          default: ;
        endcase
      end
      OPC_LOAD_FP, OPC_STORE_FP: begin
        uses_rs1 = 1;
        uses_rs2 = instr[27:26] == 2'b10;
      end
      OPC_SYSTEM: uses_rs1 = !instr[14];
      default: ;
    endcase
  endfunction

  // x destination written from the acknowledge result
  static function bit x_write(bit [31:0] instr, output bit [4:0] rd);
    rd = instr[11:7];
    if (rd == 0) return 0;
    case (instr[6:0])
      OPC_SYSTEM: return 1;
      OPC_OP_V: begin
        if (instr[14:12] == 3'b111) return 1;
        return instr[14:12] == 3'b010 && instr[31:26] == 6'b010000;
      end
      default: return 0;
    endcase
  endfunction

  // f destination written from the acknowledge result (vfmv.f.s)
  static function bit f_write(bit [31:0] instr, output bit [4:0] frd);
    frd = instr[11:7];
    return instr[6:0] == OPC_OP_V && instr[14:12] == 3'b001 && instr[31:26] == 6'b010000;
  endfunction

  static function bit f_reads(bit [31:0] instr);
    return instr[6:0] == OPC_OP_V && instr[14:12] == 3'b101;
  endfunction

  // Multiply-adds and multiplies of the FP16 pipes
  // vsetvl family and CSR instructions
  static function bit is_config(bit [31:0] instr);
    return (instr[6:0] == 7'b1110011) || (instr[6:0] == 7'b1010111 && instr[14:12] == 3'b111);
  endfunction

  static function bit is_fma(bit [31:0] instr);
    bit floating = instr[6:0] == OPC_OP_V && (instr[14:12] == 3'b001 || instr[14:12] == 3'b101);
    return floating && (instr[31:29] == 3'b101 || instr[31:26] == 6'b100100);
  endfunction

  function bit waits_on_x(bit [31:0] instr);
    bit uses_rs1;
    bit uses_rs2;
    x_reads(instr, uses_rs1, uses_rs2);
    foreach (window[i]) begin
      if (window[i].has_rd) begin
        if (uses_rs1 && window[i].rd == instr[19:15]) return 1;
        if (uses_rs2 && window[i].rd == instr[24:20]) return 1;
      end
      if (window[i].has_frd && f_reads(instr) && window[i].frd == instr[19:15]) return 1;
    end
    return 0;
  endfunction

  // ===========================================================================
  // Drive, after the clock edge
  // ===========================================================================

  function void drive(int cycle, bit first_cycle);
    bit trap_now;
    bit stop_now;
    bit killing;

    vif.resolve_valid = 0;
    vif.resolve_kill  = 0;
    vif.fflags_valid  = 0;
    vif.fflags        = 0;
    strobe_driven     = 0;
    trap_now = vif.report_valid === 1'b1 && vif.report_trap === 1'b1;
    stop_now = vif.stop_done === 1'b1;

    if (trap_now && cfg.resolve_removed > 0) begin
      resolve_removed(1);
      killing = 0;
    end else begin
      killing = resolve(cycle, trap_now || stop_now);
    end
    drive_stop(cycle);
    drive_strobe();

    // The core presents nothing in a kill cycle or a trap-report cycle
    if (killing || trap_now || phase == PHASE_DONE) begin
      vif.issue_valid = 0;
      return;
    end
    if (!presenting && stop_state != STOP_WAIT &&
        !(cfg.bubble_percent > 0 && $urandom_range(99) < cfg.bubble_percent)) begin
      fetch(cycle);
    end
    vif.issue_valid = presenting;
    if (presenting) begin
      vif.issue_tag   = presented.tag;
      vif.issue_instr = presented.instr;
      vif.issue_rs1   = presented.rs1;
      vif.issue_rs2   = presented.rs2;
      vif.issue_frs1  = presented.frs1;
      if (first_cycle) meter.count_first_issue++;
    end
    if (strobe_now) begin
      vif.fflags_valid = 1;
      vif.fflags       = strobe_now_flags;
      strobe_now       = 0;
      meter.count_strobes++;
    end
  endfunction

  function int oldest_unresolved();
    foreach (window[i]) begin
      if (!window[i].resolved) return i;
    end
    return -1;
  endfunction

  // A resolve for an instruction that the trap of this cycle removes, which the
  // block must ignore. The core state is left alone because the trap redirects.
  function void resolve_removed(bit from_trap);
    int index = oldest_unresolved();
    if (index <= 0) return;
    vif.resolve_valid = 1;
    vif.resolve_tag   = window[index].tag;
    vif.resolve_kill  = cfg.resolve_removed > 1;
    window[index].resolved = 1;
    meter.count_removed++;
  endfunction

  // Returns 1 when the resolve of this cycle is a kill
  function bit resolve(int cycle, bit removal);
    int     index = oldest_unresolved();
    bit     kill;
    entry_t oldest;

    if (index < 0) return 0;
    oldest = window[index];
    if (oldest.resolve_due > cycle) return 0;
    if (oldest.wrong_path && !wrong_path_closed) return 0;

    // No kills while a stop is requested, so that the stop always meets a
    // settled window
    if (stop_state == STOP_WAIT && oldest.wrong_path) return 0;
    kill = oldest.wrong_path ||
           (phase == PHASE_RUN && stop_state != STOP_WAIT && !oldest.synthetic && !stop_rises(cycle) &&
            cfg.kill_percent > 0 && $urandom_range(99) < cfg.kill_percent);
    vif.resolve_valid = 1;
    vif.resolve_tag   = oldest.tag;
    vif.resolve_kill  = kill;
    if (oldest.resolve_due == oldest.accept_cycle + 1) meter.count_zero_resolve++;
    if (removal) meter.count_removed++;

    if (!kill) begin
      window[index].resolved      = 1;
      window[index].resolve_cycle = cycle;
      return 0;
    end

    // Kill and re-fetch
    if (trace) $display("tb: cycle %0d kill tag %0d pc %h", cycle, oldest.tag, oldest.pc);
    removed_checks(index, cycle);
    meter.count_kills++;
    if (vif.vstore_pending === 1'b1) meter.count_kills_store++;
    if (vif.vstore_pending === 1'b1 && meter.outstanding > 0) meter.count_kills_request++;
    drop_from(index);
    pc = oldest.wrong_path ? resume_pc : oldest.pc;
    wrong_path        = 0;
    wrong_path_closed = 0;
    return 1;
  endfunction

  // Removes window entries from index on, keeping their pending hints
  function void drop_from(int index);
    for (int i = index; i < window.size(); i++) begin
      if (window[i].marked) mark_next = 1;
      if (window[i].strobe) begin
        strobe_next       = 1;
        strobe_next_flags = window[i].strobe_flags;
      end
    end
    while (window.size() > index) void'(window.pop_back());
    presenting = 0;
  endfunction

  // Oldest removed load and store from window entry first on, for the PMP
  // checker. The window is in acceptance order, so the first found is oldest.
  function void removed_checks(int first, int cycle);
    int first_load  = -1;
    int first_store = -1;

    for (int i = first; i < window.size(); i++) begin
      bit [31:0] instr = window[i].instr;
      if (!is_vector(instr)) continue;
      if (instr[6:0] == OPC_LOAD_FP && first_load < 0) first_load = window[i].accept_cycle;
      if (instr[6:0] == OPC_STORE_FP && first_store < 0) first_store = window[i].accept_cycle;
    end
    pmp_checker.removal(cycle, first_load, first_store);
  endfunction

  // The flag strobe armed for an instruction goes out in its acknowledge cycle
  function void drive_strobe();
    if (vif.report_valid !== 1'b1 || vif.report_trap === 1'b1 || window.size() == 0) return;
    if (!window[0].strobe || vif.report_tag != window[0].tag) return;
    vif.fflags_valid = 1;
    vif.fflags       = window[0].strobe_flags;
    strobe_driven    = 1;
    strobe_tag       = window[0].tag;
    meter.count_strobes++;
    meter.count_strobe_write++;
  endfunction

  // ===========================================================================
  // Interrupt stop
  // ===========================================================================

  function void drive_stop(int cycle);
    // Periodic stops count from the cycle in which the core model runs the
    // program again, after the stop done or after its state check
    if (cfg.stop_every > 0 && stop_state == STOP_IDLE && phase == PHASE_RUN && stop_due < 0) begin
      stop_due    = cycle + int'(cfg.stop_every);
      stop_due_pc = NO_PC;
    end
    if (stop_state == STOP_IDLE && phase == PHASE_RUN && stop_due >= 0 && cycle >= stop_due) begin
      stop_state = STOP_WAIT;
      stop_begin = cycle;
      stop_acks  = 0;
      stop_due   = -1;
      if (stop_due_pc != NO_PC) stop_hint_used[stop_due_pc] = 1;
    end
    vif.stop_req = stop_state == STOP_WAIT;
  endfunction

  // The request goes up in this cycle, and +STOP_KILL=0 keeps a random kill
  // out of it
  function bit stop_rises(int cycle);
    return !cfg.stop_kill && stop_state == STOP_IDLE && phase == PHASE_RUN && stop_due >= 0 && cycle >= stop_due;
  endfunction

  function void arm_stop(int cycle);
    if (stop_hint_delay >= 0) begin
      stop_due        = cycle + stop_hint_delay;
      stop_due_pc     = stop_hint_pc;
      stop_hint_delay = -1;
    end else if (cfg.stop_every == 0 && cfg.stop_percent > 0 && stop_due < 0 &&
                 $urandom_range(99) < cfg.stop_percent) begin
      stop_due    = cycle + $urandom_range(cfg.stop_delay_max);
      stop_due_pc = NO_PC;
    end
  endfunction

  function void stop_done(int cycle);
    int     latency = cycle - stop_begin;
    bit     restart = vif.stop_restart === 1'b1;
    bit     partial = 0;
    int     kind;
    entry_t entry;

    if (stop_state != STOP_WAIT) begin
      fail($sformatf("stop done at cycle %0d without a stop request", cycle));
      return;
    end
    $display("tb: cycle %0d stop done after %0d cycles, restart %0d tag %0d vstart %0d, %0d unacknowledged, oldest pc %h",
             cycle, latency, restart, vif.stop_tag, vif.stop_vstart, window.size(),
             (window.size() != 0) ? window[0].pc : NO_PC);
    removed_checks(0, cycle);

    // Only the restart candidate may be acknowledged once the stop is taken
    if (stop_acks > 1 || (restart && stop_acks > 0)) begin
      fail($sformatf("%0d acknowledges during the stop, restart %0d", stop_acks, restart));
    end

    if (restart) begin
      if (window.size() == 0) begin
        fail($sformatf("stop restart names tag %0d with nothing unacknowledged", vif.stop_tag));
      end else begin
        entry = window[0];
        if (vif.stop_tag != entry.tag) begin
          fail($sformatf("stop restart names tag %0d, oldest unacknowledged is tag %0d (pc %h)",
                         vif.stop_tag, entry.tag, entry.pc));
        end
        meter.on_restart(entry.pc, entry.instr, 32'(vif.stop_vstart) != scoreboard.model.vstart);
        kind = masked_progress(entry.instr, scoreboard.model.vstart, 32'(vif.stop_vstart));
        if (kind >= 0) meter.count_masked_progress[kind]++;
        partial = scoreboard.stop(entry.pc, entry.instr, entry.rs1, entry.rs2, entry.frs1,
                                  vif.half_active === 1'b1, vif.stop_vstart);
        removed_loads(1, cycle);
        drop_from(0);
        pc                = entry.pc;
        wrong_path        = entry.wrong_path;
        wrong_path_closed = 0;
      end
    end else if (window.size() != 0) begin

      // A restart candidate that finished during the stop is acknowledged,
      // and every younger instruction is removed
      if (stop_acks == 0) begin
        fail($sformatf("stop done without restart, %0d unacknowledged, oldest pc %h %h tag %0d accepted at cycle %0d",
                       window.size(), window[0].pc, window[0].instr, window[0].tag,
                       window[0].accept_cycle));
      end
      entry = window[0];
      removed_loads(0, cycle);
      drop_from(0);
      pc                = entry.pc;
      wrong_path        = entry.wrong_path;
      wrong_path_closed = 0;
    end
    presenting = 0;
    if (stop_acks > 0) meter.count_stop_finished++;
    meter.on_stop(latency, restart, partial, vif.stop_vstart);
    if (cfg.one_cycle_grant() && latency > meter.STOP_LATENCY_MAX) begin
      fail($sformatf("stop latency %0d cycles with one-cycle grants", latency));
    end

    stop_state = STOP_IDLE;
    if (cfg.stop_check || trap_pending) begin
      check_at_stop = 1;
      build_state_check(restart ? vif.stop_vstart : (trap_pending && skips(trap_cause)) ? 7'd0 :
                        7'(scoreboard.model.vstart));
      stop_state = STOP_CHECK;
    end
  endfunction

  // Kind of a restart that advanced a masked unit-stride, strided or indexed
  // access over masked-off elements alone, as the meter counts them, or -1
  function int masked_progress(bit [31:0] instr, bit [31:0] from, bit [31:0] to);
    int mode;

    if (!is_vector(instr) || instr[25] || to <= from) return -1;
    if (instr[6:0] != OPC_LOAD_FP && instr[6:0] != OPC_STORE_FP) return -1;
    case (instr[27:26])
      2'b00:   mode = (instr[24:20] == 5'b00000) ? 0 : -1;
      2'b10:   mode = 1;
      default: mode = 2;
    endcase
    if (mode < 0) return -1;
    for (bit [31:0] element = from; element < to && element < 128; element++) begin
      if (scoreboard.model.vreg[0][element]) return -1;
    end
    return ((instr[6:0] == OPC_STORE_FP) ? 3 : 0) + mode;
  endfunction

  // ===========================================================================
  // Loads removed by a trap or stop
  // ===========================================================================

  // Words that the loads from window entry first on may have read ahead of
  // their removal, whatever vl they would have run with: up to 128 bytes of a
  // unit-stride body, and 128 elements of a strided or indexed one, with the
  // indices of the model's registers
  function void removed_loads(int first, int cycle);
    bit words[bit [31:0]];

    for (int i = first; i < window.size(); i++) begin
      bit [31:0] instr = window[i].instr;
      int        index_bytes;

      if (instr[6:0] != OPC_LOAD_FP || !is_vector(instr)) continue;
      index_bytes = instr[14:12] == 3'b000 ? 1 : instr[14:12] == 3'b101 ? 2 : 4;
      for (int element = 0; element < 128; element++) begin
        bit [31:0] address;
        case (instr[27:26])
          2'b00:   address = window[i].rs1 + 32'(element);
          2'b10:   address = window[i].rs1 + 32'(element) * window[i].rs2;
          default: address = window[i].rs1 + index_of(int'(instr[24:20]), element, index_bytes);
        endcase
        words[{address[31:2], 2'b00}] = 1;
        address += 3;
        words[{address[31:2], 2'b00}] = 1;
      end
    end
    if (mem != null && words.size() != 0) mem.removal(cycle, words);
  endfunction

  function bit [31:0] index_of(int group, int element, int bytes);
    int        offset   = element * bytes;
    int        register = group + offset / 16;
    bit [31:0] value    = 0;

    if (register > 31) return 0;
    for (int b = 0; b < bytes; b++) value[8*b +: 8] = scoreboard.model.vreg[register][8*(offset % 16 + b) +: 8];
    return value;
  endfunction

  // Architectural state at the stop: CSR reads, then the register file to the
  // dump area, with vstart cleared for the dump and put back for the restart
  function void build_state_check(bit [6:0] vstart);
    bit [11:0] csrs[6] = '{12'hc20, 12'hc21, 12'h008, 12'h00a, 12'h009, 12'h003};

    check_queue.delete();
    foreach (csrs[i]) check_queue.push_back(synthetic({csrs[i], 5'd0, 3'b010, 5'd10, OPC_SYSTEM}, 0));
    check_queue.push_back(synthetic({12'h008, 5'd0, 3'b101, 5'd0, OPC_SYSTEM}, 0));
    for (int group = 0; group < 4; group++) begin
      check_queue.push_back(synthetic(dump_store(group), DUMP_BASE + 32'h80 * group));
    end
    check_queue.push_back(synthetic({12'h008, 5'd11, 3'b001, 5'd0, OPC_SYSTEM}, 32'(vstart)));
  endfunction

  // The environment's check after a reset runs ahead of the program, like the
  // check after a stop
  function void check_after_reset(entry_t entries[$]);
    check_queue = entries;
    stop_state  = STOP_CHECK;
    reset_check = 1;
  endfunction

  function void finish_state_check();
    bit at_stop = check_at_stop;

    scoreboard.compare_memory();
    stop_state    = STOP_IDLE;
    check_at_stop = 0;
    if (reset_check) begin
      reset_check = 0;
      meter.count_reset_checks++;
    end else if (trap_pending) begin
      // A trap report that meets a stop is checked once, at the stop's done
      count_trap_checks++;
      if (at_stop) meter.count_stop_checks++;
      handle_trap();
    end else begin
      meter.count_stop_checks++;
    end
  endfunction

  // ===========================================================================
  // Fetch: present a vector instruction or execute a scalar one
  // ===========================================================================

  function void fetch(int cycle);
    bit [31:0] instr;

    case (phase)
      PHASE_DRAIN: begin
        if (window.size() == 0 && vif.idle === 1'b1) begin
          build_epilogue();
          phase = PHASE_EPILOGUE;
        end
        return;
      end
      PHASE_EPILOGUE: begin
        if (epilogue.size() > 0) begin
          if (window.size() < cfg.window_max) present(epilogue[0]);
        end else if (window.size() == 0 && vif.idle === 1'b1) begin
          pmp_checker.finish();
          report_tally();
          phase = PHASE_DONE;
        end
        return;
      end
      default: ;
    endcase

    if (stop_state == STOP_CHECK) begin
      if (check_queue.size() > 0) begin
        if (window.size() < cfg.window_max) present(check_queue[0]);
      end else if (window.size() == 0 && vif.idle === 1'b1) begin
        finish_state_check();
      end
      return;
    end

    if (wrong_path_closed) return;
    instr = image.read32(pc);

    if (instr[19:0] == HINT_LOW && instr[31:20] != 0) begin
      hint(int'(instr[31:20]), cycle);
      return;
    end

    if (is_vector(instr)) begin
      entry_t entry;
      if (window.size() >= cfg.window_max || waits_on_x(instr)) return;
      entry = '{default: 0};
      entry.pc         = pc;
      entry.instr      = instr;
      entry.rs1        = x[instr[19:15]] + ((pc == misalign_pc) ? misalign_delta : 0);
      entry.rs2        = x[instr[24:20]];
      entry.frs1       = f[instr[19:15]];
      entry.wrong_path = wrong_path;
      entry.has_rd     = x_write(instr, entry.rd);
      entry.has_frd    = f_write(instr, entry.frd);
      present(entry);
      return;
    end

    if (wrong_path) begin
      fail($sformatf("pc %h: scalar instruction %h inside a killed path", pc, instr));
      pc += 4;
      return;
    end

    // Retire rule: every older vector instruction is acknowledged
    if (window.size() != 0) return;
    scalar(instr, cycle);
  endfunction

  function void present(entry_t entry);
    presented     = entry;
    presented.tag = next_tag;
    if (!entry.synthetic) begin
      if (mark_next) begin
        presented.marked = 1;
        mark_next        = 0;
      end
      if (strobe_next) begin
        presented.strobe       = 1;
        presented.strobe_flags = strobe_next_flags;
        strobe_next            = 0;
      end
    end
    presenting = 1;
  endfunction

  function void hint(int code, int cycle);
    if (code >= HINT_STOP && code < HINT_STOP + 'h100) begin
      // Periodic stops leave the hints out, because a stop is always due
      if (cfg.stop_every > 0) begin
        pc += 4;
        return;
      end

      // A stop hint waits for the previous stop to be taken, and is taken once,
      // so that a restart in front of it cannot stop again
      if (stop_due >= 0 || stop_hint_delay >= 0) return;
      if (!stop_hint_used.exists(pc)) begin
        stop_hint_delay = code - HINT_STOP;
        stop_hint_pc    = pc;
      end
      pc += 4;
      return;
    end
    if (code >= HINT_HALF && code < HINT_HALF + 'h100) begin
      // A width hint waits until the pattern of the previous one has run
      if (half_due >= 0 || half_hint_delay >= 0) return;
      half_hint_delay = code - HINT_HALF;
      pc += 4;
      return;
    end
    if (code >= HINT_FFLAGS && code < HINT_FFLAGS + 'h20) begin
      // A retiring scalar FP instruction, so it waits for the retire rule
      if (window.size() != 0 || strobe_now) return;
      check_frm();
      strobe_now       = 1;
      strobe_now_flags = 5'(code - HINT_FFLAGS);
      scoreboard.model.accrue_fflags(strobe_now_flags);
      pc += 4;
      return;
    end
    if (code >= HINT_FAULT && code < HINT_FAULT + 'h100) begin
      fault_hint(code - HINT_FAULT);
      return;
    end
    if (code >= HINT_FFLAGS_ACK && code < HINT_FFLAGS_ACK + 'h20) begin
      strobe_next       = 1;
      strobe_next_flags = 5'(code - HINT_FFLAGS_ACK);
      pc += 4;
      return;
    end

    case (code)
      HINT_WRONG_BEGIN: begin
        wrong_path = 1;
        pc += 4;
      end
      HINT_WRONG_END: begin
        bit pending = 0;
        foreach (window[i]) if (window[i].wrong_path) pending = 1;
        if (wrong_path && pending) begin
          wrong_path_closed = 1;
          resume_pc         = pc + 4;
        end else begin
          wrong_path = 0;
          pc += 4;
        end
      end
      HINT_RESET: begin
        if (!reset_used) begin
          reset_used    = 1;
          reset_request = 1;
        end
        pc += 4;
      end
      HINT_MARK: begin
        mark_next = 1;
        pc += 4;
      end
      HINT_SPAN_BEGIN: begin
        meter.span_begin = cycle;
        pc += 4;
      end
      HINT_SPAN_END: begin
        if (window.size() != 0 || vif.idle !== 1'b1) return;
        if (meter.span_end < 0) meter.span_end = cycle;
        pc += 4;
      end
      default: begin
        fail($sformatf("pc %h: unknown testbench hint %0d", pc, code));
        pc += 4;
      end
    endcase
  endfunction

  function entry_t synthetic(bit [31:0] instr, bit [31:0] rs1);
    entry_t entry = '{default: 0};
    entry.synthetic = 1;
    entry.pc        = NO_PC;
    entry.instr     = instr;
    entry.rs1       = rs1;
    return entry;
  endfunction

  static function bit [31:0] dump_store(int group);
    return {3'b111, 1'b0, 2'b00, 1'b1, 5'b01000, 5'd10, 3'b000, 5'(8 * group), OPC_STORE_FP};
  endfunction

  function void build_epilogue();
    bit [11:0] csrs[5] = '{12'hc20, 12'hc21, 12'h008, 12'h00a, 12'h009};

    foreach (csrs[i]) epilogue.push_back(synthetic({csrs[i], 5'd0, 3'b010, 5'd10, OPC_SYSTEM}, 0));
    for (int group = 0; group < 4; group++) begin
      epilogue.push_back(synthetic(dump_store(group), DUMP_BASE + 32'h80 * group));
    end
  endfunction

  // ===========================================================================
  // Sample, before the next clock edge
  // ===========================================================================

  function void sample(int cycle);
    pmp_checker.sample(cycle);
    if (vif.bus_err === 1'b1) count_bus_errors++;
    if (presenting && vif.issue_valid && vif.issue_ready === 1'b1) begin
      entry_t entry = presented;
      if (vif.stop_done === 1'b1) fail($sformatf("pc %h accepted in a stop-done cycle", entry.pc));
      entry.accept_cycle = cycle;
      entry.resolve_due  = cycle + 1 + $urandom_range(cfg.resolve_max, cfg.resolve_min);
      window.push_back(entry);
      meter.count_accepts++;
      if (trace) $display("tb: cycle %0d accept tag %0d pc %h instr %h", cycle, entry.tag, entry.pc, entry.instr);
      if (entry.marked) meter.marked_accept = cycle;
      if (entry.synthetic) begin
        if (phase == PHASE_EPILOGUE) void'(epilogue.pop_front());
        else void'(check_queue.pop_front());
      end else begin
        pc += 4;
        if (stop_state == STOP_IDLE) arm_stop(cycle);
        if (half_hint_delay >= 0) begin
          half_due        = cycle + half_hint_delay;
          half_hint_delay = -1;
        end
      end
      next_tag++;
      presenting = 0;
    end

    if (vif.report_valid === 1'b1) acknowledge(cycle);
    if (vif.stop_done === 1'b1) stop_done(cycle);
    errors += pmp_checker.errors;
    pmp_checker.errors = 0;
  endfunction

  function void acknowledge(int cycle);
    entry_t           entry;
    chv_ref_outcome_t expected;
    chv_ref_access    access;
    int unsigned      elements;
    bit [31:0]        vl_before;

    if (window.size() == 0) begin
      fail($sformatf("acknowledge of tag %0d with nothing in flight", vif.report_tag));
      return;
    end
    entry = window[0];
    if (vif.report_tag != entry.tag) begin
      fail($sformatf("acknowledge of tag %0d, expected tag %0d (pc %h)", vif.report_tag, entry.tag,
                     entry.pc));
    end
    if (!entry.resolved || entry.resolve_cycle == cycle) begin
      fail($sformatf("pc %h acknowledged before its resolve", entry.pc));
    end
    if (cycle < entry.accept_cycle + ACK_DELAY_MIN) begin
      fail($sformatf("pc %h acknowledged %0d cycles after its acceptance", entry.pc, cycle - entry.accept_cycle));
    end
    if (vif.resolve_valid && vif.resolve_tag != entry.tag) meter.count_resolve_ack++;

    elements = (scoreboard.model.vl > scoreboard.model.vstart) ?
               scoreboard.model.vl - scoreboard.model.vstart : 0;
    access    = scoreboard.model.access_of(entry.instr, entry.rs1, entry.rs2);
    vl_before = scoreboard.model.vl;
    expected = scoreboard.acknowledge(entry.pc, entry.instr, entry.rs1, entry.rs2, entry.frs1,
                                      vif.half_active === 1'b1, vif.report_trap === 1'b1,
                                      vif.report_cause, vif.report_tval, vif.report_vstart,
                                      vif.report_result);
    meter.count_acks++;
    if (trace) $display("tb: cycle %0d acknowledge tag %0d pc %h trap %b", cycle, entry.tag, entry.pc, vif.report_trap);
    pmp_checker.match($sformatf("pc %h instr %h", entry.pc, entry.instr), access, entry.accept_cycle,
                      vif.report_trap === 1'b1);

    if (vif.report_trap === 1'b1) begin
      trap(entry, cycle);
      return;
    end
    if (access.valid && access.fault_first && scoreboard.model.vl < vl_before) count_trims++;
    if (entry.pc == misalign_pc && !entry.synthetic) misalign_pc = NO_PC;

    // A strobe in the cycle of the acknowledge lands after the instruction
    if (strobe_driven && strobe_tag == entry.tag) scoreboard.model.accrue_fflags(entry.strobe_flags);
    if (is_fma(entry.instr) && meter.in_span(cycle)) meter.span_fmas += elements;

    void'(window.pop_front());
    // A resolved configuration or CSR instruction is committed and may be
    // acknowledged ahead of the restart candidate
    if (stop_state == STOP_WAIT && cycle > stop_begin && !is_config(entry.instr)) stop_acks++;
    if (entry.marked) meter.marked_ack = cycle;
    if (entry.has_rd) x[entry.rd] = vif.report_result;
    if (entry.has_frd) f[entry.frd] = vif.report_result;
    if (!entry.synthetic) begin
      foreach (hooks[i]) hooks[i].vector(entry.pc, entry.instr, scoreboard.model, expected);
    end
  endfunction

  function void trap(entry_t entry, int cycle);
    meter.count_traps[vif.report_cause]++;
    $display("tb: cycle %0d pc %h trap cause %0d tval %h vstart %0d, %0d younger removed", cycle,
             entry.pc, vif.report_cause, vif.report_tval, vif.report_vstart, window.size() - 1);
    removed_loads(1, cycle);
    removed_checks(0, cycle);
    window.delete();
    presenting        = 0;
    wrong_path        = 0;
    wrong_path_closed = 0;
    if (entry.synthetic || phase != PHASE_RUN || stop_state == STOP_CHECK) begin
      fail($sformatf("trap cause %0d on an end-of-test or state-check instruction %h",
                     vif.report_cause, entry.instr));
      phase = PHASE_DONE;
      return;
    end
    mepc   = entry.pc;
    mcause = 32'(vif.report_cause);
    mtval  = vif.report_tval;
    if (!cfg.tb_handler && mtvec == 0) begin
      fail($sformatf("pc %h: unexpected trap, cause %0d tval %h vstart %0d", entry.pc,
                     vif.report_cause, vif.report_tval, vif.report_vstart));
      phase = PHASE_DONE;
      return;
    end

    // The architectural state is checked before the handler runs. A stop
    // that is under way checks it at its done.
    trap_pending = 1;
    trap_entry   = entry;
    trap_cause   = vif.report_cause;
    trap_tval    = vif.report_tval;
    if (stop_state == STOP_IDLE) begin
      build_state_check(skips(trap_cause) ? 7'd0 : vif.report_vstart);
      stop_state = STOP_CHECK;
    end
  endfunction

  // ===========================================================================
  // Trap handler
  // ===========================================================================

  // The program's handler at mtvec, or the core model's own, which steps over
  // an illegal instruction and repairs a memory fault that a hint set, then
  // resumes the instruction from the vstart of the trap
  function void handle_trap();
    trap_pending = 0;
    if (!cfg.tb_handler) begin
      pc = mtvec;
      return;
    end
    if (trap_cause == 4'(CAUSE_ILLEGAL)) begin
      pc = trap_entry.pc + 4;
      return;
    end
    if (repair(trap_entry, trap_cause, trap_tval)) begin
      count_repaired++;
      count_repair(trap_entry.instr, trap_cause);
      pc = trap_entry.pc;
      return;
    end
    fail($sformatf("pc %h: fault cause %0d tval %h was not set by a hint", trap_entry.pc, trap_cause,
                   trap_tval));
    pc = trap_entry.pc + 4;
  endfunction

  // The core model's handler steps over an illegal instruction and, like the
  // program's handler, clears vstart, which the check writes last
  function bit skips(bit [3:0] cause);
    return cfg.tb_handler && cause == 4'(CAUSE_ILLEGAL);
  endfunction

  function bit repair(entry_t entry, bit [3:0] cause, bit [31:0] tval);
    if (cause == 4'(CAUSE_LOAD_MISALIGN) || cause == 4'(CAUSE_STORE_MISALIGN)) begin
      if (entry.pc != misalign_pc) return 0;
      misalign_pc = NO_PC;
      return 1;
    end
    if (!deny_active || tval > deny_hi || tval + 3 < deny_lo) return 0;
    lift_deny();
    return 1;
  endfunction

  // ===========================================================================
  // Fault hints
  // ===========================================================================

  function void lift_deny();
    if (deny_active) scoreboard.model.clear_pmp_deny(deny_lo, deny_hi);
    if (deny_slot >= 0) vif.pmp_deny_en[deny_slot] = 0;
    deny_active = 0;
  endfunction

  function void lift_faults();
    lift_deny();
    if (cfg.fault_error_en) scoreboard.model.clear_error_region(cfg.fault_error_lo, cfg.fault_error_hi);
    cfg.fault_error_en = 0;
  endfunction

  function void set_deny(bit [31:0] lo, bit [31:0] hi);
    if (deny_slot < 0) begin
      fail("a fault hint needs a PMP deny region, and both are taken by plusargs");
      return;
    end
    deny_active                  = 1;
    deny_lo                      = lo;
    deny_hi                      = hi;
    vif.pmp_deny_lo[deny_slot] = lo;
    vif.pmp_deny_hi[deny_slot] = hi;
    vif.pmp_deny_en[deny_slot] = 1;
    scoreboard.model.set_pmp_deny(lo, hi);
  endfunction

  // A hint acts on the load or store behind it once nothing is in flight, so
  // the block and the reference model see the same regions for every access.
  // Faults that would trim a fault-only-first load are left to FAULT_TRIM,
  // because a trim cannot be repaired. A region inside the access may start in
  // the middle of an element, so that the element check must cover every byte.
  function void fault_hint(int code);
    int            kind     = code / 32;
    int unsigned   selector = code % 32;
    bit [31:0]     next;
    chv_ref_access access;
    int            active[$];
    bit [31:0]     lowest;
    bit [31:0]     highest;
    bit            leading;
    int            k;

    if (cfg.faults_off) begin
      pc += 4;
      return;
    end
    if (window.size() != 0 || vif.idle !== 1'b1) return;
    pc += 4;
    lift_faults();
    misalign_pc = NO_PC;

    next   = image.read32(pc);
    access = scoreboard.model.access_of(next, x[next[19:15]], x[next[24:20]]);
    if (!access.valid) return;
    foreach (access.active[i]) begin
      if (access.active[i]) active.push_back(i);
    end
    if (active.size() == 0) return;
    lowest  = access.address[active[0]];
    highest = access.address[active[0]] + access.width - 1;
    foreach (active[i]) begin
      if (access.address[active[i]] < lowest) lowest = access.address[active[i]];
      if (access.address[active[i]] + access.width - 1 > highest) highest = access.address[active[i]] + access.width - 1;
    end

    // Element 0 is the first one checked
    leading = access.index[active[0]] == 0;
    if (access.fault_first && !leading && kind != FAULT_TRIM && kind != FAULT_BUS_ERROR) return;
    if (kind == FAULT_DENY_INSIDE && (active.size() < 2 || access.fault_first)) kind = FAULT_DENY_ALL;
    if (kind == FAULT_MISALIGN && access.width == 1) kind = FAULT_DENY_ALL;

    case (kind)
      FAULT_DENY_ALL: set_deny(lowest, highest);
      FAULT_DENY_INSIDE: begin
        k = active[1 + selector % (active.size() - 1)];
        set_deny(access.address[k] + selector % access.width,
                 access.address[k] + access.width - 1 + (selector[4] ? 16 : 0));
      end
      FAULT_MISALIGN: begin
        misalign_pc    = pc;
        misalign_delta = 1 + selector % (access.width - 1);
      end
      FAULT_TRIM: begin
        if (!access.fault_first) return;
        if (!leading && access.width > 1 && selector[0]) begin
          misalign_pc    = pc;
          misalign_delta = 1 + selector % (access.width - 1);
        end else begin
          if (active.size() < 2 && leading) return;
          k = leading ? active[1 + selector % (active.size() - 1)] : active[selector % active.size()];
          set_deny(access.address[k], access.address[k] + access.width - 1);
        end
      end
      FAULT_BUS_ERROR: begin
        k = active[selector % active.size()];
        cfg.fault_error_lo = access.address[k] & ~32'd3;
        cfg.fault_error_hi = (access.address[k] + access.width - 1) | 32'd3;
        cfg.fault_error_en = 1;
        scoreboard.model.set_error_region(cfg.fault_error_lo, cfg.fault_error_hi);
      end
      default: begin
        fail($sformatf("pc %h: unknown fault kind %0d", pc - 4, kind));
        return;
      end
    endcase
    count_fault_hints++;
  endfunction

  // Repaired faults by access mode, the ordered indexed form counted apart,
  // and misaligned ones by element width
  function void count_repair(bit [31:0] instr, bit [3:0] cause);
    ref_decoded_t decoded = scoreboard.model.decode(instr);
    int           mode    = int'(decoded.mode);
    int unsigned  width   = decoded.eew;

    if (decoded.mode == MODE_INDEXED) begin
      width = 8 << scoreboard.model.vtype[5:3];
      if (instr[27:26] == 2'b11) mode = 6;
    end
    count_repaired_mode[mode]++;
    if (!instr[25]) count_repaired_masked++;
    if (cause == 4'(CAUSE_LOAD_MISALIGN) || cause == 4'(CAUSE_STORE_MISALIGN)) begin
      if (width == 16) count_misaligned_eew[1]++;
      if (width == 32) count_misaligned_eew[2]++;
    end
  endfunction

  // One line per run for the regression totals
  function void report_tally();
    $display("TALLY traps: illegal %0d load-misaligned %0d load-fault %0d store-misaligned %0d store-fault %0d bus-error %0d fof-trim %0d compared %0d trap-checks %0d repaired %0d hints %0d",
             meter.count_traps[CAUSE_ILLEGAL], meter.count_traps[CAUSE_LOAD_MISALIGN],
             meter.count_traps[CAUSE_LOAD_FAULT], meter.count_traps[CAUSE_STORE_MISALIGN],
             meter.count_traps[CAUSE_STORE_FAULT], count_bus_errors, count_trims, scoreboard.checked,
             count_trap_checks, count_repaired, count_fault_hints);
    $display("cover: repaired unit %0d fault-first %0d strided %0d indexed %0d ordered %0d whole %0d mask %0d masked %0d, misaligned e16 %0d e32 %0d",
             count_repaired_mode[MODE_UNIT], count_repaired_mode[MODE_UNIT_FF], count_repaired_mode[MODE_STRIDED],
             count_repaired_mode[MODE_INDEXED], count_repaired_mode[6], count_repaired_mode[MODE_WHOLE],
             count_repaired_mode[MODE_MASK], count_repaired_masked, count_misaligned_eew[1], count_misaligned_eew[2]);
  endfunction

  // ===========================================================================
  // Scalar RV32IM
  // ===========================================================================

  function bit [31:0] read_csr(bit [11:0] csr);
    case (csr)
      12'h305: return mtvec;
      12'h340: return mscratch;
      12'h341: return mepc;
      12'h342: return mcause;
      12'h343: return mtval;
      12'hf14: return 32'(cfg.hart_id);
      default: return 0;
    endcase
  endfunction

  function void write_csr(bit [11:0] csr, bit [31:0] value);
    case (csr)
      12'h305: mtvec    = value;
      12'h340: mscratch = value;
      12'h341: mepc     = value;
      12'h342: mcause   = value;
      12'h343: mtval    = value;
      default: ;
    endcase
  endfunction

  function void set_x(bit [4:0] rd, bit [31:0] value);
    if (rd != 0) x[rd] = value;
  endfunction

  // The core's scalar FPU takes its rounding mode from the block
  function void check_frm();
    if (vif.frm !== 3'(scoreboard.model.frm)) begin
      fail($sformatf("pc %h: frm output %b, expected %b", pc, vif.frm, 3'(scoreboard.model.frm)));
    end
  endfunction

  function bit [31:0] read_memory(bit [31:0] address, int unsigned size);
    bit [31:0] value = image.read32(address & ~32'd3) >> (8 * address[1:0]);
    scoreboard.scalar_load(pc, address, size);
    return value;
  endfunction

  function void scalar(bit [31:0] instr, int cycle);
    bit [4:0]         rd        = instr[11:7];
    bit [2:0]         funct3    = instr[14:12];
    bit [31:0]        a         = x[instr[19:15]];
    bit [31:0]        b         = x[instr[24:20]];
    bit [31:0]        imm_i     = {{20{instr[31]}}, instr[31:20]};
    bit [31:0]        imm_s     = {{20{instr[31]}}, instr[31:25], instr[11:7]};
    bit [31:0]        imm_b     = {{19{instr[31]}}, instr[31], instr[7], instr[30:25], instr[11:8], 1'b0};
    bit [31:0]        imm_u     = {instr[31:12], 12'd0};
    bit [31:0]        imm_j     = {{11{instr[31]}}, instr[31], instr[19:12], instr[20], instr[30:21], 1'b0};
    bit [31:0]        next_pc   = pc + 4;
    bit [31:0]        address;
    bit [31:0]        value;
    bit               has_rd    = 0;
    bit signed [63:0] product;

    case (instr[6:0])
      OPC_LUI: begin
        set_x(rd, imm_u);
        has_rd = 1;
      end
      OPC_AUIPC: begin
        set_x(rd, pc + imm_u);
        has_rd = 1;
      end
      OPC_JAL: begin
        set_x(rd, pc + 4);
        has_rd  = 1;
        next_pc = pc + imm_j;
      end
      OPC_JALR: begin
        set_x(rd, pc + 4);
        has_rd  = 1;
        next_pc = (a + imm_i) & ~32'd1;
      end
      OPC_BRANCH: begin
        bit taken;
        case (funct3)
          3'b000:  taken = a == b;
          3'b001:  taken = a != b;
          3'b100:  taken = $signed(a) < $signed(b);
          3'b101:  taken = $signed(a) >= $signed(b);
          3'b110:  taken = a < b;
          3'b111:  taken = a >= b;
          default: begin
            fail($sformatf("pc %h: illegal branch %h", pc, instr));
            taken = 0;
          end
        endcase
        if (taken) next_pc = pc + imm_b;
      end
      OPC_LOAD: begin
        int unsigned size = 1 << funct3[1:0];
        if (vif.vstore_pending === 1'b1) begin
          meter.count_load_held++;
          return;
        end
        address = a + imm_i;
        if (!access_ok(address, size)) return;
        value = read_memory(address, size);
        case (funct3)
          3'b000:  value = {{24{value[7]}}, value[7:0]};
          3'b001:  value = {{16{value[15]}}, value[15:0]};
          3'b100:  value = {24'd0, value[7:0]};
          3'b101:  value = {16'd0, value[15:0]};
          default: ;
        endcase
        set_x(rd, value);
        has_rd = 1;
      end
      OPC_STORE: begin
        int unsigned size = 1 << funct3[1:0];
        if (vif.vaccess_pending === 1'b1) begin
          meter.count_store_held++;
          return;
        end
        address = a + imm_s;
        if (!access_ok(address, size)) return;
        for (int i = 0; i < size; i++) begin
          image.write8(address + i, b[8*i+:8]);
          scoreboard.model.mem.write8(address + i, b[8*i+:8]);
        end
      end
      OPC_OP_IMM: begin
        case (funct3)
          3'b000:  value = a + imm_i;
          3'b010:  value = 32'($signed(a) < $signed(imm_i));
          3'b011:  value = 32'(a < imm_i);
          3'b100:  value = a ^ imm_i;
          3'b110:  value = a | imm_i;
          3'b111:  value = a & imm_i;
          3'b001:  value = a << instr[24:20];
          default: value = instr[30] ? 32'($signed(a) >>> instr[24:20]) : a >> instr[24:20];
        endcase
        set_x(rd, value);
        has_rd = 1;
      end
      OPC_OP: begin
        if (instr[31:25] == 7'b0000001) begin
          case (funct3)
            3'b000: value = a * b;
            3'b001: begin
              product = $signed({{32{a[31]}}, a}) * $signed({{32{b[31]}}, b});
              value   = product[63:32];
            end
            3'b010: begin
              product = $signed({{32{a[31]}}, a}) * $signed({32'd0, b});
              value   = product[63:32];
            end
            3'b011:  value = 32'((64'(a) * 64'(b)) >> 32);
            3'b100:  value = (b == 0) ? 32'hffff_ffff :
                             (a == 32'h8000_0000 && b == 32'hffff_ffff) ? a :
                             32'($signed(a) / $signed(b));
            3'b101:  value = (b == 0) ? 32'hffff_ffff : a / b;
            3'b110:  value = (b == 0) ? a :
                             (a == 32'h8000_0000 && b == 32'hffff_ffff) ? 32'd0 :
                             32'($signed(a) % $signed(b));
            default: value = (b == 0) ? a : a % b;
          endcase
        end else begin
          case (funct3)
            3'b000:  value = instr[30] ? a - b : a + b;
            3'b001:  value = a << b[4:0];
            3'b010:  value = 32'($signed(a) < $signed(b));
            3'b011:  value = 32'(a < b);
            3'b100:  value = a ^ b;
            3'b101:  value = instr[30] ? 32'($signed(a) >>> b[4:0]) : a >> b[4:0];
            3'b110:  value = a | b;
            default: value = a & b;
          endcase
        end
        set_x(rd, value);
        has_rd = 1;
      end
      OPC_LOAD_FP: begin
        int unsigned size = 1 << funct3[1:0];
        if (vif.vstore_pending === 1'b1) begin
          meter.count_load_held++;
          return;
        end
        address = a + imm_i;
        if (!access_ok(address, size)) return;
        check_frm();
        value = read_memory(address, size);
        f[rd] = (size == 2) ? {16'hffff, value[15:0]} : value;
      end
      OPC_STORE_FP: begin
        int unsigned size = 1 << funct3[1:0];
        if (vif.vaccess_pending === 1'b1) begin
          meter.count_store_held++;
          return;
        end
        address = a + imm_s;
        if (!access_ok(address, size)) return;
        check_frm();
        for (int i = 0; i < size; i++) begin
          image.write8(address + i, f[instr[24:20]][8*i+:8]);
          scoreboard.model.mem.write8(address + i, f[instr[24:20]][8*i+:8]);
        end
      end
      OPC_OP_FP: begin
        check_frm();
        case ({instr[31:25], funct3})
          {7'b1111000, 3'b000}: f[rd] = a;
          {7'b1111010, 3'b000}: f[rd] = {16'hffff, a[15:0]};
          {7'b1110000, 3'b000}: begin
            set_x(rd, f[instr[19:15]]);
            has_rd = 1;
          end
          {7'b1110010, 3'b000}: begin
            set_x(rd, {{16{f[instr[19:15]][15]}}, f[instr[19:15]][15:0]});
            has_rd = 1;
          end
          default: begin
            fail($sformatf("pc %h: FP instruction %h is outside the core model", pc, instr));
            phase = PHASE_DONE;
            return;
          end
        endcase
      end
      OPC_MISC_MEM: ;
      OPC_SYSTEM: begin
        if (instr == INSTR_ECALL) begin
          phase = PHASE_DRAIN;
          return;
        end else if (instr == INSTR_MRET) begin
          next_pc = mepc;
        end else if (funct3 != 3'b000 && funct3 != 3'b100) begin
          bit [31:0] operand = funct3[2] ? 32'(instr[19:15]) : a;
          value = read_csr(instr[31:20]);
          case (funct3[1:0])
            2'b01:   write_csr(instr[31:20], operand);
            2'b10:   if (instr[19:15] != 0) write_csr(instr[31:20], value | operand);
            default: if (instr[19:15] != 0) write_csr(instr[31:20], value & ~operand);
          endcase
          set_x(rd, value);
          has_rd = 1;
        end
      end
      default: begin
        fail($sformatf("pc %h: instruction %h is outside the core model", pc, instr));
        phase = PHASE_DONE;
        return;
      end
    endcase

    foreach (hooks[i]) begin
      if (instr[6:0] == OPC_STORE) begin
        hooks[i].scalar_store(pc, instr, a + imm_s, 1 << funct3[1:0], b);
      end else if (instr[6:0] == OPC_STORE_FP) begin
        hooks[i].scalar_store(pc, instr, a + imm_s, 1 << funct3[1:0], f[instr[24:20]]);
      end else begin
        hooks[i].scalar(pc, instr, has_rd ? 32'(rd) : 0, x[rd]);
      end
    end
    pc = next_pc;
  endfunction

  function bit access_ok(bit [31:0] address, int unsigned size);
    if (address % size != 0 || address + size > 32'h1_0000) begin
      fail($sformatf("pc %h: scalar access to %h of %0d bytes is misaligned or outside memory",
                     pc, address, size));
      pc += 4;
      return 0;
    end
    return 1;
  endfunction

endclass
