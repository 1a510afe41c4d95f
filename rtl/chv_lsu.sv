// =============================================================================
// chv_lsu.sv : load-store unit
// =============================================================================

module chv_lsu
  import chv_pkg::*;
  import chv_lsu_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Dispatch
  input  logic                 i_disp_valid,
  input  logic [WIN_IDX_W-1:0] i_disp_entry,
  input  uop_t                 i_disp_uop,
  output logic                 o_disp_ready,

  // Sequencer state
  input logic [WIN_DEPTH-1:0][   NUM_SRC-1:0][EG_LIMIT_W-1:0] i_rd_limit,
  input logic [WIN_DEPTH-1:0][EG_LIMIT_W-1:0]                 i_wr_limit,
  input logic [WIN_DEPTH-1:0]                                 i_may_write,
  input logic [WIN_DEPTH-1:0]                                 i_may_read,
  input logic [WIN_DEPTH-1:0]                                 i_flush_mask,
  input logic                                                 i_halt,
  input logic [WIN_IDX_W-1:0]                                 i_halt_entry,

  // Register file
  output vrf_rd_req_t                          o_rd_req,
  input  logic                                 i_rd_gnt,
  input  logic        [RD_SLOTS-1:0][EG_W-1:0] i_rd_data,
  output vrf_wr_req_t                          o_wr_req,
  input  logic                                 i_wr_gnt,
  input  logic        [    VLEN-1:0]           i_v0,

  // Events and status
  output unit_evt_t              o_evt,
  output logic                   o_busy,
  output logic                   o_bus_err,
  output logic      [ADDR_W-1:0] o_bus_err_addr,

  // Memory
  output logic              o_mem_req,
  input  logic              i_mem_gnt,
  output logic [ADDR_W-1:0] o_mem_addr,
  output logic              o_mem_we,
  output logic [       3:0] o_mem_be,
  output logic [      31:0] o_mem_wdata,
  input  logic              i_mem_rvalid,
  input  logic [      31:0] i_mem_rdata,
  input  logic              i_mem_err,

  // PMP
  output logic              o_pmp_valid,
  output logic [ADDR_W-1:0] o_pmp_addr,
  output logic [ADDR_W-1:0] o_pmp_len,
  output logic              o_pmp_write,
  input  logic              i_pmp_allow
);

  localparam int unsigned BYTE_W = 10;

  // ===========================================================================
  // Address and PMP stage
  // ===========================================================================

  logic                         release_stream;
  logic                         stream_valid;
  logic         [WIN_IDX_W-1:0] stream_entry;
  logic                         stream_store;
  logic         [          4:0] stream_vd;
  logic                         stream_masked;
  logic         [          1:0] stream_eew;
  logic         [          1:0] stream_rot;
  logic         [   ADDR_W-3:0] stream_word_base;
  logic         [   BYTE_W-1:0] stream_start_byte;
  logic         [   BYTE_W-1:0] stream_end_byte;
  logic                         stream_elem;
  logic                         stream_indexed;
  logic         [          1:0] stream_index_eew;
  logic         [          4:0] stream_vs2;
  logic         [     XLEN-1:0] stream_base;
  logic         [     XLEN-1:0] stream_stride;
  logic         [   ADDR_W-1:0] stream_first_addr;
  logic         [ VSTART_W-1:0] stream_vstart;
  logic         [     VL_W-1:0] stream_vl;
  logic                         stream_check_each;
  logic                         stream_trap_free_due;
  logic                         next_valid;
  elem_access_t                 next_access;
  logic                         elem_pmp_req;
  logic         [   ADDR_W-1:0] elem_pmp_addr;
  logic         [          1:0] elem_pmp_eew;
  logic                         elem_pmp_write;
  logic                         pmp_allow_r;
  logic         [   BYTE_W-1:0] check_byte;
  logic                         check_final;
  logic                         check_fault;
  cause_e                       fault_cause;
  logic         [     XLEN-1:0] fault_tval;
  logic         [ VSTART_W-1:0] fault_vstart;
  logic                         trap_free;
  logic         [WIN_IDX_W-1:0] trap_free_entry;
  logic                         ff_vl;
  logic         [WIN_IDX_W-1:0] ff_vl_entry;
  logic         [     VL_W-1:0] ff_vl_value;
  logic                         check_trap_free;
  logic                         check_ff_vl;
  logic         [     VL_W-1:0] check_ff_vl_value;
  logic                         addr_halted;
  logic         [WIN_IDX_W-1:0] addr_halted_entry;
  logic         [ VSTART_W-1:0] addr_halted_vstart;
  logic                         addr_busy;

  chv_lsu_addr u_addr (
    .i_clk                 (i_clk),
    .i_rst_n               (i_rst_n),
    .i_disp_valid          (i_disp_valid),
    .i_disp_entry          (i_disp_entry),
    .i_disp_uop            (i_disp_uop),
    .o_disp_ready          (o_disp_ready),
    .i_rd_limit            (i_rd_limit),
    .i_flush_mask          (i_flush_mask),
    .i_halt                (i_halt),
    .i_halt_entry          (i_halt_entry),
    .i_v0                  (i_v0),
    .o_pmp_valid           (o_pmp_valid),
    .o_pmp_addr            (o_pmp_addr),
    .o_pmp_len             (o_pmp_len),
    .o_pmp_write           (o_pmp_write),
    .i_pmp_allow           (i_pmp_allow),
    .i_elem_pmp_req        (elem_pmp_req),
    .i_elem_pmp_addr       (elem_pmp_addr),
    .i_elem_pmp_eew        (elem_pmp_eew),
    .i_elem_pmp_write      (elem_pmp_write),
    .o_pmp_allow           (pmp_allow_r),
    .i_release             (release_stream),
    .o_stream_valid        (stream_valid),
    .o_stream_entry        (stream_entry),
    .o_stream_store        (stream_store),
    .o_stream_vd           (stream_vd),
    .o_stream_masked       (stream_masked),
    .o_stream_eew          (stream_eew),
    .o_stream_rot          (stream_rot),
    .o_stream_word_base    (stream_word_base),
    .o_stream_start_byte   (stream_start_byte),
    .o_stream_end_byte     (stream_end_byte),
    .o_stream_elem         (stream_elem),
    .o_stream_indexed      (stream_indexed),
    .o_stream_index_eew    (stream_index_eew),
    .o_stream_vs2          (stream_vs2),
    .o_stream_base         (stream_base),
    .o_stream_stride       (stream_stride),
    .o_stream_first_addr   (stream_first_addr),
    .o_stream_vstart       (stream_vstart),
    .o_stream_vl           (stream_vl),
    .o_stream_check_each   (stream_check_each),
    .o_stream_trap_free_due(stream_trap_free_due),
    .o_next_valid          (next_valid),
    .o_next                (next_access),
    .o_check_byte          (check_byte),
    .o_check_final         (check_final),
    .o_check_fault         (check_fault),
    .o_fault_cause         (fault_cause),
    .o_fault_tval          (fault_tval),
    .o_fault_vstart        (fault_vstart),
    .o_trap_free           (trap_free),
    .o_trap_free_entry     (trap_free_entry),
    .o_ff_vl               (ff_vl),
    .o_ff_vl_entry         (ff_vl_entry),
    .o_ff_vl_value         (ff_vl_value),
    .o_check_trap_free     (check_trap_free),
    .o_check_ff_vl         (check_ff_vl),
    .o_check_ff_vl_value   (check_ff_vl_value),
    .o_halted              (addr_halted),
    .o_halted_entry        (addr_halted_entry),
    .o_halted_vstart       (addr_halted_vstart),
    .o_busy                (addr_busy)
  );

  // ===========================================================================
  // Word stream, memory port and register writes
  // ===========================================================================

  logic                   done;
  logic   [WIN_IDX_W-1:0] done_entry;
  logic                   trap;
  logic   [WIN_IDX_W-1:0] trap_entry;
  cause_e                 trap_cause;
  logic   [     XLEN-1:0] trap_tval;
  logic   [ VSTART_W-1:0] trap_vstart;
  logic                   data_halted;
  logic   [WIN_IDX_W-1:0] data_halted_entry;
  logic                   data_halted_wrote;
  logic   [ VSTART_W-1:0] data_halted_vstart;
  logic                   elem_trap_free;
  logic                   bus_err;
  logic   [   ADDR_W-1:0] bus_err_addr;
  logic                   data_busy;

  chv_lsu_data u_data (
    .i_clk                 (i_clk),
    .i_rst_n               (i_rst_n),
    .i_stream_valid        (stream_valid),
    .i_stream_entry        (stream_entry),
    .i_stream_store        (stream_store),
    .i_stream_vd           (stream_vd),
    .i_stream_masked       (stream_masked),
    .i_stream_eew          (stream_eew),
    .i_stream_rot          (stream_rot),
    .i_stream_word_base    (stream_word_base),
    .i_stream_start_byte   (stream_start_byte),
    .i_stream_end_byte     (stream_end_byte),
    .i_stream_elem         (stream_elem),
    .i_stream_indexed      (stream_indexed),
    .i_stream_index_eew    (stream_index_eew),
    .i_stream_vs2          (stream_vs2),
    .i_stream_base         (stream_base),
    .i_stream_stride       (stream_stride),
    .i_stream_first_addr   (stream_first_addr),
    .i_stream_vstart       (stream_vstart),
    .i_stream_vl           (stream_vl),
    .i_stream_check_each   (stream_check_each),
    .i_stream_trap_free_due(stream_trap_free_due),
    .i_next_valid          (next_valid),
    .i_next                (next_access),
    .i_check_byte          (check_byte),
    .i_check_final         (check_final),
    .i_check_fault         (check_fault),
    .i_fault_cause         (fault_cause),
    .i_fault_tval          (fault_tval),
    .i_fault_vstart        (fault_vstart),
    .o_release             (release_stream),
    .i_rd_limit            (i_rd_limit),
    .i_wr_limit            (i_wr_limit),
    .i_may_write           (i_may_write),
    .i_may_read            (i_may_read),
    .i_flush_mask          (i_flush_mask),
    .i_halt                (i_halt),
    .i_halt_entry          (i_halt_entry),
    .i_v0                  (i_v0),
    .o_elem_pmp_req        (elem_pmp_req),
    .o_elem_pmp_addr       (elem_pmp_addr),
    .o_elem_pmp_eew        (elem_pmp_eew),
    .o_elem_pmp_write      (elem_pmp_write),
    .i_pmp_allow           (pmp_allow_r),
    .o_rd_req              (o_rd_req),
    .i_rd_gnt              (i_rd_gnt),
    .i_rd_data             (i_rd_data),
    .o_wr_req              (o_wr_req),
    .i_wr_gnt              (i_wr_gnt),
    .o_mem_req             (o_mem_req),
    .i_mem_gnt             (i_mem_gnt),
    .o_mem_addr            (o_mem_addr),
    .o_mem_we              (o_mem_we),
    .o_mem_be              (o_mem_be),
    .o_mem_wdata           (o_mem_wdata),
    .i_mem_rvalid          (i_mem_rvalid),
    .i_mem_rdata           (i_mem_rdata),
    .i_mem_err             (i_mem_err),
    .o_done                (done),
    .o_done_entry          (done_entry),
    .o_trap                (trap),
    .o_trap_entry          (trap_entry),
    .o_trap_cause          (trap_cause),
    .o_trap_tval           (trap_tval),
    .o_trap_vstart         (trap_vstart),
    .o_halted              (data_halted),
    .o_halted_entry        (data_halted_entry),
    .o_halted_wrote        (data_halted_wrote),
    .o_halted_vstart       (data_halted_vstart),
    .o_trap_free           (elem_trap_free),
    .o_bus_err             (bus_err),
    .o_bus_err_addr        (bus_err_addr),
    .o_busy                (data_busy)
  );

  // ===========================================================================
  // Event and status registers
  // ===========================================================================

  unit_evt_t                 evt_r;
  logic                      bus_err_r;
  logic      [   ADDR_W-1:0] bus_err_addr_r;
  logic                      stream_trap_free;
  logic                      tf_hold_r;
  logic      [WIN_IDX_W-1:0] tf_hold_entry_r;
  logic                      tf_pick;
  logic      [WIN_IDX_W-1:0] tf_pick_entry;
  logic                      ff_hold_r;
  logic      [WIN_IDX_W-1:0] ff_hold_entry_r;
  logic      [     VL_W-1:0] ff_hold_value_r;
  logic                      ff_pick;
  logic      [WIN_IDX_W-1:0] ff_pick_entry;
  logic      [     VL_W-1:0] ff_pick_value;

  // The address slot owns the trap-free and final-vl fields first. An event of
  // the streaming access that meets one waits in a hold register, because the
  // streaming access may be gone by the next cycle.
  assign stream_trap_free = check_trap_free || elem_trap_free;

  always_comb begin
    tf_pick       = trap_free || tf_hold_r || stream_trap_free;
    tf_pick_entry = trap_free ? trap_free_entry : (tf_hold_r ? tf_hold_entry_r : stream_entry);
    ff_pick       = ff_vl || ff_hold_r || check_ff_vl;
    ff_pick_entry = ff_vl ? ff_vl_entry : (ff_hold_r ? ff_hold_entry_r : stream_entry);
    ff_pick_value = ff_vl ? ff_vl_value : (ff_hold_r ? ff_hold_value_r : check_ff_vl_value);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tf_hold_r <= 1'b0;
      ff_hold_r <= 1'b0;
    end else begin
      if (stream_trap_free && (trap_free || tf_hold_r)) begin
        tf_hold_r <= 1'b1;
      end else if (!trap_free || i_flush_mask[tf_hold_entry_r]) begin
        tf_hold_r <= 1'b0;
      end
      if (check_ff_vl && (ff_vl || ff_hold_r)) begin
        ff_hold_r <= 1'b1;
      end else if (!ff_vl || i_flush_mask[ff_hold_entry_r]) begin
        ff_hold_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stream_trap_free && (trap_free || tf_hold_r)) begin
      tf_hold_entry_r <= stream_entry;
    end
    if (check_ff_vl && (ff_vl || ff_hold_r)) begin
      ff_hold_entry_r <= stream_entry;
      ff_hold_value_r <= check_ff_vl_value;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_r     <= '0;
      bus_err_r <= 1'b0;
    end else begin
      evt_r                 <= '0;
      evt_r.done            <= done;
      evt_r.done_entry      <= done_entry;
      evt_r.trap_free       <= tf_pick && !i_flush_mask[tf_pick_entry];
      evt_r.trap_free_entry <= tf_pick_entry;
      evt_r.trap            <= trap;
      evt_r.trap_entry      <= trap_entry;
      evt_r.trap_cause      <= trap_cause;
      evt_r.trap_tval       <= trap_tval;
      evt_r.trap_vstart     <= trap_vstart;
      evt_r.ff_vl           <= ff_pick && !i_flush_mask[ff_pick_entry];
      evt_r.ff_vl_entry     <= ff_pick_entry;
      evt_r.ff_vl_value     <= ff_pick_value;
      if (data_halted) begin
        evt_r.halted        <= !i_flush_mask[data_halted_entry];
        evt_r.halted_entry  <= data_halted_entry;
        evt_r.halted_wrote  <= data_halted_wrote;
        evt_r.halted_vstart <= data_halted_vstart;
      end else begin
        evt_r.halted        <= addr_halted;
        evt_r.halted_entry  <= addr_halted_entry;
        evt_r.halted_wrote  <= 1'b0;
        evt_r.halted_vstart <= addr_halted_vstart;
      end
      bus_err_r <= bus_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (bus_err) begin
      bus_err_addr_r <= bus_err_addr;
    end
  end

  assign o_evt          = evt_r;
  assign o_bus_err      = bus_err_r;
  assign o_bus_err_addr = bus_err_addr_r;
  assign o_busy         = addr_busy || data_busy || evt_r.done || evt_r.trap || evt_r.halted;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Assertions are not design logic
  // verilator coverage_off
`ifndef SYNTHESIS
  chv_lsu_evt_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_evt.done, o_evt.trap, o_evt.trap_free, o_evt.ff_vl, o_evt.halted}
  ));

  chv_lsu_mem_fields_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mem_req |-> !$isunknown(
      {o_mem_addr, o_mem_we, o_mem_be}
  ));

  chv_lsu_mem_addr_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_req |-> (o_mem_addr[1:0] == 2'b00) && (o_mem_be != 4'b0000));

  chv_lsu_halt_not_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(data_halted && addr_halted));

  chv_lsu_tf_hold_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(tf_hold_r && stream_trap_free && trap_free));

  chv_lsu_stream_tf_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(check_trap_free && elem_trap_free));

  chv_lsu_trap_not_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_evt.trap && o_evt.done) |-> (o_evt.trap_entry != o_evt.done_entry));
`endif
  // verilator coverage_on

endmodule
