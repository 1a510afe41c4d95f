// =============================================================================
// chv_bound_tb.sv : commit-to-done time across width switches
// =============================================================================

module chv_bound_tb;

  import chv_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned SETTLE_CYCLES = 6;
  localparam int unsigned CASE_CYCLES   = 400;
  localparam int unsigned SWITCH_AFTER  = 12;
  localparam int unsigned MAX_INSTRS    = 2;

  localparam logic [6:0] OPC_VECTOR   = 7'b1010111;
  localparam logic [2:0] FUNCT3_OPIVV = 3'b000;
  localparam logic [2:0] FUNCT3_OPFVV = 3'b001;
  localparam logic [2:0] FUNCT3_OPMVV = 3'b010;
  localparam logic [2:0] FUNCT3_OPFVF = 3'b101;
  localparam logic [4:0] VS2_REG      = 5'd8;

  typedef struct {
    string      name;
    logic [5:0] funct6;
    logic [2:0] funct3;
    logic [4:0] vs1;
    logic [4:0] vd;
    int         lmul_max;
    bit         mask_dst;
    sew_e       sew;
  } form_t;

  typedef struct {
    form_t       form;
    int          lmul_log2;
    int unsigned length;
    bit          masked;
  } instr_t;

  // FP16 mask compares first, then one form of every other kind of FP16
  // step, and the integer unit and the multiplier at each SEW
  form_t forms[] = '{
      '{"vmfgt.vf", 6'b011101, FUNCT3_OPFVF, 5'd16, 5'd27, 3, 1'b1, SEW_16},
      '{"vmflt.vv", 6'b011011, FUNCT3_OPFVV, 5'd16, 5'd27, 3, 1'b1, SEW_16},
      '{"vmfeq.vv", 6'b011000, FUNCT3_OPFVV, 5'd16, 5'd27, 3, 1'b1, SEW_16},
      '{"vfadd.vv", 6'b000000, FUNCT3_OPFVV, 5'd16, 5'd24, 3, 1'b0, SEW_16},
      '{"vfmin.vv", 6'b000100, FUNCT3_OPFVV, 5'd16, 5'd24, 3, 1'b0, SEW_16},
      '{"vfmacc.vv", 6'b101100, FUNCT3_OPFVV, 5'd16, 5'd24, 3, 1'b0, SEW_16},
      '{"vfclass.v", 6'b010011, FUNCT3_OPFVV, 5'b10000, 5'd24, 3, 1'b0, SEW_16},
      '{"vfncvt.f.f.w", 6'b010010, FUNCT3_OPFVV, 5'b10100, 5'd24, 2, 1'b0, SEW_16},
      '{"vadd.vv", 6'b000000, FUNCT3_OPIVV, 5'd16, 5'd24, 3, 1'b0, SEW_8},
      '{"vadd.vv", 6'b000000, FUNCT3_OPIVV, 5'd16, 5'd24, 3, 1'b0, SEW_32},
      '{"vmseq.vv", 6'b011000, FUNCT3_OPIVV, 5'd16, 5'd27, 3, 1'b1, SEW_8},
      '{"vmseq.vv", 6'b011000, FUNCT3_OPIVV, 5'd16, 5'd27, 3, 1'b1, SEW_16},
      '{"vmseq.vv", 6'b011000, FUNCT3_OPIVV, 5'd16, 5'd27, 3, 1'b1, SEW_32},
      '{"vredsum.vs", 6'b000000, FUNCT3_OPMVV, 5'd16, 5'd24, 3, 1'b0, SEW_8},
      '{"vmul.vv", 6'b100101, FUNCT3_OPMVV, 5'd16, 5'd24, 3, 1'b0, SEW_8},
      '{"vmul.vv", 6'b100101, FUNCT3_OPMVV, 5'd16, 5'd24, 3, 1'b0, SEW_16},
      '{"vmul.vv", 6'b100101, FUNCT3_OPMVV, 5'd16, 5'd24, 3, 1'b0, SEW_32},
      '{"vmacc.vv", 6'b101101, FUNCT3_OPMVV, 5'd16, 5'd24, 3, 1'b0, SEW_16},
      '{"vmacc.vv", 6'b101101, FUNCT3_OPMVV, 5'd16, 5'd24, 3, 1'b0, SEW_32}
  };

  // Older instructions placed ahead of an FP16 mask compare: one on other
  // registers, one whose destination the compare reads
  form_t leaders[] = '{
      '{"vfadd.vv", 6'b000000, FUNCT3_OPFVV, 5'd16, 5'd24, 1, 1'b0, SEW_16},
      '{"vfmul.vv", 6'b100100, FUNCT3_OPFVV, 5'd20, 5'd16, 0, 1'b0, SEW_16}
  };

  logic i_clk;
  logic i_rst_n;

  initial i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  int unsigned cycle;

  always @(posedge i_clk) cycle <= cycle + 1;

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic   [    31:0] instr;
  logic   [XLEN-1:0] frs1;
  vtype_t            vtype;
  logic   [VL_W-1:0] vl;
  uop_t              decoded;
  logic              illegal;

  chv_decode u_decode (
    .i_instr      (instr),
    .i_rs1        ('0),
    .i_rs2        ('0),
    .i_frs1       (frs1),
    .i_vtype      (vtype),
    .i_vl         (vl),
    .i_vstart     ('0),
    .i_vxrm       (VXRM_RNU),
    .i_frm        (FRM_RNE),
    .o_uop        (decoded),
    .o_class      (),
    .o_illegal    (illegal),
    .o_fault_first(),
    .o_mem        (),
    .o_store      (),
    .o_csr_serial ()
  );

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic                                                        alloc_valid;
  logic                                                        alloc_ready;
  logic        [WIN_PTR_W-1:0]                                 alloc_ptr;
  logic                                                        resolve_ok;
  logic        [WIN_IDX_W-1:0]                                 resolve_entry;
  logic                                                        commit;
  logic        [WIN_IDX_W-1:0]                                 commit_entry;
  logic        [WIN_DEPTH-1:0]                                 commit_ok;
  logic                                                        seq_empty;
  logic                                                        halt;
  logic        [WIN_IDX_W-1:0]                                 halt_entry;
  logic        [NUM_UNITS-1:0]                                 disp_valid;
  logic        [NUM_UNITS-1:0][ WIN_IDX_W-1:0]                 disp_entry;
  uop_t        [NUM_UNITS-1:0]                                 disp_uop;
  logic        [NUM_UNITS-1:0]                                 disp_ready;
  unit_evt_t   [NUM_UNITS-1:0]                                 unit_evt;
  vrf_rd_req_t [NUM_UNITS-1:0]                                 rd_evt;
  vrf_wr_req_t [NUM_UNITS-1:0]                                 wr_evt;
  logic        [WIN_IDX_W-1:0]                                 head;
  logic        [WIN_DEPTH-1:0][   NUM_SRC-1:0][EG_LIMIT_W-1:0] rd_limit;
  logic        [WIN_DEPTH-1:0][EG_LIMIT_W-1:0]                 wr_limit;
  logic        [WIN_DEPTH-1:0]                                 may_write;
  logic        [WIN_DEPTH-1:0]                                 flush_mask;

  chv_sequencer u_sequencer (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_alloc_valid   (alloc_valid),
    .i_alloc_uop     (decoded),
    .o_alloc_ready   (alloc_ready),
    .o_alloc_ptr     (alloc_ptr),
    .i_resolve_ok    (resolve_ok),
    .i_resolve_entry (resolve_entry),
    .i_commit        (commit),
    .i_commit_entry  (commit_entry),
    .i_flush         (1'b0),
    .i_flush_ptr     ('0),
    .i_halt_req      (1'b0),
    .i_halt_entry    ('0),
    .o_halt          (halt),
    .o_halt_entry    (halt_entry),
    .o_halted        (),
    .o_halted_wrote  (),
    .o_halted_vstart (),
    .o_halted_done   (),
    .o_commit_ok     (commit_ok),
    .o_trapped       (),
    .o_trap_cause    (),
    .o_trap_tval     (),
    .o_trap_vstart   (),
    .o_result        (),
    .o_ff_vl_valid   (),
    .o_ff_vl_entry   (),
    .o_ff_vl_value   (),
    .o_empty         (seq_empty),
    .o_store_pending (),
    .o_access_pending(),
    .o_disp_valid    (disp_valid),
    .o_disp_entry    (disp_entry),
    .o_disp_uop      (disp_uop),
    .i_disp_ready    (disp_ready),
    .i_unit_evt      (unit_evt),
    .i_rd_evt        (rd_evt),
    .i_wr_evt        (wr_evt),
    .o_head          (head),
    .o_rd_limit      (rd_limit),
    .o_wr_limit      (wr_limit),
    .o_may_write     (may_write),
    .o_flush_mask    (flush_mask)
  );

  // ===========================================================================
  // Units
  // ===========================================================================

  logic                                                 half;
  logic        [NUM_UNITS-1:0]                          unit_ready;
  unit_evt_t   [NUM_UNITS-1:0]                          unit_done;
  vrf_rd_req_t [NUM_UNITS-1:0]                          rd_req;
  logic        [NUM_UNITS-1:0][RD_SLOTS-1:0][EG_W-1:0] rd_data;
  vrf_wr_req_t [NUM_UNITS-1:0]                          wr_req;
  logic        [     VLEN-1:0]                          v0;
  logic                                                 done;
  logic        [WIN_IDX_W-1:0]                          done_entry;

  chv_alu u_alu (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_half      (half),
    .i_disp_valid(disp_valid[UNIT_ALU]),
    .i_disp_entry(disp_entry[UNIT_ALU]),
    .i_disp_uop  (disp_uop[UNIT_ALU]),
    .o_disp_ready(unit_ready[UNIT_ALU]),
    .i_rd_limit  (rd_limit),
    .i_wr_limit  (wr_limit),
    .i_may_write (may_write),
    .i_flush_mask(flush_mask),
    .i_halt      (halt),
    .i_halt_entry(halt_entry),
    .o_rd_req    (rd_req[UNIT_ALU]),
    .i_rd_gnt    (rd_req[UNIT_ALU].valid),
    .i_rd_data   (rd_data[UNIT_ALU]),
    .o_wr_req    (wr_req[UNIT_ALU]),
    .i_wr_gnt    (wr_req[UNIT_ALU].valid),
    .i_v0        (v0),
    .o_evt       (unit_done[UNIT_ALU])
  );

  chv_mul u_mul (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_half      (half),
    .i_disp_valid(disp_valid[UNIT_MUL]),
    .i_disp_entry(disp_entry[UNIT_MUL]),
    .i_disp_uop  (disp_uop[UNIT_MUL]),
    .o_disp_ready(unit_ready[UNIT_MUL]),
    .i_rd_limit  (rd_limit),
    .i_wr_limit  (wr_limit),
    .i_may_write (may_write),
    .i_flush_mask(flush_mask),
    .i_halt      (halt),
    .i_halt_entry(halt_entry),
    .o_rd_req    (rd_req[UNIT_MUL]),
    .i_rd_gnt    (rd_req[UNIT_MUL].valid),
    .i_rd_data   (rd_data[UNIT_MUL]),
    .o_wr_req    (wr_req[UNIT_MUL]),
    .i_wr_gnt    (wr_req[UNIT_MUL].valid),
    .i_v0        (v0),
    .o_evt       (unit_done[UNIT_MUL])
  );

  chv_fpu u_fpu (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_half      (half),
    .i_disp_valid(disp_valid[UNIT_FPU]),
    .i_disp_entry(disp_entry[UNIT_FPU]),
    .i_disp_uop  (disp_uop[UNIT_FPU]),
    .o_disp_ready(unit_ready[UNIT_FPU]),
    .i_rd_limit  (rd_limit),
    .i_wr_limit  (wr_limit),
    .i_may_write (may_write),
    .i_flush_mask(flush_mask),
    .i_halt      (halt),
    .i_halt_entry(halt_entry),
    .o_rd_req    (rd_req[UNIT_FPU]),
    .i_rd_gnt    (rd_req[UNIT_FPU].valid),
    .i_rd_data   (rd_data[UNIT_FPU]),
    .o_wr_req    (wr_req[UNIT_FPU]),
    .i_wr_gnt    (wr_req[UNIT_FPU].valid),
    .i_v0        (v0),
    .o_evt       (unit_done[UNIT_FPU])
  );

  // The load-store and permutation units take no work here
  assign rd_req[UNIT_LSU]      = '0;
  assign rd_req[UNIT_PERM]     = '0;
  assign wr_req[UNIT_LSU]      = '0;
  assign wr_req[UNIT_PERM]     = '0;
  assign unit_done[UNIT_LSU]   = '0;
  assign unit_done[UNIT_PERM]  = '0;
  assign unit_ready[UNIT_LSU]  = 1'b0;
  assign unit_ready[UNIT_PERM] = 1'b0;

  always_comb begin
    done       = 1'b0;
    done_entry = '0;
    for (int unsigned u = 0; u < NUM_UNITS; u++) begin
      disp_ready[u] = unit_ready[u];
      unit_evt[u]   = unit_done[u];
      rd_evt[u]     = rd_req[u];
      wr_evt[u]     = wr_req[u];
      if (unit_done[u].done) begin
        done       = 1'b1;
        done_entry = unit_done[u].done_entry;
      end
    end
  end

  // ===========================================================================
  // Register file
  // ===========================================================================

  // Every request is granted in its own cycle, as the register file does for
  // a lone unit, and read data returns in the next cycle. One unit at a time
  // has work, so bank limits never apply.
  logic [EG_W-1:0] eg_store[NUM_EGS];

  always @(posedge i_clk) begin
    for (int unsigned u = 0; u < NUM_UNITS; u++) begin
      for (int unsigned k = 0; k < RD_SLOTS; k++) begin
        rd_data[u][k] <= eg_store[rd_req[u].addr[k]];
      end
      if (wr_req[u].valid) begin
        eg_store[wr_req[u].addr] <= (eg_store[wr_req[u].addr] & ~wr_req[u].bit_en) |
                                    (wr_req[u].data & wr_req[u].bit_en);
      end
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < EGS_PER_REG; w++) begin
      v0[w*EG_W+:EG_W] = eg_store[w];
    end
  end

  // ===========================================================================
  // Case driver
  // ===========================================================================

  int unsigned cases;
  int unsigned switched_cases;
  int unsigned worst_latency;
  string       worst_case;
  int unsigned errors;

  function automatic string describe(instr_t item);
    string text;
    text = $sformatf("%s e%0d m%0d vl %0d", item.form.name, 8 << item.form.sew, 1 << item.lmul_log2,
                     item.length);
    if (item.masked) text = {text, " masked"};
    return text;
  endfunction

  // Random FP16 values, a few of them NaN or signed zero
  function automatic logic [15:0] random_fp16();
    case ($urandom_range(0, 9))
      0:       return 16'h7E00;
      1:       return 16'h8000;
      default: return 16'($urandom());
    endcase
  endfunction

  task automatic fill_registers();
    for (int unsigned a = 0; a < NUM_EGS; a++) begin
      eg_store[a] = {random_fp16(), random_fp16()};
    end
  endtask

  task automatic present(instr_t item);
    instr = {item.form.funct6, !item.masked, VS2_REG, item.form.vs1, item.form.funct3,
             item.form.vd, OPC_VECTOR};
    frs1  = {16'hFFFF, random_fp16()};
    vtype = '{vill: 1'b0, vma: 1'b0, vta: 1'b0, vsew: item.form.sew, vlmul: lmul_e'(item.lmul_log2)};
    vl    = VL_W'(item.length);
  endtask

  // The instructions of a case are allocated in consecutive cycles and
  // committed in order, each as soon as the sequencer allows it, which puts
  // the first at the oldest entry. The width starts at start_half and flips
  // switch_at cycles after the first allocation (never when switch_at is
  // negative).
  task automatic run_case(instr_t items[$], bit start_half, int switch_at, bit parity);
    int unsigned                 start;
    int unsigned                 count;
    int unsigned                 next_commit;
    int unsigned                 commit_cycle[MAX_INSTRS];
    int unsigned                 latency     [MAX_INSTRS];
    bit                          committed   [MAX_INSTRS];
    bit                          finished    [MAX_INSTRS];
    logic        [WIN_IDX_W-1:0] entry       [MAX_INSTRS];
    string                       label;

    @(negedge i_clk);
    half = start_half;
    fill_registers();
    repeat (SETTLE_CYCLES) @(negedge i_clk);
    if (cycle[0] != parity) @(negedge i_clk);

    // Allocate and resolve
    count = items.size();
    start = cycle;
    foreach (items[k]) begin
      present(items[k]);
      #1;
      if (illegal || !alloc_ready) begin
        $error("%s: not accepted (illegal %0b, ready %0b)", describe(items[k]), illegal,
               alloc_ready);
        errors++;
        alloc_valid = 1'b0;
        return;
      end
      entry[k]      = alloc_ptr[WIN_IDX_W-1:0];
      alloc_valid   = 1'b1;
      resolve_ok    = 1'b1;
      resolve_entry = entry[k];
      committed[k]  = 1'b0;
      finished[k]   = 1'b0;
      latency[k]    = 0;
      @(negedge i_clk);
      if ((switch_at >= 0) && (cycle - start == switch_at)) half = !start_half;
    end
    alloc_valid = 1'b0;
    resolve_ok  = 1'b0;

    // Commit and done
    next_commit = 0;
    while (!(finished[count-1] && committed[count-1]) && (cycle - start < CASE_CYCLES)) begin
      if ((switch_at >= 0) && (cycle - start == switch_at)) half = !start_half;
      commit       = (next_commit < count) && commit_ok[entry[next_commit]];
      commit_entry = entry[next_commit];
      if (commit) begin
        committed[next_commit]    = 1'b1;
        commit_cycle[next_commit] = cycle;
        next_commit++;
      end
      for (int unsigned k = 0; k < count; k++) begin
        if (done && (done_entry == entry[k]) && !finished[k]) begin
          finished[k] = 1'b1;
          latency[k]  = committed[k] ? cycle - commit_cycle[k] : 0;
        end
      end
      @(negedge i_clk);
      commit = 1'b0;
    end

    // Check every instruction of the case
    cases++;
    if (switch_at >= 0) switched_cases++;
    for (int unsigned k = 0; k < count; k++) begin
      label = $sformatf("%s%s, %s width%s", describe(items[k]),
                        (k > 0) ? $sformatf(" behind %s", describe(items[0])) : "",
                        start_half ? "half" : "full",
                        (switch_at >= 0) ? $sformatf(", switch after %0d", switch_at) : "");
      if (!finished[k] || !committed[k]) begin
        $error("%s: %s", label, !committed[k] ? "never committed" : "not done");
        errors++;
      end else if (latency[k] > COMMIT_BOUND) begin
        $error("%s: done %0d cycles after its commit, above %0d", label, latency[k],
               COMMIT_BOUND);
        errors++;
      end
      if (latency[k] > worst_latency) begin
        worst_latency = latency[k];
        worst_case    = label;
      end
    end

    while (!seq_empty && (cycle - start < CASE_CYCLES)) @(negedge i_clk);
  endtask

  // ===========================================================================
  // Sweep
  // ===========================================================================

  // Every switch time from the allocation to past the last step at full
  // width, on both parities of the cycle count, for every LMUL, with full and
  // short vl
  initial begin
    instr_t      subject;
    instr_t      leader;
    instr_t      items   [$];
    int unsigned vlmax;
    int unsigned steps;

    i_rst_n       = 1'b0;
    half          = 1'b0;
    alloc_valid   = 1'b0;
    resolve_ok    = 1'b0;
    resolve_entry = '0;
    commit        = 1'b0;
    commit_entry  = '0;
    instr         = '0;
    frs1          = '0;
    vtype         = '0;
    vl            = '0;
    cycle         = 0;
    fill_registers();
    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;

    foreach (forms[f]) begin
      for (int lmul_log2 = 0; lmul_log2 <= forms[f].lmul_max; lmul_log2++) begin
        for (int masked = 0; masked <= 1; masked++) begin
          for (int short_vl = 0; short_vl <= 1; short_vl++) begin
            vlmax   = (VLEN / (8 << forms[f].sew)) << lmul_log2;
            subject = '{forms[f], lmul_log2, vlmax - short_vl, masked[0]};
            steps   = (vlmax + 1) / 2;
            run_case('{subject}, 1'b1, -1, 1'b0);
            for (int switch_at = 0; switch_at <= steps + SWITCH_AFTER; switch_at++) begin
              for (int parity = 0; parity <= 1; parity++) begin
                run_case('{subject}, 1'b0, switch_at, parity[0]);
                run_case('{subject}, 1'b1, switch_at, parity[0]);
              end
            end

            // Behind an older instruction, full width to half only
            if (forms[f].mask_dst && (forms[f].funct3 inside {FUNCT3_OPFVV, FUNCT3_OPFVF})) begin
              foreach (leaders[l]) begin
                leader = '{leaders[l], leaders[l].lmul_max, (VLEN / 16) << leaders[l].lmul_max,
                           1'b0};
                for (int switch_at = 0; switch_at <= 2 * steps + SWITCH_AFTER; switch_at++) begin
                  for (int parity = 0; parity <= 1; parity++) begin
                    items = '{leader, subject};
                    run_case(items, 1'b0, switch_at, parity[0]);
                  end
                end
              end
            end
          end
        end
      end
    end

    $display("FIGURE work bound: %0d cases, %0d switched, worst %0d cycles commit to done (%s)",
             cases, switched_cases, worst_latency, worst_case);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
