// =============================================================================
// chv_trap_ctrl.sv : interrupt stop sequence
// =============================================================================

module chv_trap_ctrl
  import chv_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Request from the core
  input logic i_stop_req,

  // Control of the issue unit
  output logic o_hold,
  output logic o_take,
  output logic o_remove,
  output logic o_ack,
  output logic o_ack_done,
  input  logic i_acked,

  // Oldest unreported instruction (O)
  input logic                 i_head_valid,
  input logic                 i_head_vec,
  input logic                 i_head_done,
  input logic [WIN_IDX_W-1:0] i_head_entry,
  input logic [    TAG_W-1:0] i_head_tag,
  input logic [ VSTART_W-1:0] i_head_vstart,
  input logic                 i_kill,
  input logic                 i_head_killed,
  input logic                 i_seq_empty,

  // Halt handshake with the sequencer
  output logic                 o_halt_req,
  output logic [WIN_IDX_W-1:0] o_halt_entry,
  input  logic                 i_halted,
  input  logic                 i_halted_wrote,
  input  logic [ VSTART_W-1:0] i_halted_vstart,
  input  logic                 i_halted_done,

  // Stop done
  output logic                o_stop_done,
  output logic                o_stop_restart,
  output logic [   TAG_W-1:0] o_stop_tag,
  output logic [VSTART_W-1:0] o_stop_vstart
);

  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_HALT    = 3'd1,
    ST_REMOVE  = 3'd2,
    ST_DRAIN   = 3'd3,
    ST_RELEASE = 3'd4,
    ST_ACK     = 3'd5
  } state_e;

  // ===========================================================================
  // State
  // ===========================================================================

  logic                   stop_req_r;
  state_e                 state_r;
  state_e                 state_nxt;
  logic                   wrote_r;
  logic   [ VSTART_W-1:0] halt_vstart_r;
  logic   [WIN_IDX_W-1:0] halt_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_req_r <= 1'b0;
    end else begin
      stop_req_r <= i_stop_req;
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  // A resolved configuration or CSR instruction at the head has done all its
  // work and is committed, and younger vector instructions may already have
  // written behind it. It is acknowledged before the stop is taken.
  assign o_ack_done = state_r == ST_IDLE && stop_req_r && i_head_done;
  assign o_take     = state_r == ST_IDLE && stop_req_r && !i_head_done;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (o_take) begin
          state_nxt = (i_head_valid && i_head_vec && !i_kill) ? ST_HALT : ST_DRAIN;
        end
      end
      ST_HALT: begin
        if (i_kill) begin
          state_nxt = ST_DRAIN;
        end else if (i_halted && i_halted_done) begin
          state_nxt = ST_ACK;
        end else if (i_halted) begin
          state_nxt = ST_REMOVE;
        end
      end
      // An oldest instruction that has already finished is acknowledged and
      // nothing is restarted, because a restart vstart of vl cannot always be
      // expressed (vl may be 128).
      ST_ACK: begin
        if (i_kill || i_acked) begin
          state_nxt = ST_DRAIN;
        end
      end
      ST_REMOVE: state_nxt = ST_DRAIN;
      ST_DRAIN: begin
        if (i_seq_empty) begin
          state_nxt = ST_RELEASE;
        end
      end
      ST_RELEASE: begin
        if (!stop_req_r) begin
          state_nxt = ST_IDLE;
        end
      end
      // Unused encodings of the state register
      // verilator coverage_off
      default:   state_nxt = ST_IDLE;
      // verilator coverage_on
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // Halt answer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_take) begin
      wrote_r       <= 1'b0;
      halt_vstart_r <= '0;
    end else if (state_r == ST_HALT && i_halted && !i_kill) begin
      wrote_r       <= i_halted_wrote;
      halt_vstart_r <= i_halted_vstart;
    end
  end

  // The halt names O from a register. O is the head slot, which stays in
  // place from the take until the removal because reports are frozen.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      halt_entry_r <= '0;
    end else if (o_take) begin
      halt_entry_r <= i_head_entry;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_hold       = stop_req_r || state_r inside {ST_HALT, ST_ACK, ST_REMOVE, ST_DRAIN};
  assign o_remove     = state_r == ST_REMOVE;
  assign o_ack        = state_r == ST_ACK;
  // The request stays up while the entry is removed, so that the sequencer
  // cannot dispatch it before the flush arrives
  assign o_halt_req   = state_r inside {ST_HALT, ST_REMOVE};
  assign o_halt_entry = halt_entry_r;

  assign o_stop_done    = i_rst_n && state_r == ST_DRAIN && i_seq_empty;
  assign o_stop_restart = i_head_valid && !i_head_killed;
  assign o_stop_tag     = i_head_tag;
  assign o_stop_vstart  = (i_head_valid && wrote_r) ? halt_vstart_r : i_head_vstart;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Simulation checks, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  logic                   done_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_take) begin
      done_seen_r <= 1'b0;
    end else if (o_stop_done) begin
      done_seen_r <= 1'b1;
    end
  end

  chv_stop_req_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {ST_HALT, ST_ACK, ST_REMOVE, ST_DRAIN} |-> stop_req_r);

  chv_stop_done_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stop_done |-> !done_seen_r);

  chv_stop_done_empty : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stop_done |-> i_seq_empty && o_hold);

  chv_stop_halt_vector : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_halt_req |-> i_head_valid && i_head_vec);

  chv_stop_halt_head : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_halt_req |-> o_halt_entry == i_head_entry);

  chv_stop_vstart_monotonic : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stop_done && o_stop_restart |-> o_stop_vstart >= i_head_vstart);

  chv_stop_outputs_known : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown({o_hold, o_take, o_remove, o_ack, o_halt_req, o_stop_done}));
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
