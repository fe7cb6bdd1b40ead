[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang smie_pkg.sv smie_list_pkg.sv smie_arb_pkg.sv smie_arb_group.sv smie_arb_group_formal.sv --top smie_arb_group_formal
prep -top smie_arb_group_formal
memory_map
opt_clean

[files]
rtl/smie_pkg.sv
rtl/smie_list_pkg.sv
rtl/smie_arb_pkg.sv
rtl/smie_arb_group.sv
dv/formal/smie_arb_group_formal.sv
