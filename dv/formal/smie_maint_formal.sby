[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang smie_pkg.sv smie_maint.sv smie_maint_formal.sv --top smie_maint_formal
prep -top smie_maint_formal
memory_map
opt_clean

[files]
rtl/smie_pkg.sv
rtl/smie_maint.sv
dv/formal/smie_maint_formal.sv
