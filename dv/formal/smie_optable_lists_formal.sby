[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang smie_pkg.sv smie_list_pkg.sv smie_optable_lists.sv smie_optable_lists_formal.sv --top smie_optable_lists_formal
prep -top smie_optable_lists_formal
memory_map
opt_clean

[files]
rtl/smie_pkg.sv
rtl/smie_list_pkg.sv
rtl/smie_optable_lists.sv
dv/formal/smie_optable_lists_formal.sv
