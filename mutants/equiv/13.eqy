# Row 13: default of bank_wr_reg, which reaches the RAM only with its enable

# The register file is read with the RAM of chv_ram_2r1w_seen.sv, whose
# storage is a black box that sees the write address, data and bit enables only
# together with the write enable, as chv_ram_2r1w uses them.
[gold]
read_slang @GOLD@/chv_pkg.sv @GOLD@/chv_vrf_bank.sv @GOLD@/chv_vrf.sv @EQUIV@/chv_ram_2r1w_seen.sv --top chv_vrf -D SYNTHESIS
prep -top chv_vrf
flatten

[gate]
read_slang @GATE@/chv_pkg.sv @GATE@/chv_vrf_bank.sv @GATE@/chv_vrf.sv @EQUIV@/chv_ram_2r1w_seen.sv --top chv_vrf -D SYNTHESIS
prep -top chv_vrf
flatten

# Cut points only at ports, registers and the RAM pins, so that the write enable
# stays inside the cone of the write address
[match *]
nodefault
gold-match i_*
gold-match o_*
gold-match *_r
gold-match *u_store
gold-match *u_ram.i_rd_en
gold-match *u_ram.i_rd_addr

# One partition for each bus, and one for the read ports of all banks
[collect *]
group o_rd_data
group o_rd_gnt
group o_wr_gnt
group *u_ram.i_rd_en
group *u_ram.i_rd_addr
group o_v0
group v0_r
group route_bank_r
group route_port_r

[strategy sby]
use sby
depth 2
engine abc pdr
