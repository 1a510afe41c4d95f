chv_pkg.sv
chv_alu_pkg.sv
chv_sync.sv
chv_fifo.sv
chv_ram_2r1w.sv
chv_vrf_bank.sv
chv_vrf.sv
chv_decode_table.sv
chv_decode.sv
chv_trap_ctrl.sv
chv_issue.sv
chv_sequencer.sv
chv_alu_slice.sv
chv_alu_shift.sv
chv_alu_red.sv
chv_alu_exec.sv
chv_alu.sv
chv_lsu_addr.sv
chv_lsu_data.sv
chv_lsu.sv
chv_top.sv
