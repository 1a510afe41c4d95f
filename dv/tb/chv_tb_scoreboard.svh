// =============================================================================
// chv_tb_scoreboard.svh : reference-model comparison at each acknowledge
// =============================================================================

// Retire callbacks for commit logs
class chv_tb_retire_hook;
  virtual function void scalar(int unsigned pc, bit [31:0] instr, int unsigned rd, bit [31:0] value);
  endfunction
  virtual function void scalar_store(int unsigned pc, bit [31:0] instr, int unsigned addr,
                                     int unsigned size, bit [31:0] data);
  endfunction
  virtual function void vector(int unsigned pc, bit [31:0] instr, chv_ref_model model,
                               chv_ref_outcome_t outcome);
  endfunction
endclass

class chv_tb_scoreboard;

  chv_ref_model model;
  chv_mem_image dut_image;
  int           errors;
  int unsigned  checked;

  // Registers that a discarded restart-from-zero instruction may have written
  // in part before the stop, left open at the next state check
  bit [31:0]    loose_regs;

  localparam bit [31:0] DUMP_BASE = 32'h0000_F000;

  function new(chv_ref_model model, chv_mem_image dut_image);
    this.model     = model;
    this.dut_image = dut_image;
  endfunction

  function void fail(string message);
    errors++;
    $error("scoreboard: %s", message);
  endfunction

  // ===========================================================================
  // Acknowledge
  // ===========================================================================

  function chv_ref_outcome_t acknowledge(bit [31:0] pc, bit [31:0] instr, bit [31:0] rs1,
                                         bit [31:0] rs2, bit [31:0] frs1, bit half_active,
                                         bit trap, bit [3:0] cause, bit [31:0] tval,
                                         bit [6:0] vstart, bit [31:0] result);
    chv_ref_outcome_t expected;
    string            where;

    expected = model.execute(instr, rs1, rs2, frs1, half_active);
    checked++;
    where = $sformatf("pc %h instr %h (rs1 %h rs2 %h)", pc, instr, rs1, rs2);

    if (trap != expected.trap) begin
      fail($sformatf("%s: trap %0d, expected %0d (cause %0d tval %h vstart %0d)", where, trap,
                     expected.trap, expected.cause, expected.tval, expected.vstart));
      return expected;
    end
    if (trap) begin
      if (cause != expected.cause[3:0]) begin
        fail($sformatf("%s: cause %0d, expected %0d", where, cause, expected.cause));
      end
      if (tval != expected.tval) begin
        fail($sformatf("%s: tval %h, expected %h", where, tval, expected.tval));
      end
      if (vstart != expected.vstart[6:0]) begin
        fail($sformatf("%s: vstart %0d, expected %0d", where, vstart, expected.vstart));
      end
    end else if (result != expected.result) begin
      fail($sformatf("%s: result %h, expected %h", where, result, expected.result));
    end
    return expected;
  endfunction

  // ===========================================================================
  // Interrupt stop
  // ===========================================================================

  // The restart instruction either took effect below the restart vstart, which
  // the model repeats with execute_partial, or is discarded. Returns 1 for the
  // first. What the block wrote at and above the restart element shows up in
  // the state check that follows, against the model's registers and memory.
  function bit stop(bit [31:0] pc, bit [31:0] instr, bit [31:0] rs1, bit [31:0] rs2,
                    bit [31:0] frs1, bit half_active, bit [6:0] vstart);
    chv_ref_outcome_t outcome;
    string            where;

    where = $sformatf("pc %h instr %h", pc, instr);
    loose_regs = '0;
    if (vstart == model.vstart) begin
      loose_regs = restart_dest(instr);
      return 0;
    end

    // The restart element is never below the issue vstart, also for an
    // instruction that has no element to run. The model follows the block, so
    // that the state check compares the rest.
    if (vstart < model.vstart) begin
      fail($sformatf("%s: stop restart vstart %0d below the issue vstart %0d (vl %0d)", where, vstart,
                     model.vstart, model.vl));
      model.vstart = 32'(vstart);
      return 0;
    end

    // Reductions and mask scans restart from element zero or finish
    if (model.restarts_whole(model.decode(instr)) && vstart < model.vl) begin
      fail($sformatf("%s: restart-from-zero instruction halted at vstart %0d", where, vstart));
    end

    outcome = model.execute_partial(instr, rs1, rs2, frs1, half_active, 32'(vstart));
    checked++;
    if (outcome.trap) begin
      fail($sformatf("%s: halted at vstart %0d, but the model traps (cause %0d at element %0d)",
                     where, vstart, outcome.cause, outcome.vstart));
    end
    return 1;
  endfunction

  // ===========================================================================
  // Scalar load and end of test
  // ===========================================================================

  function void scalar_load(bit [31:0] pc, bit [31:0] addr, int unsigned size);
    for (int b = 0; b < size; b++) begin
      if (dut_image.read8(addr + b) != model.mem.read8(addr + b)) begin
        fail($sformatf("pc %h: scalar load of %h reads byte %h, model has %h", pc, addr + b,
                       dut_image.read8(addr + b), model.mem.read8(addr + b)));
        return;
      end
    end
  endfunction

  // Destination registers of an instruction that restarts from element zero.
  // Such an instruction writes its destination as it goes, and its reissue
  // writes it again, so after a stop the destination holds no defined value.
  function bit [31:0] restart_dest(bit [31:0] instr);
    bit [5:0]  funct6;
    bit [2:0]  funct3;
    bit [4:0]  field;
    bit [4:0]  vd;
    int        regs;
    bit [31:0] mask;

    funct6 = instr[31:26];
    funct3 = instr[14:12];
    field  = instr[19:15];
    vd     = instr[11:7];
    regs   = 0;
    if (instr[6:0] == 7'b1010111) begin
      if (funct3 == 3'b010 && funct6 <= 6'h07) regs = 1;
      if (funct3 == 3'b000 && (funct6 == 6'h30 || funct6 == 6'h31)) regs = 1;
      if (funct3 == 3'b001 && funct6 inside {6'h01, 6'h03, 6'h05, 6'h07}) regs = 1;
      if (funct3 == 3'b010 && funct6 == 6'h14 && field inside {5'd1, 5'd2, 5'd3}) regs = 1;
      if (funct3 == 3'b010 && (funct6 == 6'h17 || (funct6 == 6'h14 && field == 5'd16))) begin
        regs = (model.vtype[2] == 1'b0) ? (1 << model.vtype[1:0]) : 1;
      end
    end
    mask = '0;
    for (int r = 0; r < regs; r++) mask[(int'(vd) + r) % 32] = 1'b1;
    return mask;
  endfunction

  // The dumped registers left open take the block's values in the model
  function void adopt_loose_regs();
    for (int r = 0; r < 32; r++) begin
      if (loose_regs[r]) begin
        for (int b = 0; b < 16; b++) begin
          model.mem.write8(DUMP_BASE + 16 * r + b, dut_image.read8(DUMP_BASE + 16 * r + b));
          model.vreg[r][8*b+:8] = dut_image.read8(DUMP_BASE + 16 * r + b);
        end
      end
    end
    loose_regs = '0;
  endfunction

  function void compare_memory();
    int unsigned mismatches = 0;
    adopt_loose_regs();
    for (int unsigned addr = 0; addr < 32'h1_0000; addr += 4) begin
      if (dut_image.read32(addr) != model.mem.read32(addr)) begin
        mismatches++;
        if (mismatches <= 8) begin
          fail($sformatf("memory at %h is %h, expected %h", addr, dut_image.read32(addr),
                         model.mem.read32(addr)));
        end
      end
    end
    if (mismatches > 8) fail($sformatf("%0d memory words differ in all", mismatches));
  endfunction

endclass
