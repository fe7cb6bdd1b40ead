[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang smie_pkg.sv smie_ingress_order.sv smie_ingress_order_formal.sv --top smie_ingress_order_formal
prep -top smie_ingress_order_formal
memory_map
opt_clean

[files]
rtl/smie_pkg.sv
rtl/smie_ingress_order.sv
dv/formal/smie_ingress_order_formal.sv
