[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -I. trn_pac_ports.v trn_pac_ports_formal.sv --top trn_pac_ports_formal
prep -top trn_pac_ports_formal

[files]
../../rtl/include/trn_defs.vh
../../rtl/include/trn_pac_defs.vh
../../rtl/pac/trn_pac_ports.v
trn_pac_ports_formal.sv
