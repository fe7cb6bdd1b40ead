[gold]
read_slang rtl/smie_pkg.sv rtl/smie_list_pkg.sv rtl/smie_arb_pkg.sv rtl/smie_arb_answer.sv --top smie_arb_answer
prep -top smie_arb_answer

[gate]
read_slang rtl/smie_pkg.sv rtl/smie_list_pkg.sv rtl/smie_arb_pkg.sv mutant/rtl/smie_arb_answer.sv --top smie_arb_answer
prep -top smie_arb_answer

[strategy sat]
use sat
depth 5
