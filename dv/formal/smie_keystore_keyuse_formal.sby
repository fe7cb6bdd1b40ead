[options]
mode prove
depth 6
timeout 300

[engines]
smtbmc yices

[script]
read_slang smie_pkg.sv smie_keystore_keyuse.sv smie_keystore_keyuse_formal.sv --top smie_keystore_keyuse_formal
prep -top smie_keystore_keyuse_formal
memory_map
opt_clean

[files]
rtl/smie_pkg.sv
rtl/smie_keystore_keyuse.sv
dv/formal/smie_keystore_keyuse_formal.sv
