[options]
mode prove
depth 3
timeout 540

[engines]
smtbmc bitwuzla

[script]
read_slang -DSMIE_NUM_OPS=4 -DSMIE_NUM_SLOTS=2 -DSMIE_NUM_PORTS=1 -DSMIE_ADDR_W=8 smie_pkg.sv smie_list_pkg.sv smie_optable_merge.sv smie_optable_lists.sv smie_optable_wake.sv smie_optable.sv smie_optable_formal.sv --top smie_optable_formal
prep -top smie_optable_formal
memory_map
opt_clean

[files]
rtl/smie_pkg.sv
rtl/smie_list_pkg.sv
rtl/smie_optable_merge.sv
rtl/smie_optable_lists.sv
rtl/smie_optable_wake.sv
rtl/smie_optable.sv
dv/formal/smie_optable_formal.sv
