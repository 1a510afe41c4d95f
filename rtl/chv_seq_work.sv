// =============================================================================
// chv_seq_work.sv : work bound and commit readiness of the window
// =============================================================================

module chv_seq_work
  import chv_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Entry state
  input logic [WIN_DEPTH-1:0]                                 i_live,
  input logic [WIN_DEPTH-1:0][ WIN_DEPTH-1:0]                 i_older,
  input logic [WIN_DEPTH-1:0][ WIN_DEPTH-1:0]                 i_overlap,
  input uop_t [WIN_DEPTH-1:0]                                 i_uop,
  input logic [WIN_DEPTH-1:0]                                 i_done,
  input logic [WIN_DEPTH-1:0]                                 i_trap_free,
  input logic [WIN_DEPTH-1:0]                                 i_may_write,
  input logic [WIN_DEPTH-1:0][   NUM_SRC-1:0][EG_LIMIT_W-1:0] i_rd_ptr,
  input logic [WIN_DEPTH-1:0][EG_LIMIT_W-1:0]                 i_wr_ptr,

  // Bound within the commit limit
  output logic [WIN_DEPTH-1:0] o_ready
);

  // ===========================================================================
  // Rates
  // ===========================================================================

  localparam int unsigned WORK_W = BOUND_W + 4;
  localparam int unsigned BOUND_MAX = (1 << BOUND_W) - 1;
  localparam int unsigned PORT_LOSS = 3;
  localparam int unsigned LSU_LAT = 2;

  // A unit-stride load that streams has its memory latency behind it, and
  // the extra word of a base that is not word aligned fills the realignment
  // window before the first EG is written. One cycle to report done.
  localparam int unsigned LSU_STREAM = 1;

  // Cycles by which the bound trails the write pointers
  localparam int unsigned BOUND_LAG = 2;

  // Pipeline depth per unit, from operand grant to write grant
  localparam int unsigned DEPTH_ALU = 5;
  localparam int unsigned DEPTH_MUL = 7;
  localparam int unsigned DEPTH_FPU = 5;
  localparam int unsigned DEPTH_LSU = 2;
  localparam int unsigned DEPTH_PERM = 5;

  // The last fold into a 32-bit lane takes two beats at half width
  localparam int unsigned RED_FOLD_ALU = 5;
  localparam int unsigned RED_TREE_FPU = 16;

  logic [WIN_DEPTH-1:0][BOUND_W-1:0] own_work_r, own_work_nxt;
  logic [WIN_DEPTH-1:0][BOUND_W-1:0] bound_r, bound_nxt;
  logic [WIN_DEPTH-1:0] ready_r, ready_nxt;
  logic [WIN_DEPTH-1:0] started;
  logic [WIN_DEPTH-1:0] may_write_prev_r;

  function automatic logic [EG_LIMIT_W-1:0] eg_left(logic [EG_ADDR_W-1:0] hi,
                                                    logic [EG_LIMIT_W-1:0] ptr);
    return ({1'b0, hi} + EG_LIMIT_W'(1'b1)) - ptr;
  endfunction

  // Beats per EG at half width. An ordered FP reduction waits one FMA
  // latency per element, two elements per EG.
  function automatic logic [3:0] beats_per_eg(unit_e unit, logic [OP_W-1:0] op, sew_e sew);
    if (unit == UNIT_MUL) begin
      return (sew == SEW_8) ? 4'd2 : (sew == SEW_16) ? 4'd4 : 4'd8;
    end else if (unit == UNIT_FPU) begin
      return (fpu_op_e'(op) == FPU_REDOSUM) ? 4'd6 : 4'd2;
    end else if (unit == UNIT_LSU) begin
      if (lsu_op_e'(op) inside {LSU_INDEXED_UNORD, LSU_INDEXED_ORD}) return 4'd4 >> sew;
      return (lsu_op_e'(op) == LSU_STRIDED) ? 4'd4 : 4'd1;
    end else if (unit == UNIT_PERM) begin
      // A gather reads one source element per cycle and waits a cycle for
      // its index, up to seven cycles per destination EG
      return (perm_op_e'(op) inside {PERM_RGATHER, PERM_RGATHEREI16}) ? 4'd7 : 4'd2;
    end
    return 4'd2;
  endfunction

  // Pipeline depth, plus the closing steps of reductions: three folds in the
  // integer unit, the fixed addition tree of the unordered FP sum
  function automatic logic [WORK_W-1:0] fixed_work(unit_e unit, logic [OP_W-1:0] op);
    if (unit == UNIT_MUL) return WORK_W'(DEPTH_MUL);
    if (unit == UNIT_FPU) begin
      return (fpu_op_e'(op) inside {FPU_REDUSUM, FPU_REDMIN, FPU_REDMAX}) ? WORK_W'(DEPTH_FPU + RED_TREE_FPU)
                                                                          : WORK_W'(DEPTH_FPU);
    end
    if (unit == UNIT_LSU) begin
      return (lsu_op_e'(op) inside {LSU_INDEXED_UNORD, LSU_INDEXED_ORD}) ? WORK_W'(DEPTH_LSU + LSU_LAT + 4)
                                                                         : WORK_W'(DEPTH_LSU + LSU_LAT);
    end
    if (unit == UNIT_PERM) return WORK_W'(DEPTH_PERM);
    return (alu_op_e'(op) inside {ALU_REDSUM, ALU_REDAND, ALU_REDOR, ALU_REDXOR, ALU_REDMINU, ALU_REDMIN,
                                  ALU_REDMAXU, ALU_REDMAX, ALU_WREDSUMU, ALU_WREDSUM})
           ? WORK_W'(DEPTH_ALU + RED_FOLD_ALU) : WORK_W'(DEPTH_ALU);
  endfunction

  // The iterative divider has no per-EG rate that fits the bound, so a divide
  // reads as saturated until it is done and never commits early.
  function automatic logic is_divide(unit_e unit, logic [OP_W-1:0] op);
    return (unit == UNIT_MUL) && (mul_op_e'(op) inside {MUL_DIVU, MUL_DIV, MUL_REMU, MUL_REM});
  endfunction

  function automatic logic [BOUND_W-1:0] saturate(logic [WORK_W-1:0] value);
    return (value > WORK_W'(BOUND_MAX)) ? BOUND_W'(BOUND_MAX) : value[BOUND_W-1:0];
  endfunction

  // ===========================================================================
  // Own remaining work
  // ===========================================================================

  // An entry has started once its first EG is written
  always_comb begin
    for (int unsigned e = 0; e < WIN_DEPTH; e++) begin
      started[e] = i_uop[e].dst.valid && (i_wr_ptr[e] != {1'b0, i_uop[e].dst.lo});
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < WIN_DEPTH; e++) begin
      logic [EG_LIMIT_W-1:0] left;
      logic                  streams;
      left = '0;
      if (i_uop[e].dst.valid) begin
        left = eg_left(i_uop[e].dst.hi, i_wr_ptr[e]);
      end
      for (int unsigned k = 0; k < RD_SLOTS; k++) begin
        if (i_uop[e].src[k].valid && (eg_left(i_uop[e].src[k].hi, i_rd_ptr[e][k]) > left)) begin
          left = eg_left(i_uop[e].src[k].hi, i_rd_ptr[e][k]);
        end
      end
      streams = (i_uop[e].unit == UNIT_LSU) && (lsu_op_e'(i_uop[e].op) == LSU_UNIT)
             && !i_uop[e].mem_store && i_trap_free[e] && started[e];

      if (!i_live[e] || is_divide(i_uop[e].unit, i_uop[e].op)) begin
        own_work_nxt[e] = BOUND_W'(BOUND_MAX);
      end else if (i_done[e]) begin
        own_work_nxt[e] = '0;
      end else if (streams) begin
        own_work_nxt[e] = saturate(WORK_W'(left) + WORK_W'(LSU_STREAM));
      end else begin
        own_work_nxt[e] = saturate(
          WORK_W'(left) * WORK_W'(beats_per_eg(
            i_uop[e].unit, i_uop[e].op, i_uop[e].vtype.vsew
          )) + fixed_work(
            i_uop[e].unit, i_uop[e].op)
        );
      end
    end
  end

  // ===========================================================================
  // Finish time
  // ===========================================================================

  // Own work behind every older entry this one waits on, plus the port
  // allowance. The allowance stays even for the oldest entry, because a unit
  // can lose cycles that the rates do not count (an FP16 mask compare at half
  // width took three cycles more than its own work).
  always_comb begin
    for (int unsigned e = 0; e < WIN_DEPTH; e++) begin
      logic [BOUND_W-1:0] wait_on;
      wait_on = '0;
      for (int unsigned o = 0; o < WIN_DEPTH; o++) begin
        logic linked;
        linked = (i_uop[o].unit == i_uop[e].unit) || i_overlap[e][o];
        if (i_older[e][o] && !i_done[o] && linked && (bound_r[o] > wait_on)) begin
          wait_on = bound_r[o];
        end
      end

      if (!i_live[e]) begin
        bound_nxt[e] = BOUND_W'(BOUND_MAX);
      end else if (i_done[e]) begin
        bound_nxt[e] = '0;
      end else begin
        bound_nxt[e] = saturate(WORK_W'(own_work_r[e]) + WORK_W'(wait_on) + WORK_W'(PORT_LOSS));
      end
    end
  end

  // ===========================================================================
  // Commit readiness
  // ===========================================================================

  // The bound is taken from pointers BOUND_LAG cycles old. An entry that was
  // allowed to write in each of those cycles has been running since, so it
  // may commit with a bound of that much over the limit. The limit is compared
  // ahead of the register, so that the commit path to the write permission
  // starts at a flip-flop.
  always_comb begin
    for (int unsigned e = 0; e < WIN_DEPTH; e++) begin
      ready_nxt[e] = (bound_nxt[e] <= BOUND_W'(COMMIT_BOUND))
                  || (i_may_write[e] && may_write_prev_r[e]
                      && (bound_nxt[e] <= BOUND_W'(COMMIT_BOUND + BOUND_LAG)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_work_r       <= '1;
      bound_r          <= '1;
      ready_r          <= '0;
      may_write_prev_r <= '0;
    end else begin
      own_work_r       <= own_work_nxt;
      bound_r          <= bound_nxt;
      ready_r          <= ready_nxt;
      may_write_prev_r <= i_may_write;
    end
  end

  assign o_ready = ready_r;

endmodule
