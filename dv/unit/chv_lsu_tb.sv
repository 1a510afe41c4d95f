// =============================================================================
// chv_lsu_tb.sv : load-store unit testbench
// =============================================================================

module chv_lsu_tb;
  import chv_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  localparam int unsigned MEM_BYTES  = 65536;
  localparam int unsigned PROG_MAX   = 64;

  logic                                              clk;
  logic                                              rst_n;
  logic                                              disp_valid;
  logic [WIN_IDX_W-1:0]                              disp_entry;
  uop_t                                              disp_uop;
  logic                                              disp_ready;
  logic [WIN_DEPTH-1:0][NUM_SRC-1:0][EG_LIMIT_W-1:0] rd_limit;
  logic [WIN_DEPTH-1:0][EG_LIMIT_W-1:0]              wr_limit;
  logic [WIN_DEPTH-1:0]                              may_write;
  logic [WIN_DEPTH-1:0]                              may_read;
  logic [WIN_DEPTH-1:0]                              flush_mask;
  logic                                              halt;
  logic [WIN_IDX_W-1:0]                              halt_entry;
  vrf_rd_req_t                                       rd_req;
  logic                                              rd_gnt;
  logic [RD_SLOTS-1:0][EG_W-1:0]                     rd_data;
  vrf_wr_req_t                                       wr_req;
  logic                                              wr_gnt;
  logic [VLEN-1:0]                                   v0;
  unit_evt_t                                         evt;
  logic                                              busy;
  logic                                              bus_err;
  logic [ADDR_W-1:0]                                 bus_err_addr;
  logic                                              mem_req;
  logic                                              mem_gnt;
  logic [ADDR_W-1:0]                                 mem_addr;
  logic                                              mem_we;
  logic [3:0]                                        mem_be;
  logic [31:0]                                       mem_wdata;
  logic                                              mem_rvalid;
  logic [31:0]                                       mem_rdata;
  logic                                              mem_err;
  logic                                              pmp_valid;
  logic [ADDR_W-1:0]                                 pmp_addr;
  logic [ADDR_W-1:0]                                 pmp_len;
  logic                                              pmp_write;
  logic                                              pmp_allow;

  initial clk = 1'b0;
  always #5 clk = !clk;

  chv_lsu u_dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_disp_valid   (disp_valid),
    .i_disp_entry   (disp_entry),
    .i_disp_uop     (disp_uop),
    .o_disp_ready   (disp_ready),
    .i_rd_limit     (rd_limit),
    .i_wr_limit     (wr_limit),
    .i_may_write    (may_write),
    .i_may_read     (may_read),
    .i_flush_mask   (flush_mask),
    .i_halt         (halt),
    .i_halt_entry   (halt_entry),
    .o_rd_req       (rd_req),
    .i_rd_gnt       (rd_gnt),
    .i_rd_data      (rd_data),
    .o_wr_req       (wr_req),
    .i_wr_gnt       (wr_gnt),
    .i_v0           (v0),
    .o_evt          (evt),
    .o_busy         (busy),
    .o_bus_err      (bus_err),
    .o_bus_err_addr (bus_err_addr),
    .o_mem_req      (mem_req),
    .i_mem_gnt      (mem_gnt),
    .o_mem_addr     (mem_addr),
    .o_mem_we       (mem_we),
    .o_mem_be       (mem_be),
    .o_mem_wdata    (mem_wdata),
    .i_mem_rvalid   (mem_rvalid),
    .i_mem_rdata    (mem_rdata),
    .i_mem_err      (mem_err),
    .o_pmp_valid    (pmp_valid),
    .o_pmp_addr     (pmp_addr),
    .o_pmp_len      (pmp_len),
    .o_pmp_write    (pmp_write),
    .i_pmp_allow    (pmp_allow)
  );

  // ===========================================================================
  // Test knobs and counters
  // ===========================================================================

  int unsigned gnt_pct;
  int unsigned lat_max;
  int unsigned vrf_gnt_pct;
  int unsigned stall_pct;
  int unsigned halt_pct;
  logic        commit_on_done;
  int unsigned errors;
  int unsigned checks;
  int unsigned count_trap[16];
  int unsigned count_op[8];
  int unsigned count_masked;
  int unsigned count_vstart;
  int unsigned count_bus_err;
  int unsigned count_element_checks;
  int unsigned count_halted;
  int unsigned count_halted_wrote;
  int unsigned count_halt_done;
  int unsigned count_ff_trim;
  int unsigned count_ff_full;
  int unsigned count_stride_zero;
  int unsigned count_stride_negative;
  int unsigned count_read_ahead;
  int unsigned count_dropped;
  int unsigned count_index_early;
  int unsigned count_index_junk;

  // ===========================================================================
  // Memory, PMP and register file models
  // ===========================================================================

  logic [7:0]  mem      [MEM_BYTES];
  logic [7:0]  ref_mem  [MEM_BYTES];
  logic        err_word [MEM_BYTES / 4];
  logic [31:0] vrf      [NUM_EGS];
  logic [7:0]  ref_vrf  [NUM_VREGS * VLENB];
  logic [31:0] pmp_lo;
  logic [31:0] pmp_hi;

  typedef struct {
    logic [31:0] addr;
    logic [31:0] rdata;
    int unsigned due;
  } pending_t;

  pending_t    pending[$];
  int unsigned cycle;
  logic [31:0] bus_err_seen[$];
  logic [31:0] bus_err_expected[$];

  // Every error response of an access that is not removed gets one strobe, in
  // order. The entry of each request is taken from the unit's request queue,
  // and a flush marks the responses of removed entries as discarded.
  typedef struct {
    logic [31:0]          addr;
    logic [WIN_IDX_W-1:0] entry;
    logic                 discarded;
  } err_record_t;

  err_record_t err_records[$];
  logic        exact_bus_err;

  function automatic logic pmp_check(logic [31:0] addr, logic [31:0] len);
    logic [32:0] last;
    last = {1'b0, addr} + {1'b0, len};
    return !(({1'b0, addr} < {1'b0, pmp_hi}) && (last > {1'b0, pmp_lo}));
  endfunction

  assign pmp_allow = pmp_valid && pmp_check(pmp_addr, pmp_len);
  assign v0        = {vrf[3], vrf[2], vrf[1], vrf[0]};

  logic gnt_roll;
  logic rd_roll;
  logic wr_roll;

  assign mem_gnt = mem_req && gnt_roll;
  assign rd_gnt  = rd_req.valid && rd_roll;
  assign wr_gnt  = wr_req.valid && wr_roll;

  always @(posedge clk) begin
    gnt_roll <= ($urandom_range(99) < gnt_pct);
    rd_roll  <= ($urandom_range(99) < vrf_gnt_pct);
    wr_roll  <= ($urandom_range(99) < vrf_gnt_pct);
  end

  // Memory port: in-order responses from the cycle after the grant. Read data
  // is taken at the grant, so a younger write to the same word granted before
  // the response does not show in it.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    mem_rvalid <= 1'b0;
    mem_err    <= 1'b0;
    mem_rdata  <= 'x;
    if (!rst_n) begin
      pending.delete();
    end else begin
      if (mem_req && mem_gnt) begin
        pending_t item;
        int unsigned start;
        start = (pending.size() != 0) ? pending[$].due + 1 : cycle;
        if (start < cycle) begin
          start = cycle;
        end
        item.addr  = mem_addr;
        item.rdata = {mem[{mem_addr[15:2], 2'd3}], mem[{mem_addr[15:2], 2'd2}],
                      mem[{mem_addr[15:2], 2'd1}], mem[{mem_addr[15:2], 2'd0}]};
        item.due   = start + $urandom_range(lat_max);
        pending.push_back(item);
        if (err_word[mem_addr[15:2]]) begin
          err_records.push_back('{addr: {mem_addr[31:2], 2'b00},
                                  entry: u_dut.u_data.u_write.req_head.entry, discarded: 1'b0});
        end
        if (mem_we && !err_word[mem_addr[15:2]]) begin
          for (int lane = 0; lane < 4; lane++) begin
            if (mem_be[lane]) begin
              mem[{mem_addr[15:2], 2'(lane)}] = mem_wdata[8*lane+:8];
            end
          end
        end
      end
      if (pending.size() != 0 && pending[0].due <= cycle) begin
        pending_t head;
        head = pending.pop_front();
        mem_rvalid <= 1'b1;
        mem_err    <= err_word[head.addr[15:2]];
        mem_rdata  <= head.rdata;
      end
      if (pmp_valid && pmp_len <= 4) begin
        count_element_checks++;
      end
      if (bus_err) begin
        count_bus_err++;
        bus_err_seen.push_back(bus_err_addr);
        while (err_records.size() != 0 && err_records[0].discarded) begin
          void'(err_records.pop_front());
        end
        if (err_records.size() == 0) begin
          $error("bus error at %h without an error response", bus_err_addr);
          errors++;
        end else begin
          if (err_records[0].addr != bus_err_addr) begin
            $error("bus error at %h, expected %h", bus_err_addr, err_records[0].addr);
            errors++;
          end
          void'(err_records.pop_front());
        end
      end
      foreach (err_records[index]) begin
        if (flush_mask[err_records[index].entry]) begin
          err_records[index].discarded = 1'b1;
        end
      end
    end
  end

  // Register file: read data the cycle after the grant, writes at the edge
  always @(posedge clk) begin
    rd_data <= 'x;
    if (rd_gnt) begin
      if (rd_req.slot_valid[1]) begin
        rd_data[1] <= vrf[rd_req.addr[1]];
      end
      if (rd_req.slot_valid[2]) begin
        rd_data[2] <= vrf[rd_req.addr[2]];
      end
    end
    if (wr_gnt) begin
      for (int bit_index = 0; bit_index < EG_W; bit_index++) begin
        if (wr_req.bit_en[bit_index]) begin
          vrf[wr_req.addr][bit_index] = wr_req.data[bit_index];
        end
      end
    end
  end

  // ===========================================================================
  // Instructions and sequencer model
  // ===========================================================================

  // eew is the data EEW; index_eew and index_regs describe the index group
  typedef struct {
    lsu_op_e     op;
    logic        store;
    logic [1:0]  eew;
    logic [1:0]  index_eew;
    logic [3:0]  regs;
    logic [3:0]  index_regs;
    logic [4:0]  vd;
    logic [4:0]  vs2;
    logic        vm;
    logic [31:0] base;
    logic [31:0] stride;
    logic [7:0]  vl;
    logic [6:0]  vstart;
  } instr_t;

  instr_t      prog[PROG_MAX];
  int unsigned prog_len;
  int unsigned prog_next;

  logic        live       [WIN_DEPTH];
  logic        dispatched [WIN_DEPTH];
  logic        trap_free  [WIN_DEPTH];
  logic        finished   [WIN_DEPTH];
  logic        ff_seen    [WIN_DEPTH];
  int unsigned ff_value   [WIN_DEPTH];
  int unsigned prog_index [WIN_DEPTH];
  int unsigned age        [WIN_DEPTH];
  int unsigned wr_ptr     [WIN_DEPTH];
  int unsigned rd_ptr     [WIN_DEPTH];
  int unsigned index_ptr  [WIN_DEPTH];
  int unsigned resolve_at [WIN_DEPTH];
  int unsigned tail_age;
  int unsigned head_age;

  function automatic logic is_indexed(instr_t instr);
    return (instr.op == LSU_INDEXED_UNORD) || (instr.op == LSU_INDEXED_ORD);
  endfunction

  function automatic logic is_element(instr_t instr);
    return is_indexed(instr) || (instr.op == LSU_STRIDED);
  endfunction

  function automatic int unsigned dst_lo(instr_t instr);
    return instr.vd * 4;
  endfunction

  function automatic int unsigned dst_hi(instr_t instr);
    return instr.vd * 4 + instr.regs * 4 - 1;
  endfunction

  function automatic int unsigned index_lo(instr_t instr);
    return instr.vs2 * 4;
  endfunction

  function automatic int unsigned index_hi(instr_t instr);
    return instr.vs2 * 4 + instr.index_regs * 4 - 1;
  endfunction

  function automatic logic overlap(int unsigned lo_a, int unsigned hi_a, int unsigned lo_b,
                                   int unsigned hi_b);
    return (lo_a <= hi_b) && (lo_b <= hi_a);
  endfunction

  function automatic int unsigned min_of(int unsigned a, int unsigned b);
    return (a < b) ? a : b;
  endfunction

  function automatic uop_t make_uop(instr_t instr);
    uop_t uop;
    uop             = '0;
    uop.unit        = UNIT_LSU;
    uop.op          = OP_W'(instr.op);
    uop.vm          = instr.vm;
    uop.vd          = instr.vd;
    uop.vs2         = instr.vs2;
    uop.scalar      = instr.base;
    uop.scalar2     = instr.stride;
    uop.vl          = instr.vl;
    uop.vstart      = instr.vstart;
    uop.vtype.vsew  = sew_e'({1'b0, instr.eew});
    uop.eew         = sew_e'({1'b0, is_indexed(instr) ? instr.index_eew : instr.eew});
    uop.mem_store   = instr.store;
    uop.mem_nregs   = (instr.op == LSU_WHOLE) ? instr.regs : 4'd0;
    uop.trap_free   = 1'b0;
    return uop;
  endfunction

  // Registered limits from live older entries
  always @(posedge clk) begin
    for (int entry = 0; entry < WIN_DEPTH; entry++) begin
      int unsigned limit_vs2;
      int unsigned limit_vs3;
      int unsigned limit_vm;
      int unsigned limit_wr;
      instr_t      mine;
      limit_vs2 = NUM_EGS;
      limit_vs3 = NUM_EGS;
      limit_vm  = NUM_EGS;
      limit_wr  = NUM_EGS;
      mine      = prog[prog_index[entry]];
      for (int older = 0; older < WIN_DEPTH; older++) begin
        instr_t other;
        other = prog[prog_index[older]];
        if (live[older] && live[entry] && !finished[older] && age[older] < age[entry]) begin
          if (!other.store) begin
            if (mine.store && overlap(dst_lo(other), dst_hi(other), dst_lo(mine), dst_hi(mine))) begin
              limit_vs3 = min_of(wr_ptr[older], limit_vs3);
            end
            if (is_indexed(mine)
                && overlap(dst_lo(other), dst_hi(other), index_lo(mine), index_hi(mine))) begin
              limit_vs2 = min_of(wr_ptr[older], limit_vs2);
            end
            if (overlap(dst_lo(other), dst_hi(other), 0, 3)) begin
              limit_vm = min_of(wr_ptr[older], limit_vm);
            end
            if (!mine.store && overlap(dst_lo(other), dst_hi(other), dst_lo(mine), dst_hi(mine))) begin
              limit_wr = min_of(wr_ptr[older], limit_wr);
            end
          end
          if (!mine.store && other.store
              && overlap(dst_lo(other), dst_hi(other), dst_lo(mine), dst_hi(mine))) begin
            limit_wr = min_of(rd_ptr[older], limit_wr);
          end
          if (!mine.store && is_indexed(other)
              && overlap(index_lo(other), index_hi(other), dst_lo(mine), dst_hi(mine))) begin
            limit_wr = min_of(index_ptr[older], limit_wr);
          end
          if (!mine.store && !other.vm && overlap(0, 3, dst_lo(mine), dst_hi(mine))) begin
            limit_wr = 0;
          end
        end
      end
      // An older writer that holds the write limit of the probed entry
      if (limit_hold && entry == probe_entry) begin
        limit_wr = min_of(limit_hold_eg, limit_wr);
      end
      // An older writer of v0 outside the unit that holds the mask limit
      if (mask_hold && entry == probe_entry) begin
        limit_vm = min_of(mask_hold_eg, limit_vm);
      end
      // Limits only grow for a live entry, as in the sequencer, so a stall holds them
      if (!live[entry]) begin
        rd_limit[entry] <= '0;
        wr_limit[entry] <= '0;
      end else if ($urandom_range(99) >= stall_pct) begin
        rd_limit[entry]           <= '0;
        rd_limit[entry][OPND_VS2] <= EG_LIMIT_W'(limit_vs2);
        rd_limit[entry][OPND_VS3] <= EG_LIMIT_W'(limit_vs3);
        rd_limit[entry][OPND_VM]  <= EG_LIMIT_W'(limit_vm);
        wr_limit[entry]           <= EG_LIMIT_W'(limit_wr);
      end
    end
  end

  // may_write: resolved, every older live entry trap-free (or gone, in halt tests)
  always @(posedge clk) begin
    for (int entry = 0; entry < WIN_DEPTH; entry++) begin
      logic older_ok;
      older_ok = 1'b1;
      for (int older = 0; older < WIN_DEPTH; older++) begin
        if (live[older] && age[older] < age[entry] && (commit_on_done || !trap_free[older])) begin
          older_ok = 1'b0;
        end
      end
      may_write[entry] <= rst_n && live[entry] && older_ok && (cycle >= resolve_at[entry])
                          && !flush_mask[entry] && !(permit_hold && entry == probe_entry);
      may_read[entry]  <= rst_n && live[entry] && (cycle >= resolve_at[entry]) && !flush_mask[entry];
    end
  end

  // Pointers from grant events and write checks
  always @(posedge clk) begin
    if (rst_n && rd_gnt) begin
      if (rd_req.slot_valid[2]) begin
        rd_ptr[rd_req.entry] = rd_req.addr[2] + 1;
      end
      if (rd_req.slot_valid[1]) begin
        index_ptr[rd_req.entry] = rd_req.addr[1] + 1;
      end
      if (rd_req.slot_valid[0]) begin
        $error("read on slot 0");
        errors++;
      end
    end
    if (rst_n && wr_gnt) begin
      instr_t instr;
      instr = prog[prog_index[wr_req.entry]];
      if (!live[wr_req.entry] || instr.store || wr_req.addr < dst_lo(instr)
          || wr_req.addr > dst_hi(instr) || wr_req.addr >= wr_limit[wr_req.entry]) begin
        $error("write outside the destination or limit: entry %0d EG %0d", wr_req.entry,
               wr_req.addr);
        errors++;
      end
      wr_ptr[wr_req.entry] = wr_req.addr + 1;
    end
  end

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef struct {
    logic        trap;
    cause_e      cause;
    logic [31:0] tval;
    logic [6:0]  vstart;
    int unsigned ff_vl;
    int unsigned accessed;
  } outcome_t;

  function automatic int unsigned evl_of(instr_t instr);
    unique case (instr.op)
      LSU_WHOLE: return (instr.regs * VLENB) >> instr.eew;
      LSU_MASK:  return (int'(instr.vl) + 7) / 8;
      default:   return instr.vl;
    endcase
  endfunction

  function automatic logic mask_bit(int unsigned elem);
    return ref_vrf[elem / 8][elem % 8];
  endfunction

  function automatic logic [31:0] index_of(instr_t instr, int unsigned elem);
    logic [31:0] value;
    int unsigned ibytes;
    ibytes = 1 << instr.index_eew;
    value  = '0;
    for (int unsigned byte_index = 0; byte_index < ibytes; byte_index++) begin
      value[8*byte_index+:8] = ref_vrf[instr.vs2 * VLENB + elem * ibytes + byte_index];
    end
    return value;
  endfunction

  function automatic logic [31:0] elem_addr(instr_t instr, int unsigned elem);
    if (instr.op == LSU_STRIDED) begin
      return instr.base + elem * instr.stride;
    end else if (is_indexed(instr)) begin
      return instr.base + index_of(instr, elem);
    end
    return instr.base + (elem << instr.eew);
  endfunction

  // Applies the elements of one access below limit to the reference state, in
  // element order, with the RVV trap and fault-only-first rules
  function automatic outcome_t model_apply(instr_t instr, int unsigned limit);
    outcome_t    result;
    int unsigned bytes;
    int unsigned evl;
    logic [31:0] last_word;
    logic        have_word;
    logic        masked;
    evl       = min_of(evl_of(instr), limit);
    result    = '{trap: 1'b0, cause: CAUSE_LOAD_FAULT, tval: '0, vstart: '0,
                  ff_vl: instr.vl, accessed: 0};
    bytes     = 1 << instr.eew;
    masked    = !instr.vm && (instr.op != LSU_WHOLE) && (instr.op != LSU_MASK);
    have_word = 1'b0;
    last_word = '0;
    for (int unsigned elem = instr.vstart; elem < evl; elem++) begin
      logic [31:0] addr;
      logic        bad_align;
      logic        bad_pmp;
      addr = elem_addr(instr, elem);
      if (masked && !mask_bit(elem)) begin
        continue;
      end
      bad_align = (addr % bytes) != 0;
      bad_pmp   = !pmp_check(addr, bytes);
      if (bad_align || bad_pmp) begin
        if (instr.op == LSU_UNIT_FF && elem != 0) begin
          result.ff_vl = elem;
          return result;
        end
        result.trap   = 1'b1;
        result.tval   = addr;
        result.vstart = 7'(elem);
        if (bad_align) begin
          result.cause = instr.store ? CAUSE_STORE_MISALIGN : CAUSE_LOAD_MISALIGN;
        end else begin
          result.cause = instr.store ? CAUSE_STORE_FAULT : CAUSE_LOAD_FAULT;
        end
        return result;
      end
      result.accessed++;

      // Element accesses request every element on its own
      if (is_element(instr)) begin
        have_word = 1'b0;
      end
      for (int unsigned byte_index = 0; byte_index < bytes; byte_index++) begin
        logic [31:0] byte_addr;
        int unsigned reg_byte;
        byte_addr = addr + byte_index;
        reg_byte  = instr.vd * VLENB + elem * bytes + byte_index;
        if (!have_word || (byte_addr >> 2) != last_word) begin
          have_word = 1'b1;
          last_word = byte_addr >> 2;
          if (err_word[byte_addr[15:2]]) begin
            bus_err_expected.push_back({last_word[29:0], 2'b00});
          end
        end
        if (err_word[byte_addr[15:2]]) begin
          continue;
        end
        if (instr.store) begin
          ref_mem[byte_addr[15:0]] = ref_vrf[reg_byte];
        end else begin
          ref_vrf[reg_byte] = ref_mem[byte_addr[15:0]];
        end
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // Event monitor, halts, allocation and dispatch
  // ===========================================================================

  int unsigned resolve_max;
  int unsigned disp_wait;

  // Removes an entry and every younger one, as a trap or a stop does
  function automatic logic [WIN_DEPTH-1:0] remove_from(int unsigned first_age);
    logic [WIN_DEPTH-1:0] mask;
    mask = '0;
    for (int other = 0; other < WIN_DEPTH; other++) begin
      if (live[other] && age[other] >= first_age) begin
        mask[other] = 1'b1;
        live[other] = 1'b0;
      end
    end
    return mask;
  endfunction

  task automatic check_completion(logic [WIN_IDX_W-1:0] entry);
    outcome_t expected;
    instr_t   instr;
    instr    = prog[prog_index[entry]];
    expected = model_apply(instr, 1 << 30);
    checks++;
    count_op[instr.op]++;
    if (evt.trap) begin
      count_trap[evt.trap_cause]++;
    end
    if (!instr.vm) begin
      count_masked++;
    end
    if (instr.vstart != 0) begin
      count_vstart++;
    end
    if (instr.op == LSU_STRIDED && instr.stride == 0) begin
      count_stride_zero++;
    end
    if (instr.op == LSU_STRIDED && instr.stride[31]) begin
      count_stride_negative++;
    end
    if (expected.trap != evt.trap) begin
      $error("instruction %0d: trap %0b expected %0b", prog_index[entry], evt.trap,
             expected.trap);
      errors++;
    end else if (evt.trap && (evt.trap_cause != expected.cause
                              || evt.trap_tval != expected.tval
                              || evt.trap_vstart != expected.vstart)) begin
      $error("instruction %0d: trap cause %0d tval %h vstart %0d, expected %0d %h %0d",
             prog_index[entry], evt.trap_cause, evt.trap_tval, evt.trap_vstart,
             expected.cause, expected.tval, expected.vstart);
      errors++;
    end
    if (evt.done && !trap_free[entry]) begin
      $error("instruction %0d done before trap-free", prog_index[entry]);
      errors++;
    end
    if (instr.op == LSU_UNIT_FF && evt.done) begin
      if (!ff_seen[entry] || ff_value[entry] != expected.ff_vl) begin
        $error("instruction %0d: final vl %0d (reported %0b), expected %0d", prog_index[entry],
               ff_value[entry], ff_seen[entry], expected.ff_vl);
        errors++;
      end
      if (expected.ff_vl < instr.vl) begin
        count_ff_trim++;
      end else begin
        count_ff_full++;
      end
    end
  endtask

  // The halted access must have written exactly the elements below its vstart
  task automatic check_halted(logic [WIN_IDX_W-1:0] entry);
    outcome_t expected;
    instr_t   instr;
    instr = prog[prog_index[entry]];
    checks++;
    if (evt.halted_vstart < instr.vstart) begin
      $error("instruction %0d (%s): halted at %0d below vstart %0d", prog_index[entry],
             instr.op.name(), evt.halted_vstart, instr.vstart);
      errors++;
    end
    expected = model_apply(instr, evt.halted_vstart);
    if (expected.trap) begin
      $error("instruction %0d: halted at %0d past its fault at %0d", prog_index[entry],
             evt.halted_vstart, expected.vstart);
      errors++;
    end
    if (!evt.halted_wrote && expected.accessed != 0) begin
      $error("instruction %0d: halted without a write, %0d elements accessed",
             prog_index[entry], expected.accessed);
      errors++;
    end
    count_halted++;
    if (evt.halted_wrote) begin
      count_halted_wrote++;
      prog[prog_index[entry]].vstart = evt.halted_vstart;
    end
  endtask

  logic halt_before;

  always @(posedge clk) begin
    halt_before <= halt;
  end

  always @(posedge clk) begin
    logic flushing;
    flushing = 1'b0;
    flush_mask <= '0;
    if (!rst_n) begin
      disp_valid <= 1'b0;
      halt       <= 1'b0;
    end else begin
      if (evt.trap_free) begin
        trap_free[evt.trap_free_entry] = 1'b1;
      end
      if (evt.ff_vl) begin
        if (prog[prog_index[evt.ff_vl_entry]].op != LSU_UNIT_FF || ff_seen[evt.ff_vl_entry]) begin
          $error("unexpected final vl event for entry %0d", evt.ff_vl_entry);
          errors++;
        end
        ff_seen[evt.ff_vl_entry]  = 1'b1;
        ff_value[evt.ff_vl_entry] = evt.ff_vl_value;
      end
      if (evt.done || evt.trap) begin
        logic [WIN_IDX_W-1:0] entry;
        entry = evt.done ? evt.done_entry : evt.trap_entry;
        if (!live[entry] || age[entry] != head_age) begin
          $error("completion out of order: entry %0d", entry);
          errors++;
        end
        check_completion(entry);
        finished[entry] = 1'b1;
        if (halt && halt_entry == entry) begin
          // The event left the unit a cycle after its cause, under the previous halt input
          if (evt.trap && halt_before) begin
            $error("instruction %0d: trap reported while it is being halted", prog_index[entry]);
            errors++;
          end
          halt <= 1'b0;
          count_halt_done++;
        end
        if (evt.trap) begin
          flush_mask <= remove_from(age[entry]);
          flushing = 1'b1;
          head_age = tail_age;
        end else begin
          live[entry] = 1'b0;
          head_age++;
        end
      end
      if (evt.halted) begin
        if (!halt || evt.halted_entry != halt_entry || !live[evt.halted_entry]) begin
          $error("halted event for entry %0d without a halt", evt.halted_entry);
          errors++;
        end else begin
          // Restart the halted instruction, as the core does after a stop
          check_halted(evt.halted_entry);
          finished[evt.halted_entry] = 1'b1;
          prog_next  = prog_index[evt.halted_entry];
          flush_mask <= remove_from(age[evt.halted_entry]);
          flushing   = 1'b1;
          head_age   = tail_age;
          halt       <= 1'b0;
        end
      end

      // Removal of the next access alone, as a trap of an instruction between
      // the two does, once the index reader has moved on to it
      if (flush_next_arm && !flushing && !halt && live[1] && dispatched[1]
          && u_dut.u_data.u_elem.u_check.read_next_r && !u_dut.u_data.u_elem.u_check.ahead_r) begin
        flush_mask     <= remove_from(age[1]);
        flushing       = 1'b1;
        tail_age       = age[1];
        prog_next      = prog_index[1] + 1;
        flush_next_arm = 1'b0;
        flush_next_hit = 1'b1;
      end

      start_halt(flushing);
      allocate_and_dispatch(flushing);
    end
  end

  // A halt names the oldest entry once it is dispatched and resolved; every
  // younger entry is removed at once
  task automatic start_halt(inout logic flushing);
    logic [WIN_IDX_W-1:0] entry;
    entry = WIN_IDX_W'(head_age);
    if (!halt && !flushing && halt_pct != 0 && ($urandom_range(999) < halt_pct)
        && head_age != tail_age && live[entry] && dispatched[entry] && !finished[entry]
        && cycle >= resolve_at[entry] && !(evt.done || evt.trap || evt.halted)) begin
      halt       <= 1'b1;
      halt_entry <= entry;
      flush_mask <= remove_from(age[entry] + 1);
      tail_age   = age[entry] + 1;
      prog_next  = prog_index[entry] + 1;
      flushing   = 1'b1;
    end
  endtask

  task automatic allocate_and_dispatch(logic flushing);
    logic [WIN_IDX_W-1:0] slot;
    if (disp_valid && disp_ready) begin
      dispatched[disp_entry] = 1'b1;
    end

    // Allocate in program order into the next window slot
    slot = WIN_IDX_W'(tail_age);
    if (prog_next < prog_len && !live[slot] && !flushing && flush_mask == '0 && !halt) begin
      live[slot]       = 1'b1;
      dispatched[slot] = 1'b0;
      trap_free[slot]  = 1'b0;
      finished[slot]   = 1'b0;
      ff_seen[slot]    = 1'b0;
      prog_index[slot] = prog_next;
      age[slot]        = tail_age;
      wr_ptr[slot]     = dst_lo(prog[prog_next]);
      rd_ptr[slot]     = dst_lo(prog[prog_next]);
      index_ptr[slot]  = index_lo(prog[prog_next]);
      resolve_at[slot] = cycle + $urandom_range(resolve_max);
      tail_age++;
      prog_next++;
    end

    // Oldest undispatched live entry
    disp_valid <= 1'b0;
    for (int unsigned step = head_age; step < tail_age; step++) begin
      logic [WIN_IDX_W-1:0] entry;
      entry = WIN_IDX_W'(step);
      if (live[entry] && !dispatched[entry]
          && !(disp_valid && disp_ready && disp_entry == entry)) begin
        if ($urandom_range(99) < 100 - disp_wait) begin
          disp_valid <= 1'b1;
          disp_entry <= entry;
          disp_uop   <= make_uop(prog[prog_index[entry]]);
        end
        break;
      end
    end
  endtask

  // Ends a run that has gone wrong instead of letting every later program time out
  localparam int unsigned MAX_ERRORS = 50;

  always @(posedge clk) begin
    if (errors >= MAX_ERRORS) begin
      $error("chv_lsu_tb: stopped after %0d errors in %0d checks", errors, checks);
      $finish;
    end
  end

  // ===========================================================================
  // Throughput probe
  // ===========================================================================

  // Memory grants, element PMP checks, and the first range check after the
  // first dispatch
  int unsigned first_grant;
  int unsigned last_grant;
  int unsigned grants;
  int unsigned first_check;
  int unsigned last_check;
  int unsigned elem_checks;
  int unsigned disp_cycle;
  int unsigned range_cycle;
  logic        disp_seen;
  logic        range_seen;

  always @(posedge clk) begin
    if (mem_req && mem_gnt) begin
      if (grants == 0) begin
        first_grant = cycle;
      end
      last_grant = cycle;
      grants++;
    end
    if (pmp_valid && pmp_len <= 4) begin
      if (elem_checks == 0) begin
        first_check = cycle;
      end
      last_check = cycle;
      elem_checks++;
    end
    if (disp_valid && disp_ready && !disp_seen) begin
      disp_cycle = cycle;
      disp_seen  = 1'b1;
    end
    if (pmp_valid && pmp_len > 4 && disp_seen && !range_seen) begin
      range_cycle = cycle;
      range_seen  = 1'b1;
    end
  end

  // Reads granted before the permission of their load, and responses of
  // removed loads dropped by the unit (coverage only, taken from inside)
  logic [WIN_IDX_W-1:0] probe_entry;
  int unsigned          ahead_reads;
  int unsigned          permit_cycle;
  int unsigned          first_write;
  logic                 permit_seen;
  logic                 write_seen;
  logic                 halt_on_ahead;
  int unsigned          halt_period;
  int unsigned          permit_wait;
  logic                 limit_hold;
  int unsigned          limit_hold_eg;
  logic                 mask_hold;
  int unsigned          mask_hold_eg;
  logic                 permit_hold;
  logic                 flush_next_arm;
  logic                 flush_next_hit;

  always @(posedge clk) begin
    if (rst_n && mem_req && mem_gnt && !mem_we
        && !may_write[u_dut.u_data.u_write.req_head.entry]) begin
      count_read_ahead++;
    end
    if (rst_n && u_dut.u_data.u_write.resp_drop) begin
      count_dropped++;
    end
    if (rst_n && u_dut.u_data.u_elem.u_check.read_switch) begin
      count_index_early++;
    end
    if (rst_n && u_dut.u_data.u_elem.u_check.read_next_r && !u_dut.u_data.u_elem.u_check.ahead_r
        && !u_dut.u_data.u_elem.u_check.read_next_ok && !u_dut.u_data.u_elem.u_check.read_junk_r) begin
      count_index_junk++;
    end
    if (mem_req && mem_gnt && !mem_we && !may_write[probe_entry]
        && (u_dut.u_data.u_write.req_head.entry == probe_entry)) begin
      ahead_reads++;
    end
    if (may_write[probe_entry] && !permit_seen) begin
      permit_cycle = cycle;
      permit_seen  = 1'b1;
    end
    if (wr_gnt && (wr_req.entry == probe_entry) && !write_seen) begin
      first_write = cycle;
      write_seen  = 1'b1;
    end

    // Periodic halts: the oldest entry is halted once it has held its write
    // permission for halt_period cycles since its dispatch or last restart
    if (halt_period != 0) begin
      if (halt) begin
        halt_pct    = 0;
        permit_wait = 0;
      end else if (head_age != tail_age && may_write[WIN_IDX_W'(head_age)]) begin
        permit_wait++;
        if (permit_wait >= halt_period) begin
          halt_pct = 1000;
        end
      end
    end

    // One halt of the oldest entry once the probed load has read ahead
    if (halt_on_ahead && halt) begin
      halt_pct      = 0;
      halt_on_ahead = 1'b0;
    end else if (halt_on_ahead && ahead_reads >= 2) begin
      halt_pct = 1000;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Index registers v24 to v31 hold word-aligned offsets below 32 MB
  localparam int unsigned INDEX_REG = 24;

  // Dispatch to the strided range check on the PMP port
  localparam int unsigned STRIDED_CHECK_CYCLES = 6;

  function automatic instr_t random_instr(int unsigned trap_pct);
    instr_t      instr;
    int unsigned kind;
    int unsigned bytes;
    int unsigned vlmax;
    kind             = $urandom_range(99);
    instr.store      = $urandom_range(1);
    instr.vm         = 1'b1;
    instr.vstart     = '0;
    instr.stride     = '0;
    instr.index_eew  = '0;
    instr.index_regs = 4'd1;
    instr.vs2        = '0;
    instr.eew        = 2'($urandom_range(2));
    instr.regs       = 4'(1 << $urandom_range(3));
    if (kind < 22) begin
      instr.op = LSU_UNIT;
    end else if (kind < 30) begin
      instr.op = LSU_WHOLE;
      instr.eew = instr.store ? 2'd0 : instr.eew;
    end else if (kind < 36) begin
      instr.op   = LSU_MASK;
      instr.eew  = 2'd0;
      instr.regs = 4'd1;
    end else if (kind < 48) begin
      instr.op    = LSU_UNIT_FF;
      instr.store = 1'b0;
    end else if (kind < 74) begin
      instr.op = LSU_STRIDED;
    end else begin
      instr.op        = ($urandom_range(1) != 0) ? LSU_INDEXED_ORD : LSU_INDEXED_UNORD;
      instr.index_eew = 2'($urandom_range(2));
      // Index group of EMUL = index EEW / SEW * LMUL, at least one register
      while (((int'(instr.regs) << instr.index_eew) >> instr.eew) > 8) begin
        instr.regs = 4'(instr.regs >> 1);
      end
      instr.index_regs = 4'(((int'(instr.regs) << instr.index_eew) >> instr.eew));
      if (instr.index_regs == 0) begin
        instr.index_regs = 4'd1;
      end
      instr.vs2 = 5'(INDEX_REG);
    end

    bytes = 1 << instr.eew;
    vlmax = instr.regs * VLENB >> instr.eew;
    if (instr.op == LSU_WHOLE || instr.op == LSU_MASK) begin
      instr.vl = 8'($urandom_range(128));
    end else begin
      instr.vl = ($urandom_range(3) == 0) ? 8'(vlmax) : 8'($urandom_range(vlmax));
      instr.vm = ($urandom_range(2) != 0);
    end

    // Loads stay below the index registers; masked loads avoid v0
    if (instr.store) begin
      instr.vd = 5'($urandom_range(31) & ~(int'(instr.regs) - 1));
    end else begin
      instr.vd = 5'($urandom_range(INDEX_REG - 1) & ~(int'(instr.regs) - 1));
      if (!instr.vm && instr.vd == 0) begin
        instr.vd = 5'(instr.regs);
      end
    end
    if ($urandom_range(3) == 0) begin
      instr.vstart = 7'($urandom_range(evl_of(instr) + 2));
    end

    instr.base = 32'h8000 + ($urandom_range(32'h6000) & ~(bytes - 1))
                 + (($urandom_range(3) == 0) ? 32'($urandom_range(3)) * bytes : 0);
    if (instr.op == LSU_STRIDED) begin
      int unsigned pick;
      pick = $urandom_range(9);
      if (pick < 2) begin
        instr.stride = '0;
      end else if (pick < 9) begin
        instr.stride = 32'($urandom_range(16)) * bytes;
        if ($urandom_range(1) != 0) begin
          instr.stride = -instr.stride;
          instr.base   = instr.base + 32'h2000;
        end
      end else begin
        // Crosses the top of the address space
        instr.base   = 32'hFFFF_FF00 + ($urandom_range(32'hF0) & ~(bytes - 1));
        instr.stride = 32'd4 * bytes;
      end
    end
    if ($urandom_range(99) < trap_pct) begin
      if (instr.op == LSU_STRIDED && $urandom_range(1) != 0) begin
        instr.stride = instr.stride + 32'($urandom_range(bytes - 1));
      end else if (is_indexed(instr) && $urandom_range(1) != 0) begin
        // Random register contents as indices, mostly misaligned
        instr.vs2 = 5'($urandom_range(31) & ~(int'(instr.index_regs) - 1));
        if (!instr.store && overlap(dst_lo(instr), dst_hi(instr), index_lo(instr), index_hi(instr))) begin
          instr.vs2 = 5'(INDEX_REG);
        end
      end else begin
        instr.base = instr.base + 32'($urandom_range(bytes - 1));
      end
    end
    return instr;
  endfunction

  task automatic reset_state();
    rst_n = 1'b0;
    for (int entry = 0; entry < WIN_DEPTH; entry++) begin
      live[entry]       = 1'b0;
      dispatched[entry] = 1'b0;
      trap_free[entry]  = 1'b0;
      finished[entry]   = 1'b1;
      ff_seen[entry]    = 1'b0;
      ff_value[entry]   = 0;
      prog_index[entry] = 0;
      age[entry]        = 0;
      wr_ptr[entry]     = 0;
      rd_ptr[entry]     = 0;
      index_ptr[entry]  = 0;
      resolve_at[entry] = 0;
    end
    tail_age       = 0;
    head_age       = 0;
    prog_next      = 0;
    prog_len       = 0;
    grants         = 0;
    elem_checks    = 0;
    disp_seen      = 1'b0;
    range_seen     = 1'b0;
    halt_pct       = 0;
    commit_on_done = 1'b0;
    exact_bus_err  = 1'b1;
    err_records.delete();
    probe_entry    = WIN_IDX_W'(1);
    ahead_reads    = 0;
    permit_seen    = 1'b0;
    write_seen     = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
  endtask

  task automatic fill_state();
    for (int addr = 0; addr < MEM_BYTES; addr++) begin
      mem[addr]     = 8'($urandom);
      ref_mem[addr] = mem[addr];
    end
    for (int word = 0; word < MEM_BYTES / 4; word++) begin
      err_word[word] = 1'b0;
    end
    for (int eg = 0; eg < NUM_EGS; eg++) begin
      vrf[eg] = $urandom;
      if (eg >= INDEX_REG * 4) begin
        vrf[eg] = vrf[eg] & 32'h01FC_00FC;
      end
      for (int lane = 0; lane < 4; lane++) begin
        ref_vrf[eg * 4 + lane] = vrf[eg][8*lane+:8];
      end
    end
  endtask

  task automatic run_program(int unsigned limit_cycles);
    int unsigned start;
    start = cycle;
    prog_next = 0;
    while ((prog_next < prog_len || head_age != tail_age || busy)
           && cycle - start < limit_cycles) begin
      @(posedge clk);
    end
    if (cycle - start >= limit_cycles) begin
      $error("program did not finish in %0d cycles", limit_cycles);
      errors++;
    end
    repeat (2) @(posedge clk);
  endtask

  task automatic compare_state(string name);
    for (int eg = 0; eg < NUM_EGS; eg++) begin
      logic [31:0] expected;
      expected = {ref_vrf[eg * 4 + 3], ref_vrf[eg * 4 + 2], ref_vrf[eg * 4 + 1], ref_vrf[eg * 4]};
      if (vrf[eg] !== expected) begin
        $error("%s: EG %0d is %h, expected %h", name, eg, vrf[eg], expected);
        errors++;
      end
    end
    for (int addr = 0; addr < MEM_BYTES; addr++) begin
      if (mem[addr] !== ref_mem[addr]) begin
        $error("%s: memory %h is %h, expected %h", name, addr, mem[addr], ref_mem[addr]);
        errors++;
        break;
      end
    end
    foreach (err_records[index]) begin
      if (!err_records[index].discarded) begin
        $error("%s: error response at %h without a strobe", name, err_records[index].addr);
        errors++;
      end
    end
    err_records.delete();

    // A halted load drops the words whose write was not out and reads them
    // again when it restarts, so runs with halts are checked per response only
    if (exact_bus_err) begin
      if (bus_err_seen.size() != bus_err_expected.size()) begin
        $error("%s: %0d bus errors, expected %0d", name, bus_err_seen.size(),
               bus_err_expected.size());
        errors++;
      end else begin
        foreach (bus_err_seen[index]) begin
          if (bus_err_seen[index] != bus_err_expected[index]) begin
            $error("%s: bus error at %h, expected %h", name, bus_err_seen[index],
                   bus_err_expected[index]);
            errors++;
          end
        end
      end
    end
    bus_err_seen.delete();
    bus_err_expected.delete();
  endtask

  // One access alone with every grant in one cycle: the port must run one word per cycle
  task automatic throughput(lsu_op_e op, logic store, logic [1:0] eew, logic [31:0] base);
    instr_t      instr;
    int unsigned words;
    int unsigned bytes;
    reset_state();
    gnt_pct       = 100;
    lat_max       = 0;
    vrf_gnt_pct   = 100;
    stall_pct     = 0;
    resolve_max   = 0;
    disp_wait     = 0;
    instr         = '{op: op, store: store, eew: eew, index_eew: 2'd0, regs: 4'd8,
                      index_regs: 4'd1, vd: 5'd8, vs2: 5'd0, vm: 1'b1, base: base,
                      stride: 32'd0, vl: 8'((8 * VLENB) >> eew), vstart: '0};
    prog[0]       = instr;
    prog_len      = 1;
    run_program(400);
    bytes = 8 * VLENB;
    words = (base[1:0] == 2'd0) ? bytes / 4 : bytes / 4 + 1;
    checks++;
    if (grants != words || last_grant - first_grant != words - 1) begin
      $error("throughput: %0d words in %0d cycles, expected %0d in %0d", grants,
             last_grant - first_grant + 1, words, words);
      errors++;
    end
    compare_state("throughput");
  endtask

  // Strided access with a passing range check: one element per cycle
  task automatic element_rate(logic store, logic [1:0] eew, logic [31:0] stride);
    instr_t      instr;
    int unsigned elems;
    reset_state();
    gnt_pct     = 100;
    lat_max     = 0;
    vrf_gnt_pct = 100;
    stall_pct   = 0;
    resolve_max = 0;
    disp_wait   = 0;
    elems       = (4 * VLENB) >> eew;
    instr       = '{op: LSU_STRIDED, store: store, eew: eew, index_eew: 2'd0, regs: 4'd4,
                    index_regs: 4'd1, vd: 5'd8, vs2: 5'd0, vm: 1'b1, base: 32'h9000,
                    stride: stride, vl: 8'(elems), vstart: '0};
    prog[0]     = instr;
    prog_len    = 1;
    run_program(400);
    checks++;
    if (grants != elems || last_grant - first_grant != elems - 1) begin
      $error("element rate: %0d elements in %0d cycles, expected %0d in %0d", grants,
             last_grant - first_grant + 1, elems, elems);
      errors++;
    end
    compare_state("element rate");
  endtask

  // Sets the one-cycle grants and responses of the rate tests
  task automatic fast_ports();
    gnt_pct     = 100;
    lat_max     = 0;
    vrf_gnt_pct = 100;
    stall_pct   = 0;
    resolve_max = 0;
    disp_wait   = 0;
  endtask

  // Elements in consecutive cycles from first to last: the given count of
  // memory grants and, with per-element checks, of element PMP checks
  task automatic check_rate(string name, int unsigned elems, logic checked);
    checks++;
    $display("FIGURE %s: %0d elements granted in %0d cycles, %0d checked in %0d cycles", name,
             grants, last_grant - first_grant + 1, elem_checks,
             (elem_checks == 0) ? 0 : last_check - first_check + 1);
    if (grants != elems || last_grant - first_grant != elems - 1) begin
      $error("%s: %0d elements granted in %0d cycles, expected %0d in %0d", name, grants,
             last_grant - first_grant + 1, elems, elems);
      errors++;
    end
    if (checked && (elem_checks != elems || last_check - first_check != elems - 1)) begin
      $error("%s: %0d element checks in %0d cycles, expected %0d in %0d", name, elem_checks,
             last_check - first_check + 1, elems, elems);
      errors++;
    end
  endtask

  // Indexed access with every element allowed: one element checked and
  // requested per cycle
  task automatic index_rate(logic store, logic [1:0] eew, logic [1:0] index_eew,
                            logic [3:0] regs);
    instr_t      instr;
    int unsigned elems;
    reset_state();
    fast_ports();
    elems   = (int'(regs) * VLENB) >> eew;
    instr   = '{op: LSU_INDEXED_UNORD, store: store, eew: eew, index_eew: index_eew,
                regs: regs, index_regs: 4'((int'(regs) << index_eew) >> eew), vd: 5'd8,
                vs2: 5'(INDEX_REG), vm: 1'b1, base: 32'h8000, stride: 32'd0, vl: 8'(elems),
                vstart: '0};
    prog[0]  = instr;
    prog_len = 1;
    run_program(600);
    check_rate($sformatf("index rate %s eew %0d index eew %0d", store ? "store" : "load",
                         8 << eew, 8 << index_eew), elems, 1'b1);
    compare_state("index rate");
  endtask

  // Unit-stride access across the top of the address space, which is checked
  // element by element: one element checked and one word requested per cycle
  task automatic word_check_rate(logic store);
    instr_t      instr;
    int unsigned elems;
    reset_state();
    fast_ports();
    elems    = 8 * VLENB / 4;
    instr    = '{op: LSU_UNIT, store: store, eew: 2'd2, index_eew: 2'd0, regs: 4'd8,
                 index_regs: 4'd1, vd: 5'd8, vs2: 5'd0, vm: 1'b1, base: 32'hFFFF_FFC0,
                 stride: 32'd0, vl: 8'(elems), vstart: '0};
    prog[0]  = instr;
    prog_len = 1;
    run_program(600);
    check_rate($sformatf("word check rate %s", store ? "store" : "load"), elems, 1'b1);
    compare_state("word check rate");
  endtask

  // Strided range check: cycles from the dispatch to the check on the PMP port
  task automatic strided_check_time(logic [31:0] stride);
    instr_t instr;
    reset_state();
    fast_ports();
    instr    = '{op: LSU_STRIDED, store: 1'b0, eew: 2'd2, index_eew: 2'd0, regs: 4'd8,
                 index_regs: 4'd1, vd: 5'd8, vs2: 5'd0, vm: 1'b1, base: 32'h9000,
                 stride: stride, vl: 8'd32, vstart: 7'd3};
    prog[0]  = instr;
    prog_len = 1;
    run_program(600);
    checks++;
    $display("FIGURE strided range check: %0d cycles from dispatch, stride %0d",
             range_cycle - disp_cycle, $signed(stride));
    if (!range_seen || range_cycle - disp_cycle > STRIDED_CHECK_CYCLES) begin
      $error("strided range check %0d cycles after dispatch (seen %0b), limit %0d",
             range_cycle - disp_cycle, range_seen, STRIDED_CHECK_CYCLES);
      errors++;
    end
    if (elem_checks != 0) begin
      $error("strided range check: %0d element checks after a passing range check", elem_checks);
      errors++;
    end
    compare_state("strided range check");
  endtask

  // A load behind a store that it may not pass: the load reads ahead while the
  // store finishes, and writes its first EG in the cycle after its permission
  task automatic read_ahead_start();
    reset_state();
    fast_ports();
    commit_on_done = 1'b1;
    prog[0]  = '{op: LSU_STRIDED, store: 1'b1, eew: 2'd2, index_eew: 2'd0, regs: 4'd4,
                 index_regs: 4'd1, vd: 5'd4, vs2: 5'd0, vm: 1'b1, base: 32'h9000,
                 stride: 32'd8, vl: 8'd16, vstart: '0};
    prog[1]  = '{op: LSU_UNIT, store: 1'b0, eew: 2'd2, index_eew: 2'd0, regs: 4'd4,
                 index_regs: 4'd1, vd: 5'd8, vs2: 5'd0, vm: 1'b1, base: 32'hA000,
                 stride: 32'd0, vl: 8'd16, vstart: '0};
    prog_len = 2;
    run_program(600);
    checks++;
    $display("FIGURE read ahead: %0d words read before the permission, first write %0d cycles after it",
             ahead_reads, first_write - permit_cycle);
    if (!permit_seen || !write_seen || ahead_reads != MEM_RESP_DEPTH
        || first_write - permit_cycle != 1) begin
      $error("read ahead: %0d words before the permission, first write %0d cycles after it, expected %0d and 1",
             ahead_reads, first_write - permit_cycle, MEM_RESP_DEPTH);
      errors++;
    end
    compare_state("read ahead");
  endtask

  // The next indexed access is removed after the index reader has moved on to
  // it, and a new one with another vstart takes the same entry while the
  // streaming access still issues. The new access must use only its own indices.
  task automatic next_flush_reuse();
    int unsigned junk_before;
    reset_state();
    fast_ports();
    gnt_pct     = 30;
    junk_before = count_index_junk;
    prog[0]  = '{op: LSU_INDEXED_UNORD, store: 1'b0, eew: 2'd2, index_eew: 2'd2, regs: 4'd8,
                 index_regs: 4'd8, vd: 5'd8, vs2: 5'(INDEX_REG), vm: 1'b1, base: 32'h8000,
                 stride: 32'd0, vl: 8'd32, vstart: '0};
    prog[1]  = '{op: LSU_INDEXED_UNORD, store: 1'b0, eew: 2'd2, index_eew: 2'd2, regs: 4'd4,
                 index_regs: 4'd4, vd: 5'd16, vs2: 5'(INDEX_REG), vm: 1'b1, base: 32'h9000,
                 stride: 32'd0, vl: 8'd16, vstart: '0};
    prog[2]  = '{op: LSU_INDEXED_UNORD, store: 1'b0, eew: 2'd2, index_eew: 2'd2, regs: 4'd4,
                 index_regs: 4'd4, vd: 5'd20, vs2: 5'(INDEX_REG + 4), vm: 1'b1, base: 32'hA000,
                 stride: 32'd0, vl: 8'd16, vstart: 7'd3};
    prog_len       = 3;
    flush_next_arm = 1'b1;
    run_program(3000);
    flush_next_arm = 1'b0;
    checks++;
    $display("FIGURE next access removed after its index reads: removed %0b, junk index reads %0d",
             flush_next_hit, count_index_junk - junk_before);
    if (!flush_next_hit || count_index_junk == junk_before) begin
      $error("next flush: removal %0b, junk index reads %0d, expected both",
             flush_next_hit, count_index_junk - junk_before);
      errors++;
    end
    compare_state("next flush");
  endtask

  // ===========================================================================
  // Work left at commit
  // ===========================================================================

  // Work bound of the probed entry, with the load-store rates of the commit
  // rule, from the pointers of this cycle
  localparam int unsigned PORT_CYCLES = 3;

  logic        bound_probe;
  logic        bound_commit_seen;
  int unsigned bound_commit_at;
  int unsigned bound_done_after;
  logic        bound_done_seen;
  int unsigned bound_worst;
  string       bound_worst_name;

  function automatic int unsigned work_bound(logic [WIN_IDX_W-1:0] entry);
    instr_t      instr;
    int unsigned left;
    int unsigned beats;
    int unsigned fixed;
    logic        started;
    instr = prog[prog_index[entry]];
    left  = 0;
    if (!instr.store) begin
      left = dst_hi(instr) + 1 - wr_ptr[entry];
    end else begin
      left = dst_hi(instr) + 1 - rd_ptr[entry];
    end
    if (is_indexed(instr) && index_hi(instr) + 1 - index_ptr[entry] > left) begin
      left = index_hi(instr) + 1 - index_ptr[entry];
    end
    started = !instr.store && (wr_ptr[entry] != dst_lo(instr));
    if (instr.op == LSU_UNIT && !instr.store && trap_free[entry] && started) begin
      return left + 1 + PORT_CYCLES;
    end
    beats = is_indexed(instr) ? (4 >> instr.eew) : (instr.op == LSU_STRIDED) ? 4 : 1;
    fixed = is_indexed(instr) ? 8 : 4;
    return left * beats + fixed + PORT_CYCLES;
  endfunction

  // The entry counts as committed in the first cycle in which it may write,
  // is trap-free and has a bound within the limit. Sampled between edges, when
  // the pointers and events of the edge are settled.
  always @(negedge clk) begin
    if (rst_n && bound_probe && live[0] && !finished[0]) begin
      if (!bound_commit_seen && trap_free[0] && may_write[0] && work_bound(0) <= COMMIT_BOUND) begin
        bound_commit_seen  = 1'b1;
        bound_commit_at    = cycle;
      end
      if (evt.done && evt.done_entry == 0 && !bound_done_seen) begin
        bound_done_seen  = 1'b1;
        bound_done_after = bound_commit_seen ? cycle - bound_commit_at : 0;
      end
    end
  end

  // One masked access alone, with a PMP hole over one element and one-cycle
  // ports. The hole fails the range check, so the elements are checked one by
  // one. Elements from mask_from up to mask_to are masked off, the element
  // of the hole too unless it is to trim a fault-only-first load. From the
  // cycle in which the access would commit, it must be done within the bound.
  task automatic commit_work(lsu_op_e op, logic store, logic [1:0] eew, logic [3:0] regs,
                             logic [31:0] base, logic [31:0] stride, int unsigned hole,
                             logic hole_active, int unsigned mask_from, int unsigned mask_to);
    instr_t      instr;
    int unsigned elems;
    logic [31:0] saved[NUM_EGS];
    string       name;
    reset_state();
    fast_ports();
    saved = vrf;
    elems = (int'(regs) * VLENB) >> eew;
    instr = '{op: op, store: store, eew: eew, index_eew: eew, regs: regs, index_regs: regs,
              vd: 5'd8, vs2: 5'(INDEX_REG), vm: 1'b0, base: base, stride: stride,
              vl: 8'(elems), vstart: '0};

    // Mask, and indices of consecutive elements
    for (int unsigned elem = 0; elem < 128; elem++) begin
      ref_vrf[elem / 8][elem % 8] = !((elem >= mask_from && elem <= mask_to)
                                      || (elem == hole && !hole_active));
    end
    if (is_indexed(instr)) begin
      for (int unsigned elem = 0; elem < elems; elem++) begin
        for (int unsigned byte_index = 0; byte_index < (1 << eew); byte_index++) begin
          ref_vrf[INDEX_REG * VLENB + elem * (1 << eew) + byte_index] =
            8'((elem << eew) >> (8 * byte_index));
        end
      end
    end
    for (int eg = 0; eg < NUM_EGS; eg++) begin
      for (int lane = 0; lane < 4; lane++) begin
        vrf[eg][8*lane+:8] = ref_vrf[eg * 4 + lane];
      end
    end
    pmp_lo = elem_addr(instr, hole);
    pmp_hi = pmp_lo + (1 << eew);

    prog[0]            = instr;
    prog_len           = 1;
    bound_probe        = 1'b1;
    bound_commit_seen  = 1'b0;
    bound_done_seen    = 1'b0;
    bound_done_after   = 0;
    run_program(2000);
    bound_probe = 1'b0;
    pmp_lo      = 32'hFFFF_0000;
    pmp_hi      = 32'hFFFF_0100;

    name = $sformatf("%s %s e%0d m%0d hole %0d%s, mask off %0d-%0d", op.name(),
                     store ? "store" : "load", 8 << eew, regs, hole, hole_active ? " active" : "",
                     mask_from, mask_to);
    checks++;
    if (bound_done_after > bound_worst) begin
      bound_worst      = bound_done_after;
      bound_worst_name = name;
    end
    if (!bound_done_seen || bound_done_after > COMMIT_BOUND) begin
      $error("commit work, %s: done %0d cycles after commit (seen %0b), limit %0d", name,
             bound_done_after, bound_done_seen, COMMIT_BOUND);
      errors++;
    end
    compare_state($sformatf("commit work %s", name));

    // The random programs see the registers they had before
    vrf = saved;
    for (int eg = 0; eg < NUM_EGS; eg++) begin
      for (int lane = 0; lane < 4; lane++) begin
        ref_vrf[eg * 4 + lane] = vrf[eg][8*lane+:8];
      end
    end
  endtask

  // Halt input to the halted event of a load that has nothing in flight
  localparam int unsigned HALT_ANSWER_CYCLES = 8;

  // A load whose third EG waits on a write limit held by an older writer is
  // halted. It must answer at once, restart at the first element of that EG,
  // and complete after the restart.
  task automatic halt_on_limit(logic [1:0] eew, logic [31:0] base);
    int unsigned   halt_cycle;
    int unsigned   answer_cycle;
    int unsigned   expected;
    logic [6:0]    answer_vstart;
    logic          answer_wrote;
    reset_state();
    fast_ports();
    commit_on_done = 1'b1;
    probe_entry    = '0;
    prog[0]  = '{op: LSU_UNIT, store: 1'b0, eew: eew, index_eew: 2'd0, regs: 4'd4,
                 index_regs: 4'd1, vd: 5'd8, vs2: 5'd0, vm: 1'b1, base: base,
                 stride: 32'd0, vl: 8'((4 * VLENB) >> eew), vstart: '0};
    prog_len      = 1;
    limit_hold_eg = 8 * 4 + 2;
    limit_hold    = 1'b1;
    prog_next     = 0;
    fork
      run_program(600);
      begin
        wait (write_seen);
        repeat (12) @(posedge clk);
        halt_pct = 1000;
        wait (halt);
        halt_cycle = cycle;
        halt_pct   = 0;
        wait (evt.halted);
        answer_cycle = cycle;
        answer_vstart = evt.halted_vstart;
        answer_wrote  = evt.halted_wrote;
        limit_hold    = 1'b0;
      end
    join
    expected = (2 * 4) >> eew;
    checks++;
    $display("FIGURE halt on a held write limit, eew %0d: answered %0d cycles after the halt, restart %0d",
             8 << eew, answer_cycle - halt_cycle, answer_vstart);
    if (answer_cycle - halt_cycle > HALT_ANSWER_CYCLES || answer_vstart != expected
        || !answer_wrote) begin
      $error("halt on limit: answer after %0d cycles at %0d (wrote %0b), expected at most %0d and %0d",
             answer_cycle - halt_cycle, answer_vstart, answer_wrote, HALT_ANSWER_CYCLES, expected);
      errors++;
    end
    compare_state($sformatf("halt on limit %0d", 8 << eew));
  endtask

  // An access of 128 elements whose mask is clear but for two elements is
  // halted each time it has held its write permission for the given number of
  // cycles. Each halt must restart past the masked-off elements it has
  // stepped, so the access finishes.
  localparam int unsigned PROGRESS_CYCLES = 4000;

  task automatic masked_halt_progress(lsu_op_e op, logic store, int unsigned period);
    int unsigned start_cycle;
    int unsigned halts_before;
    int unsigned halts;
    logic [31:0] v0_saved[4];
    reset_state();
    fast_ports();
    commit_on_done = 1'b1;
    pmp_lo         = 32'hFFFF_0000;
    pmp_hi         = 32'hFFFF_0100;
    for (int eg = 0; eg < 4; eg++) begin
      v0_saved[eg] = vrf[eg];
    end
    for (int unsigned elem = 0; elem < 128; elem++) begin
      ref_vrf[elem / 8][elem % 8] = (elem == 5) || (elem == 127);
    end
    for (int eg = 0; eg < 4; eg++) begin
      for (int lane = 0; lane < 4; lane++) begin
        vrf[eg][8*lane+:8] = ref_vrf[eg * 4 + lane];
      end
    end
    prog[0] = '{op: op, store: store, eew: 2'd0, index_eew: 2'd0, regs: 4'd8,
                index_regs: 4'd8, vd: 5'd8, vs2: 5'(INDEX_REG), vm: 1'b0, base: 32'h9000,
                stride: (op == LSU_STRIDED) ? 32'd3 : 32'd0, vl: 8'd128, vstart: '0};
    prog_len     = 1;
    halts_before = count_halted;
    start_cycle  = cycle;
    permit_wait  = 0;
    halt_period  = period;
    run_program(PROGRESS_CYCLES);
    halt_period = 0;
    halt_pct    = 0;
    halts       = count_halted - halts_before;
    checks++;
    $display("FIGURE masked halt progress, %s %s, halt after %0d cycles: %0d halts, %0d cycles",
             op.name(), store ? "store" : "load", period, halts, cycle - start_cycle);
    if (halts < 2) begin
      $error("masked halt progress, %s: %0d halts, expected at least 2", op.name(), halts);
      errors++;
    end
    compare_state($sformatf("masked halt progress %s", op.name()));

    // The random programs see the mask they had before
    for (int eg = 0; eg < 4; eg++) begin
      vrf[eg] = v0_saved[eg];
      for (int lane = 0; lane < 4; lane++) begin
        ref_vrf[eg * 4 + lane] = vrf[eg][8*lane+:8];
      end
    end
  endtask

  // A masked unit-stride load with v0 zero whose mask is known for its first
  // 32 elements only, as behind an older writer of v0, steps them ahead of its
  // write permission while an older instruction keeps the permission low. It
  // is halted once it may write and its empty EGs are written. Those elements
  // are masked off and stepped, so it must restart at element 32.
  localparam int unsigned AHEAD_HALT_VSTART = 32;

  task automatic halt_after_read_ahead();
    int unsigned limit_cycle;
    logic [31:0] v0_saved[4];
    logic [6:0]  answer_vstart;
    logic        answer_wrote;
    logic        answered;
    reset_state();
    fast_ports();
    commit_on_done = 1'b1;
    probe_entry    = '0;
    pmp_lo         = 32'hFFFF_0000;
    pmp_hi         = 32'hFFFF_0100;
    for (int eg = 0; eg < 4; eg++) begin
      v0_saved[eg] = vrf[eg];
      vrf[eg]      = '0;
      for (int lane = 0; lane < 4; lane++) begin
        ref_vrf[eg * 4 + lane] = '0;
      end
    end
    prog[0] = '{op: LSU_UNIT, store: 1'b0, eew: 2'd0, index_eew: 2'd0, regs: 4'd8,
                index_regs: 4'd1, vd: 5'd8, vs2: 5'd0, vm: 1'b0, base: 32'h9000,
                stride: 32'd0, vl: 8'd128, vstart: '0};
    prog_len      = 1;
    prog_next     = 0;
    mask_hold_eg  = 1;
    mask_hold     = 1'b1;
    permit_hold   = 1'b1;
    answered      = 1'b0;
    answer_vstart = '0;
    answer_wrote  = 1'b0;
    limit_cycle   = cycle + 1000;
    fork
      run_program(2000);
      begin
        while (!may_read[0] && cycle < limit_cycle) @(posedge clk);
        repeat (30) @(posedge clk);
        permit_hold = 1'b0;
        repeat (30) @(posedge clk);
        halt_pct = 1000;
        while (!halt && cycle < limit_cycle) @(posedge clk);
        halt_pct = 0;
        while (!evt.halted && cycle < limit_cycle) @(posedge clk);
        answered      = evt.halted;
        answer_vstart = evt.halted_vstart;
        answer_wrote  = evt.halted_wrote;
        mask_hold     = 1'b0;
        permit_hold   = 1'b0;
      end
    join
    checks++;
    $display("FIGURE halt after a read-ahead over masked-off elements: answered %0b, restart %0d (wrote %0b)",
             answered, answer_vstart, answer_wrote);
    if (!answered || !answer_wrote || answer_vstart != AHEAD_HALT_VSTART) begin
      $error("halt after read-ahead: answered %0b, restart %0d (wrote %0b), expected %0d",
             answered, answer_vstart, answer_wrote, AHEAD_HALT_VSTART);
      errors++;
    end
    compare_state("halt after read-ahead");
    for (int eg = 0; eg < 4; eg++) begin
      vrf[eg] = v0_saved[eg];
      for (int lane = 0; lane < 4; lane++) begin
        ref_vrf[eg * 4 + lane] = vrf[eg][8*lane+:8];
      end
    end
  endtask

  // Loads that read ahead behind a slow strided load are removed by a halt
  // of that load, with reads on error words outstanding or buffered. Nothing
  // of the removed loads may be written or strobed, and when they run again
  // they must see only their own responses.
  task automatic ahead_flush(int unsigned latency);
    int unsigned dropped_before;
    reset_state();
    fast_ports();
    lat_max        = latency;
    vrf_gnt_pct    = 15;
    commit_on_done = 1'b1;
    dropped_before = count_dropped;
    prog[0]  = '{op: LSU_STRIDED, store: 1'b0, eew: 2'd2, index_eew: 2'd0, regs: 4'd4,
                 index_regs: 4'd1, vd: 5'd4, vs2: 5'd0, vm: 1'b1, base: 32'h9000,
                 stride: 32'd12, vl: 8'd16, vstart: '0};
    for (int index = 1; index < WIN_DEPTH; index++) begin
      prog[index] = '{op: LSU_UNIT, store: 1'b0, eew: 2'd2, index_eew: 2'd0, regs: 4'd4,
                      index_regs: 4'd1, vd: 5'(4 * index + 4), vs2: 5'd0, vm: 1'b1,
                      base: 32'hA000 + 32'(index) * 32'h100, stride: 32'd0, vl: 8'd16,
                      vstart: '0};
    end
    prog_len = WIN_DEPTH;
    for (int word = 0; word < MEM_BYTES / 4; word++) begin
      err_word[word] = (word >= 32'hA100 / 4) && (word < 32'hA108 / 4);
    end
    halt_on_ahead = 1'b1;
    exact_bus_err = 1'b0;
    run_program(3000);
    halt_on_ahead = 1'b0;
    halt_pct      = 0;
    checks++;
    $display("FIGURE ahead flush, latency up to %0d: %0d responses of removed loads dropped",
             latency, count_dropped - dropped_before);
    if (count_dropped == dropped_before) begin
      $error("ahead flush: no response of a removed load was dropped");
      errors++;
    end
    compare_state($sformatf("ahead flush %0d", latency));
    for (int word = 0; word < MEM_BYTES / 4; word++) begin
      err_word[word] = 1'b0;
    end
  endtask

  // Picks a PMP hole at an element of a random instruction
  task automatic place_pmp_hole();
    instr_t      instr;
    int unsigned elem;
    instr  = prog[$urandom_range(prog_len - 1)];
    elem   = (evl_of(instr) == 0) ? 0 : $urandom_range(evl_of(instr) - 1);
    pmp_lo = elem_addr(instr, elem) + $urandom_range(3);
    pmp_hi = pmp_lo + 1 + $urandom_range(16);
  endtask

  task automatic random_test(int unsigned seed_index, int unsigned trap_pct,
                             int unsigned pmp_pct, int unsigned err_pct,
                             int unsigned halt_rate);
    reset_state();
    gnt_pct        = 40 + $urandom_range(60);
    lat_max        = $urandom_range(4);
    vrf_gnt_pct    = 50 + $urandom_range(50);
    stall_pct      = $urandom_range(20);
    resolve_max    = $urandom_range(12);
    disp_wait      = $urandom_range(50);
    halt_pct       = halt_rate;
    exact_bus_err  = (halt_rate == 0);
    commit_on_done = (halt_rate != 0);
    prog_len       = 4 + $urandom_range(PROG_MAX - 4);
    for (int index = 0; index < prog_len; index++) begin
      prog[index] = random_instr(trap_pct);
    end
    if ($urandom_range(99) < pmp_pct) begin
      place_pmp_hole();
    end else begin
      pmp_lo = 32'hFFFF_0000;
      pmp_hi = 32'hFFFF_0100;
    end
    for (int word = 0; word < MEM_BYTES / 4; word++) begin
      err_word[word] = ($urandom_range(999) < err_pct);
    end
    run_program(60000);
    compare_state($sformatf("random %0d", seed_index));
  endtask

  initial begin
    errors     = 0;
    checks     = 0;
    count_masked          = 0;
    count_vstart          = 0;
    count_bus_err         = 0;
    count_element_checks  = 0;
    count_halted          = 0;
    count_halted_wrote    = 0;
    count_halt_done       = 0;
    count_ff_trim         = 0;
    count_ff_full         = 0;
    count_stride_zero     = 0;
    count_stride_negative = 0;
    count_read_ahead      = 0;
    count_dropped         = 0;
    count_index_early     = 0;
    count_index_junk      = 0;
    foreach (count_trap[cause]) begin
      count_trap[cause] = 0;
    end
    foreach (count_op[op]) begin
      count_op[op] = 0;
    end
    cycle      = 0;
    disp_valid = 1'b0;
    flush_mask = '0;
    halt       = 1'b0;
    halt_entry = '0;
    halt_before = 1'b0;
    halt_on_ahead = 1'b0;
    halt_period   = 0;
    permit_wait   = 0;
    limit_hold    = 1'b0;
    limit_hold_eg = 0;
    mask_hold     = 1'b0;
    mask_hold_eg  = 0;
    permit_hold   = 1'b0;
    flush_next_arm = 1'b0;
    flush_next_hit = 1'b0;
    bound_probe    = 1'b0;
    bound_worst    = 0;
    rst_n      = 1'b0;
    gnt_pct    = 100;
    lat_max    = 0;
    pmp_lo     = 32'hFFFF_0000;
    pmp_hi     = 32'hFFFF_0100;
    fill_state();

    // Streaming rate, aligned and realigned bases
    throughput(LSU_UNIT, 1'b0, 2'd2, 32'h8000);
    throughput(LSU_UNIT, 1'b1, 2'd2, 32'h9000);
    throughput(LSU_UNIT, 1'b0, 2'd0, 32'hA001);
    throughput(LSU_UNIT, 1'b1, 2'd1, 32'hB002);
    throughput(LSU_WHOLE, 1'b0, 2'd0, 32'hC003);
    throughput(LSU_UNIT_FF, 1'b0, 2'd1, 32'hD000);
    element_rate(1'b0, 2'd2, 32'd8);
    element_rate(1'b1, 2'd0, -32'd3);
    element_rate(1'b0, 2'd1, 32'd0);

    // Element checks at the port's rate, and the strided range check time
    index_rate(1'b0, 2'd2, 2'd2, 4'd8);
    index_rate(1'b1, 2'd2, 2'd2, 4'd8);
    index_rate(1'b0, 2'd0, 2'd0, 4'd8);
    index_rate(1'b1, 2'd1, 2'd1, 4'd8);
    index_rate(1'b0, 2'd0, 2'd1, 4'd4);
    index_rate(1'b1, 2'd0, 2'd2, 4'd2);
    word_check_rate(1'b0);
    word_check_rate(1'b1);
    strided_check_time(32'd12);
    strided_check_time(-32'd40);

    // Read-ahead start and the removal of loads that read ahead
    read_ahead_start();
    ahead_flush(0);
    ahead_flush(6);
    halt_on_limit(2'd2, 32'h9000);
    halt_on_limit(2'd0, 32'h9001);
    masked_halt_progress(LSU_STRIDED, 1'b1, 24);
    masked_halt_progress(LSU_STRIDED, 1'b0, 24);
    masked_halt_progress(LSU_INDEXED_ORD, 1'b1, 24);
    masked_halt_progress(LSU_INDEXED_UNORD, 1'b0, 24);
    masked_halt_progress(LSU_UNIT, 1'b1, 16);
    masked_halt_progress(LSU_UNIT, 1'b0, 16);
    halt_after_read_ahead();
    next_flush_reuse();

    // Accesses checked element by element commit only with their remaining
    // work within the bound, at every EEW and LMUL
    for (int eew = 0; eew < 3; eew++) begin
      for (int regs = 1; regs <= 8; regs = regs * 2) begin
        int unsigned elems;
        int unsigned hole;
        elems = (regs * VLENB) >> eew;
        hole  = 6 >> eew;
        commit_work(LSU_UNIT_FF, 1'b0, 2'(eew), 4'(regs), 32'h9000, 32'd0, hole, 1'b0, 0, 0);
        commit_work(LSU_UNIT_FF, 1'b0, 2'(eew), 4'(regs), 32'h9000, 32'd0, elems - 1, 1'b1, 1, 1);
        commit_work(LSU_UNIT_FF, 1'b0, 2'(eew), 4'(regs), 32'h9000, 32'd0, hole, 1'b0, 1, elems - 2);
        commit_work(LSU_UNIT, 1'b0, 2'(eew), 4'(regs), 32'h9000, 32'd0, hole, 1'b0, 1, elems - 2);
        commit_work(LSU_UNIT, 1'b1, 2'(eew), 4'(regs), 32'h9000, 32'd0, hole, 1'b0, 0, 0);
        commit_work(LSU_STRIDED, 1'b0, 2'(eew), 4'(regs), 32'h9000, 32'd3 << eew, hole, 1'b0, 1,
                    elems - 2);
        commit_work(LSU_STRIDED, 1'b1, 2'(eew), 4'(regs), 32'h9400, -(32'd1 << eew), hole, 1'b0, 0,
                    0);
        commit_work(LSU_INDEXED_UNORD, 1'b0, 2'(eew), 4'(regs), 32'h9000, 32'd0, hole, 1'b0, 1,
                    elems - 2);
        commit_work(LSU_INDEXED_ORD, 1'b1, 2'(eew), 4'(regs), 32'h9000, 32'd0, hole, 1'b0, 0, 0);
      end
    end
    // Misaligned fault-only-first load, trimmed after a long masked-off run
    commit_work(LSU_UNIT_FF, 1'b0, 2'd1, 4'd2, 32'h9001, 32'd0, 15, 1'b1, 0, 14);
    commit_work(LSU_UNIT_FF, 1'b0, 2'd1, 4'd8, 32'h9001, 32'd0, 60, 1'b1, 0, 59);
    commit_work(LSU_UNIT_FF, 1'b0, 2'd2, 4'd2, 32'h9002, 32'd0, 7, 1'b1, 0, 6);
    $display("FIGURE commit work: done at most %0d cycles after commit (%s)", bound_worst,
             bound_worst_name);

    // Random programs: plain, then with traps, PMP holes and bus errors, then with halts
    for (int index = 0; index < 40; index++) begin
      random_test(index, 0, 0, 0, 0);
    end
    for (int index = 40; index < 120; index++) begin
      random_test(index, 8, 60, 3, 0);
    end
    for (int index = 120; index < 200; index++) begin
      random_test(index, 8, 40, 3, 20 + $urandom_range(60));
    end

    $display("accesses: unit %0d, ff %0d, strided %0d, indexed %0d/%0d, whole %0d, mask %0d",
             count_op[LSU_UNIT], count_op[LSU_UNIT_FF], count_op[LSU_STRIDED],
             count_op[LSU_INDEXED_UNORD], count_op[LSU_INDEXED_ORD], count_op[LSU_WHOLE],
             count_op[LSU_MASK]);
    $display("traps: misaligned %0d/%0d, access fault %0d/%0d; masked %0d, vstart %0d",
             count_trap[CAUSE_LOAD_MISALIGN], count_trap[CAUSE_STORE_MISALIGN],
             count_trap[CAUSE_LOAD_FAULT], count_trap[CAUSE_STORE_FAULT], count_masked,
             count_vstart);
    $display("strides: zero %0d, negative %0d; fault-only-first: trimmed %0d, full %0d",
             count_stride_zero, count_stride_negative, count_ff_trim, count_ff_full);
    $display("halts: %0d (%0d after a write), %0d finished first", count_halted,
             count_halted_wrote, count_halt_done);
    $display("bus errors %0d, element checks %0d", count_bus_err, count_element_checks);
    $display("reads ahead of the permission %0d, responses of removed loads dropped %0d",
             count_read_ahead, count_dropped);
    $display("index reads started for the next access %0d, of which left as junk %0d",
             count_index_early, count_index_junk);
    if (errors == 0) begin
      $display("chv_lsu_tb: %0d checks passed", checks);
    end else begin
      $error("chv_lsu_tb: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
