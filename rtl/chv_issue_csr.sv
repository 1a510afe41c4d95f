// =============================================================================
// chv_issue_csr.sv : vector and FP CSRs with per-slot snapshots
// =============================================================================

module chv_issue_csr
  import chv_pkg::*;
(
  input logic                 i_clk,
  input logic                 i_rst_n,
  input logic [HART_ID_W-1:0] i_hart_id,
  input logic                 i_half_active,

  // Instruction in D, whose opcode field plays no part here
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [        31:0] i_instr,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [    XLEN-1:0] i_rs1,
  input  logic [    XLEN-1:0] i_rs2,
  input  logic                i_leave,
  input  logic [RQ_IDX_W-1:0] i_leave_slot,
  input  logic                i_vec,
  input  logic                i_setvl,
  input  logic                i_csr,
  input  logic                i_serial,
  output logic [    VL_W-1:0] o_setvl_vl,
  output logic [    XLEN-1:0] o_csr_old,

  // Current values
  output logic   [    VL_W-1:0] o_vl,
  output vtype_t                o_vtype,
  output logic   [VSTART_W-1:0] o_vstart,
  output vxrm_e                 o_vxrm,
  output frm_e                  o_frm,

  // Serial access at report
  input  logic            i_serial_report,
  output logic [XLEN-1:0] o_serial_old,

  // Restore and late updates
  input  logic                i_restore,
  input  logic [RQ_IDX_W-1:0] i_restore_slot,
  input  logic                i_trap_vec,
  input  logic [VSTART_W-1:0] i_trap_vstart,
  input  logic                i_stop_done,
  input  logic [VSTART_W-1:0] i_stop_vstart,
  input  logic                i_ff_done,
  input  logic [    VL_W-1:0] i_ff_vl,
  input  logic [RQ_IDX_W-1:0] i_head_slot,
  output logic [VSTART_W-1:0] o_head_vstart,

  // Flag accrual
  input logic       i_fflags_valid,
  input logic [4:0] i_fflags,
  input logic       i_vxsat_set,
  input logic [4:0] i_fflags_set
);

  typedef enum logic [1:0] {
    CSR_OP_RW = 2'b01,
    CSR_OP_RS = 2'b10,
    CSR_OP_RC = 2'b11
  } csr_op_e;

  // vimpl fields
  localparam int unsigned IMPL_VLENB_LSB = 8;
  localparam int unsigned IMPL_ZVE32X = 16;
  localparam int unsigned IMPL_ZVFH = 17;
  localparam int unsigned IMPL_HALF = 24;
  localparam logic [XLEN-1:0] VLENB_VALUE = VLENB;

  function automatic logic [XLEN-1:0] csr_apply(csr_op_e op, logic [XLEN-1:0] old_value,
                                                logic [XLEN-1:0] operand);
    case (op)
      CSR_OP_RS: return old_value | operand;
      CSR_OP_RC: return old_value & ~operand;
      CSR_OP_RW: return operand;
      default:   return operand;
    endcase
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  logic   [    VL_W-1:0] vl_r;
  vtype_t                vtype_r;
  logic   [VSTART_W-1:0] vstart_r;
  vxrm_e                 vxrm_r;
  frm_e                  frm_r;
  logic                  vxsat_r;
  logic   [         4:0] fflags_r;

  // Snapshots taken when an instruction leaves D
  logic   [    VL_W-1:0] slot_vl_r    [RQ_DEPTH];
  vtype_t                slot_vtype_r [RQ_DEPTH];
  logic   [VSTART_W-1:0] slot_vstart_r[RQ_DEPTH];
  vxrm_e                 slot_vxrm_r  [RQ_DEPTH];
  frm_e                  slot_frm_r   [RQ_DEPTH];

  // Serial access waiting for its report
  logic    [    11:0] serial_addr_r;
  csr_op_e            serial_op_r;
  logic               serial_write_r;
  logic    [XLEN-1:0] serial_operand_r;

  // ===========================================================================
  // Configuration instructions
  // ===========================================================================

  logic   [     4:0] rs1_field;
  logic   [     4:0] rd_field;
  logic              setvl_imm_avl;
  logic   [XLEN-1:0] setvl_operand;
  logic   [XLEN-1:0] setvl_avl;
  vtype_t            setvl_type;
  logic   [VL_W-1:0] setvl_type_vlmax;
  logic   [VL_W-1:0] current_vlmax;
  logic              setvl_keep_vl;
  logic              setvl_ill;
  vtype_t            setvl_vtype;
  logic   [VL_W-1:0] setvl_vl;

  assign rs1_field     = i_instr[19:15];
  assign rd_field      = i_instr[11:7];
  assign setvl_imm_avl = i_instr[31:30] == 2'b11;
  assign setvl_avl     = setvl_imm_avl ? XLEN'(rs1_field) : i_rs1;
  assign setvl_keep_vl = !setvl_imm_avl && rs1_field == '0 && rd_field == '0;

  // vtype operand
  always_comb begin
    casez (i_instr[31:30])
      2'b0?:   setvl_operand = XLEN'(i_instr[30:20]);
      2'b11:   setvl_operand = XLEN'(i_instr[29:20]);
      default: setvl_operand = i_rs2;
    endcase
  end

  always_comb begin
    setvl_type.vill  = 1'b0;
    setvl_type.vma   = setvl_operand[7];
    setvl_type.vta   = setvl_operand[6];
    setvl_type.vsew  = sew_e'(setvl_operand[5:3]);
    setvl_type.vlmul = lmul_e'(setvl_operand[2:0]);
  end

  assign setvl_type_vlmax = vlmax(setvl_type);
  assign current_vlmax    = vtype_r.vill ? '0 : vlmax(vtype_r);

  // The operand's own vill bit (31) is treated like the reserved bits 30:8.
  always_comb begin
    setvl_ill = setvl_operand[XLEN-1:8] != '0
             || setvl_type.vsew > SEW_32
             || setvl_type.vlmul == LMUL_RSV
             || setvl_type.vlmul == LMUL_F8
             || (setvl_type.vlmul == LMUL_F4 && setvl_type.vsew != SEW_8)
             || (setvl_type.vlmul == LMUL_F2 && setvl_type.vsew == SEW_32)
             || (setvl_keep_vl && setvl_type_vlmax != current_vlmax);
  end

  always_comb begin
    if (setvl_ill) begin
      setvl_vtype = VTYPE_ILL;
      setvl_vl    = '0;
    end else begin
      setvl_vtype = setvl_type;
      if (setvl_keep_vl) begin
        setvl_vl = vl_r;
      end else if (!setvl_imm_avl && rs1_field == '0) begin
        setvl_vl = setvl_type_vlmax;
      end else if (setvl_avl < XLEN'(setvl_type_vlmax)) begin
        setvl_vl = VL_W'(setvl_avl);
      end else begin
        setvl_vl = setvl_type_vlmax;
      end
    end
  end

  assign o_setvl_vl = setvl_vl;

  // ===========================================================================
  // CSR access at D
  // ===========================================================================

  logic    [        11:0] csr_addr;
  csr_op_e                csr_op;
  logic    [    XLEN-1:0] csr_operand;
  logic                   csr_write;
  logic    [    XLEN-1:0] csr_old;
  logic    [VSTART_W-1:0] csr_new;

  assign csr_addr    = i_instr[31:20];
  assign csr_op      = csr_op_e'(i_instr[13:12]);
  assign csr_operand = i_instr[14] ? XLEN'(rs1_field) : i_rs1;
  assign csr_write   = csr_op == CSR_OP_RW || rs1_field != '0;
  assign csr_new     = VSTART_W'(csr_apply(csr_op, csr_old, csr_operand));

  always_comb begin
    csr_old = '0;
    case (csr_addr)
      CSR_FRM:    csr_old = XLEN'(frm_r);
      CSR_VSTART: csr_old = XLEN'(vstart_r);
      CSR_VXRM:   csr_old = XLEN'(vxrm_r);
      CSR_VL:     csr_old = XLEN'(vl_r);
      CSR_VTYPE:  csr_old = {vtype_r.vill, (XLEN - 9)'(0), vtype_r[7:0]};
      CSR_VLENB:  csr_old = VLENB_VALUE;
      CSR_VIMPL: begin
        csr_old[HART_ID_W-1:0]     = i_hart_id;
        csr_old[IMPL_VLENB_LSB+:8] = 8'(VLENB);
        csr_old[IMPL_ZVE32X]       = 1'b1;
        csr_old[IMPL_ZVFH]         = 1'b1;
        csr_old[IMPL_HALF]         = i_half_active;
      end
      default:    csr_old = '0;
    endcase
  end

  assign o_csr_old = csr_old;

  // ===========================================================================
  // Serial CSR access at report
  // ===========================================================================

  logic [XLEN-1:0] serial_old;
  logic [     7:0] serial_new;

  always_ff @(posedge i_clk) begin
    if (i_leave && i_serial) begin
      serial_addr_r    <= csr_addr;
      serial_op_r      <= csr_op;
      serial_write_r   <= csr_write;
      serial_operand_r <= csr_operand;
    end
  end

  always_comb begin
    case (serial_addr_r)
      CSR_FFLAGS: serial_old = XLEN'(fflags_r);
      CSR_FCSR:   serial_old = XLEN'({frm_r, fflags_r});
      CSR_VXSAT:  serial_old = XLEN'(vxsat_r);
      CSR_VCSR:   serial_old = XLEN'({vxrm_r, vxsat_r});
      default:    serial_old = '0;
    endcase
  end

  assign serial_new   = 8'(csr_apply(serial_op_r, serial_old, serial_operand_r));
  assign o_serial_old = serial_old;

  // ===========================================================================
  // Snapshots
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (i_leave) begin
      slot_vl_r[i_leave_slot]     <= vl_r;
      slot_vtype_r[i_leave_slot]  <= vtype_r;
      slot_vstart_r[i_leave_slot] <= vstart_r;
      slot_vxrm_r[i_leave_slot]   <= vxrm_r;
      slot_frm_r[i_leave_slot]    <= frm_r;
    end
  end

  assign o_head_vstart = slot_vstart_r[i_head_slot];

  // ===========================================================================
  // Update
  // ===========================================================================

  logic   [    VL_W-1:0] vl_nxt;
  vtype_t                vtype_nxt;
  logic   [VSTART_W-1:0] vstart_nxt;
  vxrm_e                 vxrm_nxt;
  frm_e                  frm_nxt;
  logic                  vxsat_nxt;
  logic   [         4:0] fflags_nxt;

  always_comb begin
    vl_nxt     = vl_r;
    vtype_nxt  = vtype_r;
    vstart_nxt = vstart_r;
    vxrm_nxt   = vxrm_r;
    frm_nxt    = frm_r;
    vxsat_nxt  = vxsat_r;
    fflags_nxt = fflags_r;

    // Restore on kill, trap or stop
    if (i_restore) begin
      vl_nxt    = slot_vl_r[i_restore_slot];
      vtype_nxt = slot_vtype_r[i_restore_slot];
      vxrm_nxt  = slot_vxrm_r[i_restore_slot];
      frm_nxt   = slot_frm_r[i_restore_slot];
      if (i_trap_vec) begin
        vstart_nxt = i_trap_vstart;
      end else begin
        vstart_nxt = slot_vstart_r[i_restore_slot];
      end
    end
    if (i_stop_done) begin
      vstart_nxt = i_stop_vstart;
    end

    // Final vl of a fault-only-first load
    if (i_ff_done) begin
      vl_nxt = i_ff_vl;
    end

    // Serial CSR write at report
    if (i_serial_report && serial_write_r) begin
      case (serial_addr_r)
        CSR_FFLAGS: fflags_nxt = serial_new[4:0];
        CSR_FCSR: begin
          fflags_nxt = serial_new[4:0];
          frm_nxt    = frm_e'(serial_new[7:5]);
        end
        CSR_VXSAT:  vxsat_nxt = serial_new[0];
        CSR_VCSR: begin
          vxsat_nxt = serial_new[0];
          vxrm_nxt  = vxrm_e'(serial_new[2:1]);
        end
        // Decode marks only the four CSRs above as serial
        // verilator coverage_off
        default:    ;
        // verilator coverage_on
      endcase
    end

    // Effects of the instruction leaving D
    if (i_leave) begin
      if (i_setvl) begin
        vl_nxt    = setvl_vl;
        vtype_nxt = setvl_vtype;
      end
      if (i_vec || i_setvl) begin
        vstart_nxt = '0;
      end
      if (i_csr && csr_write) begin
        case (csr_addr)
          CSR_VSTART: vstart_nxt = csr_new[VSTART_W-1:0];
          CSR_VXRM:   vxrm_nxt = vxrm_e'(csr_new[1:0]);
          CSR_FRM:    frm_nxt = frm_e'(csr_new[2:0]);
          default:    ;
        endcase
      end
    end

    // Flag accrual lands after any write in the same cycle
    vxsat_nxt  = vxsat_nxt | i_vxsat_set;
    fflags_nxt = fflags_nxt | i_fflags_set | (i_fflags_valid ? i_fflags : 5'b0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vl_r     <= '0;
      vtype_r  <= VTYPE_ILL;
      vstart_r <= '0;
      vxrm_r   <= VXRM_RNU;
      frm_r    <= FRM_RNE;
      vxsat_r  <= 1'b0;
      fflags_r <= '0;
    end else begin
      vl_r     <= vl_nxt;
      vtype_r  <= vtype_nxt;
      vstart_r <= vstart_nxt;
      vxrm_r   <= vxrm_nxt;
      frm_r    <= frm_nxt;
      vxsat_r  <= vxsat_nxt;
      fflags_r <= fflags_nxt;
    end
  end

  assign o_vl     = vl_r;
  assign o_vtype  = vtype_r;
  assign o_vstart = vstart_r;
  assign o_vxrm   = vxrm_r;
  assign o_frm    = frm_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Simulation checks, which synthesis drops
  // verilator coverage_off
  // verilog_format: off
`ifndef SYNTHESIS
  chv_issue_csr_serial_known : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_serial_report |-> !$isunknown(serial_write_r));

  chv_issue_csr_vtype_legal : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !vtype_r.vill |-> vtype_r.vsew <= SEW_32 && vtype_r.vlmul != LMUL_RSV);
`endif
  // verilog_format: on
  // verilator coverage_on

endmodule
