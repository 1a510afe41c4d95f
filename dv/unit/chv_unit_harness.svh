// =============================================================================
// chv_unit_harness.svh : window, register ports and retire checks
// =============================================================================

// Included inside a unit testbench module, which declares the settings
// NUM_INSTR, MAX_CYCLES, HALT_PCT, ERROR_LIMIT, AIM_AT_READS and
// HALT_WAITS_FOR_WRITERS, names its operation type in the macro CHV_UNIT_OP
// and defines random_uop, model_exec, restarts and start_word. A testbench
// that defines CHV_UNIT_OWN_HALT_CHECK also defines model_evl and check_halt.

  // ===========================================================================
  // Clock and reset
  // ===========================================================================

  logic                 i_clk;
  logic                 i_rst_n;
  logic                 halt;
  logic [WIN_IDX_W-1:0] halt_entry;

  initial i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  // ===========================================================================
  // Test instruction
  // ===========================================================================

  typedef struct {
    uop_t uop;
    bit   kill;
  } instr_t;

  instr_t program_q [$];

  // ===========================================================================
  // Model registers and elements
  // ===========================================================================

  logic [VLEN-1:0] model_vreg [NUM_VREGS];

  function automatic longint unsigned elem_of(logic [VLEN-1:0] regs [NUM_VREGS], int reg_base,
                                              int idx, int eew);
    int byte_off;
    int reg_num;
    longint unsigned value;
    byte_off = idx * (eew / 8);
    reg_num  = reg_base + byte_off / VLENB;
    value    = 0;
    for (int b = 0; b < eew / 8; b++) begin
      value |= longint'(regs[reg_num][((byte_off % VLENB) + b)*8+:8]) << (8 * b);
    end
    return value;
  endfunction

  function automatic void set_elem(int reg_base, int idx, int eew, longint unsigned value);
    int byte_off;
    int reg_num;
    byte_off = idx * (eew / 8);
    reg_num  = reg_base + byte_off / VLENB;
    for (int b = 0; b < eew / 8; b++) begin
      model_vreg[reg_num][((byte_off % VLENB) + b)*8+:8] = value[8*b+:8];
    end
  endfunction

  function automatic longint sext_val(longint unsigned value, int width);
    return longint'(value << (64 - width)) >>> (64 - width);
  endfunction

  function automatic longint unsigned trunc(longint unsigned value, int width);
    if (width >= 64) return value;
    return value & ((64'd1 << width) - 1);
  endfunction

  // Rounding increment of RVV fixed point for a right shift by d
  function automatic longint unsigned round_inc(longint unsigned value, int d, vxrm_e vxrm);
    bit lsb;
    bit half_bit;
    bit sticky;
    if (d == 0) return 0;
    lsb      = value[d];
    half_bit = value[d-1];
    sticky   = (d >= 2) ? ((value & ((64'd1 << (d - 1)) - 1)) != 0) : 1'b0;
    case (vxrm)
      VXRM_RNU: return half_bit;
      VXRM_RNE: return half_bit & (sticky | lsb);
      VXRM_RDN: return 0;
      default:  return !lsb & (half_bit | sticky);
    endcase
  endfunction

  function automatic int lmul_log2(uop_t uop);
    return $signed({uop.vtype.vlmul[2], uop.vtype.vlmul});
  endfunction

  // ===========================================================================
  // Register groups
  // ===========================================================================

  function automatic eg_range_t make_range(int reg_num, int regs, bit whole);
    eg_range_t range;
    range.valid = 1'b1;
    range.whole = whole;
    range.lo    = EG_ADDR_W'(reg_num * 4);
    range.hi    = EG_ADDR_W'(reg_num * 4 + regs * 4 - 1);
    return range;
  endfunction

  // Random vl, full in full_weight of ten draws and zero in one, and a
  // random vstart up to vl in a quarter of the uops that allow one
  function automatic void random_vl(ref uop_t uop, input int vlmax, input int full_weight,
                                    input bit vstart_ok);
    int draw;
    draw = $urandom_range(0, 9);
    if (draw == 0) begin
      uop.vl = '0;
    end else if (draw <= full_weight) begin
      uop.vl = VL_W'(vlmax);
    end else begin
      uop.vl = VL_W'($urandom_range(1, vlmax));
    end
    uop.vstart = '0;
    if (vstart_ok && $urandom_range(0, 3) == 0) begin
      uop.vstart = VSTART_W'($urandom_range(0, (uop.vl == 0) ? 4 : int'(uop.vl)));
    end
  endfunction

  function automatic string op_name(logic [OP_W-1:0] code);
    `CHV_UNIT_OP op;
    op = `CHV_UNIT_OP'(code);
    return op.name();
  endfunction

  function automatic bit overlap(int a, int a_regs, int b, int b_regs);
    return (a < b + b_regs) && (b < a + a_regs);
  endfunction

  function automatic int pick_reg(int regs);
    return ($urandom_range(0, 31) / regs) * regs;
  endfunction

  function automatic bit ranges_meet(eg_range_t a, eg_range_t b);
    return a.valid && b.valid && (a.lo <= b.hi) && (b.lo <= a.hi);
  endfunction

  // ===========================================================================
  // Unit ports
  // ===========================================================================

  logic                                              disp_valid;
  logic [WIN_IDX_W-1:0]                              disp_entry;
  uop_t                                              disp_uop;
  logic                                              disp_ready;
  logic [WIN_DEPTH-1:0][NUM_SRC-1:0][EG_LIMIT_W-1:0] rd_limit;
  logic [WIN_DEPTH-1:0][EG_LIMIT_W-1:0]              wr_limit;
  logic [WIN_DEPTH-1:0]                              may_write;
  logic [WIN_DEPTH-1:0]                              flush_mask;
  vrf_rd_req_t                                       rd_req;
  logic                                              rd_gnt;
  logic [RD_SLOTS-1:0][EG_W-1:0]                     rd_data;
  vrf_wr_req_t                                       wr_req;
  logic                                              wr_gnt;
  logic [VLEN-1:0]                                   v0;
  unit_evt_t                                         evt;

  // Port connections shared by every unit
  `define CHV_UNIT_PORTS \
    .i_clk        (i_clk),      \
    .i_rst_n      (i_rst_n),    \
    .i_disp_valid (disp_valid), \
    .i_disp_entry (disp_entry), \
    .i_disp_uop   (disp_uop),   \
    .o_disp_ready (disp_ready), \
    .i_rd_limit   (rd_limit),   \
    .i_wr_limit   (wr_limit),   \
    .i_may_write  (may_write),  \
    .i_flush_mask (flush_mask), \
    .i_halt       (halt),       \
    .i_halt_entry (halt_entry), \
    .o_rd_req     (rd_req),     \
    .i_rd_gnt     (rd_gnt),     \
    .i_rd_data    (rd_data),    \
    .o_wr_req     (wr_req),     \
    .i_wr_gnt     (wr_gnt),     \
    .i_v0         (v0),         \
    .o_evt        (evt)

  // ===========================================================================
  // Register file and window
  // ===========================================================================

  logic [VLEN-1:0] vrf [NUM_VREGS];

  typedef struct {
    bit          live;
    bit          dispatched;
    bit          resolved;
    bit          done;
    int          index;
    int          writes;
    bit          vxsat;
    logic [31:0] result;
  } slot_t;

  slot_t window [WIN_DEPTH];
  int    head_slot;
  int    tail_slot;
  int    live_count;
  int    next_instr;
  int    errors;
  int    retired;
  int    busy_rate;
  int    flush_pending;
  int    flush_delay;
  int    cycles;
  bit    verbose;
  bit    flushing;
  bit    aim_flush;
  bit    halt_active;
  int    halt_slot;
  int    halt_starts;
  int    halt_partial;
  int    halt_empty;
  int    op_count [2**OP_W];

  assign v0 = vrf[0];

  // Limits: everything or nothing
  always @(negedge i_clk) begin
    rd_limit  = '0;
    wr_limit  = '0;
    may_write = '0;
    for (int e = 0; e < WIN_DEPTH; e++) begin
      if (window[e].live) begin
        uop_t mine;
        bit   older_open;
        mine       = program_q[window[e].index].uop;
        older_open = 1'b0;
        for (int k = 0; k < NUM_SRC; k++) rd_limit[e][k] = EG_LIMIT_W'(NUM_EGS);
        wr_limit[e] = EG_LIMIT_W'(NUM_EGS);
        for (int o = 0; o < WIN_DEPTH; o++) begin
          if (window[o].live && !window[o].done && window[o].index < window[e].index) begin
            uop_t other;
            other = program_q[window[o].index].uop;
            for (int k = 0; k < NUM_SRC; k++) begin
              if (ranges_meet(other.dst, mine.src[k])) rd_limit[e][k] = '0;
              if (ranges_meet(other.src[k], mine.dst)) wr_limit[e] = '0;
            end
            if (ranges_meet(other.dst, mine.dst)) wr_limit[e] = '0;
          end
          if (window[o].live && window[o].index < window[e].index && !window[o].resolved) begin
            older_open = 1'b1;
          end
        end
        may_write[e] = window[e].resolved && !older_open;
      end
    end
  end

  // Read and write ports
  always @(posedge i_clk) begin
    for (int k = 0; k < RD_SLOTS; k++) begin
      rd_data[k] <= rd_gnt && rd_req.slot_valid[k] ? vrf[rd_req.addr[k] >> 2][rd_req.addr[k][1:0]*32+:32]
                                                  : $urandom();
    end
    if (wr_req.valid && wr_gnt) begin
      logic [31:0] word;
      word = vrf[wr_req.addr >> 2][wr_req.addr[1:0]*32+:32];
      vrf[wr_req.addr >> 2][wr_req.addr[1:0]*32+:32] <= (word & ~wr_req.bit_en) |
                                                        (wr_req.data & wr_req.bit_en);
    end
  end

  logic rd_free;
  logic wr_free;

  always @(negedge i_clk) begin
    rd_free <= ($urandom() % 100) >= busy_rate;
    wr_free <= ($urandom() % 100) >= busy_rate;
  end

  assign rd_gnt = rd_req.valid && rd_free;
  assign wr_gnt = wr_req.valid && wr_free;

  // ===========================================================================
  // Retire checks
  // ===========================================================================

  // Compare the registers that no younger live instruction writes
  function automatic void compare_regs(int index, uop_t uop);
    if (!uop.dst.valid) return;
    for (int r = int'(uop.dst.lo) / 4; r <= int'(uop.dst.hi) / 4; r++) begin
      bit younger;
      younger = 1'b0;
      for (int o = 0; o < WIN_DEPTH; o++) begin
        if (window[o].live && window[o].index > index &&
            ranges_meet(program_q[window[o].index].uop.dst, make_range(r, 1, 1'b0))) begin
          younger = 1'b1;
        end
      end
      if (!younger && vrf[r] !== model_vreg[r]) begin
        $error("instr %0d op %s sew %0d eew %0d lmul %0d vl %0d vstart %0d vm %0b x %h: v%0d is %h, expected %h",
               index, op_name(uop.op), 8 << uop.vtype.vsew, 8 << uop.eew, lmul_log2(uop), uop.vl,
               uop.vstart, uop.vm, uop.scalar, r, vrf[r], model_vreg[r]);
        errors++;
      end
    end
  endfunction

  // Run the model for a finished instruction and compare its writes, result and registers
  function automatic void check_retire(int slot, uop_t uop, bit no_effect);
    bit          exp_sat;
    logic [31:0] exp_result;
    int          exp_writes;
    int          index;
    exp_sat    = 1'b0;
    exp_result = '0;
    exp_writes = 0;
    index      = window[slot].index;
    if (!no_effect) model_exec(uop, exp_sat, exp_result, exp_writes);
    if (window[slot].writes != exp_writes) begin
      $error("instr %0d op %s: %0d writes, expected %0d", index, op_name(uop.op),
             window[slot].writes, exp_writes);
      errors++;
    end
    if (window[slot].vxsat != exp_sat) begin
      $error("instr %0d op %s: vxsat %0b, expected %0b", index, op_name(uop.op),
             window[slot].vxsat, exp_sat);
      errors++;
    end
    if (uop.scalar_dst && window[slot].result !== exp_result) begin
      $error("instr %0d op %s sew %0d vl %0d: result %h, expected %h", index, op_name(uop.op),
             8 << uop.eew, uop.vl, window[slot].result, exp_result);
      errors++;
    end
    compare_regs(index, uop);
    op_count[uop.op]++;
  endfunction

  // A halted instruction is checked as one whose vl is the halt point
  function automatic void check_cut(int slot, uop_t uop, int resume);
    uop_t cut;
    cut = uop;
    if (VL_W'(resume) < cut.vl) cut.vl = VL_W'(resume);
    check_retire(slot, cut, restarts(uop));
  endfunction

`ifndef CHV_UNIT_OWN_HALT_CHECK
  // Every element is counted from vl, and a halted instruction ends at its
  // resume point
  function automatic int model_evl(uop_t uop);
    return uop.vl;
  endfunction

  function automatic void check_halt(int slot, uop_t uop, int resume);
    check_cut(slot, uop, resume);
  endfunction
`endif

  // ===========================================================================
  // Window control
  // ===========================================================================

  // Dispatch, resolve, completion and flush
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      disp_valid <= 1'b0;
      flush_mask <= '0;
      halt       <= 1'b0;
      halt_entry <= '0;
    end else begin
      flush_mask <= '0;

      // Write bookkeeping
      if (wr_req.valid && wr_gnt) begin
        if (verbose) begin
          $display("%0t write e%0d eg %0d data %h en %h", $time, wr_req.entry, wr_req.addr,
                   wr_req.data, wr_req.bit_en);
        end
        window[wr_req.entry].writes++;
        window[wr_req.entry].vxsat |= wr_req.vxsat;
        if (!window[wr_req.entry].live || program_q[window[wr_req.entry].index].kill) begin
          $error("write for a dead or killed entry %0d", wr_req.entry);
          errors++;
        end
      end

      // Completion
      if (evt.done && !flush_mask[evt.done_entry]) begin
        if (!window[evt.done_entry].live || window[evt.done_entry].done) begin
          $error("done for entry %0d not in flight", evt.done_entry);
          errors++;
        end
        window[evt.done_entry].done   = 1'b1;
        window[evt.done_entry].result = evt.done_result;
        if (verbose) $display("%0t done e%0d", $time, evt.done_entry);
      end

      // Dispatch handshake
      if (disp_valid && disp_ready) begin
        if (verbose) begin
          $display("%0t disp e%0d i%0d %s sew%0d vl%0d vs%0d vm%0b k%0b", $time, disp_entry,
                   window[disp_entry].index, op_name(disp_uop.op), 8 << disp_uop.vtype.vsew,
                   disp_uop.vl, disp_uop.vstart, disp_uop.vm,
                   program_q[window[disp_entry].index].kill);
        end
        window[disp_entry].dispatched = 1'b1;
        disp_valid <= 1'b0;
      end

      // Resolve in order, never a killed one
      for (int e = 0; e < WIN_DEPTH; e++) begin
        if (window[e].live && !window[e].resolved && !program_q[window[e].index].kill &&
            $urandom_range(0, 3) == 0) begin
          window[e].resolved = 1'b1;
        end
      end

      // Retire at the head
      if (live_count > 0 && window[head_slot].done &&
          !program_q[window[head_slot].index].kill) begin
        check_retire(head_slot, program_q[window[head_slot].index].uop, 1'b0);
        window[head_slot].live = 1'b0;
        head_slot = (head_slot + 1) % WIN_DEPTH;
        live_count--;
        retired++;
      end

      // Halted event. An instruction that restarts must report no writes and
      // resume at its own vstart.
      if (evt.halted) begin
        if (!halt_active || evt.halted_entry != WIN_IDX_W'(halt_slot) ||
            !window[halt_slot].live) begin
          $error("halted event for entry %0d without a halt", evt.halted_entry);
          errors++;
        end else begin
          uop_t uop;
          bit   restart;
          int   evl;
          uop     = program_q[window[halt_slot].index].uop;
          restart = restarts(uop);
          evl     = model_evl(uop);
          if (verbose) begin
            $display("%0t halted e%0d i%0d vstart %0d wrote %0b", $time, halt_slot,
                     window[halt_slot].index, evt.halted_vstart, evt.halted_wrote);
          end
          if (evt.halted_vstart < uop.vstart || (restart && evt.halted_vstart != uop.vstart) ||
              (evl > uop.vstart && evt.halted_vstart >= evl && !uop.scalar_dst) ||
              (evl <= uop.vstart && evt.halted_vstart != uop.vstart)) begin
            $error("instr %0d op %s vl %0d vstart %0d: halted_vstart %0d out of range",
                   window[halt_slot].index, op_name(uop.op), evl, uop.vstart,
                   evt.halted_vstart);
            errors++;
          end
          if (evt.halted_wrote != (!restart && window[halt_slot].writes != 0)) begin
            $error("instr %0d op %s: halted_wrote %0b after %0d writes", window[halt_slot].index,
                   op_name(uop.op), evt.halted_wrote, window[halt_slot].writes);
            errors++;
          end
          check_halt(halt_slot, uop, evt.halted_vstart);
          if (window[halt_slot].writes != 0) halt_partial++;
          else halt_empty++;
          window[halt_slot].live = 1'b0;
          head_slot = (halt_slot + 1) % WIN_DEPTH;
          tail_slot = head_slot;
          live_count--;
          retired++;
        end
        halt_active = 1'b0;
        halt <= 1'b0;
      end else if (halt_active && !window[halt_slot].live) begin
        // Completed before the halt took effect
        halt_active = 1'b0;
        halt <= 1'b0;
      end

      // Halt the oldest instruction and flush every younger one, as an
      // interrupt stop does. The younger ones must not have written yet.
      if (!halt_active && flush_pending < 0 && live_count > 0 &&
          ($urandom_range(0, 99) < HALT_PCT ||
           (AIM_AT_READS && rd_req.valid && !rd_free && rd_req.entry == WIN_IDX_W'(head_slot) &&
            $urandom_range(0, 7) == 0))) begin
        bit quiet;
        quiet = window[head_slot].live && window[head_slot].dispatched &&
                !window[head_slot].done && !program_q[window[head_slot].index].kill;
        // With HALT_WAITS_FOR_WRITERS, a younger entry that may write also
        // holds the halt back
        for (int k = 1; k < live_count; k++) begin
          if (window[(head_slot+k)%WIN_DEPTH].writes != 0 ||
              (HALT_WAITS_FOR_WRITERS && may_write[(head_slot+k)%WIN_DEPTH])) begin
            quiet = 1'b0;
          end
        end
        if (quiet) begin
          if (verbose) $display("%0t halt e%0d i%0d", $time, head_slot, window[head_slot].index);
          halt_active = 1'b1;
          halt_slot   = head_slot;
          halt_starts++;
          halt       <= 1'b1;
          halt_entry <= WIN_IDX_W'(head_slot);
          for (int k = 1; k < live_count; k++) begin
            flush_mask[(head_slot+k)%WIN_DEPTH] <= 1'b1;
            window[(head_slot+k)%WIN_DEPTH].live = 1'b0;
            retired++;
          end
          disp_valid <= 1'b0;
          live_count = 1;
          tail_slot  = (head_slot + 1) % WIN_DEPTH;
        end
      end

      // Flush a killed instruction at the tail. With AIM_AT_READS, half of
      // the flushes are aimed at its last read while the read waits for a
      // grant and the unit is already ready for the next instruction.
      flushing = 1'b0;
      if (flush_pending >= 0) begin
        if (aim_flush && rd_req.valid && !rd_free && disp_ready &&
            rd_req.entry == WIN_IDX_W'(flush_pending)) begin
          flush_delay = 0;
        end
        if (flush_delay > 0) begin
          flush_delay--;
        end else if (!(disp_valid && disp_entry == WIN_IDX_W'(flush_pending))) begin
          flush_mask[flush_pending] <= 1'b1;
          flushing = 1'b1;
          window[flush_pending].live = 1'b0;
          tail_slot = flush_pending;
          live_count--;
          retired++;
          flush_pending = -1;
        end
      end

      // Allocate and present the next instruction
      if (flush_pending < 0 && !flushing && !halt_active && live_count < WIN_DEPTH &&
          next_instr < NUM_INSTR && !(disp_valid && !disp_ready) &&
          $urandom_range(0, 7) != 0) begin
        int e;
        e = tail_slot;
        window[e] = '{live: 1'b1, dispatched: 1'b0, resolved: 1'b0, done: 1'b0,
                      index: next_instr, writes: 0, vxsat: 1'b0, result: '0};
        disp_valid <= 1'b1;
        disp_entry <= WIN_IDX_W'(e);
        disp_uop   <= program_q[next_instr].uop;
        if (program_q[next_instr].kill) begin
          flush_pending = e;
          flush_delay   = $urandom_range(0, 12);
          if (AIM_AT_READS) aim_flush = $urandom_range(0, 1);
        end
        tail_slot = (tail_slot + 1) % WIN_DEPTH;
        live_count++;
        next_instr++;
      end
    end
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  // Registers from start_word, then the program, then cycles until every
  // instruction has retired or been flushed
  task automatic run_program();
    verbose       = $test$plusargs("verbose");
    errors        = 0;
    retired       = 0;
    head_slot     = 0;
    tail_slot     = 0;
    live_count    = 0;
    next_instr    = 0;
    flush_pending = -1;
    flush_delay   = 0;
    aim_flush     = 1'b0;
    halt_active   = 1'b0;
    halt_slot     = 0;
    halt_starts   = 0;
    halt_partial  = 0;
    halt_empty    = 0;
    busy_rate     = 20;
    for (int e = 0; e < WIN_DEPTH; e++) window[e] = '{default: 0};

    for (int r = 0; r < NUM_VREGS; r++) begin
      for (int w = 0; w < VLEN / 32; w++) begin
        model_vreg[r][w*32+:32] = start_word(r);
      end
      vrf[r] = model_vreg[r];
    end

    for (int n = 0; n < NUM_INSTR; n++) begin
      instr_t ins;
      ins.uop  = random_uop();
      ins.kill = ($urandom_range(0, 19) == 0);
      program_q.push_back(ins);
    end

    i_rst_n = 1'b0;
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;

    cycles = 0;
    while (retired < NUM_INSTR && cycles < MAX_CYCLES) begin
      @(posedge i_clk);
      cycles++;
      if (cycles % 5000 == 0) busy_rate = $urandom_range(0, 60);
      if (ERROR_LIMIT != 0 && errors > ERROR_LIMIT) break;
    end

    repeat (4) @(posedge i_clk);
    for (int r = 0; r < NUM_VREGS; r++) begin
      if (vrf[r] !== model_vreg[r]) begin
        $error("final v%0d is %h, expected %h", r, vrf[r], model_vreg[r]);
        errors++;
      end
    end
    if (retired < NUM_INSTR) begin
      $error("timeout after %0d cycles, %0d of %0d retired", cycles, retired, NUM_INSTR);
      errors++;
    end
  endtask

  task automatic report();
    if (errors == 0) begin
      $display("PASS: %0d instructions in %0d cycles, %0d halts (%0d partly written, %0d empty)",
               NUM_INSTR, cycles, halt_starts, halt_partial, halt_empty);
    end else begin
      $error("FAIL: %0d errors", errors);
    end
    $finish;
  endtask
