// =============================================================================
// chv_unit_prefix.sv : written prefix of the halted entry
// =============================================================================

module chv_unit_prefix
  import chv_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Dispatched instruction. An instruction that restarts from its own
  // vstart reports nothing written.
  input logic                 i_disp_take,
  input logic [WIN_IDX_W-1:0] i_disp_entry,
  /* verilator lint_off UNUSEDSIGNAL */
  input uop_t                 i_disp_uop,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                 i_disp_restart,

  // Granted register write
  input logic                 i_wr_take,
  input logic [WIN_IDX_W-1:0] i_wr_entry,
  input logic [EG_ADDR_W-1:0] i_wr_addr,

  // Written prefix of the halted entry
  input  logic [WIN_IDX_W-1:0] i_halt_entry,
  output logic                 o_halt_wrote,
  output logic [ VSTART_W-1:0] o_halt_resume
);

  // Units write destination EGs in increasing order, so the first element
  // not written follows the last EG written.
  logic [ WIN_DEPTH-1:0][EG_ADDR_W-1:0] dst_lo_r;
  logic [ WIN_DEPTH-1:0][          2:0] elem_shift_r;
  logic [ WIN_DEPTH-1:0][ VSTART_W-1:0] vstart_r;
  logic [ WIN_DEPTH-1:0]                restart_r;
  logic [ WIN_DEPTH-1:0]                wrote_r;
  logic [ WIN_DEPTH-1:0][  EG_ADDR_W:0] next_eg_r;
  logic [           2:0]                disp_elem_shift;
  logic [ EG_ADDR_W-1:0]                wr_offset;
  logic [VSTART_W+5-1:0]                written_end;

  // Elements per destination EG, as a shift
  assign disp_elem_shift = i_disp_uop.mask_dst ? 3'd5 :
                           3'(2'd2 - (i_disp_uop.vtype.vsew[1:0] + 2'(i_disp_uop.wide_dst)));

  assign wr_offset = i_wr_addr - dst_lo_r[i_wr_entry];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dst_lo_r     <= '0;
      elem_shift_r <= '0;
      vstart_r     <= '0;
      restart_r    <= '0;
      wrote_r      <= '0;
      next_eg_r    <= '0;
    end else begin
      if (i_wr_take) begin
        wrote_r[i_wr_entry]   <= 1'b1;
        next_eg_r[i_wr_entry] <= {1'b0, wr_offset} + (EG_ADDR_W + 1)'(1'b1);
      end
      if (i_disp_take) begin
        dst_lo_r[i_disp_entry]     <= i_disp_uop.dst.lo;
        elem_shift_r[i_disp_entry] <= disp_elem_shift;
        vstart_r[i_disp_entry]     <= i_disp_uop.vstart;
        restart_r[i_disp_entry]    <= i_disp_restart;
        wrote_r[i_disp_entry]      <= 1'b0;
      end
    end
  end

  always_comb begin
    written_end   = (VSTART_W + 5)'(next_eg_r[i_halt_entry]) << elem_shift_r[i_halt_entry];
    o_halt_wrote  = wrote_r[i_halt_entry] && !restart_r[i_halt_entry];
    o_halt_resume = vstart_r[i_halt_entry];
    if (o_halt_wrote && (written_end > (VSTART_W + 5)'(vstart_r[i_halt_entry]))) begin
      o_halt_resume = VSTART_W'(written_end);
    end
  end

endmodule
