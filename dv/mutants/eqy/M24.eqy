[gold]
read_slang rtl/smie_pkg.sv  rtl/smie_arb_source.sv --top smie_arb_source
prep -top smie_arb_source

[gate]
read_slang rtl/smie_pkg.sv  mutant/rtl/smie_arb_source.sv --top smie_arb_source
prep -top smie_arb_source

[strategy sat]
use sat
depth 5
