# Row 23: reset value of halted_entry_r, read only with halted

[gold]
read_slang -F @GOLD@/chv.f @EQUIV@/chv_mul_seen.sv --top chv_mul_seen -D SYNTHESIS
prep -top chv_mul_seen
memory_map
flatten
select -assert-count 1 w:u_mul.u_halt.halted_entry_r
setattr -set init 1'b0 w:u_mul.u_halt.halted_r

[gate]
read_slang -F @GATE@/chv.f @EQUIV@/chv_mul_seen.sv --top chv_mul_seen -D SYNTHESIS
prep -top chv_mul_seen
memory_map
flatten
select -assert-count 1 w:u_mul.u_halt.halted_entry_r
setattr -set init 1'b0 w:u_mul.u_halt.halted_r

# Both halt registers stay uncut and the flag starts clear, as after reset. The select
# fails should the register leave the halt module. The halt module forms the event
# bundle, so its wires on that path are not matched either, nor the event input
# of the check module.
[match *]
gold-nomatch evt
gold-nomatch u_mul.o_evt
gold-nomatch u_mul.u_halt.halted_r
gold-nomatch u_mul.u_halt.halted_entry_r
gold-nomatch u_mul.u_halt.o_evt
gold-nomatch u_mul.u_events.i_evt
gate-nomatch evt
gate-nomatch u_mul.o_evt
gate-nomatch u_mul.u_halt.halted_r
gate-nomatch u_mul.u_halt.halted_entry_r
gate-nomatch u_mul.u_halt.o_evt
gate-nomatch u_mul.u_events.i_evt

# The flag is taken into the partition of the field that it qualifies
[partition *]
amend o_evt

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
