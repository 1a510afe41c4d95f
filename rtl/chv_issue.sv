// =============================================================================
// chv_issue.sv : issue stage, resolve and report
// =============================================================================

module chv_issue
  import chv_pkg::*;
(
  input logic                 i_clk,
  input logic                 i_rst_n,
  input logic [HART_ID_W-1:0] i_hart_id,
  input logic                 i_half_active,

  // Issue
  input  logic             i_issue_valid,
  output logic             o_issue_ready,
  input  logic [TAG_W-1:0] i_issue_tag,
  input  logic [     31:0] i_issue_instr,
  input  logic [ XLEN-1:0] i_issue_rs1,
  input  logic [ XLEN-1:0] i_issue_rs2,
  input  logic [ XLEN-1:0] i_issue_frs1,

  // Resolve
  input logic             i_resolve_valid,
  input logic [TAG_W-1:0] i_resolve_tag,
  input logic             i_resolve_kill,

  // Report
  output logic                o_report_valid,
  output logic [   TAG_W-1:0] o_report_tag,
  output logic                o_report_trap,
  output logic [ CAUSE_W-1:0] o_report_cause,
  output logic [    XLEN-1:0] o_report_tval,
  output logic [VSTART_W-1:0] o_report_vstart,
  output logic [    XLEN-1:0] o_report_result,

  // Floating-point state and flag accrual
  output logic [2:0] o_frm,
  input  logic       i_fflags_valid,
  input  logic [4:0] i_fflags,
  input  logic       i_vxsat_set,
  input  logic [4:0] i_fflags_set,

  // Sequencer
  output logic                                 o_alloc_valid,
  output uop_t                                 o_alloc_uop,
  input  logic                                 i_alloc_ready,
  input  logic   [WIN_PTR_W-1:0]               i_alloc_ptr,
  output logic                                 o_resolve_ok,
  output logic   [WIN_IDX_W-1:0]               o_resolve_entry,
  output logic                                 o_commit,
  output logic   [WIN_IDX_W-1:0]               o_commit_entry,
  output logic                                 o_flush,
  output logic   [WIN_PTR_W-1:0]               o_flush_ptr,
  input  logic   [WIN_DEPTH-1:0]               i_commit_ok,
  input  logic   [WIN_DEPTH-1:0]               i_trapped,
  input  cause_e [WIN_DEPTH-1:0]               i_trap_cause,
  input  logic   [WIN_DEPTH-1:0][    XLEN-1:0] i_trap_tval,
  input  logic   [WIN_DEPTH-1:0][VSTART_W-1:0] i_trap_vstart,
  input  logic   [WIN_DEPTH-1:0][    XLEN-1:0] i_result,
  input  logic                                 i_ff_vl_valid,
  input  logic   [WIN_IDX_W-1:0]               i_ff_vl_entry,
  input  logic   [     VL_W-1:0]               i_ff_vl_value,
  input  logic                                 i_seq_empty,

  // Interrupt stop
  input  logic                 i_stop_req,
  output logic                 o_stop_done,
  output logic                 o_stop_restart,
  output logic [    TAG_W-1:0] o_stop_tag,
  output logic [ VSTART_W-1:0] o_stop_vstart,
  output logic                 o_halt_req,
  output logic [WIN_IDX_W-1:0] o_halt_entry,
  input  logic                 i_halted,
  input  logic                 i_halted_wrote,
  input  logic [ VSTART_W-1:0] i_halted_vstart,
  input  logic                 i_halted_done,

  // Status
  output logic o_empty,
  output logic o_store_pending,
  output logic o_access_pending
);

  typedef logic [RQ_PTR_W-1:0] rq_ptr_t;
  typedef logic [RQ_IDX_W-1:0] rq_idx_t;

  // ===========================================================================
  // State
  // ===========================================================================

  // CSRs
  logic   [    VL_W-1:0] vl;
  vtype_t                vtype;
  logic   [VSTART_W-1:0] vstart;
  vxrm_e                 vxrm;
  frm_e                  frm;
  logic   [    VL_W-1:0] setvl_vl;
  logic   [    XLEN-1:0] csr_old;
  logic   [    XLEN-1:0] serial_old;
  logic   [VSTART_W-1:0] head_vstart;

  // Decode register D and the skid register S in front of it
  logic             d_valid;
  logic             s_valid;
  logic [TAG_W-1:0] d_tag;
  logic [     31:0] d_instr;
  logic [ XLEN-1:0] d_rs1;
  logic [ XLEN-1:0] d_rs2;
  logic [ XLEN-1:0] d_frs1;
  logic             d_leave;
  logic             d_remove;
  logic             accept;
  logic             ff_done;

  // Registered resolve
  logic             resolve_valid_r;
  logic [TAG_W-1:0] resolve_tag_r;
  logic             resolve_kill_r;

  // Report queue pointers
  rq_ptr_t head_r;
  rq_ptr_t tail_r;
  rq_ptr_t resolve_r;
  logic    rq_room_next;

  // Report queue slots
  logic     [    TAG_W-1:0] head_tag;
  logic     [WIN_PTR_W-1:0] head_seq_ptr;
  logic                     head_has_result;
  logic     [     XLEN-1:0] head_payload;
  rq_kind_e                 resolve_kind;
  logic     [    TAG_W-1:0] resolve_tag;
  logic     [WIN_PTR_W-1:0] resolve_seq_ptr;

  // Resolve of an instruction that was still in D when it was resolved
  logic                 late_resolve_r;
  logic [WIN_IDX_W-1:0] late_entry_r;

  // Interrupt stop
  logic                stop_hold;
  logic                stop_take;
  logic                stop_remove;
  logic                stop_ack;
  logic                stop_ack_done;
  logic                head_done;
  logic                stop_done;
  logic [VSTART_W-1:0] stop_vstart;

  // ===========================================================================
  // Decode
  // ===========================================================================

  uop_t         dec_uop;
  instr_class_e dec_class;
  logic         dec_illegal;
  logic         dec_fault_first;
  logic         dec_mem;
  logic         dec_store;
  logic         dec_csr_serial;

  chv_decode u_decode (
    .i_instr      (d_instr),
    .i_rs1        (d_rs1),
    .i_rs2        (d_rs2),
    .i_frs1       (d_frs1),
    .i_vtype      (vtype),
    .i_vl         (vl),
    .i_vstart     (vstart),
    .i_vxrm       (vxrm),
    .i_frm        (frm),
    .o_uop        (dec_uop),
    .o_class      (dec_class),
    .o_illegal    (dec_illegal),
    .o_fault_first(dec_fault_first),
    .o_mem        (dec_mem),
    .o_store      (dec_store),
    .o_csr_serial (dec_csr_serial)
  );

  logic     d_vec;
  logic     d_setvl;
  logic     d_csr;
  logic     d_serial;
  rq_kind_e d_kind;

  assign d_vec    = !dec_illegal && dec_class == CLASS_VEC;
  assign d_setvl  = !dec_illegal && dec_class == CLASS_SETVL;
  assign d_csr    = !dec_illegal && dec_class == CLASS_CSR;
  assign d_serial = d_csr && dec_csr_serial;

  always_comb begin
    if (dec_illegal) begin
      d_kind = RQ_ILLEGAL;
    end else if (d_vec) begin
      d_kind = RQ_VEC;
    end else if (d_serial) begin
      d_kind = RQ_SERIAL;
    end else begin
      d_kind = RQ_SCALAR;
    end
  end

  // ===========================================================================
  // Report queue status
  // ===========================================================================

  rq_ptr_t rq_count;
  rq_ptr_t unresolved;
  rq_ptr_t unissued;
  logic    rq_empty;
  rq_idx_t d_slot;
  rq_idx_t head_slot;
  rq_idx_t resolve_slot;

  // D and S hold the youngest slots, S the youngest of all
  assign rq_count     = tail_r - head_r;
  assign unresolved   = tail_r - resolve_r;
  assign unissued     = rq_ptr_t'(d_valid) + rq_ptr_t'(s_valid);
  assign rq_empty     = head_r == tail_r;
  assign d_slot       = rq_idx_t'(tail_r - rq_ptr_t'(1) - rq_ptr_t'(s_valid));
  assign head_slot    = head_r[RQ_IDX_W-1:0];
  assign resolve_slot = resolve_r[RQ_IDX_W-1:0];

  // ===========================================================================
  // Report
  // ===========================================================================

  rq_kind_e                 head_kind;
  logic     [WIN_IDX_W-1:0] head_entry;
  logic                     head_issued;
  logic                     head_ready;
  logic                     head_vec;
  logic                     head_illegal;
  logic                     trap_vec;
  logic                     trap_report;
  logic                     commit_vec;
  logic                     report_fire;
  logic                     serial_report;

  // Reports are frozen while a stop is taken
  assign head_entry  = head_seq_ptr[WIN_IDX_W-1:0];
  assign head_issued = rq_count > unissued;

  assign head_ready   = !rq_empty && head_r != resolve_r && head_issued
                     && (!stop_hold || stop_ack || stop_ack_done);

  assign head_done    = !rq_empty && head_r != resolve_r && head_issued && head_kind == RQ_SCALAR;
  assign head_vec     = head_ready && head_kind == RQ_VEC;
  assign head_illegal = head_ready && head_kind == RQ_ILLEGAL;

  assign trap_vec      = head_vec && i_trapped[head_entry];
  assign commit_vec    = head_vec && i_commit_ok[head_entry] && !i_trapped[head_entry];
  assign trap_report   = trap_vec || head_illegal;
  assign serial_report = head_ready && head_kind == RQ_SERIAL;

  assign report_fire   = commit_vec || trap_report || (head_ready && head_kind == RQ_SCALAR)
                      || serial_report;

  always_comb begin
    o_report_trap   = trap_report;
    o_report_cause  = '0;
    o_report_tval   = '0;
    o_report_vstart = '0;
    o_report_result = '0;
    if (head_illegal) begin
      o_report_cause  = CAUSE_ILLEGAL_INSTR;
      o_report_tval   = head_payload;
      o_report_vstart = head_vstart;
    end else if (trap_vec) begin
      o_report_cause  = i_trap_cause[head_entry];
      o_report_tval   = i_trap_tval[head_entry];
      o_report_vstart = i_trap_vstart[head_entry];
    end else begin
      case (head_kind)
        RQ_VEC:     o_report_result = head_has_result ? i_result[head_entry] : '0;
        RQ_SERIAL:  o_report_result = serial_old;
        RQ_SCALAR:  o_report_result = head_payload;
        RQ_ILLEGAL: o_report_result = '0;
        // No encoding is left for the default
        // verilator coverage_off
        default:    o_report_result = '0;
        // verilator coverage_on
      endcase
    end
  end

  assign o_report_valid = i_rst_n && report_fire;
  assign o_report_tag   = head_tag;
  assign o_commit       = i_rst_n && commit_vec;
  assign o_commit_entry = head_entry;

  // ===========================================================================
  // Resolve and kill
  // ===========================================================================

  logic resolve_tag_match;
  logic resolve_hit;
  logic resolve_pass;
  logic kill_hit;
  logic resolve_unissued;
  logic resolve_in_d;
  logic resolve_in_s;
  logic kill_restore;
  logic direct_resolve;
  logic d_resolved;
  logic head_killed;
  logic stop_trim;
  logic stop_trim_flush;
  logic stop_trim_restore;
  logic stop_remove_flush;

  // The resolve port is registered, so kill, flush and restore start from
  // flip-flops. A resolve takes effect one cycle after the core sends it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resolve_valid_r <= 1'b0;
    end else begin
      resolve_valid_r <= i_resolve_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    resolve_tag_r  <= i_resolve_tag;
    resolve_kill_r <= i_resolve_kill;
  end

  // Every unresolved slot is younger than a trapping head, so a resolve in a
  // trap-report cycle names a removed instruction and is dropped. A stop
  // removes every slot but the oldest when it is taken, so in that cycle only
  // a resolve of the oldest counts. Before the take, while done heads are
  // acknowledged, resolves and kills act as usual, and a resolve in the
  // stop-done cycle names an instruction removed by it.
  assign resolve_tag_match = resolve_tag == resolve_tag_r;

  assign resolve_hit       = resolve_valid_r && resolve_r != tail_r && !trap_report && !stop_done
                          && (!stop_take || resolve_r == head_r) && resolve_tag_match;

  assign resolve_pass     = resolve_hit && !resolve_kill_r;
  assign kill_hit         = resolve_hit && resolve_kill_r;
  assign resolve_unissued = unresolved <= unissued;
  assign resolve_in_s     = s_valid && unresolved == rq_ptr_t'(1);
  assign resolve_in_d     = d_valid && unresolved == rq_ptr_t'(1) + rq_ptr_t'(s_valid);
  assign kill_restore     = kill_hit && !resolve_unissued;

  // A kill sent just before stop done reaches the oldest slot in the
  // stop-done cycle. The slot goes with the stop either way, but the core
  // must not be told to reissue an instruction that it killed.
  assign head_killed = resolve_valid_r && resolve_kill_r && !rq_empty && resolve_r == head_r
                    && resolve_tag_match;

  assign direct_resolve = resolve_pass && !resolve_unissued && resolve_kind == RQ_VEC;
  assign d_resolved     = unresolved <= rq_ptr_t'(s_valid) || (resolve_pass && resolve_in_d);

  // Stop: younger slots go when the stop is taken, the oldest at stop done.
  // Its sequencer entry, if any, is flushed once the halt is answered. The
  // trim restores the CSRs when it removes an issued slot.
  assign stop_trim         = stop_take && !rq_empty && !kill_hit;
  assign stop_trim_flush   = stop_trim && head_issued;
  assign stop_trim_restore = stop_trim && rq_count > unissued + rq_ptr_t'(1);
  assign stop_remove_flush = stop_remove && !rq_empty && !kill_hit;

  // No resolve reaches the sequencer during a stop, so the halt decision for
  // the oldest entry cannot race a late resolve.
  assign o_resolve_ok    = i_rst_n && !stop_hold
                        && (direct_resolve || (late_resolve_r && !trap_report));

  assign o_resolve_entry = late_resolve_r ? late_entry_r : resolve_seq_ptr[WIN_IDX_W-1:0];

  // The flush leaves a register one cycle after the removal. In between no
  // removed entry can write or send a memory request, because it is
  // unresolved or younger than an uncommitted entry, and nothing is allocated
  // because D and S are empty.
  logic                 flush_nxt;
  logic [WIN_PTR_W-1:0] flush_ptr_nxt;
  logic                 flush_r;
  logic [WIN_PTR_W-1:0] flush_ptr_r;

  assign flush_nxt = trap_report || kill_restore || stop_trim_flush || stop_remove_flush;

  always_comb begin
    if (trap_report || stop_remove_flush) begin
      flush_ptr_nxt = head_seq_ptr;
    end else if (kill_restore) begin
      flush_ptr_nxt = resolve_seq_ptr;
    end else begin
      flush_ptr_nxt = head_seq_ptr + WIN_PTR_W'(head_kind == RQ_VEC);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= 1'b0;
    end else begin
      flush_r <= flush_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    flush_ptr_r <= flush_ptr_nxt;
  end

  assign o_flush     = i_rst_n && flush_r;
  assign o_flush_ptr = flush_ptr_r;

  // ===========================================================================
  // Issue handshake, decode register and holds
  // ===========================================================================

  chv_issue_accept u_accept (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_issue_valid      (i_issue_valid),
    .o_issue_ready      (o_issue_ready),
    .i_issue_tag        (i_issue_tag),
    .i_issue_instr      (i_issue_instr),
    .i_issue_rs1        (i_issue_rs1),
    .i_issue_rs2        (i_issue_rs2),
    .i_issue_frs1       (i_issue_frs1),
    .o_d_valid          (d_valid),
    .o_s_valid          (s_valid),
    .o_d_tag            (d_tag),
    .o_d_instr          (d_instr),
    .o_d_rs1            (d_rs1),
    .o_d_rs2            (d_rs2),
    .o_d_frs1           (d_frs1),
    .i_vec              (d_vec),
    .i_serial           (d_serial),
    .i_illegal          (dec_illegal),
    .i_fault_first      (dec_fault_first),
    .i_mem              (dec_mem),
    .i_store            (dec_store),
    .i_room_next        (rq_room_next),
    .i_head_issued      (head_issued),
    .i_trap             (trap_report),
    .i_kill             (kill_hit),
    .i_kill_in_s        (resolve_in_s),
    .i_kill_restore     (kill_restore),
    .i_kill_pending     (resolve_valid_r && resolve_kill_r),
    .i_serial_report    (serial_report),
    .i_stop_hold        (stop_hold),
    .i_stop_trim        (stop_trim),
    .i_stop_trim_restore(stop_trim_restore),
    .i_stop_done        (stop_done),
    .i_alloc_ready      (i_alloc_ready),
    .i_alloc_entry      (i_alloc_ptr[WIN_IDX_W-1:0]),
    .i_trapped_any      (|i_trapped),
    .i_seq_empty        (i_seq_empty),
    .i_ff_vl_valid      (i_ff_vl_valid),
    .i_ff_vl_entry      (i_ff_vl_entry),
    .o_alloc_valid      (o_alloc_valid),
    .o_accept           (accept),
    .o_leave            (d_leave),
    .o_remove           (d_remove),
    .o_ff_done          (ff_done),
    .o_store_pending    (o_store_pending),
    .o_access_pending   (o_access_pending)
  );

  always_comb begin
    o_alloc_uop     = dec_uop;
    o_alloc_uop.tag = d_tag;
  end

  assign o_empty = rq_empty;

  // ===========================================================================
  // Report queue
  // ===========================================================================

  logic [XLEN-1:0] d_payload;

  always_comb begin
    if (dec_illegal) begin
      d_payload = d_instr;
    end else if (d_setvl) begin
      d_payload = XLEN'(setvl_vl);
    end else begin
      d_payload = csr_old;
    end
  end

  chv_issue_rq u_rq (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_accept          (accept),
    .i_report          (report_fire),
    .i_trap            (trap_report),
    .i_stop_done       (stop_done),
    .i_stop_trim       (stop_trim),
    .i_kill            (kill_hit),
    .i_resolve_pass    (resolve_pass),
    .o_head            (head_r),
    .o_tail            (tail_r),
    .o_resolve         (resolve_r),
    .o_room_next       (rq_room_next),
    .i_tag_write       (accept && !d_remove),
    .i_tag             (i_issue_tag),
    .i_leave           (d_leave),
    .i_leave_slot      (d_slot),
    .i_leave_kind      (d_kind),
    .i_leave_seq_ptr   (i_alloc_ptr),
    .i_leave_has_result(dec_uop.scalar_dst),
    .i_leave_payload   (d_payload),
    .o_head_kind       (head_kind),
    .o_head_tag        (head_tag),
    .o_head_seq_ptr    (head_seq_ptr),
    .o_head_has_result (head_has_result),
    .o_head_payload    (head_payload),
    .o_resolve_kind    (resolve_kind),
    .o_resolve_tag     (resolve_tag),
    .o_resolve_seq_ptr (resolve_seq_ptr)
  );

  // ===========================================================================
  // Late resolve
  // ===========================================================================

  // The sequencer sees the entry only after the allocation edge, so a resolve
  // that reached the instruction in D is passed on one cycle after it leaves.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_resolve_r <= 1'b0;
    end else begin
      late_resolve_r <= d_leave && d_vec && d_resolved;
    end
  end

  always_ff @(posedge i_clk) begin
    if (d_leave && d_vec) begin
      late_entry_r <= i_alloc_ptr[WIN_IDX_W-1:0];
    end
  end

  // ===========================================================================
  // CSRs
  // ===========================================================================

  rq_idx_t restore_slot;
  logic    csr_restore;

  // Taking a stop removes the slots behind the oldest one, so their CSR
  // effects are undone at once. The oldest is restored at stop done unless it
  // is acknowledged during the stop.
  rq_idx_t next_slot;

  assign next_slot = head_slot + rq_idx_t'(1);

  always_comb begin
    if (trap_report || stop_done) begin
      restore_slot = head_slot;
    end else if (stop_trim_restore) begin
      restore_slot = next_slot;
    end else begin
      restore_slot = resolve_slot;
    end
  end

  assign csr_restore = trap_report || kill_restore || stop_trim_restore
                    || (stop_done && !rq_empty && head_issued);

  chv_issue_csr u_csr (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_hart_id      (i_hart_id),
    .i_half_active  (i_half_active),
    .i_instr        (d_instr),
    .i_rs1          (d_rs1),
    .i_rs2          (d_rs2),
    .i_leave        (d_leave),
    .i_leave_slot   (d_slot),
    .i_vec          (d_vec),
    .i_setvl        (d_setvl),
    .i_csr          (d_csr),
    .i_serial       (d_serial),
    .o_setvl_vl     (setvl_vl),
    .o_csr_old      (csr_old),
    .o_vl           (vl),
    .o_vtype        (vtype),
    .o_vstart       (vstart),
    .o_vxrm         (vxrm),
    .o_frm          (frm),
    .i_serial_report(serial_report),
    .o_serial_old   (serial_old),
    .i_restore      (csr_restore),
    .i_restore_slot (restore_slot),
    .i_trap_vec     (trap_vec),
    .i_trap_vstart  (i_trap_vstart[head_entry]),
    .i_stop_done    (stop_done),
    .i_stop_vstart  (stop_vstart),
    .i_ff_done      (ff_done),
    .i_ff_vl        (i_ff_vl_value),
    .i_head_slot    (head_slot),
    .o_head_vstart  (head_vstart),
    .i_fflags_valid (i_fflags_valid),
    .i_fflags       (i_fflags),
    .i_vxsat_set    (i_vxsat_set),
    .i_fflags_set   (i_fflags_set)
  );

  assign o_frm = frm;

  // ===========================================================================
  // Interrupt stop
  // ===========================================================================

  logic                stop_head_vec;
  logic [VSTART_W-1:0] stop_head_vstart;

  // An instruction still in D has changed no CSR, so its issue vstart is the
  // current one.
  assign stop_head_vec    = !rq_empty && head_issued && head_kind == RQ_VEC;
  assign stop_head_vstart = (!rq_empty && head_issued) ? head_vstart : vstart;

  chv_trap_ctrl u_trap_ctrl (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_stop_req     (i_stop_req),
    .o_hold         (stop_hold),
    .o_take         (stop_take),
    .o_remove       (stop_remove),
    .o_ack          (stop_ack),
    .o_ack_done     (stop_ack_done),
    .i_acked        (commit_vec),
    .i_head_valid   (!rq_empty),
    .i_head_vec     (stop_head_vec),
    .i_head_done    (head_done),
    .i_head_entry   (head_entry),
    .i_head_tag     (head_tag),
    .i_head_vstart  (stop_head_vstart),
    .i_kill         (kill_hit),
    .i_head_killed  (head_killed),
    .i_seq_empty    (i_seq_empty),
    .o_halt_req     (o_halt_req),
    .o_halt_entry   (o_halt_entry),
    .i_halted       (i_halted),
    .i_halted_wrote (i_halted_wrote),
    .i_halted_vstart(i_halted_vstart),
    .i_halted_done  (i_halted_done),
    .o_stop_done    (stop_done),
    .o_stop_restart (o_stop_restart),
    .o_stop_tag     (o_stop_tag),
    .o_stop_vstart  (stop_vstart)
  );

  assign o_stop_done   = stop_done;
  assign o_stop_vstart = stop_vstart;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Simulation checks, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  // Last fault-only-first load that left D, which can be acknowledged before
  // its final vl arrives
  rq_ptr_t ff_pos_r;
  logic    ff_acked_r;

  always_ff @(posedge i_clk) begin
    if (d_leave && d_vec && dec_fault_first) begin
      ff_pos_r   <= tail_r - rq_ptr_t'(1) - rq_ptr_t'(s_valid);
      ff_acked_r <= 1'b0;
    end else if (commit_vec && head_r == ff_pos_r) begin
      ff_acked_r <= 1'b1;
    end
  end

  chv_issue_ready_in_reset : assert property (@(posedge i_clk)
    !i_rst_n |-> !o_issue_ready && !o_report_valid && !o_alloc_valid && !o_flush);

  chv_issue_d_has_slot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    d_valid |-> !rq_empty);

  chv_issue_one_report_kind : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({commit_vec, trap_report, serial_report,
              head_ready && head_kind == RQ_SCALAR}));

  chv_issue_commit_reported : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_commit |-> o_report_valid && !o_report_trap);

  chv_issue_no_accept_on_trap : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> !(o_report_valid && o_report_trap));

  chv_issue_no_accept_on_kill : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> !kill_hit && !flush_nxt);

  chv_issue_no_alloc_on_flush : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_valid |-> !o_flush && !flush_nxt);

  chv_issue_no_leave_before_flush : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_flush |-> !d_valid);

  chv_issue_resolve_ok_single : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(direct_resolve && late_resolve_r));

  chv_issue_stop_frozen : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stop_hold |-> !o_issue_ready && !o_alloc_valid && !o_resolve_ok
                  && (!o_report_valid || (stop_ack && o_commit)
                      || (stop_ack_done && head_kind == RQ_SCALAR)));

  chv_issue_stop_done_clear : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stop_done |=> rq_empty && !d_valid);

  chv_issue_stop_trim : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stop_hold && !stop_take && !stop_ack_done |-> rq_count <= rq_ptr_t'(1));

  chv_issue_skid_behind_d : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_valid |-> d_valid && rq_count >= unissued);

  chv_issue_ff_vl_of_live_slot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ff_done |-> (ff_acked_r || rq_ptr_t'(ff_pos_r - head_r) < rq_count) && !csr_restore);

  chv_issue_no_resolve_on_flush : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_resolve_ok |-> !o_flush);

  chv_issue_outputs_known : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown({o_issue_ready, o_report_valid, o_alloc_valid, o_resolve_ok, o_commit,
                 o_flush}));
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
