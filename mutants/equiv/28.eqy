# Row 28: reset value of done_result_r, read only with done

[gold]
read_slang -F @GOLD@/chv.f @EQUIV@/chv_permute_seen.sv --top chv_permute_seen -D SYNTHESIS
prep -top chv_permute_seen
memory_map
flatten
select -assert-count 1 w:u_permute.done_result_r
setattr -set init 1'b0 w:u_permute.done_r

[gate]
read_slang -F @GATE@/chv.f @EQUIV@/chv_permute_seen.sv --top chv_permute_seen -D SYNTHESIS
prep -top chv_permute_seen
memory_map
flatten
select -assert-count 1 w:u_permute.done_result_r
setattr -set init 1'b0 w:u_permute.done_r

# Both done registers stay uncut and the flag starts clear, as after reset. The select
# fails should the register leave the unit module. The halt module forms the event
# bundle, so its wires on that path are not matched either, nor the event input
# of the check module.
[match *]
gold-nomatch evt
gold-nomatch u_permute.o_evt
gold-nomatch u_permute.done_r
gold-nomatch u_permute.done_result_r
gold-nomatch u_permute.u_halt.o_evt
gold-nomatch u_permute.u_halt.i_done*
gold-nomatch u_permute.u_events.i_evt
gate-nomatch evt
gate-nomatch u_permute.o_evt
gate-nomatch u_permute.done_r
gate-nomatch u_permute.done_result_r
gate-nomatch u_permute.u_halt.o_evt
gate-nomatch u_permute.u_halt.i_done*
gate-nomatch u_permute.u_events.i_evt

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
