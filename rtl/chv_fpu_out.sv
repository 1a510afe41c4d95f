// =============================================================================
// chv_fpu_out.sv : FPU pipe result register with flush
// =============================================================================

module chv_fpu_out
  import chv_pkg::*;
  import chv_fpu_pkg::*;
#(
  parameter int unsigned WIDTH = 16
) (
  input logic                 i_clk,
  input logic                 i_rst_n,
  input logic                 i_adv,
  input logic [WIN_DEPTH-1:0] i_flush_mask,

  input logic                     i_valid,
  input logic     [WIN_IDX_W-1:0] i_entry,
  input fpu_tag_t                 i_tag,
  input logic     [    WIDTH-1:0] i_result,
  input logic     [          4:0] i_fflags,

  output logic                     o_valid,
  output logic                     o_held,
  output logic     [WIN_IDX_W-1:0] o_entry,
  output fpu_tag_t                 o_tag,
  output logic     [    WIDTH-1:0] o_result,
  output logic     [          4:0] o_fflags
);

  logic                     valid_r;
  logic     [WIN_IDX_W-1:0] entry_r;
  fpu_tag_t                 tag_r;
  logic     [    WIDTH-1:0] result_r;
  logic     [          4:0] fflags_r;

  // A held result is dropped when its entry is flushed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      entry_r <= '0;
    end else if (i_adv) begin
      valid_r <= i_valid && !i_flush_mask[i_entry];
      entry_r <= i_entry;
    end else begin
      valid_r <= valid_r && !i_flush_mask[entry_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv && i_valid) begin
      tag_r    <= i_tag;
      result_r <= i_result;
      fflags_r <= i_fflags;
    end
  end

  assign o_valid  = valid_r && i_adv;
  assign o_held   = valid_r;
  assign o_entry  = entry_r;
  assign o_tag    = tag_r;
  assign o_result = result_r;
  assign o_fflags = fflags_r;

endmodule
