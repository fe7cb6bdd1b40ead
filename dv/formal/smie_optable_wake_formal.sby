[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang smie_pkg.sv smie_list_pkg.sv smie_optable_wake.sv smie_optable_wake_formal.sv --top smie_optable_wake_formal
prep -top smie_optable_wake_formal
memory_map
opt_clean

[files]
rtl/smie_pkg.sv
rtl/smie_list_pkg.sv
rtl/smie_optable_wake.sv
dv/formal/smie_optable_wake_formal.sv
