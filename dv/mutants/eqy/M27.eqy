[gold]
read_slang rtl/smie_pkg.sv  rtl/smie_optable_queues.sv --top smie_optable_queues
prep -top smie_optable_queues

[gate]
read_slang rtl/smie_pkg.sv  mutant/rtl/smie_optable_queues.sv --top smie_optable_queues
prep -top smie_optable_queues

[strategy sat]
use sat
depth 1
