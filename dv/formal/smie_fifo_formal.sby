[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang smie_fifo.sv smie_fifo_formal.sv --top smie_fifo_formal
prep -top smie_fifo_formal
memory_map
opt_clean

[files]
rtl/smie_fifo.sv
dv/formal/smie_fifo_formal.sv
