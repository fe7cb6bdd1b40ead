[gold]
read_slang rtl/smie_pkg.sv rtl/smie_fifo.sv rtl/smie_ingress_lowest.sv rtl/smie_ingress_order.sv rtl/smie_ingress_rr.sv rtl/smie_ingress_rd.sv --top smie_ingress_rd
prep -top smie_ingress_rd

[gate]
read_slang rtl/smie_pkg.sv rtl/smie_fifo.sv rtl/smie_ingress_lowest.sv rtl/smie_ingress_order.sv rtl/smie_ingress_rr.sv mutant/rtl/smie_ingress_rd.sv --top smie_ingress_rd
prep -top smie_ingress_rd

[strategy sat]
use sat
depth 5
