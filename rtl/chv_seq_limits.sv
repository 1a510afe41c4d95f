// =============================================================================
// chv_seq_limits.sv : chaining limits of the window
// =============================================================================

module chv_seq_limits
  import chv_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Window
  input logic [WIN_DEPTH-1:0]                i_live,
  input logic [WIN_DEPTH-1:0][WIN_DEPTH-1:0] i_older,
  input logic [WIN_DEPTH-1:0]                i_flush_mask,
  input logic                                i_free_head,
  input logic [WIN_IDX_W-1:0]                i_head,

  // Entry state
  input uop_t [WIN_DEPTH-1:0]                                 i_uop,
  input logic [WIN_DEPTH-1:0]                                 i_done,
  input logic [WIN_DEPTH-1:0][   NUM_SRC-1:0][EG_LIMIT_W-1:0] i_rd_ptr,
  input logic [WIN_DEPTH-1:0][EG_LIMIT_W-1:0]                 i_wr_ptr,

  // Limits
  output logic [WIN_DEPTH-1:0][   NUM_SRC-1:0][EG_LIMIT_W-1:0] o_rd_limit,
  output logic [WIN_DEPTH-1:0][EG_LIMIT_W-1:0]                 o_wr_limit
);

  localparam int unsigned TERMS_PER_ENTRY = NUM_SRC + 1;
  localparam int unsigned NUM_PTRS = WIN_DEPTH * TERMS_PER_ENTRY;
  localparam int unsigned NUM_TERMS = NUM_PTRS + 1;

  logic [NUM_TERMS-1:0][EG_LIMIT_W-1:0] term_ptr;
  logic [NUM_TERMS-1:0][ NUM_TERMS-1:0] term_first;
  logic [WIN_DEPTH-1:0][NUM_SRC-1:0][EG_LIMIT_W-1:0] rd_limit_r, rd_limit_nxt;
  logic [WIN_DEPTH-1:0][EG_LIMIT_W-1:0] wr_limit_r, wr_limit_nxt;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Overlap ignores the whole flag, which only stops pointer updates.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic ranges_meet(eg_range_t a, eg_range_t b);
    return a.valid && b.valid && (a.lo <= b.hi) && (b.lo <= a.hi);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [EG_LIMIT_W-1:0] limit_min(logic [EG_LIMIT_W-1:0] a,
                                                      logic [EG_LIMIT_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // ===========================================================================
  // Term ordering
  // ===========================================================================

  // The write limit is the least of twenty pointers, where a pointer that no
  // hazard selects counts as NUM_EGS. Every pair is compared once for all
  // entries, and each entry then picks the one selected term that no other
  // selected term undercuts, with ties to the lower index, because a tree of
  // two-input minimums is too deep for the clock.
  always_comb begin
    for (int unsigned o = 0; o < WIN_DEPTH; o++) begin
      for (int unsigned k = 0; k < NUM_SRC; k++) begin
        term_ptr[o*TERMS_PER_ENTRY+k] = i_rd_ptr[o][k];
      end
      term_ptr[o*TERMS_PER_ENTRY+NUM_SRC] = i_wr_ptr[o];
    end
    term_ptr[NUM_PTRS] = EG_LIMIT_W'(NUM_EGS);

    for (int unsigned t = 0; t < NUM_TERMS; t++) begin
      term_first[t][t] = 1'b1;
      for (int unsigned j = t + 1; j < NUM_TERMS; j++) begin
        term_first[t][j] = term_ptr[t] <= term_ptr[j];
        term_first[j][t] = !term_first[t][j];
      end
    end
  end

  // Every term comes from registered state. An entry's limits read 0 until the
  // cycle after its first full cycle in the window.
  always_comb begin
    for (int unsigned e = 0; e < WIN_DEPTH; e++) begin
      logic                                  keep;
      logic [ WIN_DEPTH-1:0][EG_LIMIT_W-1:0] per_older;
      logic [ NUM_TERMS-1:0]                 wr_hit;
      logic [EG_LIMIT_W-1:0]                 wr_min;
      keep = i_live[e] && !i_flush_mask[e] && !(i_free_head && (i_head == WIN_IDX_W'(e)));

      // Read after write
      for (int unsigned k = 0; k < NUM_SRC; k++) begin
        for (int unsigned o = 0; o < WIN_DEPTH; o++) begin
          per_older[o] = EG_LIMIT_W'(NUM_EGS);
          if (i_older[e][o] && !i_done[o] && ranges_meet(i_uop[o].dst, i_uop[e].src[k])) begin
            per_older[o] = i_wr_ptr[o];
          end
        end
        rd_limit_nxt[e][k] = keep ? limit_min(limit_min(per_older[0], per_older[1]),
                                              limit_min(per_older[2], per_older[3])) : '0;
      end

      // Write after write and write after read
      wr_hit = '0;
      for (int unsigned o = 0; o < WIN_DEPTH; o++) begin
        if (i_older[e][o] && !i_done[o]) begin
          for (int unsigned k = 0; k < NUM_SRC; k++) begin
            wr_hit[o*TERMS_PER_ENTRY+k] = ranges_meet(i_uop[o].src[k], i_uop[e].dst);
          end
          wr_hit[o*TERMS_PER_ENTRY+NUM_SRC] = ranges_meet(i_uop[o].dst, i_uop[e].dst);
        end
      end
      wr_hit[NUM_PTRS] = !(&wr_hit[NUM_PTRS-1:0]);

      wr_min = '0;
      for (int unsigned t = 0; t < NUM_TERMS; t++) begin
        if (wr_hit[t] && &(~wr_hit | term_first[t])) wr_min |= term_ptr[t];
      end
      wr_limit_nxt[e] = keep ? wr_min : '0;
    end
  end

  // ===========================================================================
  // Limit registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_limit_r <= '0;
      wr_limit_r <= '0;
    end else begin
      rd_limit_r <= rd_limit_nxt;
      wr_limit_r <= wr_limit_nxt;
    end
  end

  assign o_rd_limit = rd_limit_r;
  assign o_wr_limit = wr_limit_r;

endmodule
