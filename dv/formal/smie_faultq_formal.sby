[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc yices

[script]
read_slang smie_pkg.sv smie_ram_1r1w.sv smie_faultq.sv smie_faultq_formal.sv --top smie_faultq_formal
prep -top smie_faultq_formal

[files]
rtl/smie_pkg.sv
rtl/smie_ram_1r1w.sv
rtl/smie_faultq.sv
dv/formal/smie_faultq_formal.sv
