// =============================================================================
// chv_decode_seen.sv : decoder as the sequencer reads its uop
// =============================================================================

module chv_decode_seen
  import chv_pkg::*;
(
  input  logic         [31:0]         i_instr,
  input  logic         [XLEN-1:0]     i_rs1,
  input  logic         [XLEN-1:0]     i_rs2,
  input  logic         [XLEN-1:0]     i_frs1,
  input  vtype_t                      i_vtype,
  input  logic         [VL_W-1:0]     i_vl,
  input  logic         [VSTART_W-1:0] i_vstart,
  input  vxrm_e                       i_vxrm,
  input  frm_e                        i_frm,
  output uop_t                        o_uop,
  output instr_class_e                o_class,
  output logic                        o_illegal,
  output logic                        o_fault_first,
  output logic                        o_mem,
  output logic                        o_store,
  output logic                        o_csr_serial
);

  uop_t uop;

  chv_decode u_decode (
    .i_instr       (i_instr),
    .i_rs1         (i_rs1),
    .i_rs2         (i_rs2),
    .i_frs1        (i_frs1),
    .i_vtype       (i_vtype),
    .i_vl          (i_vl),
    .i_vstart      (i_vstart),
    .i_vxrm        (i_vxrm),
    .i_frm         (i_frm),
    .o_uop         (uop),
    .o_class       (o_class),
    .o_illegal     (o_illegal),
    .o_fault_first (o_fault_first),
    .o_mem         (o_mem),
    .o_store       (o_store),
    .o_csr_serial  (o_csr_serial)
  );

  // The issue unit allocates a uop only for a legal vector instruction
  assign o_uop = (o_class == CLASS_VEC && !o_illegal) ? uop : '0;

endmodule
