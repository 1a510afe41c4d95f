chv_pkg.sv
chv_unit_pkg.sv
chv_mul_pkg.sv
chv_alu_pkg.sv
chv_fpu_pkg.sv
chv_permute_pkg.sv
chv_sync.sv
chv_ram_2r1w.sv
chv_vrf_bank.sv
chv_vrf.sv
chv_decode_pkg.sv
chv_decode_rows.sv
chv_decode_table.sv
chv_decode.sv
chv_trap_ctrl.sv
chv_issue_csr.sv
chv_issue_rq.sv
chv_issue_accept.sv
chv_issue.sv
chv_seq_work.sv
chv_seq_halt.sv
chv_seq_limits.sv
chv_sequencer.sv
chv_unit_prefix.sv
chv_unit_halt.sv
chv_unit_events.sv
chv_write_queue.sv
chv_alu_slice.sv
chv_alu_shift.sv
chv_alu_red.sv
chv_alu_exec.sv
chv_alu.sv
chv_lsu_pkg.sv
chv_lsu_queue.sv
chv_lsu_check.sv
chv_lsu_elem.sv
chv_lsu_write.sv
chv_lsu_word_check.sv
chv_lsu_addr.sv
chv_lsu_data.sv
chv_lsu.sv
chv_fpu_out.sv
chv_fma16.sv
chv_fpu_cmp.sv
chv_fpu_cvt.sv
chv_fpu_red.sv
chv_fpu_wb.sv
chv_fpu_opnd.sv
chv_fpu.sv
chv_permute_decode.sv
chv_permute_exec.sv
chv_permute.sv
chv_mul_slice.sv
chv_mul_acc.sv
chv_mul_round.sv
chv_div.sv
chv_mul_beat.sv
chv_mul_queue.sv
chv_mul.sv
chv_top.sv
