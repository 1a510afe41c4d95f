// =============================================================================
// chv_mul_tb.sv : multiplier unit testbench with element model
// =============================================================================

module chv_mul_tb;

  import chv_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned NUM_INSTR = 3000;
  localparam int unsigned MAX_CYCLES = 400000;
  localparam int unsigned HALT_PCT = 2;

  logic i_clk;
  logic i_rst_n;
  logic half;
  logic halt;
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
  // Reference model
  // ===========================================================================

  logic [VLEN-1:0] model_vreg [NUM_VREGS];
  logic [VLEN-1:0] model_prev [NUM_VREGS];

  // Element of the register state before the instruction
  function automatic longint unsigned get_elem(int reg_base, int idx, int eew);
    int byte_off;
    int reg_num;
    longint unsigned value;
    byte_off = idx * (eew / 8);
    reg_num  = reg_base + byte_off / VLENB;
    value    = 0;
    for (int b = 0; b < eew / 8; b++) begin
      value |= longint'(model_prev[reg_num][((byte_off % VLENB) + b)*8+:8]) << (8 * b);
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

  function automatic void model_exec(uop_t uop, output bit vxsat, output int writes);
    mul_op_e op;
    int sew;
    int wsew;
    int deew;
    int vl;
    int vstart;
    longint unsigned s1;
    longint unsigned s2;
    longint unsigned acc;
    longint sa;
    longint sb;
    longint smin;
    longint smax;
    op     = mul_op_e'(uop.op);
    sew    = 8 << uop.vtype.vsew;
    wsew   = 2 * sew;
    deew   = uop.wide_dst ? wsew : sew;
    vl     = uop.vl;
    vstart = uop.vstart;
    vxsat  = 1'b0;
    smax   = (64'sd1 <<< (sew - 1)) - 1;
    smin   = -(64'sd1 <<< (sew - 1));
    model_prev = model_vreg;

    // Every destination EG from vstart to vl - 1 is written once
    writes = 0;
    if (vl > vstart) begin
      writes = (vl - 1) / (32 / deew) - vstart / (32 / deew) + 1;
    end

    for (int i = vstart; i < vl; i++) begin
      longint unsigned res;
      if (!(uop.vm || model_prev[0][i])) continue;
      s2  = get_elem(uop.vs2, i, sew);
      s1  = (uop.src1_kind == SRC_VEC) ? get_elem(uop.vs1, i, sew) : trunc(uop.scalar, sew);
      acc = get_elem(uop.vd, i, deew);
      sa  = sext_val(s2, sew);
      sb  = sext_val(s1, sew);
      case (op)
        MUL_MUL:     res = s2 * s1;
        MUL_MULH:    res = longint'(sa * sb) >>> sew;
        MUL_MULHU:   res = (s2 * s1) >> sew;
        MUL_MULHSU:  res = longint'(sa * longint'(s1)) >>> sew;
        MUL_MACC:    res = s1 * s2 + acc;
        MUL_NMSAC:   res = acc - s1 * s2;
        MUL_MADD:    res = s1 * acc + s2;
        MUL_NMSUB:   res = s2 - s1 * acc;
        MUL_WMUL:    res = sa * sb;
        MUL_WMULU:   res = s2 * s1;
        MUL_WMULSU:  res = sa * longint'(s1);
        MUL_WMACC:   res = acc + sb * sa;
        MUL_WMACCU:  res = acc + s1 * s2;
        MUL_WMACCSU: res = acc + sb * longint'(s2);
        MUL_WMACCUS: res = acc + longint'(s1) * sa;
        MUL_SMUL: begin
          longint product;
          longint shifted;
          product = sa * sb;
          shifted = (product >>> (sew - 1)) + longint'(round_inc(product, sew - 1, uop.vxrm));
          if (shifted > smax) begin
            shifted = smax;
            vxsat   = 1'b1;
          end
          res = shifted;
        end
        MUL_DIVU: res = (s1 == 0) ? '1 : s2 / s1;
        MUL_REMU: res = (s1 == 0) ? s2 : s2 % s1;
        MUL_DIV: begin
          if (sb == 0) res = '1;
          else if (sa == smin && sb == -1) res = smin;
          else res = sa / sb;
        end
        MUL_REM: begin
          if (sb == 0) res = sa;
          else if (sa == smin && sb == -1) res = 0;
          else res = sa % sb;
        end
        default: begin
          res = 0;
          $error("model: op %s not handled", op.name());
        end
      endcase
      set_elem(uop.vd, i, deew, trunc(res, deew));
    end
  endfunction

  // ===========================================================================
  // Random instructions
  // ===========================================================================

  function automatic eg_range_t make_range(int reg_num, int regs, bit whole);
    eg_range_t range;
    range.valid = 1'b1;
    range.whole = whole;
    range.lo    = EG_ADDR_W'(reg_num * 4);
    range.hi    = EG_ADDR_W'(reg_num * 4 + regs * 4 - 1);
    return range;
  endfunction

  function automatic bit overlap(int a, int a_regs, int b, int b_regs);
    return (a < b + b_regs) && (b < a + a_regs);
  endfunction

  function automatic int pick_reg(int regs);
    return ($urandom_range(0, 31) / regs) * regs;
  endfunction

  function automatic uop_t random_uop();
    uop_t    uop;
    mul_op_e op;
    int      sew_lg;
    int      lmul_lg;
    int      vlmax;
    int      d_regs;
    int      s_regs;
    bit      wide;
    bit      three;
    bit      src1_vec;
    bit      legal;

    forever begin
      uop    = '0;
      op     = mul_op_e'($urandom_range(0, MUL_REM));
      wide   = op inside {MUL_WMUL, MUL_WMULU, MUL_WMULSU, MUL_WMACC, MUL_WMACCU, MUL_WMACCSU,
                          MUL_WMACCUS};
      three  = op inside {MUL_MACC, MUL_NMSAC, MUL_MADD, MUL_NMSUB, MUL_WMACC, MUL_WMACCU,
                          MUL_WMACCSU, MUL_WMACCUS};
      sew_lg  = wide ? $urandom_range(0, 1) : $urandom_range(0, 2);
      lmul_lg = wide ? $urandom_range(0, 2) : $urandom_range(0, 3);
      vlmax   = (VLEN << lmul_lg) / (8 << sew_lg);

      uop.unit      = UNIT_MUL;
      uop.op        = OP_W'(op);
      uop.vtype     = '{vill: 1'b0, vma: 1'b0, vta: 1'b0, vsew: sew_e'(sew_lg),
                        vlmul: lmul_e'(lmul_lg)};
      uop.eew       = sew_e'(sew_lg);
      uop.wide_dst  = wide;
      uop.vxrm      = vxrm_e'($urandom_range(0, 3));
      uop.trap_free = 1'b1;

      case ($urandom_range(0, 9))
        0:       uop.vl = '0;
        1, 2, 3: uop.vl = VL_W'(vlmax);
        default: uop.vl = VL_W'($urandom_range(1, vlmax));
      endcase
      uop.vstart = '0;
      if ($urandom_range(0, 3) == 0) begin
        uop.vstart = VSTART_W'($urandom_range(0, (uop.vl == 0) ? 4 : int'(uop.vl)));
      end

      src1_vec = (op != MUL_WMACCUS) && ($urandom_range(0, 2) != 0);
      if (src1_vec) begin
        uop.src1_kind = SRC_VEC;
      end else begin
        uop.src1_kind = SRC_X;
        case ($urandom_range(0, 5))
          0:       uop.scalar = 32'h0000_0000;
          1:       uop.scalar = 32'hFFFF_FFFF;
          2:       uop.scalar = 32'h8000_0000 >> (24 - 8 * sew_lg);
          default: uop.scalar = $urandom();
        endcase
      end
      uop.vm = $urandom_range(0, 1);

      // Register groups and their legal overlaps
      d_regs  = (1 << lmul_lg) << wide;
      s_regs  = 1 << lmul_lg;
      uop.vd  = 5'(pick_reg(d_regs));
      uop.vs2 = 5'(pick_reg(s_regs));
      uop.vs1 = 5'(pick_reg(s_regs));
      if ($urandom_range(0, 3) == 0) begin
        if (wide) uop.vs2 = 5'(uop.vd + s_regs);
        else uop.vs2 = uop.vd;
      end
      if ($urandom_range(0, 5) == 0) begin
        if (wide) uop.vs1 = 5'(uop.vd + s_regs);
        else uop.vs1 = uop.vd;
      end

      legal = 1'b1;
      if (overlap(uop.vd, d_regs, uop.vs2, s_regs) &&
          !(wide ? (uop.vs2 == uop.vd + s_regs) : (uop.vs2 == uop.vd))) begin
        legal = 1'b0;
      end
      if (src1_vec && overlap(uop.vd, d_regs, uop.vs1, s_regs) &&
          !(wide ? (uop.vs1 == uop.vd + s_regs) : (uop.vs1 == uop.vd))) begin
        legal = 1'b0;
      end
      if (!uop.vm && uop.vd == 0) legal = 1'b0;
      if (int'(uop.vd) + d_regs > 32) legal = 1'b0;
      if (legal) break;
    end

    uop.src[OPND_VS2] = make_range(uop.vs2, s_regs, 1'b0);
    if (src1_vec) uop.src[OPND_VS1] = make_range(uop.vs1, s_regs, 1'b0);
    if (three) uop.src[OPND_VS3] = make_range(uop.vd, d_regs, 1'b0);
    if (!uop.vm) uop.src[OPND_VM] = make_range(0, 1, 1'b0);
    uop.dst = make_range(uop.vd, d_regs, 1'b0);
    return uop;
  endfunction

  // ===========================================================================
  // Device under test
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

  chv_mul u_dut (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_half       (half),
    .i_disp_valid (disp_valid),
    .i_disp_entry (disp_entry),
    .i_disp_uop   (disp_uop),
    .o_disp_ready (disp_ready),
    .i_rd_limit   (rd_limit),
    .i_wr_limit   (wr_limit),
    .i_may_write  (may_write),
    .i_flush_mask (flush_mask),
    .i_halt       (halt),
    .i_halt_entry (halt_entry),
    .o_rd_req     (rd_req),
    .i_rd_gnt     (rd_gnt),
    .i_rd_data    (rd_data),
    .o_wr_req     (wr_req),
    .i_wr_gnt     (wr_gnt),
    .i_v0         (v0),
    .o_evt        (evt)
  );

  // ===========================================================================
  // Register file and window
  // ===========================================================================

  logic [VLEN-1:0] vrf [NUM_VREGS];

  typedef struct {
    bit   live;
    bit   dispatched;
    bit   resolved;
    bit   done;
    int   index;
    int   writes;
    bit   vxsat;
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

  assign v0 = vrf[0];

  function automatic bit ranges_meet(eg_range_t a, eg_range_t b);
    return a.valid && b.valid && (a.lo <= b.hi) && (b.lo <= a.hi);
  endfunction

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

  // Run the model for a finished instruction and compare its writes and registers
  function automatic void check_retire(int slot, uop_t uop, bit no_effect);
    bit exp_sat;
    int exp_writes;
    int index;
    exp_sat    = 1'b0;
    exp_writes = 0;
    index      = window[slot].index;
    if (!no_effect) model_exec(uop, exp_sat, exp_writes);
    if (window[slot].writes != exp_writes) begin
      $error("instr %0d op%0d: %0d writes, expected %0d", index, uop.op, window[slot].writes,
             exp_writes);
      errors++;
    end
    if (window[slot].vxsat != exp_sat) begin
      $error("instr %0d op%0d: vxsat %0b, expected %0b", index, uop.op, window[slot].vxsat,
             exp_sat);
      errors++;
    end
    for (int r = int'(uop.dst.lo) / 4; r <= int'(uop.dst.hi) / 4; r++) begin
      bit younger;
      younger = 1'b0;
      for (int o = 0; o < WIN_DEPTH; o++) begin
        if (window[o].live && window[o].index > index &&
            int'(program_q[window[o].index].uop.dst.lo) / 4 <= r &&
            int'(program_q[window[o].index].uop.dst.hi) / 4 >= r) begin
          younger = 1'b1;
        end
      end
      if (!younger && vrf[r] !== model_vreg[r]) begin
        $error("instr %0d op%0d sew %0d vl %0d vstart %0d vm %0b: v%0d is %h, expected %h",
               index, uop.op, 8 << uop.vtype.vsew, uop.vl, uop.vstart, uop.vm, r, vrf[r],
               model_vreg[r]);
        errors++;
      end
    end
  endfunction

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
        window[wr_req.entry].writes++;
        window[wr_req.entry].vxsat |= wr_req.vxsat;
        if (!window[wr_req.entry].live || program_q[window[wr_req.entry].index].kill) begin
          $error("write for a dead or unresolved entry %0d", wr_req.entry);
          errors++;
        end
      end

      // Completion
      if (evt.done && !flush_mask[evt.done_entry]) begin
        slot_t slot;
        slot = window[evt.done_entry];
        if (!slot.live || slot.done) begin
          $error("done for entry %0d not in flight", evt.done_entry);
          errors++;
        end
        window[evt.done_entry].done = 1'b1;
        if (verbose) $display("%0t done e%0d", $time, evt.done_entry);
      end

      // Dispatch handshake
      if (disp_valid && disp_ready) begin
        if (verbose) $display("%0t disp e%0d i%0d op%0d sew%0d vl%0d vs%0d vm%0b k%0b", $time, disp_entry,
                              window[disp_entry].index, disp_uop.op,
                              8 << disp_uop.vtype.vsew, disp_uop.vl, disp_uop.vstart, disp_uop.vm,
                              program_q[window[disp_entry].index].kill);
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
      if (live_count > 0 && window[head_slot].done && !program_q[window[head_slot].index].kill) begin
        check_retire(head_slot, program_q[window[head_slot].index].uop, 1'b0);
        window[head_slot].live = 1'b0;
        head_slot  = (head_slot + 1) % WIN_DEPTH;
        live_count--;
        retired++;
      end

      // Halted event: the elements below halted_vstart are the instruction's only effect
      if (evt.halted) begin
        if (!halt_active || evt.halted_entry != WIN_IDX_W'(halt_slot) ||
            !window[halt_slot].live) begin
          $error("halted event for entry %0d without a halt", evt.halted_entry);
          errors++;
        end else begin
          uop_t uop;
          uop_t cut;
          uop = program_q[window[halt_slot].index].uop;
          if (verbose) $display("%0t halted e%0d i%0d vstart %0d wrote %0b", $time, halt_slot,
                                window[halt_slot].index, evt.halted_vstart, evt.halted_wrote);
          if (evt.halted_vstart < uop.vstart ||
              (uop.vl > uop.vstart && VL_W'(evt.halted_vstart) >= uop.vl) ||
              (uop.vl <= uop.vstart && evt.halted_vstart != uop.vstart)) begin
            $error("instr %0d op%0d vl %0d vstart %0d: halted_vstart %0d out of range",
                   window[halt_slot].index, uop.op, uop.vl, uop.vstart, evt.halted_vstart);
            errors++;
          end
          if (evt.halted_wrote != (window[halt_slot].writes != 0)) begin
            $error("instr %0d op%0d: halted_wrote %0b after %0d writes", window[halt_slot].index,
                   uop.op, evt.halted_wrote, window[halt_slot].writes);
            errors++;
          end
          cut = uop;
          if (VL_W'(evt.halted_vstart) < cut.vl) cut.vl = VL_W'(evt.halted_vstart);
          check_retire(halt_slot, cut, 1'b0);
          if (window[halt_slot].writes != 0) halt_partial++;
          else halt_empty++;
          window[halt_slot].live = 1'b0;
          head_slot  = (halt_slot + 1) % WIN_DEPTH;
          tail_slot  = head_slot;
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
      // Halts are also aimed at a read request that waits for its grant.
      if (!halt_active && flush_pending < 0 && live_count > 0 &&
          ($urandom_range(0, 99) < HALT_PCT ||
           (rd_req.valid && !rd_free && rd_req.entry == WIN_IDX_W'(head_slot) &&
            $urandom_range(0, 7) == 0))) begin
        bit quiet;
        quiet = window[head_slot].live && window[head_slot].dispatched && !window[head_slot].done &&
                !program_q[window[head_slot].index].kill;
        for (int k = 1; k < live_count; k++) begin
          if (window[(head_slot+k)%WIN_DEPTH].writes != 0) quiet = 1'b0;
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

      // Flush a killed instruction at the tail. Half of the flushes are aimed
      // at its last read while the read waits for a grant and the unit is
      // already ready for the next instruction.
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
          tail_slot  = flush_pending;
          live_count--;
          retired++;
          flush_pending = -1;
        end
      end

      // Allocate and present the next instruction
      if (flush_pending < 0 && !flushing && !halt_active && live_count < WIN_DEPTH &&
          next_instr < NUM_INSTR &&
          !(disp_valid && !disp_ready) && $urandom_range(0, 7) != 0) begin
        int e;
        e = tail_slot;
        window[e] = '{live: 1'b1, dispatched: 1'b0, resolved: 1'b0, done: 1'b0,
                      index: next_instr, writes: 0, vxsat: 1'b0};
        disp_valid <= 1'b1;
        disp_entry <= WIN_IDX_W'(e);
        disp_uop   <= program_q[next_instr].uop;
        if (program_q[next_instr].kill) begin
          flush_pending = e;
          flush_delay   = $urandom_range(0, 12);
          aim_flush     = $urandom_range(0, 1);
        end
        tail_slot = (tail_slot + 1) % WIN_DEPTH;
        live_count++;
        next_instr++;
      end
    end
  end

  // Width changes at random times, and often in the cycle a halt starts
  logic halt_q;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      half   <= 1'b0;
      halt_q <= 1'b0;
    end else begin
      halt_q <= halt;
      if ($urandom_range(0, 15) == 0 || (halt && !halt_q && $urandom_range(0, 1) == 0)) begin
        half <= !half;
      end
    end
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    verbose = $test$plusargs("verbose");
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

    // Register contents, with v0 biased to mixed masks
    for (int r = 0; r < NUM_VREGS; r++) begin
      for (int w = 0; w < VLEN / 32; w++) begin
        model_vreg[r][w*32+:32] = $urandom();
      end
      vrf[r] = model_vreg[r];
    end

    // Program; the model runs each instruction as it retires or halts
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
    if (errors == 0) begin
      $display("PASS: %0d instructions in %0d cycles, %0d halts (%0d partly written, %0d empty)",
               NUM_INSTR, cycles, halt_starts, halt_partial, halt_empty);
    end else begin
      $error("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule

