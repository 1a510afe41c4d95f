// =============================================================================
// chv_permute_exec.sv : permutation unit result stage
// =============================================================================

module chv_permute_exec
  import chv_pkg::*;
  import chv_unit_pkg::*;
  import chv_permute_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Issued step and its read data
  input logic                                 i_issue,
  input perm_step_t                           i_step,
  input logic       [WIN_DEPTH-1:0]           i_drop_mask,
  input logic       [          1:0][EG_W-1:0] i_rd_data,
  input logic                                 i_drain_room,

  // Stage state
  output logic                 o_block,
  output logic                 o_block_next,
  output logic                 o_p1_valid,
  output logic [WIN_IDX_W-1:0] o_p1_entry,
  output logic                 o_drain_busy,
  output logic [WIN_IDX_W-1:0] o_drain_entry,

  // Gather indices
  output logic            o_index_valid,
  output logic            o_index_half,
  output logic [EG_W-1:0] o_index_data,

  output unit_out_t o_result
);

  // ===========================================================================
  // Step register
  // ===========================================================================

  perm_step_t p1_r;
  logic       p1_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
      p1_r       <= '0;
    end else begin
      p1_valid_r <= i_issue && !i_drop_mask[i_step.entry];
      if (i_issue) begin
        p1_r <= i_step;
      end
    end
  end

  assign o_p1_valid = p1_valid_r;
  assign o_p1_entry = p1_r.entry;

  // ===========================================================================
  // Instruction state
  // ===========================================================================

  logic [   EG_W-1:0] hold_r;
  logic [   EG_W-1:0] acc_r;
  logic [   EG_W-1:0] acc_en_r;
  logic [COUNT_W-1:0] count_r;
  logic               found_r;
  logic [COUNT_W-1:0] first_idx_r;
  logic [ 2*EG_W-1:0] pack_r;
  logic [        2:0] fill_r;
  logic [   STEP_W:0] out_step_r;

  // Compress drain
  logic                 drain_r;
  logic                 drain_lead_r;
  logic [WIN_IDX_W-1:0] drain_entry_r;
  logic [EG_ADDR_W-1:0] drain_addr_r;
  logic [   STEP_W-1:0] drain_last_r;
  logic [          1:0] drain_sew_r;

  assign o_block       = drain_r || (p1_valid_r && (p1_r.kind == PK_COMPRESS) && p1_r.last);
  assign o_drain_busy  = drain_r;
  assign o_drain_entry = drain_entry_r;

  assign o_index_valid = p1_valid_r && p1_r.index;
  assign o_index_half  = p1_r.index_half;
  assign o_index_data  = i_rd_data[0];

  // ===========================================================================
  // Result
  // ===========================================================================

  logic [   EG_W-1:0] hold_nxt;
  logic [   EG_W-1:0] acc_nxt;
  logic [   EG_W-1:0] acc_en_nxt;
  logic [COUNT_W-1:0] count_nxt;
  logic               found_nxt;
  logic [COUNT_W-1:0] first_idx_nxt;
  logic [ 2*EG_W-1:0] pack_nxt;
  logic [        2:0] fill_nxt;
  logic [   STEP_W:0] out_step_nxt;
  logic               drain_start;

  always_comb begin
    logic [   EG_W-1:0] src_a;
    logic [   EG_W-1:0] src_b;
    logic [ 2*EG_W-1:0] window;
    logic [   EG_W-1:0] moved;
    logic [   EG_W-1:0] element;
    logic [   EG_W-1:0] word;
    logic [   EG_W-1:0] set;
    logic [   EG_W-1:0] lowest;
    logic [  LANES-1:0] bits;
    logic [COUNT_W-1:0] running;
    logic [        2:0] lanes_n;
    logic [        1:0] sb_lg;
    logic               state_clear;

    element       = '0;
    moved         = '0;
    word          = '0;
    bits          = '0;
    running       = '0;
    set           = '0;
    lowest        = '0;
    state_clear   = p1_r.first;
    hold_nxt      = hold_r;
    acc_nxt       = state_clear ? '0 : acc_r;
    acc_en_nxt    = state_clear ? '0 : acc_en_r;
    count_nxt     = state_clear ? '0 : count_r;
    found_nxt     = state_clear ? 1'b0 : found_r;
    first_idx_nxt = state_clear ? '0 : first_idx_r;
    pack_nxt      = state_clear ? '0 : pack_r;
    fill_nxt      = state_clear ? '0 : fill_r;
    out_step_nxt  = state_clear ? '0 : out_step_r;
    drain_start   = 1'b0;

    sb_lg   = p1_r.sew_lg;
    lanes_n = 3'd1 << elems_log2(p1_r.sew_lg);

    o_result        = '0;
    o_result.valid  = p1_valid_r && (p1_r.wr || p1_r.last);
    o_result.wr     = p1_r.wr;
    o_result.done   = p1_r.last;
    o_result.entry  = p1_r.entry;
    o_result.addr   = p1_r.addr;
    o_result.bit_en = p1_r.bit_en;
    o_result.data   = p1_r.sword;

    src_a  = p1_r.rd0 ? i_rd_data[0] : p1_r.sword;
    src_b  = i_rd_data[1];
    window = {i_rd_data[1], hold_r} >> {p1_r.shift, 3'd0};

    case (p1_r.kind)
      PK_NONE: ;

      PK_SCALAR: begin
        element = i_rd_data[1];
        case (sb_lg)
          2'd0:    o_result.data = {{24{element[7]}}, element[7:0]};
          2'd1: begin
            o_result.data = p1_r.fp_box ? {16'hFFFF, element[15:0]} :
                                          {{16{element[15]}}, element[15:0]};
          end
          default: o_result.data = element;
        endcase
      end

      PK_MOVE: begin
        moved = '0;
        for (int unsigned b = 0; b < EG_W; b++) begin
          logic [1:0] lane;
          lane     = (sb_lg == 2'd0) ? 2'(b / 8) : ((sb_lg == 2'd1) ? 2'(b / 16) : 2'd0);
          moved[b] = p1_r.pick[lane] ? src_a[b] : src_b[b];
        end
        o_result.data = moved;
      end

      PK_ID: begin
        word = '0;
        for (int unsigned j = 0; j < LANES; j++) begin
          logic [EG_W-1:0] value;
          value = EG_W'(p1_r.elem_base) + j;
          case (sb_lg)
            2'd0:    word[8*j+:8] = value[7:0];
            2'd1:    if (j < 2) word[16*j+:16] = value[15:0];
            default: if (j == 0) word = value;
          endcase
        end
        o_result.data = word;
      end

      PK_IOTA: begin
        bits    = 4'(i_rd_data[1] >> p1_r.elem_base[4:0]) & p1_r.lanes;
        running = count_r;
        if (state_clear) running = '0;
        word = '0;
        for (int unsigned j = 0; j < LANES; j++) begin
          case (sb_lg)
            2'd0:    word[8*j+:8] = running;
            2'd1:    if (j < 2) word[16*j+:16] = 16'(running);
            default: if (j == 0) word = EG_W'(running);
          endcase
          running = running + COUNT_W'(bits[j]);
        end
        count_nxt     = running;
        o_result.data = word;
      end

      PK_SCAN: begin
        set    = i_rd_data[1] & p1_r.bit_en;
        lowest = set & (~set + EG_W'(1'b1));
        if (found_nxt) begin
          word = '0;
        end else if (p1_r.op == PERM_MSBF) begin
          word = (set == '0) ? '1 : (lowest - EG_W'(1'b1));
        end else if (p1_r.op == PERM_MSIF) begin
          word = (set == '0) ? '1 : (lowest | (lowest - EG_W'(1'b1)));
        end else begin
          word = lowest;
        end
        if (!found_nxt && (set != '0)) begin
          first_idx_nxt = p1_r.elem_base + COUNT_W'(lowest_set(set));
        end
        found_nxt = found_nxt || (set != '0);
        count_nxt = count_nxt + COUNT_W'(popcount(set));
        if (p1_r.op == PERM_CPOP) begin
          o_result.data = EG_W'(count_nxt);
        end else if (p1_r.op == PERM_FIRST) begin
          o_result.data = found_nxt ? EG_W'(first_idx_nxt) : '1;
        end else begin
          o_result.data = word;
        end
      end

      PK_SLIDE: begin
        word = '0;
        for (int unsigned b = 0; b < EG_W; b++) begin
          logic [1:0] lane;
          lane = (sb_lg == 2'd0) ? 2'(b / 8) : ((sb_lg == 2'd1) ? 2'(b / 16) : 2'd0);
          if (p1_r.scalar_lane[lane]) word[b] = p1_r.sword[b];
          else if (!p1_r.zero[lane]) word[b] = window[b];
        end
        if (p1_r.rd1) hold_nxt = i_rd_data[1];
        o_result.data = word;
      end

      PK_GATHER_X: begin
        element = replicate(hold_r >> {p1_r.shift, 3'd0}, sb_lg);
        if (p1_r.rd1) hold_nxt = i_rd_data[1];
        o_result.data = (p1_r.zero[0]) ? '0 : element;
      end

      PK_GATHER_V: begin
        element = replicate(i_rd_data[1] >> {p1_r.shift, 3'd0}, sb_lg);
        if (p1_r.zero[p1_r.lane]) element = '0;
        if (!p1_r.index) begin
          for (int unsigned b = 0; b < EG_W; b++) begin
            if (p1_r.bit_en[b]) acc_nxt[b] = element[b];
          end
          acc_en_nxt = acc_en_nxt | p1_r.bit_en;
        end
        o_result.data   = acc_nxt;
        o_result.bit_en = acc_en_nxt;
        if (p1_r.wr) begin
          acc_en_nxt = '0;
        end
      end

      PK_COMPRESS: begin
        logic [      2:0] fill;
        logic [LANES-1:0] select;
        select = 4'(i_rd_data[0] >> p1_r.elem_base[4:0]) & p1_r.lanes;
        fill   = fill_nxt;
        for (int unsigned j = 0; j < LANES; j++) begin
          if (select[j]) begin
            case (sb_lg)
              2'd0:    pack_nxt[{fill, 3'd0}+:8] = i_rd_data[1][8*j+:8];
              2'd1:    pack_nxt[{fill[1:0], 4'd0}+:16] = i_rd_data[1][16*j+:16];
              default: pack_nxt[{fill[0], 5'd0}+:32] = i_rd_data[1];
            endcase
            fill = fill + 3'd1;
          end
        end
        o_result.valid  = 1'b0;
        o_result.wr     = 1'b1;
        o_result.addr   = p1_r.addr + EG_ADDR_W'(out_step_nxt);
        o_result.data   = pack_nxt[EG_W-1:0];
        o_result.bit_en = '1;
        o_result.done   = 1'b0;
        if (fill >= lanes_n) begin
          o_result.valid = p1_valid_r;
          o_result.done  = p1_r.last && (out_step_nxt == (STEP_W + 1)'(p1_r.dst_last));
          pack_nxt       = pack_nxt >> EG_W;
          fill           = fill - lanes_n;
          out_step_nxt   = out_step_nxt + (STEP_W + 1)'(1'b1);
        end
        fill_nxt    = fill;
        drain_start = p1_valid_r && p1_r.last && !o_result.done && !i_drop_mask[p1_r.entry];
      end

      // Unused encodings, because the kind register is only loaded with named kinds
      // verilator coverage_off
      default: ;
      // verilator coverage_on
    endcase

    // Remaining compress groups, one write a cycle
    if (drain_r) begin
      o_result        = '0;
      o_result.valid  = i_drain_room;
      o_result.wr     = 1'b1;
      o_result.entry  = drain_entry_r;
      o_result.addr   = drain_addr_r + EG_ADDR_W'(out_step_r);
      o_result.data   = pack_r[EG_W-1:0];
      o_result.bit_en = drain_lead_r ? lane_bits(4'((5'd1 << fill_r) - 5'd1), drain_sew_r) : '0;
      o_result.done   = out_step_r == (STEP_W + 1)'(drain_last_r);
    end
  end

  assign o_block_next = drain_start || (drain_r && !(i_drain_room && o_result.done));

  // ===========================================================================
  // State registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r        <= '0;
      acc_r         <= '0;
      acc_en_r      <= '0;
      count_r       <= '0;
      found_r       <= 1'b0;
      first_idx_r   <= '0;
      pack_r        <= '0;
      fill_r        <= '0;
      out_step_r    <= '0;
      drain_r       <= 1'b0;
      drain_lead_r  <= 1'b0;
      drain_entry_r <= '0;
      drain_addr_r  <= '0;
      drain_last_r  <= '0;
      drain_sew_r   <= '0;
    end else begin
      if (p1_valid_r) begin
        hold_r      <= hold_nxt;
        acc_r       <= acc_nxt;
        acc_en_r    <= acc_en_nxt;
        count_r     <= count_nxt;
        found_r     <= found_nxt;
        first_idx_r <= first_idx_nxt;
        pack_r      <= pack_nxt;
        fill_r      <= fill_nxt;
        out_step_r  <= out_step_nxt;
      end

      if (drain_start) begin
        drain_r       <= 1'b1;
        drain_lead_r  <= 1'b1;
        drain_entry_r <= p1_r.entry;
        drain_addr_r  <= p1_r.addr;
        drain_last_r  <= p1_r.dst_last;
        drain_sew_r   <= p1_r.sew_lg;
      end else if (drain_r && i_drain_room) begin
        drain_lead_r <= 1'b0;
        out_step_r   <= out_step_r + (STEP_W + 1)'(1'b1);
        if (o_result.done) drain_r <= 1'b0;
      end

      if (drain_r && i_drop_mask[drain_entry_r]) begin
        drain_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Assertions only, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  chv_permute_exec_drain_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_r |-> !p1_valid_r);

  chv_permute_exec_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r < 3'd4);

  chv_permute_exec_drain_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drain_r |-> (out_step_r <= (STEP_W + 1)'(drain_last_r)));
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
