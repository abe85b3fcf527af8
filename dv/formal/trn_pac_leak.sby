[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 48

[engines]
smtbmc yices

[script]
prove: read_slang -I. trn_pac_lane.v trn_pac_restart.v trn_pac_leak_formal.sv --top trn_pac_leak_formal
cover: read_slang -DTRN_COVER -I. trn_pac_lane.v trn_pac_restart.v trn_pac_leak_formal.sv --top trn_pac_leak_formal
prep -top trn_pac_leak_formal

[files]
../../rtl/include/trn_defs.vh
../../rtl/include/trn_pac_defs.vh
../../rtl/pac/trn_pac_lane.v
../../rtl/pac/trn_pac_restart.v
trn_pac_leak_formal.sv
