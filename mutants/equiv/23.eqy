# Row 23: reset value of halted_entry_r, read only with halted

[gold]
read_slang -F @GOLD@/chv.f @EQUIV@/chv_mul_seen.sv --top chv_mul_seen -D SYNTHESIS
prep -top chv_mul_seen
memory_map
flatten
select -assert-count 1 w:u_mul.halted_entry_r
setattr -set init 1'b0 w:u_mul.halted_r

[gate]
read_slang -F @GATE@/chv.f @EQUIV@/chv_mul_seen.sv --top chv_mul_seen -D SYNTHESIS
prep -top chv_mul_seen
memory_map
flatten
select -assert-count 1 w:u_mul.halted_entry_r
setattr -set init 1'b0 w:u_mul.halted_r

# Both halt registers stay uncut and the flag starts clear, as after reset. The select
# fails should the register leave the unit module. The event module passes the
# register on, so its wires on that path are not matched either.
[match *]
gold-nomatch evt
gold-nomatch u_mul.o_evt
gold-nomatch u_mul.halted_r
gold-nomatch u_mul.halted_entry_r
gold-nomatch u_mul.u_events.o_evt
gold-nomatch u_mul.u_events.i_halted*
gate-nomatch evt
gate-nomatch u_mul.o_evt
gate-nomatch u_mul.halted_r
gate-nomatch u_mul.halted_entry_r
gate-nomatch u_mul.u_events.o_evt
gate-nomatch u_mul.u_events.i_halted*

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
