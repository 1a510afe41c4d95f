# Row 2: trap_free of a non-vector uop

[gold]
read_slang -F @GOLD@/chv.f @EQUIV@/chv_decode_seen.sv --top chv_decode_seen -D SYNTHESIS
prep -top chv_decode_seen
memory_map
flatten

[gate]
read_slang -F @GATE@/chv.f @EQUIV@/chv_decode_seen.sv --top chv_decode_seen -D SYNTHESIS
prep -top chv_decode_seen
memory_map
flatten

# Decoder nets are cut nowhere, so every partition sees the mask
[match *]
gold-nomatch uop
gate-nomatch uop
gold-nomatch u_decode.*
gate-nomatch u_decode.*

[strategy sat]
use sat
depth 1
