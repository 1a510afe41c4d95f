// =============================================================================
// chv_fpu_red.sv : FP16 reduction partial sums and tree
// =============================================================================

module chv_fpu_red
  import chv_pkg::*;
  import chv_fpu_pkg::*;
(
  input logic    i_clk,
  input logic    i_rst_n,
  input logic    i_start,
  input logic    i_clear,
  input fpu_op_e i_op,

  // Elements from the operand stage
  input  logic        i_scalar_valid,
  input  logic [15:0] i_scalar,
  input  logic        i_elem_valid,
  input  logic        i_elem_active,
  input  logic [ 2:0] i_elem_index,
  input  logic [15:0] i_elem,
  output logic        o_elem_ready,
  input  logic        i_finish,

  // Additions through FMA pipe 0
  output logic                 o_fma_req,
  input  logic                 i_adv,
  output logic [         15:0] o_fma_a,
  output logic [         15:0] o_fma_b,
  output logic [RED_IDX_W-1:0] o_fma_dst,
  input  logic                 i_res_held,
  input  logic                 i_res_valid,
  input  logic [RED_IDX_W-1:0] i_res_dst,
  input  logic [         15:0] i_res_value,
  input  logic [          4:0] i_res_fflags,

  // Final value
  output logic        o_result_valid,
  output logic [15:0] o_result,
  output logic [ 4:0] o_fflags,
  input  logic        i_result_taken,
  output logic        o_busy
);

  // ===========================================================================
  // State
  // ===========================================================================

  // Values 0-7 hold the partial sums, 8-14 the tree and 15 the scalar or
  // accumulator.
  localparam logic [RED_IDX_W-1:0] ACC = RED_IDX_W'(RED_REGS - 1);

  typedef enum logic [1:0] {
    RED_IDLE  = 2'd0,
    RED_ELEMS = 2'd1,
    RED_TREE  = 2'd2,
    RED_WAIT  = 2'd3
  } red_state_e;

  red_state_e                      state_r;
  logic       [RED_REGS-1:0][15:0] value_r;
  logic       [RED_REGS-1:0]       empty_r;
  logic       [RED_REGS-1:0]       inflight_r;
  logic       [         4:0]       fflags_r;
  logic       [         2:0]       tree_op_r;
  logic                            scalar_snan_r;
  logic                            elem_seen_r;
  logic                            unordered;
  logic                            ordered;
  logic                            acc_nan;
  logic                            min_op;
  logic                            select_op;

  assign unordered = i_op == FPU_REDUSUM;
  assign ordered   = i_op == FPU_REDOSUM;
  assign min_op    = i_op == FPU_REDMIN;
  assign select_op = !(unordered || ordered);

  // ===========================================================================
  // Operand reads with forwarding from the pipe output. The result held at
  // the output counts as ready even on a cycle when the pipe does not move,
  // because the pipe always moves when an addition is issued.
  // ===========================================================================

  function automatic logic [RED_IDX_W-1:0] tree_a(logic [2:0] op);
    case (op)
      3'd0:    return 4'd0;
      3'd1:    return 4'd2;
      3'd2:    return 4'd4;
      3'd3:    return 4'd6;
      3'd4:    return 4'd8;
      3'd5:    return 4'd10;
      3'd6:    return 4'd12;
      default: return ACC;
    endcase
  endfunction

  function automatic logic [RED_IDX_W-1:0] tree_b(logic [2:0] op);
    case (op)
      3'd0:    return 4'd1;
      3'd1:    return 4'd3;
      3'd2:    return 4'd5;
      3'd3:    return 4'd7;
      3'd4:    return 4'd9;
      3'd5:    return 4'd11;
      3'd6:    return 4'd13;
      default: return 4'd14;
    endcase
  endfunction

  function automatic logic [RED_IDX_W-1:0] tree_dst(logic [2:0] op);
    case (op)
      3'd0:    return 4'd8;
      3'd1:    return 4'd9;
      3'd2:    return 4'd10;
      3'd3:    return 4'd11;
      3'd4:    return 4'd12;
      3'd5:    return 4'd13;
      3'd6:    return 4'd14;
      default: return ACC;
    endcase
  endfunction

  logic [RED_REGS-1:0]       ready;
  logic [RED_REGS-1:0][15:0] current;

  always_comb begin
    for (int unsigned k = 0; k < RED_REGS; k++) begin
      logic arriving;
      arriving   = i_res_held && (i_res_dst == RED_IDX_W'(k));
      ready[k]   = !inflight_r[k] || arriving;
      current[k] = arriving ? i_res_value : value_r[k];
    end
  end

  // Minimum or maximum of the accumulator and one element
  function automatic logic [15:0] min_max(logic [15:0] acc, logic [15:0] elem, logic take_min);
    logic [15:0] acc_key;
    logic [15:0] elem_key;
    acc_key  = acc[15] ? ~acc : {1'b1, acc[14:0]};
    elem_key = elem[15] ? ~elem : {1'b1, elem[14:0]};
    if (is_nan16(elem[14:0])) begin
      return acc;
    end else if (is_nan16(acc[14:0])) begin
      return elem;
    end else if (take_min) begin
      return (elem_key < acc_key) ? elem : acc;
    end else begin
      return (elem_key > acc_key) ? elem : acc;
    end
  endfunction

  // ===========================================================================
  // Element and tree steps
  // ===========================================================================

  logic                 elem_add;
  logic                 elem_store;
  logic                 tree_go;
  logic                 tree_add;
  logic [RED_IDX_W-1:0] ta;
  logic [RED_IDX_W-1:0] tb;
  logic [RED_IDX_W-1:0] td;
  logic [RED_IDX_W-1:0] elem_dst;

  assign ta       = tree_a(tree_op_r);
  assign tb       = tree_b(tree_op_r);
  assign td       = tree_dst(tree_op_r);
  assign elem_dst = unordered ? {1'b0, i_elem_index} : ACC;

  always_comb begin
    elem_add     = 1'b0;
    elem_store   = 1'b0;
    o_elem_ready = 1'b0;
    if (state_r == RED_ELEMS && i_elem_valid && !i_scalar_valid) begin
      if (!i_elem_active) begin
        o_elem_ready = 1'b1;
      end else if (select_op) begin
        o_elem_ready = 1'b1;
      end else if (unordered && empty_r[elem_dst]) begin
        elem_store   = 1'b1;
        o_elem_ready = 1'b1;
      end else if (ready[elem_dst]) begin
        elem_add     = 1'b1;
        o_elem_ready = i_adv;
      end
    end
  end

  assign tree_go  = (state_r == RED_TREE) && ready[ta] && ready[tb];
  assign tree_add = tree_go && !empty_r[ta] && !empty_r[tb];

  assign o_fma_req = elem_add || tree_add;
  assign o_fma_a   = elem_add ? current[elem_dst] : current[ta];
  assign o_fma_b   = elem_add ? i_elem : current[tb];
  assign o_fma_dst = elem_add ? elem_dst : td;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= RED_IDLE;
      empty_r       <= '1;
      inflight_r    <= '0;
      fflags_r      <= '0;
      tree_op_r     <= '0;
      scalar_snan_r <= 1'b0;
      elem_seen_r   <= 1'b0;
    end else if (i_clear) begin
      state_r    <= RED_IDLE;
      inflight_r <= '0;
    end else if (i_start) begin
      state_r       <= RED_ELEMS;
      empty_r       <= '1;
      inflight_r    <= '0;
      fflags_r      <= '0;
      tree_op_r     <= '0;
      scalar_snan_r <= 1'b0;
      elem_seen_r   <= 1'b0;
    end else begin
      // Results of additions
      if (i_res_valid) begin
        value_r[i_res_dst]    <= i_res_value;
        inflight_r[i_res_dst] <= 1'b0;
        fflags_r              <= fflags_r | i_res_fflags;
      end

      if (i_scalar_valid) begin
        value_r[ACC]  <= i_scalar;
        empty_r[ACC]  <= 1'b0;
        scalar_snan_r <= select_op && is_snan16(i_scalar[14:0]);
      end

      if (o_elem_ready && i_elem_active) begin
        elem_seen_r <= 1'b1;
        if (elem_store) begin
          value_r[elem_dst] <= i_elem;
          empty_r[elem_dst] <= 1'b0;
        end else if (elem_add) begin
          inflight_r[elem_dst] <= 1'b1;
        end else begin
          value_r[ACC] <= min_max(value_r[ACC], i_elem, min_op);
          if (is_snan16(i_elem[14:0])) begin
            fflags_r[FFLAG_NV] <= 1'b1;
          end
        end
      end

      if (state_r == RED_ELEMS && i_finish) begin
        state_r <= unordered ? RED_TREE : RED_WAIT;
      end

      // Tree, one node at a time in a fixed order
      if (tree_go && (!tree_add || i_adv)) begin
        if (tree_add) begin
          inflight_r[td] <= 1'b1;
          empty_r[td]    <= 1'b0;
        end else if (!empty_r[ta]) begin
          value_r[td] <= current[ta];
          empty_r[td] <= 1'b0;
        end else if (!empty_r[tb]) begin
          value_r[td] <= current[tb];
          empty_r[td] <= 1'b0;
        end
        tree_op_r <= tree_op_r + 3'd1;
        if (tree_op_r == 3'd7) begin
          state_r <= RED_WAIT;
        end
      end

      if (i_result_taken) begin
        state_r <= RED_IDLE;
      end
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  // Without an active element vs1[0] is written unchanged and raises no flag,
  // a NaN included, as RVV defines for every floating-point reduction
  assign o_result_valid = (state_r == RED_WAIT) && !inflight_r[ACC];
  assign acc_nan        = is_nan16(value_r[ACC][14:0]);
  assign o_result       = (select_op && elem_seen_r && acc_nan) ? F16_QNAN : value_r[ACC];
  assign o_busy         = inflight_r != '0;

  always_comb begin
    o_fflags           = fflags_r;
    o_fflags[FFLAG_NV] = fflags_r[FFLAG_NV] || (scalar_snan_r && elem_seen_r);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Simulation checks, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  chv_fpu_red_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(elem_add && tree_add));

  chv_fpu_red_no_reissue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fma_req |-> i_adv && (!inflight_r[o_fma_dst] || (i_res_valid && i_res_dst == o_fma_dst)));
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
