// =============================================================================
// chv_seq_bind.sv : sequencer property checker bound into the sequencer
// =============================================================================

// Property groups of the formal runs, every group otherwise
`ifndef CHV_SEQ_GROUPS
`define CHV_SEQ_GROUPS 63
`endif

bind chv_sequencer chv_seq_props #(.GROUPS(7'(`CHV_SEQ_GROUPS))) u_props (.*);
